// Checker for ysl_qos, bound from bind_qos.sv.
`include "ysl_defs.vh"
module ysl_qos_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      link_reset,
    input logic [`YSL_NUM_CH*64-1:0] cfg_sched,
    input logic [              15:0] cfg_credit_limit,
    input logic [   `YSL_NUM_CH-1:0] tx_ready,
    input logic                      grant_valid,
    input logic [               2:0] grant_chan,
    input logic                      grant_take,
    input logic [               5:0] slot_now,
    input logic                      credit_update,
    input logic [`YSL_NUM_CH*18-1:0] credit
);

  localparam int NUM_CH = `YSL_NUM_CH;

  logic live;
  assign live = rst_n && !link_reset;

  // Sampled on the falling edge, because the credits load on a gated clock that Verilator may
  // update before a rising-edge sample is taken.

  // GRANT
  grant_to_ready_channel :
  assert property (@(negedge clk) disable iff (!live) grant_valid |-> tx_ready[grant_chan]);

  grant_in_open_slot :
  assert property (@(negedge clk) disable iff (!live) grant_valid |-> cfg_sched[{
    grant_chan, slot_now
  }]);

  take_only_on_grant :
  assert property (@(negedge clk) disable iff (!live) grant_take |-> grant_valid);

  no_grant_after_take :
  assert property (@(negedge clk) disable iff (!live) grant_take |=> !grant_valid);

  // RESERVATION CREDIT
  logic                      updated_reg;
  logic                      was_live_reg;
  logic [`YSL_NUM_CH*18-1:0] credit_before;

  always_ff @(negedge clk) begin
    updated_reg   <= credit_update;
    was_live_reg  <= live;
    credit_before <= credit;
  end

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CH; channel++) begin : g_credit
      logic signed [17:0] value;
      logic signed [17:0] value_before;
      logic signed [17:0] limit;
      assign value        = credit[channel*18+:18];
      assign value_before = credit_before[channel*18+:18];
      assign limit        = {2'b00, cfg_credit_limit};

      credit_within_limit :
      assert property (@(negedge clk) disable iff (!live)
        updated_reg |-> value <= limit && value >= -limit);

      credit_moves_only_on_take :
      assert property (@(negedge clk) disable iff (!live)
        was_live_reg && !updated_reg |-> value == value_before);
    end
  endgenerate

endmodule
