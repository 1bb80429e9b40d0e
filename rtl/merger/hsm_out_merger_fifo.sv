// ============================================================================
// hsm_out_merger_fifo.sv : flop FIFO moving up to two entries
// ============================================================================

module hsm_out_merger_fifo #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_first,
    input  logic               push_second,
    input  logic [  WIDTH-1:0] in_first,
    input  logic [  WIDTH-1:0] in_second,
    output logic               room_one,
    output logic               room_two,
    output logic               valid_first,
    output logic               valid_second,
    output logic [  WIDTH-1:0] out_first,
    output logic [  WIDTH-1:0] out_second,
    input  logic               pop_first,
    input  logic               pop_second,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);

  if ((DEPTH < 2) || (DEPTH != (1 << PTR_W))) begin : g_bad_depth
    $error("hsm_out_merger_fifo: DEPTH must be a power of two from 2");
  end

  logic [  WIDTH-1:0] mem        [DEPTH];
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] write_next;
  logic [  PTR_W-1:0] read_ptr;
  logic [  PTR_W-1:0] read_next;
  logic [COUNT_W-1:0] push_count;
  logic [COUNT_W-1:0] pop_count;

  // Status from the registered count
  assign room_one     = count <= COUNT_W'(DEPTH - 1);
  assign room_two     = count <= COUNT_W'(DEPTH - 2);
  assign valid_first  = count != '0;
  assign valid_second = count > COUNT_W'(1);

  // Pointers wrap on their own because the depth is a power of two
  assign write_next   = write_ptr + 1'b1;
  assign read_next    = read_ptr + 1'b1;
  assign out_first    = mem[read_ptr];
  assign out_second   = mem[read_next];

  assign push_count   = COUNT_W'(push_first) + COUNT_W'(push_second);
  assign pop_count    = COUNT_W'(pop_first) + COUNT_W'(pop_second);

  // Storage
  always_ff @(posedge clk) begin
    if (push_first) begin
      mem[write_ptr] <= in_first;
    end
    if (push_second) begin
      mem[write_next] <= in_second;
    end
  end

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push_first) begin
        write_ptr <= write_ptr + PTR_W'(push_count);
      end
      if (pop_first) begin
        read_ptr <= read_ptr + PTR_W'(pop_count);
      end
      if (push_count != pop_count) begin
        count <= count + push_count - pop_count;
      end
    end
  end

endmodule
