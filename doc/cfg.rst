Configuration and local port
============================

``kus_cfg`` holds the nine virtual PCI-to-PCI bridges and runs the local port
(port 9), through which the switch answers requests and sends its own TLPs.
The register map of the bridges is given in ``config_space.rst``. This page
describes how the block works and what you see at its ports.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Sub-module
     - Function
   * - ``kus_cfg_bridge``
     - Registers of one bridge, its routing state, link and slot controls,
       hot-plug interrupt condition and error reporting enables.
   * - ``kus_cfg_sink``
     - Takes frames from the crossbar and keeps one record per frame.
   * - ``kus_cfg_exec``
     - Picks one job per cycle, executes configuration requests on the
       bridges and builds every local TLP.
   * - ``kus_cfg_msg``
     - Holds the requests for messages that the switch makes itself.
   * - ``kus_cfg_lbuf``
     - Local buffer of 64 header entries and the queue of local decisions.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Parameter
     - Default
     - Effect
   * - ``KUS_EN_ACS``
     - 1
     - Builds the ACS capability of the downstream bridges and exports its
       controls.
   * - ``KUS_EN_ASPM_L1``
     - 1
     - ASPM Support reads 10b and ASPM Control is writable. With 0, both
       read 0.

Bridges
-------

Bridge 0 is always present. Downstream bridge *p* is present while its slot
exists in the bifurcation mode of its stack (``i_bif_mode``), and it is held
in reset while absent, so it returns with reset values. It is also held in
reset while its stack is in the reset step of a re-bifurcation
(``i_stack_rst_n`` low), so every bridge of the stack leaves the sequence
with reset values. While Secondary Bus
Reset of bridge 0 is set, every downstream bridge is held in reset and every
bit of ``o_sec_bus_reset`` is set. Bridge 0 captures its Bus and Device Number
from every Type 0 configuration write that it completes, and the completion
of that write already carries the new ID. Downstream bridge *p* has the ID
{Secondary Bus Number of bridge 0, *p* - 1, 0}.

The routing state (``o_snapshot``) is registered. It changes one cycle after
the bridge registers change, so all fields touched by one write change in the
same cycle. Its contents differ from the raw registers as follows:

* ``present`` is the presence of the bridge in its stack's mode. A bridge held
  in reset by bridge 0's Secondary Bus Reset stays present, so routing sees
  its reset values (bus numbers 0, windows closed) and configuration reads
  of it return them.
* ``mem_en``, ``io_en`` and ``bus_master`` read 0 while the bridge is in
  D3hot.
* The window limits hold their all-ones low bits: {I/O Limit Upper 16 Bits,
  I/O Limit[15:12], 0xFFF}, {Memory Limit[31:20], 0xFFFFF} and {Upper 32
  Bits, Prefetchable Limit[31:20], 0xFFFFF}.
* ``pri_bus`` of bridge 0 is the bus number that bridge 0 captured, not its
  Primary Bus Number register.
* The ACS bits are ACS Control AND ``i_acs_global_en``, and 0 on bridge 0 and
  without ``KUS_EN_ACS``.
* ``serr_en`` is SERR# Enable of Bridge Control, which decides whether routing
  forwards error messages from a downstream port.

``o_link_ctl`` carries Link Disable (downstream only), a one-cycle Retrain
pulse for each write of 1 to Retrain Link (downstream only), ASPM L1 enable
and D3hot. ``o_slot_ctl`` carries the indicator and power controls of Slot
Control and a one-cycle ``written`` pulse for each configuration write that
enables byte 0 or 1 of Slot Control.

Local sink
----------

The crossbar owns 32 segments of the sink after reset. The sink keeps a
record (header, first payload DW, disposition and source port) for each frame
that starts. Segments other than a frame's first are returned on
``o_loc_ret`` two cycles after they arrive, and the first segment is
returned when its record has been taken for execution, so at most 32 records are ever
held. The records sit in four banks of eight, written in arrival order up to
four per cycle. A frame whose last segment arrives with ``nullify`` set is
discarded without being executed.

Executor
--------

Each cycle the executor picks, in round robin, one job among the oldest sink
record, the three UR channels (``i_ur_valid``) and the message sources. A job
that produces a TLP takes a local buffer entry when it is picked and waits
while none is free. The routing decode of a job is taken from the snapshot in
the cycle that it is picked: the bridge that a configuration request targets
and whether it exists, and the port that a UR completion goes to. The job then
goes through three stages: decode, bridge access and TLP build. The TLP header
is built and registered in the bridge access stage, with the Message Address,
Message Data and Slot Power Limit of the bridge sampled there, and it is
written to the local buffer in the next cycle together with the register DW
of a read. A configuration write holds back further sink records for six
cycles, so the next request sees the write in the bridges and in the
snapshot.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Job
     - Result
   * - Configuration request for an existing bridge, function 0
     - Read: CplD with the register DW. Write: Cpl. Status SC, Byte Count 4,
       Lower Address 0, Completer ID of the target bridge.
   * - Configuration request for a missing function, device or bridge
     - Cpl with UR, no logging.
   * - Non-posted request with ``DISP_UR`` or ``DISP_CA``
     - Cpl with UR or CA and Completer ID of the bridge of the source port.
   * - Request on a UR channel
     - Cpl with UR. The completion goes to the downstream port whose bus
       range holds the Requester bus, or to port 0, with that port's bridge
       as completer. When the Requester bus lies inside bridge 0's bus range
       but no downstream bridge holds it, as during bridge 0's Secondary Bus
       Reset, no completion is made and the job releases its local buffer
       entry.
   * - PME_Turn_Off from port 0
     - Starts PME_TO_Ack gathering (below).
   * - PME_TO_Ack from a downstream port
     - Counts for the gathering, discarded otherwise.
   * - Set_Slot_Power_Limit from port 0
     - Loads the Captured Slot Power Limit of bridge 0.
   * - ERR_COR, ERR_NONFATAL, ERR_FATAL from downstream port *p*
     - Routing sends them here only while SERR# Enable of Bridge Control is
       clear in bridge *p* or bridge 0, and they are discarded.
       ERR_NONFATAL and ERR_FATAL set Received System Error of bridge *p*,
       here or, for one that routing forwarded to port 0, from
       ``i_tl_ev[p].sys_err_msg``.
   * - Vendor_Defined Type 0 message
     - Discarded, and counted as an unsupported request of the source
       bridge.
   * - ID-routed message from port 0 for a missing function, device or
       bridge
     - Discarded, and counted as an unsupported request of bridge 0.
   * - PM_Active_State_Nak (Local) from port *p*
     - Pulses ``o_as_nak_rcvd[p]``, which ends a pending ASPM L1 request of
       that port. Only port 0 ever makes such a request.
   * - Any other message
     - Discarded.

A Type 0 configuration request whose bus equals bridge 0's Secondary Bus
Number, while that number is not 0, is taken as a converted Type 1 request
for the internal bus, and any other Type 0 request as a request for bridge 0.
A Type 1 request that arrives unconverted is taken for the internal bus.

Completions copy the Requester ID, Tag (with its two extension bits), TC and
attributes of the request.

Messages of the switch
----------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - TLP
     - When and how
   * - MSI (MWr, one DW)
     - On each rise of a downstream bridge's hot-plug interrupt condition
       while its MSI Enable and Bus Master Enable and bridge 0's Bus Master
       Enable are set. 3-DW header when the upper address is 0. Sent to
       port 0.
   * - Set_Slot_Power_Limit
     - 4 cycles after a present downstream port's ``i_dl_up`` rises, if it
       is still up, and after each write to Slot Capabilities while it is
       up. Sent to that port. The local port's queue for the port leaves
       flush mode 4 cycles after ``i_dl_up`` rises and would discard the
       message before. The message still leaves ahead of every completion
       to the card's first requests.
   * - PME_TO_Ack
     - Once per gathering, when each downstream port that was up when the
       gathering started has sent PME_TO_Ack or gone down. Sent to port 0
       from bridge 0's ID.
   * - ERR_COR, ERR_NONFATAL, ERR_FATAL
     - From the bridge of the port where the event was reported, when that
       bridge's enables allow it. Errors of one class from one bridge are
       coalesced from the event until the message's buffer entry is freed.
   * - PM_Active_State_Nak
     - For each pulse of ``i_as_nak_send[p]`` from a downstream port, which
       refused its partner's PM_Active_State_Request_L1. Message code 0x14,
       Local routing, no data, Requester ID of bridge *p*. Sent to port *p*.
       Pulses that arrive while the message waits are coalesced.

The error classes of the events are: correctable for ``bad_tlp``,
``bad_dllp``, ``replay_timeout`` and ``replay_rollover``; fatal for
``oor_acknak``, ``dl_protocol``, ``rx_overflow``, ``malformed`` and a
surprise down (``i_surprise_down``); non-fatal for ``unexpected_cpl`` and
``acs_violation``; unsupported request for ``ur``. An unsupported request
sets Unsupported Request Detected and Non-Fatal Error Detected.
``acs_violation`` also sets Signaled Target Abort of a downstream bridge.

Gathering starts when the local copy of a PME_Turn_Off arrives, or at the
first PME_TO_Ack when no copy has arrived, so it works whether or not the
queues deliver the copy. A PME_Turn_Off that arrives while gathering is
ignored, so a port that has already answered is not waited for again. A
present downstream port counts as up while ``i_dl_up`` is set and its stack
is not re-bifurcating (``i_stack_busy`` clear).

Local buffer
------------

The local buffer holds 64 entries, so the local port's queues must accept
``hid`` 0 to 63. Each entry holds a header and at most one payload DW, which
``o_lhdr_rd_data`` returns in the ``digest`` field with ``pay_dw`` 1 (0 for
TLPs without data) two cycles after ``i_lhdr_rd_en``. The ``cells`` field is
0. An entry is allocated when its job is picked and is free again after
``i_lfree_valid`` names it. Each built TLP pushes one decision on
``o_ldec``, with ``slot`` 0, ``disp`` ``DISP_FWD``, ``segs`` 1 and
``data_cr`` 0 or 1. ``dest`` is port 0 for MSIs, PME_TO_Ack and error
messages, the port of the request for completions, and the downstream port for
Set_Slot_Power_Limit and PM_Active_State_Nak. The decision queue holds one decision per entry and
never fills. It feeds ``o_ldec`` through a skid buffer, whose registered ready
keeps ``i_ldec_ready`` off the queue's write path. A decision appears on
``o_ldec`` two cycles after it is pushed, at the earliest.

The message sources present one request at a time to the executor, and load
the next only once the previous one is taken, so at most one message enters
the executor every two cycles.

Limits
------

* ``i_ur_port`` is not used, as the UR completion is routed by Requester ID.
* With no downstream port up, PME_Turn_Off gets no PME_TO_Ack unless its
  local copy arrives.
