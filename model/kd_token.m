const
  NLINK: 2;
  NSERIAL: 3;            -- window serial modulo
  GQ_DEPTH: 2;
  AIR_DEPTH: 1;          -- windows per link sent and not yet retired

  -- Design choices. Setting one to the other value replays a counterexample.
  SAME_LINK_STALL: true;     -- selection waits while the check stage holds the same link
  FILTER_REPOLL: true;       -- a RETIRE or CANCEL for a window that holds no token is not stored
  START_APART: true;         -- START has its own pending bit beside RETIRE and CANCEL

type
  link_t: scalarset(NLINK);
  serial_t: 0 .. NSERIAL - 1;
  state_t: enum { S_FREE, S_RANGING, S_ACTIVE, S_DRAINING };
  kind_t: enum { K_REPORT, K_RETIRE, K_CANCEL, K_START };
  verdict_t: enum { V_GRANT, V_CLOSE, V_DROP };
  event_t: enum { EV_NONE, EV_REPORT_IN, EV_REPORT_OUT, EV_SEND, EV_CANCEL, EV_RETIRE,
                  EV_RANGED, EV_UNBLOCK, EV_COMMIT, EV_TIME_LOAD };

  link_ctx_t: record
    state: state_t;
    awaiting: boolean;
    busy: boolean;
    serial: serial_t;
    served: boolean;
    enable: boolean;       -- shadow enable written by software
  end;

  repoll_t: record
    valid: boolean;
    kind: kind_t;          -- K_RETIRE or K_CANCEL, or K_START when START shares the entry
    serial: serial_t;
  end;

  request_t: record
    valid: boolean;
    kind: kind_t;
    link: link_t;
    serial: serial_t;      -- REPORT: window answered, undefined when outside every window
    held: boolean;         -- held at the check stage for a commit
    -- token flops sampled at selection
    snap_state: state_t;
    snap_awaiting: boolean;
    snap_busy: boolean;
    snap_serial: serial_t;
  end;

  grant_t: record
    valid: boolean;
    link: link_t;
    serial: serial_t;
    epoch: boolean;
  end;

  window_t: record
    link: link_t;
    serial: serial_t;
  end;

  air_t: record
    serial: serial_t;
    reported: boolean;
  end;

var
  ctx: array [link_t] of link_ctx_t;
  repoll: array [link_t] of repoll_t;
  start_pending: array [link_t] of boolean;

  rpt_in: request_t;     -- s_rpt record waiting at the intake
  check: request_t;
  alloc: grant_t;

  gq: array [0 .. GQ_DEPTH - 1] of window_t;
  gq_count: 0 .. GQ_DEPTH;
  air: array [link_t] of array [0 .. AIR_DEPTH - 1] of air_t;
  air_count: array [link_t] of 0 .. AIR_DEPTH;

  epoch: boolean;
  commit_pending: boolean;
  prefer_rpt: boolean;
  rr_link: link_t;

-- HELPERS

function any_active(): boolean;
begin
  return exists l: link_t do ctx[l].state = S_ACTIVE end;
end;

procedure clear_request(var r: request_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_grant(var g: grant_t);
begin
  undefine g;
  g.valid := false;
end;

procedure clear_repoll(l: link_t);
begin
  undefine repoll[l];
  repoll[l].valid := false;
end;

procedure set_repoll(l: link_t; k: kind_t; s: serial_t);
begin
  if FILTER_REPOLL & !(ctx[l].awaiting & ctx[l].serial = s) then
    return;
  end;
  repoll[l].valid := true;
  repoll[l].kind := k;
  repoll[l].serial := s;
end;

procedure set_start(l: link_t);
begin
  if START_APART then
    start_pending[l] := true;
  else
    repoll[l].valid := true;
    repoll[l].kind := K_START;
    undefine repoll[l].serial;
  end;
end;

procedure gq_pop();
begin
  for i: 0 .. GQ_DEPTH - 1 do
    if i + 1 < GQ_DEPTH then
      gq[i] := gq[i + 1];
    end;
  end;
  undefine gq[GQ_DEPTH - 1];
  gq_count := gq_count - 1;
end;

-- Windows retire in the order they were sent
procedure air_pop(l: link_t);
begin
  for j: 0 .. AIR_DEPTH - 1 do
    if j + 1 < AIR_DEPTH then
      air[l][j] := air[l][j + 1];
    end;
  end;
  undefine air[l][AIR_DEPTH - 1];
  air_count[l] := air_count[l] - 1;
end;

function request_for(l: link_t): boolean;
begin
  return (check.valid & check.link = l) | (rpt_in.valid & rpt_in.link = l) |
         repoll[l].valid | start_pending[l];
end;

-- A DRAINING link with no token, no request and no pending re-poll is freed.
procedure drain_check(l: link_t);
begin
  if ctx[l].state = S_DRAINING & !ctx[l].awaiting & !ctx[l].busy & !request_for(l) then
    ctx[l].state := S_FREE;
    ctx[l].served := false;
  end;
end;

procedure sample(var r: request_t; c: link_ctx_t);
begin
  r.snap_state := c.state;
  r.snap_awaiting := c.awaiting;
  r.snap_busy := c.busy;
  r.snap_serial := c.serial;
end;

function other(k: link_t): link_t;
var o: link_t;
begin
  for j: link_t do
    if j != k then
      o := j;
    end;
  end;
  return o;
end;

function candidate(k: link_t; blocked: boolean; blocked_link: link_t): boolean;
begin
  return (repoll[k].valid | start_pending[k]) & !(SAME_LINK_STALL & blocked & blocked_link = k);
end;

-- Intake verdict on the sampled token. The request goes to allocation, closes
-- a DRAINING link's token, or is dropped.
function verdict(r: request_t): verdict_t;
begin
  switch r.kind
  case K_REPORT:
    if r.snap_state != S_ACTIVE & r.snap_state != S_DRAINING then return V_DROP; end;
    if !r.snap_awaiting then return V_DROP; end;
    if isundefined(r.serial) then return V_DROP; end;
    if r.serial != r.snap_serial then return V_DROP; end;
  case K_RETIRE, K_CANCEL:
    if r.snap_state != S_ACTIVE & r.snap_state != S_DRAINING then return V_DROP; end;
    if !r.snap_awaiting | r.serial != r.snap_serial then return V_DROP; end;
  case K_START:
    if r.snap_state != S_ACTIVE | r.snap_busy | r.snap_awaiting then return V_DROP; end;
  end;
  if r.snap_state = S_DRAINING then
    return V_CLOSE;
  end;
  return V_GRANT;
end;

startstate
begin
  for l: link_t do
    ctx[l].state := S_FREE;
    ctx[l].awaiting := false;
    ctx[l].busy := false;
    ctx[l].serial := 0;
    ctx[l].served := false;
    ctx[l].enable := false;
    clear_repoll(l);
    start_pending[l] := false;
    undefine air[l];
    air_count[l] := 0;
  end;
  clear_request(rpt_in);
  clear_request(check);
  clear_grant(alloc);
  undefine gq;
  gq_count := 0;
  epoch := false;
  commit_pending := false;
  prefer_rpt := false;
  for k: link_t do
    rr_link := k;
  end;
end;

-- CLOCK

-- At most one outside event happens in a clock. It lands after the pipeline
-- has read its inputs, so a re-poll set in the clock that consumes the entry
-- survives.
ruleset ev: event_t; l: link_t; which: 0 .. AIR_DEPTH - 1 do
  rule "clock"
    -- event preconditions; events that name no link ignore l
    (ev = EV_NONE & which = 0) |
    (ev = EV_REPORT_IN & !rpt_in.valid & which < air_count[l] & !air[l][which].reported) |
    (ev = EV_REPORT_OUT & !rpt_in.valid & which = 0 &
      (ctx[l].state = S_ACTIVE | ctx[l].state = S_DRAINING)) |
    (ev = EV_SEND & gq_count > 0 & l = gq[0].link & which = 0 & air_count[l] < AIR_DEPTH) |
    (ev = EV_CANCEL & gq_count > 0 & l = gq[0].link & which = 0) |
    (ev = EV_RETIRE & air_count[l] > 0 & which = 0) |
    (ev = EV_RANGED & ctx[l].state = S_RANGING & which = 0) |
    (ev = EV_UNBLOCK & which = 0) |
    (ev = EV_COMMIT & !commit_pending & which = 0) |
    (ev = EV_TIME_LOAD & which = 0)
  ==>
  var v: verdict_t;
  var start_ctx: array [link_t] of link_ctx_t;
  var check_free: boolean;      -- the check stage takes a new request this clock
  var alloc_free: boolean;
  var decided: boolean;
  var decided_link: link_t;
  var pick_rpt: boolean;
  var pick_repoll: boolean;
  var pick_link: link_t;
  var next_check: request_t;
  var swap: boolean;
  begin
    decided := false;
    undefine decided_link;
    clear_request(next_check);
    start_ctx := ctx;

    -- TIMELINE PLACEMENT
    alloc_free := !alloc.valid;
    if alloc.valid & gq_count < GQ_DEPTH then
      ctx[alloc.link].awaiting := true;
      ctx[alloc.link].busy := false;
      ctx[alloc.link].serial := alloc.serial;
      gq[gq_count].link := alloc.link;
      gq[gq_count].serial := alloc.serial;
      gq_count := gq_count + 1;
      clear_grant(alloc);
      alloc_free := true;
    end;

    -- CHECK STAGE
    check_free := !check.valid;
    if check.valid then
      v := verdict(check);
      if v = V_GRANT & commit_pending & ctx[check.link].served then
        check.held := true;       -- this request opens the next cycle
      elsif v = V_GRANT & !alloc_free then
        -- allocation full, wait
      else
        decided := true;
        decided_link := check.link;
        if v = V_GRANT then
          assert ctx[check.link].state = S_ACTIVE "grant for a link that is not ACTIVE";
          ctx[check.link].awaiting := false;
          ctx[check.link].busy := true;
          if ctx[check.link].served then
            for k: link_t do
              ctx[k].served := false;
            end;
          end;
          ctx[check.link].served := true;
          alloc.valid := true;
          alloc.link := check.link;
          alloc.serial := (ctx[check.link].serial + 1) % NSERIAL;
          alloc.epoch := epoch;
        elsif v = V_CLOSE then
          ctx[check.link].awaiting := false;
        end;
        clear_request(check);
        check_free := true;
      end;
    end;

    -- SELECTION
    -- Token flops are sampled before the check stage writes them this clock.
    pick_rpt := false;
    pick_repoll := false;
    if check_free then
      if rpt_in.valid & !(SAME_LINK_STALL & decided & decided_link = rpt_in.link) then
        pick_rpt := true;
      end;
      if candidate(rr_link, decided, decided_link) then
        pick_repoll := true;
        pick_link := rr_link;
      elsif candidate(other(rr_link), decided, decided_link) then
        pick_repoll := true;
        pick_link := other(rr_link);
      end;
      if pick_rpt & pick_repoll then
        pick_rpt := prefer_rpt;
        pick_repoll := !prefer_rpt;
      end;
      if pick_rpt then
        next_check := rpt_in;
        clear_request(rpt_in);
        prefer_rpt := false;
      elsif pick_repoll then
        next_check.valid := true;
        next_check.link := pick_link;
        if repoll[pick_link].valid then
          next_check.kind := repoll[pick_link].kind;
          if repoll[pick_link].kind != K_START then
            next_check.serial := repoll[pick_link].serial;
          end;
          clear_repoll(pick_link);
        else
          next_check.kind := K_START;
          start_pending[pick_link] := false;
        end;
        prefer_rpt := true;
        rr_link := other(pick_link);
      end;
    end;

    -- Token flops as they were at the start of the clock
    if next_check.valid then
      next_check.held := false;
      sample(next_check, start_ctx[next_check.link]);
    end;

    -- COMMIT
    swap := commit_pending & !(alloc.valid & alloc.epoch != epoch) &
            ((check.valid & check.held) | (!check.valid & !next_check.valid & !any_active()));
    if swap then
      epoch := !epoch;
      commit_pending := false;
      for k: link_t do
        if ctx[k].enable & ctx[k].state = S_FREE then
          ctx[k].state := S_RANGING;
        elsif !ctx[k].enable & ctx[k].state != S_FREE then
          ctx[k].state := S_DRAINING;
        end;
      end;
      -- the held request is checked again against the new state
      if check.valid then
        check.held := false;
        sample(check, ctx[check.link]);
      end;
    end;

    -- EVENTS
    switch ev
    case EV_NONE:
    case EV_REPORT_IN:
      air[l][which].reported := true;
      rpt_in.valid := true;
      rpt_in.kind := K_REPORT;
      rpt_in.link := l;
      rpt_in.serial := air[l][which].serial;
      rpt_in.held := false;
    case EV_REPORT_OUT:
      rpt_in.valid := true;
      rpt_in.kind := K_REPORT;
      rpt_in.link := l;
      undefine rpt_in.serial;
      rpt_in.held := false;
    case EV_SEND:
      air[l][air_count[l]].serial := gq[0].serial;
      air[l][air_count[l]].reported := false;
      air_count[l] := air_count[l] + 1;
      gq_pop();
    case EV_CANCEL:
      set_repoll(l, K_CANCEL, gq[0].serial);
      gq_pop();
    case EV_RETIRE:
      set_repoll(l, K_RETIRE, air[l][0].serial);
      air_pop(l);
    case EV_RANGED:
      -- a commit in the same clock wins
      if ctx[l].state = S_RANGING then
        ctx[l].state := S_ACTIVE;
        set_start(l);
      end;
    case EV_UNBLOCK:
      for k: link_t do
        set_start(k);
      end;
    case EV_COMMIT:
      ctx[l].enable := !ctx[l].enable;
      commit_pending := true;
    case EV_TIME_LOAD:
      undefine gq;
      gq_count := 0;
      for k: link_t do
        ctx[k].awaiting := false;
        undefine air[k];
        air_count[k] := 0;
        set_start(k);
      end;
    end;

    -- The request selected this clock enters the check stage with the flops
    -- it read, which are the ones from before this clock's writes.
    if next_check.valid then
      check := next_check;
    end;

    -- DRAIN CHECK
    if decided then
      drain_check(decided_link);
    end;
    if swap then
      for k: link_t do
        drain_check(k);
      end;
    end;
  end;
end;

-- PROPERTIES

-- A link places far fewer windows than the serial range within the life of
-- one window (placement to retirement), so two live windows never share a
-- serial. States that break this are outside the design and discarded.
assume "serials do not wrap within a window's life"
  forall k: link_t do
    forall i: 0 .. AIR_DEPTH - 1 do
      i >= air_count[k] |
      ((forall j: 0 .. AIR_DEPTH - 1 do j >= air_count[k] | j = i | air[k][j].serial != air[k][i].serial end) &
       (forall j: 0 .. GQ_DEPTH - 1 do j >= gq_count | gq[j].link != k | gq[j].serial != air[k][i].serial end) &
       !(alloc.valid & alloc.link = k & alloc.serial = air[k][i].serial))
    end
  end;

invariant "at most one outstanding grant per link"
  forall k: link_t do
    (ctx[k].busy -> !ctx[k].awaiting) &
    (ctx[k].busy = (alloc.valid & alloc.link = k)) &
    forall i: 0 .. GQ_DEPTH - 1 do
      i >= gq_count | gq[i].link != k | (ctx[k].awaiting & gq[i].serial = ctx[k].serial)
    end
  end;

invariant "a held token can still close"
  forall k: link_t do
    ctx[k].awaiting ->
      ((exists i: 0 .. GQ_DEPTH - 1 do i < gq_count & gq[i].link = k & gq[i].serial = ctx[k].serial end) |
       (exists i: 0 .. AIR_DEPTH - 1 do i < air_count[k] & air[k][i].serial = ctx[k].serial end) |
       (repoll[k].valid & repoll[k].kind != K_START & repoll[k].serial = ctx[k].serial) |
       (check.valid & check.link = k & !isundefined(check.serial) & check.serial = ctx[k].serial &
        check.kind != K_START) |
       (rpt_in.valid & rpt_in.link = k & !isundefined(rpt_in.serial) & rpt_in.serial = ctx[k].serial))
  end;

invariant "an active link without a token has a request on its way"
  forall k: link_t do
    (ctx[k].state = S_ACTIVE & !ctx[k].awaiting & !ctx[k].busy) ->
      (start_pending[k] | (repoll[k].valid & repoll[k].kind = K_START) |
       (check.valid & check.link = k))
  end;

invariant "no grant for a link outside ACTIVE and DRAINING"
  !alloc.valid | ctx[alloc.link].state = S_ACTIVE | ctx[alloc.link].state = S_DRAINING;

-- With the token invariant above, this makes every drain end: the window
-- closes, and the check that closes or drops the last request frees the link.
invariant "a DRAINING link still has something to close"
  forall k: link_t do
    ctx[k].state = S_DRAINING -> (ctx[k].awaiting | ctx[k].busy | request_for(k))
  end;

liveness "commit lands" !commit_pending;
