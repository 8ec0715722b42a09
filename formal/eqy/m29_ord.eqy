# Order slot tracker age reset
# control 23

# NUM_ORDERS = 16 is the smallest table that elaborates, and its order data
# RAM is then built from fakeram7_64x21 macros. The submodules of ptr_ord
# other than the trackers hold no changed line, so they are read as black
# boxes: every net at their ports is matched, which compares their inputs and
# shares their outputs. memory_map turns the tracker arrays into flops,
# because eqy matches a memory as a whole and the age array must stay
# unmatched.
[gold]
read_slang --top ptr_ord -G NUM_ORDERS=16 -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gold gold/ptr_secded_enc.v gold/ptr_secded_dec.v gold/ptr_ram.v gold/ptr_fifo.v gold/ptr_ord_hash.v gold/ptr_ord_keys.v gold/ptr_ord_record.v gold/ptr_ord_key_write.v gold/ptr_ord_check.v gold/ptr_ord_update.v gold/ptr_ord_scrub.v gold/ptr_ord_free.v gold/ptr_ord_age.v gold/ptr_ord_faults.v gold/ptr_ord_report.v gold/ptr_ord_pipe.v gold/ptr_ord_track.v gold/ptr_ord_host.v gold/ptr_ord_walk.v gold/ptr_ord_key_errors.v gold/ptr_ord.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module ptr_ord_pipe --blackboxed-module ptr_ord_keys --blackboxed-module ptr_ord_record --blackboxed-module ptr_ord_key_write --blackboxed-module ptr_ord_free --blackboxed-module ptr_ord_age --blackboxed-module ptr_ord_faults --blackboxed-module ptr_ord_hash --blackboxed-module ptr_ord_host --blackboxed-module ptr_ord_walk --blackboxed-module ptr_ord_key_errors
prep -top ptr_ord
memory_map

[gate]
read_slang --top ptr_ord -G NUM_ORDERS=16 -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gate gate/ptr_secded_enc.v gate/ptr_secded_dec.v gate/ptr_ram.v gate/ptr_fifo.v gate/ptr_ord_hash.v gate/ptr_ord_keys.v gate/ptr_ord_record.v gate/ptr_ord_key_write.v gate/ptr_ord_check.v gate/ptr_ord_update.v gate/ptr_ord_scrub.v gate/ptr_ord_free.v gate/ptr_ord_age.v gate/ptr_ord_faults.v gate/ptr_ord_report.v gate/ptr_ord_pipe.v gate/ptr_ord_track.v gate/ptr_ord_host.v gate/ptr_ord_walk.v gate/ptr_ord_key_errors.v gate/ptr_ord.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module ptr_ord_pipe --blackboxed-module ptr_ord_keys --blackboxed-module ptr_ord_record --blackboxed-module ptr_ord_key_write --blackboxed-module ptr_ord_free --blackboxed-module ptr_ord_age --blackboxed-module ptr_ord_faults --blackboxed-module ptr_ord_hash --blackboxed-module ptr_ord_host --blackboxed-module ptr_ord_walk --blackboxed-module ptr_ord_key_errors
prep -top ptr_ord
memory_map

# Leave the tracker state unmatched so that one partition holds the age
# together with the active flag that guards every read of it.
[match ptr_ord]
gold-nomatch u_track.track_age_reg*
gold-nomatch u_track.track_active_reg

# Prove each net whole rather than bit by bit
[collect ptr_ord]
join *

# Try SAT induction, then SMT induction, then PDR
[strategy sat]
use sat
depth 2
timeout 5

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
