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
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on the default build and on the
base build. `make test` runs every unit test in the team simulator, all but
the two allocator testbenches in Verilator, and every top-level test on both
builds in the team simulator: the
8-port tests of `tb_switch`, the two-switch test of `tb_fabric`, the 32-port
latency test on both builds and the 32-port recovery test on the base build. It ends with a line
`N passed, N failed` for each simulator. Tests listed in
`dv/tests/known_failing.txt` are reported as known issues and do not fail the
target. `make elab` runs the synthesis lint with chip rules on both builds.
`make mutants` runs the mutant table, each row on its own copy of `rtl/`
against its unit test. `.ci/run` installs what the run needs and calls the
test command, with lint and mutants beside the rest.

Other targets, outside CI:

| Target | What it runs |
|---|---|
| `make targets` | The 32-port throughput, saturated throughput and line-rate tests and the two-switch spreading and periodic-traffic tests, each over an hour in the simulator, and the default build's 32-port recovery test, which ends at its 40-minute time limit |
| `make test SIM=verilator TOP_IN_VERILATOR=1` | The top-level tests in Verilator |
| `make coverage` | Line and branch coverage in Verilator over the unit tests and the 8-port top-level tests, per RTL file |
| `make synth`, `make synth-unit UNIT=<module>` | Synthesis of the switch unit by unit, or of one unit |
| `make model` | The link protocol models |

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Uncontended latency, first beat in to first beat out, 32 ports | at most 40 cycles | 33 cycles, default build with retry | `make test` (`latency.default`) |
| Recovery, 32 ports: stranded packets counted after a link drop | within HOQ limit + 64 cycles (1,088) | base build: all 223 of 245 stranded packets counted between 933 and 1,068 cycles; default build: missed, 169 of 193 counted as DISC_STRANDED at the deadline | `make test` (`recovery.base`), `make targets` (`recovery.default`) |
| Allocation to a downed port | stops within 4 cycles | not measured: the test sees only that the port's transmit side offers nothing | `make test` (`recovery.base`) |
| Throughput, 32 ports, 256-byte packets, uniform, 8 VLs, 400 Gb/s offered | every output at least 360 Gb/s | not measured on this release; the last 32-port run, on the previous release, gave 105.2 Gb/s | `make targets` (`throughput`) |
| Line rate, 128-byte packets, 32 ports | every output within 1% of the offered load | not measured | `make targets` (`line_rate`) |
| Adaptive spreading, two switches joined by four links | 3.6 links' worth, each link within 10% of the mean | not measured | `make targets` (`fabric_spread`, `fabric_periodic`) |
| Allocator at 450 MHz, slow corner | met at 32 ports | 32 ports not run on this release; at 8 ports -853.6 ps worst slack, -672 ps with estimated layout wires | `make synth-unit UNIT=iw_sw_alloc UNIT_PARAMS=NUM_PORTS=8` |
| Error monitor at 450 MHz, slow corner, 32 ports | met | +258.9 ps, +51 ps estimated | `make synth-unit UNIT=iw_err_mon` |
| Registers at 450 MHz, slow corner, 32 ports | met | -328.6 ps, +16 ps estimated | `make synth-unit UNIT=iw_regs` |
| Receive link layer at 450 MHz, slow corner | met | +138.0 ps, +7 ps estimated | `make synth-unit UNIT=iw_rx_link` |
| Link messages model | no error, no deadlock | 3,821,140 states, all properties hold | `make model` |
| Link pipeline model | no error, no deadlock | 414,440 states, all properties hold | `make model` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test
or a weakness found by reasoning.

- Throughput is far below the target and was not measured at 32 ports on
  this release, because a 32-port run takes over an hour in the simulator and
  is left to `make targets`. At 8 ports (`+test=throughput`, which does not
  count for the target) outputs carry about 114 Gb/s. The test's cycle
  accounting shows why: an output sends a beat in 25% of its cycles and waits
  with its next packet started but not yet out in 48%, because a packet
  starts only after its input and its output have both issued the previous
  one. A proposal that starts packets in commit order and passes each column
  on the last beat was reviewed (see the design review), but a trial build
  reached only 180 Gb/s at 8 ports and failed the allocator's own test, so it
  is not in this release.
- One flow of 128-byte packets commits every other cycle, so it reaches half
  the beat rate (`sw_alloc_flow`). The line-rate test is in `make targets` and
  has not been run.
- The allocator misses 450 MHz: -853.6 ps at 8 ports, worst in the start
  pairing of the commit queues, fed by the port reset without a register of
  its own, and -367 ps in its request stage. It has not been synthesized at
  32 ports on this release (the previous release missed by 6,775 ps).
- One port misses 450 MHz by 1,218 ps (-219 ps estimated), measured on
  sources before the retry link layers and the split of the input buffer
  were merged, on paths from the descriptor arrival time to the descriptor
  macros' write data and from the port reset. The registers miss by 328.6 ps
  by the timing report. The transmit link layer without retry misses by
  129 ps, and with retry it has not been synthesized. The crossbar was not
  timed on this release: its run was stopped for lack of memory after its
  layout estimate had reported 7 ps to spare. The whole switch has not been
  synthesized, and nothing has been placed or routed.
- Retry loses or duplicates data under errors. With CRC errors on every link
  (`retry_errors.default`) some packets are delivered twice with a good CRC
  and others are lost after a stomped copy. The input buffer returns a
  packet's credit only when its cells are freed, so a packet dropped at its
  verdict steps the advertised limit back (`rx_errors.default`,
  `retry_wrap.default`, `irq_causes.default`). After a link drop one packet is
  dropped as a bad header when the link returns (`retry_link_drop`). A port
  reset in mid-traffic leaves one credit too many and the replay room 26 beats
  short in the link-pair testbench (`link_pair`).
- Found by reasoning and not yet tested: a packet that the input buffer drops
  at admission is still acknowledged by the receive link, so with retry it is
  lost; packets dropped for sequence at their verdict are counted as
  DISC_BAD_PKT instead of DISC_SEQ; after a restart a port may send data
  within four cycles of ACTIVE, before its first control beat.
- After a global reset in mid-traffic, every port of the default build counts
  three framing errors that the reference model does not predict
  (`reset_traffic.default`).
- After PORT_RESET of one port, packets from other inputs leave on the reset
  port where the specification discards them as for a link down, and the
  port's control beats can be spaced past their limit (`port_reset_*`,
  `ecc_pointer`).
- After a link drop longer than the HOQ limit, nothing is sent to the port
  when it returns, and the input buffer's credit-limit assertion fires
  (`link_flap`).
- The recovery target is missed on the default build: at the deadline only
  169 of 193 stranded packets are counted, one failover discard is missing at
  the end, and the run then slows until the 32-port time limit stops it
  (`recovery.default`), so that run is left to `make targets`. The base build
  meets the target.
- More than eight distinct candidate sets among the stranded packets of one
  input fall back to one discard a cycle: 300 packets of 56 sets are counted
  1,351 cycles after the drop, past the limit of 1,088 (`strand_masks`).
- Output VL arbitration does not follow the low table's weights when every
  VL of an output is backlogged with single-beat packets, and the output then
  carries about 15% of its line rate (`vl_arb`).
- A double-bit error in a cell after the packet has started does not stomp
  the packet on the default build (`ecc_buffer.default`). A corrected error in
  a next pointer is logged with the wrong source (`ecc_pointer`).
- A management transmit can be cancelled only until its port has been active
  once since GO.
- The two-switch test fails: packets leave switch 1 on its link ports where
  the reference model predicts no legal output (`fabric_mixed`). The
  spreading and periodic-traffic targets have tests in `make targets` that
  have not been run.
- The top-level tests have not been run in Verilator, and the allocator's
  two unit testbenches are left out of Verilator because no Verilator build
  of them has completed. CI runs the other unit tests in both simulators and
  the top-level tests in the team simulator only.
- The allocator's mutant m19 survives its unit test and is listed as a known
  issue. The other 27 rows with a unit test pass.
- Coverage has a target (`make coverage`) that is not in CI and has not been
  run over the top-level tests. Formal proofs are not started.
- The synthesis lint still warns of a read past the end of a three-entry
  FIFO (`iw_fifo`).
- CI takes far longer than its ten-minute aim: `.ci/run` on a fresh clone
  took 48 minutes on 8 cores, mostly in the top-level tests and in Verilator
  lint, which spends about 16 minutes of one core on each 32-port build (the
  unrolled loops of `iw_alloc_round`). On a two-core machine CI may not
  finish within two hours.
- The memory macros' simulation models assume that a read output holds until
  the next read and that a read of the word being written returns the old
  word.
