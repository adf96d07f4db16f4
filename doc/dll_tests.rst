Data link layer tests
=====================

The data link layer has its own testbench in ``dv/dll``. It drives one port
slot, that is ``kus_dll_rx``, ``kus_dll_tx`` and ``kus_dlcm`` wired as
``kus_stack`` wires them, with behavioural single-port replay RAM lanes of
``RB_BANK_WORDS`` words of 256 bits and one cycle of read latency. The slot
talks through a PHY channel model to a reference data link layer written in
SystemVerilog classes from the specification (``dv/common/kus_dl_ref_pkg.sv``),
or, in the back-to-back configuration, to a second slot. The expected values
come from that model and from cocotbext-pcie, never from the design.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - Function
   * - ``kus_dl_ref_pkg``
     - LCRC and DLLP CRC-16, TLP and DLLP encoding, the reference data link
       layer ``kus_dl_ref`` and the transmit monitor ``kus_dl_link_mon``. The
       top-level testbench reuses it for its link-partner agents.
   * - ``tb_kus_dll_slot``
     - The slot under test and its replay RAM lanes. It also checks that the
       slot neither sends on the PHY nor takes a TLP while in reset. The
       credit guard input of ``kus_dlcm`` is tied low, because the UpdateFC
       timing checks count from a change of ``i_fc_alloc`` and the FIFO level
       of this tree can wrap under faults (``doc/dll.rst``). The guard is
       tested at the top level only.
   * - ``tb_kus_dll_agent``
     - The transaction side of a slot: a TLP source with random idle beats
       and several frames per beat, gated by ``o_fc_limit`` like the crossbar,
       a sink that checks every frame on ``o_tlp``, and an ingress credit
       model that drives ``i_fc_alloc``, ``i_fc_rcvd`` and ``i_fc_init_ok``
       and releases credits after a random delay.
   * - ``tb_kus_dll``
     - The PHY channel and the tests. The channel paces each direction at
       105 bytes per cycle for x16 (less for narrower links), drops the
       transmit ready at random, delays packets by 8 cycles, corrupts LCRCs,
       loses TLPs, Acks and UpdateFCs, retrains (ready low and receive idle
       with PL_LinkUp held) and takes PL_LinkUp down. ``tb_kus_dll_w2``,
       ``tb_kus_dll_w1`` and ``tb_kus_dll_b2b`` are the same bench at WIDTH 2,
       WIDTH 1 and with two slots back to back.
   * - ``tb_kus_dll_prio``
     - ``kus_dll_tx`` alone with every DLLP request raised at once.
   * - ``tb_kus_dll_rx_purge``
     - ``kus_dll_rx_dllp`` alone, flushed in the purge cycle only, the last
       cycle in which ``kus_dll_rx`` flushes it at DL_Down
       (``tb_kus_dll_rx_purge_w1`` at WIDTH 1).
   * - ``tb_kus_dll_rx_hold``
     - ``kus_dll_rx`` alone, with PL_LinkUp held low while the PHY goes on
       delivering DLLPs and the open flag low until the own InitFC1 set of the
       new link (``tb_kus_dll_rx_hold_w2`` and ``_w1`` at the narrower widths).
   * - ``tb_kus_dll_init``
     - One slot (``tb_kus_dll_slot``) whose partner is the bench itself, which
       places the partner's DLLPs and TLPs in receive beats as each case asks
       (``tb_kus_dll_init_w2`` at WIDTH 2).
   * - ``tb_kus_dl_vectors``
     - The model's CRC and encoding functions against the cocotbext-pcie
       vectors in ``dv/tests/cases/dl_vectors.txt``.

Every run of ``tb_kus_dll`` checks the following, whatever the test:

* Every TLP that enters a data link layer leaves the other side once and in
  order (``tlp_stream``). Only TLPs outstanding at a DL_Down may be lost, and
  none of those may arrive after the link is back.
* Each transmitted TLP frame has the right framing DW, length and LCRC. New
  TLPs take consecutive sequence numbers from 0. A replay starts at the oldest
  frame not purged by an Ack or Nak that reached the sender (64 cycles are
  allowed for the purge), resends every frame up to the newest in order with
  the same bytes, and no new TLP goes out before it ends. A replay that has
  started may go on through frames that an Ack purged since. A nullified frame
  carries the inverted LCRC and the next unused sequence number.
* Every DLLP has a good CRC and a known type, and within a beat the packet
  starts follow the transmit priority order.
* Acks name only received sequence numbers, and the partner never receives
  more than it advertised (receiver overflow, both directions).
* A partner without Scaled FC is never offered more than 127 headers or 2047
  data credits, and scale codes appear only with Scaled FC.
* An UpdateFC follows every release within ``FC_UPDATE_PERIOD`` plus 100
  cycles in the tests without faults.
* After the test the traffic drains, and the credits each side may still use
  equal what the other side offers: the share, capped without Scaled FC and
  rounded down to the scale factor with it.
* A cycle watchdog (400,000 cycles) fails a hung run.

Test plan
---------

The test is chosen with ``+test=NAME``. Rows of ``dv/suites/dll.tsv`` run
each test in Verilator and in the simulator, from a random initial state of
the data link layer modules and the RAM models, on fixed seeds.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Suite row
     - Stimulus and specific checks
     - Covers
   * - ``dll_vectors``
     - 118 DLLPs (Ack, Nak, InitFC1/2, UpdateFC with every scale code,
       Data_Link_Feature, PM, NOP) and 36 TLPs (memory, configuration and
       completions, 0 to 128 DW, with and without ECRC, 6 sequence numbers)
       generated by cocotbext-pcie; encode, decode, CRC-16, TLP bytes, LCRC,
       link frame and nullified LCRC compared.
     - Acceptance: cocotbext-pcie vectors.
   * - ``dll_prio``
     - Three rounds with the PHY held: Nak or Ack, urgent or other UpdateFC,
       a replay, new TLPs and a Data_Link_Feature raised together; the order
       of the starts on the link is checked.
     - Transmit priority (Q&A entries 2022.05.17 and 2022.05.18).
   * - ``dll_random_w4``, ``_w2``, ``_w1``, ``_w4_lanes2``
     - Random TLPs up to 32 DW both ways for 20,000 cycles at each width, and
       at WIDTH 4 running two lanes.
     - Exactly-once delivery, each width, credits at idle.
   * - ``dll_faults_w4``, ``_w2``, ``_w1``
     - 3 % corrupted LCRCs and 2 % lost TLPs each way, 10 % of Acks and
       UpdateFCs lost, for 30,000 cycles; at least one Nak and one replay.
     - Ack/Nak, replay, REPLAY_TIMER, NAK_SCHEDULED.
   * - ``dll_small_faults_w4``, ``_w1``
     - The faults of ``dll_faults_*`` with one-segment TLPs only (one-DW
       reads and writes, five- and six-DW frames) each way; at least one Nak
       and one replay.
     - Replay of frames that start and end in one segment, whose size the
       replay reader takes from the stored framing DW.
   * - ``dll_dr2_w4``
     - 20 rounds of four one-segment TLPs arriving in one beat with a bad LCRC
       on the first; the four-in-a-beat arrival and a Nak are checked.
     - Design review DR-2.
   * - ``dll_wrap_w4``, ``_w1``
     - At least 5,000 one-segment TLPs each way with coalesced Acks; fewer
       Acks than a quarter of the TLPs.
     - Sequence wrap at 4095 (requirement 2).
   * - ``dll_rollover_w4``
     - Every TLP from the slot corrupted; the partner sends two Naks naming
       ACKD_SEQ while each replay is on the link, until REPLAY_NUM has rolled
       over twice, both times during a replay; the PHY keeps its transmit
       ready while the link retrains; then corruption off.
     - REPLAY_NUM rollover mid-replay: retrain requested, no DL_Down, buffer
       kept and replay resumed. No replay starts while the link retrains, and
       exactly four replays start from one rollover to the next, so a Nak
       during a replay counts once. No TLP starts on the link while a retrain
       that the slot requested runs, and the first TLP after it is the oldest
       unacknowledged one.
   * - ``dll_oor_w4``
     - Eight Acks and Naks 1024 to 1031 ahead of the last received sequence
       number, and one Nak behind ACKD_SEQ when idle; each must be reported
       on ``o_ev_oor`` with its sequence and type, and a Nak must not replay.
       Then four out of range back to back, which arrive in one beat: all
       four must be counted on ``o_ev_oor_count`` and the first reported.
       Then bursts of 1 to 16 placed on the wire at once without idle DWs:
       every one must be counted, and the test fails unless a beat carried
       more than eight. Then, under traffic, eight times an Ack followed at once by one naming
       the sequence number before it: each older one must be counted out of
       range, as processing them one by one gives.
     - Out-of-range Ack/Nak ignored and logged (requirement 2).
   * - ``dll_replay_timer_w4``, ``_w1``
     - REPLAY_TIMER set to 1,000 and the partner's DLLPs lost. The PHY's
       transmit ready is high in 100%, 82% and 5% of cycles, and in a fourth
       case it is held low for 2,000 cycles right after the slot takes the
       TLP. Each time-out must come 1,000 to 1,004 cycles after the PHY took
       the end of the oldest unacknowledged TLP, or of its first replayed
       copy, not counting cycles of the retrain hold. The 4 cycles are the
       timer's compare, the event register and the testbench's sampling.
     - REPLAY_TIMER counts core clock cycles from the send, whatever the
       ready pattern.
   * - ``dll_replay_timer_stall_w4``, ``_w1``
     - The partner acknowledges 12 cycles after a TLP arrives and the PHY
       paces at the line rate. For REPLAY_TIMER 150, 200 and 250, one to
       three TLPs are taken, and 0 to 10 cycles later the PHY holds its ready
       low for twice REPLAY_TIMER. No time-out and no replay may follow, and
       at least one stop must find a TLP taken and not yet sent.
     - REPLAY_TIMER starts when a TLP is sent, and an Ack that leaves only
       unsent TLPs stops it.
   * - ``dll_replay_timer_slow_w1``, ``_w4_lanes1``
     - The PHY takes one beat in 80 cycles and REPLAY_TIMER is 255, so a TLP
       spends longer in the transmit pipeline than the limit. Four TLPs sent
       one at a time and acknowledged promptly, and one after a link loss
       that purged a TLP in the pipeline, must not be replayed. Then the
       partner's DLLPs are lost and six time-outs, through a REPLAY_NUM
       rollover and its retrain, are checked as in ``dll_replay_timer_*``.
     - REPLAY_TIMER restarts when a replay's first TLP is sent, after a
       purge and after a rollover.
   * - ``dll_nullify_tx_w4``
     - 10 % of the frames end with ``nullify`` at ``kus_dll_tx`` and are then
       sent again good; the link shows each one nullified.
     - Nullified egress TLP, sequence number reused (requirement 2).
   * - ``dll_nullify_rx_w4``
     - The partner sends 15 % of its TLPs nullified first; the slot must
       send no Nak and count no bad TLP.
     - Nullified TLPs dropped silently.
   * - ``dll_scaled_fc_w4``, ``_w2``
     - One-segment posted writes, credits released after up to 3,000 cycles,
       so more than 127 posted headers are in flight; the slot must offer
       320 (160) headers and use the partner's 320 (160).
     - Scaled FC with header credits above 127 (corner case).
   * - ``dll_no_scaled_fc_w4``
     - Partner without Scaled FC offering 100/20/100 headers.
     - At most 127 headers and 2047 data credits offered.
   * - ``dll_infinite_w4``
     - Partner advertises infinite headers and posted and completion data.
     - Infinite credits.
   * - ``dll_initfc_resend_w4``
     - The partner's DLLPs are lost for four periods, then only its InitFCs;
       the longest gap between the slot's Data_Link_Feature DLLPs and between
       its InitFC1 sets must be at most ``FC_INIT_PERIOD`` plus 16 cycles.
     - InitFC1/InitFC2 resent within 34 us (Q&A entry 2022.05.30).
   * - ``dll_retrain_w4``
     - Six retrainings of 200 cycles with PL_LinkUp held, in mid-packet;
       packets in flight are lost.
     - Retraining mid-packet without DL_Down.
   * - ``dll_linkdown_w4``, ``dll_b2b_linkdown``
     - PL_LinkUp low for 100 cycles three times in mid-traffic.
     - DL_Down purge and relink.
   * - ``dll_pm_linkdown_w4``, ``_w1``
     - Six rounds in which the partner sends PM_Enter_L1 every 16 cycles
       until the first PM_Request_Ack. The slot's PHY never enters L1, so
       the slot goes on acknowledging. PL_LinkUp falls 0 to 40 cycles after
       that Ack, at the first cycle after it in which no packet is entering
       the slot, and rises 50 to 350 cycles later. In every other round the
       PHY takes no transmit beat while PL_LinkUp is low. The partner does
       not ask for L1 on the new link, so the slot must send it no PM DLLP.
     - A PM DLLP request pending at DL_Down is purged.
   * - ``dll_hold_w4``, ``_w1``
     - Three times in mid-traffic the slot's PL_LinkUp is held low for 300
       cycles while the channel and the partner stay up, as with a partner
       that ignores Link Disable, and then the link goes down for 100 cycles
       and returns. At least one of the partner's Acks must reach the slot
       after its purge, and no Ack or Nak may be reported out of range, nor a
       protocol error or a bad DLLP.
     - A slot held down discards what it receives (``doc/stack.rst``).
   * - ``dll_init2_tlp_w4``, ``_w1``
     - The partner's InitFC2 and UpdateFC DLLPs are lost. 50 to 150 cycles
       after the partner reaches DL_Active, with the slot still in FC_INIT2,
       the partner sends one TLP, and the slot must be in DL_Active within
       200 cycles of it. Traffic then runs without losses.
     - A TLP received in FC_INIT2 makes the port DL_Active (the FI2 flag).
   * - ``dll_init_init2_w4``, ``_w2``, ``dll_init_update_w4``
     - After the slot's InitFC1 set the partner sends its InitFC1 set and
       then its InitFC2 set (or an UpdateFC of each class) in the same beat or
       1 to 5 beats later. DL_Active must follow the beat of the InitFC2 or
       UpdateFC within 24 cycles.
     - The DLLP that ends FC_INIT2 is taken in the beat that completes the
       record and in the next.
   * - ``dll_init_tlp_w4``, ``_w2``, ``dll_init_init2_tlp_w4``
     - A posted write with sequence number 0 in the beat of the partner's
       InitFC1 set or 1 to 3 beats later, with no InitFC2; or the InitFC2 set
       0 to 3 beats after the InitFC1 set and the write in its beat or the
       next. The write must reach ``o_tlp``, draw an Ack naming 0 and no Nak,
       and DL_Active must follow within 24 cycles.
     - A TLP behind the InitFC1 that completes the record is accepted.
   * - ``dll_init_early_tlp_w4``
     - InitFC1-P and NP, a write, and InitFC1-Cpl in the same beat or 1 or 2
       beats later, then the InitFC2 set; then the write again. The first
       copy is accepted only in the same beat, and is otherwise discarded
       without an Ack or Nak, and the second copy is accepted or acknowledged
       as a duplicate.
     - A TLP before the record is complete is discarded silently, and both
       copies of NEXT_RCV_SEQ stay in step.
   * - ``dll_init_acknak_w4``
     - An Ack naming 100 (out of range) in the beat of the completing
       InitFC1 or the next, or in a beat before the record is complete.
     - The first must be reported out of range once, the second not at all.
   * - ``dll_init_feature_w4``
     - With Scaled FC on both sides, the partner's Data_Link_Feature and its
       InitFC1 set with scale 4 in one beat while the slot is in DL_Feature,
       or the Data_Link_Feature alone and the set after the slot's. The
       partner's limits must be the scaled values.
     - The InitFC1 that ends DL_Feature is recorded with the Scaled FC of a
       Data_Link_Feature in its beat.
   * - ``dll_rx_purge_w4``, ``_w1``
     - An in-range Ack and an UpdateFC in one beat, the Ack at every DW of
       the beat, and the purge 0 to ``LEVELS`` + 7 cycles after the beat,
       with NEXT_TRANSMIT_SEQ back at 0 after it. No Ack may be out of range,
       nothing from before the purge may leave after it, and with the latest
       purge every Ack and UpdateFC must have been delivered.
     - A DLLP received just before DL_Down is never checked against the
       purged ACKD_SEQ.
   * - ``dll_rx_hold_w4``, ``_w2``, ``_w1``
     - DLLPs of every type back to back from DW 0, 1, 2 or 3 with random idle
       DWs, some with a bad CRC, and Acks and Naks in range of the link before
       the fall. PL_LinkUp falls at cycle 4 × (``LEVELS`` + 5), the purge
       follows a cycle later and NEXT_TRANSMIT_SEQ returns to 0. PL_LinkUp
       rises 1, 2, ``LEVELS`` + 4, ``LEVELS`` + 5, ``LEVELS`` + 6 or
       3 × (``LEVELS`` + 5) + 7 cycles after the fall. The open flag stays
       low for 2 × (``LEVELS`` + 5) cycles after the rise, and the Acks and
       Naks of those beats name frames of the old link or of the upper half of
       the new link's window. With the flag NEXT_TRANSMIT_SEQ becomes 2048
       and the Acks and Naks count up from 0. The results of every beat are
       compared with its DLLPs ``LEVELS`` + 5 cycles later. A beat with a cycle
       of low PL_LinkUp or purge between it and its results, and the Acks and
       Naks of a beat that is not live, must give none. The bench marks a beat
       live by the rule of ``doc/interface.rst`` from the InitFC1 and InitFC2
       it placed since the last flush, and checks the live flag that comes
       with the FC results.
     - Nothing received while the data link layer is held down reaches
       ``kus_dll_tx`` or ``kus_dlcm``, and InitFC and Data_Link_Feature
       DLLPs are taken again from the rise of PL_LinkUp. An Ack or Nak
       received before FC_INIT2 gives no result and no out-of-range report,
       and does not move ACKD_SEQ.
   * - ``dll_reset_w4``, ``_w1``, ``dll_b2b_reset``
     - Reset for 3 to 13 cycles three times in mid-traffic; a DLLP arrives in
       the first cycle after reset with PL_LinkUp high.
     - Reset under traffic and an access in the first cycle after reset.
   * - ``dll_small_reads_w4``
     - One-segment reads both ways with slow credit release.
     - Non-posted header credits, many frames per beat.
   * - ``dll_updatefc_w4``
     - Random traffic; counts UpdateFCs sent before ``FC_UPDATE_PERIOD``
       without urgency and without a sixteenth of the InitFC offer to
       report. The watcher keeps every release with its credit value
       until an UpdateFC on the link carries that value, because the
       transmitter takes an UpdateFC a few cycles before it is on the link
       and a release in between is not in it.
     - UpdateFC timing (interface.rst, Flow control).
   * - ``dll_b2b_random``, ``dll_b2b_faults``
     - Two slots back to back, with and without faults.
     - Both directions through the design.

Receive front end tests
-----------------------

``tb_kus_dll_rx_front`` drives ``kus_dll_rx_dllp`` and ``kus_dll_rx_filter``
with one DW-packed stream, and ``kus_dll_rx_fifo`` with the output of the
filter (``tb_kus_dll_rx_front_w2`` and ``_w1`` at the narrower widths). A
generator packs TLP frames and DLLPs back to back with random idle DWs between
them, starting at a random DW, and records for each DLLP whether its CRC was
corrupted. It holds the link to its line rate, 105.03 bytes per cycle at x16,
by a whole idle beat between packets each time a beat of idle DWs is owed, as
a PHY that fills whole beats does. Two reference models check every beat at
the latency that the specification gives: one takes the DLLPs of the beat one
by one against its own ACKD_SEQ and NEXT_TRANSMIT_SEQ, the other applies the
receive rules to one TLP at a time and gives the DWs that must pass and the
Acks and Naks that must be scheduled. The generator moves NEXT_TRANSMIT_SEQ
forward at random and rewinds the filter only while the link has been idle
for longer than the filter's latency, so a rewind with TLPs inside the filter
is not tested here. The FIFO is emptied with each rewind, as ``kus_dll_rx``
empties it, and the reference drops the admitted DWs that had not left.

The DWs that the receive rules admit must leave the FIFO as segments in the
same order, eight DWs to a segment and a new segment at every TLP start. A
nullified TLP may be missing, because the FIFO takes it back. The partner
model spends a header credit on every TLP with a new sequence number, 176
credits per segment of width (704 at x16), and gets it back once the TLP has
left the FIFO and a random delay of 20 to 200 cycles has passed. A release
waits while the FIFO holds more than one beat, as the credit guard of
``kus_dlcm`` does at the top level. The
storm tests hold every release until the partner has spent all its credits
and the FIFO is empty, as against a stalled egress, and then print the FIFO
peak against the bound of ``doc/dll.rst``. Every test ends with the FIFO empty
and the partner's credits back at their initial value, and fails on a peak
above the bound or an overflow.

Most rows start the units from random values in two states. The paced,
paced_slow and rewind rows run in four states from unknown values, as the cocotb run does.
The two-state runs and Verilator read a negative index, which a size cast of
a signed sum gives, as if it were unsigned, and so hid a fault of the drain
that the four-state runs show.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Suite row
     - Stimulus
     - Covers
   * - ``dll_front_random_w4``, ``_w2``, ``_w1``, ``_w4_lanes2``
     - Mixed TLPs of 20 to 560 bytes and DLLPs of every kind, idle DWs,
       duplicates, gaps, nullified TLPs, bad DLLP CRCs, Acks out of range,
       a rewind every 500 beats.
     - Both units at every width, and slot 0 at x8.
   * - ``dll_front_storm_w4``, ``_w2``, ``_w1``
     - TLPs of 20, 24, 36 and 52 bytes mixed, back to back at line rate,
       spending every header credit against a stalled egress, then draining.
     - Line rate through the filter and the FIFO, FIFO peak against the
       bound.
   * - ``dll_front_storm36_w4``, ``_w2``, ``_w1``
     - 36-byte TLPs only, otherwise as the storm rows.
     - The worst case of the FIFO bound, and the peak of RAM rows.
   * - ``dll_front_min_storm_w4``, ``_w2``, ``_w1``
     - Five-DW TLPs back to back, seven starts in two of every five x16
       beats. The test fails unless an admitted start was seen at every DW
       position of the beat.
     - R3-4 in the filter.
   * - ``dll_front_nullify_w4``, ``_w2``, ``_w1``
     - Back to back, 40% of TLPs nullified and followed at once by a TLP with
       the same sequence number. The test fails unless such a TLP was
       admitted at every DW position of the beat.
     - R3-3 in the filter.
   * - ``dll_front_dllp_storm_w4``, ``_w1``
     - 85% DLLPs back to back among TLPs. The test fails unless one beat
       carried as many DLLPs as a beat can hold, sixteen at x16.
     - The combined DLLP rule at line rate.
   * - ``dll_front_replay_w4``
     - 36-byte TLPs back to back, 45% duplicates and 15% gaps.
     - Duplicates and gaps discarded before the FIFO (R3-1 in the filter).
   * - ``dll_front_nullify_storm_w4``, ``_w1``
     - 36-byte TLPs back to back against a stalled egress, 25% nullified.
       A nullified TLP that ends with more than eight rows ahead of it must
       not leave the FIFO, and the test fails unless such a TLP was seen.
     - FIFO space given back for a nullified TLP (R3-3 in the FIFO).
   * - ``dll_front_overflow_w4``, ``_w1``
     - The storm36 mix with 256 header credits per x4 share, more than the
       registers accept, and the FIFO assertions off. The test fails unless
       rows were lost and ``o_overflow_count`` equals the overflows seen.
     - The overflow count.
   * - ``dll_front_paced_w4``, ``_w2``, ``_w1``, ``_w4_lanes2``
     - Packed as the cocotb link partner packs: a packet starts only while
       line-rate bytes are in hand and runs on without a gap, the next may
       start on the DW after its end, and the beat stays idle from there
       once the bytes are spent. Completions of 532 bytes among small TLPs
       and DLLPs.
     - Segments that start in the second row of the drain window, short
       last segments there, in four states.
   * - ``dll_front_paced_slow_w4``, ``_w2``, ``_w1``, ``_w4_lanes2``
     - The paced packing from a link at a quarter or half of the slot's
       beats, as 8 or 16 GT/s on a 32 GT/s slot: whole beats stay idle
       inside TLPs, and TLPs start at any DW after zero to three idle DWs.
       The test fails unless a TLP that started inside a segment paused for
       an idle beat.
     - Idle beats inside a TLP in the staging rows and the drain, in four
       states.
   * - ``dll_front_rewind_tail_w4``, ``_w1``
     - TLPs of 20 to 36 bytes back to back, and a rewind every 120 beats to
       the last TLP out of the FIFO while it holds a backlog. The test fails
       on any DW of the old tail leaving the FIFO, on a level other than zero
       after the rewind, or unless a rewind found DWs in the FIFO.
     - The drop of the FIFO tail behind a TLP whose LCRC failed.

Results
-------

The results below were measured with ``bash dv/run_tests.sh -j 2 -k '^dll_'
dv/suites/dll.tsv``, the command that ``make test`` runs, limited to the data
link layer rows and run with every seed. Each cell gives the passing runs over
the runs, one per seed. The suite ran 182 runs in 53 minutes on a machine
shared with other runs, most of it spent building the Verilator models. The
known failures are listed in ``dv/known_failures.txt``.

No row is listed as a known failure. ``dll_linkdown_w4`` and
``dll_b2b_linkdown``, whose failures in Verilator were seen in an earlier
run (a frame taken from ``i_tlp`` just before DL_Down going out after the
link returns), passed on every seed in both simulators in the measured run.
Their cause has not been shown to be fixed.

The ``dll_small_faults_*`` rows were added after that run and were run on
their own with ``-k '^dll_small_faults'`` in each simulator. The
``dll_replay_timer_*`` rows, and the checks that ``dll_rollover_w4`` and
``dll_oor_w4`` gained with them, were run on their own with ``-k
'^dll_replay_timer'`` in the event simulator and in Verilator, together with
``dll_rollover_w4``. ``dll_oor_w4`` has not been run in Verilator since.

The ``dll_pm_linkdown_*`` rows were added after that run and are not in the
table. They pass at every seed in both simulators (3 runs in each), and the
whole suite, with them, passes in the simulator (105 runs).

Measured run:

.. list-table::
   :header-rows: 1
   :widths: 34 18 18 30

   * - Suite row
     - Verilator
     - Simulator
     - Status
   * - ``dll_vectors``
     - 1/1
     - 1/1
     - pass
   * - ``dll_prio``
     - 1/1
     - 1/1
     - pass
   * - ``dll_random_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_random_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_random_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_random_w4_lanes2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_faults_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_faults_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_faults_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_small_faults_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_small_faults_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_dr2_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_wrap_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_wrap_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_rollover_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_oor_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_replay_timer_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_replay_timer_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_replay_timer_stall_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_replay_timer_stall_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_replay_timer_slow_w1``
     - 2/2
     - 2/2
     - pass
   * - ``dll_replay_timer_slow_w4_lanes1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_nullify_tx_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_nullify_rx_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_scaled_fc_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_scaled_fc_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_no_scaled_fc_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_infinite_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_initfc_resend_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_retrain_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_linkdown_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_reset_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_reset_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_small_reads_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_updatefc_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_b2b_random``
     - 1/1
     - 1/1
     - pass
   * - ``dll_b2b_faults``
     - 2/2
     - 2/2
     - pass
   * - ``dll_b2b_linkdown``
     - 1/1
     - 1/1
     - pass
   * - ``dll_b2b_reset``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_random_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_random_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_random_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_random_w4_lanes2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_storm_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_storm_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_storm_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_min_storm_w4``
     - 4/4
     - 4/4
     - pass
   * - ``dll_front_min_storm_w2``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_min_storm_w1``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_nullify_w4``
     - 4/4
     - 4/4
     - pass
   * - ``dll_front_nullify_w1``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_dllp_storm_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_dllp_storm_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_replay_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_nullify_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_storm36_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_storm36_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_storm36_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_nullify_storm_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_nullify_storm_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_overflow_w4``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_overflow_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_paced_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_paced_w2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_paced_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_paced_w4_lanes2``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_rewind_tail_w4``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_rewind_tail_w1``
     - 1/1
     - 1/1
     - pass
   * - ``dll_front_paced_slow_w4``
     - 4/4
     - 4/4
     - pass
   * - ``dll_front_paced_slow_w2``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_paced_slow_w1``
     - 2/2
     - 2/2
     - pass
   * - ``dll_front_paced_slow_w4_lanes2``
     - 1/1
     - 1/1
     - pass

Not covered yet
---------------

The L1 handshakes of ``kus_dlcm`` (PM_Active_State_Request_L1,
PM_Request_Ack, PM_Enter_L1, ``o_pl_l1_enter`` and ``o_pl_l1_exit``) are
not driven: ``i_pl_l1`` is held low and no PM DLLP is sent to the slot. The
replay buffer is not filled to its 2048-frame or RAM limit with a smaller
``RB_BANK_WORDS``. DLLPs with a bad CRC are not injected, and the receive
side is not given frames with a wrong length field. A Nak and a
REPLAY_TIMER expiry in the same cycle, and an Ack and a Nak in one beat, are
not forced. The UpdateFC urgency rule is only measured, since the documents
disagree on it.
