+incdir+rtl/include
-f rtl/common/om_common.f
rtl/upd/om_upd_check.v
rtl/upd/om_upd_track.v
rtl/upd/om_upd_stage.v
rtl/upd/om_upd_chan.v
rtl/upd/om_upd_flip.v
rtl/upd/om_upd_fetch.v
rtl/upd/om_upd_acl.v
rtl/upd/om_upd_dec.v
rtl/upd/om_upd_seq.v
rtl/upd/om_upd_cpl.v
rtl/upd/om_upd_ctl.v
rtl/upd/om_upd.v
