# Position pipeline stage 5 valid reset
# control 6

# NUM_INSTRUMENTS = 16 is the smallest table with a set index. The RAMs and
# the SECDED coders hold no changed line, so they are read as black boxes
# whose port nets are matched. ptr_exp_position_eqy registers the outputs of
# the table, which keeps init_done from being matched by its port name.
[gold]
read_slang --top ptr_exp_position_eqy -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=16 -I gold gold/ptr_ram.v gold/ptr_ram_ways.v gold/ptr_secded_enc.v gold/ptr_secded_dec.v gold/ptr_exp_position_keys.v gold/ptr_exp_position.v ptr_exp_position_eqy.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_ram_ways --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec
prep -top ptr_exp_position_eqy

[gate]
read_slang --top ptr_exp_position_eqy -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=16 -I gate gate/ptr_ram.v gate/ptr_ram_ways.v gate/ptr_secded_enc.v gate/ptr_secded_dec.v gate/ptr_exp_position_keys.v gate/ptr_exp_position.v ptr_exp_position_eqy.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_ram_ways --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec
prep -top ptr_exp_position_eqy

# Leave the stage 5 valid unmatched together with the init flag and the
# stage 1 valid, which are low in every cycle where the two stage 5 valids
# can differ.
[match ptr_exp_position_eqy]
gold-nomatch u_position.s5_valid_reg
gold-nomatch u_position.s1_valid_reg
gold-nomatch u_position.init_done_reg
gold-nomatch u_position.init_done
gold-nomatch position_init_done

# Prove each net whole rather than bit by bit
[collect ptr_exp_position_eqy]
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
