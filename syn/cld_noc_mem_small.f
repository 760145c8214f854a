-f rtl/cld_noc_mem.f
syn/cld_noc_mem_small.sv
