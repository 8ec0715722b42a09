+incdir+rtl
rtl/ptr_secded_enc.v
rtl/ptr_secded_dec.v
rtl/ptr_ram.v
rtl/ptr_ram_ways.v
rtl/ptr_regfile.v
rtl/ptr_fifo.v
rtl/ptr_skid.v
rtl/ptr_mul32.v
rtl/ptr_framer.v
rtl/ptr_seq_engine.v
rtl/ptr_ingress_seq.v
rtl/ptr_ingress.v
rtl/ptr_ref_table.v
rtl/ptr_ref.v
rtl/ptr_chk_throttle.v
rtl/ptr_chk.v
rtl/ptr_exp_exposure.v
rtl/ptr_exp_position_keys.v
rtl/ptr_exp_position.v
rtl/ptr_exp.v
rtl/ptr_ord_hash.v
rtl/ptr_ord_keys.v
rtl/ptr_ord_record.v
rtl/ptr_ord_key_write.v
rtl/ptr_ord_check.v
rtl/ptr_ord_update.v
rtl/ptr_ord_free.v
rtl/ptr_ord_scrub.v
rtl/ptr_ord_age.v
rtl/ptr_ord_faults.v
rtl/ptr_ord_report.v
rtl/ptr_ord_pipe.v
rtl/ptr_ord_track.v
rtl/ptr_ord_host.v
rtl/ptr_ord_walk.v
rtl/ptr_ord_key_errors.v
rtl/ptr_ord.v
rtl/ptr_fb_seq.v
rtl/ptr_fb_faults.v
rtl/ptr_fb_release.v
rtl/ptr_fb.v
rtl/ptr_egress_seq.v
rtl/ptr_egress_stream.v
rtl/ptr_egress.v
rtl/ptr_ctl_kill.v
rtl/ptr_ctl_mc.v
rtl/ptr_ctl_errlog.v
rtl/ptr_ctl.v
rtl/ptr_top.v
