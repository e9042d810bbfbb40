rtl/tcpst/cro_tcpst_pkg.sv
rtl/tcpst/cro_tcpst_seq.sv
rtl/tcpst/cro_tcpst.sv
