// Transmit buffers: shared RAM, far-end credit, frame readiness and reads.
`include "ysl_defs.vh"
module ysl_vcbuf_tx (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,

    // AXI4-Stream in
    input  wire [`YSL_NUM_CH*64-1:0] s_axis_tdata,
    input  wire [ `YSL_NUM_CH*8-1:0] s_axis_tkeep,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tlast,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tuser,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tvalid,
    output wire [   `YSL_NUM_CH-1:0] s_axis_tready,

    // config
    input wire [15:0] cfg_tx_wait,

    // frame source
    output wire [               `YSL_NUM_CH-1:0] tx_ready,
    output wire [             `YSL_NUM_CH*7-1:0] tx_len,
    input  wire                                  frm_start,
    input  wire [                           2:0] frm_start_chan,
    input  wire                                  frm_rd_en,
    input  wire [                           2:0] frm_rd_chan,
    input  wire [                           2:0] frm_rd_num,
    output wire                                  frm_rd_valid,
    output wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    output wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // far-end credit
    input wire       fct_rx_valid,
    input wire [3:0] fct_rx_chan,

    // status
    output wire [10:0] tx_occupancy,
    output wire        bad_tkeep,
    output wire        tx_discard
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
  localparam BANK_DEPTH = NUM_CH * `YSL_TX_BUF_WORDS / BANKS;
  localparam BANK_AW = 8;
  localparam [6:0] FRAME_MAX = `YSL_FRAME_MAX;
  localparam [9:0] TOKEN_WORDS = `YSL_TOKEN_WORDS;

  // STAGING
  wire [          NUM_CH-1:0] stage_eligible;
  wire [        NUM_CH*3-1:0] stage_num;
  wire [        NUM_CH*7-1:0] stage_ptr;
  wire [NUM_CH*4*ENTRY_W-1:0] stage_bank;
  wire [          NUM_CH-1:0] stage_bad;
  wire [          NUM_CH-1:0] write_grant;
  wire [        NUM_CH*4-1:0] free_num;

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan = chan + 1) begin : g_in
      ysl_vcbuf_txin u_in (
          .clk       (clk),
          .rst_n     (rst_n),
          .cg_test_en(cg_test_en),
          .s_tdata   (s_axis_tdata[chan*64+:64]),
          .s_tkeep   (s_axis_tkeep[chan*8+:8]),
          .s_tlast   (s_axis_tlast[chan]),
          .s_tuser   (s_axis_tuser[chan]),
          .s_tvalid  (s_axis_tvalid[chan]),
          .s_tready  (s_axis_tready[chan]),
          .grant     (write_grant[chan]),
          .free_num  (free_num[chan*4+:4]),
          .eligible  (stage_eligible[chan]),
          .drain_num (stage_num[chan*3+:3]),
          .wr_ptr    (stage_ptr[chan*7+:7]),
          .bank_entry(stage_bank[chan*4*ENTRY_W+:4*ENTRY_W]),
          .bad_tkeep (stage_bad[chan])
      );
    end
  endgenerate

  assign bad_tkeep = |stage_bad;

  // WRITE ARBITER
  // Round robin from the channel after the last winner. Each channel checks the
  // channels ahead of it side by side, so no probe chain runs through all eight.
  reg     [       2:0] write_rr_reg;
  reg     [NUM_CH-1:0] write_grant_vec;
  reg     [       2:0] write_chan;
  reg     [       2:0] ahead;
  reg     [       2:0] distance;
  reg                  blocked;
  integer              candidate;
  integer              other;

  always @(*) begin
    write_chan = 3'd0;
    for (candidate = 0; candidate < NUM_CH; candidate = candidate + 1) begin
      distance = candidate[2:0] - write_rr_reg - 3'd1;
      blocked  = 1'b0;
      for (other = 0; other < NUM_CH; other = other + 1) begin
        ahead = other[2:0] - write_rr_reg - 3'd1;
        if (stage_eligible[other] && (ahead < distance)) begin
          blocked = 1'b1;
        end
      end
      write_grant_vec[candidate] = stage_eligible[candidate] && !blocked;
      if (write_grant_vec[candidate]) begin
        write_chan = write_chan | candidate[2:0];
      end
    end
  end

  wire write_any = |stage_eligible;

  assign write_grant = write_grant_vec;

  // PICK
  // The granted channel's drain is latched here, and the bank enables,
  // addresses and packet end are formed from these flops in the next cycle.
  reg     [          2:0] write_num;
  reg     [          6:0] write_ptr;
  reg     [4*ENTRY_W-1:0] write_entries;
  integer                 pick;

  always @(*) begin
    write_num     = 3'd0;
    write_ptr     = 7'd0;
    write_entries = {(4 * ENTRY_W) {1'b0}};
    for (pick = 0; pick < NUM_CH; pick = pick + 1) begin
      if (write_grant_vec[pick]) begin
        write_num     = write_num | stage_num[pick*3+:3];
        write_ptr     = write_ptr | stage_ptr[pick*7+:7];
        write_entries = write_entries | stage_bank[pick*4*ENTRY_W+:4*ENTRY_W];
      end
    end
  end

  reg                     ws_valid_reg;
  reg [              2:0] ws_chan_reg;
  reg [              2:0] ws_num_reg;
  reg [              6:0] ws_ptr_reg;
  reg [BANKS*ENTRY_W-1:0] ws_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_rr_reg <= 3'd0;
      ws_valid_reg <= 1'b0;
      ws_chan_reg  <= 3'd0;
      ws_num_reg   <= 3'd0;
    end else begin
      if (write_any) begin
        write_rr_reg <= write_chan;
      end
      ws_valid_reg <= write_any;
      ws_chan_reg  <= write_chan;
      ws_num_reg   <= write_num;
    end
  end

  wire ws_clk;

  ysl_clock_gate #(
      .FLOPS(7 + BANKS * ENTRY_W)
  ) u_ws_gate (
      .clk    (clk),
      .en     (write_any),
      .test_en(cg_test_en),
      .gclk   (ws_clk)
  );

  always @(posedge ws_clk) begin
    ws_ptr_reg  <= write_ptr;
    ws_data_reg <= write_entries;
  end

  // WRITE STAGE
  reg     [        BANKS-1:0] ws_bank_en;
  reg     [BANKS*BANK_AW-1:0] ws_addr;
  reg                         ws_end;
  reg     [              1:0] ws_end_word;
  reg     [              1:0] write_offset;
  reg     [              1:0] bank_of_word;
  integer                     bank;
  integer                     word_index;

  always @(*) begin
    ws_end      = 1'b0;
    ws_end_word = 2'd0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      write_offset = bank[1:0] - ws_ptr_reg[1:0];
      ws_bank_en[bank] = ws_valid_reg && ({1'b0, write_offset} < ws_num_reg);
      ws_addr[bank*BANK_AW+:BANK_AW] = {
        ws_chan_reg, ws_ptr_reg[6:2] + {4'd0, (bank[1:0] < ws_ptr_reg[1:0])}
      };
    end
    for (word_index = 0; word_index < BANKS; word_index = word_index + 1) begin
      bank_of_word = ws_ptr_reg[1:0] + word_index[1:0];
      if (ws_data_reg[bank_of_word*ENTRY_W+`YSL_WORD_W+`YSL_TAG_LAST] &&
          (word_index[2:0] < ws_num_reg)) begin
        ws_end      = ws_valid_reg;
        ws_end_word = word_index[1:0];
      end
    end
  end

  wire    [         6:0] ws_end_pos = ws_ptr_reg + {5'd0, ws_end_word};

  // READ ISSUE
  // txfrm reads are never refused. The discard drain after a link reset uses
  // the cycles in which txfrm does not read.
  wire                   read_take = frm_rd_en && !link_reset_reg;
  wire    [NUM_CH*7-1:0] rd_ptr_all;
  wire    [NUM_CH*8-1:0] waiting_all;
  wire    [  NUM_CH-1:0] discard_all;
  reg     [         2:0] drain_chan;
  reg                    drain_any;
  reg     [         3:0] drain_issued_reg;
  integer                probe;

  always @(*) begin
    drain_any  = 1'b0;
    drain_chan = 3'd0;
    for (probe = NUM_CH - 1; probe >= 0; probe = probe - 1) begin
      if (discard_all[probe]) begin
        drain_any  = 1'b1;
        drain_chan = probe[2:0];
      end
    end
  end

  wire [7:0] drain_avail = waiting_all[drain_chan*8+:8] - {4'd0, drain_issued_reg};
  wire [2:0] drain_num = (drain_avail >= 8'd4) ? 3'd4 : drain_avail[2:0];
  wire drain_issue = !link_reset_reg && drain_any && !read_take && (drain_avail != 8'd0);
  wire read_issue = read_take || drain_issue;
  wire [2:0] issue_chan = read_take ? frm_rd_chan : drain_chan;
  wire [2:0] issue_num = read_take ? frm_rd_num : drain_num;
  wire [1:0] take_ptr = rd_ptr_all[frm_rd_chan*7+:2];
  wire [6:0] drain_ptr = rd_ptr_all[drain_chan*7+:7] + {3'd0, drain_issued_reg};
  wire [1:0] issue_rot = read_take ? take_ptr : drain_ptr[1:0];

  // A txfrm read takes the bank rows that its channel registered a cycle early,
  // so no add lies between frm_rd_chan and the RAM address.
  wire [NUM_CH*BANKS*5-1:0] row_all;
  wire [BANKS*5-1:0] take_row = row_all[frm_rd_chan*BANKS*5+:BANKS*5];
  reg [BANKS-1:0] read_bank_en;
  reg [BANKS*BANK_AW-1:0] read_addr;
  reg [1:0] take_offset;
  reg [1:0] drain_offset;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      take_offset  = bank[1:0] - take_ptr;
      drain_offset = bank[1:0] - drain_ptr[1:0];
      if (read_take) begin
        read_bank_en[bank] = {1'b0, take_offset} < frm_rd_num;
        read_addr[bank*BANK_AW+:BANK_AW] = {frm_rd_chan, take_row[bank*5+:5]};
      end else begin
        read_bank_en[bank] = drain_issue && ({1'b0, drain_offset} < drain_num);
        read_addr[bank*BANK_AW+:BANK_AW] = {
          drain_chan, drain_ptr[6:2] + {4'd0, (bank[1:0] < drain_ptr[1:0])}
        };
      end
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
          .wr_en   (ws_bank_en[bank_index]),
          .wr_addr (ws_addr[bank_index*BANK_AW+:BANK_AW]),
          .wr_data (ws_data_reg[bank_index*ENTRY_W+:ENTRY_W]),
          .rd_en   (read_bank_en[bank_index]),
          .rd_we   (1'b0),
          .rd_addr (read_addr[bank_index*BANK_AW+:BANK_AW]),
          .rd_wdata({ENTRY_W{1'b0}}),
          .rd_data (bank_data[bank_index*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // READ PIPELINE
  reg       r1_valid_reg;
  reg       r1_drain_reg;
  reg [2:0] r1_chan_reg;
  reg [1:0] r1_rot_reg;
  reg [2:0] r1_num_reg;
  reg       r2_valid_reg;
  reg       r2_drain_reg;
  reg [2:0] r2_chan_reg;
  reg [2*BANKS-1:0] r2_bank_reg;  // bank of each word, for the low half of its mux
  reg [2*BANKS-1:0] r2_bank_high_reg;  // the same, for the high half and the tag
  reg [2:0] r2_num_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
      r1_drain_reg <= 1'b0;
      r1_chan_reg  <= 3'd0;
      r1_rot_reg   <= 2'd0;
      r1_num_reg   <= 3'd0;
      r2_valid_reg <= 1'b0;
      r2_drain_reg <= 1'b0;
      r2_chan_reg  <= 3'd0;
      r2_bank_reg  <= {2 * BANKS{1'b0}};
      r2_num_reg   <= 3'd0;
    end else begin
      r1_valid_reg <= read_issue;
      r1_drain_reg <= !read_take;
      r1_chan_reg  <= issue_chan;
      r1_rot_reg   <= issue_rot;
      r1_num_reg   <= issue_num;
      r2_valid_reg <= r1_valid_reg;
      r2_drain_reg <= r1_drain_reg;
      r2_chan_reg  <= r1_chan_reg;
      r2_bank_reg  <= {r1_rot_reg + 2'd3, r1_rot_reg + 2'd2, r1_rot_reg + 2'd1, r1_rot_reg};
      r2_num_reg   <= r1_num_reg;
    end
  end

  // The high copy is kept apart because synthesis would merge identical flops
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) r2_bank_high_reg <= {2 * BANKS{1'b0}};
    else r2_bank_high_reg <= {r1_rot_reg + 2'd3, r1_rot_reg + 2'd2, r1_rot_reg + 2'd1, r1_rot_reg};
  end

  // RAM outputs go straight into this register, and the rotation to word
  // order follows it.
  wire                     r2_clk;
  reg  [BANKS*ENTRY_W-1:0] r2_data_reg;

  ysl_clock_gate #(
      .FLOPS(BANKS * ENTRY_W)
  ) u_r2_gate (
      .clk    (clk),
      .en     (r1_valid_reg),
      .test_en(cg_test_en),
      .gclk   (r2_clk)
  );

  always @(posedge r2_clk) begin
    r2_data_reg <= bank_data;
  end

  // WORD ORDER
  reg [`YSL_BEAT_W-1:0] word_data;
  reg [BANKS*`YSL_TAG_W-1:0] word_tag;
  reg [BANKS-1:0] word_last;
  reg [1:0] word_bank;
  reg [1:0] word_bank_high;
  integer word;

  always @(*) begin
    for (word = 0; word < BANKS; word = word + 1) begin
      word_bank = r2_bank_reg[word*2+:2];
      word_bank_high = r2_bank_high_reg[word*2+:2];
      if (word[2:0] < r2_num_reg) begin
        word_data[word*32+:16] = r2_data_reg[word_bank*ENTRY_W+:16];
        word_data[word*32+16+:16] = r2_data_reg[word_bank_high*ENTRY_W+16+:16];
        word_tag[word*4+:4] = r2_data_reg[word_bank_high*ENTRY_W+32+:4];
      end else begin
        word_data[word*32+:32] = 32'd0;
        word_tag[word*4+:4]    = 4'd0;
      end
      word_last[word] = word_tag[word*4+`YSL_TAG_LAST];
    end
  end

  assign frm_rd_valid = r2_valid_reg && !r2_drain_reg;
  assign frm_rd_data  = word_data;
  assign frm_rd_tag   = word_tag;

  // Last word of a txfrm read, and the first packet end of a drain read.
  wire       read_done = frm_rd_valid;
  wire       read_open = !word_last[r2_num_reg[1:0]-2'd1];
  reg        drain_found;
  reg  [2:0] drain_count;

  always @(*) begin
    drain_found = 1'b0;
    drain_count = r2_num_reg;
    for (word = BANKS - 1; word >= 0; word = word - 1) begin
      if (word_last[word]) begin
        drain_found = 1'b1;
        drain_count = word[2:0] + 3'd1;
      end
    end
  end

  wire drain_take = r2_valid_reg && r2_drain_reg && !link_reset_reg && discard_all[r2_chan_reg];
  wire drain_done = drain_take && drain_found;

  assign tx_discard = drain_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_issued_reg <= 4'd0;
    end else if (link_reset_reg || drain_done) begin
      drain_issued_reg <= 4'd0;
    end else begin
      drain_issued_reg <= drain_issued_reg + (drain_issue ? {1'b0, drain_num} : 4'd0) -
          (drain_take ? {1'b0, r2_num_reg} : 4'd0);
    end
  end

  // CHANNEL STATE
  wire [  NUM_CH-1:0] ready_all;
  wire [NUM_CH*7-1:0] len_all;

  generate
    for (chan = 0; chan < NUM_CH; chan = chan + 1) begin : g_chan
      localparam [2:0] CHAN = chan;

      reg [6:0] rd_ptr_reg;
      reg [BANKS*5-1:0] row_reg;  // row of the next word in each bank
      integer row_bank;
      reg [6:0] assign_ptr_reg;
      reg [7:0] ram_count_reg;  // written and not read
      reg [7:0] waiting_reg;  // written and not given to a frame
      reg [9:0] credit_reg;
      reg [6:0] end_pos_reg;  // newest packet end written
      reg end_flag_reg;  // a packet end is waiting
      reg [15:0] timer_reg;
      reg sent_open_reg;  // last word read was not a packet end
      reg discard_reg;
      reg ready_reg;
      reg [6:0] len_reg;

      // Each channel's counters take a copy of their own
      reg link_reset_chan_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) link_reset_chan_reg <= 1'b0;
        else link_reset_chan_reg <= link_reset;
      end

      wire start_here = frm_start && (frm_start_chan == CHAN) && !link_reset_chan_reg;
      wire read_here = read_take && (frm_rd_chan == CHAN);
      wire write_here = ws_valid_reg && (ws_chan_reg == CHAN);
      wire fct_here = fct_rx_valid && (fct_rx_chan == {1'b0, CHAN}) && !link_reset_chan_reg;
      wire drain_here = drain_take && (r2_chan_reg == CHAN);
      wire result_here = read_done && (r2_chan_reg == CHAN);

      wire [2:0] read_num = read_here ? frm_rd_num : 3'd0;
      wire [2:0] drain_num_here = drain_here ? drain_count : 3'd0;
      wire [6:0] rd_ptr_next = rd_ptr_reg + {4'd0, read_num} + {4'd0, drain_num_here};
      wire [2:0] write_num_here = write_here ? ws_num_reg : 3'd0;
      wire [6:0] take_len = start_here ? len_reg : {4'd0, drain_num_here};
      wire [6:0] end_distance = end_pos_reg - assign_ptr_reg;
      wire end_taken = end_flag_reg && (end_distance < take_len);

      // Base values count every start but not this cycle's writes and
      // tokens, which the next cycle reflects.
      wire [7:0] waiting_base = waiting_reg - {1'b0, take_len};
      wire [9:0] credit_base = credit_reg - (start_here ? {3'd0, len_reg} : 10'd0);
      wire end_base = end_flag_reg && !end_taken;
      wire aged = timer_reg >= cfg_tx_wait;
      wire [6:0] waiting_cap = (waiting_base[7:6] != 2'b00) ? FRAME_MAX : {1'b0, waiting_base[5:0]};
      wire [6:0] credit_cap = (credit_base[9:6] != 4'd0) ? FRAME_MAX : {1'b0, credit_base[5:0]};
      wire [6:0] len_next = (waiting_cap < credit_cap) ? waiting_cap : credit_cap;
      wire        ready_next = link_up && !link_reset_chan_reg && !discard_reg && (waiting_base != 8'd0) &&
          (credit_base != 10'd0) && ((waiting_base[7:6] != 2'b00) || end_base || aged);

      always @(posedge clk) begin
        if (!rst_n) begin
          rd_ptr_reg     <= 7'd0;
          row_reg        <= {BANKS * 5{1'b0}};
          assign_ptr_reg <= 7'd0;
          ram_count_reg  <= 8'd0;
          waiting_reg    <= 8'd0;
          credit_reg     <= 10'd0;
          end_pos_reg    <= 7'd0;
          end_flag_reg   <= 1'b0;
          timer_reg      <= 16'd0;
          sent_open_reg  <= 1'b0;
          discard_reg    <= 1'b0;
          ready_reg      <= 1'b0;
          len_reg        <= 7'd0;
        end else begin
          rd_ptr_reg <= rd_ptr_next;
          for (row_bank = 0; row_bank < BANKS; row_bank = row_bank + 1) begin
            row_reg[row_bank*5+:5] <= rd_ptr_next[6:2] + {4'd0, (row_bank[1:0] < rd_ptr_next[1:0])};
          end
          ram_count_reg <= ram_count_reg + {5'd0, write_num_here} - {5'd0, read_num} - {5'd0, drain_num_here};
          timer_reg     <= (waiting_base == 8'd0) ? 16'd0 : timer_reg + {15'd0, (timer_reg != 16'hFFFF)};
          ready_reg <= ready_next;
          len_reg <= len_next;

          if (result_here) begin
            sent_open_reg <= read_open;
          end else if (drain_here && drain_found) begin
            sent_open_reg <= 1'b0;
          end

          // Unread words of an open frame go back to waiting at a link reset,
          // and a packet cut after its first words is drained.
          if (link_reset_chan_reg) begin
            assign_ptr_reg <= rd_ptr_reg;
            waiting_reg    <= ram_count_reg + {5'd0, write_num_here};
            credit_reg     <= 10'd0;
            // A read issued just before the reset can still return the packet end,
            // and then nothing of this packet is left to discard.
            discard_reg    <= result_here ? read_open : (discard_reg || sent_open_reg);
          end else begin
            assign_ptr_reg <= assign_ptr_reg + take_len;
            waiting_reg    <= waiting_base + {5'd0, write_num_here};
            credit_reg     <= credit_base + (fct_here ? TOKEN_WORDS : 10'd0);
            if (drain_here && drain_found) begin
              discard_reg <= 1'b0;
            end
          end

          if (write_here && ws_end) begin
            end_flag_reg <= 1'b1;
            end_pos_reg  <= ws_end_pos;
          end else if (link_reset_chan_reg && (assign_ptr_reg != rd_ptr_reg)) begin
            end_flag_reg <= 1'b1;
            if (!end_flag_reg) begin
              end_pos_reg <= assign_ptr_reg - 7'd1;
            end
          end else begin
            end_flag_reg <= end_base;
          end
        end
      end

      assign rd_ptr_all[chan*7+:7]  = rd_ptr_reg;
      assign row_all[chan*BANKS*5+:BANKS*5] = row_reg;
      assign waiting_all[chan*8+:8] = waiting_reg;
      assign discard_all[chan]      = discard_reg;
      assign ready_all[chan]        = ready_reg;
      assign len_all[chan*7+:7]     = len_reg;
      assign free_num[chan*4+:4]    = {1'b0, read_num} + {1'b0, drain_num_here};
    end
  endgenerate

  assign tx_ready = ready_all;
  assign tx_len   = len_all;

  // OCCUPANCY
  reg  [10:0] occupancy_reg;
  wire [ 2:0] drained_words = drain_take ? drain_count : 3'd0;
  wire [ 2:0] read_words = read_take ? frm_rd_num : 3'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy_reg <= 11'd0;
    end else begin
      occupancy_reg <= occupancy_reg + {8'd0, ws_num_reg} - {8'd0, read_words} - {8'd0, drained_words};
    end
  end

  assign tx_occupancy = occupancy_reg;

endmodule
