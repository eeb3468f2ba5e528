Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, and a second set of cases was
found later by reading the plan against the requirements. Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it. The plan was reviewed again once gap recovery,
the watchdog's hole records and the credit checks were designed, and the findings of that review, of the review of
the built sequencer and of verification are listed in the later tables.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A session change or a reset frees held packets by splice, and a later packet with the same sequence finds
       the freed descriptor through the reorder ring, so a freed packet is applied and its cells freed twice.
     - high
     - A ring hit needs held state, channel, session, full sequence and the channel's hold generation to match.
       The generation advances on every held-list splice, and the init pass clears every descriptor's held state.
     - ``feed_seq_reset_mid`` (reset with 177 held packets, then the same sequences on the same cells),
       ``feed_seq_reset_stale`` (after a reset, the advance crosses ring slots of packets held before it),
       ``feed_seq_claim_confirm`` (held packets dropped by an accepted session claim, then the same sequences
       held again in the new session); ``feed_dr01``; the
       ``RING_MATCH`` variant of ``model/feed_msgs.m``.
   * - DR-02
     - Sixteen resyncs of one channel within one sweep pass bring the epoch back to an entry's old value, and a
       quote sixteen resyncs old passes the epoch check.
     - high
     - An epoch may advance only while fewer than 15 advances have been made since the start of the last
       completed sweep pass, and a write whose epoch lags its channel's sets the stale flag.
     - Stale flag on lagging writes: ``inst_tbl_random``; the sweeper marks every lagging entry and keeps it
       stale across 16 advances: ``inst_tbl_sweep``, ``inst_tbl_sweep_1k``; the advance limit and the deferred
       advance with the channel dark: ``gap_rec_resync``; 17 resyncs of one channel in a row at the top level,
       advances 16 and 17 owed to the sweep: ``feed_sweep_owed``.
   * - DR-03
     - With feed B down, one forged far-future packet on feed A is accepted, and every real packet is then
       dropped as a duplicate forever.
     - high
     - A one-line jump needs 16 consecutive successors, a claim clears on its line's next in-window packet and
       expires after the line timeout, and a channel fed only packets below ``E`` for the line timeout resyncs.
     - ``feed_seq_forged`` (forged jumps and sessions with the other line up and down),
       ``feed_seq_claim_succ``, ``feed_seq_below_e``, ``feed_seq_special``, ``feed_forged``,
       ``feed_forged_claim`` and ``feed_below_e`` at the top level.
   * - DR-04
     - A reset clears exposure while the matching engine still holds orders, so after the reset a client can
       open its whole limit again on top of them.
     - high
     - The block leaves init with the global kill latched (cause reset) and sends a global mass-cancel as the
       first message on ``m_me``.
     - ``ctrl_kill`` (reset kill first), ``risk_pipe_directed`` (abort frames and reset mass-cancel),
       ``top_reset_mid``.
   * - DR-05
     - An instrument kill written in the first cycles after reset is erased by the init pass, and orders for the
       instrument are then accepted.
     - high
     - Every APB access that touches a RAM, a kill or a rearm waits in ``pready`` until init completes.
     - ``ctrl_regs`` (accesses during init and in the first cycle of ``sys_ready``), ``top_reset_mid``.
   * - DR-06
     - The watchdog keeps one gap per channel, so a later hole that is still open is forgotten when the first
       one is filled, and an order is accepted against an old quote.
     - high
     - The watchdog keeps every open hole of a channel, at least 32.
     - ``ctrl_wd``, ``ctrl_wd_long`` (overlapping holes, splits, random traffic against a model),
       ``top_stale``, ``top_gap_threshold``; ``model/feed_msgs.m`` checks that every missing sequence is covered
       by a hole record.
   * - DR-07
     - A gap whose revealing packet is freed by a resync, or whose last message is dropped as unknown, never
       sees a commit and blocks the channel until reset.
     - high
     - A resync clears the channel's holes, and every packet ends in exactly one operation with the
       last-of-packet mark, even when its last message is dropped.
     - Last-of-packet mark: ``msg_dec_random``, ``inst_tbl_random``, ``feed_msgs``; a record without the mark
       does not close: ``ctrl_wd``. Resync removal: ``ctrl_wd``, ``feed_watermark``, ``feed_sr2``.
   * - DR-08
     - The table entry is read before the revealing packet commits and the watchdog is asked two cycles later,
       so the order passes against the pre-gap quote.
     - high
     - The table entry, the watchdog state, the channel epochs and ``ptp_time`` are all taken at one edge, with
       same-edge table writes visible.
     - ``inst_tbl_dr08`` (writes at the read edge and either side), ``risk_pipe_directed`` (entry, epoch and
       dark state changing at edges 3, 4 and 5), ``top_order_gate`` (a quote crossing the instrument at the
       sample edge and either side), ``top_gap_threshold`` (a gap threshold expiring at the sample edge and
       either side, in each of the 8 classes).
   * - DR-09
     - Feed A leads by 20 µs and loses a packet, and feed B's copy arrives just before the gap timer expires but
       is classified after it, so a needless request is sent.
     - high
     - Hole age is measured against the other line's ingress times, and descriptors are judged in
       ingress-time order.
     - ``feed_seq_dual_skew`` (copies just inside the gap timer, no declaration), ``feed_seq_declare_other``
       (a copy later than the gap timer declares).
   * - DR-10
     - Independent 1% losses drop the same packet on both lines about every 205 µs, and only a request can
       recover it.
     - medium
     - The arbitration target is run without joint losses (no request allowed) and with independent losses
       (requests for exactly the joint losses).
     - ``feed_arb_target`` (no joint losses, no request), ``feed_arb_joint`` (independent losses, requests for
       exactly the joint losses).
   * - DR-11
     - One channel at full line rate fills the buffer to the watermark 73 µs after a gap, so only about 160
       packets can be recovered and the 250 µs retry is never reached.
     - medium
     - The specification states the recovery limits as a function of channel rate, and other channels keep
       draining.
     - ``feed_dr11`` (recoveries at several channel rates), ``feed_watermark`` (a resync forced by the
       watermark in mid-merge). The window sets a tighter limit than the buffer; see VF-1.
   * - DR-12
     - A gap closes when its revealing packet commits while a backlog of 72 µs is still queued behind it, and
       orders pass against old quotes.
     - high
     - A filled hole closes only when the table has committed the sequence the rule names.
     - ``ctrl_wd`` (backlog behind a filled hole), ``top_stale``; ``model/feed_msgs.m`` (``FIX_CLOSE_SEQ``).
   * - DR-13
     - At 1% loss and 20 µs of skew more than 25 holes are open on a channel several times a second, so a pool
       sized like the gap slots overflows.
     - high
     - At least 32 hole records per channel with 11-bit offsets, and overflow resyncs the channel.
     - ``feed_seq_holes`` (splits at both edges and inside, a 33rd reveal and a split of the 32nd record),
       ``feed_holes33`` at the top level; the watchdog's own records and overflow mark: ``ctrl_wd``,
       ``top_recovery``, ``top_cov_overflow`` (40 holes behind a gap declared by time, 9 beyond the 32 records,
       with ``WD_OVERFLOW`` and event 0x0B against the watchdog model).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Feed B stops carrying a channel while staying up, feed A loses 1,100 packets, and its jump claim is never
       confirmed. The claim expires and renews forever while orders pass on frozen quotes.
     - high
     - An uncontradicted claim is accepted at its line's first later packet after the line timeout and counts as
       a gap until then.
     - ``feed_seq_claim_timeout``, ``feed_sr1``; ``model/feed_msgs.m`` (``FIX_CLAIM``).
   * - SR-2
     - A watermark resync clears every watchdog hole although ``E`` does not move, and a hole still open in the
       new epoch goes unseen.
     - high
     - A resync removes only the holes below the ``E`` from which the new epoch continues.
     - ``ctrl_wd`` (resync with holes above the new ``E``), ``feed_sr2``; ``model/feed_msgs.m``
       (``FIX_RESYNC_HOLES``).
   * - SR-3
     - A reset cuts an ``m_me`` message short, and the matching engine joins the partial message to the
       mass-cancel that follows, so the mass-cancel is lost.
     - high
     - After init each output first sends an abort frame of 9 beats, which is longer than any legal message, and
       receivers discard frames of illegal length.
     - ``risk_pipe_directed``, ``top_reset_mid`` (a message cut short by reset).
   * - SR-4
     - Feed B dies and feed A loses one packet. No rule declares the hole until B is down at 1 ms, so about
       47,000 packets are dropped as jumps and the channel resyncs.
     - high
     - The hole is also declared when ``ptp_time`` passes its reveal time plus the gap timer plus 1 µs,
       whatever the other line's state.
     - ``feed_seq_declare_ptp`` (declared 38 cycles after the deadline), ``feed_sr4``; ``model/feed_msgs.m``
       (``FIX_PTP_DECLARE``).
   * - SR-5
     - Watchdog holes close only when the highest sequence seen at fill time commits, so they last about twice
       as long as the arbiter's, 32 records overflow, and healthy feeds are blocked.
     - high
     - A filled hole closes at the sequence just before the next open hole, or the highest seen when there is
       none.
     - ``ctrl_wd`` (close sequences of consecutive holes), ``top_stale``; ``model/feed_msgs.m``
       (``FIX_CLOSE_SEQ``).

Protocol model findings
-----------------------

The Murphi models in ``model/`` settled these rules, now in the specification. The table names the test that
runs each case.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - ID
     - Failing case
     - Rule
   * - MF-1
     - The decoder drains a gap list while an earlier queued packet of the channel is still waiting, and the
       applied stream leaves sequence order.
     - A gap's packets are applied only when no queued packet of the channel lies before the gap's first
       sequence (``pkt_buf``, whose model holds every gap behind the apply packets queued ahead of it and counts
       gaps opened with packets queued before and after them).
   * - MF-2
     - A late copy of a gap's last sequence passes the fill check a second time.
     - A fill counts only when its sequence equals the gap's next awaited sequence and is not beyond the gap's
       last sequence (``gap_rec_fill``, with candidates beyond the last sequence after the gap has closed).
   * - MF-3
     - In the arbiter pipeline, a descriptor beyond the window is judged against an ``E`` that an advance in
       progress is still moving.
     - Such a descriptor waits while its channel's advance is pending or running (``feed_seq_rate`` and
       ``feed_seq_dual_skew`` run this case).
   * - MF-4
     - A forged new-session packet below the true start, on the line that confirms a session claim, sets the
       resync point at its own sequence and is applied (``CONFIRM_LOW``).
     - The resync point moves below a claim only to a packet of a line level with ``E`` (``feed_seq_claim_down_other``,
       ``feed_claim_low``).
   * - MF-5
     - (a) A forged new-session packet below a session claim, on a line that is level with ``E`` (in step, or
       with no packet since the last resync), confirms the claim from below, and the channel resyncs at the
       forged sequence and applies the forged packet. (b) Without forgery, both lines lose packets next to a
       session change, and the line that made its claim while not level later confirms the other line's higher
       claim from above, so the first new-session packet is skipped (``LEVEL_CONFIRM``).
     - (b): a confirming packet whose own line holds a lower claim of the same kind and session, followed without
       a break up to that packet, resyncs at that lower claim (``feed_seq_claim_level_loss``,
       ``feed_seq_claim_level_jump``, checkers ``a_confirm_point`` and ``a_chain_below``). (a) is fixed by CR-1.
   * - MF-6
     - A resync of the arbiter's own (33rd hole record, a claim range above 4,096 packets, lines below ``E``)
       clears a waiting session claim, so new-session packets that its line delivered and the other line lost
       are skipped (``RESYNC_CLEARS``).
     - Only an accepted session claim clears the session claims, and every other resync keeps them
       (``feed_seq_claim_resync``, ``feed_seq_claim_resync_low``, ``feed_seq_claim_resync_holes``, checker
       ``a_sess_clear_change``).
   * - MF-7
     - With one claim per line, a forged old-session jump replaces a session claim, and new-session packets
       lost only on the other line are skipped (``CLAIM_KINDS``).
     - Each line keeps a jump claim and a session claim apart (VF-13).
   * - MF-8
     - An accepted jump clears a waiting session claim, and that claim's dropped packets are lost
       (``JUMP_KEEPS_SESSION``).
     - An accepted jump leaves the session claims standing (VF-13).

Review of the recovery and credit plan
--------------------------------------

The plan for gap recovery, the watchdog's hole records, the credit checks, the automatic kills and the event
ring was reviewed once it was written, by a reviewer who had no part in it and read only the requirements, the
architecture and this specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-1
     - A channel owes 15 epoch advances because sweep passes stalled. A packet stamped while the channel is dark
       waits until every owed advance is made, a resync falls while it is decoded, and its stamp then equals
       the channel's epoch, so an order passes on data from before the resync. Packets applied while an advance
       is owed also share an epoch value with the packets before the resync.
     - high
     - At most 14 advances are owed, one fewer than the sweep budget, and a channel that owes one is dark. The
       shared epoch value stays: such packets are applied in sequence, but not in a new epoch until the advance
       is made (README known issues).
     - ``model/feed_epoch.m`` (fails at a cap of 15, passes at 14), ``gap_rec_resync``.
   * - RV-2
     - Feed B is up without the channel and feed A loses a run, so every A packet is a jump claim. A replayed
       old packet every 900 µs clears the claim before it ages, and orders pass on frozen quotes.
     - high
     - Only a packet of the current session at or above ``E`` and below ``E + 1024`` clears a claim.
     - ``feed_seq_claim_dup`` (replayed duplicates below ``E`` during a claim).
   * - RV-3
     - One gap waits for its retry while nine later gaps of its channel complete behind it and six other gaps
       are open, so the next declaration finds all 16 gap lists of the buffer in use.
     - high
     - A gap slot counts as free only while the buffer has an idle gap list, otherwise the declaration resyncs
       the channel (cause 3).
     - ``gap_rec_lists`` (exactly this case); assertions on the buffer's idle-list count.
   * - RV-4
     - Hole events on one channel at three per 8 cycles overflow the watchdog's event queue in about 1 µs, and a
       lost reveal makes a gap invisible.
     - high
     - An event that finds the queue full is merged into one entry per channel, applied as a conservative
       overflow mark. No event is lost, and every hole reaches the outputs within 614 ns.
     - ``ctrl_wd_flood`` (four floods, 47,702 checks that the watchdog blocks at least as long as its model).
   * - RV-5
     - A client under a reject-rate kill keeps drawing rejects during a rearm pair, the probe's answer is never
       current, and ``pready`` holds the second write for as long as the client sends, which stalls APB.
     - high
     - Each judged reject of the client replaces the answer with its own level, so the second write waits at
       most 16 cycles.
     - ``ctrl_kill_fixes`` (a reject every 8 cycles through 70 rearm pairs).
   * - RV-6
     - A pin is held high, software remaps it, and the new target never latches because the pin never rises
       again. The same holds for a pin held high through a reset.
     - high
     - A pin latches what its map names when it rises, when init ends with it high, and when its map is
       rewritten while it is high.
     - ``ctrl_kill_fixes`` (remap while high, pin held through reset).
   * - RV-7
     - The first packet of a channel carries sequence 2^64 - 1, ``E`` wraps to 0, and the next packet is applied
       in the same epoch with a lower sequence.
     - high
     - Sequence 2^64 - 1 is never applied or held, and ``E + 1024`` saturates.
     - ``feed_seq_top_seq`` (channels started at 2^64 - 2 and 2^64 - 1).
   * - RV-8
     - ``ptp_time`` steps back by 1 s, and line silence, declarations and retries wait for the time to catch up.
     - medium
     - Every age is an unsigned difference, so a step back makes lines look silent and channels dark. The
       specification states this, and the block errs toward blocking.
     - ``top_ptp_step`` (``ptp_time`` steps back by 1 s and forward by ``LINE_TIMEOUT`` plus 50 µs in
       mid-traffic, each with ``KILL_AUTO[0]`` clear and set: every order between the step and the return of
       packets is rejected STALE, or KILLED once the all-lines-down kill has latched, and orders are accepted
       again as the model predicts). Gap declarations and retries across a step are not tested, because no hole
       is open at a step.
   * - RV-9
     - A halt status is lost with a cancelled gap, the channel resyncs, and a later quote restores the entry,
       so orders pass for an instrument that the venue halted.
     - high
     - A quote carries the trading status in byte 4 and sets the halted flag as a status or snapshot does (only
       the value 1 halts), so a quote after a resync restores the status with the prices.
     - ``inst_tbl_random``, ``inst_tbl_1k`` (quotes with status 0, 1 and above 1, against the bench model),
       ``top_quote_status`` (a quote, a status and a snapshot with status 2 and 255 are dropped under MSG).
   * - RV-10
     - A session change resyncs to a low sequence, the watchdog removes only the holes below it, and the old
       session's holes block the channel until the new session passes them.
     - medium
     - A session claim or a resync that lowers ``E`` removes every watchdog record, the overflow mark and the
       claim.
     - ``feed_seq_claim_confirm``, ``feed_session_gap``.
   * - RV-11
     - A descriptor or resync that must wait for its channel's walk stops intake on every line, so receivers
       drop frames under NO_CELL on every line, and one forged packet during a walk causes joint losses on
       every channel.
     - high
     - A descriptor that waits for its own channel's walk, resync or declaration is set aside in a shared
       deferred store of 1,024 entries and replayed in order, and the intake moves on (``doc/architecture.rst``,
       Deferred intake). A full store frees the descriptor and counts it under NO_CELL. Checked in
       ``model/feed_pipe.m`` (shared deferred store, no counterexample).
     - ``feed_seq_stall_free`` (no frame refused; resync 2,052 cycles after the walk's first move against a bound
       of 3,566), ``feed_seq_park_worst``, ``feed_stall_free`` (three lines at full rate over 32 channels, every
       other channel exact with no request), ``feed_walk``; assertions ``a_park_order``, ``a_park_entry``,
       ``a_replay_unblocked`` and ``a_intake_undiverted`` in ``aw_feed_arb_park_chk``.
   * - RV-12
     - The specification and the plan disagreed on the NO_CELL rule of the intake credit, on the declaration of
       an accepted claim's hole and on event losses at capture.
     - low
     - The specification states the rule the block follows in each case.
     - ``feed_forged_claim``, ``feed_sr1``, ``ctrl_events``.
   * - RV-13
     - A limit write meets an order between its limit read and its decision, and a refused write falls between
       the two writes of a rearm pair, with no stated outcome.
     - low
     - The specification gives the window in which an order may see either value, and a refused write does not
       break a rearm pair.
     - ``ctrl_apb``.

Review of the built sequencer and order path
--------------------------------------------

These faults were found by reading the first build of the sequencer and the kill controller.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IR-1
     - The packet buffer holds off the sequencer for 64 cycles, the descriptor queues fill, and the next
       descriptor is lost with its cells.
     - high
     - The sequencer gives each receiver an intake credit, and a receiver drops a frame under NO_CELL when its
       line's queue has fewer than two free entries, so no descriptor can be lost.
     - ``feed_seq_backpressure_long``, ``feed_seq_backpressure_stall`` (stalls of 5,000 and 20,000 cycles).
   * - IR-2
     - After an advance of unknown length the lowest held sequence is unknown, and each packet at ``E`` probes
       the ring, with no proved bound on intake.
     - medium
     - Exact hole records replace the probe, so every advance has a known length and intake never reads the
       ring for it.
     - ``feed_seq_worst``, ``feed_seq_rate``.
   * - IR-3
     - A packet at ``E`` met during an advance is counted as held and then moved, so the outcome counters
       depend on timing.
     - medium
     - Every packet gets the outcome the specification's table gives it.
     - ``feed_seq_advance_meet``, ``feed_corrupt`` (every counter against the model).
   * - IR-4
     - A pin fires while its earlier mass-cancels are owed, while map operations are queued, or while APB takes
       the map port, and misses its 3-to-7-edge latch window. A pin with four mass-cancels owed waits to latch.
     - high
     - A pin latches at the edge after it arms, in every state. The instrument map queue takes the APB operation
       and an instrument kill of each pin in one cycle, and a pin pushes each instrument kill once until it is
       rearmed. ``KILL_CMD``, ``REARM`` and ``PIN_MAP`` writes wait in ``pready`` while a pin's record queue
       holds two records or the map queue holds more than three operations, so both queues always have room.
     - ``ctrl_kill_pin_full`` (``m_me`` taking nothing, a pin map write held while the pin rises again, an
       instrument pin behind a blocked queue head, remaps at six distances from a rise), ``ctrl_kill``,
       ``top_pin_busy``; assertions ``a_pin0_take``, ``a_pin1_take``, ``a_pin_record_room``, ``a_queue_room``.
   * - IR-5
     - A burst of instrument rearms overflows the four-entry map queue.
     - high
     - ``KILL_CMD`` and ``REARM`` wait in ``pready`` while the map queue could not take them.
     - ``ctrl_kill`` (bursts of instrument kills and rearms).

Verification findings
---------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VF-1
     - One channel carries a full line and both lines lose 50 packets. About 977 later packets arrive in the
       20 µs before the declaration, so the window overflows, both lines confirm a forward jump and the channel
       resyncs. The buffer limit of DR-11 is never reached, and no hole can exceed 1,023 packets.
     - medium
     - A packet of the current session from the other feed line, inside the window and above the hole's last
       sequence, declares the hole at once (declaration by evidence). The first request waits until the reveal
       time plus ``GAP_TIMER`` plus 1 µs, so a packet that was only reordered costs no request.
     - ``feed_seq_both_lose`` (500 packets lost on both lines at full rate, no resync),
       ``feed_seq_both_lose_no_request``, ``feed_vf1_joint``, ``feed_vf1_watermark``, ``feed_window``.
   * - VF-2
     - A session change with skew: the lagging line's in-window packets of the old session clear the leading
       line's claim, so the first packets of the new session are dropped as duplicates and never requested.
     - medium
     - A claim is cleared only by the claiming line's own packets. A session claim keeps its first time and its
       lowest sequence, and its resync starts at the lower of that sequence and the accepting packet's. Since
       CR-1 the resync starts at the claim when the packets below it come only from a level line, which gives
       up the first packet that the leading line lost.
     - ``feed_seq_session_skew`` (now checked to resync at the leading line's claim), ``feed_seq_claim_confirm``,
       ``feed_session_gap`` (skews of 0, 5 and 19.999 µs, and an old-session gap still waiting at the change).
   * - VF-3
     - A packet of feed A and the declaring packet of feed B have the same ingress time, and the two orders of
       judgement give different outcome counters.
     - low
     - The specification states that a declaration acts on every packet of its ingress time.
     - ``feed_retry_dead``.
   * - VF-4
     - Seed 3 of the sequencer bench's dual-line scenario loses a channel's first packet on the leading line. The
       leading line's next packet starts the channel one higher, and the lagging copy of the lost sequence is a
       duplicate, as the specification requires, while the bench still counted it as owed.
     - low
     - The bench's count was at fault, not the block. The scenario keeps each channel's first packet on the
       leading line, and every other draw is unchanged.
     - ``feed_seq_dual_random`` (seeds 1 to 4).
   * - VF-5
     - A client sends an order and a short frame every 9 cycles while rearm pairs are written for it. The first
       write's probe holds the client's reject counted after the write until earlier rejects are judged, so its
       reject-rate kill latches 9 edges after the decision point.
     - high
     - The probe holds no reject. It reads the bucket in the first free issue slot after earlier rejects are
       judged, which the order spacing places before any later reject of the client writes.
     - ``ctrl_kill_pairs`` (70 rearm pairs, any kill due later than 8 edges fails), ``ctrl_kill_fixes``,
       ``top_reject_pairs``; assertion ``a_rej_never_held``.
   * - VF-6
     - A continuous backlog of feed operations leaves the table no idle issue slot, so the sweeper makes no
       progress, no pass ends, and a channel that owes an epoch advance stays dark without bound.
     - high
     - After 9 cycles without a visit the sweeper goes ahead of the feed and APB. Visits are at most 16 cycles
       apart, a pass ends within ``16 x N_INST`` cycles, and an owed advance is made within
       ``32 x N_INST + 14`` cycles.
     - ``inst_tbl_saturated``, ``inst_tbl_saturated_1k``, ``feed_sweep_owed``; assertions ``a_sweep_share``,
       ``a_sweep_pass_bound``, ``a_owed_advance_bound``.
   * - VF-7
     - The specification did not say whether a channel's silence counts from a packet's ingress time or from
       the receiver's result, nor from which sample point a packet counts, so the model left 4 to 10 orders per
       seed undecided at the line timeout.
     - low
     - The specification counts from the ingress time and makes a packet visible from the sample point 7 edges
       after its last beat. An undecided staleness outcome fails the run.
     - ``top_order_gate``, ``top_stale`` (9 crossings each way per seed), ``top_order_rate`` (3 each way under
       load).
   * - VF-8
     - A gap's request was sent at its declaration, so a packet that was only reordered, or a fill arriving just
       after the declaration, still cost a retransmission request.
     - medium
     - The first request falls due at the reveal time plus ``GAP_TIMER`` plus 1 µs and is dropped when the gap
       completes or is cancelled first.
     - ``gap_rec_first``, ``feed_seq_both_lose_no_request``, ``feed_arb_joint``.
   * - VF-9
     - A channel advances over 1,023 held packets while live packets of it arrive inside the window. The
       ring-distance test fired only when the packet's offset from ``E`` plus the walk count reached 2,048, so a
       packet was held into a ring slot the walk had still to read, and the walk moved that packet, 1,024 above,
       in place of the one due.
     - high
     - A ring write waits at s2 while the offset plus the walk count is at least 1,024, so the walk reads every
       slot before it is written again.
     - ``feed_seq_walk_ahead``, ``feed_walk``; assertion ``a_ring_write_near`` in ``aw_feed_arb_judge_chk``.
   * - VF-10
     - The decoder picked its next pop only after the last cell of the previous packet, so a single-cell packet
       cost 8 cycles and a backlog (an advance over 1,023 held packets, or a merge of recovered packets) never
       drained under live load.
     - high
     - Pops run ahead of the cell stream, which returns packets in pop order, and the buffer's job queue credit
       bounds the packets in flight. The pick made beside a pop leaves the popped channel out, because the
       buffer's registered ready still shows it.
     - ``msg_dec_packet_rate`` (0.334 single-cell packets per cycle on one channel and 0.437 on 32, against
       0.125), ``msg_dec_random``, ``msg_dec_withdraw``, ``feed_walk``; assertions ``a_cell_in_pop_order``,
       ``a_pop_not_repeated``.
   * - VF-11
     - A forged new-session packet below the true start on the line that confirms a session claim sets ``E``
       there, because an accepted claim resyncs at the lower of the claim and the accepting packet, and the range
       below the true start is requested and never answered.
     - medium
     - The resync point moves below a claim only to a packet of a line that is level with ``E``, and a claim made
       while its line was not level is confirmed only from below. A forged packet on a level line still
       confirms (MF-5).
     - ``feed_seq_claim_down_other``, ``feed_claim_low``, ``feed_seq_claim_lower``.
   * - VF-12
     - An uncontradicted claim was accepted at any later packet of its line after the line timeout. A forged
       packet 1,000,000 above an ageing session claim resynced the channel with cause 2 at the forged sequence.
     - high
     - Ageing accepts a claim only at the claiming line's next successor, so a range above 4,096 (resync cause
       2) follows only a claim that its own line has followed with more than 4,096 successors.
     - ``feed_seq_claim_aged_forged`` (fails before the fix), ``feed_seq_claim_far``, ``feed_seq_claim_timeout``,
       ``top_claim_gap_large`` (4,200 successors of an aged jump claim, then resyncs with causes 5 and 2).
   * - VF-13
     - With one claim per line, a forged old-session jump on the leading line replaced its session claim, and
       new-session packets lost only on the other line were skipped (``CLAIM_KINDS``). An accepted jump that
       cleared every claim lost a waiting session claim's dropped packets (``JUMP_KEEPS_SESSION``).
     - high
     - Each line keeps a jump claim and a session claim apart. An accepted jump clears only jump claims, a line's
       own current-session packet clears both of its claims, and the watchdog gets the time of the claim made
       first.
     - ``feed_seq_claim_kinds`` (fails on the one-claim design), ``feed_claim_kinds``, ``feed_seq_claim_oldest``,
       ``feed_seq_claim_lag``; assertions ``a_keep_sess``, ``a_open_oldest`` and ``a_clear_none_left``.
   * - VF-14
     - A quote with a trading status above 1 cleared the halted flag.
     - medium
     - Such a quote is malformed and its frame is dropped under MSG, as a status or snapshot is.
     - ``top_quote_status``, ``line_rx_causes``; assertion ``a_status_known`` in ``aw_msg_dec_chk``.
   * - VF-15
     - A ``REJECT_RATE`` write that landed after a slow reject was counted (one a cycle behind another of its
       client) but before that reject reread its bucket emptied the bucket first. The reject was judged on
       the emptied level, so a kill it owed was missed. A write that landed with a registered bucket write also
       stored that write's tick.
     - medium
     - A slow reject carries the level its predecessor was judged with and no longer rereads the bucket. A write
       that lands with a registered bucket write leaves the tick alone.
     - ``ctrl_kill_rejwr`` (fails before the fix: a write landing at each cycle from two before to ten after a
       client's reject, alone, with a second reject a cycle later and eight cycles later), ``ctrl_kill``,
       ``ctrl_kill_fixes``, ``ctrl_kill_pairs``, ``ctrl_kill_pin_full``, ``top_kills``, ``top_rate``,
       ``top_auto_kill``, ``risk_pipe_*``; assertion ``a_rej_slow_carry``.
   * - VF-16
     - A header-only packet whose padded 60-byte frame had a tag added by a bridge or by the sender arrives as a
       64-byte tagged frame with its two bytes of padding. The receiver allowed padding only to 60 bytes, so
       the frame was dropped under LENGTH.
     - medium
     - A frame longer than its Ethernet header plus the IPv4 total length is taken when it is exactly 60 bytes,
       or exactly 64 bytes when tagged. The 64-byte length is picked by the registered tag flag, so the stage
       still compares against constants. The 60-byte minimum stays for tagged frames, and the maximum and the
       truncation rule already counted the tag.
     - ``line_rx_padding`` (fails before the fix: untagged and tagged header-only packets at the minimum, a
       byte under and a byte over it, and a short tagged datagram padded to 60 and to 64), ``line_rx_lengths``,
       ``line_rx_priority``, ``line_rx_causes``.
   * - VF-17
     - A pin's scalar kill reported its kill event only when its record entered the pin's slot, and the slot was
       freed only when its mass-cancel had entered the mass-cancel FIFO. While ``m_me`` held that FIFO full, a
       pin remapped while high latched kills whose records waited in its record queue with no event, so
       counter 56 missed them and event 0x01 was stamped when ``m_me`` was released.
     - high
     - The pin reports the kill event from its staged record, ahead of its record queue and apart from the
       mass-cancel, and the pin events are taken right after reset and APB. The other slots report their event
       as the record enters the slot, and the reject-rate event has a register of its own, so neither waits
       for the FIFO.
     - ``ctrl_kill_pin_late`` (fails before the fix: the client 45 kill was reported 303 edges after its latch
       and a read 30 cycles after the last map write counted 21 of 22 latches), ``ctrl_kill``,
       ``ctrl_kill_fixes``, ``ctrl_kill_pairs``, ``ctrl_kill_pin_full``, ``ctrl_kill_rejwr``, ``top_kills``,
       ``top_auto_kill``, ``top_pin_states``, ``top_reset_mid``, ``top_reset_access``, ``risk_pipe_*``; the
       proofs ``kill_clear``, ``kill_mc``, ``kill_pin`` and ``kill_inst``; assertions ``a_pin0_evt_prompt``,
       ``a_pin1_evt_prompt``, ``a_pin_evt_kept`` and ``a_rej_evt_kept``.
   * - VF-18
     - A pin's instrument kill reported its event when its record entered the pin's instrument slot, and the map
       update started only while that slot was free. While ``m_me`` held the mass-cancel FIFO full behind the
       pin's earlier instrument kill, a ``PIN_MAP`` write naming another instrument latched it on time (orders
       and ``KILL_INST`` saw it), but counter 56 missed it and its event 0x01 was stamped when ``m_me`` was
       released. With ``m_me`` free, every instrument kill event came 6 cycles after its kill time, and every
       instrument rearm event one edge late. ``KILL_CMD`` instrument kills could wait in the same way.
     - high
     - Each instrument kill reports its event from the map result, apart from its mass-cancel, and the map
       starts an update staged into an empty queue at once, taking the result from the read word. Each source
       (APB, pin 0, pin 1) keeps a queue of four instrument records in front of its slot, so the map never waits
       for a mass-cancel, and writes wait in ``pready`` while a source has two instrument kills queued or pending
       (Kill). The pin latch checker covers the instrument scope.
     - ``ctrl_kill_pin_inst_late`` and ``ctrl_kill_apb_inst_late`` (unit), ``top_pin_inst_evt_wait``,
       ``top_pin_inst_evt_rise`` and ``top_kill_inst_events`` (top), all failing before the fix; ``ctrl_kill``,
       ``ctrl_kill_fixes``, the other ``ctrl_kill_*`` and ``top_pin_*`` tests; the proofs ``kill_clear``,
       ``kill_mc``, ``kill_pin`` and ``kill_inst``; assertions ``a_inst_evt_prompt``, ``a_pin0_inst_evt_prompt``,
       ``a_pin1_inst_evt_prompt`` and ``a_inst_rec_room``. An update that waits behind another still takes about
       6 cycles (README known issues).

Review of the intake, declaration and session plan
--------------------------------------------------

The plan for intake that no channel can stall, declaration by evidence and the session change under skew was
reviewed, before its RTL was complete, by a reviewer who had no part in it and read only the requirements, the
plan and the specification. The intake was then built as one shared deferred store instead of per-channel
parked lists, so the findings on the parked lists are answered by that design.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV2-1
     - Feed B lags by 15 µs and feed A has lost ten single packets. One forged B packet of the current session
       far beyond the window (or with sequence 2^64 - 1, or in the window above the highest sequence seen)
       declares the hole at ``E`` by evidence, then each next hole, takes all eight gap slots and resyncs the
       channel when the ninth finds none.
     - high
     - Only a packet of the current session inside the window and at or below the highest sequence seen counts
       as evidence, and a declaration by evidence is made only while gap recovery has a free slot and gap list
       that no declaration in flight has taken.
     - ``feed_seq_forged_evidence`` (three forged variants, plus a joint loss on a fourth channel that is still
       declared and recovered), ``feed_seq_forged_evidence_below``, ``feed_gaps_nine``, ``top_recovery``,
       ``top_cov_no_slot``; assertions ``a_evidence_slot`` and ``a_pend_no_underflow`` in
       ``aw_feed_arb_judge_chk``, ``a_free_conservative`` and ``a_taken_aligned`` in ``aw_gap_rec_chk``.
   * - RV2-2
     - Feed B lags by 10 µs and delivers one forged jump. Every later B packet is below ``E``, so under
       own-line clearing nothing clears B's claim, the channel is stale for a line timeout and the claim is then
       accepted, dropping about 2 ms of the channel's data over three resyncs.
     - high
     - A line's claim is also cleared by a later packet of its own line below ``E + 1024`` whose sequence is
       above the last that line delivered.
     - ``feed_seq_claim_lag`` (a forged jump and a forged session claim on feed B, lagging 15 µs: one jump, one
       session change, no resync, both claims cleared), ``feed_claim_lagging``.
   * - RV2-3
     - The watchdog keeps one claim time per channel while claims are cleared per line. A forged B claim and a
       later A session claim stand together; B's next packet clears B's claim and the watchdog drops its only
       claim while A's still stands, so orders pass against a quote older than the threshold.
     - high
     - On every claim change the arbiter reports the ingress time of the oldest claim still standing, or a
       clear when none stands.
     - ``feed_seq_claim_oldest``; assertion ``a_open_oldest`` in ``aw_feed_arb_claim_chk``. Every CLAIM_OPEN
       now loads the watchdog's claim time (``ctrl_wd``, ``ctrl_wd_long``, ``top_stale``).
   * - RV2-4
     - The claiming line lost the first packet of a jump or a new session, so its claim lies one above the
       other line's confirming packet. The resync sets ``E`` at the claim and the confirming packet is dropped
       as a duplicate.
     - high
     - An accepted claim sets ``E`` and the highest sequence seen to the lower of the claim's sequence and the
       accepting packet's. Replaced by CR-1: a packet below the other line's claim no longer confirms it, so
       when the confirming line is level these packets are given up and the channel resyncs at the claim.
     - ``feed_seq_claim_lower`` (a jump from 5,000 to 100,000 and a session restart at 1, with the claiming
       line losing its first one or first three packets, now checked to resync at the claim),
       ``feed_session_gap``.
   * - RV2-5
     - In the planned intake, the tail register holds the last packet of a walk pass, but a filled hole closes at
       the highest sequence seen when it was filled. Packets at ``E`` during the walk extend the pass beyond it,
       so the hole closes while a parked descriptor still waits, and the hole that descriptor reveals is shown
       late.
     - high
     - No tail is kept back, and a set-aside head looks again at every step of its channel's walk, so most
       descriptors are judged before the walk's last move. A packet within a few positions of a window ahead of
       ``E``, or a descriptor behind another channel's waiting one, is still judged after its channel's filled hole
       has closed, and the channel is covered by the set-aside rule of RV3-3 meanwhile.
     - ``feed_seq_park_records``, ``ctrl_wd_park`` (see RV3-3).
   * - RV2-6
     - Scan requests for channels whose declarations cannot be made (a mark not yet issued, or a blocked
       channel) take every slot they ask for, and intake falls to one descriptor per 8 cycles.
     - high
     - The scan makes no request for a channel that is diverted or has an unissued mark, and a declaration slot
       for a channel that is diverted by its s2 does nothing.
     - ``feed_seq_declare_ptp``, ``feed_seq_chaos`` and ``feed_seq_chaos_stall`` run the scan against diverted
       channels; no directed test.
   * - RV2-7
     - Replays of one channel in consecutive slots read the list head in the cycle the previous replay's
       outcome is decided, so a popped descriptor is judged twice or the channel drains at half rate.
     - medium
     - The store's head is a register loaded from the RAM, and the next entry is read at the replay's s1 and
       loaded only if the replay is popped.
     - ``feed_seq_chaos_stall`` (replays kept at the head and set aside again); assertions ``a_park_entry``,
       ``a_park_order``; ``model/feed_pipe.m`` (``ROLLBACK`` variant caught).
   * - RV2-8
     - The stated finish bound and the store's size count only the channel's own walk. A channel whose pass is
       queued again behind other channels' walks waits about 6,050 cycles against a bound of about 2,100, and a
       walk backlog of about 2,000 positions overflows the 1,024-entry store.
     - medium
     - At most one walk per channel is queued, and the bound counts the walks queued ahead and those of every
       waiting channel set aside ahead. The store's 1,024 entries are a limit of their own, past which
       descriptors are freed and counted under NO_CELL.
     - ``feed_seq_park_worst`` (two 1,023-position walks back to back, each resync within its bound),
       ``feed_seq_chaos_stall`` (the store fills on all three seeds).
   * - RV2-9
     - Lines in step lose the same packets at t0 and the hole is declared by evidence at about t0, with its first
       request due at t0 + 21 µs. A retry deadline counted from the declaration owes the range again at
       t0 + 10 µs when ``RETRY_TIMER`` is 10 µs, before the first request.
     - medium
     - A slot's first deadline is the declaration's due time. Each later deadline is ``ptp_time`` plus
       ``RETRY_TIMER`` when the first beat of the slot's request is taken on ``m_rtx``, and no retry falls due
       while a request is owed or waits on ``m_rtx``.
     - ``gap_rec_retry_due`` (first request due 21 µs after the declaration, ``RETRY_TIMER`` 10 µs, then
       ``m_rtx`` held 25 µs past the due time); assertions ``a_retry_not_owed``, ``a_expired_not_owed``.
   * - RV2-10
     - A forged packet of the new session with a sequence below its true start moves the session claim down,
       so ``E`` starts at a sequence that no line will deliver, and the whole new session queues behind an
       unanswerable gap until the watermark resync.
     - medium
     - A session claim never moves down to a lone lower packet of its line, and the resync point moves below a
       claim only to a packet of a line level with ``E``.
     - ``feed_seq_claim_down``, ``feed_seq_claim_down_other``, ``feed_seq_claim_lower``.
   * - RV2-11
     - In the planned intake, a parked packet exactly a window ahead of a pending tail position parks again,
       and no pass is queued to move the tail, so the channel hangs.
     - high
     - No tail is kept back. A packet a window ahead is set aside and looks again at every step of its channel's
       walk, which is always queued while positions are left.
     - ``feed_seq_walk_ahead``, ``feed_seq_park_race``, ``feed_seq_stall_free``, ``feed_seq_park_worst``;
       ``model/feed_pipe.m`` (cover point and liveness).
   * - RV2-12
     - The Recovery limits text said the window limits a joint loss, while with declaration by evidence the
       buffer watermark sets the limit (about 117 minimum-size packets at full rate).
     - low
     - The specification's Recovery limits are written from the rules.
     - ``feed_vf1_watermark`` (a 500-packet joint loss at full rate ends in a watermark resync in mid-merge).
   * - RV2-13
     - The plan did not say how a diverted descriptor is freed and reported when the parked store is full.
     - low
     - When the store is full, a diverted head takes a slot and an intake descriptor that must wait is not
       appended. Either is freed with ``AW_LOP_FREE_PKT``, gets no outcome and is counted under NO_CELL of its
       line.
     - ``feed_seq_chaos_stall``, ``feed_seq_park_full``; ``model/feed_pipe.m`` (cover point); ``ctrl_no_cell``
       (the control unit's count, on each line alone and with the receivers' drops of the same cycle).

Review of the deferred intake
-----------------------------

The deferred store that replaced the parked lists was reviewed in the same way, by a reviewer who read only the
requirements, the plan and the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV3-1
     - A slot decides a wait at s2 from values read at s1 while the walk takes the channel's last step or issues
       its mark in between, so the blocked flag is set after the last clear and the channel and the store stop
       for good.
     - high
     - None needed. The walk steps only on the even s1 cycle, and s1 registers the walk flag, the mark state
       and the walk count with that cycle's step applied, so the wait is decided against the live walk and a
       flag set at s2 always meets a later step. The same forwarding keeps a walk count raised at s2 from losing
       the step of its s1.
     - ``feed_seq_park_race`` (a packet a window ahead, an accepted jump and a fill candidate swept across the
       walk's last step and its mark); assertions ``a_blocked_pending`` and ``a_pending_queued`` in
       ``aw_feed_arb_chk``.
   * - RV3-2
     - A channel's descriptor set aside behind another channel's blocked store head waits for that walk too,
       beyond the interface's bound, and its due declarations wait while it is diverted.
     - medium
     - The in-order store is kept. The specification's bound counts the walk of every waiting channel set aside
       ahead, and states that only channels with nothing set aside are judged meanwhile and that declarations
       by ``ptp_time`` wait while a channel has entries set aside.
     - ``feed_seq_park_worst`` (two walking channels, each measured against the bound with both walks).
   * - RV3-3
     - While a channel's descriptors are set aside, the watchdog shows no open hole for a hole they reveal, so a
       stale channel can be reported late by up to the set-aside time, longer than a 1 µs class threshold.
     - high
     - A channel with descriptors set aside counts as having a gap open since the ingress time of the first one
       it set aside since it last had none. The deferred store sends an open record with that time and a clear
       record after the hole events of its last replay on the hole stream. The watchdog takes both past its
       event queue, counts the oldest of the set-aside time, the claim and the holes, and ends the count 259
       edges after the clear, once every earlier hole event has shown.
     - ``feed_seq_park_records`` (a channel set aside behind its own walk and one behind another channel's walk:
       the open's time, the clear after the replays' hole events), the record checks of every sequencer test,
       ``ctrl_wd_park`` (the watchdog's open time and the clear's edge against holes, a claim, a voided clear and
       a full event queue); assertions ``a_park_reason``, ``a_open_wait``, ``a_park_state``, ``a_park_time`` and
       ``a_park_compared``. The top-level test ``top_park_stale`` is written from the specification by
       verification and was not run here.
   * - RV3-4
     - A feed A entry is stored with its twin flag, the store fills, and its feed B twin is freed under NO_CELL.
       The replayed feed A entry still declares the hole by the freed twin's ingress time.
     - low
     - A feed A head whose feed B twin follows is set aside only while two entries are free, and is freed itself
       otherwise.
     - ``feed_seq_park_full``; assertion ``a_twin_room`` in ``aw_feed_arb_park_chk``.
   * - RV3-5
     - Cells held by set-aside descriptors count toward the seven-eighths watermark, and at 256 cells the store
       can hold every cell, so it can resync an unrelated channel.
     - low
     - Stated in the specification's Recovery limits. No cap.
     - No test, because the behaviour is the watermark's own rule applied to cells that the store holds:
       ``feed_watermark`` and ``gap_rec_watermark`` test the watermark resync, and ``top_park_full`` fills the
       store at 4,096 cells, where it holds at most a quarter of them. No test fills the store at 256 cells.

Claim rule findings
-------------------

These cases were found by reading the claim rules of the arbiter against the specification and the message
model, after MF-5 (a) was left open.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - A forged new-session packet on a line that is level with ``E``, below the other line's session claim,
       confirms that claim from below. The channel resyncs at the forged sequence and applies the forged packet
       (MF-5 (a)).
     - high
     - Only a packet at or above the other line's claim confirms it: at the claimed sequence, above a claim
       made while level, or continuing its own claim made off level whose gap-free run reaches the claim. The
       packets that a level line delivers below a standing claim are given up, and their instruments stay
       stale until a quote or snapshot restores them.
     - ``feed_seq_claim_level_forged`` (fails before the fix), ``feed_seq_claim_lower``,
       ``feed_seq_session_skew``,
       ``feed_seq_claim_level_loss``, ``feed_seq_claim_level_jump``; assertions ``a_confirm_from_above`` and
       ``a_confirm_point``; ``model/feed_msgs.m`` (passes with ``CONFIRM_LOW`` true, run outside ``make
       model``).
   * - CR-2
     - A lower packet inside the confirming line's run broke the run, so one forged packet made the claim at
       the other line's higher sequence win and the first new-session packet was skipped (``LOW_BREAKS``).
     - high
     - The run grows only by the sequence just above it, and any other packet leaves it as it is.
     - ``feed_seq_claim_run_low`` (fails before the fix); ``model/feed_msgs.m`` (``LOW_BREAKS``).
   * - CR-3
     - A forged packet exactly one below the first genuine packet of a line that is not level starts a run
       that reaches the other line's claim, so the channel resyncs at a sequence that never existed and
       requests it until its retries run out.
     - low
     - None. The forged packet is never applied, and the specification bounds the stale time at
       ``GAP_TIMER + 1 µs + 4 x RETRY_TIMER`` from the hole's reveal.
     - ``feed_seq_claim_run_start`` (the resync at the forged sequence and its unfilled gap),
       ``feed_seq_claim_forged_level`` (a forged packet that makes a level claim gives up its line's genuine
       packet below the other claim, found by the message model).
   * - CR-4
     - The arbiter moved a jump claim to a later jump packet of its line that was not its next successor,
       which the specification did not state and neither model did.
     - medium
     - Every claim keeps its first packet. Later packets of its kind and session only count successors and
       grow the run.
     - ``feed_seq_claim_jump_keep`` channel 0 (a forged far jump on the claiming line, fails before the fix).
   * - CR-5
     - A forged far jump restarted a jump claim with a new time, so its acceptance by ageing waited another
       line timeout.
     - medium
     - As CR-4.
     - ``feed_seq_claim_jump_keep`` channel 1 (fails before the fix).
   * - CR-6
     - A forged packet at the claiming line's next sequence accepted an aged claim and was applied.
     - medium
     - The packet that accepts a claim of its own line is dropped, and the line's next packet reveals its
       sequence with the claim's, so it is recovered.
     - ``feed_seq_claim_aged_next`` (fails before the fix), ``feed_seq_claim_far``,
       ``feed_seq_claim_timeout``; assertions ``a_aged_not_taken`` and ``a_aged_hp_kept`` in
       ``aw_feed_arb_judge_chk``; ``model/feed_msgs.m`` (``AGED_DROP``).
   * - CR-7
     - Found while fixing CR-4: with the jump claim kept, a forged pair below an aged claim could accept it
       at the lower pair and move ``E`` down to a forged sequence.
     - medium
     - Ageing and the successor count accept only at a packet at or above the claim, and resync at the claim.
     - ``feed_seq_claim_aged_next`` channel 1 (a forged pair far below an aged claim); assertion
       ``a_own_accept_at_claim``.
   * - CR-8
     - A descriptor freed for a full store left its slot with ``AW_LOP_FREE_PKT`` only because that is the
       default op code when no action is taken.
     - low
     - The judge sends the free code explicitly for a freed descriptor.
     - ``feed_seq_park_full``, ``feed_seq_chaos_stall``; assertion ``a_freed_code``.

Review of the claim rules
-------------------------

The claim rules of CR-1 to CR-8 were reviewed by a reviewer who read only the requirements and the
specification. In the cases below, o5 is the last packet of the old session and n1 the first of the new one. A
test listed as failing is in ``dv/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV4-1
     - A lower packet never moves its own line's claim. When A delivers n2 before n1, or a forged n300 ahead of
       n1, and B delivers the new session a little later, B's copy of A's claim confirms it and every sequence
       below the claim is given up, although both lines delivered it.
     - high
     - A packet of a claim's kind and session on its own line that lies exactly one below the claim moves the
       claim down to it and grows its run, and the claim keeps its first ingress time for ageing and the
       watchdog. This replaces CR-4's rule that every claim keeps its first packet, for that packet only. Any
       other lower packet leaves the claim (RV5-1, RV5-2). With the forged n300, A's own n299 moves the claim
       to 299 and B's run from n1 reaches it (RV4-6), so nothing is given up. A line that delivers the new stream
       out of order by more than one gave up the packets it delivered more than one below its claim, which the
       lowest packet now keeps (RV6-0).
     - ``feed_seq_claim_rv4_reorder``, ``feed_seq_claim_rv4_forged_high`` (both fail before the fix);
       ``model/feed_msgs.m`` (``MOVE_DOWN``).
   * - RV4-2
     - A packet of another session replaced a line's session claim, so a forged packet of a third session
       between A's n1 and n2 moved A's claim to n2, and B's n2 confirmed it with n1 given up.
     - high
     - A packet of another session replaces a claim only once the claim is older than the line timeout. A
       second session change within that time waits for the first claim.
     - ``feed_seq_claim_rv4_third_sess`` (fails before the fix).
   * - RV4-3
     - A reordered o5 that A delivers after its n1 lies above A's highest sequence and clears A's claim, so B's
       higher claim is confirmed and n1 is given up.
     - high
     - A contradicting packet no longer clears its line's claims. A contradicted claim is quiet for the
       watchdog, is never confirmed by the other line and never accepted by ageing or by the successor count,
       but it still lends its run under the third case, which keeps n1 here. Its line's next packet of its
       kind renews it when that packet extends its run or lies one below it, with that packet's ingress time,
       and replaces it at once otherwise (RV5-3 to RV5-5). A forged claim on a lagging line is contradicted by
       that line's next genuine packet as before, so it neither holds the channel gapped nor ages, and the
       line's next claim replaces it.
     - ``feed_seq_claim_rv4_late_old`` (fails before the fix), ``feed_seq_claim_lag`` (checks the forged claims
       contradicted in place of cleared), ``feed_seq_claim_oldest``; assertions ``a_clear_only_resync`` and
       ``a_contra_no_own_accept``; ``model/feed_msgs.m`` (``CONTRA_KEEPS``).
   * - RV4-4
     - A forged copy on the lagging line confirms a claim and is applied while the leading line's genuine first
       copy was dropped as a claim packet.
     - high
     - A confirming packet above the claimed sequence and inside the claiming line's run is dropped after the
       resync and recovered. A forged copy of the claimed sequence itself is still applied, because the claiming
       line's copy is freed and not kept. Keeping it needs a cell held per claim.
     - ``feed_seq_claim_rv4_first_copy`` (channel 1 passes after the fix, channel 0 fails); assertion
       ``a_confirm_drop_above``.
   * - RV4-5
     - A forged pair far above a claim that has aged accepts it beyond 4,096 packets. The cause 2 resync and the
       later resync for lines below ``E`` give up the claim packets, and the channel is blocked meanwhile.
     - high
     - None. The acceptance beyond the window is a stated rule (``feed_seq_claim_far``), and limiting it would
       change that rule.
     - ``feed_seq_claim_rv4_aged_pair`` (fails).
   * - RV4-6
     - The leading line loses n1 and the level lagging line delivers it afterwards, so n1 is given up. The
       never-answered gap of CR-3 drops the packets queued behind it at the retry resync.
     - high
     - The third case of confirmation no longer needs the confirming line's lower claim to have been made off
       level, so the level lagging line's claim at n1 lends its run and the channel resyncs at n1, which is
       requested. The hole from that resync point up to the confirming packet is declared at once. Only the
       lagging line revealed it and the leading line's packets all lie above the highest sequence seen, so it
       would otherwise wait for its timer, and at full rate with a skew of 300 packets the leading line then
       ran 1,024 packets ahead of ``E`` and a jump confirmed there gave up every packet below it
       (``feed_seq_session_skew``, found while fixing). The never-answered gap of CR-3 is unchanged.
     - ``feed_seq_claim_rv4_lead_lost`` (fails before the fix), ``feed_seq_claim_lower`` and
       ``feed_seq_session_skew`` (now check the resync at the lagging line's first packet and its declaration),
       ``feed_seq_claim_run_start``; ``model/feed_msgs.m`` (``LEVEL_RUN``, ``LOW_DECLARE``).
   * - RV4-7
     - The run cap of 2,047 was tighter than the 4,096-packet gap needs. A run of 2,100 from B's off-level
       claim did not reach A's claim at 2,101, and B's n2101 confirmed there with 2,100 packets given up.
     - high
     - The run counts up to 3,072 sequences. With the 1,023 above the claim that a confirming packet may lie,
       the hole stays within 4,096 packets.
     - ``feed_seq_claim_rv4_run_cap`` (fails before the fix).
   * - RV4-8
     - A claim on a line that stops carrying the channel, such as a forged far jump or a forged session claim,
       held the channel gapped without bound, and its orders were rejected STALE.
     - medium
     - The next judged packet of the other line quiets the claims of a line that has carried no packet of the
       channel for the line timeout. They still stand for confirmation and ageing but no longer hold the
       channel gapped.
     - ``feed_seq_claim_rv4_silent`` (fails before the fix), ``feed_seq_claim_resync`` (a quiet claim still
       accepted later); assertion ``a_stale_on_feed``.
   * - RV4-9
     - The 1.021 ms bound for a never-answered gap leaves out the request pipeline, the queue behind other gaps
       on ``m_rtx`` and the wait for descriptors set aside.
     - medium
     - The specification names these delays. A hole declared by the timer on a channel with no advance queued
       or running now leaves from its own slot instead of waiting as a mark for the shared advance, and the scan
       keeps a mask of every channel it finds due, so the first request leaves within 49 cycles of the
       declaration threshold plus 9 cycles per request frame ahead on ``m_rtx`` (Retransmission requests). A
       declaration behind an advance still waits for the advances queued ahead of it.
     - ``feed_seq_claim_rv4_due`` (failed before the fix: the last of eight first requests ended about 1.9 µs
       after its due time, now 170 ns; its check now takes the specification's bound, as the declaration itself
       comes 40 ns after the due time), ``feed_seq_declare_due`` (320 holes over every scan phase, 17 to 49
       cycles), ``feed_seq_park_race`` (a mark made while the advance runs); assertion ``a_mark_direct``.
   * - RV4-10
     - Found while fixing RV4-1 and RV4-6: a forged packet of the new stream that makes a level claim, or lies
       exactly one below its line's claim or its first genuine packet, now sets the resync point at its own
       sequence when the other line confirms from above or through the run. Before, a claim made level lent no
       run and a lower packet moved no claim, so the channel resynced at a genuine sequence.
     - medium
     - None. The forged packet is never applied, and its cost is that of CR-3: its sequence is requested and
       never answered, and the channel resyncs when the gap's retries run out. The alternative gave up genuine
       packets that a line had delivered intact, which the requirements' invariant does not allow. A forged
       packet more than one below a claim now becomes its lowest packet, with the same cost (RV7-1,
       ``feed_seq_claim_down``).
     - ``feed_seq_claim_forged_level``, ``feed_seq_claim_level_forged`` and ``feed_seq_claim_run_low`` (their
       checks follow the new rule: the resync at the forged sequence, its gap declared and never filled, the
       forged packet never applied).

The reviewer also listed ambiguities, now settled in the specification. Forward jumps and packets of another
session never make a line level. When the third case of confirmation holds, the channel resyncs at the
confirming line's own lower claim even if another case also holds. The confirming packet counts neither as its
line's claim nor as part of that claim's run. Any packet of the claim's kind and session that is not the next
successor restarts the successor count, replays included. A session change during an old-session gap still
drops the old packets queued behind it, which needs a decision by the customer.

Review of the changed claim rules
---------------------------------

The rules that fixed RV4-1, RV4-3 and RV4-6 were reviewed from the specification alone, in the form in which they
first moved a claim down by any amount under 1,024 and kept a contradicted claim for every use. In the cases
below, O is the old session, N the new one and nK sequence K of N.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV5-1
     - A forged lower packet moved the confirming line's claim down by more than one and restarted its run, so
       the run no longer reached the other line's claim and the packet only that line delivered was given up.
       B's n100 was lost this way when a forged (N, 90) followed it.
     - high
     - A claim moves down only to a packet exactly one below it, and its run then grows by one. No move
       restarts a run. A packet further below now becomes the claim's lowest packet and leaves the run as it
       is (RV6-0), so the forged (N, 90) sets the resync point at 90 and costs its gap (RV7-1).
     - ``feed_seq_claim_rv5_move_run``
   * - RV5-2
     - A's claim at n5 moved down to n1 and its run restarted, so a forged n6 on B confirmed it from outside
       the run and was applied in place of A's dropped copy.
     - high
     - As RV5-1: A's n1 to n3 leave the claim, n4 moves it to 4 with the run up to n8, and the forged n6 lies
       inside that run, so it is dropped and recovered. A's n1 to n3 are now kept as the claim's lowest packet
       (RV6-0), and the resync is made at n1.
     - ``feed_seq_claim_rv5_move_copy``
   * - RV5-3
     - A contradicted forged session claim kept its line's slot, and the line's genuine packets of the next
       session were dropped for up to the line timeout, while nothing counted as a gap.
     - high
     - A contradicted claim is replaced at once by its line's next packet of its kind that neither extends its
       run nor lies one below it, whatever its session or age.
     - ``feed_seq_claim_rv5_quiet_block``
   * - RV5-4
     - A contradicted jump claim that ``E`` had passed counted again at its old sequence when its line jumped,
       and its acceptance moved ``E`` down, so recovered packets were applied a second time.
     - high
     - A jump claim below ``E + 1024`` is cleared when a feed packet of its channel is judged, before the
       packet is tested against the claims. The claim less ``E`` is subtracted in halves at s1, beside the
       line's last sequence less ``E``, and compared at s2. The contradicted claim is also replaced by the jump
       (RV5-3).
     - ``feed_seq_claim_rv5_stale_jump``; assertion ``a_jump_clear``
   * - RV5-5
     - A contradicted forged claim of the next session was confirmed by the other line's genuine packet once
       the session changed, and the packets below it were given up.
     - high
     - A contradicted claim is never confirmed. It still lends its run under the third case.
     - ``feed_seq_claim_rv5_predicted``; assertion ``a_contra_no_confirm``
   * - RV5-6
     - The Staleness watchdog section said a claim counts until it is accepted or cleared.
     - low
     - It now says a claim counts until it is accepted, cleared, contradicted or quieted by its line's
       silence.
     - None (wording)
   * - RV5-7
     - One packet could both move a claim, keeping its time, and make a contradicted claim count again, taking
       the packet's time.
     - low
     - A claim that counts keeps its time when it moves, and only a contradicted claim that is renewed takes
       the renewing packet's time.
     - None (wording)
   * - RV5-8
     - The list of cases that give up packets said a forged packet that moved a claim down let the other line
       confirm it from above, which a claim made off level does not allow.
     - low
     - The list now names the case of a claim made level only.
     - None (wording)

Review of the lowest packet
---------------------------

A new stream that both lines delivered out of order by more than one was given up below the claim: a claim moved
only to a packet exactly one below it, so a line that delivered 3, 1, 2 had its 1 dropped without a trace, and
after the resync at 2 the other line's copy of 1 was a duplicate. Each claim now keeps a lowest packet, and the
channel resyncs there (Feed sequencing). The first form of that rule was reviewed twice from the specification
alone, by reviewers with no part in it, and the specification was changed after each review. In the cases below,
O is the old session, N the new one and nK sequence K of N.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV6-0
     - Both lines level on O. Each line carries N reordered as n3, n1, n2, n4 and so on, feed A ahead of feed B.
       A's claim moved to 2, B's n3 confirmed it, and n1 was neither applied nor requested. With n1 lost on B
       the same happened.
     - high
     - A packet of the claim's kind and session on its line, 2 to 1,023 below the claim, below its lowest
       packet and within its span, becomes the claim's lowest packet. Confirmations and acceptances resync at
       the lowest packet.
     - ``feed_seq_claim_low_reorder`` and ``feed_seq_claim_low_lost`` (unit), ``top_claim_low_reorder`` and
       ``top_claim_low_lost`` (top), all failing before the fix; assertions ``a_low_near`` and ``a_span_cap``.
   * - RV6-1
     - A forged lower packet on the line whose run must reach the other line's claim capped the run by the
       span, so the run stopped short and 2,101 packets that line delivered were given up.
     - high
     - The run takes precedence: when it grows with the span at 3,072, the lowest packet moves up by one.
     - ``feed_seq_claim_low_span`` (a lower packet taken at a span of exactly 3,072 and refused one beyond it, and
       a run that moves it up).
   * - RV6-2
     - After a resync at a lowest packet by the first or second case, the hole up to the confirming packet was
       left to the timer. The leading line ran beyond the window and a jump resync gave up packets that both
       lines delivered.
     - high
     - The hole from the resync point up to the accepting packet is declared at once whenever it is not empty
       (see RV7-2, which widened this).
     - ``feed_seq_claim_low_reorder``, ``feed_seq_claim_far``.
   * - RV6-3
     - The confirming line's lower claim that does not reach the claimed sequence limited the resync point by
       its sequence, which gave up that line's own lowest packet, and the rule could be read two ways.
     - high
     - The resync point is the higher of the two claims' lowest packets.
     - ``feed_seq_claim_low_cut``.
   * - RV6-4
     - The successor count and ageing still resynced at the claim, below which the line's lowest packet was
       given up without a listed case.
     - high
     - Every acceptance resyncs at the claim's lowest packet, and the 1,024 and 4,096 limits count from the
       resync point.
     - ``feed_seq_claim_low_succ``.
   * - RV6-5
     - A later copy on the other line of a sequence that the claiming line delivered first, between the
       lowest packet and the claim, is applied in place of the dropped first copy, and so is a forged copy.
     - high
     - None in the RTL. The specification lists it with the copies inside the run, which the confirming line
       already delivers again when it lags. Keeping the first copies needs cells held per claim, as for RV4-4.
     - ``feed_seq_claim_rv4_first_copy`` (the claimed sequence itself; fails, listed).
   * - RV6-6
     - A jump claim was cleared when its lowest packet fell below ``E + 1024``, so a forged packet just above
       the window cost the genuine jump's packets.
     - medium
     - A jump claim is cleared by its own sequence. When only its lowest packet falls below ``E + 1024``, the
       lowest packet moves up to the claim.
     - ``feed_seq_claim_low_jump``.
   * - RV6-7
     - A packet further below a contradicted claim could either become its lowest packet or replace it.
     - medium
     - Settled by RV7-3.
     - ``feed_seq_claim_low_renew``.
   * - RV6-8
     - The span cap could be read two ways when a claim with a lowest packet below it moves down.
     - low
     - The specification states that a move by one keeps the span and grows the run up to 3,072.
     - None (wording)
   * - RV6-9
     - Sentences that the change made false: where the resync point can go, a lone packet and the resync
       point, and three entries of the list of given-up cases.
     - low
     - Reworded.
     - None (wording)
   * - RV7-1
     - A forged lowest packet starts a gap that never fills. Gaps fill in order, so the genuine sequences of the
       same gap are given up too, until the retries run out.
     - high
     - None in the RTL. The list states it. The alternative gave up reordered genuine packets, which the
       requirements' invariant does not allow, while the forged packet itself is never applied.
     - ``feed_seq_claim_down`` (the forged packet below the claim sets the resync point, its gap is declared and
       never filled, the forged packet is never applied), ``feed_seq_claim_rv5_move_run``.
   * - RV7-2
     - A resync at the claim itself, with the confirming packet above it, left a hole that the line that
       revealed it could never declare, while the leading line's packets lay above the highest sequence seen.
       At default settings about 1,000 packets that both lines delivered were given up. This predates the
       lowest packet.
     - high
     - After every accepted claim the hole from the resync point up to the accepting packet is declared at once
       whenever it is not empty. An accepting packet that is dropped is revealed on its own by the next packet,
       so an acceptance by ageing costs two requests where it cost one.
     - ``feed_seq_claim_far``, ``feed_seq_claim_low_succ``, ``top_claim_review``, ``feed_sr1``,
       ``feed_claim_replay``, ``feed_forged_claim``, ``feed_claim_kinds`` (their checks follow the rule).
   * - RV7-3
     - A lower packet replaced a contradicted claim, so a line that delivered the new stream reordered after a
       late old packet lost the run that the third case needed, and packets it delivered were given up.
     - high
     - A packet that can become a contradicted claim's lowest packet renews the claim, keeping its run.
     - ``feed_seq_claim_low_renew`` (fails before the fix).
   * - RV7-4
     - Sentences out of step with the changed rules, among them the cause 2 resync, which can follow the
       successor count too.
     - low
     - Reworded.
     - None (wording)
   * - RV6-10
     - Found while implementing RV6-4: the third case of confirmation, and an acceptance beside the other line's
       reaching claim, took the other line's lowest packet even where the confirmed or accepted claim's own lay
       lower, so that line's packets below it were given up.
     - high
     - The resync point is the lower of the two lowest packets in both cases.
     - ``feed_seq_claim_low_min`` (fails before the fix), ``top_claim_accept_min``.
   * - MM-1
     - Found by the message model: the confirming line's own claim lay above the claim it confirmed by the first
       case, and its lowest packet below, and that packet was given up.
     - high
     - The resync point is the lower of the two lowest packets.
     - ``feed_seq_claim_low_above`` (unit) and ``top_claim_high_lends`` (top), both failing before the fix;
       ``model/feed_msgs.m``.
   * - MM-2
     - Found by the message model: an acceptance by the claiming line ignored the other line's lower claim whose
       run reaches it, and that claim's packets were given up.
     - high
     - The acceptance resyncs at the lower of the two lowest packets, as the third case of confirmation does.
     - ``feed_seq_claim_low_aged`` (unit) and ``top_claim_accept_reach`` (top), both failing before the fix;
       ``model/feed_msgs.m``.
   * - MM-3
     - Found by the message model on the first form of the rule: a confirming line's lower claim that does not
       reach set the resync point at its own sequence, below which both lines had delivered a packet.
     - high
     - Fixed with RV6-3 (the higher of the two lowest packets).
     - ``feed_seq_claim_low_cut``.
   * - MM-4
     - Found by reading while the message model was brought up to the rule: a contradicted claim of the
       confirming line at the claimed sequence itself lent no lowest packet, so its line's packets below it were
       neither applied nor requested. B delivers n3, n1 and a reordered o31 that contradicts B's claim, A then
       claims at n3, and B's n4 confirms A's claim with the resync at 3, so B's n1 is given up and n2 is never
       requested.
     - high
     - A claim at the claimed sequence reaches it, so it counts under the third case of confirmation and the
       channel resyncs at the lower of the two lowest packets. An acceptance by the claiming line takes the
       lowest packet of the other line's claim at the same sequence in the same way.
     - ``feed_seq_claim_low_same`` (unit) and ``top_claim_same_low`` (top), both failing before the fix;
       assertions ``a_confirm_point`` and ``a_chain_below``.
   * - MM-5
     - Found by the message model once a line could send the old session's last packet late: a contradicted claim
       replaced by its line's next packet of the session lent nothing to the new claim, so the packets that only
       the replaced claim recorded set no resync point. B delivers n2 (a claim) and n3, its late o4 contradicts
       the claim, and B's n5 replaces it. A lost n2 to n4, and A's n5 confirms B's claim at 5, so the channel
       resynced at 5 and B's n2 and n3 were given up. When A's own claim at 3 reaches 5, the resync was at 3 and
       B's n2 was given up.
     - high
     - A packet of the contradicted claim's session above the top of its run and less than 1,024 above the claim
       makes the new claim with the contradicted claim's lowest packet, while the span from it to the new claim
       is at most 3,072. The depth of a lowest packet grows to 12 bits. The case resyncs at 2, and 2 to 4 are
       requested and recovered.
     - ``feed_seq_claim_replaced_low`` and ``feed_seq_claim_replaced_reach``, both failing before the fix;
       assertions ``a_lift_from_above`` and ``a_lift_taken``; ``model/feed_msgs.m`` (``REPLACED_KEEPS_LOW``).
   * - MM-6
     - Found by the message model: an acceptance by the claiming line took the other line's claim only at or
       below it, never above, as a confirmation does. A claims at n4 with n2 as its lowest packet and its late o4
       contradicts the claim. B claims at n3 and delivers n4, and past the line timeout B's n5 accepts B's claim,
       so the channel resynced at 3 and A's n2 was given up.
     - high
     - An acceptance also resyncs at the lowest packet of the other line's claim of the same kind and session
       above it, contradicted or not, when that lies below its own. The case resyncs at 2, and 2 to 5 are
       requested and recovered.
     - ``feed_seq_claim_accept_above``, failing before the fix; assertion ``a_own_accept_at_claim``;
       ``model/feed_msgs.m`` (``AGED_ABOVE``).
   * - RV7-5
     - With one line down, a loss of about 16 packets or more at full rate had the line's own jump claim
       accepted by the successor count, about 20 µs after the reveal, before the timer declared the hole at
       21 µs, and that resync dropped the held packets. With 101 to 164 lost out of 1,400, the claim made at
       1,125 was accepted at 1,141, 101 to 164 were never requested and only 376 packets were applied. Found by
       the second reviewer outside the change.
     - high
     - The first packet beyond the window declares the hole at ``E`` at once (R8-3), so no packet of the case is
       taken for a jump, and the hole is requested at its due time and recovered. When no gap slot is left for
       that declaration, the successor count with the other line down accepts a jump claim only while no packet
       is missing at ``E``.
     - ``feed_seq_claim_down_loss`` (unit) and ``top_claim_down_loss`` (top), both failing before the fix;
       assertion ``a_succ_no_gap``.

Review of the window overflow
-----------------------------

The fixes of MM-4 and RV7-5 were reviewed from the specification alone by a reviewer with no part in them. In the
first form of the RV7-5 fix, the successor count with the other line down waited while any packet was missing at
``E``, for claims of both kinds. The review showed that this was not enough, and the rule was replaced by a
declaration when the window overflows (Holes and gaps), with the wait kept for jump claims when no gap slot is
left.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R8-1
     - With feed B down, A loses o101 and a new session follows at once. The wait held A's session claim until
       the timer declared o101 about 21 µs later, so about 1,019 new-session packets were dropped as claim packets
       instead of 16. Their gap outlasts the watermark at a 50 µs round trip, and beyond about 83 µs of
       ``GAP_TIMER`` it exceeds 4,096 packets.
     - high
     - The wait applies to jump claims only. A window overflow never makes a session claim, and the old session's
       gap is cancelled by the acceptance anyway.
     - ``feed_seq_claim_low_same`` and the other session claim tests; assertion ``a_succ_no_gap``.
   * - R8-2
     - The text said the wait lasted until the gap was recovered or resynced, but a declaration moves ``E`` past
       the gap, so the wait ends there.
     - medium
     - The text states that the count waits until the hole at ``E`` is declared or filled.
     - None (wording)
   * - R8-3
     - With one line down and one channel at full rate, the timer (21 µs) is longer than the window takes to
       fill (20.97 µs). After each declaration the packets dropped as jumps meanwhile left a hole a few packets
       larger than the last, so after 2.4 to 15 ms of sustained traffic a hole of 1,024 was taken for a jump and
       its packets were given up without a request.
     - high
     - A packet at or beyond ``E + 1024`` and less than 1,024 above the next sequence above the highest seen
       declares the hole at ``E`` at once while a gap slot is left, from either line, and is judged again. Its
       request still falls due at the reveal time plus ``GAP_TIMER`` plus 1 µs, so a reordered copy still fills
       it first. The wait of the successor count remains for the case in which no slot is left.
     - ``feed_seq_overflow_sustained``, ``feed_seq_overflow_lead``, ``feed_seq_overflow_noslot``,
       ``feed_seq_claim_down_loss`` and ``top_claim_down_loss``.
   * - R8-4
     - The new text was ambiguous: the clause on ``E`` coming within 1,024 of the claim applies to jump claims
       only, it did not say when the other line's state is tested, and the bound by ageing needs the claiming
       line to keep delivering.
     - medium
     - The text names jump claims, tests the other line as each successor is judged, and no longer claims a
       bound by ageing.
     - None (wording)
   * - R8-5
     - The expected result of the MM-4 case named only 1 and 2 as requested, but both lines' copies of 3 were
       dropped as claim packets, so the hole declared at once is 1 to 3.
     - low
     - The tests expect one request for 1 to 3.
     - ``feed_seq_claim_low_same``, ``top_claim_same_low``.
   * - R8-6
     - The list of given-up cases would have needed R8-1 to R8-3.
     - low
     - None needed after the fixes of R8-1 and R8-3.
     - None (wording)
   * - R8-7
     - Found by reading the fix of R8-3. A forged packet beyond the window and less than 1,024 above the next
       sequence above the highest seen declares the holes at ``E`` one after another while it lies beyond the
       window and gap slots are left, although the lagging line may still fill them. The slots stay taken until
       the holes are filled, and a timer declaration of another channel meanwhile can find none and resync that
       channel. A genuine overflow at full rate comes at most about 50 ns before the timer would declare the same
       hole, so only a forged packet makes the declarations early.
     - medium
     - None yet. Listed in the README's known issues. Declaring at most one hole per packet would bound it to one
       slot per forged packet.
     - None

Review of the replaced claim and the acceptance beside a claim above
--------------------------------------------------------------------

The fixes of MM-5 and MM-6 were reviewed from the specification alone by a reviewer with no part in them. Every
case was worked by hand from the text. R9-1 and R9-2 were changed in the RTL, and the others are stated in the
specification or listed as known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R9-1
     - A contradicted claim keeps its lowest packet only when replaced from above its run. B delivers n5, n2, a
       late old packet and n3, so n3 replaces B's claim at 3 with 3 as its lowest packet, and A, which lost n2,
       confirms it with its own n3. The channel resyncs at 3 and n2 is given up, where it resyncs at 2 without
       the late packet. A line duplicate inside the run does the same.
     - high
     - Every packet of the claim's session above the contradicted claim's lowest packet and less than 1,024 from
       the claim hands that lowest packet on within the span, not only one above the run. The low 12 bits of the
       new depth tell such a packet from one at or below the lowest packet.
     - ``feed_seq_claim_replaced_below`` (fails on the previous RTL at 3); assertions ``a_lift_from_above`` and
       ``a_lift_taken``.
   * - R9-2
     - A forged session claim at n0 on B, contradicted at once and standing until the change, kept 0 as the
       lowest packet of B's claim at n2 after B lost n1. A's n2 confirmed it, the channel resynced at 0, and the
       gap waited for a sequence that no line carries until its retries ran out, about 1 ms of the new session.
     - high
     - A contradicted claim hands its lowest packet on only within the line timeout of its ingress time, the
       age that ageing already forms. A forged claim repeated within every line timeout still hands it on, which
       the forged-packet entry of the specification names.
     - ``feed_seq_claim_replaced_aged`` (fails on the previous RTL at 0); ``feed_seq_claim_replaced_low`` and
       ``feed_seq_claim_replaced_reach`` for a young claim; assertions ``a_lift_from_above`` and
       ``a_lift_taken``.
   * - R9-3
     - A forged pair on the other line, a claim above the accepted claim with a forged lowest packet below the
       true start, sets an acceptance's resync point. The confirmation sentence that the acceptance copies already
       lets it through.
     - high
     - None yet. Named in the forged-packet entry of the specification's list.
     - None
   * - R9-4
     - One packet can both confirm the other line's claim and accept its own aged claim. A's claim at 6 with
       lowest 2, B's claim at 3 whose run breaks at 4, and B's n6 after the line timeout give 3 by the
       confirmation and 2 by the acceptance.
     - medium
     - The specification states what the RTL does: the confirmation is tested first and sets the resync point,
       here 3, so A's n2 is given up, which the list of given-up packets names.
     - None (wording)
   * - R9-5
     - The second case of confirmation and the claim-above sentence did not say whether a contradicted claim
       counts, and the R2 model case with A's n6 gave 2 or 3 by the reading.
     - medium
     - Both count a contradicted claim, as the RTL does. In that case A's n6 does not confirm, replaces A's
       claim at 6 keeping 2, and B's n6 confirms it at 2.
     - None (wording)
   * - R9-6
     - A packet of the claim's session 1,024 or more above it, or a packet of another session, forged or not,
       replaces a contradicted claim outright, and the MM-5 loss returns. A forged old packet just above the
       line's highest contradicts a genuine claim without any late packet.
     - medium
     - None yet. Named in the specification's list of given-up packets.
     - None
   * - R9-7
     - The lower lowest packet of the other line's claim can make an acceptance's hole exceed 4,096, so the
       cause 2 resync gives up packets that the accepted claim's own point kept.
     - low
     - None yet. Named in the specification's list of given-up packets. It needs a reordering of about 900 on
       one line.
     - None
   * - R9-8
     - The hole that a lower resync point adds needs a free gap slot. With none, the channel resyncs again and
       gives up the hole, spending one more epoch advance.
     - low
     - None yet. Listed in the README's known issues.
     - None
   * - R9-9
     - With A's n5 judged before B's n5 in the MM-5 case, B's n5 confirms A's claim and takes the higher of the
       two lowest packets, so n2 and n3 are given up. In the other order they are kept.
     - low
     - None yet. Named in the specification's list of given-up packets and in the README's known issues.
     - None

Timing review
-------------

These paths were found long in logic, not only in fan-out, by reading the full-size synthesis results.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - The watchdog hole engine's stage 4 walked the head chain through four chained 32-way selects of a slot
       index and then read 64-bit fields (-484 ps as written at full size).
     - medium
     - Slots are one-hot vectors, every slot's successor two steps on is formed in parallel, so the walk is three
       steps deep. The stage 2 pop walk is one-hot too, and the engine is split into three modules.
     - ``top_stale``, ``top_gap_threshold`` (outcomes unchanged); ``make synth`` (the chain walk is no longer
       among the 5,000 worst endpoints as written). The stage 2 head slot into stage 3 is TR-7.
   * - TR-2
     - The release read the 64-entry exposure array straight into the low-half subtraction, the estimate's
       worst path (+39.1 ps).
     - medium
     - The next head's exposure and amount are read a cycle ahead with the same-edge write forwarded, and the
       order's exposure is registered at edge 10 with a release forwarded.
     - ``risk_pipe_credit`` (releases swept across the next order's exposure read), ``risk_pipe_reports``,
       ``risk_pipe_random``; assertions ``a_head_expo_current``, ``a_head_amount_current``,
       ``a_res_expo_current``; ``make synth`` (the release's low half is no longer among the 5,000 worst
       endpoints as written). The high-half write is TR-10.
   * - TR-3
     - ``make elab`` warned (SV-276) that three reads in ``aw_stale_wd_out`` could pass the end of their
       vectors.
     - low
     - The entries after the pops are selected by shifting, and the head by an index into exactly four
       entries.
     - ``make elab`` (no warning).
   * - TR-4
     - The reject-rate record went from ``ptp_time`` through the rearm judgement into its queue's write enables
       (-61 ps as written at full size).
     - medium
     - The record is staged for a cycle before its queue, and free record slots load every cycle, so only the
       owed bits wait on the late push. Decision latency and every latch bound are unchanged.
     - ``ctrl_kill``, ``ctrl_kill_pairs``, ``top_kills``; ``make synth`` (the ``ptp_time`` path is no longer
       among the 5,000 worst endpoints as written). The tick update is TR-9.
   * - TR-5
     - The pop's channel selected the list head through two cascaded selects and then compared it with the
       next-link write address to set ``p1_fwd_q`` (-1,313.6 ps as written at full size).
     - high
     - The forward is compared against every apply-queue and gap-list head in parallel, and the channel only
       selects a result. The pop registers load every cycle and are read behind ``p1_valid_q``.
     - ``pkt_buf``, ``pkt_buf_4k``, ``top_smoke``, ``feed_arb_target``; unit synthesis of ``aw_pkt_buf`` at full
       size (``make synth TOP=aw_pkt_buf SYNTH_SDC=syn/pnr/constraint.sdc``: ``p1_fwd_q`` is not among the 5,000
       worst endpoints, which keep more than +81.4 ps). The pop's read-address net still fails as written
       (README known issues).
   * - TR-6
     - The free walker's cell register, which also addresses four link RAMs, went through two 12-bit compares
       into the segment count and ``wk_more_q`` (-1,240.8 ps at full size).
     - high
     - The end tests are registered from the next state, a restart takes tests made on each splice source, and
       the RAMs are addressed from a copy of the cell register that holds during a wait.
     - ``pkt_buf``, ``pkt_buf_4k``, ``top_smoke``, ``feed_arb_target``; assertions ``a_walk_ends``,
       ``a_walk_addr`` and ``a_walk_more``; the bounded proof ``pkt_free`` of ``make formal`` (8 cells, depth
       15: the walker hands out only listed cells, each once, and leaves none behind); unit synthesis of
       ``aw_pkt_buf`` (the walker's worst is -17.3 ps as written, from the receiver splice).
   * - TR-7
     - The watchdog's stage 2 walked the head over up to four pops after a decode of the head slot (-252.0 ps at
       full size).
     - medium
     - Stage 1 takes the first two steps on slot numbers and registers them one-hot, and stage 2 takes the last
       two.
     - ``ctrl_wd``, ``ctrl_wd_burst``, ``ctrl_wd_long``, ``ctrl_wd_flood``, ``ctrl_wd_resync``, ``top_stale``,
       ``top_gap_threshold``; unit synthesis of ``aw_stale_wd`` (``base_slot_s3`` is not among the 5,000 worst
       endpoints, which keep more than +331.6 ps; the stage 1 walk keeps +140.5 ps).
   * - TR-8
     - The watchdog's compare stage read the threshold, mark and times behind the refresh pick and the forward
       hits, then compared 64 bits (-89.5 ps at full size). Stage 3 reached a filled hole's successor through
       two chained indexed selects.
     - medium
     - Sequence compares use the commit's channel. Time compares are made on stored and forwarded values and
       selected by the hits. The refresh pick is registered, and the successor is reached on one-hot slots.
     - The tests of TR-7; unit synthesis of ``aw_stale_wd`` (``b_x_mark`` +216.7 ps, stage 3 +269.6 ps). The
       compare stage's channel select still fails by 36 to 61 ps as written, depending on the run.
   * - TR-9
     - The reject-rate judgement wrote level and tick straight into all 64 clients' buckets (-125.1 ps at full
       size).
     - medium
     - The write is registered and lands a cycle later, and reads of that client in between take the
       registered write.
     - ``ctrl_kill``, ``ctrl_kill_fixes``, ``ctrl_kill_pairs``, ``ctrl_kill_pin_full``, ``top_rate``,
       ``top_auto_kill``, ``top_reject_pairs``; unit synthesis of ``aw_kill_ctl`` (the bucket writes are not
       among the 5,000 worst endpoints, which keep more than +1,520.7 ps).
   * - TR-10
     - A release's high-half subtraction and borrow drove the write enable of the exposure array (-116.2 ps at
       full size).
     - medium
     - The high half is subtracted a cycle early with and without the borrow, and the write follows a 2:1 pick.
     - ``risk_pipe_credit``, ``risk_pipe_reports``, ``risk_pipe_random``, ``top_credit``; unit synthesis of
       ``aw_credit_expo`` (``expo_q`` worst +995.1 ps); ``make pnr-synth PNR_ONE=u_risk_pipe`` (+294 ps
       estimated).

Review of the kill event port
-----------------------------

These faults were found by a formal search of ``aw_kill_ctl`` under the top level's input rates. The kill event
port (``kc_evt_valid[0]``, code 0x01) reports one event a cycle. The inputs reported apart from their record slots
(the instrument map result and the staged records of pins 0 and 1) and the reject-rate input each held one waiting
event, and a push while one waited lost an event that no counter saw, although its mass-cancel was sent.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - KE-1
     - Pin 1 names instrument 0x43 and latches it. Its map result reaches the port in the cycle that pin 0's
       channel 0 kill and pin 1's client 2 kill (after a ``PIN1_MAP`` write) are staged, and a second
       ``PIN1_MAP`` write makes pin 1 stage client 3 in the next cycle. The port takes the map result, then
       pin 0, and pin 1's second push meets its waiting event, so one of the two client kills is never logged.
     - high
     - Each input reported apart has a queue of two events, head first, which the pick reads as it read the
       single waiting event before. A push goes to the first free entry, or to the port while the queue is
       empty. No APB write waits longer.
     - ``ctrl_kill_pin_evt_pair`` (the map result swept across the pins' kills by a ``KILL_CMD`` write and a
       risk pipe read, 84 alignments of which 7 meet the case); ``kill_evt_kept`` (bounded, depth 28) and
       ``kill_evt_kept_cover``; assertion ``a_pin_evt_kept`` (no push meets a full queue).
   * - KE-2
     - Two clients pass their ``REJECT_RATE`` in two cycles running (an order and a short frame one cycle
       behind it), and any event above the reject-rate input, here a pin 1 client kill, takes the port in the
       cycle after the first is judged. The second reject-rate event overwrote the first.
     - high
     - The reject-rate input has its own queue of two events, filled from the staged record.
     - ``ctrl_kill_rej_evt_pair`` (pin 1 rising at 12 offsets around the pair, one of which meets the case);
       ``kill_evt_kept`` and ``kill_evt_kept_cover``; assertion ``a_rej_evt_kept``.
   * - KE-3
     - Event log held every event to 4 cycles. A read of every event source found three waits that pass it: a
       reject-rate or all-lines-down kill event behind other kill events on the port (5 and 6 cycles in a
       bench of the unit, 7 and 8 in a bounded search), an instrument rearm whose map update loses its issue
       cycle to an order's map read (5), and an instrument kill or rearm whose map update waits behind others
       (up to 9 measured at the top level, 19 in a bounded search).
     - medium
     - Event log states the waits: one cycle for each kill event reported ahead, and up to 5 cycles for each
       instrument map update queued ahead, at most seven, so at most 40 cycles after an instrument kill's kill
       time and 42 after an instrument rearm's second write. Derived from the RTL, with no proof of the figures
       (README known issues).
     - ``top_kill_inst_stamp_sweep`` and ``top_kill_inst_stamp_load`` (the kill model holds instrument events
       to the bounds); ``kill_evt_lag`` (bounded, depth 30, kill events within 19 cycles and rearm events within
       16) and ``kill_evt_lag_cover``.
