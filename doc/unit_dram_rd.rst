===========================================
jsn_dram_rd: DRAM read engine
===========================================

1 Design
========

``jsn_dram_rd`` reads granted packets back from their ring slots in DRAM and
hands them to the framers. It owns the AXI read address and read data
channels. A read request from the buffer manager goes to one of four buffers, the
data buffer or the retransmit area of its port. Each buffer
plans the bursts of its frames, reserves space for a burst when the burst is
issued, lands the returned beats by ID at that space and presents the frames
in request order as frame descriptors and 256-bit payload beats. Because the
landing place of a beat is fixed at issue, the buffer is also the reorder
buffer, and read data may return in any order between IDs.

The unit is built from the three modules listed in the table below.

========================= ============================================================
Module                    Contents
========================= ============================================================
``jsn_dram_rd``           Request routing, burst selection, AR register,
                          rate counter, ID table, event merge
``jsn_dram_rd_buffer``    Frame table, burst planning, space reservation, landed
                          bitmap, payload RAM, frame descriptor output
``jsn_dram_rd_reader``    Beat reader of one buffer: read pointer, egress beat
                          register, release of the head frame's space
========================= ============================================================

``jsn_dram_rd_buffer`` is instantiated twice per port. The data buffer has
``Cfg.egress_buf_beats`` beats (128 beats, 8 KB) and eight frame entries, and
holds data and parity frames in request order. The retransmit area has
``Cfg.retx_area_beats`` beats (64 beats, 4 KB) and four frame entries, and
holds retransmissions and probes in request order.
Both keep their payload in ``jsn_ram_1r1w`` of 512-bit words.

2 Ports
=======

The ports are listed in the table below. The struct-typed per-port ports are
unpacked arrays ``[Cfg.num_ports]``, and the one-bit per-port ports are packed
vectors ``[Cfg.num_ports-1:0]``.

===================== ===== ================= =====================================================
Port                  Dir   Type              Function
===================== ===== ================= =====================================================
``clk``               in    logic             Clock
``rst_n``             in    logic             Reset, asserted asynchronously, released synchronously
``seg_bound_i``       in    8 bits x streams  Segment bound of every stream in 64-byte units, from
                                              the buffer manager
``read_req_valid_i``  in    logic             Read request, valid only, always accepted
``read_req_i``        in    frame_req_t       ``kind`` selects the data buffer (data, parity) or
                                              the retransmit area (retransmission, probe) of
                                              ``port``
``ar_valid_o``        out   logic             AXI read address
``ar_ready_i``        in    logic
``ar_o``              out   axi_addr_t        ID, address, length (size 6 and INCR are fixed at the top)
``r_valid_i``         in    logic             AXI read data
``r_ready_o``         out   logic             Low in reset, high otherwise
``r_i``               in    axi_rdata_t
``read_done_valid_o`` out   logic             Read done to the buffer manager, valid only
``read_done_o``       out   read_done_t       Read tag of the request, error set for an aborted frame
``desc_valid_o``      out   logic             Descriptor information, valid only
``desc_o``            out   desc_info_t       Port, kind, stream, path, length
``data_fd_*``         both  frame_desc_t      Data frame descriptors per port (valid, ready, data)
``data_beat_*``       both  egress_beat_t     Data payload beats per port (valid, ready, data)
``retx_fd_*``         both  frame_desc_t      Retransmission frame descriptors per port
``retx_beat_*``       both  egress_beat_t     Retransmission payload beats per port
``count_o``           out   count_pulse_t     ``CntStrayReadResp`` and ``CntReadError`` pulses
``active_o``          out   logic             Activity, enable of the unit's clock gate
===================== ===== ================= =====================================================

In ``jsn_top`` the AR channel leaves through a fall-through skid buffer and
the R channel arrives through a register (interface specification, section
2.3). The register adds one cycle from the R pins to ``r_valid_i``, which
every read latency of this unit seen from the pins includes. The unit has no
R register of its own and processes each beat in the cycle it arrives from
the port register.

3 Requests and frame entries
============================

A read request is written straight into the next free entry of its buffer in
the cycle after it arrives. The entry holds the ``frame_req_t``, the first
burst length and, once the descriptor returns, its fields. The first burst
length is fixed at this point from the stream's segment bound (section 4).

Each port can hold eight data or parity frames and four retransmissions or
probes.
The buffer manager must not send a request to a buffer whose entries are
all in use (assertion ``a_no_overflow``). An entry is in use from its
request until its frame descriptor has been taken, its last beat has been
taken and its read done has been sent. A request can take it from the
second cycle after the last of these. An aborted frame holds its entry
until all its bursts have returned (section 8).

Probes and parity frames read nothing from DRAM. The entry of such a frame
is marked landed, issued and done on arrival, with length, sample time,
checksum partial and packet number 0, and its frame descriptor carries the
``frame_req_t`` as granted. A probe is presented in turn with the
retransmissions of its port, and a parity frame in turn with the data
frames of its port, so a group's parity frames follow its members in grant
order. Neither has a payload beat, descriptor information or a read done,
and neither issues a burst (``a_quiet_no_burst``). The entry is freed in the
cycle after its frame descriptor has been taken, once the frames ahead of it
have been freed, so a run of parity frames frees one entry per cycle. The
framer builds the parity frame's payload from its own context.

The segment bound ``S`` of the request's stream, in 64-byte units, is read from
``seg_bound_i`` in the cycle the request arrives. The buffer manager keeps
it at least as large as the segment of every packet in the stream's ring,
so every frame fits the plan made from it, also after ``SEGMENT`` has been
lowered (interface specification, section 8.3). The unit keeps no copy.

4 Burst issue
=============

4.1 Burst plan
--------------

Each buffer issues the bursts of its frames in request order, one frame at a
time. A burst is an INCR burst of 64-byte beats that does not cross a 1 KB
boundary. The lengths are as in the table below, where ``n`` is the beat
index in the 1 KB page of the burst's first beat (address bits 9 to 6).

================== ==================================== ==================================
Burst              Start                                Beats
================== ==================================== ==================================
First              Slot address (descriptor beat)       ``min(16, 1 + S, 16 - n)``
Each later burst   Slot address + 64 x (beats so far)   ``min(16, P - payload beats so far, 16 - n)``
================== ==================================== ==================================

A burst of a retransmission can be cut shorter, to no fewer than 8 beats,
while another frame is the lead frame (section 7.1).

``P`` is the payload length of the descriptor in beats, rounded up. In the
data buffer, later bursts are issued only after the descriptor beat has
returned. When the first burst already covers the payload (``P`` at most the
first burst length less one), no later burst is issued. Beats of the first
burst beyond the payload are read, checked for errors and discarded.

The retransmit area reads ahead. Until the descriptor has returned, ``P`` is
taken as ``S``, so the descriptor and ``S`` beats of payload are read in
as many bursts as the table gives. The first burst is issued at once, and a
later burst issued before the descriptor has returned is paced to the read
channel (section 4.3). Once the descriptor has returned, later bursts are
cut to its length. Beats read beyond the payload are discarded, and an
error on one of them aborts the frame only when it
returns before the descriptor (section 8).

4.2 Space reservation
---------------------

A burst is issued only when its buffer has room for its payload beats (the
first burst's length less one, or a later burst's length). That space is
reserved at issue, at the buffer's reserve pointer, and becomes the landing
place of the burst. When the descriptor shows that the first burst reached
beyond the payload, the excess is returned at once. This happens only to the
frame that is issuing, so the space is still at the end of the reserved
region. Space is freed one beat at a time as the beat reader takes words, or
in one step for the unread rest of an aborted frame. The reserved count never
exceeds the buffer size (``a_reserved_bound``).

When the first burst of a data frame covers its whole segment bound (its
length is ``1 + S``, not cut by the 1 KB boundary), the frame has no later
burst. Its issue ends with that burst and its reservation is kept whole
until its last beat has been taken, when the unused part is returned. A
descriptor length beyond that reservation fails the frame like a length
of 0. Otherwise the frame issues its later bursts once its descriptor has
landed, and the next frame of the buffer waits until they are issued.

A retransmission keeps the reservation of all its bursts whole in the same
way, because bursts beyond its payload can be in flight when the descriptor
returns. Its last beat can be taken while they are still in flight. Their
beats never land once the descriptor is back, so the unused part is returned
at that point all the same. The next frame of the area waits until the
descriptor has returned and every burst the length needs has been issued.
Short frames fetched ahead therefore issue their bursts back to back, and a
1.5 KB frame waits for its own descriptor before its second burst.

The retransmit area is 64 beats, so it keeps up to four 16-beat bursts in
flight. A fetched-ahead data frame never holds the retransmit area.

A request to a retransmit area whose earlier frames have issued all their
bursts offers its first burst in the cycle it arrives, straight from the
request, and the entry is written as issued. The AR register can then load
it in that cycle, one cycle earlier than a burst from a written entry. The
reservation check compares at the width of the burst length, so a burst
longer than a small buffer never fits.

4.3 Selection and rate rule
---------------------------

The AR register is loaded in a cycle in which it is empty, a buffer has a
burst ready and an ID is free. A retransmit burst is taken first. Of two
ports with a retransmit burst ready, the burst of a lead frame or of a
claiming frame (section 7.1) goes first, and otherwise the burst of the
frame that comes first in the port order described at the end of this
section. A new-data burst is taken next. Among the ports with a
new-data burst ready, the one whose issuing frame has the earliest
``deadline`` goes first, because that frame starts first. Deadlines compare
in serial order (the sign of the 32-bit difference), and the round robin
breaks ties. New-data bursts follow this rate rule:

  A new-data burst is accepted on AR only when a read channel that returns
  9 beats in every 10 cycles would have returned every beat accepted
  before it, retransmit bursts included. Retransmit bursts do not wait.

New data and retransmissions together therefore never ask for more than
the slowest read channel of the specification returns, so new data does not
build up in the memory controller ahead of a retransmission. The rule is
enforced by a backlog counter of 12 bits, in tenths of a beat, which
saturates. Each AR handshake adds 10 per beat of the burst, each cycle
takes 9 off, and a new-data burst is loaded into the AR register only while
the backlog is at most 18 (``a_rate_rule``). An 8 KB data frame of 16-beat
bursts is then read at 16 beats in 18 cycles at most. A burst already in the
AR register is not withdrawn. Because the backlog is at most 18 when a
new-data burst is loaded, the bursts before it have returned, less than two
beats, on a channel of 9 beats in 10 cycles. On a channel that returns
bursts in issue order, at most one 16-beat new-data burst therefore stands
ahead of a retransmit burst, also when it waits in the AR register while
ARREADY is low.

A burst of any buffer, retransmit bursts included, is also held while a
lead frame is short of data and the burst would leave it too little room
(section 7.1). The lead frame's own bursts are never held, and a held burst
does not keep another buffer's burst from being selected.

A later burst of a retransmission whose descriptor has not returned is
paced. The unit keeps a horizon, the number of cycles until a read channel
that returns one beat per cycle, each burst from 28 cycles after its load,
would have returned every beat asked for. A load raises the horizon to at
least 28 and adds its beats, and every cycle takes one off. Such a burst is
loaded only while the horizon is at most 28 (``a_ahead_paced``). On a
channel that answers in order at one beat per cycle its beats then return
right behind those asked for before it, so the frame loses no time, while a
frame of the other port that is requested meanwhile is read ahead of beats
that may lie beyond a short payload. Bursts issued once the descriptor has
returned are not paced.

When both ports need retransmit data, the frame that can start first is
served first. Each port counts the 32-byte payload beats left in its frame
in progress, the frame whose descriptor the port's framer has taken and
whose last beat it has not taken. The count is loaded from the length of a
frame descriptor when it is taken, falls by one with every payload beat
taken and is cleared by the last beat. Probes and parity frames carry
length 0 and none of their beats pass through this unit, so a port that
sends one counts as free. Of two retransmissions of different ports, the
one whose port has fewer beats left comes first in the port order, and of
two with equal counts, both ports free for example, the one requested
first. Retransmit requests carry a 4-bit arrival count over both ports for
this, and at most eight of them are held in the two areas, so the counts
compare in serial order. The order is taken afresh in every cycle. The lead
claim (section 7.1), the hold below and the choice between retransmit
bursts all use it.

A retransmit burst is also held while the other port's retransmit area has
a waiting retransmission at its head that comes before the issuing frame
in the port order. A waiting retransmission may be longer than 32 words
and has not been presented. It may be longer when its descriptor shows a
payload over 32 words, or, before the descriptor has returned, when its
stream's segment bound exceeds 32 units. The frame served first therefore
finds nothing of the other port outstanding when it comes to start, and can
start on the early rule. The bursts of a lead frame or of a claiming frame
are not held by this rule, so a claim that the order has since passed
still completes.

5 Read IDs
==========

Each burst gets its own ID, the lowest free one of the first
``Cfg.num_read_ids`` (16). An ID becomes busy when its burst is loaded into
the AR register and free when the burst's RLAST beat has been processed, so
an ID is reused only after its previous burst has completed
(``a_id_free_on_load``). The ID table holds, per ID, the fields in the table
below.

=============== ========= ==========================================================
Field           Bits      Use
=============== ========= ==========================================================
busy            1         Burst loaded and not complete
issued          1         AR handshake done and RLAST not yet received
buffer          2         Port and kind of the buffer
frame           3         Frame entry in that buffer
index           8         Payload beat index of the next beat
descriptor      1         The next beat is the descriptor
beats left      5         For the RLAST check (``a_rlast_count``)
=============== ========= ==========================================================

A beat is processed in the cycle it arrives from the port register in
``jsn_top``. It belongs to a burst only if its ID had completed an AR
handshake in an earlier cycle, so a stray beat that meets a newly loaded
ID in the same cycle is still taken as stray.

6 Landing and reorder
=====================

A payload beat with index ``i`` of frame ``f`` lands at buffer word
``base(f) + i`` (modulo the buffer size), where ``base(f)`` is the reserve
pointer when the frame's first burst was issued. A landed bit per buffer word
is set when the word is written and cleared when the beat reader takes it.
The beat reader takes words in order and only when their landed bit is set,
so beats are presented only once landed, in frame order, whatever order the
bursts returned in. A write to a word whose landed bit is still set is an
error (``a_write_free_location``).

A payload beat of a retransmission can return before its descriptor. It
lands if it falls inside the frame's reservation. Once the descriptor has
returned, only beats inside the payload land. Words landed beyond the
payload are cleared when the frame's last beat is taken, together with
the return of the unused reservation.

The descriptor beat is not written to the RAM. Its sample time, length,
checksum partial and packet number (``descriptor_t``, length in bytes 8 to 9)
go into the frame entry, and ``desc_info_t`` (port, kind, stream, path,
length) is sent on ``desc_valid_o`` in the next cycle. A frame that reads
from DRAM produces one ``desc_valid_o`` whatever happens to it, with length 0
when its descriptor failed. A retransmission aborted by a payload beat
before its descriptor returned still takes the descriptor's fields. Frames fetched ahead have their first bursts outstanding together,
so the information of one port can arrive out of request order when read
data returns out of order.

7 Frame output
==============

7.1 Start rule
--------------

A buffer presents the frame descriptors of its frames in request order. The
framer starts a frame only from a presented descriptor, so the descriptor
is held back until the payload of the frame will reach the framer in time.
The rule is in the table below, where ``P`` is the payload in 64-byte words.
In every case the descriptor beat must have returned, and a presented
descriptor stays presented until it is taken.

================== =====================================================================
Buffer             Descriptor presented when
================== =====================================================================
Data buffer        Every burst of the frame has returned, or the frame is aborted
Retransmit area    Every burst has returned, or the frame is aborted, or its payload is
                   at most 32 words and has landed, or the lead rule below holds
================== =====================================================================

A data frame of up to 8 KB fits the data buffer whole, so it never waits
for DRAM once started, whatever retransmissions take from the read
channel. The beat reader reaches the next frame two cycles after the last
beat of the one before, also when that frame was aborted with bursts still
outstanding, so the first word of a complete frame is ready when the framer
asks for it. A retransmission of up to 2 KB fits the retransmit area whole
and starts once all its payload words have landed. The bursts read ahead
beyond its payload may still be outstanding then, and until they return
they count in ``O`` (below) for the other frames.

A longer retransmission starts on a lead. Three counts are used for it. The
landed run ``s`` of a frame is the number of its payload words landed in a
row from the next word its beat reader takes, or from word 0 before the
frame starts. ``O`` is the number of read beats outstanding for every other
frame, data or retransmission, of either port, and ``Q`` is the number of
read beats outstanding for every frame, so ``Q`` is ``O`` plus the frame's
own beats, including those read beyond its payload. A beat is outstanding
from the cycle its burst is loaded into the AR register until the beat is
processed. The frame is ready when ``P`` exceeds 32 and words 0 to 23 of
its payload have landed. A ready frame claims the lead when no frame is a
lead frame (below), or when the only one is a lead frame of the other port
that has issued its last burst (second lead, below), and when no waiting
retransmission of the other port comes before it in the port order of
section 4.3. A claiming frame is presented when either start condition in
the table below holds, and a second lead frame only when the condition of
the second lead holds as well.

============== ==========================================================================
Start          Conditions
============== ==========================================================================
Lead rule      Words 0 to 31 have landed and ``O + 24 <= s``, with ``s`` taken as at least
               32
Early rule     ``O + 24 <= s``, the word after the run has been issued, no burst of the
               frame's area was loaded in the last 24 cycles, and
               ``5 (Q + A + 6) <= 9 s``
============== ==========================================================================

``A`` counts the beats of the frame's own bursts that could be loaded after
the start and still return before word ``s`` is needed. It is 0 when the
frame has issued all its bursts. Otherwise, with ``b`` the length of the
frame's next burst, ``F`` the number of free words of its area and
``T = 2 (s + F - b) - 25``, it is 0 for ``T <= 0`` and otherwise the lesser
of ``T`` and ``b + max(0, T - 32)``.

While a claiming frame has fewer than words 0 to 31 landed, no burst of any
other frame is loaded. From then on, while it waits, a burst of ``n``
beats of any other frame is loaded only if ``O + n + 24 <= s``, so new
reads cannot put off its start. From the cycle its descriptor is presented
until its last burst has returned, the frame is the lead frame. While the
lead frame is short of data, that is while a payload word it has not taken
has not landed, a burst of ``n`` beats of any other frame is loaded into
the AR register only if ``O + n + 32 <= s`` (``a_lead_room``, which checks
the claim's rule too). The lead frame's own bursts are never held, and an
aborted lead frame holds nothing. The run, the flag that the frame is short
of data, the count of cycles since the area's last burst load and the flag
that the word after the run has been issued come from registers, and a word
taken in the cycle is taken off the registered run, so it never exceeds the
true run.

A long retransmission of the other port claims only once the lead frame has
issued its last burst, so at most one lead frame has bursts left to issue
(``a_one_lead``). Until it starts, its bursts are held and cut by the first
frame's room like those of any other frame. It starts on either rule, and
only while

  ``5 (Q + F + 14) <= 4 s``

holds for the run ``s`` of the first frame, where ``F`` is the number of
free words of the second frame's area. The condition is not needed once the
first frame has no payload word left to land. While two lead frames exist,
no burst is loaded but those of the second frame, which are then neither
held nor cut by the first frame's room (``a_pair_held``). When the first
frame's last burst has returned, the second one is the only lead frame.

A retransmit burst that one of these rules would hold is cut to the room
the rule leaves, ``s - 32 - O`` beats for the lead frame or ``s - 24 - O``
for a waiting claim, but to no fewer than 8 beats, and is then held or
loaded as above. A retransmission of the other port, or one behind the lead
frame in its area, therefore gathers its words while the lead frame streams,
and a long one is ready to claim when the lead frame's last burst has
returned. Every burst still meets the rule, so the argument below does not
change. A cut burst is at least 8 beats long, so with at most 32 beats of
other frames outstanding under the rule, cut bursts take at most four read
IDs and the lead frame finds a free one. The
claiming frame's own bursts are never cut while no other frame is a lead
frame (``a_claim_uncut``), because the early rule reads their planned
length. Those of a second lead frame are uncut from its start.

The framer takes the descriptor in the cycle after the start and a 64-byte
word every two cycles from the cycle after that, so word ``i`` is needed
``2i + 1`` cycles after the descriptor is presented (``t0``), and a word
``k`` words ahead of the reader is needed at least ``2k - 1`` cycles later.
The arithmetic below assumes only the conditions of the specification. A
burst can return from 28 cycles after it is loaded (``arvalid`` rises in the
cycle after the load, 26 cycles of read latency count from there, and the R
register adds one). From then on the memory may return beats of any other
ID first, with beats of different IDs interleaved, and the read channel is
valid on at least 9 cycles in 10 while any beat can return. The argument
holds for any order of return.

* Budget. Two ports drain 64 bytes per cycle together (one word per cycle)
  and a read channel valid on 90% of cycles returns 0.9 words. Two 8 KB
  retransmissions that read at the same time would fall behind by up to
  25.6 words over the 256 cycles of a frame, so only one frame loads bursts
  past its lead at a time. The one that waits has at most 64 words in its
  area.
  The order of return makes this stricter than the word count. While a
  frame's word ``m`` is missing, its own reader frees up to ``s`` words,
  and a second streaming frame would load up to 0.5 beats per cycle. Both
  can come ahead of ``m``, and together they ask for as much as the
  channel returns, so the wait for ``m`` has no bound unless the second
  frame's loads are held.
* Pool. The beats that can return ahead of the first missing word ``m`` of
  the lead frame are the beats of other frames and the frame's own words
  that have not landed. The frame's own words not landed are at most
  ``64 - s``, because its area holds 64 words. Both start rules need
  ``O + 24 <= s``, so at the start the pool is at most
  ``(s - 24) + (64 - s) = 40`` beats, and after every load of another
  frame's burst at most ``(s - 32) + (64 - s) = 32`` beats. Other frames
  then load nothing until the run has grown, and the frame adds its own
  bursts at most as fast as its reader frees the area, 0.5 words per cycle.
* Start on the lead rule. The read-ahead bursts of a frame are loaded back
  to back, at most one burst of the other port between two of them, so the
  burst of word ``m = s`` can return within 4 cycles of ``t0``, because the
  burst before it has returned. Word ``m`` is needed at ``t0 + 2s + 1``, and
  by then the channel returns at least ``1.8 s - 6`` beats (52 for
  ``s = 32``) against at most 39 of the pool and 3 of a burst the frame
  loads after ``t0``.
* Start on the early rule. Every burst of the frame was loaded at least 25
  cycles before ``t0``, so every beat of it can return from ``t0 + 3``,
  word ``m = s`` among them, because it has been issued. By ``t0 + 2s + 1``
  the channel returns at least ``1.8 s - 6`` beats. Ahead of ``m`` can come
  at most the ``Q - 1`` other beats outstanding at ``t0``, because no other
  frame loads a burst from the claim on while the run is below 32, and the
  beats of own bursts loaded after ``t0``. The reader frees at most one word
  every two cycles from ``t0``, so the frame's next burst is loaded at
  ``t0 + 2 (b - F - 1)`` at the earliest and returns from 28 cycles later,
  one beat per cycle, so it brings at most the lesser of ``b`` and ``T``
  beats before ``t0 + 2s + 1``. Every further burst needs 16 more free
  words, 32 cycles, and brings at most 16 beats, so all of them together
  bring at most ``max(0, T - 32)``, and the channel carries no more than
  ``T`` beats of these bursts in all. This is ``A``.
  ``5 (Q + A + 6) <= 9 s`` is ``Q + A <= 1.8 s - 6``, so word ``m`` has
  returned when it is needed. A later word ``m + k`` is needed ``2k``
  cycles later, in which the channel returns ``1.8 k`` more beats, and the
  pool ahead of it grows only by the frame's own later bursts, which the
  streaming argument covers.
* Streaming. The frame's bursts go first and are loaded as soon as 16 words
  of the area are free, so a word is loaded while at least 46 words ahead
  of it are in the area, at least 92 cycles before it is needed, and can
  return from 64 cycles before. If the channel had a beat to return in
  every one of those cycles, it returns at least 55 beats while ``m`` is
  missing, against at most 33 of the pool (32, grown by at most 0.5 and
  reduced by 0.9 beats per cycle) and 18 of the frame's own bursts loaded
  in the first 36 cycles, 51 in all. If in some cycle ``z`` it had none,
  every beat outstanding then was loaded less than 28 cycles before, so the
  frame has at most one burst outstanding and ``m`` is its first word,
  needed at least 60 cycles after ``z``. The channel then returns at least
  52 beats against at most 32 of other frames and 16 of the frame's later
  bursts.
* Second lead. Let the second frame start at ``t``, with ``Q``, ``F`` and
  the first frame's run ``s`` as in its condition. Up to ``t`` the first
  frame is covered by the bullets above, because the second frame's bursts
  kept its room. A missing word of the first frame ``k >= s`` words ahead
  of its reader is needed at ``t + 2k - 1`` at the earliest. Its burst was
  loaded by ``t``, so it can return from ``t + 28``, and in the ``2k - 29``
  cycles from then to its need the channel returns at least ``1.8 k - 27``
  beats. Ahead of it can come at most the ``Q - 1`` other beats outstanding
  at ``t`` and the bursts that the second frame loads up to 28 cycles before
  the need, at most ``F + k - 15`` beats, because its reader frees one word
  every two cycles and no other frame loads a burst. The word has therefore
  returned in time when ``Q + F <= 0.8 k - 12``, which the condition gives
  for ``k = s`` and which then holds for every later word. The second frame
  sees the first frame's outstanding beats in its own ``O`` and ``Q``, and
  no frame but itself loads a burst from its claim on while its run is
  below 32 and from its start until the first frame's last burst has
  returned, so its own start and streaming are covered by the bullets
  above.

The margins are a few beats. The argument has not been proved formally. It
is checked in simulation by ``gap_free_90_newest`` (section 13), whose
memory always returns the burst that became ready last, beats interleaved,
and by the top-level tests ``gap_retx_both_*`` and ``gap_adv_*``.

With the block's report path, two 8 KB retransmissions requested together
do not both start within the block's latency target (64 cycles plus the
read latency, 90 cycles with 26-cycle reads, from the end of the report).
The first read of either reaches AR about 28 cycles after the end of the
report and its first beat returns 27 cycles later. The first beat leaves
the port about 8 cycles after the beat that allows the start has returned,
so that beat must return by cycle 82, when the channel has carried at most
28 beats. Each frame needs its descriptor and 24 words, 25 beats, and under
any return order the second frame's beats outstanding count in the first
one's ``O``. The frame that comes first in the port order is therefore
served first, and the other port's area loads nothing until it has been
presented (section 4.3).

A second long retransmission waits until the first one has issued its last
burst and its condition holds, and a new-data burst waits while the lead
frame is short of data and too many other beats are outstanding. Holding
bursts only shrinks the pool of the argument above, so neither wait
touches it. Data frames start only once complete, so this
costs them time in the data buffer but never a gap. The waits measured are
in section 13.

7.2 Payload beats
-----------------

The payload is presented as 256-bit beats, bytes 0 to 31 of a DRAM word
first. ``keep`` is all ones except on the last beat, where it covers the rest
of the length, and ``last`` marks the final beat. The beat reader reads a RAM
word in the cycle the output register frees after the second half of the
previous word, so a port presents one beat per cycle while data is present.
The descriptor and beat channels are independent, and a frame's beats may be
presented before its descriptor is taken.

The RAM is read only for a word that has landed, and written only at a word
that has not (``a_write_free_location``), so a read and a write never meet
at one address (``a_no_same_address``). The RAM enables are high only for
an access.

In the data buffer the final beat of a frame is presented only when all
bursts of the frame have returned, so a read error on a beat that follows
the payload in the first burst still aborts the frame. In the retransmit
area the final beat is presented once the frame's last payload word has
landed, because no later beat can abort the frame then (section 8). Between
two frames of one buffer the beat output idles for two cycles while the beat
reader moves to the next frame entry, also after the last beat of an aborted
frame. The beat reader does not wait for the release of an entry, which for
an aborted frame comes only once its outstanding bursts have returned.

A parity frame between two data frames adds one cycle to this, because its
entry is freed only after its descriptor has been taken. The framer sends
the parity frame in that time (at least three beats of headers and
metadata parity), so the next data frame's first beat is still ready when
the framer asks for it. A framer that took a parity frame's descriptor and
the next data frame's descriptor in consecutive cycles would find that
frame's first beat one cycle late.

8 Errors and stray beats
========================

A beat with a response other than OKAY aborts its frame, as does a descriptor
whose length is 0 or more than 8,192 bytes. The abort takes effect in the
cycle after the beat is processed, and has the effects in the table below.

======================== ===================================================================
Item                     Effect of the abort
======================== ===================================================================
Bursts                   No further burst is issued. Beats of bursts already issued are
                         discarded as they return, and the error beat is never written.
Frame descriptor         Presented once the descriptor beat has returned, with length 0
                         if the descriptor failed
Payload beats            Beats already presented stand. After the beat that is presented
                         when the abort takes effect, one beat with ``keep`` 0, ``last`` 1
                         and ``aborted`` 1 ends the frame. If nothing was presented, that
                         beat is the only one.
Read done                Sent with ``error`` 1 once all issued bursts of the frame have
                         returned
``CntReadError``         One pulse per aborted frame
Buffer space             Returned in one step, with the landed bits of the unread words
                         cleared, when the last beat is taken. The beat reader then
                         moves to the next frame.
Frame entry              Held until all issued bursts have returned and the read done
                         has been sent
======================== ===================================================================

A descriptor length of 0 or over 8,192 is not a DRAM read error in the sense
of the interface specification. It is counted as ``READ_ERROR`` because the
frame is lost in the same way.

A retransmission discards a beat beyond its payload that returns after its
descriptor, response included. An error on such a beat aborts nothing and
is not counted, because the beat holds no data of the frame and the frame
may already have been sent whole. An error on a beat beyond the payload
that returns before the descriptor aborts the frame, because the length is
not known yet. In the data buffer every error aborts its frame.

A beat whose ID has no burst that completed its AR handshake is accepted,
discarded and counted, one ``CntStrayReadResp`` pulse per beat, one cycle
after the beat. A stray beat in the last cycle before a reset is therefore
not counted. ``r_ready_o``
follows the internal reset, so it is high from the first cycle after reset
and stray beats after reset are taken. Read data of a burst issued before
a reset that arrives after the ID has been reused for a new burst cannot be
told apart from the new burst's data. The memory controller must not return
such data after the engine's first AR on that ID.

9 Read done
===========

``read_done_valid_o`` carries the frame's read tag one cycle after the last
outstanding burst of the frame has returned, with ``error`` set for an
aborted frame. For a retransmission this can come after its last beat has
been taken, and its entry is held until then. Completions happen only on R
beats, so at most one read done leaves per cycle (``a_one_event``).

10 Implementation notes
=======================

The storage of the unit is listed in the table below.

============================= ====================== =============================
Item                          Size                   Implementation
============================= ====================== =============================
Data buffers                  2 x 128 x 512 bits     ``jsn_ram_1r1w``
Retransmit areas              2 x 64 x 512 bits      ``jsn_ram_1r1w``
Frame entries                 24 x about 400 bits    Flops, loaded on events only
ID table                      16 x 21 bits           Flops
Landed bits                   2 x (128 + 64)         Flops
Lead rule                     2 x about 50 bits      Flops: landed run, beats
                                                     outstanding per frame
Port order                    2 x 9 bits             Flops: beats left in the
                                                     frame in progress
============================= ====================== =============================

With ``JSN_SRAM_MACROS`` the wrapper tiles each RAM with the two-port
macro of least area, which for both depths is the 32-bit by 256-word macro.
A port therefore has 16 macros for its data buffer and 16 for its
retransmit area, 32 in all, the same as with the 16-beat area. The
retransmit area would fit in the unused half of the data buffer's macros
(192 of 256 words), which would halve this to 16 per port. That needs a
shared read port between the two beat readers and is not built (section 14).

The longest paths are the burst candidate of each buffer through the
selection into the AR register, the ID table and the buffer's issue state,
and the R port register in ``jsn_top`` through the ID table into the RAM
write port and the frame entries. The selection also takes the lead rule,
which compares the burst length with the registered landed run and the read
queue, and depends on the lead frames of both ports being presented in the
same cycle. The port order adds 9-bit compares of the port counts and
4-bit serial compares of the arrival counts ahead of the claim, the hold
and the retransmit choice. The landed run of a retransmit area is a count of leading ones
over its 64 landed bits, rotated to the reader's position, and is
registered. A framer's ``beat_ready_i`` reaches the RAM read enable of its
buffer combinationally. Adders are at most 40 bits (the issue address). The
release of an aborted frame's space compares each buffer word with the
unread range in one cycle (128 7-bit comparisons per data buffer). No path
has been timed yet. Yosys (``read_slang``, ``proc``, ``check``) was run by
hand on the unit and reported no latch and no problem.

11 Clock gating
===============

The unit runs on gate 2 of the block. ``active_o`` is high in every cycle in
which a flop or a payload RAM of the unit can change, and is combinational
from the unit's flops and inputs. It is the OR of the terms below.

* Reset. A reset held from power-up has no falling edge, so it is applied by
  the clock.
* A configuration write, a read request and an R beat, stray beats included.
* A stray count pulse that must fall, and AR valid.
* A read backlog above zero, because the rate counter must count down.
* An outstanding ID. Its beats would open the gate by themselves, so this
  term only keeps the gate open through the read latency.
* A busy buffer. A buffer is busy while any frame entry is in use, which
  covers bursts still to issue, beats still to land, a frame descriptor or
  payload beats the framer has not taken and a read done not yet sent, and
  while a descriptor information, read done or read error pulse must fall.

The payload RAMs are enabled only for a landing beat or a beat read, and
both need a busy buffer. The unit keeps no copy of an R beat, so no stale
copy of an input is read after a closed period.

12 Assertions
=============

The concurrent assertions at the end of the two modules are listed in the
table below. They are compiled when ``SYNTHESIS`` is not defined, and are
clocked by the gated clock.

============================ ======================= =============================================
Assertion                    Module                  Checks
============================ ======================= =============================================
``a_no_overflow``            buffer                  No request to a buffer with every entry in use
``a_reserved_bound``         buffer                  Reserved beats never exceed the buffer size
``a_take_valid``             buffer                  A burst is taken only when offered
``a_beat_frame_valid``       buffer                  A beat belongs to a frame with a burst issued
``a_outstanding_underflow``  buffer                  A burst end has a burst outstanding
``a_write_free_location``    buffer                  A beat never lands on a word not yet read
``a_write_reserved``         buffer                  A beat lands inside its frame's reservation
``a_shrink_issue_frame``     buffer                  Space is returned only by the issuing frame
``a_read_landed``            buffer                  The reader takes landed words only
``a_no_same_address``        buffer                  No read and write of one word in a cycle
``a_quiet_no_beat``          buffer                  No read beat belongs to a probe or parity frame
``a_quiet_no_burst``         buffer                  No burst is offered for a probe or parity frame
``a_quiet_no_done``          buffer                  No read done for a probe or parity frame
``a_fd_stable``              buffer                  Frame descriptor held until taken
``a_beat_stable``            reader                  Egress beat held until taken
``a_single_done``            buffer                  At most one frame completes per cycle
``a_ram_busy``               buffer                  The payload RAM is enabled only while busy
``a_ar_stable``              top                     AR held until accepted
``a_ar_len``                 top                     At most 16 beats per burst
``a_ar_boundary``            top                     No burst crosses a 1 KB boundary
``a_ar_aligned``             top                     Burst addresses are beat aligned
``a_id_free_on_load``        top                     An ID is reused only after its RLAST
``a_id_busy_on_ar``          top                     Every AR has an ID table entry
``a_issued_busy``            top                     A matched beat has a live table entry
``a_rlast_count``            top                     RLAST comes with the burst's last beat
``a_rate_rule``              top                     New-data rate rule
``a_ahead_paced``            top                     A read-ahead retransmit burst is loaded only
                                                     while the horizon is at most 28
``a_lead_room``              top                     A burst of another frame is loaded while a lead
                                                     frame or claim is short of data only with the
                                                     room of section 7.1
``a_lead_pending``           top                     The lead frame's outstanding beats are part of
                                                     the read queue
``a_claim_uncut``            top                     The claiming frame's own bursts are not cut
                                                     while no other frame is a lead frame
``a_one_lead``               top                     At most one lead frame over both ports has
                                                     bursts left to issue
``a_second_start``           top                     A second lead frame starts only with its
                                                     condition
``a_pair_held``              top                     Beside two lead frames only the second one's
                                                     own bursts are loaded
``a_one_event``              top                     One descriptor, read done and error per cycle
``a_parity_to_data``         top                     A parity request goes to the data buffer of its
                                                     port only
``a_port_range``             top                     Read requests name an existing port
``a_active_inputs``          top                     ``active_o`` is high with any input valid
``a_active_buffers``         top                     ``active_o`` is high while a buffer is busy
============================ ======================= =============================================

13 Verification
===============

``make test-dram_rd`` builds ``dv/dram_rd/tb_dram_rd.sv`` with Verilator
(``--assert``) and runs it for seeds 1, 2 and 3. The unit is clocked through
a ``jsn_clock_gate`` enabled by its own ``active_o`` (``TB_UNGATED`` gives it
the free clock and is not part of the target). On the free clock the
testbench checks that ``active_o`` is high with every read request,
configuration write and R beat, and while a payload RAM is enabled. A
second instance of the unit on the free clock takes the same inputs, and
every output of the gated unit, ``active_o`` included, must equal its output
in every cycle (payloads while valid). The assertions of that instance, the
activity assertions included, are evaluated in every cycle. At the end of every test, once
drained, ``active_o`` must fall within 1,000 cycles and no payload RAM may
be enabled, and the share of cycles with the gate open is printed. The testbench has its own
AXI read slave with a memory image of slots (descriptor and payload written
by the testbench), latency between set bounds, random or newest-first order
and beat interleaving between IDs, random ARREADY, error injection on chosen beats
and stray beat injection. Its reference, written from the interface
specification and the rules of this document, predicts each frame's bursts,
frame descriptor, payload beats, descriptor information and read done, and
the two counters. A later burst of a retransmission is checked as it comes,
against the plan of ``S`` beats while the descriptor has not reached the
engine and against the payload after that. It checks the rate rule on each
new-data burst against its own backlog model, and that no new-data burst is
chosen once a retransmission is ready. Descriptor
information is matched to the oldest frame of its stream whose descriptor
has returned. Frame entries are modelled as freed in request order, at most
one per cycle and four cycles after the frame completes, and at the end of
every test without a reset the counts of read dones and of descriptor
information must equal the number of frames that read. A parity frame
carries an address in a region that holds no slot, and an AR there fails
the test. A wire framer model, used where the table says so, takes one
frame at a time per port with retransmissions first, at the framer's
earliest timing (start in the cycle after the previous last beat,
descriptor taken in the cycle after the start, a payload beat every cycle
from the cycle after that), and fails any cycle in a frame without a
payload beat. It holds the port for three beats for a parity frame, the
shortest the framer can send, and takes no beat from the engine for it.
The testbench drives ``seg_bound_i`` with the ``SEGMENT`` that each test
names, as the buffer manager gives it for a ring that holds no packet of a
larger segment.
With ``refill`` set, a port's next 8 KB data frame is requested when the
framer takes a data frame's descriptor. The read channel can be made to carry no beat in one cycle of
every ten. An assertion message, an error or the cycle watchdog ends a run
as failed. The tests are listed in the table below.

=============================== ===============================================================
Test                            Content
=============================== ===============================================================
``lengths``                     Payloads of 1, 63, 64, 65, 127, 128, 129, 8,191 and 8,192 bytes
                                and random, data and retransmissions, each port
``segments_1k_boundaries``      SEGMENT 1, 2, 4, 9, 16 and 128 units, slots in the last three
                                beats of a 1 KB page and at its start, both ports
``fetch_ahead_both_ports``      Three data frames per port read completely while the framers
                                are stopped
``retx_overtakes_fetched_data`` A retransmission passes a fetched 8 KB data frame and a second
                                one waiting for space, then at most one new-data burst goes
                                ahead of each retransmission while data trickles out
``reorder_backpressure``        Latency 8 to 90 cycles, beat interleaving between IDs, ARREADY
                                and framer backpressure, both ports, data and retransmissions
``read_errors``                 As above with errors on the descriptor, in the first burst, in
                                later bursts, on the last payload beat, beyond the payload, and
                                descriptor lengths of 0 and 8,193
``stray_during_traffic``        Stray beats on idle IDs during traffic
``reset_mid_traffic``           Reset with bursts outstanding, a request in the first cycle
                                after reset, pre-reset bursts returned as stray beats
``stray_after_reset``           Stray beats from the first cycle after reset
``throughput``                  Both ports, 8,192-byte payloads, 26-cycle (400 ns) latency, next
                                frame requested when the framer takes a descriptor
``retx_latency``                Request to first retransmit beat, port idle and other port
                                refilling
``probes``                      24 probes on both ports, among retransmissions and data frames
``gap_free_90``                 Wire framer. Four 8 KB retransmissions on an idle port, then
                                both ports refilling 8 KB data frames while 12 8 KB
                                retransmissions arrive, read channel valid on 9 cycles in 10
``gap_free_90_reorder``         Wire framer. Both ports refilling 8 KB data frames while an
                                8 KB retransmission arrives on each port at once, 12 rounds,
                                read data in random order between bursts, read channel valid
                                on 9 cycles in 10
``gap_free_90_newest``          As ``gap_free_90_reorder``, 16 rounds, the second port's
                                retransmission 0 to 120 cycles after the first, and the memory
                                always returns a beat of the burst that became ready last,
                                beats of different IDs interleaved
``port_order``                  Both ports need a new-data burst in one rate gap, 10 rounds,
                                the earlier deadline must be read first
``short_fetch_ahead``           Wire framer. Port 0 with eight 256-byte, then eight 1,500-byte
                                frames fetched ahead, refilled to 60 frames
``split_fetch_ahead``           Seven 256-byte data frames (SEGMENT 4) with the descriptor in
                                the last beat of a 1 KB page, framer stopped, 40-cycle latency.
                                All must be read within 190 cycles, which fails when each
                                frame waits for the descriptor of the frame ahead. It fails
                                (373 cycles) and is a known failure
``parity_mixed``                Eight entries of port 0 filled with data frames and parity
                                frames while its framer is stopped, the data frames read
                                ahead. Then 240 rounds on both ports of runs of 1 to 4 parity
                                frames, probes, retransmissions, data frames and data frames
                                with read errors, with the conditions of
                                ``reorder_backpressure``
``parity_wire``                 Wire framer. Groups of four data frames and two parity frames,
                                1,500 bytes on port 0 and 8,192 bytes on port 1, 160 requests,
                                read channel valid on 9 cycles in 10
``abort_wire``                  Wire framer. 40 pairs on alternate ports of a 5,056-byte data
                                frame with a read error in its first 30 beats and a data frame
                                of 64 to 1,500 bytes behind it, latency 1 to 60 cycles, random
                                order between bursts, read channel valid on 9 cycles in 10
``short_retx_large_segment``    Retransmissions of 1 byte to 2,048 bytes of a stream with
                                SEGMENT 102, slots at a page start, at a page end and inside a
                                page, one at a time, then two at once on each port, then
                                errors beyond the payload in the first and in a later burst
                                and on the payload beat. The descriptor must be presented
                                within 4 cycles of the return of the last payload beat
``early_start``                 Wire framer. Retransmissions of 2,112, 2,560, 4,096, 4,377 and 8,192
                                bytes on an idle port, slots at a page start, inside a page and
                                at a page end, reads in order. Each descriptor must be presented
                                before payload word 31 has returned
``early_start_adversary``       Wire framer. Both ports refilling 8 KB data frames, read channel
                                valid on 9 cycles in 10, 32 rounds of a retransmission of 2,049
                                to 8,192 bytes at any place in a page, at times behind a short
                                retransmission in its area or with a long one on the other port
                                up to 60 cycles later. Newest burst first with beats interleaved
                                in half of the rounds, random order in the others
``both_ports_long``             Wire framer. Two 8 KB retransmissions on idle ports requested in
                                consecutive cycles, 8 rounds, reads in order. The earlier one
                                must be presented within 60 cycles of its request
``short_retx_both_ports``       Wire framer. Retransmissions of 1 to 2,048 bytes of two streams
                                with SEGMENT 110 and 100, one on each port, requested in
                                consecutive cycles, 20 rounds, slots at any place in a page,
                                reads in order. Each first payload beat must be taken within
                                90 cycles of its request. The later frame of a pair misses
                                this (section 14), and the test is a known failure
``long_retx_skew``              Wire framer. Two 8 KB retransmissions on idle ports, the second
                                requested 74 to 124 cycles after the first, 8 rounds, reads in
                                order. Each first payload beat must be taken within 90 cycles
                                of its request. The second one misses this (section 14), and
                                the test is a known failure
``busy_port_order``             Wire framer. An 8 KB data frame in progress on one port, then
                                an 8 KB retransmission on that port and one on the idle port in
                                the next cycle, 8 rounds, reads in order. The idle port's frame
                                must take its first payload beat within 90 cycles of its
                                request
=============================== ===============================================================

All tests but ``split_fetch_ahead``, ``short_retx_both_ports`` and
``long_retx_skew`` pass for seeds 1, 2 and 3, with no
payload beat missing in any test with the wire framer. With the start rule
of the previous release (at most 40 beats outstanding at the start, and no
rule after it) ``gap_free_90_reorder`` missed 16 beats on seed 1 and
``gap_free_90_newest`` missed 42, 87 and 267 beats on seeds 1 to 3.
``abort_wire`` fails on the beat reader that held an aborted frame until all
its bursts had returned.

The figures measured by ``make test-dram_rd`` (seeds 1 to 3, 26-cycle read
latency) are listed in the table below. The first figure is set against the
need of 2 x 10 Gb/s of payload, which is 39 bytes per cycle at 64 MHz.

======================================================== ===================== ===========
Figure                                                   Measured              Need
======================================================== ===================== ===========
Payload throughput, both ports, 8,192-byte payloads      50.9 to 51.4 B/cycle  39 B/cycle
Retransmit latency, port idle, slot at a page start      30 cycles
Retransmit latency, port idle, slot at a page end        31 cycles
Retransmit start, port idle, 8,192 bytes, any slot       61 cycles worst
Retransmit latency, other port refilling, page start     43 to 45 cycles,
                                                         mean 32.6 to 34.5
Retransmit latency, other port refilling, any slot       43 to 45 cycles
Retransmit latency, behind a fetched 8 KB data frame     30 cycles
Retransmit start, port idle, 1 to 2,048 bytes, SEGMENT   1 cycle after the
102, from the return of the last payload beat            beat
Retransmit latency, port idle, 1 to 2,048 bytes,         31 cycles worst
SEGMENT 102
Second of two retransmissions of 24 and 900 bytes at     61 cycles
once, SEGMENT 102, request to first beat
Later of two retransmissions of 1 to 2,048 bytes on      94 to 100 cycles      90 cycles
the two ports, SEGMENT 110 and 100, requested in         worst (missed)
consecutive cycles, request to first beat taken
Two 8,192-byte retransmissions on idle ports requested   56 and 260 to 263
in consecutive cycles, request to start                  cycles worst
Second of two 8,192-byte retransmissions requested 74    170 to 184 cycles     90 cycles
to 124 cycles apart, request to first beat taken         worst (missed)
8,192-byte retransmission of an idle port, requested     70 to 72 cycles       90 cycles
with one of a port sending an 8 KB data frame, request   worst
to first beat taken
8,192-byte retransmission of a port sending an 8 KB      112 to 127 cycles
data frame, requested with one of an idle port, from     worst
the data frame's last beat to its first beat taken
Retransmission through the retransmit area, 8,192 bytes  32.0 B/cycle          32 B/cycle
8,192-byte retransmission, port idle, request to last    313 cycles
beat
8,192-byte retransmission, both ports busy, channel      start 72 to 75
valid 90%, worst                                         cycles, last beat
                                                         516 to 553
8,192-byte retransmissions on both ports at once,        start 320 to 405
random order (``gap_free_90_reorder``), worst            cycles
8,192-byte retransmissions on both ports, newest first   start 362 to 392
(``gap_free_90_newest``), worst                          cycles
Long retransmissions against an adversary                start 342 to 369
(``early_start_adversary``), worst                       cycles
Payload beats missing inside a frame, ``gap_free_90``,   0                     0
``gap_free_90_reorder``, ``gap_free_90_newest``,
``early_start_adversary``, ``parity_wire``
Payload beats on the cycles of port 0, 256-byte frames   0.54 to 0.72
fetched ahead
Payload beats on the cycles of port 0, 1,500-byte        0.958
frames fetched ahead
======================================================== ===================== ===========

Retransmit latency is counted from the cycle the request is presented to the
first cycle a retransmit payload beat is valid, and retransmit start to the
first cycle its frame descriptor is presented. A first beat taken is the
cycle the wire framer takes the frame's first payload beat. The start of
two 8 KB retransmissions at once is that of the later one, which waits for
the first one's last burst (section 7.1). Tests that draw random waits take
them from one random sequence per seed, so a change in an earlier test's
timing changes the sample of a later one. Run alone
(``+only=retx_latency``, seeds 1 to 6), for example, the retransmit latency
with the other port refilling is 40 to 45 cycles worst. A page is the 1 KB that a
burst may not cross, and a slot at a page end has its descriptor in the
page's last beat. With the 16-beat area of the previous release an 8,192-byte
retransmission took about 460 cycles from request to last beat, with gaps,
and passed at 18.1 bytes per cycle.

The payload throughput is below the 60.6 bytes per cycle of the previous
release because a data frame is now offered only once it has fully landed,
and because the rate rule reads new data at no more than 9 beats in 10
cycles.
The short-frame figures count payload beats only, and the wire framer model
leaves two cycles between frames, so the port carries header beats in part
of the remaining cycles.

The retransmit latency target applies to the whole block (64 cycles plus the
read latency from the end of a report to the first beat leaving). The
testbench checks the unit's share against that bound only, for the first
payload beat.

14 Limitations
==============

* The retransmit area has its own 16 macros per port. Placing it in the
  unused half of the data buffer's macros (section 10) is not built.
* A retransmission longer than 32 words starts on its lead or on the early
  rule (section 7.1). The early rule needs words 0 to 23 and a read queue
  short enough for its arithmetic, so with the port idle and 26-cycle reads
  the descriptor of an 8 KB retransmission is presented 56 cycles after the
  request at the earliest. The early rule counts every outstanding beat,
  also beats read beyond the payload, which cannot come ahead of the first
  missing word when they belong to its own burst.
* A retransmission of one port that comes after a retransmission of the
  other port in the port order, and that one may be longer than 32 words,
  reads nothing until that frame has been presented (section 4.3). A short
  retransmission of a stream with a segment bound over 32 units therefore
  holds the other port's retransmissions until its descriptor has returned,
  about 28 cycles. Of two retransmissions of 1 to 2,048 bytes requested in
  consecutive cycles on idle ports (``short_retx_both_ports``), the later
  one sent its first beat up to 100 cycles after its request, beyond the 90
  of the latency target, because its words return behind the first two
  bursts of the earlier frame, which were issued before that frame's length
  was known. Reading the later one
  at once would put its beats among those that the start rules count for
  the earlier frame, which delays an 8 KB retransmission requested first by
  about as many cycles as the later one gains.
* The start rule of the retransmit area rests on an argument with margins
  of a few beats (section 7.1) and on simulation. It has not been proved
  formally.
* While one port's lead frame has bursts left to issue, a long
  retransmission of the other port waits, and once they are issued it
  starts only under the condition of the second lead (section 7.1). On a
  channel that answers in order that condition holds only a few cycles
  before the lead frame's last burst has returned, unless the waiting frame
  has nearly filled its area, and the room rule lets a waiting frame gather
  only a few beats at a time while the lead frame streams. Of two 8 KB
  retransmissions requested together, the later one started up to 405
  cycles after its request (section 13), and one requested 74 to 124 cycles
  after the first took its first beat up to 184 cycles after its request
  (``long_retx_skew``). At
  the top level, in ``make test-top CASE=gap_adv_back_to_back_both``, where
  each port retransmits two adjacent 8 KB packets per round while sending
  8 KB data frames, a retransmission left up to 787 cycles after the end
  of its report (416 on average on port 1), and a long retransmission
  on a port with nothing else to send waited up to 105 cycles
  (``gap_adv_idle_newest``), beyond the 64 + 25.6 cycles of the latency
  target. How much of these waits the framer's order of frames adds was not
  traced. A presented lead frame that its framer has not taken yet
  holds other reads with the streaming margin, which slows the data frames
  of both ports while it waits.
  New-data reads wait while the lead frame is short of data. A lead frame
  whose port the MAC holds keeps the other port's long retransmissions
  waiting for as long as it is held.
* The data buffer frees the entry of a parity frame one cycle after its
  descriptor is taken. The framer must spend at least two cycles on a
  parity frame before it takes the next data frame's descriptor, or that
  frame's first beat is late (section 7.2). The framer's parity frame is at
  least three beats long, and the testbench models exactly that.
* A parity frame takes a data frame entry of its port. The pacer's limit on
  frames fetched ahead must count parity frames, or a request can find all
  eight entries in use (``a_no_overflow``).
* The retransmit area reserves whole bursts. When the first burst of a
  retransmission is cut short at a page end, up to 15 words of the area
  stay unused at the start, and fewer than words 32 to 63 are in flight
  at ``t0``.
* The port order counts only the frame in progress at a port. A port
  whose framer is between frames counts as free even when a data frame is
  presented that the framer takes next, and a port sending a parity frame
  or a probe counts as free. A long retransmission of a port that is
  sending a data frame waits for the idle port's lead frame, so in
  ``busy_port_order`` it took its first beat up to 127 cycles after its
  port's data frame had ended. At the top level, in
  ``make test-top CASE=retx_latency_both_loaded``, the idle port's
  retransmission still left 118 cycles after its report, because its read
  request reached the unit about 15 cycles after the busy port's, whose
  first bursts were then already on the channel. The order is taken afresh
  in every cycle, so a
  port that starts a new frame can pass a claim to the other port before
  the claiming frame is presented.
* Retransmit bursts of the two ports go by the port order, a lead or
  claiming frame first, not by deadline. A long retransmission that streams
  through its area is read ahead of one of the other port.
* When the first burst of a data frame's slot starts in the last beat of
  a 1 KB page, it holds the descriptor only and the payload waits for a
  second round trip. Data frames are fetched ahead, so this costs no
  latency at the port. Retransmissions read ahead (section 4.1).
* A frame that needs a later burst holds back the first bursts of the frames
  behind it in its buffer until its descriptor has returned.
* Before its length is known a retransmission reads its first burst and the
  later bursts that the pacing of section 4.3 lets through before the
  descriptor returns, about 32 beats with 26-cycle reads. A short one of a
  stream with a large segment bound discards those beyond its payload, and
  on a read channel that returns bursts in order the next retransmission
  gets its data only behind them. Of two short retransmissions requested
  together in ``short_retx_large_segment``, the second sent its first beat
  61 cycles after its request.
* Read data of a pre-reset burst that arrives after its ID has been reused
  is taken as the new burst's data (section 8).
* Static timing and synthesis have not been run on this unit yet.
