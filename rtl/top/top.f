rtl/top/cro_axi_flat.sv
rtl/top/cro_tre_stat.sv
rtl/top/cro_tre.sv
