# Jacksnipe-CC

Jacksnipe-CC is a two-port, 128-stream UDP transmit engine for radio-telescope
data, written in SystemVerilog for one 64 MHz clock in IHP SG13G2. It cuts
each stream into packets, keeps every packet in a per-stream ring in external
DRAM and sends the packets on two 256-bit egress ports at each stream's paced
rate.

This release holds the new-data path from ingest to the egress ports,
selective retransmission (report parsing, the retransmit scheduler with its
1,024-packet window, probes, unrecoverable events), packet-level
Reed-Solomon parity with up to 4 parity frames per group of up to 32, the
path rate law, two-path streams, the port guard that keeps the ports
consistent across an engine reset, 64-bit statistics counters per stream,
path and port in a counter RAM, and a clock gate per unit that closes when
the unit is idle. `doc/known_issues.rst` lists every known failure, missed
target and feature not yet checked.

## Block diagram

```
                 APB4        tod_ns                              irq
                   |            |                                 ^
+-----------+  +---v------+  +--v---------+                       |
| jsn_stats |<-| jsn_regs |  |jsn_timebase|--- time to every unit |
+-----^-----+  +----+-----+  +------------+                       |
      | counts      | configuration bus, mode commits, events, counters
      | from every unit; one clock gate per unit (jsn_clock_gate)
   ingest         v
  AXI4-S  +------------+ alloc/commit +------------+ grants  +-----------+
  512 --->| jsn_ingest |------------->| jsn_bufmgr |<--------| jsn_pacer |
          +-----+------+              +--+------+--+         +-----+-----+
                | AW W B        ACK, base|      |reads             |
                |            +-----------+      |            jsn_pathrate
                |            |  checks          v                  ^
                |        +---+------+    +-------------+           | charges
                |        | jsn_retx |<---| jsn_dram_rd |           |
                |        +---+------+    | egress bufs |           |
                |            ^           | retx areas  |           |
                |            |           +--+-------+--+           |
                |   +-----------------+     |       |              |
                |   | jsn_report_fifo |  framer 0  framer 1 -------+
                |   +---^---------^---+     |       |  departures
                |       |         |         |       |
                |  report_rx 0  report_rx 1 |       |
                |       ^         ^         |       |
          +-----v-------+---------+---------v-------v----------------+
          |                 jsn_port_guard (por_n)                   |
          +----+--------------+---------+----------+--------+------+
               |              |         |          |        |
          AXI4 master     report in 0 report in 1 egress 0 egress 1
          (DRAM rings)    (256-bit AXI4-Stream)   (256-bit AXI4-Stream)
```

## Features in this release

| Feature | Unit |
|---|---|
| Segmentation at a per-stream segment size sampled with the stream's enable at each beat's handshake at the port, checksum partial, sample time, bursts that never cross 1 KB, descriptor written last, commit after every write response, 8 KB single-port staging buffer | `jsn_ingest` |
| Per-stream ring counters, sequence numbers at the departure grant, initial sequence number, release by ACK point and by age, drop-oldest and backpressure overflow policies, write errors by a rewind of the stream's head with one counted drop event per error and a stop after a repeated failure of one slot, retransmit checks and probes, stale grants after a path change, no slot overwritten while its read is in flight | `jsn_bufmgr` |
| 16 read bursts outstanding on separate IDs, reorder by ID in 8 KB egress buffers, 4 KB retransmit areas ahead of new data, retransmissions read with one segment of payload before the descriptor returns, paced to the read channel, aborted frames passed at once, earliest deadline first, a frame starts only when it can finish without a gap, read errors as frame aborts | `jsn_dram_rd` |
| Reciprocal rate unit, ideal times from the previous ideal time, timing wheel, per-path ready lists, up to 8 KB fetched ahead per port, a deadline with every data frame, parity frames in the stream's next slots, two-path split by a signed accumulator of length times the other path's rate | `jsn_pacer` |
| Per-path token buckets charged at departure, with a retransmit sub-bucket and the retransmit budget claimed at the check until its departure; rate law from the loss fraction and the smoothed RTT of each report, multiplicative decrease, additive increase, hold-off, floor and ceiling | `jsn_pathrate` |
| Ethernet, optional 802.1Q, IPv4 or IPv6 and UDP headers from templates, IPv4 and UDP checksums, 32-byte application header with the 32-bit release point, probes ahead of data of their own stream, retransmission ahead of a fetched data frame unless that frame would miss a deadline still ahead, abort | `jsn_framer` |
| Report validation in four header layouts, software receive queues of 4 KB read through APB, one report FIFO for both ports | `jsn_report_rx`, `jsn_report_fifo` |
| Per-stream context in RAM behind one pipeline with a read-ahead shadow register and summary flops for the round robin; ACK point and window base, packet states over a 1,024-packet window, per-packet departure records, loss-map merge over any base and sequence wrap, round-robin selection within budget, probes only while no data frame of the stream is in flight, one unrecoverable event per closed packet | `jsn_retx` |
| An engine reset taken at one clock edge from `rst_n` synchronized for both edges, a W or egress beat pending at an engine reset held unchanged until taken, completion of write bursts, draining of responses, end of open egress frames and discarding of cut ingress transfers across an engine reset, 14 counters of what it held, completed and discarded (`GUARD_COUNT`) | `jsn_port_guard` |
| APB4 registers with PSLVERR and a 52-cycle PREADY bound, every access refused with PSLVERR during an engine reset, shadowed stream modes with a commit handshake and refused commits, per-path rate-law registers, event queue in which unrecoverable events wait for space with a sticky overflow flag and a lost-event count, 28 global counters, 14 port guard counters, nine interrupt causes with mask and write-one-to-clear, consistent 64-bit statistics reads, clock-enable override | `jsn_regs` |
| Statistics counter RAM: per-stream packets and bytes ingested, packets sent, retransmissions, parity frames, probes, drops, unrecoverable packets, early reclaims and protocol errors; per-path frames, bytes and rate decreases; per-port frames, bytes and aborts; read-modify-write at one update per cycle per bank, with one counter RAM per event source and a spill bank for counts that meet a register read, so that no count is lost | `jsn_stats` |
| One clock gate per unit, open only while the unit has work or `CLOCK_ENABLE` holds it; RAMs enabled only on access; multiplier and checksum-tree inputs held when idle | every unit, `jsn_top` |
| Every input port but the egress `tready` registered or behind a skid buffer before it fans out | `jsn_top`, `jsn_skid` |
| Parity groups formed at the grant per stream and path, closed at k, at a mode commit or by the group timeout; parity contexts bound per port with refused commits; poisoned groups after a read error | `jsn_bufmgr` |
| GF(2^8) Karatsuba multiplier (48 AND, 55 XOR before reduction), generated coefficient table, 128 multipliers and 32 contexts of 4 x 8 KB per port in single-port macros, running row checksums, parity frames from each framer | `jsn_gf_mul`, `jsn_parity`, `jsn_framer` |

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced configurations |
| `make test` | Every unit and top-level test, each started from a random state with a seed of its own, with the known-failure list |
| `make elab` | Yosys elaboration of the full-size design: no unintended latch, loop, undriven or multiply driven net |
| `make mutants` | The mutant table's deliberate test bugs, each run against the one test case that catches it (`dv/mutants/run.sh --pick` chooses it, outside CI) |
| `make model` | The Rumur protocol models (outside CI, needs the Debian package `rumur`) |
| `make formal` | SymbiYosys proofs at the formal size, in CI |
| `make coverage COVERAGE=1` | Line and branch coverage of the RTL and the test plan's cover points from the tests, in CI (`doc/verification.rst` section 7) |
| `make test-<unit> CASE=<case>` | One case of a unit or top-level test; `make cases-test-<unit>` lists them |
| `make check-pacer-feasibility` | The pacer's drift run with an offline check of whether each late departure lies in a cluster that no order can serve (outside CI) |
| `make pnr`, `make pnr UNITS="..."` | Layout unit by unit with the OpenROAD flow (outside CI, `doc/layout.rst`) |
| `make gls-reset` | The netlist of `make synth-small` in Icarus from X, checking every control output after reset (outside CI) |
| `make gls-sram`, `make gls-test` | The SRAM macro models against the PDK's, and `depart_basic` on the netlist (outside CI; `gls-test` has not finished a build) |
| `make power-trace`, `make power` | Port traces of a unit from a top-level run, replayed into its routed netlist for OpenSTA `report_power` (outside CI, not yet run on a recorded trace) |
| `make test-write-errors`, `make measure-throughput-loss` | Long write-error runs and the throughput run with 2% loss (outside CI, results in `doc/known_issues.rst`) |
| `make synth`, `make synth-small` | Synthesis and slow-corner timing of the full-size or reduced design (outside CI) |
| `make synth-unit UNIT=<module>` | One unit synthesized alone, buffered and timed, with its cells by kind (outside CI) |
| `make measure-pacing`, `make measure-throughput`, `make measure-throughput-64` | Pacing and throughput figures (outside CI, `MEASURE_ARGS` adds plusargs to the first two) |
| `make measure-retx-latency` | Retransmit latency from the end of a report to the first beat (outside CI) |
| `make test-retx-latency-full` | The retransmit latency tests of the test list on the full-size build (outside CI) |
| `make test-outage` | The release point after an outage of more than 65,536 packets (outside CI, long) |

The test command, run by `.ci/run`, is:

```
make setup && make ci
```

`make ci` runs `lint test elab mutants formal coverage`, builds every testbench with coverage, and prints the wall time of each target and the hit rate of the compiler cache at the end. `CI_COVERAGE=0` leaves out `coverage`. The verilated C++ is compiled through ccache, which `.ci/run` installs, with its cache in `build/ccache`. The tools are those of the rtl-flow
machine (Verilator 5.052, slang, Yosys with read_slang). `make setup` puts
scapy, reedsolo and galois from PyPI into a virtual environment in `build/`.

## Measured results

Each figure below was measured by the make target in its row. Figures in
clock cycles come from simulation at 64 MHz. The last column says on which
RTL the figure was taken, because several units changed in this release and
not every measurement was repeated on the merged design.

| Figure | Target | Measured | Make target | RTL |
|---|---|---|---|---|
| Report end to the retransmission's first beat, port free, 400 ns reads | 64 cycles plus the DRAM latency (89.6 cycles) | worst 64 cycles over 20 retransmissions | `make measure-retx-latency` | this release |
| The same over payloads of 64 bytes to 8 KB and slots across 1 KB boundaries | 90 cycles with 26-cycle reads | worst 90 cycles over 112 retransmissions, 76 over 50 with 1 KB payloads in 17-beat slots (reduced build) | `make test` (`retx_latency_sizes`, `retx_latency_stride17`) | this release |
| The same for 256-byte retransmissions with data at 10 Gb/s on both ports | reported separately | worst 75, mean 62.8 cycles over 18 retransmissions | `make measure-retx-latency` | this release |
| The same for payloads of 1 byte up to the segment of streams with `SEGMENT` 1, 45, 85 and 128, port free, 26-cycle reads | 90 cycles | worst 88, median 79 cycles over 48 retransmissions (reduced build) | `make test` (`retx_latency_short_packets`), `make test-retx-latency-full` | this release |
| Two 8 KB retransmissions reported on both ports in the same cycle, ports free, 26-cycle reads | 90 cycles | first of each pair 90 to 94 cycles (median 93), second 292 to 305 (median 302) over 20 pairs on the reduced build (missed, known issues) | `make test` (`retx_latency_both_idle`), `make test-retx-latency-full` | this release |
| The same with 8 KB data at 19 bytes per cycle on both ports, two losses per port in each of 12 rounds | 90 cycles for a retransmission whose port stays free (interface 7.7), reported separately otherwise | with the port free worst 118 cycles (missed); with the port busy worst 758, median 503 (reduced build) | `make test` (`retx_latency_both_loaded`), `make test-retx-latency-full` | this release |
| Two 8 KB retransmissions reported on both ports, the second report ending 74 to 124 cycles after the first, ports free, 26-cycle reads | 90 cycles | earlier report 81 to 87 cycles, later 179 to 220 (median 199) over 20 pairs on the reduced build (missed) | `make test` (`retx_latency_both_skew`), `make test-retx-latency-full` | this release |
| Two retransmissions of 1 byte to 2 KB of streams with `SEGMENT` 116 and 93 reported in the same cycle, ports free, 26-cycle reads | 90 cycles | first to leave 68 to 96 cycles (median 75), second 104 to 135 (median 118) over 20 pairs on the reduced build (missed) | `make test` (`retx_latency_both_large_segment`), `make test-retx-latency-full` | this release |
| Report rate of the retransmit scheduler, reports of streams in turn | one report every 16 cycles | 14.5 cycles per report | `make test-retx` (`rate`) | this release |
| Departures beyond 260 cycles, 90% load with mixed rates and sizes | none | 28 of 104,120, worst +304 (missed); none lies in a cluster that no order could serve | `make test-pacer` (`pacer_drift`), `make check-pacer-feasibility` | this release |
| Stream mean rate over 10,000 packets, one stream | within 0.01% | +0.00005%, offsets 10.2 to 42.8 cycles | `make measure-pacing` | earlier release |
| New-data payload rate, 64 streams, full-size configuration, 400 to 656 ns reads with reordering | 10 Gb/s per port | 10.0001 and 10.0003 Gb/s with 10.0000 offered | `make measure-throughput-64` | pacer changes of this release |
| Departures of the same run beyond 260 cycles of their ideal time | none | 0 of 640, worst 25.3 cycles | `make measure-throughput-64` | as above |
| The same run with parity k = 32, r = 4 on every stream | 10 Gb/s per port, every departure within 260 cycles | 9.9998 and 10.0004 Gb/s; 0 of 640 beyond 260 cycles, worst 25.3; all 64 groups match reedsolo | `make measure-throughput-64 MEASURE64_ARGS=+PARITY` | as above |
| New data with 2% loss on both ports, 64 streams, 8,192-byte payloads, 400 ns reads, 2,048 data frames per port | 10 Gb/s per port plus 5% retransmission | 9.9986 and 9.9985 Gb/s, retransmissions 2.22% and 2.02% of new data, every sequence number delivered once; 864 of 4,096 departures beyond 260 cycles, worst 702.8 (missed); the run's verdict failed on its own replica of the retransmit share (known issues) | `make measure-throughput-loss` | before the pacer changes of this release |
| Path rule with retransmissions and probes on a bucket-limited path | DEPTH + RATE x W never exceeded | never exceeded, closest 90 bytes below | `make test-pathrate` (`charge`, `charge_late`), `path_bound_low_rate` | earlier release |
| Path rule with parity groups whose frames are shorter than their maximum, 5% loss, retransmissions and probes on the path | DEPTH + RATE x W never exceeded in any window | never exceeded, lowest replica level 50.1 bytes | `make test` (`path_parity_short`, `path_parity_full`), `make test-path-parity-128` | this release |
| Path rule with 8 KB packets committed before `SEGMENT` is lowered to 16 to 64 units, two retransmissions, path of 1 to 4 bytes per cycle | DEPTH + RATE x W never exceeded | never exceeded on seeds 452 and 1 to 6 of the reduced build, closest 176 bytes below; passes on the full-size build (seed 454) | `make test` (`segment_lowered_path`), `make test-segment-lowered-128` | this release |
| Data frames of packets committed before `SEGMENT` is lowered to 1 to 14 units | every frame whole, `READ_ERROR` 0 | every frame whole, `READ_ERROR` 0 on seeds 451 and 1 to 6 of the reduced build and seed 453 of the full-size build | `make test` (`segment_lowered_reads`), `make test-segment-lowered-128` | this release |
| 8 KB retransmission, both ports busy, read channel valid on 90% of cycles | no gap inside a frame | no gap | `make test` (`retx_8k_read90`) | this release |
| 8 KB and 2 to 4 KB retransmissions on both ports, reads returned in any order (newest first, oldest held back), latencies of 1 to 26 cycles, read channel valid on 90% of cycles | no gap inside a frame | no gap in 34 top-level cases and in the gap cases of `make test-dram_rd` | `make test` (`gap_retx_both_*`, `gap_adv_*`, `dram_rd_gap_free_90_*`, `early_start_adversary` of `make test-dram_rd`) | this release |
| Report end to the first beat when the other port's long retransmission is reading | 89.6 cycles | up to 278 cycles with the port free (missed); up to 787 cycles with the port busy (reduced build) | `make test` (`gap_adv_skew60_plain`, `gap_adv_idle_hold`, `gap_adv_back_to_back_both`) | this release |
| Report end to the release of the slots that its ACK point passes | within the bound of interface section 5.2 | every release of the top-level tests within the bound, longest 24 cycles | `make test` (checked in every top-level test) | this release |
| Frame rate of one stream above its limit, 64-byte payloads, 26-cycle reads | one frame per pick-to-descriptor time | 44 cycles between departures | `make measure-pacing MEASURE_ARGS="+RATE=20000000 +PACKETS=300 +GAPS"` | this release |
| Line and branch coverage of the RTL over every unit and top-level test, and the test plan's cover points | 90%, every cover point hit | 99.6% of lines, 98.4% of branches, 29 of 29 cover points hit | `make coverage COVERAGE=1` in `make ci` | this release |
| Netlist from unknown values, reduced configuration | every control output known after reset | passes (compile 62 s at 6.5 GB, run 56 s) | `make gls-reset` | commit 19e4599 |

Every top-level test starts from a random state with a seed of its own.
This release cannot be tagged 1.0: `make pnr` has not passed, timing at
64 MHz is not met, power is not measured, the pacing bound is missed in
`pacer_drift` and `write_error_bursts_64`, and the retransmit latency bound
is missed when retransmissions meet on both ports (`retx_latency_both_idle`,
`retx_latency_both_skew`, `retx_latency_both_large_segment`,
`retx_latency_both_loaded`, `gap_adv_skew60_plain`, `gap_adv_chase_plain`,
`dram_rd_long_retx_skew`) and when short retransmissions of streams with a
large `SEGMENT` meet (`dram_rd_short_retx_both_ports`, `doc/known_issues.rst`).

The idle state is checked by the top-level test `idle_gates` (`make test`):
with streams enabled and no traffic, no clock gate passes an edge and no RAM
is enabled over 20,000 cycles. Idle and full-load power have not been
measured.

Timing at 64 MHz is not met. `make synth` at full size on commit e3702b7,
the start of this release, gave 1,267,347 cells, 152,460 flops and 353
macros, with the ingest segmenter, pacer, path rate controller, retransmit
scheduler and statistics unit short of 64 MHz before buffering
(`doc/synthesis.rst` section 3.1, with each large unit's cells by kind).
Units synthesized alone (`make synth-unit`, section 3.3), after
buffering: the ingest segmenter (+2.04 ns), buffer manager (+0.60 ns),
statistics unit (+0.964 ns) and register unit (+6.007 ns) meet timing. The
retransmit scheduler (-1.6 ns), path rate controller (-2.144 ns, from the
retransmit claim through its subtraction to the tokens) and reduced pacer
(-2.37 ns) miss after two attempts each.

`make pnr` lays the design out unit by unit (`doc/layout.rst`). Of its 15
units `jsn_timebase` (setup slack 7.170 ns, hold slack 0.193 ns over the
slow and fast corners) and `jsn_count_merge` (6.461 ns and 0.257 ns) are
routed and pass with no DRC violation. `jsn_port_guard` (3.665 ns and 0.191 ns) and
`jsn_report_rx` (0.785 ns and 0.091 ns, 31,161 cells and 8 macros) pass too. `jsn_template_ram` held at 3 detailed routing violations in its
third floorplan, `jsn_report_fifo` has not finished detailed routing in
two attempts, and most other units are not laid out, so `make pnr` has not
passed.

One `.ci/run` from a clean clone with an empty HOME on the machine's 8
cores passed on commit af039dc in the times of the table below, beside a
layout on 2 cores. `make ci` runs two lanes side by side (test and
coverage, and lint, elab, formal and mutants), so the total is the wall
time of the whole run. The test target reported 470 passed and the 16
known failures of the list, formal passed 12 of 12 tasks, the 29 mutant
rows that run were all killed, coverage gave 99.6% of lines and 98.2% of
branches with 29 of 29 cover points hit, and the compiler cache served 583
of 1,232 compilations. The run took 356 minutes of CPU time (349 user, 7
system), which on a machine with 2 cores gives an estimate of about 178
minutes, beyond the two-hour limit (known issues). No run has been made on
2 cores.

| CI target | Wall time |
|---|---|
| `make lint` | 87 s |
| `make elab` | 224 s |
| `make formal` | 780 s |
| `make mutants` | 1,521 s |
| `make test` (built with coverage) | 3,236 s |
| `make coverage` | 12 s |
| Whole run | 3,248 s (54.1 min) |

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, ingest rules, DRAM layout, frames, reports, registers, requests that meet, limits |
| `doc/microarchitecture.rst` | Units, data flow and departures from the architecture plan |
| `doc/unit_*.rst` | One datasheet per unit |
| `doc/verification.rst` | Testbench, transaction-level model and test list |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/known_issues.rst` | Known failures, missed targets and features not yet built or checked |
| `doc/synthesis.rst` | Synthesis figures per unit |
| `doc/layout.rst` | Layout unit by unit, floorplans and results |
| `doc/mutants.rst` | Mutant method and survivors |
| `sw/jsn_regs.h` | C register header |
