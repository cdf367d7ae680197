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
                                                            cycles, random AWREADY, WREADY, ARREADY and RVALID,
                                                            read reordering between IDs, SLVERR on chosen bursts,
                                                            stray responses after a reset, log of written beats
APB master              ``dv/tb/jsn_tb_apb_master.sv``      Read, write and expected-error accesses with a PREADY
                                                            watchdog
MAC sink (one per port) ``dv/tb/jsn_tb_mac_sink.sv``        TREADY patterns, frame capture with TUSER aborts,
                                                            drop patterns, pcap writer
Model                   ``dv/tlm/jsn_tlm_pkg.sv``           Register file, segmentation, ring and overflow policy,
                                                            counters, events, expected DRAM slots, frame builder
Testbench top           ``dv/top/tb_top.sv``                Clock, reset, time of day, watchdog, scoreboard, helpers
                                                            and test selection
Test cases              ``dv/top/tests/*.svh``              One task per test
Test list               ``dv/tests/cases/top_tests.txt``    Name, seed and plusargs of every test that
                                                            ``make test-top`` runs
BFM self-test           ``dv/tb/jsn_tb_selftest.sv``        Memory model and MAC sink against known data
======================= =================================== ===========================================================

The bus models assert the handshake rules of the block's outputs: VALID held
and payload stable until READY on AW, W, AR and egress, contiguous TKEEP on
egress, one read outstanding per ARID, and the AR attributes and 1 KB rule.
A violation fails the test at once.

The output levels in reset are checked on every cycle of every test: every
valid and ready output low while ``rst_n`` is low and for the two
synchronizer edges after it rises, ``irq`` low and ``pready`` high with
``pslverr`` low while ``rst_n`` is low. A violation is kept and fails the test
at its end, so that the test's own checks still run and report first.

Every stimulus model drives its outputs 0.1 ns after a clock edge and samples
at the edge. Driving off the edge avoids races with the block and between two
calls of a task in one time step.

2 Model
=======

The model (``jsn_tlm_pkg::tlm_model``) is written from the interface
specification. It takes every ingest beat that the source saw accepted, in
order, and every APB access that completed, and predicts the following.

* Segmentation into packets of the stream's segment size, the enable state
  taken at the first beat of a transfer, and the protocol-error rules (the
  faulty beat and the rest of the transfer discarded, a non-empty packet kept
  short, one count per transfer).
* Packet numbers, checksum partials, sample times and the descriptor beat,
  and the ring slot of every packet.
* The head, send and tail counters under the drop-oldest and backpressure
  policies while nothing departs, with the drop events, the 64-entry event
  queue and its overflow.
* Every register value the specification fixes, the access type of every
  register and which accesses must end with PSLVERR.
* For departures, the grant order and sequence numbers, and each data frame
  byte for byte from the template, the mode, the payload and the departure
  time that the sink observed.

The scoreboard in ``tb_top`` passes every written DRAM beat to the model,
which checks the burst attributes (ID 0, INCR, 64-byte beats, at most 16
beats, no 1 KB crossing, WLAST), maps the beat to its stream, slot and packet,
and compares each strobed byte and the strobes. A descriptor beat must be a
one-beat burst with full strobes and must follow every payload beat of its
packet on the W channel. At the end of a test every packet must be fully
written, and the last packet of each slot is compared with the memory image.

3 Running
=========

``make test-top`` builds the testbench once with Verilator (``-Wall
--assert``) from ``rtl/core/jsn_top.f`` and the files above, runs every line
of ``dv/tests/cases/top_tests.txt`` and prints one verdict line per test and
a final count. A test that ends without a verdict (assertion stop, crash,
time-out) is counted as failed. ``make test-tb`` builds and runs the BFM
self-test, which checks read data and reordering of the memory model, write
error injection, stray responses after a reset, the sink's abort and drop
handling, and reads the pcap file back. Logs and pcap files are written under
``build/top/``.

The plusargs are listed in the table below.

==================== ================================================================
Plusarg              Effect
==================== ================================================================
``+TEST=<name>``     Test to run
``+SEED=<n>``        Seed of ``$urandom`` (default 1)
``+PCAP_DIR=<dir>``  Folder of the pcap files (``<test>_port<p>.pcap``)
``+WATCHDOG=<n>``    Cycle limit of the watchdog (default 400,000)
``+NO_DEPARTURES``   The top level has no pacing scheduler and framer
``+APB_TRACE``       Print every APB access
==================== ================================================================

Every test prints ``PASS <test>``, ``FAIL <test>: <reason>`` or
``NOTRUN <test>: <reason>`` and ends with ``$finish``. A test that needs
departures prints ``NOTRUN`` when ``+NO_DEPARTURES`` is given, and is never
counted as passed.

4 Tests
=======

4.1 Without departures
----------------------

These tests leave every stream rate at 0, so nothing departs. Each egress
port must carry only its reset abort beat, if any. The tests are listed in
the table below. Every test runs with random TVALID gaps on ingest and random
AWREADY and WREADY on the DRAM port.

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
``registers``             8    Reset value of every global and stream register, read-write fields with
                               in-range values, PSLVERR on unmapped addresses (including streams and
                               paths beyond the configuration), on read-only registers, on partial
                               strobes and on ring or segment writes to an enabled stream, mode
                               commit on a disabled and an enabled stream, TOD_HI latched across a
                               carry. Last, template index 255 and writes with reserved bits set.
``reset_mid_traffic``     9    Asynchronous reset with write responses outstanding. An ingest beat
                               accepted in the first cycle after reset, an APB read started in that
                               cycle completing like a later one, stray B and R responses counted,
                               counters and slot numbers restarting at 0, the reset abort beat on
                               each egress port (not with ``+NO_DEPARTURES``).
========================= ==== ======================================================================

4.2 With departures
-------------------

These tests need the pacing scheduler and the framer in ``jsn_top``. The
test list marks them with ``+NO_DEPARTURES`` while the top level has neither,
and they then report ``NOTRUN``. They are listed in the table below.

===================== ==== ======================================================================
Test                  Seed Covers
===================== ==== ======================================================================
``depart_basic``      10   One IPv4 stream at 8 bytes per cycle. Every frame compared byte for byte
                           with the model, including both checksums and the application header,
                           PACKETS_GRANTED, NEXT_SEQ, every frame in the pcap file.
``depart_read_error`` 11   SLVERR on the descriptor read of one frame and on a payload read of
                           another, IPv4 with 802.1Q. Both frames end with TUSER, every other frame
                           is exact, READ_ERROR counts 2.
``depart_reorder``    12   400 ns read latency (26 cycles) with reordering between IDs. An IPv4
                           stream on port 0 and an IPv6 stream with 802.1Q on port 1, random and
                           periodic TREADY.
===================== ==== ======================================================================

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
* The reduced configuration keeps the 64-entry event queue and the 256
  template entries, because the specification lists only the streams, paths
  and parity contexts as reduced.
* The list of PSLVERR cases in the specification is complete. A write with
  reserved bits set completes, and the bits read as zero. Writes of values
  outside a field's range are not tested.
* APB accesses may take wait states. The first access after a reset must
  take no more than the same access later.
* Path register offsets above 0x0C are unmapped.
* A write error or a drop event sets at least one bit of INT_STATUS. Reading
  every event and writing ones to INT_STATUS clears it and ``irq``.
* The stray read count is per beat and the stray write count per response.
* Without receiver reports the release point of a data frame is 0, so the
  release distance equals the sequence number (saturating at 0xFFFF).
* The path sequence number counts aborted frames too.

6 Not covered yet
=================

The following are not covered by the top-level tests.

* Receiver reports, acknowledgment, retransmission, unrecoverable events,
  retention by age and early reclaim.
* Parity groups and frames, and the Python checkers (scapy, reedsolo,
  galois) of the pcap files.
* Pacing accuracy, path rates and the two-path split. The departure tests
  check frame content and order only.
* Template reads, the CLOCK_ENABLE and INT_MASK fields beyond bit 0, and the
  widths of PACER_LEAD and GROUP_TIMEOUT, which the specification does not
  give.
* The MAC sink drop patterns are built and covered by the BFM self-test, but
  no top-level test uses them yet.
* Seeds other than those of the test list.
