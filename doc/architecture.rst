Aweigh-PTR architecture
=======================

Aweigh-PTR is one synchronous block on a 390.625 MHz clock. Its feed half receives three market-data lines,
puts every channel's packets back in sequence and applies their messages to the instrument table. Its order
half parses each order, reads the table, the watchdog and the kill state, and emits one decision exactly 16
cycles after the order's last beat. The two halves meet at the instrument table. A control unit holds the
configuration, the counters and the interrupt behind APB4.

Block diagram
-------------

::

   s_fa ──► aw_line_rx (A) ──┐ cells        ┌──────────────┐  cells   ┌────────────┐  ops   ┌─────────────┐
   s_fb ──► aw_line_rx (B) ──┼────────────► │  aw_pkt_buf  │ ───────► │ aw_msg_dec │ ─────► │ aw_inst_tbl │
   s_rr ──► aw_line_rx (R) ──┤              └──────────────┘          └────────────┘        └─────┬───────┘
                             │ descriptors        ▲ list ops                                      │ commits
                             └──────────► ┌──────────────┐                                        ▼
                                          │ aw_feed_seq  │ ──► m_rtx              ┌─────────────┐
                                          │ (arb, gaps)  │ ── events, epochs ───► │ aw_stale_wd │
                                          └──────────────┘                        └─────┬───────┘
                                                                                        │ verdict state
   s_ord ──► aw_ord_parse ──► aw_risk_pipe (16 stages) ◄── table read ── aw_inst_tbl     │
                                   ▲   │  ◄─────────────────────────────────────────────┘
                    aw_kill_ctl ───┘   ├──► m_me (accepted orders, mass-cancels)
                     ▲  kill_pin       └──► m_ses (rejects)
   APB4 ──► aw_ctrl ─┘ (registers, table access, counters, irq)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Holds
   * - Line receiver (three instances)
     - ``aw_line_rx``
     - frame parse and checks, channel map, cell writes, descriptor or drop report
   * - Packet buffer and list manager
     - ``aw_pkt_buf``
     - cell RAM, link and descriptor RAMs, free list, held lists, apply queues, gap lists, occupancy
   * - Feed sequencer
     - ``aw_feed_seq`` (``aw_feed_arb``, ``aw_gap_rec``)
     - per-channel sequence state, hole records, claims, reorder ring, line timers, channel epochs, gap slots,
       list operations
   * - Message decoder
     - ``aw_msg_dec``
     - channel scheduling, cell reads, message split, update operations
   * - Instrument table
     - ``aw_inst_tbl``
     - table RAM, feed read-modify-write pipeline, band multiply, order read port, commit records
   * - Staleness watchdog
     - ``aw_stale_wd`` (``aw_stale_wd_hole``, ``aw_stale_wd_hole_row``, ``aw_stale_wd_hole_chain``,
       ``aw_stale_wd_out``)
     - per-line liveness, hole records, head chain, overflow mark and claim per channel
   * - Order parser
     - ``aw_ord_parse``
     - order framing and field checks, session map, ingress spacing
   * - Risk pipeline
     - ``aw_risk_pipe`` (``aw_credit_rate``, ``aw_credit_expo``, ``aw_exe_parse``)
     - the 16 decision stages, notional multiply, token buckets, client exposure, execution reports, output
       formatting and FIFOs
   * - Kill controller
     - ``aw_kill_ctl`` (``aw_kill_map``, ``aw_kill_pin``, ``aw_kill_rearm``, ``aw_kill_rej``,
       ``aw_kill_rej_ans``, ``aw_kill_rec``)
     - kill state of every scope, sources, reject-rate buckets, rearm, mass-cancel requests and kill events
   * - Control
     - ``aw_ctrl`` (``aw_ctrl_regs``, ``aw_ctrl_cfg``, ``aw_ctrl_credit``, ``aw_ctrl_cnt``, ``aw_ctrl_evt``)
     - APB4 completer, registers, indirect table access, counters, interrupt

The top level ``aw_ptr_top`` only instantiates and connects. Every unit output is registered, so no
combinational path crosses a unit boundary. RAMs are instantiated through ``aw_ram_1rw`` and ``aw_ram_1r1w``,
which use flops up to 4,096 bits and tile the ASAP7 SRAM macros above that.

Feed path
---------

Each receiver parses and checks a frame at one beat per cycle and writes its messages, realigned to offset zero,
into 64-byte cells taken from the packet buffer as they fill. At a fixed latency after the last beat it either
commits a descriptor or returns the cells. The descriptor goes both to the packet buffer, which stores it at the
packet's first cell, and to the sequencer.

The sequencer judges descriptors in arrival order against the channel's expected sequence and tells the packet
buffer what to do with each packet: hold it, queue it for application, move a held packet to the apply queue, or
free it. Every list operation takes a fixed number of cycles, and whole lists are freed by one splice, so no
operation walks a list. A held packet is found again through the reorder ring, which is read only at sequences
that the channel's hole records show to be held.

The decoder takes apply-queue heads round robin and sends one update per message to the table. The table reads,
merges and writes one update per cycle, forwarding in-flight writes, and reports each update on its commit
interface.

Packet buffer
~~~~~~~~~~~~~

Lists are kept in registers (head, tail and count per held list, apply queue and gap list) over link RAMs, and
every list operation takes three stages: accept and read, register, update. Apply queues and gap lists share one
list logic (``aw_pkt_queue``) and one next-link RAM, so a pop reads the same link whichever list it takes. Held
lists (``aw_pkt_held``) also keep a previous link, because MOVE_HELD unlinks a packet from anywhere in its list,
and both of their link RAMs forward the three writes that may land after an operation has read them. The free list
is a chain of segments, so a packet, a whole list or the initial set of cells is freed by one write. The list block
``aw_pkt_lists`` keeps the three stages and the pops, ``aw_pkt_release`` builds the list frees and holds the free
queue with its credit, and ``aw_pkt_desc`` holds the descriptor, epoch and next-link RAMs. Reset makes the free
list one segment over every cell, so the buffer is ready one cycle after reset. A walker returns one free cell
every two cycles into a prefetch that keeps each receiver's offer full. The walker registers whether its current
cell ends the chain and the segment, computed from the next state, and addresses its link RAMs from a copy of the
cell register, so the wide address nets drive none of its own decisions. Each receiver keeps one free cell in hand,
taken ahead of need.

A slot names one of 16 gap lists, two per slot, from GAP_OPEN until GAP_DONE or FREE_GAP, so a slot can take a
new gap while the list of its last one still waits or drains. Each list in use keeps its channel, a done mark,
the number of the channel's apply-queue packets ahead of it and a mask of the channel's lists opened before it
(``aw_pkt_order``). GAP_OPEN takes the lowest idle list and loads the count from the channel's queue length after
the pops of that cycle, so the gap sits behind every packet queued on the channel so far. Every pop from an apply
queue decrements the count of each list of that channel. The first list of a channel whose count is zero holds
the channel's head. The channel is then ready while that list has a packet, and its apply queue waits. Otherwise the
channel is ready while its apply queue has a packet. A done list leaves its channel's order in the cycle after it
is drained, and the apply queue resumes. FREE_GAP frees the slot's list at once. FREE_APPLY frees the apply
queue, clears the counts of the channel's lists and drops its done lists that still hold packets. A dropped
list leaves through the free queue in a cycle when that queue is empty and no free operation is in flight. Gap
lists hold their cells until they drain or are freed, so they count in ``BUF_USED`` and the watermark like the
other lists. All 16 lists can be in use when done gaps wait behind an unfinished gap of their channel. The buffer
therefore reports the number of idle lists (``pb_gap_idle``, registered) and pulses ``pb_gap_opened`` for each
GAP_OPEN it takes, one cycle before the count shows that open. An assertion checks that a GAP_OPEN always finds an
idle list.

Each channel's readiness and the list its next pop takes are registered, so a pop needs no compare. The
forward of a next-link write into the pop's read is tested against every apply-queue and gap-list head in
parallel, so the pop's channel only selects a result. A gap opened
with nothing queued ahead of it takes the channel's ready away, possibly while the decoder waits to pop that
channel. A pop is therefore taken only while its channel is ready, and the decoder withdraws it otherwise and
picks again. Pops pause while a FREE_APPLY or FREE_GAP is in the second and third stages, because those read a
list head that a pop in flight would leave stale. A gap list drains at the decoder's rate of one cell every two
cycles (0.517 cells per cycle in ``pkt_buf`` with all three receivers writing).

Message decoder
~~~~~~~~~~~~~~~

The decoder ``aw_msg_dec`` picks a ready channel round robin and pops it without waiting for the cells of the
packets it has already popped. The buffer streams cells in pop order, so a channel's packets keep their order,
and a gap list, which the buffer makes ready only when nothing of its channel is queued ahead of it, is applied
after every packet popped before it. The buffer's job queue credit (``pb_pop_ready``) bounds the packets in
flight. The buffer's channel ready is registered and still shows a channel in the cycle it is popped, so the pick
made beside a pop leaves that channel out and continues the round robin after it. A popped channel is ready again
two cycles after its pop, and the buffer takes a pop at most every second cycle.

Each cell carries two messages and pushes up to two entries into a four-entry message queue, which loads the
table's operation register at one operation per cycle. The cell ready is registered and stays asserted while the
queue has room for two entries. A packet without a message yields one operation of type none, so that every
packet ends in exactly one operation marked last. ``aw_msg_dec_chk`` checks that cells arrive in pop order and
that the pick beside a pop never repeats its channel.

The rates below are measured by ``make test T=msg_dec_packet_rate`` in the unit bench. Its buffer model returns a
packet's first cell no sooner than five cycles after its pop, drops a popped channel's ready for one cycle, allows
four packets in flight and leaves the cell RAM to the decoder in five of every eight cycles. Every packet has one
or two messages and the table is always ready.

.. list-table::
   :header-rows: 1

   * - Channels with packets queued
     - Packets per cycle
   * - one
     - 0.334
   * - 32
     - 0.437

Feed sequencer
~~~~~~~~~~~~~~

The sequencer ``aw_feed_seq`` holds the arbiter ``aw_feed_arb`` and gap recovery ``aw_gap_rec``. The arbiter
judges every descriptor and sends one ordered stream of list operations, declarations and resyncs to gap
recovery, which stamps epochs, runs the gap slots and drives the packet buffer's list port. Each judged descriptor
gets one outcome, on port 0 from the arbiter or on port 1 from gap recovery for a fill candidate.

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``aw_feed_arb_in``
     - one intake queue of 8 descriptors per line, the arrival order of the lines, the intake credit
   * - ``aw_feed_arb_judge``
     - per channel ``E``, the sequence after the highest seen (``HP``), the session, the count of positions
       left to the walk and the due time of the marked declaration, and slot stages s1 and s2
   * - ``aw_feed_arb_act``
     - the slot's action, verdict and new channel state at s2
   * - ``aw_feed_arb_hole``
     - up to 32 hole records per channel, their reveal times and the time of the hole at ``E``
   * - ``aw_feed_arb_claim``
     - a jump claim and a session claim per feed line and channel, and the channel's run of packets below ``E``
   * - ``aw_feed_arb_scan``
     - declaration by ``ptp_time``, the mask of due channels
   * - ``aw_feed_arb_walk``
     - the walk that moves held successors in order through the reorder ring
   * - ``aw_feed_arb_out``, ``aw_feed_arb_ops``
     - slot stages s3 and s4 (operations, outcomes, hole events) and the operation queue
   * - ``aw_feed_arb_line``
     - line timers and their per-line pulses
   * - ``aw_feed_arb_park``
     - the deferred store of 1,024 descriptors, per channel its entry count and blocked flag, and the set-aside
       records for the watchdog

Intake issues a slot on even cycles and the walk reads the ring on odd ones, so the ring and every channel field
have one writer in any cycle. A slot reads its channel's fields at s1 and decides at s2. It carries out exactly one
action: the verdict of the descriptor at the head of the queues, a resync, the declaration of the hole at ``E``,
or the declaration of an accepted claim's range. The descriptor stays at the head until the slot of its verdict,
and each action is followed by a fresh look at the same descriptor. A declaration request from the scan takes
a slot ahead of any descriptor.

Hole records are kept in sequence order from index 0, each as the low 11 bits of its first and last sequence.
Every record lies between ``E`` and ``E + 1023``, so 11-bit differences order them. The record at index 0 always
starts at ``E``. Because the records are exact, a sequence between ``E`` and the highest seen is held exactly when
no record contains it. Intake therefore needs no ring lookup, and every advance has a known length when it
starts. A packet at ``E`` moves ``E`` to the next record, or to ``HP``, at once, and the walk count grows by the
held run between. Reveal times sit in a RAM of 32 entries per channel. The two halves of a split record share one
entry, which is freed with the last record that names it. The time of the hole at ``E`` is kept in flops and
reloaded from the RAM two cycles after that hole is dropped, and a slot of the channel waits meanwhile.

The hole at ``E`` is declared at a slot of its channel when the descriptor's ingress time is later than the reveal
time plus ``GAP_TIMER`` and the descriptor comes from the other feed line, or when its ingress time is later than
the reveal time plus ``GAP_TIMER`` plus 1 µs. A feed A descriptor also declares when a feed B descriptor of the
same channel arrived in the same cycle, which means the same ingress time, because the feed B packet would declare
before either is judged. So a descriptor is never judged ahead of a declaration that is due, and never behind one
that fell due after its ingress time.

A descriptor of the current session from the other feed line also declares the hole at ``E``, whatever its time,
when its sequence lies above the hole's last sequence and below HP. That is evidence that both lines lost the hole.
The test compares the 11-bit offsets from ``E`` of the sequence and of the record's last sequence, which the hole
module already holds at s2, and reuses the HP compare of the slot. The record keeps the line of the packet that
revealed it (``front_line_b``), so the test costs one 11-bit compare. A packet at or above HP does not count,
because the revealing line has not passed it, and a single forged packet there could otherwise declare every hole
of the channel and, with more than eight, exhaust the gap slots and resync it. After the declaration the same
descriptor looks again, and the next hole at ``E`` is tested the same way.

Evidence declares only while a gap slot is left for it. Gap recovery reports ``rec_gap_free``, the lower of its
free slots and the packet buffer's idle gap lists less those whose ``AW_LOP_GAP_OPEN`` is still on its way, and
pulses ``rec_decl_taken`` when it opens a slot for a declaration or resyncs on it. Both go through two registers,
so a slot taken and the declaration that took it reach the arbiter in the same cycle. The judge counts in
``decl_pend_q`` the declarations it has made (marks, and declarations sent from a slot) and gap
recovery has not yet taken, and registers one 6-bit compare, ``rec_gap_free > decl_pend_q``, every cycle. A slot
is two cycles after the one before, so a declaration made at s2 is counted before the next slot reads the flag.
A declaration in flight is thus counted once, as pending, until the cycle its slot leaves the free count. Freed
slots reach the count late, which only delays a declaration by evidence to the timer rules.

Every declaration carries the due time of its first request, the hole's reveal time plus ``GAP_TIMER`` plus 1,000
ns, in ``arb_lop_time``. Gap recovery keeps it per slot and sends the first request when ``ptp_time`` reaches it,
so a declaration by evidence costs no request when the lagging line or a reordered packet fills the gap in time.
The due time of the hole at ``E`` is formed at s2 from the front reveal time and ``GAP_TIMER`` plus 1,000 (both
halves summed at s1, the carry added at s2). A declaration that its slot sends takes it into s3 of
``aw_feed_arb_out``. A marked declaration keeps it per channel in a 64-bit register until the walk issues the
declaration, so a channel has at most one declaration marked and not yet issued, and a second declaration of the
channel parks until the walk issues the first (see Deferred intake). A declaration of an accepted claim's range
also leaves from its slot, and carries the accepting packet's ingress time plus ``GAP_TIMER`` plus 1,000, summed
over s3 and s4 in ``aw_feed_arb_out``.

The scan visits one channel per cycle and compares the reveal time of its hole at ``E`` with ``ptp_time``. Its
threshold is 40 ns above the deadline, so that every descriptor that arrived by the deadline has left the
receivers. Each visit sets or clears the channel's bit in a 32-bit mask of due channels. The request register
takes the lowest channel of the mask in the cycle that the request before it is taken, and passes over that
channel and every channel that cannot declare at the moment, so channels found due together are asked for in
consecutive slots and none waits for the next round of visits. The slot declares only when the intake is empty
or the descriptor at its head arrived after the deadline. Otherwise that descriptor is judged first and the scan
asks again after its next visit. A channel without traffic is visited within 32 cycles of passing the threshold,
which sets most of the bound on its first request (see Retransmission requests in the interface
specification).

A declaration of a channel with no walk queued or running leaves from its slot. The slot sends
``AW_LOP_GAP_DECLARE`` with the hole's length, its due time and the channel's session, moves ``E`` past the hole
and the held run above it, and sets the walk count to the held run alone. The walk, queued only when that run is
not empty, then starts above the hole and moves the run. Behind a queued or running walk the declaration instead
writes a gap mark in the ring at ``E``, moves ``E`` past the hole and the held run, and adds both to the walk
count. The walk issues the declaration when it reaches the mark, after the moves of earlier packets and before
those of later ones, and then skips the hole. A marked declaration therefore waits for every walk queued ahead of
it. Either way the channel's operations stay in sequence order, because a declaration sent from its slot has no
move of its channel still to come ahead of it.

A fill candidate (a feed packet below ``E``, or a recovery packet of the channel's session) parks while its channel
has a declaration marked in the ring and not yet issued. The channel keeps the ring position of its mark, and the
wait ends when the walk issues the declaration at that position. A candidate behind a declaration sent from its
slot needs no wait, because that declaration is ahead of every later operation of its channel. Gap recovery
therefore has opened the gap before it sees the candidate, and the packet whose ingress time caused the declaration
fills the gap it declared (DR-09).

The walk reads the ring positions from ``E`` less the walk count, one every two cycles. A packet at ``E`` that
arrives while its channel's walk runs is held and moved by the walk, and its outcome is still ``applied``. A ring
slot is written only while the walk is less than a window behind it. A packet that would write further ahead
parks until the walk ends.

A resync drops the held packets with ``AW_LOP_FREE_HELD`` and then sends ``AW_LOP_RESYNC``. It parks until the
channel's walk has finished, so that every packet the walk still owes is applied before the drop. The resync's slot
also sends the watchdog a RESYNC hole event, ahead of any hole event of the new epoch. Its ``lo`` and ``hi`` are
the new ``E``, or all ones when the resync sets ``E`` lower (an accepted session claim, or lines below ``E``), so
that every record is removed. ``HP`` is set to the new ``E`` by every resync of the arbiter.

An accepted claim resyncs the channel to the claimed session with ``E`` and ``HP`` at its resync point, a lowest
packet (see below), which never lies above the accepting packet. The accepting packet is judged again in the new
epoch. At the resync point it is applied, and above it the channel's accepted flag, set by the claim's resync,
makes the next slot declare the range from ``E`` up to the packet at once, within the window or beyond it. The slot
sends ``AW_LOP_GAP_DECLARE`` itself with the 13-bit count, an OPEN hole event for the range, and sets ``E`` and
``HP`` to the packet's sequence, so that the packet is applied at the slot after. A range of more than 4,096
packets instead resyncs with cause 2 and ``E`` at the packet. No walk runs at that point, because the claim's
resync waited for it. Any other action of the channel clears the flag.

A line's claims are contradicted only by a packet of the current session below ``E + 1024`` that the claiming
line itself delivers and that lies above the line's last sequence. The other line's packets never contradict them,
because under skew the lagging line still delivers the old stream after the leading line has moved to a new
session or jumped. The last sequence is the highest current-session sequence below ``E + 1024`` that the line
delivered, kept per line and channel in flops with a valid bit, and compared in two 32-bit halves like the claim. A
packet above the last sequence replaces it, whether or not a claim stands. A resync of the arbiter clears the jump
claims, the session claims only when it accepts a session claim, and both last sequences, so the first packet of
each line after it counts as above. A line is level with ``E`` when it has no last sequence or its last sequence
is at least ``E - 1``. The difference of the last sequence and ``E`` is formed at s1 in two halves for both lines,
and the claim keeps whether its line was level when it was made.

A contradiction sets a slot's quiet and contradicted bits and clears nothing. A contradicted slot is never
confirmed and never accepted by its own line, but it still lends its run. The next packet of its kind on its line
renews it when it extends the run or lies one below the claim, and otherwise makes a new claim in the slot, with
no wait for the line timeout. Each slot keeps the length of its gap-free run from the claim upward, capped at
3,072. The packet's difference to its own slot, already formed for the window compare, gives three flags at s2:
the packet extends the run, lies inside it, or lies exactly one below the claim, which moves the claim down and
grows the run by one. The claims of A and B of each kind are subtracted in two halves at s1, and at s2 the run
length is compared with the difference, so a confirming packet whose own claim lies below the other line's and
reaches it resyncs at its own claim's lowest packet.

Each slot also keeps the depth of its lowest packet below the claim, 12 bits, so the lowest packet is the claim
less the depth. A packet 2 to 1,023 below the claim that lies below the lowest packet takes it when the span from
there to the top of the run stays within 3,072, and a run that grows in a full span moves the lowest packet up by
one. The depth exceeds 1,023 only after a contradicted claim was replaced, and no lower packet then
takes it. s1 registers for each slot the low 12 bits of the claim less the depth with their borrow, and the two
limits of the low 10 bits of the packet's difference (1,024 less the depth, negative for a deeper lowest packet,
and the run less 2,048), so the tests at s2 only compare. The upper 52 bits of the lowest packet take the borrow at
s2, on the data path of the resync point only, because a wider subtract at s1 loaded the selected claim and made
the subtracts after the channel select the latest paths of the unit. The resync point is a lowest packet: the
confirmed claim's, or the lower or the higher of the two lines' lowest packets. s2 orders the two by comparing the
claims' difference with the difference of their depths, also registered at s1, which sets a high flag for the lower
claim whose lowest packet lies at or above the other's. The confirming line's lower claim gives the higher of the
two when its run falls short of the claim and the lower when it reaches, and its higher claim gives the lower. An
acceptance by the claiming line resyncs at the lower of its own lowest packet and that of the other line's lower
claim whenever that claim's run reaches it, which the run compare made for confirmation already tells, and of the
other line's higher claim whenever its lowest packet lies lower, which the high flag of the accepted claim tells.
The flags only steer the select of the resync point and add nothing to the compares. A lower packet that can take
the lowest packet also renews a contradicted claim, as a packet that extends the run or lies one below does. A
packet that replaces a contradicted claim less than the line timeout after its ingress time, above its lowest
packet and less than 1,024 from the claim, writes the new slot's depth as the packet less the old lowest packet, a
12-bit subtract of the packet and the registered low bits of the lowest packet. Within 1,024 of the claim a result
of 1 to 3,071 marks a packet above the lowest packet and within the span, and 0 or 3,072 and more one at or below
it or beyond the span, so no wider compare is needed. The age is the same compare that ageing uses. That subtract,
its tests and the age steer only the depth written in the replace branch, in parallel with the flags that choose
the branch.

Each line's jump claim less ``E`` is also formed at s1 in halves, beside the last sequence less ``E``. A jump claim
that ``E + 1024`` has passed counts as cleared at s2, and its slot is cleared at the next judged feed packet of its
channel. A jump claim whose lowest packet alone lies below ``E + 1024`` counts with a depth of zero at s2 (the
difference against 1,024 plus the depth, 12 bits, the sum registered at s1), and its depth is cleared at that
packet. Ageing accepts a claim only at its line's next successor, a compare that the successor count already makes.
Claims, their successor counts and their ingress times are kept per slot in flops and compared in two 32-bit halves
across s1 and s2, as are all 64-bit sequence and time compares.

The four claims of a channel sit in slots indexed by kind and line. All four are read and compared at s1, and s2
picks the packet's own slot and the other line's slot of the same kind by the session compare, so the kind adds
only a 2:1 mux at s2. A resync clears the session slots too only when its descriptor is of another session, which
is only at an accepted session claim.

The watchdog keeps one claim time per channel, so the claim module reports every change of the claims as one claim
event at s5. A claim that is made, restarted or renewed, a line's claims that are contradicted or quieted while
another counts, a passed jump claim that falls, and a resync that keeps session claims send CLAIM_OPEN with the
ingress time of the oldest claim that still counts. Claims are judged in ingress-time order, so the oldest is the
one made first. Each channel keeps the order in which its standing claims were made as a 4 by 4 bit matrix, updated
when a claim is made, and s2 picks the slot with no older standing slot and muxes its time, which needs no time
compare. After a backward step of ``ptp_time`` the claim made first can carry the later time, and the watchdog then
keeps that later time. The same changes with no claim left that counts, and a resync that leaves none, send
CLAIM_CLEAR. A successor or a later packet of a session claim changes no claim time and sends nothing.

A packet with sequence 2^64 - 1 is flagged by a 64-bit AND at s1. At s2 it is judged a jump that records no claim,
accepts none and never starts a channel, and it is never held, because ``E + 1024`` saturates there.

Each line's intake queue raises its bit of ``seq_rx_room`` while at least two entries are free, and a receiver
drops a frame under NO_CELL when its bit is low at the frame's judge cycle. A descriptor reaches the queue five
cycles after its judge cycle and frames are at least eight cycles apart, so at most one committed descriptor is on
its way to a queue at any time. The queue therefore never overflows, however long the packet buffer holds the
list port back.

Deferred intake
^^^^^^^^^^^^^^^

No channel's walk, resync or declaration holds up another channel's descriptors. A descriptor that has to wait
for its own channel is set aside in one shared deferred store, ``aw_feed_arb_park``, and the intake moves on.
The store is a FIFO of 1,024 entries in ``aw_ram_1r1w``, or as many as the packet buffer has cells when
that is fewer (256 at the layout size). Each entry holds the channel, the line, the twin flag,
the session, the sequence, the cell and the ingress time of one descriptor (180 bits at full size). Per channel
the module keeps a count of its entries in the store (11 bits) and a blocked flag.

A slot that meets one of the waits below parks its descriptor and sets its channel's blocked flag. A descriptor
from the intake is appended to the store and leaves the intake queue. A replayed descriptor stays at the head of
the store. Every step that the walk takes for the channel clears the flag, and a replay whose wait has not ended
parks again and sets it. A parked head therefore looks again about every four cycles while its walk runs, in
slots that no other descriptor could take, and a packet that waited for the walk to come within a window of it
is judged as soon as it has, before the walk ends.

.. list-table::
   :header-rows: 1

   * - Wait
     - Ends when
   * - resync while the channel's walk runs
     - the walk ends
   * - ring write a window or more ahead of the walk
     - the walk ends
   * - fill candidate behind a marked declaration
     - the walk issues the declaration
   * - second declaration while one is marked, or while 1,024 or more positions are left to walk
     - the walk issues the first, or ends

The walk steps only on even cycles, which are the s1 cycles of slots, and s1 registers the channel's walk count,
walk flag and mark state with the step of that cycle already applied. A wait is therefore decided at s2 against
the walk as it stands, no step falls between that decision and the flag being set, and a flag set at s2 is always
cleared by a later step of the channel's walk. For the same reason a walk count raised at s2 never loses the step
taken at its s1. ``a_blocked_pending`` in ``aw_feed_arb_chk`` checks that a blocked channel has a walk count or a
mark left, and ``a_pending_queued`` that a walk count or a mark always has its walk queued. ``feed_seq_park_race``
moves a resync, a packet a window ahead and a fill candidate across the walk's last step and across a mark made
while the walk runs, and checks that the store drains and every channel goes on.

A channel is diverted while it is blocked or has entries in the store. On an even cycle, an intake head of a
diverted channel is appended to the store without a slot. The slot of that cycle goes to the first of:

#. a declaration request from the scan,
#. the intake head, when its channel is not diverted,
#. the store head, when its entry has been read and its channel is not blocked.

A slot's verdict pops its descriptor from the intake or from the store. A declaration, a resync or the two-cycle
reload of the front reveal time leaves the descriptor where it is, and the next slot looks at it again. Because
every descriptor of a diverted channel goes into the store behind the ones already there, and the store is
replayed in order, the descriptors of one channel are still judged in ingress-time order.

The store is read on even cycles, and the entry is loaded into a head register on the odd cycle after, so the
RAM's output never feeds s1. The s1 of a replay reads the entry after it, which is loaded at the replay's s2 only
when the replay is popped. A replay that is not popped stays in the head register, so no entry is judged twice
and no slot is lost (RV2-7). An entry appended in the cycle of its read is not yet valid, and is read again at
the next even cycle.

The scan makes no request for a channel that is diverted, has a declaration marked and not yet issued, or has
1,024 or more positions left to walk, and a declaration slot for a channel that is diverted by its s2 does
nothing. A declaration request therefore never takes a slot that cannot declare (RV2-6). A deferred descriptor
that arrived after the deadline declares the hole at its own slot.

A replay exactly a window ahead of the walk parks until the walk has ended, which always follows, because a
positive walk count always has its walk queued. No tail of a pass is kept back, so no pass is needed to release
it (RV2-11).

When the store is full, an intake head that must be diverted takes a slot instead, and an intake descriptor that
must park is not appended. Either is freed at its s2 with ``AW_LOP_FREE_PKT``, gets no outcome, and is reported on
``arb_park_drop`` (one bit per line), which the control unit adds to the NO_CELL counter of its line. Its sequence
is then missing as if its line had lost it, and the hole and gap rules recover it (RV2-13). A feed A intake head
with its twin flag set counts the store as full when one entry is left, because its replay would declare by the
twin's ingress time and the twin must not be freed behind it. The even-cycle test clears the twin's channel from
the divert mask when one entry is left, so it adds no gate after the channel select. ``feed_seq_park_full`` fills
the store with twins and checks that no feed B twin is freed behind its feed A entry.

Deferred intake throughput and bounds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A slot is issued every two cycles, and the three lines deliver at most three descriptors in eight cycles. A
diverted descriptor uses no slot, so the intake queues leave at one descriptor per slot apart from declaration
slots and front reloads, and ``seq_rx_room`` falls only when the list port holds the operation queue back. The
store is replayed in every slot that the scan and the undiverted intake leave, which at full input is at least
one slot in four once the intake queues' backlog of 24 descriptors has been served.

The walk moves one position every two cycles while the operation queue has room, so a walk of ``r`` positions
ends within ``2r + 6`` cycles of leaving the walk queue. Each channel has at most one walk queued, and walks leave
in the order their channels entered the queue. A descriptor that parks is judged within
``2W + 8(Q + A) + 224`` cycles of its parking, where:

* ``W`` counts the walk positions that end before its wait does: those of the walks queued ahead of its channel's
  walk, of its own walk, and of the walk of every channel whose entry is ahead of it in the store and blocked,
* ``Q`` counts the entries ahead of it in the store,
* ``A`` counts the declaration slots and the slots of actions other than a verdict taken meanwhile.

The 224 cycles cover the intake backlog and the first replay after the wait ends. ``feed_seq_stall_free``
(one walk of 1,023 positions, then a resync) and ``feed_seq_park_worst`` (two such walks back to back) measure
their walking channels against this bound.

The store holds 1,024 entries, or 2,730 cycles of all three lines at full rate. A channel that carries every
line stays below it for a walk backlog of up to about 1,300 positions, and two full-window walks of one channel
back to back fill it. Beyond that, descriptors of diverted channels are freed and counted as above. Entries keep
their cells, so at the layout size of 256 cells a full store holds every cell and crosses the buffer's watermark by
itself.

Deferred intake and the watchdog
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A descriptor that is set aside reveals its holes only when it is replayed, which can be up to the store's bound
after its ingress time, while the watchdog closes a filled hole at the commit of the last packet that its advance
moves. Without more, a channel could show no open hole for that long although one exists since the descriptor's
ingress time (RV2-5, RV3-3). The store therefore tells the watchdog which channels have entries, and the watchdog
counts such a channel as gapped from the ingress time of its oldest entry. Because a channel's descriptors are
judged in ingress-time order, its oldest entry is the first one it set aside since it last had none, so the time
never has to be found again while the channel keeps entries.

``aw_feed_arb_park`` sends two records on the arbiter's hole stream, ahead of gap recovery's fills:

.. list-table::
   :header-rows: 1

   * - Record
     - Sent when
     - Time
   * - ``AW_HEV_PARK_OPEN`` (6)
     - an entry is appended for a channel whose count is zero, by a divert or by a slot that parks
     - the appended descriptor's ingress time
   * - ``AW_HEV_PARK_CLEAR`` (7)
     - a replay pops the channel's last entry
     - none

The judge's hole and claim events have no ready and leave at s4 and s5, so the records take the cycles they leave
free. Opens wait in a queue of 32, which is enough because a channel has at most one open waiting, and a record
register in front of the output holds the next one. Clears are kept as one pending bit per channel and leave only
while no open waits, lowest channel first, so no clear overtakes its own open. The pop that empties a channel is
made at the replay's s2, whose hole event leaves at s4. The pending bit is set at s4 and the clear leaves at s5 at
the earliest, so it always follows the hole event of the slot that popped the last entry. When a channel sets a
descriptor aside again before its clear has left, the clear is dropped and no open is sent, so the watchdog keeps
the earlier time. A clear that leaves in the cycle of the new append counts as sent, and the append then sends an
open. ``a_open_wait`` in ``aw_feed_arb_park_chk`` allows an open 64 cycles in the record register, and the unit
tests saw at most 2 cycles from the append to the record.

The watchdog takes the records from its input registers past the event queue, as it does claims, so they are
never merged and never lost. The output side keeps, per channel, a set-aside flag, its time, a 9-bit hold counter
and a flag that says whether the set-aside time is older than the channel's other open time. An open sets the
flag and the time at the edge after its record (or, while a clear holds, only cancels the hold), and asks for a
refresh, whose compare stage orders the set-aside time against the head chain, the overflow mark and the claim
like the other times. A clear loads the hold counter with 258, and the flag drops when it runs out, 259 edges after
the record. The hole events of the descriptors replayed before the clear wait at most 240 cycles in the event
queue and the engine (see Full queue), so they reach the outputs first and the channel is never shown closed
between the two. ``wd_open`` and ``wd_since`` are formed after the output registers as the OR of the open flags
and, when the set-aside flag stands and the channel has no other open time or the set-aside time is older, the
set-aside time. A clear therefore takes effect at an exact edge, without waiting for a refresh slot.

Until the refresh has made its compare, a new set-aside time counts as the younger one. This errs only while that
time is less than a threshold old, so no decision changes: the open record leaves at most a few cycles after the
descriptor is set aside, and ``a_park_compared`` in ``aw_stale_wd_chk`` allows 128 cycles for the compare. The
descriptor is set aside when it reaches the head of the intake. From the ingress time to the open record the
sequencer tests saw at most 64 ns, except ``feed_seq_chaos_stall``, whose list port is ready one cycle in five,
with 600 ns. While the packet buffer holds the list port back, the intake stops and the record is late by as long,
as are the hole events of every descriptor waiting in the intake.

``a_park_order`` in ``aw_feed_arb_park_chk`` checks that every channel's descriptors leave the store in the order
they entered it, and ``a_park_reason`` that a slot parks only for a wait that the specification lists.
``a_park_state`` and ``a_park_time`` in ``aw_stale_wd_chk`` check the watchdog's set-aside flag and time against
the edges that the specification gives. ``feed_seq_park_records`` sets aside one channel behind its own walk and
one behind another channel's walk, and checks that each gets one open with its first entry's ingress time and one
clear after the hole events of its replays, and every sequencer test checks the records against the store's
counts. ``ctrl_wd_park`` drives the records into the watchdog against older and younger holes and a claim, a clear
voided on its last cycle and kept on the next, and records among hole events that fill the event queue.

Gap recovery
~~~~~~~~~~~~

``aw_gap_rec`` sits between the arbiter's operation stream and the packet buffer. Each operation passes a skid
buffer, whose output register is the compare stage, and then an execute stage that emits at most one list operation
per cycle into a four-entry queue towards the buffer. Plain operations (hold, apply, move, free) take one cycle,
and apply and move are stamped with the channel's epoch there. The stream is taken at one operation per cycle while
the buffer is ready.

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``aw_gap_rec``
     - the skid buffer and compare stage, the execute stage's registers, the slot picks, each channel's ``E`` and
       the slot whose request frame has not yet left
   * - ``aw_gap_exec``
     - the execute stage's decisions, the list operation queue, the count of GAP_OPEN operations not yet taken by
       the buffer, the watermark resync pacing and the fill outcome register
   * - ``aw_gap_slots``
     - the eight slots (channel, session, next awaited sequence, packets left, retry count, the deadline of the
       first request or of the next retry, the range of the request owed), their age order and the fill compares
   * - ``aw_gap_timer``
     - a register of ``ptp_time``, then ``ptp_time`` plus ``RETRY_TIMER`` and the per-slot deadline compares, each
       split into 32-bit halves over two stages
   * - ``aw_gap_rtx``
     - the header checksum pipeline and the 8-beat frame on ``m_rtx``
   * - ``aw_gap_epoch``
     - per channel the epoch, the advances since the start of the last completed sweep pass and since its end, and
       the advances owed
   * - ``aw_gap_evt``
     - the resync, line and gap event ports and the hole event stream to the watchdog

A fill candidate is compared with every slot in the compare stage: channel and session, and the low and high halves
of the next awaited sequence. The execute stage combines the halves. Because the execute stage is the only writer
of the slots, a fill candidate is held back for one cycle whenever the slots change in the cycle it would move up,
and then compared again. A hit appends the packet to the slot's gap list and advances the next awaited sequence
(both halves incremented in parallel, the high half by the stored carry of the low half). The fill that completes a
gap takes a second cycle for ``GAP_DONE`` and event 0x08. A miss frees the packet.

A slot is free only while the buffer has an idle gap list for it. Gap recovery counts the GAP_OPEN operations it has
queued that the buffer has not yet taken (``pb_gap_opened``), and a declaration finds a free slot only while
``pb_gap_idle`` exceeds that count. Otherwise it resyncs the channel with cause 3. A declaration takes the lowest
free slot, opens it in the buffer and logs event 0x07. The declaration carries the due time of the gap's first
request, and the slot's deadline is loaded with it, together with a flag that marks the deadline as that of the
first request. That expiry is taken like a retry's, except that the flag is cleared instead of the retry count being
raised. The first request therefore leaves when ``ptp_time`` reaches the due time, or at once when that time has
passed as the gap opens, and not when the gap is declared. A gap that completes or is cancelled before then frees
its slot, and the slot's expiry goes with it, so no request is sent.

Requests are kept per slot rather than in a queue, so ``m_rtx`` back-pressure never holds up the operation stream.
An expiry marks the slot's remaining range as owed, and the frame builder takes the oldest slot that owes a request
each time it is idle. A slot that is freed (its gap completed or cancelled) before the builder takes it drops the
request. When the first beat of the slot's frame is taken on ``m_rtx``, the slot's deadline is loaded with
``ptp_time`` plus ``RETRY_TIMER``. The timer ignores a slot from its expiry until that beat has left, so a retry
never falls due before the request it follows, however long ``m_rtx`` is held. Each later expiry owes the remaining
range again, three times at most, and the fourth resyncs the channel. Expiries and the watermark run as internal
operations in the execute stage. An internal operation waits for at most one operation of the arbiter, and is
dropped when its slot was written after it was chosen, because a write clears the slot's expiry until it has been
compared again.

A request frame is built from the slot's owed range and a snapshot of the ``RTX_*`` registers, both taken when the
builder takes the slot. The IPv4 header checksum depends only on the two addresses, so it is computed from the
registers in a four-stage pipeline that runs all the time, with the other fields delayed alongside it.
``seq_rtx_sent`` pulses in the cycle after each frame's last beat.

A resync, from any cause, frees the channel's slots one per cycle (``FREE_GAP``), then its apply queue
(``FREE_APPLY``). In the cycle of ``FREE_APPLY`` it logs event 0x04 and requests the epoch advance. For its own
causes it also sends the watchdog a RESYNC hole event, whose ``lo`` and ``hi`` are the ``E`` from which the new
epoch continues. The arbiter sends that event for its causes. The block keeps each channel's ``E`` from the
operation stream as a base and a small addend (the sequence after the last apply or move, the sequence after a
declared gap, or the arbiter's resync sequence), and the hole path adds them over two stages. For a gap larger than
4,096 packets the count is saturated at 4,097, so ``lo`` is the first missing sequence plus 4,097. That is at or
below the true ``E`` and above every sequence of the hole, so the watchdog removes the same records.

An epoch advance is made at once while the channel has none owed and fewer than 15 were made since the start of the
last completed sweep pass. Otherwise it is owed, ``seq_rsy_pend`` is set for the channel, and each owed advance is
made as soon as the budget allows, which is after a later ``tbl_sweep_pass``. Up to 14 advances can be owed, one
fewer than the budget, and a resync beyond that makes no further advance. With 15 owed, a packet stamped while
the channel is dark and decoded after the last owed advance can meet a stamp equal to the channel's epoch again
(``model/feed_epoch.m`` shows the case).

While ``pb_watermark`` is high and no watermark resync is running, the channel of the oldest open slot is resynced.
The next watermark resync waits until that resync's ``FREE_APPLY`` has been taken by the buffer and 16 more cycles
have passed, which covers the buffer's list update and its watermark register.

A FILL hole event carries the fill's sequence in ``lo`` and ``hi``, its ingress time and the operation's ``high``. A
RESYNC hole event carries the ``ptp_time`` at which the resync starts, and zero in ``high``. That holds for a
declaration that finds no slot or is too large as well, because the time such a declaration carries is its first
request's due time, which still lies ahead. The arbiter's hole events have no ready, so they always take the output
register of the hole stream. The block's own events (FILL and RESYNC) wait in a four-entry queue for cycles without
an arbiter event, and the execute stage makes a new one only when the queue and the two adder stages before it have
room. Line changes from the arbiter's line timers are kept as six pending bits and logged one per cycle, downs
before ups and lower lines first.

Instrument table pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

A feed operation accepted at edge ``A`` reads the RAM at ``R0`` (at the earliest ``A + 1``) and writes it at
``R0 + 6``, where its commit record is also loaded. Every write between its read and its own write is forwarded
to it, so back-to-back operations on one instrument behave as if sequential. The stale flag and a configured
entry's epoch take the channel epoch at the write edge. An order read takes the read port in its cycle, and the
feed loses that one read slot. An APB command is issued at the first free slot and holds later reads back until
its own write, so no later operation uses a stale channel or class.

The sweeper (``aw_inst_tbl_sweep``) visits the entries in address order. It takes every issue slot that has no
order read, APB command or feed operation to issue and no APB command holding reads back. A backlog of feed
operations would otherwise keep it out for as long as the backlog lasts, so the issue stage also counts the cycles
since the last visit. Once 9 cycles (``AW_TBL_SWEEP_DUE``) have passed without one, the next visit is due and goes
ahead of any APB command and feed operation at the next slot that has no order read and no APB block. An APB block
lasts at most 5 cycles after a command issued just before the visit fell due, and order reads are at least 8 cycles
apart, so a due visit is issued within 16 cycles of the one before. Under a feed backlog alone the sweeper takes
one slot in 10, and the feed the other nine. The order read timing is unchanged, and an APB command waits at most
one slot for a due visit. A visit is issued like a feed operation and passes the same read-modify-write stages
(``aw_inst_tbl_rmw``) with the same forwarding, so it is ordered against every write to its entry. At its write
edge it sets the stale flag of a configured entry whose epoch differs from its channel's epoch in that cycle and
leaves every other field as it was. A visit writes no commit record. ``tbl_sweep_pass`` is high in the cycle after
the write edge of entry ``N_INST - 1``, and the next pass starts at entry 0.

A pass lasts until the sweeper has had ``N_INST`` issue slots, and never longer than ``16 x N_INST`` cycles.

.. list-table::
   :header-rows: 1

   * - Load
     - Pass at ``N_INST`` = 16,384
   * - feed idle, no order reads
     - 16,384 cycles (41.9 µs)
   * - feed idle, an order read every 8 cycles
     - 18,725 cycles (47.9 µs)
   * - one line's densest message stream (45 messages per 1,498-byte frame, 0.24 operations per cycle), an
       order read every 8 cycles
     - about 25,800 cycles (66 µs)
   * - an operation waiting in every cycle, as while the decoder drains a backlog at its peak
     - 163,840 cycles (419 µs)
   * - bound under any load
     - 262,144 cycles (671 µs)

``inst_tbl_sweep_1k`` measures the first three at ``N_INST`` = 1,024 (1,024, 1,170 and 1,603 cycles, the last
with the feed offered in 24% of cycles). ``inst_tbl_saturated_1k`` measures 10,240 cycles under a feed backlog
alone and 10,556 cycles with order reads every 8 cycles and APB commands added. Because a pass always ends, an
owed epoch advance is made within two passes, as the interface specification states under Resync.

Order path
----------

The parser checks the frame and fields and maps the session to a client. The risk pipeline samples the table
entry, channel epochs, watchdog state and time at one edge, evaluates the instrument gate, collar and quantity
checks, computes the notional in a three-stage multiply, refills the client's token bucket, checks the client's
exposure, takes the kill state at the decision edge and formats the result. Output FIFOs absorb back-pressure.
The parser throttles ``tready`` when the FIFOs could not take the orders in flight and leaves one slot free
when the kill controller has a mass-cancel to send. Well-formed orders are at least 8 cycles apart, and the
credit engines rely on it: no two orders touch a bucket or the exposure engine at once.

Order pipeline stages
~~~~~~~~~~~~~~~~~~~~~

Edge ``n`` is the ``n``-th edge after the one that takes the order's last beat. A register loaded at edge ``n``
belongs to stage ``n``.

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered
   * - 0
     - parser beat registers, beat count, ``tkeep`` flag, session
   * - 1
     - parsed order: field checks, malformed flag, session map
   * - 2
     - order fields enter the pipeline and travel with it; multiplier operands
   * - 3
     - table read request; multiplier stage 1
   * - 4
     - ``ptp_time`` and channel epochs (the sample point); the table samples the read address
   * - 5
     - notional product
   * - 6
     - table entry (loaded by the table); notional captured; the client's bucket level, last tick and
       ``RATE``
   * - 7
     - entry flags; epoch of the entry's channel; class threshold and maximum quantity; collar compares;
       the client's ``LIMIT``; low half of the tick span; tokens short of one and the bucket cap
   * - 8
     - watchdog state of the entry's channel as of edge 4 (dark, gap open and open time, which the watchdog
       loads at edge 7 from the inputs of edge 4); threshold floor, quantity compare; low half of the
       headroom ``LIMIT`` minus notional; high half of the tick span
   * - 9
     - both halves of the gap age; instrument kill map read request; high half of the headroom; ticks to
       credit, capped at 65,535
   * - 10
     - threshold compare and gate reason; the kill controller samples the map address; the two 16 x 8 parts
       of rate times ticks; the order enters the exposure engine with its client's open exposure
   * - 11
     - the kill controller registers the map word; token product; the open exposure against the headroom
       (both halves) and the low half of exposure plus notional
   * - 12
     - rate and exposure verdicts, the refilled level with and without one token, the high half of the new
       exposure; kill scopes (the decision point)
   * - 13
     - final reason and the decision; an order that reached the RATE check writes its bucket back, and an
       accepted new or replace order writes its exposure
   * - 14
     - message queue push
   * - 15
     - first output beat, valid in the cycle that ends at edge 16

Token buckets
~~~~~~~~~~~~~

Each client's level, last tick and tick-set flag are in flops, read at edge 6 and written back at edge 13, so
the write of one order is in place before the next order reads at its own edge 6. The refill is computed from
the order's decision time without a divide: the tick span is a 54-bit difference in two halves, capped to 16
bits, and multiplied by the rate as two 16 x 8 parts. The verdict needs no full sum, because with a cap of at
least one token the refilled level is below one token exactly when the product is below the tokens short of
one. A ``cfg_rate_wr`` pulse fills the bucket at once. An order whose client is filled between edges 6 and 13
is judged on the bucket it read and does not write back, so the fill stands.

Exposure engine
~~~~~~~~~~~~~~~

The open exposure of every client is in flops, reset to zero. One engine applies releases and reservations in the
order of their apply edges, so every operation sees all earlier ones. An order holds the engine from edge 10 to its
write at edge 13: it compares the exposure against the headroom precomputed at edges 8 and 9 (exposure plus
notional is above the limit exactly when the exposure is above the limit less the notional, and always when the
notional is above the limit), and adds its notional when the final decision accepts it. A release takes two cycles,
a low-half and a high-half subtraction whose borrow refuses a release larger than the exposure. The high half is
subtracted in the first cycle both with and without the low half's borrow, so the second cycle only picks one, and
the refusal and the write of the exposure array follow a 2:1 select rather than a 32-bit subtraction. Its report is
checked one cycle after its last beat, six cycles before its apply edge. It enters the engine at the first free
cycle in which it does not run into an order, and not ahead of an order whose decision point is before its apply
edge. Reports end at least 4 cycles apart and orders 8, so a release due at or before an order's decision point
always goes first, and one due after it waits at most until the order's write. Two releases queue at most. Readback
for the ``EXPOSURE`` registers reads the flops directly and answers two cycles after the request.

Both reads of the exposure are registered a cycle ahead, so that the compare and the low-half sum or difference
start from a flop rather than from a 64-way read. An order's exposure is registered at edge 10, with a release
that writes at that edge forwarded into it. No order writes then, because orders are eight cycles apart. A
release's exposure and amount are taken for the release that will head the queue in the next cycle. That is a
queued release, or the report still being received, whose client and amount are known from its first two beats
(``ep_next_client``, ``ep_next_amount``). A write at the same edge to the same client is forwarded. Every
operation therefore sees all earlier ones as a direct read would (assertions ``a_head_expo_current``,
``a_head_amount_current`` and ``a_res_expo_current``).

Execution reports
~~~~~~~~~~~~~~~~~

``aw_exe_parse`` checks each report at one beat per cycle and hands a well-formed release to the exposure
engine or a malformed report to the event queue. Refused releases and malformed reports share the
``AW_EVP_EXE`` port, a refusal first, and malformed reports wait in a four-entry queue behind it.

Staleness watchdog
~~~~~~~~~~~~~~~~~~

The watchdog has three parts. The liveness part keeps the last ingress time of every channel on feed lines A and
B, taken from the receivers' descriptors, and compares each with ``ptp_time`` minus ``LINE_TIMEOUT`` in halves
over three stages. A channel is dark when neither line is live or when the sequencer holds its resync for a sweep
pass (``seq_rsy_pend``). The hole engine (``aw_stale_wd_hole``) keeps the hole records and applies the
sequencer's hole events. Its stage 3 row update is in ``aw_stale_wd_hole_row`` and its stage 4 chain walk in
``aw_stale_wd_hole_chain``. The output side (``aw_stale_wd_out``) holds the per-channel state that the orders see,
applies the table's commits, and loads ``wd_open`` and ``wd_since``.

Hole records
^^^^^^^^^^^^

Each channel has one row of 32 slots in a two-port RAM. A slot is a hole record:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid, open
     - 2
     - the slot holds a hole; the hole still has a missing sequence
   * - member
     - 1
     - the hole is on the head chain (below)
   * - next
     - 6
     - while open, the next open hole above it; once filled, the next open hole as it was at the fill
   * - low
     - 64
     - while open, the first missing sequence minus one; once filled, the close sequence
   * - high
     - 64
     - the last missing sequence
   * - time
     - 64
     - the reveal time

Holes do not overlap, and because packets are judged in ingress-time order the reveal times rise with the
sequence numbers. The ``next`` pointers therefore only point upwards, and a filled hole's close sequence is the
``low`` field of its ``next`` hole, or the fill's highest sequence seen when there is none, with no arithmetic. A
fill in the middle of a hole takes a free slot for the upper part. A filled hole is freed when the last
committed sequence of its channel reaches its close sequence, which the engine tests for every slot on each
operation of the channel.

The channel's open time is the reveal time of its lowest hole. The holes that will be the lowest in turn form
the head chain: the lowest hole, and after each filled member the hole its ``next`` names. A filled hole that is
not a member closes no later than the member below it, and its reveal time is later, so it never sets the open
time. Members are freed only when the output side has passed them.

Hole engine
^^^^^^^^^^^

Hole events are registered into a 16-entry queue. An entry holds ``lo``, the time, and ``hi`` or, for a fill,
``high``, because no operation uses both. The engine takes one operation per cycle, either a queued event
or an advance request from the output side. An advance goes first unless the queue holds 8 or more events or the
head event has waited four cycles. Claim events and set-aside records do not enter the queue. They do not depend on
the records, so the output side applies them directly and refreshes the channel's outputs.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - pick; row read issued; low halves of ``lo - 1`` and ``hi + 1``
   * - 1
     - row and channel state registered; high halves of ``lo - 1`` and ``hi + 1``; the first two steps of
       the head walk
   * - 2
     - every slot against the event's sequence and the last committed sequence, in 32-bit halves; the last
       two steps of the head walk over the pops made since the last update
   * - 3
     - hit, free slot, split, fill, close sequence, resync removal, merged entry, late pop and lazy frees; the new
       row
   * - 4
     - row write; the head and the three members after it; update to the output side

The head walk over up to four pops is split between stages 1 and 2. Stage 1 takes the first two steps on slot
numbers from the row as read or forwarded, and registers the head and both members reached as one-hot vectors.
The walks of stages 2 and 4 keep each slot they reach as a one-hot vector, so each step is one AND-OR over the
row rather than a select on the index that the step before produced. Stage 3 reaches the low field of a filled
hole's successor the same way, from the lowest hit slot as a one-hot vector. Stage 4 also forms, for every slot in
parallel, the slot two steps on, and reaches the member after the head from the head and every later entry
from the entry two before it, each in one step, so its walk is three steps deep.

A channel with an operation in stage 1, 2 or 4 waits. An operation in stage 3 can be followed at once, because
the follower takes the new row and head from stage 4. A hole event therefore reaches the outputs 9 edges after
it is presented when nothing waits, so an order sees it when its sample point is 6 or more edges later. A hole's
age counts from its reveal time and thresholds are at least 1,000 ns, so this latency shows only in removals by a
resync or a cleared claim, which orders see that much later.

The follower of an operation that replaced or stepped the head walks none of the pops made before that update
lands, and counts its own pops from the cycle after. Those pops belong to the old chain, which the output side
drops with the update.

Full queue
^^^^^^^^^^

The engine serves a channel at most every third cycle, and the sequencer can present hole events of one channel
faster than that for as long as its input lasts. Its arbiter judges one descriptor every two cycles, a slot can
emit a hole event and a claim event, and gap recovery adds a fill for each recovery-line packet it appends. Two feed
lines that reveal and fill a hole with every packet, and a recovery line that fills an older gap, each at one packet
per 8 cycles, already give three events per 8 cycles on one channel. No queue depth covers such a run, so the
watchdog merges events instead of dropping them.

An event that finds the queue full starts a merged entry for its channel, and every later event of the channel
joins that entry until it enters the queue. The entries are kept in flops beside the queue, one per channel:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - pending
     - 1
     - the channel has a merged entry
   * - resync only
     - 1
     - only resyncs were merged, and the sequence is the last one's ``E``
   * - open
     - 1
     - an open was merged, and the time is the first one's reveal time
   * - plus one
     - 1
     - the sequence is an open's last missing sequence, so the mark takes it plus one
   * - time
     - 64
     - the first merged open's reveal time, or else the first merged event's time
   * - sequence
     - 64
     - the highest sequence seen by the last merged open or fill

A merged entry takes any free place in the queue ahead of new events, in round-robin channel order. An entry that
leaves in the cycle its channel merges an event takes that event along. An event of a channel without an entry
goes to the queue only while no entry waits, and otherwise starts one.

The engine replays an entry of resyncs alone as a resync at the last ``E``. Any other entry (operation code 7)
drops every record of its channel and the head chain, and sets the overflow mark as a lost-event mark. The mark
takes the reveal time of the head after the pops already made, or the entry's time when there is no head. A standing
mark keeps its own time when that is older, compared in halves across stages 3 and 4. The mark takes the entry's
sequence, and while it stands every fill moves that sequence up to the fill's highest sequence seen. A follower of
the channel in stage 1 takes the mark as stage 4 leaves it. Each merged entry is counted and logged like a hole that
finds no record.

The merge keeps the outputs at least as conservative as the records would have been, for these reasons:

- No event is lost. Each one is queued or merged, and the queue is written only when it has room (assertions
  ``a_hole_taken`` and ``a_hole_queue_room``).
- The mark is at least as old as every hole it stands for. Reveal times rise with the sequence numbers of a
  channel, so the head's reveal time is the oldest of the dropped records, and a merged open is no older than a
  standing head.
- The mark clears no earlier than those holes would close. A filled hole closes at the commit of the sequence before
  the next open hole, or of the highest sequence seen at its fill, so never above the highest sequence seen by then.
  The entry's sequence is the highest seen by its last event, and later opens and fills move it up. The mark clears
  at the commit of that sequence, which the table reaches only after every packet below it is applied, or at a
  resync above it, which removes the same holes under the exact rule.
- The mark never blocks for good. Its sequence has already been seen on the channel, so it is committed once the
  channel's packets up to it are applied.
- A merged hole shows in time. While the queue is full it holds 8 or more events, so events go first and the head
  waits at most two cycles for its channel. A place therefore frees at least every third cycle, and round robin over
  32 channels lets an entry into the queue within 97 cycles (``a_merge_wait`` allows 100). In the queue the head
  waits at most four cycles behind advances and three for its channel (``a_event_wait`` allows 7), so an entry
  reaches the engine within 16 x 8 = 128 cycles and the outputs 10 edges later. Every hole, merged or not, shows
  within 240 cycles (614 ns) of its event, before its age can reach the 1,000 ns floor of the thresholds.

Output side
^^^^^^^^^^^

Per channel, the output side holds the head's reveal time, the four chain entries from the head on (close
sequence and the reveal time of the next member), the overflow mark, the claim, the last committed sequence and
the outputs. A commit presented in the cycle ending at edge 5 is registered there, compared with the head entry's
close sequence and the mark's sequence in halves, and decides at edge 7. A pop moves the entries up, loads the
next member's reveal time and asks the engine to advance the head. The new open time is the oldest of the chain,
the mark and the claim, chosen from time comparisons made in the compare stage.

The compare stage reads the head entry's close sequence and the mark's sequence at the commit's channel, not at
the channel picked for the slot, because only a commit uses them. Each time comparison is made between the
stored values and between the values that an engine update or a claim landing in that cycle forwards, and the
forward hits select among the results, so the channel compares behind a hit do not come before a 64-bit compare.

An engine update carries four chain entries. Pops made between the engine's read and the update skip the entries
they used, and an update that lands while a commit is being compared is the state the commit is compared with.
Consecutive members close at least two commits apart, and these are applied at their commit down to one commit
per cycle. An update that moves the head at the edge where a commit decides voids that commit's pop, and the
engine then steps over a head whose close sequence is already committed. Idle cycles refresh the outputs of
channels whose state the engine changed, lowest channel first. The refresh pick is registered from the request
vector as it will stand after the edge.

The overflow mark is kept on the output side. A hole that finds no free slot sets it, or a fill whose upper part
finds none, with the hole's reveal time when the mark is not set, and every later hole of the channel moves the
mark's sequence up. A merged entry sets it with the time and sequence the engine chose, and flags it as a lost-event
mark so that the engine moves its sequence at fills too. A commit at or above the mark's sequence clears the mark
and its flag, as does a resync above it.

Cost
^^^^

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Hole records
     - 32 rows of 6,432 bits (205,824 bits), 140 register-file macros of 32 x 46
   * - Engine pipeline rows (stages 2 to 4)
     - 19,296 flops
   * - Output side, 926 bits per channel
     - 29,632 flops
   * - Set-aside state, 75 bits per channel
     - 2,400 flops
   * - Event queue
     - 3,200 flops
   * - Merged entries, 132 bits per channel
     - 4,224 flops
   * - Line liveness
     - about 4,200 flops

Limits
^^^^^^

- The engine follows a busy channel every third cycle at best. A channel whose hole events come faster for long
  has them merged, and its gap then shows through the overflow mark until the table commits the highest sequence
  that the merged events saw, however few holes are really left.
- The merge relies on reveal times rising with the sequence numbers of a channel. An entry that spans a session
  resync to lower sequence numbers takes the new session's sequence, so holes of the old session that the resync
  kept are cleared with the mark. An entry of resyncs alone that go down keeps the records between the two ``E``
  values.
- Four pops can be made between two engine updates of a channel; a fifth waits for the next update.
- A resync that leaves a filled hole below the lowest open hole drops that hole from the head chain.
- One claim time is kept per channel, that of the last CLAIM_OPEN. The arbiter sends CLAIM_OPEN with the oldest
  standing claim's time on every claim change, and CLAIM_CLEAR when no claim stands.
- A fill must reach the watchdog before the commit of its close sequence is presented, and a fill of a hole that a
  merged entry dropped before the commit of the mark's sequence. A head that is filled only
  after its close sequence was committed leaves at the channel's next commit.

Kill controller
~~~~~~~~~~~~~~~

Kill state of the global, client and channel scopes is in flops, and the instrument map is a RAM of 64-bit words
updated by read-modify-write (``aw_kill_map``). A latch does not wait for its mass-cancel. Every source sets its
state bit in the cycle it fires, or pushes its instrument op into the map queue, whose queued and staged ops
already override the map for reads. The first source of a cycle to latch a target owns its record, in the
order reset or APB, pin 0, pin 1, all lines down, reject rate.

Each new latch owes one mass-cancel and one kill event. The mass-cancels are kept in a record slot per source
(reset, APB, APB instrument result, each pin's scalar and instrument kill, lines down) and a queue for
reject-rate kills, and enter a 17-entry FIFO towards the risk pipeline. Reset and APB records go in the cycle
after their latch into room kept for them, the others while the FIFO has more than that room. Reject-rate and
pin records are staged for one cycle before they are queued, because whether a latch is new is known only late
in its cycle, behind the rearm judgement.

Kill events leave one per cycle and never wait for room in the FIFO, because the kill count and the event stamps
follow them. They are taken in the order reset or APB, instrument result, pin 0, pin 1, reject rate, then the
all-lines-down slot. A pin's scalar kill reports its event from its staged record, apart from its mass-cancel,
which may still wait in the pin's record queue. An instrument kill reports its event from the map result that
finds it new, apart from its mass-cancel. Each of these events is held in a register of its own only while a
higher one is taken, so it leaves within four cycles of the pin's latch or of the map result, as assertions check.
A reject-rate kill keeps its event in a register of its own as well. The all-lines-down slot reports its event as
soon as its record enters it, and frees the slot once both the event and the mass-cancel have left. Its latch
waits for the slot, so the trigger holds back.

An instrument kill is new only when the map finds its bit clear. An op staged while the queue is empty starts its
read-modify-write from the stage and reaches the queue head at the edge its read returns. The result (a new kill,
or the old bit that judges a rearm) is taken from the read word in that cycle, a cycle ahead of the write, so the
event of a new instrument kill is registered two edges after its op is staged. Ops ahead of it in the queue (three
cycles each) and risk pipe reads, which own the read port in their sample cycle, delay it. Each map op source
(APB, pin 0, pin 1) queues the records of its new instrument kills, four deep, ahead of its slot, and the queue
head starts its read-modify-write once its source's record queue has room. Writes to ``KILL_CMD`` and ``REARM``
wait while a source has two instrument kills in its record queue or in the map queue, and ``PIN_MAP`` writes while
a pin has. Two writes can pass before the count shows the first one's op, and a pin remapped while it rises pushes
one more, so the record queue always has room and a map result never waits for a mass-cancel.

A pin never waits to latch. It arms while its synchronized level is high: once per assertion, again whenever
``PIN_MAP`` names another kill, and at the end of initialization, because no pin arms before ``sys_ready``. It
latches at the next edge. A pin held high through reset therefore latches its kill shortly after the reset kill,
and a remap while the pin is high latches the new target within four edges of the write, while the old target keeps
no pin cause. A kill that is already latched owes no second mass-cancel. Each pin queues the records of its scalar
kills, four deep, ahead of its slot, for their mass-cancels only. A pin latches a new kill only after an APB write
(a rearm of its target or a new map), and writes to ``KILL_CMD``, ``REARM`` and ``PIN_MAP`` wait while a pin's
queue holds two records (three of its mass-cancels owed, counting the one in its slot). Two writes can pass before
the count shows the latch of the first, and the pin may also latch the kill it was mapped to before them, so the
queue always has room.

The instrument map queue takes the APB op and an instrument kill of each pin in the same cycle, staged in that
order, so a rearm and a pin kill of one instrument in one cycle leave it latched. A pin pushes an instrument kill
once per target, until a rearm of that instrument is pushed, because a kill in the queue or the map stays latched
until then. The queue holds 8 ops. ``KILL_CMD``, ``REARM`` and ``PIN_MAP`` writes pass only while it holds at most
3. Two writes that pass on one count add at most four ops between them and the pins (one pin remapped twice, with
the target it had and the other pin's one pending target), so the queue never holds more than seven. A rearm that
clears a target in the cycle a source latches it again is accepted, and the new latch owes its own mass-cancel. A
rearm pair is refused when its target is not latched at the second write. A global, client or channel rearm is
judged in the cycle of that write, an instrument rearm by the old bit its map write finds, and a target outside its
scope's range is refused at once.

``kc_kill_room`` is low while the mass-cancel FIFO holds more than 12 requests, while the map queue holds more
than 3 ops, while a pin's record queue holds two records, while a source has two instrument kills queued or in
the map queue, and while a client's reject-rate cause is being judged for a rearm. ``kc_pin_room``, which holds
``PIN_MAP`` writes, is low only in the map queue, pin record and pin instrument kill cases.

The reject-rate buckets (``aw_kill_rej``) are in flops and updated by a pipelined engine fed from the
decision record of every order, which is presented one edge after the decision point: tick span, capped ticks,
leak times ticks in two 16 x 8 parts, then the level and the kill at stage 5. The engine can take a reject in
every cycle, and rejects of different clients overlap. A reject whose client still has a reject in flight is
slow: it takes the tick of that reject as its last tick, reads the level again at stage 5, when the earlier
reject has written it, and is judged at stage 6. The judged level and tick are registered before they are
written into the bucket of their client, because they fan out to every client's flops. The bucket therefore
changes one cycle after the judgement, and a read of that client in between (an issue, or the level read of a
slow reject) takes the registered write instead. A kill therefore latches 7 edges after the reject's decision
point, or 8 edges for the second of two rejects of one client less than six cycles apart.

Rejects arrive 8 cycles apart except an order followed at once by a short frame, and the next frame is then at
least 8 cycles away. Only two cases, both excluded by this spacing, would make a reject wait: a slow reject of
its own client in flight, and a slow reject taken in the cycle before, which keeps two judgements out of one
cycle. Every counted reject therefore enters the engine in the cycle its record arrives, and an assertion checks
that none waits, so no reject-rate kill latches later than 8 edges after its decision point.

A ``REJECT_RATE`` write empties the bucket at once. A reject of the client already in the engine keeps its kill
but not its count, and one still queued is dropped. A slow reject that meets such a write before its stage 5 is
judged on the emptied bucket.

The engine also judges the reject-rate cause for a client rearm. For the first write, a probe with the tick of
the write reads the bucket in the first free issue slot after every reject counted before the write has been
judged. Rejects never wait for the probe. Because the spacing lets at most two rejects issue in a row, the
probe issues within two cycles of the last such judgement, and a reject of its client counted after the write
is judged at least five cycles after it issued, so the probe always reads before that reject writes. A reject
whose decision record arrives in the cycle of a rearm write is not seen by that write.

For the second write the engine keeps an answer while the pair is open: the client's level at a tick and the
cause at that tick and the next, for none to four rejects of the client counted after the level was taken at
the same tick. The first write's probe seeds it, every judged reject of the client replaces it with its own
result, and a probe in any free issue slot refreshes it while none of the client's rejects is pending. Every
reject carries the epoch of the last first write, so the engine counts the client's rejects still queued or in
flight behind the answer. ``kc_kill_room`` holds the second write until the answer is of the current tick with
at most two such rejects. The control unit passes the write on two cycles after it sees the room, so the write
meets at most four, and the table gives its answer without a wait. A new reject does not drop the answer,
because a fresh probe would then hold the write for as long as the client sends. With the client's rejects 8
cycles apart, or in pairs 9 cycles apart, the unit testbench measures a wait of at most 16 cycles. A second
write that finds more later rejects, a later reject of another tick, or a tick two past the answer's is
refused. A ``REJECT_RATE`` write of the client drops the answer, and it also ends the pair.

The all-lines-down trigger registers its condition (``KILL_AUTO[0]``, lines A and B down, one of them up
since reset) and latches the global kill at the next edge, two edges after the line state changes. The pins
and their record queues are in ``aw_kill_pin``, rearm pairing and the causes (pins, lines down, reject rate)
in ``aw_kill_rearm``, the reject-rate engine in ``aw_kill_rej`` with the second write's answer in
``aw_kill_rej_ans``, and the record slots, the mass-cancel FIFO and the kill events in ``aw_kill_rec``.

Control unit
------------

The APB4 completer registers each access and decodes it in the next cycle. Every register group (own
registers in ``aw_ctrl_regs``, configuration, counters, client settings, event ring) presents its read word and
hit flag to one
register stage, and the groups are merged into ``prdata`` in the cycle after, so a plain read takes two wait
states. A write whose ``pstrb`` is not 0xF is answered in the decode cycle with ``pslverr`` and reaches no
register and no unit. Accesses that need another unit wait in ``pready``: ``INST_CMD`` for the table,
``KILL_INST`` for the kill map, ``KILL_CMD`` and ``REARM`` for ``sys_ready`` and ``kc_kill_room``, ``PIN0_MAP`` and
``PIN1_MAP`` writes for ``kc_pin_room`` (in the decode cycle), and a read of
``EXPOSURE_LO`` for ``rp_expo_valid`` after a one-cycle ``ctl_expo_req``. That read keeps the upper half of the
returned exposure for ``EXPOSURE_HI``. ``irq`` is registered from ``IRQ_STATUS`` and ``IRQ_ENABLE`` and held low
until ``sys_ready``.

Client settings (``aw_ctrl_credit``) are flops. ``LIMIT_LO`` writes go to one holding register, and a
``LIMIT_HI[c]`` write loads both halves of client ``c``'s limit in the same edge, so the risk pipeline never sees
half of a new limit. Writes to ``RATE[c]`` and ``REJECT_RATE[c]`` raise ``cfg_rate_wr[c]`` and ``cfg_rej_wr[c]``
for the cycle in which the new value is first presented.

Event ring
~~~~~~~~~~

The nine event ports are captured in the cycle they are reported. Each port has a queue of four events, and a
record queue of 16 entries keeps, for every cycle with events, the mask of ports captured and ``ptp_time`` of
that cycle. The drain takes the oldest record and pops its ports lowest first, one event per cycle, so the events
of one cycle enter the ring in port order with one stamp. An event is lost at capture only when its port queue
or the record queue is full. The queues are sized for bursts: four consecutive cycles with all nine ports
reporting are captured whole. Only a sustained rate above one event per cycle, which the sources do not produce
in normal operation, loses events at capture, and those are counted in counter 63 like the ring's own drops.

The ring is 1,024 entries of 104 bits (stamp, code, data) in ``aw_ram_1r1w``. A drained event is written one
cycle after it is picked, or dropped when the ring is full and no pop is applied in that cycle. The oldest entry
is held in a register that feeds ``EVT_TIME_LO``, ``EVT_TIME_HI``, ``EVT_CODE`` and ``EVT_DATA``. An
``EVT_POP`` write is applied one cycle after it completes. The next entry is then read from the RAM and loaded
one cycle later, or taken from the write stage when it is written in the pop's own cycle, and accesses to the
event registers wait in the decode cycle until the load is done. The fields read between two pops therefore
always belong to one entry.

Counters
~~~~~~~~

Every counter first registers its increment for the cycle, the sum of all its sources, and adds it to its
32-bit value in the next cycle. Receiver drops of one cause on three lines, the two outcome ports of the
sequencer on one line and outcome, and the losses of one cycle (up to nine at capture and one at the ring) are
all counted in full. ``COUNTER_CLEAR`` zeroes every counter and drops the increments in flight, so every event
sampled at or after the clear's completion edge is counted. ``WD_OVERFLOW`` counts the watchdog's event port and
is not cleared by ``COUNTER_CLEAR``.

The register addresses, fields and counter indices are kept in one table, ``sw/aw_regs.txt``. The script
``sw/gen_regs.py`` writes ``sw/aw_ptr_regs.h`` and ``rtl/include/aw_regs.vh`` from it, and with ``--check
doc/interface.rst`` compares the table with the register table of the specification.

Reset and initialization
------------------------

Every unit with a RAM runs its own initialization pass after reset and reports it done. The control unit
combines these into ``sys_ready``, which opens the stream inputs and the APB accesses that touch a RAM, a kill
or a rearm.
