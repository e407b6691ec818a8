Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness that a test or a reading of the design found,
with its reason. A failing test stays in its list (``dv/tests/tests.txt``
with the expected status ``fail``, or ``dv/tests/known_failures.txt`` for
a unit testbench), so CI reports it without failing.

Failing tests
-------------

Every unit testbench and every top-level test in ``dv/tests/tests.txt``
passes. One check outside CI fails:

* The reset check of ``make gate`` fails. ``m_strat_tlast`` and
  ``m_strat_tuser`` are unknown from the first cycle after reset until the
  first beat on the strategy receive stream, while ``m_strat_tvalid`` is
  low. ``mtoe_rx_deliver`` loads both registers every cycle from the head
  of its beat FIFO, whose storage is not reset. The same result is seen on
  the RTL in Icarus. On the full-size
  netlist from ``make synth`` (271,887 cells) Icarus shows the same two
  outputs unknown, and every other control output known from the second
  reset cycle on. ``e2e_basic`` on the netlist in the Verilator harness has
  not finished building yet, so it has not run.

Targets not yet met or not measured
-----------------------------------

* Layout has been run on ``mtoe_rx_parse`` alone at full size, which
  passes at both corners (README). ``mtoe_rx_lookup`` at full size was
  still routing, and the other units have not been taken through layout.
  Until they have, 333 MHz is only estimated for them by ``make synth``,
  before placement.
* The design is far larger than planned: 271,887 cells (33,851 flops) and 51 macros at full size
  (``make synth``), against an estimate of about 100,000 cells and 40
  macros.
* The start cycle still carries a long path from ``s_start_session``
  through the length-table select and the payload-length compare into the
  late-field fold terms of ``mtoe_tx_spec_stage``. A quick Yosys count in
  generic gates gives 41 levels, down from 49. A fold can never fire in a
  start cycle, so the path is false, but it has not been cut in the RTL or
  declared in the SDC, and it has not been timed on ASAP7.
* Before the clock tree, input ports that feed a flop directly show
  negative hold slack, because the minimum input delay is zero. In the
  routed ``mtoe_rx_parse`` the flow's hold repair fixed this at both
  corners. The other units have not been routed yet.
* Parameter writes wait in a 16-entry queue in ``mtoe_tx_tmpl`` for a
  cycle without a template read, and the parameter bus has no ready. At
  10 Gb/s pacing the queue cannot fill, but with a MAC that takes a beat
  every cycle a long burst of host parameter writes during heavy transmit
  traffic can overflow it and lose a write. The assertion ``a_prm_room``
  reports it in simulation. The fix is a ready on the parameter bus that
  holds the AXI4-Lite write in ``mtoe_regs``.
* Yosys's FSM extraction is switched off in the flow, because it does not
  finish on the session select in ``mtoe_rx_deliver``.

* The loss-recovery target (2 cycles from the third duplicate ACK) is
  measured inside the engine, from the session engine's FAST request to
  beat 0 (``dv/unit/tx_ctrl``). At the ports the same path takes 10 cycles
  from the last beat of the third duplicate ACK, because the parser and
  the session engine come first (``loss_recovery``). A retransmission after
  a partial ACK took 27 cycles at the ports, and no target is set for it.
* The fuzz target of 200,000 frames runs outside CI
  (``make -C dv/tb fuzz-long``). CI runs two seeds of 15,000 frames.

Features not yet built
----------------------

* CI has lint, test and elab only. The coverage, formal and mutants
  targets are not written, so there is no coverage figure, no SymbiYosys
  proof (the single-ownership proof of the buffer among them) and no
  mutant table. No cover points are collected.
* Simultaneous open is minimal: a bare SYN in SYN-SENT moves the session
  to SYN-RECEIVED and the SYN is sent again, but no SYN-ACK is built.
* A FIN retransmitted by the peer in TIME-WAIT is acknowledged but does not
  restart the 2 MSL timer.
* An ACK older than SND.UNA - MAX.SND.WND is dropped without the ACK that
  RFC 5961 section 5.2 asks for.
* Out-of-order segments are never kept, so every loss costs the peer a
  retransmission of everything after the hole.

Weaknesses
----------

* The fairness hold counts the wait from the last grant of any frame, not
  per request, so several requests waiting behind a continuous stream of
  orders are served one frame per hold.
* A control frame or retransmission granted in the idle cycle after an
  order's last beat, and withdrawn by the next order start before its first
  beat, has used its one cut.
* A window probe built just before the peer reopens its window is still
  sent, about 50 cycles after the reopening. It is a harmless duplicate
  ACK, but it is not needed.
* Data received in FIN-WAIT-2 does not restart the FIN-WAIT-2 timeout, so a
  half-closed peer that keeps sending for longer than ``TIME_WAIT`` is
  closed without a RST.
* A FIN that lies one byte past the receive window is accepted when the
  segment's data ends exactly on the window edge.
* The reference model keeps a constant receive window, so the rule that a
  smaller WINDOW never moves the right edge left is checked only by the
  session engine's unit test and its checker.
* The template unit keeps the per-session header parameters in about
  7,700 flops rather than in the template RAM's spare words.
* ``CAPS`` reports the page count as 2 to the power ``PAGE_W``.
* ``mtoe_tx_frame`` has a ``tcp_snd_lim`` input that only its bound checker
  reads.
* Not exercised at the top level: the late-field overlay filling up, a
  challenge ACK drawn by a SYN, keepalives that the peer never answers,
  and a list return during a retransmission that is then cut.
