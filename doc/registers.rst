Register map
============

The switch is managed through ``kus_csr``, an APB3 slave with PSTRB on the
core clock. The data bus is 32 bits wide and the byte address 16 bits wide.
Every register is one aligned word. The same map is given to software in
``include/kus_regs.h``.

Access rules
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Behaviour
   * - Transfer timing
     - ``o_apb_pready`` is high in the access phase of every transfer, so a
       transfer completes without wait states. A write takes effect in the
       cycle after its access phase. A read returns the value the register
       holds in its access phase. The address is decoded in the setup phase,
       so ``paddr`` must be valid from the setup phase on, as APB requires.
   * - Global reset
     - While ``i_rst_n`` is low, ``o_apb_pready`` is low and no transfer
       completes. A transfer whose access phase falls in the first cycle after
       reset completes normally and sees the reset values.
   * - Unmapped address
     - An address not listed below, or one with ``paddr[1:0]`` not zero,
       reads 0 and completes with ``o_apb_pslverr`` high. A write to it has no
       effect and also completes with ``o_apb_pslverr`` high.
   * - Byte strobes
     - A write changes only the bytes whose ``pstrb`` bit is set, for every
       access type. ``pstrb`` is ignored on reads. The one exception is
       ``CNT_CLEAR``, which acts on any write.
   * - Reserved bits
     - Read 0 and ignore writes.
   * - Read-only register
     - A write to it completes without error and has no effect.
   * - Port events
     - The delay from an event at a port to its status bit or counter is
       free.
   * - Upstream hot reset
     - Does not reach ``kus_csr``. Every register keeps its value through an
       upstream hot reset, an upstream DL_Down and a stack re-bifurcation.
       Only ``i_rst_n`` resets the register block.

Access types used below:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Type
     - Meaning
   * - RW
     - Read and write.
   * - RO
     - Read only, driven by hardware.
   * - W1C
     - Set by hardware, cleared by writing 1. When hardware sets a bit in the
       same cycle as a write clears it, the bit stays set.
   * - W1S
     - Writing 1 starts an action for one cycle. Reads 0.

Map
---

Ports are numbered as in the port lists: port 0 is the upstream port, ports 1
to 4 are stack 1 and ports 5 to 8 stack 2, port 9 is the local port.
Per-port registers exist for ports 0 to 8 at ``0x0400 + 0x10 * p``.

.. list-table::
   :header-rows: 1
   :widths: 14 24 10 52

   * - Offset
     - Name
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - 0x4B550100
     - Design identifier and version
   * - 0x0004
     - ``BUILD``
     - build
     - Build parameters
   * - 0x0010
     - ``GLOBAL_CTRL``
     - 0x00000107 (0x00000101)
     - Scaled FC, ACS and cut-through controls
   * - 0x0020
     - ``REPLAY_TIMER``
     - 900
     - REPLAY_TIMER limit
   * - 0x0024
     - ``ACKNAK_LATENCY``
     - 60
     - AckNak latency limit
   * - 0x0028
     - ``FC_INIT_PERIOD``
     - 1200
     - InitFC1 and InitFC2 resend period
   * - 0x002C
     - ``FC_UPDATE_PERIOD``
     - 60
     - UpdateFC period
   * - 0x0030
     - ``L1_IDLE``
     - 6000
     - Idle time before ASPM L1 entry
   * - 0x0034
     - ``BIF_DRAIN_LIMIT``
     - 18750
     - Drain timeout of the re-bifurcation sequence
   * - 0x0040
     - ``IRQ_STATUS``
     - 0
     - Interrupt sources
   * - 0x0044
     - ``IRQ_ENABLE``
     - 0
     - Interrupt enables
   * - 0x0050
     - ``CNT_CLEAR``
     - 0
     - Clears every per-port counter
   * - 0x0060
     - ``ACKNAK_LOG``
     - 0
     - First out-of-range Ack or Nak
   * - 0x0080
     - ``ARB_WEIGHT0``
     - 0x20202020
     - Arbitration weights of ports 0 to 3
   * - 0x0084
     - ``ARB_WEIGHT1``
     - 0x20202020
     - Arbitration weights of ports 4 to 7
   * - 0x0088
     - ``ARB_WEIGHT2``
     - 0x00002020
     - Arbitration weights of ports 8 and 9
   * - 0x00C0
     - ``CONTAIN_CTRL``
     - 0
     - Containment trigger enables
   * - 0x00C4
     - ``CONTAIN_TRIGGER``
     - 0
     - Software containment trigger
   * - 0x00C8
     - ``CONTAIN_RELEASE``
     - 0
     - Containment release
   * - 0x00CC
     - ``CONTAIN_STATUS``
     - 0
     - Ports held in containment
   * - 0x00D0
     - ``CONTAIN_REASON``
     - 0
     - Containment reason per port
   * - 0x0120, 0x0140
     - ``STACKn_CTRL``
     - 0
     - Bifurcation mode and apply, stack n = 1, 2
   * - 0x0124, 0x0144
     - ``STACKn_STATUS``
     - 0
     - Busy, refusal, accepted and current mode
   * - 0x0128, 0x0148
     - ``STACKn_P_CREDIT``
     - 0x08000140
     - Requested posted credits (x16 terms)
   * - 0x012C, 0x014C
     - ``STACKn_CPL_CREDIT``
     - 0x04800140
     - Requested completion credits (x16 terms)
   * - 0x0130, 0x0150
     - ``STACKn_P_CREDIT_ACC``
     - 0x08000140
     - Posted credits accepted by the last apply
   * - 0x0134, 0x0154
     - ``STACKn_CPL_CREDIT_ACC``
     - 0x04800140
     - Completion credits accepted by the last apply
   * - 0x0400 + 0x10p
     - ``PORTp_ERR_STATUS``
     - 0
     - Error status of port p
   * - 0x0404 + 0x10p
     - ``PORTp_REPLAY_COUNT``
     - 0
     - Replays and out-of-range Acks and Naks of port p
   * - 0x0408 + 0x10p
     - ``PORTp_NAK_COUNT``
     - 0
     - Naks sent and received by port p
   * - 0x040C + 0x10p
     - ``PORTp_RX_FIFO_LOST``
     - 0
     - Rows lost by the receive FIFO of port p

The value in parentheses is the reset value of the minimum build.

Identification
--------------

``ID`` (0x0000)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 31:16
     - ``DESIGN``
     - RO
     - 0x4B55
     - Design code ("KU")
   * - 15:8
     - ``MAJOR``
     - RO
     - 0x01
     - Major version of this register map
   * - 7:0
     - ``MINOR``
     - RO
     - 0x00
     - Minor version

``BUILD`` (0x0004)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 0
     - ``EN_ACS``
     - RO
     - KUS_EN_ACS
     - ACS is built
   * - 1
     - ``EN_ASPM_L1``
     - RO
     - KUS_EN_ASPM_L1
     - ASPM L1 is built
   * - 2
     - ``EN_CUT_THROUGH``
     - RO
     - KUS_EN_CUT_THROUGH
     - Cut-through forwarding is built

The default build reads 0x00000007 and the minimum build 0x00000000.

Global controls
---------------

``GLOBAL_CTRL`` (0x0010)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 0
     - ``SCALED_FC_EN``
     - RW
     - 1
     - The ports offer Scaled Flow Control in DL_Feature. A change takes
       effect at the next DL_Feature of each port. When clear, every port
       advertises at most 127 header and 2047 data credits per type.
   * - 1
     - ``ACS_EN``
     - RW
     - 1
     - ACS enforcement. When clear, routing treats every ACS Control bit of
       every bridge as 0. Reads 0 and ignores writes when KUS_EN_ACS is 0.
   * - 2
     - ``CT_EN``
     - RW
     - 1
     - Cut-through forwarding. When clear, a TLP is forwarded only after it
       has arrived whole and good. Reads 0 and ignores writes when
       KUS_EN_CUT_THROUGH is 0. A change applies to transfers that start
       after it.
   * - 12:8
     - ``CT_MARGIN``
     - RW
     - 1
     - Cycles added to the predicted arrival of a TLP's last segment in the
       cut-through start rule of the crossbar (``doc/architecture.rst``).
       The reset value covers a cell write held for one cycle in the ingress
       buffer's skid buffer, which happens only when several slots of a
       stack write to one bank.

The Scaled FC setting also sets the Local Scaled Flow Control Supported bit
of every bridge's Data Link Feature capability.

Timer limits
------------

Each timer register holds one limit in core clock cycles (1.667 ns) in bits
15:0. Bits 31:16 are reserved. A value of 0 acts as 1. A new limit applies from
the cycle after the write, so a timer that already counted past it expires in
that cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 12 44

   * - Offset
     - Register
     - Reset
     - Time
     - Use
   * - 0x0020
     - ``REPLAY_TIMER``
     - 900
     - 1.5 us
     - Expiry of REPLAY_TIMER starts a replay.
   * - 0x0024
     - ``ACKNAK_LATENCY``
     - 60
     - 100 ns
     - A coalesced Ack is sent this long after the first good TLP that no
       Ack has named yet.
   * - 0x0028
     - ``FC_INIT_PERIOD``
     - 1200
     - 2 us
     - Period of the InitFC1 and InitFC2 sets in DL_Init.
   * - 0x002C
     - ``FC_UPDATE_PERIOD``
     - 60
     - 100 ns
     - Latest time from a credit release to its UpdateFC, and one sixteenth
       of the longest gap between UpdateFCs of a finite type. An UpdateFC
       goes out earlier once a sixteenth of the InitFC offer is released.
   * - 0x0030
     - ``L1_IDLE``
     - 6000
     - 10 us
     - Idle time after which the upstream port requests ASPM L1.

Values of ``FC_INIT_PERIOD`` above 20,400 break the 34 us resend limit. The
hardware does not clamp them.

``BIF_DRAIN_LIMIT`` (0x0034) counts in units of 1,024 cycles (1.707 us), so
bits 15:0 reach 111 ms. Its reset value of 18,750 units is 32 ms. It bounds
the quiesce step of the re-bifurcation sequence, and at its expiry the stack
is reset with whatever it still holds, as ``doc/stack.rst`` describes under
Drain timeout. A value of 0 expires at once.

Reset values of the timers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The PCIe base specification sets the replay, AckNak latency and UpdateFC
limits by tables for each link rate, width and payload size. Those tables
are not at hand, so each limit is a register and its reset value is derived
from the figures of this design: a Gen5 x16 link carries 63 GB/s, which is 105
bytes per 600 MHz cycle, the Ack and UpdateFC round trip is 500 ns (300
cycles), and the datapath moves one 128-byte beat of four segments per cycle.

*AckNak latency, 60 cycles (100 ns).* The replay buffer of 32 KB holds 520 ns
of x16 traffic, so everything between the transmission of a TLP and the
arrival of its Ack must fit in the 500 ns round trip. One fifth of it is given
to Ack coalescing, which leaves 400 ns for the two PHYs, the flight time and
both data link pipelines. An Ack takes one 32-byte segment, so one Ack every
60 cycles costs 1 of 240 transmit segments at x16 (0.4%).

*REPLAY_TIMER, 900 cycles (1.5 us).* The timer must not expire while an Ack
is on its way in normal operation. The 500 ns round trip already contains the
partner's Ack coalescing and the transmission of a maximum TLP (about 540
link bytes, or 5 cycles). Three round trips are allowed, so an Ack that comes
late by a whole round trip causes no replay, while a lost Ack or Nak costs at
most 1.5 us before the replay starts.

*InitFC resend period, 1,200 cycles (2 us).* The data link rules require the
InitFC1 and InitFC2 sets to be resent at least every 34 us (PCIe Daily Q&A,
May 2022 archive, entry 2022.05.30), which is 20,400 cycles. The reset value
is 2 us, far inside that limit, so a lost InitFC costs at most 2 us of link-up
time. A set of three DLLPs every 1,200 cycles takes 0.25% of the transmit
segments of an x4 port.

*UpdateFC period, 60 cycles (100 ns).* The 2,048 posted data credits of an x16
port hold 32 KB, which is 520 ns of traffic at 63 GB/s, so a credit must be
back at the partner within the 500 ns loop. One fifth of the loop is given to
coalescing the releases of one type into one UpdateFC, as for the Ack. The
keepalive of sixteen periods (960 cycles, 1.6 us) resends the latest limit
within 1.6 us after a lost UpdateFC. At x16 three UpdateFCs every 60
cycles cost 1.3% of the transmit segments.

*Re-bifurcation drain limit, 18,750 units (32 ms).* The limit must not expire
while a healthy switch is still draining, because the expiry discards the
stack's buffered TLPs. The drain itself is short: 64 KB of ingress buffer
leave through a Gen5 x4 egress port (16 GB/s) in about 4.1 us, and the flush
walk takes at most 4,096 cycles (6.8 us). The long waits are links in
Recovery. An egress port that holds the stack's TLPs while it retrains, or a
link partner that does not answer the link disable, leaves Recovery at the
latest when Recovery.RcvrLock times out after the specification's 24 ms. 32 ms
covers that timeout with the drain behind it and a third in reserve.

*L1 entry idle time, 6,000 cycles (10 us).* No table at hand gives this
time either, so it is derived from the L1 exit latency that the upstream port
reports in Link Capabilities (2 us to 4 us). The idle time is 2.5 times the
upper end of that range, so a link enters L1 only after it has been idle much
longer than it takes to leave it, and an idle link still reaches L1 within
10 us.

Interrupts
----------

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set whose bit in
``IRQ_ENABLE`` is set. It is a registered level and follows the registers one
cycle later.

``IRQ_STATUS`` (0x0040)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 8:0
     - ``PORT_ERR``
     - RO
     - 0
     - Bit p is set while ``PORTp_ERR_STATUS`` is not zero.
   * - 16:9
     - ``CONTAIN_EVENT``
     - W1C
     - 0
     - Bit 8+p is set when downstream port p enters containment.
   * - 17
     - ``ACKNAK_LOG``
     - RO
     - 0
     - Copy of ``ACKNAK_LOG.VALID``.
   * - 19:18
     - ``STACK_DONE``
     - W1C
     - 0
     - Bit 17+n is set when stack n finishes an accepted apply (its
       ``BUSY`` falls).

``IRQ_ENABLE`` (0x0044) has the same layout. Every field is RW with reset 0.

Counters
--------

Each port has five 16-bit counters. They saturate at 0xFFFF and are read
only. A write of any value, with any strobes, to ``CNT_CLEAR`` (0x0050) sets
every counter of every port to 0. An event in the same cycle as the clear is
counted after it, so that counter reads 1. ``CNT_CLEAR`` reads 0.

``PORTp_REPLAY_COUNT`` (0x0404 + 0x10p)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 15:0
     - ``REPLAYS``
     - RO
     - 0
     - Replays started, by Nak or by REPLAY_TIMER expiry. One replay counts
       once, whatever the number of TLPs it resends.
   * - 31:16
     - ``ACKNAK_RANGE``
     - RO
     - 0
     - Received Acks and Naks with a good CRC whose sequence number is out
       of range (see ``ACKNAK_LOG``). Every one counts, also several in one
       beat.

``PORTp_NAK_COUNT`` (0x0408 + 0x10p)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 15:0
     - ``NAK_SENT``
     - RO
     - 0
     - Nak DLLPs transmitted.
   * - 31:16
     - ``NAK_RCVD``
     - RO
     - 0
     - Nak DLLPs received with a good CRC and a sequence number inside the
       outstanding range.

``PORTp_RX_FIFO_LOST`` (0x040C + 0x10p)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 15:0
     - ``ROWS``
     - RO
     - 0
     - Rows of the data link receive FIFO that found its RAM full and were
       lost.

Bits 31:16 are reserved. The receive FIFO of a port cannot overflow while the
link partner keeps to the credits that the port advertises, because every
credit split that the stack registers accept fits in the FIFO
(``doc/dll.rst``, Receive FIFO). A count other than 0 therefore means that the
partner sent TLPs beyond its credits. The TLPs around a lost row fail the LCRC
check and are replayed. A lost row is counted three cycles after it finds the
RAM full, and the count keeps its value through a re-bifurcation of the stack,
which resets the FIFO.

Out-of-range Ack and Nak log
----------------------------

``ACKNAK_LOG`` (0x0060) captures the first Ack or Nak that names a sequence
number outside the range from ACKD_SEQ to NEXT_TRANSMIT_SEQ-1 of its port.
While ``VALID`` is set, the other fields hold and any further event sets
``OVERFLOW``. When several ports log in one cycle, or one port receives several
in one beat, the first of the lowest port number is captured and ``OVERFLOW``
is set. ``PORTp_REPLAY_COUNT.ACKNAK_RANGE`` counts every one. An event in the cycle in which ``VALID`` is
cleared is captured.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 11:0
     - ``SEQ``
     - RO
     - 0
     - Sequence number named by the DLLP.
   * - 12
     - ``NAK``
     - RO
     - 0
     - 1 for a Nak, 0 for an Ack.
   * - 19:16
     - ``PORT``
     - RO
     - 0
     - Port that received the DLLP.
   * - 30
     - ``OVERFLOW``
     - W1C
     - 0
     - Another out-of-range Ack or Nak arrived while ``VALID`` was set.
   * - 31
     - ``VALID``
     - W1C
     - 0
     - The fields above hold a logged event.

Arbitration weights
-------------------

``ARB_WEIGHT0`` to ``ARB_WEIGHT2`` (0x0080 to 0x0088) hold one 8-bit RW weight
per ingress port: port p is in register p/4, bits 8*(p%4)+7 to 8*(p%4). Port 9
is the local port. Bits 31:16 of ``ARB_WEIGHT2`` are reserved.

A weight is the quantum, in segments, that the ingress port adds to its
deficit in each round of the deficit round robin at an egress port, and twice
that at an x16 port (port 0, and port 1 or 5 when its stack is x16). A weight
of 0 acts as 1. Every weight resets to 32 segments. Equal weights give every
ingress port the same share of a congested egress port, and 32 segments is
more than one maximum TLP frame (17 segments), so every turn sends at least
one TLP and a burst of eight x16 beats amortizes the one-cycle arbitration
round.

Containment
-----------

Containment applies to downstream ports 1 to 8. In every containment register
bit p belongs to port p, and bit 0 and bits 31:9 are reserved. A trigger or
release for a port that is absent in its stack's mode in force is ignored.

``CONTAIN_CTRL`` (0x00C0)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 8:1
     - ``PRESENCE_EN``
     - RW
     - 0
     - Trigger containment when presence detect falls while the slot's
       power controller is on.
   * - 24:17
     - ``UNCOR_EN``
     - RW
     - 0
     - Trigger containment on an uncorrectable error at the port: surprise
       down, malformed TLP, receiver overflow or data link protocol error
       (an out-of-range Ack or Nak among them). Bit 16+p belongs to port p.

Containment holds a port down until software releases it, so both triggers
reset to off until the management software that releases ports enables them.

``CONTAIN_TRIGGER`` (0x00C4), W1S on bits 8:1: writing 1 to bit p contains
port p unless it is already contained.

``CONTAIN_RELEASE`` (0x00C8), W1S on bits 8:1: writing 1 to bit p releases
port p if it is contained. When a release and a hardware trigger of the same
port fall in one cycle, the trigger wins and the port stays contained with the
new reason.

``CONTAIN_STATUS`` (0x00CC)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 8:1
     - ``CONTAINED``
     - RO
     - 0
     - Port p is held in containment.

``CONTAIN_REASON`` (0x00D0) holds a 2-bit RO code per port at bits
2*(p-1)+1 to 2*(p-1), reset 0. It is valid while the port's ``CONTAINED`` bit
is set and keeps the reason of the trigger that contained the port.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Code
     - Reason
   * - 0
     - Software trigger
   * - 1
     - Surprise down
   * - 2
     - Presence detect lost
   * - 3
     - Uncorrectable error other than surprise down

When several triggers of one port arrive in the same cycle, the lowest code
is recorded.

Stacks
------

Stacks 1 and 2 each have a block of six registers at 0x0120 (stack 1) and
0x0140 (stack 2). Stack 0 always runs as x16 with the reset credit split and
has no block, so 0x0100 to 0x011F are unmapped.

``STACKn_CTRL`` (0x0120, 0x0140)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 1:0
     - ``BIF_MODE``
     - RW
     - 0
     - Requested mode (``bif_e``): 0 x16, 1 2x8, 2 4x4. 3 is refused at
       apply.
   * - 8
     - ``APPLY``
     - W1S
     - 0
     - Checks ``BIF_MODE`` and the requested credit split and, if they pass,
       re-bifurcates the stack with them. A write that sets ``APPLY`` with
       byte 0 enabled is checked against the ``BIF_MODE`` it writes.

An apply while ``BUSY`` is set is ignored and changes nothing. Otherwise the
apply is refused when any of these holds, with the credit fields in x16 terms:

* ``BIF_MODE`` is 3.
* P_HDR + P_DATA + CPL_HDR + CPL_DATA exceeds 3,840, that is, the worst case of
  (P_HDR + P_DATA)/2 + 64 + (CPL_HDR + CPL_DATA)/2 exceeds 1,984 cells.
* P_HDR + CPL_HDR exceeds 640, that is, the headers with the 64 non-posted
  ones exceed 704.
* P_HDR or CPL_HDR is below 4, or P_DATA or CPL_DATA is below 128, so that
  an x4 share holds at least one header and one 512-byte payload.
* The switch is in the internal reset of an upstream hot reset or DL_Down of
  port 0, which holds the stack's sequencer in reset. Apply again once that
  reset has ended.

A refused apply sets ``REFUSED`` and leaves the stack untouched. An accepted
apply clears ``REFUSED``, copies the request into the ``_ACC`` registers and
``ACC_MODE``, sets ``BUSY`` and starts the re-bifurcation sequence
described under Resets. Applying the mode already in force is allowed and resets the
stack with the new split. An internal reset that starts in the cycle after an
accepted apply, or while its sequence runs, cuts the sequence short. The
stack then takes the accepted mode and split during that reset, and ``BUSY``
stays set until the reset ends.

``STACKn_STATUS`` (0x0124, 0x0144)

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 0
     - ``BUSY``
     - RO
     - 0
     - The stack is changing mode. Set in the cycle after an accepted apply,
       cleared when the stack leaves reset with the new mode.
   * - 1
     - ``REFUSED``
     - RO
     - 0
     - The last apply was refused.
   * - 2
     - ``TIMEOUT``
     - RO
     - 0
     - The drain timer of the last sequence expired, so the stack was reset
       with TLPs still buffered. Cleared when the next sequence starts.
   * - 5:4
     - ``ACC_MODE``
     - RO
     - 0
     - Mode accepted by the last apply.
   * - 9:8
     - ``CUR_MODE``
     - RO
     - 0
     - Mode in force, reported by the stack.

``STACKn_P_CREDIT`` (0x0128, 0x0148) and ``STACKn_CPL_CREDIT`` (0x012C,
0x014C) hold the requested split, ``STACKn_P_CREDIT_ACC`` (0x0130, 0x0150) and
``STACKn_CPL_CREDIT_ACC`` (0x0134, 0x0154) the split accepted by the last
apply, which is the split in force once ``BUSY`` is clear. All four have the
layout below, with P for posted and CPL for completion credits. The request
registers are RW and the ``_ACC`` registers RO.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - 11:0
     - ``HDR``
     - RW
     - 320 (P and CPL)
     - Header credits of an x16 port. Bits 1:0 read 0 and ignore writes.
   * - 31:16
     - ``DATA``
     - RW
     - 2048 (P), 1152 (CPL)
     - Data credits of an x16 port. Bits 17:16 read 0 and ignore writes.

Non-posted credits are fixed at 64 header and 64 data credits for an x16 port.
In 2x8 mode each port gets half of every value and in 4x4 mode a quarter. The
values are multiples of 4, so every share is a whole number of credits. A
share above 127 headers or 2,047 data credits is advertised with the smallest
scale factor that holds it, rounded down to a multiple of that factor, when
Scaled FC is in use on the link, and as 127 or 2,047 otherwise.

Port error status
-----------------

``PORTp_ERR_STATUS`` (0x0400 + 0x10p), ports 0 to 8. Every field is W1C with
reset 0. The error handling table gives, for each error, where it is detected and
what the switch does. Bits that cannot occur on port 0 read 0 there.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Bits
     - Field
     - Type
     - Reset
     - Set when the port
   * - 0
     - ``BAD_TLP``
     - W1C
     - 0
     - received a TLP with a bad LCRC.
   * - 1
     - ``BAD_DLLP``
     - W1C
     - 0
     - received a DLLP with a bad CRC.
   * - 2
     - ``REPLAY_ROLLOVER``
     - W1C
     - 0
     - rolled REPLAY_NUM over.
   * - 3
     - ``REPLAY_TIMEOUT``
     - W1C
     - 0
     - had REPLAY_TIMER expire.
   * - 4
     - ``RX_OVERFLOW``
     - W1C
     - 0
     - received a TLP beyond the credits it advertised.
   * - 5
     - ``MALFORMED``
     - W1C
     - 0
     - received a malformed TLP.
   * - 6
     - ``UNEXP_CPL``
     - W1C
     - 0
     - received a completion that nothing expects.
   * - 7
     - ``UR``
     - W1C
     - 0
     - received a request that the switch handled as Unsupported Request.
   * - 8
     - ``ACS_VIOLATION``
     - W1C
     - 0
     - received a request that ACS blocked (downstream ports).
   * - 9
     - ``SURPRISE_DOWN``
     - W1C
     - 0
     - left DL_Active without Link Disable, hot reset or containment
       (downstream ports).
   * - 10
     - ``DL_PROTOCOL``
     - W1C
     - 0
     - saw a data link protocol error (an out-of-range Ack or Nak, or an
       UpdateFC whose field for a type that the partner made infinite is not
       0).
   * - 11
     - ``ACKNAK_RANGE``
     - W1C
     - 0
     - received an Ack or Nak outside its outstanding range.

Hand-off to the other units
---------------------------

``kus_csr`` drives the shared structures of ``rtl/kus_pkg.sv`` from these
fields. Every output is registered and changes in the cycle after the write.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Structure field
     - Register field
   * - ``csr_dl_t.replay_timer``
     - ``REPLAY_TIMER[15:0]``
   * - ``csr_dl_t.acknak_timer``
     - ``ACKNAK_LATENCY[15:0]``
   * - ``csr_dl_t.fc_init_period``
     - ``FC_INIT_PERIOD[15:0]``
   * - ``csr_dl_t.fc_update_period``
     - ``FC_UPDATE_PERIOD[15:0]``
   * - ``csr_dl_t.l1_idle``
     - ``L1_IDLE[15:0]``
   * - ``csr_dl_t.scaled_fc_en``
     - ``GLOBAL_CTRL.SCALED_FC_EN``
   * - ``csr_dl_t.ct_enable``
     - ``GLOBAL_CTRL.CT_EN``
   * - ``csr_dl_t.ct_margin``
     - ``GLOBAL_CTRL.CT_MARGIN``
   * - ``csr_stack_t.bif_mode`` (stack n)
     - ``STACKn_STATUS.ACC_MODE``
   * - ``csr_stack_t.bif_apply`` (stack n)
     - One-cycle pulse for an accepted ``STACKn_CTRL.APPLY``
   * - ``csr_stack_t.p_hdr``, ``p_data`` (stack n)
     - ``STACKn_P_CREDIT_ACC`` bits 11:0 and 31:16
   * - ``csr_stack_t.cpl_hdr``, ``cpl_data`` (stack n)
     - ``STACKn_CPL_CREDIT_ACC`` bits 11:0 and 31:16
   * - ``o_bif_drain_limit``
     - ``BIF_DRAIN_LIMIT[15:0]``
   * - ``o_csr_stack[0]``
     - Constant: x16, no apply, 320/2048 and 320/1152
   * - ``o_weight[p]``
     - ``ARB_WEIGHTx`` byte of port p (0 replaced by 1)
   * - ``o_acs_global_en``
     - ``GLOBAL_CTRL.ACS_EN``
   * - ``o_dpc_trigger[p-1]``, ``o_dpc_release[p-1]``
     - Pulses from ``CONTAIN_TRIGGER`` and ``CONTAIN_RELEASE`` bit p
   * - ``o_dpc_presence_en[p-1]``, ``o_dpc_uncor_en[p-1]``
     - ``CONTAIN_CTRL`` bits p and 16+p

The timer fields are passed as written, and the units treat 0 as 1.
``bif_apply`` pulses in the same cycle as the ``_ACC`` registers and
``ACC_MODE`` take the accepted values, so the stack may sample them on the
pulse or at any time while ``BUSY`` is set.

Reset values of the timer limits
================================

The PCIe base specification sets the replay, AckNak latency and UpdateFC
limits by tables for each link rate, width and payload size. Those tables are
not at hand, so each limit is a register in core clock cycles, and its reset
value is derived from the figures of this design: a Gen5 x16 link carries
63 GB/s, which is 105 bytes per 600 MHz cycle, the Ack and UpdateFC round trip
is 500 ns (300 cycles), and the datapath moves one 128-byte beat per cycle.

- AckNak latency, 60 cycles (100 ns). The 32 KB replay buffer holds 520 ns of
  x16 traffic, so the transmission of a TLP and the arrival of its Ack must fit
  in the 500 ns round trip. One fifth of it is given to Ack coalescing, which
  leaves 400 ns for both PHYs, the flight time and both data link pipelines.
  One Ack every 60 cycles costs 0.4% of the x16 transmit segments.
- REPLAY_TIMER, 900 cycles (1.5 us). Three round trips, so an Ack that comes a
  whole round trip late causes no replay, while a lost Ack or Nak costs at most
  1.5 us before the replay starts.
- InitFC resend period, 1,200 cycles (2 us). InitFC1 and InitFC2 must be resent
  at least every 34 us (PCIe Daily Q&A, May 2022 archive, entry 2022.05.30),
  which is 20,400 cycles. The reset value keeps a lost InitFC to 2 us of
  link-up time.
- UpdateFC period, 60 cycles (100 ns). The 2,048 posted data credits of an x16
  port hold 520 ns of traffic, so a released credit must reach the partner
  within the 500 ns loop. One fifth of the loop is given to coalescing the
  releases of one type, and a keepalive of sixteen periods resends the latest
  limit within 1.6 us after a lost UpdateFC.
- L1 entry idle time, 6,000 cycles (10 us). 2.5 times the upper end of the L1
  exit latency that the upstream port reports (2 us to 4 us).
