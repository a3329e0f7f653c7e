// Formal wrapper of the bond receiver on two skewed lanes.
`include "ysl_defs.vh"
module ysl_bond_formal #(
    parameter SKEW  = 8,  // largest lane delay, in cycles
    parameter QUEUE = 64  // words a lane holds on the line and in its FIFO, a power of two
) (
    input wire clk
);

  localparam KEY_W = 8;
  localparam COUNT_W = 4;
  localparam INDEX_W = $clog2(QUEUE);
  localparam PTR_W = INDEX_W + 2;  // room for signed distances between pointers
  localparam TOKEN_W = 2 + KEY_W + COUNT_W;
  localparam ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W + 1;
  localparam [`YSL_LANE_MASK_W-1:0] ONE = 4'b0001;
  localparam [`YSL_LANE_MASK_W-1:0] PAIR = 4'b0011;

  // TOKENS
  // A queue entry is {marker, two lanes, key, count}. A data token holds the
  // key of its word on lane 0, and lane 1 carries the same word with the key
  // two higher. A marker token holds the key of the next data word on lane 0
  // and the marker count it carries.
  function automatic is_mark(input [TOKEN_W-1:0] token);
    is_mark = token[TOKEN_W-1];
  endfunction

  function automatic is_two(input [TOKEN_W-1:0] token);
    is_two = token[TOKEN_W-2];
  endfunction

  function automatic [KEY_W-1:0] key_of(input [TOKEN_W-1:0] token);
    key_of = token[COUNT_W+:KEY_W];
  endfunction

  function automatic [COUNT_W-1:0] count_of(input [TOKEN_W-1:0] token);
    count_of = token[COUNT_W-1:0];
  endfunction

  function automatic [TOKEN_W-1:0] make_token(input mark, input two, input [KEY_W-1:0] key,
                                              input [COUNT_W-1:0] count);
    make_token = {mark, two, key, count};
  endfunction

  // Key of the next data word on lane 0 after a token
  function automatic [KEY_W-1:0] next_key(input [TOKEN_W-1:0] token);
    if (is_mark(token)) next_key = key_of(token);
    else if (!is_two(token)) next_key = key_of(token) + 1'b1;
    else if (key_of(token) % 4 == 0) next_key = key_of(token) + 1'b1;
    else next_key = key_of(token) + 2'd3;
  endfunction

  // Whether a token closes the share of its beat on lane 0
  function automatic share_end(input [TOKEN_W-1:0] token);
    share_end = is_mark(token) || (is_two(token) ? (key_of(token) % 4 == 1) : (key_of(token) % 4 == 3));
  endfunction

  // Count that the next token carries
  function automatic [COUNT_W-1:0] next_count(input [TOKEN_W-1:0] token);
    next_count = is_mark(token) ? count_of(token) + 1'b1 : count_of(token);
  endfunction

  // Whether token b may follow token a on lane 0
  function automatic follows(input [TOKEN_W-1:0] a, input [TOKEN_W-1:0] b);
    follows = (key_of(b) == next_key(a)) && (count_of(b) == next_count(a)) &&
        (is_mark(b) ? share_end(a) : (is_two(b) == is_two(a)) || (is_two(b) && is_mark(a)));
  endfunction

  function automatic well_formed(input [TOKEN_W-1:0] token);
    well_formed = is_mark(token) ? (is_two(token) && key_of(token) % 4 == 0) :
        (!is_two(token) || key_of(token) % 4 < 2);
  endfunction

  function automatic [ENTRY_W-1:0] data_entry(input [KEY_W-1:0] key);
    data_entry = {1'b0, `YSL_K_DATA, {(`YSL_WORD_W - KEY_W - 8) {1'b0}}, key, 8'h5A};
  endfunction

  function automatic signed [PTR_W-1:0] distance(input [PTR_W-1:0] from, input [PTR_W-1:0] to);
    distance = to - from;
  endfunction

  // CLOCK AND RESET
  // The receiver resets through registered copies one cycle behind rst_n,
  // so rst_n is held for two cycles and the checks start when it rises.
  logic [1:0] start_reg = 2'd0;

  always @(posedge clk) begin
    if (start_reg != 2'd2) start_reg <= start_reg + 2'd1;
  end

  wire rst_n = (start_reg == 2'd2);

  // FREE CHOICES
  (* anyseq *) wire send;
  (* anyseq *) wire send_mark;

  // Lane delays in cycles, chosen by the solver: uninitialized registers
  // that never load
  logic [3:0] delay_0;
  logic [3:0] delay_1;

  always @(posedge clk) begin
    delay_0 <= delay_0;
    delay_1 <= delay_1;
  end

  always @* assume (delay_0 <= SKEW && delay_1 <= SKEW);

  // The lanes are ACTIVE from reset, and the first word leaves two cycles
  // later, after the receiver has registered their state.
  logic [1:0] warm_reg;

  always @(posedge clk) begin
    if (!rst_n) warm_reg <= 2'd0;
    else if (warm_reg != 2'd2) warm_reg <= warm_reg + 2'd1;
  end

  wire sending = rst_n && send && (warm_reg == 2'd2);

  // TRANSMITTER
  // Lane 0 alone until the switch marker, which goes on both lanes, then
  // two words a lane per beat with marker beats at any beat. Both lanes
  // share one queue of words, so the words of a beat sit at the same index
  // on both lanes.
  logic               two_lanes_reg;
  logic [  KEY_W-1:0] key_reg;
  logic [COUNT_W-1:0] count_reg;
  logic [  PTR_W-1:0] wr_reg;
  logic [  PTR_W-1:0] switch_reg;  // index of the switch marker until lane 0 passes it
  logic [  PTR_W-1:0] rd_reg      [0:1];
  logic [TOKEN_W-1:0] queue       [0:QUEUE-1];
  logic [        2:0] put_num;
  logic [TOKEN_W-1:0] put_token   [0:3];
  wire                switch_now = sending && send_mark && !two_lanes_reg;

  always @* begin
    put_num = 3'd0;
    for (int slot = 0; slot < 4; slot++) put_token[slot] = '0;
    if (sending && send_mark) begin
      put_num      = 3'd1;
      put_token[0] = make_token(1'b1, 1'b1, key_reg, count_reg);
    end else if (sending && !two_lanes_reg) begin
      put_num = 3'd4;
      for (int slot = 0; slot < 4; slot++) put_token[slot] = make_token(1'b0, 1'b0, key_reg + slot, count_reg);
    end else if (sending) begin
      put_num = 3'd2;
      for (int slot = 0; slot < 2; slot++) put_token[slot] = make_token(1'b0, 1'b1, key_reg + slot, count_reg);
    end
  end

  wire [PTR_W-1:0] wr_next = wr_reg + put_num;

  always @(posedge clk) begin
    if (!rst_n) begin
      two_lanes_reg <= 1'b0;
      key_reg       <= '0;
      count_reg     <= '0;
      wr_reg        <= '0;
      switch_reg    <= '0;
    end else begin
      wr_reg <= wr_next;
      if (sending && send_mark) begin
        two_lanes_reg <= 1'b1;
        count_reg     <= count_reg + 1'b1;
      end else if (sending) begin
        key_reg <= key_reg + 3'd4;
      end
      // Once lane 0 has passed the switch marker, the index trails its read
      // pointer, so that it never falls a wrap of the pointers behind.
      if (switch_now) switch_reg <= wr_reg;
      else if (two_lanes_reg && $signed(rd_reg[0] - switch_reg) > 0) switch_reg <= rd_reg[0] - 1'b1;
    end
  end

  for (genvar entry = 0; entry < QUEUE; entry++) begin : g_queue
    wire [INDEX_W-1:0] slot = entry[INDEX_W-1:0] - wr_reg[INDEX_W-1:0];

    always @(posedge clk) begin
      if ({1'b0, slot} < {{(INDEX_W - 2) {1'b0}}, put_num}) queue[entry] <= put_token[slot[1:0]];
    end
  end

  // LINE
  // A lane sees the words written up to its delay ago. Lane 1 has no words
  // before the switch, so its read pointer follows the queue until then.
  logic [PTR_W-1:0] history_reg[1:SKEW];  // wr_reg one to SKEW cycles ago

  always @(posedge clk) begin
    history_reg[1] <= rst_n ? wr_reg : '0;
    for (int age = 2; age <= SKEW; age++) history_reg[age] <= rst_n ? history_reg[age-1] : '0;
  end

  function automatic [PTR_W-1:0] written_at(input [4:0] age);
    written_at = wr_reg;
    for (int past = 1; past <= SKEW; past++) begin
      if (age == past) written_at = history_reg[past];
    end
  endfunction

  // LANE FIFOS
  logic [      `YSL_NUM_LANES*3-1:0] ln_rx_avail;
  logic [`YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_rx_data;
  logic [`YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k;
  logic [      `YSL_NUM_LANES*3-1:0] ln_rx_pop;
  logic [               PTR_W-1:0] arrived  [0:1];
  logic signed [        PTR_W-1:0] visible  [0:1];
  logic [                     2:0] pop      [0:1];
  logic [                     2:0] avail    [0:1];
  logic [             TOKEN_W-1:0] token;
  logic [               KEY_W-1:0] lane_key;

  always @* begin
    arrived[0] = written_at({1'b0, delay_0});
    arrived[1] = written_at({1'b0, delay_1});
    ln_rx_avail = '0;
    ln_rx_data = '0;
    ln_rx_k = '0;
    for (int lane = 0; lane < 2; lane++) begin
      visible[lane] = distance(rd_reg[lane], arrived[lane]);
      avail[lane] = (visible[lane] < 0) ? 3'd0 : (visible[lane] > 4) ? 3'd4 : visible[lane][2:0];
      pop[lane] = ln_rx_pop[lane*3+:3];
      ln_rx_avail[lane*3+:3] = avail[lane];
      for (int slot = 0; slot < 4; slot++) begin
        token = queue[INDEX_W'(rd_reg[lane] + slot)];
        lane_key = key_of(token) + ((lane == 1) ? 2'd2 : 2'd0);
        if (is_mark(token)) begin
          ln_rx_data[lane*`YSL_BEAT_W+slot*32+:32] = {
            ~{`YSL_MARK_TAG, PAIR}, 4'd0, count_of(token), `YSL_MARK_TAG, PAIR, `YSL_KS_MARK
          };
          ln_rx_k[lane*`YSL_BEAT_K_W+slot*4+:4] = `YSL_K_CTRL;
        end else begin
          ln_rx_data[lane*`YSL_BEAT_W+slot*32+:32] = data_entry(lane_key);
          ln_rx_k[lane*`YSL_BEAT_K_W+slot*4+:4] = `YSL_K_DATA;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_reg[0] <= '0;
      rd_reg[1] <= '0;
    end else begin
      rd_reg[0] <= rd_reg[0] + pop[0];
      rd_reg[1] <= two_lanes_reg ? rd_reg[1] + pop[1] : switch_now ? wr_reg : wr_next;
    end
  end

  // DUT
  logic                        rx_beat_valid;
  logic [     `YSL_BEAT_W-1:0] rx_beat_data;
  logic [   `YSL_BEAT_K_W-1:0] rx_beat_k;
  logic [ `YSL_BEAT_WORDS-1:0] rx_beat_err;
  logic                        rx_break;
  logic                        mark_error;
  logic [`YSL_LANE_MASK_W-1:0] rx_set;

  ysl_bond_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_test_en   (1'b1),
      .link_reset   (1'b0),
      .lane_active  (PAIR),
      .first_set    (ONE),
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
  // The unbounded task defines BOND_FORMAL_QUEUE_LIMIT. The transmitter then
  // waits while the model holds QUEUE words of a lane, and the room check
  // becomes that assumption. The bounded task checks the room.
  logic rst_seen_reg;

  always @(posedge clk) rst_seen_reg <= rst_n;

  wire live = rst_n && rst_seen_reg;
  wire [PTR_W-1:0] queued = wr_reg - rd_reg[0];

  always @* begin
    if (live) begin
      order_kept : assert (keys_ok);
      break_has_cause : assert (!rx_break && !mark_error);
`ifdef BOND_FORMAL_QUEUE_LIMIT
      queue_limit : assume ({1'b0, queued} + put_num <= QUEUE);
`else
      queue_room : assert ({1'b0, queued} + put_num <= QUEUE);
`endif
      pop_arrived_0 : assert (visible[0] >= $signed({3'd0, pop[0]}));
      pop_arrived_1 : assert (pop[1] == 3'd0 || visible[1] >= $signed({3'd0, pop[1]}));
      pop_in_lanes : assert (ln_rx_pop[3*`YSL_NUM_LANES-1:6] == '0);
    end
  end

  // HELPER INVARIANTS
  // They tie the receiver's registers to the queue, so that the properties
  // are inductive. The reset cycles come first.
  wire boot = (start_reg == 2'd2) && !rst_seen_reg;

  always @* begin
    if (start_reg == 2'd1) reset_copies_low : assert (u_rx.reset_n == '0 && u_rx.link_copy == '0);
    if (start_reg != 2'd0) start_bound : assert (start_reg != 2'd3);
    if (boot) begin
      reset_state : assert (u_rx.reset_n == '0 && u_rx.aligned_reg && !u_rx.hunt_act_reg && u_rx.set_reg == ONE &&
          u_rx.pop_reg == '0 && u_rx.pop_valid_reg == '0 && u_rx.bypass_reg == '0 &&
          u_rx.fill_reg == '0 && u_rx.wait_reg == '0 && u_rx.dropped_reg == '0 && u_rx.awaited_reg == '0 &&
          u_rx.link_copy == '0 &&
          u_rx.set_check_reg == ONE && u_rx.set_pop_reg == ONE && u_rx.set_low_reg == ONE &&
          u_rx.one_lane_reg && u_rx.per_lane_reg == 3'd4 && u_rx.idle_reg == 2'd0 &&
          !u_rx.beat_valid_reg);
      reset_hot : assert (u_rx.pop_hot_reg[0] == 5'd1 && u_rx.pop_hot_reg[1] == 5'd1 &&
          u_rx.pop_hot_reg[2] == 5'd1 && u_rx.pop_hot_reg[3] == 5'd1);
      reset_wrapper : assert (wr_reg == '0 && rd_reg[0] == '0 && rd_reg[1] == '0 && warm_reg == '0 &&
          !two_lanes_reg && key_reg == '0 && count_reg == '0 && expect_reg == '0);
      for (int age = 1; age <= SKEW; age++) assert (history_reg[age] == '0);
    end
  end

  // Receiver state
  wire rx_one = (u_rx.set_reg == ONE);
  wire rx_two = (u_rx.set_reg == PAIR);
  wire [3:0] pop_valid = u_rx.pop_valid_reg;
  wire bypass = u_rx.bypass_reg[0];
  wire [2:0] fill = u_rx.fill_reg;
  wire [2:0] valid_words = {2'd0, pop_valid[0]} + {2'd0, pop_valid[1]} + {2'd0, pop_valid[2]} +
      {2'd0, pop_valid[3]};
  wire [KEY_W-1:0] taken = bypass ? 4 : {{(KEY_W - 3) {1'b0}}, fill} + valid_words;
  wire [PTR_W-1:0] head_0 = rd_reg[0] + pop[0];
  wire head_in_queue = (wr_reg != head_0);
  wire [TOKEN_W-1:0] head_token = queue[head_0[INDEX_W-1:0]];
  wire [KEY_W-1:0] head_key = head_in_queue ? key_of(head_token) : key_reg;
  wire [TOKEN_W-1:0] tail_token = queue[INDEX_W'(wr_reg - 1'b1)];
  wire [7:0] wait_count = u_rx.wait_reg;

  function automatic [15:0] source_of(input two, input [1:0] place);
    source_of = !two ? (16'd1 << place) : (16'd1 << ({place[1], 2'b00} + place[0]));
  endfunction

  always @* begin
    if (live) begin
      aligned : assert (u_rx.aligned_reg && !u_rx.hunt_act_reg && u_rx.reset_n == '1 &&
          u_rx.link_copy == '0);
      set_known : assert (rx_one || rx_two);
      set_copies : assert (u_rx.set_check_reg == u_rx.set_reg && u_rx.set_pop_reg == u_rx.set_reg &&
          u_rx.set_low_reg == ONE && u_rx.one_lane_reg == rx_one &&
          u_rx.per_lane_reg == (rx_two ? 3'd2 : 3'd4));
      for (int place = 0; place < 4; place++) begin
        assert (u_rx.source_reg[place] == source_of(rx_two, place[1:0]));
      end
      pop_hot : assert (u_rx.pop_hot_reg[0] == (5'd1 << pop[0]) && u_rx.pop_hot_reg[1] == (5'd1 << pop[1]) &&
          u_rx.pop_hot_reg[2] == 5'd1 && u_rx.pop_hot_reg[3] == 5'd1 && pop[0] <= 3'd4 && pop[1] <= 3'd4);
      pop_prefix : assert (pop_valid == 4'b0000 || pop_valid == 4'b0001 || pop_valid == 4'b0011 ||
          pop_valid == 4'b0111 || pop_valid == 4'b1111);
      bypass_copies : assert (u_rx.bypass_reg == {4{bypass}} &&
          (!bypass || (pop_valid == 4'b1111 && fill == 3'd0)));
      buffer_bound : assert (fill <= 3'd7 && u_rx.idle_reg != 2'd3);
      if (rx_two) two_lane_beats : assert ((pop_valid == 4'b0000 || pop_valid == 4'b1111) && head_key[1:0] == 2'd0);
      warm_bound : assert (warm_reg != 2'd3 && key_reg[1:0] == 2'd0);

      // words in the receiver carry the keys that follow the last one out
      for (int slot = 0; slot < 7; slot++) begin
        if (!bypass && slot < fill) assert (u_rx.slot_reg[slot] == data_entry(expect_next + slot));
      end
      for (int slot = 0; slot < 4; slot++) begin
        if (bypass || pop_valid[slot]) begin
          assert (u_rx.pop_entry_reg[slot*ENTRY_W+:ENTRY_W] ==
              data_entry(expect_next + (bypass ? 0 : fill) + slot));
        end
      end
      head_follows : assert (head_key == expect_next + taken);

      // the queue holds one lane-0 word stream that the transmitter state continues
      queue_bound : assert (queued <= QUEUE);
      if (queued != '0) begin
        tail_state : assert (next_key(tail_token) == key_reg && next_count(tail_token) == count_reg &&
            is_two(tail_token) == two_lanes_reg && share_end(tail_token));
      end
      for (int age = 1; age <= SKEW; age++) begin
        assert (PTR_W'(written_at(age - 1) - history_reg[age]) <= 4);
      end

      // lanes in step
      if (two_lanes_reg) begin
        switch_written : assert (distance(switch_reg, wr_reg) > 0 && distance(switch_reg, rd_reg[1]) >= 0);
        if (distance(rd_reg[0], switch_reg) >= 0) begin
          switch_marker : assert (is_mark(queue[switch_reg[INDEX_W-1:0]]) &&
              count_of(queue[switch_reg[INDEX_W-1:0]]) == '0);
        end
      end else begin
        lane_1_idle : assert (rd_reg[1] == wr_reg && pop[1] == 3'd0 && count_reg == '0);
      end
      if (rx_two) begin
        in_step : assert (two_lanes_reg && rd_reg[0] == rd_reg[1] && pop[0] == pop[1]);
      end else if (two_lanes_reg) begin
        before_switch : assert (rd_reg[1] == switch_reg && pop[1] == 3'd0 &&
            distance(head_0, switch_reg) >= 0);
      end

      // a marker waits at most for the skew of its partner
      if (wait_count != 8'd0) begin
        wait_bound : assert (pop[0] == 3'd0 && pop[1] == 3'd0 &&
            ((delay_0 + wait_count <= SKEW && distance(rd_reg[0], written_at(delay_0 + wait_count)) > 0) ||
             (rx_two && delay_1 + wait_count <= SKEW &&
              distance(rd_reg[1], written_at(delay_1 + wait_count)) > 0)));
      end
    end
  end

  for (genvar entry = 0; entry < QUEUE; entry++) begin : g_stream
    wire [INDEX_W-1:0] offset = entry[INDEX_W-1:0] - rd_reg[0][INDEX_W-1:0];
    wire [INDEX_W-1:0] next_entry = entry[INDEX_W-1:0] + 1'b1;
    wire [  PTR_W-1:0] position = rd_reg[0] + offset;

    always @* begin
      if (live && {2'b00, offset} < queued) begin
        stream_formed : assert (well_formed(queue[entry]) &&
            is_two(queue[entry]) == (two_lanes_reg && distance(switch_reg, position) >= 0));
        if ({2'b00, offset} + 1'b1 < queued) stream_follows : assert (follows(queue[entry], queue[next_entry]));
      end
    end
  end

  // A skewed switch to two lanes and a marker beat on them are reached. The
  // skew is two cycles, because a switch at the full skew lies beyond the
  // depth that the cover task reaches in its time limit.
  always @* begin
    if (live) begin
      switched_lane_1_late : cover (rx_set == PAIR && delay_1 == 4'd2 && delay_0 == 4'd0);
      switched_lane_0_late : cover (rx_set == PAIR && delay_0 == 4'd2 && delay_1 == 4'd0);
      delivered_after_mark : cover (rx_set == PAIR && count_reg == 2 && expect_reg == 8);
    end
  end

endmodule
