==========================
Kuskokwim switch interface
==========================

Kuskokwim is a PCIe 5.0 switch with one x16 upstream port (port 0) and two
downstream stacks of 16 lanes. Each downstream stack runs as one x16 port,
two x8 ports or four x4 ports, so the switch has two to eight downstream
ports (ports 1 to 8). It forwards TLPs of virtual channel 0 between its ports
with their data link layer, flow control, routing and ordering, and it
presents one virtual PCI-to-PCI bridge per port to the host. Every traffic
class is carried on VC0 and forwarded with its TC unchanged.

The switch changes nothing in a forwarded TLP except the Type field of a
configuration request converted from Type 1 to Type 0. ECRC digests and the
EP bit are forwarded untouched and are not checked. The switch answers some
requests itself through its local port (port 9): configuration requests for
its bridges, requests that it does not support and requests that ACS blocks.
It also sends MSIs for slot events, error messages, Set_Slot_Power_Limit and
PME_TO_Ack.

The whole switch runs on one 600 MHz clock. Each port ends at a PHY that the
testbench models, through the receive stream packed by DW and the 128-byte
segment stream on transmit, both described below.
Everything in this document is seen at the ports, at the APB register port
and in the configuration space, and it is written so that a transaction-level
reference model can be built from it alone.

Operation at the ports
======================

A TLP enters at a port's PHY receive stream, passes that port's data link
layer (sequence and LCRC checks, Ack and Nak), and is stored in the ingress
buffer of its stack. It is routed, queued per egress port and class under the
ordering rules, and moved by the crossbar to the egress port when that port's
link partner has credits for it. The egress data link layer gives it a new
sequence number and LCRC, keeps it for replay until it is acknowledged, and
sends it to the PHY. With cut-through enabled, a TLP can leave before it has
fully arrived, once the rest of it can arrive at its source link's negotiated
speed and width before the egress copy needs it. From a link too slow for
that, for example a x16 link at 5 GT/s or less, a TLP is forwarded only once
it is complete.

Every accepted TLP leaves exactly once at the egress that the routing rules
give, or is answered or discarded by a rule below. A nullified frame (below)
does not count as leaving.

.. include:: ports.rst

.. include:: registers.rst

.. include:: config_space.rst

Routing
=======

Each TLP is routed once, when its header leaves the route queue of its
ingress stack, against one consistent version of every bridge's registers
and every port's state. A configuration write or a port state change takes
effect between two routing decisions (see Where requests meet).

In the rules below, B\ :sub:`p` is the bridge of port p, a *present* port is
one that exists in its stack's mode in force, and a port *can send* when it is
present, in DL_Active, not contained and not in a stack reset. A bridge
*claims* an address when the address lies in one of its windows (I/O window
for I/O requests, memory or prefetchable window for memory requests) and the
matching enable (I/O Space Enable or Memory Space Enable) is set and the
bridge is not in D3hot. Bus Master Enable is treated as 0 in D3hot.

Memory and I/O requests
-----------------------

Memory reads, writes, AtomicOps, I/O reads and I/O writes, and messages
routed by address, are routed by address. Both 3-DW and 4-DW headers are
compared on the full 64-bit address.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Received on
     - Destination
   * - Port 0
     - If B\ :sub:`0` claims the address, the lowest-numbered present
       downstream port whose bridge claims it. If B\ :sub:`0` claims it and no
       downstream bridge does, or B\ :sub:`0` does not claim it, the request is
       unsupported.
   * - Downstream port i
     - If the address lies in a window of B\ :sub:`i` itself (a window of the
       request's type, as for claiming), the request is unsupported, unless
       Upstream Forwarding applies (ACS below). Otherwise,
       if Bus Master Enable of B\ :sub:`i` is clear, the request is
       unsupported. Otherwise, the lowest-numbered present downstream port
       d ≠ i whose bridge claims the address (peer-to-peer). Otherwise, if the
       address lies in no window of B\ :sub:`0` and Bus Master Enable of
       B\ :sub:`0` is set, port 0. Otherwise the request is unsupported.

Windows of B\ :sub:`0` and B\ :sub:`i` in the two checks above are taken as
written, whatever the enables. Overlapping windows of two downstream bridges
are a software error, and the lowest port number wins.

Memory read lock requests (MRdLk) are unsupported. The switch does not take
part in locked transactions.

Completions, ID-routed messages and configuration requests
----------------------------------------------------------

These are routed by bus number: the Requester ID of a completion (bytes 8
and 9), or the target ID of an ID-routed message or configuration request
(bytes 8 and 9). *Range of p* means Secondary to Subordinate Bus Number of
B\ :sub:`p`, inclusive. A bridge whose Secondary Bus Number is 0 has not been
enumerated yet and holds no bus, so its range is empty. Without this rule,
completions for bus 0 would follow a port that software has not configured.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - TLP
     - Received on
     - Destination
   * - Completion
     - Port 0
     - The lowest-numbered present downstream port whose range holds the bus,
       provided the bus lies in the range of port 0 and is not the Secondary
       Bus Number of B\ :sub:`0`. Otherwise it is an unexpected completion and
       is discarded.
   * - Completion
     - Downstream port i
     - The bus equal to the Secondary Bus Number of B\ :sub:`0`, or in the
       range of port i itself, makes it an unexpected completion that is
       discarded (in the second case Upstream Forwarding sends it to port 0
       instead). Otherwise the lowest-numbered present downstream port
       d ≠ i whose range holds the bus (subject to P2P Completion Redirect).
       Otherwise port 0.
   * - ID-routed message
     - Port 0
     - As a completion from port 0. A message for the bus of the internal
       bus, or for B\ :sub:`0` itself, goes to the local port.
   * - ID-routed message
     - Downstream port i
     - As a completion from port i, except that a bus in no range goes to
       port 0 and a bus in the range of port i is unsupported (or sent to
       port 0 under Upstream Forwarding).
   * - Configuration request
     - Port 0
     - See Configuration requests.
   * - Configuration request
     - Downstream port i
     - Unsupported.

Completions and messages are not gated by Bus Master Enable.

Configuration requests
~~~~~~~~~~~~~~~~~~~~~~

A Type 0 request received on port 0 targets B\ :sub:`0` when its function
number is 0 and is unsupported otherwise, whatever its device number. A
Type 1 request received on port 0 with bus T is handled as follows:

1. T outside the range of port 0: unsupported.
2. T equal to the Secondary Bus Number of B\ :sub:`0`: the internal bus.
   Device D with function 0 targets B\ :sub:`D+1` when port D+1 is present.
   Any other device or function is unsupported.
3. T in the range of a present downstream port d (lowest first) and equal to
   its Secondary Bus Number: converted to Type 0 and sent to port d, unless
   the Device Number is not 0 and ARI Forwarding Enable of B\ :sub:`d` is
   clear, in which case it is unsupported. Only the Type field changes.
4. T in the range of port d but not its Secondary Bus Number: forwarded as
   Type 1 to port d.
5. Otherwise: unsupported.

Requests for the bridges are executed by the local port one at a time, in
the order received, and completed with the target bridge's ID as Completer
ID. For a Type 0 write to B\ :sub:`0` this is the ID it captures from that
write. A read gets a CplD with one DW, Byte Count 4 and Lower Address 0, and a
write gets a Cpl. Both have status SC and copy the Requester ID, Tag, TC and
attributes of the request.

Implicit routing
----------------

Messages with implicit routing (by the routing subfield of the Type):

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Routing
     - From port 0
     - From downstream port i
   * - 000 to root complex
     - Unsupported
     - Port 0, except error messages (below)
   * - 011 broadcast from root complex
     - A copy to every downstream port that can send, and to the local port
       when the switch acts on the message (PME_Turn_Off)
     - Unsupported
   * - 100 local, and reserved 110, 111
     - Local port
     - Local port
   * - 101 gathered to root complex
     - Unsupported
     - Local port (PME_TO_Ack gathering)

The local port acts on these messages and discards the rest:

* Set_Slot_Power_Limit received on port 0 sets the Captured Slot Power Limit
  fields of B\ :sub:`0`.
* PME_Turn_Off from port 0 is broadcast as above. The switch then sends one
  PME_TO_Ack (routing 101) from B\ :sub:`0` on port 0 once each downstream
  port that could send at the broadcast has returned a PME_TO_Ack or has
  stopped being able to send.
* Vendor_Defined Type 0 messages for the switch are unsupported. Type 1 ones
  are discarded silently.
* An ID-routed message from port 0 whose target is a function that does not
  exist (see Configuration requests: an absent bridge, devices 8 to 31 of the
  internal bus, any function other than 0) is unsupported, whatever its
  code. It is discarded and logged as an Unsupported Request in B\ :sub:`0`,
  and no completion is made.

ERR_COR, ERR_NONFATAL and ERR_FATAL received on downstream port i are sent to
port 0 only when SERR# Enable of Bridge Control is set in B\ :sub:`i` and in
B\ :sub:`0`, and discarded otherwise. A message sent on travels on path
(i, 0) and never passes a posted TLP that port i received before it. ERR_NONFATAL and ERR_FATAL set Received
System Error in the Secondary Status of B\ :sub:`i` either way.

A broadcast copy is queued as a posted TLP on the path from port 0 to each
receiving port, so it keeps its place behind every posted TLP queued earlier
on that path.

ACS
---

ACS acts only when the build has KUS_EN_ACS set and ``GLOBAL_CTRL.ACS_EN`` is
set, and then on TLPs received on downstream port i according to the ACS
Control of B\ :sub:`i`. The checks run in this order:

1. Source Validation: a request whose Requester ID bus is outside the range
   of port i is blocked.
2. Translation Blocking: a memory request whose AT field (bits 3:2 of byte 2)
   is not 00b is blocked.
3. P2P Request Redirect: a memory or I/O request that the rules above send to
   another downstream port is sent to port 0 instead, if Bus Master Enable
   of B\ :sub:`i` and B\ :sub:`0` is set, and is unsupported otherwise.
4. P2P Completion Redirect: a completion that the rules above send to another
   downstream port is sent to port 0 instead.
5. Upstream Forwarding: a request or completion whose address or bus falls in
   port i's own windows or range, which would be unsupported or unexpected,
   is sent to port 0 instead.

A blocked non-posted request is completed with Completer Abort, and a blocked
posted request is discarded. Both set ``ACS_VIOLATION`` of port i. ID-routed
messages are not redirected.

Requests the switch answers
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 38 31 31

   * - Case
     - Non-posted request
     - Posted request or completion
   * - No bridge claims it, or a rule above makes it unsupported
     - Completed with UR
     - Discarded (a completion is unexpected)
   * - Blocked by ACS
     - Completed with CA
     - Discarded
   * - Destination port cannot send (down, contained, absent or in a stack
       reset) at the routing decision
     - Completed with UR
     - Discarded
   * - Queued for a port that then goes down or is contained, including the
       port's egress FIFO
     - Completed with UR within 4,096 cycles of DL_Down
     - Discarded

A port counts as able to send for routing from the cycle after its queues in
every stack have left the flush mode of its last DL_Down, which is at most 36
cycles after DL_Active when the queues are not stalled. A request that reaches
routing earlier is completed with UR as above. One that reaches it later is
forwarded. The same holds when a port returns to DL_Active after a containment
release, because containment keeps the link down until the release.

A UR or CA completion is a Cpl without data. It copies the Requester ID, Tag,
TC and attributes of the request, has Byte Count 4, Lower Address 0 and no
digest, and carries as Completer ID the ID of the bridge of the port on which
the request was received. For requests, the first three cases set ``UR`` (or
``ACS_VIOLATION``) of that ingress port and the matching Device Status bits of
its bridge. A completion discarded in the first case sets ``UNEXP_CPL``, and
one discarded because its port cannot send logs nothing. The fourth case logs
nothing, since the request itself was good. A configuration request for a function
that does not exist on the internal bus (see Configuration requests) is
completed with UR in the first case, but sets neither ``UR`` nor Unsupported
Request Detected, because enumeration probes such functions.

Ordering
========

A *path* is a pair of ingress and egress port, the local port counting as
port 9 in both roles. Every TLP has one class: posted (P: memory writes and
messages), non-posted (NP: reads, I/O and configuration requests, AtomicOps)
or completion (Cpl). *Earlier* means received earlier on the ingress port.
The switch keeps these rules on every path:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Later TLP
     - Rule against an earlier TLP on the same path
   * - P
     - Never passes an earlier P. May pass any earlier NP or Cpl, and must be
       able to: a P is never blocked by NP or Cpl that cannot make progress.
   * - NP
     - Never passes an earlier P, unless its IDO bit is set and its
       Requester ID equals the Requester ID of no earlier P still queued on
       the path. Never passes an earlier NP. Order against Cpl is free.
   * - Cpl
     - Never passes an earlier P, unless its RO bit is set, or its IDO bit
       is set and its Completer ID equals the Requester ID of no earlier P
       still queued on the path. Never passes an earlier Cpl with the same
       Transaction ID (Requester ID and 10-bit Tag), so the completions of
       one request leave in order. May pass an earlier Cpl of another
       request. Order against NP is free.

The switch may keep order where a rule allows passing, so the reference model
accepts both outcomes there. Order between different paths is free. A posted
entry whose Requester ID the per-path table could not record counts as
matching every ID until it leaves, so the exception is then not taken on that
path.

Completions made by the local port travel on path (9, p), where p is the
ingress port of the request, and follow the same rules among the local
port's own TLPs on that path. For them, *earlier* means made earlier. The
local port makes a completion when routing answers a request with UR or CA,
when the flush of a port that cannot send answers a queued non-posted
request with UR, and when it executes a configuration request. These
sources run independently, and each answers a different request, so their
completions may leave port p in any order among themselves. For example, a
UR for a request that a re-bifurcation flushed may leave after the UR for a
later request that routing found unsupported. Each of them still never
passes a posted TLP that the local port made earlier for port p (an MSI or
a message), unless RO or IDO allows it as above.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two ingress ports write the same address through one egress port.
     - Order between the two paths is free. Each path keeps its own order.
   * - A configuration write changes bus numbers, a window, a command or
       ACS bit of a bridge.
     - It takes effect between two routing decisions. A TLP received on
       port 0 before the write is routed with the old value. A TLP received
       on any port after the write's completion has left port 0 is routed
       with the new value. Any other TLP may be routed with either, and each
       TLP is routed with one version as a whole. TLPs routed before keep
       their destination.
   * - A window is rewritten while writes that matched the old window are
       queued.
     - The queued writes leave at the port they were routed to. Later writes
       follow the new window.
   * - A read and a write of the same configuration register.
     - The local port executes configuration requests one at a time in the
       order of arrival on port 0, so the later request sees the earlier.
   * - Hardware sets an RW1C or W1C bit in the cycle in which software clears
       it.
     - The bit stays set.
   * - A counter counts in the cycle of a write to ``CNT_CLEAR``.
     - The counter reads 1.
   * - Two slot events of one port in one cycle.
     - Both status bits are set. At most one MSI is sent, for the one
       transition of the interrupt condition.
   * - DL_Down of a port in the cycle in which a TLP is transferred to it.
     - The TLP is in the port's egress FIFO and is drained: posted and
       completion discarded, non-posted completed with UR.
   * - A transfer toward a port began before the port's DL_Down and is
       still open when the port is up again.
     - The transfer writes nothing to the port's new link. The TLP is
       handled as one transferred to the port in the cycle of its DL_Down,
       and it holds none of the credits or egress FIFO space of the new
       link.
   * - DL_Down while a TLP is being transmitted on the port.
     - The TLP counts as sent. Its requester sees a completion timeout.
   * - The re-bifurcation drain timer expires while TLPs wait in the stack's
       egress FIFOs or in queues toward its ports.
     - The stack's ports are taken down at the expiry and treated as at
       DL_Down: posted and completion discarded, non-posted completed with
       UR, a TLP already being transmitted counts as sent.
   * - DL_Down of a source port while its TLP is being forwarded by cut
       through.
     - The egress copy is nullified and filled to its declared length. The
       TLP is discarded.
   * - A containment trigger and a release of one port in one cycle.
     - The trigger wins. The port stays contained.
   * - Containment triggers of one port with different reasons in one cycle.
     - The lowest reason code is recorded.
   * - An apply to a stack that is busy.
     - Ignored.
   * - A Nak and REPLAY_TIMER expiry in one cycle.
     - One replay, counted once.
   * - An Ack arrives during a replay.
     - It purges the acknowledged TLPs. The replay continues to its end,
       unless the Ack acknowledges every TLP sent, which ends the replay after
       the TLP in progress.
   * - A Nak arrives during a replay.
     - It purges through its sequence number, and one more replay of every
       unacknowledged TLP starts after the current one ends.
   * - REPLAY_NUM rolls over during a replay.
     - The TLP in progress is finished, the replay stops and retraining is
       requested. Once the link is back, every unacknowledged TLP is replayed.
   * - Two broadcasts, or a broadcast and a posted write, on one path.
     - Kept in order, as every P on one path.
   * - A new card appears at a port while host writes for the old card are
       still arriving.
     - Writes routed while the port could not send are discarded, and none
       reaches the new card.
   * - The partner's InitFC1 that completes the record and an InitFC2,
       UpdateFC, TLP, Ack or Nak in one receive beat, in any order.
     - The port becomes DL_Active, and the TLP is accepted and the Ack or Nak
       taken, as if each came after the InitFC1 (live beat, see Flow
       control).
   * - A TLP, Ack or Nak in an earlier beat than the value that completes
       the record.
     - Discarded silently, with no Ack or Nak for the TLP.
   * - A Data_Link_Feature and the InitFC1 that ends DL_Feature in one beat.
     - The Data_Link_Feature is taken, and the InitFC1 values are recorded
       with its Scaled FC.

Flow control
============

Each port advertises credits for P, NP and Cpl as follows, and never
advertises infinite credits.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Type
     - x16 (header / data)
     - x8
     - x4
   * - P
     - 320 / 2048
     - 160 / 1024
     - 80 / 512
   * - NP
     - 64 / 64
     - 32 / 32
     - 16 / 16
   * - Cpl
     - 320 / 1152
     - 160 / 576
     - 80 / 288

These are the reset values. The P and Cpl columns follow the split accepted
by the last apply of the stack's registers (port 0 always uses the reset
values). Scaled FC is in use on a link when
``GLOBAL_CTRL.SCALED_FC_EN`` was set at the port's DL_Feature and the partner's
Data_Link_Feature DLLP reported Scaled FC support. Then each header or data
value above the unscaled field is sent with the smallest of the scale
factors 4 and 16 that holds it, rounded down to a multiple of that factor,
and other values with factor 1. Without Scaled FC a partner is offered at
most 127 headers and 2,047 data credits per type. The receiver overflow check
uses the values actually advertised.

Initialization and updates:

* DL_Feature starts when PL_LinkUp rises. The port sends Data_Link_Feature
  DLLPs at once and then every ``FC_INIT_PERIOD``, with Feature Ack set once
  it has received the partner's, and it sends one more at once when the
  partner's first one arrives. It leaves DL_Feature for DL_Init when it has
  received a Data_Link_Feature DLLP with Feature Ack set and sent its own with
  Feature Ack set, or when it receives any InitFC1. That InitFC1 is recorded
  as below.
* In FC_INIT1 the port sends InitFC1-P, InitFC1-NP and InitFC1-Cpl back to
  back at once and then every ``FC_INIT_PERIOD``. It records the partner's
  value of each type from the first InitFC1 or InitFC2 of that type, a value
  of 0 meaning infinite. When all three are recorded and its own first set
  has been sent, it moves to FC_INIT2 and sends InitFC2 sets on the same
  period, until it receives an InitFC2, an UpdateFC or a TLP, which makes it
  DL_Active.
* TLPs are accepted from the partner in FC_INIT2 and DL_Active. The port
  sends TLPs only in DL_Active.
* In DL_Active an UpdateFC of a type is sent when its credits were released
  and ``FC_UPDATE_PERIOD`` cycles have passed since the first release not yet
  reported. It is sent at once, at the urgent priority, when before the
  release the partner had less than one header or less than 32 data credits
  of that type (one maximum TLP). It is sent without waiting for the period
  once the credits released since the last one exceed a sixteenth of the
  InitFC offer of the type (20 headers or 128 data credits of the x16 posted
  share). It is also sent when 16 periods pass without one. Each UpdateFC
  carries the current limit.
* UpdateFCs for a type that the partner made infinite must carry 0 in that
  field and are then ignored. A field other than 0 sets ``DL_PROTOCOL``.
* A transmitted TLP consumes the partner's credits of its class: one header
  and ceil(payload DW / 4) data credits. A TLP is sent only when the
  partner's limit covers it whole.

DLLPs and TLPs are taken in the order received, so whatever follows the DLLP
that completes the record is received in FC_INIT2. The port keeps that order
between receive beats but not inside one (a beat is 128 bytes at x16, 64 at x8
and 32 at x4), so the following rule decides where the order inside a beat
would matter. A beat is *live* when the port had sent its own first InitFC1
set before the beat arrived and, counting every InitFC1 and InitFC2 of the
beat, a value of every type is recorded by the end of the beat. Every DLLP
and TLP of a live beat counts as received in FC_INIT2 or later, wherever it
lies in the beat, and every one of an earlier beat counts as received in
FC_INIT1 or before. So in the beat that completes the record, an InitFC2, an
UpdateFC or a TLP makes the port DL_Active, an UpdateFC also raises the
limit, a TLP is accepted, and an Ack or Nak is taken. This holds for an
InitFC2 that itself completes the record. A partner that follows the
protocol sends no InitFC2, UpdateFC, TLP, Ack or Nak before its whole InitFC1
set, and nothing in answer to the port's set before that set arrives, so the
rule changes nothing for it. A Data_Link_Feature in the beat of the InitFC1
that ends DL_Feature counts as received in DL_Feature, and that InitFC1 is
recorded with the Scaled FC that the Data_Link_Feature reports. When the
record is complete before the port's own set has been sent, the port moves
to FC_INIT2 when the set is sent, and only the beats that arrive after that
are live.

When a port relinks while TLPs that it received before its DL_Down are still
in the ingress buffer, its InitFC values are its share less the credits those
TLPs hold. The held credits are returned by UpdateFC as the TLPs leave. The
port stays in DL_Init, sending nothing, while any remainder is below the
minimum: one header for each type, 32 data credits for P and Cpl and one for
NP.

Credits consumed and released return to their initial values whenever the
switch is idle.

Data link layer
===============

The data link layer follows the PCIe base specification as summarized in
PCIe Daily Q&A, May 2022 archive, entries 2022.05.19 to 2022.05.31. The rules
that a model needs are these.

Receiving TLPs
--------------

* A TLP received outside FC_INIT2 and DL_Active is discarded silently. Every
  TLP of a live beat (see Flow control) counts as received in FC_INIT2.
* A nullified TLP is discarded silently.
* A TLP with a bad LCRC is discarded and schedules a Nak, unless
  NAK_SCHEDULED is already set. ``BAD_TLP`` is set.
* A TLP with a good LCRC whose sequence number is NEXT_RCV_SEQ is accepted,
  advances NEXT_RCV_SEQ and clears NAK_SCHEDULED.
* A duplicate (NEXT_RCV_SEQ minus its sequence number, modulo 4096, from 1 to
  2048) is discarded and schedules an Ack, sent at once, naming the last
  accepted sequence number.
* Any other sequence number is a gap. The TLP is discarded and schedules a
  Nak unless NAK_SCHEDULED is set.
* A scheduled Nak is sent once and names NEXT_RCV_SEQ-1.
* The AckNak latency timer starts at the first accepted TLP that no Ack has
  named. When it reaches ``ACKNAK_LATENCY`` with NAK_SCHEDULED clear, one
  Ack naming the last accepted sequence number is sent. Acks name only
  TLPs whose LCRC has been checked good.
* A TLP passed on by cut-through before its LCRC was checked, that ends bad,
  was never received: it returns no credits and leaves the switch nullified.

Transmitting TLPs
-----------------

* Sequence numbers are assigned from NEXT_TRANSMIT_SEQ, modulo 4096. New TLPs
  wait while 2,048 are unacknowledged.
* An Ack or Nak received before FC_INIT2 (in DL_Inactive, DL_Feature or
  FC_INIT1, that is in a beat that is not live) is discarded silently and
  does not move ACKD_SEQ.
* An Ack or Nak is in range when its sequence number lies from ACKD_SEQ to
  NEXT_TRANSMIT_SEQ-1, modulo 4096, with ACKD_SEQ as the Acks and Naks
  received before it have left it, also within one beat. Out of range, it is
  ignored, sets ``ACKNAK_RANGE`` and ``DL_PROTOCOL``, is counted in
  ``PORTp_REPLAY_COUNT.ACKNAK_RANGE`` and is logged in ``ACKNAK_LOG``.
* An in-range Ack or Nak purges every TLP up to its sequence number. If it
  purges at least one, REPLAY_NUM is set to 0 and REPLAY_TIMER restarts, or
  stops when nothing is left.
* A Nak, or REPLAY_TIMER reaching ``REPLAY_TIMER``, replays every
  unacknowledged TLP in order, increments REPLAY_NUM and counts one replay.
  Expiry also sets ``REPLAY_TIMEOUT``. A Nak during a replay schedules one
  more replay after it. A Nak or expiry while a replay is scheduled and has
  not started joins that replay, so REPLAY_NUM counts each replay once.
* REPLAY_TIMER starts when a TLP is sent and it is not running, restarts when
  a replay starts, and holds while a retrain request is held or the link is
  in L1. A TLP, new or replayed, is sent in the cycle in which the segment
  that holds its end is accepted on the port's PHY transmit stream
  (``i_phy_tx_ready`` asserted). The restart of a replay comes when the
  replay's first TLP is sent. A TLP that has its sequence number but is not
  yet sent does not keep the timer running.
* When REPLAY_NUM rolls over from 3 to 0 the port requests retraining and
  sets ``REPLAY_ROLLOVER``. It keeps its replay buffer, REPLAY_NUM and
  REPLAY_TIMER, stays DL_Active, and replays only when the retrain is
  complete, even if the PHY keeps its transmit ready meanwhile.
* A TLP whose forwarding is aborted leaves with its LCRC inverted and the
  nullify marker set. Its sequence number, replay space and credits are
  returned, since the partner discards it.

Transmit priority
-----------------

The segments of each transmit beat are filled in this order, following PCIe
Daily Q&A, May 2022 archive, entries 2022.05.17 and 2022.05.18:

1. The rest of a packet in progress.
2. Nak.
3. Ack.
4. Urgent UpdateFC.
5. Replayed TLPs.
6. Other FC DLLPs (InitFC, other UpdateFCs).
7. New TLPs.
8. PM DLLPs, Data_Link_Feature and other DLLPs.

Nullified frames
----------------

A TLP forwarded by cut-through whose ingress LCRC fails, that the ingress
finds malformed after it started, or whose source link drops mid-packet,
leaves the switch nullified: its frame is filled without gaps up to the
length given in its framing DW, and only then ends with the LCRC inverted and
the nullify marker set. The fill bytes are unspecified. A nullified frame
takes no sequence number from the partner's point of view (the next TLP
reuses it) and consumes no credits. When the crossbar cannot keep up with a
TLP it started, it nullifies the copy the same way and sends the TLP again
later, so a model must ignore nullified frames and expect the good copy.

Errors
======

Each error sets its bit in ``PORTp_ERR_STATUS`` of the port where it is
detected and, in that port's bridge, the Device Status bit of its class.
The switch then sends one error message from that bridge's ID through port 0
when the bridge enables it: ERR_COR needs Correctable Error Reporting Enable,
ERR_NONFATAL needs Non-Fatal Error Reporting Enable or SERR# Enable, ERR_FATAL
needs Fatal Error Reporting Enable or SERR# Enable, and the ERR_NONFATAL of an
unsupported request needs SERR# Enable, or Unsupported Request Reporting
Enable together with Non-Fatal Error Reporting Enable. For a downstream
bridge, Bridge Control SERR# Enable of B\ :sub:`0` must also be
set. ERR_NONFATAL and ERR_FATAL set Signaled System Error in the bridge's
Status when its SERR# Enable is set. While a message of one class from one
bridge waits in the local port, further errors of that class there send no
second message.

.. list-table::
   :header-rows: 1
   :widths: 19 15 30 19 17

   * - Error
     - Detected at
     - Action
     - Logged as
     - Message
   * - Bad LCRC
     - Receiving port
     - Discard, Nak. A cut-through copy is nullified.
     - ``BAD_TLP``, correctable
     - ERR_COR
   * - Bad DLLP CRC
     - Receiving port
     - Discard the DLLP.
     - ``BAD_DLLP``, correctable
     - ERR_COR
   * - REPLAY_TIMER expiry
     - Transmitting port
     - Replay.
     - ``REPLAY_TIMEOUT``, correctable
     - ERR_COR
   * - REPLAY_NUM rollover
     - Transmitting port
     - Retrain, then replay.
     - ``REPLAY_ROLLOVER``, correctable
     - ERR_COR
   * - Out-of-range Ack or Nak
     - Transmitting port
     - Ignore the DLLP.
     - ``ACKNAK_RANGE``, ``DL_PROTOCOL``, ``ACKNAK_LOG``, fatal
     - ERR_FATAL
   * - Receiver overflow
     - Receiving port
     - Discard the TLP. It consumes and returns no credits.
     - ``RX_OVERFLOW``, fatal
     - ERR_FATAL
   * - Receive FIFO overflow
     - Receiving port
     - Lose the row. The TLPs around it fail the LCRC check and are
       replayed.
     - ``PORTp_RX_FIFO_LOST`` only
     - None
   * - Malformed TLP
     - Receiving port
     - Discard the TLP and return its credits. A cut-through copy is
       nullified.
     - ``MALFORMED``, fatal
     - ERR_FATAL
   * - Unexpected completion
     - Receiving port
     - Discard.
     - ``UNEXP_CPL``, non-fatal
     - ERR_NONFATAL
   * - Unsupported request
     - Receiving port
     - NP: UR completion. P: discard.
     - ``UR``, non-fatal, Unsupported Request Detected
     - ERR_NONFATAL
   * - ACS violation
     - Receiving downstream port
     - NP: CA completion. P: discard.
     - ``ACS_VIOLATION``, non-fatal, Signaled Target Abort
     - ERR_NONFATAL
   * - Surprise down
     - Downstream port
     - DL_Down handling, and containment when enabled.
     - ``SURPRISE_DOWN``, fatal
     - ERR_FATAL

Malformed covers: a Fmt and Type pair that is reserved or carries a TLP
prefix, a Length that disagrees with the received payload, a payload above
512 bytes, TD set without room for the digest in the frame, byte enables
against the rules for the request, a memory request that crosses a 4 KB
boundary, and a TLP type not allowed on the receiving port's direction. A
surprise down is a downstream port leaving DL_Active while its link is not
disabled, its slot power is on, and it is not in hot reset, containment or
a stack reset. Poisoned TLPs are forwarded without being logged.

Resets
======

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - What it does
   * - Global reset (``i_rst_n`` low)
     - Resets everything, the register block included. While it is low no
       port accepts anything: receive beats are ignored, transmit beats are
       invalid, APB transfers do not complete, every ``o_pl_*`` request is
       low, ``o_phy_rst_n`` is low and slot power is off. In the cycle after
       it rises, every port accepts traffic in its reset state, slot power
       turns on and the links start training. A packet that was being
       transmitted when ``i_rst_n`` fell is never completed: the beat taken at
       the first reset edge is its last. A PHY that keeps its link through
       the global reset (the upstream PHY, whose reset is not
       ``o_phy_rst_n``) must end that packet itself, with EDB so that the
       partner discards it, and must take the next valid transmit segment as
       the start of a new packet. The first valid segment after the reset
       always carries a start.
   * - Stack reset (re-bifurcation)
     - An accepted apply disables every link of the stack, which goes
       through DL_Down handling below. From the apply on, routing treats the
       stack's ports as unable to send. When no queue holds an entry for the
       stack's ports, its ingress buffer is empty and no crossbar transfer
       touches it, the stack is held in reset with ``o_phy_rst_n`` low for 16
       cycles, during which its PHY streams and crossbar ports accept
       nothing. The mode changes, every bridge of the stack returns to its
       reset values or becomes absent, containment of the stack's ports is
       released, and the links train again. Other stacks run throughout.
   * - Upstream hot reset or DL_Down of port 0
     - Resets every unit except the register block, which keeps all its
       values (the configuration space has no sticky bits). Every downstream
       link is sent hot reset while the internal reset lasts: while
       ``i_pl_hot_reset[0]`` is high and for at least 16 cycles, with
       ``o_pl_hot_reset`` high. ``o_phy_rst_n``, slot power and
       ``o_hp_perst_n`` stay high, because the PHYs send the hot reset and
       the cards take it in band. Every TLP in the switch is discarded
       without UR, every containment is released, and the stacks keep their
       accepted modes. A stack whose mode register differs from the mode in
       force (a change that the reset cut short) takes the new mode and
       holds ``o_phy_rst_n`` low from the second cycle of the reset to its
       end.
   * - DL_Down of a downstream port
     - Purges the port's data link state (sequence numbers, replay buffer,
       NAK_SCHEDULED, timers) and resets its credits. Queued posted TLPs and
       completions for the port are discarded. Queued non-posted requests,
       including those in its egress FIFO whose transmission has not
       started, are completed with UR within 4,096 cycles. TLPs already in
       its replay buffer count as sent. TLPs received from the port that had
       fully arrived are forwarded. One arriving is aborted. Its queues stay
       in flush mode until it is DL_Active again, so no TLP routed before
       that reaches the port. No other port waits on any of this.
   * - Containment of a downstream port
     - As DL_Down of the port, with the link held disabled until software
       releases it. TLPs from the port that end after the trigger are
       discarded.

Secondary Bus Reset of a bridge acts as hot reset of the links below it (see
Configuration space). It leaves slot power, ``o_hp_perst_n`` and
``o_phy_rst_n`` as they are, so the card gets a hot reset and no fundamental
reset. No port accepts a transfer while the logic behind it is in reset.

Hot-plug and containment
========================

The slot pins and registers are described under Configuration space. At the
ports:

* Power Controller Control drives ``o_hp_pwr_en``. Turning power off makes
  the link drop without a surprise down. ``o_hp_perst_n`` rises 64 cycles
  after power is turned on.
* Link Disable drives ``o_pl_link_disable`` and Retrain Link
  ``o_pl_retrain``. The port leaves DL_Active two cycles after Link Disable
  is set, even if the PHY keeps PL_LinkUp high, and takes nothing from its
  link until Link Disable is cleared. Containment and slot power off hold
  the port down in the same way. A retrain request is held until the PHY pulses
  ``i_pl_recovered`` at the end of Recovery or drops and raises PL_LinkUp,
  and Link Training in the bridge's Link Status clears at the same time, so
  a retrain to the same speed and width with PL_LinkUp held completes
  within one cycle of the PHY's return to L0. A PHY model must pulse
  ``i_pl_recovered`` for one cycle at every return to L0 from Recovery.
* A downstream port sends Set_Slot_Power_Limit (message code 0x50, local
  routing, one DW holding the value in bits 7:0 and the scale in bits 9:8)
  from its bridge's ID when it enters DL_Active and after each write to
  Slot Capabilities while it is DL_Active.
* Containment triggers by ``CONTAIN_TRIGGER``, by surprise down or an
  uncorrectable error when ``UNCOR_EN`` is set, and by presence detect
  falling while slot power is on when ``PRESENCE_EN`` is set. It sets
  ``CONTAINED`` and ``CONTAIN_EVENT``, records the reason, forces the link
  down and flushes the port as on DL_Down. ``CONTAIN_RELEASE`` clears it,
  after which the link trains again unless Link Disable is set.

Power management
================

When the build has KUS_EN_ASPM_L1 set:

* Port 0 requests ASPM L1 (PM_Active_State_Request_L1 until PM_Request_Ack)
  when ASPM L1 is enabled in its Link Control, it has been idle for
  ``L1_IDLE`` cycles (nothing queued for it, no TLP received, nothing
  unacknowledged; DLLPs sent or received do not restart the count), and every
  present downstream port is in L1 or not DL_Active.
* A downstream port accepts its partner's PM_Active_State_Request_L1 with
  PM_Request_Ack when ASPM L1 is enabled in its Link Control and nothing is
  queued for it. It then starts no new TLP toward the port until the link
  has left L1. Otherwise it answers with a PM_Active_State_Nak message, at
  most one every 256 cycles while the partner repeats its request.
* Port 0 abandons its ASPM L1 request and stays in L0 when the host's port
  answers it with PM_Active_State_Nak. The message ends at the switch, and
  port 0 asks again after another ``L1_IDLE`` idle cycles.

Without KUS_EN_ASPM_L1, port 0 never requests ASPM L1 and a downstream port
answers its partner's PM_Active_State_Request_L1 with PM_Active_State_Nak in
the same way.

In both builds, a downstream port accepts PM_Enter_L1 from its partner (a
device in D3hot) the same way, and port 0 sends PM_Enter_L1 when B\ :sub:`0`
is in D3hot and the port has been idle for ``L1_IDLE`` cycles, as for ASPM
L1. A TLP queued for a port in L1 wakes it.
Traffic to a port in L1 or retraining waits in its queues without blocking
any other queue.

Performance
===========

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Target
     - Value
     - How it is measured
   * - Unloaded latency of a 64-byte read request
     - at most 48 cycles
     - From the cycle its first segment is on the ingress PHY receive stream
       to the cycle its first segment is accepted on the egress PHY transmit
       stream, all queues empty and credits available, x16 to x16.
   * - Egress beat utilization
     - at least 90%
     - Segments carrying TLP or DLLP bytes, over all segment slots of the
       cycles in which the PHY was ready, per egress port, over 20,000
       cycles of saturating random traffic with all stacks at x16 and the PHY
       model pacing each link at its line rate. The traffic is memory writes
       with lengths drawn uniformly from 1 to 128 DW. The TLP-only share is
       reported beside it.
   * - Throughput kept while one port is removed, retrained or
       re-bifurcated
     - at least 90%
     - Throughput of every other path during the disturbance over its
       undisturbed throughput. The test states its Recovery time and
       offered load.
   * - UR for queued non-posted requests of a port that goes down
     - within 4,096 cycles
     - From DL_Down to the last UR completion leaving the local port.

These are the limits of this design:

* The receive FIFO of a slot sends every TLP on from a new 32-byte segment,
  up to four segments per cycle per stack, so short TLPs at line rate build
  a backlog in it (a 36-byte frame takes two segments). The backlog is
  bounded by the advertised header credits, as ``doc/dll.rst`` derives.
* Routing makes one decision per cycle per stack, which matches an x16 link
  only for TLPs of 105 link bytes or more (a 64-byte write reaches 84% of
  line rate).
* Flow control is per ingress port, so traffic held for a retraining port
  stalls other paths from the same sources once it fills their buffer share,
  about 4 us at an even share of an x16 port.

Choices made by this specification
==================================

These points are not fixed by the requirements or the PCIe base
specification and are settled here:

* Every UR or CA completion carries the ID of the ingress port's bridge.
* MRdLk is unsupported, and AtomicOps are routed like other memory requests
  without AtomicOp routing support being reported.
* Payload size is checked against 512 bytes, not the programmed
  Max_Payload_Size.
* An Ack during a replay shortens it only when it acknowledges every TLP
  sent, and a Nak during a replay adds one more.
* ID-routed messages are never redirected by ACS, and P2P Completion
  Redirect applies to every peer completion.
* Error messages are coalesced per bridge and class while one waits.
* Re-bifurcation returns every bridge of the stack to reset values, and
  upstream hot reset releases containment.
* No configuration bit is sticky, and the register block is not reset by an
  upstream hot reset.
* PCI-PM L1 is built in both builds, and ASPM L1 only with KUS_EN_ASPM_L1.
