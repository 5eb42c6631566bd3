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

RESULTS

## Known issues

KNOWN
