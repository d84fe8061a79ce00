-- Register crossing model: toggle handshake with resets of either side
--
-- Each rule is one clock edge of one domain, in any order, so the two clocks
-- have no fixed relation. A synchronized bit whose source changed since the
-- last edge of the receiving domain may be captured old or new, on its own,
-- which is the one-cycle skew of a two-flop synchronizer. A reset is one
-- reset edge of its domain and can fall between any two edges. Access
-- identifiers count modulo ID_COUNT. Left out: read data, address decode and
-- the register contents, which only follow an executed access.

const
  ID_COUNT: 3;

type
  id_t: 0..ID_COUNT-1;
  reset_e: enum { WAIT_LOW, REQ, RELEASE, DONE };
  apb_e: enum { A_IDLE, A_PEND, A_WAIT, A_RESP };
  status_e: enum { FREE, LAUNCHED, DONE_OK, DONE_ERR, ABORTED };
  bit_t: 0..3;
  sync_t: record
    meta: boolean;
    sync: boolean;
  end;
  source_t: record
    prev: boolean;
    changed: boolean;
  end;

-- Bit order of each crossing: in-reset, reset request, reset acknowledge, toggle
const
  B_IN_RESET: 0;
  B_REQ: 1;
  B_ACK: 2;
  B_TOGGLE: 3;

var
  -- APB side
  m_reset: reset_e;
  m_ack: boolean;
  m_state: apb_e;
  m_toggle: boolean;
  m_ack_toggle: boolean;
  m_id: id_t;
  m_id_changed: boolean;
  m_sync: array [bit_t] of sync_t;
  m_src: array [bit_t] of source_t;

  -- Link side
  s_reset: reset_e;
  s_ack: boolean;
  s_req_toggle: boolean;
  s_ack_toggle: boolean;
  s_acc_valid: boolean;
  s_acc_id: id_t;
  s_sync: array [bit_t] of sync_t;
  s_src: array [bit_t] of source_t;

  -- Scoreboard, and a switch that stops further resets for the progress checks
  resets_stopped: boolean;
  next_id: id_t;
  last_id: id_t;
  status: array [id_t] of status_e;
  executed: array [id_t] of 0..2;

-- Values each side drives into the crossing
function m_out(b: bit_t): boolean;
begin
  switch b
    case B_IN_RESET: return m_reset != DONE;
    case B_REQ: return m_reset = REQ;
    case B_ACK: return m_ack;
    else return m_toggle;
  endswitch;
end;

function s_out(b: bit_t): boolean;
begin
  switch b
    case B_IN_RESET: return s_reset != DONE;
    case B_REQ: return s_reset = REQ;
    case B_ACK: return s_ack;
    else return s_ack_toggle;
  endswitch;
end;

-- Bit b of a choice vector
function chosen(late: 0..15; b: bit_t): boolean;
var
  rest: 0..15;
begin
  rest := late;
  for i: bit_t do
    if i = b then return rest % 2 = 1; endif;
    rest := rest / 2;
  endfor;
  return false;
end;

function reset_next(state: reset_e; far_ack: boolean): reset_e;
begin
  switch state
    case WAIT_LOW: if !far_ack then return REQ; endif;
    case REQ: if far_ack then return RELEASE; endif;
    case RELEASE: if !far_ack then return DONE; endif;
  endswitch;
  return state;
end;

-- Synchronizer reset values: in-reset 0, request 0, acknowledge 1, toggle 0
procedure reset_syncs(var syncs: array [bit_t] of sync_t);
begin
  for b: bit_t do
    syncs[b].meta := (b = B_ACK);
    syncs[b].sync := (b = B_ACK);
  endfor;
end;

-- APB clock edge; late selects the bits captured with their old value
ruleset late: 0..15; start: boolean do
  rule "APB edge"
    !(start & m_state != A_IDLE)
  ==>
  var
    before: array [bit_t] of boolean;
    far_in_reset: boolean;
    far_req: boolean;
    far_ack: boolean;
    open_link: boolean;
    launch: boolean;
    respond: boolean;
    state_nxt: apb_e;
    toggle_nxt: boolean;
    value: boolean;
  begin
    for b: bit_t do
      before[b] := m_out(b);
    endfor;
    -- A reset request also means the far side is in reset, as it may arrive first
    far_in_reset := m_sync[B_IN_RESET].sync | m_sync[B_REQ].sync;
    far_req := m_sync[B_REQ].sync;
    far_ack := m_sync[B_ACK].sync;
    open_link := m_reset = DONE & !far_in_reset;

    -- Access sequencing
    launch := false;
    respond := false;
    state_nxt := m_state;
    switch m_state
      case A_IDLE:
        if start then state_nxt := A_PEND; endif;
      case A_PEND:
        if far_in_reset then
          respond := true;
        elsif open_link then
          launch := true;
        endif;
      case A_WAIT:
        if far_in_reset then
          respond := true;
          status[m_id] := DONE_ERR;
        elsif m_ack_toggle = m_toggle then
          respond := true;
          assert executed[m_id] = 1 "access completed without being executed exactly once";
          status[m_id] := DONE_OK;
        endif;
      case A_RESP:
        state_nxt := A_IDLE;
    endswitch;

    toggle_nxt := m_toggle;
    if !open_link then toggle_nxt := false; endif;
    if launch then
      toggle_nxt := !m_toggle;
      state_nxt := A_WAIT;
      m_id := next_id;
      m_id_changed := true;
      status[next_id] := LAUNCHED;
      executed[next_id] := 0;
      last_id := next_id;
      next_id := (next_id + 1) % ID_COUNT;
    endif;
    if respond then state_nxt := A_RESP; endif;

    -- Flops of this edge
    m_state := state_nxt;
    m_toggle := toggle_nxt;
    m_ack_toggle := m_sync[B_TOGGLE].sync;
    m_reset := reset_next(m_reset, far_ack);
    m_ack := far_req;
    for b: bit_t do
      m_sync[b].sync := m_sync[b].meta;
      value := s_out(b);
      if s_src[b].changed & chosen(late, b) then
        value := s_src[b].prev;
      endif;
      m_sync[b].meta := value;
      s_src[b].changed := false;
    endfor;

    -- Record what changed for the link side
    for b: bit_t do
      if m_out(b) != before[b] then
        m_src[b].prev := before[b];
        m_src[b].changed := true;
      endif;
    endfor;
  endrule;
endruleset;

-- Link clock edge
ruleset late: 0..15 do
  rule "link edge"
  var
    before: array [bit_t] of boolean;
    far_in_reset: boolean;
    far_req: boolean;
    far_ack: boolean;
    open_link: boolean;
    capture: boolean;
    exec: boolean;
    value: boolean;
  begin
    for b: bit_t do
      before[b] := s_out(b);
    endfor;
    -- A reset request also means the far side is in reset, as it may arrive first
    far_in_reset := s_sync[B_IN_RESET].sync | s_sync[B_REQ].sync;
    far_req := s_sync[B_REQ].sync;
    far_ack := s_sync[B_ACK].sync;
    open_link := s_reset = DONE & !far_in_reset;
    capture := open_link & !s_acc_valid & s_req_toggle != s_ack_toggle;
    exec := open_link & s_acc_valid;

    -- Execute the captured access
    if exec then
      assert s_acc_id = last_id "access executed that is not the latest launched";
      assert status[s_acc_id] = LAUNCHED | status[s_acc_id] = ABORTED
        "access executed after it completed";
      executed[s_acc_id] := executed[s_acc_id] + 1;
      assert executed[s_acc_id] <= 1 "access executed twice";
    endif;

    -- The request fields are read straight from the APB flops
    if capture then
      assert !m_id_changed "request fields captured while they change";
      s_acc_id := m_id;
    endif;

    -- Flops of this edge
    if !open_link then
      s_ack_toggle := false;
    elsif exec then
      s_ack_toggle := !s_ack_toggle;
    endif;
    s_acc_valid := capture;
    s_req_toggle := s_sync[B_TOGGLE].sync;
    s_reset := reset_next(s_reset, far_ack);
    s_ack := far_req;
    for b: bit_t do
      s_sync[b].sync := s_sync[b].meta;
      value := m_out(b);
      if m_src[b].changed & chosen(late, b) then
        value := m_src[b].prev;
      endif;
      s_sync[b].meta := value;
      m_src[b].changed := false;
    endfor;
    m_id_changed := false;

    -- Record what changed for the APB side
    for b: bit_t do
      if s_out(b) != before[b] then
        s_src[b].prev := before[b];
        s_src[b].changed := true;
      endif;
    endfor;
  endrule;
endruleset;

rule "stop resets"
  !resets_stopped
==>
begin
  resets_stopped := true;
endrule;

-- APB reset edge; the request fields keep their value
rule "APB reset"
  !resets_stopped
==>
var
  before: array [bit_t] of boolean;
begin
  for b: bit_t do
    before[b] := m_out(b);
  endfor;
  if m_state = A_WAIT & status[m_id] = LAUNCHED then
    status[m_id] := ABORTED;
  endif;
  m_reset := WAIT_LOW;
  m_ack := false;
  m_state := A_IDLE;
  m_toggle := false;
  m_ack_toggle := false;
  reset_syncs(m_sync);
  for b: bit_t do
    if m_out(b) != before[b] then
      m_src[b].prev := before[b];
      m_src[b].changed := true;
    endif;
  endfor;
endrule;

-- Link-domain reset edge
rule "link reset"
  !resets_stopped
==>
var
  before: array [bit_t] of boolean;
begin
  for b: bit_t do
    before[b] := s_out(b);
  endfor;
  s_reset := WAIT_LOW;
  s_ack := false;
  s_req_toggle := false;
  s_ack_toggle := false;
  s_acc_valid := false;
  reset_syncs(s_sync);
  for b: bit_t do
    if s_out(b) != before[b] then
      s_src[b].prev := before[b];
      s_src[b].changed := true;
    endif;
  endfor;
endrule;

-- Both domains start in reset, with arbitrary request fields
ruleset start_id: id_t do
  startstate "both in reset"
  begin
    m_reset := WAIT_LOW;
    m_ack := false;
    m_state := A_IDLE;
    m_toggle := false;
    m_ack_toggle := false;
      m_id := start_id;
    m_id_changed := false;
    reset_syncs(m_sync);
    s_reset := WAIT_LOW;
    s_ack := false;
    s_req_toggle := false;
    s_ack_toggle := false;
    s_acc_valid := false;
    s_acc_id := start_id;
    reset_syncs(s_sync);
    for b: bit_t do
      m_src[b].prev := false;
      m_src[b].changed := false;
      s_src[b].prev := false;
      s_src[b].changed := false;
    endfor;
    resets_stopped := false;
    next_id := (start_id + 1) % ID_COUNT;
    last_id := start_id;
    for id: id_t do
      status[id] := FREE;
      executed[id] := 0;
    endfor;
    status[start_id] := DONE_OK;
  end;
endruleset;

-- Once resets stop, the link always reopens and a waiting access always ends
liveness "link reopens and the access ends"
  resets_stopped & m_reset = DONE & s_reset = DONE & !m_sync[B_IN_RESET].sync &
  !s_sync[B_IN_RESET].sync & m_state != A_WAIT;
