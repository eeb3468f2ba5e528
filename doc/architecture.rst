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
     - ``aw_risk_pipe`` (``aw_credit_rate``, ``aw_credit_expo``, ``aw_exe_parse``)
     - the 16 decision stages, notional multiply, token buckets, client exposure, execution reports, output
       formatting and FIFOs
   * - Kill controller
     - ``aw_kill_ctl`` (``aw_kill_map``, ``aw_kill_pin``, ``aw_kill_rearm``, ``aw_kill_rej``,
       ``aw_kill_rec``)
     - kill state of every scope, sources, reject-rate buckets, rearm, mass-cancel requests and kill events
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
       of rate times ticks; the order enters the exposure engine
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

The open exposure of every client is in flops, reset to zero. One engine applies releases and reservations in
the order of their apply edges, so every operation sees all earlier ones without forwarding. An order holds
the engine from edge 10 to its write at edge 13: it compares the exposure against the headroom precomputed at
edges 8 and 9 (exposure plus notional is above the limit exactly when the exposure is above the limit less the
notional, and always when the notional is above the limit), and adds its notional when the final decision
accepts it. A release takes two cycles, a low-half and a high-half subtraction whose borrow refuses a release
larger than the exposure. Its report is checked one cycle after its last beat, six cycles before its apply
edge. It enters the engine at the first free cycle in which it does not run into an order, and not ahead of an
order whose decision point is before its apply edge. Reports end at least 4 cycles apart and orders 8, so a
release due at or before an order's decision point always goes first, and one due after it waits at most
until the order's write. Two releases queue at most. Readback for the ``EXPOSURE`` registers reads the flops
directly and answers two cycles after the request.

Execution reports
~~~~~~~~~~~~~~~~~

``aw_exe_parse`` checks each report at one beat per cycle and hands a well-formed release to the exposure
engine or a malformed report to the event queue. Refused releases and malformed reports share the
``AW_EVP_EXE`` port, a refusal first, and malformed reports wait in a four-entry queue behind it.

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
updated by read-modify-write (``aw_kill_map``). A latch does not wait for its mass-cancel. Every source sets its
state bit in the cycle it fires, or pushes its instrument op into the map queue, whose queued and staged ops
already override the map for reads. The first source of a cycle to latch a target owns its record, in the
order reset or APB, pin 0, pin 1, all lines down, reject rate.

Each new latch owes one mass-cancel and one kill event, kept in a record slot per source (reset, APB, APB
instrument result, each pin's scalar and instrument kill, lines down) and a queue for reject-rate kills. Kill
events leave one per cycle, reset and APB first. Mass-cancels enter a 17-entry FIFO towards the risk pipeline.
Reset and APB records go in the cycle after their latch into room kept for them, the others while the FIFO has
more than that room. Each pin queues the records of its scalar kills, four deep, ahead of its slot, and arms
again in the cycle its previous kill latches, so a pin waits to latch only when four of its mass-cancels are
still owed. An instrument kill of a pin waits only for a cycle in which APB does not use the map port. The map
queue holds 8 ops, and APB writes stop at 3 through ``kc_kill_room``, so the pins always find room. A rearm
that clears a target in the cycle a source latches it again is accepted, and the new latch owes its own
mass-cancel.

``kc_kill_room`` is low while the mass-cancel FIFO holds more than 12 requests, while the map queue holds more
than 3 ops, and while a client's reject-rate cause is being judged for a rearm.

The reject-rate buckets (``aw_kill_rej``) are in flops and updated by a six-stage engine fed from the
decision record of every order: tick span, capped ticks, leak times ticks in two 16 x 8 parts, then the level
and the kill. One reject is in flight at a time, because the next may be the same client's. The kill latches
six edges after the decision record, so it covers the client's next well-formed order. Rejects arrive 8 cycles
apart except an order followed at once by a short frame, and after a short frame the next well-formed order is
at least 15 cycles away, so a reject that waits behind another still latches in time. A ``REJECT_RATE`` write
empties the bucket at once. A reject of the client already in the engine keeps its kill but not its count, and
one still queued is dropped.

The engine also judges the reject-rate cause for a client rearm. For the first write, a probe with the tick of
the write reads the bucket once every reject counted before the write has been written, which is before any
reject counted later can write. For the second write, probes repeat while the pair is open, each giving the
answer for its tick and the next one. A counted reject or a ``REJECT_RATE`` write of the client drops the
answer, and ``kc_kill_room`` holds the second write until a current answer is ready. A reject whose decision
record arrives in the cycle of a rearm write is not seen by that write.

The all-lines-down trigger registers its condition (``KILL_AUTO[0]``, lines A and B down, one of them up
since reset) and latches the global kill at the next edge, two edges after the line state changes. The pins
and their record queues are in ``aw_kill_pin``, rearm pairing and the causes (pins, lines down, reject rate)
in ``aw_kill_rearm``, and the record slots, the mass-cancel FIFO and the kill events in ``aw_kill_rec``.

Reset and initialization
------------------------

Every unit with a RAM runs its own initialization pass after reset and reports it done. The control unit
combines these into ``sys_ready``, which opens the stream inputs and the APB accesses that touch a RAM, a kill
or a rearm.
