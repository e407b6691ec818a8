Verification
============

The engine is tested at its top level by one C++ Verilator testbench,
``mtoe_tb``, that runs ``mtoe_top`` beside a transaction-level reference
model. The model and the tests were written from the interface
specification and the RFCs, without reading the RTL, and every expected
value comes from the model or from an independent computation in the
testbench (checksums, the peer's own byte stream). Where the specification
leaves a rule open, the model makes one assumption, and the assumption is
listed below.

Testbench
---------

The testbench steps the clock itself. In every cycle the interface models
drive their inputs after the falling edge, a transfer is recorded when
valid and ready are both high just before the rising edge, and the models
react to the recorded transfers. Every test has a cycle watchdog (2,000,000
cycles unless the test sets its own), runs on a fixed seed, and is built
with assertions on, ``--x-assign unique`` and ``--x-initial unique``, with
the random initial state drawn from the test's seed. The simulation time is
the cycle number, so a checker message names the cycle.

Because the reset is synchronous, the outputs in the first cycle of a reset
still come from the state before it. The testbench takes nothing from that
cycle except the bad status beat that must close a segment open on the
strategy stream, and checks that every port is quiet from the second reset
cycle on. The bound checkers give their one cycle of history a defined
power-up value, so their assertions are on from the first clock edge.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - What it does and checks
   * - MAC transmit
     - Gives ``m_mac_tx_tready`` in fifteen of every 32 cycles, 2 or 3
       cycles apart, with a selectable phase (0 to 31), or in every cycle.
       Fails the test if ``tvalid`` drops between the first beat and
       ``tlast``, or if ``tkeep`` is partial before the last beat.
       Reassembles frames and treats ``tuser`` on the last beat as an abort.
   * - MAC receive
     - Sends frames as beats with ``tkeep`` on the last beat and ``tuser``
       for a bad frame, with a set gap (zero for back-to-back) and never
       while ``s_mac_rx_tready`` is low. It can also pace the beats at
       10 Gb/s, in the transmit model's fifteen slots of every 32 cycles
       with a phase of its own. The gap still counts cycles, and beat 0
       then waits for the next slot.
   * - Strategy
     - Drives start, payload (one beat a cycle from the start cycle), late
       fields, commit and abort at set offsets from the start cycle, and
       collects results. On the receive stream it gathers beats by
       ``tdest`` until the status beat and keeps the bytes only when it is
       good. Every good segment is checked against the model's in-order
       stream.
   * - Host
     - AXI4-Lite master for register writes, reads and session commands,
       and the exception sink with selectable backpressure. Offsets and
       fields come from ``sw/mtoe_regs.h``, which ``dv/tb/registers.h``
       includes, so the two cannot drift.
   * - Peer
     - The exchange side. It answers the engine's SYN (passive open) with
       MSS, window scale and timestamps as the test chooses, acknowledges
       data, sends duplicate ACKs for out-of-order data, holds a hole until
       it is filled, checks that every retransmitted byte repeats what it
       first received, answers FIN with its own FIN, and can send data,
       FIN and RST. Hooks on either direction drop, duplicate or alter a
       segment.

The peer can also be a SACK receiver (RFC 2018), although the engine does
not offer SACK yet. Its SACK controls are off by default. With
``offer_sack`` the peer sends SACK-permitted in its own SYN, and in its
SYN-ACK only when the engine's SYN carried it. ``force_sack`` makes it send
SACK-permitted and SACK blocks whatever the engine offered. While SACK is in
use, out-of-order data inside the peer's window is queued and delivered when
the hole fills. Each ACK then lists the queued runs, the run holding the
newest segment first and then the most recently reported ones, up to 3
blocks beside timestamps and 4 without (RFC 2018 sections 3 and 4). A
repeated segment, below RCV.NXT or inside a queued run, is reported once as
a D-SACK block ahead of them, followed by the run that holds it (RFC 2883
section 4). ``renege()`` drops the queue, so later ACKs report only what
arrives after it. For hostile cases ``raw_sack``, or
``send_ack_with_option()``, puts any option bytes after the timestamps of
the next ACK, with any length byte and any blocks, and
``encode_sack_option()`` builds them. The peer counts the SYNs with
SACK-permitted and the segments with a SACK option in the bytes it sends,
so a test can check that a peer that was refused sent none. tshark reports
a D-SACK block as a warning (``D-SACK Sequence``), which a test that causes
one declares.

Both directions are written to ``<test>_<seed>.pcap`` in the run folder
under ``$(BUILD)``. ``dv/scripts/pcap_check.py`` dissects the file with
``tshark -o tcp.check_checksum:TRUE -o ip.check_checksum:TRUE``, limited to
Ethernet, VLAN, IPv4, TCP and data so that heuristic dissectors do not
trip over random payload. It fails on any frame whose IPv4 or TCP checksum
status is not good, and on any expert message of warning severity or above
that the test has not declared. A
test declares an expected warning (for example ``Connection reset`` when
it makes the peer send RST, or ``Previous segment`` when it drops a
segment) and the run prints it, so the list of expected warnings lives
with the test. Poisoned and cut frames never reach the wire and are not
written. In the fuzz test the mutated frames go to a second capture,
``<test>_<seed>_mutated.pcap``, which is kept for debugging and not
dissected.

Reference model
---------------

``dv/tb/model`` holds the engine's side of every connection. It covers:

* the parser checks in the code order of the drop reasons (TRUNCATED is
  third and is judged from the IPv4 header wherever the ethertype, after an
  optional tag, says IPv4), and the lookup;
* active open (RFC 9293 section 3.10.7.3) and simultaneous open (section
  3.5), where a SYN in SYN-SENT leads to SYN-RECEIVED and the engine's
  SYN-ACK answers the peer's options (RFC 7323), and the peer's ACK or its
  own SYN-ACK (SEQ = IRS, ACK = ISS + 1) then establishes the connection;
* the receive rules of RFC 9293
  section 3.10.7.4 in the order PAWS (RFC 7323 section 5), sequence
  acceptability, RST and SYN (RFC 5961 sections 3 and 4, challenge ACKs),
  ACK acceptability (RFC 5961 section 5.2, where an ACK below SND.UNA -
  MAX.SND.WND owes a rate-limited ACK), window update with the peer's
  scale, duplicate-ACK counting, text and FIN, with the peer's FIN again
  in TIME-WAIT acknowledged and not counted as a drop;
* the receive window as a right edge, RCV.NXT + RCV.WND, that moves right
  as data arrives and never moves left. WINDOW sets the new RCV.WND, and a
  smaller one takes effect only once RCV.NXT + RCV.WND passes the old
  edge. Data is trimmed to the edge, and a FIN is taken only if it lies
  inside the window its segment arrived in;
* loss recovery: fast retransmission on the third duplicate ACK, the
  recovery point, retransmission of the new head on a partial ACK, and the
  RTO retransmission that the testbench sees on the wire;
* the order rules: REFUSED, LENGTH (a wrong beat count, or a last
  ``tkeep`` that disagrees with the length), the first of commit and abort decides
  (abort wins a tie), ABORTED, DEADLINE, WINDOW, STATE and SENT at the
  deadline, late fields with the newest byte winning, the 11-entry overlay
  for beats 16 and up (a field for such a beat that has not arrived takes
  an entry until the cycle its payload beat is accepted, and one that
  finds all 11 taken is ignored), and every ignored strobe counted as a
  LATE_STROBE exception;
* the retransmission buffer: segments of ceil(len/256) pages per session,
  the 64-page cap, the 1,024-page pool and reclaim on cumulative ACK, with
  every committed byte of the connection kept by its SEQ;
* readiness for each session and message type, judged on that type's
  length against the page cap, the free pages and the peer's window.

It predicts the bytes delivered good, the session state, SND.UNA, SND.NXT,
RCV.NXT and TS.Recent, each order's result and sequence number, the pages
in use, the free pages and the drop counters. RTO timing is checked
against bounds (the RTO lies between the configured minimum and maximum,
and a backed-off interval is about twice the first) rather than predicted
to the cycle, because SRTT depends on when the peer's ACKs are decided.

The model keeps delivery's prediction beside the session state and follows
the rules of section Strategy receive stream of ``doc/interface.rst``.
Delivery decides at the flags beat (cycle F) from the prediction, the
published state and the published receive edge, so the model keeps every
segment of a session whose changes may still lie ahead of a later header:
its F + 2 change when it was sent, its L + 3 change when the parser
dropped it after sending, and the decision at E + 3 with the state and
edge it replaced until E + 4. A header applies the changes made up to and
including its own F, in cycle order, and skips a decision while a later
segment sent by then still waits for its own. Its bytes are good only if
the session engine accepts them from RCV.NXT. Other data that reaches the
engine in ESTABLISHED, FIN-WAIT-1 or FIN-WAIT-2 and passes every other
check is dropped as OUT_OF_ORDER with a duplicate ACK. For example, A
(SEQ 1000, 100 bytes, stale TSval) is followed back to back by B (SEQ 1000,
150 bytes). When B's flags beat comes before A's E + 3, B goes out from
1100 (50 bytes) and is bad. When it comes in A's E + 3 or later, B goes
out whole from 1000 and is good.

The fuzz test and the directed receive tests take each frame six cycles
after its last beat (``observe_delivery``), when the strategy stream shows
how many bytes delivery sent for it. E is L + 4 or L + 5 by the parity of
the last beat, and it can come two or four cycles later only while the
session engine holds events back. For a sent segment that passes the
parser, the model reads E from its status beat, which comes in E + 5. For
a segment that is not sent, E is not seen at the ports, so the model keeps
every E from the nominal slot to L + 9 and thereby every outcome those
give for the next header of the session. The byte count on the stream
then settles which one delivery used. Everywhere else the model allows
exactly one outcome, and a byte count that differs from it fails the test
with the frame, the outcomes allowed and, for ``fuzz``, the seed. The fuzz
summary counts the headers left open this way and how many settled off
the nominal slot. Other tests keep the simple view, in which every
decision reaches delivery before the next header, and those that send
segments of one session back to back only assert the invariants (good
bytes are exactly the in-order stream) and the state after the traffic
settles.

``dr6_stale_overlap`` sends the pair of the example above in eight rounds
with 0 to 3 idle cycles between the frames. It computes from the cycles
of A's last beat and B's flags beat whether B comes before A's E + 3, and
checks that the fresh bytes are then all bad or all good. It fails unless
both cases occur. ``rx_rules_sent``, ``rx_rules_timing`` and
``rx_rules_prediction`` check the rules one case at a time on session 0.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Cases
   * - ``rx_rules_sent``
     - An in-order segment, one case for each row of the send rules (an
       IPv4 checksum error, a frame that ends with its flags beat, ACK
       clear, SYN set, no payload, data wholly before and starting after
       RCV.NXT, data after the peer's FIN), an overlap sent from RCV.NXT,
       and segments sent with a bad status (TCP checksum, MAC error,
       PAWS).
   * - ``rx_rules_timing``
     - 40 rounds without timestamps, single frames and back-to-back
       pairs, with last beats in even and odd cycles. Every beat comes in
       its own cycle (a data beat in t + 3 with the bytes of MAC beat t,
       a status beat in E + 5, or in L + 5 after a TCP checksum error) or
       in the cycle after the beat ahead, whichever is later, and no
       other beat appears. It fails unless some segment's data waited
       behind a status beat, as in the example of the specification.
   * - ``rx_rules_prediction``
     - F + 2 (two back-to-back segments, both good), E + 3 (the example
       above with 0 to 3 idle cycles, both sides required), L + 3 (a
       sent segment dropped for its checksum behind a refused one takes
       the prediction past RCV.NXT, so the next segment is sent from
       there and is bad, and its decision brings it back), and a decision
       that waits for a later sent segment (three segments back to back
       behind a refused one).

Each of these tests compares the segments the strategy saw (byte count
and status) with values written in the test from the rules, and the model
checks the same frames on its own.

``rx_latency_held`` launches orders on 31 sessions inside one timer tick,
with the peer silent, and sends back-to-back segments on session 0 across
their RTO expiries. It measures the first-byte latency against the 4-cycle
target and fails unless some status beat of session 0 came after E + 5
for the nominal slot, which would show an event held back. No hold has
been reached yet (``doc/known_issues.rst``).

``model_check`` runs the model alone on hand-worked cases (the RFC 1071
checksum example, an RFC 1624 incremental update, a handshake, in-order,
out-of-order and overlapping data, PAWS, RST and SYN challenges, order
results, page accounting across a sequence wrap, duplicate and partial
ACKs, a window shrink, the FIN on the window edge, the old-ACK bound,
readiness per type, simultaneous open, the full overlay and the entries it
gives back, the last payload beat and a late-field fold on the deadline
edges, the repeated FIN of TIME-WAIT and the window update from an ACK
below SND.UNA).

Assumptions where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The fold latency of a late field is given only at its ends: a field
  sampled by t+10 always finishes, and a folded one (beat below 16) taken
  in the cycle before the MAC accepts beat 5, or with a commit in that
  cycle, ends the order DEADLINE. A folded field taken between those,
  with the commit after it, could end SENT or DEADLINE. The testbench
  reports such stimulus as an error, and no test produces it.
* A refused order is resolved at its start, so every commit, abort or late
  field after the start cycle raises a LATE_STROBE exception.
* A wrong packet length ends the order with LENGTH even after a commit,
  unless an abort came before the wrong beat. A strobe after that beat
  raises LATE_STROBE, and so does a late field after an earlier commit,
  because the commit has already resolved the order.
* An out-of-window RST is counted as RST_INVALID, a segment without ACK in
  a synchronised state as ACK_INVALID, and a segment on a CLOSED session
  with a lookup entry as STATE, with no reply.
* A retransmission is decided on the SND.UNA of its request, so it may
  still send a segment that an ACK covered just before its first beat.
  The testbench accepts that for a segment that was not yet acknowledged
  before one of the session's last 16 ACKs, when the frame starts at most
  1,000 cycles after that ACK entered, and compares its bytes with the
  committed stream. Several ACKs can enter between the decision and the
  end of the frame (``hostile_flood`` seed 3 has one 33 cycles before the
  first beat and one during the frame).
* A retransmission granted before a received segment closes its session
  is sent whole, as for a peer RST while a retransmission is sent. The
  model keeps the segments that the session held at the close, and the
  testbench accepts a retransmission of one of them, with its bytes
  compared as usual, when beat 0 is presented at most one cycle after the
  close is published (L + 8 or L + 9). Beat 0 comes at least two cycles
  after the grant, so such a frame was granted while the session was
  still open.
* The specification gives no reclaim latency, so the end-of-check
  comparison of FREE_PAGES with the model polls for up to 2,000 cycles
  before it fails. An ACK can enter while the readback command runs.
* PAWS is not applied to a RST, as in the pseudo-code of RFC 7323
  appendix D, so an exact RST with an old TSval closes the session
  (``paws_edges``).
* A SYN-ACK without an MSS option gives a peer MSS of 536 (RFC 9293
  section 3.7.1). When window scaling is not in use the scale field of
  ``RB_PEER`` is not compared, because it may show the peer's offer.
* INSERT of a key that a valid entry already holds is refused with
  DUPLICATE, also when that entry is the session's own and when the
  session has a valid entry of its own. The session commands table of the
  interface specification gives DUPLICATE when the key is already in the
  table and STATE when the entry is valid, with no order between the two,
  and the register description names DUPLICATE only for a key that
  another entry holds. The testbench takes the table's first rule.
* A RST owed by a connection when OPEN of its session follows is the old
  connection's (RFC 9293 section 3.10.5). The testbench checks it against
  the old SEQ, IP ID and header and requires it before the new SYN. A
  SYN-ACK whose first beat came before the ABORT read done is accepted as
  granted before the close.
* A RST owed after an ABORT in SYN-RECEIVED or just after the handshake
  may leave before or after the build of its slot, so ``owed_rst_delete``
  and the ``owed_rst_write`` tests accept it with no options or with the
  timestamp option alone (NOP, NOP, TS, when timestamps were agreed), and
  do not compare its TSecr. MSS and window scale fail the test either way.
* The specification counts the bounds on a parameter write that meets an
  owed RST from the address and data handshake. ``owed_rst_write_stall``
  and ``owed_rst_write_bound`` count the 200-cycle bound from the cycle the
  write is presented, which is never later, to the one with
  ``s_axil_bvalid``. Every write behind it is held to the same bound from
  its own issue, and in ``owed_rst_write_stall`` all of them must also be
  answered before the MAC is released. ``owed_rst_write_paced`` and
  ``owed_rst_write_busy`` count from the handshake, as the specification
  does, and print the count from the issue beside it.
* A DELETE that waits for an owed RST is still the running command, so an
  INSERT written meanwhile is refused BUSY under the command rules, not
  DUPLICATE. Until the RST has left, the entry stays and a segment on its
  4-tuple drops as STATE.
* The specification gives no limit for unanswered keepalives.
  ``keepalive_abort`` expects the RETRY rule of the RTO, a RST and one
  RETRY_LIMIT record.
* The window update of RFC 9293 section 3.10.7.4 needs SND.UNA =< SEG.ACK
  as well as the SND.WL1 and SND.WL2 rule, so the model leaves SND.WND
  alone for a segment whose ACK is below SND.UNA, whatever its SEQ.

Tests
-----

Each top-level test is ``mtoe_tb --test NAME --seed N``.
``dv/tests/tests.txt`` lists every test that ``make test`` runs, one a
line, as a name, a seed, the expected status (``pass`` or ``fail``) and any
extra arguments. A unit testbench is a row named ``unit:NAME``, which
builds and runs ``dv/unit/NAME``, for example::

    unit:rx_tcp        1  pass
    rx_b2b             1  pass  --frames 1500

A known failure stays in the list as ``fail``, and the same test has a
line in the known issues. A ``fail`` row also gives, in double quotes, the
errors that its run is expected to report (an indented line of quoted
texts carries on the row above)::

    rx_latency_held    1  fail  "no event of session 0 was held back, so the held case was not reached"
    fast_interleaved   1  fail  "target fast_retransmit_cycles missed"

Each quoted text is looked for in the error lines of the run's log (the
testbench's ``ERROR`` lines, checker ``%Error`` lines, an abort or
timeout, and the capture check). The run counts as an expected failure
only if every text is found and every error line holds one of them, so
a check of that test that was passing cannot regress unseen. A missed
target shows as the error ``target NAME missed``. The testbench prints
at most 40 errors, and the line that says so is an error no row lists. A
``fail`` row runs with ``+verilator+error+limit+1000``, so a checker
failure does not stop the run and the later checks still report. Every
listed test reports its checks to the end after its listed error.

The runner fails on a test that fails against ``pass``, on one that
passes against ``fail``, and on a ``fail`` row with an unlisted error or
without a listed one, so the list must be changed once the fault is
fixed. A row that cannot run (no such testbench or test, or a failed
build) is an error whatever it expects.

A checker failure prints ``%Error`` with the checker's file, line and
assertion name, and stops the simulation, so the run exits nonzero
without a ``PASS`` line. Under a higher error limit the run goes on, and
the testbench still fails it on the simulator's error count.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``e2e_basic``
     - Configuration, INSERT and OPEN, the handshake with MSS, window scale
       and timestamps, one order checked byte for byte with both checksums,
       pages in use 1 before the peer's ACK and 0 after, the peer's data
       delivered good and acknowledged, CLOSE through TIME-WAIT to CLOSED.
       Measures start to wire on an idle link.
   * - ``order_results``
     - SENT, ABORTED, DEADLINE (no strobe, and payload stalled past the
       deadline), commit then abort, commit and abort in one cycle, a late
       field after the commit, a second commit, LENGTH for a short and a
       long packet, leftover payload discarded after an abort with the
       next order sent, abort in the deadline cycle, WINDOW (the peer
       closes its window in flight), REFUSED on a session that is not
       open, STATE (exact RST in flight) and REFUSED after it. Results,
       sequence numbers and exceptions are compared with the model.
   * - ``late_sweep``
     - Late fields at t to t+10, sometimes two on one beat in adjacent
       cycles, against all 32 pacing phases (352 orders). Every frame must
       leave good with the model's bytes and a correct checksum.
   * - ``late_commit_edges``
     - Messages of 60 to 300 bytes at every pacing phase, the payload in by
       r-2 and the commit in r, with one late field in r or in r-1. A field
       for a received beat from 16 on gives SENT and a LATE_STROBE record.
       One for a beat past the message, or for the bytes past the end of a
       partial last beat, gives SENT and no record. One for an arrived beat
       below 16 with bytes inside the message is still being folded and
       gives DEADLINE with a poisoned frame. Results, frames and records are
       checked against the rule and the model.
   * - ``line_rate_orders``
     - The MAC is ready in every cycle, so beat 5 is taken at t+7. Every
       type with commits from t+2 to t+8 and some late fields. The 8 and
       24-byte types must be SENT up to a commit at t+7, while the 64 and
       88-byte types end DEADLINE because their last payload beat comes
       after t+5. An abort at t+8 turns DEADLINE into ABORTED.
   * - ``rx_b2b``
     - Minimum 60-byte frames on one session, at 10 Gb/s spacing (14 idle
       cycles) and at clock rate (none). Every byte good, zero drop
       counters, state as the model.
   * - ``rx_latency``
     - Frames with 1 to 8 payload bytes, with and without VLAN and
       timestamps. The figure is the cycle of the first strategy data beat
       of the segment minus the cycle in which the MAC beat holding the
       first payload byte was accepted.
   * - ``loss_recovery``
     - Four fast retransmissions, two losses with a partial ACK (the second
       hole must be sent next, without waiting for the RTO), an RTO
       retransmission inside its bounds and a backed-off second one. The
       ISN places SEQ 2^32 inside the recoveries. The peer sends one ACK
       first, because the unscaled SYN-ACK window would make the first
       duplicate ACK a window update.
   * - ``fast_two_sessions``
     - Session 0 loses a segment and gets its third duplicate ACK on an
       idle link in three cases: alone, after session 1 has received two
       duplicate ACKs of its own (a newer PREFETCH) since session 0's
       second, and after an RTO retransmission of session 1 in that
       place. Each fast retransmission of session 0 is held to the
       16-cycle figure. A PREFETCH that gave way to a retransmission is
       read again, so the third case must meet it, and so must the second,
       because session 0's PREFETCH is kept. ``fast_interleaved`` runs the
       order in which session 1 reaches its third duplicate ACK first.
   * - ``fast_cuts_rto``
     - At 10 Gb/s, session 0 gets its third duplicate ACK while session
       1's RTO retransmission of 1,024 bytes has 8 to 12 beats on the wire.
       The RTO frame must be cut, the fast retransmission must leave within
       the 16-cycle figure, and the RTO retransmission must follow whole.
       The peer's partial ACK asks for session 0's next hole during the
       RTO retransmission's next attempt. If that attempt is cut, the
       partial ACK must have entered while it was on the wire and the
       next frame must be session 0's retransmission of the hole.
   * - ``fast_behind_held``
     - The MAC holds tready low while session 2's duplicate ACK presents
       beat 0, session 1's RTO expires and session 0's third duplicate ACK
       comes in. Once the MAC takes beats again, the fast retransmission
       must leave before the RTO retransmission, and no control frame may
       start while it waits. Control rounds without the third duplicate
       ACK check that the RTO retransmission cuts the ACK and leaves first.
   * - ``fast_dupack_mix``
     - With the MAC taking every beat, duplicate ACKs come in the order 0,
       0, 1, 1, 0 with 2 to 12 idle cycles between frames. Session 0's fast
       retransmission must meet the 16-cycle figure, as it does with
       session 0 alone and the same gaps.
   * - ``fast_interleaved``
     - At the 10 Gb/s receive pace, duplicate ACKs come in the order 0, 0,
       1, 1, 1 with 2 to 12 idle cycles between frames, and session 0's
       third comes once session 1 has recovered. Session 0 read its
       PREFETCH first, so session 1's fast retransmission needs a read of
       its own. That figure is recorded without a bound as
       ``fast_own_read_cycles``, and it also counts in
       ``fast_retransmit_cycles``, which it misses (a known failure).
       Session 0's PREFETCH is read again, so its fast retransmission must
       meet the 16-cycle figure (``fast_prefetch_again_cycles``).
   * - ``fast_arrival``
     - The arrival rate of the duplicate ACKs, with frames without TCP
       options. One session gets three duplicate ACKs with the MAC taking
       every beat, back to back, 2 idle cycles apart, 5 to 12 apart, and
       at the 10 Gb/s receive pace. Then session 0 gets its three while
       session 1's RTO retransmission of 1,024 bytes is on the wire at
       10 Gb/s MAC pacing, 2 idle cycles apart at a beat per cycle or at
       the 10 Gb/s receive pace. The RTO frame must be cut and sent again
       whole later. Every condition is its own measure and must meet the
       16-cycle figure.
   * - ``reset_traffic``
     - Reset during delivery (one bad status beat), during a
       MAC receive frame, during an order frame and its payload packet, and
       during a register write. In the first cycle after each reset a
       frame, an order start and a register access are presented and must
       be accepted. The engine then carries traffic normally.
   * - ``reset_one_cycle``
     - Sessions 0 and 1 ESTABLISHED with their templates built and traffic
       in both directions. ``rst`` is raised for exactly one cycle during
       an order frame, during a received frame (with delivery open) and
       during an RTO retransmission. After each, a frame, an order start
       and a register access in the first cycle must be taken, every
       session must read back CLOSED with no ``order_ready`` bit, and
       both sessions must open again and carry an order and peer data.
       No checker may fail.
   * - ``dr1_rto_stop``
     - The peer's ACK for all data lands from 6 cycles before to 10 cycles
       after the next commit, whose frame is lost. The RTO must resend it.
   * - ``dr5_delack_cancel``
     - Peer data enters at every offset from t to t+16 around an order
       committed at t+10. Every byte must be acknowledged within the
       delayed-ACK time plus one timer scan.
   * - ``dr6_stale_overlap``
     - A stale segment (PAWS) followed back to back by an overlapping one
       from the same SEQ, then the peer's retransmission. Good bytes stay
       exactly the in-order stream.
   * - ``dr7_close_commit``
     - A peer RST, then a host ABORT, at every offset from 4 cycles before
       to 8 after the commit. SENT or STATE is accepted, and afterwards the
       pool must be full and the slot must reopen and send an order.
   * - ``dr12_dupacks``
     - Three out-of-order segments while a 1,024-byte order holds the link.
       Exactly three duplicate ACKs must follow. The engine keeps no
       out-of-order data, so the peer then resends all four segments and
       RCV.NXT must reach its end. Also measures the delayed launch of a
       128-beat message.
   * - ``dr13_options``
     - The handshake with and without the peer agreeing to timestamps and
       window scaling. Every later frame must use the settled options and
       header length, and tshark dissects them all.
   * - ``multi_session``
     - All 32 sessions opened, then twelve rounds of 16 orders on random
       sessions with peer data on random sessions interleaved (192
       orders). Every order must be SENT, every peer must receive exactly
       the committed bytes, and every session's readback and good bytes
       must match the model. CLOSE of all 32 ends in TIME-WAIT and then
       CLOSED, with the pool full.
   * - ``timers_misc``
     - With KEEPALIVE at 40 TSval ticks, the first keepalive after idle
       time and the next one after the peer answers must come one interval
       apart (within two TSval ticks plus the scan). With the peer's
       window at zero, ``order_ready`` must be low, a start must be
       refused, and window probes must come at the RTO. Reopening the
       window restores ``order_ready`` and an order is SENT. With RETRY at
       4 and the peer silent, three RTO retransmissions must be followed by
       a RST and one RETRY_LIMIT record carrying SND.UNA. A session whose
       peer never sends its FIN must leave FIN-WAIT-2 for CLOSED after the
       TIME_WAIT interval.
   * - ``tsval_clock``
     - TICK 4 and TS_DIV 8. The TSval of 40 spread frames must sit on a
       line of one count per 32 cycles, and an RTO of 200 ticks must fire
       after 800 cycles (not after 200 TSval counts).
   * - ``chack_rate``
     - CHACK 5. A burst of 12 in-window RSTs with the wrong SEQ must draw
       exactly 5 challenge ACKs, a second burst more than 1,000 TSval
       ticks later another 5, and a burst of 3 all 3. Each burst lies
       inside one aligned block of 1,000 ticks, so the figure holds for a
       fixed-block or a sliding limit.
   * - ``host_misc``
     - TX_KIND, TX_FRAMES, RX_FRAMES, RX_DELIVERED and RESULT against the
       frames and results seen at the ports (exactly three DUPACK and one
       CHALLENGE), and the high half of TX_FRAMES reading the copy taken
       by the low read. With ``m_exc_tready`` held low, 160 refused
       commands must end as records held plus EXC_DROPPED, at least 138
       held, while an order and peer data still pass. WINDOW with its
       update frame, BUILD, the refusals OPCODE, STATE, NO_KEY, DUPLICATE
       and BUSY (written during OPEN), SLVERR for unmapped and unaligned
       addresses, and ignored writes to read-only registers.
   * - ``page_limits``
     - 1,024-byte messages (four pages) with the peers holding their
       ACKs. A session takes exactly 16 orders before ``order_ready``
       falls at the 64-page cap, and a start is then refused. Sixteen
       sessions at the cap empty the pool (FREE_PAGES 0), and a
       seventeenth session is refused until one peer's ACK returns pages.
   * - ``dr20_close_pinned``
     - A lost 1,024-byte segment is resent by the RTO, and an ABORT or an
       exact peer RST lands when 6, 9, 40 or 120 beats of the
       retransmission are on the wire. Afterwards the session is CLOSED,
       FREE_PAGES reads 1,024, and the slot reopens and carries an order
       and peer data.
   * - ``starve_guard``
     - 160 back-to-back orders on session 0 while session 1 receives
       three duplicate ACKs and, later, peer data. The fast
       retransmission and the delayed ACK must go out while the orders
       are still running, and no frame may be cut.
   * - ``start_behind``
     - An order start while a delayed ACK, an RTO retransmission and a
       fast retransmission are each six beats on the wire. The frame in
       flight must end with a cut beat (tlast and tuser), at most two of
       its beats may be taken after the start cycle, the order's
       beat 0 must be presented in the cycle after the cut beat is taken,
       and the cut frame must be sent again later.
   * - ``syn_behind_orders``
     - Orders back to back on sessions 0 to 2 while sessions 0 to 7
       receive peer data in order and ahead of RCV.NXT, so ACKs and
       duplicate ACKs are owed throughout. Sessions 8 to 11 are opened one
       after another, with the MAC at the 10GBASE-R rate and then taking
       a beat in every cycle. Counted from the cycle ``CMD_STATUS`` shows
       the OPEN done, each SYN must leave within one hold interval (257
       cycles, two of the longest order frames and 7 cycles) for itself,
       one for each other open session and one for each retransmission
       sent meanwhile. No other session may have two turns (separate
       runs of control frames) while the SYN waits, and the link must be
       busy in at least half of the cycles. It failed at the 10GBASE-R
       rate until a cut or withdrawn control frame kept its session's
       turn (DR-66), and seeds 1 to 4 pass.
   * - ``fuzz``
     - Frames mutated by scapy (``dv/scripts/fuzz_frames.py``), one fault
       each: bad checksums, truncation, runts, MAC errors, wrong addresses,
       ethertype, VLAN, IP version, options, length and fragments, other
       protocols, bad data offset and options, out-of-window SEQ, future
       and old ACK, RST in window and exact, SYN, stale timestamps,
       overlapping and out-of-order data, missing ACK. A batch takes one
       to four of the four sessions, and each of them gets one to three
       frames, about half of all frames back to back. One or two of a
       session's frames are mutated, in any position. A frame behind a
       mutated one starts where the stream would go on or, as the peer's
       retransmission, at the mutated frame's SEQ, so valid data often
       arrives right behind a segment that fails and the session engine
       forwards state between them. The test prints how many headers an
       unknown E left open, how many segments went out from a byte other
       than RCV.NXT and how many were sent by a frame the parser dropped
       (seed 1 at 15,000 frames: 3, 113 and 993). The session
       states, the drop counters and the good bytes are compared with the
       model every 250 frames and at the end. Every error line names the
       seed, the frame indices of the batch and the last mutation.
       ``make -C dv/tb fuzz-long`` runs every fuzz seed of the list with
       200,000 frames.
   * - ``stress_mix``
     - Random rounds on eight sessions (see below). ``--frames`` sets the
       number of rounds.
   * - ``stress_retry_count``
     - With RETRY at 4, eight rounds of one lost order frame, its RTO
       retransmission and the peer's ACK of all data. The expiries are
       never consecutive, so no RETRY_LIMIT record and no RST may follow.
   * - ``simultaneous_open``
     - The peer sends its own SYN in place of a SYN-ACK. The engine must
       answer from SYN-RECEIVED with a SYN-ACK (SEQ = ISS, ACK = IRS + 1)
       carrying MSS and only the options both SYNs had, with TSecr equal to
       the peer's TSval. Session 0 is then established by the peer's ACK,
       and sessions 1 and 2 by the peer's SYN-ACK. The peer of session 2
       offers no timestamps. Each carries an order and peer data
       afterwards.
   * - ``time_wait_fin``
     - The peer's FIN is sent again halfway through TIME-WAIT. It must
       draw an ACK of RCV.NXT, and the session must close one TIME_WAIT
       interval after it, not after the first FIN.
   * - ``old_ack``
     - With MAX.SND.WND at 40,000, an ACK equal to SND.UNA - MAX.SND.WND
       draws no answer, and an ACK one below it draws exactly one ACK
       (SEQ = SND.NXT, ACK = RCV.NXT) and counts as ACK_INVALID. Ten such
       ACKs in one block of 1,000 TSval ticks draw exactly CHACK (4).
   * - ``fin_edge``
     - A receive window of 1,000 bytes. On session 0 a segment of 1,000
       bytes with FIN ends exactly on the edge, so its data is taken and
       its FIN is not, and the FIN sent again is taken. On session 1 a
       segment of 999 bytes with FIN is taken whole.
   * - ``fin_wait_2_data``
     - The peer sends data every half TIME_WAIT interval for two intervals
       after the engine reaches FIN-WAIT-2. The session must stay in
       FIN-WAIT-2 throughout and close one interval after the last data.
   * - ``ready_per_type``
     - Types of 700, 600, 24 and 8 bytes. With less than 600 bytes of the
       peer's window left, and again with 63 pages on the session's list,
       the two long types must be low in ``order_ready`` and the two short
       ones high. A long start is REFUSED and a short one SENT.
   * - ``window_change``
     - Traffic both ways while WINDOW grows the window from 8,192 to
       30,000 bytes and shrinks it to 1,000. After the shrink the peer
       fills the window up to the old edge, which must all be taken, then
       sends 1,100 bytes, of which 1,000 must be taken. The advertised
       right edge (ACK plus the scaled window) may move left only by the
       truncation of the window scale.
   * - ``overlay_full``
     - A 240-byte message with 11, 12 and 14 late fields, one per cycle
       from the start, each for its own beat from 16 on. Fields past the
       eleventh must be ignored with LATE_STROBE records. Then 11 fields
       on beats 16 to 21, two on some beats with different bytes, which
       must all land, and the same on beats 16 to 24 of a 200-byte
       message, whose last beat is 24. Every frame must carry the model's
       bytes.
   * - ``overlay_shared``
     - A 240-byte message, its payload one beat a cycle from t. Twelve
       fields over nine beats from 16 on must all land, the newest byte
       winning. With beats 16 to 26 holding all 11 entries from t to t+10,
       a field for beat 28 in t+16, when beat 16 is accepted, must be
       ignored with a LATE_STROBE record, and one in t+17 must take the
       freed entry and reach the wire. Each case runs at three MAC pacing
       phases, and every frame must carry the model's bytes and a good
       checksum.
   * - ``syn_challenge``
     - A SYN at RCV.NXT and one inside the window must each draw one
       challenge ACK, count as SYN_CHALLENGE and leave the session
       ESTABLISHED.
   * - ``keepalive_abort``
     - With KEEPALIVE at 40 TSval ticks and RETRY at 3, the peer drops
       every frame. At least one keepalive must be sent, then a RST and one
       RETRY_LIMIT record carrying SND.UNA, and the session is CLOSED.
   * - ``rto_limit_ack``
     - With RETRY at 2 and the peer dropping every data frame, each round
       starts from reset with the same stimulus, and the peer's ACK of
       everything outstanding enters at one of the 100 cycles before the
       calibration round's RST. Every round must end either with the ACK
       taken (no RST, no RETRY_LIMIT record, the session ESTABLISHED as in
       the model) or with one RETRY_LIMIT record carrying the SND.UNA from
       before the ACK and a RST. Both outcomes must occur.
   * - ``build_syn_sent``
     - While the peer drops the SYN, BUILD is issued at varying gaps until
       four SYNs have gone out. Every BUILD must be refused with STATE, and
       the handshake and an order must then complete.
   * - ``syn_rto_at_synack``
     - The peer's SYN-ACK is held and let in 812 to 823 cycles after the
       first SYN, about when its RTO of 100 ticks expires, while an
       88-byte order of another session started 22 to 29 cycles earlier is
       on the paced MAC, so the SYN retransmission waits behind it and the
       order's tlast falls around the move to ESTABLISHED. Every SYN must
       carry SEQ = ISS, and the session must reach ESTABLISHED with
       SND.NXT = ISS + 1 as in the model. At least one SYN retransmission
       must leave in the sweep.
   * - ``return_cut``
     - ABORT while the RTO retransmission of a 1,024-byte segment is on the
       wire, then an order on another session cuts that frame. FREE_PAGES
       must match the model, and the slot reopens and carries an order.
   * - ``rst_before_rtx``
     - Sixteen rounds of a 24-byte order lost on its way to the peer,
       three duplicate ACKs and an exact RST 0 to 7 idle cycles after the
       third, with and without the timestamp option. The fast
       retransmission must go out in every round with the committed
       bytes, although the RST has already entered in some rounds and is
       decided just after the grant in all of them. The session must then
       read back CLOSED with the model's free pages.
   * - ``cut_withdrawn``
     - An out-of-order segment owes a duplicate ACK, and an order starts 0
       to 27 cycles after it. When the duplicate ACK follows the order,
       whether the order withdrew it or cut it, a second order started on
       its fifth beat must cut it again, with its beat 0 3 to 5 cycles
       after the start. The sweep must contain both withdrawn and cut
       ACKs.
   * - ``recut_fast_order``
     - Sessions 0 to 2 without timestamps at 10 Gb/s pacing, session 1
       with a lost 1,024-byte segment. Session 0's three duplicate ACKs
       come when 6 to 40 beats of session 1's RTO retransmission are on
       the wire, and the fast retransmission must cut it within the
       16-cycle figure. When 4 to 60 beats of the next attempt are on the
       wire, an order of session 2 starts in cycle t. That attempt must
       end with a cut beat right behind its beat on the wire, and the
       order's beat 0 must come in the cycle after the cut beat is taken,
       in t+3 to t+5. Ten rounds over the pacing phases.
   * - ``recut_order_fast``
     - As ``recut_fast_order`` with the cutters swapped. An order of
       session 2 cuts the first attempt, and session 0's third duplicate
       ACK comes when 6 to 40 beats of the next one are on the wire. That
       attempt must be cut and the fast retransmission must leave within
       the 16-cycle figure, with the RTO retransmission sent whole after
       it.
   * - ``recut_order_order``
     - As ``recut_fast_order``, but both attempts are cut by orders of
       session 2, the second started when 4 to 60 beats of the next
       attempt are on the wire. Both must follow the cut rule and start
       to wire of 3 to 5 cycles.
   * - ``recut_ctl_order``
     - Session 2 owes a duplicate ACK (54 bytes), and an order of session
       0 starts in the cycle the ACK's beat 0 is taken. When 1 to 3 beats
       of the ACK's next attempt are taken, a second order starts in cycle
       t. The ACK must be cut again right behind its beat on the wire, the
       order's beat 0 must come in t+3 to t+5, and the ACK must then be
       sent whole. Twelve rounds over the pacing phases.
   * - ``recut_starve_bound``
     - A stream of 16-byte orders on session 0, each started 0 to 8 cycles
       after the earliest cycle ``s_start_ready`` allows, while session 1's
       RTO retransmission and then session 2's duplicate ACK wait. Both
       must be cut at least twice and every cut must have an order or a
       higher class behind it. The retransmission must be sent whole
       first, each request within one hold interval (297 cycles) of its
       request or of the previous frame sent whole, and every whole frame
       must be followed by an order. The interval is the limit of 256
       cycles plus one, the longest gap, start to wire behind a cut, one
       order frame, the grant and three cycles of tolerance. Two pacing
       phases.
   * - ``hold_turn``
     - A stream of 16-byte orders on session 0, each started as soon as
       ``s_start_ready`` allows. Sessions 1 to 3 lose every copy of one
       segment with the RTO fixed at 200 cycles, so an RTO retransmission
       waits at every hold. Sessions 4 to 6 each get one out-of-order
       segment at a different point of the hold cycle. Every whole frame
       in the stream other than an order must be an RTO retransmission or
       a duplicate ACK. When a hold went to an RTO retransmission and a
       duplicate ACK had been requested (its segment in plus 24 cycles)
       before that hold's grant, the next hold must send a control frame.
       Each ACK must leave within 606 cycles of its segment, which is two
       hold intervals of 291 cycles plus the request latency. The
       interval is the limit plus one, three cycles of tolerance, two to
       the start, five from a start to beat 0 behind a cut, one order
       frame (21 cycles), the grant and two cycles to beat 0. Three
       rounds over the pacing phases.
   * - ``fast_behind_hold``
     - Session 1's RTO retransmission of 1,024 bytes ends a hold behind a
       stream of 16-byte orders on session 0, and session 2's third
       duplicate ACK enters when 12 to 92 beats of it are on the wire.
       The RTO frame must be sent whole and the fast retransmission's
       beat 0 must come after its tlast, with at most one frame between,
       an order started while the RTO frame was on the wire. The wait
       from the third duplicate ACK and from the tlast ahead of the fast
       retransmission are recorded without a target. Six rounds.
   * - ``close_paths``
     - Six sessions. Three reach CLOSE-WAIT on the peer's FIN and are then
       closed by CLOSE (FIN, LAST-ACK, CLOSED on the peer's ACK), by ABORT
       (RST at SND.NXT) and by a RST at RCV.NXT. On two more the engine's
       FIN is held from the peer, whose own FIN then does not acknowledge
       it, so the session must reach CLOSING and ACK that FIN. The ACK of
       our FIN then moves one to TIME-WAIT, and a RST closes the other.
       On the last, a FIN that acknowledges our FIN moves FIN-WAIT-1 to
       TIME-WAIT at once. Both TIME-WAIT sessions must close.
   * - ``reset_paths``
     - A RST whose ACK acknowledges our SYN closes a SYN-SENT session, and
       ABORT closes one without a RST. A RST at RCV.NXT closes a session
       in SYN-RECEIVED (after a crossed SYN) and one in FIN-WAIT-1, and
       ABORT in FIN-WAIT-1 sends a RST at SND.NXT. RSTs 1,000 bytes above
       and below the window must be dropped as RST_INVALID without an
       answer, and a segment with an unknown source port as NO_SESSION.
       Every drop counter must match the model.
   * - ``abort_syn_received``
     - ABORT in SYN-RECEIVED must send a RST at SND.NXT (ISS + 1) and
       close the session.
   * - ``abort_syn_received_reopen``
     - As ``abort_syn_received``, with timestamps and window scale agreed
       in SYN-RECEIVED, so the RST must carry the timestamp option only.
       The session is then opened again with new ISNs. The new connection
       must send exactly one SYN and no RST, reach ESTABLISHED and carry
       an order.
   * - ``abort_syn_received_shapes``
     - ABORT in SYN-RECEIVED with and without a VLAN tag, after a crossed
       SYN that offers timestamps, window scale, both or neither. Each
       must send one RST with flags RST only, SEQ = ISS + 1, no MSS or
       window scale, the timestamp option only when agreed, and a header
       of 54, 58, 66 or 70 bytes with both checksums good.
   * - ``abort_syn_received_cut``
     - The RST of an ABORT in SYN-RECEIVED is met by an order of another
       session started 0 to 39 cycles after the ABORT write, with and
       without a VLAN tag. A RST that the order cuts must be sent again,
       exactly once in all, and the order must match the model.
   * - ``deadline_edges``
     - Orders built on the cycle r in which the MAC accepts beat 5, for all
       32 pacing phases and with the MAC ready in every cycle. The last
       payload beat in r-2 gives SENT and in r-1 DEADLINE, a late field on
       beat 1 in r-1 or with the commit in r gives DEADLINE, a commit in r
       counts and
       one in r+1 does not, and a field after the deciding commit is
       ignored. Each case must also be the one the model predicts.
   * - ``rx_window_edges``
     - A receive window of 4,000 bytes whose right edge lies past 2^32, and
       an ISN that wraps SND.NXT. One byte on the last SEQ of the window is
       out of order (duplicate ACK), one on the edge and empty segments on
       the edge or at RCV.NXT - 1 are dropped as SEQ_WINDOW with one ACK,
       a RST on the last SEQ draws a challenge ACK, and RSTs on the edge or
       at RCV.NXT - 1 are dropped silently. Old data draws an ACK, and a
       segment of ten old and ten new bytes delivers the ten new ones.
       Data with ACK = SND.NXT + 1 is not delivered. The edges are checked
       again after RCV.NXT wraps.
   * - ``zero_window``
     - WINDOW 0, then the peer fills the old window. With the window at
       zero one byte at RCV.NXT, an empty segment at RCV.NXT + 1 and a FIN
       at RCV.NXT are each dropped as SEQ_WINDOW with one ACK, an empty
       segment at RCV.NXT is taken without an answer, and a RST at
       RCV.NXT + 1 is dropped silently. WINDOW 2,000 then sends a window
       update and data is taken.
   * - ``paws_edges``
     - TSval one below TS.Recent and 2^31 + 1 ahead of it fail PAWS with
       one ACK. An equal TSval passes. A newer TSval on an out-of-order
       segment leaves TS.Recent alone, so the next in-order segment with a
       smaller but newer TSval passes and sets it. A segment without the
       option and one 2^31 - 1 ahead pass. Every answer carries TSecr =
       TS.Recent. An exact RST with an old TSval closes its session.
   * - ``dupack_rules``
     - With nothing outstanding, ACKs on SND.UNA are not duplicates. With
       two orders held, ACKs on SND.UNA that change the window or carry
       data are not either. Of five true duplicates only the third starts
       a retransmission, and TX_KIND shows one fast retransmission and no
       RTO retransmission.
   * - ``msg_len_ready``
     - 62 pages held, then starts raised in the cycle in which a
       ``MSG_LEN01`` write answers. Rewriting the same lengths changes no
       ``order_ready`` bit and the start is SENT. Growing type 0 to four
       pages, and changing type 1 within one page, each clear the bit of
       the changed type in that cycle, leave the other bits alone and
       refuse the start. Type 1 is then SENT and the session holds 64
       pages.
   * - ``exception_records``
     - Four sessions closed by the peer's FIN, an exact RST, CLOSE through
       TIME-WAIT and ABORT. Each session's STATE_CHANGE records must list
       its transitions in order with data 0, the PEER_RST record must
       carry SEG.SEQ, seven refused commands must give CMD_REFUSED records
       with opcode, code and the staged ISN or receive window, and packets
       of 5 and 10 beats for an 8-beat message must give ORDER_LENGTH
       records carrying 5 and 10.
   * - ``chack_shared``
     - CHACK 5. Three in-window RSTs, three SYNs and three ACKs below
       SND.UNA - MAX.SND.WND in one block of 1,000 TSval ticks draw exactly
       five challenge ACKs, and every segment is counted by its reason.
   * - ``peer_options``
     - A peer window scale of 15 (taken as 14), a peer without window
       scaling or timestamps, a SYN-ACK without MSS (536 is assumed) and a
       session that does not ask for scaling. ``RB_PEER`` and
       ``RB_SND_WND`` must match the model after the handshake and after
       window updates of 3, 1 and 40,000.
   * - ``b2b_hostile``
     - Eight sessions, each taking two or three segments with no gap, so
       the second is decided before the first is written back: data then
       a RST at the RCV.NXT it leaves (closes), data then a RST at the
       RCV.NXT from before it (challenge), an exact RST then data (dropped
       as STATE), a SYN, a stale TSval or an ACK beyond SND.NXT then data
       (the data is taken), two segments then a RST at their end, and an
       in-window RST then data. States, drop counters and good bytes must
       match the model.
   * - ``option_parsing``
     - SYN-ACKs with MSS given twice and TS given twice (the last counts),
       a window scale of length 4 (skipped) and options after EOL
       (ignored). ``RB_PEER``, TS.Recent and the settled header layout must
       follow those rules. Data segments with two TS options are judged on
       the second, and a stale TS option after EOL does not fail PAWS.
   * - ``syn_sent_edges``
     - In SYN-SENT, SYN-ACKs with ACK = ISS and ACK = SND.NXT + 1 must each
       draw one <SEQ=SEG.ACK><CTL=RST> with a plain 54-byte header, a RST
       with a bad ACK, a RST without ACK and an ACK without SYN must be
       dropped silently, and the session must stay in SYN-SENT and then
       open normally when the peer answers the SYN sent again. On a second
       session in SYN-RECEIVED an ACK at ISS must draw the same kind of
       RST.
   * - ``syn_received_edges``
     - After a crossed SYN with timestamps, data outside the window, an ACK
       beyond SND.NXT, a stale TSval and the peer's SYN sent again must
       each draw exactly one SYN-ACK (SEQ = ISS, ACK = RCV.NXT) and leave
       the session in SYN-RECEIVED. The ACK of our SYN then establishes
       it, and it carries an order and data.
   * - ``axil_protocol``
     - The AXI4-Lite pins driven cycle by cycle. AW before W and W before
       AW are taken in one cycle, a write answers in the next cycle and a
       parameter write two or more cycles later, a local register reads
       in one cycle and a counter in two, and ``bvalid``, ``rvalid`` and
       their data hold while ``bready`` or ``rready`` is low. A second
       write waits for the first response and a second read for the first
       data. A read taken with a write of the same register returns the
       old value, and a read in the next cycle the new one. Byte strobes,
       a COMMAND write without byte 0, the stored fields of every global
       register, SLVERR next to the ends of every block, and ignored
       writes to read-only counters.
   * - ``axil_unaligned``
     - Reads and writes at byte offsets 1 to 3 of registers in every block
       must answer SLVERR and change no register.
   * - ``reset_state``
     - Reset while pages are held, timers are armed, an ACK is owed, a
       record waits for the host and an order frame is on the wire.
       Afterwards every global and readback register reads its reset
       value, every counter reads zero, every ``order_ready`` bit is low,
       and no frame, record, result or strategy beat comes out during
       three RTO intervals with the fast timers written again. A segment
       for the old 4-tuple is dropped as NO_SESSION, OPEN is refused with
       NO_KEY, and the session then opens and carries traffic.
   * - ``command_matrix``
     - Eight sessions held in CLOSED without and with a key, SYN-SENT,
       ESTABLISHED, CLOSE-WAIT, FIN-WAIT-2, LAST-ACK and TIME-WAIT. Every
       command that the state refuses, READBACK and four unknown opcodes
       are issued on each (67 refusals). Codes and ``CMD_STATUS`` follow
       the model, every session keeps its state, and the CMD_REFUSED
       records come in order with session, opcode, code and the staged ISN
       or receive window.
   * - ``send_window_edge``
     - A peer window of 1,000 bytes with SND.NXT and the send limit on
       either side of 2^32. A 1,000-byte type is ready and SENT when it
       ends exactly on the limit and a 1,001-byte type is REFUSED. With 4
       bytes left and with the limit moved behind SND.NXT by a shrinking
       window every bit is low and a start is REFUSED. No data frame may
       end past the highest right edge the peer offered.
   * - ``param_burst``
     - With the MAC ready in every cycle and 80 orders back to back on
       session 0, session 1 is configured twice and its MSS rewritten four
       times. The parameter registers read the last values, session 1
       opens with them, and every order is SENT.
   * - ``close_outstanding``
     - CLOSE written while an order frame is on the wire, with three
       segments unacknowledged and the second lost. The order is SENT,
       a later start is REFUSED, the FIN carries the SEQ after the last
       order, the RTO resends the lost segment and then the FIN, the peer
       holds exactly the committed bytes, and after TIME-WAIT every page
       is free.
   * - ``order_length_keep``
     - Payload packets with the right beat count and a last ``tkeep``
       shorter, longer or other than the message length gives (lengths
       61, 64, 1 and 8) end LENGTH with one ORDER_LENGTH record carrying
       the beat count, and the matching ``tkeep`` gives SENT.
   * - ``result_timing``
     - The cycle of each result strobe. REFUSED with commit, abort and a
       late field in the start cycle raises no LATE_STROBE record, and with
       them a cycle later one each. An abort answers in the next cycle, a
       short packet one cycle after its ``tlast`` and a long one one cycle
       after beat B-1. A 200-byte message aborted or ended LENGTH before
       its delayed launch puts no frame on the wire. SENT and DEADLINE
       answer two cycles after the MAC takes beat 5, at seven pacing
       phases.
   * - ``exc_stream_order``
     - Second commits (LATE_STROBE) and refused OPENs (CMD_REFUSED) on two
       sessions, one record per step. With the host taking records in 15 %
       of cycles all 90 arrive in the order raised and nothing is dropped.
       With the stream held off, of 160 records the earliest 138 or more
       are delivered in order after release, and the rest are the newest
       and counted in ``EXC_DROPPED``.
   * - ``counter_census``
     - One run that gives every drop reason (15 malformed frames and eight
       hostile segments), every order result, every frame kind, a refused
       command and a RETRY_LIMIT record, so every exception code but
       TEMPLATE is raised. Each ``DROP`` counter must equal the model's
       count, ``RESULT`` the model's predicted results, ``TX_KIND`` the
       frames sorted on the wire (exactly three DUPACK and two CHALLENGE,
       and PROBE as the pure ACKs one below SND.UNA), ``RX_FRAMES``,
       ``TX_FRAMES`` and ``RX_DELIVERED`` what crossed the ports and what
       the model delivered, and every kind must occur. A second read of
       each counter returns the same value, and the STATE_CHANGE records
       follow the model's states.
   * - ``exc_hold_mix``
     - The stream held off while CMD_REFUSED, LATE_STROBE (commit and late
       field), DEADLINE and ORDER_LENGTH records are raised one at a time,
       152 in all with a peer RST last. Exactly the first 138 must come
       out in order with their fields, ``EXC_DROPPED`` must read 14 twice,
       and an order, peer data and the RST must be handled while the
       queues are full. Records raised after the release come out and the
       count stays.
   * - ``exc_hold_tie``
     - 137 records held, then a refused command and a refused order whose
       commit raises LATE_STROBE, with the order started 0 to 23 cycles
       after the command write. Exactly one of the two must be kept and
       ``EXC_DROPPED`` must read 1 in every round, and the kept record may
       change only once across the sweep.
   * - ``hostile_flood``
     - All 32 sessions established, CHACK 12. Within one block of 1,000
       TSval ticks, 24 rounds of one frame per session at 10 Gb/s spacing,
       half of them blind RSTs, SYNs and data with in-window and
       out-of-window numbers, ACKs beyond SND.NXT or below SND.UNA -
       MAX.SND.WND, and stale TSvals, while 80 orders run and two sessions
       are closed by exact RSTs. Exactly 12 challenge ACKs must go out
       for the 143 challenged segments of all sessions, and 8 for 8 RSTs
       on 8 sessions in the next block. Every order must be SENT, every
       byte the peers sent must be good, every state and drop counter must
       match the model, ``RX_FRAMES_LO`` polled throughout never goes
       back, and the receive latency and start-to-wire targets must hold.
   * - ``abort_build_rst``
     - ABORT in SYN-RECEIVED 0 to 47 cycles after a crossed SYN entered,
       then BUILD at once, in half of the rounds after new peer addresses
       and ports were written. Exactly one RST at the old SND.NXT must
       reach the old peer within 10,000 cycles of BUILD, nothing may reach
       the new peer, and the next OPEN must use BUILD's slot and carry an
       order. At least one ABORT must land before the SYN-ACK.
   * - ``abort_open_rst``
     - A RST owed by the old connection when OPEN of the session is
       written at once, with the next ISN staged before the ABORT. It is
       held back by a SYN-ACK rebuild still running at an ABORT 0 to 47
       cycles after a crossed SYN, and in four more rounds by a MAC that
       holds ``tready`` low behind a window update of another session. Exactly one RST at
       the old SND.NXT, with the old connection's IP ID and header, must
       leave before the new SYN, and the new connection must carry an
       order.
   * - ``insert_keys``
     - INSERT of a key that a valid entry holds: the session's own key on
       an established and on a closed session, another session's key on a
       session with its own entry, and a held key on a session without one.
       Each is refused with DUPLICATE and one CMD_REFUSED record (opcode,
       code, data 0, in order), and peer data still reaches the session
       that owns the key. A fresh key is then taken and its session opens.
   * - ``session_reuse``
     - A session closed through TIME-WAIT keeps its entry, so a segment of
       its 4-tuple drops as STATE, and after DELETE as NO_SESSION, with no
       answer. The session then opens on a new 4-tuple, the old one still
       drops, and another session takes the freed key over and carries an
       order and peer data. Drop counters follow the model.
   * - ``readback_traffic``
     - 60 READBACKs of sessions with orders and peer data in flight on four
       sessions. Each snapshot must be ESTABLISHED with SND.UNA <= SND.NXT
       <= SND.UNA + SND.WND, SND.NXT an order boundary that includes every
       commit the model saw two cycles before the command write, SND.UNA
       and RCV.NXT values the model held by the command's end, and no field
       going back. At least a quarter of the snapshots must meet a field
       that moved during the command.
   * - ``close_abort_start``
     - CLOSE written from 4 cycles before to 10 cycles after an order start
       on the same session, and ABORT from 14 before to 16 after. The order
       ends REFUSED, SENT or (ABORT only) STATE, a good order frame leaves
       exactly when it is SENT, and the FIN or the one RST carries the
       SND.NXT that the result leaves. Every page returns, the session
       reopens each round, and both REFUSED and SENT must occur for each
       command.
   * - ``abort_peer_rst``
     - ABORT written from 12 cycles before to 12 cycles after an exact peer
       RST enters. Either the ABORT succeeds, one RST at SND.NXT leaves and
       the peer's RST drops as STATE, or it is refused with STATE, nothing
       is sent and one PEER_RST record is raised. Both must occur, and the
       drop counters, records and readback must agree with the branch
       taken.
   * - ``owed_rst_syn_sent``
     - An unacceptable ACK in SYN-SENT (at or below ISS, or beyond SND.NXT)
       owes a RST at SEG.ACK, which is held back by a MAC that holds
       ``tready`` low, behind a window update of another session in 32
       rounds and on the RST's own frame in 4. The session then closes by
       CLOSE or ABORT and opens again on a new 4-tuple and ISN, written
       either while the old connection is in SYN-SENT or after the close,
       with the MAC released 0 to 500 cycles after the close. Exactly one
       RST with the old addresses, ports and SEQ, IP ID 1 and no options
       must leave before the new SYN, and the new connection must carry an
       order.
   * - ``abort_synrcvd_prm_write``
     - ABORT in SYN-RECEIVED after a crossed SYN with timestamps, then new
       peer addresses and ports written 0 to 40 cycles after
       ``CMD_STATUS`` shows the ABORT done. In 41 rounds the MAC holds a
       SYN retransmission granted before the crossed SYN until 100 cycles
       after the ABORT, so the SYN-ACK rebuild has not started at the close,
       and in 41 the link is idle. The RST must carry the old addresses,
       ports and SEQ = ISS + 1, in the held rounds with a 54 or 58-byte
       header and no options, and in the free rounds with a 66 or 70-byte
       header and TSecr zero. In the held rounds the first write must be
       answered before the MAC is released. Nothing may reach the new
       4-tuple before the next OPEN, and the next connection must use the
       new parameters and carry an order.
   * - ``owed_rst_delete``
     - DELETE of a session whose RST is owed, with the MAC holding
       ``tready`` low behind a window update of another session or on the
       RST's own frame, after an ABORT in ESTABLISHED (an order sent) or in
       SYN-RECEIVED, in 16 rounds over four session pairs. While the RST
       cannot leave, ``CMD_STATUS`` must not show the DELETE done, a
       segment on the old 4-tuple must still find the entry and drop as
       STATE, and an INSERT of the same 4-tuple on the other session must
       be refused BUSY. The MAC is released 300 or 600 cycles after the
       DELETE write. Exactly one RST with the old addresses, ports and
       SND.NXT, without MSS or window scale, must then leave, the first
       ``CMD_STATUS`` read showing the DELETE done must be taken after the
       RST's last beat, and the other session takes the 4-tuple, sends its
       SYN after that beat and carries an order.
   * - ``owed_rst_write_stall``
     - A SYN retransmission held at the MAC, a crossed SYN and an ABORT,
       so the RST is owed while its SYN-ACK rebuild waits for the stall.
       Starting 0 to 60 cycles after ``CMD_STATUS`` shows the ABORT done,
       the new peer address, ports, peer MAC and ISN of the session are
       written (``PEER_IP`` or ``ISN`` first), then ``SESSION``, a
       parameter register of another session, ``DELACK`` and a READBACK
       command. Every write must be answered within 200 cycles of its
       issue and all of them before the MAC is released 2,500 cycles after
       the ABORT. Then exactly one RST with the old addresses, ports and
       SEQ = ISS + 1, without MSS or window scale, must leave, no frame may
       use the new 4-tuple before its OPEN, and the next connection uses
       the new parameters and carries an order.
   * - ``owed_rst_write_bound``
     - The writes of ``owed_rst_write_stall`` without a stall, after an
       ABORT 0 to 200 cycles after a crossed SYN moved the session to
       SYN-RECEIVED and as long after the peer's SYN-ACK moved it to
       ESTABLISHED, so the SYN-ACK rebuild or the control-slot build is
       still to run in the early rounds. The same bound and the same RST
       must hold, no frame may use the old 4-tuple after its RST, and at
       least one ABORT must land before the SYN-ACK and one before
       ``order_ready`` rises.
   * - ``owed_rst_write_paced``
     - 48 trials of an ABORT 0 to 60 cycles after a crossed SYN moved the
       session to SYN-RECEIVED or the peer's SYN-ACK moved it to
       ESTABLISHED, with the MAC at the 10GBASE-R rate. Six other sessions
       carry back-to-back orders (30% of them aborted), peer data in
       short segments with a quarter of them duplicated, and the ACKs for
       it. The first copy of 4% of the order frames is lost on the way to
       the peer, so fast and RTO retransmissions go out too. Up to 40
       parameter writes of another session are made until the move and up
       to 20 after the ABORT. Then ``SESSION`` and the new addresses,
       ports, peer MAC and ISN of the session are written, and each must
       be answered within 300 cycles of its handshake. The RST, the new
       4-tuple and the next connection are checked as in
       ``owed_rst_write_stall``, and every session must end as the model
       has it. The MAC model must never offer more than 15 beats in 32
       cycles, it must take beats at no less than half that rate around
       the writes and during the waits, and at least one write must wait
       more than 8 cycles. Seeds 1 and 2 pass.
   * - ``owed_rst_write_busy``
     - The trials of ``owed_rst_write_paced`` with the MAC ready in every
       cycle and a bound of 1,300 cycles. The MAC must take a beat in at
       least half of the cycles around the writes and during the waits.
       Seeds 1 and 2 pass.
   * - ``fair_hold_many``
     - A continuous stream of 439 orders of 8 to 88 bytes on session 0
       while each of the 32 sessions owes a duplicate ACK, session 1 a
       fast retransmission and session 2 an RTO retransmission, at two
       MAC pacing phases. The wait restarts at the grant of a control
       frame or RTO retransmission sent whole, taken as the cycle after
       the order tlast it follows. Every whole lower-class frame must
       come right behind an order, or behind a frame cut there, and the
       next start must come two cycles after that order's tlast. Only a
       fast retransmission asked for after the tlast, or a retransmission
       that cut the frame granted there, may hold the start until its
       grant. The fast retransmission must take the first hold after its
       request and the RTO retransmission the first hold after its
       expiry, ahead of the ACKs. Counting from the restart, no other
       hold may come within 257 cycles and none may be skipped at an
       order tlast 260 or more cycles on, with three cycles of tolerance
       either way. The fast retransmission is held to neither. A cut
       frame restarts nothing and must have an order, or a retransmission
       of a higher class and another session, right behind it. It must
       not be the fast retransmission or a frame granted 260 or more
       cycles after the restart, because those end a hold. Each session
       sends exactly one ACK, and the last one must leave within 10,365
       cycles of its segment. That bound is the request latency (24
       cycles), one hold interval of 312 cycles for each of the 32 ACKs
       and the RTO retransmission, 43 cycles for the fast retransmission
       and 2 from grant to beat 0. A hold interval is the limit plus one,
       the tolerance, two cycles to the next start, five from a start to
       beat 0 behind a cut, the longest order frame (154 bytes, 44
       cycles) and the grant.
   * - ``rto_limit_partial_ack``
     - RETRY of 1 with two segments outstanding and the peer dropping
       data. An ACK of both segments, or of the first alone, enters at one
       of 80 cycles around the calibration round's RST, each round from
       reset. A full ACK must either win (no RST, no RETRY_LIMIT, the
       session ESTABLISHED) or come after the abort (RETRY_LIMIT with the
       old SND.UNA). A partial ACK must restart the RTO (abort one RTO
       later with the new SND.UNA), be taken between the flag and the
       abort (abort now with the new SND.UNA) or come after it, in that
       order along the sweep, with each of the three occurring, and a
       partial ACK taken before the abort must find the full ACK of the
       same cycle winning. Every abort sends
       one RST at SND.NXT with flags RST only, at most one RST answers the
       late ACK, ``TX_KIND`` counts the RSTs seen and no RTO
       retransmission, and the readback matches the model.
   * - ``window_probe_late``
     - The peer closes its window, and its window update enters at one of
       70 cycles around the calibration round's first window probe, each
       round from reset. Every probe must be a pure ACK at SND.UNA - 1 with
       ACK = RCV.NXT, the only probe allowed is the calibration round's
       (never earlier, at most 64 cycles later), no probe may follow it,
       ``TX_KIND[PROBE]`` must count the probes seen, and an order must be
       SENT after the update. Along the sweep the outcomes must go from no
       probe, to the probe after the update entered, to the probe before
       it, and the first and last must both occur. Then, with a 100-byte
       window and type 2 kept longer than it, random ``MSG_LEN01`` and
       ``MSG_LEN23`` writes every 20 to 320 cycles over eight RTOs must
       leave no gap between probes longer than two RTOs and a timer scan,
       and after the window opens the same writes over six RTOs must start
       no probe.
   * - ``sack_peer_check``
     - The peer alone, against an engine side played by the test, so the
       RTL takes no part. With timestamps: ACKs with no block and with 1,
       2 and 3 blocks, four runs of which three are reported, two runs
       joined by a filled gap, D-SACK inside a run and below the ACK, a
       segment beyond the window (not kept), a renege and the queue
       draining. Without timestamps: 4 blocks out of five runs, a run
       across 2^32 and its D-SACK, and raw blocks across 2^32, beyond
       SND.NXT, below SND.UNA and four at once. A simultaneous open puts
       SACK-permitted in the peer's own SYN. The blocks of each ACK must
       be the ones worked out from RFC 2018 and RFC 2883, and tshark
       (checksums validated, absolute sequence numbers) must read back
       every block, D-SACK and SACK-permitted option that the peer meant
       to send, with no warning other than D-SACK and the gap left by the
       segment beyond the window.
   * - ``sack_peer_refused``
     - The peer offers SACK and the engine's SYN does not, so the peer's
       SYN-ACK must carry no SACK-permitted and none of its segments a
       SACK option. The four single losses and the partial ACK of
       ``loss_recovery`` then run with the same checks.
   * - ``sack_peer_hostile``
     - Session 0 has a peer that sends SACK-permitted in its SYN-ACK
       although the engine's SYN did not offer it, and session 1 a plain
       peer. Each runs the same losses in turn: two single losses and two
       holes with the peer's own SACK blocks on its duplicate and partial
       ACKs, then hand-made duplicate ACKs with blocks across 2^32, beyond
       SND.NXT and below SND.UNA, then SACK lengths of 11 and 2 (skipped),
       1 and past the data offset (TCP_OPTION, not sent on session 1) and
       three blocks. The fast retransmission must follow the third
       counted duplicate ACK and none before, the model must judge each
       ACK as listed, and the engine frames and retransmissions of the two
       sessions, relative to their ISNs, must be identical. The two ACKs
       that tshark calls malformed go to the mutated capture.
   * - ``probe_reset_copies``
     - A reset lands while session 0 has an order frame on the wire and
       peer data for session 1 enters. Session 1 ran on its own peer MAC,
       TTL, DSCP, MSS, window scale and receive window. Every parameter
       shadow must then read 0. Only the 4-tuple is written again, under
       another ``SESSION``, and the session is inserted and opened. The
       SYN must carry SEQ 0 (the cleared ``ISN`` shadow) and the copies
       kept in the units, and every later frame must follow the model on
       those copies. No ``order_ready`` bit may rise before the message
       lengths are written, a start then is REFUSED, types 2 and 3 must
       rise and types 0 and 1 stay low while only ``MSG_LEN23`` is
       written, and the new lengths then take effect.
   * - ``probe_reset_lengths``
     - The reset of ``probe_reset_copies``, after which every parameter
       but the message lengths and ``ISN`` is written again with new
       values. The same checks hold with the new values.
   * - ``probe_param_strobes``
     - A session is written whole, another session then writes one of its
       parameter registers, and the first session writes part of it:
       ``IP_PARAMS`` with ``wstrb`` 0001, the peer port half of ``PORTS``
       (0011) and the upper half of ``PEER_MAC_LO`` (1100). Each partial
       write must be answered SLVERR, the shadow must still read the
       other session's value, and the session's SYN must carry what was
       written whole (TTL 64 and DSCP 57, the old ports, the old MAC).
       Because INSERT takes the last key written for any session, the
       ``PORTS`` case stages the key again under an unused ``SESSION``.
       The session then runs an order and peer data.
   * - ``probe_reset_answered_write``
     - Session 0 is ESTABLISHED and session 1 CLOSED with every parameter
       written (TTL 17, DSCP 5). With the MAC taking a beat every cycle,
       an order of session 0 starts in cycle t, and a write of session
       1's ``IP_PARAMS`` (TTL 99, DSCP 33) is taken in t + k for k from 0
       to 5. ``rst`` rises for two cycles in the cycle after ``bvalid``,
       whenever that comes. Only the 4-tuple and ``ISN`` are written
       again before INSERT and OPEN, and the SYN must carry TTL 99 and
       DSCP 33. The same runs for ``TCP_PARAMS`` (MSS 1000, window scale
       5) against the SYN's options. A SYN that passes is answered and
       the connection runs an order.
   * - ``probe_owed_rst_busy``
     - Session 1 is ABORTed with the MAC holding ``tready`` low, and
       DELETE waits for its RST. INSERT, OPEN, CLOSE, ABORT, READBACK,
       WINDOW, BUILD, DELETE and the unknown opcode 0 written on three
       sessions meanwhile must each show busy, done, their opcode and
       BUSY, raise no record and change nothing (no FIN or RST of the
       ESTABLISHED session 0, the readback registers unchanged, session 2
       still without an entry).
       Then a WINDOW of a CLOSED session follows a READBACK at gaps of 4
       to 30 cycles between the ``COMMAND`` writes, with a ``SESSION``
       write between them. It must be BUSY at the short gaps and run
       (STATE and one record) from one gap on, and the READBACK must still
       report its own session.
   * - ``probe_reset_host``
     - A reset while DELETE waits for a held RST and the host holds a
       write response and a read response off. No response may be valid
       from the second reset cycle on, the owed RST must not leave, and the
       first cycle after the reset must take a ``COMMAND`` write and a
       read together and an order start, which ends REFUSED one cycle
       later. A second reset under an order frame is followed by a
       parameter write and a start in the first cycle. The old 4-tuple
       then inserts on another session.
   * - ``probe_reset_held_write``
     - A reset while a ``PEER_IP`` write of a session that owes a RST
       waits for a build of the session's slot (ABORT in SYN-RECEIVED just
       after the move). No response may follow, the RST must not leave,
       and the first cycle after the reset must take a ``RCV_WND`` write
       and a ``PEER_IP`` read together, the read returning 0.
   * - ``probe_held_write_axi``
     - ABORT 0 to 60 cycles after a crossed SYN or the peer's SYN-ACK
       moved session 3 on, so a build of its slot may run while its RST is
       owed. New ``PEER_IP``, ``PORTS``, ``PEER_MAC_LO`` and
       ``IP_PARAMS`` are written with address and data apart and
       ``bready`` held low, with reads beside them and ``rready`` held
       low. A read of ``PEER_IP`` taken with its write must return the old
       value and one taken while that write waits the new value, and at
       least one of each must occur. A read taken while a write waits must
       answer in the next cycle (two for a counter), every write must
       answer within 300 cycles of being taken, and the RST must carry the
       old addresses, ports, MAC and TTL. At least one write must wait more than 8
       cycles, and in at least one round the RST must be presented after
       the ``PEER_IP`` write was taken.
   * - ``probe_abort_synack``
     - ABORT of a session in SYN-SENT written from 16 cycles before to 12
       after the peer's SYN-ACK ends. Either the ABORT comes first (nothing
       sent, the SYN-ACK dropped as STATE) or the SYN-ACK does (one RST at
       ISS + 1). Both must occur, and the outcome must change once as the
       ABORT comes later. An ABORT taken before the SYN-ACK's last beat
       must come first and one taken after it second, and one taken in
       the cycle of that beat must come first exactly when the cycle is
       odd, as the rule for a command and a segment in
       ``doc/interface.rst`` gives with nothing held back. Seed 1 takes
       that ABORT in an even cycle and seed 3 in an odd one.
   * - ``probe_command_order``
     - WINDOW and CLOSE written cycle by cycle around the last beat of a
       segment of the same session, once with that beat in an even cycle
       and once in an odd one. WINDOW, from 8 cycles before to 4 after,
       shrinks the window of session 1 from 2^18 to 2^17 bytes against an
       in-order segment of 64 bytes. Taken first it leaves the right edge
       alone, so every ACK of the segment advertises 64 bytes less than the
       old window, and taken second every such ACK advertises the old
       window. CLOSE, from 11 cycles before to 3 after, meets the peer's
       FIN on session 2. Taken first the session goes through FIN-WAIT-1,
       CLOSING and TIME-WAIT, and taken second through CLOSE-WAIT and
       LAST-ACK with a FIN that acknowledges the peer's. The FIN must
       carry SND.NXT, and the peer's FIN must be acknowledged. In every
       round the order must be the one the rule for a command and a segment
       in ``doc/interface.rst`` gives with nothing held back, computed from
       the measured C and L, and every offset must be reached in both
       parities. The reference model takes the two in that same order, so
       the harness's own frame and readback checks agree with it. The
       session reopens after each CLOSE round.
   * - ``probe_lookup_command``
     - INSERT, then DELETE, of the CLOSED session 2 written from 14 cycles
       before to 14 after the last beat of a segment on its 4-tuple, with
       a data segment of session 0 right behind it. Exactly one of the
       STATE and NO_SESSION counters must move, the outcome must change
       once as the command comes later, and every byte of session 0 must
       be delivered good.
   * - ``probe_open_isn_write``
     - A new ``ISN`` written 2 to 14 cycles after the ``COMMAND`` write of
       an OPEN. The SYN must carry the ISN from before, and the next OPEN
       the one written.
   * - ``probe_deadline_abort_rx``
     - Late fields in and after the cycle of an abort in r or in the
       deadline cycle, on an idle link and four MAC phases. Then six
       strobe patterns (abort in the deadline cycle, commit and abort in r,
       abort in r with a commit after it, commit in r with an abort after
       it) placed against r by the MAC's own beat 5, each while a segment
       of the same session enters: 100 bytes of data, an exact RST or an
       ACK that closes the window. An exact RST and a closing window of
       session 1 in the same place must leave the order SENT. The order start is swept over 13
       delays, so the segment's change is published before r, after r or
       before the start. The result must follow the deadline table
       computed by the test from the strobe cycles and L + 8 or L + 9
       (REFUSED when the start comes two cycles after the change), and
       the sweep must give both outcomes where the change matters. SND.NXT
       must not move without a commit, every RESULT counter must match,
       and every PEER_RST record must carry the RST's SEQ with one
       STATE_CHANGE record to CLOSED.
   * - ``probe_rst_rtx``
     - A RST at RCV.NXT + 1, + 2, + 1,000 and on the last SEQ of a
       20,000-byte window, and on the right edge and at RCV.NXT - 1, each
       queued when the MAC takes beat 5 of a fast or an RTO retransmission
       of an 88-byte segment. The in-window ones must each draw one
       challenge ACK (SEQ = SND.NXT, ACK = RCV.NXT) and count as
       RST_CHALLENGE, the others count as RST_INVALID without an answer.
       Each retransmission must leave once and whole, no frame may be cut,
       and ``TX_KIND`` must count the fast and RTO retransmissions the wire
       shows.
   * - ``probe_wrap_rtx``
     - Two sessions whose fourth order runs from 2^32 - 32 to 32, with the
       peers' ISNs 256 bytes below 2^32 and their data entering during the
       recoveries. Session 0 loses orders 3 and 5 (fast retransmission,
       then the partial ACK's), session 1 loses orders 3 and 4 with nothing
       behind (RTO retransmission, then the partial ACK's within 64
       cycles). Both sessions must end with SND.UNA and RCV.NXT past 2^32
       and nothing outstanding, and an ACK on SND.UNA - MAX.SND.WND, which
       then lies below 2^32, is taken while one below it is challenged.
   * - ``probe_window_rtx``
     - An unscaled session whose window shrinks in flight to 63, 64 and 65
       bytes for a 64-byte order: WINDOW only for 63 and only when the
       change is published by r. Then 28 rounds: a lost 8-byte order and three more, then three duplicate
       ACKs and an ACK with window 0 back to back, and in odd rounds a
       window update right behind it, while a 64-byte order committed in
       r - 2 starts 18 to 44 cycles later. Its result must be WINDOW when
       the closing ACK is published by r and the reopening one is not, and
       SENT otherwise (REFUSED for a start after the change), and both
       outcomes must occur. The queued fast retransmission must leave
       within 2,000 cycles of the order's result, and SND.WND must match.
   * - ``probe_b2b_mix``
     - Back to back with other sessions' segments between them: three
       in-order segments, a fresh TSval then an older one that is still
       newer than TS.Recent before it (PAWS only with TS.Recent forwarded),
       data then a stale RST, an in-window RST and the exact RST, a SYN,
       data and a second SYN, five duplicate ACKs (one fast
       retransmission), and two ACKs that move SND.UNA, a window update and
       an old ACK. Drops by reason, states, SND.WND and pages must match.
   * - ``probe_rx_rules``
     - TS.Recent walked across 2^32 in steps below 2^31, then TSvals 20
       below, equal and exactly 2^31 ahead (PAWS). The window update rule
       with an older SEQ and with an ACK below SND.UNA. A zero window at
       RCV.NXT - 1 (empty, RST, old byte), a SYN at RCV.NXT, and the exact
       RST. Window scale 14 with the send limit 2^30 past 2^32, a scale
       option outside the SYN, the old-ACK bound (with and without text) and
       an ACK 2^30 beyond SND.NXT. Data and FIN past the right edge of a 300-byte window, and a
       segment over both edges. Duplicate ACKs among segments that are not
       duplicates, and the count starting again once SND.UNA moves. SYN
       with FIN or text, RST with FIN, text without ACK, URG, and an exact
       RST with SYN.
   * - ``probe_close_states``
     - One session each in CLOSE-WAIT, FIN-WAIT-1, FIN-WAIT-2, CLOSING,
       LAST-ACK and TIME-WAIT: a SYN and a RST in the window draw one
       challenge ACK, a RST at RCV.NXT - 1 nothing, an ACK beyond SND.NXT
       one ACK, text after the peer's FIN nothing, the peer's FIN again in
       TIME-WAIT one ACK and no drop (PAWS still first), and the exact RST
       closes with its PEER_RST and STATE_CHANGE records.
   * - ``probe_expiry_burst``
     - 32 sessions with a keepalive of 40 TSval ticks of 512 cycles. Thirty
       keepalive probes fall due together while session 0 takes groups of
       data, an in-window RST, a SYN and a stale TSval back to back. The
       probes must fall inside the burst, and every byte, drop, state and
       counter must match the model.
   * - ``probe_rst_queued_rtx``
     - 48 rounds: a lost 8-byte order and three more, then three duplicate
       ACKs and a RST or an ACK of everything back to back while an
       88-byte order committed in r - 2 starts 0 to 30 cycles later, so
       the fast retransmission waits behind it. An exact RST must drop the
       waiting request (no retransmission with its first beat after the
       close is published plus one cycle), and the reopened connection
       must carry an order cleanly. A RST 100 bytes into the window must
       count as RST_CHALLENGE and the fast retransmission must follow the
       order. After the ACK of everything (nothing lost in those rounds)
       the segment may leave at most once.

Checks that run in every test: the transmit underrun check, checksums
and header fields of every good frame (addresses, VLAN tag, TTL, DSCP, DF,
IP ID one more per good frame after OPEN, header length and option layout,
the SYN option order, frame length equal to the IPv4 total length so short
frames go out unpadded, window, ACK never past RCV.NXT and never going
back, TSval never going back), the window of every frame against the
model's right edge at the frame's ACK (an ACK that was never the model's
RCV.NXT fails), the SYN-ACK of a simultaneous open, every data frame being
either the current order or a retransmission of the first unacknowledged
segment whose every byte equals the model's committed stream at its SEQ
(across the wrap of 2^32), every RST being one the model expects and
carrying the addresses and ports of the connection that owes it, ports
quiet from the second reset cycle, REFUSED one cycle after its start, the opcode shown in
``CMD_STATUS``, and at the end the session readback, all four
``order_ready`` bits of every session, the order results,
the exception counts by code and the record fields. Every LATE_STROBE
record must match one the model expects, by session, aux and data: the
order's SEQ for an ignored commit or abort, and the beat index in [14:8]
with the byte mask in [7:0] for an ignored late field. A refused order has
no frame, so its strobes are checked against the SEQ its result carried.
DEADLINE records carry the order's SEQ.

Register unit testbench
~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/regs`` runs ``mtoe_regs`` and ``mtoe_stats`` together behind an
AXI4-Lite master with random handshake timing, with a parameter bus
consumer that stalls at random and a model of the connection manager. It
checks the reset value and field mask of every register, random reads and
writes against a register model, a burst of parameter writes against a
consumer that stalls most cycles, SLVERR on unmapped addresses and on
every partial strobe pattern of every parameter register (the shadow and
the parameter bus unchanged, the response in the cycle after the write,
and a whole write answered two cycles after it is taken), the command
handshake with BUSY and
READBACK, and resets in mid-traffic and during the first sweep. Count
events are random and the testbench keeps its own count of each, so every
counter read, also one taken while the counters count, is compared with
that count under the rules of the register map.

No test can wait for 2^32 events, so the testbench presets counters
through its handle on the regfile model, at the words given in the
counter section of the architecture document, after the counters have
been quiet for a sweep. It presets its own counts to the same values and
then checks the following:

* Every 32-bit counter preset to 0xFFFFFFFE reads 0xFFFFFFFF after one
  event and after further events, both before and after the sweep has
  folded them. Two events of one reason in one cycle stop at the top as
  well.
* ``RX_FRAMES`` and ``TX_FRAMES``, preset just below a carry into the
  high half and just below 2^64, read exactly the preset plus the events
  sent, both halves, after each event.
* The high half latched by a ``_LO`` read is what the next ``_HI`` reads
  return, although the counter carries in between and the sweep folds the
  carry. A read of the other frame counter leaves the hold alone, and the
  next ``_LO`` read latches afresh.
* The same holds under random traffic and random reads, with every 32-bit
  counter a few events below the top and both frame counters a few events
  below a carry, and a reset clears every preset counter.

The checks were run against six faults, each planted alone in a copy of
``mtoe_stats``, and each fault made the testbench fail. The checks that
failed are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Planted fault
     - Failing checks
   * - No saturation (a 32-bit sum wraps)
     - Saturation, directed and random
   * - Saturation at 0xFFFFFFFE
     - Saturation, directed and random
   * - Carry into the high half dropped
     - Carry, hold and random traffic
   * - High half taken at the ``_HI`` read
     - Hold and random traffic
   * - Hold loaded at every fold of the word
     - Hold, at the read after the fold
   * - Hold loaded only while it is zero
     - Carry, hold and random traffic

Random stress
-------------

``stress_mix`` runs eight sessions at once for as many rounds as
``--frames`` gives. The sessions differ in timestamps and window scaling
(on either side), the VLAN tag follows the seed, and both ISNs sit a few
kilobytes below 2^32, so both directions wrap early and retransmissions
cross the wrap. Message lengths are random, and one type is 350 to 600
bytes so its launch is delayed. Each round is one of the following.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Round
     - What happens
   * - Busy (70 %)
     - One to six orders on random sessions with random strobes: commit
       or abort at any offset up to past beat 5, no strobe, a second
       commit or abort, a packet one beat short or long, a payload
       stall, and up to three late fields at t to t+10 or after the
       deciding strobe. The peer sends data in random segments, and up
       to two hostile segments go in (RST in window but not exact, SYN,
       stale TSval, SEQ above or below the window, ACK past SND.NXT, ACK
       older than the largest window). About 3 % of frames are lost in
       each direction, 2 to 2.5 % are held back (by up to 400 cycles
       toward the peer and 600 toward the engine) and 1.5 to 2 % are
       duplicated. Frames enter back to back, 2 or 14 cycles apart.
   * - Window (10 %)
     - The peer closes its window (to zero or below the message length)
       just before a short order starts, or at the start of a long one
       whose launch waits for its payload. The model then predicts WINDOW
       and the test requires it for the long message. More orders are
       started while the window is closed, and then it opens again.
   * - Deadline (6 %)
     - Commit or abort forced in the cycle the MAC accepts beat 5, or in
       the deadline cycle after it.
   * - Silent peer (4 %)
     - The peer holds its ACKs for 2,000 to 8,000 cycles, so the RTO fires
       and backs off.
   * - Recovery (6 %)
     - One or two data frames of a session are lost inside a run of five
       to ten orders, so the duplicate ACKs start a fast retransmission.
   * - Reset (4 %)
     - An exact RST from the peer or a host ABORT, then the slot reopens
       with a new ISN below 2^32.

Every tenth round the faults are switched off, held frames are released,
the peer resends what the engine has not acknowledged, and the test waits
until every byte in both directions is acknowledged. It then compares
each session's readback, pages, free pages, ``order_ready`` and good bytes
with the model, reads all drop counters, and checks that each peer holds
exactly the bytes of the orders the model called SENT on that connection.
Throughout the run every data frame must end at or below the highest
right edge (ACK plus scaled window) that the peer has offered, which is
how we check SND.NXT against SND.UNA plus the window. At the end every
session is closed, TIME-WAIT is waited out and ``FREE_PAGES`` must read
1,024. The capture goes through ``pcap_check.py`` like every other test.

A retransmission may start before an ACK that covers it arrives, and
the specification lets it finish. The test therefore keeps the last 32
segments each ACK reclaimed in the model, and a data frame that matches
one of them byte for byte is accepted.

The stress does not cover an exact RST or ABORT while an order is in
flight (``dr7_close_commit`` does), a peer FIN before the final close,
the page cap and an empty pool (``page_limits``), or a receive window
smaller than the peer's data. The suite runs seed 1 for 300 rounds.
Longer runs use ``run_tests.py --only stress_mix --seed N --frames
5000 --timeout 0``. Seeds 11, 13, 14, 15 and 16 were run for 3,000 rounds each
(about 3.5 million cycles and 30,000 good order frames per seed) with no
divergence, by calling ``mtoe_tb`` directly, so without the tshark
step.

Formal proofs
-------------

Six properties are proved with SymbiYosys at small sizes, where the
solver can see every interleaving that simulation reaches only by chance.
Each proof is a wrapper in ``dv/formal`` that instantiates one unit, drives
its inputs freely (with the few environment rules listed below) and states
the property as one-expression immediate assertions, with small auxiliary
state where the property needs history. The arbiter's property is split
into two proofs that share the wrapper ``tx_arb.sv``, and the define
``ARB_CUT`` or ``ARB_HOLD`` in the ``.sby`` file selects the assertions and
the environment rule of each. The delivery proofs share
``rx_deliver_order.sv`` in the same way, and ``DELIVER_STATUS_ONLY``
leaves out its byte assertions, which cost the most per step. Each ``.sby`` file has two tasks:
``prove`` and ``cover``. The cover task must reach every cover statement of
the wrapper, which shows that the assertions are not met vacuously. The
units run with 2 sessions (``SESSION_W`` 1), and the buffer with 8 pages
(``PAGE_W`` 6, because the page counters of the list are as wide as the
64-page cap).

.. list-table::
   :header-rows: 1
   :widths: 17 43 22 18

   * - Proof
     - Property
     - Environment
     - Engine and depth
   * - ``tx_arb_cut``
     - ``mtoe_tx_arb`` never offers an order and never offers a frame
       beside ``ord_req``. A fast retransmission offered under the start
       hold (from an order's frame end while ``arb_hold`` stays high) has
       ``fs_cuttable`` low.
     - Frames other than orders end in grant order with their own session
       and kind, at most two are open, and only a frame granted cuttable
       ends cut. Orders are never cut.
     - abc pdr, unbounded
   * - ``tx_arb_hold``
     - Once a request has waited ``MTOE_STARVE_LIMIT`` + 1 cycles since the
       last counted grant (a control frame or RTO retransmission),
       ``arb_hold`` is high and no offer is cuttable. Whenever every
       counted frame has ended, the unit's wait lies between two counts
       from the grant of the last one sent whole, one restarted whenever
       nothing waits and one never restarted, so a cut or withdrawal gives
       back exactly the wait it took, and a fast retransmission restarts
       nothing. Once the first count passes the limit, the hold is up and
       no offer is cuttable. A frame is offered with ``fs_cuttable`` low
       only while ``arb_hold`` is high and no counted frame has been
       granted for more than the limit (not counting frames that ended cut
       or withdrawn), or when it is a fast retransmission under the start
       hold. Helper assertions tie the wrapper's counts to the unit's wait
       and to the count it keeps for each open frame, which makes the
       property inductive.
     - Counted frames end in grant order, one end per grant, with at most
       two open. A free input chooses at each counted grant whether the
       frame will end cut (withdrawn included), and its end must agree.
     - smtbmc yices, k-induction, unbounded (induction depth 12)
   * - ``tx_spec_result``
     - ``mtoe_tx_spec`` gives a result only for an accepted start and
       takes no start while a result is owed. An order whose first
       strobe is an abort (or an abort and a commit in one cycle) gets no
       ``cmt_valid``, every ``cmt_valid`` comes with ``ord_csum_go``, and an
       order commits at most once. Because SND.NXT, the IP ID and the
       buffer pages change only on ``cmt_valid``, an abort changes none of
       them.
     - The frame engine asks for the checksum once per launched frame and
       ends the frame after it.
     - abc pdr, unbounded
   * - ``tx_spec_response``
     - Every start that ``mtoe_tx_spec`` accepts has its result within
       135 cycles: a launch delayed by at most 117 cycles (a 128-beat
       message), 16 cycles to the checksum request and the result 2 cycles
       after it. Helper assertions, proved with it, tie the cycles since the
       start to the unit's launch count, frame and result flags, so the
       bound is 4-inductive. The wrapper is the one of ``tx_spec_result``
       with ``SPEC_RESPONSE`` defined.
     - As ``tx_spec_result``, and the checksum request comes at most 16
       cycles after the launch (beat 5 at 10 Gb/s on an idle link).
     - smtbmc yices, k-induction, unbounded (induction depth 4)
   * - ``rx_tcp_forward``
     - For a watched session (any of them), the word that the forward
       stage of ``mtoe_rx_tcp`` takes (``f_word_raw``) is the last word
       written for that session, including the write in the same cycle.
       A second assertion keeps the SRAM word equal to that last write.
     - None beyond reset. Every event input is free.
     - smtbmc yices, k-induction, unbounded (induction depth 6)
   * - ``rtx_buf_pages``, ``rtx_buf_chain``
     - In ``mtoe_rtx_buf_list``, pages on the session lists plus free,
       reserved, never used and in-flight pages always equal ``PAGES``. A
       shadow owner per page follows every list operation and checks the
       page's current owner at each move (a reserved page taken by a
       commit, a spliced page on its session, a popped page on the free
       list), and its counts must match ``buf_pages_used``, the free
       length, the reservation, the commit slot, the detached list and the
       high-water mark. A capture that meets a commit waiting in the slot
       must link or free that commit in the same cycle, and
       ``buf_rsv_ready`` is never high while a commit waits in the slot.
       ``rtx_buf_chain`` adds the chain assertions. The shadow
       gives each page its position on its chain and the pages left in its
       segment, and chain assertions tie them to the RAMs: the positions of
       one chain are distinct and fill it up to its length, each page's
       link word names the next position, the head, tail and reservation
       pointers name the end pages, each segment start holds its page
       count in its record, and in every sequencer state the RAM read
       registers and the pages walked so far match the lists.
     - One order at a time, started with ``buf_rsv_ready`` and enough free
       pages, committed at least 7 cycles after its start. The next start
       comes at least 3 cycles after a commit, because the order frame
       still has its checksum beat and at least one more beat to send and
       ``ord_done`` follows its ``tlast``. A session closes only after an
       OPEN, and OPENs are at least 8 cycles apart. Reclaims, closes,
       retransmission reads and ``rr_done`` are free, so they meet a commit
       of the same session at every offset.
     - smtbmc bitwuzla, bounded, depth 32 (``rtx_buf_pages``) and 26
       (``rtx_buf_chain``), both at depth 32 in ``make formal-long``
   * - ``rx_deliver_order``, ``rx_deliver_status``
     - For a watched session, every status beat on the strategy stream
       answers the verdict of its own segment with the same outcome. A
       good segment carries exactly the bytes from its ``sev_deliv_seq`` to
       its ``sev_deliv_end``, in order with no gap or duplicate (each
       payload byte carries the low byte of its own SEQ). Nothing is
       pushed into a full beat, event or tracking FIFO, and every verdict
       finds its event in the tracking FIFO. ``rx_deliver_status`` leaves
       out the three byte assertions.
     - The parser side sends one frame at a time with gaps, the lookup
       result with beat 4, the header event with beat 5 and the end event
       one or two cycles after the last beat. Every frame passes the
       parser, and the payload is 1 to 16 bytes. Sessions are ESTABLISHED
       with a fixed window edge. The session engine keeps the rule of the
       unit boundary: the verdict of an event comes exactly three cycles
       after its handshake and in no other cycle, and ``sev_ready`` is
       never low for more than five cycles in a row. A good verdict needs
       ``sev_deliv_seq`` equal to the modelled RCV.NXT.
     - abc bmc3, bounded, depth 18 (``rx_deliver_order``) and 26
       (``rx_deliver_status``), depth 26 and 35 in ``make formal-long``
   * - ``rx_deliver_status_induct``
     - The assertions of ``rx_deliver_status`` (status beats against the
       verdicts, FIFO room, every verdict with its event), for every
       depth. Helper assertions in ``rx_deliver_induct.sv``, proved with
       them, make the set inductive (below).
     - As ``rx_deliver_status``.
     - smtbmc yices, k-induction, unbounded (induction depth 4)

The helpers of ``rx_deliver_status_induct`` sit in their own module,
``rx_deliver_induct``, which is bound into the wrapper and reads the
wrapper and the unit by hierarchical name, so the bounded delivery proofs
do not load it. They hold the reachable state to what the environment
allows, in four groups:

* Bookkeeping. The three FIFO levels agree with their pointers. The
  parser side's frame shape, the unit's frame decision flags, beat index,
  lookup result and slot pointer agree with the frame in progress. The
  tracking FIFO holds exactly the events in the event FIFO and in the
  three decide cycles, with the same session and delivery flag. The
  delivering segments between header and status beat are at most two
  slots, taken in order, and each of them is either the open segment,
  named by a tracking entry or done, with done slots oldest first. The
  status entries in the beat FIFO name the slots in use in order with
  their sessions, and the FIFO holds at most two of them.
* Timing. Events are pushed at least 8 cycles apart, because a frame
  has at least 8 beats. An event waits at most 5 cycles for its
  handshake (the ``sev_ready`` rule), so the event FIFO never holds more
  than one event and handshakes are at least 3 cycles apart. Each slot
  keeps the cycles since its event was pushed. The oldest slot in use is
  at most 9 cycles past its event, and a done slot at least 4.
* Beat FIFO contents. A segment pushes at most three data beats, and
  the data beats behind the last status entry are those of the segment
  still open. When a new segment starts, no data beat of an older
  segment is left. The FIFO then never holds more than 2 status entries
  and 3 data beats.
* Verdicts. The wrapper's verdict queue holds exactly the done slots of
  the watched session and a status beat in the output register, in the
  same order and with the same outcomes.

Every helper also holds in a bounded run. abc bmc3 checked all of them,
with the status assertions, to depth 36 in 51 s. In a full ``make
formal`` run with ``PAR=2`` on this machine at a load average of about
25, the prove and cover tasks took 23 s each, and every proof passed. The byte assertions are not part of this proof (see
``doc/known_issues.rst``).

As a check that the induction can fail, it was run once against a copy
of ``mtoe_rx_deliver`` whose verdict writes its outcome to the slot of
the frame in progress instead of the slot of the tracking entry. The
induction step failed on the outcome of the oldest done slot, and the
bounded ``rx_deliver_status`` failed at step 19 on the outcome of a
status beat. abc bmc3 found that failure, but yosys-witness could not
convert its trace of this wrapper, so sby ended the task with ERROR
rather than FAIL. The task still does not pass, and smtbmc gives the
trace.

``make formal`` runs ``dv/scripts/run_formal.sh``, which starts the prove
and cover tasks of every proof, three tasks at a time (``PAR``), each under
a time limit (``FORMAL_TIMEOUT``, 900 seconds). It prints one line per
proof with its result, the engine and the depth, and fails on any proof or
cover task that does not end PASS, a time-out included. The work folders
are under ``$(BUILD)/formal/prove`` and ``$(BUILD)/formal/cover``, one
prefix per task kind, because the two tasks of one proof would otherwise
share a status database that each clears at its start. In ``.ci/run`` on this 8-core machine, with
``PAR=4`` and two layout runs beside it, ``make formal`` took 2 min 40 s
for the eight proofs and their cover tasks, of which ``rtx_buf_pages``
took 2 min 40 s and ``rtx_buf_chain`` 2 min 24 s. That run came before
``rx_deliver_status`` was added and the delivery environment was held to
the unit-boundary rule. In a later ``make formal`` with ``PAR=2`` on the
same machine at a load average of about 16, the delivery tasks took 16 s
(``rx_deliver_order`` prove), 32 s (its cover), 25 s
(``rx_deliver_status`` prove) and 20 s (its cover), against 16 s for the
earlier ``rx_deliver_order`` prove task. The buffer proofs ran into the
330-second limit of that time in that run, at that load, and
``rtx_buf_pages`` then passed alone in 5 min 50 s, so the limit is now
900 seconds.

``make formal-long`` runs the proofs in ``dv/formal/long`` in the same way
and under the same pass rules, two tasks at a time and with a limit of two
hours per task, because they are too slow for CI. Each keeps its bounded
form in ``make formal``. ``rx_deliver_order_deep`` takes every assertion
of ``rx_deliver_order`` to depth 26, so the bytes of a second good segment
of the watched session (status beat at step 25) are checked.
``rx_deliver_status_third`` takes the assertions of ``rx_deliver_status``
to depth 35, past the status beat of a third good segment (step 34). Their
cover tasks (``DELIVER_SECOND``, and ``DELIVER_THIRD`` for the third) must
reach those status beats. These two cover tasks and that of
``rx_deliver_status`` define ``DELIVER_DIRECT``, which sends every frame to the watched session
without gaps and keeps ``sev_ready`` high. A trace found under it is also
one of the full environment, and it keeps the search for later segments
short. The prove tasks never define it. The run times below come from one
run of the two proofs by ``dv/scripts/run_formal.sh`` with ``PAR=2``, as
``make formal-long`` starts them, on this machine at a load average of 11
to 22.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Task
     - Depth
     - Time
   * - ``rx_deliver_order_deep`` prove
     - 26
     - 45 min 17 s
   * - ``rx_deliver_order_deep`` cover
     - 26
     - 25 s
   * - ``rx_deliver_status_third`` prove
     - 35
     - 17 min 56 s
   * - ``rx_deliver_status_third`` cover
     - 35
     - 8 min 47 s

Each property also exists as concurrent SVA in ``dv/checkers/formal``,
bound to the same module, so it runs in Verilator at full size:
``mtoe_rtx_buf_pages_chk`` (page conservation and the free slot at a
capture), ``mtoe_tx_spec_result_chk``,
``mtoe_tx_arb_cut_chk`` (which learns whether a frame stands only at its
end, so it checks the lower bound of the wait and the hold it raises once
every frame has ended, that a cut or withdrawal of the only open frame
gives back exactly the wait it took, and which frames are offered not
cuttable), ``mtoe_rx_tcp_forward_chk`` (every session) and
``mtoe_rx_deliver_order_chk``. The last one also covers frames that the
parser drops after delivery has started, whose segments end bad without an
event. The FIFO and verdict assertions of the delivery proofs are
``beat_fifo_room``, ``event_fifo_room`` and ``verdict_has_event`` in
``mtoe_rx_deliver_chk``. The unit testbenches of those units and the top-level testbench
load them.

To check that the proofs can fail, each was run once against a copy of
its unit with a one-line fault, and each failed: in ``mtoe_tx_arb`` the
wait given back only after a withdrawal and not after a cut (a
counterexample at step 6), a fast retransmission's grant counted as a
restart of the wait (step 7), and ``fs_cuttable`` without its starvation
term (an induction failure, because the limit lies past the base-case
depth), all in ``tx_arb_hold``, the abort strobe never taken,
and the result never marked reported in ``mtoe_tx_spec``, forwarding switched off in
``mtoe_rx_tcp``, the splice leaving the used count unchanged in the buffer
list (caught at step 23, so only in a run deeper than the CI bound), and
the first beat not shifted in ``mtoe_rx_deliver``, and the result never
made pending at the checksum request in ``mtoe_tx_spec`` for
``tx_spec_response`` (a counterexample at step 6 in a bounded run). Two other
faults in ``mtoe_tx_spec`` (commit winning a tie with abort, and no abort
term in the go condition) passed, because the abort then blocks the go
through the other term, so those two are equivalent to the design.

The wait and open-frame assertions of ``mtoe_tx_arb_cut_chk`` were each
run once in ``dv/unit/tx_fair`` against a copy with a one-line fault, and
each fired: ``a_wait_put_back`` with the wait given back one cycle short,
``a_wait_since_grant`` with a grant that does not restart the wait,
``a_wait_stands`` with the wait not counting in order-start cycles,
``a_frames_open`` with the frame engine reporting no end for a withdrawn
frame, and ``a_frame_end_granted`` with an end reported at every cut.

The buffer proofs share the wrapper ``rtx_buf_pages.sv``. Without the
define ``PAGES_CHAIN`` it asserts the page owners, the page counts, the
slot and the ready reservation, and ``rtx_buf_pages`` runs it to depth 32.
That is the first depth that holds the counts after a four-page reclaim
walk (its splice is first possible at step 30) and after the DR-3 case, in
which the second commit of a session is captured at step 26, in the cycle
that the splice empties the session's one-segment list, and is linked to
the empty list at step 27. Its cover task reaches both and a detached list
returned to the free list. ``rtx_buf_chain`` defines ``PAGES_CHAIN`` and
runs every assertion to depth 26, with a cover task (define
``PAGES_SHORT``) that reaches a link and a splice.
``dv/formal/long/rtx_buf_pages_chain.sby`` runs every assertion to depth
32, and its cover task is the one of ``rtx_buf_pages``. All three map the RAMs and the wrapper's small arrays to flops before
the solver (``memory_map``), which halves the time per step here, and
write cover and failure traces through ``vcd_sim``, because dumping every
signal from bitwuzla took minutes per trace. The assertions are
combinational, because Yosys checks an assertion in a clocked block one
step late. The run times below were measured on this 8-core machine with
other jobs running (load average 12 to 20).

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Task
     - Depth
     - Time
   * - ``rtx_buf_pages`` prove
     - 32
     - 3 min 34 s
   * - ``rtx_buf_pages`` cover
     - 32
     - 18 s
   * - ``rtx_buf_chain`` prove
     - 26
     - 3 min 3 s
   * - ``rtx_buf_chain`` cover
     - 22
     - 12 s
   * - ``rtx_buf_pages_chain`` prove (``make formal-long``)
     - 32
     - 12 min 18 s

The SVA copy ``mtoe_rtx_buf_pages_chk`` also asserts the ready
reservation, and its covers ``c_walk_four`` (a four-page splice) and
``c_meet_linked`` (the DR-3 link) are both hit in ``dv/unit/rtx_buf``.

The chain assertions were checked with faults in a copy of
``mtoe_rtx_buf_list``, and each bounded run failed. The step numbers in
this paragraph come from the clocked assertions used then, so each fault
now fails one step earlier. The reservation's link write naming the free
head instead of the new page fails the chain assertion at step 4 (the
owner and count assertions alone catch it at step 20). A reserved page
written one slot too far fails the pointer assertion at step 3,
``buf_rsv_ready`` raised whenever a page is reserved fails the order
assertion at step 4, and the record's page count written one too high
fails the segment assertion at step 16, a fault that the owner and count
assertions pass at depth 23. A head page taken one too high in the fetch
state fails the read assertion at step 19.

The splice's free-list link written at the first page of the acknowledged
segment instead of its last (so the free list skips the rest of a walked
segment) fails ``rtx_buf_chain``'s chain assertion at step 25, on a
two-page segment. ``rtx_buf_pages`` passes that fault at depth 32, because
no pop follows the broken link within the bound, so only the chain
assertions catch it. The slot assertion has no planted fault that the
bound reaches, because a capture can meet a waiting commit only about 40
cycles after reset. Its SVA copy fails in ``dv/unit/rtx_buf``
(``commit_slot_race``) when ``buf_rsv_ready`` is not held low for a
waiting commit.

The delivery assertions were checked with one-line faults, each alone in
a copy of ``mtoe_rx_deliver``, in bounded runs of the wrapper (smtbmc
yices, memories mapped to flops, depth 26 without the byte assertions and
18 with them). Each fault failed the assertion named below.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Planted fault
     - Failing assertion
     - Step
   * - Beat FIFO of four entries instead of eight
     - beat FIFO room
     - 20
   * - Tracking FIFO of one entry instead of eight
     - event and tracking FIFO room
     - 19
   * - Only delivering segments pushed into the tracking FIFO
     - every verdict has its event
     - 14
   * - Status marker leaves the beat FIFO before its verdict
     - status beat with no verdict
     - 12
   * - Status outcome inverted (``tuser`` from the inverse of the slot's
       verdict)
     - status outcome
     - 16
   * - First beat not shifted down to the first new byte
     - consecutive bytes and first byte
     - 16
   * - End of the delivered range one byte past the payload
     - byte count
     - 16

The wrapper no longer has an assertion that a good segment starts where
the previous one ended. Its session engine calls a segment good only at
RCV.NXT, which the previous good verdict moved to that segment's end, so
the order follows from the status and byte assertions and could never
fail alone. The SVA copy keeps ``a_good_order``, because there the session
engine is ``mtoe_rx_tcp`` itself.

Two faults pass, as they should. The delivered SEQ reported one byte high
(``fr_deliv_seq_reg`` taken from the prediction plus one) never meets
RCV.NXT, so the model refuses every segment and no status is good. The
prediction update alone moved one byte too far does the same for the next
segment, and the verdict puts the prediction back. Such faults cost good
segments but leave the good stream exact, which is all that the property
states.

What is not proved, and why, is listed in the known issues. In short, the
buffer proof is not unbounded because the induction step on the chain
assertions did not finish. The delivery
proofs are bounded. ``make formal`` checks the bytes of the first good
segment of a session and the status of the second, and ``make
formal-long`` the bytes of the second and the status of the third. The only bounded
response proved is a result for every start, and the arbiter's grant is proved
only up to the hold it raises.

Equivalence of restructured RTL
-------------------------------

When a module is split, or its rules are regrouped, without any change in
behaviour, the new RTL is shown equal to the RTL before the change by a
sequential equivalence check, on top of the tests. Both versions are read
with ``read_slang`` at the same parameters, the old top module is renamed,
both are flattened, and Yosys joins them in a miter (``miter -equiv``)
whose one output is asserted when any output port differs. Memories are
mapped to flops, and undefined bits (an array read out of range, for
example) are tied to zero in both copies. The miter is written as AIGER
with every flop starting at zero, and ``dprove`` in ``yosys-abc`` proves
that the output is never asserted, for every input sequence, resets
included. Both copies start from the same state, so the check shows the
versions equal from that state rather than from any pair of states. At
full size, and for ``mtoe_rtx_buf_list`` at both sizes, ``dprove`` was run
with both retiming steps turned off (``-r -m``), because a default run on
a buffer miter of the reduced size had not finished after 13 minutes. A
module without flops goes to the combinational check that ``dprove``
starts with.

The check compares against the RTL before the change, so it is not a make
target and was run once per change. The earlier split of ``mtoe_rx_tcp``
into the decode and table modules was shown equal the same way at 2 and at
32 sessions. The later changes are below. The reduced size is the one of
``syn/config.mk`` (8 sessions, 256 pages) and the full size is 32 sessions
and 1,024 pages.

.. list-table::
   :header-rows: 1
   :widths: 26 34 14 12 14

   * - Top compared
     - Change
     - Size
     - Result
     - ``dprove``
   * - ``mtoe_rtx_buf_list``
     - Sequencer rules moved to ``mtoe_rtx_buf_seq``
     - reduced
     - equal
     - ``-r -m``
   * - ``mtoe_rtx_buf_list``
     - Sequencer rules moved to ``mtoe_rtx_buf_seq``
     - full
     - equal
     - ``-r -m``
   * - ``mtoe_timers``
     - Flag table moved to ``mtoe_timers_flags``
     - reduced
     - equal
     - default
   * - ``mtoe_timers``
     - Flag table moved to ``mtoe_timers_flags``
     - full
     - equal
     - ``-r -m``
   * - ``mtoe_rx_tcp_decide``
     - Steps to CLOSED taken in one block
     - no size parameter
     - equal
     - combinational
   * - ``mtoe_rx_tcp``
     - Steps to CLOSED taken in one block
     - reduced
     - equal
     - default
   * - ``mtoe_rx_tcp``
     - Steps to CLOSED taken in one block
     - full
     - equal
     - ``-r -m``

The checks were shown able to fail with faults in a copy of the new RTL,
at the reduced size. The flag table's RTO_STOP left without its clear of
the pending RTO gives a counterexample at frame 9 in ``mtoe_timers``. An
RST sent on every move to CLOSED from a host command or timer expiry,
SYN-SENT included, makes ``mtoe_rx_tcp_decide`` differ. A retransmission
request taken without leaving the idle request state makes
``mtoe_rtx_buf_list`` differ. Two deeper buffer faults were left
undecided: the stuck detach enable of mutant M04 and a splice that adds
one page too many to the free count. ``dprove -r -m`` had reached no
verdict on them after 70 and 36 minutes, when the runs were stopped. Its
bounded search gives up after a few frames on the buffer miter, and these
faults show at the ports only after a list has been built. An undecided
run is not a pass, and the buffer split ended with a proof of equality at
both sizes.

Coverage
--------

``make coverage`` runs every row of ``dv/tests/tests.txt`` again, built
with Verilator's ``--coverage-line`` and ``--coverage-user``, with the
cover checker ``dv/checkers/cover/mtoe_cover.sv`` bound to ``mtoe_top`` in
the top-level build. Each run writes its own data file, the runs are
merged with ``verilator_coverage``, and ``dv/coverage/report.py`` prints
the line and branch figures of every file in ``rtl/`` and in total, and
every cover point as hit or missed. Only ``rtl/*.v`` counts, so the
checkers, the testbenches and the macro models in ``dv/macros`` are left
out. A point is counted once for its source position, and it is hit when
any instance of its module reached it in any run.

The target is 90 % of the lines and 90 % of the branches, taken on the
totals. The per-file figures are printed for reading and are not held to
the target. The report script fails when a total is below target, when a
cover point is missed, when a run of the list left no data, when the
merged data has no points or a file of ``rtl/`` has none that the
exclusions do not name, and when an exclusion no longer matches its line. A missed figure or cover point
passes only when ``doc/known_issues.rst`` carries it: the figure as a
``line coverage`` or ``branch coverage`` entry with its number, and a
cover point by its name in literal quotes under the known issues' heading
for missed cover points. The report also fails when a point listed there
was hit or does not exist, so the list has to follow the tests.

How the figures are counted
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator places a line point at the start of every block (an
``always`` body, a ``begin`` group, an ``else if`` arm or a case item),
and the point carries the source lines that the block runs straight
through. A branch point is placed on each arm of an ``if`` (the ``else``
arm is counted even when the source has none) and of a ``? :``
expression. We count:

* a line as every source line that a line or branch point names, hit
  when any point that names it was reached, which is what
  ``verilator_coverage --write-info`` reports as lcov line data;
* a branch as every ``if`` arm, every ``? :`` arm, and every case item
  including ``default``. Verilator files case items as line points, so the
  script adds them to the branches itself.

So an ``if`` without ``else`` whose condition was always true shows as a
missed branch but not as a missed line, and a case item that was never
selected is a missed line and a missed branch.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds every exclusion, one a line, with
the file, the line or line range (or ``file`` for all of it), the kind of
point (or ``all``), the text that must still stand on the first line, and
the reason. A rule whose text has moved fails the report, so the list has
to follow the RTL. At present it names three whole files and no lines:
``mtoe_top.v`` and ``mtoe_rtx_buf.v`` hold only instances and assigns,
which carry no points, and the behavioural array of ``mtoe_ram_1r1w.v`` is
never compiled because every test builds with ``MTOE_USE_MACROS`` and
every 1R1W instance maps to a macro.

Cover points
~~~~~~~~~~~~

The cover checker reads the top-level nets and a few signals inside the
units by their hierarchical names, and each point is a ``cover
property`` sampled on the clock outside reset. The report lists every
point by its label with its hit count.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Points
     - Hit when
   * - ``c_result_*``
     - ``m_result_valid`` with each of the seven result codes.
   * - ``c_drop_*``
     - The parser's or the session engine's statistics event carries
       each of the 23 drop reasons.
   * - ``c_state_*``
     - Any session's published state is each of the ten TCP states.
   * - ``c_move_*``
     - Any session's published state moves along one of the 21
       transitions the engine implements: CLOSED to SYN-SENT, SYN-SENT to
       ESTABLISHED, SYN-RECEIVED or CLOSED, SYN-RECEIVED to ESTABLISHED or
       CLOSED, ESTABLISHED to FIN-WAIT-1, CLOSE-WAIT or CLOSED, FIN-WAIT-1
       to FIN-WAIT-2, CLOSING, TIME-WAIT or CLOSED, FIN-WAIT-2 to TIME-WAIT
       or CLOSED, CLOSE-WAIT to LAST-ACK or CLOSED, CLOSING to TIME-WAIT
       or CLOSED, LAST-ACK to CLOSED and TIME-WAIT to CLOSED.
   * - ``c_grant_*``
     - The arbiter hands the frame engine a frame of each kind: order,
       fast and RTO retransmission, and the control kinds ACK, DUPACK,
       CHALLENGE, RST, SYN, FIN and PROBE.
   * - ``c_cut_*``, ``c_poison``
     - A control frame, a fast retransmission and an RTO retransmission
       each end cut, and an order frame ends poisoned.
   * - ``c_deadline_*``
     - Each row of the outcome table at the deadline, taken at the
       checksum request: SENT, ABORTED, DEADLINE with no commit, with
       payload missing and with a fold in progress, WINDOW, STATE, and an
       abort in the deadline cycle turning DEADLINE into ABORTED.
   * - ``c_phase_t*``
     - The pacing phase, seen as the cycle after the start in which the
       checksum request comes (the MAC taking beat 5), for orders launched
       in their start cycle: t+7 with the MAC ready in every cycle, and
       t+12 to t+16 at 10 Gb/s.
   * - ``c_page_cap``, ``c_page_cap_refused``, ``c_pool_empty``
     - A session holds 64 pages, a start is refused while one does, and
       ``FREE_PAGES`` reaches zero.
   * - ``c_wrap_*``
     - A comparison of two SEQs that lie on either side of 2^32 (less
       than 2^30 apart) in each unit that compares SEQs: delivery (header
       SEQ against the predicted RCV.NXT), the session engine (segment SEQ
       against RCV.NXT, and ACK against SND.UNA), the buffer (the head
       segment's SEQ against SND.UNA when its sequencer fetches it), the RTT timer (ACK
       against the end of the timed segment), the speculative controller
       (the order's end against the send limit at the checksum request)
       and its readiness table (SND.NXT against the send limit).

Coverage results
~~~~~~~~~~~~~~~~

Measured by ``make coverage`` over the 156 passing rows of the list (14
unit testbenches and 142 top-level runs; the two rows expected to fail add
no data), with the three whole-file exclusions of
``dv/coverage/exclusions.txt`` and no others. Only a passing run adds
data.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Measured
     - Counted
   * - Line coverage of ``rtl/``
     - 90 %
     - 99.5 %
     - 3,816 of 3,836 lines
   * - Branch coverage of ``rtl/``
     - 90 %
     - 98.8 %
     - 1,527 of 1,545 branches
   * - Cover points
     - every point
     - 99 of 99
     - none missed

The lowest file is ``mtoe_rx_tcp_host_timer.v``, at 94.1 % of its
branches, and ``mtoe_tx_frame.v`` has the most lines missed (7 of 247).

Run time
~~~~~~~~

``.ci/run`` on a clean clone, on this 8-core machine with three layout
runs going beside it, took about 41 minutes
from the package install to the last mutant, with ``PAR=4 JOBS=2``: lint,
``make test`` (158 rows), elab, ``make coverage`` (every row rebuilt with
coverage), ``reset-x``, ``make formal`` and ``make mutants`` (30 tree
copies, four at a time). Nearly all of the time is C++ compilation of the
Verilator models.

Measured targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 24 12 18 30 16

   * - Target
     - Limit
     - Test
     - How it is measured
     - Measured
   * - Start to wire
     - 2 cycles
     - ``e2e_basic``, ``late_sweep``
     - First cycle with ``m_mac_tx_tvalid`` for the order frame minus the
       start cycle, idle link.
     - 2 (353 orders)
   * - Late fields up to t+10
     - every frame good
     - ``late_sweep``
     - All offsets against all pacing phases.
     - 352 good
   * - Back-to-back minimum frames
     - zero drops
     - ``rx_b2b``
     - Drop counters and good bytes.
     - 0 drops
   * - Receive latency
     - 4 cycles
     - ``rx_latency``
     - See the test table.
     - 3
   * - Fast retransmission
     - 16 cycles
     - ``loss_recovery``
     - First cycle of the retransmission's ``tvalid`` minus the cycle the
       last beat of the third duplicate ACK was accepted, on an idle link
       with no other frame in between.
     - 10
   * - Fast retransmission, duplicate ACKs close together
     - 16 cycles
     - ``fast_arrival``
     - As above, with the three duplicate ACKs 0 or 2 idle cycles apart at
       a beat per cycle.
     - 14 to 15 back to back, 12 to 13 with 2 idle cycles
   * - Fast retransmission cutting an RTO retransmission
     - 16 cycles
     - ``fast_arrival``
     - As above, while another session's RTO retransmission is on the wire
       at 10 Gb/s MAC pacing. Duplicate ACKs 2 idle cycles apart.
     - 13 to 16 at a beat per cycle, 11 to 14 at the 10 Gb/s receive pace
   * - Fast retransmission that needs its own read
     - none given
     - ``fast_interleaved``
     - As above, while another session holds the PREFETCH read.
     - 22 to 23
   * - Fast retransmission behind orders
     - 104 cycles
     - ``starve_guard``
     - As above, with orders back to back on another session. The limit is
       the 16-cycle budget plus two order frames of 154 bytes, one in
       flight and one already started.
     - 31
   * - ACK behind orders
     - 608 cycles
     - ``starve_guard``
     - Peer data entered to the engine's ACK of it, during the order
       stream. The limit is DELACK, the 64-cycle scan, the 256-cycle
       starvation limit, two order frames and 40 cycles.
     - 247
   * - TSval clock
     - one count per 32 cycles
     - ``tsval_clock``
     - Slope and spread of TSval against the cycle over 40 frames.
     - 732 counts in 23,424 cycles, no spread
   * - RTO in ticks
     - 800 cycles plus the scan
     - ``tsval_clock``
     - Commit (beat 5 taken) to the retransmission's first beat.
     - 843
   * - Keepalive interval
     - 1,280 cycles
     - ``timers_misc``
     - Idle start, and the peer's answer, to the next keepalive.
     - 1,235 and 1,344
   * - FIN-WAIT-2 timeout
     - 6,400 cycles
     - ``timers_misc``
     - FIN-WAIT-2 entered to CLOSED seen by readback (polled every 150
       cycles or so).
     - 6,490
   * - Challenge ACKs
     - CHACK (5) per block
     - ``chack_rate``
     - Challenge ACKs for bursts of 12, 12 and 3 RSTs.
     - 5, 5, 3
   * - Exception queues
     - at least 138 held
     - ``host_misc``
     - Records delivered after release and EXC_DROPPED, of 160 raised.
     - 138 held, 22 dropped
   * - Exception queues, mixed records
     - the first 138 held
     - ``exc_hold_mix``
     - Records delivered after release against the order raised.
     - 138 held, 14 dropped of 152
   * - Receive latency under attack
     - 4 cycles
     - ``hostile_flood``
     - As ``rx_latency``, for every peer segment during the flood.
     - 3 (349 segments)
   * - Start to wire under attack
     - 2 cycles
     - ``hostile_flood``
     - Orders started with ``m_mac_tx_tvalid`` low in t and t+1.
     - 2 (14 orders), up to 16 behind a frame
   * - Challenge ACKs across sessions
     - CHACK (12) per block
     - ``hostile_flood``
     - Challenge ACKs for challenged segments on all 32 sessions, and for
       8 RSTs on 8 sessions in the next block.
     - 12 of 143, 8 of 8
   * - Reclaim
     - none given
     - ``page_limits``
     - ACK to FREE_PAGES reading the model's count.
     - 170 cycles for 64 pages, 2,240 for 1,024
   * - Start behind a cut frame
     - none given
     - ``start_behind``
     - Start to the order's first beat, with a control frame, an RTO and a
       fast retransmission in flight. Beat 0 follows the cut beat by one
       cycle in each case.
     - 4, 4 and 5
   * - Fuzzed input
     - 200,000 frames
     - ``make -C dv/tb fuzz-long``
     - Seeds 1 and 2 on four sessions, with back-to-back batches.
     - both seeds pass, and seed 3 passed one run
   * - Held parameter write, paced MAC
     - 300 cycles
     - ``unit:tx_ctrl``
     - Handshake (the cycle before ``prm_valid``) to ``bvalid`` (the cycle
       after the take), see below. Eight writes.
     - 42, template read in about 47 % of the cycles
   * - Held parameter write, MAC taking every beat
     - 1,300 cycles
     - ``unit:tx_ctrl``
     - As above.
     - 101, template read in about 85 % of the cycles

The engine's own loss-recovery budget is 2 cycles from the session
engine's decision, which the bound checkers measure. The port-level figure
also holds the parse, lookup and decide latency that the ports cannot
separate, so the top-level test uses a bound of 16 cycles. Retransmissions
after a partial ACK, or behind another frame, are printed but not held to
the bound.

In the held-write case of ``dv/unit/tx_ctrl`` (``held_write_bound``)
sessions 0 to 3 send control frames, RTO retransmissions of 2-byte
segments and aborted orders that cut the control frames, and session 5,
CLOSED with a RST owed, starts its SYN-slot build in the cycle the write
arrives. The case fails if the wait passes the bound, if the write is
taken before the build is done, if the template was read in fewer than a
quarter of the cycles, or if more than 37 reads came in a row. This traffic stays well below the worst case worked out in the
architecture document (at most 14 reads in a row against 37), so the
measured waits say little about how close the bounds are. With the two
bounds cut to 30 and 80 cycles in a copy of the testbench, all 16 writes
failed the case. The 200-cycle bound with ``tready`` held low is checked
at the top level (``owed_rst_write_stall``), and the two other bounds are
not yet checked there.

The same testbench also checks that a parameter write survives a reset
once it has been taken (``prm_across_reset``). A CLOSED session's
``IP_PARAMS`` is written 0 to 4 cycles into an order that reads the
template, the engine is reset in the cycle the write's response would be
valid or in the next one, and the session's SYN after the reset must carry
the new TTL and DSCP. All ten cases failed on the RTL that queued
parameter writes in the template unit.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one RTL line
each, drawn once with ``shuf`` by ``dv/mutants/draw.py`` after the area
changes had landed. The draw spreads the lines over the units in
proportion to their drawable lines, 15 in control logic (conditions,
compares, handshakes and enables) and 15 in datapath, and picks each
line's fault from a fixed list of operators: invert a condition, swap a
compare, drop a term, stuck enable, swap an arithmetic or bitwise operator
and off by one on a constant. Faults inside a bit select or a replication
count are not drawn, because they only change a width. Rows are only ever
added. A later draw skips lines already in the table and faults that
leave the line as it was.

``make mutants`` (``dv/mutants/run.py``) copies the tree once per mutant,
plants the fault on the nearest line that still holds the old text, runs
the row's named test in that copy and expects it to fail. The fault never
touches the RTL of the repository. A kill needs the testbench's own
failure report, a ``FAIL`` verdict (which the cycle watchdog also gives) or
a failed assertion, and the runner prints that line with the row. A build
error, a wall-clock time-out or a run that stops without such a report is
not a kill. Every named test first runs once on an unchanged copy and must
pass there, so a kill cannot come from a test that fails anyway. A row
whose old text is gone, a build error, a time-out, a run without a verdict
or a survivor without a waiver fails the target, and at most two rows may
carry a waiver.

Every named test is a unit testbench. On the first run 26 mutants were
killed. Two survivors got new tests: M25 (a LONG_STOP turning the
keepalive service on for every other session) is caught by a timers case
with a session that never had a keepalive, and M28 (the frame engine's
header pipeline starting a bogus stage out of reset) by a ``tx_ctrl``
monitor that allows no TS.Recent read in reset and a frame sent in the
first cycle after a reset in mid-traffic. The other two are waived in the
table: M07, whose stuck-enable fault gives the line its own text, and M17,
which changes only the reset value of a register that every command loads
in the cycle it is first used. In the latest ``make mutants`` run every named test passed on the
unchanged copy, and each of the 28 kills came from the testbench's own
report: 16 ``FAIL`` verdicts, 2 cycle watchdogs (``rx_deliver`` and
``conn_mgr``) and 10 failed assertions of the bound checkers.

The arbiter's shortened offer removed the line of M12 (the one SND.UNA
select that served both the start of a read and the stale check), so that
row left the table. M31 was drawn in its place with ``draw.py --kind
control --count 1 --seed 2``, which draws from the control lines only and
numbers the row after the highest id. It is a stuck enable of the session
engine's SYN-RECEIVED write, and the ``rx_tcp`` testbench kills it (three
errors).

Letting a frame be cut on every attempt removed the line of M27 (the clear
of the cut-once bits of a closing session), so that row left the table as
well. M32 was drawn in its place with ``draw.py --kind datapath --count
1``. It turns the clear of a session's RTO wait bit on RTO_RESTART and
RTO_BACKOFF into a set of every other session's bit, and the ``timers``
testbench kills it (87 errors, no expiry after a restart or a backoff).

The split of the buffer and timer modules and the regrouping of the steps
to CLOSED moved ten rows (M03, M04, M08 to M10, M18 and M23 to M26) to
new lines, and six of them (M04, M08 and M23 to M26) into another file,
with their text unchanged. Each of the ten was then run alone
(``dv/mutants/run.py --only``) against its unit testbench, after the
unchanged copy passed, and each is still killed: M03 and M04 by
``a_pages_conserved``, M18 by the splice check of ``mtoe_rtx_buf_chk``,
and the rest by ``FAIL`` verdicts of the ``rx_tcp`` and ``timers``
testbenches.

Gate-level check
----------------

``make gate`` runs outside CI on the netlist that ``make synth`` writes,
with the ASAP7 standard-cell models shipped with OpenROAD-flow-scripts
and the macro models in ``dv/macros``. It has three parts, and all must
pass.

* Flop model in Icarus. ``dv/gate/dff_model_tb.v`` drives two chains of
  4 flops from the same random D for 100,000 clock edges, one chain of
  the shipped ``DFFHQx4_ASAP7_75t_R`` and one of our model of it
  (below). Q of every stage must match at every edge, and every stage
  must be known from edge 4 on.
* Reset from X in Icarus. ``dv/gate/reset_x_tb.v`` holds every input
  but the clock and reset at zero, asserts reset for 4 cycles from an
  all-unknown state and then runs 200 cycles. Every control output
  (tvalid, tready, tlast and tuser of each stream, the AXI4-Lite
  handshakes, the exception stream, ``m_result_valid`` and
  ``order_ready``) must be known from the second reset cycle on. The
  RTL runs the same testbench in CI (``make reset-x``).
* ``e2e_basic`` with seed 1 in ``mtoe_tb``, built on the netlist. The
  bound checkers are left out, because they bind to RTL modules and
  signals that the netlist no longer has. Everything the test checks
  against the reference model and tshark stays on.

``NETLIST=file`` runs the check on another netlist, and ``BUILD`` (or
``SYN_BUILD``) moves the work folder, for example
``make gate JOBS=2 BUILD=build/gate NETLIST=$PWD/old/1_2_yosys.v``.

Cell models
~~~~~~~~~~~

The only flop in the netlist is ``DFFHQx4_ASAP7_75t_R`` (31,066 of them).
Its shipped model, in ``asap7sc7p5t_SEQ_RVT_TT_220101.v``, is a
sequential UDP (``altos_dff``) with a specify block of zero delays.
Icarus simulates it as intended, so the two Icarus parts read every
shipped cell file unchanged. Verilator 5.052 does not. It turns the UDP
into a clocked block whose output is updated at once, as if by a
blocking assignment, so a flop whose D input comes from another flop on
the same clock can take that flop's new value in the same edge. With the
shipped model, ``e2e_basic`` failed in the scan pipeline of
``mtoe_timers`` (``u_scan.scan_session`` took the new value of
``u_scan.scan1_session_reg``), which raised an RTO expiry 36 cycles
after the SYN and ended in a RST at the retry limit.

The Verilator builds therefore leave out the SEQ file and read two
models in its place:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Cells
   * - ``$FLOW_HOME/platforms/asap7/verilog/stdcell/dff.v``
     - ``DFFHQNx1`` to ``DFFHQNx3``, the flow's own Verilator models
       (``QN <= ~D`` on the rising edge)
   * - ``dv/gate/dff_model.v``
     - ``DFFHQx4``, ours in the same style (``Q <= D`` on the rising edge)

Every other shipped file (``AO``, ``INVBUF``, ``OA``, ``SIMPLE`` and
``empty.v``) is read unchanged. The netlist uses no other sequential
cell, so nothing else of the SEQ file is missed.

The flop model check compiles the text of ``dv/gate/dff_model.v`` with
only the module name changed. D changes in the low phase of the clock,
away from both edges, and the stages of each chain are joined by scalar
nets, because Icarus shows a same-edge race between two flops only when
Q drives D directly. Wrong models fail it as follows:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Model put in place of ``dv/gate/dff_model.v``
     - Edges that differ, of 100,000
   * - ``Q = D``, blocking like Verilator's UDP
     - 81,353
   * - ``Q <= ~D``
     - 100,000
   * - ``Q <= D`` on the falling edge
     - 93,765
   * - ``Q <= D`` on any change of CLK or D
     - 87,576

The specify blocks only carry zero delays, so Icarus's "sorry" messages
about ``ifnone`` edge paths and Verilator's SPECIFYIGN warnings can be
ignored.

Build
~~~~~

Flattened, the netlist does not get through Verilator, because its module
inlining pass, faced with up to 35,000 instances of one cell type, does
not finish. A hierarchical build (``--hierarchical``) builds every unit
but stalls in the same pass at the top level, which still reads the
whole netlist. ``make gate`` therefore splits the netlist into one file
per unit and one for the top wiring (``dv/gate/split_netlist.py``), and
verilates each unit on its own into a library behind a DPI wrapper
module (``--lib-create``). The harness is then built on the top wiring
and the 14 wrappers, so the top-level step never reads a unit body. The
C++ is compiled at ``-O0``, which is several times faster than ``-O2``
on code of this size.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step of ``make gate``
     - Result
     - Wall time
     - Peak memory
   * - Flop model check in Icarus
     - pass
     - 1 s
     - not measured
   * - Icarus compile and reset from X
     - pass
     - 23 s and 26 s
     - 2.7 GB (compile)
   * - Verilator, 14 unit libraries, one at a time
     - built
     - 8.6 min in all, 2.0 min for ``mtoe_tx_spec``
     - 1.0 GB (``mtoe_tx_spec``)
   * - Verilator, harness on the top wiring and the wrappers
     - built
     - 71 s
     - 0.3 GB
   * - ``e2e_basic`` seed 1, 14 frames checked by tshark
     - pass
     - 9 s
     - 0.15 GB

The figures are from an earlier ``make gate`` run on the ``make synth``
netlist of 264,897 cells, on the 8-core machine shared with two layout
runs and a CI run, with JOBS=2. The whole run took about 11 min. The peak
memory of a step is that of its largest single process. On the netlist
of the current RTL (253,082 cells) ``make gate`` passes, in about 14 min
with three layout runs beside it.

To see that our flop model is what makes ``e2e_basic`` pass, the library
of ``mtoe_timers`` from an earlier run was rebuilt on the shipped SEQ
file and linked with the other 13 unit libraries. The test then fails
again, with an unexpected RST at cycle 667.

To see that the reset check can fail, ``mtoe_rx_deliver`` was
resynthesized from the RTL with the handshake qualification of
``m_strat_tlast`` and ``m_strat_tuser`` taken out and put in place of
its module in the netlist. The check then reports both outputs unknown
in each of the 200 cycles after reset.

Running
-------

``make test`` runs ``model_check`` and then ``dv/scripts/run_tests.py``
on the whole list. The runner builds ``mtoe_tb`` once and each unit
testbench it needs, runs ``PAR`` tests at a time (2 unless set, with
``JOBS`` compile jobs each), checks every top-level capture with tshark,
prints one line per test with its measured figures, and ends with a line
such as ``104 passed, 0 failed``. It exits non-zero on any unexpected
status. One test runs with ``run_tests.py --only NAME --seed N`` (add
``--frames K`` or ``--timeout 0`` for long runs, and ``--tb`` to use a
testbench already built). ``make unit-NAME`` builds and runs one unit
testbench, and ``make -C dv/tb fuzz-long`` runs the 200,000-frame fuzz.
To trace a divergence late in a long fuzz run, ``mtoe_tb --test fuzz
--verbose-from N`` (with ``MTOE_FUZZ_SCRIPT`` set to
``dv/scripts/fuzz_frames.py``) prints the model's verdict on every
received frame and every transmitted frame from fuzz frame N on.
``BUILD`` sets the build folder. Logs and captures go to
``$(BUILD)/verif/run`` and unit logs to ``$(BUILD)/unit/NAME``.

Exception unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/exc`` runs ``mtoe_exc`` alone, with the three sources driven at
random and a host whose ``m_exc_tready`` follows set odds. Every record
carries a serial number, so the testbench can tell each one apart. The
count is a register, so the testbench learns how many records of a cycle
were dropped from ``exc_dropped`` one cycle later. By the rule of the
specification the later ones in source order go first, so the first
records of the group are the ones expected on the stream. The stream
must then carry exactly the expected records, in order and once each,
and a stalled record must not change. A drop is allowed only when the
records accepted and not yet taken by the host, with those kept from the
same cycle, are at least the eight of the arrival queue.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Phase
     - Expected
   * - Steady stream
     - At most one record a cycle with the host always ready (3,000
       cycles). Nothing is dropped and the count stays 0.
   * - Random rounds
     - Six rounds of 2,000 cycles, records raised together on up to three
       sources and the host ready in 20 % to 95 % of cycles. Records are
       dropped, and the count equals the records missing from the stream.
   * - Held stream
     - The host holds off while one record a cycle arrives. Of 150 records
       exactly the first 138 are kept (128 queued, 8 arriving and 2 in the
       output stages), 12 are counted, and the 138 leave in order after
       the release.
   * - Saturation
     - With both queues full every record is dropped, so the count is
       predicted exactly. The count is preset to 0xFFFFFFF0 and 36
       records are raised three a cycle. It must reach 0xFFFFFFFF and stay
       there for 40 more cycles of drops. Preset to 0xFFFFFFFE, three drops
       in one cycle must also stop at 0xFFFFFFFF. The held records then
       leave in order, and the count stays at the top with no drops.
   * - Reset
     - Reset with records held and the count at the top. No record is
       offered from the second reset cycle on, the count reads 0 after
       reset, no record from before the reset leaves, and a record raised
       in the first cycle after reset comes out first.

No test can wait for 2^32 drops, so the testbench presets the count by
writing the unit's counter flop through its own hierarchical handle on
the instance. The step rule of ``mtoe_exc_chk`` compares the count with
its value a cycle earlier, so it is switched off with ``$assertoff`` for
the one edge that takes the preset. That rule now expects the count to
stop at 0xFFFFFFFF when a cycle's drops pass the top. Before, it added
the drops modulo 2^32 and failed on the saturating step from 0xFFFFFFFE.

Three faults were planted, each alone in a copy of ``mtoe_exc``, and the
testbench failed on each, also with the checker left out of the build.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Planted fault
     - Failing checks
   * - No saturation (the 32-bit sum wraps)
     - Saturation count, and ``a_drop_counted`` in the checker
   * - Count of 0xFFFFFFFF written as 0
     - Saturation count
   * - The connection manager's record ranked beside the controller's
     - Stream order in the first random round

Status
------

Every test in the list ends with its expected status. One row is
expected to fail (``rx_latency_held``, whose stimulus does not reach the
held-back event it is written for), and the known issues give the
reason. The list runs in a few minutes of
simulation when ``make test`` runs the tests one after another, and the
two 15,000-frame fuzz runs take most of that. ``make -C dv/tb fuzz-long``
runs the 200,000-frame fuzz on every fuzz seed of the list.
``make coverage`` meets both line and branch targets and hits all 99
cover points (see Coverage results above).

These are not yet checked at the top level: a carry into the high half of
a 64-bit counter and the 32-bit counters sticking at 0xFFFFFFFF (both
checked in ``dv/unit/regs``), ``EXC_DROPPED`` sticking at 0xFFFFFFFF
(checked in ``dv/unit/exc``), a SESSION refusal (the register cannot hold a session
number above 31), window-probe backoff when the peer answers the probes,
and the reclaim and list-return latencies, which the specification does
not bound.
