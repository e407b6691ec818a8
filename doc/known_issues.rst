Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness that a test or a reading of the design found,
with its reason. A failing test stays in ``dv/tests/tests.txt`` with the
expected status ``fail``, so CI reports it without failing.

Failing tests
-------------

Every unit testbench passes. These top-level tests fail against the
current RTL and are listed as ``fail`` in ``dv/tests/tests.txt``:

* ``simultaneous_open``: a SYN-ACK from the peer in SYN-RECEIVED
  (SEQ = IRS, ACK = ISS + 1) is not taken, so the engine stays in
  SYN-RECEIVED and keeps sending its SYN-ACK. The ACK path passes.
* ``time_wait_fin``: the FIN sent again in TIME-WAIT is acknowledged, but
  the 2 MSL timer is not restarted, so the session closes one interval
  after entering TIME-WAIT.
* ``old_ack``: an ACK below SND.UNA - MAX.SND.WND is dropped without the
  ACK that RFC 5961 section 5.2 asks for.
* ``fin_edge``: a FIN one byte past the receive window is taken when the
  segment's data ends exactly on the window edge.
* ``fin_wait_2_data``: data received in FIN-WAIT-2 does not restart the
  FIN-WAIT-2 timeout, so a half-closed peer that keeps sending for longer
  than ``TIME_WAIT`` is closed without a RST.
* ``return_cut``: after an ABORT while the session's RTO retransmission
  is on the wire, an order start on another session two cycles later
  did not cut that retransmission and waited 264 cycles for it (round 1).
  The rounds with no delay and four cycles of delay cut it.
* ``keepalive_abort``: keepalives into a silent peer go on without end.
  The specification gives no limit for unanswered keepalives, so the test
  expects the RETRY rule of the RTO (RST and one RETRY_LIMIT record) until
  one is written.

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
* The fuzz target of 200,000 frames is not met. ``make -C dv/tb
  fuzz-long`` (every fuzz seed of the list, outside CI) stops on both
  seeds: the engine sends a pure ACK with ACK 0 on a session that a peer
  RST has just closed (seed 1 at frame 30,161 after an exact RST, seed 2
  at frame 66,102 after an in-window RST). CI runs two seeds of 15,000
  frames, which pass.

Missed cover points
-------------------

``make coverage`` reaches 78 of the 99 cover points. The 21 below are
missed because no passing test drives their flow.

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
  ``c_move_syn_received_to_closed``: only ``simultaneous_open`` drives a
  simultaneous open, and it is a known failure, whose run adds no data.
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

Weaknesses
----------

* The fairness hold counts the wait from the last grant of any frame, not
  per request, so several requests waiting behind a continuous stream of
  orders are served one frame per hold.
* A window probe built just before the peer reopens its window is still
  sent, about 50 cycles after the reopening. It is a harmless duplicate
  ACK, but it is not needed.
* The template unit keeps the per-session header parameters in about
  7,700 flops rather than in the template RAM's spare words.
* ``CAPS`` reports the page count as 2 to the power ``PAGE_W``.
* ``mtoe_tx_frame`` has a ``tcp_snd_lim`` input that only its bound checker
  reads.
* The fuzz test keeps a session's mutated frame last in its batch,
  because the model does not predict which later segment of the session
  delivery would start from after a failed one. A failed segment followed
  back to back by a valid one of the same session is covered only by
  ``dr6_stale_overlap``.
