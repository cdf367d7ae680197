===========================================
jsn_framer: header builder and framer
===========================================

1 Design
========

Each egress port has one ``jsn_framer``. It takes frame descriptors and
payload beats from the read engine, builds the Ethernet, optional 802.1Q,
IPv4 or IPv6, UDP and application headers from the stream's template and
the descriptor, and sends the headers and then the payload, shifted to
follow them, on its 256-bit AXI4-Stream port. The UDP checksum is completed
from the descriptor's payload partial and the departure time, so a frame is
sent cut-through. Both framers read their templates from one
``jsn_template_ram``.

Each framer also holds its port's parity encoder (``jsn_parity``, datasheet
``unit_parity.rst``). The payload of every first departure in a parity group
is accumulated into the group's context while the frame is sent, and the
parity frames that the read engine queues behind the members are sent from
the context's rows (section 9).

The unit is built from the modules in the table below.

======================== ==================================================================
Module                   Contents
======================== ==================================================================
``jsn_template_ram``     Template storage, template write decode, read arbitration
``jsn_framer``           Session numbers, path sequence numbers, choice of the next frame
``jsn_framer_hdr``       Descriptor fields, template read, header assembly, checksum trees,
                         departure fill-in
``jsn_framer_align``     Header beats, payload realignment, output register, reset abort beat
``jsn_framer_parity``    Parity feed and its FIFO, row preparation, parity payload source,
                         poison marks, group done and counters
``jsn_parity``           Parity encoder (``jsn_parity_lanes``, ``jsn_parity_readout``,
                         ``jsn_gf_mul``)
======================== ==================================================================

2 Ports
=======

2.1 jsn_framer
--------------

The ports of ``jsn_framer`` are listed in the table below. The parameters
are ``Cfg``, ``PortIndex`` (the egress port it serves) and the types
``frame_desc_t``, ``egress_beat_t``, ``template_req_t``, ``template_rsp_t``
and ``parity_done_t``.

======================= ===== ================= ======================================================
Port                    Dir   Type              Function
======================= ===== ================= ======================================================
``clk``                 in    logic             Clock
``rst_n``               in    logic             Reset, asserted asynchronously, released synchronously
``time_i``              in    time_t            ``tod[31:0]`` and ``cycle`` are used
``cfg_wr_valid_i``      in    logic             Configuration write
``cfg_wr_i``            in    cfg_write_t       Only ``CTRL`` of each stream is decoded
``data_fd_*``           both  frame_desc_t      Data and parity frame descriptors (valid, ready, data)
``data_beat_*``         both  egress_beat_t     Data payload beats
``retx_fd_*``           both  frame_desc_t      Retransmission frame descriptors
``retx_beat_*``         both  egress_beat_t     Retransmission payload beats
``tpl_req_valid_o``     out   logic             Template read to ``jsn_template_ram``, held until ready
``tpl_req_ready_i``     in    logic
``tpl_req_o``           out   template_req_t    Template index
``tpl_rsp_valid_i``     in    logic             Template bytes, one cycle after ready
``tpl_rsp_i``           in    template_rsp_t
``m_tvalid_o``          out   logic             Egress AXI4-Stream
``m_tready_i``          in    logic
``m_tdata_o``           out   logic [255:0]
``m_tkeep_o``           out   logic [31:0]
``m_tlast_o``           out   logic
``m_tuser_o``           out   logic             Abort, valid on the ``tlast`` beat
``frame_start_o``       out   logic             The MAC takes the first beat of a frame
``depart_valid_o``      out   logic             Departure, high with ``frame_start_o``
``depart_o``            out   depart_t          Port, kind, stream, path, sequence number,
                                                ``tod[31:0]`` and length (section 7) of the
                                                departing frame, ``in_group`` for a group
                                                member, ``slot`` the ``group_slot``
``count_o``             out   count_pulse_t     Pulses of ``CntParityFrames`` and
                                                ``CntGroupsPoisoned`` (section 9.5), other bits zero
``parity_done_valid_o`` out   logic             The last parity frame of a group has ended
``parity_done_o``       out   parity_done_t     Stream, slot, context, count and wire length of the
                                                group's parity frames
``active_o``            out   logic             Clock gate request (section 12)
======================= ===== ================= ======================================================

2.2 jsn_template_ram
--------------------

The ports of ``jsn_template_ram`` are listed in the table below. Read ports
are indexed by the egress port, ``Cfg.num_ports`` of them.

===================== ===== ================= ======================================================
Port                  Dir   Type              Function
===================== ===== ================= ======================================================
``clk``               in    logic             Clock
``rst_n``             in    logic             Reset
``cfg_wr_valid_i``    in    logic             Configuration write
``cfg_wr_i``          in    cfg_write_t       Writes inside the template window are decoded
``rd_req_valid_i``    in    logic [P-1:0]     Read request per framer
``rd_req_ready_o``    out   logic [P-1:0]     Read granted in this cycle
``rd_req_i``          in    template_req_t    Template index, unpacked array ``[P]``
``rd_rsp_valid_o``    out   logic [P-1:0]     Response, one cycle after the grant
``rd_rsp_o``          out   template_rsp_t    Bytes 0 to 67 of the entry, unpacked array ``[P]``
``active_o``          out   logic             Activity, enable of the unit's clock gate
===================== ===== ================= ======================================================

The framer section of ``jsn_pkg`` holds the shared definitions, listed in
the table below.

=========================== ====================================================================
Name                        Definition
=========================== ====================================================================
``header_layout_e``         ``{ip_version, vlan}`` of the mode: IPv4, IPv4 with 802.1Q, IPv6,
                            IPv6 with 802.1Q
``TemplateStoredWords``     17, the words of an entry that are stored
``template_req_t``          ``index`` (8 bits)
``template_rsp_t``          ``bytes`` (544 bits, byte ``i`` in bits ``8i+7:8i``)
``MaxHeaderBytes``          98
``FrameBeatCountW``         10, wide enough for any 14-bit descriptor length
=========================== ====================================================================

3 Template RAM
==============

3.1 Organisation
----------------

The templates are held in one ``jsn_ram_sp`` of ``Cfg.num_templates``
words of 544 bits. Word ``t`` holds bytes 0 to 67 of entry ``t``, byte
``i`` in bits ``8i+7:8i``. A configuration write to
``RegTemplateBase + 128 t + 4 w`` with ``w`` below 17 writes bits
``32w+31:32w`` of word ``t`` through the bit mask, so only the macro column
of that word is enabled. Writes to words 17 to 31 are accepted and dropped,
because the longest header (IPv6 with 802.1Q) ends at byte 66 and the
framer never reads beyond it. At full size the RAM holds 139,264 bits, where
whole 128-byte entries would need 262,144.

The RAM has no reset. Templates written before a reset are still in place
after it, which the reset test relies on.

3.2 Arbitration
---------------

The configuration bus cannot wait, so a template write always takes the
RAM. In any other cycle one read request is granted, round robin between
the framers. ``rd_req_ready_o`` is the grant, the RAM is read in that cycle,
and ``rd_rsp_valid_o`` of the granted framer is set in the next cycle with
the RAM output. The outcomes where two requests meet are listed in the
table below.

============================================== =====================================================
Requests                                       Outcome
============================================== =====================================================
Template write and a read in the same cycle    The write is done, the read waits for the next cycle
Reads of both framers in the same cycle        The framer after the one granted last goes first
Write to an entry and a read of that entry     The read returns every word written before the
                                               cycle of its grant. Software prepares a new template
                                               in an unused entry and commits a mode that names it
============================================== =====================================================

APB writes come at most every second cycle, so a framer loses at most one
round to a write and one to the other framer.

3.3 Clock gating
----------------

The template RAM runs on gate 11 of the block. ``active_o`` is high in reset,
with any configuration write, with a read request of either framer, and
while a response valid must fall. It is combinational from these inputs and
flops. The RAM is enabled only for a template write or a granted read, so it
is never enabled with the gate closed. The RAM output holds while the gate is
closed, and a framer takes the template bytes in the cycle of
``rd_rsp_valid_o``. The assertions ``a_active_inputs`` and ``a_ram_active``
check both rules while the gate is open. The unit has no testbench of its own
that gates it, so its gating is exercised only by the top-level tests.

4 Choice of the next frame
==========================

4.1 Header build and start
--------------------------

A framer holds the header of at most one frame. It begins the next header
when the header builder is idle, no header is held, and the frame being
sent has at most ``TakeLead`` (7) beats left to load into the output
register, or no frame is being sent. The builder copies the fields of the
presented descriptor but does not take it. A descriptor is taken
(``data_fd_ready_o`` or ``retx_fd_ready_o``) in the cycle after its frame
starts, which is the cycle after header beat 0 is loaded into the output
register. A parity descriptor is copied only once its row has been
prepared, and its frame starts only when its first payload beat is ready
(section 9). The read engine holds a presented descriptor unchanged, so the
copy and the descriptor taken agree (``a_consume_valid``).

``TakeLead`` covers the header build (five cycles, section 5), one round
lost to the other framer and one to a template write. A frame of fewer than
eight beats (nine with IPv6 and 802.1Q) releases its header too late for
the next header to be ready at its end, and the port idles between frames
(section 11).

4.2 Order rule
--------------

The retransmit input carries retransmissions and probes. The framer
chooses the retransmit input when it presents a descriptor, unless a data
descriptor is also presented and is urgent. A data frame is urgent when
its deadline has not passed and comes before the end of the retransmission,
as in the rule below, with 32-bit arithmetic.

  ``urgent = !(deadline - time_i.cycle)[31] && (deadline - (time_i.cycle + B))[31]``,
  where ``B`` is the retransmission's length in beats,
  ``ceil((header bytes + L) / 32)``, with ``L`` taken as 0 for a probe.

A data frame whose deadline has passed is late whichever frame goes first,
so it never holds a retransmission or probe back, also on a port that runs
behind its streams' rates. A probe is chosen ahead of a data frame of its
own stream even when that frame is urgent. Such a frame was granted after
the probe's check (interface section 7.8) and carries the probe's sequence
number, which must not be sent before the probe.

The choice is evaluated in every cycle in which both inputs present a
descriptor. In any other cycle ``time_i.cycle`` is replaced by zero at the
adder input, so the compare holds still on an idle port. When a header is being built or is
held and has not started, and the choice now names the other input, the
framer registers a mismatch. The start is held off while the mismatch is
set, and a held header is dropped and rebuilt from the other input. A
retransmission presented up to the cycle before a data frame starts
therefore goes first, and a data frame that becomes urgent behind a held
retransmission header goes first. A data frame is urgent only in the last
``B`` cycles before its deadline, so while a header waits the choice changes
at most twice: to the data frame when it becomes urgent, and back when its
deadline passes. A dropped header costs one more template read and about
six idle cycles on the port.

4.3 Numbers from the stream and path
------------------------------------

The stream's session number and the path's sequence number are read when
the header build begins. The session numbers are a copy of bits 15:8 of
every ``CTRL`` write, one 8-bit register per stream. The path sequence
numbers are one 16-bit counter per path, incremented at each departure
(section 7), so each framer counts the frames it sends on each path, from 0
after reset. A dropped header uses no number. Retransmissions, probes and
aborted frames also take a number.

5 Header build
==============

The header is built in the cycles listed in the table below, counted from
the cycle the descriptor is taken, for a template read granted at once.

====== ==================================================================================
Cycle  Step
====== ==================================================================================
0      Descriptor fields, session number and path sequence number registered. Group,
       index, k, r and the last-of-group flag are taken from ``group``,
       ``group_index``, ``group_k``, ``group_r`` and ``group_last`` for a group member
       (data frame with ``group_r`` above zero) or parity frame, and are zero otherwise.
       The members-sent field is ``group_sent`` for a parity frame and zero otherwise.
       The length, checksum partial and sample time are zero for a probe, and the
       sample time is zero for a parity frame
1      Template read requested and granted, RAM read
2      Template bytes arrive. The header register (98 bytes) is written with template
       bytes 0 to 65, the lengths, zero checksum fields and the application header
       without the departure time. The inputs of both checksum trees are loaded
3      First half of each adder tree
4      Sums ready. The IPv4 header checksum is written into the header register and the
       UDP partial sum is registered. The header is ready from cycle 5
====== ==================================================================================

Each round of template arbitration lost adds one cycle to steps 2 to 4.

The application header follows the interface specification (section 6.3),
with the fields in the table below.

====== ====================================================================================
Offset Contents
====== ====================================================================================
0      Type 2 for a parity frame, else 1, in bits 7:4. Flag bit 0 for a retransmission,
       bit 1 the last-of-group flag of a member or parity frame, bit 2 for a probe
1      Session number
2      ``{stream, path, r, 0}``, 16 bits
4      Sequence number, 32 bits
8      ``release_point``, 32 bits
12     Group number, 16 bits
14     ``{group_index, k, members sent, length}``, 32 bits
18     Path sequence number, 16 bits
20     Sample time of the descriptor, 64 bits
28     Departure time, filled at departure (section 7)
====== ====================================================================================

A probe is a header-only frame with payload length 0 and UDP length 40.
A parity frame takes its length and checksum partial from its row (section
9.2) in place of the descriptor's, which are zero.
It has no payload beats, so after the whole header beats the header tail is
sent as the flush beat (section 8) with ``tlast`` set.

6 Checksums
===========

6.1 Fields
----------

The fields that the framer fills are listed in the table below, for a
payload of ``L`` bytes.

========================= ==================================================================
Field                     Value
========================= ==================================================================
IPv4 total length         ``60 + L``
IPv6 payload length       ``40 + L``
UDP length                ``40 + L``
IPv4 header checksum      Complement of the sum of the ten header words, with the checksum
                          word taken as zero, so the template's checksum field is ignored
UDP checksum              Complement of the sum below, 0xFFFF when the complement is zero
========================= ==================================================================

6.2 Arithmetic
--------------

Both sums are ones'-complement sums of big-endian 16-bit words. The IPv4
tree (``jsn_csum_tree``, 9 words) takes the header words without the
checksum field. The UDP tree (``jsn_csum_tree``, 36 words) takes the
source and destination addresses (4 words for IPv4, 16 for IPv6), the
protocol or next-header byte of the template, the UDP length twice (once
for the pseudo-header and once for the UDP header), the two port words, the
first 14 words of the application header and the descriptor's checksum
partial. The payload starts at an even offset in the UDP segment, so the
partial adds to the sum word for word. Both trees have their input register
and one pipeline register, and fold the carries once at the root.

The departure time is the only part of the sum not known in cycle 4. In the
cycle that the first beat leaves, its two words are added to the registered
partial with two end-around adders (``csum_add``), and the result is
complemented and replaced by 0xFFFF when it is zero.

7 Departure time
================

A frame departs in the cycle in which ``m_tvalid_o``, ``m_tready_i`` and the
first-beat flag of the output register are all high. ``frame_start_o`` and
``depart_valid_o`` are high in exactly that cycle, with ``depart_o``
carrying the frame's kind, stream, path and sequence number from the held
header and ``time_i.tod[31:0]``. ``depart_o.bytes`` is the frame length that
the held header gives, the header bytes of the layout plus the payload
length of the descriptor (0 for a probe, 16 plus the row length for a
parity frame, 16 for a parity frame of a poisoned group). The pacer charges
the path with it. Every frame departs this way, aborted frames and probes
included. In the same cycle the header register receives ``time_i.tod[31:0]``
in the last four bytes of the application header and the completed UDP
checksum in the UDP header. The positions are listed in the table below.

================== ================ =================== ===================
Layout             UDP checksum     Departure time      Beats
================== ================ =================== ===================
IPv4               bytes 40 to 41   bytes 70 to 73      1 and 2
IPv4, 802.1Q       bytes 44 to 45   bytes 74 to 77      1 and 2
IPv6               bytes 60 to 61   bytes 90 to 93      1 and 2
IPv6, 802.1Q       bytes 64 to 65   bytes 94 to 97      2 and 2 to 3
================== ================ =================== ===================

Beat 1 is loaded into the output register in the departure cycle, because
the register frees only when beat 0 is taken. For the three layouts with the
checksum in beat 1, that beat takes the checksum straight from the adders.
Every later beat reads the header register, which holds both fields by then.

8 Realignment
=============

The headers end inside a beat, so every payload byte leaves a fixed number
of bytes after its position in the input beats. The layouts are listed in
the table below, where ``o`` is the number of header bytes in the beat that
joins header and payload.

================== ============= ================== ============ =====================
Layout             Header bytes  Whole header beats ``o``        Flush beat when
================== ============= ================== ============ =====================
IPv4               74            2                  10           last beat > 22 bytes
IPv4, 802.1Q       78            2                  14           last beat > 18 bytes
IPv6               94            2                  30           last beat > 2 bytes
IPv6, 802.1Q       98            3                  2            last beat > 30 bytes
================== ============= ================== ============ =====================

After the whole header beats, output bytes 0 to ``o-1`` of each beat are
carried bytes and bytes ``o`` to 31 are input bytes 0 to ``31-o``. The
carried bytes of the first such beat are the header tail, and those of
every later beat are input bytes ``32-o`` to 31 of the previous input beat,
which a 30-byte carry register keeps. When the last input beat holds more
than ``32-o`` bytes (its ``keep`` bit ``32-o`` is set), one more beat is
sent with the carried bytes only, and no input is taken in that cycle.

Every frame therefore has ``ceil((header bytes + L) / 32)`` beats, and the
port sends one beat per cycle while the MAC is ready. The read engine offers
a descriptor only once the payload of its frame will arrive in time
(datasheet of ``jsn_dram_rd``, section 7), so ``m_tvalid_o`` stays high from
the first beat of a frame to its ``tlast`` beat. A payload beat missing in a
cycle where the output register must load is an underrun, and
``a_no_underrun`` reports it. ``data_beat_ready_o`` or ``retx_beat_ready_o`` (the one of the
frame being sent) is high only while payload beats are being taken and the
output register can load.

9 Parity
========

9.1 Feed
--------

A group member is a data frame whose ``group_r`` is above zero.
Retransmissions, probes and data frames with ``group_r`` zero are never
fed. When a member starts, its 16-byte metadata block (interface
specification, section 6.10) is pushed into the feed FIFO, built from the
descriptor fields copied when its header was begun. Every payload beat that
the output stage takes from ``data_beat_i`` is then pushed with its beat
offset, as the read engine sent it and before realignment. The beat that
carries ``last`` ends the member's feed. A beat with ``aborted`` set is not
pushed, and it marks the member's context poisoned (section 9.4).

The metadata block of a member with ``group_index`` 0 carries a clear flag.
At the head of the FIFO the context is cleared first, and the block is
passed to ``jsn_parity`` in a later cycle. This costs one cycle per group.

The FIFO has four entries of 319 bits. The output stage never waits for it.
Pushes come at most one per cycle, and each member adds at least one
cycle without a push (header beat 1) for its metadata block. The encoder
refuses a beat (``acc_ready_o`` low) only when two metadata blocks reach it in
consecutive cycles, which needs a member without payload beats, so the FIFO
drains in every header. ``a_acc_no_overflow`` checks that no push meets a
full FIFO. The deepest level seen by ``make test-framer`` (seeds 1 to 3) is
one entry, and no beat was refused.

9.2 Row preparation
-------------------

A parity descriptor (``KindParity``, length 0, no payload beats) follows the
group's members on ``data_fd``. While it is presented, the framer waits
until no member is being fed and the feed FIFO is empty, so every member
beat ahead of it has reached the encoder. It then requests row
``group_index - group_k`` of ``group_ctx``. The encoder takes the request
once the context has left its pipeline, and in the next cycle the row length
and checksum are registered. The descriptor may then be copied for its
header, with payload length 16 plus the row length and the row checksum as
the payload partial. Until then the data input offers no descriptor to the
header builder, and the retransmit input may go first by the order rule.

For a poisoned context no row is requested. The header gives a payload
length of 16 and a zero checksum partial.

The preparation is kept until the descriptor is taken, so a header dropped
by the order rule (section 4.2) is rebuilt without a new request.

9.3 Parity payload
------------------

The row arrives from the encoder as a metadata beat (16 bytes) and
``ceil(L / 32)`` payload beats for a row length ``L``. The payload of the
parity frame is the metadata parity followed by the payload parity, so
every row beat after the first is sent 16 bytes later. The source keeps the
upper 16 bytes of each row beat and sends them in bytes 0 to 15 of the next
beat, and a last row beat with more than 16 bytes gives one more beat. A
row of length 0 gives its metadata beat alone. The source takes the
metadata beat as soon as it arrives, before the frame starts.

A parity frame starts only when its first payload beat is ready. From then
on no member is fed, because members of later groups follow the parity
frame on ``data_fd``, so the encoder's RAMs are free and its readout
delivers one beat per cycle through its four-entry FIFO. The frame is
therefore sent without a gap, as ``a_no_underrun`` and
``a_no_source_underrun`` check.

A poisoned group's parity frame is given one payload beat with ``keep``
zero, ``last`` and ``aborted``. It leaves as its headers only, with
``tuser`` on the ``tlast`` beat (section 10.1).

9.4 Poison
----------

One poison mark is kept per context. It is set by an aborted beat of a
member and cleared when a member with ``group_index`` 0 of that context
starts. A parity descriptor reads the mark during its preparation, after
every member has been fed.

9.5 Group done and counters
---------------------------

After the MAC takes the ``tlast`` beat of a parity frame, the framer pulses
the signals in the table below in the next cycle.

============================== ==========================================================
Signal                         Pulse
============================== ==========================================================
``count_o[CntParityFrames]``   Every parity frame, aborted ones included
``count_o[CntGroupsPoisoned]`` The last parity frame (``group_last``) of a poisoned group
``parity_done_valid_o``        The last parity frame of every group, poisoned or not
============================== ==========================================================

The fields of ``parity_done_o`` are listed in the table below.

========== ==========================================================================
Field      Value
========== ==========================================================================
``stream`` Stream of the parity frame
``slot``   ``group_slot``
``ctx``    ``group_ctx``
``count``  ``group_r``
``length`` Header bytes of the mode plus 16 plus the row length, or the header bytes
           alone for a poisoned group
========== ==========================================================================

A parity frame departs with kind ``KindParity`` and takes a path sequence
number like any other frame (section 4.3). ``depart_o.in_group`` is set for
members only.

10 Abort and reset
==================

10.1 Abort
----------

A payload beat with ``last`` and ``aborted`` set ends its frame. The output
beat that holds that beat's bytes, or the flush beat after it, has
``tlast`` and ``tuser`` set. The header beats are always sent, so an
aborted frame consists of the headers and the payload bytes presented before
the abort. A beat with ``keep`` zero, as the read engine sends, gives a last
beat that holds the carried bytes only. The lengths and checksums in the
headers are those of the descriptor, and the MAC discards the frame. Every
descriptor taken gives exactly one frame.

10.2 Reset
----------

Reset clears the control state: the builder and output sequencer, the
output register's valid flag, the session numbers (to 0, the reset value of
``CTRL``) and the path sequence counters. The templates are kept (section
3.1). While ``rst_n`` is low ``m_tvalid_o``, ``frame_start_o``, every
ready output and the template requests are low. The descriptor readies are
gated with ``rst_n`` for this, and the beat readies and template requests
follow reset state.

In the first cycle after reset the output register loads one beat with
``tdata`` zero, ``tkeep`` 1, ``tlast`` 1 and ``tuser`` 1, which appears on
the port from the second cycle. It ends any frame that the MAC had open.
``frame_start_o`` does not pulse for it. A descriptor presented in the
first cycle after reset is taken in that cycle, and its frame follows the
abort beat.

11 Timing, throughput and storage
=================================

The figures measured by ``make test-framer`` (seeds 1 to 3) are listed in
the table below.

===================================================== ===================== ==========
Figure                                                Measured              Target
===================================================== ===================== ==========
Egress rate, 8,192-byte payloads, both ports, every   1.0000 beats per      1 beat per
layout, MAC always ready                              cycle (3,111 beats    cycle
                                                      in 3,111 cycles)
Egress rate, frames of 8 beats (9 with IPv6 and       1.000 beats per cycle None
802.1Q) back to back, port 0
Egress rate, frames of 7 beats (8 with IPv6 and       0.881 beats per cycle None
802.1Q) back to back, port 0
Egress rate, 1-byte payloads back to back, port 0     0.400 beats per cycle None
===================================================== ===================== ==========

Frames follow each other with no idle cycle when a frame has at least
eight beats (nine with IPv6 and 802.1Q) and its template read is granted at
once. Shorter frames leave gaps, because the next descriptor can be taken
only once the current header has been loaded, and its header is ready five
cycles later.

The paths that cross the unit's boundary in one cycle are
``m_tready_i`` to ``data_beat_ready_o`` and ``retx_beat_ready_o`` (two
gates, continuing into the read engine's RAM enable), ``m_tready_i`` to
``frame_start_o``, ``depart_valid_o`` and ``depart_o``, and ``m_tready_i``
through the departure fill-in to the output register and the header
register. The order rule (section 4.2) runs from both descriptor inputs and
``time_i.cycle`` through a 15-bit beat count and two 32-bit subtractions
into the mismatch flop and the header builder's field registers. The
longest internal paths are the template RAM output through the layout
multiplexers into the header register and the UDP tree inputs, and
``time_i`` through two 16-bit end-around adders into the output register.
A parity frame adds ``m_tready_i`` through the output stage's payload ready
and the parity source into the pop of the encoder's readout FIFO, and the
row request from ``data_fd_i`` through the context index into the encoder.
No synthesis or static timing run has been made on this unit.

The storage of the unit is listed in the table below.

============================== =============================== =============================
Item                           Size                            Implementation
============================== =============================== =============================
Template RAM                   256 x 544 bits (shared)         ``jsn_ram_sp``
Session numbers                128 x 8 bits per framer         Flops, written on ``CTRL``
Path sequence numbers          32 x 16 bits per framer         Flops
Header register                98 bytes per framer             Flops, loaded on events only
Descriptor fields              about 230 bits per framer       Flops, loaded on a take
Checksum tree registers        about 830 bits per framer       Flops, held while idle
Carry register                 30 bytes and keep per framer    Flops
Output register                292 bits per framer             Flops
Parity context store           1 MB and 32 x 512 bits per      ``jsn_ram_sp`` (datasheet
                               framer                          ``unit_parity.rst``)
Parity feed FIFO               4 x 319 bits per framer         Flops (``jsn_fifo``)
Metadata block and group       about 220 bits per framer       Flops, loaded on a take or
fields, held and sending                                       start of a member or parity
                                                               frame
Parity source carry            16 bytes and keep per framer    Flops
Poison marks                   32 bits per framer              Flops
============================== =============================== =============================

12 Clock gating
===============

Each framer runs on its own gated clock (gate 5 for port 0, gate 6 for
port 1), which ``active_o`` requests. The parity feed and encoder of the
port are on the same clock. The output is combinational from the inputs
and the flops of the unit, and it is high in every cycle in which a flop or
a RAM of the unit can change. It is the OR of the terms in the table below.

================= ===========================================================================
Group             Terms
================= ===========================================================================
Inputs            Configuration write, data and retransmission descriptors and beats
                  presented, template response
Header            Builder not idle (template request, template wait, checksum trees), a
                  header held for the output
Choice            Mismatch flag, descriptor ready pulses
Output            Reset abort beat owed, a frame in progress, the output register holding a
                  beat (also while ``m_tready_i`` is low)
Parity feed       Row request waiting, a member's beats still to feed, the feed FIFO not
                  empty, a readout beat taken, a flush beat, the group done and counter
                  pulses
Encoder           Accumulate, clear and readout request valids, pipeline stages 1 and 2,
                  checksum stages, readout reads to issue or in flight, a readout beat taken
================= ===========================================================================

The encoder's readout needs no edge once its FIFO holds the next beats of
the row, and a presented descriptor keeps the gate open through its valid
until the frame starts. The departure time and the checksum fill-in are taken
in the cycle in which the first beat leaves, which the output register
keeps clocked. The parity RAMs are enabled only by an accumulation read or
write-back and by a readout read, so none is enabled while ``active_o`` is
low. A drained port has ``active_o`` low (section 14).

The multiplier inputs (``s1_data`` and ``s1_coeff`` of ``jsn_parity``) load
only when an accumulate beat is taken, and every checksum tree registers its
words only with a valid input, so these hold still while no frame or parity
data passes. The testbench clocks each framer through ``jsn_clock_gate``
enabled by its ``active_o`` alone.

13 Assertions
=============

The concurrent assertions at the end of the modules are listed in the table
below. They are compiled when ``SYNTHESIS`` is not defined.

============================ ===================== ====================================================
Assertion                    Module                Checks
============================ ===================== ====================================================
``a_one_grant``              template RAM          At most one read granted per cycle
``a_grant_requested``        template RAM          A grant only for a request
``a_write_wins``             template RAM          No read granted in a write cycle
``a_request_held``           template RAM          A waiting request is held unchanged
``a_index_range``            template RAM          Template index below ``Cfg.num_templates``
``a_data_fd_held``           framer                Data descriptor held until taken
``a_retx_fd_held``           framer                Retransmission descriptor held until taken
``a_data_beat_held``         framer                Data beat held until taken
``a_retx_beat_held``         framer                Retransmission beat held until taken
``a_consume_valid``          framer                A descriptor is presented when its frame takes it
``a_fd_kind``                framer                Data on the data input, retransmission or probe on
                                                   the retransmit input
``a_fd_port``                framer                Descriptor is for ``PortIndex``
``a_fd_ranges``              framer                Stream and path inside the configuration
``a_frame_start_single``     framer                No frame start on two consecutive cycles
``a_active_inputs``          framer                ``active_o`` high with any input valid
``a_active_outputs``         framer                ``active_o`` high with any output valid or pulse
``a_take_idle``              header                A header build begins only with no header held
``a_discard_ready``          header                Only a held header is dropped
``a_template_range``         header                Template index of the mode inside the RAM
``a_response_expected``      header                Template response only for a read
``a_sums_together``          header                Both checksum trees finish together
``a_release_ready``          header                The header is released only when held
``a_depart_ready``           header                A departure only with a header held
``a_out_held``               align                 Egress beat held until taken
``a_out_keep``               align                 ``tkeep`` all ones before ``tlast``, contiguous on it
``a_user_on_last``           align                 ``tuser`` only with ``tlast``
``a_in_keep``                align                 Payload ``keep`` full before ``last``, contiguous on it
``a_checksum_bypass``        align                 Beat 1 is loaded in the departure cycle
``a_frame_length``           align                 A whole frame has the beats its length gives
``a_no_underrun``            align                 A payload beat is present whenever one must load
``a_no_beat_ready_idle``     align                 No payload ready outside a frame
``a_acc_no_overflow``        parity                No push into a full feed FIFO
``a_member_order``           parity                A member starts only after the previous one's feed
                                                   has ended
``a_parity_after_members``   parity                A parity header is begun only after its row is
                                                   prepared
``a_row_range``              parity                A parity descriptor's index lies in ``k`` to
                                                   ``k + r - 1``
``a_parity_no_data``         parity                No data beat taken during a parity frame
``a_shift_source``           parity                Every row opens with its 16-byte metadata beat
``a_no_source_underrun``     parity                A parity beat is present whenever one must load
``a_done_single``            parity                No group done on two consecutive cycles
============================ ===================== ====================================================

The assertions of ``jsn_parity`` and ``jsn_parity_readout`` are listed in
their own datasheet and run in the framer testbench too.

14 Verification
===============

``make test-framer`` builds ``dv/framer/tb_framer.sv`` with Verilator
(``--assert``) and runs it for seeds 1, 2 and 3. The testbench has both
framers on one template RAM, drives the configuration bus, both inputs of
each port and the MAC ready, and advances the time of day by 15 or 16 each
cycle. Payload beats are presented without gaps from the cycle their frame
is released, as the read engine guarantees, and descriptors with random
gaps. Its reference frame builder is written from the interface
specification, including the application header of section 6.3 and the
probe frame of section 6.7. It computes the IPv4 header checksum and the UDP
checksum from the frame bytes, with the payload sum taken from the payload
bytes and never from the descriptor partial. Every frame is compared byte
for byte, and the checksums of every received frame are verified from its
bytes alone.

The testbench also checks the abort beat after every reset, the ``tkeep``
and ``tuser`` rules, ``frame_start_o`` and ``depart_o`` on every first beat
(its length against the reference frame's headers),
that ``m_tvalid_o`` never falls inside a frame, and the order rule of
section 4.2. For the order rule it evaluates the choice from the presented
descriptors two cycles before each descriptor is taken (the cycle before
the start) and fails a start against it. Whole frames are written to one
pcap file per port, and ``dv/framer/check_pcap.py`` checks every frame with
scapy (lengths, IPv4 checksum, UDP checksum recomputed by scapy, type,
flags, payload length field, zero group fields of retransmissions and
probes, header-only probes with zero sample time). When scapy is not
installed that check reports NOTRUN. An assertion message or an error fails
the run.

Each framer is clocked through ``jsn_clock_gate`` from the testbench clock,
enabled by its ``active_o`` alone, and the template RAM runs on the free
clock. The plusarg ``+UNGATED`` holds the gates open. On the free clock the
testbench fails a cycle in which a framer's ``active_o`` is low while one of
its inputs is valid, one of its outputs is valid or one of its parity RAMs is
enabled. At the end of every test, once both ports have drained, ``active_o``
of both framers must stay low for 16 cycles. A run of seed 1 with
``+UNGATED`` gave the same log, pcap files and parity dump as the gated run
of the same build.

Group members and parity frames are made by the testbench as the buffer
manager and read engine would give them: members in index order with their
group fields, a short group closed before its k-th member, and the group's
r parity descriptors (length 0, no beats) queued behind its last member.
The reference builder checks every header byte of a parity frame, its
length (16 plus the longest whole member payload) and its checksums, and
takes the parity payload from the frame. The metadata block and payload of
every whole member and the payload of every whole parity frame are written
to ``parity_frames.txt``, and ``dv/framer/check_parity_frames.py`` encodes
every byte column with reedsolo (``prim=0x11d``, ``fcr=0``, ``c_exp=8``,
``nsym=r``, members as message symbols in index order, missing members as
zero) and compares each parity symbol with the frame. A missing reedsolo
fails that check. A poisoned group must give aborted parity frames of
headers only. ``parity_done_o``, ``depart_o.in_group``, ``depart_o.slot``
and the two counter pulses are checked against the model, and every other
bit of ``count_o`` must stay low. The tests are listed in the table below.

=========================== ===================================================================
Test                        Content
=========================== ===================================================================
``layouts_lengths``         Every layout with payloads of 1 to 4, 31 to 33, 63 to 65, 96, 97,
                            255, 256, 1,000, 1,024, 8,191 and 8,192 bytes, and the lengths
                            whose last beat fills the output beat exactly, one byte less and
                            one byte more
``random_traffic``          150 frames per port, lengths 1 to 8,192 weighted to the beat
                            corners, every layout, 20% retransmissions, 8% aborted, MAC ready
                            70%, gaps between descriptors
``random_no_backpressure``  80 frames per port, MAC always ready, 30% retransmissions
``retx_priority``           Data and retransmission presented together, and a retransmission
                            presented while an 8 KB frame is sent with two data frames waiting
``aborts``                  Abort before any payload, failed descriptor (length 0), abort after
                            two beats, the last beat failing with its data (with and without a
                            flush beat), random aborts, every layout, backpressure
``template_update``         Templates 128 to 255 and sessions of streams 64 to 127 rewritten
                            during traffic on the others, among writes to other registers,
                            then used
``checksum_zero``           Frames whose UDP checksum computes to zero, every layout, sent as
                            0xFFFF
``reset_mid_frame``         Eight resets during header beats or payload of both ports, with a
                            descriptor and payload presented in the first cycle after reset
``throughput``              12 frames per port of 8,192 bytes, every layout, measured rate
``short_frames``            40 frames each of 1 byte, of 7 beats and of 8 beats back to back,
                            measured rate, no idle cycle with 8 beats
``probes``                  A probe in every layout on each port, then 40 rounds per port of
                            probes, retransmissions and data mixed, MAC ready 75%
``order_deadline``          Data and a retransmission or probe presented together, eight
                            rounds, the data deadline inside the retransmission (data first)
``order_late``              Data and a retransmission or probe presented together, eight
                            rounds: data past its deadline (retransmission or probe first),
                            and an urgent data frame of the probe's own stream (probe first)
                            or 400 cycles away (retransmission first)
``late_retx``               A retransmission or probe presented two to four beats before the
                            end of a 1,000-byte frame while the next data header is being
                            built or held, 12 rounds, every fourth data frame urgent
``parity_full``             Five whole groups per port one after another, k and r of 6 and 2,
                            1 and 1, 32 and 4, 12 and 3, 3 and 4, every layout, MAC ready 90%
``parity_short``            Four short groups per port, 5 of 8, 1 of 32, 3 of 4 and 1 of 2
                            members, r of 3, 2, 4 and 1
``parity_adjacent``         Two groups per port with k 5, r 4 and 8,192-byte members in the
                            two highest contexts, members alternating
``parity_poisoned``         Per port a group poisoned in its third member, a whole group on
                            the same context, a group poisoned by a failed descriptor at
                            index 0, one poisoned in its last 8,192-byte member, and a whole
                            group on that context
``parity_traffic``          14 groups per port, up to three open on random contexts, k 1 to
                            32, r 1 to 4, 30% short, 4% of members aborted, other data and
                            retransmissions between members, MAC always ready
``parity_backpressure``     As ``parity_traffic`` with 10 groups per port and MAC ready 55%
=========================== ===================================================================

All 19 tests pass for seeds 1, 2 and 3, each run from a random initial
state, and the scapy and reedsolo checks pass on the files of every seed.
The counts of ``make test-framer`` are listed in the table below.

====================================== =========== =========== ===========
Count                                  Seed 1      Seed 2      Seed 3
====================================== =========== =========== ===========
Whole frames in the pcap files         2,083       2,012       2,255
Aborted frames (not written)           193         158         206
Parity groups                          80          80          80
Parity frames (whole)                  207 (159)   206 (177)   213 (155)
Poisoned groups                        19          13          21
Groups checked by reedsolo             61          67          59
Parity bytes checked by reedsolo       800,045     1,051,443   714,689
Cycles with port 0 clocked             80.7 %      85.7 %      76.2 %
Cycles with port 1 clocked             82.0 %      81.9 %      81.1 %
====================================== =========== =========== ===========

The random initial state of a run depends on the signals of the build, so
the stimulus of each seed changed with the clock gate and the counts differ
from those of earlier revisions.

In ``late_retx`` the next data header was held in all 12 rounds of each
seed when the retransmission arrived. No parity frame had a gap, including
those sent with MAC backpressure.

15 Limitations
==============

* Frames of fewer than eight beats (nine with IPv6 and 802.1Q) are
  followed by idle cycles. 1-byte payloads leave at 0.4 beats per cycle.
* A retransmission presented in the cycle a data frame starts, or later,
  waits for that data frame.
* A dropped header (section 4.2) leaves about six idle cycles on the port.
* The session number is copied from every ``CTRL`` write. A write while a
  stream has frames waiting changes the number carried by frames whose
  header is built after it.
* The path sequence wrap at 65,536 frames is not exercised by the
  testbench.
* The checksum over the pseudo-header uses the protocol or next-header
  byte of the template, which software must set to 17.
* A parity header is begun only after the previous member's feed has ended
  and its row has been requested, and consecutive parity frames wait for
  the previous row's readout to end. Parity frames are therefore preceded
  by idle cycles on the port. Their number has not been measured.
* The headers of a poisoned group's parity frames give a payload length of
  16, because no row is read. The frames are discarded by the MAC.
* The feed FIFO never held more than one entry in the tests, so its full
  case has not been reached in simulation.
* Parity frames have been simulated with the behavioural model of
  ``jsn_ram_sp`` only.
* Static timing and synthesis have not been run on this unit yet.
* The assertion ``a_sum_held`` of ``jsn_csum_tree`` can fail at the first
  edge after a reset that cut a checksum short, because the gate stays
  closed during reset (``unit_parity.rst``, section 12). It did not fire in
  ``reset_mid_frame`` for seeds 1 to 3.
* Only seed 1 was compared between the gated and the ungated clock.
