// Receive credit checks of the channel buffers, seen at the ports and the RAM pins.
`include "ysl_defs.vh"
module ysl_vcbuf_credit_sva #(
    parameter BANK_AW = 10
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 link_reset,
    input logic                                 fct_sent,
    input logic [                          3:0] fct_sent_chan,
    input logic [          `YSL_BEAT_WORDS-1:0] rxw_valid,
    input logic [        `YSL_BEAT_WORDS*3-1:0] rxw_chan,
    input logic [              `YSL_NUM_CH-1:0] m_axis_tvalid,
    input logic [              `YSL_NUM_CH-1:0] m_axis_tready,
    input logic [            `YSL_NUM_CH*8-1:0] m_axis_tkeep,
    input logic [          `YSL_BEAT_WORDS-1:0] wa_en,
    input logic [  `YSL_BEAT_WORDS*BANK_AW-1:0] wa_addr,
    input logic [          `YSL_BEAT_WORDS-1:0] rb_en,
    input logic [          `YSL_BEAT_WORDS-1:0] rb_we,
    input logic [  `YSL_BEAT_WORDS*BANK_AW-1:0] rb_addr
);

  localparam int NUM_CH = `YSL_NUM_CH;

  // The unit's reset copies are one cycle behind rst_n
  logic rst_seen_reg;

  always_ff @(posedge clk) rst_seen_reg <= rst_n;

  wire live = rst_n && rst_seen_reg;

  // LINK STAGES
  // The credit check acts on link_reset one cycle late and writes the RAM
  // pins one cycle after the check. A pin write made while the check was in
  // a link reset is the cut of an open packet.
  logic link_1_reg;
  logic link_2_reg;

  always_ff @(posedge clk) begin
    link_1_reg <= rst_n && link_reset;
    link_2_reg <= rst_n && link_1_reg;
  end

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan++) begin : g_chan
      int offer;
      int pin_words;
      int axi_words;
      int expected;
      int offer_1_reg;
      int offer_2_reg;
      int balance_reg;  // granted and not written, as seen at the pins
      int stored_reg;  // written at the pins and not delivered
      logic sent_1_reg;

      always_comb begin
        offer = 0;
        pin_words = 0;
        for (int slot = 0; slot < `YSL_BEAT_WORDS; slot++) begin
          if (rxw_valid[slot] && (rxw_chan[slot*3+:3] == chan)) offer++;
          if (wa_en[slot] && (wa_addr[slot*BANK_AW+BANK_AW-3+:3] == chan)) pin_words++;
          if (rb_en[slot] && rb_we[slot] && (rb_addr[slot*BANK_AW+BANK_AW-3+:3] == chan)) pin_words++;
        end
        axi_words = !(m_axis_tvalid[chan] && m_axis_tready[chan]) ? 0 : m_axis_tkeep[chan*8+4] ? 2 : 1;
        expected = (offer_2_reg < balance_reg) ? offer_2_reg : balance_reg;
      end

      // GHOST COUNTS
      // A token sent in cycle s covers the words checked from s + 1, which
      // reach the pins in s + 2.
      always_ff @(posedge clk) begin
        sent_1_reg <= fct_sent && (fct_sent_chan == chan);
        if (!live) begin
          offer_1_reg <= 0;
          offer_2_reg <= 0;
          balance_reg <= 0;
          stored_reg  <= 0;
        end else begin
          offer_1_reg <= offer;
          offer_2_reg <= offer_1_reg;
          balance_reg <= link_2_reg ? 0 :
              balance_reg + (sent_1_reg ? `YSL_TOKEN_WORDS : 0) - pin_words;
          stored_reg <= stored_reg + (link_2_reg ? 0 : pin_words) - axi_words;
        end
      end

      within_credit :
      assert property (@(posedge clk) disable iff (!live) !link_2_reg |-> pin_words <= balance_reg)
      else $error("vcbuf: channel %0d wrote %0d words on %0d words of credit", chan, pin_words, balance_reg);

      written_as_offered :
      assert property (@(posedge clk) disable iff (!live) !link_2_reg |-> pin_words == expected)
      else $error("vcbuf: channel %0d wrote %0d words, %0d were offered within credit", chan, pin_words, expected);

      space_covers_credit :
      assert property (@(posedge clk) disable iff (!live) stored_reg + balance_reg <= `YSL_RX_BUF_WORDS)
      else $error("vcbuf: channel %0d holds %0d words with %0d granted", chan, stored_reg, balance_reg);
    end
  endgenerate

endmodule
