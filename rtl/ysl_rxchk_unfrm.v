// Receive check UNFRM stage: frame tracking, framing errors and hold-buffer writes.
`include "ysl_defs.vh"
module ysl_rxchk_unfrm (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // sub-beats from DEMUX
    input wire                       dm_valid,
    input wire                       dm_break,
    input wire [    `YSL_BEAT_W-1:0] dm_words,
    input wire [`YSL_BEAT_WORDS-1:0] dm_data,
    input wire [`YSL_BEAT_WORDS-1:0] dm_sdf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_sbf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_eop,
    input wire [`YSL_BEAT_WORDS-1:0] dm_edf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_ebf,
    input wire [`YSL_BEAT_WORDS-1:0] dm_scw,
    input wire [`YSL_BEAT_WORDS-1:0] dm_invalid,

    // hold buffer state
    input wire [7:0] hold_rd_ptr,
    input wire [1:0] desc_step,

    // items to ANLS
    output reg                        un_valid,
    output reg  [                2:0] un_err,         // before, between and after the items
    output reg                        un_has_frame,
    output reg                        un_has_ctrl,
    output reg                        un_ctrl_first,
    output reg                        un_frame_bc,
    output reg  [                1:0] un_end_pos,
    output reg  [                1:0] un_ctrl_pos,
    output reg  [`YSL_BEAT_WORDS-1:0] un_seg1_mask,
    output reg                        un_seg1_fresh,
    output reg  [`YSL_BEAT_WORDS-1:0] un_seg2_mask,
    output wire [    `YSL_BEAT_W-1:0] un_words,
    output wire [               63:0] un_bc_msg,

    // hold buffer writes
    output reg  [                                         2:0] un_wr_count,
    output reg  [                                         7:0] un_wr_base,
    output wire [`YSL_BEAT_WORDS*(`YSL_WORD_W+`YSL_TAG_W)-1:0] un_wr_entries,
    output reg                                                 un_desc_push,
    output reg  [                                         2:0] un_desc_off,
    output reg  [                                         2:0] un_desc_chan,

    output reg un_ev_framing,
    output reg un_ev_code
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

  localparam WORDS = `YSL_BEAT_WORDS;
  localparam ENTRY_W = `YSL_WORD_W + `YSL_TAG_W;
  localparam HOLD_WORDS = 128;
  localparam [7:0] HOLD_LIMIT = HOLD_WORDS - WORDS;  // occupancy that still takes a full sub-beat
  localparam [5:0] DESC_DEPTH = 6'd32;
  localparam [6:0] FRAME_MAX = `YSL_FRAME_MAX;

  // FRAME KINDS
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_DATA = 2'd1;
  localparam [1:0] KIND_BC = 2'd2;
  localparam [1:0] KIND_IDLE = 2'd3;

  localparam [`YSL_TAG_W-1:0] TAG_FULL_WORD = 4'b0011;

  // FRAME STATE
  reg     [        1:0] kind_reg;
  reg                   bad_reg;
  reg     [        6:0] count_reg;
  reg                   last_data_reg;
  reg     [        2:0] chan_reg;
  reg                   pend_valid_reg;
  reg     [        7:0] start_reg;
  reg     [        7:0] wr_ptr_reg;
  reg     [        5:0] desc_level_reg;

  wire    [       31:0] pend_data;
  wire    [       63:0] bc_state;

  // WALK
  reg     [        1:0] kind;
  reg                   bad;
  reg     [        6:0] count;
  reg                   last_data;
  reg     [        2:0] chan;
  reg                   pend_valid;
  reg     [       31:0] pend_word;
  reg                   pend_load;
  reg     [       63:0] bc_msg;
  reg     [       63:0] bc_done;  // message of the frame that ended in this sub-beat
  reg                   bc_load;
  reg     [        7:0] base;
  reg     [        2:0] wr_count;
  reg                   start_in_beat;
  reg     [        2:0] start_count;
  reg     [ENTRY_W-1:0] entry                                                          [0:WORDS-1];
  reg     [        1:0] items;
  reg     [        2:0] err;
  reg                   has_frame;
  reg                   has_ctrl;
  reg                   ctrl_first;
  reg                   frame_bc;
  reg     [        1:0] end_pos;
  reg     [        1:0] ctrl_pos;
  reg     [  WORDS-1:0] cur_mask;
  reg                   cur_fresh;
  reg     [  WORDS-1:0] seg1_mask;
  reg                   seg1_fresh;
  reg     [  WORDS-1:0] seg2_mask;
  reg                   end_seen;
  reg                   desc_push;
  reg     [        2:0] desc_off;
  reg     [        2:0] desc_chan;
  reg                   ev_framing;
  reg                   ev_code;
  reg     [       31:0] w;

  wire    [        7:0] hold_level = wr_ptr_reg - hold_rd_ptr;
  wire                  hold_full = (hold_level > HOLD_LIMIT);
  // The level counter takes the release step a cycle late, so it runs
  // ahead of the true level by exactly that step, which the compare adds.
  wire                  desc_full = (desc_level_reg == DESC_DEPTH + {4'd0, desc_step});

  integer               index;
  integer               entry_slot;

  // Error at the current place in wire order
  task automatic raise_error;
    begin
      err[items] = 1'b1;
    end
  endtask

  // Drop the open data or broadcast frame and give back its words
  task automatic discard_frame;
    begin
      if (kind == KIND_DATA || kind == KIND_BC) begin
        pend_valid = 1'b0;
        if (start_in_beat) begin
          wr_count = start_count;
        end else begin
          base     = start_reg;
          wr_count = 3'd0;
        end
      end
      cur_mask = {WORDS{1'b0}};
      kind     = KIND_NONE;
    end
  endtask

  task automatic emit;
    input [31:0] data;
    input [`YSL_TAG_W-1:0] tag;
    begin
      if (hold_full) begin
        ev_framing = 1'b1;
        raise_error;
        bad = 1'b1;
      end else begin
        entry[wr_count[1:0]] = {tag, data};
        wr_count             = wr_count + 3'd1;
      end
    end
  endtask

  task automatic open_frame;
    input [1:0] new_kind;
    input [2:0] new_chan;
    input [1:0] position;
    begin
      kind               = new_kind;
      bad                = 1'b0;
      count              = 7'd0;
      last_data          = 1'b0;
      chan               = new_chan;
      start_in_beat      = 1'b1;
      start_count        = wr_count;
      cur_mask           = {WORDS{1'b0}};
      cur_mask[position] = 1'b1;
      cur_fresh          = 1'b1;
    end
  endtask

  task automatic add_item_frame;
    input is_bc;
    input [1:0] position;
    begin
      has_frame          = 1'b1;
      frame_bc           = is_bc;
      end_pos            = position;
      items              = items + 2'd1;
      cur_mask[position] = 1'b1;
      seg1_mask          = cur_mask;
      seg1_fresh         = cur_fresh;
      end_seen           = 1'b1;
      cur_mask           = {WORDS{1'b0}};
      kind               = KIND_NONE;
    end
  endtask

  task automatic add_item_ctrl;
    input [1:0] position;
    begin
      has_ctrl   = 1'b1;
      ctrl_first = !has_frame;
      ctrl_pos   = position;
      items      = items + 2'd1;
    end
  endtask

  always @* begin
    kind          = kind_reg;
    bad           = bad_reg;
    count         = count_reg;
    last_data     = last_data_reg;
    chan          = chan_reg;
    pend_valid    = pend_valid_reg;
    pend_word     = pend_data;
    pend_load     = 1'b0;
    bc_msg        = bc_state;
    bc_done       = bc_state;
    bc_load       = 1'b0;
    base          = wr_ptr_reg;
    wr_count      = 3'd0;
    start_in_beat = 1'b0;
    start_count   = 3'd0;
    for (index = 0; index < WORDS; index = index + 1) begin
      entry[index] = {ENTRY_W{1'b0}};
    end
    items      = 2'd0;
    err        = 3'b000;
    has_frame  = 1'b0;
    has_ctrl   = 1'b0;
    ctrl_first = 1'b0;
    frame_bc   = 1'b0;
    end_pos    = 2'd0;
    ctrl_pos   = 2'd0;
    cur_mask   = {WORDS{1'b0}};
    cur_fresh  = 1'b0;
    seg1_mask  = {WORDS{1'b0}};
    seg1_fresh = 1'b0;
    seg2_mask  = {WORDS{1'b0}};
    end_seen   = 1'b0;
    desc_push  = 1'b0;
    desc_off   = 3'd0;
    desc_chan  = 3'd0;
    ev_framing = 1'b0;
    ev_code    = 1'b0;
    w          = 32'd0;

    if (dm_valid) begin

      // break from bond
      if (dm_break) begin
        raise_error;
        discard_frame;
      end

      for (index = 0; index < WORDS; index = index + 1) begin
        w = dm_words[index*32+:32];

        // data word
        if (dm_data[index]) begin
          case (kind)
            KIND_NONE: begin
              ev_framing = 1'b1;
              raise_error;
            end
            KIND_IDLE: begin
              count = count + 7'd1;
              if (count == `YSL_IDLE_WORDS) begin
                kind = KIND_NONE;
              end
            end
            KIND_DATA: begin
              if (!bad) begin
                if (count == FRAME_MAX) begin
                  ev_framing = 1'b1;
                  raise_error;
                  bad = 1'b1;
                end else begin
                  if (pend_valid) begin
                    emit(pend_word, TAG_FULL_WORD);
                  end
                  pend_valid      = 1'b1;
                  pend_word       = w;
                  pend_load       = 1'b1;
                  count           = count + 7'd1;
                  last_data       = 1'b1;
                  cur_mask[index] = 1'b1;
                end
              end
            end
            default: begin
              if (!bad) begin
                if (count == 7'd2) begin
                  ev_framing = 1'b1;
                  raise_error;
                  bad = 1'b1;
                end else begin
                  if (count[0]) begin
                    bc_msg[63:32] = w;
                  end else begin
                    bc_msg[31:0] = w;
                  end
                  bc_load = 1'b1;
                  count = count + 7'd1;
                  cur_mask[index] = 1'b1;
                end
              end
            end
          endcase
        end

        // end of packet
        if (dm_eop[index]) begin
          if (kind == KIND_DATA && !bad && last_data) begin
            emit(pend_word, {1'b1, w[16+`YSL_EOP_ERR_BIT], w[17:16] - 2'd1});
            pend_valid = 1'b0;
            last_data = 1'b0;
            cur_mask[index] = 1'b1;
          end else if ((kind == KIND_DATA || kind == KIND_BC) && bad) begin
            cur_mask[index] = 1'b1;
          end else if (kind == KIND_DATA || kind == KIND_BC) begin
            ev_framing = 1'b1;
            raise_error;
            bad = 1'b1;
          end else begin
            ev_framing = 1'b1;
            raise_error;
            kind = KIND_NONE;
          end
        end

        // frame starts
        if (dm_sdf[index] || dm_sbf[index]) begin
          if ((kind == KIND_DATA || kind == KIND_BC) && !bad) begin
            ev_framing = 1'b1;
            raise_error;
          end
          discard_frame;
          open_frame(dm_sdf[index] ? KIND_DATA : KIND_BC, w[18:16], index[1:0]);
        end

        // data frame end
        if (dm_edf[index]) begin
          if (kind == KIND_DATA && !bad && count != 7'd0) begin
            if (pend_valid) begin
              emit(pend_word, TAG_FULL_WORD);
              pend_valid = 1'b0;
            end
            if (desc_full) begin
              ev_framing = 1'b1;
              raise_error;
              bad = 1'b1;
            end
          end
          if (kind == KIND_DATA && !bad && count != 7'd0) begin
            desc_push = 1'b1;
            desc_off  = wr_count;
            desc_chan = chan;
            add_item_frame(1'b0, index[1:0]);
          end else begin
            if (!(kind == KIND_DATA && bad)) begin
              ev_framing = 1'b1;
              raise_error;
            end
            discard_frame;
          end
        end

        // broadcast frame end
        if (dm_ebf[index]) begin
          if (kind == KIND_BC && !bad && count == 7'd2) begin
            bc_done = bc_msg;
            add_item_frame(1'b1, index[1:0]);
          end else begin
            if (!(kind == KIND_BC && bad)) begin
              ev_framing = 1'b1;
              raise_error;
            end
            discard_frame;
          end
        end

        // single-word controls
        if (dm_scw[index]) begin
          if (w[15:12] == `YSL_SCW_SIF) begin
            if ((kind == KIND_DATA || kind == KIND_BC) && !bad) begin
              ev_framing = 1'b1;
              raise_error;
            end
            discard_frame;
            kind  = KIND_IDLE;
            count = 7'd0;
          end else if (w[15:12] == `YSL_SCW_RETRY) begin
            discard_frame;
          end
          add_item_ctrl(index[1:0]);
        end

        // invalid word
        if (dm_invalid[index]) begin
          ev_code = 1'b1;
          if ((kind == KIND_DATA || kind == KIND_BC) && !bad) begin
            raise_error;
            bad = 1'b1;
          end else if (kind == KIND_IDLE) begin
            raise_error;
            count = count + 7'd1;
            if (count == `YSL_IDLE_WORDS) begin
              kind = KIND_NONE;
            end
          end
        end
      end

      // CRC segments
      if (end_seen) begin
        seg2_mask = cur_mask;
      end else begin
        seg1_mask  = cur_mask;
        seg1_fresh = cur_fresh;
      end
    end
  end

  // STATE UPDATE
  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      desc_level_reg <= 6'd0;
    end else begin
      desc_level_reg <= desc_level_reg + {5'd0, desc_push} - {4'd0, desc_step};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      kind_reg       <= KIND_NONE;
      bad_reg        <= 1'b0;
      count_reg      <= 7'd0;
      last_data_reg  <= 1'b0;
      chan_reg       <= 3'd0;
      pend_valid_reg <= 1'b0;
      start_reg      <= 8'd0;
      wr_ptr_reg     <= 8'd0;
    end else if (dm_valid) begin
      kind_reg       <= kind;
      bad_reg        <= bad;
      count_reg      <= count;
      last_data_reg  <= last_data;
      chan_reg       <= chan;
      pend_valid_reg <= pend_valid;
      start_reg      <= start_in_beat ? base + {5'd0, start_count} : start_reg;
      wr_ptr_reg     <= base + {5'd0, wr_count};
    end
  end

  // PENDING WORD AND BROADCAST MESSAGE
  // The last data word waits here until the next frame word shows whether
  // an EOP follows it, so every word is written with its final tag.
  wire        pend_clk;
  wire        bc_clk;
  reg  [31:0] pend_data_reg;
  reg  [63:0] bc_state_reg;

  ysl_clock_gate #(
      .FLOPS(32)
  ) u_pend_gate (
      .clk    (clk),
      .en     (pend_load),
      .test_en(cg_test_en),
      .gclk   (pend_clk)
  );

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_bc_gate (
      .clk    (clk),
      .en     (bc_load),
      .test_en(cg_test_en),
      .gclk   (bc_clk)
  );

  always @(posedge pend_clk) begin
    pend_data_reg <= pend_word;
  end

  always @(posedge bc_clk) begin
    bc_state_reg <= bc_msg;
  end

  assign pend_data = pend_data_reg;
  assign bc_state  = bc_state_reg;

  // OUTPUT REGISTER
  wire                     out_clk;
  wire                     entry_clk;
  wire                     bc_out_clk;
  reg  [  `YSL_BEAT_W-1:0] words_reg;
  reg  [WORDS*ENTRY_W-1:0] entries_reg;
  reg  [             63:0] bc_out_reg;
  reg  [WORDS*ENTRY_W-1:0] entries_flat;

  always @* begin
    for (entry_slot = 0; entry_slot < WORDS; entry_slot = entry_slot + 1) begin
      entries_flat[entry_slot*ENTRY_W+:ENTRY_W] = entry[entry_slot];
    end
  end

  ysl_clock_gate #(
      .FLOPS(`YSL_BEAT_W)
  ) u_words_gate (
      .clk(clk),
      .en     (dm_valid && (has_frame || has_ctrl || seg1_mask != {WORDS{1'b0}} ||
                            seg2_mask != {WORDS{1'b0}})),
      .test_en(cg_test_en),
      .gclk(out_clk)
  );

  ysl_clock_gate #(
      .FLOPS(WORDS * ENTRY_W)
  ) u_entry_gate (
      .clk    (clk),
      .en     (dm_valid && (wr_count != 3'd0)),
      .test_en(cg_test_en),
      .gclk   (entry_clk)
  );

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_bc_out_gate (
      .clk    (clk),
      .en     (dm_valid && has_frame && frame_bc),
      .test_en(cg_test_en),
      .gclk   (bc_out_clk)
  );

  always @(posedge out_clk) begin
    words_reg <= dm_words;
  end

  always @(posedge entry_clk) begin
    entries_reg <= entries_flat;
  end

  always @(posedge bc_out_clk) begin
    bc_out_reg <= bc_done;
  end

  assign un_words      = words_reg;
  assign un_wr_entries = entries_reg;
  assign un_bc_msg     = bc_out_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      un_valid      <= 1'b0;
      un_err        <= 3'b000;
      un_has_frame  <= 1'b0;
      un_has_ctrl   <= 1'b0;
      un_ctrl_first <= 1'b0;
      un_frame_bc   <= 1'b0;
      un_end_pos    <= 2'd0;
      un_ctrl_pos   <= 2'd0;
      un_seg1_mask  <= {WORDS{1'b0}};
      un_seg1_fresh <= 1'b0;
      un_seg2_mask  <= {WORDS{1'b0}};
      un_wr_count   <= 3'd0;
      un_wr_base    <= 8'd0;
      un_desc_push  <= 1'b0;
      un_desc_off   <= 3'd0;
      un_desc_chan  <= 3'd0;
      un_ev_framing <= 1'b0;
      un_ev_code    <= 1'b0;
    end else begin
      un_valid      <= dm_valid;
      un_err        <= err;
      un_has_frame  <= has_frame;
      un_has_ctrl   <= has_ctrl;
      un_ctrl_first <= ctrl_first;
      un_frame_bc   <= frame_bc;
      un_end_pos    <= end_pos;
      un_ctrl_pos   <= ctrl_pos;
      un_seg1_mask  <= seg1_mask;
      un_seg1_fresh <= seg1_fresh;
      un_seg2_mask  <= seg2_mask;
      un_wr_count   <= wr_count;
      un_wr_base    <= base;
      un_desc_push  <= desc_push;
      un_desc_off   <= desc_off;
      un_desc_chan  <= desc_chan;
      un_ev_framing <= ev_framing;
      un_ev_code    <= ev_code;
    end
  end

endmodule
