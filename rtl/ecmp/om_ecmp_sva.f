+incdir+rtl/include
rtl/ecmp/om_ecmp_table_sva.sv
rtl/ecmp/om_ecmp_sva.sv
