# Jacksnipe-CC

Jacksnipe-CC is a two-port, 128-stream UDP transmit engine for radio-telescope
data, written in SystemVerilog for one 64 MHz clock in IHP SG13G2. It cuts
each stream into packets, keeps every packet in a per-stream ring in external
DRAM and sends the packets on two 256-bit egress ports at each stream's paced
rate.

This release holds the new-data path from ingest to the egress ports. Report
parsing, selective retransmission, Reed-Solomon parity, the path rate law,
two-path streams, the statistics counter RAM and the clock-gate control are
not built yet. `doc/known_issues.rst` lists them with every known failure and
missed target.

## Block diagram

```
                 APB4        tod_ns                         irq
                   |            |                            ^
             +-----v----+  +----v------+                     |
             | jsn_regs |  |jsn_timebase|--- time to every unit
             +----+-----+  +-----------+
                  | configuration bus, mode commits, events, counters
   ingest         v
  AXI4-S  +------------+ alloc/commit +------------+ grants  +-----------+
  512 --->| jsn_ingest |------------->| jsn_bufmgr |<--------| jsn_pacer |<-+
          +-----+------+              +-----+------+         +-----+-----+  |
                | AW W B                    | read requests        |        |
                v                           v                      v        |
          +-------------------- AXI4 master 512-bit ----+   jsn_pathrate    |
          |                DRAM (rings)                 |                   |
          +--------------------------------------------+                   |
                                   | AR R                                   |
                              +----v--------+ descriptor info --------------+
                              | jsn_dram_rd |
                              | egress bufs |
                              +--+-------+--+      jsn_template_ram
                                 |       |              |
                           +-----v--+ +--v-----+        |
                           |framer 0| |framer 1|<-------+
                           +----+---+ +---+----+
                                |         |
                          egress 0     egress 1   (AXI4-Stream, 256-bit)
```

## Features in this release

| Feature | Unit |
|---|---|
| Segmentation at a per-stream segment size, checksum partial, sample time, bursts that never cross 1 KB, descriptor written last, commit after every write response | `jsn_ingest` |
| Per-stream ring counters, sequence numbers at the departure grant, release by ACK point and by age, drop-oldest and backpressure overflow policies, no slot overwritten while its read is in flight | `jsn_bufmgr` |
| 16 read bursts outstanding on separate IDs, reorder by ID in 8 KB egress buffers, retransmit area, read errors as frame aborts, stray responses counted | `jsn_dram_rd` |
| Reciprocal rate unit, ideal times from the previous ideal time, timing wheel, per-path ready lists, per-port choice at frame start | `jsn_pacer` |
| Per-path token buckets with a retransmit sub-bucket | `jsn_pathrate` |
| Ethernet, optional 802.1Q, IPv4 or IPv6 and UDP headers from templates, IPv4 and UDP checksums, application header, departure time, payload realignment, abort | `jsn_framer` |
| APB4 registers with PSLVERR, shadowed stream modes with a commit handshake, event queue, global counters, interrupt | `jsn_regs` |

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced configurations |
| `make test` | Every unit and top-level test, with the known-failure list |
| `make elab` | Yosys elaboration of the full-size design: no unintended latch, loop, undriven or multiply driven net |
| `make mutants` | The mutant table's deliberate test bugs, each run against its unit's test |
| `make model` | The Rumur protocol models (outside CI) |
| `make synth` | Synthesis and slow-corner timing of the full-size design (outside CI) |
| `make measure-pacing`, `make measure-throughput`, `make measure-throughput-64` | Pacing and throughput figures (outside CI) |

The test command, run by `.ci/run`, is:

```
make setup && make ci
```

`make ci` runs `lint test elab mutants`. The tools are those of the rtl-flow
machine (Verilator 5.052, slang, Yosys with read_slang). `make setup` puts
scapy, reedsolo and galois from PyPI into a virtual environment in `build/`.

## Measured results

Each figure below was measured by the make target in its row. Figures in
clock cycles come from simulation at 64 MHz.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Stream mean rate over 10,000 packets, one stream | within 0.01% | +0.00019% | `make measure-pacing` |
| Departure offset from the ideal slot, one stream | within 260 cycles | +10 to +106 cycles | `make measure-pacing` |
| New-data payload rate, 8 streams, 8,192-byte payloads, 400 ns reads | 10 Gb/s per port | 10.003 and 10.002 Gb/s | `make measure-throughput` |
| New-data payload rate, 64 streams, full-size configuration, 400 to 656 ns reads with reordering | 10 Gb/s per port | 9.9998 and 10.0008 Gb/s with 10.0000 offered | `make measure-throughput-64` |
| Departure offset, 64 streams (640 departures) | within 260 cycles | within 80.8 cycles | `make measure-throughput-64` |
| Departures beyond 260 cycles, 90% load with mixed rates and sizes | none | 175 of 104,119, worst +349 | `make test-pacer` (`pacer_drift`) |
| Retransmission request to first beat in the read engine, port idle, 26-cycle reads | 64 cycles plus the DRAM latency for the whole block | 32 cycles | `make test-dram_rd` |
| Worst setup slack per unit before placement, slow corner, 64 MHz | 0 or more | 0.029 ns (buffer manager), every other unit 3.8 ns or more | `make synth` |

The worst setup slack of each unit before placement, at the slow corner
against 64 MHz on data pins, is given in the table below (`make synth`, full
size, 364,836 cells, 129 SRAM macros).

| Unit | Cells | Worst slack (ns) |
|---|---|---|
| `jsn_framer` (each of two) | 28,300 | 7.941 |
| `jsn_bufmgr` | 40,309 | 0.029 |
| `jsn_dram_rd` | 37,457 | 7.556 |
| `jsn_ingest` | 24,045 | 6.459 |
| `jsn_pacer` | 101,292 | 3.803 |
| `jsn_pathrate` | 83,299 | 4.005 |
| `jsn_regs` | 20,459 | 7.579 |
| `jsn_template_ram` | 827 | 4.266 |
| `jsn_timebase` | 449 | 11.424 |

The throughput figures cover new data only. The target's 5% retransmission
and 2% loss need the report path, which is not built. Port 0 of the 64-stream
run measured 9.9998 Gb/s against 10.0000 Gb/s offered, which is within the
measurement window's error and is listed in the known issues. The worst slack
per unit is in `doc/synthesis.rst`. No layout has been made.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, ingest rules, DRAM layout, frames, reports, registers, requests that meet, limits |
| `doc/microarchitecture.rst` | Units, data flow and departures from the architecture plan |
| `doc/unit_*.rst` | One datasheet per unit |
| `doc/verification.rst` | Testbench, transaction-level model and test list |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/known_issues.rst` | Known failures, missed targets and features not yet built |
| `doc/synthesis.rst` | Synthesis figures per unit |
| `doc/mutants.rst` | Mutant method and survivors |
| `sw/jsn_regs.h` | C register header |
