# Fault merge grant default
# control 4

# The RAMs and the SECDED coders hold no changed line, so they are read as
# black boxes whose port nets are matched. The fault FIFOs stay in, because
# the proof rests on a FIFO ignoring m_ready while it holds nothing.
[gold]
read_slang --top ptr_ref -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gold gold/ptr_ram.v gold/ptr_secded_enc.v gold/ptr_secded_dec.v gold/ptr_fifo.v gold/ptr_ref_table.v gold/ptr_ref.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec
prep -top ptr_ref

[gate]
read_slang --top ptr_ref -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gate gate/ptr_ram.v gate/ptr_secded_enc.v gate/ptr_secded_dec.v gate/ptr_fifo.v gate/ptr_ref_table.v gate/ptr_ref.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec
prep -top ptr_ref

# Leave the grant and every name of it at the FIFOs unmatched, so that the
# partitions of the FIFO pops see the valid flags that gate it.
[match ptr_ref]
gold-nomatch source_grant
gold-nomatch u_*.lookup_fault_ready
gold-nomatch u_*.check_fault_ready
gold-nomatch u_*.u_lookup_faults.m_ready
gold-nomatch u_*.u_check_faults.m_ready

# Prove each net whole rather than bit by bit
[collect ptr_ref]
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
