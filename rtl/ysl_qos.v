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

  // LINK RESET COPY
  // Every module takes its own copy one flop after mgmt, so all copies agree in every cycle.
  // The keep attribute stops synthesis from merging the identical copies into one net.
  reg link_reset_reg;
  reg link_reset_credit_reg;
  reg link_reset_compare_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) link_reset_reg <= 1'b0;
    else link_reset_reg <= link_reset;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) link_reset_credit_reg <= 1'b0;
    else link_reset_credit_reg <= link_reset;
  end

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) link_reset_compare_reg <= 1'b0;
    else link_reset_compare_reg <= link_reset;
  end

  localparam NUM_CH = `YSL_NUM_CH;
  localparam CREDIT_W = 18;  // holds plus and minus 65,535
  localparam KEY_W = 1 + 4 + CREDIT_W;
  localparam SETTLE_CYCLES = 2'd3;  // take to a decision on fresh credits
  localparam [CREDIT_W-1:0] FRAME_UNITS = 18'd64;

  integer              c;
  integer              d;

  // SLOT TIMER
  reg     [      15:0] slot_count_reg;
  reg     [       5:0] slot_reg;
  reg     [NUM_CH-1:0] allowed_reg;  // schedule bits of the current slot
  wire                 slot_end = (slot_count_reg + 16'd1 >= cfg_slot_len);
  wire    [       5:0] slot_next = slot_end ? slot_reg + 6'd1 : slot_reg;
  reg     [NUM_CH-1:0] allowed_next;
  reg     [      63:0] sched_row;

  always @(*) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      sched_row       = cfg_sched[c*64+:64];
      allowed_next[c] = sched_row[slot_next];
    end
  end

  // The schedule bits are reloaded every cycle, so a register write takes effect in the current slot
  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      slot_count_reg <= 16'd0;
      slot_reg       <= 6'd0;
      allowed_reg    <= {NUM_CH{1'b0}};
    end else begin
      slot_count_reg <= slot_end ? 16'd0 : slot_count_reg + 16'd1;
      slot_reg       <= slot_next;
      allowed_reg    <= allowed_next;
    end
  end

  assign slot_now = slot_reg;

  // TAKE REGISTER
  reg       take_reg;
  reg [2:0] take_chan_reg;
  reg [2:0] last_chan_reg;  // round-robin origin

  always @(posedge clk) begin
    if (!rst_n || link_reset_reg) begin
      take_reg      <= 1'b0;
      take_chan_reg <= 3'd0;
      last_chan_reg <= 3'd7;
    end else begin
      take_reg <= grant_take;
      if (grant_take) begin
        take_chan_reg <= grant_chan;
        last_chan_reg <= grant_chan;
      end
    end
  end

  // RESERVATION CREDIT
  wire                       credit_en = take_reg | !rst_n | link_reset_credit_reg;
  wire                       credit_gclk;
  reg signed  [CREDIT_W-1:0] credit_reg                                 [0:NUM_CH-1];
  reg signed  [CREDIT_W-1:0] credit_sum                                 [0:NUM_CH-1];
  wire signed [CREDIT_W-1:0] limit_pos = {2'b00, cfg_credit_limit};
  wire signed [CREDIT_W-1:0] limit_neg = -limit_pos;

  ysl_clock_gate #(
      .FLOPS(NUM_CH * CREDIT_W)
  ) u_credit_gate (
      .clk    (clk),
      .en     (credit_en),
      .test_en(cg_test_en),
      .gclk   (credit_gclk)
  );

  always @(*) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      credit_sum[c] = credit_reg[c] + {{(CREDIT_W - 7) {1'b0}}, cfg_resv[c*7+:7]}
                    - ((take_chan_reg == c[2:0]) ? FRAME_UNITS : {CREDIT_W{1'b0}});
    end
  end

  always @(posedge credit_gclk) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!rst_n || link_reset_credit_reg) credit_reg[c] <= {CREDIT_W{1'b0}};
      else if (take_reg) begin
        if (credit_sum[c] > limit_pos) credit_reg[c] <= limit_pos;
        else if (credit_sum[c] < limit_neg) credit_reg[c] <= limit_neg;
        else credit_reg[c] <= credit_sum[c];
      end
    end
  end

  // PAIRWISE COMPARE
  // Stage one compares every pair of keys, stage two picks the channel that beats or ties
  // ahead of every other eligible one, which keeps each stage to one 23-bit compare.
  reg [KEY_W-1:0] key[0:NUM_CH-1];
  wire [NUM_CH-1:0] eligible = tx_ready & allowed_reg;
  reg [NUM_CH-1:0] eligible_reg;
  reg [NUM_CH*NUM_CH-1:0] beats_reg;  // [i*NUM_CH+j]: key i above key j
  reg [NUM_CH*NUM_CH-1:0] ties_reg;
  reg [1:0] settle_reg;
  reg grant_reg;
  reg [2:0] grant_chan_reg;
  wire compare_en = (|eligible) | (|eligible_reg) | grant_reg | !rst_n | link_reset_compare_reg;
  wire compare_gclk;

  always @(*) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      // Offset binary turns the signed credit into an unsigned compare
      key[c] = {
        ~credit_reg[c][CREDIT_W-1],
        cfg_prio[c*4+:4],
        ~credit_reg[c][CREDIT_W-1],
        credit_reg[c][CREDIT_W-2:0]
      };
    end
  end

  ysl_clock_gate #(
      .FLOPS(NUM_CH + NUM_CH * NUM_CH + NUM_CH * (NUM_CH - 1) + 1 + 3 + 2)
  ) u_compare_gate (
      .clk    (clk),
      .en     (compare_en),
      .test_en(cg_test_en),
      .gclk   (compare_gclk)
  );

  always @(posedge compare_gclk) begin
    if (!rst_n || link_reset_compare_reg) begin
      eligible_reg <= {NUM_CH{1'b0}};
      beats_reg    <= {NUM_CH * NUM_CH{1'b0}};
      ties_reg     <= {NUM_CH * NUM_CH{1'b0}};
    end else begin
      eligible_reg <= eligible;
      for (c = 0; c < NUM_CH; c = c + 1) begin
        for (d = 0; d < NUM_CH; d = d + 1) begin
          beats_reg[c*NUM_CH+d] <= (key[c] > key[d]);
          ties_reg[c*NUM_CH+d]  <= (key[c] == key[d]);
        end
      end
    end
  end

  // WINNER
  reg [NUM_CH-1:0] wins;
  reg [       2:0] winner;
  reg              winner_found;
  reg [       2:0] rank_c;
  reg [       2:0] rank_d;

  // Round-robin rank: distance after the last sender, so the next channel ranks 0
  always @(*) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      wins[c] = eligible_reg[c];
      rank_c  = c[2:0] - last_chan_reg - 3'd1;
      for (d = 0; d < NUM_CH; d = d + 1) begin
        rank_d = d[2:0] - last_chan_reg - 3'd1;
        if (d != c && eligible_reg[d]) begin
          if (!(beats_reg[c*NUM_CH+d] || (ties_reg[c*NUM_CH+d] && rank_c < rank_d))) wins[c] = 1'b0;
        end
      end
    end
    winner       = 3'd0;
    winner_found = 1'b0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (wins[c]) begin
        winner       = c[2:0];
        winner_found = 1'b1;
      end
    end
  end

  // GRANT
  // Keeping the gate open while a grant is held lets it fall once nothing is eligible, so no
  // stale decision waits for the next channel to become ready.
  always @(posedge compare_gclk) begin
    if (!rst_n || link_reset_compare_reg) begin
      grant_reg      <= 1'b0;
      grant_chan_reg <= 3'd0;
      settle_reg     <= 2'd0;
    end else begin
      if (grant_take) settle_reg <= SETTLE_CYCLES;
      else if (settle_reg != 2'd0) settle_reg <= settle_reg - 2'd1;
      grant_reg      <= winner_found && !grant_take && (settle_reg == 2'd0);
      grant_chan_reg <= winner;
    end
  end

  // Checked again in the cycle of use against the schedule registers themselves, because
  // allowed_reg is one cycle behind a schedule write.
  wire [63:0] grant_row = cfg_sched[grant_chan_reg*64+:64];

  assign grant_valid = grant_reg && tx_ready[grant_chan_reg] && grant_row[slot_reg];
  assign grant_chan  = grant_chan_reg;

endmodule
