// Receive check JUDGE stage: receive sequence state, verdicts, ACK and NACK requests.
`include "ysl_defs.vh"
module ysl_rxchk_judge (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    input wire [15:0] cfg_nack_timeout,
    input wire [ 7:0] cfg_ack_delay,

    // items from ANLS in wire order
    input wire        an_valid,
    input wire [ 2:0] an_err,
    input wire [13:0] an_item1_kind,
    input wire        an_item1_pol,
    input wire [ 6:0] an_item1_seq,
    input wire [ 3:0] an_item1_arg,
    input wire [13:0] an_item2_kind,
    input wire        an_item2_pol,
    input wire [ 6:0] an_item2_seq,
    input wire [ 3:0] an_item2_arg,
    input wire [63:0] an_bc_msg,

    // events of the earlier stages, already registered
    input wire [`YSL_EVT_RXCHK_W-1:0] stage_evt,

    // marker beat of a new transmit lane set
    input wire tx_set_change,

    // data frame verdicts to the hold buffer, in wire order
    output reg jd_push,
    output reg jd_accept,

    // accepted broadcast and tokens
    output reg         rxb_valid,
    output wire [63:0] rxb_data,
    output reg         fct_rx_valid,
    output reg  [ 3:0] fct_rx_chan,

    // feedback received
    output reg                  fb_valid,
    output reg                  fb_nack,
    output reg                  fb_pol,
    output reg [`YSL_SEQ_W-1:0] fb_seq,

    // feedback to send
    output reg                   ack_due,
    output reg                   nack_due,
    output wire                  rx_pol,
    output wire [`YSL_SEQ_W-1:0] rx_seq,
    output reg                   nack_pol,
    output reg  [`YSL_SEQ_W-1:0] nack_seq,
    input  wire                  ack_sent,
    input  wire                  nack_sent,

    // lane-set controls received
    output reg                        lctl_rx_valid,
    output reg [                 3:0] lctl_rx_type,
    output reg [`YSL_LANE_MASK_W-1:0] lctl_rx_mask,

    output reg [`YSL_EVT_RXCHK_W-1:0] jd_evt
);

  // RESET COPIES
  // Copy 0 resets the receive state and the ACK and NACK requests, copy 1
  // the output pulses and their fields.
  wire [1:0] rst_n_copy;
  wire [1:0] link_reset_copy;
  wire [1:0] reset_copy = ~rst_n_copy | link_reset_copy;

  ysl_reset_copy #(
      .COPIES(2)
  ) u_reset (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_n_copy)
  );

  ysl_reset_copy #(
      .COPIES(2)
  ) u_link_reset (
      .clk(clk),
      .d  (link_reset),
      .q  (link_reset_copy)
  );

  // CONFIGURATION COPIES
  reg [15:0] nack_timeout_reg;
  reg [ 7:0] ack_delay_reg;

  always @(posedge clk) begin
    nack_timeout_reg <= cfg_nack_timeout;
    ack_delay_reg    <= cfg_ack_delay;
  end

  localparam [1:0] V_ACCEPT = 2'd0;
  localparam [1:0] V_DUPLICATE = 2'd1;
  localparam [1:0] V_GAP = 2'd2;
  localparam [1:0] V_STALE = 2'd3;

  // Duplicates reach back 62 numbers, and the two numbers beyond that
  // (snc_rx + 64 and + 65) are judged as gaps.
  localparam [`YSL_SEQ_W-1:0] DUP_FIRST = 7'd66;
  localparam [`YSL_SEQ_W-1:0] AHEAD_LAST = 7'd63;

  // RECEIVE STATE
  reg                  pol_reg;
  reg                  recovering_reg;
  reg [`YSL_SEQ_W-1:0] snc_reg;

  // ITEM KINDS
  // One-hot, in the bit positions ANLS uses
  localparam ITEM_W = 14;
  localparam [ITEM_W-1:0] ITEM_FRAME = 14'd1 << 0;
  localparam [ITEM_W-1:0] ITEM_BC = 14'd1 << 1;
  localparam [ITEM_W-1:0] ITEM_FCT = 14'd1 << 2;
  localparam [ITEM_W-1:0] ITEM_FULL = 14'd1 << 3;
  localparam [ITEM_W-1:0] ITEM_SIF = 14'd1 << 4;
  localparam [ITEM_W-1:0] ITEM_RETRY = 14'd1 << 5;
  localparam [ITEM_W-1:0] ITEM_ACK = 14'd1 << 6;
  localparam [ITEM_W-1:0] ITEM_NACK = 14'd1 << 7;
  localparam [ITEM_W-1:0] ITEM_LREQ = 14'd1 << 8;
  localparam [ITEM_W-1:0] ITEM_LACK = 14'd1 << 9;
  localparam [ITEM_W-1:0] ITEM_LFAIL = 14'd1 << 10;
  localparam [ITEM_W-1:0] ITEM_BAD_FRAME = 14'd1 << 11;
  localparam [ITEM_W-1:0] ITEM_BAD_SEQ = 14'd1 << 12;
  localparam [ITEM_W-1:0] ITEM_BAD_CTRL = 14'd1 << 13;

  // DISTANCES
  // The second item of a sub-beat is judged against snc_rx after the first
  // item, which is either the old value or the first item's number, so all
  // three differences are formed in parallel ahead of the chain.
  wire [      `YSL_SEQ_W-1:0] first_from_state = an_item1_seq - snc_reg;
  wire [      `YSL_SEQ_W-1:0] second_from_state = an_item2_seq - snc_reg;
  wire [      `YSL_SEQ_W-1:0] second_from_first = an_item2_seq - an_item1_seq;

  // CHAIN
  reg                         pol;
  reg                         recovering;
  reg  [      `YSL_SEQ_W-1:0] snc;
  reg                         snc_moved;
  reg  [      `YSL_SEQ_W-1:0] distance;
  reg  [                 1:0] verdict;
  reg                         nack_created;
  reg  [                 7:0] nack_value;  // {polarity, sequence}
  reg                         ack_reason;
  reg                         fct_accept;
  reg  [                 3:0] fct_chan;
  reg                         bc_accept;
  reg                         data_push;
  reg                         data_accept;
  reg                         fb_take;
  reg                         fb_is_nack;
  reg                         fb_take_pol;
  reg  [      `YSL_SEQ_W-1:0] fb_take_seq;
  reg                         lctl_take;
  reg  [                 3:0] lctl_type;
  reg  [                 3:0] lctl_mask;
  reg  [`YSL_EVT_RXCHK_W-1:0] evt;

  task automatic judge_error;
    input error;
    begin
      if (error && !recovering) begin
        nack_created          = 1'b1;
        nack_value            = {pol, snc};
        pol                   = !pol;
        recovering            = 1'b1;
        evt[`YSL_EV_NACK_DUE] = 1'b1;
      end
    end
  endtask

  task automatic find_distance;
    input second;
    begin
      if (!second) begin
        distance = first_from_state;
      end else if (snc_moved) begin
        distance = second_from_first;
      end else begin
        distance = second_from_state;
      end
    end
  endtask

  // Data frame, broadcast frame or FCT with good CRC
  task automatic judge_sequenced;
    input item_pol;
    input [`YSL_SEQ_W-1:0] item_seq;
    input second;
    begin
      if (recovering && item_pol == pol) begin
        recovering = 1'b0;
      end
      find_distance(second);
      if (item_pol != pol) begin
        verdict = V_STALE;
        evt[`YSL_EV_STALE] = 1'b1;
      end else if (distance == 7'd1) begin
        verdict   = V_ACCEPT;
        snc       = item_seq;
        snc_moved = 1'b1;
      end else if (distance == 7'd0 || distance >= DUP_FIRST) begin
        verdict    = V_DUPLICATE;
        ack_reason = 1'b1;
        evt[`YSL_EV_DUPLICATE] = 1'b1;
      end else begin
        verdict = V_GAP;
        evt[`YSL_EV_SEQ_GAP] = 1'b1;
        judge_error(1'b1);
      end
    end
  endtask

  task automatic judge_item;
    input [ITEM_W-1:0] kind;
    input item_pol;
    input [`YSL_SEQ_W-1:0] item_seq;
    input [3:0] item_arg;
    input second;
    begin
      case (kind)
        ITEM_FRAME: begin
          data_push = 1'b1;
          judge_sequenced(item_pol, item_seq, second);
          if (verdict == V_ACCEPT) begin
            ack_reason = 1'b1;
            data_accept = 1'b1;
            evt[`YSL_EV_FRAME_OK] = 1'b1;
          end
        end
        ITEM_BC: begin
          judge_sequenced(item_pol, item_seq, second);
          if (verdict == V_ACCEPT) begin
            ack_reason = 1'b1;
            bc_accept = 1'b1;
            evt[`YSL_EV_BC_OK] = 1'b1;
          end
        end
        ITEM_FCT: begin
          judge_sequenced(item_pol, item_seq, second);
          if (verdict == V_ACCEPT && item_arg <= `YSL_BC_CH) begin
            fct_accept = 1'b1;
            fct_chan = item_arg;
            evt[`YSL_EV_FCT_OK] = 1'b1;
          end
        end
        ITEM_FULL, ITEM_SIF: begin
          if (kind == ITEM_FULL) begin
            evt[`YSL_EV_FULL_RX] = 1'b1;
          end
          if (recovering && item_pol == pol) begin
            recovering = 1'b0;
          end
          find_distance(second);
          if (item_pol == pol && distance == 7'd0) begin
            if (kind == ITEM_FULL) begin
              ack_reason = 1'b1;
            end
          end else if (item_pol == pol && distance <= AHEAD_LAST) begin
            evt[`YSL_EV_SEQ_GAP] = 1'b1;
            judge_error(1'b1);
          end
        end
        ITEM_RETRY: begin
          pol                   = item_pol;
          recovering            = 1'b0;
          evt[`YSL_EV_RETRY_RX] = 1'b1;
        end
        ITEM_ACK, ITEM_NACK: begin
          fb_take     = 1'b1;
          fb_is_nack  = (kind == ITEM_NACK);
          fb_take_pol = item_pol;
          fb_take_seq = item_seq;
        end
        ITEM_LREQ, ITEM_LACK, ITEM_LFAIL: begin
          lctl_take = 1'b1;
          lctl_type = (kind == ITEM_LREQ) ? `YSL_SCW_LREQ :
              (kind == ITEM_LACK) ? `YSL_SCW_LACK : `YSL_SCW_LFAIL;
          lctl_mask = item_arg;
        end
        ITEM_BAD_FRAME: begin
          data_push = 1'b1;
          evt[`YSL_EV_CRC_ERR] = 1'b1;
          judge_error(1'b1);
        end
        ITEM_BAD_SEQ: begin
          evt[`YSL_EV_CRC_ERR] = 1'b1;
          judge_error(1'b1);
        end
        ITEM_BAD_CTRL: begin
          evt[`YSL_EV_CRC_ERR] = 1'b1;
        end
        default: ;
      endcase
    end
  endtask

  // Wire order: error, first item, error, second item, error
  always @* begin
    pol          = pol_reg;
    recovering   = recovering_reg;
    snc          = snc_reg;
    snc_moved    = 1'b0;
    distance     = 7'd0;
    verdict      = V_STALE;
    nack_created = 1'b0;
    nack_value   = 8'd0;
    ack_reason   = 1'b0;
    fct_accept   = 1'b0;
    fct_chan     = 4'd0;
    bc_accept    = 1'b0;
    data_push    = 1'b0;
    data_accept  = 1'b0;
    fb_take      = 1'b0;
    fb_is_nack   = 1'b0;
    fb_take_pol  = 1'b0;
    fb_take_seq  = 7'd0;
    lctl_take    = 1'b0;
    lctl_type    = 4'd0;
    lctl_mask    = 4'd0;
    evt          = {`YSL_EVT_RXCHK_W{1'b0}};

    // ANLS clears the kinds and errors of an empty cycle, so no valid gates
    // the chain.
    judge_error(an_err[0]);
    judge_item(an_item1_kind, an_item1_pol, an_item1_seq, an_item1_arg, 1'b0);
    judge_error(an_err[1]);
    judge_item(an_item2_kind, an_item2_pol, an_item2_seq, an_item2_arg, 1'b1);
    judge_error(an_err[2]);
  end

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      pol_reg        <= 1'b0;
      recovering_reg <= 1'b0;
      snc_reg        <= 7'd0;
    end else if (an_valid) begin
      pol_reg        <= pol;
      recovering_reg <= recovering;
      snc_reg        <= snc;
    end
  end

  assign rx_pol = pol_reg;
  assign rx_seq = snc_reg;

  // CHAIN RESULTS
  // The ACK and NACK requests are formed a cycle after the chain, from
  // these registers, so the chain ends in flops. Both requests are a cycle
  // later for it.
  reg       nack_created_reg;
  reg [7:0] nack_value_reg;
  reg       ack_reason_reg;
  reg       fct_accept_reg;

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      nack_created_reg <= 1'b0;
      nack_value_reg   <= 8'd0;
      ack_reason_reg   <= 1'b0;
      fct_accept_reg   <= 1'b0;
    end else begin
      nack_created_reg <= nack_created;
      ack_reason_reg   <= ack_reason;
      fct_accept_reg   <= fct_accept;
      if (nack_created) begin
        nack_value_reg <= nack_value;
      end
    end
  end

  // ACK REQUEST
  // ack_sent arrives the cycle after the ACK was placed, and that ACK
  // carried the receive state of its own cycle. The reasons that state does
  // not cover reach these registers in the ack_sent cycle itself, so they
  // keep the ACK due.
  reg        ack_wait_reg;
  reg  [7:0] ack_timer_reg;
  wire       ack_fire = ack_wait_reg && (ack_timer_reg == 8'd0);
  wire [7:0] ack_delay_short = (ack_delay_reg == 8'd0) ? 8'd0 : ack_delay_reg - 8'd1;

  // ACK DELAY FOR TOKENS
  // The timer runs for the oldest accepted FCT that no ACK covers yet, from
  // a cycle after its acceptance, so it starts one short.
  always @(posedge clk) begin
    if (reset_copy[0]) begin
      ack_wait_reg  <= 1'b0;
      ack_timer_reg <= 8'd0;
      ack_due       <= 1'b0;
    end else begin
      ack_due <= (ack_due && !ack_sent) || ack_reason_reg || ack_fire;
      if (ack_fire) begin
        ack_wait_reg <= 1'b0;
      end else if (fct_accept_reg && (!ack_wait_reg || ack_sent)) begin
        ack_wait_reg  <= 1'b1;
        ack_timer_reg <= ack_delay_short;
      end else if (ack_sent) begin
        ack_wait_reg <= 1'b0;
      end else if (ack_wait_reg) begin
        ack_timer_reg <= ack_timer_reg - 8'd1;
      end
    end
  end

  // NACK REQUEST
  // One request register is enough: a new NACK needs recovering clear, and
  // a NACK not sent when recovering ends is withdrawn. nack_due drops for a
  // cycle when a new NACK replaces a due one, so the fields never change
  // while it is high, and an nack_sent pulse in the cycle after that belongs
  // to the old one.
  reg  [15:0] nack_timer_reg;
  reg         nack_want_reg;
  reg         nack_loaded_reg;
  wire        nack_fire = recovering_reg && !nack_created_reg && (nack_timer_reg == 16'd0);
  wire        nack_again = recovering_reg && !nack_created_reg && (nack_fire || tx_set_change);
  reg         nack_want_next;

  always @* begin
    if (!recovering_reg) begin
      nack_want_next = 1'b0;
    end else if (nack_created_reg || nack_again) begin
      nack_want_next = 1'b1;
    end else if (nack_sent && !nack_loaded_reg) begin
      nack_want_next = 1'b0;
    end else begin
      nack_want_next = nack_want_reg;
    end
  end

  always @(posedge clk) begin
    if (reset_copy[0]) begin
      nack_timer_reg  <= 16'd0;
      nack_want_reg   <= 1'b0;
      nack_loaded_reg <= 1'b0;
      nack_due        <= 1'b0;
      nack_pol        <= 1'b0;
      nack_seq        <= 7'd0;
    end else begin
      if (nack_created_reg || nack_again) begin
        nack_timer_reg <= nack_timeout_reg;
      end else if (recovering_reg) begin
        nack_timer_reg <= nack_timer_reg - 16'd1;
      end
      nack_want_reg   <= nack_want_next;
      nack_loaded_reg <= nack_created_reg && recovering_reg && nack_due;
      nack_due        <= nack_want_next && !(nack_created_reg && nack_due);
      if (nack_created_reg && recovering_reg) begin
        nack_pol <= nack_value_reg[7];
        nack_seq <= nack_value_reg[6:0];
      end
    end
  end

  // ACCEPTED ITEMS AND EVENTS
  wire        bc_clk;
  reg  [63:0] bc_reg;

  ysl_clock_gate #(
      .FLOPS(64)
  ) u_bc_gate (
      .clk    (clk),
      .en     (bc_accept),
      .test_en(cg_test_en),
      .gclk   (bc_clk)
  );

  always @(posedge bc_clk) begin
    bc_reg <= an_bc_msg;
  end

  assign rxb_data = bc_reg;

  always @(posedge clk) begin
    if (reset_copy[1]) begin
      jd_push       <= 1'b0;
      jd_accept     <= 1'b0;
      rxb_valid     <= 1'b0;
      fct_rx_valid  <= 1'b0;
      fct_rx_chan   <= 4'd0;
      fb_valid      <= 1'b0;
      fb_nack       <= 1'b0;
      fb_pol        <= 1'b0;
      fb_seq        <= 7'd0;
      lctl_rx_valid <= 1'b0;
      lctl_rx_type  <= 4'd0;
      lctl_rx_mask  <= 4'd0;
      jd_evt        <= {`YSL_EVT_RXCHK_W{1'b0}};
    end else begin
      jd_push       <= data_push;
      jd_accept     <= data_accept;
      rxb_valid     <= bc_accept;
      fct_rx_valid  <= fct_accept;
      fb_valid      <= fb_take;
      lctl_rx_valid <= lctl_take;
      jd_evt        <= evt | stage_evt;
      if (fct_accept) begin
        fct_rx_chan <= fct_chan;
      end
      if (fb_take) begin
        fb_nack <= fb_is_nack;
        fb_pol  <= fb_take_pol;
        fb_seq  <= fb_take_seq;
      end
      if (lctl_take) begin
        lctl_rx_type <= lctl_type;
        lctl_rx_mask <= lctl_mask;
      end
    end
  end

endmodule
