# X2 valid update phase

# ptr_ord_pipe is equivalent only while read and write cycles alternate,
# which ptr_ord and ptr_ctl guarantee from reset on. ptr_ord_pipe_eqy drives
# read_cycle that way and passes every other port through. NUM_ORDERS = 8
# keeps the order data RAM in flops. No other row of dv/mutants.tsv lies in
# this scope, so the run has no control mutant.
[gold]
read_slang --top ptr_ord_pipe_eqy -G NUM_ORDERS=8 -G SESSION_W=1 -G INSTR_W=1 -I gold gold/ptr_ram.v gold/ptr_secded_enc.v gold/ptr_secded_dec.v gold/ptr_ord_check.v gold/ptr_ord_update.v gold/ptr_ord_report.v gold/ptr_ord_pipe.v ptr_ord_pipe_eqy.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec --blackboxed-module ptr_ord_check --blackboxed-module ptr_ord_update --blackboxed-module ptr_ord_report
prep -top ptr_ord_pipe_eqy

[gate]
read_slang --top ptr_ord_pipe_eqy -G NUM_ORDERS=8 -G SESSION_W=1 -G INSTR_W=1 -I gate gate/ptr_ram.v gate/ptr_secded_enc.v gate/ptr_secded_dec.v gate/ptr_ord_check.v gate/ptr_ord_update.v gate/ptr_ord_report.v gate/ptr_ord_pipe.v ptr_ord_pipe_eqy.v macros/fakeram7_64x21.v macros/fakeram7_256x32.v macros/fakeram7_2048x39.v macros/fakeregfile_64x64.v --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_64x64 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec --blackboxed-module ptr_ord_check --blackboxed-module ptr_ord_update --blackboxed-module ptr_ord_report
prep -top ptr_ord_pipe_eqy

# Leave the phase and the E and X2 valids unmatched, so that the partitions
# that read the X2 valid also hold the phase it follows.
[match ptr_ord_pipe_eqy]
gold-nomatch phase_reg
gold-nomatch read_cycle
gold-nomatch u_pipe.read_cycle
gold-nomatch u_pipe.e_valid_reg
gold-nomatch u_pipe.x2_valid_reg

# Prove each net whole rather than bit by bit
[collect ptr_ord_pipe_eqy]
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
