# ptr_egress with two sessions. The harness admits slots as ptr_ingress does
# and gives each its outcome in c17. The stream counts and the cancel queue
# are proved unbounded, in two tasks because pdr solves them faster apart.
# The cancel task proves the harness lemmas with the property as one output.
# Commit order and the c24 and drain bounds are bounded proofs, because pdr
# did not converge on them in 15 minutes. Host access to the sequence tables
# is tied off and no ECC error is injected. The payload register files come
# from the simulation model in dv/macros, read with FORMAL defined so that it
# leaves out its random fill.

[tasks]
prove
cancel
order
timing
cover

[options]
prove: mode prove
cancel: mode prove
order: mode bmc
order: depth 48
timing: mode bmc
timing: depth 72
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cancel: abc orpos; pdr -l
order: abc bmc3
timing: abc bmc3
cover: smtbmc yices

[script]
read_slang --top ptr_egress_formal -D FORMAL -I . ptr_defs.vh ptr_fifo.v ptr_skid.v ptr_ram.v ptr_regfile.v fakeregfile_64x64.v ptr_secded_enc.v ptr_secded_dec.v ptr_seq_engine.v ptr_egress_seq.v ptr_egress_stream.v ptr_egress.v ptr_formal_props.sv ptr_egress_formal.sv
prep -top ptr_egress_formal
prove: chformal -assert -remove c:*commit_order* c:*first_beat_on_time* c:*backlog_drains* c:*cancel_queued* c:*lemma_cancel*
cancel: chformal -assert -remove c:* c:*cancel_queued* c:*lemma_cancel* %u %d
order: chformal -assert -remove c:* c:*commit_order* %d
timing: chformal -assert -remove c:* c:*first_beat_on_time* c:*backlog_drains* %u %d
flatten
memory_map
opt -full
techmap
opt -fast

[files]
../rtl/ptr_defs.vh
../rtl/ptr_fifo.v
../rtl/ptr_skid.v
../rtl/ptr_ram.v
../rtl/ptr_regfile.v
../dv/macros/fakeregfile_64x64.v
../rtl/ptr_secded_enc.v
../rtl/ptr_secded_dec.v
../rtl/ptr_seq_engine.v
../rtl/ptr_egress_seq.v
../rtl/ptr_egress_stream.v
../rtl/ptr_egress.v
../dv/sva/ptr_formal_props.sv
ptr_egress_formal.sv
