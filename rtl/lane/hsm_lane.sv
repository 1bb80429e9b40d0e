// ============================================================================
// hsm_lane.sv : one matching lane with its order book
// ============================================================================

module hsm_lane
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE             = 0,
    parameter int LANE_INSTRUMENTS = 256,
    parameter int LANE_SLOTS       = 32768
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
           hsm_lane_cmd_if.lane                            cmd,
           hsm_event_if.source                             events,
    output logic                [$clog2(LANE_SLOTS+1)-1:0] resting
);

  localparam int IN_DEPTH = 4;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // The engine goes on only while five output entries are free, enough for
  // every event it can push before its next check.
  localparam int OUT_RESERVE = 5;

  // ==========================================================================
  // Command FIFO
  // ==========================================================================

  logic      in_valid;
  logic      in_ready;
  lane_cmd_t in_cmd;
  logic      fifo_ready;
  logic      running;

  // No command is taken while in reset or in the cycle it ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (!running) begin
      running <= 1'b1;
    end
  end

  assign cmd.ready = fifo_ready && running;

  // The fill level of the command FIFO is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  hsm_fifo_flop #(
      .WIDTH(LANE_CMD_W),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd.valid && running),
      .in_ready (fifo_ready),
      .in_data  (cmd.cmd),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data (in_cmd),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Book and engine
  // ==========================================================================

  hsm_store_if store ();
  hsm_ladder_if ladder ();
  hsm_implied_if implied ();

  logic                       out_push;
  event_t                     out_evt;
  logic                       out_ready;
  logic   [  OUT_COUNT_W-1:0] out_count;
  logic                       out_room;
  logic                       quiet;
  logic                       implied_quiet;
  logic                       forward_best;
  logic   [LOCAL_INSTR_W-1:0] forward_instr;
  logic                       forward_side;
  best_t                      forward_value;

  // The room flag is a flop formed from the next fill level, so go reaches
  // the engines straight from a register
  logic   [  OUT_COUNT_W-1:0] out_count_next;
  logic                       out_room_next;

  assign out_count_next = out_count + OUT_COUNT_W'(out_push) -
      OUT_COUNT_W'(events.valid && events.ready);
  assign out_room_next = out_count_next <= OUT_COUNT_W'(OUT_DEPTH - OUT_RESERVE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_room <= 1'b1;
    end else if (out_room != out_room_next) begin
      out_room <= out_room_next;
    end
  end

  hsm_order_store #(
      .LANE_SLOTS(LANE_SLOTS)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .port     (store),
      .occupancy(resting)
  );

  hsm_price_ladder #(
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS)
  ) u_ladder (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (ladder),
      .cfg_write     (cmd.cfg_write),
      .cfg_local     (cmd.cfg_local),
      .cfg_instrument(cmd.cfg_instrument),
      .cfg_base      (cmd.cfg_base),
      .forward_best  (forward_best),
      .forward_instr (forward_instr),
      .forward_side  (forward_side),
      .forward_value (forward_value)
  );

  // The implied unit watches the ladder port behind the book mux, so it sees
  // the writes and reads of every engine and of the trailing stage
  hsm_implied #(
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS)
  ) u_implied (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_relation(cmd.cfg_relation),
      .cfg_rel     (cmd.cfg_rel),
      .port        (implied),
      .book        (ladder),
      .quiet       (implied_quiet)
  );

  hsm_matcher #(
      .LANE      (LANE),
      .LANE_SLOTS(LANE_SLOTS)
  ) u_matcher (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_cmd       (in_cmd),
      .out_push     (out_push),
      .out_evt      (out_evt),
      .out_room     (out_room),
      .store        (store),
      .ladder       (ladder),
      .implied      (implied),
      .implied_cand (implied),
      .quiet        (quiet),
      .forward_best (forward_best),
      .forward_instr(forward_instr),
      .forward_side (forward_side),
      .forward_value(forward_value)
  );

  // ==========================================================================
  // Event FIFO
  // ==========================================================================

  hsm_fifo_flop #(
      .WIDTH(EVENT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_evt),
      .out_valid(events.valid),
      .out_ready(events.ready),
      .out_data (events.evt),
      .count    (out_count)
  );

endmodule
