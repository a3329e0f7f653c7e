// Link reset copies and the ports while the core or the link logic is in reset.
`include "ysl_defs.vh"
module ysl_reset_sva #(
    parameter int COPIES = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          link_reset,
    input logic [            COPIES-1:0] link_reset_copy,
    input logic [       `YSL_NUM_CH-1:0] s_axis_tready,
    input logic [       `YSL_NUM_CH-1:0] m_axis_tvalid,
    input logic                          s_bc_tready,
    input logic                          m_bc_tvalid,
    input logic                          s_apb_pready,
    input logic                          irq,
    input logic [    `YSL_NUM_LANES-1:0] ln_tx_valid,
    input logic                          rx_beat_valid,
    input logic [   `YSL_BEAT_WORDS-1:0] rxw_valid,
    input logic                          rxb_valid,
    input logic                          fct_rx_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // The copies start from random values, so nothing is checked before rst_n has been low
  logic rst_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) rst_seen_reg <= 1'b1;
  end

  wire unit_reset = link_reset_copy[0];

  // COPIES
  copies_agree :
  assert property (rst_seen_reg |-> link_reset_copy == {COPIES{unit_reset}})
  else $error("reset: link reset copies disagree (%b)", link_reset_copy);

  copies_follow_mgmt :
  assert property (rst_seen_reg && rst_n && $past(rst_n) |-> unit_reset == $past(link_reset))
  else $error("reset: link reset copy is not mgmt's link_reset one cycle later");

  // CORE RESET
  ports_quiet_in_core_reset :
  assert property (rst_seen_reg && $past(!rst_n) |->
      (s_axis_tready == '0) && (m_axis_tvalid == '0) && !s_bc_tready && !m_bc_tvalid &&
      !s_apb_pready && !irq && (ln_tx_valid == '0))
  else $error("reset: a port is active in the cycle after rst_n was low");

  // LINK RESET
  lanes_quiet_in_link_reset :
  assert property (disable iff (!rst_n) unit_reset |-> ln_tx_valid == '0)
  else $error("reset: a lane takes words while the link logic is in reset");

  no_received_beat_in_link_reset :
  assert property (disable iff (!rst_n) unit_reset && $past(unit_reset) |-> !rx_beat_valid)
  else $error("reset: a received beat is presented while the link logic is in reset");

  no_receive_write_in_link_reset :
  assert property (disable iff (!rst_n) unit_reset && $past(unit_reset) |->
      (rxw_valid == '0) && !rxb_valid && !fct_rx_valid)
  else $error("reset: a receive write is presented while the link logic is in reset");

endmodule
