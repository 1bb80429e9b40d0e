// ============================================================================
// hsm_csr_mirror.sv : mirror settings and their write rules
// ============================================================================

module hsm_csr_mirror
  import hsm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ctrl_write,
    input  logic                           idle_write,
    input  logic [         APB_DATA_W-1:0] wdata,
    input  logic [         APB_DATA_W-1:0] write_mask,
    input  logic                           run,
    input  logic                           stopped,
    input  logic                           started,
    input  logic                           in_flight,
    output logic [                    1:0] mode_q,
    output logic                           quiet_q,
    output logic [MIR_INTERVAL_LOG2_W-1:0] interval_q,
    output logic [         MIR_IDLE_W-1:0] idle_q,
    output logic                           detach_q,
    output logic                           failover_q,
    output logic [         APB_DATA_W-1:0] ctrl_value,
    output logic                           refused
);

  // ==========================================================================
  // Fields and limits
  // ==========================================================================

  localparam int MODE_LSB = 0;
  localparam int QUIET_BIT = 4;
  localparam int INTERVAL_LSB = 8;
  localparam logic [1:0] MODE_RESERVED = 2'd3;
  localparam logic [MIR_INTERVAL_LOG2_W-1:0] INTERVAL_RESET = 5'd8;
  localparam logic [MIR_INTERVAL_LOG2_W-1:0] INTERVAL_MIN = 5'd2;
  localparam logic [MIR_INTERVAL_LOG2_W-1:0] INTERVAL_MAX = 5'd16;
  localparam logic [MIR_IDLE_W-1:0] IDLE_RESET = 16'd64;
  localparam logic [MIR_IDLE_W-1:0] IDLE_MIN = 16'd3;

  logic [         APB_DATA_W-1:0] ctrl_merged;
  logic [                    1:0] mode_new;
  logic                           quiet_new;
  logic [MIR_INTERVAL_LOG2_W-1:0] interval_new;
  logic [         MIR_IDLE_W-1:0] idle_new;
  logic                           detach_case;
  logic                           failover_case;
  logic                           detach_take;
  logic                           failover_take;
  logic                           setting_take;
  logic                           ctrl_take;
  logic                           idle_take;

  // ==========================================================================
  // Written value
  // ==========================================================================

  assign ctrl_value = APB_DATA_W'({interval_q, 3'd0, quiet_q, 2'd0, mode_q});
  assign ctrl_merged = (ctrl_value & ~write_mask) | (wdata & write_mask);

  assign mode_new = ctrl_merged[MODE_LSB+:2];
  assign quiet_new = ctrl_merged[QUIET_BIT];
  assign interval_new = ctrl_merged[INTERVAL_LSB+:MIR_INTERVAL_LOG2_W];
  assign idle_new = (idle_q & ~write_mask[MIR_IDLE_W-1:0]) |
      (wdata[MIR_IDLE_W-1:0] & write_mask[MIR_IDLE_W-1:0]);

  // ==========================================================================
  // Write rules
  // ==========================================================================

  // Detach is taken at any time. Failover waits only for RUN low and an
  // empty in-flight register, not for STATUS.IDLE, because the held beats
  // of a QUIET standby drain only after it. Every other change needs a
  // stopped engine, and leaving OFF needs an engine that has not started.
  assign detach_case = (mode_q == MIR_PRIMARY) && (mode_new == MIR_OFF);
  assign failover_case = (mode_q == MIR_STANDBY) &&
      ((mode_new == MIR_PRIMARY) || (mode_new == MIR_OFF));

  assign detach_take = ctrl_write && detach_case;
  assign failover_take = ctrl_write && failover_case && !run && !in_flight;
  assign setting_take = ctrl_write && !detach_case && !failover_case && stopped &&
      (mode_new != MODE_RESERVED) &&
      (interval_new >= INTERVAL_MIN) && (interval_new <= INTERVAL_MAX) &&
      ((mode_new == mode_q) || ((mode_q == MIR_OFF) && !started));
  assign ctrl_take = detach_take || failover_take || setting_take;

  assign idle_take = idle_write && stopped && (idle_new >= IDLE_MIN);

  assign refused = (ctrl_write && !ctrl_take) || (idle_write && !idle_take);

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Detach changes only MODE, failover clears QUIET as well
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q     <= MIR_OFF;
      quiet_q    <= 1'b0;
      interval_q <= INTERVAL_RESET;
    end else if (ctrl_take) begin
      mode_q     <= mode_new;
      quiet_q    <= setting_take ? quiet_new : (quiet_q && !failover_take);
      interval_q <= setting_take ? interval_new : interval_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= IDLE_RESET;
    end else if (idle_take) begin
      idle_q <= idle_new;
    end
  end

  // Pulses, high in the first cycle that shows the new mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detach_q   <= 1'b0;
      failover_q <= 1'b0;
    end else if (ctrl_write || detach_q || failover_q) begin
      detach_q   <= detach_take;
      failover_q <= failover_take;
    end
  end

endmodule
