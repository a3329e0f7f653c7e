// One direction of the PHY and cable: byte offset, electrical idle and code errors.
`timescale 1ns / 1ps
module tb_lane_phy (
    input  logic        tx_clk,
    input  logic        tx_on,            // far-end serializer out of reset and powered
    input  logic [63:0] tx_data,
    input  logic [ 7:0] tx_k,
    input  int          offset,           // bytes, 0 to 3
    input  int          delay,            // extra lane clock cycles of cable, 0 to 15
    input  int          err_per_million,  // bytes hit per million
    input  int          mark_damage,      // damage to the next lane marker, 0 for none
    output logic [63:0] rx_data,
    output logic [ 7:0] rx_k,
    output logic [ 7:0] rx_err,
    output logic        sigdet,
    output int          injected,
    output int          marks_damaged
);

  logic [63:0] prev_data = '0;
  logic [ 7:0] prev_k = '0;
  logic [63:0] line_data[16];
  logic [ 7:0] line_k[16];
  logic        line_on[16];
  logic [63:0] cable_data;
  logic [ 7:0] cable_k;
  logic        cable_on;
  logic [63:0] sent_data;

  // MARKER DAMAGE
  // While mark_damage is set, the first lane marker sent is damaged once:
  // 1 raises its count by setting the lowest clear bit, 2 lowers it by
  // clearing the lowest set bit, and 3 breaks its check byte.
  bit          damage_spent = 1'b0;
  int          damage_word;

  always_comb begin
    logic [7:0] count;
    sent_data   = tx_data;
    damage_word = -1;
    if (mark_damage != 0 && !damage_spent) begin
      for (int w = 1; w >= 0; w--) begin
        count = tx_data[w*32+16+:8];
        if (tx_k[w*4+:4] == 4'b0001 && tx_data[w*32+:8] == 8'h3C &&
            !(mark_damage == 1 && count == 8'hFF) && !(mark_damage == 2 && count == 8'h00))
          damage_word = w;
      end
    end
    if (damage_word >= 0) begin
      count = sent_data[damage_word*32+16+:8];
      case (mark_damage)
        1: count = count | (count + 8'd1);
        2: count = count & (count - 8'd1);
        default: sent_data[damage_word*32+24+:8] ^= 8'h01;
      endcase
      sent_data[damage_word*32+16+:8] = count;
    end
  end

  initial marks_damaged = 0;

  always @(posedge tx_clk) begin
    if (mark_damage == 0) begin
      damage_spent <= 1'b0;
    end else if (damage_word >= 0) begin
      damage_spent <= 1'b1;
      marks_damaged <= marks_damaged + 1;
    end
  end

  // CABLE
  // A lane's skew is modelled as whole lane clock cycles of extra delay.
  always @(posedge tx_clk) begin
    for (int i = 15; i > 0; i--) begin
      line_data[i] <= line_data[i-1];
      line_k[i]    <= line_k[i-1];
      line_on[i]   <= line_on[i-1];
    end
    line_data[0] <= sent_data;
    line_k[0]    <= tx_k;
    line_on[0]   <= tx_on;
  end

  always_comb begin
    if (delay == 0) begin
      cable_data = sent_data;
      cable_k    = tx_k;
      cable_on   = tx_on;
    end else begin
      cable_data = line_data[delay-1];
      cable_k    = line_k[delay-1];
      cable_on   = line_on[delay-1] === 1'b1;
    end
  end

  initial begin
    rx_data  = '0;
    rx_k     = '0;
    rx_err   = '1;
    sigdet   = 1'b0;
    injected = 0;
  end

  // The receiver sees the byte stream delayed by the offset. A serializer
  // in reset or powered down is electrical idle: no signal and every byte
  // a code error.
  always @(posedge tx_clk) begin
    logic [127:0] window_data;
    logic [ 15:0] window_k;
    logic [ 63:0] out_data;
    logic [  7:0] out_k;
    logic [  7:0] out_err;
    logic [  7:0] flip;

    window_data = {cable_data, prev_data};
    window_k    = {cable_k, prev_k};
    out_data    = window_data[(8-offset)*8+:64];
    out_k       = window_k[(8-offset)+:8];
    out_err     = '0;
    prev_data <= cable_data;
    prev_k    <= cable_k;

    if (!cable_on) begin
      rx_data <= '0;
      rx_k    <= '0;
      rx_err  <= '1;
      sigdet  <= 1'b0;
    end else begin
      for (int i = 0; i < 8; i++) begin
        if (err_per_million != 0 && $urandom_range(999999, 0) < err_per_million) begin
          // Never turn a byte into K28.5, which the lane would delete unseen
          do begin
            flip = 8'($urandom_range(255, 1));
          end while ((out_data[i*8+:8] ^ flip) == 8'hBC);
          out_data[i*8+:8] ^= flip;
          out_err[i] = 1'b1;
          injected++;
        end
      end
      rx_data <= out_data;
      rx_k    <= out_k;
      rx_err  <= out_err;
      sigdet  <= 1'b1;
    end
  end

endmodule
