`include "ysl_defs.vh"
module ysl_vcbuf_sva (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,
    input wire [`YSL_NUM_CH*64-1:0] s_axis_tdata,
    input wire [ `YSL_NUM_CH*8-1:0] s_axis_tkeep,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tlast,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tuser,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tvalid,
    input wire [   `YSL_NUM_CH-1:0] s_axis_tready,
    input wire [`YSL_NUM_CH*64-1:0] m_axis_tdata,
    input wire [ `YSL_NUM_CH*8-1:0] m_axis_tkeep,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tlast,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tuser,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tvalid,
    input wire [   `YSL_NUM_CH-1:0] m_axis_tready,
    input wire [63:0] s_bc_tdata,
    input wire s_bc_tvalid,
    input wire s_bc_tready,
    input wire [63:0] m_bc_tdata,
    input wire m_bc_tvalid,
    input wire m_bc_tready,
    input wire [15:0] cfg_tx_wait,
    input wire [               `YSL_NUM_CH-1:0] tx_ready,
    input wire [             `YSL_NUM_CH*7-1:0] tx_len,
    input wire frm_start,
    input wire [                           2:0] frm_start_chan,
    input wire [                           6:0] frm_start_len,
    input wire frm_rd_en,
    input wire [                           2:0] frm_rd_chan,
    input wire [                           2:0] frm_rd_num,
    input wire frm_rd_valid,
    input wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    input wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,
    input wire bc_tx_valid,
    input wire [63:0] bc_tx_data,
    input wire bc_tx_ready,
    input wire [`YSL_NUM_CH:0] fct_req,
    input wire fct_sent,
    input wire [          3:0] fct_sent_chan,
    input wire fct_rx_valid,
    input wire [          3:0] fct_rx_chan,
    input wire [           `YSL_BEAT_WORDS-1:0] rxw_valid,
    input wire [         `YSL_BEAT_WORDS*3-1:0] rxw_chan,
    input wire [               `YSL_BEAT_W-1:0] rxw_data,
    input wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] rxw_tag,
    input wire rxb_valid,
    input wire [                          63:0] rxb_data,
    input wire [                10:0] tx_occupancy,
    input wire [`YSL_EVT_VCBUF_W-1:0] evt
);

  localparam int NUM_CH = `YSL_NUM_CH;

  default clocking cb @(posedge clk);
  endclocking

  // vcbuf acts on its own registered copy of link_reset, one cycle after the port
  logic unit_reset;

  always_ff @(posedge clk) begin
    unit_reset <= rst_n && link_reset;
  end

  // PORTS IN RESET
  assert property (!rst_n |-> (s_axis_tready == '0) && (m_axis_tvalid == '0) && !s_bc_tready && !m_bc_tvalid)
  else $error("vcbuf: handshake output active in reset");

  // FRAME SOURCE CONTRACT
  assert property (disable iff (!rst_n) frm_start |-> tx_ready[frm_start_chan])
  else $error("vcbuf: frm_start on a channel that is not ready");

  assert property (disable iff (!rst_n) frm_start |-> frm_start_len == tx_len[frm_start_chan*7+:7])
  else $error("vcbuf: frm_start_len differs from tx_len");

  assert property (disable iff (!rst_n) frm_rd_en |-> (frm_rd_num >= 3'd1) && (frm_rd_num <= 3'd4))
  else $error("vcbuf: frm_rd_num out of range");

  assert property (disable iff (!rst_n) frm_rd_en && !unit_reset |-> ##2 frm_rd_valid)
  else $error("vcbuf: read data not returned two cycles after frm_rd_en");

  assert property (disable iff (!rst_n) frm_rd_valid |-> $past(frm_rd_en, 2))
  else $error("vcbuf: frm_rd_valid without a read");

  assert property (disable iff (!rst_n) bc_tx_valid |-> link_up)
  else $error("vcbuf: broadcast offered while the link is down");

  logic        bc_held_reg;
  logic [63:0] bc_data_reg;

  always_ff @(posedge clk) begin
    bc_held_reg <= rst_n && !unit_reset && bc_tx_valid && !bc_tx_ready;
    bc_data_reg <= bc_tx_data;
  end

  assert property (disable iff (!rst_n) bc_held_reg && bc_tx_valid |-> bc_tx_data == bc_data_reg)
  else $error("vcbuf: broadcast head changed while offered");

  assert property (disable iff (!rst_n) fct_req[NUM_CH] |-> $past(link_up) && !$past(unit_reset))
  else $error("vcbuf: broadcast token requested while the link is down");

  assert property (disable iff (!rst_n) tx_occupancy <= 11'd1024)
  else $error("vcbuf: tx_occupancy above the buffer size");

  // RECEIVE WRITES
  function automatic int channels_in_beat(logic [3:0] valid, logic [11:0] chan);
    logic [7:0] seen = '0;
    int count = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (valid[slot] && !seen[chan[slot*3+:3]]) begin
        seen[chan[slot*3+:3]] = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  assert property (disable iff (!rst_n) channels_in_beat(rxw_valid, rxw_chan) <= 2)
  else $error("vcbuf: receive writes of more than two channels in one cycle");

  // CREDIT MODELS
  // Far-end credit as txfrm sees it, and receive credit as the far end may
  // use it, both rebuilt from the ports alone.
  int far_credit[NUM_CH];
  int given[NUM_CH];
  int granted[NUM_CH];
  int held[NUM_CH];  // written and not yet delivered
  int bc_granted;
  logic over_model;
  logic [NUM_CH-1:0] over_prev;
  logic bc_over_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        far_credit[c] <= 0;
        given[c] <= 0;
        granted[c] <= 0;
        held[c] <= 0;
      end
      bc_granted <= 0;
      over_model <= 1'b0;
      over_prev <= '0;
      bc_over_model <= 1'b0;
    end else begin
      automatic logic [NUM_CH-1:0] over = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        automatic int words = 0;
        automatic int credit = far_credit[c];
        automatic int open = given[c];
        automatic int grant = granted[c];
        automatic int stored = held[c];
        if (m_axis_tvalid[c] && m_axis_tready[c]) stored -= (m_axis_tkeep[c*8+4] ? 2 : 1);
        for (int slot = 0; slot < 4; slot++) begin
          if (rxw_valid[slot] && (rxw_chan[slot*3+:3] == c)) words++;
        end
        if (!unit_reset) begin
          if (frm_start && (frm_start_chan == c)) begin
            credit -= int'(frm_start_len);
            open += int'(frm_start_len);
          end
          if (fct_rx_valid && (fct_rx_chan == c)) credit += `YSL_TOKEN_WORDS;
          if (frm_rd_en && (frm_rd_chan == c)) open -= int'(frm_rd_num);
          if (words > grant) begin
            over[c] = 1'b1;
            stored += grant;
            grant = 0;
          end else begin
            stored += words;
            grant -= words;
          end
        end
        if (fct_sent && (fct_sent_chan == c)) grant += `YSL_TOKEN_WORDS;
        far_credit[c] <= unit_reset ? 0 : credit;
        given[c] <= unit_reset ? 0 : open;
        granted[c] <= unit_reset ? 0 : grant;
        held[c] <= stored;
      end
      over_model <= (over & ~over_prev) != '0;
      over_prev <= over;
      if (unit_reset) begin
        bc_granted <= 0;
        bc_over_model <= 1'b0;
      end else begin
        bc_over_model <= rxb_valid && (bc_granted == 0);
        bc_granted <= bc_granted - ((rxb_valid && (bc_granted != 0)) ? 1 : 0) +
            ((fct_sent && (fct_sent_chan == `YSL_BC_CH)) ? `YSL_BC_TOKEN_MSGS : 0);
      end
    end
  end

  assert property (disable iff (!rst_n) evt[`YSL_EV_RX_OVERRUN] == over_model)
  else $error("vcbuf: receive overrun event differs from the credit model");

  assert property (disable iff (!rst_n) evt[`YSL_EV_BC_OVERRUN] == bc_over_model)
  else $error("vcbuf: broadcast overrun event differs from the credit model");

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan++) begin : g_chan
      wire [6:0] len = tx_len[chan*7+:7];
      wire [7:0] keep = m_axis_tkeep[chan*8+:8];

      assert property (disable iff (!rst_n) tx_ready[chan] |-> (len >= 7'd1) && (len <= 7'd64))
      else $error("vcbuf: channel %0d tx_len %0d out of range", chan, len);

      assert property (disable iff (!rst_n) tx_ready[chan] |-> int'(len) <= far_credit[chan])
      else $error("vcbuf: channel %0d tx_len %0d above far-end credit", chan, len);

      assert property (disable iff (!rst_n) far_credit[chan] >= 0 && given[chan] >= 0)
      else $error("vcbuf: channel %0d credit or read count negative", chan);

      // Words in the buffer, ring and output register count until they leave on the port
      assert property (disable iff (!rst_n) granted[chan] + held[chan] <= `YSL_RX_BUF_WORDS)
      else $error("vcbuf: channel %0d granted %0d words with %0d held, beyond the receive buffer", chan,
                  granted[chan], held[chan]);

      assert property (disable iff (!rst_n) held[chan] >= 0)
      else $error("vcbuf: channel %0d delivered more words than it took", chan);

      assert property (disable iff (!rst_n) fct_req[chan] |-> $past(link_up) && !$past(unit_reset))
      else $error("vcbuf: channel %0d token requested while the link is down", chan);

      // Explicit copies instead of $stable, because the output register
      // sits behind a clock gate and the sampled value of $stable can see it
      // after its update in Verilator.
      logic        held_reg;
      logic [73:0] beat_reg;
      wire  [73:0] beat = {m_axis_tdata[chan*64+:64], keep, m_axis_tlast[chan], m_axis_tuser[chan]};

      always_ff @(posedge clk) begin
        held_reg <= rst_n && m_axis_tvalid[chan] && !m_axis_tready[chan];
        beat_reg <= beat;
      end

      assert property (disable iff (!rst_n) held_reg |-> m_axis_tvalid[chan] && (beat == beat_reg))
      else $error("vcbuf: channel %0d output beat changed while held", chan);

      assert property (disable iff (!rst_n)
          m_axis_tvalid[chan] |-> (keep != 8'h00) && ((keep & (keep + 8'h01)) == 8'h00))
      else $error("vcbuf: channel %0d tkeep %h not contiguous", chan, keep);

      assert property (disable iff (!rst_n) m_axis_tvalid[chan] && !m_axis_tlast[chan] |-> keep == 8'hFF)
      else $error("vcbuf: channel %0d partial beat without tlast", chan);

      assert property (disable iff (!rst_n) m_axis_tvalid[chan] && m_axis_tuser[chan] |-> m_axis_tlast[chan])
      else $error("vcbuf: channel %0d error end without tlast", chan);
    end
  endgenerate

endmodule
