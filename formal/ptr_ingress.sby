# ptr_ingress with four sessions and free stream, backlog, buffer and
# session inputs. Stalled beats hold tlast and tkeep but tdata is left free.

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
read_slang --top ptr_ingress_formal -I . ptr_defs.vh ptr_ram.v ptr_secded_enc.v ptr_secded_dec.v ptr_framer.v ptr_seq_engine.v ptr_ingress_seq.v ptr_ingress.v ptr_formal_props.sv ptr_ingress_formal.sv
prep -top ptr_ingress_formal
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
../rtl/ptr_framer.v
../rtl/ptr_seq_engine.v
../rtl/ptr_ingress_seq.v
../rtl/ptr_ingress.v
../dv/sva/ptr_formal_props.sv
ptr_ingress_formal.sv
