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
  room charged at commit, and the link init handshake, as model checked. A
  packet that the input buffer refuses is not acknowledged, so the sender
  replays it.
- Receive checks: CRC-32, length, runt, giant and framing errors, stomped
  CRCs, bad headers and out-of-sequence packets.
- Absolute per-VL credit limits in 64-byte blocks, control beats on interval
  and threshold, resynchronization of blocks received. With retry, a packet
  dropped at its verdict gives its credit back at once, so that the advertised
  limit does not move back (see the known issues for the case where it still
  does).
- Forwarding tables of 16,384 entries in four interleaved banks per port with
  SECDED and hitless writes from APB. Adaptive blocks of 2^A entries
  (A = 0, 1, 2), per-candidate SL-to-VL mapping and candidate removal.
- The ordering window with slot generations, speculative requests and express
  commits, and the separable two-iteration allocator with up to four
  candidates per request and a registered commit stage.
- Commit-order starts: every input starts its committed packets in commit
  order as soon as its read engine has room, and each crossbar column passes
  from one input to the next on the last beat of a packet, without a round
  through the allocator.
- Input buffers of 1,024 cells with per-VL reserved and shared credit. A
  double-bit error in a pointer or descriptor halts the port until it is
  reset.
- Output VL arbitration with high and low weighted tables and the high limit.
- Link-down failover, HOQ and switch lifetime discards, stranded-packet
  counting, per-port reset (registered once in each port), registers,
  per-port discard, error and lane counters, error logs, interrupts, and the
  management receive and transmit queues (with a stomp flag and a cancel for
  software).
- RAM wrappers that map every array over 4,096 bits to the PDK's memory
  macros, with simulation models of their own.

The shipped builds are the default build (`ADAPTIVE_EN=1`, `RETRY_EN=1`) and
the base build (`ADAPTIVE_EN=0`, `RETRY_EN=0`).

## Documents

All documents are in `doc/`, and the register header is `sw/iw_regs.h`.

| Document | Contents |
|---|---|
| Iwate-SW interface specification | Ports, wire format, link protocol and retry, forwarding, order, discards, reset and registers |
| Iwate-SW architecture | Units, data path, allocation, commit queues and starts, output VL arbitration, input buffer credit and latency budget |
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
base build. `make test` runs both simulators at once from one pool of jobs.
The team simulator runs every unit test and every top-level test on both
builds: the 8-port tests of `tb_switch`, the two-switch test of `tb_fabric`,
the 32-port latency test on both builds and the 32-port recovery test on the
base build. Verilator runs every unit test except the two allocator
testbenches. Each simulator ends with a line `N passed, N failed`. Tests
listed in `dv/tests/known_failing.txt` are reported as known issues and do not
fail the target. `make elab` runs the synthesis lint with chip rules on both
builds. `make mutants` runs the mutant table, each row on its own copy of
`rtl/` against its unit test. `.ci/run` installs what the run needs and calls
the test command, with lint and mutants beside the rest.

Other targets, outside CI:

| Target | What it runs |
|---|---|
| `make targets` | The 32-port throughput, saturated throughput and line-rate tests, the two-switch spreading and periodic-traffic tests (each 45 minutes to over an hour in the team simulator), and the default build's 32-port recovery test |
| `make test TOP_IN_VERILATOR=1` | Also the 8-port top-level tests in Verilator |
| `make coverage` | Line and branch coverage in Verilator over the unit tests and the 8-port top-level tests, per RTL file |
| `make synth`, `make synth-unit UNIT=<module>` | Synthesis of the switch unit by unit, or of one unit |
| `make model`, `make model-start` | The link protocol models, and the packet-level model of the commit queues and starts |

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Uncontended latency, first beat in to first beat out, 32 ports | at most 40 cycles | 32 cycles on both builds, the default build with retry | `make test` (`latency.default`, `latency.base`) |
| Recovery, 32 ports: stranded packets counted after a link drop | within HOQ limit + 64 cycles (1,088) | base build: all 213 stranded packets counted between 933 and 1,068 cycles, but the run fails its end-of-test flush count (listed); default build: missed on the previous start path, one of 193 stranded packets never counted | `make test` (`recovery.base`), `make targets` (`recovery.default`) |
| Allocation to a downed port | stops within 4 cycles | not measured: the test sees only that the port's transmit side offers nothing | `make test` (`recovery.base`) |
| Throughput, 32 ports, 256-byte packets, uniform, 8 VLs, 400 Gb/s offered | every output at least 360 Gb/s | missed: 160.1 Gb/s at the weakest output, default build, on the commit-order start path with express chaining (taken out after its review; it left the 8-port figure unchanged); 105.2 Gb/s on the previous start path | `make targets` (`throughput.default`) |
| Line rate, 128-byte packets, 32 ports | every output within 1% of the offered load | not measured on this release | `make targets` (`line_rate`) |
| Adaptive spreading, two switches joined by four links | 3.6 links' worth, each link within 10% of the mean | missed: 585.8 Gb/s over the four links (1.46 links' worth), each within 0.5% of the mean, default build, measured on the previous start path; periodic traffic not run | `make targets` (`fabric_spread.default`, `fabric_periodic`) |
| Allocator at 450 MHz, slow corner | met at 32 ports | not synthesized whole on this release; its commit queues and starts alone miss by 165.9 ps at 8 ports (-53 ps estimated) | `make synth-unit UNIT=iw_alloc_queues UNIT_PARAMS=NUM_PORTS=8` |
| Registers at 450 MHz, slow corner, 32 ports | met | +235.4 ps, +31 ps estimated | `make synth-unit UNIT=iw_regs` |
| One port at 450 MHz, slow corner, 32 ports | met | missed by 4,010.4 ps (-205 ps estimated), on sources before the last link-layer, reset and start-path changes | `make synth-unit UNIT=iw_port` |
| Crossbar at 450 MHz, slow corner, 32 ports | met | +127.7 ps, +7 ps estimated, on sources before the commit-order starts | `make synth-unit UNIT=iw_xbar` |
| Error monitor at 450 MHz, slow corner, 32 ports | met | +258.9 ps, +51 ps estimated, previous release's sources | `make synth-unit UNIT=iw_err_mon` |
| Receive link layer at 450 MHz, slow corner | met | +138.0 ps, +7 ps estimated, previous release's sources | `make synth-unit UNIT=iw_rx_link` |
| Mutants of the units with their own tests | every row killed, proved equivalent or one of at most two waivers | 21 of 28 rows killed, m20 proved equivalent by a sequential equivalence check, m06 and m08 waived; the allocator's four rows (m03, m19, m27, m33) undecided, because its unit test fails without a mutant | `make mutants` |
| Link messages model | no error, no deadlock | 3,821,140 states, all properties hold | `make model` |
| Link pipeline model | no error, no deadlock | 414,440 states, all properties hold | `make model` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test
or a weakness found by reasoning. The tests named here are listed in
`dv/tests/known_failing.txt` with their reasons.

- Throughput misses its target: 160.1 Gb/s at the weakest of 32 outputs
  against 360 Gb/s (see the results). The test's cycle accounting at 32 ports
  shows outputs sending in 35% of their cycles and waiting 63% with their next
  packet started but not yet at the output, because a packet waits in commit
  order for the slower of its input and its output. The allocator's own
  32-port throughput phase carries 0.34 of beat slots where 0.78 is needed
  (`sw_alloc`). The start path's queue model gives 0.73 if an input may issue
  any started packet whose column it owns; that change is not designed or
  reviewed.
- One flow of 128-byte packets commits every other cycle, so it reaches half
  the beat rate (`sw_alloc_flow`). Express chaining fixed this in a trial
  build, but its review found that a chaining lane locks the input's other
  lanes out of round commits, so it is not in this release (see the design
  review). The 32-port line-rate test has not been run on this release; in
  the trial build with chaining each output carried what its host offered,
  and the test failed because the hosts offered 384 Gb/s instead of 400.
- Adaptive spreading over two switches misses its target (see the results),
  because each output carries about 150 Gb/s; the periodic-traffic test has
  not been run.
- Timing at 450 MHz: one port misses by 4,010.4 ps, worst on paths from the
  replay buffer's next LSN, then in the input buffer (port reset to the link
  RAM write data -1,390.8 ps, lookup result to the descriptor RAM write data
  -1,340.2 ps). The allocator has not been synthesized whole on this
  release's sources; its commit queues miss by 165.9 ps at 8 ports from the
  downed-output input through the flush logic, and an earlier build of the
  whole allocator at 8 ports missed by 853.6 ps. The transmit link layer with
  retry has not been synthesized: its six-entry beat FIFO is 6 bits over the
  synthesis memory limit. The whole switch has not been synthesized, and
  nothing has been placed or routed.
- Retry under CRC errors on every link (`retry_errors.default`): the input
  buffer's credit check fires and an advertised limit moves back, which the
  hosts flag. With the retry and buffer credit fixes alone the test passed;
  with the commit-order starts merged it fails, for a cause not yet found.
  After a port reset in mid-traffic the link-pair testbench sees more credit
  than the partner's free cells and less replay room than the packets
  outstanding (`link_pair`), and in Verilator its random run sees a port's
  credit go below zero. Packets dropped for sequence at their verdict are
  counted as DISC_BAD_PKT instead of DISC_SEQ.
- Found by reasoning: with retry, until a dropped packet's own cells are
  freed, the credit promised on its VL can exceed the free cells by those
  cells, so a sender filling the gap with one-cell packets could be refused
  (and then replayed). The buffer's checks that credit is backed by free cells
  are therefore built only without retry, and the forward check on the
  advertised limit pauses for three cycles after a link restart.
- PORT_RESET of a port with a packet started just before the reset, whose
  first beat had not left, loses that packet without a DISC_RESET count and
  leaves its output 7 blocks of credit short (`port_reset_both.default`). With
  every ACK of the reset port's host lost after the reset, the allocator
  commits beyond the port's replay room and the port reaches 512 packets
  outstanding, where fewer may be (`port_reset_input.default`,
  `port_reset_output.default`, `port_reset_both.default`). Found by
  reasoning: the allocator still uses the port reset without a register of
  its own.
- After a link drop longer than the HOQ limit, nothing is sent to the port in
  the 600 cycles after it returns: packets for it wait in other inputs' lane
  queues without reaching a lane head (`link_flap`). After a drop and return,
  the port counts 9 DISC_FLUSH where the testbench allows 3
  (`link_rejoin.default`); with commit-order starts more packets can be
  started toward a port when its link drops, and whether the bound or the
  design is wrong is not yet analysed.
- A double-bit error in a cell of a started packet makes the packet leave
  stomped, and on the default build a second copy then leaves with a good CRC
  (`ecc_buffer.default`); the test passed before the start path, retry and
  buffer credit changes were merged together.
- The recovery target is met on the base build, but that run then fails its
  end-of-test check because port 31 counts 3 DISC_FLUSH where the testbench
  allows at most 2 since the commit-order starts (`recovery.base`). On the
  default build one of 193 stranded packets is never counted
  (`recovery.default`, in `make targets`).
- More than eight distinct candidate sets among the stranded packets of one
  input fall back to one discard a cycle: 300 packets of 56 sets are counted
  1,351 cycles after the drop, past the limit of 1,088 (`strand_masks`).
- Output VL arbitration does not follow the low table's weights when every
  VL of an output is backlogged with single-beat packets, and the high
  table's VL is not served beside the low table (`vl_arb`). A fix that holds a
  new pass for VLs seen waiting exists, but it cost the allocator's 32-port
  throughput phase (0.71 against 0.78), so it is not in this release.
- Found by reasoning in the express chaining review, and present in this
  release: a round commit taken from an input in the first cycle of its reset
  may be pushed after the queue clear and never start, and a window discard
  of a slot in the cycle the commit stage takes it would count the packet and
  send it. Neither has a test.
- A management transmit can be cancelled only until its port has been active
  once since GO.
- The top-level tests have not been run in Verilator: no Verilator build of
  the 8-port switch testbench finished on the build machine, whose C++ is over
  200 MB. The allocator's two unit testbenches are left out of Verilator for
  the same reason. CI runs the other unit tests in both simulators and the
  top-level tests in the team simulator only.
- The allocator's mutant m19 survives its unit test.
- Coverage has a target (`make coverage`) that is not in CI and has not been
  run over the top-level tests; over the first six units it gave 83.1% of
  lines and 81.1% of branches. Formal proofs are not started.
- CI takes far longer than its ten-minute aim: `.ci/run` on a fresh clone
  took 51 minutes on 8 cores, of which the mutants took about 30 minutes
  beside the tests, and Verilator lint of the two 32-port builds runs for over
  half an hour on a loaded machine.
- The memory macros' simulation models assume that a read output holds until
  the next read and that a read of the word being written returns the old
  word.
