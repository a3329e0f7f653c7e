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

  // LINK RESET COPY
  // Every module takes its own copy one flop after mgmt, so all copies agree in every cycle.
  // The keep attribute stops synthesis from merging the identical copies into one net.
  reg link_reset_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) link_reset_reg <= 1'b0;
    else link_reset_reg <= link_reset;
  end

  localparam NUM_CH = `YSL_NUM_CH;
  localparam BANKS = `YSL_BEAT_WORDS;
  localparam ENTRY_W = `YSL_TAG_W + `YSL_WORD_W;
  localparam BANK_DEPTH = NUM_CH * `YSL_RX_BUF_WORDS / BANKS;
  localparam BANK_AW = 10;
  localparam [9:0] TOKEN_WORDS = `YSL_TOKEN_WORDS;
  localparam [9:0] BUF_WORDS = `YSL_RX_BUF_WORDS;
  localparam [3:0] CUT_FIRST = 4'd2;  // link-reset cycle of channel 0's cut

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
  integer                      slot;
  integer                      other;

  always @(*) begin
    refused = {NUM_CH{1'b0}};
    for (slot = 0; slot < BANKS; slot = slot + 1) begin
      slot_chan = rxw_chan[slot*3+:3];
      offset    = 2'd0;
      for (other = 0; other < slot; other = other + 1) begin
        if (rxw_valid[other] && (rxw_chan[other*3+:3] == slot_chan)) begin
          offset = offset + 2'd1;
        end
      end
      slot_credit = outstanding_all[slot_chan*10+:10];
      slot_index[slot*9+:9] = wr_ptr_all[slot_chan*9+:9] + {7'd0, offset};
      slot_accept[slot] = rxw_valid[slot] && !link_reset_reg &&
          ((slot_credit[9:2] != 8'd0) || (offset < slot_credit[1:0]));
      if (rxw_valid[slot] && !link_reset_reg && !slot_accept[slot]) begin
        refused[slot_chan] = 1'b1;
      end
    end
  end

  // A frame beyond credit is refused over consecutive cycles, so only the first
  // cycle of each run raises the event and the frame counts once.
  always @(posedge clk) begin
    if (!rst_n) refused_reg <= {NUM_CH{1'b0}};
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
  reg [2:0] cut_chan_reg;  // pointer, count and open selects
  reg [2:0] cut_low_reg;  // copies for the two halves of the shadow entry mux
  reg [2:0] cut_high_reg;
  wire [3:0] reset_cycle_next = !link_reset_reg ? 4'd0 :
      (reset_cycle_reg != 4'hF) ? reset_cycle_reg + 4'd1 : reset_cycle_reg;
  wire [2:0] cut_chan_next = reset_cycle_next[2:0] - CUT_FIRST[2:0];
  wire             cut_active = link_reset_reg && (reset_cycle_reg >= CUT_FIRST) && (reset_cycle_reg < CUT_FIRST + 4'd8);
  wire [2:0] cut_chan = cut_chan_reg;
  wire [8:0] cut_index = wr_ptr_all[cut_chan*9+:9] - 9'd1;
  wire cut_open = cut_active && open_all[cut_chan];
  wire cut_in_ram = in_ram_all[cut_chan*10+:10] != 10'd0;
  localparam LOW_W = ENTRY_W / 2;
  wire [LOW_W-1:0] cut_low_entry = shadow_all[cut_low_reg*ENTRY_W+:LOW_W];
  wire [ENTRY_W-LOW_W-1:0] cut_high_entry = shadow_all[cut_high_reg*ENTRY_W+LOW_W+:ENTRY_W-LOW_W];
  wire [ENTRY_W-1:0] cut_entry = {cut_high_entry, cut_low_entry} | {2'b11, {(ENTRY_W - 2) {1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) reset_cycle_reg <= 4'd0;
    else reset_cycle_reg <= reset_cycle_next;
  end

  // The cut channel is registered with the cycle count, and each wide select
  // takes its own copy. The copies are kept apart because synthesis would merge
  // identical flops.
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) cut_chan_reg <= 3'd0 - CUT_FIRST[2:0];
    else cut_chan_reg <= cut_chan_next;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) cut_low_reg <= 3'd0 - CUT_FIRST[2:0];
    else cut_low_reg <= cut_chan_next;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) cut_high_reg <= 3'd0 - CUT_FIRST[2:0];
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
      slot_entry = {rxw_tag[slot*4+:4], rxw_data[slot*32+:32]};
      slot_addr  = {rxw_chan[slot*3+:3], index[8:2]};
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

  // WRITE STAGE
  reg [BANKS-1:0] wa_en_reg;
  reg [BANKS-1:0] wb_en_reg;
  reg [BANKS*BANK_AW-1:0] wa_addr_reg;
  reg [BANKS*ENTRY_W-1:0] wa_data_reg;
  reg [BANKS*BANK_AW-1:0] wb_addr_reg;
  reg [BANKS*ENTRY_W-1:0] wb_data_reg;
  wire [NUM_CH*3-1:0] accept_num_all;
  reg [NUM_CH*3-1:0] written_num_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wa_en_reg       <= {BANKS{1'b0}};
      wb_en_reg       <= {BANKS{1'b0}};
      written_num_reg <= {NUM_CH * 3{1'b0}};
    end else begin
      wa_en_reg       <= port_a_en;
      wb_en_reg       <= port_b_en;
      written_num_reg <= accept_num_all;
    end
  end

  wire ws_clk;

  ysl_clock_gate #(
      .FLOPS(2 * BANKS * (BANK_AW + ENTRY_W))
  ) u_ws_gate (
      .clk    (clk),
      .en     (|port_a_en),
      .test_en(cg_test_en),
      .gclk   (ws_clk)
  );

  always @(posedge ws_clk) begin
    wa_addr_reg <= port_a_addr;
    wa_data_reg <= port_a_data;
    wb_addr_reg <= port_b_addr;
    wb_data_reg <= port_b_data;
  end

  // FETCH ARBITER
  reg     [2:0] fetch_rr_reg;
  reg     [2:0] fetch_chan;
  reg           fetch_any;
  reg     [2:0] fetch_probe;
  integer       step;
  wire          fetch_block = link_reset_reg || (wb_en_reg != {BANKS{1'b0}});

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
  end

  wire [9:0] fetch_avail = in_ram_all[fetch_chan*10+:10];
  wire [2:0] fetch_num = (fetch_avail >= 10'd4) ? 3'd4 : fetch_avail[2:0];
  wire [8:0] fetch_ptr = fetch_ptr_all[fetch_chan*9+:9];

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

  reg       land_reg;
  reg [2:0] land_chan_reg;
  reg [2:0] land_slot_reg;
  reg [2:0] land_num_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_rr_reg  <= 3'd0;
      land_reg      <= 1'b0;
      land_chan_reg <= 3'd0;
      land_slot_reg <= 3'd0;
      land_num_reg  <= 3'd0;
    end else begin
      if (fetch_any) begin
        fetch_rr_reg <= fetch_chan;
      end
      land_reg      <= fetch_any;
      land_chan_reg <= fetch_chan;
      land_slot_reg <= fetch_ptr[2:0];
      land_num_reg  <= fetch_num;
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
          .clk(clk),
          .test_en(cg_test_en),
          .wr_en(wa_en_reg[bank_index]),
          .wr_addr(wa_addr_reg[bank_index*BANK_AW+:BANK_AW]),
          .wr_data(wa_data_reg[bank_index*ENTRY_W+:ENTRY_W]),
          .rd_en(wb_en_reg[bank_index] || fetch_bank_en[bank_index]),
          .rd_we(wb_en_reg[bank_index]),
          .rd_addr (wb_en_reg[bank_index] ? wb_addr_reg[bank_index*BANK_AW+:BANK_AW] :
                                             fetch_addr[bank_index*BANK_AW+:BANK_AW]),
          .rd_wdata(wb_data_reg[bank_index*ENTRY_W+:ENTRY_W]),
          .rd_data(bank_data[bank_index*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // CHANNELS
  reg [NUM_CH*3-1:0] accept_num;
  reg [NUM_CH-1:0] accept_any;
  reg [NUM_CH*ENTRY_W-1:0] accept_last;
  integer chan_index;

  always @(*) begin
    accept_num  = {NUM_CH * 3{1'b0}};
    accept_any  = {NUM_CH{1'b0}};
    accept_last = {NUM_CH * ENTRY_W{1'b0}};
    for (chan_index = 0; chan_index < NUM_CH; chan_index = chan_index + 1) begin
      for (slot = 0; slot < BANKS; slot = slot + 1) begin
        if (slot_accept[slot] && (rxw_chan[slot*3+:3] == chan_index[2:0])) begin
          accept_num[chan_index*3+:3]              = accept_num[chan_index*3+:3] + 3'd1;
          accept_any[chan_index]                   = 1'b1;
          accept_last[chan_index*ENTRY_W+:ENTRY_W] = {rxw_tag[slot*4+:4], rxw_data[slot*32+:32]};
        end
      end
    end
  end

  assign accept_num_all = accept_num;

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan = chan + 1) begin : g_chan
      localparam [2:0] CHAN = chan;

      reg [8:0] wr_ptr_reg;
      reg [8:0] fetch_ptr_reg;
      reg [9:0] in_ram_reg;  // written and not fetched
      reg [9:0] outstanding_reg;  // credit granted and not used
      reg [9:0] avail_reg;  // free space not yet granted
      reg fct_req_reg;
      reg open_reg;  // newest word written does not end its packet

      // Each channel's counters take a copy of their own
      reg link_reset_chan_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) link_reset_chan_reg <= 1'b0;
        else link_reset_chan_reg <= link_reset;
      end

      wire issue_here = fetch_any && (fetch_chan == CHAN);
      wire [2:0] issue_num = issue_here ? fetch_num : 3'd0;
      wire sent_here = fct_sent && (fct_sent_chan == {1'b0, CHAN});
      wire [2:0] accepted = accept_num[chan*3+:3];
      wire [3:0] held_next;  // fetched and not delivered
      wire [1:0] delivered;
      wire [9:0] in_ram_next = in_ram_reg + {7'd0, written_num_reg[chan*3+:3]} - {7'd0, issue_num};
      wire [9:0] avail_next = link_reset_chan_reg ? BUF_WORDS - in_ram_next - {6'd0, held_next} :
          avail_reg + {8'd0, delivered} - (sent_here ? TOKEN_WORDS : 10'd0);
      wire cut_here = cut_open && (cut_chan == CHAN);

      always @(posedge clk) begin
        if (!rst_n) begin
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
          outstanding_reg <= link_reset_chan_reg ? 10'd0 :
              outstanding_reg - {7'd0, accepted} + (sent_here ? TOKEN_WORDS : 10'd0);
          avail_reg <= avail_next;
          fct_req_reg <= link_up && !link_reset_chan_reg && (avail_next[9:6] != 4'd0);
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
          .rst_n     (rst_n),
          .cg_test_en(cg_test_en),
          .issue     (issue_here),
          .issue_num (fetch_num),
          .room      (room_all[chan]),
          .land      (land_reg && (land_chan_reg == CHAN)),
          .land_slot (land_slot_reg),
          .land_num  (land_num_reg),
          .land_data (bank_data),
          .held_next (held_next),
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
