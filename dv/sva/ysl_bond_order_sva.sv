// Word order and break checks of the bond receiver, for traffic whose words carry a running key.
`include "ysl_defs.vh"
module ysl_bond_order_sva #(
    parameter KEY_W = 24,  // key in bits [8 +: KEY_W] of every ordered word
    parameter START_KEY_KNOWN = 0,  // the first ordered word after reset must carry key 0
    parameter [15:0] CONTROL_TAG = 16'hFFEE  // bits [31:16] of a lane-set control word
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       link_reset,
    input logic [ `YSL_NUM_LANES-1:0] lane_active,
    input logic [`YSL_LANE_MASK_W-1:0] rx_set,
    input logic                       rx_beat_valid,
    input logic [    `YSL_BEAT_W-1:0] rx_beat_data,
    input logic [  `YSL_BEAT_K_W-1:0] rx_beat_k,
    input logic                       rx_break,
    input logic                       mark_error,
    input logic                       marker_damage  // lane markers are being damaged on the line
);

  // KEY CHAIN
  // Every word that is neither NULL nor a lane-set control is ordered. From
  // reset or a break the first one sets the chain, and each later one must
  // carry the next key.
  logic [KEY_W-1:0] expect_reg;
  logic             known_reg;
  logic [KEY_W-1:0] expect_next;
  logic             known_next;
  logic             keys_ok;
  logic [     31:0] word;
  logic [      3:0] k;

  always_comb begin
    expect_next = expect_reg;
    known_next  = known_reg;
    keys_ok     = 1'b1;
    for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
      word = rx_beat_data[slot*32+:32];
      k    = rx_beat_k[slot*4+:4];
      if (rx_beat_valid && !(k == `YSL_K_CTRL && (word == `YSL_WORD_NULL || word[31:16] == CONTROL_TAG))) begin
        if (known_next && word[8+:KEY_W] != expect_next) keys_ok = 1'b0;
        expect_next = word[8+:KEY_W] + 1'b1;
        known_next  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset || rx_break) begin
      expect_reg <= '0;
      known_reg  <= (START_KEY_KNOWN != 0) && !rx_break;
    end else begin
      expect_reg <= expect_next;
      known_reg  <= known_next;
    end
  end

  order_kept :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) keys_ok);

  // BREAK CAUSE
  // With no code errors on the lanes, a break or a marker error follows only
  // a lane of the receive set that has left ACTIVE, or a lane that left
  // ACTIVE while a change may have named it in a marker still on its way, or
  // a lane marker that the testbench damages.
  localparam int RECENT_CYCLES = 1024;

  logic                      lost_reg;
  logic [`YSL_NUM_LANES-1:0] active_prev_reg;
  int unsigned               recent_reg;

  always_ff @(posedge clk) begin
    lost_reg        <= (rx_set & ~lane_active) != '0;
    active_prev_reg <= lane_active;
    if ((active_prev_reg & ~lane_active) != '0) recent_reg <= RECENT_CYCLES;
    else if (recent_reg != 0) recent_reg <= recent_reg - 1;
  end

  break_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      rx_break || mark_error |-> lost_reg || recent_reg != 0 || marker_damage);

endmodule
