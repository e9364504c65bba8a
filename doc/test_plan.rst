.. ============================================================================
.. test_plan.rst : Sunrise-ES test plan
.. ============================================================================

=====================================
Sunrise-ES Test Plan
=====================================

1. Environment
==============

The top-level testbench drives sre_top through its ports only. A record source
and a query source with random gaps, a response sink with random ready, an
AXI4-Lite driver that takes every address from the C register header, and an
AXI4 memory with random ready and response delays and error injection surround
the block. A transaction-level reference model in C, called over DPI-C, gets
every accepted record and query in acceptance order and every committed swap.
The scoreboard compares every response and every exported slot and completion
record with the model bit for bit, and checks the sum invariant of both rows
on every exported epoch from the exported data. A separate exact hash map in C
gives the ground truth for the accuracy figures.

Every test runs from random initial state on a fixed seed, with the bound
checkers and their assertions compiled in, and ends with a failure on any
mismatch, assertion or cycle watchdog. The heavy part also has a testbench of
its own that drives the unit directly at one operation per cycle.

2. Tests
========

The tests are listed in the following table, with the make target that runs
each. A test marked planned is not written yet.

======================  ===========================  ================================================
Test                    Target                       Checks
======================  ===========================  ================================================
common                  ``make test-common``         FIFO, skid buffer and RAM wrapper against queue
                                                     and array models
heavy                   ``make test-heavy``          sre_heavy alone at one operation per cycle,
                                                     small key pools, λ 2 to 32, both count modes,
                                                     every light operation and the final table
smoke                   ``make test-top-smoke``      Records and queries in key mode 0, one export
key_modes               ``make test-top-key_modes``  Every key mode and the filter, counters
count_modes             ``make test-top-count_modes`` Packet and byte mode, lengths 0 to 65,535
heavy_rules             ``make test-top-heavy_rules`` Install, match, charge and eviction in one
                                                     bucket set at λ 2, 4 and 32
random_100k             ``make test-top-random_100k`` 100,000 records over every key and count mode,
                                                     eight epochs exported by command swap
hazards                 planned                      Same key back to back, the record after its
                                                     eviction, one bucket at λ 2 with no stall
saturation              planned                      vote+ and light saturation in both count modes,
                                                     lost tallies
big_flow                planned                      Byte mode at λ 32, one flow past 2^31 bytes,
                                                     then charged, no early eviction
qry_saturated           planned                      Both ports saturated for 100,000 cycles, query
                                                     order, record rate at least 15 of 16
rsp_stall               planned                      m_axis_rsp stalled for 10,000 cycles at full
                                                     record rate
swap_in_flight          planned                      Swap with records in flight and a key and count
                                                     mode change, queries saturated
cfg_rewrite             planned                      Timer swaps while the matrices are rewritten,
                                                     armed and unarmed
cfg_commit_race         planned                      Shadow write aimed at the commit cycle
ring_full               planned                      Full ring, deferred swaps and their count
epoch_min_length        planned                      Timer epochs just above and below the minimum
export_disabled         planned                      Timer swaps and queries with export disabled,
                                                     then enabled again
ring_shutdown           planned                      Export enable cleared while an epoch waits for
                                                     a slot, ring registers rewritten, SLVERR on a
                                                     ring write while busy
export_errors           planned                      SLVERR and DECERR on a data burst and on a
                                                     completion record
reset_mid_traffic       planned                      Reset during records, queries and an export
                                                     burst, then a full epoch checked
first_cycle             planned                      An access on every port in the first cycle
                                                     after reset and during initialization
counters                planned                      Every counter and interrupt cause
accuracy                planned                      Three Zipf traces, F1, relative error and
                                                     cardinality
======================  ===========================  ================================================
