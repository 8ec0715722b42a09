# Host request capture in the order tracker
# control 17

# ptr_ord alone is not equivalent: the gate copy also takes a request that
# arrives while a host command is open. ptr_ctl never sends one then,
# because it waits for the owning unit's response, and ptr_ord_eqy holds
# back requests the same way. Outside that, the gate copy differs only in
# the expected slot of ops issued while no host command is open, which
# only a host delete or a clear way reads. The submodules other than the
# pipeline, its update logic and its report stage are read as black boxes
# whose port nets are matched.
[gold]
read_slang --top ptr_ord_eqy -G NUM_ORDERS=16 -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gold gold/ptr_secded_enc.v gold/ptr_secded_dec.v gold/ptr_ram.v gold/ptr_fifo.v gold/ptr_ord_hash.v gold/ptr_ord_keys.v gold/ptr_ord_record.v gold/ptr_ord_check.v gold/ptr_ord_update.v gold/ptr_ord_scrub.v gold/ptr_ord_free.v gold/ptr_ord_age.v gold/ptr_ord_faults.v gold/ptr_ord_report.v gold/ptr_ord_pipe.v gold/ptr_ord_track.v gold/ptr_ord_host.v gold/ptr_ord_walk.v gold/ptr_ord_key_errors.v gold/ptr_ord.v ptr_ord_eqy.v macros/fakeram7_2048x39.v --blackboxed-module fakeram7_2048x39 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec --blackboxed-module ptr_ord_keys --blackboxed-module ptr_ord_record --blackboxed-module ptr_ord_free --blackboxed-module ptr_ord_age --blackboxed-module ptr_ord_faults --blackboxed-module ptr_ord_hash --blackboxed-module ptr_ord_check --blackboxed-module ptr_ord_track --blackboxed-module ptr_ord_walk --blackboxed-module ptr_ord_scrub --blackboxed-module ptr_ord_key_errors
prep -top ptr_ord_eqy
splitnets w:u_ord.u_pipe.r_desc_reg w:u_ord.u_pipe.e_desc_reg w:u_ord.u_pipe.x2_desc_reg

[gate]
read_slang --top ptr_ord_eqy -G NUM_ORDERS=16 -G NUM_SESSIONS=2 -G NUM_INSTRUMENTS=2 -I gate gate/ptr_secded_enc.v gate/ptr_secded_dec.v gate/ptr_ram.v gate/ptr_fifo.v gate/ptr_ord_hash.v gate/ptr_ord_keys.v gate/ptr_ord_record.v gate/ptr_ord_check.v gate/ptr_ord_update.v gate/ptr_ord_scrub.v gate/ptr_ord_free.v gate/ptr_ord_age.v gate/ptr_ord_faults.v gate/ptr_ord_report.v gate/ptr_ord_pipe.v gate/ptr_ord_track.v gate/ptr_ord_host.v gate/ptr_ord_walk.v gate/ptr_ord_key_errors.v gate/ptr_ord.v ptr_ord_eqy.v macros/fakeram7_2048x39.v --blackboxed-module fakeram7_2048x39 --blackboxed-module ptr_ram --blackboxed-module ptr_secded_enc --blackboxed-module ptr_secded_dec --blackboxed-module ptr_ord_keys --blackboxed-module ptr_ord_record --blackboxed-module ptr_ord_free --blackboxed-module ptr_ord_age --blackboxed-module ptr_ord_faults --blackboxed-module ptr_ord_hash --blackboxed-module ptr_ord_check --blackboxed-module ptr_ord_track --blackboxed-module ptr_ord_walk --blackboxed-module ptr_ord_scrub --blackboxed-module ptr_ord_key_errors
prep -top ptr_ord_eqy
splitnets w:u_ord.u_pipe.r_desc_reg w:u_ord.u_pipe.e_desc_reg w:u_ord.u_pipe.x2_desc_reg

# Leave unmatched the request gate, the host state and request registers,
# the selects derived from them, and the op and expected slot fields of
# the op descriptor at each stage (bits 2:0 and 120:117 at these sizes).
[match ptr_ord_eqy]
gold-nomatch outstanding_reg
gold-nomatch ord_host_req_valid
gold-nomatch ord_host_rsp_valid
gold-nomatch u_ord.host_req_valid
gold-nomatch u_ord.host_rsp_valid
gold-nomatch u_ord.u_host.host_req_valid
gold-nomatch u_ord.u_host.host_rsp_valid
gold-nomatch u_ord.u_host.host_rsp_valid_reg
gold-nomatch u_ord.u_host.host_state_reg
gold-nomatch u_ord.u_host.host_op_reg
gold-nomatch u_ord.u_host.host_index_ok_reg
gold-nomatch u_ord.u_host.host_slot_reg
gold-nomatch u_ord.u_host.host_key_table_reg
gold-nomatch u_ord.u_host.host_way_reg
gold-nomatch u_ord.u_host.host_clear
gold-nomatch u_ord.u_host.issue_clear
gold-nomatch u_ord.u_host.clear_way
gold-nomatch u_ord.u_host.lookup_bucket
gold-nomatch u_ord.host_clear
gold-nomatch u_ord.host_clear_way
gold-nomatch u_ord.host_hash
gold-nomatch u_ord.u_host.host_op_known
gold-nomatch u_ord.u_host.host_command_ok
gold-nomatch u_ord.u_host.host_start
gold-nomatch u_ord.u_host.want_slot
gold-nomatch u_ord.u_host.want_lookup
gold-nomatch u_ord.u_host.issue_keyed
gold-nomatch u_ord.u_host.issue_read
gold-nomatch u_ord.u_host.issue_slot
gold-nomatch u_ord.host_want_slot
gold-nomatch u_ord.host_want_lookup
gold-nomatch u_ord.host_keyed
gold-nomatch u_ord.host_read
gold-nomatch u_ord.host_slot
gold-nomatch u_ord.host_issue
gold-nomatch u_ord.issue_op
gold-nomatch u_ord.u_pipe.issue_op
gold-nomatch u_ord.u_pipe.issue_expected_slot
gold-nomatch u_ord.u_pipe.issue_desc
gold-nomatch /u_ord\.u_pipe\.(r|e|x2)_desc_reg\[(0|1|2|117|118|119|120)\]/
gold-nomatch u_ord.u_pipe.e_op
gold-nomatch u_ord.u_pipe.e_expected
gold-nomatch u_ord.u_pipe.x2_op
gold-nomatch u_ord.u_pipe.x2_host_match_reg
gold-nomatch u_ord.u_pipe.u_update.op
gold-nomatch u_ord.u_pipe.u_update.host_match

# Prove each net whole rather than bit by bit
[collect ptr_ord_eqy]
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
