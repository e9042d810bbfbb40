rtl/top/cro_axi_flat.sv
dv/tb/tb_cro_mem.sv
