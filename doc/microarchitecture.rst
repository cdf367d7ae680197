=====================================
Jacksnipe-CC microarchitecture
=====================================

1 Units
=======

The block is built from the units in the table below. Each unit has its own
datasheet in this folder. Units take the configuration struct ``Cfg`` and
their request and response types as parameters, with the types of
``jsn_pkg`` as defaults. Records used only inside one unit are kept in a
package of that unit (``jsn_bufmgr_pkg``, ``jsn_pacer_pkg``).

================== ======================= ============================================= ===================
Unit               Module                  Function                                      Datasheet
================== ======================= ============================================= ===================
Time base          ``jsn_timebase``        Time-of-day register, cycle counter, ticks    ``unit_regs.rst``
Registers          ``jsn_regs``            APB4 decode, configuration bus, event queue,  ``unit_regs.rst``
                                           counters, interrupt
Ingest segmenter   ``jsn_ingest``          Packets, checksum partial, DRAM writes,       ``unit_ingest.rst``
                                           commits
Buffer manager     ``jsn_bufmgr``          Ring pointers, grants, sequence numbers,      ``unit_bufmgr.rst``
                                           release, overflow, in-flight reads
DRAM read engine   ``jsn_dram_rd``         Read bursts, 16 IDs, egress buffers and       ``unit_dram_rd.rst``
                                           retransmit areas
Pacing scheduler   ``jsn_pacer``           Reciprocal rates, ideal times, timing wheel,  ``unit_pacer.rst``
                                           ready lists, port choice
Path rate          ``jsn_pathrate``        Token buckets, retransmit sub-buckets, rate   ``unit_pathrate.rst``
                                           law
Framer             ``jsn_framer`` (x2)     Headers, checksums, application header,       ``unit_framer.rst``
                                           realignment, abort, parity frames
Parity encoder     ``jsn_parity`` (x2)     Reed-Solomon accumulation and row readout,    ``unit_parity.rst``
                                           inside each framer
Template RAM       ``jsn_template_ram``    Header templates shared by both framers       ``unit_framer.rst``
Port guard         ``jsn_port_guard``      Completes and drains the ports across an      ``unit_port_guard.rst``
                                           engine reset, on the power-on reset
Report parser      ``jsn_report_rx`` (x2)  Report validation, software receive queue     ``unit_report_rx.rst``
Report FIFO        ``jsn_report_fifo``     Accepted reports of both ports, port 0 first  ``unit_report_rx.rst``
Retransmit         ``jsn_retx``            ACK point, window base, packet states,        ``unit_retx.rst``
scheduler                                  selection, probes, unrecoverable events
Statistics         ``jsn_stats``           Statistics counter RAM, read-modify-write     ``unit_stats.rst``
                                           from the units' count lines
================== ======================= ============================================= ===================

2 Data flow
===========

A packet moves through the units in this order.

1. ``jsn_ingest`` asks ``jsn_bufmgr`` for a slot at the packet's first beat,
   writes the payload and then the descriptor, and commits the packet after
   the last write response.
2. ``jsn_bufmgr`` sends a sendable note to ``jsn_pacer``.
3. ``jsn_pacer`` places the stream on its timing wheel, releases it into the
   ready list of its path and, when the port's current frame starts, asks
   ``jsn_bufmgr`` for a departure grant. The grant assigns the sequence
   number and registers the read.
4. ``jsn_bufmgr`` passes the frame request to ``jsn_dram_rd``, which reads
   the descriptor and payload into the port's egress buffer.
5. When the descriptor returns, ``jsn_dram_rd`` tells ``jsn_pacer`` the
   length, which advances the ideal time, and ``jsn_pathrate`` corrects the
   bucket charge.
6. ``jsn_framer`` builds the headers from the template and sends the frame.
   ``jsn_dram_rd`` reports the read done to ``jsn_bufmgr`` when the last beat
   has returned.

A retransmission moves through the units in this order.

1. ``jsn_report_rx`` validates a report at its last beat and passes it to
   ``jsn_report_fifo``. Every other frame stays in the port's software
   receive queue.
2. ``jsn_retx`` takes the ACK point, moves the window base, sends both to
   ``jsn_bufmgr`` and merges the loss map into the packet states of the
   stream.
3. ``jsn_retx`` selects a stream whose retransmit path has budget and asks
   ``jsn_bufmgr`` to check the oldest pending sequence number. A retained
   packet's read is registered and passed to ``jsn_dram_rd``, which reads it
   into the port's retransmit area ahead of new-data reads.
4. ``jsn_framer`` sends the retransmission at the next frame boundary, ahead
   of a fetched data frame unless that frame would miss its deadline. The
   departure goes back to ``jsn_retx``, which records its time for the
   packet.

3 Departures from the architecture plan
=======================================

The plan (section 6) allows the retransmit area to share the macros of the
port's data buffer. The area holds 64 beats (4 KB, four bursts), because with
one burst at a time and a read latency of 400 ns the area returns about 18
bytes per cycle, below the 32 bytes per cycle that the port sends. With 64
beats an 8 KB retransmission passes at 32 bytes per cycle (``make
test-dram_rd``, ``gap_free_90``). The area still has its own 16 macros per
port, because sharing the data buffer's macros would make the two beat
readers share one read port.

The plan (section 6) lets an 8 KB retransmission leave at the port rate
after its first burst, and has the read engine serve first the frame that
starts first. Because reads of different IDs may return in any order and
the read channel may be valid on only 90% of cycles, a retransmission
longer than 2 KB starts only on 24 to 32 landed words, and only one such
retransmission reads past that lead at a time over both ports
(``unit_dram_rd.rst`` section 7.1). Two 8 KB retransmissions streaming
together would need one word per cycle against 0.9 of the channel. The
second of two long retransmissions therefore starts later than the plan's
retransmit latency (known issues).

The port guard of the plan (section 11) is built as ``jsn_port_guard``. Each
egress port also sends one aborting beat as its first beat after every engine
reset, which the MAC discards, because the framer cannot tell whether the
guard ended a frame.

The plan (section 6) lets the port choose between a retransmission and the
earliest eligible data frame when the current frame starts. The choice is
made in the framer instead, between the waiting retransmission and the data
frame already fetched, from a deadline (ideal time plus 260 cycles) that the
pacer gives each data frame and that travels with the grant. The framer is
the only place that sees both frames ready, so a retransmission that becomes
ready after the data frame was fetched still goes first, and the
retransmission's actual length is known there.

The plan (section 6) has each port take the earliest ideal time among the
eligible frames. The port takes the earliest ideal time plus the frame's
cycles on the wire instead. A frame cannot be interrupted, so the earliest
ideal time puts a long frame ahead of a short one due a few cycles later,
which then starts beyond its bound, while ordering on the end of each frame
serves both (``make test-pacer``, ``drift``, went from 176 to 57 departures
beyond 260 cycles, ``unit_pacer.rst`` section 4.2).

The plan (section 5) reports a drop-oldest drop with the packet's ingest
number. The event carries the dropped slot's number instead (interface
section 9.1). After a write error rewinds a stream's head (plan section 11),
the ingest numbers of the unsent packets have gaps that only their
descriptors in DRAM hold, and keeping them in the buffer manager would need
storage per ring slot. Software maps a slot number to its packet number
with the stream's write-error events, which give the first lost number and
the count of every gap.

The plan (section 7) keeps a coarse departure stamp of up to 4 bits in each
window entry. A stamp that small cannot tell an echo a little later than a
retransmission from one a little earlier, so either a duplicate or a late
retry follows. Each window entry instead holds 4 bits that name one of 12
departure records of its stream, and each record holds the full 32-bit
departure time. The window stays at 64 KB. A stream holds at most 12
retransmissions whose outcome is not yet known, and the specification states
that limit.

A stream's initial sequence number can be written (``NEXT_SEQ``) while the
stream is disabled and its ring is empty. The plan starts every stream at 0.
The register lets software choose the initial sequence number, and lets tests
reach the 32-bit sequence wrap.

The probe interval is a programmed number of ticks (``PROBE_INTERVAL``)
rather than one smoothed round-trip time. The smoothed round-trip time is
kept per path by the rate law, while a probe belongs to a stream, and a fixed
interval lets software bound the probe load on a path.

A retransmission is charged its stream's maximum frame in the path bucket and
in the retransmit share, and the difference to its actual length is not
returned. Retransmissions therefore use slightly more of the budget than
they send.

The plan (section 3) sizes the ingest staging buffer at 2 KB. A buffer that
writes and reads one 64-byte beat per cycle needs 16 single-port macros of
64 bits in any case, and those macros hold 8 KB, so the buffer is 8 KB
(``stage_beats`` of 128) at the same macro count.

The plan (section 8) closes a stream's open parity groups at the next grant
after a mode commit. They are closed when the commit is taken instead, in the
buffer manager's serialized path that takes the commit. A stream that stops
after a commit then sends the short group's parity at once rather than after
the group timeout, and the next grant always meets the new mode with no open
group.

The plan (section 8) sends no parity frames for a group poisoned by a read
error. The parity frames of such a group are already granted and paced when
the abort is seen in the framer, so they are sent aborted (headers only,
``tuser`` set), and the MAC discards them. No parity frame of the group
reaches the network, and the pacing and bucket accounting of the slots stay
as granted.

The length of a parity frame is known only when its group's last member has
passed the encoder, after the parity frame was granted. The pacer advances
the stream's ideal time by the stream's maximum frame plus the 16-byte
metadata block for each parity frame, and the framer reports the true length
when the group's last parity frame has left (``parity_done_t``). The path
bucket does not wait for it. Every departure carries the frame length from
its headers (``depart_t.bytes``), and the pacer charges the path with that
length when the parity frame leaves.

A parity context is bound to a stream until a commit of that stream no longer
names it and the context's last group has been read out. A commit that names
a context still bound to another stream is refused, as the plan states, and
so is a commit that would bind one context of a port to both slots of a
two-path stream.

The plan (section 9) feeds the counter RAM from one event queue fed by all
units. ``jsn_stats`` instead takes the commits and frame ends into small
queues of their own in front of the counter bank that each updates, and each
bank is updated by read-modify-write at one operation per cycle. One queue
for all units would need several entries per cycle when two frames end
together with a commit and a drop. The drops, unrecoverable events, early
reclaims, protocol errors and rate decreases have no bound on their rate, so
each of them has a counter RAM of its own and updates it in every cycle it
needs to. A count that meets a register read of its RAM is added to a spill
bank instead, and a read adds the two. No unit is ever held by a count, and
no count can be lost.

The per-port counts of reports accepted and rejected, software frames and
software queue drops stay 32-bit global counters (``REPORTS_ACCEPTED_n``,
``REPORTS_REJECTED_n``, ``SW_FRAMES_n``, ``SW_DROPS_n``), because a flood of
short frames on a report port can end a frame every two cycles on each port.
Only the egress frames, bytes and aborts of each port are in the counter RAM.

The plan (section 9) names counter events as an interrupt cause without
defining them. Cause 8 (loss counted) is set by every count of a stream's
``DROPS`` or ``UNRECOVERABLE``, so software learns of a loss even when its
event was lost to a full queue.

The plan (section 9) puts every unit behind a clock gate. The register unit,
the time base and the port guard are not gated. The register unit must answer
APB and take every unit's count pulses and events in any cycle, the time base
follows the time of day, which changes every cycle, and the port guard runs on
the power-on reset while the engine is in reset.

