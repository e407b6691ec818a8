# Maulstick-TOE

Maulstick-TOE is a TCP/IPv4 offload engine for order entry. It holds 32
client sessions to an exchange on one 10GBASE-R port, between an Ethernet
MAC and the trading strategy, on one 333 MHz clock. An order frame starts
on the wire from a prebuilt header while the strategy is still deciding,
and the beat carrying the TCP checksum is held until the order is committed
or aborted. Received frames are validated in one pass and their in-order
payload reaches the strategy cut-through. The RTL is Verilog-2005 with
SystemVerilog checkers bound to it, and the memories map to the ASAP7
fakeram and fakeregfile macros.

```
 MAC rx --> rx_parse --> rx_lookup --> rx_tcp (session engine) --> rx_deliver --> strategy rx
                                          |  published state, requests
                                          v
 order  --> tx_spec --> tx_frame <-- tx_arb <-- timers, conn_mgr
 channel       |           |                          regs, stats, exc <--> AXI4-Lite, exceptions
               v           v
            rtx_buf (1,024 pages)     MAC tx
```

## Documents

- `doc/architecture.rst`: how the units work together, memories, budgets.
- `doc/interface.rst`: every port, the order channel rules, the register
  map (`doc/registers.rst`), exceptions, reset, and the unit boundaries.
- `doc/verification.rst`: the test plan and what each test measures.
- `doc/design_review.rst`: the review cases and what covers each.
- `doc/known_issues.rst`: failing tests, missed targets and features not
  yet built.
- `sw/mtoe_regs.h`: the register header for software.

## Build and test

The test command, also run by `.ci/run`:

```
make lint test elab coverage
```

`lint` runs Verilator `-Wall` and slang on the behavioural and the
macro-mapped build. `test` runs every row of `dv/tests/tests.txt`, the
unit testbenches in `dv/unit/` and the top-level tests (Verilator harness
in `dv/tb/` with its C++ reference model, and tshark checking both
directions' pcap files), `PAR` at a time. `elab` reads the whole design
into Yosys and fails on any latch, loop, undriven or multiply driven net.
`coverage` runs the same list built with line coverage and the cover
points, and fails below 90 % of the RTL's lines or branches or on a missed
cover point, unless the miss stands in `doc/known_issues.rst`.

Outside CI: `make model` runs the two Murphi models with rumur,
`make -C dv/tb fuzz-long` runs the 200,000-frame fuzz test, and
`make synth` synthesizes the full-size design with OpenROAD-flow-scripts
on ASAP7 (`syn/config.mk`, `syn/constraint.sdc`) and times the netlist
with OpenSTA at the slow and fast corners, before placement. `make pnr`
runs the same config at 8 sessions and 256 pages through the layout flow,
and has been run through floorplan only (`doc/known_issues.rst`).

Tools: Verilator 5.052, slang, Yosys with read_slang, tshark and scapy
(Debian packages), rumur for the models, OpenROAD-flow-scripts for
synthesis.

## Features

Every feature below is exercised by the tests named with it (unit
testbenches in `dv/unit/NAME`, top-level tests of `mtoe_tb` by name).

- Speculative orders: start to wire in 2 cycles, payload staging of up to
  1,024 bytes, late fields folded into the checksum with RFC 1624
  arithmetic, the checksum beat held until commit or abort, every result
  code, and the launch delay for long messages (`tx_spec`,
  `tx_spec_frame`, `e2e_basic`, `order_results`, `late_sweep`).
- Retransmission buffer of 1,024 pages of 256 bytes in 32 fakeram7_256x256
  macros, with per-session lists, the 64-page cap, reclaim on cumulative
  ACK and list return on close or abort (`rtx_buf`, `page_limits`,
  `dr7_close_commit`, `dr20_close_pinned`).
- Receive parser and validator with one drop reason per frame, 802.1Q,
  option parsing and the one-pass TCP checksum (`rx_parse`).
- 32-entry 4-tuple lookup with insert and delete from the host
  (`rx_lookup`).
- Session engine with read-modify-write forwarding: RFC 9293
  acceptability, RFC 5961 challenge ACKs with rate limit, RFC 7323 PAWS and
  window scaling, duplicate-ACK counting, fast retransmit and partial ACK
  (`rx_tcp`, `fuzz`, `loss_recovery`, `dr12_dupacks`, `chack_rate`).
- Cut-through delivery with a trailing status beat, and the prediction
  corrected by each commit (`rx_deliver`, `rx_b2b`, `rx_latency`,
  `dr6_stale_overlap`).
- Timers: RFC 6298 RTO with backoff and the retry limit, delayed ACK,
  keepalive, window probe, TIME-WAIT and the FIN-WAIT-2 timeout, and a
  millisecond TSval clock (`timers`, `timers_misc`, `tsval_clock`,
  `dr1_rto_stop`, `dr5_delack_cancel`).
- Transmit arbiter with the class order, cuts, cut-once and the fairness
  hold behind continuous orders (`tx_ctrl`, `tx_fair`, `start_behind`,
  `starve_guard`).
- Active open with MSS, window scale and timestamps, close through
  TIME-WAIT and abort (`conn_mgr`, `e2e_basic`, `dr13_options`,
  `multi_session` over all 32 sessions).
- AXI4-Lite registers, session readback, counters with the 64-bit latch,
  and the exception stream with drop counting (`regs`, `host_misc`).
- Reset in mid-traffic on every interface (`reset_traffic`).

## Measured results

Targets are the customer's. Every figure was measured by `make test`
unless the row names another target.

| Target | Required | Measured | Where |
|---|---|---|---|
| Start to wire, idle link | at most 2 cycles | 2 cycles | `e2e_basic`, `late_sweep`, `tx_fair` |
| Start to wire behind a control frame or retransmission | none set | 3 to 5 cycles | `start_behind`, `tx_fair` |
| Late fields | up to 10 cycles after start, correct checksum, no underrun at 10 Gb/s | correct for fields at t to t+10 in every pacing phase | `late_sweep` |
| Receive rate | back-to-back minimum frames at 10 Gb/s, zero drops | 1,500 frames on one session, zero drops | `rx_b2b` |
| Receive latency | at most 4 cycles | 3 cycles | `rx_latency` |
| Fuzzed input | 200,000 frames, no divergence | 200,000 frames on seed 1, no divergence | `make -C dv/tb fuzz-long` |
| Loss recovery | within 2 cycles of the third duplicate ACK | 2 cycles from the session engine's request to beat 0; 10 cycles from the ACK's last beat at the ports | `tx_ctrl`, `loss_recovery` |
| Clock | 333 MHz on ASAP7 | +335 ps setup slack at the slow corner, before placement (340,601 cells, 45 macros) | `make synth` |
| Coverage | 90 % of lines and of branches, every cover point | 98.9 % of lines, 98.1 % of branches, 78 of 99 cover points | `make coverage` |

The CI subset of the fuzz test runs 2 x 15,000 frames. Failing tests,
missed targets and features not yet built are listed in
`doc/known_issues.rst`.
