-- coc_dly write pipeline, cycle by cycle: arbitration, shadow read, merge per
-- source, port slots per source

const
  SequencerRequests: 2;
  TrackingRequests: 2;

  -- rule switches, all true in the decided pipeline
  ForwardLandingToRead: true;
  BypassLandingOnly: true;

type
  source_t: 0..1;   -- 0 sequencer, 1 tracking
  word_t: scalarset(2);    -- one word per subchannel
  field_t: scalarset(2);
  code_t: 0..3;
  count_t: 0..3;

  kind_t: enum { SCRATCH, COMMIT, DELTA, RESTORE };
  live_t: enum { L_NONE, L_MASTER, L_UPDATE };

  shadow_word_t: array [field_t] of code_t;

  request_t: record
    valid: boolean;
    kind: kind_t;
    word: word_t;
    field: field_t;
    code: code_t;       -- the move for DELTA, always 1
    number: count_t;
  end;

  stage_t: record
    valid: boolean;
    source: source_t;
    request: request_t;
    data: shadow_word_t;
    port_code: code_t;
  end;

var
  waiting: array [source_t] of request_t;
  issued: array [source_t] of count_t;
  retired: array [source_t] of count_t;
  transferred: array [source_t] of 0..4;   -- issue number plus one of the last transfer
  wait_count: array [source_t] of count_t;
  turn_wait: array [source_t] of count_t;
  idle_cycles: count_t;
  last_grant: source_t;
  last_offer: source_t;
  stage_b: array [source_t] of stage_t;
  stage_c: array [source_t] of stage_t;
  shadow: array [word_t] of shadow_word_t;
  expected: array [word_t] of shadow_word_t;
  live: array [word_t] of live_t;
  live_before: array [word_t] of live_t;   -- live flags of the previous cycle

function Limit(s: source_t): count_t;
begin
  if s = 0 then
    return SequencerRequests;
  else
    return TrackingRequests;
  end;
end;

-- sequencer writes need a PHY-master window, tracking writes a PHY-update one
function WindowOf(s: source_t): live_t;
begin
  if s = 0 then
    return L_MASTER;
  else
    return L_UPDATE;
  end;
end;

function WritesShadow(k: kind_t): boolean;
begin
  return k = COMMIT | k = DELTA;
end;

procedure ClearRequest(var r: request_t);
begin
  r.valid := false;
  undefine r.kind;
  undefine r.word;
  undefine r.field;
  undefine r.code;
  undefine r.number;
end;

procedure ClearStage(var x: stage_t);
begin
  x.valid := false;
  undefine x.source;
  ClearRequest(x.request);
  undefine x.data;
  undefine x.port_code;
end;

procedure Retire(s: source_t);
begin
  retired[s] := retired[s] + 1;
end;

-- the notice is an untagged pulse, so it must name the oldest open write
procedure Drop(x: stage_t);
begin
  assert x.request.number = retired[x.source] "drop notice out of issue order for its source";
  Retire(x.source);
end;

-- port transfer, checked against the reference shadow
procedure Transfer(x: stage_t);
var
  want: code_t;
begin
  alias r: x.request do
    assert live[r.word] = WindowOf(x.source) "delay write outside its source's live window";

    switch r.kind
    case SCRATCH, COMMIT:
      want := r.code;
    case DELTA:
      want := (expected[r.word][r.field] + r.code) % 4;
    case RESTORE:
      want := expected[r.word][r.field];
    end;
    assert x.port_code = want "port code differs from the reference";

    if WritesShadow(r.kind) then
      for f: field_t do
        if f = r.field then
          assert x.data[f] = want "shadow word written with a wrong field";
        else
          assert x.data[f] = expected[r.word][f] "shadow write clobbers another field";
        end;
      end;
      expected[r.word][r.field] := want;
    end;

    assert r.number + 1 > transferred[x.source] "writes of one source transfer out of issue order";
    transferred[x.source] := r.number + 1;
    Retire(x.source);
  end;
end;

-- one clock: each slot retires or holds, each stage B merges into its slot,
-- stage A issues the shadow read

ruleset ready: boolean do
  rule "cycle"
    true
  ==>
  var
    old_shadow: array [word_t] of shadow_word_t;
    old_c: array [source_t] of stage_t;
    next_c: array [source_t] of stage_t;
    next_b: array [source_t] of stage_t;
    landing: boolean;
    land_word: word_t;
    land_data: shadow_word_t;
    bypass: boolean;
    c_free: array [source_t] of boolean;
    b_free: array [source_t] of boolean;
    base: shadow_word_t;
    offered: boolean;
    sel: source_t;
    pick: source_t;
    old_retired: 0..8;
  begin
    old_retired := retired[0] + retired[1];
    old_shadow := shadow;
    old_c := stage_c;
    next_c := stage_c;
    next_b := stage_b;
    landing := false;

    -- port select from the slots alone, the one not offered last going first
    offered := stage_c[0].valid | stage_c[1].valid;
    if stage_c[0].valid & stage_c[1].valid then
      sel := 1 - last_offer;
    elsif stage_c[1].valid then
      sel := 1;
    else
      sel := 0;
    end;

    -- slots
    for s: source_t do
      c_free[s] := true;
      ClearStage(next_c[s]);
      if stage_c[s].valid then
        alias r: stage_c[s].request do
          if live[r.word] = WindowOf(s) then
            if offered & sel = s & ready then
              Transfer(stage_c[s]);
              if WritesShadow(r.kind) then
                landing := true;
                land_word := r.word;
                land_data := stage_c[s].data;
              end;
            else
              next_c[s] := stage_c[s];
              c_free[s] := false;
            end;
          elsif live_before[r.word] = WindowOf(s) then
            -- first low cycle, valid gated
            next_c[s] := stage_c[s];
            c_free[s] := false;
          else
            Drop(stage_c[s]);
          end;
        end;
      end;
    end;
    if landing then
      shadow[land_word] := land_data;
    end;

    -- every slot that holds a write is offered at least every other cycle
    for s: source_t do
      if stage_c[s].valid & !(offered & sel = s) then
        turn_wait[s] := turn_wait[s] + 1;
        assert turn_wait[s] < 2 "slot passed over in two cycles in a row";
      else
        turn_wait[s] := 0;
      end;
    end;
    if offered then
      last_offer := sel;
    end;

    -- stage B of each source, merge into its slot
    for s: source_t do
      b_free[s] := true;
      if stage_b[s].valid then
        alias r: stage_b[s].request do
          if BypassLandingOnly then
            bypass := landing & land_word = r.word;
          else
            bypass := old_c[s].valid & old_c[s].request.word = r.word;
          end;
          if bypass then
            if BypassLandingOnly then
              base := land_data;
            else
              base := old_c[s].data;
            end;
          else
            base := stage_b[s].data;
          end;

          if c_free[s] then
            next_c[s].valid := true;
            next_c[s].source := s;
            next_c[s].request := r;
            next_c[s].data := base;
            switch r.kind
            case SCRATCH:
              next_c[s].port_code := r.code;
            case COMMIT:
              next_c[s].port_code := r.code;
              next_c[s].data[r.field] := r.code;
            case DELTA:
              next_c[s].port_code := (base[r.field] + r.code) % 4;
              next_c[s].data[r.field] := next_c[s].port_code;
            case RESTORE:
              next_c[s].port_code := base[r.field];
            end;
          else
            -- the word it holds takes every landing on it while it waits
            b_free[s] := false;
            next_b[s].data := base;
          end;
        end;
      end;
      if b_free[s] then
        ClearStage(next_b[s]);
      end;
    end;

    -- stage A, alternate when both wait and both can be taken
    if (waiting[0].valid & b_free[0]) | (waiting[1].valid & b_free[1]) then
      if waiting[0].valid & b_free[0] & waiting[1].valid & b_free[1] then
        pick := 1 - last_grant;
      elsif waiting[0].valid & b_free[0] then
        pick := 0;
      else
        pick := 1;
      end;

      next_b[pick].valid := true;
      next_b[pick].source := pick;
      next_b[pick].request := waiting[pick];
      -- the RAM returns old data when the same word is written in the read cycle
      if ForwardLandingToRead & landing & land_word = waiting[pick].word then
        next_b[pick].data := land_data;
      else
        next_b[pick].data := old_shadow[waiting[pick].word];
      end;
      undefine next_b[pick].port_code;
      last_grant := pick;
      ClearRequest(waiting[pick]);
      wait_count[pick] := 0;

      if waiting[1 - pick].valid & b_free[1 - pick] then
        wait_count[1 - pick] := wait_count[1 - pick] + 1;
        assert wait_count[1 - pick] < 2 "source waits two cycles in which stage A could take it";
      end;
    end;

    stage_b := next_b;
    stage_c := next_c;
    -- progress with the port ready and every window live
    if ready & (stage_b[0].valid | stage_b[1].valid | stage_c[0].valid | stage_c[1].valid |
                waiting[0].valid | waiting[1].valid)
       & forall w: word_t do live[w] != L_NONE end
       & retired[0] + retired[1] = old_retired then
      idle_cycles := idle_cycles + 1;
      assert idle_cycles < 3 "pipeline makes no progress with the port ready";
    else
      idle_cycles := 0;
    end;

    live_before := live;
  end;
end;

-- live flags change between clock edges, with at least one low cycle between
-- two windows of a subchannel

ruleset w: word_t; s: source_t do
  rule "window live"
    live[w] = L_NONE & live_before[w] = L_NONE
  ==>
  begin
    live[w] := WindowOf(s);
  end;
end;

ruleset w: word_t do
  rule "acknowledge falls"
    live[w] != L_NONE
  ==>
  begin
    live[w] := L_NONE;
  end;
end;

-- sources

ruleset word: word_t; field: field_t; code: code_t do
  rule "sequencer scratch"
    !waiting[0].valid & issued[0] < SequencerRequests & (code = 1 | code = 2)
  ==>
  begin
    waiting[0].valid := true;
    waiting[0].kind := SCRATCH;
    waiting[0].word := word;
    waiting[0].field := field;
    waiting[0].code := code;
    waiting[0].number := issued[0];
    issued[0] := issued[0] + 1;
  end;

  rule "sequencer commit"
    !waiting[0].valid & issued[0] < SequencerRequests & (code = 1 | code = 2)
  ==>
  begin
    waiting[0].valid := true;
    waiting[0].kind := COMMIT;
    waiting[0].word := word;
    waiting[0].field := field;
    waiting[0].code := code;
    waiting[0].number := issued[0];
    issued[0] := issued[0] + 1;
  end;

  rule "tracking move"
    !waiting[1].valid & issued[1] < TrackingRequests & code = 1
  ==>
  begin
    waiting[1].valid := true;
    waiting[1].kind := DELTA;
    waiting[1].word := word;
    waiting[1].field := field;
    waiting[1].code := code;
    waiting[1].number := issued[1];
    issued[1] := issued[1] + 1;
  end;
end;

ruleset word: word_t; field: field_t do
  rule "sequencer restore"
    !waiting[0].valid & issued[0] < SequencerRequests
  ==>
  begin
    waiting[0].valid := true;
    waiting[0].kind := RESTORE;
    waiting[0].word := word;
    waiting[0].field := field;
    waiting[0].code := 0;
    waiting[0].number := issued[0];
    issued[0] := issued[0] + 1;
  end;
end;

startstate "reset"
begin
  for s: source_t do
    ClearRequest(waiting[s]);
    issued[s] := 0;
    retired[s] := 0;
    transferred[s] := 0;
    wait_count[s] := 0;
    turn_wait[s] := 0;
    ClearStage(stage_b[s]);
    ClearStage(stage_c[s]);
  end;
  idle_cycles := 0;
  last_grant := 1;
  last_offer := 1;
  for w: word_t do
    for f: field_t do
      shadow[w][f] := 0;
      expected[w][f] := 0;
    end;
    live[w] := L_NONE;
    live_before[w] := L_NONE;
  end;
end;

-- properties

invariant "shadow holds the last commit or move that transferred"
  forall w: word_t do
    forall f: field_t do
      shadow[w][f] = expected[w][f]
    end
  end;

