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

  logic [  WIDTH-1:0] mem         [DEPTH];
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] write_next;
  logic [  PTR_W-1:0] read_ptr;
  logic [  PTR_W-1:0] third_ptr;
  logic [  PTR_W-1:0] fourth_ptr;
  logic [COUNT_W-1:0] push_count;
  logic [COUNT_W-1:0] pop_count;
  logic [COUNT_W-1:0] count_next;
  logic [  WIDTH-1:0] first_q;
  logic [  WIDTH-1:0] second_q;
  logic [  WIDTH-1:0] third;
  logic [  WIDTH-1:0] fourth;
  logic [  WIDTH-1:0] place       [    4];
  logic [        3:0] fill_above;
  logic               keep_first;
  logic               keep_second;
  logic               load_first;
  logic               load_second;

  // Status from the registered count
  assign room_one     = count <= COUNT_W'(DEPTH - 1);
  assign room_two     = count <= COUNT_W'(DEPTH - 2);
  assign valid_first  = count != '0;
  assign valid_second = count > COUNT_W'(1);

  // Pointers wrap on their own because the depth is a power of two
  assign write_next   = write_ptr + 1'b1;
  assign third_ptr    = read_ptr + PTR_W'(2);
  assign fourth_ptr   = read_ptr + PTR_W'(3);

  assign push_count   = COUNT_W'(push_first) + COUNT_W'(push_second);
  assign pop_count    = COUNT_W'(pop_first) + COUNT_W'(pop_second);
  assign count_next   = count + push_count - pop_count;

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
        count <= count_next;
      end
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  // The two oldest entries are held in registers, so readers see flops and
  // not the storage multiplexer. Place q is the q-th oldest entry after this
  // cycle's writes, taken from the registers, the storage or the inputs. The
  // pops only select among places.
  assign third  = mem[third_ptr];
  assign fourth = mem[fourth_ptr];

  always_comb begin
    place[0] = (count > COUNT_W'(0)) ? first_q : in_first;
    place[1] = (count > COUNT_W'(1)) ? second_q : (count == COUNT_W'(1)) ? in_first : in_second;
    place[2] = (count > COUNT_W'(2)) ? third : (count == COUNT_W'(2)) ? in_first : in_second;
    place[3] = (count > COUNT_W'(3)) ? fourth : (count == COUNT_W'(3)) ? in_first : in_second;
  end

  // The loads compare the registered count against each fill level, and
  // the late pushes and pops only pick among the results. A compare on
  // count_next would put its adder on the enable of both registers. A
  // second push or pop always comes with the first, as the checker asserts.
  for (genvar k = 0; k < 4; k++) begin : g_fill
    if (k == 0) begin : g_bottom
      assign fill_above[k] = (count > COUNT_W'(k)) || (push_first && (count == COUNT_W'(k)));
    end else begin : g_upper
      assign fill_above[k] = (count > COUNT_W'(k)) || (push_first && (count == COUNT_W'(k)))
                          || (push_second && (count == COUNT_W'(k - 1)));
    end
  end

  assign keep_first  = pop_second ? fill_above[2] : pop_first ? fill_above[1] : fill_above[0];
  assign keep_second = pop_second ? fill_above[3] : pop_first ? fill_above[2] : fill_above[1];
  assign load_first  = keep_first && (pop_first || (count == '0));
  assign load_second = keep_second && (pop_first || (count <= COUNT_W'(1)));

  always_ff @(posedge clk) begin
    if (load_first) begin
      first_q <= pop_second ? place[2] : pop_first ? place[1] : place[0];
    end
  end

  always_ff @(posedge clk) begin
    if (load_second) begin
      second_q <= pop_second ? place[3] : pop_first ? place[2] : place[1];
    end
  end

  assign out_first  = first_q;
  assign out_second = second_q;

endmodule
