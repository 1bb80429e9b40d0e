// ============================================================================
// tb_lib.sv : random push and pop test of the FIFOs and RAM wrappers
// ============================================================================

module tb_lib;

  localparam int WIDTH = 70;
  localparam int RAM_FIFO_DEPTH = 256;
  localparam int FLOP_FIFO_DEPTH = 5;
  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // FIFOs under random push and pop
  // ==========================================================================

  logic             ram_in_valid;
  logic             ram_in_ready;
  logic [WIDTH-1:0] ram_in_data;
  logic             ram_out_valid;
  logic             ram_out_ready;
  logic [WIDTH-1:0] ram_out_data;
  logic [      8:0] ram_count;

  logic             flop_in_valid;
  logic             flop_in_ready;
  logic [WIDTH-1:0] flop_in_data;
  logic             flop_out_valid;
  logic             flop_out_ready;
  logic [WIDTH-1:0] flop_out_data;
  logic [      2:0] flop_count;

  hsm_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(RAM_FIFO_DEPTH)
  ) u_ram_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ram_in_valid),
      .in_ready (ram_in_ready),
      .in_data  (ram_in_data),
      .out_valid(ram_out_valid),
      .out_ready(ram_out_ready),
      .out_data (ram_out_data),
      .count    (ram_count)
  );

  hsm_fifo_flop #(
      .WIDTH(WIDTH),
      .DEPTH(FLOP_FIFO_DEPTH)
  ) u_flop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flop_in_valid),
      .in_ready (flop_in_ready),
      .in_data  (flop_in_data),
      .out_valid(flop_out_valid),
      .out_ready(flop_out_ready),
      .out_data (flop_out_data),
      .count    (flop_count)
  );

  // ==========================================================================
  // Single-port RAM with slices, macro-backed
  // ==========================================================================

  localparam int SP_DEPTH = 4096;
  localparam int SP_SLICE = 40;
  localparam int SP_SLICES = 3;

  logic                          sp_ce;
  logic [         SP_SLICES-1:0] sp_we;
  logic [                  11:0] sp_addr;
  logic [SP_SLICE*SP_SLICES-1:0] sp_wdata;
  logic [SP_SLICE*SP_SLICES-1:0] sp_rdata;

  hsm_ram_sp #(
      .DEPTH  (SP_DEPTH),
      .SLICE_W(SP_SLICE),
      .SLICES (SP_SLICES)
  ) u_sp (
      .clk  (clk),
      .ce   (sp_ce),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  // ==========================================================================
  // Stimulus and reference
  // ==========================================================================

  logic [WIDTH-1:0] ram_expected[$];
  logic [WIDTH-1:0] flop_expected[$];
  logic [SP_SLICE*SP_SLICES-1:0] sp_model[int];
  logic [         SP_SLICES-1:0] sp_written[int];
  logic [SP_SLICE*SP_SLICES-1:0] sp_expected;
  bit sp_check;
  int errors = 0;
  int ram_popped = 0;
  int ram_fill_rate;
  int ram_drain_rate;

  function automatic logic [WIDTH-1:0] random_word();
    return {$urandom, $urandom, $urandom};
  endfunction

  initial begin
    ram_in_valid = 0;
    ram_out_ready = 0;
    flop_in_valid = 0;
    flop_out_ready = 0;
    sp_ce = 0;
    sp_we = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases alternate between filling and draining
      ram_fill_rate  = ((cycle / 2000) % 2 == 0) ? 90 : 30;
      ram_drain_rate = ((cycle / 2000) % 2 == 0) ? 30 : 95;
      if (cycle > CYCLES - 4000) begin
        ram_fill_rate  = 100;
        ram_drain_rate = 100;
      end

      ram_in_valid <= ($urandom_range(99) < ram_fill_rate);
      ram_in_data <= random_word();
      ram_out_ready <= ($urandom_range(99) < ram_drain_rate);
      flop_in_valid <= $urandom_range(1);
      flop_in_data <= random_word();
      flop_out_ready <= $urandom_range(1);

      sp_ce <= $urandom_range(3) != 0;
      sp_we <= $urandom_range(1) ? SP_SLICES'($urandom) : '0;
      sp_addr <= 12'($urandom_range(63));
      sp_wdata <= {$urandom, $urandom, $urandom, $urandom};

      @(posedge clk);
      if (ram_count != ram_expected.size()) begin
        $error("RAM FIFO count %0d, expected %0d", ram_count, ram_expected.size());
        errors++;
      end
      if (ram_in_valid && ram_in_ready) ram_expected.push_back(ram_in_data);
      if (ram_out_valid && ram_out_ready) begin
        if (ram_out_data !== ram_expected[0]) begin
          $error("RAM FIFO head %h, expected %h", ram_out_data, ram_expected[0]);
          errors++;
        end
        void'(ram_expected.pop_front());
        ram_popped++;
      end
      if (flop_in_valid && flop_in_ready) flop_expected.push_back(flop_in_data);
      if (flop_out_valid && flop_out_ready) begin
        if (flop_out_data !== flop_expected[0]) begin
          $error("flop FIFO head %h, expected %h", flop_out_data, flop_expected[0]);
          errors++;
        end
        void'(flop_expected.pop_front());
      end

      // RAM read data of the previous read
      if (sp_check && sp_rdata !== sp_expected) begin
        $error("RAM read %h, expected %h", sp_rdata, sp_expected);
        errors++;
      end
      sp_check = 0;
      // Words with every slice written, since a two-state simulator has no X to mark the rest
      if (sp_ce && sp_we == '0 && sp_written.exists(sp_addr) && sp_written[sp_addr] == '1) begin
        sp_check = 1;
        sp_expected = sp_model[sp_addr];
      end
      if (sp_ce) begin
        for (int s = 0; s < SP_SLICES; s++) begin
          if (sp_we[s]) begin
            if (!sp_model.exists(sp_addr)) begin
              sp_model[sp_addr]   = 'x;
              sp_written[sp_addr] = '0;
            end
            sp_written[sp_addr][s] = 1'b1;
            sp_model[sp_addr][s*SP_SLICE+:SP_SLICE] = sp_wdata[s*SP_SLICE+:SP_SLICE];
          end
        end
      end
    end

    if (ram_popped < CYCLES / 3) begin
      $error("RAM FIFO moved only %0d entries", ram_popped);
      errors++;
    end
    hsm_ram_stats_pkg::print();
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Sustained rate: a full FIFO drained with ready held high pops every cycle
  int full_rate_pops = 0;
  always @(posedge clk) begin
    if (rst_n && ram_out_ready && ram_count > 2 && !ram_out_valid) begin
      $error("RAM FIFO holds %0d entries but shows no head", ram_count);
      errors++;
    end
  end

  initial begin
    #(CYCLES * 4 + 1000);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
