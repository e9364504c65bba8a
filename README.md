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
  (AXI4-Stream), 32-bit AXI4-Lite configuration slave, 512-bit AXI4 write
  master.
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
  a generation number, deferred swaps while the old bank is exported.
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
| dv/ | Testbench, bound checkers, reference model, unit tests, macro model |
| doc/ | Specification and design documents |
| syn/ | Synthesis configuration, SDC and timing script |
| sw/ | C register header |
| scripts/ | Mutant draw and run scripts |

## Building and testing

The test command is `make test`. It runs the reference model self-test, the
unit testbenches and the top-level tests. `make lint` runs Verilator `-Wall`
and slang on the top level, and `make elab` reads the whole design into Yosys
and rejects any latch, combinational loop, undriven or multiply driven net.
`.ci/run` installs what it needs and runs lint, elab, test and the mutants.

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
0.5% and a cardinality within 3%. The cardinality is linear counting on the
exported zero counts of both rows, averaged, plus the valid heavy entries whose
flag is clear, as these flows never reach the light part. Linear counting on
the zero counts alone comes out 3.6%, 4.6% and 8.3% low on the three traces.
`make accuracy` runs all three, which takes several minutes each, and CI does
not run them.

`make coverage` builds every unit and top-level test with Verilator line
coverage and reports 99.6% of the RTL's line points (253 of 254) and 100% of
its branch points (448 of 448), against a threshold of 90%. Verilator places
one line point on each block of procedural statements and none on continuous
assignments, so these figures are coarse. The one missed point is the
unreachable default arm of the export state machine.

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

The mutant table `dv/mutants/mutants.tsv` holds 30 one-line faults drawn by
`scripts/draw_mutants.py` (15 in control logic, 15 in datapath logic, across
all eight units). These are deliberate test bugs, each applied to a copy of
the tree and run against the test named in its row. `make mutants-ci` ran all
30: 29 are killed, and M26, which only changes the order in which the export
sweep visits heavy and light addresses, survives and is waived with its reason
in `dv/mutants/waivers.tsv`.

## Known issues

Each item below is a gap, a missed target or a weakness of the design as it
stands, with its reason.

- The formal harness (SymbiYosys, two sub-tables of four buckets, the three
  invariants and forwarding equivalence against a sequential update) is not
  written. The heavy and light units have fixed sizes and need size
  parameters first.
- `make coverage` runs outside CI, because with the accuracy tests it takes
  about 22 minutes. The checker cover point `c_skid_used` (a skid buffer of
  the export writer filled while it drains) is never hit.
- The layout flow (`make pnr`) and the gate-level simulation from X are not
  set up. They are release steps. The timing of `make synth` is before
  placement, with an ideal clock, no wire delay and rst_n cut by a false path
  that layout must drop.
- AWREADY, WREADY and ARREADY of the AXI4-Lite slave depend combinationally on
  the address and valid inputs, which gives port-to-port paths through the CSR
  block.
- Cardinality from the exported zero counts alone misses the 3% target on all
  three Zipf traces (3.6%, 4.6% and 8.3% low). The figure in the table adds
  the unflagged heavy entries to linear counting on the zero counts.
- The accuracy tests are not run by CI because each takes several minutes.
- Packet-mode vote+ saturation needs 2^36 records of one flow. It is covered
  only by the heavy unit testbench, which drives the increment directly, and
  by no top-level test.
- The high word of a 48-bit counter never moves in a top-level test, because
  no test reaches 2^32 events. The latch is checked only with a preset counter
  in the epoch unit test.
- s_axis_rec_tready and s_axis_qry_tready pass rst_n through one gate to the
  port, so that no beat is taken in the first cycle of a reset. The SDC must
  budget this input-to-output path.
- A timer epoch without deferral lasts the epoch length plus two cycles,
  because a commit follows its request by two cycles.
- The two companion blocks of the requirements (a TCP round-trip monitor and
  a superspreader detector) are not started.
