// ============================================================================
// hsm_hold_chk.sv : bus data holds while its valid is low
// ============================================================================

module hsm_hold_chk #(
    parameter int WIDTH   = 32,
    parameter int LATENCY = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic [WIDTH-1:0] data
);

  // Valid of the data, LATENCY cycles behind the request
  logic [LATENCY:0] valid_line;
  logic             data_valid;
  logic             seen;

  assign valid_line[0] = valid;
  assign data_valid    = valid_line[LATENCY];

  for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_line[stage] <= 1'b0;
      end else if (valid_line[stage] != valid_line[stage-1]) begin
        valid_line[stage] <= valid_line[stage-1];
      end
    end
  end

  // First transfer since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (data_valid && !seen) begin
      seen <= 1'b1;
    end
  end

  // X to X counts as held, so case equality
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seen && !data_valid |-> data === $past(data))
  else $error("%m: bus data changes while its valid is low");

endmodule
