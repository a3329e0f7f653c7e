// Receive buffers: shared RAM, credit check, token requests and delivery.
`include "ysl_defs.vh"
module ysl_vcbuf_rx (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,

    // AXI4-Stream out
    output wire [`YSL_NUM_CH*64-1:0] m_axis_tdata,
    output wire [ `YSL_NUM_CH*8-1:0] m_axis_tkeep,
    output wire [   `YSL_NUM_CH-1:0] m_axis_tlast,
    output wire [   `YSL_NUM_CH-1:0] m_axis_tuser,
    output wire [   `YSL_NUM_CH-1:0] m_axis_tvalid,
    input  wire [   `YSL_NUM_CH-1:0] m_axis_tready,

    // token requests
    output wire [`YSL_NUM_CH-1:0] fct_req,
    input  wire                   fct_sent,
    input  wire [            3:0] fct_sent_chan,

    // writes of accepted frames
    input wire [           `YSL_BEAT_WORDS-1:0] rxw_valid,
    input wire [         `YSL_BEAT_WORDS*3-1:0] rxw_chan,
    input wire [               `YSL_BEAT_W-1:0] rxw_data,
    input wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag,

    output wire rx_overrun
);

  localparam NUM_CH = `YSL_NUM_CH;
  localparam BANKS = `YSL_BEAT_WORDS;
  localparam ENTRY_W = `YSL_TAG_W + `YSL_WORD_W;
  localparam BANK_DEPTH = NUM_CH * `YSL_RX_BUF_WORDS / BANKS;
  localparam BANK_AW = 10;
  localparam [9:0] TOKEN_WORDS = `YSL_TOKEN_WORDS;
  localparam [9:0] BUF_WORDS = `YSL_RX_BUF_WORDS;
  localparam [3:0] CUT_FIRST = 4'd2;  // link-reset cycle of channel 0's cut

  // RESET COPIES
  // Each channel has a copy for its counters and one for its output ring.
  // The input register, the write pins and the fetch share two.
  localparam RST_CHAN = 0;
  localparam RST_OUT = NUM_CH;
  localparam RST_WRITE = 2 * NUM_CH;
  localparam RST_FETCH = 2 * NUM_CH + 1;
  localparam RST_COPIES = 2 * NUM_CH + 2;
  localparam LINK_SHARED = NUM_CH;
  localparam LINK_COPIES = NUM_CH + 1;

  wire [ RST_COPIES-1:0] rst_copy_n;
  wire [LINK_COPIES-1:0] link_copy;

  ysl_reset_copy #(
      .COPIES(RST_COPIES)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy_n)
  );

  ysl_reset_copy #(
      .COPIES(LINK_COPIES)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire                           write_rst_n = rst_copy_n[RST_WRITE];
  wire                           fetch_rst_n = rst_copy_n[RST_FETCH];
  wire                           shared_link = link_copy[LINK_SHARED];

  // INPUT REGISTER
  // rxchk's words are registered on entry, so the credit check and the bank
  // steering start from flops. Two channels in one beat are flagged here, one
  // copy per bank, and give the read port to the second write in the next
  // cycle.
  reg     [           BANKS-1:0] in_valid_reg;
  reg     [         BANKS*3-1:0] in_chan_reg;
  reg     [     `YSL_BEAT_W-1:0] in_data_reg;
  reg     [BANKS*`YSL_TAG_W-1:0] in_tag_reg;
  wire    [           BANKS-1:0] two_chan_copy;
  reg                            two_chan;
  integer                        slot;
  integer                        other;

  always @(*) begin
    two_chan = 1'b0;
    for (slot = 1; slot < BANKS; slot = slot + 1) begin
      for (other = 0; other < slot; other = other + 1) begin
        if (rxw_valid[slot] && rxw_valid[other] && (rxw_chan[slot*3+:3] != rxw_chan[other*3+:3])) begin
          two_chan = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!write_rst_n) begin
      in_valid_reg <= {BANKS{1'b0}};
      in_chan_reg  <= {BANKS * 3{1'b0}};
    end else begin
      in_valid_reg <= rxw_valid;
      in_chan_reg  <= rxw_chan;
    end
  end

  // One copy per bank. Each copy is a register of its own with the keep
  // attribute, because synthesis merges identical flops.
  genvar copy_bank;
  generate
    for (copy_bank = 0; copy_bank < BANKS; copy_bank = copy_bank + 1) begin : g_two_chan
      (* keep *) reg two_chan_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!write_rst_n) two_chan_reg <= 1'b0;
        else two_chan_reg <= two_chan;
      end

      assign two_chan_copy[copy_bank] = two_chan_reg;
    end
  endgenerate

  wire in_clk;

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W + BANKS * `YSL_TAG_W)
  ) u_in_gate (
      .clk    (clk),
      .en     (|rxw_valid),
      .test_en(cg_test_en),
      .gclk   (in_clk)
  );

  always @(posedge in_clk) begin
    in_data_reg <= rxw_data;
    in_tag_reg  <= rxw_tag;
  end

  // CHANNEL VIEWS
  wire    [      NUM_CH*9-1:0] wr_ptr_all;
  wire    [      NUM_CH*9-1:0] fetch_ptr_all;
  wire    [     NUM_CH*10-1:0] in_ram_all;
  wire    [     NUM_CH*10-1:0] outstanding_all;
  wire    [        NUM_CH-1:0] room_all;
  wire    [        NUM_CH-1:0] open_all;
  wire    [NUM_CH*ENTRY_W-1:0] shadow_all;

  // CREDIT CHECK
  reg     [         BANKS-1:0] slot_accept;
  reg     [       BANKS*9-1:0] slot_index;
  reg     [        NUM_CH-1:0] refused;  // channels with a word beyond credit in this cycle
  reg     [        NUM_CH-1:0] refused_reg;
  reg     [               2:0] slot_chan;
  reg     [               1:0] offset;
  reg     [               9:0] slot_credit;
  reg     [               8:0] slot_base;
  integer                      chan_index;

  always @(*) begin
    refused = {NUM_CH{1'b0}};
    for (slot = 0; slot < BANKS; slot = slot + 1) begin
      slot_chan = in_chan_reg[slot*3+:3];
      offset    = 2'd0;
      for (other = 0; other < slot; other = other + 1) begin
        if (in_valid_reg[other] && (in_chan_reg[other*3+:3] == slot_chan)) begin
          offset = offset + 2'd1;
        end
      end
      slot_credit = 10'd0;
      slot_base   = 9'd0;
      for (chan_index = 0; chan_index < NUM_CH; chan_index = chan_index + 1) begin
        if (slot_chan == chan_index[2:0]) begin
          slot_credit = slot_credit | outstanding_all[chan_index*10+:10];
          slot_base   = slot_base | wr_ptr_all[chan_index*9+:9];
        end
      end
      slot_index[slot*9+:9] = slot_base + {7'd0, offset};
      slot_accept[slot] = in_valid_reg[slot] && !shared_link &&
          ((slot_credit[9:2] != 8'd0) || (offset < slot_credit[1:0]));
      if (in_valid_reg[slot] && !shared_link && !slot_accept[slot]) begin
        refused[slot_chan] = 1'b1;
      end
    end
  end

  // A frame beyond credit is refused over consecutive cycles, so only the first
  // cycle of each run raises the event and the frame counts once.
  always @(posedge clk) begin
    if (!write_rst_n) refused_reg <= {NUM_CH{1'b0}};
    else refused_reg <= refused;
  end

  assign rx_overrun = (refused & ~refused_reg) != {NUM_CH{1'b0}};

  // BANK STEERING
  // Two channels in one beat can put two words in one bank. The first takes
  // the write port and the second the read port, so the receiver never
  // stalls and the fetch waits a cycle.
  reg [BANKS-1:0] port_a_en;
  reg [BANKS*BANK_AW-1:0] port_a_addr;
  reg [BANKS*ENTRY_W-1:0] port_a_data;
  reg [BANKS-1:0] port_b_en;
  reg [BANKS*BANK_AW-1:0] port_b_addr;
  reg [BANKS*ENTRY_W-1:0] port_b_data;
  reg [8:0] index;
  reg [ENTRY_W-1:0] slot_entry;
  reg [BANK_AW-1:0] slot_addr;
  integer bank;

  // CUT AT LINK RESET
  reg [3:0] reset_cycle_reg;
  (* keep *) reg [2:0] cut_chan_reg;  // pointer, count and open selects
  (* keep *) reg [2:0] cut_low_reg;  // copies for the two halves of the shadow entry mux
  (* keep *) reg [2:0] cut_high_reg;
  wire [3:0] reset_cycle_next = !shared_link ? 4'd0 :
      (reset_cycle_reg != 4'hF) ? reset_cycle_reg + 4'd1 : reset_cycle_reg;
  wire [2:0] cut_chan_next = reset_cycle_next[2:0] - CUT_FIRST[2:0];
  wire             cut_active = shared_link && (reset_cycle_reg >= CUT_FIRST) && (reset_cycle_reg < CUT_FIRST + 4'd8);
  wire [2:0] cut_chan = cut_chan_reg;
  wire [8:0] cut_index = wr_ptr_all[cut_chan*9+:9] - 9'd1;
  wire cut_open = cut_active && open_all[cut_chan];
  wire cut_in_ram = in_ram_all[cut_chan*10+:10] != 10'd0;
  localparam LOW_W = ENTRY_W / 2;
  wire [LOW_W-1:0] cut_low_entry = shadow_all[cut_low_reg*ENTRY_W+:LOW_W];
  wire [ENTRY_W-LOW_W-1:0] cut_high_entry = shadow_all[cut_high_reg*ENTRY_W+LOW_W+:ENTRY_W-LOW_W];
  wire [ENTRY_W-1:0] cut_entry = {cut_high_entry, cut_low_entry} | {2'b11, {(ENTRY_W - 2) {1'b0}}};

  // The cut channel is registered with the cycle count, and each wide select
  // takes its own copy. The copies are kept apart because synthesis would merge
  // identical flops.
  always @(posedge clk) begin
    if (!fetch_rst_n) reset_cycle_reg <= 4'd0;
    else reset_cycle_reg <= reset_cycle_next;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!fetch_rst_n) cut_chan_reg <= 3'd0 - CUT_FIRST[2:0];
    else cut_chan_reg <= cut_chan_next;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!fetch_rst_n) cut_low_reg <= 3'd0 - CUT_FIRST[2:0];
    else cut_low_reg <= cut_chan_next;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!fetch_rst_n) cut_high_reg <= 3'd0 - CUT_FIRST[2:0];
    else cut_high_reg <= cut_chan_next;
  end

  always @(*) begin
    port_a_en   = {BANKS{1'b0}};
    port_a_addr = {BANKS * BANK_AW{1'b0}};
    port_a_data = {BANKS * ENTRY_W{1'b0}};
    port_b_en   = {BANKS{1'b0}};
    port_b_addr = {BANKS * BANK_AW{1'b0}};
    port_b_data = {BANKS * ENTRY_W{1'b0}};
    for (slot = 0; slot < BANKS; slot = slot + 1) begin
      index      = slot_index[slot*9+:9];
      slot_entry = {in_tag_reg[slot*4+:4], in_data_reg[slot*32+:32]};
      slot_addr  = {in_chan_reg[slot*3+:3], index[8:2]};
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (slot_accept[slot] && (index[1:0] == bank[1:0])) begin
          if (!port_a_en[bank]) begin
            port_a_en[bank]                    = 1'b1;
            port_a_addr[bank*BANK_AW+:BANK_AW] = slot_addr;
            port_a_data[bank*ENTRY_W+:ENTRY_W] = slot_entry;
          end else begin
            port_b_en[bank]                    = 1'b1;
            port_b_addr[bank*BANK_AW+:BANK_AW] = slot_addr;
            port_b_data[bank*ENTRY_W+:ENTRY_W] = slot_entry;
          end
        end
      end
    end
    // Writes are dropped during a link reset, so the cut has the write port.
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (cut_open && cut_in_ram && (cut_index[1:0] == bank[1:0])) begin
        port_a_en[bank]                    = 1'b1;
        port_a_addr[bank*BANK_AW+:BANK_AW] = {cut_chan, cut_index[8:2]};
        port_a_data[bank*ENTRY_W+:ENTRY_W] = cut_entry;
      end
    end
  end

  // FETCH ARBITER
  // The fetch waits in every cycle in which the registered beat holds two
  // channels, whether or not their words meet in a bank.
  reg     [       2:0] fetch_rr_reg;
  reg     [       2:0] fetch_chan;
  reg     [NUM_CH-1:0] fetch_sel;
  reg                  fetch_any;
  reg     [       2:0] fetch_probe;
  reg     [       9:0] fetch_avail;
  reg     [       8:0] fetch_ptr;
  integer              step;
  wire                 fetch_block = shared_link || two_chan_copy[0];

  always @(*) begin
    fetch_any  = 1'b0;
    fetch_chan = 3'd0;
    for (step = 1; step <= NUM_CH; step = step + 1) begin
      fetch_probe = fetch_rr_reg + step[2:0];
      if (!fetch_any && !fetch_block && room_all[fetch_probe] &&
          (in_ram_all[fetch_probe*10+:10] != 10'd0)) begin
        fetch_any  = 1'b1;
        fetch_chan = fetch_probe;
      end
    end
    fetch_avail = 10'd0;
    fetch_ptr   = 9'd0;
    for (chan_index = 0; chan_index < NUM_CH; chan_index = chan_index + 1) begin
      fetch_sel[chan_index] = fetch_chan == chan_index[2:0];
      if (fetch_sel[chan_index]) begin
        fetch_avail = fetch_avail | in_ram_all[chan_index*10+:10];
        fetch_ptr   = fetch_ptr | fetch_ptr_all[chan_index*9+:9];
      end
    end
  end

  wire [2:0] fetch_num = (fetch_avail >= 10'd4) ? 3'd4 : fetch_avail[2:0];

  reg [BANKS-1:0] fetch_bank_en;
  reg [BANKS*BANK_AW-1:0] fetch_addr;
  reg [1:0] fetch_offset;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      fetch_offset = bank[1:0] - fetch_ptr[1:0];
      fetch_bank_en[bank] = fetch_any && ({1'b0, fetch_offset} < fetch_num);
      fetch_addr[bank*BANK_AW+:BANK_AW] = {
        fetch_chan, fetch_ptr[8:2] + {6'd0, (bank[1:0] < fetch_ptr[1:0])}
      };
    end
  end

  // RAM PINS
  // Every macro pin comes from a flop of its own. The read port carries the
  // second write of a bank when the beat holds two channels, and the fetch
  // otherwise.
  reg [BANKS-1:0] wa_en_reg;
  reg [BANKS*BANK_AW-1:0] wa_addr_reg;
  reg [BANKS*ENTRY_W-1:0] wa_data_reg;
  reg [BANKS-1:0] rb_en_reg;
  reg [BANKS-1:0] rb_we_reg;
  reg [BANKS*BANK_AW-1:0] rb_addr_reg;
  reg [BANKS*ENTRY_W-1:0] rb_wdata_reg;
  reg [BANKS-1:0] read_en;
  reg [BANKS-1:0] read_we;
  reg [BANKS*BANK_AW-1:0] read_addr;
  wire [NUM_CH*3-1:0] accept_num_all;
  reg [NUM_CH*3-1:0] written_num_reg;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (two_chan_copy[bank]) begin
        read_en[bank] = port_b_en[bank];
        read_we[bank] = port_b_en[bank];
        read_addr[bank*BANK_AW+:BANK_AW] = port_b_addr[bank*BANK_AW+:BANK_AW];
      end else begin
        read_en[bank] = fetch_bank_en[bank];
        read_we[bank] = 1'b0;
        read_addr[bank*BANK_AW+:BANK_AW] = fetch_addr[bank*BANK_AW+:BANK_AW];
      end
    end
  end

  always @(posedge clk) begin
    if (!write_rst_n) begin
      wa_en_reg       <= {BANKS{1'b0}};
      rb_en_reg       <= {BANKS{1'b0}};
      rb_we_reg       <= {BANKS{1'b0}};
      written_num_reg <= {NUM_CH * 3{1'b0}};
    end else begin
      wa_en_reg       <= port_a_en;
      rb_en_reg       <= read_en;
      rb_we_reg       <= read_we;
      written_num_reg <= accept_num_all;
    end
  end

  wire wa_clk;
  wire rb_clk;
  wire rb_data_clk;

  ysl_clock_gate #(
      .FLOPS(BANKS * (BANK_AW + ENTRY_W))
  ) u_wa_gate (
      .clk    (clk),
      .en     (|port_a_en),
      .test_en(cg_test_en),
      .gclk   (wa_clk)
  );

  always @(posedge wa_clk) begin
    wa_addr_reg <= port_a_addr;
    wa_data_reg <= port_a_data;
  end

  ysl_clock_gate #(
      .FLOPS(BANKS * BANK_AW)
  ) u_rb_gate (
      .clk    (clk),
      .en     (|read_en),
      .test_en(cg_test_en),
      .gclk   (rb_clk)
  );

  always @(posedge rb_clk) begin
    rb_addr_reg <= read_addr;
  end

  ysl_clock_gate #(
      .FLOPS(BANKS * ENTRY_W)
  ) u_rb_data_gate (
      .clk    (clk),
      .en     (|port_b_en),
      .test_en(cg_test_en),
      .gclk   (rb_data_clk)
  );

  always @(posedge rb_data_clk) begin
    rb_wdata_reg <= port_b_data;
  end

  // LANDING
  // A fetch reaches the pins at the end of its cycle and the macro at the end
  // of the next, and its words land in the output rings in the third.
  wire fetch_go = fetch_any;
  reg l1_valid_reg;
  reg [2:0] l1_chan_reg;
  reg [2:0] l1_slot_reg;
  reg [2:0] l1_num_reg;
  reg l2_valid_reg;
  reg [2:0] l2_chan_reg;
  reg [2:0] l2_slot_reg;
  reg [2:0] l2_num_reg;

  always @(posedge clk) begin
    if (!fetch_rst_n) begin
      fetch_rr_reg <= 3'd0;
      l1_valid_reg <= 1'b0;
      l1_chan_reg  <= 3'd0;
      l1_slot_reg  <= 3'd0;
      l1_num_reg   <= 3'd0;
      l2_valid_reg <= 1'b0;
      l2_chan_reg  <= 3'd0;
      l2_slot_reg  <= 3'd0;
      l2_num_reg   <= 3'd0;
    end else begin
      if (fetch_go) begin
        fetch_rr_reg <= fetch_chan;
      end
      l1_valid_reg <= fetch_go;
      l1_chan_reg  <= fetch_chan;
      l1_slot_reg  <= fetch_ptr[2:0];
      l1_num_reg   <= fetch_num;
      l2_valid_reg <= l1_valid_reg;
      l2_chan_reg  <= l1_chan_reg;
      l2_slot_reg  <= l1_slot_reg;
      l2_num_reg   <= l1_num_reg;
    end
  end

  // BANKS
  wire [BANKS*ENTRY_W-1:0] bank_data;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      ysl_ram_2p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk     (clk),
          .test_en (cg_test_en),
          .wr_en   (wa_en_reg[bank_index]),
          .wr_addr (wa_addr_reg[bank_index*BANK_AW+:BANK_AW]),
          .wr_data (wa_data_reg[bank_index*ENTRY_W+:ENTRY_W]),
          .rd_en   (rb_en_reg[bank_index]),
          .rd_we   (rb_we_reg[bank_index]),
          .rd_addr (rb_addr_reg[bank_index*BANK_AW+:BANK_AW]),
          .rd_wdata(rb_wdata_reg[bank_index*ENTRY_W+:ENTRY_W]),
          .rd_data (bank_data[bank_index*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // CHANNELS
  reg [NUM_CH*3-1:0] accept_num;
  reg [NUM_CH-1:0] accept_any;
  reg [NUM_CH*ENTRY_W-1:0] accept_last;

  always @(*) begin
    accept_num  = {NUM_CH * 3{1'b0}};
    accept_any  = {NUM_CH{1'b0}};
    accept_last = {NUM_CH * ENTRY_W{1'b0}};
    for (chan_index = 0; chan_index < NUM_CH; chan_index = chan_index + 1) begin
      for (slot = 0; slot < BANKS; slot = slot + 1) begin
        if (slot_accept[slot] && (in_chan_reg[slot*3+:3] == chan_index[2:0])) begin
          accept_num[chan_index*3+:3] = accept_num[chan_index*3+:3] + 3'd1;
          accept_any[chan_index] = 1'b1;
          accept_last[chan_index*ENTRY_W+:ENTRY_W] = {
            in_tag_reg[slot*4+:4], in_data_reg[slot*32+:32]
          };
        end
      end
    end
  end

  assign accept_num_all = accept_num;

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan = chan + 1) begin : g_chan
      localparam [2:0] CHAN = chan;

      wire chan_rst_n = rst_copy_n[RST_CHAN+chan];
      wire chan_link = link_copy[chan];

      reg [8:0] wr_ptr_reg;
      reg [8:0] fetch_ptr_reg;
      reg [9:0] in_ram_reg;  // written and not fetched
      reg [9:0] outstanding_reg;  // credit granted and not used
      reg [9:0] avail_reg;  // free space not yet granted
      reg fct_req_reg;
      reg open_reg;  // newest word written does not end its packet

      wire issue_here = fetch_go && fetch_sel[chan];
      wire [2:0] issue_num = issue_here ? fetch_num : 3'd0;
      wire sent_here = fct_sent && (fct_sent_chan == {1'b0, CHAN});
      wire [2:0] accepted = accept_num[chan*3+:3];
      wire [3:0] held;  // fetched and not delivered
      wire [1:0] delivered;
      wire [9:0] in_ram_next = in_ram_reg + {7'd0, written_num_reg[chan*3+:3]} - {7'd0, issue_num};
      // A link reset recounts the free space from the registers. The fetch
      // is held then, so only the writes still in flight and this cycle's
      // delivery move the count.
      wire [9:0] space_left = BUF_WORDS - in_ram_reg - {7'd0, written_num_reg[chan*3+:3]} - {6'd0, held};
      wire [9:0] avail_next = chan_link ? space_left + {8'd0, delivered} :
          avail_reg + {8'd0, delivered} - (sent_here ? TOKEN_WORDS : 10'd0);
      wire cut_here = cut_open && (cut_chan == CHAN);

      always @(posedge clk) begin
        if (!chan_rst_n) begin
          wr_ptr_reg      <= 9'd0;
          fetch_ptr_reg   <= 9'd0;
          in_ram_reg      <= 10'd0;
          outstanding_reg <= 10'd0;
          avail_reg       <= BUF_WORDS;
          fct_req_reg     <= 1'b0;
          open_reg        <= 1'b0;
        end else begin
          wr_ptr_reg <= wr_ptr_reg + {6'd0, accepted};
          fetch_ptr_reg <= fetch_ptr_reg + {6'd0, issue_num};
          in_ram_reg <= in_ram_next;
          outstanding_reg <= chan_link ? 10'd0 :
              outstanding_reg - {7'd0, accepted} + (sent_here ? TOKEN_WORDS : 10'd0);
          avail_reg <= avail_next;
          fct_req_reg <= link_up && !chan_link && (avail_next[9:6] != 4'd0);
          if (accept_any[chan]) begin
            open_reg <= !accept_last[chan*ENTRY_W+`YSL_WORD_W+`YSL_TAG_LAST];
          end else if (cut_here) begin
            open_reg <= 1'b0;
          end
        end
      end

      wire               shadow_clk;
      reg  [ENTRY_W-1:0] shadow_reg;

      ysl_clock_gate #(
          .FLOPS(ENTRY_W)
      ) u_shadow_gate (
          .clk    (clk),
          .en     (accept_any[chan]),
          .test_en(cg_test_en),
          .gclk   (shadow_clk)
      );

      always @(posedge shadow_clk) begin
        shadow_reg <= accept_last[chan*ENTRY_W+:ENTRY_W];
      end

      ysl_vcbuf_rxout u_out (
          .clk       (clk),
          .rst_n     (rst_copy_n[RST_OUT+chan]),
          .port_rst_n(rst_n),
          .cg_test_en(cg_test_en),
          .issue     (issue_here),
          .issue_num (fetch_num),
          .room      (room_all[chan]),
          .land      (l2_valid_reg && (l2_chan_reg == CHAN)),
          .land_slot (l2_slot_reg),
          .land_num  (l2_num_reg),
          .land_data (bank_data),
          .held      (held),
          .delivered (delivered),
          .cut       (cut_here && !cut_in_ram),
          .cut_slot  (cut_index[2:0]),
          .m_tdata   (m_axis_tdata[chan*64+:64]),
          .m_tkeep   (m_axis_tkeep[chan*8+:8]),
          .m_tlast   (m_axis_tlast[chan]),
          .m_tuser   (m_axis_tuser[chan]),
          .m_tvalid  (m_axis_tvalid[chan]),
          .m_tready  (m_axis_tready[chan])
      );

      assign wr_ptr_all[chan*9+:9]             = wr_ptr_reg;
      assign fetch_ptr_all[chan*9+:9]          = fetch_ptr_reg;
      assign in_ram_all[chan*10+:10]           = in_ram_reg;
      assign outstanding_all[chan*10+:10]      = outstanding_reg;
      assign open_all[chan]                    = open_reg;
      assign shadow_all[chan*ENTRY_W+:ENTRY_W] = shadow_reg;
      assign fct_req[chan]                     = fct_req_reg;
    end
  endgenerate

endmodule
