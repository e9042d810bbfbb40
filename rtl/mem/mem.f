rtl/mem/cro_mem_arb.sv
rtl/mem/cro_mem_tag_table.sv
rtl/mem/cro_mem_rd_engine.sv
rtl/mem/cro_mem_pwt.sv
rtl/mem/cro_mem_coalesce.sv
rtl/mem/cro_mem_wr_engine.sv
rtl/mem/cro_mem_rsp.sv
rtl/mem/cro_mem.sv
