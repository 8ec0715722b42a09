+incdir+rtl
rtl/ptr_secded_enc.v
rtl/ptr_secded_dec.v
rtl/ptr_ram.v
rtl/ptr_fifo.v
rtl/ptr_skid.v
rtl/ptr_mul32.v
rtl/ptr_framer.v
rtl/ptr_ingress.v
rtl/ptr_ref.v
rtl/ptr_chk.v
rtl/ptr_exp.v
rtl/ptr_ord.v
rtl/ptr_fb.v
rtl/ptr_egress.v
rtl/ptr_ctl.v
rtl/ptr_top.v
