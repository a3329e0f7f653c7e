// Cover points at the ports of ysl_top and across its units, bound from bind_cover.sv.
`include "ysl_defs.vh"
module ysl_cover_top (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         tx_lane_rst_n,
    input logic [   `YSL_NUM_LANES-1:0] rx_lane_rst_n,
    input logic                         s_apb_psel,
    input logic [      `YSL_NUM_CH-1:0] s_axis_tvalid,
    input logic                         s_bc_tvalid,
    input logic                         link_up,
    input logic                         full_sent,
    input logic                         full_received,    // valid FULL
    input logic                         rx_beat_valid,
    input logic [      `YSL_BEAT_W-1:0] rx_beat_data,
    input logic [    `YSL_BEAT_K_W-1:0] rx_beat_k,
    input logic [   `YSL_NUM_CH*10-1:0] tx_credit,        // far-end credit per channel
    input logic [    `YSL_NUM_CH*8-1:0] tx_waiting,       // words not yet given to a frame
    input logic [   `YSL_NUM_CH*10-1:0] rx_outstanding    // credit granted and not used
);

  localparam int NUM_CH = `YSL_NUM_CH;
  localparam int LANES = `YSL_NUM_LANES;

  // Ports are sampled on the falling edge, so each sample holds the values of one core cycle.
  localparam int DOMAINS = 2 + LANES;  // core, lane TX, lane RX 0 to 3

  // A reset counts as alone when no other reset port moves from its fall to its rise. The first
  // release of a port after power-up is no move, because the RX port of a lane whose recovered
  // clock has never run stays low until that clock starts.
  logic [DOMAINS-1:0] reset_port;
  logic [DOMAINS-1:0] reset_prev = '0;
  logic [DOMAINS-1:0] released = '0;  // port has read high since power-up
  logic [DOMAINS-1:0] falls;
  logic [DOMAINS-1:0] rises;
  logic [DOMAINS-1:0] moves;
  logic [DOMAINS-1:0] others_still;
  logic [DOMAINS-1:0] alone = '0;

  assign reset_port = {rx_lane_rst_n, tx_lane_rst_n, rst_n};
  assign falls = reset_prev & ~reset_port;
  assign rises = ~reset_prev & reset_port;
  assign moves = falls | (rises & released);

  always_comb begin
    for (int domain = 0; domain < DOMAINS; domain++) begin
      others_still[domain] = (moves & ~(DOMAINS'(1) << domain)) == '0;
    end
  end

  // The reset at power-up never counts, because every sample before it reads low.
  always_ff @(negedge clk) begin
    reset_prev <= reset_port;
    released   <= released | reset_port;
    for (int domain = 0; domain < DOMAINS; domain++) begin
      if (falls[domain]) alone[domain] <= others_still[domain];
      else if (rises[domain] || !others_still[domain]) alone[domain] <= 1'b0;
    end
  end

  logic live;
  logic traffic;
  logic apb_busy;
  logic beat_offered;
  logic [DOMAINS-1:0] in_traffic;
  logic [DOMAINS-1:0] apb_after;
  logic [DOMAINS-1:0] beat_after;

  // An APB transfer in its setup or access phase counts, so a read held through the reset does.
  assign live = rst_n && reset_prev[0];
  assign traffic = link_up && (|s_axis_tvalid);
  assign apb_busy = s_apb_psel;
  assign beat_offered = (|s_axis_tvalid) || s_bc_tvalid;
  assign in_traffic = falls & others_still & {DOMAINS{traffic}};
  assign apb_after = rises & alone & others_still & {DOMAINS{apb_busy}};
  assign beat_after = rises & alone & others_still & {DOMAINS{beat_offered}};

  // The harness drives the ports in the same time step as the falling edge, where a cover
  // property reads them a cycle late. So every point is registered here and covered next cycle.
  logic [DOMAINS-1:0] in_traffic_seen = '0;
  logic [DOMAINS-1:0] apb_after_seen = '0;
  logic [DOMAINS-1:0] beat_after_seen = '0;
  logic core_cause_seen = 1'b0;

  always_ff @(negedge clk) begin
    in_traffic_seen <= in_traffic;
    apb_after_seen  <= apb_after;
    beat_after_seen <= beat_after;
    core_cause_seen <= falls[0] && others_still[0] && link_up;
  end

  // RESETS ALONE
  cov_core_reset_mid_traffic :
  cover property (@(negedge clk) in_traffic_seen[0]);
  cov_core_reset_apb_after :
  cover property (@(negedge clk) apb_after_seen[0]);
  cov_core_reset_beat_after :
  cover property (@(negedge clk) beat_after_seen[0]);
  cov_lane_tx_reset_mid_traffic :
  cover property (@(negedge clk) in_traffic_seen[1]);
  cov_lane_tx_reset_apb_after :
  cover property (@(negedge clk) apb_after_seen[1]);
  cov_lane_tx_reset_beat_after :
  cover property (@(negedge clk) beat_after_seen[1]);
  cov_lane_rx0_reset_mid_traffic :
  cover property (@(negedge clk) in_traffic_seen[2]);
  cov_lane_rx0_reset_apb_after :
  cover property (@(negedge clk) apb_after_seen[2]);
  cov_lane_rx0_reset_beat_after :
  cover property (@(negedge clk) beat_after_seen[2]);
  cov_lane_rx1_reset_mid_traffic :
  cover property (@(negedge clk) in_traffic_seen[3]);
  cov_lane_rx1_reset_apb_after :
  cover property (@(negedge clk) apb_after_seen[3]);
  cov_lane_rx1_reset_beat_after :
  cover property (@(negedge clk) beat_after_seen[3]);
  cov_lane_rx2_reset_mid_traffic :
  cover property (@(negedge clk) in_traffic_seen[4]);
  cov_lane_rx2_reset_apb_after :
  cover property (@(negedge clk) apb_after_seen[4]);
  cov_lane_rx2_reset_beat_after :
  cover property (@(negedge clk) beat_after_seen[4]);
  cov_lane_rx3_reset_mid_traffic :
  cover property (@(negedge clk) in_traffic_seen[5]);
  cov_lane_rx3_reset_apb_after :
  cover property (@(negedge clk) apb_after_seen[5]);
  cov_lane_rx3_reset_beat_after :
  cover property (@(negedge clk) beat_after_seen[5]);

  // CORE RESET AS A LINK RESET
  cov_reset_cause_core :
  cover property (@(negedge clk) core_cause_seen);

  // ACK AND NACK IN ONE RECEIVED BEAT
  logic [3:0] ack_word;
  logic [3:0] nack_word;

  always_comb begin
    for (int word = 0; word < 4; word++) begin
      ack_word[word] = (rx_beat_k[word*4+:4] == `YSL_K_CTRL) &&
          (rx_beat_data[word*32+:8] == `YSL_KS_SCW) && (rx_beat_data[word*32+12+:4] == `YSL_SCW_ACK);
      nack_word[word] = (rx_beat_k[word*4+:4] == `YSL_K_CTRL) &&
          (rx_beat_data[word*32+:8] == `YSL_KS_SCW) && (rx_beat_data[word*32+12+:4] == `YSL_SCW_NACK);
    end
  end

  cov_cc2_ack_nack_one_beat :
  cover property (@(negedge clk) live && rx_beat_valid && (|ack_word) && (|nack_word));

  // FULL
  logic [NUM_CH-1:0] tx_starved;
  logic [NUM_CH-1:0] rx_exhausted;

  always_comb begin
    for (int chan = 0; chan < NUM_CH; chan++) begin
      tx_starved[chan] = (tx_credit[chan*10+:10] == 10'd0) && (tx_waiting[chan*8+:8] != 8'd0);
      rx_exhausted[chan] = (rx_outstanding[chan*10+:10] == 10'd0);
    end
  end

  cov_full_sent :
  cover property (@(negedge clk) live && full_sent);
  cov_full_received :
  cover property (@(negedge clk) live && full_received);
  cov_cc4_full_sent_credit_exhausted :
  cover property (@(negedge clk) live && full_sent && (|tx_starved));
  cov_cc4_full_received_credit_exhausted :
  cover property (@(negedge clk) live && full_received && (|rx_exhausted));

endmodule
