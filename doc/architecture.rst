Hydroid LLC architecture
========================

Hydroid is a write-back last-level cache built from identical slices. A
requester port splits each burst into line requests, hashes each line to a
slice and a set, and sends it over the request crossbar to that slice. A slice
has two banks, and the pipeline of a bank decides in its second stage (S1)
whether a request hits, merges into a miss already in flight, allocates a new
miss or waits in its request buffer. Misses live in MSHRs until the memory
port returns the line, and a fill pass then picks a victim and installs the
line. Dirty lines leave through a write-back buffer and a memory port that
keeps their addresses until B. The whole block runs on one 400 MHz clock with
one active-low asynchronous reset.

This document explains how the block is built. What is seen at the ports and
registers is defined in the Hydroid LLC interface specification, which wins
wherever the two seem to differ.

Block diagram
-------------

::

      requester ports (AXI4 slave, 256 bit)                 APB4
    +--------+  +--------+  +--------+  +--------+     +-----------+
    | port 0 |  | port 1 |  | port 2 |  | port 3 |     | registers |--> irq_o
    +--------+  +--------+  +--------+  +--------+     +-----------+--> flush_done_o
    AR split, hash, windows, reorder buffer, R               |
    W collect, write tracking, B                             | configuration,
    one line request per cycle, sent on credits              | counts, errors
        |           |           |           |                |
    +----------------------------------------------+         |
    | request crossbar         response return     |         |
    +----------------------------------------------+         |
    whole lines back, one per port and cycle, round robin    |
        |           |           |           |                |
    +--------+  +--------+  +--------+  +--------+           |
    |slice 0 |  |slice 1 |  |slice 2 |  |slice 3 |-----------+
    +--------+  +--------+  +--------+  +--------+--> event_o (ORed)
        |           |           |           |
    +--------+  +--------+  +--------+  +--------+
    | mem 0  |  | mem 1  |  | mem 2  |  | mem 3  |
    +--------+  +--------+  +--------+  +--------+
      memory ports (AXI4 master, 256 bit)

In the edge build two slices share memory port 0. Inside a slice the two
banks share the miss handling::

                   line requests from the crossbar
                  |                               |
     +------------v-------------+   +-------------v------------+
     | bank 0 (even sets)       |   | bank 1 (odd sets)        |
     | request buffers, 4/port  |   | request buffers, 4/port  |
     | issue <- fill, walker    |   | issue <- fill, walker    |
     | 2 sub-banks of tag, data |   | 2 sub-banks of tag, data |
     | S0 tag, state            |   | S0                       |
     | S1 CAMs, tags, outcome   |   | S1                       |
     | S2 data read or write    |   | S2                       |
     | S3 SECDED, merge, to WBB |   | S3                       |
     | S4 response, merge write |   | S4                       |
     +--------------------------+   +--------------------------+
         |            |                  |              |
     MSHR file (32) and line buffers   write-back buffer (16) and send queue
     flush marks, events               walkers and dirty vectors
     partition counters                maintenance controller
     response queues, round robin      status and error events
         |  fill reads                   |  write-backs
         +----------------> memory port <+

Builds
------

One top, ``hyd_llc``, takes one configuration struct (``hyd_cfg_t``) and the
AXI and APB request and response structs as type parameters. Thin build tops
fix the parameters.

.. list-table::
   :header-rows: 1

   * - Build top
     - Slices
     - Capacity
     - Requester ports
     - Memory ports
   * - ``hyd_llc_array``
     - 4
     - 4 MiB
     - 4
     - 4, one per slice
   * - ``hyd_llc_edge``
     - 2
     - 2 MiB
     - 3
     - 1, shared by both slices

Both builds use 40-bit addresses, 256-bit data on every AXI port, 64-byte
lines (two beats), 16 ways and 1,024 sets per slice, 16 partitions, 32 stash
windows and 32 event outputs. Each slice has 32 MSHRs and a 16-entry
write-back buffer, each requester port has a 64-entry reorder buffer, and each
memory port has a 64-entry write tracker. Proofs and trial layouts use
``hyd_llc_reduced`` with ``HydReducedCfg`` (64 sets, 4 ways, 8 MSHRs,
4 write-back entries, 16 reorder and 16 tracker entries), which is the same
RTL at a smaller size.

Units
-----

The table lists the modules in the order a request meets them, followed by
the units beside the request path.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Module
     - File
     - Job
   * - ``hyd_llc``
     - ``rtl/top/hyd_llc.sv``
     - Top. Synchronizes the reset release and the power-fail input, opens
       the requester ports after initialization, ORs the slices' events and
       gathers the idle signal.
   * - ``hyd_port``
     - ``rtl/port/hyd_port.sv``
     - Requester port. Keeps read and write credit counters per slice bank,
       stamps requests with the age count and sends one line request per
       cycle, reads first.
   * - ``hyd_port_ar``
     - ``rtl/port/hyd_port_ar.sv``
     - AR register and read splitter. Cuts one line piece per cycle, takes
       its reorder entry and parks the hashed request in the slot of its
       slice bank.
   * - ``hyd_port_window``
     - ``rtl/port/hyd_port_window.sv``
     - Matches a real line address against the 32 windows and picks the
       partition, stash flag and event.
   * - ``hyd_port_park``
     - ``rtl/port/hyd_port_park.sv``
     - Same-ID reads of one line. Tails of every ARID and line, parked reads
       and the offer of released ones.
   * - ``hyd_port_wr``
     - ``rtl/port/hyd_port_wr.sv``
     - AW register and W collector. Merges the beats of each line piece into
       a line with a byte mask and registers one write request.
   * - ``hyd_xbar``
     - ``rtl/xbar/hyd_xbar.sv``
     - Request crossbar. Registers each port's request toward its slice and
       returns the slices' credits.
   * - ``hyd_slice``
     - ``rtl/slice/hyd_slice.sv``
     - Slice. Two banks with shared MSHRs, write-back buffer, walkers,
       counters and events. Its types are in ``hyd_slice_pkg``.
   * - ``hyd_bank_issue``
     - ``rtl/slice/hyd_bank_issue.sv``
     - Issue stage of one bank. Fill passes first, then round robin over
       the requesters, set hazard, sub-bank reservations, response credits
       and the bank's oldest MSHR waiter.
   * - ``hyd_bank_resv``
     - ``rtl/slice/hyd_bank_resv.sv``
     - Array reservations of one bank, per sub-bank and operation kind.
   * - ``hyd_req_buf``
     - ``rtl/slice/hyd_req_buf.sv``
     - Read and write entries of every port in one bank, the write data
       store and the credits.
   * - ``hyd_wait_queue``
     - ``rtl/slice/hyd_wait_queue.sv``
     - Read wait queue of one bank.
   * - ``hyd_tag_pipe``
     - ``rtl/slice/hyd_tag_pipe.sv``
     - S0 and S1 of one bank. Tag and state read, CAM lookups at S1,
       parity, compare, outcome, dirty decision, tag and state writes at S2.
   * - ``hyd_tag_arrays``
     - ``rtl/slice/hyd_tag_arrays.sv``
     - Tag RAM of one bank in two sub-banks, and its line-state array.
   * - ``hyd_fill_victim``
     - ``rtl/slice/hyd_fill_victim.sv``
     - Install decision of a fill pass. Allowed ways, dirty or written
       through, and the victim.
   * - ``hyd_way_alloc``
     - ``rtl/slice/hyd_way_alloc.sv``
     - Ways a fill may use, from the owner's way and stash masks.
   * - ``hyd_victim_sel``
     - ``rtl/slice/hyd_victim_sel.sv``
     - 2-bit SRRIP victim among the allowed ways.
   * - ``hyd_data_pipe``
     - ``rtl/slice/hyd_data_pipe.sv``
     - S2 to S4 of one bank. Data read or write, SECDED, merge, lines to the
       write-back buffer, read responses and window events.
   * - ``hyd_data_array``
     - ``rtl/common/hyd_data_array.sv``
     - Data array of one bank in two sub-banks, with the SECDED encoders of
       each sub-bank, one set of decoders, poison and error injection.
   * - ``hyd_mshr_file``
     - ``rtl/slice/hyd_mshr_file.sv``
     - 32 MSHRs. CAM, allocation and merge, fill reads, copies from the
       write-back buffer, fill passes and responses from the line buffers.
   * - ``hyd_mshr_reserve``
     - ``rtl/slice/hyd_mshr_reserve.sv``
     - Reservation of free MSHRs for the oldest waiter of each bank.
   * - ``hyd_mshr_line_buf``
     - ``rtl/slice/hyd_mshr_line_buf.sv``
     - Line-buffer RAMs of the MSHRs.
   * - ``hyd_wbb``
     - ``rtl/slice/hyd_wbb.sv``
     - Write-back buffer. CAM, copies, reservations, data RAMs and the send
       queue toward the memory port.
   * - ``hyd_mem_port``
     - ``rtl/mem/hyd_mem_port.sv``
     - Memory port. Write-back intake, AW and W queues, write tracker, B
       order, R routing.
   * - ``hyd_mem_fill_issue``
     - ``rtl/mem/hyd_mem_fill_issue.sv``
     - Fill intake, tracker compare, held fills, release queue and the AR
       register.
   * - ``hyd_mem_err_queue``
     - ``rtl/mem/hyd_mem_err_queue.sv``
     - Queues of R and B error events toward the registers.
   * - ``hyd_slice_rsp``
     - ``rtl/slice/hyd_slice_rsp.sv``
     - Read response and write acknowledge queues of a slice. Each port's
       hit and MSHR queues take turns.
   * - ``hyd_rsp_return``
     - ``rtl/xbar/hyd_rsp_return.sv``
     - Response return. One whole line per port and cycle, the slices
       taking turns, acknowledges on one lane per slice.
   * - ``hyd_port_rob``
     - ``rtl/port/hyd_port_rob.sv``
     - Reorder buffer and R channel.
   * - ``hyd_port_turn``
     - ``rtl/port/hyd_port_turn.sv``
     - Slots of the same-ID read chains and their turns on R.
   * - ``hyd_port_bresp``
     - ``rtl/port/hyd_port_bresp.sv``
     - Write tracking entries and the B channel.
   * - ``hyd_flush_marks``
     - ``rtl/slice/hyd_flush_marks.sv``
     - Slice-side record of each MSHR for maintenance marks, retirement and
       window events.
   * - ``hyd_walker``
     - ``rtl/slice/hyd_walker.sv``
     - One walker per bank. Initialization, maintenance passes and the
       background cleaner.
   * - ``hyd_dirty_vec``
     - ``rtl/slice/hyd_dirty_vec.sv``
     - Per-set dirty marks of one bank and the find-next search.
   * - ``hyd_maint_ctrl``
     - ``rtl/slice/hyd_maint_ctrl.sv``
     - Maintenance sequencer of a slice. Write-through, marks, drain, walk,
       retirement, B and done.
   * - ``hyd_part_counters``
     - ``rtl/slice/hyd_part_counters.sv``
     - Per-partition line counts of a slice, dirty and stash grants against
       the shares.
   * - ``hyd_slice_event``
     - ``rtl/slice/hyd_slice_event.sv``
     - Window events of a slice and the count of lines queued for memory.
   * - ``hyd_slice_count``
     - ``rtl/slice/hyd_slice_count.sv``
     - Status toward the registers. Read and error counts of each cycle,
       the log candidate, maintenance levels.
   * - ``hyd_regs``
     - ``rtl/regs/hyd_regs.sv``
     - APB4 slave. Address decode and the transfer sequence, with one module
       per register group: ``hyd_regs_ports`` (bank map and its drain,
       default partitions), ``hyd_regs_maint_cmd`` and ``hyd_regs_maint``
       (maintenance), ``hyd_regs_errors`` (errors, injection, interrupt),
       ``hyd_regs_parts`` (partitions and cap check), ``hyd_regs_windows``
       (stash windows) and ``hyd_regs_counters`` (partition counters).
   * - Common
     - ``rtl/common/``
     - Packages, RAM wrappers and macro models, FIFO, age-bounded
       round-robin arbiter, synchronizers, SECDED encoder and decoder.

Address hash
------------

A line address is split into a slice select, low set bits below the 4 KiB page
offset, color set bits above it, and the tag.

.. list-table::
   :header-rows: 1

   * - Field
     - Array build
     - Edge build
   * - byte in line
     - 5:0
     - 5:0
   * - slice
     - 7:6
     - 6
   * - low set bits
     - 11:8 (set 3:0)
     - 11:7 (set 4:0)
   * - color set bits
     - 17:12 (set 9:4)
     - 16:12 (set 9:5)
   * - tag
     - 39:18
     - 39:17

Set bit 0 selects the bank. The bank map names up to four address bits at
positions 12 to 39. Their values flip bits 11:6 through a fixed fold matrix
(the interface specification gives it with an example), so the DRAM bank bits
spread lines over slices and low sets while the color bits pass through
unchanged. Because the fold only reads bits at or above 12 and only writes
bits below 12, applying it twice gives the address back.

The ports hash with ``line_hash`` from ``hyd_pkg``. Inside the slice every
line is kept hashed, and ``line_unhash`` rebuilds the real address for fill
reads, for the range scope of maintenance and for error logs. The
write-back buffer stores the fold of each line as it is written, so the real
address of a write-back needs no bank map logic on its way to memory. The map
changes only while the cache is empty, so the stored fold cannot go stale.

A bank map write is committed only on an empty cache. The registers raise
``hold_requests``, which the top registers into the ports' accept input, so
AWREADY and ARREADY drop while W, R and B keep flowing. After three settling
cycles the registers wait until the idle signal has been high for two cycles
in a row. The map is then committed if every slice reports no valid line, and
otherwise the write answers PSLVERR and the map is kept. The hold falls in the
response cycle, after the ports already see the new map.

Requester ports
---------------

Reads
~~~~~

The AR register doubles as the state of the read splitter. Each cycle the
splitter cuts the next line piece off the burst, takes a free reorder entry
for it, hashes the line, matches the windows and writes the request into one
of eight slots (four in the edge build), one per slice bank. The oldest slot
whose bank has a read credit is offered to the port output, so a piece waiting
for a full request buffer holds up only later pieces to that same buffer.
Accepted ARs wait in a two-entry queue. An AR that finds the queue empty and
the splitter free goes straight into the splitter, which keeps the idle path
at two cycles.

ARREADY also waits for reorder-buffer room, so that an accepted read never
waits in the port for an entry. The AR stage keeps a room count, the free
reorder entries less the line pieces that accepted ARs have yet to split. At
the handshake it works out the burst's pieces from the address, length, size
and burst type and subtracts them:

* FIXED, and WRAP within one line: one piece.
* WRAP over several lines: the lines of the wrap container, plus one when the
  burst starts in mid-line.
* INCR: the lines from the first beat's aligned address to the end of the
  burst.

Every entry that the reorder buffer frees adds one. A split piece takes a
free entry and uses up one claimed piece, so it leaves the count as it is.
ARREADY needs a count of at least one, which means every earlier AR's pieces
are covered and one entry is left for the new AR's first piece. The splitter
therefore never stalls on the first piece of a burst, and the AR stage
asserts this.

A burst longer than the room (up to 129 pieces for 256 beats of 32 bytes,
more than the 64 entries) is accepted once a single entry is unclaimed. It
drives the count negative, its later pieces take entries as they free, and
the next AR waits in front of the handshake until the count is positive
again. We don't wait for room for the whole burst, because ARREADY can't see
the burst length without a path from the AR inputs to ARREADY, and keeping a
long burst's worth of entries in reserve for every AR would leave entries
idle under ordinary one-line traffic. The rule can't starve a long burst,
because it is accepted with one free entry and takes every entry that frees
after that, and no AR waits longer than it takes R to drain the pieces ahead
of it. The hit-wait bound ends at the first R beat, which comes from the
first piece, so the later pieces of a long burst that wait for entries do not
count against it.

The count is a signed 10-bit register, and the room flag that drives
ARREADY is registered beside it. The reorder buffer frees at most one entry
per cycle, when a piece's last beat moves into the R queue (its line is always
in by then), so the update is one add and one subtract. ARREADY is the AND of
three flops (accept, the AR queue's free slot and the room flag), and no path
runs from RREADY or the slices to ARREADY within the cycle.

Each AR and AW is stamped with the port's age count in its handshake cycle,
and every line request of the burst carries the stamp. Stamps are compared
only in a slice, where they choose the waiter that a freed MSHR is reserved
for. The count is 16 bits wide, starts at zero after reset and steps every
cycle, so it is the same in every port and stamps of different ports can be
compared. Two stamps compare correctly while they are less than 32,768 cycles
apart. A read can wait behind every read and write that the ports can have
ahead of it in a slice, about ten fill times in the array build (3,400 cycles
with a 300-cycle memory), so the window leaves room for a memory round trip of
about 3,000 cycles. A stamp held past the window is ranked younger than later
arrivals. The window matters to the issue stage's age matrix of the MSHR
waiters (see the wait queue). In an earlier design a 12-bit count let such a
matrix form a loop in ``hr2_mshr_reservation`` on the edge build. No waiter
was oldest, none could use the reserved MSHR, and the slice stopped.

A WRAP burst that covers several lines wraps at a line boundary, so a burst
that starts in mid-line gives that line two pieces, the first and the last.
A FIXED burst and a WRAP burst within one line are one piece each.

Every read line piece owns a reorder entry from its request until its last
beat has moved into the R queue. The slice returns the whole line in one
cycle, and it is written into a 1R1W RAM of one line per entry. Flops hold the
description of each piece, its arrival and error bits and a link to the next
entry with the same ARID, so the entries of one ARID form a chain in AR order.
An entry is ready when its line is in and its predecessor in the chain has
drained, and the engine streams a started piece to its end, so the beats of
one piece are never split.

At each piece boundary the engine picks the next chain (``hyd_port_turn``). A
chain takes one of 64 slots when its first entry is allocated and keeps it
until its last entry drains, so its next entry inherits the slot. A slot is
new until its first piece starts. Slots that are ready wait in two FIFOs of
slot numbers, one for new slots and one for started slots, each 64 deep, in
the order they became ready. A slot joins its FIFO when the line of its head
entry arrives, or, right after it sends a piece, when its next entry already
has its line. When both happen in one cycle the arriving slot goes in first,
so a chain that has just sent a piece is last. The head of the new FIFO
starts unless the started FIFO holds a slot and the last two starts were new
chains, and then the head of the started FIFO starts. The count of new starts
restarts only when a started chain starts.

New chains go first because only the first beat of a read whose ARID has
nothing older outstanding is under the hit bound, and such a read always
starts a new chain. Under the paced load most of the line pieces that a hit
used to wait for on R were later lines of multi-line bursts, which the hit
bound does not cover. The limit of two new chains in a row keeps the started
chains moving, so a started piece waits for at most two first pieces for each
started piece ahead of it, and never for ever. For example, a miss of ID 2
returns with 16 same-ID hits queued behind it, and a hit of ID 9 becomes ready
one cycle later. ID 2 sends one line, ID 9 sends its line, and then the rest
of ID 2 follows.

When no chain waits, a line that arrives for the head of a chain starts at
once, and its first beat bypasses the RAM into the R queue. The other half of
that line is kept in a register for the next cycle, and at a hand-over after
such a beat the first beat of the next entry is read ahead, so R does not
idle between pieces. R leaves from a four-beat queue.

Same-ID reads of one line
~~~~~~~~~~~~~~~~~~~~~~~~~

The slice may serve two reads of one line out of order, because a read that
finds no MSHR leaves for the wait queue while a later read of the line can hit
once the line is filled. Reads with one ARID must return data in AR order, so
the port keeps such reads in order itself. A read whose ARID has an older read
outstanding to the same line is parked in its reorder entry and sent to its
slice only once the line of that older read has arrived, which is when the
slice has served it. Pieces of one burst never wait for each other.

For every reorder entry the port keeps the hashed line and a tail bit, which
marks the youngest read of its ARID and line. The splitter compares its piece
with the tails in the same cycle as the window match, so the check adds no
cycle to a hit. The entry of the piece sent in the cycle before is already
written when the next piece compares, and a line that arrives in the compare
cycle counts as arrived, so a read never parks on a read that has just been
served. A match makes the new read the tail, and the read parks if the old
tail has no line yet. Parked reads of one line thus form a chain in AR order,
each released by the line of the one before. A WRAP piece that
comes back to the first line of its burst takes over the wait of the first
piece instead of waiting for it.

A released read waits in an offer register, filled round robin from the
released entries, and takes the slot of its slice bank ahead of the
splitter's next piece. A parked read holds only its reorder entry, so it never
stops the reads behind it. It is outside the hit-wait bound of the
specification, because its ARID has an older read outstanding.

For example, ARID 3 reads line A, which misses, then line A again, then line
B. The second read of A parks on the first, the read of B goes to its slice
at once, and the second read of A leaves when the line of the miss
arrives. R returns the three in AR order.

Writes
~~~~~~

An accepted AW takes one of 32 write tracking entries and then owns the W
channel until its last beat. The collector merges the beats into a 512-bit
line and a 64-bit byte mask (from WSTRB and the narrow lane) and registers
the line as a write request when the burst leaves the line or ends. The window
match runs on the collector's line address in parallel with the merge.
Accepted AWs wait in a two-entry queue, and finished lines in a two-entry
write request queue, so AWREADY and WREADY come from queue counts. A write
waiting for a write credit stalls W once the request queue is full, but never
the read side, because reads and writes have credits of their own. The
tracking entry hears of an issued line one cycle later, and B
leaves from a two-entry queue.

Slice acknowledges arrive on one lane per slice, several in a cycle, and
count down the lines in flight of their tracking entry. An entry whose last
line has been sent and whose count is zero answers B once its same-ID
predecessor has answered, so B keeps AW order per AWID.

Line requests
~~~~~~~~~~~~~

The port output takes one line request per cycle, from the read slots or the
write request queue. Each bank of a slice holds four read entries and four
write entries for every port, and the port keeps a credit counter for each
slice, bank and kind, starting at four. A request goes only with a credit of
its own kind, so a side that waits for credits never holds up the other.

Reads go first. A write goes in a cycle with no read offered, or after it has
been offered with its credit and passed over 16 cycles in a row. The count
covers only cycles in which the write is offered, and it starts again when the
write goes or is not offered, so a write that waits for a credit never holds
the output idle. For example, with a read offered every cycle, a write that
holds its credit goes out in its 17th cycle. We put reads first because only
the hits have a bound under load, and under the specification's paced load
the output is about 80% busy, so reads would often wait for writes. A read
that goes ahead of an older write of its line reaches the bank first and is
performed first, which the interface specification allows (see Where requests
meet).

Request crossbar and response return
------------------------------------

The crossbar registers each port's line request once and hands it to the
slice named by the low bits of the hashed line. A port sends only with a
credit, so the crossbar never stalls. A credit returns through one register,
with its bank and kind, when the bank frees the entry.

The response return gives each port one whole line per cycle from one slice
(``hyd_rd_line_t``, 512 data bits with an error bit per beat and the reorder
tag). The slices that offer the port a line take turns round robin. A port
receives about 0.4 lines per cycle at the specification's 80% load, so its
return link is less than half busy and a line seldom waits for more than one
turn. The return counts how long each offered line has waited, and a line
that has waited one cycle per slice (four cycles in the array build, two in
the edge build) goes first, the lowest slice number first among several.
Lines and acknowledges reach the ports through one register. Acknowledges use
one lane per slice and are never back-pressured. Read lines never wait for
space at the port, because the reorder entry was reserved before the request
left.

In the previous design the return sent one beat per cycle and took the line
with the oldest stamp first, so a hit queued behind every older line of its
port, however long it had been ready.

Slice
-----

Banks and issue
~~~~~~~~~~~~~~~

A slice has two banks, bank 0 for even sets and bank 1 for odd sets. Each
bank has its own request buffers, issue stage, tag RAM, line-state array,
data array and pipeline, so a slice can start one operation per bank per
cycle. The banks share the MSHR file, the write-back buffer, the partition
counters, the maintenance controller and the response queues.

Each requester port owns four read entries and four write entries in each
bank, with a credit for each, so a write that waits never takes the place of a
read of its port. A write entry keeps its line data and byte mask in flops of
its port, because all ports can deliver a write to one bank in the same cycle.
Read entries hold no data. A request stays in its entry until S1 accepts it,
or for a read, until S1 moves it into the bank's wait queue, and the credit
returns then. Within a port, a read waits for the older writes of its line,
and a write waits for the older reads and writes of its line. Each entry
records those older entries when it arrives. Nothing else orders the
requests of one port, because the port itself keeps same-ID reads of one line
in order.

Each cycle the issue stage picks one operation among the fill pass offered by
the MSHR file, the walker and the requests. A fill pass that can issue in the
cycle goes first, except in the walker's guaranteed slot (see below) and
when it yields to the turn owner (below), and a fill pass that is held lets
the requests go. The requests form requesters of their own: the read entries
of each port, the write entries of each port and the head of the wait queue,
nine requesters in a bank of the array build and seven in the edge build.

Reads go ahead of writes. The read requesters and the queue head take turns,
and a write requester joins the turns only while it is pressed. An entry is
pending when every hold rule below allows it except the two short ones, the
array reservations of its sub-bank and its set's hazard, and eligible when
neither of those holds it either. The turn pointer names a requester, and the
owner is the first requester from the pointer on that takes part in the turns
and has a pending entry. The owner's oldest pending entry is its turn entry.
When the turn entry is eligible, it issues and the pointer moves past the
owner. When a short hold keeps it back, or no requester that takes part has a
pending entry, the cycle goes to the first requester with an eligible entry
from a second pointer, the fill-in pointer, which then moves past that
requester. Every requester fills in, writes included, and a fill-in issues the
oldest eligible entry of its requester, which can be a younger entry of the
owner itself. So the bank never idles while anything is eligible, and a
requester that takes part in the turns and stays eligible is passed at most
once by each other owner and once by each other fill-in, 2N - 2 issues for N
requesters (16 in the array build, 12 in the edge build).

A write requester is pressed while its turn entry has waited 32 cycles, while
a read entry of its port waits for one of its writes to the same line, and
while one of its writes holds the bank's reserved MSHR. The wait counts the
cycles in which the requester has a pending entry, and it starts again only
when the turn entry issues or the requester has no entry left, so fill-ins of
younger writes of the port can't keep an older one out of the turns. All three
are registered, so a write joins the turns a cycle after one of them holds.

We put reads first because only the hits have a bound under load. With every
requester in the turns, a hit in a busy bank of the array build would wait for
its own port's older read and then for each of the eight other requesters,
with fill passes between them. Writes still take every cycle that no read wants,
and the bank's load leaves plenty of those below saturation. A read that waits
for a write of its own port presses that port's writes at once, and it then
waits for one turn of the writes for each older pending write of its port in
the bank, up to four. A write holding the reserved MSHR is pressed at once so
that the MSHR does not sit idle behind the reads while queued reads could use
it.

A write waits for the MSHR of its line when that MSHR holds reads, and reads
of another port that miss on the line take a new MSHR as soon as the old one
frees. A core polling an uncached line does exactly that, and with reads first
its writes would lose every such race. So we track the wait of every write
entry, and in the cycle that an entry's wait for its MSHR ends, its write
requester takes the turns alone, and keeps them until that entry issues. The
wait also ends when the MSHR answers while the write's own lookup is still on
its way back from S1. Writes of the port that still wait are not pending, so
they never become the turn entry ahead of the released one. An older pending
write of the port does, and issues first. Only released requesters are owners
then, and the others fill in as usual.

We keep the turn through short holds because a fill pass reserves its
sub-bank's tag RAM at S2 and data array at S3. When the owner's turn came in
the cycle of a pass, the pass went first, its reservations then held the
owner for two cycles, and the rotation moved on, so the owner waited for
another whole rotation, sometimes several in a row. For the same reason a
fill pass yields to an owner whose turn entry is eligible. A bank yields at
most once between two fill passes that it issues, and never in a cycle where
the walker goes first. The yield is not given to a turn entry that may take a
write-back entry, because the two would race for it. The limit counts passes
rather than cycles, because while both banks of a slice have a pass the MSHR
file offers each bank one only every other cycle, and a limit of one cycle in
a row would let every offer be yielded for as long as the owner stays
eligible.

A request can issue in the cycle it reaches the bank, which the 10-cycle hit
needs, and it counts as the youngest of its requester. An arriving read can
do so only while its port has no write entry in the bank, and an arriving
write only while its port has no entry at all there. Otherwise it waits a
cycle in its entry. This keeps the same-line compare of the arrival off the
issue path. The walker issues in its guaranteed slots,
after 16 cycles of waiting, or when nothing else is eligible. Stamps play no
part in the choice. They only pick the waiter that a freed MSHR is reserved
for (see the wait queue).

We give each port's reads and writes requesters of their own because with one
requester per port a hit that arrives behind four full-line writes of its port
in the same bank waits for five of the port's turns while the other ports keep
the bank busy. In the previous design the oldest eligible request went
first, so a hit waited at issue for every older request of its bank,
including the reads queued for MSHRs.

The S1 outcome reaches the entries and the credits one cycle after S1, so a
write that S1 sends back is eligible again a cycle later, and the partition
counts take a decision one cycle after S1 as well. Both keep the S1 decision
off the next issue's path to the tag RAM address. A candidate is held back,
and others may go, when:

- its set has an operation in S1 to S4 that has not yet made its last array
  write (see the table below),
- it is a buffer entry behind an older entry of its port to the same line
  (a write for a read, a read or a write for a write),
- it is a write that waits for a particular MSHR to free,
- it waits for any MSHR and is not the bank's oldest such waiter holding the
  bank's reserved MSHR (see the wait queue),
- it is the queue head and the MSHR whose merge slots it waits for is still
  full,
- the tag RAM or data array of its sub-bank is reserved in a cycle it needs
  by an operation issued earlier,
- its port has no response or acknowledge space,
- it may put a line into the write-back buffer and no entry can be reserved,
- it is a write while a FLUSH_ALL holds writes.

Fill passes and the walker never wait for a request-buffer entry to leave,
and a bank yields at most once between two fill passes that it issues. This breaks the deadlock
where a write waits for an MSHR whose own fill pass waits behind that write.

Each operation uses the bank's RAMs in fixed stages, so its array cycles
are reserved at issue from its kind alone (``hyd_resv_e``).

.. list-table::
   :header-rows: 1

   * - Kind
     - Operations
     - Tag RAM
     - Line state
     - Data array
     - Set busy until
   * - lookup
     - read, full-line write
     - read S0
     - read S0, write S2
     - read or write S2
     - S2
   * - partial
     - any write that is not a full line
     - read S0
     - read S0, write S2
     - read S2, write S4
     - S4
   * - fill
     - fill pass
     - read S0, write S2
     - read S0, write S2
     - read S2, write S3
     - S3
   * - walk
     - walker visit
     - read S0
     - read S0, write S2
     - read S2
     - S3
   * - init
     - initialization
     - write S0
     - write S0
     - none
     - S0

The reservation can't wait for S1, because by then later operations have
issued into the cycles that S1 would want. A fill pass therefore reserves its
read even when its victim turns out clean, and a write that is not a full line
reserves a read and a later write even when it hits below the cap, because at
the cap it is written through and needs the rest of the line. A read and a
full-line write reserve one access.

Each bank's tag RAM and data array are split into two sub-banks by set bit 1,
the set bit above the bank bit (hashed address bit 9 in the array build and
8 in the edge build, ``hyd_slice_pkg::sub_bank``). Each sub-bank has one
port, and the reservations are kept per sub-bank. Within a sub-bank nothing
issues while a fill pass is in S2, nothing that uses the data array at S2
issues while a fill pass is in S1 or a write that is not a full line is in
S2, and no fill pass issues while such a write is in S1. The issue stage
takes a candidate of the other sub-bank meanwhile, so an operation with two
accesses holds back only half of the bank's sets. The line-state array is
not split and has one read and one write port. Initialization writes the
line state at S0, so it waits while another operation is in S2.

``hyd_bank_resv`` keeps the claimed cycles in short shift registers, per
sub-bank for the tag RAM and data array and per bank for the state write
port. It answers for the next cycle, from flops, whether a candidate of each
kind and sub-bank would find its cycles free, so the check adds no logic
behind the issue choice.

Passes of one sub-bank must be three cycles apart (the tag write at S2 and
the install at S3), and the MSHR file offers a bank a pass at most every other
cycle, because it makes no offer to a bank in the cycle that the bank decides
on its last one. This keeps the issue decision off the path of the next offer.
An offer in the sub-bank of the bank's previous pass would then always be
turned down, so the MSHR file offers each bank's next fill pass in the
sub-bank that the pass issued a cycle before leaves free, and falls back to
the other sub-bank only when no pass of a free one is complete
(``hyd_mshr_file``). While both banks have a pass ready, the offers alternate
between them.

Fill passes, walker visits and writes that may be written through reserve a
write-back buffer entry at issue. A write reserves one during a FLUSH_ALL,
when its partition is at its cap, or when S1 has sent it back for lacking
one. The entry is used or released at S3. When one entry is left and both
banks may want it, it goes to the bank holding the turn (see the bank
boundary below). A write that arrives needing an entry waits one cycle in its
buffer before it can issue.

The walker gets an issue slot every four cycles while an operation runs or
while a partition with dirty lines is at its cap, and in that slot it goes
ahead of a fill pass. After a power failure it ranks directly below fill
passes. Freed entries alternate between the walker and the others during a
walk. After a walker takes an entry, and once a fill pass or a write has
shown that it may want one, the write-back buffer holds the next free entry
back for them. The walker may then take an entry only while two or more are
free, and it waits for at most 8 cycles with an entry free (see the
write-back buffer below). During a maintenance operation
the walker in turn has first claim on the entry after one that a fill pass or
a write took. Other operations then take an entry only while one per bank is
left over, so the walker gets at least every second freed entry. After a
power failure nothing is held back and the walker has first claim on every
freed entry, so continuing writes cannot starve the flush.

We need the held-back entry because the walker's slot and the memory port
can run at the same period. On the edge build each slice frees one entry
every 4 cycles through the shared memory port. When the free cycle of a slice
lined up with the slot, the walker took every entry in its slot, the slice's
fill passes never got one, and all of its MSHRs ended up waiting for a pass.
No fill read left, the reorder buffers filled and every requester port
stalled until the walkers finished. Which slice locked depended on when the
write-back stream started relative to the slot counter. An array slice with
W backpressure on its memory port can fall into the same period.

Wait queue
~~~~~~~~~~

Each bank has a read wait queue. A read that S1 can't give an MSHR or a merge
slot enters it and frees its read entry, so misses waiting for MSHRs never
fill a port's read entries and a later hit of the same port gets in. While
the queue holds a read, every new read of the bank that needs a new MSHR
enters it too. The reads of one port therefore take MSHRs in arrival order,
and reads of different ports in the order their turns at issue brought them
to S1. The queue's own head is exempt from this when it issues again. A read that hits or merges into an
MSHR with room goes ahead as usual.

The queue is a FIFO in a 1R1W RAM with a prefetched next entry and a head
register. It has one entry for every read the ports can have outstanding,
requester ports times reorder entries (256 in the array build and 192 in the
edge build), so it never fills and nothing waits for room in it. The head is
an issue candidate like a buffer entry and leaves when S1 accepts it. A head
that S1 turns away again goes back to the tail. Each queue entry records what
it waits for:

.. list-table::
   :header-rows: 1

   * - Waits for
     - The head may issue when
     - Otherwise
   * - any MSHR
     - it is the bank's oldest waiter, and its bank holds a reserved MSHR or
       the reservations let it take an unreserved one
     - it stays at the head
   * - merge slot of MSHR m
     - m has stopped matching lookups or freed
     - it goes back to the tail, if other reads wait behind it

A freed MSHR is reserved for exactly one waiter, so no lookup is lost to a
race for it. The waiters of a bank are its queue head while it waits for any
MSHR and its write entries that wait for any MSHR, ordered by their stamps in
an age matrix of the issue stage (17 slots in the array build, the 16 write
entries and the head, and 13 in the edge build). A head that waits for a
merge slot is not a waiter. While the head is in flight and more reads wait
behind it, the head's slot still counts as a waiter and keeps the queue's
place, because otherwise a younger write would take the MSHR in the two
cycles before the next head shows. The slot then carries the stamp of the
next queued read, and ``hyd_wait_queue`` asserts this. If that read is still
being read from the queue RAM, the slot keeps the old stamp for one cycle.

Each bank reports through a register the stamp of its oldest waiter that its
reservation does not cover, which is the second oldest while it holds one.
``hyd_mshr_reserve`` puts the two reports in order, equal stamps going to bank
0, and reserves the lowest free MSHR for the first bank and, when another one
is free, the highest for the second. A bank holds one reservation at a time
and issues its oldest waiter once with the reserved index. S1 allocates
exactly that MSHR if the line still misses. The reservation ends in the cycle
after the lookup issues, while the lookup is in S1, and the next one can be
handed over in that same cycle:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Bank
     - ``hyd_mshr_reserve``
   * - t
     - issues waiter A with MSHR 5, reports waiter B
     -
   * - t+1
     - A allocates MSHR 5 in S1, the reservation ends
     - reserves MSHR 9 for B
   * - t+2
     - issues B with MSHR 9
     -

A bank can therefore issue a reserved lookup every second cycle. If the line
of a reserved lookup hits or merges instead, its MSHR is free again in the
cycle after S1 and goes to the next oldest waiter. A reservation also ends
when its bank has no waiter left.

Reserved MSHRs are kept out of the free pool that other misses allocate from,
and a reservation never takes an MSHR that S1 may allocate in the same cycle.
S1 allocates from the pool before ``hyd_mshr_reserve`` sees a freed MSHR, so
a freed MSHR also stays out of the pool in its first free cycle while either
bank reports a waiter. Otherwise a new write miss could take it ahead of an
older waiting read. If neither bank can take the reservation in that cycle,
the MSHR goes back to the pool.

While either bank has reads in its queue or any waiter, and fewer than eight
free MSHRs are left unreserved, the pool is closed to new reads. A new read of
either bank that misses then joins its bank's queue, so it can't take an MSHR
ahead of an older waiter in the other bank. New writes still allocate from the
pool. In the previous design a copy that held new writes back as well made
more of them look up twice, and its worst miss-heavy hit wait in ``make
test-run-load_80.1.known BUILD=array`` was 118 cycles against 111 with writes
on the pool.

With eight or more to spare, a queue head that is its bank's oldest waiter may
take an unreserved MSHR from the pool without a reservation, unless the other
bank reports an older waiter. Between the count and the head's S1, at most two
reservations, two allocations of the head's own bank and three of the other
bank can leave the pool, seven in all, so such a head always finds an MSHR.
The queue then hands out reads at the pace of its head, one every three
cycles. Writes held by a FLUSH_ALL do not count as waiters.

In the previous design, which issued the oldest request first, serving
waiters this fast cost hits under load. In the miss-heavy phase of ``make
test-run-load_80.1.known`` the worst hit wait grew from 97 to 111 cycles on
the array build and from 91 to 112 on the edge build, because the queued
reads were older than the hits and took most issue slots left between fill
passes. With round-robin issue the queue head is one requester among the
others and gets one turn in each round.

Everything that passes between the banks and ``hyd_mshr_reserve`` is
registered at one end. The reports, the spare count and the pool state are
flops, and the reservations go back to the banks from flops, so no path runs
from one bank's issue stage into the other's in one cycle.

A bank with reads in its queue is not idle for the bank map drain.

Tag pipeline
~~~~~~~~~~~~

S0 reads the tag RAM and the line state of the set. In S1 the line in the S1
register is presented to the MSHR and write-back buffer CAMs, which take one
lookup per bank per cycle, while the tags and the line state are checked for
parity and the tag is compared in all ways. The operation is then settled
once.

The CAMs see the MSHRs and write-back entries as they are in S1, one cycle
later than the tag and state read. For the line of the lookup nothing can
change in that cycle. Only an operation on the same line allocates, merges
into or retires its MSHR, or queues the line as a dirty victim or a cleaned
line, and such an operation is in the same set, which the set hazard keeps
out of the pipeline until its last array write. A write hit that is written
through reaches the write-back buffer at S3, after its set is free again,
but the line stays cached and a later lookup hits. An entry that is handed
to the memory port in that cycle drops out of the compare, and the memory
port's tracker then holds the fill until the entry's B.

.. list-table::
   :header-rows: 1

   * - S1 outcome of a request
     - Action
   * - parity error in any way
     - The lowest such way is invalidated and its set and way are logged. A
       read answers SLVERR and a write is acknowledged with SLVERR and writes
       nothing.
   * - read hit
     - RRIP set to 0, data read at S2, response at S4.
   * - write hit
     - A full-line write is stored at S2. Any other write has the line read
       at S2, its bytes merged at S3 and its words stored at S4. A clean
       line turns dirty with a dirty grant and is written through without
       one. Acknowledged at S1.
   * - write hit to be written through without a reserved entry
     - Sent back to its buffer, and issued again with a reservation.
   * - matches an MSHR that can take it
     - Merged. A write's bytes go into the MSHR line buffer, and the write
       is acknowledged.
   * - matches an MSHR that can't take it
     - A read enters the wait queue. A write waits in its buffer until that
       MSHR frees.
   * - miss with an MSHR free
     - Allocated. Reads and partial writes need a fill, and a full-line
       write needs none. A write is acknowledged.
   * - miss that also matches an unsent write-back entry
     - Allocated. The fill is copied from the youngest matching entry if its
       byte mask is full, and otherwise waits for that entry's B and then
       reads memory.
   * - miss of a new read while the wait queue holds a read
     - Enters the wait queue behind them.
   * - miss of a lookup issued with a reserved MSHR
     - Allocated in the reserved MSHR.
   * - miss with no MSHR free
     - A read enters the wait queue. A write waits in its buffer until it
       gets a reserved MSHR.

An MSHR can't take a write while it holds reads, because those reads must see
the line as it was before the write. It takes at most four merged requests
besides the primary one. With one unreserved MSHR left and both banks
allocating, the banks take turns. Lookups compare all 16 ways whatever the
partition, so one
address is never cached twice. A write hit on a clean line asks the partition
counters for a dirty grant in S1, and a fill pass with written bytes does the
same.

Data pipeline
~~~~~~~~~~~~~

S2 uses the data array of the operation's sub-bank once, to read a line for a
read, a write that is not a full line, a fill pass's victim or a walker
visit, or to store a full-line write. Each 64-bit word is stored with 8
check bits and has its own write enable. The array returns a line in the
next cycle and S3 decodes it straight off the RAM output. S3 merges a write
into the corrected line, installs a fill line, and hands the write-back
buffer a dirty victim, a cleaned line or a written-through line. S4 stores
the words of a write that is not a full line, pushes a read line into the
hit queue of its port and raises the window event of a hit or an install.

A single-bit error is corrected in the data returned. A double-bit error
answers SLVERR on both beats of the read. Both are reported with set, way and
real address. The array stores a poisoned word with two check bits inverted,
so it reads back as uncorrectable. Poison follows a word through eviction,
copies and merges, leaves on WUSER, and a poison bit on RUSER marks the word
in its MSHR. A write that covers a whole word clears its poison.

Fill pass
~~~~~~~~~

An MSHR is complete when all its fill beats have arrived, from memory or a
write-back copy, or at once when it needs no fill. A full-line write that
merges into an MSHR with a fill outstanding does not complete it, so a late R
beat can never land in a reused MSHR. The MSHR file offers complete MSHRs to
their bank by round robin, to one bank per cycle and in turns when both have
one. The offer order is settled in three steps:

#. The offer is taken among the complete MSHRs of the sub-bank that the
   bank's last two passes leave free, or among all of the bank's complete
   MSHRs when that sub-bank has none (see Banks and issue).
#. Among those, MSHRs with merged reads and MSHRs that have been candidates
   of step 1 for 16 cycles in a row go first, in round-robin order, because
   the reads wait for the pass. A read that merges into the MSHR of a
   full-line write counts as a hit once the write's B came before its AR
   handshake.
#. After three offers in a row to MSHRs with reads, the bank's offers leave
   the reads out of step 2 until one goes to an MSHR without reads, so the
   full-line writes still get their passes.

The round robin of steps 2 and 3 is one rotation, which every offer moves
past the MSHR offered. Offers that the bank turns down or yields count like
the others, for the three in a row and for the rotation.

The line is read from the line buffers as the pass issues, so it reaches
S1 with the pass.

In S1 the pass decides the install. Ordinary lines may use the owner's way
mask less its stash ways, or the whole way mask if that leaves none. A stash
line uses the stash ways while the partition has any and the counters grant
room under its stash share, and is installed as an ordinary line otherwise.
A line with written bytes is installed dirty with a dirty grant. Without the
grant, or when an operation has marked the MSHR, it is written through. A
written-through line may take only a clean or invalid way, because a pass
puts at most one line into the write-back buffer, and it is not installed
when the allowed ways hold none. Nothing is installed when the owner has no
ways, when the fill failed, or when CLEAN_INV has marked the MSHR. The merged
line then goes to memory through the write-back buffer, and after a failed
fill only the written bytes go, with their byte mask.

The victim is the lowest invalid allowed way. Otherwise every allowed way
ages by the distance of the oldest one from 3, and the lowest way at 3 is
taken (2-bit SRRIP). A new line is inserted at 2 and a hit sets it to 0. A
dirty victim is read at S2 and goes to the write-back buffer at S3, and the
pass writes the tag and state at S2 and the line at S3. The MSHR stops
matching lookups once its pass has been in S1, and the set hazard keeps other
operations of the set away until the install. The MSHR then answers its
merged reads from the line buffer and frees after the last one.

MSHR file
~~~~~~~~~

A slice has 32 MSHRs. Flops hold the line address of each (for the CAM), the
owner, stash and window flags, up to five read slots (port, reorder tag, age
stamp and requested beat), the fill state, the written-byte mask and a poison bit per
word. The line data sits in three 1R1W RAMs of 32 lines. Each bank writes the
bytes of its requests into a written-byte RAM of its own, because both banks
can merge in the same cycle. Fill beats and copies from the write-back buffer
share a fill RAM with a write enable per beat. A line read takes both RAMs
and picks each byte by the written-byte mask, so a fill beat never has to be
merged around bytes that a request wrote. The read port serves one line per
cycle, and a pass that issues takes it ahead of a response.

Fill reads leave through one register by round robin over the MSHRs that need
one. ARID carries the MSHR index, and fill beats may arrive in any order and
interleaved. A copy reads its write-back entry and writes the fill RAM in the
next cycle. A fill beat that meets a copy write waits one cycle in a holding
register, and a copy kept waiting 16 cycles by back-to-back beats stops new
fill reads until it gets its slot.

A memory read error marks the MSHR failed. Its pass answers every merged read
with SLVERR, installs nothing and sends the written bytes with their byte
mask as WSTRB, which is the only partial-strobe write the block makes.

``hyd_flush_marks`` keeps a second record of each MSHR from the bank updates:
whether it holds written bytes, its owner and line, and the event of any
untagged window write merged into it. When an operation starts, the MSHRs in
its scope get their flush mark there. A written or marked MSHR counts as
retired two cycles after its pass has been in S1, which is when its line has
entered the write-back buffer.

Write-back buffer
~~~~~~~~~~~~~~~~~

The write-back buffer holds 16 lines in allocation order (dirty victims,
cleaned lines and written-through lines), each with a byte mask and a poison
bit per word. The line data sits in two 1R1W RAMs of eight entries, even
entries in one and odd in the other, because both banks can write
consecutive entries in the same cycle (bank 0 first).

Lookups from both banks compare the entries not yet sent. A miss on such a
line copies the youngest matching entry if its mask is full, and otherwise
waits for that entry's B. Entries are numbered in send order and each slice
has one AWID, so B returns in that order and the wait is a compare of the
entry's number with the count of B responses. Lines are read ahead into a
two-line send queue, so the memory port takes a whole line per handshake
with no gap between lines. A copy read has priority over read-ahead on its
RAM. A sent entry frees once no copy or S1 lookup still refers to it. The
memory port's tracker covers the line from then until its B.

The buffer also keeps the others' turn flag for the walkers. A walker
reservation sets it, and a reservation by a fill pass or a write clears it.
While it is set and a write-back hint of either bank other than the walker's
(the write entry flop or the offered fill pass) has been seen since the
walker's take, the walkers of both banks see their entry check fail when
exactly one entry is free (after the used and reserved counts), so at most
one entry is held back. The sighting is kept in a flop, because the MSHR
file offers fill passes to the banks in alternate cycles and a single bank's
pass hint is set only every other cycle. Without the hints, a flush with no
other traffic would hold an entry back for nobody. With the four entries of
the reduced configuration, the slice bench's ``walk_rate`` case then took
272 cycles against its bound of 252. A counter clears the flag once an entry
has been free for 8 consecutive cycles with the flag set. Without that limit a hint that
cannot turn into a take, such as a write held for lack of acknowledge space,
would stall the walker for good. The flag, the counter and the counts are
flops, so the check adds no path from one bank's issue choice to the other's.
The flag is held clear while the latched power-fail flag of the maintenance
controller is set. Assertions check that at most one entry is held back, that
no entry is held back for more than 8 cycles, and that nothing is held back
after a power failure.

Response queues
~~~~~~~~~~~~~~~

For each port a slice keeps a hit queue per bank (four lines), a queue for
answers from the MSHR line buffers (two lines) and an acknowledge queue per
bank (four entries). The read queues hold whole lines. The issue stage takes
response or acknowledge space when a request issues. S1 gives it back when
the request waits or passes to an MSHR, and otherwise it returns when the
line or acknowledge leaves, so S4 never stalls. The MSHR file sends a
response only with space in its queue.

A port's three read queues take turns round robin, and the head of the
chosen queue leaves whole in one cycle when the response return takes it. A
head that has waited 16 cycles (``AgeLimit``) goes first. A port receives
about 0.4 lines per cycle at the specification's load, so a line seldom waits
here for more than a turn or two. Acknowledges leave one per cycle, the banks
taking turns.

Neither wait limit, here or in the return, is reached in the tests, because
the rotation alone serves every line sooner. The limits are a backstop.

Each read queue keeps its oldest line in a head register, with the other
entries (three in a hit queue, one in the MSHR queue) in a small store behind
it. A push into a queue whose head is free, or leaving with an empty store,
goes straight to the head, so a line can still leave in the cycle after its
push.

In the previous design a line left as two beats in consecutive cycles, and
the next line was the oldest of the three heads by stamp. A hit then waited
for every older line of its port in the slice, 8 to 25 cycles in the mixed
phase of ``make test-run-load_80.1.known BUILD=array``.

Walkers
~~~~~~~

Each bank has a walker. After reset it invalidates the 512 sets of its bank,
one per cycle. Afterwards it runs maintenance passes and the background
cleaner. A walker visit handles one way. S1 picks the lowest way in scope
that needs work (a dirty way, or any valid way for CLEAN_INV), cleans or
invalidates it, and tells the walker whether the set needs another visit. A
dirty way is read at S2 and goes to the write-back buffer at S3. The scope
(partitions and a range of real line addresses) is checked per way in S1.

CLEAN, FLUSH_ALL and the cleaner jump between marked sets through the bank's
dirty vector, and CLEAN_INV visits every set in order. The dirty vector has
one flop per set, which is set when a line of the set turns dirty and cleared
when a visit leaves the set with no dirty way. Its find-next search runs in
two registered steps over groups of 32 sets, and a query is answered two
cycles later. A walker reports the end of a pass three cycles late, so the
last line of the pass has reached the write-back buffer by then.

The cleaner starts when no operation runs and some partition is at or above
its share of the high watermark, or at its cap with dirty lines. It cleans
the dirty lines of those partitions and stops when an operation starts.

Maintenance controller
~~~~~~~~~~~~~~~~~~~~~~

``hyd_maint_ctrl`` runs an operation in each slice. A START from the
registers, or the first cycle of the synchronized power-fail input, begins
it. In the first cycle a FLUSH_ALL turns on write-through, and the MSHRs in
scope get their flush mark (for CLEAN_INV all of them, for CLEAN and FLUSH_ALL
those with written bytes). The controller then waits until every operation
that was in S1 to S4 at that moment has passed S4, so a set that an earlier
operation is about to make dirty can't be skipped, and starts the walkers.

Once both walkers have finished, the controller waits for the marked MSHRs
to retire. For FLUSH_ALL it also waits for every MSHR with written bytes,
while the issue stage holds new writes. It then takes the write-back buffer's
count of queued lines as a snapshot and waits for the B of the last of them,
which is one compare of sequence numbers. The slice then reports done, and
for FLUSH_ALL flush done, which releases the held writes and turns off
write-through. A marked fill is written through instead of installed dirty,
and under CLEAN_INV it answers its reads and installs nothing.

A power failure replaces any running operation with FLUSH_ALL. The slice then
stays in write-through until reset.

Partition counters
~~~~~~~~~~~~~~~~~~

``hyd_part_counters`` keeps the slice's valid, dirty and stash line counts per
owner partition and compares them with the slice's share of each limit, which
is the register value shifted right by log2 of the number of slices. Each
bank reports its count changes every cycle, and a walker clean counts as a
dirty line leaving and a clean one arriving. A dirty grant in S1 reserves one
line of the cap share until the count shows it. Headroom is the share less
the count less the reservations, taken from flops, so both banks' grants come
from one value, and two requests for the last line of one partition take
turns. Stash installs are granted the same way against the stash share. No
dirty grant is given while write-through is on. The counters also tell the
walkers which partitions to clean and the issue stage which partitions are at
their cap.

Events
~~~~~~

A window write raises its event once its merged line is readable. For a hit
that is at S4 of the write, and for a miss at S4 of the fill pass that
installs the line, because the MSHR keeps the event of any untagged window
write merged into it. When the line is not installed (failed fill, uncached
partition, CLEAN_INV mark), its bytes go to memory and the event waits in a
per-bank queue of eight for the B of that write, found by the write's
sequence number. Fill passes are held while that queue is nearly full. The
slice registers its events once, and the top ORs the slices' events.

Status and error injection
~~~~~~~~~~~~~~~~~~~~~~~~~~

``hyd_slice_count`` gives the registers the per-partition line counts, the
read and error counts of each cycle and the levels for initialization, idle,
empty, maintenance done and flush done. A merge or an allocation by a read
counts as a miss. Both banks can settle a read of the same partition in every
cycle, so the slice sends a count of 0 to 2 hits and 0 to 2 misses per
partition rather than a pulse. The four error sources (tag and data checks of
each bank) can all report in one cycle, so it also sends a count per error
kind, and with it the event of the lowest-numbered source of that cycle
(bank 0 tag, bank 0 data, bank 1 tag, bank 1 data) as the candidate for the
first-error log. All of it leaves from flops and nothing waits, so there is
no backlog to overflow. The registers register the counts once more, add them
over the slices and accumulate them in saturating 32-bit counters.

An ERR_INJECT write arms the named slice. The next data write of either bank
(or tag write, for a tag injection) then flips one or two bits, and bank 0
takes it when both banks write in one cycle. A tag injection flips the
lowest bit of the tag entry whatever DOUBLE holds, because parity would miss
two.

Memory ports
------------

Each memory port serves one slice in the array build and both slices in the
edge build. It issues only 64-byte INCR bursts of two 256-bit beats.

The port takes a write-back as one whole line per handshake into a two-line W
queue and a four-entry AW queue, and records the line address in a free entry
of the 64-entry write tracker. AW and W then run from the queues, so
consecutive write-backs keep W busy without an idle cycle. AWID is the slice
with the MSHR bits zero, so the writes of one slice complete in order. A FIFO
of tracker indices per slice frees the tracker entry of each B and returns a
done pulse with the response to the slice. The next free tracker entry is
found one cycle ahead for both outcomes of the current handshake, which keeps
the 64-entry search off the intake path.

Each slice hands its fill read to an intake register. One intake per cycle is
compared with the tracker. A fill whose line has no write waiting for B goes
to the AR register. A fill that must wait is parked on the tracker entry of
the youngest write of its line and leaves the intake at once, so a waiting
fill never blocks fills of other lines, however many wait. Each entry has a
youngest flag, which a new write of the same line takes over when the port
accepts it. A line belongs to one slice and B returns in AW order per slice,
so the youngest write is the last of its line to see B. A slice has one fill
of a line at a time and starts no write-back of a line it is fetching, so an
entry holds at most one fill and no write joins the line while its fill
waits. Entries that see B in the compare cycle are left out. A write-back of
the same line offered in that cycle is not in the tracker yet, so the fill
sits out its turn and is compared again.

When the B of an entry with a parked fill returns, the entry's index goes
into a release queue, and the entry stays out of allocation until its fill
has left. The oldest queued fill moves to a release register, with the line
read from its entry, and from there to AR. A released fill and a compared
fill that both want AR take turns, by a flag per slice that flips on every
such contest, so neither kind can keep the other off AR. A held fill reaches
AR four cycles after its B handshake when nothing contends. Each tracker
entry has a valid bit, the MSHR index and the slice of a parked fill besides
its youngest flag, and the release queue holds tracker indices, so the cost
grows with the tracker and not with the number of waiting fills.

ARID is the slice and MSHR index, and R beats go to the slice named in RID
one cycle later as fill beats with their error and poison bits.

A SLVERR or DECERR on R or B becomes an error event. The line address of an R
error comes from a table of the outstanding reads. R and B events wait in two
queues of four that take turns toward the registers. A queue down to its last
two free entries drops RREADY or BREADY, so no event is lost.

In the edge build both slices share the port. Whole write-backs alternate
between the slices by age-bounded round robin, the fill compare alternates by
a free-running pointer, and the slice field of the IDs routes R and B.

Registers
---------

The APB slave (32-bit data, 12-bit address) holds the identification and
geometry, the bank map, the 16 partitions, the 32 windows, the per-port
default partitions, the maintenance command and status, the per-partition
counters summed over the slices, the error status, counters and first-error
log, error injection, and the interrupt enable and status. A transfer takes a
read cycle that decodes the address and registers the value, a check cycle
that merges the byte strobes and applies the write rules, and a response
cycle that raises PREADY and commits the write.

A new dirty cap is applied in the check cycle. After eight settling cycles,
in which every line that turned dirty under the old cap shows in the slices'
dirty counts, each slice's count is compared with the new share. On a
violation the old cap is restored and the write answers PSLVERR. Reset values
let partition 0 use all ways with no cap, so the cache works before firmware
programs it. ``rtl/regs/gen_regs.py`` generates the SV register package, the
C header and the register map in the interface specification from one table.

Reset and initialization
------------------------

The top synchronizes the release of ``rst_ni`` and passes ``power_fail_i``
through a two-flop synchronizer. Control state is reset everywhere, and every
VALID and READY output is low in reset. Both walkers of each slice invalidate
their 512 sets in parallel, and the ports open (AWREADY and ARREADY) one
cycle after every slice has finished, about 520 cycles after reset. The APB
port works during initialization. The idle signal that the bank map drain
waits for is the AND of the idle outputs of every port, the crossbar, the
response return, every slice (including its maintenance controller) and every
memory port.

RAMs
----

Arrays sit behind two wrappers, ``hyd_ram_1p`` (one port) and
``hyd_ram_1r1w`` (one read and one write port). Above 4,096 bits a wrapper
tiles the array from the ASAP7 macro shape that costs the least area at
elaboration (counting a halo and a routing allowance per macro), rows over
the depth and columns over the width. The fakeram macros have no write mask,
so each write-mask group of a one-port array gets columns of its own. The
fakeregfile macros take a bit mask. Smaller arrays become flops inside the
wrapper. The simulation models of the macros are the project's own, and
``HYD_BEHAVIORAL_RAM`` replaces every macro with a plain array.

Each bank's tag RAM and data array are split into two sub-banks by bit 1 of
the hashed set index, the set bit above the bank bit (``sub_bank`` in the
slice package), so each sub-bank holds half of the bank's sets. A sub-bank
has its own address, enables and write data and takes one access per cycle
at the stages of the table in Banks and issue. An S0 lookup in one sub-bank
can share a cycle with the S2 tag write of a fill pass in the other, and an
S2 data read in one with an S3 install or an S4 merge write in the other.
The line-state array is not split. Only one operation per bank is in S2, so
at most one sub-bank of the data array is read in a cycle, and one set of
SECDED decoders behind a sub-bank select serves both. The encoders are per
sub-bank, because both can be written in one cycle, and an armed error goes
into the write of sub-bank 0 when both are written. Assertions in
``hyd_tag_arrays`` and ``hyd_data_pipe`` fire when two accesses meet on one
sub-bank in one cycle.

Every array in the table below is over the limit and is read one entry at a
time by address, in a pipeline stage that has room for the read cycle of a
RAM.

.. list-table::
   :header-rows: 1

   * - Array
     - Per
     - Shape
     - Wrapper
     - Macros (array and edge build)
   * - data
     - sub-bank (two per bank)
     - 4,096 x 576 bits (eight 72-bit words), a write enable per word
     - one port
     - 32 fakeram7_2048x39
   * - tags
     - sub-bank (two per bank)
     - 256 x 16 ways x 23 bits (tag and parity, 24 bits in the edge build),
       a write enable per way
     - one port
     - 16 fakeram7_256x32
   * - line state
     - bank
     - 512 x 16 ways x 10 bits (valid, dirty, stash, owner, RRIP, parity)
     - 1R1W
     - 12 fakeregfile_128x64
   * - MSHR written bytes
     - bank
     - 32 x 512 bits, a write enable per byte
     - 1R1W
     - 12 fakeregfile_32x46
   * - MSHR fill data
     - slice
     - 32 x 512 bits, a write enable per beat
     - 1R1W
     - 12 fakeregfile_32x46
   * - write-back buffer
     - slice, two halves
     - 8 x 584 bits per half (data, byte mask, poison)
     - 1R1W
     - 13 fakeregfile_32x46 per half
   * - reorder buffer
     - port
     - 64 lines x 512 bits
     - 1R1W
     - 8 fakeregfile_64x64
   * - read wait queue
     - bank
     - 256 x 71 bits (192 in the edge build)
     - 1R1W
     - 4 fakeregfile_128x64

Two sub-banks give a bank 64 data and 32 tag macros, as many as before the
split. In the reduced build a data sub-bank (64 x 576 bits) takes 24
fakeram7_64x25, 48 per bank, because a 128-word macro would be half empty,
and the reorder buffer takes 12 fakeregfile_32x46. Its tag, state, MSHR and
write-back arrays fall below 4,096 bits and become flops.

The limit of 4,096 bits applies to each array on its own. The hit queue of
one port and bank (4 x 536 bits, 2,144 bits) stays in flops, although the
eight such queues of an array-build slice hold 17,152 bits together. Every
flop array above 1,000 bits is listed below with its size in the array and
edge builds. Pipeline registers, which hold one operation per stage, are not
arrays and are left out.

.. list-table::
   :header-rows: 1
   :widths: 24 14 22 40

   * - Array (module)
     - Per
     - Bits, array / edge
     - Why flops
   * - hit queue (``hyd_slice_rsp``)
     - port and bank
     - 4 x 536 = 2,144 / same
     - Under the limit. The head register is read in the cycle after the
       push, which the idle hit needs for its 10 cycles.
   * - MSHR response queue (``hyd_slice_rsp``)
     - port
     - 2 x 536 = 1,072 / same
     - Under the limit. A head register and one stored line.
   * - request buffer write data and mask (``hyd_req_buf``)
     - port and bank
     - 4 x 576 = 2,304 / same
     - Under the limit. Every port can write an entry of the bank in the
       same cycle, and issue moves the chosen entry, or a write arriving in
       that cycle, into S0 without a read cycle.
   * - request buffer entry fields (``hyd_req_buf``)
     - bank
     - 32 x 70 = 2,240 / 24 x 70 = 1,680
     - Under the limit. Issue reads every entry in every cycle.
   * - MSHR read slots (``hyd_mshr_file``)
     - slice
     - 32 x 5 x 25 = 4,000 / same
     - Under the limit, even with the port, tag, age and beat fields taken
       together. Both banks can merge a read in the same cycle.
   * - MSHR written-byte masks (``hyd_mshr_file``)
     - slice
     - 32 x 64 = 2,048 / same
     - Under the limit. Merges from both banks and fill beats update them,
       and the S1 view and the line read need them in the same cycle.
   * - MSHR line addresses (``hyd_mshr_file``) and their copy in
       ``hyd_flush_marks``
     - slice
     - 32 x 34 = 1,088 / same, each
     - CAM, compared in every cycle.
   * - write-back send queue (``hyd_wbb``)
     - slice
     - 2 x 584 = 1,168 / same
     - Under the limit.
   * - same-ID tails (``hyd_port_park``)
     - port
     - 64 x 34 = 2,176 and 64 x 28 = 1,792 / same
     - CAM on the line, and the parked fields beside it.
   * - write request queue (``hyd_port_wr``)
     - port
     - 2 x 643 = 1,286 / same
     - Under the limit.
   * - R queue (``hyd_port_rob``)
     - port
     - 4 x 266 = 1,064 / same
     - Under the limit.
   * - write tracker lines (``hyd_mem_port``)
     - memory port
     - 64 x 34 = 2,176 / same
     - CAM, compared with every fill.
   * - outstanding read lines (``hyd_mem_port``)
     - memory port
     - 32 x 34 = 1,088 / 64 x 34 = 2,176
     - Under the limit. Read only on an R error.
   * - memory W queue (``hyd_mem_port``)
     - memory port
     - 2 x 584 = 1,168 / same
     - Under the limit.
   * - window and partition registers (``hyd_regs_windows``,
       ``hyd_regs_parts``)
     - block
     - 32 x 49 = 1,568 and 16 x 92 = 1,472 / same
     - Configuration that every port and slice reads at once.

Flops and cells per unit
~~~~~~~~~~~~~~~~~~~~~~~~

The table sums the cells and flops of each kind of unit over its instances,
as ``make synth`` measured them (``units.txt`` in the synthesis folder of each
build). These figures are from the RTL before the round-robin rebuild, and
they stay so until ``make synth`` is run on this RTL. Flops come from the flat
netlist behind the timing figures. The flat netlist does not name its logic
cells by unit, so the cells come from a second synthesis of the same RTL that
keeps every module apart. That build has 0.8%
fewer cells than the flat one in the array build (1,890,384 against 1,906,501)
and 2.1% fewer in the edge build (893,032 against 912,202). A bank counts its
issue stage, request buffers, wait queue and the tag and data pipelines with
their RAMs. The top level holds the reset synchronizers and the logic that
the kept build leaves between the units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells, array
     - Flops, array
     - Cells, edge
     - Flops, edge
   * - requester port
     - 4 / 3
     - 294,938
     - 67,128
     - 213,793
     - 49,304
   * - request crossbar
     - 1 / 1
     - 10,179
     - 3,504
     - 6,203
     - 2,178
   * - response return
     - 1 / 1
     - 4,291
     - 1,320
     - 1,912
     - 894
   * - slice: bank
     - 8 / 4
     - 615,269
     - 130,246
     - 232,332
     - 51,738
   * - slice: MSHR file
     - 4 / 2
     - 228,540
     - 39,024
     - 114,696
     - 19,508
   * - slice: write-back buffer
     - 4 / 2
     - 32,716
     - 8,240
     - 17,057
     - 4,118
   * - slice: response queues
     - 4 / 2
     - 311,356
     - 87,184
     - 117,488
     - 32,694
   * - slice: other units (walkers, maintenance, counters, events)
     - 4 / 2
     - 243,962
     - 21,895
     - 120,434
     - 11,085
   * - memory port
     - 4 / 1
     - 100,368
     - 25,038
     - 34,837
     - 8,311
   * - registers
     - 1 / 1
     - 22,756
     - 5,296
     - 20,240
     - 4,912
   * - top level
     - 1 / 1
     - 26,009
     - 5
     - 14,040
     - 5
   * - all
     -
     - 1,890,384
     - 388,880
     - 893,032
     - 184,747

The response queues hold 22% of the flops of the array build, which is 87,184
flops in 80 queues of at most 2,144 bits each. ``units.txt`` also lists each
instance and its worst setup slack, by ideal clocks before repair, counted in
the unit where the path ends.

The units that the round-robin rebuild changed were synthesized on their own
before and after it. These runs used different methods and no make target
runs them, so a count compares only with the other count of its row.

.. list-table:: Flops before and after the round-robin rebuild
   :header-rows: 1
   :widths: 30 11 17 42

   * - Unit
     - Before
     - After
     - Counted by
   * - ``hyd_slice_rsp``, one slice
     - 21,828
     - 21,192
     - Yosys ``synth -flatten`` and ``stat``, array configuration, every
       flip-flop cell.
   * - ``hyd_rsp_return``
     - 1,404
     - 2,276
     - As above. The register now holds a 520-bit line.
   * - ``hyd_mshr_file``, one slice
     -
     - 2,737 fewer
     - As above. The response registers were removed.
   * - ``hyd_port``, whole port
     - 16,787
     - 13,358
     - Synthesis of ``hyd_port`` alone at the slow corner, flop cells per
       instance.
   * - reorder buffer (``hyd_port_rob``)
     - 8,168
     - 4,803
     - As above. The age matrix was 4,032 of the flops before.
   * - parking (``hyd_port_park``)
     - 4,615
     - 4,551
     - As above.
   * - issue stage (``hyd_bank_issue``, its own flops)
     - 1,197
     - 414, and 13 in ``hyd_bank_resv``
     - Synthesis of ``hyd_bank_issue`` alone, array configuration, flop
       cells by instance.
   * - request buffers (``hyd_req_buf``)
     - 11,952
     - 12,080
     - As above.
   * - wait queue (``hyd_wait_queue``)
     - 172
     - 188
     - As above.

The issue stage still keeps an age matrix, but only for the MSHR waiters
(see the wait queue). The reorder buffer, the response return and the
slice's response queues keep none.

Budgets
-------

Read hit latency
~~~~~~~~~~~~~~~~

A read hit on an idle slice returns its first R beat 10 cycles after the AR
handshake. In the table, edge n is the nth rising edge after the one that
samples the AR handshake, and each row names what is registered or sampled at
that edge.

.. list-table::
   :header-rows: 1

   * - Edge
     - Unit
     - Step
   * - 1
     - port
     - Split, hash, window match, same-ID check and reorder entry, into the
       slot of the slice bank.
   * - 2
     - crossbar
     - Request register.
   * - 3
     - slice
     - Issue in the arrival cycle, S0 tag and state read.
   * - 4
     - slice
     - S1 CAM lookups and compare.
   * - 5
     - slice
     - S2 data read.
   * - 6
     - slice
     - S3 SECDED.
   * - 7
     - slice
     - S4 into the response queue.
   * - 8
     - response return
     - The whole line.
   * - 9
     - port
     - Reorder-buffer bypass into the R queue.
   * - 10
     - port
     - R handshake.

A window write gets B 6 cycles after the WLAST handshake, against a bound of
12. The WLAST edge itself loads the write request register. The crossbar
register, S0, the acknowledge queue at S1, the response return and the B
register follow at edges 1 to 5, and edge 6 samples B.

Flush
~~~~~

In the array build, FLUSH_ALL with 2,048 dirty lines per slice must see its
last B within 4,400 cycles against a 60-cycle memory without backpressure.
Each memory port has 4,096 W beats to send, so W may idle for about 300
cycles in all, including the start of the operation and the last B's 60
cycles. With one line leaving every two cycles and B 60 cycles after it, 30
to 35 writes are outstanding, which the 64-entry tracker covers, and the
write-back buffer refills while it drains.

A walker visit keeps its set busy until S3, so a bank can visit the same set
again four cycles later. The walker asks for the next marked set as soon as it
enters a set, so the answer is waiting when the set is finished and the next
visit follows without a gap. Each bank therefore needs about four cycles per
dirty line, 4,096 cycles for its 1,024 lines, whether the lines are packed
into a few page colors (16 per set, 64 marked sets per bank) or spread two per
set over every set (512 marked sets per bank). The two banks of a slice share
its memory port, which needs the same 4,096 cycles for the 4,096 W beats, and
the last B follows about 70 cycles after the last line leaves. FLUSH_ALL
therefore ends its last B about 4,170 cycles after the START handshake in both
cases, within the target of 4,400 (``flush_target`` and ``dr14_flush_packed``
measured 4,169, ``make test``).

The entry held back for other operations after a walker take costs nothing
here, because with no other traffic nothing is held back. On the previous
design ``flush_target`` and ``dr14_flush_packed`` measured 4,169 cycles with
and without the rule (``make test``). Under continuing misses the walkers get
about every second freed entry, so a flush takes longer. On the edge build of
that design ``edge_shared_port`` measured 7,575 to 7,584 cycles for its first
flush, with the reads in clean sets, and 7,326 to 7,338 for its second, with
the reads in every set. Each slice sent 1,080 to 1,166 fill reads during each
flush (seeds 1 to 5 and 11, ``make test-run-edge_shared_port.SEED.gate
BUILD=edge``). Before the change, these fills stopped in one slice for the
whole flush.

Load
~~~~

At 80% random load each port offers 0.4 lines per cycle of reads and
0.4 lines per cycle of writes at random addresses and IDs, multi-line bursts
included, paced as the interface specification defines. A slice of the
array build then sees about 0.8 lookups per cycle, 0.4 per bank, plus fill
passes and walker visits. In the edge build three ports share four banks, so
a bank sees 0.6 lookups per cycle, and with fill passes about 0.72 of its
cycles issue. Each bank's pipeline stays under one operation per cycle up to
a miss rate of about 60%, where the memory port's R channel saturates.

The specification's bound of 40 cycles leaves 30 above the idle hit. Every
stage where a hit can queue serves its requesters in turn or by a fixed
rule, so a hit waits at each for a bounded number of turns and never for all
older work. The table gives, for each stage, the idle cycles, what a counted
hit waits for under the paced load, and the longest wait of any counted hit
in ``load_80_spread`` on the edge build over seeds 1 to 124 (``make
test-run-load_80_spread.SEED.gate BUILD=edge``), whose load is the heaviest
of the tests.

.. list-table::
   :header-rows: 1
   :widths: 14 8 60 18

   * - Stage
     - Idle
     - Wait under load
     - Longest
   * - Port
     - 1
     - The port's older read pieces still to be cut, one per cycle, which the
       pacing keeps to two or three, and at most one pressed write.
     - 4
   * - Crossbar
     - 1
     - None, because the crossbar never stalls.
     - 1
   * - Issue
     - 0
     - The turns ahead of it: the other read requesters and the queue head
       (four in the array build, three in the edge build), pressed and
       released write requesters, and its own port's older reads in the
       bank. While passes queue in both banks a turn takes 2 to 4 cycles, so
       8 to 16 cycles with no older read of its port and no pressed write,
       and up to 24 with one of each.
     - 17
   * - Pipeline
     - 4
     - None for a hit in the array. A read that merges into a complete MSHR
       waits for its pass, about 4 cycles for each MSHR with reads ahead of
       it in the bank's rotation and 5 from the pass to the response queue.
     - 10
   * - Response queue
     - 1
     - The port's other two read queues in the slice, in turn, and the
       slice's turn in the return.
     - 6
   * - Return
     - 1
     - None beyond the response queue's wait.
     - 1
   * - R
     - 2
     - The piece in progress, the beats in the R queue and the piece chosen
       to follow them, one piece of each new chain that became ready before
       it, and one started piece for every two of those.
     - 10

The longest waits of the stages add up to 49 cycles, past the bound, but
they never came together. Among the ten worst hits of each seed, those that
waited 14 to 17 cycles at issue waited 1 to 5 cycles on R, because the bank
congestion that holds them also spreads the lines that reach the port. The
worst hit of those runs waited 30 cycles. The budget by stages therefore does not add up to 40, and the bound
rests on the paced load and the measured runs (see the known issues in the
README).

A read that finds no MSHR leaves its read entry for the wait queue and a
write that waits holds only a write entry, so a port's credits never run out
behind its misses. When the reorder buffer is full an AR waits in front of
its handshake, which the bound does not count, so ``load_80`` also reports
the worst hit counted from ARVALID. ``load_80`` runs a mixed phase (20% fresh
lines, memory 40 to 100 cycles), a miss-heavy phase (60% fresh lines, memory
150 cycles) and a phase where every read and write hits, with bursts of one
to four lines. Over seeds 1 to 8 (``make test-run-load_80.SEED.gate``) the
worst hit waited 21 to 23, 20 to 22 and 18 to 19 cycles on the array build
and 21 to 25, 18 to 22 and 18 to 20 on the edge build, in the mixed,
miss-heavy and all-hit phase. ``load_80_scattered``
starts the load straight after full-line writes of random lines of the hot
region, while the slice may still be installing them, and its bursts start at
those lines. Over seeds 1 to 12 (``make test-run-load_80_scattered.SEED.gate``)
its worst hit waited 20 to 23 cycles on the array build and 19 to 24 on the
edge build. ``load_80_spread`` draws its lines over the whole address space, so
the later lines of most bursts miss. Its worst hit waited 20 to 30 cycles over
seeds 1 to 124 on the edge build and 19 to 32 over seeds 1 to 60 on the
array build.

In the miss-heavy phase every MSHR is busy and each freed MSHR is looked up
again exactly once. A bank of the array build then issues about 0.4 first
lookups, 0.11 fill passes for reads (32 MSHRs over a 150-cycle memory, shared
by two banks), 0.11 fill passes for full-line write misses and 0.11 repeated
lookups per cycle, about 0.73 of its slots. The walker takes slots only during
maintenance or while a partition is at its cap. Counted with 0.25 walker slots
in every cycle, as the plan once had it, the same phase adds up to 1.09 issue
slots per bank and cycle, and to 1.31 when the second access of every fill
pass holds the whole bank, which is why the arrays are split into sub-banks.
In the edge build the shared memory port carries at most 0.5 fill lines per
cycle, so reads that miss fill the wait queues and reorder buffers, ARREADY
falls and the accepted load drops to what memory drains.

In the previous design, which served the oldest request first at every stage
and returned one beat per cycle, ``load_80`` measured these worst hit waits,
counted from the AR handshake as the bound is, and from ARVALID:

.. list-table::
   :header-rows: 1

   * - Build
     - Mixed phase
     - Miss-heavy phase
     - From ARVALID, mixed and miss-heavy
     - Make target
   * - array
     - 56 cycles
     - 93 cycles
     - 56 and 113 cycles
     - ``make test-run-load_80.1.known BUILD=array``
   * - edge
     - 57 cycles
     - 98 cycles
     - 57 and 98 cycles
     - ``make test-run-load_80.1.known BUILD=edge``

The test printed the stages of its ten worst hits. In the mixed phase the
port, crossbar, issue and pipeline took 8 to 15 cycles, as when idle, and the
rest was queueing on the way back, 8 to 25 cycles in the slice response queue
and 13 to 25 on R. Oldest-first service put every older line ahead of a new
hit, including the rest of older bursts, same-ID reads released together when
a miss returned (about a third of the R wait) and the miss lines themselves
(about a tenth). In the miss-heavy phase the queued reads, being older than
the hits, took most issue slots left between fill passes, and each fill pass
held lookups off for two more cycles (the tag RAM at S2, the data array at
S3), which nearly saturated the busiest bank. Starting reorder entries in the
order they became ready, tried on a copy of that design, brought the mixed
phase only to 46 cycles (42 on the edge build), because the slice queues and
the return still served the oldest first (see Closure changes in the Hydroid
LLC design review). We therefore changed the service at every stage together.

``dr06_small_caps`` is not run at the paced load of the bound. Its unpaced
narrow and FIXED bursts keep each port's R channel about 97% busy, and a
narrow piece holds R for up to 64 beats where the bound assumes two. Its hits
waited up to 705 cycles in the previous design and wait 71 to 73 cycles in
``make test`` runs on this one, so it stays a known failure.
``dr06_small_caps_paced`` runs the same small caps under the paced
full-width load. It gates on the array build. On the edge build every write
at the caps is written through, and the paced load asks the one shared memory
port for about 2.4 times the lines it carries. A read whose line has an MSHR
holding an earlier write of the line, whose B came before the read's AR
handshake, merges into that MSHR and counts as a hit, and it waits until the
MSHR answers. On seed 3 in ``make test`` such a read waited 50 cycles, 42 of
them after its lookup, so seeds 3 and 11 (which missed in the coverage build's
draw before) are known there for their target. Why that MSHR answered so late
was not traced.

With 24 completion queues of 256 entries (1,536 lines) in distinct page
colors and two stash ways, every queue line has a stash way of its own in its
set, and other partitions can't evict it. Drive completions then hit, the
event follows the merged write by a few cycles, and the polling core's read
hits. The 99.5% target leaves room only for evictions within the partition,
which the stash ways and stash limit keep away.

Timing
~~~~~~

Each pipeline stage holds one RAM access or about two 32-bit adds of logic at
the slow corner (2.5 ns). The CAMs start from flops. The MSHR and write-back
CAMs take the line from a copy of the S1 line register that drives nothing
else, and the MSHR index is an OR of the
hits because a line is in one MSHR at most. S0 is the issue choice followed
by the tag RAM address, and the line of the chosen operation is an AND-OR of
the one-hot choice rather than a read by slot number. Whether an operation
issues at all is decided from the eligible flags alone. Whether it is the
offered fill pass or a request also depends on the turn owner's eligibility,
for the pass's yield, which the grant needs as well, so that select reaches
the line multiplexer before the picked request line does. The write flag of the chosen
request is an AND-OR of the one-hot choice as well.

A request can issue in the cycle it reaches the slice, so the issue choice
starts late, 40% of the period into the cycle. What it drives is kept short
behind it. The walker's first claim is settled without the requests, and a
fill pass with them only through its yield. The line for the tag RAM is the
fill line, the walker's line or
the line of the picked request, the pick being taken before the final issue
decision. The other fields of S0 (tag, age, partition, flags) and the write
mask and data for S1 are AND-ORs of that same pick, the data of an arriving
write coming straight from its port. With no request issued these values are
ignored. Assertions compare each of them with a read of the issued slot. The
tracker compare runs from the fill intake register, and the window match from
the AR register or the collector's line address. The same-ID check compares
the AR register's hashed line with the 64 tails of the reorder entries beside
the window match, and the response return chooses among at most four offered
lines. The free entries of the reorder buffer, the write tracking entries and
the memory port's tracker are found one cycle ahead. The maintenance
controller drives the held writes, the walker's slot and its claim on the
write-back buffer from flops loaded with their next values, with one gate for
the flush release and the cap flag.

``make synth`` gave these figures on the previous design, before round-robin
service, whole-line return and the sub-banks. They are the synthesis estimate
of the layout at the slow corner against the 2.5 ns clock. Both rows come from
the flat synthesis that ``make synth-array`` and ``make synth-edge`` run
first.

.. list-table::
   :header-rows: 1

   * - Build
     - Slack
     - Cells
     - Flops
     - Latest path
   * - array
     - 85 ps
     - 1,906,501
     - 388,880
     - stash count of a partition to a bank's S2 line-state register
   * - edge
     - 92 ps
     - 912,202
     - 184,747
     - response return's R beat register to a requester port's reorder buffer

Before the CAMs moved to S1 the array build missed by 251 ps. Its latest path
ran from the maintenance controller through the issue choice into the S0
MSHR CAM. With the MSHR reservations in the issue stage it missed by 141 ps,
and its worst path before repair ran from the set hazard through the issue
choice into the tag RAM enable. After the issue-stage change it missed by 25 ps
on the partition counters' stash grant into S2, which the issue stage does
not reach. Three other forms of the issue change, with the same logic on the
way to the tag RAM enable, had missed by 69 to 115 ps on that path. The
response queue head registers, the one-hot S0 fields and the CAM copy of the
S1 line below shortened the paths around it, and the array build now meets
the clock with 85 ps to spare, its latest path still the stash grant into
S2. Registering the partition counters' room for one and two more lines was
tried as well and made the array build miss by 111 ps, on the partition
configuration into the same grant, so it was not kept.

The slice is laid out on its own at ``HydReducedCfg`` by ``make pnr
PNR_UNITS=slice``, whose synthesis step gives an estimate of the layout at
the slow corner with the port budgets of the constraints. The table gives the
three latest paths of that estimate before and after the response queue head
registers, the one-hot S0 fields and the CAM copy of the S1 line.

.. list-table::
   :header-rows: 1

   * - RTL
     - Slack
     - Latest paths
   * - before
     - -94 ps
     - response queue read pointer to the R beat output (-94 ps), request
       input to the S1 register (-61 ps), partition configuration to the S2
       line-state register (-56 ps)
   * - after
     - +51 ps
     - request input to the line-state RAM read register (+51 ps), S2 to the
       data array write data (+65 ps), response queue head to the R beat
       output (+112 ps)

The estimate leaves out the routed wires. The layout of the slice of the
previous design misses the slow corner by 75 ps instead of 630, and every
failing path starts at the request input: a request that issues in its arrival
cycle has the 1.5 ns left after the input budget to reach a bank's state and
tag RAM read registers and the issue stage.

Bank boundary
~~~~~~~~~~~~~

The two banks of a slice are placed apart, so what one bank decides in a
cycle should reach the other bank's issue stage or S1 only through a flop.
The table lists the signals that cross and how.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Crosses as
   * - write-back entry hint
     - issue stage, write-back reservation of the other bank
     - a flop set while the bank holds or receives a write entry, ORed with
       the offered fill pass and the waiting walker visit, which are flops
       of the MSHR file and the walker
   * - walker's write-back entry check
     - write-back buffer, walker eligibility of both banks
     - the others' turn flop and the used and reserved counts
   * - MSHR release
     - fill pass at S1, request buffers
     - not at all, because only the bank of a line can wait for its MSHR
   * - array write, for error injection
     - data pipeline of bank 0, injection of bank 1
     - a flop loaded from the next S2 to S4 writes
   * - MSHR allocation intent
     - S1, free-MSHR split of the other bank's S1
     - not registered, see below
   * - dirty and stash requests
     - S1, grants of the partition counters to the other bank's S1
     - not registered, see below

The write-back buffer splits its last entry by the hints. Each bank
registers its hint one cycle ahead, and the hint covers every request that
may ask in the next cycle, because a write that arrives needing an entry
waits one cycle in its buffer. When both hints are set and one entry is
left, it goes to the bank holding the turn. The turn passes when that bank
takes the entry, or once it has held the turn for two such cycles without
taking it. The MSHR file offers fill passes to the two banks in alternate
cycles, so a turn that passed every cycle could stay out of phase with the
offers. Each bank would then hold the turn only in the cycles when its own
pass is not offered, and neither pass would get the entry. A hint that turns
out unused costs the other bank at most two cycles. No register delays
what one bank sees of the other's MSHRs and write-back entries, because the
CAMs read every entry from flops that hold all entries made up to the cycle
before. Assertions check the boundary: in ``hyd_slice`` no bank asks for a
write-back entry without its hint, and in ``hyd_mshr_file`` no allocation
finds its line already in an MSHR and every fill pass is done by the bank
of its line.

Two paths still cross in S1. The free MSHR pool is split by both banks'
allocation intents of the same cycle, which now include the S1 MSHR CAM. A
registered hint from S0 can't see that CAM, so it counts every lookup that
merges into an MSHR, and the refusals that it causes put reads into the wait
queue. On the previous design, with such a hint, ``make
test-run-load_80.1.known BUILD=edge`` measured a worst miss-heavy hit wait of
122 cycles instead of 91 (89 instead of 97 on the array build), so the split
was left as it was. The partition counters likewise compare the dirty and
stash requests of both banks when two ask for the last line of one partition.
Neither is the latest path that ``make synth`` reports for either build (see
the table above).

Each slice keeps its own copy of the partition settings, the bank map and
the flush release, and each bank its own copy of the cap flags. The copies
are equal, and an attribute keeps synthesis from joining them, because a
joined copy would drive the S1 logic of the other slices across the die. For
the same reason the crossbar holds the request fields that issue decides on
in the arrival cycle once per slice, while the line data and byte mask are
held once per port.

Layout
~~~~~~

``make pnr`` lays out the reduced configuration one unit at a time, because
the reduced top synthesizes to about 1.8 million cells. Each unit is its own
top with the same constraints: the 2.5 ns clock, 40% of the period outside the
unit on every port of the block, and a split of the period on the flop-driven
ports between units (below). The reset synchronizer (``hyd_rst_sync``) and the
power-fail synchronizer (``hyd_sync``) are laid out as two small units as
well. Outside the units the top holds only their wiring, the accept flop that
opens the ports and two reductions (the event outputs and the idle flag),
which no layout covers yet.

The release of the reset is timed. The ASAP7 libraries have one flop with an
asynchronous reset and set (``DFFASRHQNx1``, in every threshold voltage), and
its Liberty views carry recovery and removal arcs from ``RESETN`` and ``SETN``
to the clock, for the rising edge only. The router times these checks like
setup and hold, in a path group of its own, and buffers the reset net of each
unit to meet them. The release path starts at the second flop of the reset
synchronizer, crosses the die through the top's reset tree and ends at every
flop's reset pin inside a unit. Its cycle is split three ways:

.. list-table::
   :header-rows: 1

   * - Part of the release path
     - Budget
     - Constraint
   * - synchronizer flop to its output pin
     - 250 ps
     - output delay of ``rst_no``: 2,250 ps max, -25 ps min
   * - top's reset tree, between the units
     - 1,000 ps
     - counted in both delays
   * - unit's own reset tree and the recovery time
     - 1,250 ps
     - input delay of ``rst_ni``: 1,250 ps max, 50 ps min

The top's tree gets 40% of the cycle, the share that a data port leaves for
the wires outside a unit, because it has to reach every unit from one flop.
No layout holds that tree, so its 1,000 ps is a budget for the top, not a
measured figure. The minimum delays are those of the data ports: a short
branch next to the synchronizer on the input side and the far flop's removal
time on the output.

The assertion is not timed. Every flop clears as soon as the reset reaches
it, whatever the clock does, and the reset stays low for many cycles, so
every flop has settled long before the release. The constraints therefore cut
the falling edge of a unit's ``rst_ni``. They cut both edges of the inputs
that are asynchronous by design: ``rst_ni`` of the reset synchronizer,
``d_i`` of the power-fail synchronizer, and ``rst_ni`` and ``power_fail_i``
at the top. The reset synchronizer has no recovery or removal check of its
own, and the layout check accepts that for this unit alone. For every other
unit it fails on a missing or negative recovery or removal figure.

Between two units the 40% rule does not add up: the driving unit may take 60%
of the period to its pin, while the receiving unit expects the signal at 40%.
Where the driving output leaves a flop with no gate behind it, the constraints
split the period instead. We take 150 ps for the flop's clock to output (an
ASAP7 flop with asynchronous reset and its output inverter at the slow corner
measures about 135 ps), 25 ps for the output buffer and 600 ps for the route
between the two pins, so the receiving input is due 775 ps after the driving
flop's clock. Port delays count from the edge at each unit's clock pin, while
the driving flop is clocked at the end of its own unit's tree, so both sides
are moved by an allowance for the driving unit's tree, which is 300 ps for most
units and 700 ps for the slice. A crossbar output is then due at its pin by
475 ps (an output delay of 2,025 ps) and the slice's input at 1,075 ps, so the two
layouts together account for exactly one period and each checks its own side.
The earliest arrival is also one figure for both sides, the driving unit's
earliest register clock at the fast corner plus 30 ps for a fast flop. The
driver holds its output that long and the receiver counts on it.

The split covers the crossbar's request register towards the slices and its
credit register towards the ports, the response return's beat and acknowledge
registers towards the ports, the registers' configuration outputs, the
power-fail synchronizer's output, the MSHR file's fill request register, and
the memory port's R register (the fill beat) and error register. An output
with a gate behind its flop keeps 40% on both sides, because the gate's delay
belongs to the driver and no fixed figure holds it. This is the case for the
port's line requests, the slice's credits, read beats, acknowledges,
write-backs and status, the response return's read ready, the memory port's
ready and done outputs, and everything that passes through the top's gates.
``syn/hyd.sdc`` names each interface, and the README gives the figures of the
units laid out with it.

``make pnr`` gave these figures with the reset release timed, on the commit
that merged the reset timing, in two runs at the same time (the slice, and the
other units). Slack is in ps, cells
are counted after layout, and the run time is the sum of the flow's steps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Router DRC
     - WC setup
     - WC hold
     - WC recovery
     - WC removal
     - BC setup
     - BC hold
     - BC recovery
     - BC removal
     - Run time
   * - slice
     - 632,374
     - 0
     - **-75**
     - +15
     - +507
     - +148
     - +728
     - +22
     - +920
     - +71
     - 58 min
   * - port
     - 54,942
     - 0
     - +32
     - +48
     - +837
     - +72
     - +413
     - +14
     - +1,060
     - +51
     - 3.4 min
   * - xbar
     - 54,493
     - 0
     - +749
     - +22
     - +810
     - +134
     - +1,132
     - +19
     - +1,056
     - +64
     - 3.0 min
   * - rsp (response return)
     - 22,020
     - 0
     - +40
     - +40
     - +990
     - +84
     - +275
     - +31
     - +1,131
     - +58
     - 4.4 min
   * - mem
     - 21,348
     - 0
     - +430
     - +40
     - +1,069
     - +65
     - +467
     - +26
     - +1,180
     - +37
     - 3.6 min
   * - regs
     - 44,387
     - 0
     - +624
     - +74
     - +732
     - +131
     - +1,086
     - +36
     - +1,009
     - +70
     - 4.7 min
   * - reset_sync
     - 114
     - 0
     - +103
     - +67
     - untimed
     - untimed
     - +182
     - +31
     - untimed
     - untimed
     - 0.3 min
   * - power_fail_sync
     - 114
     - 0
     - +1,352
     - +70
     - +1,268
     - +17
     - +1,432
     - +32
     - +1,258
     - +31
     - 0.4 min

Every net is routed in every unit. The release meets at both corners in
every unit, the slice included, where its latest reset pins keep 507 ps at
the slow corner. The slice still misses setup at the slow corner on 324
endpoints, so ``make pnr`` fails.
Its worst paths run from a request input into the write-back buffer's
reservations and into S1's read-part and data registers, and from a response
queue's read pointer to the read beat output.
The README gives the later layouts, with an allowance and an earliest arrival
for each driving unit's tree, in which every unit meets both corners.

Protocol models
---------------

Two small Murphi models are checked alongside the RTL. ``model/hyd_msg.m``
covers the messages between a port, a slice and memory (read, write, merge,
fill, eviction, write-back with copy-pending, write-through at the cap, write
tracker and flush marks). ``model/hyd_pipe.m`` follows one bank's pipeline
cycle by cycle with its request buffers, MSHRs, write-back buffer, write
tracker and set-busy rule, and only the stalls and bypasses described here.
Their sizes are the constants at the head of each model, and ``make model``
runs them outside CI.
