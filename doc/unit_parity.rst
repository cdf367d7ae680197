=======================================
jsn_parity parity encoder
=======================================

1 Design
========

``jsn_parity`` computes the Reed-Solomon parity frames of one egress port.
Every data beat of a parity-enabled first departure is multiplied by the
coefficients of its frame's position in the group and XOR-accumulated into
the group's context. When the group closes, each parity row is streamed to the
framer together with its UDP payload checksum. One instance is placed in
each port's ``jsn_framer``, inside ``jsn_framer_parity``, which feeds it
from the frames being sent and turns its rows into parity frames
(``unit_framer.rst``, section 9).

The unit is ``jsn_parity`` with ``jsn_parity_lanes`` (128 instances of the
multiplier ``jsn_gf_mul``) and ``jsn_parity_readout`` below it. Types are in
``jsn_parity_pkg`` and the coefficients in the generated
``jsn_parity_coeff_pkg``. The datapath is shown below, with the cycle of each
step counted from the cycle a beat is taken.

.. code-block:: text

   acc_i --> mask, coefficient lookup --> input register (0)
                                             |
                     RAM read (1) <----------+----> 32 x 4 multipliers (1)
                          |                               |
                          v                               v
              old word (2), zero past length  XOR  product register (2)
                          |                               |
                          +------------> new word --------+--> RAM write (2)
                                            |
                      checksum trees (3, 4) <--+--> row checksum (end of 4)

   rd_req_i --> readout sequencer --> RAM read (idle cycles) --> FIFO --> rd_beat_o

2 Code
======

The code is systematic Reed-Solomon over GF(2^8) with the primitive
polynomial x^8+x^4+x^3+x^2+1 (0x11d) and generator roots alpha^0 to
alpha^(r-1), as reedsolo encodes with ``prim=0x11d`` and ``fcr=0``. The data
symbol of frame i of a group (0-based, i < k) is the coefficient of
x^(k-1-i), with k up to 32 and r up to 4. Parity row p (0 <= p < r) is the
reedsolo parity symbol p, in the order reedsolo appends them, and equals

  P_p = sum over i of c(r, p, k-1-i) * D_i

where c(r, p, e) is the coefficient of x^(r-1-p) in x^(e+r) mod g_r(x) and
g_r(x) is the product of (x - alpha^j) for j < r. A short group is encoded as
if its missing frames were zero. Frames of different lengths are zero-padded
to the longest one, so the parity rows are as long as the longest payload.
The definition agrees with reedsolo's ``rs_encode_msg`` for every k from 1
to 32 and r from 1 to 4 (``check_coeff.py``, eight random messages each).

The 320 coefficients are the only generated RTL. ``dv/parity/gen_coeff.py``
writes ``rtl/core/jsn_parity_coeff_pkg.sv`` with the array
``ParityCoeff[r-1][p][e]`` (zero for p >= r), and ``make test-parity``
checks that the committed file matches the script.

The same code protects the 16-byte metadata block of every frame (sequence
number, sample time, payload length, index and flags). Its parity is kept
apart from the payload parity and is sent ahead of it.

3 Ports
=======

The ports are listed in the table below. ``jsn_pkg`` types are used for the
widths, and the request and beat types are parameters.

===================== ===== ======================== ==========================================
Port                  Dir   Type                     Function
===================== ===== ======================== ==========================================
``clk``               in    logic                    Clock
``rst_n``             in    logic                    Asynchronous reset, active low
``acc_valid_i``       in    logic                    Accumulate beat
``acc_ready_o``       out   logic
``acc_i``             in    ``parity_acc_t``
``clear_valid_i``     in    logic                    Context clear at group start
``clear_ready_o``     out   logic
``clear_ctx_i``       in    ``CtxW`` bits
``rd_req_valid_i``    in    logic                    Row readout request
``rd_req_ready_o``    out   logic
``rd_req_i``          in    ``parity_rd_req_t``      Context and row
``rd_beat_valid_o``   out   logic                    Row beats
``rd_beat_ready_i``   in    logic
``rd_beat_o``         out   ``egress_beat_t``        ``aborted`` is always low
``row_csum_o``        out   ``CsumW`` bits           Checksum of the row being read
``row_length_o``      out   ``LenW`` bits            Payload length of the row being read
``active_o``          out   logic                    Clock request, part of the framer's gate
===================== ===== ======================== ==========================================

The parameters are listed in the table below.

============= ================================ ===========================================
Parameter     Default                          Function
============= ================================ ===========================================
``Cfg``       ``JsnCfgDefault``                ``num_parity_ctx`` contexts (32 full, 4 reduced)
``acc_t``     ``jsn_parity_pkg::parity_acc_t`` Accumulate beat
``rd_req_t``  ``parity_rd_req_t``              Readout request
``rd_beat_t`` ``jsn_pkg::egress_beat_t``       Readout beat
============= ================================ ===========================================

The fields of ``parity_acc_t`` are given in the table below.

========= ================= ===================================================================
Field     Width             Meaning
========= ================= ===================================================================
``ctx``   ``CtxW``          Context of the group, below ``Cfg.num_parity_ctx``
``kind``  1                 ``ParityMeta`` for the metadata block, ``ParityPayload`` for a beat
``index`` ``GroupIndexW``   Frame index i in the group, below k
``k``     ``KW``            Data frames of the group, 1 to 32
``r``     ``RW``            Parity rows of the group, 1 to 4, the same for every beat of a group
``beat``  8                 Payload beat offset in 32-byte beats, 0 for metadata
``last``  1                 Last payload beat of the frame
``data``  256               Payload bytes (byte n in bits 8n+7:8n), or metadata in bits 127:0
``keep``  32                Valid payload bytes. Full except on the last beat. Ignored for metadata
========= ================= ===================================================================

4 Multiplier
============

``jsn_gf_mul`` is the two-step multiplier of "Research Problem: Fully
Parallel Multipliers for GF(2^m)" (F. Rodríguez Henríquez), section
"2^k n-bit Karatsuba Multipliers" with m = 8, r = 2 and n = 4. The operands
are split into 4-bit halves, and the low, high and mixed products are formed
by the classical 4x4 method. Their combination gives the 15-bit polynomial
product, which is then reduced modulo 0x11d by fixed XOR columns. The
structure is written as explicit AND and XOR terms.

The gate counts reported by Yosys (``read_slang``, ``synth -top jsn_gf_mul
-flatten``, ``stat``) are given in the table below, measured by ``make
gates-gf-mul``. Without ABC the counts are exactly those of the reference
table for the product (48 AND, 55 XOR) plus 28 XOR for the reduction. ABC
shares terms of the reduction and trades some gates for their inverted forms.

=================== ===== ====== ====== ======= =======
Flow                AND   NAND   XOR    XNOR    Total
=================== ===== ====== ====== ======= =======
``synth -noabc``    48    0      83     0       131
``synth``           37    13     12     62      124
=================== ===== ====== ====== ======= =======

5 Context store
===============

A context holds the four parity rows of one group. Each payload row is
8,192 bytes, 256 beats of 32 bytes. Every row has its own pair of
single-port RAMs (``jsn_ram_sp``), one for the even beats and one for the odd
beats of all contexts, each 256 bits wide and ``num_parity_ctx`` x 128 words
deep (4,096 words at full size). A port therefore holds 1 MB of payload
parity at full size. The metadata parity of all rows of a context is one
512-bit word of a separate RAM of ``num_parity_ctx`` words, written under a
bit mask per row.

Accumulation is a read-modify-write. A beat reads its RAM word in cycle 1 and
writes it back in cycle 2. The even and odd banks were chosen over a
double-width word because a frame can end on either beat parity. With a
double-width word, a frame ending on an even beat would still owe a write
when the next frame's first beat reads. With two banks, consecutive beats of
a frame alternate between them, and the metadata block that opens every
frame uses the metadata RAM. No RAM is therefore read in two consecutive
cycles, and the write-back of every beat takes the cycle in between.

If a beat would read the RAM that the previous beat writes back in the same
cycle, ``acc_ready_o`` is held low for one cycle. This happens only when the
beat order below is broken, for example two metadata blocks in a row.

The context state is kept in flops. It is listed in the table below.

================= ============= ====================================================================
State             Width         Meaning
================= ============= ====================================================================
``length_q``      ``LenW``      Longest payload accumulated in the group, in bytes
``meta_valid_q``  1             A metadata block has been accumulated
``rows_q``        ``RW``        r of the group
``csum_q``        4 x 16        Row checksums
================= ============= ====================================================================

6 Accumulation
==============

6.1 Beat order
--------------

Every frame is given as its metadata block followed by its payload beats
at offsets 0, 1, 2 and on, with the last beat marked by ``last`` and a
``keep`` that is a run of bytes from byte 0. Frames of different contexts
can follow each other in any order, and idle cycles are allowed anywhere.
With this order one beat is taken every cycle and ``acc_ready_o`` stays high.

6.2 Pipeline
------------

The cycles of a beat are listed in the table below.

======= ======================================================================================
Cycle   Step
======= ======================================================================================
0       Bytes outside ``keep`` (and bytes 16 to 31 of a metadata beat) masked to zero. The
        coefficients c(r, p, k-1-i) looked up for the four rows (zero for p >= r). Both
        registered.
1       RAM read of the word, for the rows below r only. The old word is marked valid when the
        beat lies inside the context's length (or the metadata block has been written). The
        products of 32 lanes by 4 rows are formed and registered. The length grows at the
        last beat of a frame to 32 x ``beat`` plus the bytes of ``keep``.
2       New word = old word XOR product, with the old word taken as zero when not valid.
        Written back to the same RAM. New and old words go to the checksum trees.
3, 4    Checksum trees. The row checksums of the context are updated at the end of cycle 4.
======= ======================================================================================

Because the length grows only at a frame's last beat, the beats of a frame
are compared with the length of the frames before it. A word beyond the
length is replaced rather than XORed, so the stale contents left by an
earlier group are never seen and no clearing pass is needed. Bytes past a
frame's length are zero in its input, so the bytes of a row past the row
length read as zero.

The input registers load only when a beat is taken, so the multipliers do
not toggle between beats. Rows at or above r are neither read nor written.

6.3 Row checksums
-----------------

Each row keeps the ones'-complement sum of its bytes as big-endian 16-bit
words, metadata parity first. Every write adds the 16 new words and the
complements of the 16 old words through a 32-word ``jsn_csum_tree``, and the
result is added to the context's checksum. The sum is therefore ready when
the group closes, and the framer only adds the header words and complements
it. Zero can be held as either 0x0000 or 0xFFFF.

7 Readout
=========

A request names a context and a row. It is taken when no readout is active
and none of the context's beats is still in the accumulation pipeline or the
checksum trees. ``row_csum_o`` and ``row_length_o`` are registered when the
request is taken and held until the last beat leaves.

The row is sent as a metadata beat (metadata parity in bytes 0 to 15,
``keep`` of 0x0000FFFF) followed by ceil(length / 32) payload beats, the last
of them with ``keep`` covering the bytes below the row length and ``last``
set. A context that was cleared or never written gives the metadata beat
alone, with zero data and ``last`` set. A row at or above the group's r reads
as zero.

Readout takes a RAM only in a cycle when the accumulation neither reads nor
writes it, so the accumulation never waits. A read is issued only while the
four-entry output FIFO has room for it and the read still in flight. The
first beat appears three cycles after the request is taken, and beats then
follow one per cycle while ``rd_beat_ready_i`` is high and the RAMs are idle.
While another context accumulates at one beat per cycle, the payload banks
are busy every cycle and the readout waits.

The context is free once its rows have been read. The owner clears it at
the start of its next group.

8 Clear and reset
=================

A clear sets the context's length, metadata flag, r and checksums to zero in
one cycle. ``clear_ready_o`` is low while beats of the context are in the
pipeline or the context is being read out. The RAM contents are not touched.

Reset clears all context state, the pipeline valids and the readout. After a
reset in mid-group every context reads as empty, and the stale RAM contents
are hidden by the length rule.

9 Clock gating
==============

The unit shares the gated clock of its framer, and ``active_o`` is one term
of the framer's request (``unit_framer.rst``, section 12). It is
combinational from the inputs and the flops of the unit, and it is high
while an accumulate beat, a clear or a readout request is presented, while
stage 1 or 2 holds a beat, while a row checksum update is on its way
(``CsumLatency`` cycles after the write-back), while the readout has a read
to issue or a read in flight, and in a cycle in which a readout beat is
taken. A readout whose remaining beats fill its FIFO waits for the framer
with the clock stopped.

Every RAM enable comes from stage 1, stage 2 or a readout read granted in
that cycle, so no RAM is enabled while ``active_o`` is low. The multiplier
inputs load only when a beat is taken, and the checksum trees register their
words only with a valid write-back, so neither toggles while no beat
passes. The testbench clocks the unit through ``jsn_clock_gate`` enabled by
``active_o`` alone.

10 Assertions
=============

The assertions at the end of ``jsn_parity`` and ``jsn_parity_readout`` are
listed in the table below.

===================== =========================================================================
Assertion             Checks
===================== =========================================================================
``a_acc_held``        A waiting accumulate beat stays valid and unchanged
``a_clear_held``      A waiting clear stays valid and unchanged
``a_rd_req_held``     A waiting readout request stays valid and unchanged
``a_ctx_range``       Contexts of beats, clears and requests are below ``num_parity_ctx``
``a_code_range``      1 <= r <= 4, 1 <= k <= 32, index < k
``a_keep_shape``      Payload ``keep`` is a run from byte 0, full except on the last beat
``a_rows_fixed``      r does not change within a group
``a_ram_free``        The beats in cycles 1 and 2 never use the same RAM
``a_readout_alone``   No beat is accumulated into the context being read out
``a_clear_request``   A clear and a readout request of one context are not taken together
``a_beat_held``       A waiting readout beat stays unchanged
``a_push_room``       The readout FIFO has room for every read
``a_no_beat_idle``    No readout beat outside a readout
``a_count_range``     No more reads than beats in the row
``a_active_inputs``   ``active_o`` high with any request valid or a readout beat taken
``a_active_meta``     Metadata RAM enabled only with ``active_o`` high
``a_active_banks``    Row RAMs enabled only with ``active_o`` high
===================== =========================================================================

11 Verification
===============

11.1 Tests
----------

``make test-parity`` runs the checks in the table below. Every check prints
``PASS name`` or ``FAIL name: reason``, and a missing Python package or tool
fails. reedsolo and galois come from ``make setup``.

======================== ===============================================================================
Check                    Content
======================== ===============================================================================
``lint-parity-*``        Verilator ``-Wall`` with ``rtl/lint.vlt`` and slang, full size and reduced size
``gf-mul-galois``        All 65,536 products of ``jsn_gf_mul`` dumped by ``tb_gf_mul`` and compared with galois
``coeff-generated``      The committed table equals the output of ``gen_coeff.py``
``coeff-galois``         Every entry of the table recomputed with galois from the definition in section 2
``coeff-reedsolo``       The definition against ``rs_encode_msg`` for every k and r, short messages padded
``tb_parity``            Testbench checks and assertions, seeds 1 and 2 at full size, seed 3 reduced
``parity-reedsolo``      Every column of every row read out against reedsolo
``parity-csum``          Row checksums against an independent ones'-complement sum (equal modulo 0xFFFF)
``parity-layout``        Beat count, metadata beat, ``keep``, ``last`` and ``row_length_o``
``parity-zero``          Bytes past the row length are zero, and an empty context reads as one zero beat
======================== ===============================================================================

11.2 Testbench
--------------

``dv/parity/tb_parity.sv`` drives groups into the unit and writes every frame
and every beat read out to a dump file, which ``check_parity.py`` checks with
reedsolo. Bytes outside ``keep`` and bytes 16 to 31 of metadata beats are
random. Frames of the open groups interleave a whole frame at a time, and
closed groups are read out (rows in random order, ``rd_beat_ready_i`` high
for one row in three and random at 20 to 90% otherwise) while other groups
accumulate. The testbench counts the cycles with ``acc_valid_i`` high and
fails if any of them did not take a beat.

The unit is clocked through ``jsn_clock_gate`` from the testbench clock,
enabled by its ``active_o`` alone, and the plusarg ``+UNGATED`` holds the
gate open. On the free clock the testbench fails the run if ``active_o`` is
low in a cycle with a request valid, a readout beat taken or a RAM enabled,
and after the last group has been read out ``active_o`` must stay low for 16
cycles. The share of cycles with the gate open is printed as ``cover
clock_enabled``. The phases are listed in the table below.

============ ==========================================================================================
Phase        Content
============ ==========================================================================================
adjacent     Two groups with k 32, r 4 and 8,192-byte frames in the two highest contexts, frames alternating
random       40 groups with k 1 to 32, r 1 to 4, one in three short, lengths of 1 to 8,192 bytes, up to six
             open at once, back to back and then with idle gaps
reset        Up to six open groups, reset at a random cycle while a frame passes, then an empty readout
             of a context that held data
reuse        24 groups over the stale RAM contents, up to eight open
============ ==========================================================================================

11.3 Results
------------

With the unit behind its clock gate, every check of ``make test-parity``
passes except the full-size run with seed 2. That run stops at the first
edge after its reset phase on the assertion ``a_sum_held`` of
``jsn_csum_tree``. The reset cut a row checksum update short, and because
the gate stays closed during reset, the assertion compares the sum with its
value before the reset (section 12). The runs are summarized in the table
below. Every cycle with ``acc_valid_i`` high took a beat, and no cycle had
a request, a readout beat taken or a RAM enabled with ``active_o`` low.

============== ======== ============ ============= =============== =================
Run            Groups   Row columns  Beats taken   Cut by reset    Gate open
============== ======== ============ ============= =============== =================
full, seed 1   67       1,163,373    114,200       7               158,930 of 165,900
full, seed 2   42       783,317      Not printed   6               Not printed
reduced, 3     66       1,283,467    104,690       4               154,559 of 162,264
============== ======== ============ ============= =============== =================

The counts of seeds 1 and 3 are those that the ungated unit gave in the
previous revision of this table, so the gate changed no beat of these runs.

11.4 Probe bugs
---------------

The deliberate test bugs in the table below were applied to copies of
``jsn_parity.sv`` and run with seed 1. They are not part of the design or of
``make test-parity``. The first two were run on a revision that had one
metadata RAM per row instead of one shared word.

================================================ ===========================================================
Deliberate test bug                              Result
================================================ ===========================================================
Old word always valid (no zero past the length)  Killed by ``parity-reedsolo``, ``parity-csum``, ``parity-zero``
Old words left out of the checksum delta         Killed by ``parity-csum``
Readout ignores the even bank's accumulation use Killed by ``parity-reedsolo``
================================================ ===========================================================

12 Open points
==============

The assertion ``a_sum_held`` of ``jsn_csum_tree`` compares the sum with its
value at the previous clock edge. With a gated clock that edge can lie
before a reset that cleared the tree's valid flags, and the run with seed 2
fails on it (section 11.3). A form that exempts the first edge after reset,
for example a flag set by reset and cleared by the next edge without a valid,
removes the failure. With that change applied to a copy of the tree, seed 2
passes every check with 66 groups and 1,194,033 row columns.

The following were not run for this unit: synthesis and timing of
``jsn_parity`` in IHP SG13G2, the mapping of its RAMs onto SRAM macros, and
simulation with the SRAM models. Inside the framer the unit is covered by
``make test-framer``, which checks the parity frames of every group against
reedsolo (``unit_framer.rst``, section 14). The framer's parity ports are
not yet wired into the top level.
