# Host slot in the order pipeline

# NUM_ORDERS = 2 keeps the order data RAM in flops. The pipeline only copies
# the expected slot and compares it for equality, so a one-bit slot loses no
# case. Induction closes at depth 2 with the state lemmas of the harness.
# ptr_ord has 16 orders and its RAM macros as black boxes, because its
# grants do not depend on the data read.

[tasks]
prove pipe
cover pipe
issue

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
issue: mode prove
issue: depth 2

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
issue: smtbmc bitwuzla

[script]
pipe: read_slang --top ptr_host_slot_formal -I . ptr_defs.vh ptr_ram.v ptr_secded_enc.v ptr_secded_dec.v ptr_ord_check.v ptr_ord_update.v ptr_ord_report.v ptr_ord_pipe.v ptr_host_slot_formal.sv
pipe: prep -top ptr_host_slot_formal
issue: read_slang --top ptr_ord -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -G NUM_ORDERS=16 -I . ptr_defs.vh ptr_secded_enc.v ptr_secded_dec.v ptr_ram.v ptr_fifo.v ptr_ord_hash.v ptr_ord_keys.v ptr_ord_record.v ptr_ord_key_write.v ptr_ord_check.v ptr_ord_update.v ptr_ord_free.v ptr_ord_scrub.v ptr_ord_age.v ptr_ord_faults.v ptr_ord_report.v ptr_ord_pipe.v ptr_ord_track.v ptr_ord_host.v ptr_ord_walk.v ptr_ord_key_errors.v ptr_ord.v fakeram7_64x21.v fakeram7_256x32.v fakeram7_2048x39.v ptr_formal_props.sv ptr_host_issue_formal.sv --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39
issue: prep -top ptr_ord
issue: cutpoint -blackbox
flatten
memory_map
opt -fast

[files]
../rtl/ptr_defs.vh
../rtl/ptr_secded_enc.v
../rtl/ptr_secded_dec.v
../rtl/ptr_ram.v
../rtl/ptr_fifo.v
../rtl/ptr_ord_hash.v
../rtl/ptr_ord_keys.v
../rtl/ptr_ord_record.v
../rtl/ptr_ord_key_write.v
../rtl/ptr_ord_check.v
../rtl/ptr_ord_update.v
../rtl/ptr_ord_free.v
../rtl/ptr_ord_scrub.v
../rtl/ptr_ord_age.v
../rtl/ptr_ord_faults.v
../rtl/ptr_ord_report.v
../rtl/ptr_ord_pipe.v
../rtl/ptr_ord_track.v
../rtl/ptr_ord_host.v
../rtl/ptr_ord_walk.v
../rtl/ptr_ord_key_errors.v
../rtl/ptr_ord.v
../dv/macros/fakeram7_64x21.v
../dv/macros/fakeram7_256x32.v
../dv/macros/fakeram7_2048x39.v
../dv/sva/ptr_formal_props.sv
ptr_host_slot_formal.sv
ptr_host_issue_formal.sv
