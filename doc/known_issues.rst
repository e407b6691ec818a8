Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness that a test or a reading of the design found,
with its reason. A failing test stays in ``dv/tests/tests.txt`` with the
expected status ``fail`` and the errors it is expected to report, so CI
reports it without failing as long as it reports those errors and no
other.

Failing tests
-------------

Every unit testbench passes. Two rows of ``dv/tests/tests.txt`` are
expected to fail:

* ``fast_interleaved`` with seed 1 runs two sessions in recovery whose
  duplicate ACKs interleave, so that the second session's fast
  retransmission needs a read of its own. Its beat 0 comes 22 to 23 cycles
  after the last beat of the third duplicate ACK, against the 16 that the
  testbench allows, so the test fails with ``target
  fast_retransmit_cycles missed``. The cause is the one held descriptor
  (below).

* ``rx_latency_held`` with seed 1 fails because its stimulus does not
  reach the case it measures. It tries to measure the first-byte latency
  behind a held-back event. It launches an order on each of 31 sessions
  within one timer tick (2,048 cycles), with the peer not acknowledging
  them, and sends back-to-back segments of 1 to 6 bytes on session 0
  across the RTO expiries (62 retransmissions). All 1,536 status beats
  came exactly in E + 5 for the nominal slot, so no event was held back,
  and the test fails on that check. Its latency over those segments was 3
  cycles. The latency of a segment behind a held-back one is therefore not
  measured (below).

Targets not yet met or not measured
-----------------------------------

* The 4-cycle receive latency has not been measured behind an event that
  the session engine holds back, because no test yet fills its
  timer-command or exception queue (``rx_latency_held`` above). By the
  beat timing of the specification it is missed there. Behind a sent
  segment whose E is held back to L + 9, the status beat comes in L + 14,
  so a back-to-back segment without TCP options, whose first byte is in
  the MAC beat of L + 7, has its first data beat in L + 15, 8 cycles
  after that beat. With nothing held back the same case takes exactly 4
  cycles (``rx_rules_timing``).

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
* ``make pnr`` fails, because two units miss their timing. With the
  boundary budgets of ``syn/constraint.sdc``, the other twelve are routed
  with no DRC violation and no negative setup or hold slack at WC and BC
  (the README's layout table). The two, each with its furthest stage and
  best figure:

  .. list-table::
     :header-rows: 1
     :widths: 18 18 64

     * - Unit
       - Furthest stage
       - Best figure
     * - ``mtoe_rx_tcp``, full, 40 %
       - global routing
       - WC setup -166 ps after the repair that follows global routing
         (the flow's figure). Timed with placement parasitics at that
         stage, WC setup is -200 ps on 1,166 endpoints, BC setup +4.9 ps
         and hold +64.9 ps at WC and +30.0 ps at BC. Every failing
         endpoint is an output that comes straight from a flop and has a
         chain budget of 350 to 530 ps: ``tcp_snd_una`` (-200 ps),
         ``tcp_state`` (-156 ps), ``rtx_session``, ``rtx_valid`` and
         ``rtx_kind`` (-114 to -99 ps), and ``ctl_session``,
         ``ctl_kind`` and ``ctl_valid`` (-72 to -30 ps). The clock tree
         reaches these flops 350 to 375 ps after the clock pin at WC, and
         clock-to-output takes another 140 to 270 ps (next entry). The
         detailed router was stopped in its first pass, at 14.6 GB, to
         free memory for another unit.
     * - ``mtoe_rtx_buf``, full, 50 %
       - clock-tree synthesis
       - WC setup -488 ps and BC setup -152 ps after the repair that
         follows clock-tree synthesis, hold +6.8 ps at WC and -1.3 ps at
         BC (one RAM write-data bit), timed with placement parasitics. The
         unit is nearly all RAM macros (35 of them, in a die 447 um
         across), and its clock tree reaches its sinks 430 to 1,120 ps
         after the clock pin at WC. Most failing endpoints are outputs
         that come from flops (``rr_data``, ``rr_data_valid``,
         ``buf_rsv_ready``, the ``rr_desc`` fields and ``buf_free_pages``,
         -488 to -108 ps), and a few are flop inputs behind
         ``rr_data_ready`` (-56 ps) or between two list flops (-42 ps).
         Global routing was still working through its congestion
         iterations when the figures were taken.

  The machine here holds one detailed route of the larger units at a
  time. The router took 14.6 GB for ``mtoe_rx_tcp`` in its first pass,
  12 GB for ``mtoe_tx_spec`` at the reduced size and 14 GB for
  ``mtoe_tx_frame``.

* The boundary budgets assume that the clock reaches the clock pin of
  every unit at the same time, since each run builds and times its own
  clock tree from that pin. A unit with a deep tree then loses its
  insertion delay on every output that comes from a flop, and gains it on
  every input. The chain arrivals were set from the ``make synth``
  netlist with an ideal clock, so they leave no room for this. It costs
  143 ps in ``mtoe_conn_mgr``, which still meets its shares, 350 to
  375 ps in ``mtoe_rx_tcp``, and 430 to 1,120 ps in ``mtoe_rtx_buf``,
  which miss by it (above). None of the clock trees of ``mtoe_rx_tcp``
  tried here fits its shares. Its 7,719 flops sit 7 buffers deep at
  about 50 ps a level, and the placement of its clock pin, the
  utilization and the clustering settings of CTS moved the tree by 100
  ps at most (a pin on the middle of a side instead of near a corner
  saved 60 ps, 40 % instead of 30 % another 40 ps). Routed, the receiving
  ``mtoe_tx_arb`` keeps 206 to 592 ps of WC slack on its inputs from
  these nets but 52 ps on ``ctl_session``, so its share could pay for
  most of them. The receivers of ``tcp_snd_una`` and ``tcp_state`` in
  the other units have not been measured. Two ways out are open, and
  neither has been taken, because each changes the budgets: give each
  flop-driven output an arrival that includes its unit's insertion delay
  after clock-tree synthesis and show that each receiver keeps its
  slack, or reference the boundary of every run to a common clock edge at
  the flops (a virtual clock whose source latency is the unit's insertion
  delay), as an engine clock tree balanced to the flops would give. The
  clock tree between units is not built here.

  In the ``make synth`` netlist at WC, the worst path of the engine runs
  from ``s_start_type`` into the build grant of ``mtoe_conn_mgr`` (39
  cells) with 806 ps of slack, and the start cycle into the template RAM's
  address has 982 ps. Routed with the budgets, ``mtoe_tx_tmpl`` meets its
  share of the start cycle by 4.8 ps (``tr_en`` into the template RAM's
  address), ``mtoe_conn_mgr`` its share of ``frame_busy`` by 46.7 ps, and
  ``mtoe_tx_arb`` has 6.1 ps on its worst path, the two cells from
  ``ord_req`` to ``fs_valid`` on the frame start. The arbiter
  keeps the sessions of its open retransmission frames and of its reader
  one-hot in flops, and the held descriptor's SND.UNA has its own select,
  so the stale check is the last term of its offer. If a later change
  makes the frame start miss, ``frame_busy`` is the output to register.
  It includes the launch of the same cycle so that no build starts on a
  session that is being launched, so the build grant of ``mtoe_conn_mgr``
  would then need another way to see that launch.

* The start cycle still carries paths from ``s_start_session`` and
  ``s_start_type`` through the 128:1 length-table read. The byte mask of
  payload beat 0 and the clipping of a late field taken in the start cycle
  need the new order's length, so these paths are real. They end in the
  overlay entries, the flop beats and the first stage of the payload sum
  of ``mtoe_tx_spec_stage``. The checksum decision, the payload beat count
  and the staging's per-order clears do not wait for the read. The figures
  below are before placement at WC, from the flow's ``synth`` step on the
  unit alone (``MTOE_UNIT=tx_spec``, ``MTOE_SIZE`` full or small) timed by
  ``syn/synth_timing.tcl`` with ``MTOE_TOP=mtoe_tx_spec``, on the RTL
  before the order fields to the frame engine were selected by the idle
  flag. The unit's layout is in the README's table.

  .. list-table::
     :header-rows: 1
     :widths: 28 24 24 24

     * - Size
       - Setup WNS
       - Worst output path
       - Worst register path
     * - 32 sessions, 1,024 pages
       - +949 ps
       - ``s_late_beat`` to ``ord_csum_go``, 21 levels
       - flop beat, +1,206 ps, 26 levels
     * - 8 sessions, 256 pages
       - +1,045 ps
       - ``tcp_snd_lim`` to ``ord_csum_go``, 19 levels
       - flop beat, +1,433 ps, 22 levels
* Start to wire is 2 cycles on an idle link only. Behind a frame in flight
  it is 3 to 5 cycles at 10 Gb/s pacing (``start_behind`` measures 4, 4
  and 5) and 2 with a MAC that takes every beat. The frame must end with a
  cut beat, which takes one MAC beat slot (2 or 3 cycles at 10 Gb/s) before
  the order's beat 0, and a beat presented on AXI4-Stream cannot change,
  so a beat presented in the start cycle and not yet accepted goes out
  first. The frame engine places the cut beat right behind the beat on the
  wire, the earliest the stream allows.
* The receive latency target (first payload byte at most 4 cycles after
  it enters) is missed behind a held-back event. Data beats wait behind
  the status beat of the segment before them, and while the session
  engine holds that segment's event back the status beat comes up to four
  cycles later, so the first byte of a back-to-back segment can take up to
  8 cycles. This follows from the beat timing in the specification and
  was found by reading the design. No test holds an event back behind a
  sent segment, and ``rx_latency`` measures at most 3 cycles.
* The loss-recovery target (2 cycles from the third duplicate ACK) is
  measured inside the engine, from the session engine's FAST request to
  beat 0 (``dv/unit/tx_ctrl``). At the ports the same path takes 10 to 11
  cycles from the last beat of the third duplicate ACK, for duplicate ACKs
  arriving at up to the 10 Gb/s line rate, because the parser and the
  session engine come first (``loss_recovery``, ``fast_arrival``). The
  receive port takes a beat in every cycle, and faster arrival gives more.
  With three duplicate ACKs without options at one beat per cycle and the
  MAC always ready, beat 0 comes 14 to 15 cycles after the last beat of
  the third with no idle cycle between them, 12 to 13 with 2 idle cycles,
  and 10 to 11 with 5 or more (``fast_arrival``).
* When the fast retransmission cuts another session's RTO retransmission,
  its beat 0 follows the cut beat by one cycle, but the cut beat itself
  waits for the MAC to take the beat already presented. At 10 Gb/s MAC
  pacing beat 0 comes 11 to 15 cycles after the last beat of the third
  duplicate ACK for duplicate ACKs arriving at up to the 10 Gb/s line rate
  (``fast_cuts_rto``, ``fast_arrival``), and 13 to 16 with the duplicate
  ACKs at one beat per cycle and 2 idle cycles between them
  (``fast_arrival``, ``recut_order_fast``), against 10 to 11 with no frame
  to cut and the 16 that the testbench allows. In ``dv/unit/tx_ctrl`` it
  comes 2 to 6 cycles after the FAST request when the PREFETCH was read
  during the RTO frame, depending on the MAC's pacing, and 9 to 12 cycles
  without a PREFETCH, because the read then starts at the FAST.
* An RTO retransmission or control frame that ends a hold is sent whole
  (``doc/interface.rst``, Readiness), so a fast retransmission requested
  while it is on the wire waits for its ``tlast``, up to 137 beats (about
  290 cycles at 10 Gb/s) for a retransmission of 1,024 bytes, and for an
  order started behind it. This is the specified exception to the cut, and
  it can come at most once per hold. In ``fast_behind_hold`` beat 0 comes
  88 to 259 cycles after the last beat of the third duplicate ACK, and 3
  cycles after the tlast of the frame ahead of it.
* One descriptor is held at a time, so of two sessions whose second
  duplicate ACKs interleave, the one that prefetched first keeps the
  reader. If the other reaches its third duplicate ACK first, its fast
  retransmission waits for a read of its own. At the ports its beat 0
  comes 22 to 23 cycles after the last beat of its third duplicate ACK, at
  the 10 Gb/s receive pace with 2 to 12 idle cycles between frames, and
  the first session's comes 10 to 11 cycles after its own once its
  PREFETCH has been read again (``fast_interleaved``). That test is
  expected to fail on the testbench's 16-cycle figure for the second
  session (above).
* The fuzz target of 200,000 frames is checked outside CI, by
  ``make -C dv/tb fuzz-long FUZZ_SEEDS="1 2 3"``. Seeds 1, 2 and 3 each
  pass 200,000 frames on the current RTL. CI runs seeds 1 and 2 at 15,000
  frames.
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
* The byte assertions of the delivery proofs are bounded. Their session
  engine keeps the rule of the unit boundary (the verdict exactly three
  cycles after the event is taken, ``sev_ready`` low for at most five
  cycles in a row), so the first good status beat of the watched session
  comes at step 16, the second at step 25 and the third at step 34.
  ``rx_deliver_order`` checks every assertion to depth 18 in ``make
  formal``, so the bytes of one good segment, and ``rx_deliver_order_deep``
  takes them to depth 26 in ``make formal-long``, so the bytes of the
  second segment. The bytes of a third segment are beyond every bound. The
  byte assertions set the cost. With them abc bmc3 needed 45 min 17 s for
  depth 26 on this machine at a load average of 11 to 22. The status, FIFO
  room and verdict assertions are proved for every depth by
  ``rx_deliver_status_induct`` (k-induction), and their bounded runs
  (``rx_deliver_status`` to depth 26, ``rx_deliver_status_third`` to depth
  35) are kept beside it.
* An unbounded proof of the byte assertions is still out of reach. With
  only the helpers of ``rx_deliver_status_induct``, the induction step
  fails at depth 4 on the first byte of a good segment, from a state in
  which the strategy-side byte count holds bytes that no frame sent. A
  second set of helpers was tried on top of them. It kept each slot's
  delivered SEQ and end, and the bytes of the oldest segment already taken
  from the beat FIFO. It walked the FIFO from its head and gave every data
  beat the slot after as many status entries as stand ahead of it, with
  the bytes packed from lane 0, consecutive, starting at the slot's SEQ
  plus the bytes before it, and the total equal to the slot's length at
  its status entry. It tied the open segment's offsets and SEQ to the
  parser side, and the output register and the strategy-side byte count
  to the oldest slot. Counterexamples to the induction step at depths 4
  and 2 led to four more helpers (the parser's last-beat lanes, the
  session tag of each data beat, and the popped count zero without a slot
  and never above the slot's length). Every helper of the final set held,
  with all the delivery assertions, in an abc bmc3 run to depth 20 (2 min
  17 s). After the first three of the four, no induction step finished.
  At depth 4, yices did not finish in 25 minutes with memories mapped to
  flops or in 17 minutes with memories as arrays, and boolector did not
  finish in 8 minutes. The final set, at depth 2 with the status helpers
  taken as assumptions (sound, because ``rx_deliver_status_induct`` proves
  them), did not finish in 10 minutes.
  None of these is a result, and the byte helpers are not kept in the
  wrapper. The next step is to make the byte set inductive at depth 1
  with the status helpers assumed, so that each query covers one step,
  and to give that query an hour in ``make formal-long``. The formal
  environment also leaves out frames that the parser drops after delivery
  has started, VLAN tags, payloads over 16 bytes, and session state or
  window changes, so the unbounded status proof covers only that
  environment.
* The result of every accepted start within 135 cycles
  (``tx_spec_response``) holds only while the frame engine asks for the
  checksum within 16 cycles of the launch, which is the case at 10 Gb/s on
  an idle link. Behind a cut frame or with the MAC holding ``tready`` low
  it comes later, and that delay is not proved of ``mtoe_tx_frame``. The
  arbiter's bound is proved up to ``arb_hold`` rising. The grant after
  that depends on the order controller and the frame engine. The hold
  proof checks the wait from the last grant that stands only under its
  environment rules (frames end in grant order, at most two are open, and
  a withdrawal ends one to three cycles after the latest grant), which
  are not proved of ``mtoe_tx_frame``.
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
  requirements list as later work. The SACK change is designed and
  reviewed twice on paper (``doc/sack.rst``), with a Murphi model of its
  protocol rules and SACK support in the testbench's peer, but it is not
  in the RTL.

Weaknesses
----------

* The review of the parameter register files, the kept PREFETCH and
  the cut of an RTO retransmission for a fast one
  (``doc/design_review.rst``) left six findings open, none yet checked
  against the RTL or covered by a test. One may break a bound (DR-73): a
  parameter write of a session whose OPEN or SYN-ACK build is requested
  but waiting can be held as long as the MAC stalls. The rest are rules
  the documents leave open or count low (DR-71, DR-72, DR-74 to DR-76).
* The review of the cut rule (``doc/design_review.rst``) left one finding
  open (DR-79). Order starts stay held after an order's tlast while any
  fast retransmission waits, so fast retransmission requests of many
  sessions that overlap, each made while the one before waits, keep
  ``s_start_ready`` low for as many frames (about 27 us for 31 sessions at
  10 Gb/s), where Readiness gives one frame per hold. It was found by
  reading the documents, and no test makes such requests.
* Retransmission reads take the lowest-numbered waiting session first, and
  there is no round robin among sessions of one class. RTO retransmissions
  of lower-numbered sessions that come faster than one per hold behind a
  continuous stream of orders therefore keep a higher-numbered session's
  RTO retransmission back until they stop. ``hold_turn`` shows it with
  three sessions whose RTO expires every 200 cycles (``RTO_MAX`` of 200
  with ``TICK`` of 1): session 3's retransmission left only after the
  stream ended, about 3,300 cycles later. With the default backoff such a
  run cannot last, because each session's RTO doubles at every expiry.
  Fast retransmissions are picked the same way.
* A segment that starts below RCV.NXT and runs past the right edge of the
  receive window is dropped as SEQ_WINDOW and answered with an ACK,
  because the acceptability test of RFC 9293 section 3.10.7.4 looks only
  at its first and last octet (``probe_rx_rules``). The model follows the
  same reading. A peer that keeps within the advertised window never
  sends such a segment, so no data is lost, but its new bytes wait for a
  retransmission.
* The harness's command helper expects STATE when a session's own
  4-tuple is inserted again, where the specification gives DUPLICATE.
  The reference model keeps only the configured key of a session, and
  several tests write the key registers directly before INSERT, so the
  model cannot tell which key the table holds. Tests that insert a key
  already in the table (``insert_keys`` and the ``probe_*`` tests) check
  the refusal with their own code.
* The order of a host command and a segment of the same session is given
  in ``doc/interface.rst`` (section Where requests meet) from a reading of
  the RTL. With nothing held back, ``probe_abort_synack`` checks its cycle
  rule for ABORT against a SYN-ACK, and ``probe_command_order`` for
  WINDOW against an in-order data segment and for CLOSE against the
  peer's FIN, in both parities of the last beat. CLOSE against a data
  segment without FIN is not checked, because both orders pass through
  the same states and the specification does not fix which RCV.NXT the
  FIN acknowledges when CLOSE goes first.
  No test checks the rule for OPEN or while the session engine holds
  events back. The rule leaves the order free for a few cycles, because
  such a hold is not seen at the ports, and for OPEN over the whole
  SYN-slot build.
* The harness's command helper gives the reference model a WINDOW before
  its ``COMMAND`` write and a CLOSE once it reads done, whatever segment
  of the session enters meanwhile. That is right only when no segment of
  the session races the command. ``probe_command_order`` drives the model
  itself in the order of the cycle rule and does not use the helper for
  the raced command.
* The specification fixes which segments delivery sends, the cycle of
  every beat on the strategy receive stream and every change of the
  prediction (section Strategy receive stream of ``doc/interface.rst``).
  One input to those rules is not seen at the ports. While the session
  engine holds events back, the cycle E in which it takes a segment
  depends on its internal timer-command and exception queues. The status
  beat of a sent segment shows its E, but for a segment that is not sent
  the model can only bound it (L + 4 or L + 5 up to L + 9). Where the
  outcomes of those cycles differ for a later segment of the session, the
  model allows each of them and follows the byte count on the strategy
  stream. That changes whether the later segment is sent and how its
  status ends, but never the good stream. The fuzz summary gives how many
  headers were left open this way.
* The fuzz model and ``dr6_stale_overlap`` predict one outcome wherever
  the ports fix E, including the prediction after a parser drop (the
  segment's first byte sent, at L + 3). The model takes a frame six cycles
  after its last beat. A data beat that waits longer than that behind a
  held-back status beat is then missed, and the test fails on that frame
  even though the design may be right. No fuzz seed run has failed this
  way.
