Aweigh-PTR interface specification
==================================

Aweigh-PTR is a pre-trade risk gateway on one clock. It takes three market-data lines (feed A, feed B and a
recovery line), puts every feed channel's packets back in sequence, applies their messages to an instrument
table, and gives every order an accept or reject decision exactly 16 cycles after its last beat. This document
specifies everything that can be seen at the ports and registers of ``aw_ptr_top``. A testbench can be written
from it without reading the RTL.

Conventions
-----------

Byte ``k`` of a 64-bit AXI4-Stream beat is ``tdata[8k+7:8k]``. Byte ``n`` of a frame is in beat ``n/8``, lane
``n%8``. A beat transfers at a rising edge where ``tvalid`` and ``tready`` are both high.

Ethernet, IPv4 and UDP header fields are big-endian, as on the wire. Every house-format field (the feed packet
header and messages, orders, execution reports, and every message the block sends) is little-endian.

Timing inside a decision is counted in edges. Edge 0 of an order is the rising edge that transfers its last
beat, and edge ``n`` is the ``n``-th rising edge after it. A register loaded at edge ``n`` presents its value in
the cycle that ends at edge ``n+1``.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Feed channels
     - 32 (0 to 31)
   * - Order sessions, clients
     - 64, 64
   * - Instruments (parameter ``N_INST``)
     - 16,384 by default, 1,024 in the layout build
   * - Packet buffer cells (parameter ``BUF_CELLS``)
     - 4,096 cells of 64 bytes by default, 256 in the layout build
   * - Reorder window
     - 1,024 sequences per channel
   * - Gap slots
     - 8, each up to 4,096 packets
   * - Instrument classes
     - 8
   * - Counters, event ring
     - 64, 1,024 entries

Clock, reset and initialization
-------------------------------

The block runs on ``clk`` at 390.625 MHz. ``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer inside the block. The block has a single clock domain and a single reset, so every part of it is
reset together.

After the reset is released, an initialization pass clears the instrument table and the instrument kill map,
builds the free list of the packet buffer and clears the held state of every packet descriptor. It takes at most
``max(N_INST, BUF_CELLS) + 64`` cycles. ``STATUS.INIT_DONE`` then reads 1.

While the block is in reset or initialization:

- every AXI4-Stream input holds ``tready`` low, so no transfer is accepted;
- every output holds ``tvalid`` low, and ``irq`` is low;
- an APB access to a register without side effects completes normally, and an access that touches a RAM
  (``INST_CMD``, ``KILL_INST``), a kill (``KILL_CMD``) or a rearm (``REARM``) waits in ``pready`` until
  initialization ends. During reset itself ``pready`` is low.

The block leaves initialization with the global kill latched (cause ``RESET``), because exposure restarts at zero
while the matching engine may still hold orders accepted before the reset. Its first output on ``m_me`` is one
abort frame followed by the global mass-cancel. Its first output on ``m_ses`` is one abort frame. An abort frame
is 9 beats of all-ones data with ``tkeep`` = 0xFF and ``tlast`` on the ninth beat. Because a reset can cut a
message short on either output, a receiver of ``m_me`` or ``m_ses`` must discard any frame whose length is not a
legal message length (8 beats on ``m_me``, 4 beats on ``m_ses``). The abort frame is illegal on its own and
makes any partial frame before it illegal too. Software reloads the limits and rearms the global kill.

A reset can also end a request on ``m_rtx`` without ``tlast``. The MAC client must be reset with the block or
discard such a frame, and the gap's retry asks again.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 390.625 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset
   * - ``s_fa_*``, ``s_fb_*``, ``s_rr_*``
     - in
     - 64
     - feed A, feed B and recovery receive streams: ``tdata[63:0]``, ``tkeep[7:0]``, ``tlast``, ``tuser[0]``
       (MAC error), ``tvalid``, ``tready`` (out). ``tready`` is high whenever the block is initialized.
   * - ``s_ord_*``
     - in
     - 64
     - orders: ``tdata``, ``tkeep``, ``tlast``, ``tuser[5:0]`` (session), ``tvalid``, ``tready`` (out)
   * - ``s_exe_*``
     - in
     - 64
     - execution reports: ``tdata``, ``tkeep``, ``tlast``, ``tvalid``, ``tready`` (out)
   * - ``ptp_time``
     - in
     - 64
     - time of day in nanoseconds, synchronous to ``clk``
   * - ``kill_pin``
     - in
     - 2
     - asynchronous kill pins, active high, each through a two-flop synchronizer
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 requester signals. ``pprot`` is ignored. A write with ``pstrb`` other than 0xF is refused (see
       Registers).
   * - ``pready``, ``prdata[31:0]``, ``pslverr``
     - out
     -
     - APB4 completer signals
   * - ``m_me_*``
     - out
     - 64
     - to the matching engine: accepted orders and mass-cancels on one ordered stream: ``tdata``, ``tkeep``,
       ``tlast``, ``tvalid``, ``tready`` (in)
   * - ``m_ses_*``
     - out
     - 64
     - to the session layer: rejects: ``tdata``, ``tkeep``, ``tlast``, ``tuser[5:0]`` (session), ``tvalid``,
       ``tready`` (in)
   * - ``m_rtx_*``
     - out
     - 64
     - retransmission request frames to a MAC: ``tdata``, ``tkeep``, ``tlast``, ``tvalid``, ``tready`` (in)
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Every output holds its payload stable while ``tvalid`` is high and ``tready`` is low.

Feed frames
-----------

A feed frame is an Ethernet II frame without FCS (the MAC strips it and flags a bad FCS or PHY error with
``tuser[0]`` on any beat). It carries IPv4 and UDP, with an optional single 802.1Q tag.

.. list-table::
   :header-rows: 1

   * - Bytes (untagged)
     - Bytes (tagged)
     - Field
   * - 0 to 5
     - 0 to 5
     - destination MAC (not checked)
   * - 6 to 11
     - 6 to 11
     - source MAC (not checked)
   * - 12, 13
     - 12 to 17
     - ethertype 0x0800, or 0x8100, tag control and ethertype 0x0800
   * - 14 to 33
     - 18 to 37
     - IPv4 header, IHL 5, no options
   * - 34 to 41
     - 38 to 45
     - UDP header
   * - 42 to 57
     - 46 to 61
     - feed packet header
   * - 58 on
     - 62 on
     - messages, 32 bytes each

The feed packet header is 16 bytes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0
     - 1
     - version, must be 1
   * - 1
     - 1
     - channel, 0 to 31
   * - 2
     - 2
     - message count
   * - 4
     - 4
     - session
   * - 8
     - 8
     - sequence number, counting packets

A packet may carry no message, so the smallest frame (60 bytes, 8 beats) is a header-only packet padded by two
bytes. The smallest frame with one message is 90 bytes (12 beats), and a frame carries at most 45 messages.

Every message is 32 bytes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0
     - 1
     - type: 1 quote, 2 status, 3 snapshot, 4 heartbeat
   * - 1
     - 1
     - length, must be 32
   * - 2
     - 2
     - instrument id
   * - 4
     - 1
     - trading status (quote, status and snapshot): 0 trading, 1 halted; any other value makes the message
       malformed
   * - 5
     - 3
     - reserved, ignored
   * - 8
     - 4
     - bid price (quote and snapshot)
   * - 12
     - 4
     - bid quantity (quote and snapshot)
   * - 16
     - 4
     - ask price (quote and snapshot)
   * - 20
     - 4
     - ask quantity (quote and snapshot)
   * - 24
     - 8
     - reserved, ignored

Fields that a type does not use are ignored. Prices and quantities are unsigned.

Receiver checks
~~~~~~~~~~~~~~~

Each line's receiver takes one beat per cycle and never stalls, so it takes a new frame every 8 cycles
indefinitely. It judges the whole frame before any of it is used. A frame that fails a check is dropped whole
and counted under the first failing check in this order:

.. list-table::
   :header-rows: 1

   * - Order
     - Cause
     - Fails when
   * - 1
     - MAC
     - ``tuser[0]`` is set on any beat
   * - 2
     - KEEP
     - ``tkeep`` is not 0xFF on a beat before the last, or the last beat's ``tkeep`` is not 0x01, 0x03, 0x07,
       0x0F, 0x1F, 0x3F, 0x7F or 0xFF
   * - 3
     - LENGTH
     - the frame is shorter than 60 bytes or longer than 1,514 bytes (1,518 tagged); the IPv4 total length is
       below 28 or the frame is shorter than the Ethernet header plus the total length (truncation); the frame is
       longer than that and is neither exactly 60 bytes nor, when tagged, exactly 64 bytes (only minimum-size
       padding is allowed, and a tag added to a padded frame keeps its padding); the UDP length is not the total
       length minus 20
   * - 4
     - PROTO
     - the ethertype is not IPv4 after at most one 802.1Q tag; the IP version is not 4; IHL is not 5; the MF
       flag is set or the fragment offset is not zero; the protocol is not UDP
   * - 5
     - IP_CSUM
     - the IPv4 header checksum is wrong
   * - 6
     - UDP_CSUM
     - the UDP checksum is zero or wrong
   * - 7
     - NO_MAP
     - the destination address and destination port match no enabled entry of the line's channel map
   * - 8
     - CHAN
     - the header's channel differs from the channel the map gives
   * - 9
     - HEADER
     - the version is not 1, or the UDP payload length is not 16 plus 32 times the message count
   * - 10
     - MSG
     - a message has a type outside 1 to 4 or a length other than 32, or a quote, status or snapshot carries a
       trading status above 1
   * - 11
     - NO_CELL
     - the packet buffer had no free cell for the packet, or the sequencer's intake queue of the line had fewer
       than two of its eight entries free when the frame was judged, or the packet had to be set aside while the
       sequencer's store of 1,024 set-aside descriptors was full (counted when it is freed, and never judged)

The checks are applied in this order to every frame. A frame that is not IPv4 is judged on the bytes where the
IPv4 header would stand, so it is usually counted under LENGTH rather than PROTO.

Entry ``c`` of a line's channel map (registers ``MAP_GROUP``, with the address's first octet in bits 31:24, and
``MAP_PORT``) maps an IPv4 destination address and UDP destination port to channel ``c``. When several enabled
entries match, the lowest-numbered one gives the channel. The map is sampled once per frame, at its eighth beat.
The ingress time of a packet is ``ptp_time`` at the edge that takes its last beat. All three receivers have the
same fixed latency (a frame's result is known 6 cycles after its last beat), so packets reach the arbiter in
ingress-time order.

Line state
~~~~~~~~~~

Each line (0 feed A, 1 feed B, 2 recovery) is up or down, and every line is down after reset. A line is up
while its latest accepted frame is younger than ``LINE_TIMEOUT``. A frame is accepted when it passes every
receiver check, whatever the sequencer does with it afterwards, so a descriptor dropped because the set-aside
store is full still keeps its line up.

The lines are decided in turn, one per edge. Edges are counted from reset release: edge 1 is the first rising
edge of ``clk`` at which ``rst_n`` is sampled high, and ``ptp(n)`` is ``ptp_time`` at edge ``n``. Line ``L``
is decided at every edge ``k`` of 3 or more with ``k mod 3 = L``, and its state changes only at those edges.
At such an edge the line is up when it has accepted a frame whose last beat was taken at edge ``k - 10`` or
earlier (its receiver result registered at edge ``k - 4`` or earlier), and the last such frame, with ingress
time ``T``, has ``ptp(k - 3) - T`` below ``LINE_TIMEOUT``. The difference is taken as an unsigned 64-bit
number, so a step of ``ptp_time`` to before ``T`` makes the line down. The last frame is the one accepted last,
even when a backward step of ``ptp_time`` gave it an earlier ingress time than the frame before it. A write to
``LINE_TIMEOUT`` that completes at APB edge ``P`` is used by the decisions at edge ``P + 2`` and later.

A change of line ``L`` at edge ``k`` is seen as follows.

.. list-table::
   :header-rows: 1

   * - Observation
     - Timing
   * - ``STATUS[4 + L]``
     - takes the new state at edge ``k``
   * - event 0x06 (up) or 0x05 (down), data ``L``
     - reported at edge ``k + 2``, stamped ``ptp(k + 3)``
   * - counter 60, on a down change
     - incremented at edge ``k + 4``
   * - ``IRQ_STATUS.LINE_DOWN``, on a down change
     - set at edge ``k + 3``, and ``irq`` rises at edge ``k + 4`` when the bit is enabled

A read of ``STATUS``, ``IRQ_STATUS`` or a counter that completes at APB edge ``P`` returns the value held after
edge ``P - 3``. A down change at edge ``k`` is therefore included in a read of counter 60 that completes at
edge ``k + 7`` or later. Counter 60 and the interrupt count every down change, also one whose event is lost
from the event log.

Feed sequencing
---------------

The block keeps, per channel, an expected sequence ``E``, the session, and a 4-bit epoch. A packet is applied
when all its messages are sent to the instrument table. Per channel and epoch, packets are applied strictly in
sequence and each exactly once. A packet that fails any check is never applied, in whole or in part.

The descriptors of one channel are judged in ingress-time order, and two of them with the same ingress time in
the order feed A, feed B, recovery. Descriptors of different channels have no judging order between them. A
channel that waits for its own advance (a resync, a packet that would be held a window or more ahead of the
advance, or a fill or a second declaration behind a declaration that the advance has not yet issued) has its
descriptors set aside in a shared store, which holds 1,024 entries, or one per cell of the packet buffer when
that is fewer, and is replayed in order. A channel that has no descriptor set aside is judged meanwhile. A channel
that has one keeps setting its later descriptors aside until the store has replayed it, and this can take longer
than its own wait when the store's oldest entry belongs to a channel that is still waiting. Such a descriptor is
judged within ``2W + 8(Q + A) + 224`` cycles of the wait starting, where ``Q`` counts the descriptors set aside
ahead of it, ``A`` the declarations and resyncs made meanwhile, and ``W`` the advance positions that end first.
These are the positions of its own channel's advance, of the advances queued ahead of it, and of the advance of
every waiting channel that has a descriptor set aside ahead of it. A hole of a channel with descriptors set aside
is not declared by ``ptp_time`` until they have been judged, so its declaration can be late by the same time.

A descriptor that is set aside reveals its holes only when it is judged. A channel with descriptors set aside
therefore counts as having a gap open (see Staleness watchdog) from the ingress time of the first descriptor it
set aside since it last had none set aside, which is its oldest one. It stops counting after its last set-aside
descriptor has left the store, and never before the hole events of the descriptors judged ahead of that moment
have reached the watchdog. A descriptor that is dropped because the store is full is not set aside. The exact
edges are those of the set-aside records (see Set-aside records).

When the store is full, a descriptor that must be set aside is dropped and counted under NO_CELL of its line, and
its sequence is recovered like a lost packet. A feed A packet that is followed by a feed B packet of the same
channel and ingress time is set aside only while two entries are free, and is dropped in the same way otherwise.
The pair is therefore never split with the feed B packet dropped, and a declaration by the feed B packet's ingress
time (the third rule of Holes and gaps) is made only when that packet is kept.

Sequence numbers are compared as unsigned 64-bit numbers and never wrap. A packet with sequence 2^64 - 1 is never
applied or held: it is dropped and counted as a forward jump and records no claim, and ``E + 1024`` saturates at
2^64 - 1. A channel that reaches that sequence therefore continues only through a session change.

After reset every channel is unsynchronized and at epoch 0, and every line is down until it delivers a packet. The
first packet of the channel from feed A or feed B sets the channel's session and is applied, and ``E`` becomes its
sequence plus one. A later packet from feed A or feed B with sequence ``S`` and the channel's session is classified
against ``E``:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - ``S < E``
     - duplicate: dropped and counted, unless it is the next awaited sequence of one of the channel's open gaps,
       which it fills
   * - ``S = E``
     - applied, and ``E`` advances over every held successor, each applied in turn
   * - ``E < S < E + 1024``
     - held in the reorder window, or dropped as a duplicate when that sequence is already held
   * - ``S >= E + 1024``
     - forward jump: dropped, counted and recorded as the line's jump claim, unless it first declares the hole at
       ``E`` as a window overflow (see Holes and gaps) and is judged again
   * - other session
     - session change: dropped, counted and recorded as the line's session claim

Each feed line holds a jump claim and a session claim per channel. A forward jump is checked against and recorded in
the jump claims only, and a session change in the session claims only, so a forged jump of the old session never
replaces a line's session claim. A claim is made by the first such packet of its line and takes that packet's
sequence and ingress time. It also keeps its lowest packet, which is that first packet when the claim is made,
unless the claim replaces a contradicted claim and keeps its lowest packet (see below). A later packet of the same
kind and session on that line that lies exactly one below the claim moves the claim down to that packet's sequence.
A packet that lies further below a claim that is not contradicted, but less than 1,024 below it, leaves the claim
where it is and becomes its lowest packet when it lies below the lowest one so far and the claim's span allows it
(see below). A claim that moves down has a lowest packet at or below its new sequence. A claim that counts for the
watchdog keeps its ingress time when it moves or takes a lower packet, so its ageing and the gap it holds open are
never measured from later than its first packet, and a contradicted claim that moves counts again from that packet
(see below). Any other packet of the same kind and session on that line leaves a claim that is not contradicted as
it is. A packet of another session replaces it only when the claim is contradicted or was made more than the line
timeout before that packet. Otherwise the packet is dropped and counted and leaves the claim as it is, so a second
session change on a line within the line timeout of its first waits until that claim is accepted, cleared,
contradicted or old enough.

A jump claim whose sequence lies below ``E + 1024`` is no longer a jump. It is cleared when a feed packet of its
channel is judged, before that packet is tested against the claims. When only its lowest packet lies below
``E + 1024``, the lowest packet moves up to the claim at that moment. An accepted jump therefore never sets ``E``
below its value at the acceptance.

With each claim the arbiter records whether its line was level with ``E`` when the claim was made, and the claim's
run. A line is level when its highest packet of the current session since the channel's last resync is at least
``E - 1``, or when it has delivered none since then. Only packets of the current session below ``E + 1024`` count
toward that highest packet, so forward jumps and packets of another session never make a line level. A claim that
moves down keeps its level flag. The run counts sequences from the claim upward that the claiming line has
delivered without a gap. It is one when the claim is made, and grows by one when the line delivers the sequence
just above the run or when the claim moves down. Any other packet leaves it unchanged. A run of 3,072 sequences
stops growing, and a claim with such a run keeps it at 3,072 when it moves down. The claim's span counts the
sequences from its lowest packet to the top of its run, and never exceeds 3,072. The run takes precedence: when it
grows while the span is 3,072, the lowest packet moves up by one, and a lower packet that would make the span
longer than 3,072 does not become the lowest packet. A confirmation through a run therefore never makes a hole
larger than 4,096 packets.

A packet of the other feed line confirms a claim that is not contradicted (see below) when it is of the same kind
(a forward jump for a jump claim, a packet of the claimed session for a session claim), lies at or above the
claimed sequence and less than 1,024 above it, and one of the following holds:

- it carries the claimed sequence itself;
- the claim was made while its line was level, and the confirming line holds no claim of the same kind and
  session above the claimed sequence, contradicted or not;
- the confirming line holds a claim of the same kind and session at or below the claimed sequence, contradicted or
  not, whose run reaches the claimed sequence.

Every condition is tested against the claims as they stood before the confirming packet, after the jump claims that
this packet clears (see above), so that packet never counts as its own line's claim or as part of that claim's run.
A run reaches the claimed sequence when it covers every sequence from its own claim up to one below the claimed
sequence, which a claim at the claimed sequence always does. The channel then resyncs at the claim's lowest packet,
or, whenever the third case holds, even when the first or second also holds, at the lower of that lowest packet and
the lowest packet of the confirming line's own claim. When the confirming line holds a claim of the same kind and
session below the claimed sequence whose run does not reach it, the channel resyncs at the higher of that lower
claim's lowest packet and the confirmed claim's lowest packet. When the confirming line holds such a claim above the
claimed sequence, contradicted or not, whose lowest packet lies below the confirmed claim's, the channel resyncs at
that lowest packet. Whenever the resync point lies below the confirming packet, the hole from the resync point up to
that packet is declared at once. The line that revealed the hole can never declare it, the leading line's packets
lie above the highest sequence seen, and the leading line would otherwise run beyond the window.

A confirming packet that lies above the claimed sequence and inside the claiming line's run is dropped and counted
as a duplicate after the resync. The claiming line delivered that sequence first and its copy was dropped as a
claim packet, so the later copy on the other line is not applied in its place. The packet's sequence is revealed by
the next packet and recovered, or delivered again by the confirming line when it lags. A confirming packet at the
claimed sequence itself is judged again at the new ``E``, so it is applied, or queued behind the declared gap when
the resync point lies below it, and the claiming line's dropped copy of that sequence is not compared with it.

A packet below the other line's claim never confirms it. It is dropped and counted, and it can make, move or extend
its own line's claim, or become that claim's lowest packet. The resync point therefore goes below the confirmed
claim only to the lowest packet of one of the two lines' claims of that kind and session: the confirmed claim's
own, or the lower of the two lines' lowest packets when the confirming line's claim reaches it or lies above, and
the higher of the two when the confirming line's lower claim does not reach it. The third case covers a line that
lost the first packets of a new session or of a jump and claims above them, while the other line delivers them,
before or after that claim: the other line's own claim then lies at or below it, and its run reaches the first
line's claim. A claim that no packet can confirm under these rules is accepted by ageing (see below).

The rule gives up genuine packets, or applies a packet that only one line delivered, in the following cases.
The packets given up are neither applied nor requested, and the instruments that only they updated stay stale
after the resync until a quote or snapshot restores them.

- A packet that only one line delivered, below the resync point: a packet of the confirming line whose run does not
  reach the claimed sequence, because a sequence between them was missing on that line (lost on both lines, or
  delivered by the claiming line only below its claim), and a packet of the claiming line below the lowest
  packet of the confirming line's lower claim that does not reach it. This holds even when the confirming packet
  is also its own line's successor after the line timeout, whose acceptance would take the lower lowest packet,
  and when the claiming line's claim was contradicted and replaced, which keeps its lowest packet only when that
  line's replacing packet is judged before the other line's copy.
- A packet that a line delivered after its own claim, 1,024 or more below it or beyond the claim's span, and a
  lowest packet that the span or a jump claim's clear moved up past.
- The packets that only a contradicted claim's line delivered below it, when its line replaces it by a packet
  that does not keep its lowest packet: a packet 1,024 or more above or below the claim or beyond the span, a
  packet of another session, and any packet once the claim is older than the line timeout. For example, line B
  delivers n2, n3 and a late old packet, carries nothing of the channel for longer than the line timeout and then
  delivers n5, and line A, which lost n2 to n4, confirms B's claim at 5 with its own n5, so n2 and n3 are given
  up. A forged packet of one of these kinds on the claiming line does the same, and so does a forged old-session
  packet just above that line's highest one, which contradicts its genuine claim, followed by such a packet.
- At an acceptance whose resync point is the lower lowest packet of the other line's claim, a hole of more than
  4,096 packets resyncs the channel (cause 2) and gives up the whole hole, including the packets that the
  accepted claim's own lowest packet would have kept.
- A forged packet 1,024 or more above the first packets of a new session or of a jump, delivered ahead of them,
  makes its line's claim, and a confirmation there gives up every sequence below its lowest packet.
- A forged pair far above a claim that has aged accepts it beyond the window, and the resync of cause 2 that
  follows gives up the claim packets.
- A forged copy of the claimed sequence on the other line confirms the claim by the first case and is applied. So
  is a copy that the other line delivers after the resync of a sequence that the claiming line delivered first
  between the resync point and the top of its run, forged or not, because the claiming line's copies were dropped
  as claim packets.
- A forged packet below the true start that makes a line's claim, moves it down or becomes its lowest packet sets
  the resync point at a sequence that no line will deliver, when that claim sets the resync point. This happens when
  the other line confirms the claim (from above when the claim was made level), when its own line accepts it at a
  successor, when its run lends the resync point to the other line's claim, when it lies above a claim that the
  other line accepts or that its own line's packet confirms and lends its lowest packet, contradicted or not, and
  when its line's next genuine packet above it replaces it within the line timeout of its ingress time and keeps its
  lowest packet. A forged claim repeated within every line timeout keeps that last path open. The forged packet
  itself is never applied. The sequences from it up to the true start are requested and never answered. A gap fills
  only in order, so the genuine sequences of the same gap are given up as well, and the channel resyncs when the
  gap's retries run out. This happens ``GAP_TIMER + 1 µs + 4 x RETRY_TIMER`` after the hole's reveal (1.021 ms at
  the defaults), later by the time its declaration waits for descriptors set aside and the time its requests wait on
  ``m_rtx`` behind those of other gaps. The packets queued behind that gap are dropped by the resync.

A claim is also accepted without the other line. When the other line is down as a successor is judged, the claim is
accepted at the claiming line's 16th consecutive successor, where a successor lies one above that line's previous
packet of the claim. A jump claim is accepted in this way only while no packet of the channel is missing at ``E``
(the highest sequence seen is ``E - 1``). While one is missing, the count stays at 16 and the first successor judged
after the hole at ``E`` has been declared, which moves ``E`` past it, or filled accepts the claim, unless the claim
has been cleared meanwhile. This covers a window that overflows behind a loss when no gap slot is left for the
declaration that such an overflow makes (see Holes and gaps). Any other packet of the claim's kind and session on
that line, a lower one or a replay included, restarts the count and becomes the previous packet. A claim that
nothing contradicts is accepted at the claiming line's first successor that arrives after the line timeout, counted
from the claim's ingress time. A contradicted claim (see below) is accepted by neither rule. A packet that confirms
the other line's claim is not tested as an acceptance of its own line's claim, so that confirmation alone sets the
resync point. In both cases the accepting packet must not lie below the claim, and the channel resyncs at the
claim's lowest packet, or at the lower of that lowest packet and the lowest packet of the other line's claim of the
same kind and session, contradicted or not, when that claim lies above the accepted claim, or lies at or below it
and its run reaches it as in the third case of confirmation. A confirming line's claim above the confirmed one lends
its lowest packet in the same way. A forged packet far above the claim breaks the succession for one packet and
cannot be the accepting one, and a forged pair below the claim accepts nothing unless its first packet lies exactly
one below the claim and moves it. The hole from the resync point up to the accepting packet is declared at once
whenever the resync point lies below that packet (or the channel resyncs, cause 2, when the hole exceeds 4,096
packets). The accepting packet is then dropped and counted as a duplicate at the new ``E``, because only its own
line delivered it. It leaves the highest sequence seen below itself, so the line's next packet reveals the accepting
packet's sequence as a hole of its own, and it is recovered like any missing packet. A forged packet at the claiming
line's next sequence can therefore trigger the acceptance but is never applied.

A claim counts for the watchdog from the moment it is made until it is accepted, cleared or quiet, and the channel
counts as having a gap open since the ingress time of the claim that counts and was made first, or has none when
no claim counts. A contradicted claim is quiet. Claims of a line that has carried no packet of the channel for the
line timeout are quieted by the next packet of the other feed line that the arbiter judges on the channel. They
still stand and can be confirmed, accepted or cleared as before. A claim made in a quiet claim's place counts, and
so does a contradicted claim that its line renews (see below). A forged claim on a line that stops carrying the
channel therefore holds it as gapped for no longer than the line timeout and the wait for the other line's next
packet of the channel.

A line's claims are contradicted, both at once, only by a packet of the current session below ``E + 1024`` that the
claiming line itself delivers and whose sequence is above every earlier such packet of that line since the channel's
last resync. Packets of the other line never contradict it, so a line that lags by up to the skew keeps delivering
the old stream without hiding the change. A contradicted claim is not cleared, and it is quiet. It is never
confirmed by the other line and never accepted by ageing or by the successor count, but it still lends its run to
its own line's packets under the third case of confirmation. The claiming line's next packet of the claim's kind
that does not confirm a claim of the other line decides what becomes of it. A packet of the claim's session that
lies just above the run, exactly one below the claim, or further below it where it becomes the lowest packet by the
rules above, renews it: the claim counts again as if that packet had made it, so it takes the packet's ingress time,
restarts its successor count at that packet and becomes the newest claim in the order in which claims were made,
while it keeps its sequence (or moves down by one), its level flag, its lowest packet (or takes the renewing packet
as that) and its run, which grows by one when the packet lies just above the run or one below the claim. Any other
packet of the claim's kind, of its session or of another, replaces it at once as if no claim stood, with one
exception. When that packet is of the claim's session, lies above the contradicted claim's lowest packet and less
than 1,024 above or below the claim (inside the run, between the lowest packet and the claim, or above the run), and
arrives no later than the line timeout after the contradicted claim's ingress time (the time it was made or last
renewed), the new claim keeps the contradicted claim's lowest packet as its own, provided the span from that lowest
packet to the new claim is at most 3,072. The new claim is otherwise made as if no claim stood (its own sequence,
ingress time and level flag, a run of one and a new successor count), so it counts for the watchdog, can be
confirmed and ages as a new claim. The packets that only the contradicted claim's line delivered below it then still
set the resync point. A forged claim on the lagging line is contradicted by that line's next genuine packet, even
though that packet lies below ``E``, so it no longer holds the channel gapped, is never confirmed or accepted by
ageing, and gives way to that line's next claim. Once the line timeout has passed, that claim keeps nothing of the
forged one. A replayed old packet lies below the line's highest sequence and contradicts nothing, so replays cannot
keep a claim from ageing.

An accepted jump resyncs the channel at its resync point: the epoch advances, the held packets are dropped, and a
confirming packet is judged again in the new epoch. The claim packets that were dropped are recovered like any
other missing packets. The sequences from the resync point up to the accepting packet form a hole revealed at the
accepting packet's ingress time, which is filled or declared by the rules of Holes and gaps. That hole is declared
at once whenever it is not empty (see above), so that the accepting packet can be judged at the new ``E`` (or the
channel resyncs again, cause 2, when the hole exceeds 4,096 packets). An accepted session claim resyncs the channel
to the new session in the same way. The claim packets that were dropped and every other new-session packet that
either line delivered at or above the resync point are then applied, or requested and recovered. Every hole record
of the old session is removed, a gap of the old session still being recovered is cancelled, and a later
retransmission of the old session is dropped and counted. If every live feed line delivers only packets below ``E``
for the line timeout, the channel resyncs to the lowest of them.

Every resync of the arbiter clears the jump claims of both lines. It clears the session claims only when it
changes the session, which is at an accepted session claim. An accepted jump, a 33rd hole record, a claim range
above 4,096 packets and lines below ``E`` leave them standing, because the other line may have lost new-session
packets that only the claiming line delivered, and these are requested and recovered only if that claim is still
there to be accepted. The resyncs of gap recovery and of the watermark change no claim.

A packet from the recovery line is used only as the next awaited sequence of an open gap of its channel. Every
other recovery packet is dropped and counted.

Holes and gaps
~~~~~~~~~~~~~~

A hole is revealed when a packet arrives beyond the highest sequence seen plus one. A packet dropped as a
forward jump or a session change does not raise the highest sequence seen. Its reveal time is the
revealing packet's ingress time. The block keeps at least 32 hole records per channel, and a channel that needs
another resyncs. A record is split when the other line fills a sequence inside it, so a record always covers
missing sequences only.

The hole at ``E`` is declared a gap in any of these cases:

- the other feed line (not the one whose packet revealed the hole) delivers a packet of the current session whose
  sequence is above the hole's last sequence and at or below the highest sequence seen, whatever its ingress time,
  while a gap slot is left for the declaration (see below);
- either feed line delivers a packet of the current session at or beyond ``E + 1024`` (a forward jump) whose
  sequence is less than 1,024 above the next sequence above the highest seen, so that it would lie in the window
  with ``E`` there, while a gap slot is left for the declaration. The window then overflows behind the hole, and
  the packet is judged again after the declaration, so a loss is not taken for a jump while its timer runs. The
  gap's first request still falls due at the hole's reveal time plus ``GAP_TIMER`` plus 1 µs;
- the other feed line delivers a packet whose ingress time is later than the reveal time plus ``GAP_TIMER``
  (20 µs by default), and the declaration then takes effect before any packet of that ingress time is judged;
- ``ptp_time`` passes the reveal time plus ``GAP_TIMER`` plus 1 µs, whatever the other line's state, which bounds
  the loss when the other line has stopped but is not yet down. The holes are scanned one channel per cycle.
  When no advance of the channel is queued or running, nothing of the channel is set aside and the sequencer is
  otherwise idle, gap recovery accepts the declaration within 42 cycles after ``ptp_time`` passes the reveal time
  plus ``GAP_TIMER`` plus 1,040 ns, and the gap's first request leaves within the bound given under
  Retransmission requests. When an advance of the channel is queued or running, the declaration is issued by that
  advance in sequence order, after the moves of the held packets below the hole, so it also waits for every
  advance queued ahead of it;
- a claim is accepted with its resync point below the accepting packet (see Feed sequencing).

A packet above the highest sequence seen, a forward jump and sequence 2^64 - 1 never declare a hole by the first
rule, and sequence 2^64 - 1 never declares one by the second. A gap slot is left for a declaration by the first two
rules when the free gap slots, each counted only while the
packet buffer also has an idle gap list for it, outnumber the declarations already made and not yet taken by gap
recovery. Otherwise the declaration is not made and the hole waits for the other rules, so that a forged packet
below the highest sequence seen cannot resync the channel for want of a slot. After a declaration the next hole
at ``E`` is tested by the same rules. A declared gap takes one of 8 gap slots and asks for its missing packets on
``m_rtx`` (see Retransmission requests). ``E`` then moves past the gap, and the packets behind it wait for the gap
to be filled before they are applied. A packet joins a gap only when its sequence equals the gap's next awaited
sequence and is not beyond the gap's last sequence. A gap's packets are applied only when no queued packet of the
channel lies before the gap's first sequence, so the applied stream stays in order.

The arbiter sees the slots of gap recovery with a delay, so its count can be lower than the slots free at that
moment, never higher. With edges counted as under Line state, the arbiter issues descriptors at odd edges only, at
most one every two edges. For the descriptor issued at edge ``J`` it counts the slots that were free after edge
``J - 3``, less every declaration it has made that gap recovery had not taken by edge ``J - 3``. Its own
declarations therefore count at once. A declaration that opens a gap is taken at the edge at which its event 0x07
is reported, stamped at the edge after. The descriptor of a frame whose last beat was taken at edge ``B`` is
issued at the first odd edge at or after ``B + 8`` when nothing of its channel is set aside, nothing waits ahead
of it in the arbiter's intake, no declaration by the timer rules takes that edge and the arbiter's output to gap
recovery has room.

A slot is freed at the edge ``X`` at which gap recovery completes or cancels its gap. A completion is reported as
event 0x08 at edge ``X`` itself and stamped ``ptp(X + 1)``. The sequencer's events are observed on the nets
``seq_evt_valid``, ``seq_evt_code`` and ``seq_evt_data`` of ``aw_ptr_top`` (bit 2 and its fields carry the gap
events 0x07 and 0x08), and an event reported at edge ``X`` is presented there in the cycle after edge ``X``. The
completion's slot therefore counts for the descriptors issued at edge
``X + 3`` or later, the second edge after the stamp. A resync frees the slots of its channel one per edge and is
itself made at a later edge ``R``, where it reports event 0x04, stamped ``ptp(R + 1)``. Its ``n`` slots are freed
at edges ``R - n`` to ``R - 1`` when neither the packet buffer nor the watchdog holds gap recovery back, and by
edge ``R - 1`` in every case. A slot is also counted only while an idle gap list of the packet buffer is left for
it, and the buffer reports its idle lists later than gap recovery frees the slots. The lists limit the count only
while more than eight of the sixteen gap lists are busy with gaps that no longer hold a slot.

Resync
~~~~~~

A channel resyncs when its retries are exhausted, a gap is larger than 4,096 packets or finds no free slot (a slot
counts as free only while the packet buffer also has an idle gap list for it, and only a declaration by the timer
rules or by an accepted claim can find none), it needs a 33rd hole record, a claim is accepted, or the packet
buffer's watermark stands. The watermark stands while at least seven eighths of the cells are in use (224 of 256,
3,584 of 4,096). While it stands, the channel with the oldest declared gap resyncs, one resync at a time, the next
once the cells freed by the last have been returned, and a gap declared while it stands is resynced in turn. Every
resync cancels the channel's gaps, drops its queued and gap packets, advances its epoch by one (modulo 16), raises
``IRQ_STATUS.RESYNC`` and logs an event. Later packets carry the new epoch. What happens to ``E`` and the held
packets depends on the cause:

.. list-table::
   :header-rows: 1

   * - Cause
     - ``E``
     - Held packets
   * - retries exhausted, watermark
     - kept
     - kept
   * - gap too large, no free gap slot
     - moves past the hole
     - kept
   * - 33rd hole record
     - the revealing packet's sequence
     - dropped
   * - accepted jump or session claim
     - the resync point of the claim (see Feed sequencing)
     - dropped
   * - lines below ``E``
     - the lowest sequence delivered below ``E``
     - dropped

The highest sequence seen becomes the new ``E`` minus one wherever ``E`` is set. A resync that sets ``E`` below
its old value (a session claim, or lines below ``E``) removes every watchdog hole record of the channel, its
overflow mark and its claim, because the records above the new ``E`` belong to a stream that will not be filled
again. The watch for lines below ``E`` ends at any packet of the current session at or above ``E``.

A channel's epoch may advance only while fewer than 15 advances have been made since the start of the last
completed table sweep pass. The sweep visits every table entry and marks stale every entry whose epoch lags its
channel's. So an entry can never show a current epoch after 16 advances. A resync that must wait for a sweep pass
does everything else at once and keeps its channel dark, so orders for its instruments are rejected STALE, until
its epoch advances.

The sweep has at least one table read slot in every 16 cycles, whatever the feed, order and APB load. A pass
therefore ends within ``16 x N_INST`` cycles of the previous one (262,144 cycles, or 671 µs, at 16,384 entries),
and the first pass within ``16 x N_INST + 7`` cycles of the end of initialization. An advance that has to wait is
made at most 14 cycles after the second pass that ends after the resync asked for it, which is within
``32 x N_INST + 14`` cycles (1.34 ms at 16,384 entries).

Recovery limits
~~~~~~~~~~~~~~~

A loss on both feed lines of ``k`` consecutive packets is declared when the other line delivers its first packet
above the loss, so the window does not limit it while ``k`` is below 1,024. A packet of the leading line that would
fall beyond the window meanwhile declares the hole at once (see Holes and gaps). Only when no gap slot is left is
it dropped as a forward jump, and the lagging line's copy of it is then applied after the declaration. A loss of
1,024 packets or more is confirmed as a jump by both lines and resyncs the channel, so a loss on both lines never
makes a gap larger than 4,096 packets. Resync cause 2 follows only a claim accepted by ageing or by the successor
count at a packet of the claiming line more than 4,096 beyond its resync point.

A gapped channel's later packets also wait in the packet buffer. When one channel carries a full line, the buffer
reaches seven eighths of 4,096 cells about 73 µs after the gap. The first request leaves 21 µs after the reveal, so
with a round trip of 50 µs only about 117 minimum-size packets can be merged before the watermark resyncs the
channel, and a retry at 250 µs is reached only on a channel below about a quarter of line rate. Other channels keep
draining meanwhile.

Descriptors set aside for their channel's advance (see Feed sequencing) keep their cells, and these count toward
the watermark like every other cell in use. With 4,096 cells the store holds at most a quarter of them. With
fewer than 1,024 cells it can hold every cell, so a long advance while all three lines carry its channel can by
itself take the buffer past seven eighths, and the watermark then resyncs the channel with the oldest declared gap,
which need not be the waiting one.

Instrument table
----------------

Each instrument entry is 160 bits. Software configures an entry (channel and class) through ``INST_CMD``. The
feed writes its quote and status.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - configured
   * - 1
     - halted
   * - 2
     - quote valid: both prices and both quantities non-zero and bid price below ask price
   * - 3
     - stale: written with an epoch that lagged the channel's
   * - 7:4
     - epoch of the last quote or snapshot
   * - 12:8
     - channel
   * - 15:13
     - class
   * - 31:16
     - zero
   * - 63:32
     - bid price
   * - 95:64
     - ask price
   * - 127:96
     - collar band low
   * - 159:128
     - collar band high

A quote, status or snapshot whose instrument id is at or above ``N_INST``, whose entry is not configured, or
whose entry's channel differs from the packet's channel is unknown. It is dropped and counted. A heartbeat
names no instrument and is never unknown. A quote or snapshot sets the bid and ask
prices, the quote-valid flag and the band, sets the entry's epoch to the packet's, and sets the stale flag when
the packet's epoch differs from its channel's current epoch (clearing it otherwise). The band is computed from
the midpoint ``mid = (bid + ask) >> 1`` and the class's band fraction ``f`` (``CLASS_BAND``, in units of
1/65,536): ``band = (mid * f) >> 16``, ``low = max(mid - band, 0)``, ``high = min(mid + band, 2^32 - 1)``.
A quote, status or snapshot sets the halted flag when its trading status is 1 and clears it when it is 0, so a
quote after a resync restores the status and the prices together. A message with any other trading status never
reaches the table, because the receiver drops its whole frame as malformed (MSG). A heartbeat keeps the channel
alive and writes nothing.

Feed commit interface
~~~~~~~~~~~~~~~~~~~~~

The applied message stream is observed at the table's commit interface, signals ``tbl_cm_*`` of the instance
``u_inst_tbl``. It carries one record per table operation in application order: a record per message of every
applied packet, or one record of op NONE for a packet without messages. Its fields are ``chan``, ``seq``,
``epoch``, ``inst`` (the raw 16-bit id), ``op`` (0 NONE, 1 QUOTE, 2 STATUS, 3 SNAPSHOT, 4 HEARTBEAT),
``unknown`` and ``last`` (set on the last record of each packet). A NONE record carries zero in ``inst`` and
``unknown``. The record of an operation that writes the
table at edge ``W`` is presented in the cycle after edge ``W``.

Orders
------

An order is exactly 8 beats (64 bytes). ``tuser[5:0]`` on the last beat is the session.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0
     - 1
     - type: 1 new, 2 cancel, 3 replace
   * - 1
     - 1
     - length, must be 64
   * - 2
     - 1
     - side: 0 buy, 1 sell
   * - 3
     - 1
     - reserved, must be 0
   * - 4
     - 4
     - instrument id
   * - 8
     - 8
     - client order id
   * - 16
     - 8
     - original client order id (cancel and replace)
   * - 24
     - 4
     - limit price
   * - 28
     - 4
     - quantity
   * - 32
     - 32
     - ignored

An order is malformed when it is not exactly 8 beats, a beat's ``tkeep`` is not 0xFF, the type is not 1 to 3,
the length is not 64, the side is above 1, byte 3 is not zero, the instrument id is at or above ``N_INST``, or a
new or replace order has a zero price or quantity. A frame longer than 8 beats is taken to its ``tlast`` and
rejected 16 cycles after it.

A well-formed order takes 8 cycles, so well-formed orders are at least 8 cycles apart. After a frame that is not
exactly 8 beats, ``tready`` is held low for 7 cycles after its last beat. A well-formed order is answered exactly
16 cycles after its last beat. A frame whose last beat follows the previous frame's last beat by fewer than 8
cycles breaks the sender's one-order-per-8-cycles contract, and is answered in order as soon as its output allows,
16 cycles or more after its last beat. Every other frame is answered at exactly 16 cycles. ``tready`` also drops
while the output FIFOs could not take every order in flight, and for one 8-cycle slot when a mass-cancel must be
sent, and from then on until it is sent if that slot passes without it. ``tready`` is the only throttle on orders.

Decision
~~~~~~~~

Every order produces exactly one message: the accepted order on ``m_me`` or a reject on ``m_ses``. Nothing is
dropped or reordered on either output. The reject reason is the lowest-numbered check that fails:

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Fails when
   * - 0x01
     - MALFORMED
     - the frame or a field is malformed
   * - 0x02
     - SESSION
     - the session is not enabled in ``SESS_MAP``
   * - 0x03
     - KILLED
     - a latched kill covers the order: global, its client, its instrument's channel, or its instrument
   * - 0x04
     - UNKNOWN
     - the instrument entry is not configured
   * - 0x05
     - HALTED
     - the instrument is halted
   * - 0x06
     - QUOTE
     - the quote is not valid (crossed, locked or zero)
   * - 0x07
     - EPOCH
     - the entry's epoch differs from its channel's, or the entry is stale
   * - 0x08
     - STALE
     - the channel is dark, or has a gap open for at least the class's ``CLASS_THRESH``
   * - 0x09
     - COLLAR
     - the limit price is outside [band low, band high]
   * - 0x0A
     - MAX_QTY
     - the quantity is above the class's ``MAX_QTY``
   * - 0x0B
     - RATE
     - the client's token bucket is empty
   * - 0x0C
     - EXPOSURE
     - the reservation would take the client's open exposure above its limit

A cancel is checked for MALFORMED, SESSION and KILLED only. The channel scope of a kill covers an order whose
instrument entry is configured on that channel. An order for an unconfigured instrument is covered only by the
global, client and instrument scopes. A replace is checked like a new order. Only an
accepted order reserves exposure and consumes a token.

Decision timing
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Edge
     - Event
   * - 0
     - the order's last beat transfers
   * - 4
     - sample point: the table entry, the channel epochs, the watchdog state and ``ptp_time`` are all taken
       here. A feed write at edge 4 or earlier is visible, a later one is not; on the commit interface these are
       the records presented in cycles up to and including the one ending at edge 5.
   * - 12
     - decision point: kills, the token bucket and exposure are taken here. A kill written by an APB access that
       completes at edge ``P`` covers every order whose decision point is ``P + 2`` or later and no earlier one.
   * - 16
     - the first output beat is valid in the cycle that ends at edge 16, and transfers there when the output is
       ready

The latency is exactly 16 cycles on every order while the outputs are ready, under any feed, recovery and
execution-report load. Under back-pressure, output FIFOs hold the messages in order.

Output messages
~~~~~~~~~~~~~~~

An accepted order on ``m_me`` is 8 beats.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0
     - 1
     - order type (1, 2 or 3)
   * - 1
     - 1
     - length, 64
   * - 2
     - 1
     - side
   * - 3
     - 1
     - session
   * - 4
     - 4
     - instrument id
   * - 8
     - 8
     - client order id
   * - 16
     - 8
     - original client order id, copied from the order for every type
   * - 24
     - 4
     - limit price
   * - 28
     - 4
     - quantity
   * - 32
     - 1
     - client
   * - 33
     - 7
     - zero
   * - 40
     - 8
     - decision time, ``ptp_time`` at edge 4
   * - 48
     - 8
     - notional, price times quantity (zero for a cancel)
   * - 56
     - 8
     - zero

A mass-cancel on ``m_me`` is 8 beats: byte 0 type 0x10, byte 1 length 64, byte 2 scope (0 global, 1 client,
2 channel, 3 instrument), byte 3 cause (1 APB, 2 pin 0, 3 pin 1, 4 all lines down, 5 reject rate, 6 reset),
bytes 4 to 7 target (client, channel or instrument number, zero for global), bytes 8 to 15 the kill time
(``ptp_time`` when the kill latched), and zero to the end. A mass-cancel follows every order accepted with a
decision point before its kill latched. Its place relative to orders decided at or after that point is free.

A reject on ``m_ses`` is 4 beats, with ``tuser`` set to the order's session on every beat (zero on the abort
frame): byte 0 type 0x20,
byte 1 length 32, byte 2 reason code, byte 3 the order's type byte as received, bytes 4 to 7 the instrument id
as received, bytes 8 to 15 the client order id as received, bytes 16 to 23 the decision time, and zero to the
end. Bytes as received are copied from ``tdata`` whatever their ``tkeep`` bit, and are zero where no beat was
received.

Every output message has ``tkeep`` = 0xFF on every beat and ``tlast`` on its last beat.

Execution reports
-----------------

An execution report is 4 beats: byte 0 type 0x30, byte 1 length 32, byte 2 client, bytes 3 to 7 zero, bytes 8
to 15 the exposure to release, bytes 16 to 23 the report id, bytes 24 to 31 ignored. A report is malformed when
it is not exactly 4 beats, a beat's ``tkeep`` is not 0xFF, the type is not 0x30, the length is not 32, the
client is above 63, or a byte from 3 to 7 is not zero. A malformed report is not applied, and is counted in
counter 61 and logged (event 0x09, reason 1). A report whose amount is larger than the client's open exposure is
not applied either, and is counted and logged (reason 2), so exposure never goes negative.

A report whose last beat transfers at edge ``R`` is applied at edge ``R + 6``. An order whose decision point is
``R + 6`` or later sees the release, and an earlier one does not. A release and a reservation of one client at
the same edge are applied release first. Well-formed reports arrive at most one per 4 cycles, and
``s_exe_tready`` is high whenever the block is initialized.

Retransmission requests
-----------------------

A request on ``m_rtx`` is a 60-byte frame (8 beats, last ``tkeep`` 0x0F): Ethernet with addresses from
registers and ethertype 0x0800, IPv4 (IHL 5, total length 44, DF set, TTL 64, protocol 17, computed header
checksum, addresses from registers), UDP (ports from registers, length 24, checksum zero), and a 16-byte payload
laid out like a packet header: version 1, channel, packet count, session and first sequence, then two bytes of
padding.

A declared gap's first request falls due at the hole's reveal time plus ``GAP_TIMER`` plus 1 µs. It is sent when
``ptp_time`` reaches that time, or at once when the time has already passed as the gap opens. It asks for the part
of the gap still missing then, from the gap's next awaited sequence to its last. A gap that is complete or
cancelled before its first request falls due sends none, so a packet that was only reordered fills its gap without
a request, and a fill whose ingress time is at or before the reveal time plus ``GAP_TIMER`` always comes first.
Retries count from the requests as they leave. When the gap is not complete ``RETRY_TIMER`` (250 µs by default)
after the first beat of a request has been taken on ``m_rtx``, the remaining range is requested again, at most
three times. A gap still open ``RETRY_TIMER`` after its third retry resyncs the channel. No retry falls due before
the first request has left, so while ``m_rtx`` is held a gap waits without retries and without a retry resync.

The first beat of a first request leaves within 16 cycles of the later of its due time and the cycle in which
gap recovery accepts the declaration, while ``m_rtx_tready`` is high and no other request is being sent. Owed
requests are sent oldest gap first. A request that has not started when its gap completes or is cancelled is
dropped.

A gap declared by ``ptp_time`` (the fourth rule of Holes and gaps) on a channel with no advance queued or running,
nothing of the channel set aside and the sequencer otherwise idle has the first beat of its first request on
``m_rtx`` within 49 cycles after ``ptp_time`` passes the reveal time plus ``GAP_TIMER`` plus 1,040 ns, while
``m_rtx_tready`` is high. Each request frame that ends on ``m_rtx`` in that time adds 9 cycles, the frame's 8
beats and the cycle in which the next request is taken. ``make test T=feed_seq_declare_due`` measures this bound
and the 42 cycles of Holes and gaps over every phase of the scan, and ``feed_seq_claim_rv4_due`` checks this bound
for 8 channels declared together. A gap whose channel has an advance queued or running waits for that advance and
for those ahead of it, so the bound does not apply to it.

Kill
----

The kill state has a global bit, 64 client bits, 32 channel bits and one bit per instrument. A kill latches.
Sources are:

- an APB write to ``KILL_CMD`` naming a scope and target;
- ``kill_pin[i]`` high, mapped by ``PIN_MAP[i]`` to a scope and target (global by default). The pin latches
  the kill its map names when it rises, when initialization ends with the pin high, and when a write to
  ``PIN_MAP[i]`` names another kill while the pin stays high. A pin must stay high for at least two ``clk``
  periods to be sure to latch. A shorter pulse may latch nothing, and so may a pin that rises and falls again
  during reset or initialization, a time that the reset kill covers;
- both feed lines down (global, cause 4) while ``KILL_AUTO[0]`` is set, and a client's reject rate over its
  threshold (client scope, cause 5), described under Credit and rate;
- leaving initialization (global, cause ``RESET``).

Each new latch produces exactly one mass-cancel on ``m_me`` and sets ``IRQ_STATUS.KILL``, so ``IRQ_STATUS`` reads 1
(KILL) once initialization has ended. A kill that is already latched produces no second mass-cancel when its source
fires again. A target outside its scope's range (a client above 63, a channel above 31, an instrument at or above
``N_INST``) latches nothing. A write to ``KILL_CMD`` or ``REARM`` waits in ``pready`` while the kill controller
cannot take it, so no kill or rearm is ever lost under back-pressure. It waits while the queue of mass-cancels is
nearly full, while more than three instrument map updates are pending, while a pin has two kill records waiting for
room in the mass-cancel queue, while one source (the APB writes, pin 0 or pin 1) has two instrument kills waiting
for that room or still pending as map updates, and while a client's reject-rate cause is being decided. A write to
``PIN0_MAP`` or ``PIN1_MAP`` waits in ``pready`` only for the map updates, the pins' kill records and the pins' own
instrument kills. The first four cases arise only while ``m_me`` holds back mass-cancels or instrument kills are
still being applied, and they end once these drain. A pin never waits to latch, whatever ``m_me`` and the queues
hold.

A kill is rearmed by two consecutive APB writes to ``REARM``, with no other APB write between them, naming the
same scope and target. A write refused for its ``pstrb`` does not count as a write between them. The second write
clears the kill when the kill is latched and its cause was absent at both writes. Otherwise the rearm is refused,
counted and logged, so a rearm of a kill that is not latched is refused too. A write to ``REARM`` that does not
complete a pair starts a new pair and is neither counted nor logged. After a pair, the next write starts a new
one. A rearm accepted at APB edge ``P`` clears the kill for decision points at ``P + 2`` or later. A pin's kill
latches within 3 to 7 edges of the pin rising, because the pin is asynchronous and passes a two-flop synchronizer,
and within 4 edges of the end of initialization or of the ``PIN_MAP`` write completing at APB edge ``P`` (by
``P + 4``) in the other two cases. A pin's cause is present while the synchronized pin is high and its ``PIN_MAP``
names the scope and target being rearmed. The all-lines-down cause of the global scope is present while
``KILL_AUTO[0]`` is set and feed lines A and B are both down, so software enables the trigger once a feed line is
up. The reject-rate cause of a client is present while ``REJECT_RATE[c]`` is not zero and its reject level, leaked
to ``ptp_time`` at the write's edge, is above its bucket size. An APB or reset kill has no lasting cause.

The all-lines-down kill latches when feed lines A and B are both down after at least one of them was up since
reset, while ``KILL_AUTO[0]`` is set. The recovery line takes no part in it. With edges counted as under Line
state, it latches at edge ``k + 2``, where ``k`` is the edge at which the second of the two lines goes down, or
the APB edge at which a write that sets ``KILL_AUTO[0]`` completes while both lines are already down in that
way. ``STATUS[1]`` then reads 1 and every order with a decision point at ``k + 3`` or later is killed. When the
global kill was not latched before, the kill time in the mass-cancel is ``ptp(k + 2)``, and event 0x01 is
reported at edge ``k + 3`` and stamped ``ptp(k + 4)``, one cycle later for each other kill event waiting to be
logged ahead of it. While the event or mass-cancel of an earlier all-lines-down kill is still waiting, the
latch is held back until both have left.

Staleness watchdog
------------------

A channel is dark at an order's sample point when no packet of the channel that passed the receiver checks of feed
line A or B has an ingress time less than ``LINE_TIMEOUT`` before ``ptp_time`` there. The receiver's result is
registered 6 edges after the last beat, so a packet counts from the sample point 7 edges after its last beat. Every
channel starts dark after reset. An order for an instrument on a dark channel is rejected STALE.

A channel has a gap open from the reveal time of its oldest open hole. A hole closes when the table has committed
the sequence just before the channel's next open hole, or the highest sequence seen when there is none, as that was
when the hole was filled. A resync removes only the holes below the ``E`` from which the new epoch continues. A
claim counts as a hole opened at the claim's ingress time while it counts for the watchdog, which is until it is
accepted, cleared, contradicted or quieted by its line's silence (see Feed sequencing). While several claims count,
the one made first counts, and when it stops counting the next one's time takes its place. A channel that has
descriptors set aside counts in the same way from the ingress time of the first of them (see Feed sequencing). The
open time of a channel is the oldest of its oldest open hole, its claim and its set-aside time.

The watchdog keeps 32 hole records per channel. A hole that finds every record of its channel in use is not
recorded. Instead the channel's overflow mark takes that hole's reveal time, unless it is already set, and the
highest sequence seen, and every later hole while the mark is set moves the mark's sequence up the same way. The
channel then counts as having a gap open since the mark's time until the table commits the mark's sequence or a
resync removes it. Each hole that is not recorded adds one to ``WD_OVERFLOW`` and logs event 0x0B.

Hole events have no back-pressure, and none is dropped. While the watchdog's event queue is full or a merged entry
waits for it, the hole events of a channel are merged into one entry, and the channel's later events join that
entry until it has entered the queue. The queue holds 16 events. The watchdog takes at most one event of a channel
every three cycles, and while the queue holds eight or more it takes at least one every three cycles, whatever
their channels. Hole events (codes 1 to 3 at the watchdog's hole event input) that arrive at least three cycles
apart are therefore never merged. The events of a channel that come faster than one every three cycles for long
enough fill the queue and are merged, as they are on one channel at the arbiter's full rate (one descriptor every
two cycles) when every packet reveals or fills a hole. Applying a merged entry drops every hole record of its
channel and sets the overflow mark. The mark's time is the reveal time of the channel's lowest hole, or when no
hole is recorded the reveal time of the first merged hole (or the first merged event's time), unless the mark is
already set with an older time. The mark's sequence is the highest sequence seen by the last merged open or fill.
While a mark set this way stands, every fill also moves the mark's sequence up to the fill's highest sequence
seen. A merged run of resyncs alone is applied as its last resync. Each merged entry adds one to ``WD_OVERFLOW``
and logs event 0x0B. Every hole, merged or not, is shown in ``wd_open`` and ``wd_since`` within 1,000 ns of its
event.

An order is rejected STALE when, at its sample point, ``ptp_time`` minus the open time of its channel is at least
the class threshold. Thresholds below 1,000 ns act as 1,000 ns.

Every age is an unsigned difference of ``ptp_time`` values. A step of ``ptp_time`` backward, or forward by more
than ``LINE_TIMEOUT``, therefore makes the lines look silent and the channels dark until packets arrive again, so
the block errs toward blocking, and with ``KILL_AUTO[0]`` set toward the all-lines-down kill.

Set-aside records
~~~~~~~~~~~~~~~~~

Which descriptors the sequencer sets aside depends on its internal timing, so the set-aside state of each channel
is observed at the watchdog's hole event input. These are the nets ``seq_hole_valid``, ``seq_hole_code``,
``seq_hole_chan`` and ``seq_hole_time`` of ``aw_ptr_top`` that enter the instance ``u_stale_wd``. A record is
presented in every cycle in which ``seq_hole_valid`` is high, and two codes are set-aside records:

.. list-table::
   :header-rows: 1

   * - Code
     - Record
     - Fields
   * - 6
     - open: the channel set a descriptor aside while it had none set aside
     - ``seq_hole_chan``; ``seq_hole_time`` is that descriptor's ingress time
   * - 7
     - clear: the channel's last set-aside descriptor has left the store
     - ``seq_hole_chan``; ``seq_hole_time`` carries no meaning

Codes 1 to 5 on the same nets are the hole, resync and claim events from which the watchdog keeps its records. The
records of one channel alternate, starting with an open. When a channel sets a descriptor aside again before its
clear record has been presented, the sequencer presents neither record, so the channel keeps its earlier time.

For a record presented in the cycle ending at edge ``R``:

- An open record makes its channel count as set aside, from the record's time, for every order whose sample point
  is at edge ``R - 2`` or later. If the channel already counts because its clear has not yet taken effect, the
  record voids that clear and the channel keeps its earlier time.
- A clear record ends the count for every order whose sample point is at edge ``R + 256`` or later, unless an
  open record of the channel is presented in a cycle ending at edge ``R + 258`` or earlier, which voids the
  clear. The delay lets the hole events of the descriptors judged before the clear take effect first, however
  long they wait in the watchdog's event queue.

The sequencer presents an open record within 64 cycles of setting its descriptor aside, and a descriptor is set
aside once it reaches the head of the intake. An open record is therefore less than a threshold old when it
counts, unless the packet buffer has held the list port back, which delays the records in the same way as the
hole events of every descriptor waiting in the intake. No decision then depends on the exact edge at which an
open takes effect, so a model may count it from the record on. Set-aside records never enter the watchdog's event
queue, are never merged and add nothing to ``WD_OVERFLOW``.

Contention
----------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a feed write and an order read of one table entry at the same edge
     - the order sees the written value
   * - an APB table command and feed updates
     - the command travels through the feed pipeline between updates; their order is free, and each is whole
   * - a kill and an order's decision point
     - a kill written at APB edge ``P`` covers decision points at ``P + 2`` or later
   * - a mass-cancel and accepted orders on ``m_me``
     - the mass-cancel follows every order accepted before its kill latched; the order among later ones is free
   * - an execution-report release and an order reservation of one client in one cycle
     - the release is applied before the reservation is checked
   * - events of one cycle for the event ring
     - all are logged, in a fixed order; a lost event is counted
   * - several counter increments in one cycle
     - every increment counts

Registers
---------

The APB4 interface is 32-bit with a 16-bit byte address. A write whose ``pstrb`` is not 0xF completes with
``pslverr`` high and changes nothing, whatever the address. Reads ignore ``pstrb``. An access to an unmapped
address completes with ``pslverr`` high and reads zero. A write to a read-only register is ignored without
error. A read of a write-only register returns zero without error.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x41575054
     - block identifier
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     - version
   * - 0x0008
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] global kill, [2] buffer watermark, [6:4] line up (A, B, recovery)
   * - 0x000C
     - PARAMS
     - RO
     -
     - [7:0] log2 ``N_INST``, [15:8] log2 ``BUF_CELLS``
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] KILL, [1] RESYNC, [2] LINE_DOWN. A bit that an event sets in the cycle of a write that clears it
       stays set.
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits
   * - 0x0020
     - LINE_TIMEOUT
     - RW
     - 1,000,000
     - line silence timeout, ns
   * - 0x0024
     - GAP_TIMER
     - RW
     - 20,000
     - gap timer, ns
   * - 0x0028
     - RETRY_TIMER
     - RW
     - 250,000
     - request retry timer, ns
   * - 0x002C
     - BUF_USED
     - RO
     - 0
     - packet buffer cells taken from the free list, including the one cell each receiver holds ahead of need
       once initialized (an idle block reads 3)
   * - 0x0040
     - KILL_CMD
     - WO
     -
     - [17:16] scope, [15:0] target; latches a kill
   * - 0x0044
     - REARM
     - WO
     -
     - [17:16] scope, [15:0] target; two consecutive writes rearm
   * - 0x0048, 0x004C
     - PIN0_MAP, PIN1_MAP
     - RW
     - 0
     - [17:16] scope, [15:0] target of each kill pin; a write may wait in ``pready`` (see Kill)
   * - 0x0050
     - KILL_GLOBAL
     - RO
     - 0
     - [0] global kill latched
   * - 0x0054, 0x0058
     - KILL_CLIENT_LO, KILL_CLIENT_HI
     - RO
     - 0
     - client kills 31:0 and 63:32
   * - 0x005C
     - KILL_CHAN
     - RO
     - 0
     - channel kills
   * - 0x0060
     - KILL_INST_SEL
     - RW
     - 0
     - instrument for ``KILL_INST``
   * - 0x0064
     - KILL_INST
     - RO
     - 0
     - [0] kill of the selected instrument (wait states)
   * - 0x0068
     - REARM_STATUS
     - RO
     - 0
     - [0] last rearm refused, [1] last rearm accepted
   * - 0x006C
     - KILL_AUTO
     - RW
     - 0
     - [0] enable the global kill when both feed lines are down
   * - 0x0070
     - WD_OVERFLOW
     - RO
     - 0
     - holes not recorded because their channel's watchdog records were all in use, wrapping 32-bit
   * - 0x0080
     - INST_ADDR
     - RW
     - 0
     - instrument for ``INST_CMD``
   * - 0x0084 to 0x0094
     - INST_DATA0 to INST_DATA4
     - RO
     - 0
     - entry bits 31:0 to 159:128 from the last read command
   * - 0x0098
     - INST_CFG
     - RW
     - 0
     - [4:0] channel, [10:8] class for the configure command
   * - 0x009C
     - INST_CMD
     - WO
     -
     - 1 read, 2 configure, 3 remove; the write waits in ``pready`` until the command is done. A configure or
       remove command is seen by every order whose sample point is at or after the edge at which its write
       completes.
   * - 0x0100 + 4k
     - COUNTER[k]
     - RO
     - 0
     - counter ``k``, 0 to 63, wrapping 32-bit
   * - 0x0200
     - COUNTER_CLEAR
     - WO
     -
     - any write clears the 64 counters (not ``WD_OVERFLOW``)
   * - 0x0400 + 16k
     - CLASS_BAND[k]
     - RW
     - 0
     - [15:0] band fraction of class ``k``, 0 to 7, in units of 1/65,536
   * - 0x0404 + 16k
     - MAX_QTY[k]
     - RW
     - 0
     - largest quantity of class ``k``
   * - 0x0408 + 16k
     - CLASS_THRESH[k]
     - RW
     - 1,000,000
     - gap threshold of class ``k``, ns
   * - 0x0800 + 4s
     - SESS_MAP[s]
     - RW
     - 0
     - [5:0] client of session ``s``, [31] enable
   * - 0x0900, 0x0904
     - RTX_DST_MAC_LO, RTX_DST_MAC_HI
     - RW
     - 0
     - destination MAC of request frames, bits 31:0 and 47:32, first octet in bits 47:40
       (``RTX_DST_MAC_HI[15:8]``)
   * - 0x0908, 0x090C
     - RTX_SRC_MAC_LO, RTX_SRC_MAC_HI
     - RW
     - 0
     - source MAC of request frames, bits 31:0 and 47:32, first octet in bits 47:40 (``RTX_SRC_MAC_HI[15:8]``)
   * - 0x0910, 0x0914
     - RTX_SRC_IP, RTX_DST_IP
     - RW
     - 0
     - IPv4 addresses of request frames, first octet in bits 31:24
   * - 0x0918
     - RTX_PORTS
     - RW
     - 0
     - [31:16] UDP source port, [15:0] UDP destination port of request frames
   * - 0x0A00
     - EVT_COUNT
     - RO
     - 0
     - entries waiting in the event ring
   * - 0x0A04, 0x0A08
     - EVT_TIME_LO, EVT_TIME_HI
     - RO
     - 0
     - ``ptp_time`` of the oldest entry
   * - 0x0A0C
     - EVT_CODE
     - RO
     - 0
     - [7:0] event code of the oldest entry
   * - 0x0A10
     - EVT_DATA
     - RO
     - 0
     - data of the oldest entry
   * - 0x0A14
     - EVT_POP
     - WO
     -
     - any write removes the oldest entry
   * - 0x1000 + 0x100r + 8c
     - MAP_GROUP[r][c]
     - RW
     - 0
     - IPv4 destination address of channel ``c`` on line ``r`` (0 A, 1 B, 2 recovery)
   * - 0x1004 + 0x100r + 8c
     - MAP_PORT[r][c]
     - RW
     - 0
     - [15:0] UDP destination port, [31] enable
   * - 0x2000 + 16c, 0x2004 + 16c
     - LIMIT_LO[c], LIMIT_HI[c]
     - RW
     - 0
     - exposure limit of client ``c``, 0 to 63, bits 31:0 and 63:32. A write to ``LIMIT_LO`` of any client
       is held, and the next write to ``LIMIT_HI[c]`` sets the whole limit of client ``c`` from it. Reads return
       the limit in effect.
   * - 0x2008 + 16c
     - RATE[c]
     - RW
     - 0
     - token bucket of client ``c``: [15:0] tokens added per 1,024 ns of ``ptp_time`` in units of 1/256,
       [31:16] bucket size in tokens; zero disables the check, and every write fills the bucket
   * - 0x200C + 16c
     - REJECT_RATE[c]
     - RW
     - 0
     - reject-rate kill of client ``c``: [15:0] rejects leaked per 1,048,576 ns of ``ptp_time``, [31:16]
       bucket size; zero disables the trigger, and every write empties the bucket
   * - 0x3000 + 8c, 0x3004 + 8c
     - EXPOSURE_LO[c], EXPOSURE_HI[c]
     - RO
     - 0
     - open exposure of client ``c``. A read of ``EXPOSURE_LO[c]`` captures the whole 64-bit value, and a read
       of ``EXPOSURE_HI`` of any client returns the upper half of the last capture.

``INST_ADDR`` and ``KILL_INST_SEL`` hold log2 ``N_INST`` bits. ``INST_CMD`` values other than 1 to 3 complete
without effect. ``CLASS_THRESH`` reads back as written.

A configure command sets the entry's configured flag, channel and class, clears the prices, the band and the
quote, halted and stale flags, and sets its epoch to its channel's current epoch. A remove command clears the
entry.

Counters
--------

Each counter is 32 bits and wraps. Every increment counts, however many meet in one cycle. A read of a counter
that completes at APB edge ``P`` includes every event its unit reported at or before edge ``P - 8``, and may or
may not include later ones.

.. list-table::
   :header-rows: 1

   * - Index
     - Counts
   * - 0 to 2
     - frames received on feed A, feed B and the recovery line, whatever their outcome
   * - 3 to 13
     - frames dropped by the receivers, summed over the lines, by cause: MAC, KEEP, LENGTH, PROTO, IP_CSUM,
       UDP_CSUM, NO_MAP, CHAN, HEADER, MSG, NO_CELL
   * - 14
     - quote, status and snapshot messages applied to the table
   * - 15
     - messages dropped for an unknown instrument
   * - 16
     - heartbeats
   * - 17
     - packets applied
   * - 18, 19
     - orders accepted, orders rejected
   * - 20 to 31
     - rejects by reason code 1 to 12
   * - 32 + 8 line + outcome
     - packets judged by the sequencer, by line (0 A, 1 B, 2 recovery) and outcome: 0 applied, 1 held,
       2 duplicate, 3 forward jump, 4 session change, 5 recovery packet dropped, 6 gap fill, 7 first packet of the
       channel. A confirming packet that is judged again after its resync is counted once, under its outcome at
       the new ``E``.
   * - 56
     - kills latched
   * - 57, 58
     - rearms accepted, rearms refused
   * - 59
     - resyncs
   * - 60
     - line-down events (a line that was up going down)
   * - 61
     - execution reports refused
   * - 62
     - retransmission requests sent
   * - 63
     - events lost from the event log

Event log
---------

The event ring holds 1,024 entries, each stamped with ``ptp_time`` at the event's cycle. Software reads the
oldest entry through ``EVT_TIME_LO``, ``EVT_TIME_HI``, ``EVT_CODE`` and ``EVT_DATA`` and removes it with a write
to ``EVT_POP``. The oldest entry changes only by ``EVT_POP``, so its four registers always belong to one entry. A
write to ``EVT_POP`` on an empty ring does nothing. Events of one cycle are all logged, in the order of their
codes, and each is stamped with ``ptp_time`` of the cycle in which its unit reported it. That is at most 4 cycles
after the event, apart from two waits in the kill controller:

- It reports its kill events (0x01) one a cycle, first those of APB and reset kills, then instrument kills, pin 0,
  pin 1, reject-rate kills and the all-lines-down kill, and the events of one input in the order of their
  latches. A kill event is stamped one cycle later for each other kill event reported ahead of it while it waits.
- An instrument kill or rearm updates the instrument map, one update at a time, and its event is stamped up to 5
  cycles later for each update queued ahead of its own: 3 cycles for that update, one for an order's read of the
  map and one for an instrument rearm's result that meet it. At most seven updates are queued ahead of one. An
  instrument kill is therefore stamped at most 40 cycles after its kill time, and the event of an instrument
  rearm (0x02 or 0x03) at most 42 cycles after the APB edge of its second write.

When the ring is full, a new event is dropped and counter 63 counts it. An event is also dropped and counted when
its port already has four events waiting for the ring, or sixteen cycles with events are waiting.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - EVT_DATA
   * - 0x01
     - kill latched
     - [31:24] cause, [17:16] scope, [15:0] target
   * - 0x02
     - rearm accepted
     - [17:16] scope, [15:0] target
   * - 0x03
     - rearm refused
     - [17:16] scope, [15:0] target
   * - 0x04
     - resync
     - [15:8] cause (1 retries exhausted, 2 gap too large, 3 no gap slot, 4 hole records, 5 accepted claim,
       6 watermark, 7 lines below ``E``), [4:0] channel
   * - 0x05
     - line down
     - [1:0] line
   * - 0x06
     - line up
     - [1:0] line
   * - 0x07
     - gap declared
     - [10:8] gap slot, [4:0] channel
   * - 0x08
     - gap closed
     - [10:8] gap slot, [4:0] channel
   * - 0x09
     - execution report refused
     - [15:8] reason (1 malformed, 2 exposure below zero), [5:0] client
   * - 0x0A
     - mass-cancel sent, reported when the mass-cancel enters the ``m_me`` output queue, which can be before
       ``m_me`` takes it
     - [17:16] scope, [15:0] target
   * - 0x0B
     - hole not recorded by the watchdog
     - [4:0] channel

Credit and rate
---------------

Exposure, tokens and the reject bucket are taken at the decision point (edge 12). A write to ``LIMIT_HI``,
``RATE`` or ``REJECT_RATE`` that completes at APB edge ``P`` applies to every order whose decision point is ``P +
8`` or later. An order whose decision point lies between ``P + 1`` and ``P + 7`` may see the client's state before
or after the write, and its own effect on a bucket may be lost to the write. The decision time ``t`` below
is ``ptp_time`` at the order's sample point (edge 4), as carried in its message.

Each client has an open exposure, zero after reset. A new or replace order that reaches the EXPOSURE check is
rejected EXPOSURE when its exposure plus the order's notional is above ``LIMIT`` (compared without overflow).
Otherwise it is accepted and the notional is added. A replace reserves its whole notional like a new order,
because the block keeps no open orders, and the matching engine's execution reports return what the replaced
order held. A cancel reserves and releases nothing. An execution report releases its amount as described
under Execution reports.

Each client's token bucket holds a level ``L`` in units of 1/256 token, up to 256 times its size. A write to
``RATE[c]`` fills it and marks its time unset. A new or replace order that reaches the RATE check of a client
whose ``RATE`` is not zero first refills the bucket: with ``k = t >> 10``, ``L`` becomes ``min(256 x size, L +
rate x min(k - K, 65,535))``, where ``K`` is the ``k`` of the previous refill (no refill while ``K`` is unset,
and none when ``k`` is below ``K``), and ``K`` takes ``k``. The order is rejected RATE when ``L`` is below 256.
Only an accepted order takes 256 from ``L``. Only orders that reach the RATE check change the bucket.

Each client's reject bucket holds a level ``J``, zero after reset and after every write to ``REJECT_RATE[c]``,
which also marks its time unset. Every reject of an order whose session is enabled counts, unless its reason is
KILLED. At the reject's decision point the bucket first leaks: with ``u = t >> 20``, ``J`` becomes ``max(0, J -
leak x min(u - U, 65,535))`` (no leak while ``U`` is unset, none when ``u`` is below ``U``), ``U`` takes ``u``,
and then ``J`` grows by one. When ``J`` is then above the bucket size and ``REJECT_RATE[c]`` is not zero, client
``c`` is killed with cause 5. The kill latches within 8 edges after that reject's decision point and covers every
later order of the client. ``J`` stops growing at 65,536.
