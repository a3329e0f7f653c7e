// Checker for ysl_qos, bound from bind_qos.sv.
`include "ysl_defs.vh"
module ysl_qos_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      link_reset,
    input logic [`YSL_NUM_CH*64-1:0] cfg_sched,
    input logic [   `YSL_NUM_CH-1:0] tx_ready,
    input logic                      grant_valid,
    input logic [               2:0] grant_chan,
    input logic                      grant_take,
    input logic [               5:0] slot_now,
    input logic [               5:0] clear,
    input logic [               5:0] rst_copy_n,
    input logic [               5:0] link_copy,
    input logic [              15:0] limit,
    input logic [`YSL_NUM_CH*18-1:0] credit
);

  localparam int NUM_CH = `YSL_NUM_CH;

  // The unit acts on its reset copies, one cycle behind its inputs
  logic live;
  assign live = !(|clear);

  // Sampled on the falling edge, because the credits load on a gated clock that Verilator may
  // update before a rising-edge sample is taken.

  // RESET COPIES
  logic rst_n_prev;
  logic link_reset_prev;
  logic started = 1'b0;

  always_ff @(negedge clk) begin
    rst_n_prev      <= rst_n;
    link_reset_prev <= link_reset;
    started         <= 1'b1;
  end

  reset_copies_agree :
  assert property (@(negedge clk) started |->
                   (&rst_copy_n || !(|rst_copy_n)) && (&link_copy || !(|link_copy)));

  reset_copies_follow :
  assert property (@(negedge clk) started |-> rst_copy_n[0] == rst_n_prev && link_copy[0] == link_reset_prev);

  no_grant_in_reset :
  assert property (@(negedge clk) (|clear) |=> !grant_valid);

  // GRANT
  // A schedule write reaches the grant three cycles after it reaches the port
  logic [   `YSL_NUM_CH-1:0] ready_prev;
  logic [`YSL_NUM_CH*64-1:0] sched_delay[3];

  always_ff @(negedge clk) begin
    ready_prev     <= tx_ready;
    sched_delay[0] <= cfg_sched;
    sched_delay[1] <= sched_delay[0];
    sched_delay[2] <= sched_delay[1];
  end

  grant_to_ready_channel :
  assert property (@(negedge clk) disable iff (!live) ##1 grant_valid |-> ready_prev[grant_chan]);

  grant_in_open_slot :
  assert property (@(negedge clk) disable iff (!live) ##3 grant_valid |->
                   sched_delay[2][{grant_chan, slot_now}]);

  take_after_grant :
  assert property (@(negedge clk) disable iff (!live) ##1 grant_take |-> $past(grant_valid));

  one_take_per_grant :
  assert property (@(negedge clk) disable iff (!live) grant_take |=> !grant_take);

  no_grant_after_take :
  assert property (@(negedge clk) disable iff (!live) grant_take |=> !grant_valid ##1 !grant_valid);

  // RESERVATION CREDIT
  // A frame that starts within four cycles of a CREDIT_LIMIT write may be counted with either
  // value, and its take follows it by a cycle. With the copy loading in w + 2, the bound is the
  // largest copy of the last five samples, and so the present copy once it has held that long.
  logic                      take_prev;
  logic                      live_prev;
  logic [`YSL_NUM_CH*18-1:0] credit_prev;
  logic [              15:0] limit_past [4];  // copies of the four samples before this one
  logic [              15:0] limit_bound;

  always_ff @(negedge clk) begin
    take_prev     <= grant_take;
    live_prev     <= live;
    credit_prev   <= credit;
    limit_past[0] <= limit;
    for (int age = 1; age < 4; age++) limit_past[age] <= limit_past[age-1];
  end

  always_comb begin
    limit_bound = limit;
    for (int age = 0; age < 4; age++) if (limit_past[age] > limit_bound) limit_bound = limit_past[age];
  end

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CH; channel++) begin : g_credit
      logic signed [17:0] value;
      logic signed [17:0] value_prev;
      logic signed [17:0] bound;
      assign value      = credit[channel*18+:18];
      assign value_prev = credit_prev[channel*18+:18];
      assign bound      = {2'b00, limit_bound};

      credit_within_limit :
      assert property (@(negedge clk) disable iff (!live)
        take_prev && live_prev |-> value <= bound && value >= -bound);

      credit_moves_only_on_take :
      assert property (@(negedge clk) disable iff (!live)
        live_prev && !take_prev |-> value == value_prev);
    end
  endgenerate

endmodule
