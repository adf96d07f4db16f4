Stack
=====

``kus_stack`` holds the data link layer of one stack of 16 lanes: a
``kus_dll_rx``, ``kus_dll_tx`` and ``kus_dlcm`` per slot, the four replay RAM
banks, one egress FIFO per slot in a buffer shared by mode and the
re-bifurcation sequencer. Stack 0
builds slot 0 only and always runs as x16. Stacks 1 and 2 build all four
slots and change mode under their own reset while the rest of the switch
keeps running. The port list is in ``doc/ports.rst`` and the file list is
``rtl/stack/stack.f``.

========================= ==================================================
File                      Contents
========================= ==================================================
``kus_stack.sv``          Top level, crossbar write register, slot
                          instances, port gating
``kus_stack_slot.sv``     One slot: the three data link units, its egress
                          FIFO and the retrain request
``kus_stack_egress.sv``   Egress FIFO of one slot with the DL_Down drain
``kus_stack_ebuf.sv``     Egress buffer RAMs and their partition by mode
``kus_stack_rxmap.sv``    Segment map between the PHY beat and the slots
``kus_stack_rb.sv``       Replay RAM banks and their map
``kus_stack_ur.sv``       UR channel shared by the slots
``kus_stack_bif.sv``      Mode, resets and re-bifurcation sequence
========================= ==================================================

========================= ======= ==========================================
Parameter                 Default Meaning
========================= ======= ==========================================
``STACK``                 1       0 for the upstream stack, 1 or 2 otherwise
``KUS_EN_ASPM_L1``        1       Passed to every ``kus_dlcm``
``RB_BANK_WORDS``         256     Words of 256 bits per replay bank
========================= ======= ==========================================

Slots and segments
------------------

Each slot is built at its maximum width and runs at the width that the mode
gives it. Lane *j* of slot *k* always carries segment *k + j* of the stack's
beats, so the map only decides which lanes are in use. A slot without a port
in the mode in force is held in reset, reports ``o_present`` low and
``o_dl_up`` low, and sees no receive segments.

==== ============= =============== =============== ===============
Slot Built width   x16             2x8             4x4
==== ============= =============== =============== ===============
0    4 segments    segments 0-3    segments 0-1    segment 0
1    1 segment     no port         no port         segment 1
2    2 segments    no port         segments 2-3    segment 2
3    1 segment     no port         no port         segment 3
==== ============= =============== =============== ===============

The ``i_lanes`` input of each data link unit is the number of segments that
its slot uses in the mode in force: 4, 2 or 1 for slot 0, 2 or 1 for slot 2,
and 1 for slots 1 and 3.

The receive beat is registered once, and each slot's ``kus_dll_rx`` takes its
lanes from that register. The received TLP frames of all slots are put back
in their segment positions and registered once more onto ``o_ing_beat``, so
every slot sees the same delay: two cycles plus the latency of
``kus_dll_rx``. The transmit lanes of the slots are placed on
``o_phy_tx_beat`` through the mode's multiplexer without a register, and
``i_phy_tx_ready[k]`` goes straight to slot *k*'s ``kus_dll_tx``.

Replay RAM
----------

The replay RAM is four single-port banks of ``RB_BANK_WORDS`` words of 256
bits (``kus_ram_sp``). Bank *b* belongs to the slot whose segment range holds
segment *b*, and replay lane *j* of a slot is wired to the bank of its
segment *j*. The bank map is loaded from the mode while the stack is in
reset and held while it runs, so read data reach ``kus_dll_tx`` one cycle
after the read, as the RAM returns them.

==== =========== =========== ===========
Bank x16         2x8         4x4
==== =========== =========== ===========
0    slot 0 (0)  slot 0 (0)  slot 0 (0)
1    slot 0 (1)  slot 0 (1)  slot 1 (0)
2    slot 0 (2)  slot 2 (0)  slot 2 (0)
3    slot 0 (3)  slot 2 (1)  slot 3 (0)
==== =========== =========== ===========

The lane of the owning slot is given in parentheses. No bank is enabled
while the stack is in reset.

Egress FIFOs
------------

Each slot has a FIFO of 32-byte segments between the crossbar and its
``kus_dll_tx``. The FIFOs of a stack share one egress buffer of 256 segments
(``kus_stack_ebuf``), built as four quarters of four ``kus_ram_1r1w`` banks of
``EG_QUARTER_WORDS`` (16) words each. Within a FIFO the segments are
interleaved over the four banks of a quarter, so one write of up to four
segments and one read of up to four segments never meet on a bank. The mode
gives each port whole quarters, and no two ports share a bank:

==== ======================= ======================= =======================
Slot x16                     2x8                     4x4
==== ======================= ======================= =======================
0    quarters 0-3, 256 segs  quarters 0-1, 128 segs  quarter 0, 64 segs
1    none                    none                    quarter 1, 64 segs
2    none                    quarters 2-3, 128 segs  quarter 2, 64 segs
3    none                    none                    quarter 3, 64 segs
==== ======================= ======================= =======================

Slot *k* owns the quarters from *k* upward, so word *w* of slot *k* is row
*w* mod 16 of quarter *k* + *w* / 16. The FIFO takes its size from its lane
count while it is in reset, and the buffer takes its map from the mode, which
changes only under the stack reset of a re-bifurcation. An assertion checks
that every read and write falls in the quarters of its slot.

The crossbar reserves space against ``eg_fifo_segs`` in ``kus_pkg``: 120
segments for the x16 port and each x8 port, and 64 for each x4 port. The
crossbar counts a port's space in seven bits, so an x16 port leaves 136
segments of its partition unused and an x8 port 8. The buffer is sized for
the x8 ports, which need the most space for their share of it.

The partition must keep its port sending while the crossbar serves other
ports of the stack and while returned space travels back as data. For a port
that drains *w* segments per cycle (4, 2 or 1) it must hold:

* one TLP of up to 17 segments, because a TLP is admitted only when the whole
  of it fits,
* the data in flight from a reservation to the FIFO write, about 9 cycles of
  admission, header and cell reads, packing and the stack's input register,
  at up to four segments per cycle, so 36 segments, and
* what the port drains while the sink writes to the other ports of the stack.
  The sink writes one beat per cycle for one port. With quanta of 32
  segments a burst takes 8 cycles and a change of source one more, so each
  other port costs 9 cycles: *w* × 9 segments at 2x8 (one other port) and
  *w* × 27 at 4x4 (three).

======= ============================= ======== ========= ==============
Mode    Sum                           Needed   Partition Crossbar uses
======= ============================= ======== ========= ==============
x16     17 + 36 + 4 × 9 (one change)  89 segs  256 segs  120 segs
2x8     17 + 36 + 2 × 9               71 segs  128 segs  120 segs
4x4     17 + 36 + 1 × 27              80 segs  64 segs   64 segs
======= ============================= ======== ========= ==============

By this count a x4 port would need 80 segments against 64. The count
overstates it, because a port that drains one segment per cycle is refilled
by bursts of at most 32 segments and its data in flight stays within one
burst. The measured figures below are for saturating 512-byte writes from two
x16 sources, in the simulator at seed 1, with the partners' usual 60-cycle
Acks and with Acks held for 290 cycles (a 500 ns round trip).

.. list-table::
   :header-rows: 1

   * - Run
     - Ports
     - Prompt Acks
     - 500 ns Acks
   * - ``top_perf_x8_acks``
     - 2x8, ports 1 and 3
     - 99.8%, 99.8%
     - 95.6%, 95.7%
   * - ``top_perf_x4_acks``
     - 4x4, ports 1 to 4
     - 100.0%, 98.2%, 100.0%, 100.0%
     - 88.1%, 88.2%, 88.8%, 88.4%

With the earlier fixed FIFOs of 34 segments, port 3 of 2x8 reached 63.0% and
68.0%. The 4x4 ports fall short of 90% only with 500 ns Acks, where each
partner holds 15 TLPs (7,980 bytes) unacknowledged: the x4 port's 8 KB
replay bank is full, and transmission waits for replay space, not for the
egress buffer.

The crossbar writes one beat per cycle for one slot, with its valid segments
in a prefix from segment 0. The beat is registered and written to the RAM in
the next cycle, so a segment written in cycle *n* can reach ``kus_dll_tx`` in
cycle *n+3* at the earliest. After reset and after every stack reset the
crossbar owns ``eg_fifo_segs`` of each slot.
``o_eg_ret[k]`` returns, one cycle after the read, the number of segments
that were read from slot *k*'s RAM in that cycle, either toward
``kus_dll_tx`` or by the drain described below.

The FIFO hands ``kus_dll_tx`` one group of segments per cycle, of at most as
many segments as the slot's width. A group can end one frame and start
others, and it carries fewer segments than the width when fewer are
released. The group is presented straight from the RAM output registers.
When ``kus_dll_tx`` does not take it and the next group is already being
read, it moves to a spare register and is presented from there. The RAM is
read only while the spare is empty, so ``o_tlp_ready`` reaches no RAM pin.
Inside a frame the FIFO never presents an empty beat while ``o_tlp_ready``
is high, which rests on the following start rule.

A frame is released to ``kus_dll_tx`` once its last segment is in the FIFO or
once 4 × *w* of its segments are, where *w* is the slot's width in segments
(16 at x16, 8 at x8, 4 at x4). From then on, every later segment of the frame
is released as soon as it is written. Because the crossbar writes a frame at
four segments per cycle once it has started, and the slot drains at most *w*
per cycle, the 4 × *w* segments cover the rest of the frame with at least
four cycles to spare. Only the last frame written can be held back, so
frames always leave in the order written.

Drain at DL_Down
----------------

A slot's FIFO drains while its ``kus_dlcm`` reports ``o_dl_up`` low or
``o_purge`` high. In that state nothing is handed to ``kus_dll_tx``, every
segment in the FIFO is read at the slot's built width per cycle and
discarded, and its space is returned on ``o_eg_ret``. The same happens to
anything the crossbar writes to the slot while it is down. A frame that
``kus_dll_tx`` had already started counts as sent, and its remaining segments
are discarded without a report.

Every discarded frame that has not started and whose header is a non-posted
request (``tlp_class`` gives ``CLS_NP``) is reported once on the UR channel
when its last segment is drained, unless that segment carries ``nullify``.
A nullified frame was aborted by the crossbar, so its request was never
accepted and gets no UR. ``o_ur_hdr`` is DW1 to DW4 of the frame's first
segment, the four DWs after the framing DW, and ``o_ur_port`` is the slot's
port number. The drain takes one frame start or frame end per cycle. Each
slot holds one header, and the stack's channel takes one header per cycle
from the slots in round robin into its output register. ``o_ur_valid``,
``o_ur_port`` and ``o_ur_hdr`` stay stable until ``i_ur_ready`` is seen high.

The drain goes on after the link comes back until the FIFO is empty and no
frame is half written, and the slot's ``o_dl_up`` stays low until one cycle
after that, so the crossbar cannot write new frames behind old ones.

A full set of FIFOs holds at most 166 one-segment requests. The slots drain
in parallel and the channel takes one header per cycle, so they leave in
about 170 cycles when ``i_ur_ready`` stays high.
The 4,096-cycle UR bound is therefore met while the UR sink accepts at least
one header every 24 cycles on average.

Link controls
-------------

============================ ===============================================
Output                       Source
============================ ===============================================
``o_pl_retrain``             Set by ``kus_dll_tx`` ``o_retrain`` or a Retrain
                             Link write (``i_link_ctl.retrain``). Held until
                             ``i_pl_recovered`` pulses, or PL_LinkUp has
                             fallen and risen again.
``o_pl_l1_enter``,           ``kus_dlcm`` of the slot
``o_pl_l1_exit``
``o_pl_link_disable``        ``i_link_disable`` or the re-bifurcation
                             sequence, registered
``o_dl_state``, ``o_dl_up``  ``kus_dlcm``, forced to DL_Inactive and low while
                             the slot is in reset. ``o_dl_up`` is also low
                             while the FIFO drains.
``o_remote_feature``         ``kus_dlcm``: the partner's Data_Link_Feature
                             was received (bit 1) and its Scaled FC bit (bit
                             0). Low while the slot is in reset.
``o_dl_ev``                  ``bad_tlp`` and ``bad_dllp`` from ``kus_dll_rx``,
                             the replay, Nak and out-of-range events from
                             ``kus_dll_tx``, ``dl_protocol`` and ``dl_down``
                             from ``kus_dlcm``
``o_rx_overflow``            ``o_ev_fifo_overflow`` of ``kus_dll_rx``, low
                             for a slot that the stack does not build
============================ ===============================================

While a slot's ``i_link_disable`` is set (Link Disable, containment or slot
power off), the stack registers it and holds the slot's PL_LinkUp input low
from the next cycle, so the slot goes to DL_Inactive and its receive path
discards everything, even when the partner ignores the link disable and the
PHY keeps PL_LinkUp high. The link disable of the re-bifurcation sequence
does not do this until the drain timer expires (see Drain timeout).

Re-bifurcation
--------------

A ``bif_apply`` pulse on ``i_csr_stack`` starts the sequence below on stack 1
or 2, also when ``bif_mode`` is the mode in force, which resets the stack with
the new credit split. Stack 0 ignores it, and so does a stack whose sequence is
already running. Cycle 0 is the cycle of
the pulse.

========================= ==================================================
Step                      Behaviour
========================= ==================================================
Disable                   ``o_bif_busy`` is high from cycle 1 and
                          ``o_pl_link_disable`` of every slot from cycle 2.
Quiesce                   The stack waits until every slot is DL_Inactive,
                          ``i_port_drained`` is all ones, ``i_ing_empty``
                          and ``i_xbar_idle`` are high, and its own FIFOs,
                          crossbar write register and UR channel are empty.
                          These conditions must hold for 8 consecutive
                          cycles, and the reset starts 2 cycles after the
                          last of them.
Reset                     ``o_stack_rst_n`` and ``o_phy_rst_n`` are low for
                          16 cycles. The data link units, FIFOs, replay
                          banks and UR channel are reset with them. The
                          new mode is on ``o_bif_mode`` and
                          ``o_phy_bif_mode`` from the first cycle of the
                          reset, and with it the slot map, the bank map
                          and the ingress credit partition.
Settle                    Reset is released and the links stay disabled
                          for 8 more cycles.
Done                      ``o_bif_busy`` falls, and ``o_pl_link_disable``
                          follows it one cycle later unless
                          ``i_link_disable`` holds it.
========================= ==================================================

With every condition already met, ``o_bif_busy`` is high for 33 cycles.

Drain timeout
~~~~~~~~~~~~~

The quiesce step can wait on a port of another stack. A TLP that the stack
received stays in its ingress buffer while its egress port has no credits or
is retraining, and a link partner that never answers the link disable keeps
its slot out of DL_Inactive. A drain timer therefore runs from the first
quiesce cycle, in units of 1,024 cycles, and expires when it reaches
``i_bif_drain_limit`` (``BIF_DRAIN_LIMIT``). A limit of 0 expires at once.

From the expiry on, the stack takes every slot's link down by holding its
``kus_dlcm`` PL_LinkUp input low, so a link partner that never answered the
link disable no longer holds its slot up. Each slot goes to DL_Inactive and
its egress FIFO drains as described in Drain at DL_Down. The quiesce step then
waits only for ``i_xbar_idle`` and for the egress FIFOs, crossbar write
register and UR channel to be empty. A crossbar transfer from or to the
stack had its egress credits and FIFO space reserved when it was admitted
and ends within one TLP, and the drain reads every FIFO at its slot's built
width. The 8 quiet cycles still apply, and the sequence then goes on as
above. The reset discards what the stack still holds, and nothing is left
half-sent:

* TLPs in the stack's ingress buffer and queues are discarded without an
  answer. They came from the stack's own ports, whose links are being
  disabled, so their requesters are gone with the link. A completion among
  them leaves its requester to its completion timeout, as at any link loss.
* Non-posted requests in the stack's egress FIFOs that ``kus_dll_tx`` had
  not started are answered with UR by the local port, as at DL_Down. Frames
  that ``kus_dll_tx`` had started and frames in the replay buffers count as
  sent, and a non-posted request among them gets no UR.
* TLPs that other stacks and the local port hold for the stack's ports are
  flushed by the rules of DL_Down (UR for non-posted requests), because those
  ports are down from the expiry, through the reset and until they link up
  in the new mode.

The UR channel must still be emptied before the reset. The local port takes
a UR job only while it has a free local buffer entry, and its completions
need credits of the requester's port, so a stack whose egress FIFOs held
requests can stay in the quiesce step while that port returns no credits.

``o_bif_timeout`` is set at the expiry and stays set until the next sequence
starts. The register block shows it as ``STACKn_STATUS.TIMEOUT``.

While the stack is in reset it ignores ``i_phy_rx_beat`` and ``i_eg_valid``,
keeps ``o_ing_beat`` idle from the first reset cycle, and reports every slot
down. The crossbar must not write to the stack while ``o_stack_rst_n`` is low.

Resets
------

``o_stack_rst_n`` and ``o_phy_rst_n`` are registered. ``o_stack_rst_n`` is
low in every cycle that follows a cycle with ``i_rst_n`` low, and both are low
during the reset step of the sequence. ``o_phy_rst_n`` follows the global
reset (``i_chip_rst_n``) and not the switch reset, because the PHY must send
hot reset on its links while the switch reset lasts. A switch reset lowers it
only when the stack changes mode in that reset, from its second cycle to its
end, or keeps it low when the reset step was already running. It is never low
while ``o_stack_rst_n`` is high. The slots' data link units and FIFOs are reset with them, and a
slot without a port in the mode in force is held in reset. A global reset
(``i_chip_rst_n`` low) leaves every stack in x16 mode. A switch reset
(``i_rst_n`` low alone, on an upstream hot reset or DL_Down) puts the stack
in the mode that the register block accepted, which keeps the mode in force
and finishes a mode change that the reset cut short.

Assertions
----------

Each module ends with its concurrent assertions. They check that the FIFOs
neither overflow nor underflow, that no frame in progress toward
``kus_dll_tx`` meets an empty beat while ready is high, that the crossbar
writes only to a present slot, with room, in a prefix of TLP segments and
never during a stack reset, that each replay lane used has a bank, that the
mode changes only in reset, and that the UR handshake holds its data until it
is taken.
