// Interface checks of the receive check.
module ysl_rxchk_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         link_reset,
    input logic [  3:0] rxw_valid,
    input logic [ 11:0] rxw_chan,
    input logic         rxb_valid,
    input logic         fct_rx_valid,
    input logic [  3:0] fct_rx_chan,
    input logic         fb_valid,
    input logic         ack_due,
    input logic         nack_due,
    input logic         nack_pol,
    input logic [  6:0] nack_seq,
    input logic         nack_sent,
    input logic         lctl_rx_valid,
    input logic [  3:0] lctl_rx_type
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RELEASE TO VCBUF
  // Valid words start at slot 0, and the channel changes at most once.
  function automatic logic one_change(logic [3:0] valid, logic [11:0] chan);
    int changes = 0;
    for (int slot = 1; slot < 4; slot++) begin
      if (valid[slot] && chan[slot*3+:3] != chan[(slot-1)*3+:3]) changes++;
    end
    return changes <= 1;
  endfunction

  a_rxw_from_slot0 :
  assert property (rxw_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_rxw_two_channels :
  assert property (rxw_valid != 4'b0000 |-> one_change(rxw_valid, rxw_chan));

  // LINK RESET
  a_quiet_after_link_reset :
  assert property ($past(link_reset) |-> rxw_valid == 4'b0000 && !rxb_valid && !fct_rx_valid &&
                   !fb_valid && !lctl_rx_valid && !ack_due && !nack_due);

  // NACK REQUEST
  a_nack_stable :
  assert property (nack_due && $past(nack_due) |-> $stable(nack_pol) && $stable(nack_seq));

  a_nack_falls_after_sent :
  assert property (nack_due && nack_sent |=> !nack_due);

  // RECEIVED CONTROLS
  a_fct_channel :
  assert property (fct_rx_valid |-> fct_rx_chan <= 4'd8);

  a_lane_control_type :
  assert property (lctl_rx_valid |-> lctl_rx_type inside {4'h8, 4'h9, 4'hA});

  // PULSES
  a_fb_pulse_known :
  assert property (!$isunknown({fb_valid, fct_rx_valid, rxb_valid, lctl_rx_valid, rxw_valid}));

endmodule

// Hold buffer bounds of the receive check.
module ysl_rxchk_hold_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        link_reset,
    input logic [ 2:0] un_wr_count,
    input logic [ 7:0] un_wr_base,
    input logic [ 7:0] hold_rd_ptr,
    input logic        un_desc_push,
    input logic [ 5:0] desc_rd_idx,
    input logic        jd_push,
    input logic        x_ready,
    input logic        y_ready,
    input logic [11:0] x_copy,
    input logic [11:0] y_copy,
    input logic [11:0] x_table,
    input logic [11:0] y_table
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || link_reset);

  // Words written never reach past 128 unreleased words.
  a_hold_no_overflow :
  assert property (un_wr_count != 3'd0 |->
                   8'(un_wr_base + {5'd0, un_wr_count} - hold_rd_ptr) <= 8'd128);

  a_hold_write_count :
  assert property (un_wr_count <= 3'd4);

  // Descriptors in flight, pushed by UNFRM and released by the reader
  logic [6:0] pushed;
  logic [6:0] judged;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      pushed <= '0;
      judged <= '0;
    end else begin
      pushed <= pushed + 7'(un_desc_push);
      judged <= judged + 7'(jd_push);
    end
  end

  a_verdict_follows_frame :
  assert property (7'(pushed - judged) <= 7'd34);

  a_descriptors_bounded :
  assert property (6'(pushed[5:0] - desc_rd_idx) <= 6'd32);

  // The release decision reads copies of the X and Y descriptors.
  a_x_copy_current :
  assert property (x_ready |-> x_copy == x_table);

  a_y_copy_current :
  assert property (y_ready |-> y_copy == y_table);

  c_hold_deep :
  cover property (8'(un_wr_base - hold_rd_ptr) > 8'd64);

endmodule
