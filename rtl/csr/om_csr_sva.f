+incdir+rtl/include
rtl/csr/om_csr_sva.sv
