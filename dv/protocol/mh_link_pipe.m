-- Link pipeline cycle model
--
-- One rule is one link cycle of both ends. End A sends one-beat messages to
-- end B, and B returns credits and acks in its own sequenced flits. Only the
-- A-to-B direction is corrupted, so B never replays. Scaled sizes as in the
-- message model. Left out: bring-up, retrain and the replay limit, the second
-- channel, split messages, and B's own data.

const
  SEQ_MOD: 4;
  GAP_MAX: 1;
  RX_MSGS: 2;
  CRET_MAX: 1;
  MSG_IDS: 4;
  PHY_DELAY: 1;
  EPISODE_ANY_WORD: false;
  CORRUPT_LIMIT: false;
  CORRUPT_MAX: 1;
  REPLAY_TIMER: true;

type
  seq_t: 0..SEQ_MOD-1;
  id_t: 0..MSG_IDS-1;
  cred_t: 0..RX_MSGS;
  cret_t: 0..CRET_MAX;
  kind_t: enum { W_BAD, W_NUL, W_SEQ };
  fault_t: enum { F_NONE, F_BAD_OLD_ACK, F_BAD_NEW_ACK };

  word_t: record
    valid: boolean;
    kind: kind_t;
    seq: seq_t;
    ack: seq_t;
    nak: boolean;
    msg: id_t;
    cret: cret_t;
  end;

var
  -- End A, transmitter
  a_next_id: id_t;
  a_rem_cred: cred_t;
  a_body_valid: boolean;
  a_body_msg: id_t;
  a_next_seq: seq_t;
  a_acked: seq_t;
  a_replaying: boolean;
  a_replay_ptr: seq_t;
  a_rd_pending: boolean;
  a_rd_addr: seq_t;
  a_ram: array [seq_t] of id_t;
  a_tx_word: word_t;
  a_rx_word: word_t;
  a_exp: seq_t;

  -- PHY delay lines
  phy_ab: array [1..PHY_DELAY] of word_t;
  phy_ba: array [1..PHY_DELAY] of word_t;

  -- End B, receiver
  b_rx_word: word_t;
  b_exp: seq_t;
  b_in_episode: boolean;
  b_nak_due: boolean;
  b_rx_count: 0..RX_MSGS;
  b_rx_buf: array [0..RX_MSGS-1] of id_t;
  b_cred_owed: cred_t;
  b_body_valid: boolean;
  b_body_cret: cret_t;
  b_next_seq: seq_t;
  b_acked: seq_t;
  b_tx_word: word_t;

  -- Checker state
  b_next_accept: id_t;
  b_naked: boolean;  -- B has sent a NAK since its last accept or corrupted word
  a_msgs_in_flight: 0..SEQ_MOD;
  b_cret_in_flight: 0..SEQ_MOD * CRET_MAX;
  corrupt_count: 0..CORRUPT_MAX;

function seq_add(a: seq_t; b: 0..SEQ_MOD): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function outstanding(next_seq: seq_t; acked: seq_t): seq_t;
begin
  return (seq_dist(acked, next_seq) + SEQ_MOD - 1) % SEQ_MOD;
end;

procedure clear_word(var w: word_t);
begin
  undefine w;
  w.valid := false;
end;

-- Full window, or one that the leaving flit fills
function window_closing(next_seq: seq_t; acked: seq_t; taken: boolean): boolean;
begin
  return outstanding(next_seq, acked) = SEQ_MOD - 1 |
         (outstanding(next_seq, acked) = SEQ_MOD - 2 & taken);
end;

-- The received ack is compared before the CRC check, so a corrupted word counts too
function window_stall(rx: word_t; next_seq: seq_t; acked: seq_t; taken: boolean): boolean;
begin
  return window_closing(next_seq, acked, taken) & !(rx.valid & rx.ack != acked);
end;

function a_takes(): boolean;
begin
  return !a_replaying & a_body_valid & outstanding(a_next_seq, a_acked) < SEQ_MOD - 1;
end;

function b_takes(): boolean;
begin
  return b_body_valid & outstanding(b_next_seq, b_acked) < SEQ_MOD - 1;
end;

function a_build_stall(): boolean;
begin
  return window_stall(a_rx_word, a_next_seq, a_acked, a_takes());
end;

function b_build_stall(): boolean;
begin
  return window_stall(b_rx_word, b_next_seq, b_acked, b_takes());
end;

-- Advance both ends by one link cycle
procedure cycle(offer: boolean; fault: fault_t; timeout: boolean; deliver: boolean);
var
  a_stall: boolean;
  b_stall: boolean;
  b_accept: boolean;
  b_accept_msg: id_t;
  b_pop: boolean;
  b_body_taken: boolean;
  b_word_nxt: word_t;
  b_acked_nxt: seq_t;
  a_acked_nxt: seq_t;
  a_cret_in: cret_t;
  a_nak_in: boolean;
  a_trigger: boolean;
  a_body_taken: boolean;
  a_word_nxt: word_t;
  a_next_seq_nxt: seq_t;
  a_spend: boolean;
  d: seq_t;
  w: word_t;
  a_ack_out: seq_t;
  b_ack_out: seq_t;
begin
  -- Decide the body builds from the registered window and received words
  a_stall := a_build_stall();
  b_stall := b_build_stall();

  -- Take the fresh ack fields from the registered expected seqs
  a_ack_out := seq_add(a_exp, SEQ_MOD - 1);
  b_ack_out := seq_add(b_exp, SEQ_MOD - 1);

  -- B stage 4: check and accept
  b_accept := false;
  b_acked_nxt := b_acked;
  w := b_rx_word;
  if w.valid then
    if w.kind = W_BAD then
      b_naked := false;
      if !b_in_episode then
        b_in_episode := true;
        b_nak_due := true;
      end;
    else
      if seq_dist(b_acked, w.ack) > outstanding(b_next_seq, b_acked) then
        error "ack outside the window at B";
      end;
      b_acked_nxt := w.ack;
      if w.nak then
        error "NAK on the uncorrupted direction";
      end;
      -- A good word at exp ends the episode, a NUL as well as an accepted flit.
      -- EPISODE_ANY_WORD ends it on every good word, a seeded fault.
      d := seq_dist(b_exp, w.seq);
      if d = 0 | EPISODE_ANY_WORD then
        b_in_episode := false;
      end;
      if w.kind = W_SEQ & d = 0 then
        b_accept := true;
        b_accept_msg := w.msg;
      elsif d >= 1 & d <= GAP_MAX then
        if !b_in_episode then
          b_in_episode := true;
          b_nak_due := true;
        end;
      end;
    end;
  end;

  -- B receive buffer and fabric read
  b_pop := deliver & b_rx_count > 0;
  if b_pop then
    for i: 0..RX_MSGS-1 do
      if i + 1 < b_rx_count then
        b_rx_buf[i] := b_rx_buf[i + 1];
      else
        undefine b_rx_buf[i];
      end;
    end;
    b_rx_count := b_rx_count - 1;
  end;
  if b_accept then
    if b_accept_msg != b_next_accept then
      error "message lost, duplicated or reordered";
    end;
    b_next_accept := (b_next_accept + 1) % MSG_IDS;
    if b_rx_count = RX_MSGS then
      error "receive buffer overflow";
    end;
    b_rx_buf[b_rx_count] := b_accept_msg;
    b_rx_count := b_rx_count + 1;
    b_exp := seq_add(b_exp, 1);
    b_naked := false;
    a_msgs_in_flight := a_msgs_in_flight - 1;
  end;

  -- B stage 2: retry word from the current body and registers
  clear_word(b_word_nxt);
  b_word_nxt.valid := true;
  b_word_nxt.ack := b_ack_out;
  b_word_nxt.nak := false;
  b_body_taken := b_takes();
  if b_body_taken then
    b_word_nxt.kind := W_SEQ;
    b_word_nxt.seq := b_next_seq;
    b_word_nxt.cret := b_body_cret;
    b_cret_in_flight := b_cret_in_flight + b_body_cret;
    b_next_seq := seq_add(b_next_seq, 1);
  else
    b_word_nxt.kind := W_NUL;
    b_word_nxt.seq := b_next_seq;
  end;

  -- B stage 1: credit return body from the registered count
  if !b_body_valid | b_body_taken then
    if b_cred_owed > 0 & !b_stall then
      b_body_valid := true;
      b_body_cret := b_cred_owed > CRET_MAX ? CRET_MAX : b_cred_owed;
      b_cred_owed := b_cred_owed - b_body_cret;
    else
      b_body_valid := false;
      undefine b_body_cret;
    end;
  end;
  if b_pop then
    b_cred_owed := b_cred_owed + 1;
  end;
  b_acked := b_acked_nxt;

  -- A stage 4: acks, NAKs and credit returns from B
  a_acked_nxt := a_acked;
  a_cret_in := 0;
  a_nak_in := false;
  w := a_rx_word;
  if w.valid then
    if seq_dist(a_acked, w.ack) > outstanding(a_next_seq, a_acked) then
      error "ack outside the window at A";
    end;
    a_acked_nxt := w.ack;
    a_nak_in := w.nak;
    if w.seq != a_exp then
      error "gap or duplicate on the uncorrupted direction";
    end;
    if w.kind = W_SEQ then
      a_cret_in := w.cret;
      b_cret_in_flight := b_cret_in_flight - w.cret;
      a_exp := seq_add(a_exp, 1);
    end;
  end;

  -- A stage 2: replay read or new flit into the word register
  clear_word(a_word_nxt);
  a_word_nxt.valid := true;
  a_word_nxt.ack := a_ack_out;
  a_word_nxt.nak := false;
  a_word_nxt.cret := 0;
  a_next_seq_nxt := a_next_seq;
  a_body_taken := false;
  if a_replaying then
    if a_rd_pending then
      a_word_nxt.kind := W_SEQ;
      a_word_nxt.seq := a_rd_addr;
      a_word_nxt.msg := a_ram[a_rd_addr];
    else
      a_word_nxt.kind := W_NUL;
      a_word_nxt.seq := a_replay_ptr;
    end;
  elsif a_takes() then
    a_body_taken := true;
    a_word_nxt.kind := W_SEQ;
    a_word_nxt.seq := a_next_seq;
    a_word_nxt.msg := a_body_msg;
    a_ram[a_next_seq] := a_body_msg;
    a_msgs_in_flight := a_msgs_in_flight + 1;
    a_next_seq_nxt := seq_add(a_next_seq, 1);
  else
    a_word_nxt.kind := W_NUL;
    a_word_nxt.seq := a_next_seq;
  end;

  -- A replay read port, one read per cycle
  if a_replaying then
    if a_replay_ptr != a_next_seq then
      a_rd_pending := true;
      a_rd_addr := a_replay_ptr;
      a_replay_ptr := seq_add(a_replay_ptr, 1);
    else
      a_rd_pending := false;
      undefine a_rd_addr;
      a_replaying := false;
      undefine a_replay_ptr;
    end;
  end;

  -- A replay trigger: NAK or timeout, counted once
  a_trigger := a_nak_in | (REPLAY_TIMER & timeout & !a_replaying & outstanding(a_next_seq, a_acked) > 0);
  a_acked := a_acked_nxt;
  a_next_seq := a_next_seq_nxt;
  if a_trigger then
    a_rd_pending := false;
    undefine a_rd_addr;
    a_replay_ptr := seq_add(a_acked, 1);
    a_replaying := a_replay_ptr != a_next_seq;
    if !a_replaying then
      undefine a_replay_ptr;
    end;
  elsif a_replaying &
        (seq_dist(a_acked, a_replay_ptr) + SEQ_MOD - 1) % SEQ_MOD > outstanding(a_next_seq, a_acked) then
    -- Skip flits acknowledged while the replay runs
    a_replay_ptr := seq_add(a_acked, 1);
  end;
  for q: seq_t do
    if (seq_dist(a_acked, q) = 0 | seq_dist(a_acked, q) > outstanding(a_next_seq, a_acked)) &
       !(a_rd_pending & a_rd_addr = q) then
      undefine a_ram[q];
    end;
  end;

  -- A stage 1: pack spends a credit from the registered count
  a_spend := false;
  if !a_body_valid | a_body_taken then
    if offer & a_rem_cred > 0 & !a_stall then
      a_spend := true;
      a_body_valid := true;
      a_body_msg := a_next_id;
      a_next_id := (a_next_id + 1) % MSG_IDS;
    else
      a_body_valid := false;
      undefine a_body_msg;
    end;
  end;
  if a_rem_cred - (a_spend ? 1 : 0) + a_cret_in > RX_MSGS then
    error "credits above the receive buffer";
  end;
  a_rem_cred := a_rem_cred - (a_spend ? 1 : 0) + a_cret_in;

  -- PHY and stage 3 input registers
  a_rx_word := phy_ba[PHY_DELAY];
  b_rx_word := phy_ab[PHY_DELAY];
  -- Corrupt the word, keeping an ack field equal to or unlike the last applied ack
  if fault != F_NONE & b_rx_word.valid & !(CORRUPT_LIMIT & corrupt_count = CORRUPT_MAX) then
    if CORRUPT_LIMIT then
      corrupt_count := corrupt_count + 1;
    end;
    undefine b_rx_word;
    b_rx_word.valid := true;
    b_rx_word.kind := W_BAD;
    b_rx_word.ack := fault = F_BAD_NEW_ACK ? seq_add(b_acked, 1) : b_acked;
  end;
  for i: 1..PHY_DELAY do
    if i < PHY_DELAY then
      phy_ab[PHY_DELAY + 1 - i] := phy_ab[PHY_DELAY - i];
      phy_ba[PHY_DELAY + 1 - i] := phy_ba[PHY_DELAY - i];
    end;
  end;
  phy_ab[1] := a_tx_word;
  phy_ba[1] := b_tx_word;
  if a_word_nxt.nak then
    error "A sends no NAK";
  end;
  a_tx_word := a_word_nxt;
  if b_nak_due then
    if b_naked then
      error "second NAK without a new loss";
    end;
    b_naked := true;
  end;
  b_word_nxt.nak := b_nak_due;
  b_nak_due := false;
  b_tx_word := b_word_nxt;
end;

startstate
begin
  a_next_id := 0;
  a_rem_cred := 0;
  a_body_valid := false;
  undefine a_body_msg;
  a_next_seq := 0;
  a_acked := SEQ_MOD - 1;
  a_replaying := false;
  undefine a_replay_ptr;
  a_rd_pending := false;
  undefine a_rd_addr;
  undefine a_ram;
  clear_word(a_tx_word);
  clear_word(a_rx_word);
  a_exp := 0;
  for i: 1..PHY_DELAY do
    clear_word(phy_ab[i]);
    clear_word(phy_ba[i]);
  end;
  clear_word(b_rx_word);
  b_exp := 0;
  b_in_episode := false;
  b_nak_due := false;
  b_rx_count := 0;
  undefine b_rx_buf;
  b_cred_owed := RX_MSGS;
  b_body_valid := false;
  undefine b_body_cret;
  b_next_seq := 0;
  b_acked := SEQ_MOD - 1;
  clear_word(b_tx_word);
  b_next_accept := 0;
  b_naked := false;
  a_msgs_in_flight := 0;
  b_cret_in_flight := 0;
  corrupt_count := 0;
end;

ruleset offer: boolean; fault: fault_t; timeout: boolean; deliver: boolean do
  rule "link cycle"
    true
  ==>
  begin
    cycle(offer, fault, timeout, deliver);
  end;
end;

-- Checks
invariant "credits conserved"
  a_rem_cred + (a_body_valid ? 1 : 0) + a_msgs_in_flight +
  b_rx_count + b_cred_owed + (b_body_valid ? b_body_cret : 0) + b_cret_in_flight = RX_MSGS;

-- A sees no corrupted word, so only a new ack lets it build into a closing window
invariant "A holds no body in a full window"
  !(a_body_valid & outstanding(a_next_seq, a_acked) = SEQ_MOD - 1);

liveness "messages keep arriving"
  b_next_accept = 0 & b_rx_count = 0;

-- Collisions that must be reachable
cover "credit spend and return in one cycle"
  a_rx_word.valid & a_rx_word.kind = W_SEQ & a_rx_word.cret > 0 &
  a_rem_cred > 0 & (!a_body_valid | a_takes()) & !a_build_stall();

cover "ack arrives as a replay starts"
  a_rx_word.valid & seq_dist(a_acked, a_rx_word.ack) > 0 & a_rx_word.nak;

cover "ack arrives during a replay read"
  a_replaying & a_rd_pending & a_rx_word.valid & seq_dist(a_acked, a_rx_word.ack) > 0;

cover "episode ended by a NUL at exp"
  b_rx_word.valid & b_rx_word.kind = W_NUL & b_rx_word.seq = b_exp & b_in_episode;

cover "NAK when a timeout is possible"
  a_rx_word.valid & a_rx_word.nak & !a_replaying & outstanding(a_next_seq, a_acked) > 0;

-- Full-window cases that must be reachable
cover "build held in a closing window"
  a_rem_cred > 0 & (!a_body_valid | a_takes()) & a_build_stall();

cover "body built early on a corrupted word"
  b_body_valid & outstanding(b_next_seq, b_acked) = SEQ_MOD - 1;
