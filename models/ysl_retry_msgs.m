-- SIZES
const
  SEQ_MOD : 8;                         -- 3-bit sequence numbers
  WINDOW  : 3;                         -- SEQ_MOD / 2 - 1, as 63 for 128
  ITEMS   : 4;                         -- items A sends in one run
  INIT_SEQ: 5;                         -- snc_tx after link init, so the run wraps 7 to 0
  CAP     : 2;                         -- words in flight per direction

  -- Review rule for the receiver: a good word of polarity p_rx ends recovering.
  -- run_models.sh generates the model with both settings.
  CLEAR_ON_POLARITY: false;

type
  seq_t  : 0..SEQ_MOD-1;
  id_t   : 0..ITEMS;                   -- 0 means before the first item
  slot_t : 0..CAP-1;
  fill_t : 0..CAP;

  -- A to B words. A corrupted word is decided when B takes it.
  fwd_kind_t : enum { W_SDF, W_EDF, W_FCT, W_FULL, W_SIF, W_RETRY };
  fwd_t : record
    kind : fwd_kind_t;
    pol  : boolean;
    id   : id_t;                       -- sequence on the wire is seq_of(id)
  end;

  -- B to A words. A word that fails its CRC is ignored, so it is a loss here.
  back_kind_t : enum { W_ACK, W_NACK };
  back_t : record
    kind : back_kind_t;
    pol  : boolean;
    seq  : seq_t;
  end;

  fwd_chan_t : record
    count : fill_t;
    word  : array [slot_t] of fwd_t;
  end;

  back_chan_t : record
    count : fill_t;
    word  : array [slot_t] of back_t;
  end;

var
  -- SENDER A
  next_id      : id_t;                 -- last assigned item, snc_tx = seq_of(next_id)
  acked_id     : id_t;                 -- last acknowledged item
  p_tx         : boolean;
  in_frame     : boolean;              -- SDF sent, EDF not yet
  frame_replay : boolean;              -- the open frame is a replayed one
  replaying    : boolean;
  replay_id    : 0..ITEMS+1;           -- next item to replay
  retry_due    : boolean;              -- NACK or ACK timeout taken, waiting for a boundary

  -- RECEIVER B
  delivered    : id_t;                 -- snc_rx = seq_of(delivered)
  p_rx         : boolean;
  recovering   : boolean;
  open         : boolean;              -- frame open at the receiver
  ack_due      : boolean;
  nack_due     : boolean;

  -- CHANNELS
  a_to_b : fwd_chan_t;
  b_to_a : back_chan_t;

-- SEQUENCE ARITHMETIC
function seq_of(id : id_t) : seq_t;
begin
  return (INIT_SEQ + id) % SEQ_MOD;
end;

function ahead(s : seq_t; base : seq_t) : seq_t;
begin
  return (s + SEQ_MOD - base) % SEQ_MOD;
end;

function is_frame(id : id_t) : boolean;
begin
  -- frame, FCT, frame, frame, FCT, frame
  return id % 3 != 2;
end;

-- CHANNEL HELPERS
procedure send_fwd(kind : fwd_kind_t; pol : boolean; id : id_t);
begin
  assert a_to_b.count < CAP "send into a full channel";
  a_to_b.word[a_to_b.count].kind := kind;
  if kind = W_SDF then
    undefine a_to_b.word[a_to_b.count].pol;
  else
    a_to_b.word[a_to_b.count].pol := pol;
  end;
  if kind = W_EDF | kind = W_FCT | kind = W_FULL | kind = W_SIF then
    a_to_b.word[a_to_b.count].id := id;
  else
    undefine a_to_b.word[a_to_b.count].id;
  end;
  a_to_b.count := a_to_b.count + 1;
end;

procedure drop_fwd(slot : slot_t);
begin
  for i : slot_t do
    if i >= slot & i + 1 < a_to_b.count then
      a_to_b.word[i] := a_to_b.word[i + 1];
    end;
  end;
  a_to_b.count := a_to_b.count - 1;
  undefine a_to_b.word[a_to_b.count];
end;

procedure send_back(kind : back_kind_t; pol : boolean; seq : seq_t);
begin
  assert b_to_a.count < CAP "send into a full channel";
  b_to_a.word[b_to_a.count].kind := kind;
  b_to_a.word[b_to_a.count].pol := pol;
  b_to_a.word[b_to_a.count].seq := seq;
  b_to_a.count := b_to_a.count + 1;
end;

procedure drop_back(slot : slot_t);
begin
  for i : slot_t do
    if i >= slot & i + 1 < b_to_a.count then
      b_to_a.word[i] := b_to_a.word[i + 1];
    end;
  end;
  b_to_a.count := b_to_a.count - 1;
  undefine b_to_a.word[b_to_a.count];
end;

-- SENDER STATE
function at_boundary() : boolean;
begin
  return !in_frame;
end;

function blocked() : boolean;
begin
  return next_id < ITEMS & next_id - acked_id = WINDOW;
end;

procedure end_replay_if_done();
begin
  if replaying & !in_frame & replay_id > next_id then
    replaying := false;
    undefine replay_id;
  end;
end;

procedure take_ack(s : seq_t);
var step : seq_t;
begin
  step := ahead(s, seq_of(acked_id));
  acked_id := acked_id + step;
  -- Move the replay past freed items. A replayed frame already open finishes.
  if replaying & !retry_due & !in_frame then
    if replay_id <= acked_id then
      replay_id := acked_id + 1;
    end;
    end_replay_if_done();
  end;
end;

-- Polarity against p_tx of this step, then the sequence against acked .. snc_tx.
function feedback_valid(pol : boolean; s : seq_t) : boolean;
begin
  return pol = p_tx
       & ahead(s, seq_of(acked_id)) <= ahead(seq_of(next_id), seq_of(acked_id));
end;

-- RECEIVER STATE
procedure rx_error();
begin
  if !recovering then
    nack_due := true;
    p_rx := !p_rx;
    recovering := true;
  end;
end;

procedure end_recovery();
begin
  recovering := false;
  nack_due := false;
end;

-- Judge one sequenced item with good CRC.
procedure judge_item(pol : boolean; id : id_t);
var s, snc_rx : seq_t;
begin
  if pol != p_rx then
    return;                            -- stale
  end;
  if CLEAR_ON_POLARITY & recovering then
    end_recovery();
  end;
  s := seq_of(id);
  snc_rx := seq_of(delivered);
  if ahead(s, snc_rx) = 1 then
    assert id = delivered + 1 "accepted item out of order";
    delivered := delivered + 1;
    end_recovery();
    ack_due := true;
  elsif ahead(snc_rx, s) <= WINDOW - 1 then
    assert id <= delivered "duplicate that was never delivered";
    ack_due := true;
  elsif ahead(s, snc_rx) <= WINDOW then
    assert id > delivered + 1 "gap with nothing missing";
    rx_error();
  else
    error "sequence outside every receive range";
  end;
end;

-- FULL and SIF with good CRC.
procedure judge_marker(kind : fwd_kind_t; pol : boolean; id : id_t);
var s, snc_rx : seq_t;
begin
  if pol != p_rx then
    return;                            -- stale
  end;
  if CLEAR_ON_POLARITY & recovering then
    end_recovery();
  end;
  s := seq_of(id);
  snc_rx := seq_of(delivered);
  if s = snc_rx then
    assert id = delivered "valid marker with another item count";
    if kind = W_FULL then
      ack_due := true;
    end;
  elsif ahead(s, snc_rx) <= WINDOW then
    rx_error();                        -- gap
  else
    error "FULL or SIF behind snc_rx";
  end;
end;

-- SENDER RULES
rule "A starts a new item"
  !replaying & !retry_due & at_boundary() & next_id < ITEMS
  & next_id - acked_id < WINDOW & a_to_b.count < CAP
==>
begin
  if is_frame(next_id + 1) then
    send_fwd(W_SDF, p_tx, 0);
    in_frame := true;
    frame_replay := false;
  else
    next_id := next_id + 1;
    send_fwd(W_FCT, p_tx, next_id);
  end;
end;

-- A new frame finishes with the polarity it started with, even after a NACK.
rule "A ends a new frame"
  in_frame & !frame_replay & a_to_b.count < CAP
==>
begin
  next_id := next_id + 1;
  send_fwd(W_EDF, p_tx, next_id);
  in_frame := false;
  undefine frame_replay;
end;

rule "A sends RETRY"
  retry_due & (!in_frame | frame_replay) & a_to_b.count < CAP
==>
begin
  -- A replayed frame in progress is cut off here.
  in_frame := false;
  undefine frame_replay;
  p_tx := !p_tx;
  send_fwd(W_RETRY, p_tx, 0);
  retry_due := false;
  replaying := true;
  replay_id := acked_id + 1;
  end_replay_if_done();
end;

rule "A replays a word"
  replaying & !retry_due & a_to_b.count < CAP
  & (in_frame | replay_id <= next_id)
==>
begin
  if in_frame then
    send_fwd(W_EDF, p_tx, replay_id);
    in_frame := false;
    undefine frame_replay;
    replay_id := replay_id + 1;
    if replay_id <= acked_id then
      replay_id := acked_id + 1;
    end;
  elsif is_frame(replay_id) then
    send_fwd(W_SDF, p_tx, 0);
    in_frame := true;
    frame_replay := true;
  else
    send_fwd(W_FCT, p_tx, replay_id);
    replay_id := replay_id + 1;
  end;
  end_replay_if_done();
end;

-- Sent once when blocked and again at every FULL timeout, so at any time here.
rule "A sends FULL"
  !replaying & !retry_due & at_boundary() & blocked() & a_to_b.count < CAP
==>
begin
  send_fwd(W_FULL, p_tx, next_id);
end;

rule "A sends SIF"
  !replaying & !retry_due & at_boundary() & !blocked() & a_to_b.count < CAP
==>
begin
  send_fwd(W_SIF, p_tx, next_id);
end;

rule "A ACK timeout"
  acked_id < next_id & !retry_due
==>
begin
  retry_due := true;
end;

rule "A takes feedback"
  b_to_a.count > 0
==>
var w : back_t;
begin
  w := b_to_a.word[0];
  drop_back(0);
  if feedback_valid(w.pol, w.seq) then
    take_ack(w.seq);
    if w.kind = W_NACK then
      retry_due := true;
    end;
  end;
end;

-- RECEIVER RULES
rule "B takes a good word"
  a_to_b.count > 0
==>
var w : fwd_t;
begin
  w := a_to_b.word[0];
  drop_fwd(0);
  switch w.kind
  case W_SDF:
    if open then
      rx_error();                      -- framing error, the new frame stays open
    end;
    open := true;
  case W_EDF:
    if open then
      open := false;
      judge_item(w.pol, w.id);
    else
      rx_error();                      -- framing error
    end;
  case W_FCT:
    judge_item(w.pol, w.id);
  case W_FULL:
    judge_marker(W_FULL, w.pol, w.id);
  case W_SIF:
    if open then
      open := false;
      rx_error();                      -- framing error
    else
      judge_marker(W_SIF, w.pol, w.id);
    end;
  case W_RETRY:
    open := false;
    p_rx := w.pol;
    end_recovery();
  end;
end;

-- Bad CRC on a frame or FCT is an error. Bad CRC-8 on FULL, SIF or RETRY is
-- ignored, but a word of the RETRY type still discards an open frame.
rule "B takes a corrupted word"
  a_to_b.count > 0
==>
var w : fwd_t;
begin
  w := a_to_b.word[0];
  drop_fwd(0);
  switch w.kind
  case W_SDF:
    if open then
      open := false;
      rx_error();                      -- invalid word inside a frame
    end;
  case W_EDF:
    open := false;
    rx_error();
  case W_FCT:
    rx_error();
  case W_RETRY:
    open := false;
  else
  end;
end;

rule "B sees a lane break"
  true
==>
begin
  open := false;
  rx_error();
end;

rule "B sends NACK"
  nack_due & b_to_a.count < CAP
==>
begin
  -- Old polarity: p_rx toggled when recovering began.
  send_back(W_NACK, !p_rx, seq_of(delivered));
  nack_due := false;
end;

rule "B sends ACK"
  ack_due & !nack_due & b_to_a.count < CAP
==>
begin
  send_back(W_ACK, p_rx, seq_of(delivered));
  ack_due := false;
end;

rule "B NACK timeout"
  recovering & !nack_due
==>
begin
  nack_due := true;
end;

-- CHANNEL FAULTS
ruleset slot : slot_t do
  rule "A to B word lost"
    slot < a_to_b.count
  ==>
  begin
      drop_fwd(slot);
  end;

  rule "B to A word lost"
    slot < b_to_a.count
  ==>
  begin
      drop_back(slot);
  end;
end;

startstate
begin
  next_id := 0;
  acked_id := 0;
  p_tx := false;
  in_frame := false;
  undefine frame_replay;
  replaying := false;
  undefine replay_id;
  retry_due := false;

  delivered := 0;
  p_rx := false;
  recovering := false;
  open := false;
  ack_due := false;
  nack_due := false;

  a_to_b.count := 0;
  undefine a_to_b.word;
  b_to_a.count := 0;
  undefine b_to_a.word;
end;

-- INVARIANTS
invariant "A frees only items B has delivered"
  acked_id <= delivered;

invariant "B delivers only items A has sent"
  delivered <= next_id;

invariant "at most WINDOW items outstanding"
  next_id - acked_id <= WINDOW;

invariant "a pending NACK only while recovering"
  nack_due -> recovering;

liveness "every run can finish with all items delivered and acknowledged"
  delivered = ITEMS & acked_id = ITEMS & !recovering & !replaying & !retry_due;
