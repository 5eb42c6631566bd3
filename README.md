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
  dropped at its verdict gives its credit back at once, and a packet the
  buffer refuses takes no credit, so that the advertised limit never moves
  back.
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
  reset. Queued packets are counted in groups by their candidate outputs, so
  that a group stranded by link drops is counted in one step.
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
| Iwate-SW architecture | Units, data path, input buffer, allocation with scheduled starts and the two-cycle loop, crossbar and staging, output VL arbitration, sizing and latency budget (the design it describes is not yet built, see the known issues) |
| Iwate-SW verification | Test plan, the testbenches, what runs in CI and what does not |
| Design review | Review cases, their fixes and covering tests |
| Link protocol models | Model checking of the link protocol |
| Iwate-SW synthesis | Unit synthesis at the slow corner of ASAP7, memory macros |

The tools that run each step, and their versions, are listed in
`tools/README.rst`.

## Build and test

The test command is:

```
make ci
```

`make ci` runs `make lint test elab mutants` from one pool of job slots, the
longest steps first, and ends with the totals of each simulator. `make lint`
runs Verilator `-Wall` and slang on the default build and on the base build.
`make test` runs both simulators at once from one pool of jobs. The team
simulator runs every unit test and every top-level test on both builds: the
8-port tests of `tb_switch`, the two-switch test of `tb_fabric`, and the
32-port latency, recovery and stranded-packet tests. Verilator runs every
unit test except the allocator's testbenches. Each simulator ends with a line
`N passed, N failed`. Tests listed in `dv/tests/known_failing.txt` are
reported as known issues and do not fail the target. `make elab` runs the
synthesis lint with chip rules on both builds. `make mutants` runs the mutant
table, each row on its own copy of `rtl/` against its unit test or an 8-port
top-level test, and prints the count of each outcome. `.ci/run` installs what the run needs and calls
`make -k ci`, sized to the cores it is given.

Other targets, outside CI:

| Target | What it runs |
|---|---|
| `make targets` | The 32-port throughput, saturated throughput and line-rate tests, the two-switch spreading and periodic-traffic tests (each 45 minutes to over an hour in the team simulator) |
| `make test TOP_IN_VERILATOR=1` | Also the 8-port top-level tests in Verilator |
| `make coverage` | Line and branch coverage in Verilator over the unit tests and the 8-port top-level tests, per RTL file |
| `make synth`, `make synth-unit UNIT=<module>` | Synthesis of the switch unit by unit, or of one unit |
| `make model`, `make model-start` | The link protocol models, and the cycle-level start path model of scheduled starts at 32 ports |

## Measured results

Figures from the team simulator unless the row says otherwise.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Uncontended latency, first beat in to first beat out, 32 ports | at most 40 cycles | 32 cycles on both builds, the default build with retry, and 33 cycles for a 4,160-byte packet arriving at 400 Gb/s; 40 cycles with MAX_RX_IDLE idle cycles in one stretch after the first beat and 32 with them spread | `make test` (`latency`, `latency_idle`, both builds) |
| Recovery, 32 ports: stranded packets counted after a link drop | within HOQ limit + 64 cycles (1,088) | default build: all 166 stranded packets counted between 933 and 1,068 cycles after the drop, 4 of them at the dropped port; base build: all 213 counted between 933 and 1,068 cycles, 3 of them at the dropped port | `make test` (`recovery.default`, `recovery.base`) |
| Stranded packets of 56 candidate sets on one input, 8 ports | within HOQ limit + 64 cycles (1,088) | all 300 counted 1,063 cycles after the drop | `make test` (`strand_masks.default`) |
| Allocation to a downed port | stops within 4 cycles | last commit to the port 0 cycles after `i_link_up` fell on the default build and 2 cycles before it on the base build; the allocator asserts the limit of 4 cycles on every port in every test | `make test` (`recovery.default`, `recovery.base`) |
| Throughput, 32 ports, 256-byte packets, uniform, 8 VLs, 400 Gb/s offered | every output at least 360 Gb/s | missed: 159.8 Gb/s at the weakest output (159.8 to 166.0), default build; 160.1 Gb/s with a trial of express chaining | `make targets` (`throughput.default`) |
| Line rate, 128-byte packets, 32 ports, a permutation on one VL | every output within 1% of the offered 400 Gb/s | missed: one flow of single-beat packets commits every other cycle in this release (`sw_alloc_flow`); with express chaining, which is not in this release, every output carried 341.7 Gb/s because the inputs' buffers filled, and the single-flow phase was not reached | `make targets` (`line_rate.default`) |
| Adaptive spreading, two switches joined by four links | 3.6 links' worth, each link within 10% of the mean | missed: 585.8 Gb/s over the four links (1.46 links' worth), each within 0.5% of the mean, default build, measured on an earlier start path; periodic traffic not run | `make targets` (`fabric_spread.default`, `fabric_periodic`) |
| Allocator at 450 MHz, slow corner, 32 ports | met | missed by 747.3 ps (-554 ps estimated), on the previous release's sources | `make synth-unit UNIT=iw_sw_alloc` |
| One port at 450 MHz, slow corner, 32 ports | met | missed by 385.2 ps (-142 ps estimated, 201,528 cells) with the allocator, monitor and register inputs at their neighbours' delays, on sources digest 0f9e074f4511; the worst paths are the transmit link's replay room and the input buffer's lane queues, as Iwate-SW synthesis, "One port", describes | `make synth-unit UNIT=iw_port` |
| Ordering window at 450 MHz, slow corner, 32 ports | met | missed by 55.0 ps (-79 ps estimated, 36,290 cells) with its inputs at their neighbours' delays, on sources digest 0f9e074f4511, only on the outputs that the port reset clears | `make synth-unit UNIT=iw_order_window` |
| Transmit link layer with retry at 450 MHz, slow corner | met | missed by 236.3 ps (-58 ps estimated, 63,691 cells) with its inputs at their neighbours' delays, on this release's sources; the ACK window meets the clock, and the replay room (from the staging head beat's length to `room_r`) and link up still fail, as Iwate-SW synthesis, "Transmit link layer", describes | `make synth-unit UNIT=iw_tx_link` |
| Registers at 450 MHz, slow corner, 32 ports | met | +163.7 ps, +3 ps estimated, on this release's sources | `make synth-unit UNIT=iw_regs` |
| Crossbar at 450 MHz, slow corner, 32 ports | met | +73.8 ps by the timing report, missed by 217 ps by the estimate (discard flags under the half-cycle budget), on this release's sources | `make synth-unit UNIT=iw_xbar` |
| Error monitor at 450 MHz, slow corner, 32 ports | met | +260.4 ps, +48 ps estimated, on this release's sources | `make synth-unit UNIT=iw_err_mon` |
| Receive link layer at 450 MHz, slow corner | met | +124.1 ps, +22 ps estimated, on this release's sources | `make synth-unit UNIT=iw_rx_link` |
| Mutant table, 30 single-line faults | every row killed, proved equivalent or one of at most two waivers | 27 of 30 killed, m20 proved equivalent at 4 ports and m08 at 2 ports, m19 waived (argued equivalent, not proved) | `make mutants` |
| Start path model of scheduled starts, 32 ports, 256-byte packets, uniform, 8 VLs, 400 Gb/s offered | least-loaded output at least 0.78 beat a cycle | 0.798 to 0.816 beat a cycle (seeds 1 to 3), mean 0.828 to 0.830; single flows of 128 to 4,160 bytes and a permutation of 128-byte flows carry 0.9999 to 1.0001 of the offered load; the loop as first planned gives 0.774 | `make model-start` |
| Link messages model | no error, no deadlock | 3,821,140 states, all properties hold | `make model` |
| Link pipeline model | no error, no deadlock | 414,440 states, all properties hold | `make model` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test
or a weakness found by reasoning or review. The tests named here are listed in
`dv/tests/known_failing.txt` with their reasons.

- The start path, the input buffer and the output staging are designed again
  as scheduled starts, and the design is written into the architecture
  document and the specification, modelled (`make model-start`) and reviewed
  twice, but its RTL is not in this release. The allocator, the ordering
  window, the input buffer and the crossbar still follow commit-order starts.
  Not built: booking counts and the two-cycle allocation loop, dependent
  requests, starts that put beat k on the crossbar row START_LAT + k cycles
  after the commit, the input buffer's eight banks with the 896-cell pool
  (the configuration limit of 896 that the specification gives is not
  enforced), the slow-packet mark and mask, RD_UNDERRUN, the one-hot crossbar
  without column turns, 64-beat staging FIFOs with admission counted by
  booking, discards of committed packets counted as DISC_FLUSH at the output,
  the replay room of unsent beats returned at a short packet's last beat, and
  the reset rules that go with them. The second review of the
  design has three high, two medium and five low cases, all open (see the
  design review).
- Throughput misses its target by more than half: 159.8 Gb/s at the weakest
  of 32 outputs against 360 Gb/s (see the results). The test's cycle
  accounting showed every output sending in 35% of its cycles and waiting in
  64% with its next packet started but not yet at the output, because with
  commit-order starts each packet waits in commit order for the slower of its
  input and its output. The scheduled starts above are the replacement, not
  yet built. The allocator's own 32-port throughput test reaches 0.3645 beat
  a cycle at the least loaded output against the 0.477 of the earlier
  commit-queue model (`sw_alloc_rate`).
- One flow of 128-byte packets commits every other cycle, so it reaches half
  the beat rate (`sw_alloc_flow`) and the 32-port line-rate test misses. Express
  chaining, reworked after its first review and reviewed twice more, made one
  flow commit every cycle on its own branch, and the 32-port permutation then
  carried 341.7 Gb/s on every output, with the inputs' buffers full. Merged
  with this release's other changes, the allocator's 32-port throughput phase
  fell from 0.34 to 0.27 and left 80 committed packets unstarted after its
  drain, and `link_flap` and `link_rejoin` counted framing errors at the
  dropped port on both builds, so it is not in this release. At the reset `CTL_THRESHOLD` of 8
  blocks, 128-byte packets at 400 Gb/s with their control beats need 104% of
  the beat slots, so the target tests run with 32 blocks in the switch and the
  hosts.
- Adaptive spreading over two switches misses its target (see the results),
  because each output carries about 150 Gb/s. The periodic-traffic test has
  not been run.
- Timing at 450 MHz is missed by the allocator (747.3 ps at 32 ports, in its
  port reset into the commit queues, its request stage and its accept
  stages), by one port (385.2 ps, worst in the transmit link's replay room
  and the input buffer's lane queues, before buffering), by the ordering
  window's reset-gated outputs (55.0 ps) and by the transmit link
  layer with retry (236.3 ps, see the next item). The allocator figure was
  taken on sources before some of this release's changes (see the results).
  The whole
  switch has not been synthesized, and nothing has been placed or routed.
- The transmit link layer with retry misses 450 MHz by 236.3 ps (-58 ps
  estimated, `make synth-unit UNIT=iw_tx_link`). These paths of the current
  sources fail:
  - the staging head beat's length (`i_st_data`) to the replay room register
    `room_r`, -236.3 ps
  - the allocator's charge to `pend_pkts_r`, -119.4 ps
  - `i_link_up` to the credit counters (-119.1 ps), `o_link_active_nxt`
    (-117.5 ps), `o_tx_valid` (-109.4 ps) and the flush count (-61.6 ps)
  - the staging sideband, through `issue_new`, to `win_count_r` (-115.0 ps)
    and `out_count_r` (-81.2 ps)

  The path from `i_link_up` to `o_tx_valid` cannot meet its input and output
  budgets without a register. A register breaks the specification's rules
  that a port offers nothing and is DOWN while `i_link_up` is low, which the
  transmit link's unit test checks cycle by cycle.
- Found by reasoning: with retry, an outstanding packet that had left whole
  once is counted only by the replay flush at the next link init, also when
  the partner had refused that copy and a replay was requested or running at
  the drop. While the link stays down such a packet is counted nowhere. The
  tests drop links only on clean wires, so none has shown it.
- The specification does not bound how many packets one link drop may abort
  at an output, so the testbench's per-port DISC_FLUSH bound at a dropped
  output is loose, and only the total over all ports is exact.
- The cases of the review of the input buffer's stranded-packet groups each
  have a directed test (`strand_retire_cycle`, `strand_retire_twice`,
  `strand_widened`, `strand_late`, `strand_commit`, `strand_verdict`,
  `strand_port_reset`, and `strand_all_32` at 32 ports), seed 1 only, and
  each passes on both builds. With retry the final check allows a bad copy discarded before
  its verdict only DISC_STRANDED, and a replayed copy a second count only as
  DISC_DOWN, where the specification also allows other reasons that no test
  exercises, and both bounds are loose by the copies that a test marks as
  possibly lost. On both builds inputs
  count DISC_FLUSH for packets committed to a downed output, where the
  specification counts these at the output, and the testbench tolerates it.
  With every link of 32 ports falling at once, one input's stranded count
  lands in about the last cycle of the 64-cycle margin. `strand_widened`
  cannot see which group a packet joined, `strand_commit` checks exact counts
  but not the deadline, and the fatal ECC stop with a port reset is not
  tested. Packets of a candidate set folded into a covering or widened group
  are counted only when they reach the window if just the outputs of their
  own set drain, and can miss the limit of HOQ plus 64 cycles.
- Packets dropped for sequence at their verdict after they were written are
  counted as DISC_BAD_PKT instead of DISC_SEQ (found by reasoning, no test).
- Found by reasoning: with retry, until a dropped packet's own cells are
  freed, the credit promised on its VL can exceed the free cells by those
  cells. The buffer's checks that credit is backed by free cells are built
  only without retry.
- The output VL arbiter sees a VL waiting only through the windows' round
  offers, which come again ROUND_LAT + 2 cycles apart, so it keeps the VLs
  offered over that many cycles in which the output had room, where the
  specification names four cycles. A lane that follows its last commit with
  express requests is not seen at all, so such a VL can let another VL start
  a new pass while it still has weight left, which it then carries over (found
  by reasoning, no test). A packet that its output's credit or replay room
  does not fit does not count as waiting, so that a VL without credit does not
  hold up the others (`vl_blocked`).
- With a seed other than 1, `link_pair`'s random phase reports "port 0
  repeated a NAK after 2 cycles" (seed 2). The second NAK is for a bad packet
  that was out of sequence at its first beat, which the specification NAKs at
  once, and the testbench clears its record of that packet at the first NAK
  beat on the wire, although that beat was issued two cycles before the
  packet's request. The check is at fault, not the design, and is not yet
  fixed. CI runs seed 1.
- `retry_link_drop` and `adaptive_no_credit` drop links with a direct call
  from the test thread, which can run before the hosts' step of the same
  edge, so the beat that the test judges the drop by may be off by one. Both
  pass at seed 1, and other seeds were not tried.
- The testbench sets no time unit, so the team simulator rounds delays under
  a nanosecond to zero. Cycle-based results are not affected.
- RD_UNDERRUN, the read underrun counter of the specification, is not built.
  The four tests that read it (`rx_idle_limit`, `early_end_link`,
  `early_end_reset`, `bank_pressure`) fail on it, and the other top-level
  tests do not read it.
- A port reset that cuts packets short at their input leaves them out of the
  input's RX_PKTS, although the switch sends them on stomped, and the final
  counter check takes every packet that left as accepted. The specification
  does not say whether such a packet counts (`early_end_reset`).
- The top-level tests added for the scheduled starts fail on this release as
  listed (`rx_idle_limit`, `early_end_link`, `early_end_reset`,
  `bank_pressure`); `dep_order` and `vl_arb` pass on both builds. The 32-port
  `throughput`, `throughput_saturated` and `line_rate` were extended and have
  not been run on this release.
- A packet with more than MAX_RX_IDLE idle cycles after its commit leaves
  whole after idle cycles on its output, where the specification ends it with
  a stomped CRC and counts it, and one with its idle cycles before the commit
  starts out in the cycle its last beat comes in, not after it
  (`rx_idle_limit`).
- The pointer ECC test reaches one descriptor word and no list RAM word.
- A management transmit can be cancelled only until its port has been active
  once since GO.
- CI runs the top-level tests in the team simulator only. The 8-port
  `tb_switch` now builds in Verilator (about 16 minutes for the default build
  on the loaded build machine, with make's Verilator rule), and the allocator's
  grant checks, which stopped every run at time 0 on random start values, now
  wait for reset. Run by hand with make's command line on
  two builds that differ from this release (one before the last testbench
  merges, one with express chaining merged), every run of the first 13
  tests on both builds passed in Verilator (26 of 27), except
  `retry_errors.default` on the build without its testbench fix, which then
  passed on the later build, and the first 13 default-build tests of the later
  build passed. The base
  build's tests, the allocator's three unit testbenches and every 32-port test
  have not been run in Verilator: the allocator testbenches and the 32-port
  builds are too large for the build machine.
- Mutant m19 survives the allocator's unit test and is waived on an
  argument, not a proof: the sequential equivalence checks did not decide it.
  By reasoning no test can reach it (Iwate-SW verification, Mutants). Seven
  mutant kills stop first at an RTL assertion, not at a testbench check.
- Coverage has a target (`make coverage`) that is not in CI and has not been
  run over the top-level tests. Formal proofs are not started.
- CI is over its aims. `.ci/run` on a fresh clone with an empty HOME passed
  in 39.5 minutes on 8 cores and used 311 CPU-minutes, so on 2 cores it needs
  at least 155 minutes, more than the 100 minutes allowed there. It was not
  run on 2 cores. The team simulator's top-level tests of both builds and the
  mutant table hold most of the time (Iwate-SW verification, "CI cost").
- The memory macros' simulation models assume that a read output holds until
  the next read and that a read of the word being written returns the old
  word.
