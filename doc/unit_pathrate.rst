==========================================
Path rate controller (``jsn_pathrate``)
==========================================

1 Design
========

The path rate controller keeps, for every path, a token bucket, a retransmit
share and the path's current token rate ``RATE_NOW``. The buckets refill at
``RATE_NOW``, and the share at ``RATE_NOW`` times ``RETX_FRACTION``. A
``RATE`` write sets ``RATE_NOW`` directly. The rate law of section 8.4 of the
interface specification then moves it with every report sample of the path:
it keeps a smoothed round-trip time ``SRTT``, lowers the rate by a fraction
when the report shows loss or the path's delay grows too large, and
otherwise raises it by a fixed step, within a floor and a ceiling. A change
is held off for one ``SRTT`` after the previous one.

The unit is split into the two modules in the table below.

====================== ===========================================================
Module                 Content
====================== ===========================================================
``jsn_pathrate``       Address decode, ``PORT``, ``DEPTH``, ``RETX_FRACTION``, debit
                       queues, bucket pipeline, outputs and ``RATE_DECREASE``
``jsn_pathrate_law``   Law registers, ``RATE_NOW``, ``SRTT``, hold-off state and the
                       three-stage law pipeline
====================== ===========================================================

The buckets, their four-stage pipeline, the charges and the reservations are
described in section 6 of the pacer datasheet (``unit_pacer.rst``), and the
holds of retransmissions and probes in section 6.4 there. Every
multiplication uses ``RATE_NOW``, and a new ``RATE_NOW`` from the law marks
the path's share rate for recomputation in the same way as a ``RATE``
write.

The bytes of every path bucket less its holds and debits are registered
(``available``, 18 bits per path, saturating), so ``path_tokens_o`` trails
the level by one cycle and a charge shows in it six cycles after it is
sent. A claim of the retransmit scheduler is subtracted from the register
output in its own cycle and enters the register with it, because its hold
is set only in the next cycle. ``retx_tokens_o`` is taken from the share
levels directly.

2 Ports
=======

The ports are listed in the table below. Types are those of ``jsn_pkg``, and
directions are seen from the unit. The unit takes ``Cfg`` and the type
parameters ``path_debit_t`` and ``rate_sample_t``.

=========================== === ======================== =================================================
Port                        Dir Type                     Function
=========================== === ======================== =================================================
``clk``, ``rst_n``          in  logic                    Clock and asynchronous reset
``time_i``                  in  ``time_t``               Cycle counter only
``cfg_wr_valid_i``          in  logic                    Configuration bus
``cfg_wr_i``                in  ``cfg_write_t``          Path registers at offsets 0x00 to 0x24
``charge_valid_i``          in  logic                    Data or parity charge from the pacer
``charge_i``                in  ``path_debit_t``         Path and bytes
``retx_charge_valid_i``     in  logic                    Retransmit or probe granted
``retx_charge_i``           in  ``path_debit_t``         Path and bytes, charged to the share
``retx_claim_valid_i``      in  logic                    Retransmit or probe budget checked, one cycle later
``retx_claim_i``            in  ``path_debit_t``         Path and bytes, held on the path bucket
``retx_release_i``          in  ``[ports]``              Check of the port that granted nothing
``depart_valid_i``          in  ``[ports]``              First beat of a frame accepted
``depart_i``                in  ``depart_t [ports]``     Kind and path of that frame
``rate_sample_valid_i``     in  logic                    One report sample, at least 3 cycles apart
``rate_sample_i``           in  ``rate_sample_t``        Path, loss fraction, RTT and take time
``path_port_o``             out ``[paths][1]``           ``PORT`` of every path
``path_tokens_o``           out ``[paths][17]``          Whole bytes in every path bucket, less the holds
                                                         and a claim of the cycle (section 1)
``retx_tokens_o``           out ``[paths][14]``          Whole bytes in every retransmit share
``path_rate_o``             out ``[paths][32]``          ``RATE_NOW`` of every path, 8.24
``path_srtt_o``             out ``[paths][32]``          ``SRTT`` of every path, nanoseconds
``count_o``                 out ``count_pulse_t``        ``RATE_DECREASE`` only
``active_o``                out logic                    Activity, enable of the unit's clock gate
``stat_decrease_valid_o``   out logic                    Statistics pulse of a rate decrease
``stat_decrease_path_o``    out ``[5]``                  Path of that decrease
=========================== === ======================== =================================================

``stat_decrease_valid_o`` is the ``RATE_DECREASE`` pulse itself, so the two
are high in exactly the same cycles, and ``stat_decrease_path_o`` is
registered beside it from the sample's path.

A sample whose path is not below ``Cfg.num_paths`` is ignored. The
retransmit scheduler sends one sample for each report it takes whose echoed
departure time is not zero, with ``rtt`` and ``take_time`` from the low word
of the time of day in the cycle it takes the report.

3 Registers and state
=====================

The law keeps the per-path flops in the table below. All of them reset to
zero. The register unit keeps its own copy of the writable registers for
read-back, and reads ``RATE_NOW`` and ``SRTT`` from ``path_rate_o`` and
``path_srtt_o``.

=============== ====== ======================================================
Name            Bits   Content
=============== ====== ======================================================
``FLOOR``       32     Write data, 8.24
``CEILING``     32     Write data, 8.24
``LOSS_LIMIT``  16     Bits 15:0 of the write data
``RTT_LIMIT``   32     Write data, nanoseconds
``STEP``        32     Write data, 8.24
``n``           4      Bits 3:0 of a ``SHIFT`` write
``g``           4      Bits 11:8 of a ``SHIFT`` write
``RATE_NOW``    32     Set by a ``RATE`` write and by the law
``SRTT``        32     Set by every sample of the path
have sample     1      Set by the first sample of the path
last change     32     Take time of the path's last change by the law
changed         1      Set by the first change of the path by the law
=============== ====== ======================================================

A ``g`` above 8 is kept and used as a shift like any other value. Writes to
offsets 0x28 and 0x2C, and to offsets from 0x30, change nothing.

4 Rate law
==========

4.1 Pipeline
------------

A sample passes through the three stages in the table below. The sample's
``RATE_NOW``, ``SRTT`` and count pulse show on the outputs in the third cycle
after the cycle in which ``rate_sample_valid_i`` is high. A new share rate
follows through the bucket pipeline a few cycles later, when no charge is
waiting.

====== ====================================================================================
Stage  Work
====== ====================================================================================
1      Sample registered (``sample``), with its path decoded into eight one-hot copies
       (``sample_select``), one for each group of fields
2      Path select of every register and state bit through the copies, loss compare, time
       since the last change, signed 33-bit difference ``sample - SRTT``,
       ``SRTT + (difference >>> g)``, both candidate rates ``RATE_NOW - (RATE_NOW >> n)``
       and ``RATE_NOW + STEP`` (saturated at 2^32 - 1), both candidates clamped to
       ``FLOOR`` and ``CEILING`` (registered into ``result``)
3      Hold-off compare, RTT compare, choice of the candidate, write-back and count pulse
====== ====================================================================================

A first sample of a path enters stage 2 with an old ``SRTT`` and a gain of
zero, so the sum gives the sample itself. The sum always lies between the old
``SRTT`` and the sample, so it fits in 32 bits.

Stage 3 writes the new ``SRTT`` and sets the have-sample flag for every
sample. The change is applied when ``n`` is not zero and the path is not held
off, that is, when the path has never changed or the time since its last
change is at least the new ``SRTT``. Then the take time becomes the last
change, the changed flag is set, ``RATE_NOW`` takes the decreased candidate
when the loss fraction is above ``LOSS_LIMIT`` or ``RTT_LIMIT`` is not zero
and the new ``SRTT`` is above it, and the increased candidate otherwise. The
decrease pulses ``RATE_DECREASE`` on ``count_o`` in the next cycle, also when
the clamp gives back the old rate. ``RATE_NOW`` is loaded only when its value
changes against the rate read in stage 2, and only then is the share rate
recomputed.

4.2 Clamp
---------

The clamp gives ``CEILING`` when the value is above it, or when the value is
below ``FLOOR`` and ``FLOOR`` is above ``CEILING``. Otherwise it gives
``FLOOR`` for a value below ``FLOOR`` and the value itself in every other
case. The ceiling therefore wins whenever the two limits cross.

4.3 Throughput
--------------

Stages 1 and 2 hold one sample each, and two samples of one path must not
overlap, so samples must be at least 3 cycles apart (``a_sample_spacing``).
The retransmit scheduler sends one sample per report it takes, and never
two less than 3 cycles apart. No sample is stalled or dropped.

5 Requests that meet
====================

Every sample uses the registers and state of its path as they stand in the
cycle in which it arrives. It reads them one cycle later, in stage 2. The
registers ``FLOOR`` to ``SHIFT`` are written one cycle after their write
request, so stage 2 sees exactly the writes made before the sample's cycle.
Samples are at least 3 cycles apart, so no write-back of the law falls
between the two cycles, and a ``RATE`` write in the sample's cycle is
flagged as below. The order of a sample and a write of the same path is
given in the table below.

========================================================== ==========================================================
Requests                                                   Outcome
========================================================== ==========================================================
Write of any path register before the sample's cycle       The sample uses the written value
Write of ``FLOOR`` to ``SHIFT`` in the sample's cycle      The sample uses the old value. The write takes effect for
or up to two cycles later                                  the next sample.
``RATE`` write in the sample's cycle or up to two cycles   Ordered after the sample. The sample still writes ``SRTT``,
later                                                      the last change and the count, and ``RATE_NOW`` keeps the
                                                           written value. A later sample starts from it.
``RATE`` write of another path while a sample is in flight Both take effect
``RATE`` write and a hold-off                              The write does not start a hold-off, and a path still held
                                                           off keeps the written value
Reset with a sample in flight                              The sample is lost and every path returns to reset values
========================================================== ==========================================================

The write-back takes place two cycles after the sample's cycle. A ``RATE``
write of the sample's path in any of these three cycles sets a flag carried
by the sample, and the write-back of a flagged sample leaves ``RATE_NOW``
alone. The written value is therefore never overwritten by a result computed
from the older rate.

6 Reset
=======

Reset clears every register and state flop of the law, the pipeline valid
flags and the count pulse. A path's first sample after reset sets ``SRTT``
to its RTT, and its first change is not held off.

7 Clock gating
==============

The unit runs on gate 4 of the block. ``active_o`` is high in every cycle in
which a flop of the unit can change, and is combinational from the unit's
flops and inputs. It is the OR of the terms below.

* Reset, and the first cycle after it, in which the debit queues raise their
  ready. A reset held from power-up has no falling edge, so it is applied by
  the clock.
* A configuration write, a charge, a retransmit charge and a rate sample,
  whatever their content.
* An entry in a debit queue, a share rate marked for recomputation, a valid
  bucket pipeline stage, a sample in the law pipeline, a law register write
  still to land, and a share recomputation or ``RATE_DECREASE`` pulse that
  must fall.
* A level write, claim, release or departure of the previous cycle, which
  the token register must still take (``tokens_stale``).
* A bucket that is not full and can gain tokens.

The bucket outputs are flops and hold while the gate is closed. A bucket
below its depth keeps the gate open until the refresh scan has filled it, so
the refill of an open gate is never replaced by one computed after a closed
period. A bucket is full only at the depth in force, so a ``DEPTH`` write
reopens the gate for it. A full bucket needs no refresh, because its next
operation caps the refill at the depth whatever the elapsed time. The
refresh scan stops with the gate and resumes at the bucket where it
stopped, which changes only the order of later refreshes.

A bucket below its depth at a rate of zero (a path with no ``RATE``, or a
share with a ``RETX_FRACTION`` of 0) cannot gain tokens, and after one
refresh at that rate it no longer holds the gate open. Its time stamp may
then be older than a closed period. The first operation of such a bucket at
a new rate therefore counts at most one refresh round (2 x paths cycles) of
elapsed time, which is what the refresh scan of an open gate would have left.
The unit reads ``time_i.cycle`` live and copies no other unit's output.

8 Verification
==============

The testbench ``dv/pathrate/tb_pathrate.sv`` drives ``jsn_pathrate`` with
configuration writes and samples, and compares it with the rate model
``jsn_tlm_rate_pkg`` (``dv/tlm/jsn_tlm_rate_pkg.sv``), which is written from
the interface specification. Every stimulus is applied to the model in the
order of section 5. Three cycles after every sample, ``path_rate_o`` and
``path_srtt_o`` of every path are compared with the model, and one cycle
later the number of ``RATE_DECREASE`` pulses. Any other bit of ``count_o``
fails the run. Every ``stat_decrease_valid_o`` pulse must come with a
``RATE_DECREASE`` pulse and carry the path of the oldest decrease of the
model not yet seen, and every decrease of the model must have its pulse by
the end of the run.

The unit is clocked through a ``jsn_clock_gate`` enabled by its own
``active_o`` (``TB_UNGATED`` gives it the free clock and is not part of the
target). On the free clock the testbench checks that ``active_o`` is high
with every sample and configuration write, and prints the share of cycles
with the gate open. A second instance of the unit on the free clock takes
the same inputs, and ``path_port_o``, ``path_rate_o``, ``path_srtt_o``,
``count_o`` and the statistics outputs of the gated unit must equal its
outputs in every cycle. The token outputs are not compared, because the
refresh scan stops while the gate is closed and resumes at another bucket,
so the two instances refresh in a different order. ``bucket`` and ``idle``
check the refill of the gated unit against the rate instead. The assertions
of the second instance, the activity assertions included, are evaluated in
every cycle. The runs of ``make test-pathrate`` are listed in the table
below. The full configuration (32 paths) is used unless noted.

================= ========================================================================
Run               Case
================= ========================================================================
``loss``          Loss above, at and below ``LOSS_LIMIT``, limits of 0xFFFF and above 16 bits
``rtt``           Rising RTT through ``RTT_LIMIT``, a limit of 0, ``SRTT`` at the limit
``holdoff``       Hold-off against the new ``SRTT``, a path never changed, a ``RATE`` write
                  in the hold-off, take times wrapping through 2^32
``floor``         Decreases to ``FLOOR``, rates of 0, 1 and 3, n of 15
``ceiling``       Increases to ``CEILING``, saturation at 2^32 - 1, a rate above the ceiling
``inverted``      ``CEILING`` below ``FLOOR``
``noshift``       n of 0 with loss and RTT over the limits, then n of 1
``gain``          g of 0, 1 and 8 with positive and negative differences, first sample
``ratewrite``     ``RATE`` writes between samples, from 2 cycles before to 4 cycles after a
                  sample, writes of other registers and of another path in flight, writes
                  of read-only and unmapped offsets
``spacing``       Two samples of one path 3, 4 and 5 cycles apart
``bucket``        Refill of bucket and share over 1,000 cycles at ``RATE``, after a decrease
                  and after an increase, within one refresh round (2 x paths + 8 cycles)
``idle``          Buckets of 256 bytes that fill, a share and a path at a rate of 0, then
                  no open cycle in 1,000 idle cycles, then a ``RATE`` written while the
                  gate is closed refills within one refresh round over 1,000 cycles
``reset``         Random traffic with resets 1 to 3 cycles after a sample and a ``RATE`` write
``random-1``,     Random registers and samples, mostly on four paths, random writes in
``random-2``      every cycle including the cycles of samples in flight
``wrap``          As ``random``, with take times starting 65,536 ns below 2^32
``random-small``  As ``random`` in the reduced configuration (4 paths), with samples of
                  paths 4 to 31
``charge``        400,000 cycles of frames on path 5 (port 1, 2 bytes per cycle, depth
                  3,000, share of one half, bucket full at the start) from a stand-in
                  pacer, retransmit scheduler and port: data frames of up to 1,500
                  bytes picked against the tokens less the reservations, half of them
                  of 1,500 bytes, 10 % of them lost and retransmitted at 1,500
                  bytes, probes of 66 bytes, each claimed at its check and answered one
                  cycle later, one answer in ten granting nothing. A monitor bucket of
                  the path's ``RATE`` and ``DEPTH`` takes every departure and must
                  never fall below minus one cycle of the rate.
``charge_late``   As ``charge``, with answers 1 to 60 cycles after the check
================= ========================================================================

In ``make test-pathrate`` the monitor bucket came within 79 bytes
(``charge``) and 91 bytes (``charge_late``) of the bound and never below it.
The plusarg ``+CLAIM_AT_ANSWER`` sends each claim with its answer instead
of at the check. It is not part of the target. Run by hand with
``charge_late`` and seed 25, it exceeded the bound by 1,231 bytes, which
shows what the claim prevents.

The random runs fail unless they reach each of these cases at least once:
decrease, increase, hold-off, floor, ceiling, crossed limits, n of 0 and a
``RATE`` write to a path with a sample in flight. The counts are printed in
each log.

The bucket pipeline is also exercised by ``make test-pacer`` and by the
top-level tests, which are owned by those units.

9 Assertions
============

The unit checks the properties in the table below in simulation.

============================== ==================================================================
Assertion                      Property
============================== ==================================================================
``a_charge_fifo_space``,       Charge and retransmit queues never overflow
``a_retx_fifo_space``
``a_level_capped``             Level never above the depth after an update
``a_hold_single``              No claim on a port whose hold is still open
``a_hold_release``             A release only for a port with a hold
``a_hold_departure``           A retransmit or probe departure only for a port with a hold on
                               its path and no debit still waiting
``a_sample_spacing``           No sample while another is in stage 1 or 2
``a_rate_below_ceiling``       Both clamped candidates at most ``CEILING``
``a_rate_above_floor``         Both clamped candidates at least ``FLOOR`` when ``FLOOR`` is at
                               most ``CEILING``
``a_srtt_between``             New ``SRTT`` between the old value and the sample
``a_load_only_on_change``      ``RATE_NOW`` loaded by the law only for a change that applies
``a_rate_set_one_hot``         At most one share recomputation requested per cycle
``a_active_inputs``            ``active_o`` is high with any input valid
``a_active_refresh``           ``active_o`` is high while a refresh can add tokens
============================== ==================================================================

The assertions are clocked by the gated clock, so they sample only cycles in
which the gate is open.

10 Storage
==========

The per-path state is kept in flops, 8,992 bits in ``jsn_pathrate`` and
8,000 in the law at full size. No single array exceeds 4,096 bits, and none
is moved behind a RAM wrapper, for the reasons in the table below.

=============================== ====== ==============================================================
State                           Bits   Reason to stay in flops
=============================== ====== ==============================================================
Bucket levels (``level``)       3,712  Every level is read in every cycle for the token register and
                                       ``retx_tokens_o``
Token register (``available``)  576    Shown for every path on ``path_tokens_o``
``RATE_NOW``                    1,024  Read for every path in every cycle by the activity term and
                                       by the pacer through ``path_rate_o``
``SRTT``                        1,024  Shown for every path on ``path_srtt_o``
Time stamps (``last``)          2,048  Read and written for the same bucket in stage 1 of one
                                       operation
``DEPTH``                       1,024  Read in stage 2 and by the full flag of stage 4 in one cycle
Law registers, ``retx_rate``,   7,424  Read once per sample or operation, but 32 entries fill an
``RETX_FRACTION``, last change         eighth of the shallowest two-port macro, so the fields would
                                       take five or more 256 x 32 macros (481,335 um2) against about
                                       70 um2 per flop with its load enable. A write can also meet a
                                       sample read of the same path in one cycle, which a two-port
                                       macro leaves undefined.
=============================== ====== ==============================================================

The level of the selected bucket is registered after its 64-way select in
stage 3, and an update of the same bucket in stage 4 is forwarded into that
register, so the select and the refill adder sit in different cycles. The
select is an AND-OR of the levels with a one-hot register of the bucket
(``stage3_bucket``), loaded from stage 2, so each of its flops drives the
58 bits of one level only.

11 Timing
=========

The results of ``make synth-unit UNIT=jsn_pathrate`` at full size are given
in the table below, after buffering at the slow corner
(``synthesis.rst`` section 3.3).

======= ======= ======= ========== ========== ========= =========================================
Commit  Cells   Flops   WNS (ns)   TNS (ns)   Failing   Worst group
======= ======= ======= ========== ========== ========= =========================================
4685c13 189,621 17,809  -17.098    -4,037.2   622       ``rate_sample_i`` to the law's ``entry``
873d343 215,118 18,468  -2.144     -134.0     163       ``retx_claim_i`` to ``path_tokens_o``
======= ======= ======= ========== ========== ========= =========================================

On 873d343 the sample's path reaches only a decoder, and the level select
and the token outputs start at registers. The failing endpoints left are
those of the claim, which passes a 15-bit subtraction on the way to
``path_tokens_o`` (56 endpoints, -2.144 ns) and a 34-bit subtraction on the
way into the token register (103 endpoints, -1.054 ns), and the depth less
the debit of stage 2 (``ceiling_less``, 4 endpoints, -0.683 ns), which
follows the 32-way depth select.

12 Open points
==============

The points below are known and not resolved.

* The unit misses timing on its own by 2.144 ns after buffering, on the
  claim paths and ``ceiling_less`` of section 11.
* The claim of the retransmit scheduler still passes from its register
  through the subtraction of this unit into the eligible compare and the
  remainders of the pacer, and from there into the budget compare of
  ``jsn_retx``, in one cycle. No run times that path whole. The levels and
  holds now reach ``path_tokens_o`` only through the token register.
