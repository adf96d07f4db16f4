Ports and streams
=================

Every type named below is declared in ``rtl/kus_pkg.sv``. Port arrays are
packed, with index 0 in the low bits. Widths of the full build are given. The
buffer-size parameters of ``kus_top`` shrink RAM depths only, never a port.

Top-level ports
---------------

``kus_top`` has the parameters ``KUS_EN_ACS``, ``KUS_EN_ASPM_L1`` and
``KUS_EN_CUT_THROUGH`` (default 1, all 0 in the minimum build), and
``HDR_ENTRIES`` (736), ``DATA_CELLS`` (2048) and ``RB_BANK_WORDS`` (256) for
reduced builds.

Port numbers are fixed. Port 0 is the upstream port on stack 0. Ports 1 to 4
are slots 0 to 3 of stack 1, and ports 5 to 8 are slots 0 to 3 of stack 2.
The switch's own requester and completer is port 9, the local port. Arrays
indexed by port use these numbers. Arrays of downstream ports (``[7:0]``) use
index port-1.

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``
     - in
     - logic
     - Core clock, 600 MHz. Every port is synchronous to it.
   * - ``i_rst_n``
     - in
     - logic
     - Global reset, synchronous, active low.
   * - ``i_phy_rx_beat``
     - in
     - ``rx_beat_t [2:0]``
     - Receive stream of each stack, 32 DWs packed by DW, one beat per cycle,
       no ready.
   * - ``o_phy_tx_beat``
     - out
     - ``beat_t [2:0]``
     - Transmit stream of each stack.
   * - ``i_phy_tx_ready``
     - in
     - ``logic [2:0][3:0]``
     - Transmit ready per stack and slot.
   * - ``i_pl_linkup``
     - in
     - ``logic [8:0]``
     - PL_LinkUp per port.
   * - ``i_pl_speed``
     - in
     - ``logic [8:0][2:0]``
     - Negotiated speed, 1 to 5 for 2.5 to 32 GT/s.
   * - ``i_pl_width``
     - in
     - ``logic [8:0][4:0]``
     - Negotiated width in lanes (1, 2, 4, 8 or 16).
   * - ``i_pl_l1``
     - in
     - ``logic [8:0]``
     - The link is in L1.
   * - ``i_pl_recovered``
     - in
     - ``logic [8:0]``
     - Recovery ended. High for one cycle when the LTSSM enters L0 from
       Recovery, whatever started the Recovery and whether or not the speed
       or width changed.
   * - ``i_pl_hot_reset``
     - in
     - ``logic [8:0]``
     - Hot reset received. Acted on for port 0 only.
   * - ``o_pl_retrain``
     - out
     - ``logic [8:0]``
     - Retrain request, held until ``i_pl_recovered`` pulses or PL_LinkUp
       falls and rises again. Asserted on REPLAY_NUM rollover and on a
       Retrain Link write.
   * - ``o_pl_l1_enter``
     - out
     - ``logic [8:0]``
     - Request to enter L1, held until ``i_pl_l1``.
   * - ``o_pl_l1_exit``
     - out
     - ``logic [8:0]``
     - Request to leave L1, held until ``i_pl_l1`` falls.
   * - ``o_pl_link_disable``
     - out
     - ``logic [8:0]``
     - Link disable (Link Control, containment or re-bifurcation). The PHY
       may keep PL_LinkUp high and pass received packets while it is set,
       until the link leaves L0, at most the 24 ms Recovery timeout (a link
       partner that does not answer).
   * - ``o_pl_hot_reset``
     - out
     - ``logic [8:0]``
     - Send hot reset on the link. High on every downstream port while the
       switch is reset by an upstream hot reset or DL_Down, and on a port
       while Secondary Bus Reset of its bridge or of bridge 0 is set. Bit 0
       is always low.
   * - ``o_phy_bif_mode``
     - out
     - ``bif_e [1:0]``
     - Bifurcation mode of stacks 1 and 2.
   * - ``o_phy_rst_n``
     - out
     - ``logic [1:0]``
     - PHY reset of stacks 1 and 2, low during the global reset and while
       the stack changes mode. It stays high through an upstream hot reset,
       so that the PHY can send the hot reset on its links.
   * - ``i_hp_present``
     - in
     - ``logic [7:0]``
     - Presence detect per downstream slot (1 = card present).
   * - ``i_hp_attn_btn``
     - in
     - ``logic [7:0]``
     - Attention button, 1 while pressed.
   * - ``i_hp_pwr_fault``
     - in
     - ``logic [7:0]``
     - Power fault, 1 while faulted.
   * - ``o_hp_pwr_en``
     - out
     - ``logic [7:0]``
     - Slot power enable.
   * - ``o_hp_attn_ind``
     - out
     - ``logic [7:0][1:0]``
     - Attention indicator (01 on, 10 blink, 11 off).
   * - ``o_hp_pwr_ind``
     - out
     - ``logic [7:0][1:0]``
     - Power indicator (01 on, 10 blink, 11 off).
   * - ``o_hp_perst_n``
     - out
     - ``logic [7:0]``
     - PERST# of the slot.
   * - ``i_apb_psel`` ... ``i_apb_pstrb``
     - in
     - APB3
     - ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``, ``pwdata[31:0]``,
       ``pstrb[3:0]``.
   * - ``o_apb_prdata``, ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - APB3
     - Read data, ready and error.
   * - ``o_irq``
     - out
     - logic
     - Level interrupt from the register block.

Segment stream
--------------

The transmit PHY interface and every packet path inside the switch carry the
same stream. A beat has four 32-byte segments (``seg_t``). Each segment has
``valid``, ``sop`` (first segment of a packet), ``dllp`` (with ``sop``: the
packet is a DLLP), ``eop`` (last segment), ``last_dw`` (with ``eop``: index of
the last valid DW, 0 to 7) and ``nullify`` (with ``eop``: see below). Byte 0 of
a segment is ``data[7:0]``, and DW *n* is ``data[32n+31:32n]`` with its
byte 0 in the low bits.

These rules hold on every stream:

* The valid segments of a beat form a prefix from segment 0 of the slot's
  segment range.
* A segment belongs to exactly one packet. Every packet starts in a new
  segment, so up to four packets can start in one beat.
* Once a packet has started, every beat that the receiver accepts carries its
  next segments until its end. On a stream with a ready there is never an idle
  beat inside a packet while ready is asserted.
* A beat offered while ready is low may change before it is taken.
* A DLLP takes one segment: bytes 0 to 3 hold its content and bytes 4 and 5
  its CRC, with ``sop``, ``dllp`` and ``eop`` set and ``last_dw`` 1.

Slots of a stack use fixed segment positions:

.. list-table::
   :header-rows: 1

   * - Slot
     - x16 mode
     - 2x8 mode
     - 4x4 mode
     - Replay banks
   * - 0
     - segments 0-3
     - segments 0-1
     - segment 0
     - 0-3 (x16), 0-1 (2x8), 0 (4x4)
   * - 1
     - unused
     - unused
     - segment 1
     - 1
   * - 2
     - unused
     - segments 2-3
     - segment 2
     - 2-3 (2x8), 2 (4x4)
   * - 3
     - unused
     - unused
     - segment 3
     - 3

Stack 0 always runs as x16. ``i_phy_tx_ready[s][k]`` is the ready of slot *k*
of stack *s* and covers that slot's segments only.

Receive stream
--------------

The receive stream from the PHY is packed by DW, as the PHY finds the packets
on the link. A beat (``rx_beat_t``) has 32 DWs (``rx_dw_t``), and DWs 8*n* to
8*n*+7 belong to segment *n* of the slot table above, so a slot takes 32 DWs
per cycle at x16, 16 at x8 and 8 at x4. The stream has no ready, and the data
link layer takes every beat.

.. list-table:: Fields of a receive DW (``rx_dw_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - The DW holds packet data. Idle DWs between packets have it low.
   * - ``tlp``
     - First DW of a TLP frame, the framing DW.
   * - ``dllp``
     - First DW of a DLLP, holding DLLP bytes 0 to 3. Bits 15:0 of the next
       DW hold the DLLP CRC, low byte first, and that DW has ``eop`` set.
   * - ``eop``
     - Last DW of a frame. For a TLP it is the LCRC DW.
   * - ``nullify``
     - Valid with ``eop`` of a TLP. The frame ended with the EDB token.
   * - ``data``
     - The DW, byte 0 in bits 7:0.

A packet can start on any DW of the slot's range, right after the end of the
previous one or after idle DWs, and once started its DWs follow without an
idle DW until its end, across beats. A x16 beat therefore carries up to seven
TLP starts (five-DW frames) or sixteen DLLPs. A DLLP whose first DW is the
last DW of a beat takes its CRC from DW 0 of the next beat.

A link slower than its slot can be handed over at the link rate: the PHY may
then leave whole beats of the slot idle inside a TLP, and the TLP continues at
DW 0 of its next beat. A beat that carries a TLP's DWs carries them up to the
end of the slot's range or up to the TLP's end. The TLP can still start at any
DW, as in 128b/130b framing, and a DLLP is never split by an idle beat.
``kus_dll_rx`` asserts these rules on its input (``doc/dll.rst``). The
cut-through rule of the crossbar (``doc/voq_xbar.rst``) assumes that a TLP
arrives no slower than its link's ``i_pl_speed`` and ``i_pl_width`` allow.

TLP frames
----------

A TLP frame is one framing DW, the TLP (header, payload, and the ECRC digest
when TD is set) and one LCRC DW. On the link the framing DW holds the sequence
number in bits 11:0 and the frame length in DW, framing DW and LCRC DW
included, in bits 26:16 (``frame_dw_t``). The PHY turns the framing DW into the
STP token. The LCRC covers the sequence number (bits 11:0 of the framing DW,
as two bytes with bits 15:12 zero) and the TLP, as in the PCIe base
specification.

Inside the switch the framing DW is ``int_frame_dw_t``: the same length field,
the source port in bits 3:0 and the disposition (``disp_e``) in bits 5:4. The
LCRC DW is reserved and carries zero. The transmitter writes the sequence
number and the LCRC in place.

A frame whose ``eop`` segment has ``nullify`` set is discarded by its receiver.
On the link the transmitter also inverts its LCRC. Inside the switch, on the
stream from the data link layer to the ingress buffer, ``nullify`` at ``eop``
means that the data link layer discarded the TLP (bad LCRC, nullified, or
ended bad by a rewind). Every frame that started on any stream ends with an
``eop``, even when its source link drops. An aborted frame is filled up to the
length in its framing DW before it ends. The one exception is the transmit
stream toward the PHY at DL_Down: the transmitter drops its pipeline, and the
PHY discards a frame it had partly taken.

Unit port lists
---------------

Each unit below is one module. Ports that are not listed do not exist. Timing
numbers are cycles at the core clock.

kus_stack
~~~~~~~~~

Parameters: ``STACK`` (0 to 2), ``KUS_EN_ASPM_L1``, ``RB_BANK_WORDS``. One
per stack. It contains the slots' ``kus_dll_rx``, ``kus_dll_tx`` and
``kus_dlcm`` (each built at the slot's maximum width: 4, 1, 2, 1 segments for
slots 0 to 3), the four replay RAM banks (``RB_BANK_WORDS`` words of 256 bits,
single port), the egress FIFOs (120 segments for slot 0, 34 for slots 1 to 3)
and the re-bifurcation sequencer. Stack 0 builds slot 0 only and ties the
outputs of slots 1 to 3 to zero.

.. code-block:: systemverilog

   input  logic                    i_clk,
   input  logic                    i_chip_rst_n,       // global reset, returns the mode to x16
   input  logic                    i_rst_n,
   output logic                    o_stack_rst_n,      // reset of the stack's ing, route and voq
   // PHY
   input  rx_beat_t                i_phy_rx_beat,      // DW k of slot s is DW 8s + k
   output beat_t                   o_phy_tx_beat,
   input  logic [3:0]              i_phy_tx_ready,
   input  logic [3:0]              i_pl_linkup,
   input  logic [3:0]              i_pl_l1,
   input  logic [3:0]              i_pl_recovered,     // Recovery ended, one-cycle pulse
   output logic [3:0]              o_pl_retrain,
   output logic [3:0]              o_pl_l1_enter,
   output logic [3:0]              o_pl_l1_exit,
   output logic [3:0]              o_pl_link_disable,
   output bif_e                    o_phy_bif_mode,
   output logic                    o_phy_rst_n,
   // controls
   input  csr_dl_t                 i_csr_dl,
   input  csr_stack_t              i_csr_stack,
   input  logic [3:0]              i_link_disable,     // from kus_hpc
   input  link_ctl_t [3:0]         i_link_ctl,         // from kus_cfg
   output bif_e                    o_bif_mode,         // mode in force
   output logic                    o_bif_busy,
   input  logic [15:0]             i_bif_drain_limit,  // quiesce limit, units of 1,024 cycles
   output logic                    o_bif_timeout,      // last sequence reset the stack at the limit
   input  logic                    i_ing_empty,
   input  logic [3:0]              i_port_drained,     // no queued entry for the slot's port anywhere
   input  logic                    i_xbar_idle,        // no crossbar transfer from or to this stack
   // slot state
   output logic [3:0]              o_present,          // slot has a port in the mode in force
   output dl_state_e [3:0]         o_dl_state,
   output logic [3:0]              o_dl_up,            // DL_Active
   output logic [3:0]              o_l1_block,         // do not start TLPs toward the slot
   input  logic [3:0]              i_tx_pending,       // traffic queued for the slot's port
   output logic [3:0]              o_as_nak_send,      // as kus_dlcm, for each slot
   input  logic [3:0]              i_as_nak_rcvd,      // as kus_dlcm, for each slot
   output dl_ev_t [3:0]            o_dl_ev,
   output logic [3:0]              o_rx_overflow,      // receive FIFO lost a row, a pulse
   output logic [3:0][1:0]         o_remote_feature,   // as kus_dlcm, low while the slot is in reset
   // ingress
   output beat_t                   o_ing_beat,
   input  fc_set_t [3:0]           i_fc_alloc,
   input  fc_set_t [3:0]           i_fc_rcvd,
   input  logic [3:0]              i_fc_init_ok,
   // partner credits
   output fc_lim_set_t [3:0]       o_fc_limit,
   output fc_set_t [3:0]           o_fc_adv,           // as kus_dlcm, toward the ingress buffer
   output logic [3:0]              o_fc_limit_valid,
   // egress
   input  logic                    i_eg_valid,
   input  slot_t                   i_eg_slot,
   input  beat_t                   i_eg_beat,
   output logic [3:0][2:0]         o_eg_ret,           // segments popped per slot FIFO
   // UR for NP requests left in an egress FIFO at DL_Down
   output logic                    o_ur_valid,
   output port_t                   o_ur_port,
   output tlp_hdr_t                o_ur_hdr,
   input  logic                    i_ur_ready

``o_ing_beat`` carries the slots' received TLP frames in the slots' segment
positions, delayed equally for every slot. DLLPs never appear on it.
``o_eg_ret`` returns the FIFO space that the crossbar consumed: after reset
the crossbar owns 120 segments of slot 0 and 34 of each other slot.

kus_dll_rx
~~~~~~~~~~

Parameters: ``WIDTH`` (segments: 4, 2 or 1), ``FIFO_WORDS`` (receive FIFO
rows per bank, 64). ``DWS`` is ``8 * WIDTH``, ``CNT_W`` is ``$clog2(DWS / 2 +
1)`` and ``LEVEL_W`` is ``$clog2(FIFO_WORDS * DWS + 1)``.

.. code-block:: systemverilog

   input  logic                    i_clk,
   input  logic                    i_rst_n,
   input  logic [2:0]              i_lanes,            // active segments: 1, 2 or 4
   input  rx_dw_t [DWS-1:0]        i_phy_rx,           // packed by DW
   input  logic                    i_pl_linkup,
   input  logic                    i_rx_open,          // from kus_dlcm: own InitFC1 set sent
   input  logic                    i_purge,            // from kus_dlcm: DL_Down purge
   input  logic [15:0]             i_acknak_limit,
   input  seq_t                    i_nts,              // NEXT_TRANSMIT_SEQ from kus_dll_tx
   output seg_t [WIDTH-1:0]        o_tlp,              // TLP frames toward the ingress buffer
   output logic                    o_tlp_rcvd,         // o_tlp ends a good TLP
   // DLLPs of one beat, combined
   output logic                    o_rcvd_acknak_valid,
   output logic                    o_rcvd_acknak_nak,
   output seq_t                    o_rcvd_acknak_seq,  // new ACKD_SEQ
   output logic [CNT_W-1:0]        o_rcvd_oor_count,   // Acks and Naks out of range
   output logic                    o_rcvd_oor_nak,     // the first of them
   output seq_t                    o_rcvd_oor_seq,
   output logic [FC_KINDS-1:0][NUM_CLS-1:0] o_rcvd_fc_valid,
   output dllp_t [FC_KINDS-1:0][NUM_CLS-1:0] o_rcvd_fc, // newest of each kind and class
   output logic                    o_rcvd_fc_live,     // the beat counts from FC_INIT2 on
   output logic                    o_rcvd_feature_valid,
   output dllp_t                   o_rcvd_feature,
   output logic [PM_KINDS-1:0]     o_rcvd_pm_valid,
   // Ack and Nak requests toward kus_dll_tx
   output logic                    o_acknak_req,       // held until o_acknak_sent
   output logic                    o_acknak_nak,
   output seq_t                    o_acknak_seq,       // may advance while held
   input  logic                    i_acknak_sent,
   output logic [LEVEL_W-1:0]      o_fifo_level,       // DWs held in the receive FIFO
   output logic                    o_ev_bad_tlp,
   output logic                    o_ev_bad_dllp,
   output logic                    o_ev_fifo_overflow  // receive FIFO lost a row, a pulse

kus_dll_tx
~~~~~~~~~~

Parameters: ``WIDTH``, ``RB_BANK_WORDS``. ``RB_ADDR_W`` is
``$clog2(RB_BANK_WORDS)`` and ``OOR_W`` is ``$clog2(4 * WIDTH + 1)``. Replay lane *j* of the slot is wired by
``kus_stack`` to the bank of the slot's segment *j* in the mode in force.
Read data arrive one cycle after a read.

.. code-block:: systemverilog

   input  logic                          i_clk,
   input  logic                          i_rst_n,
   input  logic [2:0]                    i_lanes,
   input  seg_t [WIDTH-1:0]              i_tlp,        // from the egress FIFO, internal framing
   input  logic                          i_tlp_valid,
   output logic                          o_tlp_ready,
   output seg_t [WIDTH-1:0]              o_phy_tx,
   input  logic                          i_phy_tx_ready,
   input  logic                          i_retrain_busy, // retrain held by the stack, or L1
   input  logic                          i_tlp_enable,
   input  logic                          i_purge,
   input  logic [15:0]                   i_replay_limit,
   input  logic                          i_acknak_req,
   input  logic                          i_acknak_nak,
   input  seq_t                          i_acknak_seq,
   output logic                          o_acknak_sent,
   input  logic                          i_rcvd_acknak_valid, // combined by kus_dll_rx
   input  logic                          i_rcvd_acknak_nak,
   input  seq_t                          i_rcvd_acknak_seq,
   input  logic [OOR_W-1:0]              i_rcvd_oor_count,
   input  logic                          i_rcvd_oor_nak,
   input  seq_t                          i_rcvd_oor_seq,
   output seq_t                          o_nts,        // NEXT_TRANSMIT_SEQ
   input  logic                          i_fc_req,     // FC DLLP from kus_dlcm, held until sent
   input  logic                          i_fc_urgent,
   input  dllp_t                         i_fc_dllp,
   output logic                          o_fc_sent,
   input  logic                          i_pm_req,     // PM or feature DLLP, held until sent
   input  dllp_t                         i_pm_dllp,
   output logic                          o_pm_sent,    // the DLLP left on o_phy_tx
   output logic [WIDTH-1:0]              o_rb_en,
   output logic [WIDTH-1:0]              o_rb_we,
   output logic [WIDTH-1:0][RB_ADDR_W-1:0] o_rb_addr,
   output logic [WIDTH-1:0][SEG_BITS-1:0] o_rb_wdata,
   input  logic [WIDTH-1:0][SEG_BITS-1:0] i_rb_rdata,
   output logic                          o_retrain,    // REPLAY_NUM rolled over
   output logic                          o_idle,       // nothing unacknowledged, no TLP queued or in progress
   output logic                          o_ev_replay,
   output logic                          o_ev_replay_timeout,
   output logic                          o_ev_replay_rollover,
   output logic                          o_ev_nak_rcvd,
   output logic                          o_ev_nak_sent,
   output logic                          o_ev_oor,
   output logic                          o_ev_oor_is_nak,
   output seq_t                          o_ev_oor_seq,
   output logic [DLLP_CNT_W-1:0]         o_ev_oor_count  // out of range in the beat

A frame whose ``eop`` segment arrives with ``nullify`` set is sent with its
LCRC inverted and the nullify marker set, and its sequence number and replay
space are returned.

kus_dlcm
~~~~~~~~

Parameters: ``KUS_EN_ASPM_L1``, ``UPSTREAM`` (1 for port 0).

.. code-block:: systemverilog

   input  logic                    i_clk,
   input  logic                    i_rst_n,
   input  logic                    i_pl_linkup,
   input  logic                    i_pl_l1,
   input  logic [FC_KINDS-1:0][NUM_CLS-1:0] i_rcvd_fc_valid, // combined by kus_dll_rx
   input  dllp_t [FC_KINDS-1:0][NUM_CLS-1:0] i_rcvd_fc,
   input  logic                    i_rcvd_fc_live,      // the beat counts from FC_INIT2 on
   input  logic                    i_rcvd_feature_valid,
   input  dllp_t                   i_rcvd_feature,
   input  logic [PM_KINDS-1:0]     i_rcvd_pm_valid,
   input  logic                    i_rcvd_tlp,          // good TLP received, from kus_dll_rx
   input  csr_dl_t                 i_csr_dl,
   input  link_ctl_t               i_link_ctl,
   output dl_state_e               o_dl_state,
   output logic                    o_dl_up,
   output logic                    o_tlp_enable,
   output logic                    o_rx_open,           // own InitFC1 set sent, or later
   output logic                    o_purge,
   input  fc_set_t                 i_fc_alloc,          // credits allocated, cumulative
   input  fc_set_t                 i_fc_rcvd,           // credits received, cumulative
   input  logic                    i_fc_init_ok,
   input  logic                    i_rx_backlog,        // receive FIFO holds more than one beat
   output fc_lim_set_t             o_fc_limit,          // partner's credit limit
   output fc_set_t                 o_fc_adv,            // limit advertised, in ingress counters
   output logic                    o_fc_limit_valid,
   output logic                    o_fc_req,
   output logic                    o_fc_urgent,
   output dllp_t                   o_fc_dllp,
   input  logic                    i_fc_sent,
   output logic                    o_pm_req,
   output dllp_t                   o_pm_dllp,
   input  logic                    i_pm_sent,
   input  logic                    i_tx_pending,
   input  logic                    i_tx_idle,
   output logic                    o_pl_l1_enter,
   output logic                    o_pl_l1_exit,
   output logic                    o_l1_block,
   output logic                    o_as_nak_send,       // pulse: partner's ASPM L1 request refused
   input  logic                    i_as_nak_rcvd,       // pulse: PM_Active_State_Nak for this port
   output logic                    o_ev_dl_protocol,
   output logic                    o_ev_dl_down,
   output logic [1:0]              o_remote_feature    // partner's Data_Link_Feature seen, its Scaled FC bit

``i_fc_alloc`` and ``i_fc_rcvd`` are exact counts in credits. The ingress
buffer sets ``i_fc_alloc`` to the port's share less the credits still held by
its earlier TLPs while ``o_dl_up`` is low, so the InitFC1 values are
``i_fc_alloc`` as sampled on entry to DL_Init. ``o_fc_limit`` is the partner's
limit in credits, unscaled, and ``o_fc_limit_valid`` is high from FC_INIT2 on.
``o_fc_adv`` is the limit given to the partner, in the counters of
``i_fc_alloc`` and ``i_fc_rcvd``, and the ingress buffer checks every received
TLP against it.
The crossbar resets its consumed counters while it is low. ``kus_stack_slot``
drives ``i_rx_backlog`` from a register that compares the slot's receive FIFO
level with one beat of the active lanes, and the header credits of
``i_fc_alloc`` are held while it is high (``doc/dll.rst``, Receive FIFO size).

kus_ing
~~~~~~~

Parameters: ``NUM_SLOTS`` (1 or 4), ``HDR_ENTRIES``, ``DATA_CELLS``. One per
stack, reset by ``o_stack_rst_n`` of its stack. Cell *c* is in bank
``c[1:0]``.

.. code-block:: systemverilog

   input  logic                          i_clk,
   input  logic                          i_rst_n,
   input  bif_e                          i_mode,
   input  csr_stack_t                    i_csr_stack,
   input  beat_t                         i_beat,          // from kus_stack
   input  logic [3:0]                    i_slot_up,       // DL_Active per slot
   // route queue
   output logic                          o_rq_valid,
   output rq_entry_t                     o_rq,
   input  logic                          i_rq_ready,
   // TLP in progress per slot
   output logic [3:0]                    o_rx_busy,
   output hid_t [3:0]                    o_rx_hid,
   output logic [3:0][4:0]               o_rx_cells,      // payload cells written so far
   output cell_t [3:0][MAX_TLP_CELLS-1:0] o_rx_cellmap,   // cell map of the TLP in progress
   output logic [3:0]                    o_rx_end,        // the TLP in progress ended
   output logic [3:0]                    o_rx_end_bad,
   // bad TLPs already in the route queue, one per cycle
   output logic                          o_bad_valid,
   output hid_t                          o_bad_hid,
   // reads for the crossbar, data two cycles after the request
   input  logic                          i_hdr_rd_en,
   input  hid_t                          i_hdr_rd_hid,
   output hdr_entry_t                    o_hdr_rd_data,
   input  logic [3:0]                    i_cell_rd_en,
   input  cell_t [3:0]                   i_cell_rd_cell,  // lane b reads bank b
   output logic [3:0][SEG_BITS-1:0]      o_cell_rd_data,
   // release from kus_voq
   input  logic                          i_free_valid,
   input  hid_t                          i_free_hid,
   // credits toward kus_dlcm
   output fc_set_t [3:0]                 o_fc_alloc,
   output fc_set_t [3:0]                 o_fc_rcvd,
   output logic [3:0]                    o_fc_init_ok,
   input  fc_set_t [3:0]                 i_fc_adv,        // limit advertised, from kus_dlcm
   output logic                          o_empty,
   output tl_ev_t [3:0]                  o_tl_ev          // rx_overflow and malformed

A header entry and its cells are freed only by ``i_free_valid``. The cell map
in a header entry is complete once its TLP has ended. While the TLP is in
progress the crossbar takes its cell numbers from ``o_rx_cellmap``.
``o_rx_end`` pulses in the cycle after the TLP's last segment is written, and
``o_rx_end_bad`` with it when the TLP is bad. A TLP that ends bad after it
entered the route queue is also reported once on ``o_bad_valid``.

kus_route
~~~~~~~~~

Parameters: ``STACK``, ``KUS_EN_ACS``. One per stack.

.. code-block:: systemverilog

   input  logic                          i_clk,
   input  logic                          i_rst_n,
   input  logic                          i_rq_valid,
   input  rq_entry_t                     i_rq,
   output logic                          o_rq_ready,
   input  rt_snapshot_t                  i_snapshot,
   input  port_state_t [NUM_DESTS-1:0]   i_port_state,
   output logic                          o_dec_valid,
   output rt_dec_t                       o_dec,
   input  logic                          i_dec_ready,
   output tl_ev_t [3:0]                  o_tl_ev          // unexpected_cpl, ur, acs_violation

A decision with ``drop`` set names a TLP that leaves no copy (a posted
request or completion toward a port that cannot send, a posted request that
no bridge claims, an unexpected completion). A decision with ``bcast`` set is
copied to every downstream port that is up. NP requests that are answered by
the switch go to ``LOCAL_PORT`` with ``disp`` ``DISP_UR`` or ``DISP_CA``, and
configuration requests and messages for the switch with ``DISP_LOCAL``.

kus_voq
~~~~~~~

Parameters: ``NUM_SLOTS`` (4, or 1 for the upstream stack and the local
port), ``HDR_ENTRIES``, ``LOCAL`` (1 for the local port's instance). Its
head and transfer ports toward ``kus_xbar`` are listed in ``doc/voq_xbar.rst``.

.. code-block:: systemverilog

   input  logic                          i_clk,
   input  logic                          i_rst_n,
   input  logic                          i_dec_valid,
   input  rt_dec_t                       i_dec,
   output logic                          o_dec_ready,
   input  logic                          i_bad_valid,
   input  hid_t                          i_bad_hid,
   input  port_state_t [NUM_DESTS-1:0]   i_port_state,
   output logic                          o_free_valid,
   output hid_t                          o_free_hid,
   output logic [NUM_DESTS-1:0]          o_dest_empty,
   output logic [NUM_DESTS-1:0]          o_dest_flush

kus_xbar
~~~~~~~~

Parameters: ``KUS_EN_CUT_THROUGH``, ``LOC_FIFO_SEGS`` (32, the local sink's
FIFO). Sources 0 to 2 are the stacks, source 3 the local port. Sinks 0 to 2
are the stacks, sink 3 the local port.

.. code-block:: systemverilog

   input  logic                                   i_clk,
   input  logic                                   i_rst_n,
   input  logic [2:0]                             i_stack_rst_n,
   // ingress buffer reads, stacks 0 to 2
   output logic [2:0]                             o_hdr_rd_en,
   output hid_t [2:0]                             o_hdr_rd_hid,
   input  hdr_entry_t [2:0]                       i_hdr_rd_data,
   output logic [2:0][3:0]                        o_cell_rd_en,
   output cell_t [2:0][3:0]                       o_cell_rd_cell,
   input  logic [2:0][3:0][SEG_BITS-1:0]          i_cell_rd_data,
   input  logic [2:0][3:0]                        i_rx_busy,
   input  hid_t [2:0][3:0]                        i_rx_hid,
   input  logic [2:0][3:0][4:0]                   i_rx_cells,
   input  cell_t [2:0][3:0][MAX_TLP_CELLS-1:0]    i_rx_cellmap,
   input  logic [2:0][3:0]                        i_rx_end,
   input  logic [2:0][3:0]                        i_rx_end_bad,
   // local buffer reads
   output logic                                   o_lhdr_rd_en,
   output hid_t                                   o_lhdr_rd_hid,
   input  hdr_entry_t                             i_lhdr_rd_data,
   // egress stacks
   output logic [2:0]                             o_eg_valid,
   output slot_t [2:0]                            o_eg_slot,
   output beat_t [2:0]                            o_eg_beat,
   input  logic [2:0][3:0][2:0]                   i_eg_ret,
   // local sink
   output logic                                   o_loc_valid,
   output beat_t                                  o_loc_beat,
   input  logic [2:0]                             i_loc_ret,
   // credits, state and controls
   input  fc_lim_set_t [NUM_PORTS-1:0]            i_fc_limit,
   input  logic [NUM_PORTS-1:0]                   i_fc_limit_valid,
   input  port_state_t [NUM_DESTS-1:0]            i_port_state,
   input  logic [NUM_DESTS-1:0][7:0]              i_weight,
   input  csr_dl_t                                i_csr_dl,
   input  bif_e [2:0]                             i_bif_mode,
   input  logic [NUM_PORTS-1:0][2:0]              i_pl_speed,       // for the cut-through rule
   input  logic [NUM_PORTS-1:0][4:0]              i_pl_width,
   output logic [2:0]                             o_stack_idle

The head and transfer ports between each ``kus_voq`` and ``kus_xbar`` are
listed in ``doc/voq_xbar.rst``, with their types in ``rtl/xbar/kus_xbar_pkg.sv``.

kus_cfg
~~~~~~~

Parameters: ``KUS_EN_ACS``, ``KUS_EN_ASPM_L1`` (ASPM Support in Link
Capabilities). The local port's buffer of outgoing TLPs sits here.
A local TLP carries at most one payload DW, held in the ``digest`` field of its
``hdr_entry_t`` with TD clear.

.. code-block:: systemverilog

   input  logic                                   i_clk,
   input  logic                                   i_rst_n,
   // local sink
   input  logic                                   i_loc_valid,
   input  beat_t                                  i_loc_beat,
   output logic [2:0]                             o_loc_ret,
   // UR requests drained from egress FIFOs, one channel per stack
   input  logic [2:0]                             i_ur_valid,
   input  port_t [2:0]                            i_ur_port,
   input  tlp_hdr_t [2:0]                         i_ur_hdr,
   output logic [2:0]                             o_ur_ready,
   // local source
   output logic                                   o_ldec_valid,
   output rt_dec_t                                o_ldec,
   input  logic                                   i_ldec_ready,
   input  logic                                   i_lhdr_rd_en,
   input  hid_t                                   i_lhdr_rd_hid,
   output hdr_entry_t                             o_lhdr_rd_data,   // two cycles after the request
   input  logic                                   i_lfree_valid,
   input  hid_t                                   i_lfree_hid,
   // routing state
   output rt_snapshot_t                           o_snapshot,
   input  bif_e [2:0]                             i_bif_mode,
   input  logic [2:0]                             i_stack_busy,     // o_bif_busy of each stack
   input  logic [2:0]                             i_stack_rst_n,    // o_stack_rst_n of each stack
   input  logic                                   i_acs_global_en,
   input  logic                                   i_scaled_fc_en,   // csr_dl_t.scaled_fc_en
   // links and slots
   input  logic [NUM_PORTS-1:0]                   i_dl_up,
   input  logic [NUM_PORTS-1:0][1:0]              i_dl_feature,     // o_remote_feature of each port
   input  logic [NUM_PORTS-1:0][2:0]              i_pl_speed,
   input  logic [NUM_PORTS-1:0][4:0]              i_pl_width,
   input  logic [NUM_PORTS-1:0]                   i_pl_linkup,
   input  logic [NUM_PORTS-1:0]                   i_pl_recovered,
   output link_ctl_t [NUM_PORTS-1:0]              o_link_ctl,
   output slot_ctl_t [NUM_DS_PORTS-1:0]           o_slot_ctl,
   input  slot_sts_t [NUM_DS_PORTS-1:0]           i_slot_sts,
   input  dl_ev_t [NUM_PORTS-1:0]                 i_dl_ev,
   input  tl_ev_t [NUM_PORTS-1:0]                 i_tl_ev,
   input  logic [NUM_DS_PORTS-1:0]                i_surprise_down,  // from kus_hpc, pulses
   output logic [NUM_DS_PORTS-1:0]                o_sec_bus_reset,
   input  logic [NUM_PORTS-1:0]                   i_as_nak_send,    // o_as_nak_send of each port
   output logic [NUM_PORTS-1:0]                   o_as_nak_rcvd     // to i_as_nak_rcvd of each port

kus_hpc
~~~~~~~

.. code-block:: systemverilog

   input  logic                                   i_clk,
   input  logic                                   i_rst_n,
   input  logic [7:0]                             i_hp_present,
   input  logic [7:0]                             i_hp_attn_btn,
   input  logic [7:0]                             i_hp_pwr_fault,
   output logic [7:0]                             o_hp_pwr_en,
   output logic [7:0][1:0]                        o_hp_attn_ind,
   output logic [7:0][1:0]                        o_hp_pwr_ind,
   output logic [7:0]                             o_hp_perst_n,
   input  slot_ctl_t [7:0]                        i_slot_ctl,
   output slot_sts_t [7:0]                        o_slot_sts,
   input  link_ctl_t [NUM_PORTS-1:0]              i_link_ctl,
   input  logic [7:0]                             i_sec_bus_reset,
   input  logic [NUM_PORTS-1:0]                   i_present,        // port exists in the mode in force
   input  logic [NUM_PORTS-1:0]                   i_dl_up,
   input  logic [NUM_PORTS-1:0]                   i_l1_block,
   input  logic                                   i_up_hot_reset,   // hot reset received on port 0
   input  logic [2:0]                             i_stack_busy,     // o_bif_busy of each stack
   input  logic [2:0]                             i_stack_rst_n,    // o_stack_rst_n of each stack
   input  dl_ev_t [NUM_PORTS-1:0]                 i_dl_ev,
   input  tl_ev_t [NUM_PORTS-1:0]                 i_tl_ev,
   input  logic [7:0]                             i_dpc_trigger,    // from kus_csr, pulses
   input  logic [7:0]                             i_dpc_release,
   input  logic [7:0]                             i_dpc_presence_en,
   input  logic [7:0]                             i_dpc_uncor_en,
   output logic [7:0]                             o_surprise_down,  // pulse, DL_Down not caused by the switch
   output logic [7:0]                             o_contained,
   output logic [7:0][1:0]                        o_dpc_reason,
   output logic [NUM_PORTS-1:0]                   o_link_disable,
   output logic [NUM_PORTS-1:0]                   o_pl_hot_reset,
   output port_state_t [NUM_DESTS-1:0]            o_port_state,
   output logic                                   o_switch_rst_n    // everything but sticky state and APB

While ``i_stack_busy`` of a stack is set, ``o_port_state`` shows the stack's
ports down and flushing from the next cycle, and their DL_Down is no surprise
down. While ``i_stack_rst_n`` is low, containment of the stack's ports is
cleared and no trigger contains them.

kus_hpc_route
~~~~~~~~~~~~~

It sits between ``kus_hpc`` and the three ``kus_route`` instances.

.. code-block:: systemverilog

   input  logic                                   i_clk,
   input  logic                                   i_rst_n,
   input  port_state_t [NUM_DESTS-1:0]            i_port_state,     // from kus_hpc
   input  logic [NUM_STACKS-1:0][NUM_DESTS-1:0]   i_dest_flush,     // o_dest_flush of each stack's kus_voq
   output port_state_t [NUM_DESTS-1:0]            o_route_state     // to kus_route

``o_route_state`` equals ``i_port_state`` except that ``dl_up`` of a port
rises only once every stack queue has left flush mode for it. A queue's
``o_dest_flush`` follows the port state two cycles late, so ``dl_up`` rises in
the cycle after one in which the port was up in that cycle and the one before
and no stack queue showed ``o_dest_flush``. A stack in reset shows flush mode
for every port, which holds back only ports that are not open yet. ``dl_up``
falls in the same cycle as ``i_port_state``. Routing therefore
answers a request for a port that has just come up as unsupported until its
queues take decisions for it again, and never sends a decision to a queue that
would flush it.

kus_csr
~~~~~~~

Parameters: ``KUS_EN_ACS``, ``KUS_EN_ASPM_L1``, ``KUS_EN_CUT_THROUGH`` (read
back in the ``BUILD`` register).

.. code-block:: systemverilog

   input  logic                                   i_clk,
   input  logic                                   i_rst_n,
   input  logic                                   i_switch_rst_n,   // o_switch_rst_n of kus_hpc
   input  logic                                   i_psel,
   input  logic                                   i_penable,
   input  logic                                   i_pwrite,
   input  logic [15:0]                            i_paddr,
   input  logic [31:0]                            i_pwdata,
   input  logic [3:0]                             i_pstrb,
   output logic [31:0]                            o_prdata,
   output logic                                   o_pready,
   output logic                                   o_pslverr,
   output csr_dl_t                                o_csr_dl,
   output csr_stack_t [2:0]                       o_csr_stack,
   output logic [NUM_DESTS-1:0][7:0]              o_weight,
   output logic                                   o_acs_global_en,
   output logic [7:0]                             o_dpc_trigger,
   output logic [7:0]                             o_dpc_release,
   output logic [7:0]                             o_dpc_presence_en,
   output logic [7:0]                             o_dpc_uncor_en,
   output logic [15:0]                            o_bif_drain_limit,
   input  bif_e [2:0]                             i_bif_mode,
   input  logic [2:0]                             i_bif_busy,
   input  logic [2:0]                             i_bif_timeout,
   input  logic [7:0]                             i_contained,
   input  logic [7:0][1:0]                        i_dpc_reason,
   input  logic [7:0]                             i_surprise_down,
   input  dl_ev_t [NUM_PORTS-1:0]                 i_dl_ev,
   input  tl_ev_t [NUM_PORTS-1:0]                 i_tl_ev,
   input  logic [NUM_PORTS-1:0]                   i_rx_overflow,  // registered at the top
   output logic                                   o_irq

``o_csr_stack[s].bif_apply`` is a one-cycle pulse. ``kus_csr`` refuses a
credit split whose worst case exceeds 1984 cells or whose headers exceed 704,
so ``o_csr_stack`` only ever carries an accepted split. It refuses every
apply while ``i_switch_rst_n`` is low, because the sequencers are held in
that reset and would drop the pulse.
