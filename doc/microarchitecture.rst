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
Path rate          ``jsn_pathrate``        Token buckets and retransmit sub-buckets      ``unit_pacer.rst``
Framer             ``jsn_framer`` (x2)     Headers, checksums, application header,       ``unit_framer.rst``
                                           realignment, abort
Template RAM       ``jsn_template_ram``    Header templates shared by both framers       ``unit_framer.rst``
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

3 Departures from the architecture plan
=======================================

The Jacksnipe-CC architecture plan (section 6) gives each port a retransmit
area one burst deep. The area holds two bursts (32 beats), because with one
burst at a time and a read latency of 400 ns the area returns about 18 bytes
per cycle, below the 32 bytes per cycle that the port sends, and the frame
would stall on the wire. Two bursts return 32 bytes per cycle
(``make test-dram_rd``).

The plan (section 11) ends an egress frame cut by a reset with TLAST and
TUSER. The reset removes the frame's state, so each egress port instead
sends one aborting beat as its first beat after every reset
(interface specification, section 2.2).
