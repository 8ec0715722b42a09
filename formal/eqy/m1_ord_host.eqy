# Host request capture in the order table

# The gate copy also loads its request registers in idle cycles and while a
# command is open. ptr_ord_host_eqy holds back requests while one is open,
# as ptr_ctl does, so the copies differ only in idle cycles, when ptr_ord
# grants the host nothing. The harness grants only what is asked for and
# compares the op, slot, way and buckets only in grant cycles. ptr_ord also
# passes the slot as the expected slot of every op but an expiry, and the
# ptr_host_slot proof shows that only ops issued on a grant act on it.
# NUM_ORDERS = 16 is the smallest table that elaborates. No other row of
# dv/mutants.tsv lies in this scope, so the run has no control mutant.
[gold]
read_slang --top ptr_ord_host_eqy -G NUM_ORDERS=16 -G SESSION_W=1 -G INSTR_W=1 -I gold gold/ptr_ord_hash.v gold/ptr_ord_host.v ptr_ord_host_eqy.v
prep -top ptr_ord_host_eqy

[gate]
read_slang --top ptr_ord_host_eqy -G NUM_ORDERS=16 -G SESSION_W=1 -G INSTR_W=1 -I gate gate/ptr_ord_hash.v gate/ptr_ord_host.v ptr_ord_host_eqy.v
prep -top ptr_ord_host_eqy

# Leave the request gate, the grants and all of ptr_ord_host unmatched, so
# that one partition holds the capture registers with the command state and
# the gate it follows.
[match ptr_ord_host_eqy]
gold-nomatch request_*
gold-nomatch grant*
gold-nomatch unit_*
gold-nomatch u_host.*

# Prove each net whole rather than bit by bit
[collect ptr_ord_host_eqy]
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
