// ============================================================================
// hsm_implied_if.sv : engine access to the implied unit
// ============================================================================

interface hsm_implied_if;

  import hsm_pkg::*;
  import hsm_lane_pkg::*;

  // Instruments that hold a relation slot, one bit a local instrument
  logic        [ MAX_LANE_INSTR-1:0] related;

  // Phase of an instrument: OPEN at the end of its uncross, and as given by
  // CMD_PHASE
  logic                              phase_write;
  logic        [  LOCAL_INSTR_W-1:0] phase_instr;
  logic                              phase_open;

  // Crossing lookup of the command engine: the best implied price opposite
  // look_side over the active relations of look_instr, as a level of its band
  logic        [  LOCAL_INSTR_W-1:0] look_instr;
  logic                              look_side;
  logic                              look_valid;
  logic        [        LEVEL_W-1:0] look_level;

  // Sweep candidate for the aggressor, with its two sources in the order of
  // their fill events; equal prices of two relations go to the spread with
  // the lower instrument number. The candidate follows cand_instr a cycle
  // later and cand_side at once.
  logic        [  LOCAL_INSTR_W-1:0] cand_instr;
  logic                              cand_side;
  logic                              cand_valid;
  logic        [        LEVEL_W-1:0] cand_level;
  implied_source_t                   cand_source     [2];

  // Implied tops are due: a source or the activity of a relation changed
  // since the last tops step. settled is high once every book change and
  // phase write seen on the ports has reached the marks and candidates.
  logic                              dirty;
  logic                              settled;

  // Tops step. The command engine hands over the level read port, the best
  // price lookup and its event output with tops_start and keeps them with
  // tops_owns until tops_done, a cycle with no fetch. fetch_instr drives the
  // best price lookup in every owned cycle; fetch_read reads a level. A step
  // that needs no fetch (tops_fetch low) starts without tops_owns and runs
  // beside the next command, which must not write the book while tops_hold
  // is high, nor in the next cycle while tops_hold_next is high. go allows
  // the events and the done cycle. tops_owed keeps the unit from reporting
  // quiet while events wait behind a step. quick_arm asks for a quick step
  // over the relations of quick_instr in the cycle of the last book write
  // of a message that changed only that book, and holds the next command
  // like a step beside it.
  logic                              go;
  logic                              tops_start;
  logic                              tops_owns;
  logic                              tops_done;
  logic                              tops_fetch;
  logic                              tops_hold;
  logic                              tops_hold_next;
  logic                              tops_owed;
  logic                              quick_arm;
  logic        [  LOCAL_INSTR_W-1:0] quick_instr;
  logic                              tops_emit;
  event_t                            tops_evt;
  logic                              fetch_read;
  logic        [  LOCAL_INSTR_W-1:0] fetch_instr;
  logic                              fetch_side;
  logic        [        LEVEL_W-1:0] fetch_level;

  modport implied(
      output related,
      input phase_write,
      input phase_instr,
      input phase_open,
      input look_instr,
      input look_side,
      output look_valid,
      output look_level,
      input cand_instr,
      input cand_side,
      output cand_valid,
      output cand_level,
      output cand_source,
      output dirty,
      output settled,
      input go,
      input tops_start,
      input tops_owns,
      output tops_done,
      output tops_fetch,
      output tops_hold,
      output tops_hold_next,
      input tops_owed,
      input quick_arm,
      input quick_instr,
      output tops_emit,
      output tops_evt,
      output fetch_read,
      output fetch_instr,
      output fetch_side,
      output fetch_level
  );

  modport matcher(
      input related,
      output phase_write,
      output phase_instr,
      output phase_open,
      output look_instr,
      output look_side,
      input look_valid,
      input look_level,
      input dirty,
      input settled,
      output go,
      output tops_start,
      output tops_owns,
      input tops_done,
      input tops_fetch,
      input tops_hold,
      input tops_hold_next,
      output tops_owed,
      output quick_arm,
      output quick_instr,
      input tops_emit,
      input tops_evt,
      input fetch_read,
      input fetch_instr,
      input fetch_side,
      input fetch_level
  );

  modport sweep(
      input look_instr,
      output cand_instr,
      output cand_side,
      input cand_valid,
      input cand_level,
      input cand_source
  );

endinterface
