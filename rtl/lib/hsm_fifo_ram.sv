// ============================================================================
// hsm_fifo_ram.sv : show-ahead FIFO in RAM with a two-entry head stage
// ============================================================================

// Entries pass through the RAM and are prefetched into a two-entry stage,
// so the next head is shown on the cycle after a pop. Capacity is DEPTH
// plus the stage.
module hsm_fifo_ram #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 256,
    parameter int COUNT_W = $clog2(DEPTH + 3)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] ram_count;
  logic               ram_filled;
  logic               read_pending;
  logic [  WIDTH-1:0] ram_rdata;
  logic [  WIDTH-1:0] stage           [2];
  logic [        1:0] stage_count;
  logic [        1:0] stage_after_pop;
  logic [        1:0] held;
  logic               push;
  logic               pop;
  logic               ram_read;
  logic               control_load;
  logic               control_clk;

  assign in_ready        = ram_count < COUNT_W'(DEPTH);
  assign push            = in_valid && in_ready;
  assign out_valid       = stage_count != 2'd0;
  assign out_data        = stage[0];
  assign pop             = out_valid && out_ready;

  // Prefetch while the stage, counting the read in flight, has room after
  // the pop. The pop enters only at the last gate.
  assign held            = stage_count + {1'b0, read_pending};
  assign stage_after_pop = stage_count - {1'b0, pop};
  assign ram_filled      = ram_count != '0;
  assign ram_read        = ram_filled && ((held <= 2'd1) || ((held == 2'd2) && pop));

  hsm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (push),
      .waddr(write_ptr),
      .wdata(in_data)
  );

  // Pointers and stage count behind one gate, open while the FIFO holds or
  // takes an entry and in reset. Synthesis leaves the read side without a
  // gate, because the pop comes late into its enables.
  assign control_load = push || ram_filled || read_pending || out_valid || !rst_n;

  hsm_clock_gate u_control_gate (
      .clk      (clk),
      .enable   (control_load),
      .gated_clk(control_clk)
  );

  // RAM pointers
  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (push != ram_read) begin
        ram_count <= push ? ram_count + 1'b1 : ram_count - 1'b1;
      end
      if (read_pending != ram_read) begin
        read_pending <= ram_read;
      end
    end
  end

  // Total count
  // Kept in its own register so that readers of the count see a flop, not
  // the sum of the RAM, stage and read-in-flight counts. Both steps are
  // formed ahead and the pop only selects, to keep it out of an adder.
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;

  assign count_up   = count + 1'b1;
  assign count_down = count - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push && !pop) begin
      count <= count_up;
    end else if (pop && !push) begin
      count <= count_down;
    end
  end

  // Head stage
  // stage[0] is always the head, so readers see a flop and not a selection
  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      stage_count <= 2'd0;
    end else if (pop || read_pending) begin
      stage_count <= stage_after_pop + {1'b0, read_pending};
    end
  end

  always_ff @(posedge clk) begin
    if (pop && (stage_count == 2'd2)) begin
      stage[0] <= stage[1];
    end else if (read_pending && (stage_after_pop == 2'd0)) begin
      stage[0] <= ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending && (stage_after_pop == 2'd1)) begin
      stage[1] <= ram_rdata;
    end
  end

endmodule
