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
    input logic         ack_sent,
    input logic         lctl_rx_valid,
    input logic [  3:0] lctl_rx_type,
    input logic [ 12:0] rst_n_copies,
    input logic [ 12:0] link_reset_copies,
    input logic [  1:0] order_copies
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

  // RESETS
  // Every stage acts on its own copies, which all follow the same input.
  a_rst_n_copies_agree :
  assert property (rst_n_copies == '0 || rst_n_copies == '1);

  a_link_reset_copies_agree :
  assert property (link_reset_copies == '0 || link_reset_copies == '1);

  // The item order reaches ANLS as one copy per item register.
  a_order_copies_agree :
  assert property (order_copies[0] == order_copies[1]);

  a_quiet_after_link_reset :
  assert property ($past(link_reset, 2) |-> rxw_valid == 4'b0000 && !rxb_valid && !fct_rx_valid &&
                   !fb_valid && !lctl_rx_valid && !ack_due && !nack_due);

  // ACK AND NACK REQUESTS
  // A sent pulse follows the cycle in which its word was placed, and the
  // stale request of that following cycle is ignored, so two pulses never
  // come back to back.
  a_nack_stable :
  assert property (nack_due && $past(nack_due) |-> $stable(nack_pol) && $stable(nack_seq));

  a_nack_sent_after_due :
  assert property (nack_sent |-> $past(nack_due));

  a_ack_sent_after_due :
  assert property (ack_sent |-> $past(ack_due));

  a_nack_stale_ignored :
  assert property (nack_sent |=> !nack_sent);

  a_ack_stale_ignored :
  assert property (ack_sent |=> !ack_sent);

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
    input logic [11:0] y_table,
    input logic [ 1:0] idx_step,
    input logic [ 1:0] rotate_step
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

  // The row select ahead of the window rotates on its own copy of the step.
  a_step_copy_agrees :
  assert property (rotate_step == idx_step);

  c_hold_deep :
  cover property (8'(un_wr_base - hold_rd_ptr) > 8'd64);

endmodule

// Request registers of JUDGE.
module ysl_rxchk_judge_sva (
    input logic clk,
    input logic rst_n,
    input logic link_reset,
    input logic recovering_reg,
    input logic nack_due,
    input logic nack_sent,
    input logic nack_loaded_reg,
    input logic nack_created_reg,
    input logic nack_again,
    input logic tx_set_change,
    input logic ack_due,
    input logic ack_reason_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || link_reset);

  // A NACK is due only while recovering, so one not sent when recovering
  // ends is withdrawn.
  a_nack_withdrawn :
  assert property (!recovering_reg |=> !nack_due);

  a_nack_falls_after_sent :
  assert property (nack_sent && !nack_loaded_reg && !nack_created_reg && !nack_again |=> !nack_due);

  a_nack_again :
  assert property (nack_again |=> nack_due);

  // Every ACK reason is in an ACK placed after it, including a reason judged
  // in the cycle an ACK was placed.
  a_ack_reason_due :
  assert property (ack_reason_reg |=> ack_due);

  c_nack_again_on_set_change :
  cover property (tx_set_change && nack_again);

endmodule
