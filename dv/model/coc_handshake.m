-- DFI handshakes of two subchannels around the shared training engine

const
  AckTimeout: 2;
  ReleaseTimeout: 2;
  ResponseWindow: 2;
  BackoffTime: 2;
  RecoverLowTime: 2;

  -- rule switches, all true in the decided protocol
  HoldMasterInResponse: true;
  DropMoveInFlight: true;
  RestartIntervalOnCommit: true;
  HoldUpdateWhileDirty: true;

type
  subch_t: 0..1;
  owner_t: 0..2;
  count_t: 0..3;

  master_t: enum { M_IDLE, M_REQ, M_WIN, M_REL, M_FENCED };
  update_t: enum { U_IDLE, U_REQ, U_WIN, U_REL, U_BACKOFF, U_CROSS };
  phase_t: enum { P_NONE, P_CLEANUP, P_SWEEP, P_COMMIT, P_RESTORE, P_EPILOGUE };
  stuck_t: enum { WORKING, STUCK_LOW, STUCK_HIGH };

  sub_t: record
    ack_m: boolean;
    ack_u: boolean;
    m: master_t;
    m_count: count_t;
    u: update_t;
    u_count: count_t;
    recover: boolean;
    low_count: count_t;
    job: boolean;
    dirty: boolean;
    healthy: boolean;
    committed: boolean;
    pending: boolean;
    in_flight: boolean;
    -- moves and counts taken before a commit of their field
    pending_stale: boolean;
    flight_stale: boolean;
    counts_stale: boolean;
  end;

var
  sub: array [subch_t] of sub_t;
  owner: owner_t;
  phase: phase_t;
  final_slice: boolean;
  fault: boolean;
  controller0: stuck_t;

-- helpers

function MasterReq(s: subch_t): boolean;
begin
  return sub[s].m = M_REQ | sub[s].m = M_WIN;
end;

function UpdateReq(s: subch_t): boolean;
begin
  return sub[s].u = U_REQ | sub[s].u = U_WIN;
end;

-- an update acknowledge the controller may legally raise or hold now
function UpdateAckLegal(s: subch_t): boolean;
begin
  return sub[s].u = U_REQ | sub[s].u = U_WIN | sub[s].u = U_REL
       | sub[s].u = U_CROSS
       | (sub[s].u = U_BACKOFF & sub[s].u_count < ResponseWindow);
end;

function MasterMayRise(s: subch_t): boolean;
begin
  if HoldMasterInResponse then
    return !sub[s].ack_u
         & (sub[s].u = U_IDLE
            | (sub[s].u = U_BACKOFF & sub[s].u_count >= ResponseWindow));
  else
    return sub[s].u = U_IDLE | sub[s].u = U_BACKOFF;
  end;
end;

function Eligible(s: subch_t): boolean;
begin
  return sub[s].m != M_FENCED & (sub[s].job | sub[s].dirty);
end;

-- fence

procedure Fence(s: subch_t);
begin
  alias x: sub[s] do
    x.m := M_FENCED;
    undefine x.m_count;
    x.u := U_IDLE;
    undefine x.u_count;
    x.recover := false;
    x.low_count := 0;
    x.job := false;
    x.healthy := false;
    x.pending := false;
    x.in_flight := false;
    x.pending_stale := false;
    x.flight_stale := false;
    x.counts_stale := false;
  end;

  if owner = s then
    owner := 2;
    phase := P_NONE;
    final_slice := false;
    fault := false;
  end;
end;

-- transfers, checked where they happen

procedure EngineTransfer(s: subch_t);
begin
  assert owner = s "command or delay write for a subchannel that does not own the engine";
  assert sub[s].m = M_WIN & sub[s].ack_m "engine transfer outside a granted and acknowledged window";
end;

procedure TrackingTransfer(s: subch_t);
begin
  assert sub[s].u = U_WIN & sub[s].ack_u "tracking write outside a granted update window";
  assert !sub[s].pending_stale "tracking move lands after a later commit of its field";
  assert !sub[s].dirty "tracking move lands on a dirty subchannel";
end;

-- sequencer messages

procedure Granted(s: subch_t);
begin
  if phase != P_NONE | owner != s then
    error "window granted while the sequencer is busy or not serving this subchannel";
  end;

  if sub[s].dirty then
    phase := P_CLEANUP;
  elsif sub[s].job then
    phase := P_SWEEP;
  else
    error "window granted with no work";
  end;
end;

procedure Commit(s: subch_t);
begin
  alias x: sub[s] do
    x.committed := true;
    x.pending := false;
    x.pending_stale := false;
    if x.in_flight then
      if DropMoveInFlight then
        x.in_flight := false;
        x.flight_stale := false;
      else
        x.flight_stale := true;
      end;
    end;
    if !RestartIntervalOnCommit then
      x.counts_stale := true;
    end;
  end;
end;

-- slice end, one step of the owner's window
procedure SequencerStep(s: subch_t);
begin
  EngineTransfer(s);

  switch phase
  case P_CLEANUP:
    sub[s].dirty := false;
    sub[s].healthy := true;
    if sub[s].job then
      phase := P_SWEEP;
    else
      phase := P_NONE;
    end;

  case P_SWEEP:
    sub[s].dirty := true;
    if final_slice & !fault then
      phase := P_COMMIT;
    else
      phase := P_RESTORE;
    end;

  case P_COMMIT:
    Commit(s);
    phase := P_RESTORE;

  case P_RESTORE:
    phase := P_EPILOGUE;

  case P_EPILOGUE:
    sub[s].dirty := false;
    if final_slice & !fault then
      sub[s].job := false;
      sub[s].counts_stale := false;
    end;
    phase := P_NONE;

  else
    error "sequencer step with no slice running";
  end;

  -- release
  if phase = P_NONE then
    owner := 2;
    final_slice := false;
    if fault then
      fault := false;
      Fence(s);
    else
      sub[s].m := M_REL;
      sub[s].m_count := 0;
    end;
  end;
end;

-- PHY-master FSM

procedure MasterStep(s: subch_t);
begin
  alias x: sub[s] do
    switch x.m
    case M_IDLE:
      if x.ack_m then
        Fence(s);
      elsif owner = s & MasterMayRise(s) then
        x.m := M_REQ;
        x.m_count := 0;
      end;

    case M_REQ:
      if x.ack_m then
        x.m := M_WIN;
        undefine x.m_count;
        Granted(s);
      elsif x.m_count = AckTimeout then
        Fence(s);
      else
        x.m_count := x.m_count + 1;
      end;

    case M_WIN:
      if !x.ack_m then
        Fence(s);
      else
        SequencerStep(s);
      end;

    case M_REL:
      if !x.ack_m then
        x.m := M_IDLE;
        undefine x.m_count;
      elsif x.m_count = ReleaseTimeout then
        Fence(s);
      else
        x.m_count := x.m_count + 1;
      end;

    case M_FENCED:
      if x.recover & !x.ack_m & !x.ack_u then
        if x.low_count + 1 = RecoverLowTime then
          x.m := M_IDLE;
          x.recover := false;
          undefine x.low_count;
          x.healthy := !x.dirty;
        else
          x.low_count := x.low_count + 1;
        end;
      else
        x.low_count := 0;
      end;
    end;
  end;
end;

-- PHY-update FSM

procedure UpdateStep(s: subch_t);
begin
  alias x: sub[s] do
    if x.m = M_FENCED then
      return;
    end;

    switch x.u
    case U_IDLE:
      if x.ack_u then
        Fence(s);
      elsif x.pending & owner != s & x.m = M_IDLE & !x.ack_m
            & (!x.dirty | !HoldUpdateWhileDirty) then
        x.u := U_REQ;
        x.u_count := 0;
      end;

    case U_REQ:
      if x.ack_u then
        x.u := U_WIN;
        undefine x.u_count;
      elsif owner = s | x.u_count = AckTimeout then
        x.u := U_BACKOFF;
        x.u_count := 0;
      else
        x.u_count := x.u_count + 1;
      end;

    case U_WIN:
      if !x.ack_u then
        Fence(s);
      else
        TrackingTransfer(s);
        x.pending := false;
        x.counts_stale := false;
        x.u := U_REL;
        x.u_count := 0;
      end;

    case U_REL:
      if !x.ack_u then
        x.u := U_IDLE;
        undefine x.u_count;
      elsif x.u_count = ReleaseTimeout then
        Fence(s);
      else
        x.u_count := x.u_count + 1;
      end;

    case U_BACKOFF:
      if x.ack_u then
        if x.u_count < ResponseWindow then
          x.u := U_CROSS;
          x.u_count := 0;
        else
          Fence(s);
        end;
      elsif x.u_count = BackoffTime then
        x.u := U_IDLE;
        undefine x.u_count;
      else
        x.u_count := x.u_count + 1;
      end;

    case U_CROSS:
      if !x.ack_u then
        x.u := U_IDLE;
        undefine x.u_count;
      elsif x.u_count = ReleaseTimeout then
        Fence(s);
      else
        x.u_count := x.u_count + 1;
      end;
    end;
  end;
end;

-- PI pipeline, one cycle from count read to pending move
procedure TrackingStep(s: subch_t);
begin
  alias x: sub[s] do
    if x.in_flight then
      x.in_flight := false;
      x.pending := true;
      x.pending_stale := x.flight_stale;
      x.flight_stale := false;
    end;
  end;
end;

-- clock edge, then the controllers choose the next acknowledges

ruleset next_m0: boolean; next_u0: boolean; next_m1: boolean; next_u1: boolean do
  rule "cycle"
    controller0 = WORKING
    | (controller0 = STUCK_LOW & !next_m0 & !next_u0)
    | (controller0 = STUCK_HIGH & next_m0 & next_u0)
  ==>
  var other: sub_t;
  begin
    for s: subch_t do
      other := sub[1 - s];
      MasterStep(s);
      UpdateStep(s);
      TrackingStep(s);
      assert sub[1 - s].m = other.m & sub[1 - s].u = other.u
           & sub[1 - s].job = other.job & sub[1 - s].dirty = other.dirty
           & sub[1 - s].pending = other.pending & sub[1 - s].in_flight = other.in_flight
           & sub[1 - s].healthy = other.healthy
           "one subchannel changed the other";
    end;

    sub[0].ack_m := next_m0;
    sub[0].ack_u := next_u0;
    sub[1].ack_m := next_m1;
    sub[1].ack_u := next_u1;
  end;
end;

-- inputs between clock edges

ruleset s: subch_t do
  rule "job submitted"
    sub[s].m != M_FENCED & !sub[s].job
  ==>
  begin
    sub[s].job := true;
  end;

  rule "tracking interval expires"
    sub[s].m != M_FENCED & sub[s].committed & !sub[s].pending & !sub[s].in_flight
  ==>
  begin
    sub[s].in_flight := true;
    sub[s].flight_stale := sub[s].counts_stale;
  end;

  rule "firmware writes recover"
    sub[s].m = M_FENCED & !sub[s].recover
  ==>
  begin
    sub[s].recover := true;
  end;

  ruleset last: boolean do
    rule "scheduler picks next candidate"
      owner = 2 & phase = P_NONE & Eligible(s)
    ==>
    begin
      owner := s;
      final_slice := last;
    end;
  end;
end;

rule "empty eye or data timeout"
  (phase = P_SWEEP | phase = P_COMMIT) & !fault
==>
begin
  fault := true;
end;

ruleset stuck: stuck_t do
  rule "controller 0 breaks for good"
    controller0 = WORKING & stuck != WORKING
  ==>
  begin
    controller0 := stuck;
  end;
end;

startstate "reset"
begin
  for s: subch_t do
    alias x: sub[s] do
      x.ack_m := false;
      x.ack_u := false;
      x.m := M_IDLE;
      undefine x.m_count;
      x.u := U_IDLE;
      undefine x.u_count;
      x.recover := false;
      undefine x.low_count;
      x.job := false;
      x.dirty := true;
      x.healthy := false;
      x.committed := false;
      x.pending := false;
      x.in_flight := false;
      x.pending_stale := false;
      x.flight_stale := false;
      x.counts_stale := false;
    end;
  end;
  owner := 2;
  phase := P_NONE;
  final_slice := false;
  fault := false;
  controller0 := WORKING;
end;

-- properties

invariant "one owner of the engine"
  forall s: subch_t do
    (MasterReq(s) -> owner = s) & (phase != P_NONE -> owner != 2)
  end;

invariant "one handshake at a time"
  forall s: subch_t do
    !(MasterReq(s) & UpdateReq(s))
    & !(MasterReq(s) & sub[s].ack_u & UpdateAckLegal(s))
  end;

invariant "no live window while dirty except the cleanup"
  forall s: subch_t do
    (sub[s].u = U_WIN -> !sub[s].dirty)
    & (owner = s & phase = P_SWEEP -> !sub[s].dirty)
    & (sub[s].healthy & sub[s].dirty -> owner = s & sub[s].m = M_WIN)
  end;

-- subchannel 1 must finish its work even with controller 0 broken for good
liveness "both subchannels able to reach clean idle"
  !sub[1].job & !sub[1].dirty & !sub[1].pending & sub[1].m = M_IDLE & sub[1].healthy
  & (controller0 != WORKING | (!sub[0].dirty & sub[0].m = M_IDLE & sub[0].healthy));
