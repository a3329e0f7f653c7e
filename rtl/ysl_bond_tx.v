// Bond TX: striping of beats over the lane set, marker beats and the empty-beat rule.
`include "ysl_defs.vh"
module ysl_bond_tx (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // lane sets
    input  wire [`YSL_LANE_MASK_W-1:0] tx_set,
    input  wire [`YSL_LANE_MASK_W-1:0] mark_set,
    input  wire [`YSL_LANE_MASK_W-1:0] mark_mask,
    input  wire                        mark_req,
    input  wire                        mark_hold,
    output wire                        mark_done,
    input  wire [  `YSL_NUM_LANES-1:0] lane_active,

    // beats from txfrm
    input  wire                     tx_beat_valid,
    input  wire [  `YSL_BEAT_W-1:0] tx_beat_data,
    input  wire [`YSL_BEAT_K_W-1:0] tx_beat_k,
    input  wire                     tx_beat_mark,
    output wire                     tx_beat_ready,

    // lanes
    output wire [              `YSL_NUM_LANES-1:0] ln_tx_valid,
    output wire [            `YSL_NUM_LANES*3-1:0] ln_tx_num,
    output wire [  `YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_tx_data,
    output wire [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_tx_k,
    input  wire [            `YSL_NUM_LANES*4-1:0] ln_tx_level
);

  localparam BEAT_ENTRY_W = `YSL_BEAT_W + `YSL_BEAT_K_W + 1;
  localparam LANE_ENTRY_W = `YSL_BEAT_W + `YSL_BEAT_K_W;
  localparam SELECT_COPIES = 3;

  // The level counts word pairs and arrives about ten core cycles late, in
  // which time a 6.25 Gb/s lane reads some 16 words. The queue limit follows
  // the measured drain rate, from 10 words up to 26 of the 32 at full rate,
  // so a slower lane holds no more than it needs.
  localparam [5:0] LEVEL_LIMIT = 6'd26;
  localparam [5:0] LEVEL_FLOOR = 6'd10;
  localparam [7:0] MARK_INTERVAL = 8'd255;
  localparam [8:0] EMPTY_INTERVAL = 9'd511;

  integer lane;
  integer slot;

  // RESET COPIES
  wire [1:0] reset_n;
  wire [1:0] link_copy;
  wire [1:0] clear;

  ysl_reset_copy #(
      .COPIES(2)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (reset_n)
  );

  ysl_reset_copy #(
      .COPIES(2)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  assign clear = ~reset_n | link_copy;

  // OUTPUT REGISTER STATE
  reg [  `YSL_NUM_LANES-1:0] out_valid_reg;
  reg [`YSL_NUM_LANES*3-1:0] out_num_reg;
  reg [                 2:0] out_words     [0:`YSL_NUM_LANES-1];

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      out_words[lane] = out_valid_reg[lane] ? out_num_reg[lane*3+:3] : 3'd0;
    end
  end

  // DRAIN RATE
  // Words drained from the lowest lane of the set over 16 cycles, from the
  // words written and the change of its level. The end of a window is taken
  // in one cycle, the drain in the next and the limit in the one after.
  reg  [3:0] window_reg;
  reg  [6:0] written_reg;
  reg  [6:0] written_total_reg;
  reg  [3:0] level_start_reg;
  reg  [3:0] level_first_reg;
  reg  [3:0] level_end_reg;
  reg  [7:0] drained_reg;
  reg  [5:0] limit_reg;
  reg  [3:0] ref_level;
  reg  [2:0] ref_written;
  wire [7:0] drained;
  wire [9:0] scaled;

  always @(*) begin
    ref_level   = 4'd0;
    ref_written = 3'd0;
    for (lane = `YSL_NUM_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (tx_set[lane]) begin
        ref_level   = ln_tx_level[lane*4+:4];
        ref_written = out_words[lane];
      end
    end
  end

  assign drained = {1'b0, written_total_reg} + {3'b000, level_first_reg, 1'b0} -
      {3'b000, level_end_reg, 1'b0};
  assign scaled = ({2'b00, drained_reg} + {drained_reg, 2'b00}) >> 3;

  always @(posedge clk) begin
    if (clear[0]) begin
      window_reg        <= 4'd0;
      written_reg       <= 7'd0;
      written_total_reg <= 7'd0;
      level_start_reg   <= 4'd0;
      level_first_reg   <= 4'd0;
      level_end_reg     <= 4'd0;
      drained_reg       <= 8'd0;
      limit_reg         <= LEVEL_LIMIT;
    end else begin
      window_reg <= window_reg + 4'd1;
      if (window_reg == 4'd15) begin
        written_reg       <= 7'd0;
        written_total_reg <= written_reg + {4'd0, ref_written};
        level_first_reg   <= level_start_reg;
        level_start_reg   <= ref_level;
        level_end_reg     <= ref_level;
      end else begin
        written_reg <= written_reg + {4'd0, ref_written};
      end
      if (window_reg == 4'd0) begin
        drained_reg <= drained[7] ? 8'd0 : drained;
      end
      if (window_reg == 4'd1) begin
        if (scaled >= {4'd0, LEVEL_LIMIT - LEVEL_FLOOR}) begin
          limit_reg <= LEVEL_LIMIT;
        end else begin
          limit_reg <= scaled[5:0] + LEVEL_FLOOR;
        end
      end
    end
  end

  // SET GEOMETRY
  reg [2:0] per_lane;
  reg [1:0] rank[0:`YSL_NUM_LANES-1];

  always @(*) begin
    case (tx_set)
      4'b1111: per_lane = 3'd1;
      4'b0011, 4'b1100, 4'b0101, 4'b1010, 4'b1001, 4'b0110: per_lane = 3'd2;
      default: per_lane = 3'd4;
    endcase
    rank[0] = 2'd0;
    for (lane = 1; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      rank[lane] = rank[lane-1] + {1'b0, tx_set[lane-1]};
    end
  end

  // LANE ROOM
  // The space left under the limit comes from bond's own flops, so the
  // late level from the lane meets only a four-bit compare.
  reg [`YSL_NUM_LANES-1:0] room;
  reg [`YSL_NUM_LANES-1:0] mark_room;
  reg [`YSL_NUM_LANES-1:0] queue_empty;
  reg [               6:0] beat_space;
  reg [               6:0] mark_space;
  reg [               3:0] level;

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      level = ln_tx_level[lane*4+:4];
      beat_space = {1'b0, limit_reg} - {4'd0, out_words[lane]} - {4'd0, per_lane};
      mark_space = {1'b0, limit_reg} - {4'd0, out_words[lane]} - 7'd1;
      room[lane] = !beat_space[6] && ({1'b0, level, 1'b0} <= beat_space[5:0]);
      mark_room[lane] = !mark_space[6] && ({1'b0, level, 1'b0} <= mark_space[5:0]);
      queue_empty[lane] = (level == 4'd0) && !out_valid_reg[lane];
    end
  end

  // INPUT AND SKID REGISTER
  // A beat that moves while the lanes lack room waits in the skid register,
  // and ready falls for as long as it is held there.
  reg                      skid_valid_reg;
  reg                      ready_reg;
  reg  [SELECT_COPIES-1:0] skid_select_reg;
  reg  [ BEAT_ENTRY_W-1:0] skid_reg;
  reg  [ BEAT_ENTRY_W-1:0] beat_entry;
  reg  [  `YSL_BEAT_W-1:0] beat_data;
  reg  [`YSL_BEAT_K_W-1:0] beat_k;
  reg                      beat_mark;
  wire                     take_in;
  wire                     beat_valid;
  wire                     send_beat;
  wire                     skid_load;
  wire                     skid_valid_next;
  wire                     skid_clk;
  wire [ BEAT_ENTRY_W-1:0] in_entry;

  assign take_in = tx_beat_valid && ready_reg;
  assign beat_valid = skid_valid_reg || take_in;
  assign in_entry = {tx_beat_mark, tx_beat_k, tx_beat_data};
  assign skid_load = take_in && !send_beat;
  assign skid_valid_next = beat_valid && !send_beat;

  // The skid select fans out over the whole beat, so it is held in copies.
  always @(*) begin
    for (slot = 0; slot < BEAT_ENTRY_W; slot = slot + 1) begin
      beat_entry[slot] = skid_select_reg[slot%SELECT_COPIES] ? skid_reg[slot] : in_entry[slot];
    end
    beat_data = beat_entry[`YSL_BEAT_W-1:0];
    beat_k    = beat_entry[`YSL_BEAT_W+:`YSL_BEAT_K_W];
    beat_mark = beat_entry[BEAT_ENTRY_W-1];
  end

  always @(posedge clk) begin
    if (clear[1]) begin
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
    end else begin
      skid_valid_reg <= skid_valid_next;
      ready_reg      <= !skid_valid_next;
    end
  end

  // Each copy has a kept block of its own, because synthesis merges the
  // bits of one block.
  genvar select_copy;
  generate
    for (
        select_copy = 0; select_copy < SELECT_COPIES; select_copy = select_copy + 1
    ) begin : g_select
      (* keep *)
      always @(posedge clk) begin
        if (clear[1]) begin
          skid_select_reg[select_copy] <= 1'b0;
        end else begin
          skid_select_reg[select_copy] <= skid_valid_next;
        end
      end
    end
  endgenerate

  ysl_clock_gate #(
      .FLOPS(BEAT_ENTRY_W)
  ) u_skid_gate (
      .clk    (clk),
      .en     (skid_load),
      .test_en(cg_test_en),
      .gclk   (skid_clk)
  );

  always @(posedge skid_clk) begin
    skid_reg <= in_entry;
  end

  // FLOW CONTROL
  // A lane that has left ACTIVE never holds the beat back, and its share
  // of the beat is dropped. While no lane of the set is ACTIVE the whole
  // beat is dropped here, because a lane that comes back in the cycle the
  // words reach it would otherwise take them ahead of any marker.
  reg  [               7:0] beats_since_mark_reg;
  reg  [               8:0] beats_since_empty_reg;
  reg  [               7:0] mark_count_reg;
  reg                       mark_sent_reg;
  reg                       restart_reg;  // the next beat follows a marker
  wire [`YSL_NUM_LANES-1:0] beat_lanes;
  wire [`YSL_NUM_LANES-1:0] mark_lanes;
  wire                      beat_room;
  wire                      mark_room_all;
  wire                      marks_even;
  wire                      need_mark;
  wire                      force_empty;
  wire                      send_mark;
  wire                      set_dead;

  assign beat_lanes = tx_set & lane_active;
  assign mark_lanes = mark_set & lane_active;
  assign beat_room = ((beat_lanes & room) == beat_lanes);
  assign mark_room_all = ((mark_lanes & mark_room) == mark_lanes);
  assign force_empty = (beats_since_empty_reg == EMPTY_INTERVAL);
  assign set_dead = ((tx_set & lane_active) == 4'd0);
  assign need_mark = mark_req || (beat_valid && ((restart_reg && !set_dead) ||
      (!mark_sent_reg && (beat_mark || (beats_since_mark_reg == MARK_INTERVAL)))));

  // A marker that brings lanes into the set waits until the lanes of the
  // current set have emptied their queues. They can hold up to 26 words that
  // the new lanes lack, and that lead would add to the line skew the receiver
  // covers. The new lanes are not waited for, because a lane that has just
  // woken can report a stale level for some cycles.
  assign marks_even = ((mark_lanes & ~tx_set) == 4'd0) ||
      ((mark_lanes & tx_set & ~queue_empty) == 4'd0);
  assign send_mark = need_mark && !force_empty && mark_room_all && marks_even && !mark_hold;
  assign send_beat = beat_valid && !need_mark && !force_empty && beat_room;

  always @(posedge clk) begin
    if (clear[0]) begin
      beats_since_mark_reg  <= 8'd0;
      beats_since_empty_reg <= 9'd0;
      mark_count_reg        <= 8'd0;
      mark_sent_reg         <= 1'b0;
      restart_reg           <= 1'b1;
    end else begin
      // After a reset, and after every lane of the set has left ACTIVE, the
      // far receiver is hunting, so the first beat follows a marker that
      // reached a lane. A marker sent while the set is dead counts only when
      // it switches to lanes that are ACTIVE.
      if (send_mark && (mark_lanes != 4'd0)) begin
        restart_reg <= 1'b0;
      end else if (set_dead) begin
        restart_reg <= 1'b1;
      end

      if (send_mark) begin
        beats_since_mark_reg <= 8'd0;
      end else if (send_beat && (beats_since_mark_reg != MARK_INTERVAL)) begin
        beats_since_mark_reg <= beats_since_mark_reg + 8'd1;
      end

      if (!send_mark && !send_beat) begin
        beats_since_empty_reg <= 9'd0;
      end else if (!force_empty) begin
        beats_since_empty_reg <= beats_since_empty_reg + 9'd1;
      end

      if (send_mark) begin
        mark_count_reg <= mark_count_reg + 8'd1;
      end

      if (send_beat) begin
        mark_sent_reg <= 1'b0;
      end else if (send_mark && beat_valid) begin
        mark_sent_reg <= 1'b1;
      end
    end
  end

  // LANE WORDS
  // Word 0 of a lane is the marker or its first share word. The other words
  // are always the share, which a marker write leaves unused.
  wire [                `YSL_WORD_W-1:0] mark_word;
  reg  [             `YSL_NUM_LANES-1:0] lane_valid;
  reg  [`YSL_NUM_LANES*LANE_ENTRY_W-1:0] lane_entry;
  reg  [                            1:0] first;
  reg  [                            1:0] pick;
  reg  [                `YSL_WORD_W-1:0] word;
  reg  [               `YSL_KFLAG_W-1:0] word_k;

  assign mark_word = {
    ~{`YSL_MARK_TAG, mark_mask}, mark_count_reg, `YSL_MARK_TAG, mark_mask, `YSL_KS_MARK
  };

  always @(*) begin
    lane_entry = {`YSL_NUM_LANES * LANE_ENTRY_W{1'b0}};
    first      = 2'd0;
    pick       = 2'd0;
    word       = {`YSL_WORD_W{1'b0}};
    word_k     = {`YSL_KFLAG_W{1'b0}};
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      lane_valid[lane] = send_mark ? mark_set[lane] : (send_beat && tx_set[lane] && !set_dead);
      case (per_lane)
        3'd1:    first = rank[lane];
        3'd2:    first = {rank[lane][0], 1'b0};
        default: first = 2'd0;
      endcase
      for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
        pick   = first + slot[1:0];
        word   = beat_data[pick*`YSL_WORD_W+:`YSL_WORD_W];
        word_k = beat_k[pick*`YSL_KFLAG_W+:`YSL_KFLAG_W];
        if ((slot == 0) && need_mark) begin
          word   = mark_word;
          word_k = `YSL_K_CTRL;
        end
        lane_entry[lane*LANE_ENTRY_W+slot*`YSL_WORD_W+:`YSL_WORD_W] = word;
        lane_entry[lane*LANE_ENTRY_W+`YSL_BEAT_W+slot*`YSL_KFLAG_W+:`YSL_KFLAG_W] = word_k;
      end
    end
  end

  // OUTPUT REGISTER
  // The lanes see the words one cycle after the decision, so the room above
  // counts the words held here as already written. The valid flags take
  // the reset inputs themselves, one cycle ahead of the copies, so no word
  // reaches a lane in any cycle in which this unit is in reset.
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      out_valid_reg <= {`YSL_NUM_LANES{1'b0}};
    end else begin
      out_valid_reg <= lane_valid;
    end
  end

  always @(posedge clk) begin
    if (clear[1]) begin
      out_num_reg <= {`YSL_NUM_LANES * 3{1'b0}};
    end else begin
      out_num_reg <= {`YSL_NUM_LANES{send_mark ? 3'd1 : per_lane}};
    end
  end

  genvar gate_lane;
  generate
    for (gate_lane = 0; gate_lane < `YSL_NUM_LANES; gate_lane = gate_lane + 1) begin : g_out
      wire                    out_clk;
      reg  [LANE_ENTRY_W-1:0] out_entry_reg;

      ysl_clock_gate #(
          .FLOPS(LANE_ENTRY_W)
      ) u_out_gate (
          .clk    (clk),
          .en     (lane_valid[gate_lane]),
          .test_en(cg_test_en),
          .gclk   (out_clk)
      );

      always @(posedge out_clk) begin
        out_entry_reg <= lane_entry[gate_lane*LANE_ENTRY_W+:LANE_ENTRY_W];
      end

      assign ln_tx_data[gate_lane*`YSL_BEAT_W+:`YSL_BEAT_W] = out_entry_reg[`YSL_BEAT_W-1:0];
      assign ln_tx_k[gate_lane*`YSL_BEAT_K_W+:`YSL_BEAT_K_W] =
          out_entry_reg[`YSL_BEAT_W+:`YSL_BEAT_K_W];
    end
  endgenerate

  assign tx_beat_ready = ready_reg;
  assign mark_done     = send_mark;
  assign ln_tx_valid   = out_valid_reg;
  assign ln_tx_num     = out_num_reg;

endmodule
