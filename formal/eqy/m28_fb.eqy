# Fill price load strobe
# control 9

# The strobe only drives the valid input of the fill multiplier, whose valid
# output nothing reads: the product is taken straight off the multiplier at
# the last beat. The multiplier is therefore read in, not as a black box,
# and the strobe and the valid pipeline behind it are left unmatched. The
# other submodules hold no changed line, so they are read as black boxes
# whose port nets are matched.
[gold]
read_slang --top ptr_fb -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gold gold/ptr_ram.v gold/ptr_secded_enc.v gold/ptr_secded_dec.v gold/ptr_fifo.v gold/ptr_mul32.v gold/ptr_framer.v gold/ptr_seq_engine.v gold/ptr_fb_seq.v gold/ptr_fb_faults.v gold/ptr_fb_release.v gold/ptr_fb.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec --blackboxed-module ptr_fifo --blackboxed-module ptr_fb_seq --blackboxed-module ptr_fb_faults --blackboxed-module ptr_fb_release
prep -top ptr_fb

[gate]
read_slang --top ptr_fb -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gate gate/ptr_ram.v gate/ptr_secded_enc.v gate/ptr_secded_dec.v gate/ptr_fifo.v gate/ptr_mul32.v gate/ptr_framer.v gate/ptr_seq_engine.v gate/ptr_fb_seq.v gate/ptr_fb_faults.v gate/ptr_fb_release.v gate/ptr_fb.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec --blackboxed-module ptr_fifo --blackboxed-module ptr_fb_seq --blackboxed-module ptr_fb_faults --blackboxed-module ptr_fb_release
prep -top ptr_fb

# Leave the strobe and the multiplier's valid bits unmatched
[match ptr_fb]
gold-nomatch price_loaded_reg
gold-nomatch fill_product_valid
gold-nomatch u_fill_multiplier.in_valid
gold-nomatch u_fill_multiplier.valid_reg
gold-nomatch u_fill_multiplier.out_valid

# Prove each net whole rather than bit by bit
[collect ptr_fb]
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
