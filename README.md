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
  other IDs pass at line boundaries.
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
`MEASURE` lines). The test, mutant and synthesis figures were taken on the RTL of
the commit that added this table, and the coverage figures on the tree that
added the test plan's cover points.

| figure | target | measured | test and target |
|---|---|---|---|
| first R beat of a read hit on an idle slice, after the AR handshake | 10 cycles | 10 cycles on every port, slice and bank | `idle_hit_latency`, `make test` |
| worst hit wait under 80% random load, mixed phase | at most 40 cycles | 78 cycles (7,431 hits) | `load_80`, `make test` |
| worst hit wait under 80% load, miss-heavy phase (150-cycle memory, all MSHRs busy) | at most 40 cycles | 204 cycles | `load_80`, `make test` |
| busiest bank's issue utilization under 80% load | | 0.46 | `load_80`, `make test` |
| B of a stash-window write after WLAST, no other traffic | at most 12 cycles | 6 cycles | `window_ack_latency`, `make test` |
| completion-queue reads that hit, 24 queues of 256 entries, 60% background load | at least 99.5% of 50,000 | 100% of 50,000 | `cq_hit_rate`, `make cq-hit-rate` |
| FLUSH_ALL to last B, 2,048 dirty lines per slice, 60-cycle memory | at most 4,400 cycles | 4,169 spread over all sets, 4,169 packed into eight colors | `flush_target`, `dr14_flush_packed`, `make test` |
| power-fail flush under continuing write misses | ends | 4,382 cycles | `sr2_power_fail_under_writes`, `make test` |
| array build at 400 MHz, slow corner, synthesis estimate of the layout | 2.5 ns met | misses by 31 ps, 1,504,994 cells, 314,942 flops | `make synth` |
| edge build, same | 2.5 ns met | misses by 66 ps, 714,426 cells, 143,298 flops | `make synth` |
| RTL line and branch points hit, top-level tests of both builds (Verilator) | 90% | 97.7% of line points, 98.1% of branches | `make coverage` |
| test plan cover points met | every one | 46 of 53, 7 listed below | `make coverage` |
| mutants killed | every row killed or proved equivalent | 23 killed, 1 proved equivalent, 1 waived, 5 listed below | `make mutants` |

Verilator places a line point on each block of procedural code, so the coverage
figure counts 1,417 blocks and 2,286 branch arms. With the unit testbenches
added it is 97.7% of lines and 97.9% of branches. `make coverage` took 16
minutes with `JOBS=2` on a shared 8-core machine, most of it in the two
testbench builds. The synthesis figures are the tool's
estimate after buffering. Its timing before any repair, with ideal clocks, shows a
worst slack of -1.46 ns on the array build.

## Known issues

A release needs each of these closed.

- Hits wait longer than 40 cycles under 80% load (`load_80`, known in the test list).
  The response return serves slices and a slice serves its queues by round robin
  rather than by age, and in the miss-heavy phase a port's four request-buffer
  entries in a bank can all hold misses that wait for an MSHR, so that port's hits
  to the bank wait too. Age order in the return path, tried on a copy of an
  earlier tree, brought the mixed phase to 56 cycles. The miss-heavy case needs a retry protocol
  between ports and slices, which changes the architecture and needs a design
  review first.
- With dirty caps of 0, 1 and 3 under traffic, hits wait up to 154 cycles
  (`dr06_small_caps`, known in the test list), for the same reasons.
- Both builds miss 400 MHz by 31 ps (array) and 66 ps (edge) in the synthesis
  estimate. The latest paths now run from the partition settings and the tag RAM
  into S2 of the other bank.
- `make coverage` fails on seven of the test plan's cover points. No test keeps 64
  writes waiting for B on one memory port (`tracker_full`), holds a partition at
  its cap above its high watermark with no maintenance running (`cap_clean`), or
  asserts reset during initialization or on an idle cache (`reset_state`). The
  four wait-queue points wait for the issue stage's read wait queue.
- `hr2_mshr_reservation` fails on the edge build under Verilator in `make coverage`:
  the read behind busy MSHRs returns its first beat 2,913 cycles after AR, against
  a bound of 2,720.
- Mutants m06 and m11 survive and need tests: a bank map write while a read miss of
  an empty cache is in flight, and a miss to a line whose partial write-back entry
  waits unsent in the slice. The equivalence proofs of m19, m22 and m23 (loop bounds
  one past the array) did not finish. m18 is waived with its reason in the table.
- The request buffers (about 10 kbit per bank), the response queues and the MSHRs'
  byte masks and poison bits are flops, not RAMs behind the wrapper.
- The read hit and miss counters can lose counts when both banks of a slice report
  the same partition for four cycles in a row, and a slice can drop an error event
  while the previous one of the same source still waits.
- Ordering in the reorder buffer and MSHR and write-back buffer ownership are
  checked by simulation only, not proved.
- Not run: place and route (`make pnr` does not exist yet), equivalence of a routed
  netlist, and a gate-level test. Top-level tests run under the team's simulator;
  Verilator runs them only in `make coverage`.
