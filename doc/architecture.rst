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
     - ``aw_stale_wd``
     - per-channel line state and gap-open time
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
operation walks a list. A held packet is found again through the reorder ring, which is read only at sequences
that the channel's hole records show to be held.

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
     - per channel ``E``, the sequence after the highest seen (``HP``), the session and the count of positions
       left to the walk, and slot stages s1 and s2
   * - ``aw_feed_arb_hole``
     - up to 32 hole records per channel, their reveal times and the time of the hole at ``E``
   * - ``aw_feed_arb_claim``
     - one claim per feed line and channel, and the channel's run of packets below ``E``
   * - ``aw_feed_arb_scan``
     - declaration by ``ptp_time``
   * - ``aw_feed_arb_walk``
     - the walk that moves held successors in order through the reorder ring
   * - ``aw_feed_arb_out``, ``aw_feed_arb_ops``
     - slot stages s3 and s4 (operations, outcomes, hole events) and the operation queue
   * - ``aw_feed_arb_line``
     - line timers and their per-line pulses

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

The hole at ``E`` is declared at a slot of its channel when the descriptor comes from the other feed line and its
ingress time is later than the reveal time plus ``GAP_TIMER``, or when ``ptp_time`` at the slot is later than the
reveal time plus ``GAP_TIMER`` plus 1 µs. So a descriptor is never judged ahead of a declaration that is due. The
scan visits one channel per cycle and asks for a slot for a channel whose hole is due, so a channel without
traffic sees its ``AW_LOP_GAP_DECLARE`` within 64 cycles of the deadline. A declaration writes a gap mark in the
ring at ``E``, moves ``E`` past the hole and the held run above it, and adds both to the walk count. The walk
issues the declaration when it reaches the mark, after the moves of earlier packets and before those of later
ones, and then skips the hole.

The walk reads the ring positions from ``E`` less the walk count, one every two cycles. A packet at ``E`` that
arrives while its channel's walk runs is held and moved by the walk, and its outcome is still ``applied``. A ring
slot is written only while the walk is less than a window behind it. A packet that would write further ahead
waits at s2 until the walk catches up, which takes at most two cycles per position left.

A resync drops the held packets with ``AW_LOP_FREE_HELD`` and then sends ``AW_LOP_RESYNC``. It waits at s2 until
the channel's walk has finished, so that every packet the walk still owes is applied before the drop. An accepted
claim resyncs the channel to the claimed sequence and session, and the next slot declares the range from the
claim up to the accepting packet as one gap, with the count saturated at 4,097. Claims, their successor counts and
their ingress times are kept per feed line in flops and compared in two 32-bit halves across s1 and s2, as are
all 64-bit sequence and time compares.

Each line's intake queue raises its bit of ``seq_rx_room`` while at least two entries are free, and a receiver
drops a frame under NO_CELL when its bit is low at the frame's judge cycle. A descriptor reaches the queue five
cycles after its judge cycle and frames are at least eight cycles apart, so at most one committed descriptor is on
its way to a queue at any time. The queue therefore never overflows, however long the packet buffer holds the
list port back.

Kill controller
~~~~~~~~~~~~~~~

Kill state of the global, client and channel scopes is in flops, and the instrument map is a RAM of 64-bit words
updated by read-modify-write (``aw_kill_map``). A kill latches at once. Its mass-cancel joins a queue towards the
risk pipeline, and a pin whose mass-cancel finds the queue full keeps it owed and pushes it when there is room.
A write to ``KILL_CMD`` waits in ``pready`` while the queue is nearly full.

Reset and initialization
------------------------

Every unit with a RAM runs its own initialization pass after reset and reports it done. The control unit
combines these into ``sys_ready``, which opens the stream inputs and the APB accesses that touch a RAM, a kill
or a rearm.
