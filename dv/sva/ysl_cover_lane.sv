// Cover points of the lane states and their transitions in ysl_lane_ctrl, bound from bind_cover.sv.
`include "ysl_defs.vh"
module ysl_cover_lane (
    input logic                 clk,
    input logic                 rst_n,
    input logic [`YSL_LS_W-1:0] state,
    input logic                 init_timeout
);

  logic rst_prev = 1'b0;
  logic [`YSL_LS_W-1:0] state_prev;

  always_ff @(negedge clk) begin
    rst_prev   <= rst_n;
    state_prev <= state;
  end

  logic live;
  assign live = rst_n && rst_prev;

  function automatic logic step(input logic [`YSL_LS_W-1:0] from, input logic [`YSL_LS_W-1:0] to);
    return live && (state_prev == from) && (state == to);
  endfunction

  // STATES
  cov_lane_off :
  cover property (@(negedge clk) live && (state == `YSL_LS_OFF));
  cov_lane_align :
  cover property (@(negedge clk) live && (state == `YSL_LS_ALIGN));
  cov_lane_init1 :
  cover property (@(negedge clk) live && (state == `YSL_LS_INIT1));
  cov_lane_init2 :
  cover property (@(negedge clk) live && (state == `YSL_LS_INIT2));
  cov_lane_init3 :
  cover property (@(negedge clk) live && (state == `YSL_LS_INIT3));
  cov_lane_active :
  cover property (@(negedge clk) live && (state == `YSL_LS_ACTIVE));
  cov_lane_standby :
  cover property (@(negedge clk) live && (state == `YSL_LS_STANDBY));
  cov_lane_wake :
  cover property (@(negedge clk) live && (state == `YSL_LS_WAKE));

  // INITIALIZATION
  cov_lane_off_to_align :
  cover property (@(negedge clk) step(`YSL_LS_OFF, `YSL_LS_ALIGN));
  cov_lane_align_to_init1 :
  cover property (@(negedge clk) step(`YSL_LS_ALIGN, `YSL_LS_INIT1));
  cov_lane_init1_to_init2 :
  cover property (@(negedge clk) step(`YSL_LS_INIT1, `YSL_LS_INIT2));
  cov_lane_init2_to_init3 :
  cover property (@(negedge clk) step(`YSL_LS_INIT2, `YSL_LS_INIT3));
  cov_lane_init3_to_active :
  cover property (@(negedge clk) step(`YSL_LS_INIT3, `YSL_LS_ACTIVE));

  // BACK TO ALIGN
  cov_lane_init1_to_align :
  cover property (@(negedge clk) step(`YSL_LS_INIT1, `YSL_LS_ALIGN));
  cov_lane_init2_to_align :
  cover property (@(negedge clk) step(`YSL_LS_INIT2, `YSL_LS_ALIGN));
  cov_lane_init3_to_align :
  cover property (@(negedge clk) step(`YSL_LS_INIT3, `YSL_LS_ALIGN));
  cov_lane_active_to_align :
  cover property (@(negedge clk) step(`YSL_LS_ACTIVE, `YSL_LS_ALIGN));
  cov_lane_init_timeout :
  cover property (@(negedge clk) live && init_timeout);

  // STANDBY AND WAKE
  cov_lane_active_to_standby :
  cover property (@(negedge clk) step(`YSL_LS_ACTIVE, `YSL_LS_STANDBY));
  cov_lane_standby_to_wake :
  cover property (@(negedge clk) step(`YSL_LS_STANDBY, `YSL_LS_WAKE));
  cov_lane_wake_to_align :
  cover property (@(negedge clk) step(`YSL_LS_WAKE, `YSL_LS_ALIGN));

  // LANE_EN CLEARED
  cov_lane_active_to_off :
  cover property (@(negedge clk) step(`YSL_LS_ACTIVE, `YSL_LS_OFF));

endmodule
