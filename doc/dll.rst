Data link layer
===============

Each port slot has one ``kus_dll_rx``, one ``kus_dll_tx`` and one ``kus_dlcm``,
built at the slot's maximum width (``WIDTH`` of 4, 2 or 1 segments). The
receiver checks and forwards what the PHY delivers, the transmitter numbers,
protects, stores and sends frames, and ``kus_dlcm`` runs the Data Link Control
and Management State Machine with flow control and L1 handshakes. The three
modules only meet through the ports listed in ``doc/ports.rst``. The file list
is ``rtl/dll/dll.f``, which needs ``rtl/kus_pkg.sv``, ``kus_fifo`` and
``kus_ram_1r1w`` ahead of it.

.. list-table:: Files
   :header-rows: 1

   * - Module
     - Contents
   * - ``kus_crc_pkg``
     - CRC matrices, DLLP CRC and DLLP field helpers
   * - ``kus_dll_rx_pkg``
     - Selection of DWs by rank and the scan for frame ends, shared by the
       receive filter and FIFO
   * - ``kus_lcrc_pipe``
     - LCRC of several frames per beat, shared by receiver and transmitter
   * - ``kus_dll_rx``, ``kus_dll_rx_seq``
     - Receiver, and its sequence, commit and Ack/Nak logic
   * - ``kus_dll_rx_dllp``, ``kus_dll_rx_filter``, ``kus_dll_rx_fifo``
     - DLLP intake, sequence filter and receive FIFO of the DW-packed receive
       stream, instantiated by ``kus_dll_rx``
   * - ``kus_dll_tx``, ``kus_dll_tx_in``, ``kus_dll_tx_arb``, ``kus_dll_tx_place``, ``kus_dll_tx_number``, ``kus_dll_tx_retry``, ``kus_dll_tx_sent``, ``kus_dll_tx_replay``
     - Transmitter, its input buffer, its beat arbiter with the placement of
       one head and the numbering of the new frames, its Ack, purge and
       replay control with the index table, its count of the frames sent,
       and its replay reader
   * - ``kus_dlcm``, ``kus_dlcm_fc``, ``kus_dlcm_pm``
     - State machine and feature exchange, flow control, L1 handshakes

CRC conventions
---------------

The LCRC is the 32-bit CRC 04C11DB7h, processed least significant bit first
from an all-ones state and inverted at the end, so it equals the IEEE 802.3
frame check sequence. It covers two sequence bytes, first ``{4'b0000,
seq[11:8]}`` and then ``seq[7:0]``, followed by the TLP bytes from DW 1 of the
frame up to the DW before the LCRC DW. The LCRC DW holds the result with its
least significant byte in byte 0. A nullified frame carries the bitwise
inverse.

The DLLP CRC is the 16-bit CRC 100Bh, processed least significant bit first
from FFFFh over DLLP bytes 0 to 3 and inverted. Bytes 4 and 5 of the segment
hold it, low byte first.

Both CRCs are computed from constant matrices that ``kus_crc_pkg`` derives at
elaboration. The LCRC of a segment is split into per-DW shares, which are
summed per frame and combined with the state carried from the previous beat.
A frame's last segment is cleared from its LCRC DW onwards and treated as a
whole segment. The receiver therefore advances the received LCRC over the
cleared DWs before it compares, and the transmitter takes the state back over
them before it writes the LCRC.

Receiver
--------

``kus_dll_rx`` takes every beat of the DW-packed receive stream
(``doc/ports.rst``). DWs at or above ``8 * i_lanes`` are ignored. The beat
goes to two units side by side. ``kus_dll_rx_dllp`` checks and combines the
DLLPs of the beat and hands the result to ``kus_dll_tx`` (Acks and Naks) and
``kus_dlcm`` (flow control, feature and PM DLLPs). ``kus_dll_rx_filter``
admits only the TLP with the expected sequence number, and
``kus_dll_rx_fifo`` expands the admitted TLPs into the segment stream. The
segment pipeline below then checks the LCRC and the sequence number of every
TLP again and commits it. Nothing is taken into the TLP path or the DLLP
intake while ``i_pl_linkup`` is low or ``i_purge`` is asserted. Each such cycle
clears every valid flag of the intake, from the DLLP starts on, so a DLLP
received before DL_Down either leaves the intake by the first cycle with
``i_pl_linkup`` low or is dropped, and none meets the purged ACKD_SEQ. The
DLLPs that the PHY goes on delivering while the stack holds the slot's
PL_LinkUp low (``doc/stack.rst``) reach neither ``kus_dll_tx`` nor
``kus_dlcm``, and neither do those still in the intake when ``i_pl_linkup``
rises again. The intake's copy of ACKD_SEQ is reset by ``i_purge`` only, as the
transmitter's is. A result dropped in the first cycle with ``i_pl_linkup`` low
can move the intake's copy alone, and the purge in the next cycle resets both.
``o_tlp_rcvd`` is high in a cycle whose output beat ends a good TLP.

The filter is flushed and held at sequence 0 while ``i_rx_open`` is low,
as the sequence stage discards every TLP then, so both copies of NEXT_RCV_SEQ
agree when the slot reaches DL_Active. ``kus_dlcm`` raises ``i_rx_open`` once
its first InitFC1 set is sent. From then on the filter takes the TLP starts of
live beats only (``doc/interface.rst``, Flow control): a beat is live when it
arrived with ``i_rx_open`` high and, by its end, a good InitFC1 or InitFC2 of
every class has arrived since the intake was last flushed. The intake finds
the good InitFC1 and InitFC2 of a beat one stage ahead of its classification
(``o_beat_init``), and the receiver registers the live flag of the beat beside
the filter's admission stage, three cycles after the beat. A TLP of an
earlier beat is dropped there without a verdict, so it schedules no Ack or
Nak and leaves NEXT_RCV_SEQ alone, and the partner sends it again after the
Nak that its next TLP draws or when its REPLAY_TIMER expires. The live flag
also gates the Acks and Naks of the beat in the intake, and it travels with
the FC results of the beat to ``kus_dlcm`` (``o_rcvd_fc_live``), which enters
FC_INIT2 on the first live beat, so the TLP path, the Ack path and the
DLCMSM judge each beat alike. No TLP takes longer to arrive. The sequence
stage takes ``i_rx_open`` from a register, a cycle late, which no TLP can
meet because the filter and the FIFO take longer. The Ack or Nak that the filter schedules for a
TLP it discarded joins the scheduling of the commit stage. A rewind of the
commit stage after a bad LCRC is passed to the filter one cycle later with the
sequence number of the failed TLP, and the receive FIFO is emptied in the same
cycle. Every DW it holds then was admitted behind the failed TLP, and the
replay sends those TLPs again. The segments already past the FIFO reach the
sequence stage as a gap and are discarded, and NAK_SCHEDULED is already set,
so they schedule nothing.

.. list-table:: Segment pipeline behind the FIFO
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Register the segments of the FIFO, prepare each for the LCRC, extract
       the LCRC DW.
   * - 2
     - Per-DW LCRC shares.
   * - 3
     - Sum of the shares per frame end and for the frame left open.
   * - 4
     - Combine with the carried state. Find, for every segment, whether the
       first frame end at or after it in the beat is nullified, and whether a
       frame carried from the last beat ends nullified before the first start.
   * - 5
     - Sequence stage: classify every frame start and move the speculative
       NEXT_RCV_SEQ. Compare each end's LCRC.
   * - 6
     - Commit stage: confirm or reject each end, rewind, pack the kept
       segments to a prefix, register ``o_tlp``.

A TLP frame takes 6 cycles from the FIFO output to ``o_tlp``. The filter
takes 4 cycles and the empty FIFO 4, so an unloaded TLP leaves on ``o_tlp``
14 cycles after its first DW is on ``i_phy_rx``. The combined DLLP
result of a beat appears ``LEVELS + 5`` cycles after the beat.

The sequence stage holds the speculative NEXT_RCV_SEQ. A start whose sequence
number equals it is accepted and passed on from its first segment, and the
value advances. A start whose number lies in the 2048 numbers before it is a
duplicate, and any other number is a gap. A frame that ends nullified rewinds
the speculative value at once, so the sender's next frame, which reuses the
number, is accepted in the same beat. The nullified ends of a beat are found a
stage earlier, so that only the sequence compares and the count of accepted
starts lie on the path into the speculative value.

The speculative value is held as the value before the last beat, in copies at
the offsets the next beat can reach, and the step of the last beat as a one-hot
index. Each start is compared with every copy, and the step picks the compares
that apply. The offset of each start is then tracked one-hot from start to
start, and the offset after the last start is registered as the new step, so
no adder or wide select lies on the loop. After a rewind or ``i_purge`` the
value is the committed NEXT_RCV_SEQ, which the commit stage holds by then, and
the copies are reloaded from it in that cycle.

The commit stage holds the committed NEXT_RCV_SEQ, which only good frames
advance. An accepted frame whose LCRC fails ends with ``nullify`` set on
``o_tlp``. The speculative value is rewound to its sequence number, every later
frame of the beat that was accepted ends with ``nullify`` set, and the frames of
the next beat, which were classified against the old value, are dropped. The
replay then delivers each frame once and in order.

.. list-table:: Outcome of a received frame
   :header-rows: 1

   * - Frame
     - LCRC
     - On ``o_tlp``
     - Ack/Nak
     - ``o_ev_bad_tlp``
   * - expected sequence
     - good
     - passed, good end
     - Ack when the AckNak timer expires
     - no
   * - expected sequence
     - bad
     - passed, ends nullified
     - Nak unless NAK_SCHEDULED
     - yes
   * - expected sequence, nullify at the end
     - inverted
     - passed, ends nullified
     - none
     - no
   * - duplicate
     - good
     - discarded
     - Ack at once
     - no
   * - gap
     - any
     - discarded
     - Nak unless NAK_SCHEDULED
     - yes
   * - duplicate or gap, nullify at the end
     - inverted
     - discarded
     - none
     - no
   * - any, while ``i_rx_open`` is low or of a beat that is not live
     - any
     - discarded
     - none
     - no

A nullified frame whose LCRC is not the inverse of the correct one counts as a
bad LCRC. NAK_SCHEDULED is set when a Nak is scheduled and cleared when a good
frame with the expected sequence number ends.

``o_acknak_seq`` is always the committed NEXT_RCV_SEQ less one, so an Ack or
Nak names only frames whose LCRC has been checked. ``o_acknak_req`` is held
until ``i_acknak_sent``, or until ``i_purge``, in whose cycle it falls, and the
sequence number may advance while it is held.
A Nak takes precedence over an Ack. A Nak that has not been sent when the
expected frame arrives good turns into an Ack.

The AckNak latency timer counts cycles while good frames are unacknowledged
and no Ack is requested. The Ack is requested in the cycle in which the count
reaches ``i_acknak_limit``, and sending an Ack or Nak restarts the count.

When ``i_pl_linkup`` falls or ``i_purge`` is asserted while a frame is open on
``o_tlp``, the receiver fills it with ``i_lanes`` segments per beat up to the
length in its framing DW and ends it with ``nullify`` set. Beats from the PHY
are ignored until the fill is done. ``i_purge`` also resets both NEXT_RCV_SEQ
values to 0 and clears NAK_SCHEDULED and the Ack state.

On ``o_tlp`` the framing DW keeps its length field with bits 15:0 cleared, and
the LCRC DW reads zero.

Receive front end
-----------------

The receive stream is packed by DW, as the PHY finds the packets on the link.
Three units take it inside ``kus_dll_rx``: ``kus_dll_rx_dllp`` takes the
DLLPs at line rate, ``kus_dll_rx_filter`` passes on only the TLP that carries
the expected sequence number, and ``kus_dll_rx_fifo`` expands the admitted
TLPs into the segment stream. Each also runs in its own testbench
(``dll_front_*``).

The units take ``8 * WIDTH`` DWs per cycle, of which the first ``8 *
i_lanes`` are used. A packet starts on any DW, right after the previous one or
after idle DWs. A TLP can pause for whole idle beats, as a PHY hands over a
link slower than its slot, and continues at DW 0 of its next beat. Otherwise
its DWs are never interrupted by an idle DW, and a DLLP never pauses. The
filter asserts these rules on its input.

.. list-table:: Fields of a receive DW (``rx_dw_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - The DW holds packet data. Idle DWs between packets have it low.
   * - ``tlp``
     - First DW of a TLP frame, the framing DW. Bits 11:0 hold the sequence
       number and bits 26:16 the frame length in DW.
   * - ``dllp``
     - First DW of a DLLP, holding DLLP bytes 0 to 3. Bits 15:0 of the next
       DW hold the DLLP CRC, low byte first, and that DW has ``eop`` set.
   * - ``eop``
     - Last DW of a frame. For a TLP it is the LCRC DW.
   * - ``nullify``
     - Valid with ``eop`` of a TLP. The frame ends with the EDB token.

A x16 beat can therefore carry seven TLP starts (five-DW frames at DW 0, 5,
..., 30) or sixteen DLLPs. A DLLP that starts in the last DW of a beat takes its
CRC from DW 0 of the next beat and counts as a DLLP of the beat it started in.

DLLP intake
~~~~~~~~~~~

``kus_dll_rx_dllp`` checks the CRC of every DLLP start and combines the good
DLLPs of one beat so that the result equals taking them one by one in order.
The result of a beat appears ``LEVELS + 5`` cycles after the beat is presented
on ``i_rx`` (10 at x16, 9 at x8, 8 at x4), where ``LEVELS`` is the base-2
logarithm of the DWs per beat.

.. list-table:: Combined result of a beat
   :header-rows: 1

   * - DLLPs
     - Result
   * - Ack and Nak
     - Each is taken if its sequence number lies from ACKD_SEQ, as the Acks
       and Naks before it have moved it, to NEXT_TRANSMIT_SEQ-1. The last one
       taken gives ``o_acknak_seq``, and ``o_acknak_nak`` is set if any Nak was
       taken.
   * - Ack and Nak of a beat with ``i_beat_live`` low
     - None. They are neither taken nor counted, and ACKD_SEQ does not move.
   * - Ack and Nak out of range
     - Every one is counted on ``o_oor_count``, and the first is reported on
       ``o_oor_seq`` and ``o_oor_nak``.
   * - InitFC1, InitFC2, UpdateFC
     - The newest of each kind and class, VC0 only, on ``o_fc_valid`` and
       ``o_fc``.
   * - Data_Link_Feature
     - The newest, on ``o_feature``.
   * - PM_Enter_L1, PM_Enter_L23, PM_Active_State_Request_L1, PM_Request_Ack
     - One flag per type on ``o_pm_valid``.
   * - Bad CRC
     - Counted on ``o_bad_count``, and otherwise ignored.

``kus_dll_rx`` drives ``i_acknak_enable`` from ``i_rx_open``, and
``i_beat_live`` with the live flag of the beat that is in the classification
stage, three cycles after the beat. Before FC_INIT2 the transmitter has sent
no TLP of the new link, so an Ack or Nak received then is left over from the
old link, and checked against the purged sequence numbers it would be reported
out of range. ``i_acknak_enable`` is sampled with the beat on ``i_rx`` and
carried beside it, and ``o_beat_open`` gives it back with ``o_beat_init``, the
classes of the good InitFC1 and InitFC2 of the beat, two cycles after the beat.
``o_fc_live`` carries ``i_beat_live`` beside the FC results. FC,
Data_Link_Feature and PM DLLPs do not depend on the gate.

The unit keeps its own copy of ACKD_SEQ, reset to 4095 by ``i_purge`` and
moved by its own results, so the transmitter's copy must be moved by exactly
the same results. ``i_nts`` is NEXT_TRANSMIT_SEQ and is sampled 3 cycles after
the beat. The range check of a beat is measured from a reference value of
ACKD_SEQ taken at that point. Each Ack or Nak is reduced to its distance from
the reference, and a prefix maximum of the distances, one level per stage,
gives the highest taken so far at every DW. In the last stage each distance is
compared with that maximum and with the distance of the current ACKD_SEQ, which
the beats in between may have moved. The only loop is the last stage, one
12-bit subtraction, compare and multiplexer.

Sequence filter
~~~~~~~~~~~~~~~

``kus_dll_rx_filter`` keeps a speculative copy of NEXT_RCV_SEQ
(``o_next_rcv_seq``) and passes on the DWs of the TLP that carries it. Every
other DW is cleared: idle DWs, DLLPs, duplicates, TLPs after a gap and the rest
of a frame that was not admitted. The DWs keep their positions in the beat, and
the output follows the input by 4 cycles. The Ack or Nak that a beat
schedules follows it by 5 cycles.

.. list-table:: Outcome in the filter
   :header-rows: 1

   * - TLP
     - Passed on
     - Sequence copy
     - Scheduled
   * - expected sequence
     - yes
     - advances
     - none
   * - expected sequence, nullified
     - yes, with ``nullify``
     - unchanged
     - none
   * - duplicate (one of the 2048 numbers before the copy)
     - no
     - unchanged
     - Ack (``o_sched_ack``)
   * - any other number (gap)
     - no
     - unchanged
     - Nak (``o_sched_nak``)
   * - duplicate or gap, nullified
     - no
     - unchanged
     - none

Because a nullified TLP does not advance the copy, the next TLP with the same
sequence number, as a cut-through partner sends it, is admitted. A rejected TLP
schedules its Ack or Nak in the cycle its last DW is seen, and a nullified end
cancels it. The scheduled Nak still goes through the NAK_SCHEDULED rule of the
receiver.

The starts of a beat are gathered into ``(8 * WIDTH + 4) / 5`` lanes. The
sequence stage compares each lane with the copy plus a step count and holds
the copy as a row of consecutive values (``expect_r``), so its loop is a chain
of equality compares over the lanes followed by a constant add.

``i_rewind`` with ``i_rewind_seq`` sets the copy back to the sequence number of
a TLP whose LCRC failed behind the filter. TLPs already past the sequence stage
in that cycle are dropped. They carry later sequence numbers, so the replay
that the Nak causes sends them again.

A TLP that the filter discards gets no LCRC check. A TLP whose sequence number
was corrupted on the link is then rejected as a duplicate or a gap instead of
as a bad TLP: a gap schedules a Nak at once, a false duplicate schedules an Ack
that names only confirmed TLPs, and in both cases the TLP is recovered by the
partner's replay, at the latest when its REPLAY_TIMER expires. Such a TLP is
not logged as a Bad TLP.

.. list-table:: Receive rules asserted by the filter on ``i_rx``
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_rx_no_gap_in_frame``
     - Inside a frame every DW of the slot's range is valid, except in a beat
       that is idle as a whole inside a TLP.
   * - ``a_rx_no_start_in_frame``
     - No frame starts before the open one has ended.
   * - ``a_rx_one_start_kind``
     - No DW starts both a TLP and a DLLP.
   * - ``a_rx_nullify_at_end``
     - ``nullify`` is only set with ``eop``.

Receive FIFO
~~~~~~~~~~~~

``kus_dll_rx_fifo`` takes the output of the filter and sends each admitted TLP
on as segments, one TLP start per segment and up to ``i_lanes`` segments per
cycle, with ``sop``, ``eop``, ``last_dw`` and ``nullify`` as on the segment
stream. A short TLP still takes a whole segment, so short TLPs at line rate
arrive faster than the FIFO drains.

The FIFO keeps the DWs packed, and a TLP moves through four stages when the
RAM is empty.

.. list-table:: Receive FIFO stages
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - 1
     - ``kus_dll_rx_fifo_gather``
     - Find for every DW the last frame start at or below it and the first
       frame end at or above it, each by a scan that doubles its span per
       level. Mark the first and the last DW of every segment: a segment
       starts at a frame start and at every eighth DW after it, and ends at
       the frame end or at its eighth DW. Drop a frame that starts and ends
       nullified in the beat.
   * - 2
     - ``kus_dll_rx_fifo_gather``
     - Rank every valid DW by a prefix count, gather the valid DWs to the
       front, and take the ranks of the first and the last frame start.
   * - 3
     - ``kus_dll_rx_fifo``
     - Append the DWs to the two staging rows, take back a nullified frame,
       write a full row to the RAM or pass it to the held rows. The segment
       starts of the row passed on are ranked for both outcomes of the
       take-back, and the decision selects one set of ranks.
   * - 4
     - ``kus_dll_rx_fifo_drain``
     - Rank the segment starts of a row read from the RAM, count the whole
       segments from the drain pointer, select the segment of every lane,
       move the pointer and load the held rows with their ranks. Register
       the segments on ``o_seg``.

The two staging rows form a ring of ``16 * WIDTH`` DWs, and the fill alone
tells which of its DWs are valid. Each full row of ``8 * WIDTH`` DWs goes to
the RAM, one ``kus_ram_1r1w`` bank of 64 words of 8 DWs per segment of the
slot, and the head of the ring moves to the other row. The RAM is written a
cycle after the decision from registers that drive nothing else, because the
write enable and the data load every macro of the banks. A beat that brings
no DW and leaves no frame open writes the partial row with its unused DWs
marked invalid, so the end of a frame never waits for the next frame. While a
frame is open, a partial row is never written, because the drain cannot rejoin
a segment split by the padding. An idle beat inside a TLP therefore leaves the
staging rows as they are, and the TLP continues in the same row, wherever in
its segment the pause fell. The complete segments of that row wait for the row
to fill, which costs latency only on a link slower than its slot.

On the way out, up to five rows are held in a ring of registers, and the two
rows from the head of the ring form the drain window. Starts and ends
alternate from the drain pointer, so every start but the last in the window
has its end in the window, and the drain needs no look-up of a segment's end.
A segment also ends before a frame start or an unused DW, because a rewind
of the filter can cut a frame short. Each cycle the drain takes up to
``i_lanes`` whole segments and sends each as the segment that was
precomputed for its start DW. A cut frame leaves without ``eop``, and the
sequence stage discards it. The pointer is kept as the count of starts
already taken from the first row, and the head moves past the first row once
no start is left in it. A new row goes to the slot after the held rows, which
the drain does not change, and the window ignores the slots past the held
rows.

Each held row carries the rank of every segment start within the row and the
row's count of starts, computed as the row is loaded, so the drain loop holds
only narrow adds and compares. The starts left in the window are the two
rows' counts less the pointer, and the whole segments are the starts left,
less one when no end follows the last start. A lane takes the start whose
rank in the first row equals the pointer plus the lane, or whose rank in the
second row equals the lane less the starts left in the first row.

A RAM read is started a cycle after the decision, again from registers, so a
row reaches the held rows three cycles after its read is decided, and up to
three reads are in flight. In the storm tests the drain moved 4.00 segments
per cycle at x16 (``make test``, ``dll_front_storm_w4``) while the FIFO held
more than two beats.

The RAM is bypassed while it is empty. A row leaves the staging rows straight
into the held rows when the RAM holds no row, no read is in flight and fewer
than four rows are held. Every older row is then already held, so the row
joins the window behind them. Otherwise the row is written to the RAM, and the
later rows follow it there until the RAM has drained, so a TLP never overtakes
one still in the RAM. While the bypass is open, a beat that leaves no frame
open writes its partial row at once, and the end of an unloaded TLP does not
wait for the next beat. Padded rows of this kind only reach the held rows,
never the RAM. The first segment of an unloaded TLP leaves the FIFO 9 cycles
after its first DW entered the filter (``dll_front_random_w4``), 5 in the
filter and 4 in the FIFO.

A TLP that starts and ends nullified in one beat is dropped on the way in. A
TLP that ends nullified in a later beat gives its FIFO space back while its
first row is still in the staging rows or unread in the RAM: the head row of
the ring returns to the copy taken at the frame's start, the rows written
since are dropped from the RAM and the level, and the frame's DWs at the front
of the ending beat are skipped. The decision starts from registers, because
the count of RAM rows ahead of the frame's rows is kept beside the row count.
Once the drain has read its first row, or the row has taken the bypass, the
TLP leaves with ``nullify`` set and the sequence stage discards it.

A rewind after a bad LCRC empties the FIFO through ``i_flush`` in the cycle
that the filter rewinds, so the replayed TLPs do not queue behind TLPs that
the sequence stage would discard, and their credits never stand for two
copies in the FIFO. A frame cut by the drop leaves without ``eop``, as after a
rewind of the filter.

``o_level`` gives the DWs held, from the gather stage to the drain. A row that
finds the RAM full is lost: ``o_overflow`` is asserted for a cycle and
``o_overflow_count`` counts the lost rows, saturating at 65,535 and cleared
only by reset. The size bound below says that this cannot happen, so
``a_no_overflow`` fails on it in every test but ``dll_front_overflow_*``.
After a lost row the level can miss DWs that no segment takes, so it restarts
from zero whenever the FIFO is empty, and the drain can hold a segment whose
end was lost until more DWs arrive. The segments around a lost row fail the
LCRC check and are replayed. ``o_overflow`` leaves ``kus_dll_rx`` as
``o_ev_fifo_overflow``, and the register block counts each lost row in
``PORTp_RX_FIFO_LOST`` (``doc/registers.rst``).

.. list-table:: Receive FIFO assertions
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_no_overflow``
     - No row finds the RAM full.
   * - ``a_level_empty``
     - Until a row is lost, the level is zero whenever the FIFO is empty.
   * - ``a_rows_ahead``
     - While a frame is open, the rows ahead of it equal the RAM rows less
       the rows written since its start.
   * - ``a_readable``
     - The readable rows are the RAM rows less the row in the write
       registers.
   * - ``a_bypass_empty``
     - A bypassed row finds no row in the RAM and no read in flight or
       starting.
   * - ``a_bypass_single``
     - A bypassed row is not written to the RAM, does not arrive beside a row
       read from the RAM, and finds a free held row.
   * - ``a_bypass_taken``
     - A bypassed row is held in the next cycle, unless a flush falls in its
       cycle.
   * - ``a_partial_closed``
     - A partial row is written only with no frame left open.
   * - ``a_partial_with_data_bypassed``
     - A partial row is written in a beat with new DWs only through the
       bypass.
   * - ``a_load_room``
     - A loaded row finds a free slot.
   * - ``a_head_onehot``
     - The head of the ring of held rows is one-hot.
   * - ``a_lane_start``
     - Every lane that sends a segment has its start DW in the window.
   * - ``a_output_prefix``
     - The valid segments on ``o_seg`` form a prefix of the lanes.
   * - ``a_lane_known``
     - A valid segment on ``o_seg`` has no unknown bit.
   * - ``a_fifo_dropped`` (``kus_dll_rx``)
     - The FIFO level is zero in the cycle after a rewind.


Timing of the front end
~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` synthesizes each unit alone at the ASAP7 slow corner.

.. list-table:: Worst setup slack at 600 MHz (``make synth``)
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Limit
   * - ``kus_dll_rx_dllp``
     - +85.8
     - The ACKD_SEQ loop of the last stage.
   * - ``kus_dll_rx_filter``
     - +9.9 (+8.0 by the layout estimate)
     - The rank of the TLP starts in the first stage. The sequence loop
       compares every lane with every expected value, runs the lower half of
       the lanes and picks one of the precomputed runs of the upper half.
   * - ``kus_dll_rx_fifo``
     - -91.7 (+9.0 by the layout estimate, 124 failing endpoints)
     - The segment of each lane, from the head of the held rows through the
       window and the lane select into ``seg_r``, 29 logic levels. The ranks
       of a row taken by the bypass after a take-back, from ``snap_fill_r``
       through the placement of the beat and the rank tree, are at -88.6, and
       the drain loop (held count, head and pointer) at -14.3. The gather
       stage meets the clock (+57.3). With the rank tree behind the take-back
       decision the unit was at -311.4, and before the ranks were taken per
       row the drain loop was the worst path at -203.9.
   * - ``kus_dll_rx``
     - -40.9 (+2.0 by the layout estimate, 32 failing endpoints)
     - From the commit stage's segments through the packing of the kept
       segments to the fill count, 31 logic levels. The filter's
       expected-sequence loop is at -37.0 and the speculative NEXT_RCV_SEQ
       loop at -29.7. Before the nullified ends were found a stage ahead,
       the unit was at -98.1 on the path into NEXT_RCV_SEQ.

Receive FIFO size
~~~~~~~~~~~~~~~~~

Only admitted TLPs enter the FIFO, and each holds the partner's credits until
the ingress buffer releases it.

A Gen5 link moves 32 GT/s per lane with 128b/130b encoding, that is 105.03
bytes per cycle at x16. A slot of ``W`` segments drains ``W`` segments per
cycle and its link delivers ``W * 26.26`` bytes per cycle, so the ratio is the
same at every width. A TLP frame of ``B`` link bytes takes ``S = ceil(B / 32)``
segments. While TLPs of that size arrive back to back, each adds
``B * (1 - 4 * B / (105.03 * S))`` bytes to the backlog. The largest value of
that expression is 11.32 bytes, at 36 bytes (a 3-DW header with 16 bytes of
payload, or a 4-DW header with 12 bytes). Shorter TLPs
of one segment leave at most 4.77 bytes (20 bytes), and TLPs of 105 bytes and
more drain faster than they arrive.

A partner holds at most the advertised header credits ``H`` of the slot at the
start of a busy period of the FIFO. If no credit is returned during the busy
period, at most ``H`` TLPs arrive in it, and the backlog stays below ``H *
11.32`` bytes. Credits returned during the busy period can be spent in it, and
the backlog can then grow towards ``H`` whole TLPs. ``kus_dlcm`` therefore
holds the header credits that it advertises while the FIFO backlog of the slot
exceeds one beat (``8 * W`` DW, with ``W`` the active segments). Released
credits accumulate in ``i_fc_alloc`` and are advertised once the backlog has
fallen to one beat or less. The backlog then stays below one beat plus ``H *
11.32`` bytes after the last release.

Only the header credits of the three types are held. Every TLP takes one header
credit whatever its size, so the header credits alone limit the number of TLPs
that can still arrive, and that number is what the derivation counts. Data
credits go on being advertised as they are released. The hold applies in
FC_INIT2 and DL_Active, where TLPs are accepted. It is not applied in FC_INIT1,
because the InitFC offer is taken from ``i_fc_alloc`` directly and a held value
must never fall behind it.

``kus_stack_slot`` registers the compare of ``o_fifo_level`` with one beat
(``rx_backlog_r``), so a release can rest on a level two cycles old. The TLPs
that this lag lets in are no more than those that left the FIFO in the same
two cycles, and each TLP that left took more from the backlog than a 36-byte
TLP adds, so the bound is unchanged. The assertion ``a_hdr_held_on_backlog``
checks that no header count advances while the hold is on.

The top-level tests ``top_rx_release_guard_x16``, ``_x8`` and ``_x4`` show the
case that the guard covers. A storm of 36-byte writes first runs against a
stalled egress, which is then released in steps while the partner keeps its
queue full and spends every credit as soon as an UpdateFC returns it. A last
phase of 2,000 cycles sends writes of 21 DW (104-byte frames, four segments)
to the running egress. They arrive just faster than the FIFO drains them and
no faster than routing takes them, so the FIFO stays busy for tens of cycles
while UpdateFCs return credits. At x16 the 36-byte storm alone seldom reaches
that case: in ``top_rx_release_guard_x16`` (seed 1) it returned no posted
credit while the FIFO held data in the simulator and 24 in Verilator, and the
104-byte phase 1,368 and 1,968. The tests fail when the FIFO peak exceeds the bound of the table below, or one
beat plus ``H * 11.32`` bytes plus the 256 bytes of line budget that the PHY
model can bank while the link is quiet. They also fail when no credit came
back while the FIFO held data. The same tests were run once on a copy of the
design with the guard input tied low, which gave the first column.

.. list-table:: Receive FIFO peak under the release guard test (bytes)
   :header-rows: 1

   * - Slot
     - Without the guard
     - With the guard
     - One beat plus ``H * 11.32``
     - Bound
   * - x16 (port 1, ``H`` = 320)
     - 4,320
     - 3,816
     - 3,750
     - 8,098
   * - x8 (port 1, ``H`` = 160)
     - 3,276
     - 2,016
     - 1,875
     - 4,049
   * - x4 (port 1, ``H`` = 80)
     - 1,692
     - 1,144
     - 938
     - 2,025

The table gives the 36-byte storm. With the 104-byte phase after it the x4
peak rises to 1,240 bytes, above one beat plus ``H * 11.32`` and the 256
banked bytes, in the burst where 104-byte frames follow 36-byte ones still in
the FIFO (``top_rx_release_guard_x4`` fails, README, Known issues), while
x16 and x8 keep 3,816 and 2,016 bytes.

With the guard the peaks equal those of the storms without returned credits
(table below), and at most 289, 144 and 72 writes arrived in one busy period
of the FIFO at x16, x8 and x4, fewer than ``H``. Without it 349, 1,300 and
1,197 did. The guard costs rate where 36-byte writes arrive faster than the
FIFO drains them. In the last 600 cycles of those tests (egress always ready)
port 1 took 481 writes at x8 and 237 at x4 with the guard, against 600 and
299 without it. The FIFO runs empty while the partner waits for the UpdateFC
that follows a release. At x16 the rate is 600 in both cases, because the
switch routes one TLP per cycle, which is below the drain rate of 36-byte
writes at x16.

The guard relies on ``o_fifo_level`` being exact. In ``dll_faults_w4`` (seed 1)
the level of the FIFO in this tree falls below zero: the drain reports 32 DWs
leaving while 28 are held, and the counter wraps to 4,092. With the guard
connected in that testbench, the header credits were held for as long as the
wrapped level read above one beat, and the test ended with 12 posted, 4
non-posted and 4 completion header credits never advertised. The data link testbench therefore ties ``i_rx_backlog`` low
(see ``doc/dll_tests.rst``), and the fault of the level is a known issue of
the FIFO.

The header credits that a slot advertises are its shares of the posted,
non-posted and completion headers. The apply check of ``kus_csr`` refuses a
split whose P_HDR and CPL_HDR add up to more than 640 in x16 terms
(``doc/registers.rst``), and the non-posted headers are fixed at 64, so a slot
holds at most 704 header credits at x16, 352 in 2x8 and 176 in 4x4. Stack 0
always runs at x16 with the reset split, which is 704 credits. Scaled Flow
Control only rounds a share down, and without it each type is offered at most
127 headers. The default and the minimum build have the same registers and
the same split, so the bound below holds for both.

.. list-table:: Receive FIFO bound
   :header-rows: 1

   * - Slot width
     - Banks
     - Header credits at most
     - Bound (bytes)
     - RAM (bytes)
   * - x16
     - 4
     - 704
     - 8,098
     - 8,192
   * - x8
     - 2
     - 352
     - 4,049
     - 4,096
   * - x4
     - 1
     - 176
     - 2,025
     - 2,048

The bound is one beat (``32 * W`` bytes) plus 11.3212 bytes for each header
credit, rounded up. A smaller split gives a smaller bound, so every setting
that the registers accept fits in the RAM of its slot, with at least 23 bytes
to spare per bank. The rows held for the drain, the staging rows and the write
registers hold up to seven more rows and are not counted. A padded row holds
fewer DWs than its size, and the bound above does not cover a backlog built of
padded rows. That case needs a beat without TLP DWs between every few TLPs
while the FIFO holds a backlog, and it has not been analysed.

The bound treats the link and the drain as smooth flows, while the PHY fills
whole beats and the drain moves whole segments. A storm of 36-byte TLPs at
line rate against a stalled egress (``make test``, ``dll_front_storm36_w4``,
``_w2``, ``_w1``) reaches 8,064, 4,032 and 2,016 bytes at x16, x8 and x4,
within 34 bytes of the bound, and at most 59 of the 64 RAM rows. A partner
that is offered more credits than the registers accept overflows the RAM:
with 256 headers per x4 share (``dll_front_overflow_w4`` and ``_w1``) rows are
lost, and each is counted.

At the top level a slot is offered fewer header credits than the 704 of the
table (320 posted and 64 non-posted at x16, half at x8, a quarter at x4). The
storm tests spend them all against a stalled egress with no idle DW between
the TLPs (``make test TEST_ARGS="--sim sim -k top_rx_storm dv/suites/top.tsv"``). The
PHY model banks up to 256 bytes of line budget while the link is quiet, so a
storm starts above the line rate and the tests print 101% to 132% of it,
measured from the first TLP start to the last. After the storms every
``PORTp_RX_FIFO_LOST`` must read 0.

.. list-table:: Receive FIFO peak in the top-level storms (bytes)
   :header-rows: 1

   * - Slot
     - 20-byte reads
     - 24-byte writes
     - 36-byte writes
     - 52-byte writes
   * - x16 (port 1)
     - 500
     - 888
     - 3,816
     - 436
   * - x8 (port 1)
     - 320
     - 616
     - 2,016
     - 416
   * - x4 (port 1)
     - 200
     - 456
     - 1,144
     - 396

Transmitter
-----------

``kus_dll_tx`` advances only in cycles with ``i_phy_tx_ready`` asserted. Every
stage, the replay RAM writes excepted, holds its contents otherwise, until
``i_purge`` drops them. REPLAY_TIMER is the exception and counts every core
clock cycle.

The beats of ``i_tlp`` first enter a two-entry input buffer
(``kus_dll_tx_in``), which takes a beat whenever it has room, also while
``i_phy_tx_ready`` is low. ``o_tlp_ready`` comes from a register and does not
depend on ``i_tlp_valid``. The arbiter works on the oldest beat in the buffer,
so the source's late beat never reaches the arbitration.

.. list-table:: Transmit pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Input
     - Take the beat of ``i_tlp`` into the input buffer.
   * - A
     - Arbitrate the beat from the registered DLLP offers and the markers of
       the input and replay heads, assign sequence numbers and buffer
       positions, and register the placement with the data it selects from.
   * - B
     - Place the segment data, write the sequence numbers in place and the
       DLLP CRCs, register the new segments for the replay RAM, write the
       index entries, prepare the LCRC.
   * - 1 to 4
     - LCRC shares, sums and combination, as in the receiver.
   * - 5
     - Take the state back over the cleared DWs, one to eight DWs in one
       matrix step.
   * - Output
     - Write the LCRC DW in place, inverted for a nullified frame, and
       register ``o_phy_tx``.

A TLP frame takes 8 cycles with ``i_phy_tx_ready`` held high from the edge that
takes it from ``i_tlp`` to the first edge at which ``o_phy_tx`` shows it.

Arbitration
~~~~~~~~~~~

Each beat is filled in this order, every item placed only if it fits in the
segments left:

#. the rest of the frame in progress (new or replayed),
#. the Nak or Ack,
#. an urgent FC DLLP,
#. replayed frames,
#. a non-urgent FC DLLP,
#. new frames,
#. a PM or Data_Link_Feature DLLP.

The order follows PCIe Daily Q&A, May 2022 archive, entries 2022.05.17 and
2022.05.18. An input beat can be taken in parts, cut only between frames, so
that a DLLP of higher priority goes between two frames of one input beat. A
frame left open at the end of a beat is always the last item of the beat. A
frame in progress goes on in segment 0 of the next beat, so there is no idle
beat inside a frame while ``i_phy_tx_ready`` is asserted, as long as
``i_tlp_valid`` stays asserted inside a frame.

The arbiter finds the placement of a beat without summing positions item by
item. The view of each head, the head shifted past the segments already taken,
is reduced to masks of its stops: every frame end, and the last valid segment,
after which a take may also stop. Masks of the view segments that fit in the
beat behind zero to four DLLPs are loaded with the lane count in reset. A DLLP
is placed behind the DLLPs requested ahead of it, because a request that does
not fit leaves no room for a later one either, so the positions of the DLLPs
follow from the requests alone. The frames of a beat end at the last stop that
fits behind the DLLPs requested ahead of them (the first stop for a single new
frame), and every segment up to that stop is taken. The room behind the frames
follows from whether a stop falls into the last lanes. Both heads are placed
side by side, the new head once for each outcome of the replay buffer check,
and the source of the beat and the buffer check select one placement at the
end. The heads must hold a prefix of valid segments inside the active lanes,
which the arbiter asserts. The placement of one head is ``kus_dll_tx_place``,
and the offset of each view into its head is a one-hot register.

The placement ends in a one-hot count of the view segments taken. The
numbering (``kus_dll_tx_number``) steps
NEXT_TRANSMIT_SEQ and the write pointer by every possible count from their
registers, and works out for every possible take how many frames and segments
it holds, from the view alone. The take then selects one stepped value, so no
add waits for the placement. The space reserved for the open frame (its start
plus its length, or the write pointer) is kept in a register that is summed
the same way for every take, and the buffer check compares the limit, less the
use, by its sign.

Each DLLP request is first taken into an offer register of its kind (Ack or
Nak, FC, PM or feature), and the arbiter places only registered offers. A
request is taken while the register of its kind is empty, with the content
sampled in that cycle, and the DLLP is placed in a later beat, in the order
above. ``o_acknak_sent`` and ``o_fc_sent`` are asserted in the cycle of the
take, so these kinds send at most one DLLP every two cycles, and a DLLP reaches
``o_phy_tx`` one cycle later than a direct placement would allow.
``o_pm_sent`` is asserted only in the cycle in which the PHY takes the PM or
feature DLLP from ``o_phy_tx``, because the L1 handshake must not go on before
its DLLP is on the link. A PM request is therefore held for the whole pipeline,
and one PM or feature DLLP is in the pipeline at a time. Nothing is taken in
the cycle of ``i_purge``, which also empties the offer registers and drops a
PM DLLP in the pipeline without asserting ``o_pm_sent``. ``o_ev_nak_sent``
pulses in the cycle after a Nak is placed.

``RB_BANK_WORDS`` must be at least ``MAX_FRAME_SEGS`` (17), and
``RB_BANK_WORDS`` times ``WIDTH`` at most half the pointer range
(2\ :sup:`PTR_W-1`), which elaboration checks. New frames are taken only while ``i_tlp_enable`` is asserted, no replay is
due or running, fewer than 2048 minus twice ``WIDTH`` frames are
unacknowledged and the replay buffer has room for the largest frame
(``MAX_FRAME_SEGS`` segments). Several new frames may start in a beat when the
room is ``i_lanes`` times that, and one otherwise. The framing DW of each new
frame gets NEXT_TRANSMIT_SEQ in bits 11:0 and zero in bits 15:12.
The transmitter takes ``i_lanes`` into a register while ``i_rst_n`` is low,
so ``i_lanes`` must change only while the slot is in reset.

A frame whose end arrives with ``nullify`` set is sent with its LCRC inverted
and ``nullify`` set. Its sequence number goes back to NEXT_TRANSMIT_SEQ and its
buffer space to the write pointer, so the next frame reuses both.

Replay buffer
~~~~~~~~~~~~~

The buffer is circular and counted in segments. Buffer position *p* is in lane
*p* mod ``i_lanes``, at word *p* div ``i_lanes`` of that lane's bank, so the
slot holds ``RB_BANK_WORDS`` times ``i_lanes`` segments (1024 at x16 with 256
words). Frames are packed back to back. Every new segment is written in the
cycle after stage A takes it, with the sequence number already in its framing
DW and the LCRC DW still zero. Bits 31:27 of the framing DW, reserved on the
link, hold the frame's size in segments in the RAM only. Reads and writes
reach the RAM pins from one register stage, so the RAM sees them in the order
they were decided. An index table of ``WIDTH`` banks of
``RB_BANK_WORDS`` entries (``kus_ram_1r1w``) holds the start position of each
outstanding sequence number, banked by the number's low bits so that the up to
``WIDTH`` frames of a beat are written in one cycle.

A replay reads the index entry of ACKD_SEQ+1 and then reads ``i_lanes``
consecutive segments per cycle up to the write pointer. The data return two
cycles after the read is issued. They are rotated into segment order, the
markers are rebuilt from the stored size in each framing DW, which is then
cleared, and the beats wait in a five-beat FIFO. The markers of the FIFO's
head are kept again in two registers, one loaded with the head that stays if
nothing is popped and the other with the head that follows a pop, and a select
register names the current one. The late pop therefore only flips the select
register and steps the FIFO's read pointer and count, and the arbitration sees
the head markers through one 2:1 multiplexer. Replayed frames go through the
same LCRC pipeline as new ones. A read and a write do not share a cycle, because
a replay starts only after the frame in progress is complete and written,
and new frames wait while a replay is due or running.

Ack, Nak and replay
~~~~~~~~~~~~~~~~~~~

Received Ack and Nak DLLPs are registered for one cycle in the receiver, and
the combined result of a beat is registered once more in the transmitter
before it acts on it. ACKD_SEQ of the transmitter therefore moves one cycle
after the receiver's copy, by the same results. A sequence number is
in range when it lies between ACKD_SEQ and NEXT_TRANSMIT_SEQ-1, both included.
The Acks and Naks of one beat are taken as if one by one: one that lies
behind an earlier in-range one of the same beat is out of range, because that
one has already moved ACKD_SEQ past it. The sequence numbers of a beat are
ordered pairwise in the registering stage, which is exact because fewer than
2,048 frames are outstanding. The last one taken sets ACKD_SEQ. Ones out of
range are ignored. ``o_ev_oor_count`` gives their number in the beat, up to 16
at x16, and the first
of them is reported on ``o_ev_oor`` with ``o_ev_oor_is_nak`` and
``o_ev_oor_seq``, so the register block counts every one and logs the first.
When ACKD_SEQ moves, the buffer space up to the end of the acknowledged frame
is freed in the next cycle, and REPLAY_NUM and REPLAY_TIMER are cleared. The end is read from the index entry of the next
sequence number. That entry may be written in the cycle of the read, because
index entries are written one cycle after stage A, and the position is then
taken from the write. An Ack that names NEXT_TRANSMIT_SEQ-1 frees the buffer
up to the write pointer and takes precedence over a read still in flight.

REPLAY_TIMER counts core clock cycles, whatever ``i_phy_tx_ready`` does,
while a frame that has been sent is unacknowledged and ``i_retrain_busy`` is
low. A frame, new or replayed, is sent in the cycle in which the PHY takes the
segment that holds its end from ``o_phy_tx``. A frame that is numbered but
still between stage A and ``o_phy_tx`` does not count, so a PHY that holds
its ready low does not run the timer down, and an Ack that leaves only such
frames unacknowledged stops the timer until the next of them is sent. The
slot asserts ``i_retrain_busy`` while a retrain request is held and while the
link is in L1 (``i_pl_l1``).

An in-range Nak, or REPLAY_TIMER reaching ``i_replay_limit``, schedules a
replay of every unacknowledged frame, increments REPLAY_NUM, and clears and
stops REPLAY_TIMER. The timer starts again when the first frame of the replay
is sent, and frames of an earlier replay or new frames that leave before it do
not start it. It then counts during the rest of the replay, but it stops at
``i_replay_limit`` and expires only once the replay has ended.

``kus_dll_tx_sent`` finds both events from what travels with each beat from
stage B to ``o_phy_tx``. Each beat carries the low bits of the count of new
frames ended up to it (5 bits at ``WIDTH`` 4). NEXT_TRANSMIT_SEQ less the count
of the beat that the PHY took last is the number of frames numbered and not
yet sent. These are at most the frames of the seven beats from stage B to the
PHY and the frame open at the arbiter, 29 at ``WIDTH`` 4, so the low bits
suffice. The timer runs only while more frames are unacknowledged than
unsent, so an Ack from a partner that names a frame not yet sent stops it.
Stage B marks the first end of a replayed frame in a beat that it took after
the replay started, and the mark travels with the beat. A replay that starts
drops the marks of earlier replays still on their way.

A Nak during a replay is handled as PCIe Daily Q&A, May 2022 archive, entry
2022.05.22 gives the transmitter's rule: a Nak starts a replay from the frame
after the one it names and increments REPLAY_NUM. The replay in progress is
not cut short. The Nak schedules one more replay, which starts when the
current one has ended. A Nak or time-out that comes while a replay is already
scheduled and not yet started joins that replay, so REPLAY_NUM counts each
replay once, however many Naks ask for it. A Nak that frees frames clears
REPLAY_NUM first, and the replay it schedules counts 1.

An Ack that names NEXT_TRANSMIT_SEQ-1 during a replay stops it the same way
as a rollover below: the frame in progress is finished, no further replayed
frame is taken, and the reader is cleared. The rest of the replay would only
resend acknowledged frames from buffer space that is already free. An Ack
that leaves frames unacknowledged lets the replay run to its end.

When REPLAY_NUM rolls over from 3 to 0, ``o_ev_replay_rollover`` pulses for
one cycle, as entry 2022.05.23 asks. A replay in progress is stopped. The
arbiter finishes the frame in progress and then takes no further replayed
frame, and the replay reader is cleared. ``o_retrain`` pulses for one cycle
once no frame is open at the arbiter and no TLP segment is left between stage
B and ``o_phy_tx``, so no TLP starts on the link after the retrain request,
even if the PHY keeps its transmit ready while it retrains. While PL_LinkUp
stays high through the retraining, the buffer, ACKD_SEQ, REPLAY_NUM and
REPLAY_TIMER are kept. The replay that the rollover scheduled waits until the
retrain is complete (``i_retrain_busy`` low) and then resends every
unacknowledged frame from the oldest. The stack holds ``i_retrain_busy`` from
the request until PL_LinkUp has fallen and risen again, or for 1,024 cycles
when it stays high. A fall of PL_LinkUp is DL_Down, which purges everything.

``o_idle`` is high when every frame is acknowledged, no replay is due, the
input buffer is empty and no TLP is in progress or in the pipeline. DLLPs do
not count, so the port's own Acks and UpdateFC keepalives do not restart the
L1 idle count. The slot lowers ``i_tx_idle`` of ``kus_dlcm`` also in every
cycle in which the receiver passes a TLP on ``o_tlp``.

``i_purge`` resets NEXT_TRANSMIT_SEQ to 0, ACKD_SEQ to 4095, the buffer
pointers, the count of frames sent, REPLAY_NUM, REPLAY_TIMER and the replay,
also when a REPLAY_NUM rollover has just requested a retrain. It also empties
the input buffer and drops every beat from stage B to ``o_phy_tx``, including
the beat built in the purge cycle. This does not wait for ``i_phy_tx_ready``,
because the PHY may keep the transmit stream stopped until the next link is
up, and that link must start at sequence number 0 without a frame or DLLP of
the old one. A frame that
the PHY had partly taken is not finished, since the PHY discards it when the
link goes down. If the beats taken from ``i_tlp`` up to the purge cycle leave a
frame open, the rest of it is taken from ``i_tlp`` and dropped. The source sees
only whole beats taken, so every beat up to the one that holds the end of the
frame is taken whole, and a frame that starts in one of those beats is dropped
to its end as well. The drop ends without taking anything at a beat that
begins with a frame start. The egress FIFO of the switch drains the rest of a
cut frame itself while the slot is down, so the first beat it offers after the
link is back starts a new frame, and that frame must be sent.

Timing of the transmitter
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` (unit ``kus_dll_tx`` alone, ``SYN_ONLY=kus_dll_tx``) gives a
worst setup slack of +53.2 ps at the ASAP7 slow corner, with no failing
endpoint (+9.0 ps by the layout estimate). The DLLP requests, ``i_purge``,
``i_tlp_enable``, ``i_retrain_busy`` and ``i_replay_limit`` come from
registers of ``kus_dll_rx``, ``kus_dlcm``, ``kus_stack_slot`` and the register
block, and ``syn/constraints.sdc`` times them at 20% of the cycle. The source
beat, the DLLP contents and ``i_phy_tx_ready`` keep 40%. The DLLP requests
stop at the offer registers, the arbitration starts from the markers of the
two heads and one-hot offsets, the buffer check starts from the registered
committed space, the segment data are placed in stage B, the replay RAM pins
are driven from registers and the replay reader takes each frame's size from
the RAM.

.. list-table:: Worst paths of ``kus_dll_tx`` (``make synth``)
   :header-rows: 1

   * - Path
     - Slack (ps)
   * - The replay reader's head select through the arbitration into the DLLP
       words of stage B (23 logic levels)
     - +53.2
   * - NEXT_TRANSMIT_SEQ through the check of 2,048 unacknowledged TLPs and
       the take of the new head into NEXT_TRANSMIT_SEQ itself (32 logic
       levels)
     - +58.9

The placement of a beat stays in one cycle, and its worst slack moves by up to
about 100 ps with small changes of its logic (versions of the replay reader's
head and of the placement that behaved the same in simulation gave -125.6 to
+53.2 ps for the unit), so a difference of that size between two runs does not
measure a change of the design.

Control and management
----------------------

``kus_dlcm`` leaves DL_Inactive when ``i_pl_linkup`` rises.

.. list-table:: Data link states
   :header-rows: 1

   * - State
     - Sends
     - Leaves when
   * - DL_Inactive
     - nothing
     - ``i_pl_linkup`` is high, to DL_Feature
   * - DL_Feature
     - Data_Link_Feature with Scaled FC set from ``i_csr_dl.scaled_fc_en``,
       at entry, every ``fc_init_period`` cycles and once more after the
       partner's first one, with Feature Ack set once the partner's was seen
     - the partner's features and Feature Ack were received and ours with
       Feature Ack was sent, or an InitFC1 arrives, to DL_Init (FC_INIT1)
   * - FC_INIT1
     - InitFC1-P, NP and Cpl, every ``fc_init_period`` cycles, after
       ``i_fc_init_ok`` is high
     - the FC results of a live beat arrive (``i_rcvd_fc_live``), to
       DL_Active if they hold an InitFC2 or UpdateFC and to FC_INIT2
       otherwise; or InitFC1 or InitFC2 values of all three types were
       recorded and one full set was sent, to FC_INIT2
   * - FC_INIT2
     - InitFC2-P, NP and Cpl, every ``fc_init_period`` cycles
     - an InitFC2 or UpdateFC of a live beat arrives, or a good TLP
       (``i_rcvd_tlp``), to DL_Active
   * - DL_Active
     - UpdateFC and PM DLLPs
     - DL_Down only

In every state but DL_Inactive a fall of ``i_pl_linkup`` is DL_Down:
``o_purge`` and ``o_ev_dl_down`` pulse for one cycle and the state returns to
DL_Inactive. ``o_tlp_enable`` and ``o_fc_limit_valid`` are high in FC_INIT2
and DL_Active, and ``o_dl_up`` in DL_Active. ``o_rx_open`` is high from the
cycle after the first InitFC1 set is sent, through FC_INIT2 and DL_Active.
The first live beat completes the record in the FC results that it brings,
so the transition out of FC_INIT1 on it does not wait for the recorded flags,
and an UpdateFC of a class recorded earlier raises the limit in that beat as
in FC_INIT2. A Data_Link_Feature in DL_Feature sets the Scaled FC used for
the InitFC values recorded from the same beat. The received DLLPs and
``i_rcvd_tlp`` are ignored while ``i_pl_linkup`` is low and in the cycle of
``o_purge``, because what arrives then was received before DL_Down.

Flow control
~~~~~~~~~~~~

The InitFC values are ``i_fc_alloc`` less ``i_fc_rcvd`` as they stood in the
cycle before the first InitFC1 is requested, which is the cycle of entry to
FC_INIT1 when ``i_fc_init_ok`` is already high. Both inputs are registered
before the subtraction, so the values are one cycle old. Scaled Flow Control is used when ``scaled_fc_en`` is set and the
partner's Data_Link_Feature had Scaled FC set. The scale of each value is then
chosen from our InitFC value:

.. list-table:: Scale chosen
   :header-rows: 1

   * - Credits
     - Header scale
     - Data scale
   * - up to 127 (header), 2047 (data)
     - 1 (01b)
     - 1 (01b)
   * - up to 508 (header), 8188 (data)
     - 4 (10b)
     - 4 (10b)
   * - above
     - 16 (11b)
     - 16 (11b)

Without Scaled FC the scale fields are 00b. The credits offered beyond
``i_fc_rcvd`` never exceed 127 headers and 2047 data credits times the scale,
so a partner without Scaled FC is offered at most 127 and 2047 per type.
Values are divided by the scale rounding down.

In FC_INIT2 and DL_Active a release of a type is a change of its ``i_fc_alloc``
entry, seen two cycles after it, because that is the age of the value an
UpdateFC carries. The first release that no UpdateFC has reported starts an age count,
and an UpdateFC of the type is requested when the count reaches
``fc_update_period``, so the releases of one period are coalesced into one
UpdateFC. It is requested at once, and is urgent, when before the release the
partner had fewer than 1 header or 32 data credits of the type, that is when
the last value sent less ``i_fc_rcvd`` is below one of those. An UpdateFC of
every type is also requested when 16 times ``fc_update_period`` cycles have
passed since the last one of that type. Urgent types go first, otherwise P, NP
and Cpl in that order.

A busy port does not wait for the period. An UpdateFC is requested, at the
normal priority, as soon as the credits it would offer beyond the last one
sent exceed a sixteenth of the InitFC offer of the type, in headers or in data
(20 headers or 128 data credits of the x16 posted share). The difference is
compared from registers, two cycles behind a take, so the compare is ignored
for two cycles after each take.

While ``i_rx_backlog`` is high in FC_INIT2 and DL_Active, the header counts of
``i_fc_alloc`` are not taken. The unit keeps the header counts it took last,
so a header release is seen only when ``i_rx_backlog`` falls, and the
releases held until then are reported together (see Receive FIFO size).

``o_fc_req`` is held until ``i_fc_sent``, and falls in the cycle of
``o_purge``. An InitFC keeps a stable ``o_fc_dllp``. The UpdateFC of every type
is built into a register each cycle, so ``o_fc_dllp`` of an UpdateFC comes from
a register and carries ``i_fc_alloc`` of two cycles before the take. A release
seen before the take is reported by it. A release seen in the cycle of the
take is not in the DLLP, so it starts a new age count. The advertised value
is that ``i_fc_alloc`` limited to the field range above ``i_fc_rcvd`` of the
same cycle. The two-cycle
age is a change of the unit's timing at ``i_fc_alloc``: a release reaches the
partner two cycles later than before.

``o_fc_adv`` is the limit that the partner was given, per type, in the
counters of ``i_fc_alloc`` and ``i_fc_rcvd``: the frozen InitFC value plus
``i_fc_rcvd`` of the InitFC cycle, and then the value of each UpdateFC from the
cycle after its take, each rounded down to its scale as the field carries it.
It moves ahead of the DLLP on the link and holds from DL_Down until the next
InitFC values are frozen. The ingress checks every received TLP against it (``doc/ing.rst``).

``o_fc_limit`` is the partner's cumulative limit in credits. A zero InitFC
field sets ``hdr_inf`` or ``data_inf``. The partner's scale is taken from its
InitFC when Scaled FC is in use. Each UpdateFC adds the increase of the scaled
field, modulo the field's range, so the limit counts on in 12 and 16 bits. A
non-zero UpdateFC field for an infinite type pulses ``o_ev_dl_protocol``.

Power management
~~~~~~~~~~~~~~~~

L1 handshakes run in DL_Active. ``o_l1_block`` is high from the start of an L1
entry until the port is back in L0 or the entry is abandoned. At DL_Down the
handshake returns to L0 and a PM DLLP request still pending is dropped with
the purge, so a new link sends no PM DLLP until its partner starts a
handshake in DL_Active.

With ``UPSTREAM`` set the port requests L1 after ``l1_idle`` cycles with
``i_tx_idle`` high and ``i_tx_pending`` low: PM_Enter_L1 when
``i_link_ctl.d3hot`` is set, otherwise PM_Active_State_Request_L1 when
``KUS_EN_ASPM_L1`` and ``i_link_ctl.aspm_l1_en`` are set. It waits for
``i_tx_idle``, sends the request repeatedly until PM_Request_Ack arrives and
then holds ``o_pl_l1_enter`` until ``i_pl_l1``. An ASPM request is abandoned
when ``i_tx_pending`` rises before the request goes out, or when no
PM_Request_Ack arrives within ``fc_init_period`` cycles, which also pulses
``o_ev_dl_protocol``.

Without ``UPSTREAM`` the port answers PM_Enter_L1, and also
PM_Active_State_Request_L1 when ``KUS_EN_ASPM_L1`` and ``aspm_l1_en`` are set
and ``i_tx_pending`` is low. It waits for ``i_tx_idle`` and sends
PM_Request_Ack repeatedly until ``i_pl_l1`` rises. ``o_pl_l1_enter`` rises
when the first PM_Request_Ack has left on ``o_phy_tx`` (``i_pm_sent``) and is
held until ``i_pl_l1``. When no PM_Request_Ack has left within
``fc_init_period`` cycles, the port returns to L0 and pulses
``o_ev_dl_protocol``.

A PM_Active_State_Request_L1 that such a port does not accept in L0 pulses
``o_as_nak_send``, and the configuration block sends the partner a
PM_Active_State_Nak message. Because the partner repeats its request until the
message arrives, the port pulses ``o_as_nak_send`` again only 256 cycles after
the previous pulse at the earliest. A pulse on ``i_as_nak_rcvd`` while an ASPM
request of the port waits for PM_Request_Ack ends the request and returns the
port to L0 without ``o_ev_dl_protocol``. The port asks again after ``l1_idle``
idle cycles.

In L1, ``i_tx_pending`` asserts ``o_pl_l1_exit`` until ``i_pl_l1`` falls. A
fall of ``i_pl_l1`` from the partner's side also ends L1.

Signals between the three modules
---------------------------------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Use
   * - ``kus_dll_rx``
     - ``kus_dll_tx``
     - ``o_rcvd_acknak_*``, ``o_rcvd_oor_*``
     - Combined Ack or Nak of a beat and the ones out of range.
   * - ``kus_dll_tx``
     - ``kus_dll_rx``
     - ``o_nts``
     - NEXT_TRANSMIT_SEQ for the range check of received Acks and Naks.
   * - ``kus_dll_rx``
     - ``kus_dlcm``
     - ``o_rcvd_fc*``, ``o_rcvd_feature*``, ``o_rcvd_pm_valid``
     - Newest FC DLLP of each kind and class, newest Data_Link_Feature, PM
       DLLP flags of a beat, and whether the beat is live.
   * - ``kus_dll_rx``
     - ``kus_dll_tx``
     - ``o_acknak_req``, ``o_acknak_nak``, ``o_acknak_seq``, ``i_acknak_sent``
     - Ack or Nak to send.
   * - ``kus_dll_rx``
     - ``kus_dlcm``
     - ``o_tlp_rcvd``
     - ``i_rcvd_tlp``: a good TLP ended, which ends FC_INIT2.
   * - ``kus_dlcm``
     - ``kus_dll_tx``
     - ``o_fc_req``, ``o_fc_urgent``, ``o_fc_dllp``, ``i_fc_sent``
     - InitFC and UpdateFC DLLPs.
   * - ``kus_dlcm``
     - ``kus_dll_tx``
     - ``o_pm_req``, ``o_pm_dllp``, ``i_pm_sent``
     - Data_Link_Feature and PM DLLPs.
   * - ``kus_dlcm``
     - both
     - ``o_tlp_enable``, ``o_purge``
     - TLPs allowed, DL_Down purge.
   * - ``kus_dlcm``
     - ``kus_dll_rx``
     - ``o_rx_open``
     - ``i_rx_open``: own InitFC1 set sent, so live beats can follow.
   * - ``kus_dll_tx``
     - ``kus_dlcm``
     - ``o_idle``
     - ``i_tx_idle``: every TLP sent is acknowledged and none is queued or
       in progress, and no TLP is received (``kus_stack_slot``).
   * - ``kus_dll_rx``
     - ``kus_dlcm``
     - ``o_fifo_level``
     - ``i_rx_backlog``, registered in ``kus_stack_slot``: the receive FIFO
       holds more than one beat, so header credits are held.

Control inputs
--------------

.. list-table::
   :header-rows: 1

   * - Field of ``csr_dl_t``
     - Used by
     - Use
   * - ``replay_timer``
     - ``kus_dll_tx`` (``i_replay_limit``)
     - REPLAY_TIMER limit in core clock cycles.
   * - ``acknak_timer``
     - ``kus_dll_rx`` (``i_acknak_limit``)
     - AckNak latency limit in cycles.
   * - ``fc_init_period``
     - ``kus_dlcm``
     - Resend period of InitFC sets and Data_Link_Feature DLLPs, and the PM
       handshake time-out.
   * - ``fc_update_period``
     - ``kus_dlcm``
     - Time from the first unreported release to its UpdateFC, and one
       sixteenth of the keepalive interval.
   * - ``l1_idle``
     - ``kus_dlcm``
     - Idle cycles before an L1 request; 0 disables requests.
   * - ``scaled_fc_en``
     - ``kus_dlcm``
     - Scaled FC support advertised in DL_Feature.

``ct_enable`` and ``ct_margin`` are not used by the data link layer.
