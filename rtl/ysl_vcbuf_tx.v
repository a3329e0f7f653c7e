// Transmit buffers: shared RAM, far-end credit, frame readiness and reads.
`include "ysl_defs.vh"
module ysl_vcbuf_tx (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,
    input wire link_up,

    // AXI4-Stream in
    input  wire [`YSL_NUM_CH*64-1:0] s_axis_tdata,
    input  wire [ `YSL_NUM_CH*8-1:0] s_axis_tkeep,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tlast,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tuser,
    input  wire [   `YSL_NUM_CH-1:0] s_axis_tvalid,
    output wire [   `YSL_NUM_CH-1:0] s_axis_tready,

    // config
    input wire [15:0] cfg_tx_wait,

    // frame source
    output wire [               `YSL_NUM_CH-1:0] tx_ready,
    output wire [             `YSL_NUM_CH*7-1:0] tx_len,
    input  wire                                  frm_start,
    input  wire [                           2:0] frm_start_chan,
    input  wire [                           6:0] frm_start_len,
    input  wire                                  frm_rd_en,
    input  wire [                           2:0] frm_rd_chan,
    input  wire [                           2:0] frm_rd_num,
    output wire                                  frm_rd_valid,
    output wire [               `YSL_BEAT_W-1:0] frm_rd_data,
    output wire [`YSL_BEAT_WORDS*`YSL_TAG_W-1:0] frm_rd_tag,

    // far-end credit
    input wire       fct_rx_valid,
    input wire [3:0] fct_rx_chan,

    // status
    output wire [10:0] tx_occupancy,
    output wire        bad_tkeep,
    output wire        tx_discard
);

  localparam NUM_CH = `YSL_NUM_CH;
  localparam BANKS = `YSL_BEAT_WORDS;
  localparam ENTRY_W = `YSL_TAG_W + `YSL_WORD_W;
  localparam BANK_DEPTH = NUM_CH * `YSL_TX_BUF_WORDS / BANKS;
  localparam BANK_AW = 8;
  localparam [6:0] FRAME_MAX = `YSL_FRAME_MAX;
  localparam [9:0] TOKEN_WORDS = `YSL_TOKEN_WORDS;

  // RESET COPIES
  // Each channel has a copy for its read side, one for its frame side and one
  // for its staging. The shared write, pin and read pipeline groups have one
  // each.
  localparam RST_READ = 0;
  localparam RST_FRAME = NUM_CH;
  localparam RST_STAGE = 2 * NUM_CH;
  localparam RST_WRITE = 3 * NUM_CH;
  localparam RST_PINS = 3 * NUM_CH + 1;
  localparam RST_PIPE = 3 * NUM_CH + 2;
  localparam RST_COPIES = 3 * NUM_CH + 3;
  localparam LINK_PIPE = NUM_CH;
  localparam LINK_COPIES = NUM_CH + 1;

  wire [ RST_COPIES-1:0] rst_copy_n;
  wire [LINK_COPIES-1:0] link_copy;

  ysl_reset_copy #(
      .COPIES(RST_COPIES)
  ) u_rst_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (rst_copy_n)
  );

  ysl_reset_copy #(
      .COPIES(LINK_COPIES)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  wire write_rst_n = rst_copy_n[RST_WRITE];
  wire pins_rst_n = rst_copy_n[RST_PINS];
  wire pipe_rst_n = rst_copy_n[RST_PIPE];
  wire pipe_link = link_copy[LINK_PIPE];

  // CONFIGURATION
  reg [15:0] tx_wait_reg;

  always @(posedge clk) begin
    tx_wait_reg <= cfg_tx_wait;
  end

  // STAGING
  wire [          NUM_CH-1:0] stage_eligible;
  wire [        NUM_CH*3-1:0] stage_num;
  wire [        NUM_CH*7-1:0] stage_ptr;
  wire [NUM_CH*4*ENTRY_W-1:0] stage_bank;
  wire [          NUM_CH-1:0] stage_bad;
  wire [          NUM_CH-1:0] write_grant;
  wire [        NUM_CH*4-1:0] free_num;
  wire [          NUM_CH-1:0] drop_start;
  wire [          NUM_CH-1:0] end_staged;
  wire [        NUM_CH*8-1:0] cut_left;

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CH; chan = chan + 1) begin : g_in
      ysl_vcbuf_txin u_in (
          .clk       (clk),
          .rst_n     (rst_copy_n[RST_STAGE+chan]),
          .port_rst_n(rst_n),
          .cg_test_en(cg_test_en),
          .s_tdata   (s_axis_tdata[chan*64+:64]),
          .s_tkeep   (s_axis_tkeep[chan*8+:8]),
          .s_tlast   (s_axis_tlast[chan]),
          .s_tuser   (s_axis_tuser[chan]),
          .s_tvalid  (s_axis_tvalid[chan]),
          .s_tready  (s_axis_tready[chan]),
          .grant     (write_grant[chan]),
          .free_num  (free_num[chan*4+:4]),
          .eligible  (stage_eligible[chan]),
          .drain_num (stage_num[chan*3+:3]),
          .wr_ptr    (stage_ptr[chan*7+:7]),
          .bank_entry(stage_bank[chan*4*ENTRY_W+:4*ENTRY_W]),
          .bad_tkeep (stage_bad[chan]),
          .drop_start(drop_start[chan]),
          .end_staged(end_staged[chan]),
          .cut_left  (cut_left[chan*8+:8])
      );
    end
  endgenerate

  assign bad_tkeep = |stage_bad;

  // WRITE ARBITER
  // Round robin from the channel after the last winner. Each channel checks the
  // channels ahead of it side by side, so no probe chain runs through all eight.
  reg     [       2:0] write_rr_reg;
  reg     [NUM_CH-1:0] write_grant_vec;
  reg     [       2:0] write_chan;
  reg     [       2:0] write_num;
  reg     [       6:0] write_ptr;
  reg     [       2:0] ahead;
  reg     [       2:0] distance;
  reg                  blocked;
  integer              candidate;
  integer              other;

  always @(*) begin
    write_chan = 3'd0;
    write_num  = 3'd0;
    write_ptr  = 7'd0;
    for (candidate = 0; candidate < NUM_CH; candidate = candidate + 1) begin
      distance = candidate[2:0] - write_rr_reg - 3'd1;
      blocked  = 1'b0;
      for (other = 0; other < NUM_CH; other = other + 1) begin
        ahead = other[2:0] - write_rr_reg - 3'd1;
        if (stage_eligible[other] && (ahead < distance)) begin
          blocked = 1'b1;
        end
      end
      write_grant_vec[candidate] = stage_eligible[candidate] && !blocked;
      if (write_grant_vec[candidate]) begin
        write_chan = write_chan | candidate[2:0];
        write_num  = write_num | stage_num[candidate*3+:3];
        write_ptr  = write_ptr | stage_ptr[candidate*7+:7];
      end
    end
  end

  wire write_any = |stage_eligible;

  assign write_grant = write_grant_vec;

  // WRITE PICK
  // The grant is registered first, one copy of the channel select per bank,
  // and the staged words are picked from the registered selects.
  reg                     wg_valid_reg;
  reg  [             2:0] wg_chan_reg;
  reg  [             2:0] wg_num_reg;
  reg  [             6:0] wg_ptr_reg;
  wire [BANKS*NUM_CH-1:0] wg_sel;

  always @(posedge clk) begin
    if (!write_rst_n) begin
      write_rr_reg <= 3'd0;
      wg_valid_reg <= 1'b0;
      wg_chan_reg  <= 3'd0;
      wg_num_reg   <= 3'd0;
      wg_ptr_reg   <= 7'd0;
    end else begin
      if (write_any) begin
        write_rr_reg <= write_chan;
      end
      wg_valid_reg <= write_any;
      wg_chan_reg  <= write_chan;
      wg_num_reg   <= write_num;
      wg_ptr_reg   <= write_ptr;
    end
  end

  // One select copy per bank. Each copy is a register of its own with the
  // keep attribute, because synthesis merges identical flops.
  genvar sel_bank;
  generate
    for (sel_bank = 0; sel_bank < BANKS; sel_bank = sel_bank + 1) begin : g_sel
      (* keep *) reg [NUM_CH-1:0] sel_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!write_rst_n) sel_reg <= {NUM_CH{1'b0}};
        else sel_reg <= write_grant_vec;
      end

      assign wg_sel[sel_bank*NUM_CH+:NUM_CH] = sel_reg;
    end
  endgenerate

  reg     [BANKS*ENTRY_W-1:0] pick_data;
  reg     [        BANKS-1:0] pick_en;
  reg     [BANKS*BANK_AW-1:0] pick_addr;
  reg                         pick_end;
  reg     [              1:0] pick_end_word;
  reg     [              1:0] write_offset;
  reg     [              1:0] bank_of_word;
  integer                     bank;
  integer                     pick;
  integer                     word_index;

  always @(*) begin
    pick_data = {BANKS * ENTRY_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (pick = 0; pick < NUM_CH; pick = pick + 1) begin
        if (wg_sel[bank*NUM_CH+pick]) begin
          pick_data[bank*ENTRY_W+:ENTRY_W] = pick_data[bank*ENTRY_W+:ENTRY_W] |
              stage_bank[(pick*4+bank)*ENTRY_W+:ENTRY_W];
        end
      end
      write_offset = bank[1:0] - wg_ptr_reg[1:0];
      pick_en[bank] = wg_valid_reg && ({1'b0, write_offset} < wg_num_reg);
      pick_addr[bank*BANK_AW+:BANK_AW] = {
        wg_chan_reg, wg_ptr_reg[6:2] + {4'd0, (bank[1:0] < wg_ptr_reg[1:0])}
      };
    end
    pick_end      = 1'b0;
    pick_end_word = 2'd0;
    for (word_index = 0; word_index < BANKS; word_index = word_index + 1) begin
      bank_of_word = wg_ptr_reg[1:0] + word_index[1:0];
      if (pick_data[bank_of_word*ENTRY_W+`YSL_WORD_W+`YSL_TAG_LAST] &&
          (word_index[2:0] < wg_num_reg)) begin
        pick_end      = wg_valid_reg;
        pick_end_word = word_index[1:0];
      end
    end
  end

  // WRITE PINS
  // Macro pins come straight from these flops. The channel bookkeeping counts
  // the words in the pick cycle, a cycle before the write reaches the macro,
  // because the earliest read of them reaches the macro two cycles after that.
  reg  [        BANKS-1:0] wp_en_reg;
  reg  [BANKS*BANK_AW-1:0] wp_addr_reg;
  reg  [BANKS*ENTRY_W-1:0] wp_data_reg;
  wire [              6:0] pick_end_pos = wg_ptr_reg + {5'd0, pick_end_word};
  wire [              2:0] pick_num = wg_valid_reg ? wg_num_reg : 3'd0;

  always @(posedge clk) begin
    if (!pins_rst_n) begin
      wp_en_reg <= {BANKS{1'b0}};
    end else begin
      wp_en_reg <= pick_en;
    end
  end

  wire wp_clk;

  ysl_clock_gate #(
      .FLOPS(BANKS * (BANK_AW + ENTRY_W))
  ) u_wp_gate (
      .clk    (clk),
      .en     (wg_valid_reg),
      .test_en(cg_test_en),
      .gclk   (wp_clk)
  );

  always @(posedge wp_clk) begin
    wp_addr_reg <= pick_addr;
    wp_data_reg <= pick_data;
  end

  // READ ISSUE
  // txfrm reads are never refused. The discard drain after a link reset uses
  // the cycles in which txfrm does not read.
  wire                         read_take = frm_rd_en && !pipe_link;
  wire    [      NUM_CH*7-1:0] rd_ptr_all;
  wire    [      NUM_CH*8-1:0] waiting_all;
  wire    [        NUM_CH-1:0] discard_all;
  wire    [NUM_CH*BANKS*5-1:0] row_all;
  reg     [        NUM_CH-1:0] read_sel;
  reg     [               1:0] take_ptr;
  reg     [       BANKS*5-1:0] take_row;
  integer                      probe;

  // frm_rd_chan arrives over a long wire, so it is decoded once and each
  // decoded line picks its channel's registered rows.
  always @(*) begin
    take_ptr = 2'd0;
    take_row = {BANKS * 5{1'b0}};
    for (probe = 0; probe < NUM_CH; probe = probe + 1) begin
      read_sel[probe] = frm_rd_chan == probe[2:0];
      if (read_sel[probe]) begin
        take_ptr = take_ptr | rd_ptr_all[probe*7+:2];
        take_row = take_row | row_all[probe*BANKS*5+:BANKS*5];
      end
    end
  end

  // DRAIN SELECT
  // Only a cut packet whose packet end is already held is drained here, so a
  // drain never waits for a source. The lowest such channel is registered
  // one-hot, so the drain reads start from flops. It lags the discard flags by
  // a cycle, so a drain issues only while its channel still discards.
  reg [NUM_CH-1:0] drain_sel_reg;
  reg [       2:0] drain_chan_reg;
  reg [NUM_CH-1:0] drain_first;
  reg [       2:0] drain_first_chan;
  reg [       3:0] drain_issued_reg;
  reg [       6:0] drain_base;
  reg [       7:0] drain_waiting;
  reg              drain_any;

  always @(*) begin
    drain_first      = {NUM_CH{1'b0}};
    drain_first_chan = 3'd0;
    for (probe = NUM_CH - 1; probe >= 0; probe = probe - 1) begin
      if (discard_all[probe]) begin
        drain_first        = {NUM_CH{1'b0}};
        drain_first[probe] = 1'b1;
        drain_first_chan   = probe[2:0];
      end
    end
    drain_base    = 7'd0;
    drain_waiting = 8'd0;
    drain_any     = 1'b0;
    for (probe = 0; probe < NUM_CH; probe = probe + 1) begin
      if (drain_sel_reg[probe]) begin
        drain_base    = drain_base | rd_ptr_all[probe*7+:7];
        drain_waiting = drain_waiting | waiting_all[probe*8+:8];
        drain_any     = drain_any | discard_all[probe];
      end
    end
  end

  wire [7:0] drain_avail = drain_waiting - {4'd0, drain_issued_reg};
  wire [2:0] drain_num = (drain_avail >= 8'd4) ? 3'd4 : drain_avail[2:0];
  wire [6:0] drain_ptr = drain_base + {3'd0, drain_issued_reg};
  wire drain_issue = !pipe_link && drain_any && !read_take && (drain_avail != 8'd0);
  wire read_issue = read_take || drain_issue;
  wire [2:0] issue_chan = read_take ? frm_rd_chan : drain_chan_reg;
  wire [2:0] issue_num = read_take ? frm_rd_num : drain_num;
  wire [1:0] issue_rot = read_take ? take_ptr : drain_ptr[1:0];

  // READ PINS
  reg [BANKS-1:0] read_en;
  reg [BANKS*BANK_AW-1:0] read_addr;
  reg [1:0] take_offset;
  reg [1:0] drain_offset;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      take_offset  = bank[1:0] - take_ptr;
      drain_offset = bank[1:0] - drain_ptr[1:0];
      if (read_take) begin
        read_en[bank] = {1'b0, take_offset} < frm_rd_num;
        read_addr[bank*BANK_AW+:BANK_AW] = {frm_rd_chan, take_row[bank*5+:5]};
      end else begin
        read_en[bank] = drain_issue && ({1'b0, drain_offset} < drain_num);
        read_addr[bank*BANK_AW+:BANK_AW] = {
          drain_chan_reg, drain_ptr[6:2] + {4'd0, (bank[1:0] < drain_ptr[1:0])}
        };
      end
    end
  end

  reg [BANKS-1:0] rp_en_reg;
  reg [BANKS*BANK_AW-1:0] rp_addr_reg;
  wire rp_clk;

  ysl_clock_gate #(
      .FLOPS(BANKS * BANK_AW)
  ) u_rp_gate (
      .clk    (clk),
      .en     (read_issue),
      .test_en(cg_test_en),
      .gclk   (rp_clk)
  );

  always @(posedge rp_clk) begin
    rp_addr_reg <= read_addr;
  end

  // BANKS
  wire [BANKS*ENTRY_W-1:0] bank_data;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      ysl_ram_2p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk     (clk),
          .test_en (cg_test_en),
          .wr_en   (wp_en_reg[bank_index]),
          .wr_addr (wp_addr_reg[bank_index*BANK_AW+:BANK_AW]),
          .wr_data (wp_data_reg[bank_index*ENTRY_W+:ENTRY_W]),
          .rd_en   (rp_en_reg[bank_index]),
          .rd_we   (1'b0),
          .rd_addr (rp_addr_reg[bank_index*BANK_AW+:BANK_AW]),
          .rd_wdata({ENTRY_W{1'b0}}),
          .rd_data (bank_data[bank_index*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // READ PIPELINE
  // Pins in the cycle after the read is seen, the macro in the next, and the
  // words in word order in the third. The word select of each result word is
  // registered one-hot, so the macro outputs see one AND-OR level.
  reg                       p1_valid_reg;
  reg                       p1_drain_reg;
  reg     [            2:0] p1_chan_reg;
  reg     [            1:0] p1_rot_reg;
  reg     [            2:0] p1_num_reg;
  reg                       p2_valid_reg;
  reg                       p2_drain_reg;
  reg     [            2:0] p2_chan_reg;
  reg     [            2:0] p2_num_reg;
  reg     [BANKS*BANKS-1:0] p2_sel_reg;  // bank b feeds word w at bit w*4+b
  reg                       res_read_reg;
  reg                       res_drain_reg;
  reg     [            2:0] res_chan_reg;
  reg     [            2:0] res_num_reg;
  reg     [BANKS*BANKS-1:0] word_sel;
  reg     [            1:0] word_bank;
  integer                   word;

  always @(*) begin
    for (word = 0; word < BANKS; word = word + 1) begin
      word_bank = p1_rot_reg + word[1:0];
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        word_sel[word*BANKS+bank] = (word_bank == bank[1:0]) && (word[2:0] < p1_num_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (!pipe_rst_n) begin
      rp_en_reg     <= {BANKS{1'b0}};
      p1_valid_reg  <= 1'b0;
      p1_drain_reg  <= 1'b0;
      p1_chan_reg   <= 3'd0;
      p1_rot_reg    <= 2'd0;
      p1_num_reg    <= 3'd0;
      p2_valid_reg  <= 1'b0;
      p2_drain_reg  <= 1'b0;
      p2_chan_reg   <= 3'd0;
      p2_num_reg    <= 3'd0;
      p2_sel_reg    <= {BANKS * BANKS{1'b0}};
      res_read_reg  <= 1'b0;
      res_drain_reg <= 1'b0;
      res_chan_reg  <= 3'd0;
      res_num_reg   <= 3'd0;
    end else begin
      rp_en_reg     <= read_issue ? read_en : {BANKS{1'b0}};
      p1_valid_reg  <= read_issue;
      p1_drain_reg  <= !read_take;
      p1_chan_reg   <= issue_chan;
      p1_rot_reg    <= issue_rot;
      p1_num_reg    <= issue_num;
      p2_valid_reg  <= p1_valid_reg;
      p2_drain_reg  <= p1_drain_reg;
      p2_chan_reg   <= p1_chan_reg;
      p2_num_reg    <= p1_num_reg;
      p2_sel_reg    <= word_sel;
      res_read_reg  <= p2_valid_reg && !p2_drain_reg;
      res_drain_reg <= p2_valid_reg && p2_drain_reg;
      res_chan_reg  <= p2_chan_reg;
      res_num_reg   <= p2_num_reg;
    end
  end

  // The result words take the macro outputs through a 4:1 AND-OR with
  // registered one-hot selects. A read may start at any bank and must return
  // in word order three cycles after it is seen, which leaves no cycle for a
  // second select stage.
  reg [BANKS*ENTRY_W-1:0] result_words;

  always @(*) begin
    result_words = {BANKS * ENTRY_W{1'b0}};
    for (word = 0; word < BANKS; word = word + 1) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (p2_sel_reg[word*BANKS+bank]) begin
          result_words[word*ENTRY_W+:ENTRY_W] = result_words[word*ENTRY_W+:ENTRY_W] |
              bank_data[bank*ENTRY_W+:ENTRY_W];
        end
      end
    end
  end

  wire                     res_clk;
  reg  [BANKS*ENTRY_W-1:0] res_words_reg;

  ysl_clock_gate #(
      .FLOPS(BANKS * ENTRY_W)
  ) u_res_gate (
      .clk    (clk),
      .en     (p2_valid_reg),
      .test_en(cg_test_en),
      .gclk   (res_clk)
  );

  always @(posedge res_clk) begin
    res_words_reg <= result_words;
  end

  // RESULT
  reg [`YSL_BEAT_W-1:0] word_data;
  reg [BANKS*`YSL_TAG_W-1:0] word_tag;
  reg [BANKS-1:0] word_last;

  always @(*) begin
    for (word = 0; word < BANKS; word = word + 1) begin
      word_data[word*32+:32] = res_words_reg[word*ENTRY_W+:`YSL_WORD_W];
      word_tag[word*4+:4]    = res_words_reg[word*ENTRY_W+`YSL_WORD_W+:`YSL_TAG_W];
      word_last[word]        = word_tag[word*4+`YSL_TAG_LAST];
    end
  end

  assign frm_rd_valid = res_read_reg;
  assign frm_rd_data  = word_data;
  assign frm_rd_tag   = word_tag;

  // Last word of a txfrm read, and the first packet end of a drain read.
  wire       read_open = !word_last[res_num_reg[1:0]-2'd1];
  reg        drain_found;
  reg  [2:0] drain_count;

  always @(*) begin
    drain_found = 1'b0;
    drain_count = res_num_reg;
    for (word = BANKS - 1; word >= 0; word = word - 1) begin
      if (word_last[word]) begin
        drain_found = 1'b1;
        drain_count = word[2:0] + 3'd1;
      end
    end
  end

  reg [2:0] result_ends;

  always @(*) begin
    result_ends = 3'd0;
    for (word = 0; word < BANKS; word = word + 1) begin
      if (word_last[word] && (word[2:0] < res_num_reg)) result_ends = result_ends + 3'd1;
    end
  end

  wire drain_take = res_drain_reg && !pipe_link && discard_all[res_chan_reg];
  wire drain_done = drain_take && drain_found;

  assign tx_discard = drain_done || (|drop_start);

  always @(posedge clk) begin
    if (!pipe_rst_n) begin
      drain_issued_reg <= 4'd0;
      drain_sel_reg    <= {NUM_CH{1'b0}};
      drain_chan_reg   <= 3'd0;
    end else begin
      if (pipe_link || drain_done) begin
        drain_issued_reg <= 4'd0;
      end else begin
        drain_issued_reg <= drain_issued_reg + (drain_issue ? {1'b0, drain_num} : 4'd0) -
            (drain_take ? {1'b0, res_num_reg} : 4'd0);
      end
      drain_sel_reg  <= drain_first;
      drain_chan_reg <= drain_first_chan;
    end
  end

  // CHANNEL STATE
  wire [  NUM_CH-1:0] ready_all;
  wire [NUM_CH*7-1:0] len_all;
  wire [NUM_CH*3-1:0] skip_all;

  generate
    for (chan = 0; chan < NUM_CH; chan = chan + 1) begin : g_chan
      localparam [2:0] CHAN = chan;

      wire read_rst_n = rst_copy_n[RST_READ+chan];
      wire frame_rst_n = rst_copy_n[RST_FRAME+chan];
      wire chan_link = link_copy[chan];

      reg [6:0] rd_ptr_reg;
      reg [BANKS*5-1:0] row_reg;  // row of the next word in each bank
      integer row_bank;
      reg [6:0] assign_ptr_reg;
      reg [7:0] ram_count_reg;  // written and not read
      reg [7:0] waiting_reg;  // written and not given to a frame
      reg [9:0] credit_reg;
      reg [6:0] end_pos_reg;  // newest packet end written
      reg end_flag_reg;  // a packet end is waiting
      reg [15:0] timer_reg;
      reg sent_open_reg;  // last word read was not a packet end
      reg cut_reg;  // cut by the link reset, drain or skip not chosen yet
      reg discard_reg;  // drained up to the first packet end in the buffer
      reg [7:0] ends_reg;  // packet ends held
      reg link_prev_reg;
      reg ready_reg;
      reg [6:0] len_reg;

      wire start_here = frm_start && (frm_start_chan == CHAN) && !chan_link;
      wire read_here = read_take && read_sel[chan];
      wire write_here = wg_valid_reg && (wg_chan_reg == CHAN);
      wire fct_here = fct_rx_valid && (fct_rx_chan == {1'b0, CHAN}) && !chan_link;
      wire drain_here = drain_take && (res_chan_reg == CHAN);
      wire result_here = res_read_reg && (res_chan_reg == CHAN);

      // SKIP
      // Held words of a packet cut before its tlast beat was taken are passed
      // over without a read, up to four a cycle in every such channel at once.
      wire [7:0] cut_words = cut_left[chan*8+:8];
      wire [2:0] cut_cap = (cut_words >= 8'd4) ? 3'd4 : cut_words[2:0];
      wire [2:0] waiting_cap = (waiting_reg >= 8'd4) ? 3'd4 : waiting_reg[2:0];
      wire skipping = cut_words != 8'd0;
      wire [2:0] skip_num = (!skipping || chan_link) ? 3'd0 :
          (cut_cap < waiting_cap) ? cut_cap : waiting_cap;

      // DISCARD CHOICE
      // Taken in the first cycle after the link reset, when every read issued
      // before it has returned.
      wire decide = link_prev_reg && !chan_link && cut_reg;
      wire end_held = (ends_reg != 8'd0) || end_staged[chan];

      assign drop_start[chan] = decide && !end_held;

      wire [2:0] read_num = read_here ? frm_rd_num : 3'd0;
      wire [2:0] removed_num = drain_here ? drain_count : skip_num;
      wire [2:0] write_num_here = write_here ? wg_num_reg : 3'd0;
      wire [2:0] ends_read = result_here ? result_ends : (drain_here && drain_found) ? 3'd1 : 3'd0;

      // READ ADVANCE
      // A read and a discard never meet on one channel, so the pointer moves by
      // 0 to 4 words. Every outcome is formed from the registered pointer and
      // the decoded advance picks one, so frm_rd_num only drives the select.
      wire [2:0] advance = read_here ? frm_rd_num : removed_num;
      reg [6:0] rd_ptr_next;
      reg [BANKS*5-1:0] row_next;
      reg [6:0] advanced_ptr;
      integer step_words;

      always @(*) begin
        rd_ptr_next = rd_ptr_reg;
        row_next    = row_reg;
        row_bank    = 0;
        for (step_words = 1; step_words <= BANKS; step_words = step_words + 1) begin
          advanced_ptr = rd_ptr_reg + step_words[6:0];
          if (advance == step_words[2:0]) begin
            rd_ptr_next = advanced_ptr;
            for (row_bank = 0; row_bank < BANKS; row_bank = row_bank + 1) begin
              row_next[row_bank*5+:5] = advanced_ptr[6:2] + {4'd0, (row_bank[1:0] < advanced_ptr[1:0])};
            end
          end
        end
      end

      // FRAME LENGTH
      // tx_len counts this cycle's writes, which are waiting by the time a
      // start on it arrives two cycles later, but not this cycle's tokens. A
      // start charges the length that txfrm saw, which never exceeds the
      // credit and the words waiting because neither falls without a start.
      // The smaller of the two is chosen by a subtract of the registers that
      // runs beside the write add, so frm_start_len passes one subtract on
      // its way to tx_len. A credit below the words waiting fits in 8 bits.
      // Words are discarded only while the channel is not ready, so the length
      // ignores them.
      wire [7:0] waiting_now = waiting_reg + {5'd0, write_num_here};
      wire [10:0] credit_over = {1'b0, credit_reg} - {3'd0, waiting_reg};
      wire credit_covers = !credit_over[10] &&
          ((credit_over[9:3] != 7'd0) || (credit_over[2:0] >= write_num_here));
      wire [7:0] room_min = credit_covers ? waiting_now : credit_reg[7:0];
      wire [7:0] room_start = room_min - {1'b0, frm_start_len};
      wire [7:0] room_next = start_here ? room_start : room_min;
      wire [7:0] waiting_base = start_here ? waiting_now - {1'b0, frm_start_len} :
          waiting_now - {5'd0, removed_num};
      wire [9:0] credit_base = start_here ? credit_reg - {3'd0, frm_start_len} : credit_reg;
      wire [6:0] take_len = start_here ? frm_start_len : {4'd0, removed_num};
      wire [6:0] end_distance = end_pos_reg - assign_ptr_reg;
      wire end_taken = end_flag_reg && (end_distance < take_len);
      wire end_base = end_flag_reg && !end_taken;
      wire end_written = write_here && pick_end;
      wire aged = timer_reg >= tx_wait_reg;
      wire [6:0] len_next = (room_next[7:6] != 2'b00) ? FRAME_MAX : {1'b0, room_next[5:0]};
      wire        ready_next = link_up && !chan_link && !cut_reg && !discard_reg && !skipping &&
          (room_next != 8'd0) &&
          ((waiting_base[7:6] != 2'b00) || end_base || end_written || aged);

      // READ SIDE
      always @(posedge clk) begin
        if (!read_rst_n) begin
          rd_ptr_reg    <= 7'd0;
          row_reg       <= {BANKS * 5{1'b0}};
          ram_count_reg <= 8'd0;
          sent_open_reg <= 1'b0;
          cut_reg       <= 1'b0;
          discard_reg   <= 1'b0;
          ends_reg      <= 8'd0;
          link_prev_reg <= 1'b0;
        end else begin
          rd_ptr_reg <= rd_ptr_next;
          row_reg <= row_next;
          ram_count_reg <= ram_count_reg + {5'd0, write_num_here} - {5'd0, read_num} - {5'd0, removed_num};
          ends_reg <= ends_reg + {7'd0, end_staged[chan]} - {5'd0, ends_read};
          link_prev_reg <= chan_link;

          if (result_here) begin
            sent_open_reg <= read_open;
          end else if ((drain_here && drain_found) || drop_start[chan]) begin
            sent_open_reg <= 1'b0;
          end

          // A packet cut after its first words is discarded. A read issued
          // just before the reset can still return the packet end, and then
          // nothing of this packet is left to discard.
          if (chan_link) begin
            cut_reg <= result_here ? read_open : (cut_reg || sent_open_reg);
          end else if (decide) begin
            cut_reg <= 1'b0;
          end

          if (decide && end_held) begin
            discard_reg <= 1'b1;
          end else if (drain_here && drain_found) begin
            discard_reg <= 1'b0;
          end
        end
      end

      // FRAME SIDE
      always @(posedge clk) begin
        if (!frame_rst_n) begin
          assign_ptr_reg <= 7'd0;
          waiting_reg    <= 8'd0;
          credit_reg     <= 10'd0;
          end_pos_reg    <= 7'd0;
          end_flag_reg   <= 1'b0;
          timer_reg      <= 16'd0;
          ready_reg      <= 1'b0;
          len_reg        <= 7'd0;
        end else begin
          timer_reg <= (waiting_base == 8'd0) ? 16'd0 : timer_reg + {15'd0, (timer_reg != 16'hFFFF)};
          ready_reg <= ready_next;
          len_reg <= len_next;

          // Unread words of an open frame go back to waiting at a link reset.
          if (chan_link) begin
            assign_ptr_reg <= rd_ptr_reg;
            waiting_reg    <= ram_count_reg + {5'd0, write_num_here};
            credit_reg     <= 10'd0;
          end else begin
            assign_ptr_reg <= assign_ptr_reg + take_len;
            waiting_reg    <= waiting_base;
            credit_reg     <= credit_base + (fct_here ? TOKEN_WORDS : 10'd0);
          end

          if (write_here && pick_end) begin
            end_flag_reg <= 1'b1;
            end_pos_reg  <= pick_end_pos;
          end else if (chan_link && (assign_ptr_reg != rd_ptr_reg)) begin
            end_flag_reg <= 1'b1;
            if (!end_flag_reg) begin
              end_pos_reg <= assign_ptr_reg - 7'd1;
            end
          end else begin
            end_flag_reg <= end_base;
          end
        end
      end

      assign rd_ptr_all[chan*7+:7]          = rd_ptr_reg;
      assign row_all[chan*BANKS*5+:BANKS*5] = row_reg;
      assign waiting_all[chan*8+:8]         = waiting_reg;
      assign discard_all[chan]              = discard_reg;
      assign ready_all[chan]                = ready_reg;
      assign len_all[chan*7+:7]             = len_reg;
      assign free_num[chan*4+:4]            = {1'b0, read_num} + {1'b0, removed_num};
      assign skip_all[chan*3+:3]            = skip_num;
    end
  endgenerate

  assign tx_ready = ready_all;
  assign tx_len   = len_all;

  // OCCUPANCY
  // Skipped words leave the count a cycle late, through a registered sum.
  reg  [10:0] occupancy_reg;
  reg  [ 5:0] skipped_reg;
  reg  [ 5:0] skipped_sum;
  wire [ 2:0] drained_words = drain_take ? drain_count : 3'd0;
  wire [ 2:0] read_words = read_take ? frm_rd_num : 3'd0;

  always @(*) begin
    skipped_sum = 6'd0;
    for (probe = 0; probe < NUM_CH; probe = probe + 1) begin
      skipped_sum = skipped_sum + {3'd0, skip_all[probe*3+:3]};
    end
  end

  always @(posedge clk) begin
    if (!pins_rst_n) begin
      occupancy_reg <= 11'd0;
      skipped_reg   <= 6'd0;
    end else begin
      occupancy_reg <= occupancy_reg + {8'd0, pick_num} - {8'd0, read_words} - {8'd0, drained_words} -
          {5'd0, skipped_reg};
      skipped_reg <= skipped_sum;
    end
  end

  assign tx_occupancy = occupancy_reg;

endmodule
