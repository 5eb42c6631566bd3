# Iwate-SW

Iwate-SW is a 32-port, 12.8 Tb/s lossless cut-through fabric switch written in
SystemVerilog. It has eight data virtual lanes and a management lane, adaptive
routing from multi-option linear forwarding tables, link-level retry, and
SECDED-protected buffers and tables on every port. Each port has a 1,024-bit
beat interface to its PCS, and the whole block runs on one 450 MHz clock with a
32-bit APB3 management port.

```
            +---------------------------- iw_port (x32) ----------------------------+
 PCS RX --->| iw_rx_link --+--> iw_ibuf (128 KB cells, lane queues, credit) --+     |
            |  (LSN, ACK,  |        ^  descriptors          | read engine     |     |
            |   NAK)       +--> iw_lookup <-> iw_fwd_table   |                 |     |
            |                       |                        v                 |     |
            |                       +-------------> iw_order_window            |     |
            +-----------------------------------------|-----------------------|-----+
                                                      | requests               | beats
                                                      v                        v
                              iw_sw_alloc (+ iw_vl_arb per output) ----> iw_xbar (33 columns)
                                                      | charges                | staging
            +-----------------------------------------|-----------------------|-----+
 PCS TX <---| iw_tx_link (VL/LSN rewrite, CRC, credit, control beats,        <--+     |
            |             iw_tx_replay: 64 KB replay buffer, go-back-N)               |
            +------------------------------------------------------------------------+
 APB   <--> iw_regs (configuration, tables, counters, management queues) <-> iw_err_mon --> o_irq
```

## Features

What is built and runs at the top level:

- The whole receive, lookup, buffer, allocate, crossbar and transmit path with
  cut-through, on eight data VLs and the management lane.
- Link-level retry on the default build: LSNs, a 64 KB SECDED-protected replay
  buffer, cumulative ACK, NAK and go-back-N replay on NAK or timeout, replay
  room charged at commit, and the link init handshake, as model checked.
- Receive checks: CRC-32, length, runt, giant and framing errors, stomped
  CRCs, bad headers and out-of-sequence packets.
- Absolute per-VL credit limits in 64-byte blocks, control beats on interval
  and threshold, resynchronization of blocks received.
- Forwarding tables of 16,384 entries in four interleaved banks per port with
  SECDED and hitless writes from APB. Adaptive blocks of 2^A entries
  (A = 0, 1, 2), per-candidate SL-to-VL mapping and candidate removal.
- The ordering window with slot generations, speculative requests and express
  commits, and the separable two-iteration allocator with up to four
  candidates per request and a registered commit stage.
- Input buffers of 1,024 cells with per-VL reserved and shared credit. A
  double-bit error in a pointer or descriptor halts the port until it is
  reset.
- Output VL arbitration with high and low weighted tables and the high limit.
- Link-down failover, HOQ and switch lifetime discards, stranded-packet
  counting, per-port reset, registers, per-port discard, error and lane
  counters, error logs, interrupts, and the management receive and transmit
  queues (with a stomp flag and a cancel for software).
- RAM wrappers that map every array over 4,096 bits to the PDK's memory
  macros, with simulation models of their own.

The shipped builds are the default build (`ADAPTIVE_EN=1`, `RETRY_EN=1`) and
the base build (`ADAPTIVE_EN=0`, `RETRY_EN=0`).

## Documents

All documents are in `doc/`, and the register header is `sw/iw_regs.h`.

| Document | Contents |
|---|---|
| Iwate-SW interface specification | Ports, wire format, link protocol and retry, forwarding, order, discards, reset and registers |
| Iwate-SW architecture | Units, data path, allocation, output VL arbitration and latency budget |
| Iwate-SW verification | Test plan, the testbenches, what runs in CI and what does not |
| Design review | Review cases, their fixes and covering tests |
| Link protocol models | Model checking of the link protocol |
| Iwate-SW synthesis | Unit synthesis at the slow corner of ASAP7, memory macros |

The tools that run each step, and their versions, are listed in
`tools/README.rst`.

## Build and test

The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the default build and on the
base build. `make test` runs every unit test in the team simulator and in
Verilator, and every top-level test on both builds in the team simulator: the
8-port tests of `tb_switch`, the two-switch test of `tb_fabric`, and the
32-port latency and recovery tests. It ends with a line
`N passed, N failed` for each simulator. Tests listed in
`dv/tests/known_failing.txt` are reported as known issues and do not fail the
target. `make elab` runs the synthesis lint with chip rules on both builds.
`.ci/run` installs what the run needs and calls the test command, with lint
beside the rest.

Other targets, outside CI:

| Target | What it runs |
|---|---|
| `make targets` | The 32-port throughput, saturated throughput and line-rate tests and the two-switch spreading and periodic-traffic tests, each over an hour in the simulator |
| `make test SIM=verilator TOP_IN_VERILATOR=1` | The top-level tests in Verilator |
| `make mutants` | The mutant table, each row on its own copy of `rtl/` against its unit test |
| `make synth`, `make synth-unit UNIT=<module>` | Synthesis of the switch unit by unit, or of one unit |
| `make model` | The link protocol models |

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
RESULTS_TABLE

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test
or a weakness found by reasoning.

KNOWN_ISSUES
