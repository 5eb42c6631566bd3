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
  and threshold, resynchronization of blocks received. With retry, a bad
  packet and every packet that it puts out of sequence have their whole
  credit promised again at once, backed by their own cells and 140 cells kept
  for such drops, and a packet the buffer refuses takes no credit, so that
  the advertised limit never moves back. A dropped packet never waits for its
  lane: it is never queued, or it is removed from its lane's tail at its
  verdict, or the window discards it at once, and the freer takes it ahead of
  other work.
- Forwarding tables of 16,384 entries in four interleaved banks per port with
  SECDED and hitless writes from APB. Adaptive blocks of 2^A entries
  (A = 0, 1, 2), per-candidate SL-to-VL mapping and candidate removal.
- Scheduled starts: a commit fixes the crossbar cycle of every beat of its
  packet. The allocator books every input and output with a count of cycles
  until free and runs a round every cycle, two grant and accept iterations in
  a two-cycle loop, with up to four candidates per request. The ordering
  window presents normal requests and requests dependent on a pending packet,
  so one flow of single-beat packets commits every cycle. Each lane presents
  an urgent packet first, then a packet whose presentation failed, again at
  once, and otherwise its oldest packet that can bid. A packet passed over in
  8 cycles in which it could bid becomes urgent, and no packet that can bid is
  passed over in more than 10 such cycles.
- Input buffers of 1,024 cells in eight banks, with per-VL reserved and shared
  credit within a pool of 896 cells, so that a write always finds a bank that
  is not being read and reads never wait. With retry, 140 of the 896 cells are
  kept for the cells of packets dropped at their verdicts. A packet with more than
  MAX_RX_IDLE idle cycles waits for its tail, and a packet whose writer falls
  behind its reader is ended with a stomped CRC and counted in RD_UNDERRUN.
  A double-bit error in a pointer or descriptor halts the port until it is
  reset. Queued packets are counted in groups by their candidate outputs, so
  that a group stranded by link drops is counted in one step.
- A crossbar with one-hot column selects and a fixed three-cycle pipeline that
  never stalls, into a 64-beat SECDED-protected staging FIFO per output with
  admission counted at commit. A downed or reset output discards what its
  staging FIFO holds and receives and counts it as DISC_FLUSH. A restart
  from ACTIVE drops every beat that the output issued before it and has not
  yet offered to its PCS, and each flush, however many packets it holds,
  reaches DISC_COUNT in one step.
- Output VL arbitration with high and low weighted tables and the high limit.
- Credit starvation reservations: a data packet held back for credit for 256
  cycles reserves its output and VL for up to 512 cycles, so that smaller
  packets from other inputs cannot take every credit returned.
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
| Iwate-SW architecture | Units, data path, input buffer, allocation with scheduled starts and the two-cycle loop, crossbar and staging, output VL arbitration, sizing, the signals of the start path and the latency budget |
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

`make ci` runs `make lint test elab mutants formal` from one pool of job slots, the
longest steps first, and ends with the totals of each simulator. `make lint`
runs Verilator `-Wall` and slang on the default build and on the base build.
`make test` runs both simulators at once from one pool of jobs. The team
simulator runs every unit test and every top-level test on both builds: the
8-port tests of `tb_switch`, the two-switch test of `tb_fabric`, and the
32-port latency, recovery, stranded-packet and credit tests. Verilator runs
every unit test except the allocator's testbenches. Each simulator ends with a line
`N passed, N failed`. A test listed in `dv/tests/known_failing.txt` is
reported as a known issue, and does not fail the target, only when every
error of its run matches the pattern of its listed failure. `make elab` runs the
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
| `make pnr`, `make pnr-block BLOCK=<block>` | Synthesis and layout of every block, or of one, then the checks of the routed netlists (Iwate-SW synthesis, "Layout") |
| `make pnr-eq BLOCK=<block>`, `make pnr-eq-all`, `make gate-reset`, `make gate-test` | The netlist checks of a release: equivalence of each laid-out block's synthesized and routed netlists with its RTL, each block's netlists run from unknown values through reset, and `single_packet` on the 8-port switch built from its units' synthesized netlists (Iwate-SW verification, "Netlist checks") |
| `make model`, `make model-start` | The link protocol models, and the cycle-level start path model of scheduled starts at 32 ports |
| `make formal` | The formal proofs of the input buffer's command queue, the FIFO, the round-robin arbiter, the staging FIFO and the ordering window's lane at small sizes, two at a time, each result printed as it finishes (Iwate-SW verification, "Formal proofs") |

`make pnr` takes every block through synthesis and then place and route at the
slow and fast corners of ASAP7, and fails unless every net is routed, the
router leaves no violation, and setup and hold are met at both corners. The
register file and the error monitor are laid out whole at 32 ports. The port
is laid out unit by unit (its two link layers, lookup, forwarding table,
input buffer and ordering window), because whole it left 6,141 routing
violations. The crossbar and the allocator are laid out at 8 ports, because
at 32 they hold 1.65 and 2.85 million cells. The tools that run each step are
listed in `tools/README.rst`.

## Measured results

Figures from the team simulator unless the row says otherwise.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Uncontended latency, first beat in to first beat out, 32 ports | at most 40 cycles | 28 cycles on both builds, the default build with retry, and 29 cycles for a 4,160-byte packet arriving at 400 Gb/s; 36 cycles with MAX_RX_IDLE idle cycles in one stretch after the first beat and 28 with them spread | `make test` (`latency`, `latency_idle`, both builds) |
| Recovery, 32 ports: stranded packets counted after a link drop | within HOQ limit + 64 cycles (1,088) | default build: all 165 stranded packets counted between 933 and 1,068 cycles after the drop, 14 of them as DISC_FLUSH at the dropped port; base build: all 197 counted in the same span | `make test` (`recovery.default`, `recovery.base`) |
| Stranded packets of 56 candidate sets on one input, 8 ports | within HOQ limit + 64 cycles (1,088) | all 300 counted 1,052 cycles after the drop on both builds | `make test` (`strand_masks.default`, `strand_masks.base`) |
| Allocation to a downed port | stops within 4 cycles | last commit to the port 3 cycles before `i_link_up` fell on the default build and 1 cycle before it on the base build; the allocator asserts the limit of 4 cycles on every port in every test | `make test` (`recovery.default`, `recovery.base`) |
| Throughput, 32 ports, 256-byte packets, uniform, 8 VLs, 400 Gb/s offered, partners of 1,500 blocks a VL | every output at least 360 Gb/s | missed: 303.7 Gb/s at the weakest output (303.7 to 311.1, mean 307.7) on the default build and 302.0 (302.0 to 313.3, mean 307.3) on the base build, seed 1 | `make top-throughput.default`, `make top-throughput.base` (both in `make targets`) |
| Line rate, 128-byte packets, 32 ports, a permutation on one VL | every output within 1% of the offered 400 Gb/s | not measured on this release; one flow of single-beat packets commits every cycle and one of 2-beat packets every other cycle in the allocator's unit test (`sw_alloc_flow`) | `make targets` (`line_rate.default`) |
| Adaptive spreading, two switches joined by four links | 3.6 links' worth, each link within 10% of the mean | missed on the previous start path: 585.8 Gb/s over the four links (1.46 links' worth), each within 0.5% of the mean, default build; not measured on this release; periodic traffic not run | `make targets` (`fabric_spread.default`, `fabric_periodic`) |
| Allocator at 450 MHz, slow corner, 32 ports | met | missed by 1,735.8 ps (-1,322 ps estimated, 34,967 failing endpoints, 2,996,558 cells) with every input at its driver's figure, worst from the commit's update of the VL arbiters through the first cycle of the allocation loop into the round's lane pointers; -3,105.7 ps on the previous release's sources; the credit starvation guard no longer fails (-400.5 ps before); sources digest 18cc93e92481 | `make synth` (`make synth-unit UNIT=iw_sw_alloc`) |
| Transmit link layer with retry at 450 MHz, slow corner | met | missed by 115.2 ps (-52 ps estimated, 10 failing endpoints) with its inputs at their neighbours' delays, from `i_link_up` to `o_tx_valid` and `o_link_active_nxt`, which cannot meet (see Known issues), and by 58.3 ps from the replay buffer's slot rows into its room register; sources digest 18cc93e92481 | `make synth-unit UNIT=iw_tx_link` |
| One port at 450 MHz, slow corner, 32 ports | met | missed by 238.2 ps (-46 ps estimated, 857 failing endpoints, 243,777 cells) with the allocator, monitor and register inputs at their neighbours' delays, worst from the input buffer's write tail into the verdict reserve's debt count; -344.8 ps and 4,707 failing endpoints on the previous release's sources; `i_link_up` to `o_tx_valid` misses by 106.1 ps and cannot meet (see Known issues); sources digest 18cc93e92481 | `make synth` (`make synth-unit UNIT=iw_port`) |
| Ordering window at 450 MHz, slow corner, 32 ports | met | met by the timing report, +39.1 ps; missed by 7 ps by the estimate (39,156 cells), from a lane's copy of the port reset through one gate to `o_slot_live`; with its inputs at their neighbours' delays, sources digest 18cc93e92481 | `make synth-unit UNIT=iw_order_window` |
| Registers at 450 MHz, slow corner, 32 ports | met | +284.4 ps, +1 ps estimated, 184,364 cells, sources digest 18cc93e92481 | `make synth` (`make synth-unit UNIT=iw_regs`) |
| Crossbar with RAM staging FIFOs at 450 MHz, slow corner, 32 ports | met | +98.3 ps, +1 ps estimated, 1,652,801 cells with 627 register-file macros, sources digest 18cc93e92481 | `make synth` (`make synth-unit UNIT=iw_xbar`) |
| Error monitor at 450 MHz, slow corner, 32 ports | met | +234.8 ps, +10 ps estimated, 142,582 cells, sources digest 18cc93e92481 | `make synth` (`make synth-unit UNIT=iw_err_mon`) |
| Receive link layer at 450 MHz, slow corner | met | missed by 118.3 ps (+6 ps estimated, 97 failing endpoints), from `i_rst_n` into the verdict's block counts through a reset gating that synthesis merged with their enables, in logic this release did not change (+12.8 ps on the previous release's sources); sources digest 18cc93e92481 | `make synth-unit UNIT=iw_rx_link` |
| Layout of every block at 450 MHz, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | on the previous release's sources (digest 1866a3f9cf8b), not run again on this release's: 3 of 10 blocks pass (error monitor, receive link, ordering window); the register file, transmit link, lookup and 8-port crossbar miss setup or hold by up to 330.4 ps, the forwarding table, input buffer and transmit link keep 4,069, 2,971 and 251 violations at the memory macros' pins, and the 8-port allocator was not laid out to the end (Iwate-SW synthesis, "Layout") | `make pnr-block BLOCK=<block>` (`make pnr` not run whole) |
| Netlist checks of the layout's blocks | each routed netlist equal to its RTL; from unknown values every control output known after reset; one top-level test on the synthesized netlist | equivalence proved for the synthesized and routed netlists of the register file, monitor, both link layers, lookup and ordering window, and the synthesized forwarding table; the input buffer undecided after 40 minutes; the 8-port crossbar and allocator and the routed forwarding table, input buffer and allocator not checked; every synthesized netlist and the five routed ones leave reset with their control outputs known (the transmit link after the fix of its start and end flags, on its synthesized netlist only); `single_packet` passes on the 8-port switch built from its units' synthesized netlists with the traffic signature of the RTL run; on sources before this release's last RTL changes except where the row says otherwise (Iwate-SW verification, "Netlist checks") | `make pnr-eq-all`, `make gate-reset`, `make gate-test` |
| Credit starvation, 8 ports: a 4,160-byte packet behind two flows of 64-byte packets at an output whose partner frees 8 blocks every 16 cycles | leaves within 1,000 cycles of its arrival while the small flows go on | the largest packet left 409 cycles after it came in on both builds, while 75 and 72 small packets of inputs 1 and 2 left meanwhile and 257 and 241 in the next 1,000 cycles | `make test` (`credit_starve.default`, `credit_starve.base`) |
| Mutant table, 45 single-line faults | every row killed, proved equivalent or one of at most two waivers | 41 of 45 killed, m20 proved equivalent at 4 ports, m51 waived (it ties a lane's request to another copy of the port reset, and the copies are equal by construction), m03 and m37 survive the allocator's unit test and are listed as known issues | `make mutants` |
| Start path model of scheduled starts, 32 ports, 256-byte packets, uniform, 8 VLs, 400 Gb/s offered | least-loaded output at least 0.78 beat a cycle | 0.841 to 0.847 beat a cycle over 50,000 cycles (seeds 1 to 3), mean 0.854 to 0.855, without the output VL arbiter's weights; missed with a weight of 4 on every VL, as the reset VL tables give: 0.656 to 0.662, mean 0.668 to 0.669; 0.735 to 0.739 with a three-cycle loop; single flows of 128 to 4,160 bytes and a permutation of 128-byte flows carry all of the offered load; the 12 packets for idle outputs behind three 1-beat packets without credit in one lane commit within 146 cycles; the loop as first planned gives 0.778; with credit and the starvation guard the uniform case gives the same 0.841 to 0.847 and makes no reservation, and a 4,160-byte packet behind 64-byte flows at a congested output commits 373 cycles after its first credit refusal, where it starves without the guard | `make model-start` |
| Link messages model | no error, no deadlock | 3,821,140 states, all properties hold | `make model` |
| Link pipeline model | no error, no deadlock | 414,440 states, all properties hold | `make model` |
| Line and branch coverage of the RTL, Verilator, seed 1 | 90% of lines and branches | 99.8% of lines (4,524 of 4,534) and 98.9% of branches (1,581 of 1,599) over the 17 Verilator unit tests and the 71 8-port top-level tests on both builds, on earlier RTL (sources digest 9a231c4ee1c4), before the port's timing changes and the lane choice; `iw_ibuf_release.sv` is below 90% (87.1% of lines, 80.0% of branches) | `make coverage` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test
or a weakness found by reasoning or review. The tests named here are listed in
`dv/tests/known_failing.txt` with their reasons.

- Throughput misses its target: the weakest of 32 outputs carried 303.7 Gb/s
  on the default build and 302.0 Gb/s on the base build against 360 Gb/s
  with uniform 256-byte packets on 8 VLs (`make top-throughput.default`,
  `make top-throughput.base`, seed 1), and the hosts waited for the switch's
  credit in 31.3% and 31.0% of their cycles. The allocator's own 32-port
  throughput test carries 0.630 beat a cycle at the least loaded output
  against 0.78 (`sw_alloc_rate`). The start path model gives 0.656 to 0.662
  beat a cycle at the least loaded output with a weight of 4 on every VL, as
  the reset VL tables give, and 0.841 to 0.847 without weights (`make
  model-start`). A VL without weight left starts a new pass only when no
  other VL with weight left has waited at the output in the last four cycles,
  and a request counts as waiting even while its input's booking masks it, so
  the VL weights keep outputs idle. `make model-start` judges only the run
  without weights against 0.78. The saturated-throughput, line-rate and
  two-switch spreading tests were not run on this release.
- In the 32-port permutation of 128-byte packets on one VL every flow carried
  what its host offered, 384.2 Gb/s where 400 Gb/s are due, because every
  input's buffer filled and its host waited for credit (`make targets`,
  `line_rate.default`). The single-flow phase was not reached to a verdict,
  and the saturated-throughput test was not run to a verdict.
- Each lane presents a packet whose presentation failed again at once, so a
  lane whose head holds packets that cannot commit carries packets for other
  outputs more slowly than the earlier rank order: in `window_fourth` the 12
  packets behind three without credit leave within 168 cycles of the first (the test
  allows 480, and the earlier rank order took 72). The order of urgency
  decides almost no choice in random traffic, so only the directed cases of
  the window's unit test and the lane proof exercise it. A packet that loses
  its due cycle can go up to 10 cycles without being presented, while an
  output's VL arbiter counts a VL as waiting only over the last four cycles,
  so other VLs can start passes meanwhile (found by review, not traced to a
  breach of the weights). The mutant m44 drops the due key together with the
  order between the due packet and older ones, because one line cannot drop
  the key alone. The throughput test checks its release figure at seed 1
  only.
- `make synth` fails on the allocator and the port. The allocator misses
  450 MHz by 1,735.8 ps (-1,322 ps estimated, sources digest 18cc93e92481),
  with every input timed at its driver's figure plus the crossing between
  units and `i_link_up` at the chip port's budget plus its gating. The
  allocation loop was restructured without changing the allocator's outputs
  in any cycle, which took it from -3,105.7 ps, and the credit starvation
  guard's paths, which failed by up to 400.5 ps, now meet. The first cycle of
  the loop still runs from the commit's update of the VL arbiters, or from
  `i_link_up`, which clears an output's arbiter and must reach the weight
  check in the same cycle, through the request stage, the grant and the
  accept into the round's registers. The VL arbiters' balance registers fail
  by up to 343.1 ps, which they did not before the restructuring, and
  `i_req` into the round's registers by 610.5 ps (149.9 ps before). Runs of
  the same loop gave -1,690.5 to -1,735.8 ps. The loop was not lengthened,
  because the start path model gives 0.735 to 0.739 with a three-cycle loop,
  under the 0.78 required, and no other change of the loop's cycles was
  modelled. The restructured round and the whole allocator were compared
  with the earlier sources by per-cycle records of the allocator's unit tests
  and not proven equivalent (Iwate-SW synthesis, "Allocator
  restructuring").
- One port misses 450 MHz by 238.2 ps (-46 ps estimated, 857 failing
  endpoints, sources digest 18cc93e92481), from 344.8 ps and 4,707 failing
  endpoints on the previous release's sources. The remaining paths run from
  the input buffer's write tail and free counts through the verdict
  reserve's adders into its debt, promise and lent counts (up to 238.2 ps),
  from the lane queues' descriptors into the stranded-packet counts
  (235.9 ps), from the commit through the window's pop into the retired
  counts (138.1 ps), and from the replay buffer's slot macros and refunds
  into its room register (95.1 ps). Groups of paths moved by up to 190 ps between runs of nearly
  equal sources. `i_link_up` to `o_tx_valid` misses by 106.1 ps and cannot
  meet: the interface specification has the transmit side offer nothing in
  a cycle in which `i_link_up` is low, so the path runs from a chip input to
  a chip output through the top level's gating, and the port budget gives
  half of the cycle to each side, which leaves no time for the gating
  (60 ps) and the AND gate. Meeting it needs a change of the port behaviour
  or of the budget, and neither was made. The transmit link alone misses by
  the same path (`make synth-unit UNIT=iw_tx_link`). The receive link alone
  misses by 118.3 ps from `i_rst_n` into the verdict's block counts
  (`make synth-unit UNIT=iw_rx_link`), where the same logic met by 12.8 ps
  on the previous release's sources. Inside the port that path does not
  fail. The ordering window
  meets the clock by the timing report and misses by a few picoseconds by
  the estimate on one gate from a lane's copy of the port reset. The whole
  switch has not been synthesized flat.
- `make pnr` fails, and it has not been run whole. Each block was laid out
  with `make pnr-block` on the previous release's sources (digest
  1866a3f9cf8b), so none of the layouts holds this release's changes to the
  allocator, the input buffer, the window, the receive and transmit links,
  the forwarding table or the registers. The router leaves violations at
  the pins of the memory macros in the forwarding table (4,069), the input
  buffer (2,971) and the transmit link (251), because the macro placer sets
  the macros 1.5 to 4 um apart while all their pins are on M4 along one
  edge. A halo of 10 um and rows of macros with 10 um channels did not clear
  them. The register file misses setup by 206.0 ps into `o_mtx_data` (its
  clock tree's latency of 444 ps against the 253 ps that `register_delay`
  allows) and hold by 8.5 ps into a macro, the 8-port crossbar misses setup
  by 158.7 ps and hold by 330.4 ps from `i_row_sel`, the lookup misses setup
  by 89.8 ps on `i_port_rst` to `o_lkp_valid`, whose boundary has no unit
  constraints yet, and the transmit link by 146.2 ps on `i_link_up` to
  `o_link_active_nxt`. The whole port left 6,141 violations, so the port is
  laid out unit by unit and paths between its units are timed in halves. The
  8-port allocator was not laid out to the end, and it misses the clock by
  1,836.8 ps in synthesis at that size.
- Of the netlist checks that `make pnr` runs after its layouts, the input
  buffer's equivalence was undecided after 40 minutes, the whole port's
  after 2,400 s, and the 8-port crossbar and allocator were not checked.
  `make gate-test` runs one test (`single_packet`), and the testbench leaves
  out its RAM backdoor and commit probe on netlists, so the ECC and recovery
  tests cannot run there. The transmit link's start and end flags were
  unknown after reset, in the RTL and the netlist alike, until this release
  cleared them at reset. The credit starvation guard's tracked fields and
  counts now load when a tracker starts and hold no reset, because they are
  read only while the tracker is valid. The allocator's synthesized netlist
  at 8 ports on this release's sources leaves reset with every control
  output known (`make gate-reset-one BLOCK=iw_sw_alloc_8port
  GATE_NETLIST=syn`).
- An output reads as unavailable while its booking count is above 4 cycles,
  so that a packet waiting for an output booked by another input bids in time
  for the output's next free cycle. It costs `vl_arb` 2 to 9 points of output
  load in its long-packet phases (95.5% from 97.9% with 4,160-byte packets on
  the low table, 86.3% from 95.7% with mixed packets and an 8 KB high limit),
  not traced.
- The credit starvation guard's reservations are registered and masked in
  the request stage beside the credit precheck, and the mask adds one term to
  the request stage's AND. A packet that its partner's credit can never cover closes its VL at that
  output for up to 512 of every 768 cycles until it is discarded, as
  specified. In the start path model output 7 then carries 0.222 beat a cycle
  where it carries 0.501 without the guard (`make model-start`). A reserved
  packet commits within 8 cycles of its credit only while its VL is the only
  one with packets at its output and its input, because the output's class
  choice and the input's favoured lane can hold it back until the
  reservation's limit. A reserved packet behind older packets of its lane for
  another output may not be presented at all, and its reservation then holds
  for its full 512 cycles (found by review, no test). The review's cases of a
  low-table reservation kept out by the high table and of a tracker held by a
  packet that cannot leave have no test.
- A pass tag within one pass of the current one may start a new pass, so two
  grants ranked for the same new pass in overlapping rounds can both start
  one (found by reasoning, no test). The allocator's unit test checks no VL
  weight or HIGH_LIMIT rule, and the mutants m03 (the credit ranking of an
  adaptive packet's candidates reversed) and m37 (the in-flight credits
  dropped from the VL arbiter) survive it and `vl_arb`.
- Adaptive spreading over two switches was measured on an earlier start path
  and missed its target: 585.8 Gb/s over the four links (1.46 links' worth).
  The periodic-traffic test has not been run.
- With retry, the 140 cells kept for dropped packets rest on a bound that is
  argued in the architecture (at most 109 dropped cells in the buffer) and
  checked only by simulation: an assertion reports every drop that finds too
  little of the reserve free, and none fired in the runs of this release. The
  fallback for such a drop is short credit, which stands in the limit with no
  cell behind it. The review's case of rewinds back to back is tested at one
  packet pattern, period and channel delay (`rewind_periodic`,
  `rewind_periodic_held`). With the outputs running every bad copy is cut
  through, so only the held test gives the freer all four packets of a batch,
  in 46 of its 48 batches. The two tests judge the reserve by its effects
  (refusals, discard counts, limits, and the credit offered during the run and
  once empty) and not by the cells it lends. With the reserve cut to 40 cells
  in a copy of the RTL, the held test (`make
  top-rewind_periodic_held.default`) saw no refusal and no limit move back,
  and failed on its discard counts (one packet at each input counted as
  DISC_BAD_PKT where DISC_SEQ was due), on the RTL's reserve assertions and on
  the credit offered, which the smaller reserve raises by 100 cells. With 70
  cells only the RTL's assertions and the credit offered failed, so without
  the assertions a reserve too small for this case shows only in the total it
  leaves for credit. A retired head whose verdict is still to come goes to the freer's
  urgent queue. `retire_pre_verdict` makes many such heads with bad verdicts
  beside lookup and lifetime discards, and with retry it replays some of them
  after their input has used the VL's credit, but a head in the wrong queue
  would only return its cell later, which moves no limit and no counter, so
  the test would see it only through a refusal or a cell missing from the
  credit offered at the end. With one bad packet at a time on each input it
  keeps the dropped cells far below the reserve (found by reasoning).
- A window slot shown in the cycle in which the window takes its packet's bad
  verdict, or in the cycle before, can still commit, and the packet is then
  forwarded with a stomped CRC and not counted in DISC_BAD_PKT. The
  specification forwards a packet stomped only if it was committed before its
  verdict (found by review). `retire_pre_verdict` cannot tell such a packet
  from one that waited at its output. At seeds 1 to 3 every stomped copy on
  the default build and all but 0 to 3 of about 300 on the base build left
  early enough to prove a commit before the verdict.
- The transmit link takes each packet's length from the header of its first
  beat. A double-bit error in the header word in the staging FIFO could
  change LEN and leave replay room and start-table entries charged (found by
  reasoning). While a management packet waits for its charge, the room shown
  to the allocator hides 2 beats, also for a 1-beat packet.
- The specification does not bound how many packets one link drop may abort
  at an output, so the testbench's per-port DISC_FLUSH bound at a dropped
  output is loose, and only the total over all ports is exact.
- The cases of the review of the input buffer's stranded-packet groups each
  have a directed test (`strand_retire_cycle`, `strand_retire_twice`,
  `strand_widened`, `strand_late`, `strand_commit`, `strand_verdict`,
  `strand_port_reset`, and `strand_all_32` at 32 ports), seed 1 only. With
  retry the final check allows a bad copy discarded before its verdict only
  DISC_STRANDED, and a replayed copy a second count only as DISC_DOWN, where
  the specification also allows other reasons that no test exercises.
  `strand_widened` cannot see which group a packet joined, `strand_commit`
  checks exact counts but not the deadline, and the fatal ECC stop with a
  port reset is not tested. Packets of a candidate set folded into a covering
  or widened group are counted only when they reach the window if just the
  outputs of their own set drain, and can miss the limit of HOQ plus 64
  cycles. `strand_masks` and `strand_four` measure the counting time by
  polling two input counters, so the figure can be late by one pass of two
  reads.
- The link pair's model allows a replay pass for a NAK whose LSN no packet
  has yet carried onto the wire, and cannot require one, because the packet
  that takes that LSN may already wait in the transmit pipeline when the port
  takes the NAK (found by reasoning). A NAK that arrives once the packet's
  first beat is on the wire must be followed by its replay (`nak_on_wire`).
- On this release's sources the top-level tests ran at seed 1 only (`make
  test`), the thirteen reset tests also at seed 2, and the window's unit test
  (`order_window`, both builds) at seeds 1 to 12 in both simulators. Seeds 2
  and 3 of the other 8-port tests were last run on
  earlier sources, where the 20 tests of the verdict reserve's changes and
  the three rewind and verdict tests passed on both builds.
- `retry_link_drop` and `adaptive_no_credit` drop links with a direct call
  from the test thread, which can run before the hosts' step of the same
  edge, so the beat that the test judges the drop by may be off by one. Both
  pass at seed 1, and other seeds were not tried.
- The testbench sets no time unit, so the team simulator rounds delays under
  a nanosecond to zero. Cycle-based results are not affected.
- A management transmit can be cancelled only until its port has been active
  once since GO.
- Verilator runs every unit test in CI except the allocator's three
  testbenches, and no top-level test, because its builds of the 8-port
  `tb_switch` (about 700 CPU-s each) and the top-level tests on both builds
  (about 60 CPU-minutes) would take CI past its time on 2 cores. On this
  release's RTL, before its last changes to comments, seven 8-port tests
  (`window_fourth`, `dep_order`, `dep_fail`, `single_beat`, `random_mixed`,
  `adaptive_pass`, `credit_starve`) passed in Verilator at seed 1, and the
  thirteen that apply a port reset or the global reset in traffic
  (`window_reset`, `port_reset_input`, `port_reset_output`,
  `port_reset_both`, `strand_port_reset`, `early_end_reset`,
  `reset_committed`, `ecc_pointer`, `irq_causes`, `strand_four`,
  `strand_masks`, `bank_pressure`, `reset_traffic`) at seeds 1 and 2, on both
  builds (`make top-<test>.<build> SIM=verilator TOP_IN_VERILATOR=1`). The
  other 8-port tests last passed in Verilator on earlier sources, in the
  coverage run of the previous release. The 32-port and two-switch tests and the allocator's
  testbenches have not been run in Verilator (Iwate-SW verification,
  "Verilator builds").
- CI on this release's sources: `.ci/run` on a fresh clone with an empty
  HOME passed in 65 minutes 25 seconds on 8 cores and used 478.8
  CPU-minutes by its time files, which leave out the formal proofs: lint
  clean and elab passing on both builds, 7 proofs passed, team simulator 185
  passed, 0 failed, 1 known; Verilator 21 passed, 0 failed; mutants 45 rows,
  41 killed, 1 equivalent, 1 waived, 2 known. Other jobs shared the machine
  during its first 20 minutes. The previous release took 25 minutes 22
  seconds and 149.7 CPU-minutes on the same machine. The allocator's
  restructuring makes its testbenches slower: `sw_alloc` took 1,970 CPU-s,
  and run side by side with the sources before the restructuring, its
  32-port case had simulated about half as many cycles after 8 minutes
  (6,562 against 13,922). The run was not repeated on 2 cores, where its CPU time points to
  well over the 100 minutes aimed at. The synthesis lint in elab warns six times on each
  build that `readable` in `iw_ibuf_walk.sv` reads the open packet's inputs
  and registers inside the function rather than through its arguments.
  Three continuous assignments call it, so an event-driven simulator need
  not re-evaluate them when only those signals change, while the netlist
  follows them at once. This was found by reading the warning and has not
  been traced in simulation. It also warns that the port registers' packet
  counts (`iw_regs_port.sv`) and the replay room's options
  (`iw_tx_replay.sv`) can be read past their ends. The counts are read only
  under a select that checks the index, and the room's case is one of three
  constants, so neither read can pass the end.
  Each Verilator lint of a 32-port build holds about 6.4 GB, and every step
  of CI that can hold 1 GB or more waits until its estimate fits in a memory
  budget (Iwate-SW verification, "CI cost"), 21.7 GB on the build machine,
  where 25 steps of that run waited. An estimate rests on the peak of a
  step's largest process, so a Verilator build's parallel compiles can hold
  more than it (found by reasoning).
- Ten mutant kills (m09, m30, m34, m35, m39, m44, m45, m46, m47, m48) stop
  first at an RTL assertion, not at a testbench check. Run past their first
  error, m35 and m44 to m48 also fail the window testbench's own checks.
- In a copy of the window's unit testbench with one-cycle port resets added,
  whose extra processes changed the random streams, the held-verdicts case
  left 1 of 12 packets judged bad on their lane after 400 cycles at seeds 5
  and 18, alike on this release's RTL and the one before. No assertion of
  the window fired. Whether the testbench's turns of verdict kinds or the
  window hold the packet was not traced.
- Coverage is not in CI: a run costs 196 CPU-minutes, at least 98 minutes on
  2 cores. It leaves out the allocator's three unit testbenches and the tests
  added in this release. `iw_ibuf_release.sv` is below 90%, because no test
  frees a retired head whose verdict is still to come in a cycle in which the
  first urgent slot is taken, and no test reaches the verdict reserve's
  short-credit fallback in `iw_ibuf_credit.sv`. Verilator does not count an
  `if` arm that returns from a function, so the arms of `weight_ok` and
  `mon_address` read as never hit. The testbench has no covergroups or cover
  properties, only counts that each test prints, and in Verilator at seed 1
  `port_reset_both.default` missed its cover point of a packet leaving the
  port at its reset (Iwate-SW verification, "Coverage").
- Formal proofs (`make formal`, in CI) cover only the input buffer's
  command queue at 4 cells (a run at 8 cells was stopped undecided after 4
  minutes), the FIFO, the round-robin arbiter, and the output staging FIFO
  at depth 4 with 64-bit beats, bounded at 12 cycles, and the ordering
  window's lane for its bound of 10 passes (2 while urgent) at 4 ports, with
  the head-of-queue and lifetime limits off. That proof takes which packets
  can bid from the lane's own offer flags, so a fault that wrongly keeps a
  packet from bidding is outside it. The freer's choice between its two
  queues is not proved.
- The memory macros' simulation models assume that a read output holds until
  the next read and that a read of the word being written returns the old
  word.
