Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness that a test or a reading of the design found,
with its reason. A failing test stays in its list (``dv/tests/tests.txt``
with the expected status ``fail``, or ``dv/tests/known_failures.txt`` for
a unit testbench), so CI reports it without failing.

Failing tests
-------------

Every unit testbench passes. These top-level tests fail against the
current RTL and are listed as ``fail`` in ``dv/tests/tests.txt``:

* ``keepalive_abort``: keepalives into a silent peer go on without end.
  The specification gives no limit for unanswered keepalives, so the test
  expects the RETRY rule of the RTO (RST and one RETRY_LIMIT record) until
  one is written.

The reset check of ``make gate`` has not been rerun on a netlist since
``m_strat_tlast`` and ``m_strat_tuser`` were qualified by the beat FIFO's
handshake. The same check on the RTL in Icarus (``make reset-x``) passes,
and failed before the change. ``e2e_basic`` on the netlist in the
Verilator harness has not run.

Targets not yet met or not measured
-----------------------------------

* Layout has been run on ``mtoe_rx_parse`` alone at full size, which
  passes at both corners (README). ``mtoe_rx_lookup`` at full size was
  still routing, and the other units have not been taken through layout.
  Until they have, 333 MHz is only estimated for them by ``make synth``,
  before placement.
* The design is far larger than planned: 271,887 cells (33,851 flops)
  and 51 macros at full size (``make synth``), against an estimate of
  about 100,000 cells and 40 macros.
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
* Yosys's FSM extraction is switched off in the flow, because it does not
  finish on the session select in ``mtoe_rx_deliver``.

* The loss-recovery target (2 cycles from the third duplicate ACK) is
  measured inside the engine, from the session engine's FAST request to
  beat 0 (``dv/unit/tx_ctrl``). At the ports the same path takes 10 cycles
  from the last beat of the third duplicate ACK, because the parser and
  the session engine come first (``loss_recovery``). A retransmission after
  a partial ACK took 27 cycles at the ports, and no target is set for it.
* The fuzz target of 200,000 frames is met on seed 1 only. ``make -C
  dv/tb fuzz-long`` (every fuzz seed of the list, outside CI) stops on
  seed 2 at frames 102,080 to 102,082. An exact peer RST for session 2
  starts to enter four cycles after an order of that session starts. The
  model ends the order STATE, but the engine sends the frame good and
  reports SENT. The interface specification now gives that delay (eight or
  nine cycles from the RST's last beat, under Deadline), and by it the
  order is SENT, so the model still has to be aligned with the rule. CI
  runs two seeds of 15,000 frames, which pass.

Features not yet built
----------------------

* CI has lint, test and elab only. The coverage, formal and mutants
  targets are not written, so there is no coverage figure, no SymbiYosys
  proof (the single-ownership proof of the buffer among them) and no
  mutant table. No cover points are collected.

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
