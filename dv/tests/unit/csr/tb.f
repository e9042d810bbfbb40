dv/tb/tb_cro_csr.sv
