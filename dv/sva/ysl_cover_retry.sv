// Cover points of the acknowledgement control in ysl_retry, bound from bind_cover.sv.
module ysl_cover_retry (
    input logic clk,
    input logic rst_n,

    // feedback port and its entry register
    input logic fb_valid,
    input logic fb_nack,
    input logic fb_entry_valid,
    input logic fb_entry_nack,

    // layer 1
    input logic take_fb,
    input logic take_valid,
    input logic take_nack,
    input logic take_pol,
    input logic p_tx,
    input logic take_timeout,
    input logic take_replay,
    input logic hold_port,
    input logic pend_ack,
    input logic pend_nack,
    input logic take_pend,
    input logic free_cmd,
    input logic rp_active
);

  // Every sample is taken on the falling edge, because several of the registers behind these
  // terms load on gated clocks.
  logic rst_prev = 1'b0;
  logic fb_prev;
  logic fb_nack_prev;

  always_ff @(negedge clk) begin
    rst_prev     <= rst_n;
    fb_prev      <= fb_valid && live;
    fb_nack_prev <= fb_nack;
  end

  logic live;
  assign live = rst_n && rst_prev;

  // FEEDBACK CASES
  cov_fb_ack :
  cover property (@(negedge clk) live && take_valid && !take_nack);
  cov_fb_nack :
  cover property (@(negedge clk) live && take_valid && take_nack);
  cov_fb_stale :
  cover property (@(negedge clk) live && take_fb && (take_pol != p_tx));
  cov_fb_ignored :
  cover property (@(negedge clk) live && take_fb && (take_pol == p_tx) && !take_valid);
  cov_fb_held :
  cover property (@(negedge clk) live && hold_port);
  cov_fb_held_taken :
  cover property (@(negedge clk) live && take_pend);
  cov_fb_pending_both :
  cover property (@(negedge clk) live && pend_ack && pend_nack);
  cov_fb_timeout :
  cover property (@(negedge clk) live && take_timeout);
  cov_fb_replay_restart :
  cover property (@(negedge clk) live && take_replay && rp_active);

  // ACK AND NACK BACK TO BACK
  // The receive check splits a beat with two CRC-8 words over consecutive cycles, so both
  // orders of one beat reach the port in adjacent cycles.
  cov_fb_ack_then_nack :
  cover property (@(negedge clk) live && fb_prev && !fb_nack_prev && fb_valid && fb_nack);
  cov_fb_nack_then_ack :
  cover property (@(negedge clk) live && fb_prev && fb_nack_prev && fb_valid && !fb_nack);

  // NACK WHILE FREEING
  cov_cc1_nack_while_freeing :
  cover property (@(negedge clk) live && fb_entry_valid && fb_entry_nack && free_cmd);

endmodule
