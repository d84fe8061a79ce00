-- Link protocol message model
--
-- Scaled sizes: SEQ_MOD = 4 with a window of 3, gap distance 1 and duplicate
-- distances 2 .. 3 (64, 63, 1 .. 31 and 32 .. 63 in the design), a one-message
-- receive buffer and transmit queue, MSGS messages each way, and channels
-- CHAN_DEPTH words deep. A run allows CORRUPT_MAX corrupted words and
-- LINK_FAULT_MAX link resets or drops. A PHY drop may flush the channels or,
-- with HOLD_WORDS, hold their words until the link is up again, and a reset
-- always flushes them. START_FRESH = false starts both ends with valid link
-- state and allows no reset, so that no clean-up ever takes place. QUIET_WINDOW
-- selects the bring-up rules. Left out: the second channel and
-- split messages, ratio changes and the crossings, timer values (the replay
-- timeout fires only when both directions are empty), and a PHY that brings
-- the ends up at different times.
--
-- The quiet window after entering INIT has no timer here. Its length is
-- modelled by when it may end: once the far side has received an INIT of this
-- bring-up and every word in flight towards this side was sent after that.
-- Each word carries two checker bits for this, stale (its sender had not yet
-- received an INIT of the receiver's current bring-up) and old (its sender has
-- since started a new bring-up).

const
  SEQ_MOD: 4;
  GAP_MAX: 1;
  MSGS: 2;
  RX_MSGS: 1;
  TXQ_MSGS: 1;
  CRET_MAX: 1;
  CHAN_DEPTH: 1;
  REPLAY_LIMIT: 1;
  CORRUPT_MAX: 1;
  LINK_FAULT_MAX: 1;
  HOLD_WORDS: true;
  START_FRESH: true;
  QUIET_WINDOW: true;
  STALE_CHECKS: true;
  RESTART_MAX: 3;

type
  side_t: scalarset(2);
  seq_t: 0..SEQ_MOD-1;
  msg_t: 0..MSGS-1;
  cret_t: 0..CRET_MAX;
  cred_t: 0..RX_MSGS;
  state_t: enum { DOWN, WAIT_UP, INIT, CLEANED, ACTIVE, RETRAIN };
  kind_t: enum { W_BAD, W_INIT, W_NUL, W_SEQ };

  word_t: record
    kind: kind_t;
    seq: seq_t;
    ack: seq_t;
    nak: boolean;
    has_msg: boolean;
    msg: msg_t;
    cret: cret_t;
    fresh: boolean;
    cleaned: boolean;
    exp: seq_t;
    stale: boolean;
    old: boolean;
  end;

  entry_t: record
    has_msg: boolean;
    msg: msg_t;
    cret: cret_t;
  end;

  end_t: record
    state: state_t;
    link_en: boolean;
    quiet: boolean;
    fresh: boolean;
    clean_req: boolean;
    far_exp: seq_t;
    next_seq: seq_t;
    acked: seq_t;
    exp: seq_t;
    in_episode: boolean;
    nak_due: boolean;
    replaying: boolean;
    replay_ptr: seq_t;
    replay_count: 0..REPLAY_LIMIT;
    replay_buf: array [seq_t] of entry_t;
    rem_cred: cred_t;
    cred_owed: cred_t;
    tx_next: 0..MSGS;
    rx_count: 0..RX_MSGS;
    rx_buf: array [0..RX_MSGS-1] of msg_t;
  end;

  chan_t: record
    count: 0..CHAN_DEPTH;
    word: array [0..CHAN_DEPTH-1] of word_t;
  end;

var
  ends: array [side_t] of end_t;
  chan: array [side_t] of chan_t;
  phy_up: boolean;

  -- Checker state
  produced: array [side_t] of 0..MSGS;
  delivered: array [side_t] of 0..MSGS;
  lossable: array [side_t] of array [msg_t] of boolean;
  corrupt_left: 0..CORRUPT_MAX;
  link_faults_left: 0..LINK_FAULT_MAX;
  heard: array [side_t] of boolean;
  restarts: 0..RESTART_MAX;

function other(s: side_t): side_t;
begin
  for t: side_t do
    if t != s then
      return t;
    end;
  end;
  error "no far side";
end;

function seq_add(a: seq_t; b: 0..SEQ_MOD): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function outstanding(s: side_t): seq_t;
begin
  return (seq_dist(ends[s].acked, ends[s].next_seq) + SEQ_MOD - 1) % SEQ_MOD;
end;

-- Count the credits of the buffer at other(s) that side s spends
function credit_sum(s: side_t): 0..4*RX_MSGS+2*SEQ_MOD;
var
  f: side_t;
  total: 0..4*RX_MSGS+2*SEQ_MOD;
  q: seq_t;
begin
  f := other(s);
  total := ends[s].rem_cred + ends[f].rx_count + ends[f].cred_owed;
  q := ends[f].exp;
  while q != ends[s].next_seq do
    if ends[s].replay_buf[q].has_msg then
      total := total + 1;
    end;
    q := seq_add(q, 1);
  end;
  q := ends[s].exp;
  while q != ends[f].next_seq do
    total := total + ends[f].replay_buf[q].cret;
    q := seq_add(q, 1);
  end;
  return total;
end;

-- Flush both directions
procedure flush();
begin
  for s: side_t do
    chan[s].count := 0;
    for i: 0..CHAN_DEPTH-1 do
      undefine chan[s].word[i];
    end;
  end;
end;

-- Drop the PHY link and send every side that was up into retrain
procedure link_down(hold: boolean);
begin
  phy_up := false;
  if !hold then
    flush();
  end;
  for s: side_t do
    if ends[s].state = INIT | ends[s].state = CLEANED | ends[s].state = ACTIVE then
      ends[s].state := RETRAIN;
      ends[s].link_en := false;
    end;
    ends[s].quiet := false;
  end;
end;

-- Enter INIT, so that every word already on its way in is stale and every word
-- already on its way out is old
procedure enter_init(s: side_t);
begin
  ends[s].state := INIT;
  ends[s].quiet := QUIET_WINDOW;
  heard[s] := false;
  for i: 0..CHAN_DEPTH-1 do
    if i < chan[other(s)].count then
      chan[other(s)].word[i].stale := true;
    end;
    if i < chan[s].count then
      chan[s].word[i].old := true;
    end;
  end;
end;

-- Restart bring-up on an INIT marked not cleaned, keeping the link enable
procedure restart(s: side_t);
begin
  if restarts = RESTART_MAX then
    error "INIT restarts without end";
  end;
  restarts := restarts + 1;
  ends[s].in_episode := false;
  ends[s].nak_due := false;
  enter_init(s);
end;

-- Start a go-back-N replay from acked + 1
procedure start_replay(s: side_t);
begin
  if ends[s].replay_count = REPLAY_LIMIT then
    link_down(false);
  else
    ends[s].replay_count := ends[s].replay_count + 1;
    ends[s].replay_ptr := seq_add(ends[s].acked, 1);
    ends[s].replaying := ends[s].replay_ptr != ends[s].next_seq;
    if !ends[s].replaying then
      undefine ends[s].replay_ptr;
    end;
  end;
end;

-- Acknowledge up to and including seq a
procedure apply_ack(s: side_t; a: seq_t);
var
  step: seq_t;
begin
  step := seq_dist(ends[s].acked, a);
  if step > outstanding(s) then
    error "ack outside the window";
  end;
  if step > 0 then
    if ends[s].replaying & seq_dist(ends[s].acked, ends[s].replay_ptr) <= step then
      ends[s].replay_ptr := seq_add(a, 1);
      if ends[s].replay_ptr = ends[s].next_seq then
        ends[s].replaying := false;
        undefine ends[s].replay_ptr;
      end;
    end;
    for i: 1..SEQ_MOD-1 do
      if i <= step then
        undefine ends[s].replay_buf[seq_add(ends[s].acked, i)];
      end;
    end;
    ends[s].acked := a;
    ends[s].replay_count := 0;
  end;
end;

-- Clean-up after a fresh INIT
procedure clean_up(s: side_t);
begin
  ends[s].next_seq := 0;
  ends[s].acked := SEQ_MOD - 1;
  ends[s].exp := 0;
  ends[s].in_episode := false;
  ends[s].nak_due := false;
  ends[s].replaying := false;
  undefine ends[s].replay_ptr;
  ends[s].replay_count := 0;
  undefine ends[s].replay_buf;
  ends[s].rem_cred := 0;
  ends[s].cred_owed := RX_MSGS - ends[s].rx_count;
end;

-- Become active, replaying from the far side's expected seq unless cleaned
procedure go_active(s: side_t);
begin
  ends[s].state := ACTIVE;
  ends[s].fresh := false;
  if !ends[s].clean_req then
    apply_ack(s, seq_add(ends[s].far_exp, SEQ_MOD - 1));
    ends[s].replay_count := 0;
    if outstanding(s) > 0 then
      start_replay(s);
    end;
  end;
  undefine ends[s].clean_req;
  undefine ends[s].far_exp;
end;

-- Open a NAK episode
procedure nak_episode(s: side_t);
begin
  if !ends[s].in_episode then
    ends[s].in_episode := true;
    ends[s].nak_due := true;
  end;
end;

-- Mark what a reset of side s may lose
procedure mark_lossable(s: side_t);
var
  f: side_t;
  accepted: 0..MSGS;
begin
  f := other(s);
  for i: msg_t do
    if i >= delivered[s] & i < ends[f].tx_next then
      lossable[s][i] := true;
    end;
  end;
  if ends[f].rx_count > 0 then
    accepted := ends[f].rx_buf[ends[f].rx_count - 1] + 1;
  else
    accepted := delivered[f];
  end;
  for i: msg_t do
    if i >= accepted & i < produced[s] then
      lossable[f][i] := true;
    end;
  end;
end;

-- Reset the link domain of side s
procedure reset_end(s: side_t);
begin
  ends[s].state := DOWN;
  ends[s].link_en := false;
  ends[s].quiet := false;
  ends[s].fresh := true;
  undefine ends[s].clean_req;
  undefine ends[s].far_exp;
  ends[s].next_seq := 0;
  ends[s].acked := SEQ_MOD - 1;
  ends[s].exp := 0;
  ends[s].in_episode := false;
  ends[s].nak_due := false;
  ends[s].replaying := false;
  undefine ends[s].replay_ptr;
  ends[s].replay_count := 0;
  undefine ends[s].replay_buf;
  ends[s].rem_cred := 0;
  ends[s].cred_owed := RX_MSGS;
  ends[s].tx_next := produced[s];
  ends[s].rx_count := 0;
  undefine ends[s].rx_buf;
end;

-- Handle a good sequenced or NUL word at an active side
procedure rx_flit(s: side_t; w: word_t);
var
  d: seq_t;
begin
  apply_ack(s, w.ack);
  if w.nak then
    start_replay(s);
  end;
  if ends[s].state != ACTIVE then
    return;
  end;

  -- A good word at exp ends the episode, a NUL as well as an accepted flit
  d := seq_dist(ends[s].exp, w.seq);
  if d = 0 then
    ends[s].in_episode := false;
  end;
  if w.kind = W_SEQ & d = 0 then
    ends[s].exp := seq_add(ends[s].exp, 1);
    if w.has_msg then
      if ends[s].rx_count = RX_MSGS then
        error "receive buffer overflow";
      end;
      ends[s].rx_buf[ends[s].rx_count] := w.msg;
      ends[s].rx_count := ends[s].rx_count + 1;
    end;
    if ends[s].rem_cred + w.cret > RX_MSGS then
      error "credits above the receive buffer";
    end;
    ends[s].rem_cred := ends[s].rem_cred + w.cret;
  elsif d >= 1 & d <= GAP_MAX then
    nak_episode(s);
  end;
end;

-- Receive the word at the head of the channel into side s
procedure receive(s: side_t);
var
  w: word_t;
begin
  w := chan[other(s)].word[0];
  for i: 0..CHAN_DEPTH-1 do
    if i + 1 < chan[other(s)].count then
      chan[other(s)].word[i] := chan[other(s)].word[i + 1];
    else
      undefine chan[other(s)].word[i];
    end;
  end;
  chan[other(s)].count := chan[other(s)].count - 1;

  -- Note that the far side has heard this bring-up
  if w.kind = W_INIT & !w.old then
    heard[other(s)] := true;
  end;

  -- Discard every word in the quiet window
  if ends[s].quiet then
    return;
  end;

  -- Stale words must never decide a clean-up or complete a bring-up
  if STALE_CHECKS & w.kind != W_BAD & w.stale then
    if ends[s].state = INIT & w.kind = W_INIT then
      error "clean-up decided from a stale INIT";
    end;
    if ends[s].state = CLEANED & (w.kind = W_NUL | w.kind = W_SEQ | (w.kind = W_INIT & w.cleaned)) then
      error "bring-up completed by a stale word";
    end;
  end;

  switch ends[s].state
  case INIT:
    if w.kind = W_INIT then
      ends[s].clean_req := ends[s].fresh | w.fresh;
      if ends[s].clean_req then
        clean_up(s);
      end;
      ends[s].far_exp := w.exp;
      ends[s].state := CLEANED;
    end;

  case CLEANED:
    switch w.kind
    case W_INIT:
      ends[s].far_exp := w.exp;
      if w.cleaned then
        go_active(s);
      end;
    case W_NUL, W_SEQ:
      go_active(s);
    end;

  case ACTIVE:
    switch w.kind
    case W_BAD:
      nak_episode(s);
    case W_INIT:
      if !w.cleaned then
        restart(s);
      end;
    case W_NUL, W_SEQ:
      rx_flit(s, w);
    end;

  else
    error "word received outside bring-up and active states";
  end;
end;

-- Append a word to the channel from side s
procedure send(s: side_t; w: word_t);
begin
  chan[s].word[chan[s].count] := w;
  chan[s].word[chan[s].count].stale := !heard[other(s)];
  chan[s].word[chan[s].count].old := false;
  chan[s].count := chan[s].count + 1;
end;

-- Build and send the next word of side s
procedure transmit(s: side_t);
var
  w: word_t;
  e: entry_t;
  has_msg: boolean;
  cret: cret_t;
begin
  undefine w;
  if ends[s].state = INIT | ends[s].state = CLEANED then
    w.kind := W_INIT;
    w.fresh := ends[s].fresh;
    w.cleaned := ends[s].state = CLEANED;
    w.exp := ends[s].exp;
    send(s, w);
    return;
  end;

  w.ack := seq_add(ends[s].exp, SEQ_MOD - 1);
  w.nak := ends[s].nak_due;
  ends[s].nak_due := false;

  if ends[s].replaying then
    e := ends[s].replay_buf[ends[s].replay_ptr];
    w.kind := W_SEQ;
    w.seq := ends[s].replay_ptr;
    w.has_msg := e.has_msg;
    if e.has_msg then
      w.msg := e.msg;
    end;
    w.cret := e.cret;
    ends[s].replay_ptr := seq_add(ends[s].replay_ptr, 1);
    if ends[s].replay_ptr = ends[s].next_seq then
      ends[s].replaying := false;
      undefine ends[s].replay_ptr;
    end;
    send(s, w);
    return;
  end;

  has_msg := ends[s].tx_next < produced[s] & ends[s].rem_cred > 0;
  cret := ends[s].cred_owed > CRET_MAX ? CRET_MAX : ends[s].cred_owed;
  w.seq := ends[s].next_seq;
  if outstanding(s) = SEQ_MOD - 1 | (!has_msg & cret = 0) then
    w.kind := W_NUL;
    send(s, w);
    return;
  end;

  undefine e;
  e.has_msg := has_msg;
  if has_msg then
    e.msg := ends[s].tx_next;
    ends[s].tx_next := ends[s].tx_next + 1;
    ends[s].rem_cred := ends[s].rem_cred - 1;
  end;
  e.cret := cret;
  ends[s].cred_owed := ends[s].cred_owed - cret;
  ends[s].replay_buf[ends[s].next_seq] := e;
  ends[s].next_seq := seq_add(ends[s].next_seq, 1);

  w.kind := W_SEQ;
  w.has_msg := e.has_msg;
  if has_msg then
    w.msg := e.msg;
  end;
  w.cret := cret;
  send(s, w);
end;

startstate
begin
  for s: side_t do
    produced[s] := 0;
    delivered[s] := 0;
    reset_end(s);
    ends[s].fresh := START_FRESH;
    for i: msg_t do
      lossable[s][i] := false;
    end;
  end;
  phy_up := false;
  flush();
  corrupt_left := CORRUPT_MAX;
  link_faults_left := LINK_FAULT_MAX;
  for s: side_t do
    heard[s] := false;
  end;
  restarts := 0;
end;

ruleset s: side_t do

  rule "link enable"
    ends[s].state = DOWN | ends[s].state = RETRAIN
  ==>
  begin
    ends[s].state := WAIT_UP;
    ends[s].link_en := true;
  end;

  rule "transmit"
    phy_up & chan[s].count < CHAN_DEPTH
  ==>
  begin
    transmit(s);
  end;

  rule "receive"
    phy_up & chan[other(s)].count > 0
  ==>
  begin
    receive(s);
  end;

  rule "corrupt"
    corrupt_left > 0 & chan[s].count > 0 & chan[s].word[0].kind != W_BAD
  ==>
  var
    stale: boolean;
    old: boolean;
  begin
    corrupt_left := corrupt_left - 1;
    stale := chan[s].word[0].stale;
    old := chan[s].word[0].old;
    undefine chan[s].word[0];
    chan[s].word[0].kind := W_BAD;
    chan[s].word[0].stale := stale;
    chan[s].word[0].old := old;
  end;

  rule "quiet window ends"
    ends[s].quiet & heard[s] &
    forall i: 0..CHAN_DEPTH-1 do
      i >= chan[other(s)].count | !chan[other(s)].word[i].stale
    end
  ==>
  begin
    ends[s].quiet := false;
  end;

  rule "replay timeout"
    ends[s].state = ACTIVE & outstanding(s) > 0 & !ends[s].replaying &
    chan[s].count = 0 & chan[other(s)].count = 0
  ==>
  begin
    start_replay(s);
  end;

  rule "link reset"
    link_faults_left > 0 & START_FRESH
  ==>
  begin
    link_faults_left := link_faults_left - 1;
    mark_lossable(s);
    reset_end(s);
    if phy_up then
      link_down(false);
    end;
  end;

  rule "fabric send"
    produced[s] < MSGS & produced[s] - ends[s].tx_next < TXQ_MSGS
  ==>
  begin
    produced[s] := produced[s] + 1;
  end;

  rule "fabric receive"
    ends[s].rx_count > 0
  ==>
  var
    m: msg_t;
  begin
    m := ends[s].rx_buf[0];
    if m < delivered[s] then
      error "message delivered twice or out of order";
    end;
    for i: msg_t do
      if i >= delivered[s] & i < m & !lossable[s][i] then
        error "message lost";
      end;
    end;
    delivered[s] := m + 1;
    for i: 0..RX_MSGS-1 do
      if i + 1 < ends[s].rx_count then
        ends[s].rx_buf[i] := ends[s].rx_buf[i + 1];
      else
        undefine ends[s].rx_buf[i];
      end;
    end;
    undefine ends[s].rx_buf[RX_MSGS-1];
    ends[s].rx_count := ends[s].rx_count - 1;
    if ends[s].cred_owed = RX_MSGS then
      error "credits owed above the receive buffer";
    end;
    ends[s].cred_owed := ends[s].cred_owed + 1;
  end;

end;

rule "phy up"
  !phy_up & forall s: side_t do ends[s].state = WAIT_UP end
==>
begin
  phy_up := true;
  for s: side_t do
    enter_init(s);
  end;
end;

ruleset hold: boolean do
  rule "phy drop"
    link_faults_left > 0 & phy_up & (HOLD_WORDS | !hold)
  ==>
  begin
    link_faults_left := link_faults_left - 1;
    link_down(hold);
  end;
end;

rule "errors stop"
  corrupt_left > 0 | link_faults_left > 0
==>
begin
  corrupt_left := 0;
  link_faults_left := 0;
end;

-- Checks
invariant "credits conserved while both ends are active"
  (forall s: side_t do ends[s].state = ACTIVE end) ->
  forall s: side_t do credit_sum(s) = RX_MSGS end;

-- Bring-up cases that must be reachable
cover "one end enabled while the other is still in reset"
  exists s: side_t do
    ends[s].state = WAIT_UP & ends[other(s)].state = DOWN & ends[other(s)].fresh
  end;

cover "corrupted INIT reaches an end in bring-up"
  exists s: side_t do
    chan[s].count > 0 & chan[s].word[0].kind = W_BAD &
    (ends[other(s)].state = INIT | ends[other(s)].state = CLEANED)
  end;

cover "reset possible with messages outstanding both ways"
  link_faults_left > 0 &
  forall s: side_t do
    ends[s].state = ACTIVE &
    exists q: seq_t do
      seq_dist(ends[s].acked, q) >= 1 & seq_dist(ends[s].acked, q) <= outstanding(s) &
      ends[s].replay_buf[q].has_msg
    end
  end;

cover "drop possible while one end sends and the other is cleaned and fresh"
  link_faults_left > 0 &
  exists s: side_t do
    ends[s].state = ACTIVE & outstanding(s) > 0 &
    ends[other(s)].state = CLEANED & ends[other(s)].fresh
  end;

cover "stale word arriving in the quiet window"
  exists s: side_t do
    phy_up & ends[s].quiet & chan[other(s)].count > 0 & chan[other(s)].word[0].stale
  end;

cover "clean-up with undelivered messages in the receive buffer"
  exists s: side_t do
    ends[s].state = CLEANED & ends[s].clean_req & ends[s].rx_count > 0 & ends[other(s)].fresh
  end;

-- Progress once faults stop
liveness "link active and every message delivered or lossable"
  corrupt_left = 0 & link_faults_left = 0 &
  forall s: side_t do
    ends[s].state = ACTIVE &
    produced[s] = MSGS &
    ends[s].tx_next = MSGS &
    ends[s].rx_count = 0 &
    outstanding(s) = 0 &
    ends[s].cred_owed = 0 &
    ends[s].rem_cred = RX_MSGS &
    forall i: msg_t do i < delivered[s] | lossable[s][i] end
  end;
