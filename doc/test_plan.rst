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
AXI4 memory with random ready and response delays, a random BID on every
write response and error injection surround the block. A transaction-level reference model in C, called over DPI-C, gets
every accepted record and query in acceptance order and every committed swap.
The scoreboard compares every response and every exported slot and completion
record with the model bit for bit, and checks the sum invariant of both rows
from the exported data on every epoch exported with its light array. A
separate exact hash map in C gives the ground truth for the accuracy figures.

Every test runs from random initial state on a fixed seed, with the bound
checkers and their assertions compiled in, and ends with a failure on any
mismatch, assertion or cycle watchdog. The shared pieces, the ingress, the
epoch manager with the CSR block, the export unit and the heavy part also have
testbenches of their own, which drive the unit ports directly.

2. Tests
========

The unit and model tests are listed in the following table. Each runs with
``make test-<name>``, except model-selftest, which runs with ``make
model-selftest``.

======================  ==================================================================
Test                    Checks
======================  ==================================================================
model-selftest          Reference model against cases worked by hand from the
                        specification at the default size and at 2/16/256, and its sum
                        invariant on random runs at three sizes
common                  FIFO, skid buffer and RAM wrapper against queue and array models,
                        including a tiled RAM shallower than one tile. sre_fifo_ram is
                        checked by its bound checker in the export and top-level tests
ingress                 Merge order, query spacing and credits, key formats, record rate
epoch                   Epoch manager and CSR block against a cycle-exact reference of
                        every AXI4-Lite ready and response (section 11 of the
                        specification), registers, GEOMETRY, arming, hold window,
                        CLOSED reads in the drain, deferral, counters, and timer epochs
                        of 1, 2, 3, 4, 139, 140, 141, 300 and 1,000 cycles measured from
                        commit to commit
epoch_reduced           The epoch test at 2/128/1024, where the matrix range ends earlier
export                  Export unit alone: slot layout, ring, errors, drops, reset, burst
                        legality, an AWREADY pattern of 15 cycles and a WREADY pattern
                        of 4 cycles that fill both writer skid buffers while they drain,
                        and W accepted on one cycle in ten
export_smallest         The export test at 2/4/64, where a slot holds four heavy and two
                        light beats
export_reduced          The export test at 4/128/1024
heavy                   sre_heavy alone at one operation per cycle: small key pools on
                        one bucket set, λ 2 to 32, both count modes, forwarding at every
                        distance, resets, maintenance read-back of every bucket
heavy_small             The heavy test at 2/4/64, the size of the formal harness, where
                        every key of a pool collides
heavy_saturate          Byte-mode vote+ overflow and vote- saturation at λ 32
heavy_packet_saturate   Packet-mode vote+ overflow reached with increments of 65,535
======================  ==================================================================

Sizes are written as ``HEAVY_TABLES/HEAVY_DEPTH/LIGHT_COUNTERS``.

The top-level tests are listed in the following table. Each runs with
``make test-top-<name>`` on a fixed seed.

==============================  ==================================================================
Test                            Checks
==============================  ==================================================================
smoke                           Records and queries in key mode 0, two exports
key_modes                       Every key mode and the version filter, counters
count_modes                     Packet and byte mode, lengths 0 to 65,535
heavy_rules                     Install, match, charge and eviction on a few bucket sets at λ 2,
                                4 and 32, with directed evictions opening every epoch: at least
                                four at λ = 32 in packet mode and one in every other epoch
install_flag                    Install behind a flagged lower bucket after an eviction
random_100k                     At least 100,000 records over every key and count mode, eight
                                epochs exported by command swap
hazards                         Same key 1 to 6 records apart, evicted key back 1 to 5 records
                                later, queries right behind, both count modes, λ 2 and 32
one_bucket                      Every record on one bucket set at λ 2, record accepted every cycle
light_saturation                Light counters saturated in both count modes, lost tallies
vplus_saturation_bytes          Byte-mode vote+ overflow at 2^36 bytes with about 1.05 million
                                maximum-length records
vplus_saturation_packets        Packet-mode vote+ overflow from a bucket at 2^36 - 4 written into
                                the heavy RAM macros and the model, filled exactly, then
                                overflowed 300 times: flag, light units, light saturation, the
                                vote+ saturation counter and the export
big_flow                        Byte mode at λ 32, a flow past 2^31 bytes charged without early
                                eviction, and the threshold itself
qry_saturated                   Both ports saturated for 100,000 cycles, query order, record rate
rec_idle_rate                   Query port idle, record rate over 100,000 cycles
rsp_stall                       m_axis_rsp stalled for 10,000 cycles at full record rate
query_evict                     Queries right behind an eviction, and for keys just installed,
                                matched and charged
swap_in_flight                  Command swaps with traffic in flight, key and count mode changes,
                                queries saturated
cfg_rewrite                     Timer swaps while the matrices are rewritten, armed and unarmed
cfg_commit_race                 Shadow and arm writes from 2 cycles before to 4 after a swap
export_disabled                 Timer swaps and queries with export disabled, then enabled
export_errors                   SLVERR and DECERR on data bursts and completion records
ring_full                       Full ring, deferred swaps counted once, slots freed
epoch_min_length                Timer epochs at and below the minimum epoch length
epoch_length                    Timer epochs of 8,600, 9,001 and 12,345 cycles last exactly their
                                length from commit to commit, measured at ``irq``. Epochs of
                                4,000, 2 and 1 cycles wait for the export and are counted once
swap_timer_same_cycle           A swap command carried out in the cycle of a timer request, with
                                the other bank exporting and free. It is one request, counted
                                only when it waits, and each commit is placed exactly from the
                                CLOSED read timing
swap_commit_cycle               A swap command carried out in the cycle after a timer request is
                                absorbed, and one carried out in its commit cycle waits, is
                                counted once and commits once after the export
axil_write_order                Writes with address first, data first (1 to 20 cycles apart) or
                                together, to every kind of register, with the response three
                                cycles after the later handshake and the value read back
axil_back_to_back               Runs of 40 writes and 40 reads back to back, a write run and a
                                read run at once, a read right behind each write
axil_resp_hold                  BREADY or RREADY held low for 1 to 64 cycles with the next access
                                offered, one response per access
axil_read_write_race            A read from 2 cycles before to 3 after a write of the same
                                register, in every write order: old value up to the cycle in
                                which both are carried out, new value after
axil_first_cycle                12 resets with accesses half taken or responses held, an access
                                in the first cycle after each, a reset in an export burst
axil_commit_holdoff             Shadow and arm writes aimed from 9 cycles before to 2 after the
                                rise of ``irq`` at timer commits, with the model, the generation
                                in the responses and the exports in agreement
axil_misaligned_shadow          Writes of one to three bytes into CFG_MODE, CFG_EPOCH_LEN or a
                                matrix word, aimed from 9 cycles before to 2 after the rise of
                                ``irq`` at armed timer commits. Each is answered with SLVERR and
                                leaves the arm bit and the word unchanged
ring_shutdown                   Export disabled while an epoch waits, ring registers locked and
                                rewritten, a started export finished
reset_mid_traffic               Reset during records, queries and an export burst, reset values,
                                then a full epoch
first_cycle                     Accesses in the first cycle after reset and during initialization
counters                        Every counter and interrupt cause
reset_held_valids               Reset in an export burst with a record, a query, a register
                                write and a read held valid from its first cycle. Every ready
                                and valid is low in each reset cycle, the accesses are taken in
                                the second cycle after it, the record and query when
                                initialization ends, and the next two epochs are exported
claim_latch                     Light array enable changed during an export and while an epoch
                                waits for a full ring. The setting at the slot claim decides
ring_below_two                  Slot counts of zero and one keep the ring full until export is
                                disabled, two exports follow, and a count or stride write resets
                                both ring indices
axil_wstrb                      Matrix words, mode, epoch length, interrupt enable and arm bit
                                written with every strobe pattern take the whole word
rsp_four_credits                m_axis_rsp stalled with a query on offer in every cycle. Four
                                queries are taken and a fifth is refused for 1,000 to 3,000
                                cycles, then each response handshake lets in exactly one more
                                query in a later cycle. Three rounds in packet and byte mode
                                with records flowing, responses in query order
bytes_zero_length_evict         Byte mode at λ = 32 on one bucket set. Zero-length install and
                                match, evictions of zero-vote+ entries that move no units and
                                leave the rounding tally at zero, a zero-length charge, records
                                spaced and back to back, three exported epochs
axil_ring_reset_read            RING_COUNT and SLOT_STRIDE writes with export disabled and idle,
                                PRODUCER at 1 and CONSUMER at 2 or more, and a read of either
                                index carried out in the write's cycle (old index) and 1 to 3
                                cycles after it (zero), then an export into slot 0
matrix_all_words                Every matrix word reads zero after reset, takes a distinct value
                                in a seeded order, some twice, and reads back bit for bit after
                                each write pass and each commit. Reads 0 to 3 cycles after a
                                write and right after its response, SLVERR on the 16 words past
                                the last, and random IPv6 /64 keys hashed through armed and
                                unarmed commits of two whole sets
matrix_commit_race              A matrix word due from 4 cycles before to 22 after a timer commit,
                                alone or behind an arm write carried out in the commit cycle. Due
                                2 or more cycles before, it leaves the commit unarmed, due in the
                                cycle before or in the commit cycle it is held to the cycle after,
                                and later it clears the arm bit. A read in the carry-out cycle
                                returns the old value. Every epoch is exported with all
                                sub-tables filled
accuracy_s08                    Zipf trace of skew 0.8
accuracy_s10                    Zipf trace of skew 1.0
accuracy_s12                    Zipf trace of skew 1.2
heavy_rules_lambda32_packets    heavy_rules on a second seed, on which the random stimulus alone
                                once brought no eviction at λ = 32 in packet mode
cfg_rewrite_commit_quotas       cfg_rewrite on a second seed, on which the random stimulus alone
                                once brought no commit inside a rewrite
counters_ipv4_pool              counters on a second seed, whose first flow pool is all IPv4
==============================  ==================================================================

Every top-level test compares every response and every exported slot and
completion record with the reference model, and checks the sum invariant of
both rows on every epoch exported with its light array.

The last three tests run heavy_rules, cfg_rewrite and counters on seeds on
which their random stimulus once missed a quota. Directed records and steered
arming now reach every quota by construction. Outside CI the
random and directed top-level tests ran 355 times on new seeds (24 million
records, 1.4 million responses and 3,436 exports) with no disagreement with
the reference model.

2.1 Reduced Size
----------------

A second build of the testbench runs the block at the size given by
``TB_SMALL_PARAMS`` in ``dv/tb/tests_small.mk`` (4/128/1024). The environment
takes the sizes from the testbench parameters, checks GEOMETRY and the end of
the matrix registers, and sizes the model, the slot checks and the hashes
from them. Each reduced-size test runs the body of a default-size test and
passes only on a reduced-size build, and a test written for the default size
alone stops with an error at any other size. The reduced-size tests are listed
in the following table.

==============================  ==============================================
Test                            Body
==============================  ==============================================
small_smoke                     smoke
small_count_modes               count_modes
small_random                    random_100k
small_export                    export_errors
small_first_cycle               first_cycle, initialization of 128 cycles
small_swap_in_flight            swap_in_flight
small_vplus_saturation_packets  vplus_saturation_packets
==============================  ==============================================

Every reduced-size test compares every response, slot and completion record
with the model, as at the default size.

The scoreboard places each commit of a top-level test in the cycle predicted
from the timer, the swap commands and the completion response of the other
bank, or seen through a held CLOSED read or the rise of ``irq``. Register
writes are placed by their carry-out cycle and the hold window, and the
generation is checked, not fitted. Only the commit cycle of a waiting swap, the
epoch of a record or query accepted in the two cycles before a commit, and a
shadow write in the two cycles before a waiting swap are taken from the design,
within the bounds of the specification.

3. Cover Points
===============

The cover points of the test plan are ``cover property`` statements in
``dv/tb/sre_tb_cover.sv``. Events at the ports are tracked there, and events
known only to the model (evictions, saturations) reach it as strobes from the
testbench. ``make coverage`` fails when a point of the list
``dv/tb/cover_points.txt`` has no hit. The points are listed in the following
table.

============================  ================================================  ===========================
Point                         Event                                             Hit by
============================  ================================================  ===========================
c_same_key_1 to c_same_key_5  A record whose last earlier record of the same    hazards, one_bucket and
                              key was taken 1 to 5 cycles before                others
c_evicted_key_back            The record right after an eviction carries the    hazards, one_bucket,
                              evicted key                                       query_evict
c_one_bucket_lambda2          8 or more records in a row on one bucket set at   one_bucket, hazards
                              λ = 2
c_query_evicted_key           A query for the evicted key, in the evicting      query_evict, hazards
                              record's cycle or the next
c_swap_in_flight_to_bytes     A packet-to-byte commit with records 4 or fewer   swap_in_flight
                              cycles apart across it
c_vplus_sat_packets           vote+ saturation in packet mode                   vplus_saturation_packets
c_vplus_sat_bytes             vote+ saturation in byte mode                     vplus_saturation_bytes
c_light_sat_packets           Light counter saturation in packet mode           light_saturation
c_light_sat_bytes             Light counter saturation in byte mode             light_saturation
c_ring_full_deferred          A full ring with a deferred swap                  ring_full
c_data_slverr, c_data_decerr  SLVERR or DECERR on a data burst                  export_errors
c_comp_slverr, c_comp_decerr  SLVERR or DECERR on a completion record           export_errors
c_reset_records               Reset with a record taken in the last 16 cycles   reset_mid_traffic
c_reset_queries               Reset with a query unanswered                     reset_mid_traffic
c_reset_export                Reset with a burst's data partly written          reset_mid_traffic
============================  ================================================  ===========================

The bound checkers carry more cover properties, which guard their
assertions (an eviction under the sum check, a forwarded operand, a full
FIFO). ``make coverage`` fails when any of them was never hit by the tests of
``make test``, unless ``dv/coverage_waivers.txt`` waives it with a reason. One
is waived: the full-buffer cover of sre_fifo_ram, whose only users, the export
streams, reserve room before each read.

4. Formal Proofs
================

``make formal`` runs SymbiYosys on two harnesses in ``dv/formal/``. The task
order_prove is proved by k-induction, and every other task is a bounded check
or a cover search from reset. A failed, undecided or timed-out task fails the
target.

The core harness drives sre_heavy, sre_light and sre_query at 2/4/64 with a
pool of four keys whose heavy and light indices are free constants, free
lengths, units, λ, count mode and tags, one free bank switch, and queries mixed
in, at one operation per cycle. It clears both banks through the maintenance
channel and then runs the operations against a sequential reference that
applies each operation whole in its own cycle to its own tables. Two groups
of checks can be enabled separately.

The operation checks compare every light operation and every query result,
cycle by cycle, with the reference. A tracked key keeps a ghost count, and
every response for it must be at least that count unless its counters
saturated.

The table checks read the RAM arrays of both units in place, which is
possible because every RAM of the formal size is built from flops. The
design writes a bucket 4 cycles and a light word 8 cycles after the
reference, so the harness replays the reference writes that late into a
lagged copy of the tables. In every cycle after the clear, every bucket word
(key, vote+, vote-, flag, valid and light indices) and every light word of
both banks must equal the lagged copy. Once no operation has been issued for
8 cycles, the lost-unit and rounding tallies of both banks and the counts of
evictions, vote+ saturations and light saturations must equal the reference.
Invariants 1 and 3 of the specification (section 6.4) are asserted on the
reference in every cycle, and they reach the design through the word
equality, as follows.

- Row sum (invariant 1). The reference tables start empty, and a record
  writes one bucket and at most one counter in each row. The harness asserts
  that the record changes exactly one counter of each row and that the
  change of the counter, the lost units, the rounding tally in byte mode and
  the vote+ of the written bucket adds up to the increment of the record.
  The sum therefore equals the epoch total after every step. A sum over all
  counters in every cycle is out of reach of the solver.
- Single ownership (invariant 3). No key owns more than one valid bucket of
  a bank in the reference tables in any cycle.
- Table equality. The bucket and light words of the design equal those of
  the reference, so the design satisfies invariants 1 and 3 whenever the
  pipeline is quiet.

The read-back tasks core_state and core_state_bytes of ``make formal-deep``
also read one word at a free address and bank through the maintenance port
after the drain, and compare it with the reference. Because the address is
free, a pass covers every word.

The order harness drives sre_top at 2/4/64 with free records, free queries
and tags, a free ``m_axis_rsp_tready`` and swap commands. Any query can be
picked as the first tracked query and any later one as the second, each with
a tag that no other query carries, and a third free tag is counted over all
queries. A response must belong to a held query, each tracked query leaves
exactly after every query accepted before it, the second never before the
first, at most four queries are held, a stalled response holds, and the
oldest held query has its response valid from 14 cycles after its handshake.
order_prove proves this without bound by k-induction at two-bit tags, with
lemmas that tie the ingress credits and the response FIFO to the held count.
order checks the same at full tag width to depth 40, with the whole stalled
beat and epoch numbers that never go back.

The CI tasks are listed in the following table. The times are wall-clock
seconds of single runs with two tasks at a time on a machine shared with
other jobs at a load average of 10 to 15 on 8 cores. A run of the core tasks
took 25 minutes this way.

======================  =====  =================================================  ======
Task                    Depth  Stimulus and checks                                Time
======================  =====  =================================================  ======
core_packet             26     Up to two free operations in packet mode,          558
                               operation checks
core_bytes              26     The same in byte mode. No light update is          617
                               reached, so rounding is never compared
core_reinstall          29     The DD-1 shape (F evicted by G and back behind     439
                               it) in packet mode with free lengths, λ and
                               indices, operation and table checks
core_evict_bytes        29     F, H and G on shared buckets, then queries of F    526
                               and G, in byte mode, operation and table checks
core_evict_query        29     A query for a key evicted by the record just       128
                               ahead of it, operation checks
core_cover              32     The cover statements of the core harness, both     36
                               count modes
core_reinstall_cover    29     Cover of the DD-1 re-install                       19
core_packet_cover       26     At the parameters of core_packet, a compared       24
                               response for the tracked key, found
core_bytes_cover        26     The same in byte mode                              25
core_evict_query_cover  29     At the parameters of core_evict_query, the         13
                               compared response for the evicted tracked key
core_evict_bytes_cover  29     At the parameters of core_evict_bytes, a           39
                               compared light update with rounding for an
                               eviction and for a charge, and the compared
                               response for the evicted tracked key, taken
                               from its light counters
order_prove             20     Query order by k-induction (closes at 15),         46
                               two-bit tags
order                   40     Query order at full tag width, whole stalled beat  246
                               held, epochs never go back
order_cover             64     Cover of 2, 3 and 4 held queries, the second       246
                               tracked query answered after the first, a
                               31-cycle wait and a new epoch
======================  =====  =================================================  ======

The table checks are solved by bitwuzla, which handles the 128-bit key fields
far faster than yices. All other tasks use yices.

The proofs leave the following out.

- Invariants 1 and 3 and the table equality are checked in CI, to depth 29,
  only for the two fixed shapes, one in each count mode. The tasks
  core_packet_tables and core_bytes_tables of ``make formal-deep`` check the
  tables for two free operations.
- No table task saturates a light counter, so the lost-unit tally stays zero
  wherever the row sum is checked. Light saturation is reached only by
  core_cover, which runs no table checks.
- Vote+ stays below 2^19 within these depths, so every task checks the
  unsaturated vote+ range only, and the 41-bit eviction compare of DR-6 is
  exercised only with the small products reachable there.
- No free run in CI reaches a light update. With two sub-tables a record
  goes to the light part only when both buckets of its set hold other keys,
  which takes a third record, or when its vote+ overflows, which two records
  cannot do. The units and the rounding of byte-mode light updates are
  therefore compared in CI only by core_evict_bytes, and
  core_evict_bytes_cover shows that it reaches a rounded eviction and a
  rounded charge. The only three-operation task, core_packet3 of
  ``make formal-deep``, runs in packet mode.
- The order harness gives every record the same key with zero matrices, so
  every record hits one bucket set. Export stays disabled, the only AXI4-Lite
  traffic is swap writes, and the only reset is at the start. order_prove
  holds at two-bit tags, and the full-width check and the epoch order are
  bounded at depth 40, which holds at most two queries.
- The maintenance read path is checked only by core_state and
  core_state_bytes of ``make formal-deep``.

The same properties run as concurrent assertions in simulation: forwarding
against a sequential mirror, per-operation conservation and single ownership
in the heavy and light checkers, and the ghost count and the response order
in ``dv/checkers/sre_top_checker.sv``.

