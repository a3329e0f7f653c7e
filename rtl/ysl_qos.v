// Data-frame channel choice by priority, reservation credit and schedule.
`include "ysl_defs.vh"
module ysl_qos (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // config
    input wire [ `YSL_NUM_CH*4-1:0] cfg_prio,
    input wire [ `YSL_NUM_CH*7-1:0] cfg_resv,
    input wire [`YSL_NUM_CH*64-1:0] cfg_sched,
    input wire [              15:0] cfg_credit_limit,
    input wire [              15:0] cfg_slot_len,

    // channel state
    input wire [`YSL_NUM_CH-1:0] tx_ready,

    // decision
    output wire       grant_valid,
    output wire [2:0] grant_chan,
    input  wire       grant_take,
    output wire [5:0] slot_now
);

  localparam NUM_CH = `YSL_NUM_CH;
  localparam NUM_SLOTS = 64;
  localparam CREDIT_W = 18;  // holds plus and minus 65,535
  localparam HALF_W = 9;  // credit arithmetic is split at bit 9
  localparam PAIRS = NUM_CH * (NUM_CH - 1) / 2;

  // Reset copy groups: slot counter, slot one-hot, grant state, credits of 0-2, 3-5, 6-7
  localparam RESET_GROUPS = 6;
  localparam G_SLOT = 0;
  localparam G_ONEHOT = 1;
  localparam G_GRANT = 2;
  localparam G_CREDIT = 3;

  integer c;
  integer d;

  // RESET COPIES
  wire [RESET_GROUPS-1:0] rst_copy_n;
  wire [RESET_GROUPS-1:0] link_copy;

  ysl_reset_copy #(
      .COPIES(RESET_GROUPS)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy_n)
  );

  ysl_reset_copy #(
      .COPIES(RESET_GROUPS)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire [RESET_GROUPS-1:0] clear = ~rst_copy_n | link_copy;
  wire clear_any = |clear;

  // CONFIG COPIES
  // Each copy loads only when its register differs, and in every reset cycle so that it
  // leaves reset known.
  reg [NUM_CH*4-1:0] prio_reg;
  reg [NUM_CH*7-1:0] resv_reg;
  reg [15:0] limit_reg;
  reg [15:0] slot_len_reg;
  reg [NUM_CH*64-1:0] sched_reg;

  wire cfg_load = (cfg_prio != prio_reg) || (cfg_resv != resv_reg) ||
      (cfg_credit_limit != limit_reg) || (cfg_slot_len != slot_len_reg) || clear[G_GRANT];
  wire sched_load = (cfg_sched != sched_reg) || clear[G_GRANT];
  wire cfg_clk;
  wire sched_clk;

  ysl_clock_gate #(
      .FLOPS(NUM_CH * 4 + NUM_CH * 7 + 16 + 16)
  ) u_cfg_gate (
      .clk    (clk),
      .en     (cfg_load),
      .test_en(cg_test_en),
      .gclk   (cfg_clk)
  );

  always @(posedge cfg_clk) begin
    prio_reg     <= cfg_prio;
    resv_reg     <= cfg_resv;
    limit_reg    <= cfg_credit_limit;
    slot_len_reg <= cfg_slot_len;
  end

  ysl_clock_gate #(
      .FLOPS(NUM_CH * 64)
  ) u_sched_gate (
      .clk    (clk),
      .en     (sched_load),
      .test_en(cg_test_en),
      .gclk   (sched_clk)
  );

  always @(posedge sched_clk) begin
    sched_reg <= cfg_sched;
  end

  // SLOT TIMER
  // The count runs from SLOT_LEN down to 1, and a length of 0 acts as 1.
  reg  [         15:0] slot_count_reg;
  reg  [          5:0] slot_reg;
  reg  [NUM_SLOTS-1:0] slot_onehot_reg;
  wire                 slot_end = (slot_count_reg[15:1] == 15'd0) && !clear[G_SLOT];

  always @(posedge clk) begin
    if (clear[G_SLOT]) begin
      slot_count_reg <= slot_len_reg;
      slot_reg       <= 6'd0;
    end else if (slot_end) begin
      slot_count_reg <= slot_len_reg;
      slot_reg       <= slot_reg + 6'd1;
    end else begin
      slot_count_reg <= slot_count_reg - 16'd1;
    end
  end

  always @(posedge clk) begin
    if (clear[G_ONEHOT]) begin
      slot_onehot_reg <= {{(NUM_SLOTS - 1) {1'b0}}, 1'b1};
    end else if (slot_end) begin
      slot_onehot_reg <= {slot_onehot_reg[NUM_SLOTS-2:0], slot_onehot_reg[NUM_SLOTS-1]};
    end
  end

  assign slot_now = slot_reg;

  // SCHEDULE BITS
  // The bits of the current slot and the one after it are read a cycle ahead through the
  // slot one-hot, so the grant check is a 2:1 choice instead of a 512-input mux. Every
  // reset cycle reads slots 0 and 1, which holds because every reset lasts two cycles or more.
  reg [NUM_CH-1:0] sched_at[0:2];  // slots s, s + 1 and s + 2
  reg [NUM_CH-1:0] bits_now_reg;
  reg [NUM_CH-1:0] bits_after_reg;
  integer slot;

  always @* begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      sched_at[0][c] = 1'b0;
      sched_at[1][c] = 1'b0;
      sched_at[2][c] = 1'b0;
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        sched_at[0][c] = sched_at[0][c] | (slot_onehot_reg[slot] & sched_reg[c*64+slot]);
        sched_at[1][c] = sched_at[1][c] |
            (slot_onehot_reg[slot] & sched_reg[c*64+(slot+1)%NUM_SLOTS]);
        sched_at[2][c] = sched_at[2][c] |
            (slot_onehot_reg[slot] & sched_reg[c*64+(slot+2)%NUM_SLOTS]);
      end
    end
  end

  always @(posedge clk) begin
    bits_now_reg   <= slot_end ? sched_at[1] : sched_at[0];
    bits_after_reg <= slot_end ? sched_at[2] : sched_at[1];
  end

  // Schedule bits of the slot of the next cycle
  wire [  NUM_CH-1:0] allowed_next = slot_end ? bits_after_reg : bits_now_reg;

  // TAKE
  // A take in cycle t is for the grant of cycle t-1, whose channel is kept a cycle longer.
  reg                 take_reg;
  reg  [  NUM_CH-1:0] grant_onehot_reg;
  reg  [  NUM_CH-1:0] taken_onehot_reg;  // grant of the cycle before
  reg  [         2:0] taken_chan_reg;
  reg  [         2:0] last_chan_reg;  // round-robin origin

  // RESERVATION CREDIT
  // A take loads the values worked out ahead for every channel as sender or not.
  reg  [CREDIT_W-1:0] credit_reg                                              [0:NUM_CH-1];
  reg  [CREDIT_W-1:0] next_other_reg                                          [0:NUM_CH-1];
  reg  [CREDIT_W-1:0] next_send_reg                                           [0:NUM_CH-1];
  wire                credit_clk;

  ysl_clock_gate #(
      .FLOPS(NUM_CH * CREDIT_W)
  ) u_credit_gate (
      .clk    (clk),
      .en     (grant_take || (|clear[RESET_GROUPS-1:G_CREDIT])),
      .test_en(cg_test_en),
      .gclk   (credit_clk)
  );

  always @(posedge credit_clk) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (clear[G_CREDIT+c/3]) begin
        credit_reg[c] <= {CREDIT_W{1'b0}};
      end else begin
        credit_reg[c] <= taken_onehot_reg[c] ? next_send_reg[c] : next_other_reg[c];
      end
    end
  end

  // CREDIT LOOKAHEAD
  // Two stages after any change of the credits, reservations or limit, with each add and
  // compare split at bit 9 to stay within the cycle. A take needs them settled, and the
  // next take comes four cycles or more after the last.
  reg [1:0] refresh_reg;
  wire kick = grant_take || cfg_load || clear_any;

  always @(posedge clk) begin
    if (clear[G_GRANT]) begin
      refresh_reg <= 2'b11;
    end else begin
      refresh_reg <= {refresh_reg[0], kick};
    end
  end

  function automatic [CREDIT_W-1:0] add_small(input [CREDIT_W-1:0] value, input [HALF_W-1:0] delta,
                                              input negative);
    reg [HALF_W:0] low;
    reg [CREDIT_W-HALF_W-1:0] high;
    begin
      low  = {1'b0, value[HALF_W-1:0]} + {1'b0, delta};
      high = value[CREDIT_W-1:HALF_W];
      if (low[HALF_W] && !negative) high = high + 1'b1;
      else if (!low[HALF_W] && negative) high = high - 1'b1;
      add_small = {high, low[HALF_W-1:0]};
    end
  endfunction

  // a < b for two's complement values, with the magnitude compare split at bit 9
  function automatic less_than(input [CREDIT_W-1:0] a, input [CREDIT_W-1:0] b);
    reg high_less;
    reg high_equal;
    reg low_less;
    begin
      high_less  = a[CREDIT_W-2:HALF_W] < b[CREDIT_W-2:HALF_W];
      high_equal = a[CREDIT_W-2:HALF_W] == b[CREDIT_W-2:HALF_W];
      low_less   = a[HALF_W-1:0] < b[HALF_W-1:0];
      if (a[CREDIT_W-1] != b[CREDIT_W-1]) less_than = a[CREDIT_W-1];
      else less_than = high_less || (high_equal && low_less);
    end
  endfunction

  function automatic [CREDIT_W-1:0] clamp(input [CREDIT_W-1:0] value, input [CREDIT_W-1:0] upper,
                                          input [CREDIT_W-1:0] lower);
    begin
      if (less_than(upper, value)) clamp = upper;
      else if (less_than(value, lower)) clamp = lower;
      else clamp = value;
    end
  endfunction

  wire [CREDIT_W-1:0] limit_pos = {2'b00, limit_reg};
  reg  [CREDIT_W-1:0] limit_neg_reg;
  reg  [CREDIT_W-1:0] sum_reg                        [0:NUM_CH-1];  // credit plus reservation
  wire                ahead1_clk;
  wire                ahead2_clk;

  ysl_clock_gate #(
      .FLOPS(NUM_CH * CREDIT_W + CREDIT_W)
  ) u_ahead1_gate (
      .clk    (clk),
      .en     (refresh_reg[0]),
      .test_en(cg_test_en),
      .gclk   (ahead1_clk)
  );

  always @(posedge ahead1_clk) begin
    limit_neg_reg <= add_small(~limit_pos, 9'd1, 1'b0);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      sum_reg[c] <= add_small(credit_reg[c], {2'b00, resv_reg[c*7+:7]}, 1'b0);
    end
  end

  ysl_clock_gate #(
      .FLOPS(2 * NUM_CH * CREDIT_W)
  ) u_ahead2_gate (
      .clk    (clk),
      .en     (refresh_reg[1]),
      .test_en(cg_test_en),
      .gclk   (ahead2_clk)
  );

  always @(posedge ahead2_clk) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      next_other_reg[c] <= clamp(sum_reg[c], limit_pos, limit_neg_reg);
      next_send_reg[c]  <= clamp(add_small(sum_reg[c], 9'h1C0, 1'b1), limit_pos, limit_neg_reg);
    end
  end

  // PAIRWISE COMPARE
  // For every pair c < d, whether c goes before d: credit not below zero, priority, credit,
  // then round robin. The opposite order is the complement, because ranks never tie.
  reg [NUM_CH-1:0] eligible_reg;
  reg [ PAIRS-1:0] before_reg;
  reg [ PAIRS-1:0] before_next;
  reg [       4:0] head_c;
  reg [       4:0] head_d;
  reg [       2:0] rank_c;
  reg [       2:0] rank_d;
  reg              high_gt;
  reg              high_eq;
  reg              low_gt;
  reg              low_eq;

  function automatic integer pair_index(input integer first, input integer second);
    pair_index = first * (2 * NUM_CH - first - 1) / 2 + second - first - 1;
  endfunction

  wire [NUM_CH-1:0] eligible = tx_ready & allowed_next;

  always @* begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (d = c + 1; d < NUM_CH; d = d + 1) begin
        head_c = {~credit_reg[c][CREDIT_W-1], prio_reg[c*4+:4]};
        head_d = {~credit_reg[d][CREDIT_W-1], prio_reg[d*4+:4]};
        high_gt = credit_reg[c][CREDIT_W-2:HALF_W] > credit_reg[d][CREDIT_W-2:HALF_W];
        high_eq = credit_reg[c][CREDIT_W-2:HALF_W] == credit_reg[d][CREDIT_W-2:HALF_W];
        low_gt = credit_reg[c][HALF_W-1:0] > credit_reg[d][HALF_W-1:0];
        low_eq = credit_reg[c][HALF_W-1:0] == credit_reg[d][HALF_W-1:0];
        rank_c = c[2:0] - last_chan_reg - 3'd1;
        rank_d = d[2:0] - last_chan_reg - 3'd1;
        before_next[pair_index(c, d)] = (head_c > head_d) ||
            ((head_c == head_d) &&
             (high_gt || (high_eq && (low_gt || (low_eq && rank_c < rank_d)))));
      end
    end
  end

  wire compare_clk;

  ysl_clock_gate #(
      .FLOPS(NUM_CH + PAIRS)
  ) u_compare_gate (
      .clk    (clk),
      .en     ((|eligible) || (|eligible_reg) || clear[G_GRANT]),
      .test_en(cg_test_en),
      .gclk   (compare_clk)
  );

  always @(posedge compare_clk) begin
    if (clear[G_GRANT]) begin
      eligible_reg <= {NUM_CH{1'b0}};
    end else begin
      eligible_reg <= eligible;
    end
    before_reg <= before_next;
  end

  // WINNER
  reg [NUM_CH-1:0] wins;
  reg [       2:0] winner;

  always @* begin
    wins = eligible_reg;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (d = c + 1; d < NUM_CH; d = d + 1) begin
        if (eligible_reg[d] && !before_reg[pair_index(c, d)]) wins[c] = 1'b0;
        if (eligible_reg[c] && before_reg[pair_index(c, d)]) wins[d] = 1'b0;
      end
    end
    winner = 3'd0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (wins[c]) winner = c[2:0];
    end
  end

  // GRANT
  // tx_ready of this cycle is checked at the last gate, and no grant is offered in the two
  // cycles after a take, while the credits and tx_ready catch up with it.
  reg grant_reg;
  reg [2:0] grant_chan_reg;

  wire grant_next = (|(wins & tx_ready & allowed_next)) && !grant_take && !take_reg;

  always @(posedge clk) begin
    if (clear[G_GRANT]) begin
      grant_reg        <= 1'b0;
      grant_chan_reg   <= 3'd0;
      grant_onehot_reg <= {NUM_CH{1'b0}};
      taken_onehot_reg <= {NUM_CH{1'b0}};
      taken_chan_reg   <= 3'd0;
      take_reg         <= 1'b0;
      last_chan_reg    <= 3'd7;
    end else begin
      grant_reg        <= grant_next;
      grant_chan_reg   <= winner;
      grant_onehot_reg <= wins;
      taken_onehot_reg <= grant_onehot_reg;
      taken_chan_reg   <= grant_chan_reg;
      take_reg         <= grant_take;
      if (grant_take) begin
        last_chan_reg <= taken_chan_reg;
      end
    end
  end

  assign grant_valid = grant_reg;
  assign grant_chan  = grant_chan_reg;

endmodule
