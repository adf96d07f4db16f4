Design review
=============

The plan was worked through concrete cases before any design work: requests
meeting on the same state, full queues, and errors and resets in
mid-operation, with its budgets recomputed. The table keeps every fault that
was shown with a failing case, its severity, the fix now in the architecture
(or the reason there is none), and the test or run that covers it. Rows DR-1
to DR-15 come from the first pass, R2-1 to R2-6 from the second, the R3
rows from a review of the DW-packed receive stream and the pipelined
crossbar, and M-1 from the protocol models.

.. list-table::
   :header-rows: 1
   :widths: 7 33 11 27 22

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - DR-1
     - The ECRC digest took a payload cell, so a TLP with TD set and an even
       number of data credits d took d/2+1 cells. 256 posted 128-byte
       writes, 256 64-byte completions and 64 one-DW NP writes, all with
       ECRC and all within the initial credits, need 2,112 cells of 2,048,
       and the receive stream cannot push back.
     - Data loss
     - The digest is kept in the header entry, whose cell map holds 16
       cells, so a TLP takes at most (d+1)/2 cells.
     - ``top_dr1`` at the top level, and the DR-1 phase of ``ing_unit``
       (every TLP with TD set, every credit spent at once, all data read
       back).
   * - DR-2
     - With several TLPs per beat, the LCRC of the first is known only after
       the next three were checked and passed on. Either every later TLP
       fails as a sequence gap, or the replay delivers them twice or loses
       the first. A bad TLP that returned credits also inflated the
       partner's credits.
     - Data loss, duplication
     - NEXT_RCV_SEQ advances speculatively and is rewound at a bad end.
       Later TLPs already passed on end bad silently. Acks name confirmed
       sequence numbers only. TLPs dropped by the data link layer return no
       credits.
     - ``dll_dr2_w4`` in the data link testbench and ``top_dr2`` at the top
       level: bad LCRC on the first of four TLPs in one beat, every TLP
       delivered once in order, credits back to their initial values.
   * - DR-3
     - A PME_Turn_Off sent through the local port could reach a downstream
       port before a posted write queued earlier on the same path for lack
       of credits.
     - Ordering violation
     - A broadcast is queued as a posted entry on each downstream path,
       the copies sharing one header entry.
     - ``voq_unit`` has the directed case of a broadcast behind a posted
       write held at the head. ``top_pm`` and ``top_min_pm`` hold the
       copy for one port behind writes waiting for its credits.
   * - DR-4
     - In 2x8 mode slot 2 had one 8 KB single-port replay bank, half the
       15.75 KB that an x8 port needs and 61% of its write bandwidth.
     - Requirement missed
     - Slot 2 owns banks 2 and 3 in 2x8 mode, interleaved by segment.
     - 2x8 test at line rate on both x8 ports with Acks delayed to the
       500 ns round trip, checking that replay space never stalls
       transmission. Not written yet. ``dll_random_w4_lanes2`` runs a slot on
       two replay lanes, but not at line rate with delayed Acks.
   * - DR-5
     - Cut-through from an x4 slot held the stack's only crossbar source for
       the whole arrival of a 512-byte TLP, so four x4 slots oversubscribed
       it about three times.
     - Performance
     - A transfer starts only when the rest of the TLP will arrive before
       the crossbar needs it. From x4 that is in effect store-and-forward.
     - 4x4-to-4x4 peer-to-peer throughput run at line rate. Not written yet.
       ``xbar_unit`` checks the start rule for each slot width.
   * - DR-6
     - A port that dropped and came back re-advertised its full credits
       while TLPs it had sent before were still buffered, so its partner
       could overflow the buffer.
     - Data loss
     - InitFC offers the share less the credits still held and returns the
       rest by UpdateFC. The port waits in DL_Init while a remainder is
       below the minimum.
     - The DR-6 phase of ``ing_unit`` checks the credits offered at relink
       with TLPs still buffered. ``top_dr6`` relinks port 1 with its
       writes buffered behind a stalled port 0, then spends every credit
       offered.
   * - DR-7
     - Requests routed to a port in the cycles around DL_Down, or later while
       the host driver still wrote to the removed card, were queued after the
       flush walk, never sent, and then reached the next card inserted.
     - Hang, corruption
     - Routing treats a down, contained or absent port as unsupported, and
       its queues stay in flush mode until it is up again and the route
       pipeline is clear.
     - ``top_surprise_x4``, ``top_surprise_x8_contain`` and
       ``top_min_surprise_x4`` pull a card under host and peer traffic that
       continues to the port: UR for every NP, nothing delivered to the next
       card.
   * - DR-8
     - The local port's single posted queue could hold a
       Set_Slot_Power_Limit for a port that then went down, blocking every
       hot-plug MSI and local completion behind it.
     - Hang
     - The local port's TLPs go through a fourth ``kus_voq`` queued per
       egress port and class and flushed like the others.
     - ``voq_local_unit`` flushes the local instance's queues for a port
       that goes down. ``top_dr8`` flaps port 5 with a Set_Slot_Power_Limit
       queued to it while configuration reads and MSIs go to the host.
   * - DR-9
     - Strict bank rotation put every completion header of a repeating
       four-TLP pattern in bank 0. With those completions stalled, the bank
       guard held back every header credit, so posted writes waited behind
       completions.
     - Ordering violation, hang
     - Header entries are balanced over the banks per class, and the cells
       of each beat form one rotation that starts after the least free bank
       (see R2-6). The header store has 32 spare entries and the payload
       memory 64 spare cells. The argument is in ``doc/ing.rst``.
     - The completions-held phase of ``ing_unit`` over 50 seeds, and the
       proof ``ing_banks`` of ``make formal`` for the cell banks.
   * - DR-10
     - An x16 egress FIFO of two maximum TLPs allowed only a five-cycle
       grant loop for 512-byte TLPs, giving 64% to 85% utilization.
     - Performance
     - The slot 0 FIFO holds one maximum TLP plus the loop, 120 segments.
       At 64 segments the loop from admission to the FIFO read held most of
       the space, and the port idled with its ingress buffers full.
     - ``top_utilization``, a random mix of sizes.
   * - DR-11
     - One routing decision per cycle matches x16 only for TLPs of 105 link
       bytes or more, and 256 header credits over a 500 ns loop allowed only
       512 million TLPs per second. The plan had claimed headroom from 96
       bytes.
     - Performance
     - P and Cpl header credits raised to 320 (header store of 736), and
       the 105-byte limit is stated.
     - Throughput run per TLP size, reported in the README. Not written
       yet.
   * - DR-12
     - Flow control is per ingress port, so traffic held for a retraining
       port fills its sources' buffer share in about 4 us at an even share,
       after which other paths from those sources stall.
     - Requirement at risk
     - No fix within PCIe ordering short of dropping posted writes.
       Containment triggers on presence loss, and the bound is stated.
     - Disturbance test at a stated Recovery time and offered load, with
       the kept share reported against the 90% target. Not written yet.
   * - DR-13
     - Type 1 to Type 0 conversion had no Device Number check, so an
       endpoint that ignores it appeared at devices 1 to 31.
     - Rule violation
     - A Device Number other than 0 is unsupported unless ARI Forwarding is
       enabled.
     - ``top_enum`` probes devices 1 to 31 below a downstream port.
   * - DR-14
     - IDO compared a completion's Requester ID with earlier posted writes,
       so a completion could pass its own completer's DMA writes.
     - Ordering violation, stale data
     - A completion uses its Completer ID in the IDO check.
     - ``top_dr14`` at the top level, and the IDO cases of ``voq_unit``.
   * - DR-15
     - Credits were consumed at the grant, so a source granted by two egress
       stacks accepted one, and the other port lost credits, FIFO space and
       deficit for good.
     - Hang
     - Credits, FIFO space and deficit are consumed at the accept.
     - ``top_dr15`` checks the credit invariant at idle after saturating
       random traffic. The Murphi model of the commit pipeline is in
       ``dv/model/``.
   * - R2-1
     - The receive interface starts every packet in a new segment. A 16-byte
       write with a 3-DW header is 36 link bytes but takes two segments, and
       such writes back to back at 105 bytes per cycle need 5.8 segments per
       cycle against 4. With 320 posted header credits about 200 segments
       pile up in front of an interface that has no ready.
     - Requirement missed, data loss at the PHY
     - The receive stream from the PHY is packed by DW (``doc/ports.rst``,
       Receive stream), and a receive FIFO behind a sequence filter expands
       it into segments. The DLLP intake, the sequence filter and the
       receive FIFO (``kus_dll_rx_dllp``, ``kus_dll_rx_filter``,
       ``kus_dll_rx_fifo``) sit in ``kus_dll_rx`` in front of the segment
       pipeline. The FIFO's RAM is bypassed while it is empty, and the
       unloaded 64-byte read takes 48 cycles, within the limit of 48
       (``top_latency``).
     - ``top_rx_storm_x16``, ``_x8`` and ``_x4`` send 20, 24, 36 and
       52-byte TLPs back to back at line rate from a x16, x8 and x4 slot
       until every advertised header credit is spent, against a stalled
       egress, then drain: nothing lost or duplicated, credits back at their
       initial values, and the FIFO peak printed against the bound.
       ``dll_front_storm_w4``, ``_w2`` and ``_w1`` run the units alone, and
       ``dll_front_storm36_*`` find the FIFO peak within 34 bytes of the
       bound at 704 header credits.
   * - R2-2
     - A TLP that ended bad after its header was routed freed its header
       entry and cells while a queue still linked the entry, so a reused
       entry could be sent in its place.
     - Corruption
     - The ingress buffer reports the bad TLP. The queue unlinks it at once
       (the lists are doubly linked), or aborts its crossbar transfer if one
       is in progress. The entry and cells are freed only by the queue's
       release.
     - Directed test: bad LCRC at the end of a cut-through TLP whose header
       is queued behind a stalled egress, nothing lost or duplicated
       afterwards. ``voq_unit`` has the directed unlink case and
       ``ing_unit`` checks every bad report. ``top_ct_badlcrc_x4`` and
       ``top_ct_badlcrc_x16`` run it at the top level but reach no started
       copy on this tree (README, Known issues).
   * - R2-3
     - After the per-path Requester ID table overflowed, an IDO completion
       could pass a write from its own completer that was not recorded.
     - Ordering violation, stale data
     - A posted entry that cannot be recorded is flagged and counted per
       path. While the count is not zero every ID on the path matches.
     - ``voq_unit`` has the directed case: the table is filled, then an IDO
       completion waits behind an unrecorded write from its completer.
   * - R2-4
     - Reads already in a port's egress FIFO got no UR when the card was
       pulled, so their requesters waited for a completion timeout.
     - Requirement missed
     - At DL_Down the stack drains the port's egress FIFO and passes the
       header of every non-posted request whose transmission has not started
       to the local port, which completes it with UR.
     - Surprise-removal test with reads waiting in the egress FIFO, each
       answered with UR within 4,096 cycles. Not written yet.
   * - R2-5
     - A nullified TLP cut short when its source link dropped ended before
       the length in its framing DW, contradicting the STP token.
     - Protocol violation
     - An aborted frame is filled without gaps up to its declared length,
       and only then ends with the inverted LCRC and the nullify marker.
     - ``xbar_unit`` ends a TLP bad in mid-transfer and checks that the
       nullified copy is filled to its length, and ``dll_nullify_tx_w4``
       checks the inverted LCRC on the link. ``top_ct_drop_x4`` and
       ``top_ct_drop_x16`` drop the source link over every cycle of a write
       at the top level but meet no started copy on this tree (README,
       Known issues).
   * - R2-6
     - A payload bank overflowed while the guard was satisfied. 64 one-cell
       NP writes blocked 32, 16, 16 and 0 cells in the four banks (free
       cells 480, 496, 496, 512). Then 480 two-cell and 160 six-cell posted
       TLPs, each starting in the freest bank with the lowest index on ties,
       put 488 cells into bank 0.
     - Data loss
     - The first bank is chosen from the TLP's length as well, so the cells
       left after whole rounds of four avoid the least free bank, and the
       guard keeps a margin of 8 cells. The architecture carries the
       argument.
     - ``ing_unit`` replays this sequence (and a 4x4 version). A random test
       with adversarial frees is not written yet.
   * - M-1
     - Found by the commit-pipeline model. The posted-count stamp of an NP
       or Cpl entry counts posted writes on its path. When 2^(w-1) posted
       writes pass an NP request that waits for credits, the count wraps,
       and the request waits forever after the posted traffic stops.
     - Hang
     - The model stamps fences instead: the last posted write ahead of an NP
       or Cpl entry is marked for its class, and counts are compared modulo
       2^w with 2^(w-1) above the header entries. ``kus_voq`` has not been
       checked against this case.
     - The stamp-wrap case of ``doc/model.rst``, run by ``make model``, and
       ``top_model_stamp_wrap`` at the top level.
   * - R3-1
     - The FIFO bound counted only TLPs that hold credits, but the FIFO sat
       before the sequence check. Acks dropped for one REPLAY_TIMER period
       make a x16 partner replay about 900 36-byte frames and then spend its
       704 credits, about 18 KB against a bound of 8.3 KB. A Nak loop does
       the same.
     - Data loss
     - A sequence filter in front of the FIFO admits only the TLP with the
       expected sequence number. Duplicates and TLPs after a gap are
       discarded before it, and a bad LCRC behind the FIFO rewinds the
       filter and drops the FIFO tail. Such TLPs get no LCRC check.
       The filter is built as ``kus_dll_rx_filter`` but not yet connected,
       and the FIFO is not built.
     - ``dll_front_replay_w4`` sends 36-byte TLPs back to back with 45%
       duplicates and 15% gaps through the filter alone. At the top level,
       ``top_rx_ack_loss`` loses every Ack for a whole REPLAY_TIMER period
       under a storm of 36-byte writes at x16, so that the partner replays
       its whole buffer and then spends every posted credit against a
       stalled egress, and ``top_rx_nak_loop`` runs a Nak loop under the
       same storm. Both run in the minimum build as well. Nothing is lost or
       duplicated, the credits return at idle and the FIFO peak is printed
       against the bound. No data link unit test loses the Acks for a whole
       REPLAY_TIMER period.
   * - R3-3
     - A nullified TLP X (sequence 100) is followed by Y with the same
       sequence number, as a cut-through partner sends it. A speculative
       NEXT_RCV_SEQ that advanced at X's start takes Y as a duplicate.
     - Data loss or Nak loop
     - A TLP ended with the nullify marker does not advance the filter's
       sequence copy, so Y is accepted. Built in ``kus_dll_rx_filter``, not
       yet connected.
     - ``dll_nullify_rx_w4`` sends a nullified TLP followed at once by the
       same TLP with the same sequence number, on the segment-aligned receive
       stream of today. ``dll_front_nullify_w4``, ``_w2`` and ``_w1`` do the
       same on the DW-packed stream through the filter alone, at every DW
       phase. ``top_rx_null_phase`` (x16 and x4, both builds) starts the
       nullified TLP and the TLP that reuses its number at every pair of DWs
       of the receive beat and requires no Nak and no replay.
   * - R3-4
     - A x16 beat can start seven TLPs (five-DW frames at DW 0, 5, ..., 30),
       not six. Two of every five beats of back-to-back minimum TLPs do.
     - Data loss recovered only by replay
     - The receive stream and ``kus_dll_rx`` take seven TLP starts and
       sixteen DLLP starts per x16 beat. ``kus_dll_rx_filter`` and
       ``kus_dll_rx_dllp`` take them, and are not yet connected.
     - ``dll_front_min_storm_w4``, ``_w2`` and ``_w1`` send five-DW TLPs
       back to back at every DW phase through the filter alone, and
       ``dll_front_dllp_storm_w4`` up to sixteen DLLPs per beat.
       ``top_rx_min_phase`` (x16 and x4, both builds) sends 20-byte reads
       back to back from every start DW of the beat, requires beats with
       seven starts at x16, and no Nak and no replay.
   * - R3-2
     - With pipelined admissions, two 512-byte writes to a port with one
       posted header credit and 32 data credits left both passed the check
       on the registered value and were both accepted. The partner logs
       Receiver Overflow. FIFO space has the same race.
     - Data loss, credit invariant broken
     - Credits and FIFO space are reserved in the one stage that admits a
       TLP (``kus_xbar_sched`` with ``kus_xbar_credit``), against registered
       remainders that already hold the previous cycle's reservation; one
       source admits toward a port in a cycle. A reservation becomes
       consumption when the frame is sent and is released on a skip before
       the first beat, a drop or a retry. ``kus_xbar_credit`` asserts every
       cycle that the credits reserved and consumed stay within the
       advertised ones.
     - ``xbar_unit``: the partner's credits cover exactly one maximum TLP,
       then the FIFO space of port 0 covers exactly one (103 of 120
       segments held), while two 512-byte writes of one queue and one of
       another source compete; exactly one is admitted in each case, the FIFO never
       overfills and the credits at idle equal those delivered. The
       top-level test is ``top_model_r3_2``.
   * - R3-5
     - Two TLPs packed into one beat can need the same payload bank (a 1R1W
       RAM), which costs a beat: back-to-back 128-byte writes give 3.67
       segments per cycle instead of 4.
     - Performance
     - Cell reads run ahead of the packing into a staging buffer of 32
       cells per source (``kus_xbar_stage``), each bank reading its oldest
       pending cell, and a beat is packed from the five staged cells at the
       front.
     - ``xbar_unit`` measures and prints the source throughput of 96
       back-to-back 128-byte writes to the x16 sink with cells in random
       banks: 4.00 segments per cycle (480 segments in 120 cycles), and
       fails under 3.9. ``top_utilization`` gives the figure with the whole
       switch.
   * - R4-1
     - Writes A then B in one queue. A waits for credits as the head, B is
       shown as the next entry. B ends with a bad LCRC before any of it was
       sent, the ingress frees it at once, a cycle later B is admitted from
       the stale next register, read from freed cells, committed and freed a
       second time. A malformed TLP and a source drop do the same.
     - Data corruption, cells freed twice
     - Every removal reaches ``kus_voq`` as a bad report, and only
       ``kus_voq`` frees a header entry. The report is registered, and from
       the next cycle the heads and next entries are hidden. An entry
       admitted before that starts and is marked as an open transfer, which
       is freed once at its end whatever the result. An entry not yet
       admitted is unlinked from its queue.
     - ``voq_unit``: the second entry of a queue reported bad while shown as
       next, in the cycle before its admission, in the cycle of its
       admission, in the cycle of its start and while open; it is freed
       exactly once, started at most once, never from the next register,
       and random bad reports run throughout the random phase.
       ``xbar_unit`` hides a queue for a cycle before it unlinks a bad entry,
       as the queues do, and checks that every start pops the entry shown a
       cycle before; its TLPs that end bad in mid-transfer and in the middle
       of a burst are dropped and never committed.
   * - R4-2
     - A is admitted and B of the same queue a cycle later. The source then
       takes another sink's grant, A is refused and stays at the head, and
       B is accepted first in the next burst, so the write order of the
       path is broken and a later pop removes A.
     - Ordering violation, loss
     - A retry cancels the admission in the crossbar's start register, so
       the queues never open it, and rolls back every open transfer, the
       youngest first, so the queue is shown again from the refused TLP. A
       posted entry counts as sent for later requests and completions of its
       path only from its end in commit or drop.
     - ``voq_unit``: three writes of one queue and a read behind them, two
       writes open and the third in the start register when the oldest ends
       in retry; the writes return in order, the queue is shown from the
       first, the read stays hidden until the writes have ended again.
       ``xbar_unit`` retries a stalled arrival with the TLPs behind it and
       delivers them in order, and ``a_no_start_with_retry`` holds in it.
       ``top_adm_two_sinks`` has two sinks grant one source while one queue
       has consecutive admissions in flight, with per-path order checked by
       the scoreboard. ``xbar_unit`` binds one source in turn to two sinks
       while twelve posted writes of one queue are admitted behind a
       cut-through TLP that stalls, in eight trials, and checks on every
       path that posted writes are delivered in queue order.
   * - R4-3
     - The admission reads a port state registered a cycle earlier than the
       flush walk does. B is admitted and also discarded by the walk, freed
       twice with its credits returned twice, or a read is both sent and
       answered with UR.
     - Data corruption, duplication
     - ``kus_voq`` reads the port state from the one register of ``kus_top``
       that the crossbar reads, and enters flush mode a cycle after it, so
       every start toward the port (admitted before the register showed it
       down) has popped its entry before the walk. Flush mode also waits for
       a cycle without a start toward the port (``i_dest_inflight``), and an
       assertion checks that the flush walk never pops while one is in
       flight.
     - ``voq_unit``: a port with three writes and two reads queued goes
       down 0 to 6 cycles after the first admission; every entry is started
       or flushed, never both, and the port empties. ``xbar_unit`` flushes a
       port during a burst and resets an egress and an ingress stack
       mid-burst with a start in the start register. ``top_adm_down_sweep``
       sweeps a surprise down over a read's way from the host's link to
       port 1's link and checks that every read gets exactly one UR or one
       completion, unless port 1's data link layer had taken it.
   * - R4-4
     - The deficit was charged a cycle after the accept, so admissions in
       flight all saw the old deficit. Three 4-segment admissions and then a
       17-segment TLP took a sink's deficit to -20 segments, and a counter
       sized for one TLP wraps and grants a huge quantum.
     - Starvation
     - The arbiter is charged in the reservation stage, in the cycle of the
       reservation, and only its owner, whose deficit is positive, is
       charged. When that charge ends the turn, the admission of the same
       cycle is held and the port is handed to the next owner at once. The
       segments of a TLP that ends in retry or drop are refunded to its
       ingress port, an owner up to its quantum and any other port up to a
       deficit of zero.
     - ``a_deficit_lower_bound`` of ``kus_xbar_drr`` (deficit above -17
       segments) runs in ``xbar_unit`` and in every top-level row. No test
       measures the share that a refund restores.
   * - R5-1
     - A read admitted toward a port in the cycle before the port state
       register shows it down opens its transfer before the flush. Its frame
       is written to the port's egress FIFO, which drops writes until
       link-up, and the transfer commits. The read never left the switch and
       gets neither a completion nor UR.
     - Rule (completion timeout instead of UR)
     - A TLP toward a port that the port state showed down in the cycle
       before, and whose last beat its source has not packed, ends in retry
       with the younger TLPs of its source cancelled. It comes back into a queue in flush mode,
       which answers a read with UR. A frame packed in full before the
       source saw the port down commits, and the egress buffer must take it.
     - ``xbar_unit``: the egress model drops every frame packed from the
       cycle after the source saw the port down, and a TLP committed without a
       delivered frame fails. A read queued behind four writes has its port
       dropped 0 to 15 cycles after it was queued; at least one read must be
       started and then flushed, and at least one delivered. Without the
       fix ``xbar_unit`` fails (seed 1) with TLPs committed before their
       frames were delivered.
   * - R5-2
     - A source decides a retry while its end queue still holds commits. It
       leaves its hold once its table is empty, admits the head of another
       queue, and that start reaches the queues in the cycle of the retry or
       before it, so the rollback puts back a TLP that the crossbar sends.
     - Duplication
     - A source holds its admissions until its end queue has sent the retry
       and one cycle more, so the queues have hidden their heads for the
       rollback before the next admission.
     - ``a_no_start_with_retry`` in ``kus_xbar`` runs in ``xbar_unit``.
       ``xbar_r5_2`` retries a stalled cut-through TLP behind writes packed
       ahead of it, with a head of another queue of the source, in 48
       trials; 15 of them (seed 1) meet one commit waiting in the end queue,
       none two. The hold released as soon as the source's table is empty
       survives this row, because the burst takes three cycles to bind again,
       so the row does not show the fault.
   * - R5-3
     - TLPs of one slot end bad a few cycles apart (a rewind of the data
       link layer) while the first waits in a next entry. Once the guard
       entries of the slot are all in use, a further bad end pushes out the
       oldest, which can then be admitted before its report reaches the
       queue.
     - Data corruption, entry freed twice
     - Each slot holds two guarded header entries for 31 cycles. A bad end
       that pushes out an entry still held blocks every TLP of the slot for
       31 cycles.
     - ``xbar_unit``: a head waits for credits while two and then three TLPs
       of its queue end bad on its slot about three cycles apart, and their
       unlinks come 18 to 28 cycles after their ends. The head is delivered
       and none of the bad TLPs is admitted. With the slot block removed a
       bad TLP of these cases is admitted and the row fails (seed 1).
