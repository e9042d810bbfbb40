dv/tb/tb_cro_tcpst.sv
