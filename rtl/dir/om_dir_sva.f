+incdir+rtl/include
rtl/dir/om_dir_sva.sv
