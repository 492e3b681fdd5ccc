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
  per bank that takes every read waiting for an MSHR, and freed MSHRs reserved for
  the oldest waiter. Service is round robin at every stage: at issue (fill passes
  first, then each port's reads and the wait queue's head in turn, with writes
  filling in and joining the turns once pressed, a turn kept through array
  reservations while others fill in, and a bank yielding at most once between
  two fill passes), in the slice's response queues, in the response return,
  which carries a whole line per cycle to each port, and on R, where same-ID
  chains are served at line-piece boundaries in the order they became ready,
  chains that have not sent a piece yet first. Reads go ahead of writes on each
  port's request link and at issue. Fill passes of MSHRs with merged reads are
  offered first.
- Each bank's tag RAM and data array split into two sub-banks, with array
  reservations fixed at issue and kept per sub-bank.
- 32 MSHRs per slice with secondary-miss merge, full-line writes allocated without a
  fill, partial writes merged in the MSHR, a 16-entry write-back buffer that misses
  can copy from, and a memory port that parks a fill read on the youngest write of
  its line until that write's B, however many fills wait.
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
| `make elab` | synthesis design rules on both builds and the reduced top: no latch, loop, undriven or multiply driven net, and no read past the end of an array |
| `make formal` | the proofs of `formal/` and their assertions in simulation |
| `make coverage` | Verilator line and branch coverage of the top-level tests of both builds, with the unit testbenches beside it, and the test plan's cover points |
| `make mutants` | the mutant rows of the units listed in `dv/mutants/enabled.txt` |
| `make model` | the two Murphi models (outside CI) |
| `make synth` | full-size synthesis of both builds at the slow corner, with a table of cells, flops and slack per unit (`units.txt`) |
| `make pnr` | layout of the reduced configuration unit by unit, and the check of the flow's reports (outside CI) |
| `make gate` | the reduced top's synthesized netlist: one top-level test, reset from X, equivalence with the RTL (outside CI); `make gate-test` and `make gate-xreset` run the first two alone, and `make gate-units` proves the layout's netlists unit by unit |

`.ci/run` runs lint, test (both builds), elab, formal, coverage and the enabled
mutants, and ends with a line `N passed, N failed`. The unit testbenches run
from `dv/unit/run.sh`, which takes its runs from `dv/unit/runs.txt`.

## Release

There is no release. `make pnr` passes for every unit at both corners on the
current RTL (see Layout and gate level), and every feature of the specification
is built and tested at the top level (two rules only in part, listed under known
issues), with no test showing data corruption or a hang. The array build misses
400 MHz by 90 ps in the synthesis estimate, hits that merge into an MSHR wait
past the 40-cycle bound in `rw3_hit_behind_full_merge` and
`dr06_small_caps_paced`, and the hit budget of the architecture does not add up
to the bound by its stages (known issues).

## Measured results

Each figure comes from the make target in the last column (for tests, the test's
`MEASURE` lines). Test and coverage figures come from `.ci/run` in a clean
clone of c6b58fa, whose RTL is the current commit's, and the figures over
several seeds from the make targets named, run on the same RTL. Rows marked with another commit were measured on older RTL and not again.

| figure | target | measured | test and target |
|---|---|---|---|
| first R beat of a read hit on an idle slice, after the AR handshake | 10 cycles | 10 cycles on every port, slice and bank | `idle_hit_latency`, `make test` |
| worst hit wait under 80% random load, mixed phase (20% fresh lines, memory 40 to 100 cycles) | at most 40 cycles | 21 cycles array, 23 edge | `load_80`, `make test` |
| worst hit wait under 80% load, miss-heavy phase (60% fresh lines, 150-cycle memory) | at most 40 cycles | 22 cycles array, 20 edge | `load_80`, `make test` |
| worst hit wait under 80% load, every access a hit | at most 40 cycles | 19 cycles array, 20 edge | `load_80`, `make test` |
| the same worst hits over seeds 1 to 8, mixed, miss-heavy and all-hit phase | at most 40 cycles | 21 to 23, 20 to 22 and 18 to 19 array; 21 to 25, 18 to 22 and 18 to 20 edge | `load_80`, `make test-run-load_80.SEED.gate` |
| worst hit wait under 80% load straight after full-line writes of random lines of the hot region, bursts starting at those lines, over seeds 1 to 12 (array: 1,200 lines, 20% fresh, memory 40 to 100 cycles; edge: 800 lines, memory 20 cycles) | at most 40 cycles | 20 to 23 array, 19 to 24 edge | `load_80_scattered`, `make test-run-load_80_scattered.SEED.gate` |
| the same with 800 lines spread over the whole address space and a 20-cycle memory on both builds, over seeds 1 to 124 (edge) and 1 to 60 (array) | at most 40 cycles | 20 to 30 edge, 19 to 32 array | `load_80_spread`, `make test-run-load_80_spread.SEED.gate` |
| longest wait of any counted hit in each stage of `load_80_spread`, edge seeds 1 to 124: port, crossbar, issue, pipeline, response queue, return, R | | 4, 1, 17, 10, 6, 1 and 10 cycles | `load_80_spread`, `make test-run-load_80_spread.SEED.gate` |
| worst hits of the mixed and miss-heavy phase counted from ARVALID instead of the handshake | | 21 and 86 cycles array, 23 and 133 edge | `load_80`, `make test` |
| busiest bank's issue utilization, mixed, miss-heavy and all-hit phase | | 0.50, 0.66 and 0.42 array; 0.72, 0.55 and 0.60 edge | `load_80`, `make test` |
| worst hit wait with dirty caps 0, 1 and 3 under the paced 80% load, mixed and miss-heavy phase | at most 40 cycles | 20 and 22 array (seed 1); 23 and 21 edge (seed 11), **50** and 18 edge (seed 3), both edge runs known | `dr06_small_caps_paced`, `make test` |
| the same over seeds 1 to 4 | at most 40 cycles | 20 to 24 and 19 to 22 array; 21 to **50** and 18 to 21 edge | `dr06_small_caps_paced`, `make test-run-dr06_small_caps_paced.SEED.gate` |
| worst hit wait of reads of a line sent after its full-line write's B, every MSHR of the slice busy (the reads sent with the write are raced and not counted; they waited up to 220 cycles) | at most 40 cycles | **91** array, **122** edge (known) | `rw3_hit_behind_full_merge`, `make test` |
| B of a full-line write to a set that the other ports read back to back, while its port writes another set every 20 cycles | progress (the test allows 2,000 cycles) | 50 cycles array, 47 edge | `rw1_write_behind_set_reads`, `make test` |
| worst B of a 16-byte write to an uncached line that another port, or its own, polls with 8 reads in flight | progress (the test allows 2,000 cycles) | 82 cycles array, 81 edge | `uncached_write_under_polling`, `make test` |
| 16-byte writes to two lines of one bank that another port polls with misses, fill reads of each line between its write's AW handshake and B, over seeds 1 to 8 | at most one (the miss in flight) | at most 1; worst B 87 to 106 cycles array, 92 to 139 edge | `polled_line_writes`, `make test-run-polled_line_writes.SEED.gate` |
| hit of another ARID behind a returning miss with 16 same-ID hits queued | at most one line of the chain, 13 cycles | 13 cycles | `rr1_arid_fairness`, `make test` |
| read hit behind four writes of its own port to one busy bank | one turn per busy requester, 17 cycles array, 15 edge | 14 cycles array, 12 edge | `rr4_read_passes_writes`, `make test` |
| B of a stash-window write after WLAST, no other traffic | at most 12 cycles | 6 cycles | `window_ack_latency`, `make test` |
| completion-queue reads that hit, 24 queues of 256 entries, 60% background load | at least 99.5% of 50,000 | 100% of 50,000 (b884b12); 100% of the test list's 5,000 on this RTL | `cq_hit_rate`, `make cq-hit-rate`; `cq_hit_rate_short`, `make test` |
| FLUSH_ALL to last B, 2,048 dirty lines per slice, 60-cycle memory | at most 4,400 cycles | 4,169 spread over all sets, 4,169 packed into eight colors | `flush_target`, `dr14_flush_packed`, `make test` |
| power-fail flush under continuing write misses | ends | 4,417 cycles | `sr2_power_fail_under_writes`, `make test` |
| FLUSH_ALL at a dirty cap while every port writes to it, D dirty lines per slice | 4 x D + 1,000 array, 8 x D + 1,000 edge | 381 cycles array (D = 64), 2,969 edge (D = 512) | `dr07_flush_at_cap`, `make test` |
| fill reads of each edge slice during FLUSH_ALL and CLEAN under reads from every port | reads go on | 1,080 to 1,113 per slice in each walk (7,320 to 7,577 cycles) | `edge_shared_port`, `edge_shared_port_clean`, `make test` |
| read waiting for an MSHR behind every other waiter, 300-cycle memory | at most 3,400 cycles array, 2,720 edge | 3,151 array, 2,477 edge | `hr2_mshr_reservation`, `make test` |
| fill read of another line while 5 to 10 fills of one slice wait for write-back B's of 600 to 700 cycles, after its AR | as with nothing waiting (8 cycles) | 11 cycles | `fills_behind_many_writebacks`, `make test` |
| fill read that waited for a write-back's B, after that B | as soon as the B returns | at most 4 cycles | `fills_behind_many_writebacks`, `make test` |
| array build at 400 MHz, slow corner, synthesis estimate of the layout | 2.5 ns met | **missed by 90 ps**, 1,804,467 cells, 363,388 flops | `make synth` |
| edge build, same | 2.5 ns met | met with 68 ps to spare, 859,354 cells, 170,017 flops | `make synth` |
| RTL line and branch points hit, top-level tests of both builds (Verilator) | 90% | 98.7% of 1,879 line points, 98.3% of 2,746 branches (with the unit testbenches 98.2% of 3,187 and 97.8% of 4,700) | `make coverage` |
| test plan cover points met | every one | 62 of 62 | `make coverage` |
| mutants killed | every row killed or proved equivalent | 25 killed, 4 proved equivalent, 1 waived (of 30) | `make mutants` |

The synthesis figures are the tool's estimate after buffering. `make synth` also
writes `units.txt` for each build, with the cells (from a second run that keeps
every module apart), flops, macros and worst slack of every unit, by ideal
clocks before repair, which only ranks the units. The array build's worst path
in the estimate runs from a slice's stash counters into a bank's S2 state
register, and the edge build's from a bank's sub-bank read register into its
S2 state register. The edge build's units:

| unit (instances) | cells | flops | macros | worst slack before repair |
|---|---|---|---|---|
| requester port (3) | 192,285 | 41,466 | 24 | -651 ps |
| request crossbar (1) | 6,021 | 2,178 | 0 | 883 ps |
| response return (1) | 3,262 | 1,620 | 0 | 1,249 ps |
| slice bank (4) | 229,557 | 50,408 | 448 | -848 ps |
| slice MSHR file (2) | 93,530 | 14,044 | 72 | -1,125 ps |
| slice response queues (2) | 112,384 | 31,740 | 0 | 169 ps |
| slice write-back buffer (2) | 16,670 | 4,113 | 52 | -36 ps |
| rest of the slices (2) | 121,430 | 11,149 | 0 | -590 ps |
| memory port (1) | 38,881 | 8,382 | 0 | 136 ps |
| registers (1) | 20,538 | 4,912 | 0 | 29 ps |
| top (1) | 18,770 | 5 | 0 | 872 ps |
| all | 853,328 | 170,017 | 596 | -1,125 ps |

`.ci/run` in a clean clone of c6b58fa gave: lint 4 passed; test on the array
build 253 passed (unit testbenches included); test on the edge build 146
passed; elab 3 passed; formal 20 passed; coverage 402 passed, with 98.7% of
1,879 line points and 98.3% of 2,746 branches hit by the top-level tests of
both builds (with the unit testbenches 98.2% of 3,187 and 97.8% of 4,700) and
62 of 62 cover points met; mutants 30 passed (25 killed, 4 proved equivalent,
1 waived). In all 858 passed and 0 failed in 34 minutes. The runs listed as
known failed on their targets only: `dr06_small_caps` on both builds (73 and
71 cycles in the test step, 76 and 67 in the coverage step's draw),
`rw3_hit_behind_full_merge` on both builds (seed 1 in the test step, 91 and
122 cycles, and seed 2 in the coverage step's draw, 116 and 121),
`dr06_small_caps_paced` on the edge build (seed 3 in the test step, 50
cycles, passing in the coverage step's draw) and `polled_line_writes` on the
edge build (seed 8 in the coverage step's draw, passing in the test step). An
earlier clean run on f86894d, with the same RTL and tests, failed only mutant
m35, which survived its former test (`rel_soak` on the edge build, seed 11);
its row now names `rel_soak` on the array build, which kills it. The later
commits change documents.

## Layout and gate level

The reduced configuration (`HydReducedCfg`: the array geometry with 64 sets, 4
ways, 8 MSHRs, 4 write-back entries and 16 reorder entries; its ports and
registers are given under Builds in `doc/interface.rst`) still synthesizes to
about 1.8 million cells, because the request buffers, response queues and
reorder entries keep their width at any set count. `make pnr` therefore lays it
out unit by unit, each unit as its own top (`HYD_UNIT` in `syn/config.mk`) with
the one `syn/hyd.sdc` at 400 MHz, and `syn/check_layout.py` fails on a missing
report, an unrouted net, a router DRC violation or negative slack at the slow
(WC) or fast (BC) corner. The reset and power-fail synchronizers are units of
their own. Reset release is timed: every unit's `rst_ni` has a budget for the
synchronizer flop and the top's reset tree, and the recovery and removal checks
at the flops' reset pins are met. The synchronizer releases `rst_no` no earlier
than 50 ps after the edge, and every unit's removal check counts on that same
instant. Hold is repaired with 20 ps to spare, because routing can take a few ps
back from the input paths.

Every port of the block leaves 40% of the period outside its unit. Between two
units, where the driving output leaves a flop through at most an inverter, the
constraints split the period three ways instead. Counted from the driving flop's
clock, the output must be at the driver's pin within 175 ps (150 ps for the flop
and its inverter, 25 ps for the output buffer), the route between the two pins
and its repeaters get the next 600 ps, and the receiving input is due 775 ps
after the driving flop's clock. Port delays count from the clock edge at each unit's clock pin, which the top
brings to every unit at the same time, while the driving flop is clocked at the
end of its own unit's tree. Both sides of an interface are therefore moved by
the same allowance for the driving unit's tree, which covers the latest register
clock of that tree at WC as laid out. The receiving flops sit at the end of the
receiver's own tree, which adds to the time the receiver keeps. The crossbar,
response return, registers, memory port and power-fail synchronizer have trees
of at most 252 ps at WC and share an allowance of 300 ps. The slice's tree
reached 653 ps in one layout and 480 ps in another, so the slice gets 700 ps.

For example, the crossbar must have `slice_req_o` at its pin by 475 ps (300 ps
of tree and 175 ps), and each slice's `req_i` is due at 1,075 ps. The slice must
have `fill_req_o` at its pin by 875 ps, and the memory port's `fill_req_i` is
due at 1,475 ps. That leaves the memory port 1,025 ps of the period, and its own
tree of 130 to 156 ps, for its input logic and setup.

The earliest arrival on an interface is one figure for both sides, the driving
unit's earliest register clock at BC (rounded down to 10 ps) plus 30 ps for a
fast flop. The driver holds its output until then, and the receiver counts on it
for hold. The BC figure is used at both corners because it is the earlier one,
so at WC the receiving unit pads its inputs by more than the driver's WC tree
would need.

| interface | driving outputs | receiving inputs | output due | input due | earliest |
|---|---|---|---|---|---|
| crossbar to slice | `slice_req_valid_o`, `slice_req_o` | `req_valid_i`, `req_i` | 475 ps | 1,075 ps | 160 ps |
| crossbar to requester port | `port_credit_o` | `credit_i` | 475 ps | 1,075 ps | 160 ps |
| response return to requester port | `port_rd_valid_o`, `port_rd_line_o`, `port_ack_valid_o`, `port_ack_o` | `rd_line_valid_i`, `rd_line_i`, `ack_valid_i`, `ack_i` | 475 ps | 1,075 ps | 150 ps |
| registers to requester ports and slices | `reg_cfg_o` | `reg_cfg_i` | 475 ps | 1,075 ps | 120 ps |
| power-fail synchronizer to registers and slices | `q_o` | `power_fail_i` | 475 ps | 1,075 ps | 30 ps |
| slice (MSHR file) to memory port | `fill_req_valid_o`, `fill_req_o` | `fill_req_valid_i`, `fill_req_i` | 875 ps | 1,475 ps | 150 ps |
| memory port to slice | `fill_beat_o` | `fill_beat_i` | 475 ps | 1,075 ps | 90 ps |
| memory port to registers | `err_o` | `mem_err_i` | 475 ps | 1,075 ps | 90 ps |

Each driving output leaves its flop through one inverter and the output buffer.
This was checked in the RTL, and in the routed netlists of the crossbar, the
response return, the registers and the power-fail synchronizer it was traced for
all 15,829 split outputs. The other outputs between units have gates behind their
flops and keep 40% on both sides, and `syn/hyd.sdc` lists them. The port's line
requests and the slice's credits, read lines and acknowledges would qualify once
they leave flops.

The port and slice rows come from `make pnr PNR_UNITS=port PNR_CORES=4` on
61092c0 and `make pnr PNR_UNITS=slice PNR_CORES=4` on 53a6c2e, whose RTL of
those units and constraints are the current commit's. The other rows come from
`make pnr PNR_CORES=4` on bf5ae63, whose RTL of those units and constraints
differ from the current commit's in comments only. Every run shared the
machine with other jobs. Slack is
given in ps and every net is routed. The tree columns give the earliest and
latest rising clock edge at the registers at each corner, from
`6_clock_latency_WC.rpt` and `6_clock_latency_BC.rpt` in each unit's reports,
and the run time is the sum of the flow's steps.

| unit | cells | router DRC | WC setup | WC hold | WC recovery / removal | BC setup | BC hold | BC recovery / removal | WC tree | BC tree | run time |
|---|---|---|---|---|---|---|---|---|---|---|---|
| port | 52,855 | 0 | +261 | +36 | +754 / +92 | +426 | +21 | +1,031 / +57 | 148 to 266 | 85 to 150 | 4.8 min |
| xbar | 54,487 | 0 | +42 | +45 | +999 / +93 | +247 | +18 | +1,130 / +65 | 225 to 264 | 118 to 161 | 0.9 min |
| rsp (response return) | 44,896 | 0 | +7 | +86 | +647 / +100 | +258 | +9 | +965 / +56 | 169 to 225 | 104 to 149 | 1.1 min |
| slice | 505,320 | 0 | +28 | +54 | +402 / +203 | +506 | +22 | +876 / +89 | 317 to 460 | 185 to 274 | 11.8 min |
| mem | 23,342 | 0 | +134 | +32 | +1,039 / +61 | +299 | +30 | +1,167 / +44 | 106 to 187 | 61 to 105 | 0.4 min |
| regs | 43,660 | 0 | +99 | +48 | +683 / +52 | +273 | +30 | +991 / +34 | 144 to 226 | 81 to 123 | 0.9 min |
| reset_sync | 114 | 0 | +94 | +67 | not timed (its input is the asynchronous reset) | +178 | +19 | not timed | 19 to 22 | 10 to 11 | 0.1 min |
| power_fail_sync | 115 | 0 | +326 | +68 | +1,247 / +38 | +407 | +31 | +1,247 / +42 | 18 to 21 | 9 to 11 | 0.1 min |

Every unit meets both corners. The clock tree builder may skew register clocks
on purpose to help data paths, and the layout bounds that skew to 150 ps (see
`tools/README.rst`). Without the bound the slice's register clocks spread from
about 240 to 620 ps at WC, its hold repair padded the split inputs up to the
latest of them, and those pads cost the inputs' setup paths into the issue
stage up to 66 ps on an earlier RTL. With it the slice's worst setup path at
WC runs from the crossbar's requests (`req_i`) into a bank's S1 data register
(`s1_data_q`) with 28 ps to spare, and hold repair inserted about 70,500
buffers. The port's worst setup path at WC runs from the registers'
configuration (`reg_cfg_i`) into its write request queue, with 261 ps to
spare. The response return's worst setup path is its read-ready feedthrough
(`slice_rd_valid_i` to `slice_rd_ready_o`), which keeps 40% of the period on
both sides, with 7 ps to spare. With the bound the earliest register clocks at
BC of the crossbar (118 ps), the response return (104 ps) and the registers
(81 ps) fall below the early figures of `syn/hyd.sdc` taken from earlier
layouts, and each of them holds its split outputs until the earliest arrival
all the same, because its own hold check at those outputs is met.

`make gate` on b884b12 synthesizes the reduced top (1,779,047 cells, 401,429
flops) and runs it. `idle_hit_latency` passes on the netlist (10 cycles, the
same `MEASURE` lines as in RTL simulation), and started from X the netlist leaves
reset with all 76 control outputs known in each of the 2,000 cycles checked.
`make gate-units` proves the routed netlists of the units equal to their RTL at
the reduced configuration. It passed for each layout in the table above, for
the port and the slice on the runs named there. The proof of the whole reduced top was not run
again, because it was killed for memory at over 10 GB before.

## Known issues

Each of these is open.

- The array build misses 400 MHz by 90 ps in the synthesis estimate (`make
  synth`), on a path from a slice's stash counters into a bank's S2 state
  register. Runs of the estimate on nearly the same slice RTL put the worst
  path into the MSHR file's poison bits (10 ps) or on the same stash path
  (60 ps), so the figure moves by tens of ps between netlists. The edge build
  meets with 68 ps. The reduced slice's layout meets WC setup with 28 ps.
- The slice's clock tree allowance of 700 ps rests on four layouts, whose
  latest register clocks at WC came 653, 480 and (with the skew bounded) 447
  and 460 ps after the edge. The earliest arrivals between units are BC figures
  and are used at WC as well, where the slice's capture clocks come 317 to 460
  ps after the edge, and its hold repair inserted about 70,500 buffers. The slice's
  setup margin depends on the tree: the same RTL failed WC setup by 66 ps
  without the skew bound. The reduced slice places 96 data macros, because
  each sub-bank of 64 lines takes 24 of the small macros.
- With dirty caps of 0, 1 and 3 and unpaced narrow bursts that keep each port's
  R channel nearly always busy, hits wait one to a few hundred cycles (73
  array and 71 edge in the runs of seed 1, `dr06_small_caps`, known). A narrow piece holds R for
  up to 64 beats, and the bound assumes the paced full-width load.
- `dr06_small_caps_paced` misses the 40-cycle bound on the edge build on
  seed 3 (50 cycles in the mixed phase, `make
  test-run-dr06_small_caps_paced.3.known BUILD=edge`), while seeds 1, 2, 4 and
  11 meet it. Seeds 3 and 11 (which missed in the coverage build's draw
  before) are listed as known for that miss only. With caps 0, 1 and 3 every
  write is written through, and the paced 80% load asks the one shared memory
  port for about 2.4 times the lines it carries. The read of seed 3 finds an
  MSHR of its line that holds an earlier write of the line, whose B came
  before the read's AR handshake, so no write races it and it counts as a
  hit. It merges into that MSHR and is answered 42 cycles after its lookup.
  Why the MSHR answered so late was not traced. The array build meets the
  bound in this test.
- Reads of a line whose full-line write has its B but not yet its fill pass
  count as hits, and while every MSHR of the slice is busy those that find the
  MSHR's merge slots full wait in the wait queue behind the bank's misses, up
  to 91 cycles on the array build and 122 on the edge build in
  `rw3_hit_behind_full_merge` (known, RW-3 in `doc/design_review.rst`).
  Holding such a read in its entry until the MSHR's pass was proposed and not
  built. The reads of the same test sent right behind the write wait for it
  too (up to 220 cycles), but a write of their line is in flight, so they are
  not counted.
- The hit budget of the architecture (Budgets, Load) does not add up to the
  40-cycle bound by its stages. The longest waits of the stages in
  `load_80_spread` (edge, seeds 1 to 124) add up to 49 cycles, the issue
  stage's turns alone can reach 24 cycles by rule, and a read that merges
  into a complete MSHR waits for its pass. The bound holds in every load test
  run (worst 32 cycles, `load_80_spread` array seed 1), so it rests on the
  paced load and the measured seeds, not on a sum of stage limits.
- A steady pattern of partial writes in a fill pass's sub-bank can keep the
  pass from issuing while the writes go on (TR-8). It was found by reasoning
  and not reproduced, and the rule proposed for it was not built because its
  review found it wrong. A write that waits for the MSHR of its line takes
  the turns alone as that MSHR frees, which ends the race of TR-12 at issue
  (`uncached_write_under_polling`, worst B 82 cycles), but a fill-in can
  still give a read of the line the cycle when the write is held by its
  sub-bank's reservations. This was found by reasoning and has no test.
- In the coverage build's draw of `polled_line_writes` (edge, seed 8) one
  write waited through two fill reads of its line (B after 145 cycles), where
  at most one is expected: a read took a new MSHR of the line before the
  write, whose wait for the line's first MSHR had ended, was performed. The
  run is listed as known for that miss; the path was not traced. The likely
  path is a read that fills in while the released write is held, or an older
  write of its port takes the turn first. Keeping reads out of the fill-ins
  while a write is released was tried and left out, because the issue
  enable then needs the release flags on its path.
- Writes have no bound under load. A write joins the turns once its
  requester's oldest pending entry has waited 32 cycles, so under a steady
  stream of reads it issues about one rotation later, and `rw1_write_behind_set_reads`
  is the only directed case (B after 50 cycles). On each port's request link a
  write also waits while reads are offered, up to 16 cycles in a row, and no
  load test reports the writes' B.
- The Murphi pipeline model still has a single rotation at issue with fill
  passes always first. Reads ahead of writes, the turn owner, the fill-in
  rotation, the released writes' turns and the fill pass's yield are not
  modelled, and `make model` was not run after the changes.
- On R, new chains go ahead of started ones, at most two in a row, so a piece
  of a started chain (a later line of a burst, or a read behind an older read
  of its ARID) can wait for up to about three pieces for every started chain
  ahead of it, and for longer with narrow 64-beat first pieces. No test
  measures that wait; the turn proof bounds it in starts.
- The pipeline model's counterexample of two accesses in one sub-bank (case
  26 in `model/README.rst`) has no directed test of its own yet. The
  `rr2_*` tests cover the same rule with hits around a fill pass.
- The reservation fixes of CR-12 and CR-14 leave one-cycle gaps
  (`doc/design_review.rst`): an in-flight head's place keeps the old stamp while
  the next read is fetched from the queue RAM, and a freed MSHR goes back to the
  pool when neither bank can take its reservation in its first cycle.
- Two paths still cross between the banks of a slice in one cycle, the split of
  the last free MSHR and the partition counters' grants for the last line of a
  dirty cap, because registering them either refused merges or changes the cap
  rule.
- The slice queues' and the response return's wait limits are never reached
  in the tests, because the rotation alone serves every line sooner.
- The top's own logic besides the synchronizers (the accept flop, the OR of the
  slices' events and the idle AND) and the top's reset tree are not laid out.
  The reset tree has a budget of 1,000 ps in the units' constraints, which no
  layout measures, and the constraints take the clock to reach every unit's
  clock pin at the same time, which no layout checks either.
- `make gate` (the reduced top's netlist in one test, from X, and the proof of
  the whole top) was not run on the current RTL. The proof of the whole
  reduced top gave no answer before (killed for memory), so equivalence was
  proved unit by unit only, by `make gate-units` on every unit's layout.
- Counter saturation is not reached at the top level: ERR_COUNT and the hit and
  miss counters are 32 bits wide and any write clears them, so `gaps_counter_exact`
  checks exact counts and only the register unit testbench reaches saturation. A
  memory error cannot be placed in the same cycle as a slice error, so the log
  order between the two has no test.
- Line and branch coverage comes from the coverage build's step-by-step draw of
  bursts, not from the constraint solver that the simulator runs use, because
  the coverage build's simulator made every `randomize()` call a solver call.
- The reorder buffer and MSHR proofs are bounded (9 and 11 cycles), and the MSHR
  proof holds the reservation input at zero.
- The crossbar has no mutant row, because no draw has picked one of its lines.
- The model runs leave parts out (see `model/README.rst`): no run has the wait queue
  together with maintenance or fill errors.
