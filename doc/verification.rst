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

======================== =================================== ===========================================================
Component                File                                Function
======================== =================================== ===========================================================
Ingest source            ``dv/tb/jsn_tb_axis_src.sv``        Sends transfers with random TVALID gaps and optional
                                                             protocol faults, records every accepted beat with its
                                                             sample time
DRAM model               ``dv/tb/jsn_tb_axi_mem.sv``         Sparse 512-bit AXI4 slave: write and read latency in
                                                             cycles (the read latency fixed or drawn per burst
                                                             from a range, plus an extra latency per ARID),
                                                             random AWREADY, WREADY, ARREADY and RVALID,
                                                             RVALID low once in ten cycles at a fixed or drawn
                                                             phase, ARREADY low in stretches, read reordering
                                                             between IDs (at random, newest due burst first, or
                                                             the oldest held back to a latency bound),
                                                             SLVERR on chosen bursts,
                                                             stray responses on request, what the port guard owes
                                                             in an engine reset, logs of written beats,
                                                             write responses and read addresses
APB master               ``dv/tb/jsn_tb_apb_master.sv``      Read, write and expected-error accesses with a PREADY
                                                             watchdog
MAC sink (one per port)  ``dv/tb/jsn_tb_mac_sink.sv``        TREADY patterns (random, periodic, random long stalls),
                                                             frame capture with TUSER aborts, the guard's end beat
                                                             and the reset abort beat, underrun check, drop patterns (random, bursts,
                                                             chosen sequence numbers, chosen retransmissions, a
                                                             stream outage), pcap writer
Report source (per port) ``dv/tb/jsn_tb_report_src.sv``      256-bit AXI4-Stream master for report ingress: report
                                                             frames and other frames with optional TUSER, random
                                                             TVALID gaps, reports lost at a set rate, log of the
                                                             last beat of every frame
AXI4 checker             ``dv/tb/jsn_tb_axi_checker.sv``     Handshake rules of the DRAM port, W beats per burst,
                                                             responses and read beats against outstanding IDs
AXI4-Stream checker      ``dv/tb/jsn_tb_axis_checker.sv``    Handshake rules of one stream port, TKEEP rules on
(per port)                                                   egress, TREADY in reset on ingest and report ports
Model                    ``dv/tlm/jsn_tlm_pkg.sv``           Register file, segmentation, ring and overflow policy,
                                                             counters, events, expected DRAM slots, frame builder,
                                                             pacing ideal times, report builder in the four header
                                                             layouts, software receive queues, receiver model
Testbench top            ``dv/top/tb_top.sv``                Clock, reset, time of day, watchdog, scoreboard, frame
                                                             checker, report scheduler, event reader, helpers and
                                                             test selection
Test cases               ``dv/top/tests/*.svh``              One task per test
Test list                ``dv/tests/cases/top_tests.txt``    Name, seed and plusargs of every test that
                                                             ``make test-top`` runs
pcap checker             ``dv/top/check_pcap.py``            scapy check of every frame of every pcap file
BFM self-test            ``dv/tb/jsn_tb_selftest.sv``        Memory model, MAC sink, receiver model and report
                                                             builder against known data
======================== =================================== ===========================================================

Protocol checkers sit on every AXI4 and AXI4-Stream port of the block: the
DRAM port, both egress ports, both report ports and the ingest port. They
check both sides of each port, so the testbench's own sources and memory
model are held to the same rules as the block. Their rules are listed in the
table below.

==================== ===================================================================
Port                 Rule
==================== ===================================================================
Every port           A VALID that is high without READY stays high at the next edge,
                     with every payload signal of its channel unchanged
DRAM port            Exactly AWLEN + 1 W beats per burst, in AW order, with WLAST on
                     the last one only. The beats of a burst may come before its AW.
DRAM port            A B response only for an ID with a write burst whose AW and last
                     W beat have both been taken, and an R beat only for an ID with a
                     read burst outstanding, RLAST on its ARLEN + 1-th beat
DRAM port            AWVALID, WVALID, ARVALID, BREADY and RREADY low while ``por_n``
                     is low
Egress               TKEEP contiguous from byte 0 and not zero, and all ones on every
                     beat without TLAST. TVALID low while ``por_n`` is low
Ingest, report       TREADY low while ``por_n`` is low, and while ``rst_n`` is low
                     high only until the TLAST of a transfer that was in progress at
                     the first edge that saw the reset
==================== ===================================================================

The handshake rules hold across an engine reset, because the port guard
holds a request or beat that is already presented until it is taken
(section 2.2 of the interface specification). Only ``por_n`` may drop a
VALID, so the checkers' assertions are disabled while it is low and their
scoreboards are cleared. The memory model marks the stray responses that a
test injects on purpose, and the checker counts those apart. The TKEEP rules
are not applied to ingest, because the ingest source breaks them on purpose.
A violation of a handshake, burst or response rule fails the test at once
with the port, the rule and the cycle. A level in ``por_n`` or in ``rst_n``
is kept and fails the test at its end, as the reset checks below do.
Concurrent assertions check the handshake, TKEEP and level rules, and
procedural scoreboards the beat counts and outstanding IDs. The bus models
check the AR attributes, the 1 KB rule and one read outstanding per ARID.

In every test the following also fail the test at once.

* An egress underrun: TVALID low in any cycle after the first beat of a
  frame was accepted and before its TLAST beat.
* A DRAM write beat whose address lies in a read burst that is in flight,
  from the AR handshake to the last R beat of the burst. The address is
  checked at the W handshake when the burst's AW has been seen, and again
  when the burst is complete, so a W beat ahead of its AW is caught too.

An APB access that holds PREADY low for more than 64 cycles fails the test
at its end. Accesses from several threads of a test take turns in the APB
master, so a software thread can read the event queue while the test
programs registers.

Both resets are asserted just after time 0 and released together by the
first reset of each test. Later resets assert ``rst_n`` alone. The memory
model, the MAC sinks, the ingest source and the report sources are reset
by ``por_n`` only, so they run on through an engine reset as the
neighbours of the block would.

The testbench takes the engine as in reset from the edge at which it
samples ``rst_n`` low until the third edge after ``rst_n`` rises, or until
the edge after the one that ends the last work the port guard owes,
whichever is later. The outputs are checked on every cycle of every test,
as in the table below. A violation is kept and fails the test at its end,
so that the test's own checks still run and report first, except those of
the bus models and the handshake checks of the protocol checkers, which fail
the test at once.

========================= ==================================================================
Output                    Check in reset
========================= ==================================================================
Every ready and valid     Low while ``por_n`` is low
``irq``, ``pready``,      Low, high and low while the engine is in reset and ``por_n`` is
``pslverr``               high
AXI AW and AR             A handshake only for the request that was valid at the first edge
                          in reset, held stable until accepted
AXI W                     Beats only up to the number still due on every burst accepted or
                          valid on AW at the first edge in reset, and ``wlast`` on the last
                          beat of its burst. A beat valid at that edge is taken unchanged,
                          and every later one has ``wstrb`` zero
AXI B and R               Never ``bvalid`` or ``rvalid`` without ready after the first edge
                          in reset. The responses owed are not logged as commits or stray
Egress                    A beat valid at the first edge in reset is taken unchanged. A frame
                          still open after it, or open at that edge, is ended by one beat with
                          ``tlast``, ``tuser`` and ``tkeep`` of 1, and no other beat is sent.
                          The first beat after the reset is the reset abort beat
``s_ingest_tready``,      High only while a transfer that was in progress or valid at the
``s_report_tready``       first edge in reset has not yet given its ``tlast``
========================= ==================================================================

The beats of an ingest transfer cut by an engine reset never reach the
model. A frame open at an engine reset is neither compared with the model nor
written to the pcap file, even when a beat taken unchanged in the reset
completes it without ``tuser``.

A test that keeps ``rst_n`` low until its sending thread has ended lets
``rst_n`` fall only while the ingest source is idle or inside a transfer,
and starts no transfer after the fall. A first beat offered before the
engine reset would wait with ``tready`` low until the release, which waits
for the thread.

Every run starts from a random state. The testbench is built with
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2``, so every flop, memory and variable without an
initializer holds a random value at time 0, drawn from
``+verilator+seed+<n>`` (section 3). The block must reach a known state by
its resets alone, and no data that its valid does not qualify may reach a pin
or a decision.

Verilator models an asynchronous reset by its edge, so a flop whose reset
net starts low from a random initial state is cleared only by the first
clock edge, where a chip's level-sensitive reset clears it at once. The
output levels and the block's concurrent assertions are therefore not
checked at that one edge (the testbench calls ``$assertoff`` after time 0
and ``$asserton`` after the edge). They are checked at every later edge and
around every later reset.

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
* For departures, the grant order and sequence numbers, and each data frame,
  retransmission and probe byte for byte.
* The ideal departure time of every frame of a stream.
* The software receive queues (frames stored, dropped at 4,096 bytes with
  each frame taking its length rounded up to 32 bytes, or at 128 frames, the
  status words and window contents) and the counters of section 8.5 of the
  interface specification.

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

The application header is checked in the packed layout of section 6.3 of
the interface specification. Without receiver reports the release point of
every frame is the stream's initial sequence number (0, or the value written
to ``NEXT_SEQ``). With reports the model cannot see when an ACK point takes
effect, so a frame may carry any release point from the last one carried by
a frame of the same kind of its stream (data, or retransmission and probe)
up to its own sequence number. The expected frame is then built with the
release point seen.

A frame with flag bit 0 is a retransmission. It must carry a sequence number
that was granted before, and is compared byte for byte with that packet
(zero group fields, flag bit 0, the path sequence number of its path). A
frame with flag bit 2 is a probe. It must be header-only with zero sample
time and group fields, and its sequence number must be the model's next
sequence number or at most two beyond it, because a data frame granted
before the probe may still leave after it. ``RETX_GRANTED`` and ``PROBES``
count the frames of each kind seen.

2.1 Receiver model
------------------

The receiver model (``tlm_receiver``) is written from section 7.9 of the
interface specification. It takes every frame that a MAC sink kept, after
its drop patterns, in the order of the port. For each stream it keeps the
sequence numbers received, the ACK point and the end of the numbers known to
exist. A data frame or retransmission shows that its own number exists, a
probe that the numbers before its own exist. The ACK point moves past every
received number and past every number below a release point, and the
latter are recorded. For each path it keeps the echo (departure time of the
newest frame received) and the loss fraction from the gaps in the path
sequence numbers since the last report of the path.

A stream reports after every ``report_every`` frames and on a timer while it
has new frames or missing numbers. A report carries the ACK point and a map
of 256 numbers from it. When numbers are missing beyond the first map,
further reports with bases 256 apart follow, up to the 1,024 numbers of the
window. Reports leave after a set delay (the network round trip), at least
16 cycles apart over both ports, in the four header layouts in turn, on the
port of the stream or alternating between ports. The report source loses
reports at a set rate, and only the reports it sends count in
``REPORTS_ACCEPTED_0`` and ``REPORTS_ACCEPTED_1``.

A software thread reads the event queue every ``event_gap`` cycles
(``EVENT_STATUS``, then ``EVENT_LO`` and ``EVENT_HI`` per event). At the end
of a retransmission test every sequence number of each stream, from its
initial one to ``NEXT_SEQ``, must have been delivered to the receiver or
reported unrecoverable, exactly once and not both. A number delivered twice,
a number that fell below a release point without an unrecoverable event and
a drop event that the test does not expect fail the test. A retransmitted
packet that a report shows present is closed without an event. The receiver
model reports a number present only after it has received it, so such a
number is counted as delivered and needs no event. The counters are
compared with the model except ``EARLY_RECLAIM``, because an ACK point that
frees a slot first makes a reclaim unnecessary at a time the model cannot
see.

The ideal times follow section 6.6 of the interface specification. The
first frame's ideal time is its packet's commit, and each later one advances
from the one before by the frame length (all bytes from the destination
address to the end of the payload) divided by the rate. A packet committed
after its ideal time restarts the schedule at its commit. The specification
leaves open where a restarted schedule begins, so the testbench takes the
phase between zero and one gap after the commit that centres the offsets, and
reports it.

2.2 Parity groups
-----------------

The model keeps one group per stream and path slot (``tlm_group``). It
cannot see grants, so it forms the groups from the first-departure data
frames in the order the checker takes them, which on one path is the order
of their grants. The first such frame of a slot with no open group opens a
group with the stream's next group number (from 1, skipping 0 at the wrap)
in the parity mode committed for the stream. Where commits have been written
since the last group opened, the oldest of them that gives the frame's k and
r is taken. Each later frame takes the next index, and the frame at index
``k - 1`` closes the group and carries flag bit 1. A data frame of the slot
that leaves while a closed group still owes parity frames fails the test.

A group still open when its first parity frame leaves is closed short there.
That needs a commit of the stream since the group opened or a
``GROUP_TIMEOUT`` other than 0. A group closed by the timeout must send its
first parity frame no earlier than ``GROUP_TIMEOUT - 1`` ticks after the
commit of its last member, because the grant follows the commit and the
timeout counts whole ticks.

The model encodes a closed group once, from the packets of its members. Each
member gives its 16-byte metadata block (sequence number, sample time,
length, index and flags as sent) and its payload, and the shorter members and
the missing members of a short group count as zero. The code runs over
GF(2^8) with the polynomial 0x11d, with exp and log tables built in the
package, and divides each byte column by the generator with roots alpha^0 to
alpha^(r-1) in a shift register of r symbols. Each parity frame is then built
byte for byte like a data frame, with type 2, the group's path, k, r, number
and members sent, the first member's sequence number, index ``k + p``, flag
bit 1 on the last one and a zero sample time, and takes the next path
sequence number of the group's path. ``PARITY_FRAMES`` counts every parity
frame seen.

A data frame aborted by a read error poisons its group, and
``GROUPS_POISONED`` counts the group once. Every parity frame of a poisoned
group must arrive with ``tuser`` and none of another group may. An aborted
frame can carry any bytes after its headers, so the model decides its kind:
a parity frame while a closed group of the stream owes them on the port, the
type in its header while an open poisoned group could still close short, and
a data frame otherwise.

The model also predicts refused commits. A context of a port is bound to a
stream while the stream's active mode names it with r above zero, or while a
group of the stream in that context has not sent all its parity frames. A
commit that would bind a context bound to another stream, a two-path commit
with equal paths, and a two-path commit with r above zero that names one
context of one port twice must complete with PSLVERR and count in
``COMMIT_REFUSED``.

The receiver model keeps, per stream, session and group number, the metadata
block and payload of every member it received and every parity row. Once it
holds a parity row and no more members are missing than parity rows were
received, it solves the missing members and parity rows as erasures from the
first u equations ``c(alpha^j) = 0`` of each column (u unknowns, member ``i``
at degree ``k + r - 1 - i``, parity row ``p`` at degree ``r - 1 - p``). A
rebuilt member is delivered, and the testbench compares its sequence number,
sample time and payload with the packet that was ingested. A number lost
from a stream with parity is left out of the loss maps for ``parity_hold``
cycles after the receiver first knew of it, so that the group can rebuild
it first. A retransmission that arrives after the number was rebuilt is a
late copy, counted and not delivered again.

2.3 Port guard counters
-----------------------

The model predicts the port guard counters (section 8.8 of the interface
specification) from the handshakes at the pins, which ``tb_top`` passes to
it at every clock edge. The guard's work is taken to run from the first edge
that sees ``rst_n`` low to the edge at which the testbench takes the engine
as out of reset (section 1). An engine reset is counted when the engine was
out of reset at that first edge. An AW or AR request, W beat or egress beat
that waited without ready at the edge before is pending (section 2.2 of the
interface specification) and counts as held when it is taken. Every other W
and egress beat taken in the guard's work is the guard's own, and every B
response and R beat taken in it is drained. An ingest or report transfer
that was in progress at that first edge counts every beat taken up to its
``tlast``, also after the engine has left reset. The counts are cleared only while ``por_n`` is low, so they survive
the model's reset at each engine reset.

3 Running
=========

``make test-top`` builds the testbench once with Verilator (``-Wall
--assert --x-assign unique --x-initial unique``) from
``rtl/core/jsn_top.f`` and the files above, runs every line
of ``dv/tests/cases/top_tests.txt``, runs the pcap check as the test
``pcap_check`` and prints one verdict line per test and a final count. A test
that ends without a verdict (assertion stop, crash, time-out) is counted as
failed. On the shared eight-core machine the unoptimized build takes about
17 minutes and the run about 11 minutes. ``make test-tb``
builds and runs the BFM self-test, with the protocol checkers on its AXI4 and
egress ports, which checks read data and reordering of
the memory model, write error injection, stray responses ahead of a queued
write response, the
sink's abort and drop handling, and reads the pcap file back. It also checks
the receiver model (ACK point, loss maps, probes, release points, a gap of
600 numbers across the 32-bit wrap, duplicates) and the checksums of report
frames in the four layouts. It compares the model's Reed-Solomon encoder
with five columns whose parity symbols reedsolo 1.7 computed (k of 3 to 32,
r of 1 to 4, one short group), and rebuilds groups in which members and
parity rows were lost (four members of k = 5, r = 4, two members and two
rows, a short group of three of k = 8, four of k = 32). Logs and pcap files
are written under ``build/top/``.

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

The pcap check also collects the parity groups of each file by stream,
session and group number. For every group whose members and parity frames
are all in the file, it builds each member's metadata block from its header,
pads the members to the longest and the group to k members with zero bytes,
encodes every column with reedsolo (``prim`` 0x11d, ``fcr`` 0, ``c_exp`` 8)
and compares the parity symbols with the bytes of the parity frames. It also
checks the parity frames' sequence number, members sent, sample time, flags
and length. A group with a member or parity frame missing from the file (an
aborted frame, or a test that stopped first) is printed as skipped with the
reason and counted. If reedsolo cannot be imported the check fails.

Every run of the top-level testbench, in the test list and in the make
targets below, is given ``+verilator+rand+reset+2`` and
``+verilator+seed+<n>``, where n is the seed of its ``+SEED``. The first line
of each log starts with ``RUN`` and gives the plusargs of the run, which
repeat it exactly.

The plusargs are listed in the table below.

============================ ====================================================================
Plusarg                      Effect
============================ ====================================================================
``+TEST=<name>``             Test to run
``+SEED=<n>``                Seed of ``$urandom`` (default 1)
``+verilator+rand+reset+2``  Random value at time 0 in every flop, memory and variable
                             without an initializer
``+verilator+seed+<n>``      Seed of the random initial state (the test's seed)
``+PCAP_DIR=<dir>``          Folder of the pcap and expected-content files
                             (``<test>_port<p>.pcap``, ``<test>_port<p>.expect``)
``+WATCHDOG=<n>``            Cycle limit of the watchdog (default 400,000)
``+PACKETS=<n>``             Departures measured by ``measure_pacing`` (default 10,000)
``+FRAMES=<n>``              Frames per stream sent by ``measure_throughput`` (default 30) and by
                             ``measure_throughput_64`` (default and least 10)
``+PARITY``                  Parity (k = 32, r = 4) on every stream of ``measure_throughput_64``
``+APB_TRACE``               Print every APB access
============================ ====================================================================

``make measure-retx-latency`` runs ``measure_retx_latency`` on the reduced
build and prints its figures and verdict like the other measurements.

``make test-outage`` runs ``release_point_outage`` on the reduced build, with
its own pcap folder (``build/top/pcap_outage/``) and pcap check, and prints
the test's verdict with its run time in seconds and the check's verdict.
Either failing fails the target. The test needs over 65,536 frames, which
the unoptimized build cannot send within the time limit of ``make
test-top``, so it is not in the test list, and ``make test`` does not run it.
Its time limit is 10,800 seconds (``OUTAGE_TIMEOUT``).

``make test-write-errors`` runs ``write_error_random`` (seed 71, 20,000
packets, ``+PACKETS`` sets another count) on the reduced build and
``write_error_bursts_8`` and ``write_error_bursts_64`` (seeds 72 and 73) on
the full-size build, then the pcap check over their files in
``build/top/pcap_write_errors/``. Each run's verdict is printed with its run
time, and any failure fails the target. These runs are not in the test list
because the random run is long and the bursts need the full-size
configuration. ``write_error_random`` took 1,377 seconds on the reduced
build on a loaded machine (load average near 20).

``make measure-throughput-loss`` runs ``measure_throughput_loss`` on the
full-size build with its own pcap folder (``build/top_full/pcap_loss/``) and
prints its figures, its verdict and the pcap check's. The test sends 64
frames on each of the 64 streams of ``measure_throughput_64`` (2,048 data
frames per port) with 2% random loss on both sinks and the receiver model
reporting. It prints the new payload rate of each port by the slopes of
``measure_throughput_64``, the retransmitted payload rate of each port, the
offset of every departure, the mean and worst latency from the end of the
report that marks a packet to its first retransmission, and
``DROP_OLDEST`` and ``EARLY_RECLAIM``. It ends with the exactly-once check.
Neither this target nor the full-size runs of ``make test-write-errors``
has been run on this release.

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
``reset_mid_traffic``     9    Engine reset with write responses outstanding (300-cycle latency),
                               so the engine stays in reset after ``rst_n`` rises until they are
                               drained. The reset comes while a W beat waits with WREADY low and
                               the first abort beat of each egress port waits with TREADY low. Each
                               is taken unchanged and the burst is finished. An ingest beat
                               accepted in the first cycle after reset, an
                               APB read started in that cycle completing like a later one, drained
                               responses not counted as stray, two B responses and three R beats
                               from a faulty controller counted, counters and slot numbers
                               restarting at 0, the reset abort beat on each egress port, the
                               port guard counters after the reset and after the restart.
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
``depart_reorder``       12   400 ns read latency (26 cycles), 24 cycles more on even ARIDs, so a
                              burst on an odd ID overtakes an older one. An IPv4 stream on port 0
                              and an IPv6 stream with 802.1Q on port 1, random and periodic TREADY.
                              Fails unless a burst returns ahead of an older one.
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
``depart_write_error``   16   SLVERR once on payload and descriptor bursts of two streams with
                              departures running. The dropped packets never depart, later packets
                              take the failed slots, the sequence numbers stay consecutive, drop
                              events with their counts, WRITE_ERROR, SEND_SLOT and TAIL_SLOT.
``depart_mode_commit``   17   IPv4 on one template changed to IPv6 with 802.1Q on another template
                              after about ten departures. Every frame is exact in one mode, the
                              mode changes once, no frame that started before the commit uses the
                              new mode and no frame read after the commit uses the old one.
``depart_reset``         18   Engine reset while a frame is on the wire of each port and reads are
                              in flight. The frames completed before it are checked, also one
                              that ends in the two cycles after ``rst_n`` falls, each open
                              frame ends with the guard's beat and each port's first beat after
                              reset is the abort beat, the responses drained are not stray, an
                              APB read, an ingest beat and a report beat on each report port are
                              offered in the first cycle after reset, templates keep their
                              contents, and frames restart at sequence 0 and path sequence 0.
``reset_engine_alone``   37   Engine reset with a write burst half sent (WREADY in 40% of
                              cycles), reads outstanding (80-cycle latency), a frame open on each
                              port and an ingest transfer in progress, the memory model and sinks
                              running on. WREADY and both TREADY are held low until a W beat and
                              a beat of each frame wait, and stay low for 8 cycles of the reset.
                              The waiting beats are taken unchanged, every burst gets exactly its
                              beats, those after the held one with zero strobes, every response
                              and read beat is drained, each open frame ends with TLAST and TUSER,
                              the cut transfer is discarded, and accesses in the first cycle after
                              reset are taken. The packets after it are written and read back
                              exactly. The port guard counters are read after the reset and at
                              the end.
``pcap_check``           none scapy check of every frame of every pcap file of the run (section 3).
======================== ==== ======================================================================

4.3 Reports and retransmission
------------------------------

These tests run the receiver model of section 2.1 against the block. Every
stream uses the backpressure policy, so no unsent packet is dropped, and the
retransmit share of each path is one half. Each test ends with the
exactly-once check, the counters and the pcap read-back unless the table
says otherwise. The tests are listed in the table below.

================================ ==== ====================================================================
Test                             Seed Covers
================================ ==== ====================================================================
``retx_basic``                   19   1 KB packets on both ports (IPv4, and IPv6 with 802.1Q), 2% random
                                      loss at both sinks, 2% of reports lost at the source, reports
                                      alternating between the ports in all four layouts, reordered reads.
``retx_loss_map_wrap``           20   ``NEXT_SEQ`` written to 0xFFFFFF00. Single losses before and after
                                      the wrap and a run of 40 across it, so maps straddle the wrap.
``retx_inflight_one_path``       21   A report after every frame, 20 cycles late, with random stalls of the
                                      port, so loss bits repeat while the retransmission is granted and
                                      not departed and before it could arrive. No duplicate.
``retx_inflight_two_paths``      22   Every report copied 3,000 cycles later onto path 2, which is not the
                                      stream's path A, with that path's newer echo and a stale ACK point.
                                      No re-arm from path 2, no ACK point moving back.
``retx_overwritten``             23   Four-slot ring, reports 4,000 cycles late. The lost packet has left
                                      the ring: one unrecoverable event, a release point passes it.
``retx_lost_retransmission``     24   A packet and its first two retransmissions lost, with 3% random loss
                                      around it. It is sent a third time and delivered.
``retx_event_queue_full``        25   100 unrecoverable packets, software reading four events every 3,000
                                      cycles. Each reported once, no event lost, no overflow.
``retx_tail_loss``               26   1,000 packets, the last one lost. A probe makes it known and it is
                                      delivered.
``retx_8k_read90``               27   8 KB packets, two streams per port, 2% loss, read data valid on 90%
                                      of cycles at 26 cycles of latency. No underrun.
``retx_path_change``             28   A stream moved between paths 0 and 1 four times under traffic with
                                      2% loss. Every departure of a path keeps the bytes of any window
                                      ending there within its depth plus its rate over the window (one
                                      maximum frame of slack for the charge at grant).
``report_software_queue``        29   Frames that are not reports, an errored report, queue 0 filled by
                                      four 1,000-byte frames of 1,024 bytes each, so a 64-byte frame is
                                      dropped, a frame over 4,096 bytes, 130 frames of 14 bytes on queue
                                      1, of which 128 are kept (both limits meet there). Status, window
                                      contents, pops, counters, INT_STATUS bits 3 and 4 and ``irq``.
``report_reject``                30   Each rule of section 7.2 broken once (TUSER, EtherType, IPv4 version,
                                      IHL, MF, offset, protocol, header checksum, lengths, trailing byte,
                                      IPv6 version and next header, UDP port and checksum, zero checksum
                                      over IPv6, type, stream, disabled stream, session). Each frame is
                                      read back from software. No retransmission, release point still 0.
                                      The same report with a zero checksum over IPv4 is accepted.
``dr_unrecoverable_then_losses`` 31   Design review finding 1: a packet and all its retransmissions lost
                                      until it leaves the ring, then losses from 1,025 numbers beyond it.
``dr_ack_reorder_two_paths``     32   Finding 2: after 1,000 packets, a report on path 1 with the ACK point
                                      300 back and every loss bit set, and one beyond ``NEXT_SEQ``
                                      (``ACK_REJECTED``). No retransmission.
``dr_reset_receiver_not_reset``  33   Finding 6: engine reset, new session. A report of the old session goes
                                      to software, its ACK point under the new session is rejected, new
                                      losses are recovered.
``dr_fetched_ahead_waiting``     34   Finding 7: losses of a 256-byte stream reported while an 8 KB frame of
                                      the same port is fetched and waiting. Each retransmission with the
                                      port free leaves within 90 cycles of its report.
``dr_other_port_refill``         35   Finding 8: the same while port 1 refills its buffer with 8 KB frames.
================================ ==== ====================================================================

Each test named for a case also fails unless the case happened.
``retx_loss_map_wrap`` needs a sent map with loss bits on both sides of the
wrap and retransmissions of 0xFFFFFFFF and 0. ``retx_inflight_one_path``
needs a loss bit that arrives more than 16 cycles after the first report
marking its packet and before the retransmission's first beat, and a report
built before a retransmission's last beat that arrives after its first.
``retx_inflight_two_paths`` needs a copy on path 2 that marks a packet after
its retransmission left, with an echo later than that departure and no
report of path 0 in between. ``retx_overwritten`` needs the lost packet never
to be resent. The grant of a retransmission is not seen at the pins, so the
first of these checks bounds it by the report and the departure only.

``release_point_outage`` (seed 36) runs with ``make test-outage`` only
(section 3). It sends 64-byte packets and loses every frame of the stream
for 66,000 packets. The first 256 unrecoverable events after the outage must
start at the old ACK point and skip nothing.

In every test, each report that moves its stream's ACK point is checked
against the release bound of section 5.2 of the interface specification.
The time runs from the report's last beat at the pins to four cycles after
the buffer manager takes the ACK point. The terms ``m``, ``w``, ``x`` and
``b`` are counted at the handshakes and steps of the retransmit scheduler
and the buffer manager inside the block, not taken from the model, because
the order of these operations is the block's choice. The check therefore
tests the bound and not the counts. An operation that runs at the report's
last beat counts in ``m``. A report pulse that does not follow a last beat
at the pins by exactly three cycles, or a release later than its bound,
fails the test at its end, and every test with a release prints how many it
checked and the longest. With ``+ACK_TRACE`` the testbench also prints each
report's last beat, pulse and take, every cycle in which an ACK point waits
for the buffer manager with the operation issued instead, every ACK point
taken and every release with its bound.

The releases of eight tests are given in the table below. Each test was run
from the build of ``make test-top`` as ``build/top/obj/Vtb_top
+TEST=<name> +SEED=<seed> +PCAP_DIR=<dir> +ACK_TRACE +verilator+rand+reset+2
+verilator+seed+<seed>``, with the plusargs of its line in the test list. No
report in these runs found another report ahead of it in the report FIFO.
``retx_report_during_walk`` and ``retx_commit_each_cycle`` fail their own
checks and are known failures, so their figures cover the releases up to
that point. The least margin is the smallest difference between a release's
bound and its time.

================================ ======== ============== =========== ============
Test                             Releases Shortest       Longest     Least margin
                                          (cycles)       (cycles)    (cycles)
================================ ======== ============== =========== ============
``retx_basic``                   42       13             20          16
``dr_ack_reorder_two_paths``     31       12             15          19
``retx_report_during_walk``      104      12             23          18
``retx_commit_each_cycle``       202      13             22          16
``retx_event_queue_full``        11       13             16          18
``retx_report_meets_answer``     82       13             18          20
``retx_inflight_one_path``       166      12             20          16
``dr_unrecoverable_then_losses`` 69       12             19          19
================================ ======== ============== =========== ============

4.4 Measurements
----------------

Four tests measure the block's targets. They are not in the test list and
run with ``make measure-pacing``, ``make measure-throughput``, ``make
measure-throughput-64`` and ``make measure-retx-latency``, each printing its
figures, the target and whether it was met. A missed target fails the make
target. All four check every frame against the model as in section 4.2.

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
Mean rate error, 10,000 packets    within 0.01%           +0.00003%            ``make measure-pacing``
Departure offsets, one stream      within 260 cycles      +24.2 to +50.0       ``make measure-pacing``
Payload rate, port 0               10 Gb/s                10.003 Gb/s          ``make measure-throughput``
Payload rate, port 1               10 Gb/s                10.006 Gb/s          ``make measure-throughput``
Departure offsets, 8 streams       within 260 cycles      within 48.9 cycles   ``make measure-throughput``
Payload rate, port 0, 64 streams   10 Gb/s                10.0086 Gb/s         ``make measure-throughput-64``
Payload rate, port 1, 64 streams   10 Gb/s                10.0164 Gb/s         ``make measure-throughput-64``
Departure offsets, 64 streams      within 260 cycles      81 of 640 beyond,    ``make measure-throughput-64``
                                                          worst 383.7 (missed)
Retransmission latency, port free  89.6 cycles            90 cycles (missed)   ``make measure-retx-latency``
Added retransmission wait, both    none                   12 cycles            ``make measure-retx-latency``
ports at 10 Gb/s
================================== ====================== ==================== ==============================

The single stream's schedule phase is 50.8 cycles, and from a schedule
started at the commit its offsets are +75.0 to +100.8 cycles. The phases of
the eight streams of the throughput test are 497.8 to 1,147.1 cycles, within
their gap of 1,678 cycles. Every figure in the table was measured on the RTL
of this release.

In the 64-stream test the departures of port 0 lie within 80.8 cycles of
their ideal times and those of port 1 within 36.4 cycles, which bounds the
measured rates to within 0.0229 Gb/s and 0.0103 Gb/s of the 10.0000 Gb/s
offered. Both rates are inside these bounds and no schedule restarted. The
schedule phases are 318 to 462 cycles, within a gap of 13,422 cycles. Of
5,760 read bursts, 500 were returned out of order and at most 6 were
outstanding at once.

``measure_retx_latency`` measures the cycles from the last beat of the first
report that marks a packet lost to the first beat of its retransmission. In
its first part a 256-byte stream loses every tenth packet on an otherwise
idle port 0, with its path bucket full. Only retransmissions whose port had
no frame on the wire when the report ended, and started none before them,
count. The target is 64 cycles plus the DRAM read latency of 400 ns (25.6
cycles), 89.6 cycles, and the memory model returns reads after 26 cycles.
In its second part two 8 KB streams per port add 10 Gb/s of payload on each
port, and the worst added wait over the first part is printed separately,
without a target. The port-free figure is the worst of 20 retransmissions,
and the added wait compares the worst of 18 under load (102 cycles, mean
66.6) with it. With the report and R port registers the port-free figure
rose from 86 to 90 cycles.

The throughput tests measure new data only, without retransmissions, parity
or 2% loss. Their streams are
offered 10 Gb/s per port, so the figures show that the block keeps up with
that load, not how far beyond it the block can go.

With ``+PARITY`` the 64-stream test gives every stream k = 32 and r = 4 in
its own context (32 per port) and a group timeout of 256 ticks, longer than
the frame gap. Each stream's 10 frames then form one group that the timeout
closes after the last of them, and its four parity frames leave after every
measured departure, so the figures are taken as without parity. The test
also checks every parity frame and waits for all 256. The run is started with
``make measure-throughput-64 MEASURE64_ARGS=+PARITY``. On the RTL of this
release it gave 10.0038 and 9.9993 Gb/s, 33 of 640 departures beyond 260
cycles (worst 328.3, missed), and its pcap check matched all 64 groups
against reedsolo.

4.5 Parity groups
-----------------

These tests set a parity mode on their streams and check every data frame's
group fields and every parity frame byte for byte (section 2.2), the
counters, and the parity columns in the pcap check. The tests with the
receiver model end with its exactly-once check. The tests are listed in the
table below.

================================ ==== ====================================================================
Test                             Seed Covers
================================ ==== ====================================================================
``parity_basic``                 38   k = 4, r = 2, one stream with the receiver, payloads of 1 to 1,024
                                      bytes. One, two, and one member with one parity frame lost are
                                      rebuilt, two members with a parity frame lost are resent, a group
                                      loses both parity frames, and the last group, closed short by the
                                      timeout with two members, rebuilds its second. No rebuilt member is
                                      resent.
``parity_timeout_short``         39   k = 8, r = 2, a timeout of 5 ticks. Three bursts of three packets
                                      each close short, then frames of 138 to 1,098 bytes at one byte
                                      per cycle put the next grant either side of the timeout, with long
                                      port stalls holding fetched members. At least one group must time
                                      out while the stream's next packet was committed and waiting, and
                                      at least one must take a second member first.
``parity_close_at_k_contention`` 40   Four streams on port 0 in contexts 0 to 3 with k of 3 to 6 and r of
                                      1 to 4, offering more than the port carries with TREADY at 85%, and
                                      one stream in context 0 of port 1. Every group closes at k, and each
                                      stream sends ``r`` parity frames per group.
``parity_r4_8k_adjacent``        41   r = 4, k = 5, 8 KB payloads (and 8,191, 3,000 to 5,000 and 1 byte)
                                      in the adjacent contexts 1 and 2 of port 0 and context 1 of port 1,
                                      read data on 90% of cycles. Four members of a group, and two
                                      members with two parity frames of another, are rebuilt. A member
                                      lost with every parity frame of its group is resent.
``parity_read_error``            42   A payload read and a descriptor read fail once, in groups 2 and 6.
                                      Both frames and all four parity frames of the two groups end with
                                      TUSER, ``GROUPS_POISONED`` counts 2, both packets are resent, and a
                                      loss in a healthy group is still rebuilt.
``parity_commit_refused``        43   A commit naming context 2 of port 0, bound to another stream, is
                                      refused, and so are a two-path mode with equal paths and one with
                                      one context of one port for both paths. After the owner commits
                                      r = 0 with a group of two members open, the commit is still refused
                                      until that group's parity frame has left, then accepted, and the
                                      new owner's groups use the context. ``COMMIT_REFUSED`` counts 4.
``parity_mode_change``           44   k = 6, r = 2 changed to k = 3, r = 3 and another context with three
                                      members in the open group, which closes short with k 6, r 2 and
                                      three members sent. A second change under traffic, to k = 4, r = 1.
``parity_two_path_groups``       45   A two-path stream with contexts on both ports. Every group stays on
                                      one path, the group numbers are one count over both paths, and both
                                      paths carry groups.
================================ ==== ====================================================================

4.6 Path rate law and two-path streams
--------------------------------------

The rate law is checked against the reference model ``jsn_tlm_rate_pkg``,
which applies the five steps of the interface specification (section 8.4) to
each report. The tests send their own reports with a chosen loss fraction and
an echo set for the wanted RTT, read ``RATE_NOW``, ``SRTT`` and
``RATE_DECREASE`` back after each report, and compare them with the model.
The time at which the block takes a report is not fixed by the
specification, so the test finds the take times, within 2 us of the report's
last beat, for which the model matches the readback. The delay learned from
the first report (15 to 16 ns) is used from then on. Each test turns the rate
law off at its end, lets the receiver model settle the stream, and then
checks every frame, counter and pcap file. The model has its own self-test
of 110 cases worked out by hand (``dv/tlm/tb_jsn_tlm_rate.sv``), and the
rate-law unit testbench compares the unit with it after every sample
(``make test-pathrate``).

The path monitor (``dv/top/jsn_tb_path_monitor.sv``) runs in every top-level
test. It keeps a copy of each path's token bucket, filled at the rate in
force and charged at its first beat with every frame that leaves the path
(data, parity, retransmission and probe), counted in the bytes of section
6.6 of the interface specification. It so checks the bound of section 8.4,
``DEPTH`` plus ``RATE`` x W over every window W, at once. The frames of
cycles t1 and t2 lie in a window of t2 - t1 + 1 cycles, so the bucket may
fall below zero by the rate of the charge cycle and by no more. A failure
names the window, from the first frame after the bucket was last full to the
frame that broke the bound, with the bytes sent in it. With the rate law on,
the rate in force is the model's prediction for each report, and the higher
of the old and new rate is kept until the report must have been taken. A
frame with an EtherType other than IPv4 or IPv6, or one that ends before its
application header without ``tuser``, fails the test. An aborted frame that
ends before its application header names no path, so it is counted in the
monitor's summary and not charged. With ``+PATH_TRACE`` the monitor prints
every charge and the bucket level after it.

Two-path streams are checked through the accumulator rule of section 6.6.
Data frames are taken in sequence order. From the mode commit, an
accumulator starting at zero must keep every running value within one
maximum frame times the other path's rate. Four frames after a path rate
change, the same must hold for an accumulator starting anywhere the old
rates allow. The tests are listed in the table below.

========================= ==== ================================================================
Test                      Seed Covers
========================= ==== ================================================================
``rate_decrease_loss``    46   Four reports with loss above ``LOSS_LIMIT``, then recovery by
                               ``STEP``
``rate_decrease_rtt``     47   Rising and falling RTT with g = 2, so ``SRTT`` crosses
                               ``RTT_LIMIT``
``rate_floor_ceiling``    48   The floor, the ceiling, a ceiling below the floor, ``RATE``
                               written above the ceiling, saturation of the increase
``rate_holdoff``          49   Hold-off, the new ``SRTT`` ending it, and a ``RATE`` write
                               neither starting nor ending it
``rate_change_mid_frame`` 50   Stream ``RATE`` and path ``RATE`` written while an 8 KB frame
                               of that stream and path is on the wire
``twopath_split``         51   Split of a two-path stream against the ratio of the path rates,
                               before and after a rate change
``twopath_retx_path_a``   52   Retransmissions and probes of a two-path stream under 3% loss
                               leave on path A
========================= ==== ================================================================

4.7 Registers, interrupts and resets
------------------------------------

The register tests compare every register with the tables of the interface
specification (section 8): reset value, access type, reserved bits and every
PSLVERR case, including the statistics region (section 8.6), the new
``EVENT_THRESHOLD`` and the refused commits. The expected values are written
in the tests from the specification, because the model does not predict
registers. The tests are listed in the table below.

========================== ==== ====================================================================
Test                       Seed Covers
========================== ==== ====================================================================
``registers``              8    Every global, counter, guard counter, path, stream, template,
                                window and statistics address at the reduced size, the address
                                beyond each region, the three kinds of refused commit, partial
                                strobes
``regs_interrupts``        61   Every cause of ``INT_STATUS`` raised by traffic or errors, seen on
                                ``irq`` only when masked in, sticky causes cleared by a write of 1,
                                level causes falling with their condition
``regs_event_overflow``    62   The event queue filled with drop events and overrun, the overflow
                                bit, ``EVENTS_LOST``, the order of the queued events, unrecoverable
                                events never displaced, per-stream ``DROPS`` counting the lost ones
``regs_reset_first_cycle`` 63   An engine reset and a power-on reset in mid-traffic, then an APB
                                access, an ingest beat and a report beat in the first cycle after
                                each, and the statistics counters back at zero
========================== ==== ====================================================================

4.8 Stream modes
----------------

Each mode test commits one field of a stream's mode while the stream sends
at a steady rate with frames fetched ahead. Every frame is rebuilt by the
model in each mode in force, and the mode it matches is recorded. The switch
must happen once, at a frame boundary, with every frame at or after the
sequence number read from ``NEXT_SEQ`` just after the commit in the new mode,
and ``MODE_ACTIVE`` and ``PARITY_ACTIVE`` must read the new mode. The tests
are listed in the table below.

========================= ==== =====================================================================
Test                      Seed Covers
========================= ==== =====================================================================
``mode_ip_version``       60   IPv4 to IPv6 and back, with the template of each layout
``mode_vlan``             61   802.1Q tag on and off
``mode_template``         62   A second template prepared in an unused entry, then committed
``mode_path``             63   Path A moved to a path of the other port
``mode_two_paths``        64   One path to two and back, the split starting from zero
``mode_parity_k_r``       65   k and r changed, the open group closed at the commit with the old
                               k and r, the next group with the new ones
``mode_parity_context``   66   A free context taken, a context bound to another stream refused
``mode_overflow_policy``  67   Backpressure to drop-oldest while the ring is full, and back
========================= ==== =====================================================================

A template holds the headers of one layout, so the IP version and 802.1Q
tests change the template index with the field. The fetch-ahead left one or
two old-mode frames after each commit, and the switch fell at the
``NEXT_SEQ`` read in every run. The model applies the overflow policy in
force when it resolves releases, so ``mode_overflow_policy`` bounds each
slot allocation itself and accepts either policy for a drop whose bounds
straddle the commit. The parity context is not visible in frames, so
``mode_parity_context`` checks it through the short group and the binding.

4.9 Statistics counters and the idle state
------------------------------------------

The model predicts every statistics counter of the interface specification
(section 8.6) and the global counters from what the testbench sends and what
the MAC sinks and the receiver model see: port and path frames and bytes from
the captured frames (bytes with ``tkeep`` set, aborted frames and the abort
beat after each reset included), stream counts from the committed packets,
first departures, retransmissions, parity frames, probes, drop events (lost
ones included) and unrecoverable events. A counter is read as its low word
and then its high word. Every counter is read after more than 32 quiet
cycles and compared.

The idle test binds a probe into every RAM wrapper and clock gate by their
port names (``dv/top/jsn_tb_power_probe.sv``). Each probe counts the RAM
accesses and the edges that its gate passes, with its instance path. The
tests are listed in the table below.

==================== ==== ========================================================================
Test                 Seed Covers
==================== ==== ========================================================================
``counters_traffic`` 60   Mixed traffic on several streams and paths with losses, retransmissions,
                          parity and probes, then every counter
``counters_errors``  61   Drops of both kinds, unrecoverable packets, early reclaims, protocol
                          errors, aborts after read errors, rate decreases, rejected reports, and
                          drops lost to a full event queue with ``DROPS`` still exact
``counters_reset``   62   Counters at zero after an engine reset in mid-traffic, apart from the
                          abort beat of each port, and counting again from zero. The port guard
                          counters keep the counts of the reset. A frame that ends in the two
                          cycles between the fall of ``rst_n`` and the engine reset is checked
                          against the model before the model is reset
``idle_gates``       63   Every gate and more than half the RAMs active under traffic, then no
                          gate edge and no RAM access over 20,000 idle cycles with streams
                          enabled, every gate open with ``CLOCK_ENABLE`` at all ones and closed
                          again when it is cleared
==================== ==== ========================================================================

4.10 Write errors and retransmit races
--------------------------------------

These tests inject DRAM write errors under traffic with the receiver model
running, and race the retransmit scheduler against a full event queue and a
mode commit. A write error is a SLVERR response that the memory model gives
to the descriptor burst of a chosen packet (``write_error_packets``, by
stream and packet number), to the first burst that covers a listed address
(``write_error_once``), to every burst that covers one
(``write_error_addr``), or to 1 in 1,000 write bursts in an address range
(``write_error_per_mille``).

The model follows section 4.3 of the interface specification. A failed
response of a live packet, taken in response order, drops the packet, sets
the head back to its slot and queues one drop event. A later packet of the
stream already written is discarded with it. A packet allocated while the
rewind is open is placed by its first write, in the failed slot when the
block allocated it after the rewind and behind the discarded packets when
before, so the event's count is final once that write is seen or the writes
are quiet. The drop events must name exactly the failed packets, once each,
with the kind and count of the model and in its order.

The write error tests with the receiver use rings of 128 or 256 slots under
the backpressure policy and a retention time far beyond the test, so a
retained packet may be released only when the ACK point passes it. The
event reader reads ``TAIL_SLOT`` of every stream after each batch of events,
and the newest packet below the tail must have a sequence number below the
receiver's ACK point. An unrecoverable event, which is a check answered as
left the ring, or any ``EARLY_RECLAIM`` also shows a release before its
time. The model does not follow releases by the ACK point, so its own ring
count is not used.

The commit wait of every stream without write errors is bounded from the
pacing rule of section 6.6 of the interface specification. A frame starts
within 260 cycles of its ideal time. The ideal time follows the previous one
by the previous frame's gap (its length over the rate), or lies at most one
gap after the packet's commit when the schedule restarts, and the previous
ideal time lies at most 260 cycles after the previous start. Every packet
must therefore start by ``max(commit + gap, previous start + 260 + previous
gap) + 260``. A 330-byte frame every 200 cycles gives a bound of 460 cycles
after the commit when the stream is not backlogged. A packet still waiting
30,000 cycles beyond its bound ends the test.

The tests are listed in the table below.

================================ ==== =================================================================
Test                             Seed Covers
================================ ==== =================================================================
``write_error_bursts_1``         68   Stream 0 of 8 loses the first descriptor writes of slots 6, 10, 14,
                                      18 and 22 while paced, five rewinds. Every stream loses sequence
                                      number 2, which its reports, 6,200 cycles late, ask for after those
                                      errors while every packet from it up is retained. Then 16 packets
                                      back to back with the first descriptor writes of slots 33 to 41
                                      (odd) failing, while streams 1 to 7 keep sending at their pace
                                      within the commit bound. At least six rewinds and no stop
``write_error_bursts_8``,        72,  The same on 8 and 64 of 16 and 128 streams of the full-size build,
``write_error_bursts_64``        73   at a frame every 224 and 1,792 cycles (``make test-write-errors``)
``write_error_random``           71   20,000 packets of 256 bytes on 8 streams, 1% of the write bursts of
                                      streams 0 to 3 failing at random, 2% random loss on both sinks and
                                      reports 3,000 cycles late (``make test-write-errors``). A stream
                                      draws no error while the model watches a failed slot of it, so no
                                      stream stops. At least 40 rewinds
``write_error_consecutive_2``    74   Packets 10 and 11 fail with a third behind them, responses 300
                                      cycles late. One event (packet 10, count 3). The packets sent after
                                      the first response take slots 10 and 11 before packet 11's error
                                      returns, which must not set the head back again
``write_error_consecutive_3``    75   The same with packets 10, 11 and 12 failing (count 4)
``write_error_drop_oldest_wait`` 76   Drop-oldest rings of two and one slots without departures. Packet 0
                                      of each fails while a new packet waits for it. The waiting packet
                                      takes the failed slot, the packet behind packet 0 is dropped with it
                                      (counts 2 and 1), and DROP_OLDEST stays 0. Then drop-oldest as usual
``write_error_event_counts``     77   Four streams send bursts of four packets with responses 120 cycles
                                      late and errors on single packets, neighbours and later packets.
                                      Every event's number and count, every descriptor's packet number,
                                      WRITE_ERROR and DROPS against the model
``write_error_stuck_slot``       78   Every write to slot 2 of stream 0 fails. Packets 2 and 3 fail there,
                                      the stream stops (one event of kind 4, STATUS bit 1, DRAM error
                                      cause), 20 later transfers count as disabled, streams 1 to 3 keep
                                      sending with their own write errors, and no event is lost
``retx_event_withdrawn``         69   Event queue filled with 64 drop events and not read. A packet that
                                      has left a four-slot ring is reported lost and waits for the queue.
                                      A late copy reaches the receiver, whose report's ACK point passes
                                      the packet. Software then drains the queue: no event for that
                                      packet, one for a later lost packet, the 64 drops in order
``retx_path_change_offsets``     70   A lost packet reported on path 0 (port 0, share of half the rate)
                                      and a mode commit moving the stream to path 1 (port 1,
                                      ``RETX_FRACTION`` 0) written 0 to 56 cycles after the report's last
                                      beat, one offset per round. The retransmission leaves on path 0 or
                                      waits, and after a commit back to path 0 it is delivered. A replica
                                      of each path's retransmit share, empty at reset and charged at each
                                      retransmission's or probe's first beat, must hold the frame. Both
                                      outcomes must occur over the sweep
================================ ==== =================================================================

The share replica charges a retransmission when it leaves, after the block
charged it at its grant, so it is lenient by the refill in between. With a
``RETX_FRACTION`` of 0 the share of path 1 never gains a byte, and any
retransmission or probe on that path fails the test.

4.11 Retransmit collisions
--------------------------

These tests make two requests meet at the ports of ``jsn_retx``. A monitor
notes every handshake at those ports (report, check, answer, mode commit,
ACK update, event) with its cycle, and each test fails unless its case was
reached there. The expected outcomes come from the receiver model, the
frame checker and the counters, as in the other retransmission tests. The
tests are listed in the table below.

============================ ==== =================================================================
Test                         Seed Covers
============================ ==== =================================================================
``retx_report_meets_answer`` 74   Two packets of one word lost. The first report marks one, and a
                                  second report marking both follows 0 to 40 cycles later on the
                                  other port, around the check answer of the first. Each packet is
                                  resent exactly once, and some offset puts the second report and
                                  the answer at the scheduler in one cycle
``retx_report_during_walk``  75   q and the 190 packets above it lost, every retransmission of q
                                  lost too, so the run is closed while the ACK point stays at q. A
                                  report with ACK point q + 1 makes the base walk over the run and
                                  a stale report marking q and the run follows 0 to 7 cycles later
                                  on the other port, with an echo older than the run's
                                  retransmissions. Nothing is sent again, and in some round the
                                  stale report is at the scheduler's input before the ACK update
                                  with the walked base
``retx_commit_each_cycle``   76   As ``retx_path_change_offsets``, with the commit written 0 to 64
                                  cycles after the report is queued, in two sweeps. In the first the
                                  report moves the ACK point, and the distance from the report's
                                  handshake to the commit's must cover every cycle up to the ACK
                                  update. In the second an earlier report without loss bits has
                                  moved the ACK point, and the distance must cover every cycle up
                                  to the check. In each sweep the outcome (left on path 0 or
                                  waited) changes once as the commit moves later
``retx_reset_mid_retx``      77   Five packets under a new session, the third lost, and an engine
                                  reset 0 to 80 cycles after the report, so that it falls before the
                                  check, with the check at the buffer manager, before the departure
                                  and with the retransmission on the wire, each at least once. Then
                                  200 packets with 3% loss must settle
============================ ==== =================================================================

4.12 Bursts, window ends and meeting events
-------------------------------------------

These tests drive the block at limits that no traffic test reaches. The
statistics test checks every global and statistics counter against the
model after each burst. The tests are listed in the table below.

========================== ==== ===================================================================
Test                       Seed Covers
========================== ==== ===================================================================
``stats_bursts``           74   Protocol errors back to back (one-beat transfers with a TKEEP hole
                                and three-beat transfers that keep a packet) on every stream but
                                stream 0, then 64-byte packets over the same streams with four-slot
                                drop-oldest rings at rate 0, so every stream drops at once. Then
                                one report marks 256 packets of stream 0 that have left its ring
                                (256 unrecoverable events), and reports with loss above
                                ``LOSS_LIMIT`` on every path, up to 16 back to back, in four rounds
``retx_map_beyond_window`` 75   1,200 packets retained with the window base at 0. A map based at
                                1,000 marks two packets inside the window and four at and beyond
                                its end, and a map based at 1,024 marks 256. Only the two inside
                                are resent
``event_meet_drop``        76   Event queue full of drop events and a flood of drops, one every two
                                cycles or so, while eight unrecoverable events wait in turn. Each of
                                eight reads frees one entry, which the waiting unrecoverable event
                                must take, the drops being lost. Queue contents, overflow bit,
                                ``EVENTS_LOST`` and ``DROPS``
``pacer_wake_bit31``       77   The cycle counter started 2,048 cycles below bit 31, a stream idling
                                between frames 3,000 cycles apart across it, every frame within 260
                                cycles of its ideal time
``pacer_wake_wrap40``      78   The same below the wrap of the pacer's 40-bit time
``parity_rate_zero``       79   Parity frames owed at ``RATE`` 0 (section 6.6 of the interface
                                specification): a group closed at k just before the write, a group
                                closed by the timeout after it, and with the timeout off a group that
                                stays open until a mode commit. No data frame at rate 0, and data
                                again after a non-zero rate
``path_bound_low_rate``    80   Path at half a byte per cycle with a ``DEPTH`` of 1,024 bytes, 5%
                                loss, a report after every four frames and k = 4, r = 1. Data,
                                parity, retransmission and probe frames all charged at their first
                                beat against ``DEPTH`` + ``RATE`` x W
``path_parity_short``      391  Stream 6 with ``SEGMENT`` 11, IPv4 with 802.1Q, k = 2, r = 3 and
                                ``RATE`` 9.36 bytes per cycle on path 2, whose ``RATE`` 0x014FEB01
                                (1.3122 bytes per cycle) and ``DEPTH`` of 972 bytes pace it. Two
                                other streams on paths 3 and 0, one per port, 5% loss on both
                                ports, a report after every frame and a probe after four ticks
                                without a data grant. 120 packets with payloads of 64 to 704
                                bytes make parity frames shorter than their 798-byte maximum. Every
                                frame of path 2 within ``DEPTH`` + ``RATE`` x W
``path_parity_full``       392  The same with every payload 704 bytes, so every parity frame is
                                exactly its maximum
``segment_lowered_reads``  451  Stream 3, IPv6, eight 8,192-byte packets committed at ``SEGMENT``
                                128 to 16 slots of stride 129. After packet 0 has left, the stream
                                is disabled, ``SEGMENT`` is lowered to 1 to 14 units (drawn from
                                the seed) and the stream is enabled. Packet 0 and its first
                                retransmission are lost, and two reports mark it, the second with
                                an echo after the first retransmission. Path 1 has 32 bytes per
                                cycle and a 64 KB bucket and the stream 3 bytes per cycle.
                                Packets 1 to 7 must be read after the change, every data frame
                                must leave with its 8,286 bytes and no frame with ``tuser``, and
                                ``READ_ERROR`` must stay 0
``segment_lowered_path``   452  The same with ``SEGMENT`` lowered to 16 to 64 units and a stream
                                ``RATE`` of 20 bytes per cycle on path 1, whose ``RATE`` of 1 to 4
                                bytes per cycle and ``DEPTH`` of 8,306 to 10,306 bytes (drawn from
                                the seed) pace it. All ten frames of path 1, the eight data frames
                                and both retransmissions, are 8,286 bytes, and every window must
                                stay within ``DEPTH`` + ``RATE`` x W
========================== ==== ===================================================================

``make test-stats-64`` runs the same test as ``stats_bursts_64`` on the
full-size build (seed 81), where 64 streams drop at once and the rate
reports cover all 32 paths, then the pcap check over its files in
``build/top_full/pcap_stats/``. Either failing fails the target.

``make test-path-parity-128`` runs the two path parity tests on the
full-size build with stream 70 on path 2 and the other streams on paths 3
and 4 (``path_parity_short_128``, seed 393, and ``path_parity_full_128``,
seed 394), then the pcap check over their files in
``build/top_full/pcap_path_parity/``. Any of the three failing fails the
target.

``make test-segment-lowered-128`` runs the two tests of a lowered
``SEGMENT`` on the full-size build with stream 70 on path 21
(``segment_lowered_reads_128``, seed 453, and ``segment_lowered_path_128``,
seed 454), then the pcap check over their files in
``build/top_full/pcap_segment_lowered/``. Any of the three failing fails
the target.
The plusarg ``+SEGMENT=<units>`` replaces the drawn ``SEGMENT`` in either
test, and ``+SEGMENT=128`` runs the case with ``SEGMENT`` unchanged.

The cycle counter is 0 in reset and the pacer's wrap count with it, and
neither can be reached from the pins in a simulation. The two pacer tests
therefore call ``preset_cycle`` of the time base and ``preset_wraps`` of the
pacer right after reset, which a build with the macro ``JSN_TB_TIME_HOOK``
adds. The top-level test build defines the macro (``TOP_DEFINES`` in
``dv/top/unit.mk``), and the full-size build and the product build do not.

4.13 Port order and retransmit latency
--------------------------------------

These tests check the order of probes, retransmissions and data frames at
the egress ports, and the retransmit latency with the port free. A checker
reads the frames of both ports. For every probe, every data frame of its
stream that left before it has a lower sequence number and every data frame
that leaves after it has the same number or a higher one, on either port. A
probe leaves at most one late data frame after its ready point, plus one for
each probe of another stream on its port, where its ready point is two
intervals and a tick after the last frame of its stream, plus 90 cycles.
The tests are listed in the table below.

========================== ==== ===================================================================
Test                       Seed Covers
========================== ==== ===================================================================
``probe_data_order``       92   A stream of 256-byte packets at random gaps and a stream of 8 KB
                                packets on port 0, MAC ready on 70% of cycles, 4% loss with
                                reports, ``PROBE_INTERVAL`` 4. Probe order, delivery exactly once,
                                counters
``probe_wait_late_data``   91   Seven streams of 1 KB packets, port 1 ready on 40% of cycles so it
                                runs late, no reports, ``PROBE_INTERVAL`` 6. Probe order and wait
``retx_latency_stride17``  90   1 KB payloads in slots of 17 beats, 50 single reports with the port
                                free, reads answered 26 cycles after their request. Every
                                retransmission within 64 + 26 cycles of its report
``retx_latency_sizes``     93   The same for ``SEGMENT`` 1, 2, 16, 17, 32, 33 and 128, 16 reports
                                each, ring bases 64 bytes into a KB
``dr_page_end_latency``    36   ``SEGMENT`` 16 in 17-beat slots, 20 losses over all 16 positions of
                                a slot in its KB, each within 90 cycles of its report
========================== ==== ===================================================================

4.14 Gaps inside egress frames
------------------------------

These tests check on both egress ports in every cycle that ``tvalid`` stays
high from the first beat of a frame to its ``tlast``, and fail with the
cycle and the frame. The memory model can hold ``rvalid`` low on exactly one
cycle in ten, so the read channel never falls below 90% over a frame, and
answer SLVERR on one random beat of a share of the bursts. Exactly the frames
with a failed read of their slot must be aborted. The tests are listed in the
table below.

=============================== ==== ==============================================================
Test                            Seed Covers
=============================== ==== ==============================================================
``gap_after_abort_1``           41   Four streams, parity on two, no reports, SLVERR on one beat of
                                     15 to 30% of bursts, reads answered after 1 or 26 cycles out
                                     of order, ``rvalid`` low one cycle in ten
``gap_after_abort_2``           43   As above with latencies of 1 to 26 cycles and ``rvalid`` high on
                                     90% of cycles drawn at random
``gap_retx_both_same_1``        2    One 8 KB stream per port, a loss on each port reported in the
                                     same cycle, reads out of order after 26 cycles
``gap_retx_both_same_2``        3    As above after 24 cycles
``gap_retx_both_port0_first``   2    The two reports 1 to 6 cycles apart, port 0 first
``gap_retx_both_port1_first``   3    The two reports 1 to 6 cycles apart, port 1 first
``gap_retx_both_in_order``      1    As ``gap_retx_both_same_1`` with reads returned in order
=============================== ==== ==============================================================

The ``gap_adv`` tests run one stream of 8 KB packets per port at 20 bytes
per cycle, or a lossy stream on port 0 beside a data stream on port 1 at up
to the line rate (the filler). In each of six rounds the MAC sink loses the
first departure of one packet of each lossy stream, or of two adjacent
packets, and the receiver model's reports are launched by hand with no
loss fraction, both in one cycle or 1 to 300 cycles apart in either order.
The memory model returns due bursts newest first, or holds the oldest
outstanding burst back as long as every burst can still reach its first R
handshake within 26 cycles of its AR request (hold). Unless a row says
otherwise, reads are in the hold order with latencies drawn from 1 to 26
cycles, ``rvalid`` is low once in ten cycles at a fixed phase and ARREADY
is high. Latencies count from the AR request to the first R handshake, so
26 cycles at the pins are ``read_latency`` 25 of the model. Every round
prints each port's retransmit latency from the end of the report to the
first beat, marked port free or busy as in ``measure_retx_latency``, and
the test prints the worst and mean against 64 + 25.6 cycles without
failing on them.

Further plusargs aim the tests at the start and claim rules of long
retransmissions in section 6.8 of the interface specification.
``+GAP_SEGMENT`` sets a segment above the longest payload, so that a
retransmission reads beyond its payload and those beats are still
outstanding when it could start. ``+GAP_ROUNDS`` sets up to ten rounds, and
``+GAP_SKEW_MIN=0`` lets the drawn skew be zero. With ``+GAP_CHASE=n`` the
ports take turns reporting first, and the other port's reports are launched
once the first retransmission has issued the read of the beat 0 to ``n``
beats before the last beat of its slot, plus 0 to 16 cycles. The second
retransmission is so reported around the issue of the first one's last
read, where a second lead could start. ``+GAP_LEAD_BUSY`` fails the test
unless some retransmission with more than 2 KB of payload had its lead
back while bursts of other frames were open, as seen by the latency
breakdown of section 4.16. ``+GAP_LATENCY_CHECK`` fails a port-free
latency above 64 + 25.6 cycles, and is accepted only with reads in order
after exactly 26 cycles and ``rvalid`` high whenever a beat is due
(``+GAP_RVALID=full``). The tests are listed in the table below.

=============================== ==== ==============================================================
Test                            Seed Covers
=============================== ==== ==============================================================
``gap_adv_both_same_hold``      401  Both ports retransmit 8 KB, reports in one cycle
``gap_adv_both_same_newest``    402  As above, newest first, latency 26 cycles
``gap_adv_both_skew_hold``      403  Reports 1 to 300 cycles apart
``gap_adv_both_skew_newest``    404  As above, newest first, latency 26 cycles
``gap_adv_filler_hold``         405  Port 0 retransmits, port 1 sends 8 KB data at 30 bytes per
                                     cycle
``gap_adv_filler_newest``       406  As above at 32 bytes per cycle, newest first, latency 26 cycles
``gap_adv_filler_random``       417  As above at 30 bytes per cycle, random order, latency 26 cycles
``gap_adv_filler_arready``      416  Filler, ARREADY low 8 cycles in 37
``gap_adv_back_to_back``        407  Filler, two adjacent losses on port 0 in each round
``gap_adv_back_to_back_both``   408  Two adjacent losses on both ports, reports 1 to 300 cycles
                                     apart, newest first, latency 26 cycles
``gap_adv_mid_sizes_hold``      409  Payloads of 2,049 to 4,200 bytes, reports 1 to 300 cycles apart
``gap_adv_mid_sizes_newest``    410  As above, newest first, latency 26 cycles, ``rvalid`` low at a
                                     phase drawn in each ten cycles
``gap_adv_v6_vlan``             411  IPv6 with 802.1Q, reports 1 to 40 cycles apart
``gap_adv_rvalid_phase``        412  ``rvalid`` low at a phase drawn in each ten cycles
``gap_adv_rvalid_random``       413  ``rvalid`` high on 90% of cycles drawn at random
``gap_adv_latency_mixed``       414  Newest first, reports 1 to 300 cycles apart
``gap_adv_arready_hold``        415  As above, ARREADY low 10 cycles in 37
``gap_adv_idle_hold``           418  Streams at 10 bytes per cycle, reports launched once both ports
                                     are idle, 1 to 300 cycles apart
``gap_adv_idle_newest``         419  Port 0 at 10 bytes per cycle retransmits with the port idle while
                                     port 1 sends 8 KB data at 32 bytes per cycle, newest first,
                                     latency 26 cycles
``gap_adv_segment_newest``      420  Payloads of 2,049 to 4,096 bytes in 8 KB segments, newest first,
                                     latency 26 cycles, ``rvalid`` high on 90% of cycles, reports 0
                                     to 60 cycles apart
``gap_adv_segment_random``      421  As above in a random order, latencies of 1 to 26 cycles, two
                                     adjacent losses per port
``gap_adv_segment_short``       422  Payloads of 1 to 4,096 bytes in 8 KB segments, two adjacent
                                     losses, newest first, 90% ``rvalid``, 8 rounds
``gap_adv_skew60_newest``       423  8 KB, reports 0 to 60 cycles apart, newest first, latency 26
                                     cycles, 90% ``rvalid``, 10 rounds
``gap_adv_skew60_plain``        424  8 KB at 10 bytes per cycle, reports once both ports are idle, 0
                                     to 60 cycles apart, reads in order after 26 cycles, port-free
                                     latency within 64 + 25.6 cycles, 8 rounds
``gap_adv_chase_newest``        425  8 KB, chase up to 48 beats, newest first, latency 26 cycles, 90%
                                     ``rvalid``, 10 rounds
``gap_adv_chase_random``        426  Payloads of 2,049 to 8,192 bytes in 8 KB segments, chase up to
                                     48 beats, random order, 90% ``rvalid``, 10 rounds
``gap_adv_chase_plain``         427  As ``gap_adv_skew60_plain`` with a chase up to 48 beats
``gap_adv_lead_busy_hold``      428  Payloads of 2,049 to 8,192 bytes in 8 KB segments at 28 bytes
                                     per cycle, hold order, 90% ``rvalid``, reports 0 to 60 cycles
                                     apart, a lead back with other bursts open, 8 rounds
``gap_adv_lead_busy_newest``    429  8 KB at 28 bytes per cycle, two adjacent losses, newest first,
                                     latency 26 cycles, 90% ``rvalid``, a lead back with other
                                     bursts open, 8 rounds
=============================== ==== ==============================================================

The ``gap_ovl`` tests aim at two or more retransmissions longer than 2 KB,
one or more on each port, whose reads overlap. Stream 0 on port 0 and
stream 1 on port 1 send at 16 bytes per cycle. In each of six rounds,
unless a row says otherwise, each of them loses the first departure of one
packet, or of the two or three adjacent packets a row gives. The memory is
set as for the ``gap_adv`` tests, with ``rvalid`` high on 90% of cycles
drawn at random unless a row says otherwise. With ``+GAP_BUSY_PORT`` a
third stream sends 8 KB data on that port at 12 bytes per cycle, and the
first report of each round is launched 0 to 100 cycles after one of its
data frames started, so that the retransmission of the busy port waits
behind it while the other port's is read. With ``+GAP_OTHER_FREE`` the
reports also wait until the other port has no frame on the wire, and the
test fails unless some retransmission found that port free. ``+GAP_LEAD``
picks the port that reports first. The chase is that of the ``gap_adv``
tests with up to 32 cycles after the read, or 48 where a row says so, so
the second retransmission waits while the first one's last bursts return,
and ``+GAP_LEAD_BUSY`` is their lead check. A test fails unless the reads
of the two ports' retransmissions overlapped in some round, and with a busy
port unless some retransmission of that port found it busy at the end of
its report. Each round prints the reads and the frame of every
retransmission, and the tests end with the exactly-once, counter,
``NEXT_SEQ`` and pcap checks. The tests are listed in the table below.

=============================== ==== ==============================================================
Test                            Seed Covers
=============================== ==== ==============================================================
``gap_ovl_busy_same_hold``      441  8 KB, port 1 busy and port 0 free, reports in one cycle, hold
                                     order, 8 rounds
``gap_ovl_busy_newest``         442  Port 0 busy, newest first, latency 26 cycles, reports 0 to 300
                                     cycles apart, 8 rounds
``gap_ovl_busy_lead_random``    443  Port 1 busy and reporting first, 0 to 120 cycles ahead of the
                                     free port 0, random order, two losses per port, 8 rounds
``gap_ovl_busy_free_first``     444  Port 0 busy, port 1 reporting first, 0 to 300 cycles ahead,
                                     payloads of 2,049 to 8,192 bytes in 8 KB segments, 8 rounds
``gap_ovl_busy_arready``        451  Port 0 busy and port 1 free, ARREADY low 8 cycles in 37,
                                     reports 0 to 60 cycles apart, two losses per port, 8
                                     rounds
``gap_ovl_chase_hold``          445  8 KB, chase up to 96 beats, two losses per port, lead check,
                                     10 rounds
``gap_ovl_chase_last``          452  8 KB, chase up to 16 beats and 48 cycles, two losses per port,
                                     lead check, 10 rounds
``gap_ovl_chase_newest``        446  Payloads of 2,049 to 8,192 bytes in 8 KB segments, chase up to
                                     64 beats, newest first, latency 26 cycles, 10 rounds
``gap_ovl_skew300_random``      447  Payloads of 2,049 to 8,192 bytes, three losses per port,
                                     reports 0 to 300 cycles apart, random order, lead check, 8
                                     rounds
``gap_ovl_skew300_newest``      448  8 KB, two losses per port, reports 0 to 300 cycles apart,
                                     newest first, latency 26 cycles, ``rvalid`` low at a phase
                                     drawn in each ten cycles, 8 rounds
``gap_ovl_v6_vlan_busy``        449  IPv6 with 802.1Q, port 1 busy and port 0 free, payloads of
                                     2,049 to 8,192 bytes in 8 KB segments, newest first, latency
                                     26 cycles, reports 0 to 120 cycles apart, 10 rounds
``gap_ovl_v6_vlan_chase``       450  IPv6 with 802.1Q, 8 KB, chase up to 96 beats, random order,
                                     two losses per port
=============================== ==== ==============================================================

4.15 Sampling at the ingest port and APB around an engine reset
---------------------------------------------------------------

The model samples a stream's enable and segment size at the handshake of a
beat at the ingest port. A register write takes effect in the model in the
cycle in which ``pready`` completes it (section 3.1 of the interface
specification). The reset checks of ``tb_top`` require ``pready`` high in
every cycle of an engine reset and ``pslverr`` high in every access phase
there. The tests are listed in the table below. Each also runs on the
full-size build under its name with ``_full``.

========================== ==== ===================================================================
Test                       Seed Covers
========================== ==== ===================================================================
``ingest_segment_skid``    311  ``SEGMENT`` 1 changed to 3 while beats wait in the ingest buffer
                                with the memory stalled. Packet sizes by the handshake of their
                                first beat, the ring contents and the frames
``ingest_enable_skid``     312  A disabling ``CTRL`` write while the first beat of a transfer waits
                                in the ingest buffer. The transfer is kept whole and
                                ``INGEST_DISABLED`` does not count it
``ingest_enable_boundary`` 313  First beats taken in the cycle before and in the ``pready`` cycle
                                of a disabling ``CTRL`` write, each waiting in the ingest buffer
``apb_reset_refused``      314  A write and reads with both phases in an engine reset. ``pslverr``,
                                no wait state, and ``TICK_DIV`` at its reset value after the reset
``apb_reset_exit_cycle``   315  Ports idle, the engine leaving reset on the third edge, an access
                                phase in that first cycle carried out with the wait states of
                                section 8.1
========================== ==== ===================================================================

4.16 Retransmit latency of short packets and of resends on both ports
---------------------------------------------------------------------

These tests measure every retransmission from the last beat of the
earliest report that marks its packet to its first beat at the egress
port, print each latency with the packet's sequence number, payload length
and segment, and print the worst and the median. The reports are built by
hand with ACK point and base at the first marked number and the departure
time of the newest frame of the path as echo, and the MAC sink loses the
first departure of every marked packet. Every path has a bucket of 64 KB
(256 KB with data on the ports) at 32 bytes per cycle with all of it as
retransmit share, and
``PROBE_INTERVAL`` is 0. The gap monitor of section 4.14 and the MAC sink
check every frame of both ports for ``tvalid`` low inside a frame. Each
test ends with the exactly-once, counter, ``NEXT_SEQ`` and pcap checks.

Reads answer 26 cycles after their AR handshake. In the tests without a
suffix they return in order with ``rvalid`` on every cycle, and a
retransmission whose port carries no other frame from the end of its
report to its first beat fails the test beyond 64 + 26 cycles (interface
section 7.7). Each test prints the worst, the median and the count of
these and, apart, of the retransmissions whose port was busy, which are
held to no bound. A run that measures no retransmission with its port
free fails. In the ``_read90`` tests ``+GAP_ORDER`` returns due bursts
newest first or in a random order and ``+GAP_RVALID=random`` holds
``rvalid`` high on 90% of the cycles. A burst then also waits behind other bursts and for the missing
valid cycles, so there is no single read latency to add to the 64 cycles
of interface section 7.7. These tests fail on a gap and print the latency
without a bound. The tests are listed in the table below.

===================================== ==== ==========================================================
Test                                  Seed Covers
===================================== ==== ==========================================================
``retx_latency_short_packets``        94   Streams with ``SEGMENT`` 1, 128 and two drawn from 2 to
                                           127 on paths 0 to 3 of port 0, strides of ``SEGMENT`` + 1
                                           to + 4 and 64 slots, 12 payloads each of 1 byte up to the
                                           segment. Once the port is idle, one report at a time,
                                           300 to 700 cycles apart and after the previous
                                           retransmission has ended. Each within 64 + 26 cycles
``retx_latency_short_packets_read90`` 95   As above, newest first
``retx_latency_both_idle``            96   8 KB payloads, stream 0 on port 0 and stream 1 on port
                                           1, rings of 128 slots of 129 beats, 20 packets each.
                                           Once both ports are idle, 20 rounds of one report per
                                           report port, both ending in the same cycle, 300 to 700
                                           cycles apart and after both retransmissions have ended.
                                           Each within 64 + 26 cycles
``retx_latency_both_idle_read90``     97   As above, newest first
``retx_latency_both_loaded``          98   As ``retx_latency_both_idle`` with both streams sending
                                           at 19 bytes per cycle throughout and two adjacent losses
                                           per port in each of 12 rounds, 48 retransmissions. Each
                                           one with its port free within 64 + 26 cycles, the
                                           others printed apart
``retx_latency_both_loaded_read90``   99   As above, random order
``retx_latency_both_skew``            100  As ``retx_latency_both_idle`` with the report of a port
                                           drawn in each round ending 74 to 124 cycles after the
                                           other. Each within 64 + 26 cycles
``retx_latency_both_large_segment``   101  As ``retx_latency_both_idle`` with ``SEGMENT`` drawn from
                                           33 to 128 per stream, strides of ``SEGMENT`` + 1 to + 4,
                                           64 slots and payloads of 1 byte to 2 KB. Each within
                                           64 + 26 cycles
===================================== ==== ==========================================================

The tests with reports on both ports print the latency of both ports in
every round. ``retx_latency_both_idle`` and
``retx_latency_both_large_segment`` also print the range of the
retransmission that leaves first and of the one that leaves second over
the rounds, and ``retx_latency_both_skew`` that of the earlier and of the
later report.

``make test-retx-latency-full`` runs the eight tests on the full-size build
with the seeds and plusargs of the test list, then the pcap check over their
files in ``build/top_full/pcap_latency/``. Any failure fails the target.

With ``+LATMON`` any top-level test prints, when it ends, one ``LATMON``
line for every retransmission on either egress port and a last line with
the worst. The read trace (``dv/top/jsn_tb_read_trace.sv``) logs every AR
handshake and the address of every R beat at the pins, following each
burst by its ID. The slot comes from the model's ring, and the marking
report from the reports the testbench sent. The plusarg is off by default
and changes no check. The fields of a line are listed in the table below,
each counted in cycles from the last beat of the report.

================================== ===================================================================
Field                              Meaning
================================== ===================================================================
Report end                         Last beat at the report port of the earliest report that marked
                                   the packet and ended after any earlier retransmission of it
First AR                           First AR handshake at an address in the packet's slot
Lead back                          Return of the last of the descriptor and the first 32 payload
                                   beats (all beats of a shorter packet) on R, from bursts issued
                                   after the report
Slot back                          Last beat of every burst into the slot issued up to the end of
                                   the frame, with the count of bursts and beats
Port                               Free, or busy with a frame at the report's end or idle with
                                   frames started later, and the cycle the last of them ended
First beat                         First egress beat of the retransmission
Other beats                        Beats of other bursts on R from the first AR to the lead's return
Other bursts open                  Bursts of other frames issued and not yet back when the lead
                                   was back, and the return of the last of them
Earlier retransmission             Return of the last read of a retransmission with more than 2 KB
                                   of payload that started before this one, on either port, and was
                                   still reading at the report's end
================================== ===================================================================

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
  may or may not be written, and a packet discarded behind it may be written
  in part or not at all.
* A packet is allocated at its first beat. Writes of one stream's packets
  follow their allocation, so a packet written into a failed slot follows
  every write of the packet that failed there.
* A stopped stream keeps ``STATUS`` bit 0 and ``CTRL`` bit 0 as written.
  The watch on a failed slot lasts through the stop.
* The COUNT registers end at index 25. Address 0x168 is unmapped.
* A ``NEXT_SEQ`` write is refused while the stream is enabled or while any
  slot has been allocated since reset (head differs from tail).
* ``SWQ_POP0`` and ``SWQ_POP1`` read without an error, and their read value
  is not checked. ``SWQ_STATUS`` gives a frame's exact length, and the
  window reads zero beyond it.
* A probe shows that the numbers before its own exist, so a receiver marks
  its own number missing only once a frame with it has arrived.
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
* Path register offsets from 0x30 are unmapped.
* A write error or a drop event sets at least one bit of INT_STATUS. Reading
  every event and writing ones to INT_STATUS clears it and ``irq``.
* The stray read count is per beat and the stray write count per response.
* Without receiver reports the release point of every frame is the stream's
  initial sequence number.
* The path sequence number counts aborted frames too.
* While ``por_n`` is low, ``pready`` is not checked, because section 2.2
  gives it both as a ready output held low and as high during an engine
  reset.
* The engine may leave reset one edge after the edge that ends the guard's
  work, and a port that accepts a transfer in the cycle after that passes.
* The tests assert an engine reset only after a beat of the ingest transfer
  has been taken, so a first beat that waits through the reset (section 2.2)
  is not covered. The protocol checkers and the port guard model take such
  a beat as no transfer in progress, and the reset check in ``tb_top`` also
  allows the guard to take it.
* The egress underrun check runs through an engine reset. An open frame must
  stay valid until the guard's beat ends it (section 6.8).
* A pending request or beat taken at the first edge that sees ``rst_n`` low
  counts as held, and a B response or R beat taken at that edge is drained.
* A held egress beat with ``tlast`` completes its frame, and no guard beat
  follows, whether or not it has ``tuser``.
* Outside a parity group (k of 0) the group, index, k, r and sent fields and
  flag bit 1 of a data frame are zero.
* A restarted schedule begins between its packet's commit and one gap after
  it. The commit is taken as the write response to the descriptor burst.
* A group number is one count per stream, shared by both path slots. A mode
  with k or r of 0 forms no group.
* A parity frame uses the template, IP version and tag of the mode its group
  opened in. The tests change only the parity mode while a group is open.
* The flags byte of a metadata block is the member's flag bits as sent,
  which for a first-departure member is 0 or bit 1.
* A parity frame carries the window base at its grant, which may be beyond
  the first member's sequence number. It must lie between the release point
  of the stream's previous parity frame and ``NEXT_SEQ``.
* A refused commit has no effect at all, on the enable bit and session of
  the same CTRL write included.
* A binding ends once the context's last parity frame has left. The tests
  commit into a freed context only after the model has seen that frame.
* The mean rate of a stream is the slope of bytes against time over its
  departures, not the bytes divided by the time between the first and last
  departure.

6 Not covered yet
=================

The following are not covered by the top-level tests.

* Retention by age, and report FIFO overflow (the report scheduler keeps
  reports 16 cycles apart).
* Two-path streams. Reports on a second path name a path that is not the
  stream's path A, and the stream's frames stay on path A. The test plan for
  them, once built, is a split that follows changing path rates: after one
  path's rate is halved, the bytes per path over each following window of
  64 frames must follow the new rate ratio within one maximum frame, however
  long the stream ran at the old ratio.
* The upper bound of the group timeout (one tick plus ``2 x streams``
  cycles). The parity frames wait for the stream's pacing slot, so the close
  itself is not seen. Only the lower bound is checked.
* Group timeout against a data grant in the same cycle, and a commit racing
  a grant, other than as traffic produces them. The model takes either
  outcome that the frames show.
* The group number's wrap from 65,535 to 1, which takes 65,535 groups.
* The two-path split of data frames between the paths. ``parity_two_path_groups``
  checks the groups, not the accumulator.
* Rate changes in mid-traffic. Path rates pace a stream only in
  ``retx_path_change``, and every other path is set well above its streams.
* Pacing offsets in the functional tests. Only the measurements check them.
* Template reads, and the widths of PACER_LEAD and GROUP_TIMEOUT, which the
  specification does not give.
* A statistics high word other than zero, because no count reaches 2^32 in
  simulation.
* The functional tests in the full-size configuration, which runs the
  measurements, the ``_full`` tests of section 4.15 and the latency tests of
  section 4.16 only.
* Seeds other than those of the test list.
* The moment at which the block sets the head back after a write error. A
  transfer to a stream that stops, started within a few cycles of the
  failed response, may be counted either way, so the stop test sends one
  packet at a time to the failing stream.
* The software queue's 128-frame limit apart from its byte limit, because a
  frame takes at least 32 bytes and 128 of them fill 4,096 bytes.
* In an engine reset, ``bready`` and ``rready`` falling once everything owed
  has returned. An AW, AR or W valid that is never accepted is seen by the
  protocol checkers only while it stays valid, and a W burst still open at
  the end of a test is not reported.
* The port guard counters after a second ``rst_n`` pulse that comes before
  the engine has left reset, and a read of a guard counter while the engine
  is in reset.
* The edge at which ``rst_n`` is first seen low. The testbench's check of
  the port pins in reset starts at the next edge, and the port guard's own
  assertion ``a_reset_pins`` covers that edge.
* A power-on reset while a report frame is in progress. The report source
  cannot abandon a frame, so ``regs_reset_first_cycle`` asserts ``por_n``
  with both report ports idle.

7 Coverage
==========

With ``COVERAGE=1`` every testbench of ``make test`` is built with
Verilator's line and user coverage (``--coverage-line --coverage-user``), and
every run writes its own data file to ``build/coverage/runs/``. The tests
then run once for both targets. Line points are placed in the RTL only. The
control file ``dv/coverage.vlt`` turns line coverage off in every file under
``dv/``, so the testbenches, the transaction-level model and the property
modules carry none, while the cover properties of section 7.2, which are
user coverage, stay. The same file waives one ``UNOPTFLAT`` warning on
``lead_allowed`` in ``jsn_dram_rd``. With line points in its port loop,
Verilator keeps the vector whole and reports a loop between the ports' bits
that does not exist, and the build without coverage reports none. Every
testbench binary depends on ``build/coverage.flag``, which holds the last
value of ``COVERAGE``, so a change of the flag rebuilds the testbenches.
``make coverage`` merges the files with ``verilator_coverage``, writes the
annotated sources to ``build/coverage/annotated/`` and an info file to
``build/coverage/coverage.info``, and reads the merged file with
``dv/coverage.py``, which prints a table per unit, the hits of every cover
point and the verdicts. It lists every line and arm that no test reached in
``build/coverage/unhit.txt``. Run alone, ``make coverage`` runs ``make
test`` first, and within ``make ci`` it reads the files of the test run
before it. The mutant copies of ``make ci`` are built with coverage too,
and their data files stay in the copies and are never merged. Toggle coverage is not
collected. The Python checks of the tests look for their packages in
``$(BUILD)/venv``, so a separate build folder such as ``build_cov`` needs
its own ``make setup BUILD=build_cov`` or a link to an existing venv.

The top-level build with coverage was timed with ``/usr/bin/time -v make
build_cov/top/obj/Vtb_top COVERAGE=1 BUILD=build_cov NPROC=2`` on the
shared 8-core machine, whose load average stood between 12 and 17 during
the compile. Its figures are given in the table below. The C++ is split with
``--output-split 20000`` and ``--output-groups 64``, and each of the 203
files was compiled on its own. Coverage inserts are counted as the lines of
the C++ that name ``__vlCoverInsert``.

=================================== ================================
Top-level coverage build            Value
=================================== ================================
Verilator front end                 92 s wall, 105 s CPU, 1.44 GB
C++ compile (``-O0``, 2 jobs)       924 s wall
Whole build                         1,025 s wall, 1,125 s CPU
Peak memory of one process          2.4 GB
Generated C++                       203 files, 2,668,972 lines, 186 MB
Coverage inserts                    11,730
=================================== ================================

7.1 Line and branch figures
---------------------------

Verilator 5.052 places a line point on every block of statements and on
every arm of an if or case statement, and a branch point on both arms of an
if without an else and of the conditional operator. The figures of ``make
coverage`` are defined from these points, over the files under ``rtl/``,
merged over instances and over all testbenches:

* A line is a source line that lies in a line or branch point. It is hit
  when any point on it was hit.
* A branch is a decision arm, that is every branch point and every line
  point that is an arm of an if, else or case. It is hit when it was hit in
  any instance.

Code that no build of any testbench elaborates has no points and is not
counted. The target fails when the total line or branch figure is below
90% (``COVERAGE_MINIMUM``), when a cover point of section 7.2 has no hit or
when no cover point is found. Units are named by file, as in the table
below.

============ ==================================================================
Unit         Files
============ ==================================================================
common       ``rtl/common/*``
bufmgr       ``jsn_bufmgr*``
dram_rd      ``jsn_dram_rd*``
framer       ``jsn_framer*``, ``jsn_template_ram``
ingest       ``jsn_ingest*``
pacer        ``jsn_pacer*``
parity       ``jsn_parity*``, ``jsn_gf_mul``
pathrate     ``jsn_pathrate*``
port_guard   ``jsn_port_guard``
regs         ``jsn_regs*``, ``jsn_timebase``
report_rx    ``jsn_report_*``
retx         ``jsn_retx*``
stats        ``jsn_stats*``
top          ``jsn_top``, ``jsn_count_merge``, ``jsn_pkg``
============ ==================================================================

The whole test list, unit targets and top level, was run by ``.ci/run``
from a clean clone on commit fbea145 (``make ci``, 8 cores), and read by
``make coverage`` with the exclusions of section 7.3. The test run reported
450 passed and the four known failures, whose data files are merged as
well. The figures are given in the table below. The unhit lines of section
7.3 were listed from an earlier run on the RTL before the read engine's lead
rule and the ACK point's guard, so their line numbers in those two units may
have moved.

============ =============== ======= =============== =======
Unit         Lines           %       Branches        %
============ =============== ======= =============== =======
bufmgr       956 / 957       99.9    415 / 419       99.0
common       121 / 121       100.0   97 / 97         100.0
dram_rd      469 / 469       100.0   195 / 195       100.0
framer       550 / 558       98.6    261 / 270       96.7
ingest       317 / 317       100.0   186 / 186       100.0
pacer        856 / 857       99.9    356 / 360       98.9
parity       162 / 162       100.0   80 / 81         98.8
pathrate     377 / 377       100.0   144 / 150       96.0
port_guard   129 / 129       100.0   66 / 66         100.0
regs         556 / 571       97.4    230 / 245       93.9
report_rx    269 / 269       100.0   135 / 141       95.7
retx         794 / 794       100.0   400 / 400       100.0
stats        247 / 247       100.0   138 / 138       100.0
top          28 / 28         100.0   4 / 4           100.0
total        5831 / 5856     99.6    2707 / 2752     98.4
============ =============== ======= =============== =======

7.2 Cover points
----------------

The test plan's cases are cover properties of ``jsn_tb_cover``
(``dv/top/jsn_tb_cover.sv``), which is bound into ``jsn_top`` in the
top-level testbench and reaches the units' signals by their instance names.
Nothing is counted in the first microsecond of a run, which holds the first
reset and in which the module's own flops still hold random values. The
cover points and their hits in the run of section 7.1 are listed in the
table below, where a row of several points gives the fewest and the most
hits among them. Every point was hit.

========================================== ==================================================== ========
Cover point                                Case                                                 Hits
========================================== ==================================================== ========
``cover_loss_map_across_wrap``             Report taken whose loss map runs across the 32-bit   4
                                           sequence wrap and marks a loss
``cover_loss_of_retransmission_in_flight`` Loss bit applied to a packet whose retransmission    973,417
                                           is in flight and not yet re-armed
``cover_report_of_overwritten_packet``     Retransmission request answered ``GrantLeftRing``    418
``cover_group_closed_short_by_timeout``    Timeout close of an open parity group                34
``cover_rate_change_mid_packet``           Stream or path ``RATE`` write while an egress frame  8
                                           is open
``cover_overflow_drop_oldest``             Allocation that drops the oldest unsent packet       1,868
``cover_overflow_backpressure``            Allocation held on a full ring of unsent packets     299
                                           under the backpressure policy
``cover_commit_<field>``                   Taken mode commit that changes the field from the    5-410
                                           stream's active mode, one point for each of
                                           ``ip_version``, ``vlan``, ``two_path``,
                                           ``overflow``, ``template``, ``path_a``,
                                           ``path_b``, ``k``, ``r``, ``context_a`` and
                                           ``context_b``
``cover_interrupt_<cause>``                Cause set in ``INT_STATUS``, one point for each of   3-60
                                           the nine causes
``cover_engine_reset_mid_traffic``         ``rst_n`` asserted alone within 31 cycles of a       45
                                           valid on any port
``cover_power_on_reset_mid_traffic``       ``por_n`` asserted within 31 cycles of a valid on    1
                                           any port
========================================== ==================================================== ========

7.3 Exclusions
--------------

``dv/coverage.py`` drops the points whose line lies in a range of
``dv/coverage_exclusions.tsv``, and fails if a range is not also listed
here. The ranges are listed in the table below. Each holds code that no
simulation can reach: a constant function that is called only in a
parameter or generate condition and is evaluated at elaboration, the
default arm of a case that lists every value of a 2-bit state, or the
padding of an arbitration tree to a power of two, whose condition is
constant because both configurations have power-of-two stream and path
counts. Verilator still places points in them.

=============================== ======= ===============================================
File                            Lines   Code
=============================== ======= ===============================================
``rtl/common/jsn_ram_sp.sv``    38-80   ``shape``, ``tiled_area`` and ``best_shape``,
                                        the choice of macro
``rtl/common/jsn_ram_1r1w.sv``  42-75   ``shape``, ``tiled_area`` and ``best_shape``,
                                        the choice of macro
``rtl/common/jsn_csum_tree.sv`` 27-41   ``level_count``, ``level_stage`` and
                                        ``register_after``
``rtl/core/jsn_pacer_rr.sv``    22-30   ``position_masks``
``rtl/core/jsn_report_rx.sv``   138-142 ``slot_byte``
``rtl/core/jsn_framer_hdr.sv``  94      Default arm of the header state
``rtl/core/jsn_pacer_recip.sv`` 139     Default arm of the divider state
``rtl/core/jsn_retx.sv``        466     Default arm of the arbiter state
``rtl/core/jsn_bufmgr_arb.sv``  133     Stream tree padding
``rtl/core/jsn_pacer_port.sv``  117     Path group padding
``rtl/core/jsn_pacer_port.sv``  161     Group tree padding
=============================== ======= ===============================================

Verilator 5.052 never counts an arm of a function that ends in a
``return``. The function's entry and the arm that falls through are
counted, and their difference shows that the arm was taken. The arms of
``header_bytes`` (``jsn_framer_hdr``), ``headers_length``
(``jsn_framer_parity``), ``stream_field_mask`` and ``stream_reset_value``
(``jsn_regs``), ``target_of`` (``jsn_parity``), ``whole_bytes``
(``jsn_pathrate``), ``clamp`` (``jsn_pathrate_law``) and ``ip_mask`` and
``byte_slot`` (``jsn_report_rx``) therefore stay unhit, although the tests
take them. For example, the negative clamp of ``whole_bytes`` was taken
8,093 times. They are reached code, so they are not excluded, and they
make up 22 of the 25 unhit lines and 30 of the 44 unhit branches.

No test of the run of section 7.1 reaches the following lines and arms.
None of them has been shown unreachable, so they stay as holes for tests:

* ``jsn_bufmgr_cfg``, lines 113 and 114. An update pushed into the second
  place of the queue.
* ``jsn_bufmgr_group``, line 265. The wrap of the group number from
  65,535 to 1 (section 6).
* ``jsn_bufmgr_ops``, line 171. A drop-oldest allocation held because the
  oldest packet is in flight, and line 212, a write error over more packets
  in writing than the event count holds.
* ``jsn_dram_rd``, line 418. The saturation of the read backlog sum.
* ``jsn_framer_align``, line 275. A beat loaded while the count of
  remaining beats is already zero.
* ``jsn_pacer_count``, line 56. A dropped note on an empty response of the
  same stream.
* ``jsn_pacer_place``, line 93. The saturation of the free-run count, and
  lines 144 and 145, a search that reaches its last chunk without a place.
* ``jsn_pacer_state``, line 72. The age step of a stream that is not yet
  stale.
* ``jsn_regs_path``, line 93. A write to an offset of a path block that
  holds no writable register.
* ``jsn_report_rx``, line 225. A report frame longer than its beat index
  can count.
* ``jsn_report_rx_swq``, lines 85 and 89. A software queue frame longer
  than its beat count can hold.

7.4 Run time of make ci
-----------------------

``make ci`` runs its targets in two lanes side by side. The first runs
``test`` and ``coverage``, and the second runs ``lint``, ``elab``,
``formal`` and ``mutants`` on ``CI_SIDE_JOBS`` parallel jobs (half the
cores, rounded up). ``CI_COVERAGE=0`` leaves out ``coverage`` and builds the
testbenches without it. The top-level build and test list take longest, so
the other targets fit beside them. Every target writes its own log to
``build/ci/``, runs even after an earlier one failed, and the run fails if
any failed. Once both lanes have ended, the logs are printed in target
order, followed by the wall time of every target and of the whole run.

The parallelism follows ``nproc``: ``TEST_JOBS`` unit targets run side by
side, the top-level test list runs ``TOP_JOBS`` tests at once, the
top-level testbench is compiled with ``-j`` ``NPROC``, ``MUTANT_JOBS``
mutant rows run side by side, each on its own copy of the tree, and
``FORMAL_JOBS`` proof tasks run at once. Every testbench is a file target
of make, built once per configuration, and runs all its seeds and tests
from that build. With coverage every testbench is built with it and
``coverage`` merges the data files of the test run before it, so it builds
and runs nothing. Each mutant row builds only the testbench of its own case
(``doc/mutants.rst``), with coverage like the tests.

The verilated C++ is compiled through ccache (``OBJCACHE``) with its cache
in ``build/ccache``, and ``.ci/run`` installs the Debian package. Within one
run the cache serves the Verilator run-time files, which every testbench
compiles, and the mutant copies, whose C++ differs from that of the tests
in the files of the mutated line only. ``make ci`` prints the cache
statistics after the wall times. Nothing is kept between runs of
``.ci/run`` from a clean clone.

The top-level testbench stays at ``-O0``. Built with ``OPT_FAST=-O1`` it
ran ``probe_data_order`` in 26 s of CPU time instead of 204 s, but its
build took 9,309 s of CPU time instead of 2,660 s, more than the whole
test list saves.

``make ci`` must end within two hours on a machine with two cores. No run
on two cores has been made. The CPU time (user and system) of each target
is given in the table below, built with coverage and measured one target at
a time with ``-j2`` or ``NPROC=2`` on the shared 8-core machine at a load average of 3 to 20, or
read from the logs of the ``.ci/run`` on commit 732d146 where the source
says so. Their sum, divided by two on the assumption that the two lanes
keep both cores busy, is the estimate for two cores. The ``.ci/run`` on
commit 732d146, before the compiler cache, used 368 minutes of CPU time,
and the ``.ci/run`` on commit 9e0a210, with the cache and 139 top-level
tests, used 300 minutes (README), about 150 minutes on two cores. Both
estimates miss the two-hour limit.

================================================== ============ =====================
Target and command                                 CPU time (s) Source
================================================== ============ =====================
Top-level build, ``make build/top/obj/Vtb_top``    2,660        measured, no cache
Top-level test list, 129 tests                     5,420        Verilator's CPU line
                                                                of each test, 732d146
Unit targets, ``make test-<unit>``, all 14         4,687        measured, cold cache
``make mutants COVERAGE=1 MUTANT_JOBS=2``, 29 rows 3,066        measured after the
                                                                unit targets
``make formal``, 12 tasks                          1,168        SBY process times,
                                                                732d146
``make elab``                                      337          wall time, 732d146
``make lint``                                      87           wall time, 732d146
``make coverage``                                  11           wall time, 732d146
Total                                              17,436       291 minutes
Two cores                                          8,718        145 minutes
================================================== ============ =====================

The mutant rows killed 29 of 29 in that run, and the compiler cache found
430 of their 486 C++ files (88%). Before the cache the rows took about
7,400 s, the run's CPU time less the other targets. The longest top-level
tests at ``-O0`` are ``retx_report_during_walk`` (349 s),
``path_parity_full`` (187 s), ``probe_data_order`` (185 s),
``retx_commit_each_cycle`` (172 s) and ``retx_latency_both_loaded``
(167 s).

8 Formal proofs
===============

``make formal`` runs the SymbiYosys proofs in ``dv/formal/*.sby``, up to
``FORMAL_JOBS`` tasks at a time (``nproc`` by default), and prints one
``PASS`` or ``FAIL`` line per task with its engine, its depth and its time.
Each task is given ``FORMAL_LIMIT`` seconds (1,800, because the read
engine's bounded check ran past 900 s on a loaded machine). An error, a
time-out, an undecided proof and a proof held out all fail the target. A proof is held
out by a ``# held out:`` line in its sby file, which gives the reason, and
``FORMAL_RUN_HELD=1`` runs it anyway.

Every proof binds a property module (``dv/formal/jsn_formal_<name>.sv``) into
one RTL module, reads the RTL with ``read_slang`` and drives the module from
an environment (``jsn_formal_<name>_top.sv``). The environment's assumptions
are the rules that the neighbouring units guarantee, and the free values of
the proof come from ``jsn_formal_free``, which the bound module reaches by the
name ``u_free``, because ``read_slang`` drops the ``anyconst`` and ``anyseq``
attributes. The RTL's own concurrent assertions are compiled out, since
``read_slang`` defines ``SYNTHESIS``. The property modules follow one item
chosen by the solver (a report, a read tag, an event) with ghost state, so
that ordering and exactly-once can be written as one-expression assertions.
Every proof has a cover task beside it, which must reach each of its cover
statements, so that assumptions which exclude the tracked cases fail the
target.

The same property modules are bound into the unit testbenches, where the
properties are written as concurrent assertions with implications. Whenever
no item is followed, the next one is picked by a local LFSR (the read
table takes the next tag handed out), so the testbenches' own random
sequences are unchanged. They are compiled into ``make test-report_rx``,
``make test-regs``, ``make test-bufmgr``, ``make test-dram_rd`` and ``make
test-retx``. Every
immediate assertion of a proof has a concurrent assertion of the same
property beside it. In ``make test-dram_rd`` a failure of the ordering
property prints a ``FAIL formal_dram_rd_order`` line and the run goes on,
and the unit target judges that line by the known-failure list.

8.1 Formal configuration
------------------------

The proofs use ``JsnCfgFormal`` of ``jsn_formal_env.sv``, and the
``dram_rd`` proof uses ``JsnCfgFormalRead``, which differs from it in
three fields. The fields that differ from ``JsnCfgSmall`` are listed in the
table below. The product's
configurations are not changed, and the RAM wrappers use their flop model,
because ``JSN_SRAM_MACROS`` is not defined.

===================== ======= =========== ===================
Field                 Formal  Formal read ``JsnCfgSmall``
===================== ======= =========== ===================
``num_streams``       4       4           8
``num_read_ids``      4       2           16
``egress_buf_beats``  16      8           128
``retx_area_beats``   16      8           64
``num_reads_tracked`` 4       4           8
``event_depth``       4       4           64
``report_fifo_depth`` 4       4           16
===================== ======= =========== ===================

The report FIFO proof also gives ``jsn_report_fifo`` a 4-bit report type in
place of ``report_t``. The FIFO passes reports through without reading them,
so the width does not change its control. The read table proof uses the
product's eight entries. In the ``dram_rd`` proof the payload RAM is
``jsn_formal_ram_1r1w`` in place of ``jsn_ram_1r1w``. It has the read timing
of the flop model and stores only bits 33:0 of each half of a beat, which
carry the word address in the proof's memory model and are the only bits
the property compares. The RAM's read data reaches nothing but the data of
the output beats, so the other bits do not change the engine's control.

8.2 Proofs
----------

The proofs are listed in the table below. An unbounded proof holds in every
reachable state. A bounded proof holds for every input sequence up to its
depth in cycles from reset.

================ =========================== ========================================== ========= ============
Proof            Module                      Property                                   Engine    Depth
================ =========================== ========================================== ========= ============
``report_fifo``  ``jsn_report_fifo``         A report that arrives is taken into the    abc pdr   Unbounded
                                             FIFO within one cycle with its data, or
                                             dropped and counted. A report in the FIFO
                                             stays within its level and leaves at the
                                             pop that its position gives, with its data
``inflight``     ``jsn_bufmgr_inflight``     A registered read is found by every        abc pdr   Unbounded
                                             search of its stream and slot until its
                                             read done, its tag is not handed out
                                             again before then, and a hit names the
                                             read of that slot
``arb``          ``jsn_bufmgr_arb``          A mode commit, status read or ``NEXT_SEQ`` abc pdr   Unbounded
                                             write is issued within 32 cycles, and an
                                             ACK point within 40, of its request
``events``       ``jsn_regs_events``         An unrecoverable event taken at its        abc pdr   Unbounded
                                             handshake (the close of its packet), or
                                             a drop event queued, stays within the
                                             level and is read by exactly the
                                             ``EVENT_HI`` read that its position gives,
                                             with its content. A drop event not
                                             queued adds one to ``EVENTS_LOST``
``regs``         ``jsn_regs``                An access has at most 53 wait states,       abc bmc3  60 cycles
                                             and a ``CTRL`` write with the commit bit
                                             has at most 21 beyond the buffer
                                             manager's wait
``dram_rd``      ``jsn_dram_rd``             Payload word ``i`` of a frame is presented  abc bmc3  12 cycles
                                             as beats ``2i`` and ``2i + 1`` of that
                                             frame, after it returned and with its
                                             data, whatever order the bursts returned
                                             in
================ =========================== ========================================== ========= ============

The ``regs`` proof is bounded because PDR did not close in 11 minutes.
Its depth covers every access that starts within the first eight cycles
after reset with the longest wait of the buffer manager (52 cycles), and the
longest access, the commit of a first write to a stream, can start there
because every stream is unwritten after reset.

The ``dram_rd`` proof is bounded because the solver time grows about
threefold to fivefold with every cycle beyond ten. At the formal read size
``abc bmc3`` needed 29 s of solver time for 11 cycles, 140 s for 12 and
432 s for 13, and ``smtbmc`` with Boolector took over four minutes for its
eighth step. The
first payload word can reach an output beat at cycle 10, and the cover task
reaches every cover statement within 12 cycles, so the bound checks the
first words of the first frames only. Later frames, reordering across
several frames and the 1 KB page splits are checked in simulation by the
same property in ``make test-dram_rd``.

The exclusive ownership of a ring slot is proved on the buffer manager's
side only, by ``inflight``, together with the RTL assertion
``a_alloc_not_in_flight``, which checks in simulation that an alloc completes
only when the search of its victim slot missed. The ingest write path is not
part of any proof.

8.3 Environment assumptions
---------------------------

The assumptions of each environment are listed in the table below. Every
environment holds reset in the first cycle and releases it for good.

=============== ===================================================================
Proof           Assumptions
=============== ===================================================================
``report_fifo`` A port sends a report at most every four cycles and none in the
                first cycle after reset
``inflight``    A reservation only with an entry free, a settle only of a reserved
                tag, a read done only of a registered tag
``arb``         The stages hold the streams issued one, two and three cycles
                before. Register requests are held until issued, a mode commit
                and a status read never wait together, and a ``NEXT_SEQ`` write
                comes only after the status read of the previous one. Mode commits
                and status reads come 5 or more cycles after the issue of the one
                before, as the register unit gives them. ACK points are held until
                issued. Every other request, ``read_free_i``, the tick and the scan
                inputs are free
``events``      An unrecoverable event is held with its content until taken
``regs``        APB setup then access phase with the request held until
                ``PREADY``. The buffer manager raises its readies within 32
                cycles and answers a status read five cycles after its
                handshake, the software queues answer two cycles after a window
                read and the statistics three cycles after a low-word read
``dram_rd``     No configuration write. At most three requests per buffer, no
                read error and no stray beat. Each burst returns on its ID in
                address order, IDs interleave freely, and every beat carries its
                word address in bits 33:0 of both halves
=============== ===================================================================

The buffer manager's readies within 32 cycles, assumed by ``regs``, are what
``arb`` proves. The five-cycle status answer is checked in simulation by the
bound ``jsn_formal_bufmgr`` only.

8.4 Properties without a proof
------------------------------

Two property modules run in simulation only. ``jsn_formal_bufmgr`` is
described above. ``jsn_formal_retx_close`` is bound into
``jsn_retx_window`` in ``make test-retx`` and checks that a packet is
written closed only after the event queue accepted an unrecoverable event,
that the close goes to the stream and sequence number of that event, and
that a second event is accepted only after the first has closed its packet.
A close whose packet the window base has already passed writes nothing.
Every accepted event is followed, because at most one waits for its close.
Its cover property of a close that writes was hit once in ``leftring`` and
16 times in ``passedevent`` (``make test-retx CASE=<case> COVERAGE=1``),
and that of a close whose packet was passed was hit in neither.
No proof of it exists, because at the formal size the window alone holds
16 Kbit of flops (four streams of 1,024 packets at 4 bits).

The properties that the requirements name are mapped to the checks in the
table below.

======================= ======================== =========================================
Property                Proof (depth)            Simulation
======================= ======================== =========================================
Read ordering           ``dram_rd`` (12 cycles)  ``formal_dram_rd_order`` in ``make
                                                 test-dram_rd``, failing (section 8.5)
Exclusive ownership     ``inflight`` (unbounded) ``a_formal_alloc_owned`` in ``make
                        on the buffer manager    test-bufmgr``, and each DRAM write against
                        side only                the reads in flight in ``jsn_tb_axi_mem``
Reports exactly once    ``report_fifo``          ``make test-report_rx``
                        (unbounded)
Events exactly once     ``events`` (unbounded)   ``make test-regs``
Event per closed packet None                     ``jsn_formal_retx_close`` in ``make
                                                 test-retx``
Register request wait   ``arb`` (unbounded)      ``a_formal_mode_wait`` and
                                                 ``a_formal_status_wait`` in ``make
                                                 test-bufmgr``
ACK point wait          ``arb`` (unbounded)      ``a_ack_wait`` in ``make test-bufmgr``
Operation answer        None                     ``a_formal_grant_delay``,
                                                 ``a_formal_retx_delay`` and
                                                 ``a_formal_status_delay`` in ``make
                                                 test-bufmgr``
APB wait                ``regs`` (60 cycles)     ``make test-regs``
======================= ======================== =========================================

The read ordering property is the return of every burst's data to its own
frame in order, whatever the ID reordering. Exclusive ownership means that
no ring slot is written while a read of it is in flight. The register
request wait is the issue of a mode commit, status read or ``NEXT_SEQ``
write within 32 cycles, the operation answer is the grant, retransmit and
status response five cycles after its handshake, and the APB wait is the
bound on ``PREADY`` given in section 8.2.

8.5 Results
-----------

The results of ``make formal`` (``FORMAL_JOBS=3``) are listed in the table
below. The run took 482 s. The machine was shared with other jobs at a load
of about 20 on its eight cores, so the times are an upper bound of what three
free cores need. In simulation the ``dram_rd`` property fails in all three
seeds of ``make test-dram_rd`` (tests ``segments_1k_boundaries`` and
``lengths``). The cause is not yet known (known issues). Either the engine
presents a word early or with other data, or the property's model of a frame
(payload word ``i`` at the descriptor address plus 64 (i + 1)) does not hold
for every frame of the testbench.

=================================== ====== ========= ========
Task                                Result Depth     Time (s)
=================================== ====== ========= ========
``formal_arb_prove``                PASS   Unbounded 23
``formal_arb_cover``                PASS   24        5
``formal_dram_rd_bmc``              PASS   12        193
``formal_dram_rd_cover``            PASS   12        477
``formal_events_prove``             PASS   Unbounded 159
``formal_events_cover``             PASS   16        3
``formal_inflight_prove``           PASS   Unbounded 31
``formal_inflight_cover``           PASS   12        2
``formal_regs_bmc``                 PASS   60        53
``formal_regs_cover``               PASS   40        21
``formal_report_fifo_prove``        PASS   Unbounded 46
``formal_report_fifo_cover``        PASS   16        3
=================================== ====== ========= ========

The two ``regs`` tasks were run again on their own after the APB request
register was added (``make formal FORMAL_PROOFS=regs``). Both pass.

The properties of the whole buffer manager (``jsn_formal_bufmgr``) are not
proved. Its Yosys preparation at the formal size took over 3 minutes and its
AIGER conversion used 2.8 GB without finishing. They run in simulation in
``make test-bufmgr``: an alloc never hands out the DRAM address of a data or
retransmit read that is in flight, grant, retransmit and status responses
leave five cycles after their handshake, and a mode commit or status read
is ready within 32 cycles.
