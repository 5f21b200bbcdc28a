[tasks]
sim_geometry
pnr_geometry

[options]
mode prove

[engines]
abc pdr

[script]
sim_geometry: read_slang -DFORMAL -I include -G TILE_BITS=4 -G WORD_BITS=8 om_mem_sched.v om_mem_sched_formal.sv --top om_mem_sched_formal
pnr_geometry: read_slang -DFORMAL -I include -G TILE_BITS=1 -G WORD_BITS=8 om_mem_sched.v om_mem_sched_formal.sv --top om_mem_sched_formal
prep -top om_mem_sched_formal

[files]
include/om_defs.vh rtl/include/om_defs.vh
om_mem_sched.v rtl/mem/om_mem_sched.v
om_mem_sched_formal.sv formal/om_mem_sched_formal.sv
