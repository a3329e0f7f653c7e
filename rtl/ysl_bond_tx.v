// Bond TX: striping of beats over the lane set, marker beats and the empty-beat rule.
`include "ysl_defs.vh"
module ysl_bond_tx (
    input wire clk,
    input wire rst_n,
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

  // LINK RESET COPY
  // Every module takes its own copy one flop after mgmt, so all copies agree in every cycle.
  // The keep attribute stops synthesis from merging the identical copies into one net.
  reg link_reset_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) link_reset_reg <= 1'b0;
    else link_reset_reg <= link_reset;
  end

  // The level counts word pairs and arrives about ten core cycles late, in
  // which time a 6.25 Gb/s lane reads some 16 words. The queue limit follows
  // the measured drain rate, from 10 words up to 26 of the 32 at full rate,
  // so a slower lane holds no more than it needs.
  localparam [5:0] LEVEL_LIMIT = 6'd26;
  localparam [5:0] LEVEL_FLOOR = 6'd10;
  localparam [7:0] MARK_INTERVAL = 8'd255;
  localparam [8:0] EMPTY_INTERVAL = 9'd511;

  integer        lane;

  // DRAIN RATE
  // Words drained from the lowest lane of the set over 16 cycles, from the
  // words written and the change of its level.
  reg     [ 3:0] window_reg;
  reg     [ 6:0] written_reg;
  reg     [ 3:0] level_start_reg;
  reg     [ 5:0] limit_reg;
  reg     [ 3:0] ref_level;
  reg     [ 2:0] ref_written;
  wire    [ 7:0] drained;
  wire    [10:0] scaled;

  always @(*) begin
    ref_level   = 4'd0;
    ref_written = 3'd0;
    for (lane = `YSL_NUM_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (tx_set[lane]) begin
        ref_level   = ln_tx_level[lane*4+:4];
        ref_written = ln_tx_valid[lane] ? ln_tx_num[lane*3+:3] : 3'd0;
      end
    end
  end

  assign drained = {1'b0, written_reg} + {3'b000, level_start_reg, 1'b0} - {3'b000, ref_level, 1'b0};
  assign scaled = drained[7] ? 11'd0 : (({3'b000, drained} + {1'b0, drained, 2'b00}) >> 3);

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      window_reg      <= 4'd0;
      written_reg     <= 7'd0;
      level_start_reg <= 4'd0;
      limit_reg       <= LEVEL_LIMIT;
    end else begin
      window_reg <= window_reg + 4'd1;
      if (window_reg == 4'd15) begin
        written_reg     <= {4'd0, ref_written};
        level_start_reg <= ref_level;
        if (scaled + {5'd0, LEVEL_FLOOR} >= {5'd0, LEVEL_LIMIT}) begin
          limit_reg <= LEVEL_LIMIT;
        end else begin
          limit_reg <= scaled[5:0] + LEVEL_FLOOR;
        end
      end else begin
        written_reg <= written_reg + {4'd0, ref_written};
      end
    end
  end

  // SET GEOMETRY
  reg [               2:0] per_lane;
  reg [               1:0] rank      [0:`YSL_NUM_LANES-1];
  reg [`YSL_NUM_LANES-1:0] room;
  reg [`YSL_NUM_LANES-1:0] mark_room;
  reg [               5:0] level;


  always @(*) begin
    case (tx_set)
      4'b1111: per_lane = 3'd1;
      4'b0011, 4'b1100, 4'b0101, 4'b1010, 4'b1001, 4'b0110: per_lane = 3'd2;
      default: per_lane = 3'd4;
    endcase
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      level = {1'b0, ln_tx_level[lane*4+:4], 1'b0};
      room[lane] = ((level + {3'b000, per_lane}) <= limit_reg);
      mark_room[lane] = ((level + 6'd1) <= limit_reg);
    end
    rank[0] = 2'd0;
    for (lane = 1; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      rank[lane] = rank[lane-1] + {1'b0, tx_set[lane-1]};
    end
  end

  // FLOW CONTROL
  // A lane that has left ACTIVE never holds the beat back, and its share
  // of the beat is dropped.
  reg  [               7:0] beats_since_mark_reg;
  reg  [               8:0] beats_since_empty_reg;
  reg  [               7:0] mark_count_reg;
  reg                       mark_sent_reg;
  reg                       restart_reg;  // the first beat after a reset follows a marker
  wire [`YSL_NUM_LANES-1:0] beat_lanes;
  wire [`YSL_NUM_LANES-1:0] mark_lanes;
  wire                      beat_room;
  wire                      mark_room_all;
  wire                      marks_even;
  wire                      need_mark;
  wire                      force_empty;
  wire                      send_mark;
  wire                      send_beat;

  assign beat_lanes = tx_set & lane_active;
  assign mark_lanes = mark_set & lane_active;
  assign beat_room = ((beat_lanes & room) == beat_lanes);
  assign mark_room_all = ((mark_lanes & mark_room) == mark_lanes);
  assign force_empty = (beats_since_empty_reg == EMPTY_INTERVAL);
  assign need_mark     = mark_req || (tx_beat_valid && !mark_sent_reg &&
      (tx_beat_mark || restart_reg || (beats_since_mark_reg == MARK_INTERVAL)));
  // A marker that brings lanes into the set waits until the lanes of the
  // current set have emptied their queues. They can hold up to 26 words that
  // the new lanes lack, and that lead would add to the line skew the receiver
  // covers. The new lanes are not waited for, because a lane that has just
  // woken can report a stale level for some cycles.
  reg [`YSL_NUM_LANES-1:0] queue_empty;

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      queue_empty[lane] = (ln_tx_level[lane*4+:4] == 4'd0);
    end
  end

  assign marks_even = ((mark_lanes & ~tx_set) == 4'd0) || ((mark_lanes & tx_set & ~queue_empty) == 4'd0);
  assign send_mark = need_mark && !force_empty && mark_room_all && marks_even && !mark_hold;
  assign send_beat = tx_beat_valid && !need_mark && !force_empty && beat_room;

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      beats_since_mark_reg  <= 8'd0;
      beats_since_empty_reg <= 9'd0;
      mark_count_reg        <= 8'd0;
      mark_sent_reg         <= 1'b0;
      restart_reg           <= 1'b1;
    end else begin
      if (send_mark) begin
        restart_reg <= 1'b0;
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
      end else if (send_mark && tx_beat_valid) begin
        mark_sent_reg <= 1'b1;
      end
    end
  end

  // LANE WORDS
  wire [`YSL_WORD_W-1:0] mark_word;
  reg [`YSL_NUM_LANES-1:0] lane_valid;
  reg [`YSL_NUM_LANES*3-1:0] lane_num;
  reg [`YSL_NUM_LANES*`YSL_BEAT_W-1:0] lane_data;
  reg [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] lane_k;
  reg [1:0] first;
  reg [1:0] pick;

  integer slot;

  assign mark_word = {
    ~{`YSL_MARK_TAG, mark_mask}, mark_count_reg, `YSL_MARK_TAG, mark_mask, `YSL_KS_MARK
  };

  always @(*) begin
    lane_valid = {`YSL_NUM_LANES{1'b0}};
    lane_num   = {`YSL_NUM_LANES * 3{1'b0}};
    lane_data  = {`YSL_NUM_LANES * `YSL_BEAT_W{1'b0}};
    lane_k     = {`YSL_NUM_LANES * `YSL_BEAT_K_W{1'b0}};
    first      = 2'd0;
    pick       = 2'd0;
    slot       = 0;
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (send_mark) begin
        lane_valid[lane] = mark_set[lane];
        lane_num[lane*3+:3] = 3'd1;
        lane_data[lane*`YSL_BEAT_W+:`YSL_WORD_W] = mark_word;
        lane_k[lane*`YSL_BEAT_K_W+:`YSL_KFLAG_W] = `YSL_K_CTRL;
      end else begin
        lane_valid[lane] = send_beat && tx_set[lane];
        lane_num[lane*3+:3] = per_lane;
        case (per_lane)
          3'd1:    first = rank[lane];
          3'd2:    first = {rank[lane][0], 1'b0};
          default: first = 2'd0;
        endcase
        for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
          pick = first + slot[1:0];
          lane_data[lane*`YSL_BEAT_W+slot*`YSL_WORD_W+:`YSL_WORD_W] =
              tx_beat_data[pick*`YSL_WORD_W+:`YSL_WORD_W];
          lane_k[lane*`YSL_BEAT_K_W+slot*`YSL_KFLAG_W+:`YSL_KFLAG_W] =
              tx_beat_k[pick*`YSL_KFLAG_W+:`YSL_KFLAG_W];
        end
      end
    end
  end

  assign tx_beat_ready = send_beat;
  assign mark_done     = send_mark;
  assign ln_tx_valid   = lane_valid;
  assign ln_tx_num     = lane_num;
  assign ln_tx_data    = lane_data;
  assign ln_tx_k       = lane_k;

endmodule
