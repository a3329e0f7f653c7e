// Receive check pipeline: DEMUX, UNFRM, ANLS and JUDGE.
`include "ysl_defs.vh"
module ysl_rxchk (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // config
    input wire [15:0] cfg_nack_timeout,
    input wire [ 7:0] cfg_ack_delay,

    // beats from bond
    input wire                       rx_beat_valid,
    input wire [    `YSL_BEAT_W-1:0] rx_beat_data,
    input wire [  `YSL_BEAT_K_W-1:0] rx_beat_k,
    input wire [`YSL_BEAT_WORDS-1:0] rx_beat_err,
    input wire                       rx_break,
    input wire                       tx_set_change,

    // accepted frames and tokens
    output wire [           `YSL_BEAT_WORDS-1:0] rxw_valid,
    output wire [         `YSL_BEAT_WORDS*3-1:0] rxw_chan,
    output wire [               `YSL_BEAT_W-1:0] rxw_data,
    output wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag,
    output wire                                  rxb_valid,
    output wire [                          63:0] rxb_data,
    output wire                                  fct_rx_valid,
    output wire [                           3:0] fct_rx_chan,

    // feedback received
    output wire                  fb_valid,
    output wire                  fb_nack,
    output wire                  fb_pol,
    output wire [`YSL_SEQ_W-1:0] fb_seq,

    // feedback to send
    output wire                  ack_due,
    output wire                  nack_due,
    output wire                  rx_pol,
    output wire [`YSL_SEQ_W-1:0] rx_seq,
    output wire                  nack_pol,
    output wire [`YSL_SEQ_W-1:0] nack_seq,
    input  wire                  ack_sent,
    input  wire                  nack_sent,

    // lane-set controls received
    output wire                        lctl_rx_valid,
    output wire [                 3:0] lctl_rx_type,
    output wire [`YSL_LANE_MASK_W-1:0] lctl_rx_mask,

    output wire [`YSL_EVT_RXCHK_W-1:0] evt
);

  // DEMUX
  wire                       dm_valid;
  wire                       dm_break;
  wire [    `YSL_BEAT_W-1:0] dm_words;
  wire [`YSL_BEAT_WORDS-1:0] dm_data;
  wire [`YSL_BEAT_WORDS-1:0] dm_sdf;
  wire [`YSL_BEAT_WORDS-1:0] dm_sbf;
  wire [`YSL_BEAT_WORDS-1:0] dm_eop;
  wire [`YSL_BEAT_WORDS-1:0] dm_edf;
  wire [`YSL_BEAT_WORDS-1:0] dm_ebf;
  wire [`YSL_BEAT_WORDS-1:0] dm_scw;
  wire [`YSL_BEAT_WORDS-1:0] dm_invalid;
  wire                       dm_overflow;

  ysl_rxchk_demux u_demux (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (cg_test_en),
      .link_reset   (link_reset),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat_data (rx_beat_data),
      .rx_beat_k    (rx_beat_k),
      .rx_beat_err  (rx_beat_err),
      .rx_break     (rx_break),
      .dm_valid     (dm_valid),
      .dm_break     (dm_break),
      .dm_words     (dm_words),
      .dm_data      (dm_data),
      .dm_sdf       (dm_sdf),
      .dm_sbf       (dm_sbf),
      .dm_eop       (dm_eop),
      .dm_edf       (dm_edf),
      .dm_ebf       (dm_ebf),
      .dm_scw       (dm_scw),
      .dm_invalid   (dm_invalid),
      .dm_overflow  (dm_overflow)
  );

  // UNFRM WALK
  wire                   step_valid;
  wire                   step_break_err;
  wire                   step_rollback;
  wire [            3:0] step_err;
  wire [            3:0] step_emit;
  wire [            3:0] step_eop;
  wire [            3:0] step_accept;
  wire [            3:0] step_bc;
  wire [            3:0] step_bc_high;
  wire [            3:0] step_mask;
  wire [            3:0] step_open;
  wire [            3:0] step_end;
  wire                   step_end_bc;
  wire [            3:0] step_ctrl;
  wire [            3:0] step_discard;
  wire                   step_framing;
  wire                   step_code;
  wire                   step_damage;
  wire [`YSL_BEAT_W-1:0] step_words;
  wire [            7:0] hold_wr_ptr;
  wire [            7:0] hold_rd_ptr;
  wire [            1:0] desc_step;

  ysl_rxchk_unfrm u_unfrm (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_test_en    (cg_test_en),
      .link_reset    (link_reset),
      .dm_valid      (dm_valid),
      .dm_break      (dm_break),
      .dm_words      (dm_words),
      .dm_data       (dm_data),
      .dm_sdf        (dm_sdf),
      .dm_sbf        (dm_sbf),
      .dm_eop        (dm_eop),
      .dm_edf        (dm_edf),
      .dm_ebf        (dm_ebf),
      .dm_scw        (dm_scw),
      .dm_invalid    (dm_invalid),
      .hold_rd_ptr   (hold_rd_ptr),
      .desc_step     (desc_step),
      .wr_ptr        (hold_wr_ptr),
      .step_valid    (step_valid),
      .step_break_err(step_break_err),
      .step_rollback (step_rollback),
      .step_err      (step_err),
      .step_emit     (step_emit),
      .step_eop      (step_eop),
      .step_accept   (step_accept),
      .step_bc       (step_bc),
      .step_bc_high  (step_bc_high),
      .step_mask     (step_mask),
      .step_open     (step_open),
      .step_end      (step_end),
      .step_end_bc   (step_end_bc),
      .step_ctrl     (step_ctrl),
      .step_discard  (step_discard),
      .step_framing  (step_framing),
      .step_code     (step_code),
      .step_damage   (step_damage),
      .step_words    (step_words)
  );

  // UNFRM ASSEMBLY
  wire                                                un_valid;
  wire [                                         2:0] un_err;
  wire                                                un_has_frame;
  wire                                                un_has_ctrl;
  wire [                                         1:0] un_ctrl_first;
  wire                                                un_frame_bc;
  wire [                                         1:0] un_end_pos;
  wire [                                         1:0] un_ctrl_pos;
  wire [                                        15:0] un_seg1_pick;
  wire [                                         2:0] un_seg1_count;
  wire                                                un_seg1_fresh;
  wire [                                        15:0] un_seg2_pick;
  wire [                                         2:0] un_seg2_count;
  wire [                             `YSL_BEAT_W-1:0] un_words;
  wire [                                        63:0] un_bc_msg;
  wire [                                         2:0] un_wr_count;
  wire [                                         7:0] un_wr_base;
  wire [`YSL_BEAT_WORDS*(`YSL_WORD_W+`YSL_TAG_W)-1:0] un_wr_entries;
  wire                                                un_desc_push;
  wire [                                         2:0] un_desc_off;
  wire [                                         2:0] un_desc_chan;
  wire                                                un_ev_framing;
  wire                                                un_ev_code;
  wire                                                un_ev_damage;

  ysl_rxchk_assemble u_assemble (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_test_en    (cg_test_en),
      .link_reset    (link_reset),
      .step_valid    (step_valid),
      .step_break_err(step_break_err),
      .step_rollback (step_rollback),
      .step_err      (step_err),
      .step_emit     (step_emit),
      .step_eop      (step_eop),
      .step_accept   (step_accept),
      .step_bc       (step_bc),
      .step_bc_high  (step_bc_high),
      .step_mask     (step_mask),
      .step_open     (step_open),
      .step_end      (step_end),
      .step_end_bc   (step_end_bc),
      .step_ctrl     (step_ctrl),
      .step_discard  (step_discard),
      .step_framing  (step_framing),
      .step_code     (step_code),
      .step_damage   (step_damage),
      .step_words    (step_words),
      .wr_ptr        (hold_wr_ptr),
      .un_valid      (un_valid),
      .un_err        (un_err),
      .un_has_frame  (un_has_frame),
      .un_has_ctrl   (un_has_ctrl),
      .un_ctrl_first (un_ctrl_first),
      .un_frame_bc   (un_frame_bc),
      .un_end_pos    (un_end_pos),
      .un_ctrl_pos   (un_ctrl_pos),
      .un_seg1_pick  (un_seg1_pick),
      .un_seg1_count (un_seg1_count),
      .un_seg1_fresh (un_seg1_fresh),
      .un_seg2_pick  (un_seg2_pick),
      .un_seg2_count (un_seg2_count),
      .un_words      (un_words),
      .un_bc_msg     (un_bc_msg),
      .un_wr_count   (un_wr_count),
      .un_wr_base    (un_wr_base),
      .un_wr_entries (un_wr_entries),
      .un_desc_push  (un_desc_push),
      .un_desc_off   (un_desc_off),
      .un_desc_chan  (un_desc_chan),
      .un_ev_framing (un_ev_framing),
      .un_ev_code    (un_ev_code),
      .un_ev_damage  (un_ev_damage)
  );

  // ANLS
  wire        an_valid;
  wire [ 2:0] an_err;
  wire [13:0] an_item1_kind;
  wire        an_item1_pol;
  wire [ 6:0] an_item1_seq;
  wire [ 3:0] an_item1_arg;
  wire [13:0] an_item2_kind;
  wire        an_item2_pol;
  wire [ 6:0] an_item2_seq;
  wire [ 3:0] an_item2_arg;
  wire [63:0] an_bc_msg;

  ysl_rxchk_anls u_anls (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (cg_test_en),
      .link_reset   (link_reset),
      .un_valid     (un_valid),
      .un_err       (un_err),
      .un_has_frame (un_has_frame),
      .un_has_ctrl  (un_has_ctrl),
      .un_ctrl_first(un_ctrl_first),
      .un_frame_bc  (un_frame_bc),
      .un_end_pos   (un_end_pos),
      .un_ctrl_pos  (un_ctrl_pos),
      .un_seg1_pick (un_seg1_pick),
      .un_seg1_count(un_seg1_count),
      .un_seg1_fresh(un_seg1_fresh),
      .un_seg2_pick (un_seg2_pick),
      .un_seg2_count(un_seg2_count),
      .un_words     (un_words),
      .un_bc_msg    (un_bc_msg),
      .an_valid     (an_valid),
      .an_err       (an_err),
      .an_item1_kind(an_item1_kind),
      .an_item1_pol (an_item1_pol),
      .an_item1_seq (an_item1_seq),
      .an_item1_arg (an_item1_arg),
      .an_item2_kind(an_item2_kind),
      .an_item2_pol (an_item2_pol),
      .an_item2_seq (an_item2_seq),
      .an_item2_arg (an_item2_arg),
      .an_bc_msg    (an_bc_msg)
  );

  // JUDGE
  // The framing, code and damage events of the earlier stages join the JUDGE
  // events in one register. An input FIFO overflow counts as a framing error,
  // and a frame damaged by an invalid word as a CRC error.
  wire                        jd_push;
  wire                        jd_accept;
  reg  [`YSL_EVT_RXCHK_W-1:0] stage_evt;

  always @* begin
    stage_evt                      = {`YSL_EVT_RXCHK_W{1'b0}};
    stage_evt[`YSL_EV_FRAMING_ERR] = un_ev_framing || dm_overflow;
    stage_evt[`YSL_EV_CODE_ERR]    = un_ev_code;
    stage_evt[`YSL_EV_CRC_ERR]     = un_ev_damage;
  end

  ysl_rxchk_judge u_judge (
      .clk             (clk),
      .rst_n           (rst_n),
      .cg_test_en      (cg_test_en),
      .link_reset      (link_reset),
      .cfg_nack_timeout(cfg_nack_timeout),
      .cfg_ack_delay   (cfg_ack_delay),
      .an_valid        (an_valid),
      .an_err          (an_err),
      .an_item1_kind   (an_item1_kind),
      .an_item1_pol    (an_item1_pol),
      .an_item1_seq    (an_item1_seq),
      .an_item1_arg    (an_item1_arg),
      .an_item2_kind   (an_item2_kind),
      .an_item2_pol    (an_item2_pol),
      .an_item2_seq    (an_item2_seq),
      .an_item2_arg    (an_item2_arg),
      .an_bc_msg       (an_bc_msg),
      .stage_evt       (stage_evt),
      .tx_set_change   (tx_set_change),
      .jd_push         (jd_push),
      .jd_accept       (jd_accept),
      .rxb_valid       (rxb_valid),
      .rxb_data        (rxb_data),
      .fct_rx_valid    (fct_rx_valid),
      .fct_rx_chan     (fct_rx_chan),
      .fb_valid        (fb_valid),
      .fb_nack         (fb_nack),
      .fb_pol          (fb_pol),
      .fb_seq          (fb_seq),
      .ack_due         (ack_due),
      .nack_due        (nack_due),
      .rx_pol          (rx_pol),
      .rx_seq          (rx_seq),
      .nack_pol        (nack_pol),
      .nack_seq        (nack_seq),
      .ack_sent        (ack_sent),
      .nack_sent       (nack_sent),
      .lctl_rx_valid   (lctl_rx_valid),
      .lctl_rx_type    (lctl_rx_type),
      .lctl_rx_mask    (lctl_rx_mask),
      .jd_evt          (evt)
  );

  // HOLD BUFFER
  ysl_rxchk_hold u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (cg_test_en),
      .link_reset   (link_reset),
      .un_wr_count  (un_wr_count),
      .un_wr_base   (un_wr_base),
      .un_wr_entries(un_wr_entries),
      .un_desc_push (un_desc_push),
      .un_desc_off  (un_desc_off),
      .un_desc_chan (un_desc_chan),
      .jd_push      (jd_push),
      .jd_accept    (jd_accept),
      .hold_rd_ptr  (hold_rd_ptr),
      .desc_step    (desc_step),
      .rxw_valid    (rxw_valid),
      .rxw_chan     (rxw_chan),
      .rxw_data     (rxw_data),
      .rxw_tag      (rxw_tag)
  );

endmodule
