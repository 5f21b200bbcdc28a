[tasks]
ports
commits
decode

[options]
mode bmc
ports: depth 23
decode: depth 23
commits: depth 19

[engines]
smtbmc bitwuzla

[script]
ports: read_slang -DFORMAL -I include -f upd.f om_upd_formal.sv --top om_upd_formal
commits: read_slang -DFORMAL -DOM_UPD_PIPE -DOM_UPD_PIPE_COMMITS -I include -f upd.f om_upd_formal.sv --top om_upd_formal
decode: read_slang -DFORMAL -DOM_UPD_PIPE -DOM_UPD_PIPE_DECODE -I include -f upd.f om_upd_formal.sv --top om_upd_formal
prep -top om_upd_formal

[files]
include/om_defs.vh rtl/include/om_defs.vh
include/om_cmd.vh rtl/include/om_cmd.vh
include/om_acl_defs.vh rtl/include/om_acl_defs.vh
include/om_ram_macros.vh rtl/common/om_ram_macros.vh
om_upd.v rtl/upd/om_upd.v
om_upd_fetch.v rtl/upd/om_upd_fetch.v
om_upd_acl.v rtl/upd/om_upd_acl.v
om_upd_dec.v rtl/upd/om_upd_dec.v
om_upd_check.v rtl/upd/om_upd_check.v
om_upd_track.v rtl/upd/om_upd_track.v
om_upd_stage.v rtl/upd/om_upd_stage.v
om_upd_chan.v rtl/upd/om_upd_chan.v
om_upd_flip.v rtl/upd/om_upd_flip.v
om_upd_seq.v rtl/upd/om_upd_seq.v
om_upd_cpl.v rtl/upd/om_upd_cpl.v
om_upd_ctl.v rtl/upd/om_upd_ctl.v
om_fifo.v rtl/common/om_fifo.v
om_fifo_ram.v rtl/common/om_fifo_ram.v
om_ram_dp.v rtl/common/om_ram_dp.v
om_ram_dp_bank.v rtl/common/om_ram_dp_bank.v
om_upd_formal.sv formal/om_upd_formal.sv

[file upd.f]
om_fifo.v
om_fifo_ram.v
om_ram_dp.v
om_ram_dp_bank.v
om_upd_check.v
om_upd_track.v
om_upd_stage.v
om_upd_chan.v
om_upd_flip.v
om_upd_fetch.v
om_upd_acl.v
om_upd_dec.v
om_upd_seq.v
om_upd_cpl.v
om_upd_ctl.v
om_upd.v
