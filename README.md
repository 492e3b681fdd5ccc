# Hydroid last-level cache

Hydroid is a 4 MiB write-back last-level cache IP in SystemVerilog for a storage
controller SoC. It sits between four 256-bit AXI4 requester ports and four 256-bit
AXI4 memory ports, is programmed over APB, and runs on one 400 MHz clock. The set
index is hashed with the DRAM bank bits below the page offset only, so the page
colors that firmware hands out keep their meaning. Sixteen partitions get way masks
and a hard cap on dirty lines, and 32 stash windows place completion queues in
reserved ways and pulse an event output when a completion can be read.

```
  requester ports (AXI4, 256 bit)                        APB
 [port 0] [port 1] [port 2] [port 3]                 [registers] -> irq, flush_done
  hash, burst split, windows, reorder buffer, B          |
       \      |        |      /                          | configuration, counters
   request crossbar  /  response return                  |
       /      |        |      \                          |
 [slice 0] [slice 1] [slice 2] [slice 3]  two banks each: issue, tags, data,
     |         |        |        |        MSHRs, write-back buffer, walker -> event_o
 [mem 0]   [mem 1]  [mem 2]  [mem 3]      memory ports (AXI4, 256 bit)
```

## Features

- Four slices of 1 MiB, 16 ways, 64-byte lines, two banks per slice, SRRIP replacement.
- Bank-hashed set index that folds up to four DRAM bank bits into the slice and the
  set bits below 4 KiB and keeps the page color (a bijection, proved by SymbiYosys).
- Requester ports with INCR, WRAP and FIXED bursts, narrow transfers and strobes, a
  64-entry reorder buffer per port that keeps same-ID order across slices and lets
  other IDs pass at line boundaries, ARREADY held low while every free reorder
  entry is claimed by an accepted AR, and a younger same-ID read of one line parked
  until the older one's data has arrived.
- Separate read and write request entries per port in every bank, a read wait queue
  per bank that takes every read waiting for an MSHR, freed MSHRs reserved for the
  oldest waiter (one reserved lookup every second cycle per bank, and a queue head
  may take a spare MSHR), and oldest-first service at issue, in the response return
  and on R.
- 32 MSHRs per slice with secondary-miss merge, full-line writes allocated without a
  fill, partial writes merged in the MSHR, a 16-entry write-back buffer that misses
  can copy from, and a memory port that holds a fill read behind the B of a write of
  the same line.
- 16 partitions with way masks, stash ways, a dirty cap enforced per slice with
  write-through at the cap, a high watermark that starts background cleaning, and
  per-partition valid, dirty, stash, hit and miss counters.
- Maintenance by partition, address range or all (CLEAN, CLEAN_INV, FLUSH_ALL),
  flush_done, and a power-fail input that flushes and then keeps write-through.
- 32 completion-queue stash windows with 32 event outputs.
- SECDED per 64-bit word, poison bits through every line buffer and on the memory
  ports' WUSER and RUSER, tag parity, error log, counters, injection and interrupt.
- Two builds from one RTL: `array` (4 slices, 4 requester ports, 4 memory ports) and
  `edge` (2 slices, 3 requester ports, one memory port shared by both slices).

## Repository

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file; `hyd_array.f`, `hyd_edge.f` and `hyd_reduced.f` are the file lists |
| `sw/hyd_regs.h` | register header, generated with the SV register package from `rtl/regs/hyd_regs.csv` by `rtl/regs/gen_regs.py` |
| `dv/` | top-level testbench (`tb`), tests and test list (`tests`), unit testbenches (`unit`), mutant table and scripts (`mutants`) |
| `doc/` | interface specification, architecture, design review, test plan, register map |
| `model/` | Murphi models of the message protocol and of one bank's pipeline |
| `formal/` | SymbiYosys proofs |
| `syn/` | timing constraints, the layout configuration and the layout report check |
| `dv/gate/` | the netlist wrapper and the reset-from-X testbench of the gate-level checks |
| `tools/` | everything specific to the team's simulator, synthesis, router and equivalence checker (see `tools/README.rst`) |

## Build and test

The flow needs Verilator, slang, Yosys with SymbiYosys, rumur for the models, and
the team's tools named in `tools/README.rst`. Every target runs from the repository
root and writes to `build/`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both build tops, waivers in `lint/` |
| `make test BUILD=array` | unit testbenches and the top-level tests of `dv/tests/testlist.txt` for the array build |
| `make test BUILD=edge SEED=11` | the top-level tests on the edge build with seed 11 |
| `make elab` | synthesis design rules: no latch, loop, undriven or multiply driven net |
| `make formal` | the proofs of `formal/` and their assertions in simulation |
| `make coverage` | Verilator line and branch coverage of the top-level tests of both builds, with the unit testbenches beside it, and the test plan's cover points |
| `make mutants` | the mutant rows of the units listed in `dv/mutants/enabled.txt` |
| `make model` | the two Murphi models (outside CI) |
| `make synth` | full-size synthesis of both builds at the slow corner, with a table of cells, flops and slack per unit (`units.txt`) |
| `make pnr` | layout of the reduced configuration unit by unit, and the check of the flow's reports (outside CI) |
| `make gate` | the reduced top's synthesized netlist: one top-level test, reset from X, equivalence with the RTL (outside CI); `make gate-units` proves the layout's netlists unit by unit |

`.ci/run` runs lint, test (both builds), elab, formal, coverage and the enabled
mutants, and ends with a line `N passed, N failed`. The unit testbenches run
from `dv/unit/run.sh`, which takes its runs from `dv/unit/runs.txt`.

## Measured results

Each figure comes from the make target in the last column (for tests, the test's
`MEASURE` lines), on the RTL of the commit that last changed this table unless
the row says otherwise.

| figure | target | measured | test and target |
|---|---|---|---|
| first R beat of a read hit on an idle slice, after the AR handshake | 10 cycles | 10 cycles on every port, slice and bank | `idle_hit_latency`, `make test` |
| worst hit wait under 80% random load, mixed phase | at most 40 cycles | 56 cycles array, 57 edge | `load_80`, `make test` |
| worst hit wait under 80% load, miss-heavy phase (150-cycle memory, all MSHRs busy) | at most 40 cycles | 93 cycles array, 98 edge | `load_80`, `make test` |
| the same two worst hits counted from ARVALID instead of the handshake | | 56 and 113 cycles array, 57 and 98 edge | `load_80`, `make test` |
| busiest bank's issue utilization under 80% load, mixed and miss-heavy phase | | 0.46 and 0.63 array, 0.67 and 0.60 edge | `load_80`, `make test` |
| B of a stash-window write after WLAST, no other traffic | at most 12 cycles | 6 cycles | `window_ack_latency`, `make test` |
| completion-queue reads that hit, 24 queues of 256 entries, 60% background load | at least 99.5% of 50,000 | 100% of 50,000 | `cq_hit_rate`, `make cq-hit-rate` |
| FLUSH_ALL to last B, 2,048 dirty lines per slice, 60-cycle memory | at most 4,400 cycles | 4,169 spread over all sets, 4,169 packed into eight colors | `flush_target`, `dr14_flush_packed`, `make test` |
| power-fail flush under continuing write misses | ends | 4,392 cycles | `sr2_power_fail_under_writes`, `make test` |
| read waiting for an MSHR behind every other waiter, 300-cycle memory | at most 3,400 cycles array, 2,720 edge | 3,216 array, 2,507 edge | `hr2_mshr_reservation`, `make test` |
| array build at 400 MHz, slow corner, synthesis estimate of the layout | 2.5 ns met | misses by 25 ps, 1,905,790 cells, 388,503 flops | `make synth` |
| edge build, same | 2.5 ns met | met with 82 ps to spare, 914,322 cells, 184,618 flops | `make synth` |
| RTL line and branch points hit, top-level tests of both builds (Verilator) | 90% | 98.9% of 1,613 line points, 98.4% of 2,562 branches | `make coverage` |
| test plan cover points met | every one | 61 of 61 | `make coverage` |
| mutants killed | every row killed or proved equivalent | 25 killed, 4 proved equivalent, 1 waived | `make mutants` |

The synthesis figures are the tool's estimate after buffering. `make synth` also
writes `units.txt` for each build, with the cells (from a second run that keeps
every module apart), flops, macros and worst slack of every unit. That slack is
by ideal clocks before the tool's repair, so it is far below the estimate above
and only ranks the units. The array build's units, from `make synth`:

| unit (instances) | cells | flops | macros | worst slack before repair |
|---|---|---|---|---|
| requester port (4) | 294,957 | 67,123 | 16 | -582 ps |
| request crossbar (1) | 9,114 | 3,504 | 0 | 508 ps |
| response return (1) | 6,531 | 1,320 | 0 | -156 ps |
| slice bank (8) | 623,171 | 129,931 | 896 | -1,411 ps |
| slice MSHR file (4) | 227,776 | 39,020 | 144 | -883 ps |
| slice response queues (4) | 291,924 | 87,120 | 0 | -175 ps |
| slice write-back buffer (4) | 32,548 | 8,211 | 104 | -453 ps |
| rest of the slices (4) | 245,453 | 21,894 | 0 | -652 ps |
| memory port (4) | 100,450 | 25,075 | 0 | 250 ps |
| registers (1) | 22,597 | 5,300 | 0 | 51 ps |
| top (1) | 28,517 | 5 | 0 | 838 ps |
| all | 1,883,038 | 388,503 | 1,160 | -1,411 ps |

With the unit testbenches added, coverage is 98.7% of lines and 98.4% of
branches. `.ci/run` in a clean clone took 46 minutes and passed lint, test (212
array and 103 edge runs, known ones included), elab, formal (18) and mutants (30).
Its coverage step failed on 18 names that it read from the test plan's release
audit table as cover points. That parsing was fixed, and `make coverage` alone
then passed in a clean clone (318 passed, 61 of 61 cover points met). `make
synth` took about 30 minutes for the array build and 15 for the edge build.

## Layout and gate level

The reduced configuration (`HydReducedCfg`: the array geometry with 64 sets, 4
ways, 8 MSHRs, 4 write-back entries and 16 reorder entries) still synthesizes to
about 1.8 million cells, because the request buffers, response queues and
reorder entries keep their width at any set count. `make pnr` therefore lays it
out unit by unit, each unit as its own top (`HYD_UNIT` in `syn/config.mk`) with
the one `syn/hyd.sdc` at 400 MHz, and `syn/check_layout.py` fails on a missing
report, an unrouted net, a router DRC violation or negative slack at the slow
(WC) or fast (BC) corner. The figures below were measured by `make pnr` on the
RTL from before the latest changes to the slice (bank boundary, reservations),
the port (ARREADY), the crossbar (per-slice copies) and the register block (APB
start). Only the memory port and the response return are unchanged since.

| unit | cells after layout | router DRC | WC setup | WC hold | BC setup | BC hold | run time |
|---|---|---|---|---|---|---|---|
| port | 56,693 | 0 | +75 ps | +73 ps | +414 ps | +30 ps | 15 min |
| xbar | 48,828 | 0 | +837 ps | +25 ps | +1,182 ps | +18 ps | 6 min |
| rsp (response return) | 22,154 | 0 | +39 ps | +43 ps | +274 ps | +30 ps | 5 min |
| slice | 632,984 | 0 | **-637 ps** | +22 ps | +442 ps | +21 ps | 53 min |
| mem | 21,328 | 0 | +424 ps | +38 ps | +463 ps | +25 ps | 6 min |
| regs | 44,657 | 0 | +604 ps | +71 ps | +1,063 ps | +32 ps | 10 min |

Every net of every unit is routed. `make pnr` fails, because the slice misses
the slow corner.

`make gate` takes the reduced top's synthesized netlist (same RTL as the layout
above). `idle_hit_latency` passes on it (4,649 cycles, the same MEASURE lines as
in RTL simulation), and started from X it leaves reset with all 76 control
outputs known in each of the 2,000 cycles checked. The equivalence checker
proved the synthesized netlists of all six units equal to their RTL, and the
routed netlists of five (all but the slice). The proof of the whole reduced top
gave no answer: it was killed for memory after about ten minutes at over 10 GB.

## Known issues

There is no release yet. Each of these is open.

- Hits wait longer than 40 cycles under 80% load (`load_80`, known in the test
  list): 56 cycles in the mixed phase and 93 in the miss-heavy phase on the array
  build (57 and 98 on edge), or 56 and 113 counted from ARVALID. In the mixed
  phase hits queue in the slice response queue and on R behind older lines,
  because every stage serves the oldest first. In the miss-heavy phase they wait
  at issue behind fill passes and the reserved lookups of queued reads. The
  pipelined MSHR reservations that made `hr2_mshr_reservation` and
  `hr7_head_rotation` pass raised the miss-heavy figure, and holding ARREADY low
  behind a full reorder buffer lowered it again. Starting reorder entries in
  ready order was reviewed and not built, because the slice queues and the return
  path would need the same order. `doc/architecture.rst` (Budgets, Load) and
  `doc/design_review.rst` (Closure changes) give the details.
- A FIXED burst of 256 beats is one line piece and holds R for 256 cycles, and
  with dirty caps of 0, 1 and 3 hits wait up to 705 cycles (`dr06_small_caps`,
  known), because its unpaced narrow bursts keep R about 97% busy. R interleaves
  other IDs only at line-piece boundaries, and the load test paces by lines, not
  beats.
- The reservation loop still has two order faults found by review (CR-12 and
  CR-14 in `doc/design_review.rst`): an in-flight queue head's slot carries the
  old head's stamp, and a write miss in S1 can take an MSHR freed in that cycle
  ahead of a waiting read. Both only delay a waiter within the tested bounds.
- The array build misses 400 MHz by 25 ps in the synthesis estimate (`make
  synth`), on the path from a partition's stash count through the stash grant
  into a bank's S2 line-state register (251 ps before this round, 141 ps after
  the reservation change and before the last issue-stage change). Two paths
  still cross between the banks of a slice in one cycle, the split of the last
  free MSHR and the partition counters' grants for the last line of a dirty cap,
  because registering them either refused merges (miss-heavy hit wait 122 on
  edge) or changes the cap rule.
- Layout: the slice misses 400 MHz at the slow corner by 637 ps (the request
  arriving at issue into S1's MSHR match and read-part registers, the maintenance
  state into the same registers, and the response queue's read pointer into the
  read beat output), and its layout takes 53 minutes. The reset and power-fail
  synchronizers of the top are not laid out, and reset release is not timed.
  The layout and the gate-level checks were run on the RTL from before this
  round's slice, port, crossbar and register changes.
- Equivalence of the whole reduced top is undecided (killed for memory), the
  routed slice netlist is not proved, and no gate-level run used the current
  RTL. Several
  RTL lines read past the end of an array (synthesis warns of them), so those
  proofs treat the RTL's X there as any value.
- The request buffer's write store is declared as one array of 9,216 bits per
  bank (2,304 per port), above the 4,096-bit rule for flops, and kept as flops
  because every port can write an entry in the same cycle.
- The reorder buffer and MSHR proofs are bounded (9 and 11 cycles), and the MSHR
  proof holds the reservation input at zero.
- The crossbar has no mutant row, because no draw has picked one of its lines.
- The model runs leave parts out (see `model/README.rst`): no run has the wait queue
  together with maintenance or fill errors.
