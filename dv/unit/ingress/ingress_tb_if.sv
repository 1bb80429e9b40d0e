// ============================================================================
// ingress_tb_if.sv : clock, reset, time of day and status of the bench
// ============================================================================

interface ingress_tb_if;

  logic        clk;
  logic        rst_n;
  logic [63:0] tod;
  logic        kill_ack;
  logic        idle;

endinterface
