rtl/csr/hsm_csr_chk.sv
rtl/csr/hsm_csr_bind.sv
