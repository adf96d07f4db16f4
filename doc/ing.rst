Ingress buffer
==============

``kus_ing`` holds the shared ingress buffer of one stack. It takes the TLP
frames that the stack's data link layers deliver, checks each TLP as it
arrives, stores its header and its payload apart, and queues every accepted
header for routing in arrival order. It also keeps the credits that each port
of the stack advertises. Header entries and payload cells are freed out of
order, so a TLP that waits on a stalled egress holds only its own entry and
cells.

The block is built from these modules, one per file in ``rtl/ing/``:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kus_ing``
     - Acceptance of new TLPs, bank choice, release, ownership checks
   * - ``kus_ing_parse``
     - Slot map, frame tracking per slot, header checks, payload realignment
   * - ``kus_ing_credit``
     - Credit counters per slot and class, overflow check, return guard
   * - ``kus_ing_place``
     - Header bank and first cell bank of each start
   * - ``kus_ing_cells``
     - Cell queues per bank, payload RAMs, cell free lists, least free bank
   * - ``kus_ing_track``
     - Tracker of TLPs in flight, header store, release records, ``o_rx_*``,
       bad-TLP FIFO
   * - ``kus_ing_rq``
     - Route queue
   * - ``kus_ing_freelist``
     - Bit-vector free list with a pipelined pick, used for cells and headers
   * - ``kus_ing_pkg``
     - Internal types

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_SLOTS``
     - 4
     - 4 for a downstream stack, 1 for the upstream stack (the mode is then
       taken as x16)
   * - ``HDR_ENTRIES``
     - 736
     - Header entries, a multiple of 4, split over four banks
   * - ``DATA_CELLS``
     - 2048
     - Payload cells of 32 bytes, a multiple of 4, split over four banks

Internal sizes are fixed in ``kus_ing_pkg``: 32 tracker entries, a cell
queue of 8 cells per bank, 8 entries of TLPs in progress per slot and 8
entries of bad TLPs waiting for ``o_bad_valid``.

Pipeline and timing
-------------------

Every count below is in cycles after the cycle in which a beat is presented
on ``i_beat``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - The beat is registered. Each segment is given its slot, its frame
       position and the TLP that owns it.
   * - 2
     - Header checks, credits of each new TLP, payload realignment into
       cells, ends and ECRC digests found.
   * - 3
     - Overflow check, acceptance, header bank and first cell bank chosen,
       cells claimed, credits counted.
   * - 4
     - Header entry and tracker entry taken, route queue written, ``o_tl_ev``
       pulses, cells written to a bank whose queue is empty and queued
       otherwise.
   * - 5
     - ``o_rq_valid`` for the first TLP of an empty route queue.

Reads for the crossbar return data two cycles after the request, on
``o_hdr_rd_data`` and ``o_cell_rd_data``. A release on ``i_free_valid`` frees
the entry and its cells three cycles later, and its credits reach ``o_fc_alloc``
when the return guard next passes (see Credits).

Slots and frames
----------------

Segments are assigned to slots by ``i_mode`` as listed in ``doc/ports.rst``.
Within a slot the valid segments of a beat form a prefix, and several TLPs
can start in one beat. At most one TLP of a slot carries over into the next
beat. The block does not assume that a frame in progress continues in the
next beat, so idle beats inside a frame are tolerated.

The framing DW gives the frame length in DW. The received payload is the frame
length less the framing DW, the header, the digest when TD is set and the
LCRC DW. A TLP ends at the segment marked ``eop``. The end is checked against
the frame length (segment and ``last_dw``), and a mismatch makes the TLP
malformed at its end.

Checks
------

Every check except the end position is decided from the first segment, which
always holds the whole header.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Fmt and Type
     - Memory, I/O, configuration, completion, AtomicOp and message types
       with a legal Fmt. Message routing 110 and 111, TLP prefixes and
       reserved types are malformed.
   * - Length
     - With data, the received payload equals Length (0 meaning 1024 DW).
       Without data, no payload is received.
   * - Max_Payload_Size
     - Length of a TLP with data is at most 128 DW (512 bytes).
   * - TD
     - A digest present without TD, or missing with TD, shows up as a
       payload that does not match Length and is malformed.
   * - Byte enables
     - Memory requests of 1 DW have Last BE 0000. Longer memory requests
       have First BE and Last BE both nonzero. I/O and configuration requests
       have Length 1 and Last BE 0000.
   * - 4 KB boundary
     - A memory request does not cross a 4 KB boundary.
   * - Receiver overflow
     - The header and data credits of the TLP, added to those of earlier TLPs
       of the same slot and class in the beat, fit in the credits advertised
       and not yet received: ``i_fc_adv`` less ``o_fc_rcvd``.

A TLP with Length 0 and data is counted as 256 data credits and is
malformed. ECRC is stored in the header entry and forwarded untouched, and a
poisoned TLP is forwarded.

A TLP is accepted when it fits the credits, is not malformed and, if it ends
in its first beat, ends good. An accepted TLP takes a header entry and a
tracker entry and enters the route queue. A TLP that is not accepted takes
nothing, and a TLP that was received by the transaction layer (see Credits)
gives its credits back at once.

``o_tl_ev[s].malformed`` and ``o_tl_ev[s].rx_overflow`` pulse four cycles
after the beat that holds the last segment of the offending TLP, unless the
data link layer discarded that TLP (``nullify`` at ``eop``). Several events of
one slot in one beat give one pulse.

Storage
-------

A header entry (``hdr_entry_t``) holds the 4-DW header, with DW 3 cleared for
a 3-DW header, the ECRC digest when TD is set (otherwise 0), the received
payload length in DW and the cell map. Header entry *h* is in bank ``h[1:0]``.

Cells hold payload only, realigned so that cell *k* of a TLP holds payload
bytes 32\ *k* to 32\ *k*\ +31. Bytes of the last cell past the payload are
undefined. Cell *c* is in bank ``c[1:0]``. The cells of a TLP rotate through
the banks from its first bank, so cells 4\ *i* to 4\ *i*\ +3 are in four
different banks and one read on the four lanes returns 128 bytes.

Each bank has a free list kept as a bit vector. A two-stage pick moves free
entries into a ready queue of four, and the ready queue is filled with entries
0 to 3 by reset, so a TLP in the first cycle after reset is stored. Up to four
cells of one bank are freed per cycle.

Cells are written through a queue of 8 cells per bank, because a beat can
hold more cells for one bank than a bank can write (a TLP that ends can
complete two cells in its last segment). When the queue of a bank is empty,
the first cell for that bank is written in the cycle it arrives and only the
others are queued, so the queue adds no cycle to an unloaded TLP. A cell takes
its cell number when it is written, not when it is queued. A TLP's entry in the tracker collects its
cell numbers and its digest. When the TLP has ended and all its cells are
written, the tracker chooses it to leave. The choice is registered, and in the
next cycle the tracker writes the complete header entry and a release record
and frees the tracker entry. An entry is left out of the choice in the cycle
of its write. Each header bank writes one entry a cycle. When several TLPs of
one bank are ready, the oldest is chosen first, so a TLP waits at most for the
older TLPs of its bank. A TLP that continues past its first beat is ready only
once every older such TLP of its slot has been chosen. While a TLP is in the
tracker, a header read of its entry is answered from the tracker, so
``o_hdr_rd_data`` is never older than the TLP.

The tracker entries and the cell queues are registers, not RAMs. Every entry
is written by its own decode of the entry number, because four starts, four
ends, four digests and four cell writes can update the tracker in one cycle,
and a cell queue takes up to eight cells in a cycle. Each is small enough to
stay below the flow's 4,096-bit limit for register arrays.

Bank choice
-----------

The space of a cell bank is its free cells less the cells claimed by accepted
TLPs whose cells are not yet written. The least free bank *L* is registered,
with the highest bank number on ties, so a decision sees the space of two
cycles before.

The starts of one beat are laid out as one rotation that begins at bank
*L*\ +1. Start *j* of the beat takes as its first bank *L*\ +1 plus the
cells of the earlier starts of the beat, modulo 4, and its further cells
rotate from there. If the starts of a beat carry *C* cells in all, every bank
receives floor(*C*/4) or floor(*C*/4)\ +1 of them, and the banks that receive
the extra cell are *L*\ +1 to *L*\ +(*C* mod 4), never *L*. All cells of an
accepted TLP are claimed at its start, and cells that never arrive (a frame
that ends early) are given back when the TLP leaves the tracker.

Header banks are chosen per class. The block counts the header entries of
each class in each bank, and ranks the banks for each class by that count,
fewest first, then by free entries, then by the lowest bank number. The
ranking is registered. Each start takes the first bank in its class's ranking
that no earlier start of the same beat has taken, so the headers of one beat
go to distinct banks. Because each class is balanced on its own, the entries
of a class that cannot leave (completions toward a port that does not drain,
for example) stay spread over the four banks, and the return guard does not
hold back the credits of the other classes.

TLPs in progress
----------------

A TLP that continues past the beat in which it starts is shown on
``o_rx_busy``, ``o_rx_hid``, ``o_rx_cells`` and ``o_rx_cellmap`` of its slot
from cycle 5 until it leaves the tracker. ``o_rx_cells`` counts the cells from
cell 0 that are written, and ``o_rx_cellmap`` holds their numbers. If a slot
has more than one such TLP in the tracker (the first one still waiting for a
cell write), the oldest is shown. ``o_rx_end`` pulses in the cycle after the
shown TLP is chosen to leave the tracker, after its last cell is written, and
``o_rx_end_bad`` with it when the TLP ended bad. The header entry is written at
the end of that cycle, and a header read until then is answered from the
tracker. A TLP that
starts and ends in one beat is never shown. Its header entry is complete
within a few cycles of its end, and before that a header read of it is
answered from the tracker.

Route queue and bad TLPs
------------------------

The route queue holds ``rq_entry_t`` entries in arrival order: lane order
within a beat, then beat order. It is written with up to four entries per
cycle and read with one per cycle through ``o_rq_valid``, ``o_rq`` and
``i_rq_ready``. It has ``HDR_ENTRIES`` places and cannot overflow, because
every entry owns a header entry. An entry stays on ``o_rq`` until it is
taken.

A TLP that continues past its first beat is queued before its end is known.
If it then ends bad (``nullify`` at ``eop``, or an end that does not match its
frame length), its hid is reported once on ``o_bad_valid`` and ``o_bad_hid``,
one per cycle, from three cycles after it leaves the tracker. Its header entry and cells stay in
use until ``i_free_valid`` names it, which ``kus_voq`` does after it has
unlinked the entry.

Release
-------

``i_free_valid`` with ``i_free_hid`` frees a header entry and its cells, and
returns the TLP's credits (one header and ceil(payload DW / 4) data credits) to
its slot and class, unless the data link layer discarded it. Any hid that is in
use may be released, once. ``o_empty`` is high when no header entry is in use
and no frame is in the pipeline.

A TLP can be released while it is still arriving. ``kus_voq`` drops a TLP at
its routing decision when its egress port is down or in flush mode, and the
decision is made from the header, so the rest of a long TLP from a slow port
can still be on its way. Its release record and cell map are written only when
it leaves the tracker, so the release cannot run then. The tracker compares
every release with its entries in the cycle after ``i_free_valid`` and
registers the result. In the next cycle a match cancels the release, marks the
entry released, or marks the retirement of the entry if it left the tracker
in the cycle of the compare. When a marked entry leaves the tracker its hid is
put on a held list of 8 entries instead of the bad list, because ``kus_voq``
no longer holds it. The held list issues one
release in every cycle in which ``i_free_valid`` is low, through the same
three-cycle path. A held TLP therefore returns its credits when it is
complete, and never as a bad TLP. If ``i_free_valid`` stays high in every
cycle, held releases wait; the held list is asserted never to overflow.

``dv/formal/ing_track.sby`` checks the release path of ``kus_ing_track`` in
``dv/formal/fv_ing_track.sv``, with 8 header entries, TLPs of up to two cells
and releases at any time after the start of a TLP: a release goes ahead only
once it was requested, only after its TLP has ended with every cell written,
and with the length and cell map that this TLP wrote. It is a bounded proof of
8 cycles (``abc bmc3``), enough for a release in the cycle after a start,
which is where the tracker without the hold fails (at step 6, on a copy with
the cancel tied low). The ninth step alone took 387 s, so the proof stops at
8, and the later steps of a held release are covered in simulation only. The same harness runs in simulation for 40,000
cycles (``formal_sim_track``) and counts the releases that were held.

Credits
-------

The credits of a x16 port are in the table below. P and Cpl come from
``i_csr_stack``, and NP is fixed. A x8 slot gets half of each value and a x4
slot a quarter, rounded down. A slot that the mode leaves unused has none.

.. list-table::
   :header-rows: 1

   * - Class
     - Header credits
     - Data credits
   * - P
     - ``p_hdr`` (320 after reset)
     - ``p_data`` (2048)
   * - NP
     - 64
     - 64
   * - Cpl
     - ``cpl_hdr`` (320)
     - ``cpl_data`` (1152)

``o_fc_rcvd`` counts credits received and ``o_fc_alloc`` credits allocated,
both cumulative and modulo the widths of ``fc_cnt_t``. A TLP is received when
it fits the credits and the data link layer did not discard it. A malformed
TLP is received and gives its credits back when it is released, or at once
when it was not accepted. A TLP that overflows is reported and dropped, and is
not counted as received. A TLP that continues past its first beat is counted
at its start and taken off ``o_fc_rcvd`` again if it ends with ``nullify``,
from cycle 5 after the beat that holds its end.

The difference ``o_fc_alloc[s] - o_fc_rcvd[s]`` is always the credits that
the block can still take from the partner of slot *s*. The partner may use
only those that the data link layer advertised, which can be fewer: without
Scaled FC it offers at most 127 headers and 2047 data credits of a type, and
with it the offer is rounded down to the scale. ``i_fc_adv[s]`` is that
advertised limit in the counters of this block, and the overflow check
measures each TLP against ``i_fc_adv[s] - o_fc_rcvd[s]``, registered a cycle
after the limit moves. The limit holds while the link is down, so the TLPs
still in the parser are checked against the limit that they were sent for.
``o_fc_rcvd`` keeps counting across a
link drop, so the data link layer takes the received count at InitFC as the
base of the partner's counters and subtracts it from both. Reset sets
``o_fc_rcvd`` to 0 and ``o_fc_alloc`` to the share. The shares are taken
from ``i_csr_stack`` and ``i_mode`` only while the block is in reset, so a
split that the register block accepts at an apply takes effect at the stack
reset of that apply, together with the mode.

While ``i_slot_up[s]`` is low, credits released by the slot's buffered TLPs
go to ``o_fc_alloc[s]`` at once, without the guard, so the difference is the
share less the credits that those TLPs still hold. A port that relinks while
TLPs it sent before still wait behind a stalled egress therefore offers that
remainder at InitFC, and the rest comes back by UpdateFC as the TLPs leave.
The data link layer chooses the scale from the largest offer since reset, so
the port can offer its whole share again once they have left.

``o_fc_init_ok[s]`` is high while every class's remainder meets the minimum
InitFC advertisement that this block implements, and the data link layer
waits in DL_Init before its first InitFC1 while it is low. The minimum is one
header credit for each class, 32 data credits for P and Cpl (512 bytes of
Max_Payload_Size in 16-byte units) and 2 data credits for NP (one 128-bit
AtomicOp operand pair). Where the share of a class needs Scaled Flow Control
(more than 127 headers or 2047 data credits), the minimum is at least one
unit of that scale, because a field of 0 would advertise infinite credits.

While the slot is up, released credits collect per slot and class and are
added to ``o_fc_alloc`` only when the return guard passes. The guard runs
every six cycles. It samples the credits waiting to be returned, sums over
every slot and class the credits advertised and not yet received plus those
waiting, and passes when

* eight times the space of the least free cell bank is at least the sum of
  those data and header credits plus 8 x ``GUARD_CELLS``, and
* four times the free entries of the least free header bank is at least the
  sum of those header credits plus 4 x ``GUARD_HDRS``.

``GUARD_CELLS`` and ``GUARD_HDRS`` are parameters of ``kus_ing_credit``, both
4. The comparison loads the sampled credits of the slots that are up into a
register, and they are advertised three cycles after the sample when the guard
passes. The sample of a slot is
cleared in every cycle in which the slot is down, because its waiting credits
then go to ``o_fc_alloc`` directly. A slot that goes down and comes back up
within one guard round therefore has nothing advertised twice.

The data link layer takes the InitFC values once, in DL_Init before its first
InitFC1. Credits released after that point are added to ``o_fc_alloc`` like
any other and reach the partner by UpdateFC once the port is DL_Active. A
partner that uses Scaled Flow Control sees its limit rounded down to the
scale factor, so at idle it may be offered up to one unit less than the
share (for example 318 of 320 header credits at a factor of 4). The shortfall
depends on the received count modulo the factor and is not a lost credit.

No bank fills while credits are outstanding
-------------------------------------------

The receive stream cannot be held back, so a cell that finds its bank full
would be lost. This section gives the argument that no cell bank is claimed
beyond its cells while the link partner keeps to the advertised credits, and
the proof meant to cover it at a reduced size.

Let *S*\ :sub:`b` be the space of cell bank *b*, *W* the cells that the
credits outstanding can still bring in (half the sum of the data and header
credits advertised and not yet received, over every slot and class), and *R*
the same measure of the credits released and not yet advertised. A TLP with
*d* data credits carries at most ceil(*d*/2) cells and lowers *W* by
(*d*\ +1)/2.

1. Every credit of a slot and class is outstanding, held by a buffered TLP or
   waiting to be returned. A buffered TLP holds no more cells than its
   credits' worst case, and the shares add up to at most 1984 cells, so the
   sum of *S*\ :sub:`b` is at least *W* + *R* + 64 at all times.
2. A beat with *C* cells lowers *W* by at least *C* and takes floor(*C*/4)
   from bank *L*. When *L* is the only least free bank at the time of the
   beat, 4 min *S* - *W* therefore does not fall. It can fall, by at most 3
   for each beat, when another bank ties with *L* or the registered *L* is
   out of date.
3. The guard advertises *R* only when 4 min *S* is at least *W* + *R* + 16,
   so 4 min *S* - *W* is at least 16 after each advertisement.
4. Releases raise *S* and leave *W* alone.

Step 2 does not bound by hand how many beats can meet a tie or an out of date
*L*, because releases can change the least free bank at any time. The proof
below is meant to close that gap at a reduced size.

The bank proof is split in two. ``dv/formal/ing_place.sby`` proves on
``kus_ing_place`` itself that the starts of any beat, of 1 to 16 cells each,
claim from bank *L*\ +1+\ *k* exactly floor(*C*/4) cells plus one when
*k* < *C* mod 4 (see ``doc/formal.rst``). The claims of a beat therefore depend
only on *C* and *L*, and ``dv/formal/ing_banks.sby`` runs the rest of the loop
in ``dv/formal/fv_ing_banks.sv`` with *C* as its input and the claims computed
by that rule. This is sound because every beat the placement can produce gives
exactly the claims of some value of *C*. The harness models:

* the space of each bank, claimed by each beat and raised by releases, with
  the least free bank and the least space registered as in ``kus_ing_cells``,
* beats of 0 to 4 x ``MAX_CELLS`` cells, within the credits outstanding,
* releases of up to four cells a bank in any cycle, from any bank with cells
  in use, each returning two credit units (a data and half a header credit),
* the return guard of ``kus_ing_credit``: sample, sum, decide, then hold for
  three cycles, with ``GUARD_CELLS`` = 4 and the sum taken at the sample.

The RTL's guard registers the credits that its comparison passes and so
advertises a cycle after the harness's decision, from the same sums and least
free space. The harness does not model that cycle yet.

Releases are freer than in the RTL, where a release frees the cells of one
TLP and only after its cells are written, so the proof covers more cases than
the RTL can produce. Its property is ``a_space_not_negative`` for every bank,
which ``kus_ing_cells`` also asserts in simulation.

The proof runs at the sizes below, with the two-cycle-old least free bank and
the guard's margin of 16 kept as in the RTL. Eight cells a bank is the
smallest size at which the guard can pass with credits outstanding.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Proof
     - RTL
   * - Cells a bank (``BANK_CELLS``)
     - 8
     - 512
   * - Slack, cells beyond the worst case of the shares (``SLACK``)
     - 16
     - 64
   * - ``GUARD_CELLS``
     - 4
     - 4
   * - Cells a TLP (``MAX_CELLS``)
     - 1 to 6
     - 0 to 16

The placement proof passes. The loop proof is not decided: ``abc pdr`` had not
converged after 900 seconds on the harness above, nor on a variant that lets
the guard advertise in any cycle, k-induction up to depth 12 fails without
further invariants, and bounded runs (``smtbmc bitwuzla``) reach only 7 cycles
in five minutes, which is too short to count. ``make formal`` gives the proof 120
seconds and reports it as a known failure. The invariant that would make the
loop inductive has to bound how far a stale or tied least free bank lets
4 min *S* - *W* fall between two passes of the guard, and it is not written
yet.

The header store keeps the same guard with the outstanding header credits,
and *T* = 4 min free entries - outstanding headers is 32 after reset. Its
per-class placement is not covered by the proof.

Two further events raise *W* without the guard and are left to the slack. A
port that is down advertises its share less the credits held, as released
TLPs leave, and a TLP that continued past its first beat and then ends with
``nullify`` is taken off ``o_fc_rcvd`` while its cells stay in use until
``kus_voq`` releases it.

Should a bank fill, nothing is overwritten: the cell queue waits for a free
cell and the assertion ``a_queue_waits_for_space`` reports it, and a header
bank without a free entry is reported by ``a_header_entry_available``. The
unit testbench attacks the argument with the all-credits and bank-balance
phases below.

Run the proofs with ``make formal``, described in ``doc/formal.rst``.

Verification
------------

The unit testbench ``dv/unit/ing/tb_kus_ing.sv`` is self-checking. Its link
partner sends random frames on every slot of each mode within the credits
advertised on ``i_fc_adv``, which the testbench drives with ``o_fc_alloc``
and the partner sees a cycle later, with planted errors of every kind in the
Checks table, TLPs discarded by the data link layer, random release order
and backpressure on the route queue. A reference written from this document
predicts the route queue order and contents, every ``o_bad_valid`` report,
every ``o_tl_ev`` pulse and its cycle, and the credit counts. Every accepted
TLP's header entry and payload are read back through the crossbar read ports
and compared, and cells of TLPs still arriving are read through
``o_rx_cellmap``. These directed phases run after the random ones:

.. list-table::
   :header-rows: 1

   * - Phase
     - What it checks
   * - all-credits
     - Every TLP has TD set, the partner uses every advertised credit at
       once while nothing is released, then all data and digests are read
       back.
   * - bank-balance
     - 32, 16, 16 and 0 one-cell TLPs are held in banks 0 to 3, then the
       partner fills every credit with two-cell and six-cell P and Cpl TLPs
       while nothing is released, and all data is read back.
   * - fill-x4
     - In 4x4 mode, 24, 12, 12 and 0 one-cell TLPs are held in banks 0 to 3,
       then all four ports fill their P and Cpl credits at once with one- to
       five-cell TLPs while nothing is released, and all data is read back.
   * - stalled-cpl
     - Completions are never released until their credits run out, while
       posted writes are released. At least 1000 more posted writes must be
       sent within 50,000 cycles, so the guard must not hold posted credits
       back behind the stalled completions.
   * - slot-down
     - A x4 port drops with TLPs buffered. ``o_fc_alloc`` must equal the
       share less the credits held, ``o_fc_rcvd`` 0, and ``o_fc_init_ok`` the
       minimum rule, as TLPs are released. The port comes back and its
       partner uses every credit offered.
   * - overflow
     - The partner sends a header and a data overflow, each reported once
       and dropped.
   * - adv-overflow
     - In x16 mode ``i_fc_adv`` offers 127 posted headers and 2047 data
       credits of the 320 and 2048 allocated, as the data link layer does
       without Scaled FC. The partner uses the 127 headers, then sends four
       1-DW writes beyond them, each reported and dropped, and
       ``o_fc_rcvd`` must stay at 127.
   * - reset
     - Reset in mid-traffic, then a TLP in the first cycle after reset, which
       must reach ``o_rq_valid`` five cycles later.

At the end of each phase the buffer must be empty and every class of every
slot must have ``o_fc_alloc`` - ``o_fc_rcvd`` equal to its share and
``o_fc_rcvd`` equal to the credits the partner sent.

Run it with ``dv/run_tests.sh dv/suites/ing.tsv``, or by hand:

.. code-block:: sh

   verilator --binary --assert --timing --timescale 1ns/1ps \
       -f dv/unit/ing/tb.f --top-module tb_kus_ing -Mdir build/ing/obj -o sim
   build/ing/obj/sim +seed=1

Known limits
------------

* Short TLPs can offer a bank more than one cell per cycle. The unit
  testbench has not overflowed a cell queue with the placement above, but no
  bound on the queue and tracker occupancy is proved, and an overflow is
  caught only by assertions.
* The no-overflow proof of the cell banks is undecided (see above), and the
  header store has no proof. The two unguarded events named there are not
  bounded.
* If a header bank has no free entry when a TLP is accepted, the header entry
  taken is not valid. Only an assertion reports it.
* The tracker keeps its free entries in a ring, in the order in which they
  leave, and offers the first four from a registered head. A beat needs as
  many free entries as it has accepted starts, and only an assertion checks
  that the tracker has them.
* ``NUM_SLOTS`` = 1 is linted but not simulated by the unit testbench.
* The block misses 600 MHz at the slow corner. Synthesized on its own by
  ``make synth`` (unit ``kus_ing``), its worst setup slack is -255.8 ps
  (-151.0 ps by the layout estimate), with 3,441 failing endpoints. The worst
  paths run through the pick of the cell free lists into their vectors
  (-255.8 ps, 23 logic levels), from the returns and the discarded TLPs into
  the credit counters (-202.8 ps and -190.5 ps), from the returns waiting for
  the guard into its sums (-199.4 ps), from the tracker entries into the list
  of TLPs in progress (-174.8 ps) and its head flags (-132.8 ps), into the
  cell queues (-115.6 ps) and through the release compare (-108.0 ps). The
  tracker's entry offer, entry updates and age matrix meet the clock (+25.1 ps
  and more). Before the advertisement was registered and the held list, cell
  queues and prefetch buffer became rings, the block gave -327.9 ps, with the
  guard's advertisement into the credit counters as its worst path.
