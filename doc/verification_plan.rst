Innisfail-PTR verification plan
===============================

The gate is verified at its ports by a cocotb testbench on Verilator. Every
expected value comes from a Python transaction model written from the
interface specification, never from the RTL. The testbench drives the two
input streams and the APB port, records every transfer on every port with
its cycle number, and at the end of each test replays the record through the
model. A test passes only when every inbound frame has exactly one outcome on
the right stream, byte for byte, in order, on time, and every register and
table word read over APB matches the model.

This plan covers the top-level tests in ``dv/top``. The unit testbenches of
``ptr_exp`` and ``ptr_ord`` in ``dv/unit`` check those units against
reference models of their own, and ``dv/unit/prim`` checks the shared
modules.

Running the tests
-----------------

You run the top-level suite with pytest from the repository root:

.. code-block:: sh

   python3 -m pytest -v dv/top/test_top.py
   python3 -m pytest -v dv/top/test_top.py -k kill_sweep

``dv/top/test_top.py`` builds ``ptr_top`` from ``rtl/ptr.f`` with the bound
checkers of ``dv/sva`` through ``dv/common/runner.py``, once per size, and
runs one cocotb test per pytest item. Each build has its own directory under
``build/``: the maximum sizes (1,024 sessions, 16,384 instruments, 32,768
orders, the default), the intermediate sizes (256, 4,096 and 16,384) and the
minimum sizes (64, 1,024 and 4,096). The sizes
are passed to the test as plusargs, so the model always knows the build it
runs against. Assertions are on and the design starts from random register
and memory contents. Every test uses a fixed seed.

Each cocotb test logs its progress, then one line per reset epoch with the
frame counts, the minimum and maximum latency, and the outcome count for
every reject reason. Mismatches are logged in cycle order after the replay,
and the test fails with the earliest of them.

From clean builds the suite takes about two and a half minutes on an
eight-core machine, and about 80 seconds when both builds are up to date.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Job
   * - Clock and reset
     - ``dv/top/harness.py``
     - 2.56 ns clock, synchronous reset released on a falling edge
   * - Order and feedback drivers
     - ``dv/top/harness.py``
     - cocotbext-axi ``AxiStreamSource`` on ``s_ord`` and ``s_fb``
   * - Output sinks
     - ``dv/top/harness.py``
     - cocotbext-axi ``AxiStreamSink`` on ``m_exch`` and ``m_client``, with
       pause generators for backpressure
   * - Host
     - ``dv/top/harness.py``
     - cocotbext-apb ``ApbMaster``, table window commands, bank swap,
       configuration loading
   * - Port monitor
     - ``dv/top/harness.py``
     - One coroutine that samples every port at every rising edge and keeps
       the cycle counter
   * - Watchdog
     - ``dv/top/harness.py``
     - Fails the test after a fixed number of cycles
   * - Client
     - ``dv/top/traffic.py``
     - Builds requests with the sequence numbers the gate expects, and random
       request mixes
   * - Exchange
     - ``dv/top/traffic.py``
     - Answers the requests seen on ``m_exch`` with acks, fills, cancel-acks
       and exchange rejects, keeping its own book
   * - Messages
     - ``dv/model/messages.py``
     - Field layout, type and reason codes, register map, reject and
       generated-cancel layouts
   * - Model
     - ``dv/model/ptr_model.py``
     - Reference banks, sequence numbers, kill and reject-new state, throttle,
       exposure, positions, order table, feedback, host commands
   * - Scoreboard
     - ``dv/model/scoreboard.py``
     - Replays each epoch through the model in cycle order and checks every
       outcome and register read

Cycle numbering
~~~~~~~~~~~~~~~

The monitor counts cycle 0 as the first cycle after reset, the cycle in which
``rst_n`` is first sampled high. A transfer is counted in the cycle that ends
with the rising edge at which ``tvalid`` and ``tready`` (or ``psel``,
``penable`` and ``pready``) are sampled high. With this numbering every
``s_ord`` first beat must fall on an even cycle, and the scoreboard checks
that. The scoreboard also compares ``CYCLE_LO`` with the monitor count to
within four cycles.

Stimulus timing
~~~~~~~~~~~~~~~

A frame queued on an idle source in the time step of the rising edge that
ends cycle ``t - 2`` is offered from cycle ``t``. The sweeps use this to place
frames, and start APB writes two cycles ahead of the cycle they aim at. The
model never uses the intended cycles. It uses the cycles the monitor measured
(``c0`` of each frame, the last beat of each feedback frame, the completion
cycle ``w`` of each APB write), and each sweep reports the offsets it
actually reached.

Model
-----

The model follows the interface specification section by section. It takes
each frame at its measured ``c0`` and each feedback frame at its measured
last beat ``fL``, and processes events in cycle order:

#. An inbound frame is admitted at ``c0``. The model runs the length, type,
   version, framing, field, session and sequence checks, advances the
   expected ``s_ord`` number when they pass, and notes that the frame reaches
   the tables.
#. A feedback frame is applied at the first even cycle after ``fL`` that is
   not the ``c12`` of a frame that reaches the tables. The fill increase and
   the order-table change both happen at that cycle.
#. An inbound frame is decided at its ``c12``, against the order table and
   exposure as changed by every earlier frame and every feedback applied
   before that cycle. Kill state is taken from every kill write with
   ``w ≤ c0 + 14``, and the reference bank from the last swap with
   ``w + 1 ≤ c0``.
#. Host table commands act at the cycle their ``TBL_CMD`` write completes.

The model places the key of every new order it accepts with the hash and the
rule of "Order-key placement" in the specification, and frees the way when
the order is deleted or its way is cleared. A new order is predicted table
full when no data slot is free or when every way of its four candidate
buckets is taken, a way with a planted uncorrectable error included. When a
test has found a key's way through the backdoor, the model compares it with
its own placement as the order enters.

The model keeps every pending mass-cancel scope with the cycle of its latest
``MC_CMD``, and a generated cancel must name an order that one of them
covers. The model cannot see the walker's passes, so it forgets a scope only
when a read of ``MC_STATUS``, ``STATUS`` or a pending word shows it done, and
it checks then that the scope has no open order left. A test that lets a
request expire tells the model the cycle of the logged fault, and the order
stops counting as open from then on.

Where the specification allows either outcome, the model computes every
outcome that the allowed orderings give, accepts the one the design chose,
and logs that it did. This happens for these cases:

* a release from feedback with ``fL − 2 < c0 < fL + 14``, seen or not by the
  credit and position checks;
* reject-new set by a fault, from the cycle before the detecting event to 16
  cycles after it, and cleared by a recovery command, from its write to the
  read that shows the command done;
* the length and version bytes of generated cancels and cancel notices, which
  may be zero (as the layout says of every other byte) or 64 and 1, provided
  one reading is used throughout;
* a position entry whose quantities are all zero, which may read as not found
  or as an entry of zeros;
* the scope byte of a cancel notice, which the walker sets at its visit,
  before the generated cancel waits in the generated-cancel queue. Any scope
  that was the narrowest pending scope of the order at some cycle from the
  admission of the generated cancel 16 places earlier on the stream to 24
  cycles before the notice leaves is accepted;
* table error for any request while an order-key way holds an uncorrectable
  error, in whichever bucket that way is.

The ``m_exch`` and ``m_client`` sequence numbers are stamped in the order the
frames are seen on each stream, because generated cancels may fall between
forwards in either order.

A frame with a ``tvalid`` gap is re-admitted inside the gate at a cycle that
the ports do not show. The model takes the first even cycle after its last
beat, at least eight cycles after the previous admission, and accepts an
outcome up to 16 cycles later than that cycle plus 24.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - One outcome
     - Every ``s_ord`` frame has exactly one outcome. An outcome with no
       frame, or a frame with none, fails. After a reset, only frames whose
       outcome was due within 48 cycles of the reset may be missing
   * - Stream and bytes
     - A forward equals the frame with bytes 8 to 11 replaced by the
       session's next ``m_exch`` number. A reject carries the reason the model
       predicts and the reject layout, with the next ``m_client`` number, or 0
       for a session at or above ``NUM_SESSIONS``
   * - Order
     - Outcomes on each stream appear in ``c0`` order
   * - Latency
     - The first beat never leaves before ``c24``. It leaves at exactly
       ``c24`` when the stream's ``tready`` was high from ``c0``. When
       ``tready`` was high from the cycle the beat could first have left (the
       later of ``c24`` and the cycle after the previous frame's last beat),
       it leaves in that cycle. Beats follow in consecutive cycles while
       ``tready`` is high
   * - Beats
     - Eight beats per output frame, ``tkeep`` 0xFF, ``tlast`` on beat 7 only,
       no change of a stalled beat, no drop of ``tvalid`` before the beat is
       taken
   * - Admission
     - ``s_ord`` and ``s_fb`` first beats on even cycles, ``s_ord`` first
       beats at least 8 cycles apart
   * - Reset
     - No input handshake and no output ``tvalid`` from the second cycle of
       reset on
   * - Reset, first cycle
     - ``pready``, ``s_ord_tready`` and ``s_fb_tready`` low in every cycle
       with ``rst_n`` low, the first included. The bound checkers assert it
       in every test on the ports of ``ptr_top``, with no reset disable:
       ``pready_low_in_reset`` in ``ptr_apb_checker``, and
       ``ord_tready_low_in_reset`` and ``fb_tready_low_in_reset`` in
       ``ptr_io_checker``. ``pready_only_out_of_reset`` in
       ``ptr_ctl_checker`` also asserts that ``pready`` equals ``rst_n``, and
       ``fb_tready_low_in_reset`` in ``ptr_fb_checker`` checks the feedback
       unit's own port. The reset tests check the same three ports at every
       rising edge in reset
   * - One count per corrected word
     - The reference tables and the throttle keep a record of each entry
       whose corrected words were counted until a write of the entry lands.
       ``lookup_record_room``, ``check_record_room`` and
       ``record_slots_apart`` in ``ptr_ref_repair_checker`` and
       ``throttle_repair_room`` in ``ptr_throttle_checker`` assert that a
       new record always finds a free slot of its own,
       ``throttle_repair_cleared`` that a throttle record is cleared within
       12 cycles, and ``throttle_write_back_alone`` that a throttle
       write-back never meets a slot write. The count tests check the
       counter itself
   * - Registers
     - Every APB read is compared with the model: identity and size
       registers, ``STATUS`` bits 0, 1, 3 and 4, ``CONTROL``,
       ``IRQ_ENABLE``, ``AGE_TIMEOUT``, ``CYCLE_LO``, the table window,
       ``RECOVER_STATUS``, kill words, ``REJECT_NEW`` words where the state is
       settled, counters and ``ERRLOG_STATUS`` when no traffic is in flight,
       and zero for every unmapped address
   * - Tables
     - At the end of each test the testbench reads the counters, the
       exposure entry of every account in use, the position entry of every
       account and instrument touched by a forward or a fill, and the four
       sequence numbers and throttle state of every session in use. Each word
       must equal the model exactly
   * - Mass cancel
     - Each generated cancel names an open order of a requested scope with
       no request pending, at most one per order, each with its cancel
       notice, whose scope byte names the session, else the account, else
       the global scope. A well-formed ``MC_CMD`` never gets ``pslverr`` and
       a malformed one always does. From two cycles after a command until
       one pass (2 × ``NUM_ORDERS`` cycles) after it, ``MC_STATUS`` shows
       busy and the bit of the scope's kind, and the scope's bit in
       ``MC_SESSION_PENDING`` or ``MC_ACCOUNT_PENDING`` is set. When a
       scope reads done, no order it covers is left open unless its
       request has expired, and no pending bit is set for a scope without
       a command
   * - Watchdog
     - A test that runs past its cycle budget fails on the watchdog

Tests
-----

The table lists each test with the build it runs on and what it covers. The
last column names the design-review concern that the test is there to catch.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Stimulus and coverage
     - Review concern
   * - ``smoke``
     - max
     - Identity and size registers, init done, one new order forwarded at
       exactly ``c24``
     -
   * - ``line_rate_random``
     - min and mid
     - 300 random requests at one frame every 8 cycles with both outputs
       ready (every admission gap must be 8), then 300 more with random
       backpressure on both outputs. New, cancel and replace, with bad
       fields, disabled session, throttle, account and session kill,
       restricted and disabled instruments, collar, size, notional and credit
       rejects
     -
   * - ``backpressure_release``
     - min
     - Both outputs held for 3,000 cycles under offered load, ``m_client``
       released, then ``m_exch``, then 200 more requests. Every frame admitted
       after the release must leave at ``c24``
     - A message admitted at the first free slot after long backpressure
       leaving late
   * - ``tvalid_gap``
     - min
     - 40 frames, five of them with ``tvalid`` dropped for 1, 2, 5, 9 and 20
       cycles inside the frame. The gapped frames are decided on their own
       fields and every other frame keeps ``c24``
     -
   * - ``reset_mid_traffic``
     - min
     - Reset while frames are in flight on both outputs, a frame offered and
       an APB write started in the first cycle after reset, then a new
       configuration and 150 more requests
     -
   * - ``malformed_frames``
     - min
     - Bad length, type (including a feedback type), version, ``tkeep`` hole,
       short frames of 1 and 5 beats, a long frame of 10 beats, side, price
       and quantity faults, disabled session, session at ``NUM_SESSIONS`` and
       0xFFFF, sequence ahead and behind, and five frames with two faults for
       the reason order. Each bad frame is followed by a good one on the
       expected number, which must be forwarded
     -
   * - ``kill_sweep``
     - min
     - Session, account and global kill written at every offset from 5 cycles
       before ``c0`` to 22 after it. Covers the ``c15`` boundary (write minus
       ``c0`` of 14 and 15) and writes while the frame is arriving
     -
   * - ``mass_cancel_load``
     - min
     - 40 acknowledged orders on one account, a mass cancel of that account,
       then line-rate new orders on two other accounts while its generated
       cancels leave, with ``m_exch`` stalled for 400 cycles in the middle.
       Every generated cancel has its notice, no order gets two, and every
       line-rate forward leaves at ``c24`` when the stream was ready
     - A generated cancel between two forwards making every later forward
       late, and cancels lost when the egress is full
   * - ``swap_sweep``
     - min
     - 15 bursts of four orders with a bank swap moved across the burst. The
       two banks differ in the instrument band and the account notional limit,
       so a frame that mixed banks would get a reason that neither bank gives.
       Covers the ``c1`` boundary (``c0`` minus write of 0 and 1)
     -
   * - ``size_limits``
     - min and max
     - Size registers, the last session, account and instrument, the first
       index past each, kill words of the last session and past it. On the
       minimum build, the order table is filled to ``NUM_ORDERS`` with
       sequential IDs and the next order must be refused as table full
     - Order table overflow before ``NUM_ORDERS`` (sequential IDs only)
   * - ``feedback_full_rate``
     - min
     - 500 random requests with the exchange answering every request on
       ``s_fb`` (acks, partial and full fills at and better than the limit
       price, cancel-acks, exchange rejects of new orders, cancels and
       replaces), light backpressure on both outputs. At least a third of the
       feedback frames must follow the previous one by 8 cycles. Exposure and
       position entries must equal the model exactly
     -
   * - ``fill_order_sweep``
     - min
     - On 25 accounts, a resting sell of 1,000 at 100 and a credit limit of
       1,000,000. A fill of 1,000 at 110 and a new sell of 895,000 notional
       with the fill's first beat from 24 cycles before to 24 cycles after
       the order's ``c0``. Whether the order is accepted follows the fill
       increase rule
     - A fill at a better price applied after an order's credit check
   * - ``fill_price_credit``
     - min
     - Three orders filled in full at a price other than their own (better
       and worse, buy and sell), then on each account an order for exactly
       the credit left and one of notional 1. Only the fill price decides
       which of the two passes the credit check
     - Executed notional taken at the order's price instead of the fill's
   * - ``closed_order_release``
     - min
     - Orders closed by a fill or by the exchange's own cancel-ack while a
       cancel or replace is pending, then answered by a cancel-ack, a
       replace-ack that reopens the order, a replace-ack right behind the
       closing fill, an exchange reject of the replace and an overfill. The
       credit left on each account is then spent exactly
     - A closed order releasing what it held a second time
   * - ``order_lifecycle``
     - min
     - New, ack, partial fill, cancel and cancel-ack. New, ack, replace,
       replace ack and fills to completion at two prices. Cancel-ack of an
       order with a replace pending. No fault may be raised
     -
   * - ``duplicate_in_pipeline``
     - min
     - Same client order ID twice and three times back to back, the same ID
       on another session, an ID reused after a rejected order, and an ID
       reused while the exchange rejects its first use at 13 offsets
     -
   * - ``replace_vs_executed``
     - min
     - Replace totals below, equal to and above the executed quantity, fills
       before and during the pending replace that leave the order open,
       exactly complete it and overshoot the new total, and a full fill
       during a pending replace answered by an exchange reject
     - Open exposure going negative after a replace below the filled
       quantity
   * - ``replace_mismatch``
     - min
     - Replaces of acknowledged orders naming another instrument, the other
       side or both, one at a time and back to back, then replaces with
       matching terms that must be forwarded
     -
   * - ``cancel_replace_race``
     - min
     - A cancel, and separately a replace, racing a full fill at 13 offsets,
       each trial on its own account. A forwarded request is answered by an
       exchange reject. No fault may be raised and exposure must be exact
     - A fill or reject deleting an order that still has a request pending
   * - ``exchange_reject_new``
     - min
     - Exchange reject of a new order and reuse of its ID, an unmatched
       exchange reject (account fault), recovery refused without a restore and
       granted after a snapshot and restore, a malformed feedback frame
       (global fault) and the global recovery, an overfill, and a feedback
       sequence gap whose frame still applies
     - Global reject-new that could not be left, and a reject deleting an
       order with a request pending
   * - ``full_bucket_reject``
     - min
     - Eighteen new orders, chosen with the model's hash, fill every way of
       one key's four candidate buckets. Seven of them have the same four
       buckets as the key. The others share its buckets in banks 0 to 2 and
       have other buckets in bank 3, and two of those go to their bank 3
       bucket first, so that the rest are placed in the shared buckets. The
       key ways read through the backdoor must be the ones the placement
       rule gives. The key is then refused as table full with the exact
       reject, an order with no shared bucket and one with room in its bank 3
       bucket are forwarded, and after a cancel and cancel-ack of the order
       in way 1 of the key's bank 1 bucket the key is forwarded into that way
     - Table full raised or missed by the key hash or the least-loaded
       placement while data slots remain

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in the bound checkers of
``dv/sva``. Simulation counts their hits when the models are built for
coverage, and ``make coverage`` lists every one with its count and fails on
any that was never hit. The sweeps also assert their own offsets, as the
table of tests says.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Hit when
   * - ``reject_bad_length`` to ``reject_table_full``
     - ``ptr_chk_checker``
     - An outcome is a reject with that reason, one point for each of the
       26 reason codes
   * - ``duplicate_in_pipeline``
     - ``ptr_chk_checker``
     - A duplicate-ID reject for a new order whose key matches a new order
       sent to the tables at most 16 cycles earlier, so the first is still
       in the pipeline
   * - ``admission_every_slot``
     - ``ptr_chk_checker``
     - Two inbound frames are admitted 8 cycles apart
   * - ``throttle_repeat_read``
     - ``ptr_throttle_checker``
     - A throttle read corrects a word that an earlier read counted and whose
       entry has not been written since
   * - ``fill_and_new_order_same_account``
     - ``ptr_exp_checker``
     - A new order and a fill increase for the same account reach
       ``ptr_exp`` in the same cycle
   * - ``exposure_forward_from_x1``, ``exposure_forward_from_write``
     - ``ptr_exp_checker``
     - An exposure op takes its entry from the op at X1, or from the op that
       has just written (with no newer match at X1)
   * - ``position_forward_from_x1``, ``position_forward_from_write``
     - ``ptr_exp_checker``
     - The same two cases in the position pipeline, in either bank
   * - ``position_corrected_write``
     - ``ptr_exp_checker``
     - A position op writes its chosen way back as read, because its read
       corrected or poisoned it
   * - ``position_forward_marker``, ``position_blocked_key``
     - ``ptr_exp_checker``
     - A position op takes a way as an unknown-key marker from an op ahead,
       and a key is not found while a candidate key word is unreadable
   * - ``replace_below_executed``
     - ``ptr_ord_checker``
     - A replace is refused because its new total is below the executed
       quantity
   * - ``full_bucket_reject``
     - ``ptr_ord_checker``
     - A new order is refused as table full because its bucket is full while
       free slots remain
   * - ``age_foreign_mark_refused``
     - ``ptr_ord_age_checker``
     - An answer names a held age-queue index that another order's request
       has taken
   * - ``age_answer_written``
     - ``ptr_ord_age_checker``
     - A checked mark writes the answered bit of a word in the age-queue RAM
   * - ``two_scopes_done_together``, ``scope_requested_mid_pass``
     - ``ptr_ord_walk_checker``
     - Two or more mass-cancel scopes are done at one pass boundary, and an
       ``MC_CMD`` arrives outside a boundary while a scope is pending
   * - ``expired_request_marked``, ``poisoned_entry_walked``
     - ``ptr_ord_walk_checker``
     - An expiry op marks the pending request of its order expired, and the
       walker visits a data slot whose entry is poisoned
   * - ``swap_inside_burst``
     - ``ptr_ref_checker``
     - The active bank changes between two inbound frames admitted 8 cycles
       apart
   * - ``repair_second_waits``
     - ``ptr_ref_repair_checker``
     - A reference table holds two or more lookup repairs at once
   * - ``lookup_meets_repair``
     - ``ptr_ref_repair_checker``
     - A lookup corrects a word of an entry whose repair from an earlier
       lookup still waits
   * - ``lookup_repeat_read``, ``check_repeat_read``
     - ``ptr_ref_repair_checker``
     - A lookup, or a scrub, host or copy read, corrects only words that an
       earlier read counted and whose entry has not been written since
   * - ``records_three_held``
     - ``ptr_ref_repair_checker``
     - A reference table holds records of three or more counted entries at
       once
   * - ``generated_cancel_alternates``
     - ``ptr_io_checker``
     - An inbound frame takes the slot after a generated cancel while more
       generated cancels wait
   * - ``tvalid_gap_replay``
     - ``ptr_io_checker``
     - A frame with a ``tvalid`` gap starts its replay slot
   * - ``kill_during_frame``
     - ``ptr_io_checker``
     - A session, account or global kill write completes while an inbound
       frame is between its first and last beat
   * - ``feedback_full_rate``
     - ``ptr_io_checker``
     - Two ``s_fb`` frames start 8 cycles apart

Mass cancel of many scopes is also checked by the ord unit tests, against
the unit's own model:

* ``test_mass_cancel_scopes``: a session, its account and the global scope
  requested a third of a pass apart, every cancel answered but one. Each
  order gets one generated cancel with the narrowest pending scope, none
  before its scope is requested, and the pending bits and busy clear once,
  a whole pass after the last request and within two passes of the silent
  cancel's expiry. The same session requested again completes without a
  second cancel, and the late answer deletes the order;
* ``test_mass_cancel_poison``: a double-bit error in an order of a pending
  session holds every pending scope until a clear way removes the entry;
* ``test_mass_cancel_boundary``: a new order is committed two cycles before
  a pass boundary into slot 0, and ``mc_valid`` for its session arrives in
  the boundary cycle. The scope must stay pending through the next pass while
  the order waits for its answer, and be done only after the order is
  acknowledged and its one generated cancel is answered;
* ``test_mass_cancel_boundary_restart``: an empty pending session restarted
  by ``mc_valid`` in the boundary at which it would be done. It must be done
  exactly one pass (2 × ``NUM_ORDERS`` cycles without traffic) later;
* ``test_mass_cancel_boundary_poison``: ``mc_valid`` in the boundary cycle
  of a last slot whose state word has a double-bit error. The scope stays
  pending for two passes and is done within two passes of the word being
  restored;
* ``test_age_off``: queued requests dropped by a write of 0 to
  ``AGE_TIMEOUT``, with a new timeout written four cycles later. No expiry
  fault follows, and a mass cancel over those orders stays pending until
  they are answered;
* ``test_age_off_late_answer``: three requests dropped by a write of 0,
  then ``NUM_ORDERS`` − 3 answered requests, so that three newer requests
  take the dropped ones' queue indices. The dropped requests are answered
  after that, and each newer request still raises its expiry fault.

Fail-closed, host and directed tests
------------------------------------

``dv/top/test_faults.py`` and ``dv/top/test_directed.py`` share the builds
of ``test_top.py`` and extend the model where the specification asks for
more than it tracks: orders that read a poisoned entry get a table error,
ECC counters are checked against ranges where the specification fixes no
exact count, and a restore may write back only what the host read. Errors
are planted by flipping stored bits at the backdoor paths of the
microarchitecture document.

The model also keeps what a planted error does to a sequence entry. The test
gives it the number that a reader will take from the entry (two flipped check
bits leave the stored number, a flipped data bit changes it), and the model
applies the rules of the specification to the first message that reads the
entry, or to the scrubber when the test sees the entry rewritten. For the
order table, the test locates a key way and a data slot by reading the key
and data RAMs before and after it enters an order, and tells the model. The
model then predicts reads of that data slot and the effect of clearing that
way.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``ecc_single_under_traffic[max]``
     - Single-bit errors in session, instrument, account, exposure, inbound
       sequence and order data words at line rate: outcomes unchanged,
       written back, counted, no reject-new
   * - ``ecc_double_exposure[min]``
     - Double-bit error on an exposure word with an order and a fill in
       adjacent slots, reject-new within 16 cycles, the log entry, then arm,
       snapshot, fills at full rate, restore and clear, with exact equality
   * - ``ecc_double_instrument[min]``
     - An instrument entry rewritten as disabled, logged, no reject-new
   * - ``recovery_rules[min]``
     - Refused clears (no arm, no restore, fault after the arm), global
       reject-new cleared with no restore
   * - ``age_expiry[min]``
     - Unanswered requests put the account into reject-new within 16 cycles
       of their timeout; answered ones never expire
   * - ``ecc_count_per_word[min]``
     - Errors at one index of sibling key or position banks, corrected by
       one read, each counted in ``CNT_ECC_SINGLE``
   * - ``ecc_count_latency[min]``
     - One single-bit error in each table that a host read reaches (the
       three reference tables in the active bank, exposure, throttle and
       the four sequence tables), read back by ``TBL_CMD``, then one in each
       of the other tables and banks at once, left to the scrubbers. The
       testbench reads ``CNT_ECC_SINGLE`` back to back and finds each
       rewrite by backdoor. Every read set up 32 or more cycles after a
       word's rewrite, or after the busy clear of the host read that found
       it, must include its count, no read may show more words than had
       been planted and read, and the counter must end 18 higher. The four
       order-key banks are corrected by one walker read, which counts
       four words at once. The bound checkers assert that
       ``CNT_ECC_SINGLE`` adds the corrected words of all fault buses
       exactly two cycles after they are seen
       (``ecc_single_count_two_cycles``), that a read returns the counter of
       its setup cycle (``ecc_single_count_read``), and that every fault
       event of ``ptr_exp`` finds room in its queue
       (``exp_position_ecc_event_kept`` and its two siblings). The
       ``ptr_exp`` unit test ``exp_held_fault_sent`` makes a position-full
       event, an exposure and two position corrected-word events meet in
       its fault queues and checks that all four words are sent
   * - ``ref_poison_logged_once[min]``
     - Double-bit errors in a session entry (both banks) and an account
       entry (shadow bank): one log entry and count each from the scrubber
       over four measured passes under traffic, none from host reads or
       from the swap that copies the account entry poisoned, table error
       for orders that read them, and a host write and swap that clear them.
       Then an error planted just before a swap, logged once and poisoned in
       both banks
   * - ``ref_lookup_repairs_close[min]``
     - Four pairs of an ack and an order on sessions with single-bit errors,
       whose session lookups fall in adjacent cycles while a swap copy
       repairs 56 planted errors: every pair entry reads back corrected
       before the copy reaches it, and each error is counted once
   * - ``double_swap[min]``
     - A second swap keeps the first swap's changes
   * - ``host_write_vs_scrub[min]``
     - Host shadow writes racing the scrubber's write-back of a corrected
       entry, then a swap
   * - ``mass_cancel_load[min]``
     - Mass cancel with ``m_exch`` held low and line-rate traffic: one
       cancel and one notice per open order, session kill, c24 on every
       ready outcome
   * - ``mass_cancel_late_answers[min]``
     - With the age check off, the command stays busy until the exchange
       has answered every generated cancel
   * - ``mass_cancel_many_scopes[min]``
     - Sessions 0 to 31, each on its own account with three acknowledged
       orders (one of them on every fourth session acknowledged only after
       the commands), get ``MC_CMD`` in random order within 200 cycles,
       session scope for even sessions and account scope for odd ones,
       while sessions 32 to 63 trade at line rate and orders of the
       targets arrive around the commands. Every order of a target with
       ``c0`` from its write minus 14 on gets the kill of its scope and
       every earlier one is forwarded. Every open order of a target gets
       exactly one generated cancel and notice with its scope, and no other
       session gets any. After the commands ``MC_STATUS`` reads 0x7 and the
       pending words hold exactly the scopes written. Each pending bit
       clears once, no sooner than a pass after its own command, and the
       mass cancel interrupt, cleared at every poll, is read set at exactly
       the polls around which some scope was first read done
   * - ``mass_cancel_unanswered[min]``
     - ``AGE_TIMEOUT`` of 3,000, a session mass cancel of four acknowledged
       orders with one generated cancel left unanswered. The expired
       request is logged (cause 0x07, the session's account) within 80
       cycles before the cancel's first beat plus ``AGE_TIMEOUT``, the
       account goes into reject-new, and the scope is done after that
       fault and within two passes of it, with the interrupt. A malformed
       ``MC_CMD`` gets ``pslverr``. A mass cancel of a second session then
       sends one cancel to each of its orders and none again to the
       expired one, and the late cancel-ack still matches its order
   * - ``unsolicited_cancel[min]``
     - Cancel-ack kind 0 with a cancel, a replace or nothing pending, and
       before an ack
   * - ``scrub_period[max]``
     - One error at the end of every table and bank, ``m_client`` held and
       feedback at full rate; every error corrected within 2^20 cycles and
       counted once. Run by ``make scrub``, outside CI
   * - ``irq_status[min]``
     - ``IRQ_STATUS`` write-one-to-clear, ``irq`` as the OR of enabled bits,
       error log cause, table, global bit and pop
   * - ``host_index_errors[min]``
     - Bad index on every per-session table, and writes of those tables
       seen by the next message
   * - ``overfill[min]``
     - Releases capped at what the order held, executed taking the whole
       fill, reject-new with the overfill cause
   * - ``feedback_gaps[min]``
     - Feedback frames with ``tvalid`` dropped between beats at full rate,
       with exact exposure and positions
   * - ``global_mass_cancel[min]``
     - Mass cancel of global scope over 18 acknowledged orders on six
       sessions, with orders arriving after the command, the mass cancel
       done interrupt, the global kill cleared through ``CONTROL``, and
       ``CYCLE_HI`` after a ``CYCLE_LO`` read
   * - ``error_log_overflow[min]``
     - Eighteen malformed feedback frames: the log holds 16, the overflow
       interrupt is set and cleared, and ``ERRLOG_TIME_HI`` reads zero
   * - ``refused_read_data[min]``
     - Feedback sequence reads past the end of the table complete with bad
       index and leave ``TBL_DATA`` zero over a marker the host wrote
   * - ``refused_command_data[min]``
     - A read of an unknown table code completes with bad command and
       leaves ``TBL_DATA`` zero
   * - ``table_read_unused_words[min]``
     - A read of one entry of every table with fewer than eight data words,
       over a marker the host wrote in ``TBL_DATA``. Every word past the
       table's own words must read zero
   * - ``seq_error_inbound[min]``
     - Double-bit error in one session's inbound sequence entry while three
       other accounts trade at line rate. The next frame of the session is
       rejected with table error and does not advance the number, its
       account goes into reject-new and the others keep trading. The log
       entry holds cause 0x02, table 6, the session and the account. The
       account is then recovered by a rewrite of the entry, a restore and a
       clear
   * - ``seq_error_feedback[min]``
     - The same for the feedback sequence entry, read by an ack that is
       still applied, with a session reset in the recovery
   * - ``seq_error_outbound[min]``, ``seq_error_outbound_client[min]``
     - The same for the exchange and client sequence entries, read by a
       forward and by a collar reject. The error flips one data bit, so the
       outcome must carry the number as read and the entry then holds that
       number plus one
   * - ``seq_error_scrub[min]``
     - One error in each of the four sequence tables on sessions with no
       traffic. The scrubber rewrites each entry with its data as read, the
       global scope goes into reject-new with four global log entries, and a
       global clear lets the traffic through again
   * - ``clear_way_under_traffic[min]``
     - Double-bit error in the client order ID word of an occupied key way
       under traffic. A cancel of the order gets table error, the global
       scope goes into reject-new and the log names table 11 with the bank
       and bucket. Clear way returns 4 and leaves the way empty, an empty
       way returns 0, and an index past the table or a way above 3 returns
       2. A fill of the deleted order is unmatched, its data slot reads as
       not valid and its open exposure stays. A second way, with its slot
       number word poisoned, clears with a free slot lost entry and leaves
       its order in the data slot. After recovery, new orders of both
       sessions take the two client order IDs again
   * - ``seq_error_generated_cancel[min]``
     - A session mass cancel of three acknowledged orders, with a double-bit
       error in the session's exchange sequence entry planted again after
       every scrubber rewrite until a generated cancel reads it. That cancel
       leaves stamped with the number as read and the next ones follow it,
       the notices keep their own numbers, and the log entry names the
       orders' account with the global bit clear. The sibling session is
       rejected with reject-new while the other accounts trade, and the
       account recovers after a session reset, a restore and a clear
   * - ``seq_error_poisoned_session[min]``
     - A session entry poisoned in both banks, then an order of that session
       that reads an uncorrectable inbound sequence entry and a second one
       whose reject reads an uncorrectable client sequence entry. Each order
       gets table error, the reject carries the number as read, both errors
       are logged with the global bit set and account 0, and the global
       scope goes into reject-new while the session's account does not. A
       global clear alone lets the account trade, and after the entry is
       rewritten the session's inbound number is the one it had
   * - ``feedback_poisoned_session[min]``
     - A fill of an acknowledged order, with a double-bit error planted in
       the session entry as its first beat arrives. The flipped data bit
       turns the account field into another configured account. The fill is
       dropped, the session table and the feedback path each log a global
       entry, the global scope goes into reject-new while the session's
       account does not, and neither account's exposure changes.
       ``CNT_FB_RX``, ``CNT_ECC_DOUBLE`` and ``CNT_FAULTS`` go up by 1, 2
       and 3 once the scrubber has also logged the entry, and the expected
       feedback number stays. After the entry is rewritten, a cancel-ack of
       the order is applied and reported as a sequence gap of the account
   * - ``clear_way_race[min]``
     - Clear way of an occupied key way against a cancel, a new order with
       the held order's ID, a new order that takes the freed way again and a
       fill, each written 16, 8, 4 and 0 cycles after the message's first
       beat and once before it. Each message must have the outcome before
       or after the command, before when its ``c12`` or match cycle is at or
       before the ``TBL_CMD`` write and after when its first beat follows the
       idle ``TBL_STATUS`` read, and every message kind must show both. The
       model applies the clear at the point the outcome gives and checks the
       answers, faults and exposure that follow
   * - ``key_single_neighbours[min]``
     - The 18 orders of ``full_bucket_reject`` fill one key's buckets, the
       order in way 1 of its bank 0 bucket is cancelled, and the key then
       goes into that way and out again three times. Before each round a
       single-bit error is planted in another way of the bucket. A placement
       reads it with a partial fill of a third way matched 2 cycles before,
       2 after or 4 after its ``c12``, and a delete (the key's cancel-ack)
       is matched at those offsets from a duplicate new order that reads the
       bucket. The corrupted word must read back corrected once the walker
       has rewritten it, way 1 must hold the key or be empty as the round
       gives, and no other way may change. Each error must add exactly one
       to ``CNT_ECC_SINGLE`` in a placement and two in a delete, whose
       duplicate holds the key of the error's way, with no fault
   * - ``key_single_count_once[min]``
     - A single-bit error in one way of a full bucket read by a duplicate
       new order and a partial fill matched 2 cycles after and before its
       ``c12``, then in the duplicate's way and in the fill's way. The word
       stays in the RAM until the walker rewrites it, and each error must
       add exactly one to ``CNT_ECC_SINGLE`` for each read whose key its
       way holds and one for the walker
   * - ``key_log_way_clear[min]``
     - A double-bit error in the client order ID word of one way of a full
       bucket, planted as a cancel of its order arrives. The cancel gets
       table error, and the test takes the bucket and the way from the
       first table 11 log entry (bits 15:0 and the one bit set in 19:16)
       and checks them against the plant. Clear way of that way returns 4
       and empties only it, and the other three orders are then filled in
       part, cancelled and cancel-acked. Then a way in each of the target
       key's bank 1 and bank 2 buckets is poisoned. Each new order of the
       target gets table error or, because the poisoned ways' session words
       rule out its key, reject-new, its log entry names the lowest bank left,
       and the test clears the ways its mask names until both are gone.
       After a global recovery the target is forwarded. Every logged read
       adds one to ``CNT_ECC_DOUBLE`` and ``CNT_FAULTS`` and none to
       ``CNT_ECC_SINGLE``
   * - ``key_double_neighbours[min]``
     - A double-bit error in the slot word of one way of a full bucket, read
       by a cancel of that way's order while the cancel-ack of another order
       of the bucket is matched 2 cycles after the cancel's ``c12``. The
       cancel gets table error, the global scope goes into reject-new
       within 16 cycles, every log entry names table 11 and the bucket, the
       other order's way is emptied and no other way changes
   * - ``key_scrub_neighbours[min]``
     - After the scrubber's period is measured on a single-bit error in one
       way of the bucket, the key of ``key_single_neighbours`` is placed and
       deleted with its table op aimed from 14 cycles before to 2 cycles
       after the scrubber's rewrite of that way, each rewrite predicted from
       the last one seen, with the error planted 40 cycles ahead. The checks
       are those of ``key_single_neighbours``, and no table op holds the key
       of the error's way, so each error must add exactly one
   * - ``position_single_neighbours[min]``
     - Resting buys on 200 positions find two accounts' positions in one set.
       Six single-bit errors are planted in the key, executed net, open buy
       and open sell words of either position, each read by an order on the
       first position while a fill on the same or the other position has its
       increase 2 cycles before, 2 after or 4 after the order's ``c12``.
       Only the two ways may change, a key word must read back corrected,
       and every value must match the model, with no fault.
       ``CNT_ECC_SINGLE`` must rise by one for a data word, and for a key
       word by one for each op on the set up to and including the first that
       writes its way. A fill's release is taken to issue after an order op
       at ``fL + 10`` and before one at ``fL + 26``, which gives a range
   * - ``position_double_neighbours[min]``
     - A double-bit error in the open buy word of one position of a shared
       set, read by an order on it while a fill on the other account's
       position increases 2 cycles after the order's ``c12``. The order gets
       table error, only its account goes into reject-new within 16
       cycles, every log entry names table 4, the account and the
       instrument, only the two ways change, and the fill is applied. A host
       write then clears the poison
   * - ``position_scrub_neighbours[min]``
     - A single-bit error in the key word of one position of a shared set,
       planted 30 cycles before the scrubber's rewrite of that set, while a
       fill on the other position increases from 14 cycles before to 2
       cycles after the rewrite. Only the filled way may change.
       ``CNT_ECC_SINGLE`` must rise by one for the scrubber and one for each
       of the fill's increase and release that issues before the scrub op,
       which is taken to issue 4 to 12 cycles before the word changes
   * - ``exposure_single_neighbours[min]``
     - Seven acknowledged sells rest on one account. Six single-bit errors
       are planted in the low or high word of its executed sell or open
       sell, each read by a new sell on the account while a fill's increase
       or a cancel-ack's release lands 2 cycles before, 2 after or 4 after
       the order's ``c12``. The release's landing is found from the cycle it
       reaches the RAM, less the latency of an order's update. The flipped
       bit is a high data bit, so the order passes its credit check only if
       it uses the corrected word. Every order must be forwarded, the entry
       must hold the value of all updates in good code words 80 cycles after
       ``c0``, no other account may change, and ``CNT_ECC_SINGLE`` must rise
       by exactly one per error with no fault
   * - ``exposure_double_scrub[min]``
     - A double-bit error in the open buy word of an account with resting
       orders, planted 40 cycles before the scrubber's measured visit on a
       quiet gate. Only that account goes into reject-new, within 16 cycles
       of the visit, ``CNT_ECC_DOUBLE`` and ``CNT_FAULTS`` rise by one, the
       log holds one entry (cause 0x02, table 3, global 0, the account as
       account and entry), no other exposure or position word changes and
       no frame leaves. Orders on the account then get table error, an order
       of another account is forwarded, and a host write clears the poison
   * - ``position_double_scrub[min]``
     - The same for the open buy word of one position of the account. Only
       the words of that way may change, the order on the position gets
       table error and an order on another position of the account gets
       reject-new. The log entry's entry field is not checked here
   * - ``position_scrub_log_entry[min]``
     - The run of ``position_double_scrub`` with the log entry's entry field
       checked against the position's instrument
   * - ``position_single_host_write[min]``
     - Two positions of one set, with single-bit errors in their key,
       executed net and open buy words planted 20 cycles before or 0, 2 or
       4 cycles after the ``TBL_CMD`` write of a host write to one of them,
       including a write of zero quantities that frees the way and a write
       that places it again. Both positions must read back as written or as
       they were, and every error left in place must read back corrected.
       A key word of the other position is counted by the write and again
       by the scrubber, so it adds two when planted before the command and
       one or two after it. A word of the written position adds one when
       planted before the command and none or one after it, because the
       write overwrites a flip made after its read. A data word of the
       other position adds one, from the scrubber. A position invalidate
       completes with bad command, changes nothing and leaves the error to
       the scrubber, which counts it once

Reset tests
-----------

``dv/top/test_reset.py`` drives transfers that meet a reset. A watcher
samples ``pready``, ``s_ord_tready`` and ``s_fb_tready`` at every rising edge
with ``rst_n`` low, from the first one on, and any of them high fails the
test. The port monitor leaves out the first two reset cycles, so it can't
catch a port that takes a transfer in the first cycle of reset. The four
tests take about 25 seconds with three pytest workers once the builds are up
to date.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``apb_in_reset[min]``, ``apb_in_reset[max]``
     - ``rst_n`` held low for six cycles (R0 to R5), with an APB setup phase
       in R1 and the access phase held from R2 on. The transfer must not
       complete in reset, and must complete in cycle 0 after it without
       ``pslverr`` and take effect. Writes of ``IRQ_ENABLE``, ``CONTROL``
       (also seen in ``STATUS`` bit 4), ``TBL_INDEX``, ``TBL_DATA3`` and
       word 0 of ``SESSION_KILL`` must read back, and reads of ``ID`` and
       ``NUM_ORDERS`` must return their values. Last, 1,427 is written to
       ``AGE_TIMEOUT`` in the same way. It must read 1,427 after the init
       sweep, and a new order left unanswered must log an expired request
       (cause 0x07) and put its account into reject-new by 40 cycles after
       ``c0`` + ``AGE_TIMEOUT``, so that the account's next order is
       rejected with reject-new
   * - ``order_frame_cut_by_reset[min]``
     - Five rounds, with k from 2 to 6. While forwards and feedback are in
       flight, beats 0 to k − 1 of a new order are taken on ``s_ord``, and
       beat k is offered in the first cycle of a four-cycle reset and held
       through it. From cycle 0 after reset a new order and a feedback
       frame are offered, and an APB write of ``IRQ_ENABLE`` has its setup
       phase in cycle 0. The write must complete in cycle 1 and read back.
       Both frames must wait for ``tready`` and be taken when it rises after
       the init sweep. The order is rejected for its disabled session, and
       the feedback frame puts the global scope into reject-new, which the
       host recovers. On a fresh configuration a new order must then be
       forwarded, and its ack and full fill must reach the exposure entry.
       No outcome may name the cut order
   * - ``feedback_frame_cut_by_reset[min]``
     - The same rounds with a fill cut on ``s_fb``, while new orders are in
       flight on ``s_ord``

Requests that meet
------------------

Two requests can meet on one address, entry or resource in many places.
The table lists each rule that the interface specification gives for such a
meeting, with the section that states it and the test that drives the two
requests across the cycles where the outcome changes. The tests of
``dv/top/test_meeting.py`` run on the minimum build and take about a minute
and a half with two pytest workers.

.. list-table::
   :header-rows: 1

   * - Rule
     - Specification
     - Test
   * - Two orders on one account or position: the later ``c0`` sees the
       earlier commit
     - Requests that meet, State sampled by a message
     - ``account_pair_spacing`` (credit and position, ``c0`` 8 to 24
       cycles apart), ``fill_price_credit``
   * - Two new orders with one key, and a new order against the delete of
       its key
     - Requests that meet, Order-key placement
     - ``duplicate_in_pipeline``
   * - Two or three orders on one session's token bucket
     - Throttle
     - ``throttle_pair_spacing``
   * - A fill increase and an order on one account
     - State sampled by a message (fill increases)
     - ``fill_order_sweep``
   * - A release and an order on one account
     - State sampled by a message (releases)
     - ``release_order_sweep``
   * - A cancel or replace and feedback for the same order
     - State sampled by a message (feedback matches)
     - ``cancel_replace_race``
   * - An order and a host write to the same live entry
     - Requests that meet, State sampled by a message (host commands)
     - ``host_write_order_sweep``
   * - A host shadow write and the scrubber on one entry
     - Requests that meet
     - ``host_write_vs_scrub``
   * - A swap and messages in flight
     - State sampled by a message (bank swap)
     - ``swap_sweep``
   * - A kill write, or the kill of an ``MC_CMD``, and a message half
       received
     - State sampled by a message (kill and reject-new), Mass cancel
     - ``kill_sweep``, ``mass_cancel_many_scopes``
   * - A frame and a generated cancel waiting for admission
     - Admission
     - ``mass_cancel_load``
   * - A clear way and an order or feedback on the same bucket
     - Clearing an order-key way
     - ``clear_way_race``
   * - Two faults in one cycle, and two faults of one feedback frame
     - Requests that meet, Errors and fail-closed
     - ``two_faults_one_cycle``, ``two_faults_one_frame``
   * - ``TBL_CMD``, ``RECOVER_CMD`` or ``SESSION_RESET`` written while a
       command is busy
     - Table window
     - ``command_busy_sweep``, ``command_busy_last_cycle``
   * - A shadow write against a swap and its copy
     - Table window
     - ``swap_busy_write``
   * - ``MC_CMD`` written while a table command is busy
     - Table window, Mass cancel
     - ``command_busy_sweep``
   * - ``MC_CMD`` for a scope that is already pending
     - Mass cancel
     - ``mass_cancel_restart``, ``mass_cancel_restart_before_boundary``,
       ``mass_cancel_restart_at_boundary``
   * - An order accepted just ahead of the kill of an ``MC_CMD`` written in
       the cycle before a pass boundary
     - State sampled by a message (kill and reject-new), Mass cancel
     - ``mass_cancel_order_before_boundary``
   * - ``MC_CMD`` for several scopes within one pass
     - Mass cancel
     - ``mass_cancel_many_scopes``
   * - Snapshot and restore against fills on the entry
     - Snapshot and restore
     - ``snapshot_fill_sweep``, ``ecc_double_exposure``
   * - A write of 0 to ``AGE_TIMEOUT`` and a request reaching its timeout
     - Registers, Mass cancel
     - ``age_off_sweep``
   * - ``ERRLOG_POP`` against a new fault, with the log not full
     - Registers
     - ``errlog_pop_sweep``
   * - An ``IRQ_STATUS`` clear against a new event
     - Registers
     - ``irq_clear_sweep``
   * - ``ERRLOG_POP`` against a new fault with the log full
     - Registers
     - ``errlog_pop_full_sweep``
   * - A counter read in the cycle in which the counter counts
     - Registers, Errors and fail-closed
     - ``counter_read_sweep``
   * - A session reset and a message of that session in flight
     - Sequence numbers
     - ``session_reset_spacing``, ``session_reset_in_flight``
   * - A fault and the ``RECOVER_CMD`` arm of its scope
     - Recovery
     - ``recover_arm_sweep``
   * - A table command written during the init sweep
     - Reset and initialization
     - ``reset_first_access``
   * - Reset alone and under traffic, with an access in the first cycle
       after it
     - Reset and initialization
     - ``reset_first_access``, ``reset_mid_traffic``

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``account_pair_spacing[min]``
     - Two buys on one account and instrument with ``c0`` 8 to 24 cycles
       apart, on nine accounts whose credit limit fits only one and nine
       whose maximum long quantity fits only one. The second must get
       credit (0x18) or position (0x19) at every spacing
   * - ``throttle_pair_spacing[min]``
     - Sessions with an interval of 30 cycles and a burst of 1 or 2. With a
       burst of 1, two orders 20 to 40 cycles apart. With a burst of 2,
       three orders, the second 8 cycles after the first and the third 20
       to 40 cycles after it. The last order must pass the throttle at 30
       cycles and above and be rejected with throttle (0x0D) below
   * - ``release_order_sweep[min]``
     - A resting sell of 100,000 notional on each of 14 accounts with a
       sell limit of 150,000, cancelled by the exchange (cancel-ack kind 0)
       while a sell of 60,000 arrives with ``c0 − fL`` from −9 to 17. The
       order gets credit at −2 and below and is forwarded at 14 and above.
       The model accepts either outcome in between
   * - ``snapshot_fill_sweep[min]``
     - A resting buy of 1,000 at 100 on each of 34 accounts, and a fill of
       10 at 100 whose last beat is from 24 cycles before to 24 after the
       ``TBL_CMD`` write of a snapshot of the account's exposure entry, or
       of the restore that follows it. The host restores the words it read,
       so the entry must hold an open buy of 99,000 and an executed buy of
       1,000 in every trial. The test checks its own outcomes
   * - ``command_busy_sweep[min]``
     - The busy cycles of a shadow instrument write are read from
       ``TBL_STATUS`` every cycle. A shadow session write, a global recovery
       clear without an arm and a session reset are then each written 2 to
       11 cycles after that command. Each must get ``pslverr`` and change
       nothing while ``TBL_STATUS`` reads busy, and take effect otherwise.
       The last busy cycle is left out. ``MC_CMD``
       written 2, 3 and 7 cycles after the command must be accepted and
       show its pending bit
   * - ``command_busy_last_cycle[min]``
     - The same run with the last busy cycle included
   * - ``swap_busy_write[min]``
     - A shadow session write 2 cycles after a swap, halfway through its
       copy and from 3 cycles before to 4 after its last busy cycle. It
       must be refused while the swap is busy, and kept by the shadow bank
       when it is accepted
   * - ``mass_cancel_restart[min]``
     - A pass boundary is found from the interrupt of a scope with no
       orders. Ten session scopes and a control scope are then requested
       in the next pass, and the ten are requested again from 64 cycles
       before to 64 after the end of that pass. A scope requested again
       before the boundary must be done with the control scope, at the end
       of the following pass, and one requested after it a pass later. The
       pending word is read every other cycle around both boundaries, and
       the pending bit must clear in the cycle after the boundary, which
       is one cycle before the interrupt. The offsets step by two cycles,
       so no restart is written in the boundary cycle itself. The restart
       written in the cycle before the boundary is not checked
   * - ``mass_cancel_restart_before_boundary[min]``
     - The same run with that restart checked
   * - ``mass_cancel_restart_at_boundary[min]``
     - A scope with no orders is requested so that it will be done at a
       chosen boundary, and is requested again from 4 cycles before to 5
       after that boundary, each offset twice. Every restart gets a boundary
       at which no other scope is done, so the interrupt there belongs to
       it alone. Boundary 0 is placed two cycles before the interrupt of a
       first empty scope, and every later one a pass of 8192 cycles on. The
       pending word is read every other cycle from 8 cycles before to 10
       after each boundary, with the two runs of an offset read on opposite
       cycles, and once in the middle of each pass. A restart before the
       boundary must keep the bit set, raise no interrupt there and be done
       at the next boundary. A restart in the boundary cycle must keep the
       bit set, raise the interrupt at that boundary and be done two
       boundaries on. A later restart must show the bit clear from the
       cycle after the boundary through the cycle of its own write, raise
       the interrupt there and be done two boundaries on. The bit must
       clear in the cycle after the done boundary and the interrupt must
       rise a cycle later.
       Note that a read returns the bit of its setup cycle and the restart
       takes the bus, so the bit is never read in the cycle of the restart
       or the two cycles before it. This hides the clear cycles of restarts
       1 to 3 cycles after the boundary
   * - ``mass_cancel_order_before_boundary[min]``
     - A pass boundary is found as in ``mass_cancel_restart``. A new order
       of session 1 is sent so that its op takes the read cycle in which the
       walker would issue the last slot, which moves the boundary out by two
       cycles. ``MC_CMD`` for session 1 is written in the cycle before that
       boundary, and for an empty control session two cycles earlier. The
       order must be forwarded, and the control scope must be done with the
       interrupt two cycles after the end of the next pass. Session 1 must
       still be pending then, because its order waits for an answer
   * - ``host_write_order_sweep[min]``
     - A host write of a session's inbound sequence entry (to 50), then of
       its account's exposure entry, with an order of that session at
       ``c0`` from 20 cycles before to 24 after the ``TBL_CMD`` write. An
       order whose first beat follows the first idle ``TBL_STATUS`` read
       must see the new entry. An order with ``c0`` at or before the write
       must be forwarded on its old number, and one with ``c0`` 10 or more
       cycles before the write must leave the host value as the open buy
       notional. Orders in between may see either entry, but the host value
       must never be lost: the next order on number 50 is forwarded and the
       open buy notional is the host value, with or without the order's
       reservation. The outcome may change only once
       across the sweep. The model applies live host writes at their write
       cycle, so this test checks its own outcomes and does not replay the
       model
   * - ``errlog_pop_sweep[min]``
     - With one entry in the log, ``ERRLOG_POP`` written from 4 cycles
       before to 4 after a malformed feedback frame is logged. The log must
       then hold exactly the new entry, with its cause and time
   * - ``errlog_pop_full_sweep[min]``
     - With 16 entries in the log, ``ERRLOG_POP`` written from 4 cycles
       before to 4 after one more malformed feedback frame arrives. The log
       must keep the new fault, with 16 entries and no overflow, when the
       pop completes in its arrival cycle or earlier, and otherwise drop it,
       with 15 entries and ``CNT_LOG_OVERFLOW`` one higher. The test checks
       its own outcomes
   * - ``irq_clear_sweep[min]``
     - ``IRQ_STATUS`` bit 0 cleared from 5 cycles before to 5 after the
       cycle in which a malformed feedback frame sets it, with the bit
       clear beforehand. A set in the cycle of the clear or after it must
       stay, a set before it must be cleared, and ``irq`` must follow the
       bit
   * - ``two_faults_one_cycle[min]``
     - An expired request (``AGE_TIMEOUT`` 400 or 401) and a malformed
       feedback frame logged from 3 cycles apart to the same cycle, each
       trial on its own account with a global recovery after it. Both must
       be logged, oldest first, and the order table's fault ahead of the
       feedback path's when they share a cycle. The model does not keep
       the age check, so the test checks its own outcomes
   * - ``two_faults_one_frame[min]``
     - A fill that is both a sequence gap and names no order. Both faults
       must be logged and ``CNT_FAULTS`` must rise by two
   * - ``age_off_sweep[min]``
     - ``AGE_TIMEOUT`` of 400 and an unanswered new order on its own
       account, then a write of 0 from 40 cycles before to 40 after the
       order's ``c16`` + 400, and of 400 again 40 cycles later. A request
       dropped two or more cycles before its timeout must never expire, and
       one whose timeout came two or more cycles before the write must be
       logged once as expired (0x07). The test checks its own outcomes
   * - ``recover_arm_sweep[min]``
     - A global ``RECOVER_CMD`` arm written from 4 cycles before to 4 after
       the log time of a malformed feedback frame, then a clear. The clear
       must be refused when the fault arrives in the cycle of the arm or
       later, and accepted when it arrives before. The test checks its own
       outcomes
   * - ``reset_first_access[min]``
     - Reset of a quiet gate, then reset with a session kill, a pending
       mass cancel, a log entry, a busy swap and frames in flight. After
       each, ``TBL_INDEX`` is written with its setup phase in cycle 0 and a
       shadow session write is started during the init sweep. ``ID`` must
       read right and ``STATUS`` and ``TBL_STATUS`` busy during the sweep,
       the write must complete after the sweep and be kept, and every kill,
       pending scope, log entry and reject-new bit, ``IRQ_ENABLE`` and the
       fault, overflow and mass-cancel interrupt bits must read clear.
       Orders of the killed and cancelled sessions are then forwarded

   * - ``counter_read_sweep[min]``
     - A price-collar reject on one session, with ``CNT_ORD_RX`` and then
       ``CNT_REJECTED`` read back to back from 6 cycles before ``c0`` to 71
       after it, once on even and once on odd cycles. Each read must show
       the old count or one more, and once a read shows the count every later
       read must show it. The first read that shows it must complete 2 or
       more cycles after ``c0``. Six single reads around that cycle must give
       the same values as the back-to-back reads. The same sweep is then run
       on ``CNT_ECC_SINGLE`` around a host read of an inbound sequence entry
       with a planted single-bit error, written on one phase of the 8-cycle
       slot, with reads from 2 to 79 cycles after the ``TBL_CMD`` write. The
       count must first show 3 or more cycles after the write, and in a read
       set up no later than the cycle after the first idle ``TBL_STATUS``
       read
   * - ``session_reset_spacing[min]``
     - Sessions with a burst of 1 and an interval of 200,000 cycles, each
       used first by a forwarded order, a throttle reject and an ack, so that
       all five entries are away from their reset values. ``SESSION_RESET``
       is then written with an order on sequence number 1 at ``c0`` from 0
       cycles after the write to 16 cycles after the first idle
       ``TBL_STATUS`` read, one spacing per session, and a second order
       follows. Each order must get exactly one outcome in arrival order.
       When ``c0`` comes after the first idle read, the first order must be
       forwarded with ``m_exch`` number 1, the second rejected with throttle
       (0x0D) and ``m_client`` number 1, and an ack on feedback number 1
       must raise no fault
   * - ``session_reset_in_flight[min]``
     - Six orders 8 cycles apart on one session, every other one out of the
       price collar and all on the session's old numbering, with the first
       ``c0`` from 44 cycles before to 11 after a ``SESSION_RESET`` write,
       one offset per session. Each order must get exactly one outcome, both
       streams must keep arrival order, and the numbers stamped on each
       stream must continue the old run and restart from 1 at most once.
       After the reset, the exchange and client entries must read one past
       the last number stamped after the restart, or 1 when no order took a
       number after it. The inbound and feedback entries must read 1,
       because an order that meets the reset inbound entry is rejected on
       its old number and leaves the entry alone

The scoreboard reads counters only when no traffic is in flight, and the
model applies a session reset at its write cycle, so these three tests
check their own outcomes and do not replay the model.

The specification does not give the cycle in which each counter counts, so
``counter_read_sweep`` checks only that the reads form one step on the
right side of the event. ``CNT_ORD_RX`` and ``CNT_REJECTED`` first show an
order in a read that completes 19 cycles after its ``c0``.
``CNT_ECC_SINGLE`` first shows the host read in a read that completes 9
cycles after the ``TBL_CMD`` write, while ``TBL_STATUS`` reads idle from a
setup phase 7 cycles after it. A counter read set up in the first idle
cycle therefore misses the count. The test takes the cycle in which busy
clears to be the first idle cycle, and expects the count in the read set up
in the cycle after it. That is sooner than the Errors and fail-closed
section requires, which is a read set up 32 or more cycles after busy
clears.

A session reset keeps ``TBL_STATUS`` busy for 21 cycles. Every order whose
``c0`` came 15 or more cycles after the write saw all five entries reset,
six cycles before busy cleared. Orders from 1 to 14 cycles after the write
passed the sequence check on number 1 but were rejected by the throttle,
which is written last.

Coverage
--------

You measure coverage with ``make coverage``. It runs the same pytest
selection as ``make test`` with ``PTR_COVERAGE=1`` set. With that switch,
``dv/common/runner.py`` builds every model under ``build/cov`` with
``--coverage-line --coverage-user`` and ``dv/coverage.vlt``, which turns
line and branch coverage off for ``dv/`` but keeps the cover properties of
the checkers. Each pytest item writes its own data file to
``build/cov/data``. Assertions stay on, so CI runs the suite once, on the
coverage builds, in place of ``make test``.

``scripts/coverage.py`` then checks the run and fails the target on any of
these:

* a pytest item of the selection without a data file, or a line of a data
  file that does not parse;
* line or branch points of ``rtl/`` below 90% after the exclusions;
* an exclusion that matches no point;
* a cover property of ``dv/sva`` with no hit, or one missing from the data.

Points are merged by source file, line and kind, so the unit builds, the
three top-level sizes and every instance of a module add to the same point.
The script prints a table of hit and total points per file, the two
figures from ``verilator_coverage``, every cover property with its count,
and writes ``build/cov/merged.info`` (lcov) and annotated sources to
``build/cov/annotate``. A zero count there is marked ``%000000``.

The last run whose figures were recorded, on revision 6505aa4, gave these
results. The wall time is that of an earlier run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Floor
     - Measured
   * - Line points of ``rtl/``
     - 90%
     - 665 of 677 (98.2%)
   * - Branch points of ``rtl/``
     - 90%
     - 1,365 of 1,392 (98.1%)
   * - Cover properties hit
     - Every one
     - 50 of 50
   * - Points excluded
     - Each with a reason
     - 6 line points
   * - Wall time from clean builds, three pytest workers
     -
     - 25 min 31 s on an eight-core machine shared with other jobs (load
       average about 20), 37 min of CPU time

On a two-core machine with nothing else running, expect about 22 minutes.
The run needs 37 minutes of CPU time, and its longest chain is the
minimum-size top level, which one worker builds and then tests (13 and 12
minutes of the run above, with the machine shared).

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.tsv`` holds every exclusion, one per row, with the
file, the Verilator point kind (``case``, ``if``, ``else``, ``block`` and so
on, or ``*``), a piece of source text and the reason. A row matches the
points whose source lines, joined with single spaces, contain the text, so
a row survives edits that move lines. Verilator's own ``coverage_off``
control takes line numbers only, which is why it is not used for this.
When the text of an excluded line changes, the row no longer matches and
the target fails until the row is updated. Only code that cannot run is
excluded: constant functions evaluated at elaboration and the defaults of
case statements whose state cannot hold the remaining codes.

Formal proofs
-------------

``make formal`` runs every SymbiYosys task in ``formal/`` and then the eqy
proofs of the equivalent mutants. The harnesses are small, so a proof can
finish: two or four sessions, four free slots, and free inputs where the rest
of the gate would drive them, with assumptions only for the rules that
``ptr_top`` guarantees (admission spacing, one open host request, a stalled
beat holding ``tlast`` and ``tkeep``). The properties are those of
``dv/sva/ptr_formal_props.sv``, and the bind files of ``dv/sva`` attach the
same modules to ``ptr_ingress``, ``ptr_chk``, ``ptr_egress``,
``ptr_exp_exposure`` and ``ptr_ord_free`` in every simulation, top-level and
unit. The eqy harness of ``ptr_ord_host`` also compares the op, slot, way
and buckets of a host command only in the cycles in which ``ptr_ord`` grants
the command the key port or the data slot, because ``ptr_ord`` uses them in
no other cycle. The ``ptr_host_slot`` tasks prove this for the slot, which
``ptr_ord_pipe`` also receives as the expected slot of every op but an
expiry. The bind files attach the property module of ``issue`` to ``ptr_ord``
in every simulation. The property of ``ptr_host_slot prove`` compares two
copies of the pipeline, so it has no form as an assertion on one
simulation.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine and bound
     - Properties
   * - ``ptr_chk prove``
     - abc pdr, unbounded
     - Every slot gets exactly one outcome 16 cycles later, of its kind and
       buffer; ops and commits belong to message slots; forward if and only
       if accepted
   * - ``ptr_ingress prove``
     - abc pdr, unbounded
     - Admission in read cycles only, 8 cycles apart, within the backlog
       rule, after init; every first beat on ``s_ord`` starts one slot
   * - ``ptr_egress prove``, ``cancel``
     - abc pdr, unbounded
     - Nothing sent without an outcome, eight beats per message, the
       backlog counts beats, every generated-cancel outcome has a queued
       cancel
   * - ``ptr_egress order``
     - abc bmc3, 48 cycles
     - Messages leave each stream in commit order
   * - ``ptr_egress timing``
     - abc bmc3, 72 cycles
     - First beat at ``c24`` after a ready window, and the backlog drains
       within 34 quiet ready cycles
   * - ``ptr_exposure prove``
     - smtbmc bitwuzla, k-induction at depth 4
     - Every op sees the last earlier result on its entry, the credit check
       works on that value, and each result is its change applied once
   * - ``ptr_free bmc``
     - smtbmc bitwuzla, 40 cycles
     - No slot handed out while in use, no freed slot refused, every slot
       free, in use or reported lost
   * - ``ptr_host_slot prove``
     - smtbmc bitwuzla, k-induction at depth 2
     - Two copies of ``ptr_ord_pipe`` (2 orders) on the same inputs, whose
       expected slots differ in every cycle whose op is not a host delete, a
       clear way or an expiry, have equal outputs. The op is taken as it
       stands whether or not it issues, because the pipeline loads the
       descriptor in every read cycle and uses it only with an issue
   * - ``ptr_host_slot issue``
     - smtbmc bitwuzla, k-induction at depth 2
     - In ``ptr_ord`` (16 orders, RAM macros as black boxes) every host op
       issues on the data slot grant and every expiry on its own grant
   * - ``cover`` of each harness
     - smtbmc yices, 12 to 60 cycles
     - The harness reaches full streams, generated cancels, forwarding, a
       full free list, and a host delete, a lost way of a clear and an
       expiry acting on their expected slot

Each process of a task may use 900 s of CPU time (``FORMAL_CPU_LIMIT``), so
a verdict does not depend on the number of cores. Two tasks run at once
(``FORMAL_JOBS``), and eqy proves two partitions at once (``EQY_JOBS``). A
task that fails, reaches a limit or ends without a status fails the target.

On an idle host ``ptr_egress prove`` takes 98 s of CPU time. In CI, beside
the coverage and mutant builds, the same task used
more than 240 s of CPU time without finishing, which is why the limit is
set well above the idle figures.

Mutants
-------

``dv/mutants.tsv`` holds 30 one-line faults, deliberate test bugs that are
applied only to copies of ``rtl/``, half of them in control logic. A row is
covered in CI in one of three ways:

* ``in_ci`` is ``yes``: ``make mutants`` applies it, builds the copy and runs
  the named test, which must fail in cocotb. A build error, a crash or a
  run past 30 minutes counts as a failure of the target, not as a kill.
* The test column names ``formal/eqy`` configurations: ``make formal``
  proves the mutant equivalent, and a killed control row in the same setup
  must be told apart.
* ``in_ci`` is ``waived``: the note gives the reason. At most two rows may
  be waived.

``make mutants`` fails when a row is covered in none of these ways. A row
leaves the table only when its line is gone or no longer builds; a row
whose line moved verbatim to another file keeps its id with the new file.
``scripts/mutants.py draw`` adds rows in place of those that left, and the
note column names the row each one replaced.

Gate-level simulation
---------------------

``make gls`` synthesizes ``ptr_top`` at the minimum sizes with
``scripts/synth.sh``, then simulates the netlist in Icarus with the ASAP7
cell models (``*RVT*.v`` and ``empty.v`` from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read in place) and the SRAM
model of ``dv/macros``. It runs outside CI. The netlist and the logs stay in
``build/gls``.

The reset checks start every flop of the netlist at X. The smoke test
reads ``dv/gls/DFFHQx4_ASAP7_75t_R.v`` in place of the platform's model of
that cell, the only flop in the netlist, so that every flop starts at a
random bit (``+flop_random``), and it starts the clock low. The tests are
listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_reset[x]``
     - ``dv/gls/ptr_gls_reset_tb.v`` holds ``rst_n`` low for 8 cycles with
       every input idle and both outputs ready. From the second reset edge
       until 256 cycles after ``s_ord_tready`` rises at the end of the init
       sweep, ``s_ord_tready``, ``s_fb_tready``, ``m_exch_tvalid``,
       ``m_client_tvalid``, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``
       must be 0 or 1 in every cycle. The SRAM macros also start at X.
   * - ``test_reset[random]``
     - The same, with every SRAM word loaded with random bits
       (``+ram_random``), as the real macro powers up with garbage
   * - ``test_netlist[smoke_tests-smoke]``
     - The top-level ``smoke`` test through the cocotb harness on Icarus,
       checked against the model, with random SRAM contents. It uses no
       backdoor path, so it runs on the netlist unchanged. Any X on a
       port that the monitor samples fails it.

``test_reset[x]`` passes with the macros at X because the init sweep writes
every SRAM word before the first lookup.

The netlist of revision 17a3559 has 222,776 cells. The three tests, run
one after another beside other work on an eight-core machine, took 19
minutes, and ``make gls`` runs them in parallel and stops them after four
hours. All three pass on that netlist.

Started from X, the smoke test fails on the same netlist at the
``TBL_STATUS`` read that ends a position table read (cycle 5,392), with X
in its ECC bit. The X comes from data flops of ``ptr_exp`` that are never
written before then (its host data and the tracker sum). An order's
position op does not select them, but the netlist merges them into the
new net position through logic of the form ``a | ~a``, which the cell
models evaluate to X, and the position way is written and read back with
that X. A rising edge at time zero, while ``rst_n`` is still X, also loads
X into flops with an enable, which is why the clock starts low. The real
flop powers up with an arbitrary bit, as the RTL tests model. An earlier
netlist failed at the same read in cycle 5,554, and that X was not traced.

Mixed-feature stress
--------------------

``dv/top/test_mixed.py`` runs every feature at once on the minimum build.
``s_ord`` is kept at line rate with random requests from 16 sessions on 8
accounts, and the exchange model answers every forward on ``s_fb`` with
acks, partial and full fills (some at a better price), cancel-acks of its
own and in answer to cancels, and exchange rejects of new orders and
replaces. The requests include cancels, replaces below and above the
executed quantity, reused client order IDs, malformed fields, a disabled
session, a throttled session and restricted and disabled instruments. Both
outputs alternate random stalls with stretches of ``tready`` held high.

While the traffic runs, the host does the following, in an order drawn
from the seed:

* plants five single-bit errors in session, instrument and account entries
  of the active bank and waits for each to be written back;
* pulses a session kill, an account kill and a global kill;
* writes new instrument bands, restricted flags, account notional limits
  and a throttle into the shadow bank, swaps, and plants a double-bit
  error in an instrument entry of the new active bank;
* writes the account ``MC_CMD`` while the swap copy keeps the command
  busy, and writes a session ``MC_CMD`` twice, the second while the scope
  is pending;
* plants a double-bit error in the exposure entry of a quiet account, then
  arms, snapshots, lets the held-back fills arrive, restores with the
  corrupt word put right and clears;
* sends a feedback frame with a bad length, waits for global reject-new,
  then arms and clears the global scope;
* snapshots the exposure entry of a busy account and restores it as read
  a few hundred cycles later, then does the same with the position of that
  account with the largest net quantity.

The run ends with a global ``MC_CMD`` over the pending scopes, 6,000 more
cycles of requests, and the end-of-test reads. Every check of the Checks
table applies, and the counters, exposure, position and sequence entries
must equal the model exactly. A planted word that a write-back in flight
puts back is planted again, because the flip then never reaches a reader.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``mixed_stress_401[min]``, ``mixed_stress_402[min]``
     - The run above with seeds 401 and 402, each about 60,000 cycles and
       under 40 seconds. Each planted single-bit error must add exactly one
       to ``CNT_ECC_SINGLE``, however many lookups read it before its
       write-back
   * - ``lookups_meet_single_error[min]``
     - A single-bit error in a session entry, then an ack and a new order
       of that session whose first beats are from 12 cycles before to 12
       after each other. The same with an account entry, the ack and the
       order on its two sessions. Each flip is planted 2 cycles before the
       first read, and each error must add exactly one to ``CNT_ECC_SINGLE``,
       also when both session reads (order ``c1``, ack ``f2``) come before
       the repair's write
   * - ``host_read_meets_lookup[min]``
     - A single-bit error in a session entry, then a new order of that
       session and a host ``TBL_CMD`` read of the entry, the ``TBL_CMD``
       write from 12 cycles before to 12 after the order's first beat. Each
       error must add exactly one to ``CNT_ECC_SINGLE``, also when the host
       read falls between the lookup and its repair or the lookup between
       the host read and its write-back
   * - ``throttle_pair_single_error[min]``
     - A single-bit error in a throttle entry, then two orders of its session
       8, 10, 12, 14, 16 and 24 cycles apart. Each error must add one to
       ``CNT_ECC_SINGLE``, because a second order that reads the entry before
       the first order's write lands takes that write instead

Corrected-word counts
~~~~~~~~~~~~~~~~~~~~~

``dv/top/test_count.py`` checks on the minimum build that a word with a
single-bit error adds exactly one to ``CNT_ECC_SINGLE`` however many reads
meet it before it is rewritten. It covers every table that writes a
corrected word back: the session, instrument and account entries of the
active bank, the inbound, feedback, exchange and client sequence entries and
the throttle entry of session 0, the exposure entry of account 0 and the
data slot of an open order. Each trial flips one random bit of one code word
2 cycles before the first read that the stimulus aims at, waits until every
frame has its outcome, and reads the counter at least 120 cycles after the
last one. The trial fails when the counter did not rise by one for each
flipped word or a flipped word was never rewritten. The test logs every
trial with the cycle of each flip and each read, the read cycles taken from
the specification (``c1``, ``c2``, ``c3``, ``c4``, ``c12`` and ``c17`` of a
request, ``f2`` for a session lookup, ``f8`` for a feedback sequence read or
an increase and ``f10`` for a match), and the whole run is then replayed
through the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``<table>_pair_count[min]``
     - Two messages that read the entry. For the session entry an order and
       an ack of session 0 whose first beats are from 12 cycles before to 12
       after each other, two acks and two orders 8 and 10 cycles apart. With
       the order and the ack 2 and 4 cycles apart either way, a second word
       of the entry is flipped in the cycle after the first read, so that
       each read finds a word the other did not count, and the entry must
       add two. For the exposure entry an order of session 0 against a
       one-lot fill of an open order of the session (an increase and a
       release) at the same offsets, two orders and two fills. For the order
       data slot a cancel of an order against a fill of it at the same
       offsets, and two fills. For the other tables two requests 8 to 16
       cycles apart (also a new order and a cancel for the throttle, and
       price-collar rejects for the client sequence table), or two fills 8
       and 10 cycles apart
   * - ``<table>_scrub_count[min]``
     - A message read against a scrub read. The test first plants the error
       alone twice to time the scrubber's visits of the entry (every 512
       cycles for session and account entries, 8,192 for instrument entries
       and order slots, 256 for the inbound and feedback sequence entries,
       192 for the outbound ones, 4,096 for throttle entries and 1,024 for
       exposure entries), and each of those visits must add one. Before
       every trial it times one more visit, then sends the message so that
       its read falls in nine 2-cycle steps from about 15 cycles before the
       predicted write-back of the next visit to 2 after it. The message
       can delay the scrubber by a few cycles, so the logged offsets are
       those of the prediction
   * - ``<table>_host_count[min]``
     - A message read against a host read of the entry. The ``TBL_CMD`` read
       is written from 10 cycles before to 12 cycles after the message read,
       cycle by cycle. For the session, exposure and order data tables the
       sweep is repeated with a feedback frame whose read falls next to the
       request's (an ack, a one-lot fill of an open order of the session, a
       fill of the cancelled order), so that three reads meet

The replay accepts a host read that meets traffic without predicting its
data, which these tests never read back.

Not yet covered
---------------

The following are not exercised by any top-level test:

* mass cancel with four matching orders in one bucket;
* a kill cleared through the kill registers while its scope is requested;
* an order of a requested scope whose generated cancel finds the age queue
  full (age entry lost), and a write of 0 to ``AGE_TIMEOUT`` while a
  generated cancel waits;
* filling the order table with random keys, churn at full load, and the
  position table near its occupancy (the ord and exp unit tests do these);
* the order-table fill on the maximum build (32,768 orders would take about
  260,000 cycles);
* order-table reads and invalidate, whose data slots the model cannot
  predict, except the slots that ``clear_way_under_traffic`` locates;
* a new order with another key that lands in a way while it is cleared,
  because the test can place a key only where the same key was before;
* an account field at or above ``NUM_SESSIONS`` when a sequence entry error
  is found;
* a full-bucket reject on the intermediate and maximum builds;
* host writes to live tables other than the inbound sequence and exposure
  entries of ``host_write_order_sweep`` and the session entries of a
  session reset (the model treats them as taking effect at their write
  cycle);
* the throttle entry left by a session reset with messages in flight;
* counters other than ``CNT_ORD_RX``, ``CNT_REJECTED`` and
  ``CNT_ECC_SINGLE`` read in their counting cycle;
* a swap while messages are in flight on the maximum build;
* a double-bit error in a position key word found by the scrubber, whose
  owner is unknown;
* whether the scrubber logs a poisoned exposure or position entry again on
  later passes, which the specification states only for session and account
  entries (``exposure_double_scrub`` and ``position_double_scrub`` log the
  counters after a second pass but do not check them);
* host writes of an exposure entry next to a single-bit error;
* command writes (``TBL_CMD``, ``MC_CMD``, ``RECOVER_CMD``,
  ``SESSION_RESET`` and ``ERRLOG_POP``) started in reset, because the reset
  tests write only registers.

Known failures
--------------

Tests that fail against the current RTL stay in the suite as expected
failures, each with a one-line reason in its pytest entry, and are listed
under Known issues in the README. No test in ``dv/top/test_top.py`` fails.

No test of ``dv/top/test_mixed.py`` fails.

No test of ``dv/top/test_count.py`` fails.

No test of ``dv/top/test_meeting.py`` fails. Two of its tests found
one-cycle faults that were settled in the design. A ``TBL_CMD``,
``RECOVER_CMD`` or ``SESSION_RESET`` written in the last cycle in which
``TBL_STATUS`` reads busy was accepted, and is now refused. An ``MC_CMD``
for a pending scope written in the cycle before a pass boundary was done a
pass late, and now counts for the pass that starts at that boundary.

Two earlier failures were settled in the specification rather than the
design. A cancel-ack now carries a kind byte, because the protocol model
showed that the gate must tell the exchange's own cancels from answers to its
cancel requests; and a feedback match reaches the order table at ``fL + 3``
at the earliest, because the key lookup has to come before the data read.
The model and ``order_lifecycle`` follow both rules.
