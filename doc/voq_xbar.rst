Queues and crossbar
===================

The queues (``kus_voq``) and the crossbar (``kus_xbar``) are pipelines that
keep several TLPs in flight per crossbar source. A source reads the header
entry of the next TLP while the cells of the current one are read, reads its
cells a few beats ahead into a staging buffer, and packs every TLP at the next
free segment after the previous one. A queue can be popped in consecutive
cycles.

Interface between kus_voq and kus_xbar
--------------------------------------

Every ``kus_voq`` instance presents the first two entries of each of its
queues to ``kus_xbar``, the head and the next entry, and the crossbar tells
it when a transfer starts and how it ends. Source 0 to 2 of the crossbar is
the ``kus_voq`` of stack 0 to 2, and source 3 the local port's instance. The
types ``voq_head_t``, ``voq_heads_t``, ``voq_head_valid_t`` and
``xfer_end_e`` are declared in ``rtl/xbar/kus_xbar_pkg.sv``. Arrays are
indexed by ingress slot, egress port (0 to 9) and class (``cls_e``). An
instance built with ``NUM_SLOTS`` 1 drives slots 1 to 3 to zero. An instance
has up to ``XFER_OPEN_MAX`` (8) open transfers, which end in the order they
started. Every signal in both directions is driven from a register, except
``o_head_valid`` and ``o_next_valid``, which are a few gates after registers
of ``kus_voq`` and fall in the cycle of a retry end.

.. code-block:: systemverilog

   // kus_voq
   output voq_head_valid_t                        o_head_valid,
   output voq_heads_t                             o_head,
   output voq_head_valid_t                        o_next_valid,
   output voq_heads_t                             o_next,
   input  logic                                   i_xfer_start,
   input  slot_t                                  i_xfer_slot,
   input  port_t                                  i_xfer_dest,
   input  cls_e                                   i_xfer_cls,
   input  logic                                   i_xfer_end,
   input  xfer_end_e                              i_xfer_result,
   input  logic [NUM_DESTS-1:0]                   i_dest_inflight,

   // kus_xbar
   input  voq_head_valid_t [NUM_SOURCES-1:0]      i_head_valid,
   input  voq_heads_t [NUM_SOURCES-1:0]           i_head,
   input  voq_head_valid_t [NUM_SOURCES-1:0]      i_next_valid,
   input  voq_heads_t [NUM_SOURCES-1:0]           i_next,
   output logic [NUM_SOURCES-1:0]                 o_xfer_start,
   output slot_t [NUM_SOURCES-1:0]                o_xfer_slot,
   output port_t [NUM_SOURCES-1:0]                o_xfer_dest,
   output cls_e [NUM_SOURCES-1:0]                 o_xfer_cls,
   output logic [NUM_SOURCES-1:0]                 o_xfer_end,
   output xfer_end_e [NUM_SOURCES-1:0]            o_xfer_result,
   output logic [NUM_DESTS-1:0]                   o_dest_inflight,

Connect source *s* of the crossbar to the instance by name, for example
``.i_xfer_start(xfer_start[s])``. A head (``voq_head_t``) carries the header
entry (``hid``), the frame length in segments (``segs``), the data credits
(``data_cr``), the disposition and the Type 1 to Type 0 flag from the routing
decision. Every instance reads the port state from ``port_state_r`` of
``kus_top``, the register that the crossbar reads too.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Signal
     - Driven by
     - Rule
   * - ``o_head_valid``, ``o_head``
     - kus_voq
     - The queue has a head that ordering allows to leave now and that has
       not been started. The valid bit can fall in any cycle, also without a
       transfer (a bad TLP, a flush, an IDO match, a rollback).
   * - ``o_next_valid``, ``o_next``
     - kus_voq
     - The queue's second entry, valid when the head is valid and the
       second entry may leave right after the head, that is, in the cycle
       after the head's start. An instance that cannot tell drives it low,
       which costs a cycle between two starts of the queue.
   * - (change rule)
     - kus_voq
     - An entry shown valid as head in cycle *t* is still the head in
       *t* + 1, and an entry shown valid as next in *t* is the head in
       *t* + 1 after a start in *t* + 1. Any other change to the first two
       entries of a queue (unlink, rollback, walk, restamp) is made only in a
       cycle after one in which the queue showed its head not valid.
   * - ``i_xfer_start``, ``i_xfer_cls``
     - kus_xbar
     - Starts the transfer of the current head of the queue named by slot,
       port and class and adds it as the youngest open transfer. The
       crossbar admitted it in the cycle before, from the head valid then
       or, when the start register then held a start of the same queue, from
       the next entry valid then. Fewer than ``XFER_OPEN_MAX`` transfers are
       open, or exactly ``XFER_OPEN_MAX`` when an end in commit or drop falls
       in the same cycle. The start is given even if the head is not valid in
       its own cycle, and the instance opens it.
   * - ``i_xfer_end``, ``i_xfer_result``
     - kus_xbar
     - Ends the oldest open transfer with ``XFER_COMMIT``, ``XFER_DROP`` or
       ``XFER_RETRY``, at most one per cycle. An end and a start can fall in
       the same cycle, and the end then applies to the oldest transfer open
       before the start. A retry ends the oldest transfer and every later
       open one: the crossbar has sent none of the later ones and gives no
       further end for them. No start falls in the cycle of a retry.
   * - ``i_dest_inflight``
     - kus_xbar
     - The start register holds a start toward the port. The flush walk of
       the port does not start while it is high.

A committed or dropped entry leaves for good, and its header entry is freed
through ``o_free_valid`` (a broadcast header when its last copy leaves). On a
retry the instance puts every open transfer back in front of its queue, the
youngest first, one per cycle, so that each queue ends up in its original
order. Its heads are hidden during this rollback. Every removal of a queued
TLP (a bad report on ``i_bad_valid`` for a bad LCRC, a malformed TLP or a
source drop) goes through the instance, which is the only one that frees a
header entry. A report for an entry that is an open transfer, including one
opened by a start in the cycle of the report, marks it, and the entry is
freed once at the end of that transfer, whatever the result, and is not put
back by a rollback. A posted entry counts as outstanding for the ordering of
later non-posted requests and completions on its path while it is queued or
open, and as sent from the cycle its transfer ends in commit or drop, never
from its start. It is counted exactly once.

While an instance is held in reset, ``kus_xbar`` ends no transfer toward it,
fills and nullifies what it had started from it, skips what it had not, and
ignores its heads. The instance forgets its open transfers.

Interface between kus_xbar and kus_ing, kus_cfg and kus_stack
-------------------------------------------------------------

The ports are those of the previous release, with these rules:

* Header reads (``o_hdr_rd_*`` toward ``kus_ing``, ``o_lhdr_rd_*`` toward
  ``kus_cfg``) are one per cycle per source, with the entry two cycles after
  the request. A source reads the header of every TLP in the cycle it admits
  it, so header reads of consecutive TLPs fall in consecutive cycles.
* Cell reads (``o_cell_rd_en[b]``, ``o_cell_rd_cell[b]``) are one per payload
  bank per cycle, with the data two cycles after the request on lane *b*. The
  four reads of a cycle can belong to different TLPs and are no longer four
  consecutive cells of one TLP. A cell is read only once it has arrived.
* ``i_rx_busy``, ``i_rx_hid``, ``i_rx_cells``, ``i_rx_cellmap``, ``i_rx_end``
  and ``i_rx_end_bad`` describe the TLP arriving on each slot, as before.
  A queue head whose TLP is still arriving must have been shown on its slot
  in the cycle before as well. Routing takes several cycles, so this holds in
  the switch, and the assertion ``a_arrival_seen_before`` of ``kus_xbar_req``
  checks it.
  ``i_rx_end`` belongs to the TLP that ``i_rx_hid`` named in the cycle
  before, because in the cycle of the end the slot may already show its next
  TLP. A source therefore matches the end against the previous cycle's
  ``i_rx_hid``, and takes ``i_rx_cells`` and ``i_rx_cellmap`` for an open TLP
  only in cycles in which ``i_rx_busy`` is high and ``i_rx_hid`` names it.
* While ``i_rx_busy`` is low, ``i_rx_hid``, ``i_rx_cells`` and
  ``i_rx_cellmap`` show a retired tracker entry. Header entry numbers are
  reused, so that entry can carry the number of a TLP still open in the
  crossbar together with the cells of an earlier TLP. The crossbar ignores
  these inputs while ``i_rx_busy`` is low.
* Egress beats (``o_eg_valid``, ``o_eg_slot``, ``o_eg_beat`` and
  ``o_loc_valid``, ``o_loc_beat``) are packed: a beat can carry the last
  segments of one frame followed by the first segments of the next frame to
  the same slot. A beat carries at most one frame start and at most two frame
  ends. Valid segments are still a prefix. Once a frame has started, the
  crossbar sends its next segments in the following beats of the same sink
  and never sends another source's beat before its end. A mid-frame gap of a
  beat or two is possible only while a cut-through TLP waits for cells that
  have arrived but are still being read.
* FIFO space returns through ``i_eg_ret`` and ``i_loc_ret`` as before.

The queues
----------

The queues are ``kus_voq`` with the parts in this table, listed with
``kus_voq_pkg`` in ``rtl/voq/voq.f``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``kus_voq_dec``
     - Decision stage, its classification and the append of a node
   * - ``kus_voq_queues``
     - Queue registers, pops, push in front, unlink and append
   * - ``kus_voq_nodes``, ``kus_voq_node_ram``
     - Node RAMs with their registered write port, each split into banks
   * - ``kus_voq_open``
     - Open transfers and rollback
   * - ``kus_voq_elig``
     - Head eligibility and the heads toward the crossbar, with
       ``kus_voq_order`` (posted numbers and ID table per path) and
       ``kus_voq_clear`` (clear prefixes)
   * - ``kus_voq_walk``
     - Flush walk
   * - ``kus_voq_bcast``
     - Broadcast copies, groups, spare nodes and the release of header
       entries
   * - ``kus_voq_bad``
     - Bad TLP reports and the unlink state machine
   * - ``kus_voq_member``
     - Header entries that have arrived, are queued or hold a bad report
   * - ``kus_voq_free``, ``kus_voq_flush``
     - Free queue, port state and flush mode per port

``kus_voq_queues`` and ``kus_voq_clear`` take the events of a cycle on the
queues (two pops, a push in front, an unlink and an append) as one
``voq_qevent_t`` from ``kus_voq_pkg``. The crossbar's pop carries its path and
class apart, so that every read the start makes (the head node, its
information and the node RAM address for the new second entry) first selects
the three queues of the path and takes the class in the last multiplexer. The
start, its path and its class come from the start register of the crossbar,
so the pop has the whole cycle. Paths and queues are numbered by
``voq_path_of`` and ``voq_queue_of`` in ``kus_voq_pkg``.

The crossbar is ``kus_xbar`` with ``kus_xbar_sched`` (bursts and admissions),
its ``kus_xbar_req`` (requests and the admission check of every head) and that
unit's ``kus_xbar_guard`` (cut-through rule, retried TLPs and the bad TLP
guard), ``kus_xbar_drr`` (the arbiter of each egress port),
``kus_xbar_turn`` (the order of the bursts at each sink),
``kus_xbar_credit`` (reservations), and per source ``kus_xbar_src``
(open TLPs, header capture and ends), ``kus_xbar_build`` (packing decision),
``kus_xbar_gen`` (cell numbers), ``kus_xbar_stage`` (cell reads and the
staging buffer) and ``kus_xbar_out`` (beat assembly through ``kus_xbar_pack``
and the end queue), listed with ``kus_xbar_pkg`` in ``rtl/xbar/xbar.f``,
which must be compiled before ``rtl/voq/voq.f``.

Storage
~~~~~~~

``kus_voq`` keeps one queue per ingress slot, egress port and class, 120 queues
for a stack with four slots and 30 for the upstream stack and the local port.
A queue is a doubly linked list of nodes. Node *n* below ``HDR_ENTRIES`` is the
header entry of the same number, and 16 spare nodes above them carry the extra
copies of a broadcast. Each node RAM is split by ``kus_voq_node_ram`` into
banks of 128 nodes, the depth of the register file macro, and every bank sits
behind its own ``kus_ram_1r1w``. The read word address of a bank is gated with
the bank's read enable. Synthesis leaves a net that reaches several macros
unbuffered, and the gate gives every bank an address net of its own, so one
address bit drives at most two macro pins instead of 18:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - RAM
     - Copies
     - Contents
   * - node information
     - 2
     - ``voq_node_t``: header entry, path, class, frame segments, data
       credits, disposition, RO, IDO, ordering ID, posted sequence number,
       overflow flag and broadcast group. Copy A serves crossbar pops, copy B
       the flush walk, the unlink of bad entries and the reloads after a
       rollback.
   * - next pointer
     - 2
     - Successor of every node, one copy per read port.
   * - previous pointer
     - 1
     - Predecessor, read only to unlink a bad entry.

Each queue holds in registers its count, its first four node numbers (head,
second, third and fourth), its tail, and the node information of the head, the
second and the third entry. The ordering checks and the heads and next entries
presented to the crossbar therefore never wait for a RAM. Popping the head
moves the second and third entries up, whose information is already in
registers, and reads the fourth entry's information and successor. These land
in the next cycle as the third entry's information and the new fourth node.
When the queue is popped again in that cycle, the landing information goes
straight to the second entry's registers, and the successor that lands names
the node read next, so a queue pops once per cycle. A start uses read port A,
the walk and the unlink port B.

The second entry is shown to the crossbar as ``o_next`` from its own
registers, also in the cycle after a pop, which is what lets a queue be
admitted in every cycle. ``o_head`` and ``o_next`` are therefore register
outputs. ``o_next_valid`` is high only while the head is shown valid. A second
entry that was in its place in the cycle before uses its registered ordering
check. A second entry that moved up or was put behind a pushed head in the
last cycle has no check yet, so a non-posted request or completion in that
place is shown only while it is in the clear prefix of its queue (see
Ordering) or its path has no posted entry outstanding. A posted second entry
is always shown.

The RAM writes are registered, so that no decision of a cycle reaches the RAM
inputs. A read of a node whose write is still in the register returns the
registered data, so every read sees the writes of the cycles before it. An
append links the new node behind the tail register of its queue even when a
pop takes that tail in the same cycle, so that the write address does not
wait for the late pop; the links of a popped node are rewritten before they
are read again.

Open transfers
~~~~~~~~~~~~~~

A start pops the head of its queue in the start's own cycle, whether or not
the head is shown valid in that cycle, and the entry enters a FIFO of
``XFER_OPEN_MAX`` open transfers, with its node, queue and information. Each end takes the oldest. A
commit or drop releases it. A retry starts the rollback: from the youngest
open transfer to the oldest, one per cycle, each is pushed back in front of
its queue (its node becomes the head, the old head becomes the second entry,
the old second the third and the old third the fourth node; the next pointer
of the pushed node is rewritten). The entry of each step is taken from the
open FIFO into a register in the cycle before the step, so that the push in
front starts from a register. The heads are hidden from the cycle of the retry until the
rollback is done. The walk and new decisions wait from the cycle after the
retry, because nothing is pushed back in the retry's own cycle.

Decisions
~~~~~~~~~

A routing decision is taken into a stage register and handled the next cycle.
Its queue, its path and its pending bad flag are looked up as it enters the
stage, and a bad report for it while it waits there sets the flag.
A decision with ``drop`` set, one for a bad TLP already reported, and a posted
request or completion toward a port in flush mode is freed without being
queued. A non-posted request toward a port in flush mode is queued on the local
port with ``DISP_UR`` (the local instance discards it). Every other decision is
appended to the tail of its queue. From decision to head presented takes three
cycles when the queue is empty.

A broadcast takes one of two broadcast groups and as many spare nodes as it has
copies less one, then appends one posted copy per cycle to every downstream
port that is not in flush mode (a port that went down in the cycle of the
broadcast gets its copy, which the walk discards). A broadcast decision with ``dest`` 9
(PME_Turn_Off) gets one more copy, queued last on the local port. The group
counts the copies and frees the shared header entry when the last one leaves.
While no group or too few spare nodes are free, the decision waits in the
stage register and holds back the decisions behind it.

Ordering
~~~~~~~~

Every path (ingress slot to egress port) numbers its posted entries in arrival
order with a 12-bit sequence number. A non-posted request or completion is
stamped with the number the next posted entry of its path will get. It may
leave when the oldest posted entry of the path still queued or open has a
number at or above its stamp. The oldest open posted entry of a path is kept
per path: it is set when a posted entry of a path without open posted entries
starts, and when it ends the next open posted entry of the same path in the
open FIFO takes its place. An entry may also leave when it is a completion
with RO set, or when it has IDO set and no outstanding posted entry of its
path carries its ordering ID. Posted entries never wait on the other classes.

A held head lets any number of posted entries pass it, so the stamps of the
entries queued behind it can fall more than half the range of the 12-bit
numbers behind, where the comparison no longer holds. Each non-posted and
completion queue therefore counts the entries at its front that no posted
entry is ahead of (the clear prefix), and these are never compared again. A
mark covers the queue up to its tail as it stood when the mark was taken, and
becomes the clear prefix one cycle after the stamp of that tail is found to
have no posted entry ahead of it, because that compare is registered. A new
mark is then taken. An entry behind the clear prefix is never more
than two queue depths of posted numbers behind, which is inside half the
range. A pop takes one entry off the prefix and the mark, a rollback adds the
returned entry to the prefix when the head behind it is clear, and an unlink
behind the head takes one off both, which can only hold an entry longer. A
clear head is restamped with the oldest posted number of its path as it
starts, so a rollback returns it with a current stamp.

The check of the head is registered. For the second entry of a
non-posted or completion queue it is registered as well, so that after a pop
the new head is presented at once.

A table of two entries per path counts the outstanding posted entries per
ordering ID. A posted entry whose ID finds no entry and no free entry is
flagged and counted in the path's overflow count, and while that count is not
zero every ID counts as matching. The table also counts posted entries queued
after the request, and it takes a posted entry off in the cycle after the
entry leaves, because the release is registered. An IDO request can therefore
wait longer than the rules require, never shorter.

Bad TLPs
~~~~~~~~

Every removal of a TLP that the ingress makes (a bad LCRC, a malformed TLP or
a source drop) reaches the queues as a bad report, and only ``kus_voq`` frees
the header entry. Reports are registered on arrival, and a report for the
entry freed on ``o_free_valid`` in the report's own cycle is dropped there. A
bad report for a header entry whose decision has not yet been handled marks
it, and the decision is freed when it arrives. Any other report enters a FIFO
of 16 and is handled one at a time, with the heads and next entries hidden
from the crossbar from the cycle after the report is registered, and new
decisions held until it is done. An entry that the crossbar admitted before
the heads were hidden (in the report's cycle or the cycle after it) still
starts and is handled as an open transfer. An entry shown as next but not
admitted is unlinked like any queued entry.

* An open transfer is marked and freed at its end, whatever the result. Other
  open transfers go on.
* A queued entry waits until no transfer is open, then is unlinked through its
  previous and next pointers (and the head, second, third, fourth and tail
  registers when it is one of them), its path's posted table is corrected,
  and it is freed. The place of the entry in its queue (head, second, third,
  fourth, tail) is registered one cycle before the unlink, so that the unlink
  does not select among the queues in its own cycle. Unlinking the second or
  third entry reads the fourth, whose information lands as the new third. The
  heads stay hidden for one more cycle, while that read lands.
* A report is not evaluated while a rollback runs, because an open entry that
  is returned to its queue in the same cycle would be neither marked nor
  unlinked.
* A broadcast header marks its group bad. Its copies are not presented again
  and are discarded at the head of their queues, one per cycle, instead of
  being unlinked.
* A report for an entry that was already freed is ignored.

The entry of the report under evaluation is read on port B in every
evaluation cycle, whether it is unlinked or not, so that the read address
depends only on the state register.

You must report a bad TLP only while its header entry is allocated, that is,
never after the entry was freed on ``o_free_valid``.

Flush
~~~~~

Every downstream and upstream port leaves reset in flush mode. A port enters
flush mode the cycle after ``i_port_state`` shows it not present,
not ``dl_up``, contained or flushed, unless that cycle's start goes toward
the port (``i_dest_inflight``), in which case it enters a cycle later.
``i_port_state`` must be the one register of ``kus_top`` that the crossbar
reads too. The crossbar admits nothing toward a port from the cycle the
register shows it down, so every start toward it reaches the queues before
flush mode, and the walk never meets an entry that an admission is about to
pop. Its queues are then walked at one head per
cycle: posted entries and completions are discarded and freed, non-posted
requests are moved to the local port's queue of their slot with ``DISP_UR``, and
the local instance discards every class. New decisions for the port are handled
the same way on arrival, and an open transfer toward it that is retried comes
back into a queue in flush mode and is walked. The port leaves flush mode once
it is up again, 32 cycles of ``o_dec_ready`` have passed, so that no decision
made earlier can still be in the route pipeline, and no entry is left for it,
queued or open. The local instance, whose decisions come from ``kus_cfg`` and
not from the route pipeline, waits one cycle of ``o_dec_ready`` instead of 32,
so that a completion to a request received just after the port came up is not
discarded. The walk registers the queue it picks, then in the next cycle
that queue's head node and information, and pops it in the cycle after. The
head cannot change in between, because a walked queue is not presented, the
queues in the walk are not picked again, and no pick is taken during a
rollback or a bad report. Other queues are picked in the meantime, and one
queue is popped at most every four cycles, so a walk of 752 nodes of one
instance takes at most 3,008 cycles, and the four instances walk in parallel,
within the 4,096-cycle bound.

Frees
~~~~~

Entries are freed through a FIFO of eight, one per cycle on ``o_free_valid``.
``o_dest_empty[d]`` is high when no queue of port *d* holds an entry and no
open transfer goes toward it. ``o_dest_flush[d]`` is the flush mode of port
*d*, which ``kus_hpc_route`` reads before it lets routing see the port up.

The crossbar
------------

The crossbar has four sources (three ingress stacks and the local port) and
four sinks (three egress stacks and the local port). Each source is a
pipeline:

1. *Admission* (``kus_xbar_sched``): at most one TLP per cycle from the
   source's current burst, registered in the scheduler's push register, with
   its credits and FIFO space reserved a cycle later. The source writes it
   into its table and reads its header entry from the push register.
2. *Header* (``kus_xbar_src``): the header entry arrives two cycles later into
   the source's table of open TLPs. The TLP's payload cells are counted from
   its data credits as it is admitted, so the count is in the table when the
   header entry arrives.
3. *Cells* (``kus_xbar_gen`` and ``kus_xbar_stage``): the generator reserves
   staging positions for the cells of the open TLPs, in order and up to four
   per cycle from at most two TLPs, from the cycle after the admission. In the
   next cycle the source reads the cell numbers of those positions, from the
   header entry arriving then or from its table, and writes them into a
   staging buffer of 32 cells. The buffer registers one read request per
   payload bank, for the oldest unread cell of the bank from the front or,
   when there is none, for the first cell of the bank written in that cycle.
   The data lands in its staging slot two cycles after the request, where it
   can be packed at once. A cut-through TLP's cells are reserved in the cycle
   after their arrival is seen.
4. *Packing* (``kus_xbar_build`` and ``kus_xbar_out``): every cycle the oldest
   open TLP sends its next segments, up to four, and when it ends inside the
   beat the next TLP of the same burst starts in the free segments. The
   lanes of the beat, its two frames and the five staged cells are
   registered, and ``kus_xbar_pack`` in ``kus_xbar_out`` assembles the beat
   from them in the next cycle into the source's output register.
5. *End*: each TLP ends in order with commit, drop or retry, toward the queues
   and the credit counters.

Admission pipeline
~~~~~~~~~~~~~~~~~~

The admission is split into registered stages so that each holds one or two
arithmetic steps at 600 MHz. A stage reads only registers: the queue heads of
``kus_voq``, the registers of the stage before it, and the controls that
``kus_top`` registers once for every reader. Cycle numbers below count from
the cycle in which a queue first shows a complete TLP at its head.

.. list-table::
   :header-rows: 1
   :widths: 12 22 16 50

   * - Stage
     - Unit
     - Cycle
     - What it registers
   * - Q
     - ``kus_voq``
     - 0
     - The head and the next entry of every queue, each with a valid bit.
   * - P
     - ``kus_xbar_guard``
     - any
     - Per ingress slot: the link inputs, the arrival pace (cell time and
       cells per beat), a table of cut-through thresholds by payload size,
       and the start rule judged for the TLP now arriving (cells arrived at
       or above the threshold of its size).
   * - R
     - ``kus_xbar_req``
     - 1
     - Requests per egress port, ingress port and class (wanted, with
       credits, with credits and FIFO space).
   * - G
     - ``kus_xbar_drr``, ``kus_xbar_sched``
     - 2
     - The owner of each egress port's arbiter, and in the same cycle the
       burst bound by the sink's offer and the source's accept.
   * - A
     - ``kus_xbar_sched``
     - 3
     - The admission of one TLP of the burst's path: the push register
       toward the source (the three heads of the path and the admitted
       class), the start register, and the reservation registers.
   * - H
     - ``kus_xbar_src``
     - 4
     - The TLP written into the source's table, its header entry read in
       cycle 3 from the push register.
   * - V
     - ``kus_xbar_credit``, ``kus_xbar_drr``
     - 4
     - The reservation, taken from the reservation registers: credits and
       FIFO space added to the counts, and the arbiter charged with the
       frame's segments.
   * - S
     - ``kus_voq``
     - 4
     - The pop of the started head, taken from the crossbar's start
       register.

The controls registered in ``kus_top`` are the port state of every egress
port (``port_state_r``, which ``kus_xbar`` and every ``kus_voq`` instance read
instead of the state from ``kus_hpc``), the stack resets (``stack_up_r``), the
data link controls with the cut-through enable (``xbar_csr_dl_r``) and the
arbitration weights (``weight_r``). Each is one register, so the admission and the flush walk of
a port see a change in the same cycle. The scheduler registers the quanta of every arbiter from
``weight_r`` once more, so a weight change applies one cycle later. The partner's credit limits and their
valid bits reach the crossbar directly, and a take in the cycle the limit
becomes invalid is cleared with the counts.

Stage P takes the multiply of the start rule out of the arrival cycle. The
link inputs are registered, the slot's pace is registered from them, and
after a change of speed, width, mode or margin a small sequencer refills the
slot's threshold table, one payload size per cycle for 17 cycles. Each entry
holds the fewest cells that must have arrived for a TLP of that size to
start. While the table refills, every threshold equals the TLP's own size,
so the slot is store-and-forward for those cycles. In the cycle of an
arrival the cell count is compared with every threshold of the slot, and
each head or next entry whose header entry the slot shows selects the result
for its own size. The rule itself is unchanged (see Cut-through below). The
requests use the rule of the cycle, and the admission the rule registered in
the cycle before for the TLP the slot showed then.

Stage G starts from registers alone: the requests, the arbiters' state and
the bursts. Each arbiter shows, besides its owner, the owner that its turn
has in the next cycle if it ends in this one, picked from the registered
requests. A port without an owner, or whose turn ends in this cycle, is
offered to that next owner, so the burst binds in the cycle in which the
arbiter takes its owner. The charge of stage V, which decides late whether
the turn ends, only selects between the two offers.

Stage A reads the registered requests only to know which burst to serve. It
selects the three heads of the burst's path with the registered burst, and
compares their credits and segments with the remainders of
``kus_xbar_credit`` and with the shared controls. A remainder is the
registered count less the reservation that stage V applies in the same
cycle, and both come from registers, so the subtraction is done before the
heads arrive. The admission is registered: the push register holds the
three heads of the path and a one-hot select of the admitted class, so no
class selection follows the decision in its own cycle. Toward the source,
each field of the admitted head is an AND-OR of two gates behind the push
register (``push_sel_r`` and ``push_head_r`` of ``kus_xbar_sched``), and so
are the header read address ``o_hdr_rd_hid`` and ``o_lhdr_rd_hid`` of
``kus_xbar``. The start, slot, port, class and marker are register outputs.
Stage V adds the admission of the cycle before to the counts and charges the
arbiter with it.

Two admissions of one source
''''''''''''''''''''''''''''

A source admits at most one TLP per cycle, and every admission of one burst
goes toward the same egress port and ingress slot.

* *Same queue in consecutive cycles.* The start of an admission in cycle *t*
  reaches ``kus_voq`` in *t* + 1, which pops the head in that cycle and
  shows the new head in *t* + 2. In *t* + 1 the source therefore judges the
  queue by its next entry, because the start register still holds the pop of
  that queue. In *t* + 2 the queue shows the former next entry as its head,
  and the start register again holds at most the pop of *t* + 1, so the
  next entry is used once more. A queue is admitted in every cycle with a
  view two entries deep, and never a third.
* *Open transfers.* The scheduler counts the transfers open in the queues of
  each source as ``kus_voq_open`` does, from the start that leaves the start
  register to the end report that releases it (``open_r``). An admission in
  cycle *t* starts in *t* + 1, so it is made while the count, with the start
  register's start added and the commit or drop ends of *t* and *t* + 1
  taken off, is below ``XFER_OPEN_MAX``. The source tells the scheduler from
  its end queue whether an end of that kind leaves in *t* + 1
  (``o_end_next``). A retry end or a source in reset clears the count. The
  source's own room (``o_room``) covers only its table of open TLPs and
  markers, so a marker never waits for the queues' limit.
* *Retry.* A source that decides a retry in cycle *y* holds its admissions
  from *y* + 1. An admission made in *y* reaches the source in *y* + 1,
  which takes it as cancelled because it holds, and its start is dropped
  from the start register, so ``kus_voq`` never opens it. The
  retry reaches the queues later through the end queue, and it rolls back
  exactly the transfers that were started. The hold lasts until the source's
  table and end queue are empty and one cycle more, so the queues hide their
  heads for the rollback before the source admits again. No start falls in
  the cycle of a retry (assertion ``a_no_start_with_retry``).
* *Bad end.* A TLP that ends bad on its slot is not admitted for 31 cycles,
  from its head or its next entry (the guard of stage P), which covers the
  time its report takes to reach the queue. The guard holds two header
  entries per slot. A bad end that pushes out an entry still held blocks
  every TLP of the slot for 31 cycles instead. A TLP whose bad end comes in the
  cycle of its admission or the cycle after, when the push register reaches
  the source, is dropped by its source. Its
  start has reached ``kus_voq``, which marks the open transfer bad and frees
  it once, at its end, and the source releases its reservation and refunds
  its charge.
* *Deficit.* The arbiter charges the frame's segments in stage V, in the
  cycle of the reservation. It charges only its owner, whose deficit is
  positive. When the charge in stage V spends the deficit and another
  ingress port requests the port, or the refill would leave the owner
  without credit, the owner's turn ends in that cycle (``o_spending``), and
  stage A admits nothing for the port. A deficit therefore goes below zero by
  less than one frame of 17 segments (``a_deficit_lower_bound`` in
  ``kus_xbar_drr``). The segments of a TLP that ends in retry or drop,
  including an admission cancelled by its source's retry, are refunded to
  its ingress port when its end leaves the end queue. An owner gets the whole
  refund up to its quantum, and any other ingress port at most up to a
  deficit of zero, so a refund never gives credit to a port that does not
  hold the turn. The arbiter adds a refund in the cycle after it arrives,
  together with that cycle's charge.
* *End of a turn.* A burst that ends decides late in the cycle whether its
  port's turn ends with it. The scheduler registers that end
  (``drr_end_r``), and the arbiter applies it in the next cycle, which is
  also the cycle in which the released port is offered to the next owner.
  An end is dropped when the turn ends in its own cycle anyway, so that it
  never meets the next owner.

Two admissions toward one sink
''''''''''''''''''''''''''''''

One burst per sink admits in a cycle, and a port belongs to one sink, so
every port takes at most one reservation per cycle. When a sink changes
source, the next burst is bound in the cycle in which the previous one pushes
its marker and admits nothing, so the two bursts never admit in one cycle.

Suppose a port has one maximum TLP of posted credits left (one header and 32
data credits) and two 512-byte writes are in flight toward it, the second
from the same queue or from the burst bound next. Both were requested in
stage R with the same remainder. The first is admitted in cycle *t*, and in
*t* + 1 its reservation is in stage V. The remainder shown to stage A in
*t* + 1 is the registered count less that reservation, which leaves no
header credit (the count registers whether two headers are left for this
case). The second reaches stage A in *t* + 1 or later, compares with that
remainder and waits. From *t* + 2 the registered count holds the
reservation itself. The request bits of stage R never admit anything
on their own, so a stale request costs at most a grant, and FIFO space is
handled the same way. ``top_perf_one_credit``, ``top_model_r3_2`` and the
R3-2 case of ``xbar_unit`` cover this.

Port down and stack reset in each stage
'''''''''''''''''''''''''''''''''''''''

Let ``port_state_r`` show port *p* down from cycle *d*.

* Q: the queues of *p* enter flush mode in *d* + 1 and their walk starts
  then. A queue being walked is not presented.
* R and G: requests and grants registered before *d* can still name *p* in
  *d*. A burst can even be bound toward *p* in *d*, and it ends without
  admitting.
* A: nothing is admitted toward *p* from cycle *d*.
* S: a start admitted in *d* - 1 reaches ``kus_voq`` in *d*, before flush mode,
  and becomes an open transfer. The walk therefore never meets a TLP that the
  crossbar admitted, and a TLP is either sent or flushed, never both.
  ``o_dest_inflight[p]`` is high while the start register holds a start
  toward *p*. The walk also waits for it, and it is always low by *d* + 1
  (assertion).
* Source pipeline: a source registers the port state of each of its open
  TLPs. A TLP whose last beat its source packed by *d* is committed, and the
  egress buffer must take its frame. From *d* + 1 a source ends the oldest
  TLP toward *p* in retry instead of packing its next beat, cancels its younger TLPs as in any retry and holds
  its admissions until the queues have rolled them back. The rollback
  returns the TLP toward *p* into a queue in flush mode, so a non-posted
  request gets UR and a posted request or completion is discarded, and the
  other TLPs are admitted again (review row R5-1). The down port's egress
  FIFO drops writes and returns their space until link-up, and a frame
  started earlier is filled and nullified there.

While ``stack_up_r`` shows an ingress stack in reset, its heads are ignored
and nothing is admitted from it. A start already in the start register
reaches an instance that is in reset and is forgotten with everything else,
and the source drops its open TLPs as before. While it shows an egress stack
in reset, nothing is admitted toward its ports and their FIFO space is held
at its initial value.

Scheduling
~~~~~~~~~~

The request, grant and accept round runs over registered stages:

1. *Request.* For every egress port, ingress port and class a request is
   registered when the head is valid, its source is not in reset, the egress
   port is present, ``dl_up``, not contained and not ``l1_block``, and the
   TLP is complete or may start under the cut-through rule. Two more bits are
   registered with it: whether the partner's credits less what is consumed
   and reserved cover the frame, and whether the FIFO space does as well.
2. *Grant.* One deficit round-robin arbiter per egress port
   (``kus_xbar_drr``, quanta of ``i_weight`` in segments, doubled at an x16
   port) keeps an owner among the ingress ports that request it, whatever
   the room at the port. An
   egress stack whose burst is not admitting, or whose burst ends in this
   cycle because its port's arbiter moved on, and whose order queue has room
   offers one of its ports, in round robin, to the source of that port's
   owner, once the owner's head fits in the credits and the FIFO space. A
   port without an owner, or whose turn ends in this cycle, is offered to
   the owner that its arbiter takes for the next cycle.
3. *Accept.* A source whose burst is not admitting takes one offer, in round
   robin among the egress stacks, and binds a burst (source, ingress slot,
   egress port) in a register. The sink records the source in its order
   queue of bursts in the next cycle, and its room counts that record.
4. *Admission.* Every cycle a bound source admits the first class of its
   path, from a rotating pointer, whose head is valid, whose credits and FIFO
   space less what is consumed and reserved cover it (checked against the
   registered counts less the reservation of the previous cycle's
   admission), and which may leave the ingress buffer. The admission is
   registered, and in the next cycle the source takes it from the push
   register while the reservation registers charge the arbiter with the
   frame's segments and reserve the credits and FIFO space. The burst ends
   when the arbiter moves on, when the burst has admitted its port's quantum
   in segments and its source has heads for another egress port
   waiting (a source whose port the arbiter keeps granting, being the only
   requester, must still serve its other sinks), when the path has no head
   while another ingress port requests a port of its sink or its source has
   heads for another port, or when its heads have been blocked or its path
   empty for seven cycles (FIFO space, credits, the cut-through rule) while
   the source's pipeline has room. A path that its queue feeds at about the
   sink's rate therefore keeps its burst, and its next TLP is admitted as
   its head arrives instead of after a new request, grant and bind.
   A marker then goes down the source's pipeline behind the burst's last
   TLP.

Because the arbiters see every ingress port that has a TLP for the port, a
port shared by two ingress ports is served by the deficit and the weights
even when it has room for one of them only. The owner keeps the port while
its head waits for FIFO space, which comes back whatever the other ingress
ports do, and a burst that ended after seven blocked cycles keeps the turn
when a head of its path has the credits. An owner none of whose heads has
the partner's credits passes its turn on after seven cycles in which
another ingress port could go, so that a class out of credits does not hold
the port against the other classes.

Three rules keep the sinks busy. A burst admits at most 24 segments while
an earlier burst of its sink still holds the sink, enough to fill its
pipeline for the handover, so that it does not hold the sink's FIFO space
the earlier burst needs. A port whose arbiter owner's source is bound to
another burst passes its turn on (the arbiter ends that owner's turn) when
another ingress port requests the port, so a free sink is offered to that
port instead of waiting. A source admits as long as its queues have room for
the start, counted as the queues count it (see Two admissions of one source),
and its markers never wait for that limit.
When a port's arbiter moves on from a bound burst, the next burst of the
sink binds in the cycle the previous one pushes its marker, so a sink loses
one admission cycle at each change of source. The grant looks ahead for the
turn that a charge ends: in every cycle the arbiter shows the owner it takes
for the next cycle if the turn ends (``o_next``), so in the cycle of the
charge that ends a turn the bound burst ends and the sink offers the port to
the next owner's source at once. The same offer binds the first burst of an
idle port in the cycle in which its arbiter takes an owner.

A TLP can be admitted in the cycle its end arrives on the slot. The source
checks the end reports of the cycle in which the push register reaches it and
of the cycle before, which is the admission's cycle, as it writes the
admission into its table: such a TLP is taken as fully arrived, with the cell
numbers of its header entry, and one that ended bad is dropped (the queues,
which get its bad report while it is open, free it at its end). The
admission therefore does not wait for the end reports, which arrive late in
the cycle. A source reports a retry to the scheduler from a register, one
cycle after the retry, while its hold already stops its admissions.

The admission stage selects the three heads of each bound source's path with
its registered burst and judges them (valid, FIFO space and credits against
the registered remainders, the cut-through rule and the bad-TLP guard), so
that the admission and its registers fit in one cycle and the reservation
follows in the next. A request judges a head whose TLP is arriving by the
threshold of the head's own size, which the slot compares with its arrived
cell count in the cycle. The admission compares the heads only
with registered views of the slots: a head whose TLP its slot showed in the
cycle before is judged by that cycle's start rule, whether the TLP is still
arriving or has just ended. A TLP that ended without meeting the rule is
therefore admitted one cycle after its end report at the earliest.

Because the admissions of one burst and the beats of the previous burst of
the sink overlap, the next owner of a sink is chosen while the previous
burst's TLPs are still in the pipeline. A sink's order queue holds the
sources of its bursts in grant order; a source sends beats to a sink only
while it is at the head of that queue, and the marker of its burst pops it.
When the last TLP of a burst ends in a beat and the marker is next, the
marker is taken in the same cycle, so a sink that changes source loses at
most one beat, and none when the next source's first beat is ready. The pop
is decided late in the cycle, so the order queue only registers it and
applies it in the next cycle, before its head and count are shown again.
A source sends its bursts in the order it bound them, so the next source of a sink
is often still sending its previous burst to another stack when its turn
comes, and the sink then gets nothing. The arbiter of an x16 port therefore
uses twice the ingress port's weight as its quantum, and so do the bursts
toward it. In ``top_utilization`` (seed 1, x16 port 1) the wait averaged 4.9
segments per change of source and took 11.8% of the sink's segments with
quanta equal to the weights of 32, with a change every 10.4 cycles. With
quanta of 64 it takes 5.4%, and the changes come every 18.6 cycles. The ports
of a split stack keep the weights as quanta, because quanta of 64 at every
port lowered ``top_perf_x8_acks`` (seed 1), where port 3 fell from 65.5% to
59.8% of its beats and port 1 with 500 ns Acks from 86.8% to 74.7%.

Credits and FIFO space
~~~~~~~~~~~~~~~~~~~~~~

Per port and class the crossbar counts the partner's header and data credits
reserved and consumed, modulo 2^12 and 2^16, and per port the FIFO space
reserved and in use. The releases of the four sources in a cycle are summed
in a tree before they meet a count. Only the reservation stage adds to them,
and only one source admits toward a port in a cycle, because a port belongs
to one sink and a sink to one admitting burst. The admission checks the
registered remainders less the reservation in progress, so two back-to-back
admissions can never both take the last maximum TLP's credits (review row
R3-2). The data remainder is saturated at 255 credits, and the subtraction
keeps it a lower bound. A release is seen by the admission a cycle after it
reaches the counts, which can only delay a TLP.

A reservation becomes consumption when the TLP's frame has been sent in full
without nullify, and it is released (the counts go down) when the TLP is
dropped or retried, and when it was not accepted, that is, skipped before any
of its beats was sent. The partner's credits of a nullified frame are
released. The FIFO space of a frame of which beats were sent stays in use
until the FIFO returns it through ``i_eg_ret``, because the nullified frame
is written in full; the FIFO space of a TLP that sent no beat is released.
``kus_stack_egress`` returns space in the cycle it reads the segments, so the
loop from a reservation to the space coming back is as short as the
pipeline allows: admission, header two cycles later, cell reads from the
arriving header, data two cycles after the read and packed in the cycle it
lands, the beat registered, the stack's input register, the FIFO.
The credit counts are cleared while ``i_fc_limit_valid`` is low and the FIFO
space is set back to its initial value (120 segments for slot 0, 34 for other
slots and ``LOC_FIFO_SEGS`` for the local sink) while the sink's stack is in
reset; a TLP admitted before either event releases nothing afterwards. An
assertion checks every cycle that the credits reserved and consumed never
exceed the advertised ones.

Frames and packing
~~~~~~~~~~~~~~~~~~

A source writes the framing DW (``len_dw`` = 1 + header DWs + payload DWs + 1
with TD + 1, ``src_port`` of the ingress port and the decision's ``disp``),
the header with Type 1 changed to Type 0 when the decision asks for it, the
payload shifted out of the cells, the ECRC digest from the header entry when
TD is set and a zero LCRC DW. The local source carries at most one payload
DW, taken from the digest field.

Frame segment *k* needs payload cells *k* - 1 and *k*. The cells of the open
TLPs sit in the staging buffer in TLP order, so a beat needs at most five
consecutive staging slots. A TLP starts at segment 0 of a beat or right after
the end of the previous TLP of the same burst; a beat therefore carries at
most one start. This gives four segments per cycle toward one sink for TLPs of
four segments or more and one TLP start per cycle for shorter ones, across
TLP boundaries, ingress slots and queues. The staging buffer of 32 cells
covers the loop from a freed slot to its data (about seven cycles at four
cells per cycle, because the generator sees a freed slot a cycle late and the
read request is registered) with a beat to spare, and its reads are scheduled per bank
oldest first, so two TLPs packed into one beat whose cells sit in the same
bank cost no beat (review row R3-5).

Cut-through
~~~~~~~~~~~

With ``KUS_EN_CUT_THROUGH`` and ``ct_enable`` set, a TLP still arriving on its
slot (``i_rx_busy`` with its header entry) may be admitted once

    ceil((C - a) / b) b t + 16 m <= 4 (C + 7)

where C is its payload cells, a the cells already written, m is
``ct_margin``, b the cells of one beat of the slot in the mode ``i_bif_mode``
(4, 2 or 1) and t the time one cell takes to arrive, in sixteenths of a
cycle. The right side is the time after admission at which the crossbar
needs the last cell. The time t is the larger of the slot's own (4, 8 or 16) and that of
the source port's link at its ``i_pl_speed`` and ``i_pl_width``, rounded up,
as this table gives it for x16. Each halving of the width doubles it, and a
code out of range counts as 2.5 GT/s at x1.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Speed
     - Link bytes a cycle at x16
     - t at x16
   * - 2.5 GT/s
     - 6.7
     - 77
   * - 5 GT/s
     - 13.3
     - 39
   * - 8 GT/s
     - 26.3
     - 20
   * - 16 GT/s
     - 52.5
     - 10
   * - 32 GT/s
     - 105
     - 5

The rule counts whole beats because a PHY can hand over a link slower than
its slot a whole beat at a time, and the next beat can then be a full beat
time away. It therefore holds whether the PHY delivers at the slot's width or
at the link rate.

The rule is never evaluated in the cycle of an arrival. Each slot registers
its t and b from the port inputs, and after a change of t, b or m it
refills a table of 17 thresholds, one size per cycle: the entry for C is the
fewest arrived cells a for which the rule holds. While the table refills,
every threshold equals C, so a slot is store-and-forward for the 17 cycles
after a change of its speed, width or mode or of ``ct_margin``, which it
sees two cycles after its input changes. In the cycle
of an arrival the arrived cell count is compared with every threshold of
the slot, and the head whose header entry the slot shows takes the result for
its own size.

With the reset margin of 1 a 512-byte write (C = 16) may start with three
beats to come from a x16 link at 32 GT/s, with one beat to come at 16 GT/s,
with three cells to come from a x4 link at 32 GT/s and with six from a x8 link
at 32 GT/s. From a x16 link at 8 GT/s it may start with its last beat to come
only at a margin of 0, and at 5 GT/s or slower it waits until it is complete.
At 32 GT/s and 16 GT/s a x16 write has fully arrived before its header is
admitted, so in practice a copy from a x16 source starts early only at
8 GT/s. The admission uses the rule judged in the cycle before for the
TLP its slot showed in that cycle, so that a TLP is never admitted on the rule
of another TLP. When that TLP has ended in the meantime, its source sees the
end report in the cycle of the admission and takes the TLP as fully
arrived. Its cell
numbers are taken from ``i_rx_cellmap`` as the cells arrive, and a cell is
read only once it has arrived. Its last segment waits for ``i_rx_end``. A TLP
that ends bad, or whose source stack goes into reset, ends in drop. If a cell
that the next beat of a started frame needs has not arrived, the transfer ends
in retry, the TLP then waits until it has fully arrived, and every younger TLP
of the source is retried with it without any beat (the source admits nothing
until they have left). An aborted frame that has started is filled with zero
segments up to the length in its framing DW and ends with ``nullify`` set; one
that has not started sends nothing.

After a TLP ends bad on ``i_rx_end_bad``, its header entry is not admitted for
31 cycles, so that its bad report can reach the queues first.

Latency
~~~~~~~

From a valid head, the request is registered (1 cycle), the arbiter's owner
is registered (1), the burst is bound (1), and the TLP is admitted. A TLP
without payload leaves the source's output register five cycles after its
admission (header entry, capture, packing, assembly), and one with payload
seven (header entry, cell read, data, packing, assembly), so the egress stack
sees its first beat eight or ten cycles after the head became valid. The
unloaded 64-byte read of ``top_latency`` takes 48 cycles from PHY to PHY,
at the 48-cycle limit.

Resets and idle
~~~~~~~~~~~~~~~

While an ingress stack is in reset its heads are ignored and every TLP open
from it is dropped: a started frame is filled and nullified, the others are
skipped, and no end is reported. While an egress stack is in reset nothing is
written to it. ``o_stack_idle[s]`` is high when no TLP is open from or toward
stack *s* and no burst of it is bound.

Layout
~~~~~~

For layout (``make pnr``) the crossbar is cut into the units listed in
``syn/reduced.mk``, each synthesized with the others as black boxes and timed
at its pins with the port budgets of ``syn/constraints.sdc``. Every source is
one ``kus_xbar_src``, laid out once with the parameters of a stack source. The
local source is the same module without the staging buffer and the arrival
tracking, so its paths are a subset of the stack source's. The reduced build
keeps every path and shrinks only the depths below.

.. list-table::
   :header-rows: 1
   :widths: 22 30 16 16 16

   * - Unit
     - Contents and reduced parameters
     - Cells
     - Port bits
     - Full-size depth
   * - ``kus_xbar``
     - Wiring, port state decode, header read ports and beat multiplexers
     - 8,681
     - 38,337
     - (none)
   * - ``kus_xbar_sched``
     - Requests, arbiters, bursts and admissions
     - 102,371
     - 27,490
     - (none)
   * - ``kus_xbar_credit``
     - Reservations, ``LOC_FIFO_SEGS`` 8
     - 17,372
     - 1,760
     - 32
   * - ``kus_xbar_src``
     - Table, generator, packing and beat assembly, ``OPEN_DEPTH`` 8 and
       ``STAGE_DEPTH`` 16
     - 35,183
     - 3,389
     - 16 and 32
   * - ``kus_xbar_stage``
     - Staging buffer and payload reads, ``DEPTH`` 16
     - 32,249
     - 2,422
     - 32

The figures come from ``make pnr-synth`` with the crossbar entries of
``syn/reduced.mk``. ``kus_xbar_sched`` is still over the 40,000-cell limit, so
``make pnr-synth`` fails on it. Three boundaries are not yet registered. The
staging buffer's front (``i_cf``) selects the packing window and the oldest
unread cells in the same cycle (-439 ps at its 40% budget), and the sources'
marker pops (``o_turn_pop``) and retry flag (``o_retry_now``) are decided by
the packing step and read by the scheduler in the same cycle.

Verification
------------

Both units have a unit testbench in ``dv/unit``, listed in ``dv/suites/voq.tsv``
and run by ``dv/run_tests.sh``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``voq_unit``
     - ``kus_voq`` with four slots and 64 header entries against a reference
       model of the queueing rules: IDO table overflow, IDO match, RO,
       broadcast behind a held write, broadcast with a local copy, flush with
       non-posted requests moved to UR, bad TLP unlink, bad TLPs at each
       depth from the second to the sixth entry of a queue of eight (two at
       a time where they fit), consecutive pops of
       one queue (one start per cycle, for writes, for reads, and for reads
       with held writes queued behind them on their path), a retry with several open transfers
       of one queue and of several queues (rollback order), a bad report for
       a queued entry next to an open one, a read held while 3,000 posted
       writes pass it and then passing four writes queued after it (a wrap of
       the posted numbers), the staged admission cases below, then random
       decisions with port flaps, stalls, bad reports and retries with up to
       eight open transfers, every other block of 1,000 cycles holding its
       transfers longer so that all eight are open at times. A start finds
       eight transfers open only when the oldest ends in commit or drop in
       the same cycle, and the test fails if no start does. The testbench
       admits like the crossbar: from the
       head shown in one cycle, or from the next entry while its start
       register holds a start of the same queue, and it starts the admitted
       entry in the next cycle. Every start is checked against the entry
       admitted, for order within its queue, ordering against earlier posted
       entries, and flush and bad state; every free for a header entry that
       is no longer queued or open; and every port's flush against the
       4,096-cycle bound. At least one admission from a next entry is
       required.

       Staged admission cases: R4-1, the second entry of a queue reported
       bad while it is shown as next and not admitted, in the cycle before
       its admission, in the cycle of its admission, in the cycle of its
       start and while it is open (freed exactly once, started at most once,
       never started from the next register, always opened once admitted
       before the report); R4-2, three posted writes of one queue with a read
       behind them on the same path, the first two open and the third in
       the start register when the oldest ends in retry (the third's start is
       cancelled, the writes return in order, the queue is shown again from
       the first write, and the read stays hidden until the writes that
       started again have ended); R4-3, the port of three writes and two
       reads going down 0 to 6 cycles after the first admission (each entry
       started or flushed, never both, and the port flushed).
   * - ``voq_local_unit``
     - The same testbench on the local port's instance (one slot, ``LOCAL``
       set), whose flush discards non-posted requests too.
   * - ``xbar_unit``
     - ``kus_xbar`` with stacks at x16, 2x8 and 4x4, against models of the
       ingress buffers, the queues (with open transfers ending in order and
       the rollback of a retry), the egress FIFOs and the link partners'
       credits: frame contents of every delivered TLP, FIFO fill against its
       size, partner credits against their limits, no cell read before it
       arrived, no retry at nominal link rates, no retry from a x16 source
       at 2.5 to 16 GT/s whose cells arrive a beat at a time at the link rate
       (with starts before the TLP has arrived at 8 and 16 GT/s and none
       below, at a margin of 0), cut-through
       starts (each
       checked against the start rule of the cycle before, for the TLP its
       slot showed in that cycle), a TLP ending bad during its transfer
       (dropped and nullified at full length), a stalled arrival (retried
       with the TLPs behind it, then delivered in order), back-to-back mixes
       of 1 to 17 segments, a bad TLP in the middle of a burst, flush of a
       burst's queue, a broadcast-like copy behind a burst, backpressure from
       every egress FIFO, an ingress stack reset mid-burst, R3-2 (credits and
       FIFO space at exactly one maximum TLP while two sources and back-to-
       back TLPs of one queue compete), R3-5 (back-to-back 128-byte writes,
       segments per cycle measured and printed), a shared sink (ports 1 and 5
       each keep 300 four-segment writes queued toward port 0, which drains
       one stream, with equal weights, weights of 2 to 1, and the partner's
       credits as the limit: each port's share of the segments delivered in a
       350-cycle window must lie within 0.08 of its weight's share), and the
       credit counters and FIFO space at idle. Posted writes of every path
       must be delivered in queue order. The egress model drops every frame
       packed from the cycle after a source saw its port down, and entries rolled
       back toward a down port go to the flush. Review cases: R5-1, a read
       behind four writes whose port drops 0 to 15 cycles after it was
       queued (at least one read started and then flushed, none committed
       without its frame); R5-3, two and three TLPs of one queue ending bad
       on one slot about three cycles apart behind a head that waits for
       credits, their unlinks 18 to 28 cycles later (none of them admitted);
       R4-2, twelve posted writes of one queue, toward two sinks in turn,
       behind a cut-through TLP that stalls (retries required, order
       checked).
   * - ``xbar_r5_2``
     - ``kus_xbar`` from reset with ``+r5_2``: 48 trials of a cut-through
       TLP from the x16 slot that stalls with four cells in, admitted behind
       writes of five and two segments toward the local port while the
       local FIFO holds them, with a head of another queue of the source.
       Nothing may start in the cycle of a retry or be delivered twice, and
       at least one retry must meet a commit waiting in the end queue.
   * - ``xbar_short_rate``
     - ``kus_xbar`` from reset with ``+short_rate``: each source in turn,
       the local source included, keeps one queue 128 entries deep, first
       with header-only TLPs and then with TLPs of 1 to 4 DW of payload (one
       DW from the local source). The sink is port 0, or the local sink for
       source 0, and it takes every beat on unlimited credits while every
       other source is idle. After a warm-up of 100 cycles the starts of the
       source and the frames at the sink are counted over 600 cycles, and
       each count must reach one per cycle. That bound follows from the
       admission of one TLP per cycle and from the beat, which carries at
       most one frame start and four segments, so a sink takes one frame of
       up to four segments per cycle. Every phase ends with its queue drained
       and its frames checked as in ``xbar_unit``.
   * - ``xbar_unit_stale``
     - ``xbar_unit`` with ``+stale_show``: a slot that goes idle at the end of
       a TLP keeps showing that TLP's header entry number with the cells of
       another TLP, as a retired tracker entry can. No cell of the
       delivered frames may come from that map.

Measured figures
~~~~~~~~~~~~~~~~

``xbar_unit`` prints the source throughput of 96 back-to-back 128-byte writes
toward the x16 sink: 480 segments in 120 cycles, 4.00 segments per cycle
(R3-5), and 3.45 to 3.62 segments per cycle for 200 back-to-back TLPs of 1 to
17 segments of every class from one slot, whose short TLPs are bound by one
start per cycle. In the shared sink of ``xbar_unit`` each port gets 0.43 to
0.54 of the segments at equal weights and 0.68 to 0.69 at 2 to 1 (seeds 1 to
3), and port 0 takes 3.55 segments per cycle from four-segment writes with
equal weights of 16 segments, whose quanta are 32 at the x16 port. With quanta
equal to the weights it took 3.20, one admission cycle being lost at each
change of source. 33 one-segment reads of one queue start in 33 consecutive
cycles in ``xbar_unit``, and eight pops of one queue take eight consecutive
cycles in ``voq_unit``. ``xbar_short_rate`` measured 1.000 starts and 1.000
frames per cycle from every source with header-only TLPs and with TLPs of 1
to 4 DW of payload (seeds 1 to 3, both simulators). With payload, up to seven
transfers of a stack source were open at the queues after the ends and starts
of a cycle, so the scheduler counted ``XFER_OPEN_MAX`` open in the cycles in
which one of them ended. The source kept its rate only because such an end
lets the admission through, and one more cycle from admission to end would
cost throughput. ``top_utilization`` (writes of 4 to 512 bytes, all
stacks x16) gave 90.0% egress utilization on the worst port (91.7%, 90.0%,
90.4%) with the x16 egress FIFO at 120 segments, on the branch that deepened
it, and 88.5% once the other crossbar and receive changes were merged with it.
The doubled quanta of x16 ports give 94.8% (seed 1), and 94.2% with the
reservation stage (94.3%, 94.2% and 94.5% at ports 0, 1 and 5, seed 1,
simulator). With an egress FIFO of 64
segments it gave 85.2%, because about 36 segments of FIFO space are reserved
for TLPs still in the source pipeline, so the egress ran dry while every queue
held TLPs for it. A register between the admission and the source's table,
tried for timing, gave 78.2% in an earlier run and was removed.
``top_latency`` and ``top_min_latency`` give 48 cycles against the 48-cycle
limit.

Both units miss 600 MHz at the ASAP7 slow corner in ``make synth``, each
synthesized alone. The start, class, slot, port, end and result of a
transfer at ``kus_voq`` are timed as outputs of the crossbar's registers (10%
of the cycle) in ``syn/constraints.sdc``, and so is the port state, the output
of ``port_state_r`` in ``kus_top``. Every other port is timed at 40% of the
cycle. Runs of ``make synth`` (unit ``kus_voq``) measured the queues as they
changed, and the last row is the current design:

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 24

   * - Design
     - Worst slack (ps)
     - Layout estimate (ps)
     - Failing endpoints
     - Worst paths
   * - Single-cycle admission
     - -293.2
     -
     -
     - the start's class, then timed at 40% of the cycle, into the popped
       queue; ``i_bad_hid`` into the bad report members (-286 ps)
   * - Staged admission, next entry straight from the node RAM read
     - -267.4
     - +8.0
     - 10,115
     - ``wr_r`` of ``kus_voq_open`` through the rollback push into the head
       registers; ``i_xfer_dest`` through the started head into the queued
       flags (-255 ps); ``dec_r`` of ``kus_voq_dec`` into the ID table
       (-231 ps); ``i_xfer_end`` into the ID table (-171 ps)
   * - Next entry from registers, rollback step, posted releases and the
       queued flag of a started entry registered
     - -182.2
     - +36.0
     - 2,687
     - ``dec_r`` through the append's path multiplexer into the ID table (39
       logic levels); ``dec_r`` into the third entry's registers (-93 ps);
       ``i_xfer_dest`` into the open transfers' information (-48 ps)
   * - Pops and appends decoded one-hot, the ID table looked up on every path
       at once, the clear prefixes and the oldest open posted entry
       restructured
     - -133.8
     - +7.0
     - 480
     - ``rd_r`` of ``kus_voq_open`` through the released node and the
       broadcast groups into the free queue (23 logic levels);
       ``i_xfer_result`` into the clear prefixes (-127 ps); ``rd_r``
       through the oldest open posted entry into the restamped start
       information (-120 ps) and the registered ordering checks (-107 ps);
       ``dec_r`` into the ID table (-74 ps)

The two runs after the staged admission are the two attempts at the clock
for the registered next entry, and the miss is listed in the README. The
release of the oldest open transfer still selects its node through the read
pointer in the cycle of the end, and the oldest open posted entry of a path is
still found in the cycle that uses it. Both would need a register of the
oldest open entry, updated as transfers start and end, which was not built.
``kus_xbar`` misses the clock in every run. Runs of ``make synth`` (unit
``kus_xbar``) measured the staged admission as it landed:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Design
     - Worst slack (ps)
     - Failing endpoints
     - Worst paths
   * - Single-cycle admission, cut-through rule with a multiply (the
       previous figure of this guide)
     - -1,009.9
     - 13,451
     - ``i_rx_hid`` through the cut-through rule into the requests (39
       logic levels)
   * - Threshold table, link inputs not yet registered
     - -1,090.9
     - 13,013
     - ``bp_r`` of a source through the packing decision into its table
       (42 logic levels); ``i_weight`` into the deficits (-974 ps)
   * - Registered link inputs, shared registers of ``kus_top`` timed as
       register outputs
     - -1,088.5
     - 10,623
     - ``bp_r`` through the packing decision (49 levels); ``i_head``
       through the admission into the deficits (-920 ps)
   * - Start register and next entries
     - -1,311.7
     - 9,746
     - the start register (``start_slot_r``) through the next-entry
       selection and the admission into the deficits; ``bp_r`` through the
       packing decision (-1,088 ps)
   * - Reservation stage after the admission, look-ahead grant, refunds,
       per-queue next-entry select
     - -1,331.4
     - 8,642
     - ``i_weight`` through the look-ahead pick's refill check, the sink
       and source offers and the bind into ``bslot_r`` (67 logic levels);
       ``i_weight`` through the burst's quantum check and the admission
       into the header read address ``o_hdr_rd_hid`` (-1,289 ps); ``bp_r``
       through the packing decision (-997 ps); the end queue count through
       the releases into the registered data remainders (-695 ps)

The layout estimates of the last four runs are -879, -850, -938 and -945 ps.
The reservation stage took the credit arithmetic and the deficit charge off
the admission, and the deficits no longer appear among the worst endpoints.
The worst paths of the last run start at the weights, which reach the unit
as outputs of ``weight_r`` in ``kus_top`` at 10% of the cycle: the
look-ahead pick checked the picked requester's refill before it offered the
port, and the burst's quantum compare gated the admission. A variant that
compared the quantum a cycle late and offered the look-ahead pick without its
refill check measured -1,360.5 ps with 11,263 failing endpoints and the same
paths, because the turn end of the charge in progress (``o_spending``) adds
the owner's weight to its deficit and gates both the admission and the
offer. It lowered ``top_utilization`` to 93.5% and was not kept. The admission
also still drives the header read address toward the ingress buffer in its
own cycle, from heads timed at 40% of the cycle to an output timed at 40%.
The packing decision of a source reads its two oldest TLPs through a
16-entry table pointer and decides the beat in the same cycle, and it needs
the two oldest TLPs held in registers. The clock is out of reach in every
run, so synthesis relaxes every path and the worst figure shifts between
runs.

Runs of ``make pnr-synth`` with ``PNR_UNITS="kus_xbar_src:SOURCE=1"`` measured
a stack source alone, with its staging buffer and at full depths:

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Design
     - Worst slack (ps)
     - Cells
     - Worst paths
   * - Single-cycle generator, read requests decided from the front in the
       cycle they are sent, reset on every table register
     - -679.1
     - 112,683
     - ``bp_r`` through the generator into the staging buffer's cell
       numbers (41 logic levels); the front ``cf_r`` into
       ``o_cell_rd_cell`` (-631 ps); ``i_rx_hid`` into the cell maps
       (-269 ps); the reset into the cell maps (-224 ps)
   * - Table contents without reset, positions reserved a cycle before the
       cell numbers are read, registered read requests, per-entry limits in
       the generator
     - -498.8
     - 106,135
     - the staging buffer's free pointer through the in-order free scan
       into the slot states; ``bp_r`` through the packing decision into
       ``o_turn_pop`` and ``o_retry_now`` at their 40% budget (-477 and
       -436 ps) and into the front (-406 ps); a table entry's arrived cells
       through the generator's count (-461 ps); ``i_rx_hid`` into the cell
       maps (-334 ps)

In the reduced build, with the staging buffer as a unit of its own, the source
measures -202.5 ps (the generator's count, then the packing decision at
-139 ps) and the staging buffer -439.2 ps (its front input).

``make synth`` of the whole crossbar measured -1,120.8 ps with 10,260 failing
endpoints after these changes, and ``make pnr-synth`` of ``kus_xbar`` whole at
``LOC_FIFO_SEGS`` 8 measured -1,193.0 ps with 12,551 failing endpoints
(-1,271.6 ps and 15,167 before), the worst paths still starting at
``i_weight``. The reset reaches every register with 40.6 ps to spare
(-446.3 ps before). The source's own worst path in both runs is ``bp_r``
through the packing decision (-779 and -742 ps), worse than in the source
alone, because synthesis relaxes every path of a design that misses the clock
by that much.
