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
- `doc/sack.rst`: selective acknowledgement, the agreed change for a later
  release, not yet in the RTL.
- `doc/known_issues.rst`: failing tests, missed targets and features not
  yet built.
- `sw/mtoe_regs.h`: the register header for software.

## Build and test

The test command, run by `.ci/run` after it installs the Debian packages
it needs:

```
make lint test elab coverage reset-x formal mutants
```

`lint` runs Verilator `-Wall` and slang on the behavioural and the
macro-mapped build. `test` runs every row of `dv/tests/tests.txt`, the
unit testbenches in `dv/unit/` and the top-level tests (Verilator harness
in `dv/tb/` with its C++ reference model, and tshark checking both
directions' pcap files), `PAR` at a time. `elab` reads the whole design
into Yosys and fails on any latch, loop, undriven or multiply driven net.
`coverage` runs the same list built with line coverage and the cover
points, and fails below 90 % of the RTL's lines or branches or on a missed
cover point, unless the miss stands in `doc/known_issues.rst`. `reset-x`
checks in Icarus that every control output is known after a reset from
unknown state. `formal` runs the SymbiYosys proofs in `dv/formal/` at 2
sessions and 8 pages and prints one line per proof. `mutants` plants each
fault of `dv/mutants/mutants.tsv` (deliberate test bugs, drawn once by
`dv/mutants/draw.py`) in its own copy of the tree and runs its named test,
which must fail.

Outside CI: `make model` runs the three Murphi models with rumur (the
third models the planned SACK change, which is not in the RTL yet),
`make -C dv/tb fuzz-long` runs the 200,000-frame fuzz test, and
`make formal-long` runs the deeper bounded proofs of `dv/formal/long/`,
which take longer than CI allows. The layout
targets use OpenROAD-flow-scripts on ASAP7 with one config and one SDC
(`syn/config.mk`, `syn/constraint.sdc`):

- `make synth` synthesizes the full-size design with each unit kept as its
  own module, prints cells, flops and macros by unit, and times the
  netlist with OpenSTA at the slow (WC) and fast (BC) corners before
  placement, with each unit's worst path.
- `make pnr` takes the units listed in `PNR_UNITS` (in `syn/synth.mk`)
  through the whole layout flow, one at a time with four threads
  (`PNR_JOBS`, `PNR_CORES`), and prints the result table. It fails if any
  unit misses. `PNR_JOBS=2` runs two at once on a machine with more than
  32 GB. `make pnr UNIT=rx_lookup SIZE=full` runs one unit, and
  `make pnr-report` prints the table for the runs already made. The whole
  engine, about 250,000 cells, is far beyond what the flow routes here, so
  layout is done by unit, every unit at full size except `mtoe_tx_spec`,
  which is past 40,000 cells and runs at 8 sessions and 256 pages (table
  below). The larger units take one to two hours each here, and their
  detailed routes 12 to 15 GB.
- `make gate` runs `e2e_basic` in the Verilator harness on the `make synth`
  netlist (or on `NETLIST=file`), and checks in Icarus that every control
  output is known after a reset from unknown state. Both pass. The macro
  models come from `dv/macros` and the cell models from the flow, all
  shipped files unchanged in Icarus. Verilator updates the shipped flop
  UDP at once, so a flop could take the new value of the flop feeding it
  in the same edge. Its builds read the flow's `dff.v` and our
  `DFFHQx4_ASAP7_75t_R` model (`dv/gate/dff_model.v`, a nonblocking
  assignment) in place of the SEQ file, and Icarus first checks that model
  against the shipped cell over 100,000 random clock edges.

Tools: Verilator 5.052, slang, Yosys with read_slang, tshark and scapy
(Debian packages), rumur for the models, OpenROAD-flow-scripts for
synthesis and layout, and Icarus Verilog 13 for the gate-level reset and
flop model checks.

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
  corrected by each commit. Which segments reach the strategy, the cycle
  of every data and status beat and every move of the prediction are
  fixed rules of the specification (`rx_deliver`, `rx_b2b`, `rx_latency`,
  `dr6_stale_overlap`, `rx_rules_sent`, `rx_rules_timing`,
  `rx_rules_prediction`).
- Timers: RFC 6298 RTO with backoff and the retry limit, delayed ACK,
  keepalive, window probe, TIME-WAIT and the FIN-WAIT-2 timeout, and a
  millisecond TSval clock (`timers`, `timers_misc`, `tsval_clock`,
  `dr1_rto_stop`, `dr5_delack_cancel`).
- Transmit arbiter with the class order, cuts on every attempt but the one
  that ends a hold, and the fairness hold behind continuous orders with a
  control turn after a hold that an RTO retransmission served, and a fast
  retransmission read while another session's retransmission is on the
  wire (`tx_ctrl`, `tx_fair`, `start_behind`, `starve_guard`,
  `fair_hold_many`, `recut_fast_order`, `recut_order_fast`,
  `recut_order_order`, `recut_ctl_order`, `recut_starve_bound`,
  `hold_turn`, `fast_behind_hold`, `fast_cuts_rto`, `fast_behind_held`,
  `fast_dupack_mix`).
- Active open with MSS, window scale and timestamps, simultaneous open
  with a SYN-ACK carrying the options agreed with the peer's SYN, close
  through TIME-WAIT (restarted by a repeated FIN) and abort, and the
  keepalive limit (`conn_mgr`, `e2e_basic`, `dr13_options`,
  `simultaneous_open`, `time_wait_fin`, `fin_wait_2_data`,
  `keepalive_abort`, `multi_session` over all 32 sessions).
- Every owed RST leaves with the addresses, ports and sequence number of
  the connection that owes it, before the session's next SYN and before
  DELETE frees its 4-tuple. Two RST requests of a session before its grant
  leave as one with the later sequence number (`tx_ctrl`), and a host
  parameter write waits only while a template build of such a session
  runs, never for a MAC stall (`conn_mgr`, `tx_ctrl`, `abort_open_rst`,
  `abort_build_rst`, `owed_rst_syn_sent`, `abort_synrcvd_prm_write`).
- Readiness per session and message type, so a short message such as a
  cancel can start while a longer type is refused by the page cap or the
  peer's window (`tx_spec`, `ready_per_type`).
- RFC 5961 answers to old ACKs and a FIN that is held to the receive
  window (`old_ack`, `fin_edge`), and host window changes under traffic
  with the right edge never moving left (`window_change`).
- AXI4-Lite registers, session readback, counters in a regfile that
  saturate at 32 bits and carry into the high half at 64 bits, with the
  high-half latch, whole-word parameter writes answered once every unit
  has stored them (a partial write is refused with SLVERR), and the
  exception stream with drop counting (`regs`, `host_misc`,
  `probe_param_strobes`, `probe_reset_answered_write`).
- Reset in mid-traffic on every interface, also for a single cycle with
  every checker on, with the per-session parameter copies kept and the
  message lengths returned to unset (`reset_traffic`, `reset_state`,
  `reset_one_cycle`, `probe_reset_copies`, `probe_reset_lengths`,
  `probe_reset_host`).

## Measured results

Targets are the customer's. Every figure was measured by `make test`
unless the row names another target, and on the current RTL unless the
layout table below says otherwise.

| Target | Required | Measured | Where |
|---|---|---|---|
| Start to wire, idle link | at most 2 cycles | 2 cycles | `e2e_basic`, `late_sweep`, `tx_fair` |
| Start to wire behind a control frame or retransmission | none set | 4 to 5 cycles at 10 Gb/s pacing, also behind a frame that was cut before, against the specification's 3 to 5 there and 2 with a MAC that takes every beat; behind a frame that ends a hold, that frame's tlast first (`doc/known_issues.rst`) | `start_behind`, `recut_fast_order`, `recut_order_order`, `recut_ctl_order`, `cut_withdrawn`, `tx_fair` |
| Late fields | up to 10 cycles after start, correct checksum, no underrun at 10 Gb/s | correct for fields at t to t+10 in every pacing phase | `late_sweep` |
| Receive rate | back-to-back minimum frames at 10 Gb/s, zero drops | 1,500 frames on one session, zero drops | `rx_b2b` |
| Receive latency | at most 4 cycles | 3 cycles, and 4 behind a segment's status beat; not measured behind an event the session engine holds back, where the specification's beat timing gives up to 8 (`doc/known_issues.rst`) | `rx_latency`, `rx_rules_timing` |
| Fuzzed input | 200,000 frames, no divergence | seeds 1, 2 and 3 each pass 200,000 frames | `make -C dv/tb fuzz-long FUZZ_SEEDS="1 2 3"` |
| Loss recovery | within 2 cycles of the third duplicate ACK | 2 cycles from the session engine's request to beat 0. At the ports, for duplicate ACKs arriving at up to the 10 Gb/s line rate, 10 to 11 cycles from the last beat of the third, 22 to 23 for a second session in recovery that needs a read of its own, and 11 to 15 when it must first cut another session's RTO retransmission, also one that was cut before; faster arrival gives up to 15 and 16, and behind a frame that ends a hold the fast retransmission follows its tlast, 88 to 259 cycles in the test (`doc/known_issues.rst`) | `tx_ctrl`, `loss_recovery`, `fast_arrival`, `fast_two_sessions`, `fast_interleaved`, `fast_cuts_rto`, `recut_order_fast`, `fast_behind_hold` |
| Clock, before placement | 333 MHz on ASAP7 | +806 ps setup slack at WC, +1,424 ps at BC (253,082 cells, 30,571 flops, 62 macros) | `make synth` |
| Clock, after routing | 333 MHz at WC and BC, all nets routed, no DRC | with the boundary budgets, met by 12 of the 14 units (table below); `mtoe_rx_tcp` misses WC setup by 166 ps after global routing, on outputs that come straight from its flops and whose budgets leave less than its own clock tree takes, and `mtoe_rtx_buf` misses WC setup by 488 ps after clock-tree synthesis, on outputs from flops behind a clock tree that takes 430 to 1,120 ps over its 35 macros (`doc/known_issues.rst`), so `make pnr` fails | `make pnr` |
| Control outputs after reset from X | all known | all known in Icarus, on the RTL and on the `make synth` netlist | `make reset-x`, `make gate` |
| Top-level test on the netlist | one test passes | `e2e_basic` passes on the `make synth` netlist | `make gate` |
| Coverage | 90 % of lines and of branches, every cover point | 99.5 % of lines, 98.8 % of branches, 99 of 99 cover points | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost or duplicated, progress within a bound | 10 proofs pass, 6 unbounded (delivery status and FIFO room among them, by k-induction) and 4 bounded (buffer ownership depth 32, buffer chains depth 26, delivery order depth 18, delivery status depth 26) | `make formal` |
| Deeper bounded proofs | none set | delivery order to depth 26, the bytes of a second good segment of one session (45 minutes); delivery status to depth 35, past a third good segment (18 minutes); buffer ownership with the chain assertions to depth 32 (12 minutes, on the buffer RTL before its split into two modules, which is shown equal to it) | `make formal-long` |
| Mutants | 30 planted faults, each caught or waived with a reason | 28 caught by their unit tests, 2 waived | `make mutants` |

Synthesis by unit at full size (`make synth`), before placement, with
each unit's worst register or input path at the slow corner:

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack at WC (levels) |
|---|---|---|---|---|---|
| `mtoe_conn_mgr` | 3,566 | 406 | 0 | 443 | +806 ps (39) |
| `mtoe_exc` | 5,151 | 645 | 1 | 919 | +1,988 ps (9) |
| `mtoe_regs` | 5,722 | 1,035 | 0 | 799 | +1,614 ps (18) |
| `mtoe_rtx_buf` | 35,817 | 2,475 | 35 | 98,600 | +923 ps (35) |
| `mtoe_rx_deliver` | 21,978 | 3,165 | 0 | 2,850 | +1,758 ps (23) |
| `mtoe_rx_lookup` | 23,780 | 3,236 | 0 | 3,410 | +1,272 ps (24) |
| `mtoe_rx_parse` | 9,169 | 1,009 | 0 | 1,170 | +1,306 ps (23) |
| `mtoe_rx_tcp` | 39,504 | 7,719 | 4 | 8,910 | +1,545 ps (31) |
| `mtoe_stats` | 3,624 | 501 | 1 | 774 | +1,506 ps (21) |
| `mtoe_timers` | 20,416 | 2,118 | 8 | 3,180 | +1,489 ps (19) |
| `mtoe_tx_arb` | 11,256 | 699 | 1 | 1,360 | +1,119 ps (31) |
| `mtoe_tx_frame` | 18,626 | 2,414 | 1 | 2,670 | +944 ps (32) |
| `mtoe_tx_spec` | 50,900 | 4,600 | 1 | 6,420 | +946 ps (35) |
| `mtoe_tx_tmpl` | 3,572 | 549 | 10 | 7,850 | +982 ps (31) |
| Total | 253,082 | 30,571 | 62 | 139,355 | |

The largest units are the speculative controller (per-type readiness and
beat staging), the session engine, the buffer (its 32 data macros) and
the frame engine; the reasons are in `doc/known_issues.rst`.

Layout by unit (`make pnr UNIT=name SIZE=size`), at 333 MHz with the WC
and BC corners and the boundary budgets of `syn/constraint.sdc`, under
which every net between two units is timed against one cycle, its driving
and receiving units together. A path that crosses units is timed with
placement and wires, at WC and BC, in every unit it passes that has a row
below, with a BUFx2 driving each internal input and 2 fF on each internal
output. The budgets and how they were set are described in
`doc/architecture.rst` (Synthesis and layout). Every row is for the
current RTL and settings of its unit. The rows of `mtoe_rx_deliver`,
`mtoe_rx_lookup` and `mtoe_tx_frame` are from runs before the last
changes, which did not touch their RTL or settings, and were not run
again.

| Unit | Size | Cells | Macros | Setup WNS WC / BC | Hold WNS WC / BC | DRC | Unrouted |
|---|---|---|---|---|---|---|---|
| `mtoe_conn_mgr` | full | 3,544 | 0 | +47 / +265 ps | +7.6 / +5.7 ps | 0 | 0 |
| `mtoe_exc` | full | 5,150 | 1 | +580 / +739 ps | +17.7 / +0.1 ps | 0 | 0 |
| `mtoe_regs` | full | 5,700 | 0 | +148 / +220 ps | +21.8 / +6.2 ps | 0 | 0 |
| `mtoe_rx_deliver` | full | 22,174 | 0 | +59.5 / +498 ps | +55.9 / +25.3 ps | 0 | 0 |
| `mtoe_rx_lookup` | full | 24,806 | 0 | +260 / +581 ps | +67.3 / +30.6 ps | 0 | 0 |
| `mtoe_rx_parse` | full | 9,134 | 0 | +471 / +723 ps | +32.9 / +15.5 ps | 0 | 0 |
| `mtoe_stats` | full | 3,679 | 1 | +592 / +964 ps | +7.5 / +5.2 ps | 0 | 0 |
| `mtoe_timers` | full | 19,606 | 8 | +220 / +685 ps | +62.1 / +7.9 ps | 0 | 0 |
| `mtoe_tx_arb` | full | 11,274 | 1 | +6.1 / +109 ps | +33.3 / +17.1 ps | 0 | 0 |
| `mtoe_tx_frame` | full | 18,925 | 1 | +3.4 / +310 ps | +91.9 / +30.3 ps | 0 | 0 |
| `mtoe_tx_tmpl` | full | 3,564 | 10 | +4.8 / +315 ps | +72.0 / +3.3 ps | 0 | 0 |
| `mtoe_tx_spec` | small | 29,858 | 1 | +1.8 / +277 ps | +6.6 / +3.1 ps | 0 | 0 |

Cells are counted after synthesis, before the flow's buffering.
`mtoe_tx_spec` is past 40,000 cells and is laid out at the reduced size
that the requirements allow (8 sessions, 256 pages), and every other unit
at full size. `mtoe_rx_tcp` and `mtoe_rtx_buf` have no routed row. Their
furthest stage and best figures are in `doc/known_issues.rst`, which also
gives the assumption about the clock that the budgets make and why both
miss by it.

The CI subset of the fuzz test runs 2 x 15,000 frames. Failing tests,
missed targets and features not yet built are listed in
`doc/known_issues.rst`.
