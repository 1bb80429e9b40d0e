-- ============================================================================
-- mirror.m : hot-standby pair, message by message
-- ============================================================================

-- Names starting p_ belong to the primary and s_ to the standby. One rule is
-- one step of one unit. Fields of an empty slot or an idle register are left
-- undefined to keep the state space small. A digest is kept as the set of
-- messages whose beat entered it on each channel, which stands for the CRC
-- and the beat count because beats leave in sequence order.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_MSGS     : 3;

  -- Boundary and received-digest queues take either depth. The own-digest
  -- queue holds the boundary depth plus OWN_SLACK.
  MAX_DEPTH    : 2;
  OWN_SLACK    : 2;

  -- A count close writes a record and a boundary in one release, so the
  -- mirror-out queue needs two entries at the least
  MOUT_DEPTH   : 2;

  -- Records per interval (2^INTERVAL) takes 1 or 2
  MAX_RECORDS  : 2;

  -- 1 lets a standby advance taken_seq with every record it releases. At 0
  -- taken_seq counts mirror-out records only, and the merger of a standby
  -- that fails over to PRIMARY stops at the first message it had not
  -- started.
  TAKEN_IN_STANDBY : 1;

  -- 0 passes a beat from the merger output straight to the port and the tap.
  -- 1 puts a register in the digest unit between them and closes an interval
  -- on the merger's finished number alone, which loses the last beat of an
  -- interval from its digest. 2 adds the register and holds the close until
  -- the register has no beat of the interval.
  UNIT_REGISTER : 0;

  MASK_MAX     : 7;     -- 2^NUM_MSGS - 1
  PATTERN_MAX  : 63;    -- 4^NUM_MSGS - 1

  -- Output patterns, two bits a message from message 0 up: one beat on
  -- every channel, or reports only, nothing, then both
  PATTERN_FULL  : 63;
  PATTERN_MIXED : 49;

type
  seq_t      : 0 .. NUM_MSGS - 1;
  count_t    : 0 .. NUM_MSGS;
  chan_t     : 0 .. 1;              -- 0 execution reports, 1 market data
  mask_t     : 0 .. MASK_MAX;       -- messages with a beat in an interval
  depth_t    : 1 .. MAX_DEPTH;
  bslot_t    : 0 .. MAX_DEPTH - 1;
  bcount_t   : 0 .. MAX_DEPTH;
  oslot_t    : 0 .. MAX_DEPTH + OWN_SLACK - 1;
  ocount_t   : 0 .. MAX_DEPTH + OWN_SLACK;
  mslot_t    : 0 .. MOUT_DEPTH - 1;
  mcount_t   : 0 .. MOUT_DEPTH;
  records_t  : 1 .. MAX_RECORDS;
  open_t     : 0 .. MAX_RECORDS - 1;
  pattern_t  : 0 .. PATTERN_MAX;

  mode_t     : enum { OFF, PRIMARY, STANDBY };
  kind_t     : enum { KIND_RECORD, KIND_BOUNDARY, KIND_DIGEST };

  digest_t : record
    interval : seq_t;
    last     : seq_t;
    beats    : array [chan_t] of mask_t;
  end;

  -- A record carries its primary sequence number only for the checks
  beat_t : record
    kind     : kind_t;
    num      : seq_t;                -- record sequence or interval number
    last     : seq_t;
    beats    : array [chan_t] of mask_t;
  end;

  merger_t : record
    started  : count_t;                      -- messages taken from the lanes
    out      : array [chan_t] of boolean;    -- output register full
    out_seq  : array [chan_t] of seq_t;
    unit     : array [chan_t] of boolean;    -- digest unit register full
    unit_seq : array [chan_t] of seq_t;
    sent     : array [chan_t] of count_t;    -- beats that left the unit
  end;

  digest_unit_t : record
    bq       : array [bslot_t] of seq_t;     -- last sequence of each boundary
    bq_count : bcount_t;
    closed   : count_t;                      -- intervals closed so far
    acc      : array [chan_t] of mask_t;     -- beats of the oldest open one
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- Settings, fixed after reset
  bq_depth    : depth_t;
  rq_depth    : depth_t;
  records     : records_t;
  quiet_set   : boolean;
  pattern     : pattern_t;

  -- Primary
  p_mode      : mode_t;
  p_stopped   : boolean;
  p_next      : count_t;
  p_taken     : count_t;
  p_open      : open_t;       -- records in the open interval
  p_interval  : count_t;      -- boundaries queued
  p_pending   : boolean;      -- idle close decided, boundary not yet queued
  mout        : array [mslot_t] of beat_t;
  mout_count  : mcount_t;
  p_merger    : merger_t;
  p_digest    : digest_unit_t;
  p_held      : boolean;
  p_held_dig  : digest_t;

  -- Link
  link_valid  : boolean;
  link_beat   : beat_t;
  link_cut    : boolean;

  -- Standby
  s_mode      : mode_t;
  s_run       : boolean;
  s_quiet     : boolean;
  s_stuck     : boolean;      -- mirror in held not ready for ever
  s_next      : count_t;
  s_inflight  : boolean;
  s_inflight_seq : seq_t;
  s_boundary_num : count_t;   -- next expected boundary interval
  s_digest_num   : count_t;   -- next expected digest interval
  s_merger    : merger_t;
  s_digest    : digest_unit_t;
  own         : array [oslot_t] of digest_t;
  own_count   : ocount_t;
  received    : array [bslot_t] of digest_t;
  rcv_count   : bcount_t;
  s_compared  : count_t;
  pub_seen    : array [chan_t] of count_t;   -- mir_in_published as seen

-- ============================================================================
-- Functions
-- ============================================================================

-- Beats of message s on channel c, from the output pattern
function beat_of(s : seq_t; c : chan_t) : 0 .. 1;
var
  v : pattern_t;
begin
  v := pattern;
  for i : seq_t do
    if i < s then
      v := v / 4;
    endif;
  endfor;
  if c = 1 then
    v := v / 2;
  endif;
  return v % 2;
end;

-- Channel sequence number of the first beat of message n on channel c
function chan_index(c : chan_t; n : count_t) : count_t;
var
  k : count_t;
begin
  k := 0;
  for i : seq_t do
    if i < n then
      k := k + beat_of(i, c);
    endif;
  endfor;
  return k;
end;

function bit(s : seq_t) : mask_t;
var
  b : mask_t;
begin
  b := 1;
  for i : seq_t do
    if i < s then
      b := b * 2;
    endif;
  endfor;
  return b;
end;

-- Messages whose every beat has left the merger outputs
function finished(m : merger_t) : count_t;
var
  f : count_t;
begin
  f := m.started;
  for c : chan_t do
    if m.out[c] then
      if m.out_seq[c] < f then
        f := m.out_seq[c];
      endif;
    endif;
  endfor;
  return f;
end;

function merger_empty(m : merger_t) : boolean;
begin
  return !m.out[0] & !m.out[1] & !m.unit[0] & !m.unit[1];
end;

-- Beat that the port or the QUIET gate sees
function shown(m : merger_t; c : chan_t) : boolean;
begin
  return UNIT_REGISTER > 0 ? m.unit[c] : m.out[c];
end;

function shown_seq(m : merger_t; c : chan_t) : seq_t;
begin
  return UNIT_REGISTER > 0 ? m.unit_seq[c] : m.out_seq[c];
end;

-- Messages the digest unit treats as finished
function close_limit(m : merger_t) : count_t;
var
  f : count_t;
begin
  f := finished(m);
  if UNIT_REGISTER = 2 then
    for c : chan_t do
      if m.unit[c] then
        if m.unit_seq[c] < f then
          f := m.unit_seq[c];
        endif;
      endif;
    endfor;
  endif;
  return f;
end;

function own_depth() : ocount_t;
begin
  return bq_depth + OWN_SLACK;
end;

-- Head boundary of a digest unit is finished by its merger
function closable(d : digest_unit_t; m : merger_t) : boolean;
begin
  return d.bq_count > 0 & close_limit(m) > d.bq[0];
end;

-- A beat of a later interval waits until the interval before it closes
function tap_ready(d : digest_unit_t; s : seq_t) : boolean;
begin
  return d.bq_count = 0 | s <= d.bq[0];
end;

-- ============================================================================
-- Procedures
-- ============================================================================

procedure clear_merger(var m : merger_t);
begin
  m.started := 0;
  for c : chan_t do
    m.out[c] := false;
    undefine m.out_seq[c];
    m.unit[c] := false;
    undefine m.unit_seq[c];
    m.sent[c] := 0;
  endfor;
end;

procedure clear_digest_unit(var d : digest_unit_t);
begin
  undefine d.bq;
  d.bq_count := 0;
  d.closed := 0;
  for c : chan_t do
    d.acc[c] := 0;
  endfor;
end;

-- The next message needs a free output register on each of its channels
function can_start(m : merger_t) : boolean;
begin
  for c : chan_t do
    if m.out[c] & beat_of(m.started, c) = 1 then
      return false;
    endif;
  endfor;
  return true;
end;

procedure start_message(var m : merger_t);
begin
  for c : chan_t do
    if beat_of(m.started, c) = 1 then
      m.out[c] := true;
      m.out_seq[c] := m.started;
    endif;
  endfor;
  m.started := m.started + 1;
end;

-- A beat leaves the merger output and, when counted, enters the tap
procedure unit_takes(var m : merger_t; c : chan_t);
begin
  m.unit[c] := true;
  m.unit_seq[c] := m.out_seq[c];
  m.out[c] := false;
  undefine m.out_seq[c];
end;

procedure beat_leaves(var m : merger_t; var d : digest_unit_t; c : chan_t;
                      counted : boolean);
var
  s : seq_t;
begin
  s := shown_seq(m, c);
  assert m.sent[c] = chan_index(c, s) "beat left with a wrong channel sequence";
  if counted then
    d.acc[c] := d.acc[c] + bit(s);
  endif;
  m.sent[c] := m.sent[c] + 1;
  if UNIT_REGISTER > 0 then
    m.unit[c] := false;
    undefine m.unit_seq[c];
  else
    m.out[c] := false;
    undefine m.out_seq[c];
  endif;
end;

procedure boundary_push(var d : digest_unit_t; last : seq_t);
begin
  d.bq[d.bq_count] := last;
  d.bq_count := d.bq_count + 1;
end;

-- Close the head interval into a digest
procedure close_interval(var d : digest_unit_t; var g : digest_t);
begin
  g.interval := d.closed;
  g.last := d.bq[0];
  for c : chan_t do
    g.beats[c] := d.acc[c];
    d.acc[c] := 0;
  endfor;
  for i : bslot_t do
    if i + 1 < d.bq_count then
      d.bq[i] := d.bq[i + 1];
    endif;
  endfor;
  d.bq_count := d.bq_count - 1;
  undefine d.bq[d.bq_count];
  d.closed := d.closed + 1;
end;

procedure mout_push(b : beat_t);
begin
  mout[mout_count] := b;
  mout_count := mout_count + 1;
end;

procedure mout_pop();
begin
  for i : mslot_t do
    if i + 1 < mout_count then
      mout[i] := mout[i + 1];
    endif;
  endfor;
  mout_count := mout_count - 1;
  undefine mout[mout_count];
end;

-- Boundary of the open interval into mirror out and the boundary queue
procedure queue_boundary(last : seq_t);
var
  b : beat_t;
begin
  b.kind := KIND_BOUNDARY;
  b.num := p_interval;
  b.last := last;
  undefine b.beats;
  mout_push(b);
  boundary_push(p_digest, last);
  p_interval := p_interval + 1;
  p_open := 0;
end;

procedure own_pop();
begin
  for i : oslot_t do
    if i + 1 < own_count then
      own[i] := own[i + 1];
    endif;
  endfor;
  own_count := own_count - 1;
  undefine own[own_count];
end;

procedure received_pop();
begin
  for i : bslot_t do
    if i + 1 < rcv_count then
      received[i] := received[i + 1];
    endif;
  endfor;
  rcv_count := rcv_count - 1;
  undefine received[rcv_count];
end;

procedure compare_heads();
begin
  assert own[0].interval = s_compared "own digest compared out of order";
  assert received[0].interval = s_compared "received digest compared out of order";
  assert own[0].last = received[0].last "digests cover different ranges";
  for c : chan_t do
    assert own[0].beats[c] = received[0].beats[c] "digest mismatch";
  endfor;
  own_pop();
  received_pop();
  s_compared := s_compared + 1;
end;

-- ============================================================================
-- Rule guards
-- ============================================================================

-- Progress is checked against these, so each rule uses its own guard and
-- nothing else

function closes_by_count() : boolean;
begin
  return p_open + 1 = records;
end;

function g_p_release() : boolean;
var
  need : 0 .. 2;
begin
  if p_stopped | p_next = NUM_MSGS then
    return false;
  endif;
  if p_mode = OFF then
    return true;
  endif;
  if p_pending then
    return false;
  endif;
  need := closes_by_count() ? 2 : 1;
  return mout_count + need <= MOUT_DEPTH
         & (!closes_by_count() | p_digest.bq_count < bq_depth);
end;

function g_p_idle_decide() : boolean;
begin
  return !p_stopped & p_mode = PRIMARY & !p_pending & p_open > 0;
end;

function g_p_idle_queue() : boolean;
begin
  return !p_stopped & p_mode = PRIMARY & p_pending
         & mout_count < MOUT_DEPTH & p_digest.bq_count < bq_depth;
end;

function g_mout_send() : boolean;
begin
  return !p_stopped & mout_count > 0 & !link_valid & !link_cut;
end;

function g_p_digest_send() : boolean;
begin
  return !p_stopped & p_mode = PRIMARY & p_held & mout_count < MOUT_DEPTH;
end;

function g_p_close() : boolean;
begin
  return !p_stopped & p_mode = PRIMARY & !p_held
         & closable(p_digest, p_merger);
end;

function g_p_start() : boolean;
begin
  return !p_stopped & p_merger.started < p_next & can_start(p_merger)
         & (p_mode != PRIMARY | p_merger.started < p_taken);
end;

function g_p_unit(c : chan_t) : boolean;
begin
  return UNIT_REGISTER > 0 & !p_stopped & p_merger.out[c] & !p_merger.unit[c];
end;

function g_p_publish(c : chan_t) : boolean;
begin
  return !p_stopped & shown(p_merger, c)
         & (p_mode != PRIMARY | tap_ready(p_digest, shown_seq(p_merger, c)));
end;

function g_pub_seen(c : chan_t) : boolean;
begin
  return quiet_set & pub_seen[c] < p_merger.sent[c];
end;

function g_s_accept() : boolean;
begin
  if !link_valid | s_stuck | s_mode != STANDBY | !s_run then
    return false;
  endif;
  switch link_beat.kind
    case KIND_RECORD:
      return !s_inflight;
    case KIND_BOUNDARY:
      return !s_inflight & s_digest.bq_count < bq_depth;
    case KIND_DIGEST:
      return rcv_count < rq_depth;
  endswitch;
  return false;
end;

function g_s_release() : boolean;
begin
  return s_mode = STANDBY & s_inflight;
end;

function g_s_close() : boolean;
begin
  return s_mode = STANDBY & own_count < own_depth()
         & closable(s_digest, s_merger);
end;

function g_s_compare() : boolean;
begin
  return s_mode = STANDBY & own_count > 0 & rcv_count > 0;
end;

function s_taken() : count_t;
begin
  return TAKEN_IN_STANDBY = 1 ? s_next : 0;
end;

function g_s_start() : boolean;
begin
  return s_merger.started < s_next & can_start(s_merger)
         & (s_mode != PRIMARY | s_merger.started < s_taken());
end;

function g_s_unit(c : chan_t) : boolean;
begin
  return UNIT_REGISTER > 0 & s_merger.out[c] & !s_merger.unit[c];
end;

-- A QUIET standby consumes a beat only below the primary's count
function g_s_output(c : chan_t) : boolean;
begin
  if !shown(s_merger, c) then
    return false;
  endif;
  if s_mode != STANDBY then
    return true;
  endif;
  return tap_ready(s_digest, shown_seq(s_merger, c))
         & (!s_quiet | s_merger.sent[c] < pub_seen[c]);
end;

function progress() : boolean;
begin
  if g_p_release() | g_p_idle_decide() | g_p_idle_queue() | g_mout_send()
     | g_p_digest_send() | g_p_close() | g_p_start()
     | g_s_accept() | g_s_release() | g_s_close() | g_s_compare()
     | g_s_start() then
    return true;
  endif;
  for c : chan_t do
    if g_p_unit(c) | g_p_publish(c) | g_pub_seen(c)
       | g_s_unit(c) | g_s_output(c) then
      return true;
    endif;
  endfor;
  return false;
end;

-- ============================================================================
-- End states
-- ============================================================================

-- The primary has released and published every message
function primary_drained() : boolean;
begin
  return p_next = NUM_MSGS & p_merger.started = NUM_MSGS
         & merger_empty(p_merger);
end;

-- Nothing of the pair is left anywhere
function pair_drained() : boolean;
begin
  return primary_drained() & mout_count = 0 & !link_valid
         & !p_held & !p_pending & p_open = 0 & p_digest.bq_count = 0
         & p_digest.closed = p_interval
         & s_next = NUM_MSGS & !s_inflight & s_merger.started = NUM_MSGS
         & merger_empty(s_merger)
         & s_digest.bq_count = 0 & own_count = 0 & rcv_count = 0
         & s_compared = p_interval;
end;

-- A state without a way forward must be one of these:
--   pair attached and whole: everything drained and compared;
--   primary attached to a stuck standby or a cut link: waits for detach;
--   primary detached: drained on its own;
--   primary stopped: the standby waits for failover;
--   standby failed over: its merger drained.
function end_ok() : boolean;
var
  alive : boolean;
begin
  alive := !s_stuck & !link_cut;
  if !p_stopped & p_mode = PRIMARY & alive then
    return pair_drained();
  endif;
  if !p_stopped & p_mode = OFF & !primary_drained() then
    return false;
  endif;
  if s_mode != STANDBY then
    return s_merger.started = s_next & merger_empty(s_merger);
  endif;
  return true;
end;

-- ============================================================================
-- Start
-- ============================================================================

ruleset bd : depth_t; r : records_t; q : boolean; full : boolean do
  startstate "reset"
    bq_depth := bd;
    rq_depth := bd;
    records := r;
    quiet_set := q;
    pattern := full ? PATTERN_FULL : PATTERN_MIXED;

    p_mode := PRIMARY;
    p_stopped := false;
    p_next := 0;
    p_taken := 0;
    p_open := 0;
    p_interval := 0;
    p_pending := false;
    undefine mout;
    mout_count := 0;
    clear_merger(p_merger);
    clear_digest_unit(p_digest);
    p_held := false;
    undefine p_held_dig;

    link_valid := false;
    undefine link_beat;
    link_cut := false;

    s_mode := STANDBY;
    s_run := true;
    s_quiet := q;
    s_stuck := false;
    s_next := 0;
    s_inflight := false;
    undefine s_inflight_seq;
    s_boundary_num := 0;
    s_digest_num := 0;
    clear_merger(s_merger);
    clear_digest_unit(s_digest);
    undefine own;
    own_count := 0;
    undefine received;
    rcv_count := 0;
    s_compared := 0;
    for c : chan_t do
      pub_seen[c] := 0;
    endfor;
  endstartstate;
endruleset;

-- ============================================================================
-- Primary release side
-- ============================================================================

rule "primary releases a message"
  g_p_release()
==>
var
  b : beat_t;
  s : seq_t;
begin
  s := p_next;
  p_next := p_next + 1;
  if p_mode = PRIMARY then
    b.kind := KIND_RECORD;
    b.num := s;
    undefine b.last;
    undefine b.beats;
    mout_push(b);
    if closes_by_count() then
      queue_boundary(s);
    else
      p_open := p_open + 1;
    endif;
  endif;
endrule;

rule "primary decides an idle close"
  g_p_idle_decide()
==>
begin
  p_pending := true;
endrule;

rule "primary queues the idle boundary"
  g_p_idle_queue()
==>
begin
  queue_boundary(p_next - 1);
  p_pending := false;
endrule;

-- ============================================================================
-- Mirror out and link
-- ============================================================================

rule "mirror out hands a beat to the link"
  g_mout_send()
==>
begin
  link_valid := true;
  link_beat := mout[0];
  if mout[0].kind = KIND_RECORD then
    assert mout[0].num = p_taken "mirror out reordered a record";
    p_taken := p_taken + 1;
  endif;
  mout_pop();
endrule;

rule "primary digest enters mirror out"
  g_p_digest_send()
==>
var
  b : beat_t;
begin
  b.kind := KIND_DIGEST;
  b.num := p_held_dig.interval;
  b.last := p_held_dig.last;
  b.beats := p_held_dig.beats;
  mout_push(b);
  p_held := false;
  undefine p_held_dig;
endrule;

ruleset c : chan_t do
  rule "a published count reaches the standby"
    g_pub_seen(c)
  ==>
  begin
    pub_seen[c] := pub_seen[c] + 1;
  endrule;
endruleset;

-- ============================================================================
-- Primary merger and digest unit
-- ============================================================================

rule "primary merger starts a message"
  g_p_start()
==>
begin
  start_message(p_merger);
endrule;

ruleset c : chan_t do
  rule "primary digest unit takes a beat"
    g_p_unit(c)
  ==>
  begin
    unit_takes(p_merger, c);
  endrule;

  rule "primary port takes a beat"
    g_p_publish(c)
  ==>
  begin
    if p_mode = PRIMARY then
      assert shown_seq(p_merger, c) < p_taken
        "published a message whose record mirror out has not taken";
    endif;
    beat_leaves(p_merger, p_digest, c, p_mode = PRIMARY);
  endrule;
endruleset;

rule "primary closes an interval"
  g_p_close()
==>
begin
  close_interval(p_digest, p_held_dig);
  p_held := true;
endrule;

-- ============================================================================
-- Standby mirror in
-- ============================================================================

rule "standby takes a beat from mirror in"
  g_s_accept()
==>
var
  g : digest_t;
begin
  switch link_beat.kind
    case KIND_RECORD:
      s_inflight := true;
      s_inflight_seq := link_beat.num;
    case KIND_BOUNDARY:
      assert link_beat.num = s_boundary_num "LINK_ERROR BOUNDARY_ORDER";
      assert link_beat.last + 1 = s_next "LINK_ERROR BOUNDARY_SEQ";
      boundary_push(s_digest, link_beat.last);
      s_boundary_num := s_boundary_num + 1;
    case KIND_DIGEST:
      assert link_beat.num = s_digest_num "LINK_ERROR DIGEST_ORDER";
      g.interval := link_beat.num;
      g.last := link_beat.last;
      g.beats := link_beat.beats;
      received[rcv_count] := g;
      rcv_count := rcv_count + 1;
      s_digest_num := s_digest_num + 1;
  endswitch;
  link_valid := false;
  undefine link_beat;
endrule;

rule "standby releases the in-flight record"
  g_s_release()
==>
begin
  assert s_inflight_seq = s_next "standby record lost or duplicated";
  s_next := s_next + 1;
  s_inflight := false;
  undefine s_inflight_seq;
endrule;

-- ============================================================================
-- Standby merger and digest unit
-- ============================================================================

rule "standby merger starts a message"
  g_s_start()
==>
begin
  start_message(s_merger);
endrule;

ruleset c : chan_t do
  rule "standby digest unit takes a beat"
    g_s_unit(c)
  ==>
  begin
    unit_takes(s_merger, c);
  endrule;

  rule "standby output takes a beat"
    g_s_output(c)
  ==>
  begin
    if s_mode = STANDBY & s_quiet then
      assert s_merger.sent[c] < p_merger.sent[c]
        "QUIET standby consumed a beat the primary has not published";
    endif;
    beat_leaves(s_merger, s_digest, c, s_mode = STANDBY);
  endrule;
endruleset;

rule "standby closes an interval"
  g_s_close()
==>
var
  g : digest_t;
begin
  close_interval(s_digest, g);
  own[own_count] := g;
  own_count := own_count + 1;
endrule;

rule "standby compares two digests"
  g_s_compare()
==>
begin
  compare_heads();
endrule;

-- ============================================================================
-- Mode changes and faults
-- ============================================================================

rule "software detaches the primary"
  !p_stopped & p_mode = PRIMARY
==>
begin
  p_mode := OFF;

  -- Mirror out keeps only the beat it shows
  while mout_count > 1 do
    mout_count := mout_count - 1;
    undefine mout[mout_count];
  endwhile;

  undefine p_digest.bq;
  p_digest.bq_count := 0;
  undefine p_digest.acc;
  p_held := false;
  undefine p_held_dig;
  p_pending := false;
  p_open := 0;
endrule;

-- The counts, taken_seq and the mode stay for the checks. A cut link loses
-- the beat it carries.
ruleset cut : boolean do
rule "primary stops"
  !p_stopped
==>
begin
  p_stopped := true;
  if cut then
    link_cut := true;
    link_valid := false;
    undefine link_beat;
  endif;
  undefine mout;
  mout_count := 0;
  p_merger.started := 0;
  for c : chan_t do
    p_merger.out[c] := false;
    undefine p_merger.out_seq[c];
    p_merger.unit[c] := false;
    undefine p_merger.unit_seq[c];
  endfor;
  undefine p_digest;
  p_held := false;
  undefine p_held_dig;
  p_pending := false;
  p_open := 0;
endrule;
endruleset;

rule "standby stops taking mirror in"
  !s_stuck & s_mode = STANDBY
==>
begin
  s_stuck := true;
endrule;

-- Software waits for mirror in to go idle after the primary has stopped
rule "software clears RUN on the standby"
  s_mode = STANDBY & s_run & !s_stuck & p_stopped & !link_valid
==>
begin
  s_run := false;
endrule;

ruleset m : mode_t do
  rule "software fails the standby over"
    m != STANDBY & s_mode = STANDBY & !s_run & !s_inflight
  ==>
  begin
    -- A pair already at both heads is compared in the same cycle
    while own_count > 0 & rcv_count > 0 do
      compare_heads();
    endwhile;
    undefine own;
    own_count := 0;
    undefine received;
    rcv_count := 0;
    undefine s_digest;
    s_mode := m;
    s_quiet := false;
  endrule;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no deadlock"
  progress() | end_ok();

invariant "standby releases a prefix of the primary's records"
  s_next + (s_inflight ? 1 : 0) <= p_taken & p_taken <= p_next;

-- A full own-digest queue is only a wait when its head has no partner yet
invariant "standby merger never waits on a compare"
  s_mode = STANDBY & closable(s_digest, s_merger)
  -> own_count < own_depth() | rcv_count > 0;

-- After a failover from an attached primary and an intact link, every record
-- that left the primary was released, and every beat the primary published
-- has also left the standby with the same channel sequence number
invariant "failover publishes what the primary published"
  s_mode != STANDBY & p_stopped & p_mode = PRIMARY & !link_cut
  & s_merger.started = s_next & merger_empty(s_merger)
  -> s_next = p_taken
     & forall c : chan_t do s_merger.sent[c] >= p_merger.sent[c] endforall;
