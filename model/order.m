-- ============================================================================
-- order.m : message ordering from the ports to the output channels
-- ============================================================================

-- Every queue holds one entry, so each stage stalls as early as it can. Fields
-- of an empty queue or idle register are left undefined to keep the state
-- space small. Fields named ghost_* exist only for the checks.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_PORTS     : 2;
  NUM_LANES     : 2;
  PORT0_MSGS    : 2;
  PORT1_MSGS    : 1;
  MAX_PORT_MSGS : 2;
  NUM_MSGS      : PORT0_MSGS + PORT1_MSGS;
  MAX_TS        : 1;
  WINDOW        : 1;
  MAX_TOD       : MAX_TS + WINDOW;

  -- Uncross commands that a table walk sends to each lane before its end
  -- mark
  WALK_UNCROSS  : 1;
  MAX_ITEMS     : 6;

  -- 1 feeds the lanes of a table walk in turns, instrument by instrument,
  -- with the end marks after the walk. With WALK_UNCROSS at 4 or more this
  -- must deadlock, because lane 1 fills while the merger waits for the end
  -- mark of lane 0.
  PIECEWISE     : 0;

type
  port_t  : 0..NUM_PORTS-1;
  lane_t  : 0..NUM_LANES-1;
  ts_t    : 0..MAX_TS;
  tod_t   : 0..MAX_TOD;
  rot_t   : 0..NUM_PORTS-1;
  seq_t   : 0..NUM_MSGS-1;
  count_t : 0..NUM_MSGS;
  sent_t  : 0..MAX_PORT_MSGS;
  items_t : 0..MAX_ITEMS;
  beats_t : 0..NUM_LANES*WALK_UNCROSS+3;

  -- Source index NUM_LANES is the direct path
  source_t : 0..NUM_LANES;

  -- Message kinds: add to one lane, mass cancel, and an all-instruments
  -- phase change that walks the table. An add to a disabled lane stands for
  -- every message answered on the direct path alone.
  kind_t : enum { ADD, MASS, WALK };

  op_t : enum { OP_ADD, OP_MASS, OP_UNCROSS, OP_END };

  evt_t : enum { E_ACK, E_REJECT, E_FILL, E_CANCELLED, E_AUCTION,
                 E_CONTROL_ACK, E_MASS_ACK, E_PHASE, E_NONE };

  msg_t : record
    ts       : ts_t;
    kind     : kind_t;
    lane     : lane_t;
    ghost_in_window : boolean;
  end;

  seq_msg_t : record
    seq  : seq_t;
    late : boolean;
    kind : kind_t;
    lane : lane_t;
  end;

  entry_t : record
    seq    : seq_t;
    late   : boolean;
    direct : boolean;
    lanes  : array [lane_t] of boolean;
  end;

  cmd_t : record
    seq  : seq_t;
    op   : op_t;
    last : boolean;
  end;

  event_t : record
    seq  : seq_t;
    kind : evt_t;
    last : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  lane_enable : array [lane_t] of boolean;
  tod         : tod_t;

  -- Ports
  sent       : array [port_t] of sent_t;
  watermark  : array [port_t] of ts_t;
  port_full  : array [port_t] of boolean;
  port_head  : array [port_t] of msg_t;

  -- Sequencer
  next_seq        : count_t;
  frontier_ts     : ts_t;
  frontier_rot    : rot_t;
  router_in_full  : boolean;
  router_in       : seq_msg_t;

  -- Router
  router_busy     : boolean;
  router_msg      : seq_msg_t;
  entry_written   : boolean;
  direct_left     : items_t;
  lane_left       : array [lane_t] of items_t;

  -- Queues
  order_full   : boolean;
  order_fifo   : entry_t;
  direct_full  : boolean;
  direct_fifo  : event_t;
  cmd_full     : array [lane_t] of boolean;
  cmd_fifo     : array [lane_t] of cmd_t;
  event_full   : array [lane_t] of boolean;
  event_fifo   : array [lane_t] of event_t;

  -- Lanes
  lane_busy      : array [lane_t] of boolean;
  lane_cmd       : array [lane_t] of cmd_t;
  lane_left_evts : array [lane_t] of items_t;
  lane_last_seq  : array [lane_t] of seq_t;
  lane_open      : array [lane_t] of boolean;

  -- Merger
  merger_busy   : boolean;
  merger_entry  : entry_t;
  merger_source : source_t;
  build_seq     : seq_t;
  build_source  : source_t;
  build_reports : items_t;
  build_updates : items_t;
  report_full   : boolean;
  report_seq    : seq_t;
  report_source : source_t;
  update_full   : boolean;
  update_seq    : seq_t;
  update_source : source_t;
  done_count    : count_t;

  -- Output channels
  last_report_seq    : seq_t;
  last_report_source : source_t;
  last_update_seq    : seq_t;
  last_update_source : source_t;
  ghost_reports        : array [seq_t] of beats_t;
  ghost_updates        : array [seq_t] of beats_t;
  ghost_expect_reports : array [seq_t] of beats_t;
  ghost_expect_updates : array [seq_t] of beats_t;

-- ============================================================================
-- Functions
-- ============================================================================

function port_msgs(p : port_t) : sent_t;
begin
  if p = 0 then
    return PORT0_MSGS;
  end;
  return PORT1_MSGS;
end;

function rot(p : port_t; t : ts_t) : rot_t;
begin
  return (p + NUM_PORTS * MAX_TS - t) % NUM_PORTS;
end;

function key_less(t1 : ts_t; r1 : rot_t; t2 : ts_t; r2 : rot_t) : boolean;
begin
  return t1 < t2 | (t1 = t2 & r1 < r2);
end;

function head_key_less(p : port_t; q : port_t) : boolean;
begin
  return key_less(port_head[p].ts, rot(p, port_head[p].ts),
                  port_head[q].ts, rot(q, port_head[q].ts));
end;

function is_winner(p : port_t) : boolean;
begin
  if !port_full[p] then
    return false;
  end;
  for q : port_t do
    if q != p & port_full[q] & head_key_less(q, p) then
      return false;
    end;
  end;
  return true;
end;

-- Below the horizon of every empty port. Full ports are covered by the
-- winner condition.
function below_horizons(p : port_t) : boolean;
begin
  for q : port_t do
    if q != p & !port_full[q] then
      if !key_less(port_head[p].ts, rot(p, port_head[p].ts),
                   watermark[q], rot(q, watermark[q])) then
        return false;
      end;
    end;
  end;
  return true;
end;

function lane_accepts(kind : kind_t; lane : lane_t; l : lane_t) : boolean;
begin
  switch kind
    case ADD    : return lane_enable[l] & lane = l;
    case MASS   : return lane_enable[l];
    case WALK   : return lane_enable[l];
    else          return false;
  end;
end;

function has_direct(kind : kind_t; lane : lane_t) : boolean;
begin
  return kind != ADD | !lane_enable[lane];
end;

function direct_items(kind : kind_t) : items_t;
begin
  if kind = WALK then
    return 2;
  end;
  return 1;
end;

function lane_items(kind : kind_t) : items_t;
begin
  if kind = WALK then
    return WALK_UNCROSS + 1;
  end;
  return 1;
end;

function report_beats(e : evt_t) : items_t;
begin
  switch e
    case E_FILL : return 2;
    case E_ACK, E_REJECT, E_CANCELLED, E_CONTROL_ACK, E_MASS_ACK : return 1;
    else return 0;
  end;
end;

function update_beats(e : evt_t) : items_t;
begin
  switch e
    case E_FILL, E_AUCTION, E_PHASE : return 1;
    else return 0;
  end;
end;

-- Beats a message must give, written from the message kind alone
function expect_reports(kind : kind_t; lane : lane_t) : beats_t;
var n : beats_t;
begin
  switch kind
    case ADD :
      if lane_enable[lane] then return 3; else return 1; end;
    case MASS :
      n := 1;
      for l : lane_t do
        if lane_enable[l] then n := n + 1; end;
      end;
      return n;
    case WALK :
      return 1;
  end;
end;

function expect_updates(kind : kind_t; lane : lane_t) : beats_t;
var n : beats_t;
begin
  switch kind
    case ADD :
      if lane_enable[lane] then return 1; else return 0; end;
    case WALK :
      n := 1;
      for l : lane_t do
        if lane_enable[l] then n := n + WALK_UNCROSS; end;
      end;
      return n;
    else
      return 0;
  end;
end;

-- Rank in drain order: the direct path first, then lanes ascending
function drain_rank(s : source_t) : source_t;
begin
  if s = NUM_LANES then
    return 0;
  end;
  return s + 1;
end;

-- First source at or after start in drain order, NUM_LANES when none
function first_lane(e : entry_t; start : source_t) : source_t;
begin
  for l : lane_t do
    if l >= start & e.lanes[l] then
      return l;
    end;
  end;
  return NUM_LANES;
end;

function queued_total() : count_t;
var n : count_t;
begin
  n := 0;
  for p : port_t do
    n := n + sent[p];
  end;
  return n;
end;

function held_total() : count_t;
var n : count_t;
begin
  n := 0;
  for p : port_t do
    if port_full[p] then n := n + 1; end;
  end;
  return n;
end;

-- ============================================================================
-- Start
-- ============================================================================

-- Lane 1 alone or both lanes enabled. Lane 0 is the one disabled, so the
-- merger must skip the lowest lane.
ruleset enables : 2..3 do
  startstate "reset"
    for l : lane_t do
      lane_enable[l] := ((enables >> l) & 1) = 1;
      cmd_full[l] := false;
      event_full[l] := false;
      lane_busy[l] := false;
      lane_open[l] := false;
      lane_left[l] := 0;
      undefine cmd_fifo[l];
      undefine event_fifo[l];
      undefine lane_cmd[l];
      undefine lane_left_evts[l];
      undefine lane_last_seq[l];
    end;
    tod := 0;
    for p : port_t do
      sent[p] := 0;
      watermark[p] := 0;
      port_full[p] := false;
      undefine port_head[p];
    end;
    next_seq := 0;
    undefine frontier_ts;
    undefine frontier_rot;
    router_in_full := false;
    undefine router_in;
    router_busy := false;
    undefine router_msg;
    entry_written := false;
    direct_left := 0;
    order_full := false;
    undefine order_fifo;
    direct_full := false;
    undefine direct_fifo;
    merger_busy := false;
    undefine merger_entry;
    undefine merger_source;
    undefine build_seq;
    undefine build_source;
    build_reports := 0;
    build_updates := 0;
    report_full := false;
    undefine report_seq;
    undefine report_source;
    update_full := false;
    undefine update_seq;
    undefine update_source;
    done_count := 0;
    undefine last_report_seq;
    undefine last_report_source;
    undefine last_update_seq;
    undefine last_update_source;
    for s : seq_t do
      ghost_reports[s] := 0;
      ghost_updates[s] := 0;
      undefine ghost_expect_reports[s];
      undefine ghost_expect_updates[s];
    end;
  end;
end;

-- ============================================================================
-- Time and ports
-- ============================================================================

rule "tick"
  tod < MAX_TOD
==>
  tod := tod + 1;
end;

ruleset p : port_t; t : ts_t; k : kind_t; l : lane_t do
  rule "port queues a message"
    !port_full[p] & sent[p] < port_msgs(p) & t >= watermark[p]
    & (k = ADD | l = 0)
  ==>
    port_full[p] := true;
    port_head[p].ts := t;
    port_head[p].kind := k;
    if k = ADD then
      port_head[p].lane := l;
    else
      undefine port_head[p].lane;
    end;
    port_head[p].ghost_in_window := t + WINDOW > tod;
    watermark[p] := t;
    sent[p] := sent[p] + 1;
  end;
end;

-- A heartbeat moves an empty port's watermark. Only done ports send them,
-- which is enough to release by horizon and keeps the runs short.
ruleset p : port_t; t : ts_t do
  rule "port heartbeat"
    !port_full[p] & sent[p] = port_msgs(p) & t > watermark[p]
  ==>
    watermark[p] := t;
  end;
end;

-- ============================================================================
-- Sequencer
-- ============================================================================

ruleset p : port_t do
  rule "sequencer releases"
    !router_in_full & is_winner(p)
    & (tod >= port_head[p].ts + WINDOW | below_horizons(p))
  ==>
    var late : boolean;
    var r : rot_t;
  begin
    r := rot(p, port_head[p].ts);
    if isundefined(frontier_ts) then
      late := false;
    else
      late := key_less(port_head[p].ts, r, frontier_ts, frontier_rot);
    end;

    if late & port_head[p].ghost_in_window then
      error "message inside the window released out of key order";
    end;

    if !late then
      frontier_ts := port_head[p].ts;
      frontier_rot := r;
    end;

    router_in_full := true;
    router_in.seq := next_seq;
    router_in.late := late;
    router_in.kind := port_head[p].kind;
    if port_head[p].kind = ADD then
      router_in.lane := port_head[p].lane;
    else
      undefine router_in.lane;
    end;
    next_seq := next_seq + 1;

    port_full[p] := false;
    undefine port_head[p];
  end;
end;

-- ============================================================================
-- Router
-- ============================================================================

rule "router takes a message"
  router_in_full & !router_busy
==>
  var lane : lane_t;
begin
  router_busy := true;
  router_msg := router_in;
  router_in_full := false;
  undefine router_in;

  if router_msg.kind = ADD then
    lane := router_msg.lane;
  else
    lane := 0;
  end;

  entry_written := false;
  if has_direct(router_msg.kind, lane) then
    direct_left := direct_items(router_msg.kind);
  else
    direct_left := 0;
  end;
  for l : lane_t do
    if lane_accepts(router_msg.kind, lane, l) then
      lane_left[l] := lane_items(router_msg.kind);
    else
      lane_left[l] := 0;
    end;
  end;

  ghost_expect_reports[router_msg.seq] := expect_reports(router_msg.kind, lane);
  ghost_expect_updates[router_msg.seq] := expect_updates(router_msg.kind, lane);
end;

-- The entry may be written at any point of the message, which covers a
-- router that writes it first as well as one that writes it last.
rule "router writes the order entry"
  router_busy & !entry_written & !order_full
==>
  var lane : lane_t;
begin
  if router_msg.kind = ADD then
    lane := router_msg.lane;
  else
    lane := 0;
  end;
  order_full := true;
  order_fifo.seq := router_msg.seq;
  order_fifo.late := router_msg.late;
  order_fifo.direct := has_direct(router_msg.kind, lane);
  for l : lane_t do
    order_fifo.lanes[l] := lane_accepts(router_msg.kind, lane, l);
  end;
  entry_written := true;
end;

rule "router writes a direct event"
  router_busy & direct_left > 0 & !direct_full
==>
  var lane : lane_t;
begin
  direct_full := true;
  direct_fifo.seq := router_msg.seq;
  direct_fifo.last := direct_left = 1;
  switch router_msg.kind
    case ADD    : direct_fifo.kind := E_REJECT;
    case MASS   : direct_fifo.kind := E_MASS_ACK;
    case WALK   :
      if direct_left = 2 then
        direct_fifo.kind := E_CONTROL_ACK;
      else
        direct_fifo.kind := E_PHASE;
      end;
  end;
  direct_left := direct_left - 1;
end;

-- Drain order: direct events first, then each lane to its end mark in
-- ascending order. PIECEWISE instead takes the lane with most commands left.
ruleset l : lane_t do
  rule "router writes a lane command"
    router_busy & direct_left = 0 & lane_left[l] > 0 & !cmd_full[l]
    & (PIECEWISE = 0 ->
         forall j : lane_t do j < l -> lane_left[j] = 0 end)
    & (PIECEWISE = 1 ->
         forall j : lane_t do
           (j < l -> lane_left[j] < lane_left[l])
           & (j > l -> lane_left[j] <= lane_left[l])
         end)
  ==>
    cmd_full[l] := true;
    cmd_fifo[l].seq := router_msg.seq;
    cmd_fifo[l].last := lane_left[l] = 1;
    switch router_msg.kind
      case ADD  : cmd_fifo[l].op := OP_ADD;
      case MASS : cmd_fifo[l].op := OP_MASS;
      case WALK :
        if lane_left[l] > 1 then
          cmd_fifo[l].op := OP_UNCROSS;
        else
          cmd_fifo[l].op := OP_END;
        end;
      else
        error "lane command for a message without one";
    end;
    lane_left[l] := lane_left[l] - 1;
  end;
end;

rule "router finishes a message"
  router_busy & entry_written & direct_left = 0
  & forall l : lane_t do lane_left[l] = 0 end
==>
  router_busy := false;
  undefine router_msg;
  entry_written := false;
end;

-- ============================================================================
-- Lanes
-- ============================================================================

ruleset l : lane_t do
  rule "lane takes a command"
    cmd_full[l] & !lane_busy[l]
  ==>
    var c : cmd_t;
  begin
    c := cmd_fifo[l];
    cmd_full[l] := false;
    undefine cmd_fifo[l];

    -- A command must continue the open message or start a younger one
    if lane_open[l] then
      if c.seq != lane_last_seq[l] then
        error "lane command interleaves two messages";
      end;
    elsif !isundefined(lane_last_seq[l]) then
      if c.seq <= lane_last_seq[l] then
        error "lane command out of sequence order";
      end;
    end;
    lane_last_seq[l] := c.seq;
    lane_open[l] := !c.last;

    lane_busy[l] := true;
    lane_cmd[l] := c;
    switch c.op
      case OP_ADD : lane_left_evts[l] := 2;
      else          lane_left_evts[l] := 1;
    end;
  end;

  rule "lane writes an event"
    lane_busy[l] & !event_full[l]
  ==>
    event_full[l] := true;
    event_fifo[l].seq := lane_cmd[l].seq;
    event_fifo[l].last := lane_cmd[l].last & lane_left_evts[l] = 1;
    switch lane_cmd[l].op
      case OP_ADD :
        if lane_left_evts[l] = 2 then
          event_fifo[l].kind := E_ACK;
        else
          event_fifo[l].kind := E_FILL;
        end;
      case OP_MASS    : event_fifo[l].kind := E_CANCELLED;
      case OP_UNCROSS : event_fifo[l].kind := E_AUCTION;
      case OP_END     : event_fifo[l].kind := E_NONE;
    end;
    lane_left_evts[l] := lane_left_evts[l] - 1;
    if lane_left_evts[l] = 0 then
      lane_busy[l] := false;
      undefine lane_cmd[l];
      undefine lane_left_evts[l];
    end;
  end;
end;

-- ============================================================================
-- Merger
-- ============================================================================

rule "merger pops an entry"
  order_full & !merger_busy
==>
  if !isundefined(merger_entry.seq) then
    error "merger entry register not cleared";
  end;
  merger_busy := true;
  merger_entry := order_fifo;
  order_full := false;
  undefine order_fifo;
  if merger_entry.seq != done_count then
    error "order entry out of sequence";
  end;
  if merger_entry.direct then
    merger_source := NUM_LANES;
  else
    merger_source := first_lane(merger_entry, 0);
    if merger_source = NUM_LANES then
      error "order entry names no source";
    end;
  end;
end;

procedure take_event(e : event_t);
var next : source_t;
begin
  if e.seq != merger_entry.seq then
    error "event of another message at the head of the drained source";
  end;
  build_seq := e.seq;
  build_source := drain_rank(merger_source);
  build_reports := report_beats(e.kind);
  build_updates := update_beats(e.kind);
  if e.last then
    if merger_source = NUM_LANES then
      next := first_lane(merger_entry, 0);
    else
      next := first_lane(merger_entry, merger_source + 1);
    end;
    if next = NUM_LANES then
      merger_busy := false;
      undefine merger_entry;
      undefine merger_source;
      done_count := done_count + 1;
    else
      merger_source := next;
    end;
  end;
end;

rule "merger takes a direct event"
  merger_busy & merger_source = NUM_LANES & direct_full
  & build_reports = 0 & build_updates = 0
==>
  var e : event_t;
begin
  e := direct_fifo;
  direct_full := false;
  undefine direct_fifo;
  take_event(e);
end;

ruleset l : lane_t do
  rule "merger takes a lane event"
    merger_busy & merger_source = l & event_full[l]
    & build_reports = 0 & build_updates = 0
  ==>
    var e : event_t;
  begin
    e := event_fifo[l];
    event_full[l] := false;
    undefine event_fifo[l];
    take_event(e);
  end;
end;

rule "merger sends a report"
  build_reports > 0 & !report_full
==>
  report_full := true;
  report_seq := build_seq;
  report_source := build_source;
  build_reports := build_reports - 1;
  if build_reports = 0 & build_updates = 0 then
    undefine build_seq;
    undefine build_source;
  end;
end;

rule "merger sends an update"
  build_updates > 0 & !update_full
==>
  update_full := true;
  update_seq := build_seq;
  update_source := build_source;
  build_updates := build_updates - 1;
  if build_reports = 0 & build_updates = 0 then
    undefine build_seq;
    undefine build_source;
  end;
end;

-- ============================================================================
-- Output channels
-- ============================================================================

rule "report channel takes a beat"
  report_full
==>
  if !isundefined(last_report_seq) then
    if report_seq < last_report_seq then
      error "report beats out of sequence order";
    end;
    if report_seq = last_report_seq & report_source < last_report_source then
      error "report beats of one message out of drain order";
    end;
  end;
  last_report_seq := report_seq;
  last_report_source := report_source;
  ghost_reports[report_seq] := ghost_reports[report_seq] + 1;
  if ghost_reports[report_seq] > ghost_expect_reports[report_seq] then
    error "report beat duplicated";
  end;
  report_full := false;
  undefine report_seq;
  undefine report_source;
end;

rule "market-data channel takes a beat"
  update_full
==>
  if !isundefined(last_update_seq) then
    if update_seq < last_update_seq then
      error "market-data beats out of sequence order";
    end;
    if update_seq = last_update_seq & update_source < last_update_source then
      error "market-data beats of one message out of drain order";
    end;
  end;
  last_update_seq := update_seq;
  last_update_source := update_source;
  ghost_updates[update_seq] := ghost_updates[update_seq] + 1;
  if ghost_updates[update_seq] > ghost_expect_updates[update_seq] then
    error "market-data beat duplicated";
  end;
  update_full := false;
  undefine update_seq;
  undefine update_source;
end;

-- ============================================================================
-- End and properties
-- ============================================================================

-- With deadlock detection in stuck mode, every state other than this one
-- must have a way forward.
rule "all messages answered"
  done_count = NUM_MSGS & !report_full & !update_full
  & build_reports = 0 & build_updates = 0
==>
  for s : seq_t do
    if ghost_reports[s] != ghost_expect_reports[s] then
      error "report beat lost";
    end;
    if ghost_updates[s] != ghost_expect_updates[s] then
      error "market-data beat lost";
    end;
  end;
end;

invariant "every queued message is released exactly once"
  queued_total() = next_seq + held_total();

invariant "nothing answered before it is released"
  done_count <= next_seq;

invariant "queues drain before the last answer"
  done_count = NUM_MSGS ->
    (!order_full & !direct_full & !router_in_full
     & (router_busy -> direct_left = 0
                       & forall l : lane_t do lane_left[l] = 0 end)
     & forall l : lane_t do !cmd_full[l] & !event_full[l] & !lane_busy[l] end);
