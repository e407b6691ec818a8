Maulstick-TOE architecture
==========================

Maulstick-TOE holds 32 TCP/IPv4 client sessions to an exchange on one
10GBASE-R port. Everything runs on one 333 MHz clock with one synchronous
reset, and every datapath is 64 bits wide, which gives 21.3 Gb/s of
internal bandwidth against a 10 Gb/s line. On transmit we start an order
frame from a prebuilt header while the strategy is still deciding, and we
hold back the one beat that carries the TCP checksum until the order is
committed or aborted. On receive we validate every frame in one pass, find
its session and hand the in-order payload to the strategy cut-through. All
per-session TCP state is changed in one place, the session engine, which
takes received segments, host commands and timer expiries one at a time
through a short read-modify-write pipeline.

The ports of every unit are specified in ``doc/interface.rst`` and
``rtl/mtoe_top.v``. This page explains how the units work together and
why the figures come out as they do.

SACK reception and selective retransmission, the first item of the
specification's later work, are designed in *Selective acknowledgement*
(``doc/sack.rst``) and are not in the RTL yet.

Block diagram
-------------

::

    MAC rx                                                      strategy rx
    (AXIS 64) -->+----------+  +-----------+  +----------+  +-----------+--> (AXIS 64,
                 | rx_parse |->| rx_lookup |->|  rx_tcp  |->| rx_deliver|    tdest, status)
                 | checks,  |  | 32 keys   |  | session  |  | predict,  |
                 | checksum |  | one-hot   |  | engine   |  | realign   |
                 +----------+  +-----------+  +--+--+--+-+  +-----------+
                                    published    |  |  |   requests
                     state, SND.UNA, RCV.NXT     |  |  +------------------+
                 +-------------------------------+  |                     |
                 v                                  v                     v
    order   +---------+   +----------+   +--------+    +---------+   +----------+
    start,->| tx_spec |-->| tx_frame |<--| tx_arb |<---| timers  |   | conn_mgr |
    payload,| staging,|   | template,|   | class, |    | RTO,    |   | open,    |
    late,   | overlay,|   | checksum,|   | control|    | delayed |   | close,   |
    commit, | deadline|   | SND.NXT  |   | frames |    | ACK,    |   | abort    |
    abort   +----+----+   +--+----+--+   +---+----+    | TW, RTT |   +----+-----+
                 | commit    |    |          | rtx read +---------+        |
                 v           v    |          v                    +--------+-----+
            +--------------------------------------+             | regs, stats, |<-> AXI4-Lite
            | rtx_buf: 1,024 pages of 256 B,       |             | exceptions   |--> exceptions
            | session lists, free list, reclaim    |             +--------------+
            +--------------------------------------+
                                  |
                                  +--> MAC tx (AXIS 64, tuser abort on the last beat)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Module
     - What it does
   * - Template and header builder
     - ``mtoe_tx_tmpl``, ``mtoe_tx_frame``
     - Keeps the host's header parameters and builds a SYN and a control
       template per session. Sends every frame, stamps SEQ, ACK, window,
       IP ID, IP total length and timestamps, finishes both checksums and
       realigns payload behind the header. Owns SND.NXT and the IP ID.
   * - Speculative transmit controller
     - ``mtoe_tx_spec``
     - Takes order start, payload, late fields, commit and abort. Stages
       payload, keeps the late-field overlay, folds late fields into the
       checksum and decides the checksum beat.
   * - Retransmission buffer
     - ``mtoe_rtx_buf``
     - Page pool, per-session segment lists, reservation at order start,
       append at commit, reclaim on cumulative ACK, reads for
       retransmission.
   * - Receive parser and validator
     - ``mtoe_rx_parse``
     - Ethernet, 802.1Q, IPv4 and TCP checks, option parse and one-pass TCP
       checksum. Drops a frame with exactly one reason.
   * - Session lookup
     - ``mtoe_rx_lookup``
     - Exact 4-tuple match against 32 keys held in flops.
   * - Session engine
     - ``mtoe_rx_tcp``
     - Every receive rule of RFC 9293, RFC 5961 and RFC 7323, ACK
       processing and state transitions, host commands and timer expiries.
   * - Receive delivery
     - ``mtoe_rx_deliver``
     - Delivery prediction, trim and realign, status beat.
   * - Timer wheel
     - ``mtoe_timers``
     - RTO with SRTT and RTTVAR, backoff, delayed ACK, keepalive and window
       probe, TIME-WAIT, the TSval clock.
   * - Transmit arbiter
     - ``mtoe_tx_arb``
     - Picks the next frame by class and builds the requests for control
       segments and retransmissions.
   * - Connection manager
     - ``mtoe_conn_mgr``
     - Host OPEN, CLOSE and ABORT, ISN load, template build after the
       handshake.
   * - Registers and statistics
     - ``mtoe_regs``, ``mtoe_stats``, ``mtoe_exc``
     - AXI4-Lite register file, session readback, counters, exception
       stream.

What passes between the units is small. The receive path hands the
session engine one commit event per segment, when the segment's checksum
is known. The session engine hands out requests (a control segment or a
retransmission to the arbiter, a reclaim or a list return to the buffer,
a timer command, a status beat to delivery) and publishes a few fields in
flops. The speculative controller launches the order frame in
``mtoe_tx_frame`` and, at the deadline, either poisons it or commits it.
The commit is one broadcast that the frame engine, the buffer and the
timers all act on in the same cycle.

State ownership
---------------

Every per-session field has exactly one writer. Other units only read a
copy that the owner publishes in flops, one cycle after its own write,
and they change the field only by sending the owner a request. A field
that is read for one session at a time, addressed a cycle ahead, is
published in a 1R1W regfile written in the same cycle instead (TS.Recent
for the frame engine).

Of the session engine's other tables, the state, SND.UNA + SND.WND and
SND.UNA must stay in flops, because the speculative controller, the
arbiter and the buffer look at every session, or at a session picked in
the same cycle. RCV.NXT and RCV.NXT + RCV.WND are read one session at a
time, by the frame engine, by delivery and at a commit by the timers, and
can move to regfiles once every reader addresses them a cycle ahead.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Fields
     - Owner
     - Published
   * - TCP state, RCV.NXT, TS.Recent, SND.UNA, SND.WND, SND.WL1, SND.WL2,
       MAX.SND.WND, duplicate-ACK count, recovery point, peer MSS, window
       scales, timestamp enable
     - ``mtoe_rx_tcp`` (session SRAM)
     - state, RCV.NXT, TS.Recent, SND.UNA, send limit
   * - SND.NXT, IP ID
     - ``mtoe_tx_frame``
     - SND.NXT
   * - Predicted RCV.NXT
     - ``mtoe_rx_deliver``
     - none
   * - Page lists, free list, page counts, open bits, pins
     - ``mtoe_rtx_buf``
     - pages in use
   * - Timer deadlines, SRTT, RTTVAR, RTO, backoff
     - ``mtoe_timers``
     - none
   * - Lookup keys
     - ``mtoe_rx_lookup``
     - none

Because the copies lag, a request is often decided on a value that has
changed by the time it arrives. So a request decided on another unit's
state carries the value it was decided on, and the owner applies it only
if that value still holds. We use this in four places:

* An RTO stop carries the SND.UNA it was decided on. If SND.NXT has moved
  past that value by the time the stop lands (an order committed in
  between), the timers restart the RTO instead of stopping it.
* The delayed-ACK cancel that comes with a commit carries the ACK number
  stamped in the order frame. It is dropped if RCV.NXT has moved since.
* A segment's commit event carries the SEQ from which delivery sent its
  bytes to the strategy. The session engine accepts the data only if that
  SEQ equals RCV.NXT when it decides.
* An append to the buffer checks the session's open bit, which the buffer
  itself owns. An append that arrives after the list was returned goes to
  the free list.

Every event is also re-checked against the owner's current state when it
is applied, so a stale request does nothing. An RTO expiry that crosses
the ACK which acknowledged everything finds nothing outstanding and is
dropped.

The RST that closes a session (ABORT, or the RTO or keepalive retry
limit) cannot be re-checked that way, because the arbiter only stores its
SEQ. The session engine reads SND.NXT when it takes the event, four cycles
before CLOSED is published, and an order can commit in between and end
SENT. So the RST does not carry the value read at the take. It takes the
frame engine's SND.NXT in the cycle the request leaves, which is the
cycle CLOSED is first published. A commit is judged on the published
state of its own cycle, so every commit before that cycle is in the RST's
SEQ and every later one ends STATE. As an example, an order of 64 bytes
from SND.NXT 1000 that commits two cycles after the ABORT is taken gives
a RST at 1064. The READBACK snapshot likewise reads SND.NXT in the decide
stage, with the rest of the word.

Transmit path
-------------

``mtoe_tx_tmpl`` keeps two template slots per session, SYN and control,
each up to ten 64-bit words, in a RAM of 64 words per session. The host's
header parameters sit beside it in eight register files of 32 words, one
per parameter register, so a parameter write never needs a
read-modify-write and is stored in the cycle it is taken, as in every
other unit. A reset therefore never finds a parameter write that one unit
has stored and another has not. A build reads all eight words of its
session in one cycle, sums the checksum terms and writes the slot. Each slot holds the IP header checksum for IP ID zero and the
partial TCP checksum over the static fields and the pseudo-header, both
for a frame without payload. Orders and retransmissions use the control
slot, and the frame engine stamps the IP total length and adds the payload
length to both checksums. A change of a message length therefore never
needs a rebuild. OPEN builds only the SYN slot. The control slot is built
once the SYN-ACK has been accepted and the options are settled, and the
handshake ACK and ``order_ready`` wait for that build, so no frame ever
reads a slot that is being written. In a simultaneous open the SYN slot
is rebuilt with only the options the peer's SYN carried before the
SYN-ACK goes out. Only what the frame engine needs for every session at
once stays in flops: VLAN present, timestamps on, the window shift and the
SYN options, 8 bits per session.

The frame engine keeps SND.NXT in flops, because the session engine, the
timers and the speculative controller read it for every session at once.
The IP ID and FIN-sent bits live in a 32 x 17 regfile, read when a frame
is launched and written back with the stamped IP ID plus one when a frame
completes or an order commits. OPEN marks a session fresh in a flop
instead of writing the regfile, so the one write port stays free for the
frame that ends in the same cycle. A fresh session reads as IP ID 0 with
no FIN sent, and only the write-back of a frame launched while fresh
clears the flop. A frame still in flight when OPEN arrives belongs to the
old connection, so its write-back and its SND.NXT step are dropped. The
write lands in the cycle the last beat is accepted (or the commit), and
the next launch comes a cycle later at the earliest, because the frame
engine takes one frame at a time and a cut frame writes nothing. So the
launch read always sees the previous frame's ID plus one, and three
duplicate ACKs sent back to back carry k, k+1 and k+2.

A SYN-slot build does not start while a frame of its session is granted
or in flight (``frame_busy``). In a simultaneous open the SYN
retransmission granted just before the peer's SYN arrives is therefore
sent whole from the old slot, and the rebuild follows it. The transmit header is
54, 58 (VLAN), 66 (timestamps) or 70 bytes (both), payload follows right
after it, and the checksum beat is beat 6 in all four variants (TCP
checksum at bytes 50 and 51, or 54 and 55 with VLAN).

An order starts in cycle t. Its session addresses the control slot of the
template RAM and its type selects the length entry in the same cycle, and beat 0 is on the MAC interface in t+2 when the link
is idle. Payload beats are taken one per cycle from t on and summed as
they arrive. Beats 0 to 15 are staged in byte-enabled flops, the rest in a
128 x 64 regfile, so orders of up to 1,024 bytes fit. A late field (beat
index, byte mask, bytes) goes into a flop overlay in which the newest
write to a byte wins. The overlay is merged into a beat when the beat
arrives, before it is summed, and again when the beat is read out. Only a
field for a beat that has already been summed is folded into the
checksum, with the RFC 1624 update ~(~HC + ~m + m'), where m is the staged
value with the older overlay entries applied. The old bytes of beats 0 to
15 are in flops, so a fold takes two cycles.

The first of commit and abort to be sampled decides the order, and abort
wins when both come in one cycle. A commit that has been accepted is never
undone. Any later strobe or late field for that order is ignored and
raises a LATE_STROBE exception. The strategy sends every payload packet it
starts through tlast, whatever the result, and the controller discards
what remains of a resolved or refused order's packet. Order start stays
not ready until that tlast has been taken, so leftover bytes of one order
can never become the start of the next. A packet whose tlast comes at the
wrong beat count ends the order with LENGTH.

The frame engine asks for the resolution in the cycle the MAC accepts
beat 5. If a commit has been sampled, every accepted fold has finished and
all payload is in, beat 6 goes out with the correct checksum and the
commit is applied in that same cycle: SND.NXT advances by the length, the
IP ID increments, the reserved pages are linked to the session's list
with the segment's length and final payload sum, the RTO is armed if
idle, an RTT measurement starts if none runs, and a pending delayed ACK
is cancelled (with the ACK number check above). Otherwise beat 6 becomes
the frame's last beat with tlast and tuser set, and the MAC ends it with a
bad FCS. A poisoned frame changes nothing: SND.NXT, the IP ID, the lists
and the timers stay as they were, and the reserved pages are kept for the
next order. So an aborted order consumes no sequence number. The outcome
table and the result codes are in ``doc/interface.rst``.

A long message has to be fully staged and summed before the deadline.
Payload beat i arrives in t+i, so a message of B = ceil(len/8) beats is
summed by t+B, and B may be at most ``MTOE_FIT_BEATS`` (11) for the
checksum beat in the worst pacing phase. A longer message is launched
B - 11 cycles late, and its beat 0 reaches an idle link in
t + 2 + max(0, B - 11). Messages of up to 88 bytes meet the 2-cycle
start-to-wire figure.

``order_ready`` has one bit per session and message type. A type's bit is
high when the session is ESTABLISHED or CLOSE-WAIT, its templates are
built, and that type's own message fits under all three limits (64 pages
per session, free pages in the pool, and the peer's window). A start whose
bit is low is accepted and answered with REFUSED at once, so one closed
window never blocks the shared order channel, and a short message can go
out while a long one of the same session waits.

The controller keeps the four message lengths of every session in flops,
because all 128 of them are compared every cycle. Each entry holds the
length minus one, or all ones for a length that cannot be started (zero
or over 1,024 bytes). With that form the page count minus one is bits 9:8,
the last beat is bits 9:3 and the last tkeep is a decode of bits 2:0, so
the start cycle reads one entry and its ready bit (a 128:1 select) and
needs no add on the way to the launch and to the payload checks. Per
session we compute the window room (send limit minus SND.NXT) once. Each
type then needs only an 11-bit compare of the room's low bits with its
length, because subtracting a length below 2048 can only flip bit 31 of
the room through a borrow that runs over zeros in bits 30:11. The page
cap and the pool are turned into four flags per session, one per page
count from one to four, and each type picks its flag with bits 9:8 of its
entry. The index of the longest startable type of each session is kept
beside the table (updated the cycle after a length write). ``wnd_blocked``
is judged one cycle after ``order_ready``, from the registered bit of that
type, so the 4:1 pick never follows the window compare.

At the checksum request the window is checked again against the send
limit published in that cycle. The order's end in sequence space and its
session (one-hot) are held in flops, so the late limit only passes an
and-or select and one 31-bit compare. A late-field fold never happens in
the start cycle, so the fold terms take the order's last beat and tkeep
from flops and not from the start-cycle table read.

Transmit arbitration
~~~~~~~~~~~~~~~~~~~~

``mtoe_tx_arb`` grants the MAC interface by class: order, fast
retransmission, RTO retransmission, then control segments round-robin
across sessions. A waiting request of a higher class cuts a lower-class
frame in flight. The cut frame ends on its next beat with tlast and tuser,
changes no state, and its request stays pending. Nothing ever cuts an
order, and a frame can be cut again on its next attempt, so an order or a
fast retransmission never waits for a whole lower-class frame unless that
frame ends a starvation hold.

Orders alone could still starve the other classes, so after an order's
tlast the order start stays not ready while a fast retransmission is
waiting, or while any other request has waited more than
``MTOE_STARVE_LIMIT`` (256) cycles since the last control frame or RTO
retransmission that went out whole. That request then gets one frame that
is not cut. The wait counter restarts at the grant of every control frame
and RTO retransmission, and the end of a cut or withdrawn frame puts back
the count it would have had, so repeated cuts cannot keep a request
waiting past the limit. Fast retransmissions hold order starts on their
own, so like orders they neither count as waiting nor restart the wait.
Otherwise a run of them on other sessions could cut one RTO retransmission
on every attempt and keep restarting its wait. A hold served by an RTO
retransmission while a control frame waits sets a turn bit, and the next
hold then offers the control candidate ahead of any RTO retransmission.
Without it, RTO retransmissions that come faster than one per hold would
take every hold, and the control frame granted between two orders is cut
every time.

Control requests are per-session flags, so many ACK requests merge into
one frame carrying the RCV.NXT current at send time. Duplicate ACKs are
the exception: each session counts up to three owed, because the peer must
see three to retransmit. ABORT sends no RST from SYN-SENT (RFC 9293
section 3.10.5) and sends <SEQ=SND.NXT><CTL=RST> from every synchronised
state.

A RST of a session whose control slot is not built yet is read from the
SYN slot. That slot holds the SYN that OPEN built, or the SYN-ACK rebuild
after a crossed SYN, and the arbiter only keeps the RST back while a build
of the session runs (``tmpl_building``), because a RST granted then could
read a half-written slot. A SYN-slot build in turn does not start under a
frame of its session, so the two never meet. The frame engine drops MSS
and window scale from such a RST (and the timestamps unless the rebuild
agreed them), stamps the data offset and the shorter IP total length, and
takes the option bytes back out of the stored IP checksum. The slot's
partial TCP sum covers the options it drops, so we do not use it. The
frame engine adds up the address and port words of beats 3 to 5 as they
pass instead, and the header stage adds the fixed words (protocol, TCP
length, data offset and the timestamp option's kind and length) in place
of the buffer sum that a RST never has.

A RST owed by the old connection must leave with the old addresses,
ports and sequence number before OPEN or BUILD rewrites the SYN slot
(RFC 9293 section 3.10.5 sends it). The arbiter reports every RST it
owes on ``rst_owed``, from the request until the frame ends, because a cut
RST is put back only at its end. The connection manager holds the
SYN-slot build of OPEN and BUILD while the RST of the command's session
is owed, and DELETE keeps the lookup entry for as long, so that a SYN of
the same 4-tuple inserted on another session cannot overtake the RST. We
register the owed flag of the command's session, so the grant path sees
one flop. DELETE checks that the session is CLOSED before it samples the
flag, because no RST is requested after the first CLOSED cycle.

Every owed RST has a slot to leave from, which is what keeps that hold
from stalling OPEN. A closed connection needs neither a SYN-ACK nor a
control slot, so the connection manager drops a rebuild or control-slot
build that has not started by the close, and starts no build of a CLOSED
session other than that of OPEN and BUILD. The RST then leaves from the
control slot if it was built, and otherwise from the SYN slot, after at
most the build that was already running. That covers the answer to an
unacceptable ACK in SYN-SENT (<SEQ=SEG.ACK><CTL=RST>, RFC 9293 section
3.10.7.3) that is still waiting when CLOSE or the SYN retry limit closes
the session, and an ABORT in SYN-RECEIVED whose rebuild waits for a SYN
retransmission held by the MAC. A close drops no owed RST. Two RST
requests of one session share its one flag and SEQ word, so the later
request's SEQ replaces that of a RST not yet granted.

The wait is bounded by the RST's own trip: at most one running build,
then the round-robin of control frames behind orders, which the fairness
hold serves one frame per ``MTOE_STARVE_LIMIT`` cycles. Only the MAC
holding ``tready`` low can stretch it further, and then the SYN of the
OPEN could not leave either. OPEN and BUILD also clear ``synack_ready`` as
their build starts.

A build reads the session's header parameters when it runs. A host that
writes the parameters of the session's next connection while a build of
the old connection runs would otherwise send the RST to the new peer. The
connection manager therefore reports on ``rst_unbuilt`` every session
that owes a RST while a build of it is requested or running, and the
template unit holds ``prm_ready`` low for a write to such a session. The
register block holds the AXI4-Lite write with it. The hold lasts one build
at most and never waits for a frame, the MAC or a timer, so a host that
reconfigures a session during a long MAC stall is answered at once. The
build does share the template RAM with frame reads, and its length under
traffic is worked out in the budgets below. Once
no build runs, the write goes through even if the RST is still waiting for
the link, because in CLOSED no build of the session can start before the
RST has left (OPEN and BUILD wait for it), so the parameters no longer
reach the RST.

Receive path
------------

``mtoe_rx_parse`` takes one beat per cycle with no gap between frames and
drops a frame with exactly one reason code. ``mtoe_rx_lookup`` compares
the 4-tuple with the 32 keys once the destination port is in (beat 4, or
5 with a VLAN tag) and registers a one-hot match.

Delivery decides at header time, long before the session engine can. For
each session ``mtoe_rx_deliver`` keeps a predicted RCV.NXT. A segment
whose data covers the prediction is delivered at once from that byte,
trimmed on the left (bytes already received) and on the right (past the
window), and the prediction moves to the segment's end. Anything else is
not delivered. Data beats leave as soon as they are realigned, so the
first beat may be partial. Every delivered segment ends with its own
status beat (tlast, tkeep zero, tuser good or bad), and that beat needs
the session engine's decision. The strategy keeps a segment's bytes only
when the status is good.

The prediction can be wrong, for example when a segment fails PAWS after
its bytes went out. Two rules keep the good stream exact:

* The commit event carries the SEQ from which the segment was delivered,
  and the session engine accepts the data only if that SEQ equals RCV.NXT
  at decide time and every check passes. Otherwise the status is bad.
* A commit that finds no younger segment of the same session already past
  its header sets the prediction to the committed RCV.NXT. This also
  initialises the prediction at the handshake. A header taken in the same
  cycle counts as past its header, so its own update of the prediction
  wins.

Here is the case that needs both. Segment A (SEQ 1000, 100 bytes, stale
TSval) is delivered and moves the prediction to 1100. Segment B (SEQ 1000,
200 bytes) arrives before A is decided and is delivered from 1100. A fails
PAWS, so RCV.NXT stays 1000. B passes every check, but it was delivered
from 1100, not 1000, so its status is bad too, and the strategy keeps
neither. B's commit finds nothing younger and resets the prediction to
1000, so the peer's retransmission is delivered normally.

An in-window segment whose SEQ is not RCV.NXT still has its ACK field
processed. Its data is not delivered, a duplicate ACK is owed, and it is
counted under OUT_OF_ORDER. The engine keeps no out-of-order data, by
design, so every loss costs the peer a retransmission of everything after
the hole. The duplicate ACKs let the peer start that retransmission at
once instead of waiting for its RTO.

If the engine is reset while a segment is open on the strategy stream
(data beats sent, status not yet), the strategy could join those bytes to
the next good segment. Delivery therefore remembers in a flop that a
segment is open and its tdest. In the first cycle of reset the strategy
port presents a bad status beat (tvalid, tlast, tkeep zero, tuser 0) for
that session, and the flop is then cleared by the reset.

Session engine
--------------

``mtoe_rx_tcp`` takes one event every two cycles through five stages:
select, SRAM read, forward, decide, write back. Received segments are
selected first, then host commands (open, close, abort, readback, window
change), then timer expiries. The session state is one 512-bit word per
session in two 256-bit macros side by side, read and written whole.

::

    cycle       c     c+1    c+2    c+3    c+4    c+5    c+6
    event 1     S     R      F      D      W
    event 2                  S      R      F      D      W
    event 3                                S      R      F ...
    SRAM              read          read   write  read   write

Events enter every other cycle, so SRAM reads and writes fall in
alternate cycles and the single-port macros never see both. Event 2 reads
the SRAM in c+3, one cycle before event 1 writes it in c+4. If both are
for the same session, event 2 takes event 1's new word from the write
stage in its forward stage (c+4). That is the only bypass: event 3 reads
in c+5, after event 1's write, and meets event 2 in the write stage the
same way.

The decide stage applies, in order: PAWS (RFC 7323 section 5), sequence
acceptability (RFC 9293 section 3.10.7.4), RST (an exact match resets,
any other in-window RST draws a challenge ACK), SYN in a synchronised
state (challenge ACK), ACK acceptability (SND.UNA - MAX.SND.WND <=
SEG.ACK <= SND.NXT, and an ACK beyond SND.NXT is answered with an ACK),
the window update under the SND.WL1 and SND.WL2 rule, duplicate-ACK
counting, text and FIN. All sequence arithmetic is modulo 2^32. The
outputs are requests to the arbiter, the buffer, the timers, delivery
and the connection manager.

Loss recovery retransmits the first unacknowledged segment after the
third duplicate ACK and records SND.NXT as the recovery point. Further
duplicates do nothing until SND.UNA moves. A partial ACK below the
recovery point retransmits the new head at once, and an ACK at or beyond
it ends recovery. An RTO retransmission sends the head segment, doubles
the RTO up to its maximum and sets the recovery point the same way. A
retransmission always starts from the first segment that ends beyond
SND.UNA, so a partial ACK that arrives before reclaim has moved the head
never resends acknowledged data.

The engine is split into six modules. ``mtoe_rx_tcp`` holds the select,
SRAM and forward stages, the write-back stage with its request outputs,
and the challenge-ACK budget. ``mtoe_rx_tcp_decode`` registers the
forward-stage compares and runs them through the rule set in
``mtoe_rx_tcp_decide``, which is combinational. It holds the segment
rules, and ``mtoe_rx_tcp_host_timer`` holds those for host commands and
timer expiries. For a segment, ``mtoe_rx_tcp_host_timer`` passes the word
through unchanged and the segment rules start from its outputs. A move to
CLOSED (the RST where one is owed, the state, the list return and the
timer clear) is taken in one place at the end of ``mtoe_rx_tcp_decide``,
whether a host command, a timer expiry or a segment asked for it.
``mtoe_rx_tcp_tables`` keeps the published state, the TS.Recent regfile
and the host's session parameters, and ``mtoe_rx_tcp_queue`` is the queue
for timer commands and exceptions.

Retransmission buffer
---------------------

The data RAM is 256 KiB in 32 ``fakeram7_256x256`` macros. A page is 256
bytes, eight 256-bit words inside one macro. The macros have no write
mask, so payload beats are gathered four at a time into a word, and reads
and writes each need at most one access in four cycles.

A segment starts on a page boundary and takes one to four pages. The
page descriptors are split by field into two single-port macros written
in the same cycle: the link macro holds each page's next pointer and the
record macro holds, for a segment's first page, the segment's length,
payload sum, message type and page count. Segments of one session are
contiguous in sequence space, so only the head segment's SEQ is kept. It
shares a word of a small 1R1W regfile with the head pointer, and the
sequencer reads that word one cycle before the operation that needs it.
Both are always written together, by an append to an empty list or by a
splice, so the regfile never needs a read-modify-write. The tail pointers
and the page counts stay in flops, because a commit links at the tail in
one cycle and the readiness check reads the page count of every session
at once. The free list is threaded
through the same next pointers, so every page is on exactly one list:
the free list, one session's list, or the chain reserved for the order in
flight. After reset the free list is empty and a high-water counter hands
out pages that were never used, so no initialisation sweep is needed.

Pages are reserved and chained when an order starts and linked to the
session's list at commit, with one write to each descriptor macro.
Reclaim works from per-session pending bits that the session engine sets
when SND.UNA advances. The reclaim engine reads the head segment of a
pending session and, if the segment ends at or before SND.UNA (modulo
2^32), splices its pages onto the free list with one write, a cycle or
two later. It repeats until the head is not fully acknowledged.

Several list operations can meet, and these rules order them:

* Appends and splices of one session are serialised. An append waits
  while a splice of that session is between its read and its write, and
  an append to a list that reclaim has just emptied sets both head and
  tail.
* A segment read for retransmission is pinned, and reclaim leaves it
  alone until its frame ends or the arbiter lets it go. Two can be pinned,
  the one being streamed and one read behind it, and each pins the head
  of its own session.
* Each session has an open bit, set by OPEN and cleared when the session
  engine returns the whole list on close, RST or abort. An append that
  reaches a session whose bit is clear goes straight to the free list, so
  a commit that crosses the reset of its connection cannot strand pages.
* A list return waits while a splice of its session is in flight. The
  list of a session with a pinned segment is detached and freed once that
  pin drops. One detached list waits at a time, so the return of a second
  pinned session waits until the first has been freed.

Sequencer and head regfile
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every list operation except the reservation refill runs in the one
sequencer, which starts at most one operation per idle cycle and owns the
head regfile, the link macro and the record macro until it is idle again.
In an idle cycle it picks, in this order: a detached list whose pin has
dropped, a list return, an append, a retransmission lookup, a refill and
a reclaim. The regfile is read only in an idle cycle and its word is used
in the next cycle, which never writes it. It is written only by an append
to an empty list, itself an idle cycle, or in the splice cycle, which
always goes back to idle. A read therefore comes at least one cycle after
the last write of that session and sees it, so no forwarding is needed.
The checker asserts that the word used is the newest one written
(``a_srec_fresh``). The sequencer's registers are in
``mtoe_rtx_buf_list``, and its rules (the idle pick and the next state of
every operation) are the combinational module ``mtoe_rtx_buf_seq``.

As an example, session 4 holds S1 (head page H1, SEQ 1000, 200 bytes)
and S2 (H2, SEQ 1200, 200 bytes), and SND.UNA moves to 1400. The reclaim
is picked two cycles after the pulse, in c0. A one-page segment takes
five cycles, and each further page adds a walk read and a walk data cycle
before the splice.

.. list-table::
   :header-rows: 1
   :widths: 10 14 38 38

   * - Cycle
     - State
     - Head regfile
     - Link and record macros
   * - c0
     - IDLE
     - Read session 4, {H1, 1000}
     -
   * - c1
     - FETCH
     -
     - Read H1
   * - c2, c3
     - CHECK, DECIDE
     -
     - S1 ends at 1200, not beyond 1400
   * - c4
     - SPLICE
     - Write {H2, 1200}
     - Link S1 to the free list
   * - c5
     - IDLE
     -
     -
   * - c6
     - IDLE
     - Read session 4, {H2, 1200}
     -
   * - c10
     - SPLICE
     - Write {next page, 1400}
     - Link S2 to the free list

The reclaim pick is registered from the pending bits, so the second pass
starts in c6 rather than c5. An ABORT in any of these cycles sets the
session's close bit and is picked at the next idle cycle (c5 or c11 at
the earliest), ahead of the reclaim, so it returns exactly the pages
still on the list. A retransmission request sets the session's reclaim
bit itself, and its lookup is picked only in an idle cycle with no
reclaim or close pending for its session, no detached list waiting and no
commit being captured. Every splice that SND.UNA allows is therefore done
before the lookup reads the head, and the lookup then has the three ports
to itself until it has found its segment and walked its pages. The refill
writes the link macro only in an idle or pop cycle, so it never meets a
lookup either. ``dv/unit/rtx_buf`` issues an ABORT and lookups after full
and partial ACKs of two to four segments at every cycle from the reclaim
pulse to 64 cycles after it.

A commit is captured into a one-entry slot in the cycle after
``cmt_valid`` and waits there until the sequencer picks it. The wait can be
long. A four-page reclaim picked in the capture cycle keeps the sequencer
busy for 11 cycles, and after it a list return of the commit's own session
and a detached list whose pin has dropped are both picked ahead of the
commit, so it can still be in the slot 15 cycles after its ``cmt_valid``.
The next order can commit 11 cycles after the last one (a start 4 cycles
after the commit and its own commit 7 cycles after the start), and its
capture would overwrite the slot. We therefore hold ``buf_rsv_ready`` low
in every cycle that follows a cycle with the slot full, and the order
controller starts nothing while it is low. Usually this changes nothing,
because a commit empties part of the reservation and the refill queues
behind the waiting commit anyway. It matters when the pool has no page
left beyond the reservation, since ``buf_rsv_ready`` is then held high so
that the remaining pages can still be used. ``dv/unit/rtx_buf`` runs this
case with the pool full (``commit_slot_race``).

Timers
------

``mtoe_timers`` keeps for each session an RTO deadline, a delayed-ACK
deadline and one long deadline (keepalive and window probe, or TIME-WAIT),
with SRTT, RTTVAR, the RTO base and the end of the timed segment, in 1R1W
regfiles. The armed bits, the backoff count and the count of RTO doublings
stay in flops. The RTO in use is the base (the initial RTO or the last
estimate) doubled once per backoff and clamped to the maximum, so a
backoff never has to write the regfile. The armed, mode and pending bits
of every session are kept in ``mtoe_timers_flags``, which applies the
events of one cycle in a fixed order. The long timer also runs in
FIN-WAIT-2, armed with the TIME-WAIT interval, and closes a session whose peer never sends its
FIN. A prescaler gives a 1 us tick that drives the RTO,
delayed-ACK and long timers. A scanner visits one session every one or
two cycles, sharing the read port with commands, and compares each armed
deadline with the tick count using wrap-safe compares, so an expiry is
seen within 64 cycles.

TSval counts a separate millisecond clock, ``TS_DIV`` microsecond ticks
per TSval tick (1,000 by default). A microsecond TSval would wrap half its
range in about 36 minutes, and a peer applying PAWS would then drop every
segment of a session that had been idle that long. With milliseconds the
check stays valid for 24 days of idle time. RTT is measured locally by
timing one segment at a time, with or without timestamps, and Karn's rule
drops the sample if that segment was retransmitted. The estimator follows
RFC 6298 with SRTT scaled by 8 and RTTVAR by 4, so every step is a shift
and an add.

Connection management
---------------------

Only active open is supported. OPEN loads the host's ISN, builds the SYN
slot and sends a SYN with MSS, window scale and timestamp options. A
SYN-ACK that acknowledges ISN + 1 moves the session to ESTABLISHED,
records the peer's ISN, MSS, scale and TSval, and starts the build of the
control slot with the options the peer agreed to. A SYN without ACK in
SYN-SENT is a simultaneous open: the session moves to SYN-RECEIVED, the
connection manager rebuilds the SYN slot with the agreed options, and the
arbiter sends a SYN-ACK from it once the rebuild is done. The peer's ACK
of our SYN, or its own SYN-ACK, then establishes the session the same
way. CLOSE waits
until no order is in flight, then sends FIN. The engine implements
FIN-WAIT-1, FIN-WAIT-2, CLOSING, TIME-WAIT, CLOSE-WAIT and LAST-ACK, and
TIME-WAIT lasts a host-set 2 MSL. ABORT sends the RST described above,
moves the session to CLOSED and returns its list.

Counters
--------

The 45 counters live in one 64 x 64 regfile, one counter a word, with the
two 64-bit frame counters in whole words and the 32-bit counters in the
low half of theirs. Every count event first lands in a small delta in
flops beside its counter, so any mix of events in one cycle costs nothing
more than a few adders. A sweep walks the 64 words, one a cycle, and folds
every nonzero delta into its word with a read-modify-write. The write
comes one cycle after the read, so an access that reads a word in the
cycle it is written takes the written value from a copy instead of the
regfile, which would still return the old word.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Word
     - Counter
     - Bits
   * - 0
     - ``RX_FRAMES``
     - [31:0] ``_LO``, [63:32] ``_HI``
   * - 1 to 23
     - ``DROP[reason]`` in word reason
     - [31:0]
   * - 24
     - ``TX_FRAMES``
     - [31:0] ``_LO``, [63:32] ``_HI``
   * - 25
     - ``RX_DELIVERED``
     - [31:0]
   * - 32 to 43
     - ``TX_KIND[kind]`` in word 32 + kind
     - [31:0]
   * - 48 to 54
     - ``RESULT[code]`` in word 48 + code
     - [31:0]

The parser reports a frame that passed as reason 0, so its count takes
word 0 and the drop reasons index the words directly. Bits [63:32] of a
32-bit counter's word are written as zero, and no register reads the
words that are not listed.

A host read takes the read port for one cycle, and the sweep waits. The
answer is the word plus the delta, so it counts every event before the
read and does not wait for the sweep. The host reads at most once in three
cycles, so the sweep comes back to a counter within 96 cycles, and the
deltas are sized for that (eight bits for a drop reason, which two sources
can hit in one cycle, seven for the others). After reset the first sweep
writes every word, and until it has passed a word, a read takes that word
as zero.

The sum of a 32-bit counter is clamped at 0xFFFFFFFF, in a fold and in a
host read alike, and a 64-bit sum carries into the high half and wraps at
2^64. Each frame counter has a 32-bit hold in flops, loaded with the high
half of the sum that a read of ``_LO`` returns, and a read of ``_HI``
returns the hold without touching the regfile.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 28 30 26 16

   * - Memory
     - Size
     - Macro
     - Ports
   * - Retransmission data
     - 1,024 pages x 256 B
     - 32 x ``fakeram7_256x256``
     - single
   * - Page links
     - 1,024 x 10 bits
     - ``fakeram7_2048x39``
     - single
   * - Segment records
     - 1,024 x 31 bits
     - ``fakeram7_2048x39``
     - single
   * - Templates
     - 32 sessions x 64 words x 64 bits (2 slots of 10 words)
     - 2 x ``fakeram7_2048x39`` side by side
     - single
   * - Header parameters
     - 8 registers x 32 sessions x 32 bits
     - 8 x ``fakeregfile_32x46``
     - 1R1W
   * - IP ID and FIN sent
     - 32 x 17 bits
     - ``fakeregfile_32x46``
     - 1R1W
   * - Session state
     - 32 x 512 bits
     - 2 x ``fakeram7_64x256`` side by side
     - single
   * - Order staging, beats 16 to 127
     - 128 x 64 bits
     - ``fakeregfile_128x64``
     - 1R1W
   * - Timer table
     - 32 x 256 bits
     - 8 x ``fakeregfile_32x46``
     - 1R1W
   * - Arbiter RST sequence numbers
     - 32 x 32 bits
     - ``fakeregfile_32x46``
     - 1R1W
   * - Receive window parameter
     - 32 x 32 bits
     - ``fakeregfile_32x46``
     - 1R1W
   * - Published TS.Recent
     - 32 x 32 bits
     - ``fakeregfile_32x46``
     - 1R1W
   * - List heads and head SEQs
     - 32 x 42 bits
     - ``fakeregfile_32x46``
     - 1R1W
   * - Counters
     - 64 x 64 bits
     - ``fakeregfile_128x64``
     - 1R1W
   * - Exception queue
     - 128 x 64 bits
     - ``fakeregfile_128x64``
     - 1R1W

Anything else of 4,096 bits or less stays in flops. The IP ID table, the
list heads, the counters, the arbiter's RST sequence numbers, the session
engine's receive window parameter and its published TS.Recent are the
exceptions, because each is only ever touched one word a cycle. The header
parameters are in regfiles so that a parameter write never waits for the
template RAM port. The list heads and the counters replace about
1,300 and 1,100 flops, and the two session engine regfiles about 2,000.
Every RAM sits behind
``mtoe_ram_sp`` or ``mtoe_ram_1r1w``, and the project provides the
simulation models of the macros.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Parameter
     - Value
     - Meaning
   * - ``MTOE_SESSIONS``
     - 32
     - Sessions. The layout flow runs 8.
   * - ``MTOE_PAGES``
     - 1,024
     - Buffer pages of 256 bytes. The layout flow runs 256.
   * - ``MTOE_SESSION_PAGE_CAP``
     - 64
     - Pages one session may hold (16 KiB).
   * - ``MTOE_FLOP_BEATS``
     - 16
     - Payload beats staged in flops.
   * - ``MTOE_FIT_BEATS``
     - 11
     - Longest message, in beats, that launches at once.
   * - ``MTOE_STARVE_LIMIT``
     - 256
     - Cycles a transmit request may wait before orders are held.
   * - ``TS_DIV``
     - 1,000
     - Microsecond ticks per TSval tick (register).

The product is built only at 32 sessions and 1,024 pages. Layout takes the
engine one unit at a time, at full size where a unit stays under about
40,000 cells and at 8 sessions and 256 pages otherwise, and formal proofs
run smaller still.

Budgets
-------

Start to wire
~~~~~~~~~~~~~

::

    t     start accepted, template RAM addressed, payload beat 0 taken
    t+1   template word out of the RAM, header beat 0 built
    t+2   beat 0 valid on the MAC interface

If a control frame or a retransmission is in flight, it is cut and the
order's beat 0 follows in the cycle after the cut beat is accepted.

The start cycle is kept short on purpose. The controller selects one
length-table entry and its ready bit by session and type, decodes the last
beat, the last tkeep and the launch-at-once bit from that entry without an
add, and hands the launch to the frame engine, which registers the
template read. The session's SND.NXT is selected only into registers.

The session and type arrive with the start strobe, so the 128:1 select
cannot move to an earlier cycle, and we keep what follows it short
instead. A start is taken only in a cycle in which no order and no payload
packet is open. The controller uses that idle flag, which comes from
flops, and not the start itself, to choose between the table read and the
held order fields. In an idle cycle the payload beat count is already
zero, the order's strobe flags are clear, and the staging clears its
overlay, its early-byte masks and its arrival count, so none of these
waits for the select. The refusal of a late field and the
checksum decision read only the held order, because the overlay is empty
in a start cycle and a frame is open only while its order is.

Two things still follow the select, because they need the new order's
length in its start cycle: the byte mask of payload beat 0 and the
clipping of a late field taken in that cycle. For example, a 5-byte
message whose beat 0 arrives with the start stores and sums bytes 0 to 4
only, and a late field for beat 3 in the same cycle is dropped. These
paths end in the flop beats, the overlay entries and the first stage of
the payload sum.

Late fields and the checksum beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A 10 Gb/s MAC takes a 64-bit beat every 6.4 ns, which is fifteen beats in
32 cycles, 2 or 3 cycles apart. The worst phase is five gaps of 2 cycles
in a row:

::

    cycle   MAC accepts   controller
    t+2     beat 0
    t+4     beat 1
    t+6     beat 2
    t+8     beat 3
    t+10    beat 4        last late field taken, old and new words reduced
    t+11                  fold accumulated, end-around add
    t+12    beat 5        payload sum final, resolution asked, commit applied
    t+13                  beat 6 (checksum) presented

So a late field taken by t+10 has exactly the two cycles its fold needs.
The 10-cycle figure itself comes from the wire: 8 bytes of preamble and 48
header bytes go out before the checksum bytes.

The payload sum is a two-stage pipeline, and a payload beat and a fold
take the same path. In the cycle a beat is staged, its four 16-bit words
go through two carry-save adders and leave as a sum and a carry word. A
late field for a summed flop beat does the same with its terms ~m and m'
(RFC 1624 section 3), eight words through four carry-save levels after the
16:1 read of the old beat. In the next cycle the running sum and the two
pairs (five words) pass three more carry-save levels, and one 16-bit add
with end-around carry closes the loop. Carries out of bit 15 are rotated
into bit 0 at every level, because 2^16 is 1 modulo 2^16 - 1, so every
word stays 16 bits wide. The carry-save pair is zero only when every
operand is zero, so the result is bit for bit the plain one's complement
sum, including the choice between 0x0000 and 0xFFFF.

Both paths therefore finish two cycles after their input, as before. The
last payload beat taken in t+10 and a late field taken in t+10 are both in
the sum in t+12, when beat 5 is accepted in the worst phase. Every row of
the deadline table in the interface specification holds unchanged.

Receive latency
~~~~~~~~~~~~~~~

The lookup registers its match at beat 4 (beat 5 with VLAN), and the
prediction compare follows the SEQ field. The first payload byte is byte
54 (58 with VLAN, more with options), and its data beat leaves one cycle
after the MAC beat that completes it, partial if need be. The status beat
comes separately at the end, so data never waits for the checksum and the
first byte reaches the strategy within 4 cycles.

Back-to-back frames
~~~~~~~~~~~~~~~~~~~

A frame shorter than 60 bytes is a runt, so the smallest valid segment is
eight beats. Even at one beat per cycle (faster than the line) that is one
session-engine event every 8 cycles, against a capacity of one every two,
so segments never queue behind each other. At the real line rate, with
preamble and gap, a minimum frame takes about 22 cycles.

Loss recovery
~~~~~~~~~~~~~

The arbiter fetches the head segment's descriptor and first template beat
when the second duplicate ACK is accepted, so the retransmission starts
one cycle after the third. A control frame in flight is cut, and no control
frame or RTO retransmission is granted while the fast retransmission waits.
Behind a live order the count starts at the order's tlast, and the order
start is held while the fast retransmission waits. When two sessions are
in recovery, the PREFETCH of the one that reached its second duplicate ACK
first keeps the reader, and the other's waits until the reader is free.
Another session's RTO retransmission on the wire is cut too, unless it
ends a hold. The buffer
answers a read while another segment streams and pins it behind that
segment, so the fast retransmission's PREFETCH (or, without one, the FAST
itself) is read while the RTO frame is on the wire. Its launch then cuts
that frame as an order would, and its beat 0 follows the cut beat by one
cycle. The cut frame's ``rr_done`` releases its pin, and the fast
retransmission's payload streams from the buffer during its header
beats.

Held parameter write
~~~~~~~~~~~~~~~~~~~~

A parameter write held for an owed RST waits for one build. The build
takes 2 cycles to start and read the parameters, 17 fixed cycles of
checksum terms, and then the template RAM port in 10 cycles to write the
slot. It gets the port only in cycles without a frame read (``tr_en``
low). From the address and data handshake to ``bvalid`` the write takes
the 19 fixed cycles, the time to find 10 free cycles, and 4 cycles to end
the build and answer. With every cycle free that is 33 cycles.

The frame engine reads the template once for each beat up to the one in
which the payload starts: 7 to 9 reads for an order, a retransmission, an
ACK, a FIN or a RST, and up to 10 for a SYN or SYN-ACK with a tag and
every option. Payload beats, repeats of a held checksum beat and the
cycles between frames read nothing. A frame that is not cut is followed
by at least two free cycles, because the next launch waits until the MAC
has taken the last beat, which was read two cycles before. An aborted
order whose beat 7 is still header leaves only one, because its checksum
beat becomes the last beat in the cycle beat 7 is read. A frame is cut
only by a higher class, so a run of frames with no free cycle between them
holds at most four (a control frame, an RTO and a fast retransmission,
each cut by the next, then an order). That is at most 37 reads, or 36 when
the order is aborted.

Whatever the MAC does, a free cycle therefore follows at most 37 reads,
and each further one follows at most 36 more. Finding 10 free cycles takes
at most 37 x 10 + 1 = 371 cycles, so ``bvalid`` comes within 19 + 371 + 4
= 394 cycles. The interface specification gives 1,300.

At the line rate the MAC sets the pace. The frame engine issues a beat
only while fewer than three are queued or in the read stage, so every
template read ends as a beat the MAC takes, except for the beats a cut
drops (at most three, or one when the queue is empty), the beat read in
the cycle an order is aborted, and at most four still in flight. Over a
launch and the frames that cut it, that is at most 4 extra reads for every
7 beats taken (three cuts with nothing queued, then an aborted order of 7
beats), so the reads in any stretch of cycles are at most 11/7 of the
beats taken there plus 18. A MAC that takes at most 15 beats in any 32
cycles takes at most 60 in 122 cycles. That allows at most 112 reads, so
at least 10 of the 122 cycles are free, and ``bvalid`` comes within 19 +
122 + 4 = 145 cycles against the specification's 300. With ``tready``
held low the reads stop after at most 18, and the write is answered within
51 cycles against the specification's 200.

Clock
~~~~~

No stage holds more than about two 32-bit add or compare levels, which is
1.1 ns each at the ASAP7 slow corner against a 3.0 ns cycle.

Synthesis and layout
--------------------

Both flows use OpenROAD-flow-scripts on ASAP7 with one config
(``syn/config.mk``) and one SDC (``syn/constraint.sdc``). ``MTOE_UNIT``
picks the module to build (``mtoe_top`` or one unit) and ``MTOE_SIZE``
picks full or small, and together they name the flow variant, so runs of
different units never share a results folder. The SDC tells a unit's engine ports, which share a name with a port of
``mtoe_top``, from its internal ports, which are nets between two units.
Engine ports get a maximum input and output delay of 600 ps (20% of the
cycle, for the flops and wire outside the block) and a minimum of zero, so
hold there is checked against a change right after the edge.

Each internal net gets one arrival time. It is the input delay at the
receiving unit, and the driving unit gets an output delay of the period
less the arrival, so the two ends of every net add up to one cycle. The
default arrival is 900 ps. Unit outputs that come from a flop arrive by
about 400 ps in the ``make synth`` netlist, and the logic behind an input
takes up to about 1,100 ps, so both ends keep some margin. A path that runs
through a unit without a flop, such as the start cycle, would get nothing
in the middle unit under one split, so the nets on such chains, and
outputs with logic after their flop, are listed in the SDC with their own
arrival. Each is taken from the ``make synth`` netlist at WC: the worst path
through the net is found and its slack is shared equally between the units
it passes. The start cycle, for example, runs from ``s_start_type`` through
``mtoe_tx_spec`` to ``ord_req`` (1,530 ps), through the launch select of
``mtoe_tx_frame`` to ``tr_en`` (2,390 ps), and into the template RAM's
address in ``mtoe_tx_tmpl``.

Every budget lies between the arrival and the required time of its net in
the ``make synth`` netlist at WC, by at least 200 ps on either side
(``frame_busy``). When the budgets were set, every unit timed alone with
the SDC before placement had at least 117 ps of setup slack at WC. The
arbiter had the least, and on the current RTL it has 142 ps, on the two
cells from ``ord_req`` to ``fs_valid``. The
tightest chains are the frame start from ``mtoe_tx_arb`` through
``mtoe_tx_frame`` to ``frame_busy`` in ``mtoe_conn_mgr``, whose worst path
starts at ``s_start_type`` and ends in the build grant, and the start cycle
above, with 806 ps and 982 ps of slack in the whole engine before
placement (``make synth``).

An internal input has a minimum delay of 30 ps, the fastest clock-to-Q of
the library's flops at BC, and an internal output a minimum delay of
-30 ps, so every driver holds its outputs for as long as its receivers
assume and hold across the boundary is still checked at both ends.
Internal inputs are driven by a BUFx2 and internal outputs carry 2 fF,
about four gate inputs. The budgets assume that the clock reaches the
clock pin of every unit at the same time, since each run times its own
clock tree from that pin. A unit with a deep clock tree therefore spends
its insertion delay out of the share of every output that comes from one
of its flops (``doc/known_issues.rst``). The chain budgets are the only timing exceptions,
and there are no false or multicycle paths.

A unit whose inputs fan out to hundreds of flops (``mtoe_regs``
reads every session's published state, for example) needs more hold
buffers than the 20 % of its instances that the flow's repair after clock
tree synthesis allows by default, so ``syn/cts_repair.tcl`` runs the same
repair with a budget of 100 %. The hold repairs of ``mtoe_timers`` aim at
10 ps instead of zero, because one BC hold path into a RAM's write data
closed at zero in the repair after global routing and came out 0.1 ps
short after detailed routing.

``make synth`` keeps each unit of ``mtoe_top`` as its own module, so Yosys
counts cells by unit, and OpenSTA times the netlist before placement with
an ideal clock and no wire load. The figures for the full-size design, by
unit, are in the README's synthesis table. Optimization stops at the unit
boundaries, so the total can differ a little from a flat synthesis of the
same RTL.

The slack is for the worst path that ends in the unit, and the levels
count the cells on it. Most transmit units end their worst path at the
``s_start_type`` input, whose 600 ps input budget leaves the unit about
2.4 ns for up to 45 levels. The requirements let a block past
40,000 cells be laid out at a reduced size, so ``mtoe_tx_spec`` (about
50,000 cells) runs at 8 sessions and 256 pages and every other unit at
full size (``PNR_UNITS`` in ``syn/synth.mk``).

``make pnr`` takes the units listed in ``PNR_UNITS`` through placement,
clock tree, routing and the flow's repairs, one unit at a time with four
threads (``PNR_JOBS`` and ``PNR_CORES``), then reads
the routed design back with its extracted parasitics and reports the worst
and total negative setup and hold slack at the WC and BC corners, the
router's DRC count and any unrouted net. A unit passes with every net
routed, no DRC violation and no negative slack at either corner. The
measured figures are in the README.

What the protocol models found
------------------------------

Three Murphi models are checked with rumur by ``model/run.sh``. The message
model (``model/mtoe_protocol.m``) plays one engine session against one
exchange peer over a network that loses, duplicates and reorders. The
pipeline model (``model/mtoe_pipeline.m``) runs the session engine, the
delivery prediction and the buffer cycle by cycle. The SACK model
(``model/mtoe_sack.m``) checks the selective retransmission of a later
release before its RTL is written. Each fix from the design review, and
each rule the models check, has a constant that a variant sets false, and
the run requires every such variant to fail with the expected error, so
the models are shown able to fail. The rules that the second review of
the SACK change added were broken in scratch copies of the model instead,
with the results listed in ``doc/sack.rst``. Three constants of the SACK
model are run false and must pass instead. One gives the smaller
scoreboard that overflows, and the other two show rules that the design
does not rely on.

.. list-table:: ``model/run.sh`` on an 8-core machine shared with other jobs
   :header-rows: 1
   :widths: 26 20 54

   * - Run
     - States, time
     - Result
   * - ``protocol``
     - 3,141,099, 100 to 190 s
     - No error, every cover point reached, the end is always reachable
   * - ``protocol_abort_seq``
     - a few seconds
     - An aborted order that takes a sequence number is caught
   * - ``protocol_ack_build``
     - a few seconds
     - A handshake ACK sent before the template build carries refused
       options
   * - ``protocol_fin_wait_2``
     - a few seconds
     - Without the FIN-WAIT-2 probe the session can deadlock
   * - ``protocol_two_bit``
     - a few seconds
     - With 2-bit sequence numbers an old segment is taken as new
   * - ``pipeline``
     - 806,492, 20 to 50 s
     - No error, every cover point reached
   * - ``pipeline_dr1``, ``_dr3``, ``_dr6``, ``_dr7``
     - a few seconds each
     - Each review case fails without its fix (table below)
   * - ``pipeline_forwarding``
     - a few seconds
     - Without the write-stage bypass a stale word is written back
   * - ``pipeline_return_pin``
     - a few seconds
     - Without the wait, a list return frees a pinned segment
   * - ``sack``
     - 4,808,401, 197 s
     - No error, every cover point reached, no deadlock
   * - ``sack_one_range``
     - 5,898,918, 285 s
     - The same with a scoreboard of one range, which overflows
   * - ``sack_keep_ranges``
     - 4,854,827, 258 s
     - Ranges kept across an RTO pass as well (see below)
   * - ``sack_free_on_sack``
     - under a second
     - A page freed on SACK leaves a segment above SND.UNA unbuffered
   * - ``sack_cursor_seq``
     - about 2 s
     - Without the cursor SEQ test the pass reads a page that a
       cumulative ACK freed
   * - ``sack_cursor_restart``
     - about a second
     - A pass that restarts at the head sends a segment twice
   * - ``sack_past_snd_nxt``
     - under a second
     - A block past SND.NXT marks a segment SACKed before it is sent
   * - ``sack_stale_read``
     - 4,802,485, 371 s
     - A read that meets a FAST with the pass flag need not be void as
       well (see below)
   * - ``sack_bound_stops``, ``_read_before_reclaim``, ``_no_renege``,
       ``_request_lost``
     - 5 to 27 s each
     - Each review case of the change fails without its fix (table in
       the SACK model section)

The four full-size SACK runs use four checker threads, the other SACK
runs two and the other models one per CPU. The entries of the first two
models take about seven minutes. Each full-size SACK run takes three to
four minutes when it is the only checker on the machine, and the broken
variants a few seconds to half a minute each, plus compiling the
generated C.
``make model`` calls the script, and ``BUILD`` sets the folder for the
generated files.

Message model
~~~~~~~~~~~~~

The sizes are the smallest at which segments collide: 3-bit sequence
numbers (the engine's ISN is 6, so its second order and its FIN wrap
past zero), a window of two, two segments in flight each way, two orders
from the engine and one data unit from the peer. The engine opens, the
peer passively accepts, data goes both ways, either side closes (through
TIME-WAIT, simultaneous close included) and either side may abort once.
The engine does fast retransmission after three duplicate ACKs, partial
ACK retransmission and RTO retransmission of the head segment only, from
a buffer that it must not empty before SND.UNA passes. The peer is a
simple TCP that acknowledges at once and retransmits only on RTO.

A segment that a state does not expect is an explicit error. No such
error was reached: a SYN-ACK with a wrong ACK in SYN-SENT, a bare SYN from
the passive peer, in-window data after a FIN and a segment without ACK in
a synchronised state never occur. The checked properties are in-order
delivery without gap or duplicate in both directions, committed data
kept until acknowledged, SND.UNA <= SND.NXT <= SND.UNA + window (modular),
SND.NXT counting only SYN, committed orders and FIN, the RTO armed while
anything is outstanding, acknowledged data actually received by the other
side, no deadlock, and that both ends can always get back to CLOSED. Cover
points confirm that fast retransmission, partial ACK retransmission,
retransmission across the wrap, challenge ACKs, simultaneous close and a
commit poisoned by a closed session are all reached.

What we had to decide while writing it:

* In FIN-WAIT-2 the engine waits for the peer's FIN with nothing
  outstanding. If the peer vanished and its RST was lost, nothing would
  ever move. The model gives the engine the long timer in FIN-WAIT-2 (a
  keepalive probe, which a vanished peer answers with RST), and the peer
  a FIN-WAIT-2 timeout. Without the probe rumur finds the deadlock: the
  peer aborts from CLOSE-WAIT, its RST is lost, and the engine waits in
  FIN-WAIT-2 for good.
* With 2-bit sequence numbers an old data segment lands in the window
  after the FIN, so 3 bits are the smallest size at which the model is
  meaningful. The two-bit variant is kept as a run that must fail.
* A pure ACK whose SEQ is RCV.NXT + RCV.WND is outside the window under
  the acceptability test of RFC 9293 section 3.10.7.4, and we keep that
  test as written. Progress still holds, through the sender's RTO.
* The handshake ACK is sent only after the control template has been
  rebuilt with the agreed options. The variant that sends it earlier
  carries the options of the SYN, which the peer refused.

It leaves out: window changes and zero-window probes (the window is a
constant two), SACK, simultaneous open (the peer is passive), more than
one connection at a time (a new connection starts only after the
network is empty, which stands for 2 MSL), timers that fire while
segments are still in flight (the network makes its own copies instead),
the delayed ACK (the engine's ACKs wait as owed flags, the peer answers
at once), option values and timestamps, and more than one duplicate per
connection.

Pipeline model
~~~~~~~~~~~~~~

The pipeline model has two sessions and three pages. Received frames
follow the wire timing of the smallest valid segment: header at beat 4,
first data beat three cycles later, last beat no earlier, and the next
header five cycles after a last beat. Session 0 receives data (a peer
stream of two units, in segments of one or two) and ACKs, session 1 ACKs
only. Each run has two received frames, two orders, one host abort and
one RTO expiry (both on session 0), and the buffer's splice writes a
cycle or two after its read. The strategy side checks that bytes marked
good are exactly the in-order stream and that a segment's status beat
leaves before the next segment of the session sends data. The buffer side
checks that every page is on exactly one list (walking every list), that
a closed session holds no pages, and that a retransmitted segment stays
on its list until its frame ends. The RTO must be armed whenever data is
outstanding and no timer command is in flight. Deadlock is checked with
the model restarting from reset whenever everything has drained.

The four review cases fail as the review said when their fix is
switched off:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Case
     - Counterexample found
   * - DR-1
     - The ACK for everything is decided, an order commits while the RTO
       still runs, the stop lands and the new segment has no timer.
   * - DR-3
     - A commit appends to a one-segment list between the splice's read
       and write, and the new page ends up on no list.
   * - DR-6
     - A segment covering RCV.NXT passes while delivery has already moved
       past it, so the strategy's good stream misses bytes.
   * - DR-7
     - The list return of an aborted session is followed by a commit that
       still read the old published state, and the page stays on the
       closed session's list.

What the model found, and what we had to decide:

* A list return could free a segment that a retransmission frame was
  still reading. With retransmission frames of five cycles, an abort
  during an RTO retransmission returns the list under the pin, and the
  page can be reserved and rewritten by the next order. The list return
  now waits for the pin (the variant without this wait fails).
* Two segment commits of one session never meet in the pipeline at the
  stated frame timing, and the commit queue never holds more than one
  event. The forward stage is exercised by a segment next to a host
  command or a timer expiry of the same session. The variant without
  forwarding fails because an expiry writes back a stale SND.UNA.
* A reclaim request must be acted on only once the published SND.UNA
  includes the ACK that caused it. The first version of the model let the
  buffer read the head segment in the same cycle as the write-back,
  against the SND.UNA published a cycle earlier, and the buffer then
  found the head unacknowledged, cleared the pending bit and never
  reclaimed (a cover point stayed unreached).
* When an RTO stop lands in the same cycle as a commit of the same
  session, the commit's arm-if-idle must be applied after the stop.
* The link macro is single-port, so the buffer performs one list
  operation per cycle, in this order of priority: splice write, list
  return, append, splice read, reservation. An order start that needs a
  page from the free list is not ready in a cycle where the port is
  taken.
* A header taken in the same cycle as a commit's prediction reset counts
  as past its header, so the reset is skipped.

It leaves out: segments of more than one page, the high-water counter
after reset (the free list starts full), the data RAM and its word
gathering, reopening a session, data on session 1, window and cap
limits, fast retransmission, the strategy stream's exact beat count and
anything after the receive window. Sequence numbers do not wrap in this
model (the message model covers the wrap).

SACK model
~~~~~~~~~~

The SACK model follows the selective retransmission planned for a later
release (RFC 2018, RFC 2883 and RFC 6675), one engine session against one
exchange peer. The engine sends five orders of one sequence unit each,
from ISS 13 with 4-bit sequence numbers, so the fourth and fifth wrap past
zero. The window is four segments and the buffer has four pages of one
segment each, so the fifth order waits for the window. Each direction has
a channel of two messages that loses and reorders, and one message per run
may be duplicated. The peer keeps out-of-order segments and answers every
arrival at once with a cumulative ACK and its SACK blocks. A D-SACK block
comes first, then the block holding the segment that caused the ACK or the
newest arrival, then the rest. The peer may renege (drop its out-of-order
queue) at any time. A stray ACK of SND.UNA with a block just past SND.NXT
may arrive while nothing is outstanding, and a duplicate ACK with a block
that starts at SEG.ACK may arrive in a SACK recovery.

The engine keeps two SACKed ranges, merged from the blocks it takes. It
takes a block only when SEG.ACK < left < right <= SND.NXT, never takes a
D-SACK block, and ignores every block of an ACK below SND.UNA. When the
merged ranges do not fit, the lowest and the highest are kept. An ACK
that moves SND.UNA to the start of a stored range or inside one is taken
as reneging and empties the ranges, its own blocks included. Recovery
starts on the third duplicate ACK, or when the merged ranges (counted
before the limit) number three or hold more than two units, and the head
is asked for as a FAST with the pass flag set. The first rule that
applies decides an ACK, in the order of the SACK page: the ACK that
reaches the recovery point ends recovery and starts nothing, reneging
(only on an ACK beyond SND.UNA) in a SACK recovery asks for the head
again and restarts the pass, and any other
ACK in the recovery that advances SND.UNA or takes a block sets the pass
flag. An RTO empties the ranges, ends the SACK recovery and sends the
head, and the first release's recovery rules apply until the recovery
point is reached. A cumulative ACK only moves SND.UNA. A reclaim step of
its own then returns the pages behind it to the free pool, once no read
is in progress.

While the pass flag is set and the FAST flag is clear, the pass makes
HOLE reads from the recovery cursor, which sits just after the last
segment that the pass took or stepped over. A read is two steps. Its
pick needs a free pass slot, is never made while a reclaim is owed, and
judges the segments with the ranges and SND.UNA of that moment. A cursor
at or before the head SEQ makes the read take the head. Otherwise the
read steps over at most one SACKed segment (the design steps four pages)
and then answers that the pass must continue, or it finds the first
segment below the highest SACKed unit that is not SACKed, or it stops at
that unit or at the tail with nothing found. A found hole waits in one of
two pass slots with the position before it, and the pass slots, the
grant of the FAST head, frame ends, cuts, releases and the close follow
the rules listed in the model section of ``doc/sack.rst``. One frame is
on the link at a time, and the RTO and the fast retransmissions after an
RTO go out at once.

The checked properties are delivery in order without gap or duplicate
(every payload is its order number), every page in either the free pool
or the session list and never both, every segment from SND.UNA to SND.NXT
on the list in order with its data whether SACKed or not, SND.UNA <=
SND.NXT <= SND.UNA + window (modular), acknowledged data received, the
recovery point inside SND.UNA to SND.NXT, a pinned page never free, and no
deadlock. The liveness property that every order can still be delivered
and acknowledged is left out, because its proof ran for more than ten
minutes once the pass slots and frames were added. For the pass the model
checks the rules listed in ``doc/sack.rst``, among them these:

* No segment is sent twice in one pass, the pass never reads a page that
  has left the list, and no read answers a segment below the SND.UNA of
  its pick.
* No order is sent into a sequence number that the ranges already mark
  SACKed.
* An idle pass in a SACK recovery owes nothing. The cursor is past the
  head, and no segment after the cursor lies below the highest SACKed
  unit without being SACKed.
* The RTO fires in a SACK recovery with the pass idle only when a
  message was lost in that recovery, the peer dropped a segment that the
  engine did not hold as SACKed, or a range was dropped at the limit.
  A lost pass frame is left to the RTO by design.

Cover points confirm that a D-SACK of each kind arrives, that recovery
starts by each rule, that the pass steps over a SACKed segment to a
second hole, stops at its bound and restarts at the head after a partial
ACK, that a SACK request meets a read in progress and keeps the pass
going, that a new pass voids a read, that a found hole is released
because SND.UNA moved, that reneging is seen both in and out of a SACK
recovery, that an RTO follows a lost message in a SACK recovery and that
a retransmission crosses the wrap. The overflow is reached in the
one-range run, because a window of four holds at most two ranges above
the hole at SND.UNA.

The fixes from the design review of the change fail as follows when
switched off:

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Run
     - Case
     - Counterexample found
   * - ``sack_bound_stops``
     - SK-1
     - After the FAST head a read steps over one SACKed segment and
       answers that the pass continues. Taken as the end of the pass,
       that answer leaves the hole behind the segment unsent.
   * - ``sack_read_before_reclaim``
     - SK-4
     - A read picked after a partial ACK and before its reclaim follows
       the acknowledged head, judges the next segment against the new
       SND.UNA as past the highest SACKed unit and ends the pass, which
       then owes the new head.
   * - ``sack_no_renege``
     - SK-7
     - The pass steps over a SACKed segment and the peer drops it. The
       ACK that lands at its start only continues the pass from the
       cursor beyond it, so the segment waits for the RTO with nothing
       lost.
   * - ``sack_request_lost``
     - SK-8
     - A partial ACK arrives while a read that finds nothing runs. The
       answer clears the flag, and the new head is never sent by the pass.
   * - ``sack_stale_read``
     - SK-8
     - Passes since the pass slots were added. A read that meets a FAST
       with the pass flag has always also met a move of SND.UNA or a low
       ``tcp_sack_rec``, and the release of a stale hole or of a hole
       found out of recovery frees what it finds. The rule stays as a
       second guard.

What we had to decide, and what the specification must state:

* A segment goes out at most once per pass, not once per recovery. A
  segment that the pass sent and the peer SACKed and then dropped is
  sent again as the head when reneging is seen, and the pass starts
  again after it.
* Reneging of a range that was dropped at the limit cannot be seen, so
  such data waits for the RTO. With four ranges this needs five holes in
  one window, and in the model only the one-range run reaches it.
* A lost pass frame, and a segment that the peer drops before the engine
  holds it as SACKed, are repaired by the RTO, because the engine cannot
  tell them from frames still in flight.
* The head is sent at the start of a recovery, on reneging, and whenever
  a read finds the cursor at or before the head SEQ, whatever the ranges
  say. Because of this, keeping the ranges across an RTO does no harm in
  the model (``sack_keep_ranges`` passes), although RFC 2018 section 8
  asks for them to be emptied and the change does so.
* A cumulative ACK may free the segment behind the cursor. The read must
  compare the cursor SEQ with the head SEQ before it follows the cursor
  page, because that page may already be free or hold another order.
* Blocks are judged against SEG.ACK and the SND.NXT of the moment. A block
  that ends past SND.NXT is never taken, or an order sent later into that
  sequence number would count as SACKed before the peer saw it.
* A D-SACK block carries no loss information. Taking it as an ordinary
  block would change nothing, because it lies below SEG.ACK or inside
  block 1, and counting an ACK with only a D-SACK as a duplicate only
  starts recoveries early. Neither is a rule whose breach the model can
  show, so neither has a variant.
* The pass is bounded by the highest SACKed unit only, not by the
  recovery point, so orders sent during the recovery are retransmitted by
  the pass when later blocks show them missing.
* At this size the ACK that ends a recovery never meets the loss rule, so
  the rule that it starts nothing cannot be shown to matter, and it has no
  variant. A run with the rule from before the review reaches the same
  states. After an RTO no SACK recovery starts before the recovery point
  is reached, although blocks are still merged.

It leaves out: segments longer than one unit (so a segment is either
wholly SACKed or not at all) and MSS byte counts, four ranges, reads that
step more than one page, the held head slot and PREFETCH, the clean bit,
cycle timing beyond the split of a read into pick and answer, more than
one cut per connection, cuts and closes while a message is in flight,
timestamps, window changes, the handshake, a new connection while a
detached list waits, other sessions, sessions without SACK, stray ACKs while data is
outstanding (they multiply the states through the duplicate count), more
than one duplicate per run, and timers that fire while messages are in
flight.
