[tasks]
groups_wider
members_wider

[options]
mode prove

[engines]
abc pdr

[script]
groups_wider: read_slang -DFORMAL --unroll-limit 200000 -I include -G GROUP_BITS=3 -G SLOT_BITS=3 -f ecmp.f --top om_ecmp_formal
members_wider: read_slang -DFORMAL --unroll-limit 200000 -I include -G GROUP_BITS=2 -G SLOT_BITS=4 -f ecmp.f --top om_ecmp_formal
prep -top om_ecmp_formal
setundef -undriven -anyseq

[files]
include/om_defs.vh rtl/include/om_defs.vh
include/om_regs.vh rtl/include/om_regs.vh
include/om_secded.vh rtl/common/om_secded.vh
om_fifo.v rtl/common/om_fifo.v
om_secded_enc72.v rtl/common/om_secded_enc72.v
om_secded_dec72.v rtl/common/om_secded_dec72.v
om_dir_scrub.v rtl/dir/om_dir_scrub.v
om_mem_syndrome.v rtl/mem/om_mem_syndrome.v
om_ecmp_table.v rtl/ecmp/om_ecmp_table.v
om_ecmp.v rtl/ecmp/om_ecmp.v
om_ecmp_formal.sv formal/om_ecmp_formal.sv

[file ecmp.f]
om_fifo.v
om_secded_enc72.v
om_secded_dec72.v
om_dir_scrub.v
om_mem_syndrome.v
om_ecmp_table.v
om_ecmp.v
om_ecmp_formal.sv
