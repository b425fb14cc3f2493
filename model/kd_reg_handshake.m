const
  NONU: 2;
  RANGE_RETRIES: 1;      -- attempts are 1 + RANGE_RETRIES
  DN_DEPTH: 3;           -- downstream records in flight
  UP_DEPTH: 2;           -- REGISTER_ACKs in flight

  -- Design choices. Setting one to the other value replays a counterexample.
  DEREG_ON_GIVE_UP: true;   -- a failed ranging sends DEREGISTER
  DRAIN_HOLDS_DEREG: true;  -- the link stays DRAINING until its DEREGISTER is queued
  LOSE_DEREG: false;        -- the PON may lose a DEREGISTER

type
  onu_t: 0 .. NONU - 1;
  link_state_t: enum { L_FREE, L_RANGING, L_ACTIVE, L_DRAINING };
  ranging_t: enum { R_IDLE, R_WAIT, R_BACKOFF, R_GIVE_UP };
  onu_state_t: enum { O_IDLE, O_WAIT_REG, O_PENDING, O_REG };
  dn_kind_t: enum { D_REGISTER, D_RANGE, D_DEREG };

  dn_msg_t: record
    kind: dn_kind_t;
    onu: onu_t;           -- addressee of REGISTER and DEREGISTER
    fresh: boolean;       -- ranging GATE of the current attempt
  end;

  up_msg_t: record
    good: boolean;        -- LLID, NACK flag and RTT pass
    fresh: boolean;       -- sent in the window of the current attempt
  end;

var
  -- kd_cfg and the active link entry
  link_state: link_state_t;
  link_onu: onu_t;
  shadow_en: boolean;
  shadow_onu: onu_t;
  dereg_pending: boolean;
  dereg_onu: onu_t;

  -- kd_disc ranging
  ranging: ranging_t;
  failures: 0 .. RANGE_RETRIES;

  -- registration FIFO as seen by software, one entry per ONU
  regf: array [onu_t] of boolean;

  onu: array [onu_t] of onu_state_t;

  dn: array [0 .. DN_DEPTH - 1] of dn_msg_t;
  dn_count: 0 .. DN_DEPTH;
  up: array [0 .. UP_DEPTH - 1] of up_msg_t;
  up_count: 0 .. UP_DEPTH;

-- HELPERS

function holds_llid(o: onu_t): boolean;
begin
  return onu[o] = O_PENDING | onu[o] = O_REG;
end;

-- A full GATE queue stalls kd_disc, so senders wait for space.
function dn_space(): 0 .. DN_DEPTH;
begin
  return DN_DEPTH - dn_count;
end;

procedure send_down(k: dn_kind_t; o: onu_t);
begin
  assert dn_count < DN_DEPTH "downstream depth too small";
  dn[dn_count].kind := k;
  if k = D_RANGE then
    dn[dn_count].fresh := true;
  else
    dn[dn_count].onu := o;
  end;
  dn_count := dn_count + 1;
end;

procedure remove_down(i: 0 .. DN_DEPTH - 1);
begin
  for j: 0 .. DN_DEPTH - 2 do
    if j >= i then
      dn[j] := dn[j + 1];
    end;
  end;
  undefine dn[DN_DEPTH - 1];
  dn_count := dn_count - 1;
end;

-- The GATE queue sends by deadline. REGISTER and DEREGISTER are due when
-- queued, a ranging GATE only near its window, so a later REGISTER or
-- DEREGISTER can overtake a ranging GATE and nothing else overtakes.
function deliverable(i: 0 .. DN_DEPTH - 1): boolean;
begin
  if i >= dn_count then
    return false;
  end;
  if i = 0 then
    return true;
  end;
  if dn[i].kind = D_RANGE then
    return false;
  end;
  for j: 0 .. DN_DEPTH - 1 do
    if j < i & dn[j].kind != D_RANGE then
      return false;
    end;
  end;
  return true;
end;

procedure send_up(g: boolean; f: boolean);
begin
  assert up_count < UP_DEPTH "upstream depth too small";
  up[up_count].good := g;
  up[up_count].fresh := f;
  up_count := up_count + 1;
end;

procedure remove_up(i: 0 .. UP_DEPTH - 1);
begin
  for j: 0 .. UP_DEPTH - 2 do
    if j >= i then
      up[j] := up[j + 1];
    end;
  end;
  undefine up[UP_DEPTH - 1];
  up_count := up_count - 1;
end;

function fresh_in_flight(): boolean;
begin
  for i: 0 .. DN_DEPTH - 1 do
    if i < dn_count & dn[i].kind = D_RANGE & dn[i].fresh then
      return true;
    end;
  end;
  for i: 0 .. UP_DEPTH - 1 do
    if i < up_count & up[i].fresh then
      return true;
    end;
  end;
  return false;
end;

-- Windows never overlap, so an answer to an earlier GATE falls outside the
-- new window and fails the receive time check.
procedure start_attempt();
begin
  for i: 0 .. DN_DEPTH - 1 do
    if i < dn_count & dn[i].kind = D_RANGE then
      dn[i].fresh := false;
    end;
  end;
  for i: 0 .. UP_DEPTH - 1 do
    if i < up_count then
      up[i].fresh := false;
    end;
  end;
  send_down(D_REGISTER, link_onu);
  send_down(D_RANGE, link_onu);
  ranging := R_WAIT;
end;

procedure release_link();
begin
  link_state := L_FREE;
  undefine link_onu;
end;

procedure fail_attempt();
begin
  if failures = RANGE_RETRIES then
    ranging := R_GIVE_UP;
    undefine failures;
  else
    failures := failures + 1;
    ranging := R_BACKOFF;
  end;
end;

startstate
begin
  link_state := L_FREE;
  undefine link_onu;
  shadow_en := false;
  undefine shadow_onu;
  dereg_pending := false;
  undefine dereg_onu;
  ranging := R_IDLE;
  undefine failures;
  for o: onu_t do
    regf[o] := false;
    onu[o] := O_IDLE;
  end;
  undefine dn;
  dn_count := 0;
  undefine up;
  up_count := 0;
end;

-- DISCOVERY

-- Every unregistered ONU either answers the window or skips it (its random
-- offset and skip count). Two answers collide and neither is received.
ruleset answer0: boolean; answer1: boolean; lost: boolean do
  rule "discovery window"
    (answer0 & onu[0] = O_IDLE) | (answer1 & onu[1] = O_IDLE)
  ==>
  var senders: 0 .. NONU;
  var sender: onu_t;
  begin
    senders := 0;
    for o: onu_t do
      if onu[o] = O_IDLE & ((o = 0 & answer0) | (o = 1 & answer1)) then
        onu[o] := O_WAIT_REG;
        senders := senders + 1;
        sender := o;
      end;
    end;
    if senders = 1 & !lost then
      regf[sender] := true;
    end;
  end;
end;

ruleset o: onu_t do
  rule "ONU gives up waiting for REGISTER"
    onu[o] = O_WAIT_REG
  ==>
  begin
    onu[o] := O_IDLE;
  end;
end;

-- SOFTWARE

ruleset o: onu_t do
  rule "software adds the link for a discovered ONU"
    regf[o] & !shadow_en & (link_state = L_FREE | link_onu = o)
  ==>
  begin
    regf[o] := false;
    shadow_en := true;
    shadow_onu := o;
  end;

  rule "software drops a registration entry"
    regf[o]
  ==>
  begin
    regf[o] := false;
  end;
end;

rule "software removes the link"
  shadow_en
==>
begin
  shadow_en := false;
  undefine shadow_onu;
end;

-- A commit that enables a DRAINING link fails with DRAINING and changes nothing, so it has no rule.
rule "commit lands"
  (shadow_en & link_state = L_FREE) |
  (!shadow_en & (link_state = L_RANGING | link_state = L_ACTIVE))
==>
begin
  if shadow_en then
    link_state := L_RANGING;
    link_onu := shadow_onu;
  else
    -- kd_disc sees the link leave RANGING within a clock and drops the attempt
    link_state := L_DRAINING;
    ranging := R_IDLE;
    undefine failures;
  end;
end;

-- DRAIN

rule "drain completes"
  link_state = L_DRAINING & !dereg_pending & dn_space() >= 1
==>
begin
  if DRAIN_HOLDS_DEREG then
    send_down(D_DEREG, link_onu);
  else
    dereg_pending := true;
    dereg_onu := link_onu;
  end;
  release_link();
end;

rule "DEREGISTER leaves"
  dereg_pending & dn_space() >= 1
==>
begin
  send_down(D_DEREG, dereg_onu);
  dereg_pending := false;
  undefine dereg_onu;
end;

-- RANGING

-- An answer arrives within one window, long before a commit and a new
-- ranging window can follow, so an attempt starts with no answer in flight.
rule "first attempt"
  link_state = L_RANGING & ranging = R_IDLE & dn_space() >= 2 & up_count = 0
==>
begin
  failures := 0;
  start_attempt();
end;

-- The backoff is a delay only, so the retry may come at any later point.
rule "retry after backoff"
  link_state = L_RANGING & ranging = R_BACKOFF & dn_space() >= 2 & up_count = 0
==>
begin
  start_attempt();
end;

rule "ranging given up"
  link_state = L_RANGING & ranging = R_GIVE_UP & dn_space() >= 1
==>
begin
  if DEREG_ON_GIVE_UP then
    send_down(D_DEREG, link_onu);
  end;
  release_link();
  ranging := R_IDLE;
end;

-- The window ends before MISS_TIMEOUT passes, so the attempt can time out only
-- after its GATE has left or been cancelled and its ACK is delivered or lost.
rule "attempt times out"
  link_state = L_RANGING & ranging = R_WAIT & !fresh_in_flight()
==>
begin
  fail_attempt();
end;

ruleset i: 0 .. UP_DEPTH - 1 do
  rule "REGISTER_ACK reaches kd_disc"
    i < up_count
  ==>
  var good: boolean;
  begin
    good := up[i].good & up[i].fresh;
    remove_up(i);
    if link_state = L_RANGING & ranging = R_WAIT then
      if good then
        link_state := L_ACTIVE;
        ranging := R_IDLE;
        undefine failures;
      else
        fail_attempt();
      end;
    end;
  end;

  rule "REGISTER_ACK lost"
    i < up_count
  ==>
  begin
    remove_up(i);
  end;
end;

-- DOWNSTREAM

ruleset i: 0 .. DN_DEPTH - 1; reply: enum { A_GOOD, A_BAD_TIME, A_NACK }; ack_lost: boolean do
  rule "ONUs take a record"
    deliverable(i)
  ==>
  var m: dn_msg_t;
  var answers: 0 .. NONU;
  begin
    m := dn[i];
    remove_down(i);
    switch m.kind
    case D_REGISTER:
      switch onu[m.onu]
      case O_WAIT_REG, O_PENDING, O_REG:
        -- a repeated REGISTER follows a lost ACK, and the ONU answers again
        onu[m.onu] := O_PENDING;
      case O_IDLE:
        -- the ONU stopped waiting and ignores a REGISTER it no longer expects
      else
        error "REGISTER in unexpected ONU state";
      end;

    case D_RANGE:
      answers := 0;
      for o: onu_t do
        if holds_llid(o) then
          answers := answers + 1;
          if reply = A_NACK then
            onu[o] := O_IDLE;
          else
            onu[o] := O_REG;
          end;
        end;
      end;
      assert answers <= 1 "two ONUs answer one LLID";
      if answers = 1 & !ack_lost then
        send_up(reply = A_GOOD, m.fresh);
      end;

    case D_DEREG:
      switch onu[m.onu]
      case O_PENDING, O_REG:
        onu[m.onu] := O_IDLE;
      case O_IDLE, O_WAIT_REG:
        -- already without the LLID
      else
        error "DEREGISTER in unexpected ONU state";
      end;

    else
      error "unknown downstream record";
    end;
  end;
end;

-- The ranging GATE can be cancelled at its deadline and a REGISTER can be lost.
ruleset i: 0 .. DN_DEPTH - 1 do
  rule "downstream record lost"
    deliverable(i) & (dn[i].kind != D_DEREG | LOSE_DEREG)
  ==>
  begin
    remove_down(i);
  end;
end;

-- PROPERTIES

invariant "no LLID held by two ONUs"
  !(holds_llid(0) & holds_llid(1));

invariant "active link has its ONU registered once messages settle"
  (link_state = L_ACTIVE & dn_count = 0 & up_count = 0)
    -> (onu[link_onu] = O_REG &
        forall o: onu_t do o = link_onu | !holds_llid(o) end);

invariant "a FREE link leaves no ONU holding its LLID once messages settle"
  (link_state = L_FREE & dn_count = 0 & up_count = 0 & !dereg_pending)
    -> forall o: onu_t do !holds_llid(o) end;

liveness "the link can become active" link_state = L_ACTIVE;
liveness "ranging ends" link_state != L_RANGING;
liveness "draining ends" link_state != L_DRAINING;
