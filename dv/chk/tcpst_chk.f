dv/chk/cro_tcpst_chk.sv
