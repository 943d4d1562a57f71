rtl/mem/lhn_mem_if_chk.sv
