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

    // lanes
    input wire [`YSL_NUM_LANES*`YSL_LS_W-1:0] ln_state,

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
    output wire [`YSL_NUM_LANES-1:0] ln_standby_req,
    output wire [`YSL_NUM_LANES-1:0] ln_wake_req,

    // link state
    output wire link_up,
    output wire retry_hold,
    output wire link_lost,
    output wire switched
);

  // LINK RESET COPY
  // Every module takes its own copy one flop after mgmt, so all copies agree in every cycle.
  // The keep attribute stops synthesis from merging the identical copies into one net.
  reg link_reset_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) link_reset_reg <= 1'b0;
    else link_reset_reg <= link_reset;
  end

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
  // first marker arrives on it.
  reg     [`YSL_NUM_LANES-1:0] active;
  reg     [`YSL_NUM_LANES-1:0] asleep;
  reg     [`YSL_NUM_LANES-1:0] settled;
  reg     [`YSL_NUM_LANES-1:0] lane_off;
  reg     [               5:0] settle_reg[0:`YSL_NUM_LANES-1];
  wire    [`YSL_NUM_LANES-1:0] healthy;
  wire    [`YSL_NUM_LANES-1:0] usable;
  wire    [`YSL_NUM_LANES-1:0] present;

  integer                      lane;

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      active[lane] = (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_ACTIVE);
      asleep[lane]  = (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_STANDBY) ||
          (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_WAKE);
      settled[lane] = active[lane] && (settle_reg[lane] == SETTLE_CYCLES);
      lane_off[lane] = (ln_state[lane*`YSL_LS_W+:`YSL_LS_W] == `YSL_LS_OFF);
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (!rst_n || !active[lane]) begin
        settle_reg[lane] <= 6'd0;
      end else if (settle_reg[lane] != SETTLE_CYCLES) begin
        settle_reg[lane] <= settle_reg[lane] + 6'd1;
      end
    end
  end

  assign healthy = cfg_lane_en & active;
  assign usable  = cfg_lane_en & (active | asleep);
  assign present = cfg_lane_en & ~lane_off;

  // LINK STATE
  reg  [`YSL_LANE_MASK_W-1:0] tx_set_reg;
  reg                         link_up_reg;
  reg                         up_armed_reg;
  reg                         retry_hold_reg;
  reg  [                15:0] wake_timer_reg;
  reg                         link_lost_reg;
  wire                        set_active;
  wire                        any_healthy;
  wire                        wake_expired;

  assign first_set    = (cfg_lane_en == 4'd0) ? 4'b0001 : lowest_lane(cfg_lane_en);
  assign set_active   = |(tx_set_reg & healthy);
  assign any_healthy  = |healthy;
  assign wake_expired = (wake_timer_reg >= cfg_wake_timeout);

  // The link comes up only after a link reset, and a link that failed stays
  // down until mgmt resets it.
  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      link_up_reg    <= 1'b0;
      up_armed_reg   <= 1'b1;
      retry_hold_reg <= 1'b0;
      wake_timer_reg <= 16'd0;
      link_lost_reg  <= 1'b0;
    end else begin
      link_lost_reg <= 1'b0;
      if (!link_up_reg) begin
        wake_timer_reg <= 16'd0;
        if (up_armed_reg && set_active) begin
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
  wire                        target_broken;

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
  wire                        in_switch;
  wire                        switch_now;
  wire                        mark_taken;
  wire [`YSL_LANE_MASK_W-1:0] up_set;
  wire [`YSL_LANE_MASK_W-1:0] down_set;
  wire [`YSL_LANE_MASK_W-1:0] new_set;

  assign in_switch = (op_reg == OP_BOUND) || (op_reg == OP_MARK);
  assign set_broken = link_up_reg && ((tx_set_reg & ~healthy) != 4'd0);
  assign target_broken = (target_reg & ~healthy) != 4'd0;
  assign up_set = pick_set(want_size, usable, tx_set_reg);
  assign down_set = pick_set(want_size, tx_set_reg & healthy, tx_set_reg);
  // A failover waiting for its frame boundary also switches on the next
  // marker beat that falls due, because a marker naming the lost lane would
  // be rejected by the far end and could not realign the survivors.
  assign switch_now = ((op_reg == OP_MARK) || ((op_reg == OP_BOUND) && set_broken)) && !target_broken;
  assign mark_taken = mark_done && switch_now;
  assign new_set = mark_taken ? target_reg : tx_set_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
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
    end else begin
      op_timer_reg <= (op_timer_reg == 16'hFFFF) ? op_timer_reg : op_timer_reg + 16'd1;
      resend_reg   <= (resend_reg == RESEND_CYCLES) ? 10'd0 : resend_reg + 10'd1;
      if (lctl_sent) begin
        lctl_pending_reg <= 1'b0;
      end
      if ((op_reg == OP_IDLE) && (holdoff_reg != 8'd0)) begin
        holdoff_reg <= holdoff_reg - 8'd1;
      end
      tx_set_reg <= new_set;

      if (!link_up_reg) begin
        // before the link is up the set is the lowest enabled lane
        op_reg     <= OP_IDLE;
        tx_set_reg <= first_set;
        target_reg <= first_set;

      end else if (set_broken && !(in_switch && !target_broken)) begin
        // a lane of the set is lost, so any change in progress is dropped
        fail_switch_reg <= 1'b1;
        op_timer_reg    <= 16'd0;
        if (fail_set == 4'd0) begin
          op_reg <= OP_LOST;
          if (op_reg != OP_LOST) begin
            target_reg <= lowest_lane(cfg_lane_en & asleep);
          end
        end else begin
          target_reg <= fail_set;
          op_reg     <= (op_reg == OP_MARK) ? OP_MARK : OP_BOUND;
        end

      end else begin
        case (op_reg)
          OP_IDLE: begin
            fail_switch_reg <= 1'b0;
            op_timer_reg    <= 16'd0;
            resend_reg      <= 10'd0;
            if (rx_req && rx_agree) begin
              lctl_pending_reg <= 1'b1;
              lctl_type_reg    <= `YSL_SCW_LACK;
              lctl_mask_reg    <= lctl_rx_mask;
              if (lctl_rx_mask != tx_set_reg) begin
                target_reg <= lctl_rx_mask;
                op_reg     <= OP_SETTLE;
              end
            end else if (rx_fail && (lctl_rx_mask != tx_set_reg)) begin
              target_reg <= lctl_rx_mask;
              op_reg     <= OP_BOUND;
            end else if ((holdoff_reg == 8'd0) && (want_size > tx_size) && (up_set != 4'd0)) begin
              lctl_pending_reg <= 1'b1;
              lctl_type_reg    <= `YSL_SCW_LREQ;
              lctl_mask_reg    <= up_set;
              target_reg       <= up_set;
              op_reg           <= OP_SETTLE;
            end else if ((holdoff_reg == 8'd0) && (want_size < tx_size) && (down_set != 4'd0)) begin
              lctl_pending_reg <= 1'b1;
              lctl_type_reg    <= `YSL_SCW_LREQ;
              lctl_mask_reg    <= down_set;
              target_reg       <= down_set;
              op_reg           <= OP_DOWN;
            end
          end

          // Up: both ends wake the lanes, and each switches once they have
          // settled. A request from the partner for a larger set, or for an
          // equal one with a lower mask, replaces this one.
          OP_SETTLE: begin
            if (rx_req && rx_agree && ((rx_mask_size > set_size(
                    target_reg
                )) || ((rx_mask_size == set_size(
                    target_reg
                )) && (lctl_rx_mask < target_reg)))) begin
              lctl_pending_reg <= 1'b1;
              lctl_type_reg    <= `YSL_SCW_LACK;
              lctl_mask_reg    <= lctl_rx_mask;
              target_reg       <= lctl_rx_mask;
              op_timer_reg     <= 16'd0;
            end else if (rx_req && (lctl_rx_mask == target_reg)) begin
              lctl_pending_reg <= 1'b1;
              lctl_type_reg    <= `YSL_SCW_LACK;
              lctl_mask_reg    <= lctl_rx_mask;
            end else if ((target_reg & ~(cfg_lane_en & settled)) == 4'd0) begin
              op_reg <= OP_BOUND;
            end else if (op_timer_reg >= cfg_wake_timeout) begin
              op_reg      <= OP_IDLE;
              holdoff_reg <= HOLDOFF_CYCLES;
            end
          end

          // Down: the switch waits for LACK. A crossing LREQ for the same
          // set counts as agreement, and one the partner needs instead is
          // taken as in OP_IDLE.
          OP_DOWN: begin
            if ((rx_ack && (lctl_rx_mask == target_reg)) ||
                (rx_req && (lctl_rx_mask == target_reg))) begin
              if (rx_req) begin
                lctl_pending_reg <= 1'b1;
                lctl_type_reg    <= `YSL_SCW_LACK;
                lctl_mask_reg    <= lctl_rx_mask;
              end
              op_reg <= OP_BOUND;
            end else if (rx_req && rx_agree) begin
              lctl_pending_reg <= 1'b1;
              lctl_type_reg    <= `YSL_SCW_LACK;
              lctl_mask_reg    <= lctl_rx_mask;
              target_reg       <= lctl_rx_mask;
              op_timer_reg     <= 16'd0;
              op_reg           <= (lctl_rx_mask == tx_set_reg) ? OP_IDLE : OP_SETTLE;
            end else if (rx_fail) begin
              target_reg <= lctl_rx_mask;
              op_reg     <= OP_BOUND;
            end else if ((op_timer_reg >= DOWN_TIMEOUT) || (want_size >= tx_size)) begin
              op_reg      <= OP_IDLE;
              holdoff_reg <= HOLDOFF_CYCLES;
            end else if (resend_reg == RESEND_CYCLES) begin
              lctl_pending_reg <= 1'b1;
              lctl_type_reg    <= `YSL_SCW_LREQ;
              lctl_mask_reg    <= target_reg;
            end
          end

          // Every lane is lost. The lowest sleeping lane, chosen on entry,
          // is woken, and the first lane to settle becomes the set.
          OP_LOST: begin
            if ((cfg_lane_en & settled) != 4'd0) begin
              target_reg <= lowest_lane(cfg_lane_en & settled);
              op_reg     <= OP_BOUND;
            end
          end

          OP_BOUND: begin
            if (target_broken) begin
              op_reg      <= OP_IDLE;
              holdoff_reg <= HOLDOFF_CYCLES;
            end else if (mark_taken) begin
              op_reg      <= OP_IDLE;
              holdoff_reg <= HOLDOFF_CYCLES;
              if (fail_switch_reg) begin
                lctl_pending_reg <= 1'b1;
                lctl_type_reg    <= `YSL_SCW_LFAIL;
                lctl_mask_reg    <= target_reg;
              end
            end else if (bound_ack) begin
              op_reg <= OP_MARK;
            end
          end

          default: begin
            if (target_broken) begin
              op_reg      <= OP_IDLE;
              holdoff_reg <= HOLDOFF_CYCLES;
            end else if (mark_done) begin
              op_reg      <= OP_IDLE;
              holdoff_reg <= HOLDOFF_CYCLES;
              if (fail_switch_reg) begin
                lctl_pending_reg <= 1'b1;
                lctl_type_reg    <= `YSL_SCW_LFAIL;
                lctl_mask_reg    <= target_reg;
              end
            end
          end
        endcase
      end
    end
  end

  // STANDBY AND WAKE
  // A lane is voted to standby once it has been settled and unused in both
  // directions for 64 cycles with no change wanting it. It sleeps only when
  // the far end votes the same.
  reg  [`YSL_NUM_LANES-1:0] wake_reg;
  reg  [`YSL_NUM_LANES-1:0] standby_reg;
  reg  [               5:0] unused_reg  [0:`YSL_NUM_LANES-1];
  reg  [`YSL_NUM_LANES-1:0] unused;
  wire [`YSL_NUM_LANES-1:0] wanted;
  wire [`YSL_NUM_LANES-1:0] wake_next;

  always @(posedge clk) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (!rst_n || link_reset_reg || wanted[lane] || !settled[lane]) begin
        unused_reg[lane] <= 6'd0;
      end else if (unused_reg[lane] != SETTLE_CYCLES) begin
        unused_reg[lane] <= unused_reg[lane] + 6'd1;
      end
    end
  end

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      unused[lane] = (unused_reg[lane] == SETTLE_CYCLES) || asleep[lane];
    end
  end

  assign wanted = tx_set_reg | rx_set | (((op_reg == OP_SETTLE) || in_switch) ? target_reg : 4'd0);
  assign wake_next = cfg_lane_en & asleep &
      (((op_reg == OP_SETTLE) || in_switch) ? target_reg :
       ((op_reg == OP_LOST) ? target_reg : 4'd0));

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      wake_reg    <= {`YSL_NUM_LANES{1'b0}};
      standby_reg <= {`YSL_NUM_LANES{1'b0}};
    end else begin
      wake_reg <= link_up_reg ? wake_next : {`YSL_NUM_LANES{1'b0}};
      standby_reg <= (link_up_reg && (op_reg != OP_LOST)) ?
          (cfg_lane_en & unused & ~wanted & ~wake_next) :
          {`YSL_NUM_LANES{1'b0}};
    end
  end

  // OUTPUTS
  assign tx_set         = tx_set_reg;
  // Markers outside a switch carry the set in use. A marker waits in the
  // cycles between the loss of a lane of the set and the choice of the
  // healthy set that replaces it. With no healthy lane left no lane carries
  // it, and it is not held, so that the framer is never stalled for a wake.
  assign mark_set       = switch_now ? (tx_set_reg | target_reg) : tx_set_reg;
  assign mark_mask      = switch_now ? target_reg : tx_set_reg;
  assign mark_req       = (op_reg == OP_MARK);
  assign mark_hold      = !switch_now && ((set_broken && (fail_set != 4'd0)) || (op_reg == OP_MARK));
  assign bound_req      = in_switch;
  assign lctl_req       = lctl_pending_reg;
  assign lctl_type      = lctl_type_reg;
  assign lctl_mask      = lctl_mask_reg;
  assign ln_standby_req = standby_reg;
  assign ln_wake_req    = wake_reg;
  assign link_up        = link_up_reg;
  assign retry_hold     = retry_hold_reg;
  assign link_lost      = link_lost_reg;
  assign switched       = mark_taken;

endmodule
