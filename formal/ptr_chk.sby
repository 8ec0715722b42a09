# ptr_chk with four sessions and free table answers, kill state and host
# requests, one at a time. Slots start in write cycles at least eight cycles
# apart.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top ptr_chk_formal -I . ptr_defs.vh ptr_ram.v ptr_secded_enc.v ptr_secded_dec.v ptr_mul32.v ptr_chk_throttle.v ptr_chk.v ptr_formal_props.sv ptr_chk_formal.sv
prep -top ptr_chk_formal
flatten
memory_map
opt -full
techmap
opt -fast

[files]
../rtl/ptr_defs.vh
../rtl/ptr_ram.v
../rtl/ptr_secded_enc.v
../rtl/ptr_secded_dec.v
../rtl/ptr_mul32.v
../rtl/ptr_chk_throttle.v
../rtl/ptr_chk.v
../dv/sva/ptr_formal_props.sv
ptr_chk_formal.sv
