// ============================================================================
// hsm_tb_pair_link.svh : mirror link model with backpressure and delay
// ============================================================================

// ----------------------------------------------------------------------------
// Beat kinds and layouts
// ----------------------------------------------------------------------------
localparam int LINK_UNKNOWN  = 0;
localparam int LINK_RECORD   = 1;
localparam int LINK_BOUNDARY = 2;
localparam int LINK_DIGEST   = 3;

localparam logic [63:0] CRC64_ECMA_POLY = 64'h42F0_E1EB_A9EA_3693;

typedef struct {
  logic [255:0] data;
  logic [82:0]  user;
  longint       cycle;
  longint       due;
} link_beat_t;

typedef struct packed {
  logic [63:0] md_crc;
  logic [63:0] rpt_crc;
  logic [63:0] last_seq;
  logic [15:0] md_beats;
  logic [15:0] rpt_beats;
  logic [31:0] interval;
} link_digest_t;

typedef struct packed {
  logic [63:0] key_ts;
  logic        priv_firm;
  logic [11:0] firm;
  logic [3:0]  port;
  logic [1:0]  kind;
} link_user_t;

function automatic int beat_kind(logic [82:0] user);
  return int'(user[1:0]);
endfunction

// CRC-64/ECMA-182 of one 256-bit beat, bit 255 first
function automatic logic [63:0] crc64_beat(logic [63:0] crc, logic [255:0] data);
  for (int i = 255; i >= 0; i--) begin
    logic feedback = crc[63] ^ data[i];
    crc = {crc[62:0], 1'b0};
    if (feedback) crc ^= CRC64_ECMA_POLY;
  end
  return crc;
endfunction

// ----------------------------------------------------------------------------
// Link: takes beats from one engine's mirror out, shows them on the other's
// mirror in after a random delay, in order, and carries the published counts
// with a random delay that never lets them fall
// ----------------------------------------------------------------------------
class hsm_tb_pair_link;
  string name;
  virtual hsm_tb_pair_link_if vif;
  virtual hsm_tb_system_if out_sys;
  virtual hsm_tb_system_if in_sys;
  hsm_tb_random random;

  // A backward link takes and records beats but shows none
  bit forward = 1;

  // Knobs
  int out_ready_percent   = 100;
  int in_valid_percent    = 100;
  int delay_max           = 0;
  int published_delay_max = 0;
  int depth               = 16;
  bit hold_out;
  longint cut_after = -1;
  bit cut;

  // Faults on the way: a record by its index among records, a beat by its
  // index among all beats, a boundary by its index among boundaries
  longint flip_record    = -1;
  int     flip_bit       = 0;
  longint zero_kind_beat = -1;
  longint shift_boundary = -1;

  link_beat_t taken[$];
  link_beat_t line[$];
  link_beat_t delivered[$];
  int records_taken;
  int boundaries_taken;
  int digests_taken;
  longint last_taken_cycle = -1;
  longint last_delivered_cycle = -1;
  int errors;

  // Cycles a shown beat of each kind waited for mirror in, and cycles a
  // beat on mirror out waited because the line was full
  longint in_stall[4];
  longint full_cycles;

  logic [127:0] published_samples[$];
  logic [127:0] published_in;
  logic [127:0] published_seen;

  bit showing;
  bit out_ready;
  bit out_held;
  logic [255:0] held_data;
  logic [82:0]  held_user;
  longint last_due;

  function new(string name, virtual hsm_tb_pair_link_if vif, virtual hsm_tb_system_if out_sys,
               virtual hsm_tb_system_if in_sys, bit [63:0] seed);
    this.name = name;
    this.vif = vif;
    this.out_sys = out_sys;
    this.in_sys = in_sys;
    random = new(seed);
  endfunction

  // Both sides reset together: forget every beat and count
  function void clear();
    taken.delete();
    line.delete();
    delivered.delete();
    records_taken = 0;
    boundaries_taken = 0;
    digests_taken = 0;
    last_taken_cycle = -1;
    last_delivered_cycle = -1;
    published_samples.delete();
    published_in = '0;
    published_seen = '0;
    showing = 0;
    out_held = 0;
    cut = 0;
    cut_after = -1;
    hold_out = 0;
    flip_record = -1;
    zero_kind_beat = -1;
    shift_boundary = -1;
    last_due = 0;
    foreach (in_stall[k]) in_stall[k] = 0;
    full_cycles = 0;
  endfunction

  // A beat made up by the test, shown on mirror in at once
  function void inject(logic [255:0] data, logic [82:0] user);
    link_beat_t beat;
    beat.data = data;
    beat.user = user;
    beat.cycle = -1;
    beat.due = 0;
    line.push_back(beat);
  endfunction

  function bit idle();
    return line.size() == 0 && !showing;
  endfunction

  function int count_kind(int kind, bit delivered_side = 0);
    int count = 0;
    if (delivered_side) begin
      foreach (delivered[i]) if (beat_kind(delivered[i].user) == kind) count++;
    end else begin
      foreach (taken[i]) if (beat_kind(taken[i].user) == kind) count++;
    end
    return count;
  endfunction

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    vif.link_cb.out_tready   <= 1'b0;
    vif.link_cb.in_tvalid    <= 1'b0;
    vif.link_cb.in_tdata     <= '0;
    vif.link_cb.in_tuser     <= '0;
    vif.link_cb.in_tlast     <= 1'b1;
    vif.link_cb.in_published <= '0;
    forever begin
      longint cycle;
      bit out_live, in_live;
      @(vif.link_cb);
      cycle = out_sys.monitor_cb.cycle;
      out_live = out_sys.monitor_cb.rst_n === 1'b1;
      in_live = in_sys.monitor_cb.rst_n === 1'b1;

      // Sender rules
      if (!out_live && vif.link_cb.out_tvalid !== 1'b0) begin
        $error("%s: mirror out tvalid high in reset", name);
        errors++;
      end
      if (out_live && out_held && (vif.link_cb.out_tvalid !== 1'b1 || vif.link_cb.out_tdata !== held_data ||
                                   vif.link_cb.out_tuser !== held_user)) begin
        $error("%s: mirror out beat changed or withdrawn before tready", name);
        errors++;
      end

      // Beat taken from mirror out
      if (out_ready && out_live && vif.link_cb.out_tvalid === 1'b1) take(cycle);
      out_held = out_live && !out_ready && vif.link_cb.out_tvalid === 1'b1;
      held_data = vif.link_cb.out_tdata;
      held_user = vif.link_cb.out_tuser;

      // Receiver side
      if (!in_live && vif.link_cb.in_tready !== 1'b0) begin
        $error("%s: mirror in tready high in reset", name);
        errors++;
      end
      if (showing && vif.link_cb.in_tready !== 1'b1) in_stall[beat_kind(line[0].user)]++;
      if (showing && in_live && vif.link_cb.in_tready === 1'b1) begin
        delivered.push_back(line.pop_front());
        last_delivered_cycle = cycle;
        showing = 0;
      end
      if (!showing && forward && line.size() > 0 && line[0].due <= cycle && random.chance(in_valid_percent))
        showing = 1;
      vif.link_cb.in_tvalid <= showing;
      if (showing) begin
        vif.link_cb.in_tdata <= line[0].data;
        vif.link_cb.in_tuser <= line[0].user;
      end

      // Published counts, each channel never falling
      if (out_live) published_seen = vif.link_cb.out_published;
      if (!cut) begin
        logic [127:0] sample;
        published_samples.push_back(published_seen);
        while (published_samples.size() > published_delay_max + 1) void'(published_samples.pop_front());
        sample = published_samples[published_samples.size() - 1 - random.below(published_samples.size())];
        if (!forward) sample = '0;
        if (sample[63:0] > published_in[63:0]) published_in[63:0] = sample[63:0];
        if (sample[127:64] > published_in[127:64]) published_in[127:64] = sample[127:64];
      end
      vif.link_cb.in_published <= published_in;

      // Ready for the next cycle
      if (cut_after >= 0 && taken.size() >= cut_after) cut = 1;
      if (forward && line.size() >= depth && vif.link_cb.out_tvalid === 1'b1) full_cycles++;
      out_ready = !cut && !hold_out && !(forward && line.size() >= depth) && random.chance(out_ready_percent);
      vif.link_cb.out_tready <= out_ready;
    end
  endtask

  function void take(longint cycle);
    link_beat_t beat;
    link_beat_t sent;
    int kind;
    beat.data = vif.link_cb.out_tdata;
    beat.user = vif.link_cb.out_tuser;
    beat.cycle = cycle;
    if (vif.link_cb.out_tlast !== 1'b1) begin
      $error("%s: mirror out tlast low", name);
      errors++;
    end
    kind = beat_kind(beat.user);
    sent = beat;
    if (kind == LINK_RECORD && records_taken == flip_record) sent.data[flip_bit] = ~sent.data[flip_bit];
    if (kind == LINK_BOUNDARY && boundaries_taken == shift_boundary) sent.data[127:64] = sent.data[127:64] + 1;
    if (taken.size() == zero_kind_beat) sent.user[1:0] = 2'd0;
    sent.due = cycle + random.range(0, delay_max);
    if (sent.due < last_due) sent.due = last_due;
    last_due = sent.due;
    taken.push_back(beat);
    last_taken_cycle = cycle;
    if (kind == LINK_RECORD) records_taken++;
    if (kind == LINK_BOUNDARY) boundaries_taken++;
    if (kind == LINK_DIGEST) digests_taken++;
    if (forward) line.push_back(sent);
  endfunction
endclass
