=============================================
jsn_regs register unit and jsn_timebase
=============================================

1 Design
========

``jsn_regs`` is the APB4 slave of the block. It decodes every access, keeps a
copy of every writable register for readback, forwards each accepted write to
the other units on the configuration bus, commits stream modes to the buffer
manager, reads stream pointers from it, returns the current rate and
smoothed RTT of each path from the path rate unit, reads the software receive queues of
the report parsers and the statistics counters of the statistics unit, and
holds the event queue, the global counters, the interrupt and the clock gate
enables. ``jsn_timebase`` registers the time of day and
supplies the cycle counter and the timer tick to every unit.

The register unit is split into four modules, as shown below.

.. code-block:: text

   APB --> setup decode --> access sequencer --+--> jsn_regs_global (global registers)
                                               +--> jsn_regs_path (path registers, RATE_NOW, SRTT)
                                               +--> jsn_regs_events (events, counters, interrupt)
                                               +--> stream copy RAM (jsn_ram_sp)
                                               +--> mode commit and status handshakes
                                               +--> software queue window reads
                                               +--> statistics counter reads
                                               +--> configuration bus register

The address is decoded, and the access checked, in the setup phase, and the
result is registered. The first cycle of the access phase is the execute
cycle. Every side effect of an access (a register write, the pop of an event,
the TOD latch, the start of a handshake) happens in the execute cycle or
later, and every read returns the state before the execute cycle.

2 Ports
=======

2.1 jsn_regs
------------

The ports of ``jsn_regs`` are listed in the table below. Types are those of
``jsn_pkg``.

========================= ===== ==================== ==========================================
Port                      Dir   Type                 Function
========================= ===== ==================== ==========================================
``clk``                   in    logic                Clock
``por_n``                 in    logic                Synchronized power-on reset, for the PSEL and
                                                     PENABLE registers
``rst_n``                 in    logic                Asynchronous reset, active low
``engine_run_i``          in    logic                High while the engine is out of reset, from a
                                                     flop in ``jsn_port_guard``
``psel_i``                in    logic                APB4 slave
``penable_i``             in    logic
``pwrite_i``              in    logic
``paddr_i``               in    20 bits              Byte address, bits 1:0 ignored
``pwdata_i``              in    32 bits
``pstrb_i``               in    4 bits               Must be 4'b1111 on writes
``pprot_i``               in    3 bits               Ignored
``pready_o``              out   logic                From flops, low at rest, high in reset
``prdata_o``              out   32 bits              Registered
``pslverr_o``             out   logic                From flops, high in reset
``irq_o``                 out   logic                Interrupt, registered, level
``time_i``                in    ``time_t``           Time base, only ``tod`` is used
``cfg_wr_valid_o``        out   logic                Configuration write strobe
``cfg_wr_o``              out   ``cfg_write_t``      Word address and data of the write
``mode_commit_valid_o``   out   logic                Mode commit to the buffer manager
``mode_commit_ready_i``   in    logic                High once the buffer manager has answered
``mode_commit_refused_i`` in    logic                Valid with ``mode_commit_ready_i``, the
                                                     commit was refused
``mode_commit_o``         out   ``mode_commit_t``    Stream and decoded mode
``status_req_valid_o``    out   logic                Stream status request
``status_req_ready_i``    in    logic
``status_req_stream_o``   out   7 bits               Stream
``status_rsp_valid_i``    in    logic                Status response, valid only
``status_rsp_i``          in    ``stream_state_t``   Pointers and next sequence number
``event_valid_i``         in    logic                Drop event from the buffer manager, never held
``event_i``               in    ``event_t``
``stream_stopped_i``      in    streams x 1 bit      Streams stopped by a repeated write error, from the ingest
``unrec_valid_i``         in    logic                Unrecoverable event from the retransmit scheduler
``unrec_ready_o``         out   logic                Low while the event queue is full
``unrec_i``               in    ``event_t``
``swq_status_i``          in    ``swq_status_t`` x2  Software queue state, index is the port
``swq_read_o``            out   2 bits               Window read, one cycle
``swq_word_o``            out   2 x 10 bits          Word of the oldest frame
``swq_data_valid_i``      in    2 bits               Read answer, 2 cycles after ``swq_read_o``
``swq_data_i``            in    2 x 32 bits
``swq_pop_o``             out   2 bits               Removes the oldest frame, one cycle
``count_i``               in    ``count_pulse_t``    OR of the units' counter pulses
``path_rate_i``           in    num_paths x 32 bits  ``RATE_NOW`` of each path, packed
``path_srtt_i``           in    num_paths x 32 bits  ``SRTT`` of each path, packed
``clock_enable_o``        out   13 bits              ``CLOCK_ENABLE`` bits 12:0, from flops
``stat_read_valid_o``     out   logic                Statistics counter read, one cycle
``stat_read_o``           out   ``stat_read_t``      Region, block index and counter of the read
``stat_read_rsp_valid_i`` in    logic                Read answer, 3 cycles after
                                                     ``stat_read_valid_o``
``stat_read_data_i``      in    64 bits              Counter value, valid with the answer
``guard_count_i``         in    14 x 32 bits         Port guard counters, packed
========================= ===== ==================== ==========================================

The parameters are ``Cfg`` (``jsn_cfg_t``, sizes from ``num_streams``,
``num_paths``, ``num_parity_ctx``, ``num_templates`` and ``event_depth``) and
the type parameters ``cfg_write_t``, ``time_t``, ``mode_commit_t``,
``stream_state_t``, ``event_t``, ``swq_status_t``, ``count_pulse_t`` and
``stat_read_t``, all defaulting to the ``jsn_pkg`` types. ``num_ports`` must be 2.

2.2 jsn_timebase
----------------

The ports of ``jsn_timebase`` are listed in the table below.

================== ===== =============== ===============================================
Port               Dir   Type            Function
================== ===== =============== ===============================================
``clk``            in    logic           Clock
``rst_n``          in    logic           Asynchronous reset, active low
``tod_ns_i``       in    64 bits         Time of day in nanoseconds
``cfg_wr_valid_i`` in    logic           Configuration write strobe
``cfg_wr_i``       in    ``cfg_write_t`` Only ``TICK_DIV`` is decoded
``time_o``         out   ``time_t``      Time of day, cycle counter, tick, tick counter
================== ===== =============== ===============================================

The parameters are ``Cfg`` (not used for sizing) and the type parameters
``cfg_write_t`` and ``time_t``.

3 APB access
============

3.1 Timing
----------

The APB request is registered before any decode, so the unit sees each
phase one cycle after the bus (``psel_i``, ``penable_i``, ``pwrite_i``,
``paddr_i``, ``pwdata_i`` and ``pstrb_i``). The address and data registers
load in every cycle and have no reset. ``pready_o`` therefore rests low and
rises for exactly the one cycle in which an access completes. A setup phase
seen through the register starts the access, so every access has at least
two wait states. The number of wait states of each kind of access is given
in the table below.

================================================== ===============================
Access                                             Wait states
================================================== ===============================
Global, path, counter, event and TOD registers     2
Any access that completes with ``pslverr``         2
Stream register, stream not written since reset    2 (read)
Stream register read from the stream copy RAM      3
``STATUS`` read                                    2
Stream register write                              2
First write to a stream since reset                15 (13 more for the fill)
``CTRL`` write with the commit bit                 8 + n, 13 more on a first write
``CTRL`` write with the commit bit, refused        5 + n, 13 more on a first write
``NEXT_SEQ``, ``SEND_SLOT``, ``TAIL_SLOT`` read    3 + r + d
``NEXT_SEQ`` write to a disabled stream            3 + r + d
Software queue window read                         4
Statistics low word                                5
Statistics high word                               2
================================================== ===============================

Here ``n`` is the number of cycles that ``mode_commit_valid_o`` waits for
``mode_commit_ready_i``, ``r`` the number of cycles that
``status_req_valid_o`` waits for ``status_req_ready_i``, and ``d`` the number
of cycles from the request handshake to ``status_rsp_valid_i`` (0 when the
response comes in the cycle of the handshake).

3.2 Bound on wait states
------------------------

The buffer manager raises ``mode_commit_ready_i`` and ``status_req_ready_i``
at most 32 cycles after the request appears (``n`` and ``r`` at most 32)
under any traffic, and answers a status read four cycles after its handshake
(``d`` of 4). The software queues answer a window read exactly two cycles
after ``swq_read_o``, and the statistics unit answers a low-word read
exactly three cycles after ``stat_read_valid_o``. With these latencies an
access has at most 53 wait states, the case of a commit on the first write
to a stream (21 + 32). A status read or ``NEXT_SEQ`` write takes at most 39,
a statistics low word 5 and every other access at most 15. The assertion
``a_pready_bound`` checks the 53 wait states,
``a_swq_answer`` the answer of the software queues and ``a_stat_answer``
that of the statistics unit. The latencies
of the buffer manager are not checked in this unit, so a late answer shows
as a failure of ``a_pready_bound``.

3.3 Reset
---------

In the top level ``rst_n`` and ``engine_run_i`` come from two flops of the
port guard with the same inputs, so both change at one ``clk`` edge. While
``engine_run_i`` is low, ``pready_o`` and ``pslverr_o`` are high and
``prdata_o`` is zero, so every access phase is refused without wait states
and has no effect. While ``rst_n`` is low, ``irq_o``, ``cfg_wr_valid_o``,
``mode_commit_valid_o``, ``status_req_valid_o``, ``unrec_ready_o``,
``swq_read_o``, ``swq_pop_o``, ``stat_read_valid_o`` and ``clock_enable_o``
are low. An access in progress when the reset arrives completes with
``pslverr`` in the first cycle of the reset, and the reset clears whatever it
had written.

The PSEL and PENABLE registers are reset by ``por_n`` only and keep sampling
the bus through the engine reset. A setup phase in the last cycle of the
reset is therefore seen in the first cycle after it, and the access whose
access phase is that first cycle is carried out with the wait states of
section 3.1. ``pready_o`` is low in that cycle, because its register is
cleared by the reset.

4 Decode and errors
===================

4.1 Address map
---------------

The regions of the address map are given in the table below. Sizes follow
``Cfg``, and any address outside them is unmapped.

=========== ======================================== ========================================
Region      Addresses                                Contents
=========== ======================================== ========================================
Global      0x00000 to 0x0005C                       20 registers at fixed addresses
Counters    0x00100 + 4 n, n below 28                ``COUNT[n]``, read only
Guard       0x00200 + 4 n, n below 14                ``GUARD_COUNT[n]``, read only
Paths       0x01000 + 0x80 p, p below num_paths      Offsets 0x00 to 0x2C, others unmapped
Streams     0x04000 + 0x40 s, s below num_streams    16 words
Templates   0x08000 + 128 t, t below num_templates   32 words, write only
Windows     0x10000 + 0x1000 p, p below 2            1,024 words of a software queue, read only
Stream stat 0x20000 + 0x80 s + 8 c, s below          Statistics counter c below 10, read only
            num_streams
Path stat   0x24000 + 0x20 p + 8 c, p below          Statistics counter c below 3, read only
            num_paths
Port stat   0x24400 + 0x20 n + 8 c, n below 2        Statistics counter c below 3, read only
=========== ======================================== ========================================

The template window is write only in this release. Its words go only to the
configuration bus, where the template RAM takes them, and a read of it
completes with ``pslverr``.

4.2 Error rules
---------------

An access completes with ``pslverr`` and has no effect (no register change,
no configuration bus write, no handshake, no pop) in the cases of the table
below. Range checks compare the whole 32-bit write data, so a value with a bit
set above the field is out of range.

================================================ ========================================
Case                                             Access
================================================ ========================================
Unmapped address                                 Read and write
Template window                                  Read
Software queue window                            Write
``pstrb`` other than 4'b1111                     Write to any address
Read-only register                               Write
Ring geometry while the stream is enabled        Write
``SEGMENT`` of 0 or over 128                     Write
``RING_SLOTS`` over 16                           Write
``RING_STRIDE`` of 0 or over 4,095               Write
``TICK_DIV`` of 0 or over 65,535                 Write
``EVENT_THRESHOLD`` of 0 or over 64              Write
``MODE`` path or template out of range           Write
``MODE_PARITY`` k, r or context out of range     Write
``NEXT_SEQ`` of an enabled stream                Write
``NEXT_SEQ`` with ``head`` other than ``tail``   Write
Path ``SHIFT`` with g (bits 11:8) above 8        Write
Mode commit refused by the buffer manager        ``CTRL`` write with bit 1 set
================================================ ========================================

A path, stream or template beyond the configured number is unmapped. The
read-only registers are ``ID``, ``CONFIG``, ``TOD_LO``, ``TOD_HI``,
``EVENT_LO``, ``EVENT_HI``, ``SWQ_STATUS0``, ``SWQ_STATUS1``, ``COUNT[n]``,
of each path ``RATE_NOW`` and ``SRTT``, and of each stream ``MODE_ACTIVE``,
``PARITY_ACTIVE``, ``STATUS``, ``SEND_SLOT`` and ``TAIL_SLOT``, and every
statistics word. ``SWQ_POP0`` and ``SWQ_POP1`` are write
only and read as zero without an error. The ring geometry is ``SEGMENT``, ``RING_BASE_LO``,
``RING_BASE_HI``, ``RING_SLOTS`` and ``RING_STRIDE``, and a stream is enabled
while its ``CTRL`` bit 0 is set. In ``MODE`` path A and path B must be below
``num_paths`` and the template below ``num_templates``. In ``MODE_PARITY`` k
must be at most 32, r at most 4, and context A and context B below
``num_parity_ctx``. In ``SHIFT`` only the g field is checked, like the
fields of ``MODE``, and the reserved bits of the word are ignored.

The rule that ``RING_STRIDE`` must be at least ``1 + SEGMENT / 64`` is not
checked, because it spans two registers.

4.3 Register fields
-------------------

Registers keep only their fields, and reserved bits read as zero. The fields
of the registers kept in this unit are given in the table below.

========================== ============================== ==========
Register                   Stored bits                    Reset
========================== ============================== ==========
``CLOCK_ENABLE``           12:0                           0
``INT_MASK``               8:0                            0
``EVENT_THRESHOLD``        6:0                            1
``TICK_DIV``               15:0                           64
``PACER_LEAD``             15:0                           240
``REPORT_PORT``            15:0                           0x4A53
``GROUP_TIMEOUT``          23:0                           0
``PROBE_INTERVAL``         23:0                           1024
Path ``PORT``              0                              0
Path ``RATE``              31:0                           0
Path ``DEPTH``             31:0                           0
Path ``RETX_FRACTION``     15:0                           0
Path ``FLOOR``             31:0                           0
Path ``CEILING``           31:0                           0
Path ``LOSS_LIMIT``        15:0                           0
Path ``RTT_LIMIT``         31:0                           0
Path ``STEP``              31:0                           0
Path ``SHIFT``             11:8 (g) and 3:0 (n)           0
``CTRL``                   15:8 and 0, bit 1 reads 0      0
``SEGMENT``                7:0                            128
``RING_BASE_LO``           31:6                           0
``RING_BASE_HI``           7:0                            0
``RING_SLOTS``             4:0                            0
``RING_STRIDE``            11:0                           129
``RATE``                   31:0                           0
``RETENTION``              23:0                           0
``MODE``                   28:24, 20:16, 15:8, 3:0        0
``MODE_PARITY``            28:24, 20:16, 10:8, 5:0        0
========================== ============================== ==========

``CLOCK_ENABLE`` drives ``clock_enable_o`` from its flops, one bit per
clock gate in the order of ``clock_gate_e``. ``EVENT_THRESHOLD`` is kept in
``jsn_regs_events``. ``STATUS`` bit 0 reads ``CTRL`` bit 0 of the stream and
bit 1 its bit of ``stream_stopped_i``.

The path registers are kept in ``jsn_regs_path`` as flops, 233 bits per path
(7,456 for 32 paths), each loaded only by a write to it. ``RATE`` reads back
the value written, although the write also sets ``RATE_NOW`` in the path
rate unit. ``RATE_NOW`` and ``SRTT`` return ``path_rate_i`` and
``path_srtt_i`` of the path in the execute cycle.

5 Configuration bus
===================

Every write that completes without ``pslverr`` to a global, path, stream or
template address is sent on the configuration bus, with ``cfg_wr_o.addr`` the
word address (``paddr`` with bits 1:0 cleared) and ``cfg_wr_o.data`` the
write data as written, reserved bits and the commit bit included. The bus
write is one cycle long and falls in the cycle in which ``pready_o`` is high.
Receivers decode the fields they use. W1C writes to ``INT_STATUS`` and
``EVENT_STATUS`` and writes to ``SWQ_POP0`` and ``SWQ_POP1`` are sent as
well. ``PROBE_INTERVAL`` reaches the retransmit scheduler this way.

A ``CTRL`` write with the commit bit is sent after the mode commit handshake,
so an enable in the same write reaches the other units only once the buffer
manager holds the new mode. A refused commit sends nothing. The path
registers from ``FLOOR`` to ``SHIFT`` reach the path rate unit this way.

6 Stream copy RAM
=================

The writable stream registers and the committed mode are kept in a
``jsn_ram_sp`` of ``num_streams`` x 16 words of 32 bits, addressed by stream
and word (register offset / 4). Words 0 to 9 hold ``CTRL`` to
``MODE_PARITY``, words 10 and 11 hold ``MODE_ACTIVE`` and ``PARITY_ACTIVE``,
and words 12 to 15 are not used. The full-size RAM (2,048 x 32) maps to SRAM
macros in the wrapper, and the reduced one (128 x 32) stays in flops.

The RAM has no reset, so a written flag per stream is kept in flops and
cleared by reset. A read of a stream whose flag is clear returns the reset
value from a table. The first write to a stream after reset first writes the
reset values into words 0 to 11 (12 cycles) and then sets the flag, so later
reads come from the RAM. The enable bit of each stream is also kept in flops,
for the ``STATUS`` read and for the ring write check, so neither needs a RAM
read.

7 Mode commit
=============

A ``CTRL`` write with bit 1 set reads ``MODE`` and ``MODE_PARITY`` from the
RAM and raises ``mode_commit_valid_o`` with the stream and the decoded mode
from registers, held until ``mode_commit_ready_i``. After the handshake the
unit writes the two words to ``MODE_ACTIVE`` and ``PARITY_ACTIVE``, writes
``CTRL`` without the commit bit, updates the enable flag, sends ``CTRL`` on
the configuration bus and completes the access. The fields of ``mode_t`` are
taken from the shadow words as in the table below.

================== ===================
``mode_t`` field   Source
================== ===================
``ip_version``     ``MODE`` bit 0
``vlan``           ``MODE`` bit 1
``two_path``       ``MODE`` bit 2
``overflow``       ``MODE`` bit 3
``template_index`` ``MODE`` bits 15:8
``path_a``         ``MODE`` bits 20:16
``path_b``         ``MODE`` bits 28:24
``k``              ``MODE_PARITY`` bits 5:0
``r``              ``MODE_PARITY`` bits 10:8
``ctx_a``          ``MODE_PARITY`` bits 20:16
``ctx_b``          ``MODE_PARITY`` bits 28:24
================== ===================

A commit to a stream never written commits the reset mode (all zero). A
``CTRL`` write without bit 1 sends no commit.

The buffer manager answers every commit with ``mode_commit_ready_i`` and, in
the same cycle, ``mode_commit_refused_i``, which is ignored while
``mode_commit_ready_i`` is low. A refused commit completes the ``CTRL``
write with ``pslverr`` in the cycle after the handshake. ``MODE_ACTIVE``,
``PARITY_ACTIVE``, ``CTRL`` and the enable flag keep their values and
nothing is sent on the configuration bus (``a_refused_commit_error``). The
first-write fill, if the write started one, has already run and is not
undone, which is invisible to software. The buffer manager counts
``COMMIT_REFUSED``. The other units see the commit as not taken, because the
top level gives them ``mode_commit_ready & !mode_commit_refused``.

8 Stream status
===============

A read of ``NEXT_SEQ``, ``SEND_SLOT`` or ``TAIL_SLOT`` raises
``status_req_valid_o`` with the stream until ``status_req_ready_i``, then
waits for ``status_rsp_valid_i`` and returns ``next_seq``, ``send`` or
``tail``. A response in the cycle of the request handshake is taken. There is
no time-out, so the access relies on the latencies of section 3.2.

A write to ``NEXT_SEQ`` of a disabled stream makes the same status read. If
the response shows ``head`` equal to ``tail`` (empty ring), the write is sent
on the configuration bus and completes. The buffer manager and the
retransmit scheduler set the stream's next sequence number, ACK point and
window base from it. Otherwise the write completes with ``pslverr`` and is
not sent. ``NEXT_SEQ`` is not stored here, and a write of it does not start
the first-write fill.

9 Software receive queues
=========================

``SWQ_STATUS0`` and ``SWQ_STATUS1`` return ``swq_status_i`` of the execute
cycle, with the length of the oldest frame in bits 13:0, its error flag in
bit 15 and the number of frames in bits 23:16. A write with bit 0 set to
``SWQ_POP0`` or ``SWQ_POP1`` raises ``swq_pop_o`` of that port for one cycle,
the cycle in which ``pready_o`` rises.

A read of window ``p`` at word ``w`` raises ``swq_read_o[p]`` in the execute
cycle, with ``swq_word_o[p]`` equal to ``w`` (``paddr`` bits 11:2). The
answer must come with ``swq_data_valid_i[p]`` exactly two cycles later and is
returned as read data. ``swq_word_o`` of both ports holds the address bits of
the last access and changes only on a new access.

10 Statistics counters
======================

A statistics address is decoded in the setup phase into ``stat_read_o``
(region, block index and counter) and registered. A read of a low word
raises ``stat_read_valid_o`` for one cycle in the execute cycle and waits.
The statistics unit answers with ``stat_read_rsp_valid_i`` for one cycle
exactly three cycles later, and the unit returns bits 31:0 of
``stat_read_data_i`` and latches bits 63:32. A read of a high word returns
the latched word in the execute cycle and sends no request, whichever
counter the last low-word read named. The latch is 0 after reset.
``stat_read_o`` holds the last statistics address until the next one. As
for the software queues there is no time-out, so a statistics unit that does
not answer holds ``pready_o`` low.

11 Time of day
==============

A read of ``TOD_LO`` returns ``time_i.tod[31:0]`` of the execute cycle and
latches ``time_i.tod[63:32]`` of the same cycle, which ``TOD_HI`` returns
until the next ``TOD_LO`` read. Software reads ``TOD_LO`` first.

12 Event queue
==============

Events enter a queue of ``event_depth`` entries (64 in both configurations)
in the cycle after they are taken, from which ``EVENT_LO``, ``EVENT_HI``,
``EVENT_STATUS`` and ``INT_STATUS`` bit 0 show them. ``EVENT_LO`` returns the
number of the oldest event. ``EVENT_HI`` returns bit 31 set, the kind in bits
18:16 and the stream in bits 6:0, and a read of it pops the event. Both read
as zero when the queue is empty, and a read of ``EVENT_HI`` then pops
nothing. Software reads ``EVENT_LO`` before ``EVENT_HI``.

The queue has two sources. Unrecoverable events of the retransmit scheduler
wait for space: ``unrec_ready_o`` is high while an entry is free, and an entry
freed by an ``EVENT_HI`` read in the same cycle counts as free. Drop events of
the buffer manager cannot wait. The outcome of each case is given in the
table below, where free entries are counted after the pop of the cycle.

============ ======================= ===================== ==========================
Free entries Unrecoverable event     Drop event            Order
============ ======================= ===================== ==========================
2 or more    Queued                  Queued                Unrecoverable event first
1            Queued                  Lost                  None
0            Waits                   Lost                  None
============ ======================= ===================== ==========================

A lost drop event pulses ``EVENTS_LOST`` and sets the overflow bit of
``EVENT_STATUS`` (bit 31) and the event lost cause of ``INT_STATUS`` (bit 1).
These two are separate flags, each cleared by writing 1 to its own bit.
``EVENT_STATUS`` bits 15:0 show the level. The queue is a flop array with a
read pointer, a write pointer and a level, and takes two entries per cycle.

13 Global counters
==================

The 28 global counters (``NumGlobalCounts`` of ``jsn_pkg``) are 32-bit flops
that wrap. The counter array, its read multiplexer and the address decode
are sized from ``NumGlobalCounts``, and an elaboration check in
``jsn_regs_events`` stops a build whose ``count_pulse_t`` or counter block
does not match it. Counters 22 to 25 (``PARITY_FRAMES``,
``GROUPS_POISONED``, ``COMMIT_REFUSED``, ``RATE_DECREASE``) are pulsed by
the framers, the buffer manager and the path rate unit, and counters 26 and
27 (``REPORTS_REJECTED_0`` and ``_1``) by the report parsers. Counter ``n`` adds one in
the cycle after ``count_i[n]`` is high, at most one per cycle. ``EVENTS_LOST``
is also pulsed by a lost event inside this unit, and a pulse from both in one
cycle adds one. ``UNRECOVERABLE`` is counted from ``count_i`` like the
others, so the retransmit scheduler pulses it when ``unrec_ready_o`` takes its
event. A counter loads only when it counts.

The 14 port guard counters (``NumGuardCounts``) are kept in
``jsn_port_guard`` on the power-on reset and reach this unit on
``guard_count_i``. A read of ``GUARD_COUNT[n]`` returns ``guard_count_i[n]``
as it is in the cycle after the setup phase, through the same read path as
the global counters. While the engine is in reset a read of a guard counter
is refused with ``pslverr`` like every other access (section 3.3), so the
guard counters are read after the engine has left reset.

14 Interrupt
============

The interrupt causes are given in the table below. ``irq_o`` is the register
of ``|(INT_STATUS & INT_MASK)``, so it follows a cause by one cycle. A sticky
cause is set in the cycle after its source and cleared by writing 1 to its
bit. A level cause follows its condition, and a write of 1 to it has no
effect.

=== ======================== ======== ===========================================================
Bit Cause                    Kind     Source
=== ======================== ======== ===========================================================
0   Event queue level        Level    Queue level at least ``EVENT_THRESHOLD``
1   Event lost               Sticky   A drop event lost to a full queue
2   DRAM error               Sticky   ``count_i`` of ``READ_ERROR`` or ``WRITE_ERROR``
3   Software queue 0 frame   Level    ``swq_status_i[0].frames`` not 0
4   Software queue 1 frame   Level    ``swq_status_i[1].frames`` not 0
5   Commit refused           Sticky   ``count_i`` of ``COMMIT_REFUSED``
6   Ingest error             Sticky   ``count_i`` of ``INGEST_PROTOCOL``
7   Stray response           Sticky   ``count_i`` of ``STRAY_WRITE_RESP`` or ``STRAY_READ_RESP``
8   Loss counted             Sticky   A drop event on ``event_valid_i`` (kind 1 or 2), queued or
                                      lost, or an unrecoverable event taken
                                      (``unrec_valid_i && unrec_ready_o``)
=== ======================== ======== ===========================================================

Cause 8 is set by every event that the statistics unit counts in a
stream's ``DROPS`` or ``UNRECOVERABLE``, so it is raised also when the
event itself is lost.

15 Requests that meet
=====================

The outcome wherever two requests meet in the register unit is given in the
table below. A request meets a register access when it arrives in the execute
cycle of the access, except in the last two rows.

================================================ ==================================================
Requests                                         Outcome
================================================ ==================================================
``EVENT_HI`` read and a new event                The read pops the oldest event and returns it. The
                                                 new event is queued behind it, also on a full
                                                 queue.
Other event register read and a new event        The read shows the queue without the new event.
Counter read and a pulse of that counter         The read returns the value before the pulse. The
                                                 pulse is counted.
W1C of a sticky bit and a new cause              The bit stays set.
Lost event and an ``EVENTS_LOST`` pulse          One increment.
Unrecoverable and drop event                     As in the table of section 12.
``EVENT_HI`` read and a waiting event            The unrecoverable event takes the freed entry.
``SWQ_POP`` write and a frame arriving           The pop removes the oldest frame. The report
                                                 parser queues the new one behind it.
``CTRL`` write with enable and commit            The enable reaches the other units after the
                                                 buffer manager holds the new mode. If the
                                                 commit is refused, the enable does not apply.
``RATE_NOW`` or ``SRTT`` read and a change       The read returns the value in the execute
                                                 cycle.
``EVENT_THRESHOLD`` write and a new event        Cause 0 compares the level after the event
                                                 with the threshold after the write.
Statistics high-word read after another low      Returns the word latched by the last low-word
word                                             read, whichever counter it named.
Reset and an access in progress                  The access is dropped (section 3.3).
================================================ ==================================================

16 Time base
============

The time-of-day register loads ``tod_ns_i`` every cycle, so ``time_o.tod`` is
``tod_ns_i`` one cycle earlier. ``time_o.cycle`` is a 32-bit counter that
is 0 in reset and counts the clock edges after it. A down counter gives
``time_o.tick`` for one cycle every ``TICK_DIV`` cycles, and
``time_o.ticks`` adds one in the cycle of each tick. After reset the first
tick comes with the 64th clock edge, in the cycle in which ``time_o.cycle``
reads 64.

The time base decodes ``TICK_DIV`` from the configuration bus and keeps its
own copy (reset 64). A write applies from the first tick after the cycle of
the bus write, so the period that starts with that tick has the new length. A
write of 0 is ignored, and the register unit never sends one. With
``TICK_DIV`` of 1 the tick is high in every cycle.

17 Power
========

Only ``tod`` and the cycle and tick down counters change every cycle. The
other registers load only when their data changes: the configuration copies
on a write, the response registers on a read, the counters on a pulse and
the tick counter on a tick. The stream copy RAM is enabled only for an
access. The software queue read and pop strobes are single cycles, and
``swq_word_o`` changes only with a new access.

18 Assertions
=============

The modules end with the concurrent assertions below.

=================================== ============================================================
Assertion                           Checks
=================================== ============================================================
``a_commit_stable``                 Mode commit valid and data held until ready
``a_status_stable``                 Status request valid and stream held until ready
``a_status_expected``               A status response comes only while one is awaited
``a_apb_stable``                    APB request held until ``pready``
``a_apb_access_follows_setup``      The execute cycle is an access phase
``a_pready_low_in_access``          ``pready`` low while an access is in progress
``a_cfg_on_success``                A bus write only with a response without error
``a_refused_commit_error``          A refused commit completes with ``pslverr`` and no bus write
``a_read_only_refused``             No write of ``RATE_NOW`` or ``SRTT`` reaches the path registers
``a_gain_in_range``                 No ``SHIFT`` write with g above 8 reaches the path registers
``a_pready_bound``                  At most 53 wait states in an access
``a_okay_out_of_reset``             An access completes without ``pslverr`` only out of reset
``a_swq_answer``                    A window read is answered exactly 2 cycles later
``a_swq_expected``                  A window answer comes only while one is awaited
``a_stat_answer``                   A statistics read is answered exactly 3 cycles later
``a_stat_expected``                 A statistics answer comes only while one is awaited
``a_stat_read_only``                No write to a statistics word is taken
``a_level_bound``                   Event queue level at most ``event_depth``
``a_unrec_stable``                  A waiting unrecoverable event is held unchanged
``a_unrec_first``                   No drop event is queued past a waiting unrecoverable event
``a_lost_only_full``                Drop events are lost only as in section 12
``a_tick_counts``                   The tick counter changes exactly with a tick
``a_tick_period``                   A tick comes only at the end of a period
=================================== ============================================================

19 Verification
===============

19.1 Testbenches
----------------

``make test-regs`` compiles ``sw/jsn_regs.h`` with
``cc -std=c11 -Wall -Werror -fsyntax-only``, builds and runs
``dv/regs/header_dump.c``, and builds and runs ``tb_regs`` twice (reduced
configuration with seed 1, full configuration with seed 2) and ``tb_timebase``
(seed 3). The testbenches are built by Verilator with assertions on, from a
random initial state.

``tb_regs`` drives the unit with an APB master task set (write, read,
expected error, with a cycle watchdog per access), stand-ins for the buffer
manager's commit and status handshakes with random delays (0 included), and
generators of drop events, held unrecoverable events and counter pulses,
software queue stand-ins that answer window reads two cycles later and count
pops, and a statistics unit stand-in that answers three cycles after each
request with a value of its own for every counter and logs the requests. A reference model written from the specification predicts, in every
execute cycle, the error and read data of the access and the configuration
bus write, and follows the event queue with both sources, ``unrec_ready_o``,
the counters, the sticky and level causes, ``irq_o`` and ``clock_enable_o``
cycle by cycle, and the latched statistics high word. ``tb_timebase``
checks every output in every cycle against a model of the tick period rule.

The test cases are listed in the table below.

====================== ==================================================================
Test                   Covers
====================== ==================================================================
``reset_values``       Reset value of every register of every path and stream, of
                       ``clock_enable_o`` and of the statistics high word
``access_types``       Read-write readback with random and all-ones data, read-only
                       writes, template writes and reads, ignored address bits 1:0
``pslverr``            Every case of section 4.2 with the limits on both sides, no effect
                       and no bus write on an error, ring writes while enabled,
                       statistics writes and unmapped statistics addresses with no
                       request
``stream_readback``    First write and fill, random writes to every word of every stream
``mode_commit``        Decoded mode, access held until the handshake, bus write after it,
                       active words, enable by a commit, commit of an unwritten stream
``status_read``        Request stream and response data with delays 0, 3 and 25
``tod_latch``          ``TOD_HI`` holds the word latched by ``TOD_LO``
``event_order``        Order, empty reads, random events with reads and counter pulses
``event_overflow``     Loss, ``EVENTS_LOST``, both overflow flags, clear and loss in one
                       cycle, pop and push on a full queue
``counters``           Random pulses, pulse in the access cycle of a read, wrap
``interrupt``          Causes 0 to 2 raised, masked and cleared, cause and clear in one
                       cycle
``reset_mid_access``   Reset during a commit, a status read, a write, a fill and an event
                       read, each followed by an access in the first cycle after reset
``wait_states``        The wait states of section 3.1
``swq_window``         Window reads of both ports, word decode, among other traffic
``swq_pop``            Pops of both ports with bit 0 set and clear, status readback
``swq_interrupt``      Causes 3 and 4 raised, masked, not cleared by W1C, falling
``unrec_wait``         Unrecoverable events held at a full queue, drop events lost and
                       counted meanwhile, every unrecoverable event read once in order
``unrec_and_drop``     Both sources in one cycle with 2, 1 and 0 entries free
``pready_bound``       Commit, status read, ``NEXT_SEQ`` write and window read at the
                       longest latencies of section 3.2, with random traffic
``next_seq``           ``NEXT_SEQ`` writes with random enable and ring states
``header``             Header addresses, indices, kinds and masks against ``jsn_pkg``,
                       and a mode built from the header fields
``path_registers``     Reset values of ``FLOOR`` to ``SRTT`` of every path, all-ones and
                       random readback, ``SHIFT`` with g from 0 to 15 and reserved bits
                       set, partial strobes, writes to ``RATE_NOW`` and ``SRTT``, reads
                       and writes of offsets 0x30 to 0x7C, ``RATE_NOW`` and ``SRTT``
                       following changing inputs, ``RATE`` keeping the value written
``commit_refused``     Refused commits with delays 0 to 39: ``pslverr``, wait states,
                       no bus write, active words and enable unchanged, a refused commit
                       on the first write, random mix of taken and refused commits
``counter_indices``    ``COUNT[22]`` to ``COUNT[27]`` count the pulses of
                       ``CntParityFrames`` to ``CntReportsRejected1``, ``COUNT[28]`` to
                       ``COUNT[31]`` unmapped
``clock_enable``       ``clock_enable_o`` after reset, each bit alone, all ones, reserved
                       bits, a refused partial write, random values
``event_threshold``    Cause 0 below and at thresholds 1, 2, 7, 63 and 64, not cleared
                       by W1C, falling after a pop, threshold lowered under the level,
                       random thresholds 0 to 66 with events
``interrupt_causes``   Causes 5 to 8 raised by each source, masked, kept by a W1C of
                       other bits, cleared, set again in the cycle of the clear, cause 8
                       from a drop event, an unrecoverable event and a lost drop event,
                       not from counter pulses, random traffic with every mask
``statistics``         Every counter of the first and last block of each region and some
                       between, request fields, 5 and 2 wait states, high word of another
                       counter, high word zero after reset, random mix with other
                       traffic
``guard_counters``     Every ``GUARD_COUNT[n]`` with random input values, values changed
                       between reads, refused writes, ``GUARD_COUNT[14]`` unmapped
``access_in_reset``    Reads and writes of ``TICK_DIV``, ``ID``, ``GUARD_COUNT[0]`` and
                       ``CLOCK_ENABLE`` in an engine reset that starts at a clock edge:
                       no wait state, ``pslverr``, ``prdata`` zero, no bus write, reset
                       values read after it
``first_cycle_access`` Setup phase in the last cycle of the engine reset and access
                       phase in the first cycle after it: at least two wait states, no
                       ``pslverr``, a write of ``TICK_DIV`` taken, a read returning 64
``reset_and_count``    Time base reset values, default period
``period_change``      Writes before, on and after a tick, periods 1 and 65,535, zero and
                       other addresses ignored, random periods
``reset_mid_run``      Time base reset while running, first cycle after reset
====================== ==================================================================

The counter wrap test presets a counter to all ones with a ``force`` on the
counter register, because 2^32 pulses cannot be simulated.

19.2 Results
------------

``make test-regs`` reported 62 PASS lines and no FAIL: the header compile,
29 tests in each of the two configurations and 3 time base tests.

The checks were tried against three deliberate test bugs, each applied to a
copy of the tree and not kept: a refused commit taken as accepted was
stopped by ``a_refused_commit_error``, a ``SHIFT`` check that accepts g of 9
by ``a_gain_in_range``, and ``RATE_NOW`` read from the wrong path by the
``reset_values``, ``access_types`` and ``path_registers`` checks. A counter
decode that stops at 22 counters failed ``reset_values``, ``event_order``,
``counters``, ``interrupt`` and ``counter_indices`` in both configurations.
These test bugs were run before the statistics reads, ``EVENT_THRESHOLD``
and causes 5 to 8 were added, and have not been repeated since.

20 Limitations
==============

The items below are not part of this release.

* Template readback.
* A time-out on the status and commit handshakes and on the statistics
  read. The bound of section 3.2 holds only with the stated latencies of the
  buffer manager and the statistics unit.
