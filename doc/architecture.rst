Architecture
============

The switch is built from three stacks of 16 lanes that share one crossbar.
Stack 0 holds the upstream port. Stacks 1 and 2 each hold four port slots
that serve every bifurcation mode with the same hardware. Every datapath
carries 32-byte segments, four to a 128-byte beat, on one 600 MHz clock. The
stream, frame and port definitions are in ``doc/ports.rst`` and the behaviour
at the ports in ``doc/interface.rst``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Unit
     - Count
     - Job
   * - ``kus_stack``
     - 3
     - The slots' data link units, the replay RAM banks, the egress FIFOs and
       the re-bifurcation sequencer of one stack.
   * - ``kus_dll_rx``
     - 1 per slot
     - LCRC, sequence and DLLP CRC checks, duplicate discard, Ack coalescing
       and Nak scheduling.
   * - ``kus_dll_tx``
     - 1 per slot
     - Sequence numbers, LCRC, replay buffer and replay, DLLP priority.
   * - ``kus_dlcm``
     - 1 per slot
     - DLCMSM, Data Link Feature exchange, InitFC and UpdateFC, L1
       handshakes, purge at DL_Down.
   * - ``kus_ing``
     - 3
     - TLP checks, shared ingress buffer and credit accounting.
   * - ``kus_route``
     - 3
     - One routing decision per cycle per stack.
   * - ``kus_voq``
     - 4
     - Ordering queues per ingress slot, egress port and class, one per
       stack and one for the local port.
   * - ``kus_xbar``
     - 1
     - Four sources to four sinks, credits, arbitration and cut-through.
   * - ``kus_cfg``
     - 1
     - The nine virtual bridges and the local port.
   * - ``kus_hpc``
     - 1
     - Slot hot-plug controllers, surprise down, containment, switch reset.
   * - ``kus_csr``
     - 1
     - APB register block.

A slot's data link units are built at the slot's maximum width (4, 1, 2 and 1
segments for slots 0 to 3). A slot running narrower sees beats with fewer
valid segments. Stack 0 builds slot 0 only.

Data link layer
---------------

The receiver checks up to four packets per beat. LCRC is computed per
segment and combined across the segments of a frame over at least two
pipeline stages. A TLP with the expected sequence number is passed to the
ingress buffer from its first checked segment and marked good or bad at its
end. Because the LCRC of one TLP is known only after later TLPs of the same
beat have been passed on, NEXT_RCV_SEQ advances speculatively at each
accepted start. A TLP that ends bad rewinds NEXT_RCV_SEQ to its own sequence
number, and every later TLP already passed on is ended bad without a Nak of
its own, so the replay delivers each TLP once and in order. Acks name only
sequence numbers whose LCRC has been confirmed, and a TLP ended bad by the
data link layer returns no credits.

The replay RAM of a stack is four single-port banks of 256 words of 256 bits
(8 KB each). A slot owns the banks of its segments in the mode in force
(``doc/ports.rst``) and interleaves its frames across them by segment, so it
writes as many segments per cycle as its width and every mode has 32 KB per
stack. In 2x8 mode slot 2 owns banks 2 and 3. Frames are packed back to back
in a circular buffer and an index table maps each unacknowledged sequence
number to its first segment. New TLPs and a replay never use the banks in the
same cycle: a replay waits for the TLP in progress and new TLPs wait for the
replay. An Ack during a replay moves ACKD_SEQ but the replay reads on, which
is safe because no new TLP can reuse the space until the replay ends.

The sizes follow from the line rate. Gen5 x16 carries 63 GB/s, or 105 bytes
per cycle, against the 128 bytes of a beat. Over the 500 ns Ack round trip
that is 31.5 KB, hence 32 KB of replay per x16.

Ingress buffer
--------------

Each stack has one ingress buffer shared by its slots. Headers and payload
are stored apart.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Store
     - Size
     - Contents
   * - Header store
     - 736 entries in 4 banks of 184 (1R1W)
     - The 4-DW header, the ECRC digest when TD is set, the payload length
       and a map of up to 16 cell numbers.
   * - Payload memory
     - 2,048 cells of 32 bytes in 4 banks of 512 (1R1W), 64 KB
     - Payload only. Cell c is in bank c[1:0].

Both stores are freed out of order through per-bank free lists, so a TLP
stalled at one egress never holds space that other TLPs need. The digest
sits in the header entry, so a TLP of d data credits takes at most (d+1)/2
cells and the worst case of one credit type is half the sum of its header
and data credits.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 40

   * - Type
     - Header credits (x16)
     - Data credits (x16)
     - Worst-case cells
   * - P
     - 320
     - 2,048
     - 1,184
   * - NP
     - 64
     - 64
     - 64
   * - Cpl
     - 320
     - 1,152
     - 736
   * - Total
     - 704
     - 3,264
     - 1,984

The header store has 32 entries and the payload memory 64 cells beyond the
advertised worst case. A x8 slot gets half of every credit and a x4 slot a
quarter, so the total per stack is the same in every mode. The P and Cpl
split is a per-stack register checked against the 1,984 cells and 704
headers. The header credits cover 600 million TLPs per second (one routing
decision per cycle) over a 500 ns UpdateFC loop, which is 300 headers. The
posted data credits cover 63 GB/s over the same loop, one past the 2,047 of
the unscaled field, which is why Scaled FC is needed.

The buffer checks up to four TLPs per beat as they arrive. Checks that need
the whole TLP finish at its end and mark it bad then. A header entry and its
cells are freed only when ``kus_voq`` releases the entry. A TLP that ends
bad after its header entered the route queue is reported once on the bad
channel. If the queue holds it, the queue unlinks it at once (the lists are
doubly linked) and releases it. If a crossbar transfer of it is in progress,
the transfer aborts, the egress copy is nullified and the queue releases it.
The entry is therefore never freed while a queue still links it.

Placement and the bank guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TLP of n cells writes its cells in consecutive banks from a first bank b,
so any four consecutive cells sit in four banks and one read returns 128
bytes. Writing n = 4q + r, every bank gets q cells and the r leftover cells go
to banks b to b+r-1. The banks are ranked by their free cell counts, sampled
once per cycle, from the freest (rank 0) to the least free (rank 3), ties
going to the lower bank number. The TLPs that start in one beat are taken in
order, and TLP j (0 to 3) is placed as follows:

* It prefers the bank of rank j, so TLPs of one beat start in distinct banks
  in order of free space.
* If r is not 0 and the leftover cells from the preferred bank would reach
  the least free bank, it starts at the bank after the least free bank
  instead, so its leftovers avoid the least free bank.

Header entries are placed the same way, one entry per TLP, so the headers of
one beat take distinct banks in order of free space. A write that finds its
bank port busy waits in a skid buffer of a few entries.

Credits are returned to a link partner only while the guard holds: with T
the worst-case cells of all credits outstanding at the stack's partners (half
the sum of outstanding header and data credits, over every slot and type),
the least free bank has at least ceil(T/4) + 8 free cells. The header store
has the same guard with the outstanding header credits and a margin of 4
entries.

The argument that no write finds its bank full while credits are
outstanding runs as follows.

1. *Whole rounds are fair.* The q whole rounds of a TLP take the same number
   of cells from every bank, a quarter of the round cells.
2. *Leftovers spare the least free bank.* The least free bank receives no
   leftover cell, so it loses only q, at most n/4, per TLP. Another bank
   loses at most q+1 and can fall below the least free one only by that one
   cell, after which it is the least free bank and is spared in turn. Banks
   that start level therefore stay within one cell of a quarter of what
   arrived, and a bank that starts freer only absorbs leftovers until it is
   level with the others.
3. *Placements from one sample.* TLPs placed from the same sample do not see
   each other's cells, so each can put one leftover cell into a bank that has
   just become the least free. With up to four starts per beat and counts at
   most one cycle old, at most eight TLPs are placed from one sample, which
   costs the least free bank at most eight cells beyond its quarter.
4. *The guard covers the rest.* Every cell that can still arrive is paid for
   by an outstanding credit, so at most T cells arrive before the guard is
   checked again, and frees only add space. The least free bank holds at
   least T/4 + 8 cells and can lose at most T/4 + 8 of them, so no write
   finds a bank full.
5. *The guard does not starve traffic.* An empty buffer has 512 free cells
   per bank against 1,984/4 + 8 = 504 for a full advertisement, so the guard
   holds credits back only when frees out of order have left the banks more
   than 8 cells apart. New cells go to the freer banks first, which levels
   them again.

The failing cases that shaped the rule are these. Strict rotation put every
completion header of a repeating four-TLP pattern in one bank, so the guard
held back every header credit while those completions were stalled. With the
first bank chosen as the freest bank alone, the leftovers of two-cell and
six-cell TLPs that started in bank 3 all landed in bank 0: starting from 64
stalled one-cell NP writes placed 32, 16, 16 and 0 (free cells 480, 496, 496
and 512), 480 two-cell and 160 six-cell posted TLPs put 488 cells into bank 0
while the guard was satisfied. Under the rule above the leftovers of those
TLPs avoid the least free bank, and the argument bounds every bank.

The guard can still hold credits back when frees out of order leave the
banks more than 8 cells apart. It then delays credits and loses nothing. The
directed test of the stalled-completion pattern checks that posted traffic
keeps flowing.

Routing
-------

``kus_route`` makes one decision per cycle per stack from a snapshot of the
routing state that ``kus_cfg`` exports (``rt_snapshot_t``: bus numbers,
windows, enables and ACS controls of every bridge) and the port states. A
decision reads one version of the snapshot, and a configuration write
changes the snapshot in one cycle, so writes fall between decisions. The
window compares are pipelined over six cycles. Ports that are down,
contained or absent are unsupported destinations, so nothing new is queued
for a port that cannot send. A Type 1 request converted to Type 0 with a
Device Number other than 0 is unsupported unless ARI Forwarding is enabled,
so an endpoint that ignores the Device Number cannot appear 32 times.

One decision per cycle is 600 million TLPs per second. That matches an x16
link only for TLPs of 105 link bytes or more. A 64-byte write with a 4-DW
header is 88 link bytes and reaches 84% of line rate. Larger TLPs have the
beat's 22% headroom in bytes.

Queues and ordering
-------------------

Each ``kus_voq`` keeps doubly linked queues over header entries, one per
ingress slot, egress port (0 to 9) and class. Posted, non-posted and
completion TLPs have separate queues, credits and buffer shares, so a posted
TLP never waits on the other classes. Every NP and Cpl entry records how many
posted entries were queued before it on its path and is eligible once those
have left, unless it is a completion with RO, or it has IDO and none of those
posted entries carries its ID (Requester ID of a request, Completer ID of a
completion). A queue keeps its first three nodes and the information of its
first two entries in registers, so it can be popped once per cycle, and a
started entry waits among the instance's open transfers (up to eight, ended
in order) until its transfer commits, drops or is retried.

The IDs of queued posted entries are kept in a small table per path. A
posted entry that finds the table full is flagged and counted on its path,
and while that count is not zero every ID on the path counts as matching, so
an IDO entry cannot pass a write whose ID was not recorded. The count falls
when a flagged entry leaves.

A broadcast from port 0 becomes one posted entry on the path to each
downstream port that can send. The copies take queue nodes from a spare pool
and share one header entry, freed when the last copy leaves, so each copy
keeps its place among the posted writes of its path. The local port's TLPs
have their own ``kus_voq`` instance queued per egress port and class, so a
local TLP for a port that is down is flushed like any other and blocks
nothing.

When an egress port goes down or is contained, the queues walk its entries at
one entry per cycle. Posted and completion entries are released and their
ingress credits returned, and each non-posted entry is passed to the local
port, which completes it with UR. A walk over all three stacks is at most
3 x 736 = 2,208 entries, inside the 4,096 cycles allowed. The port's queues
stay in flush mode, handling arrivals the same way, until the port is
DL_Active again and the route pipeline holds no decision made before that.

Crossbar
--------

``kus_xbar`` connects four sources (three ingress stacks and the local port)
to four sinks (three egress stacks and the local port). A source is a
pipeline with up to eight TLPs in flight: it admits at most one TLP per cycle
and reads its header entry at once, so the header of the next TLP is read
while the cells of the current one are read. Cell reads run a few beats ahead
into a staging buffer of 32 cells, scheduled per payload bank oldest first,
and every TLP starts at the next free segment after the end of the previous
one of its burst. A source therefore sends four segments per cycle for TLPs of
four segments or more and one TLP start per cycle for shorter ones, and an
egress stack takes one beat per cycle for one of its ports. Transfers end in
order per source with commit, drop or retry; a retry ends every younger TLP
of the source with it, before any of their beats was sent, and the queues put
them all back in their order.

The request, grant and accept round runs over registered stages. An egress
stack grants in round robin among its ports that have room, and among
ingress ports by deficit round robin with the weights of the register map as
quanta. A grant binds a burst of TLPs from one ingress slot to one egress
port, packed back to back by segment, until the quantum is spent or no
eligible TLP is left. The next burst of a sink is granted while the TLPs of
the previous one are still in the previous source's pipeline, and a sink
takes the beats of its bursts in grant order. A sink that changes source
loses at most one beat when the next source is free, but waits while that
source finishes a burst toward another stack, so the quanta of an x16 port
are twice the weights. Credits, FIFO space and deficit are taken in the one
stage that admits a TLP, against the limit less what is consumed and
reserved, and the next admission sees them. A reservation becomes
consumption when the frame has been sent and is released when the TLP is
skipped before its first beat, retried or aborted, never taken at a grant
that a source declines, so a source granted by two sinks loses nothing at the
one it declines.

A head TLP is eligible when ordering allows it, its egress port can send and
is not entering L1, the port's FIFO can take the whole TLP and the partner's
header and data credits cover it.

Cut-through
~~~~~~~~~~~

A TLP arrives no faster than its slot's width and its link's negotiated
speed and width allow, and a PHY may hand a slower link over a whole beat at
a time. The crossbar needs the last of C payload cells about (C + 7)/4
cycles after it admits the TLP. With cut-through enabled, a TLP may start
once the beats that still hold its cells can arrive in that time less
``CT_MARGIN`` cycles, judged at the slower of the slot and the link
(``doc/voq_xbar.rst`` gives the rule), and otherwise waits until it is
complete and good. A 512-byte write from a x16 link at 8 GT/s can start with
its last beat to come at a margin of 0, from a x16 link at 5 GT/s or slower
it waits until it is complete, and from a x4 link at 32 GT/s it starts with
three cells to come at the reset margin of 1, so a slow link never holds its
stack's crossbar source for long. At 16 and 32 GT/s a x16 write has arrived
before its header is admitted. If the ingress still falls
behind, which the rule prevents unless a cell write is held back, the egress
copy is nullified, the TLP and every younger TLP of its source go back to the
front of their queues in order, and they are sent again.

A transfer ends in commit or abort. At commit the queue entry is removed and
the ingress buffer frees the TLP and returns its credits. When the ingress
later finds the TLP bad, or its source link drops mid-packet, the transfer
aborts, the egress copy is nullified and the TLP is discarded.

A nullified copy is filled without gaps up to the length in its framing DW
before its last segment, and only then ends with the inverted LCRC and the
nullify marker. The PHY builds the STP token from that length, so a frame cut
short would contradict its own token.

Egress FIFOs
~~~~~~~~~~~~

Each egress port has a FIFO in ``kus_stack`` that drains at the port's width
into its ``kus_dll_tx``. The crossbar reserves the space of a whole TLP when
it admits it and gets it back when ``kus_dll_tx`` reads it, so the depth is
one maximum TLP frame plus what the port drains during the loop from
admission through the source pipeline, the FIFO write, the read and the
return: 120 segments for slot 0 and 34 for the others. With 64 segments at
slot 0, ``top_utilization`` found on average 50 segments of an x16 port
reserved while the FIFO itself held 14, and the port left about 15% of its
segments empty while its link partners waited for ingress credits. Each bank of the slot 0
FIFO holds 30 words, one macro deep in the RAM wrapper.

At DL_Down the stack drains the port's FIFO. Every non-posted request whose
transmission has not started is passed, header only, to the local port,
which completes it with UR. Posted TLPs and completions in the FIFO are
dropped. A TLP whose transmission started counts as sent.

Configuration, local port and hot-plug
--------------------------------------

``kus_cfg`` holds the nine bridges and runs the local port. Its sink takes
configuration requests, unsupported and blocked requests, flushed and drained
non-posted requests, and messages for the switch. Its source sends
completions, MSIs, error messages, Set_Slot_Power_Limit and PME_TO_Ack through
its own ``kus_voq``. A local TLP carries at most one payload DW.

``kus_hpc`` runs the eight slot controllers, detects surprise down, runs
containment and drives the switch reset on upstream hot reset or DL_Down.
Containment on loss of presence stops traffic to a pulled card at once,
rather than after the link notices.

Reconfiguration
---------------

At DL_Down a port purges its data link state, its egress traffic is flushed
as above, and its credits and replay buffer reset. TLPs that it received
complete are still forwarded. When it relinks while some of them are still
buffered, its InitFC offers its share less what they hold and returns the
rest by UpdateFC as they leave, and it waits in DL_Init while any remainder
is below the minimum, so the partner never overruns the space they occupy.

Retraining to another width or speed keeps DL_Active and all state. Traffic
for the port waits in its queues without blocking other queues. Flow control
is per ingress port, not per destination, so this holds only while the
traffic held for the retraining port fits in its sources' buffer share. For
one of eight destinations at an even share of an x16 source, the held
traffic grows at 63/8 GB/s and fills the 32 KB posted share in about 4 us.
Beyond that, other paths from those sources stall until the port is back.
Nothing short of dropping posted writes avoids this within PCIe ordering.

Re-bifurcating a stack disables its links, waits until its queues are
flushed, its ingress buffer is empty and no crossbar transfer touches it,
holds the stack in reset while the mode, slot map, replay-bank map and credit
partition change, and releases it so that the links train again. The other
stacks run throughout.

Budgets
-------

The unloaded latency of a 64-byte read request from ingress to egress PHY
interface must stay within 48 cycles. The table splits the read's cycles by
unit.

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Unit
     - Cycles
   * - ``kus_dll_rx`` sequence filter and receive FIFO (empty)
     - 9
   * - ``kus_dll_rx``
     - 6
   * - ``kus_ing``
     - 5
   * - ``kus_route``
     - 6
   * - ``kus_voq`` (decision to head shown)
     - 3
   * - ``kus_xbar`` (head shown to first beat at the egress stack)
     - 8
   * - ``kus_stack`` (FIFO)
     - 3
   * - ``kus_dll_tx``
     - 8
   * - Total
     - 48

The rows other than the receive front end are the plan's allotment, 39
cycles. The DW-packed receive front end came later, and its sequence filter
and receive FIFO take 9 cycles in front of the segment pipeline when the FIFO
is empty. Only the total is measured, by ``top_latency`` and
``top_min_latency``, and it equals the sum. The crossbar's 8 cycles are the
request, the arbiter's owner with the burst bound in the same cycle, the
admission into the push register, then the header read from that register,
capture, packing and assembly. Its start register toward the queues and its
reservation stage, which adds the admission to the credit counts and the
deficit a cycle later, are off this path, because a source reads the header
entry in the cycle after the admission, from the push register.

At the ASAP7 slow corner a 32-bit add takes 1.1 ns of the 1.67 ns cycle, so
each stage holds about one add or compare and its mux. Window compares, LCRC
and CRC16 trees, credit arithmetic, the bank guard and the deficit round
robin are pipelined to fit, and every RAM read is registered.

Limits
------

* The receive interface starts every packet in a new segment and takes at
  most four segments per cycle per stack, so sustained TLP arrival is
  limited to four segments per cycle per stack. A 16-byte write with a 3-DW
  header is 36 link bytes but takes two segments, and such writes back to
  back at 105 bytes per cycle need 5.8 segments per cycle. With 320 posted
  header credits a partner can send about 200 segments more than the
  interface moves, with no ready to hold them. This is not fixed in this
  release.
* Routing at one TLP per cycle per stack matches x16 only for TLPs of 105
  link bytes or more.
* A retraining port keeps other paths from its sources running for about
  4 us at an even share.
* The bank guard can delay credits when out-of-order frees leave the payload
  banks more than 8 cells apart.
