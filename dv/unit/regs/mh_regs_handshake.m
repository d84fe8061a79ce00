-- Register crossing model

-- Size of a run. After the power-on reset of both sides, a run has at most
-- LINK_RESETS link-domain resets and APB_RESETS APB resets and launches at most
-- ACCESS_BUDGET accesses. PROGRESS_ROUNDS = 0 checks safety only. Above zero,
-- resets may stop at any point, and from then on, or from a later access start,
-- both sides must be open with no access outstanding after that many rounds. A
-- round is a link edge with at least one APB edge since the previous round.
const
  ID_COUNT: 2;
  FLUSH_STEPS: 6;
  LINK_RESETS: 1;
  APB_RESETS: 1;
  ACCESS_BUDGET: 2;
  PROGRESS_ROUNDS: 0;

type
  id_t: 0..ID_COUNT-1;
  step_t: 0..FLUSH_STEPS;
  round_t: 0..PROGRESS_ROUNDS;
  apb_e: enum { A_IDLE, A_PEND, A_WAIT, A_RESP };
  status_e: enum { FREE, LAUNCHED, DONE_OK, DONE_ERR, ABORTED };
  bit_t: 0..3;
  sync_t: record
    meta: boolean;
    sync: boolean;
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
  m_changed: array [bit_t] of boolean;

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
  s_changed: array [bit_t] of boolean;

  -- Scoreboard
  link_resets_left: 0..LINK_RESETS;
  apb_resets_left: 0..APB_RESETS;
  launches_left: 0..ACCESS_BUDGET;
  next_id: id_t;
  last_id: id_t;
  status: array [id_t] of status_e;
  executed: array [id_t] of 0..2;
  erased: array [id_t] of boolean;

  -- Progress rounds
  resets_stopped: boolean;
  rounds: round_t;
  apb_ticked: boolean;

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

-- Synchronizer reset values. The APB side takes the link as open and the link
-- side takes the APB as closed; both take the far echo as not matching.
procedure reset_syncs(var syncs: array [bit_t] of sync_t; far_open: boolean);
begin
  for b: bit_t do
    syncs[b].meta := (b = B_ECHO) | (b = B_OPEN & far_open);
    syncs[b].sync := (b = B_ECHO) | (b = B_OPEN & far_open);
  endfor;
end;

-- Both sides open with no access outstanding
function settled(): boolean;
begin
  return m_open & s_open & (m_state = A_IDLE | m_state = A_RESP);
end;

-- APB clock edge
--
-- A bit that changed since the last edge may be captured late, with its value
-- before the change, on its own. The value before the latest change of a
-- boolean is always the inverse of the present one. The give-up timer is left
-- out, because a pending access that ends with PSLVERR changes nothing in the
-- crossing and a new one may start at any edge.
ruleset late_open: boolean; late_hs: boolean; late_echo: boolean; late_toggle: boolean;
        start: boolean do
  rule "APB edge"
    (!late_open | s_changed[B_OPEN]) & (!late_hs | s_changed[B_HS]) &
    (!late_echo | s_changed[B_ECHO]) & (!late_toggle | s_changed[B_TOGGLE]) &
    (!start | m_state = A_IDLE & launches_left > 0)
  ==>
  var
    open_before: boolean;
    hs_before: boolean;
    echo_before: boolean;
    toggle_before: boolean;
    far_open: boolean;
    match: boolean;
    launch: boolean;
    respond: boolean;
    state_nxt: apb_e;
  begin
    open_before := m_open;
    hs_before := m_hs;
    echo_before := m_echo;
    toggle_before := m_toggle;
    far_open := m_sync[B_OPEN].sync;
    match := m_sync[B_ECHO].sync = m_hs;

    -- Access sequencing
    launch := false;
    respond := false;
    state_nxt := m_state;
    switch m_state
      case A_IDLE:
        if start then
          state_nxt := A_PEND;
          rounds := 0;
          apb_ticked := false;
        endif;
      case A_PEND:
        if m_open & far_open & m_ack_toggle = m_toggle then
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
    m_sync[B_OPEN].sync := m_sync[B_OPEN].meta;
    m_sync[B_HS].sync := m_sync[B_HS].meta;
    m_sync[B_ECHO].sync := m_sync[B_ECHO].meta;
    m_sync[B_TOGGLE].sync := m_sync[B_TOGGLE].meta;
    m_sync[B_OPEN].meta := s_open != late_open;
    m_sync[B_HS].meta := s_hs != late_hs;
    m_sync[B_ECHO].meta := s_echo != late_echo;
    m_sync[B_TOGGLE].meta := s_ack_toggle != late_toggle;
    s_changed[B_OPEN] := false;
    s_changed[B_HS] := false;
    s_changed[B_ECHO] := false;
    s_changed[B_TOGGLE] := false;

    -- Record what changed for the link side
    m_changed[B_OPEN] := m_changed[B_OPEN] | m_open != open_before;
    m_changed[B_HS] := m_changed[B_HS] | m_hs != hs_before;
    m_changed[B_ECHO] := m_changed[B_ECHO] | m_echo != echo_before;
    m_changed[B_TOGGLE] := m_changed[B_TOGGLE] | m_toggle != toggle_before;

    -- Count rounds
    if resets_stopped then apb_ticked := true; endif;
  endrule;
endruleset;

-- Link clock edge
ruleset late_open: boolean; late_hs: boolean; late_echo: boolean; late_toggle: boolean do
  rule "link edge"
    (!late_open | m_changed[B_OPEN]) & (!late_hs | m_changed[B_HS]) &
    (!late_echo | m_changed[B_ECHO]) & (!late_toggle | m_changed[B_TOGGLE])
  ==>
  var
    open_before: boolean;
    hs_before: boolean;
    echo_before: boolean;
    toggle_before: boolean;
    far_open: boolean;
    match: boolean;
    run: boolean;
    capture: boolean;
    exec: boolean;
  begin
    open_before := s_open;
    hs_before := s_hs;
    echo_before := s_echo;
    toggle_before := s_ack_toggle;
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

    -- Read the request fields straight from the APB flops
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
    s_sync[B_OPEN].sync := s_sync[B_OPEN].meta;
    s_sync[B_HS].sync := s_sync[B_HS].meta;
    s_sync[B_ECHO].sync := s_sync[B_ECHO].meta;
    s_sync[B_TOGGLE].sync := s_sync[B_TOGGLE].meta;
    s_sync[B_OPEN].meta := m_open != late_open;
    s_sync[B_HS].meta := m_hs != late_hs;
    s_sync[B_ECHO].meta := m_echo != late_echo;
    s_sync[B_TOGGLE].meta := m_toggle != late_toggle;
    m_changed[B_OPEN] := false;
    m_changed[B_HS] := false;
    m_changed[B_ECHO] := false;
    m_changed[B_TOGGLE] := false;
    m_id_changed := false;

    -- Record what changed for the APB side
    s_changed[B_OPEN] := s_changed[B_OPEN] | s_open != open_before;
    s_changed[B_HS] := s_changed[B_HS] | s_hs != hs_before;
    s_changed[B_ECHO] := s_changed[B_ECHO] | s_echo != echo_before;
    s_changed[B_TOGGLE] := s_changed[B_TOGGLE] | s_ack_toggle != toggle_before;

    -- Count rounds
    if apb_ticked then
      apb_ticked := false;
      if rounds < PROGRESS_ROUNDS then rounds := rounds + 1; endif;
    endif;
  endrule;
endruleset;

-- Stop resets by choice, or once the budget is spent, so that a run with no
-- reset left is never kept twice
rule "stop resets"
  PROGRESS_ROUNDS > 0 & !resets_stopped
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
  resets_stopped := PROGRESS_ROUNDS > 0 & link_resets_left = 0 & apb_resets_left = 0;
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
    if m_out(b) != before[b] then m_changed[b] := true; endif;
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
  resets_stopped := PROGRESS_ROUNDS > 0 & link_resets_left = 0 & apb_resets_left = 0;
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
    if s_out(b) != before[b] then s_changed[b] := true; endif;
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
      m_changed[b] := false;
      s_changed[b] := false;
    endfor;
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
    resets_stopped := false;
    rounds := 0;
    apb_ticked := false;
  end;

-- Settle within the round bound once resets stop
invariant "both sides open and the access ends within the round bound"
  PROGRESS_ROUNDS = 0 | !resets_stopped | rounds < PROGRESS_ROUNDS | settled();
