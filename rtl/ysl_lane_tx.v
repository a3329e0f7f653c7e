// Lane TX side on the lane TX clock: lane words, FILL and the PHY output register.
`include "ysl_defs.vh"
module ysl_lane_tx #(
    parameter [1:0] LANE_ID = 2'd0
) (
    input wire tx_lane_clk,
    input wire tx_lane_rst_n,
    input wire cg_test_en,

    // from the core domain, synchronized here
    input wire [2:0] tx_mode,
    input wire       tx_fresh,
    input wire       tx_gen,
    input wire       tx_echo,

    // TX FIFO read
    output wire                                    fifo_flush,
    output wire                                    fifo_rd_en,
    input  wire [                             1:0] fifo_avail,
    input  wire [2*(`YSL_WORD_W+`YSL_KFLAG_W)-1:0] fifo_data,
    input  wire                                    fifo_any,

    // status for the core domain
    output wire alive,
    output wire sent_enough,

    // PHY
    output wire [  `YSL_PHY_W-1:0] phy_tx_data,
    output wire [`YSL_PHY_K_W-1:0] phy_tx_k
);

  localparam ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W;

  localparam [3:0] SENT_TARGET = 4'd8;
  localparam FLAG_GEN = 1;  // INIT word byte 2, generation of this end
  localparam FLAG_ECHO = 2;  // INIT word byte 2, generation last received

  // RESET COPY
  // The PHY output flops take tx_lane_rst_n itself, so the PHY sees zero from
  // the first cycle of the reset.
  wire reset_copy;

  ysl_reset_copy #(
      .COPIES(1)
  ) u_reset_copy (
      .clk(tx_lane_clk),
      .d  (tx_lane_rst_n),
      .q  (reset_copy)
  );

  // MODE CROSSING
  // The mode is a few bits that change seldom. A new value is taken only
  // after two equal samples, so a value torn by the crossing is never used.
  wire [5:0] mode_sync;
  reg  [5:0] mode_sample_reg;
  reg  [2:0] mode_reg;
  reg        fresh_reg;
  reg        gen_reg;
  reg        echo_reg;
  reg        mode_changed_reg;
  reg        alive_reg;
  reg        run_prev_reg;

  ysl_sync #(
      .WIDTH(6)
  ) u_mode_sync (
      .clk  (tx_lane_clk),
      .rst_n(reset_copy),
      .d    ({tx_echo, tx_gen, tx_fresh, tx_mode}),
      .q    (mode_sync)
  );

  always @(posedge tx_lane_clk) begin
    if (!reset_copy) begin
      mode_sample_reg  <= 6'd0;
      mode_reg         <= `YSL_TXM_OFF;
      fresh_reg        <= 1'b0;
      gen_reg          <= 1'b0;
      echo_reg         <= 1'b0;
      mode_changed_reg <= 1'b0;
      alive_reg        <= 1'b0;
      run_prev_reg     <= 1'b0;
    end else begin
      mode_sample_reg <= mode_sync;
      if (mode_sync == mode_sample_reg) begin
        mode_reg  <= mode_sync[2:0];
        fresh_reg <= mode_sync[3];
        gen_reg   <= mode_sync[4];
        echo_reg  <= mode_sync[5];
      end
      mode_changed_reg <= (mode_sync == mode_sample_reg) && (mode_sync[2:0] != mode_reg);
      alive_reg        <= 1'b1;
      run_prev_reg     <= (mode_reg != `YSL_TXM_OFF) || fifo_any;
    end
  end

  // CLOCK GATE
  wire gclk;
  wire run;

  assign run = (mode_reg != `YSL_TXM_OFF) || fifo_any;

  ysl_clock_gate #(
      .FLOPS(77)
  ) u_gate (
      .clk    (tx_lane_clk),
      .en     (run || run_prev_reg || !tx_lane_rst_n || !reset_copy),
      .test_en(cg_test_en),
      .gclk   (gclk)
  );

  // FIFO CONTROL
  // INIT3 neither reads nor drains, so that words written just after the
  // core side enters ACTIVE wait for this side to follow. STANDBY sends what
  // is queued first, which is the marker that took the lane out of the set.
  assign fifo_flush = (mode_reg == `YSL_TXM_OFF) || (mode_reg == `YSL_TXM_INIT1) ||
      (mode_reg == `YSL_TXM_INIT2);
  assign fifo_rd_en = (mode_reg == `YSL_TXM_ACTIVE) || (mode_reg == `YSL_TXM_STANDBY);

  // LANE WORDS
  reg  [             7:0] lane_type;
  reg  [             7:0] lane_flags;
  wire [ `YSL_WORD_W-1:0] lane_word;
  wire [ `YSL_WORD_W-1:0] fill_word;
  wire [ `YSL_WORD_W-1:0] fifo_word  [0:1];
  wire [`YSL_KFLAG_W-1:0] fifo_k     [0:1];
  reg  [  `YSL_PHY_W-1:0] out_data;
  reg  [`YSL_PHY_K_W-1:0] out_k;

  always @(*) begin
    case (mode_reg)
      `YSL_TXM_INIT2: lane_type = `YSL_LW_INIT2;
      `YSL_TXM_INIT3: lane_type = `YSL_LW_INIT3;
      default:    lane_type = `YSL_LW_INIT1;
    endcase
  end

  always @(*) begin
    lane_flags                     = 8'd0;
    lane_flags[`YSL_LW_FLAG_FRESH] = fresh_reg;
    lane_flags[FLAG_GEN]           = gen_reg;
    lane_flags[FLAG_ECHO]          = echo_reg;
  end

  assign lane_word = {6'd0, LANE_ID, lane_flags, lane_type, `YSL_KS_LANE};
  assign fill_word = {
    6'd0, LANE_ID, 8'd0, (mode_reg == `YSL_TXM_STANDBY) ? `YSL_LW_STANDBY : `YSL_LW_FILL, `YSL_KS_LANE
  };
  assign fifo_word[0] = fifo_data[0+:`YSL_WORD_W];
  assign fifo_k[0] = fifo_data[`YSL_WORD_W+:`YSL_KFLAG_W];
  assign fifo_word[1] = fifo_data[ENTRY_W+:`YSL_WORD_W];
  assign fifo_k[1] = fifo_data[ENTRY_W+`YSL_WORD_W+:`YSL_KFLAG_W];

  always @(*) begin
    case (mode_reg)
      `YSL_TXM_OFF: begin
        out_data = {`YSL_PHY_W{1'b0}};
        out_k    = {`YSL_PHY_K_W{1'b0}};
      end
      `YSL_TXM_ACTIVE, `YSL_TXM_STANDBY: begin
        out_data = {
          (fifo_avail == 2'd2) ? fifo_word[1] : fill_word,
          (fifo_avail != 2'd0) ? fifo_word[0] : fill_word
        };
        out_k = {
          (fifo_avail == 2'd2) ? fifo_k[1] : `YSL_K_CTRL,
          (fifo_avail != 2'd0) ? fifo_k[0] : `YSL_K_CTRL
        };
      end
      default: begin
        out_data = {lane_word, lane_word};
        out_k    = {`YSL_K_CTRL, `YSL_K_CTRL};
      end
    endcase
  end

  // OUTPUT AND SENT COUNT
  // INIT3 and STANDBY words count only while the FIFO is empty, which also
  // proves that words of an earlier ACTIVE period have drained.
  reg [`YSL_PHY_W-1:0] phy_data_reg;
  reg [`YSL_PHY_K_W-1:0] phy_k_reg;
  reg [3:0] sent_count_reg;
  reg sent_enough_reg;
  wire counting;

  assign counting = ((mode_reg == `YSL_TXM_INIT3) || (mode_reg == `YSL_TXM_STANDBY)) && !fifo_any;

  always @(posedge gclk) begin
    if (!tx_lane_rst_n) begin
      phy_data_reg <= {`YSL_PHY_W{1'b0}};
      phy_k_reg    <= {`YSL_PHY_K_W{1'b0}};
    end else begin
      phy_data_reg <= out_data;
      phy_k_reg    <= out_k;
    end
  end

  always @(posedge gclk) begin
    if (!reset_copy || mode_changed_reg) begin
      sent_count_reg  <= 4'd0;
      sent_enough_reg <= 1'b0;
    end else if (counting && (sent_count_reg != SENT_TARGET)) begin
      sent_count_reg  <= sent_count_reg + 4'd2;
      sent_enough_reg <= (sent_count_reg + 4'd2 == SENT_TARGET);
    end
  end

  assign alive       = alive_reg;
  assign sent_enough = sent_enough_reg;
  assign phy_tx_data = phy_data_reg;
  assign phy_tx_k    = phy_k_reg;

endmodule
