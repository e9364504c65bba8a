.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

=====================================
Sunrise-ES Design Review
=====================================

1. Findings
===========

The plan was reviewed before design work by reviewers who worked concrete
cases through it. Each finding below was shown with a failing case and the
plan was changed as stated. The coverage column names the test or run that
shows the fix, and says so where that test is not yet written. The findings
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - DR-1
     - Both ports saturated. A query accepted into a plain skid buffer waits
       up to 16 cycles for its slot, so later records either overtake it or
       queue behind it at about 6 records in 16. A query accepted without a
       response credit lets a stalled response port block the records.
     - Serious
     - The slot limiter and the credit act at the query handshake. A query
       issues within two cycles of acceptance, and each costs the record port
       one cycle of ready.
     - Tests ``qry_saturated`` (100,000 cycles, order and rate),
       ``rec_idle_rate`` and ``rsp_stall``.
   * - DR-2
     - Byte mode, λ = 2. A 100-byte flow is evicted by a 1,500-byte record.
       The rows gain 2 units while the heavy part holds 1,500 bytes, so no
       total in bytes or units matches.
     - Serious
     - A rounding tally per bank gains ``64u - b`` for every light update of
       ``b`` bytes in ``u`` units, is exported, and the invariant is stated in
       bytes with it.
     - The top-level scoreboard checks the sum invariant of both rows on every
       epoch exported with its light array, in both count modes. The light
       checker asserts the rounding carried on every update. The formal
       tasks heavy_prove, light_prove and inv_row_sum of ``make formal``
       prove the change of the row sum made by every operation in both count
       modes, rounding included, within the limits given in section 4.7 of
       the Sunrise-ES Test Plan.
   * - DR-3
     - Timer swaps on while software rewrites the matrices. A commit after
       word 40 starts an epoch with a mix of old and new matrices.
     - Serious
     - Any shadow write clears an arm bit that software sets last. Only an
       armed commit loads the shadow set and increments the generation, and
       shadow writes are held off around the commit.
     - Tests ``cfg_rewrite``, ``cfg_commit_race`` and
       ``matrix_commit_race``.
   * - DR-4
     - Data bursts get OKAY but the completion record gets SLVERR. The
       producer index advances and software pairs a stale record with new
       data.
     - Serious
     - On a completion error the producer index stays, the epoch and slot are
       latched, a separate cause is raised, and the bank is still cleared.
     - Test ``export_errors``.
   * - DR-5
     - Every record hits one bucket set at λ = 2 in byte mode. A bypass, a
       36-bit add, a 41-bit compare and a select in one loop take about
       2.6 ns before setup.
     - Serious
     - Tests are computed at HF on forwarded data, and the deciding operation
       precomputes its successor's tests for each of its outcomes. The loop is
       selection only.
     - ``make synth`` with the heavy loop reported, test ``one_bucket`` at
       λ = 2 in both count modes, and the formal task heavy_prove, which
       proves by k-induction that the heavy pipeline decides on the word a
       sequential update would see. The one-bucket formal task of
       ``make formal-deep`` has not finished a run.
   * - DR-6
     - Byte mode, λ = 32, vote+ = 2^31 + 100. Truncated to 36 bits, λ times
       vote+ is 3,200, so three records evict a flow of 2 GiB.
     - Moderate
     - The eviction compare keeps the full 41 bits.
     - Test ``big_flow``, the heavy unit test ``heavy_saturate`` and a
       reference model self-test case. The formal tasks reach only small
       products of λ and vote+, so they do not cover this case.
   * - DR-7
     - A serial sweep needs two reads per heavy beat and eight per light beat,
       so an export takes about 32,800 cycles against the 20,000 planned.
     - Moderate
     - The sweep reads all sub-tables and both rows in parallel, clears behind
       the read, and the specification states the minimum epoch length.
     - Test ``epoch_min_length``.
   * - DR-8
     - Reset falls after an AW and 20 W beats. The master forgets the burst
       while the memory still waits for its beats.
     - Moderate
     - The reset of the block is also the reset of all bus interfaces and of
       the memory behind them.
     - Test ``reset_mid_traffic``.
   * - DR-9
     - Export disabled with timer swaps. No completion record gives the closed
       epoch's total, so later boundaries cannot be placed.
     - Moderate
     - Each commit latches the closed epoch's number and totals in registers
       and raises an epoch-closed cause.
     - Test ``export_disabled``.
   * - DR-10
     - A swap from IPv4 5-tuple in packet mode to IPv6 /64 in byte mode while
       a record waits in the merge queue. The record is filtered by the old
       mode and counted in the new bank.
     - Moderate
     - The merge queue holds raw beats. Extraction, filter and increments are
       applied after it, from the modes of the stamped bank.
     - Test ``swap_in_flight``.

2. Second Review
================

A second reading of the plan and the requirements raised the cases below. The
table gives the outcome on the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - SR-1
     - The ring is full and an epoch waits for a slot when the driver clears
       export enable and polls export busy. If enable is sampled only at the
       hand-over, the epoch waits forever and every later swap defers. If the
       driver then reprograms the ring, the waiting export can start between
       the base, count and stride writes and write to a wrong address.
     - Serious
     - Enables and ring settings are latched when a slot is claimed. Clearing
       export enable drops a waiting epoch, and a started export finishes.
       Ring registers accept writes only while export is disabled and idle,
       and answer SLVERR otherwise.
     - Test ``ring_shutdown``.

3. Findings During Design
=========================

The reference model raised the case below while it was written from the
specification. The plan was changed as stated. The finding is listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - DD-1
     - λ = 2, each key in its own buckets except that F and G share the bucket
       of sub-table 0. F installs in sub-table 0, G evicts it, and F returns
       into its empty bucket of sub-table 1 with the flag clear. The estimate
       of F is 1 for 2 records, so a flow that never saturated is
       underestimated.
     - Serious
     - An install is flagged when any of the key's buckets in a lower
       sub-table holds a set flag. Buckets never empty within an epoch, so
       the bucket a key was evicted from stays flagged.
     - Test ``install_flag`` evicts one key at λ = 2, installs a fresh key
       into an empty bucket of a higher sub-table than the flagged evictor,
       and then queries every key against the reference model. The evicted
       key does not return, so the reinstall itself is reached in the RTL
       only by the directed reinstall case of the heavy unit test at every
       distance and by the formal tasks. In ``make formal``, inv_estimate
       proves the estimate bound by k-induction, inv_estimate_cover and
       heavy_cover reach the reinstall, and core_reinstall compares every
       table word with the reference through a reinstall after eviction.
       The reference model self-test ``reinstall`` and its random runs check
       that no unsaturated flow falls short in the model.

4. Review of the Size Parameters and Register Changes
=====================================================

The size parameters, the registered AXI4-Lite readies and the exact timer
epochs changed the specification, so the changed sections were reviewed the
same way, from the requirements and the specification alone. The findings
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - CR-1
     - The arm bit is set and a CFG_MODE write is due in the cycle before a
       commit. Whether it is held, and for how long, decides whether the
       commit is armed, and a hold tied to a waiting swap could block a
       CONSUMER write that the swap itself waits for.
     - Serious
     - The hold window is the cycle before the commit and the commit cycle,
       and a held write is carried out in the cycle after the commit. A
       waiting swap holds no write.
     - Tests ``cfg_commit_race``, ``axil_commit_holdoff`` and
       ``matrix_commit_race``.
   * - CR-2
     - A CLOSED read due in the commit cycle, or near the end of the drain,
       can return either epoch's totals at an unstated time.
     - Serious
     - A CLOSED read due in the commit cycle or the 16 cycles after it is
       carried out 17 cycles after the commit. Every other read is answered
       at the fixed time given in section 11 of the Sunrise-ES Interface
       Specification.
     - Epoch unit test: a CLOSED read in the drain is carried out 17 cycles
       after the commit.
   * - CR-3
     - Low word of one counter read, then low word of another, then the high
       word of the first. A shared latch returns the wrong high word.
     - Serious
     - Each counter has a latch of its own.
     - Epoch unit test: the high word of one counter read after the low word
       of another returns its own latch.
   * - CR-4
     - A timer request meets the cycle in which the old bank becomes free. The
       commit cycle and the deferred count cannot be predicted.
     - Moderate
     - The specification gives the commit two cycles after the first free
       cycle and leaves the count at that exact cycle free. The testbench
       places epoch boundaries by observation.
     - Test ``epoch_length`` checks lengths away from the tie.
   * - CR-5
     - A command and a timer request in the same cycle while the bank is busy
       could be counted once or twice.
     - Serious
     - They count as one request.
     - Test ``swap_timer_same_cycle``, with the other bank exporting (counted
       once, one commit after the completion response) and with it free (one
       commit two cycles later, not counted).
   * - CR-6
     - A swap command carried out in the commit cycle of a timer swap could be
       absorbed, or start the next swap.
     - Serious
     - A request in the cycle after the starting request is absorbed, and one
       in the commit cycle belongs to the new epoch and waits.
     - Test ``swap_commit_cycle``. A command carried out in the cycle after
       a timer request is absorbed, and one carried out in the commit cycle
       is counted once and commits once after the export.
   * - CR-7
     - A swap command during initialization was both held without a trace and
       counted as deferred, in two sections.
     - Serious
     - It waits like a deferred swap, is counted, and commits two cycles after
       initialization ends.
     - Test ``first_cycle`` and the epoch unit test.
   * - CR-8
     - At reduced sizes with ``C`` close to ``8 B`` the export writes more
       beats than the sweep has cycles, so the default-size minimum epoch
       length does not scale.
     - Moderate
     - The export time at other sizes is stated from its beat count.
     - Reduced-size test ``small_export`` and unit test ``export_reduced``
       export at 4/128/1024, where ``C`` equals ``8 B``. No test checks the
       export time at that size.

5. Review of the RTL and the Verification
=========================================

The RTL was read against the specification for faults, hazards and paths too
long for the clock, and the verification was read for checks that could pass
wrongly. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - RR-1
     - A response and an AXI4-Lite read are held, and ``rst_n`` falls. The
       reset is synchronous, so ``m_axis_rsp_tvalid`` and ``s_axil_rvalid``
       stay high in the first cycle of the reset, which AXI forbids. The
       same holds for the other valids and ``m_axi_bready``.
     - Serious
     - Every valid and ready output is gated with ``rst_n`` in the unit that
       drives it.
     - Assertion ``a_valid_low_in_reset`` and cover
       ``c_reset_under_valid`` in the top checker. Tests
       ``reset_mid_traffic``, ``reset_held_valids`` and ``axil_first_cycle``
       assert ``rst_n`` in an export burst right after a beat that is not
       the last of its burst.
   * - RR-2
     - ``irq`` comes from a flop and rises one cycle after IRQ_PENDING,
       where the specification said it is high while IRQ_PENDING is set.
     - Minor
     - The specification states the one-cycle lag.
     - The CSR checker checks the lag.
   * - RR-3
     - A size outside the supported set (``HEAVY_DEPTH`` 128 with
       ``LIGHT_COUNTERS`` 512) elaborates, and initialization then clears
       only part of the heavy table.
     - Moderate
     - sre_top and every unit with size parameters instantiate a module
       that does not exist (``<unit>_size_not_supported``) at an unsupported
       size, so lint, synthesis and simulation stop at elaboration. The top
       checker also stops a simulation.
     - ``make size-check``, outside CI. It runs Verilator lint, slang and
       the synthesis front end on sre_top and on each unit with size
       parameters, at those of five unsupported sizes that the unit's
       parameters can express and at one supported size. Every unsupported
       size must fail with a log that names its ``_size_not_supported``
       module, and the supported size must pass.
   * - RR-4
     - The tile address, data and enable pins of the heavy and light RAMs
       are driven through the maintenance mux and the tile-row decode with no
       register at the tile boundary, and a 36-input OR of the light units
       feeds the light read enables. At full size a heavy RAM spans 16 tile
       rows and a light RAM 64. Before placement the heavy path has 0.222 ns
       of slack and the light path 0.234 ns.
     - Moderate
     - Settled for the light RAMs, which take the registered inputs of the
       RAM wrapper. Their read and write addresses, write data and per-row
       enables reach the tile pins straight from flops, with the row decode
       and the OR of the light units ahead of them. The light part gains the
       LT stage, its latency grows by one cycle to five, and its window
       gains a third far entry (W3). Open for the heavy RAMs, which are not
       changed.
     - Light forwarding by light_prove and by the light checker in every
       top-level test, with the base word taken from each window entry in
       both count modes (``c_base_w3_packets`` and ``c_base_w3_bytes``
       among them), and updates of one word 1 to 8 cycles apart in test
       ``light_window``. Mutant M65 inverts the bank compare of the W3 entry
       and runs against ``hazards``. ``make synth`` times the light unit
       with the registered pins. The heavy tile pins are timed with wires
       only at the reduced layout size, with one tile row to a RAM, and
       neither part has a completed layout at full size (known issues).
   * - RR-5
     - ``m_axi_wlast`` is unknown after reset in the netlist, because it
       comes from a data flop that is not reset.
     - Moderate
     - ``m_axi_wlast`` is known from reset on.
     - ``make gate-x``.
   * - RR-6
     - The read-select and read-valid flops of the RAM wrapper are not
       reset. A read presented in the first cycle of a reset still lands on
       ``rd_data`` after the caller has been cleared, and from power-up an
       unknown read-valid flop can load ``rd_data`` without a read.
     - Minor
     - Both flops are reset, so ``rd_data`` changes after the first edge of
       a reset only with the result of a new read.
     - The common unit test resets its RAMs in mid-traffic and checks that
       ``rd_data`` holds from the second reset edge until the next read
       result. ``make gate-x`` checks every control output from X.
   * - RR-7
     - The accuracy tests pass linear counting on the zero counts plus the
       unflagged heavy entries, where the requirement names the zero counts.
     - Serious
     - Not changed. The zero counts alone miss the 3% target, which is
       listed in the known issues.
     - Tests ``accuracy_s08``, ``accuracy_s10`` and ``accuracy_s12`` print
       both figures.
   * - RR-8
     - A cover property of a bound checker that guards an assertion (an
       eviction under the sum check) could stay unhit, and coverage still
       passed.
     - Serious
     - ``make coverage`` fails on any checker cover property never hit.
     - ``make coverage``.
   * - RR-9
     - The testbench's bucket back door reached into the RTL hierarchy
       unconditionally, so the netlist test could not build.
     - Moderate
     - The back door is left out of the netlist build and stops a test that
       needs it.
     - ``make gate-test``.
   * - RR-10
     - A failed finish step of the layout flow, a missing rst_n-to-port
       timing, failing setup paths in ``make synth``, an unknown heavy test
       name and test lists set from the environment could each pass.
     - Moderate
     - Each fails its target, and the test lists are fixed in the
       Makefile.
     - The targets named.
   * - RR-11
     - Export one epoch so that PRODUCER reads 1, clear the export enable,
       then write RING_COUNT or SLOT_STRIDE. A PRODUCER read carried out in
       the next cycle returned 1, because the ring reset left the CSR one
       cycle after the write.
     - Moderate
     - The ring reset is decoded in the cycle of the write, so both indices
       are zero from the next cycle.
     - Test ``axil_ring_reset_read``.
   * - RR-12
     - In the first cycle of a reset ``m_axi_wlast`` could be high with
       ``m_axi_wvalid`` low, and the top checker checked only the valids and
       ``m_axi_bready`` in reset, not the readies.
     - Minor
     - ``m_axi_wlast`` is gated with ``rst_n`` like the valids.
     - ``a_valid_low_in_reset`` covers every ready, valid and
       ``m_axi_wlast``, and test ``reset_held_valids`` holds every input
       valid through a reset.
   * - RR-13
     - The export's slot count, stride and light-enable registers, latched
       at a slot claim, had no reset. They steer reservations, pushes and the
       ring wrap, and were safe only because every use is masked until the
       first claim. sre_export.v also held about 680 lines of logic.
     - Minor
     - The three registers are reset. The bank sweep is a module of its own
       (sre_export_sweep).
     - The export unit tests and the top-level export tests.

6. TCP Monitor
==============

The plan of the TCP monitor was reviewed before its design work by a reviewer
who had no part in it and got only the requirements and the plan. The budgets
were recomputed and held: the IN1 add beside the endpoint compare (about
2.0 ns), the connection decision loop (about 1.6 ns), the one-stage hash and
the tile count. Each finding below was shown with a failing case, and the
plan was changed as stated before the RTL was written. The findings are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - TM-1
     - A slot holds segment end 1100 of a connection. Its acknowledgment and a
       duplicate arrive two cycles apart. With tracker forwarding two stages
       ahead of its decision, the first match frees the slot at the write
       stage while the duplicate is already past forwarding, so the duplicate
       matches again and a second sample leaves. A two-cycle round trip is
       lost the same way.
     - Serious
     - The tracker reads one stage after the connection table, so its
       forwarding sits directly before its decision, and the record at the
       decision hands its written slot to its successor.
     - Unit tests ``tcpm_track`` and ``tcpm_track_small`` (a duplicate
       acknowledgment and a data and acknowledgment pair at distances 1 to 6
       cycles, with idle cycles and other connections between), and
       top-level test ``ack_distance``.
   * - TM-2
     - The client retransmits sequence 1000 (length 500) on a record that also
       acknowledges a timed server segment. Rule 2 reports a retransmission
       and rule 5 a sample, but one event of one type per record was planned.
     - Serious
     - One event beat per record carries either result or both, with two
       flags.
     - Top-level test ``retx_with_ack``.
   * - TM-3
     - After FIN in both directions the entry is still valid. The client
       reuses its port with a SYN below the old highest segment end, which
       reads as a retransmission, and every segment up to the old end is
       reported and never timed.
     - Serious
     - A SYN without ACK on a held entry starts the connection afresh and is
       counted as a replacement, unless it repeats the SYN already seen.
     - Top-level test ``fin_reuse`` (reuse with a lower and a higher initial
       sequence number, and a repeated SYN).
   * - TM-4
     - A transfer acknowledged every second segment times about 800,000
       segments a second. The odd segments' ends never return as an
       acknowledgment, so keeping live slots drops about 91% of inserts at a
       100 ms timeout.
     - Serious
     - An insert always takes its slot, newest first, and a displaced live
       slot is counted as a tracker collision.
     - Top-level test ``traffic_bulk`` (delayed acknowledgments at full rate,
       samples and collisions reconciled with the generator).
   * - TM-5
     - The block is disabled while a connection moves 3 GB, then enabled. The
       next segment lies 2^31 or more past the stored highest end, reads as a
       retransmission, and a flood of false events follows.
     - Moderate
     - An enable latches the time, and every entry and slot written before it
       reads as not live. A held entry idle past the idle timeout also starts
       afresh.
     - Top-level test ``reenable``.
   * - TM-6
     - After a reset in loss recovery the first record of a connection is a
       retransmission. It installs the connection with no data seen, is
       timed, and its acknowledgment yields a sample.
     - Moderate
     - The specification states that a retransmission whose first copy the
       monitor never held is timed, and the ground truth applies only to
       segments whose first copy the monitor held.
     - Top-level tests ``reset_recovery`` (model comparison) and
       ``traffic_reset_recovery`` (ground truth limited as stated).

7. Review of the Matrix Port
============================

Holding both copies of the H3 matrices in the hash unit behind a 32-bit
register port (Sunrise-ES Microarchitecture, section 3.7) was reviewed
together with the plan of the TCP monitor, from the requirements and the
plans alone, by a reviewer who had no part in them, and raised no finding.
The unit port budget is reviewed in section 8. The LT stage and the W3
window entry of the light unit come from review finding RR-4 and have had no
review of their own.

8. Review of the Unit Port Budget
=================================

The crossing times of the unit port budget (Sunrise-ES Microarchitecture,
section 5) were reviewed by a reviewer who had no part in them and got the
requirements, the SDC, the flow configuration and the ports of every unit.
The reviewer measured delays in OpenSTA and hold slack on a layout in
progress. The findings are listed in the following table, with each fix as
the design stands.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - UB-1
     - ``hash_bits_reg`` in sre_hash drives ``hs_heavy_index`` through the
       2:1 mux of sre_heavy_store to the read address pins of the heavy tiles,
       which have a 50 ps hold time at BC. The heavy layout assumed the data
       changes 150 ps after the edge and the hash layout promised only
       -50 ps, so the path kept about 115 ps of hold slack in the heavy
       layout and close to none in the block. For setup, both layouts of a
       path could each use 2,084 ps of the 2,604 ps period.
     - Serious
     - Every unit-to-unit net crosses at one time in the cycle, which bounds
       the source and the sink for setup, and the source keeps its data at
       least as long as the sink assumes.
     - ``make pnr`` of every unit.
   * - UB-2
     - The tree can align the earliest leaves of all units at one corner
       only. With the tree aligned at WC, csr's leaves sit 54 ps and export's
       121 ps deeper than their BC figures, so a csr output may reach export
       66 ps after the time export assumes.
     - Moderate
     - The port delays of each unit are counted from its own reference pin
       at each corner. The crossing margins cover the drift of the
       reference pins and the top-level wire for setup, and the layout check
       asks for the rest of the drift as hold slack at WC on every
       unit-to-unit output (Sunrise-ES Microarchitecture, section 5).
     - ``make pnr`` of every unit. No top-level tree is built.
   * - UB-3
     - Source and sink meet at the boundary in the same instant, with no
       time for the top-level wire. A BUFx2 takes 110 ps into 150 um of wire
       at SS.
     - Moderate
     - The same margin. The port load stays at one pin, so the driver is not
       sized for the wire.
     - ``make pnr`` of every unit.
   * - UB-4
     - With a minimum input delay of zero against the BC latency, every sink
       pads its inputs at WC by the depth of its leaves below the BC figure.
       The light layout took 2,124 hold buffers, 340 of them on input nets.
     - Moderate
     - No latency is taken from BC. At each corner the sink assumes no
       change of its inputs until a fixed time after the edge at its
       reference pin, and the source keeps its data that long plus the BC
       alignment after the edge at its own (Sunrise-ES Microarchitecture,
       section 5).
     - ``make pnr`` of every unit.
   * - UB-5
     - The whole block times its ports from the ideal clock and a unit from
       its earliest leaf, so the two disagree on where a block port's budget
       starts.
     - Moderate
     - A unit counts a block port from the edge at its reference pin, and
       a whole block from the ideal clock, which in synthesis is the edge at
       every register leaf.
     - The SDC and the Sunrise-ES Microarchitecture (section 5).
   * - UB-6
     - The least BC leaf of sre_ingress in a layout was 69.7 ps against the
       SDC figure of 70 ps, which makes every input hold check optimistic by
       the difference.
     - Minor
     - The case cannot occur, because no figure is kept. The port delays are
       counted from a register leaf of the unit, whose arrival the timer
       takes from the final tree at each corner.
     - The layout check of ``make pnr``, which fails unless every port delay
       of the final SDC names the reference pin whose arrival it reads.
   * - UB-7
     - ``m_axi_wlast`` is gated with ``rst_n`` but the layout check did not
       time it from ``rst_n``.
     - Minor
     - The check includes it.
     - ``make pnr UNIT=sre_export``.

The counting of every port delay from a reference pin was reviewed by a
reviewer who had no part in it and got the same material, the OpenSTA
sources and a layout of sre_ingress in progress. The reviewer timed small
two-corner netlists in OpenSTA to confirm that a reference pin is followed
at each corner, for minimum and maximum delays, at inputs and outputs and
through a written and reread SDC. The findings are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - UB-8
     - With the source keeping its data 110 ps past its reference edge at
       both corners (40 ps plus the full 70 ps drift), the hold repair after
       CTS of sre_ingress found 198 unit outputs short by up to 50 ps and
       stopped at the flow's buffer limit after 589 buffers.
     - Serious
     - The source keeps its data beyond what the sink assumes only by the
       BC alignment, which the top-level tree is assumed to give. The layout
       check asks for the rest of the WC drift as slack at WC, where the
       slower cells give it (Sunrise-ES Microarchitecture, section 5).
     - ``make pnr`` of every unit. The layout check of each unit prints and
       bounds the WC slack of the paths that the drift reaches.
   * - UB-9
     - The layout check read the reference pin of the SDC only up to its
       first bracket (``credits_reg[0``), so every unit would have failed
       after a full run.
     - Serious
     - The whole braced name is read.
     - ``make pnr UNIT=sre_ingress``.
   * - UB-10
     - The 70 ps drift is taken from the least leaves of two units in clock
       tree runs, but the reference pin need not be the least leaf, deeper
       leaves deepen more, and the delay that a top-level tree adds to align
       the pins at BC deepens at WC too. Redone with those terms, the drift
       lies between -30 and +65 ps.
     - Moderate
     - The figure rests on the reference pins of the final unit layouts,
       whose arrivals at both corners are listed with the layouts
       (Sunrise-ES Microarchitecture, section 5). The known issues compare it
       with the drift of a tree of buffers.
     - None that can fail, because no top-level tree is built.
   * - UB-11
     - A block port, ``rst_n`` among them, is counted from the reference
       pin of each unit, which may lie up to the drift away from another
       unit's, so no one edge of the block counts its budget.
     - Moderate
     - The layout check asks for the WC drift less the BC alignment as
       slack at WC on setup and hold of every block port. At BC the
       reference pins are assumed to lie within the alignment (Sunrise-ES
       Microarchitecture, section 5).
     - ``make pnr`` of every unit.
   * - UB-12
     - The hold requirements of source and sink overlap by exactly the BC
       alignment and leave nothing beyond it. An output hold check takes the
       early arrival of the reference pin, some 1 ps optimistic against its
       late arrival.
     - Minor
     - None. Both are stated here.
     - None.
   * - UB-13
     - The checks of the layout read the SDC text but not that the timer
       launched from the reference pin.
     - Minor
     - The launch and capture times of one input and one output of each
       kind were recomputed by hand from the reference pin arrival on the
       final layout of sre_ingress at both corners, and agreed with OpenSTA.
     - Not repeated by ``make pnr``.
