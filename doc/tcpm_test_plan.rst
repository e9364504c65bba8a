.. ============================================================================
.. tcpm_test_plan.rst : TCP monitor test plan
.. ============================================================================

==========================================
Sunrise-ES TCP Monitor Test Plan
==========================================

1. Environment
==============

The top-level testbench drives sre_tcpm_top through its ports only. A record
source offers a record whenever the port took the last one, and puts noise on
the data lines while tvalid is low and in every field that the monitor
ignores (the length field, the reserved record bits, the upper 96 bits of an
IPv4 address and the reserved tuser byte). An event sink drives
``m_axis_evt_tready`` high with a set probability in each cycle, and some
tests also hold it low for bursts of random length. An AXI4-Lite master takes
the register addresses from the monitor's definitions header, draws AWPROT,
ARPROT and WSTRB at random, and delays each valid and each response ready by
up to three cycles, with either the address or the data first. One write and
one read can be in progress together.

Every test runs from random initial state, with the bound checkers and their
assertions compiled in. Only the hardest units have testbenches of their own:
the ingress with the hash, the connection table and the segment tracker. The
event unit and the CSR block are checked at the top level by their bound
checkers.

1.1 Scoreboard
--------------

A transaction-level reference model in C, called over DPI-C, gets every
accepted record, one call per record, and every register write in the cycle in
which BVALID rises for it, ahead of the record of that cycle. The scoreboard
offers the model event of a record accepted in cycle ``a`` to the event FIFO
in cycle ``a + 8`` and rebuilds the fill level from the writes and handshakes
of earlier cycles, as the Sunrise-ES TCP Monitor Interface Specification,
section 7.1, counts it. An offer at a fill level of ``EVT_DEPTH`` is a
predicted drop and is also counted by the model. Every other model event must
leave on ``m_axis_evt`` in order and equal to the model bit for bit.

No event may leave before cycle ``a + 11``. An event that found the FIFO empty
at its offer must be valid in cycle ``a + 11`` whenever tready is high in that
cycle. An event offered while the sink has been ready in every cycle since the
FIFO was last empty must also be valid in cycle ``a + 11``, so a ready sink
takes events at one per cycle. ``s_axis_rec_tready`` low in any cycle after
initialization is an error.

At the end of every test, and wherever a test checks counters on the way,
the source is held back until every record has reached the counters and
every event has left. Every counter is then read low word first and compared
with the model, and the records, TCP records and dropped events counters also
with the counts of the scoreboard. A reset clears the model and the
scoreboard, so the events of records in flight are discarded. A test passes
only with no mismatch, no assertion, no misuse reported by the model, and at
least the number of records and events that it names.

1.2 Traffic Generator and Ground Truth
--------------------------------------

The traffic tests take their records from a generator of TCP host pairs, a
discrete-event model with one tick per offered cycle. Each connection has a
one-way latency per side with optional jitter and delay spikes, a window,
delayed acknowledgments (every second in-order segment, or after 300 ticks),
fast retransmission at the third duplicate acknowledgment and a
retransmission timer from the measured round trip. Initial sequence numbers
can start just below 2^32. Connections open with SYN and close with FIN or
RST, and closed tuples are reused with either endpoint as the client. A packet
can be lost before the monitor, unseen, or after it, except the SYN that
opens a reused tuple, which always reaches the monitor. Packets of one
direction never overtake each other, so every out-of-order record comes from
loss. Records of other protocols and IP versions, some of them UDP on the
tuple of a TCP connection, are mixed in. The serial number of each record
rides in reserved record bits.

The ground truth follows every connection through the accepted records and
what the generator knows of each record (its segment, its copy number and the
segment that its acknowledgment names). It applies the record rules to its
own copy of the entries and slots and requires the following.

- Every event belongs to an accepted record by its time, tuple and
  direction.
- A record that repeats a segment whose first copy the monitor held in the
  same connection is reported as a retransmission with its sequence number
  and length. A record of new data is never reported.
- A sample comes from a live timed segment that ends at the acknowledgment
  number. No sample is raised under an active Karn mark or for a segment sent
  before a retransmission that its acknowledgment can answer.
- The round-trip time of a sample equals the difference of the handshake
  times of the data record and its acknowledgment, and is not shorter than
  twice the latency of the acknowledging side.
- Every segment that an acknowledgment names is sampled, or its missing
  sample is explained by a Karn mark, a tracker collision or its age.
- Retransmissions and samples that never left do not outnumber the dropped
  events.
- The records, TCP records, held, installs, replacements, untracked, samples,
  retransmissions and collisions counters equal the counts of the truth, and
  untracked is zero.

The limits of the Sunrise-ES TCP Monitor Interface Specification, section 12,
are kept out of the judgement as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Limit
     - Treatment
   * - Retransmission whose first copy the monitor never held
     - Never required as a retransmission. When it is timed (a pickup), its
       sample is checked like any other.
   * - Reordering before the monitor
     - A record that reads as a retransmission without an earlier copy in the
       same connection may be reported.
   * - Connections sharing an index, a signature or a tag
     - The generator gives every tuple an index of its own, and a shared index
       is an error of the truth.
   * - Tuple reused after FIN both ways without its new SYN reaching the
       monitor
     - The connection that takes over the old one's entry is not judged.
   * - Segment covered only by a later cumulative acknowledgment
     - Only segments whose end an acknowledgment names are judged.
   * - Age of 2^41 cycles or more
     - Not reached.
   * - Equal endpoints
     - Never generated.

1.3 Bound Checkers
------------------

Each checker is bound to its module in every build that contains it, unit or
top level, together with those of the shared RAM wrapper, FIFO and skid
buffer. Every look-back of a checker, by ``$past`` and its relatives or by a
delay register, either stays within one evaluation attempt, which a reset
abandons, or is used only where it lies wholly after the last reset edge. A
reset of one cycle is therefore checked like a longer one. A few checks look
across a reset on purpose. A reset leaves the RAMs alone, so the sequential
copy of the connection table keeps its words through it, and the RAM wrapper
checker accepts read data for a read presented up to the last cycle of a
reset. The cover c_reset_under_valid of the top checker looks at the cycle
before a reset. What each asserts is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Checker
     - Asserts
   * - sre_tcpm_ingress_checker
     - tready low in reset and before initialization ends and high after it.
       A record at the hash input exactly two cycles after its handshake, its
       lower endpoint not above the higher one, its segment end and data bit
       by the rules, its time equal to the clock counter of the handshake
       cycle, and the enable and bounds of that cycle.
   * - sre_tcpm_hash_checker
     - Every ``hs_`` signal equal to its ``in_`` signal of the cycle before.
       Index and signature taken from the tag, equal segment end and
       acknowledgment giving equal slots, and one tag per canonical tuple.
   * - sre_tcpm_conn_checker
     - One outcome per record. A replacement only with an install or a
       restart, data and acknowledgment results only on tracked records, a
       sample allowed only on a held lookup and never on a replacement, no
       retransmission timed, and duplicate acknowledgments only on plain
       acknowledgments. The written word (index, all zeros after RST, valid
       bit, signature and time). Initialization clearing word ``i`` in cycle
       ``i`` exactly once and ending in cycle ``CONN_ENTRIES`` with no record
       before it. The entry seen at CD (valid, live, signature match and both
       direction fields) equal to a sequential copy of the table.
   * - sre_tcpm_track_checker
     - Decisions aligned with their records, active records ``k`` cycles apart
       stamped ``k`` cycles apart, initialization writes and read indices. The
       sample, round-trip time, collision and every bank write equal to a
       sequential copy of both banks updated one record at a time.
   * - sre_tcpm_event_checker
     - Offer in the cycle of its record, with the event word rebuilt from the
       record fields. FIFO ready from the fill level of the specification, a
       drop pulse for each refused offer, tvalid and data held until taken,
       events in offer order, and an event from an empty FIFO on the stream
       exactly three cycles after its offer.
   * - sre_tcpm_csr_checker
     - Each ready high exactly while its channel is free, one response per
       access in its cycle, and BRESP, RRESP and read data against a model of
       the register map. A counter read including every record accepted 16 or
       more cycles before it and none after it, the high word latched by the
       low-word read, and ``ctl_enable`` and both bounds in every cycle.
   * - sre_tcpm_top_checker
     - Supported sizes. Every valid and ready output low in reset and every
       testbench valid low in reset. Record and event held until taken, and
       tready low before cycle ``max(CONN_ENTRIES, TRACK_SLOTS)`` and high from
       it. Event fields (reserved bits zero, at least one result, version 4 or
       6, upper IPv4 address bits zero, direction from the endpoints, fields of
       an absent result zero, round-trip time above zero and below 2^41, no
       event before its time plus 11). AXI4-Lite ready and response timing.

1.4 Seeds and Watchdogs
-----------------------

Every top-level test has a fixed seed and a cycle limit, set in
``dv/tcpm/tb/tcpm_tb.mk`` and ``dv/tcpm/tb/tests_traffic.mk``. The seed feeds a
splitmix64 generator behind every random choice of the testbench and seeds
the simulator's random initial state. The watchdog fails a run that passes its
cycle limit. Inside a test, waits for queued records, for a drain, for
STATUS.ready and for every AXI4-Lite handshake and response are bounded as
well. The unit tests run on the seed given to ``make`` (``SEED``, 1 by
default). They drive a fixed number of records and never wait on the unit, so
they cannot hang on it.

2. Tests
========

Sizes are written as ``CONN_ENTRIES/TRACK_SLOTS/EVT_DEPTH``. The default size
is 4096/4096/128. The unit and model tests are listed in the following table.
Each runs with ``make test-<name>``, except tcpm-model-selftest, which runs
with ``make tcpm-model-selftest``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 38 32

   * - Test
     - Size
     - Stimulus
     - Checks
   * - tcpm-model-selftest
     - 4096/4096, 16/16
     - Directed cases through the C interface of the model: hash columns,
       lookup outcomes, retransmission and Karn mark, duplicate
       acknowledgments, close and restart, tracker, canonical order, events,
       registers and timeouts, liveness, a shared entry and slot, counters and
       misuse.
     - Every result against the values written into the test, and the hash
       columns against an independent splitmix64 and its published outputs.
       Misuse, such as an unsupported size, is counted. The DPI prototypes of
       the simulator are compiled against the C header in C and C++.
   * - tcpm_ingress
     - One ingress into three hash units at 4096/4096, 16/65536 and 65536/16
     - 60,000 cycles with a record offered in every cycle, then 120,000 cycles
       at 75% with gaps in ``init_done`` and resets of 1 to 3 cycles, half of
       them with ``init_done`` kept high. Enable and bounds change in every
       cycle. Seven endpoint patterns (fresh, pooled, reversed, equal, same
       address, addresses one bit apart, repeated record). About 10% of the
       records are not TCP.
     - Every ingress and hash output field of every record against a
       reference written from the specification with its own H3 columns.
       tready follows reset and ``init_done``, and no record is refused at
       full rate. Minimum counts of records at each hash, of each pattern, of
       resets, and of records in the first cycle after a reset and after
       initialization.
   * - tcpm_conn, tcpm_conn_small
     - 4096 entries, 16 entries
     - Hash results of the testbench's choosing, with the testbench as CSR
       block and a clock started near the 41-bit wrap. Directed: idle ages 508
       to 516 at a timeout of one unit, an enable between two records 2 to 7
       cycles apart, a zero idle timeout. Data and its acknowledgment, a
       duplicate, a retransmission and its acknowledgment, new data behind the
       cleared Karn mark and piggybacked data, at distances 1 to 6 with idle
       cycles, other connections (one untracked on the same index) or both
       between. Close both ways, reuse with a lower and a higher ISN, a
       repeated SYN, install over a closed entry, RST and RST on a free entry.
       Random: pools of 1 to 7 indices with 1 to 3 connections each, timeouts
       of 0, 1, 2, the maximum and the reset value, gaps of 505 to 520 cycles,
       re-enables and resets under traffic, 150,000 records.
     - Every decision bit of every record against the model core in its
       cycle, every directed case against the path it was built for,
       ``conn_init_done`` from cycle ``CONN_ENTRIES`` after each reset, and no
       result in reset or on a bubble. Minimum counts of every outcome and of
       records 1 to 6 cycles behind one on the same index.
   * - tcpm_track, tcpm_track_small
     - 4096 slots, 16 slots
     - Hash results and, four cycles later, the connection decision of the
       same record from the model core, with a clock started near the 41-bit
       wrap. Directed: slot ages 509 to 515 at a timeout of one unit, slots
       written just before an enable, a zero sample timeout. Data and its
       acknowledgment, a duplicate, a retransmission and its acknowledgment,
       an insert into the freed slot, a second segment displacing the first,
       and piggybacked data and acknowledgment both ways, at distances 1 to 6
       with idle cycles, other connections or both between. A segment of
       another connection with the same end on the same slot. Random: pools
       on 1, 2, 4, 16 slots or the whole bank, resets under traffic, 150,000
       records.
     - Sample, round-trip time and collision of every record against the
       model, ``track_init_done`` from cycle ``TRACK_SLOTS`` after each reset,
       and no result in reset or on a bubble. Minimum counts of samples at
       round-trip times 1 to 6 and of operations 1 to 6 cycles behind one on
       the same slot.

The top-level tests are listed in the following table. A test marked
default runs with ``make test-tcpm-<name>``, and one marked reduced with
``make test-tcpm-small_<name>`` (section 2.1). Every top-level test also
compares every event and every counter with the model as described in
section 1.1.

.. list-table::
   :header-rows: 1
   :widths: 16 10 42 32

   * - Test
     - Size
     - Stimulus
     - Checks
   * - smoke
     - Default
     - Eight connections, half IPv6, open, send six segments in alternating
       directions with each acknowledged and records of other protocols
       between, resend the client's last byte and close.
     - One sample per segment, of the time from the data handshake to the
       acknowledgment handshake, and one retransmission per connection.
   * - random_mixed
     - Default, reduced
     - 40,000 records at full rate on 24 connections (40 at the reduced
       size), 40% IPv6, 8% not TCP, random flags, sequence and acknowledgment
       numbers near the ends already sent. The sink changes its ready rate
       and stall bursts every 500 to 4,000 cycles.
     - At least 3,000 events (1,500 at the reduced size).
   * - one_connection
     - Default
     - 15,000 records of one connection in both directions, no other
       records, varied sink.
     - Model comparison only.
   * - ack_distance
     - Default
     - Eighteen connections send a segment and its acknowledgment 1 to 6
       cycles apart, with idle cycles, records of four other connections or
       records of other protocols between, and the same acknowledgment again
       1 to 6 cycles later.
     - Exactly one sample for each segment, of a round-trip time equal to the
       distance, and none for the duplicate.
   * - retx_ack
     - Default
     - Twelve cases of a segment, its retransmission 1 to 3 cycles later and
       its acknowledgment 1 to 4 cycles after that, then a new segment and its
       acknowledgment.
     - One retransmission event, no sample for the first acknowledgment, and
       a sample of the measured time for the new segment.
   * - retx_with_ack
     - Default
     - Eight connections. The client sends sequence 1000 (500 bytes), the
       server 6500 (800 bytes), and the client resends 1000 with ACK 7300 0 to
       5 cycles later.
     - One event with both flags, sequence 1000, length 500, acknowledged end
       7300 and the time from the server segment to the resend.
   * - fin_reuse
     - Default
     - One tuple closed with FIN both ways at a highest end of 0x90000000,
       reopened with ISN 0x80001000 and then 0xA0000000 and closed each time,
       then a SYN sent twice.
     - No retransmission and one sample in each new life. One retransmission
       for the repeated SYN, no sample for its SYN-ACK and a sample for the
       last ACK.
   * - reenable
     - Default
     - An IPv6 connection advances its sequence number by 0xC0000000 in
       segments, resends and acknowledgments while the block is disabled,
       sends a segment after the enable, and resends it after a second write
       of the enable bit.
     - No event while disabled, no retransmission and one sample after the
       enable, one retransmission after the second write.
   * - reset_recovery
     - Default
     - Three rounds of four segments, the first of them acknowledged three
       times, a resend, a reset of 2 to 4 cycles 1 to 3 cycles after the
       resend, and the recovery continued after the enable.
     - Counters after each round.
   * - timeout_rewrite
     - Default
     - 40,000 records of 16 connections with 10% idle cycles and pauses of up
       to 3,000 cycles. Every 50 to 1,500 cycles a disable of 20 to 600
       cycles, an enable written while set, or a write of IDLE_TIMEOUT or
       SAMPLE_TIMEOUT (0, 1 to 6, 7 to 40 or the reset value).
     - Read-back of about a third of the timeout writes.
   * - evt_fifo_full
     - Default, reduced
     - ``m_axis_evt_tready`` held low while 10,000 resends of one segment
       arrive back to back, then 20,000 records of 8 connections with 40%
       resends into a sink that is ready in 15% of cycles.
     - 10,000 events offered and exactly 10,000 minus ``EVT_DEPTH`` dropped in
       the flood, and more drops in the second phase.
   * - reset_traffic
     - Default
     - Full-rate traffic of 32 connections reset three times for 1 to 8
       cycles, the second reset 0 to 4 cycles after a SAMPLE_TIMEOUT write
       starts. Initialization and enable after each.
     - Counters after each reset.
   * - reset_alone
     - Default
     - Three rounds of random timeout writes, a short exchange and a reset of
       1, 2 or 7 cycles with nothing in flight, then exchanges on every
       earlier connection.
     - STATUS zero, CTRL, both timeouts and every counter word at their reset
       values before initialization ends, tready rising in cycle
       ``max(CONN_ENTRIES, TRACK_SLOTS)``, and STATUS.ready after it.
   * - reset_one_cycle
     - Default
     - Eight resets of one cycle. Three in full-rate traffic of 24
       connections, the first and third with events in flight and the second
       0 to 3 cycles after a SAMPLE_TIMEOUT write starts. A fourth in the
       same traffic with events in flight. Three during initialization after
       an IDLE_TIMEOUT write, mid-way, in the last cycle and in the cycle in
       which tready would rise, each in the initialization that the reset
       before it started. A record waits on the port through these
       initializations. The last reset comes with the event FIFO full behind
       a stalled sink. Traffic after each phase.
     - A register read in cycle 0 after each reset (ID or IDLE_TIMEOUT at its
       reset value), eight resets seen by the scoreboard, counters after each
       phase, tready rising in cycle ``max(CONN_ENTRIES, TRACK_SLOTS)`` after
       the last reset, no event of the flood after the reset, and the flooded
       segment timed as new when it is sent again.
   * - first_cycle
     - Default, reduced
     - Two resets of 3 and 4 cycles with a record offered from cycle 0, a read
       of ID and a write of CTRL.enable in cycle 0, and a STATUS read carried
       out in the last cycle of initialization in one pass and in the cycle
       after it in the other.
     - AR, AW and W handshakes in cycle 0, the ID value, CTRL reading 1,
       STATUS without and then with the ready bit, and the first record taken
       in cycle ``max(CONN_ENTRIES, TRACK_SLOTS)``.
   * - registers
     - Default, reduced
     - Reset values, four bit patterns in both timeouts, CTRL with its reserved
       bits written, reads and writes of seven unmapped and seven misaligned
       addresses, writes to eight read-only addresses, a read of IDLE_TIMEOUT
       carried out in the cycle of a write to it, then traffic of six
       connections at timeouts of 2 and 1.
     - ID, VERSION, GEOMETRY, reset values and read-back, SLVERR with zero
       data, nothing changed by a refused write, the old value for the read
       in the write's cycle, and the records and TCP records counters read
       word by word against the model.
   * - entry_replace
     - Reduced
     - Two connections on one entry at an idle timeout of 1. SYNs of the
       second 1, 512 and 513 cycles after the last record of the first, FIN
       both ways and the first back, RST, the second installing, and an RST
       of the first on the second's entry.
     - The 513-cycle spacing, no retransmission reported for the second's
       SYN, and a sample for each new handshake.
   * - collision_ageout
     - Reduced
     - A sample timeout of 1. A segment displaced on its slot by a later one
       of its own connection, one displaced by a segment of another
       connection, and acknowledgments at ages 511 and 512.
     - No sample for a displaced segment, a sample for the displacing one, a
       sample of 511 cycles at age 511 and none at 512.
   * - traffic_bulk
     - Default
     - Twelve one-way transfers of 2 to 8 MB with every connection delaying
       its acknowledgments, latencies of 20 to 120 cycles, windows of 24 to
       48 segments, half of the directions starting within 4,000,000 below
       the wrap, a sink that is always ready, 150,000 cycles.
     - Ground truth, at most 2,000 idle record cycles, and at least 35,000
       samples, 35,000 named segments and 30,000 collisions.
   * - traffic_mixed
     - Default
     - Forty short connections with data both ways, 1% loss on each side of
       the monitor, wrap, RST, tuple reuse, a few connections between two
       ports of one host, 8% other records, a sink that is ready in 60% of
       cycles with stall bursts of up to 150 cycles, 150,000 cycles.
     - Ground truth, and at least 40,000 samples and 1,000 retransmissions.
   * - traffic_karn_wrap
     - Default
     - Sixteen connections that all start within 30,000 below the wrap,
       jitter, delay spikes of 200 to 600 cycles and a short retransmission
       timeout, so many timeouts are spurious. Loss after the monitor, a sink
       that is ready in 80% of cycles.
     - Ground truth, and at least 5,000 blocked acknowledgments, 500 of them
       numerically above a mark set across the wrap, and 8,000 samples after
       a cleared mark.
   * - traffic_reset_recovery
     - Default
     - Forty lossy connections reset three times 30,000 cycles apart, with
       256 cycles of traffic unseen after each reset.
     - Ground truth, at least 20 timed pickups and 2 samples of them, and an
       ID read in cycle 0 after each reset.

2.1 Reduced Size
----------------

A second build of the testbench runs the block at 16/32/32, set by
``TCPM_TB_SMALL_PARAMS`` in ``dv/tcpm/tb/tcpm_tb.mk``. At this size a few
connections already share entries and slots, so untracked records, installs
over live entries of other connections and tracker collisions are frequent,
the event FIFO holds only 32 events, and initialization ends in cycle 32
with the tracker, after the connection table has finished.
The environment takes the sizes from the testbench parameters and sizes the
model, the initialization wait and the expected GEOMETRY from them. A test
named ``small_<name>`` runs the body of ``<name>`` and stops with an error on
a default-size build. The reduced-size tests are small_random_mixed,
small_entry_replace, small_collision_ageout, small_evt_fifo_full,
small_first_cycle and small_registers.

The traffic tests run at the default size only, because the generator gives
every tuple a connection index of its own.

3. Cover Points
===============

The cover points of the test plan are ``cover property`` statements in
``dv/tcpm/tb/sre_tcpm_tb_cover.sv``. Events at the ports are tracked there,
and outcomes known only to the model or the scoreboard reach it as strobes.
``make coverage`` fails when a point of the list
``dv/tcpm/tb/cover_points.txt`` has no hit. The points are listed in the
following table, with the tests whose stimulus is built to reach them.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Point
     - Event
     - Aimed at by
   * - c_tcpm_rtt_1 to c_tcpm_rtt_6
     - An event with a round-trip sample of 1 to 6 cycles taken on
       ``m_axis_evt``
     - ack_distance
   * - c_tcpm_retx_and_sample
     - An event with both the retransmission and the sample flag
     - retx_with_ack
   * - c_tcpm_restart
     - A replacement without an install (a restart)
     - fin_reuse
   * - c_tcpm_replace
     - An install over a valid entry
     - reenable, small_entry_replace
   * - c_tcpm_untracked
     - An untracked record
     - small_entry_replace, small_random_mixed
   * - c_tcpm_dup_ack
     - A duplicate acknowledgment
     - ack_distance, reset_recovery
   * - c_tcpm_collision
     - A tracker collision
     - small_collision_ageout, traffic_bulk
   * - c_tcpm_disabled_tcp
     - A TCP record accepted while CTRL.enable is clear
     - reenable, timeout_rewrite
   * - c_tcpm_fifo_full
     - A fill level of ``EVT_DEPTH``
     - evt_fifo_full, small_evt_fifo_full
   * - c_tcpm_event_drop
     - A predicted drop
     - evt_fifo_full, small_evt_fifo_full
   * - c_tcpm_latency_checked
     - An event checked for the 11-cycle latency from an empty FIFO
     - smoke and most others
   * - c_tcpm_write_under_traffic
     - A register write applied 1 or 2 cycles after a record handshake
     - timeout_rewrite
   * - c_tcpm_record_at_init
     - A record accepted in cycle ``max(CONN_ENTRIES, TRACK_SLOTS)``
     - first_cycle, small_first_cycle
   * - c_tcpm_axil_first_cycle
     - An AW or AR handshake in cycle 0 after reset
     - first_cycle, reset_one_cycle, traffic_reset_recovery
   * - c_tcpm_reset_records
     - A reset within 16 cycles of a record handshake
     - reset_traffic, reset_one_cycle, reset_recovery
   * - c_tcpm_reset_traffic
     - A reset with a record of the last 16 cycles or an event still held in
       the scoreboard
     - reset_traffic, reset_one_cycle, reset_recovery

4. Review Findings
==================

The findings of the review of the monitor's plan (Sunrise-ES Design Review,
section 6) are covered by the tests listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Id
     - Tests
     - How the case is reached
   * - TM-1
     - tcpm_track, tcpm_track_small, ack_distance
     - A segment and its acknowledgment, and the same acknowledgment again,
       at distances of 1 to 6 cycles with idle cycles or other connections
       between. The duplicate must find the slot freed and raise no second
       sample, and a resend followed by its acknowledgment must not be timed.
   * - TM-2
     - retx_with_ack
     - The failing case itself, on eight connections, with one event carrying
       both results.
   * - TM-3
     - fin_reuse
     - Reuse after FIN both ways with a lower and a higher ISN, and a repeated
       SYN.
   * - TM-4
     - traffic_bulk
     - Delayed acknowledgments at full rate. The truth predicts every
       collision from its own copy of the slots, and every named segment must
       be sampled or lost to a collision, a Karn mark or its age.
   * - TM-5
     - reenable
     - A connection advances its sequence number by 0xC0000000 while the
       block is disabled, and its next segment after the enable is timed and
       not reported.
   * - TM-6
     - reset_recovery, traffic_reset_recovery
     - A reset in loss recovery, compared with the model, and lossy traffic
       reset three times with the truth limited to segments whose first copy
       the monitor held.

The second half of the fix of TM-5, an entry idle past the idle timeout
starting afresh, is reached by the idle-age cases of tcpm_conn and by
small_entry_replace, not by reenable.

5. What Is Not Covered
======================

No formal proof of the monitor has been written, and the monitor has not been
through layout. Ordering, exclusive use of an entry or a slot and the
forwarding are checked only in simulation, against the sequential copies of
the connection table and tracker checkers.

The tests leave the following rules of the Sunrise-ES TCP Monitor Interface
Specification, sections 6 to 10, unexercised or only partly exercised.

- No counter reaches 2^32 (section 10.2), so every high word reads zero. The
  latch of the high word, the separate latch of each counter and the 48-bit
  wrap are asserted by the CSR checker but never seen with a value that
  could show a fault.
- Counters are read only after a drain. The rule that a read includes every
  record accepted at least 16 cycles before it (section 10.2) is asserted but
  never exercised with records in flight.
- Ages that cross the 41-bit wrap of the stored times (sections 5.1 and 8)
  are reached only in tcpm_conn and tcpm_track. Top-level runs start the
  clock counter at zero and stay far below 2^41.
- The AXI4-Lite master delays each valid and response ready by at most three
  cycles, so the access timing of section 10 is not run with longer gaps
  between address and data or longer response stalls.

At the top level no master drives a valid during reset (the top checker
asserts that the testbench drops them), so the gating of the readies in reset
is asserted but never met by a waiting transfer. Only tcpm_ingress holds a
record across its resets.
