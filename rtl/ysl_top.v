// Yonne-SLC multi-lane serial link controller.
`include "ysl_defs.vh"
module ysl_top (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          tx_lane_clk,
    input  wire                          tx_lane_rst_n,
    input  wire [`YSL_NUM_LANES-1:0]     rx_lane_clk,
    input  wire [`YSL_NUM_LANES-1:0]     rx_lane_rst_n,
    input  wire                          cg_test_en,

    // APB4 slave
    input  wire [`YSL_APB_ADDR_W-1:0]    s_apb_paddr,
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [31:0]                   s_apb_pwdata,
    input  wire [3:0]                    s_apb_pstrb,
    input  wire [2:0]                    s_apb_pprot,
    output wire [31:0]                   s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,
    output wire                          irq,

    // channel ports, channel c in bits [c*W +: W]
    input  wire [`YSL_NUM_CH*64-1:0]     s_axis_tdata,
    input  wire [`YSL_NUM_CH*8-1:0]      s_axis_tkeep,
    input  wire [`YSL_NUM_CH-1:0]        s_axis_tlast,
    input  wire [`YSL_NUM_CH-1:0]        s_axis_tuser,
    input  wire [`YSL_NUM_CH-1:0]        s_axis_tvalid,
    output wire [`YSL_NUM_CH-1:0]        s_axis_tready,
    output wire [`YSL_NUM_CH*64-1:0]     m_axis_tdata,
    output wire [`YSL_NUM_CH*8-1:0]      m_axis_tkeep,
    output wire [`YSL_NUM_CH-1:0]        m_axis_tlast,
    output wire [`YSL_NUM_CH-1:0]        m_axis_tuser,
    output wire [`YSL_NUM_CH-1:0]        m_axis_tvalid,
    input  wire [`YSL_NUM_CH-1:0]        m_axis_tready,

    // broadcast ports
    input  wire [63:0]                   s_bc_tdata,
    input  wire                          s_bc_tvalid,
    output wire                          s_bc_tready,
    output wire [63:0]                   m_bc_tdata,
    output wire                          m_bc_tvalid,
    input  wire                          m_bc_tready,

    // PHY lanes, lane i in bits [i*W +: W]
    output wire [`YSL_NUM_LANES*`YSL_PHY_W-1:0]   phy_tx_data,
    output wire [`YSL_NUM_LANES*`YSL_PHY_K_W-1:0] phy_tx_k,
    input  wire [`YSL_NUM_LANES*`YSL_PHY_W-1:0]   phy_rx_data,
    input  wire [`YSL_NUM_LANES*`YSL_PHY_K_W-1:0] phy_rx_k,
    input  wire [`YSL_NUM_LANES*`YSL_PHY_K_W-1:0] phy_rx_err,
    output wire [`YSL_NUM_LANES-1:0]     phy_powerdown,
    input  wire [`YSL_NUM_LANES-1:0]     phy_ready,
    input  wire [`YSL_NUM_LANES-1:0]     phy_sigdet
);

  // RESET ENTRY
  // Each reset port is registered once in its own clock, and every unit takes its reset from
  // that flop. The units then take registered copies of it, one per flop group.
  reg                                    rst_n_reg;
  reg                                    tx_lane_rst_n_reg;
  wire [`YSL_NUM_LANES-1:0]              rx_lane_rst_n_reg;

  always @(posedge clk) rst_n_reg <= rst_n;

  always @(posedge tx_lane_clk) tx_lane_rst_n_reg <= tx_lane_rst_n;

  genvar rx_lane;
  generate
    for (rx_lane = 0; rx_lane < `YSL_NUM_LANES; rx_lane = rx_lane + 1) begin : g_rx_reset
      reg lane_rst_n_reg;

      always @(posedge rx_lane_clk[rx_lane]) lane_rst_n_reg <= rx_lane_rst_n[rx_lane];

      assign rx_lane_rst_n_reg[rx_lane] = lane_rst_n_reg;
    end
  endgenerate

  // LINK CONTROL
  wire                                   link_reset;
  wire                                   link_fresh;
  wire                                   link_up;
  wire                                   retry_hold;
  wire [2:0]                             lanes_want;
  wire [`YSL_LANE_MASK_W-1:0]            tx_mask;
  wire [`YSL_LANE_MASK_W-1:0]            rx_mask;

  // CONFIG
  wire [`YSL_NUM_CH*4-1:0]               cfg_prio;
  wire [`YSL_NUM_CH*7-1:0]               cfg_resv;
  wire [`YSL_NUM_CH*64-1:0]              cfg_sched;
  wire [15:0]                            cfg_credit_limit;
  wire [15:0]                            cfg_slot_len;
  wire [15:0]                            cfg_tx_wait;
  wire [15:0]                            cfg_idle_interval;
  wire [15:0]                            cfg_full_timeout;
  wire [15:0]                            cfg_ack_timeout;
  wire [15:0]                            cfg_nack_timeout;
  wire [7:0]                             cfg_ack_delay;
  wire [`YSL_LANE_MASK_W-1:0]            cfg_lane_en;
  wire [7:0]                             cfg_err_threshold;
  wire [15:0]                            cfg_wake_timeout;

  // TX FRAME SOURCE
  wire [`YSL_NUM_CH-1:0]                 tx_ready;
  wire [`YSL_NUM_CH*7-1:0]               tx_len;
  wire                                   grant_valid;
  wire [2:0]                             grant_chan;
  wire                                   grant_take;
  wire [5:0]                             slot_now;
  wire                                   frm_start;
  wire [2:0]                             frm_start_chan;
  wire [6:0]                             frm_start_len;
  wire                                   frm_rd_en;
  wire [2:0]                             frm_rd_chan;
  wire [2:0]                             frm_rd_num;
  wire                                   frm_rd_valid;
  wire [`YSL_BEAT_W-1:0]                 frm_rd_data;
  wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0]  frm_rd_tag;
  wire                                   bc_tx_valid;
  wire [63:0]                            bc_tx_data;
  wire                                   bc_tx_pop;
  wire [`YSL_NUM_CH:0]                   fct_req;
  wire                                   fct_sent;
  wire [3:0]                             fct_sent_chan;
  wire [10:0]                            tx_occupancy;

  // RX DELIVERY
  wire [`YSL_BEAT_WORDS-1:0]             rxw_valid;
  wire [`YSL_BEAT_WORDS*3-1:0]           rxw_chan;
  wire [`YSL_BEAT_W-1:0]                 rxw_data;
  wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0]  rxw_tag;
  wire                                   rxb_valid;
  wire [63:0]                            rxb_data;
  wire                                   fct_rx_valid;
  wire [3:0]                             fct_rx_chan;

  // FEEDBACK
  wire                                   fb_valid;
  wire                                   fb_nack;
  wire                                   fb_pol;
  wire [`YSL_SEQ_W-1:0]                  fb_seq;
  wire                                   ack_due;
  wire                                   nack_due;
  wire                                   rx_pol;
  wire [`YSL_SEQ_W-1:0]                  rx_seq;
  wire                                   nack_pol;
  wire [`YSL_SEQ_W-1:0]                  nack_seq;
  wire                                   ack_sent;
  wire                                   nack_sent;

  // RETRY
  wire [`YSL_BEAT_WORDS-1:0]             st_wr_en;
  wire [`YSL_BEAT_ENTRY_W-1:0]           st_wr_entry;
  wire                                   st_bc_wr;
  wire [63:0]                            st_bc_data;
  wire                                   st_fct_wr;
  wire [3:0]                             st_fct_chan;
  wire [1:0]                             item_valid;
  wire [3:0]                             item_kind;
  wire [2*`YSL_SEQ_W-1:0]                item_seq;
  wire [`YSL_SEQ_W-1:0]                  snc_tx;
  wire                                   st_room_data;
  wire                                   st_room_bc;
  wire                                   st_room_fct;
  wire [2:0]                             st_pend_items;
  wire [10:0]                            st_pend_data;
  wire                                   p_tx;
  wire                                   rp_req;
  wire                                   rp_start;
  wire                                   rp_active;
  wire                                   rp_valid;
  wire [`YSL_BEAT_ENTRY_W-1:0]           rp_data;
  wire [2:0]                             rp_num;
  wire                                   rp_ready;
  wire [`YSL_SEQ_W-1:0]                  outstanding;

  // BEATS AND LANE-SET CONTROLS
  wire                                   tx_beat_valid;
  wire [`YSL_BEAT_W-1:0]                 tx_beat_data;
  wire [`YSL_BEAT_K_W-1:0]               tx_beat_k;
  wire                                   tx_beat_mark;
  wire                                   tx_beat_ready;
  wire                                   bound_req;
  wire                                   bound_ack;
  wire                                   lctl_req;
  wire [3:0]                             lctl_type;
  wire [`YSL_LANE_MASK_W-1:0]            lctl_mask;
  wire                                   lctl_sent;
  wire                                   rx_beat_valid;
  wire [`YSL_BEAT_W-1:0]                 rx_beat_data;
  wire [`YSL_BEAT_K_W-1:0]               rx_beat_k;
  wire [`YSL_BEAT_WORDS-1:0]             rx_beat_err;
  wire                                   rx_break;
  wire                                   tx_set_change;
  wire                                   lctl_rx_valid;
  wire [3:0]                             lctl_rx_type;
  wire [`YSL_LANE_MASK_W-1:0]            lctl_rx_mask;

  // LANES
  wire [`YSL_NUM_LANES-1:0]              ln_tx_valid;
  wire [`YSL_NUM_LANES*3-1:0]            ln_tx_num;
  wire [`YSL_NUM_LANES*`YSL_BEAT_W-1:0]  ln_tx_data;
  wire [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_tx_k;
  wire [`YSL_NUM_LANES*4-1:0]            ln_tx_level;
  wire [`YSL_NUM_LANES*3-1:0]            ln_rx_avail;
  wire [`YSL_NUM_LANES*`YSL_BEAT_W-1:0]  ln_rx_data;
  wire [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k;
  wire [`YSL_NUM_LANES*`YSL_BEAT_WORDS-1:0] ln_rx_err;
  wire [`YSL_NUM_LANES*3-1:0]            ln_rx_pop;
  wire [`YSL_NUM_LANES*`YSL_LS_W-1:0]    ln_state;
  wire [`YSL_NUM_LANES-1:0]              ln_enable;
  wire [`YSL_NUM_LANES-1:0]              ln_standby_req;
  wire [`YSL_NUM_LANES-1:0]              ln_wake_req;
  wire [`YSL_NUM_LANES*3-1:0]            ln_line_mode;
  wire [`YSL_NUM_LANES-1:0]              ln_standby_allow;
  wire [`YSL_NUM_LANES-1:0]              ln_standby_seen;

  // EVENTS
  wire [`YSL_EVT_VCBUF_W-1:0]            vcbuf_evt;
  wire [`YSL_EVT_TXFRM_W-1:0]            txfrm_evt;
  wire [`YSL_EVT_RETRY_W-1:0]            retry_evt;
  wire [`YSL_EVT_RXCHK_W-1:0]            rxchk_evt;
  wire [`YSL_EVT_BOND_W-1:0]             bond_evt;
  wire [`YSL_NUM_LANES*`YSL_EVT_LANE_W-1:0] ln_evt;

  ysl_vcbuf u_vcbuf (
      .clk            (clk),
      .rst_n          (rst_n_reg),
      .cg_test_en     (cg_test_en),
      .link_reset     (link_reset),
      .link_up        (link_up),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .s_bc_tdata     (s_bc_tdata),
      .s_bc_tvalid    (s_bc_tvalid),
      .s_bc_tready    (s_bc_tready),
      .m_bc_tdata     (m_bc_tdata),
      .m_bc_tvalid    (m_bc_tvalid),
      .m_bc_tready    (m_bc_tready),
      .cfg_tx_wait    (cfg_tx_wait),
      .tx_ready       (tx_ready),
      .tx_len         (tx_len),
      .frm_start      (frm_start),
      .frm_start_chan (frm_start_chan),
      .frm_start_len  (frm_start_len),
      .frm_rd_en      (frm_rd_en),
      .frm_rd_chan    (frm_rd_chan),
      .frm_rd_num     (frm_rd_num),
      .frm_rd_valid   (frm_rd_valid),
      .frm_rd_data    (frm_rd_data),
      .frm_rd_tag     (frm_rd_tag),
      .bc_tx_valid    (bc_tx_valid),
      .bc_tx_data     (bc_tx_data),
      .bc_tx_pop    (bc_tx_pop),
      .fct_req        (fct_req),
      .fct_sent       (fct_sent),
      .fct_sent_chan  (fct_sent_chan),
      .fct_rx_valid   (fct_rx_valid),
      .fct_rx_chan    (fct_rx_chan),
      .rxw_valid      (rxw_valid),
      .rxw_chan       (rxw_chan),
      .rxw_data       (rxw_data),
      .rxw_tag        (rxw_tag),
      .rxb_valid      (rxb_valid),
      .rxb_data       (rxb_data),
      .tx_occupancy   (tx_occupancy),
      .evt            (vcbuf_evt)
  );

  ysl_qos u_qos (
      .clk              (clk),
      .rst_n            (rst_n_reg),
      .cg_test_en       (cg_test_en),
      .link_reset       (link_reset),
      .cfg_prio         (cfg_prio),
      .cfg_resv         (cfg_resv),
      .cfg_sched        (cfg_sched),
      .cfg_credit_limit (cfg_credit_limit),
      .cfg_slot_len     (cfg_slot_len),
      .tx_ready         (tx_ready),
      .grant_valid      (grant_valid),
      .grant_chan       (grant_chan),
      .grant_take       (grant_take),
      .slot_now         (slot_now)
  );

  ysl_txfrm u_txfrm (
      .clk               (clk),
      .rst_n             (rst_n_reg),
      .cg_test_en        (cg_test_en),
      .link_reset        (link_reset),
      .link_up           (link_up),
      .cfg_idle_interval (cfg_idle_interval),
      .cfg_full_timeout  (cfg_full_timeout),
      .grant_valid       (grant_valid),
      .grant_chan        (grant_chan),
      .grant_take        (grant_take),
      .tx_ready          (tx_ready),
      .tx_len            (tx_len),
      .frm_start         (frm_start),
      .frm_start_chan    (frm_start_chan),
      .frm_start_len     (frm_start_len),
      .frm_rd_en         (frm_rd_en),
      .frm_rd_chan       (frm_rd_chan),
      .frm_rd_num        (frm_rd_num),
      .frm_rd_valid      (frm_rd_valid),
      .frm_rd_data       (frm_rd_data),
      .frm_rd_tag        (frm_rd_tag),
      .bc_tx_valid       (bc_tx_valid),
      .bc_tx_data        (bc_tx_data),
      .bc_tx_pop       (bc_tx_pop),
      .fct_req           (fct_req),
      .fct_sent          (fct_sent),
      .fct_sent_chan     (fct_sent_chan),
      .ack_due           (ack_due),
      .nack_due          (nack_due),
      .rx_pol            (rx_pol),
      .rx_seq            (rx_seq),
      .nack_pol          (nack_pol),
      .nack_seq          (nack_seq),
      .ack_sent          (ack_sent),
      .nack_sent         (nack_sent),
      .st_wr_en          (st_wr_en),
      .st_wr_entry       (st_wr_entry),
      .st_bc_wr          (st_bc_wr),
      .st_bc_data        (st_bc_data),
      .st_fct_wr         (st_fct_wr),
      .st_fct_chan       (st_fct_chan),
      .item_valid        (item_valid),
      .item_kind         (item_kind),
      .item_seq          (item_seq),
      .snc_tx            (snc_tx),
      .st_room_data      (st_room_data),
      .st_room_bc        (st_room_bc),
      .st_room_fct       (st_room_fct),
      .st_pend_items     (st_pend_items),
      .st_pend_data      (st_pend_data),
      .p_tx              (p_tx),
      .rp_req            (rp_req),
      .rp_start          (rp_start),
      .rp_active         (rp_active),
      .rp_valid          (rp_valid),
      .rp_data           (rp_data),
      .rp_num            (rp_num),
      .rp_ready          (rp_ready),
      .lctl_req          (lctl_req),
      .lctl_type         (lctl_type),
      .lctl_mask         (lctl_mask),
      .lctl_sent         (lctl_sent),
      .bound_req         (bound_req),
      .bound_ack         (bound_ack),
      .tx_beat_valid     (tx_beat_valid),
      .tx_beat_data      (tx_beat_data),
      .tx_beat_k         (tx_beat_k),
      .tx_beat_mark      (tx_beat_mark),
      .tx_beat_ready     (tx_beat_ready),
      .evt               (txfrm_evt)
  );

  ysl_retry u_retry (
      .clk             (clk),
      .rst_n           (rst_n_reg),
      .cg_test_en      (cg_test_en),
      .link_reset      (link_reset),
      .retry_hold      (retry_hold),
      .cfg_ack_timeout (cfg_ack_timeout),
      .st_wr_en        (st_wr_en),
      .st_wr_entry     (st_wr_entry),
      .st_bc_wr        (st_bc_wr),
      .st_bc_data      (st_bc_data),
      .st_fct_wr       (st_fct_wr),
      .st_fct_chan     (st_fct_chan),
      .item_valid      (item_valid),
      .item_kind       (item_kind),
      .item_seq        (item_seq),
      .snc_tx          (snc_tx),
      .st_room_data    (st_room_data),
      .st_room_bc      (st_room_bc),
      .st_room_fct     (st_room_fct),
      .st_pend_items   (st_pend_items),
      .st_pend_data    (st_pend_data),
      .p_tx            (p_tx),
      .fb_valid        (fb_valid),
      .fb_nack         (fb_nack),
      .fb_pol          (fb_pol),
      .fb_seq          (fb_seq),
      .rp_req          (rp_req),
      .rp_start        (rp_start),
      .rp_active       (rp_active),
      .rp_valid        (rp_valid),
      .rp_data         (rp_data),
      .rp_num          (rp_num),
      .rp_ready        (rp_ready),
      .outstanding     (outstanding),
      .evt             (retry_evt)
  );

  ysl_rxchk u_rxchk (
      .clk              (clk),
      .rst_n            (rst_n_reg),
      .cg_test_en       (cg_test_en),
      .link_reset       (link_reset),
      .cfg_nack_timeout (cfg_nack_timeout),
      .cfg_ack_delay    (cfg_ack_delay),
      .rx_beat_valid    (rx_beat_valid),
      .rx_beat_data     (rx_beat_data),
      .rx_beat_k        (rx_beat_k),
      .rx_beat_err      (rx_beat_err),
      .rx_break         (rx_break),
      .tx_set_change    (tx_set_change),
      .rxw_valid        (rxw_valid),
      .rxw_chan         (rxw_chan),
      .rxw_data         (rxw_data),
      .rxw_tag          (rxw_tag),
      .rxb_valid        (rxb_valid),
      .rxb_data         (rxb_data),
      .fct_rx_valid     (fct_rx_valid),
      .fct_rx_chan      (fct_rx_chan),
      .fb_valid         (fb_valid),
      .fb_nack          (fb_nack),
      .fb_pol           (fb_pol),
      .fb_seq           (fb_seq),
      .ack_due          (ack_due),
      .nack_due         (nack_due),
      .rx_pol           (rx_pol),
      .rx_seq           (rx_seq),
      .nack_pol         (nack_pol),
      .nack_seq         (nack_seq),
      .ack_sent         (ack_sent),
      .nack_sent        (nack_sent),
      .lctl_rx_valid    (lctl_rx_valid),
      .lctl_rx_type     (lctl_rx_type),
      .lctl_rx_mask     (lctl_rx_mask),
      .evt              (rxchk_evt)
  );

  ysl_bond u_bond (
      .clk              (clk),
      .rst_n            (rst_n_reg),
      .cg_test_en       (cg_test_en),
      .link_reset       (link_reset),
      .cfg_lane_en      (cfg_lane_en),
      .cfg_wake_timeout (cfg_wake_timeout),
      .lanes_want       (lanes_want),
      .tx_beat_valid    (tx_beat_valid),
      .tx_beat_data     (tx_beat_data),
      .tx_beat_k        (tx_beat_k),
      .tx_beat_mark     (tx_beat_mark),
      .tx_beat_ready    (tx_beat_ready),
      .bound_req        (bound_req),
      .bound_ack        (bound_ack),
      .lctl_req         (lctl_req),
      .lctl_type        (lctl_type),
      .lctl_mask        (lctl_mask),
      .lctl_sent        (lctl_sent),
      .rx_beat_valid    (rx_beat_valid),
      .rx_beat_data     (rx_beat_data),
      .rx_beat_k        (rx_beat_k),
      .rx_beat_err      (rx_beat_err),
      .rx_break         (rx_break),
      .tx_set_change    (tx_set_change),
      .lctl_rx_valid    (lctl_rx_valid),
      .lctl_rx_type     (lctl_rx_type),
      .lctl_rx_mask     (lctl_rx_mask),
      .ln_tx_valid      (ln_tx_valid),
      .ln_tx_num        (ln_tx_num),
      .ln_tx_data       (ln_tx_data),
      .ln_tx_k          (ln_tx_k),
      .ln_tx_level      (ln_tx_level),
      .ln_rx_avail      (ln_rx_avail),
      .ln_rx_data       (ln_rx_data),
      .ln_rx_k          (ln_rx_k),
      .ln_rx_err        (ln_rx_err),
      .ln_rx_pop        (ln_rx_pop),
      .ln_state         (ln_state),
      .ln_enable        (ln_enable),
      .ln_standby_req   (ln_standby_req),
      .ln_wake_req      (ln_wake_req),
      .ln_line_mode     (ln_line_mode),
      .ln_standby_allow (ln_standby_allow),
      .ln_standby_seen  (ln_standby_seen),
      .link_up          (link_up),
      .retry_hold       (retry_hold),
      .tx_mask          (tx_mask),
      .rx_mask          (rx_mask),
      .evt              (bond_evt)
  );

  genvar lane;
  generate
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin : g_lane
      ysl_lane #(
          .LANE_ID(lane)
      ) u_lane (
          .clk               (clk),
          .rst_n             (rst_n_reg),
          .tx_lane_clk       (tx_lane_clk),
          .tx_lane_rst_n     (tx_lane_rst_n_reg),
          .rx_lane_clk       (rx_lane_clk[lane]),
          .rx_lane_rst_n     (rx_lane_rst_n_reg[lane]),
          .cg_test_en        (cg_test_en),
          .link_reset        (link_reset),
          .link_fresh        (link_fresh),
          .cfg_err_threshold (cfg_err_threshold),
          .enable            (ln_enable[lane]),
          .standby_req       (ln_standby_req[lane]),
          .standby_allow     (ln_standby_allow[lane]),
          .wake_req          (ln_wake_req[lane]),
          .state             (ln_state[lane*`YSL_LS_W+:`YSL_LS_W]),
          .line_mode         (ln_line_mode[lane*3+:3]),
          .standby_seen      (ln_standby_seen[lane]),
          .tx_valid          (ln_tx_valid[lane]),
          .tx_num            (ln_tx_num[lane*3+:3]),
          .tx_data           (ln_tx_data[lane*`YSL_BEAT_W+:`YSL_BEAT_W]),
          .tx_k              (ln_tx_k[lane*`YSL_BEAT_K_W+:`YSL_BEAT_K_W]),
          .tx_level          (ln_tx_level[lane*4+:4]),
          .rx_avail          (ln_rx_avail[lane*3+:3]),
          .rx_data           (ln_rx_data[lane*`YSL_BEAT_W+:`YSL_BEAT_W]),
          .rx_k              (ln_rx_k[lane*`YSL_BEAT_K_W+:`YSL_BEAT_K_W]),
          .rx_err            (ln_rx_err[lane*`YSL_BEAT_WORDS+:`YSL_BEAT_WORDS]),
          .rx_pop            (ln_rx_pop[lane*3+:3]),
          .phy_tx_data       (phy_tx_data[lane*`YSL_PHY_W+:`YSL_PHY_W]),
          .phy_tx_k          (phy_tx_k[lane*`YSL_PHY_K_W+:`YSL_PHY_K_W]),
          .phy_rx_data       (phy_rx_data[lane*`YSL_PHY_W+:`YSL_PHY_W]),
          .phy_rx_k          (phy_rx_k[lane*`YSL_PHY_K_W+:`YSL_PHY_K_W]),
          .phy_rx_err        (phy_rx_err[lane*`YSL_PHY_K_W+:`YSL_PHY_K_W]),
          .phy_powerdown     (phy_powerdown[lane]),
          .phy_ready         (phy_ready[lane]),
          .phy_sigdet        (phy_sigdet[lane]),
          .evt               (ln_evt[lane*`YSL_EVT_LANE_W+:`YSL_EVT_LANE_W])
      );
    end
  endgenerate

  ysl_mgmt u_mgmt (
      .clk               (clk),
      .rst_n             (rst_n_reg),
      .cg_test_en        (cg_test_en),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .link_reset        (link_reset),
      .link_fresh        (link_fresh),
      .link_up           (link_up),
      .retry_hold        (retry_hold),
      .lanes_want        (lanes_want),
      .cfg_prio          (cfg_prio),
      .cfg_resv          (cfg_resv),
      .cfg_sched         (cfg_sched),
      .cfg_credit_limit  (cfg_credit_limit),
      .cfg_slot_len      (cfg_slot_len),
      .cfg_tx_wait       (cfg_tx_wait),
      .cfg_idle_interval (cfg_idle_interval),
      .cfg_full_timeout  (cfg_full_timeout),
      .cfg_ack_timeout   (cfg_ack_timeout),
      .cfg_nack_timeout  (cfg_nack_timeout),
      .cfg_ack_delay     (cfg_ack_delay),
      .cfg_lane_en       (cfg_lane_en),
      .cfg_err_threshold (cfg_err_threshold),
      .cfg_wake_timeout  (cfg_wake_timeout),
      .ln_state          (ln_state),
      .ln_evt            (ln_evt),
      .tx_mask           (tx_mask),
      .rx_mask           (rx_mask),
      .tx_occupancy      (tx_occupancy),
      .outstanding       (outstanding),
      .slot_now          (slot_now),
      .vcbuf_evt         (vcbuf_evt),
      .txfrm_evt         (txfrm_evt),
      .retry_evt         (retry_evt),
      .rxchk_evt         (rxchk_evt),
      .bond_evt          (bond_evt)
  );

endmodule
