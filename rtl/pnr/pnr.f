// Layout wrappers with flat ports, after the design
-f rtl/hsm.f
rtl/pnr/hsm_pnr_journal.sv
rtl/pnr/hsm_pnr_sequencer.sv
rtl/pnr/hsm_pnr_ingress.sv
rtl/pnr/hsm_pnr_csr.sv
rtl/pnr/hsm_pnr_router.sv
rtl/pnr/hsm_pnr_merger.sv
rtl/pnr/hsm_pnr_order_store.sv
rtl/pnr/hsm_pnr_price_ladder.sv
rtl/pnr/hsm_pnr_cancel.sv
rtl/pnr/hsm_pnr_sweep.sv
rtl/pnr/hsm_pnr_uncross.sv
rtl/pnr/hsm_pnr_matcher.sv
rtl/pnr/hsm_pnr_implied.sv
rtl/pnr/hsm_pnr_mirror.sv
rtl/pnr/hsm_pnr_mirror_digest.sv
