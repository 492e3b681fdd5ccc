Hydroid LLC architecture
========================

Hydroid is a write-back last-level cache built from identical slices. A
requester port hashes each address to a slice and a set, the request crossbar
carries the line request to that slice, and one of the slice's two bank
pipelines decides in a fixed number of cycles whether it hits, merges into a
miss already in flight, allocates a new miss, or stays in its buffer to try
again. Misses live in MSHRs until the memory port returns the line, and a fill
pass then picks a victim and installs the line. Dirty lines leave through a
write-back buffer and a memory port that remembers their address until the
memory's B arrives. The whole block runs on one 400 MHz clock with one
active-low asynchronous reset.

This document explains how the block is built. What is seen at the ports and
registers is defined in the Hydroid LLC interface specification, which wins
wherever the two seem to differ.

Block diagram
-------------

::

      requester ports (AXI4 slave, 256 bit)                  APB4
    +--------+ +--------+ +--------+ +--------+         +-----------+
    | port 0 | | port 1 | | port 2 | | port 3 |         | registers |--> irq_o
    +--------+ +--------+ +--------+ +--------+         +-----------+    flush_done_o
        |  hash, burst split, window match, reorder buffer     |
        |  line requests on credits, read beats, acks          | configuration,
    +----------------------------------------------------+     | counters, errors
    |  request crossbar         response return          |     |
    +----------------------------------------------------+     |
        |           |           |           |                  |
    +--------+  +--------+  +--------+  +--------+             |
    |slice 0 |  |slice 1 |  |slice 2 |  |slice 3 |-------------+
    +--------+  +--------+  +--------+  +--------+--> event_o (ORed)
        |           |           |           |
    +--------+  +--------+  +--------+  +--------+
    | mem 0  |  | mem 1  |  | mem 2  |  | mem 3  |
    +--------+  +--------+  +--------+  +--------+
      memory ports (AXI4 master, 256 bit)

Inside a slice the two banks share the miss handling::

     request buffers, 4 entries per port and bank
          |                              |
     bank 0 (even sets)             bank 1 (odd sets)
     issue  <- fill passes, walker  issue  <- fill passes, walker
     S0 tag and state read          S0
     S1 parity, compare, CAMs       S1
     S2 data read or write          S2
     S3 SECDED                      S3
     S4 response                    S4
          \                              /
      32 MSHRs   16-entry write-back buffer   walker, throttle, counters
          |                              |
       fill reads                   write-backs  -> memory port

Builds
------

One top, ``hyd_llc``, takes one configuration struct (``hyd_cfg_t``) and the
AXI and APB request and response structs as type parameters. Two thin build
tops fix the parameters.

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
write-back buffer, and each requester port has a 64-entry reorder buffer.
Proofs and trial layouts use ``HydReducedCfg`` (64 sets, 4 ways, 8 MSHRs,
4 write-back entries), which is the same RTL at a smaller size, never a
second copy of the code.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Requester port
     - ``hyd_port``
     - AXI4 slave. Registers AR and AW, cuts WRAP bursts at the wrap point,
       splits bursts into line requests, hashes the line address, matches the
       32 windows, reserves reorder-buffer entries for reads, collects W beats
       per line, and sends B and R.
   * - Request crossbar
     - ``hyd_xbar``
     - Carries line requests from the ports to the request buffers of each
       slice bank, one register stage, and returns the buffer credits.
   * - Response return
     - ``hyd_rsp_return``
     - Gives each port one read beat per cycle from one slice by age-bounded
       round robin, with both beats of a line back to back, and carries write
       acknowledges on one lane per slice.
   * - Slice
     - ``hyd_slice``
     - Two banks of issue, tag pipeline and data array. MSHRs, write-back
       buffer, walker, dirty throttle, stash accounting and events.
   * - Memory port
     - ``hyd_mem_port``
     - AXI4 master. Issues fill reads and write-backs as 64-byte bursts,
       tracks writes until B, and holds a fill read behind a write of the
       same line.
   * - Registers
     - ``hyd_regs``
     - APB4 slave. Holds the configuration, sums the slices' counters, logs
       errors, runs the bank map drain and drives ``irq_o`` and
       ``flush_done_o``.
   * - Common
     - ``rtl/common``
     - Shared package, RAM wrappers and macro models, FIFO, age-bounded
       round-robin arbiter, synchronizers and the SECDED encoder and decoder.

The top synchronizes the release of ``rst_ni`` and the power-fail input, ORs
the slices' event outputs, and opens the requester ports (AWREADY and
ARREADY) one cycle after every slice has finished initialization and while
the registers do not hold requests for a bank map change. The idle signal that
the bank map drain waits for is the AND of the idle outputs of every port, the
crossbar, the response return, every slice and every memory port.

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

The bank map names up to four address bits at positions 12 to 39. Their
values flip bits 11:6 through a fixed fold matrix (the interface specification
gives it with an example), so the DRAM bank bits spread lines over slices and
low sets while the color bits pass through unchanged. Because the fold only
reads bits at or above 12 and only writes bits below 12, applying it twice
gives the address back. The port applies ``line_hash`` from the package, and
the slice applies the same function to rebuild the real address of a
write-back or a fill read from its slice, set and tag.

A bank map write is committed only on an empty cache. The registers raise
``hold_requests``, which drops AWREADY and ARREADY on every requester port
while W, R and B keep flowing. Once the idle signal has been high for two
cycles in a row, the map is committed if every slice reports no valid line,
and otherwise the write is answered with PSLVERR and the map is kept. Only
then is PREADY raised and the hold released.

Requester ports
---------------

The AR and AW channels are registered in the first port stage. In the second
stage a WRAP burst is cut at its wrap point into two INCR pieces and every
burst is split into line requests, one per 64-byte piece of a line that it
touches. A WRAP that starts in the middle of a line therefore gives that line
two requests, one at the start and one at the end of the burst, which keeps
the reorder buffer from waiting on itself. The same stage hashes the line,
matches the windows (a 32-entry compare in its own stage) and reserves a
reorder-buffer entry for each read line. ARREADY falls when the buffer is
full.

A line request leaves the port only with a credit for the request buffer of
its slice bank, so a port is never stalled behind another slice's full
buffer. The read splitter and the write collector share the port's one line
request per cycle by age-bounded round robin.

The reorder buffer keeps same-ID order across slices. An entry may start on
the R channel once its first beat has arrived and every older entry with the
same ARID has drained, because the slice always returns a line's two beats in
consecutive cycles. Entries of different ARIDs may take turns at line
boundaries, chosen by age among the eligible entries, so a hit never waits
behind another ID's missing line. The beats of one line piece are never split.
A beat whose entry is eligible bypasses the buffer RAM to the R register,
which is what makes the 10-cycle hit.

Writes gather their W beats per line into a 512-bit line and a 64-bit byte
mask, and each line goes to its slice once the burst leaves the line. B is
sent after every line of the burst has been acknowledged by its slice, in AW
order for each AWID.

Request crossbar and response return
------------------------------------

Each bank of each slice has a request buffer of four entries per requester
port, and each port holds a credit counter per slice bank. An entry stays in
the buffer until the tag pipeline accepts it, and its credit returns then. The
response return gives each port one beat per cycle from one slice by
age-bounded round robin, and a granted slice sends both beats of a line back
to back. Read data never waits for space at the port, because its
reorder-buffer entry was reserved before the request left. Write acknowledges
use a separate lane per slice and are never back-pressured.

Slice
-----

Banks and issue
~~~~~~~~~~~~~~~

A slice has two banks, one for even and one for odd sets, each with its own
request buffers, tag RAM, line-state array, data array and pipeline. A slice
can therefore start one operation per bank per cycle. The banks share the
MSHRs, the write-back buffer, the walker and the counters.

For each bank the issue stage picks one operation per cycle among the
request-buffer entries, fill passes and the walker. The choice is round robin
bounded by age, so a candidate that has waited 16 cycles is taken ahead of
the rotation. A request arriving at an idle bank issues in the cycle it
arrives. Initialization runs alone. The walker is guaranteed at least one
cycle in four while a maintenance operation runs, or while a partition with a
nonzero dirty count is at its cap, and a power-fail flush ranks directly
below fill passes.

A candidate is held back, and others may go, when:

- an operation on the same set is still in the pipeline, until that
  operation's last tag, state or data write,
- it is a request-buffer entry and an older entry of the same port buffer
  targets the same line,
- it is a request-buffer entry waiting for an MSHR to free,
- the bank's data array or tag RAM is reserved in a cycle it needs (each
  operation type has a fixed reservation pattern),
- it needs response space, acknowledge space or a write-back buffer entry
  that is not free.

Fill passes and the walker are never held by a request-buffer entry. This is
what breaks the deadlock where a write waits for an MSHR whose own fill pass
waits behind that write.

Write-back buffer entries are shared between fill passes and the walker.
During a software FLUSH_ALL the walker gets at least every second freed
entry, and during a power-fail flush it has first claim on every freed entry,
so continuing writes can't starve the flush.

Tag pipeline
~~~~~~~~~~~~

S0 presents the set to the bank's tag RAM and line-state array and the line
to the MSHR and write-back buffer CAMs. In S1 the tags are checked for parity
and compared in all 16 ways, the CAM results arrive, and the operation is
resolved exactly once.

.. list-table::
   :header-rows: 1

   * - S1 outcome
     - Action
   * - read hit
     - Data read in S2, SECDED in S3, response in S4, RRIP promoted.
   * - write hit
     - Only the written 64-bit words are written, with read-merge-write for
       partly written words. The line turns dirty or is written through (see
       the throttle). Acknowledge.
   * - matches an MSHR that can take it
     - Merged as a secondary request. A write merges its bytes into the MSHR
       line and is acknowledged.
   * - matches an MSHR that can't take it
     - Stays in the request buffer until that MSHR frees.
   * - miss, MSHR free
     - Allocate. Reads and partial writes ask for a fill and a full-line
       write needs none. A write is acknowledged.
   * - miss, no MSHR free
     - Stays in the request buffer until any MSHR frees.
   * - miss that matches a write-back entry with a full mask
     - Allocate an MSHR that copies its fill from the youngest matching
       entry instead of memory.
   * - miss that matches a write-back entry with a partial mask
     - Allocate an MSHR whose fill read waits until that entry's B has
       returned, and then reads memory.
   * - tag parity error in any way
     - Answer with an error, invalidate the way, log set and way.

An MSHR can't take a write while it holds merged reads, because those reads
must see the line as it was before the write. It takes at most four merged
requests besides the primary one. Lookups compare all 16 ways whatever the
partition, so one address is never cached twice. A request that stays in its
buffer holds up only younger requests of the same port to the same line, and
the hit path has the same latency whatever the MSHRs are doing.

Fill pass and eviction
~~~~~~~~~~~~~~~~~~~~~~

An MSHR's line is complete when every requested fill beat has arrived, from
memory or a write-back entry, or, with no fill requested, when a full-line
write has filled it. A full-line write that merges into an MSHR whose fill is
outstanding does not complete it, so a late R beat can never land in a reused
MSHR. A complete MSHR asks its bank for a fill pass.

The pass picks a victim among the ways allowed to the line's partition,
invalid ways first and then by 2-bit SRRIP. It reads a dirty victim into the
write-back buffer, writes the tag and state, writes the line merged with the
MSHR's written bytes into the data array, and returns the merged reads from
the MSHR line buffer. The MSHR stops matching lookups once the tag is written
and is freed after its last response. A line whose partition has no allowed
way takes the pass without installing anything. Its reads are answered from
the MSHR and its written bytes go to memory through the write-back buffer.

Ordinary lines may use the partition's way mask less its stash ways, or the
whole way mask if that leaves none. Stash lines use the stash ways. A line
whose address lies in an enabled window belongs to the window's partition and
is a stash line whoever allocates it, and a request with the stash hint
allocates a stash line of its own partition. Either is installed as an
ordinary line once the partition's stash occupancy in that slice has reached
its share of the stash limit, or when the partition has no stash way.

Replacement state is 2 bits per way. A line is inserted at 2 and promoted to
0 on a hit. The victim is an allowed way at 3, and when no allowed way is at 3
the allowed ways age until one is.

Data array
~~~~~~~~~~

Each bank's data array holds 512 sets of 16 lines of eight 72-bit words (64
data bits and an 8-bit SECDED code) with a write enable per word, and reads
or writes one whole line per cycle. Only a partly written word needs
read-merge-write. A single-bit error is corrected in the returned data and
counted. A double-bit error returns an error on every beat of that read and
is logged.

Every buffer that holds line data (MSHR line buffers and the write-back
buffer) carries a poison bit per word. An uncorrectable word keeps its mark
when it is evicted, copied or merged, is written back into the array as
uncorrectable on install, and leaves through the memory port with its poison
bit in WUSER. A poison bit in RUSER on a fill marks the word the same way.

Tag entries carry parity. A lookup that sees a parity error in any way
answers that request with an error, invalidates the way and logs set and way.

MSHRs and write-back buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slice has 32 MSHRs. Each holds the line address, partition, stash and
window flags, the merged requests, a 64-byte line buffer with its
written-byte mask and poison bits, and a flush mark. Fill beats arrive by
ARID in any order and interleaved. A memory read error answers every merged
read with an error and installs nothing. The MSHR's written bytes then go to
memory with their byte mask as WSTRB, which is the only partial-strobe write
the block makes, and the error is logged.

The 16-entry write-back buffer holds evicted, cleaned and written-through
lines until their W beats are sent. An entry that an MSHR is copying from has
a copy-pending bit and is freed only when its W beats are sent and the copy is
done. The line then moves to the memory port's write tracker, which holds it
until B. A fill read is never issued for a line still in the slice's own
write-back buffer, because the tracker only covers lines it has taken.

Partitions, throttle and maintenance
------------------------------------

Each partition has a way mask, a stash way mask, a dirty cap, a high
watermark and a stash limit. Counts are kept per slice and each slice
enforces its share of each limit, the limit shifted right by log2 of the
number of slices, so the sum over the slices never passes the partition's
limit. Each line records its owner partition, and its dirty and occupancy
counts go to that owner.

When a write would turn a line dirty (a clean hit, or a fill pass with merged
write bytes), S1 compares the owner's dirty count with its share of the cap.
Below the cap the line turns dirty. At the cap the line stays clean and the
merged line is written through the write-back buffer. A share of zero means
every such write is written through. At or above the share of the high
watermark the walker cleans that partition's dirty lines in the background.
The registers put a new cap in force at once and check it once the writes
decided under the old cap show in the slices' dirty counts. If any slice is
above the new share, the write answers PSLVERR and the old cap returns.

Each bank keeps a flop vector with one bit per set, set when a line of the
set turns dirty and cleared when the walker leaves the set with no dirty way.
The walker jumps to the next marked set with a two-level find-first. CLEAN and
FLUSH_ALL visit only marked sets, and CLEAN_INV visits every set. In each set
the walker writes back the dirty ways in scope and, for CLEAN_INV, clears the
ways in scope.

Starting an operation takes three steps in order. For FLUSH_ALL the slices
switch to write-through. Then every MSHR in scope gets the flush mark (for
CLEAN_INV every one, for the others those holding written bytes). Last, the
walker's first find-first waits until every operation already in both bank
pipelines has finished its state and dirty-vector writes, so a set that an
earlier operation is about to make dirty can't be skipped. A marked fill is
written through instead of installed dirty, and under CLEAN_INV it answers
its reads and installs nothing.

A slice is done when the walker has finished, the marked MSHRs have retired,
and the B of the last write-back it queued by then has returned. One AWID per
slice makes that a single sequence-number compare. For FLUSH_ALL the slice
then holds new writes that would dirty a line in their request buffers until
every MSHR with written bytes has retired and every queued write-back has its
B. It then reports flush done and releases them. This holds the flush to one
pass even while writes continue.

The power-fail input is synchronized at the top and starts FLUSH_ALL in every
slice, replacing any operation in progress. After a power-fail flush the
slices stay in write-through until reset.

After reset each bank's walker invalidates its 512 sets, one per cycle,
before the requester ports accept anything. The APB port works during
initialization.

Stash windows and events
------------------------

There are 32 windows, each with a base, a power-of-two size from 64 B to
1 MiB, a partition, an event number and an enable, and every port matches
all of them. When a write without a partition tag lands in a window and its
merged line becomes readable (installed in the data array after a miss, or
written after a hit), the slice pulses the window's event. After a fill error
the event follows the B of the partial-strobe write instead. The top ORs the
slices' events, so pulses of one event in one cycle merge.

Firmware zeroes a completion queue with full-line writes when it creates the
queue. This installs the queue's lines in the stash ways without a fill, so
the drive's later 16-byte completions hit.

Memory ports
------------

Each memory port is an AXI4 master that issues only 64-byte INCR bursts, with
full strobes except after a fill error and a poison bit per word on WUSER and
RUSER. ARID is the slice and MSHR index. Write-backs use one AWID per slice, so
the memory completes them in order. The port drains the write-back buffers
with no bubble between lines, keeps up to 64 writes in its tracker, and holds
back a fill read whose line is in the tracker until that line's B. In the edge
build both slices share one port through round-robin arbiters on AR and on
whole write bursts, with the slice in the IDs. A B or R error is logged and
raises the interrupt.

Registers
---------

The APB slave (32-bit data, 12-bit address) holds the identification and
geometry, the bank map, the 16 partitions, the 32 windows, the per-port
default partitions, the maintenance command and status, the per-partition
counters summed over the slices, the error status, counters and first-error
log, error injection, and the interrupt enable and status. Reset values let
partition 0 use all ways with no cap, so the cache works before firmware
programs it. One table generates the SV register package, the C header and
the register map in the interface specification.

RAMs
----

Every array above 4,096 bits sits behind a RAM wrapper that maps it to ASAP7
fakeram (one port) or fakeregfile (one read and one write port) macros. The
simulation models of those macros are the project's own. Smaller arrays are
flops.

.. list-table::
   :header-rows: 1

   * - Array
     - Per
     - Size
     - Wrapper
   * - data
     - bank
     - 8,192 lines x 8 words x 72 bits, a write enable per word
     - one port
   * - tags
     - bank
     - 512 x 16 ways x (tag, parity)
     - one port
   * - line state and RRIP
     - bank
     - 512 x 16 ways x (valid, dirty, stash, owner, RRIP, parity)
     - 1R1W
   * - request buffers
     - bank
     - 16 x (request, write data, byte mask)
     - 1R1W or flops
   * - MSHR line buffers
     - slice
     - 32 x (512 data bits, masks, poison)
     - 1R1W
   * - write-back buffer
     - slice
     - 16 x (512 data bits, byte mask, poison)
     - 1R1W
   * - reorder buffer
     - port
     - 128 beats x 256 bits, status in flops
     - 1R1W

Budgets
-------

Read hit latency
~~~~~~~~~~~~~~~~

A read hit on an idle slice returns its first R beat 10 cycles after the AR
handshake.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Where
   * - 2
     - Port. AR register, then hash, split, window match and reorder entry.
   * - 1
     - Request crossbar into the slice request buffer.
   * - 5
     - Slice. S0 issue and tag read, S1 compare, S2 data read, S3 SECDED,
       S4 response.
   * - 1
     - Response return, beat 0 (beat 1 follows in the next cycle).
   * - 1
     - Port. Reorder-buffer bypass into the R register.

A window write gets B within 12 cycles of WLAST. It spends two cycles in the
port, one in the crossbar, S0 and S1 in the slice, at most two more to the
acknowledge output, one on the acknowledge lane and one into the B register,
about 9 cycles in all.

Flush
~~~~~

In the array build, FLUSH_ALL with 2,048 dirty lines per slice must see its
last B within 4,400 cycles against a 60-cycle memory without backpressure.
Each memory port has 4,096 W beats to send, so its W channel may idle for
about 240 cycles in all, counting the walker's start and the last B's 60
cycles. The walker therefore skips clean sets through the dirty vector (the
dirty lines may sit in a few page colors), reads dirty lines at one line
every two cycles without a gap, and the write-back buffer refills while it
drains. About 35 writes are in flight in 60 cycles, which the 64-entry
tracker covers.

Load
~~~~

At 80% random load each port offers 0.4 lines per cycle of reads and
0.4 lines per cycle of writes at random addresses and IDs, multi-line bursts
included. A slice then sees about 0.8 lookups per cycle, 0.4 per bank, plus
fill passes and walker operations. Each bank's pipeline, tag RAM and data
array stay well under one operation per cycle up to a miss rate of about
60%, where the memory port's R channel saturates. A request buffer that fills
with misses waiting for MSHRs delays only its own port.

With 24 completion queues of 256 entries (1,536 lines) in distinct page
colors and two stash ways, every queue line has a stash way of its own in
its set, and other partitions can't evict it. Drive completions then hit, the
event follows the merged write by a few cycles, and the polling core's read
hits. The 99.5% target leaves room only for evictions within the partition,
which the stash ways and stash limit keep away.

Timing
~~~~~~

Each pipeline stage holds one RAM access or about two 32-bit adds of logic at
the slow corner (2.5 ns). The CAMs (32 MSHRs and 16 write-back entries per
slice with two lookups per cycle, 64 tracker entries per memory port,
64 reorder entries and 32 windows per port) sit in stages of their own.

Protocol models
---------------

Two small Murphi models are checked alongside the RTL. One covers the messages
between a port, a slice and memory (read, write, merge, fill, eviction,
write-back with copy-pending, write-through at the cap, write tracker and
flush marks). The other follows one bank's pipeline cycle by cycle with its
request buffers, MSHRs, write-back buffer, write tracker and set-busy rule,
and only the stalls and bypasses described here. Their sizes, results and
what they leave out are in the protocol models' README.
