Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness that a test or a reading of the design found,
with its reason. A failing test stays in ``dv/tests/tests.txt`` with the
expected status ``fail``, so CI reports it without failing.

Failing tests
-------------

Every unit testbench passes, and every top-level test except the one
below.

* ``fair_hold_many`` fails because the starvation hold comes about seven
  cycles later than the rule in the interface specification (Readiness).
  Behind a continuous stream of orders, with the wait counted from the
  previous hold frame's grant (the cycle after its order's tlast), an
  order tlast 260 to 263 cycles after that grant is followed directly by
  the next order, and holds are seen only from 264 cycles on. The rule
  holds the start after any order tlast at which a request has waited
  more than 256 cycles, so in seed 1 three of the 66 hold intervals end
  one order frame (about 30 cycles) late. Everything else the test checks
  holds: one whole frame per hold, the next start two cycles after the
  tlast, the fast and RTO retransmissions ahead of the ACKs, no hold
  within 257 cycles of the previous one, holds that keep coming although
  every tlast leaves an idle cycle for a withdrawn grant, and one ACK per
  session, the last 9,069 and 9,450 cycles after its request at the two
  pacing phases. Either the hold is judged at a point of the order frame
  before its tlast is accepted, or the wait starts later than the grant.
  The design or the statement of the rule has to change.

Targets not yet met or not measured
-----------------------------------

* The design is still larger than planned. ``make synth`` at full size
  gives the figures in the README, against an estimate of about 100,000
  cells and 40 macros. The rest sits mainly in ``mtoe_tx_spec`` (the
  per-type readiness compares, 128 window and page compares of every
  session every cycle, and the beat staging flops), ``mtoe_rx_tcp`` (the
  published SND.UNA, send limit, RCV.NXT and receive edge of every
  session, which the arbiter, the buffer's reclaim pick, the timers and
  readiness read for every session in one cycle), ``mtoe_rtx_buf`` (the
  32 data macros), ``mtoe_tx_frame`` and ``mtoe_rx_deliver`` (its
  predictions stay in flops, because two writes and a read with a bypass
  meet in one cycle). ``mtoe_rx_lookup`` holds the 32 keys and their
  compares, as planned.
* No unit over about 10,000 cells has been laid out at full size yet,
  and several units changed after their last layout. The README table
  says which run each row comes from.

  - ``mtoe_tx_spec`` at full size (49,720 cells) was taken through
    placement, clock-tree synthesis and global routing twice. On the RTL
    before the start cycle was shortened, global routing left +4.2 ps of
    setup slack at WC after the flow's repair, on the start-cycle path to
    ``ord_csum_go``. That run was stopped in detailed routing so that the
    current RTL could be laid out. On the current RTL the repair after
    global routing ends at +9.6 ps of setup slack at WC, with every hold
    path repaired, but the detailed router is far from converging. Its
    first pass ended with 19,041 violations, the second was at 14,681
    violations after 40 % of the die, and the router held 17.8 GB, so the
    run was stopped before it could starve the other runs of memory. A
    lower utilisation than the 40 % of ``syn/config.mk`` is the next step.
    Its reduced-size row in the README is from the earlier RTL.
  - ``mtoe_rx_tcp`` at the reduced size (22,312 cells) is routed with no
    DRC and meets setup (+275 ps at WC), but its BC hold is 17 ps short
    (TNS -332 ps) on paths from the write-word flops into the timestamp
    RAM's write data. The repair after global routing had closed them at
    zero, and detailed routing moved them. A run whose repairs aim at
    30 ps (``syn/config.mk``) has not been made. The unit has since been
    split into smaller modules, shown equal to the laid-out RTL with
    Yosys and ``yosys-abc dprove`` at 2 and at 32 sessions.
  - ``mtoe_rtx_buf`` at the reduced size has not been routed. Its first
    run reached detailed routing, where the router grew to 12.6 GB while
    another unit's router held 11.9 GB, and the kernel stopped it. A
    second run resumed from global routing alone on the machine was
    stopped unfinished. Its first detailed-routing pass ended with 11,694
    violations, far more than any unit that passed, so the unit may need
    a lower utilisation.
  - The full-size ``mtoe_rx_lookup`` run was stopped in its first routing
    pass after 90 minutes.
* The start cycle still carries paths from ``s_start_session`` and
  ``s_start_type`` through the 128:1 length-table read. The byte mask of
  payload beat 0 and the clipping of a late field taken in the start cycle
  need the new order's length, so these paths are real. They end in the
  overlay entries, the flop beats and the first stage of the payload sum
  of ``mtoe_tx_spec_stage``. The checksum decision, the payload beat count
  and the staging's per-order clears do not wait for the read. The figures
  below are before placement at WC, from the flow's ``synth`` step on the
  unit alone (``MTOE_UNIT=tx_spec``, ``MTOE_SIZE`` full or small) timed by
  ``syn/synth_timing.tcl`` with ``MTOE_TOP=mtoe_tx_spec``. The reduced-size
  layout in the README (+89 ps at WC after routing, the least margin of
  any unit laid out) was run on earlier RTL. The full-size runs are
  described above.

  .. list-table::
     :header-rows: 1
     :widths: 28 24 24 24

     * - Size
       - Setup WNS
       - Worst output path
       - Worst register path
     * - 32 sessions, 1,024 pages
       - +1,020 ps
       - ``ord_len``, 17 levels
       - overlay entry, +1,286 ps, 26 levels
     * - 8 sessions, 256 pages
       - +1,062 ps
       - ``ord_csum_go``, 18 levels
       - overlay entry, +1,344 ps, 25 levels
* Start to wire is 2 cycles on an idle link only. Behind a frame in flight
  it is 4 to 5 cycles (``start_behind``), because a beat presented on
  AXI4-Stream cannot change, so the cut beat takes one MAC beat slot (2 or
  3 cycles at 10 Gb/s) before the order's beat 0. The frame engine already
  presents the cut beat in the earliest cycle the stream allows.
* The loss-recovery target (2 cycles from the third duplicate ACK) is
  measured inside the engine, from the session engine's FAST request to
  beat 0 (``dv/unit/tx_ctrl``). At the ports the same path takes 10 to 11
  cycles from the last beat of the third duplicate ACK, because the parser
  and the session engine come first (``loss_recovery``).
* The fuzz target of 200,000 frames is checked outside CI, by
  ``make -C dv/tb fuzz-long FUZZ_SEEDS="1 2 3"``. Seeds 1, 2 and 3 each
  pass 200,000 frames on the current RTL. CI runs seeds 1 and 2 at 15,000
  frames.
* ``EXC_DROPPED`` sticking at 0xFFFFFFFF is not checked by any test,
  because it needs 2^32 dropped records and ``mtoe_exc`` has no unit
  testbench in which its count could be preset.
* Yosys's FSM extraction is switched off in the flow, because it does not
  finish on the session select in ``mtoe_rx_deliver``.

Formal proofs not complete
--------------------------

* The buffer proofs are bounded. ``rtx_buf_pages`` checks the page
  owners, the page counts, the commit slot and the ready reservation to
  depth 32. That depth holds a four-page reclaim walk, whose splice is
  first possible at step 30 because the reservation is refilled before a
  reclaim may start, and the DR-3 case, in which the second commit of a
  session is captured at step 26, in the cycle that the splice empties the
  session's one-segment list, and is linked to the empty list at step 27.
  The cover task reaches both, with the counts checked in the cycle after,
  and a detached list returned to the free list. The chain assertions make
  every step three to four times slower, so ``rtx_buf_chain`` checks them
  with the others only to depth 26 in ``make formal``, and
  ``rtx_buf_pages_chain`` checks everything to depth 32 in
  ``make formal-long``. Nothing past depth 32 is proved. A commit kept
  waiting in the slot long enough to meet the next capture needs about 40
  cycles from reset, so that case is still covered only by
  ``commit_slot_race`` in the buffer unit test and by the SVA copy.
* An unbounded buffer proof is still out of reach. abc pdr did not
  converge in 20 minutes on the wrapper as it was before the changes
  below. Yosys checks an assertion in a clocked block one step late,
  which left each earlier induction step one hypothesis short, so the
  wrapper's assertions are now combinational. The induction step at
  depth 1 then failed only on the slot assertion, from a state in which
  a commit waits in the slot while an order is open. Two helper
  assertions rule that out (the reservation is never ready while a
  commit waits, and no commit waits while an order is open), but with
  them the step did not finish in 11 minutes with yices (memories as
  arrays) or 10 minutes with bitwuzla (memories mapped to flops). We
  therefore still do not know whether the set is inductive. The page
  counts need a counting argument over all pages, which these solvers
  find hard. Without the count assertions the step fails at once,
  because they also bound the unit's counters (a high-water mark of 15
  with 8 pages), so range assertions on every counter would be the next
  step.
* ``rx_deliver_order`` is bounded at depth 18 in ``make formal`` and at
  depth 25 in ``make formal-long``. Depth 18 holds one frame delivered and
  closed with its status beat. A good status beat after an earlier good
  segment of the watched session first comes at step 24, so only the
  deeper run checks the assertion that a good segment starts where the
  previous one ended, and only for the second good segment of a session. A
  third segment is beyond both bounds. The wrapper's session engine may
  hold verdicts back and keep ``sev_ready`` low for any time, which the
  interface specification no longer allows, and a probe with that
  freedom overflows the beat FIFO at step 31. The byte assertions set the cost. In the deeper
  run abc bmc3 passed step 18 after 2 min 12 s, step 21 after 10 min 34 s
  and step 24 after 39 min 25 s, while the status and verdict assertions
  alone reach depth 20 in 5 s. An unbounded proof is out of reach. abc pdr
  did not converge in 15 minutes, and k-induction with helper lemmas that
  tie the SEQ tags of every beat in flight to its segment still needs the
  frame, event and slot bookkeeping as invariants (at induction depth 10
  the step did not finish in 2 minutes). With the wrapper's session engine it
  would fail anyway, because of that overflow. Marking one watched SEQ in
  the data instead of tagging every byte, btormc, and smtbmc with the
  lemmas were no faster than abc bmc3. The formal environment also leaves
  out frames that the parser drops after delivery has started, VLAN tags,
  payloads over 16 bytes, session state or window changes, and a session
  engine holding more than four events without a verdict.
* The result of every accepted start within 135 cycles
  (``tx_spec_response``) holds only while the frame engine asks for the
  checksum within 16 cycles of the launch, which is the case at 10 Gb/s on
  an idle link. Behind a cut frame or with the MAC holding ``tready`` low
  it comes later, and that delay is not proved of ``mtoe_tx_frame``. The
  arbiter's bound is proved up to ``arb_hold`` rising. The grant after
  that depends on the order controller and the frame engine. The hold
  proof counts the wait from the last grant, withdrawn or not, which is
  weaker than the specification's rule that a withdrawn grant does not
  restart the wait.
* ``tx_spec_result`` assumes that the frame engine asks for the checksum
  once per launched frame and ends the frame after it, which is the rule
  of the interface specification but is not proved of ``mtoe_tx_frame``.

Mutants
-------

Of the 30 mutants in ``dv/mutants/mutants.tsv``, two are waived in the
table with their reasons: M07, whose fault gives the line its own text,
and M17, which changes only a reset value that no output can see. Neither
was shown equivalent with eqy.

Features not yet built
----------------------

* Out-of-order segments are not kept (by design, see the receive path in
  ``doc/architecture.rst``), SACK, IPv6 and the other items the
  requirements list as later work.

Weaknesses
----------

* The specification bounds the verdict latency but does not fix it, and
  it does not say whether delivery sends a segment that its flags already
  fail or where the prediction goes after a frame that the parser drops
  once its header has been seen. Where these choices change what a later segment of the
  session does, the fuzz model keeps both outcomes and follows the one
  the strategy stream shows, so they are checked against the invariants
  and the drop counters but not against one fixed rule.

* A held parameter write can wait for a MAC stall, and every later
  AXI4-Lite write waits behind it. In SYN-SENT with a SYN retransmission
  granted and ``tready`` held low (PAUSE or a link drop), a crossed SYN
  takes the session to SYN-RECEIVED and its SYN-ACK rebuild waits for
  ``frame_busy``. An ABORT then owes a RST whose slot is not built, so a
  write of ``PEER_IP`` is held by ``rst_unbuilt`` for the whole stall,
  together with ``COMMAND``, the registers of other sessions and the
  global registers. A fix would send such a RST without options from the
  SYN slot that OPEN built, when its slot is not built and no SYN-slot
  build runs, so that the hold is needed only while a build runs. It
  changes which slot a RST is sent from in three states and is left for
  a later change.
* DELETE of a session that still owes a RST ends before the RST has left.
  If the same 4-tuple is then inserted and opened on another session, the
  new SYN can leave before the old connection's RST, and the peer resets
  the new connection. A fix would end DELETE only after ``rst_owed`` of
  its session has fallen. The case needs the host to reuse a 4-tuple
  within a few frame times of its ABORT, and is left for a later change.
