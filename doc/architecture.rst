.. ============================================================================
.. architecture.rst : Sunrise-ES microarchitecture and unit boundaries
.. ============================================================================

=====================================
Sunrise-ES Microarchitecture
=====================================

1. Units
========

The block is built from eight units and a few shared pieces. After the
ingress merge the pipeline never stalls, so every operation leaves each stage
exactly one cycle after it entered. The units are listed in the following
table.

===============  ================================================================
Module           Function
===============  ================================================================
sre_ingress      Record skid buffer, merge queue of raw beats, query slot limiter
                 and credits, bank stamp, key extraction, filter and increments
sre_hash         Six H3 indices in one stage, shadow and active matrices,
                 matrix register port
sre_heavy        Four sub-tables per bank, write window forwarding, decision,
                 light operation, heavy half of a query, maintenance port
sre_light        Two rows per bank, word forwarding, saturating add, tallies,
                 light minimum of a query, maintenance port
sre_query        Estimate, response FIFO, credit return
sre_epoch        Bank state, timer and command swaps, deferral, drain,
                 initialization clear, per-bank configuration and totals
sre_export       Sweep of the handed-over bank, clear behind the sweep, zero
                 counts, AXI4 write master, ring, interrupt events
sre_csr          AXI4-Lite slave, shadow modes and epoch length, matrix access
                 decode, control, status, counters, interrupt
===============  ================================================================

The ingress merge queue has registered readies on both ports and holds a
head entry and one spill entry, so it also serves as the record skid buffer.

The shared pieces are sre_ram_1r1w, sre_fifo, sre_fifo_ram, sre_skid_buffer
and the header sre_defs.vh. Every array above 4,096 bits is an sre_ram_1r1w,
which tiles the fakeregfile_128x64 macro and builds smaller arrays from flops.
By default the wrapper drives the tile pins from its inputs and has a read
latency of two cycles (SRE_RAM_RD_LATENCY). With REGISTERED_INPUTS set, the
read address, write address, write data and the per-row read and write
enables reach the tile pins straight from flops, with the row decode ahead of
them, and the read latency is three cycles (SRE_RAM_RD_LATENCY_REGISTERED).
The flop form registers its inputs the same way, so the latency does not
depend on the size. The light rows use the registered inputs, and every other
RAM uses the default. In both forms a write presented in cycle ``t`` is seen
by a read presented in ``t + 1`` or later, and a read and a write of one
address presented in the same cycle return undefined data, which the caller
forwards around. The read-valid and read-select flops of the wrapper are
reset. A read presented before a reset can still land at its first clock
edge, and after that edge ``rd_data`` holds its word until the result of the
first read presented after the reset. sre_fifo_ram is a
first-word-fall-through FIFO over one, and holds the 16 beats of 512 bits that
each export stream buffers (eight tiles a stream).

2. Pipeline
===========

The stages are listed in the following table. A signal "at stage X" is the
registered output of the stage before X.

=====  ===========  =========================================================
Stage  Unit         Work
=====  ===========  =========================================================
IN0    ingress      Skid buffer, merge queue of raw beats
IN1    ingress      Bank stamp, key extraction, filter, increments
HS     hash         Six indices
HR     heavy        Read address to the four sub-tables of the stamped bank
HM     heavy        Macro output, tile mux register
HF     heavy        Window forwarding, key compares and tests
HD     heavy        Decision
HW     heavy        Bucket write, light operation register
LR     light        Read address and row decode into the tile input registers
LT     light        Tile read
LM     light        Macro output, tile mux register, window compares
LA     light        Window forwarding, saturating add, lost units, minimum
LW     light        Word write into the tile input registers, query result
                    register
QE     query        Estimate, response FIFO write
=====  ===========  =========================================================

An operation that leaves the ingress in cycle ``t`` (op outputs valid in
``t``) has its indices valid in ``t + 1``, its light operation valid in
``t + 6`` and its query result valid in ``t + 11``. The unit latencies are
named in sre_defs.vh (SRE_HEAVY_LATENCY and SRE_LIGHT_LATENCY, five cycles
each). Operations of a bank drain within SRE_DRAIN_CYCLES of the commit that
closes it, after which no stage, write window or bypass of either unit holds
an operation of that bank. Window entries age out by cycles, not by later
writes.

3. Unit Signals
===============

Signals are named from the view of the unit that drives them. Every pulse is
one cycle wide. Multi-bank vectors are indexed by bank, bank ``b`` in the slice
``[b*W +: W]``.

3.1 Ingress to Hash
-------------------

The operation bus leaving IN1 is listed in the following table. Filtered
records do not appear on it.

=====================  =====  =================================================
Signal                 Width  Description
=====================  =====  =================================================
op_valid               1      Operation valid
op_query               1      Query (1) or record (0)
op_bank                1      Stamped bank
op_key                 128    Key
op_count_mode          1      Count mode of the bank
op_lambda_log2         3      λ log2 of the bank
op_increment           16     Heavy increment
op_units               11     Light units
op_tag                 16     Query tag
=====================  =====  =================================================

The hash unit forwards the same bus one cycle later with the prefix
``hs_`` and adds ``hs_heavy_index`` (4 x 11 bits, table ``t`` at ``[11t +: 11]``)
and ``hs_light_index`` (2 x 16 bits).

3.2 Heavy to Light
------------------

The light operation leaves HW registered, with the fields listed below.

=====================  =====  =================================================
Signal                 Width  Description
=====================  =====  =================================================
lop_valid              1      Operation valid (record or query)
lop_query              1      Query
lop_update             1      Record with a light update
lop_bank               1      Stamped bank
lop_count_mode         1      Count mode
lop_index              32     Light indices, row ``r`` at ``[16r +: 16]`` (at
                              other sizes ``2 log2 C`` bits, row ``r`` at
                              ``[r log2 C +: log2 C]``)
lop_units              36     Units to add (record units or eviction units)
lop_rounding           6      ``64 · units - bytes`` in byte mode, zero otherwise
lop_tag                16     Query tag
lop_found              1      Query found its key
lop_flag               1      Flag of the found bucket
lop_vote_plus          36     vote_plus of the found bucket
=====================  =====  =================================================

For a query ``lop_index`` holds the query's own light indices, and
``lop_flag`` and ``lop_vote_plus`` are zero when ``lop_found`` is clear.
``lop_found`` is zero for records.

3.3 Light to Query
------------------

The query result leaves LW registered as ``qres_valid``, ``qres_bank``,
``qres_count_mode``, ``qres_tag``, ``qres_found``, ``qres_flag``,
``qres_vote_plus`` and ``qres_light_min`` (16 bits, in counter units). Records
do not appear on it. The query unit reads the epoch number and generation of
the bank from ``bank_epoch`` and ``bank_generation`` of the epoch manager and
returns a credit to the ingress with ``rsp_credit_return`` at each response
handshake.

3.4 Epoch Manager
-----------------

The epoch manager drives the stamp (``stamp_bank``, ``stamp_key_mode``,
``stamp_count_mode``, ``stamp_lambda_log2``), which changes at the commit edge,
and ``init_done``. ``commit`` pulses in the first cycle of the new epoch, in
which the stamp already shows the new bank. ``matrix_load`` pulses in the same
cycle for an armed commit, and the hash unit loads the shadow matrices at the
end of it, so an operation stamped before the commit is still hashed with the
old matrices while the first operation of the new epoch reaches HS with the
new ones. ``config_hold`` is high from the cycle in which a commit is decided
(at the latest the cycle before ``commit``) through the ``commit`` cycle, and
the CSR block accepts no shadow write while it is high. ``arm_clear`` pulses
with an armed commit.

The maintenance channel reaches the RAMs of both units through the epoch
manager, which multiplexes its own initialization clear with the sweep of the
export unit. Its signals are listed below.

=====================  =====  =================================================
Signal                 Width  Description
=====================  =====  =================================================
maint_bank             1      Bank of the access
maint_all_banks        1      Write both banks (initialization)
maint_heavy_rd_en      1      Read all four sub-tables at maint_rd_addr[10:0]
maint_light_rd_en      1      Read both rows at maint_rd_addr
maint_rd_addr          13     Read address
maint_heavy_wr_en      1      Write zeros to all four sub-tables
maint_light_wr_en      1      Write zeros to both rows
maint_wr_addr          13     Write address
heavy_maint_rd_data    1024   Sub-table ``t`` at ``[256t +: 256]``
light_maint_rd_data    128    Row ``r`` at ``[64r +: 64]``
=====================  =====  =================================================

Read data is valid exactly SRE_MAINT_RD_LATENCY cycles (three) after the read
enable, and a write reaches the RAM one cycle after its enable, in both units.
The heavy unit registers the maintenance requests once ahead of its RAM ports.
The light unit passes them through its port multiplexers to the input
registers of its RAMs, which take the place of that register, and delays the
bank select of the read data to match. A read and a write of the same word
issued in the same cycle return undefined data, so the export clears a word at
least one cycle after its read. The pipeline never addresses a bank while the
maintenance channel owns it. The light unit needs five cycles from an
operation of a bank at LR to a maintenance access of that bank, and one cycle
back, and the epoch manager and the export leave at least 12 and 9.

3.5 Export Hand-over
--------------------

``export_start`` pulses with ``export_bank`` and the closed epoch's number,
generation, key mode, count mode, λ log2 and totals (records, filtered,
bytes, evictions). The export unit pulses ``export_done`` once the bank is
cleared and the export, drop or failed completion has ended. The light tallies
of each bank (``light_lost0``, ``light_lost1``, ``light_rounding``, 48 bits per
bank) are read by the export unit and cleared by its ``tally_clear`` pulse.

3.6 Statistics
--------------

Each unit reports its events to the CSR block and the epoch manager as pulses:
``stat_record``, ``stat_filtered``, ``stat_query`` with ``stat_bank`` and
``stat_length`` from the ingress, ``stat_eviction`` and ``stat_vplus_sat`` with
``stat_heavy_bank`` from the heavy part, ``stat_light_sat`` from the light
part, ``stat_deferred`` from the epoch manager, and ``stat_exported``,
``stat_dropped`` and ``stat_export_error`` from the export unit.

3.7 Matrix Port
---------------

The hash unit holds both copies of the H3 matrices, shadow and active, as 32-bit
words (304 at the default size, four per column). The CSR block decodes the
matrix addresses, applies the arm rules and the commit hold-off, and passes
each matrix access to the hash unit over the register port listed in the
following table. The first four signals leave CSR flops and the read-back word
leaves a hash unit flop, so no combinational path crosses between the two
units, and no port of either carries a whole matrix.

=====================  =====  =================================================
Signal                 Width  Description
=====================  =====  =================================================
matrix_write           1      Write the shadow word at ``matrix_write_index``
matrix_write_index     9      Word index of the write
matrix_write_data      32     Word written
matrix_read_index      9      Word index of the read
matrix_read_data       32     Read-back word, registered in the hash unit
=====================  =====  =================================================

The index width (SRE_MATRIX_INDEX_W) is the same at every size. Writes and
reads have an index each, because the AXI4-Lite slave can carry out one of
each in the same cycle.

A matrix write carried out in cycle ``w`` is on the port in ``w + 1`` and held
by the shadow word from ``w + 2``. The read index is taken from ARADDR at the
address handshake, so it is on the port in the cycle ``r`` in which the read is
carried out. The hash unit registers the word at the end of ``r``, and the CSR
block returns it with RVALID in ``r + 2``, one cycle later than other
registers.
A write on the port in ``r`` to the word being read is forwarded into the
read-back word. A read therefore returns every write carried out before its
own cycle, and a write carried out in the same cycle is ordered after it. The
hash unit reads every cycle, and the CSR block takes the read-back word only
for a matrix read.

For a commit in cycle ``c`` the hash unit copies the shadow set into the active
set at the end of ``c`` (``matrix_load``). The last matrix write that the load
sees is carried out in ``c - 2`` and lands at the end of ``c - 1``. Writes due in
``c - 1`` and ``c`` are held by ``config_hold`` and carried out from ``c + 1`` on,
so no write is on the port in the load cycle and the first one after it lands
at the end of ``c + 2``.

4. Light Unit
=============

Each light row is an sre_light_row with one RAM per bank, 8,192 words of 64
bits over 64 tile rows at the default size. At that size the port
multiplexers, the row decode and the fan-out to 64 tile rows leave too little
of the cycle for the wires, so both RAMs of a row use the registered inputs
of the wrapper. The multiplexers ahead of the registers give each port to
the maintenance channel or to the pipeline, with the read port taken at LR and
the write port at LW.

4.1 Forwarding Window
---------------------

A word leaving LW in cycle ``c`` is written into the tile at the end of
``c + 1``, and an operation at LR in cycle ``s`` reads the tile in ``s + 1``.
An operation B at LR in ``s`` therefore finds the word of an earlier
operation A at LR in ``t`` in the RAM only when ``s`` is at least ``t + 5``,
and takes it from the window at the distances ``d = s - t`` from 1 to 4. The
stage that A holds while B is at LM, and the word that B takes, are listed in
the following table for each distance.

=========  ==========  ====================================================
Distance   Stage of A  Word taken by B
=========  ==========  ====================================================
1          LA          New word of A at LW, taken at the LA of B (near hit)
2          LW          LW entry, selected at LM and registered into LA
3          W2          W2 entry, selected at LM and registered into LA
4          W3          W3 entry, selected at LM and registered into LA
5 or more  Written     RAM data
=========  ==========  ====================================================

The far entries are searched youngest first (LW, then W2, then W3), and a near
hit overrides the far word. Each entry compares the bank and the word address
of the write it holds. The W3 entry is the one that meets the tile read of B
on the same clock edge, where the RAM returns undefined data. LA sees a
three-way word mux (near word, far word and RAM data) ahead of the saturating
add, so the loop through LA does not grow with the window.

4.2 Side Band and Drain
-----------------------

sre_light carries the query, tag, found, flag, vote_plus, units, rounding,
bank and count mode of each operation in registers beside the rows through
every stage from LR to LW, LT included. The query result leaves LW
registered, valid SRE_LIGHT_LATENCY cycles after the light operation, and the
tallies add the lost and rounding units of a record one cycle after its LW.

For a commit in cycle ``c`` the last operation of the closed bank is at LW in
``c + 10``, its words reach the tiles at the end of ``c + 11``, and it leaves
W3 at the end of ``c + 12``, well within SRE_DRAIN_CYCLES (16).

5. Unit Port Timing
===================

The block is laid out unit by unit, and the ports of a unit stand in for its
neighbours. Every port delay of a unit layout is counted from the clock
arrival at its reference pin, which is the clock pin of the unit's first
register leaf by name. The RAM tiles are not counted as register leaves. The
timer takes the arrival at the reference pin from the unit's own clock tree
at each corner. Any leaf would serve, because the unit's own timing counts
every other leaf from it. A whole block (sre_top or sre_tcpm_top) faces a
tree that is not known, so its ports are counted from the ideal clock, as in
synthesis.

The block is assumed to get a top-level clock tree that brings the clock to
the reference pins of all units within 10 ps of each other at BC. At WC the
trees of the units deepen by different amounts, and the reference pins are
assumed to drift apart by up to 70 ps. In the final unit layouts given in the
README, the reference pin deepens from BC to WC by between 54.6 ps (sre_csr)
and 109.9 ps (sre_export), so pins 10 ps apart at BC lie at most 65.3 ps
apart at WC. The 70 ps holds only for a top-level tree whose own delay does
not deepen from BC to WC. A tree of buffers deepens as well, which widens the
drift (design review finding UB-10).

The flow reads one SDC for both corners, so the port delays carry only the
BC alignment. The layout check asks for the rest of the drift, 60 ps, as
slack at WC on the paths that it reaches: the hold of every unit-to-unit
output and the setup and hold of every block-named port.

Ports named like the ports of the whole block (``rst_n``, ``irq``,
``s_axis_*``, ``m_axis_*``, ``s_axil_*`` and ``m_axi_*``) keep the budget of
the block ports. Every other port carries a unit-to-unit net, and sre_top
gives each such net the same port name in its source and its sink, except
the ``stamp_*`` outputs of sre_epoch, which sre_csr takes as ``active_*``.
Neither name has a crossing exception. The port
delays are listed in the following table, where the crossing time ``t`` and
the period ``T`` are counted from the edge at the reference pin.

=======================  ======================  =============
Ports                    Maximum delay           Minimum delay
=======================  ======================  =============
Block-named inputs       520 ps                  150 ps
Block-named outputs      520 ps                  50 ps
Unit-to-unit inputs      ``t`` + 100 ps          40 ps
Unit-to-unit outputs     ``T`` - ``t`` + 100 ps  -50 ps
=======================  ======================  =============

A unit-to-unit net crosses the boundary at one time in the cycle. The source
must deliver 100 ps before that time and the sink assumes arrival 100 ps
after it, so the two layouts of a path leave 200 ps of the period for the
alignment or drift of the reference pins and the top-level wire. For hold the
sink assumes that its data changes no earlier than 40 ps after the edge at
its reference pin, and the source keeps its data 50 ps after the edge at its
own, which is 40 ps plus the BC alignment. The crossing times are listed in
the following table.

==================================  ========  =====================================
Nets                                Crossing  Reason
==================================  ========  =====================================
Every other unit-to-unit net        1,302 ps  Half the period
``exp_maint_*``                     600 ps    Pass through the epoch manager in
                                              gates only, to ``maint_*``
``config_hold``, ``export_busy``    600 ps    Pass through the CSR write decode in
                                              gates only, to ``swap_cmd`` and
                                              ``ring_reset``
``maint_*``                         1,300 ps  Out of the epoch manager's mux
``swap_cmd``, ``ring_reset``        1,300 ps  Out of the CSR write decode
==================================  ========  =====================================

A net that passes through a unit in gates only thus leaves that unit 500 ps
of its own. The pass-through nets were found by tracing every input of each
unit through combinational cells to its outputs. sre_top holds no logic, so
every gate of a path sits in one unit layout or another, the ``rst_n`` gates
of the ready and valid outputs included.
