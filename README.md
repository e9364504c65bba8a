# Sunrise-ES

Sunrise-ES is a line-rate elastic flow-size sketch for the telemetry slice of a
router. It takes one parsed-header record per cycle at 384 MHz, keeps up to
8,192 heavy flows in four hash sub-tables with vote-based eviction, backs them
with two rows of 65,536 saturating counters, answers point queries in order
with the traffic, and exports double-buffered epochs by DMA into a ring in host
memory.

```
 s_axis_rec --+                                                      +--> m_axis_rsp
              +--> ingress --> hash --> heavy --> light --> query ---+
 s_axis_qry --+       ^                   |  ^       |  ^
                      |           inactive bank      |  |
                 epoch manager <-------> export DMA ------> m_axi (512-bit write)
                      ^                      ^
 s_axil ------------> CSR -------------------+------------> irq
```

## Features

- 384-bit record stream, 144-bit query stream and 128-bit response stream
  (AXI4-Stream), 32-bit AXI4-Lite configuration slave with registered readies
  that takes address and data in either order, 512-bit AXI4 write master.
- Size parameters `HEAVY_TABLES`, `HEAVY_DEPTH` and `LIGHT_COUNTERS` on
  `sre_top` and every unit under it (defaults 4, 2,048 and 65,536), with the
  sizes readable in the GEOMETRY register.
- Four key modes (IPv4 5-tuple, IPv6 /64 pair, source address, destination
  address) with a version filter, and packet or byte counting.
- Heavy part of four sub-tables of 2,048 buckets per bank, read in parallel,
  with match, install, vote- charge and eviction at λ = 2 to 32, closed by
  forwarding so the pipeline never stalls.
- Light part of two rows of 65,536 8-bit counters per bank, fused into 16-bit
  counters of 64-byte units in byte mode, with lost-unit and rounding tallies.
- Queries answered in order with the records, at most one in 16 cycles, with
  four response credits taken at the handshake.
- Two banks swapped by a timer or by command, armed shadow configuration with
  a generation number, deferred swaps while the old bank is exported. A timer
  epoch that does not wait lasts exactly its programmed length.
- Export of each closed epoch into a descriptor ring: heavy buckets, optional
  light array, and a 64-byte completion record with the zero counts for linear
  counting, tallies and totals. Interrupts and 48-bit event counters.

The specification is [doc/interface.rst](doc/interface.rst). The unit
boundaries are in [doc/architecture.rst](doc/architecture.rst), the design
review in [doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst). Software sees the block through
[sw/sre_regs.h](sw/sre_regs.h).

## Layout

| Folder | Content |
|---|---|
| rtl/ | Verilog-2005 RTL, `rtl/sre.f` file list, `sre_defs.vh` |
| dv/ | Testbench, bound checkers, reference model, unit tests, formal harness, gate-level checks, macro model |
| doc/ | Specification and design documents |
| syn/ | Synthesis and layout configuration, SDC, timing script |
| sw/ | C register header |
| scripts/ | Mutant draw and run scripts, layout report reader |

## Building and testing

The test command is `make test`. It runs the reference model self-test, the
unit testbenches and every top-level test, the accuracy tests and the
reduced-size tests included. Run it with `make -j` as wide as the machine
allows, because the longest runs are started first. Every target takes its
build folder from `BUILD` (default `build`).

Every simulation binary is built once with Verilator line and cover-property
coverage, and each run leaves its log, its coverage data and its result side
by side. `make coverage` merges that data without running a test again. It
fails when a test did not pass, when the RTL's line or branch points fall
below 90%, when a cover point listed in `dv/tb/cover_points.txt` was never
hit, or when a waiver in `dv/coverage_waivers.txt` no longer matches its line.

`make lint` runs Verilator `-Wall` and slang on the top level at the default
size, the reduced size and the formal size, and `make elab` reads the design
into Yosys at the same sizes and rejects any latch, combinational loop,
undriven or multiply driven net. `make formal` runs the SymbiYosys proofs.
`make mutants-ci` applies each mutant of `dv/mutants/mutants.tsv` to a copy of
the tree and runs its test there. `.ci/run` installs what it needs, runs lint,
elab, test, coverage, formal and the mutants, and prints the time of each
stage.

## Measured results

The figures below were measured by the make targets named with them, in
simulation of the RTL with Verilator. The requirements' targets are given
beside each figure.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Record rate, query port idle, 100,016 cycles | 1.0000 records per cycle (384.0 M/s) | 1 per cycle | `make test-top-rec_idle_rate` |
| Record rate, query port saturated, 100,016 cycles | 0.9375 records per cycle (360.0 M/s), never below 15 in 16 cycles | 15 of 16 | `make test-top-qry_saturated` |
| Record rate, every record on one bucket set, λ = 2 | 1.0000 records per cycle in both count modes | no stall | `make test-top-one_bucket` |
| Records lost while m_axis_rsp is stalled for 10,000 cycles | 3 cycles (one per accepted query) | one per query | `make test-top-rsp_stall` |
| Export, commit to export done, memory without latency | 8,244 cycles | | `make test-top-epoch_min_length` |
| Export, memory answering within 100 cycles | 8,442 cycles, no deferral at 8,600-cycle epochs | 8,600 (specification) | `make test-top-epoch_min_length` |
| Timer epochs of 8,600, 9,001 and 12,345 cycles, commit to commit | exactly 8,600, 9,001 and 12,345 cycles | the programmed length | `make test-top-epoch_length` |
| Initialization after reset | 8,192 cycles | | `make test-top-first_cycle` |
| Bit-exact match with the reference model | every response and every exported epoch of every top-level test | bit-exact | `make test` |

The accuracy figures come from three Zipf traces of 2 million packets over
100,000 flows (parameters in `dv/tests/cases/zipf_traces.txt`), each run
through the design as one epoch at λ = 8, in packet mode with key mode IPv4
5-tuple. A heavy hitter is a flow of more than 200 packets (0.01%).

| Trace | Flows | Heavy hitters | F1 | Average relative error | Cardinality error | Make target |
|---|---|---|---|---|---|---|
| Skew 0.8 | 99,779 | 841 | 0.9906 | 0.355% | 0.35% | `make test-top-accuracy_s08` |
| Skew 1.0 | 94,110 | 818 | 0.9988 | 0.082% | 0.42% | `make test-top-accuracy_s10` |
| Skew 1.2 | 64,475 | 553 | 1.0000 | 0.000% | 0.74% | `make test-top-accuracy_s12` |

The targets are an F1 of at least 0.98, an average relative error of at most
0.5% and a cardinality within 3%. The cardinality estimate of the sketch is
linear counting on the exported zero counts of both rows, averaged, plus the
exported valid heavy entries whose flag is clear, because flows that stay in
the heavy part never reach the light part. For information, linear counting
on the zero counts alone comes out 3.6%, 4.6% and 8.3% low on the three
traces. `make accuracy` runs all three, and `make test` runs them too.

`make coverage` reported 100% of the RTL's line points (257 of 257) and of
its branch points (458 of 458), against a threshold of 90% each, and all 21
cover points of the test plan hit. Three points are waived with their
reasons in `dv/coverage_waivers.txt` (the unreachable default arm of the
export state machine and two lines of a function evaluated only at
elaboration). This run was on the tree before the last changes to the CSR
block and the epoch manager. Verilator places one line point on each block
of procedural statements and none on continuous assignments, so these
figures are coarse.

`make synth` takes the full-size design through Yosys (read_slang, the
OpenROAD flow's ASAP7 synthesis, hierarchy kept, the 768 fakeregfile_128x64
tiles as black boxes) and times it with OpenSTA at the slow corner against a
2.604 ns clock (384 MHz). Before placement the clock is ideal, wires have no
delay and rst_n is cut, because the reset tree is not buffered yet. The worst
setup slack is +0.228 ns and no path exceeds the clock. The design has 363,096
standard cells (49,999 um2) and 768 macros (211,344 um2). The worst path of
each unit is listed in the following table.

| Unit | Arrival (ns) | Slack (ns) | Worst path |
|---|---|---|---|
| Ingress | 0.766 | 1.819 | s_axis_qry_tvalid to the merge queue head |
| Hash | 0.483 | 2.100 | H3 AND-XOR tree to the index registers |
| Heavy, RAM ports | 2.326 | 0.228 | maintenance bank select to the address pins of 64 tiles, one unbuffered gate |
| Heavy, HF stage | 1.384 | 1.200 | window select, word mux and eviction compare |
| Heavy, HD loop | 0.672 | 1.913 | bypass select, rule priority and word select |
| Light | 2.320 | 0.234 | maintenance bank select to the address pins of 64 tiles, one unbuffered gate |
| Query | 0.779 | 1.804 | m_axis_rsp_tready to the response FIFO |
| Epoch manager | 0.700 | 1.885 | statistics pulse to the per-bank record total |
| Export DMA | 0.955 | 1.627 | producer index to the slot address |
| CSR block | 1.172 | 1.424 | s_axil_awaddr through the write decode to the shadow matrix enables |
| Heavy tile mux | 0.355 | 2.240 | macro output through the 16:1 mux |
| Light tile mux | 0.453 | 2.142 | macro output through the 64:1 mux |

The two paths with the least slack are single gates that drive the address
pins of a column of tiles with no buffering, which placement adds. The longest
path of real logic is the HF stage at 1.38 ns. The synthesis run takes about
30 minutes and is not part of CI.

`make formal` runs eight SymbiYosys tasks, all bounded checks from reset at
two sub-tables of four buckets and 64 light counters (depths 26 to 40), and
all eight pass. With at most two free operations, or a fixed shape of six,
light operations and query results equal a sequential reference cycle by
cycle in both count modes, a tracked key is never
underestimated (including the re-install of review finding DD-1 and a query
behind the eviction of its key), and `sre_top` returns every query response
once and in order. It took 4 to 10 minutes with four jobs on a loaded
machine. The read-back checks of the tables (bucket words, the sum invariant
and single ownership) need depth 44 and run in `make formal-deep`, outside
CI. The test plan lists each task and what it leaves out.

The mutant table `dv/mutants/mutants.tsv` holds 30 one-line faults drawn by
`scripts/draw_mutants.py` (15 in control logic, 15 in datapath logic, across
all eight units). These are deliberate test bugs, each applied to a copy of
the tree and run against the test named in its row. The line of M26 left the
design when the export sweep was sized, so its row and its waiver left the
table and M31 was drawn in its place. `make mutants-ci` killed all 30, on the
same tree as the coverage figures above.

## Known issues

Each item below is a gap, a missed target or a weakness of the design as it
stands, with its reason.

- The layout flow (`make pnr`) lays the block out unit by unit at a reduced
  size, because no single run of the whole block fits the 24 GiB of a build
  machine. Its first run, `sre_heavy` at 4/128/1024, had not finished
  detailed routing when this release was cut, so no unit has a layout result
  yet and the gate-level checks (`make gate-x`, `make gate-test`) have no
  recorded result either.
- The export buffers are six flop FIFOs of eight 512-bit beats, about 130,000
  standard cells at every size. The export unit therefore does not fit one
  layout run, and the buffers would be smaller as register-file macros.
- The `make synth` figures above were measured before the size parameters,
  the registered AXI4-Lite readies and the exact timer were added. The rerun
  at full size was not finished when this release was cut.
- The CI formal tasks end before the read-back of the tables, so the sum
  invariant, single ownership and the equality of every bucket word are
  proved only by `make formal-deep`, which is outside CI and whose read-back
  tasks have not finished a run. The proofs are shallow (two free
  operations, no free eviction), none is unbounded, and vote+ never
  saturates within the proof depths.
- The high word of a 48-bit counter never moves in a top-level test, because
  no test reaches 2^32 events. The latch is checked only with a preset counter
  in the epoch unit test.
- s_axis_rec_tready, s_axis_qry_tready and the three AXI4-Lite readies pass
  rst_n through one gate to the port, so that no transfer is taken in the
  first cycle of a reset. The SDC budgets this input-to-output path.
- A swap request in the exact cycle in which the old bank becomes free may or
  may not be counted as deferred, as the specification leaves it free
  (review finding CR-4). A command and a timer request in one cycle, and a
  command in the commit cycle (CR-5, CR-6), have no directed test.
- CI took 59 and 71 minutes in two runs on a machine shared with other
  builds (load 12 to 30), against an aim of about half an hour. The estimate
  for an idle 8-core machine is about 25 minutes, which was not measured.
- The two companion blocks of the requirements (a TCP round-trip monitor and
  a superspreader detector) are not started.
