dv/sva/ptr_axis_checker.sv
dv/sva/ptr_apb_checker.sv
dv/sva/ptr_fifo_checker.sv
dv/sva/ptr_skid_checker.sv
dv/sva/ptr_io_checker.sv
dv/sva/ptr_ref_checker.sv
dv/sva/ptr_ref_repair_checker.sv
dv/sva/ptr_chk_checker.sv
dv/sva/ptr_throttle_checker.sv
dv/sva/ptr_exp_checker.sv
dv/sva/ptr_exp_fault_checker.sv
dv/sva/ptr_ord_checker.sv
dv/sva/ptr_fb_checker.sv
dv/sva/ptr_ctl_checker.sv
dv/sva/ptr_ecc_count_checker.sv
dv/sva/ptr_seq_checker.sv
dv/sva/ptr_seq_event_checker.sv
dv/sva/ptr_formal_props.sv
dv/sva/bind_prim.sv
dv/sva/bind_io.sv
dv/sva/bind_ref.sv
dv/sva/bind_chk.sv
dv/sva/bind_exp.sv
dv/sva/bind_ord.sv
dv/sva/bind_fb.sv
dv/sva/bind_ctl.sv
dv/sva/bind_seq.sv
