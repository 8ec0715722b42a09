Innisfail-PTR microarchitecture
===============================

The gate is a fixed-latency pipeline. A message is admitted only when the
eight-cycle output windows that open 24 cycles later on both output streams
are sure to be free, and once admitted it never stalls. Every table that
changes under traffic has one read-modify-write pipeline in its owning unit,
and every access to the table goes through it. This document describes the
units and the signals that pass between them, with the cycle at which each
is valid. Cycle names are those of the interface specification: ``c0`` is
the cycle of a message's first beat.

.. code-block:: text

    s_ord --> ptr_ingress --fields--> ptr_chk --outcome--> ptr_egress --> m_exch
                 |   ^ admit           | ^ |                  ^  ^   +--> m_client
                 |   +-----------------+-+-+------------------+  | generated cancels
                 +--payload beats------+-+-+---------------------+
                          lookups      v | v order op            |
                                  ptr_ref  +- ptr_exp <--+        |
                                     ^     +- ptr_ord ---+--------+
    s_fb  --> ptr_fb --session lookup+           ^        |
                 +--match op---------------------+        |
                 +--increase op, release op---------------+
    APB  <--> ptr_ctl --kill, reject-new, host table ops, timebase--> all units
              ^ fault events from every unit

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Owns
     - Does
   * - ``ptr_ingress``
     - inbound sequence table, frame replay buffer
     - Frames ``s_ord`` through ``ptr_framer``, admission, field extraction,
       format verdict, sequence check, payload beats to egress
   * - ``ptr_ref``
     - session, instrument and account tables, two banks each
     - Lookups at fixed offsets, feedback session lookups, shadow writes,
       swap and bank copy, scrub
   * - ``ptr_chk``
     - throttle table, order multiplier
     - Static checks, thresholds, order op issue, the accept decision at
       ``c16``, reason code
   * - ``ptr_exp``
     - exposure table, position table
     - Read-modify-write pipelines with forwarding, credit and position
       checks, increases, releases, snapshot and restore
   * - ``ptr_ord``
     - order key table, order data table, free-slot list, age queue
     - Key lookup, duplicate detection, insert, update, delete, feedback
       match, age timer, walker and mass cancel, host read, invalidate and
       clear way
   * - ``ptr_fb``
     - feedback sequence table, feedback multiplier
     - Frames and parses ``s_fb``, session lookup, increase, match and
       release ops, feedback faults
   * - ``ptr_egress``
     - payload buffer, output queues, generated-cancel queue, outbound
       sequence tables
     - Builds rejects, generated cancels and notices, stamps sequence
       numbers, skid buffers, backlog report to admission
   * - ``ptr_ctl``
     - registers, kill and reject-new arrays, error log
     - APB slave, timebase, host table commands, recovery, mass-cancel
       start, counters, ``irq``

Shared modules: ``ptr_ram`` (one-port RAM wrapper on flops or ASAP7 SRAM
macros, chosen by size as in Tables), ``ptr_ram_ways`` (one ``ptr_ram`` per
way behind a shared address, each way with its own enable and write enable),
``ptr_regfile`` (two-port register file with a registered read, one
``fakeregfile_64x64`` at 64 words of 64 bits and flops at any other size),
``ptr_secded_enc`` and ``ptr_secded_dec``
(Hsiao 39,32), ``ptr_fifo``, ``ptr_skid``, ``ptr_mul32`` (32x32, three
stages), ``ptr_framer`` and ``ptr_seq_engine`` (the sequence tables' port,
host access and scrub).

Timebase and phase
------------------

``ptr_ctl`` drives ``phase``, which is 0 in the first cycle after reset and
toggles every cycle, and ``now``, a 64-bit cycle counter that is 0 in the
first cycle after reset. Cycles with ``phase`` 0 are read cycles of every
table pipeline and cycles with ``phase`` 1 write cycles. Both inputs admit a
first beat only in a read cycle, so ``c0`` and ``c12`` of every message are
read cycles.

Order timeline
--------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Signals valid
     - Work
   * - c0
     - ``s_ord`` beat 0
     - Admission, header captured
   * - c1
     - ``slot_valid``, ``slot_gen``, ``slot_buf``, ``fld_session``,
       ``fld_type``
     - ``ptr_ref`` reads the session entry, latches the bank
   * - c2
     - ``fld_seq``, ``fld_clord``
     - ``ptr_ord`` starts its key lookup; ``ptr_ingress`` reads the
       inbound sequence entry (a read at ``c1`` would meet the previous
       slot's write at its ``c9``)
   * - c3
     - ``fld_instrument``, ``fld_side``
     - ``ptr_ref`` reads the instrument entry
   * - c4
     - ``fld_price``, ``fld_quantity``; ``ses_*``
     - ``ptr_ref`` reads the account entry; ``ptr_chk`` starts the
       multiplier and reads the throttle entry
   * - c7
     - ``lim_*``; product
     - Static checks and thresholds
   * - c9
     - ``fmt_valid``, ``fmt_void``, ``fmt_reason``
     - Format verdict; ``ptr_ingress`` writes the sequence entry
   * - c12 (A)
     - ``op_*``
     - Order op issued to ``ptr_exp`` and ``ptr_ord`` (read cycle)
   * - c15 (X1)
     - ``exp_*``, ``ord_*``; ``kq_*`` index
     - Table checks against merged values; kill and reject-new sampled
   * - c16 (X2)
     - ``commit_valid``, ``commit_accept``
     - Decision; tables commit with it
   * - c17
     - ``out_*``
     - Outcome and reason to ``ptr_egress`` and ``ptr_ctl``, with the
       session's account for the sequence error events
   * - c22
     - 
     - Egress reads payload beat 0 of an idle stream's next message
   * - c23
     - 
     - Egress loads the first output beat
   * - c24
     - ``m_exch`` or ``m_client`` beat 0
     - First beat out

The ``fld_*`` outputs of ``ptr_ingress`` are registers that take the value
of their beat in the cycle after the beat and hold it until the next
message's same beat arrives, so a field is stable from the cycle given above
for at least eight cycles. A consumer samples at its fixed cycle.

``op_valid`` is set for every slot that carries a message whose format,
session and sequence checks pass and whose session and sequence entries read
without an uncorrectable error, whatever other checks fail, so that the table
results needed for the reason code exist. It is clear for voided slots and
generated cancels. ``commit_accept`` is set only for messages that are
forwarded.

Interfaces
----------

Admission (``ptr_egress`` to ``ptr_ingress``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``exch_backlog`` and ``client_backlog`` are, from registers, the beats held
in egress for each stream (queued or in the skid buffer) that have not yet
left. With ``N`` the number of slots admitted in the last 23 cycles whose
outcome has not yet reached egress, a first beat is admitted in cycle ``t``
only when ``backlog + 8 × N ≤ 24`` for both streams. This is exact for the
worst case in which every slot in flight uses both streams, and it keeps every
outcome at ``c24`` whenever the streams were ready.

``buf_free`` and ``buf_free_slot`` name a free payload slot. ``buf_alloc``
pulses in ``c0`` of a message slot and claims it. ``pay_*`` writes one beat
of that slot per cycle. Beats of a short frame that never arrived are written
as zero before ``c9``. A slot is freed when its message has left, or when its
outcome is ``VOID`` or a reject has been built.

``gc_pending`` is set while a generated cancel waits in the egress queue and
has not been claimed. ``gc_claim`` pulses in ``c0`` of a generated-cancel
slot. Egress pops the queue head when that slot's outcome arrives.

Slot and fields (``ptr_ingress`` to ``ptr_ref``, ``ptr_chk``, ``ptr_ord``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``slot_valid`` pulses in ``c1`` of every slot. ``slot_gen`` marks a
generated-cancel slot, which has no message and no lookups. ``fmt_valid``
pulses in ``c9`` of every slot with ``fmt_void`` (the slot was abandoned
because a beat came late, and will come back as a new slot) and
``fmt_reason`` (0, or the lowest of codes 0x01 to 0x08 that applies, where
0x08 is only for an uncorrectable error in the inbound sequence or session
entry). ``ptr_ingress`` computes bad session from the range and from
``ses_enabled`` and ``ses_error``.

Reference lookups (``ptr_ref``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ses_*`` is valid in ``c4`` (``ses_valid`` pulses). ``ses_account`` is the
account field of the entry, and an entry whose account is at or above
``NUM_SESSIONS`` is reported not enabled. ``ses_account_ok`` is set when the
entry read without an uncorrectable error and its account is below
``NUM_SESSIONS``, whether or not it is enabled. ``ses_interval`` and ``ses_burst`` are the throttle interval and burst. ``lim_*`` is valid
in ``c7`` and holds the instrument entry (with ``ins_in_range`` for the index
check) and the account entry of the session's account. Every ``*_error`` is
an uncorrectable error in that entry.

``fbs_req_valid`` with ``fbs_session`` asks for a session entry of the
active bank; ``fbs_rsp_valid`` returns it exactly three cycles later. ``ptr_fb``
raises the request only in read cycles (even), while the order stream reads
the session table in ``c1`` (odd), so the two never meet on the one-port
session table.

Kill and reject-new (``ptr_chk`` to ``ptr_ctl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``c15`` ``ptr_chk`` drives ``kq_session`` and ``kq_account``; ``ptr_ctl``
returns the ``kq_*`` bits combinationally from its registers, and
``ptr_chk`` registers them at the end of ``c15``.

Order op (``ptr_chk`` to ``ptr_exp`` and ``ptr_ord``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``op_valid``, ``op_kind``
     - ``c12``; new, cancel or replace
   * - ``op_session``, ``op_account``, ``op_clord``
     - Key and owner
   * - ``op_instrument``, ``op_side``
     - Instrument index and side (1 sell)
   * - ``op_price``, ``op_quantity``, ``op_notional``
     - Price, quantity (new total for replace) and their product
   * - ``op_credit_thr``
     - Credit limit of the side minus ``op_notional``, or 0 when the
       notional exceeds the limit (``ptr_chk`` then fails credit itself)
   * - ``op_position_thr``
     - Signed: maximum long minus quantity for a buy, maximum short minus
       quantity for a sell

``ptr_exp`` answers in ``c15``: ``exp_credit_ok`` is open + executed of the
side at most ``op_credit_thr``; ``exp_position_ok`` is, for a buy, executed
net + open buy at most ``op_position_thr``, for a sell open sell − executed
net at most ``op_position_thr``; ``exp_full`` is no position way for a new
key; ``exp_error`` is a poisoned exposure or position value, or a key not found
while a candidate position way's key is unreadable. Cancels make no
exposure change and report ok.

``ptr_ord`` answers in ``c15`` with ``ord_status`` (ok, duplicate, unknown,
pending, mismatch, too small, full) and ``ord_error``.

In ``c16`` ``commit_valid`` with ``commit_accept`` tells both tables whether
to apply the op. On accept, ``ptr_exp`` adds ``op_notional`` to the side's
open notional and ``op_quantity`` to the side's open quantity, allocating the
position way if needed. ``ptr_ord`` inserts a new order (pending new), or
marks pending cancel, or marks pending replace with the new terms.

Feedback ops (``ptr_fb`` to ``ptr_exp`` and ``ptr_ord``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``inc_*``, ``rel_*`` and ``match_*`` are valid-ready requests. The table unit
raises ``*_ready`` in the read cycle in which it issues the op. Priority in
each table is fixed: the order op at ``c12``, then increase (``ptr_exp``) or
match (``ptr_ord``), then release, then scrub or walker, then host. The
increase adds ``inc_notional`` to executed notional of the side and
``inc_quantity`` to executed net (subtracts for a sell), allocating the
position way if needed. The release subtracts ``rel_notional`` from open
notional and ``rel_quantity`` from the side's open quantity, saturating at
zero.

``ptr_fb`` raises ``inc_valid`` and ``match_valid`` in the cycle after the
frame's last beat, once the frame has passed its checks. The increase issues
in the first read cycle after the last beat that carries no order op. The
match needs its key lookup before the data read, so ``ptr_ord`` issues it in
the first such read cycle at or after ``fL + 3``.

The match result ``mres_*`` is the order entry as it was before the match
(``mres_found`` clear if the key is absent), ``mres_applied`` tells whether
the change was allowed by the order's state, and ``mres_valid`` pulses four
cycles after the match issued. Results come back in issue order.
``ptr_fb`` computes the release from the result and raises ``rel_valid``.

Host table ops (``ptr_ctl`` to every unit)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``host_req_valid`` pulses for one cycle with the table, operation, index,
key and data. Only the unit that owns the table takes it (``ptr_ord`` takes
the order and the order-key tables); it holds it in a
one-entry register, runs it through the table's pipeline at the lowest
priority, and pulses ``host_rsp_valid`` with ``host_rsp_status`` and
``host_rsp_data``. ``ptr_ctl`` issues no other request until the response.
``host_req_valid`` comes from a flop set by the ``TBL_CMD`` write, and every
unit registers the request before it acts on it, so no host op reaches a
table before two cycles after the write. ``ptr_ctl`` lowers its busy flop
after the response and also refuses commands in the first cycle that it is
low. APB read data is registered in the setup cycle, so a ``TBL_STATUS``
read that completes in that cycle still returns busy.
A swap is sent with the table code of any reference table and answered by
``ptr_ref``. A request for a table a unit does not own is ignored by it.

Table ownership: session, instrument and account (``ptr_ref``); inbound
sequence (``ptr_ingress``); throttle (``ptr_chk``); exposure and position
(``ptr_exp``); order and order key (``ptr_ord``); feedback sequence
(``ptr_fb``); exchange and client sequence (``ptr_egress``).

An invalidate in ``ptr_ord`` reads the data slot for its key, looks the key
up, then deletes through the lookup record like a feedback match. A clear
way looks up the named bucket in the auxiliary record and then issues one
data op, which reads the slot the way named at issue. At X1 it takes the
slot from the way as the record shows it then, after every older key write.
A way changed since the issue was changed by one of the two ops ahead, so
the entry of its new slot is in a forwarding register. At X2 the record
writes the way empty, and the data op writes the slot empty and frees it
when the entry was valid.

Faults (every unit to ``ptr_ctl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit drives one ``fault`` bus: valid, global, word count, cause, table,
account and entry fields (``PTR_FAULT_*`` in the definitions header), valid
for one cycle per event. A unit that can raise two events in one cycle
queues them. One read raises at most one ECC event, whatever the number of
words it corrected, and the word count of an ``ECC_SINGLE`` event says how
many. That cause is only counted, and ``CNT_ECC_SINGLE`` adds the word
count. Every other cause is logged and sets reject-new of the account, or of
the global scope when the global bit is set.
``ptr_ctl`` sets the reject-new bit in the cycle after the event.

``ptr_ctl_errlog`` adds the word counts of all seven buses into
``stage_singles_reg`` in the cycle after they are seen, and
``ecc_single_count_reg`` takes the sum in the cycle after that.
``prdata_reg`` samples the counter in the setup cycle of an APB read, so a
count on a bus in cycle ``F`` shows in every read set up in ``F+2`` or
later. For a table read in cycle ``A``, the event reaches its unit's bus as
follows when nothing waits ahead of it:

.. list-table::
   :header-rows: 1

   * - Unit
     - On the bus
     - Queue in front of the bus
   * - ``ptr_chk``
     - ``A+2``
     - None
   * - ``ptr_ingress``
     - ``A+3``
     - None
   * - ``ptr_egress``
     - ``A+3``
     - One four-entry queue per table, exchange table first
   * - ``ptr_ref``
     - ``A+4``
     - Four-entry queues for the lookups and for the other reads of each
       table, lookups first, then session, instrument and account
   * - ``ptr_exp``
     - ``A+5``
     - A queue each for position full, exposure and position ECC events
       (two, two and four entries), served in that order
   * - ``ptr_fb``
     - ``A+5``
     - One eight-entry queue
   * - ``ptr_ord``
     - ``A+7`` for the order data, sooner for the other tables
     - A four-entry queue for each of six sources, served round robin

The longest path is that of ``ptr_ord``. Its order-data pipeline raises
the event in ``A+5``, and ``ptr_ord_faults`` serves each nonempty queue at
least once in six cycles, so an event with three ahead of it is on the bus
by ``A+30`` and in the counter by ``A+32``. That is the bound of the
specification. The other queues wait less at the rated traffic, because
``ptr_ref`` serves at most four lookups in eight cycles ahead of its other
reads and each table pipeline of ``ptr_exp`` raises at most one event in
two cycles.

Mass cancel (``ptr_ctl``, ``ptr_ord``, ``ptr_egress``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ptr_ctl`` checks an ``MC_CMD`` write and, when it is well formed, sets
the kill of the scope and pulses ``mc_valid`` with ``mc_scope`` and
``mc_index`` in the cycle after the write. ``ptr_ord_walk`` holds the
pending scopes in flops: a request bit and a clean bit for every session,
every account and the global scope. In the cycle after ``mc_valid`` the
scope's request bit is set and its clean bit cleared.

The walker issues one data op on the next slot in every spare read cycle,
so passes follow each other without a gap. At X2 of a walker op,
``ptr_ord_walk`` looks up the session and the account of the entry in the
request bits. The op marks the order pending cancel and pushes it onto
``gc_push_*`` when the entry is valid, not poisoned, not closed, has no
request pending, is in a pending scope and ``mark_room`` holds.
``mark_room`` is ``gc_room`` less the pushes of the last three cycles, which
do not show in it yet. ``gc_push_scope`` is session when the session's bit
is set, else account when the account's bit is set, else global. In the
same cycle the op decides whether the order counts as open, and if it does
it clears the clean bits of its session, its account and the global scope,
whether or not they are pending. A poisoned entry that may hold an order
clears every clean bit.

X2 of the op on slot ``NUM_ORDERS`` − 1 ends a pass. Every scope whose
request and clean bits are both set, which that last op did not find open
and which has no ``mc_valid`` in that cycle, is done and loses its request
bit. Every scope still pending, including one whose ``mc_valid`` comes in
the boundary cycle itself (an ``MC_CMD`` written the cycle before), has its
clean bit set for the next pass. The first ops of the next pass may issue
before this X2, but they reach their own X2 two cycles after it at the
earliest, when the request bit of such a scope is already set, so they see
every scope the pass is counted for. A scope whose ``mc_valid`` comes after
the boundary has its clean bit cleared and waits for the pass after. The
kill of a scope stops orders at ``c15``, and an order accepted just before
it is inserted at its ``c16``, no later than the cycle after the write, so
it is in the table before any op of the scope's first pass reaches X2.

The request bits go to ``ptr_ctl`` as ``mc_session_pending``,
``mc_account_pending`` and ``mc_global_pending``, which it reads like the
kill arrays. ``ptr_ctl`` adds the scope of an ``mc_valid`` still in flight,
so that a pending bit and busy show from the cycle after the write.
``mc_done`` pulses in the cycle after a boundary that finished at least one
scope, together with the cleared request bits, and ``ptr_ctl`` sets the
mass-cancel interrupt from it.

The age queue keeps the data slot of every request in a second RAM beside
the request words (``NUM_ORDERS / 2`` words of ``SLOT_W`` bits, SECDED
coded), written only by pushes and read with the request word. When the
queue drops a request unanswered (expiry, or a request word found lost by
a read or by the scrubber), it raises the fault as before and pushes the
slot and the queue index onto a 16-entry expiry FIFO. A slot word with an
uncorrectable error makes the request lost with no expiry entry. The FIFO
issues an expiry op in read cycles that carry no order op or feedback
match, ahead of host ops and the walker. The op writes only when the order
still has a request pending with that same queue index valid. It sets bit
31 of the state word (expired, hidden from host reads) and clears the
queue index's valid bit, so a late answer never marks a queue word that a
newer request has taken. Every answer that clears the pending request also
clears the expired bit, and the walker counts an order with a request
pending and the expired bit set as not open.

Requests enter the queue with the admission slots of client frames and
generated cancels, one per 8 cycles on average, and at most eleven more can
bunch up (the eight-entry generated-cancel queue and three marks in flight).
So the FIFO never receives more than ``W/8 + 12`` entries in any ``W``
cycles, while it issues at least one op every 4 cycles, because the order
op and the match take at most one read cycle each in 8. It never holds more
than 14 entries, and an expiry op issues within about 60 cycles of its
fault. The checker asserts that the FIFO is never full.

While ``AGE_TIMEOUT`` is 0 the queue is held empty: the read pointer is set
to the tail, the count to 0 and the head registers are cleared in every such
cycle, and no push is taken. Orders whose requests are dropped in this way
keep their queue index valid, and the queue later hands that index to a
newer request. An answer therefore marks a request only when it is held and
its slot is the answering order's data slot. A head register compares the
slot it holds. For a word still in the RAM, the slot is read in the mark's
own read cycle in place of the read ahead, and the answered bit is written
in the next read cycle, or in the write cycle after it when another mark
takes that read cycle.

Payload buffer
--------------

The payload buffer of ``ptr_egress`` holds eight slots of eight beats. It is
kept in two copies, one for each output stream, and each copy is a
``ptr_regfile`` of 64 words of 64 bits, so it is one ``fakeregfile_64x64``
macro. Every ``pay_*`` beat is registered in ``ptr_egress`` and written one
cycle later to word ``8 × slot + beat`` of both copies. The register keeps
the macro's write port off the unit's input ports, whose hold budget is
shorter than the macro's hold time. A stream reads only its own copy, and because the read data is
registered, it addresses the beat that it will pass to its skid buffer in
the next cycle. That beat is beat 0 of the next message when the stream
loads one, the following beat when the skid buffer takes the current one,
and the current beat again while it stalls. The first beat therefore reaches
the skid buffer in ``c23``, and the stream sends one beat per cycle while
``tready`` stays high.

A stream does not read for a generated cancel, which has no payload. A slot
is written only between its allocation and ``c9``, and read only after its
outcome and before it is freed, so a read never meets a write of the same
word.

The reject built for the client needs the message type from beat 0 and the
sequence number from beat 1 in ``c18``, while both read ports belong to the
streams. ``ptr_egress`` therefore copies these two fields into registers per
slot as the beats are written.

.. list-table::
   :header-rows: 1

   * - Stream
     - Payload copy
   * - ``m_exch``
     - ``u_egress.g_payload[0].u_regfile``
   * - ``m_client``
     - ``u_egress.g_payload[1].u_regfile``

Word ``A`` of a copy is ``<copy>.g_macro.u_macro.mem[A]``.

Table pipelines
---------------

The exposure, position, order key and order data tables each have one
read-modify-write pipeline. An op reads in a read cycle ``A``, gets data in
``A+1``, is corrected in ``A+2``, merges and checks in ``A+3`` (X1), commits
in ``A+4`` (X2) and writes in the write cycle ``A+5``. One op enters every
two cycles, so the ops whose writes land after a given op's read are exactly
those issued two and four cycles before it. The op issued four cycles before
has already written when the younger op merges, so each op's result is kept
in a forwarding register for two cycles after its write. The merge takes the
youngest matching forwarding register, else the corrected SRAM word. The
poison bit of the chosen source travels with the value, and only a restore
clears it.

In the exposure table the op issued four cycles before writes in the younger
op's read-data cycle, and the younger op takes the written value in that
cycle, in place of the SRAM word, into the register that holds its decoded
words. A register that only one cycle reads then loads in every cycle,
without an enable. These are the decoded words, which only the merge reads, the X1
results, which only X2 reads, the write-back value, which only the write
cycle reads, and the host response, whose outputs are zero outside its
cycle. Neither pipeline carries the host data of a write or restore.
``ptr_exp`` holds the request from its arrival until the response, and only
one host op is outstanding at a time, so X1 takes the data straight from
that register. The exposure table answers a host op from its write-back
register, which holds the entry as read for a read or snapshot and the entry
written for a write or restore. The init sweep clears the write data ahead
of the encoders, because zero data encodes as the zero code word.

These rules were model-checked before the RTL was written, with the Murphi
models in ``formal/murphi`` (``make model``). ``table_pipeline.m`` runs the
pipeline cycle by cycle with two entries, an order op in its fixed slot with
a free commit decision, increases, releases, scrub and restore in the other
read cycles, and double-bit errors landing in the SRAM at any time. It
checks that every op's merged value equals the serial application of every
earlier committed op, and that poison is never lost. Its first run found that
forwarding only from the ops still in the pipeline misses the op issued four
cycles earlier, which is why results are kept past the write. The model
leaves out the real arithmetic (values saturate at 2), table indexing and
hashing, and the second table. ``order_protocol.m`` runs one client order key
between the gate and an exchange that may accept, reject, fill in parts and
cancel on its own, with requests and answers in order-preserving channels and
a mass cancel. It checks that feedback always finds an order in a state that
allows it, that open exposure never goes below zero and returns to zero when
the order ends, that with nothing in flight the gate agrees with the
exchange, and that a completed mass cancel leaves nothing live. Its first run
showed that an exchange cancelling an order on its own while the gate's
cancel was in flight leads to an exchange reject that matches nothing; the
cancel-ack's kind byte now tells the two apart. It leaves out sequence
numbers, fills at a price other than the order's, and more than one key.

The position table keeps each way of a bank in its own ``ptr_ram`` under one
``ptr_ram_ways``, so that a write touches only the ways that must change. An
op decodes the key word of each of its eight candidate ways and the data
words of one way only. In the read-data cycle ``A+1``
``ptr_exp_position_keys`` decodes the eight key words, compares each with
the op's key and sorts it as clean, corrected, newly uncorrectable, stored
poison with a readable key, or the unknown-key marker. It then picks the
op's data way, which is the way whose SRAM key matches (or, for a scrub op,
the way the walk names), and passes that way's six data words on still
encoded. Six decoders correct them in ``A+2``. A free way that an op
allocates is never decoded, because the op writes it whole.

The unknown-key marker is stored poison whose key word holds only the valid
bit and bit 30, and it is written with zero data words. It stands for a key
that can no longer be read. A marker or a newly uncorrectable key word is
occupied, never hits and names no owner. When such a way is among the eight
and the op's key is not found elsewhere, the op fails closed and allocates
nothing. An order then gets ``exp_error``, an increase is treated as finding
no position way, a host read or snapshot answers status 4 and a release
changes nothing. A host write is the exception, because it takes the first
such way (bank 0 first, then the lowest way) and so clears the marker.

In ``A+2`` the op also merges the ops issued two cycles earlier (at X2) and
four cycles earlier (just written). Each keeps a forwarding record from X2
until that merge. The record holds the op's sets, its chosen way and
whether it writes it, the new way (key, valid bit, poison and fields) and
the one way it marks. A way that one of them writes takes its match,
occupancy, poison and fields from the record, the younger op first. A way
that one of them marks takes the marker state. Neither kind is counted,
reported or written back by the younger op. Every other way keeps what the
op's own read found. With no hit, the op allocates the first free way of
the less loaded bank, bank 0 on a tie.

The merge is built for both outcomes of the order commit of the op at X2,
and ``commit_accept`` picks one just ahead of the registers, because the
accept arrives too late in the cycle to pass through the merge and a late
select keeps every result and ECC event in its own cycle.

At X2 the op names its chosen way, which is the hit, the allocated way or
the scrub way. It writes that way when it applies, or when its own read of
that way corrected a word or found an uncorrectable data word, and then
with the value as read. It writes the marker into at most one way, the
newly uncorrectable key word that it reports. One set of seven encoders
makes the chosen way's code words in the write cycle, and the marker is a
constant. No copy of the sets is carried, because the new way is held from
X2 until the merge of the op four cycles younger. The init sweep writes the
new-way path, cleared, into every way.

An op counts the corrected words that it reads from SRAM and uses. These
are the key words of the ways that no op ahead writes or marks, and the
data words of its data way when no op ahead writes it. A corrected key word
of a way the op does not write stays in the SRAM and is counted again by
the next op, until the scrubber or a write of its way rewrites it. An op
reports one uncorrectable word at most. An uncorrectable data word of its
data way comes first, with the way's owner, or with the global bit when the
way is free or a marker. A newly uncorrectable key word comes next, with
the global bit and its place, and is written as the marker. Any other
uncorrectable key word is left as it is and still fails ops closed, and the
next op that reads it reports it.

A scrub op reads one way, and the walk steps through the four ways of bank
0 and then of bank 1 at each set. A pass takes 16,384 ops at the default
sizes, which is 262,144 cycles at one op every 16 cycles, a quarter of
2^20. The scrub op uses that way's seven words and ignores the other seven
key words. It corrects and writes back a single-bit error, writes a valid
way with an uncorrectable data word as stored poison, writes a free way or
a marker with an uncorrectable data word clean (the marker stays a marker),
and writes a newly uncorrectable key word as the marker.

A single-bit error on top of stored poison gives a syndrome of weight 4
or 6, which the decoder can't tell from a double-bit error in a clean word.
Such a key word is treated as newly uncorrectable, so a poisoned way loses
its key and becomes a marker, and a marker is reported again.

The checker follows the ways of the first sets in a shadow model. It
asserts that the merged view of every op matches the model
(``position_forwarding``), that no way other than the chosen way and the
marked way is written (``position_write_chosen_only``), and that a way
written as read holds the value that the last op left
(``position_clean_write_current``).

The order key table is read ahead of its data op, because the lookup names
the data slot. A lookup reads one bucket in every bank into one of five
records: two for order slots, two for feedback matches and an auxiliary one
for host commands and the walker. The key port grants one lookup per read
cycle, to a match, then an order slot, then a host command, then the
walker. An order slot looks up in ``c4`` (``c6`` when a match takes
``c4``), commits at ``c16`` and writes in ``c17``. Every code word of a
bucket is its own macro column with its own write enable, so a key write
touches only the words it changes. The key table decodes all 32 words of
the four buckets and searches them for the key of the lookup once, in the
cycle after the lookup, because duplicate detection and placement need
every way.

A record keeps the result of each way (key match, way taken, poisoned way
that could hold the key) and the slot of the matching way, but no key
words. The auxiliary record also keeps the way a clear names.

At X2 the committing record passes its search results to one write stage
shared by all five. In the following write cycle the stage writes both
words of each way the op changes. A filled way is built from the record's
key and the supplied slot and encoded by the stage's two encoders, and an
emptied or cleared way is written as the zero code word. The stage writes
nothing else, so a word that the lookup of an order slot or a match
corrected stays in the RAM until the walker rewrites it. The least loaded
bank and its lowest free way are picked once, in the write stage, from the
taken ways of the committing record.

A lookup of the auxiliary record (the walker, an invalidate or a clear way)
writes every word it corrected back in the cycle after the lookup, straight
from the decoders. The check bits come without an encoder: a word whose
data bit flipped keeps its stored check bits, and any other correctable
word takes the check bits that the decoder computed from its data. That
write cycle must be free, so the auxiliary record is not granted a lookup
in a read cycle in which a record commits. A walker visit that misses the
port goes on without its bucket, which the next visit reads.

A key write that lands on a held bucket fills or empties ways in the
record's state. A filled way is taken, and it matches when it holds the
record's own key, in which case the record takes the slot from the write.
An emptied way is free and matches nothing. The write leaves every other
word of the bucket as it was, so the state of those ways stands. The search
results come from the held state and never include the words being
loaded, because no op reads a record in the cycle after its lookup. The
hit and its slot, read at the issue, and the ways read at the commit are
taken as held, because ops issue and commit in read cycles and no key write
is then in progress. The results read at X1 (a poisoned way that could hold
the key, a full set of buckets, the way a clear names) include the write in
progress. A write-back of the auxiliary record changes no way, and the
other records already hold its words as corrected, so they do not follow
it.

A lookup raises at most one ECC event, from the words it loaded that no
write replaced in the load cycle, leaving out the two words of the way a
clear rewrites. Any uncorrectable word makes it an uncorrectable-error
event, which names the lowest such bank, its bucket and the ways of that
bucket that hold one. Otherwise a lookup of an order slot or a match counts
the corrected words of the way that holds its key, and an auxiliary lookup
every corrected word.

Tables
------

Every word is 32 data bits with seven check bits. Entries of several words
are read and written in one access across parallel macros.

.. list-table::
   :header-rows: 1

   * - Table
     - Unit
     - Entries (default)
     - Words
   * - Inbound sequence, feedback sequence
     - ptr_ingress, ptr_fb
     - 1,024
     - 1
   * - Throttle
     - ptr_chk
     - 1,024
     - 2
   * - Exchange and client sequence
     - ptr_egress
     - 1,024 each
     - 1
   * - Session
     - ptr_ref
     - 1,024 x 2 banks
     - 2
   * - Instrument
     - ptr_ref
     - 16,384 x 2 banks
     - 4
   * - Account
     - ptr_ref
     - 1,024 x 2 banks
     - 8
   * - Exposure
     - ptr_exp
     - 1,024
     - 8
   * - Position
     - ptr_exp
     - 2 banks x 2,048 sets x 4 ways
     - 7 per way
   * - Order key
     - ptr_ord
     - 4 banks x 4,096 buckets x 4 ways
     - 2 per way
   * - Order data
     - ptr_ord
     - 32,768
     - 8
   * - Free-slot list, age queue
     - ptr_ord
     - 32,768 and 16,384
     - 1 and 2

Every ``ptr_ram`` picks its storage from its depth and its size in bits when
it is elaborated:

.. list-table::
   :header-rows: 1

   * - Depth (words)
     - Size (bits)
     - Storage
   * - Any
     - 1,024 or less
     - Flops
   * - Up to 64
     - Over 1,024
     - Columns of ``fakeram7_64x21``
   * - 65 to 256
     - Over 1,024
     - Columns of ``fakeram7_256x32``
   * - Over 256
     - 4,096 or less
     - Flops
   * - Over 256
     - Over 4,096
     - Rows and columns of ``fakeram7_2048x39``

One small macro takes far less area than 1,024 flops and their read
multiplexer, so arrays of up to 256 words use a macro from 1,024 bits up.
The 21-bit macro pads the table widths of 39, 78 and 312 bits by at most
6 bits, and the 32-bit macro pads them less than the 34-bit one. At the
minimum sizes each of the four sequence tables takes two ``fakeram7_64x21``
macros. Every macro shows read data the cycle after ``en`` with ``we`` low, as the
flops do, and its Liberty gives the same 218 ps clock to output and 50 ps
setup as ``fakeram7_2048x39``. The read data is not defined after a write
cycle.

A ``ptr_ram`` can split its word into ``WRITE_PARTS`` equal slices, each
with its own bit of ``we``. A write then enables only the macro columns of
the slices it writes, because the macros have no write mask. Slices that
do not fill whole columns keep the array in flops. The order key banks use
one slice per code word, and at every supported size their 2,048-word
macros give each code word a column of its own.

Sequence tables
---------------

The four per-session sequence tables share one engine, ``ptr_seq_engine``.
The owning unit keeps the RAM, the SECDED coders and the message timing,
and the engine does the rest: the init sweep, the port arbitration, host
reads and writes, and the scrub walk. ``ptr_egress`` runs both outbound
tables from one engine, so a scrub read visits the same index of both.

A message reads its entry and writes the same entry a few cycles later. The
port goes, in this order, to the init sweep, the message read, the message
write, a scrub write-back, a host op and a scrub read. A host op or scrub
read starts only in a cycle that the unit allows, and takes three cycles:
read, decode and check.

.. list-table::
   :header-rows: 1

   * - Table
     - Message read
     - Message write
     - Background op may start
   * - Inbound sequence
     - ``c2``
     - ``c9``
     - Odd cycles other than ``c7`` and ``c9``
   * - Feedback sequence
     - First read cycle after the frame passes its checks
     - Three cycles after the read
     - Write cycles with no frame waiting or in flight
   * - Exchange and client sequence
     - ``c17``
     - ``c20``
     - No outcome in ``c17`` to ``c20``

A table stores the number minus one, so the zero word of the init sweep
reads as 1. Host writes subtract one and host reads add one. A host write
that lands on an entry between a message's read and its write cancels the
message's write, so the host value is kept. In the check cycle a scrub or
host read writes back a corrected word, or the raw data of an uncorrectable
one with new check bits, so that each uncorrectable entry is reported once.
A message access in that cycle takes the port and the write-back is dropped,
and the scrubber finds the error again on its next pass.

An error found by a message read is reported with the account of that
message, and one found by a scrub or host read with the global bit set.

.. list-table::
   :header-rows: 1

   * - Table
     - Account of a message read
     - Event leaves
   * - Inbound sequence
     - ``ses_account`` in ``c4``, global when ``ses_account_ok`` is clear
     - ``c5``
   * - Feedback sequence
     - The frame's session lookup (a frame with a bad session never reads
       the table)
     - Three cycles after the read
   * - Exchange and client sequence
     - ``out_account`` in ``c17``, global when ``out_account_ok`` is clear;
       for a generated cancel the order's account from the cancel queue
     - ``c20`` or later, through a four-entry queue per table

A message read and a scrub or host read can meet on one entry in adjacent
cycles, before either writes it back. The engine marks a read of the same
unwritten word as the read before it, and when that read already found the
error, the later read raises no event. Each bad word is then reported once,
by whichever read decoded it first.

``ptr_ingress`` waits for the session entry, so its event leaves one cycle
after the decode. Its order events then fall in odd cycles and its scrub
events, raised one cycle after the scrub check, in even cycles, and the two
share one fault register.

The throttle table of ``ptr_chk`` has a port of its own. A slot reads its
entry in ``c4`` and writes it in ``c17``. A slot 8 to 12 cycles behind
another of the same session reads before that write lands, and takes the
written value in ``c5`` to ``c9`` in place of its read. A scrub or host read
uses a read cycle that no slot takes, and writes a corrected entry back two
cycles after its decode, or four when a slot write takes that cycle. Each
counted corrected word is remembered with its entry until a write to the
entry lands, and a read of a remembered entry counts only its other words.
Two slot reads and one scrub or host read can wait for their writes at
once, so three records are kept.

Scrub
-----

Every table has a scrubber that reads one entry at a time in cycles its
table leaves free, corrects a single-bit error by writing the entry back
through the table's one ordered write path, and handles a double-bit error
as the specification's error table says. A write-back is dropped when a
newer write to the same entry comes first, so a scrubber never restores an
older value. The paces below are set in the RTL, so that a pass at the
default sizes stays far inside 2^20 cycles under full traffic.

.. list-table::
   :header-rows: 1

   * - Table
     - Pace
   * - Session, instrument, account (both banks)
     - One read per table every 4 cycles, alternating banks
   * - Inbound, feedback, exchange and client sequence; throttle
     - One entry every 64 cycles or less
   * - Exposure, position
     - One op per table every 16 cycles, in spare op slots; a position
       scrub op reads one way
   * - Order data and key buckets
     - The walker, in spare op slots
   * - Free-slot list, age queue
     - One word every 16 cycles, in idle RAM cycles; a double-bit error in a
       live word is written back as a lost marker that the head skips

The reference tables store a reported uncorrectable session or account
word as a marker: the encoding of 0x6C3A95E1 with check bits 0 and 1
inverted. It decodes as a double-bit error, and scrub, copy and host reads
compare every word with it and report only other uncorrectable words. A
copy that reports an error in its source entry queues a repair of that
entry, which rewrites it as the marker. The queue holds four entries, and a
copy read issues only while a slot is free for it, so no repair is lost.
The scrubber skips both banks while a copy runs, because the copy reads
every source entry and rewrites every shadow one.

A lookup that corrects a word, or that finds an uncorrectable instrument
word, queues a repair of its entry. The repair is the first op in the
table's issue order. It reads the entry again after every older write to
it, and writes back the corrected word (or the disabled instrument entry)
through the ordered write path. A repair that finds the word already
rewritten writes nothing. A lone repair waits for queue and fault room like
any other op. While two or more repairs wait, the table issues nothing
else, and the repairs need no fault room because a repair raises no check
fault.

The repair queue holds four entries and never fills. Once a second repair
waits, only the writes already in the write path (at most four) and the
table's own lookups stand before the oldest repair, so it issues within
seven cycles. The session table is looked up at most once in an odd cycle
(order) and once in an even cycle (feedback) in any 8 cycles, so one more
request can arrive in that time and at most three repairs wait. The
instrument and account tables are looked up at most once in 8 cycles and
hold at most two. The bound checker ``ptr_ref_repair_checker`` asserts that
a table never holds four.

A lookup, scrub, copy or host read that counts a corrected word leaves a
record of its entry (bank, index and counted words) until a write of the
entry lands, and a later read of a recorded entry counts only the words the
record lacks. A repair or copy repair that finds nothing to write drops the
record. Records are matched in the check stage and cleared one cycle after
the write, so that a read issued just before the write still finds its
record. Each record stands for a waiting lookup repair (at most three), a
waiting copy repair (at most four), an op in the read or check stage or a
queued write (at most four together), a host write that dropped a
write-back, or a write of the last cycle, so a table keeps 13 records and
``ptr_ref_repair_checker`` asserts that a new record always finds a free
one.

``make scrub`` measures the time to correct an error planted at the end of
every table and bank at the default sizes.

Backdoor paths
--------------

Tests plant ECC errors by flipping bits of stored code words. Every table is
a ``ptr_ram`` (the position table a ``ptr_ram_ways``) whose word holds its
39-bit code words side by side, column
``C`` in bits ``39C + 38`` to ``39C``. A flop-built ``ptr_ram`` keeps word
``A`` in ``<ram>.g_flop.mem[A]``. A macro-built one with macros of ``D``
words and ``W`` bits keeps bit ``B`` of word ``A`` in bit ``B % W`` of
``<ram>.g_macro.g_row[A / D].g_col[B / W].g_cell.u_macro.mem[A % D]``, and
the pad bits above the top of the word are zero. The testbenches reach every
RAM through ``dv/common/ram_backdoor.py``, which reads the geometry from the
build and presents the ways of a ``ptr_ram_ways`` side by side as one word.
Bits 31:0 of a code word are the data and bits 38:32 the check bits.
The RAMs under ``ptr_top``:

.. list-table::
   :header-rows: 1

   * - Table
     - ``ptr_ram`` instance
     - Index and columns
   * - Session, instrument, account
     - ``u_ref.u_session``, ``u_ref.u_instrument``, ``u_ref.u_account``,
       then ``.g_bank[b].g_row[i / 2048].u_ram``
     - Entry ``i % 2048`` of bank ``b``; one column per data word
   * - Inbound sequence
     - ``u_ingress.u_seq.u_ram``
     - Session; the stored word is the expected number minus one
   * - Throttle
     - ``u_chk.u_throttle.u_ram``
     - Session; two columns, ``TAT`` low and high
   * - Exposure
     - ``u_exp.u_exposure.u_ram``
     - Account; eight columns in the order of the table window
   * - Position
     - ``u_exp.u_position.g_bank[b].u_ram``, a ``ptr_ram_ways`` with way
       ``w`` in ``.g_way[w].u_ram``
     - Set; column ``7 × way + word`` across the ways
   * - Order data
     - ``u_ord.u_pipe.u_ram``
     - Data slot; one column per word
   * - Order key, free-slot list, age queue
     - ``u_ord.u_keys.g_bank[b].u_ram``, ``u_ord.u_free.u_ram``,
       ``u_ord.u_age.u_ram``
     - Bucket (columns ``2 × way + word``), list position, queue position
       (column 0 the request, column 1 its data slot)
   * - Feedback sequence
     - ``u_fb.u_sequence.u_table``
     - Session; the stored word is the expected number minus one
   * - Exchange and client sequence
     - ``u_egress.u_seq.g_table[s].u_ram``, ``s`` 0 for ``m_exch`` and 1 for
       ``m_client``
     - Session
