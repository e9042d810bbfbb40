dv/chk/cro_csr_chk.sv
