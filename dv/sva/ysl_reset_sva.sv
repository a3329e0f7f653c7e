// Reset entry of ysl_top, the ports while a domain is in reset, and the link logic in link reset.
`include "ysl_defs.vh"
module ysl_reset_sva (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   rst_n_reg,
    input logic                                   tx_lane_clk,
    input logic                                   tx_lane_rst_n,
    input logic                                   tx_lane_rst_n_reg,
    input logic [             `YSL_NUM_LANES-1:0] rx_lane_clk,
    input logic [             `YSL_NUM_LANES-1:0] rx_lane_rst_n,
    input logic [             `YSL_NUM_LANES-1:0] rx_lane_rst_n_reg,
    input logic                                   link_reset,
    input logic [                `YSL_NUM_CH-1:0] s_axis_tready,
    input logic [                `YSL_NUM_CH-1:0] m_axis_tvalid,
    input logic                                   s_bc_tready,
    input logic                                   m_bc_tvalid,
    input logic                                   s_apb_pready,
    input logic                                   irq,
    input logic [             `YSL_NUM_LANES-1:0] phy_powerdown,
    input logic [  `YSL_NUM_LANES*`YSL_PHY_W-1:0] phy_tx_data,
    input logic [`YSL_NUM_LANES*`YSL_PHY_K_W-1:0] phy_tx_k,
    input logic [             `YSL_NUM_LANES-1:0] ln_tx_valid,
    input logic                                   rx_beat_valid,
    input logic [            `YSL_BEAT_WORDS-1:0] rxw_valid,
    input logic                                   rxb_valid,
    input logic                                   fct_rx_valid
);

  // Flops start from random values, so a domain is checked from two cycles after its reset
  // port was first low. Every reset copy of a domain holds its entry flop one cycle later
  // (ysl_reset_copy_sva), so the copies are modelled here by that value.
  logic core_low_reg = 1'b0;
  logic core_seen_reg = 1'b0;
  logic core_copy_n_reg;
  logic link_copy_reg;
  logic tx_low_reg = 1'b0;
  logic tx_seen_reg = 1'b0;
  logic tx_copy_n_reg;

  always @(posedge clk) begin
    if (!rst_n) core_low_reg <= 1'b1;
    core_seen_reg   <= core_low_reg;
    core_copy_n_reg <= rst_n_reg;
    link_copy_reg   <= link_reset;
  end

  always @(posedge tx_lane_clk) begin
    if (!tx_lane_rst_n) tx_low_reg <= 1'b1;
    tx_seen_reg   <= tx_low_reg;
    tx_copy_n_reg <= tx_lane_rst_n_reg;
  end

  // RESET ENTRY
  core_entry :
  assert property (@(posedge clk) core_seen_reg |-> rst_n_reg == $past(rst_n))
  else $error("reset: rst_n_reg is not rst_n one cycle later");

  tx_entry :
  assert property (@(posedge tx_lane_clk) tx_seen_reg |-> tx_lane_rst_n_reg == $past(tx_lane_rst_n))
  else $error("reset: tx_lane_rst_n_reg is not tx_lane_rst_n one cycle later");

  genvar lane;
  generate
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin : g_rx
      logic rx_low_reg = 1'b0;
      logic rx_seen_reg = 1'b0;

      always @(posedge rx_lane_clk[lane]) begin
        if (!rx_lane_rst_n[lane]) rx_low_reg <= 1'b1;
        rx_seen_reg <= rx_low_reg;
      end

      rx_entry :
      assert property (@(posedge rx_lane_clk[lane])
        rx_seen_reg |-> rx_lane_rst_n_reg[lane] == $past(
          rx_lane_rst_n[lane]
      ))
      else $error("reset: rx_lane_rst_n_reg[%0d] is not rx_lane_rst_n one cycle later", lane);
    end
  endgenerate

  // CORE RESET
  core_ports_quiet :
  assert property (@(posedge clk) core_seen_reg && !core_copy_n_reg |->
      (s_axis_tready == '0) && (m_axis_tvalid == '0) && !s_bc_tready && !m_bc_tvalid &&
      !s_apb_pready && !irq && (phy_powerdown == '1))
  else $error("reset: a port is active while the core domain is in reset");

  // ln_tx_valid is not a port flop, so it may still show a word in the first cycle
  lanes_quiet_in_core_reset :
  assert property (@(posedge clk) core_seen_reg && !core_copy_n_reg && !$past(
      core_copy_n_reg
  ) |-> ln_tx_valid == '0)
  else $error("reset: a lane takes words while the core domain is in reset");

  // LANE TX RESET
  tx_ports_quiet :
  assert property (@(posedge tx_lane_clk) tx_seen_reg && !tx_copy_n_reg |->
      (phy_tx_data == '0) && (phy_tx_k == '0))
  else $error("reset: PHY TX data while the lane TX domain is in reset");

  // LINK RESET
  lanes_quiet_in_link_reset :
  assert property (@(posedge clk) disable iff (!core_seen_reg || !core_copy_n_reg)
    link_copy_reg && $past(
      link_copy_reg
  ) |-> ln_tx_valid == '0)
  else $error("reset: a lane takes words while the link logic is in reset");

  no_received_beat_in_link_reset :
  assert property (@(posedge clk) disable iff (!core_seen_reg || !core_copy_n_reg)
    link_copy_reg && $past(
      link_copy_reg
  ) |-> !rx_beat_valid)
  else $error("reset: a received beat is presented while the link logic is in reset");

  no_receive_write_in_link_reset :
  assert property (@(posedge clk) disable iff (!core_seen_reg || !core_copy_n_reg)
    link_copy_reg && $past(
      link_copy_reg
  ) |-> (rxw_valid == '0) && !rxb_valid && !fct_rx_valid)
  else $error("reset: a receive write is presented while the link logic is in reset");

endmodule
