rtl/tcpst/cro_tcpst.sv
