// ============================================================================
// hsm_tb_agents.svh : port drivers, DRAM, APB and output monitors
// ============================================================================

// ----------------------------------------------------------------------------
// Gateway port driver
// ----------------------------------------------------------------------------
typedef struct {
  msg_t   msg;
  longint arrival;
} scheduled_t;

typedef struct {
  msg_t   msg;
  int     port;
  longint tod;
  longint cycle;
} accepted_t;

class hsm_tb_port_driver;
  virtual hsm_tb_source_if vif;
  virtual hsm_tb_system_if sys;
  int port;
  scheduled_t pending[$];
  accepted_t  accepted[$];
  accepted_t  log[$];
  int  stall_cycles;
  bit  driving;
  bit  enabled = 1;

  function new(int port, virtual hsm_tb_source_if vif, virtual hsm_tb_system_if sys);
    this.port = port;
    this.vif  = vif;
    this.sys  = sys;
  endfunction

  function void schedule(msg_t msg, longint arrival);
    scheduled_t item;
    item.msg = msg;
    item.arrival = arrival;
    pending.push_back(item);
  endfunction

  function void flush();
    pending.delete();
    driving = 0;
  endfunction

  task run();
    vif.source_cb.tvalid <= 1'b0;
    vif.source_cb.tlast  <= 1'b1;
    forever begin
      @(vif.source_cb);

      // Handshake of the beat driven in the previous cycle
      if (driving && vif.source_cb.tready && sys.monitor_cb.rst_n) begin
        accepted_t entry;
        entry.msg   = pending[0].msg;
        entry.port  = port;
        entry.tod   = longint'(sys.monitor_cb.tod);
        entry.cycle = sys.monitor_cb.cycle;
        accepted.push_back(entry);
        log.push_back(entry);
        void'(pending.pop_front());
        driving = 0;
      end

      if (!driving && enabled && pending.size() > 0 &&
          pending[0].arrival <= longint'(sys.monitor_cb.tod) + 1) begin
        driving = 1;
      end
      vif.source_cb.tvalid <= driving;
      vif.source_cb.tdata  <= driving ? pending[0].msg : '0;
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// DRAM, AXI4 write subordinate
// ----------------------------------------------------------------------------
typedef struct {
  longint      address;
  int          length;
  int          number;
  logic [255:0] data[$];
  int          delay;
  bit          error;
} burst_t;

class hsm_tb_dram;
  virtual hsm_tb_axi_if vif;
  virtual hsm_tb_system_if sys;
  hsm_tb_random random;
  int aw_ready_percent = 100;
  int w_ready_percent  = 100;
  int b_delay_max      = 0;
  int error_percent    = 0;
  int error_bursts[$];
  burst_t address_queue[$];
  logic [255:0] data_queue[$];
  int  data_lengths[$];
  int  data_count;
  burst_t response_queue[$];
  burst_t completed[$];
  logic [255:0] memory[longint];
  int  bursts_seen;
  int  first_attempts;
  bit  failed_address[longint];
  int  errors_sent;
  int  outstanding;
  int  max_outstanding;
  bit  b_driving;
  bit  aw_ready;
  bit  w_ready;
  bit  aw_held;
  bit  w_held;
  logic [63:0] aw_held_value;
  logic [255:0] w_held_value;

  function new(virtual hsm_tb_axi_if vif, virtual hsm_tb_system_if sys, bit [63:0] seed);
    this.vif = vif;
    this.sys = sys;
    random = new(seed);
  endfunction

  function void reset();
    aw_held = 0;
    w_held = 0;
    address_queue.delete();
    data_queue.delete();
    data_lengths.delete();
    response_queue.delete();
    data_count = 0;
    outstanding = 0;
    b_driving = 0;
  endfunction

  // Only a first attempt fails, so a retried burst always completes
  function bit should_fail(longint address);
    int number;
    if (failed_address.exists(address)) return 0;
    number = first_attempts++;
    foreach (error_bursts[i]) if (error_bursts[i] == number) begin
      failed_address[address] = 1;
      return 1;
    end
    if (random.chance(error_percent)) begin
      failed_address[address] = 1;
      return 1;
    end
    return 0;
  endfunction

  task run();
    vif.subordinate_cb.awready <= 1'b0;
    vif.subordinate_cb.wready  <= 1'b0;
    vif.subordinate_cb.bvalid  <= 1'b0;
    vif.subordinate_cb.bid     <= '0;
    vif.subordinate_cb.bresp   <= '0;
    forever begin
      @(vif.subordinate_cb);
      if (!sys.monitor_cb.rst_n) begin
        if (vif.subordinate_cb.awvalid === 1'b1 || vif.subordinate_cb.wvalid === 1'b1)
          $error("journal: awvalid or wvalid high in reset");
        reset();
        vif.subordinate_cb.bvalid <= 1'b0;
        vif.subordinate_cb.bresp  <= '0;
        continue;
      end

      // Address channel
      if (aw_ready && vif.subordinate_cb.awvalid) begin
        burst_t burst;
        burst.address = longint'(vif.subordinate_cb.awaddr);
        burst.length  = int'(vif.subordinate_cb.awlen) + 1;
        burst.number  = bursts_seen++;
        burst.error   = should_fail(burst.address);
        burst.delay   = random.range(0, b_delay_max);
        if (vif.subordinate_cb.awid !== 4'd0) $error("journal: awid %0h", vif.subordinate_cb.awid);
        if (vif.subordinate_cb.awsize !== 3'd5) $error("journal: awsize %0d", vif.subordinate_cb.awsize);
        if (vif.subordinate_cb.awburst !== 2'd1) $error("journal: awburst %0d", vif.subordinate_cb.awburst);
        if (vif.subordinate_cb.awcache !== 4'b0011 || vif.subordinate_cb.awprot !== 3'd0 ||
            vif.subordinate_cb.awlock !== 1'b0 || vif.subordinate_cb.awqos !== 4'd0)
          $error("journal: aw attributes cache %b prot %b lock %b qos %b", vif.subordinate_cb.awcache,
                 vif.subordinate_cb.awprot, vif.subordinate_cb.awlock, vif.subordinate_cb.awqos);
        if (burst.length > 16) $error("journal: burst of %0d beats", burst.length);
        if (burst.address % 32 != 0) $error("journal: address %0h not aligned", burst.address);
        if ((burst.address % 512) + burst.length * 32 > 512)
          $error("journal: burst at %0h of %0d beats crosses a 16-record group", burst.address, burst.length);
        address_queue.push_back(burst);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // Data channel
      if (w_ready && vif.subordinate_cb.wvalid) begin
        if (vif.subordinate_cb.wstrb !== '1) $error("journal: wstrb %h", vif.subordinate_cb.wstrb);
        data_queue.push_back(vif.subordinate_cb.wdata);
        data_count++;
        if (vif.subordinate_cb.wlast) begin
          data_lengths.push_back(data_count);
          data_count = 0;
        end
      end

      // Bursts with address and data become responses
      while (address_queue.size() > 0 && data_lengths.size() > 0) begin
        burst_t burst = address_queue.pop_front();
        int length = data_lengths.pop_front();
        if (length != burst.length)
          $error("journal: burst %0d has %0d beats, awlen says %0d", burst.number, length, burst.length);
        for (int i = 0; i < length; i++) burst.data.push_back(data_queue.pop_front());
        response_queue.push_back(burst);
      end

      // Response channel
      if (b_driving && vif.subordinate_cb.bready) begin
        burst_t burst = response_queue.pop_front();
        b_driving = 0;
        outstanding--;
        if (!burst.error) begin
          foreach (burst.data[i]) memory[burst.address / 32 + i] = burst.data[i];
          completed.push_back(burst);
        end else begin
          errors_sent++;
        end
      end
      foreach (response_queue[i]) if (response_queue[i].delay > 0) response_queue[i].delay--;
      if (!b_driving && response_queue.size() > 0 && response_queue[0].delay == 0) b_driving = 1;
      vif.subordinate_cb.bvalid <= b_driving;
      vif.subordinate_cb.bresp  <= (b_driving && response_queue[0].error) ? 2'b10 : 2'b00;

      // Stalled address and data stay valid and unchanged
      if (aw_held && (vif.subordinate_cb.awvalid !== 1'b1 ||
                      {vif.subordinate_cb.awaddr, vif.subordinate_cb.awlen} !== aw_held_value[55:0]))
        $error("journal: address changed or withdrawn before awready");
      if (w_held && (vif.subordinate_cb.wvalid !== 1'b1 || vif.subordinate_cb.wdata !== w_held_value))
        $error("journal: data changed or withdrawn before wready");
      aw_held = !aw_ready && vif.subordinate_cb.awvalid === 1'b1;
      aw_held_value = 64'({vif.subordinate_cb.awaddr, vif.subordinate_cb.awlen});
      w_held = !w_ready && vif.subordinate_cb.wvalid === 1'b1;
      w_held_value = vif.subordinate_cb.wdata;

      aw_ready = random.chance(aw_ready_percent);
      w_ready  = random.chance(w_ready_percent);
      vif.subordinate_cb.awready <= aw_ready;
      vif.subordinate_cb.wready  <= w_ready;
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// APB requester
// ----------------------------------------------------------------------------
class hsm_tb_apb;
  virtual hsm_tb_apb_if vif;
  int wait_limit = 100000;

  function new(virtual hsm_tb_apb_if vif);
    this.vif = vif;
  endfunction

  task idle();
    vif.requester_cb.psel    <= 1'b0;
    vif.requester_cb.penable <= 1'b0;
    vif.requester_cb.pwrite  <= 1'b0;
    vif.requester_cb.paddr   <= '0;
    vif.requester_cb.pwdata  <= '0;
    vif.requester_cb.pstrb   <= '0;
    vif.requester_cb.pprot   <= '0;
  endtask

  task access(bit write, int address, logic [31:0] wdata, output logic [31:0] rdata,
              output bit slverr);
    int waited = 0;
    vif.requester_cb.psel    <= 1'b1;
    vif.requester_cb.penable <= 1'b0;
    vif.requester_cb.pwrite  <= write;
    vif.requester_cb.paddr   <= 12'(address);
    vif.requester_cb.pwdata  <= wdata;
    vif.requester_cb.pstrb   <= write ? 4'hF : 4'h0;
    vif.requester_cb.pprot   <= '0;
    @(vif.requester_cb);
    vif.requester_cb.penable <= 1'b1;
    do begin
      @(vif.requester_cb);
      waited++;
      if (waited > wait_limit) begin
        $error("apb: no pready at %03h after %0d cycles", address, waited);
        break;
      end
    end while (vif.requester_cb.pready !== 1'b1);
    rdata  = vif.requester_cb.prdata;
    slverr = vif.requester_cb.pslverr;
    idle();
  endtask

  task write(int address, logic [31:0] data, bit expect_error = 0);
    logic [31:0] unused;
    bit slverr;
    access(1, address, data, unused, slverr);
    if (slverr !== expect_error) $error("apb: write %03h pslverr %0b, expected %0b", address, slverr, expect_error);
  endtask

  task read(int address, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    access(0, address, '0, data, slverr);
    if (slverr !== expect_error) $error("apb: read %03h pslverr %0b, expected %0b", address, slverr, expect_error);
  endtask

  task read64(int address, output logic [63:0] data);
    logic [31:0] low, high;
    read(address, low);
    read(address + 4, high);
    data = {high, low};
  endtask
endclass

// ----------------------------------------------------------------------------
// Output stream monitor with random TREADY
// ----------------------------------------------------------------------------
class hsm_tb_output_monitor;
  virtual hsm_tb_sink_if vif;
  virtual hsm_tb_system_if sys;
  string name;
  hsm_tb_random random;
  int ready_percent = 100;
  logic [255:0] beats[$];
  longint cycles[$];
  longint stalled_cycles;
  bit ready;
  bit held;
  logic [255:0] held_data;

  function new(string name, virtual hsm_tb_sink_if vif, virtual hsm_tb_system_if sys, bit [63:0] seed);
    this.name = name;
    this.vif  = vif;
    this.sys  = sys;
    random = new(seed);
  endfunction

  task run();
    vif.sink_cb.tready <= 1'b0;
    forever begin
      @(vif.sink_cb);
      if (!sys.monitor_cb.rst_n && vif.sink_cb.tvalid === 1'b1)
        $error("%s: tvalid high in reset", name);
      if (ready && vif.sink_cb.tvalid === 1'b1 && sys.monitor_cb.rst_n) begin
        beats.push_back(vif.sink_cb.tdata);
        cycles.push_back(sys.monitor_cb.cycle);
        if (vif.sink_cb.tlast !== 1'b1) $error("%s: tlast low", name);
      end
      if (!ready && vif.sink_cb.tvalid === 1'b1) stalled_cycles++;

      // A stalled beat stays valid and unchanged
      if (held && sys.monitor_cb.rst_n && (vif.sink_cb.tvalid !== 1'b1 || vif.sink_cb.tdata !== held_data))
        $error("%s: beat changed or withdrawn before tready", name);
      held = sys.monitor_cb.rst_n && !ready && vif.sink_cb.tvalid === 1'b1;
      held_data = vif.sink_cb.tdata;
      ready = random.chance(ready_percent);
      vif.sink_cb.tready <= ready;
    end
  endtask
endclass
