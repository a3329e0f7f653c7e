-- SIZES
const
  SEQ_MOD : 8;
  WINDOW  : 3;
  SEQTAB  : 4;                         -- entries, indexed by sequence modulo SEQTAB
  ITEMS   : 4;
  INIT_SEQ: 5;
  DATA_DEPTH  : 4;                     -- data store entries, two frames
  TOKEN_DEPTH : 2;                     -- token store entries
  FWD_CAP : 1;                         -- words in flight to the receiver
  BACK_CAP: 2;                         -- feedback words in flight

  -- Start a replay from the seq table entry of acked rather than from the
  -- free pointers, which layer 2 updates one cycle after layer 1 takes an ACK.
  REPLAY_FROM_TABLE: true;

type
  seq_t    : 0..SEQ_MOD-1;
  id_t     : 0..ITEMS;
  fwd_slot_t  : 0..FWD_CAP-1;
  back_slot_t : 0..BACK_CAP-1;
  tab_t    : 0..SEQTAB-1;
  dptr_t   : 0..2*DATA_DEPTH-1;        -- store pointers carry a wrap bit
  tptr_t   : 0..2*TOKEN_DEPTH-1;
  daddr_t  : 0..DATA_DEPTH-1;
  taddr_t  : 0..TOKEN_DEPTH-1;
  store_t  : enum { ST_DATA, ST_TOKEN };

  data_entry_t : record
    is_end : boolean;                  -- SDF entry or end entry holding the sequence
    id     : id_t;                     -- item whose word this is
  end;

  tab_entry_t : record
    store      : store_t;
    data_after : dptr_t;               -- store write pointers after this item
    token_after: tptr_t;
  end;

  fwd_kind_t : enum { W_SDF, W_EDF, W_FCT, W_SIF, W_RETRY };
  fwd_t : record
    kind : fwd_kind_t;
    pol  : boolean;
    id   : id_t;
  end;

  back_kind_t : enum { W_ACK, W_NACK };
  back_t : record
    kind : back_kind_t;
    pol  : boolean;
    seq  : seq_t;
  end;

  feedback_t : record
    valid : boolean;
    pol   : boolean;
    seq   : seq_t;
  end;

var
  -- TRANSMIT SEQUENCING (txfrm side)
  next_id      : id_t;                 -- snc_tx = seq_of(next_id)
  p_tx         : boolean;
  in_frame     : boolean;              -- SDF sent, end not yet
  frame_replay : boolean;
  retry_req    : boolean;              -- from layer 1, served at a frame boundary

  -- STORES AND SEQ TABLE
  data_store  : array [daddr_t] of data_entry_t;
  token_store : array [taddr_t] of id_t;
  data_wr, data_free   : dptr_t;
  token_wr, token_free : tptr_t;
  seq_table   : array [tab_t] of tab_entry_t;

  -- REPLAY
  replaying  : boolean;
  replay_id  : 0..ITEMS+1;             -- item the replay is on, its sequence picks the table entry
  data_rd    : dptr_t;
  token_rd   : tptr_t;

  -- LAYER 1 AND PENDING FEEDBACK
  acked_id   : id_t;
  l1_busy    : boolean;                -- the cycle after a take
  free_due   : boolean;                -- layer 2 frees up to acked next cycle
  pend_ack   : feedback_t;
  pend_nack  : feedback_t;
  pend_nack_first : boolean;           -- both held and the NACK arrived first

  -- RECEIVER JUDGE
  delivered  : id_t;
  p_rx       : boolean;
  recovering : boolean;
  open       : boolean;
  ack_due    : boolean;
  nack_due   : boolean;

  -- LINK
  a_to_b : record count : 0..FWD_CAP; word : array [fwd_slot_t] of fwd_t; end;
  b_to_a : record count : 0..BACK_CAP; word : array [back_slot_t] of back_t; end;


-- ARITHMETIC
function seq_of(id : id_t) : seq_t;
begin
  return (INIT_SEQ + id) % SEQ_MOD;
end;

function ahead(s : seq_t; base : seq_t) : seq_t;
begin
  return (s + SEQ_MOD - base) % SEQ_MOD;
end;

function tab_of(id : id_t) : tab_t;
begin
  return seq_of(id) % SEQTAB;
end;

function is_frame(id : id_t) : boolean;
begin
  return id % 3 != 2;
end;

function dused(wr : dptr_t; rd : dptr_t) : 0..2*DATA_DEPTH-1;
begin
  return (wr + 2*DATA_DEPTH - rd) % (2*DATA_DEPTH);
end;

function tused(wr : tptr_t; rd : tptr_t) : 0..2*TOKEN_DEPTH-1;
begin
  return (wr + 2*TOKEN_DEPTH - rd) % (2*TOKEN_DEPTH);
end;

-- LINK HELPERS
procedure send_fwd(kind : fwd_kind_t; pol : boolean; id : id_t);
begin
  assert a_to_b.count < FWD_CAP "send into a full link";
  a_to_b.word[a_to_b.count].kind := kind;
  if kind = W_SDF then
    undefine a_to_b.word[a_to_b.count].pol;
  else
    a_to_b.word[a_to_b.count].pol := pol;
  end;
  if kind = W_EDF | kind = W_FCT | kind = W_SIF then
    a_to_b.word[a_to_b.count].id := id;
  else
    undefine a_to_b.word[a_to_b.count].id;
  end;
  a_to_b.count := a_to_b.count + 1;
end;

procedure pop_fwd();
begin
  for i : fwd_slot_t do
    if i + 1 < a_to_b.count then
      a_to_b.word[i] := a_to_b.word[i + 1];
    end;
  end;
  a_to_b.count := a_to_b.count - 1;
  undefine a_to_b.word[a_to_b.count];
end;

procedure send_back(kind : back_kind_t; pol : boolean; seq : seq_t);
begin
  assert b_to_a.count < BACK_CAP "send into a full link";
  b_to_a.word[b_to_a.count].kind := kind;
  b_to_a.word[b_to_a.count].pol := pol;
  b_to_a.word[b_to_a.count].seq := seq;
  b_to_a.count := b_to_a.count + 1;
end;

procedure pop_back();
begin
  for i : back_slot_t do
    if i + 1 < b_to_a.count then
      b_to_a.word[i] := b_to_a.word[i + 1];
    end;
  end;
  b_to_a.count := b_to_a.count - 1;
  undefine b_to_a.word[b_to_a.count];
end;

-- RECEIVER JUDGE, with the rule that polarity p_rx ends recovering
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

procedure judge_item(pol : boolean; id : id_t);
var s, snc_rx : seq_t;
begin
  if pol != p_rx then
    return;
  end;
  end_recovery();
  s := seq_of(id);
  snc_rx := seq_of(delivered);
  if ahead(s, snc_rx) = 1 then
    assert id = delivered + 1 "accepted item out of order";
    delivered := delivered + 1;
    ack_due := true;
  elsif ahead(snc_rx, s) <= WINDOW - 1 then
    assert id <= delivered "duplicate that was never delivered";
    ack_due := true;
  elsif ahead(s, snc_rx) <= WINDOW then
    rx_error();
  else
    error "sequence outside every receive range";
  end;
end;

procedure judge_word(w : fwd_t; corrupt : boolean);
begin
  if corrupt then
    -- Bad CRC on a frame or FCT is an error. Bad CRC-8 on SIF or RETRY is
    -- ignored, but a word of the RETRY type still discards an open frame.
    switch w.kind
    case W_SDF:
      if open then
        open := false;
        rx_error();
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
    return;
  end;
  switch w.kind
  case W_SDF:
    if open then
      rx_error();
    end;
    open := true;
  case W_EDF:
    if open then
      open := false;
      judge_item(w.pol, w.id);
    else
      rx_error();
    end;
  case W_FCT:
    judge_item(w.pol, w.id);
  case W_SIF:
    if open then
      open := false;
      rx_error();
    elsif w.pol = p_rx then
      end_recovery();
      if seq_of(w.id) != seq_of(delivered) then
        assert ahead(seq_of(w.id), seq_of(delivered)) <= WINDOW "SIF behind snc_rx";
        rx_error();
      end;
    end;
  case W_RETRY:
    open := false;
    p_rx := w.pol;
    end_recovery();
  end;
end;

-- LAYER 1
function fb_valid(f : feedback_t; pol_now : boolean; acked_now : id_t; next_now : id_t) : boolean;
begin
  return f.valid & f.pol = pol_now
       & ahead(f.seq, seq_of(acked_now)) <= ahead(seq_of(next_now), seq_of(acked_now));
end;

-- LAYER 2 FREE
procedure free_data(upto : dptr_t; acked_now : id_t);
begin
  while data_free != upto do
    assert data_store[data_free % DATA_DEPTH].id <= acked_now "data store frees an unacknowledged item";
    -- The end entry of a replayed frame in progress is still read.
    if !(replaying & in_frame & data_free = data_rd) then
      undefine data_store[data_free % DATA_DEPTH];
    end;
    data_free := (data_free + 1) % (2*DATA_DEPTH);
  end;
end;

procedure free_token(upto : tptr_t; acked_now : id_t);
begin
  while token_free != upto do
    assert token_store[token_free % TOKEN_DEPTH] <= acked_now "token store frees an unacknowledged item";
    undefine token_store[token_free % TOKEN_DEPTH];
    token_free := (token_free + 1) % (2*TOKEN_DEPTH);
  end;
end;

procedure free_table(old_acked : id_t);
begin
  for id : id_t do
    if id >= old_acked & id < acked_id then
      undefine seq_table[tab_of(id)];
    end;
  end;
end;

-- One cycle. arrive: feedback words taken off the link, bad: the word JUDGE
-- takes is corrupted, ack_to and nack_to: timers expire.
ruleset arrive : 0..2; bad : boolean; ack_to : boolean; nack_to : boolean do
rule "clock"
  arrive <= b_to_a.count
  & (bad -> a_to_b.count > 0)
  & (ack_to -> (acked_id < next_id & !l1_busy & !pend_ack.valid & !pend_nack.valid
                & !retry_req))
  & (nack_to -> (recovering & !nack_due))
==>
var
  p_tx0       : boolean;
  acked0      : id_t;
  next0       : id_t;
  retry_req0  : boolean;
  free_due0   : boolean;
  data_free0  : dptr_t;
  token_free0 : tptr_t;
  served      : boolean;
  new_retry   : boolean;
  cmd         : feedback_t;
  cmd_nack    : boolean;
  entry       : tab_entry_t;
  w           : back_t;
begin
  -- REGISTERS AT THE START OF THE CYCLE
  p_tx0 := p_tx;
  acked0 := acked_id;
  next0 := next_id;
  retry_req0 := retry_req;
  free_due0 := free_due;
  data_free0 := data_free;
  token_free0 := token_free;
  served := false;
  new_retry := false;

  -- RECEIVER, one cycle behind the sender
  if a_to_b.count > 0 then
    judge_word(a_to_b.word[0], bad);
    pop_fwd();
  end;
  if nack_to then
    nack_due := true;
  end;

  -- FEEDBACK ARRIVAL
  -- Arrivals replace the pending entry of their kind, in wire order.
  for i : 0..1 do
    if i < arrive then
      w := b_to_a.word[0];
      pop_back();
      if w.kind = W_ACK then
        if pend_ack.valid & pend_ack.pol = w.pol then
          assert ahead(w.seq, pend_ack.seq) <= WINDOW "older ACK replaces a newer one";
        end;
        pend_ack.valid := true;
        pend_ack.pol := w.pol;
        pend_ack.seq := w.seq;
        pend_nack_first := pend_nack.valid;
      else
        pend_nack.valid := true;
        pend_nack.pol := w.pol;
        pend_nack.seq := w.seq;
        pend_nack_first := false;
      end;
    end;
  end;

  -- TXFRM SEQUENCED STREAM
  if a_to_b.count < FWD_CAP then
    if retry_req0 & (!in_frame | frame_replay) then
      -- Boundary reached. A replayed frame in progress is cut off.
      served := true;
      in_frame := false;
      undefine frame_replay;
      p_tx := !p_tx0;
      send_fwd(W_RETRY, p_tx, 0);
      replaying := true;
      replay_id := acked0 + 1;
      if REPLAY_FROM_TABLE then
        entry := seq_table[tab_of(acked0)];
        data_rd := entry.data_after;
        token_rd := entry.token_after;
      else
        data_rd := data_free0;
        token_rd := token_free0;
      end;
    elsif in_frame & !frame_replay then
      -- A new frame ends with the polarity it began with.
      next_id := next0 + 1;
      send_fwd(W_EDF, p_tx0, next_id);
      data_store[data_wr % DATA_DEPTH].is_end := true;
      data_store[data_wr % DATA_DEPTH].id := next_id;
      data_wr := (data_wr + 1) % (2*DATA_DEPTH);
      seq_table[tab_of(next_id)].store := ST_DATA;
      seq_table[tab_of(next_id)].data_after := data_wr;
      seq_table[tab_of(next_id)].token_after := token_wr;
      in_frame := false;
      undefine frame_replay;
    elsif replaying & !retry_req0 & replay_id <= next0 then
      -- The table picks the store at the start of an item only, because an
      -- ACK can free the entry of a replayed frame while it is streamed.
      if in_frame | seq_table[tab_of(replay_id)].store = ST_DATA then
        assert data_rd != data_wr "replay reads past the data store";
        assert data_store[data_rd % DATA_DEPTH].id = replay_id "replay out of sequence order";
        if data_store[data_rd % DATA_DEPTH].is_end then
          send_fwd(W_EDF, p_tx0, replay_id);
          -- Drop the kept end entry once read if its item was freed meanwhile.
          if dused(data_free0, data_rd) >= 1 & dused(data_free0, data_rd) <= DATA_DEPTH then
            undefine data_store[data_rd % DATA_DEPTH];
          end;
          in_frame := false;
          undefine frame_replay;
          replay_id := replay_id + 1;
        else
          send_fwd(W_SDF, p_tx0, 0);
          in_frame := true;
          frame_replay := true;
        end;
        data_rd := (data_rd + 1) % (2*DATA_DEPTH);
      else
        assert token_rd != token_wr "replay reads past the token store";
        assert token_store[token_rd % TOKEN_DEPTH] = replay_id "replay out of sequence order";
        send_fwd(W_FCT, p_tx0, replay_id);
        token_rd := (token_rd + 1) % (2*TOKEN_DEPTH);
        replay_id := replay_id + 1;
      end;
    elsif !replaying & !retry_req0 & !in_frame & next0 < ITEMS
          & next0 - acked0 < WINDOW then
      if is_frame(next0 + 1) then
        if dused(data_wr, data_free0) + 2 <= DATA_DEPTH then
          send_fwd(W_SDF, p_tx0, 0);
          data_store[data_wr % DATA_DEPTH].is_end := false;
          data_store[data_wr % DATA_DEPTH].id := next0 + 1;
          data_wr := (data_wr + 1) % (2*DATA_DEPTH);
          in_frame := true;
          frame_replay := false;
        end;
      elsif tused(token_wr, token_free0) < TOKEN_DEPTH then
        next_id := next0 + 1;
        send_fwd(W_FCT, p_tx0, next_id);
        token_store[token_wr % TOKEN_DEPTH] := next_id;
        token_wr := (token_wr + 1) % (2*TOKEN_DEPTH);
        seq_table[tab_of(next_id)].store := ST_TOKEN;
        seq_table[tab_of(next_id)].data_after := data_wr;
        seq_table[tab_of(next_id)].token_after := token_wr;
      end;
    elsif !replaying & !retry_req0 & !in_frame & next0 = ITEMS then
      -- Idle once every item is issued. SIF goes whenever the link has room.
      send_fwd(W_SIF, p_tx0, next0);
    end;
  end;

  -- LAYER 2 FREE, for the command layer 1 took last cycle
  if free_due0 then
    entry := seq_table[tab_of(acked0)];
    free_data(entry.data_after, acked0);
    free_token(entry.token_after, acked0);
    free_due := false;
  end;

  -- LAYER 1
  cmd.valid := false;
  cmd_nack := false;
  if l1_busy then
    l1_busy := false;
  elsif ack_to then
    cmd.valid := true;
    cmd.pol := p_tx0;
    cmd.seq := seq_of(acked0);
    cmd_nack := true;
  elsif pend_ack.valid & !(pend_nack.valid & pend_nack_first) then
    cmd := pend_ack;
    undefine pend_ack;
    pend_ack.valid := false;
  elsif pend_nack.valid then
    cmd := pend_nack;
    cmd_nack := true;
    undefine pend_nack;
    pend_nack.valid := false;
  end;
  if !(pend_ack.valid & pend_nack.valid) then
    pend_nack_first := false;
  end;
  if cmd.valid then
    l1_busy := true;
    if fb_valid(cmd, p_tx0, acked0, next0) then
      acked_id := acked0 + ahead(cmd.seq, seq_of(acked0));
      if acked_id != acked0 then
        free_due := true;
      end;
      if cmd_nack then
        new_retry := true;
      end;
    end;
  end;
  retry_req := (retry_req0 & !served) | new_retry;

  -- REPLAY MOVES PAST FREED ITEMS AND ENDS
  if replaying & !in_frame & !retry_req & replay_id <= acked_id then
    entry := seq_table[tab_of(acked_id)];
    replay_id := acked_id + 1;
    data_rd := entry.data_after;
    token_rd := entry.token_after;
  end;
  if replaying & !in_frame & replay_id > next_id then
    replaying := false;
    undefine replay_id;
    undefine data_rd;
    undefine token_rd;
  end;

  -- Drop seq table entries older than acked, keeping acked for the next free.
  if acked_id != acked0 then
    free_table(acked0);
  end;

  -- RECEIVER FEEDBACK OUT, NACK ahead of ACK
  if nack_due & b_to_a.count < BACK_CAP then
    send_back(W_NACK, !p_rx, seq_of(delivered));
    nack_due := false;
  elsif ack_due & b_to_a.count < BACK_CAP then
    send_back(W_ACK, p_rx, seq_of(delivered));
    ack_due := false;
  end;
end;
end;

startstate
begin
  next_id := 0;
  p_tx := false;
  in_frame := false;
  undefine frame_replay;
  retry_req := false;

  undefine data_store;
  undefine token_store;
  data_wr := 0;
  data_free := 0;
  token_wr := 0;
  token_free := 0;
  undefine seq_table;
  -- Link init leaves an entry for snc_tx with both pointers at zero.
  seq_table[tab_of(0)].store := ST_DATA;
  seq_table[tab_of(0)].data_after := 0;
  seq_table[tab_of(0)].token_after := 0;

  replaying := false;
  undefine replay_id;
  undefine data_rd;
  undefine token_rd;

  acked_id := 0;
  l1_busy := false;
  free_due := false;
  undefine pend_ack;
  pend_ack.valid := false;
  undefine pend_nack;
  pend_nack.valid := false;
  pend_nack_first := false;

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
invariant "stores free only items the receiver has delivered"
  acked_id <= delivered;

invariant "at most WINDOW items outstanding"
  next_id - acked_id <= WINDOW;

invariant "data store within its depth"
  dused(data_wr, data_free) <= DATA_DEPTH;

invariant "token store within its depth"
  tused(token_wr, token_free) <= TOKEN_DEPTH;

invariant "token store holds exactly the outstanding tokens in order"
  forall i : 0..TOKEN_DEPTH-1 do
    i < tused(token_wr, token_free)
    -> ((!free_due -> token_store[(token_free + i) % TOKEN_DEPTH] > acked_id)
        & token_store[(token_free + i) % TOKEN_DEPTH] <= next_id
        & (i > 0 -> token_store[(token_free + i) % TOKEN_DEPTH]
                    > token_store[(token_free + i - 1) % TOKEN_DEPTH]))
  end;

invariant "data store holds only outstanding frames in order"
  forall i : 0..DATA_DEPTH-1 do
    i < dused(data_wr, data_free)
    -> ((!free_due -> data_store[(data_free + i) % DATA_DEPTH].id > acked_id)
        & (i > 0 -> data_store[(data_free + i) % DATA_DEPTH].id
                    >= data_store[(data_free + i - 1) % DATA_DEPTH].id))
  end;

liveness "every run can finish with all items delivered and freed"
  delivered = ITEMS & acked_id = ITEMS & !recovering & !replaying & !retry_req
  & !free_due & dused(data_wr, data_free) = 0 & tused(token_wr, token_free) = 0;
