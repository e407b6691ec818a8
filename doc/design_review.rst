Design review
=============

The architecture was reviewed before any RTL, from the requirements and
the plan alone. Each row below is a failing case that the review showed,
worked through step by step, with the fix now in the design and what
covers it. Rows DR-14 to DR-19 are cases closed by rules settled after
the review, and DR-20 and DR-21 were found by the protocol models. Rows
DR-22 to DR-29 come from the same kind of review of the change that moved
per-session tables into regfiles and spare RAM words, made readiness per
message type and pipelined the payload sum. It worked from the changed
documents alone, so where the RTL turned out not to have a fault the row
says so and keeps the test that would catch it. Rows DR-30 to DR-37 come
from a reading of the RTL of the RTO limit guard and of the RST that an
ABORT in SYN-RECEIVED sends from the SYN slot. Rows DR-38 to DR-41 come
from the change that holds OPEN and BUILD while the old connection owes a
RST. Rows DR-42 to DR-44 come from a reading of every place where the
session engine reads SND.NXT, after ``close_abort_start`` found the first.
Row DR-45 was found by the slot assertion of the buffer proof. Rows DR-46
to DR-50 close the weaknesses that the known-issues list carried for the
owed RST, the fairness hold, the window probe and the RTO limit with
``RETRY`` of 1. Rows DR-51 and DR-52 are hazards at unit boundaries that
the engine never reaches but that no rule excluded, one found by the
delivery proof and one by a reading of the buffer. Each is now a rule of
the interface specification with an assertion in the producer's checker. Rows DR-53 to DR-58 come from a review of the change to the owed-RST
rules, worked from the documents alone, and each was then settled against
the RTL. Rows DR-59 and DR-60 fix DR-55 and DR-53, and DR-61 and DR-62 come
from a reading of that change.
Rows DR-63 and DR-64 were found in the arbiter's wait counter while
tracing why ``fair_hold_many`` saw the hold late.
Rows DR-65 and DR-66 were found by top-level tests of the held parameter
write and of a SYN under link traffic.
Rows DR-67 to DR-76 come from a review, worked from the documents alone,
of the change that stores parameter writes in register files, keeps a
held PREFETCH, adds ``fs_abort`` and gives overlay entries back per beat.
Rows DR-77 to DR-85 come from the same kind of review of the change that
lets a frame be cut on every attempt, which closed DR-68 and DR-69. Rows
DR-86 and DR-87 were found by the testbenches of that change.
Rows of severity none were checked and are not faults.

Tests are top-level tests of ``mtoe_tb`` (``doc/verification.rst``) unless
they name a unit testbench under ``dv/unit``. Model runs are the names
printed by ``model/run.sh``. Each model run with a fix switched off must
fail, and does.

.. list-table::
   :header-rows: 1
   :widths: 7 35 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - The engine decides an ACK that covers everything sent and issues an
       RTO stop. An order commits a cycle later and its arm-if-idle is
       ignored because the RTO still runs. Then the stop lands, and the new
       segment is outstanding with no timer, so its loss is never repaired.
     - high
     - The stop carries the SND.UNA it was decided on and becomes a restart
       when SND.NXT has moved past it. A commit in the cycle the stop lands
       arms after the stop.
     - ``dr1_rto_stop``, model run ``pipeline_dr1``
   * - DR-2
     - A late field for a beat that has not arrived is folded against the
       previous order's bytes, then overwritten by the arriving beat. Two
       fields on one beat in adjacent cycles, or a field and its beat in
       one cycle, also lose bytes. The frame leaves SENT with wrong bytes
       and a checksum that matches neither, and every retransmission
       repeats it.
     - high
     - Late fields live in a flop overlay where the newest byte wins,
       merged into a beat on arrival and again on read-out. Only a field
       for a beat already summed is folded, against the staged value with
       the older overlay applied. Beats 0 to 15 are staged in flops.
     - ``late_sweep``, ``order_results``, ``dv/unit/tx_spec``
   * - DR-3
     - Reclaim reads a one-segment list, a commit appends to it, and the
       splice then writes the list empty. The new segment is lost, or its
       page also joins the free list and has two owners. Linking also
       needed three accesses to one descriptor port.
     - high
     - Descriptors split into a link macro and a record macro written
       together. Appends and splices of one session are serialised. Head,
       tail and head SEQ were in flops. Head and head SEQ have since moved
       to a regfile that only the same sequencer reads and writes, which
       keeps the serialisation. That change has not been reviewed.
     - ``dv/unit/rtx_buf`` (commit against reclaim at every offset from -8
       to +8 cycles), model run ``pipeline_dr3``, and the formal proof
       ``rtx_buf_pages`` (single ownership, bounded at depth 32, which
       holds a second commit captured in the cycle a splice empties its
       session's list).
   * - DR-4
     - A segment with at most 8 payload bytes has one data beat, which is
       also its last beat and must carry the status. The status needs the
       checksum and the decision, so the first byte arrives 5 or 6 cycles
       after it entered, against 4.
     - high
     - Data beats leave as soon as they are realigned, and every delivered
       segment ends with a separate status beat.
     - ``rx_latency``
   * - DR-5
     - The order frame stamps ACK = R0. The engine then accepts data up to
       R1 and arms the delayed ACK, and the commit cancels it although the
       frame carried R0. R0 to R1 stays unacknowledged until the peer's
       RTO.
     - medium
     - The cancel carries the ACK number stamped in the frame and is
       dropped when RCV.NXT has moved since.
     - ``dr5_delack_cancel``
   * - DR-6
     - Segment A (SEQ 1000, 100 bytes, stale TSval) is delivered, then B
       (SEQ 1000, 200 bytes) is delivered from 1100 before A is decided. A
       fails PAWS, B passes and is marked good, and the good stream lacks
       bytes 1000 to 1099.
     - high
     - The commit event carries the SEQ from which the segment was
       delivered, and data is accepted only if that SEQ equals RCV.NXT at
       decide time. The prediction is reset by a commit that finds no
       younger segment of the session past its header.
     - ``dr6_stale_overlap``, ``fuzz``, model run ``pipeline_dr6``
   * - DR-7
     - A peer RST closes the session and its list is returned while an
       order in flight still commits. The late append puts pages on a
       closed session's list, where they leak or block the slot's next
       connection.
     - high
     - A per-session open bit in the buffer. An append to a session whose
       bit is clear goes to the free list.
     - ``dr7_close_commit``, model run ``pipeline_dr7``
   * - DR-8
     - Every started frame ran to tlast, so an order behind a pure ACK
       waited about 13 cycles and behind a long retransmission about 290,
       and the third duplicate ACK behind a frame in flight missed the
       loss-recovery target the same way.
     - high
     - Classes order, fast retransmission, RTO retransmission, control. A
       higher class cuts a lower-class frame with tlast and tuser, and the
       cut request stays pending. Nothing cuts an order, and only a frame
       that ends a hold is sent whole.
     - ``e2e_basic`` (idle link), ``start_behind`` (behind each frame
       class), ``loss_recovery``, ``dv/unit/tx_ctrl``
   * - DR-9
     - At 10 Gb/s the MAC takes a beat every 2 or 3 cycles. In the worst
       phase beat 5 is accepted in t+12, so the checksum beat is due in
       t+13, not t+13.7, and a late field at t+10 read from a RAM has no
       slack.
     - medium
     - Deadline stated as t+13 in the worst phase. Old bytes of beats 0 to
       15 are in flops and the fold takes two cycles.
     - ``late_sweep``
   * - DR-10
     - The engine is about 100,000 cells and 40 macros at full size, over
       the whole-block layout limit, and the timer table (about 7,700 bits)
       and session state (about 290 bits a session) did not fit the
       memories planned.
     - medium
     - Session and page counts are parameters and layout runs 8 sessions
       and 256 pages. Timer table in 1R1W regfiles, session state in two
       256-bit macros.
     - ``make synth`` at full size, ``make pnr`` at the reduced size
   * - DR-11
     - After a partial ACK in recovery, retransmitting the new head ran
       before reclaim had moved the head and resent an acknowledged
       segment, while the hole waited for the RTO.
     - medium
     - A retransmission starts from the first segment whose end is beyond
       SND.UNA.
     - ``loss_recovery``
   * - DR-12
     - Duplicate ACKs owed while an order holds the link merged into one
       flag, so the peer never saw three and fell back to its own RTO.
     - medium
     - A per-session count of owed duplicate ACKs, up to three.
     - ``dr12_dupacks``
   * - DR-13
     - The templates were rebuilt after the handshake while the handshake
       ACK and ``order_ready`` could already read them, so a frame could be
       torn or carry options the peer refused.
     - medium
     - OPEN builds only the SYN slot. The other slots are built when the
       SYN-ACK is accepted, and the handshake ACK and ``order_ready`` wait
       for the build.
     - ``dr13_options``, model run ``protocol_ack_build``
   * - DR-14
     - A commit is followed by an abort for the same order. If the abort
       were honoured, a frame that left good would be rolled back, and
       SND.NXT would fall behind bytes the peer has.
     - high
     - The first of commit and abort decides, and abort wins only when both
       come in one cycle. A later strobe or late field is ignored with a
       LATE_STROBE exception, and an accepted commit is never undone.
     - ``order_results``
   * - DR-15
     - An order is aborted or refused while its payload packet is still
       arriving. The rest of the packet would be taken as the start of the
       next order's payload and sent to the exchange.
     - high
     - The strategy sends every started packet through tlast. The
       controller discards the rest of a resolved or refused order's
       packet, and order start stays not ready until that tlast is taken.
       A packet of the wrong length ends the order with LENGTH.
     - ``order_results``
   * - DR-16
     - A late field arrives close to the deadline and its fold has not
       finished when the checksum beat is presented. The frame leaves good
       with a wrong checksum, and its retransmissions repeat it.
     - high
     - The resolution is taken in the cycle the MAC accepts beat 5. The
       frame goes good only if a commit has been sampled, every accepted
       fold has finished and all payload is in. A fold still in progress
       poisons the frame with DEADLINE. Fields taken by t+10 always finish.
     - ``late_sweep``, ``dv/unit/tx_spec`` (late fields in and next to
       the resolution cycle)
   * - DR-17
     - TSval counted the 1 us tick. After about 36 minutes of idle time it
       has moved by more than 2^31, the peer's PAWS check takes every new
       segment as old, and the session stalls.
     - medium
     - TSval counts a separate millisecond clock (``TS_DIV`` ticks of 1 us,
       1,000 by default), which keeps PAWS valid for 24 days. The 1 us tick
       still drives the RTO, delayed-ACK and long timers. RTT is measured by
       timing one segment at a time under Karn's rule.
     - ``tsval_clock``, ``dv/unit/timers``. The 36 minutes of idle time
       are not simulated.
   * - DR-18
     - The strategy starts orders back to back. Orders are never cut and go
       first, so a fast retransmission or a control segment waits without
       bound.
     - medium
     - After an order's tlast, order start stays not ready while a fast
       retransmission waits, or while any other request has waited more
       than ``MTOE_STARVE_LIMIT`` (256) cycles. That request then gets one
       frame that is not cut.
     - ``starve_guard``, ``dv/unit/tx_fair``
   * - DR-19
     - Reset arrives while a segment is open on the strategy stream (data
       sent, status not yet). The strategy joins those bytes to the next
       segment and keeps them when that segment is good.
     - high
     - Delivery remembers an open segment and its tdest in a flop. In the
       first cycle of reset the strategy port presents a bad status beat
       for that session, then the flop is cleared.
     - ``reset_traffic``
   * - DR-20
     - An abort or a peer RST returns a session's list while an RTO
       retransmission of that session is still reading a pinned segment.
       The page can be reserved and rewritten by the next order during the
       read.
     - medium
     - The list return waits while a retransmission of its session has a
       segment pinned, as it waits for a splice in flight.
     - ``dr20_close_pinned``, ``dv/unit/rtx_buf``, model run
       ``pipeline_return_pin``
   * - DR-21
     - The engine is in FIN-WAIT-2 with nothing outstanding. The peer
       aborts and its RST is lost. No timer runs, so the session waits for
       a FIN that never comes.
     - medium
     - Entering FIN-WAIT-2 arms the long timer with the TIME-WAIT interval,
       and its expiry closes the session. The model reaches the same end
       with a keepalive probe, which a closed peer answers with RST.
     - ``timers_misc``, ``dv/unit/rx_tcp``, model run
       ``protocol_fin_wait_2``
   * - DR-22
     - Two segments of one session are covered by one ACK. The second
       splice's pre-read of the list-head regfile lands in the first
       splice's write cycle, reads the old head and splices it again, so
       the free list loops. An ABORT or a partial-ACK lookup at that cycle
       would start from the freed head.
     - low
     - No fault in the RTL. The sequencer reads the head regfile only in
       an idle cycle, and every splice write is followed by an idle cycle,
       so each read sees the newest head. The rule and the lookup's port
       priority are now stated, and ``a_srec_fresh`` checks that the word
       used is fresh.
     - ``dv/unit/rtx_buf`` (``multi_splice_sweep``, fails with the write
       delayed one cycle), ``dr7_close_commit``, ``dr20_close_pinned``
   * - DR-23
     - A request has waited past the fairness bound. It is granted in the
       cycle after an order's tlast, and the next order started a cycle
       later withdraws it, so a strategy that starts whenever it can holds
       the request back without end.
     - high
     - No fault in the RTL. A frame granted under the fairness or fast
       retransmission hold is marked not cuttable, so it is never
       withdrawn. The interface now says so, and ``a_uncuttable_whole``
       checks that such a frame ends whole.
     - ``dv/unit/tx_fair`` case 7 (fails with the marking removed),
       ``starve_guard``
   * - DR-24
     - A prefetch pins the head segment at the second duplicate ACK, and a
       peer RST then closes the session, or an RTO retransmission is
       withdrawn and its session closed. The pin is never released and
       every retransmission stops.
     - high
     - Both cases were already released. A related fault was fixed: a
       held prefetch with no fast retransmission behind it kept the reader,
       so another session's RTO waited without bound. It now gives way and
       is read again later. The interface lists every release of a read
       without a frame, and ``a_closed_read_released`` checks the close.
     - ``dv/unit/tx_ctrl`` ``pin_release`` (its last case failed before
       the fix), ``dr20_close_pinned``, ``return_cut``, ``loss_recovery``
   * - DR-25
     - Three duplicate ACKs back to back, or an order started as an ACK of
       the same session ends, read the IP ID regfile in the write-back
       cycle and stamp a repeated IP ID.
     - medium
     - No fault in the RTL. The write-back is enabled in the cycle the last
       beat or the commit is taken, and the next launch of the session is
       at least one cycle later. The timing rule is now stated.
     - ``dv/unit/tx_ctrl`` back-to-back duplicate ACKs and order behind an
       ACK, ``a_read_after_write``
   * - DR-26
     - A RST launched before OPEN's broadcast completes after it and writes
       back the old connection's IP ID and FIN-sent bit, so the new SYN
       stamps the wrong IP ID and the later FIN the wrong sequence number.
     - medium
     - Write-backs and SND.NXT steps of frames launched before the OPEN
       broadcast are dropped, and the fresh flag is cleared only by a frame
       launched while fresh.
     - ``dv/unit/tx_ctrl`` reopen under a RST (failed before the fix)
   * - DR-27
     - A SYN retransmission granted in SYN-SENT is still reading the SYN
       slot when a peer's SYN starts the SYN-ACK rebuild of that slot.
     - medium
     - ``frame_busy`` from the frame engine holds a SYN-slot build while a
       frame of the session is granted or in flight, and the flags of a
       frame are those at its grant. The arbiter already holds every
       control-slot frame while ``tmpl_ready`` is low.
     - ``dv/unit/conn_mgr`` rebuild under a frame (failed before the fix),
       ``a_syn_build_idle``, ``simultaneous_open``
   * - DR-28
     - A session holds 63 pages and a host write lengthens a message type
       from one page to four. A start in the next cycle reads the new
       length with the ready bit judged on the old one, and its commit
       takes the list past the 64-page cap.
     - low
     - A type's ready bit is held low in the cycle after a write that
       changes its length, so that start is REFUSED. ``a_start_page_cap``
       checks every accepted start against the cap.
     - ``dv/unit/tx_spec`` length write with starts one to three cycles
       later at 61 to 63 pages (failed before the fix), ``ready_per_type``,
       ``page_limits``
   * - DR-29
     - The changed documents disagreed with each other: the parameter
       queue text ran into the frame bus text, two places still spoke of
       order templates, the memory table lacked the exception queue, and
       no cycle was given for the VLAN flag.
     - low
     - Texts corrected.
     - Reading check
   * - DR-30
     - An ABORT in SYN-RECEIVED lands before the SYN-ACK rebuild has
       started, and an OPEN follows at once. The old rebuild is granted
       in the cycle of the OPEN, rewrites the new SYN slot with the old
       peer's options and sets ``synack_ready`` in SYN-SENT.
     - medium
     - Pending SYN-ACK rebuilds and control-slot builds of the session
       are dropped when the OPEN's own build is granted. DR-60 moved the
       drop to the close.
     - ``dv/unit/conn_mgr`` (failed before the fix)
   * - DR-31
     - The same early ABORT followed by a BUILD instead of an OPEN. The
       rebuild runs after the BUILD, and the owed RST leaves with the
       addresses the BUILD wrote.
     - low
     - Fixed by DR-39.
     - ``dv/unit/conn_mgr`` (BUILD with a RST owed), ``abort_build_rst``
   * - DR-32
     - A RST from the SYN slot of a VLAN-tagged session had no test, so a
       wrong address mask for the tagged beats survived every test.
     - low
     - No RTL fault. Tests added.
     - ``abort_syn_received_shapes``, ``abort_syn_received_cut``
   * - DR-33
     - Nothing asserted that a RST requested before a session is opened
       again is never granted after it.
     - low
     - No RTL fault. Assertion ``a_rst_of_this_open`` added to the
       arbiter checker. Since DR-46 the arbiter drops no owed RST, and the
       assertion checks that OPEN waits for it.
     - ``dv/unit/tx_ctrl``, top-level tests that reopen sessions
   * - DR-34
     - A RST from the SYN slot cut by an order and sent again could reuse
       a stale address sum.
     - none
     - Not a fault, because the sum restarts at each launch.
     - ``abort_syn_received_cut``
   * - DR-35
     - A RST owed across a reopen in the same cycle as a new RST request
       of the session.
     - none
     - Not a fault. Requests and the published state move in the same
       cycle and events are at least two cycles apart, so an old RST
       cannot be requested in the opening cycle.
     - ``dv/unit/tx_ctrl``
   * - DR-36
     - ``una_moved`` left over across a close and reopen, or after a SYN
       retransmission.
     - none
     - Not a fault. OPEN resets the backoff, so the first expiry carries
       ``tev_first``, and every RTO event clears the bit.
     - ``dv/unit/rx_tcp``
   * - DR-37
     - ``tev_first`` after a restart that resets the backoff, RETRY of 1
       or 2, and a keepalive expiry beside an RTO expiry of the same
       session.
     - none
     - Behaves as documented. A limit expiry made ordinary by an ACK
       backs off from zero, so with RETRY of 2 the next expiry can
       already be the limit.
     - ``dv/unit/timers``, ``dv/unit/rx_tcp``, ``rto_limit_ack``
   * - DR-38
     - ABORT in SYN-RECEIVED lands while the SYN-ACK rebuild waits for a
       SYN retransmission in flight, and OPEN follows at once. OPEN's
       build is granted first and cancels the rebuild, so
       ``synack_ready`` never rises, and the arbiter drops the owed RST
       when the state leaves CLOSED. The RST that RFC 9293 section
       3.10.5 requires is never sent.
     - medium
     - The arbiter reports ``rst_owed``, and the connection manager holds
       the SYN-slot build of OPEN and BUILD while the RST of the session is
       owed and has a slot or a pending build to leave from. The rebuild
       runs first and the RST leaves from it. Since DR-60 the close drops
       the rebuild and the RST leaves from the SYN slot that OPEN built.
     - ``dv/unit/conn_mgr`` (OPEN with a RST owed, OPEN behind a held
       RST), assertion ``a_cmd_build_after_rst``, ``abort_open_rst``
   * - DR-39
     - The same ABORT followed by BUILD with new addresses. BUILD's build
       runs first, the old rebuild after it sets ``synack_ready``, and the
       RST goes out with the addresses and ports BUILD wrote.
     - medium
     - BUILD waits like OPEN, and its build cancels a rebuild left by the
       last connection, so its build is the last one of the slot.
     - ``dv/unit/conn_mgr`` (BUILD with a RST owed, BUILD with a rebuild
       pending), ``abort_build_rst``
   * - DR-40
     - A RST granted and then cut by an order is not in ``rst_reg``
       between the grant and the end of its cut frame, so a hold on
       ``rst_reg`` alone lets OPEN rewrite the slot before the RST is sent
       again.
     - medium
     - ``rst_owed`` also covers a granted RST until its frame ends, and
       the request cycle itself.
     - ``dv/unit/tx_ctrl`` (RST owed across a cut), assertion
       ``a_rst_owed_on_wire``
   * - DR-41
     - A RST owed in SYN-SENT and still waiting when the session closes
       from SYN-SENT can never be granted in CLOSED, so a hold on it would
       stall OPEN forever.
     - high
     - First the hold applied only while the session had a built slot or
       a pending or running build, and such a RST was dropped at reopen.
       DR-46 replaced that. The RST now leaves from the SYN slot in
       CLOSED, so the hold applies to every owed RST and never stalls.
     - ``dv/unit/conn_mgr`` (OPEN with a RST owed in SYN-SENT),
       ``dv/unit/tx_ctrl`` (RST without a built slot,
       ``rst_after_syn_sent``)
   * - DR-42
     - An ABORT is taken, and an order of the session commits in one of
       the next four cycles, before CLOSED is published. The order ends
       SENT and its frame leaves, but the RST carries the SND.NXT read at
       the take, 64 short for a 64-byte order, and the peer drops it as
       out of window. The RST of an RTO or keepalive retry limit has the
       same race.
     - high
     - The RST takes the frame engine's SND.NXT in the cycle
       ``ctl_valid`` is asserted, the first cycle with CLOSED published.
     - ``close_abort_start``, ``dv/unit/rx_tcp`` commit race (ABORT, RTO
       limit, keepalive limit), all failed before the fix
   * - DR-43
     - A READBACK taken in the cycle of a commit, or one cycle before it,
       returned SND.NXT without that commit, although the snapshot is
       specified as taken in the decide stage, two cycles after the take.
     - low
     - SND.NXT for the snapshot is read in the decide stage.
     - ``dv/unit/rx_tcp`` commit race (READBACK), failed before the fix
   * - DR-44
     - The other readers of SND.NXT taken at the take: the FIN end that
       CLOSE records, the peer's ACK checks and the recovery point. WINDOW
       sends an ACK, which takes SND.NXT when it is sent.
     - none
     - Not faults. CLOSE reaches the session engine only after every
       order of the session has resolved. An order that commits after the
       peer's segment is taken is still leaving, so the peer cannot have
       acknowledged it. A recovery point that misses such a commit only
       ends recovery at the older SND.NXT.
     - ``close_paths``, ``dr7_close_commit``, ``dv/unit/rx_tcp``
   * - DR-45
     - The pool holds only the reservation. A commit is captured in the
       cycle a four-page reclaim is picked, which keeps the sequencer busy
       for 11 cycles, and then a list return of its session or a detached
       list whose pin has dropped is picked ahead of it. The next order
       starts 4 cycles after the commit, with ``buf_rsv_ready`` high
       because the pool is empty, and its capture 11 cycles after the
       commit overwrites the slot. The first commit's pages are on no
       list, and if its session is still open its bytes cannot be
       retransmitted.
     - high
     - ``buf_rsv_ready`` is held low in every cycle after one with the
       commit slot full, so the next order cannot start until the waiting
       commit is linked or freed.
     - ``dv/unit/rtx_buf`` (``commit_slot_race``, both the list return and
       the detached list, failed before the fix), ``rtx_buf_pages``
       (``a_slot_free``, bounded at depth 32)
   * - DR-46
     - A peer's ACK in SYN-SENT fails SEG.ACK = ISS + 1 and owes
       <SEQ=SEG.ACK><CTL=RST>. Before the RST is granted, CLOSE (or the SYN
       retry limit) closes the session from SYN-SENT. The arbiter lets a
       RST use the SYN slot only in SYN-SENT or with ``synack_ready``, so
       the RST waits in CLOSED, OPEN does not wait for it, and it is
       dropped when the state leaves CLOSED. RFC 9293 section 3.10.7.3
       requires it to be sent.
     - medium
     - The arbiter remembers that the last state before CLOSED was
       SYN-SENT and sends the RST from the SYN slot in CLOSED, without
       options. DR-60 replaced that memory with a rule for every state.
       Every owed RST now has a slot, so the connection manager
       holds OPEN and BUILD on any owed RST, and the drop at reopen is
       gone.
     - ``dv/unit/tx_ctrl`` (``rst_after_syn_sent``), ``dv/unit/conn_mgr``
       (OPEN with a RST owed in SYN-SENT), both failed before the fix,
       assertions ``a_rst_slot`` and ``a_cmd_build_after_rst``,
       ``owed_rst_syn_sent``
   * - DR-47
     - ABORT in SYN-RECEIVED before the SYN-ACK rebuild has run. The host
       sees the ABORT done and writes the next connection's ``PEER_IP``
       and ``PORTS``. The rebuild reads them, and the owed RST leaves with
       the new peer's addresses and ports, so the old peer never gets it
       and the new peer gets a RST it cannot match.
     - medium
     - ``prm_ready`` is low while the session of the write owes a RST
       whose slot build is pending or running (``rst_unbuilt``), so the
       host's write waits until the rebuild has read the old parameters.
       In CLOSED no other build of the session can come before the RST
       leaves. DR-60 narrowed the hold to a build already running.
     - ``dv/unit/tx_ctrl`` (``prm_during_owed_rst``, which as
       ``prm_held_for_rst`` failed before the fix), ``dv/unit/conn_mgr``
       (rebuild running at the close), assertion ``a_prm_rst_unbuilt``,
       ``abort_synrcvd_prm_write``
   * - DR-48
     - Several requests wait behind a continuous stream of orders. The
       fairness hold counts from the last grant of any frame, so they are
       served one frame per hold, and the last of 32 waits about 32
       holds.
     - none
     - Stated as the rule in the interface specification (Readiness),
       because each hold costs the strategy a frame slot. Nothing is lost
       or repeated, and every request is served.
     - ``dv/unit/tx_fair``, ``starve_guard``, ``tx_arb_hold``,
       ``fair_hold_many``
   * - DR-49
     - A window probe built just before the peer's window update is taken
       is still sent, and ``wnd_blocked`` can be wrong for one cycle after
       a message length write.
     - none
     - Stated in the interface specification. The late probe is a valid
       ACK at SND.UNA - 1 that the peer answers, and a one-cycle error of
       ``wnd_blocked`` can at most move a probe.
     - ``window_probe_late`` for both cases, ``dv/unit/timers`` for window
       probes in general.
   * - DR-50
     - ``RETRY`` of 1. A partial ACK is taken after the timers flagged the
       first RTO expiry as the limit but before the session engine took
       it, and the connection is aborted although the peer made progress.
     - none
     - Stated in the interface specification. With ``RETRY`` of 1 the host
       asks for the abort at the first expiry, and the ACK would have had
       the same outcome a few cycles later. A fix needs the timers and the
       session engine to agree on which restart an expiry was counted
       after.
     - ``dv/unit/rx_tcp`` (RTO limit race), ``rto_limit_partial_ack``
   * - DR-51
     - Three back-to-back frames of one session with 16 payload bytes each
       while the session engine holds its verdicts back. The status entry of
       each segment waits at the head of delivery's beat FIFO, which fills,
       and the third status entry is pushed into the full FIFO and lost, so
       the strategy takes two segments under one status beat. With
       ``sev_ready`` held low while four events wait, the event FIFO loses
       the next event the same way.
     - medium
     - Stated as a rule of the unit boundary in the interface
       specification (Receive path): the verdict comes exactly three cycles
       after the event's handshake, and ``sev_ready`` is never low for more
       than five cycles in a row. ``mtoe_rx_tcp`` meets it by construction,
       and delivery's FIFO depths follow from it.
     - Assertions ``verdict_three_cycles``, ``verdict_only_after_take`` and
       ``sev_ready_within_six`` in every top-level test and in
       ``dv/unit/rx_tcp``, with ``beat_fifo_room`` and ``event_fifo_room``
       on the delivery side. Run in ``rx_b2b``, ``e2e_basic``, ``fuzz``
       (seed 1), ``dr7_close_commit``, ``session_reuse`` and
       ``reset_traffic``. These tests and ``dv/unit/rx_tcp`` hold
       ``sev_ready`` low for one cycle at a time only. The longer wait
       behind a full request queue is reasoned from the RTL and not reached
       by any test. On the delivery side the formal proofs
       ``rx_deliver_order`` and ``rx_deliver_status`` hold their session
       engine to the rule, with ``sev_ready`` low for up to five cycles,
       and assert that no FIFO of ``mtoe_rx_deliver`` is pushed while full
       (bounded, depth 26 in ``make formal`` and 35 in ``make
       formal-long``).
   * - DR-52
     - ``buf_close_valid`` repeated for one closed session in every cycle.
       A commit of that session waiting in the buffer's commit slot gives
       way to each list return, ``buf_rsv_ready`` stays low, and no order
       can start.
     - medium
     - Stated as a rule of the unit boundary in the interface
       specification (Session engine requests): a close is sent only as the
       session's published state turns to CLOSED, once per connection, so
       two closes of one session are at least four cycles apart and the
       commit is linked after at most one list return.
     - Assertion ``buf_close_once`` in every top-level test and in
       ``dv/unit/rx_tcp``. Closes are sent in ``e2e_basic``,
       ``dr7_close_commit``, ``session_reuse`` and ``fuzz`` (seed 1).
       ``dv/unit/rtx_buf`` (``commit_slot_race``) covers the commit slot.
   * - DR-53
     - A parameter write held behind a MAC stall. In SYN-SENT the SYN
       retransmission is granted and ``tready`` stays low. A crossed SYN
       moves the session to SYN-RECEIVED, the SYN-ACK rebuild waits for
       ``frame_busy``, and the host ABORTs and writes ``PEER_IP``.
       ``rst_unbuilt`` holds ``prm_ready`` low for the whole stall, and
       every later AXI4-Lite write waits behind it.
     - medium
     - Fixed by DR-60.
     - ``owed_rst_write_stall``, and see DR-60.
   * - DR-54
     - Two RSTs owed by one session. In SYN-RECEIVED with the rebuild
       waiting, a bad ACK owes <SEQ=SEG.ACK><CTL=RST> and an ABORT then
       owes <SEQ=ISS+1><CTL=RST>, and the arbiter keeps one flag and one
       SEQ per session. The specification said that no owed RST is ever
       dropped.
     - medium
     - Stated in the interface specification: every request writes the
       session's SEQ word, so the last request before the grant cycle
       gives the SEQ. A request in the grant cycle was lost, because the
       grant cleared the flag, so the ABORT's RST could be lost behind an
       out-of-window one. The arbiter now keeps the flag set for a RST
       requested in the grant cycle, and that RST leaves next.
     - Assertion ``a_rst_seq_last`` in ``dv/unit/tx_ctrl`` and every
       top-level test. ``dv/unit/tx_ctrl`` (two RSTs of one session)
       fails without the fix.
   * - DR-55
     - DELETE of a session that still owes a RST, then the same 4-tuple
       inserted and opened on another session. The new SYN can leave
       before the old connection's RST, and the peer resets the new
       connection.
     - low
     - Fixed by DR-59.
     - ``owed_rst_delete``, and see DR-59.
   * - DR-56
     - The cycle in which OPEN clears ``tmpl_ready`` was not given. If it
       fell when OPEN is taken, an ABORTed ESTABLISHED session whose RST
       waits behind a MAC stall would lose its slot, and OPEN would wait
       for the RST forever.
     - low
     - Stated in the interface specification as the RTL does it:
       ``tmpl_ready`` falls only in the cycle after OPEN's ``open_*``
       broadcast, after OPEN's SYN-slot build, which itself waits for the
       owed RST.
     - Assertion ``a_tmpl_ready_falls_at_open`` in ``dv/unit/conn_mgr`` and
       every top-level test. ``abort_open_rst`` holds the MAC while OPEN
       waits.
   * - DR-57
     - The fairness wait was said to restart at the grant of any frame not
       withdrawn. If orders restarted it, orders shorter than 256 cycles
       would never raise the hold. The bound given for 32 owed ACKs left
       out the order in flight at each hold.
     - low
     - Stated in the interface specification as the RTL does it: only
       control and retransmission grants restart the wait. The bound is
       about 32 x 560 cycles (54 us) with 1,024-byte orders.
     - Assertion ``a_wait_orders_ignored`` in ``dv/unit/tx_fair``, which
       covers the hold, and every top-level test.
   * - DR-58
     - The Reset section said every register returns to its reset value,
       but the register map gave none for the session parameter
       registers.
     - low
     - The register map now says that reset sets the parameter shadows to
       0, keeps the per-session copies in the units and returns the
       message lengths to unset.
     - ``dv/unit/regs`` reads every register after reset, the parameter
       shadows included. ``probe_reset_copies`` opens a session on the
       copies kept in the units, and
       ``probe_reset_lengths`` checks the cleared ISN shadow and the unset
       message lengths.
   * - DR-59
     - ABORT of an ESTABLISHED session while the MAC holds ``tready`` low,
       then DELETE, INSERT of the same 4-tuple on another session and OPEN
       of that session. DELETE ended before the RST had left, so the new
       SYN could leave first and the peer would reset the new connection.
     - low
     - DELETE checks that the session is CLOSED itself and then waits until
       ``rst_owed`` of the session has fallen before it sends the delete to
       the lookup. Its ``cmd_done`` comes correspondingly later. No RST is
       requested after the first CLOSED cycle, so the flag sampled after
       the check cannot rise again.
     - ``dv/unit/conn_mgr`` (DELETE with a RST owed, failed with the wait
       removed), assertion ``a_delete_after_rst``, ``owed_rst_delete``,
       ``owed_rst_syn_sent`` (DELETE with the RST held at the MAC)
   * - DR-60
     - The held parameter write of DR-53, and the same hold after an ABORT
       in ESTABLISHED whose control-slot build had not started.
     - medium
     - A build that has not started when the session closes is dropped,
       and no build of a CLOSED session starts except that of OPEN and
       BUILD. A RST without a built control slot leaves from the SYN slot
       that OPEN built, without options, and waits only while a build of
       the session runs (``tmpl_building``). ``rst_unbuilt`` covers only
       that build, so the hold lasts one build at most, and the write is
       answered within 200 cycles under a MAC stall.
     - ``dv/unit/conn_mgr`` (rebuild dropped at the close, rebuild running
       at the close, control-slot build dropped or running at an ABORT),
       ``dv/unit/tx_ctrl`` (``prm_during_owed_rst``,
       ``rst_without_slot``), each failed with the drop or the new slot
       rule removed, assertions ``a_rst_slot``, ``a_no_build_after_close``
       and ``a_rst_unbuilt_build``, ``abort_synrcvd_prm_write``,
       ``owed_rst_write_stall``, ``owed_rst_write_bound``
   * - DR-61
     - A RST from the SYN slot and a SYN-ACK rebuild of the same session
       granted in one cycle, for the answer <SEQ=SEG.ACK><CTL=RST> to a bad
       ACK in SYN-RECEIVED, which now leaves before the rebuild.
     - none
     - Not a fault. ``frame_busy`` is high in the grant cycle, so the
       rebuild waits for the whole RST frame, and a rebuild granted first
       raises ``tmpl_building`` in the next cycle, before the RST can be
       granted.
     - Assertions ``a_rst_slot`` and ``a_syn_build_idle``
   * - DR-62
     - After the change, whether a RST carries timestamps depends on
       whether the slot's build started before the close, which the host
       cannot see. A test that expects the agreed timestamps on every RST
       fails when the rebuild waited for a held SYN retransmission.
     - low
     - Stated in the interface specification: a RST from the SYN slot
       before the rebuild has no options. RFC 7323 section 3.2 only
       recommends the option on a RST, and the peer accepts it without.
       The top-level checker accepts a RST without options only until a
       SYN-ACK or a frame from the control slot of the connection has
       left, and otherwise expects exactly the agreed timestamps.
     - ``abort_synrcvd_prm_write`` (both forms), ``owed_rst_syn_sent``
   * - DR-63
     - Behind a continuous stream of orders, every ACK granted in the idle
       cycle after an order's tlast and withdrawn by the next start gave
       the fairness wait back one cycle short, because the kept count was
       restored without the cycle of the withdrawal report. With about
       eight such withdrawals between holds, an order tlast 257 to 263
       cycles after the last grant was followed directly by the next
       order, and the hold came one order frame late.
     - low
     - The withdrawal restores the kept count advanced by that cycle.
     - ``fair_hold_many`` on seeds 1 to 3 (failed before the fix),
       assertion ``a_wait_withdrawal`` in ``dv/unit/tx_fair`` (fails with
       the old restore), ``tx_arb_hold``
   * - DR-64
     - A retransmission granted in the cycle after a control frame's grant
       withdraws that frame, and an order start in the next cycle can
       withdraw the retransmission too. The second grant had replaced the
       kept count with one counted from the first grant, so the wait
       restarted at a grant that was withdrawn, and a request could wait
       up to another 256 cycles.
     - low
     - The arbiter keeps one count for each of the two frames that can be
       open at once, and a withdrawn older frame hands its count to the
       newer one.
     - ``tx_arb_hold`` (the wait from the last grant that stands, and a
       cover of a withdrawal with two frames open), assertion
       ``a_wait_stands``. No simulation test is known to reach the case.
   * - DR-65
     - A SYN retransmission granted in SYN-SENT behind an order frame read
       its SEQ from SND.UNA one cycle after the grant. When the peer's
       SYN-ACK completed the handshake in that cycle, the SYN left with
       SEQ = ISS + 1, and its end moved SND.NXT to ISS + 2, so every later
       frame of the connection was one byte ahead.
     - high
     - The arbiter offers a SYN or SYN-ACK with SND.UNA read in the grant
       cycle, in which the published state still shows the handshake
       state, and the frame engine takes that SEQ.
     - ``syn_rto_at_synack`` (a sweep of the SYN-ACK's arrival against
       the RTO behind an order frame, failed before the fix)
   * - DR-66
     - Under a continuous stream of orders, a control frame granted in a
       gap between two orders is withdrawn or cut by the next order start,
       but its grant had already moved the round-robin pointer past its
       session. Each such grant moved the pointer on, so the frame sent in
       the next starvation hold belonged to whichever session the pointer
       had reached. Some sessions got several turns while a new session's
       SYN waited 4,091 cycles against the 3,872 that round robin allows.
     - medium
     - A cut or withdrawn control frame puts the pointer back on its own
       session, so it keeps its turn.
     - ``syn_behind_orders`` on seeds 1 to 4 (failed before the fix)
   * - DR-67
     - Session 1's RTO retransmission is read while an order (or a frame
       held by the MAC) is on the wire, and its segment stays pinned while
       it waits for the grant. Session 0 then gets its third duplicate ACK.
       The FAST request needs the reader, but only a PREFETCH gives way to
       another session's request, and ``fs_abort`` cuts only a frame in
       flight. The RTO frame cannot be granted either, because no lower
       class is granted while the FAST request waits. Neither frame ever
       goes, ``arb_hold`` keeps order starts low after the order's tlast,
       and the whole transmit side stops until SND.UNA of session 1 moves.
     - high
     - Not a fault of the RTL, which already lets a held RTO read go for
       another session's FAST request, reads it again once the reader is
       free and counts no cut. The interface now lists this release among
       the reads let go without a frame.
     - none yet at the ports
   * - DR-68
     - Session 1's RTO retransmission was cut once (by an order or by an
       earlier ``fs_abort``) and is on the wire again when session 0's
       third duplicate ACK comes in. The interface says the fast
       retransmission cuts that frame, while the cut rule and ``fs_abort``
       say a frame cut once is not cut again. Under the cut rule the fast
       retransmission waits for the whole frame, up to 137 beats (1,024
       bytes of payload), about 290 cycles at 10 Gb/s, and the known issues
       give only the cut case (11 to 13 cycles).
     - medium
     - The cut-once rule is gone. Every attempt can be cut, except a frame
       that ends a hold (DR-78), so the fast retransmission cuts the RTO
       frame as on its first attempt.
     - ``recut_order_fast`` (13 to 16 cycles with the duplicate ACKs at
       one beat per cycle), ``fast_cuts_rto``
   * - DR-69
     - ``fs_abort`` cuts session 1's RTO retransmission for session 0's
       fast retransmission. After that frame the RTO retransmission is
       granted again and cannot be cut. An order started while it is on
       the wire waits for its tlast, so beat 0 comes up to about 290
       cycles after the start, while the interface gives 3 to 5 cycles
       behind any lower-class frame and ``s_start_ready`` stays high.
     - medium
     - The cut-once rule is gone, so the order cuts the frame on every
       attempt. Only a frame that ends a hold is sent whole, and the
       interface gives that wait beside the 3 to 5 cycle figure.
     - ``recut_fast_order``, ``recut_order_order``, ``recut_ctl_order``,
       ``cut_withdrawn`` (4 to 5 cycles)
   * - DR-70
     - A late field for beat 20 is taken in the cycle payload beat 20 is
       accepted, for example in r-2 as the message's last beat. One
       reading treats the beat as not yet received, so the field is
       merged and its entry given back in that cycle. The other treats it
       as received, so the field is ignored with a LATE_STROBE record. The
       order is SENT either way, but the bytes on the wire and the
       exception stream differ.
     - none
     - The interface already gives this case under Where requests meet (a
       late field and its payload beat in one cycle: the late field's bytes
       win), so the field is merged.
     - ``overlay_shared`` (a field for beat 16 in the cycle beat 16 is
       accepted)
   * - DR-71
     - A late field whose bytes all lie past the message arrives after the
       order is resolved, or in the deadline cycle. One rule drops such a
       field whatever its beat with no record, and another raises
       LATE_STROBE for every field after the resolution. The exception
       stream and its counter differ.
     - low
     - State that every field after the resolution raises LATE_STROBE,
       and that the silent drop applies only up to the resolution.
     - none yet
   * - DR-72
     - A parameter write for session 3, which owes a RST, is taken while
       session 5's control-slot build runs and session 3's rebuild is
       already on ``bld_*`` waiting for the port. ``tmpl_building`` is high
       from ``bld_valid``, so the write waits for two builds, not the one
       that the budget counts. Recomputed, ``bvalid`` comes within about
       80 cycles with ``tready`` low, 286 at 10 Gb/s and 784 whatever the
       MAC does. All stay inside 200, 300 and 1,300, with 14 cycles of
       margin left at 10 Gb/s.
     - low
     - Correct the budget in the architecture to two builds, or raise
       ``bld_valid`` only when the template unit can start the build.
     - none yet
   * - DR-73
     - The register map says a parameter write waits past w + 2 only while
       a build of a session owing a RST runs, but ``rst_unbuilt`` counts a
       build from ``bld_valid``. If the build of an OPEN held for an owed
       RST, or a SYN-ACK rebuild held by ``frame_busy``, is already on
       ``bld_*``, then after an ABORT with the MAC stalled, new parameters
       and an OPEN, a ``MSG_LEN01`` write of that session is held until the
       MAC lets the RST go. That breaks the 200-cycle bound with
       ``tready`` low and blocks every later register write.
     - medium
     - Raise ``bld_valid`` only when the build can start (no owed RST for
       OPEN and BUILD, ``frame_busy`` low for a SYN-slot build), and say so
       in the ``bld_*`` and ``tmpl_building`` rows.
     - none yet
   * - DR-74
     - With no RST owed, the host writes ``VLAN_TAG`` of a session while
       that session's OPEN build starts. The interface says only that a
       build started after the write sees it. Whether the SYN carries the
       tag when the write is stored in the build's read cycle or later is
       not given, nor what the regfile returns for a read and a write of
       one word in the same cycle.
     - low
     - State that a build uses the values stored by the edge before its
       read cycle, which the wrapper gives as old data on a same-cycle
       read and write, and that a write made while a command of its
       session is in progress may or may not reach that command's build.
     - none yet
   * - DR-75
     - A parameter write is taken in w and ``rst`` is high from w + 2. The
       register map keeps it because its response is valid in the first
       cycle of reset, while the bus rules say no response is pending
       during reset. A host whose AXI4-Lite master is not reset sees
       ``bvalid`` in that cycle under one reading and never under the
       other.
     - low
     - Say that ``bvalid`` is low in every reset cycle, so such a write is
       kept in every unit but never answered.
     - none yet
   * - DR-76
     - Session 0 holds a PREFETCH, session 1's PREFETCH waits, and session
       2's RTO request takes the reader, so session 0's PREFETCH gives way.
       Session 1 has no FAST or RTO request, so the exception does not
       apply, and "the newest" can mean either session 1's request or
       session 0's re-queued one. Which session's third duplicate ACK then
       meets the loss-recovery figure differs.
     - low
     - State that the waiting entry keeps the PREFETCH whose second
       duplicate ACK came last, and that a PREFETCH that gives way is
       dropped unless the entry is empty or its session has a FAST or RTO
       request of its own.
     - none yet
   * - DR-77
     - Fast retransmissions of other sessions, one every 50 to 330
       cycles, cut session B's 1,024-byte RTO retransmission on every
       attempt. Each one is sent whole and restarted the shared wait, so
       B never reached the limit and no frame of B ended a hold. The
       removed rule had sent B whole on its second attempt.
     - high
     - Fast retransmissions, which hold order starts on their own, neither
       count as waiting nor restart the wait. B's cut puts its count back,
       so B passes the limit and its next grant ends a hold and is sent
       whole.
     - ``tx_arb_hold`` (``a_wait_stands``), ``dv/unit/tx_fair``
   * - DR-78
     - A fast retransmission is requested while a frame that ends a hold
       is on the wire. Readiness said that frame is sent whole, while the
       class order and Retransmission reads said the fast retransmission
       cuts another session's RTO retransmission.
     - medium
     - A frame that ends a hold is cut by nothing. The interface says so
       in all three places, and the known issues give the wait (up to 137
       beats, once per hold).
     - ``fast_behind_hold``, assertion ``a_uncuttable_whole``
   * - DR-79
     - Peers of 31 sessions leave fast retransmission requests that
       overlap, each made while the one before waits. ``s_start_ready``
       stays low after an order's tlast while any fast retransmission
       waits, so no order starts for about 31 frames (27 us), against the
       one frame per hold that Readiness gives.
     - medium
     - None yet. Ending the start hold at its first grant would bound it
       to one frame, and it is listed in the known issues.
     - none yet
   * - DR-80
     - The 3 to 5 cycle start figure ignored the frames that are sent
       whole, "ends a hold" was not defined, and for a message launched
       after its start the cycle t of the cut rule was open.
     - low
     - Readiness defines a frame that ends a hold (granted with the wait
       past the limit, or a fast retransmission granted while starts are
       held after an order's tlast), the MAC transmit rules give the wait
       behind it, and t is the launch cycle.
     - ``start_behind``, ``recut_ctl_order``
   * - DR-81
     - The Readiness example added the 257-cycle wait to the order in
       flight, which overlap, and with 1,024-byte orders ACKs leave whole
       in the launch delay of each order, so 32 x 560 cycles was wrong
       either way.
     - low
     - The example uses 88-byte orders, which launch at once, and gives
       about 300 cycles per hold.
     - ``fair_hold_many``
   * - DR-82
     - The architecture still stated the removed rule and counted the wait
       from any control or retransmission grant.
     - low
     - Rewritten to the rule of the interface.
     - none (a document)
   * - DR-83
     - An RTO retransmission is cut by a fast retransmission, which an
       order then cuts. The hand-over of DR-64 was stated for a withdrawn
       older frame only, so the wait would come back about 100 cycles
       short.
     - low
     - A cut puts the count back as a withdrawal does, and the fast
       retransmission is not counted, so the RTO frame's cut puts back its
       own count.
     - ``tx_arb_hold`` (``a_wait_put_back``, ``a_wait_stands``)
   * - DR-84
     - A DUPACK is granted with three more owed and then cut. The
       interface did not say whether the cut one is owed again beyond the
       three.
     - low
     - The count stays at three, so the cut DUPACK is not sent again. The
       peer needs only three, and the interface says so.
     - none yet
   * - DR-85
     - Under the new rule a retransmission is withdrawn in every gap
       between back-to-back orders. The interface did not say whether a
       withdrawn retransmission keeps its pinned segment, and a kept pin
       would block its next read.
     - low
     - ``rr_done`` also follows a withdrawn retransmission frame, as the
       frame engine already did, and the interface says so.
     - ``recut_starve_bound``
   * - DR-86
     - RTO requests of sessions 0 to 3 come every 150 to 228 cycles behind
       aborted orders started 1 to 5 cycles apart, and CLOSED session 5
       owes a RST. Every hold went to an RTO retransmission by class
       order, and the RST granted between two orders was cut every time,
       so it never left. The removed rule had sent it whole on its second
       attempt.
     - high
     - A hold served by an RTO retransmission while a control frame waits
       makes the next hold the control class's turn, so the control frame
       goes ahead of any RTO retransmission there (a fast retransmission
       still comes first).
     - ``hold_turn``, ``dv/unit/tx_ctrl`` (``held_write_bound``),
       assertion ``a_rto_before_control``
   * - DR-87
     - Session 5's fast retransmission is on the wire when its peer's next
       duplicate ACKs ask for another. That FAST cannot be read before the
       frame ends, and the RTO offer did not count it, so session 1's held
       RTO retransmission was granted ahead of it, against the class order.
     - medium
     - A FAST of a session with an open retransmission frame keeps RTO
       frames back without taking the held descriptor away. Once that
       frame ends, the FAST takes the reader as any other does.
     - ``owed_rst_write_paced`` (seed 2), assertion ``a_fast_before_lower``
