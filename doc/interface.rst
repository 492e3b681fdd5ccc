Hydroid LLC interface specification
===================================

Hydroid is a write-back last-level cache with 16 ways per set, placed between
requester ports (AXI4 slaves) and memory ports (AXI4 masters) and programmed
over APB4. The address space is hashed over slices so that DRAM bank bits
spread lines over slices and sets while the sets above the page offset keep
the page color. Each slice is the point of serialization for the lines it
holds. Partitions bound each tenant's ways and dirty lines, and stash windows
place completion queues in reserved ways and raise an event when a
completion is readable.

This document defines everything seen at the ports and registers. A testbench
and a reference model are written from it alone, and where it and the RTL
disagree it decides which one is fixed.

Builds
------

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
     - 4, memory port n serves slice n
   * - ``hyd_llc_edge``
     - 2
     - 2 MiB
     - 3
     - 1, shared by slices 0 and 1

Both builds have 40-bit addresses, 64-byte lines, 1,024 sets of 16 ways per
slice, 16 partitions, 32 stash windows and 32 events. Everything runs on one
clock, ``clk_i``, at 400 MHz.

The reduced top ``hyd_llc_reduced`` (``HydReducedCfg``) has the array build's
ports and hash, with set bits 13:8 and tag bits 39:14 of the hashed address.
GEOMETRY reads 4 ways and 64 sets, and PART_DIRTY_CAP, PART_HIGH_WM and
PART_STASH_LIMIT reset to its 1,024 lines.

Top-level ports
---------------

Both build tops have the same port list. ``NumReqPorts`` and ``NumMemPorts``
are 4 and 4 in the array build and 3 and 1 in the edge build. The structs come
from ``hyd_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - Clock of the whole block.
   * - ``rst_ni``
     - in
     - ``logic``
     - Reset, active low, asserted asynchronously.
   * - ``req_axi_req_i[NumReqPorts]``
     - in
     - ``hyd_req_axi_req_t``
     - Requester ports, master to cache.
   * - ``req_axi_rsp_o[NumReqPorts]``
     - out
     - ``hyd_req_axi_rsp_t``
     - Requester ports, cache to master.
   * - ``mem_axi_req_o[NumMemPorts]``
     - out
     - ``hyd_mem_axi_req_t``
     - Memory ports, cache to memory.
   * - ``mem_axi_rsp_i[NumMemPorts]``
     - in
     - ``hyd_mem_axi_rsp_t``
     - Memory ports, memory to cache.
   * - ``apb_req_i``
     - in
     - ``hyd_apb_req_t``
     - APB4 register port, requester to cache.
   * - ``apb_rsp_o``
     - out
     - ``hyd_apb_rsp_t``
     - APB4 register port, cache to requester.
   * - ``power_fail_i``
     - in
     - ``logic``
     - Power failure, asynchronous, active high.
   * - ``event_o[31:0]``
     - out
     - ``logic``
     - Stash window events, one-cycle pulses.
   * - ``flush_done_o``
     - out
     - ``logic``
     - Level, high once a flush has finished.
   * - ``irq_o``
     - out
     - ``logic``
     - Interrupt, active high level.

The structs are packed with the first field listed as the most significant.

Requester port structs
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Struct
     - Fields (width)
   * - ``hyd_req_ax_t`` (AW and AR)
     - ``id`` (8), ``addr`` (40), ``len`` (8), ``size`` (3), ``burst`` (2),
       ``lock`` (1), ``cache`` (4), ``prot`` (3), ``qos`` (4), ``region``
       (4), ``user`` (6)
   * - ``hyd_req_w_t``
     - ``data`` (256), ``strb`` (32), ``last`` (1)
   * - ``hyd_req_b_t``
     - ``id`` (8), ``resp`` (2)
   * - ``hyd_req_r_t``
     - ``id`` (8), ``data`` (256), ``resp`` (2), ``last`` (1)
   * - ``hyd_req_axi_req_t``
     - ``aw``, ``aw_valid``, ``w``, ``w_valid``, ``b_ready``, ``ar``,
       ``ar_valid``, ``r_ready``
   * - ``hyd_req_axi_rsp_t``
     - ``aw_ready``, ``ar_ready``, ``w_ready``, ``b_valid``, ``b``,
       ``r_valid``, ``r``

Memory port structs
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Struct
     - Fields (width)
   * - ``hyd_mem_ax_t`` (AW and AR)
     - ``id`` (8), ``addr`` (40), ``len`` (8), ``size`` (3), ``burst`` (2),
       ``lock`` (1), ``cache`` (4), ``prot`` (3), ``qos`` (4), ``region``
       (4)
   * - ``hyd_mem_w_t``
     - ``data`` (256), ``strb`` (32), ``user`` (4), ``last`` (1)
   * - ``hyd_mem_b_t``
     - ``id`` (8), ``resp`` (2)
   * - ``hyd_mem_r_t``
     - ``id`` (8), ``data`` (256), ``resp`` (2), ``user`` (4), ``last`` (1)
   * - ``hyd_mem_axi_req_t``
     - ``aw``, ``aw_valid``, ``w``, ``w_valid``, ``b_ready``, ``ar``,
       ``ar_valid``, ``r_ready``
   * - ``hyd_mem_axi_rsp_t``
     - ``aw_ready``, ``ar_ready``, ``w_ready``, ``b_valid``, ``b``,
       ``r_valid``, ``r``

APB structs
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Struct
     - Fields (width)
   * - ``hyd_apb_req_t``
     - ``paddr`` (12), ``pprot`` (3), ``psel`` (1), ``penable`` (1),
       ``pwrite`` (1), ``pwdata`` (32), ``pstrb`` (4)
   * - ``hyd_apb_rsp_t``
     - ``pready`` (1), ``prdata`` (32), ``pslverr`` (1)

Requester ports
---------------

Transfers
~~~~~~~~~

Each requester port is an AXI4 slave with a 256-bit data bus and 8-bit IDs.
It accepts INCR, WRAP and FIXED bursts of any legal length, narrow transfers
(AxSIZE below 5), unaligned start addresses and any byte strobes. Bytes whose
strobe is low are not written. A FIXED burst behaves as a sequence of
single-beat transfers to the same address, performed in beat order. Bursts
must obey the AXI4 rules, and the result of an illegal burst (for example an
INCR burst that crosses a 4 KiB boundary) is undefined.

AxUSER carries the partition tag and the stash hint.

.. list-table::
   :header-rows: 1

   * - AxUSER bits
     - Meaning
   * - 5
     - Stash hint. A request with the hint that allocates its line
       allocates it as a stash line of its partition.
   * - 4
     - Partition valid. When low the request is untagged.
   * - 3:0
     - Partition, used when bit 4 is high.

AxCACHE, AxPROT, AxQOS and AxREGION are ignored. An exclusive access (AxLOCK
high) is performed as a normal access and answered OKAY, which tells the
master that exclusive access is not supported.

.. list-table::
   :header-rows: 1

   * - Response
     - When
   * - OKAY
     - Every beat and every B not listed below.
   * - SLVERR on an R beat
     - The beat comes from a line with an uncorrectable or poisoned word, a
       line whose lookup saw a tag parity error, or a line whose fill from
       memory returned SLVERR or DECERR. Every beat taken from that line
       carries SLVERR, whichever bytes it returns.
   * - SLVERR on B
     - A line of the burst saw a tag parity error in its lookup, and that
       line's bytes were not written.

EXOKAY and DECERR are never returned.

Reads
~~~~~

Each read burst is split into line pieces, which are the beats of the burst
that fall in one 64-byte line. A WRAP burst that covers more than one line is
first cut at its wrap point, so when it starts in the middle of a line it has
two pieces of that line, the first and the last of the burst. A FIXED burst,
and a WRAP burst within one line, are one piece each. All beats of one piece
return data from the same point in slice order.

R beats follow these ordering rules:

- Bursts with the same ARID return in AR order, across slices, and their
  line pieces of one line take their places in slice order in AR order.
- Bursts with different ARIDs may return in any order, and their beats may
  interleave at line-piece boundaries. The beats of one line piece are never
  split by another burst.
- RLAST marks the last beat of each burst.

Different ARIDs take turns on R. The line pieces of one ARID form a chain in
AR order, and a piece is ready once its line has arrived from the slice and
the pieces ahead of it in its chain have been sent. A chain is new until its
first piece starts and started after that. It ends when its last piece has
been sent, and a later read of that ARID starts a new chain. Ready chains of
each kind are served in the order they became ready, and a started chain that
has just sent a piece and has its next piece ready is ready again behind the
others. At each piece boundary the new chain that has waited longest sends its
piece, unless a started chain is ready and the two pieces before were both
first pieces of new chains. Then the started chain that has waited longest
sends one. Beats already in the port's four-beat R queue when a piece becomes
ready, and the piece chosen to follow them, also go out before it.

A read whose ARID has nothing older outstanding on the port starts a new
chain. Its first piece therefore waits on R for one piece of each new chain
that became ready before it, one piece of a started chain for every two of
those, and at most one more started piece, but never for the rest of another
burst or for a run of same-ID reads that a returning miss releases together.
A piece of a started chain waits for one piece of each started chain that
became ready before it, and for at most two first pieces of new chains before
each of those and before its own. No piece waits for ever. A piece is at most
two beats for a full-width read, but up to 16 beats for a FIXED burst and up
to 64 for a narrow INCR burst.

For example, port 0 has a read miss with ID 2 and 16 one-line hits with ID 2
behind it, and a hit with ID 9 becomes ready just as the miss returns. The 17
lines of ID 2 are one chain, so ID 9's line goes out after at most one of
them, and the rest of ID 2 follows. A second example: port 1 has three
4-line bursts of IDs 3, 4 and 5 streaming their later lines, and a one-line
hit with ID 6 becomes ready. ID 6 is a new chain, so its line goes out after
the piece in progress and at most one more piece of the bursts.

The slice may serve the reads of one line out of arrival order (see Where
requests meet), so the port keeps same-ID reads of one line in order itself.
A line piece whose ARID has an older read outstanding to the same line, other
than a piece of its own burst, is parked at the port and sent to the slice
only once the line of that older read has arrived. A parked piece
holds up no other read. For example, port 1 reads line X with ID 5 while X's
miss can take no more requests, so the read waits in the slice. A second
read of X with ID 5 is parked. If it were sent, it could hit once X is
installed and return X before a write that the first read then sees.

Interleaving lets a hit return while another ID's burst waits for a missing
line. For example, port 0 reads 128 bytes with ID 1 whose first line hits and
whose second misses, and then 64 bytes with ID 2 that hit. The two beats of
ID 1's first line come first, ID 2's two beats may follow, and ID 1's last two
beats come when its second line arrives from memory.

Each port has a reorder buffer of 64 entries, one per line piece. A burst
claims an entry for each of its line pieces at its AR handshake, and a piece
gives its entry back once its last beat has moved into the port's four-beat R
queue. ARREADY is low while every free entry is claimed by an accepted AR, so
the first piece of an accepted burst never waits for an entry. A burst with
more pieces than there are unclaimed entries is accepted while at least one
entry is unclaimed. Its later pieces take entries as they are given back,
ahead of any later AR, and ARREADY stays low until all of them have entries
and one more is free. For example, with 60 single-line reads outstanding, a
16-line read is accepted, and the next AR waits until 13 entries have been
given back.

Because beats in the R queue have left their entries, a port with RREADY low
accepts two more two-beat pieces than it has entries. ARREADY is also low
while two accepted ARs wait behind a burst that is still being split. It
does not depend on ARVALID or on the AR payload. AWREADY depends only on a
two-entry AW queue.

Writes
~~~~~~

W beats are accepted only for a burst whose AW has been accepted, so WREADY
may wait for AW. The port gathers the beats of each line piece and hands the
line, with its byte mask, to its slice. A line piece that writes all 64 bytes
is a full-line write and is allocated without a fill read.

B is sent once every line piece of the burst has taken its place in slice
order (see Where requests meet), in AW order for each AWID. Bursts with
different AWIDs may complete in any order.

Reads and writes of one port are not ordered against each other, as AXI
allows, and a read may pass older writes of its own port. A read is sure to
see a write only if the write's B was received before the read's AR
handshake. Where requests meet gives the outcome for a read and a write of
the same line.

Address mapping
---------------

Hash
~~~~

The cache hashes every address before it picks a slice and a set. The hash
changes only address bits 11:6. Bit i of a fold matrix row flips address bit
6 + i.

.. list-table::
   :header-rows: 1

   * - Bank bit k
     - Fold matrix row (bits 5:0)
     - Address bits flipped
   * - 0
     - 001001
     - 9, 6
   * - 1
     - 010010
     - 10, 7
   * - 2
     - 100101
     - 11, 8, 6
   * - 3
     - 011010
     - 10, 9, 7

For each bank bit k that is enabled (BANKMAP field ENk) and whose address bit
at position POSk is 1, the row of k is XORed into bits 11:6. Every other bit
passes through unchanged. The hashed address splits into slice, set and tag.

.. list-table::
   :header-rows: 1

   * - Field
     - Array build (hashed address bits)
     - Edge build (hashed address bits)
   * - slice
     - 7:6
     - 6
   * - set
     - 17:8 (bits 11:8 give set 3:0, bits 17:12 the page color)
     - 16:7 (bits 11:7 give set 4:0, bits 16:12 the page color)
   * - bank within the slice
     - set bit 0 (hashed bit 8)
     - set bit 0 (hashed bit 7)
   * - tag
     - 39:18
     - 39:17

Bank bits lie at 12 or above, so they never change, and applying the hash
twice gives the address back. The hash is therefore a bijection, and the
page color bits of the set are the address's own. With the bank map
disabled (the reset value) the hash is the identity.

As an example, take the bank map {13, 14, 16, 17} with all four bits enabled
and the address 0x8_4003_6A40. Its bits 17:12 are 110110, so bank bits 0 to 3
(address bits 13, 14, 16 and 17) are all 1, and the fold is 001001 XOR 010010
XOR 100101 XOR 011010 = 100100. Address bits 11:6 are 101001 and become
001101, which gives the hashed address 0x8_4003_6340.

.. list-table::
   :header-rows: 1

   * - Field
     - Array build
     - Edge build
   * - slice
     - 1
     - 1
   * - set
     - 0x363 (867), bank 1, color 54
     - 0x2C6 (710), bank 0
   * - tag
     - 0x21000
     - 0x42001

The memory ports always carry the real, unhashed address.

Bank map
~~~~~~~~

The bank map (register BANKMAP) holds four entries of an enable (ENk) and an
address bit position (POSk). An enabled position must lie from 12 to 39. A
write is accepted only while the cache holds no valid line, and it takes
effect for every request accepted after it completes. Its sequence is:

1. Within three cycles of the start of the access phase, AWREADY and ARREADY
   go low on every requester port. W, R and B keep flowing, so bursts
   already accepted finish.
2. PREADY stays low until no request is in flight anywhere in the block,
   including initialization and any maintenance operation.
3. If no slice holds a valid line the map is written and the access ends with
   PSLVERR low. Otherwise it ends with PSLVERR high and the map is unchanged.
4. AWREADY and ARREADY are released.

A write with an enabled position outside 12 to 39 ends with PSLVERR at once,
without the drain. Firmware empties the cache first with CLEAN_INV of scope
all, with its traffic stopped.

Memory ports
------------

Each memory port is an AXI4 master with a 256-bit data bus. It issues only
these bursts:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - AxADDR
     - Real line address, 64-byte aligned
   * - AxLEN, AxSIZE, AxBURST
     - 1 (two beats), 5 (32 bytes), INCR
   * - AxLOCK
     - 0
   * - AxCACHE, AxPROT, AxQOS, AxREGION
     - Constant, with no meaning to the memory
   * - ARID
     - {slice [2:0], MSHR index [4:0]}
   * - AWID
     - {slice [2:0], 5'b0}
   * - WSTRB
     - All ones, except in the one case below
   * - WUSER, RUSER
     - Bit i is the poison bit of 64-bit word i of the beat

Beat 0 carries bytes 0 to 31 of the line and beat 1 bytes 32 to 63. A
poisoned word marks data that is known bad, and its data bits carry no
meaning. The memory must store the poison bits with the data and return them
on RUSER.

WSTRB is partial only for the written bytes of an MSHR whose fill failed. In
that case the line is written with exactly the bytes that requesters wrote,
and every other byte has its strobe low.

At most one read per ARID is outstanding, and each slice has at most 32 reads
outstanding. The memory may return R beats of different ARIDs in any order
and interleaved. Write-backs of one slice share an AWID, so the memory
completes them in order. A port keeps at most 64 writes outstanding (AW
accepted and B not yet received).

A fill read is never issued while a write of the same line waits in the
slice's write-back buffer or is outstanding on the port. When the youngest
write of the line still in the write-back buffer has all 64 bytes and has
not yet been taken for sending (the buffer reads up to two lines ahead of the
memory port), the miss copies it and issues no fill read at all. Otherwise
the fill read follows the B of the youngest write of the line, and a fill
that waits for a B lets later fills of other lines go first.

RREADY and BREADY are low in reset and high after it, except that a port drops
one of them for a few cycles when a run of error responses has filled its
queue of error events, so that no error is lost.

The W beats of consecutive write-backs follow each other without idle cycles
when the memory does not stall them.

In the edge build both slices share memory port 0. The slices take turns
for the write tracker check of their fill reads, and whole write bursts (AW
with both W beats) alternate between the slices by round robin. A fill held
for a B is issued as soon as that B returns. The slice field of ARID and AWID
tells the two apart.

APB port and registers
----------------------

The register port is an APB4 slave with a 12-bit byte address and 32-bit
data. PSTRB selects the bytes that a write changes, and PPROT is ignored. An
ordinary access has two wait states, so PREADY rises in the third cycle of
the access phase. A PART_DIRTY_CAP write takes about eight cycles more, and a
bank map write holds PREADY low until the drain described above ends.

An access answers PSLVERR, and a write then changes nothing, in these cases:

- an address that no register occupies (DEFAULT_PART of a port that the
  build lacks included),
- a write to a register whose fields are all read-only,
- a BANKMAP write that the bank map rules above reject,
- a MAINT_CMD write while an operation is busy, with OP or SCOPE 3, with
  START after a power failure, or with START of CLEAN or CLEAN_INV for a
  range scope whose limit is below its base (FLUSH_ALL ignores the scope),
- a write to the MAINT_BASE or MAINT_LIMIT registers while an operation is
  busy,
- a CQWIN_CTRL write with SIZE_LOG2 outside 6 to 20, or one that enables a
  window whose base is not aligned to its size,
- a CQWIN_BASE_LO or CQWIN_BASE_HI write that leaves an enabled window's
  base unaligned,
- a PART_DIRTY_CAP write whose per-slice share is below that partition's
  dirty count in any slice,
- an ERR_INJECT write that names a slice outside the build.

A new dirty cap is in force from the write's first cycle, and it is checked
once the writes already decided under the old cap show in the slices' dirty
counts. A rejected cap is replaced by the old one, so no count ever passes
either cap.

The APB port works from the first cycle after reset, during initialization
too. An access whose setup cycle comes while the release of ``rst_ni`` still
passes the two-flop reset synchronizer is answered as well, with up to two
more wait states. Reset values let partition 0 use every way with no dirty cap, so the
cache works before firmware programs it. The register map follows, and the
sections below describe what the registers do.

.. include:: regmap.rst

Partitions
----------

Partition of a request
~~~~~~~~~~~~~~~~~~~~~~

Every line request belongs to one partition, chosen in this order:

1. If the line's real address lies in an enabled window, the partition of the
   lowest-numbered such window. The line is a stash line.
2. Else, if AxUSER bit 4 is high, AxUSER bits 3:0.
3. Else the port's DEFAULT_PART.

A window contains an address when the address and the window base agree in
every bit from SIZE_LOG2 up to 39. The partition chosen for a request is the
partition whose counters it updates and, if it allocates, the owner of the
line. A line keeps its owner and its stash flag until it is evicted or
invalidated.

Ways
~~~~

PART_WAYS gives each partition a way mask (WAYS) and a stash way mask
(STASH_WAYS). The stash ways of a partition are STASH_WAYS AND WAYS. An
ordinary line is allocated in WAYS less the stash ways, or in WAYS if that
leaves none. A stash line is allocated in the stash ways. It is allocated as
an ordinary line when the partition has no stash way or when the partition's
stash lines in that slice have reached its share of PART_STASH_LIMIT. The
reset value of PART_STASH_LIMIT is the number of lines in the cache, so stash
lines are unlimited until firmware lowers it.

A partition whose WAYS is zero is uncached. Its misses never allocate, its
reads are answered from memory, and its writes go to memory. At reset only
partition 0 has ways.

Lookups compare all 16 ways whatever the partition. A line in a way outside
its owner's mask still hits, and the choice of victim is not visible at the
ports beyond these rules.

As an example, hyd_part(3, ways = 0x00F0, stash_ways = 0x0030,
dirty_cap = 512) lets partition 3 place ordinary lines in ways 6 and 7 and
stash lines in ways 4 and 5. In the array build each slice lets it hold
at most 128 dirty lines, and in the edge build 256.

Per-slice shares
~~~~~~~~~~~~~~~~

Each slice counts, per owner partition, its valid, dirty and stash lines, and
enforces a share of each limit. The share is the register value shifted right
by log2 of the number of slices (by 2 in the array build and by 1 in the
edge build), so the sum over slices never passes the limit. The CNT_VALID,
CNT_DIRTY and CNT_STASH registers read the sums over the slices. A write miss
is counted from the cycle its line is installed, which is after the fill for
a partial write. For a full-line write it is usually a few cycles after its
B, but after a burst of such misses the count follows the fill passes, which
can lag the last B by tens of cycles.

CNT_READ_HIT and CNT_READ_MISS count every line piece of a read once, in the
partition of the request, when its slice settles it. A hit counts a hit, and
a merge into a miss in flight or an allocation counts a miss. A read that
waits for an MSHR counts only when it is settled. Both banks of every slice
can count in every cycle, and no count is lost.

Dirty cap and write-through
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write would make a line dirty when it hits a clean line, or when it
allocates a line (its bytes are installed with the fill). The slice then
compares the owner's dirty count in the slice with its share of
PART_DIRTY_CAP, for a hit when the write takes its place in slice order and
for a miss when the fill installs the line. Below the share the line turns
dirty. At or above it the whole merged line is written to memory
(write-through). A hit line stays valid and clean. A miss line is installed
clean only in an allowed way that is invalid or clean, and when every allowed
way holds a dirty line it is not installed, so the next access to it misses.
A write that hits a line that is already dirty changes no count. A share of
zero writes every such write through.

The count that a write is compared with already includes every earlier
decision to make a line dirty, even one whose line has not been written yet,
and the two banks of a slice never both take the last line of a share in the
same cycle. Two writes therefore never pass the cap together, and no
partition's dirty count can exceed its cap.

A miss is compared before its victim is chosen. When the count is at the
share, the miss is written through and placed only in an invalid or clean
way, as above, so it never evicts a dirty line to make room for itself. With a
share of one, for example, a write miss of a partition that already holds its
one dirty line in the slice sends its bytes to memory, and the dirty line
stays where it is.

Background cleaning starts when the owner's dirty count in a slice reaches its
share of PART_HIGH_WM. The slice then writes the partition's dirty lines to
memory, keeping them valid, until the count is below the share again. The
walker of each bank does the cleaning, as it does for maintenance operations.
While it cleans a partition that is at its cap share, and while a maintenance
operation runs, the walker gets an issue slot every four cycles, whatever the
traffic. Freed write-back buffer entries are shared during a walk. Misses and
writes get every second freed entry while they want one, and during a
maintenance operation the walker is guaranteed every second freed entry. After
the walker takes an entry, one free entry is held back for the misses and
writes that may want it, for at most 8 cycles, so the walker may issue in a
later slot. A partition at its
cap whose watermark share is above its cap share is not cleaned. Its writes that would make a line dirty are written through
until its dirty lines leave by eviction or a maintenance operation.

Changing a partition at run time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A new way mask or stash way mask applies to allocations after the write. Lines
already in ways outside the new mask stay valid, hit, are counted for their
owner and are written back normally when they are evicted or cleaned. A new
stash limit applies to the next allocation. A high watermark written at or
below a slice's dirty count of the partition starts cleaning at once. A cap
that a slice's dirty count already exceeds is rejected, as the APB rules say,
so an accepted cap is never below any slice's count.

Stash windows and events
------------------------

There are 32 windows (CQWIN_BASE_LO, CQWIN_BASE_HI and CQWIN_CTRL). Each has
a base, a power-of-two size from 64 B to 1 MiB (SIZE_LOG2 6 to 20), a
partition, an event number and an enable. The base must be aligned to the
size. When windows overlap, the lowest-numbered enabled window wins. Windows
are matched in the requester port on the real address of every line request.

A write whose AxUSER bit 4 is low and whose line lies in an enabled window
pulses ``event_o[EVENT]`` of that window for one cycle once its merged line is
readable. For a write that hits, that is when the line has been written. For a
miss it is when the line has been installed, which for a partial write follows
the fill. For a window whose partition has no ways, the pulse follows the B of
the write to memory. A read whose AR handshake comes after the pulse hits on
the line and returns the written bytes, unless the line was written again or
evicted in between. Pulses of one event in one cycle, from any slices, merge
into one, so a burst of several lines may give fewer pulses than lines. A
tagged write to a window gives no pulse.

If the fill of such a write fails, the event instead follows the B of the
partial-strobe write that takes the written bytes to memory (see Errors).

As an example, hyd_cqwin(5, base = 0x8_4000_0000, size = 4 KiB, part = 3,
event = 5) makes lines 0x8_4000_0000 to 0x8_4000_0FC0 stash lines of partition
3, and every untagged write to them pulses ``event_o[5]``. Firmware zeroes a
completion queue with full-line writes when it creates the queue. That
installs every queue line in the stash ways without a fill, so the drive's
later 16-byte completions hit.

Maintenance and flush
---------------------

Operations
~~~~~~~~~~

MAINT_CMD starts an operation in every slice when it is written with START.
One operation runs at a time. MAINT_STATUS shows BUSY until every slice has
finished, and then DONE. The range scope uses MAINT_BASE_LO, MAINT_BASE_HI,
MAINT_LIMIT_LO and MAINT_LIMIT_HI, which name the first and the last line
included, compared with the real line address.

.. list-table::
   :header-rows: 1

   * - Operation
     - Lines in scope
     - Writes while it runs
   * - CLEAN
     - Dirty lines are written to memory and stay valid and clean.
     - Normal.
   * - CLEAN_INV
     - Dirty lines are written to memory, and every line in scope is
       invalidated.
     - Normal.
   * - FLUSH_ALL
     - Every dirty line is written to memory and stays valid and clean. The
       scope is always all.
     - A write that would make a line dirty is written through.

A line is in the partition scope when its owner is PART, and in the range
scope when its real line address lies from the base to the limit.

An operation covers what was accepted before it started. When an operation
starts, the slices first switch to write-through for FLUSH_ALL, and then
mark the misses in flight (MSHRs) in scope. For CLEAN and FLUSH_ALL every
MSHR that holds written bytes is marked, and when its fill arrives the line
is installed clean and written to memory. For CLEAN_INV every MSHR in scope
is marked, reads included. A fill marked by CLEAN_INV answers its reads and
installs nothing. If its MSHR holds written bytes, the fetched line with
those bytes merged goes to memory with every strobe high. After a failed fill
only the written bytes go, with their strobes (see Errors), and an MSHR
without written bytes writes nothing. The walker's first step waits until
every operation already in the slice pipelines has finished its state
updates.

A slice finishes the operation in three steps. Its walkers cover every set,
then every marked MSHR retires, and then the B returns for every write to
memory that the slice had queued by that moment, whichever request queued it.

These guarantees follow:

- At DONE of CLEAN or CLEAN_INV, memory holds every write to a line in scope
  whose B was received before the START write.
- At DONE of CLEAN_INV, with no request to the scope after the START write,
  no line in scope is valid. CLEAN_INV of scope all on a quiet cache
  therefore leaves it empty, and a bank map write is then accepted.
- A line allocated after the START write may be dirty (CLEAN) or valid
  (CLEAN_INV) when the operation ends.

FLUSH_ALL and flush_done
~~~~~~~~~~~~~~~~~~~~~~~~

FLUSH_ALL ends even while writes continue, because every write that would
make a line dirty is written through while it runs. Once both walkers of a
slice have finished, no line of the slice is dirty, and the slice holds every
new write that would make a line dirty in its request buffers. Reads go on
throughout. The slice reports its flush done when no MSHR holds written
bytes, no write that issued before the hold is left in its pipelines, its
write-back buffer is empty and every write-back has its B. ``flush_done_o`` (and FLUSH_DONE in MAINT_STATUS) rises when every
slice has reported done, and stays high until the next START. The held
writes are released in that cycle and not when their own slice is done, so no
write gets its B between a slice's done and ``flush_done_o``.

When ``flush_done_o`` rises, memory holds every write whose B was received
before that cycle. A write whose B is still in flight may or may not be in
memory. After a software FLUSH_ALL the slices leave write-through, and new
writes make lines dirty again.

During a software FLUSH_ALL, while the walker still has a dirty set to
visit, freed write-back buffer entries are shared as described under Dirty
cap and write-through. The walker gets at least every second entry that
frees, so continuing writes cannot starve it, and misses and writes get the
others while they want them, so fills go on during the flush. On the edge
build, for example, each slice frees one entry every 4 cycles through the
shared memory port, so under continuing misses the walker writes back about
one line every 8 cycles per slice.

Power failure
~~~~~~~~~~~~~

``power_fail_i`` is asynchronous and active high. It passes through a
two-flop synchronizer, and the first cycle it is seen high starts FLUSH_ALL
in every slice by itself. A software operation in progress is replaced, and
the flush covers everything. The input is latched, so it has no further
effect until reset. POWER_FAIL in MAINT_STATUS shows it, and FLUSH_DONE and
``flush_done_o`` rise when the flush ends. BUSY and DONE refer only to
operations started by START. An operation that the power failure replaced
is reported done when the flush ends. While the walker still has a dirty set
to visit, no other operation takes a write-back buffer entry, so writes and
misses that need one wait. After the flush the slices stay in write-through
until reset, and a START write answers PSLVERR.

The system is expected to stop its requests once ``flush_done_o`` rises.
Requests that still arrive are served in write-through, so no line turns
dirty, but a write whose B comes after ``flush_done_o`` reaches memory only
when its write-back ends, which no output shows. A reset then invalidates
every line without writing anything back, and memory keeps what the flush
left.

Errors
------

Data words in the cache are protected by SECDED per 64 bits, tags by parity,
and every buffer that holds line data keeps a poison bit per 64-bit word.
Each error sets its bit in ERR_STATUS and IRQ_STATUS, counts in its
ERR_COUNT register, and is logged in ERR_LOG_INFO and the ERR_LOG_ADDR
registers if the log holds no earlier error.

.. list-table::
   :header-rows: 1

   * - Error
     - What the requester sees
     - What the cache does
   * - single-bit data error
     - Correct data, OKAY.
     - Corrects the data returned. The stored word is left as it is.
   * - double-bit data error or poisoned word
     - SLVERR on every beat of that line's read.
     - Logs it. The word stays poisoned through eviction, write-back and
       refetch, and is written to memory with its WUSER bit set.
   * - tag parity error
     - SLVERR on the read beats or the B of the request that saw it.
     - Invalidates the way and logs the set and way. Dirty data in that way
       is lost, and the line is read from memory next time.
   * - memory SLVERR or DECERR on a fill
     - SLVERR on every read merged into that miss. Writes already had their
       B with OKAY.
     - Installs nothing, writes the written bytes to memory with their
       strobes (the only partial-strobe write), and logs it.
   * - memory SLVERR or DECERR on a write
     - Nothing.
     - Logs it.
   * - poison bit on RUSER of a fill
     - SLVERR on reads of that line.
     - Marks the word poisoned as above.

A write that overwrites a whole poisoned 64-bit word makes it good again. A
write of part of a poisoned word leaves it poisoned.

ERR_COUNT counts events, not bits, words or beats.

.. list-table::
   :header-rows: 1

   * - Register
     - Counts one for each
   * - ERR_COUNT 0 (corrected)
     - Read of a line from the data array that finds a single-bit error and
       no uncorrectable word, however many words it corrects. Reads for a
       request, an eviction, a clean and the merge of a partial write all
       count.
   * - ERR_COUNT 1 (uncorrectable)
     - Read of a line from the data array that finds a double-bit error or
       a poisoned word, however many such words the line holds. A word that
       arrives poisoned on RUSER counts only when a later read of the data
       array finds it.
   * - ERR_COUNT 2 (tag parity)
     - Lookup that finds a tag parity error.
   * - ERR_COUNT 3 (memory read)
     - Failed fill, although both of its beats may carry the error.
   * - ERR_COUNT 4 (memory write)
     - B with SLVERR or DECERR.

For example, a line with one corrected word that is read three times by
requesters counts three in ERR_COUNT 0, and it counts once more if it is
later evicted dirty.

The log takes the kind, slice, set and way of the error in ERR_LOG_INFO (set
and way for data and tag errors only) and the real line address in
ERR_LOG_ADDR_LO and ERR_LOG_ADDR_HI. For a tag parity error the address is
rebuilt from the stored tag, which may be the corrupted one, so only the
slice, set and way are reliable then.

The log keeps the first error in time. Every slice error takes the same
number of cycles from the check that finds it to the log. A memory error
counts from the cycle it reaches the registers, which can be a few cycles
after its response while earlier memory errors queue. When several errors
reach the log in one cycle, a slice goes before a memory port and a lower
slice or port before a higher one. Within a slice the order is the tag check
of bank 0, the data check of bank 0, the tag check of bank 1 and the data
check of bank 1. Every error counts in ERR_COUNT, however many arrive in one
cycle.

ERR_INJECT places errors for tests. A write arms it, and the next data or tag
write in the chosen slice flips one bit (DOUBLE low) or two bits (DOUBLE
high). A data injection corrupts the lowest 64-bit word that holds a byte of
the write, which is word 0 (bytes 0 to 7) when the whole line is written, so a
test arms it and then writes to the chosen slice on an otherwise idle cache.
Parity cannot see two flipped tag bits, so a tag injection uses one bit.

``irq_o`` is high while any bit of IRQ_STATUS is set whose IRQ_ENABLE bit is
set. Besides the errors, IRQ_STATUS records the end of an operation, the rise
of ``flush_done_o`` and the power-fail input.

Where requests meet
-------------------

The slice of a line is the point of serialization for it. A line piece takes
its place in slice order in the cycle that the slice's lookup accepts it,
which means it hits, merges into a miss in flight, or allocates an MSHR. A
write is accepted at that point, and its B can follow. A piece that has to
wait has no place yet and takes one when it is looked up again. A write
waits in its request buffer. A read waits in a read wait queue of its bank
when it finds no MSHR it may take, or finds its line's miss holding four
merged requests already, and while that queue holds a read every read that
needs a new MSHR joins it behind. The queue never fills. Every line piece is performed at its slice as one
atomic step, so a read never returns half of a write's line piece. Lines of
one burst are performed separately. The table gives the outcome wherever
requests meet, and where it says the order is free, the reference model
accepts either order and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Two ports access one line
     - The order is free. The slice performs the line pieces one at a time,
       each seeing all the earlier ones, and two writes leave the bytes of
       whichever it performed last.
   * - One port, two requests to one line
     - Writes are performed in AW order. Reads with the same ARID are
       performed in AR order, because the port parks the younger one.
       Reads with different ARIDs, and the two pieces of one line in a WRAP
       burst, are in a free order. A read and a write are in a free order
       unless the write's B came before the read's AR handshake.
   * - One port, a read and an older write of the same line
     - A read never passes a write of its own port to the same line that
       reached the slice before it, and then returns the line with the
       write's piece in it. The port may send the read first, though,
       because a write leaves the port only once its W beats are in and the
       slice has a write entry free for it, and the read may then return
       the line without the write. Either way the read returns all of the
       write's piece or none of it.
   * - One port, a read and older writes of other lines
     - The read may be performed first. Writes that wait in the slice never
       hold up a read of another line.
   * - Ready line pieces of different ARIDs at one port's R channel
     - They are sent at piece boundaries in the order that Reads describes.
   * - A read and a write of one line from different ports
     - The order is free. The read sees the write if the write's B was
       received before the read's AR handshake, and does not see it if the
       read's last beat was received before the write's AW handshake.
   * - A write and a miss in flight that holds reads of the line
     - The write waits until the miss has answered its reads, so they return
       the line without it. The write is then performed. Younger requests of
       the same port to that line wait behind it, and other requests pass.
   * - A read and a miss in flight that holds writes of the line
     - The read merges and returns the fetched line with the written bytes.
   * - A full-line write and a miss in flight that holds only writes of the
       line
     - The write merges. A fill read that the miss has requested (because a
       partial write allocated it) is still issued, even if it has not left
       yet, and the miss completes only when its beats arrive. The written
       bytes then replace the fetched ones.
   * - A miss and a write of the same line on its way to memory
     - The miss returns the latest data. It copies the line from the
       write-back buffer or reads memory after the write's B, as the memory
       port rules say.
   * - More misses than MSHRs
     - Extra writes wait in their request buffers and extra reads in their
       bank's wait queue. Hits, and requests that merge into a miss with
       room, pass them. A freed MSHR goes to exactly one waiter, the oldest
       among both banks' queue heads and the writes waiting for any MSHR.
       While a read waits, a newer read of its bank that needs a new MSHR
       waits behind it, and so does a newer read of the other bank while
       fewer than eight of the slice's MSHRs are free and not promised to a
       waiter. Reads of one port and bank that need a new MSHR take one in
       the order they reach the slice, and reads of different ports take
       turns at issue. A new write may take any free MSHR that is not
       promised to a waiter.
   * - A read and a full miss in flight on its line
     - The read waits in the queue until that miss has answered its reads,
       and then usually hits. Reads to other lines behind it in the queue
       pass it when MSHRs are free.
   * - A waiter with a freed MSHR and a new request for its line
     - If the line was allocated in the meantime the waiter merges or hits
       instead, and the MSHR goes to the next oldest waiter. The waiter's
       place in slice order is where its lookup is accepted.
   * - A maintenance operation and traffic
     - Traffic continues. The operation covers what was accepted before its
       START and may or may not cover what comes after.
   * - A START while an operation is busy
     - PSLVERR. The running operation is not affected.
   * - FLUSH_ALL and continuing writes
     - The writes are written through and the flush ends. After a slice's
       walkers finish, every write to that slice waits until ``flush_done_o``
       rises.
   * - Power failure during a software operation
     - The operation is replaced by the power-fail flush, which covers
       everything.
   * - A bank map write and traffic
     - AWREADY and ARREADY stay low until the write completes. Requests
       accepted before it use the old map, and later ones the new map.
   * - A cap change and resident dirty lines
     - A cap below a slice's dirty count is rejected with PSLVERR. An
       accepted cap applies to the next write that would dirty a line.
   * - A way mask change and resident lines
     - Lines in excluded ways stay valid, are counted and are written back
       normally. New allocations use the new mask.
   * - A window change and traffic
     - Requests that the port has already matched keep the old window.
       Resident lines keep their owner and stash flag.
   * - A window write and a polling read of its line
     - The order is free until the write's B or its event pulse. A read
       whose AR handshake follows either returns the written bytes.
   * - An error injection and traffic
     - The next data or tag write of the slice is corrupted, whichever
       request it belongs to.

Reset and initialization
------------------------

The block has one clock and one reset, so the whole block is one reset
domain, and a reset of any part of it is a reset of the block. ``rst_ni`` may
be asserted at any time, asynchronously. Its release is synchronized inside
the block by two flops. A reset discards everything the block holds. Lines
are invalidated without being written back, dirty data is lost, counters and
logs clear, and every register returns to its reset value. The block then
behaves as after power-up.

Transfers outstanding on any port when reset is asserted are abandoned. The
block gives no response to a requester port's outstanding requests and
expects no response to the memory requests it issued before the reset. The
system must therefore reset its AXI masters on the requester ports, and its
memory slaves, together with the block. While ``rst_ni`` is low every VALID and
READY output is low, ``event_o``, ``flush_done_o`` and ``irq_o`` are low, and
PREADY is low.

After reset each slice invalidates all of its sets, which takes about 520
cycles. No requester port accepts a transfer while the logic behind it is in
reset or initializing. AWREADY, ARREADY and WREADY stay low until
initialization ends, which is within 1,024 cycles of the release of
``rst_ni``. The APB port works throughout.

In the first cycle that AWREADY or ARREADY is high, a request is accepted
normally. It sees every way invalid, so a read misses and fills from memory,
and the reset register values apply: the bank map is disabled, every request
without a window or tag belongs to partition 0, partition 0 may use every way
with no dirty cap and no stash lines, the other partitions are uncached, and
every window is disabled.

Performance
-----------

The targets below are measured at the top level on the clock of the block.
A cycle count from event A to event B is the number of rising edges after the
edge that samples A up to and including the edge that samples B.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Target
     - Bound
     - How it is measured
   * - Read hit on an idle slice
     - exactly 10 cycles
     - From the AR handshake to the first R beat (RVALID with RREADY held
       high) of a 64-byte read whose line is in the cache, with no other
       traffic.
   * - Hit wait under 80% random load
     - at most 40 cycles
     - From the AR handshake to the first R beat of a read burst whose first
       line hits, counted only for reads whose ARID has no older read
       outstanding on that port, RREADY held high. A parked read always has
       one, so it is outside the bound.
   * - Window write acknowledge
     - at most 12 cycles
     - From the WLAST handshake to BVALID of a one-line write to a window,
       with no other traffic, BREADY held high and an MSHR free.
   * - Completion-queue read hits
     - at least 99.5%
     - CNT_READ_HIT over CNT_READ_HIT plus CNT_READ_MISS of the queues'
       partition across 50,000 completions, with 24 queues of 256 entries
       active and 60% background load.
   * - FLUSH_ALL, array build
     - at most 4,400 cycles
     - From the APB handshake of the START write to the last B on any
       memory port, with 2,048 dirty lines in every slice and a memory that
       never stalls and returns the first R beat 60 cycles after AR and B
       60 cycles after the last W beat.

At a load of L, each requester port offers L/2 lines per cycle of reads and
L/2 lines per cycle of writes, and the load is paced. A port offers its next
read of n lines once 2n/L cycles have passed since it offered its previous
read, and writes alike, with n, the address and the ID drawn at random. At
80% load a port therefore offers a read of n lines 2.5 n cycles after the
previous one, so a burst of lines never arrives faster than the channel's
80%. The offer time is when the burst is presented, and the wait for
AWREADY or ARREADY does not move the next offer. A read counts as a hit when
no fill read of its line is outstanding at its AR handshake and none is issued
before its first R beat. A read is not counted while a write of its line is in
flight, that is, when the write's AW handshake comes before the read's first R
beat and its B after the read's AR handshake.

For the completion-queue target, each of the 24 queues is a 4 KiB window of
one partition in a page color of its own, with two stash ways and a stash
limit of at least 1,536 lines. Firmware zeroes each queue with full-line
writes when it enables the window. A drive port writes 16-byte untagged
completions round robin over the queues, and after each event the polling
port reads the completion. The other ports offer the 60% background load
from other partitions.
