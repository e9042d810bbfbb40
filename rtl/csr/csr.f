rtl/csr/cro_csr_axil.sv
rtl/csr/cro_csr_regs.sv
rtl/csr/cro_csr_counters.sv
rtl/csr/cro_csr_events.sv
rtl/csr/cro_csr.sv
