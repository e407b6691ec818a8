Register map
============

The host reaches the engine through a 32-bit AXI4-Lite slave with 12-bit
byte addresses. Every register is 32 bits wide and word aligned. The
offsets, field codes and reset values below are also given to software in
``sw/mtoe_regs.h``.

Bus behaviour
-------------

A write is taken when its address and data are both valid. ``awready`` and
``wready`` rise together in that cycle, and the response is valid in the
next cycle. A write to a session parameter register (0x104 to 0x130) is
answered only once every unit has stored it, and no other write is taken
until it is. For a write taken in cycle w, ``s_axil_bvalid`` rises in
cycle w + 2, whatever the frame traffic and the MAC do. The one exception
is a write for a session that owes a RST while a template build of that
session runs. It is held until that build is done and is answered within
the bounds given under Where requests meet in the interface specification.
A read of a local register is answered in the cycle after the read address
is taken, and a read of a counter in the cycle after that, because
counters are read through a registered port. One write and one read can be
in progress at once. When a read and a write of the same register are
taken in the same cycle, the read returns the value from before the write.

Every access to an address that is not listed on this page (including one
that is not word aligned) gets SLVERR, and a write to it changes nothing.
Mapped addresses answer OKAY, except for the partial parameter writes
below. A write to a read-only register is ignored, and a read of the
write-only ``COMMAND`` register returns zero. Byte strobes are honoured,
except on the session parameter registers (0x104 to 0x130), where a write
whose strobes are not all set gets SLVERR in the next cycle and changes
nothing, neither the shadow nor any unit's copy. Bits outside the fields
of a global register are not stored and read as zero.

During reset ``awready``, ``wready`` and ``arready`` are low and no
response is pending. An access presented in the first cycle after reset is
taken in that cycle. Reset returns every register to the value in the
tables.

Global registers
----------------

Times are in microseconds of the engine tick unless marked as TSval ticks.
With the reset values a tick is 1 us and a TSval tick is 1 ms.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 16 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D544F45
     - Block identifier ("MTOE").
   * - 0x004
     - ``CAPS``
     - RO
     - 0x04000020
     - [15:0] sessions, [31:16] pages of the retransmission buffer, as
       built (``PAGES``, 1,024 at the product size).
   * - 0x010
     - ``MAC_LO``
     - RW
     - 0
     - Low 32 bits of the engine MAC address.
   * - 0x014
     - ``MAC_HI``
     - RW
     - 0
     - [15:0] high 16 bits of the MAC address, so the address is
       {``MAC_HI``\ [15:0], ``MAC_LO``}. Addresses and ports go on the
       wire most significant byte first, so ``MAC_HI``\ [15:8] is the
       first octet.
   * - 0x018
     - ``VLAN``
     - RW
     - 0
     - [11:0] VID, [16] an 802.1Q tag is expected on receive.
   * - 0x020
     - ``TICK``
     - RW
     - 333
     - [15:0] clock cycles per tick (0 is taken as 1).
   * - 0x024
     - ``TS_DIV``
     - RW
     - 1,000
     - [15:0] ticks per TSval tick (0 is taken as 1).
   * - 0x028
     - ``RTO_MIN``
     - RW
     - 200,000
     - Lower bound of the RTO.
   * - 0x02C
     - ``RTO_MAX``
     - RW
     - 60,000,000
     - Upper bound of the RTO.
   * - 0x030
     - ``RTO_INIT``
     - RW
     - 1,000,000
     - RTO before the first RTT sample, clamped to the bounds.
   * - 0x034
     - ``DELACK``
     - RW
     - 40,000
     - Delayed-ACK time.
   * - 0x038
     - ``KEEPALIVE``
     - RW
     - 7,200,000
     - Keepalive idle time in TSval ticks.
   * - 0x03C
     - ``TIME_WAIT``
     - RW
     - 60,000
     - TIME-WAIT length (2 MSL) in TSval ticks. It also limits how long a
       session waits in FIN-WAIT-2 for the peer's FIN.
   * - 0x040
     - ``RETRY``
     - RW
     - 8
     - [7:0] consecutive RTO expiries, with no advance of SND.UNA between
       them, that abort the connection. The same number of unanswered
       keepalive probes aborts it at the next keepalive expiry.
   * - 0x044
     - ``CHACK``
     - RW
     - 1,000
     - [15:0] challenge ACKs allowed per 1,000 TSval ticks.
   * - 0x048
     - ``FREE_PAGES``
     - RO
     - pages
     - Buffer pages on no session list (``buf_free_pages``).
   * - 0x04C
     - ``EXC_DROPPED``
     - RO
     - 0
     - Exception records dropped, saturating.

The configuration is meant to be written before traffic starts. Every unit
samples it where it uses it, so a change takes effect on the next timer
armed or frame checked. Every interval must be below 2^31 of its unit,
because deadlines are compared modulo 2^32. ``RTO_MIN`` must not be above
``RTO_MAX``.

Session window
--------------

``SESSION`` (0x100, RW, reset 0, bits [4:0]) selects the session that the
parameter writes and the next command apply to.

The parameter registers from 0x104 to 0x130 are write-through. A write is
broadcast to the units on the parameter bus with the current ``SESSION``
and the register index (offset minus 0x100, divided by four), and the
value is also kept in one shadow per register. A read returns the last
value written to that register, for whichever session it was written.
Software therefore writes the parameters of a session and then its
command. All 32 bits are stored. Bits outside the fields below are
reserved and must be written as zero.

The shadow takes the new value at the edge that ends the cycle in which
the write's address and data are taken, even while the write response
waits for the parameter bus. A read whose address is taken in a later
cycle, before or after ``s_axil_bvalid`` rises, returns the new value, and
a read taken in the same cycle as the write returns the old one.

Reset sets every shadow to 0, so a read after reset returns 0. The copies
that the units keep per session are not reset and keep the last value
written before the reset, except the message lengths, which return to
unset. Every unit stores a parameter write at the same clock edge, the one
at which its response rises. A write whose response is valid in the first
cycle of reset or earlier is therefore kept in every unit, and a parameter
write whose response has not risen by the first cycle of reset is lost in
every unit and is never answered. After a reset, no
order of a type starts before the register holding its length is written
again. Each register sets its own two types, so ``MSG_LEN23`` alone lets
types 2 and 3 start while types 0 and 1 stay unset. A copy holds no
defined value after power-up until it is written, so
software writes every parameter of a session before its first OPEN.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Offset
     - Name
     - Fields
   * - 0x104
     - ``PEER_MAC_LO``
     - Low 32 bits of the peer (next hop) MAC address.
   * - 0x108
     - ``PEER_MAC_HI``
     - [15:0] high 16 bits of the peer MAC address, whose first octet on
       the wire is [15:8].
   * - 0x10C
     - ``VLAN_TAG``
     - [15:0] TCI sent on transmit, [16] a tag is sent.
   * - 0x110
     - ``LOCAL_IP``
     - Engine IPv4 address.
   * - 0x114
     - ``PEER_IP``
     - Peer IPv4 address.
   * - 0x118
     - ``PORTS``
     - [31:16] local port, [15:0] peer port.
   * - 0x11C
     - ``IP_PARAMS``
     - [7:0] TTL, [13:8] DSCP.
   * - 0x120
     - ``TCP_PARAMS``
     - [15:0] MSS sent in the SYN, [19:16] window scale, [20] request window
       scaling, [21] request timestamps.
   * - 0x124
     - ``RCV_WND``
     - Receive window in bytes.
   * - 0x128
     - ``MSG_LEN01``
     - [10:0] length of message type 0, [26:16] of type 1, in bytes.
   * - 0x12C
     - ``MSG_LEN23``
     - [10:0] length of message type 2, [26:16] of type 3.
   * - 0x130
     - ``ISN``
     - Initial send sequence number used by the next OPEN.

Commands
--------

A write to ``COMMAND`` (0x134, WO) with byte 0 enabled starts the command
in [3:0] on the session in ``SESSION``. OPEN carries the ``ISN`` shadow and
WINDOW the ``RCV_WND`` shadow. Commands run one at a time. A command
written while another is running is refused at once with BUSY, whatever
its opcode, is not run, and leaves the running command alone. An unknown
opcode is therefore refused BUSY while a command runs and OPCODE
otherwise, and ``CMD_STATUS`` shows the written opcode either way. A
command written in the cycle the previous one ends is accepted.

``CMD_STATUS`` (0x138, RO, reset 0) shows the progress of the last command.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - [0]
     - busy
     - A command is running.
   * - [1]
     - done
     - The last command has ended, or was refused with BUSY.
   * - [7:4]
     - refuse
     - Refusal code of the last command, 0 when it succeeded.
   * - [11:8]
     - opcode
     - Opcode of the last command.

A BUSY refusal shows busy and done both set, with the refused opcode. When
the running command ends, its own opcode and result replace it.

.. list-table::
   :header-rows: 1
   :widths: 6 14 80

   * - Code
     - Opcode
     - Action
   * - 1
     - INSERT
     - Make the staged key (the last ``LOCAL_IP``, ``PEER_IP`` and
       ``PORTS`` written) the session's lookup entry. The lookup refuses a
       key that is already in the table, also as the session's own entry
       (DUPLICATE), and otherwise refuses the command while the session
       has an entry (STATE).
   * - 2
     - DELETE
     - Remove the session's lookup entry. Refused with STATE unless the
       session is CLOSED. If the closed connection still owes a RST, the
       entry is removed and the command ends only after that RST has left.
   * - 3
     - OPEN
     - Refused with STATE unless the session is CLOSED, and with NO_KEY
       unless it has a lookup entry. Otherwise the SYN template is built,
       SND.NXT is set to the ISN, the buffer opens the session, and the
       session engine sends the SYN. ``tmpl_ready`` is cleared and is set
       again once the handshake has settled and the control template is
       built. Only then can the session's bits of
       ``order_ready`` rise (see below).
   * - 4
     - CLOSE
     - No new order is started on the session. Once no order of the
       session is in flight, the session engine sends FIN. Orders can start
       again if the session engine refuses the CLOSE.
   * - 5
     - ABORT
     - The session engine resets the connection (a RST is sent unless the
       session is in SYN-SENT).
   * - 6
     - READBACK
     - The session engine takes a snapshot of the session, which is stored
       in the readback registers.
   * - 7
     - WINDOW
     - The session engine takes ``RCV_WND`` as the new receive window and
       sends a window update. A smaller window never moves the right edge
       left: it takes effect as data arrives.
   * - 8
     - BUILD
     - Rebuild the SYN template from the current parameters. Refused with
       STATE unless the session is CLOSED.

Any other opcode is refused with OPCODE, and a session number at or above
the session count with SESSION. The session engine may refuse CLOSE, ABORT,
READBACK, WINDOW and OPEN with its own code. Every refusal other than BUSY
also sends a CMD_REFUSED exception record.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Refusal
     - Meaning
   * - 0
     - NONE
     - The command succeeded.
   * - 1
     - STATE
     - The session is in the wrong TCP state, or already has a lookup
       entry (INSERT).
   * - 2
     - DUPLICATE
     - A lookup entry, the session's own included, has the same key.
   * - 3
     - NO_KEY
     - The session has no lookup entry.
   * - 4
     - OPCODE
     - Unknown opcode.
   * - 5
     - SESSION
     - Session number out of range.
   * - 6
     - BUSY
     - Another command is running.

Order readiness
~~~~~~~~~~~~~~~

The strategy sees whether it can start an order on the ``order_ready``
port, which has one bit per session and message type. Bit s*4 + t belongs
to session s and type t, so session 5 type 2 is bit 22, and the header
gives it as ``MTOE_ORDER_READY_BIT(s, t)``. The rules behind each bit are
given with the strategy interface.

Readback
~~~~~~~~

The readback registers hold the snapshot of the last successful READBACK.
The snapshot is taken in one cycle of the session engine, so the fields
are consistent with one another. All reset to zero, which is also the
CLOSED state.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Offset
     - Name
     - Content
   * - 0x140
     - ``RB_STATE``
     - [3:0] TCP state.
   * - 0x144
     - ``RB_SND_UNA``
     - SND.UNA.
   * - 0x148
     - ``RB_SND_NXT``
     - SND.NXT.
   * - 0x14C
     - ``RB_RCV_NXT``
     - RCV.NXT.
   * - 0x150
     - ``RB_SND_WND``
     - SND.WND, scaled.
   * - 0x154
     - ``RB_TS_RECENT``
     - TS.Recent.
   * - 0x158
     - ``RB_PEER``
     - [15:0] peer MSS, [19:16] peer window scale, [20] window scaling in
       use, [21] timestamps in use.
   * - 0x15C
     - ``RB_PAGES``
     - [6:0] buffer pages on the session's list.

The TCP state codes are CLOSED 0, SYN-SENT 1, SYN-RECEIVED 2, ESTABLISHED
3, FIN-WAIT-1 4, FIN-WAIT-2 5, CLOSE-WAIT 6, CLOSING 7, LAST-ACK 8 and
TIME-WAIT 9.

Counters
--------

Counters are read only and clear only in reset. The 32-bit counters stick
at 0xFFFFFFFF. The two 64-bit frame counters wrap. Reading the low half of
a 64-bit counter copies its high half into a holding register, and reading
the high half returns that copy, so software reads LO then HI and gets one
consistent value. A count event in the cycle of a read shows up in the
next read.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Offset
     - Name
     - Counts
   * - 0x400 + 4 x reason
     - ``DROP[reason]``
     - Received frames dropped with that reason, for reasons 1 to 23.
       Reasons 1 to 15 come from the parser and 16 to 23 from the session
       engine. 0x400 itself is not mapped.
   * - 0x480, 0x484
     - ``RX_FRAMES_LO``, ``_HI``
     - Frames that passed every parser check.
   * - 0x488, 0x48C
     - ``TX_FRAMES_LO``, ``_HI``
     - Frames whose last beat the MAC accepted, of every kind.
   * - 0x490
     - ``RX_DELIVERED``
     - Segments delivered to the strategy with good status.
   * - 0x4C0 + 4 x kind
     - ``TX_KIND[kind]``
     - Frames sent of each kind, for kinds 0 to 11.
   * - 0x500 + 4 x code
     - ``RESULT[code]``
     - Order results, for codes 0 to 6.

.. list-table::
   :header-rows: 1
   :widths: 8 24 8 24 8 28

   * - Reason
     - Name
     - Reason
     - Name
     - Reason
     - Name
   * - 1
     - MAC_ERROR
     - 9
     - FRAGMENT
     - 17
     - SEQ_WINDOW
   * - 2
     - RUNT
     - 10
     - IP_CHECKSUM
     - 18
     - OUT_OF_ORDER
   * - 3
     - TRUNCATED
     - 11
     - NOT_TCP
     - 19
     - RST_CHALLENGE
   * - 4
     - DST_MAC
     - 12
     - TCP_HEADER
     - 20
     - RST_INVALID
   * - 5
     - ETHERTYPE
     - 13
     - TCP_OPTION
     - 21
     - SYN_CHALLENGE
   * - 6
     - VLAN
     - 14
     - TCP_CHECKSUM
     - 22
     - ACK_INVALID
   * - 7
     - IP_HEADER
     - 15
     - NO_SESSION
     - 23
     - STATE
   * - 8
     - IP_OPTIONS
     - 16
     - PAWS
     -
     -

Among the session engine's reasons, a RST outside the window counts as
RST_INVALID and a SYN outside it as SEQ_WINDOW. ACK_INVALID covers a
segment with ACK clear, an ACK beyond SND.NXT or below SND.UNA -
MAX.SND.WND, an unacceptable ACK in SYN-SENT and an ACK at or below ISS in
SYN-RECEIVED. In SYN-SENT a RST without ACK is RST_INVALID, and a segment
with neither SYN nor RST is STATE.

The frame kinds are ORDER 0, RTX_FAST 1, RTX_RTO 2, ACK 3, DUPACK 4,
CHALLENGE 5, RST 6, SYN 7, FIN 8, PROBE 9, CUT 10 and POISON 11. The order
results are SENT 0, ABORTED 1, DEADLINE 2, WINDOW 3, STATE 4, REFUSED 5 and
LENGTH 6.

Timers
------

The tick prescaler divides the clock by ``TICK`` and the TSval clock
counts one per ``TS_DIV`` ticks. Both count from zero after reset and wrap
at 2^32. The RTO, delayed-ACK and window-probe timers run on ticks, and the
keepalive and TIME-WAIT timers on TSval ticks. A timer armed by a command
expires once its clock reaches the time of arming plus the interval, and
the expiry is seen at most 64 cycles later. Expiries are handed to the
session engine one at a time. A command that stops or rearms a timer
withdraws an expiry of that timer that has not yet been handed over.

RTT samples follow RFC 6298 section 2 with SRTT held times 8 and RTTVAR
times 4, in whole ticks. For a sample R, truncating every shift:

* first sample: SRTT8 = 8R, RTTVAR4 = 2R;
* later samples: RTTVAR4 = RTTVAR4 - (RTTVAR4 >> 2) + \|R - (SRTT8 >> 3)\|,
  then SRTT8 = SRTT8 - (SRTT8 >> 3) + R;
* RTO = (SRTT8 >> 3) + max(1, RTTVAR4), clamped to [``RTO_MIN``,
  ``RTO_MAX``].

Samples longer than 2^28 - 1 ticks are taken as 2^28 - 1. One segment per
session is timed at a time, from the commit that sends it to the first
ACK that covers its end. The sample is dropped if any retransmission of
the session ended while it was timed (Karn's rule). A backoff doubles the
RTO up to ``RTO_MAX`` and keeps it until the next sample. The RTO expiry
that is the ``RETRY``-th since SND.UNA last advanced (an RTO stop or
restart) is flagged as the retry limit, and the session engine aborts the
connection.

Keepalive expiries are counted per session. The count starts again when
the keepalive is restarted for a segment from the peer, and on TIME-WAIT,
a long-timer stop or a close, but not when the session engine restarts it
after its own probe. The keepalive expiry that finds ``RETRY`` expiries
already counted (at least one) is flagged as the retry limit as well.
Window-probe expiries are neither counted nor flagged.

While the transmit side reports a session as blocked only by the peer's
window, its long timer fires every RTO as a window probe. When the window
opens, a keepalive that was running starts again from its full interval.
A probe that the session engine requested before it took the peer's
window update is still sent. It is an ACK at SND.UNA - 1 like every
probe, which the peer answers with an ACK, so the only cost is one frame
each way.

Exceptions
----------

Exception records are 64-bit single beats on the exception stream: [63:56]
code, [55:48] session, [47:32] aux, [31:0] data. A CMD_REFUSED record (code
6) has aux = {8'b0, opcode, refusal code} and the command's data word
(ISN or receive window, otherwise zero) in data.

The records of one cycle enter an eight-entry arrival queue together, in
source order (session engine, speculative controller, connection manager),
and move one a cycle into a 128-entry stream queue. The stream therefore
keeps the order in which records were raised, and up to 138 records can
wait for the host (128 queued, 8 arriving and 2 in the output stages). No
source is ever stalled. A record that finds the arrival queue full is
dropped and counted in ``EXC_DROPPED``, and of records raised together the
later ones in source order are dropped first. This happens when the host
holds the stream off until both queues are full, or when records arrive
faster than one a cycle for long enough to fill the arrival queue. A reset
empties both queues.
