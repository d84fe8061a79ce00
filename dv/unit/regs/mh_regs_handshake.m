-- Register crossing model: toggle handshake with resets of either side
--
-- Each rule is one clock edge of one domain, in any order, so the two clocks
-- have no fixed relation. A synchronized bit whose source changed since the
-- last edge of the receiving domain may be captured old or new, on its own,
-- which is the one-cycle skew of a two-flop synchronizer. A reset is one
-- reset edge of its domain and can fall between any two edges. Access
-- identifiers count modulo ID_COUNT. Left out: read data, address decode and
-- the register contents, which only follow an executed access. The APB side
-- may end an access that it has not launched with PSLVERR at any edge, which
-- covers its wait on the link's in-reset flag, so that flag is left out.
-- Identifiers are symmetric under rotation, so one start state covers all.
--
-- The size is cut so that a run decides in a few minutes. After the power-on
-- reset of both sides, a run has at most LINK_RESETS link-domain resets and
-- APB_RESETS APB resets, in either order, and launches at most ACCESS_BUDGET
-- accesses. With two identifiers, an access executed two launches late is not
-- told apart from the latest one. Runs with two resets of one side, with
-- three or more resets, or with a fourth access are not explored. The known
-- failure at four flush steps needs one reset of each side and one access.
const
  ID_COUNT: 2;
  FLUSH_STEPS: 6;
  LINK_RESETS: 1;
  APB_RESETS: 1;
  ACCESS_BUDGET: 3;

type
  id_t: 0..ID_COUNT-1;
  step_t: 0..FLUSH_STEPS;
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

-- Bit order of each crossing: open, flush bit, flush echo, toggle
const
  B_OPEN: 0;
  B_HS: 1;
  B_ECHO: 2;
  B_TOGGLE: 3;

var
  -- APB side
  m_open: boolean;
  m_hs: boolean;
  m_echo: boolean;
  m_steps: step_t;
  m_state: apb_e;
  m_toggle: boolean;
  m_ack_toggle: boolean;
  m_id: id_t;
  m_id_changed: boolean;
  m_sync: array [bit_t] of sync_t;
  m_src: array [bit_t] of source_t;

  -- Link side
  s_open: boolean;
  s_hs: boolean;
  s_echo: boolean;
  s_steps: step_t;
  s_req_toggle: boolean;
  s_ack_toggle: boolean;
  s_acc_valid: boolean;
  s_acc_id: id_t;
  s_sync: array [bit_t] of sync_t;
  s_src: array [bit_t] of source_t;

  -- Scoreboard, and a switch that stops further resets for the progress checks
  resets_stopped: boolean;
  link_resets_left: 0..LINK_RESETS;
  apb_resets_left: 0..APB_RESETS;
  launches_left: 0..ACCESS_BUDGET;
  next_id: id_t;
  last_id: id_t;
  status: array [id_t] of status_e;
  executed: array [id_t] of 0..2;
  erased: array [id_t] of boolean;

-- Values each side drives into the crossing
function m_out(b: bit_t): boolean;
begin
  switch b
    case B_OPEN: return m_open;
    case B_HS: return m_hs;
    case B_ECHO: return m_echo;
    else return m_toggle;
  endswitch;
end;

function s_out(b: bit_t): boolean;
begin
  switch b
    case B_OPEN: return s_open;
    case B_HS: return s_hs;
    case B_ECHO: return s_echo;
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

-- A late capture is only a choice for a bit whose source changed
function late_ok(late: 0..15; src: array [bit_t] of source_t): boolean;
begin
  for b: bit_t do
    if chosen(late, b) & !src[b].changed then return false; endif;
  endfor;
  return true;
end;

-- Synchronizer reset values. The APB side takes the link as open and the link
-- side takes the APB as closed; both take the far echo as not matching.
procedure reset_syncs(var syncs: array [bit_t] of sync_t; far_open: boolean);
begin
  for b: bit_t do
    syncs[b].meta := (b = B_ECHO) | (b = B_OPEN & far_open);
    syncs[b].sync := (b = B_ECHO) | (b = B_OPEN & far_open);
  endfor;
end;

-- APB clock edge; late selects the bits captured with their old value
ruleset late: 0..15; start: boolean; give_up: boolean do
  rule "APB edge"
    !(start & (m_state != A_IDLE | launches_left = 0)) & !(give_up & m_state != A_PEND) &
    late_ok(late, s_src)
  ==>
  var
    before: array [bit_t] of boolean;
    far_open: boolean;
    match: boolean;
    launch: boolean;
    respond: boolean;
    state_nxt: apb_e;
    value: boolean;
  begin
    for b: bit_t do
      before[b] := m_out(b);
    endfor;
    far_open := m_sync[B_OPEN].sync;
    match := m_sync[B_ECHO].sync = m_hs;

    -- Access sequencing
    launch := false;
    respond := false;
    state_nxt := m_state;
    switch m_state
      case A_IDLE:
        if start then state_nxt := A_PEND; endif;
      case A_PEND:
        if give_up then
          respond := true;
        elsif m_open & far_open & m_ack_toggle = m_toggle then
          launch := true;
        endif;
      case A_WAIT:
        if !far_open then
          respond := true;
          assert executed[m_id] = 0 | erased[m_id]
            "access ended with PSLVERR after it was performed";
          status[m_id] := DONE_ERR;
          executed[m_id] := 0;
          erased[m_id] := false;
        elsif m_ack_toggle = m_toggle then
          respond := true;
          assert executed[m_id] = 1 "access completed without being executed exactly once";
          status[m_id] := DONE_OK;
          executed[m_id] := 0;
          erased[m_id] := false;
        endif;
      case A_RESP:
        state_nxt := A_IDLE;
    endswitch;

    if launch then
      state_nxt := A_WAIT;
      m_toggle := !m_toggle;
      m_id := next_id;
      m_id_changed := true;
      status[next_id] := LAUNCHED;
      executed[next_id] := 0;
      erased[next_id] := false;
      last_id := next_id;
      next_id := (next_id + 1) % ID_COUNT;
      launches_left := launches_left - 1;
    endif;
    if respond then state_nxt := A_RESP; endif;
    m_state := state_nxt;

    -- Flush after reset
    if !m_open & match then
      if m_steps = FLUSH_STEPS - 1 then
        m_open := true;
      else
        m_hs := !m_hs;
      endif;
      m_steps := m_steps + 1;
    endif;

    -- Flops of this edge
    m_echo := m_sync[B_HS].sync;
    m_ack_toggle := m_sync[B_TOGGLE].sync;
    for b: bit_t do
      m_sync[b].sync := m_sync[b].meta;
      value := s_out(b);
      if s_src[b].changed & chosen(late, b) then
        value := s_src[b].prev;
      endif;
      m_sync[b].meta := value;
      s_src[b].changed := false;
      s_src[b].prev := false;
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
    late_ok(late, m_src)
  ==>
  var
    before: array [bit_t] of boolean;
    far_open: boolean;
    match: boolean;
    run: boolean;
    capture: boolean;
    exec: boolean;
    value: boolean;
  begin
    for b: bit_t do
      before[b] := s_out(b);
    endfor;
    far_open := s_sync[B_OPEN].sync;
    match := s_sync[B_ECHO].sync = s_hs;
    run := s_open & far_open;
    capture := run & !s_acc_valid & s_req_toggle != s_ack_toggle;
    exec := run & s_acc_valid;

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

    -- Follow the request toggle while either side is closed
    if !run then
      s_ack_toggle := s_req_toggle;
    elsif exec then
      s_ack_toggle := !s_ack_toggle;
    endif;
    s_acc_valid := capture;
    if !capture then s_acc_id := 0; endif;

    -- Flush after reset
    if !s_open & match then
      if s_steps = FLUSH_STEPS - 1 then
        s_open := true;
      else
        s_hs := !s_hs;
      endif;
      s_steps := s_steps + 1;
    endif;

    -- Flops of this edge
    s_echo := s_sync[B_HS].sync;
    s_req_toggle := s_sync[B_TOGGLE].sync;
    for b: bit_t do
      s_sync[b].sync := s_sync[b].meta;
      value := m_out(b);
      if m_src[b].changed & chosen(late, b) then
        value := m_src[b].prev;
      endif;
      s_sync[b].meta := value;
      m_src[b].changed := false;
      m_src[b].prev := false;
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

-- Resets stop by choice, or once the budget is spent, so that a run with no
-- reset left is never kept twice
rule "stop resets"
  !resets_stopped
==>
begin
  resets_stopped := true;
endrule;

-- APB reset edge; the request fields keep their value
rule "APB reset"
  !resets_stopped & apb_resets_left > 0
==>
var
  before: array [bit_t] of boolean;
begin
  for b: bit_t do
    before[b] := m_out(b);
  endfor;
  apb_resets_left := apb_resets_left - 1;
  resets_stopped := link_resets_left = 0 & apb_resets_left = 0;
  if m_state = A_WAIT & status[m_id] = LAUNCHED then
    status[m_id] := ABORTED;
  endif;
  m_open := false;
  m_hs := false;
  m_echo := false;
  m_steps := 0;
  m_state := A_IDLE;
  m_toggle := false;
  m_ack_toggle := false;
  reset_syncs(m_sync, true);
  for b: bit_t do
    if m_out(b) != before[b] then
      m_src[b].prev := before[b];
      m_src[b].changed := true;
    endif;
  endfor;
endrule;

-- Link-domain reset edge; it clears the register file, so what it executed is gone
rule "link reset"
  !resets_stopped & link_resets_left > 0
==>
var
  before: array [bit_t] of boolean;
begin
  for b: bit_t do
    before[b] := s_out(b);
  endfor;
  link_resets_left := link_resets_left - 1;
  resets_stopped := link_resets_left = 0 & apb_resets_left = 0;
  for id: id_t do
    if executed[id] > 0 then erased[id] := true; endif;
  endfor;
  s_open := false;
  s_hs := false;
  s_echo := false;
  s_steps := 0;
  s_req_toggle := false;
  s_ack_toggle := false;
  s_acc_valid := false;
  reset_syncs(s_sync, false);
  for b: bit_t do
    if s_out(b) != before[b] then
      s_src[b].prev := before[b];
      s_src[b].changed := true;
    endif;
  endfor;
endrule;

-- Both domains start in reset, with the request fields of an earlier access
startstate "both in reset"
  var
    start_id: id_t;
  begin
    start_id := 0;
    m_open := false;
    m_hs := false;
    m_echo := false;
    m_steps := 0;
    m_state := A_IDLE;
    m_toggle := false;
    m_ack_toggle := false;
    m_id := start_id;
    m_id_changed := false;
    reset_syncs(m_sync, true);
      s_open := false;
    s_hs := false;
    s_echo := false;
    s_steps := 0;
    s_req_toggle := false;
    s_ack_toggle := false;
    s_acc_valid := false;
    s_acc_id := start_id;
    reset_syncs(s_sync, false);
    for b: bit_t do
      m_src[b].prev := false;
      m_src[b].changed := false;
      s_src[b].prev := false;
      s_src[b].changed := false;
    endfor;
    resets_stopped := false;
    link_resets_left := LINK_RESETS;
    apb_resets_left := APB_RESETS;
    launches_left := ACCESS_BUDGET;
    next_id := (start_id + 1) % ID_COUNT;
    last_id := start_id;
    for id: id_t do
      status[id] := FREE;
      executed[id] := 0;
      erased[id] := false;
    endfor;
    status[start_id] := DONE_OK;
  end;

-- Once resets stop, both sides always open again and a waiting access always ends
liveness "both sides open and the access ends"
  resets_stopped & m_open & s_open & m_state != A_WAIT;
