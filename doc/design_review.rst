Hydroid LLC design review
=========================

The architecture plan was reviewed before any RTL was written, by readers who
had only the requirements and the plan and who worked concrete cases through
it. Every finding came with a failing case, and the plan was fixed before
design started. A second review of the plan added six cases, which are
settled in the interface specification. The protocol models later confirmed
several fixes. Taken out of a model, each of those rules gives a
counterexample, which is listed beside the finding it confirms, and the model
rules that no finding covers have a table of their own. The review of the hit
path under load later revised the plan, and its rows follow the second
review. The reviews of round-robin service, of the turns at issue, of reads
ahead of writes and of new chains first on R revised the plan again, and
follow in that order.

The last column names the top-level tests (from the test list), the unit
tests and the model runs that cover each case. A test marked as a known
failure runs in the suite and fails for the reason given in the test list,
and "not written yet" means no test exists.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Port A's read misses on line X. Port B's write to X can't merge into
       that MSHR because it holds a read, so it waits. The plan also held
       every candidate whose line matched a waiting request, including the
       MSHR's own fill pass, so the MSHR never freed and both ports hung.
     - serious
     - The replay queue is gone. A waiting request stays in its request
       buffer and holds up only younger requests of its own port to the same
       line. Fill passes and the walker are never held by a request-buffer
       entry.
     - ``dr01_read_then_write``, slice unit test ``dr1``. Pipeline model,
       rule ``FILLS_NOT_HELD`` (case 11), and message model, rule
       ``READS_BLOCK_WRITES`` (case 8). ``dr_model_8`` and ``dr_model_11``.
   * - DR-2
     - Dirty line X sits in write-back entry e while e drains. A miss on X
       starts copying from e, but e's last W beat frees it first, victim Y
       is written into e, and the MSHR installs Y's data as X.
     - serious
     - An entry being copied has a copy-pending bit and frees only after
       both its W beats and the copy.
     - ``dr02_write_to_evicting_line``, ``random_traffic`` with memory
       backpressure, slice unit test ``dr2``. Message model, rule
       ``COPY_PENDING_BIT`` (case 5). ``dr_model_5``.
   * - DR-3
     - A partial write miss sends its fill read. A full-line write to the
       same line merges, the line was called complete, and the MSHR was
       freed and reused with the same ARID. The old R beats then landed in
       the new line.
     - serious
     - A line with a fill requested is complete only when every fill beat
       has arrived.
     - ``dr03_full_write_into_fetching_mshr``, slice unit test ``dr3``.
       Message model, rule ``FULL_WRITE_WAITS_FILL`` (case 7).
       ``dr_model_7``.
   * - DR-4
     - A WRAP read that starts in the upper half of a line has that line's
       two halves first and last in the burst, so the reorder buffer waited
       on itself.
     - serious
     - A WRAP burst is cut at its wrap point into two INCR pieces before the
       line split.
     - ``dr04_wrap_offsets``, ``random_traffic``, and the WRAP sweep of the
       port unit testbench.
   * - DR-5
     - With every MSHR busy and the replay queue full, every port stopped,
       hits included, for about 90 cycles.
     - serious
     - No reservation at issue. Requests stay in their buffers until the
       pipeline accepts them, so a hit passes misses to other lines, and
       the age bound covers fill passes and the walker.
     - ``load_80`` with its miss-heavy phase.
   * - DR-6
     - A dirty cap below the slice count gives a per-slice share of zero.
       The partition counted as at its cap forever, and the walker took a
       quarter of all issue slots.
     - serious
     - A zero share means every dirtying write is written through. The
       walker's guaranteed slot needs a nonzero dirty count at the cap.
     - ``dr06_small_caps_paced`` (the same caps under the paced load), slice
       unit test ``caps``, throttle unit benches ``part_counters`` and
       ``maint_ctrl``. ``dr06_small_caps`` is a known failure on hit waits
       of 93 to 110 cycles in ``make test`` (218 in the coverage build's
       draw), because its unpaced narrow
       bursts keep R busy and a narrow piece holds R for up to 64 beats,
       beyond the paced full-width load of the bound.
   * - DR-7
     - FLUSH_ALL issued at the cap while writes continue. Once the partition
       fell below the cap the walker lost its slot and ranked last, so the
       flush never ended.
     - serious
     - A running maintenance operation keeps the walker's guaranteed slot,
       and a power-fail flush ranks directly below fill passes.
     - ``dr07_flush_at_cap``, slice unit
       test ``flush_writes``, throttle unit bench ``maint_ctrl``.
   * - DR-8
     - flush_done waited for an empty write-back path, which never comes
       while written-through writes continue. With no traffic, a partial
       write miss acknowledged before FLUSH_ALL was installed dirty behind
       the walker, so memory differed from the model after flush_done.
     - serious
     - MSHRs holding written bytes get a flush mark at the start and are
       written through. Done means the walker finished, the marked MSHRs
       retired, and the B of the last write-back queued by then returned.
     - ``dr08_flush_partial_misses``, ``dr08_flush_with_writes``, slice unit
       test ``flush_pending``. Message model, rule
       ``FLUSH_HOLDS_WRITES`` (case 1).
   * - DR-9
     - An uncorrectable word lost its mark when its line passed through the
       write-back buffer or an MSHR, and was installed or written to memory
       as good data.
     - serious
     - A poison bit per word in every line buffer, rewritten as
       uncorrectable on install and carried on WUSER and RUSER.
     - ``dr09_poison``, ``dr09_poison_maint``, slice unit test ``errors``.
   * - DR-10
     - A partial write's fill returned an error, nothing was installed, and
       the acknowledged bytes were lost, a drive completion and its event
       among them.
     - serious
     - The written bytes go to memory with their byte mask as WSTRB, and the
       event follows that write's B.
     - ``dr10_fill_error_window``, slice unit
       test ``events``.
   * - DR-11
     - A bank map write that held WREADY low could never see an idle cache
       while a write burst was half received, so APB hung.
     - minor
     - Only AWREADY and ARREADY are held.
     - ``dr11_bankmap_mid_burst``, ``bankmap_reject``, the bank map case
       of the register unit testbench.
   * - DR-12
     - A read hit on an idle slice took 11 cycles, because the port released
       a reorder entry only when both beats had arrived.
     - serious
     - The slice returns both beats of a line in consecutive cycles, and the
       entry starts on its first beat.
     - ``idle_hit_latency``, slice unit test ``hit_latency``, the read
       timing check of the port unit testbench.
   * - DR-13
     - At 80% load on R and W, a one-port tag RAM and data array with
       read-merge-write saw 1.0 to 1.2 accesses per cycle per slice.
     - serious
     - Two banks per slice by set bit 0, a write enable per 64-bit word, and
       line state in a 1R1W array.
     - ``load_80``, reporting each bank's utilization.
   * - DR-14
     - With 2,048 dirty lines per slice packed into a few page colors, the
       walker spent 500 to 900 cycles reading clean sets, and FLUSH_ALL took
       4,700 to 5,100 cycles.
     - serious
     - A dirty vector per bank with a two-level find-first, so the walker
       skips clean sets.
     - ``flush_target``, ``dr14_flush_packed``,
       slice unit test ``walk_rate``, throttle unit bench ``dirty_vec``.
   * - DR-15
     - 1,536 completion-queue lines missed on first touch, against the 250
       misses that 99.5% of 50,000 allows.
     - serious
     - Lines in a window always belong to its partition as stash lines, and
       firmware zeroes each queue with full-line writes when it creates it,
       which installs the lines without a fill.
     - ``cq_hit_rate_short`` and ``dr15_cq_zeroing``. The full
       ``cq_hit_rate`` run is not in the test list.
   * - DR-16
     - Two written-through copies of one line sat in the write-back buffer,
       and a miss copied the older one.
     - minor
     - A miss copies from the youngest matching entry.
     - ``dr16_youngest_copy``, slice unit tests ``youngest`` and
       ``youngest_cap``. Message model, rule ``COPY_YOUNGEST`` (case 6).
       ``dr_model_6``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Decision
     - Test or run
   * - SR-1
     - One line is dirty when FLUSH_ALL starts, and its B returns near cycle
       70. At cycle 40 a 16-byte write misses, takes an unmarked MSHR and
       gets B. flush_done rose near cycle 70 while the fill came back after
       cycle 100, so memory lacked acknowledged data after flush_done.
     - serious
     - Once every walker has finished, new writes that would dirty a line
       are held in the request buffers until every MSHR with written bytes
       has retired and every queued write-back has its B. flush_done then
       rises and the writes are released.
     - ``sr1_flush_done_pending_write``, slice unit tests
       ``flush_pending`` and ``flush_hold``. Message model, rule
       ``FLUSH_HOLDS_WRITES`` (case 1). ``dr_model_1``.
   * - SR-2
     - Power fails with 2,048 dirty lines per slice while four ports stream
       full-line write misses. Every fill pass writes through and needs a
       write-back entry, fill passes rank above the walker, and they took
       every freed entry, so the flush made no progress while the writes
       lasted.
     - serious
     - During a power-fail flush the walker has first claim on freed
       write-back entries, and during a software operation it gets at least
       every second freed entry (see WS-2 for the sharing during walks).
     - ``sr2_power_fail_under_writes``, throttle unit bench
       ``maint_ctrl``. The models cannot show this, because it is a question
       of rate.
   * - SR-3
     - A 16-byte write misses and its fill fails, so its bytes wait in a
       write-back entry with a partial mask. A read of the line then copied
       that entry as a whole line and returned 48 stale bytes with OKAY, and
       installed them.
     - serious
     - A fill is never copied from an entry with a partial byte mask. The
       miss's fill read waits until that entry's B has returned and then
       reads memory.
     - ``sr3_fill_error_partial_entry``, slice unit test ``sr3``. Message
       model, rule ``COPY_FULL_ONLY`` (case 2). ``dr_model_2`` (not written
       yet).
   * - SR-4
     - A fill pass for an acknowledged write to a clean set decides in S1 to
       install dirty, and FLUSH_ALL starts the next cycle. The walker's
       find-first saw the set unmarked and skipped it, so flush_done rose
       with the line still dirty.
     - serious
     - When an operation starts, write-through is switched on first (for
       FLUSH_ALL), and the walker's first find-first waits until every
       operation already in both bank pipelines has finished its state and
       dirty-vector writes.
     - ``sr4_flush_inflight_dirty``, throttle unit bench ``maint_ctrl``.
       Pipeline model, rule ``WALKER_WAITS_FOR_PIPE`` (case 9).
       ``dr_model_9``.
   * - SR-5
     - With traffic stopped, a partial write still waited for its fill when
       CLEAN_INV of everything started. The fill came back after the walker
       had passed and was installed clean and valid, so the following bank
       map write was rejected. A read-only MSHR got no mark at all, and its
       line survived too.
     - serious
     - CLEAN_INV marks every MSHR in scope, read-only ones included. A
       marked fill answers its reads, writes its bytes through and installs
       nothing, and the operation waits for every marked MSHR.
     - ``sr5_clean_inv_outstanding_miss``, slice unit test ``clean_inv``.
       Message model, rule ``INV_MARKS_ALL`` (case 3). ``dr_model_3`` (not
       written yet).
   * - SR-6
     - Port 0 reads two lines with ID 1, the first hitting and the second
       missing. A hit with ID 2 then waits for ID 1's second line, about 60
       cycles of memory latency, because bursts could not interleave. The
       load definition had only one-line reads, so its test could not see
       it.
     - serious
     - R beats of different ARIDs may interleave at the line boundaries of a
       burst, and the beats of one line piece are never split. The load
       test includes multi-line bursts.
     - ``sr6_burst_interleave``, ``load_80``, the hit-passes-miss check of
       the port unit testbench.

Hit path under load
-------------------

The 40-cycle hit bound was missed (78 cycles in the mixed phase, 204 in the
miss-heavy phase and 154 with small caps), because all of a port's
request-buffer entries in a bank could hold misses waiting for an MSHR, and
the issue stage and return path served by round robin. The plan was revised
with separate read and write entries, a read wait queue per bank, same-ID
parking at the port and oldest-first service, and the revision was reviewed
again by reading the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - HR-1
     - All four ports send a full-line write to one bank in the same cycle.
       A 1R1W RAM of write entries takes one of them, and the crossbar must
       not stall.
     - serious
     - Each port has its own write-entry store in each bank (2,304 bits of
       flops). Read entries hold no data.
     - ``hr1_all_ports_one_bank``.
   * - HR-2
     - In the miss-heavy phase both banks' queue heads and the waiting
       writes race for one freed MSHR, and the losers repeat their lookups,
       which pushes a bank toward one operation per cycle.
     - serious
     - A freed MSHR is reserved for exactly one waiter, the oldest, which
       issues once and takes it. The budget was recomputed with the repeated
       lookups.
     - ``hr2_mshr_reservation``, ``load_80`` (miss-heavy phase, bank
       utilization and repeated lookups), ``model_oldest_waiter``. Pipeline
       model, rule ``RESERVE_FREED_MSHR`` (case 24).
   * - HR-3
     - A port's outstanding misses keep response space in a bank, so its
       next hit there waits for a fill.
     - serious
     - A read takes response space at issue and returns it in S1 unless it
       hits, because MSHR responses have a queue of their own. The design
       already did so, and the plan now says it.
     - ``hr3_misses_then_hit``, ``load_80``.
   * - HR-4
     - The 40-cycle bound relied on an average R-channel wait. An unpaced
       burst of 21 lines in six cycles makes a later hit wait 45 cycles.
     - serious
     - The load is paced. A port offers its next read of n lines 2.5 n
       cycles after the previous read (writes alike), with n, address and ID
       random. R serves the oldest first (replaced by turns by ARID, see
       RR-1). The bound is kept.
     - ``load_80`` (R-channel share of the worst hit's wait),
       ``idle_hit_latency``.
   * - HR-5
     - A read from the wait queue misses on a line whose partial write-back
       entry was left by a fill error, and copies stale bytes as a whole
       line.
     - serious
     - Already excluded by the SR-3 rule (no copy from a partial entry, the
       fill waits for that entry's B). The plan now says so.
     - ``sr3_fill_error_partial_entry``, ``hr5_queue_fill_error_partial``.
   * - HR-6
     - A same-ID parking check in a stage of its own adds a cycle to the idle
       hit.
     - minor
     - The check runs beside the window match, with a bypass for the
       previous cycle's line request.
     - ``idle_hit_latency`` (10 cycles), ``load_80``.
   * - HR-7
     - A queue head waiting for one full MSHR holds back every read miss of
       its bank for a fill time while other MSHRs are free.
     - minor
     - Such a head goes back to the tail.
     - ``hr7_head_rotation``, ``model_head_rotation``. Pipeline model, rule
       ``HEAD_ROTATES`` (case 25).
   * - HR-8
     - The S1 rule that sends reads into a non-empty queue also sends its own
       head back, so the head never allocates.
     - minor
     - The head is exempt.
     - ``hr8_head_exempt``, ``model_head_exempt``, and the other wait-queue
       tests (``bankmap_reads_queued``, ``reset_reads_queued``,
       ``queue_largest``). Both models, rule ``HEAD_EXEMPT`` (cases 17 and
       21). The assertion planned for it must let a reserved head hit or
       merge instead (see PM-7).

Protocol model rules
--------------------

These rules came out of writing the protocol models, and no review finding
covers them. Each row is the counterexample that a model gives without the
rule.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - PM-1
     - A dirty line is written back (by CLEAN_INV or an eviction) and its W
       has left, but memory has not written it when a read of the line
       misses. The fill read overtakes the write and returns the old line.
     - serious
     - A fill read is held while its line is in the write-back buffer or
       has a write outstanding on the memory port.
     - Message model (case 4) and pipeline model (case 13), rule
       ``TRACKER_HOLDS_FILL``. The held-fill phase of the memory port unit
       testbench. ``dr_model_4`` and ``dr_model_13``.
   * - PM-2
     - Two partial writes hit clean lines of different sets in consecutive
       cycles with one line left under the cap. The count changed only at
       the state write, so both saw room, and two lines turned dirty.
     - serious
     - The dirty count changes with the S1 decision, and each bank's check
       includes the other bank's decision of the same cycle.
     - Pipeline model, rule ``COUNT_AT_DECISION`` (case 10). Throttle unit
       bench ``part_counters``. ``dr_model_10``.
   * - PM-3
     - With two write-back entries free, a write hit that will write through
       and a fill pass that needs two entries issue in consecutive cycles.
       Both pass a check of free entries, and the fill pass finds one entry
       in S1.
     - serious
     - Write-back entries are reserved at issue for the worst case and
       returned in S1 when not used.
     - Pipeline model, rule ``RESERVE_AT_ISSUE`` (case 12). ``dr_model_12``.
   * - PM-4
     - A read hit is followed one cycle later by a partial write to the same
       line. The write takes its place in slice order in S1 while the read
       reads the data array in S2, so the read returns the line with the
       later write in it.
     - serious
     - The set-busy hold keeps an operation on a set from issuing until the
       earlier operations on it have made their last array write.
     - Pipeline model, rule ``SET_BUSY`` (case 14). ``dr_model_14`` (not
       written yet).
   * - PM-5
     - Two reads with one ARID to line X. The older finds X's miss full and
       waits in the queue. The fill installs X, the younger hits it, and a
       write from another port then lands on X before the older read is
       looked up again. The older read returns the newer line.
     - serious
     - The port parks a read whose ARID has an older read outstanding to the
       same line until that read's first beat has arrived.
     - ``model_park_same_id``, ``same_id_line_write_between``. Both models,
       rule ``PARK_SAME_ID`` (cases 15 and 20).
   * - PM-6
     - A read waits in the queue behind a blocked head, and a new read of
       the same bank takes a free MSHR ahead of it.
     - minor
     - While the queue holds a read, every read that needs a new MSHR joins
       it.
     - ``model_queue_order``. Both models, rule
       ``QUEUE_KEEPS_ORDER`` (cases 16 and 22).
   * - PM-7
     - A freed MSHR is reserved for the queue head, but a write allocated
       the head's line in the meantime, so the head merges instead. The
       reservation stays on a request that no longer waits, and the MSHR is
       lost to everyone else.
     - serious
     - The reservation passes at once to the next oldest waiter, or the
       MSHR is left free.
     - ``model_pass_on``. Message model, rule ``RESERVATION_PASSES_ON``
       (case 18).
   * - PM-8
     - A read enters the queue behind a blocked head while MSHRs are free.
       The head leaves once its line is installed, and nothing frees after
       that, so a head that waits only for a reservation waits for ever.
     - serious
     - The head waiting for any MSHR issues when one is free for it, reserved
       for it or free of reservations.
     - ``model_head_sees_free``. Both models, rule
       ``HEAD_SEES_FREE`` (cases 19 and 23).

Closure changes
---------------

Four changes proposed for timing closure and for the hit path under load were
reviewed against the requirements and the plan before their RTL: a reorder
buffer that starts entries in the order they became ready (P1), ARREADY held
low without reorder-buffer room (P2), pipelined MSHR reservations with a queue
head allowed to take a free unreserved MSHR (P3), and registers on every path
between the two banks of a slice (P4). P1 was not built. P2 and P3 were built
with the fixes below, and P4 was built only where the findings allow it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CR-1
     - A FIXED burst of 256 beats is one line piece and holds R for 256
       cycles, and a hit of another ARID behind it waits about 260 cycles.
     - none
     - AXI4 limits a FIXED burst to 16 beats, and the specification leaves
       an illegal burst undefined, so this case cannot arise from a legal
       requester. The longest legal FIXED burst holds R for 16 cycles.
     - ``gaps_fixed_max``
   * - CR-2
     - With P1 alone the mixed-phase worst hit is still 46 cycles, because
       the slice response queues and the return path serve the oldest stamp
       first.
     - minor
     - P1 was not built. First-ready order would be needed in the slice
       queues and the return as well. The round-robin rebuild later served
       every stage in turn (see RR-1 to RR-4), and the bound is now met.
     - ``load_80``
   * - CR-3
     - With P2 the wait of a hit behind a full reorder buffer moves in front
       of the AR handshake, where the bound does not count it.
     - minor
     - ``load_80`` also reports the worst hit counted from ARVALID. With P2
       alone it was 79 cycles in the miss-heavy phase (array), against 99
       before, so the wait fell rather than moved.
     - ``load_80``
   * - CR-4
     - A registered ARREADY must assume the largest burst, or an AR accepted
       into the two-entry queue sees a free count that the AR ahead of it has
       already used.
     - minor
     - The port counts free entries minus the pieces that accepted ARs still
       owe and raises ARREADY from flops while that count is positive.
     - ``port_ready``, ``same_id_four_slices``, port unit bench
   * - CR-5
     - An INCR burst that crosses 4 KiB needs 128 pieces, more than the 64
       entries, and an ARREADY that waits for room for every piece never
       rises.
     - serious
     - An AR needs one unclaimed entry. A longer burst drives the count
       negative and takes its later entries as they free.
     - ``port_ready`` (a 16-line burst with two entries free)
   * - CR-6
     - A queue head issues unreserved for a free MSHR in the cycle the
       reservation unit reserves that MSHR for it. S1 then finds no MSHR
       and the head goes to the tail behind younger reads.
     - minor
     - A head takes an unreserved MSHR only while at least eight free MSHRs
       are unreserved and the other bank reports no older waiter, so its
       lookup always finds one. This is asserted.
     - ``hr7_head_rotation`` (cover point ``head_takes_unreserved``)
   * - CR-7
     - A second MSHR freed one cycle after a reservation is reserved for
       the same waiter from a report one cycle old, and stays bound to a
       waiter that has left. Every repeat strands one more MSHR.
     - serious
     - A bank holds at most one reservation, it reports only a waiter that
       its reservation does not cover, and a reservation ends in the cycle
       after its lookup issues.
     - ``hr2_mshr_reservation``, wait-queue proof. The second review
       worked this case on the built design and found no fault.
   * - CR-8
     - A write holds a reserved MSHR when FLUSH_ALL starts holding writes
       back, so queued reads go without that MSHR for the whole flush.
     - minor
     - A bank whose only waiter is held back has no waiter left, so its
       reservation ends, and one with another waiter passes it on. The
       second review found no fault here.
     - ``flush_target``, ``sr2_power_fail_under_writes``
   * - CR-9
     - Each bank sees the other's MSHR choice one cycle late, and both take
       the last free MSHR for different lines.
     - serious
     - The split of free MSHRs between the banks stays within one cycle, so
       P4 was not applied to it. The README lists the path.
     - ``random_traffic``, ``hr1_all_ports_one_bank``, MSHR file assertions
   * - CR-10
     - A walker visit in one bank and a fill pass with a dirty victim in
       the other take the last write-back entry, each seeing the other's
       claim one cycle late, and a dirty line is lost.
     - serious
     - Each bank sends a registered hint that covers every write-back entry
       it may ask for in the next cycle, and the entries are reserved
       against both hints. A write that needs an entry waits one cycle in
       its buffer. An assertion checks that no bank asks without its hint.
     - ``random_traffic``, ``flush_target``, ``dr14_flush_packed``
   * - CR-11
     - Both banks of a slice make the last line of a cap share dirty in one
       cycle, each seeing the other's grant one cycle late, and the
       partition passes its cap.
     - minor
     - The partition counters keep their grants within one cycle, so P4 was
       not applied to them. The README lists the path.
     - ``cap_clean``, ``dr07_flush_at_cap``, ``counter_both_banks``

The built changes were then reviewed a second time, on the plan as it stood
after them: the reservation loop (C1), the bank boundary (C2) and the ARREADY
rule (C3). The review found no fault in C2.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CR-12
     - A queue head A (stamp 50) issues with its reservation, and while A is
       in flight the head slot still counts as a waiter with A's stamp. The
       next freed MSHR goes to bank 0 ahead of bank 1's head (stamp 100), and
       bank 0's next head, a younger read, takes it.
     - minor
     - While the head is in flight, its place among the MSHR waiters carries
       the stamp of the next queued read, which ``hyd_wait_queue`` asserts.
       One gap is left. If that read is still being fetched from the queue
       RAM, the old stamp stands for one cycle.
     - ``hr7_head_rotation`` and ``hr2_mshr_reservation``, which pass on
       both builds
   * - CR-13
     - The plan's text counts a queue head waiting for a merge slot as a
       waiter, so a freed MSHR reserved for it would stay unused for a whole
       fill time.
     - minor
     - The design counts a head only while it waits for any MSHR (or while
       the next queued read is on its way to the head). The plan's text was
       corrected.
     - ``hr7_head_rotation``, ``model_head_rotation``
   * - CR-14
     - A new write miss in S1 may take an MSHR freed in that cycle, because
       S1 allocates from the pool before the reservation unit sees the freed
       MSHR, so a waiting read loses it to a younger write.
     - minor
     - A freed MSHR stays out of the pool in its first free cycle while
       either bank reports a waiter (``hyd_mshr_reserve``). One gap is left.
       If neither bank can take the reservation in that cycle, the MSHR goes
       back to the pool.
     - ``hr2_mshr_reservation`` and ``hr7_head_rotation``, which pass on
       both builds
   * - CR-15
     - A single-beat read whose beat is sent on R in the cycle its other
       beat arrives frees its entry through both of the events the room
       count adds, or through neither, and the count drifts until ARREADY
       stays low.
     - serious
     - The reorder buffer forms the two release events so that each freed
       entry counts once, and asserts every cycle that their sum equals the
       entries it frees.
     - the assertion in every test, ``burst_kinds`` (narrow single-beat
       reads), ``random_traffic``
   * - CR-16
     - With ARREADY held low behind a full reorder buffer, part of the hit
       wait moves in front of the handshake, and the paced load is no
       longer accepted at 80%.
     - minor
     - ``load_80`` reports the worst hit counted from ARVALID beside the
       bound. The README gives both figures.
     - ``load_80``


Review of write-back entry sharing during walks
-----------------------------------------------

On the edge build ``edge_shared_port`` stalled every requester port during
FLUSH_ALL. A first rule change let freed write-back entries alternate between
the walker and the other operations during a software FLUSH_ALL, and passed
the last-entry turn between the banks less often. It was reviewed against the
requirements and the documents before its RTL, and the built rules take the
fixes below. The first row is the original failure.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - slot lock
     - Edge build, FLUSH_ALL with 64 sets dirty in every way while every
       port reads misses. Each slice frees one write-back entry every 4
       cycles through the shared memory port, the period of the walker's
       slot. When the free cycle of a slice lined up with the slot, the
       walker took every entry, the slice's fill passes never got one, all
       32 MSHRs waited for a pass and no fill read left for about 6,300
       cycles. The phase depended on the seed.
     - serious
     - After a walker takes an entry, one free entry is held back for fill
       passes and writes. The last-entry turn stays with a bank for up to
       two cycles, because the banks' fill passes are offered in alternate
       cycles.
     - ``edge_shared_port`` seeds 1 to 5 and 11
   * - WS-1
     - Array, FLUSH_ALL of 2,048 dirty lines per slice while port 0 holds
       BREADY low. Its writes in slice 0 cannot issue but keep their hint
       set. A rule that refused the walker while any hint was set and
       waited 8 cycles after each walker take would give the walker one
       visit in 9 cycles, far below one issue slot in four.
     - serious
     - The walker is refused only when exactly one entry is free, so
       exactly one entry is held back and the walker is never refused while
       entries pile up. The hold ends once an entry has been free for 8
       consecutive cycles. Assertions in ``hyd_wbb`` check both. Holding the
       entry back with no other taker in sight was also wrong: in the
       reduced configuration (four entries, 4-cycle memory) a FLUSH_ALL with
       no other traffic took 272 cycles against the 252 of the slice
       bench's ``walk_rate`` case. An entry is therefore held back only after
       a fill pass or write hint of either bank, not the walker's own, has
       been seen since the walker's take.
     - ``flush_target``, ``dr14_flush_packed``, ``dr07_flush_at_cap``,
       slice unit test ``walk_rate``
   * - WS-2
     - The same slot lock happens in CLEAN and CLEAN_INV, and with the
       cleaner at the cap, because the walker holds its slot in every walk.
       On the array build a memory that takes W at one burst in four cycles
       gives each slice the same period.
     - serious
     - The entry is held back in every walk. Only the power-fail flush is
       exempt, gated by the latched power-fail flag. CLEAN also has the
       opposite case. With entries freeing one cycle after the slot, a fill
       pass takes each of them, because outside its slot the walker ranks
       below fill passes, and the walker gets none. So during every
       maintenance operation, not only FLUSH_ALL, the walker now has first
       claim on the entry after one that another operation took.
     - ``edge_shared_port_clean`` (seeds 1 and 5 stopped every port on
       the RTL before the change), ``flush_reads_slow_w``,
       ``rel_maint_under_traffic``
   * - WS-3
     - ``dr07_flush_at_cap`` assumed the walker's share of an array memory
       port. On the edge build each slice frees one entry every 4 cycles
       through the shared port, and the writes at the cap get every second
       one, so the walker writes back one line in 8 cycles.
     - minor
     - The edge bound is 8 x D + 1,000 cycles, and the edge run uses D =
       512.
     - ``dr07_flush_at_cap`` (edge)
   * - WS-4
     - The interface specification promised the walker one issue cycle in
       four during an operation, and the test plan said the walker takes a
       freed entry ahead of a waiting fill pass. With an entry held back
       both are false right after a walker take.
     - minor
     - The walker keeps its slot, and it is guaranteed every second freed
       entry during a maintenance operation. The cover point
       ``flush_walker_claim`` now names the case where a fill pass took the
       previous entry.
     - ``flush_walker_claim``, ``wbb_entry_held``

Release checks
--------------

Before release the specification was read rule by rule against the test
list, and the rules that had no gating top-level test got one (the test
plan's "Rules added for release" and "Stress" sections). These findings came
out of that work. The first changes a rule of the specification, and it was
made without a separate review, because it concerns only the test feature
ERR_INJECT.

.. list-table::
   :header-rows: 1
   :widths: 8 40 10 27 15

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test
   * - RC-1
     - ERR_INJECT armed for slice 0, then a write of word 3 only of a
       resident line. The specification corrupted word 0 of the line
       written, which a write that leaves word 0 alone cannot do. The
       injection was used up, the line read OKAY and nothing was logged.
     - minor
     - An injection now goes into the lowest word that the write stores,
       which is word 0 for a whole line, and the specification says so.
     - ``gaps_inject_partial``, ``gaps_inject_traffic``, ``err_double_bit``
   * - RC-2
     - A test listed as known was reported as known whatever it failed on,
       so a data error in ``load_80`` or ``dr06_small_caps`` would have
       gone unnoticed behind the hit-wait figure.
     - minor
     - The testbench reports a figure beyond its target apart from
       errors. A run listed as known is waived only when its one failure
       line counts no error and at least one target miss, with no assertion
       failure and no time-out. Any other failure counts as failed, and a
       known run that passes counts as passed.
     - every known run
   * - RC-3
     - The memory model failed every run in which a memory port held RREADY
       or BREADY low, although the specification lets a port do so while
       its error queue is full, so that case could not be tested.
     - minor
     - The model allows it for 16 cycles after an error response.
     - ``gaps_mem_error_queue``

Review of round-robin service
-----------------------------

In the previous design every stage served the oldest work first, and the
return path carried one beat per cycle. ``make test-run-load_80.1.known
BUILD=array`` measured worst hit waits of 56 cycles in the mixed phase and
93 in the miss-heavy phase, against the specification's 40. Hits queued
behind every older line in the slice's response queue and on R, and each
fill pass held lookups off for two more cycles. The plan was revised to
return a whole line per cycle, to serve requesters in turn at issue, in the
slice's response queues, in the return and on R, and to fix each operation's
array cycles at issue. The revision was reviewed once, by reading the
requirements and the plan. The tests of RR-1 to RR-5 were written with the
RTL of the revision, and each of them passes on both builds in ``make
test``. The last two rows came later, one from the pipeline model and one
from a test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RR-1
     - With R taking entries in turn by reorder-buffer index, a miss of
       ARID 2 returns with 16 same-ID hits queued behind it in consecutive
       entries. Each hit becomes its chain's head just as the pointer reaches it, so
       a new hit of ARID 9 waits for all 16 lines, 42 cycles.
     - serious
     - R takes ARID chains in turn. A chain that has sent a line waits until
       every other chain with a line ready has sent one, and its next entry
       inherits its turn.
     - ``rr1_arid_fairness`` (a miss with 16 same-ID hits behind it, then a
       hit of another ARID, which waits for a few lines at most),
       ``load_80``. Both pass.
   * - RR-2
     - With reservations made at issue but an operation's array accesses
       known only in S1, a fill pass finds a dirty victim in S1 and needs the data
       array in a cycle already given to a hit. A two-word write at the cap
       must be written through as a whole line and needs a read of the
       other words.
     - serious
     - Each operation reserves its accesses at issue from what issue knows.
       Every fill pass and every write that is not a full line reserve a
       read and a later write.
     - ``rr2_fill_dirty_victim_hit`` (a fill pass with a dirty victim, then
       a hit to the same sub-bank in the next cycle),
       ``rr2_partial_write_at_cap`` (a 16-byte write hit at the cap, memory
       checked after ``flush_done_o``). Data and memory are right in both
       on both builds. ``rr2_fill_dirty_victim_hit`` passes on both builds
       since the turn rules at issue (see Review of turns at issue).
   * - RR-3
     - In the miss-heavy phase 0.4 first lookups, 0.11 repeated lookups,
       0.11 read fills, 0.11 fills of full-line write misses and 0.25
       walker slots need 1.09 issue slots per bank and cycle, and 1.31 when
       fill passes take the data array twice.
     - serious
     - Each bank's tag RAM and data array are split into two sub-banks by
       the set bit above the bank bit, with reservations per sub-bank, so an
       operation with two accesses holds back only its own sub-bank. The
       budget was recounted with write misses and repeated lookups, about
       0.73 of a bank's slots in the array build, and the walker takes slots
       only during maintenance or at a cap.
     - ``load_80``, which reports each bank's issue utilization and the
       cycles a candidate of one sub-bank waited on the other. It passes.
   * - RR-4
     - With issue taking ports in turn, oldest first inside a port, port 0
       has four older full-line writes in a bank and then a hit, which waits
       for five of port 0's turns, 24 slots or 42 cycles.
     - serious
     - Each port's reads and each port's writes are requesters of their
       own, and a read may pass older writes of its port except to the same
       line.
     - ``rr4_read_passes_writes`` (four writes and then a hit from one port
       to one bank while the other ports keep the bank busy, the hit waiting
       one turn at issue). It passes.
   * - RR-5
     - Both banks of a slice check one partition's dirty count against the
       cap in the same cycle, and both turn a line dirty at count 127 of a
       share of 128.
     - serious
     - None needed. The design already takes both banks' grants from one
       headroom and gives the last line of a share to one bank at a time
       (see CR-11). The plan now says so.
     - ``rr5_cap_both_banks`` (both banks dirty lines of one partition in
       the same cycle at one below the share, and the dirty count never
       passes the cap). It passes.
   * - RR-6
     - The pipeline model with both sets in one sub-bank. A full-line write
       miss installs line 0 dirty, and the fill passes of two read misses
       issue in consecutive cycles, each having reserved only its S3 write.
       The second pass reads its dirty victim, line 0, at S2 in the cycle
       in which the first installs its line at S3, so the sub-bank takes
       two accesses in one cycle.
     - serious
     - The RR-2 rule. Every fill pass and every write that is not a full
       line reserve a read and a later write at issue, whatever S1 decides.
     - ``rr2_fill_dirty_victim_hit``, ``rr2_partial_write_at_cap``. Pipeline
       model, rule ``RESERVE_TWO_ACCESSES`` (case 26), and the model run
       ``pipe_one_sub_bank`` (no error). ``model_two_accesses`` (not written
       yet).
   * - RR-7
     - ``model_park_same_id`` expected four reads of one line to take the
       merge slots of its miss and return the line before a later write. On
       the edge build the four come from three ports, and under round robin
       a later read of another port may take the last slot first. The
       displaced read then looks up again after the fill and may return the
       line with the write, which the free order of two ports on one line
       allows.
     - minor
     - The test accepts either whole line image for those reads. No RTL
       change.
     - ``model_park_same_id``

Review of turns at issue
------------------------

With burst lengths drawn uniformly from one to four lines, ``load_80`` found
read hits waiting up to 55 cycles in the array build's miss-heavy phase,
almost all of it at issue. A fill pass went first, its tag write at S2 and
install at S3 then held the owner of the turn for two cycles, and the
rotation moved on, so the owner waited for another whole rotation. Three
proposals were reviewed in turn by reading the requirements and the plan.
The first kept the turn through short holds with a limit of four issues and
let only a requester's oldest pending entry go. The second, which was built,
keeps the turn with no limit, gives the held cycles to a second rotation, and
lets a fill pass yield one cycle to an eligible owner. The third added two
rules, reads passing a waiting write of their line and a starving fill pass
holding back its sub-bank, and neither was built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - TR-1
     - Array, miss-heavy phase. The owner's entry is in sub-bank A. A fill
       pass of A issues, the owner is held for two cycles, a second pass of
       A issues three cycles later and holds it again, and after four other
       issues the first proposal's limit moves the pointer on one cycle before
       the owner becomes eligible.
     - serious
     - No limit. The pointer stays on the owner until its turn entry issues,
       and the held cycles go to the fill-in rotation.
     - ``load_80`` on both builds, seeds 1 to 8 in the runs below.
   * - TR-2
     - With a limit L, a requester that stays eligible is passed L(N - 2) + 1
       times when each requester ahead of it is held in turn, 29 issues in
       the array build.
     - serious
     - The fill-in rotation moves only on fill-ins, so each other requester
       passes once as owner and once as fill-in.
     - Assertion in ``hyd_bank_issue``: a requester that stays eligible is
       passed at most 2N - 2 times (simulation only, no proof).
   * - TR-3
     - Oldest pending first inside a requester. A walker chain keeps one set
       busy for 64 cycles, and a port's younger hit to another set waits
       behind its older read of that set.
     - serious
     - Only the turn is held. A fill-in takes the oldest eligible entry of
       its requester, which can be a younger entry of the owner.
     - ``load_80``, every test of the test list.
   * - TR-4
     - The same rule leaves the other sub-bank idle while the owner's entry
       waits out a fill pass's reservations.
     - minor
     - As TR-3, so the bank never idles while anything is eligible.
     - ``load_80`` bank utilization.
   * - TR-5
     - An entry in flight, held only by its own set hazard, would count as
       pending and hold its requester's younger entries.
     - minor
     - An entry in flight is not pending (it already was not ready).
     - Every test of the test list.
   * - TR-6
     - The fairness bound is 2N - 2, not 2N - 3: every requester ahead fills
       in once and is then granted once.
     - minor
     - The plan and the assertion state 2N - 2 (16 and 12 issues).
     - The assertion above.
   * - TR-7
     - The fill pass's yield depends on the owner's eligibility, which can
       depend on a request arriving in that cycle, so the choice between a
       pass and a request no longer rests on eligible flags alone.
     - serious
     - The yield selects between the pass's line and the picked request
       line, and the picked line depends on the grant, which already depends
       on the owner. The select therefore arrives before the data it
       selects, and the tag RAM enable does not depend on it. A yield decided
       a cycle ahead from flops was tried and lost the figure (44 to 57
       cycles in the miss-heavy phase).
     - ``make pnr PNR_UNITS=slice`` (see the README).
   * - TR-8
     - A steady pattern of partial writes in a fill pass's sub-bank, issued
       at the cycles that a pass would need, can keep the pass from issuing
       while the writes go on.
     - serious
     - Open. The rule proposed for it (TR-10, TR-11) was not built. The case
       was not reproduced in a test.
     - None yet.
   * - TR-9
     - After a power failure, a fill pass yielding to a read while the
       walker ranks below passes and above requests gives no order.
     - minor
     - A pass never yields when the walker goes first (a guaranteed slot, a
       power-fail flush or an aged walker).
     - ``sr2_power_fail_under_writes``, ``stress_power_fail_maint``.
   * - TR-10
     - The proposed starving-pass rule counted only this bank's offers, and
       the MSHR file offers the two banks in turn, so the count restarted
       every other cycle and never fired.
     - serious
     - The rule was not built.
     - None.
   * - TR-11
     - The same rule counted waits that no request causes (the walker taking
       every freed write-back entry after a power failure, a walker chain on
       the pass's set) and then held hits of the sub-bank for as long.
     - serious
     - The rule was not built.
     - None.
   * - TR-12
     - A write that waits for the MSHR of its line, which holds reads, loses
       every round to reads of the line that miss and allocate a new MSHR
       after each fill pass. Reads of another port can do this today (a
       core polling an uncached window), and letting a read pass a waiting
       write of its own port would make one port enough.
     - serious
     - Reads still wait for older writes of their port to their line. The
       two-port case is open.
     - ``uncached_write_under_polling`` (16-byte writes to an uncached line
       that another port, or the writing port, polls with 4 or 8 reads in
       flight) passes on both builds, the worst B after 137 cycles, so the
       interleaving that starves the write was not reproduced.
   * - TR-13
     - Letting reads pass a waiting write of their line leaves the
       interface's row for a write and a miss in flight contradicting the
       new rule.
     - minor
     - The rule was not built.
     - None.

On the built design ``load_80`` (``make test-run-load_80.SEED.gate``, seeds 1
to 8) gave worst hits of 29 to 35 cycles in the mixed phase, 26 to 38 in the
miss-heavy phase and 22 to 24 with every access a hit on the array build, and
31 to 40, 22 to 30 and 21 to 25 on the edge build.

Review of reads ahead of writes at issue
----------------------------------------

A full-line-write warm-up followed by the paced load showed two faults of the
turns above. A fill pass yielded at most one cycle in a row, and with both
banks of a slice holding passes the MSHR file offers each bank one only every
other cycle, so every offer could be yielded while the owner stayed eligible.
Passes then waited for hundreds of cycles, and reads merged into their MSHRs
with them. Yielding once between two passes ends that, but with every
requester in the turns a hit in a busy bank waited for each of the other
requesters' turns with passes between them, past the 40-cycle bound on both
builds. The change reviewed here lets only the read requesters and the queue
head take turns, with write requesters joining while pressed, yields once
between two passes, and offers MSHRs with merged reads first. The review read
the requirements and the plan. The first version also starved the writes of
``uncached_write_under_polling`` on the edge build (RW-6), which the test list
found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RW-1
     - The press count belonged to the write requester and started again at
       any grant, so fill-ins of a port's younger writes to another set,
       every 20 cycles, kept an older write to a set that three ports read
       back to back out of the turns for good.
     - serious
     - The count runs while the requester has a pending entry and starts
       again only when its turn entry issues or no write entry is left.
     - ``uncached_write_under_polling`` and the full test list pass. The
       case itself has no directed test.
   * - RW-2
     - A write that is the bank's oldest waiter for any MSHR holds the
       reserved MSHR, and as an unpressed write it waited up to about 37
       cycles behind the reads before it used it, while queued reads could
       not take that MSHR.
     - minor
     - A write holding the reservation is pressed.
     - Full test list.
   * - RW-3
     - A read that counts as a hit (its line in a full-line write's MSHR, or
       its fill already arrived) can find that MSHR's merge slots full and
       wait in the wait queue behind the bank's misses, about 43 to 110
       cycles in the miss-heavy phase.
     - serious
     - Not built. The path is older than this change. Holding such a read in
       its entry until the MSHR stops matching would end it.
     - ``rw3_hit_behind_full_merge`` reproduces it. Of six reads of a line
       sent after its full-line write's B with every MSHR busy, those that
       find its merge slots full wait in the wait queue, up to 97 cycles on
       the array build and 117 on the edge build (seeds 1 and 2). Known, and
       listed as a known issue.
   * - RW-4
     - The plan's MSHR offer order did not say how the sub-bank choice, the
       reads first, the three-in-a-row limit and the aged MSHRs combine. Read
       one way, passes halve while the MSHRs with reads sit in one sub-bank;
       read another, index order among the MSHRs with reads starves a
       high-numbered one with a merged hit.
     - minor
     - The plan gives the order in three steps, the sub-bank choice first,
       and the MSHRs with reads and the aged ones take turns in the rotation
       rather than going in index order (a parameter of ``hyd_rr_arb``).
     - ``make formal`` proves the arbiter's urgent turn order at five
       requesters.
   * - RW-5
     - The load budget lost its figure for the wait at issue, had no line
       for a hit waiting for the pass of its MSHR, counted one turn of the
       writes where a read behind its port's write waits for one turn per
       older pending write, and quoted a wait of 34 cycles that no listed
       run gave.
     - minor
     - The budget gives 2 to 4 cycles per turn ahead of the hit while passes
       queue and 4 cycles per MSHR with reads ahead in the rotation, the
       turns of the writes are stated as one per older pending write, and
       the figure is gone.
     - ``load_80`` and ``load_80_scattered`` measure the result.
   * - RW-6
     - A core polls an uncached line with eight reads in flight and another
       port writes 16 bytes to it. The write waits for the line's MSHR,
       which holds reads, and each time the MSHR freed a read of the line
       took the turn, allocated a new MSHR and sent the write back to wait.
       With reads first the write never won, and its B came only after the
       polling stopped (2,076 cycles).
     - serious
     - In the cycle that a write's wait for its line's MSHR ends, its
       requester takes the turns alone until its turn entry issues, so the
       write is the owner as the MSHR frees. Keeping the turn pointer on the
       write for its whole wait, tried first, served it too, but left the
       hits of the bank to the fill-ins for as long as the MSHR took, and a
       hit of ``load_80_scattered`` (array, seed 8) waited 28 cycles at
       issue.
     - ``uncached_write_under_polling``: worst B 81 cycles on the edge build
       (seed 11) and 82 on the array build (seed 1).

Review of new chains first on R
-------------------------------

With lines spread over the address space and bursts of one to four lines,
``load_80_spread`` on the edge build waited up to 45 cycles for a hit (13 of
seeds 1 to 124 past 40). The worst hits had their lines in the reorder buffer
6 to 15 cycles after the AR handshake and then waited for 8 to 12 pieces of
other chains on R, most of them later lines of bursts, which the bound does
not cover. Their line requests also waited at the port behind writes, because
reads and writes of the paced load use about 80% of the port's request link.
The change reviewed here serves new chains first on R, each kind in the order
it became ready, and sends reads first on the port's request link. It was
reviewed twice by reading the requirements and the plan. The first version
(new chains first, a round-robin pointer for each kind) gave RN-1 to RN-6, and
the second version, as built, gave RQ-1 to RQ-7. Serving all chains in the
order they became ready, without the two kinds, was measured as well and
still let hits wait 41 and 44 cycles on seeds 1 to 23.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RN-1
     - With a pointer per kind, a started chain that has just sent its first
       piece as a new chain takes its place in the started rotation by slot
       number, ahead of a started chain that was waiting, and a one-line read
       that reopens one slot again and again can move the started pointer
       past a waiting chain every time.
     - serious
     - Each kind keeps its ready chains in a FIFO, and a chain joins at the
       tail when it becomes ready.
     - ``make formal`` (turn proof), ``rr1_arid_fairness``.
   * - RN-2
     - A new chain that waits behind ten other new chains and one started
       chain of 16 same-ID lines waits for 10 new pieces and 5 pieces of the
       started chain, which breaks the specification's "no other chain sends
       more than one piece ahead".
     - serious
     - The specification now states the guarantee of the rule as built: one
       piece of each new chain ready earlier and one started piece for every
       two of those.
     - Documents.
   * - RN-3
     - Ordering new chains by slot lets new chains that became ready after a
       waiting hit go first, 11 new and 6 started pieces in a constructed
       case of the paced load (35 to 41 cycles).
     - serious
     - New chains are served in the order they became ready.
     - ``load_80_spread``.
   * - RN-4
     - A started piece can wait for up to 63 started pieces and 128 first
       pieces of new chains, and reorder entries do not limit new chains,
       because each started piece frees an entry for a new one-line read.
     - minor
     - Accepted. Every piece is still served, and the specification states
       the bound by chains ready earlier.
     - ``make formal`` (turn proof).
   * - RN-5
     - The count of new chains in a row restarted whenever no started chain
       was ready, and a started chain's next piece becomes ready only after
       the read-ahead decision, so a single started chain went once in four.
     - minor
     - The count restarts only when a started chain starts.
     - ``make formal`` (turn proof).
   * - RN-6
     - The hit budget gave no figure for the port, "a handful" for R and up
       to 24 cycles at issue, and did not add up to 40.
     - serious
     - The budget now gives each stage its rule and its longest measured
       wait. The stages' longest waits still add up to more than 40 and the
       bound rests on the measured load, listed as a known issue.
     - ``load_80_spread``, ``load_80``, ``load_80_scattered``.
   * - RQ-1
     - A chain whose next line arrives in the cycle its current piece
       drains could join no FIFO or join one twice.
     - serious
     - A slot joins exactly once when it becomes ready and does not start,
       and assertions check that the queued slots are the ready ones, each
       once and in the FIFO of its kind.
     - Assertions in ``hyd_port_turn`` in every test, ``make formal``.
   * - RQ-2
     - The proposed sentence "no chain sends more than one piece ahead of a
       waiting piece of its kind" is false: a new chain's later lines go
       ahead as started pieces.
     - minor
     - The sentence was dropped, and the specification states the bound for
       each kind.
     - Documents.
   * - RQ-3
     - The piece already chosen at a hand-over to follow the piece in
       progress was missing from both guarantees.
     - minor
     - Both guarantees count it.
     - Documents.
   * - RQ-4
     - The proposal said a read in the bank waits for older writes of its
       line by stamp, while the bank orders by arrival. Ordering by stamp
       there could deadlock a read and a write of one line.
     - serious
     - Nothing orders by stamp at issue. A read that reaches the bank first
       may be performed first, as the specification allows.
     - ``rr4_read_passes_writes``, ``rw1_write_behind_set_reads``.
   * - RQ-5
     - A pressed write without a credit could hold the port's request link,
       and under unpaced one-beat reads writes get one link cycle in 17.
     - minor
     - Only cycles in which the write side offers a request with its credit
       count, and the link never waits for a write. The share of 1 in 17
       under unpaced reads is accepted.
     - ``uncached_write_under_polling``, ``random_traffic``.
   * - RQ-6
     - The issue allowance is exceeded by the design's own turns: four
       other requesters in the array build at up to 4 cycles each, plus
       pressed or released writes and the port's own older reads in the
       bank.
     - serious
     - Not changed. The budget gives the turns as they are and the longest
       measured issue wait, and the known issues list the budget.
     - ``load_80_spread``, ``load_80``.
   * - RQ-7
     - The budget summed to exactly 40 with allowances that only the load
       justifies, on too few seeds, and left out the wait of a read for the
       pass of a complete MSHR.
     - minor
     - The figures now come from seeds 1 to 124 of the edge build and more
       seeds of the array build, and the pass wait is listed with RW-3.
     - ``load_80_spread``, ``rw3_hit_behind_full_merge``.
