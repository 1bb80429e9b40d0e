// ============================================================================
// hsm_uncross_pkg.sv : uncross states and widths
// ============================================================================

package hsm_uncross_pkg;

  import hsm_pkg::*;

  localparam int CUM_W = 41;
  localparam int REF_W = 34;
  localparam int SUM_W = TOTAL_W + 1;
  localparam int REF_LOW_W = REF_W / 2;
  localparam int REF_HIGH_W = REF_W - REF_LOW_W;

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [4:0] {
    S_IDLE,
    S_ROW_OFFER,
    S_ROW_BID,
    S_START,
    S_SEARCH,
    S_PRICE,
    S_REPORT,
    S_NEXT,
    S_LEVEL,
    S_RECORD,
    S_FILL,
    S_ACT,
    S_EMPTY,
    S_MOVE_TAIL,
    S_MOVE_NEXT,
    S_END,
    S_DONE
  } state_e;

  // What happens to a head whose shown part a fill used up
  typedef enum logic [1:0] {
    A_REMOVE,
    A_EMPTY,
    A_ALONE,
    A_MOVE
  } action_e;

  function automatic action_e action_of(logic is_whole, logic is_tail);
    if (is_whole) begin
      return is_tail ? A_EMPTY : A_REMOVE;
    end
    return is_tail ? A_ALONE : A_MOVE;
  endfunction

  localparam int BID = 0;
  localparam int OFFER = 1;

endpackage
