// APB registers, counters, interrupt, escalation and lane power policy.
`include "ysl_defs.vh"
module ysl_mgmt (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,

    // APB4 slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`YSL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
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

  integer        i;

  // APB DECODE
  // Every access takes one wait state, so read data and the error come from flops.
  reg            wait_done_reg;
  wire           access = s_apb_psel && s_apb_penable;
  wire    [11:0] addr = {s_apb_paddr[11:2], 2'b00};
  wire    [ 2:0] ch_cfg_index = addr[4:2];
  wire    [ 2:0] sched_index = addr[5:3];
  wire           in_ch_cfg = (addr[11:5] == 7'b0000_100);  // 0x080 to 0x09C
  wire           in_sched = (addr[11:6] == 6'b0000_11);  // 0x0C0 to 0x0FC
  wire           in_counter = (addr[11:7] == 5'b0001_0) && (addr[6:2] < `YSL_NUM_COUNTERS);
  wire           in_lane_counter = (addr[11:5] == 7'b0001_100);  // 0x180 to 0x19C
  reg            mapped;
  reg     [31:0] strobe_mask;
  wire           aligned = (s_apb_paddr[1:0] == 2'b00);
  wire           wr = access && wait_done_reg && s_apb_pwrite && mapped;

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) strobe_mask[i*8+:8] = {8{s_apb_pstrb[i]}};
    case (addr)
      `YSL_REG_ID, `YSL_REG_CTRL, `YSL_REG_STATUS, `YSL_REG_LANE_STATE, `YSL_REG_IRQ_STATUS,
      `YSL_REG_IRQ_ENABLE, `YSL_REG_LANE_CFG, `YSL_REG_ERR_THRESHOLD, `YSL_REG_ACK_TIMEOUT,
      `YSL_REG_NACK_TIMEOUT, `YSL_REG_FULL_TIMEOUT, `YSL_REG_IDLE_INTERVAL, `YSL_REG_ACK_DELAY,
      `YSL_REG_TX_WAIT, `YSL_REG_CREDIT_LIMIT, `YSL_REG_SLOT_LEN, `YSL_REG_WAKE_TIMEOUT,
      `YSL_REG_WATERMARK, `YSL_REG_HOLD, `YSL_REG_ESC_CFG:
      mapped = aligned;
      default: mapped = aligned && (in_ch_cfg | in_sched | in_counter | in_lane_counter);
    endcase
  end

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
  reg  [           3:0] prio_reg                                   [0:NUM_CH-1];
  reg  [           6:0] resv_reg                                   [0:NUM_CH-1];
  reg  [          63:0] sched_reg                                  [0:NUM_CH-1];
  wire [          31:0] wdata = s_apb_pwdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          31:0] watermark_merged;  // reserved bits dropped
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  config_en = wr | !rst_n;
  wire                  config_gclk;

  // Strobed bytes of a write over the old value
  function [15:0] merge16;
    input [15:0] old_value;
    input [15:0] new_value;
    input [15:0] mask;
    begin
      merge16 = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  assign watermark_merged = merge({5'd0, low_mark_reg, 5'd0, high_mark_reg}, wdata, strobe_mask);

  ysl_clock_gate #(
      .FLOPS(8 * (4 + 7 + 64) + 1 + `YSL_IRQ_W + 10 + 8 * 4 + 16 * 11 + 11 * 2)
  ) u_config_gate (
      .clk    (clk),
      .en     (config_en),
      .test_en(cg_test_en),
      .gclk   (config_gclk)
  );

  always @(posedge config_gclk) begin
    if (!rst_n) begin
      esc_en_reg        <= 1'b1;
      irq_enable_reg    <= {`YSL_IRQ_W{1'b0}};
      lane_en_reg       <= 4'b0001;
      lanes_min_reg     <= 3'd1;
      lanes_max_reg     <= 3'd4;
      err_threshold_reg <= 8'd16;
      ack_timeout_reg   <= 16'd2048;
      nack_timeout_reg  <= 16'd2048;
      full_timeout_reg  <= 16'd1024;
      idle_interval_reg <= 16'd1024;
      ack_delay_reg     <= 8'd32;
      tx_wait_reg       <= 16'd64;
      credit_limit_reg  <= 16'd4096;
      slot_len_reg      <= 16'd96;
      wake_timeout_reg  <= 16'd8192;
      high_mark_reg     <= 11'h300;
      low_mark_reg      <= 11'h040;
      up_hold_reg       <= 16'h0400;
      down_hold_reg     <= 16'h1000;
      nack_limit_reg    <= 8'h20;
      retry_limit_reg   <= 8'h10;
      nack_window_reg   <= 16'h0400;
      for (i = 0; i < NUM_CH; i = i + 1) begin
        prio_reg[i]  <= 4'd0;
        resv_reg[i]  <= 7'd8;
        sched_reg[i] <= {64{1'b1}};
      end
    end else if (wr) begin
      case (addr)
        `YSL_REG_CTRL: if (s_apb_pstrb[0]) esc_en_reg <= wdata[1];
        `YSL_REG_IRQ_ENABLE: if (s_apb_pstrb[0]) irq_enable_reg <= wdata[`YSL_IRQ_W-1:0];
        `YSL_REG_LANE_CFG: begin
          if (s_apb_pstrb[0]) begin
            lane_en_reg   <= wdata[3:0];
            lanes_min_reg <= wdata[6:4];
          end
          if (s_apb_pstrb[1]) lanes_max_reg <= wdata[14:12];
        end
        `YSL_REG_ERR_THRESHOLD: if (s_apb_pstrb[0]) err_threshold_reg <= wdata[7:0];
        `YSL_REG_ACK_TIMEOUT:
        ack_timeout_reg <= merge16(ack_timeout_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_NACK_TIMEOUT:
        nack_timeout_reg <= merge16(nack_timeout_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_FULL_TIMEOUT:
        full_timeout_reg <= merge16(full_timeout_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_IDLE_INTERVAL:
        idle_interval_reg <= merge16(idle_interval_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_ACK_DELAY: if (s_apb_pstrb[0]) ack_delay_reg <= wdata[7:0];
        `YSL_REG_TX_WAIT: tx_wait_reg <= merge16(tx_wait_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_CREDIT_LIMIT:
        credit_limit_reg <= merge16(credit_limit_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_SLOT_LEN: slot_len_reg <= merge16(slot_len_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_WAKE_TIMEOUT:
        wake_timeout_reg <= merge16(wake_timeout_reg, wdata[15:0], strobe_mask[15:0]);
        `YSL_REG_WATERMARK: begin
          high_mark_reg <= watermark_merged[10:0];
          low_mark_reg  <= watermark_merged[26:16];
        end
        `YSL_REG_HOLD:
        {down_hold_reg, up_hold_reg} <= merge({down_hold_reg, up_hold_reg}, wdata, strobe_mask);
        `YSL_REG_ESC_CFG: begin
          {nack_window_reg, retry_limit_reg, nack_limit_reg} <=
              merge({nack_window_reg, retry_limit_reg, nack_limit_reg}, wdata, strobe_mask);
        end
        default: begin
          if (in_ch_cfg) begin
            if (s_apb_pstrb[0]) prio_reg[ch_cfg_index] <= wdata[3:0];
            if (s_apb_pstrb[1]) resv_reg[ch_cfg_index] <= wdata[14:8];
          end
          if (in_sched && !addr[2]) begin
            sched_reg[sched_index][31:0] <= merge(sched_reg[sched_index][31:0], wdata, strobe_mask);
          end
          if (in_sched && addr[2]) begin
            sched_reg[sched_index][63:32] <=
                merge(sched_reg[sched_index][63:32], wdata, strobe_mask);
          end
        end
      endcase
    end
  end

  // LINK CONTROL
  wire soft_reset = wr && (addr == `YSL_REG_CTRL) && s_apb_pstrb[0] && wdata[0];
  wire link_started;
  reg [NUM_LANES-1:0] fresh_lane;
  reg [NUM_LANES-1:0] down_lane;
  reg [NUM_LANES-1:0] code_error_lane;

  always @(*) begin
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
  reg [15:0] counter_reg[0:NUM_COUNTERS-1];
  wire [4:0] counter_index = addr[6:2];
  wire [2:0] lane_counter_index = addr[4:2];
  wire counter_write = wr && in_counter;
  wire lane_counter_write = wr && in_lane_counter;
  wire counter_en = (|count_event) | counter_write | lane_counter_write | !rst_n;
  wire counter_gclk;

  always @(*) begin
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
  always @(posedge counter_gclk) begin
    for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
      if (!rst_n) counter_reg[i] <= 16'd0;
      else if (counter_write && i < `YSL_NUM_COUNTERS && counter_index == i[4:0])
        counter_reg[i] <= 16'd0;
      else if (lane_counter_write && i >=
          `YSL_NUM_COUNTERS
          && {3'd0, lane_counter_index} == i[5:0] - `YSL_NUM_COUNTERS)
        counter_reg[i] <= 16'd0;
      else if (count_event[i] && counter_reg[i] != 16'hFFFF)
        counter_reg[i] <= counter_reg[i] + 16'd1;
    end
  end

  // INTERRUPT
  reg  [`YSL_IRQ_W-1:0] irq_status_reg;
  reg                   link_up_reg;
  reg  [`YSL_IRQ_W-1:0] irq_event;
  wire                  irq_clear = wr && (addr == `YSL_REG_IRQ_STATUS) && s_apb_pstrb[0];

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
    if (!rst_n) begin
      irq_status_reg <= {`YSL_IRQ_W{1'b0}};
      link_up_reg    <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~(irq_clear ? wdata[`YSL_IRQ_W-1:0] : {`YSL_IRQ_W{1'b0}}))
                      | irq_event;
      link_up_reg <= link_up;
    end
  end

  // Taken straight from the status and enable flops, so irq falls in the cycle a W1C clears
  // the last enabled bit and an interrupt handler does not see it again.
  assign irq = rst_n && |(irq_status_reg & irq_enable_reg);

  // STATUS SAMPLE
  // Live status is read through flops, so the APB read path starts at this unit.
  reg [5:0] slot_reg;
  reg [`YSL_SEQ_W-1:0] outstanding_reg;
  reg [`YSL_LANE_MASK_W-1:0] tx_mask_reg;
  reg [`YSL_LANE_MASK_W-1:0] rx_mask_reg;
  reg retry_hold_reg;
  reg [`YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg        <= 6'd0;
      outstanding_reg <= {`YSL_SEQ_W{1'b0}};
      tx_mask_reg     <= {`YSL_LANE_MASK_W{1'b0}};
      rx_mask_reg     <= {`YSL_LANE_MASK_W{1'b0}};
      retry_hold_reg  <= 1'b0;
      ln_state_reg    <= {`YSL_NUM_LANES * `YSL_LS_W{1'b0}};
    end else begin
      slot_reg        <= slot_now;
      outstanding_reg <= outstanding;
      tx_mask_reg     <= tx_mask;
      rx_mask_reg     <= rx_mask;
      retry_hold_reg  <= retry_hold;
      ln_state_reg    <= ln_state;
    end
  end

  // READ MUX
  reg [31:0] read_value;
  reg [15:0] lane_state_value;

  always @(*) begin
    lane_state_value = 16'd0;
    for (i = 0; i < NUM_LANES; i = i + 1)
    lane_state_value[i*4+:3] = ln_state_reg[i*`YSL_LS_W+:`YSL_LS_W];
    read_value = 32'd0;
    case (addr)
      `YSL_REG_ID: read_value = `YSL_ID_VALUE;
      `YSL_REG_CTRL: read_value = {30'd0, esc_en_reg, 1'b0};
      `YSL_REG_STATUS:
      read_value = {
        2'd0,
        slot_reg,
        1'b0,
        outstanding_reg,
        4'd0,
        rx_mask_reg,
        tx_mask_reg,
        2'd0,
        retry_hold_reg,
        link_up_reg
      };
      `YSL_REG_LANE_STATE: read_value = {16'd0, lane_state_value};
      `YSL_REG_IRQ_STATUS: read_value = {{(32 - `YSL_IRQ_W) {1'b0}}, irq_status_reg};
      `YSL_REG_IRQ_ENABLE: read_value = {{(32 - `YSL_IRQ_W) {1'b0}}, irq_enable_reg};
      `YSL_REG_LANE_CFG: read_value = {17'd0, lanes_max_reg, 5'd0, lanes_min_reg, lane_en_reg};
      `YSL_REG_ERR_THRESHOLD: read_value = {24'd0, err_threshold_reg};
      `YSL_REG_ACK_TIMEOUT: read_value = {16'd0, ack_timeout_reg};
      `YSL_REG_NACK_TIMEOUT: read_value = {16'd0, nack_timeout_reg};
      `YSL_REG_FULL_TIMEOUT: read_value = {16'd0, full_timeout_reg};
      `YSL_REG_IDLE_INTERVAL: read_value = {16'd0, idle_interval_reg};
      `YSL_REG_ACK_DELAY: read_value = {24'd0, ack_delay_reg};
      `YSL_REG_TX_WAIT: read_value = {16'd0, tx_wait_reg};
      `YSL_REG_CREDIT_LIMIT: read_value = {16'd0, credit_limit_reg};
      `YSL_REG_SLOT_LEN: read_value = {16'd0, slot_len_reg};
      `YSL_REG_WAKE_TIMEOUT: read_value = {16'd0, wake_timeout_reg};
      `YSL_REG_WATERMARK: read_value = {5'd0, low_mark_reg, 5'd0, high_mark_reg};
      `YSL_REG_HOLD: read_value = {down_hold_reg, up_hold_reg};
      `YSL_REG_ESC_CFG: read_value = {nack_window_reg, retry_limit_reg, nack_limit_reg};
      default: begin
        if (in_ch_cfg) read_value = {17'd0, resv_reg[ch_cfg_index], 4'd0, prio_reg[ch_cfg_index]};
        if (in_sched && !addr[2]) read_value = sched_reg[sched_index][31:0];
        if (in_sched && addr[2]) read_value = sched_reg[sched_index][63:32];
        if (in_counter) read_value = {16'd0, counter_reg[{1'b0, counter_index}]};
        if (in_lane_counter)
          read_value = {16'd0, counter_reg[`YSL_NUM_COUNTERS+{3'd0, lane_counter_index}]};
      end
    endcase
  end

  reg [31:0] prdata_reg;
  reg        pslverr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_done_reg <= 1'b0;
      prdata_reg    <= 32'd0;
      pslverr_reg   <= 1'b0;
    end else begin
      wait_done_reg <= access && !wait_done_reg;
      prdata_reg    <= (access && !wait_done_reg && !s_apb_pwrite && mapped) ? read_value : 32'd0;
      pslverr_reg   <= access && !wait_done_reg && !mapped;
    end
  end

  assign s_apb_prdata  = prdata_reg;
  // Held low from the first cycle of rst_n, so no transfer completes into a unit in reset
  assign s_apb_pready  = wait_done_reg && rst_n;
  assign s_apb_pslverr = pslverr_reg;

  // CONFIG OUTPUTS
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CH; channel = channel + 1) begin : g_channel_cfg
      assign cfg_prio[channel*4+:4] = prio_reg[channel];
      assign cfg_resv[channel*7+:7] = resv_reg[channel];
      assign cfg_sched[channel*64+:64] = sched_reg[channel];
    end
  endgenerate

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
