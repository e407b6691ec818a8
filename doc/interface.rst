Maulstick-TOE interface specification
=====================================

This page specifies what is seen at the ports and registers of ``mtoe_top``,
and the boundaries between its units. Every figure and rule that a
testbench needs is given here once. Widths and codes are named in
``rtl/mtoe_defs.vh``; the register header for software is
``sw/mtoe_regs.h``.

The engine runs on one clock (``clk``, 333 MHz) with one synchronous,
active-high reset (``rst``). Per-session signals are flat vectors with
session ``s`` at bits ``[s*W +: W]``. All sequence arithmetic is modulo
2^32.

.. contents::
   :local:
   :depth: 1

Ports
-----

.. list-table:: Clock, reset and MAC interfaces
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The engine clock, 333 MHz.
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high. See `Reset`_.
   * - ``s_mac_rx_tdata``
     - in
     - 64
     - Received frame beat, byte 0 of the frame in bits [7:0]. FCS already
       stripped.
   * - ``s_mac_rx_tkeep``
     - in
     - 8
     - All ones except on the last beat, where it is a contiguous run from
       bit 0.
   * - ``s_mac_rx_tvalid``, ``s_mac_rx_tready``
     - in, out
     - 1, 1
     - Handshake. ``tready`` is high in every cycle except in reset, so the
       engine never backpressures the MAC.
   * - ``s_mac_rx_tlast``
     - in
     - 1
     - Last beat of the frame.
   * - ``s_mac_rx_tuser``
     - in
     - 1
     - Frame bad (FCS or PHY error), valid on the last beat.
   * - ``m_mac_tx_tdata``, ``m_mac_tx_tkeep``
     - out
     - 64, 8
     - Transmitted frame beat, byte order and tkeep as on receive.
   * - ``m_mac_tx_tvalid``, ``m_mac_tx_tready``
     - out, in
     - 1, 1
     - Handshake. ``tvalid`` stays high from the first beat of a frame to
       its last beat, so the MAC never underruns.
   * - ``m_mac_tx_tlast``
     - out
     - 1
     - Last beat.
   * - ``m_mac_tx_tuser``
     - out
     - 1
     - Abort, only with ``tlast``. The MAC ends the frame with a bad FCS.

.. list-table:: Order channel
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_start_valid``, ``s_start_ready``
     - in, out
     - 1, 1
     - Order start handshake. The start cycle t is the cycle of the
       transfer.
   * - ``s_start_session``
     - in
     - 5
     - Session of the order.
   * - ``s_start_type``
     - in
     - 2
     - Message type, which selects the message length.
   * - ``s_order_tdata``, ``s_order_tkeep``
     - in
     - 64, 8
     - Payload beat. Byte 0 of the beat is payload byte ``8k`` of beat k.
   * - ``s_order_tvalid``, ``s_order_tready``
     - in, out
     - 1, 1
     - Payload handshake.
   * - ``s_order_tlast``
     - in
     - 1
     - Last payload beat of the order.
   * - ``s_late_valid``
     - in
     - 1
     - Late field strobe.
   * - ``s_late_beat``
     - in
     - 7
     - Payload beat index of the field.
   * - ``s_late_mask``
     - in
     - 8
     - Bytes of the beat that the field replaces.
   * - ``s_late_data``
     - in
     - 64
     - New bytes, in the beat's byte lanes.
   * - ``order_commit``, ``order_abort``
     - in
     - 1, 1
     - One-cycle strobes for the order in flight.
   * - ``m_result_valid``
     - out
     - 1
     - One-cycle result strobe, one per accepted start.
   * - ``m_result_session``
     - out
     - 5
     - Session of the order.
   * - ``m_result_code``
     - out
     - 3
     - Result code, see `Order results`_.
   * - ``m_result_seq``
     - out
     - 32
     - The sequence number the frame carried (SND.NXT at launch).
   * - ``order_ready``
     - out
     - 128
     - One bit per session and message type, bit ``s*4 + t``, see
       `Readiness`_.

.. list-table:: Strategy receive, host and exceptions
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_strat_tdata``, ``m_strat_tkeep``
     - out
     - 64, 8
     - Delivered payload. tkeep is a contiguous run from bit 0, and zero on
       the status beat.
   * - ``m_strat_tvalid``
     - out
     - 1
     - Beat valid. There is no tready: the strategy takes every beat.
   * - ``m_strat_tlast``
     - out
     - 1
     - Set only on the status beat that ends a segment.
   * - ``m_strat_tdest``
     - out
     - 5
     - Session.
   * - ``m_strat_tuser``
     - out
     - 1
     - On the status beat, high when the segment's bytes are good.
   * - ``s_axil_*``
     - in/out
     - 12-bit address, 32-bit data
     - AXI4-Lite slave (AW, W, B, AR, R channels, no protection bits).
   * - ``m_exc_tdata``
     - out
     - 64
     - Exception record, see `Exception records`_.
   * - ``m_exc_tvalid``, ``m_exc_tready``
     - out, in
     - 1, 1
     - Handshake, single-beat records.

MAC transmit rules
------------------

Every frame is emitted whole, with ``tvalid`` high from its first beat to
its ``tlast``. A frame the engine abandons ends on its next beat with
``tlast`` and ``tuser`` set: a poisoned order, or a control frame or
retransmission that is cut by a higher class. The MAC turns ``tuser`` into
a bad FCS, so the peer never sees the frame. A cut frame changes no state,
and its request is sent again later. An order frame is never cut. Any
other frame can be cut on every attempt, by an order or by a frame of a
higher class, except a frame that ends a hold (see Readiness), which is
sent whole.

When an order starts in cycle t while a lower-class frame is in flight,
the frame ends with a cut beat (``tlast`` and ``tuser`` set) placed right
behind its beat on the wire. If the MAC accepts a beat of the frame in t,
the beat presented in t+1 is already the cut beat. Otherwise the beat
presented in t stays until it is accepted, and the cut beat follows it.
The order's beat 0 is presented in the cycle after the cut beat is
accepted. For example, with a MAC that takes a beat every cycle, beat 2 of
a duplicate ACK accepted in t gives the cut beat in t+1 and the order's
beat 0 in t+2. Beat 0 therefore comes 3 to 5 cycles after the start at
10 Gb/s pacing, and 2 cycles after it with a MAC that takes every beat.
For a message launched after its start (see Payload), t is the launch
cycle. Behind a frame that ends a hold the order waits for that frame's
``tlast``, up to 137 beats for a retransmission of 1,024 bytes (about 290
cycles at 10 Gb/s).
A control frame or retransmission
granted in the cycle before an order start, whose first beat has not yet
been presented, is withdrawn without a beat on the wire, unless it was
granted under the start hold described below.

The transmit header is 54 bytes (Ethernet, IPv4 without options, TCP
without options), 58 bytes with an 802.1Q tag, 66 bytes with the
timestamp option (NOP, NOP, TS) and 70 bytes with both. Payload follows the
header directly. The TCP checksum is carried in beat 6 in every variant.
IP ID increments by one per good frame of a session, IP flags have DF set,
and no IP options are sent. Frames shorter than 60 bytes (a pure ACK of 54
or 58 bytes) are sent unpadded, and the MAC pads them. A SYN carries its
options in the order NOP, NOP, timestamps (when requested), MSS, then NOP,
window scale (when requested), so TSval and TSecr sit at the same bytes as
in every later frame.

A RST sent before the control slot is built is read from the SYN slot but
carries neither MSS nor window scale. It has the timestamp option only
when the slot has been rebuilt for a SYN-ACK with timestamps agreed
(``synack_ready`` set). Otherwise the slot still holds the SYN that OPEN
built, and the RST has no options, as in SYN-SENT. Its header is therefore
54, 58, 66 or 70 bytes like any other frame, with a data offset of 5 or 8.
For example, an ABORT in SYN-RECEIVED after a peer SYN with timestamps and
window scale sends a 66-byte RST (no VLAN tag) at SEQ = ISS + 1 with TSecr
zero once the rebuild has run. If the MAC held a SYN retransmission when
the peer's SYN arrived, the rebuild has not started by the ABORT, and the
RST is 54 bytes. RFC 7323 section 3.2 asks for the timestamp option in a
RST only as a recommendation, and a RST without it is acceptable to the
peer.

In a simultaneous open the engine answers the peer's SYN with a SYN-ACK.
It is the SYN frame with flags SYN and ACK, SEQ equal to the ISN, ACK
equal to RCV.NXT and an unscaled window. Before it is sent the SYN slot
is rebuilt so that it carries only the options agreed with the peer's SYN
(RFC 7323 sections 2.2 and 3.2). MSS is always present. Window scale is
present only if it was requested and the peer's SYN carried it, and
timestamps likewise. With timestamps on, TSecr is TS.Recent. A SYN
retransmitted after that rebuild carries the same reduced options. For
example, a session that requests both options and meets a SYN without
timestamps sends a 62-byte SYN-ACK (MSS and window scale, no VLAN tag)
whose TCP header is 28 bytes.

The arbiter grants frames in this class order: an order, a fast
retransmission, an RTO retransmission, then control segments round-robin
across sessions. From the cycle a retransmission is requested until it is
granted, no frame of a lower class is granted, also while its segment is
still being read from the buffer, except at a hold that is the control
class's turn (see Readiness). The buffer reads one segment at a time
and holds it until its frame ends, so a fast retransmission requested
while another session's RTO retransmission is on the wire cuts that frame
before its own segment is read. Its beat 0 then follows the cut beat
after the frame end is reported and the segment is read, and the RTO
retransmission is sent again after it. An RTO retransmission that ends a
hold is not cut, and the fast retransmission follows its ``tlast``.
A control frame that is cut or withdrawn keeps its
session's turn, so the round robin moves past a session only when one of
its control frames has been sent whole. Control segments carry the RCV.NXT and window current when
they are sent, so several ACK requests of a session go out as one frame.
Duplicate ACKs are counted per session because the peer needs to see three
of them. Up to three are owed besides one already granted, so six
out-of-order segments behind a stalled MAC give four DUPACK frames. A cut
DUPACK is owed again within the same three, so with three already owed it
is not sent again.

Order channel
-------------

The strategy starts an order with ``s_start_valid`` in cycle t, then sends
its payload on ``s_order_*`` and finally strobes ``order_commit`` or
``order_abort``. Meanwhile the engine is already sending the frame. On an
idle link beat 0 of the frame is on the MAC interface in cycle t+2. The
beat that carries the TCP checksum (beat 6) is held until the order is
resolved, so a frame the strategy abandons can still be poisoned.

Payload
~~~~~~~

Payload beats are taken one per cycle from the start cycle on. Every
started payload packet must be sent through ``tlast``, whatever the order's
result, including REFUSED. When an order is resolved before its packet is
complete, the engine discards the rest of the packet, and ``s_start_ready``
stays low until that ``tlast`` has been taken. A packet whose ``tlast``
falls on a beat count other than ``ceil(len/8)`` for the message type, or
whose last ``tkeep`` disagrees with the length, ends the order with result
LENGTH.

A message of B = ceil(len/8) beats is launched in cycle t when B is at most
11 (88 bytes) and in cycle t + B - 11 otherwise, so the whole payload can
arrive before the deadline. Beat 0 is then on an idle link two cycles
after the launch. The 2-cycle start-to-wire figure applies to messages of
up to 88 bytes.

Late fields
~~~~~~~~~~~

A late field replaces the bytes selected by ``s_late_mask`` in payload beat
``s_late_beat``. Fields are held in an overlay in which the newest write to
a byte wins. A field for a beat that has not arrived yet is merged when the
beat arrives. A field for a beat that has arrived is folded into the
checksum with the incremental update of RFC 1624 section 3. Late fields
are accepted for beats 0 to 15 until the order is resolved. A late field
for an already received beat at index 16 or more, or any late field after
the order is resolved, is ignored and raises a LATE_STROBE exception. The
overlay for beats 16 and up has eleven entries, one per beat, enough for
one field per cycle from t to t+10. Fields for one beat share its entry,
the newest byte winning, so twelve fields over nine beats all fit. An
entry is given back in the cycle its payload beat is accepted, and a field
for another beat can take it from the next cycle on. A field for another
beat that finds every entry taken is ignored the same way.
Late bytes past the message length are dropped, and a field whose bytes
all lie past it is dropped whatever its beat, with no record. No field sent by t+10 is
refused, because beat 16 cannot arrive before t+16.

Deadline
~~~~~~~~

The deadline is the cycle after the MAC accepts beat 5 of the order frame.
At 10 Gb/s the MAC takes a beat every 2 or 3 cycles (fifteen beats in 32
cycles), so on an idle link beat 5 is accepted in t+12 at the earliest
and the deadline is t+13 at the earliest. The engine samples the order's
state in the cycle the MAC accepts beat 5 (the cycle before the deadline)
and decides the checksum beat then.

A commit sampled in the cycle the MAC accepts beat 5, or earlier, counts.
A late field sampled in the same cycle as the deciding commit is still
taken under the rules of `Late fields`_. If it is folded and its fold
cannot finish by then, the order ends
DEADLINE. The first of ``order_commit`` and ``order_abort`` to be sampled
decides the order. When both are sampled in the same cycle, abort wins. Any later
strobe or late field for the order is ignored and raises a LATE_STROBE
exception, so an accepted commit is never undone.

.. list-table:: Outcome at the deadline
   :header-rows: 1
   :widths: 60 40

   * - Case, sampled in the cycle the MAC accepts beat 5
     - Outcome
   * - Commit sampled, all payload received, no late-field fold in
       progress, SND.NXT + len within SND.UNA + SND.WND, session
       ESTABLISHED or CLOSE-WAIT
     - Correct checksum, frame completes good, SENT
   * - Abort sampled at or before the deadline
     - Beat 6 is the last beat with tlast and tuser, ABORTED
   * - Neither sampled, payload incomplete, or a fold still in progress
     - As abort, DEADLINE, exception raised. An abort sampled in the
       deadline cycle itself turns this into ABORTED. The order is still
       resolved in the cycle the MAC accepts beat 5, so a late field in
       the deadline cycle raises LATE_STROBE, with or without that abort.
       A commit sampled in the deadline cycle raises LATE_STROBE with aux
       0 when it comes alone, and no record when that abort comes with
       it.
   * - Commit, but SND.NXT + len would pass SND.UNA + SND.WND
     - As abort, WINDOW
   * - Commit, but the session has left ESTABLISHED and CLOSE-WAIT
     - As abort, STATE
   * - A wrong payload packet length (see `Payload`_) found in this cycle
     - As abort, LENGTH

When several rows apply, LENGTH decides first, then ABORTED, DEADLINE,
STATE and WINDOW in that order.

A late field sampled by t+10 always finishes its fold in time. With the
sampling cycle called r, the last payload beat must be taken by r-2 for
the order to go out good. A field is folded when it is for a beat below 16
that has already arrived and replaces bytes inside the message. Such a
field taken in r-1, or in r together with the commit, is still being
folded and gives DEADLINE. Taken in r with the commit, a field for an
already received beat of index 16 or more is ignored with a LATE_STROBE
record, and a field for a beat past the message is dropped without a
record. In both cases the order is SENT when every other check passes.

The state and window checks use the published values of cycle r. A
received segment changes them (a RST moves the state, an ACK the send
limit) in the cycle given under `Beat timing`_. An order sees the change
when r is at or after that cycle, and a commit then ends STATE or WINDOW.
With an earlier r the order is judged on the old values and can still
leave SENT.

For example, an order starts in cycle c on an idle link and an exact RST
for its session starts to enter in c+4. The RST's eight beats end in c+11
at the earliest, so the state changes in c+19 or later, while beat 5 of
the order is accepted a few cycles after c+12. The order leaves SENT, and
the RST then closes the session and returns its list with the new
segment.

The result strobe comes one cycle after the event that decides it when
that is a REFUSED start, or an abort or a LENGTH error before cycle r, and
in r+2 for an order decided in cycle r (a LENGTH error found in r
included), because an abort in r+1 can still turn DEADLINE into ABORTED.
A launch that was delayed for a long message is cancelled when the order
is aborted or ends LENGTH first, so no frame is sent. Strobes in the cycle of a refused start are ignored without an
exception. A poisoned
frame changes nothing: SND.NXT, the IP ID, the page lists and the timers
stay as they were. A commit that is applied advances SND.NXT by the
length, consumes the IP ID, appends the segment to the session's list with
its final payload sum, arms the RTO if it is idle, starts an RTT
measurement if none is running, and cancels a pending delayed ACK when
RCV.NXT still equals the ACK number the frame carries.

Order results
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - Result
     - Code
     - Meaning
   * - SENT
     - 0
     - Committed. The frame left good and the bytes are in the buffer.
   * - ABORTED
     - 1
     - Aborted by the strategy. No sequence space is used.
   * - DEADLINE
     - 2
     - Not resolved, or payload or fold not complete, by the deadline.
   * - WINDOW
     - 3
     - The peer's window closed while the frame was in flight.
   * - STATE
     - 4
     - The session left ESTABLISHED or CLOSE-WAIT while the frame was in
       flight.
   * - REFUSED
     - 5
     - The session was not ready at the start. No frame is sent and the
       result comes one cycle after the start.
   * - LENGTH
     - 6
     - The payload packet's length does not match the message type.

Readiness
~~~~~~~~~

``order_ready[s*4 + t]`` is high when session s is ESTABLISHED or
CLOSE-WAIT, its control template is built, no CLOSE is pending,
and a message of type t has room under three limits: 64 pages on the
session's list, the free pages of the pool, and the peer's window
(SND.NXT + length within SND.UNA + SND.WND). Each page holds 256 bytes and
a segment takes ceil(len/256) pages. Each type is judged on its own length,
so a short message (a cancel, say) can still be started while a longer
type of the same session is refused. A start of type t for a session whose
bit t is low is answered with REFUSED. The bits are registered and lag the
state behind them by one or two cycles.

A message length takes effect in the cycle in which the ``MSG_LEN01`` or
``MSG_LEN23`` write answers with ``s_axil_bvalid``, and a start from that
cycle on launches the new length. In that first cycle the bit of every type
whose length the write changed is low, and from the next cycle it is judged
on the new length. A start in that cycle is therefore REFUSED rather than
admitted on a bit judged for the old length. For example, with 63 pages on
the list and type 0 grown from 200 to 1,000 bytes, such a start would
otherwise link four pages and take the session to 67.

``s_start_ready`` is low in reset, while an earlier order is unresolved or
its frame is still being sent, while a committed order's payload is still
being copied to the buffer, while a discarded payload packet has not
reached its ``tlast``, while the buffer's page reservation is being
refilled (except for a start whose ``order_ready`` bit is low, which is
taken and answered REFUSED at once, so in those cycles ``s_start_ready``
depends on ``s_start_session`` and ``s_start_type`` in the same cycle),
and after an order's last beat while a fast retransmission is waiting or
another transmit request has waited more than 256 cycles. The last rule
keeps a continuous stream of orders from starving retransmissions and
control segments. The wait is counted from the last grant of a control
frame or RTO retransmission that was sent whole, so a frame that is cut or
withdrawn does not restart it. Orders and fast retransmissions are not
counted (a waiting fast retransmission holds order starts on its own), so
a stream of short orders still raises the hold, and a run of fast
retransmissions that cut one RTO retransmission again and again cannot
keep it from the limit. When several requests are waiting behind a
continuous stream of orders they are served one frame per hold, in class
order, except that a hold served by an RTO retransmission while a control
frame waits makes the next hold the control class's turn. That hold goes
to a control frame ahead of any RTO retransmission (a fast retransmission
still comes first), so RTO retransmissions that come faster than one per
hold cannot keep a control frame, such as an owed RST, back for good.
Repeated cuts or withdrawals cannot hold a request back past the limit.
This is the intended rule rather than a wait per request, because every
hold costs the strategy a frame slot, and one frame per hold keeps the
order latency bounded while every request is still served.

A frame ends a hold when it is granted while the wait is past 256 cycles,
or when it is a fast retransmission granted while order starts are held
after an order's last beat. Such a frame is neither cut nor withdrawn, by
an order or by any other frame. For example, an ACK that has waited
300 cycles is granted in the cycle after the order's tlast is accepted,
``s_start_ready`` rises one cycle later, and an order started then waits
behind the whole ACK frame. A fast retransmission on an idle link ends no
hold, so an order started behind it cuts it.

With an ACK owed on each of 32 sessions behind a continuous stream of
88-byte orders (18 beats, about 38 cycles each at 10 Gb/s), each ACK is
granted at the first order end after the wait passes 256 cycles, at most
about 300 cycles after the grant of the ACK before it. The last ACK leaves
about 32 x 300 cycles, some 29 us, after its request.

Strategy receive stream
-----------------------

In-order payload is delivered cut-through. Each segment's bytes are sent as
data beats (``tlast`` low) as soon as they are realigned, so the first beat
may be partial, and the segment ends with one status beat: ``tlast`` high,
``tkeep`` zero, ``tdata`` zero, ``tuser`` high when the bytes are good.
Segments never interleave, so the strategy collects beats by ``tdest``
until ``tlast`` and keeps them only when ``tuser`` is high. The bytes
marked good are exactly the peer's in-order stream, with no gap and no
duplicate. Segments that arrive out of order are not delivered and are
answered with a duplicate ACK. The first payload byte reaches the strategy
at most 4 cycles after the MAC beat holding it is accepted.

The receive checks drop a frame with exactly one reason, the first that
applies in the order of the drop reason codes (MAC_ERROR first, NO_SESSION
last). The session engine's reasons come after them, in the order of its
checks rather than of their codes (see the reason table in the register
map). TRUNCATED covers a frame shorter
than its IPv4 total length, and a frame whose IPv4 header has IHL 5 and
protocol 6 but that ends before the TCP header given by its data offset.
Broadcast frames are dropped as DST_MAC. The option list is walked by its
length bytes. An option other than EOL and NOP whose length byte lies past
the data offset, whose length is below 2, or that runs past the data
offset drops the segment as TCP_OPTION. Otherwise a repeated TCP option
takes the last value, a known option with the wrong length is skipped, an
unknown option is skipped by its length, anything after EOL is ignored,
and a window scale above 14 is taken as 14 (RFC 7323 section 2.3). A segment without a timestamp option on a connection that
uses timestamps is accepted. TS.Recent is updated from a segment whose
TSval is not older than TS.Recent and whose SEQ is at or before RCV.NXT
(RFC 7323 section 4.3).

Which segments are sent
~~~~~~~~~~~~~~~~~~~~~~~

Delivery decides whether a segment is sent when the MAC beat holding its
TCP flags byte (beat 5, or 6 with a VLAN tag) is accepted, in cycle F, long
before the session engine has checked it. For this it keeps a predicted
RCV.NXT for every session (the prediction). A segment is sent unless one of
the cases below applies. A segment that is not sent puts no beat on the
stream, not even a status beat.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Not sent when
   * - Parser
     - A drop reason is already known (DST_MAC to TCP_HEADER, or
       NO_SESSION), or the frame ends at or before its flags beat.
   * - State
     - The published state of cycle F is not ESTABLISHED, FIN-WAIT-1 or
       FIN-WAIT-2, so data is never sent in SYN-RECEIVED or CLOSE-WAIT.
   * - Flags
     - SYN or RST is set, or ACK is clear. FIN, PSH and URG do not matter.
   * - Payload
     - The IPv4 total length leaves no TCP payload.
   * - Prediction
     - The prediction lies outside SEQ to SEQ + payload length (end
       excluded), so the data lies wholly before it or starts after it.
   * - Receive edge
     - The prediction is at or past the receive edge (RCV.NXT + RCV.WND)
       published in cycle F.

A segment that is sent starts at the prediction, so bytes already
received are cut off, and ends at its last payload byte or just before the
receive edge, whichever comes first. Its status beat is good only when the
session engine accepts those bytes, which needs every check to pass and
the first byte sent to be RCV.NXT when the engine decides. The other checks
(PAWS, the ACK checks, a state that changed after the header) are made
after the bytes are out, so a segment that fails one of them is sent and
ends with a bad status beat. Data that reaches the session engine in
ESTABLISHED, FIN-WAIT-1 or FIN-WAIT-2 and passes every other check, but was
not sent from RCV.NXT, either because it was not sent or because it was
sent from another byte, is dropped as OUT_OF_ORDER and answered with a
duplicate ACK.

A frame that the parser drops for a reason found only at its end
(MAC_ERROR, RUNT, TRUNCATED, TCP_OPTION, TCP_CHECKSUM) may already be
sent. Its bytes from the prediction on are sent as far as the frame holds
them, which can be none, and its status beat is bad. The session engine
never sees such a frame.

Beat timing
~~~~~~~~~~~

Let L be the cycle in which a frame's last beat is accepted on
``s_mac_rx``. The session engine takes the segment in cycle E. It takes
events only in even cycles, counted from 0 at the first cycle in which
``rst`` is low, so E is L + 4 when L is even and L + 5 when L is odd. A
segment never waits behind another segment, but E comes later by two or
four cycles, and never after L + 9, while the session engine holds events
back because its timer-command or exception queue is full. Only a burst of
timer expiries or host commands in adjacent slots can cause that. The
session engine's decision changes the published values (state, send limit,
receive edge and the others of `Published state`_) in E + 4.

Every beat on the stream has a cycle of its own:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Beat
     - Own cycle
   * - Data beat, with the bytes sent from one MAC beat accepted in cycle t
     - t + 3
   * - Status beat of a segment that passes the parser
     - E + 5
   * - Status beat of a segment that the parser drops
     - L + 5

Beats leave one per cycle in segment order. A beat appears in its own
cycle or in the cycle after the beat ahead of it, whichever is later. The
beats ahead of the status beat of a segment that passes the parser have
always left by then, so that status beat always comes in its own cycle,
which is L + 9 or L + 10 when no event is held back. The data beats of the
next segment can wait behind it. For example, behind a sent segment that
ends in an odd cycle L with nothing held back, a back-to-back segment
without TCP options that is sent from its first byte has that byte in the
MAC beat accepted in L + 7, and its first data beat comes in L + 11, after
the status beat in L + 10.

Prediction
~~~~~~~~~~

A header whose flags beat is accepted in cycle F decides on the prediction
with every change made up to and including cycle F, and on the published
state and receive edge of cycle F. The prediction of a session changes as
follows, and nothing else moves it. F, E and L in each row are those of the
segment named in it.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Cycle
     - Event on the session
     - New prediction
   * - F + 2
     - A segment is sent.
     - The sequence number after its last byte sent.
   * - E + 3
     - The session engine decides a segment, sent or not, and no other
       segment of the session sent by this cycle still waits for its own
       decision. A segment that the parser drops in this cycle still
       counts as waiting.
     - RCV.NXT after that segment.
   * - L + 3
     - The parser drops a segment that was sent.
     - The prediction its header found, which is its first byte sent.

A decision that leaves the prediction alone does so because a later
segment has already moved it, and that segment's own decision or drop sets
it again. The decision of the segment that synchronises the connection
sets the first prediction.

For example, segment A (SEQ 1000, 100 bytes, a stale TSval) is sent and
its last beat is accepted in an even cycle L, so its decision changes the
prediction in L + 7. Segment B of the same session (SEQ 1000, 150 bytes)
follows. Back to back, B's flags beat is accepted in L + 6, so B is sent
from 1100 (50 bytes) and is bad, because RCV.NXT stays 1000. B's decision
then sets the prediction to 1000. With one idle cycle between the frames,
B's flags beat is accepted in L + 7 and B is sent whole from 1000 and is
good. Either way the strategy keeps exactly the stream from 1000. When the
parser drops a sent segment after the session engine has refused an older
one of the session, the prediction goes back to a byte past RCV.NXT. The
next segment is then sent from there and is bad, or is not sent, and its
decision brings the prediction back to RCV.NXT.

Handshake and closing rules
---------------------------

These rules add to RFC 9293 section 3.10.7 as the engine applies it, for
the cases where the RFC leaves a choice or where the engine differs from a
plain reading.

A SYN without ACK received in SYN-SENT starts a simultaneous open. The
session moves to SYN-RECEIVED with RCV.NXT = SEG.SEQ + 1, takes the peer's
MSS, window scale and TSval as for a SYN-ACK, sets SND.WND from the SYN's
window (never scaled) and restarts the RTO. The engine then rebuilds the
SYN slot with only the options agreed with the peer and sends a SYN-ACK
from it: SEQ = ISS, ACK = RCV.NXT, flags SYN and ACK, TSecr = TS.Recent
when timestamps are agreed, window scale only when both sides sent it, and
MSS. While the session is in SYN-RECEIVED:

* an RTO expiry sends the SYN-ACK again and backs the RTO off;
* any segment that would be answered with an ACK (PAWS, outside the
  window, ACK beyond SND.NXT) is answered with the SYN-ACK instead, for
  example a retransmission of the peer's SYN;
* an acceptable ACK that acknowledges our SYN (SEG.ACK = ISS + 1) moves
  the session to ESTABLISHED and sets SND.WND, SND.WL1 and SND.WL2 from it.
  Delivery decides at header time, while the session is still in
  SYN-RECEIVED, so data carried on this ACK is not delivered. It is
  dropped as OUT_OF_ORDER with a duplicate ACK, and the peer sends it
  again;
* the peer's own SYN-ACK (SEG.SEQ + 1 = RCV.NXT, no data, no FIN) is taken
  as that ACK. Its window is not scaled, and an ACK is sent for it;
* a segment with ACK at or below ISS is answered with a RST whose SEQ is
  that SEG.ACK, as in RFC 9293 section 3.10.7.4.

In each case the session reaches ESTABLISHED exactly as from SYN-SENT, and
the control slot is built with the agreed options before
``order_ready`` rises. A SYN-ACK still waiting to be sent when the session
leaves SYN-RECEIVED is not sent.

A segment for a CLOSED session that still has its lookup entry (after
the connection closed and before DELETE, or after INSERT and before OPEN)
is dropped as STATE and is not answered, whatever its flags. RFC 9293
section 3.10.7.1 answers such a segment with a RST unless it carries one.
We do not, because a CLOSED session's template slots hold the frame of
its previous connection or nothing. After a DELETE and an INSERT of
another 4-tuple, a RST built from them would carry the old addresses and
ports. A segment that matches no lookup entry is not answered either (it
is dropped as NO_SESSION).

In TIME-WAIT, a segment with FIN and without SYN or RST whose FIN is at
RCV.NXT - 1 (the peer's FIN again, with or without its data) is
acknowledged and restarts the 2 MSL timer. It is not counted as a drop.
PAWS still applies to it first. Any other acceptable segment without SYN
or RST has its ACK processed and its text ignored (RFC 9293 section
3.10.7.4). When the ACK passes its checks, the segment is not answered
and not counted as a drop. It leaves the 2 MSL timer alone either way.
Any other unacceptable segment without RST in TIME-WAIT is answered with
an ACK and dropped as SEQ_WINDOW, and leaves the timer alone.

An ACK below SND.UNA - MAX.SND.WND is dropped as ACK_INVALID and
answered with a challenge ACK (RFC 5961 section 5.2), within the same
budget as the challenge ACKs for RST and SYN (``CHACK`` per 1,000 TSval ticks,
RFC 5961 section 7). The segment changes no state. Each budget period
starts one cycle after the TSval tick that ends the one before.

A FIN occupies one sequence number, which must lie inside the receive
window (RCV.NXT + RCV.WND as decided, right edge excluded). When a segment's
data ends exactly on the right edge, its FIN lies one past it. The data is
accepted, the FIN is not, the session stays in its state and an ACK for
the new RCV.NXT is sent at once. The same immediate ACK is sent whenever a
FIN arrives on accepted data but is not taken. The peer then retransmits
the FIN. For example, with RCV.NXT = 1000 and a window of 100, a segment
at SEQ 1000 with 99 bytes and FIN is accepted whole (RCV.NXT becomes
1100), while one with 100 bytes and FIN leaves RCV.NXT at 1100 without the
FIN.

FIN-WAIT-2 runs the long timer with the ``TIME_WAIT`` interval. It is
armed on entering FIN-WAIT-2 and restarted by every segment whose data is
accepted in FIN-WAIT-2. Segments without accepted data (pure ACKs,
out-of-order data) do not restart it.

In ESTABLISHED and CLOSE-WAIT the long timer is the keepalive (RFC 9293
section 3.8.4). Every segment that passes the sequence and ACK checks
restarts it with the ``KEEPALIVE`` interval, the peer's ACK of a probe
included, and each expiry sends a keepalive probe and restarts it. When
``RETRY`` probes in a row have gone unanswered, the next keepalive expiry
aborts the connection as the RTO does at its retry limit. The abort comes
one expiry later than the RTO's, because the count of unanswered probes
needs a probe before it, and that probe's expiry is what lets the session
engine tell a segment taken in the meantime. A RST with SEQ =
SND.NXT is sent, the session moves to CLOSED, its pages return to the free
list and one RETRY_LIMIT record with SND.UNA is raised. A ``RETRY`` of 0
is taken as 1. For example, with ``KEEPALIVE`` = 40 and ``RETRY`` = 3, a
peer that falls silent at TSval tick 0 gets probes at ticks 40, 80 and 120
and the RST at tick 160, each within the timer's resolution.

Registers
---------

.. include:: registers.rst

Session commands
----------------

A command is written to ``COMMAND`` for the session in ``SESSION`` and runs
to completion before the next is taken. ``CMD_STATUS`` shows busy, done and
the refusal code, and a refused command raises a CMD_REFUSED exception.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Command
     - Action
     - Refused (code) when
   * - INSERT
     - Writes the staged key (``LOCAL_IP``, ``PEER_IP``, ``PORTS``) as the
       session's lookup entry.
     - The key is already in the table (DUPLICATE) or the entry is valid
       (STATE). DUPLICATE is given when both hold, as for the session's own
       key inserted again.
   * - DELETE
     - Removes the session's lookup entry, once the RST that the closed
       connection owes has left.
     - The session is not CLOSED (STATE).
   * - OPEN
     - Builds the SYN slot, loads the ISN, moves to SYN-SENT and sends a
       SYN with the requested MSS, window scale and timestamp options.
     - The session is not CLOSED (STATE) or has no lookup entry (NO_KEY).
   * - CLOSE
     - Stops new orders, waits until no order of the session is in flight,
       then sends FIN (ESTABLISHED and CLOSE-WAIT) or closes (SYN-SENT).
     - The session is CLOSED, in SYN-RECEIVED (it stays there) or already
       closing (STATE).
   * - ABORT
     - Sends RST in a synchronised state, moves to CLOSED and returns the
       session's pages. No RST is sent from SYN-SENT.
     - The session is CLOSED (STATE).
   * - READBACK
     - Takes one consistent snapshot through the session engine into the
       ``RB_*`` registers.
     - Never.
   * - WINDOW
     - Sets the receive window from the staged ``RCV_WND`` and sends a
       window update. A smaller window takes effect as data arrives, so the
       right edge never moves left.
     - The session is CLOSED (STATE).
   * - BUILD
     - Rebuilds the SYN slot from the current parameters.
     - The session is not CLOSED (STATE).

An unknown opcode is refused with OPCODE, and a command written while
another is busy with BUSY. BUSY comes first, so an unknown opcode written
while a command runs is refused BUSY.

Exception records
-----------------

Each record is one 64-bit beat: code in bits [63:56], session in [55:48],
an auxiliary field in [47:32] and data in [31:0]. When the host holds the
stream off and the FIFO fills, new records are dropped and counted in
``EXC_DROPPED``, and the datapath never stalls.

.. list-table::
   :header-rows: 1
   :widths: 22 8 35 35

   * - Exception
     - Code
     - Aux
     - Data
   * - STATE_CHANGE
     - 1
     - state before the event in [7:4], state after it in [3:0]
     - 0
   * - PEER_RST
     - 2
     - 0
     - SEG.SEQ of the RST
   * - RETRY_LIMIT
     - 3
     - 0
     - SND.UNA
   * - DEADLINE
     - 4
     - 0
     - the order's sequence number
   * - LATE_STROBE
     - 5
     - 0 commit, 1 abort, 2 late field
     - the order's sequence number for a strobe, beat index in [14:8] and
       byte mask in [7:0] for a late field
   * - CMD_REFUSED
     - 6
     - opcode in [7:4], refusal code in [3:0]
     - the command's data word (the staged ISN or receive window, else 0)
   * - TEMPLATE
     - 7
     - reserved, never raised
     -
   * - ORDER_LENGTH
     - 8
     - 0
     - payload beats in the packet

Each event raises at most one STATE_CHANGE record, from the state before
it to the state after it. A segment that acknowledges our FIN and carries
the peer's FIN, for example, gives one record, FIN-WAIT-1 to TIME-WAIT.

ORDER_LENGTH is raised at the tlast of every wrong-length packet of an
accepted start, whatever the order's result, and never for the packet of
a REFUSED start.

Reset
-----

There is one clock and one reset, so a reset always resets the whole
engine. ``rst`` is synchronous and active high and has no minimum length,
so a pulse of one cycle is a full reset. It empties every FIFO and pipeline, invalidates every lookup
entry, marks every session CLOSED, disarms every timer, empties the free
list, zeroes the counters and returns every register to its reset value
in the register map (``doc/registers.rst``). RAM contents are
not reset. The per-session parameter copies keep their values over a
reset, as the register map says, and no other RAM word is read before it
has been written for the current connection.

While ``rst`` is high no port accepts a transfer: ``s_mac_rx_tready``,
``s_start_ready``, ``s_order_tready`` and the AXI4-Lite ready signals are
low, and ``m_exc_tvalid`` and ``m_result_valid`` are low. A frame leaving
on the MAC transmit interface is cut short without ``tlast``, and the MAC
treats it as an underrun. If a segment is open on the strategy receive
stream (data beats sent, status not yet), the first cycle of reset
presents a bad status beat for its session, so the strategy never joins
bytes of an old connection to a later segment. The first cycle after reset
accepts traffic and register accesses on every port. Because the reset is
synchronous, outputs in the first cycle of reset still come from the
state before it. The rules above hold from the second cycle of reset on.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Commit and the peer's ACK in adjacent cycles
     - The ACK is judged against the SND.NXT published in the cycle the
       session engine takes it. No ACK from the peer can cover a commit
       made later, because the order frame has not left by then.
       An RTO stop decided on the old SND.UNA becomes a restart when
       SND.NXT has moved past it, so the new segment is timed.
   * - Commit and a peer RST
     - If the session has left ESTABLISHED and CLOSE-WAIT when beat 5 is
       accepted, the order ends STATE. A commit that lands after the
       session's list was returned links its pages straight to the free
       list, so none leak.
   * - Abort on the deadline cycle
     - ABORTED when no commit was sampled by the cycle the MAC accepts
       beat 5. After such a commit the abort raises LATE_STROBE and the
       order stays SENT.
   * - Commit followed by abort, or both in one cycle
     - The first decides. In one cycle abort wins.
   * - ABORT, or an RTO or keepalive expiry at the retry limit, and a
       commit of the same session
     - The RST takes SND.NXT in the cycle ``ctl_valid`` is asserted, which
       is the first cycle the published state shows CLOSED. A commit in an
       earlier cycle ends SENT and is included (SEQ + length), and a
       commit from that cycle on ends STATE and is not.
   * - Late field and its payload beat in one cycle
     - The late field's bytes win.
   * - Reclaim and retransmission of one segment
     - The segment being retransmitted is pinned and freed after its frame
       ends. A retransmission starts from the first segment ending beyond
       SND.UNA.
   * - An ACK that frees several segments and an ABORT or retransmission
       request of the same session
     - Every acknowledged segment is freed once. The list return that
       follows takes exactly the segments still held. A retransmission
       request is answered after the last splice, with the first segment
       ending beyond the SND.UNA it carries.
   * - ABORT or peer RST while a retransmission of the session is sent
     - The session is CLOSED at once, but its list returns to the free list
       only after the retransmission frame ends, so no page being read is
       handed to the next order. The frame is not ended early. An order
       start cuts it under the usual rules, and the cut frame is not sent
       again.
   * - Control or retransmission request and the close of its session
     - A request still waiting in the arbiter when the published state of
       its session shows CLOSED is dropped, including one whose frame was
       cut and not yet resent. Only an owed RST is still sent. A request
       that arrives with CLOSED already published is dropped the same way.
       A retransmission read that finds nothing left to send also drops
       the request.
   * - Owed RST and OPEN or BUILD of its session
     - The RST belongs to the old connection and is sent first, with its
       addresses, ports and SEQ (RFC 9293 sections 3.10.5 and 3.10.7.3).
       The command's SYN-slot build waits until the RST frame has ended
       whole, so ``cmd_done`` comes correspondingly later. The RST leaves
       from the control slot if it was built, else from the SYN slot. A
       SYN-ACK rebuild or control-slot build that had not started when the
       session closed is dropped, and one already running ends before the
       RST is sent. This includes the RST owed in SYN-SENT (the answer
       <SEQ=SEG.ACK><CTL=RST> to an unacceptable ACK) when the session
       closed from SYN-SENT before it was sent. It leaves in CLOSED from
       the SYN slot of that connection, without options.
   * - Owed RST and DELETE of its session
     - DELETE waits until the RST frame has ended whole before it removes
       the lookup entry, so ``cmd_done`` comes correspondingly later, for
       as long as the MAC holds the RST. For example, a host that ABORTs an
       ESTABLISHED session, DELETEs it, INSERTs the same 4-tuple on another
       session and OPENs that one gets the old connection's RST on the wire
       before the new SYN. Otherwise the SYN could overtake the RST, and
       the peer would reset the new connection.
   * - Two RST requests of one session
     - The arbiter keeps one RST flag and one SEQ word per session, and
       every request writes its SEQ into that word. A later request
       therefore replaces the SEQ of a RST not yet granted, and one RST
       leaves with the SEQ of the last request made before its grant
       cycle. For example, in SYN-RECEIVED with the rebuild waiting, a
       bad ACK owes <SEQ=SEG.ACK><CTL=RST> and a later ABORT owes the RST
       at SND.NXT, and only the RST at SND.NXT leaves. A request made in
       the grant cycle or later, while the granted RST is in flight, is
       owed again and leaves after that frame with its own SEQ.
   * - Owed RST and a host write to a session parameter register of its
       session
     - The RST leaves from a template slot that holds the old connection's
       parameters, and only a build reads the parameters into a slot. A
       write whose turn on the parameter bus comes while the RST is owed
       and a build of the session's slot (the SYN-ACK rebuild, or the
       control-slot build after the handshake) is running is held there,
       with its write response and every write behind it, until that build
       is done. A build that has not started when the session closes is
       dropped, and once the session is CLOSED no other build of it can
       come before the RST has left, because OPEN and BUILD wait for it.
       The hold therefore never waits for a frame to end or for a timer.
       The build reads and writes the template RAM only in cycles that
       frame reads leave free, so its length depends on how fast the MAC
       takes beats. Counted from the cycle in which the write's address
       and data are taken (``s_axil_awready`` and ``s_axil_wready`` high)
       to the first cycle with ``s_axil_bvalid`` high, such a write is
       answered within

       * 200 cycles while the MAC holds ``m_mac_tx_tready`` low,
       * 300 cycles while the MAC takes at most 15 beats in any 32
         consecutive cycles (the 10GBASE-R rate), and
       * 1,300 cycles whatever the MAC does, also when it takes a beat in
         every cycle.

       Each bound holds for any mix of frames on the link (orders, aborted
       orders, retransmissions and control frames, cut or whole).
       If the session is CLOSED when the write is made, the RST
       leaves later with the old connection's addresses, ports and SEQ
       (SND.NXT for an ABORT), without MSS or window scale. The RST of an
       ABORT is owed from the cycle of the ABORT's ``cmd_done``, and the
       session is CLOSED by then, so a write made once ``CMD_STATUS`` shows
       the ABORT done is covered. For example, after
       an ABORT in SYN-RECEIVED whose SYN-ACK rebuild waited for a SYN
       retransmission held by the MAC, a write of a new ``PEER_IP`` is
       answered within a few cycles, and the RST leaves after the stall
       from the SYN slot that OPEN built, with the old ``PEER_IP`` and no
       options. The hold covers every parameter register. A write made
       while the connection is still open (including while the ABORT is
       running) is a write to the live connection, and the next build of
       the session uses it.
   * - FIN-WAIT-2 with no FIN from the peer
     - The session closes when the long timer, armed with the
       ``TIME_WAIT`` interval on entering FIN-WAIT-2, expires.
   * - Insert or delete and a lookup in one cycle
     - The lookup sees the old table.
   * - Readback and a commit
     - The snapshot is taken in the session engine's decide stage, two
       cycles after the READBACK event is taken (``hev_valid`` and
       ``hev_ready``), and its SND.NXT includes exactly the commits made
       before that cycle.
   * - ABORT, CLOSE, OPEN or WINDOW and a segment of the same session
     - The session engine decides the two in the order it takes them, and
       the later one sees the state the earlier one left. Let C be the
       cycle in which the ``COMMAND`` write's address and data are taken
       and L the cycle in which the segment's last beat is accepted. The
       command's event is presented to the session engine from cycle P,
       which is C + 3 for ABORT and WINDOW, and C + 6 for CLOSE when no
       order of the session is in flight, later otherwise. The segment is
       presented from L + 4 and taken in E as in `Beat timing`_. The
       command is taken in the first even cycle from P on in which no
       segment of any session is presented and no event is held back, so
       a segment presented in the same cycle goes first. With nothing
       held back and no other segment between them, the command is
       therefore taken first exactly when an even cycle lies between P
       and L + 3 inclusive. For ABORT and WINDOW that is when C < L, or
       C = L with L odd. For CLOSE that is when C < L - 3, or C = L - 3
       with L odd. For example, an ABORT with C = L - 1 in ESTABLISHED is
       taken two cycles before the segment, which is then dropped as STATE
       in CLOSED. An ABORT or WINDOW with C > L, or C = L with L even,
       always comes after the segment. One with C <= L - 5 and no other
       segment between them comes first whatever is held back, because a
       hold delays the command's slot by four cycles at most. In between,
       a hold that the ports do not show can move the command behind the
       segment, so that order is free. OPEN reaches the
       session engine only after its SYN-slot build, whose length depends
       on the MAC and on the builds waiting ahead of it. A segment with
       L < C - 2 is taken first and dropped as STATE, one whose last beat
       is accepted after the SYN's first beat has left on ``m_mac_tx`` is
       taken after the OPEN, and between the two the order is free.
   * - Timer expiry and the ACK that cancels it
     - The session engine re-checks the expiry against its current state,
       so an RTO expiry with nothing outstanding does nothing, also when
       it is flagged as the retry limit.
   * - RTO expiry at the retry limit and an ACK that advances SND.UNA
     - The session engine decides events in the order it takes them. An
       ACK taken before the expiry wins, because the limit may have been
       counted before the ACK's stop or restart reached the timers. If the
       ACK was taken after the previous RTO expiry of the session, the
       expiry at the limit is handled as an ordinary one (a retransmission
       from the new SND.UNA and a backoff). On the first expiry of a run
       (``RETRY`` of 1) there is no previous expiry, so only an ACK of
       everything outstanding is caught. An ACK of part of it, taken after
       the timers flagged the expiry but before the session engine took it,
       does not stop the abort. This is allowed, because with ``RETRY`` of
       1 the host asks for the abort at the first expiry, and the outcome is
       the one the same ACK would have had a few cycles later.
   * - BUILD and a SYN retransmission of the session
     - They never meet. BUILD is refused with STATE unless the session is
       CLOSED, and a CLOSED session has no SYN to resend. The state check
       reads the published state, which shows SYN-SENT before OPEN
       completes.
   * - SYN or SYN-ACK retransmission and the segment that completes the
       handshake
     - A SYN or SYN-ACK is granted only while the published state is still
       SYN-SENT or SYN-RECEIVED, and it takes its SEQ from SND.UNA in the
       grant cycle, so it always carries SEQ = ISS. When the handshake
       completes in the cycle after the grant, the frame still leaves whole
       with SEQ = ISS and the options of the SYN slot, and SND.NXT stays
       ISS + 1. The peer answers it as an old duplicate.
   * - Keepalive expiry at the retry limit and a segment from the peer
     - The session engine decides events in the order it takes them. If it
       accepted a segment of the session after the previous keepalive
       expiry, the expiry at the limit sends a probe instead of the abort,
       because the count may have been taken before the segment's restart
       reached the timers.
   * - Delayed ACK and a commit
     - The commit cancels the delayed ACK only if RCV.NXT still equals the
       ACK number the order frame carried.
   * - Two exceptions in one cycle
     - Both are queued, session engine first, then the controller, then
       the connection manager.
   * - Order start on a session being closed
     - REFUSED, because ``order_ready`` is low once CLOSE is accepted.
   * - Host write and hardware update of one register
     - No register is written by both. Writes to read-only registers are
       ignored.

Unit boundaries
---------------

Each per-session field has one owner. The owner publishes a copy in flops,
updated in the cycle after its own write, and other units read only that
copy. A field that is only ever read for one session at a time can be
published in a 1R1W regfile instead, written in the same cycle as the
flops would be. A read presented in cycle t returns the word in t+1, and a
read in the cycle of a write returns the old value, so the reader sees
what it would have sampled from flops in cycle t. Any other unit changes owned state by sending a request, and a
request that was decided on another unit's state carries the value it was
decided on so the owner can tell whether it is still current.

Published state
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Signal
     - Owner
     - Meaning
   * - ``tcp_state``
     - ``mtoe_rx_tcp``
     - TCP state per session (``MTOE_ST_*``).
   * - ``tcp_rcv_nxt``
     - ``mtoe_rx_tcp``
     - RCV.NXT.
   * - ``tcp_rcv_lim``
     - ``mtoe_rx_tcp``
     - RCV.NXT + RCV.WND, the right edge of the receive window. It never
       moves left, so a stale copy is a conservative edge.
   * - ``ts_rd_*``
     - ``mtoe_rx_tcp``
     - TS.Recent, stamped as TSecr, in a regfile. ``mtoe_tx_frame`` reads
       it with ``ts_rd_valid`` and ``ts_rd_session`` and gets
       ``ts_rd_data`` one cycle later.
   * - ``tcp_snd_una``
     - ``mtoe_rx_tcp``
     - SND.UNA. In SYN-SENT it is the ISN.
   * - ``tcp_snd_lim``
     - ``mtoe_rx_tcp``
     - SND.UNA + SND.WND, with SND.WND already scaled by the peer's shift.
   * - ``frame_snd_nxt``
     - ``mtoe_tx_frame``
     - SND.NXT.
   * - ``buf_pages_used``
     - ``mtoe_rtx_buf``
     - Pages on the session's list (``MTOE_PAGE_CNT_W`` bits each).
   * - ``buf_free_pages``
     - ``mtoe_rtx_buf``
     - Pages on no session list: the free list, the pages never used
       since reset and the reservation.
   * - ``buf_rsv_ready``
     - ``mtoe_rtx_buf``
     - The reservation holds ``min(4, buf_free_pages)`` pages, so a commit
       of any length can be linked, and no commit waits in the buffer's
       commit slot.
   * - ``tmpl_ready``
     - ``mtoe_conn_mgr``
     - The control slot of the session is built for the
       current connection. Set in the cycle after the control-slot
       build's ``bld_done`` and cleared only by OPEN, in the cycle after
       its ``open_*`` broadcast. BUILD leaves it alone.
   * - ``synack_ready``
     - ``mtoe_conn_mgr``
     - The SYN slot holds the options agreed with the peer, so a SYN-ACK
       or a RST can be sent from it. Cleared when OPEN or BUILD starts to
       rebuild the SYN slot.
   * - ``rst_owed``
     - ``mtoe_tx_arb``
     - A RST of the session is owed: requested and not yet granted, or
       granted and its frame not yet ended. It is high in the cycle of the
       ``ctl_*`` request and falls in the cycle after the frame's
       ``fs_end_valid``, unless the frame was cut. Not registered.
   * - ``frame_busy``
     - ``mtoe_tx_frame``
     - A frame of the session is granted in this cycle or is in flight,
       from its launch to the cycle its last beat is accepted. Not
       registered.
   * - ``conn_closing``
     - ``mtoe_conn_mgr``
     - CLOSE has been requested. No new order is started on the session.
   * - ``wnd_blocked``
     - ``mtoe_tx_spec``
     - The ``order_ready`` bit of the session's longest startable type is
       low only because the peer's window is too small. It lags the state
       behind it by one cycle more than ``order_ready``. The timers send
       window probes at the RTO interval while it is high. In the two
       cycles after a ``MSG_LEN01`` or ``MSG_LEN23`` write it can be wrong
       for one cycle, because the changed type's bit is held low for a
       cycle and the longest type is picked again a cycle after the write.
       This is allowed, because the timers act on a change only if it is
       still there when their service for the session runs a cycle later,
       so at most a window probe moves.
   * - ``tmpl_building``
     - ``mtoe_conn_mgr``
     - A template build of the session (either slot) has been requested
       on ``bld_*`` or is running, from the cycle ``bld_valid`` rises to
       the cycle after ``bld_done``. An owed RST is not granted while it is
       high, unless the control slot is built.
   * - ``rst_unbuilt``
     - ``mtoe_conn_mgr``
     - ``rst_owed`` and ``tmpl_building`` of the session are both high.
       Not registered.
   * - ``ts_now``
     - ``mtoe_timers``
     - The TSval clock, one count per ``TS_DIV`` microsecond ticks.

Configuration and host path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfg_*`` are the global configuration registers, held in flops by
``mtoe_regs``. They are meant to be written before traffic, and every unit
samples them where it uses them.

The session parameter bus carries every host write to a session-window
parameter register (``PEER_MAC_LO`` to ``ISN``) as a valid/ready
handshake with ``prm_session`` (the ``SESSION`` register at the time of
the write), ``prm_addr`` (the register's byte offset minus 0x100, divided
by four) and ``prm_data``. Only ``mtoe_tx_tmpl`` drives ``prm_ready``,
high outside reset while ``rst_unbuilt`` of ``prm_session`` is low, and
every unit stores the write at the edge that ends the handshake cycle. ``prm_ready`` therefore depends on ``prm_session`` in
the same cycle. ``mtoe_regs`` holds ``prm_valid`` and the write fields
until the handshake, and holds the AXI4-Lite write response and the write
channel with them. Each unit keeps
the fields it needs.
``mtoe_tx_tmpl`` keeps the header parameters of every session,
``mtoe_tx_spec`` the message lengths, ``mtoe_rx_tcp`` the TCP parameters
and receive window, and ``mtoe_rx_lookup`` one staged key made of the last
``LOCAL_IP``, ``PEER_IP`` and ``PORTS`` written.

A command is a valid/ready handshake from ``mtoe_regs`` to
``mtoe_conn_mgr`` (``cmd_op``, ``cmd_session``, ``cmd_data``). ``cmd_data``
is the staged ``ISN`` for OPEN and the staged ``RCV_WND`` for WINDOW. The
command ends with a one-cycle ``cmd_done`` and its ``cmd_refuse`` code;
for READBACK ``rb_valid`` and the ``rb_*`` snapshot come in the same cycle.
Only one command is in progress at a time.

``mtoe_conn_mgr`` drives these requests:

* ``lk_cmd_*`` to ``mtoe_rx_lookup``: a one-cycle pulse to insert the staged
  key as the session's entry or to delete the entry, answered by a
  one-cycle ``lk_cmd_done`` with ``lk_cmd_refuse``.
* ``bld_*`` to ``mtoe_tx_tmpl``: a valid/ready build request answered by
  a one-cycle ``bld_done``. With ``bld_full`` low it builds the SYN slot,
  and each requested option is kept only where ``bld_ts_ok`` or
  ``bld_ws_ok`` allows it. OPEN and BUILD set both high, and the rebuild
  before a SYN-ACK sets them to what the peer's SYN carried. With
  ``bld_full`` high it builds the control slot with the settled options.
  ``tr_vlan``, ``tr_syn_ts``, ``tr_syn_ws``, ``tr_ts`` and ``tr_shift``
  change in the cycle before ``bld_done``, ``tr_vlan`` on every build and
  the others on the build of their own slot. A SYN-ACK must not be requested before the
  rebuild's ``bld_done``. Builds take the port in this order: the running
  command, SYN-ACK rebuilds, then builds after the handshake. A SYN-slot
  build (OPEN, BUILD or the rebuild before a SYN-ACK) is not started while
  ``frame_busy`` of its session is high, so a SYN or RST already granted
  is sent whole from the old slot. No build of a session starts while the
  published state of the session shows CLOSED, except that of OPEN and
  BUILD, and a rebuild or control-slot build still pending then is
  dropped. The build of OPEN and BUILD is also not started while
  ``rst_owed`` of its session is high. Every owed RST has a built slot
  that it can leave from once a running build has ended, so the wait ends.
  ``rst_owed`` is sampled into a flop, so the build is requested two
  cycles after the last cycle the RST was owed at the earliest, and the
  other builds take the port while the command waits. DELETE waits for
  the same flop to fall before it sends ``lk_cmd_*``.
* ``open_*``, a one-cycle broadcast sent after the SYN slot is built and
  before the OPEN event reaches the session engine. ``mtoe_tx_frame`` sets
  SND.NXT to the ISN, clears the IP ID and the FIN-sent bit, and
  ``mtoe_rtx_buf`` sets the session's open bit. A frame of the session
  launched before ``open_*`` (a RST of the old connection, say) still goes
  out, but its end changes neither SND.NXT, the IP ID nor the FIN-sent bit.
  A frame launched in the same cycle as ``open_*`` counts as one of the new
  connection. The first frame of the new connection stamps IP ID 0, also
  when an earlier attempt of it was cut.
* ``hev_*`` to ``mtoe_rx_tcp``: a valid/ready host event (OPEN with the ISN,
  CLOSE, ABORT, READBACK, WINDOW with the receive window), answered by a
  one-cycle ``hev_done`` with ``hev_refuse`` and, for READBACK, the
  ``rb_*`` snapshot taken in the decide stage of the event.

``mtoe_rx_tcp`` answers the segment that establishes the connection (the
peer's SYN-ACK, or in a simultaneous open its ACK or SYN-ACK) with a
one-cycle ``est_*`` pulse carrying the settled options, and
``mtoe_conn_mgr`` then builds the control slot and sets
``tmpl_ready``. A SYN received in SYN-SENT gives a one-cycle ``synrcv_*``
pulse with the agreed options. ``mtoe_conn_mgr`` then rebuilds the SYN
slot with them and sets the session's ``synack_ready`` bit, which OPEN
and BUILD clear. ``tmpl_ready`` falls only in the cycle after OPEN's
``open_*`` broadcast, which comes after OPEN's SYN-slot build. A RST that
owes its slot to the control slot (an ABORT in ESTABLISHED whose frame
waits behind a MAC stall, say) therefore keeps that slot for as long as
OPEN's build waits for it. Because the builds that the last connection
still had pending were dropped at its close, the new SYN always carries
the options the host configured. The session engine requests the SYN-ACK itself (``MTOE_CTL_SYNACK``),
and ``mtoe_tx_arb`` sends it only while the session is in SYN-RECEIVED
and its ``synack_ready`` bit is set.

Receive path
~~~~~~~~~~~~

``mtoe_rx_parse`` takes one MAC beat per cycle and presents each accepted
beat on ``pb_*`` one cycle later. Its header events are aligned to that
stream:

* ``lk_req_*`` is asserted in the cycle the parser sees the beat holding
  the destination port (beat 4, or 5 with a VLAN tag). ``mtoe_rx_lookup``
  answers one cycle later with ``lk_res_*``, so the result is always in
  before the header event.
* ``ph_hdr_valid`` is a one-cycle pulse in the same cycle as ``pb_*``
  presents the beat holding the TCP flags byte (beat 5, or 6 with a VLAN
  tag). It is asserted once for every frame that reaches that byte.
  ``ph_hdr_ok`` is low when a drop reason is already known.
  ``ph_hdr_len`` is the byte offset of the payload within the frame and
  ``ph_hdr_payload_len`` the TCP payload length taken from the IPv4 total
  length, so Ethernet padding is excluded.
* ``ph_end_valid`` is a one-cycle pulse for every frame, at most two cycles
  after ``pb_last``, with the frame's single drop reason (``MTOE_DROP_NONE``
  when it passes every check) and the decoded TCP fields and options.

``mtoe_rx_deliver`` forwards each frame that passes to the session engine
as one segment event (``sev_*``, valid/ready). ``sev_deliv`` says whether
payload bytes were sent to the strategy, and ``sev_deliv_seq`` and
``sev_deliv_end`` give the delivered range (end exclusive). The session
engine answers every event, in event order, with one ``vd_*`` verdict:
``vd_good`` when the delivered bytes were accepted, which needs
``sev_deliv_seq`` to equal RCV.NXT at decide time and every check to pass,
and ``vd_rcv_nxt`` as RCV.NXT after the event. Delivery ends each
delivered segment with its status beat when the verdict arrives, and a
verdict that finds no younger segment of the same session past its header
sets the session's prediction to ``vd_rcv_nxt``.

Delivery's FIFOs are sized for the session engine's timing, so that
timing is part of this boundary. The verdict of an event comes in exactly
the third cycle after its ``sev_valid`` and ``sev_ready`` handshake, as
the event leaves the decide stage, and ``vd_valid`` is high in no other
cycle. ``sev_ready`` is low in every other cycle, because the engine takes
one event every two cycles, and while its timer-command or exception
queue has no room for the events in flight. Each queue sends one item per
cycle and an event adds at most four, so out of reset ``sev_ready`` is
never low for more than five cycles in a row.

``mtoe_rx_deliver`` relies on both rules. Its event FIFO (four entries)
and beat FIFO (eight entries) take a push without looking at their ready,
and the status entry of a delivered segment waits at the head of the beat
FIFO for the verdict. Frames that pass are at least eight beats apart, so
an event waits at most six cycles and the event FIFO never holds more
than two. A verdict comes at most eleven cycles after the segment's last
beat (two to the end event, one through the event FIFO, five waiting for
``sev_ready`` and three to the verdict). The next frame's payload starts
no earlier than its beat 6, so at one beat per cycle no more than six
entries queue behind the waiting status entry. A session engine that held
verdicts back longer or kept ``sev_ready`` low would lose a status entry or
an event.

Session engine requests
~~~~~~~~~~~~~~~~~~~~~~~

Each request below is a one-cycle pulse from ``mtoe_rx_tcp``.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Request
     - To
     - Meaning
   * - ``ctl_*``
     - ``mtoe_tx_arb``
     - A control segment (``MTOE_CTL_*``). ACK requests of one session merge
       into one frame. Duplicate ACKs are counted, up to three owed
       besides one granted. RST
       carries its SEQ in ``ctl_seq``, which is valid with ``ctl_valid``
       only. SYN and SYNACK set one flag, and
       the frame takes flags SYN and ACK when the session is SYN-RECEIVED
       at send time. Every control frame carries the RCV.NXT and window
       current at send time. Send time is the grant, the cycle
       ``mtoe_tx_frame`` takes the frame. While ``tmpl_ready`` of the
       session is low only SYN, SYN-ACK and RST are granted and every other
       request waits, so no frame reads a control slot that is not built.
       Such a RST is sent from the SYN slot, in any state including
       CLOSED, but not while ``tmpl_building`` of the session is high.
   * - ``rtx_*``
     - ``mtoe_tx_arb``
     - Retransmit the first segment ending beyond ``rtx_una`` (FAST or RTO),
       or PREFETCH its descriptor and first template beat, sent at the
       second duplicate ACK.
   * - ``reclaim_*``
     - ``mtoe_rtx_buf``
     - SND.UNA of the session moved. The buffer sets the session's pending
       bit and frees every head segment that ends at or before
       ``tcp_snd_una``.
   * - ``buf_close_*``
     - ``mtoe_rtx_buf``
     - The session went to CLOSED. The whole list returns to the free list
       and the open bit is cleared. It is sent only in the cycle the
       session's published state turns to CLOSED, so once per connection.
       Leaving CLOSED takes an OPEN event, so two closes of one session are
       at least four cycles apart. A commit waiting in the buffer's slot
       gives way to a list return of its own session, with
       ``buf_rsv_ready`` low, and this rule lets it be linked after at most
       one such return.
   * - ``tcmd_*``
     - ``mtoe_timers``
     - Timer command (``MTOE_TCMD_*``) with ``tcmd_value``. RTO_STOP
       carries the SND.UNA it was decided on and becomes a restart when
       ``frame_snd_nxt`` has moved past it. RTT_ACK carries the new
       SND.UNA for the RTT sample.

``mtoe_timers`` sends expiries to the session engine as ``tev_*``
(valid/ready), with ``tev_limit`` set on the RTO or keepalive expiry that
reaches the retry limit and ``tev_first`` on an RTO expiry that is the
first since the last RTO stop or restart. The session engine re-checks every expiry against
its current state, so a stale one does nothing. It restarts the keepalive
with KEEPALIVE for a segment from the peer and with KEEPALIVE_AGAIN after
its own probe, and only KEEPALIVE_AGAIN leaves the probe count running.

Order path
~~~~~~~~~~

``mtoe_tx_spec`` launches an order frame with a one-cycle ``ord_req`` pulse
carrying ``ord_session``, ``ord_type`` and ``ord_len``. On an idle link the
pulse comes in the start cycle t, the template is addressed in t and beat
0 is on the MAC interface in t+2. If a control frame or retransmission is
in flight, it is cut and the order's beat 0 follows the cut beat, unless
that frame ends a hold.

In the cycle the MAC accepts beat 5 of the order frame, ``mtoe_tx_frame``
pulses ``ord_csum_req``. In that same cycle ``mtoe_tx_spec`` drives exactly
one of ``ord_csum_go`` and ``ord_csum_poison``, and with ``ord_csum_go`` the
final payload sum ``ord_psum``. The payload sum is the 16-bit one's
complement sum, not complemented, of the payload taken as big-endian
16-bit words from payload byte 0, with a zero byte appended to an odd
length. On go the frame engine loads beat 6 with the final checksum and
the commit broadcast ``cmt_*`` is pulsed in the same cycle. On poison beat
6 leaves as the frame's last beat with tlast and tuser set.

The frame engine reads payload with ``ord_rd_en`` and ``ord_rd_beat`` and
gets ``ord_rd_data`` one cycle later, with every late field applied and
the bytes past the length zero. ``ord_ack`` is the ACK number stamped in
the current order frame. ``ord_done`` pulses in the cycle after the order frame's
tlast is accepted, good or poisoned, so the MAC's tready never reaches
``s_start_ready`` without a register. ``arb_hold`` is high while a fast
retransmission is waiting or another transmit request has waited more
than ``MTOE_STARVE_LIMIT`` cycles.

The commit broadcast goes to ``mtoe_tx_frame`` (SND.NXT advances by
``cmt_len`` and the IP ID by one), to ``mtoe_rtx_buf`` (the reserved pages
are linked to the session's list with the length, payload sum and type)
and to ``mtoe_timers`` (arm the RTO if idle, time this segment if no
measurement runs, and cancel the delayed ACK if ``tcp_rcv_nxt`` still
equals ``cmt_ack``). After the commit, ``bw_*`` carries the order's payload
beats to the buffer in order from beat 0, one at most per cycle, with
``bw_last`` on the final beat, all before the next commit.

Retransmission reads
~~~~~~~~~~~~~~~~~~~~

``mtoe_tx_arb`` asks the buffer for a segment with ``rr_req_*``
(valid/ready, session and the SND.UNA the request was decided on). The
buffer finds the first segment of the session that ends beyond that value,
pins it, and answers once with ``rr_desc_*``. It holds up to two pins. The
older one streams its payload on ``rr_data`` (valid/ready) from beat 0,
and a segment found while another one streams waits behind it and streams
from beat 0 once that one is released. ``mtoe_tx_frame`` pulses
``rr_done`` in the cycle after a retransmission frame ends, whole, cut or
withdrawn,
and the buffer unpins the older segment and stops its data stream. The
arbiter also lets a found segment go without a frame, so every pin is
released. It does so with ``rr_done`` (through the frame engine's
``fs_rr_release``) when no retransmission frame stays open, and otherwise
with ``rr_drop``, which unpins the newer segment. It lets a segment go in
these cases:

* The published state of the session shows CLOSED. This includes a read
  answered after the close, and a retransmission that was withdrawn and
  read again after its session closed.
* SND.UNA of the session has moved since the read.
* The read was a PREFETCH, and a FAST or RTO request of another session
  needs the reader. A PREFETCH that gave way to another session's
  retransmission is read again once the reader is free.
* The read was an RTO retransmission that has not been granted, and a
  FAST request of another session needs the reader. The RTO request stays
  pending and is read again once the reader is free.

One read is in progress at a time, and the arbiter holds one descriptor.
When several sessions wait, the next read is for the lowest-numbered
session with a FAST request, else the lowest-numbered one with an RTO
request, else the waiting PREFETCH.
A read starts only while at most one retransmission frame is open, and
never for a session with an open frame or a pinned segment. So the fast
retransmission of one session is read while another session's RTO
retransmission is on the wire, and its launch cuts that frame unless the
frame ends a hold. A PREFETCH
of another session does not take the reader from a held one. It waits and
is read once the reader is free, for example after the held session's
fast retransmission has been granted. One PREFETCH waits at a time, the
newest, except that a PREFETCH giving way to another session's
retransmission replaces a waiting one whose session has a FAST or RTO
request of its own.

Inside the transmit path, ``tr_*`` reads the template RAM (data one cycle
after the address). Every slot other than SYN reads the control template,
because templates carry no payload length. The frame engine stamps the IP
total length and adds the payload length to both checksums, taking the
length from ``ord_len`` or ``fs_len``. Template reads always get the RAM
port, and a build writes its slot in the cycles they leave free. The header
parameters are kept beside the RAM in register files with their own write
port, so a parameter write is stored in its handshake cycle whatever the
frame reads do, and a build started after it always sees it.

``fs_*`` passes the next frame from the arbiter to the frame engine.
``txs_*`` pulses in the cycle after a frame's tlast is accepted, with
its kind (``MTOE_STX_*``, CUT for a cut frame and POISON for a poisoned
order).

Exceptions and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~

``exc_tcp_*``, ``exc_spec_*`` and ``exc_conn_*`` are one-cycle pulses, each
with a whole exception record. ``st_*`` are one-cycle count events.
