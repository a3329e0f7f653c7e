// Formal wrapper of the bond receiver on two skewed lanes.
`include "ysl_defs.vh"
module ysl_bond_formal #(
    parameter SKEW = 2,  // largest lane delay, in cycles of two words
    parameter DEPTH = 16  // words each lane FIFO holds, a power of two
) (
    input wire clk
);

  localparam KEY_W = 4;
  localparam TOKEN_W = KEY_W + 1;  // marker flag and key or marker count
  localparam [`YSL_LANE_MASK_W-1:0] PAIR = 4'b0011;
  localparam PTR_W = $clog2(DEPTH);

  // CLOCK AND RESET
  // The receiver resets through registered copies one cycle behind rst_n,
  // so rst_n is held for two cycles and the checks start when it rises.
  logic [1:0] start_reg = 2'd0;

  always @(posedge clk) begin
    if (start_reg != 2'd2) start_reg <= start_reg + 2'd1;
  end

  wire rst_n = (start_reg == 2'd2);

  // FREE CHOICES
  // Sampled once per cycle, so each choice holds for a whole cycle
  (* anyseq *) logic [1:0] free_bits;
  logic send;
  logic send_mark;

  always @(posedge clk) {send, send_mark} <= free_bits;

  // The lanes are ACTIVE from reset, and the first word leaves two cycles
  // later, after the receiver has registered their state.
  logic [1:0] warm_reg;

  always @(posedge clk) begin
    if (!rst_n) warm_reg <= 2'd0;
    else if (warm_reg != 2'd2) warm_reg <= warm_reg + 2'd1;
  end

  wire sending = send && (warm_reg == 2'd2);

  // Lane delays, chosen by the solver: uninitialized registers that never load
  logic [3:0] delay[0:1];

  always @(posedge clk) begin
    delay[0] <= delay[0];
    delay[1] <= delay[1];
  end

  always @* assume (delay[0] <= SKEW && delay[1] <= SKEW);

  // TRANSMITTER
  // Lane 0 alone until the switch marker, which goes on both lanes, then
  // two words a lane per beat with marker beats anywhere.
  logic              two_lanes_reg;
  logic [ KEY_W-1:0] key_reg;
  logic [ KEY_W-1:0] count_reg;
  logic [       2:0] put_num  [0:1];
  logic [TOKEN_W-1:0] put_token[0:1][0:3];

  always @* begin
    for (int lane = 0; lane < 2; lane++) begin
      put_num[lane] = 3'd0;
      for (int slot = 0; slot < 4; slot++) put_token[lane][slot] = '0;
    end
    if (rst_n && sending) begin
      if (send_mark) begin
        for (int lane = 0; lane < 2; lane++) begin
          put_num[lane]      = 3'd1;
          put_token[lane][0] = {1'b1, count_reg};
        end
      end else if (!two_lanes_reg) begin
        put_num[0] = 3'd4;
        for (int slot = 0; slot < 4; slot++) put_token[0][slot] = {1'b0, KEY_W'(key_reg + slot)};
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          put_num[lane] = 3'd2;
          for (int slot = 0; slot < 2; slot++) begin
            put_token[lane][slot] = {1'b0, KEY_W'(key_reg + 2 * lane + slot)};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      two_lanes_reg <= 1'b0;
      key_reg       <= '0;
      count_reg     <= '0;
    end else if (sending && send_mark) begin
      two_lanes_reg <= 1'b1;
      count_reg     <= count_reg + 1'b1;
    end else if (sending) begin
      key_reg <= key_reg + 3'd4;
    end
  end

  // LINE
  // Each lane is a delay line of SKEW stages ahead of its FIFO, tapped at
  // the lane's delay.
  logic [        2:0] line_num  [0:1][0:SKEW];
  logic [TOKEN_W-1:0] line_token[0:1][0:SKEW][0:3];

  always @* begin
    for (int lane = 0; lane < 2; lane++) begin
      line_num[lane][0] = put_num[lane];
      for (int slot = 0; slot < 4; slot++) line_token[lane][0][slot] = put_token[lane][slot];
    end
  end

  for (genvar stage = 1; stage <= SKEW; stage++) begin : g_stage
    always @(posedge clk) begin
      for (int lane = 0; lane < 2; lane++) begin
        line_num[lane][stage] <= rst_n ? line_num[lane][stage-1] : 3'd0;
        for (int slot = 0; slot < 4; slot++) line_token[lane][stage][slot] <= line_token[lane][stage-1][slot];
      end
    end
  end

  // LANE FIFOS
  logic [TOKEN_W-1:0] fifo     [0:1][0:DEPTH-1];
  logic [  PTR_W-1:0] rd_ptr   [0:1];
  logic [    PTR_W:0] count    [0:1];
  logic [        2:0] arrive   [0:1];
  logic [        2:0] avail    [0:1];
  logic [        2:0] pop      [0:1];
  logic [`YSL_NUM_LANES*3-1:0] ln_rx_avail;
  logic [`YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_rx_data;
  logic [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k;
  logic [`YSL_NUM_LANES*3-1:0] ln_rx_pop;
  logic [TOKEN_W-1:0] token;

  always @* begin
    ln_rx_avail = '0;
    ln_rx_data  = '0;
    ln_rx_k     = '0;
    for (int lane = 0; lane < 2; lane++) begin
      arrive[lane] = line_num[lane][delay[lane]];
      avail[lane]  = (count[lane] > 4) ? 3'd4 : count[lane][2:0];
      pop[lane]    = ln_rx_pop[lane*3+:3];
      ln_rx_avail[lane*3+:3] = avail[lane];
      for (int slot = 0; slot < 4; slot++) begin
        token = fifo[lane][PTR_W'(rd_ptr[lane] + slot)];
        if (token[KEY_W]) begin
          ln_rx_data[lane*`YSL_BEAT_W+slot*32+:32] = {
            ~{`YSL_MARK_TAG, PAIR}, 4'd0, token[KEY_W-1:0], `YSL_MARK_TAG, PAIR, `YSL_KS_MARK
          };
          ln_rx_k[lane*`YSL_BEAT_K_W+slot*4+:4] = `YSL_K_CTRL;
        end else begin
          ln_rx_data[lane*`YSL_BEAT_W+slot*32+:32] = {20'd0, token[KEY_W-1:0], 8'h5A};
          ln_rx_k[lane*`YSL_BEAT_K_W+slot*4+:4] = `YSL_K_DATA;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!rst_n) begin
        rd_ptr[lane] <= '0;
        count[lane]  <= '0;
        for (int entry = 0; entry < DEPTH; entry++) fifo[lane][entry] <= '0;
      end else begin
        for (int slot = 0; slot < 4; slot++) begin
          if (slot < arrive[lane]) begin
            fifo[lane][PTR_W'(rd_ptr[lane] + count[lane] + slot)] <=
                line_token[lane][delay[lane]][slot];
          end
        end
        rd_ptr[lane] <= PTR_W'(rd_ptr[lane] + pop[lane]);
        count[lane]  <= count[lane] + arrive[lane] - pop[lane];
      end
    end
  end

  // DUT
  logic                       rx_beat_valid;
  logic [    `YSL_BEAT_W-1:0] rx_beat_data;
  logic [  `YSL_BEAT_K_W-1:0] rx_beat_k;
  logic [`YSL_BEAT_WORDS-1:0] rx_beat_err;
  logic                       rx_break;
  logic                       mark_error;
  logic [`YSL_LANE_MASK_W-1:0] rx_set;

  ysl_bond_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (1'b1),
      .link_reset   (1'b0),
      .lane_active  (PAIR),
      .first_set    (4'b0001),
      .rx_set       (rx_set),
      .ln_rx_avail  (ln_rx_avail),
      .ln_rx_data   (ln_rx_data),
      .ln_rx_k      (ln_rx_k),
      .ln_rx_err    ('0),
      .ln_rx_pop    (ln_rx_pop),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat_data (rx_beat_data),
      .rx_beat_k    (rx_beat_k),
      .rx_beat_err  (rx_beat_err),
      .rx_break     (rx_break),
      .mark_error   (mark_error)
  );

  // KEY CHAIN
  // The same chain as the order checker: every ordered word carries the
  // next key, starting from key 0 after reset.
  logic [KEY_W-1:0] expect_reg;
  logic [KEY_W-1:0] expect_next;
  logic             keys_ok;
  logic [     31:0] word;
  logic [      3:0] k;

  always @* begin
    expect_next = expect_reg;
    keys_ok     = 1'b1;
    for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
      word = rx_beat_data[slot*32+:32];
      k    = rx_beat_k[slot*4+:4];
      if (rx_beat_valid && !(k == `YSL_K_CTRL && word == `YSL_WORD_NULL)) begin
        if (word[8+:KEY_W] != expect_next) keys_ok = 1'b0;
        expect_next = word[8+:KEY_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) expect_reg <= '0;
    else expect_reg <= expect_next;
  end

  // PROPERTIES
  // BOND_FORMAL_ORDER or BOND_FORMAL_BREAK keeps one property for a proof
  // task of its own. Without either every property is checked.
  always @* begin
    if (rst_n) begin
`ifndef BOND_FORMAL_BREAK
      order_kept : assert (keys_ok);
`endif
`ifndef BOND_FORMAL_ORDER
      break_has_cause : assert (!rx_break && !mark_error);
`endif
`ifndef BOND_FORMAL_ONE
      fifo_room_0 : assert (count[0] + arrive[0] <= DEPTH);
      fifo_room_1 : assert (count[1] + arrive[1] <= DEPTH);
      pop_in_lanes : assert (ln_rx_pop[3*`YSL_NUM_LANES-1:6] == '0);
`endif
    end
  end

  // A skewed switch to two lanes and a marker beat on them are reached
  always @* begin
    if (rst_n) begin
      switched_skewed : cover (rx_set == PAIR && delay[1] == SKEW && delay[0] == 0);
      delivered_after_mark : cover (rx_set == PAIR && count_reg == 2 && expect_reg == 8);
    end
  end

endmodule
