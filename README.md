# Iwate-SW

Iwate-SW is a 32-port, 12.8 Tb/s lossless cut-through fabric switch written in
SystemVerilog. It has eight data virtual lanes and a management lane, adaptive
routing from multi-option linear forwarding tables, and SECDED-protected
buffers and tables on every port. Each port has a 1,024-bit beat interface to
its PCS, and the whole block runs on one 450 MHz clock with a 32-bit APB3
management port.

```
            +---------------------------- iw_port (x32) ----------------------------+
 PCS RX --->| iw_rx_link --+--> iw_ibuf (128 KB cells, lane queues, credit) --+     |
            |              |        ^  descriptors          | read engine     |     |
            |              +--> iw_lookup <-> iw_fwd_table   |                 |     |
            |                       |                        v                 |     |
            |                       +-------------> iw_order_window            |     |
            +-----------------------------------------|-----------------------|-----+
                                                      | requests               | beats
                                                      v                        v
                              iw_sw_alloc (+ iw_vl_arb per output) ----> iw_xbar (33 columns)
                                                      | charges                | staging
            +-----------------------------------------|-----------------------|-----+
 PCS TX <---| iw_tx_link (VL/LSN rewrite, CRC, credit, control beats) <-------+     |
            +------------------------------------------------------------------------+
 APB   <--> iw_regs (configuration, tables, counters, management queues) <-> iw_err_mon --> o_irq
```

## Features

What is built and runs at the top level today:

- The whole receive, lookup, buffer, allocate, crossbar and transmit path with
  cut-through, on eight data VLs and the management lane.
- Receive checks: CRC-32, length, runt, giant and framing errors, stomped
  CRCs, bad headers. Bad packets are dropped and counted, or forwarded with a
  stomped CRC once committed.
- The link init handshake (DOWN, INIT, CONFIRM, ACTIVE), model checked.
- Absolute per-VL credit limits in 64-byte blocks, control beats on interval
  and threshold, resynchronization of blocks received.
- Forwarding tables of 16,384 entries in four interleaved banks per port with
  SECDED and hitless writes broadcast from APB. Adaptive blocks of 2^A entries
  (A = 0, 1, 2), per-candidate SL-to-VL mapping and candidate removal.
- The ordering window with slot generations, speculative requests and express
  commits, and the separable two-iteration allocator with up to four candidates
  per request, commit queues and elastic starts.
- Input buffers of 1,024 cells with per-VL reserved and shared credit.
- Output VL arbitration with high and low weighted tables.
- Registers, per-port discard, error and lane counters, error logs,
  interrupts, and the management receive and transmit queues.

Both shipped builds are the default build (`ADAPTIVE_EN=1`, `RETRY_EN=1`) and
the base build (`ADAPTIVE_EN=0`, `RETRY_EN=0`). Link-level retry is not built
yet, so the default build behaves as `RETRY_EN=0` on the link.

## Documents

All documents are in `doc/`, and the register header is `sw/iw_regs.h`.

| Document | Contents |
|---|---|
| Iwate-SW interface specification | Ports, wire format, link protocol, forwarding, order, discards, reset and registers |
| Iwate-SW architecture | Units, data path, allocation and latency budget |
| Iwate-SW verification | Test plan, what runs in CI and what does not |
| Design review | Review cases, their fixes and covering tests |
| Link protocol models | Model checking of the link protocol |
| Iwate-SW synthesis | Unit synthesis at the slow corner of ASAP7 |

The tools that run each step, and their versions, are listed in
`tools/README.rst`.

## Build and test

The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the default build and on the
base build. `make test` runs every unit test and every top-level test on both
builds in the simulator and ends with a line `N passed, N failed`. Tests
listed in `dv/tests/known_failing.txt` are reported as known issues and do not
fail the target. `make elab` runs the synthesis lint with chip rules on both
builds. `.ci/run` installs what the run needs and calls the test command.

Other targets, outside CI: `make model` runs the link protocol models,
`make synth-unit UNIT=<module>` synthesizes one unit, and `make mutants` runs
the mutant table.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Uncontended latency, first beat in to first beat out | at most 40 cycles | not measured yet | test written (`latency`), not run by `make test` |
| Throughput, 32 ports, 256-byte packets, uniform, 8 VLs | every output at least 90% of 400 Gb/s | not measured yet | test written (`throughput`), not run by `make test` |
| Crossbar alone at 450 MHz, slow corner, 32 ports | met | +127.7 ps worst slack, +7 ps with estimated layout wires | `make synth-unit UNIT=iw_xbar` |
| Link messages model | no error, no deadlock | 3,821,140 states, all properties hold | `make model` |
| Link pipeline model | no error, no deadlock | 414,440 states, all properties hold | `make model` |

Top-level tests at 8 ports pass on both builds, except the known issue below;
unit tests of every unit pass. `make test` prints the table of every test.

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test
or a weakness found by reasoning.

- Link-level retry is not built: no replay buffer, LSN assignment, ACK, NAK or
  go-back-N replay. The default build behaves as `RETRY_EN=0` on the link, and
  its top-level tests run the hosts without retry (`+host_retry=0`). The
  protocol is specified and model checked.
- The latency and throughput targets are not measured: their tests need a
  32-port build of the testbench, which `make test` does not make yet.
- The throughput target is expected to be missed until the allocator gives an
  input its next start while the previous packet is still issuing and hands
  each crossbar column to the next input in commit order. The input buffer
  already takes two starts and prefetches, but the allocator still starts a
  packet only after both its input and its output have finished the previous
  one, so an output that changes source idles a few cycles per packet.
- One flow of 128-byte packets has no line-rate test yet. Express commits,
  which let such a flow commit one packet a cycle, are built and unit tested.
- The adaptive spreading target (two switches joined by four links) and the
  recovery target (HOQ limit plus 64 cycles) have no tests yet. Stranded
  packets are counted in one step by the input buffer, but more than eight
  distinct candidate masks queued at once fall back to one discard a cycle.
- `reset_traffic` fails on both builds: the host treats a packet cut short by
  the global reset as a test failure, while the specification makes it a
  framing error at the partner. It is listed in `dv/tests/known_failing.txt`.
- Not tested at the top level yet: management packets and the management
  queues, link drops and failover, HOQ and lifetime limits, per-port reset,
  ECC errors, the output VL arbitration weights, and more than one switch.
- The allocator is not timed on this release's sources, and an earlier
  revision of the output VL arbiter missed 450 MHz by 117 ps. No unit but the
  crossbar has been timed, the RAM wrappers are not mapped to the PDK's
  macros, and nothing has been placed or routed.
- Line and branch coverage, formal proofs and the mutant runs are not in CI
  yet. The mutant table is drawn (`dv/mutants/table.tsv`) and its rows have not
  all been run.
- CI runs the tests in the team simulator only. The input buffer's unit test
  fails in Verilator on a start-to-first-beat latency check (5 cycles where 4
  are expected), which is not yet explained.
- A double-bit error in a next pointer or descriptor stops admission and sets
  `FATAL`, but the buffer's walkers are not stopped, and this path is untested.
- A stomped management packet is delivered to the management receive queue
  like a good one, with no flag for software. A management transmit to a port
  that never becomes active cannot be cancelled.
- Verilator lint of one 32-port build takes about ten minutes.
