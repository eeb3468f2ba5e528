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

The sweeper (``aw_inst_tbl_sweep``) visits the entries in address order, one in each cycle in which the issue
stage has no order read, APB command or feed operation to issue and no APB command holds reads back. It therefore
never delays any of them, and the order read and commit timing are unchanged. A visit is issued like a feed
operation and passes the same read-modify-write stages (``aw_inst_tbl_rmw``) with the same forwarding, so it is
ordered against every write to its entry. At its write edge it sets the stale flag of a configured entry whose
epoch differs from its channel's epoch in that cycle and leaves every other field as it was. A visit writes no
commit record. ``tbl_sweep_pass`` is high in the cycle after the write edge of entry ``N_INST - 1``, and the
next pass starts at entry 0.

A pass lasts until the sweeper has found ``N_INST`` idle issue slots.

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
     - no progress until the backlog is drained

``inst_tbl_sweep_1k`` measures the first three at ``N_INST`` = 1,024 (1,024, 1,170 and 1,603 cycles, the last
with the feed offered in 24% of cycles) and sees no pass under full load. While passes stall, the sequencer
defers its epoch advances once 15 of them wait on a pass, so a stall delays resyncs and never lets an epoch wrap
unseen.

Packet buffer
~~~~~~~~~~~~~

Lists are kept in registers (head, tail and count per held list, apply queue and gap list) over link RAMs, and
every list operation takes three stages: accept and read, register, update. Apply queues and gap lists share
one list logic (``aw_pkt_queue``) and one next-link RAM, so a pop reads the same link whichever list it takes.
Held lists (``aw_pkt_held``) also keep a previous link, because MOVE_HELD unlinks a packet from anywhere in its
list, and both of their link RAMs forward the three writes that may land after an operation has read them. The
free list is a chain of segments, so a packet, a whole list or the initial set of cells is freed by one write.
Reset makes the free list one segment over every cell, so the buffer is ready one cycle after reset. A walker
returns one free cell every two cycles into a prefetch that keeps each receiver's offer full. Each receiver keeps
one free cell in hand, taken ahead of need.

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
other lists. The sequencer must not open a gap while all 16 lists are in use, which takes more than 8 done gaps
still waiting to drain. An assertion checks it.

Each channel's readiness and the list its next pop takes are registered, so a pop needs no compare. A gap opened
with nothing queued ahead of it takes the channel's ready away, possibly while the decoder waits to pop that
channel. A pop is therefore taken only while its channel is ready, and the decoder withdraws it otherwise and
picks again. Pops pause while a FREE_APPLY or FREE_GAP is in the second and third stages, because those read a
list head that a pop in flight would leave stale. A gap list drains at the decoder's rate of one cell every two
cycles (0.517 cells per cycle in ``pkt_buf`` with all three receivers writing).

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

Reset and initialization
------------------------

Every unit with a RAM runs its own initialization pass after reset and reports it done. The control unit
combines these into ``sys_ready``, which opens the stream inputs and the APB accesses that touch a RAM, a kill
or a rearm.
