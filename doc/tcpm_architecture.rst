.. ============================================================================
.. tcpm_architecture.rst : TCP monitor microarchitecture and unit boundaries
.. ============================================================================

==========================================
Sunrise-ES TCP Monitor Microarchitecture
==========================================

1. Units
========

The monitor is built from six units and the shared pieces of Sunrise-ES.
After the record skid buffer the pipeline never stalls, so every record
leaves each stage exactly one cycle after it entered. The units are listed in
the following table.

================  ================================================================
Module            Function
================  ================================================================
sre_tcpm_ingress  Record skid buffer, clock counter, TCP filter, canonical
                  endpoint order and direction, segment end, time stamp
sre_tcpm_hash     Connection hash, index and signature, slot indices of the
                  segment end and the acknowledgment number, one stage
sre_tcpm_conn     Connection table, write window forwarding, record rules,
                  initialization of the table
sre_tcpm_track    Two tracker banks, write window forwarding, insert and match,
                  round-trip time, initialization of the banks
sre_tcpm_event    Event build, event FIFO, drop on full, ``m_axis_evt``
sre_tcpm_csr      AXI4-Lite slave, control, timeouts, liveness bounds, status,
                  counters
================  ================================================================

The shared pieces are sre_ram_1r1w, sre_fifo_ram and sre_skid_buffer, with the
headers sre_defs.vh and sre_tcpm_defs.vh. The connection table is one
sre_ram_1r1w of 4,096 x 256 bits (128 tiles), each tracker bank one of
4,096 x 128 bits (64 tiles), and the event FIFO an sre_fifo_ram of
128 x 512 bits (8 tiles). The H3 columns are a generated constant table,
sre_tcpm_h3.vh, written by scripts/gen_tcpm_h3.py.

2. Pipeline
===========

The stages are listed in the following table. A record accepted in cycle
``a`` is at stage IN0 in cycle ``a + 1``. A signal "at stage X" is the
registered output of the stage before X.

=====  =========  =====  ==============================================================
Stage  Unit       Cycle  Work
=====  =========  =====  ==============================================================
IN0    ingress    a+1    Skid buffer output, with the time and the control values of
                         cycle ``a``
IN1    ingress    a+2    Filter, endpoint compare and direction, segment end
HS     hash       a+3    Connection hash, index, signature, two slot indices
TR     conn       a+3    Connection read address
TM     conn       a+4    Tile output mux. Tracker read addresses of both banks.
TF     conn       a+5    Connection forwarding from the write window, liveness
CD     conn       a+6    Record rules, new entry. Tracker forwarding and liveness.
CW/KD  conn/track a+7    Connection write. Tracker insert and match.
KW/EV  track/evt  a+8    Tracker writes. Event build and FIFO write.
=====  =========  =====  ==============================================================

Records that are not TCP or that arrive while the block is disabled travel as
bubbles that read and write nothing. The hash output registers are the TR
stage, so the connection read address leaves a flop.

2.1 Write Windows
-----------------

A read in cycle ``c`` sees every write issued before ``c``. The record at TF
therefore misses the writes of the four records ahead of it. The connection
table keeps the writes of the records at CW and the two before it (the write
window) and forwards the youngest entry whose index matches. The record at CD
is one cycle ahead, and its new entry is taken directly as its successor's
view when their indices match, so the loop through CD holds the serial
compares of one record and a selection. The ages of forwarded entries are
exact constants (1 for the successor, 2 to 4 for the window), so their
liveness is a compare of each record's bounds against small constants, made
ahead of time. Only the RAM word needs an age subtract, at TF.

The tracker reads one cycle later and repeats the same structure one stage
later, per bank: forwarding at CD from the records at KW and the two before it,
and the successor view from the record at KD. A record writes a bank when it
inserts, or when its lookup matched and clears the slot.

2.2 Liveness Bounds
-------------------

The CSR block turns the enable time and the timeouts into two 42-bit bounds
per cycle, and the ingress stamps each record with the bounds of its
handshake cycle. With ``A`` the time since the enable, saturated at
2^41 - 1, they are as listed in the following table.

==============  ================================================  ====================
Bound           Value                                             Live when
==============  ================================================  ====================
idle bound      min(512 IDLE_TIMEOUT, ``A``) + 1                  entry age < bound
sample bound    min(512 SAMPLE_TIMEOUT, ``A`` + 1)                slot age < bound
==============  ================================================  ====================

3. Signals Between Units
========================

3.1 Ingress to Hash
-------------------

The ingress outputs are registered and valid at stage IN1 + 1, that is at the
hash input in cycle ``a + 2``. They are listed in the following table.

=====================  =====  ==========================================================
Signal                 Width  Meaning
=====================  =====  ==========================================================
``in_valid``           1      A record
``in_tcp``             1      A TCP record
``in_active``          1      A TCP record accepted while enabled
``in_v6``              1      Version 6
``in_dir``             1      Direction bit
``in_lo_addr``         128    Lower endpoint address, IPv4 upper bits zero
``in_lo_port``         16     Lower endpoint port
``in_hi_addr``         128    Higher endpoint address
``in_hi_port``         16     Higher endpoint port
``in_flags``           8      TCP flags
``in_seq``             32     Sequence number
``in_ack``             32     Acknowledgment number
``in_payload``         16     Payload length
``in_end``             32     Segment end
``in_data``            1      The record carries data
``in_time``            48     Time of the record
``in_idle_bound``      42     Idle bound of the record
``in_sample_bound``    42     Sample bound of the record
=====================  =====  ==========================================================

3.2 Hash Outputs
----------------

The hash unit registers every ``in_`` signal as ``hs_`` and adds the hash
results, all valid in cycle ``a + 3``. They are listed in the following
table, with ``CI`` = log2 ``CONN_ENTRIES`` and ``SI`` = log2 ``TRACK_SLOTS``.

======================  =====  ========================================================
Signal                  Width  Meaning
======================  =====  ========================================================
``hs_*``                       Every ``in_*`` signal, one cycle later
``hs_tag``              32     Connection hash ``H``
``hs_conn_index``       CI     Connection index
``hs_signature``        14     Signature
``hs_insert_index``     SI     Slot index of the segment end
``hs_lookup_index``     SI     Slot index of the acknowledgment number
======================  =====  ========================================================

3.3 Connection Decision
-----------------------

sre_tcpm_conn takes the ``hs_`` signals that it needs and drives the
registered results listed in the following table, valid in cycle ``a + 7``
(``SRE_TCPM_HS_TO_CD`` cycles after the hash output). Each is low for a
bubble.

=====================  =====  ==========================================================
Signal                 Width  Meaning
=====================  =====  ==========================================================
``cd_valid``           1      An active TCP record
``cd_held``            1      Outcome RST, restart or held
``cd_install``         1      Outcome install
``cd_replace``         1      Counted as a replacement
``cd_untracked``       1      Outcome untracked
``cd_dup_ack``         1      Duplicate acknowledgment
``cd_retrans``         1      Retransmission
``cd_insert``          1      Timed segment, insert into bank ``d``
``cd_lookup``          1      Tracked record with ACK, lookup in bank ``e``
``cd_sample_ok``       1      The Karn check allows a sample
``conn_init_done``     1      The table is initialized (level, not delayed)
=====================  =====  ==========================================================

3.4 Tracker Decision
--------------------

sre_tcpm_track takes the ``hs_`` signals that it needs in cycle ``a + 3`` and
the ``cd_`` signals in cycle ``a + 7``, and drives the registered results
listed in the following table, valid in cycle ``a + 8``.

=====================  =====  ==========================================================
Signal                 Width  Meaning
=====================  =====  ==========================================================
``kd_sample``          1      Round-trip sample
``kd_rtt``             41     Round-trip time of the sample
``kd_collision``       1      Tracker collision
``track_init_done``    1      Both banks are initialized (level)
=====================  =====  ==========================================================

3.5 Event Unit
--------------

sre_tcpm_event takes the tuple, time, sequence number, payload length and
acknowledgment number from the ``hs_`` signals in cycle ``a + 3`` and delays
them itself, takes ``cd_retrans`` in cycle ``a + 7`` and ``kd_sample`` and
``kd_rtt`` in cycle ``a + 8``, and writes the event into its FIFO in cycle
``a + 8``. It drives ``m_axis_evt`` and a one-cycle ``evt_dropped`` pulse for
each dropped event.

3.6 CSR Block
-------------

sre_tcpm_csr counts the pulses ``in_valid``, ``in_tcp``, ``cd_held``,
``cd_install``, ``cd_replace``, ``cd_untracked``, ``kd_sample``,
``cd_retrans``, ``cd_dup_ack``, ``kd_collision`` and ``evt_dropped``, reads
``init_done`` (the AND of the two initialization levels) into STATUS, and
drives ``ctl_enable``, ``ctl_idle_bound`` and ``ctl_sample_bound``. These
hold in cycle ``c`` the values that apply to a record accepted in cycle
``c``. The ingress captures them with the record.
