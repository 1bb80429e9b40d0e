// ============================================================================
// hsm_fifo_flop.sv : show-ahead FIFO in flops
// ============================================================================

module hsm_fifo_flop #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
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

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem       [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             push;
  logic             pop;
  logic             drained;
  logic             read_step;

  assign in_ready  = count < COUNT_W'(DEPTH);
  assign out_valid = count != '0;
  assign out_data  = mem[read_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // Head stays on the last entry taken while the FIFO is empty, so the
  // output holds its value. The first push then steps past it.
  assign read_step = pop ? (count != COUNT_W'(1)) || push : push && drained;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr] <= in_data;
    end
  end

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      drained   <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (read_step) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (push || pop) begin
        drained <= !push && (count == COUNT_W'(1));
      end
      if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
    end
  end

endmodule
