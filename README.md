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
  other IDs pass at line boundaries, and a younger same-ID read of one line parked
  until the older one's data has arrived.
- Separate read and write request entries per port in every bank, a read wait queue
  per bank that takes every read waiting for an MSHR, freed MSHRs reserved for the
  oldest waiter, and oldest-first service at issue, in the response return and on R.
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
| `syn/` | timing constraints and the layout configuration |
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
| `make synth` | full-size synthesis of both builds at the slow corner |

`.ci/run` runs lint, test (both builds), elab, formal, coverage and the enabled
mutants, and ends with a line `N passed, N failed`. The unit testbenches run
from `dv/unit/run.sh`, which takes its runs from `dv/unit/runs.txt`.

## Measured results

Each figure comes from the make target in the last column (for tests, the test's
`MEASURE` lines), on the RTL of the commit that last changed this table.

| figure | target | measured | test and target |
|---|---|---|---|
| first R beat of a read hit on an idle slice, after the AR handshake | 10 cycles | 10 cycles on every port, slice and bank | `idle_hit_latency`, `make test` |
| worst hit wait under 80% random load, mixed phase | at most 40 cycles | 56 cycles array, 57 edge | `load_80`, `make test` |
| worst hit wait under 80% load, miss-heavy phase (150-cycle memory, all MSHRs busy) | at most 40 cycles | 97 cycles array, 91 edge | `load_80`, `make test` |
| busiest bank's issue utilization under 80% load, mixed and miss-heavy phase | | 0.46 and 0.61 array, 0.67 and 0.61 edge | `load_80`, `make test` |
| B of a stash-window write after WLAST, no other traffic | at most 12 cycles | 6 cycles | `window_ack_latency`, `make test` |
| completion-queue reads that hit, 24 queues of 256 entries, 60% background load | at least 99.5% of 50,000 | 100% of 50,000 | `cq_hit_rate`, `make cq-hit-rate` |
| FLUSH_ALL to last B, 2,048 dirty lines per slice, 60-cycle memory | at most 4,400 cycles | 4,169 spread over all sets, 4,169 packed into eight colors | `flush_target`, `dr14_flush_packed`, `make test` |
| power-fail flush under continuing write misses | ends | 4,390 cycles | `sr2_power_fail_under_writes`, `make test` |
| array build at 400 MHz, slow corner, synthesis estimate of the layout | 2.5 ns met | misses by 251 ps, 1,918,702 cells, 383,036 flops | `make synth` |
| edge build, same | 2.5 ns met | met with 18 ps to spare, 905,213 cells, 182,801 flops | `make synth` |
| RTL line and branch points hit, top-level tests of both builds (Verilator) | 90% | 98.1% of 1,575 line points, 98.3% of 2,516 branches | `make coverage` |
| test plan cover points met | every one | 60 of 61, 1 listed below | `make coverage` |
| mutants killed | every row killed or proved equivalent | 24 killed, 4 proved equivalent, 1 waived, 1 listed below | `make mutants` |

With the unit testbenches added, coverage is 98.2% of lines and 98.3% of
branches. `make coverage` took under 10 minutes with `JOBS=8` in a clean clone,
most of it in the two testbench builds, and `.ci/run` took about 45 minutes in
all. The synthesis figures are the tool's estimate after buffering.

## Known issues

A release needs each of these closed.

- Hits wait longer than 40 cycles under 80% load (`load_80`, known in the test
  list), 56 cycles in the mixed phase and 97 in the miss-heavy phase on the array
  build. In the mixed phase the ten worst hits spend 8 to 25 cycles in the slice
  response queue and 13 to 25 on R behind older lines, because oldest-first service
  puts every older line ahead of a new hit, same-ID reads released by a returning
  miss among them. In the miss-heavy phase they wait 41 to 75 cycles in the port
  (the reorder buffer is full while an accepted AR waits for entries) or 32 to 63
  at issue behind fill passes, which hold lookups off for two cycles each. On copies
  of the design, starting reorder-buffer entries in ready order gave 46 cycles in
  the mixed phase, and gating ARREADY on reorder-buffer room, as the plan states,
  gave 79 in the miss-heavy phase. Both change the plan and need its review
  first; `doc/architecture.rst` (Budgets, Load) gives the details.
- The port accepts an AR into its two-entry queue while the reorder buffer is full,
  where the plan says ARREADY falls. The wait then counts against the hit.
- A freed MSHR is not always reserved for the oldest waiter. A bank holds one
  reservation at a time and each takes about five cycles, so fills can free MSHRs
  faster than waiters take them, and younger writes take those MSHRs from the pool
  (`hr2_mshr_reservation`, 3,418 cycles against its bound of 3,400 on array and
  2,793 against 2,720 on edge). For the same reason reads queued behind a full MSHR
  take free MSHRs one per five cycles rather than at once (`hr7_head_rotation`,
  452 cycles against 450). A queue head that waits for any MSHR issues only with a
  reserved one, not with an unreserved free MSHR as the specification allows, and
  no test reaches the cover point `head_takes_unreserved`.
- With dirty caps of 0, 1 and 3, hits wait up to 705 cycles (`dr06_small_caps`,
  known in the test list). Its unpaced narrow bursts keep R about 97% busy, beyond
  the paced 80% load of the bound, so the test does not yet measure the bound at
  that load.
- The array build misses 400 MHz by 251 ps in the synthesis estimate (31 ps before
  the hit path was rebuilt), while the edge build meets it with 18 ps to spare. The
  latest paths run through a bank's issue choice into S1's MSHR match, from the
  maintenance state (array) or the crossbar's request register (edge), and the
  worst path before repair runs from bank 1's issue stage into bank 0's tag RAM,
  across the bank boundary.
- The request buffers, the response queues and the MSHRs' byte masks and poison
  bits are flops, not RAMs behind the wrapper.
- The reorder buffer and MSHR proofs are bounded (9 and 11 cycles), and the MSHR
  proof holds the reservation input at zero.
- Mutant m10 (the round-robin arbiter falling back to fixed priority) survives and
  is listed: since the hit path was rebuilt the arbiter serves only the memory port
  and the MSHR file, and no test checks their grant order. The crossbar has no
  mutant row, because no draw has picked one of its lines.
- The model runs leave parts out (see `model/README.rst`): no run has the wait queue
  together with maintenance or fill errors.
- Not run: place and route (`make pnr` does not exist yet), equivalence of a routed
  netlist, and a gate-level test. Top-level tests run under the team's simulator;
  Verilator runs them only in `make coverage`.
