# ptr_ord_free with four slots. A commit takes a slot and a delete frees one
# in use, each at most every other cycle. pdr did not converge in ten
# minutes, so this is a bounded proof. No ECC error is injected.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 30

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top ptr_free_formal -I . ptr_defs.vh ptr_fifo.v ptr_ram.v ptr_secded_enc.v ptr_secded_dec.v ptr_ord_scrub.v ptr_ord_free.v ptr_formal_props.sv ptr_free_formal.sv
prep -top ptr_free_formal
flatten
memory_map
opt -fast

[files]
../rtl/ptr_defs.vh
../rtl/ptr_fifo.v
../rtl/ptr_ram.v
../rtl/ptr_secded_enc.v
../rtl/ptr_secded_dec.v
../rtl/ptr_ord_scrub.v
../rtl/ptr_ord_free.v
../dv/sva/ptr_formal_props.sv
ptr_free_formal.sv
