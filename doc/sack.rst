Selective acknowledgement
=========================

This is the agreed change that adds SACK reception and selective
retransmission (RFC 2018, RFC 2883 and RFC 6675) in a later release. It is
not in the RTL yet. Nothing on this page has been simulated or
synthesized, and the cost and timing figures are estimates worked out from
the RTL of the first release. The Murphi model described under Model
checks the protocol rules of the design as reworked after its second
review, at a small size. The
design has had two reviews, whose findings and their fixes are listed at
the end of this page, and the design as reworked after the second has not
been reviewed again. When the RTL is built, the architecture, interface
and register parts below are folded into ``doc/architecture.rst``,
``doc/interface.rst`` and ``doc/registers.rst``.

With SACK in use, the peer's ACKs tell us which segments it already holds
above the cumulative ACK. The session engine keeps that as up to four
sequence ranges per session in spare bits of the session word, and starts
loss recovery on the third duplicate ACK, as today, or as soon as the
ranges show that the head segment is lost. The head goes out exactly as
today's fast retransmission. The buffer then steps forward from a
per-session recovery cursor and sends every segment below the highest
SACKed byte that the peer does not hold, once per recovery and in sequence
order. Pages still return to the free list only on a cumulative ACK, and a
session without SACK sends and changes exactly what it does in the first
release.

Architecture change
-------------------

A recovery step by step
~~~~~~~~~~~~~~~~~~~~~~~

Session 3 has committed seven orders of 200 bytes, one page each, from
SEQ 1000 (S1 at 1000 to S7 at 2200, SND.NXT 2400), with timestamps and
SACK in use. The peer has acknowledged S1, and S2, S4 and S6 are lost. The
ranges are shown as offsets from SND.UNA, which is how the session word
keeps them.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - The peer sends
     - The engine does
   * - ACK 1200, SACK 1400-1600 (S3 arrived)
     - First duplicate ACK. Ranges {200-400}.
   * - ACK 1200, SACK 1800-2000, 1400-1600 (S5)
     - Second duplicate ACK, PREFETCH of the head S2 as today. Ranges
       {200-400, 600-800}.
   * - ACK 1200, SACK 2200-2400, 1800-2000, 1400-1600 (S7)
     - Third duplicate ACK (three ranges would also have started
       recovery). Recovery point 2400, SACK recovery on. S2 leaves one
       cycle later as RTX_FAST, and when it is granted the cursor points
       just after S2 (1400).
   * -
     - While S2 is on the wire, the pass reads S3 (offsets 200-400), finds
       it SACKed, and stops at S4 (400-600), which is below the highest
       SACKed byte (offset 1200) and not SACKed. The cursor moves to 1800,
       and S4 leaves as RTX_SACK right after S2. While S4 is sent, the
       next read skips S5 and finds S6, which follows S4. The read after
       that skips S7, finds S7 is the tail and ends the pass.
   * - ACK 1600, SACK 2200-2400, 1800-2000 (S2 arrived)
     - Partial ACK. S2 and S3 are reclaimed and the ranges become
       {200-400, 600-800} from 1600. The pass is asked to continue, but the
       cursor (2400) is past the new head S4, so nothing is sent again.
   * - ACK 2000, then ACK 2400
     - Partial ACK as above, then the ACK that reaches the recovery point
       ends recovery.

Three frames carry the three lost segments, each once, in sequence order,
and no segment the peer holds is sent. The units that change are these.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Unit
     - Module
     - Change
   * - Template and header builder
     - ``mtoe_tx_tmpl``, ``mtoe_tx_frame``
     - SACK-permitted in the SYN slot and a flag for it per session. Two
       NOPs in its place in a RST sent from the SYN slot. The new frame
       kind RTX_SACK, a descriptor slot number with every
       retransmission, and ``rr_done`` for frame ends only.
   * - Receive parser
     - ``mtoe_rx_parse``, ``mtoe_rx_parse_opt``
     - SACK-permitted and SACK options in the option walk, block capture
       and conversion, the D-SACK test, the SACK_OPTION drop reason.
   * - Receive delivery
     - ``mtoe_rx_deliver``
     - Carries the block fields in its event FIFO.
   * - Session engine
     - ``mtoe_rx_tcp`` and its submodules
     - Agreement, the scoreboard in the session word, the start of
       recovery from it, reneging, pass requests, the published ranges and
       the SACK-recovery bits.
   * - Retransmission buffer
     - ``mtoe_rtx_buf_list``, ``mtoe_rtx_buf_seq``, ``mtoe_rtx_buf_data``
     - Recovery cursors and their write registers, the bounded HOLE read,
       two pass descriptor slots with their pins, a payload stream opened
       at the grant, and a per-session bit that skips a reclaim pass with
       nothing to free.
   * - Transmit arbiter
     - ``mtoe_tx_arb``
     - Pass flags in the fast class, taken round robin, HOLE reads, two
       pass descriptors, a release port of its own, and a one-frame
       order-start hold for a found hole.
   * - Connection manager
     - ``mtoe_conn_mgr``
     - Passes the SACK agreement to the SYN-ACK rebuild.
   * - Timers
     - ``mtoe_timers``
     - An RTX_SACK frame counts as a retransmission for Karn's rule.
   * - Registers and statistics
     - ``mtoe_regs``, ``mtoe_stats``
     - The request bit, two readback bits, five counters, a drop reason
       and a frame kind.

The engine has no congestion window, so the pipe estimate of RFC 6675
section 4 is not kept. We use its loss rule and its order of
retransmission only.

Agreement
~~~~~~~~~

The host asks for SACK per session with ``TCP_PARAMS`` bit 22.
``mtoe_tx_tmpl`` keeps the bit with the other header parameters and puts
the SACK-permitted option into the SYN slot at OPEN and BUILD.
``mtoe_rx_tcp`` copies it into the session word at OPEN (``req_sack``), as
it does the timestamp request. The parser reports a SACK-permitted option
(kind 4, length 2) on every segment, and the session engine looks at it
only on a SYN-ACK in SYN-SENT and a SYN in SYN-SENT. SACK is in use
(``sack_ok`` in the word) when ``req_sack`` is set and the peer's SYN or
SYN-ACK carried the option. In a simultaneous open the agreement goes out
on ``synrcv_*`` to the connection manager, which passes it to the SYN-slot
rebuild, so the SYN-ACK carries the option only when both sides asked for
it. A CLOSED session's word reads as zero, so every connection starts with
SACK off.

``mtoe_tx_tmpl`` publishes one more bit per session beside ``tr_syn_ts`` and
``tr_syn_ws``, ``tr_syn_sack``, which is set while the SYN slot holds
SACK-permitted. With timestamps the option takes the two bytes that hold
NOP, NOP today, so the header length does not change. Without timestamps it
adds the word NOP, NOP, SACK-permitted after MSS and window scale. The frame
engine needs the bit for that header length and for a RST sent from the SYN
slot, which must not carry SACK-permitted (RFC 2018 section 2). Such a RST
keeps the timestamp option only when the slot has been rebuilt with
timestamps agreed, and the frame engine then overlays the two SACK-permitted
bytes with NOP, NOP. Its fixed checksum words already count two NOPs there,
so the checksum does not change. Without timestamps the RST drops the SACK
word with MSS and window scale, and ``dropped_bytes`` grows by four.

The engine keeps no out-of-order data, so it never has blocks to report,
and its own ACKs never carry a SACK option.

Option parse
~~~~~~~~~~~~

``mtoe_rx_parse_opt`` recognises kind 5 in the one-pass walk. A SACK option
with a length byte of 10, 18, 26 or 34 that ends inside the header has one
to four blocks. Each 8-byte block is taken out of the two-beat window in
the beat that completes it, the way the timestamp value is taken today, so
at most one block completes per beat. In the next cycle one shared pair of
32-bit subtractors turns it into offsets from SEG.ACK, which arrives in an
earlier beat than any block. We keep the low 15 bits of each offset and a
``near`` bit, set when both offsets are below 2^15, the left offset is not
zero and the left edge is before the right edge (a serial compare of the
raw edges, made beside the subtract). A block that starts at SEG.ACK is
never taken, because a peer that held its first byte would have
acknowledged it. In the same cycle in which block 1 is converted, block 0 is
compared with it for the D-SACK test, on the raw 32-bit edges. The last
block completes in the frame's last beat at the latest, so its conversion
and the D-SACK test end by the cycle in which ``ph_end_valid`` is due, and
the end event keeps its timing.

Fifteen bits are enough because nothing outside SND.UNA to SND.NXT is
ever taken, and SND.NXT - SND.UNA is at most 64 pages of 256 bytes plus
the FIN, 16,385. ``MTOE_SACK_OFF_W`` (15) is derived from
``MTOE_SESSION_PAGE_CAP`` and must grow with it.

A SACK option whose length byte is below 2 or runs past the header fails
the walker exactly as any other option does today. The frame is dropped,
with reason SACK_OPTION in place of TCP_OPTION. A SACK option that fits in
the header with any other length is skipped, like any known option with
the wrong length. A skipped option changes nothing, so when a frame holds
several SACK options the last one with a valid length gives the blocks,
and ``sev_sack_count`` is 0 only when no SACK option had a valid length.
The parser raises ``st_sack_bad_length`` once at the end of a frame that
it passes and in which at least one SACK option was skipped. A frame that
the parser drops counts nothing there, and a frame dropped later (for
example NO_SESSION or PAWS) still counts.

The segment event gains 129 bits of block fields (``sev_sack_*``, listed
with the unit boundaries), which travel through the event FIFO of
``mtoe_rx_deliver`` with the rest of the event.

Scoreboard
~~~~~~~~~~

The session word has 384 bits in its 512-bit SRAM word, so the SACK state
fits in the spare 128 and needs no new macro:

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``req_sack``
     - 1
     - The host asked for SACK at OPEN.
   * - ``sack_ok``
     - 1
     - SACK is in use on this connection.
   * - ``sack_rec``
     - 1
     - The session is in a SACK recovery, so the recovery pass may run.
   * - ``sack_left[4]``, ``sack_right[4]``
     - 4 x 30
     - Up to four SACKed ranges [left, right) as offsets from SND.UNA,
       sorted, disjoint and not touching. A range with left equal to right
       is empty.

The word grows to 507 bits. Because the ranges are in the word, they are
read, forwarded and written exactly as the rest of it, with the one bypass
from the write stage to the forward stage. A segment, host command or
timer expiry that follows a segment of the same session closely enough to
meet it in the pipeline takes the merged ranges through that bypass.

The ranges are offsets, so when an ACK advances SND.UNA by
delta = SEG.ACK - SND.UNA every stored edge moves down by delta. A range
that falls to zero or below is dropped, and a range that straddles the new
SND.UNA is cut at offset 0. The update runs through the pipeline like
this:

* Select stage. The new blocks are compared with each other, from the
  event alone (24 compares of 15 bits). Stored ranges need no compare
  among themselves, because they are sorted and disjoint.
* Forward stage. After the bypass mux, no edge is rebased before it is
  compared. With U and A the low 15 bits of SND.UNA and SEG.ACK, a stored
  edge s, once rebased, lies below a block edge b when
  s + U - A - b - 2^15 x [A < U] is negative. The sum is
  s - delta - b and fits in 17 bits, so this is one 4:2
  compressor level and one 17-bit carry chain, with [A < U] from a
  parallel 15-bit compare entering near the top of the chain. The clip
  and drop tests are the signs of s + U - A - 2^15 x [A < U] in the same
  way, and the rebased edges are the low 15 bits of s + U - A. A block is taken when SACK is in use, it is not
  the D-SACK block, its ``near`` bit is set, SEG.ACK is not below SND.UNA
  and its right offset is at most SND.NXT - SEG.ACK, tested as a sign in
  the same form. From the 64 compares of taken blocks with rebased ranges,
  each candidate edge's start and end flags (below) are formed here and
  registered, together with the pairwise order of the left edges and of
  the right edges and the renege bit.
* Decide stage. The flags give each start and end its rank, and a select
  builds the sorted union. In parallel the range count feeds the loss
  rule, and the union's byte count, a carry-save sum of the flagged edges
  with -(2 x MSS + 1), goes through one carry chain to a registered sign.
  The union goes into the new word when the ACK is acceptable and not
  below SND.UNA, and the old ranges stay otherwise, because the rebase is
  then meaningless.
* Write stage. The word is written, and the ranges go into the published
  regfile in the same cycle. A recovery started by the byte count is
  merged here from the registered sign (below), so the request leaves in
  the same write-back cycle as every other request.

The union works on eight candidates, the four rebased ranges and the
taken blocks. A candidate takes part only when its left edge is below its
right edge, so an empty stored range or a clipped range that falls to
zero is left out. A left edge of a candidate that takes part starts a
union range unless another candidate that takes part covers or touches it
(l_j < l_k <= r_j, or an equal left edge of a lower-numbered candidate). A
right edge ends a union range unless another candidate that takes part
runs past it (l_j <= r_k < r_j, or an equal right edge of a
lower-numbered candidate). The starts are ranked by their left edges and
the ends by their right edges, and the m-th start pairs with the m-th
end. For example, ranges {100-300, 500-600} and a block 250-520 give the
single range 100-600. The edge 500 is covered by 250-520 and 250 by
100-300, and 300 is passed by 250-520 and 520 by 500-600, so only 100
starts and only 600 ends. A word of a new connection holds four empty
ranges, and its first blocks 200-400 and 600-800 give just those two
ranges.

When the union has more than four ranges, we keep the three lowest and
the highest. The highest carries the highest SACKed byte, which bounds the
recovery pass, and the lowest are the ones the pass reaches first. A
dropped range only makes us forget that the peer holds those bytes. The
pass may then send them again, which costs a frame and never loses data.
This needs five or more holes in one window, which an order-entry session
rarely sees.

The loss rule is RFC 6675's IsLost on the first unacknowledged byte,
with DupThresh 3 and SMSS taken as the peer's MSS. It holds when the union
has three or more ranges, or more than 2 x MSS bytes, both counted before
the four-range limit drops anything. The byte count is the sum of the end
edges minus the sum of the start edges, taken as a 17-operand carry-save
sum with -(2 x MSS + 1), whose sign is the answer. The engine does not see
segment boundaries, so three ranges stand in for RFC 6675's three SACKed
segments. They always mean at least three segments, so the rule never
fires where the RFC's would not.

Reneging is seen in the forward stage. A stored range that takes part and
whose left edge is at or below delta and whose right edge is above it
(the new SND.UNA lies at its start or inside it) means that the peer has
dropped bytes it had SACKed, because a peer that held them would have
acknowledged past them. The OR of the four tests, taken only when SEG.ACK
is beyond SND.UNA, is the renege bit, so an ACK that does not advance
SND.UNA never reneges.

Recovery in the session engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decide stage adds these rules to today's, for a session with SACK in
use. An acceptable ACK that advances SND.UNA with the renege bit set
empties the ranges (RFC 2018 section 8), this ACK's blocks included. For
the recovery, the first of these rules that applies decides the outcome
of the segment:

#. An ACK at or beyond the recovery point ends recovery and clears
   ``sack_rec``. The same decide never starts the next recovery, and the
   loss rule is judged again on the next acceptable ACK.
#. In a SACK recovery, an ACK that advances SND.UNA with the renege bit
   set sends FAST for the new head with ``rtx_pass`` set, and the
   recovery point and ``sack_rec`` are kept. Outside a recovery reneging
   sends nothing.
#. In a SACK recovery, an acceptable ACK below the recovery point that
   advances SND.UNA or takes a block sends a SACK request
   (``MTOE_RTX_SACK``), which asks the arbiter to continue the pass. A
   partial ACK no longer sends FAST, because the pass decides whether the
   new head still needs to go out.
#. When the session is not recovering, the third duplicate ACK or the
   loss rule, judged after the update, starts recovery. As today the
   recovery point becomes SND.NXT, and the request is FAST for the head,
   now with ``rtx_pass`` set. ``sack_rec`` is set. When the loss rule
   starts recovery on the second duplicate ACK, the FAST request takes the
   place of the PREFETCH.

Two more rules stand apart. An RTO expiry that retransmits empties the
ranges (RFC 2018 section 8) and clears ``sack_rec``. The rest is today's
RTO rule, so the session is in today's recovery until the recovery point
is reached, and a partial ACK sends FAST for the new head. Later SACK
blocks are merged again, but no pass runs until the next recovery starts.
A duplicate ACK whose SACK option holds a D-SACK block and no taken block
is not counted as a duplicate, so a D-SACK never pushes towards recovery.

The third duplicate ACK and the range count are judged in the decide
stage. The byte count's sign is registered there, and the write stage
applies the last rule for it alone, from registered conditions. When the
sign holds and nothing earlier in the list applied, it sets ``sack_rec``
and the recovery point in the word being written and turns the request
into FAST with ``rtx_pass``. That costs two gate levels in the write
stage and no cycle.

``sack_rec`` is published per session on ``tcp_sack_rec`` (32 flops in
``mtoe_rx_tcp_tables``), in the cycle of the write-back, which is also the
cycle of the request that sets or depends on it. The ranges are published
in a 1R1W regfile of 32 x 120 bits beside the TS.Recent regfile, written in
the write stage and read by the buffer on ``sack_rd_*``. A read in the
cycle of a write returns the old word, which matches the ``tcp_snd_una``
sampled in that cycle, so the buffer always holds ranges and their base
from one moment.

Recovery cursor and HOLE read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer keeps one recovery cursor per session. It names the position
that the current pass has reached, as the last page it has stepped, the
end SEQ of the segment that holds that page and the number of that
segment's pages still to be stepped (44 bits, in one
``fakeregfile_32x46``), with a valid bit per session in flops. Usually no
page is left, and the position lies just after a segment that the pass
has taken for a frame or skipped. We keep the segment behind the position
rather than the one ahead, because a pass often stops at the tail, where
no next segment exists yet.

A retransmission read now has two kinds. A HEAD read is today's lookup of
the first segment ending beyond SND.UNA, used by FAST, RTO and PREFETCH. A
HOLE read continues a pass. Both are picked in the sequencer's
retransmission-lookup slot, only after every reclaim that SND.UNA allows,
so the head regfile is current when they start. A HOLE read is picked
after the refill in the sequencer's idle order (a HEAD read keeps its
place before it), so it only starts when the reservation is full or the
pool is empty, and no commit is waiting.

A found segment waits in a descriptor slot of the buffer, which holds its
pages and its pin until its frame ends or it is released. The head slot
is today's single descriptor and serves HEAD reads. Two pass slots serve
HOLE reads, so that the next hole can be found while the previous one is
sent. Each pass slot also keeps the position just before its hole, with
the cursor's valid bit as the read found it, and the buffer keeps which
of the two pass slots was filled last. The request names the slot, and
every later signal about the descriptor (the grant, ``rr_done``, a
release) carries the slot number.

``mtoe_rtx_buf_data`` streams one segment at a time. Today it opens the
stream when the head is found and prefetches two words, but with three
slots a held descriptor can no longer own the stream. The stream of a
slot is therefore opened at its grant. The arbiter sends
``rr_open_valid`` and ``rr_open_slot`` in the grant cycle, and the buffer
registers them and opens the stream with the slot's pages and length in
the next cycle. A grant comes at the earliest in the cycle of the previous
frame's ``rr_done`` (e + 1 in the cycle table below), so the open always
follows the done that closes the old stream. The first beat is offered 4
cycles after the grant, and the frame engine issues the first payload
beat 6 cycles after the grant at the earliest (beat 6 of a 54-byte
header). The two cycles in hand also cover a payload write that takes the
single data port first. A PREFETCH still saves the list walk, so the
FAST figures below are unchanged.

A session closed while one of its slots is pinned leaves its list
detached, as today. Each slot then pinned by the session is marked, and
the detached list is freed when every marked pin has dropped. Pins of
other sessions, and new pins of a connection opened again on the same
session, do not hold it. Only one
detached list is kept, so the close of a second session whose list is
pinned is not picked while a detached list waits. The pins of a closed
session drop without help from the list, because the arbiter releases
its held descriptors and a granted frame ends, so the wait lasts at most
one frame. Reads no longer wait while a detached list waits, because a
new pin goes into a slot of its own and cannot overwrite the detached
session's pins. A read that needs a slot held by such a pin waits for the
slot, as for any other.

The buffer takes a request while no read is waiting or running and the
named slot is free. Today every request sets its session's reclaim bit.
Now it does so only when the session's clean bit is clear. The clean bit
is set by a reclaim pass of the session that frees nothing, unless a
reclaim pulse of the session arrived during that pass, and it is cleared
by every reclaim pulse of the session, by OPEN and by the list return. A
read of a session whose SND.UNA has not moved since its last reclaim pass
therefore goes straight to the pick.

A HOLE read is never picked in a cycle in which a reclaim pulse of its
session arrives. The pulse comes in the same cycle as the new SND.UNA and
ranges, while the reclaim bit it sets is seen only a cycle later, so this
rule keeps the head regfile, SND.UNA and the ranges of one moment
together.

A HOLE read never waits in the buffer for a reclaim pass. When its
session's reclaim bit is set (its own request may have set it), the buffer
answers at once with nothing found and ``rr_desc_more`` set and changes
nothing, and the arbiter asks again after any waiting FAST, RTO or
PREFETCH. A HEAD read waits for the reclaim as today, except when the
reclaim is held by a pin of its own session. It could then not be picked
before that segment's frame ends, so it is answered in the same way. The
arbiter starts no read of a session while a frame of that session is
sent and its SND.UNA has moved since that frame was read, so a HEAD read
only meets this when the ACK lands in the few cycles between the read's
start and its pick.

A HOLE read runs like this:

#. Idle pick (h0). The head, cursor and published ranges are read for the
   session, and ``tcp_snd_una`` and the tail pointer are sampled.
#. Start (h1). If the list is empty, nothing is found. If the cursor is not
   valid, or its SEQ is at or before the head SEQ (serial compare), the
   candidate is the head, which is addressed at once and is always taken
   as a hole. If the cursor's page is the tail, nothing is found.
   Otherwise the cursor page's link is read, which gives in h2 the next
   page of the cursor's segment when pages are left, or else the first
   page of the next segment.
#. Step. Every cycle one page is addressed in both the link and record
   macros, and its link, back one cycle later, is the next address. The
   step addresses at most ``MTOE_SACK_STEP_PAGES`` (4) pages before a
   decision. A first page's record gives the segment's length and page
   count. It is registered, and the segment is judged in the next cycle,
   so the step runs one or two pages ahead of the decision and drops
   those reads when it stops. The pages left in the cursor's segment are
   stepped without a judgement, because the read before judged that
   segment.
#. Judge. With s = SEQ - SND.UNA and e = s + length (15 bits), the segment
   is SACKed when one range holds all of [s, e), and it is below the limit
   when s is below the right edge of the highest range. A segment that is
   SACKed and below the limit is skipped. One that is not SACKed and below
   the limit is the hole. One at or above the limit ends the read with
   nothing found, and so does a skipped segment that is the tail.
#. Answer. A hole is pinned in the named pass slot, its remaining pages
   are stepped one a cycle (at most three), and ``rr_desc_*`` answers
   found. The cursor is written just after the hole, and the slot keeps
   the position just before it (the cursor as read, valid bit included,
   when the hole is the first candidate). A read that ends with nothing
   found writes the cursor after the last segment it skipped.
#. Bound. A read that has addressed four pages without a decision
   finishes judging the segments it has reached and then answers not
   found with ``rr_desc_more`` set. It writes the cursor at the last page it
   addressed, with the end SEQ of that page's segment and the pages of it
   still to step, so the next read resumes inside the segment. Every
   bounded read therefore moves the cursor by exactly four pages, whatever
   the segment sizes, and no page is addressed twice because of the
   bound.

The worst HOLE read is the cursor case that finds a four-page hole on the
fourth page it addresses. It is picked in h0, reads the cursor's link in
h1, addresses pages in h2 to h5, judges the last in h7 and steps the
hole's other three pages in h8 to h10, so the sequencer is idle again in
h12. That is twelve cycles, one more than a four-page reclaim. Because a
HOLE read is never picked in the capture cycle of a commit, while a
reclaim can be, a commit still waits in the slot at most 15 cycles after
its ``cmt_valid``, and ``s_start_ready`` is held low for no longer than in
the first release. After the commit is linked, the refill runs ahead of any
HOLE read, so a pass delays an order start by at most one read of twelve
cycles, only when the commit arrives while that read runs, and never by
more than the first release's worst case.

The cursor moves forward when a segment is taken for a frame of the pass,
that is at the answer of a HOLE read and at the grant of a FAST frame
whose session's pass flag is set, which sets it just after the head
(``rr_pass_start``). It moves back, which we call a rewind, when that
frame does not go out whole.

A pass frame that ends cut or withdrawn, or a pass descriptor released
without a frame, writes the position kept in its slot back to the cursor,
valid bit included. It also frees the session's pass slot filled after
it, if there is one, whose hole lies further on, and that slot writes
nothing. A frame end or release that names a slot already free writes
nothing. For example, pass slot 1 holds S4 (kept position after S3) and
slot 2 holds S6 (kept position after S5) when an ACK makes both stale. If
slot 1 is released first, the cursor goes back to after S3 and slot 2 is
freed with it, so the release of slot 2 that follows finds it free. If
slot 2 is released first, the cursor goes to after S5 and then to after
S3. Either way the last write is the position of the slot filled first.
No compare with the current cursor is needed, so the regfile's one read
port stays with the pick.

A frame from the head slot that is cut or withdrawn is handled like a
cut pass frame of its session. The cursor's valid bit is cleared, so the
pass starts again at the head, and every pass slot of the session is
freed without a write. In a SACK recovery the only frames from the head
slot are FAST frames that start the pass, and the restored FAST sets the
cursor again at its grant. Outside a recovery the cursor is not used and
no pass slot is held, so the rule changes nothing there.

A read of the session that is in progress when its cursor is rewound is
void, from the cycle its request is taken to the cycle before its answer.
It writes no cursor, pins nothing and answers not found with
``rr_desc_more`` set, so the arbiter keeps the pass flag and asks again
from the rewound position. A rewind in the answer cycle itself finds the
answered slot already filled, so it frees that slot as the one filled
last, and in that cycle the rewind wins over the answer's cursor write.

A read that meets a FAST with ``rtx_pass`` of its session or a low
``tcp_sack_rec`` between its request and its answer is void too, but
only the arbiter sees those events. The arbiter releases a slot that such
a read answers found, in the cycle after the answer. The cursor that such
a read writes does no harm. Outside a recovery the cursor is not used,
and a new pass begins at the grant of its FAST frame, which writes the
cursor after the head and comes after the answer, because the reader
makes one read at a time. So a read of an earlier recovery never moves
the cursor of the next one.

The cursor regfile has one write port and four writers: the answer of a
HOLE read, the pass start at a FAST grant, the rewind of a cut or
withdrawn frame and the rewind of a release. They come from three units
on their own timing, so several can write in one cycle. The port takes
them in a fixed order (frame end, release, pass start, answer), and a
writer that loses keeps its write in a register of its own. A new write
replaces a waiting write of the same session. Of two writes of one
session in one cycle, a pass start wins over a rewind, because it begins
a new pass, a rewind wins over an answer, and of two rewinds the one of
the slot filled first wins. Rewinding releases come at most two in a row
(one per pass slot), and frame ends, pass starts and answers that write
come at least eight cycles apart, so every waiting write lands within
five cycles, before its writer can write again. A HOLE pick of a
session with a waiting write takes the cursor from that register.

The cursor is never followed once its segment may have gone. A reclaim
frees only fully acknowledged segments from the head, so the segment just
behind the cursor is still on the list exactly when the cursor SEQ is
beyond the head SEQ, and otherwise the read starts at the head. For
example, the cursor is after S5 (SEQ 2000, last page 17) when an ACK of
2000 frees S1 to S5 and page 17 goes to another session's order. The
next HOLE read finds the head SEQ 2000 at the cursor SEQ and starts at the
head S6, so page 17 is never read. The valid bit is cleared by the list
return of a close and by OPEN, and an RTO leaves the cursor alone, because
no pass runs before the next recovery's head frame sets it again.

The step is not a search of the list. It moves only forward from the
cursor, never restarts at the head, keeps its place between reads and
addresses at most four pages per read before a decision. Over one
recovery it reads each page at most twice, apart from the hole of a frame
that was cut, which is read again. The pin of a hole blocks the reclaim
of its whole session, as the pin of the head does today, so the list
behind the cursor cannot change under a read or a stream.

Arbitration
~~~~~~~~~~~

``mtoe_tx_arb`` keeps one pass flag per session. FAST with ``rtx_pass`` sets
it with the FAST flag, and a SACK request sets it alone. A cut or
withdrawn pass frame sets it again, as a cut restores the FAST and RTO
flags today, and so does a cut or withdrawn FAST frame that started the
pass, so that the restored FAST starts the pass again at its grant. The flag stays set after a grant and after a read answered
with ``rr_desc_more``, so the pass keeps going. It is cleared when the
session is CLOSED, while ``tcp_sack_rec`` of the session is low, and by a
HOLE read of the session that answers nothing found without
``rr_desc_more``, unless a SACK request, a FAST with ``rtx_pass``, the
restore of a cut or withdrawn frame or a release of a pass descriptor of
the session came in any cycle from the cycle the read was requested to
its answer cycle, both included. A set in the answer cycle wins over the
clear, so a SACK that raised the highest SACKed byte after the read took
its snapshot is never lost, and neither is a rewind in the answer cycle.

The reader makes one read at a time and is free again as soon as the
answer arrives, because a found descriptor waits in its slot and not in
the reader. It picks FAST, RTO and PREFETCH requests in today's order and
pass flags after them. Pass flags are taken round robin, from the session
after the one whose HOLE read was requested last, and a session's pass
flag waits while its FAST flag is set. For example, when sessions 2 and
20 are both in a pass, their reads and so their frames alternate, and
session 20 does not wait for every hole of session 2. A HEAD read needs
the head slot, and a HOLE read needs a free pass slot. The arbiter keeps
a descriptor register for each of the three slots. A HOLE read holds the
reader for at most its request, the list operations already waiting in
the buffer and twelve cycles of its own, so a PREFETCH waits for at most
one pass read, and a held PREFETCH never stands in the way of a pass,
which uses the pass slots.

The head slot keeps today's release rules. A held head descriptor is
released when SND.UNA has moved, the session is CLOSED or another
session's FAST needs the slot, and an unused PREFETCH also for another
session's RTO or a newer PREFETCH, and is then read again. A held pass
descriptor is released when SND.UNA of its session has moved, the
session is CLOSED or ``tcp_sack_rec`` of the session is low. When the
arbiter releases a pass descriptor, the buffer frees the session's pass
slot filled after it as well, and when a frame of the session ends cut or
withdrawn, the buffer frees the pass slots filled after it (every pass
slot of the session for a head-slot frame). The arbiter drops its copies
of those descriptors in the same cycle without a release of its own.

Releases go to the buffer on a port of their own (``rr_release_valid``,
``rr_release_slot``), one per cycle, the head slot first. ``rr_done``
carries frame ends only, so a frame end and a release in the same cycle
are both taken. A release names a held slot and a frame end a granted
one, so the two never name the same slot.

SND.UNA is seen to move through the session engine's reclaim pulse,
which comes in the cycle in which the moved SND.UNA is published. Each
slot has a stale bit, cleared when a read into the slot starts and set by
a reclaim pulse of its session in any later cycle, and its descriptor is
stale while the bit is set or in the cycle of such a pulse. That is the
cycle in which today's compare with the SND.UNA sampled at the read's
start first sees the move, so the head slot behaves as today, and the one
SND.UNA mux of today serves only the start of a read. A move into CLOSED
raises no pulse, and the CLOSED rule covers it.

While a pass frame or a FAST frame with ``rtx_pass`` is sent, the next
HOLE read of the session runs from the cursor, which is already past that
frame's segment, so the next hole is usually held before the frame ends.
Pass frames are of the fast class, with kind RTX_SACK, and when two pass
descriptors are held the one found first is offered first. No pass
descriptor of a session is offered while its FAST flag is set, so a
restored FAST goes out before its pass goes on. Pass frames cut RTO and
control frames in flight and, like FAST frames, are cut by an order start
on every attempt and are not counted in the wait of the fairness hold. At every retransmission grant the
arbiter sends ``rr_open_valid`` with the slot, and ``rr_pass_start`` with
it for a FAST whose session's pass flag is set.

A held pass descriptor holds the order start after an order's tlast for
one frame. Today's hold lasts while ``arb_hold`` is high, and a pass would
keep it high from frame to frame, because the next hole is held before
the current frame ends. The pass hold is therefore a bit of its own. It is
set at an order's tlast while a pass descriptor is held, cleared at the
grant of the next pass frame whatever else is held, or as soon as no pass
descriptor is held, and set again only at the next order's tlast. The
frame granted under it is neither cut nor withdrawn. A waiting FAST holds
the start as today. After an order's tlast, the next order start
therefore waits for the waiting FAST frames, as in the first release, and
for at most one pass frame. A set pass flag counts as a waiting request
for the starvation hold. A HOLE read that is still stepping does not hold
the order start, so at most one order goes out between a hole being found
and its frame.

Memories and cost
~~~~~~~~~~~~~~~~~

.. list-table:: Memories added
   :header-rows: 1
   :widths: 30 26 28 16

   * - Memory
     - Size
     - Macro
     - Ports
   * - Published SACK ranges
     - 32 x 120 bits
     - 3 x ``fakeregfile_32x46`` side by side
     - 1R1W
   * - Recovery cursors
     - 32 x 44 bits
     - ``fakeregfile_32x46``
     - 1R1W

Each has one read and one write a cycle at most, the ranges because only
the write stage writes them, and the cursors through their write
registers. That is why they are regfiles and not the 3,840 and 1,408
flops they would be otherwise. The estimates below,
at 32 sessions and 1,024 pages, are counts of the added compares, adders
and registers. They are to be replaced by ``make synth`` figures.

.. list-table:: Estimated cost
   :header-rows: 1
   :widths: 24 14 12 10 40

   * - Unit
     - Cells
     - Flops
     - Macros
     - Main items
   * - ``mtoe_rx_parse``
     - +2,500
     - +200
     - 0
     - Block window select, two 32-bit subtractors, D-SACK compares
   * - ``mtoe_rx_deliver``
     - +600
     - +520
     - 0
     - Four FIFO entries of 129 bits
   * - ``mtoe_rx_tcp``
     - +7,200
     - +800
     - +3
     - 92 compares (64 of them 17-bit sign chains), rebase sums, ranks, select,
       carry-save sum, renege test, wider event and word registers,
       published bits
   * - ``mtoe_rtx_buf``
     - +4,000
     - +620
     - +1
     - Range snapshot, segment judge, step control, bound and resume, two
       pass slots of four pages, position and pin, cursor valid and clean
       bits, three cursor write registers and their forwarding, per-session
       detach, slot select for the stream in ``mtoe_rtx_buf_data``
   * - ``mtoe_tx_arb``
     - +1,600
     - +240
     - 0
     - Pass flags and their round-robin pick, two pass descriptors, stale
       bits, the reader order, the release port and rules, the pass hold
   * - Others
     - +900
     - +100
     - 0
     - ``tr_syn_sack``, RST overlay, slot numbers, counter deltas and
       decode
   * - Total
     - about +16,800 (6 %)
     - about +2,500 (8 %)
     - +4
     -

The SACK fields of the session word take 123 of its 128 spare bits, so 5
remain. Parity on the session-state SRAM, in the specification's later
work, needs 8 bits at one bit per 64 bits of the 507-bit word, or 16 at
one per 32 bits. That item will therefore need a third 256-bit macro per
session word, or three ranges in place of four, which frees 30 bits. A
peer with timestamps sends at most three blocks per option, so three
ranges would lose little.

Pipeline timing
~~~~~~~~~~~~~~~

Every added stage stays within about two 32-bit add levels (1.1 ns each at
the ASAP7 slow corner) of the 3.0 ns cycle. The session engine's own paths
already leave little margin, so its added logic is kept to a single carry
chain per stage. The figures are estimates of the longest added path,
from register to register.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Stage
     - Added logic
     - Estimate
   * - Parser, block conversion
     - 8:1 byte select from the window, 32-bit subtract, and beside it the
       raw serial compares for ``near`` and the D-SACK test
     - 1.6 ns
   * - Engine, select
     - 15-bit compares of the new blocks
     - 0.9 ns, beside the event mux
   * - Engine, forward
     - bypass mux, 4:2 compressor, 17-bit carry chain to a sign, 7-input
       AND to the start and end flags
     - 1.8 ns
   * - Engine, decide
     - operand gating, 17-operand carry-save tree (six 3:2 levels), 19-bit
       carry chain to the registered sign. The union path (3-bit rank,
       8:1 select, word mux) and the range count are shorter.
     - 1.8 ns, union 1.3 ns
   * - Engine, write
     - registered sign and conditions into ``sack_rec``, the recovery
       point and the request (two gate levels)
     - 0.3 ns added
   * - Buffer, start
     - 4:1 forward mux of the regfile output and the three cursor write
       registers, serial compare of cursor and head SEQ, then the link
       address mux
     - 1.7 ns
   * - Buffer, step
     - link macro output (0.22 ns) through a 2:1 mux to its address
       (0.05 ns setup)
     - 0.5 ns
   * - Buffer, judge
     - from the registered record, 15-bit add, then 15-bit compares with
       four ranges
     - 1.6 ns

Loss-recovery budget
~~~~~~~~~~~~~~~~~~~~

The first hole is always the head, so the loss-recovery target of the
specification is met as today. The second duplicate ACK sends PREFETCH,
the third sends FAST from the same decide stage, which adds no cycle for
the scoreboard, and the head's retransmission starts one cycle after the
decision. The 2-cycle figure from the session engine's decision and the
16-cycle port figure of the top-level test hold unchanged for a session
whose PREFETCH descriptor is held when its third duplicate ACK is decided.
A SACK option lengthens a duplicate ACK by up to five beats, but the
figure is counted from its last beat.

When another session's pass is running, a PREFETCH waits for at most one
read and then takes about eight cycles of its own, so with no other list
operation waiting its descriptor is held at most about 25 cycles after the
second duplicate ACK's decision. At the line rate two ACKs with a SACK
option are at least 24 cycles apart, so the figure nearly always holds
for a second session too. The top-level
test holds it to the bound when the third duplicate ACK is accepted at
least 30 cycles after the second, with no other retransmission frame on
the link, and prints it otherwise.

A recovery started by the loss rule before the third duplicate ACK has
no PREFETCH behind it, so its head starts about twelve cycles after the
decision, and later when the same ACK frees segments, like a partial-ACK
retransmission today. The specification's figure is for the third
duplicate ACK, so the test prints this case and does not hold it to the
bound.

Each later hole is read while the frame before it is sent. On an idle
link with MAC ready in every cycle, with no segment freed during the
frame, no other list operation waiting and p the pages stepped over
SACKed segments:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Event
   * - g0
     - The previous frame of the pass (or the FAST head) is granted. The
       cursor is past its segment.
   * - g1
     - HOLE read requested.
   * - g2
     - Request taken. The clean bit is set, so no reclaim pass runs.
   * - g3
     - HOLE read picked, regfiles read.
   * - g4, g5
     - Cursor page's link read, first candidate addressed.
   * - g6, g7
     - Candidate record in and registered, judged.
   * - g8
     - Hole pinned, cursor written, descriptor answered.
   * - g9
     - Descriptor held in the arbiter.
   * - g9 + 3p
     - Descriptor held at the latest when p pages of SACKed segments are
       skipped first. A read steps one page a cycle, and each read that
       reaches its four-page bound costs twelve cycles, whatever the
       segment sizes.
   * - e + 1
     - Granted in the cycle after the previous frame's last beat (e).
   * - e + 2
     - Payload stream opened for the slot.
   * - e + 3
     - Beat 0 on the MAC interface.

The previous frame has n beats, so its last beat e is g1 + n, and the gap
from that last beat to the next frame's beat 0 is 3 cycles when n is at
least 7 + 3p, and about 10 + 3p - n cycles otherwise. The table is for a
one-page hole, and a hole of q pages is held q - 1 cycles later, because
its other pages are stepped before the answer. A 200-byte retransmission
with timestamps is 34 beats, so the gap is 3 cycles for up to nine
skipped pages before a one-page hole. When SND.UNA moves during the
frame, the pin holds the session's reclaim until the frame ends, a held
descriptor is released as stale, and the next hole follows the reclaim, as a
partial-ACK retransmission does today. The top-level test prints the gap
from the last beat of one frame of the pass to the first beat of the
next, and holds it to 4 cycles, or 11 + 3p + q - n when that is larger.

Checkers
~~~~~~~~

The bound checkers gain these assertions:

* The ranges of every written word are sorted, disjoint, not touching and
  within SND.NXT - SND.UNA, and the published ranges equal the word's.
* No taken block lies outside SND.UNA to SND.NXT.
* A HOLE read never answers with a segment that ends at or before the
  SND.UNA sampled at its pick, nor, the head excepted, with one that
  starts at or beyond the highest SACKed byte.
* A HOLE read is never picked in the cycle of a reclaim pulse of its
  session or while its reclaim bit is set, addresses at most four pages
  before its decision and keeps the sequencer at most twelve cycles.
* No HOLE read waits in the buffer for a reclaim, and no read waits for
  a reclaim held by a pin of its own session.
* The cursor page is read only while the cursor SEQ is beyond the head SEQ.
* A pinned segment that is not the head stays on its list until
  ``rr_done`` or a release of its slot.
* A pass flag is never cleared in a cycle in which a SACK request, a
  FAST with ``rtx_pass``, a cut restore or a pass release of its session
  comes.
* A void HOLE read answers not found with ``rr_desc_more`` set, pins
  nothing and writes no cursor.
* A release or frame end that names a free slot writes no cursor, the
  cursor regfile takes one write a cycle, and no write waits in a write
  register for more than five cycles.
* ``rr_release_slot`` never names a granted slot, and ``rr_done_slot``
  never names a held one.
* The payload stream opens only in the cycle after a retransmission
  grant, with the pages of the granted slot.
* No pass descriptor of a session is offered while its FAST flag is set,
  and the pass hold covers at most one pass frame per order's tlast.
* A detached list is freed only when no marked pin is left.

The buffer proof's pin and ownership properties are extended to a HOLE
read and to the three slots.

Model
~~~~~

``model/mtoe_sack.m`` is a Murphi model of the scoreboard, the recovery
cursor, the HOLE read, the pass slots, the pass flag and the frames of a
pass. It is written beside the other models in ``model/`` and runs in
``make model``. It has one sender with five one-unit segments, a 4-bit
sequence space that wraps, a window and buffer of four segments, two
ranges, and a peer that keeps out-of-order data, sends SACK and D-SACK
blocks and may renege, over a channel that loses, reorders and
duplicates.

The model follows the rules of this page as reworked after the second
review. A HOLE read is a pick, which judges the segments with the ranges
and SND.UNA of that moment, and a later answer. It steps over at most one
page, which stands for ``MTOE_SACK_STEP_PAGES``, and then answers with
``rr_desc_more`` and its place saved in the cursor (SK-1). It is never
picked while a reclaim is owed or its FAST flag is set, and it needs a
free pass slot (SK-4). A found hole waits in one of two pass slots with
the position just before it and a stale bit, which is cleared when the
read starts and set by every move of SND.UNA (SK-26). Held holes go out
in the order they were found, and a held hole is released when it is
stale, when the SACK recovery ends, when the session closes or when the
arbiter saw its read become void (SK-8, SK-19).

A FAST with ``rtx_pass`` sets the FAST and pass flags. Its HEAD read and
its grant are one step, which waits for the reader, the reclaim and any
release that is owed, and sets the cursor just after the head. One frame
is on the link at a time. It ends whole, or it is cut, and its payload
stream opens at its grant (SK-20). A release or a cut pass frame writes
the position kept in its slot back to the cursor, valid bit included,
frees the session's slot filled after it and makes a read in progress
void (SK-17, SK-19). A cut head frame clears the cursor, makes a read in
progress void, frees every pass slot, restores the FAST flag and sets the
pass flag (SK-16). Releases and frame ends are steps of their own, so
both are always taken (SK-21). A block is taken only when
SEG.ACK < left, reneging needs an ACK beyond SND.UNA, and a duplicate ACK
with a block at SEG.ACK may arrive in a SACK recovery (SK-24). The
session may close in a SACK recovery. The list return then waits for a
read in progress, and the list is detached while a pin is left and freed
when the last pin drops (SK-25). An RTO empties the ranges and ends the
SACK recovery, and the first recovery rule that applies decides an ACK
(SK-10).

Besides ownership (every page on exactly one of the session list, the
detached list and the free pool, and a pinned page never free), data,
order and deadlock, the model checks these:

* No segment is sent whole twice in one pass, and no pass frame is
  granted before the head of its pass has gone out whole or for a segment
  that is already acknowledged.
* No read answers a segment below the SND.UNA of its pick, the pass never
  reads a page that has left the list, and no order is sent into a
  sequence number that the ranges already mark SACKed.
* The head is asked for again in a SACK recovery only after SND.UNA has
  moved.
* An idle pass in a SACK recovery owes nothing. The cursor is past the
  head, and no segment after the cursor lies below the highest SACKed
  unit without being SACKed.
* A SACK recovery waits for the RTO only after a message was lost in it,
  the peer dropped a segment that the engine did not hold as SACKed, or a
  range was dropped at the limit.
* A closed session leaves every page on the free list.

A message that a state does not expect is an error: an ACK beyond
SND.NXT, a segment beyond the receive window, an answer into a pass slot
in use, a frame end or cut for a slot that sends nothing, a slot filled
later sent before an earlier one, and a pass slot still in use at the
start of a new pass. The model passes with 4,808,401 states in 197 s with
four checker threads, on the 8-core machine while other jobs loaded it
(load average 15 to 20), and every cover point is reached. With more
load it runs longer, and one run made beside six other checker runs took
more than 600 s. The figure is from the ``sack`` entry of
``model/run.sh``, which ``make model`` runs.

To finish within five minutes the model leaves out some of what it could
reach. A frame is cut at most once per connection and only while the
network is quiet, and the session closes only while the network is
quiet, after which the peer is dropped. Outside a SACK recovery the
cursor is kept clear, which is safe because the FAST grant that starts
the next pass sets it before any read. The liveness property of the
model that followed the first review (every order can still be delivered
and acknowledged) is left out, because rumur's proof of it ran for more
than ten minutes at this size. Deadlock is still checked.

The variant without the FAST rule of SK-8 (``sack_stale_read``) now
passes (4,802,485 states). A read that meets a FAST with ``rtx_pass``
has always also met a move of SND.UNA or a low ``tcp_sack_rec``, and the
release of its hole follows from those, so the rule stays as a second
guard. The other variants of SK-14 still fail as before.

Some rows cannot be modelled at this size. SK-18 needs orders of other
sessions and frame timing, and SK-27 needs two sessions. The model makes
every cursor write at once, so the write port and write registers of
SK-22 are left out, and the one-session order that SK-22 gives (a rewind
against an answer) is checked by both interleavings. Segments are one
page, so the resumed place inside a segment of SK-23 is left out. Of
SK-25 only the single session is modelled, so pins of other sessions and
the wait of a second close are left out. The model also leaves out the
held head slot and PREFETCH, the clean bit, four ranges and the byte
count, and cycle timing beyond the split of a read. The full list is with
the other models in ``doc/architecture.rst``.

Each rule of the second review was broken in a scratch copy of the model,
outside the repository, and run. These are deliberate test faults, not
findings. The copies were taken before the stray ACK's block was moved
one unit past SND.NXT, a change that leaves the states of the model
itself unchanged.

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - Row
     - Fault planted
     - Result
   * - SK-16
     - A cut head frame keeps the cursor, the read in progress and the
       pass slots
     - Caught: a pass descriptor outlives its pass (234,235 states)
   * - SK-16
     - A cut head frame frees the pass slots but keeps the cursor and the
       read in progress
     - Caught: a pass descriptor outlives its pass (82,446 states)
   * - SK-16
     - A pass descriptor is offered while the FAST flag is set
     - Not caught, the run passes (4,808,401 states). No pass descriptor
       that could be granted is ever held under a FAST flag, because a
       cut head frees the pass slots and every FAST with ``rtx_pass``
       comes with an ACK that makes them stale. The rule is a second
       guard.
   * - SK-28
     - A cut head frame that started the pass does not set the pass flag
     - Caught: an idle pass owes a segment (80,997 states)
   * - First release
     - A cut head frame does not restore the FAST flag
     - Caught: a pass frame goes out before the head of its pass (41,088
       states)
   * - SK-17
     - A rewind leaves the slot filled after it, which rewinds later
     - Caught: a SACK recovery with nothing lost waits for the RTO
       (2,878,031 states)
   * - SK-17
     - A rewind to a kept position that is not valid sets the valid bit
       (the cursor then points just before the hole)
     - Not decided. The run was stopped without an error after 2,860,000
       states (633 s), to leave the machine to the ``sack`` run.
   * - SK-19
     - A void read answers not found without ``rr_desc_more`` and clears
       the pass flag
     - Caught: an idle pass owes a segment (55,401 states)
   * - SK-19
     - A cut pass frame does not set the pass flag
     - Caught: an idle pass owes a segment (305,731 states)
   * - SK-19
     - Both of the two faults above
     - Caught: an idle pass owes a segment (47,383 states)
   * - SK-20
     - The payload stream opens when a hole is found, not at the grant
     - Caught: data delivered out of order (86,123 states)
   * - SK-21
     - A release made while a frame is on the link is lost in the buffer,
       so its slot stays pinned
     - Caught: deadlock (135,394 states)
   * - SK-24
     - A block that starts at SEG.ACK is taken, and reneging needs no
       advance of SND.UNA
     - Caught: the head is asked for again with SND.UNA unmoved (36,013
       states)
   * - SK-24
     - Only a block that starts at SEG.ACK is taken
     - Not decided. The run was stopped without an error after 2,840,000
       states (614 s), to leave the machine to the ``sack`` run.
   * - SK-24
     - Only reneging needs no advance of SND.UNA
     - Not run. By reasoning, a range that starts at SND.UNA can only come
       from a block at SEG.ACK, so this fault alone cannot be reached in
       the model.
   * - SK-25
     - The list of a closed session is freed at the close, pinned or not
     - Caught: a pinned page is never free (37,455 states)
   * - SK-26
     - The stale bit is cleared at the answer of the read, not at its
       start
     - Caught: a pass frame is granted for an acknowledged segment (68,517
       states)

The earlier model found one point that this page takes into account. A
segment that the pass sent and that the peer SACKed and then dropped is
sent again as the head when reneging is seen, so a segment goes out at
most once per pass, and reneging starts a new pass.

Interface change
----------------

No port of ``mtoe_top`` is added or changed. What changes on the MAC
interface is the SYN, the recovery and the new frame kind, and on the
registers the fields in the last part.

SYN options
~~~~~~~~~~~

A SYN, and a SYN-ACK of a simultaneous open, carries its options in one of
two orders. With timestamps the order is two bytes, the timestamp option,
MSS, then NOP and window scale when asked for. The two bytes are
SACK-permitted (kind 4, length 2) when SACK is asked for and NOP, NOP
otherwise, so TSval and TSecr stay at the bytes they use in every later
frame. Without timestamps the order is MSS, then NOP and window scale when
asked for, then NOP, NOP, SACK-permitted when asked for. A SYN-ACK carries
SACK-permitted only when SACK was asked for and the peer's SYN carried it
(RFC 2018 section 2).

.. list-table:: SYN option bytes
   :header-rows: 1
   :widths: 24 40 12 12 12

   * - Options
     - Bytes
     - TCP header
     - Frame
     - With VLAN
   * - MSS
     - 2 4 m m
     - 24
     - 58
     - 62
   * - MSS, SACK
     - 2 4 m m 1 1 4 2
     - 28
     - 62
     - 66
   * - MSS, WS
     - 2 4 m m 1 3 3 w
     - 28
     - 62
     - 66
   * - MSS, WS, SACK
     - 2 4 m m 1 3 3 w 1 1 4 2
     - 32
     - 66
     - 70
   * - TS, MSS
     - 1 1 8 10 t(8) 2 4 m m
     - 36
     - 70
     - 74
   * - TS, MSS, SACK
     - 4 2 8 10 t(8) 2 4 m m
     - 36
     - 70
     - 74
   * - TS, MSS, WS
     - 1 1 8 10 t(8) 2 4 m m 1 3 3 w
     - 40
     - 74
     - 78
   * - TS, MSS, WS, SACK
     - 4 2 8 10 t(8) 2 4 m m 1 3 3 w
     - 40
     - 74
     - 78

The bytes are given in order as decimal values, with m m the MSS, w the
window shift and t(8) the eight bytes of TSval and TSecr. The longest is
20 option bytes, well within 40. A RST sent from the SYN slot
never carries SACK-permitted. With the timestamp option it carries NOP,
NOP, TS as today, and its header stays 54, 58, 66 or 70 bytes.

SACK is in use on a connection when the host asked for it (``TCP_PARAMS``
bit 22 at OPEN) and the peer's SYN or SYN-ACK carried SACK-permitted.
Without it the engine sends and changes exactly what it does today. The
one difference software can see is that a SACK option whose length runs
past the header is counted as SACK_OPTION and not as TCP_OPTION.

SACK options received
~~~~~~~~~~~~~~~~~~~~~

A SACK option has n = (length - 2) / 8 blocks, each a left and a right
edge, from 1 to 4. With a timestamp option in the segment only three fit,
and we take four whenever they fit. All comparisons are modulo 2^32
(serial). The options are judged as follows:

* A length byte below 2, or one that runs past the TCP header, drops the
  frame with reason SACK_OPTION, which takes the place of TCP_OPTION in
  the order of the checks.
* With any other length that is not 10, 18, 26 or 34, the option is
  skipped. The segment is processed as if it were absent, so an earlier
  SACK option with a valid length in the same segment still counts. A
  frame that the parser passes with at least one skipped SACK option
  counts one in ``SACK_BAD_LENGTH``, whatever later checks decide. Of
  several SACK options with a valid length, the last one is used.
* The blocks are looked at only for a segment that reaches the ACK rules
  and whose ACK is acceptable, in a synchronised state. A segment dropped
  earlier (PAWS, sequence, RST, SYN, an unacceptable ACK) counts no
  block.

Each block of such a segment is counted exactly once, in the first of
these rows that applies:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Block
   * - ``SACK_IGNORED``
     - Every block on a session without SACK in use, and every block whose
       right edge is not after its left edge.
   * - ``SACK_DSACK``
     - Block 0 when its left edge is below SEG.ACK, or when there are two
       or more blocks and block 1 contains it (left1 <= left0 and
       right0 <= right1), RFC 2883 section 4. This holds for an ACK below
       SND.UNA too. A D-SACK block is never merged and never counts
       towards recovery.
   * - ``SACK_BLOCKS``
     - A block for which SND.UNA <= SEG.ACK < left < right <= SND.NXT.
       SND.UNA is the value before this segment and SND.NXT the value when
       the session engine takes the event. It is merged into the ranges.
   * - ``SACK_IGNORED``
     - Every other block. This includes every other block of an ACK below
       SND.UNA, a block that starts at SEG.ACK and a block that straddles
       SEG.ACK or SND.NXT.

For example, with SND.UNA 0xFFFFFF00 and SND.NXT 0x00000300, an ACK of
0xFFFFFF00 with blocks 0x00000100-0x00000200 and 0xFFFFFFC0-0x00000040
takes both, as offsets 0x200-0x300 and 0xC0-0x140 from SND.UNA. The second
block runs across 2^32 and needs nothing special. A block
0x00000200-0x00000400 in the same ACK is ignored, because its right edge
is past SND.NXT. As block 0, a block 0xFFFFFE00-0xFFFFFF00 is a D-SACK
block, and a block 0xFFFFFF00-0xFFFFFE00 is ignored.

The ranges are what a testbench model keeps as the set of SACKed bytes
above SND.UNA. After each segment with an acceptable ACK, bytes below the
new SND.UNA are removed, the taken blocks are added, and if more than four
separate ranges remain, the three lowest and the highest are kept. Ranges
that touch are one range, and an empty range is no range. The ranges are
emptied by an RTO expiry that retransmits and by reneging (below), and a
new connection starts with none. Pages are never freed for SACKed bytes,
only by a cumulative ACK.

Loss recovery with SACK
~~~~~~~~~~~~~~~~~~~~~~~

These rules replace today's only while SACK is in use. The loss rule
holds when, after the update, the ranges (before the four-range limit)
number three or more or hold more than 2 x MSS bytes, MSS being the
peer's. The first row applies to every ACK. Of the next four, the first
that applies decides the recovery outcome of an ACK.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Outcome
   * - Acceptable ACK that advances SND.UNA to the start of a SACKed range
       or inside one (ranges as they stood before the ACK)
     - Reneging. The ranges are emptied, this ACK's blocks included, and
       the rows below decide the rest.
   * - ACK at or beyond the recovery point
     - Recovery ends. No further RTX_SACK frame is requested, and the
       same ACK does not start a new recovery.
   * - Reneging in a SACK recovery
     - The new head is sent as RTX_FAST and the pass starts again after
       it.
   * - Acceptable ACK in a SACK recovery that takes a block or advances
       SND.UNA below the recovery point
     - The pass continues from where it stopped, up to the new highest
       SACKed byte. The new head is sent if the pass has not yet sent or
       skipped it, whatever the ranges say. A segment the pass already
       sent is not sent again.
   * - Acceptable ACK, not recovering, the third duplicate ACK or the loss
       rule holds
     - Recovery starts. Recovery point = SND.NXT. The head (the first
       segment ending beyond SND.UNA) is sent as RTX_FAST and the pass
       starts.
   * - Duplicate ACK whose SACK option has a D-SACK block and no taken
       block
     - Not counted as a duplicate ACK.
   * - Pass
     - After the head, every segment that starts below the highest SACKed
       byte and is not wholly inside one range is sent as RTX_SACK, in
       sequence order, each once per recovery.
   * - RTO expiry that retransmits
     - The ranges are emptied and the SACK recovery ends. Today's RTO
       rule follows, so the head is sent as RTX_RTO and a partial ACK sends
       the new head as RTX_FAST, until the recovery point is reached.

A segment is judged against the ranges published when the HOLE read that
reaches it was picked. That read starts once the previous frame of the
pass (or the FAST head) has been granted, and a read that stops at its
page bound is followed by another. A received segment changes the ranges
in cycle L + 8 or L + 9, where L is the cycle its last beat is accepted,
as for the published state. So a segment made wholly SACKed by a SACK
whose ranges were written before beat 0 of the previous retransmission
frame of its session is never sent by the pass, and one SACKed later may
still be sent. The exception is a SACK that the session engine takes late
because its timer-command or exception queue is full, as under the
deadline rules. A frame of the pass that is cut or withdrawn is sent
again, and each is sent whole at most once per pass. A segment that the
peer SACKed and then dropped can be sent once more as the head under the
reneging rule below, so the limit is once per pass, not once per
recovery.

For example, S2 and S4 are lost, and S3 and S5 to S7 are SACKed. FAST
sends S2 and the pass sends S4, skipping S3 and S5 to S7. The peer then
drops S3, and when S2 arrives it acknowledges 1400, the start of the
stored range of S3. The ranges are emptied, and S3 goes out at once as
RTX_FAST. Without this rule S3 would wait for the RTO.

A lost retransmission is repaired by the RTO. The engine keeps no send
time per segment, so it cannot tell a lost pass frame from one still in
flight, and sending the head again on every partial ACK would send a
second copy of most pass frames. RFC 6675 also sends a segment at most
once per recovery (NextSeg, section 4) and leaves the rest to the
retransmission timer (section 6). For example, if the RTX_SACK frame of
S4 in the first example is lost, the partial ACK of S2 moves SND.UNA to
1600, and the pass does not send S4 again because its cursor is past it.
The RTO then empties the ranges and sends S4 as RTX_RTO, and the peer's
ACK of 2400 ends recovery.

A lost segment after the highest SACKed byte is sent on the partial ACK
that reaches it. For example, if the first example had an eighth segment
S8 (2400 to 2600, recovery point 2600) that was lost too, the pass would
stop before S8, which starts at the highest SACKed byte 2400. The partial
ACKs of 1600 and 2000 find S8 still not below that limit, and the partial
ACK of 2400 makes S8 the head at the cursor, which the pass then sends.

Transmit arbitration
~~~~~~~~~~~~~~~~~~~~

The class order becomes: an order, a fast retransmission (a FAST head, then
any RTX_SACK frame), an RTO retransmission, then control segments. An
RTX_SACK frame cuts an RTO retransmission or a control frame in flight and
is cut by an order start on every attempt. A live
order is never cut. After an order's tlast, ``s_start_ready`` stays low
while a FAST request waits, as today, and, when a hole of a pass has been
found and not yet sent at that tlast, until one pass frame is granted or
no hole is held any more. A
pass frame granted under that hold is neither cut nor withdrawn. So an
order's tlast delays the next order start by the waiting FAST frames, as
in the first release, and by at most one pass frame. A HOLE read that is
still stepping does not hold the order start, so at most one order goes
out between a hole being found and its frame. A pass that has waited
longer than the starvation limit gets one frame under the same hold as
any other request. When several sessions are in a pass, their holes are
read round robin, one per session in turn, and their frames go out in the
order their holes were found.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - A SACK and a cumulative ACK that frees pages, in one segment
     - The ACK is applied first. Stored ranges are cut at the new SND.UNA,
       the blocks are judged against SEG.ACK, and the pages of the
       acknowledged segments are freed by reclaim as today. SACKed segments
       above SND.UNA keep their pages.
   * - A cumulative ACK that frees pages while an RTX_SACK frame of the
       session is read or sent
     - The pin blocks the session's reclaim until ``rr_done``. A held
       descriptor is released because SND.UNA moved, and the HOLE read is
       made again once reclaim has run. A frame already granted is sent
       whole, even if it is now acknowledged.
   * - A reclaim pulse in the cycle a HOLE read of its session could be
       picked
     - The read is not picked in that cycle. From the next cycle the
       reclaim bit is set, so the read is answered with ``rr_desc_more``,
       and when it is asked again after the reclaim it reads the new head
       with the new SND.UNA and ranges.
   * - A SACK that covers the segment just before the cursor, or the hole
       being read or sent
     - A hole already found is sent. Any later HOLE read judges the next
       segments with the new ranges. A SACK never moves the cursor.
   * - A SACK while an RTX_SACK frame of the session is in flight
     - The ranges change at once. A hole already found for the next frame
       is sent, and the pass continues after it up to the new highest
       SACKed byte.
   * - A SACK that raises the highest SACKed byte while a HOLE read of the
       session is in progress, up to and including its answer cycle
     - The read judges with the ranges it read at its pick. If it finds
       nothing, the pass flag stays set and the next HOLE read uses the new
       ranges.
   * - A pass frame cut by an order, or withdrawn
     - The cursor goes back to just before its hole, the session's pass
       descriptor found after it is freed, a HOLE read of the session in
       progress is void and asked again, and the pass flag stays set. The
       frame is sent after the order, and the later holes follow it
       without a second copy of any.
   * - A FAST head of a session in a SACK recovery cut by an order, or
       withdrawn
     - The FAST is restored and sent after the order. Every pass
       descriptor of the session is freed, a HOLE read of the session in
       progress is void, and no pass frame of the session goes out before
       the FAST. The pass starts again after the head, so no hole is sent
       twice or out of sequence order.
   * - Two pass descriptors of one session released in either order, or
       released while a frame before them is cut
     - The cursor ends just before the hole found first. A release of a
       descriptor that a cut or an earlier release has already freed
       changes nothing.
   * - A frame end and a release of another slot in the same cycle
     - Both are taken, because releases have their own port.
   * - A cumulative ACK that frees the segment behind the cursor
     - The next HOLE read finds the cursor SEQ at or before the head SEQ
       and starts at the head. The freed page is never read for the pass.
   * - The ACK that ends recovery and a HOLE read of the session
     - ``tcp_sack_rec`` falls with the ACK, the pass flag is dropped, a
       read in progress is void and a held hole is released without a
       frame. A frame already granted is sent whole.
   * - A new recovery's FAST with ``rtx_pass`` while a HOLE read of the
       previous recovery is in progress
     - The read is void. A hole it finds is released, and the cursor it
       writes is replaced at the grant of the new FAST. The pass flag stays
       set, and the new pass starts after the new head.
   * - RTO expiry in a SACK recovery
     - The ranges are emptied, the SACK recovery ends, the pass flag is
       dropped and a held hole is released. A pass frame already granted is
       sent whole, then the RTO retransmission of the head.
   * - Session close (host ABORT, peer RST, retry limit, end of the
       closing states) in a SACK recovery
     - The session is CLOSED at once, the pass flag is dropped and a held
       hole is released. A frame already granted is sent whole, and the
       list returns to the free list once every pin that the session held
       at the close has dropped. Pins of other sessions do not delay it.
       While it waits, the close of another session whose list is pinned
       waits too. The list return clears the cursor and the clean bit, and
       the next connection starts with empty ranges and SACK off until its
       handshake.
   * - A SACK in the cycle an order of the session commits
     - The blocks are judged against the SND.NXT that the session engine
       sampled when it took the event, before or after the commit. The
       order is free, because no peer can SACK an order in the cycle it
       commits. The commit appends to the list between two HOLE reads,
       never during one, and a later HOLE read can step on from the old
       tail into the new segment.
   * - A commit while a HOLE read runs
     - The commit waits in the commit slot until the read ends (at most
       twelve cycles) and is linked before any further HOLE read, which
       also waits for the refill.
   * - An ACK of a session while a frame of that session is sent
     - No new read of the session starts until the frame ends. A read
       already taken whose reclaim is now held by the pin is answered
       with ``rr_desc_more`` and read again after the frame.
   * - A HOLE read of a session whose reclaim bit is set
     - The read is answered at once with ``rr_desc_more`` and asked again,
       so the reclaim pass never holds the request path for other
       sessions.
   * - A hole found while the link carries an order
     - The order is not cut. The hole waits as a held descriptor, the next
       order start is held after the order's tlast, and the hole's frame
       goes out next.
   * - A PREFETCH of one session while another session's pass runs
     - The PREFETCH is read after at most one HOLE read and waits in the
       head slot. The pass goes on in the pass slots.
   * - Passes of two or more sessions
     - Their HOLE reads are taken round robin, one per session in turn, and
       their frames go out in the order their holes were found.
   * - Two segments of one session with SACK options, back to back
     - The second is decided on the ranges the first wrote, through the
       SRAM or the write-stage bypass. No block of either is lost.
   * - A host command or timer expiry two cycles behind a segment with a
       SACK option
     - It reads the merged ranges through the bypass. A READBACK snapshot
       includes the segment, and an RTO expiry empties the ranges.
   * - Blocks that straddle or wrap 2^32
     - Edges are compared modulo 2^32, so a wrap inside a block changes
       nothing. A block that straddles SEG.ACK is a D-SACK block as block
       0 and ignored otherwise. One that straddles SND.NXT is ignored.
   * - More than four separate SACKed ranges
     - The three lowest and the highest are kept. The bytes of a dropped
       range may be sent again by the pass, and no byte is freed or taken
       as received because of the drop.
   * - SACK option on a session without SACK in use
     - Every block of a segment with an acceptable ACK is counted in
       ``SACK_IGNORED``, and nothing else changes. In SYN-SENT and
       SYN-RECEIVED no block is counted, as in every state that is not
       synchronised.

Unit boundaries
~~~~~~~~~~~~~~~

.. list-table:: Signals added at unit boundaries
   :header-rows: 1
   :widths: 24 24 52

   * - Signal
     - From, to
     - Meaning
   * - ``sev_sack_perm``
     - delivery, session engine
     - The segment carries a SACK-permitted option of length 2.
   * - ``sev_sack_count``
     - delivery, session engine
     - Blocks in the last SACK option with a valid length (0 to 4), 0
       when there is none.
   * - ``sev_sack_dsack``
     - delivery, session engine
     - Block 0 is a D-SACK block and its right edge is after its left
       edge.
   * - ``sev_sack_left``, ``sev_sack_right``
     - delivery, session engine
     - 4 x 15 bits each, the low bits of each edge minus SEG.ACK.
   * - ``sev_sack_near``
     - delivery, session engine
     - 4 bits, both edges of the block are below SEG.ACK + 2^15, the left
       edge is beyond SEG.ACK, and left is below right.
   * - ``rtx_pass``
     - session engine, arbiter
     - With a FAST request, also start the pass.
   * - ``MTOE_RTX_SACK`` (3)
     - session engine, arbiter
     - New ``rtx_kind``, continue the pass.
   * - ``tcp_sack_rec``
     - session engine, published
     - One bit per session, in a SACK recovery. High in the cycle of every
       request that sets a pass flag.
   * - ``sack_rd_valid``, ``sack_rd_session``, ``sack_rd_data``
     - buffer, session engine
     - Read of the published ranges (120 bits), data one cycle after the
       read, as for ``ts_rd_*``.
   * - ``rr_req_hole``
     - arbiter, buffer
     - With ``rr_req_valid``, a HOLE read from the session's cursor. Low
       for today's HEAD read.
   * - ``rr_req_slot``
     - arbiter, buffer
     - With ``rr_req_valid``, the descriptor slot (0 head, 1 and 2 pass).
   * - ``rr_desc_more``
     - buffer, arbiter
     - With ``rr_desc_valid`` and ``rr_desc_found`` low, the read stopped
       before a decision (a HOLE read at its page bound, with its reclaim
       bit set or made void by a rewind, or a HEAD read whose reclaim is
       held by a pin of its session). The request stays set.
   * - ``fs_rr_slot``
     - arbiter, frame engine
     - With a retransmission frame, its slot.
   * - ``rr_open_valid``, ``rr_open_slot``
     - arbiter, buffer
     - In the grant cycle of a retransmission frame, its slot. The buffer
       opens the slot's payload stream in the next cycle.
   * - ``rr_pass_start``
     - arbiter, buffer
     - With ``rr_open_valid``, for a FAST frame whose session's pass flag
       is set. The cursor is set just after the segment in the head slot.
   * - ``rr_release_valid``, ``rr_release_slot``
     - arbiter, buffer
     - A held descriptor is released without a frame. It replaces
       ``fs_rr_release``, which no longer goes through the frame engine
       into ``rr_done``.
   * - ``reclaim_valid``, ``reclaim_session``
     - session engine, arbiter
     - Today's reclaim pulse to the buffer, also taken by the arbiter for
       the stale bits of its slots.
   * - ``rr_done_slot``
     - frame engine, buffer
     - With ``rr_done``, the slot whose frame ends. ``rr_done`` now marks
       frame ends only.
   * - ``rr_sent``
     - frame engine, buffer
     - With ``rr_done``, the retransmission frame ended whole.
   * - ``synrcv_sack_ok``
     - session engine, connection manager
     - With ``synrcv_*``, the peer's SYN carried SACK-permitted and the
       host asked for it.
   * - ``bld_sack_ok``
     - connection manager, template unit
     - With ``bld_*``, keep SACK-permitted in the SYN slot. OPEN and BUILD
       set it high.
   * - ``tr_syn_sack``
     - template unit, frame engine
     - The SYN slot holds SACK-permitted. Changes with ``tr_syn_ts``.
   * - ``st_sack_taken``, ``st_sack_ignored``
     - session engine, statistics
     - Blocks counted in one event (0 to 4).
   * - ``st_sack_dsack``
     - session engine, statistics
     - One D-SACK block.
   * - ``st_sack_bad_length``
     - parser, statistics
     - One frame passed by the parser with a skipped SACK option.

Reset clears the cursors' valid bits, the clean bits, the pass slots, the
cursor write registers, the pass flags, the stale bits, the round-robin
pointer of the pass flags, the pass hold and ``tcp_sack_rec``. The two
new regfiles are not reset. The buffer reads a session's published
ranges only in a pass, which the write-back that started it has written,
and a cursor only while its valid bit is set, which only a write of the
whole word or a rewind to a kept position that was valid sets.

``rr_desc_found`` is low for a HOLE read that reaches the end of the pass,
the tail or its page bound, and for a void read. Today's rules that
release a held descriptor now drive ``rr_release_*``, and they gain the
cases of a held pass descriptor given under arbitration. ``txs_kind``
and ``fs_kind`` gain RTX_SACK, which the timers treat as a
retransmission.

Register change
---------------

``TCP_PARAMS`` (0x120) gains bit 22, request SACK. It is read at OPEN and
BUILD like bits 20 and 21. Its shadow resets to 0, so SACK is off until
software sets it, and software that writes the reserved bits as zero sees
the first release's behaviour.

``RB_PEER`` (0x158) gains two bits, taken in the same snapshot as the
rest.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - [22]
     - SACK in use
     - Both SYNs carried SACK-permitted.
   * - [23]
     - SACK recovery
     - The session is in a loss recovery that runs the pass.

The new counters are 32-bit, read only, stick at 0xFFFFFFFF and clear only
in reset, like the other 32-bit counters. Their regfile words are free in
the first release. A count event of four blocks lands in the counter's
delta in one cycle, and an 8-bit delta holds every event between two
sweeps.

.. list-table::
   :header-rows: 1
   :widths: 14 22 10 54

   * - Offset
     - Name
     - Word
     - Counts
   * - 0x460
     - ``DROP[24]``
     - 26
     - Frames dropped with reason SACK_OPTION. The address follows the
       other drop reasons, and the word is remapped because word 24 holds
       ``TX_FRAMES``.
   * - 0x494
     - ``SACK_BLOCKS``
     - 27
     - SACK blocks merged into the ranges.
   * - 0x498
     - ``SACK_IGNORED``
     - 28
     - SACK blocks ignored.
   * - 0x49C
     - ``SACK_DSACK``
     - 29
     - D-SACK blocks.
   * - 0x4A0
     - ``SACK_BAD_LENGTH``
     - 30
     - Frames passed by the parser with a SACK option skipped for its
       length.
   * - 0x4F0
     - ``TX_KIND[12]``
     - 44
     - RTX_SACK frames, the selective retransmissions, sent whole.

Drop reason 24 is SACK_OPTION, and frame kind 12 is RTX_SACK. The counter
regfile then holds 51 counters. ``sw/mtoe_regs.h`` and ``rtl/mtoe_defs.vh``
gain these names:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Name
     - Value
   * - ``MTOE_TCP_REQ_SACK``
     - ``1u << 22``
   * - ``MTOE_RB_PEER_SACK_OK``
     - ``1u << 22``
   * - ``MTOE_RB_PEER_SACK_REC``
     - ``1u << 23``
   * - ``MTOE_REG_SACK_BLOCKS``
     - 0x494
   * - ``MTOE_REG_SACK_IGNORED``
     - 0x498
   * - ``MTOE_REG_SACK_DSACK``
     - 0x49C
   * - ``MTOE_REG_SACK_BAD_LENGTH``
     - 0x4A0
   * - ``MTOE_DROP_SACK_OPTION``
     - 24, and ``MTOE_DROP_REASONS`` (``MTOE_REASONS``) becomes 25
   * - ``MTOE_STX_RTX_SACK``
     - 12, and ``MTOE_STX_KINDS`` becomes 13
   * - ``MTOE_RTX_SACK``
     - 3 (RTL only)
   * - ``MTOE_SACK_OFF_W``
     - 15 (RTL only)
   * - ``MTOE_SACK_STEP_PAGES``
     - 4 (RTL only)

Design review
-------------

This change has had two reviews, each from the requirements, this page
and the parts of the other documents that it changes, with the RTL of the
first release read to check its claims. Each review worked cases through
the plan and recomputed its budgets, and nothing was built or simulated
for either. Each row below is a finding with its failing case, the fix
now in the design or the reason for none, and the test that the build of
the feature will add to cover it. Apart from the model runs of SK-14 and
the model checks named in the rows of the second review, every test named
here is planned and none exists yet. Rows SK-1 to SK-15
come from the first review, SK-12 to SK-15 from its notes. Rows SK-16
onward come from the second review, which read the page as reworked after
the first. The design as reworked after the second review has not been
reviewed again. The Murphi model follows it, and SK-28 comes from the
model.

.. list-table::
   :header-rows: 1
   :widths: 7 31 8 34 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Planned test
   * - SK-1
     - S1 is lost, S2 to S62 are SACKed and S63 is lost. After S1 the HOLE
       read steps over 61 pages, about 73 cycles of sequencer time. A
       commit of another session waits in the commit slot meanwhile, so
       ``s_start_ready`` is low for every session for about 60 cycles,
       against about 15 today.
     - high
     - A HOLE read addresses at most four pages before a decision, saves
       its place in the cursor and answers with ``rr_desc_more``. It is
       picked after the refill and never in a capture cycle. It holds the
       sequencer at most twelve cycles, so a commit still waits at most
       15 cycles and an order start is delayed no more than in the first
       release.
     - ``sack_long_step_orders``, ``dv/unit/rtx_buf`` case ``hole_bound``
   * - SK-2
     - Session A's pass flag is set while session B's unused PREFETCH
       holds the one descriptor, which nothing releases for a pass, so A
       waits up to B's RTO. The other way round, A's pass flags are taken
       before B's PREFETCH, so B's third duplicate ACK finds no descriptor
       and misses the 2-cycle figure.
     - medium
     - Found descriptors wait in slots, not in the reader: the head slot
       for HEAD reads and two pass slots. A held PREFETCH never stands in
       the way of a pass, so no release is needed for one. The reader
       takes PREFETCH before pass flags and every read is bounded, so a
       PREFETCH is held at most about 25 cycles after the second duplicate
       ACK. The figure for a second session is stated with that condition.
     - ``sack_prefetch_pass``
   * - SK-3
     - Held descriptors were released while ``tcp_sack_rec`` is low. That
       is always the case for a session without SACK, so its FAST and RTO
       descriptors would be released as soon as they are held and never
       sent, and a PREFETCH before recovery would be dropped.
     - high
     - Only a held pass descriptor is released on a low
       ``tcp_sack_rec``. The head slot keeps today's rules, and the
       arbitration and boundary sections now say the same.
     - ``sack_head_release``, and today's ``loss_recovery`` on a session
       without SACK
   * - SK-4
     - A HOLE read picked in the cycle a reclaim pulse of its session
       arrives sees the new SND.UNA and ranges with the old head. It
       answers a segment that ends at SND.UNA, pins it and holds the
       reclaim until the stale release.
     - low
     - A HOLE read is never picked in the cycle of a reclaim pulse of its
       session, and the checker asserts it.
     - ``dv/unit/rtx_buf`` case ``hole_reclaim_pulse``
   * - SK-5
     - The forward stage chained three carry chains (about 2.6 to 2.9 ns)
       and the decide stage put a 17-operand sum and its sign ahead of the
       recovery select (about 2.3 to 2.6 ns), against about 2.2 ns.
     - medium
     - Forward compares are made without rebasing first, with one
       compressor level and one 17-bit chain, and the start and end flags
       are registered there. Decide registers the byte-count sign, and the
       write stage merges the recovery it starts with two gate levels, so
       no request moves by a cycle. The estimates are now 1.8, 1.8 and
       0.3 ns.
     - ``sack_byte_rule``, and ``make synth`` timing of ``mtoe_rx_tcp``
   * - SK-6
     - Each later hole waited for the end of the previous frame, a
       reclaim pass that freed nothing and the read, about 16 + p idle
       cycles, and the cycle table judged a cycle earlier than the text.
     - medium
     - The next HOLE read runs while the previous frame is sent, from a
       cursor already past it, into the second pass slot, and a cut,
       withdrawal or release moves the cursor back. A clean bit per
       session skips the reclaim pass when SND.UNA has not moved. The gap
       is 3 cycles after a frame of at least 7 + 3p beats, and the table
       is corrected.
     - ``sack_hole_gap``
   * - SK-7
     - S2 and S4 are lost and S3 and S5 to S7 SACKed. The peer drops S3
       and acknowledges 1400 when S2 arrives. A partial ACK in a SACK
       recovery sends no FAST and the cursor is past S3, so S3 waits for
       the RTO. A lost RTX_SACK frame waits for the RTO as well.
     - medium
     - An ACK that lands at the start of a stored range or inside one
       empties the ranges and, in a SACK recovery, sends the head as
       RTX_FAST with the pass restarted. A lost pass frame is left to the
       RTO, as in RFC 6675 (NextSeg in section 4 and section 6), because
       the engine cannot tell it from one still in flight. The interface
       section states this.
     - ``sack_renege``, ``sack_lost_rtx``
   * - SK-8
     - A SACK that raises the highest SACKed byte reaches the arbiter in
       the answer cycle of a HOLE read that found nothing. The clear wins,
       so the pass waits for the next ACK or the RTO. A new recovery's
       FAST with ``rtx_pass`` meets the same clear from a read of the
       previous recovery.
     - medium
     - A SACK request or a FAST with ``rtx_pass`` of the session that
       arrives from the read's request to its answer cycle, both
       included, leaves the flag set. A read that meets a FAST with
       ``rtx_pass`` is void and writes no cursor.
     - ``dv/unit/tx_ctrl`` case ``pass_flag_answer``
   * - SK-9
     - A new word holds four empty ranges. With blocks 200-400 and 600-800
       the union rule also kept [0,0), so three ranges started recovery on
       two SACKed ranges, and the model's set union disagreed.
     - medium
     - A candidate takes part in the union only when its left edge is
       below its right edge.
     - ``dv/unit/rx_tcp`` case ``union_empty``, ``sack_first_blocks``
   * - SK-10
     - Block 0 of an ACK below SND.UNA matched both the D-SACK and the
       ignored counter. It was not said which frames count in
       ``SACK_BAD_LENGTH`` or what a skipped repeated option does, nor
       whether the ACK that reaches the recovery point and satisfies the
       loss rule also starts a recovery.
     - low
     - The counter rows are taken in order, so each block counts once.
       ``SACK_BAD_LENGTH`` counts frames that the parser passes with a
       skipped option, and a skipped option changes nothing else. One
       decide never ends a recovery and starts the next.
     - ``sack_counters``, ``dv/unit/rx_parse`` case ``sack_bad_length``
   * - SK-11
     - The word uses 507 of 512 bits. Parity on the session-state SRAM,
       in the later work, needs 8 bits at one per 64 bits.
     - low
     - No change. The cost section states the 5 spare bits and that the
       parity item will need a third macro per word or three ranges in
       place of four. That choice belongs to the parity item.
     - None, no behaviour changes
   * - SK-12
     - The scoreboard said the second of two segments of one session
       always reads the first's word from the SRAM. After a stall
       (``sev_ready`` low while the timer-command or exception queue is
       full) the two meet in the pipeline, and the bypass serves them.
     - low
     - The sentence is replaced by one that names the bypass.
     - ``sack_b2b_stall``
   * - SK-13
     - Pass flags were not counted as waiting for the starvation hold, so
       under a stream of orders a pass could wait without bound.
     - medium
     - A set pass flag counts as waiting, so the pass gets one frame
       after the starvation limit.
     - ``dv/unit/tx_fair`` case ``pass_wait``
   * - SK-14
     - The pass reads the scoreboard, the cursor and the pass flag and
       writes them later across three units, but no model covered them,
       and SK-4 and SK-8 are faults that such a model finds.
     - medium
     - ``model/mtoe_sack.m`` models the scoreboard, the cursor, the
       HOLE read as a pick and an answer, reclaim as a step of its own
       and the pass flag, with the fixes of SK-1, SK-4, SK-7, SK-8 and
       SK-10. Each of SK-1, SK-4, SK-7 and SK-8 has a variant that fails
       without its fix. The model now has the pass slots of SK-2, and
       leaves out the held head slot and PREFETCH (see Model).
     - ``make model``, runs ``sack`` and ``sack_bound_stops``,
       ``sack_read_before_reclaim``, ``sack_no_renege``,
       ``sack_request_lost`` and ``sack_stale_read`` (which passes since
       the second review, see Model)
   * - SK-15
     - The interface specification gives 70 bytes for a SYN-ACK with MSS
       and window scale and no VLAN tag, whose TCP header is 28 bytes.
       14 + 20 + 28 is 62.
     - low
     - Corrected to 62 bytes in the interface specification, which
       agrees with the SYN option table on this page.
     - ``sack_syn_options``
   * - SK-16
     - With S2, S4 and S6 lost, an order of another session cuts the FAST
       head S2 while the read for S4 runs. The read was not void, so it
       moved the cursor past S4, and after the restored S2 the pass sent
       S4 again, or sent S4 before S2.
     - high
     - A cut or withdrawn head-slot frame is handled like a cut pass
       frame. The cursor's valid bit is cleared, a HOLE read of the
       session in progress is void and every pass slot of the session is
       freed. No pass descriptor of a session is offered while its FAST
       flag is set.
     - ``sack_fast_cut``, ``dv/unit/rtx_buf`` case ``head_cut_void``.
       The model checks the head-cut rule. The rule on offering under a
       FAST flag is never needed there (see Model).
   * - SK-17
     - S2 is reordered, and S4 and S6 wait in the pass slots when the ACK
       of 1600 makes both stale. Released in the natural order, slot 1
       set the cursor to 1600 and slot 2 then to 2000, so S4 was left to
       the RTO. A rewind from an invalid cursor also set the valid bit.
     - medium
     - A rewind frees the session's slot filled after it without a write,
       a release or frame end of a free slot writes nothing, and the kept
       position carries the valid bit, so the last write is the position
       of the slot filled first. A serial minimum with the current cursor
       would need a second read port on the regfile.
     - ``sack_reorder_stale``, ``dv/unit/rtx_buf`` case
       ``release_order``. The model checks the slot filled after, and
       the valid bit only in part (see Model).
   * - SK-18
     - Session 3 has 20 one-page holes, and an order of session 9 cuts its
       first pass frame. Each held hole kept ``arb_hold`` high, so the
       order start was held for the other 20 frames, about 1,540 cycles
       at 10 Gb/s pacing.
     - high
     - A pass hold of its own is set at an order's tlast while a hole is
       held and cleared at the next pass frame's grant, or when no hole is
       held. An order's tlast now delays the next start by the waiting
       FAST frames, as in the first release, and at most one pass frame.
     - ``sack_order_hold``. Not modelled, because it needs orders of
       other sessions.
   * - SK-19
     - A cut of pass frame S4 made the read for the next slot void, but
       its answer was not defined. Not found, it cleared the pass flag and
       left the later holes to the RTO. Found, it gave the arbiter a slot
       that the buffer had freed.
     - high
     - A void read answers not found with ``rr_desc_more`` set, and a cut
       restore counts as a set of the pass flag. The arbiter releases a
       slot found by a read that it alone has seen become void, and the
       next pass start overwrites that read's cursor.
     - ``dv/unit/rtx_buf`` case ``void_answer``, ``dv/unit/tx_ctrl``
       case ``pass_cut_restore``. The model checks both parts.
   * - SK-20
     - ``mtoe_rtx_buf_data`` streams one segment, opened at the find. A
       pass frame granted while another session's PREFETCH held the
       stream sent that segment's payload, and a look-ahead find reset
       the stream of the frame being sent.
     - high
     - A slot's stream opens in the cycle after its grant, which always
       follows the previous ``rr_done``. Its first beat is ready 4 cycles
       after the grant and needed 6 cycles after it at the earliest. The
       unit table and the cost now list ``mtoe_rtx_buf_data``.
     - ``sack_stream_slots``, ``dv/unit/rtx_buf`` case
       ``open_at_grant``. The model checks it.
   * - SK-21
     - Slot 1's frame ends in the cycle in which the arbiter releases
       stale slot 2, and both went on one ``rr_done`` with one slot
       number. With the release lost, slot 2 stayed pinned, no read into
       it was taken and every retransmission read waited for ever.
     - high
     - Releases have a port of their own (``rr_release_valid``,
       ``rr_release_slot``), and ``rr_done`` carries frame ends only.
     - ``dv/unit/tx_ctrl`` case ``done_release_cycle``. The model
       checks it.
   * - SK-22
     - A HOLE read of session 3 answers in the cycle in which session 12's
       FAST with a pass flag is granted, and the cursor regfile's one
       write port took only one of the writes. Session 3 then sent S4
       twice, or session 12's pass started from a stale cursor.
     - medium
     - Cursor writes are taken in a fixed order, and a write that loses
       waits in a register of its writer, is replaced by a newer write of
       its session and is forwarded to a pick. Every write lands within
       five cycles, and the memory text is corrected.
     - ``dv/unit/rtx_buf`` case ``cursor_writes``. The model checks the
       order of a rewind and an answer of one session only.
   * - SK-23
     - SACKed segments of 2, 3, 2 and 3 pages lie before a one-page hole.
       A bounded read saved its place only after a whole segment, so the
       hole was held about 12 cycles later than g9 + 3p, and the planned
       gap bound failed.
     - medium
     - A bounded read saves its place inside a segment, with the pages
       left to step in the cursor, so every bounded read moves four pages
       and g9 + 3p is a bound for any segment sizes. The table and the
       test bound now also count the hole's own pages.
     - ``sack_hole_gap`` with 2- and 3-page segments, ``dv/unit/rtx_buf``
       case ``hole_resume``. Not modelled, because its segments are one
       page.
   * - SK-24
     - A block that starts at SEG.ACK was taken at offset 0, and the
       renege bit needed no advance. A peer that sends one such block and
       then duplicate ACKs made each of them resend the head and restart
       the pass.
     - medium
     - A block is taken only when SEG.ACK < left, and the renege bit is
       set only for an ACK beyond SND.UNA, in both sections.
     - ``sack_block_at_ack``, ``dv/unit/rx_tcp`` case ``renege_dup``.
       The model checks it.
   * - SK-25
     - Session 9 closes while its pass frame streams and session 4's
       PREFETCH is pinned. Freed when no pin was left, the detached list
       held every read until session 4's descriptor went. Freed on session
       9's pin alone, a second close could overwrite the one detached-list
       register and leak session 9's pages.
     - high
     - A detached list is freed when the pins that its session held at
       the close drop. A close that would detach a second list waits while
       one is detached, which lasts at most one frame, and reads no longer
       wait for it.
     - ``sack_close_detach``. The model checks the wait for the pins of
       one session.
   * - SK-26
     - The stale checks of three held descriptors and the read start need
       four 32 x 32:1 SND.UNA muxes, about 3,000 cells that the estimate
       left out.
     - low
     - Each slot has a stale bit set by a reclaim pulse of its session, in
       the cycle in which today's compare sees the move, so one mux
       remains. The estimate now includes this and the other fixes of this
       review.
     - ``sack_head_release``, ``dv/unit/tx_ctrl`` case
       ``stale_pulse``. The model checks the timing of the stale bit.
   * - SK-27
     - The order among sessions' pass flags was not given. Taken lowest
       first, session 2's pass would take every freed pass slot, and
       session 20's holes would wait for all of session 2's, about 2,500
       cycles at 10 Gb/s pacing.
     - low
     - Pass flags are taken round robin from the session after the last
       one served, as stated under Arbitration.
     - ``sack_two_passes``. Not modelled, because it needs two sessions.
   * - SK-28
     - S2 is lost and S3 to S5 are SACKed. While the FAST head S2 is
       sent, the pass reads step over S3 to S5, find nothing and clear
       the pass flag. An order then cuts S2. The restored FAST went out
       without ``rr_pass_start``, so the cursor stayed clear, and a
       later duplicate ACK that took a block made the pass send S2 a
       second time. The model found it.
     - low
     - A cut or withdrawn FAST frame that started the pass sets the pass
       flag again, as a cut pass frame does, and the arbitration section
       says so.
     - ``sack_fast_cut``. The model checks it (``sack``, an idle pass
       owes no segment).
