-- ============================================================================
-- release.m : sequencer release pipeline, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_PORTS   : 2;
  FIFO_DEPTH  : 2;
  TS_MAX      : 1;
  WINDOW_MAX  : 1;
  WINDOW_MIN  : 0;
  NUM_MSGS    : 2;
  KEY_MAX     : 31;

  -- Register stages from the watermark sample to the horizon minimum
  HORIZON_STAGES : 4;

  -- Slack of the time test: the limit lags the time of day by two cycles
  -- and the per-head flag by one more
  TIME_SLACK : 3;

  -- Time of day runs until every timestamp is due with slack
  TOD_MAX : TS_MAX + WINDOW_MAX + TIME_SLACK;

  -- Only this port is disabled and re-enabled
  TOGGLE_PORT : 1;

  -- Consecutive full cycles after which horizon releases must keep up
  FULL_CYCLES : HORIZON_STAGES + 2;

type
  port_t  : 0 .. NUM_PORTS - 1;
  ts_t    : 0 .. TS_MAX;
  tod_t   : 0 .. TOD_MAX;
  key_t   : 0 .. KEY_MAX;
  count_t : 0 .. NUM_MSGS;
  depth_t : 0 .. FIFO_DEPTH;
  slot_t  : 0 .. FIFO_DEPTH - 1;
  win_t   : WINDOW_MIN .. WINDOW_MAX;
  full_t  : 0 .. FULL_CYCLES;
  mask_t  : array [port_t] of boolean;

  msg_t : record
    ts       : ts_t;
    injected : boolean;
  end;

  port_state_t : record
    fifo      : array [slot_t] of msg_t;
    count     : depth_t;
    watermark : ts_t;
    enabled   : boolean;
    toggles   : 0 .. 2;    -- one disable, then one re-enable
  end;

  node_t : record
    valid : boolean;
    key   : key_t;
  end;

  stage_t : record
    node  : node_t;
    mask  : mask_t;
  end;

  out_t : record
    valid    : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  window    : win_t;
  tod       : tod_t;
  ports     : array [port_t] of port_state_t;
  arrived   : count_t;

  -- Compare stage registers
  head_q    : mask_t;
  less_q    : array [port_t] of array [port_t] of boolean;
  time_q    : array [port_t] of boolean;
  below_q   : array [port_t] of boolean;
  horizon_q : array [port_t] of boolean;
  mask_q    : mask_t;
  active_q  : mask_t;
  popped    : boolean;

  -- Horizon minimum pipeline
  stages    : array [1 .. HORIZON_STAGES] of stage_t;

  -- Time limit pipeline
  tod_d1    : tod_t;
  limit     : node_t;

  frontier  : key_t;
  out       : out_t;

  -- Checker state
  fired     : count_t;
  max_key   : key_t;
  any_rel   : boolean;
  fresh     : mask_t;   -- head arrived into an empty FIFO this cycle
  full      : full_t;
  last_rel  : boolean;

-- ============================================================================
-- Functions
-- ============================================================================

function priority(p : port_t; ts : ts_t) : key_t;
begin
  return (p + 16 - ts) % 16;
end;

function make_key(p : port_t; ts : ts_t) : key_t;
begin
  return ts * 16 + priority(p, ts);
end;

function active(p : port_t) : boolean;
begin
  return ports[p].enabled | ports[p].count > 0;
end;

function head_key(p : port_t) : key_t;
begin
  return make_key(p, ports[p].fifo[0].ts);
end;

function horizon(p : port_t) : key_t;
begin
  if ports[p].count > 0 then
    return head_key(p);
  else
    return make_key(p, ports[p].watermark);
  endif;
end;

function min_node(a : node_t; b : node_t) : node_t;
begin
  if !a.valid then return b; endif;
  if !b.valid then return a; endif;
  if a.key < b.key then return a; endif;
  return b;
end;

function frontier_ts() : ts_t;
begin
  return frontier / 16;
end;

procedure push(p : port_t; ts : ts_t; injected : boolean);
var m : msg_t;
begin
  m.ts := ts;
  m.injected := injected;
  if ports[p].count = 0 then fresh[p] := true; endif;
  ports[p].fifo[ports[p].count] := m;
  ports[p].count := ports[p].count + 1;
  arrived := arrived + 1;
end;

procedure pop(p : port_t);
begin
  for i : slot_t do
    if i + 1 < ports[p].count then
      ports[p].fifo[i] := ports[p].fifo[i + 1];
    endif;
  endfor;
  ports[p].count := ports[p].count - 1;
  undefine ports[p].fifo[ports[p].count];
end;

-- ============================================================================
-- Start
-- ============================================================================

ruleset w : win_t do
  startstate "reset"
    window := w;
    tod := 0;
    arrived := 0;
    for p : port_t do
      undefine ports[p].fifo;
      ports[p].count := 0;
      ports[p].watermark := 0;
      ports[p].enabled := true;
      ports[p].toggles := 0;
      head_q[p] := false;
      undefine less_q[p];
      undefine time_q[p];
      undefine below_q[p];
      undefine horizon_q[p];
      mask_q[p] := false;
      active_q[p] := true;
      fresh[p] := false;
    endfor;
    popped := false;
    for s : 1 .. HORIZON_STAGES do
      stages[s].node.valid := false;
      undefine stages[s].node.key;
      for p : port_t do
        stages[s].mask[p] := false;
      endfor;
    endfor;
    tod_d1 := 0;
    limit.valid := false;
    undefine limit.key;
    frontier := 0;
    out.valid := false;
    fired := 0;
    max_key := 0;
    any_rel := false;
    full := 0;
    last_rel := false;
  endstartstate;
endruleset;

-- ============================================================================
-- Port events
-- ============================================================================

-- Event codes: idle, message at a timestamp, heartbeat to a timestamp,
-- injected kill, disable, re-enable
const
  EV_MESSAGE   : 1;
  EV_HEARTBEAT : EV_MESSAGE + TS_MAX + 1;
  EV_INJECTED  : EV_HEARTBEAT + TS_MAX + 1;
  EV_DISABLE   : EV_INJECTED + 1;
  EV_ENABLE    : EV_DISABLE + 1;

type
  event_t : 0 .. EV_ENABLE;

function allowed(p : port_t; ev : event_t) : boolean;
var room : boolean;
begin
  room := ports[p].enabled & ports[p].count < FIFO_DEPTH & arrived < NUM_MSGS;
  if ev = 0 then
    return true;
  elsif ev < EV_HEARTBEAT then
    return room & ev - EV_MESSAGE >= ports[p].watermark;
  elsif ev < EV_INJECTED then
    return ports[p].enabled & ev - EV_HEARTBEAT > ports[p].watermark;
  elsif ev = EV_INJECTED then
    return room;
  elsif ev = EV_DISABLE then
    return p = TOGGLE_PORT & ports[p].enabled & ports[p].toggles = 0;
  else
    return !ports[p].enabled & ports[p].toggles = 1;
  endif;
end;

function pushes(ev : event_t) : 0 .. 1;
begin
  if (ev >= EV_MESSAGE & ev < EV_HEARTBEAT) | ev = EV_INJECTED then
    return 1;
  endif;
  return 0;
end;

procedure apply_event(p : port_t; ev : event_t);
begin
  if ev = 0 then
  elsif ev < EV_HEARTBEAT then
    push(p, ev - EV_MESSAGE, false);
    ports[p].watermark := ev - EV_MESSAGE;
  elsif ev < EV_INJECTED then
    ports[p].watermark := ev - EV_HEARTBEAT;
  elsif ev = EV_INJECTED then
    push(p, ports[p].watermark, true);
  elsif ev = EV_DISABLE then
    ports[p].enabled := false;
    ports[p].toggles := 1;
  else
    -- Re-enable raises the watermark to the frontier timestamp
    ports[p].enabled := true;
    if ports[p].watermark < frontier_ts() then
      ports[p].watermark := frontier_ts();
    endif;
    ports[p].toggles := 2;
  endif;
end;

-- ============================================================================
-- Clock edge
-- ============================================================================

ruleset event0 : event_t; event1 : event_t; step : 0 .. 1; ready : boolean do
  rule "clock"
    allowed(0, event0) & allowed(1, event1) & tod + step <= TOD_MAX &
    arrived + pushes(event0) + pushes(event1) <= NUM_MSGS
  ==>
  var
    head      : mask_t;
    act       : mask_t;
    win       : mask_t;
    winners   : 0 .. NUM_PORTS;
    winner    : port_t;
    block     : boolean;
    fire      : boolean;
    out_free  : boolean;
    release   : boolean;
    beats     : boolean;
    late      : boolean;
    in_fifo   : count_t;
    leaf      : array [port_t] of node_t;
    hnode     : node_t;
    due       : boolean;
    full_now  : boolean;
    any_head  : boolean;
    any_active : boolean;
    horizon_on : boolean;
    m         : msg_t;
  begin
    apply_event(0, event0);
    apply_event(1, event1);

    -- Port interface as seen this cycle
    any_head := false;
    any_active := false;
    horizon_on := false;
    for p : port_t do
      head[p] := ports[p].count > 0;
      act[p] := active(p);
      any_head := any_head | head[p];
      any_active := any_active | act[p];
      horizon_on := horizon_on | head[p] | head_q[p];
    endfor;

    fire := out.valid & ready;
    out_free := !out.valid | fire;

    -- Winner from the registered matrix
    winners := 0;
    undefine winner;
    for p : port_t do
      win[p] := head_q[p];
      for q : port_t do
        if head_q[p] & q != p & head_q[q] then
          if p < q then beats := less_q[p][q]; else beats := !less_q[q][p]; endif;
          win[p] := win[p] & beats;
        endif;
      endfor;
      if win[p] then
        winners := winners + 1;
        winner := p;
      endif;
    endfor;
    assert winners <= 1 "two winners";

    -- Horizon block: emptied since the sample, or newly active
    block := false;
    for p : port_t do
      if active_q[p] & !head_q[p] & !mask_q[p] then block := true; endif;
      if act[p] & !active_q[p] then block := true; endif;
    endfor;

    release := false;
    if winners = 1 & out_free & !popped then
      release := time_q[winner] | (horizon_q[winner] & !block);
    endif;

    -- Checks on a release
    if release then
      assert head[winner] "released an empty port";
      m := ports[winner].fifo[0];
      for q : port_t do
        if q != winner & act[q] then
          assert horizon(q) > head_key(winner) | tod >= m.ts + window
            "released while a smaller key can still arrive";
        endif;
        if q != winner & head[q] & !fresh[q] then
          assert head_key(q) > head_key(winner) "skipped a smaller head";
        endif;
      endfor;
      late := below_q[winner] & !m.injected;
      assert late = (any_rel & head_key(winner) < max_key & !m.injected)
        "late flag differs from key below frontier";
    endif;

    -- Progress: a head that is due with slack must go now
    due := false;
    for p : port_t do
      if head[p] & !fresh[p] & tod >= ports[p].fifo[0].ts + window + TIME_SLACK then
        due := true;
      endif;
    endfor;
    if out_free & !last_rel & due then
      assert release "due head not released";
    endif;

    -- Rate: with every active port full, horizon releases keep up
    full_now := any_head;
    for p : port_t do
      if act[p] & !head[p] then full_now := false; endif;
      if act[p] != active_q[p] then full_now := false; endif;
    endfor;
    if out_free & !last_rel & full = FULL_CYCLES & full_now then
      assert release "full ports not released every two cycles";
    endif;
    if full_now then
      if full < FULL_CYCLES then full := full + 1; endif;
    else
      full := 0;
    endif;

    -- Output register
    if fire then
      fired := fired + 1;
    endif;
    if release then
      out.valid := true;
      if !any_rel | head_key(winner) > max_key then
        max_key := head_key(winner);
      endif;
      any_rel := true;
    elsif fire then
      out.valid := false;
    endif;

    -- Compare stage, from this cycle's heads and the old frontier
    for p : port_t do
      head_q[p] := head[p];
      active_q[p] := act[p];
      if horizon_on then
        mask_q[p] := stages[HORIZON_STAGES].mask[p];
      endif;
      undefine less_q[p];
      if head[p] then
        time_q[p] := limit.valid & ports[p].fifo[0].ts <= limit.key;
        below_q[p] := head_key(p) < frontier;
        hnode := stages[HORIZON_STAGES].node;
        horizon_q[p] := !hnode.valid | head_key(p) < hnode.key;
      else
        undefine time_q[p];
        undefine below_q[p];
        undefine horizon_q[p];
      endif;
    endfor;
    for p : port_t do
      for q : port_t do
        if p < q & head[p] & head[q] then
          less_q[p][q] := head_key(p) < head_key(q);
        endif;
      endfor;
    endfor;

    -- Frontier and pop
    if release then
      if !below_q[winner] then
        frontier := head_key(winner);
      endif;
      pop(winner);
    endif;
    popped := release;
    last_rel := release;

    -- Horizon minimum pipeline, sampled this cycle. It rests while no head
    -- is waiting, as in the design.
    if horizon_on then
    for s : 2 .. HORIZON_STAGES do
      stages[HORIZON_STAGES + 2 - s] := stages[HORIZON_STAGES + 1 - s];
    endfor;
    for p : port_t do
      leaf[p].valid := act[p] & !head[p];
      if leaf[p].valid then
        leaf[p].key := make_key(p, ports[p].watermark);
      else
        undefine leaf[p].key;
      endif;
      stages[1].mask[p] := leaf[p].valid;
    endfor;
    stages[1].node := min_node(leaf[0], leaf[1]);
    endif;

    -- Time limit, two cycles behind the time of day, resting while no port
    -- is active
    if any_active then
    if tod_d1 >= window then
      limit.valid := true;
      if tod_d1 - window > TS_MAX then
        limit.key := TS_MAX;
      else
        limit.key := tod_d1 - window;
      endif;
    else
      limit.valid := false;
      undefine limit.key;
    endif;
    tod_d1 := tod;
    endif;
    tod := tod + step;

    for p : port_t do
      fresh[p] := false;
    endfor;

    -- Conservation
    in_fifo := 0;
    for p : port_t do
      in_fifo := in_fifo + ports[p].count;
    endfor;
    assert in_fifo + fired + (out.valid ? 1 : 0) = arrived "message lost";

  endrule;
endruleset;
