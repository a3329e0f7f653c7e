// Line encoder, beat packer and receive-rule reference model for the rxchk unit test.
package rxchk_tb_pkg;

  // LINE ELEMENTS
  typedef struct packed {
    bit        brk;   // break from the lanes, no word
    bit        err;   // code error
    bit [3:0]  k;
    bit [31:0] w;
  } elem_t;

  typedef struct packed {
    bit         valid;
    bit         brk;
    bit [3:0]   err;
    bit [15:0]  k;
    bit [127:0] data;
  } beat_t;

  typedef struct packed {
    bit [2:0]  chan;
    bit [3:0]  tag;
    bit [31:0] data;
  } rxword_t;

  typedef struct packed {
    bit       nack;
    bit       pol;
    bit [6:0] seq;
  } fb_t;

  localparam bit [3:0] T_SIF = 4'h1, T_ACK = 4'h2, T_NACK = 4'h3, T_FULL = 4'h4, T_RETRY = 4'h5,
                       T_FCT = 4'h6, T_LREQ = 4'h8, T_LACK = 4'h9, T_LFAIL = 4'hA;

  localparam int K_NONE = 0, K_DATA = 1, K_BC = 2, K_IDLE = 3;

  // CRC
  function automatic bit [15:0] crc16_bytes(bit [7:0] bytes[$]);
    bit [15:0] crc = 16'hFFFF;
    foreach (bytes[i]) begin
      for (int b = 7; b >= 0; b--) begin
        bit fb = crc[15] ^ bytes[i][b];
        crc = {crc[14:0], 1'b0};
        if (fb) crc ^= 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic bit [7:0] crc8_bytes(bit [7:0] b1, bit [7:0] b2);
    bit [7:0] crc = 8'hFF;
    bit [7:0] bytes[2] = '{b1, b2};
    foreach (bytes[i]) begin
      for (int b = 7; b >= 0; b--) begin
        bit fb = crc[7] ^ bytes[i][b];
        crc = {crc[6:0], 1'b0};
        if (fb) crc ^= 8'h07;
      end
    end
    return crc;
  endfunction

  function automatic void push_word_bytes(ref bit [7:0] bytes[$], input bit [31:0] w);
    for (int i = 0; i < 4; i++) bytes.push_back(w[i*8+:8]);
  endfunction

  // WORD BUILDERS
  function automatic elem_t data_word(bit [31:0] w);
    return '{brk: 0, err: 0, k: 4'b0000, w: w};
  endfunction

  function automatic elem_t ctrl_word(bit [31:0] w);
    return '{brk: 0, err: 0, k: 4'b0001, w: w};
  endfunction

  function automatic elem_t null_word();
    return ctrl_word(32'h0000_001C);
  endfunction

  function automatic elem_t scw(bit [3:0] typ, bit [3:0] arg, bit pol, bit [6:0] seq);
    bit [7:0] b1 = {typ, arg};
    bit [7:0] b2 = {pol, seq};
    return ctrl_word({crc8_bytes(b1, b2), b2, b1, 8'h5C});
  endfunction

  function automatic elem_t break_elem();
    return '{brk: 1, err: 0, k: 4'b0000, w: 32'd0};
  endfunction

  // SEQUENCED ITEMS
  class item_c;
    int kind;  // 0 data, 1 broadcast, 2 FCT
    bit [3:0] chan;
    bit [31:0] data[$];
    bit [3:0] tag[$];
    bit [63:0] msg;
    bit [6:0] seq;

    function automatic void build(bit pol, ref elem_t out[$]);
      bit [7:0] bytes[$];
      bit [15:0] crc;
      bit [31:0] w;
      if (kind == 2) begin
        out.push_back(scw(T_FCT, chan, pol, seq));
        return;
      end
      if (kind == 0) begin
        w = {8'h00, 5'd0, chan[2:0], 8'h01, 8'h1C};
        out.push_back(ctrl_word(w));
        push_word_bytes(bytes, w);
        foreach (data[i]) begin
          out.push_back(data_word(data[i]));
          push_word_bytes(bytes, data[i]);
          if (tag[i][3]) begin
            w = {8'h00, tag[i][2], 4'd0, {1'b0, tag[i][1:0]} + 3'd1, 8'h03, 8'h1C};
            out.push_back(ctrl_word(w));
            push_word_bytes(bytes, w);
          end
        end
        bytes.push_back(8'hFB);
        bytes.push_back({pol, seq});
        crc = crc16_bytes(bytes);
        out.push_back(ctrl_word({crc[7:0], crc[15:8], pol, seq, 8'hFB}));
      end else begin
        w = 32'h0000_021C;
        out.push_back(ctrl_word(w));
        push_word_bytes(bytes, w);
        out.push_back(data_word(msg[31:0]));
        push_word_bytes(bytes, msg[31:0]);
        out.push_back(data_word(msg[63:32]));
        push_word_bytes(bytes, msg[63:32]);
        bytes.push_back(8'hFD);
        bytes.push_back({pol, seq});
        crc = crc16_bytes(bytes);
        out.push_back(ctrl_word({crc[7:0], crc[15:8], pol, seq, 8'hFD}));
      end
    endfunction
  endclass

  function automatic void idle_frame(bit pol, bit [6:0] seq, ref elem_t out[$]);
    bit [31:0] lfsr = 32'hACE1_2468;
    out.push_back(scw(T_SIF, 4'd0, pol, seq));
    for (int i = 0; i < 3; i++) begin
      out.push_back(data_word(lfsr));
      lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
    end
  endfunction

  // BEAT PACKER
  // Conforming beats hold at most one CRC-8 word and one frame end. With
  // rule_break set, some beats ignore both rules.
  class packer_c;
    int null_pct = 10;
    int idle_pct = 5;
    int rule_break_pct = 0;
    beat_t beats[$];

    function automatic bit is_scw(elem_t e);
      return !e.brk && e.k == 4'b0001 && e.w[7:0] == 8'h5C;
    endfunction

    function automatic bit is_end(elem_t e);
      return !e.brk && e.k == 4'b0001 && (e.w[7:0] == 8'hFB || e.w[7:0] == 8'hFD);
    endfunction

    function automatic void pack(ref elem_t in[$]);
      int pos = 0;
      int slot;
      int scws;
      int ends;
      bit loose;
      bit pend_brk = 0;
      beat_t b;
      while (pos < in.size()) begin
        if ($urandom_range(99) < idle_pct) begin
          b = '0;
          beats.push_back(b);
        end
        b = '0;
        b.valid = 1;
        b.brk = pend_brk;
        pend_brk = 0;
        scws = 0;
        ends = 0;
        loose = ($urandom_range(99) < rule_break_pct);
        slot = 0;
        while (slot < 4) begin
          if (pos >= in.size()) break;
          if (in[pos].brk) begin
            if (slot == 0 && !b.brk) begin
              b.brk = 1;
              pos++;
              continue;
            end
            break;
          end
          if ($urandom_range(99) < null_pct) begin
            b.data[slot*32+:32] = 32'h0000_001C;
            b.k[slot*4+:4] = 4'b0001;
            slot++;
            continue;
          end
          if (!loose && ((is_scw(in[pos]) && scws > 0) || (is_end(in[pos]) && ends > 0))) break;
          if (is_scw(in[pos])) scws++;
          if (is_end(in[pos])) ends++;
          b.data[slot*32+:32] = in[pos].w;
          b.k[slot*4+:4] = in[pos].k;
          b.err[slot] = in[pos].err;
          pos++;
          slot++;
        end
        for (; slot < 4; slot++) begin
          b.data[slot*32+:32] = 32'h0000_001C;
          b.k[slot*4+:4] = 4'b0001;
        end
        beats.push_back(b);
      end
    endfunction
  endclass

  // REFERENCE MODEL
  // Applies the receive rules of the interface specification word by word
  // in wire order. It knows nothing of the pipeline or the hold buffer.
  class model_c;
    // receiver state
    bit p;
    bit rec;
    bit [6:0] snc;

    // open frame
    int kind;
    bit bad;
    int cnt;
    bit last_data;
    bit [2:0] chan;
    bit [7:0] bytes[$];
    rxword_t fwords[$];
    bit [31:0] bc[2];

    // expected results
    rxword_t exp_words[$];
    bit [63:0] exp_bc[$];
    bit [3:0] exp_fct[$];
    fb_t exp_fb[$];
    bit [7:0] exp_lctl[$];
    bit [7:0] exp_nack[$];
    bit nack_optional[$];  // recovering ended so soon that the NACK may be withdrawn
    int nack_word;
    bit [7:0] states[$];
    int last_reason_state = -1;
    int reasons;
    int frames_ok, bc_ok, fct_ok, retry_rx;
    int crc_err;  // bad CRC-16 or CRC-8, and frames damaged by invalid words

    function new();
      states.push_back(8'h00);
    endfunction

    function automatic void note_state();
      if (states[$] != {p, snc}) states.push_back({p, snc});
    endfunction

    function automatic void ack_reason();
      reasons++;
      last_reason_state = states.size() - 1;
    endfunction

    bit debug;
    int words_in;

    function automatic void error();
      if (debug) $display("model: error after %0d words, rec %0d kind %0d cnt %0d", words_in, rec, kind, cnt);
      if (!rec) begin
        exp_nack.push_back({p, snc});
        nack_optional.push_back(0);
        nack_word = words_in;
        p = !p;
        rec = 1;
        note_state();
      end
    endfunction

    function automatic void discard();
      kind = K_NONE;
      fwords.delete();
      bytes.delete();
    endfunction

    // A NACK still due when recovering ends is withdrawn. The pipeline and
    // the txfrm stand-in send it within a few cycles, at most four words each.
    function automatic void end_recovering();
      if (rec && exp_nack.size() > 0 && words_in - nack_word <= 16) nack_optional[$] = 1;
      rec = 0;
    endfunction

    // 0 accepted, 1 duplicate, 2 gap, 3 stale
    function automatic int sequenced(bit pol, bit [6:0] seq);
      bit [6:0] d;
      if (rec && pol == p) end_recovering();
      d = seq - snc;
      if (pol != p) return 3;
      if (d == 1) begin
        snc = seq;
        note_state();
        return 0;
      end
      if (d == 0 || d >= 66) begin
        ack_reason();
        return 1;
      end
      error();
      return 2;
    endfunction

    function automatic void frame_end(bit is_bc, bit [31:0] w);
      bit [15:0] crc;
      bytes.push_back(w[7:0]);
      bytes.push_back(w[15:8]);
      crc = crc16_bytes(bytes);
      if (crc != {w[23:16], w[31:24]}) begin
        crc_err++;
        error();
      end else if (sequenced(w[15], w[14:8]) == 0) begin
        if (is_bc) begin
          exp_bc.push_back({bc[1], bc[0]});
          if (debug) $display("model: broadcast %0d accepted at word %0d seq %0d: %h", exp_bc.size() - 1, words_in, w[14:8], {bc[1], bc[0]});
          bc_ok++;
        end else begin
          foreach (fwords[i]) exp_words.push_back(fwords[i]);
          frames_ok++;
        end
        ack_reason();
      end
      discard();
    endfunction

    function automatic void control(bit [31:0] w);
      bit [3:0] typ = w[15:12];
      bit [3:0] arg = w[11:8];
      bit pol = w[23];
      bit [6:0] seq = w[22:16];
      bit [6:0] d;
      if (typ == T_SIF) begin
        if ((kind == K_DATA || kind == K_BC) && !bad) error();
        discard();
        kind = K_IDLE;
        bad = 0;
        cnt = 0;
      end else if (typ == T_RETRY) begin
        discard();
      end
      if (crc8_bytes(w[15:8], w[23:16]) != w[31:24]) begin
        crc_err++;
        if (typ == T_FCT) error();
        return;
      end
      case (typ)
        T_FCT: begin
          if (sequenced(pol, seq) == 0) begin
            if (arg <= 8) exp_fct.push_back(arg);
            fct_ok++;
            // an accepted token makes an ACK due after the ACK delay
            ack_reason();
          end
        end
        T_FULL, T_SIF: begin
          if (rec && pol == p) end_recovering();
          d = seq - snc;
          if (pol == p && d == 0) begin
            if (typ == T_FULL) ack_reason();
          end else if (pol == p && d <= 63) begin
            error();
          end
        end
        T_RETRY: begin
          p = pol;
          if (rec) end_recovering();
          retry_rx++;
          note_state();
        end
        T_ACK, T_NACK: exp_fb.push_back('{nack: typ == T_NACK, pol: pol, seq: seq});
        default: exp_lctl.push_back({typ, arg});
      endcase
    endfunction

    function automatic void put(elem_t e);
      bit [31:0] w = e.w;
      words_in++;
      if (debug && words_in > 390 && words_in < 405) $display("model: word %0d brk %0d err %0d k %h w %h", words_in, e.brk, e.err, e.k, e.w);
      if (e.brk) begin
        error();
        discard();
        return;
      end

      // invalid words
      if (e.err || !(e.k == 4'b0000 || e.k == 4'b0001) ||
          (e.k == 4'b0001 && !(w[7:0] == 8'h1C && w[15:8] <= 8'h03 &&
                               !(w[15:8] == 8'h01 && w[23:16] > 7) &&
                               !(w[15:8] == 8'h03 && !(w[18:16] >= 1 && w[18:16] <= 4)) ||
                               w[7:0] == 8'hFB || w[7:0] == 8'hFD ||
                               (w[7:0] == 8'h5C && w[15:12] inside {T_SIF, T_ACK, T_NACK, T_FULL,
                                T_RETRY, T_FCT, T_LREQ, T_LACK, T_LFAIL})))) begin
        if ((kind == K_DATA || kind == K_BC) && !bad) begin
          crc_err++;
          error();
          bad = 1;
        end else if (kind == K_IDLE) begin
          if (!bad) crc_err++;
          error();
          bad = 1;
          cnt++;
          if (cnt == 3) kind = K_NONE;
        end
        return;
      end

      if (e.k == 4'b0000) begin
        case (kind)
          K_NONE: error();
          K_IDLE: begin
            cnt++;
            if (cnt == 3) kind = K_NONE;
          end
          K_DATA: begin
            if (!bad) begin
              if (cnt == 64) begin
                error();
                bad = 1;
              end else begin
                fwords.push_back('{chan: chan, tag: 4'b0011, data: w});
                push_word_bytes(bytes, w);
                cnt++;
                last_data = 1;
              end
            end
          end
          K_BC: begin
            if (!bad) begin
              if (cnt == 2) begin
                error();
                bad = 1;
              end else begin
                bc[cnt] = w;
                push_word_bytes(bytes, w);
                cnt++;
              end
            end
          end
        endcase
        return;
      end

      case (w[7:0])
        8'h1C: begin
          case (w[15:8])
            8'h00: ;
            8'h03: begin
              if (kind == K_DATA && !bad && last_data) begin
                fwords[$].tag = {1'b1, w[23], w[17:16] - 2'd1};
                push_word_bytes(bytes, w);
                last_data = 0;
              end else if ((kind == K_DATA || kind == K_BC) && !bad) begin
                error();
                bad = 1;
              end else if (kind == K_NONE || kind == K_IDLE) begin
                error();
                kind = K_NONE;
              end
            end
            default: begin
              if ((kind == K_DATA || kind == K_BC) && !bad) error();
              discard();
              kind = (w[15:8] == 8'h01) ? K_DATA : K_BC;
              bad = 0;
              cnt = 0;
              last_data = 0;
              chan = w[18:16];
              push_word_bytes(bytes, w);
            end
          endcase
        end
        8'hFB: begin
          if (kind == K_DATA && !bad && cnt > 0) frame_end(0, w);
          else begin
            if (!(kind == K_DATA && bad)) error();
            discard();
          end
        end
        8'hFD: begin
          if (kind == K_BC && !bad && cnt == 2) frame_end(1, w);
          else begin
            if (!(kind == K_BC && bad)) error();
            discard();
          end
        end
        default: control(w);
      endcase
    endfunction
  endclass

endpackage
