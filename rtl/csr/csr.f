rtl/csr/hsm_csr_counters.sv
rtl/csr/hsm_csr_tables.sv
rtl/csr/hsm_csr_mirror.sv
rtl/csr/hsm_csr.sv
