===========================================
Jacksnipe-CC top-level verification
===========================================

1 Testbench
===========

The top-level testbench (``tb_top``) instantiates ``jsn_top`` in the reduced
configuration (``JsnCfgSmall``: 8 streams, 4 paths, 2 ports) with every port
of the interface specification connected by name. Bus-functional models drive
and answer every interface, and a transaction-level model predicts what the
block must write to DRAM, count, report and send. Every check compares the
block with the model or with a value the stimulus fixes, never with another
output of the block.

The clock runs at 64 MHz (15.625 ns, split into 7.812 ns and 7.813 ns
halves). ``tod_ns`` advances by 15.625 ns per cycle from
0x0000_0005_0000_0000, so every cycle has its own time of day and a sample or
departure time taken one cycle off is detected. The time of day can be moved
by a test (the register test moves it to a carry into the high word).

The components are listed in the table below.

======================= =================================== ===========================================================
Component               File                                Function
======================= =================================== ===========================================================
Ingest source           ``dv/tb/jsn_tb_axis_src.sv``        Sends transfers with random TVALID gaps and optional
                                                            protocol faults, records every accepted beat with its
                                                            sample time
DRAM model              ``dv/tb/jsn_tb_axi_mem.sv``         Sparse 512-bit AXI4 slave: write and read latency in
                                                            cycles (the read latency fixed or drawn per burst
                                                            from a range), random AWREADY, WREADY, ARREADY and RVALID,
                                                            read reordering between IDs, SLVERR on chosen bursts,
                                                            stray responses after a reset, logs of written beats,
                                                            write responses and read addresses
APB master              ``dv/tb/jsn_tb_apb_master.sv``      Read, write and expected-error accesses with a PREADY
                                                            watchdog
MAC sink (one per port) ``dv/tb/jsn_tb_mac_sink.sv``        TREADY patterns (random, periodic, random long stalls),
                                                            frame capture with TUSER aborts and the reset abort
                                                            beat, drop patterns, pcap writer
Model                   ``dv/tlm/jsn_tlm_pkg.sv``           Register file, segmentation, ring and overflow policy,
                                                            counters, events, expected DRAM slots, frame builder,
                                                            pacing ideal times
Testbench top           ``dv/top/tb_top.sv``                Clock, reset, time of day, watchdog, scoreboard, frame
                                                            checker, report beat driver, helpers and test selection
Test cases              ``dv/top/tests/*.svh``              One task per test
Test list               ``dv/tests/cases/top_tests.txt``    Name, seed and plusargs of every test that
                                                            ``make test-top`` runs
pcap checker            ``dv/top/check_pcap.py``            scapy check of every frame of every pcap file
BFM self-test           ``dv/tb/jsn_tb_selftest.sv``        Memory model and MAC sink against known data
======================= =================================== ===========================================================

The bus models assert the handshake rules of the block's outputs: VALID held
and payload stable until READY on AW, W, AR and egress, contiguous TKEEP on
egress, one read outstanding per ARID, and the AR attributes and 1 KB rule.
A violation fails the test at once. The DRAM model also counts every write
beat that lands on an address whose read burst has been accepted but not yet
returned, and a test with any such beat fails, because a ring slot must never
be overwritten while its read is in flight.

The output levels in reset are checked on every cycle of every test: every
valid and ready output low while ``rst_n`` is low and for the two
synchronizer edges after it rises, ``irq`` low and ``pready`` high with
``pslverr`` low while ``rst_n`` is low. A violation is kept and fails the test
at its end, so that the test's own checks still run and report first. The
``irq``, ``pready`` and ``pslverr`` levels are not checked at the very first
clock edge of the simulation. Verilator models an asynchronous reset by its
edge, so a flop whose reset net starts low from a random initial state is
cleared only by that first clock edge, where a chip's level-sensitive reset
clears it at once. They are checked at every later edge and around every
later reset.

A second build, made with the define ``JSN_TB_FULL``, instantiates the
full-size configuration (``JsnCfgFull``: 128 streams, 32 paths, 32 parity
contexts per port). It holds the measurement tests only, because the
functional tests size their stimulus for the reduced configuration.

Every stimulus model drives its outputs 0.1 ns after a clock edge and samples
at the edge. Driving off the edge avoids races with the block and between two
calls of a task in one time step.

2 Model
=======

The model (``jsn_tlm_pkg::tlm_model``) is written from the interface
specification. It takes every ingest beat that the source saw accepted, in
order, every APB access that completed and every write response, and predicts
the following.

* Segmentation into packets of the stream's segment size, the enable state
  taken at the first beat of a transfer, and the protocol-error rules (the
  faulty beat and the rest of the transfer discarded, a non-empty packet kept
  short, one count per transfer).
* Packet numbers, checksum partials, sample times and the descriptor beat,
  and the ring slot of every packet.
* The head, send and tail counters under the drop-oldest and backpressure
  policies, with the drop events, the 64-entry event queue and its overflow.
* Every register value the specification fixes, the access type of every
  register and which accesses must end with PSLVERR, including the range
  checks.
* For departures, the grant order and sequence numbers, and each data frame
  byte for byte.
* The ideal departure time of every frame of a stream.

The scoreboard in ``tb_top`` passes every written DRAM beat to the model,
which checks the burst attributes (ID 0, INCR, 64-byte beats, at most 16
beats, no 1 KB crossing, WLAST), maps the beat to its stream, slot and packet,
and compares each strobed byte and the strobes. A descriptor beat must be a
one-beat burst with full strobes and must follow every payload beat of its
packet on the W channel. At the end of a test every packet must be fully
written, and the last packet of each slot is compared with the memory image.
The write response to a packet's descriptor burst is taken as its commit.

The frame checker takes the frames of each port in order. A frame belongs to
the stream named in its application header. An aborted frame belongs to the
stream whose number the test templates place in the last byte of the
destination address. The stream's next packet is granted in the model, and
the packet must carry the sample time found in the frame. The expected frame
is then built from the template, the mode the stream was granted with, the
payload, the model's sequence number, the path sequence number of the
stream's path A and the time-of-day register of the cycle in which the sink
accepted the first beat. The builder fills the IPv4 total length and header
checksum or the IPv6 payload length, the UDP length and the UDP checksum over
the pseudo-header and the whole UDP datagram (0 sent as 0xFFFF), and every
application header field. The frame must match in every byte. A frame with
``tuser`` takes a grant and a path sequence number and is not compared.

Under departures the model cannot see when a grant happens, so an allocation
into a full ring only records which packet lost its slot. Once the frames are
checked, a packet that lost its slot after it was granted counts as an early
reclaim, and one that was never granted counts as a drop-oldest drop with its
event. A packet that lost its slot under the backpressure policy without
being sent fails the test, and so does a committed packet that was neither
sent nor dropped.

The ideal times follow section 6.6 of the interface specification. The
first frame's ideal time is its packet's commit, and each later one advances
from the one before by the frame length (all bytes from the destination
address to the end of the payload) divided by the rate. A packet committed
after its ideal time restarts the schedule at its commit. The specification
leaves open where a restarted schedule begins, so the testbench takes the
phase between zero and one gap after the commit that centres the offsets, and
reports it.

3 Running
=========

``make test-top`` builds the testbench once with Verilator (``-Wall
--assert``) from ``rtl/core/jsn_top.f`` and the files above, runs every line
of ``dv/tests/cases/top_tests.txt``, runs the pcap check as the test
``pcap_check`` and prints one verdict line per test and a final count. A test
that ends without a verdict (assertion stop, crash, time-out) is counted as
failed. The run takes about three minutes, most of it the build. ``make test-tb``
builds and runs the BFM self-test, which checks read data and reordering of
the memory model, write error injection, stray responses after a reset, the
sink's abort and drop handling, and reads the pcap file back. Logs and pcap
files are written under ``build/top/``.

``make measure-throughput-64`` builds the full-size testbench in
``build/top_full/``, runs ``measure_throughput_64`` and then the pcap check
over the files of that run. Either failing fails the make target. The build
takes about 40 seconds and the run about two minutes.

The pcap check reads every pcap file of the run with scapy, from the
virtual environment of ``make setup`` (``build/venv``) when it exists and from
the system Python otherwise. It checks the Ethernet type and 802.1Q tag, the
IPv4 version, header length, total length, protocol and header checksum or
the IPv6 version, payload length and next header, the UDP length and
checksum, and the application header's type and payload length against the
frame. Beside each pcap file the testbench writes an expected-content file
with one line per frame from the model (stream, sequence number, payload
length and payload CRC-32) and a last line ``end <frames>`` once the test has
passed. Every frame must match its line. A file without the last line belongs
to a test that stopped early, and its frames beyond the written lines get the
field checks only, which the check prints. If scapy cannot be imported, or no
pcap file or expected-content file is found, the check fails.

The plusargs are listed in the table below.

==================== ================================================================
Plusarg              Effect
==================== ================================================================
``+TEST=<name>``     Test to run
``+SEED=<n>``        Seed of ``$urandom`` (default 1)
``+PCAP_DIR=<dir>``  Folder of the pcap and expected-content files
                     (``<test>_port<p>.pcap``, ``<test>_port<p>.expect``)
``+WATCHDOG=<n>``    Cycle limit of the watchdog (default 400,000)
``+PACKETS=<n>``     Departures measured by ``measure_pacing`` (default 10,000)
``+FRAMES=<n>``      Frames per stream sent by ``measure_throughput`` (default 30) and by
                     ``measure_throughput_64`` (default and least 10)
``+APB_TRACE``       Print every APB access
==================== ================================================================

Every test prints ``PASS <test>`` or ``FAIL <test>: <reason>`` and ends with
``$finish``.

4 Tests
=======

4.1 Without departures
----------------------

These tests leave every stream rate at 0, so nothing departs. Each egress
port must carry only its reset abort beat. The tests are listed in the table
below. Every test runs with random TVALID gaps on ingest and random AWREADY
and WREADY on the DRAM port.

========================= ==== ======================================================================
Test                      Seed Covers
========================= ==== ======================================================================
``ingest_basic``          1    One stream, 1 KB segments in a ring off the 1 KB grid. Transfers of 1,
                               63, 64, 65, 960, 1,024, 1,025, 1,088, 2,048, 5,000 and 8,292 bytes.
                               Every DRAM byte, burst rules, descriptor order, counters, pointers.
``ingest_multi``          2    Eight streams interleaved by transfer, segments of 64 to 8,192 bytes,
                               strides above the minimum, one ring above 4 GB, 48 transfers of 1 to
                               9,500 bytes, write latency of 20 to 79 cycles drawn from the seed.
``ingest_disabled``       3    Transfers to disabled and never-configured streams (counted once,
                               nothing written), a stream disabled and enabled again, and a disable
                               written during a transfer that must not cut it.
``ingest_protocol``       4    Each protocol error: partial TKEEP before TLAST, TKEEP hole on and
                               before TLAST, empty TKEEP on TLAST, TDEST change before and on TLAST,
                               an error on the first beat of a transfer and of a packet, and two
                               faulty beats in one transfer counted once.
``write_error``           5    SLVERR on a payload burst and on a descriptor burst. No commit, drop
                               events with the packet numbers, WRITE_ERROR, INT_STATUS and ``irq``.
``overflow_drop_oldest``  6    Four-slot ring with 20 packets (16 drops), then a one-slot ring with 60
                               packets. Drop events and numbers, event queue overflow and
                               EVENTS_LOST, sticky overflow bit, NEXT_SEQ, SEND_SLOT, TAIL_SLOT.
``overflow_backpressure`` 7    Four-slot ring with the backpressure policy and 40 packets, more than
                               the ring and the 2 KB staging buffer hold. TREADY stays low for 2,000
                               cycles with the source waiting, nothing is dropped.
``registers``             8    Reset value of every global, stream and path register, read-write
                               fields with in-range values, PSLVERR on unmapped addresses (including
                               streams and paths beyond the configuration), on read-only registers,
                               on template reads, on partial strobes, on ring or segment writes to an
                               enabled stream and on every range check of the specification with
                               values just beyond the limit and with high bits set. Values at each
                               limit are accepted. Mode commit on a disabled and an enabled stream,
                               TOD_HI latched across a carry, template index 255, and reserved bits
                               of registers without a range check reading as zero.
``reset_mid_traffic``     9    Asynchronous reset with write responses outstanding. An ingest beat
                               accepted in the first cycle after reset, an APB read started in that
                               cycle completing like a later one, stray B and R responses counted,
                               counters and slot numbers restarting at 0, the reset abort beat on
                               each egress port.
========================= ==== ======================================================================

4.2 With departures
-------------------

These tests set stream rates and path rates, and check every frame against
the model as described in section 2. Each path gets 32 bytes per cycle and a
64 KB bucket, so only the stream rate paces it. Each test also checks the
counters, NEXT_SEQ, SEND_SLOT and TAIL_SLOT of its streams and reads every
pcap file back. The tests are listed in the table below.

======================== ==== ======================================================================
Test                     Seed Covers
======================== ==== ======================================================================
``depart_basic``         10   An IPv4 stream on each port, transfers of 1 to 8,292 bytes, random
                              TREADY. PACKETS_GRANTED.
``depart_read_error``    11   SLVERR on the descriptor read of one frame and on a payload read of
                              another (IPv4 with 802.1Q on port 0), and on a middle payload read of
                              an IPv6 frame on port 1. The three frames end with TUSER and every
                              other frame is exact. READ_ERROR counts 3.
``depart_reorder``       12   400 ns read latency (26 cycles) with reordering between IDs. An IPv4
                              stream on port 0 and an IPv6 stream with 802.1Q on port 1, random and
                              periodic TREADY.
``depart_modes``         13   Five streams in the four modes on four paths, two streams sharing a
                              path. Segments of 64 to 8,192 bytes and transfers of 1 to 8,193 bytes,
                              so transfers end in short packets of odd and even lengths.
``depart_backpressure``  14   Port 0 with random TREADY and random stalls of up to 600 cycles,
                              port 1 with TREADY high in 35% of cycles, both backlogged, reads
                              reordered.
``depart_overflow``      15   Four-slot rings of 256-byte packets sent at one byte per cycle. A
                              drop-oldest stream gets 31 packets in a few hundred cycles, a
                              backpressured stream 20 packets while the source waits on it.
                              Drop events, DROP_OLDEST and EARLY_RECLAIM as decided in section 2.
``depart_write_error``   16   SLVERR on payload and descriptor bursts of two streams with departures
                              running. The dropped packets never depart, the sequence numbers stay
                              consecutive, drop events and WRITE_ERROR. Passing a dropped slot
                              releases the packets retained below it (EARLY_RECLAIM, TAIL_SLOT),
                              once with three retained, once with two and once with none.
``depart_mode_commit``   17   IPv4 on one template changed to IPv6 with 802.1Q on another template
                              after about ten departures. Every frame is exact in one mode, the
                              mode changes once, no frame that started before the commit uses the
                              new mode and no frame read after the commit uses the old one.
``depart_reset``         18   Reset while a frame is on the wire of each port and reads are in
                              flight. The frames completed before it are checked, each port's first
                              beat after reset is the abort beat, stray B and R responses are
                              counted, an APB read, an ingest beat and a report beat on each report
                              port are offered in the first cycle after reset, templates keep their
                              contents, and frames restart at sequence 0 and path sequence 0.
``pcap_check``           none scapy check of every frame of every pcap file of the run (section 3).
======================== ==== ======================================================================

4.3 Measurements
----------------

Three tests measure the block's targets. They are not in the test list and
run with ``make measure-pacing``, ``make measure-throughput`` and ``make
measure-throughput-64``, each printing its figures, the target and whether
it was met. A missed target fails the make target. All three check every
frame against the model as in section 4.2.

``measure_pacing`` sends one IPv4 stream of 64-byte packets (138-byte frames)
at e bytes per cycle (0x02B7E151, one frame every 50.8 cycles) with the
backpressure policy, so the stream never runs dry, and 26-cycle reordered
reads. The mean rate is the least-squares slope of bytes sent against
departure cycle over the first 10,000 departures, so the jitter of the first
and last departures does not bias it. Every departure's offset from its
ideal time (section 2) is checked against 260 cycles.

``measure_throughput`` sends 8,192-byte payloads on all 8 streams of the
reduced configuration, four IPv4 streams per port, with 26-cycle (400 ns)
reordered reads. Each stream is paced at a quarter of 10 Gb/s of payload, so
each port is offered 10 Gb/s of new data, which the source can deliver. The
source sends round robin over the streams with the backpressure policy and
waits when a ring is full. The payload rate of each port is the least-squares
slope of payload bits sent against departure cycle, at 64 MHz, over the
frames after the first eight. Every departure's offset from its ideal time is
also checked against 260 cycles.

``measure_throughput_64`` runs on the full-size build. It sends 8,192-byte
payloads on 64 IPv4 streams, numbered 0, 3, 4, 7 and so on up to 124 and
127, so that both ends of the stream range are used. Streams alternate
between the ports, 32 on each, and every path carries four streams of one
port (8 paths per port). Each stream is paced at 1/32 of 10 Gb/s of payload,
rounded up to the next rate step, so each port is offered 10.0000 Gb/s of new
data. Rings have 8 slots under the backpressure policy, the source sends
round robin, and every stream sends 10 frames, the first two of which are
warm-up.

The engine issues a read burst only as the read channel returns the one
before, so at one fixed latency no two bursts are ever due together and the
memory model has nothing to reorder. Each burst of this test therefore takes
26 to 42 cycles (400 to 656 ns), drawn per burst, and a burst due earlier is
returned earlier. The test fails if no burst is returned out of order.

The payload rate of a stream is the least-squares slope of its payload bytes
against departure cycle over its 8 frames after the warm-up, and the rate of
a port is the sum over its 32 streams. One slope over all frames of a port is
not used, because the streams of a port depart in a cluster within each round
and that bends the fit upwards. The offered load equals the target, so a
measured rate falls on either side of it by the departure jitter. When every
departure of a stream lies within J cycles of a schedule at the offered rate,
its slope differs from that rate by at most J times 0.0028% (the least-squares
weights of 8 frames over a gap of 13,422 cycles). A port meets the target when
the offered load is at least 10 Gb/s, no schedule restarted after its first
frame and the measured rate is within that bound of the offered load. Every
departure's offset from its ideal time is written to the log, and each one
beyond 260 cycles is printed as a miss and fails the test.

The figures measured are listed in the table below.

================================== ====================== ==================== ==============================
Figure                             Target                 Measured             Make target
================================== ====================== ==================== ==============================
Mean rate error, 10,000 packets    within 0.01%           +0.00019%            ``make measure-pacing``
Departure offsets, one stream      within 260 cycles      +10 to +106 cycles   ``make measure-pacing``
Payload rate, port 0               10 Gb/s                10.003 Gb/s          ``make measure-throughput``
Payload rate, port 1               10 Gb/s                10.002 Gb/s          ``make measure-throughput``
Departure offsets, 8 streams       within 260 cycles      within 43 cycles     ``make measure-throughput``
Payload rate, port 0, 64 streams   10 Gb/s                9.9998 Gb/s          ``make measure-throughput-64``
Payload rate, port 1, 64 streams   10 Gb/s                10.0008 Gb/s         ``make measure-throughput-64``
Departure offsets, 64 streams      within 260 cycles      within 80.8 cycles   ``make measure-throughput-64``
================================== ====================== ==================== ==============================

The single stream's schedule phase is 50.8 cycles, and from a schedule
started at the commit its offsets are +61 to +157 cycles. The phases of the
eight streams of the throughput test are 313 to 736 cycles, within their gap
of 1,678 cycles, and the four streams of each port are about 140 cycles
apart.

In the 64-stream test the departures of port 0 lie within 80.8 cycles of
their ideal times and those of port 1 within 36.4 cycles, which bounds the
measured rates to within 0.0229 Gb/s and 0.0103 Gb/s of the 10.0000 Gb/s
offered. Both rates are inside these bounds and no schedule restarted. The
schedule phases are 318 to 462 cycles, within a gap of 13,422 cycles. Of
5,760 read bursts, 500 were returned out of order and at most 6 were
outstanding at once.

The throughput tests measure new data only, without retransmissions, parity
or 2% loss, because none of these run at the top level yet. Their streams are
offered 10 Gb/s per port, so the figures show that the block keeps up with
that load, not how far beyond it the block can go.

5 Readings of the specification
===============================

Where the interface specification leaves a choice, the model takes the
readings below. A test that fails on one of them must be settled against the
specification, not against the block.

* A beat that breaks the ingest rules on the first beat of a packet yields no
  packet and takes no packet number.
* A transfer to a disabled stream is counted as disabled only, even if it also
  breaks the ingest rules. TDEST values beyond the configured streams are
  treated as disabled streams.
* Disabling and enabling a stream keeps its ring counters. Only a reset clears
  them.
* A packet dropped by a write error keeps its packet number. Its descriptor
  may or may not be written.
* The COUNT registers end at index 10. Address 0x12C is unmapped.
* The list of PSLVERR cases in the specification is complete. A write with
  reserved bits set to a register without a range check completes, and the
  bits read as zero.
* The range checks of ``MODE`` cover both path fields, and those of
  ``MODE_PARITY`` cover k, r and both context fields, whatever the two-path
  bit and k. The reserved bits of these two registers are not tested.
* ``PORT`` keeps bit 0 and ``RETX_FRACTION`` bits 15:0. ``RATE`` and ``DEPTH``
  keep at least the values written by the tests (``DEPTH`` up to 0x12003).
* APB accesses may take wait states. The first access after a reset must
  take no more than the same access later.
* Path register offsets from 0x10 are unmapped.
* A write error or a drop event sets at least one bit of INT_STATUS. Reading
  every event and writing ones to INT_STATUS clears it and ``irq``.
* The stray read count is per beat and the stray write count per response.
* Without receiver reports the release point of a data frame is 0, so the
  release distance equals the sequence number (saturating at 0xFFFF).
* The path sequence number counts aborted frames too.
* A slot dropped by a write error is passed when the grant of a later packet
  of the stream moves the send counter beyond it. The tail then moves past the
  dropped slot.
* Outside a parity group (k of 0) the group, index, k, r and sent fields and
  flag bit 1 of a data frame are zero.
* A restarted schedule begins between its packet's commit and one gap after
  it. The commit is taken as the write response to the descriptor burst.
* The mean rate of a stream is the slope of bytes against time over its
  departures, not the bytes divided by the time between the first and last
  departure.

6 Not covered yet
=================

The following are not covered by the top-level tests.

* Receiver reports beyond a single beat after reset, acknowledgment,
  retransmission, unrecoverable events and retention by age.
* Parity groups and frames, and the reedsolo and galois checkers.
* Rate changes in mid-traffic, path rates and depths that pace or stop a
  stream, and the two-path split. Every path is set well above its streams.
* Pacing offsets in the functional tests. Only the measurements check them.
* Template reads, the CLOCK_ENABLE and INT_MASK fields beyond bit 0, and the
  widths of PACER_LEAD and GROUP_TIMEOUT, which the specification does not
  give.
* The MAC sink drop patterns are built and covered by the BFM self-test, but
  no top-level test uses them yet.
* The functional tests in the full-size configuration, which runs the
  measurements only.
* Seeds other than those of the test list.
