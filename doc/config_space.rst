Configuration space
===================

The switch appears to the host as one virtual PCI-to-PCI bridge per port,
each with a Type 1 header, Power Management, MSI and PCI Express
capabilities, and a Data Link Feature extended capability. The downstream
bridges also carry slot registers, and ACS when the build has KUS_EN_ACS set.
Every bridge is function 0 and reports itself as a single-function device.

Topology
--------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Port
     - Bus, device
     - Reached by
   * - 0
     - upstream link, any device
     - A Type 0 configuration request received on port 0 for function 0.
       Functions 1 to 255 do not exist.
   * - 1 to 8
     - internal bus, device port-1
     - A Type 1 configuration request received on port 0 whose bus equals
       the Secondary Bus Number of bridge 0, for device 0 to 7 and
       function 0.

The internal bus is the secondary bus of bridge 0. Port 1 is device 0 and
port 8 is device 7 on it. A bridge exists only while its port exists in the
bifurcation mode in force, so slots that the mode leaves unused have no
bridge: in x16 mode only ports 1 and 5 exist, in 2x8 mode ports 1, 3, 5 and 7
(with the mode of each stack deciding its own four).

A configuration request for a function that does not exist (an absent
bridge, devices 8 to 31 of the internal bus, any function other than 0) is
completed with Unsupported Request status and no data, and a write to it
changes nothing. The host's root complex turns that completion into a read of
all ones. The switch never completes such a request successfully and does not
set Unsupported Request Detected for it.

Each bridge captures its identity as follows:

* Bridge 0 captures the Bus and Device Number of every Type 0 configuration
  write that it completes. Its ID is the captured bus and device with
  function 0. The ID resets to 0.
* Bridge n (1 to 8) has the ID {Secondary Bus Number of bridge 0, n-1, 0}.

These IDs are the Completer ID of every completion a bridge returns and the
Requester ID of every TLP the switch sends on its behalf (MSI, error
messages, Set_Slot_Power_Limit).

A configuration write takes effect for routing between two routing
decisions (see Routing). Byte enables of a write are honoured. A read
returns the whole DW. Offsets that no structure below covers, up to 0xFFF,
read 0 and ignore writes, and the request completes successfully.

The Vendor ID and Device IDs below are placeholders, not values allocated to
this design. They are replaced by the integrator's allocated IDs before the
design is released to a product. Software and tests read them from the
header, never from a list.

No bit of the configuration space is sticky. An upstream hot reset or
upstream DL_Down returns every bridge register to its reset value (see
Resets).

Map
---

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Offset
     - Structure
     - Next pointer
   * - 0x000
     - Type 1 header
     - Capabilities Pointer 0x40
   * - 0x040
     - Power Management
     - 0x48
   * - 0x048
     - MSI, 64-bit, no per-vector masking
     - 0x60
   * - 0x060
     - PCI Express, version 2
     - 0x00
   * - 0x100
     - Data Link Feature extended capability
     - 0x110 on downstream bridges with KUS_EN_ACS, else 0x000
   * - 0x110
     - ACS extended capability (downstream bridges, KUS_EN_ACS only)
     - 0x000

MSI is built without per-vector masking. Each bridge has one vector, and its
only sources, the slot events, are already gated by Hot-Plug Interrupt Enable
and the per-event enables, so a mask would give software no control it lacks.

Access types: RO read only, RW read and write, RW1C cleared by writing 1, W1P
a write of 1 acts once and the bit reads 0. "US" marks bridge 0 only and "DS"
the downstream bridges. A field marked for one kind reads 0 and ignores
writes on the other.

Type 1 header
-------------

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 22 8 31

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset and meaning
   * - 0x00
     - Vendor ID
     - 15:0
     -
     - RO
     - 0x4B55 (placeholder)
   * - 0x02
     - Device ID
     - 15:0
     -
     - RO
     - 0x0100 on US, 0x0101 on DS (placeholders)
   * - 0x04
     - Command
     - 0
     - I/O Space Enable
     - RW
     - 0. Forwarding of I/O requests from the primary to the secondary
       side.
   * -
     -
     - 1
     - Memory Space Enable
     - RW
     - 0. Forwarding of memory requests from the primary to the secondary
       side.
   * -
     -
     - 2
     - Bus Master Enable
     - RW
     - 0. Forwarding of requests from the secondary to the primary side,
       and MSI from this bridge.
   * -
     -
     - 6
     - Parity Error Response
     - RW
     - 0. Stored only.
   * -
     -
     - 8
     - SERR# Enable
     - RW
     - 0. Reporting of non-fatal and fatal errors of this bridge.
   * -
     -
     - 10
     - Interrupt Disable
     - RW
     - 0. Stored only, the bridges have no INTx.
   * - 0x06
     - Status
     - 4
     - Capabilities List
     - RO
     - 1
   * -
     -
     - 14
     - Signaled System Error
     - RW1C
     - 0. Set when the switch sends ERR_NONFATAL or ERR_FATAL on behalf of
       this bridge while its SERR# Enable is set.
   * - 0x08
     - Revision ID
     - 7:0
     -
     - RO
     - 0x00
   * - 0x09
     - Class Code
     - 23:0
     -
     - RO
     - 0x060400 (PCI-to-PCI bridge)
   * - 0x0C
     - Cache Line Size
     - 7:0
     -
     - RW
     - 0x00. Stored only.
   * - 0x0E
     - Header Type
     - 7:0
     -
     - RO
     - 0x01
   * - 0x10, 0x14
     - Base Address 0, 1
     - 31:0
     -
     - RO
     - 0. Not implemented.
   * - 0x18
     - Primary Bus Number
     - 7:0
     -
     - RW
     - 0. Stored only, routing does not use it.
   * - 0x19
     - Secondary Bus Number
     - 7:0
     -
     - RW
     - 0
   * - 0x1A
     - Subordinate Bus Number
     - 7:0
     -
     - RW
     - 0
   * - 0x1C
     - I/O Base
     - 3:0
     - Addressing
     - RO
     - 0x1 (32-bit I/O)
   * -
     -
     - 7:4
     - I/O Base[15:12]
     - RW
     - 0
   * - 0x1D
     - I/O Limit
     - 3:0
     - Addressing
     - RO
     - 0x1
   * -
     -
     - 7:4
     - I/O Limit[15:12]
     - RW
     - 0
   * - 0x1E
     - Secondary Status
     - 11
     - Signaled Target Abort
     - RW1C
     - 0. DS: set when ACS blocks a request received on this port, a
       non-posted one being completed with Completer Abort and a posted one
       discarded.
   * -
     -
     - 14
     - Received System Error
     - RW1C
     - 0. Set when an ERR_NONFATAL or ERR_FATAL message arrives from the
       secondary side.
   * - 0x20
     - Memory Base
     - 15:4
     - Memory Base[31:20]
     - RW
     - 0. Bits 3:0 read 0.
   * - 0x22
     - Memory Limit
     - 15:4
     - Memory Limit[31:20]
     - RW
     - 0. Bits 3:0 read 0.
   * - 0x24
     - Prefetchable Memory Base
     - 3:0
     - Addressing
     - RO
     - 0x1 (64-bit)
   * -
     -
     - 15:4
     - Prefetchable Base[31:20]
     - RW
     - 0
   * - 0x26
     - Prefetchable Memory Limit
     - 3:0
     - Addressing
     - RO
     - 0x1
   * -
     -
     - 15:4
     - Prefetchable Limit[31:20]
     - RW
     - 0
   * - 0x28
     - Prefetchable Base Upper 32 Bits
     - 31:0
     -
     - RW
     - 0
   * - 0x2C
     - Prefetchable Limit Upper 32 Bits
     - 31:0
     -
     - RW
     - 0
   * - 0x30
     - I/O Base Upper 16 Bits
     - 15:0
     -
     - RW
     - 0
   * - 0x32
     - I/O Limit Upper 16 Bits
     - 15:0
     -
     - RW
     - 0
   * - 0x34
     - Capabilities Pointer
     - 7:0
     -
     - RO
     - 0x40
   * - 0x38
     - Expansion ROM Base Address
     - 31:0
     -
     - RO
     - 0. Not implemented.
   * - 0x3C
     - Interrupt Line
     - 7:0
     -
     - RW
     - 0xFF. Stored only.
   * - 0x3D
     - Interrupt Pin
     - 7:0
     -
     - RO
     - 0x00 (no INTx)
   * - 0x3E
     - Bridge Control
     - 0
     - Parity Error Response
     - RW
     - 0. Stored only.
   * -
     -
     - 1
     - SERR# Enable
     - RW
     - 0. Forwarding of ERR_COR, ERR_NONFATAL and ERR_FATAL from the
       secondary to the primary side.
   * -
     -
     - 6
     - Secondary Bus Reset
     - RW
     - 0. See below.

Every other bit of the header reads 0 and ignores writes. ISA Enable and VGA
Enable are not implemented, so I/O routing has no ISA or VGA aliases.

The windows, as routing uses them, are:

* I/O: from {I/O Base Upper 16 Bits, I/O Base[15:12], 0x000} to {I/O Limit
  Upper 16 Bits, I/O Limit[15:12], 0xFFF}.
* Memory: from {Memory Base[31:20], 0x00000} to {Memory Limit[31:20],
  0xFFFFF}, below 4 GB only.
* Prefetchable: from {Upper 32 Bits, Base[31:20], 0x00000} to {Upper 32
  Bits, Limit[31:20], 0xFFFFF}, 64 bits.

A window whose base is above its limit is closed.

Secondary Bus Reset of a downstream bridge sends hot reset on its link while
the bit is set. Slot power and PERST# do not change, so only the secondary
link is reset. The port goes through DL_Down as described under Resets,
without a surprise down, and the link counts as in hot reset until it is
DL_Active again. On bridge 0 the bit returns every downstream bridge to its
reset values and sends hot reset on every downstream link while it is set.
The downstream bridges stay visible with their reset values, so
configuration reads return those values and writes are ignored. A request
flushed at a downstream port in that time gets no UR completion when its
Requester bus lies inside bridge 0's bus range, because no downstream bridge
then holds that bus. Bridge 0 and the upstream link are not affected.

Power Management capability
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 22 8 31

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset and meaning
   * - 0x40
     - Capability ID, Next
     - 15:0
     -
     - RO
     - 0x4801
   * - 0x42
     - Power Management Capabilities
     - 2:0
     - Version
     - RO
     - 011b
   * -
     -
     - 15:3
     - D1, D2, PME and auxiliary support
     - RO
     - 0. Only D0 and D3hot, no PME.
   * - 0x44
     - Power Management Control/Status
     - 1:0
     - PowerState
     - RW
     - 00b (D0). Writes of 01b and 10b are ignored.
   * -
     -
     - 3
     - No_Soft_Reset
     - RO
     - 1. D3hot to D0 keeps the bridge's registers.
   * -
     -
     - 15:8
     - PME_En, Data, PME_Status
     - RO
     - 0

While a bridge is in D3hot, routing treats its I/O Space, Memory Space and
Bus Master Enable bits as 0, and configuration requests still reach it. When
bridge 0 is in D3hot and the upstream link is idle, port 0 enters L1 with the
PCI-PM handshake (PM_Enter_L1). The PCI-PM handshake is built in both builds,
because every PCIe function must support D3hot.

MSI capability
--------------

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 22 8 31

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset and meaning
   * - 0x48
     - Capability ID, Next
     - 15:0
     -
     - RO
     - 0x6005
   * - 0x4A
     - Message Control
     - 0
     - MSI Enable
     - RW
     - 0
   * -
     -
     - 3:1
     - Multiple Message Capable
     - RO
     - 000b (one vector)
   * -
     -
     - 6:4
     - Multiple Message Enable
     - RW
     - 000b. Stored only, one vector is used.
   * -
     -
     - 7
     - 64-bit Address Capable
     - RO
     - 1
   * -
     -
     - 8
     - Per-Vector Masking Capable
     - RO
     - 0
   * - 0x4C
     - Message Address
     - 31:2
     -
     - RW
     - 0. Bits 1:0 read 0.
   * - 0x50
     - Message Upper Address
     - 31:0
     -
     - RW
     - 0
   * - 0x54
     - Message Data
     - 15:0
     -
     - RW
     - 0

An MSI is a Memory Write of one DW with First DW BE 0xF, Last DW BE 0, TC 0,
no attributes and Tag 0, from the bridge's ID. Its header has 3 DW when the
upper address is 0 and 4 DW otherwise. The payload DW holds Message Data in
bytes 0 and 1 and zero in bytes 2 and 3. It always leaves through port 0,
whatever the windows say.

Only the slot events of a downstream bridge raise its MSI. Bridge 0 has no
interrupt source and never sends one. A downstream bridge sends one MSI on
each transition of its hot-plug interrupt condition (below) from false to
true, if at that moment its MSI Enable and Bus Master Enable bits and Bus
Master Enable of bridge 0 are set. A transition that finds any of them clear
sends nothing, and nothing is sent later for it.

PCI Express capability
----------------------

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 22 8 31

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset and meaning
   * - 0x60
     - Capability ID, Next
     - 15:0
     -
     - RO
     - 0x0010
   * - 0x62
     - PCI Express Capabilities
     - 3:0
     - Version
     - RO
     - 0x2
   * -
     -
     - 7:4
     - Device/Port Type
     - RO
     - 0101b on US, 0110b on DS
   * -
     -
     - 8
     - Slot Implemented
     - RO
     - 0 on US, 1 on DS
   * -
     -
     - 13:9
     - Interrupt Message Number
     - RO
     - 0
   * - 0x64
     - Device Capabilities
     - 2:0
     - Max_Payload_Size Supported
     - RO
     - 010b (512 bytes)
   * -
     -
     - 5
     - Extended Tag Field Supported
     - RO
     - 1
   * -
     -
     - 15
     - Role-Based Error Reporting
     - RO
     - 1
   * -
     -
     - 25:18
     - Captured Slot Power Limit Value
     - RO
     - 0. US: taken from each Set_Slot_Power_Limit message received on
       port 0.
   * -
     -
     - 27:26
     - Captured Slot Power Limit Scale
     - RO
     - 0. US, as above.
   * - 0x68
     - Device Control
     - 0
     - Correctable Error Reporting Enable
     - RW
     - 0
   * -
     -
     - 1
     - Non-Fatal Error Reporting Enable
     - RW
     - 0
   * -
     -
     - 2
     - Fatal Error Reporting Enable
     - RW
     - 0
   * -
     -
     - 3
     - Unsupported Request Reporting Enable
     - RW
     - 0
   * -
     -
     - 4
     - Enable Relaxed Ordering
     - RW
     - 1. Stored only.
   * -
     -
     - 7:5
     - Max_Payload_Size
     - RW
     - 000b. Stored only (see below).
   * -
     -
     - 8
     - Extended Tag Field Enable
     - RW
     - 0. Stored only.
   * -
     -
     - 11
     - Enable No Snoop
     - RW
     - 1. Stored only.
   * -
     -
     - 14:12
     - Max_Read_Request_Size
     - RW
     - 010b. Stored only.
   * - 0x6A
     - Device Status
     - 0
     - Correctable Error Detected
     - RW1C
     - 0
   * -
     -
     - 1
     - Non-Fatal Error Detected
     - RW1C
     - 0
   * -
     -
     - 2
     - Fatal Error Detected
     - RW1C
     - 0
   * -
     -
     - 3
     - Unsupported Request Detected
     - RW1C
     - 0
   * - 0x6C
     - Link Capabilities
     - 3:0
     - Max Link Speed
     - RO
     - 0101b (32 GT/s)
   * -
     -
     - 9:4
     - Maximum Link Width
     - RO
     - 16 on US. DS: the slot's width in the mode in force (16, 8 or 4).
   * -
     -
     - 11:10
     - ASPM Support
     - RO
     - 10b (L1) with KUS_EN_ASPM_L1, else 00b
   * -
     -
     - 14:12
     - L0s Exit Latency
     - RO
     - 000b
   * -
     -
     - 17:15
     - L1 Exit Latency
     - RO
     - 010b (2 us to 4 us)
   * -
     -
     - 19
     - Surprise Down Error Reporting Capable
     - RO
     - 0 on US, 1 on DS
   * -
     -
     - 20
     - Data Link Layer Link Active Reporting Capable
     - RO
     - 0 on US, 1 on DS
   * -
     -
     - 22
     - ASPM Optionality Compliance
     - RO
     - 1
   * -
     -
     - 31:24
     - Port Number
     - RO
     - The port number, 0 to 8
   * - 0x70
     - Link Control
     - 1:0
     - ASPM Control
     - RW
     - 00b. Bit 1 enables ASPM L1. Bit 0 (L0s) is stored only. Reads 00b
       and ignores writes without KUS_EN_ASPM_L1.
   * -
     -
     - 4
     - Link Disable
     - RW
     - 0. DS: the link is disabled while set. Reads 0 and ignores writes on
       US.
   * -
     -
     - 5
     - Retrain Link
     - W1P
     - 0. DS: a write of 1 requests retraining.
   * -
     -
     - 6
     - Common Clock Configuration
     - RW
     - 0. Stored only.
   * -
     -
     - 7
     - Extended Synch
     - RW
     - 0. Stored only.
   * - 0x72
     - Link Status
     - 3:0
     - Current Link Speed
     - RO
     - The PHY's speed report (1 to 5).
   * -
     -
     - 9:4
     - Negotiated Link Width
     - RO
     - The PHY's width report.
   * -
     -
     - 11
     - Link Training
     - RO
     - DS: 1 from a write of 1 to Retrain Link until the PHY reports the
       end of Recovery (``i_pl_recovered``), PL_LinkUp falls and rises
       again, or the speed or width changes.
   * -
     -
     - 12
     - Slot Clock Configuration
     - RO
     - 1
   * -
     -
     - 13
     - Data Link Layer Link Active
     - RO
     - DS: 1 while the port is in DL_Active.
   * - 0x74
     - Slot Capabilities (DS)
     - 0
     - Attention Button Present
     - RO
     - 1
   * -
     -
     - 1
     - Power Controller Present
     - RO
     - 1
   * -
     -
     - 2
     - MRL Sensor Present
     - RO
     - 0
   * -
     -
     - 3
     - Attention Indicator Present
     - RO
     - 1
   * -
     -
     - 4
     - Power Indicator Present
     - RO
     - 1
   * -
     -
     - 5
     - Hot-Plug Surprise
     - RO
     - 1
   * -
     -
     - 6
     - Hot-Plug Capable
     - RO
     - 1
   * -
     -
     - 14:7
     - Slot Power Limit Value
     - RW
     - 75 (0x4B)
   * -
     -
     - 16:15
     - Slot Power Limit Scale
     - RW
     - 00b (1.0 W units)
   * -
     -
     - 17
     - Electromechanical Interlock Present
     - RO
     - 0
   * -
     -
     - 18
     - No Command Completed Support
     - RO
     - 0
   * -
     -
     - 31:19
     - Physical Slot Number
     - RO
     - The port number, 1 to 8
   * - 0x78
     - Slot Control (DS)
     - 0
     - Attention Button Pressed Enable
     - RW
     - 0
   * -
     -
     - 1
     - Power Fault Detected Enable
     - RW
     - 0
   * -
     -
     - 3
     - Presence Detect Changed Enable
     - RW
     - 0
   * -
     -
     - 4
     - Command Completed Interrupt Enable
     - RW
     - 0
   * -
     -
     - 5
     - Hot-Plug Interrupt Enable
     - RW
     - 0
   * -
     -
     - 7:6
     - Attention Indicator Control
     - RW
     - 11b (off). Drives ``o_hp_attn_ind``. 00b is stored and leaves the
       output unchanged.
   * -
     -
     - 9:8
     - Power Indicator Control
     - RW
     - 01b (on). Drives ``o_hp_pwr_ind``, as above.
   * -
     -
     - 10
     - Power Controller Control
     - RW
     - 0 (power on). 1 turns slot power off.
   * -
     -
     - 12
     - Data Link Layer State Changed Enable
     - RW
     - 0
   * - 0x7A
     - Slot Status (DS)
     - 0
     - Attention Button Pressed
     - RW1C
     - 0
   * -
     -
     - 1
     - Power Fault Detected
     - RW1C
     - 0
   * -
     -
     - 3
     - Presence Detect Changed
     - RW1C
     - 0
   * -
     -
     - 4
     - Command Completed
     - RW1C
     - 0
   * -
     -
     - 6
     - Presence Detect State
     - RO
     - ``i_hp_present`` of the slot
   * -
     -
     - 8
     - Data Link Layer State Changed
     - RW1C
     - 0
   * - 0x84
     - Device Capabilities 2
     - 5
     - ARI Forwarding Supported
     - RO
     - 0 on US, 1 on DS
   * - 0x88
     - Device Control 2
     - 5
     - ARI Forwarding Enable
     - RW
     - 0. DS only.
   * - 0x8C
     - Link Capabilities 2
     - 7:1
     - Supported Link Speeds Vector
     - RO
     - 0011111b (2.5 to 32 GT/s)
   * - 0x90
     - Link Control 2
     - 3:0
     - Target Link Speed
     - RO
     - 0101b. The PHY trains to the highest common speed.

Every other bit of the capability from 0x60 to 0x9B reads 0 and ignores
writes. Device Capabilities 2 reports no AtomicOp routing, no LTR and no
TLP prefixes. The switch forwards AtomicOps like any non-posted memory
request.

The malformed-TLP check uses the supported maximum of 512 bytes, not the
programmed Max_Payload_Size. Software sets the same value in every function
of the hierarchy, so a TLP above the programmed size never reaches a port in
normal operation.

Slot behaviour
~~~~~~~~~~~~~~

The slot registers of downstream bridge n act on slot n-1 of the hot-plug
pins. Each pin is taken as it is at the end of a reset that clears Slot
Status (the global reset, an upstream hot reset, a Secondary Bus Reset of
bridge 0 or a re-bifurcation of the slot's stack), so a pin that keeps its
level through such a reset, or changes during it up to two cycles before its
end, sets no event.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event or control
     - Behaviour
   * - Presence detect
     - Presence Detect Changed is set in the cycle after ``i_hp_present``
       changes. The board debounces the signal.
   * - Attention button
     - Attention Button Pressed is set when ``i_hp_attn_btn`` rises.
   * - Power fault
     - Power Fault Detected is set when ``i_hp_pwr_fault`` rises. The switch
       does not remove power by itself.
   * - Power controller
     - ``o_hp_pwr_en`` is the inverse of Power Controller Control.
       ``o_hp_perst_n`` is low while power is off and rises 64 cycles after
       ``o_hp_pwr_en`` rises. A board that needs a longer power-to-PERST#
       time delays the release outside the switch. The release does not
       wait for presence detect, so an empty slot with power on has PERST#
       high. Slot power and PERST# are kept through an upstream hot reset
       and a Secondary Bus Reset, and only the global reset turns slot power
       off.
   * - Data link state
     - Data Link Layer State Changed is set when Data Link Layer Link Active
       changes in either direction.
   * - Command completed
     - Every configuration write to Slot Control sets Command Completed 16
       cycles later. A second write within those 16 cycles restarts the
       count, and one completion is reported for both.
   * - Interrupt condition
     - Hot-Plug Interrupt Enable and the OR of each status bit above
       (Attention Button Pressed, Power Fault Detected, Presence Detect
       Changed, Command Completed, Data Link Layer State Changed) with its
       own enable bit. The MSI rule is under MSI capability.

While a bridge is absent its slot registers are at their reset values. When a
re-bifurcation makes a slot's port present, its bridge starts from reset
values.

Data Link Feature extended capability
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 22 8 31

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset and meaning
   * - 0x100
     - Extended Capability Header
     - 31:0
     -
     - RO
     - ID 0x0025, version 1, next 0x110 (DS with KUS_EN_ACS) or 0x000
   * - 0x104
     - Data Link Feature Capabilities
     - 0
     - Local Scaled Flow Control Supported
     - RO
     - ``GLOBAL_CTRL.SCALED_FC_EN`` of the register map (reset 1)
   * -
     -
     - 31
     - Data Link Feature Exchange Enable
     - RO
     - 1
   * - 0x108
     - Data Link Feature Status
     - 22:0
     - Remote Data Link Feature Supported
     - RO
     - 0. Bit 0 is the partner's Scaled FC support from its
       Data_Link_Feature DLLP. Bits 22:1 read 0, because no other feature
       is defined at the link rates of the switch.
   * -
     -
     - 31
     - Remote Data Link Feature Supported Valid
     - RO
     - 0. Set when the partner's Data_Link_Feature DLLP is received,
       cleared at DL_Down.

ACS extended capability
-----------------------

Present on downstream bridges when the build has KUS_EN_ACS set. The ACS
rules are under Routing, and ``GLOBAL_CTRL.ACS_EN`` of the register map
disables them all at once.

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 22 8 31

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset and meaning
   * - 0x110
     - Extended Capability Header
     - 31:0
     -
     - RO
     - ID 0x000D, version 1, next 0x000
   * - 0x114
     - ACS Capability
     - 4:0
     - SV, TB, RR, CR, UF
     - RO
     - 11111b
   * -
     -
     - 15:5
     - Egress Control, Direct Translated P2P, vector size
     - RO
     - 0
   * - 0x116
     - ACS Control
     - 0
     - Source Validation Enable
     - RW
     - 0
   * -
     -
     - 1
     - Translation Blocking Enable
     - RW
     - 0
   * -
     -
     - 2
     - P2P Request Redirect Enable
     - RW
     - 0
   * -
     -
     - 3
     - P2P Completion Redirect Enable
     - RW
     - 0
   * -
     -
     - 4
     - Upstream Forwarding Enable
     - RW
     - 0
   * -
     -
     - 15:5
     - Egress Control, Direct Translated P2P
     - RO
     - 0
