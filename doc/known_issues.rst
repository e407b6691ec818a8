Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness that a test or a reading of the design found,
with its reason. A failing test stays in its list (``dv/tests/tests.txt``
with the expected status ``fail``, or ``dv/tests/known_failures.txt`` for
a unit testbench), so CI reports it without failing.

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
* The payload sum in ``mtoe_tx_spec_stage`` adds four words, the late-field
  fold and the end-around carry in one cycle (45 to 56 logic levels). It
  is the worst register-to-register path and is past the budget of about
  two 32-bit adds per stage.
* ``s_start_session`` fans out to the state of all 32 sessions in its own
  cycle (42 to 45 logic levels after the 600 ps input budget), so this
  path will get worse once placement adds wire delay.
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
* The fuzz target of 200,000 frames runs outside CI
  (``make -C dv/tb fuzz-long``). CI runs two seeds of 15,000 frames.

Formal proofs not complete
--------------------------

* ``rtx_buf_pages`` is bounded at depth 22. abc pdr ran for six minutes
  on the page count alone without converging, because the invariant
  depends on the lists held in the link and record RAMs (the page count in
  a head segment's record is never above its session's used count). The
  depth covers a reservation fill, a commit and a four-page reclaim walk
  with a second order started behind it, but not a detached list returning
  after a long retransmission.
* ``rx_deliver_order`` is bounded at depth 18. That is enough for one
  frame to be delivered and closed with its status beat, but not for two
  consecutive segments of one session, so the assertion that a good
  segment starts where the previous one ended is exercised only by its
  SVA copy in simulation. The formal environment also leaves out frames
  that the parser drops after delivery has started, VLAN tags, payloads
  over 16 bytes, and session state or window changes.
* No liveness property is proved. That every accepted start gets a result
  is proved as safety only (no result without a start, never two owed),
  and the arbiter's bound is proved up to ``arb_hold`` rising. The grant
  after that depends on the order controller and the frame engine.
* ``tx_spec_result`` assumes that the frame engine asks for the checksum
  once per launched frame and ends the frame after it, which is the rule
  of the interface specification but is not proved of ``mtoe_tx_frame``.

Features not yet built
----------------------

* CI has lint, test, elab and formal. The coverage and mutants targets
  are not written, so there is no coverage figure and no mutant table. No
  cover points are collected.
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

* The commit slot in ``mtoe_rtx_buf_list`` holds one commit while the
  sequencer finishes a walk of up to nine cycles, and a second capture
  would overwrite it. The next start waits for ``buf_rsv_ready``, and the
  refill queues behind the waiting commit, so the order path cannot
  produce that. The unbounded search did find it when ``buf_close_valid``
  repeats for one closed session in every cycle, which the session engine
  never sends.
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
