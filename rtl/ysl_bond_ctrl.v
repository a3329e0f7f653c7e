// Bond lane-set control: handshake, failover, standby votes and link state.
`include "ysl_defs.vh"
module ysl_bond_ctrl (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // config and policy
    input wire [`YSL_LANE_MASK_W-1:0] cfg_lane_en,
    input wire [                15:0] cfg_wake_timeout,
    input wire [                 2:0] lanes_want,

    // registered lane states
    input wire [  `YSL_NUM_LANES-1:0] lane_active,
    input wire [  `YSL_NUM_LANES-1:0] lane_asleep,
    input wire [  `YSL_NUM_LANES-1:0] lane_off,
    input wire [`YSL_NUM_LANES*3-1:0] lane_mode,    // TX line mode, from a lane flop
    input wire [  `YSL_NUM_LANES-1:0] lane_standby, // STANDBY received, from a lane flop

    // txfrm
    output wire                        bound_req,
    input  wire                        bound_ack,
    output wire                        lctl_req,
    output wire [                 3:0] lctl_type,
    output wire [`YSL_LANE_MASK_W-1:0] lctl_mask,
    input  wire                        lctl_sent,

    // rxchk
    input wire                        lctl_rx_valid,
    input wire [                 3:0] lctl_rx_type,
    input wire [`YSL_LANE_MASK_W-1:0] lctl_rx_mask,

    // bond TX and RX
    output wire [`YSL_LANE_MASK_W-1:0] tx_set,
    output wire [`YSL_LANE_MASK_W-1:0] first_set,
    output wire [`YSL_LANE_MASK_W-1:0] mark_set,
    output wire [`YSL_LANE_MASK_W-1:0] mark_mask,
    output wire                        mark_req,
    output wire                        mark_hold,
    input  wire                        mark_done,
    input  wire [`YSL_LANE_MASK_W-1:0] rx_set,

    // lane control
    output wire [`YSL_NUM_LANES-1:0] ln_enable,
    output wire [`YSL_NUM_LANES-1:0] ln_standby_req,
    output wire [`YSL_NUM_LANES-1:0] ln_wake_req,
    output wire [`YSL_NUM_LANES-1:0] ln_standby_allow,

    // link state
    output wire link_up,
    output wire retry_hold,
    output wire link_lost,
    output wire switched,
    output wire tx_set_change
);

  // RESET COPIES
  // Copy 0 serves the lane timers, copy 1 the link state and the alignment
  // of the two sets, copy 2 the lane-set operation and copy 3 the votes.
  wire [3:0] reset_n;
  wire [3:0] link_copy;

  ysl_reset_copy #(
      .COPIES(4)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (reset_n)
  );

  ysl_reset_copy #(
      .COPIES(4)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  localparam [2:0] OP_IDLE = 3'd0;
  localparam [2:0] OP_SETTLE = 3'd1;  // waiting for the target lanes to settle
  localparam [2:0] OP_DOWN = 3'd2;  // waiting for the partner's LACK
  localparam [2:0] OP_LOST = 3'd3;  // no healthy lane, waking one
  localparam [2:0] OP_BOUND = 3'd4;  // waiting for a frame boundary
  localparam [2:0] OP_MARK = 3'd5;  // marker beat with the new mask

  localparam [5:0] SETTLE_CYCLES = 6'd63;
  localparam [9:0] RESEND_CYCLES = 10'd1023;
  localparam [15:0] DOWN_TIMEOUT = 16'd4095;
  localparam [7:0] HOLDOFF_CYCLES = 8'd255;
  localparam [7:0] ALIGN_CYCLES = 8'd255;

  // LANE SETS
  function automatic [2:0] set_size;
    input [`YSL_LANE_MASK_W-1:0] set;
    begin
      set_size = {2'b00, set[0]} + {2'b00, set[1]} + {2'b00, set[2]} + {2'b00, set[3]};
    end
  endfunction

  function automatic set_legal;
    input [`YSL_LANE_MASK_W-1:0] set;
    reg [2:0] size;
    begin
      size = set_size(set);
      set_legal = (size == 3'd1) || (size == 3'd2) || (size == 3'd4);
    end
  endfunction

  // Lowest lanes of the pool, those also in prefer first. Returns zero when
  // the pool is short.
  function automatic [`YSL_LANE_MASK_W-1:0] pick_set;
    input [2:0] size;
    input [`YSL_LANE_MASK_W-1:0] pool;
    input [`YSL_LANE_MASK_W-1:0] prefer;
    reg [2:0] taken;
    integer index;
    begin
      pick_set = {`YSL_LANE_MASK_W{1'b0}};
      taken    = 3'd0;
      for (index = 0; index < `YSL_NUM_LANES; index = index + 1) begin
        if (pool[index] && prefer[index] && (taken != size)) begin
          pick_set[index] = 1'b1;
          taken = taken + 3'd1;
        end
      end
      for (index = 0; index < `YSL_NUM_LANES; index = index + 1) begin
        if (pool[index] && !prefer[index] && (taken != size)) begin
          pick_set[index] = 1'b1;
          taken = taken + 3'd1;
        end
      end
      if (taken != size) begin
        pick_set = {`YSL_LANE_MASK_W{1'b0}};
      end
    end
  endfunction

  function automatic [`YSL_LANE_MASK_W-1:0] lowest_lane;
    input [`YSL_LANE_MASK_W-1:0] pool;
    begin
      casez (pool)
        4'b???1: lowest_lane = 4'b0001;
        4'b??10: lowest_lane = 4'b0010;
        4'b?100: lowest_lane = 4'b0100;
        4'b1000: lowest_lane = 4'b1000;
        default: lowest_lane = 4'b0000;
      endcase
    end
  endfunction

  // LANE HEALTH
  // A lane counts as settled once it has been ACTIVE for 64 cycles, which
  // gives the far end's receiver time to follow it into ACTIVE before the
  // first marker arrives on it. A lane committed to standby at either end is
  // neither settled nor healthy, because one end may power it down at any
  // time, so no new set and no marker names it until it has slept and woken.
  // The far end counts as committed once STANDBY has been received for
  // FAR_CYCLES cycles on a lane that the receive set does not use. Such a
  // lane carries nothing but lane words, so a single word corrupted into
  // STANDBY is replaced by the next FILL well within that time.
  localparam [1:0] FAR_CYCLES = 2'd3;

  reg     [`YSL_NUM_LANES-1:0] lane_committed;
  reg     [`YSL_NUM_LANES-1:0] far_committed;
  reg     [`YSL_NUM_LANES-1:0] far_unanswered;
  reg     [`YSL_NUM_LANES-1:0] settled;
  reg     [               5:0] settle_reg     [0:`YSL_NUM_LANES-1];
  reg     [               1:0] far_count_reg  [0:`YSL_NUM_LANES-1];
  wire    [`YSL_NUM_LANES-1:0] healthy;
  wire    [`YSL_NUM_LANES-1:0] usable;
  wire    [`YSL_NUM_LANES-1:0] present;

  integer                      lane;

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      lane_committed[lane] = (lane_mode[lane*3+:3] == `YSL_TXM_STANDBY);
      far_committed[lane] = (far_count_reg[lane] == FAR_CYCLES);
      // The far count outlives the line mode by two cycles when the lane
      // goes to standby, because lane_active is a flop later, so a lane
      // this end has answered is told apart by its mode.
      far_unanswered[lane] = far_committed[lane] && (lane_mode[lane*3+:3] == `YSL_TXM_ACTIVE);
      settled[lane] = lane_active[lane] && !lane_committed[lane] && !far_committed[lane] &&
          (settle_reg[lane] == SETTLE_CYCLES);
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (!reset_n[0] || !lane_active[lane] || !lane_standby[lane] || rx_set[lane]) begin
        far_count_reg[lane] <= 2'd0;
      end else if (far_count_reg[lane] != FAR_CYCLES) begin
        far_count_reg[lane] <= far_count_reg[lane] + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (!reset_n[0] || !lane_active[lane]) begin
        settle_reg[lane] <= 6'd0;
      end else if (settle_reg[lane] != SETTLE_CYCLES) begin
        settle_reg[lane] <= settle_reg[lane] + 6'd1;
      end
    end
  end

  assign healthy = cfg_lane_en & lane_active & ~lane_committed & ~far_committed;
  assign usable  = cfg_lane_en & (lane_active | lane_asleep);
  assign present = cfg_lane_en & ~lane_off;

  // LANES TAKEN OUT
  // A lane whose enable is cleared while a set uses it keeps running until
  // both directions have switched off it. If the far end has not moved
  // within the wake timeout, the lane is turned off anyway.
  reg  [`YSL_LANE_MASK_W-1:0] tx_set_reg;
  reg                         link_up_reg;
  reg  [                15:0] release_timer_reg;
  reg                         release_expired_reg;
  wire [`YSL_LANE_MASK_W-1:0] disabled_in_use;
  wire [`YSL_LANE_MASK_W-1:0] keep;

  assign disabled_in_use = (tx_set_reg | rx_set) & ~cfg_lane_en;
  assign keep = (link_up_reg && (cfg_lane_en != 4'd0) && !release_expired_reg) ?
      disabled_in_use : 4'd0;

  always @(posedge clk) begin
    if (!reset_n[1] || link_copy[1] || (disabled_in_use == 4'd0)) begin
      release_timer_reg   <= 16'd0;
      release_expired_reg <= 1'b0;
    end else if (release_timer_reg >= cfg_wake_timeout) begin
      release_expired_reg <= 1'b1;
    end else begin
      release_timer_reg <= release_timer_reg + 16'd1;
    end
  end

  // LINK STATE
  reg                         up_armed_reg;
  reg                         retry_hold_reg;
  reg  [                15:0] wake_timer_reg;
  reg                         link_lost_reg;
  wire [`YSL_LANE_MASK_W-1:0] lowest_enabled;
  wire                        first_ready;
  wire                        set_active;
  wire                        any_healthy;
  wire                        wake_expired;

  // The first set is the lowest enabled lane that is ACTIVE, and the lowest
  // enabled lane while none is. A lane above the lowest enabled one must
  // first settle, so that both ends pick the same lane when several come up
  // a few cycles apart and its first marker finds the far lane ACTIVE.
  assign lowest_enabled = (cfg_lane_en == 4'd0) ? 4'b0001 : lowest_lane(cfg_lane_en);
  assign first_set      = (healthy != 4'd0) ? lowest_lane(healthy) : lowest_enabled;
  assign first_ready    = ((first_set & healthy) != 4'd0) &&
      ((first_set == lowest_enabled) || ((first_set & settled) != 4'd0));
  assign set_active     = |(tx_set_reg & lane_active);
  assign any_healthy    = |(lane_active & (cfg_lane_en | keep));
  assign wake_expired   = (wake_timer_reg >= cfg_wake_timeout);

  // The link comes up only after a link reset, and a link that failed stays
  // down until mgmt resets it.
  always @(posedge clk) begin
    if (!reset_n[1] || link_copy[1]) begin
      link_up_reg    <= 1'b0;
      up_armed_reg   <= 1'b1;
      retry_hold_reg <= 1'b0;
      wake_timer_reg <= 16'd0;
      link_lost_reg  <= 1'b0;
    end else begin
      link_lost_reg <= 1'b0;
      if (!link_up_reg) begin
        wake_timer_reg <= 16'd0;
        if (up_armed_reg && first_ready && (tx_set_reg == first_set)) begin
          link_up_reg  <= 1'b1;
          up_armed_reg <= 1'b0;
        end
      end else if (any_healthy) begin
        wake_timer_reg <= 16'd0;
      end else if (wake_expired) begin
        link_up_reg   <= 1'b0;
        link_lost_reg <= 1'b1;
      end else begin
        wake_timer_reg <= wake_timer_reg + 16'd1;
      end
      retry_hold_reg <= link_up_reg && !set_active && !wake_expired;
    end
  end

  // RECEIVED LANE-SET CONTROLS
  wire [2:0] want_size;
  wire [2:0] tx_size;
  wire [2:0] rx_mask_size;
  wire       rx_req;
  wire       rx_ack;
  wire       rx_fail;
  wire       rx_agree;

  assign want_size = (lanes_want == 3'd4) ? 3'd4 : ((lanes_want == 3'd2) ? 3'd2 : 3'd1);
  assign tx_size = set_size(tx_set_reg);
  assign rx_mask_size = set_size(lctl_rx_mask);
  assign rx_req = lctl_rx_valid && (lctl_rx_type == `YSL_SCW_LREQ) && set_legal(
      lctl_rx_mask
  ) && ((lctl_rx_mask & ~present) == 4'd0);
  assign rx_ack = lctl_rx_valid && (lctl_rx_type == `YSL_SCW_LACK);
  assign rx_fail = lctl_rx_valid && (lctl_rx_type == `YSL_SCW_LFAIL) && set_legal(
      lctl_rx_mask
  ) && ((lctl_rx_mask & ~healthy) == 4'd0);

  // A request is taken when it gives this end at least the lanes it wants
  // or more lanes than it has now.
  assign rx_agree = (rx_mask_size >= want_size) || (rx_mask_size > tx_size);

  // FAILOVER
  // The largest healthy set no larger than the current one, keeping lanes
  // of the current set where it can.
  reg  [`YSL_LANE_MASK_W-1:0] fail_pool;
  reg  [`YSL_LANE_MASK_W-1:0] fail_set;
  reg  [                 2:0] pool_size;
  wire                        set_broken;
  wire                        set_lost;
  wire                        set_disabled;
  wire                        set_released;
  wire                        target_broken;
  wire                        far_pending;

  always @(*) begin
    fail_pool = healthy & (settled | tx_set_reg);
    pool_size = set_size(fail_pool);
    if ((pool_size == 3'd4) && (tx_size == 3'd4)) begin
      fail_set = pick_set(3'd4, fail_pool, tx_set_reg);
    end else if ((pool_size >= 3'd2) && (tx_size >= 3'd2)) begin
      fail_set = pick_set(3'd2, fail_pool, tx_set_reg);
    end else begin
      fail_set = pick_set(3'd1, fail_pool, tx_set_reg);
    end
  end

  // OPERATIONS
  reg  [                 2:0] op_reg;
  reg  [`YSL_LANE_MASK_W-1:0] target_reg;
  reg                         fail_switch_reg;
  reg  [                15:0] op_timer_reg;
  reg  [                 9:0] resend_reg;
  reg  [                 7:0] holdoff_reg;
  reg                         lctl_pending_reg;
  reg  [                 3:0] lctl_type_reg;
  reg  [`YSL_LANE_MASK_W-1:0] lctl_mask_reg;
  reg                         bound_req_reg;
  reg                         switched_reg;
  reg                         set_change_reg;
  reg                         restart_reg;  // the whole set was lost and no switch has followed
  reg  [                 2:0] op_next;
  reg  [`YSL_LANE_MASK_W-1:0] tx_set_next;
  reg  [`YSL_LANE_MASK_W-1:0] target_next;
  reg                         fail_switch_next;
  reg  [                15:0] op_timer_next;
  reg  [                 9:0] resend_next;
  reg  [                 7:0] holdoff_next;
  reg                         lctl_pending_next;
  reg  [                 3:0] lctl_type_next;
  reg  [`YSL_LANE_MASK_W-1:0] lctl_mask_next;
  wire                        in_switch;
  wire                        switch_now;
  wire                        mark_taken;
  wire [`YSL_LANE_MASK_W-1:0] up_set;
  wire [`YSL_LANE_MASK_W-1:0] down_set;

  assign in_switch = (op_reg == OP_BOUND) || (op_reg == OP_MARK);
  assign set_broken = link_up_reg && ((tx_set_reg & ~lane_active) != 4'd0);
  // Once every lane of the set has been lost, the transmitter restarts with
  // a failover switch even when all its lanes come back together, because
  // the far receiver is hunting and a plain marker would not tell it which
  // lanes came back first.
  assign set_lost = set_broken || restart_reg;
  assign set_disabled = link_up_reg && ((tx_set_reg & ~cfg_lane_en) != 4'd0);
  assign set_released = link_up_reg && ((tx_set_reg & far_committed) != 4'd0);
  assign far_pending = ((rx_set & ~cfg_lane_en & lane_active) != 4'd0) && !set_disabled;
  assign target_broken = (target_reg & ~healthy) != 4'd0;
  assign up_set = pick_set(want_size, usable, tx_set_reg);
  assign down_set = pick_set(want_size, tx_set_reg & healthy, tx_set_reg);
  // A failover waiting for its frame boundary also switches on the next
  // marker beat that falls due, because a marker naming the lost lane would
  // be rejected by the far end and could not realign the survivors.
  assign switch_now = ((op_reg == OP_MARK) || ((op_reg == OP_BOUND) && set_lost)) && !target_broken;
  assign mark_taken = mark_done && switch_now;

  // With no healthy lane left, the target is the lowest enabled lane in
  // standby. A lane committed to standby at either end must sleep first, so
  // the target may stay empty until one does, and it is kept once woken.
  wire [`YSL_LANE_MASK_W-1:0] lost_target;
  wire                        target_waking;

  assign target_waking = (op_reg == OP_LOST) &&
      ((target_reg & cfg_lane_en & ~lane_off & ~lane_committed & ~far_committed) != 4'd0);
  assign lost_target = target_waking ? target_reg : lowest_lane(cfg_lane_en & lane_asleep);

  // ALIGNMENT OF THE TWO SETS
  // The receive set is the far end's transmit set. When the two are out of
  // line, the end with the smaller set, or with the larger mask for sets of
  // one size, moves onto the far set with a plain marker switch.
  reg  [                 7:0] align_timer_reg;
  reg                         align_due_reg;
  reg  [`YSL_LANE_MASK_W-1:0] align_set_reg;
  reg  [`YSL_LANE_MASK_W-1:0] rx_prev_reg;
  wire [                 2:0] rx_size;
  wire                        align_move;

  assign rx_size = set_size(rx_set);
  assign align_move = set_legal(rx_set) &&
      (((tx_size < rx_size) && ((tx_set_reg & ~rx_set) != 4'd0)) ||
       ((tx_size == rx_size) && (tx_set_reg > rx_set)));

  always @(posedge clk) begin
    if (!reset_n[1] || link_copy[1]) begin
      align_timer_reg <= 8'd0;
      align_due_reg   <= 1'b0;
      align_set_reg   <= 4'd0;
      rx_prev_reg     <= 4'd0;
    end else begin
      align_set_reg <= pick_set(tx_size, cfg_lane_en & settled & rx_set, tx_set_reg);
      rx_prev_reg   <= rx_set;
      if (!link_up_reg || (op_reg != OP_IDLE) || !align_move || (rx_set != rx_prev_reg)) begin
        align_timer_reg <= 8'd0;
        align_due_reg   <= 1'b0;
      end else if (align_timer_reg != ALIGN_CYCLES) begin
        align_timer_reg <= align_timer_reg + 8'd1;
      end else begin
        align_due_reg <= 1'b1;
      end
    end
  end

  task automatic send_control;
    input [3:0] kind;
    input [`YSL_LANE_MASK_W-1:0] mask;
    begin
      lctl_pending_next = 1'b1;
      lctl_type_next    = kind;
      lctl_mask_next    = mask;
    end
  endtask

  always @(*) begin
    op_next           = op_reg;
    tx_set_next       = mark_taken ? target_reg : tx_set_reg;
    target_next       = target_reg;
    fail_switch_next  = fail_switch_reg;
    op_timer_next     = (op_timer_reg == 16'hFFFF) ? op_timer_reg : op_timer_reg + 16'd1;
    resend_next       = (resend_reg == RESEND_CYCLES) ? 10'd0 : resend_reg + 10'd1;
    holdoff_next      = holdoff_reg;
    lctl_pending_next = lctl_sent ? 1'b0 : lctl_pending_reg;
    lctl_type_next    = lctl_type_reg;
    lctl_mask_next    = lctl_mask_reg;
    if ((op_reg == OP_IDLE) && (holdoff_reg != 8'd0)) begin
      holdoff_next = holdoff_reg - 8'd1;
    end

    if (!link_up_reg) begin
      // before the link is up the set follows the first set
      op_next     = OP_IDLE;
      tx_set_next = first_set;
      target_next = first_set;

    end else if (set_lost && !(in_switch && !target_broken)) begin
      // a lane of the set is lost, so any change in progress is dropped
      fail_switch_next = 1'b1;
      op_timer_next    = 16'd0;
      if (fail_set == 4'd0) begin
        op_next     = OP_LOST;
        target_next = lost_target;
      end else begin
        target_next = fail_set;
        op_next     = (op_reg == OP_MARK) ? OP_MARK : OP_BOUND;
      end

    end else if ((set_disabled || set_released) && !(in_switch && !target_broken)) begin
      // A lane of the set has its enable cleared, or the far end has
      // committed it to standby after this end switched onto it. The set
      // shrinks to its healthy lanes at the next frame boundary, and LFAIL
      // moves the far transmitter, because a down request could be refused
      // by the far end's own lane-count policy.
      fail_switch_next = 1'b1;
      op_timer_next    = 16'd0;
      if (fail_set == 4'd0) begin
        op_next     = OP_LOST;
        target_next = lost_target;
      end else begin
        target_next = fail_set;
        op_next     = (op_reg == OP_MARK) ? OP_MARK : OP_BOUND;
      end

    end else begin
      case (op_reg)
        OP_IDLE: begin
          fail_switch_next = 1'b0;
          op_timer_next    = 16'd0;
          resend_next      = far_pending ? resend_next : 10'd0;
          if (rx_req && rx_agree) begin
            send_control(`YSL_SCW_LACK, lctl_rx_mask);
            if (lctl_rx_mask != tx_set_reg) begin
              target_next = lctl_rx_mask;
              op_next     = OP_SETTLE;
            end
          end else if (rx_fail && (lctl_rx_mask != tx_set_reg)) begin
            target_next = lctl_rx_mask;
            op_next     = OP_BOUND;
          end else if (far_pending && (resend_reg == RESEND_CYCLES)) begin
            send_control(`YSL_SCW_LFAIL, tx_set_reg);
          end else if (align_due_reg && (rx_set == rx_prev_reg) && (align_set_reg != 4'd0)) begin
            target_next = align_set_reg;
            op_next     = OP_BOUND;
          end else if ((holdoff_reg == 8'd0) && (want_size > tx_size) && (up_set != 4'd0)) begin
            send_control(`YSL_SCW_LREQ, up_set);
            target_next = up_set;
            op_next     = OP_SETTLE;
          end else if ((holdoff_reg == 8'd0) && (want_size < tx_size) && (down_set != 4'd0)) begin
            send_control(`YSL_SCW_LREQ, down_set);
            target_next = down_set;
            op_next     = OP_DOWN;
          end
        end

        // Up: both ends wake the lanes, and each switches once they have
        // settled. LFAIL from the partner drops the change. A request from
        // the partner for a larger set, or for an equal one with a lower
        // mask, replaces this one.
        OP_SETTLE: begin
          if (rx_fail && (lctl_rx_mask != tx_set_reg)) begin
            target_next = lctl_rx_mask;
            op_next     = OP_BOUND;
          end else if (rx_fail) begin
            // The partner has failed over to the set this end still uses.
            // Going on alone would leave the two transmitters on different
            // sets with neither end asking again, so the change is dropped
            // and the end that wants more lanes asks anew.
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
          end else if (rx_req && rx_agree && ((rx_mask_size > set_size(
                  target_reg
              )) || ((rx_mask_size == set_size(
                  target_reg
              )) && (lctl_rx_mask < target_reg)))) begin
            send_control(`YSL_SCW_LACK, lctl_rx_mask);
            target_next   = lctl_rx_mask;
            op_timer_next = 16'd0;
          end else if (rx_req && (lctl_rx_mask == target_reg)) begin
            send_control(`YSL_SCW_LACK, lctl_rx_mask);
          end else if ((target_reg & far_unanswered) != 4'd0) begin
            // The far end has committed a target lane to standby, which
            // this end answers only once no change targets the lane. So the
            // change is dropped, the lane sleeps, and the next request wakes
            // it.
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
          end else if ((target_reg & ~(cfg_lane_en & settled)) == 4'd0) begin
            op_next = OP_BOUND;
          end else if (op_timer_reg >= cfg_wake_timeout) begin
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
          end
        end

        // Down: the switch waits for LACK. A crossing LREQ for the same
        // set counts as agreement, and one the partner needs instead is
        // taken as in OP_IDLE.
        OP_DOWN: begin
          if ((rx_ack && (lctl_rx_mask == target_reg)) ||
              (rx_req && (lctl_rx_mask == target_reg))) begin
            if (rx_req) begin
              send_control(`YSL_SCW_LACK, lctl_rx_mask);
            end
            op_next = OP_BOUND;
          end else if (rx_req && rx_agree) begin
            send_control(`YSL_SCW_LACK, lctl_rx_mask);
            target_next   = lctl_rx_mask;
            op_timer_next = 16'd0;
            op_next       = (lctl_rx_mask == tx_set_reg) ? OP_IDLE : OP_SETTLE;
          end else if (rx_fail) begin
            target_next = lctl_rx_mask;
            op_next     = OP_BOUND;
          end else if ((op_timer_reg >= DOWN_TIMEOUT) || (want_size >= tx_size)) begin
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
          end else if (resend_reg == RESEND_CYCLES) begin
            send_control(`YSL_SCW_LREQ, target_reg);
          end
        end

        // Every lane is lost. The lowest sleeping lane is woken, and the
        // first lane to settle becomes the set.
        OP_LOST: begin
          if ((cfg_lane_en & settled) != 4'd0) begin
            target_next = lowest_lane(cfg_lane_en & settled);
            op_next     = OP_BOUND;
          end else begin
            target_next = lost_target;
          end
        end

        OP_BOUND: begin
          if (target_broken) begin
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
          end else if (mark_taken) begin
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
            if (fail_switch_reg) begin
              send_control(`YSL_SCW_LFAIL, target_reg);
            end
          end else if (bound_ack) begin
            op_next = OP_MARK;
          end
        end

        default: begin
          if (target_broken) begin
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
          end else if (mark_done) begin
            op_next      = OP_IDLE;
            holdoff_next = HOLDOFF_CYCLES;
            if (fail_switch_reg) begin
              send_control(`YSL_SCW_LFAIL, target_reg);
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!reset_n[2] || link_copy[2]) begin
      op_reg           <= OP_IDLE;
      tx_set_reg       <= first_set;
      target_reg       <= first_set;
      fail_switch_reg  <= 1'b0;
      op_timer_reg     <= 16'd0;
      resend_reg       <= 10'd0;
      holdoff_reg      <= HOLDOFF_CYCLES;
      lctl_pending_reg <= 1'b0;
      lctl_type_reg    <= 4'd0;
      lctl_mask_reg    <= 4'd0;
      bound_req_reg    <= 1'b0;
      switched_reg     <= 1'b0;
      set_change_reg   <= 1'b0;
      restart_reg      <= 1'b0;
    end else begin
      op_reg           <= op_next;
      tx_set_reg       <= tx_set_next;
      target_reg       <= target_next;
      fail_switch_reg  <= fail_switch_next;
      op_timer_reg     <= op_timer_next;
      resend_reg       <= resend_next;
      holdoff_reg      <= holdoff_next;
      lctl_pending_reg <= lctl_pending_next;
      lctl_type_reg    <= lctl_type_next;
      lctl_mask_reg    <= lctl_mask_next;
      bound_req_reg    <= (op_next == OP_BOUND) || (op_next == OP_MARK);
      switched_reg     <= mark_taken;
      set_change_reg   <= mark_taken && (target_reg != tx_set_reg);
      restart_reg      <= link_up_reg && !mark_taken && (restart_reg || !set_active);
    end
  end

  // STANDBY AND WAKE
  // A lane is voted to standby once it has been settled and then unused in
  // both directions with no change wanting it, for 64 cycles, or for 512
  // when this end has not used, wanted or woken it since the link came up
  // or the lane last slept or was off. The far end may have brought such a
  // lane up for a switch of its own, and the longer wait lets its marker
  // beat arrive. The lane sleeps only when the far end votes the same. A STANDBY from the far end may be
  // answered on any enabled lane that no set uses and no change wants.
  localparam [8:0] QUIET_CYCLES = 9'd63;
  localparam [8:0] FAR_QUIET_CYCLES = 9'd511;

  reg  [`YSL_NUM_LANES-1:0] wake_reg;
  reg  [`YSL_NUM_LANES-1:0] standby_reg;
  reg  [`YSL_NUM_LANES-1:0] allow_reg;
  reg  [`YSL_NUM_LANES-1:0] enable_reg;
  reg  [`YSL_NUM_LANES-1:0] touched_reg;  // used, wanted or woken since the last sleep
  reg  [               8:0] unused_reg  [0:`YSL_NUM_LANES-1];
  reg  [`YSL_NUM_LANES-1:0] unused;
  wire [`YSL_NUM_LANES-1:0] wanted;
  wire [`YSL_NUM_LANES-1:0] wake_next;
  wire [`YSL_NUM_LANES-1:0] lost_release;

  always @(posedge clk) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (!reset_n[3] || link_copy[0] || wanted[lane] || !settled[lane]) begin
        unused_reg[lane] <= 9'd0;
      end else if (unused_reg[lane] != FAR_QUIET_CYCLES) begin
        unused_reg[lane] <= unused_reg[lane] + 9'd1;
      end
    end
  end

  // The sets before link-up follow lane health and are no use of a lane.
  always @(posedge clk) begin
    if (!reset_n[3] || link_copy[3]) begin
      touched_reg <= {`YSL_NUM_LANES{1'b0}};
    end else begin
      touched_reg <= (link_up_reg ? wanted : {`YSL_NUM_LANES{1'b0}}) | wake_reg |
          (touched_reg & ~lane_asleep & ~lane_off);
    end
  end

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      unused[lane] = lane_asleep[lane] || (touched_reg[lane] ?
          (unused_reg[lane] >= QUIET_CYCLES) : (unused_reg[lane] == FAR_QUIET_CYCLES));
    end
  end

  assign wanted = tx_set_reg | rx_set | (((op_reg == OP_SETTLE) || in_switch) ? target_reg : 4'd0);
  assign wake_next = cfg_lane_en & lane_asleep &
      (((op_reg == OP_SETTLE) || in_switch) ? target_reg :
       ((op_reg == OP_LOST) ? target_reg : 4'd0));

  // With no healthy lane left, a lane of the set that the far end has
  // committed answers its STANDBY, because it can only come back by a wake.
  assign lost_release = (op_reg == OP_LOST) ? (tx_set_reg & far_committed) : 4'd0;

  always @(posedge clk) begin
    if (!reset_n[3] || link_copy[3]) begin
      wake_reg    <= {`YSL_NUM_LANES{1'b0}};
      standby_reg <= {`YSL_NUM_LANES{1'b0}};
      allow_reg   <= {`YSL_NUM_LANES{1'b0}};
    end else begin
      wake_reg <= link_up_reg ? wake_next : {`YSL_NUM_LANES{1'b0}};
      allow_reg <= link_up_reg ? (cfg_lane_en & ~(wanted & ~lost_release)) :
          {`YSL_NUM_LANES{1'b0}};
      standby_reg <= (link_up_reg && (op_reg != OP_LOST)) ?
          (cfg_lane_en & unused & ~wanted & ~wake_next) :
          {`YSL_NUM_LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!reset_n[0]) begin
      enable_reg <= {`YSL_NUM_LANES{1'b0}};
    end else begin
      enable_reg <= cfg_lane_en | keep;
    end
  end

  // OUTPUTS
  assign tx_set = tx_set_reg;
  // Markers outside a switch carry the set in use. A marker waits in the
  // cycles between the loss of a lane of the set and the choice of the
  // healthy set that replaces it. With no healthy lane left no lane carries
  // it, and it is not held, so that the framer is never stalled for a wake.
  assign mark_set = switch_now ? (tx_set_reg | target_reg) : tx_set_reg;
  assign mark_mask = switch_now ? target_reg : tx_set_reg;
  assign mark_req = (op_reg == OP_MARK);
  assign mark_hold = !switch_now && ((set_lost && (fail_set != 4'd0)) || (op_reg == OP_MARK));
  assign bound_req = bound_req_reg;
  assign lctl_req = lctl_pending_reg;
  assign lctl_type = lctl_type_reg;
  assign lctl_mask = lctl_mask_reg;
  assign ln_enable = enable_reg;
  assign ln_standby_req = standby_reg;
  assign ln_wake_req = wake_reg;
  assign ln_standby_allow = allow_reg;
  assign link_up = link_up_reg;
  assign retry_hold = retry_hold_reg;
  assign link_lost = link_lost_reg;
  assign switched = switched_reg;
  assign tx_set_change = set_change_reg;

endmodule
