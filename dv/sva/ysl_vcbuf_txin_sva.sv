// Checker for the ingress register of ysl_vcbuf_txin, bound from bind_vcbuf_txin.sv.
module ysl_vcbuf_txin_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        port_rst_n,
    input logic [63:0] s_tdata,
    input logic [ 7:0] s_tkeep,
    input logic        s_tlast,
    input logic        s_tuser,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic [63:0] in_data_reg,
    input logic [ 7:0] in_keep_reg,
    input logic        in_last_reg,
    input logic        in_user_reg,
    input logic        accept,
    input logic [ 1:0] accept_words,
    input logic [ 3:0] stage_count_reg
);

  // Nothing is checked before the staging copy of the reset has been low once, because the
  // state starts random. A port beat is followed into the ring only when both resets were high
  // in the cycle of the handshake and in the next.
  logic rst_seen = 1'b0;
  logic live_prev = 1'b0;
  wire  live = rst_seen && rst_n && port_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) rst_seen <= 1'b1;
    live_prev <= live;
  end

  // NO BEAT DROPPED
  ingress_takes_every_beat :
  assert property (@(posedge clk) disable iff (!live || !live_prev)
      s_tvalid && s_tready |=> accept && (in_data_reg == $past(s_tdata)) &&
      (in_keep_reg == $past(s_tkeep)) && (in_last_reg == $past(s_tlast)) &&
      (in_user_reg == $past(s_tuser)))
  else $error("vcbuf_txin: a beat taken at the port did not reach the ingress register");

  // NO BEAT DUPLICATED
  ingress_only_port_beats :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_n) accept |-> $past(s_tvalid && s_tready))
  else $error("vcbuf_txin: the ingress register passed on a beat the port did not take");

  // NEVER OVERWRITTEN WHILE FULL
  // The ingress register loads every cycle, so its beat must fit the ring in the cycle after
  // the handshake.
  ingress_beat_fits_ring :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_n)
      accept |-> ({1'b0, stage_count_reg} + {3'b000, accept_words}) <= 5'd8)
  else $error("vcbuf_txin: ingress beat of %0d words with %0d staged overruns the ring",
              accept_words, stage_count_reg);

endmodule
