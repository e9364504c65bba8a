.. ============================================================================
.. test_plan.rst : Sunrise-ES test plan
.. ============================================================================

=====================================
Sunrise-ES Test Plan
=====================================

1. Environment
==============

The top-level testbench drives sre_top through its ports only. A record
source and a query source with random gaps, a response sink with random
ready, an AXI4-Lite driver that takes every address from the C register
header, and an AXI4 memory with random ready and response delays, a random
BID on every write response and error injection surround the block. A
transaction-level reference model in C, called over DPI-C, gets every
accepted record and query in acceptance order and every committed swap. The
scoreboard compares every response and every exported slot and completion
record with the model bit for bit, and checks the sum invariant of both rows
from the exported data on every epoch exported with its light array. A
separate exact hash map in C gives the ground truth for the accuracy figures.

Every test runs from random initial state on a fixed seed, with the bound
checkers and their assertions compiled in, and ends with a failure on any
mismatch, assertion or cycle watchdog. Every look-back of a checker, by
``$past`` and its relatives or by a delay register, either stays within one
evaluation attempt, which a reset abandons, or is used only where it lies
wholly after the last reset edge. A reset of one cycle is therefore checked
like a longer one. A few checks look across a reset on purpose. A reset
leaves the RAMs alone, so the sequential mirrors of the heavy and light RAMs
keep their words through it, and the RAM wrapper checker accepts read data
for a read presented up to the last cycle of a reset. The cover
c_reset_under_valid of the top checker looks at the cycle before a reset.

The shared pieces, the ingress, the epoch manager with the CSR block, the
export unit and the heavy part also have testbenches of their own, which
drive the unit ports directly.

2. Tests
========

The unit and model tests are listed in the following table. Each runs with
``make test-<name>``, except model-selftest, which runs with ``make
model-selftest``.

======================  ==================================================================
Test                    Checks
======================  ==================================================================
model-selftest          Reference model against cases worked by hand from the Sunrise-ES
                        Interface Specification at the default size and at 2/16/256, and
                        its sum invariant on random runs at three sizes
common                  FIFO, skid buffer and RAM wrapper against queue and array models,
                        including a tiled RAM shallower than one tile, and a reset in
                        mid-traffic after which rd_data must hold until the next read
                        result. The wrapper with registered inputs runs at 16x32,
                        128x64, 512x64, 512x100, 8192x64 and 32x256, each with reads
                        after writes at distance one and two, a same-address collision
                        and every tile row read. sre_fifo_ram is checked by its bound
                        checker in the export and top-level tests
ingress                 Merge order, query spacing and credits, key formats, record rate
epoch                   Epoch manager, CSR block and the hash unit's matrix port against
                        a cycle-exact reference of every AXI4-Lite ready and response
                        (Sunrise-ES Interface Specification, section 11), registers,
                        GEOMETRY, arming, hold window, CLOSED reads in the drain,
                        deferral, counters, and timer epochs of 1, 2, 3, 4, 139, 140,
                        141, 300 and 1,000 cycles measured from commit to commit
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
light_window                    Light updates of one word 1 to 8 cycles apart (same key, two keys
                                sharing a word, a counter crossing its maximum), idle cycles and
                                other records between, queries 0 to 8 cycles after a record, both
                                count modes. Fails unless every distance occurred in each case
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
commit_read                     One STATUS or CTRL read per armed commit, carried out in the
                                commit cycle of two command commits and three timer commits,
                                and in the cycle before and the cycle after the other two
                                command commits. Each commit cycle is confirmed by the rise of
                                ``irq``. A read in the commit cycle shows the new generation
                                and bank with the arm bit clear. An arm write carried out in
                                the first timer commit cycle reads back set after it and arms
                                the next commit. An epoch of traffic is exported at the end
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
axil_first_cycle                12 resets, the last six with an access half taken or a response
                                held, accesses offered in the first or second cycle after each,
                                then a reset in an export burst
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
reset_one_cycle                 rst_n low at exactly one edge after two exports with PRODUCER and
                                CONSUMER at 2. Every ready and valid is low in the reset cycle,
                                every register then reads its reset value, and an epoch after a
                                new bring-up is exported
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
matrix_traffic                  Random matrix writes, some twice and some past the last word,
                                and reads beside full traffic. Timer epochs with a write aimed
                                at each commit, timer epochs shorter than an export whose swaps
                                wait, and early and late command swaps. Every read-back, write
                                response and held CLOSED_EPOCH read is checked against the
                                register rules, and every response and export against the model
accuracy_s08                    Zipf trace of skew 0.8
accuracy_s10                    Zipf trace of skew 1.0
accuracy_s12                    Zipf trace of skew 1.2
heavy_rules_lambda32_packets    heavy_rules on a second seed
cfg_rewrite_commit_quotas       cfg_rewrite on a second seed
counters_ipv4_pool              counters on a second seed, whose first flow pool is all IPv4
==============================  ==================================================================

Directed records and steered arming, not the random stimulus, reach every
quota of heavy_rules, cfg_rewrite and counters, on the seeds of the last three
tests as on their own.

Outside CI, the random and directed top-level tests ran 355 times on new
seeds (24 million records, 1.4 million responses and 3,436 exports) with no
disagreement with the reference model. No make target repeats these runs,
and a test takes another seed from ``TB_SEED_<name>`` on the make command
line. Design-review finding RR-3 is covered by ``make size-check``, which
also runs outside CI.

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
FIFO). The light checker covers a base word taken from the near entry, LW,
W2, W3 and the RAM in each count mode (``c_base_<source>_<mode>``).
``make coverage`` fails when any of them was never hit by the tests of
``make test``, unless ``dv/coverage_waivers.txt`` waives it with a reason.
That file waives no cover property. The full-buffer cover of sre_fifo_ram is
never reached by the export streams, which reserve room before each read,
and is hit by the event FIFO of the TCP monitor.

4. Formal Proofs
================

``make formal`` runs SymbiYosys on five harnesses in ``dv/formal/``, all at
2/4/64. The proofs of the heavy part, the light part and their composition
start from an arbitrary state instead of a reset and a clear. The RAM arrays
hold arbitrary words, constrained only by what the specification guarantees
of a reachable table, so saturation, eviction and every λ are reachable in
the first cycle, and a free operation is issued in every cycle. These tasks
are proved without bound by k-induction, with lemmas that tie every pipeline
register to the operation it holds. The core harness starts from reset and
a clear, and its one CI task, core_reinstall, is a bounded check. A failed,
undecided or timed-out task fails the target.

4.1 Harnesses
-------------

The harnesses are listed in the following table.

=====================  ======================  ==========================================================
Harness                Units                   Stimulus and checks
=====================  ======================  ==========================================================
heavy                  sre_heavy               Free records and queries on a pool of four keys with free
                                               heavy and light indices, and bank, count mode, λ and
                                               length free per operation. The candidate set of one key
                                               in one bank is tracked against a sequential reference of
                                               the Sunrise-ES Interface Specification, section 5.1.
                                               Forwarding, writes, light operations, the heavy half of
                                               the row sum and single ownership
light                  sre_light               Free updates and queries in both banks and count modes,
                                               units up to their field maximum, with the maintenance
                                               channel. One tracked word per row RAM against a
                                               sequential reference. Forwarding, writes, saturation,
                                               both tallies, the light half of the row sum and the
                                               query minimum
inv, row sum part      sre_heavy, sre_light    Free records and queries with free keys, indices, banks
                                               and lengths, count mode and λ per bank. The change of the
                                               row sum made by every operation (section 4.2)
inv, estimate part     sre_query               sre_query behind a sequential reference of one tracked
                                               key. Every response and its estimate bound (section 4.3)
order                  sre_top                 Free records, queries, ``m_axis_rsp_tready`` and swap
                                               commands. Query order (section 4.5)
core                   sre_heavy, sre_light,   Reset, a clear of both banks through the maintenance
                       sre_query               ports, then a few operations of a pool of four keys
                                               against a sequential reference that applies each
                                               operation whole. Every light operation, query result and
                                               table word compared with the reference (section 4.6)
=====================  ======================  ==========================================================

4.2 Row Sum
-----------

Invariant 1 (Sunrise-ES Interface Specification, section 6.4) is proved as a
statement about single operations. For a bank and a row, let ``C`` be the sum
of the row's counters, ``L`` its lost tally, ``R`` the rounding tally and
``V`` the sum of vote+ over the valid buckets. The scale ``s`` is 1 in packet
mode and 64 in byte mode, and a bank holds one epoch, so every operation of a
bank carries the same count mode. The proofs establish the following, every
quantity taken modulo 2^48.

1. Heavy half (heavy_prove). Every record changes ``V`` by the vote+ change
   of the one bucket it writes, and that change plus ``s·u - r`` equals its
   increment, where ``u`` and ``r`` are the units and rounding it hands to
   the light part (both zero without an update). Vote+ overflow, eviction in
   both count modes and installs into empty buckets are included.
2. Light half (light_prove). An update of ``u`` units changes ``C + L`` of
   each row by exactly ``u``, including saturation at 255 and 65,535, and
   changes ``R`` by ``r`` in byte mode and by nothing in packet mode.
3. Glue (inv_row_sum). The light part receives exactly the units, rounding,
   bank and count mode that the heavy part handed over, in operation order.
   A zero-unit update carries no rounding, a packet-mode operation carries no
   rounding, a query changes nothing, and no bank's tallies move while none of
   its operations reaches the tally stage. With the heavy half taken as
   proved, the composed statement ``s·(ΔC + ΔL) - ΔR + ΔV = inc`` holds for
   each row and every record, where every change is taken as the pipeline
   makes it (vote+ against the bucket the decision used, the counter against
   the word the add used, the tallies against their value before the add).
4. Forwarding (heavy_prove and light_prove). The words the pipelines decide
   on and add to equal the sequential reference after all earlier operations,
   and every RAM write equals the reference's write. The changes of item 3
   are therefore changes of the stored tables.

A cleared bank has ``C = L = R = V = 0`` and zero totals. Each record adds its
increment to both sides of ``s·(C + L) - R + V = total``, and queries and
filtered records change neither side, so the statement holds after every
operation by induction over the operations of the epoch. Operations leave
every stage in order, one per cycle, so it holds for the tables once the last
operation has passed its tally stage.

The task inv_row_sum takes the heavy half at the light operation as an
assumption, because the induction would otherwise have to reach back through
the decision bypass. inv_row_sum_bmc drops the assumption and asserts the
heavy half and the composed statement together, from reset with arbitrary
RAM contents, as a bounded check.

4.3 Estimate Bound
------------------

Invariant 2 is proved in task inv_estimate on a sequential reference that
keeps only the tracked key's candidate buckets (valid bit, owner, flag and
vote+) and its two light counters in one bank, together with a ghost count of
the key's true count. The key's own records follow the rules of the Sunrise-ES
Interface Specification, section 5.1, except that a charge or an eviction may
pick either full bucket. Other keys may do to these buckets and counters
anything the rules allow: install into an empty bucket with either flag, set
the flag of a bucket they hold, evict the tracked key (which moves its units
to its counters) and add any units to either counter. Queries of the tracked
key go through sre_query with the reference's found, flag, vote+ and light
minimum, which the heavy and light proofs show to equal the design's.

The following invariants are assumed of the first state and proved for every
later one. Once the key's vote+ overflows or a counter loses units, the
bound is no longer required.

- An empty bucket holds no owner, flag or vote+, and a counter never exceeds
  its maximum.
- The key holds at most one bucket (invariant 3).
- Every candidate bucket below the one the key holds is valid.
- While the key is absent and its count is not zero, every empty candidate
  bucket has a flagged valid bucket below it. An install with a clear flag
  therefore finds the key's count nowhere else.
- The estimate (Sunrise-ES Interface Specification, section 8.1) is at least
  the ghost count.

Every response must equal the response beat of the Sunrise-ES Interface
Specification, section 8.2, formed from the reference, in query order, and its
estimate must be at least the ghost count at the query. The task closes at
depth 2. inv_estimate_cover reaches a response for the key after its eviction
by another key and its reinstall behind the flagged bucket (the case of
finding DD-1), with the estimate equal to the count.

4.4 Single Ownership
--------------------

Invariant 3 is proved by heavy_prove for the tracked key, whose indices are
free, so every candidate set is covered. It owns at most one valid bucket in
the RAM words and in the reference view that includes the write now at HW,
in every cycle. This includes the eviction of the key and its reinstall
behind the flagged bucket (finding DD-1), which heavy_cover reaches within
three cycles. inv_estimate proves the same on the reference of section 4.3.

heavy_prove cuts the precomputed sums, eviction tests and vote+ order of the
HF stage and assumes, at HD, that each equals the formula of the
specification on the bucket as the operation ahead leaves it. The five arith
tasks prove exactly these relations of sre_heavy_fetch on free inputs, in
one combinational step, so the pair is sound.

4.5 Query Order
---------------

The order harness drives sre_top at 2/4/64 with free records, free queries
and tags, a free ``m_axis_rsp_tready`` and swap commands. Any query can be
picked as the first tracked query and any later one as the second, each with
a tag that no other query carries, and a third free tag is counted over all
queries. A response must belong to a held query, each tracked query leaves
exactly after every query accepted before it, the second never before the
first, at most four queries are held, a stalled response holds, and the
oldest held query has its response valid from 15 cycles after its handshake.
order_prove proves this without bound by k-induction at two-bit tags, with
lemmas that tie the ingress credits and the response FIFO to the held count.
order checks the same at full tag width to depth 40, with the whole stalled
beat and epoch numbers that never go back.

4.6 Tasks
---------

The CI tasks are listed in the following table. The times are wall-clock
seconds of the formal stage of one ``.ci/run`` on a clean clone of 691cbcb at
``FORMAL_JOBS=6``, with the mutants running beside it. The whole stage took
633 seconds.

==================  ========  ==============  ======  =================================================
Task                Engine    Mode, depth     Time    Checks
==================  ========  ==============  ======  =================================================
heavy_prove         bitwuzla  prove, 4        633     Forwarding, writes, light operations, heavy half
                                                      of the row sum, single ownership
heavy_arith_charge  bitwuzla  bmc, 1          133     HF sums and tests of a charged bucket
heavy_arith_grow    bitwuzla  bmc, 1          34      HF sums and tests of a grown bucket
heavy_arith_plain   bitwuzla  bmc, 1          15      HF sums and tests of an untouched bucket
heavy_arith_fresh   bitwuzla  bmc, 1          13      HF sums and tests of a freshly installed bucket
heavy_arith_flags   bitwuzla  bmc, 1          14      Key match and lower flags
heavy_cover         bitwuzla  cover, 12       40      Evictions at λ 2 and 32, vote+ overflow, vote-
                                                      saturation, a flagged install, rounded evictions
                                                      and charges, the DD-1 reinstall, forwarding at
                                                      each distance
core_reinstall      bitwuzla  bmc, 29         255     Clear of both banks through the maintenance ports,
                                                      then every bucket and light word equal to the
                                                      reference through a reinstall after eviction
order               bitwuzla  bmc, 40         184     Query order at full tag width, stalled beat held,
                                                      epochs never go back
order_cover         yices     cover, 64       220     2, 3 and 4 held queries, the second tracked query
                                                      answered after the first, a 31-cycle wait and a
                                                      new epoch
light_prove         yices     prove, 4        207     Forwarding, writes, saturation, both tallies,
                                                      light half of the row sum, query minimum
light_cover         yices     cover, 12       19      Forwarding from each window entry, lost units in
                                                      both modes and across a clear, rounding, a query
                                                      at the packet maximum, a maintenance read, each
                                                      bank hand-over at its least distance
inv_row_sum         yices     prove, 4        60      Glue and the composed row sum of every operation
order_prove         yices     prove, 20       56      Query order at two-bit tags
inv_estimate        bitwuzla  prove, 2        11      Estimate bound, response beat and order
inv_row_sum_cover   yices     cover, 13       32      Records that lose units in either row, a rounded
                                                      byte-mode eviction, a vote+ overflow, a packet
                                                      eviction of more than 255 units
inv_estimate_cover  yices     cover, 24       5       Responses found with and without flag and not
                                                      found, one after the DD-1 reinstall with the
                                                      estimate equal to the count, a full FIFO
==================  ========  ==============  ======  =================================================

The core tasks start from reset and a clear and check at most two free
operations or a fixed shape of five or six. The proofs above make every check
of theirs without bound and from any reachable table, including the DD-1
reinstall, a query behind the eviction of its key and the rounded byte-mode
eviction and charge, with one exception. Their opening clear runs through the
heavy maintenance port, which heavy_prove keeps idle. core_reinstall, which
clears both banks and then compares every bucket and light word with the
reference, therefore stays in ``make formal``. The following tasks run only
in ``make formal-deep``:

- the core tasks core_packet, core_bytes, core_evict_query,
  core_evict_bytes, core_cover, core_reinstall_cover, core_packet_cover,
  core_bytes_cover, core_evict_query_cover and core_evict_bytes_cover,
  which the proofs above replace,
- the core tasks core_prefixed, core_packet3, core_mixed,
  core_packet_tables, core_bytes_tables, core_reinstall_bytes,
  core_one_bucket, core_state, core_state_bytes and core_state_cover,
- inv_row_sum_bmc (section 4.7),
- the single-mode heavy proofs heavy_prove_packets and heavy_prove_bytes,
  which heavy_prove covers.

4.7 Limits
----------

The proofs leave the following out.

- The heavy half of the row sum enters inv_row_sum as an assumption at the
  light operation. It is proved by heavy_prove on its pool of four keys, and
  the composed statement with the heavy half asserted is checked from reset
  with arbitrary RAM contents only by inv_row_sum_bmc of ``make formal-deep``,
  to depth 20, which took 1,108 seconds on its own. There the heavy half is
  checked for the operations of the first 14 cycles, three read-to-write
  windows of the heavy part, and the composed statement for those of the
  first 8.
- The row sum over a whole bank is never formed by a solver. It follows from
  the per-operation statements by the argument of section 4.2.
- inv_row_sum ties the tally clears low and keeps the maintenance port idle.
  The light proof covers both, and a bank is cleared only after its last
  operation has drained.
- The estimate bound is proved for queries only. The export carries the same
  words, and the estimate that software forms from an exported slot is not
  checked formally.
- The estimate reference keeps one bank. The other bank's operations never
  reach the tracked buckets and counters, which the heavy and light proofs
  show for their tracked words.
- The heavy maintenance port (clear and read-back) is checked formally only
  from reset, by core_reinstall and the deep core tasks (section 4.6). The
  light proof covers the light maintenance port at the least distances that
  the light unit accepts. A maintenance access of a bank comes at least five
  cycles after an operation of that bank at LR, and an operation at least
  one cycle after a maintenance access. One cycle less fails the proof in
  either direction, because at four cycles a clear takes the RAM write port
  from the update at LW, and in the same cycle an update reads its word
  before the clear lands. The epoch manager and the export unit give at
  least 12 cycles in the first direction and at least 9 in the second.
- The heavy and light proofs reset only in the first cycle.
- The order harness gives every record the same key with zero matrices, so
  every record hits one bucket set. Export stays disabled, the only AXI4-Lite
  traffic is swap writes, and the only reset is at the start. order_prove
  holds at two-bit tags, and the full-width check and the epoch order are
  bounded at depth 40, which holds at most two queries.
- Every RAM of the formal size is built from flops, so the tiled macro path
  of the RAM wrapper is covered only in simulation.

4.8 Simulation Copies
---------------------

Each property also runs as a concurrent assertion in the bound checkers,
in every unit and top-level test. The copies are listed in the following
table.

=============================  ==================  ============================================
Property                       Checker             Assertions
=============================  ==================  ============================================
Forwarding, heavy              sre_heavy_checker   a_forward_hf, a_forward_hd against a
                                                   sequential mirror kept from the RAM write
                                                   ports, a_install_fields, a_install_flag
Forwarding, light              sre_light_checker   a_forward_word, a_forward_la against a
                                                   sequential mirror
Row sum, heavy half            sre_heavy_checker   a_sum_conserved
Row sum, light half            sre_light_checker   a_sum_conserved, a_rounding_conserved
Row sum, glue                  sre_heavy_checker   a_query_no_update, a_rounding_packets,
                                                   a_rounding_zero_units
Row sum, composed              sre_top_checker     a_row_sum_record, a_row_sum_query
Estimate bound                 sre_top_checker     a_no_underestimate, a ghost count of every
                                                   key per epoch against every response
Estimate bound, its lemmas     sre_heavy_checker,  a_flag_kept, a_lower_occupied,
                               sre_light_checker   a_counters_never_fall
Response formation             sre_query_checker   a_rsp_expected
Single ownership               sre_heavy_checker   a_key_single_owner, a_written_key_single_owner
Query order                    sre_top_checker     a_rsp_order
=============================  ==================  ============================================
