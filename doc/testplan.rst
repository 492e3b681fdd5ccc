Hydroid LLC test plan
=====================

We verify the cache at the top level against one transaction-level reference
model, written from the interface specification without reading the RTL.
Six units also get a testbench of their own: the requester port, the
crossbar, the slice, the throttle and maintenance units, the memory port and
the registers. A small testbench of the tag and data arrays drives both of
their sub-banks in one cycle, which the slice does not do while issue
reserves the arrays for a whole bank. Expected values always come from the
reference model or an independent calculation, never from the design.

Testbench
---------

The testbench is class-based SystemVerilog without UVM, and both the
project's simulator and Verilator run it unchanged. It contains:

- an AXI4 master BFM per requester port, issuing constrained-random bursts
  of every kind, size and alignment with random IDs and AxUSER, and random
  backpressure on R and B,
- an AXI4 slave model per memory port with a set latency (60 cycles by
  default), random backpressure on every channel, R returned out of order
  across IDs, stored poison bits, and SLVERR or DECERR injected on chosen
  lines,
- an APB driver that reads, writes and expects PSLVERR,
- the reference model, a flat memory with per-partition dirty and stash
  accounting that predicts read data, response order and the latency bounds,
- a scoreboard that checks every R beat and every B against the model.

Random bursts are drawn by ``randomize()`` on the transaction class. Its
constraints hold the AXI4 rules (WRAP bursts of 2, 4, 8 or 16 beats from an
address aligned to the size, INCR bursts that stay in their 4 KiB page, FIXED
bursts of at most 16 beats) and the shape of our traffic: FIXED bursts of 1 to
4 beats, no more than the test's line limit per INCR or WRAP burst, and half
of the full-width INCR bursts made of whole lines. A test sets the weights of
burst kinds, narrow sizes, unaligned starts, AxLOCK, AxUSER and full strobes
through its knobs, which the class turns into ``dist`` constraints, and each
draw is given an address window (hot lines, one conflict set or a cold page)
and the number of IDs in ``randomize() with``. The weights sit in a class
constraint, because Verilator draws every value of an inline ``dist`` alike.
Write data and strobes are filled in ``post_randomize()``, so the solver never
sees the payload. A failed ``randomize()`` is a test error.

Verilator hands every ``randomize()`` call to an external solver, at about
40 ms a draw. On the array testbench ``random_traffic`` (seed 1, about 3,000
draws) took 24 s of simulation and 118 s of solver time, and
``stress_maint_chain`` ran past the 900 s limit. The coverage build therefore
defines ``HYD_HAND_DRAW``, and there the transaction draws the same fields step
by step under the same rules. Line and branch coverage thus comes from bursts
of the same shape and weights, drawn by other code than in the simulator runs.

A test is chosen with ``+TEST=name`` and runs on fixed seeds through
``make test BUILD=array`` or ``make test BUILD=edge SEED=n``. Every test runs
in both builds unless the tables say otherwise. A cycle watchdog fails a test
that hangs. Tests print each figure they measure as a line
``MEASURE name value unit``, and a figure beyond its target as a ``MISS``
line, which fails the test as an error does. The test list marks each test
as gating or as a known failure with its reason. A known run is reported with
its count of errors and of target misses and with any assertion failure, so
a known test that fails on anything but its figure shows it.

Invariants
----------

These hold in every test, with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Invariant
     - How it is checked
   * - Every read returns the last write in slice order.
     - The scoreboard accepts, for every line piece, exactly the values that
       a legal serialization allows under the ordering rules of the
       interface specification, and nothing else.
   * - No partition's dirty count exceeds its cap.
     - An assertion in each slice compares every owner's dirty count with
       its share of the cap, and the testbench reads CNT_DIRTY against
       PART_DIRTY_CAP after every phase of a test.
   * - After flush_done the memory model equals the flat model.
     - On the rise of ``flush_done_o`` the testbench compares the memory
       model with every write whose B came before it. Writes with B still in
       flight may take either value.
   * - The hash is a bijection that preserves color.
     - A formal proof at ``HydReducedCfg`` shows that the slice's inverse
       undoes the port's hash for every address and bank map, and that bits
       39:12 pass unchanged. The same properties run as assertions in
       simulation.
   * - The memory ports keep their rules.
     - The memory model fails on any burst other than 64-byte INCR, an ID
       outside the specified form, a partial WSTRB outside the fill-error
       case, more than 64 writes outstanding, a fill read of a line with a
       write outstanding, or RREADY or BREADY low after reset.
   * - AXI and APB handshakes follow their protocols.
     - Concurrent assertions on every channel of every port.

Requirements' corner cases
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``dr02_write_to_evicting_line``
     - A 16-byte completion write to a line that another port's miss is
       evicting, with the memory W channel slowed so the write-back entry
       drains during the copy. The write's bytes and the evicted data both
       reach memory, and a later read returns the merged line.
   * - ``way_mask_shrink``
     - Partition 1 fills ways 0 to 7 with dirty lines, and its way mask then
       shrinks to ways 8 to 15. The old lines still hit, CNT_VALID and
       CNT_DIRTY still count them, and eviction and FLUSH_ALL write them to
       memory.
   * - ``dr07_flush_at_cap``
     - FLUSH_ALL issued with a partition at its cap while every port keeps
       writing to it. The flush must end within 4 x D + 1,000 cycles on the
       array build (D = 64), where D is the dirty lines per slice at the
       start, because the walker gets at least every second freed
       write-back entry. On the edge build the bound is 8 x D + 1,000 cycles
       (D = 512), because each slice frees one entry every 4 cycles through
       the shared memory port.
   * - ``same_id_four_slices``
     - Four same-ID reads to four slices, the first missing, with the
       reorder buffer filled by other IDs. The reads return in AR order and
       ARREADY stays low only while the buffer is full.
   * - ``port_ready``
     - Misses to a slow memory fill one port's reorder buffer. ARREADY stays
       low until an entry has left on R, and the next read is then accepted
       and returns its data. A 16-line burst that finds two entries free is
       accepted, and the read behind it waits until the burst's own pieces
       have freed enough entries.
   * - ``bankmap_reject``
     - A bank map write on a cache with one valid line answers PSLVERR and
       leaves BANKMAP unchanged. AWREADY and ARREADY return, and traffic
       continues with the old hash.

Design-review tests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``dr01_read_then_write``
     - A read miss on X from one port, then a partial write to X from
       another before the fill returns. Both complete, the read returns the
       old line, and a later read returns the merged line.
   * - ``dr03_full_write_into_fetching_mshr``
     - A partial write miss, then a full-line write to the same line before
       the fill, with long memory latency and enough other misses to reuse
       every MSHR. Both lines read back correctly.
   * - ``dr04_wrap_offsets``
     - WRAP reads and writes at every start offset, size and length.
   * - ``dr06_small_caps``
     - Caps of 0, 1 and 3 under traffic. Every dirtying write is written
       through, CNT_DIRTY stays 0, and hit waits stay within the bound. It is
       a known failure. Its unpaced narrow bursts keep R busy, and a narrow
       piece holds R for up to 64 beats, beyond the paced full-width load of
       the bound, so hits wait one to a few hundred cycles (71 to 73 in
       ``make test`` runs).
   * - ``dr06_small_caps_paced``
     - Caps of 0, 1 and 3 for partitions 1 to 3, given to 4 KiB pages in
       turn, under the paced 80% load of ``load_80``: a mixed phase of 6,000
       cycles on a 60-cycle memory, then a miss-heavy phase of 3,000 cycles
       on a 150-cycle memory. No hit may wait more than 40 cycles in either
       phase, and CNT_DIRTY is polled throughout and never passes a cap.
       Where every share is zero (the array build) memory equals the model
       before any flush, and in both builds after FLUSH_ALL. The load is
       then cut by a reset, and the partition registers read their reset
       values.
   * - ``dr08_flush_partial_misses``
     - FLUSH_ALL with partial write misses outstanding and no other
       traffic. Memory equals the model at ``flush_done_o``.
   * - ``dr08_flush_with_writes``
     - FLUSH_ALL while every port keeps writing. Memory equals the model at
       ``flush_done_o``.
   * - ``dr09_poison``
     - A double-bit error injected into a dirty line, which is then evicted,
       refetched, cleaned and written through. Every read of it answers
       SLVERR, and memory holds its poison bit.
   * - ``dr09_poison_maint``
     - A poisoned word through CLEAN of a range, eviction and refetch, a
       write-through at a zero cap and a dirty eviction. Memory holds the
       word with its poison bit after each, and every read of the line
       answers SLVERR.
   * - ``dr10_fill_error_window``
     - The memory answers SLVERR to the fill of a partial window write.
       Memory then holds the written bytes, written with partial strobes,
       the event follows that write's B, and the error is logged.
   * - ``dr11_bankmap_mid_burst``
     - A bank map write issued between the beats of a write burst, on an
       empty cache (accepted) and on a cache with a valid line (PSLVERR).
       The burst completes in both cases.
   * - ``dr15_cq_zeroing``
     - A 4 KiB queue window zeroed with tagged full-line writes, then 256
       untagged 16-byte completions, each polled after its event. No queue
       line is fetched from memory, the zeroing gives no pulse, and every
       poll hits (CNT_READ_HIT 256, CNT_READ_MISS 0).
   * - ``dr14_flush_packed``
     - The flush target with the dirty lines packed into the top eight page
       colors.
   * - ``dr16_youngest_copy``
     - Two writes to one clean line at the cap, with memory backpressure, so
       two copies wait in the write-back buffer. An eviction and a read
       follow, and the read returns the second write.
   * - ``sr1_flush_done_pending_write``
     - One dirty line, FLUSH_ALL, and 40 cycles later a 16-byte write miss
       with a 100-cycle memory. ``flush_done_o`` rises only after the
       write's bytes are in memory.
   * - ``sr2_power_fail_under_writes``
     - Power fails with 2,048 dirty lines of one partition per slice while
       every port streams full-line write misses to another partition. The
       flush must end within 5,000 cycles, the flush budget plus the drain
       of the write-back entries and MSHRs already busy.
   * - ``sr3_fill_error_partial_entry``
     - A 16-byte write miss whose fill fails, with the memory W channel
       held, then a read of the line. The read returns memory's bytes merged
       with the 16 written bytes, or SLVERR, never stale bytes with OKAY.
   * - ``sr4_flush_inflight_dirty``
     - FLUSH_ALL started in each of the 12 cycles around a write hit on a
       clean line and around the fill pass of a partial write miss. Memory
       equals the model at ``flush_done_o`` in every run.
   * - ``sr5_clean_inv_outstanding_miss``
     - One partial write miss and one read miss outstanding, traffic
       stopped, then CLEAN_INV of scope all. At DONE, CNT_VALID is 0 for
       every partition and a bank map write is accepted.
   * - ``sr6_burst_interleave``
     - A two-line read with ID 1 whose second line misses, then a one-line
       read hit with ID 2. ID 2's data returns between ID 1's lines within
       the hit bound.
   * - ``rr1_arid_fairness``
     - A read miss with ARID 2 on a 150-cycle memory and 16 one-line hits
       with ARID 2 behind it, then a hit with ARID 9 from another slice,
       offered from 12 cycles before to 28 cycles after the miss's data is
       due, in steps of two. Reads sent ahead of each case move the chain
       to other reorder-buffer entries (0, 21, 42 and 63 reads), 84 cases
       over all ports. ARID 9's first beat must come within 13 cycles of its
       AR: the idle 10, one turn of the return link, and one line of ARID 2
       (two beats) on R.
   * - ``rr2_fill_dirty_victim_hit``
     - A read miss, or a 16-byte write miss, to a set whose 16 ways are all
       dirty, on an 80-cycle memory, so its fill pass evicts a dirty line.
       From 8 cycles before the fill is due to 12 after, in steps of four,
       the other ports send reads of lines of the same bank and sub-bank for
       three cycles and a 16-byte write to a dirty one in the fourth. Every
       read hits, and every read that counts as a hit returns its first beat
       within 40 cycles. A read whose line gets one of the fourth cycle's
       writes before its first beat is raced and does not count. Exactly one
       of the 16 dirty lines is in memory after the fill pass, and memory
       equals the model after FLUSH_ALL. Both banks and sub-banks of every
       slice.
   * - ``rr2_partial_write_at_cap``
     - Partition 1 at its cap share of two dirty lines per slice. Two
       16-byte writes to each of eight clean lines (two in each bank and
       sub-bank), each followed for three cycles by reads from the other
       ports of lines of its bank and sub-bank, and then a 16-byte write
       miss in each bank. Memory must hold every written line whole, with
       the model's bytes around the written ones, CNT_DIRTY is polled
       throughout and never passes the cap, and memory equals the model
       after FLUSH_ALL.
   * - ``rr4_read_passes_writes``
     - Port 0 sends four full-line writes to one bank and, once their W beats
       are in, a hit to the other sub-bank, while the other ports keep the
       bank busy with reads and full-line writes of cached lines. The hit
       must return within the idle 10 cycles plus one issue turn of each
       other busy requester (the reads and the writes of every other port,
       and port 0's writes), 17 cycles in the array build and 15 in the edge
       build. A read of the last write's line offered 4 cycles after its
       WLAST may come before the write's B, so it must return exactly the
       model's line without the write or exactly the line with it, never a
       mix of the two. A second read after the B must return the line with
       the write.
       Every bank of every slice, then the traffic cut by a reset.
   * - ``rr5_cap_both_banks``
     - Partition 1 one line below its cap share of four lines per slice.
       Two ports, or every port, then write one line each, alternating
       between the slice's two banks, all in the same cycle or with bank 1 a
       cycle later, as 8-byte write hits on clean lines or as full-line
       write misses. Exactly one write takes the last place of the share
       and memory holds each of the others, CNT_DIRTY is polled throughout
       and never passes the cap, and memory equals the model after
       FLUSH_ALL.
   * - ``tag_inject_single_bit``
     - ERR_INJECT with TAG and DOUBLE for each slice in turn, and once with
       DOUBLE low, then a full-line write miss to a line X of that slice on
       an idle cache. A tag injection flips one bit whatever DOUBLE holds,
       so the read of X must answer SLVERR and count one in ERR_COUNT 2,
       with TAG_PARITY in ERR_STATUS and IRQ_STATUS, the slice and set in
       the log and ``irq_o`` high. The line whose tag differs from X's in
       its two lowest bits (same slice and set, never written) must then
       miss and return memory's line, and X must miss again.
   * - ``fills_behind_many_writebacks``
     - Partition 1 in way 0 only, partition 0 in the others, memory B's 600
       to 700 cycles after the last W beat and R after 20. k dirty lines of
       one slice (k = 5, 6, 7, 8 and 10) are evicted by full-line writes of
       partition 1 and then read, so each fill waits for its write-back's
       B, and reads of four other lines follow from another port. Each of
       the four fills must reach memory within 40 cycles of its AR (8 to 9
       on an idle cache), and each held fill within 40 cycles of its B (a
       target on the array build, the rule on the edge build).
   * - ``rw1_write_behind_set_reads``
     - Sixteen resident lines of one set, which the other ports read back to
       back with several reads each in flight for 3,000 cycles. Port 0 writes
       one of them whole and then a line of another set of the same bank and
       sub-bank every 20 cycles with new IDs. The first write's B must come
       within 2,000 cycles of its AW, and every read returns the model's
       data.
   * - ``rw3_hit_behind_full_merge``
     - A 150-cycle memory, and the other ports keep 48 misses of one bank in
       flight so every MSHR of the slice is busy and misses queue. In 16
       rounds, each started once three quarters of the MSHRs are busy and a
       quarter as many misses again wait (within 2,000 cycles, or the round
       counts as an error), port 0 writes a line X of that bank whole and sends six reads
       of X with their own IDs, right behind the write in every other round
       and after its B in the others. A read sent with the write is accepted
       before the write's B, so it is raced and does not count, and the test
       reports how many there were and their worst wait. Every read of X
       that counts as a hit must return its first beat within 40 cycles. It
       is a known failure on both builds. Of the reads sent after the B,
       those that find the MSHR's merge slots full wait in the wait queue
       behind the misses.
   * - ``uncached_write_under_polling``
     - Partition 5 without ways and a 4 KiB window of it with event 9, and a
       60-cycle memory. Port 1 keeps 4, then 8, reads of one line in flight,
       each with an ARID of its own and sent again as soon as its data is
       in, so every read misses. Four 16-byte writes to the line, with gaps,
       come untagged through the window from port 0, tagged with partition 5
       from port 0, or untagged from port 1 itself. Each write must get its
       B within 2,000 cycles of being offered, its pulse must follow the
       memory B of its line (no pulse for a tagged write), and the next poll
       accepted after both must return the written bytes.
   * - ``polled_line_writes``
     - Every register at its reset value, so partition 3 has no ways, and a
       memory that answers R 40 to 80 cycles after AR and B 20 cycles after
       the last W beat. In each of 16 rounds port 2 polls two random lines
       of one slice and bank, drawn with the testbench's hash, with 64-byte
       reads of partition 3 (ARIDs 0 to 7 for one line and 8 to 15 for the
       other). It keeps 4 to 7 reads of each line in flight and offers each
       line a new read every other cycle. Every read misses, so each line
       always has a miss in flight that holds reads. After 300 to 460 cycles
       port 1 writes 16 bytes to each line, back to back, while the polling
       goes on. A write waits only for the miss that holds reads when it
       reaches the slice, so at most one fill read of its line may be issued
       between its AW handshake and its B, and the B must come within 2,000
       cycles of the AW handshake. Memory holds every written line at the
       end.

Protocol model cases
--------------------

Each counterexample of the protocol models becomes a directed test. The
memory model's latency and backpressure are set per test so that the
requests meet as they did in the model. The cases of the wait queue and
parking rules are in the section above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``dr_model_1``
     - FLUSH_ALL with no dirty line, then a partial write miss with a slow
       fill. ``flush_done_o`` follows the B of the fill's write-through, and
       memory equals the model.
   * - ``dr_model_2``
     - A partial write miss whose fill gets SLVERR, the memory W channel held
       off, then a read of the line. The read's AR follows the B and it
       returns memory merged with the written bytes.
   * - ``dr_model_3``
     - A read miss outstanding, then CLEAN_INV of scope all with no other
       traffic. At DONE no line is valid and a bank map write is accepted.
   * - ``dr_model_4``
     - A dirty line written back by CLEAN_INV with its B delayed, then a
       read miss on it. The AR waits for the B and the read returns the
       written data.
   * - ``dr_model_5``
     - A full-line write miss written through under CLEAN_INV, then a read
       miss that copies from that entry while its W beats drain. The read
       returns the written data.
   * - ``dr_model_6``
     - Two write-back entries of one line (a marked write-through and a
       walker write-back) with memory held off, then a read miss. It copies
       the younger entry.
   * - ``dr_model_7``
     - A partial write miss, a full-line write to the line before a long
       fill, then misses that reuse every MSHR. The data of every line is
       checked.
   * - ``dr_model_8``
     - A read miss, then a write to the line from another port before the
       fill. The read returns the old line and a later read the new one.
   * - ``dr_model_9``
     - FLUSH_ALL started while a fill pass that installs a dirty line is
       between S1 and S2. At ``flush_done_o`` no line is dirty and memory
       equals the model.
   * - ``dr_model_10``
     - A cap share of one, with writes to clean lines in both banks of a
       slice in the same cycle and in consecutive cycles. The dirty count
       never passes the cap.
   * - ``dr_model_11``
     - A read miss from one port and a partial write to the same line from
       another before the fill. Both complete, in that order.
   * - ``dr_model_12``
     - Two write-back entries free, then a write-through hit and a fill pass
       with written bytes and a dirty victim ready in consecutive cycles.
       The pass waits at issue and nothing is lost.
   * - ``dr_model_13``
     - A dirty line evicted with its B delayed, then a read miss on it. The
       AR waits for the B.
   * - ``dr_model_14``
     - A read hit followed in the next cycle by a partial write to the same
       line from another port. The read returns the line before the write.

Wait queue and hit path under load
----------------------------------

These tests cover the read wait queue, the reservation of freed MSHRs and
the port's parking of same-ID reads. The ``model_`` tests are the
counterexamples of the protocol models' queue rules (cases 15 to 25 of the
models' README). A fill read's cycle on the memory port tells which waiter
got an MSHR, so most checks are on the order of those ARs. The memory model
returns fills in request order in these tests, so MSHRs free in a known
order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``hr1_all_ports_one_bank``
     - Every port sends a full-line write to one bank in the same cycle,
       repeatedly. No port stalls another, and every line reads back.
   * - ``hr2_mshr_reservation``
     - Every MSHR of a slice busy while both banks' queue heads and writes
       wait. Each freed MSHR is taken by one waiter with one lookup.
   * - ``hr3_misses_then_hit``
     - Four misses of one port to one bank, then a hit of that port. The hit
       returns within the bound while the misses are out.
   * - ``hr5_queue_fill_error_partial``
     - The SR-3 case with the read entering through the wait queue. It never
       returns stale bytes with OKAY.
   * - ``hr7_head_rotation``
     - Six reads to one line, then misses to other lines of the same bank.
       The misses allocate at once.
   * - ``hr8_head_exempt``
     - A head with a reserved MSHR allocates it although the queue holds
       other reads.
   * - ``same_id_line_write_between``
     - Two same-ID reads of one line with a write from another port between
       them. The younger read never returns the line before the write when
       the older returns it after.
   * - ``bankmap_reads_queued``
     - A bank map write while reads wait in the queues. The drain waits for
       them, and they use the old map.
   * - ``reset_reads_queued``
     - Reset with reads in the wait queues, then an access in the first
       cycle the ports accept.
   * - ``queue_largest``
     - Every port's reorder buffer full of reads that queue in one bank. The
       queue never refuses one, and all return.
   * - ``model_park_same_id``
     - The line's miss is made full (a 16-byte write miss and four merged
       reads), then two reads with ARID 0x2a of that line from one port, and
       after the fill a full-line write from another port. The younger read
       never returns the line before the write while the older returns the
       line after it, and the merged reads return the line before the write.
   * - ``model_head_rotation``
     - A read queued behind its line's full miss, then four misses to other
       lines of the same bank with a 400-cycle memory. Every miss's fill
       read leaves before the blocking line's fill returns.
   * - ``model_head_exempt``
     - All 32 MSHRs of a slice busy, then reads A and B of one bank. A's fill
       read follows the first free and leaves before B's.
   * - ``model_queue_order``
     - All 32 MSHRs busy and a read queued, then a new read of the same bank
       timed 0 to 20 cycles after the first fill returns. The queued read's
       fill read leaves first.
   * - ``model_oldest_waiter``
     - All 32 MSHRs busy, then a partial write waiting for any MSHR and a
       queued read in the other bank, in both orders. The older waiter's fill
       read leaves first, and the write's bytes read back.
   * - ``model_pass_on``
     - All 32 MSHRs busy with fills returning 40 cycles apart. A partial
       write to x waits, then read A of x and read B of y queue. A merges
       behind the write, and B's fill read leaves before a third MSHR frees.
   * - ``model_head_sees_free``
     - A read queued behind a full miss, then a read of another line of the
       bank 0 to 8 cycles later while MSHRs are free. Both complete, which
       the watchdog checks.

Feature tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``smoke``
     - A few reads and writes on every port after initialization.
   * - ``random_traffic``
     - Constrained-random traffic of every burst kind from every port, with
       backpressure on R, B and every memory channel.
   * - ``burst_kinds``
     - FIXED, narrow, unaligned, WRAP and sparse-strobe writes inside one
       line of every slice, first into missing lines and then into cached
       ones. Each line reads back equal to the model's image with the bursts
       merged in beat order, and FIXED, narrow and WRAP reads with AxLOCK
       return the same bytes. Then random bursts weighted to these kinds,
       30% of them exclusive, under backpressure. Every R beat and B is
       OKAY, and memory equals the model after FLUSH_ALL.
   * - ``hash_placement``
     - Misses under several bank maps. Each fill read appears on the memory
       port and with the ARID slice field that the hash predicts.
   * - ``partition_ways``
     - Ordinary and stash placement under way and stash masks, an uncached
       partition, and stash lines beyond the stash limit installed as
       ordinary lines, checked through CNT_VALID and CNT_STASH.
   * - ``high_watermark``
     - Dirty lines pushed past the high watermark are cleaned in the
       background until each slice is below its share.
   * - ``cap_reject``
     - A cap below a slice's dirty count answers PSLVERR and keeps the old
       cap, under traffic.
   * - ``event_pulse``
     - Untagged window writes that hit, miss with a full line and miss
       partially, in every slice. Each pulses its event once, after which a
       read returns the written bytes, and tagged writes give no pulse.
   * - ``window_rules``
     - Overlapping windows (the lowest number wins), tagged and untagged
       writes, default partitions, and PSLVERR for a bad size or base.
   * - ``event_merge``
     - Untagged window writes to two slices whose lines become readable in
       the same cycle give one pulse, and every pulse follows a readable
       line.
   * - ``maint_scopes``
     - CLEAN and CLEAN_INV with scopes all, partition and range, including
       range edges, and START while busy (PSLVERR).
   * - ``flush_all_dirty``
     - FLUSH_ALL with 256 dirty lines per slice and no other traffic. Every
       line is in memory at ``flush_done_o``, the line counts match the
       model, and MAINT_STATUS shows DONE and FLUSH_DONE. Later writes make
       lines dirty again, and ``flush_done_o`` stays high until the next
       START.
   * - ``power_fail_flush``
     - A power failure on a quiet cache. ``flush_done_o`` rises, later
       writes reach memory at once, and START answers PSLVERR until reset.
   * - ``err_single_bit``
     - An injected single-bit error is corrected and counted on every read.
   * - ``err_double_bit``
     - An injected double-bit error answers SLVERR on every beat of a full
       and of a partial read, and is counted and logged with its slice, set,
       way and address.
   * - ``err_tag_parity``
     - An injected tag error answers SLVERR, invalidates the way and logs
       set and way.
   * - ``err_mem_resp``
     - SLVERR and DECERR on fills of reads and on write-backs. Status,
       counters, the first-error log and ``irq_o`` follow IRQ_ENABLE.
   * - ``regs_access``
     - Reset values, every RW field, and every PSLVERR rule of the
       specification through the top-level APB port.
   * - ``edge_shared_port``
     - Edge build only. Misses into 64 sets whose 16 ways are dirty in both
       slices, so fills and write-backs of both contend for the shared port.
       Then two rounds of FLUSH_ALL under fill reads from every port, the
       first with the reads in sets that hold no dirty line and the second
       with the reads in every set after the 64 sets are dirtied again. The
       memory model checks the ARID and AWID slice fields and that no fill
       passes a write of its line. Every write burst has its two W beats
       with WLAST on the second, and in the middle 80% of each flush no slice
       gets two write bursts in a row. Fills of both slices go out during
       each flush, and memory equals the model at ``flush_done_o``. The order
       of fill reads also depends on MSHRs and returns, so it is measured and
       not checked. The requester watchdog (6,000 cycles without a
       handshake) stops the test if the reads stall during a flush.
   * - ``edge_shared_port_clean``
     - Edge build only. The 64 sets are dirtied in every way as above and
       one line of every other set, then CLEAN of all lines runs under fill
       reads into every set. The same checks as in ``edge_shared_port`` show
       that reads go on during CLEAN.
   * - ``flush_reads_slow_w``
     - Array build. FLUSH_ALL of 2,048 dirty lines per slice under fill
       reads into every set, while every memory port takes a W beat in half
       the cycles at random (about one write burst in four cycles). Fills of
       every slice must go out during the flush, memory port 0 carries
       slice 0's write bursts with two W beats each, and memory equals the
       model at ``flush_done_o``.
   * - ``counter_both_banks``
     - Both banks of every slice hit one partition every cycle for 1,000
       cycles, then miss. CNT_READ_HIT and CNT_READ_MISS of every partition
       equal the reference model's counts exactly.
   * - ``counter_error_burst``
     - Injected data errors of one source in consecutive cycles in both
       banks of a slice. The error counters are exact, and the first error is
       logged with its kind, slice, set, way and line.
   * - ``bankmap_during_miss``
     - Bank-map writes while a read miss, and then a partial write miss, of
       an empty cache are in flight. The write waits for the drain and is
       refused while the slice still holds the miss.
   * - ``miss_behind_partial_wb``
     - A miss to a line whose partial write-back entry (left by a fill error)
       waits unsent while the memory's W channel stalls. The fill follows
       that entry's B, and the read returns the merged bytes.

Targets
-------

Each target test fails when its figure misses the bound in the Performance
section of the interface specification, measured as that section defines.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Test
     - Measure
     - Setup
   * - ``idle_hit_latency``
     - ``idle_hit_latency``
     - A line written and then read on an idle cache, from every port to
       every slice.
   * - ``load_80``
     - ``max_hit_wait_80pct``, ``bank_utilization_max``, each per phase
     - The paced 80% load of full-width bursts of one to four lines, in
       three phases. The mixed phase (12,000 cycles) sends 20% of the
       accesses to fresh lines on a memory that answers in 40 to 100
       cycles. The miss-heavy phase (6,000 cycles) sends 60% to fresh lines
       on a 150-cycle memory and keeps the MSHRs full. The block is then
       reset and the hot lines are written again, so in the all-hit phase
       (8,000 cycles) every access hits.
   * - ``load_80_scattered``
     - ``max_hit_wait_80pct``, ``raced_reads_80pct``, per phase
     - Random lines of the hot region written once each with a full-line
       write, the ports in turn with at most 24 writes in flight each, then
       40 idle memory cycles and nothing else waited for, so the slice may
       still be installing lines when the paced 80% load starts. Every burst
       starts at one of those lines (at its page's start when it would cross
       the page). The edge build writes 800 lines, its memory answers in 20
       cycles, and no fresh lines follow for 2,000 cycles. The array build
       writes 1,200, its memory answers in 40 to 100 cycles, and 20% of the
       bursts start at fresh lines for 2,500 cycles.
   * - ``load_80_spread``
     - ``max_hit_wait_80pct``, ``raced_reads_80pct``, ``hit_stage_max``
     - The same as the edge build's ``load_80_scattered``, on both builds,
       but the 800 lines are drawn over the whole address space, so the
       later lines of most bursts miss and return from the 20-cycle memory
       while other reads hit. The test also reports the longest wait of any
       counted hit in each stage (port, crossbar, issue, pipeline, response
       queue, return and R), and for each of the ten worst hits how many
       line pieces went ahead of it on R.
   * - ``window_ack_latency``
     - ``window_ack_latency``
     - One-line writes to a window on an idle cache, hitting and missing.
   * - ``cq_hit_rate``
     - ``cq_read_hit_rate``
     - The completion-queue setup of the specification, 50,000 completions.
   * - ``cq_hit_rate_short``
     - ``cq_read_hit_rate``
     - The same setup with 5,000 completions, for the regular test list.
   * - ``flush_target``
     - ``flush_all_cycles``
     - Array build only. The specification's flush setup, with the dirty
       lines spread over every set.

The 40-cycle hit bound leaves room on R for a few line pieces ahead of a
hit, so it assumes full-width reads. A piece is at most two beats
for a full-width read, but up to 16 beats for a FIXED burst and up to 64 for
a narrow INCR burst. ``load_80`` and ``dr06_small_caps_paced`` therefore
offer full-width reads of whole lines.

Reset
-----

The block has one reset domain, so each test below resets the whole block.
The BFMs and the memory model reset with it, and the reference model restarts
from the memory model's contents, since the cache loses its dirty lines.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``reset_first_access``
     - Requests are held valid from reset on. They are accepted in the first
       cycle that AWREADY and ARREADY rise, miss, and see reset register
       values.
   * - ``reset_mid_traffic``
     - Reset asserted at a random cycle of random traffic, then traffic
       again with an access in the first cycle the ports accept.
   * - ``reset_mid_flush``
     - Reset asserted during FLUSH_ALL and during a bank map drain.
       ``flush_done_o`` is low after reset and the block works normally.
   * - ``reset_during_init``
     - Reset asserted again during initialization. No port accepts anything
       until the second initialization ends, and APB works throughout.

Stress
------

The stress tests run maintenance operations, partition and bank map writes,
memory errors and power failure while every requester port keeps up random
traffic, and then cut each of these with a reset. The traffic is the soak's
set-up (partitions 1 to 5 with random way masks, stash ways and caps, and
three windows over pages of the hot region), with more of the rarer bursts
than elsewhere: 30% FIXED, 30% WRAP, half of them narrow. About one request
in eight is an untagged 16-byte or full-line write to a window line, or a
read of one. Each round draws its own load (a request offered in 25% to 60%
of cycles per port), memory latency (20 to 120 cycles, or 150 to 360 in a
quarter of the rounds), backpressure, and share of requests to one
conflicting set (15% or 40%). Read data is checked against the reference model as in every
test, and memory is compared with the model at each rise of
``flush_done_o``.

Memory can be compared exactly after a CLEAN or CLEAN_INV only for lines
that no request touches after the START write. These tests therefore write
8 to 64 probe lines at 0x20_0000_0000, tagged with partition 6, and wait for
their B before the START. An operation whose scope covers them must leave
them in memory at DONE. After CLEAN_INV of partition 6 or of the probe
range, a read of each probe line must miss.

A hang is caught by a watchdog of its own. It fails the test when no
requester or memory port has had a handshake for 2,048 cycles while a
transfer is open. The longest wait that the specification allows with no
handshake anywhere is initialization, at most 1,024 cycles. Every other long
wait in these tests (memory latency, a bank map drain, writes held by
FLUSH_ALL until ``flush_done_o``) has traffic on some port while it lasts,
so twice the initialization bound leaves margin and still ends a hang
quickly. The environment's watchdog (6,000 cycles without a requester
handshake) stays on as well.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``stress_maint_chain``
     - Three rounds of six operations started back to back, each a random
       pick of CLEAN, CLEAN_INV or FLUSH_ALL over all lines, a partition or
       a range (the probe range or two pages of the hot region). Right
       after each START comes one of: a second START, a MAINT_BASE_LO write
       (both must answer PSLVERR), or a bank map write, which must be
       refused unless a CLEAN_INV is running. The probes are rewritten
       before about half of the operations, and a partition's way mask and
       cap are changed after about a third. The cache is then emptied, a
       new bank map is written, and four more operations run on the new
       hash.
   * - ``stress_reprogram``
     - Three rounds of twelve steps under traffic, each a new way mask and
       dirty cap for one of partitions 1 to 5, a bank map write, or CLEAN
       of a partition. A cap may be refused, and PART_DIRTY_CAP must then
       read the old value. No CNT_DIRTY may pass the cap in force after any
       step. Each round ends with FLUSH_ALL under traffic.
   * - ``stress_flush_errors``
     - 768 dirty lines (array build) and eight more whose write-back the
       memory answers with SLVERR or DECERR. FLUSH_ALL under traffic, and
       during it partial writes and reads of lines whose fill fails and
       reads of lines with a poisoned word. Failed fills and poisoned lines
       answer SLVERR, ERR_COUNT 3 and 4 rise by exactly the failed fills
       and refused write-backs, and memory equals the model at
       ``flush_done_o`` outside the refused lines. A last round has the
       power fail during an operation while fills still fail.
   * - ``stress_power_fail_maint``
     - Four rounds of 512 dirty lines (array build), probes and traffic, in
       which ``power_fail_i`` rises at a random point of a CLEAN, CLEAN_INV
       or FLUSH_ALL. The probes are in memory at ``flush_done_o``,
       MAINT_STATUS shows POWER_FAIL, FLUSH_DONE and DONE, and START
       answers PSLVERR. Each round ends with a reset.
   * - ``stress_reset_points``
     - Ten rounds, two of each scenario: the operation chain, partition
       writes, bank map writes before and during an operation, FLUSH_ALL
       with failing fills and poisoned lines, and a power failure during an
       operation. Reset is asserted 30 to 2,500 cycles into the scenario,
       whatever it is doing, for 2 to 16 cycles. Every port offers a read
       and a write while in reset, and both must be accepted in the first
       cycle the port accepts. The registers, counters and error log are
       back at their reset values, and each partition's counts equal the
       model's.

Each stress test passes in both builds on every seed run so far, and none
has found data corruption or a hang. The runs below are ``make
test-run-NAME.SEED.gate`` with the final test code (the test list's seeds
are 1 for the array build and 11 for edge). A run took 20 seconds to 3
minutes on a shared machine (one minute on average), and the five tests
together take 3 to 8 minutes per build.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Test
     - Array seeds
     - Edge seeds
     - Longest run
   * - ``stress_maint_chain``
     - 1, 3 to 7
     - 11, 13 to 17
     - 179 s
   * - ``stress_reprogram``
     - 1, 3 to 7
     - 11, 13 to 17
     - 103 s
   * - ``stress_flush_errors``
     - 1, 3 to 7
     - 11, 13 to 17
     - 96 s
   * - ``stress_power_fail_maint``
     - 1, 3 to 7
     - 11, 13 to 17
     - 74 s
   * - ``stress_reset_points``
     - 1, 3 to 7
     - 11, 13 to 17
     - 106 s

Seeds 2 (array) and 12 (edge) also passed, on a version without the long
memory latency. An earlier version of ``stress_reset_points`` failed on
array seed 1 in the register block's APB assertion (a setup phase not
followed by an access phase). That was the test's own fault: it stopped a
scenario in the cycle an APB access had started and asserted reset only at
the next falling edge. Reset now goes low in the same instant.

The existing random, soak, reset, power-fail and error tests were also run
over seeds that the test list does not use, and every run passed.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Tests
     - Array seeds
     - Edge seeds
   * - ``random_traffic``
     - 20 to 29
     - 20 to 29
   * - ``rel_soak``, ``rel_soak_reset``, ``reset_mid_traffic``,
       ``rel_maint_under_traffic``
     - 20 to 28
     - 20 to 28
   * - ``reset_mid_flush``, ``power_fail_flush``,
       ``sr2_power_fail_under_writes``, ``rel_power_fail_reset``,
       ``err_single_bit``, ``err_double_bit``, ``err_tag_parity``,
       ``err_mem_resp``
     - 20 to 22
     - 20 to 22

Formal and model runs
---------------------

``make formal`` proves the hash properties above, that the request
crossbar delivers every request once to its slice and keeps credits, that
the response return loses and duplicates no beat, keeps a line's two beats
together and grants a waiting slice within six cycles, that the FIFO keeps
order, that the memory port never issues a fill read of a line while a
write of that line waits for its B, that the wait queue keeps its order and
issues each read once, and that the round-robin arbiter grants in rotation order.
These proofs are unbounded. The reorder buffer's same-ID order and the
MSHR and write-back buffer ownership rules are proved only to a bound (9 and
11 cycles from reset), and the MSHR proof holds the reservation input at
zero. ``formal/README.rst`` lists every proof with its configuration,
engine, depth and run time. The protocol models run through ``make model``
outside CI, with the wait queue, MSHR reservations and same-ID parking
included.

Coverage
--------

``make coverage`` builds the top-level testbench of both builds and every
unit testbench under Verilator with line, branch and user coverage, runs the
whole test list and the Verilator runs of the unit testbenches, and merges
the results. The goal is 90% of the RTL's lines and of its branches, taken
from Verilator's own summary of the ``rtl/`` points of the top-level runs.
The unit testbenches are reported beside that figure and do not count
towards it. Assertion code is left out (the build defines ``SYNTHESIS``),
and every other exclusion stands in ``lint/coverage.vlt`` with its reason.

Cover points
------------

Each cover point below is a cover property or a coverpoint of the same name
in ``dv/tb/hyd_cover_*.sv``. Those modules are bound into the units, one file
per unit, and read the units' ports wherever the ports carry the event.
A point is met when every bin of it was hit in some top-level run of either
build, as the coverage files record it. A point that is missed, or absent
from the testbench, fails ``make coverage`` and stays in the known issues of
the README with its reason until a test reaches it. The report takes the
names from the first line of each row, so a row keeps all its names there.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Reached when
   * - ``read_hit``, ``read_miss``
     - A read line request hits, or misses and allocates an MSHR.
   * - ``write_hit_clean``, ``write_hit_dirty``
     - A write hits a clean or a dirty line.
   * - ``full_line_write_miss``
     - A full-line write allocates without a fill read.
   * - ``merge_read``, ``merge_write``
     - A read or a write merges into an MSHR.
   * - ``write_waits_for_reads``
     - A write waits for an MSHR that holds reads.
   * - ``s1_outcome``
     - Each S1 outcome of a request: hit, merge, wait for its MSHR,
       allocate, wait for any MSHR, retry and parity error.
   * - ``mshr_full``
     - A request waits because every MSHR is busy.
   * - ``mshr_merge_full``
     - A request waits because its MSHR holds four merged requests.
   * - ``wait_queue_enter``
     - A read leaves its request entry for the bank's wait queue because no
       MSHR was free (``no_mshr``), because its line's MSHR held four merged
       requests (``merge_full``), or because the queue already held reads
       (``behind``).
   * - ``wait_queue_rotate``
     - The queue head goes back to the tail, because the MSHR it waits for is
       still full while other reads wait, or because S1 turned it away again.
   * - ``wait_queue_leave``
     - S1 accepts the queue head, which allocates an MSHR, hits or merges.
   * - ``wait_queue_high_water``
     - A bank's wait queue holds 16 reads, and 64 reads. The queue has an
       entry for every read the ports can have outstanding and never fills,
       so these depths stand in for a full queue.
   * - ``req_entries_full``
     - All read entries, or all write entries, of one port in a bank are
       taken.
   * - ``reserve_to_head``, ``reserve_to_write``
     - A queue head, or a write that waits for any MSHR, is looked up with
       the MSHR reserved for it.
   * - ``reserve_both_banks``
     - An MSHR is reserved while both banks of the slice have a waiter, and
       goes to the bank with the older one.
   * - ``reserve_pass_on``
     - A reserved waiter hits or merges, and its reservation passes on.
   * - ``head_takes_unreserved``
     - A queue head takes an MSHR that was free without a reservation.
   * - ``park_same_id``, ``park_release``
     - A read is parked at the port behind an older same-ID read of its line,
       and is released to its slice once that read's first beat is in.
   * - ``copy_from_writeback``
     - A miss copies its fill from a write-back entry with a full mask.
   * - ``wait_partial_writeback``
     - A miss waits for the B of a partial write-back entry.
   * - ``fill_held_by_tracker``
     - A fill read is held for a write of its line.
   * - ``writeback_full``
     - The write-back buffer has no free entry.
   * - ``tracker_full``
     - The memory port has 64 writes outstanding.
   * - ``rob_full``
     - ARREADY is low because the reorder buffer is full.
   * - ``credits_exhausted``
     - A port's read or write waits for a request-buffer credit, because
       its entries in the target bank are full.
   * - ``wrap_mid_line``
     - A WRAP burst starts in the middle of a line.
   * - ``r_interleave``
     - R beats of two IDs interleave at a line boundary.
   * - ``write_through_cap``
     - A dirtying write is written through at the cap.
   * - ``zero_share``
     - A write of a partition whose cap share is zero.
   * - ``high_watermark_clean``, ``cap_clean``
     - The walker cleans a partition in the background, started by the high
       watermark or by a partition at its cap with dirty lines.
   * - ``stash_install``, ``stash_over_limit``
     - A stash line is installed in a stash way, or as ordinary past the
       limit.
   * - ``no_allowed_way``
     - A miss of an uncached partition completes without installing.
   * - ``event_pulse``, ``event_merged``
     - An event pulses, or two pulses of one event fall in one cycle.
   * - ``fill_error_partial_write``
     - The partial-strobe write after a fill error.
   * - ``poison_wuser``, ``poison_ruser``
     - A poisoned word leaves on WUSER, or arrives on RUSER.
   * - ``ecc_single``, ``ecc_double``, ``tag_parity``
     - Each error kind of a slice is detected.
   * - ``mem_error_fill``, ``mem_error_write``
     - SLVERR and DECERR arrive on a fill and on a write-back.
   * - ``bankmap_accept``, ``bankmap_reject``, ``bankmap_mid_burst``
     - A bank map write is committed, rejected, or drains a half-received
       burst.
   * - ``maint_op_scope``
     - Each operation with each scope (a cross).
   * - ``maint_busy_reject``
     - START while busy.
   * - ``flush_hold_writes``
     - A write is held between the walkers' end and ``flush_done_o``.
   * - ``flush_walker_claim``
     - After a fill pass or a write took the previous freed write-back
       entry, the walker takes the next one ahead of a waiting fill pass.
   * - ``wbb_entry_held``
     - During a walk, a fill pass or a write takes the one entry held back
       after a walker take.
   * - ``power_fail_during_op``
     - Power fails during a software operation.
   * - ``reset_mid_traffic``, ``first_cycle_access``
     - Reset with requests outstanding, and a handshake in the first cycle
       the ports accept.
   * - ``reset_state``
     - Reset asserted during initialization, idle, traffic, maintenance, a
       bank map drain and a power-fail flush.
   * - ``edge_arbitration``
     - Both edge slices request the shared memory port in one cycle.

Release audit
-------------

Before release we went through the requirements and every rule of the
interface specification and looked for a top-level test that checks each one
against the reference model in both builds. The table lists the rules with
the tests that check them. Tests whose names start with ``rel_`` were added
in this audit. Unless the table says otherwise, every test runs in both
builds.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Tests
   * - The driver's calls: bank map on an empty cache, partition 3 with ways
       0x00F0, stash ways 0x0030 and a cap of 512, window 5 at
       0x8_4000_0000, CLEAN_INV of partition 3, FLUSH_ALL and flush_done
     - ``rel_driver_calls``, ``hash_placement``, ``maint_scopes``
   * - Bank bits fold into the slice and the set bits below the page
       offset only, and the hash is a bijection
     - ``hash_placement``, ``rel_driver_calls``, the hash proof
   * - Partition and stash hint on AxUSER, untagged writes assigned by a
       window, DEFAULT_PART
     - ``partition_ways``, ``window_rules``, ``rel_window_change``,
       ``rel_reset_defaults``
   * - Reset values at work: tagged partitions other than 0 are uncached,
       no window matches, partition 0 holds no stash lines
     - ``rel_reset_defaults``, ``reset_first_access``
   * - A full-line write allocates without a fill read
     - ``dr15_cq_zeroing``, ``window_ack_latency``, ``rel_driver_calls``
   * - A partial write merges with the fill in its MSHR
     - ``dr01_read_then_write``, ``dr03_full_write_into_fetching_mshr``,
       ``dr_model_7``, ``event_pulse``, ``rel_cap_allowed_ways``
   * - B follows the slice's acceptance of every line piece, in AW order per
       AWID across slices
     - ``rel_b_order``, ``window_ack_latency``
   * - The event pulses once the merged line is readable, tagged writes give
       no pulse, and pulses of one cycle merge
     - ``event_pulse``, ``event_merge``, ``dr10_fill_error_window``
   * - A disabled or moved window leaves its lines' owner and stash flag,
       and read counters go to the partition of the request
     - ``rel_window_change``
   * - Requests matched before a window change keep the old window, and
       later ones see the new one
     - ``rel_window_race``
   * - No dirty count passes its cap, and a dirtying write at the cap is
       written through
     - every test (caps are read after each phase), ``dr06_small_caps``,
       ``dr_model_10``, ``cap_reject``, ``dr16_youngest_copy``,
       ``rel_driver_calls``
   * - A write-through miss is installed clean only in an invalid or clean
       allowed way, and not at all when every allowed way is dirty
     - ``rel_cap_allowed_ways``
   * - The high watermark starts background cleaning
     - ``high_watermark``, ``cap_clean``
   * - SECDED per 64 bits, tag parity, SLVERR on an uncorrectable read
     - ``err_single_bit``, ``err_double_bit``, ``err_tag_parity``,
       ``dr09_poison``, ``dr09_poison_maint``, ``rel_poison_rules``
   * - ERR_COUNT counts reads of the data array, including a dirty eviction
       and a clean, and the written-back word is the corrected one
     - ``rel_err_count_evict``, ``counter_error_burst``
   * - A poisoned word stays poisoned after a write of part of it, and a
       word that arrived on RUSER counts when a hit reads it
     - ``rel_poison_rules``
   * - Memory errors, the first-error log and ``irq_o`` under IRQ_ENABLE,
       MAINT_DONE and FLUSH_DONE in IRQ_STATUS
     - ``err_mem_resp``, ``power_fail_flush``, ``rel_driver_calls``
   * - Every read returns the last write in slice order
     - the scoreboard, in every test
   * - Memory equals the flat model at ``flush_done_o``
     - every FLUSH_ALL and power-fail test, ``rel_mem_port_rules``,
       ``rel_power_fail_reset``
   * - The five corner cases of the requirements
     - ``dr02_write_to_evicting_line``, ``way_mask_shrink``,
       ``dr07_flush_at_cap``, ``same_id_four_slices``, ``bankmap_reject``
   * - Burst kinds, sizes, strobes and exclusive accesses answered OKAY
     - ``random_traffic``, ``dr04_wrap_offsets``
   * - W beats are taken only for a burst whose AW was taken, and not
       during initialization
     - ``rel_w_after_aw``
   * - Read ordering: same ARID in AR order, a line piece never split,
       RLAST
     - the requester BFM, in every test, ``same_id_four_slices``,
       ``sr6_burst_interleave``, ``model_park_same_id``
   * - Bank map sequence: ports held, drain, refusal on a non-empty cache,
       refusal of a bad position without the drain
     - ``bankmap_reject``, ``dr11_bankmap_mid_burst``,
       ``bankmap_during_miss``, ``bankmap_reads_queued``, ``rel_apb_rules``
   * - A bank map write waits for initialization and for a running
       maintenance operation
     - ``rel_bankmap_drain``
   * - Memory port burst form, IDs, strobes and outstanding limits
     - the memory model, in every test, ``tracker_full``
   * - Fill beats of different reads may interleave
     - ``rel_mem_port_rules``
   * - W beats of consecutive write-backs follow without idle cycles, and
       in the edge build write bursts alternate between the slices
     - ``rel_mem_port_rules``
   * - A fill follows the B of a write of its line, or copies a full
       write-back entry
     - ``dr16_youngest_copy``, ``miss_behind_partial_wb``, ``dr_model_4``,
       ``dr_model_13``
   * - An ordinary register access has two wait states
     - ``rel_apb_rules``
   * - The register port works from the first cycle after reset and
       during initialization
     - ``rel_apb_first_cycle``, ``rel_apb_rules``, ``regs_access``
   * - Reset values, PSTRB and the PSLVERR rules, including MAINT_CMD and
       the range registers while busy and FLUSH_ALL ignoring its scope
     - ``regs_access``, ``maint_scopes``, ``window_rules``, ``cap_reject``,
       ``rel_apb_rules``
   * - Maintenance under traffic covers what was accepted before START
     - ``rel_maint_under_traffic``, ``maint_scopes``,
       ``sr5_clean_inv_outstanding_miss``
   * - Power failure replaces a running operation, and reset clears it
     - ``power_fail_flush``, ``sr2_power_fail_under_writes``,
       ``rel_power_fail_reset``
   * - Power failure during initialization, and held high through a reset
     - ``rel_power_fail_init``
   * - A reset under traffic, then an access in the first cycle the ports
       accept, with nothing written back of the discarded lines
     - ``reset_mid_traffic``, ``reset_mid_flush``, ``reset_during_init``,
       ``reset_reads_queued``, ``rel_power_fail_reset``, ``rel_soak_reset``
   * - Partitions, windows, tagged traffic and maintenance together, with
       the caps and the flat model checked throughout
     - ``rel_soak``, ``rel_soak_reset``
   * - The performance targets
     - ``idle_hit_latency``, ``load_80``, ``window_ack_latency``,
       ``cq_hit_rate_short``, ``flush_target`` (array build only)

The new tests were run one at a time with
``make test-run-<name>.<seed>.<status> BUILD=array`` on seed 1 and
``BUILD=edge`` on seed 11. The other tests of the table were not run again in
the audit. Their status is the one in the test list.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Test
     - Array
     - Edge
     - Stimulus and check
   * - ``rel_driver_calls``
     - pass
     - pass
     - The driver's calls in order, 64 queue lines zeroed and eight
       completions polled, partition 3 written past its cap (CNT_DIRTY 3
       reads 512, the rest written through), CLEAN_INV of partition 3,
       FLUSH_ALL, and a refused bank map write on the full cache.
   * - ``rel_cap_allowed_ways``
     - pass
     - pass
     - Partition 4 with a cap of zero writes into sets where partition 5
       holds two dirty lines, or one dirty and one clean line, in the same
       two ways. Reads from an uncached partition show which lines were
       installed.
   * - ``rel_window_change``
     - pass
     - pass
     - Window 5 disabled and then moved one page up while its stash lines
       stay resident.
   * - ``rel_err_count_evict``
     - pass
     - pass
     - A corrected line read three times and evicted dirty counts four, a
       cleaned one counts one, and memory holds the corrected data.
   * - ``rel_poison_rules``
     - pass
     - pass
     - A word poisoned on RUSER, then written in part and in whole, with
       evictions between.
   * - ``rel_b_order``
     - pass
     - pass
     - Every MSHR of a slice busy on a 1,500-cycle memory, then a partial
       write miss to it and a write with the same AWID to another slice.
   * - ``rel_mem_port_rules``
     - pass
     - pass
     - Random traffic with interleaved fill beats, then FLUSH_ALL of 512
       dirty lines per slice on a memory that never stalls.
   * - ``rel_maint_under_traffic``
     - pass
     - pass
     - CLEAN of all lines, CLEAN_INV of a range and CLEAN_INV of a
       partition while other lines take random traffic and partial writes
       race the START.
   * - ``rel_power_fail_reset``
     - pass
     - pass
     - Reset during a power-fail flush under write traffic, with a read and
       a write offered in the first cycle after it.
   * - ``rel_window_race``
     - pass
     - pass
     - Untagged writes to all 64 lines of window 5, three cycles apart,
       while the window is disabled. Writes whose B came before the
       register write must be stash lines of partition 3, writes whose AW
       came after it lines of partition 0.
   * - ``rel_w_after_aw``
     - pass
     - pass
     - Every write offers its W beats ahead of AW, from reset on, with AW
       held back at random. No W beat is taken before its AW.
   * - ``rel_bankmap_drain``
     - pass
     - pass
     - A bank map write during initialization (taken), one behind CLEAN_INV
       of everything on a quiet cache (taken after DONE) and one behind
       CLEAN (refused after DONE).
   * - ``rel_power_fail_init``
     - pass
     - pass
     - ``power_fail_i`` rises 50 cycles after reset, and then stays high
       through a reset. Each time the flush ends, later writes go to memory
       and START is refused. A reset with the input low restores normal
       operation.
   * - ``rel_soak``
     - pass
     - pass
     - Four rounds of random way masks, stash masks, caps, watermarks,
       stash limits and windows over the hot pages, tagged traffic with one
       random operation inside it, and FLUSH_ALL every second round. Seeds 2
       to 4 (array) and 12 to 14 (edge) also pass.
   * - ``rel_soak_reset``
     - pass
     - pass
     - Three rounds of the same set-up and traffic with CLEAN or CLEAN_INV
       started, cut by a reset. A tagged read and an untagged write are
       offered in the first cycle the ports accept, and every counter and
       register is back at its reset value. Seeds 2 and 3 (array) and 12
       (edge) also pass.
   * - ``rel_reset_defaults``
     - pass
     - pass
     - Tagged, untagged, stash-hinted and window-address requests on a
       cache with reset register values.
   * - ``rel_apb_rules``
     - pass
     - pass
     - Access timing during initialization and after it, a refused bank
       map position, and maintenance registers written while CLEAN runs.
   * - ``rel_apb_first_cycle``
     - pass
     - pass
     - A register read whose setup phase is sampled 2, 3, 4 and 5 rising
       edges after ``rst_ni`` rises. Every read is answered with the ID, and
       one whose setup cycle falls while the reset release passes the
       synchronizer takes at most two more wait states.

Rules added for release
-----------------------

A second pass over the specification found seven rules that no top-level test
gated. Each now has a test of its own in both builds, with expected values
from the reference model and the specification's text. The memory model's
ready check was also brought in line with the memory port rules. RREADY and
BREADY may now be low after reset only within 16 cycles of an error response
that the port took, because the specification lets a port drop them only
while a run of error responses has filled its error queue, "for a few
cycles". Without error responses the check is as strict as before.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Test
     - Array
     - Edge
     - Stimulus and check
   * - ``gaps_inject_traffic``
     - pass
     - pass
     - ERR_INJECT is written 10 cycles into random reads and partial writes
       on 24 lines of one slice and 24 of the others, so it lands on the
       slice's first fills and writes. Writes never touch word 0. A single-bit
       injection must leave every read OKAY with the model's data, a
       double-bit one must turn exactly one line into SLVERR on every beat
       (and no other line), and a tag injection under reads of the slice
       must answer SLVERR only there. In each case ERR_STATUS, ERR_COUNT
       (the one kind counts, the others stay 0) and the log (kind, slice,
       set and a line of the traffic) are checked after a sweep read of
       every line.
   * - ``gaps_inject_partial``
     - pass
     - pass
     - A double-bit injection on an idle slice, followed by a write of word
       3 of a resident line. The injection corrupts the lowest word written,
       so the next read must answer SLVERR and the error must be logged.
       Rewriting that word then reads OKAY, because the injection was used.
   * - ``gaps_counter_exact``
     - pass
     - pass
     - 64 two-line reads of partition 2, cold and then hot, then 128 narrow
       single-piece reads, count exactly 128 misses and 128 hits per pass in
       CNT_READ_MISS and CNT_READ_HIT, and a write of any value clears only
       its own register. Six fill errors (SLVERR and DECERR) count exactly
       6 in ERR_COUNT 3, and one CLEAN of five lines whose write-backs fail
       counts exactly 5 in ERR_COUNT 4.
   * - ``gaps_mem_error_queue``
     - pass
     - pass
     - 24 fills per slice are held at the memory and released together, two
       of three failing. Then a CLEAN of 16 dirty lines per slice whose B
       all carry SLVERR and 24 reads per slice whose fills all fail are
       held and released in one cycle. RREADY or BREADY must drop at least
       once, and only within the ready check's window (48 low cycles in the
       array build, 28 in the edge build). ERR_COUNT 3 and 4 must equal the
       number of failed fills and write-backs, and every line then reads
       back the model's data.
   * - ``gaps_log_order``
     - pass
     - pass
     - Lines with one corrected word in each bank of each slice. Two ports
       read two of them with their AR handshakes in one cycle, each way
       round, and the log must name the lower slice, or bank 0 within a
       slice. A tag parity line is then read 4 cycles before to 8 cycles
       after a corrected line of the other bank. The tag error must stay in
       the log up to an offset exactly one larger when it is in bank 0 than
       when it is in bank 1 (2 and 1 measured), which is the tag of bank 0,
       data of bank 0, tag of bank 1, data of bank 1 order. Both errors count
       in every trial.
   * - ``gaps_cap_below_wm``
     - pass
     - pass
     - Partition 3 with a cap share of 4 and a watermark share of 8 fills
       its cap in every slice and then waits 3,000 cycles. No memory write
       may occur and the dirty lines must stay out of memory. Write misses
       and write hits on clean lines must then be written through, one
       memory write each, with CNT_DIRTY unchanged. After a CLEAN of the
       partition, writes dirty lines again.
   * - ``gaps_fill_after_b``
     - pass
     - pass
     - In each slice a dirty line is evicted while its memory port holds
       every B. A read of that line and then reads of four other lines of
       the slice, with other IDs, are issued. The four must complete while
       the B is held, the first must not be fetched until the B is
       released, and all return the model's data.
   * - ``gaps_fixed_max``
     - pass
     - pass
     - FIXED bursts of 16 beats, the longest that AXI4 allows, as writes and
       reads of 1 to 32 bytes a beat, aligned and not. Each is one line piece, so
       writes land in beat order and every read beat carries the same
       bytes. A FIXED hit must pass another ID's two-line burst whose second
       line misses, between its two pieces. Another ID's hit must not wait
       for a FIXED miss, a younger read of the same ID must wait for it,
       and no beat of another burst may fall inside a FIXED burst.

The new tests were run with ``make test-run-<name>.<seed>.gate`` on seeds 1
and 2 in both builds. After the change to the memory model's ready check,
``random_traffic``, every ``err_`` test, ``rel_err_count_evict`` and
``rel_mem_port_rules`` were run again on their listed seeds and pass.

A FIXED burst of 256 beats, as in the design review's CR-1, breaks the AXI4
limit of 16 beats for FIXED, and the specification leaves an illegal burst
undefined. The test therefore covers the 16-beat case only.

The saturation of ERR_COUNT, CNT_READ_HIT and CNT_READ_MISS is not reached.
The counters are 32 bits wide, reset to 0, and any write clears them, so
software can't preset them near the top. A partition's read counters grow by
at most two per slice per cycle (eight per cycle in the array build), so
2^32 counts take more than 500 million cycles, far beyond a simulation.
``gaps_counter_exact`` checks exact counts and the clear instead.

The slice-before-memory-port part of the log order has no test. A memory
error reaches the log a few cycles after its response, depending on the
error queues, so a test can't place it in the same cycle as a slice error.
