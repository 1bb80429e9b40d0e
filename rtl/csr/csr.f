rtl/csr/hsm_csr.sv
