+incdir+rtl/include
rtl/mem/om_mem_sva.sv
rtl/mem/om_mem_level_sva.sv
