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

The unit and model tests are listed in the following table. Each runs with
``make test-<name>``.

======================  ==================================================================
Test                    Checks
======================  ==================================================================
model-selftest          Reference model against cases worked by hand from the
                        specification, and its sum invariant on random runs
common                  FIFO, skid buffer and RAM wrapper against queue and array models
ingress                 Merge order, query spacing and credits, key formats, record rate
epoch                   Epoch manager and CSR block: registers, arming, deferral, timer,
                        hold window, counters
export                  Export unit alone: slot layout, ring, errors, drops, reset
heavy                   sre_heavy alone at one operation per cycle: small key pools on
                        one bucket set, λ 2 to 32, both count modes, forwarding at every
                        distance, resets, maintenance read-back of every bucket
heavy_saturate          Byte-mode vote+ overflow and vote- saturation at λ 32
heavy_packet_saturate   Packet-mode vote+ overflow reached with increments of 65,535
======================  ==================================================================

The top-level tests are listed in the following table. Each runs with
``make test-top-<name>``, on its own fixed seed.

======================  ==================================================================
Test                    Checks
======================  ==================================================================
smoke                   Records and queries in key mode 0, two exports
key_modes               Every key mode and the version filter, counters
count_modes             Packet and byte mode, lengths 0 to 65,535
heavy_rules             Install, match, charge and eviction in one bucket set at λ 2, 4
                        and 32
install_flag            Install behind a flagged lower bucket after an eviction
random_100k             Over 100,000 records over every key and count mode, eight epochs
                        exported by command swap
hazards                 Same key 1 to 6 records apart, evicted key back 1 to 5 records
                        later, queries right behind, both count modes, λ 2 and 32
one_bucket              Every record on one bucket set at λ 2, record accepted every cycle
light_saturation        Light counters saturated in both count modes, lost tallies
vplus_saturation_bytes  Byte-mode vote+ overflow at 2^36 bytes with about 1.05 million
                        maximum-length records
big_flow                Byte mode at λ 32, a flow past 2^31 bytes charged without early
                        eviction, and the threshold itself
qry_saturated           Both ports saturated for 100,000 cycles, query order, record rate
rec_idle_rate           Query port idle, record rate over 100,000 cycles
rsp_stall               m_axis_rsp stalled for 10,000 cycles at full record rate
query_evict             Queries right behind an eviction, and for keys just installed,
                        matched and charged
swap_in_flight          Command swaps with traffic in flight, key and count mode changes,
                        queries saturated
cfg_rewrite             Timer swaps while the matrices are rewritten, armed and unarmed
cfg_commit_race         Shadow and arm writes from 2 cycles before to 4 after a swap
export_disabled         Timer swaps and queries with export disabled, then enabled
export_errors           SLVERR and DECERR on data bursts and completion records
ring_full               Full ring, deferred swaps counted once, slots freed
epoch_min_length        Timer epochs at and below the minimum epoch length
ring_shutdown           Export disabled while an epoch waits, ring registers locked and
                        rewritten, a started export finished
reset_mid_traffic       Reset during records, queries and an export burst, reset values,
                        then a full epoch
first_cycle             Accesses in the first cycle after reset and during initialization
counters                Every counter and interrupt cause
accuracy_s08            Zipf trace of skew 0.8 (``make accuracy``)
accuracy_s10            Zipf trace of skew 1.0 (``make accuracy``)
accuracy_s12            Zipf trace of skew 1.2 (``make accuracy``)
======================  ==================================================================

Every top-level test compares every response and every exported slot and
completion record with the reference model, and checks the sum invariant of
both rows on every epoch exported with its light array.

3. Not Yet Covered
==================

The formal harness of the three invariants and of forwarding equivalence, and
the coverage measurement, are not written yet. The accuracy tests are run by
``make accuracy`` and not by CI, because each takes several minutes.
