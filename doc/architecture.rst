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
     - per-channel sequence state, reorder ring, line timers, channel epochs, list operations
   * - Message decoder
     - ``aw_msg_dec``
     - channel scheduling, cell reads, message split, update operations
   * - Instrument table
     - ``aw_inst_tbl``
     - table RAM, feed read-modify-write pipeline, band multiply, order read port, commit records
   * - Staleness watchdog
     - ``aw_stale_wd`` (``aw_stale_wd_hole``, ``aw_stale_wd_out``)
     - per-line liveness, hole records, head chain, overflow mark and claim per channel
   * - Order parser
     - ``aw_ord_parse``
     - order framing and field checks, session map, ingress spacing
   * - Risk pipeline
     - ``aw_risk_pipe``
     - the 16 decision stages, notional multiply, output formatting and FIFOs
   * - Kill controller
     - ``aw_kill_ctl``
     - kill state of every scope, sources, rearm, mass-cancel requests
   * - Control
     - ``aw_ctrl``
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
operation walks a list. A held packet is found again through the reorder ring, an entry of which counts only
when the descriptor's held state, channel, session, sequence and the channel's hold generation all match.

The decoder takes apply-queue heads round robin and sends one update per message to the table. The table reads,
merges and writes one update per cycle, forwarding in-flight writes, and reports each update on its commit
interface.

Order path
----------

The parser checks the frame and fields and maps the session to a client. The risk pipeline samples the table
entry, channel epochs, watchdog state and time at one edge, evaluates the instrument gate, collar and quantity
checks, computes the notional in a three-stage multiply, takes the kill state at the decision edge and formats
the result. Output FIFOs absorb back-pressure. The parser throttles ``tready`` when the FIFOs could not take the
orders in flight and leaves one slot free when the kill controller has a mass-cancel to send.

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
     - table entry (loaded by the table); notional captured
   * - 7
     - entry flags; epoch of the entry's channel; class threshold and maximum quantity; collar compares
   * - 8
     - watchdog state of the entry's channel as of edge 4 (dark, gap open and open time, which the watchdog
       loads at edge 7 from the inputs of edge 4); threshold floor, quantity compare
   * - 9
     - both halves of the gap age; instrument kill map read request
   * - 10
     - threshold compare and gate reason; the kill controller samples the map address
   * - 11
     - rate slot; the kill controller registers the map word
   * - 12
     - exposure slot; kill scopes (the decision point)
   * - 13
     - final reason and the decision
   * - 14
     - message queue push
   * - 15
     - first output beat, valid in the cycle that ends at edge 16

Instrument table pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

A feed operation accepted at edge ``A`` reads the RAM at ``R0`` (at the earliest ``A + 1``) and writes it at
``R0 + 6``, where its commit record is also loaded. Every write between its read and its own write is forwarded
to it, so back-to-back operations on one instrument behave as if sequential. The stale flag and a configured
entry's epoch take the channel epoch at the write edge. An order read takes the read port in its cycle, and the
feed loses that one read slot. An APB command is issued at the first free slot and holds later reads back until
its own write, so no later operation uses a stale channel or class.

Packet buffer
~~~~~~~~~~~~~

Lists are kept in registers (head, tail and count per held list, apply queue and gap list) over link RAMs, and
every list operation takes three stages: accept and read, register, update. The free list is a chain of
segments, so a packet, a whole list or the initial set of cells is freed by one write. Reset makes the free list
one segment over every cell, so the buffer is ready one cycle after reset. A walker returns one free cell every
two cycles into a prefetch that keeps each receiver's offer full. Each receiver keeps one free cell in hand, taken
ahead of need.

Feed sequencer
~~~~~~~~~~~~~~

Intake takes a descriptor on even cycles and the advance engine steps on odd ones, so the ring and every channel
field have one user in any cycle. A descriptor between ``E`` and the highest sequence seen must look the ring
up, and its lookup finishes four cycles after the next intake slot. The lookup therefore writes its own bank of
the descriptor meta RAM, each ring entry names the bank of its cell, and the list operations leave through two
queues filled and drained in turn, so a lookup never costs an intake slot. Each channel counts its open lookups,
so checks of different sequences never wait for each other, and a check for a sequence whose lookup is still
open is a duplicate at once. Each channel also keeps its lowest held sequence above ``E`` while that is known, so
a packet at ``E`` learns at once whether its successor is held, and probes the ring only when the lowest is
unknown after an advance of unknown length. A packet at ``E`` waits only for the lookups that decide it. Every ring and
meta write is forwarded to the reads in flight for the same slot. A descriptor beyond the window waits while its
channel's advance is running, so it is never judged against an ``E`` that is still moving. The meta RAM's held
state is cleared by an init pass of ``BUF_CELLS`` cycles.

Kill controller
~~~~~~~~~~~~~~~

Kill state of the global, client and channel scopes is in flops, and the instrument map is a RAM of 64-bit words
updated by read-modify-write (``aw_kill_map``). A kill latches at once. Its mass-cancel joins a queue towards the
risk pipeline, and a pin whose mass-cancel finds the queue full keeps it owed and pushes it when there is room.
A write to ``KILL_CMD`` waits in ``pready`` while the queue is nearly full.

Staleness watchdog
~~~~~~~~~~~~~~~~~~

The watchdog has three parts. The liveness part keeps the last ingress time of every channel on feed lines A and
B, taken from the receivers' descriptors, and compares each with ``ptp_time`` minus ``LINE_TIMEOUT`` in halves
over three stages. A channel is dark when neither line is live or when the sequencer holds its resync for a sweep
pass (``seq_rsy_pend``). The hole engine (``aw_stale_wd_hole``) keeps the hole records and applies the
sequencer's hole events. The output side (``aw_stale_wd_out``) holds the per-channel state that the orders see,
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

Hole events are registered into a 16-entry queue. The engine takes one operation per cycle, either a queued event
or an advance request from the output side, which goes first unless the queue holds 8 or more events.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - pick; row read issued; low halves of ``lo - 1`` and ``hi + 1``
   * - 1
     - row and channel state registered; high halves of ``lo - 1`` and ``hi + 1``
   * - 2
     - every slot against the event's sequence and the last committed sequence, in 32-bit halves; the head
       walked over the pops made since the last update
   * - 3
     - hit, free slot, split, fill, close sequence, resync removal, late pop and lazy frees; the new row
   * - 4
     - row write; the head and the three members after it; update to the output side

A channel with an operation in stage 1, 2 or 4 waits. An operation in stage 3 can be followed at once, because
the follower takes the new row and head from stage 4. A hole event therefore reaches the outputs 9 edges after
it is presented when nothing waits, so an order sees it when its sample point is 6 or more edges later. A hole's
age counts from its reveal time and thresholds are at least 1,000 ns, so this latency shows only in removals by a
resync or a cleared claim, which orders see that much later.

Output side
^^^^^^^^^^^

Per channel, the output side holds the head's reveal time, the four chain entries from the head on (close
sequence and the reveal time of the next member), the overflow mark, the claim, the last committed sequence and
the outputs. A commit presented in the cycle ending at edge 5 is registered there, compared with the head entry's
close sequence and the mark's sequence in halves, and decides at edge 7. A pop moves the entries up, loads the
next member's reveal time and asks the engine to advance the head. The new open time is the oldest of the chain,
the mark and the claim, chosen from time comparisons made in the compare stage.

An engine update carries four chain entries. Pops made between the engine's read and the update skip the entries
they used, and an update that lands while a commit is being compared is the state the commit is compared with.
Consecutive members close at least two commits apart, and these are applied at their commit down to one commit
per cycle. An update that moves the head at the edge where a commit decides voids that commit's pop, and the
engine then steps over a head whose close sequence is already committed. Idle cycles refresh the outputs of
channels whose state the engine changed.

The overflow mark is kept on the output side. A hole that finds no free slot sets it, or a fill whose upper part
finds none, with the hole's reveal time when the mark is not set, and every later hole of the channel moves the
mark's sequence up. A commit at or above the mark's sequence clears it, as does a resync above it.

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
   * - Output side, 925 bits per channel
     - 29,600 flops
   * - Event queue
     - 4,224 flops
   * - Line liveness
     - about 4,200 flops

Limits
^^^^^^

- The engine follows a busy channel every third cycle at best. Hole events of one channel at more than one per 3
  cycles for long, together with advances, fill the queue; an assertion catches it.
- Four pops can be made between two engine updates of a channel; a fifth waits for the next update.
- A resync that leaves a filled hole below the lowest open hole drops that hole from the head chain, and a session
  resync removes only the holes below the sequence it carries.
- One claim is kept per channel. A second claim keeps the first one's time until a clear.
- A fill must reach the watchdog before the commit of its close sequence is presented. A head that is filled only
  after its close sequence was committed leaves at the channel's next commit.

Reset and initialization
------------------------

Every unit with a RAM runs its own initialization pass after reset and reports it done. The control unit
combines these into ``sys_ready``, which opens the stream inputs and the APB accesses that touch a RAM, a kill
or a rearm.
