Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness that a test or a reading of the design found,
with its reason. A failing test stays in ``dv/tests/tests.txt`` with the
expected status ``fail``, so CI reports it without failing.

Failing tests
-------------

None at present. Every unit testbench and every top-level test in
``dv/tests/tests.txt`` passes.

Targets not yet met or not measured
-----------------------------------

* 333 MHz is estimated only before placement. ``make synth`` times the
  full-size netlist with OpenSTA at the slow corner, with no wire load and
  an ideal clock, and reports +335 ps of setup slack. That figure is
  optimistic, and no layout has been run.
* The design is far larger than planned: 340,601 cells (about 46,000
  flops) and 45 macros at full size (``make synth``), against an estimate of about 100,000
  cells and 40 macros. The reduced configuration of 8 sessions and 256
  pages is still about 162,000 cells, more than the layout flow routes on
  this machine, so ``make pnr`` has only been run through floorplan.
* The start cycle still carries a long path from ``s_start_session``
  through the length-table select and the payload-length compare into the
  late-field fold terms of ``mtoe_tx_spec_stage``. A quick Yosys count in
  generic gates gives 41 levels, down from 49. A fold can never fire in a
  start cycle, so the path is false, but it has not been cut in the RTL or
  declared in the SDC, and it has not been timed on ASAP7.
* Before the clock tree, input ports that feed a flop directly show about
  -17 ps of hold slack, because the minimum input delay is zero. The
  layout flow's hold repair is expected to fix this, but it has not run.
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
* The CI run time is not measured on an idle machine. On the shared
  machine ``make coverage`` took 27 min and ``make test`` 25 min, mostly
  compiling ``mtoe_tb``, against ten minutes for coverage.
* The fuzz target of 200,000 frames runs outside CI
  (``make -C dv/tb fuzz-long``). CI runs two seeds of 15,000 frames.

Missed cover points
-------------------

``make coverage`` reaches 78 of the 99 cover points. The 21 below are
missed because no test drives their flow, so each needs a new top-level
test.

* ``c_state_close_wait``, ``c_state_last_ack``,
  ``c_move_established_to_close_wait``, ``c_move_close_wait_to_last_ack``,
  ``c_move_close_wait_to_closed`` and ``c_move_last_ack_to_closed``: the
  peer never closes first. Every test closes from the engine's side.
* ``c_state_closing``, ``c_move_fin_wait_1_to_closing``,
  ``c_move_closing_to_time_wait`` and ``c_move_closing_to_closed``: no
  simultaneous close, in which the peer's FIN arrives before the ACK of
  ours.
* ``c_move_fin_wait_1_to_time_wait``: the peer never acknowledges our FIN
  and sends its own in one segment.
* ``c_move_fin_wait_1_to_closed`` and ``c_move_syn_sent_to_closed``: no
  RST, ABORT or retry limit while the session is in FIN-WAIT-1 or
  SYN-SENT.
* ``c_state_syn_received``, ``c_move_syn_sent_to_syn_received``,
  ``c_move_syn_received_to_established`` and
  ``c_move_syn_received_to_closed``: no test sends a bare SYN to a session
  in SYN-SENT (simultaneous open).
* ``c_drop_no_session``: no test sends a well-formed frame whose 4-tuple
  is not in the lookup.
* ``c_drop_rst_invalid``: the fuzz sends RSTs in the window only, never
  outside it.
* ``c_deadline_fold_busy``: no order has a late field still being folded
  at its checksum request (a field taken in the cycle before the MAC
  takes beat 5).
* ``c_phase_t7``: no test runs the MAC model with ``pacing`` 0, so the
  deadline at t+7 with the MAC ready in every cycle is not reached.

Features not yet built
----------------------

* CI has lint, test, elab and coverage. The formal and mutants targets
  are not written, so there is no SymbiYosys proof (the single-ownership
  proof of the buffer among them) and no mutant table.
* The gate-level check of the synthesized netlist (one top-level test,
  and Icarus from unknown values) is not written.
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
