# Host index range check width
# control 16

# The RAM and the SECDED coders hold no changed line, so they are read as
# black boxes whose port nets are matched.
[gold]
read_slang --top ptr_ingress_seq -G NUM_SESSIONS=2 -I gold gold/ptr_ram.v gold/ptr_secded_enc.v gold/ptr_secded_dec.v gold/ptr_seq_engine.v gold/ptr_ingress_seq.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec
prep -top ptr_ingress_seq

[gate]
read_slang --top ptr_ingress_seq -G NUM_SESSIONS=2 -I gate gate/ptr_ram.v gate/ptr_secded_enc.v gate/ptr_secded_dec.v gate/ptr_seq_engine.v gate/ptr_ingress_seq.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec
prep -top ptr_ingress_seq

# Prove each net whole rather than bit by bit
[collect ptr_ingress_seq]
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
