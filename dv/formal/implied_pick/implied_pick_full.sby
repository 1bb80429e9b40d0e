# ============================================================================
# implied_pick_full.sby : slot pick of the tops step, 64 slots
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top hsm_implied_pick_formal -G SLOTS=64 hsm_pkg.sv hsm_implied_pick.sv hsm_implied_pick_ref.sv hsm_implied_pick_formal.sv
prep -top hsm_implied_pick_formal

[files]
rtl/pkg/hsm_pkg.sv
rtl/lane/hsm_implied_pick.sv
rtl/lane/hsm_implied_pick_ref.sv
dv/formal/implied_pick/hsm_implied_pick_formal.sv
