==============================
Enumeration by cocotbext-pcie
==============================

This test lets the root complex of cocotbext-pcie, an independent PCIe model,
enumerate ``kus_top`` in its default build and move data to an endpoint below
it. The root complex sits above port 0 and a cocotbext-pcie memory endpoint
below port 1, so every TLP crosses the switch's data link layer, ingress,
routing, queues and crossbar. Nothing in the test is taken from the RTL. The
expected values come from cocotbext-pcie, from the PCIe base specification
and from ``doc/interface.rst``.

Structure
=========

cocotbext-pcie works with TLP objects and ``SimPort`` links between Python
models. A link partner in ``dv/cocotb/kus_link.py`` joins one such ``SimPort``
to the PHY streams of one switch port and runs a data link layer of its own in
between.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Role
   * - ``RootComplex``
     - cocotbext-pcie root complex with one root port, connected by a
       ``SimPort`` to the partner of port 0.
   * - Partner ``port0``
     - Link partner on stack 0, segments 0 to 3, standing in for the root
       port's link.
   * - Partner ``port1``
     - Link partner on stack 1, slot 0, segments 0 to 3 (port 1 in x16 mode).
   * - ``Device`` with ``MemoryDevice``
     - cocotbext-pcie ``MemoryEndpoint`` with a 64 KB 32-bit BAR 0 and a
       64 KB 64-bit prefetchable BAR 1, connected by a ``SimPort`` to the
       partner of port 1.
   * - ``SwitchPhy``
     - Per-cycle PHY model: samples ``o_phy_tx_beat``, drives
       ``i_phy_rx_beat``, ``i_phy_tx_ready``, ``i_pl_linkup``, ``i_pl_speed``
       and ``i_pl_width``, and watches the retrain, hot reset and link
       disable requests.

Every other port is held with PL_LinkUp low. The hot-plug presence inputs are
1, the attention button and power fault inputs 0, and the APB port is idle
until the final register reads.

Link partner
============

The partner follows the data link rules of ``doc/interface.rst``. DLLPs are
packed, unpacked and checked with cocotbext-pcie's ``Dllp`` class and its
CRC-16. cocotbext-pcie has no LCRC, so the partner computes it from the PCIe
definition (polynomial 04C11DB7h, seed FFFFFFFFh, over the two sequence number
bytes and the TLP, bit 0 of each byte first, remainder complemented) with the
bit mapping that cocotbext-pcie uses for the CRC-16. TLPs are packed and
unpacked with cocotbext-pcie's ``Tlp`` class.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Function
     - Behaviour
   * - PHY
     - PL_LinkUp of port 0 rises 65 cycles after reset, and that of port 1
       65 cycles after its slot has power, PERST# released and the stack out
       of reset. Both links report 32 GT/s x16. Transmit ready is paced to
       the line rate (105 bytes a cycle), and the partner starts a packet of
       its own only within the same budget.
   * - Framing
     - One framing DW (sequence number in bits 11:0, frame length in DW in
       bits 26:16), the TLP and the LCRC DW. Toward the switch the packets
       are packed by DW, with one to three idle DWs before one packet in
       five, and a DLLP takes two DWs. From the switch each packet starts in
       a new segment, and a DLLP takes one segment with ``last_dw`` 1.
   * - DL_Feature
     - Data_Link_Feature with Scaled FC support sent at link up and every
       600 cycles, with Feature Ack once the switch's has arrived. DL_Init
       starts on a Feature Ack or an InitFC1.
   * - InitFC
     - InitFC1 and then InitFC2 sets every 600 cycles. The switch's values
       are recorded from the first InitFC1 or InitFC2 of each type. DL_Active
       starts on an InitFC2, an UpdateFC or a TLP.
   * - Scaled FC
     - In use when both sides offered it. Values above the unscaled field are
       sent with scale factor 4 or 16 and decoded with the scale the switch
       sends. Counters widen by the scale, as the specification requires.
   * - Ack and Nak
     - Ack 40 cycles after the first unacknowledged TLP, at once for a
       duplicate. Nak once for a bad LCRC or a sequence gap.
   * - Replay
     - Retry buffer of every unacknowledged TLP. A Nak or a replay timer of
       2,400 cycles resends all of them in order. REPLAY_NUM rollover is
       reported as a fault.
   * - UpdateFC
     - Sent 30 cycles after a credit release, and for all three types every
       800 cycles.
   * - Messages
     - Kept by the partner and not passed on, because the cocotbext-pcie
       models accept no messages.

The credits that the partners advertise cover every scale factor:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Partner
     - P (headers / data)
     - NP
     - Cpl
   * - ``port0``
     - 256 / 4096
     - 32 / 64
     - infinite
   * - ``port1``
     - 512 / 2048
     - 64 / 64
     - 256 / 1024

Every fault that a partner sees is recorded and fails the test: a bad LCRC or
CRC-16 from the switch, X or Z in a used byte of a segment, a frame whose
length field disagrees with its segments, a sequence gap, an Ack or Nak out of
range, a received Nak, a replay timer expiry, a TLP beyond the advertised
credits, a retrain or hot reset request, and a link that drops.

Running
=======

Run the test from the repository root:

.. code-block:: sh

   bash dv/cocotb/run.sh

The script uses ``build/venv`` when it holds the versions pinned in
``dv/cocotb/requirements.txt``, or else ``build/cocotb/venv``, which it
creates with pip when needed. It compiles and runs through the simulator hook
``tools/sim_cocotb.sh``, keeps the log in ``build/cocotb/cocotb_enum.log`` and
the cocotb results in ``build/cocotb/cocotb_enum.xml``. Simulator error
reports beyond the first 40 are tallied by scope in
``build/cocotb/cocotb_enum.errors.txt``, so that a firing assertion cannot
fill the disk. The script fails when no test ran, when the cocotb test failed,
when the simulator exits with a non-zero status (a failed assertion) or when it
runs past 30 minutes (``COCOTB_WALL_LIMIT`` in seconds). Its last line is
``TEST PASSED cocotb_enum`` or ``TEST FAILED cocotb_enum``. The switch runs at
about 1,000 to 1,300 ns of simulated time a second. A run takes under a
minute when every request is answered, and a few minutes when requests time
out (20 us each in the root complex).

``bash dv/cocotb/run.sh loop`` runs the same root complex, link partners and
memory traffic with the two partners joined back to back instead of through
the switch (``test_kus_link_loop``). Use it to tell a fault of the harness from
a fault of the switch. Its last line names ``cocotb_link_loop``.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Check
     - Expected
   * - Link training
     - Both links reach DL_Active within 20,000 cycles, with Scaled FC.
   * - Switch credits
     - The InitFC values of ports 0 and 1 are those of an x16 port: P 320 /
       2,048, NP 64 / 64, Cpl 320 / 1,152. When the test ends, the limits
       less the consumed credits are back at those values, to within one
       scale unit.
   * - Tree
     - One function below the root port, a bridge with port type 0101b. On
       its secondary bus exactly devices 0 and 4, function 0, bridges with
       port type 0110b (ports 1 and 5 in x16 mode). Below device 0 the memory
       endpoint. Below device 4 nothing, since port 5 has no link.
   * - Bridge registers
     - Bus numbers as the root complex assigned them, the port number in Link
       Capabilities, 32 GT/s x16 in Link Status of ports 0 and 1, Data Link
       Layer Link Active set on port 1 and clear on port 5, the Data Link
       Feature capability at 0x100, and the partner's Scaled FC support
       recorded at 0x108 on ports 0 and 1.
   * - Memory traffic
     - Writes of 3 to 512 bytes at aligned and unaligned offsets of BAR 0
       (3-DW headers) and BAR 1 (above 4 GB, 4-DW headers) read back equal and
       are found in the endpoint's memory. A 1,024-byte read returns what the
       endpoint holds.
   * - Slot power message
     - Port 1 sends exactly one Set_Slot_Power_Limit (code 0x50, local
       routing, value 75, scale 0) after entering DL_Active. The value is
       accepted in either byte order of the payload DW.
   * - Links at the end
     - No fault in either partner or the PHY model, nothing waiting or
       unacknowledged, and no data link or malformed bit in
       ``PORT0_ERR_STATUS`` and ``PORT1_ERR_STATUS``.

Vendor and Device IDs of the bridges are not compared with fixed values,
because the specification calls them placeholders. The test injects no
errors, so the Nak, replay and duplicate paths of the partner are built but
not exercised against the switch.

Results
=======

Results of ``bash dv/cocotb/run.sh`` and ``bash dv/cocotb/run.sh loop`` on the
current design, seed 1. The switch test ran 35 us of simulated time in about
35 seconds.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Item
     - Result
     - Detail
   * - ``cocotb_link_loop``
     - passed
     - 36 checks: training with Scaled FC, enumeration, all memory traffic,
       credits returned.
   * - ``cocotb_enum``
     - failed
     - 69 checks passed and 3 failed. No assertion fired.
   * - Link training, ports 0 and 1
     - passed
     - DL_Active 172 cycles after reset, Scaled FC in use, InitFC values of
       an x16 port with scale codes 2/2, 1/1 and 2/1.
   * - Tree
     - passed
     - 01:00.0 upstream bridge, 02:00.0 and 02:04.0 downstream bridges, the
       memory device at 03:00.0, nothing on bus 4.
   * - Bridge registers
     - 2 failed
     - Bus numbers, port numbers, Link Status and Data Link Layer Link Active
       as expected. Data Link Feature Status (0x108) reads 0 on bridges 0
       and 1, where bit 31 and bit 0 should be set.
   * - Memory traffic
     - passed
     - All seven writes read back and found in the endpoint, 1,024-byte read
       correct.
   * - Slot power message
     - failed
     - Port 1 sent no message at all while DL_Active.
   * - Links at the end
     - passed
     - No partner or PHY fault, nothing unacknowledged, credits returned,
       ``PORT0_ERR_STATUS`` 0x80 (UR from the enumeration) and
       ``PORT1_ERR_STATUS`` 0.

A copy of the partner with bit 0 of its LCRC inverted had its first TLP
answered by a Nak from the switch, which shows that the switch checks the LCRC
that the partner computes and that the unchanged partner's LCRC agrees with it.
