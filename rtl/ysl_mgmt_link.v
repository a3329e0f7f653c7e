// Link reset, error escalation and lane-count policy.
`include "ysl_defs.vh"
module ysl_mgmt_link (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,

    // requests
    input wire soft_reset,
    input wire esc_enable,
    input wire flow_error,
    input wire nack_sent,
    input wire replay_stuck,
    input wire ack_taken,
    input wire link_lost,
    input wire fresh_seen,
    input wire link_up,
    input wire retry_hold,

    // config
    input wire [                 7:0] cfg_nack_limit,
    input wire [                 7:0] cfg_retry_limit,
    input wire [                15:0] cfg_nack_window,
    input wire [                10:0] cfg_high_mark,
    input wire [                10:0] cfg_low_mark,
    input wire [                15:0] cfg_up_hold,
    input wire [                15:0] cfg_down_hold,
    input wire [                 2:0] cfg_lanes_min,
    input wire [                 2:0] cfg_lanes_max,
    input wire [`YSL_LANE_MASK_W-1:0] cfg_lane_en,
    input wire [                10:0] tx_occupancy,

    output wire       link_reset,
    output wire       link_fresh,
    output wire       escalated,
    output wire [2:0] lanes_want
);

  localparam RESET_CYCLES = 5'd16;
  localparam COPY_ESCALATION = 0;
  localparam COPY_POLICY = 1;
  localparam COPIES = 2;

  // RESET COPIES
  // The escalation counters and the policy act on a copy of link_reset one cycle behind it,
  // like every other unit, so link_reset itself drives only copies.
  reg               link_reset_reg;
  wire [COPIES-1:0] rst_copy_n;
  wire [COPIES-1:0] link_reset_copy;

  ysl_reset_copy #(
      .COPIES(COPIES)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy_n)
  );

  ysl_reset_copy #(
      .COPIES(COPIES)
  ) u_link_reset_copy (
      .clk(clk),
      .d  (link_reset_reg),
      .q  (link_reset_copy)
  );

  wire escalation_clear = !rst_copy_n[COPY_ESCALATION] || link_reset_copy[COPY_ESCALATION];
  wire policy_clear = !rst_copy_n[COPY_POLICY] || link_reset_copy[COPY_POLICY];

  // ESCALATION
  // The NACK window counts cycles in a 4-bit prescaler and a 16-bit count of 16-cycle units,
  // so no add or compare is wider than 16 bits.
  reg [3:0] window_sub_reg;
  reg [15:0] window_unit_reg;
  reg [7:0] nack_count_reg;
  reg [7:0] replay_count_reg;
  reg fresh_reg;
  wire window_open = (window_sub_reg != 4'd0) || (window_unit_reg != 16'd0);
  wire window_end = (window_unit_reg >= cfg_nack_window);
  wire        nack_over = esc_enable && nack_sent && !retry_hold
                        && (nack_count_reg + 8'd1 >= cfg_nack_limit);
  wire        replay_over = esc_enable && replay_stuck && !retry_hold
                          && (replay_count_reg + 8'd1 >= cfg_retry_limit);
  wire flow_over = esc_enable && flow_error;
  wire fresh_over = fresh_seen && link_up && !fresh_reg;
  wire cause = soft_reset | nack_over | replay_over | flow_over | link_lost | fresh_over;
  wire count_en = nack_sent | replay_stuck | ack_taken | window_open | escalation_clear;
  wire count_gclk;

  ysl_clock_gate #(
      .FLOPS(4 + 16 + 8 + 8)
  ) u_count_gate (
      .clk    (clk),
      .en     (count_en),
      .test_en(cg_test_en),
      .gclk   (count_gclk)
  );

  always @(posedge count_gclk) begin
    if (escalation_clear) begin
      window_sub_reg   <= 4'd0;
      window_unit_reg  <= 16'd0;
      nack_count_reg   <= 8'd0;
      replay_count_reg <= 8'd0;
    end else begin
      if (window_end) begin
        window_sub_reg  <= 4'd0;
        window_unit_reg <= 16'd0;
        nack_count_reg  <= 8'd0;
      end else begin
        if (window_open || nack_sent) begin
          window_sub_reg <= window_sub_reg + 4'd1;
          if (window_sub_reg == 4'd15) window_unit_reg <= window_unit_reg + 16'd1;
        end
        if (nack_sent && !retry_hold && nack_count_reg != 8'hFF)
          nack_count_reg <= nack_count_reg + 8'd1;
      end
      if (ack_taken) replay_count_reg <= 8'd0;
      else if (replay_stuck && !retry_hold && replay_count_reg != 8'hFF)
        replay_count_reg <= replay_count_reg + 8'd1;
    end
  end

  // LINK RESET
  reg [4:0] reset_count_reg;
  reg       escalated_reg;

  always @(posedge clk) begin
    if (!rst_copy_n[COPY_ESCALATION]) begin
      reset_count_reg <= 5'd0;
      link_reset_reg  <= 1'b0;
      fresh_reg       <= 1'b1;
      escalated_reg   <= 1'b0;
    end else begin
      escalated_reg <= 1'b0;
      if (link_reset_reg) begin
        reset_count_reg <= reset_count_reg - 5'd1;
        if (reset_count_reg == 5'd1) link_reset_reg <= 1'b0;
      end else if (cause) begin
        reset_count_reg <= RESET_CYCLES;
        link_reset_reg  <= 1'b1;
        fresh_reg       <= 1'b1;
        escalated_reg   <= 1'b1;
      end else if (link_up) begin
        fresh_reg <= 1'b0;
      end
    end
  end

  assign link_reset = link_reset_reg;
  assign link_fresh = fresh_reg;
  assign escalated  = escalated_reg;

  // LANE-COUNT POLICY
  // One long packet fills its own buffer, so the count doubles only after the hold time
  reg [2:0] want_reg;
  reg [15:0] up_count_reg;
  reg [15:0] down_count_reg;
  wire above = (tx_occupancy > cfg_high_mark);
  wire below = (tx_occupancy < cfg_low_mark);
  wire [ 2:0] enabled_lanes = {2'b00, cfg_lane_en[0]} + {2'b00, cfg_lane_en[1]}
                            + {2'b00, cfg_lane_en[2]} + {2'b00, cfg_lane_en[3]};
  reg [2:0] lanes_cap;
  wire [2:0] want_up = (want_reg == 3'd1) ? 3'd2 : 3'd4;
  wire [2:0] want_down = (want_reg == 3'd4) ? 3'd2 : 3'd1;
  // Counters run only while their step is possible, so a quiet link at the lowest count
  // leaves the policy flops clock-gated.
  wire can_go_up = (want_reg != 3'd4) && (want_up <= lanes_cap);
  wire can_go_down = (want_reg > 3'd1) && (want_down >= cfg_lanes_min);
  wire count_up = above && can_go_up;
  wire count_down = below && can_go_down;
  wire below_min = (want_reg < cfg_lanes_min) && (want_reg < lanes_cap);
  wire        policy_en = count_up | count_down | (up_count_reg != 16'd0)
                        | (down_count_reg != 16'd0) | (want_reg > lanes_cap) | below_min
                        | policy_clear;
  wire policy_gclk;

  always @(*) begin
    if (enabled_lanes >= 3'd4 && cfg_lanes_max >= 3'd4) lanes_cap = 3'd4;
    else if (enabled_lanes >= 3'd2 && cfg_lanes_max >= 3'd2) lanes_cap = 3'd2;
    else lanes_cap = 3'd1;
  end

  ysl_clock_gate #(
      .FLOPS(3 + 16 + 16)
  ) u_policy_gate (
      .clk    (clk),
      .en     (policy_en),
      .test_en(cg_test_en),
      .gclk   (policy_gclk)
  );

  always @(posedge policy_gclk) begin
    if (policy_clear) begin
      want_reg       <= 3'd1;
      up_count_reg   <= 16'd0;
      down_count_reg <= 16'd0;
    end else begin
      up_count_reg   <= count_up ? up_count_reg + 16'd1 : 16'd0;
      down_count_reg <= count_down ? down_count_reg + 16'd1 : 16'd0;
      if (want_reg > lanes_cap) begin
        want_reg <= lanes_cap;
      end else if (below_min) begin
        want_reg <= want_up;
      end else if (count_up && up_count_reg >= cfg_up_hold) begin
        up_count_reg <= 16'd0;
        want_reg     <= want_up;
      end else if (count_down && down_count_reg >= cfg_down_hold) begin
        down_count_reg <= 16'd0;
        want_reg       <= want_down;
      end
    end
  end

  assign lanes_want = want_reg;

endmodule
