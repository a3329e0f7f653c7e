// APB registers, counters, interrupt and the configuration of every unit.
`include "ysl_defs.vh"
module ysl_mgmt (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,

    // APB4 slave
    input  wire [`YSL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                2:0] s_apb_pprot,    // every access is allowed
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,

    // link control
    output wire       link_reset,
    output wire       link_fresh,
    input  wire       link_up,
    input  wire       retry_hold,
    output wire [2:0] lanes_want,

    // config
    output wire [   `YSL_NUM_CH*4-1:0] cfg_prio,
    output wire [   `YSL_NUM_CH*7-1:0] cfg_resv,
    output wire [  `YSL_NUM_CH*64-1:0] cfg_sched,
    output wire [                15:0] cfg_credit_limit,
    output wire [                15:0] cfg_slot_len,
    output wire [                15:0] cfg_tx_wait,
    output wire [                15:0] cfg_idle_interval,
    output wire [                15:0] cfg_full_timeout,
    output wire [                15:0] cfg_ack_timeout,
    output wire [                15:0] cfg_nack_timeout,
    output wire [                 7:0] cfg_ack_delay,
    output wire [`YSL_LANE_MASK_W-1:0] cfg_lane_en,
    output wire [                 7:0] cfg_err_threshold,
    output wire [                15:0] cfg_wake_timeout,

    // status and events
    input wire [      `YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state,
    input wire [`YSL_NUM_LANES*`YSL_EVT_LANE_W-1:0] ln_evt,
    input wire [              `YSL_LANE_MASK_W-1:0] tx_mask,
    input wire [              `YSL_LANE_MASK_W-1:0] rx_mask,
    input wire [                              10:0] tx_occupancy,
    input wire [                    `YSL_SEQ_W-1:0] outstanding,
    input wire [                               5:0] slot_now,
    // Some events have no counter of their own and are kept for debug
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [              `YSL_EVT_VCBUF_W-1:0] vcbuf_evt,
    input wire [              `YSL_EVT_TXFRM_W-1:0] txfrm_evt,
    input wire [              `YSL_EVT_RETRY_W-1:0] retry_evt,
    input wire [              `YSL_EVT_RXCHK_W-1:0] rxchk_evt,
    input wire [               `YSL_EVT_BOND_W-1:0] bond_evt
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam NUM_CH = `YSL_NUM_CH;
  localparam NUM_LANES = `YSL_NUM_LANES;
  localparam NUM_COUNTERS = `YSL_NUM_COUNTERS + 2 * NUM_LANES;
  localparam COUNTER_GROUPS = (NUM_COUNTERS + 3) / 4;  // four counters, 64 reset loads

  // Reset copies, none with more than 64 loads
  localparam COPY_LINK_CFG = 0;
  localparam COPY_TIMEOUTS = 1;
  localparam COPY_TIMERS = 2;
  localparam COPY_POLICY = 3;
  localparam COPY_IRQ = 4;
  localparam COPY_CHANNEL = 5;  // channels 0 to 3, then 4 to 7
  localparam COPY_SCHED = 7;  // one per channel
  localparam COPY_COUNTER = COPY_SCHED + NUM_CH;
  localparam RESET_COPIES = COPY_COUNTER + COUNTER_GROUPS;

  // RESET COPIES
  wire [RESET_COPIES-1:0] rst_copy_n;

  ysl_reset_copy #(
      .COPIES(RESET_COPIES)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy_n)
  );

  // APB CAPTURE
  // The request is registered in the setup cycle, so the decode below starts at flops. A setup
  // seen while the unit is still in reset is captured as well and completes once it is out.
  reg  [`YSL_APB_ADDR_W-1:0] addr_reg;
  reg                        write_reg;
  reg  [               31:0] wdata_reg;
  reg  [                3:0] strobe_reg;
  wire                       capture = s_apb_psel && !s_apb_penable;
  wire                       capture_gclk;

  ysl_clock_gate #(
      .FLOPS(`YSL_APB_ADDR_W + 1 + 32 + 4)
  ) u_capture_gate (
      .clk    (clk),
      .en     (capture),
      .test_en(cg_test_en),
      .gclk   (capture_gclk)
  );

  always @(posedge capture_gclk) begin
    addr_reg   <= s_apb_paddr;
    write_reg  <= s_apb_pwrite;
    wdata_reg  <= s_apb_pwdata;
    strobe_reg <= s_apb_pstrb;
  end

  // APB HANDSHAKE
  // access_reg marks the first access cycle. In reset it still follows the setup phase, so a
  // setup in the last cycle of rst_n completes with its one wait state. After reset, an access
  // phase with no transfer under way (one left open by a reset) is taken as if just set up.
  reg  access_reg;
  reg  pready_reg;
  reg  write_ok_reg;
  reg  pslverr_reg;
  wire mapped;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg   <= capture;
      pready_reg   <= 1'b0;
      write_ok_reg <= 1'b0;
      pslverr_reg  <= 1'b0;
    end else begin
      access_reg   <= s_apb_psel && (!s_apb_penable || (!access_reg && !pready_reg));
      pready_reg   <= access_reg;
      write_ok_reg <= access_reg && write_reg && mapped;
      pslverr_reg  <= access_reg && !mapped;
    end
  end

  wire write_now = write_ok_reg;  // the cycle in which a write takes effect

  // ADDRESS DECODE
  // Every register has its own match on the registered address. The read is an AND-OR over the
  // matches, so no select drives more than one register's bits.
  wire hit_id = (addr_reg == `YSL_REG_ID);
  wire hit_ctrl = (addr_reg == `YSL_REG_CTRL);
  wire hit_status = (addr_reg == `YSL_REG_STATUS);
  wire hit_lane_state = (addr_reg == `YSL_REG_LANE_STATE);
  wire hit_irq_status = (addr_reg == `YSL_REG_IRQ_STATUS);
  wire hit_irq_enable = (addr_reg == `YSL_REG_IRQ_ENABLE);
  wire hit_lane_cfg = (addr_reg == `YSL_REG_LANE_CFG);
  wire hit_err_threshold = (addr_reg == `YSL_REG_ERR_THRESHOLD);
  wire hit_ack_timeout = (addr_reg == `YSL_REG_ACK_TIMEOUT);
  wire hit_nack_timeout = (addr_reg == `YSL_REG_NACK_TIMEOUT);
  wire hit_full_timeout = (addr_reg == `YSL_REG_FULL_TIMEOUT);
  wire hit_idle_interval = (addr_reg == `YSL_REG_IDLE_INTERVAL);
  wire hit_ack_delay = (addr_reg == `YSL_REG_ACK_DELAY);
  wire hit_tx_wait = (addr_reg == `YSL_REG_TX_WAIT);
  wire hit_credit_limit = (addr_reg == `YSL_REG_CREDIT_LIMIT);
  wire hit_slot_len = (addr_reg == `YSL_REG_SLOT_LEN);
  wire hit_wake_timeout = (addr_reg == `YSL_REG_WAKE_TIMEOUT);
  wire hit_watermark = (addr_reg == `YSL_REG_WATERMARK);
  wire hit_hold = (addr_reg == `YSL_REG_HOLD);
  wire hit_esc_cfg = (addr_reg == `YSL_REG_ESC_CFG);
  reg [NUM_CH-1:0] hit_ch_cfg;
  reg [NUM_CH-1:0] hit_sched_lo;
  reg [NUM_CH-1:0] hit_sched_hi;
  reg [NUM_COUNTERS-1:0] hit_counter;

  // Offset of register index in a block of registers step bytes apart
  function automatic [`YSL_APB_ADDR_W-1:0] offset_of;
    input [`YSL_APB_ADDR_W-1:0] base;
    input [7:0] index;
    input [3:0] step;
    begin
      offset_of = base + {4'd0, index} * {8'd0, step};
    end
  endfunction

  always @(*) begin : address_match
    integer i;

    for (i = 0; i < NUM_CH; i = i + 1) begin
      hit_ch_cfg[i]   = (addr_reg == offset_of(`YSL_REG_CH_CFG, i[7:0], 4'd4));
      hit_sched_lo[i] = (addr_reg == offset_of(`YSL_REG_SCHED, i[7:0], 4'd8));
      hit_sched_hi[i] = (addr_reg == offset_of(`YSL_REG_SCHED + 12'd4, i[7:0], 4'd8));
    end
    for (i = 0; i < `YSL_NUM_COUNTERS; i = i + 1)
    hit_counter[i] = (addr_reg == offset_of(`YSL_REG_COUNTER, i[7:0], 4'd4));
    for (i = 0; i < NUM_LANES; i = i + 1) begin
      hit_counter[`YSL_NUM_COUNTERS+i] = (addr_reg ==
                                          offset_of(`YSL_REG_LANE_CODE_ERR, i[7:0], 4'd4));
      hit_counter[`YSL_NUM_COUNTERS+NUM_LANES+i] = (addr_reg ==
                                                    offset_of(`YSL_REG_LANE_DOWN, i[7:0], 4'd4));
    end
  end

  assign mapped = hit_id | hit_ctrl | hit_status | hit_lane_state | hit_irq_status | hit_irq_enable
                | hit_lane_cfg | hit_err_threshold | hit_ack_timeout | hit_nack_timeout
                | hit_full_timeout | hit_idle_interval | hit_ack_delay | hit_tx_wait
                | hit_credit_limit | hit_slot_len | hit_wake_timeout | hit_watermark | hit_hold
                | hit_esc_cfg | (|hit_ch_cfg) | (|hit_sched_lo) | (|hit_sched_hi) | (|hit_counter);

  // CONFIG REGISTERS
  reg                   esc_en_reg;
  reg  [`YSL_IRQ_W-1:0] irq_enable_reg;
  reg  [           3:0] lane_en_reg;
  reg  [           2:0] lanes_min_reg;
  reg  [           2:0] lanes_max_reg;
  reg  [           7:0] err_threshold_reg;
  reg  [          15:0] ack_timeout_reg;
  reg  [          15:0] nack_timeout_reg;
  reg  [          15:0] full_timeout_reg;
  reg  [          15:0] idle_interval_reg;
  reg  [           7:0] ack_delay_reg;
  reg  [          15:0] tx_wait_reg;
  reg  [          15:0] credit_limit_reg;
  reg  [          15:0] slot_len_reg;
  reg  [          15:0] wake_timeout_reg;
  reg  [          10:0] high_mark_reg;
  reg  [          10:0] low_mark_reg;
  reg  [          15:0] up_hold_reg;
  reg  [          15:0] down_hold_reg;
  reg  [           7:0] nack_limit_reg;
  reg  [           7:0] retry_limit_reg;
  reg  [          15:0] nack_window_reg;
  reg  [  NUM_CH*4-1:0] prio_reg;
  reg  [  NUM_CH*7-1:0] resv_reg;
  reg  [ NUM_CH*64-1:0] sched_reg;
  reg  [          31:0] strobe_mask;
  wire [          31:0] wdata = wdata_reg;
  wire                  config_en = write_now | !rst_copy_n[COPY_LINK_CFG];
  wire                  config_gclk;

  always @(*) begin : strobe_bytes
    integer i;

    for (i = 0; i < 4; i = i + 1) strobe_mask[i*8+:8] = {8{strobe_reg[i]}};
  end

  // Strobed bytes of a write over the old value
  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function automatic [15:0] merge16;
    input [15:0] old_value;
    input [15:0] new_value;
    input [15:0] mask;
    begin
      merge16 = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  ysl_clock_gate #(
      .FLOPS(NUM_CH * (4 + 7 + 64) + 1 + `YSL_IRQ_W + 10 + 8 * 4 + 16 * 11 + 11 * 2)
  ) u_config_gate (
      .clk    (clk),
      .en     (config_en),
      .test_en(cg_test_en),
      .gclk   (config_gclk)
  );

  // link, lane and escalation fields
  always @(posedge config_gclk) begin
    if (!rst_copy_n[COPY_LINK_CFG]) begin
      esc_en_reg        <= 1'b1;
      irq_enable_reg    <= {`YSL_IRQ_W{1'b0}};
      lane_en_reg       <= 4'b0001;
      lanes_min_reg     <= 3'd1;
      lanes_max_reg     <= 3'd4;
      err_threshold_reg <= 8'd16;
      ack_delay_reg     <= 8'd32;
      nack_limit_reg    <= 8'h20;
      retry_limit_reg   <= 8'h10;
    end else if (write_now) begin
      if (hit_ctrl && strobe_reg[0]) esc_en_reg <= wdata[1];
      if (hit_irq_enable && strobe_reg[0]) irq_enable_reg <= wdata[`YSL_IRQ_W-1:0];
      if (hit_lane_cfg && strobe_reg[0]) begin
        lane_en_reg   <= wdata[3:0];
        lanes_min_reg <= wdata[6:4];
      end
      if (hit_lane_cfg && strobe_reg[1]) lanes_max_reg <= wdata[14:12];
      if (hit_err_threshold && strobe_reg[0]) err_threshold_reg <= wdata[7:0];
      if (hit_ack_delay && strobe_reg[0]) ack_delay_reg <= wdata[7:0];
      if (hit_esc_cfg && strobe_reg[0]) nack_limit_reg <= wdata[7:0];
      if (hit_esc_cfg && strobe_reg[1]) retry_limit_reg <= wdata[15:8];
    end
  end

  // timeouts
  always @(posedge config_gclk) begin
    if (!rst_copy_n[COPY_TIMEOUTS]) begin
      ack_timeout_reg   <= 16'd2048;
      nack_timeout_reg  <= 16'd2048;
      full_timeout_reg  <= 16'd1024;
      idle_interval_reg <= 16'd1024;
    end else if (write_now) begin
      if (hit_ack_timeout)
        ack_timeout_reg <= merge16(ack_timeout_reg, wdata[15:0], strobe_mask[15:0]);
      if (hit_nack_timeout)
        nack_timeout_reg <= merge16(nack_timeout_reg, wdata[15:0], strobe_mask[15:0]);
      if (hit_full_timeout)
        full_timeout_reg <= merge16(full_timeout_reg, wdata[15:0], strobe_mask[15:0]);
      if (hit_idle_interval)
        idle_interval_reg <= merge16(idle_interval_reg, wdata[15:0], strobe_mask[15:0]);
    end
  end

  // buffer, schedule and wake timers
  always @(posedge config_gclk) begin
    if (!rst_copy_n[COPY_TIMERS]) begin
      tx_wait_reg      <= 16'd64;
      credit_limit_reg <= 16'd4096;
      slot_len_reg     <= 16'd96;
      wake_timeout_reg <= 16'd8192;
    end else if (write_now) begin
      if (hit_tx_wait) tx_wait_reg <= merge16(tx_wait_reg, wdata[15:0], strobe_mask[15:0]);
      if (hit_credit_limit)
        credit_limit_reg <= merge16(credit_limit_reg, wdata[15:0], strobe_mask[15:0]);
      if (hit_slot_len) slot_len_reg <= merge16(slot_len_reg, wdata[15:0], strobe_mask[15:0]);
      if (hit_wake_timeout)
        wake_timeout_reg <= merge16(wake_timeout_reg, wdata[15:0], strobe_mask[15:0]);
    end
  end

  // lane-count policy
  always @(posedge config_gclk) begin
    if (!rst_copy_n[COPY_POLICY]) begin
      high_mark_reg <= 11'h300;
      low_mark_reg  <= 11'h040;
      up_hold_reg   <= 16'h0400;
      down_hold_reg <= 16'h1000;
    end else if (write_now) begin
      if (hit_watermark) begin
        if (strobe_reg[0]) high_mark_reg[7:0] <= wdata[7:0];
        if (strobe_reg[1]) high_mark_reg[10:8] <= wdata[10:8];
        if (strobe_reg[2]) low_mark_reg[7:0] <= wdata[23:16];
        if (strobe_reg[3]) low_mark_reg[10:8] <= wdata[26:24];
      end
      if (hit_hold) begin
        up_hold_reg   <= merge16(up_hold_reg, wdata[15:0], strobe_mask[15:0]);
        down_hold_reg <= merge16(down_hold_reg, wdata[31:16], strobe_mask[31:16]);
      end
    end
  end

  always @(posedge config_gclk) begin
    if (!rst_copy_n[COPY_IRQ]) nack_window_reg <= 16'h0400;
    else if (write_now && hit_esc_cfg)
      nack_window_reg <= merge16(nack_window_reg, wdata[31:16], strobe_mask[31:16]);
  end

  // channel priority and reservation, four channels per reset copy
  always @(posedge config_gclk) begin : channel_fields
    integer i;

    for (i = 0; i < NUM_CH; i = i + 1) begin
      if (!rst_copy_n[COPY_CHANNEL+i/4]) begin
        prio_reg[i*4+:4] <= 4'd0;
        resv_reg[i*7+:7] <= 7'd8;
      end else if (write_now && hit_ch_cfg[i]) begin
        if (strobe_reg[0]) prio_reg[i*4+:4] <= wdata[3:0];
        if (strobe_reg[1]) resv_reg[i*7+:7] <= wdata[14:8];
      end
    end
  end

  // schedule masks
  always @(posedge config_gclk) begin : schedule_masks
    integer i;

    for (i = 0; i < NUM_CH; i = i + 1) begin
      if (!rst_copy_n[COPY_SCHED+i]) begin
        sched_reg[i*64+:64] <= {64{1'b1}};
      end else if (write_now) begin
        if (hit_sched_lo[i]) sched_reg[i*64+:32] <= merge(sched_reg[i*64+:32], wdata, strobe_mask);
        if (hit_sched_hi[i])
          sched_reg[i*64+32+:32] <= merge(sched_reg[i*64+32+:32], wdata, strobe_mask);
      end
    end
  end

  // LINK CONTROL
  wire soft_reset = write_now && hit_ctrl && strobe_reg[0] && wdata[0];
  wire link_started;
  reg [NUM_LANES-1:0] fresh_lane;
  reg [NUM_LANES-1:0] down_lane;
  reg [NUM_LANES-1:0] code_error_lane;

  always @(*) begin : lane_events
    integer i;

    for (i = 0; i < NUM_LANES; i = i + 1) begin
      fresh_lane[i]      = ln_evt[i*`YSL_EVT_LANE_W+`YSL_EV_LN_FRESH_RX];
      down_lane[i]       = ln_evt[i*`YSL_EVT_LANE_W+`YSL_EV_LN_DOWN];
      code_error_lane[i] = ln_evt[i*`YSL_EVT_LANE_W+`YSL_EV_LN_CODE_ERR];
    end
  end

  ysl_mgmt_link u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .cg_test_en     (cg_test_en),
      .soft_reset     (soft_reset),
      .esc_enable     (esc_en_reg),
      .flow_error     (vcbuf_evt[`YSL_EV_RX_OVERRUN] | vcbuf_evt[`YSL_EV_BC_OVERRUN]),
      .nack_sent      (txfrm_evt[`YSL_EV_NACK_SENT]),
      .replay_stuck   (retry_evt[`YSL_EV_NO_PROGRESS]),
      .ack_taken      (retry_evt[`YSL_EV_ACK_TAKEN]),
      .link_lost      (bond_evt[`YSL_EV_LINK_LOST]),
      .fresh_seen     (|fresh_lane),
      .link_up        (link_up),
      .retry_hold     (retry_hold),
      .cfg_nack_limit (nack_limit_reg),
      .cfg_retry_limit(retry_limit_reg),
      .cfg_nack_window(nack_window_reg),
      .cfg_high_mark  (high_mark_reg),
      .cfg_low_mark   (low_mark_reg),
      .cfg_up_hold    (up_hold_reg),
      .cfg_down_hold  (down_hold_reg),
      .cfg_lanes_min  (lanes_min_reg),
      .cfg_lanes_max  (lanes_max_reg),
      .cfg_lane_en    (lane_en_reg),
      .tx_occupancy   (tx_occupancy),
      .link_reset     (link_reset),
      .link_fresh     (link_fresh),
      .escalated      (link_started),
      .lanes_want     (lanes_want)
  );

  // COUNTERS
  reg [NUM_COUNTERS-1:0] count_event;
  reg [NUM_COUNTERS*16-1:0] counter_reg;
  wire [NUM_COUNTERS-1:0] counter_clear = {NUM_COUNTERS{write_now}} & hit_counter;
  wire counter_en = (|count_event) | (|counter_clear) | !rst_copy_n[COPY_IRQ];
  wire counter_gclk;

  always @(*) begin : counted_events
    integer i;

    count_event[0]  = txfrm_evt[`YSL_EV_DATA_SENT];
    count_event[1]  = rxchk_evt[`YSL_EV_FRAME_OK];
    count_event[2]  = txfrm_evt[`YSL_EV_BC_SENT];
    count_event[3]  = rxchk_evt[`YSL_EV_BC_OK];
    count_event[4]  = txfrm_evt[`YSL_EV_FCT_SENT];
    count_event[5]  = rxchk_evt[`YSL_EV_FCT_OK];
    count_event[6]  = txfrm_evt[`YSL_EV_ACK_SENT];
    count_event[7]  = txfrm_evt[`YSL_EV_NACK_SENT];
    count_event[8]  = retry_evt[`YSL_EV_ACK_TAKEN];
    count_event[9]  = retry_evt[`YSL_EV_NACK_TAKEN];
    count_event[10] = txfrm_evt[`YSL_EV_RETRY_SENT];
    count_event[11] = rxchk_evt[`YSL_EV_RETRY_RX];
    count_event[12] = rxchk_evt[`YSL_EV_CRC_ERR];
    count_event[13] = rxchk_evt[`YSL_EV_FRAMING_ERR];
    count_event[14] = rxchk_evt[`YSL_EV_SEQ_GAP];
    count_event[15] = rxchk_evt[`YSL_EV_DUPLICATE];
    count_event[16] = rxchk_evt[`YSL_EV_STALE];
    count_event[17] = txfrm_evt[`YSL_EV_FULL_SENT];
    count_event[18] = rxchk_evt[`YSL_EV_FULL_RX];
    count_event[19] = retry_evt[`YSL_EV_ACK_TIMEOUT];
    count_event[20] = retry_evt[`YSL_EV_FB_IGNORED];
    count_event[21] = txfrm_evt[`YSL_EV_IDLE_SENT];
    count_event[22] = link_started;
    count_event[23] = vcbuf_evt[`YSL_EV_BAD_TKEEP];
    count_event[24] = vcbuf_evt[`YSL_EV_RX_OVERRUN] | vcbuf_evt[`YSL_EV_BC_OVERRUN];
    count_event[25] = bond_evt[`YSL_EV_BREAK];
    for (i = 0; i < NUM_LANES; i = i + 1) begin
      count_event[`YSL_NUM_COUNTERS+i]           = code_error_lane[i];
      count_event[`YSL_NUM_COUNTERS+NUM_LANES+i] = down_lane[i];
    end
  end

  ysl_clock_gate #(
      .FLOPS(16 * NUM_COUNTERS)
  ) u_counter_gate (
      .clk    (clk),
      .en     (counter_en),
      .test_en(cg_test_en),
      .gclk   (counter_gclk)
  );

  // A write clears the counter and wins over an event in the same cycle
  always @(posedge counter_gclk) begin : counter_update
    integer i;

    for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
      if (!rst_copy_n[COPY_COUNTER+i/4] || counter_clear[i]) counter_reg[i*16+:16] <= 16'd0;
      else if (count_event[i] && counter_reg[i*16+:16] != 16'hFFFF)
        counter_reg[i*16+:16] <= counter_reg[i*16+:16] + 16'd1;
    end
  end

  // INTERRUPT
  reg [`YSL_IRQ_W-1:0] irq_status_reg;
  reg link_up_reg;
  reg irq_reg;
  reg [`YSL_IRQ_W-1:0] irq_event;
  wire [`YSL_IRQ_W-1:0] irq_clear = (write_now && hit_irq_status && strobe_reg[0]) ?
                                    wdata[`YSL_IRQ_W-1:0] : {`YSL_IRQ_W{1'b0}};

  always @(*) begin
    irq_event                       = {`YSL_IRQ_W{1'b0}};
    irq_event[`YSL_IRQ_LINK_UP]     = link_up && !link_up_reg;
    irq_event[`YSL_IRQ_LINK_DOWN]   = !link_up && link_up_reg;
    irq_event[`YSL_IRQ_LINK_RESET]  = link_started;
    irq_event[`YSL_IRQ_BAD_TKEEP]   = vcbuf_evt[`YSL_EV_BAD_TKEEP];
    irq_event[`YSL_IRQ_FLOW_ERR]    = vcbuf_evt[`YSL_EV_RX_OVERRUN] | vcbuf_evt[`YSL_EV_BC_OVERRUN];
    irq_event[`YSL_IRQ_LANE_DOWN]   = |down_lane;
    irq_event[`YSL_IRQ_NACK_RX]     = retry_evt[`YSL_EV_NACK_TAKEN];
    irq_event[`YSL_IRQ_ACK_TIMEOUT] = retry_evt[`YSL_EV_ACK_TIMEOUT];
  end

  // A new event wins over a write-one-to-clear of the same bit
  always @(posedge clk) begin
    if (!rst_copy_n[COPY_IRQ]) begin
      irq_status_reg <= {`YSL_IRQ_W{1'b0}};
      link_up_reg    <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_event;
      link_up_reg    <= link_up;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) irq_reg <= 1'b0;
    else irq_reg <= |(irq_status_reg & irq_enable_reg);
  end

  // STATUS SAMPLE
  // Live status is read through flops, so the APB read path starts at this unit
  reg [5:0] slot_reg;
  reg [`YSL_SEQ_W-1:0] outstanding_reg;
  reg [`YSL_LANE_MASK_W-1:0] tx_mask_reg;
  reg [`YSL_LANE_MASK_W-1:0] rx_mask_reg;
  reg retry_hold_reg;
  reg [`YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state_reg;

  always @(posedge clk) begin
    slot_reg        <= slot_now;
    outstanding_reg <= outstanding;
    tx_mask_reg     <= tx_mask;
    rx_mask_reg     <= rx_mask;
    retry_hold_reg  <= retry_hold;
    ln_state_reg    <= ln_state;
  end

  // READ DATA
  reg [31:0] read_value;
  reg [15:0] lane_state_value;

  always @(*) begin : read_data
    integer i;

    lane_state_value = 16'd0;
    for (i = 0; i < NUM_LANES; i = i + 1)
    lane_state_value[i*4+:3] = ln_state_reg[i*`YSL_LS_W+:`YSL_LS_W];

    read_value = ({32{hit_id}} & `YSL_ID_VALUE)
               | ({32{hit_ctrl}} & {30'd0, esc_en_reg, 1'b0})
               | ({32{hit_status}} & {2'd0, slot_reg, 1'b0, outstanding_reg, 4'd0, rx_mask_reg,
                                      tx_mask_reg, 2'd0, retry_hold_reg, link_up_reg})
               | ({32{hit_lane_state}} & {16'd0, lane_state_value})
               | ({32{hit_irq_status}} & {{(32 - `YSL_IRQ_W) {1'b0}}, irq_status_reg})
               | ({32{hit_irq_enable}} & {{(32 - `YSL_IRQ_W) {1'b0}}, irq_enable_reg})
               | ({32{hit_lane_cfg}} & {17'd0, lanes_max_reg, 5'd0, lanes_min_reg, lane_en_reg})
               | ({32{hit_err_threshold}} & {24'd0, err_threshold_reg})
               | ({32{hit_ack_timeout}} & {16'd0, ack_timeout_reg})
               | ({32{hit_nack_timeout}} & {16'd0, nack_timeout_reg})
               | ({32{hit_full_timeout}} & {16'd0, full_timeout_reg})
               | ({32{hit_idle_interval}} & {16'd0, idle_interval_reg})
               | ({32{hit_ack_delay}} & {24'd0, ack_delay_reg})
               | ({32{hit_tx_wait}} & {16'd0, tx_wait_reg})
               | ({32{hit_credit_limit}} & {16'd0, credit_limit_reg})
               | ({32{hit_slot_len}} & {16'd0, slot_len_reg})
               | ({32{hit_wake_timeout}} & {16'd0, wake_timeout_reg})
               | ({32{hit_watermark}} & {5'd0, low_mark_reg, 5'd0, high_mark_reg})
               | ({32{hit_hold}} & {down_hold_reg, up_hold_reg})
               | ({32{hit_esc_cfg}} & {nack_window_reg, retry_limit_reg, nack_limit_reg});
    for (i = 0; i < NUM_CH; i = i + 1) begin
      read_value = read_value
                 | ({32{hit_ch_cfg[i]}} & {17'd0, resv_reg[i*7+:7], 4'd0, prio_reg[i*4+:4]})
                 | ({32{hit_sched_lo[i]}} & sched_reg[i*64+:32])
                 | ({32{hit_sched_hi[i]}} & sched_reg[i*64+32+:32]);
    end
    for (i = 0; i < NUM_COUNTERS; i = i + 1)
    read_value = read_value | ({32{hit_counter[i]}} & {16'd0, counter_reg[i*16+:16]});
  end

  // Loaded in the first access cycle and zero otherwise, so a write or an error reads zero
  reg [31:0] prdata_reg;

  always @(posedge clk) begin
    prdata_reg <= (access_reg && !write_reg) ? read_value : 32'd0;
  end

  assign s_apb_prdata      = prdata_reg;
  assign s_apb_pready      = pready_reg;
  assign s_apb_pslverr     = pslverr_reg;
  assign irq               = irq_reg;

  // CONFIG OUTPUTS
  assign cfg_prio          = prio_reg;
  assign cfg_resv          = resv_reg;
  assign cfg_sched         = sched_reg;
  assign cfg_credit_limit  = credit_limit_reg;
  assign cfg_slot_len      = slot_len_reg;
  assign cfg_tx_wait       = tx_wait_reg;
  assign cfg_idle_interval = idle_interval_reg;
  assign cfg_full_timeout  = full_timeout_reg;
  assign cfg_ack_timeout   = ack_timeout_reg;
  assign cfg_nack_timeout  = nack_timeout_reg;
  assign cfg_ack_delay     = ack_delay_reg;
  assign cfg_lane_en       = lane_en_reg;
  assign cfg_err_threshold = err_threshold_reg;
  assign cfg_wake_timeout  = wake_timeout_reg;

endmodule
