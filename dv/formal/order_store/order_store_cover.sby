# ============================================================================
# order_store_cover.sby : traces of the two frees of an implied fill
# ============================================================================

[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top hsm_order_store_formal -G SLOTS=8 hsm_pkg.sv hsm_lane_pkg.sv hsm_store_if.sv hsm_ram_sp.sv hsm_lane_bank.sv hsm_free_queue.sv hsm_order_store.sv hsm_order_store_formal.sv
prep -top hsm_order_store_formal
# Split words into bits so that the bits no cover reads are removed
memory_map
opt -fast
splitcells
splitnets
opt_clean

[files]
rtl/pkg/hsm_pkg.sv
rtl/lane/hsm_lane_pkg.sv
rtl/lane/hsm_store_if.sv
rtl/lib/hsm_ram_sp.sv
rtl/lane/hsm_lane_bank.sv
rtl/lane/hsm_free_queue.sv
rtl/lane/hsm_order_store.sv
dv/formal/order_store/hsm_order_store_formal.sv
