// Bond RX: marker deskew, lane-set switches, beat assembly and breaks.
`include "ysl_defs.vh"
module ysl_bond_rx (
    input wire clk,
    input wire rst_n,
    input wire cg_test_en,
    input wire link_reset,

    // lane health and the receive set
    input  wire [  `YSL_NUM_LANES-1:0] lane_active,
    input  wire [`YSL_LANE_MASK_W-1:0] first_set,
    output wire [`YSL_LANE_MASK_W-1:0] rx_set,

    // lanes
    input  wire [              `YSL_NUM_LANES*3-1:0] ln_rx_avail,
    input  wire [    `YSL_NUM_LANES*`YSL_BEAT_W-1:0] ln_rx_data,
    input  wire [  `YSL_NUM_LANES*`YSL_BEAT_K_W-1:0] ln_rx_k,
    input  wire [`YSL_NUM_LANES*`YSL_BEAT_WORDS-1:0] ln_rx_err,
    output wire [              `YSL_NUM_LANES*3-1:0] ln_rx_pop,

    // beats to rxchk
    output wire                       rx_beat_valid,
    output wire [    `YSL_BEAT_W-1:0] rx_beat_data,
    output wire [  `YSL_BEAT_K_W-1:0] rx_beat_k,
    output wire [`YSL_BEAT_WORDS-1:0] rx_beat_err,
    output wire                       rx_break,
    output wire                       mark_error
);

  localparam ENTRY_W = `YSL_WORD_W + `YSL_KFLAG_W + 1;
  localparam SLOTS = 7;
  localparam [`YSL_WORD_W+`YSL_KFLAG_W:0] NULL_ENTRY = {1'b0, `YSL_K_CTRL, `YSL_WORD_NULL};

  // A marker that waits for its partners on other lanes is given up once
  // WAIT_WORDS words have been dropped on one of the lanes it waits for, or
  // after WAIT_LIMIT waiting cycles (HUNT_LIMIT compare cycles while
  // hunting). The word bound covers the 16 words of skew, an extra word and
  // the four words at a lane head at every line rate, and keeps the FIFOs of
  // the held lanes from overflowing and losing the next marker. The hunting
  // bound of 100 core cycles covers 16 words at 1 Gb/s, and gives up a marker
  // whose count was damaged upward before the replay's marker beat with that
  // count arrives on a quiet line.
  localparam [4:0] WAIT_WORDS = 5'd24;
  localparam [7:0] WAIT_LIMIT = 8'd255;
  localparam [7:0] HUNT_LIMIT = 8'd50;

  // RESET COPIES
  // Copy 0 serves the alignment and pop state, 1 and 2 the receive set
  // copies, 2 to 4 the output stage.
  wire [4:0] reset_n;
  wire [2:0] link_copy;

  ysl_reset_copy #(
      .COPIES(5)
  ) u_reset_copy (
      .clk(clk),
      .d  (rst_n),
      .q  (reset_n)
  );

  ysl_reset_copy #(
      .COPIES(3)
  ) u_link_copy (
      .clk(clk),
      .d  (link_reset),
      .q  (link_copy)
  );

  function automatic [2:0] set_size;
    input [`YSL_LANE_MASK_W-1:0] set;
    begin
      set_size = {2'b00, set[0]} + {2'b00, set[1]} + {2'b00, set[2]} + {2'b00, set[3]};
    end
  endfunction

  function automatic legal_set;
    input [`YSL_LANE_MASK_W-1:0] set;
    begin
      case (set)
        4'b0001, 4'b0010, 4'b0100, 4'b1000: legal_set = 1'b1;
        4'b0011, 4'b0101, 4'b0110, 4'b1001, 4'b1010, 4'b1100: legal_set = 1'b1;
        4'b1111: legal_set = 1'b1;
        default: legal_set = 1'b0;
      endcase
    end
  endfunction

  function automatic [`YSL_LANE_MASK_W-1:0] lowest_lane;
    input [`YSL_LANE_MASK_W-1:0] pool;
    begin
      casez (pool)
        4'b???1: lowest_lane = 4'b0001;
        4'b??10: lowest_lane = 4'b0010;
        4'b?100: lowest_lane = 4'b0100;
        4'b1000: lowest_lane = 4'b1000;
        default: lowest_lane = 4'b0000;
      endcase
    end
  endfunction

  // Lane and slot, one-hot as lane*4+slot, that fill a place of the beat
  function automatic [15:0] place_source;
    input [`YSL_LANE_MASK_W-1:0] set;
    input [1:0] place;
    reg [1:0] rank;
    integer index;
    begin
      place_source = 16'd0;
      rank = 2'd0;
      for (index = 0; index < `YSL_NUM_LANES; index = index + 1) begin
        if (set[index]) begin
          case (set_size(
              set
          ))
            3'd4: if (rank == place) place_source[index*4] = 1'b1;
            3'd2: if (rank[0] == place[1]) place_source[index*4+{30'd0, place[0]}] = 1'b1;
            default: if (rank == 2'd0) place_source[index*4+{30'd0, place}] = 1'b1;
          endcase
          rank = rank + 2'd1;
        end
      end
    end
  endfunction

  // LANE HEADS
  // The pop leaves bond from a flop, so the lane consumes it one cycle
  // after the decision. The first pop_reg words at a lane head are the
  // ones going in this cycle, and the view of each lane starts after them.
  reg     [        `YSL_NUM_LANES*3-1:0] pop_reg;
  reg     [                         4:0] pop_hot_reg [0:`YSL_NUM_LANES-1];  // pop_reg one-hot
  reg     [`YSL_NUM_LANES*ENTRY_W*4-1:0] lane_entry;
  reg     [         `YSL_BEAT_WORDS-1:0] raw_present;
  reg     [         `YSL_BEAT_WORDS-1:0] raw_mark;
  reg     [         `YSL_BEAT_WORDS-1:0] raw_good;
  reg     [         `YSL_BEAT_WORDS-1:0] view_present[0:`YSL_NUM_LANES-1];
  reg     [         `YSL_BEAT_WORDS-1:0] view_mark   [0:`YSL_NUM_LANES-1];
  reg     [         `YSL_BEAT_WORDS-1:0] ordinary;
  reg     [          `YSL_NUM_LANES-1:0] has_word;
  reg     [          `YSL_NUM_LANES-1:0] head_mark;
  reg     [          `YSL_NUM_LANES-1:0] head_good;
  reg     [        `YSL_LANE_MASK_W-1:0] head_mask   [0:`YSL_NUM_LANES-1];
  reg     [                         7:0] head_count  [0:`YSL_NUM_LANES-1];
  reg     [                         2:0] run         [0:`YSL_NUM_LANES-1];
  reg     [          `YSL_NUM_LANES-1:0] share_ready;
  reg     [          `YSL_NUM_LANES-1:0] share_mark;
  reg     [             `YSL_WORD_W-1:0] word;
  reg     [                         2:0] avail;

  integer                                lane;
  integer                                slot;
  integer                                shift;

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      avail = ln_rx_avail[lane*3+:3];
      for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
        word = ln_rx_data[lane*`YSL_BEAT_W+slot*`YSL_WORD_W+:`YSL_WORD_W];
        raw_present[slot] = (slot < avail);
        raw_mark[slot] = (ln_rx_k[lane*`YSL_BEAT_K_W+slot*`YSL_KFLAG_W+:`YSL_KFLAG_W] == `YSL_K_CTRL) &&
            (word[7:0] == `YSL_KS_MARK);
        raw_good[slot] = raw_mark[slot] && !ln_rx_err[lane*`YSL_BEAT_WORDS+slot] &&
            (word[15:12] == `YSL_MARK_TAG) && (word[31:24] == ~word[15:8]);
        lane_entry[(lane*4+slot)*ENTRY_W+:ENTRY_W] = {
          ln_rx_err[lane*`YSL_BEAT_WORDS+slot],
          ln_rx_k[lane*`YSL_BEAT_K_W+slot*`YSL_KFLAG_W+:`YSL_KFLAG_W],
          word
        };
      end

      // view after the words being popped
      view_present[lane] = 4'd0;
      view_mark[lane]    = 4'd0;
      head_good[lane]    = 1'b0;
      head_mask[lane]    = 4'd0;
      head_count[lane]   = 8'd0;
      for (shift = 0; shift < `YSL_BEAT_WORDS; shift = shift + 1) begin
        if (pop_hot_reg[lane][shift]) begin
          word = ln_rx_data[lane*`YSL_BEAT_W+shift*`YSL_WORD_W+:`YSL_WORD_W];
          view_present[lane] = raw_present >> shift;
          view_mark[lane]    = raw_mark >> shift;
          head_good[lane]    = raw_present[shift] && raw_good[shift];
          head_mask[lane]    = word[11:8];
          head_count[lane]   = word[23:16];
        end
      end

      ordinary        = view_present[lane] & ~view_mark[lane];
      has_word[lane]  = view_present[lane][0];
      head_mark[lane] = view_present[lane][0] && view_mark[lane][0];
      casez (ordinary)
        4'b1111: run[lane] = 3'd4;
        4'b0111: run[lane] = 3'd3;
        4'b?011: run[lane] = 3'd2;
        4'b??01: run[lane] = 3'd1;
        default: run[lane] = 3'd0;
      endcase
    end
  end

  // SHARE CHECKS
  // Whether each lane holds its share of the next beat, and whether a marker
  // sits inside that share.
  reg [                2:0] per_lane_reg;
  reg [`YSL_BEAT_WORDS-1:0] share_ordinary;
  reg                       per_lane_one;
  reg                       per_lane_two;

  always @(*) begin
    per_lane_one = (per_lane_reg == 3'd1);
    per_lane_two = (per_lane_reg == 3'd2);
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      share_ordinary = view_present[lane] & ~view_mark[lane];
      share_ready[lane] = per_lane_one ? share_ordinary[0] :
          (per_lane_two ? (&share_ordinary[1:0]) : (&share_ordinary));
      share_mark[lane] = per_lane_one ? (view_present[lane][0] && view_mark[lane][0]) :
          (per_lane_two ? (|(view_present[lane][1:0] & view_mark[lane][1:0])) :
           (|(view_present[lane] & view_mark[lane])));
    end
  end

  // MARKER AGREEMENT, ALIGNED
  // The reference is the lowest lane of the set.
  reg                        aligned_reg;
  reg [  `YSL_NUM_LANES-1:0] active_prev_reg;
  reg [`YSL_LANE_MASK_W-1:0] set_reg;
  reg [`YSL_LANE_MASK_W-1:0] set_check_reg;
  reg [`YSL_LANE_MASK_W-1:0] set_pop_reg;
  reg [`YSL_LANE_MASK_W-1:0] set_low_reg;
  reg                        one_lane_reg;
  reg [                15:0] source_reg      [0:`YSL_BEAT_WORDS-1];
  reg [                 7:0] wait_reg;
  reg [  `YSL_NUM_LANES-1:0] agree;
  reg [`YSL_LANE_MASK_W-1:0] ref_mask;
  reg [                 7:0] ref_count;
  reg                        ref_legal;

  always @(*) begin
    ref_mask  = 4'd0;
    ref_count = 8'd0;
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (set_low_reg[lane]) begin
        ref_mask  = head_mask[lane];
        ref_count = head_count[lane];
      end
    end
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      agree[lane] = head_good[lane] && (head_mask[lane] == ref_mask) &&
          (head_count[lane] == ref_count);
    end
    ref_legal = legal_set(ref_mask) && ((ref_mask & ~lane_active) == 4'd0);
  end

  // MARKER AGREEMENT, HUNTING
  // A hunting receiver alternates between two cycles. In the first it
  // registers the marker at the head of every lane and pops only ordinary
  // words ahead of the markers. In the second those markers are still at the
  // heads, and it compares them and pops. The marker counts are compared a
  // cycle late to keep the modulo compares off the lane inputs.
  reg                            hunt_act_reg;
  reg     [  `YSL_NUM_LANES-1:0] hunt_mark_reg;
  reg     [  `YSL_NUM_LANES-1:0] hunt_good_reg;
  reg     [`YSL_LANE_MASK_W-1:0] hunt_mask_reg  [0:`YSL_NUM_LANES-1];
  reg     [                 7:0] hunt_count_reg [0:`YSL_NUM_LANES-1];
  reg     [  `YSL_NUM_LANES-1:0] older;
  reg     [  `YSL_NUM_LANES-1:0] hunt_agree;
  reg     [`YSL_LANE_MASK_W-1:0] hunt_ref_lane;
  reg     [`YSL_LANE_MASK_W-1:0] hunt_ref_mask;
  reg     [                 7:0] hunt_ref_count;
  reg                            hunt_ref_legal;
  reg     [                 7:0] distance;
  wire    [  `YSL_NUM_LANES-1:0] fresh;

  integer                        other;

  assign fresh = hunt_good_reg & ~older;

  always @(*) begin
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      older[lane] = 1'b0;
      for (other = 0; other < `YSL_NUM_LANES; other = other + 1) begin
        distance = hunt_count_reg[other] - hunt_count_reg[lane];
        if (hunt_good_reg[lane] && hunt_good_reg[other] && (distance != 8'd0) && !distance[7]) begin
          older[lane] = 1'b1;
        end
      end
    end
    hunt_ref_lane  = lowest_lane(fresh);
    hunt_ref_mask  = 4'd0;
    hunt_ref_count = 8'd0;
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (hunt_ref_lane[lane]) begin
        hunt_ref_mask  = hunt_mask_reg[lane];
        hunt_ref_count = hunt_count_reg[lane];
      end
    end
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      hunt_agree[lane] = hunt_good_reg[lane] && (hunt_mask_reg[lane] == hunt_ref_mask) &&
          (hunt_count_reg[lane] == hunt_ref_count);
    end
    hunt_ref_legal = legal_set(hunt_ref_mask) && ((hunt_ref_mask & ~lane_active) == 4'd0);
  end

  genvar hunt_lane;
  generate
    for (hunt_lane = 0; hunt_lane < `YSL_NUM_LANES; hunt_lane = hunt_lane + 1) begin : g_hunt
      always @(posedge clk) begin
        if (!aligned_reg && !hunt_act_reg) begin
          hunt_mark_reg[hunt_lane]  <= head_mark[hunt_lane];
          hunt_good_reg[hunt_lane]  <= head_good[hunt_lane] && head_mark[hunt_lane];
          hunt_mask_reg[hunt_lane]  <= head_mask[hunt_lane];
          hunt_count_reg[hunt_lane] <= head_count[hunt_lane];
        end
      end
    end
  endgenerate

  // POP DECISION
  reg                        first_reg;  // no word or marker taken since the reset
  reg [`YSL_NUM_LANES*3-1:0] pop;
  reg [                 3:0] out_valid;
  reg                        break_now;
  reg [  `YSL_NUM_LANES-1:0] foreign;
  reg                        bad_marker;
  reg                        take_set;
  reg [`YSL_LANE_MASK_W-1:0] take_mask;
  reg                        waiting;
  reg [`YSL_LANE_MASK_W-1:0] awaited;
  reg [  `YSL_NUM_LANES-1:0] awaited_reg;
  reg [                 4:0] dropped_reg;
  reg                        wait_over;
  reg [`YSL_LANE_MASK_W-1:0] group;
  reg [`YSL_LANE_MASK_W-1:0] joining;
  reg [                 2:0] take;

  always @(*) begin
    lane       = 0;
    pop        = {`YSL_NUM_LANES * 3{1'b0}};
    out_valid  = 4'd0;
    break_now  = 1'b0;
    bad_marker = 1'b0;
    take_set   = 1'b0;
    take_mask  = ref_mask;
    waiting    = 1'b0;
    awaited    = 4'd0;
    wait_over  = (wait_reg == WAIT_LIMIT) || (dropped_reg >= WAIT_WORDS);
    group      = set_check_reg | ref_mask;
    joining    = ref_mask & ~set_check_reg;
    take       = 3'd0;
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      foreign[lane] = head_good[lane] && !set_check_reg[lane] &&
          ((head_mask[lane] & set_check_reg) == 4'd0);
    end

    if (aligned_reg) begin
      // Words ahead of a marker on a lane outside the set are left over from
      // before it joined and are dropped.
      for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
        if (!set_pop_reg[lane] && has_word[lane] && !head_mark[lane]) begin
          pop[lane*3+:3] = run[lane];
        end
      end

      if (first_reg && (foreign != 4'd0)) begin
        // The far end chose another first set, so hunt for its marker
        break_now = 1'b1;

      end else if (!first_reg && ((set_check_reg & active_prev_reg & ~lane_active) != 4'd0)) begin
        break_now = 1'b1;

      end else if ((set_check_reg & head_mark) == set_check_reg) begin
        // A marker beat: every lane of the old and new set must agree
        if (((set_check_reg & ~agree) != 4'd0) || !ref_legal) begin
          break_now  = 1'b1;
          bad_marker = 1'b1;
        end else if ((joining & head_mark & ~agree) != 4'd0) begin
          break_now  = 1'b1;
          bad_marker = 1'b1;
        end else if ((joining & ~agree) != 4'd0) begin
          waiting   = 1'b1;
          awaited   = joining & ~agree;
          break_now = wait_over;
        end else begin
          take_set = 1'b1;
          for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
            if (group[lane]) begin
              pop[lane*3+:3] = 3'd1;
            end
          end
        end

      end else if ((set_check_reg & head_mark) != 4'd0) begin
        // A marker on some lanes of the set with words on others is out of line
        if ((set_check_reg & has_word & ~head_mark) != 4'd0) begin
          break_now  = 1'b1;
          bad_marker = 1'b1;
        end else begin
          waiting   = 1'b1;
          awaited   = set_check_reg & ~head_mark;
          break_now = wait_over;
        end

      end else if (one_lane_reg) begin
        // One lane: everything ahead of the next marker
        for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
          if (set_pop_reg[lane]) begin
            pop[lane*3+:3] = run[lane];
            take = run[lane];
          end
        end
        out_valid = 4'b1111 >> (3'd4 - take);

      end else begin
        // Several lanes: a marker inside a lane's share is out of line
        if ((set_pop_reg & share_mark) != 4'd0) begin
          break_now  = 1'b1;
          bad_marker = 1'b1;
        end else if ((set_pop_reg & ~share_ready) == 4'd0) begin
          out_valid = 4'b1111;
          for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
            if (set_pop_reg[lane]) begin
              pop[lane*3+:3] = per_lane_reg;
            end
          end
        end
      end

      if (break_now) begin
        pop = {`YSL_NUM_LANES * 3{1'b0}};
      end

    end else if (hunt_act_reg) begin
      // Hunting: drop ordinary words, bad and stale markers, and align once
      // every lane of the newest marker's mask has it at the head.
      take_mask = hunt_ref_mask;
      for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
        if (!hunt_mark_reg[lane] && has_word[lane] && !head_mark[lane]) begin
          pop[lane*3+:3] = run[lane];
        end else if (hunt_mark_reg[lane] &&
                     (!hunt_good_reg[lane] || older[lane] || !hunt_agree[lane])) begin
          pop[lane*3+:3] = 3'd1;
        end
      end
      if (fresh != 4'd0) begin
        if (!hunt_ref_legal || (wait_reg >= HUNT_LIMIT) || (dropped_reg >= WAIT_WORDS)) begin
          for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
            if (hunt_agree[lane]) begin
              pop[lane*3+:3] = 3'd1;
            end
          end
        end else if ((hunt_ref_mask & ~hunt_agree) == 4'd0) begin
          take_set = 1'b1;
          for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
            if (hunt_agree[lane]) begin
              pop[lane*3+:3] = 3'd1;
            end
          end
        end else begin
          waiting = 1'b1;
          awaited = hunt_ref_mask & ~hunt_agree;
        end
      end

    end else begin
      // Dropping in both hunting cycles lets a lane that held its marker
      // catch up with a 6.25 Gb/s line before the next marker beat.
      for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
        pop[lane*3+:3] = run[lane];
      end
    end

    if (link_copy[0]) begin
      pop       = {`YSL_NUM_LANES * 3{1'b0}};
      out_valid = 4'd0;
      break_now = 1'b0;
      take_set  = 1'b0;
    end
  end

  genvar pop_lane;
  generate
    for (pop_lane = 0; pop_lane < `YSL_NUM_LANES; pop_lane = pop_lane + 1) begin : g_pop
      always @(posedge clk) begin
        if (!reset_n[0]) begin
          pop_reg[pop_lane*3+:3] <= 3'd0;
          pop_hot_reg[pop_lane]  <= 5'b00001;
        end else begin
          pop_reg[pop_lane*3+:3] <= pop[pop_lane*3+:3];
          pop_hot_reg[pop_lane]  <= 5'b00001 << pop[pop_lane*3+:3];
        end
      end
    end
  endgenerate

  assign ln_rx_pop = pop_reg;

  // WAIT IN WORDS
  // The words popped in one cycle are counted in the next, from the pop
  // flops. A hunting receiver keeps the awaited lanes through its first
  // cycle, because it decides on the wait only in its compare cycles.
  reg [2:0] dropped;

  always @(*) begin
    dropped = 3'd0;
    for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
      if (awaited_reg[lane] && (pop_reg[lane*3+:3] > dropped)) begin
        dropped = pop_reg[lane*3+:3];
      end
    end
  end

  always @(posedge clk) begin
    if (!reset_n[0] || link_copy[0]) begin
      dropped_reg <= 5'd0;
      awaited_reg <= 4'd0;
    end else begin
      if (!aligned_reg && !hunt_act_reg) begin
        dropped_reg <= dropped_reg + {2'b00, dropped};
      end else if (waiting && !break_now) begin
        awaited_reg <= awaited;
        dropped_reg <= dropped_reg + {2'b00, dropped};
      end else begin
        awaited_reg <= 4'd0;
        dropped_reg <= 5'd0;
      end
    end
  end

  // BEAT MUX
  // An AND-OR mux from registered one-hot selects, so no select drives more
  // than one entry's worth of gates. The place of the set is moved by the
  // words being popped, and entries outside out_valid are never used.
  reg [ENTRY_W*4-1:0] out_entry;
  reg [         15:0] pick;

  always @(*) begin
    for (slot = 0; slot < `YSL_BEAT_WORDS; slot = slot + 1) begin
      out_entry[slot*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      for (lane = 0; lane < `YSL_NUM_LANES; lane = lane + 1) begin
        for (other = 0; other < `YSL_BEAT_WORDS; other = other + 1) begin
          pick[lane*4+other] = 1'b0;
          for (shift = 0; shift <= other; shift = shift + 1) begin
            pick[lane*4+other] = pick[lane*4+other] ||
                (source_reg[slot][lane*4+other-shift] && pop_hot_reg[lane][shift]);
          end
        end
      end
      for (lane = 0; lane < `YSL_NUM_LANES * 4; lane = lane + 1) begin
        out_entry[slot*ENTRY_W+:ENTRY_W] = out_entry[slot*ENTRY_W+:ENTRY_W] |
            (lane_entry[lane*ENTRY_W+:ENTRY_W] & {ENTRY_W{pick[lane]}});
      end
    end
  end

  // ALIGNMENT STATE
  // A link starts aligned on the first set alone, which needs no marker, and
  // follows it as lanes come and go until the first word or marker is taken.
  // Only a loss, a marker out of line or a first marker elsewhere starts the
  // hunt.
  wire follow = first_reg && (out_valid == 4'd0) && !take_set && !break_now;

  always @(posedge clk) begin
    if (!reset_n[0] || link_copy[0]) begin
      aligned_reg     <= 1'b1;
      hunt_act_reg    <= 1'b0;
      set_reg         <= first_set;
      wait_reg        <= 8'd0;
      active_prev_reg <= {`YSL_NUM_LANES{1'b0}};
    end else begin
      active_prev_reg <= lane_active;
      hunt_act_reg    <= !aligned_reg && !hunt_act_reg && !take_set;
      if (break_now) begin
        aligned_reg <= 1'b0;
      end else if (take_set) begin
        aligned_reg <= 1'b1;
        set_reg     <= take_mask;
      end else if (follow) begin
        set_reg <= first_set;
      end
      if (!aligned_reg && !hunt_act_reg) begin
        wait_reg <= wait_reg;
      end else if (waiting && !break_now && (wait_reg != WAIT_LIMIT)) begin
        wait_reg <= wait_reg + 8'd1;
      end else begin
        wait_reg <= 8'd0;
      end
    end
  end

  // SET COPIES
  // The receive set reaches every lane's pop and the beat mux, so each
  // consumer has its own registered copy, loaded together with set_reg. The
  // keep attribute stops synthesis from merging the copies back into one.
  wire set_clear = !reset_n[1] || link_copy[1];
  wire source_clear_last = !reset_n[2] || link_copy[2];
  wire set_first = set_clear || follow;
  wire [`YSL_LANE_MASK_W-1:0] set_load = set_first ? first_set : take_mask;
  wire [2:0] load_size = set_size(set_load);

  always @(posedge clk) begin
    if (set_clear) begin
      first_reg <= 1'b1;
    end else if ((out_valid != 4'd0) || take_set || break_now) begin
      first_reg <= 1'b0;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (set_first || (take_set && !break_now)) begin
      set_check_reg <= set_load;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (set_first || (take_set && !break_now)) begin
      set_pop_reg <= set_load;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (set_first || (take_set && !break_now)) begin
      set_low_reg  <= lowest_lane(set_load);
      one_lane_reg <= (load_size == 3'd1);
      per_lane_reg <= (load_size == 3'd4) ? 3'd1 : ((load_size == 3'd2) ? 3'd2 : 3'd4);
    end
  end

  genvar place;
  generate
    for (place = 0; place < `YSL_BEAT_WORDS; place = place + 1) begin : g_source
      wire source_clear = (place == `YSL_BEAT_WORDS - 1) ? source_clear_last : set_clear;
      wire source_first = source_clear || follow;
      wire [`YSL_LANE_MASK_W-1:0] source_load = source_first ? first_set : take_mask;

      (* keep *)
      always @(posedge clk) begin
        if (source_first || (take_set && !break_now)) begin
          source_reg[place] <= place_source(source_load, place);
        end
      end
    end
  endgenerate

  // POP STAGE
  reg [          3:0] pop_valid_reg;
  reg [ENTRY_W*4-1:0] pop_entry_reg;

  always @(posedge clk) begin
    if (!reset_n[0] || link_copy[0] || break_now) begin
      pop_valid_reg <= 4'd0;
    end else begin
      pop_valid_reg <= out_valid;
    end
  end

  always @(posedge clk) begin
    pop_entry_reg <= out_entry;
  end

  // ASSEMBLY BUFFER
  // A whole beat popped into an empty buffer goes straight to the output
  // stage, which saves a cycle whenever every lane of a set holds its
  // share. The select has a registered copy for each word of the beat.
  reg     [        3:0] bypass_reg;
  reg     [        2:0] fill_reg;
  reg     [        1:0] idle_reg;
  reg     [ENTRY_W-1:0] slot_reg     [0:SLOTS-1];
  reg     [ENTRY_W-1:0] slot_next    [0:SLOTS-1];
  reg     [        2:0] fill_next;
  reg     [        2:0] kept;
  reg     [        2:0] base;
  reg                   emit;
  reg                   emit_short;
  wire                  buffer_en;
  wire                  buffer_clk;

  integer               buffer_index;

  always @(*) begin
    emit       = (fill_reg >= 3'd4);
    emit_short = !emit && (fill_reg != 3'd0) && (idle_reg == 2'd2);
    base       = emit ? (fill_reg - 3'd4) : (emit_short ? 3'd0 : fill_reg);
    for (buffer_index = 0; buffer_index < SLOTS; buffer_index = buffer_index + 1) begin
      if (emit && (buffer_index + 4 < SLOTS)) begin
        slot_next[buffer_index] = slot_reg[buffer_index+4];
      end else begin
        slot_next[buffer_index] = slot_reg[buffer_index];
      end
    end
    kept = 3'd0;
    for (buffer_index = 0; buffer_index < 4; buffer_index = buffer_index + 1) begin
      if (pop_valid_reg[buffer_index] && !bypass_reg[0]) begin
        slot_next[base+kept] = pop_entry_reg[buffer_index*ENTRY_W+:ENTRY_W];
        kept = kept + 3'd1;
      end
    end
    fill_next = base + kept;
  end

  assign buffer_en = ((|pop_valid_reg) && !bypass_reg[0]) || emit || emit_short || !reset_n[0];

  genvar bypass_word;
  generate
    for (
        bypass_word = 0; bypass_word < `YSL_BEAT_WORDS; bypass_word = bypass_word + 1
    ) begin : g_bypass
      (* keep *)
      always @(posedge clk) begin
        if (!reset_n[0] || link_copy[0] || break_now) begin
          bypass_reg[bypass_word] <= 1'b0;
        end else begin
          bypass_reg[bypass_word] <= (fill_next == 3'd0) && (out_valid == 4'b1111);
        end
      end
    end
  endgenerate

  ysl_clock_gate #(
      .FLOPS(SLOTS * ENTRY_W)
  ) u_buffer_gate (
      .clk    (clk),
      .en     (buffer_en),
      .test_en(cg_test_en),
      .gclk   (buffer_clk)
  );

  always @(posedge buffer_clk) begin
    for (buffer_index = 0; buffer_index < SLOTS; buffer_index = buffer_index + 1) begin
      slot_reg[buffer_index] <= slot_next[buffer_index];
    end
  end

  // OUTPUT STAGE
  reg                       beat_valid_reg;
  reg [    `YSL_BEAT_W-1:0] beat_data_reg;
  reg [  `YSL_BEAT_K_W-1:0] beat_k_reg;
  reg [`YSL_BEAT_WORDS-1:0] beat_err_reg;
  reg                       break_reg;
  reg                       mark_error_reg;
  reg [        ENTRY_W-1:0] slot_entry;
  reg [    `YSL_BEAT_W-1:0] beat_data;
  reg [  `YSL_BEAT_K_W-1:0] beat_k;
  reg [`YSL_BEAT_WORDS-1:0] beat_err;

  always @(*) begin
    for (buffer_index = 0; buffer_index < `YSL_BEAT_WORDS; buffer_index = buffer_index + 1) begin
      slot_entry = (fill_reg > buffer_index[2:0]) ? slot_reg[buffer_index] : NULL_ENTRY;
      if (bypass_reg[buffer_index]) begin
        slot_entry = pop_entry_reg[buffer_index*ENTRY_W+:ENTRY_W];
      end
      beat_data[buffer_index*`YSL_WORD_W+:`YSL_WORD_W] = slot_entry[`YSL_WORD_W-1:0];
      beat_k[buffer_index*`YSL_KFLAG_W+:`YSL_KFLAG_W] = slot_entry[`YSL_WORD_W+:`YSL_KFLAG_W];
      beat_err[buffer_index] = slot_entry[ENTRY_W-1];
    end
  end

  always @(posedge clk) begin
    if (!reset_n[0] || link_copy[0] || break_now) begin
      fill_reg <= 3'd0;
      idle_reg <= 2'd0;
    end else begin
      fill_reg <= fill_next;
      if (|pop_valid_reg) begin
        idle_reg <= 2'd0;
      end else if (idle_reg != 2'd2) begin
        idle_reg <= idle_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!reset_n[2]) begin
      beat_valid_reg <= 1'b0;
      beat_k_reg     <= {`YSL_BEAT_K_W{1'b0}};
      beat_err_reg   <= {`YSL_BEAT_WORDS{1'b0}};
      break_reg      <= 1'b0;
      mark_error_reg <= 1'b0;
    end else begin
      beat_valid_reg <= (emit || emit_short || bypass_reg[0]) && !link_copy[2] && !break_now;
      beat_k_reg     <= beat_k;
      beat_err_reg   <= beat_err;
      break_reg      <= break_now && !link_copy[2] && !first_reg;
      mark_error_reg <= bad_marker && !link_copy[2];
    end
  end

  // The received words are reset too, so that rxchk sees known words
  // from the first cycle after reset.
  always @(posedge clk) begin
    if (!reset_n[3]) begin
      beat_data_reg[`YSL_BEAT_W/2-1:0] <= {`YSL_BEAT_W / 2{1'b0}};
    end else begin
      beat_data_reg[`YSL_BEAT_W/2-1:0] <= beat_data[`YSL_BEAT_W/2-1:0];
    end
  end

  always @(posedge clk) begin
    if (!reset_n[4]) begin
      beat_data_reg[`YSL_BEAT_W-1:`YSL_BEAT_W/2] <= {`YSL_BEAT_W / 2{1'b0}};
    end else begin
      beat_data_reg[`YSL_BEAT_W-1:`YSL_BEAT_W/2] <= beat_data[`YSL_BEAT_W-1:`YSL_BEAT_W/2];
    end
  end

  assign rx_set        = set_reg;
  assign rx_beat_valid = beat_valid_reg;
  assign rx_beat_data  = beat_data_reg;
  assign rx_beat_k     = beat_k_reg;
  assign rx_beat_err   = beat_err_reg;
  assign rx_break      = break_reg;
  assign mark_error    = mark_error_reg;

endmodule
