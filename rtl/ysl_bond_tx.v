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

  localparam [4:0] LEVEL_LIMIT = 5'd18;  // words queued after a write, of 32
  localparam [3:0] QUEUE_LIMIT = 4'd14;
  localparam [7:0] MARK_INTERVAL = 8'd255;
  localparam [8:0] EMPTY_INTERVAL = 9'd511;

  // SET GEOMETRY
  reg     [               2:0] per_lane;
  reg     [               1:0] rank      [0:`YSL_NUM_LANES-1];
  reg     [`YSL_NUM_LANES-1:0] room;
  reg     [`YSL_NUM_LANES-1:0] mark_room;
  reg     [               4:0] level;

  integer                      lane;

  always @(*) begin
    case (tx_set)
      4'b1111: per_lane = 3'd1;
      4'b0011, 4'b1100, 4'b0101, 4'b1010, 4'b1001, 4'b0110: per_lane = 3'd2;
      default: per_lane = 3'd4;
    endcase
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      level = {1'b0, ln_tx_level[lane*4+:4]};
      room[lane] = ((level + {2'b00, per_lane}) <= LEVEL_LIMIT) && (level[3:0] < QUEUE_LIMIT);
      mark_room[lane] = ((level + 5'd1) <= LEVEL_LIMIT) && (level[3:0] < QUEUE_LIMIT);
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
  wire [`YSL_NUM_LANES-1:0] beat_lanes;
  wire [`YSL_NUM_LANES-1:0] mark_lanes;
  wire                      beat_room;
  wire                      mark_room_all;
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
      (tx_beat_mark || (beats_since_mark_reg == MARK_INTERVAL)));
  assign send_mark = need_mark && !force_empty && mark_room_all;
  assign send_beat = tx_beat_valid && !need_mark && !force_empty && beat_room;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      beats_since_mark_reg  <= 8'd0;
      beats_since_empty_reg <= 9'd0;
      mark_count_reg        <= 8'd0;
      mark_sent_reg         <= 1'b0;
    end else begin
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
