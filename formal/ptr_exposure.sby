# ptr_exp_exposure with two accounts. An order op may take the first read
# cycle of every eight, and increases, releases, scrubs and host reads and
# writes take any read cycle. The host data is held while a host write is in
# the pipeline. Snapshot, restore and ECC errors are not run.
# The harness lemmas tie the SRAM and the pipeline registers to the checker,
# so that induction at depth 4 closes.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top ptr_exposure_formal -I . ptr_defs.vh ptr_ram.v ptr_secded_enc.v ptr_secded_dec.v ptr_exp_exposure.v ptr_formal_props.sv ptr_exposure_formal.sv
prep -top ptr_exposure_formal
flatten
memory_map
opt -fast

[files]
../rtl/ptr_defs.vh
../rtl/ptr_ram.v
../rtl/ptr_secded_enc.v
../rtl/ptr_secded_dec.v
../rtl/ptr_exp_exposure.v
../dv/sva/ptr_formal_props.sv
ptr_exposure_formal.sv
