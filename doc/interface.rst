.. ============================================================================
.. interface.rst : Sunrise-ES interface specification
.. ============================================================================

=====================================
Sunrise-ES Interface Specification
=====================================

1. Overview
===========

Sunrise-ES is an elastic flow-size sketch for the parsed-header stream of a
router. Every accepted record updates a heavy part of four hash sub-tables with
2,048 buckets each, backed by a light part of two rows of 65,536 saturating
counters. Point queries are answered in order with the traffic. The state of
one epoch is held in one of two banks, and a closed epoch is exported by DMA
into a ring of slots in host memory while traffic continues into the other
bank.

The block runs on one clock (``clk``) at 384 MHz and has one synchronous,
active-low reset (``rst_n``). After reset and initialization the record port
accepts one record per cycle.

2. Ports
========

All ports are sampled on the rising edge of ``clk``. Every bus follows the
AXI4 or AXI4-Stream valid/ready rules. A source holds valid and its payload
stable until the handshake, and ready may depend on valid. The ports are listed
in the following table.

=========================  =========  =====  =====================================
Port                       Direction  Width  Description
=========================  =========  =====  =====================================
``clk``                    in         1      Clock
``rst_n``                  in         1      Synchronous reset, active low
``s_axis_rec_tvalid``      in         1      Record valid
``s_axis_rec_tready``      out        1      Record ready
``s_axis_rec_tdata``       in         384    Record (section 3)
``s_axis_qry_tvalid``      in         1      Query valid
``s_axis_qry_tready``      out        1      Query ready
``s_axis_qry_tdata``       in         144    Query (section 8)
``m_axis_rsp_tvalid``      out        1      Response valid
``m_axis_rsp_tready``      in         1      Response ready
``m_axis_rsp_tdata``       out        128    Response (section 8)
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
``m_axi_awid``             out        4      Always zero
``m_axi_awaddr``           out        64
``m_axi_awlen``            out        8      Beats minus one, at most 63
``m_axi_awsize``           out        3      Always 6 (64 bytes)
``m_axi_awburst``          out        2      Always INCR (1)
``m_axi_awlock``           out        1      Always zero
``m_axi_awcache``          out        4      Always 0011 (bufferable, modifiable)
``m_axi_awprot``           out        3      Always zero
``m_axi_awvalid``          out        1
``m_axi_awready``          in         1
``m_axi_wdata``            out        512
``m_axi_wstrb``            out        64     Always all ones
``m_axi_wlast``            out        1
``m_axi_wvalid``           out        1
``m_axi_wready``           in         1
``m_axi_bid``              in         4      Ignored
``m_axi_bresp``            in         2
``m_axi_bvalid``           in         1
``m_axi_bready``           out        1
``irq``                    out        1      Level interrupt (section 11.4)
=========================  =========  =====  =====================================

The AXI4-Lite slave drives AWREADY, WREADY and ARREADY from flops, so no
``s_axil`` output depends combinationally on an ``s_axil`` input. It holds one
write and one read at a time. AWREADY is high while no write address is held,
WREADY while no write data is held, and ARREADY while no read is held. Address
and data of a write are taken in either order or in the same cycle, and the
write is carried out once both are held. Every address is answered, including
the unmapped ones, so an access never hangs. The timing of an access and the
order of a read and a write that meet are given in section 11. The AXI4
master has no read channels.

2.1 Size Parameters
-------------------

``sre_top`` has three size parameters, passed down to every unit that depends
on them. Their defaults are the sizes used everywhere else in this
specification. The parameters are listed in the following table.

==================  =======  ============================================================
Parameter           Default  Supported values
==================  =======  ============================================================
``HEAVY_TABLES``    4        2 or 4 sub-tables per bank
``HEAVY_DEPTH``     2048     Buckets per sub-table, a power of two from 4 to 2,048
``LIGHT_COUNTERS``  65536    8-bit counters per light row, a power of two from 64 to
                             65,536, and at least 8 times ``HEAVY_DEPTH``
==================  =======  ============================================================

Any other combination stops the elaboration of ``sre_top`` in simulation,
lint and synthesis.

The quantities that follow from the sizes are listed in the following table,
with ``T`` = ``HEAVY_TABLES``, ``B`` = ``HEAVY_DEPTH`` and ``C`` =
``LIGHT_COUNTERS``.

==========================  ===============================  ================
Quantity                    Value                            Default
==========================  ===============================  ================
Heavy index width           log2 ``B``                       11
Light index width           log2 ``C``                       16
Light words per row         ``C`` / 8                        8,192
Hash columns                ``T`` log2 ``B`` + 2 log2 ``C``  76
Matrix words                4 per hash column                304
Heavy area of a slot        32 ``T B`` bytes                 256 KiB
Light area of a slot        2 ``C`` bytes                    128 KiB
Initialization              ``C`` / 8 cycles                 8,192
==========================  ===============================  ================

The ports, the record, query and response formats, the bucket word and the
completion record are the same at every size. Light indices narrower than 16
bits sit in the low bits of their bucket fields, and the upper bits are zero.
The GEOMETRY register (section 11.1) gives the sizes to software. The matrix
registers end at the last word of the last hash column, and every later
address up to 0x8BC returns SLVERR.

Sizes other than the default are used by the layout flow, the formal harness
and some of the unit and top-level tests, which the test plan names.

3. Records
==========

A record is one 384-bit beat. Bits are numbered from the least significant bit
of ``s_axis_rec_tdata``. The fields are listed in the following table.

=========  ==========  ============================================================
Bits       Field       Description
=========  ==========  ============================================================
127:0      src         Source address. IPv4 addresses sit in bits 31:0.
255:128    dst         Destination address. IPv4 addresses sit in bits 159:128.
271:256    sport       Source port
287:272    dport       Destination port
295:288    proto       Protocol
311:296    length      Packet length in bytes
315:312    version     IP version, 4 or 6
383:316    reserved    Ignored
=========  ==========  ============================================================

Within an IPv4 address field only the low 32 bits are used, and the upper 96
bits are ignored. A length of zero is legal and counts zero bytes.

3.1 Keys
--------

The key is 128 bits wide and is formed by the key mode of the record's epoch.
The four key modes are listed in the following table, where ``{a, b}`` places
``a`` in the upper bits.

====  ===================  =======================================================  =================
Code  Key mode             Key                                                      Counted versions
====  ===================  =======================================================  =================
0     IPv4 5-tuple         ``{24'h0, proto, dport, sport, dst[31:0], src[31:0]}``   4
1     IPv6 /64 pair        ``{dst[127:64], src[127:64]}``                           6
2     Source address       ``src`` for version 6, ``{80'h0, 16'hFFFF, src[31:0]}``  4 and 6
                           for version 4
3     Destination address  Same as source mode with ``dst``                         4 and 6
====  ===================  =======================================================  =================

A record whose version is not counted by its epoch's key mode is filtered.
Versions other than 4 and 6 are always filtered. A filtered record is accepted
at the port, counted in the filtered total of its epoch and in the filtered
counter, and changes no sketch state.

3.2 Increments
--------------

Every record that is not filtered carries a heavy increment and a number of
light units, which depend on the count mode of its epoch as listed in the
following table.

==========  ==========  ================  ======================
Code        Count mode  Heavy increment   Light units
==========  ==========  ================  ======================
0           Packets     1                 1
1           Bytes       ``length``        ceil(``length`` / 64)
==========  ==========  ================  ======================

In byte mode the light counters count 64-byte units, and every light update
that carries ``b`` bytes as ``u = ceil(b / 64)`` units adds ``64u - b`` to the
rounding tally of the bank (section 6.3).

4. Ordering
===========

Records and queries are ordered by the cycle of their handshake. A query is
evaluated after every record accepted in an earlier cycle and before every
record accepted in a later cycle. A record and a query accepted in the same
cycle are ordered record first.

``s_axis_qry_tready`` is high exactly when all of the following hold:

- Initialization has ended (section 9.1).
- At least 16 cycles separate this handshake from the previous query
  handshake, so a query accepted in cycle ``t`` allows the next one in cycle
  ``t + 16`` at the earliest.
- One of the four response credits is free. A credit is taken at the query
  handshake and returned at the handshake of its response on ``m_axis_rsp``.

``s_axis_rec_tready`` is high whenever initialization has ended and the
internal merge queue has room. Each accepted query costs the record port at
most one cycle of ready, so the record port accepts a record in every cycle
while the query port is idle, and in at least 15 of every 16 cycles while it
is saturated. A stalled ``m_axis_rsp`` withholds only query credits and never
the record port.

5. Heavy Part
=============

Each bank has four sub-tables of 2,048 buckets. Sub-table ``t`` of a key is
addressed by heavy index ``t`` (section 7). A bucket holds the fields listed in
the following table, in a 256-bit word.

========  ===========  =============================================================
Bits      Field        Description
========  ===========  =============================================================
127:0     key          Stored key
163:128   vote_plus    Votes for the stored key (packets or bytes)
199:164   vote_minus   Votes against the stored key
200       flag         Set when part of the key's count may sit in the light part
201       valid        Bucket holds a key
217:202   lidx0        Light index 0 of the stored key
233:218   lidx1        Light index 1 of the stored key
255:234   reserved     Zero
========  ===========  =============================================================

A bucket that is not valid holds all zeros. The light indices always equal the
light hashes of the stored key, because a bank holds one epoch and a single
set of matrices.

5.1 Record Update
-----------------

A record reads the four buckets of its key in its stamped bank and applies the
first of the following rules that fits. Let ``inc`` be the heavy increment,
``units`` the light units and ``λ`` the eviction factor of the epoch. Ties go to
the lowest sub-table number.

1. **Match.** A valid bucket holds the key. If ``vote_plus + inc`` fits in 36
   bits, ``vote_plus`` takes the sum. Otherwise ``vote_plus`` keeps its value,
   the flag is set, the record's own units go to the light part at its own
   light indices, and the vote+ saturation counter increments.
2. **Install.** A bucket is not valid. The record installs its key in the
   first such bucket with ``vote_plus = inc``, ``vote_minus = 0`` and its own
   light indices. The flag is set when any of the key's buckets in a lower
   sub-table holds a set flag, and clear otherwise.
3. **Charge.** Otherwise the bucket with the smallest ``vote_plus`` is charged.
   If ``vote_minus + inc >= λ · vote_plus``, compared at full width (37 bits
   against 41 bits, never truncated), the entry is evicted. Its ``vote_plus``
   goes to the light part at its stored light indices, and the record installs
   its key with ``vote_plus = inc``, ``vote_minus = 0``, the flag set and its
   own light indices. The eviction counter increments. Otherwise
   ``vote_minus`` takes ``min(vote_minus + inc, 2^36 - 1)`` and the record's
   own units go to the light part at its own light indices.

The flag rule of an install keeps estimates from falling short. A key
evicted from sub-table ``t`` can only be installed again by rule 2 in a higher
sub-table, because buckets never become empty within an epoch, and from the
eviction on the bucket in sub-table ``t`` always holds a flagged entry. An
install whose lower buckets are all unflagged therefore holds a key that has
never had units in the light part.

In byte mode a record of length zero installs with ``vote_plus`` zero, so
any later charge of that bucket evicts it with zero units.

A record therefore makes at most one light update. The units of an eviction
are ``vote_plus`` in packet mode and ``ceil(vote_plus / 64)`` in byte mode, and
in byte mode the eviction adds ``64 · units - vote_plus`` to the rounding
tally. An update with zero units changes no counter and no tally.

In packet mode the vote+ limit takes 2^36 records of one flow, which no
simulation of the block can send. The heavy unit testbench reaches it by
driving the unit's increment directly, with 65,535 per operation in packet
mode, and the top-level testbench reaches it from a bucket preloaded into the
heavy RAM macros. In byte mode the limit is reached at the top level with
about 1.05 million records of 65,535 bytes.

5.2 Sequential Semantics
------------------------

The pipeline closes every read-to-write hazard by forwarding and never stalls
after the merge queue. Every operation sees the bank exactly as left by all
operations ordered before it (section 4), including an eviction by the
operation in the preceding cycle. The reference model applies operations one
at a time, and the design must match it bit for bit in every bucket, counter,
tally and response.

6. Light Part
=============

Each bank has two rows. Row ``r`` is addressed by light index ``r``. A row
holds 65,536 8-bit counters in packet mode and 32,768 16-bit counters in byte
mode, stored in 8,192 64-bit words.

6.1 Counter Layout
------------------

The placement of a counter in its row depends on the count mode, as listed in
the following table for light index ``i``.

===========  ==============  =============  ====================
Count mode   Counter width   Word           Bits within the word
===========  ==============  =============  ====================
Packets      8               ``i[15:3]``    ``8 · i[2:0]`` up
Bytes        16              ``i[15:3]``    ``16 · i[2:1]`` up
===========  ==============  =============  ====================

At other sizes the word is given by all index bits above bit 2.

6.2 Update
----------

An update adds its units to the addressed counter of each row. A sum above the
counter maximum (255 or 65,535) leaves the counter at the maximum, and the
excess is added to that row's 48-bit lost-unit tally of the bank. The light
saturation counter increments once for every update that loses units in at
least one row.

6.3 Tallies
-----------

Each bank keeps three 48-bit tallies: the lost units of row 0, the lost units
of row 1, and the rounding tally. The rounding tally stays zero in packet mode.
All three wrap modulo 2^48, are exported in the completion record, and are
cleared with the bank.

6.4 Invariants
--------------

The invariants listed below hold for every bank after the last operation of
an epoch, and the testbench checks the first on every epoch exported with its
light array.

1. For each row, in packet mode, the sum of the counters plus the lost tally
   plus the sum of ``vote_plus`` over the valid buckets equals the epoch's
   number of records that were not filtered. In byte mode, 64 times (the sum
   of the counters plus the lost tally), minus the rounding tally, plus the sum
   of ``vote_plus`` equals the epoch's byte total. Both sides are taken modulo
   2^48.
2. No query or export underestimates a flow whose heavy entry and light
   counters never saturated.
3. A key owns at most one valid bucket among its four buckets.

7. Hashing
==========

The hash unit computes six indices from the 128-bit key with H3 matrices: four
11-bit heavy indices and two 16-bit light indices. The matrices are 76 columns
of 128 bits, numbered as in the following table.

=========  =====================
Columns    Index
=========  =====================
0 to 10    Heavy index 0
11 to 21   Heavy index 1
22 to 32   Heavy index 2
33 to 43   Heavy index 3
44 to 59   Light index 0
60 to 75   Light index 1
=========  =====================

Bit ``j`` of an index is the parity of the key ANDed with the column of that
bit (column ``11t + j`` for heavy index ``t``, column ``44 + 16r + j`` for light
index ``r``). At other sizes the columns keep this order, with ``log2 B``
columns per heavy index and ``log2 C`` per light index (section 2.1). Column
``c`` is held in four matrix registers (section 11), with key bits ``32w + 31``
to ``32w`` in word ``w``. Every operation is hashed with the matrices of the
epoch it is stamped with.

8. Queries
==========

A query is one 144-bit beat on ``s_axis_qry``. Bits 127:0 hold the key, formed
by software as in section 3.1 for the key mode of the active epoch, and bits
143:128 hold a tag. The key is used as given. A query is stamped with the
active bank when it leaves the merge queue, like a record, and reads that
bank. It changes no state. The stamp can fall up to two cycles after the
handshake, so a query accepted just before a swap can be evaluated in the new
epoch, and the epoch field of its response tells which epoch answered it.

8.1 Estimate
------------

The query looks up its key with rule 1 of section 5.1 and reads the two light
counters at its own light indices. Let ``m`` be the smaller of the two. The
estimate, in the count mode of the query's epoch, is listed in the following
table.

=======================  ==================================================
Case                     Estimate
=======================  ==================================================
Found, flag clear        ``vote_plus``
Found, flag set          ``vote_plus + m · s``
Not found                ``m · s``
=======================  ==================================================

The scale ``s`` is 1 in packet mode and 64 in byte mode.

8.2 Response
------------

Every query produces one 128-bit response on ``m_axis_rsp``, in query order.
The response fields are listed in the following table.

=========  ============  ========================================================
Bits       Field         Description
=========  ============  ========================================================
15:0       tag           Tag of the query
55:16      estimate      Estimate of section 8.1
56         found         Key found in the heavy part
57         flag          Flag of the found bucket, zero when not found
58         count_mode    Count mode of the query's epoch
63:59      reserved      Zero
95:64      epoch         Epoch number of the query's epoch
111:96     generation    Configuration generation of the query's epoch
127:112    reserved      Zero
=========  ============  ========================================================

The response FIFO holds four responses, one per credit, so a query never waits
for room after its handshake. The response of a query accepted in cycle ``t``
is offered by cycle ``t + 16``, or as soon as the responses ahead of it have
left.

9. Epochs
=========

The epoch number starts at zero after reset and increments at every swap. Its
low bit is the active bank. Records and queries are stamped with the active
bank at the merge, up to two cycles after their handshake, and every operation
finishes in its stamped bank, with the key mode, count mode, λ and matrices of
that bank's epoch. A record or query accepted in the two cycles before a
commit can therefore belong to either epoch.

9.1 Initialization
------------------

Reset clears all control state but not the RAM contents. The block then clears
both banks, one light word per row and cycle. Counting the first cycle with
``rst_n`` high as cycle 0, initialization ends in cycle ``C`` / 8 (8,192 at the
default size), and ``s_axis_rec_tready`` and ``s_axis_qry_tready`` are high from
that cycle. Until then both stay low, the ready bit of the status register
reads zero, and no export runs. The AXI4-Lite slave takes an access presented
in the first cycle after reset in the second (section 11). A swap command issued during initialization waits like a
deferred swap (section 9.2) and commits two cycles after initialization ends.

9.2 Swaps
---------

A swap is requested by the epoch timer or by a command (control register,
swap bit). An epoch starts in its commit cycle, and the first epoch after
reset starts in the first cycle in which initialization has ended. The timer
requests its swap two cycles before the active epoch length has passed, so an
epoch of length ``L`` whose swap does not wait lasts exactly ``L`` cycles, and
the next commit falls ``L`` cycles after its own. An epoch length of 1 or 2
requests in the first cycle of the epoch, when the old bank is never free, so
such an epoch always waits. An epoch length of zero disables the timer. After
a request the timer stops until the next swap.

A command request falls in the cycle in which its control write is carried
out, and a command and a timer request in the same cycle count as one
request. A request commits the swap only when initialization has ended and the
other bank has been exported or dropped and cleared. A request in cycle ``r``
that finds the other bank free commits in cycle ``r + 2``. A request in cycle
``r + 1`` is absorbed, and a request in the commit cycle belongs to the new
epoch, whose old bank is never free then. Otherwise the request waits, the
deferred-swap counter increments once for it, and the swap-pending status bit
is set. The bit reads zero from the cycle before the commit of the waiting
swap. Further requests while one waits are absorbed, neither counted nor
queued. A waiting swap commits two cycles after the first cycle in which the
other bank is free. The bank becomes free within 32 cycles after the write
response of the completion record. A dropped epoch is cleared after its
drop, and its bank becomes free within ``C/8 + 32`` cycles of the drop, which
is the hand-over or, for an epoch that waits for a slot, the cycle in which
export enable is seen clear. The exact cycle is not fixed by this
specification, so whether a request that meets it waits and is counted is
free.

At the commit the following happens in one cycle:

- The epoch number increments and the active bank flips.
- If the arm bit is set, the whole shadow configuration is loaded into the
  active configuration, the generation increments and the arm bit is cleared.
- The new epoch takes the active configuration and generation, and its totals
  start at zero.
- The closed epoch's number and its record, filtered and byte totals are
  latched in the closed-epoch registers, and the epoch-closed cause is raised.
- The timer restarts with the active epoch length.

A timer request of the closed epoch that would fall in the commit cycle is
dropped, because the timer restarts. A register read carried out in the commit
cycle returns the new epoch number, bank, generation and active
configuration, and the arm bit of an armed commit reads clear. Operations
stamped before the commit finish in the old bank. Sixteen cycles after the
commit the old bank is handed to the export unit (section 10).

9.3 Configuration
-----------------

Software writes the shadow registers (configuration mode, epoch length and the
matrix words) and then sets the arm bit. Any write to a shadow register
clears the arm bit, so a set that is half written is never loaded. A commit
without the arm bit keeps the active configuration and generation. A shadow
write that is held while a commit is being decided and its configuration
loaded is carried out after that window and answered then. For a commit in
cycle ``c`` the window is cycles ``c - 1`` and ``c``, so a shadow write due in
either cycle is carried out in ``c + 1``. A swap that waits for its bank holds
no write while it waits. A shadow write therefore lands either wholly before or
wholly after the load. The commit cycle of a waiting swap is not fixed, so
whether a shadow or arm write carried out in the two cycles before it lands
before or after the load is free. The commit samples the arm bit in the cycle
before the commit cycle. A write that sets the arm bit in the commit cycle
takes effect after the commit and stays set for the next commit.

The generation starts at zero after reset. The configuration after reset is
key mode 0, packet mode, λ = 8, epoch length zero and all matrix words zero.

9.4 Epoch Totals
----------------

Each epoch keeps totals of its records (every record stamped with it, filtered
or not, 32 bits), filtered records (32 bits), bytes (sum of the lengths of the
records that were not filtered, 48 bits) and evictions (32 bits). All wrap at
their width. They are exported in the completion record, and all but the
evictions are also latched at the commit that closes the epoch.

10. Export
==========

Software owns a ring of export slots and a ring of completion records in host
memory, set by the ring registers (section 11). Both rings have the same slot
count. Slot ``n`` starts at ``slot_base + n · slot_stride`` and its completion
record at ``comp_base + 64 · n``.

10.1 Hand-over
--------------

When the old bank is handed over, the export unit looks at the export enable
bit:

- With export disabled the bank is cleared without any write to memory, and
  the dropped-epochs counter increments.
- With export enabled and a free slot, the unit claims the slot at the producer
  index and runs the export (section 10.3).
- With export enabled and the ring full, the epoch waits for a slot. The
  export-waiting and export-busy status bits are set. If software frees a slot
  the export starts. If software clears export enable while the epoch waits,
  the epoch is dropped as above.

The ring is full when the producer index plus one, modulo the slot count,
equals the consumer index. A slot count below two keeps the ring full. An
epoch that waits for a slot is claimed within 4 cycles of the CONSUMER write
that frees one, and dropped within 4 cycles of the CTRL write that clears
export enable. A claimed export offers its first write within 64 cycles of the
claim.

The export enable, the light array enable and the ring settings are latched
when a slot is claimed. Clearing export enable never stops an export that has
started. The ring registers (slot base, slot stride, slot count and completion
base) accept writes only while export is disabled and the export unit is idle
(export-busy clear). A write at any other time is ignored and answered with
SLVERR. A write to the slot count or the slot stride resets the producer and
consumer indices to zero.

10.2 Slot Layout
----------------

A slot holds the heavy area, followed by the light area when the light array
is enabled. The slot base and stride must be multiples of 4 KiB (their low 12
bits are ignored), and the stride should be at least the slot size. The areas
are listed in the following table.

=============  ===========  ==========================================================
Offset         Size         Content
=============  ===========  ==========================================================
0              32 ``T B``   Heavy buckets, 32 bytes each, bucket ``b`` of sub-table
                            ``t`` at offset ``32 · (T b + t)``
32 ``T B``     2 ``C``      Light words, row-interleaved in blocks of eight words:
                            beat ``2k`` holds words ``8k`` to ``8k + 7`` of row 0 and
                            beat ``2k + 1`` the same words of row 1
=============  ===========  ==========================================================

At the default size the heavy area is 256 KiB and the light area, at offset
262,144, is 128 KiB.

Each bucket is written as its 256-bit word of section 5, and each light word
as stored (section 6.1). Within a beat, the lowest bits go to the lowest
address. The order in which the bursts are written is free, so software reads
a slot only after its completion record.

10.3 Export Sequence
--------------------

An export sweeps the bank once. It reads all sub-tables and both rows in
parallel, writes the data into the slot, counts the zero counters of each row,
and clears every word behind its read. It then waits for the write response of
every data burst, writes the completion record, and waits for its response.
With an OKAY response the producer index advances (wrapping at the slot count)
and the export-done cause is raised. The bank is then free and a waiting swap
can commit.

The sweep reads the light words of each row at one word per cycle, 8,192 at
the default size, so an export takes about 8,230 cycles plus the response
latency of the last burst and of the completion record when the memory
accepts one beat per cycle. An epoch that is longer than the export time plus
the 16-cycle drain never defers its successor's swap. The minimum epoch length
that never defers is 8,600 cycles at the default size, with a memory that
accepts one beat per cycle and answers every burst within 100 cycles.

At other sizes an export also needs one cycle per data beat, ``T B`` / 2 heavy
beats plus ``C`` / 32 light beats, which exceeds the ``C`` / 8 cycles of the
sweep when ``C`` is below about ``16 T B`` / 3. The export then takes about as
many cycles as it has beats, and the minimum epoch length grows with it.

10.4 Completion Record
----------------------

The completion record is one 64-byte beat with the fields listed in the
following table.

=========  ==============  ==========================================================
Bits       Field           Description
=========  ==============  ==========================================================
31:0       epoch           Epoch number
47:32      generation      Configuration generation
49:48      key_mode        Key mode
50         count_mode      Count mode
53:51      lambda_log2     log2 of λ
56         light           Light array written
57         data_error      A data burst got SLVERR or DECERR
80:64      zero0           Zero counters in row 0 (8-bit or 16-bit counters by mode)
112:96     zero1           Zero counters in row 1
159:128    records         Record total
191:160    filtered        Filtered total
223:192    evictions       Eviction total
303:256    bytes           Byte total
367:320    lost0           Lost units of row 0
431:384    lost1           Lost units of row 1
495:448    rounding        Rounding tally
=========  ==============  ==========================================================

Every bit not listed is zero.

10.5 Bursts
-----------

The master writes INCR bursts of 1 to 64 full 64-byte beats with every strobe
set, and no burst crosses a 4 KiB boundary. Write data follows the order of
the write addresses. Several bursts may be outstanding, and the write data of
a burst may start before its address is accepted.

10.6 Errors
-----------

A SLVERR or DECERR on a data burst sets the data_error bit of the epoch's
completion record and raises the data-error cause. The export still runs to its
end, so the bank is cleared and the ring advances.

A SLVERR or DECERR on the completion record leaves the producer index where it
was, latches the epoch number and slot in the failed-completion registers, and
raises the completion-error cause. The bank is still cleared, so the epoch is
lost and the block keeps running. Every error response increments the
export-error counter.

The export-done, data-error and completion-error causes, the producer index
and the failed-completion registers change within 3 cycles of the B handshake
that raises them.

11. Registers
=============

The registers are 32 bits wide at the byte addresses listed below. Reads of
reserved bits return zero. A read or write of an address that is not listed or
not word aligned returns SLVERR, and a write to a read-only register returns
SLVERR and changes nothing. A read of a CLOSED register that is due in a
commit cycle ``c`` or in one of the 16 cycles after it is carried out in cycle
``c + 17``, so it always returns the final totals of the closed epoch.

An access runs through the steps listed in the following table. Cycle ``t``
is the cycle named in the first column.

=========================================  ==============================================
Event in cycle ``t``                       Outcome
=========================================  ==============================================
AW or W handshake                          That ready is low from ``t + 1`` until the
                                           cycle after the B handshake
First cycle with both AW and W held, the   The write is carried out in cycle ``t + 1``
cycle after the later of their handshakes  (the register holds the new value from
                                           ``t + 2``), and BVALID rises in ``t + 2``.
                                           A shadow write waits while a commit is
                                           decided and loaded (section 9.3).
AR handshake                               The register is read in cycle ``t + 1``, and
                                           RVALID rises in ``t + 2``, or in ``t + 3``
                                           for a matrix word, except for a CLOSED
                                           register after a commit (above). ARREADY is
                                           low from ``t + 1`` until the cycle after the
                                           R handshake.
First cycle with ``rst_n`` high            AWREADY, WREADY and ARREADY are low. They are
                                           high from the second cycle.
=========================================  ==============================================

A read and a write of the same register that are carried out in the same
cycle are ordered read first, so the read returns the value from before the
write. A read in a later cycle returns the written value. Writes are carried
out in the order of their completion, and a read never waits for a write.

11.1 Register Map
-----------------

The registers are listed in the following table.

======  ===================  ======  ==========================================================
Offset  Name                 Access  Description
======  ===================  ======  ==========================================================
0x000   ID                   RO      0x53524553
0x004   VERSION              RO      0x00010000
0x008   CTRL                 RW      Control (section 11.2)
0x00C   STATUS               RO      Status (section 11.3)
0x010   EPOCH                RO      Active epoch number
0x014   IRQ_STATUS           W1C     Latched interrupt causes (section 11.4)
0x018   IRQ_ENABLE           RW      Interrupt enables, bits 3:0
0x01C   IRQ_PENDING          RO      IRQ_STATUS AND IRQ_ENABLE
0x020   CFG_MODE             RW      Shadow mode: key mode 1:0, count mode 2, λ log2 6:4
0x024   CFG_EPOCH_LEN        RW      Shadow epoch length in cycles, zero disables the timer
0x028   ACT_MODE             RO      Active mode, same layout as CFG_MODE
0x02C   ACT_EPOCH_LEN        RO      Active epoch length
0x030   GEOMETRY             RO      Sizes: ``HEAVY_TABLES`` 7:0, log2 ``HEAVY_DEPTH`` 15:8,
                                     log2 ``LIGHT_COUNTERS`` 23:16 (0x00100B04 at the
                                     default size)
0x040   SLOT_BASE_LO         RW      Slot ring base, bits 31:12 (bits 11:0 read zero)
0x044   SLOT_BASE_HI         RW      Slot ring base, bits 63:32
0x048   SLOT_STRIDE          RW      Slot stride, bits 31:12 (bits 11:0 read zero)
0x04C   RING_COUNT           RW      Slot count, bits 15:0
0x050   COMP_BASE_LO         RW      Completion ring base, bits 31:6 (bits 5:0 read zero)
0x054   COMP_BASE_HI         RW      Completion ring base, bits 63:32
0x058   PRODUCER             RO      Producer index, bits 15:0
0x05C   CONSUMER             RW      Consumer index, bits 15:0
0x060   FAIL_EPOCH           RO      Epoch number of the last failed completion write
0x064   FAIL_SLOT            RO      Slot of the last failed completion write
0x070   CLOSED_EPOCH         RO      Number of the last closed epoch
0x074   CLOSED_RECORDS       RO      Record total of the last closed epoch
0x078   CLOSED_FILTERED      RO      Filtered total of the last closed epoch
0x07C   CLOSED_BYTES_LO      RO      Byte total of the last closed epoch, bits 31:0
0x080   CLOSED_BYTES_HI      RO      Byte total of the last closed epoch, bits 47:32
0x100   CNT_*                RO      Event counters (section 11.5)
0x400   MATRIX               RW      Matrix words, column ``c`` word ``w`` at
                                     0x400 + 16c + 4w, up to 0x8BC at the default size
                                     (section 2.1)
======  ===================  ======  ==========================================================

Every register resets to zero, except ID, VERSION and GEOMETRY, which are
constants, and CFG_MODE and ACT_MODE, which reset to 0x30 (the configuration
of section 9.3). CFG_MODE, CFG_EPOCH_LEN and the matrix words are the shadow
registers. A λ log2 field written below 1 is stored as 1 and one above 5 is
stored as 5. A write to CONSUMER whose 32-bit value is not below the slot
count is ignored and answered with SLVERR.

11.2 Control
------------

The control bits are listed in the following table.

=====  ==============  ======================================================================
Bit    Name            Description
=====  ==============  ======================================================================
0      swap            Write 1 to request a swap. Reads zero.
1      arm             Set by writing 1, cleared by any shadow write and by an armed commit.
                       Writing 0 leaves it unchanged.
2      export_enable   Export closed epochs. Reset value 0.
3      light_enable    Include the light array in the slot. Reset value 0.
=====  ==============  ======================================================================

11.3 Status
-----------

The status bits are listed in the following table.

=======  ==============  ===================================================================
Bits     Name            Description
=======  ==============  ===================================================================
0        ready           Initialization has ended
1        bank            Active bank
2        pending         A swap request waits
3        busy            The export unit holds an epoch (waiting, exporting or dropping).
                         It clears in the cycle before the bank becomes free (section
                         9.2).
4        armed           Arm bit
5        waiting         An epoch waits for a free slot
31:16    generation      Active configuration generation
=======  ==============  ===================================================================

11.4 Interrupts
---------------

Each cause sets its bit in IRQ_STATUS, which is cleared by writing 1. ``irq`` is
registered and follows IRQ_PENDING one cycle later. It rises in the cycle after
any bit of IRQ_PENDING is set and falls in the cycle after the last one is
cleared. A cause raised in the cycle of a clearing write stays set. The causes
are listed in the following table.

=====  ==================  ===========================================================
Bit    Cause               Raised when
=====  ==================  ===========================================================
0      epoch_closed        A swap commits. For a commit in cycle ``c`` the bit reads set
                           from ``c + 1``, so ``irq`` rises in ``c + 2`` when it is
                           enabled.
1      export_done         A completion record got OKAY
2      data_error          A data burst got SLVERR or DECERR
3      comp_error          A completion record got SLVERR or DECERR
=====  ==================  ===========================================================

11.5 Counters
-------------

Each counter is 48 bits wide, counts from reset and wraps. Counter ``n`` has its
low word at 0x100 + 8n and its high word (bits 47:32) at 0x104 + 8n. A read of
the low word latches the high word of the same counter, and a read of the high
word returns the latched value, so software reads low word first. Each counter
has a latch of its own. A read includes every event of a record or query
accepted at least 16 cycles before the cycle in which it is carried out, and
every deferred swap, export, drop and export error at least 4 cycles before.
The counters are listed in the following table.

===  ==================  ============================================================
n    Counter             Counts
===  ==================  ============================================================
0    records             Accepted records, filtered or not
1    filtered            Filtered records
2    queries             Accepted queries
3    evictions           Evictions (rule 3 of section 5.1)
4    vplus_saturations   Matches whose increment did not fit in vote+
5    light_saturations   Light updates that lost units in at least one row
6    deferred_swaps      Swap requests that had to wait
7    exported            Epochs whose export started
8    dropped             Epochs cleared without export
9    export_errors       Error responses on the AXI4 master
===  ==================  ============================================================

12. Reset
=========

``rst_n`` is the reset of the whole block and of all five bus interfaces. The
interconnect and the memory behind ``m_axi`` must be reset with the block, so
no burst survives a reset on either side. No port accepts or offers a
transfer while ``rst_n`` is low. Every ready and every valid output is gated
with ``rst_n``, so each is low from the first cycle of a reset, although the
flops behind them are cleared only at its first clock edge. After reset every
register holds its reset value, every counter is zero, the interrupt is low,
and initialization (section 9.1) starts in the first cycle with ``rst_n``
high.

The block has a single clock domain, so a reset of one domain alone is the
reset described here.
