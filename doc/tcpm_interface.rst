.. ============================================================================
.. tcpm_interface.rst : TCP monitor interface specification
.. ============================================================================

==========================================
Sunrise-ES TCP Monitor Interface Specification
==========================================

1. Overview
===========

The TCP monitor is a companion block of Sunrise-ES on the same parsed-header
record stream. It needs nothing from the sketch and can be used alone. For
every TCP connection it holds, it follows the sequence and acknowledgment
numbers of both directions, reports a round-trip sample when an
acknowledgment matches a segment that it timed, and reports every
retransmission that it sees. Results leave as event beats on a 512-bit
AXI4-Stream master. Configuration, status and counters sit behind a 32-bit
AXI4-Lite slave.

The block runs on one clock (``clk``) at 384 MHz and has one synchronous,
active-low reset (``rst_n``). After initialization the record port accepts a
record in every cycle, whatever the traffic and whatever the event sink does.
The top module is ``sre_tcpm_top``.

2. Ports
========

All ports are sampled on the rising edge of ``clk``. Every bus follows the
AXI4 or AXI4-Stream valid/ready rules. A source holds valid and its payload
stable until the handshake. The ports are listed in the following table.

=========================  =========  =====  =====================================
Port                       Direction  Width  Description
=========================  =========  =====  =====================================
``clk``                    in         1      Clock
``rst_n``                  in         1      Synchronous reset, active low
``s_axis_rec_tvalid``      in         1      Record valid
``s_axis_rec_tready``      out        1      Record ready
``s_axis_rec_tdata``       in         384    Record (section 3)
``s_axis_rec_tuser``       in         96     TCP header fields (section 3.1)
``m_axis_evt_tvalid``      out        1      Event valid
``m_axis_evt_tready``      in         1      Event ready
``m_axis_evt_tdata``       out        512    Event (section 7)
``s_axil_awaddr``          in         12     AXI4-Lite write address
``s_axil_awprot``          in         3      Ignored
``s_axil_awvalid``         in         1
``s_axil_awready``         out        1
``s_axil_wdata``           in         32
``s_axil_wstrb``           in         4      Ignored, every write is a full word
``s_axil_wvalid``          in         1
``s_axil_wready``          out        1
``s_axil_bresp``           out        2      OKAY or SLVERR
``s_axil_bvalid``          out        1
``s_axil_bready``          in         1
``s_axil_araddr``          in         12     AXI4-Lite read address
``s_axil_arprot``          in         3      Ignored
``s_axil_arvalid``         in         1
``s_axil_arready``         out        1
``s_axil_rdata``           out        32
``s_axil_rresp``           out        2      OKAY or SLVERR
``s_axil_rvalid``          out        1
``s_axil_rready``          in         1
=========================  =========  =====  =====================================

2.1 Size Parameters
-------------------

``sre_tcpm_top`` has three size parameters, passed down to the units that
depend on them. The parameters are listed in the following table.

==================  =======  ===========================================================
Parameter           Default  Supported values
==================  =======  ===========================================================
``CONN_ENTRIES``    4096     Connection table entries, a power of two from 16 to 65,536
``TRACK_SLOTS``     4096     Slots per tracker bank, a power of two from 16 to 65,536
``EVT_DEPTH``       128      Event FIFO entries, a power of two from 32 to 1,024
==================  =======  ===========================================================

Any other value stops elaboration. The ports, the record, the event and the
table word layouts are the same at every size. The GEOMETRY register
(section 10.1) gives the sizes to software.

3. Records
==========

``s_axis_rec_tdata`` carries the record of the Sunrise-ES Interface
Specification, section 3, unchanged. The fields used here are listed in the
following table.

=========  ==========  ============================================================
Bits       Field       Description
=========  ==========  ============================================================
127:0      src         Source address. IPv4 addresses sit in bits 31:0.
255:128    dst         Destination address. IPv4 addresses sit in bits 159:128.
271:256    sport       Source port
287:272    dport       Destination port
295:288    proto       Protocol
315:312    version     IP version
=========  ==========  ============================================================

The length field and the reserved bits are ignored. Within an IPv4 address
field only the low 32 bits are used, and the upper 96 bits are taken as zero
everywhere in this specification, events included.

A record whose version is 4 or 6 and whose protocol is 6 is a TCP record.
Every other record is accepted, counted in the records counter and changes
nothing else, and its tuser is ignored.

3.1 TCP Fields
--------------

The TCP header fields ride on ``s_axis_rec_tuser``, as listed in the following
table. A Sunrise-ES instance on the same stream ignores tuser.

=========  ==========  ============================================================
Bits       Field       Description
=========  ==========  ============================================================
31:0       seq         Sequence number
63:32      ack         Acknowledgment number
79:64      payload     TCP payload length in bytes
87:80      flags       TCP flags in wire order
95:88      reserved    Ignored
=========  ==========  ============================================================

The flag bits are FIN (bit 80), SYN (81), RST (82), PSH (83), ACK (84), URG
(85), ECE (86) and CWR (87). Only FIN, SYN, RST and ACK are used.

3.2 Endpoints and Direction
---------------------------

An endpoint is an address and a port, compared as the 144-bit number
``{address, port}``. The canonical tuple of a record is its version, its lower
endpoint and its higher endpoint. The direction bit ``d`` of a record is 0
when its source endpoint is lower than or equal to its destination endpoint,
and 1 otherwise. Both directions of a connection therefore have the same
canonical tuple.

3.3 Segment End
---------------

The segment end of a record is ``seq + payload + SYN + FIN`` modulo 2^32,
with SYN and FIN counted as 1 when set. A record carries data when its
payload is not zero, or SYN or FIN is set.

3.4 Time
--------

The block keeps a 48-bit clock counter that reads 0 in the first cycle with
``rst_n`` high and advances by one in every cycle. The time ``t`` of a record
is the value of the counter in the cycle of its handshake on
``s_axis_rec``. Tables store the low 41 bits of a time. The age of a stored
time ``s`` seen by a record of time ``t`` is ``(t - s) mod 2^41``, so every
age below 2^41 cycles (95 minutes at 384 MHz) is judged correctly.

4. Hashes
=========

The connection hash and the slot hash are H3 hashes with fixed columns. An
H3 hash of an input vector ``x`` is the exclusive OR of the columns ``C[j]``
of every bit ``j`` of ``x`` that is set.

4.1 Connection Hash
-------------------

The input of the connection hash is the 289-bit vector listed in the
following table.

=========  =============================================================
Bits       Content
=========  =============================================================
127:0      Lower endpoint address
143:128    Lower endpoint port
271:144    Higher endpoint address
287:272    Higher endpoint port
288        1 for version 6, 0 for version 4
=========  =============================================================

The connection hash ``H`` is 32 bits wide. The connection index is
``H[log2 CONN_ENTRIES - 1:0]``, the signature is ``H[29:16]`` and the tag of a
connection is the whole of ``H``. Two connections with the same index share
one table entry, and two with the same index and signature are
indistinguishable to the monitor.

4.2 Slot Hash
-------------

The slot hash of a connection and a 32-bit value ``v`` (a segment end or an
acknowledgment number) is a 16-bit H3 hash of the 64-bit vector
``{v, H}``, with ``H`` in bits 31:0. The slot index is its low
log2 ``TRACK_SLOTS`` bits.

4.3 Columns
-----------

The columns are drawn from the 64-bit generator splitmix64 with the state
0x7463706D68617368 before the first draw. One draw adds 0x9E3779B97F4A7C15
to the state and returns ``z ^ (z >> 31)``, where
``z = (s ^ (s >> 30)) * 0xBF58476D1CE4E5B9`` followed by
``z = (z ^ (z >> 27)) * 0x94D049BB133111EB`` on the new state ``s``, all
modulo 2^64. Column ``j`` of the connection hash, for ``j`` from 0 to 288,
is the low 32 bits of draw ``j``, counting the first draw as 0. Column ``j``
of the slot hash, for ``j`` from 0 to 63, is the low 16 bits of draw
``289 + j``.

5. Connection Table
===================

The connection table holds ``CONN_ENTRIES`` direct-mapped entries, one per
connection index. Both directions of a connection live in one entry. An entry
holds the fields listed in the following table. Fields of direction ``x`` are
named with ``[x]``.

==================  ======  ================================================================
Field               Width   Meaning
==================  ======  ================================================================
valid               1       The entry holds a connection
signature           14      Signature of that connection
last                41      Time of the last tracked record of the connection
high_end[x]         32      Highest segment end sent in direction x
high_ack[x]         32      Highest acknowledgment received for the data of direction x
karn[x]             32      Karn mark of direction x
karn_active[x]      1       The Karn mark of direction x is active
data_seen[x]        1       Direction x has sent data
ack_seen[x]         1       An acknowledgment for the data of direction x was received
fin[x]              1       Direction x has sent FIN
==================  ======  ================================================================

A fresh entry has valid set, the record's signature, ``last`` equal to the
record's time and every other field zero. Initialization clears every entry.

5.1 Live Entries
----------------

An entry is live for a record of time ``t`` when all of the following hold:

- It is valid.
- Its age ``(t - last) mod 2^41`` is at most 512 times IDLE_TIMEOUT.
- It was written after the last enable, that is ``last`` is not before the
  enable time ``E`` (section 9.2). For a record of time ``t`` this is an age
  of at most ``t - E``, where ``t - E`` is taken as 2^41 - 1 when it is
  larger.

An entry holds the record's connection when it is live and its signature
equals the record's signature.

6. Record Rules
===============

A TCP record accepted while the block is enabled applies the rules below to
the entry at its connection index. Sequence numbers are compared in serial
arithmetic modulo 2^32. ``a < b`` holds when bit 31 of ``(a - b) mod 2^32``
is set, ``a > b`` means ``b < a``, and ``a >= b`` means not ``a < b``. The
direction of the record is ``d`` and the other direction is ``e``. The rules
are listed in the order in which they apply, and the state that each rule
reads is the state left by the earlier rules of the same record.

6.1 Lookup
----------

The outcome of the lookup is one of the following, tried in order.

1. **RST.** RST is set and the entry holds the connection. The entry is
   cleared to all zeros and no further rule applies.
2. **Restart.** SYN is set, ACK is clear, the entry holds the connection, and
   the record does not repeat the SYN already seen (``data_seen[d]`` set and
   the segment end equal to ``high_end[d]``). The entry is replaced by a fresh
   entry, and the record is counted as a replacement.
3. **Held.** The entry holds the connection.
4. **Install.** RST is clear, and the entry is not valid, is not live, or has
   ``fin[0]`` and ``fin[1]`` both set. The entry is replaced by a fresh entry,
   and the record is counted as an install. It is also counted as a
   replacement when the entry was valid.
5. **Untracked.** The entry is live and holds another connection. The record
   is counted as untracked and changes nothing.
6. **Ignored.** Otherwise (RST on an entry that is not live or not valid),
   the record changes nothing.

The outcomes RST, restart and held are counted as held-connection records. A
record whose outcome is restart, held or install is tracked, and the
following rules apply to it. A record that is held has its connection held
before the record. A restart or install has not, so it never yields a
round-trip sample.

6.2 Data
--------

A tracked record that carries data is a retransmission when ``data_seen[d]``
is set and ``seq < high_end[d]``. A retransmission is reported (section 7),
sets ``karn[d]`` to the ``high_end[d]`` before this record and sets
``karn_active[d]``, is not timed, and sets ``high_end[d]`` to the segment end
when ``high_end[d] < end``.

Any other data record is timed. It sets ``high_end[d]`` to its segment end
and sets ``data_seen[d]``, and its segment is inserted into tracker bank
``d`` (section 8.1).

Reordering in the network before the monitor reads as retransmission. A
segment whose first copy the monitor did not see (after initialization,
install, restart or a disable) is timed like a new segment when it starts at
or above the highest segment end seen, and reported as a retransmission
otherwise.

6.3 Acknowledgment
------------------

A tracked record with ACK set acknowledges the data of direction ``e``. The
Karn check is made first, on the state before the record: the record may
yield a sample only when its outcome is held and either ``karn_active[e]``
is clear or ``ack > karn[e]``. Then:

- When ``ack_seen[e]`` is clear or ``ack > high_ack[e]``, ``high_ack[e]``
  takes ``ack`` and ``ack_seen[e]`` is set.
- Otherwise, when ``ack`` equals ``high_ack[e]`` and the record carries no
  data, the record is counted as a duplicate acknowledgment.
- When ``karn_active[e]`` is set and ``ack >= karn[e]``, ``karn_active[e]``
  is cleared.

The record looks up ``ack`` in tracker bank ``e`` (section 8.2).

6.4 Close and Time
------------------

A tracked record with FIN set sets ``fin[d]``. Every tracked record sets
``last`` to its time. An entry whose both FIN bits are set stays held by its
connection and can be taken by another connection's install.

6.5 Disabled Block
------------------

A record accepted while the block is disabled is counted in the records
counter and, when it is a TCP record, in the TCP records counter. It changes
no table and yields no event.

7. Events
=========

Every record that has a result leaves exactly one 512-bit event beat. The
results are a retransmission (section 6.2) and a round-trip sample (section
8.2), and one record can have both. Events leave in record order. The
fields are listed in the following table. Every bit not listed is zero.

=========  ============  ==========================================================
Bits       Field         Description
=========  ============  ==========================================================
127:0      src           Source address of the record
255:128    dst           Destination address of the record
271:256    sport         Source port
287:272    dport         Destination port
291:288    version       IP version, 4 or 6
292        direction     Direction bit ``d`` of the record
293        retransmit    The record is a retransmission
294        sample        The record yields a round-trip sample
367:320    time          Time of the record
383:368    payload       Payload length of a retransmission, zero otherwise
415:384    seq           Sequence number of a retransmission, zero otherwise
447:416    acked         Segment end of a sample (the record's ``ack``), zero
                         otherwise
495:448    rtt           Round-trip time of a sample in cycles, zero otherwise
=========  ============  ==========================================================

The data of a sample flows in direction ``e``, the opposite of the record's.

7.1 Timing and Drops
--------------------

The event of a record accepted in cycle ``a`` is offered to the event FIFO in
cycle ``a + 8``. The FIFO holds ``EVT_DEPTH`` events. Its fill level in a
cycle is the number of events written in earlier cycles minus the number
transferred on ``m_axis_evt`` in earlier cycles. An event offered when the
fill level equals ``EVT_DEPTH`` is dropped and counted. With the FIFO empty
and ``m_axis_evt_tready`` high, the event is on ``m_axis_evt`` in cycle
``a + 11``, so the latency from record to event is 11 cycles. An event written
to the FIFO in cycle ``w`` is on ``m_axis_evt`` from cycle ``w + 3``, or from the
cycle after the event ahead of it leaves, whichever is later. Events leave at
one per cycle. The record port never waits for the event port.

8. Segment Tracker
==================

The tracker has two banks of ``TRACK_SLOTS`` slots. Bank ``x`` holds timed
segments of direction ``x``. A slot holds the fields listed in the following
table.

=======  ======  ============================================================
Field    Width   Meaning
=======  ======  ============================================================
valid    1       The slot holds a segment
tag      32      Tag ``H`` of the segment's connection
end      32      Segment end
time     41      Time of the record that sent the segment
=======  ======  ============================================================

A slot is live for a record of time ``t`` when it is valid, its age
``(t - time) mod 2^41`` is below 512 times SAMPLE_TIMEOUT, and it was written
after the last enable in the sense of section 5.1. Each record makes at most
one operation on each bank.

8.1 Insert
----------

A timed segment of direction ``d`` is written into bank ``d`` at the slot
index of its tag and segment end, with valid set, its tag, its segment end and
the record's time. The insert always takes the slot. When the slot was live
before the insert, the record is counted as a tracker collision.

8.2 Match
---------

A lookup of ``ack`` by a tracked record with ACK set reads bank ``e`` at the
slot index of its tag and ``ack``. It matches when the slot is live, its tag
equals the record's tag and its end equals ``ack``. A match clears the slot.
It yields a round-trip sample when the Karn check of section 6.3 allowed one,
and the sample's round-trip time is ``(t - time) mod 2^41``.

A record with data and ACK makes its insert in bank ``d`` and its lookup in
bank ``e``, so the two never meet.

9. Operation
============

9.1 Initialization
------------------

After reset an initialization engine clears every entry and every slot, one
word of each table per cycle. ``s_axis_rec_tready`` is low until it ends and
is high from cycle ``max(CONN_ENTRIES, TRACK_SLOTS)``, counting the first
cycle with ``rst_n`` high as cycle 0. The ready bit of STATUS reads 1 from
the same cycle. The AXI4-Lite slave accepts accesses from cycle 0.

9.2 Enable and Timeouts
-----------------------

A record is processed under the values of CTRL, IDLE_TIMEOUT and
SAMPLE_TIMEOUT that the registers hold in the cycle of its handshake. A write
to one of them applies from the cycle in which ``s_axil_bvalid`` rises for it,
so records accepted in that cycle see the new value and records accepted
earlier see the old one.

A write that sets the enable bit while it is clear latches the enable time
``E``, the value of the clock counter in the cycle from which the write
applies. Every entry and slot written before ``E`` reads as not live, so
state left from before a disable is never resumed, and no pass over the
tables is needed. A write that leaves the enable bit set changes nothing.

9.3 Records That Meet
---------------------

Records take effect in the order of their handshakes, one per cycle. Every
record sees each entry and each slot exactly as the records accepted before
it left them, whatever the distance between them, including a data segment
and its acknowledgment in consecutive cycles, which match with a round-trip
time of 1. The outcome is that of processing the records one at a time in
handshake order by the rules of sections 6 and 8. Two records never meet in
the same cycle.

10. Registers
=============

The registers are 32 bits wide at the byte addresses listed below. Reads of
reserved bits return zero, and writes to them are ignored. A read or write of
an address that is not listed or not word aligned returns SLVERR, and a write
to a read-only register returns SLVERR and changes nothing. A read that
returns SLVERR returns zero data.

An access runs through the steps listed in the following table. Cycle ``t``
is the cycle named in the first column.

=========================================  ==============================================
Event in cycle ``t``                       Outcome
=========================================  ==============================================
AW or W handshake                          That ready is low from ``t + 1`` until the
                                           cycle after the B handshake
First cycle with both AW and W held, the   The write is carried out in cycle ``t + 1``
cycle after the later of their handshakes  (the register holds the new value from
                                           ``t + 2``), and BVALID rises in ``t + 2``
AR handshake                               The register is read in cycle ``t + 1``, and
                                           RVALID rises in ``t + 2``. ARREADY is low from
                                           ``t + 1`` until the cycle after the R handshake.
First cycle with ``rst_n`` high            AWREADY, WREADY and ARREADY are high
=========================================  ==============================================

A read and a write of the same register carried out in the same cycle are
ordered read first.

10.1 Register Map
-----------------

The registers are listed in the following table.

======  ===================  ======  ==========================================================
Offset  Name                 Access  Description
======  ===================  ======  ==========================================================
0x000   ID                   RO      0x5443504D
0x004   VERSION              RO      0x00010000
0x008   CTRL                 RW      Bit 0 enable, reset value 0
0x00C   STATUS               RO      Bit 0 ready (initialization has ended), bit 1 enabled
0x010   IDLE_TIMEOUT         RW      Idle timeout in units of 512 cycles, reset value
                                     0x00100000
0x014   SAMPLE_TIMEOUT       RW      Sample timeout in units of 512 cycles, reset value
                                     0x00010000
0x018   GEOMETRY             RO      log2 ``CONN_ENTRIES`` 7:0, log2 ``TRACK_SLOTS`` 15:8,
                                     log2 ``EVT_DEPTH`` 23:16 (0x00070C0C at the default
                                     size)
0x100   CNT_*                RO      Counters (section 10.2)
======  ===================  ======  ==========================================================

Bits 31:1 of CTRL are reserved. At the reset values the idle timeout is
2^29 cycles (1.4 s) and the sample timeout 2^25 cycles (87 ms).

10.2 Counters
-------------

Each counter is 48 bits wide, counts from reset and wraps. Counter ``n`` has its
low word at 0x100 + 8n and its high word (bits 47:32) at 0x104 + 8n. A read of
the low word latches the high word of the same counter, and a read of the high
word returns the latched value, so software reads low word first. Each counter
has a latch of its own. A read includes every record accepted at least 16
cycles before the cycle in which it is carried out. The counters are listed in
the following table.

===  ==================  ============================================================
n    Counter             Counts
===  ==================  ============================================================
0    records             Accepted records
1    tcp_records         Accepted TCP records
2    held                Held-connection records (outcomes RST, restart and held)
3    installs            Installs
4    replacements        Installs over a valid entry, and restarts
5    untracked           Untracked records
6    samples             Round-trip samples
7    retransmissions     Retransmissions
8    dup_acks            Duplicate acknowledgments
9    collisions          Tracker collisions
10   dropped_events      Events dropped on a full FIFO
===  ==================  ============================================================

11. Reset
=========

``rst_n`` resets the whole block and all three bus interfaces. No port
accepts or offers a transfer while ``rst_n`` is low. Every ready and every
valid output is gated with ``rst_n``, so each is low from the first cycle of
a reset, although the flops behind them are cleared only at its first clock
edge. After reset every register holds its reset value, every counter and the
clock counter are zero, the block is disabled, the event FIFO is empty, and
initialization (section 9.1) starts in the first cycle with ``rst_n`` high.

The block has a single clock domain, so a reset of one domain alone is the
reset described here.

12. Limits
==========

The monitor works on what it sees. The following cases are outside what it
can tell, and tests of the ground truth exclude them:

- A retransmission whose first copy the monitor never held (after reset,
  install, restart or re-enable) is timed like a new segment, and its
  acknowledgment can yield a sample.
- Reordering before the monitor reads as retransmission.
- Two connections with the same index and signature share an entry, and two
  with the same tag can match each other's slots.
- A tuple reused after FIN in both directions whose new SYN does not reach
  the monitor is held as the old connection, so its first records are
  compared with the old sequence state.
- A segment that is only covered by a later cumulative acknowledgment never
  matches. Its slot stays until an insert takes it or it ages out.
- An age of 2^41 cycles or more is taken modulo 2^41.
- A connection whose two endpoints are equal gives direction 0 to both of
  its directions, so its acknowledgments never match its segments.
