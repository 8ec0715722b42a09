Design review
=============

The plan was reviewed twice before design work by working concrete cases
through it, with only the requirements and the plan at hand. The Murphi
models of ``formal/murphi`` then checked the order protocol and the table
pipeline, and two more faults came out of them. The plans for serving many
mass-cancel scopes at once, for decoding one way per position op and for
taking the words out of the order-key records were reviewed in the same
way, and their findings are the last rows of the table. The table lists
every case that held against the plan, what was changed, and the test or
run that covers it now. Where the covering test fails, the README's
known-issues list says so.

Top-level tests are named by their pytest id in ``dv/top/test_top.py`` and
``dv/top/test_faults.py``, unit tests by their cocotb name in ``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 32 8 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Every order is accepted and ``m_exch`` is busy every cycle. A
       generated cancel committed between two forwards pushes every later
       forward to ``c32`` and beyond. After backpressure fills the payload
       buffer, the next order leaves at ``c56`` with ``tready`` high.
     - High
     - Admission claims the ``c24`` window on both streams and waits until
       both will be free. Generated cancels take admission slots and
       alternate with input frames.
     - ``backpressure_release[min]`` (c24 on every message after long
       backpressure); ``mass_cancel_load[min]`` in ``test_faults.py`` (c24
       on every outcome through a mass cancel at line rate)
   * - A sell order resting at 100 is filled 1,000 at 110. An order arriving
       one cycle after the fill is checked before the fill is applied and is
       accepted, and the account ends over its credit limit. An unapplied
       release is conservative, but an unapplied fill at a better price is
       not.
     - High
     - A fill's increase is applied early, from the message fields and the
       session's account. The order's check comes after every increase of a
       fill whose first beat is at most two cycles after the order's.
     - ``fill_order_sweep[min]`` (offsets −24 to +24 cycles near the credit
       limit)
   * - A double-bit error in an exposure word is read by a fill, which writes
       it back. An order forwarded from the fill's result sees a good value
       and passes its credit check on corrupt data.
     - High
     - A poison bit travels with every value in the pipeline and in the
       forwarding registers; only a restore clears it.
     - ``exp_poison_exposure``, ``exp_poison_position``;
       ``table_pipeline.m``; ``ecc_double_exposure[min]`` (order and fill in
       adjacent slots on the poisoned entry)
   * - A global mass cancel meets a bucket of four matching orders while the
       exchange stream has room for one cancel. Three orders are marked
       pending cancel and never sent, and the command completes with orders
       live.
     - High
     - Generated cancels have their own queue. The walker marks matches only
       when the queue has room for a whole visit and otherwise leaves them
       for its next pass; completion needs a pass with nothing left.
     - ord unit test of mass cancel with ``gc_room`` held at 0;
       ``mass_cancel_load[min]`` (one cancel and one notice per open order
       under held backpressure). Four matching orders in one bucket are not
       forced at the top level, because the test cannot choose keys by hash
   * - An account in reject-new is read by the host, 40,000 fills arrive, and
       the restore writes the old value back, losing them.
     - High
     - A snapshot starts a delta tracker on its entry, and a restore writes
       the host's value plus the tracked deltas in one op.
     - ``exp_poison_exposure`` and ``exp_poison_position`` (snapshot,
       traffic, restore); ``ecc_double_exposure[min]`` (snapshot, fills at
       full rate, restore, exact equality with the model)
   * - Buy 200 at 10, fill 60, replace to 100, a fill of 50 in flight, then
       the replace-ack: the old rule left open exposure at −100.
     - High
     - A replace-ack releases the old remainder and the new price times the
       smaller of executed and the new total, and deletes the order when
       executed has reached the new total.
     - ``replace_vs_executed[min]``; ``order_protocol.m``
   * - A client cancels an order that the exchange has just filled in full.
       The fill deletes the order, so the exchange's reject of the cancel
       matches nothing and the account goes into reject-new.
     - High
     - A fill or reject that would delete an order with a request pending
       closes it instead, until that request is answered.
     - ``cancel_replace_race[min]``, ``exchange_reject_new[min]``;
       ``order_protocol.m``
   * - An ack timeout expires one cycle after the walker passed the order's
       bucket; the walker finds it 65,535 cycles later.
     - High
     - An age queue in request order whose head is compared every cycle;
       answered requests are marked by their feedback op.
     - ord unit age tests; ``age_expiry[min]`` (reject-new 7 cycles after
       the timeout)
   * - ``m_client_tready`` is held low for 2^20 cycles and the walker, waiting
       for egress room, stops scrubbing while feedback keeps writing.
     - Medium
     - Scrub never waits for the egress; only mass-cancel marking is
       deferred.
     - ``scrub_period[max]`` (``make scrub``), with ``m_client`` held and
       feedback at full rate: every table corrected within 505,860 cycles,
       and each of the 21 planted errors counted once
   * - One hash over 8,192 buckets of four ways rejects about 20 percent of
       orders at the rated load, the first near 3,700 open orders.
     - High
     - Keys split from data: four key banks with their own hashes and 4-way
       buckets, least-loaded insertion, data slots from a free list.
       Positions use two banks and the less loaded set.
     - ord unit occupancy test (no table-full reject at ``NUM_ORDERS`` open
       orders with random and with sequential keys, with churn);
       ``exp_position_full``
   * - Global reject-new set by an error with no known owner can never be
       left, because only an account restore cleared reject-new.
     - Medium
     - A recovery command of global scope clears it.
     - ``recovery_rules[min]``
   * - The ref scrubber reads a shadow entry, the host writes it, and the
       scrubber's corrected write-back restores the old value, which a swap
       then makes live.
     - Medium
     - Every write to every table goes through that table's one ordered
       path, and a scrub write-back to an entry with a host write in flight
       is dropped.
     - ``host_write_vs_scrub[min]``
   * - ``tvalid`` drops for 20 cycles after beat 1 of an order. The checks
       run on stale price and quantity, and the output window opens with no
       payload.
     - High
     - A frame whose beats 1 to 7 do not arrive on time abandons its slot
       before any table changes and is replayed from a frame buffer as a new
       slot.
     - ``tvalid_gap[min]``
   * - The host restores an account's exposure entry, which cleared
       reject-new, and an order is accepted before the position entry is
       restored.
     - High
     - Restores no longer clear reject-new. A recovery command arms, and a
       later clear is refused unless a restore of the account completed and
       no new fault came since the arm.
     - ``recovery_rules[min]``, ``ecc_double_exposure[min]``
   * - The host lowers a limit by writing the shadow bank and swapping, then
       changes another entry in the new shadow and swaps again, which brings
       the old limit back.
     - High
     - After each swap the new active bank is copied into the shadow bank,
       and the swap completes only when the copy is done.
     - ``double_swap[min]``
   * - A mass cancel meets an order with a replace in flight. Skipping it
       leaves the replaced order live; cancelling it puts two answers on an
       entry that tracks one.
     - High
     - An order with a request pending is left for a later pass and
       cancelled once answered. The command completes only when no order of
       its scope is open.
     - ord unit mass-cancel tests with pending orders; ``order_protocol.m``;
       ``mass_cancel_late_answers[min]``
   * - Order 11 of a session is rejected, so ``m_exch`` carries 10 and 12 and
       the exchange engine sees a gap; a generated cancel has no number of its
       own.
     - High
     - Per-session next-number tables for each output stream, stamped as
       messages are committed.
     - Every top-level test: the model predicts bytes 8 to 11 of every output
       message (``line_rate_random[min]``)
   * - A snapshot is taken of position way W, W is freed and reused by
       another account, and the restore writes the first account's value over
       the second's.
     - High
     - A tracked way is never freed, position snapshots and restores are
       addressed by instrument and account, and the restore checks the key.
     - ``exp_host_ops``
   * - The exchange cancels an order on its own while the gate's cancel is in
       flight. The gate takes the cancel-ack as the answer to its cancel and
       deletes the order, and the exchange's later reject of the cancel
       matches nothing.
     - High
     - The cancel-ack's kind byte tells the exchange's own cancel (0) from
       the answer to a cancel request (2); an unsolicited cancel of an order
       with a request pending closes it.
     - ``order_protocol.m``; ``unsolicited_cancel[min]``; ord unit
       ``test_cancel_kinds``
   * - An op merges with the results of ops still in the pipeline only. The
       op issued four cycles earlier has already written its result after the
       younger op's read and is missed.
     - High
     - Each op's result is kept in a forwarding register for two cycles
       after its write.
     - ``table_pipeline.m``; ``exp_forwarding_distances``
   * - A double-bit error in the inbound sequence entry of one session, read
       by that session's next order, puts the global scope into reject-new.
       Every account's orders are rejected until the host clears it, though
       one account is affected.
     - Medium
     - The sequence tables report an error found by a message read with the
       account of the session entry that the message read, and a generated
       cancel with its order's account. The event is global only when that
       session entry is uncorrectable, or when the scrubber or a host read
       finds the error.
     - The ``seq_error_*`` cases in ``test_faults.py``
   * - A double-bit error in a feedback sequence entry that the scrubber
       finds is never written back, so it is logged again on every pass and
       fills the error log.
     - Medium
     - The four sequence tables share one engine, which writes back the raw
       data of an uncorrectable word with new check bits after a scrub or
       host read.
     - ``seq_error_scrub[min]``
   * - A double-bit error in a session or account entry stays poisoned, and
       the scrubber finds it again on every pass. Each pass logs it (cause
       0x02, global for a session entry) and adds to ``CNT_ECC_DOUBLE``, so
       one fault fills the error log and overflows it. A swap copy and a
       host read of the entry log it again as well.
     - Medium
     - A scrub, copy or host read that reports an uncorrectable word
       rewrites it as a fixed marker word, which decodes as uncorrectable
       and which these reads do not report again. A copy marks its source
       through a repair queue it can't overfill, and the scrubber pauses
       while a copy runs. Orders that read the entry are still rejected
       with table error and logged.
     - ``ref_poison_logged_once[min]``
   * - An order reads its inbound sequence entry with a double-bit error, and
       the scrubber reads the same entry in the next read cycle, before the
       order writes it back. The error is logged and counted twice, once
       with the global bit set.
     - Medium
     - A read of the same unwritten word as the read before it raises no
       event when that read already found the error.
     - ``seq_error_inbound[min]``
   * - The walker corrects one bucket index in all four key banks, or an
       op corrects both position banks or several words of one entry, in
       one read. The unit raises one corrected-error event, and
       ``CNT_ECC_SINGLE`` rises by one for four corrected words.
     - Low
     - Every ECC event carries the number of words it corrected, and
       ``ptr_ctl`` adds that number. Units that read several words at once
       (order keys and data, exposure, position, throttle, reference
       tables) count them.
     - ``ecc_count_per_word[min]``; the count check of ``scrub_period[max]``;
       ord unit ``test_clear_way`` (two words in one bank counted as two)
   * - An order-key way with an uncorrectable slot word stays in use until
       reset. Its bucket loses a way, and an order whose key words are
       uncorrectable can be neither matched nor invalidated.
     - Medium
     - A clear-way command (operation 7, table 11) rewrites one way empty
       through the order pipeline, deletes the order in its slot and frees
       the slot when the slot word is readable, and logs the slot lost
       otherwise.
     - ord unit ``test_clear_way``; ``clear_way_under_traffic[min]``
   * - A clear way issues while the order op two slots ahead inserts a new
       key into the same way. The slot the way named at issue is not the
       slot it names at commit, so the new order's key is removed and its
       data slot stays in use with no key.
     - High
     - The clear takes its slot from the way at X1, after every older key
       write, and merges that slot's entry from the forwarding registers.
       Ops before the clear see the old way and ops after see it empty.
     - ord unit ``test_clear_way_race`` (cancel, fill and new order at
       every offset around the clear); ``clear_way_under_traffic[min]``
   * - A clear way deletes an order with a request pending. The request
       stays in the age queue and expires, putting the account into
       reject-new, possibly after a new order has taken the slot.
     - Medium
     - The clear marks the request answered, as an invalidate does. Age
       entries belong to requests, not slots, so a reused slot starts an
       entry of its own.
     - ord unit ``test_clear_way`` (the freed slot reused, no expiry past
       the timeout) and ``test_clear_way_race``
   * - A clear way meets a way whose slot entry is already free, for example
       after an undetected error in the slot word. Freeing the slot again
       puts it in the free list twice, and two orders later share it.
     - Medium
     - The slot is freed only when its entry is valid and its state word
       readable; otherwise it stays lost until reset.
     - ``slot_freed_once`` assertion of the ord checker in every ord unit
       and top-level test; the case itself is not forced by a test
   * - Mass cancel of many scopes, plan review. The host writes 0 to
       ``AGE_TIMEOUT`` and sets it again while a generated cancel is queued,
       then 4,596 requests pass. The plan's index-distance test wraps, reads
       the dropped cancel as expired with no fault, and its session is
       reported done with the order live.
     - High
     - The index test is gone. The age queue keeps each request's data slot
       beside it and, when it drops a request unanswered, sends the slot and
       queue index to the order table, which marks that request expired if
       it is still the pending one. Dropped requests never expire.
     - ord unit ``test_mass_cancel_scopes``, ``test_age_off``
   * - A late cancel-ack for an expired order arrives after a newer request
       has taken the same queue word, before the walker reaches the order
       again. The answer marks the newer request, which then leaves the
       queue as answered, and its scope completes untimed and unlogged.
     - High
     - The expiry mark clears the order's queue index within about 60
       cycles of the expiry, far before the word can be reused. An answer
       marks a word only while its index, one bit wider than the word
       address, is still held.
     - ord unit ``test_mass_cancel_scopes`` (a late answer after the expiry)
   * - A session whose cancel is never answered (age check off) keeps busy
       set and the interrupt low, so the host can't see that a session
       requested later is done.
     - High
     - Per-session and per-account pending bit arrays
       (``MC_SESSION_PENDING``, ``MC_ACCOUNT_PENDING``), the global bit in
       ``MC_STATUS``, and the interrupt at every pass boundary that
       finishes a scope.
     - ord unit ``test_mass_cancel_scopes`` (pending bits);
       ``mass_cancel_done_raises_irq`` assertion of the ctl checker
   * - A double-bit error lands in the only order of a pending session
       before the walker reaches it. The walker skips the poisoned entry,
       sends no cancel, and the session is reported done with the order
       live at the exchange.
     - High
     - A poisoned data slot that may hold an order counts as open for every
       pending scope until the host removes it.
     - ord unit ``test_mass_cancel_poison``
   * - The plan bounds the index wrap by one pass of pushes, but the
       interval from a push to the first visit after its expiry is the
       timeout plus a pass, and host ops make a pass longer. At 4,096
       orders and a timeout of 20,000 the test reads a gone request as held.
     - Medium
     - No fix needed once the index test is gone (first row).
     - None
   * - How a write of 0 empties the age queue is not defined. Entries left
       behind by a quick write of a new timeout later expire with faults
       while the plan counts them as never expiring.
     - Medium
     - A write of 0 empties the queue in the same cycle, and the
       specification says so.
     - ord unit ``test_age_off``
   * - Worked case 4.1 gives B2 as the earliest completion of a session
       requested mid-pass, but its idle orders in slots the pass had already
       visited are marked in P2 and are open there, so B3 is the earliest.
     - Low
     - The plan now says B3 when such orders exist.
     - None
   * - An order on K finds K and marks a way whose key word has just become
       uncorrectable. A new order on K2, issued two cycles later, reads the
       same bad word and is only told not to report it, so it allocates K2
       afresh at zero and passes a position check that the lost +900
       should fail. A bad word whose raw valid bit reads 0 is even taken
       as free and overwritten.
     - High
     - A way in the marker mask of the op two or four cycles ahead takes
       the marker state in the merge. It is occupied, never hits, and is
       never dirty, counted or reported, and an op whose key is not found
       beside it fails closed.
     - ``exp_position_single_beside_double`` (an absent key two cycles
       behind is rejected with ``exp_error``); ``position_forwarding`` and
       ``position_write_chosen_only`` assertions
   * - An op reads two uncorrectable position words, two bad key words or
       a bad key word and a bad data word of the hit way. It logs one, but
       marks or poisons both, so the second is never logged.
     - Medium
     - An op logs one uncorrectable word, a data word of its data way
       first, and writes the marker only into the key word it logs. A
       second bad key word is left alone, fails ops closed, and is logged
       by the next op or scrub that reads it.
     - ``exp_position_single_beside_double`` (two logs for two words from
       two ops)
   * - A key word turns uncorrectable and the way becomes a marker. Only a
       reset removes it, so after the host's snapshot restore every order
       on that key, and on any absent key of the same sets, is rejected
       with table error.
     - Medium
     - A host write of a key that is not found takes an unknown-key way
       among its candidates before a free way, and clears the marker. The
       specification tells the host to rewrite every position of that set
       that it knows of before it clears the global scope.
     - ``exp_poison_unowned`` (the host write takes the marker way, and a
       later order on the key is checked against the written value)
   * - The marker key word has the valid bit set and zero account and
       instrument, so a fill on account 0, instrument 0 can hit it, and a
       scrub that finds a bad data word in it blames account 0.
     - Medium
     - A marker never hits and names no owner. A bad data word in a marker
       is logged with the global bit, and the scrubber writes the marker
       back clean.
     - ``exp_poison_unowned`` (account 0, instrument 0 on the marked set is
       not found and fails closed)
   * - One more bit flip in a stored-poison key word reads as a new
       uncorrectable key word, so the poisoned key is lost and a marker is
       logged again.
     - Medium
     - No fix. Those syndromes also come from double-bit errors in clean
       words, so reading them as poison would be unsafe. The outcome is
       fail closed, and the specification now states it.
     - Not forced by a test
   * - The plan counted the key words of all eight ways for a scrub op in
       one place and only its own way's in another.
     - Medium
     - A scrub op uses and counts only the seven words of its way. A word
       that an op ahead writes or marks is not counted by the op behind,
       even when its own read corrected it.
     - ``exp_single_errors`` (expected counts from the unit model)
   * - The plan's flop count for the new pipeline covered one stage.
     - Low
     - Counted again across every stage (about 1,250 flops, against about
       8,700 before). The cell count is measured after the change.
     - Yosys count of ``ptr_exp`` at the minimum sizes
   * - The scrub pass was said to fit 2^20 cycles even at one op every 64
       cycles, which gives exactly 2^20.
     - Low
     - One op every 16 cycles gives 262,144 cycles, a quarter of 2^20.
     - ``exp_scrub_pass``; ``scrub_period[max]``
   * - A single-bit key word sits next to an uncorrectable word, or the
       walker rewrites it in the cycle a reader's data arrives, or an op
       empties its way between the walker's read and write. The plan
       counted the word at different points in different places, so the
       rise of ``CNT_ECC_SINGLE`` could not be predicted.
     - Medium
     - Every count is made by a read that raises no uncorrectable-error
       event. It counts the corrected words of its own set (the way holding
       the key of an order op or match, every word of a walker, invalidate
       or clear read but the cleared way) that no key write replaced in its
       load cycle. Write-back by the auxiliary record is separate and never
       counts.
     - ord unit ``test_ecc_keys`` and ``test_key_errors_in_bucket``;
       ``key_single_count_once[min]``, whose expected rise the rule fixes
       at 1 for each error
   * - A feedback match takes the key port at an order's ``c4`` and the
       walker takes ``c6``, so the order reaches ``c12`` with no lookup.
     - Medium
     - No design change. The key port goes to a match, an order slot, a
       host command and the walker in that order, and a match record is
       busy from its lookup to its issue, so an order slot always gets
       ``c4`` or ``c6``. A walker visit without the port leaves its bucket
       for the next visit.
     - ``order_op_looked_up`` assertion of the ord checker in every ord
       unit and top-level test; ord unit ``test_forwarding_distances`` and
       ``test_key_hit_after_insert`` (matches at every distance from an
       order)
   * - A new order reads a bucket while a clear of an uncorrectable way of
       it is pending. The plan left open whether that read reports the
       way.
     - Medium
     - Only the clear's own read leaves out the way it clears. Every other
       read reports it, with its bit in the way mask of the log entry,
       until the clear's write.
     - ord unit ``test_key_clear_pending`` (a match read between the
       clear's read and write logs the way once and gets a table error)
   * - Taking the words out of four records and dropping the five-way
       selection of the write stage leaves about 46,000 to 50,000 cells,
       short of the aim of 40,000 for ``ptr_ord`` at the minimum sizes.
     - Medium
     - The placement is also built once, in the write stage, and the write
       encoders went: a new way takes two encoders, and the walker or a
       host command writes its corrected words back in the cycle after its
       lookup, with check bits from the decoders, so that no record holds
       words. A rough synthesis of the unit alone went from 52,326 to
       35,431 cells after mapping to ASAP7, which scales to about 40,600 in
       the flow's count. The rest lies outside the records: the 32 decoders
       of the key table, the data-table pipeline and the six fault queues.
     - Cell counts in the README
