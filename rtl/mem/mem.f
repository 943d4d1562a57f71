rtl/mem/lhn_mem_wr.sv
rtl/mem/lhn_mem_rd.sv
rtl/mem/lhn_mem_if.sv
