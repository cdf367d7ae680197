=======================
Jacksnipe-CC mutants
=======================

1 Method
========

The mutants are deliberate test bugs. Each is a one-line fault in the RTL,
applied to a copy of the tree and never to the product, and run against one
case of its unit's tests. The table ``dv/mutants/mutants.tsv`` holds every
row as file, line, old text, new text, the make target of its unit and the
case of that target that must catch it.

The 30 mutants are shared between the units in proportion to their size. A
unit's rows are drawn once by ``dv/mutants/draw.py``, when the unit's own
tests first pass. The script draws lines with ``shuf`` from a fixed random
source, half from control lines (conditions, valid, ready and state logic)
and half from datapath lines, and gives each line the first operator of a
fixed list that applies to it (comparison, logic and arithmetic operators,
constants). Reset branches and elaboration-time checks are not drawn. The
table was committed before any run. A row leaves it only if it does not
build or its line is gone, and later draws only add rows. A line that moved
is followed to its new place.

Rows M18 and M19 (framer) left the table because their lines are gone from
the framer. Their places were taken by M31 and M32, the next control lines of
the framer's draw (``draw.py framer --replace control control``). The rows of
the report parser, the retransmit scheduler, the parity accumulator and the
multiplier (M21 to M30) were drawn when their unit tests first passed. The
rate law, the buffer manager's parity groups, the framer's parity feed and
the pacer's parity slots came after the first draw, and took one row each on
top of the 30 (M33 to M36). The statistics counter RAM took two rows (M37
and M38), drawn when its unit test first passed. Row M12 (register unit) left
the table when the interrupt causes were rewritten and its line was gone, and
its place was taken by M39, the next datapath line of the register unit's
draw (``draw.py regs --replace data``). Where a row's text now appears more
than once, the runner takes the place nearest to the row's line number, which
keeps M21 on the report FIFO's held-valid line. Row M23 followed its line into
``jsn_retx_access.sv`` when the window module was split, row M01 into
``jsn_ingest_write.sv`` and row M10 into ``jsn_dram_rd_reader.sv``. Row M09
follows its line through the rename of the read engine's R beat from
``r_q`` to ``r_i``. When the buffer manager was split, row M05 followed its
line into ``jsn_bufmgr_hold.sv``, where the issue signals are ports and carry
the suffix ``_i``, and row M34 followed its line into ``jsn_bufmgr_bind.sv``.
The port guard has no share of the 30, and its own deliberate test bugs
(``make mutants-port_guard``) run outside CI.

``make mutants`` runs ``dv/mutants/run.sh``, which runs every row as ``make
<test> CASE=<case>`` on its own copy of the tree. A case is one run of a
unit target: one named test with its fixed seed and plusargs, or one seed
where the testbench runs all its tests in one simulation, and only the
testbench that the case needs is built. ``make cases-<test>`` lists the
cases of a target in the order the whole target runs them. Each copy of the
tree shares the checkers' Python packages of ``build/venv``, so a missing
package is never taken for a kill. Every copy also compiles through the
compiler cache of ``build/ccache``, so only the C++ files that the mutated
line changes are compiled again. Copies that build the same testbench take turns for the
build. ``make mutants`` builds the copies with coverage when ``COVERAGE=1``
is given, as ``make ci`` does, so that they share the cached files of the
tests. A mutant is killed when its case prints a
FAIL line (a check, an assertion or the testbench's cycle watchdog) for a
test that is not on the known-failure list. A build error or the
wall-clock limit is no kill. The testbenches that the case needs are built
first, under a limit of their own (``MUTANT_BUILD_TIMEOUT``, 3,600 s), and
the limit of the run (``MUTANT_TIMEOUT``, 900 s) holds the simulation
alone, so a slow build on a loaded machine is reported as a build time-out
and never as a run that ran out of time. A run stopped by the wall-clock
limit is no kill, and a stop by the testbench's own cycle watchdog, which
prints a FAIL line, is one. Rows marked equivalent or waived in the table
are not run, and any other row that is not killed fails the target.

The case of a row is chosen outside CI by ``dv/mutants/run.sh --pick ID ...``,
which runs the row against the cases of its whole unit target in order and
prints the first case that kills it. Until a row has been picked its case
column holds ``-`` and it runs the whole target. A row whose case no longer
kills it, for example after its line moved or its test changed, is a survivor
of ``make mutants``. It is picked again, and if no case of the whole target
kills it, it is handled as a survivor below: by a new test, a proof of
equivalence with ``dv/mutants/prove.sh`` (Yosys, ``eqy`` or ``mcy``), or a
waiver, of which the table holds at most two.

2 Survivors
===========

Seven mutants survived their unit tests. Each is shown in the table below
with its outcome. Every other row was killed by its unit test
(``make mutants``).

==== ========================================== =================================================
Row  Fault                                      Outcome
==== ========================================== =================================================
M03  The reset loop of the ingest stream table  Equivalent. The extra iteration writes index
     runs one index past the last stream.       ``NumStreams`` of arrays of ``NumStreams``
                                                entries, and a write out of range has no effect.
                                                Proved by ``dv/mutants/prove.sh M03 jsn_ingest
                                                rtl/core/ingest.f`` (17,621 matched cells, 12
                                                minutes).
M08  ``<`` becomes ``<=`` in the first-burst    Equivalent. When the two values are equal the
     length of the read engine.                 assignment leaves the value unchanged. Proved by
                                                Yosys ``equiv_make``, ``equiv_simple`` and
                                                ``equiv_status`` in ``dv/mutants/prove.sh``.
                                                An ``eqy`` run split the engine into 60,312
                                                partitions and was stopped after 15 minutes.
M10  The reset value of the read engine's       Waived. ``out_aborted_q`` is read only while
     output abort flag becomes 1.               ``out_valid_q`` is set, and every load that sets
                                                ``out_valid_q`` also loads ``out_aborted_q``.
                                                ``run.sh --pick M10`` reported a kill at
                                                ``seed1`` by the
                                                ``dram_rd_gap_free_90_reorder`` line only,
                                                the same line (4 missing beats) that the
                                                tree without the mutant prints, so it is no
                                                kill.
M17  ``<`` becomes ``<=`` in the path rate's    Equivalent. A level of zero gives zero bytes by
     whole-byte clamp.                          either branch. Proved by ``dv/mutants/prove.sh``.
M25  The free-record search of the              Waived. The search then never takes record 0
     retransmit scheduler skips record 0.       while another record is free, and takes it by
                                                the default when it is the only free one. Every
                                                record holds the same fields and is found by the
                                                number stored with its packet, so no port shows
                                                which free record was taken. The registers
                                                differ, so the Yosys proof does not apply.
                                                It survived every case of ``make test-retx``
                                                in ``run.sh --pick M25``.
M33  ``<`` becomes ``<=`` in the lower clamp    Equivalent. A value equal to the floor returns
     of the rate law.                           the floor by either branch. Proved by
                                                ``dv/mutants/prove.sh M33 jsn_pathrate_law
                                                rtl/core/pathrate.f``.
M38  ``+`` becomes ``-`` in the round robin of  Equivalent. Every bank has one source or two
     the statistics banks' sources.             (the two egress ports), and with two sources
                                                the next candidate is the other source either
                                                way. Proved on the full configuration by
                                                ``dv/mutants/prove.sh M38 jsn_stats
                                                rtl/core/stats.f``. It survived every case of
                                                ``make test-stats`` in ``run.sh --pick M38``.
==== ========================================== =================================================

3 Picks after the last release
==============================

The rows on files that changed in the last release were picked again with
``dv/mutants/run.sh --pick``, except those on files that are being split
(``jsn_ingest``, ``jsn_bufmgr``, ``jsn_bufmgr_group``, ``jsn_pacer``), whose
rows move with the split: M01, M02, M03, M05, M15 and M34. The outcomes are
listed in the table below. The first runs used the runner before the build
and the run were timed apart, and on a machine at a load of 20 to 40 its
900 s limit stopped the builds of five rows (M17, M33, M36, M37 and M38).
Those rows were picked again with the present runner. The picks ran on the
RTL before the other changes of this release were merged, and the line
numbers below are those of the merged RTL.

==== ================= ============================================================
Row  Case              Outcome
==== ================= ============================================================
M04  ``directed``      Killed. The case column moves from ``random-1`` to
                       ``directed``, the first case of the target that kills it.
M06  ``directed``      Killed
M07  ``random-1``      Killed. ``directed`` does not kill it
M14  ``one_stream``    Killed
M16  ``one_stream``    Killed
M17  None              Its line moved to 604. Survived every case of ``make
                       test-pacer`` (present runner), as equivalent. The proof was
                       not run again
M23  ``wrap``          Killed, line moved to 258
M24  ``wrap``          Killed, line moved to 435
M25  None              Survived every case of ``make test-retx``, as waived
M33  None              Survived every case of ``make test-pathrate`` (present
                       runner), as equivalent. The proof was not run again
M36  ``parity_groups`` Killed (present runner). The old runner's limit stopped the
                       build of ``one_stream``
M37  ``random-1``      Killed (present runner). The old runner stopped in the
                       build of ``random-1``
M38  None              Survived every case of ``make test-stats`` (present
                       runner). Proved equivalent by ``dv/mutants/prove.sh M38``
                       on the RTL with the per-source counter RAMs
==== ================= ============================================================
