===============
Formal proofs
===============

The proofs check, at small sizes, the properties that random simulation
reaches least easily: that a bank or a credit counter never overflows, that
placement spreads the cells of a beat as the bank argument needs, that
credits are neither lost nor created, that the replay buffer resends exactly
the unacknowledged frames in order, and that the ordering queues let no
non-posted request or completion pass an earlier posted entry. Each proof runs
SymbiYosys on a harness in ``dv/formal`` that instantiates the RTL block
unchanged. The harness gives every proved property as an immediate assertion
or as a clocked ``assert property`` of one expression, because the formal
front end reads only those. The same harness runs in the simulator with random
stimulus, where the same assertions are evaluated as concurrent SVA.

Running the proofs
==================

Run every proof with ``make formal``. The runner ``dv/formal/run_formal.sh``
reads ``dv/formal/proofs.txt``, runs one ``.sby`` file per line in
``build/formal/NAME`` and prints one line per proof with its result, depth and
run time. It fails when a proof fails, errors or ends undecided, unless the
proof is listed in ``dv/known_failures.txt`` as ``formal_NAME``.
``FORMAL_JOBS`` sets how many proofs run at once (3 unless set). With two at
once, ``make formal`` took 814 s on this machine at a load average near 27,
and ``ing_credit_return`` (392 s) and ``dll_replay`` (636 s) were the
longest, so they start first.

Run the harnesses in simulation with
``dv/run_tests.sh dv/suites/formal_sim.tsv``. Each row draws random inputs,
keeps only those that meet the harness's assumptions (checked with the
harness's own expressions) and fails if too little traffic was seen. The
credit rows then keep the slot up with no traffic for 40 cycles and fail
unless every credit not held by a TLP is back in ``o_fc_alloc``. In some
stretches of 2,000 cycles they let the slot go down or come up in 15% of the
cycles, so that it also stays down for less than one guard round.

Block assertions written with implication or ``$past`` cannot be read by the
formal front end. ``ing_credit`` therefore deletes the assertion block at the
end of ``kus_ing_credit`` from its private copy before reading it, and those
assertions are checked in simulation only. The replay and ordering proofs do
the same with every labelled assertion statement of the blocks they read, and
the simulation rows check those.

Proofs
======

.. list-table::
   :header-rows: 1
   :widths: 16 30 18 36

   * - Proof
     - Block and size
     - Engine and depth
     - Result (``make formal``)
   * - ``ing_place``
     - ``kus_ing_place``, four starts of 1 to 16 cells, any least free bank
       and header ranking
     - ``smtbmc bitwuzla``, k-induction, depth 2
     - pass, 67 s on a loaded machine
   * - ``ing_credit``
     - ``kus_ing_credit`` at full counter width, one x16 slot, P and Cpl
       shares of 8 header and 8 data credits, NP 64 and 64, TLPs of 0 to 4
       data credits
     - ``abc bmc3``, bounded, depth 8
     - pass (bounded), 253 s with the induction invariants at a load
       average near 44 (``abc`` reported 100 s). Never sees a return
       advertised while the slot is up, which ``ing_credit_return`` covers
   * - ``ing_credit_return``
     - As ``ing_credit`` with ``a_credits_conserved``, one start a beat and
       the guard's bank check left free
     - ``abc bmc3``, bounded, depth 14
     - pass (bounded), 653 s at a load average near 50. Reaches a return
       advertised while the slot is up (step 13)
   * - ``ing_credit_exact``
     - As ``ing_credit``, with ``a_credits_conserved``
     - ``smtbmc yices``, bounded, depth 8
     - pass (bounded), 40 minutes on the same machine, run by hand (not
       in ``make formal``)
   * - ``ing_banks``
     - cell bank space loop at 8 cells a bank (see ``doc/ing.rst``)
     - ``abc pdr``, limit 120 s
     - undecided after 122 s, listed in ``dv/known_failures.txt``. Decided
       by the complete search of ``bank_reach.c`` at 8 cells, run by hand
   * - ``dll_replay_counts``
     - ``kus_dll_tx`` at one lane, 32 buffer words a lane, frames of one
       segment, at most 8 frames unacknowledged
     - ``abc pdr``, unbounded
     - pass, 16 s at a load average near 10
   * - ``dll_replay``
     - As ``dll_replay_counts``, with REPLAY_TIMER expiring after 1 cycle
     - ``abc bmc3``, bounded, depth 21
     - pass (bounded), 204 s at a load average near 10
   * - ``voq_order``
     - ``kus_voq`` with one slot and 8 header entries, the package cut to two
       ports, decisions to port 0 and the local port, a route wait of one
       decision
     - ``abc bmc3``, bounded, depth 9
     - pass (bounded), 64 s at a load average near 40. Does not reach 8
       queued entries (known issue)

``ing_place``
-------------

The harness feeds ``kus_ing_place`` any four starts and counts, for each
bank, the cells that each start's rotation from its ``o_first_bank`` puts
there. ``a_claims_rotate`` checks that the counts equal one rotation of the
beat's *C* cells from the bank after the least free one: bank *L*\ +1+\ *k*
receives floor(*C*/4) cells, plus one when *k* < *C* mod 4.
``a_headers_distinct`` checks that the starts of a beat take distinct header
banks when each class ranks the four banks once each. The block has no state,
so the proof holds in every cycle.

``ing_credit``
--------------

The harness keeps its own counts of each class's credits in wider signed
arithmetic: credits received since reset, credits held by accepted TLPs,
credits released and not yet advertised (taken from the change of
``o_fc_alloc``), and credits advertised and not yet consumed. It follows the
rule of the block since the relink change: the received count runs on across
link drops, and while the slot is down every credit given back goes to
``o_fc_alloc`` at once and nothing waits for the guard. The block registers
``i_slot_up``, so the harness applies each update with the slot state of two
cycles before. The partner sends up to four starts a cycle only while the slot
is up, gives back at the start only a start that was counted, releases only
credits that are held and takes back only credits that were received. The slot
may go down and come up in any cycle.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``a_unspent_not_negative``
     - Consumed credits never exceed advertised credits
   * - ``a_unspent_within_share``
     - Advertised and unconsumed credits never exceed the share
   * - ``a_unspent_matches``
     - ``o_fc_alloc`` - ``o_fc_rcvd`` equals that count
   * - ``a_returns_not_negative``
     - The guard never advertises more than was released, so the return
       counter never underflows
   * - ``a_credits_within_share``
     - Unconsumed, held and returning credits add up to the share at most,
       whether the slot is up or down
   * - ``a_credits_conserved`` (``ing_credit_exact`` only)
     - They add up to exactly the share, so no credit released or taken back
       is lost
   * - ``a_pending_matches``, ``a_held_matches``, ``a_returns_match``,
       ``a_avail_matches``, ``a_received_matches``, ``a_model_bounded``,
       ``a_snapshot_within_returns``
     - Auxiliary invariants that tie the block's counters to the harness's
       counts

The proof is bounded. Reset takes the first two of the eight cycles. Within
the bound a slot can be up, down and up again with TLPs accepted, taken back
and released in between, but the return guard decides only once, at step 5,
on a sample taken at step 2 before anything could be released. The bounded
proof therefore never sees returned credits advertised by the guard while
the slot is up. The cover ``c_return_while_up`` marks such an
advertisement, which ``ing_credit_return`` below reaches.

Return while the slot is up
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ing_credit_return.sby`` runs the same harness to depth 14, so that the
bound includes step 13, with two changes that keep the run within minutes:

* One start and one take-back a beat (``STARTS`` 1). The lanes above the
  first are left idle by ``m_starts_limited``. Returns and releases are
  unchanged, and a beat with several starts is checked by ``ing_credit`` at
  depth 8.
* The guard's bank check (``pass``) is left free by a cut point, so that
  every decision may advertise or not. This covers more behaviour than the
  block with its bank inputs tied to the largest space, and it removes the
  sums of the check from the proof.

A cover run of ``smtbmc yices`` on this configuration first reaches
``c_return_while_up`` at step 13, and the same run bounded at depth 13 does
not reach it. In its trace the guard's second round samples the returned
credits at step 8 and advertises them at step 11, and reset takes steps 0
and 1. Depth 14 therefore includes the first return advertised while the
slot is up.

The proof checks every assertion of the harness, ``a_credits_conserved``
included. ``abc bmc3`` passed at depth 14 in 653 s at a load average near
50 (303 s of processor time). By the times that ``abc`` reported, the last
step took 263 s, three times the one before, so a further step would
double the run.

k-induction was tried to remove the bound. At depth 2 (``smtbmc yices``) it
first failed within seconds on states that reset and the slot history rule
out, and these auxiliary assertions were added for it, each also checked by
the bounded proof and in simulation:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``a_reset_sequence``
     - The harness's two reset cycles come in order
   * - ``a_reset_allocation``
     - In the second reset cycle, where the model takes its first copy of
       ``o_fc_alloc``, the block shows its reset allocation (the share) and
       nothing received
   * - ``a_slot_state_matches``
     - The block's registered slot state equals the model's, and the
       model's count of cycles down agrees with its two-cycle slot history
   * - ``a_guard_phase_legal``
     - The guard is in one of its five phases, with a hold count of 1 or 2
       in the hold phase

With them, the induction step at depth 2 neither failed nor passed. With
all four it was stopped by a limit of 15 minutes (``smtbmc yices``).
Without the two-cycle history of ``a_slot_state_matches`` it was stopped
after 10 minutes with ``smtbmc yices``, after 4 with ``smtbmc bitwuzla``,
after 2 with ``smtbmc boolector`` and after 2 with ``a_credits_conserved``
added. The machine ran at a load average near 44 throughout.
``abc pdr`` had reached frame 7 after 10 minutes without converging on the
harness before these assertions, and frame 3 after 5 minutes with them.
With the guard's bank check left free, as in ``ing_credit_return``, at a
load average near 40, the first induction step (``smtbmc yices``, depth 2,
all assertions) had not finished after 2 minutes, and ``abc pdr`` on the
assertions of the posted header credits alone had not converged after 6
minutes (frame 5), when each was stopped.

The bounded check runs on ``abc bmc3``. Alone on one thread of a machine
loaded about four times beyond its cores, it reached depth 8 in 140 s of
processor time (12 minutes), while ``smtbmc yices`` on the same machine had
not passed step 5 after 17 minutes, when it was stopped. On a copy of the
harness in which ``a_unspent_within_share`` was tightened to a strict bound,
``abc bmc3`` failed at step 3, as it should.

``dv/formal/ing_credit_exact.sby`` runs the same harness with
``a_credits_conserved``. Each further step costs several times the one before
(the sixth step took 15 minutes and the seventh 22), so it is left out of
``make formal`` and run by hand with ``sby -f ing_credit_exact.sby`` from
``dv/formal``. The simulation row ``formal_sim_credit_exact`` checks the same
assertion over 40,000 random cycles per seed.

``ing_banks``
-------------

The bank proof and its model are described in ``doc/ing.rst``. SymbiYosys
has not decided it, but the search of its reachable states below has, at the
same size. ``make formal`` gives it 120 seconds with ``abc pdr`` and reports it
as a known failure. These runs were made on the harness as committed, each
alone on one thread of the shared machine while its load average stood
between 95 and 115, so the processor time is about a third of the wall time:

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Limit
     - Result
   * - ``abc pdr``, 8 cells a bank
     - 120 s and 900 s
     - No result. These are the runs described in ``doc/ing.rst``.
   * - ``abc pdr``, 5 cells a bank (``read_slang -G BANK_CELLS=5``)
     - 900 s wall, 318 s of processor time
     - No result. The search had reached frame 9 and was still adding
       clauses.
   * - ``abc bmc3``, 8 cells a bank, bounded to 60 cycles
     - 900 s wall
     - Cycles 1 to 5 hold (5 after 19 s). Cycle 6 was not finished when
       the limit stopped the run.
   * - BDD reachability (``reach`` of ``yosys-abc`` on the AIGER file that
       ``ing_banks.sby`` writes, after ``scorr``), 8 cells a bank, run by
       hand at a load average near 40
     - 380 s
     - No result. The image of the second frame was not finished.

Five cells a bank is the smallest instance at which the guard can advertise
at all, because with ``SLACK`` at 16 the credits outstanding and returning add
up to the sum of the bank spaces less 16. The guard then advertises only
when 4 x ``min_r`` is at least the sum of the bank spaces at the sample, that
is when the banks are almost balanced. The same identity gives
*W* <= sum *S* - 16 at all times, so a bank is never claimed beyond its cells
while each bank's space stays within four cells of the mean. An invariant
that bounds that spread under a stale or tied least free bank is what the
proof still needs.

Reachable states
~~~~~~~~~~~~~~~~

``dv/formal/bank_reach.c`` enumerates every state of the harness that its
assumptions allow from reset, with the same registers, tie rule, guard and
limits, and counts the states in which a bank space is negative. It is an
independent program, not part of ``make formal``. Build and run it with, for
example, ``cc -O2 -DBANK_CELLS=6 -o bank_reach dv/formal/bank_reach.c`` and
``./bank_reach``. ``-DROTATE_FROM_LEAST`` (the rotation starts at the least
free bank) and ``-DNO_GUARD_CHECK`` (the guard advertises at every decision)
are deliberate test faults. It exits with 1 when it finds a negative space
or a state in which the harness's unsigned count of outstanding credits
would wrap, where the program's signed count would differ from it, and with
2 when its tables overflow. ``-DTABLE_BITS`` and ``-DQUEUE_MAX`` size the
tables. The run at 8 cells was built with ``-DQUEUE_MAX=100000000ull``.

At 8 cells a bank, the size of ``ing_banks``, the search is complete, so
it decides the property of the harness: no reachable state has a negative
bank space, and none has a negative count of outstanding credits. This
decision rests on the program following the harness exactly. It was
written from the harness, its states and transitions are the harness's
registers and assignments, and the inputs it tries are every value that the
harness's assumptions allow. It takes about half an hour, so it is run by
hand and not by ``make formal``, where ``ing_banks`` stays undecided.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Build
     - States
     - Result
   * - 5 cells a bank
     - 8,812
     - No negative space. The least space ever reached is 3.
   * - 5 cells, ``NO_GUARD_CHECK``
     - 17,010
     - No negative space
   * - 6 cells a bank
     - 364,725
     - No negative space. The least space is 2.
   * - 6 cells, ``ROTATE_FROM_LEAST``
     - 395,424
     - 228 states with a negative space
   * - 6 cells, ``NO_GUARD_CHECK``
     - 756,786
     - No negative space
   * - 7 cells a bank
     - 4,170,061
     - No negative space
   * - 7 cells, ``NO_GUARD_CHECK``
     - 8,988,439
     - 18,532 states with a negative space
   * - 8 cells a bank
     - 25,420,710
     - No negative space. The least space is 2. The search took 1,859 s
       and 1.4 GB at a load average near 50

At 5 cells a bank the property does not depend on the placement or the
guard. The other three banks hold at most 15 cells, so *W* <= sum *S* - 16
is at most *S*\ :sub:`b` - 1 for every bank, and any placement of a beat
of at most *W* cells fits. The rotation rule first matters at 6 cells a
bank, and the guard's check at 7. A proof at 5 cells therefore shows
nothing about either rule, and the smallest size that keeps both is 7.

Induction
~~~~~~~~~

k-induction (``smtbmc yices``) was tried on a copy of the harness under
``build/`` with these auxiliary assertions, each true in every state that
``bank_reach`` found at 5 and 6 cells:

* ``returns_r`` is even, ``hold_r`` is non-zero exactly in the hold phase,
  and no bank space exceeds ``BANK_CELLS``,
* the credits outstanding lie between 0 and 2 x (``TOTAL`` - ``SLACK``)
  units,
* in the sum and decide phases ``snap_r`` <= ``returns_r``, the outstanding
  units plus ``snap_r`` are at most ``total_r``, and ``total_r`` is at most
  2 x (``TOTAL`` - ``SLACK``),
* a margin 8 *S*\ :sub:`b` - outstanding units >= *M* for every bank.

At 5 cells, with *M* such that every bank covers the outstanding cells
(2 *S*\ :sub:`b` >= outstanding units + 2), the proof passes at depth 4 in
a few seconds, but for the reason above it proves only the slack. At 6
cells the reachable minimum of the margin is 16 (the least free bank, when
the registered one is up to date), 22 for the bank after it, and 16, 24, 28
and 32 for the banks in order of space. Induction failed at depths 4, 8 and
12 with *M* = 16, with *M* by whether the bank is the registered least free
one, with bounds on the sums of two and three banks' margins, and with a
bound of 3 cells plus the returns on the difference of two spaces. Each
counterexample starts in an unreachable state that every one of these
assertions allows, for example spaces 6, 3, 4 and 6 with nothing waiting
to return, which is reached only with at least 2 cells waiting. ``abc pdr``
with the auxiliary assertions, at 5 and 6 cells, had not converged after
600 s each (frame 10 at 6 cells) on the shared machine at a load average
near 100.

``bank_reach`` also prints the least margin 8 min *S* - outstanding units
over the reachable states, split by whether the registered least free bank
is alone at the least space. It is 20 and 22 at 5 cells, 16 and 22 at 6
cells and 14 and 20 at 7 cells. A margin of at least 2 units keeps every
bank from going negative at the next beat. k-induction (``smtbmc yices``,
depth 4, 6 cells) was tried with the margin bounds of 6 cells as assertions,
together with bounds on the returns, the spaces, the guard phases and the
sample. It fails at once from a state that only a larger return reaches:
spaces 3, 6, 6 and 3 in banks 0 to 3 with one cell waiting, where a beat of
one cell into bank 0 leaves the registered least free bank out of date at a
margin of 16. Such a spread is built either by releases, which wait to be
returned, or by beats since the last sample, so the next invariant to try
bounds the spread of the spaces by the returns waiting and the guard phase.
The harness and ``ing_banks.sby`` are unchanged, and the proof stays
undecided and listed.

``dll_replay`` and ``dll_replay_counts``
----------------------------------------

The harness ``fv_dll_replay`` drives the whole transmitter ``kus_dll_tx`` at
one lane (``WIDTH`` 1, ``RB_BANK_WORDS`` 32) and plays the replay RAM and the
link partner. The source offers frames of one segment, each with a 3-bit tag
in its header, and holds every segment until it is taken. It offers a new
frame only while fewer than 8 frames are unacknowledged or waiting in the
input buffer, so the replay buffer holds 8 entries at most. The RAM keeps only
the fields that the replay reader and the checks read: the sequence number
written in place, the frame length, the frame size that the transmitter
stores in the spare bits of the framing DW, and the tag. The partner sends an
Ack or a Nak in any cycle, naming any frame from the last one acknowledged to
the newest frame that the transmitter
has taken whole, which is the range that the receive path passes on. The PHY
may stall in any cycle, and REPLAY_TIMER expires after 12 cycles, or after 1
cycle in ``dll_replay``. REPLAY_TIMER starts only when the PHY takes a frame's
end, and with a limit of 12 a cover run to depth 21 reaches no time-out, so
the bounded proof uses the shorter limit. Purge, retraining, DLLPs and
nullified frames are tied off.

The harness keeps a reference model: the beats held in the transmitter's
input buffer, the next sequence number, the receiver's and the transmitter's
copies of ACKD_SEQ, and the tag of each number given out. The model takes the
transmitter's timing from ``doc/dll.rst``:

* A beat taken from the source waits in the two-entry input buffer. A frame
  is numbered when the arbiter pops its first beat from the buffer, not at the
  source handshake, and the tag is taken from the model's own copy of the
  buffer.
* Frames still in the input buffer have no number and are not outstanding.
  The source's limit of 8 frames counts them with the outstanding ones.
* The receiver's copy of ACKD_SEQ takes each Ack or Nak in its cycle. The
  transmitter's ACKD_SEQ takes the same values one cycle later, and the
  outstanding count and the buffer tail follow it.
* The partner names only frames whose last beat the arbiter has popped, and
  its range starts at the receiver's copy of ACKD_SEQ, which is one Ack ahead
  of the transmitter's while an Ack is in the register.

The model watches the frame starts that the arbiter takes, new or replayed,
because every beat taken leaves through the LCRC pipeline unchanged in order.
A replay is expected to begin with the frame after the transmitter's ACKD_SEQ
when the reader is started. Purge is tied off, so the flush of the input
buffer and the drop of an open input frame are not checked here.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_pop_has_beat``
     - The arbiter pops only a beat that the source has handed over
   * - ``a_buffer_bounded``
     - The input buffer holds at most two beats, so the model's copy of it
       cannot wrap
   * - ``a_numbers_match``
     - NEXT_TRANSMIT_SEQ and ACKD_SEQ equal the model's
   * - ``a_ack_frees_acknowledged``
     - The outstanding count is the model's, so an Ack frees exactly the
       frames it names
   * - ``a_new_gets_next_number``
     - A new frame takes the next number, so none is skipped or given twice
   * - ``a_start_in_order``
     - Every frame start taken is the one after the previous start, or the
       first frame of the replay that was started last, or the next new frame
       once every frame is acknowledged
   * - ``a_replay_within_sent``
     - A replayed frame lies between the first frame of its replay and the
       newest frame sent
   * - ``a_replay_same_frame``
     - A replayed frame carries the tag it was sent with
   * - ``a_replay_reaches_newest``
     - When a replay ends, it has resent every frame up to the newest, unless
       REPLAY_NUM rolled over or every frame is acknowledged
   * - ``a_tail_at_oldest``
     - The buffer tail is at the oldest unacknowledged frame, or one Ack
       behind while the index read of the new tail is in flight

Together the ordering assertions say that a replay resends exactly the
unacknowledged frames, in order, with their own content, and that new frames
resume after the newest one, so nothing is lost or duplicated.

``dll_replay_counts`` proves the first five without a bound, with
``abc pdr`` in 16 s at a load average near 10. The five ordering assertions
were not decided by ``abc pdr`` on the harness as it was before the input
buffer was modelled.
Given those five and the three count assertions, it had proved only the
three when it was stopped after 15 minutes (frames of two segments) and after
10 minutes (frames of one segment). Given the five alone, it had proved none
of them when a limit of 10 minutes ended the run. These runs have not been
repeated with the current harness. ``dll_replay`` therefore checks
the five ordering assertions and the two input buffer assertions to depth 21,
and reset takes the first two of those cycles. Covers in the harness show
what the bound reaches. Run in cover mode (``smtbmc yices``, depth 21) with
the settings of ``dll_replay``, a time-out is first reached at step 14 and a
replay after an Ack that resends three frames at step 18, while a second
replay is not reached within the bound. No replayed frame taken after a
time-out is reached either, so the bounded proof checks the order of the
frames of replays that Naks start. ``abc bmc3`` finishes ``dll_replay`` in
204 s at a load average near 10, and by its own count the last two steps
took 48 s and 95 s, so each further step costs about twice the one before.

The bounded proof starts from reset, so it never sees the sequence numbers
wrap. The unbounded proof covers the numbers at every value. The simulation
rows ``formal_sim_replay`` (the proof's sizes) and ``formal_sim_replay_full``
(frames of two segments with no limit but the buffer's own, so it fills) run
60,000 cycles a seed with at least two wraps of the 12-bit numbers.

``voq_order``
-------------

The harness ``fv_voq_order`` drives ``kus_voq`` built with one slot and 8
header entries (``HDR_ENTRIES``), every port up. It takes the crossbar's
place: it starts only a head that is presented while fewer than
``XFER_OPEN_MAX`` transfers are open, or exactly ``XFER_OPEN_MAX`` with a
commit or drop in the same cycle, and that was already shown in the cycle
before without a start of its queue then, as the crossbar's start register
presents it, and it ends the oldest open transfer with commit, drop or
retry, never starting in the cycle of a retry. It drives
``i_dest_inflight`` from its start and leaves the next entries open, so
back-to-back starts of one queue through its next entry are checked only in
simulation (``voq_unit``). Decisions carry
any class, RO, IDO and one of two ordering IDs, and name a header entry that
the model holds free. Bad reports and broadcasts are tied off.

The reference model keeps, for every header entry, its state (free, queued,
open or waiting for its free), its class, path, RO, IDO, ordering ID and
age while queued, the arrival order of the entries held, and the open
transfers in order. A retry returns every open entry to the queued state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_start_queued``
     - A started head names a queued entry, so nothing is sent twice
   * - ``a_start_own_queue``
     - The started entry was queued with the path and class of the start
   * - ``a_start_oldest_in_queue``
     - No older entry of the same queue is still queued
   * - ``a_no_pass_of_posted``
     - An NP or Cpl starts only when no older posted entry of its path is
       queued or open, unless it is a Cpl with RO or has IDO and that posted
       entry's ordering ID differs from its own
   * - ``a_free_once``
     - A header entry is freed only after its transfer ended in commit or
       drop, and only once
   * - ``a_posted_not_held``
     - A posted entry queued for 4 cycles has its queue's head presented,
       outside the 12 cycles after a retry, whatever the NP and Cpl entries
       of its path do

For the proof, ``voq_order.sby`` edits private copies of three files and
stops if an edit does not apply:

* ``kus_pkg`` gets ``NUM_DESTS`` 2, so port 0 is the remote port and port 1
  the local port. The queue logic is written for any port count. With the
  ten ports of the product, the conversion of the queue arrays for
  ``abc bmc3`` had not finished after 12 minutes.
* ``kus_voq`` waits for one decision of the route pipeline before it ends
  flush mode (``ROUTE_DEPTH`` 1, as the local queue instance of the product
  is built) instead of 32. A remote port leaves reset in flush mode, and with
  32 decisions it would stay there beyond any bound that can be run. Port 0
  leaves flush mode in time for a decision at step 5, so both paths are
  checked from then on.
* ``kus_voq`` and ``kus_voq_bcast`` keep 8 spare nodes instead of 16,
  because the harness sends no broadcast.

The arrival order is kept as a matrix of bits, one for each pair of
entries, set when the first entry is held as the second arrives. Unlike an
arrival stamp it has no count that can wrap, so the model is finite and the
same in the proof and in simulation.

The proof is bounded at depth 9 (``abc bmc3``), and reset takes the first two
steps. At that depth it does not reach the states that the requirement
names. Filling all 8 header entries takes 8 decisions at one a cycle, and
``c_entries_queued`` is first reached at step 11. This was measured with
``abc bmc3`` on a copy of the harness under ``build/`` in which the cover is
a negated assertion and the other assertions are removed: steps 0 to 10
hold and step 11 fails, after 36 s. A bounded proof that reaches 8 queued
entries therefore needs depth 12. ``c_entry_reused`` (a decision into the
last free entry after every entry was used once) comes later still. A start
on the remote path cannot come before
port 0 leaves flush mode at step 5 and its decision has reached a queue
head. Each further step costs about ten times the one before. The run to
depth 9 takes 64 s at a load average near 40. On the harness as it was with
arrival stamps, a run to depth 14 at a load average near 30 finished step 8
after 5 s and step 9 after 101 s (by ``abc``'s count), and step 10 had not
finished 4 minutes later, when it was stopped. Two causes were ruled out on
copies under ``build/``: tying to zero the 2,028 bits that the AIGER
conversion leaves free where an array is read past its end gave 96 s for
step 9, and zero initial values in every register and RAM gave 6 s for
step 8, so neither the free bits nor the unknown RAM contents make the
steps expensive. On the variant with a route wait of two decisions,
``smtbmc yices`` took 3 minutes for the assumptions of step 7 alone. With the
order matrix the harness is finite, but ``abc pdr`` proved none of its
properties in 8 minutes at a load average near 50, and the anytime passes
of its per-property search had reached frame 14 when it was stopped. On
``a_start_own_queue`` alone, with the other assertions removed, it had
reached frame 8 after 9 minutes and then started over from frame 2, and it
was stopped after 17 minutes without a result. The ordering queues at 8
entries are therefore not proved at the required depth,
which is listed among the known issues.

The simulation row ``formal_sim_voq_order`` runs the harness with the ten
ports of the product and both paths, 40,000 cycles a seed, and fails unless
it sees at least 100 retries, 100 allowed passes of posted entries, 10
cycles with every header entry queued and 10 decisions into the last free
entry. It
then stops new decisions and retries for 500 cycles and fails unless every
header entry has been freed, which checks that no queued entry is lost. The
proof has no such check.

Showing that the proofs can fail
================================

Each passing proof was run against a planted fault in a copy under
``build/`` after its harness last changed, and found it. The one exception is
the ``STARTS`` parameter of the credit harness, which leaves ``ing_credit``
and ``ing_credit_exact`` unchanged at its default, and their faults were not
run again after it was added. These are deliberate test faults, never part
of the design:

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Proof
     - Fault planted in the copy
     - Result
   * - ``ing_place``
     - ``kus_ing_place`` starts the rotation at the least free bank instead of
       the bank after it
     - ``a_claims_rotate`` fails in the base case at step 1
   * - ``ing_credit``
     - The overflow check of ``kus_ing_credit`` lets a start use one header
       credit more than is left
     - ``a_pending_within_unspent`` fails at step 6 (run again with the
       induction invariants, found in 20 s)
   * - ``ing_credit_return``
     - While the slot is up, ``kus_ing_credit`` advertises the sampled
       returns without taking them off its header return count
     - ``a_returns_match`` fails at step 13, the first step with a return
       advertised while the slot is up, in 494 s
   * - ``ing_credit_exact``
     - While the slot is down, ``kus_ing_credit`` gives the waiting returns
       to ``o_fc_alloc`` but drops the credits released in the same cycle
     - ``a_credits_conserved`` fails at step 6
   * - ``dll_replay_counts``
     - ``kus_dll_tx_retry`` takes ACKD_SEQ from an Ack only, not from a Nak
     - ``a_numbers_match`` and ``a_ack_frees_acknowledged`` fail at step 8
   * - ``dll_replay``
     - ``kus_dll_tx_retry`` starts the replay one frame after the oldest
       unacknowledged one
     - ``a_replay_reaches_newest`` and ``a_start_in_order`` fail at step 10
   * - ``voq_order``
     - ``kus_voq_order`` lets an IDO request pass posted entries whatever
       their ordering ID
     - On the harness with the order matrix, ``abc bmc3`` finds
       ``a_no_pass_of_posted`` failing at step 8 in 3 s, but its witness
       cannot be converted to a trace (the converter stops on an internal
       assertion, also with ``vcd off``), so the run ends in ERROR. Before
       both paths were checked, ``smtbmc bitwuzla`` reported the same
       failure with a trace.

The input buffer checks of the replay harness were tried against one more
fault, a ``kus_dll_tx_in`` that stays ready with two beats held.
``dll_replay_counts`` found ``a_buffer_bounded`` failing at step 7. No fault
has been planted for ``a_pop_has_beat``.

The ``dll_replay`` and ``voq_order`` faults were also built into copies of
the simulation rows. ``formal_sim_voq_order`` failed on
``a_no_pass_of_posted`` with seeds 1, 2 and 3 in Verilator on the harness as
it was with arrival stamps, and in the simulator on the harness with the
order matrix. On the replay harness that keeps the frame
size, ``formal_sim_replay`` and ``formal_sim_replay_full`` failed with seeds
1, 2 and 3 in the simulator, every run on ``a_start_in_order``. Verilator was
not run on the replay fault.

Faults found
============

One fault in ``kus_ing_credit`` was found by the credit harness in
simulation, once the harness allowed a slot to stay down for fewer than three
cycles. It was run on a copy of the block as it stood before the fix (under
``build/``), where ``formal_sim_credit_exact`` failed with seeds 1, 2 and 3
in the simulator (``a_returns_not_negative``, ``a_credits_within_share`` and
``a_credits_conserved`` among others).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - A return is advertised twice after a short link drop
   * - Stimulus
     - Credits wait for the guard while the slot is up. The guard samples
       them, the slot goes down for one or two cycles and comes up again
       before the guard decides.
   * - Expected
     - The waiting credits go to ``o_fc_alloc`` once, when the slot goes
       down, and nothing is advertised at the decision.
   * - Seen
     - The decision advertises the stale sample a second time, the return
       counter underflows and the partner is offered more than the share.
   * - Fix
     - The sample of a slot is cleared in every cycle in which the slot is
       down.

An earlier fault, in which credits released in the last cycle that a slot was
down were lost, was removed by the relink change (DR-6), which gives every
return of a slot that is down to ``o_fc_alloc`` at once. The harness then
still modelled the old rule and failed on the new one until it was brought up
to date.

Missing proofs
==============

The requirements ask for proofs of the replay buffer, the credit counters and
the ordering queues at 8 entries. All three are written, but only part of
them is unbounded: the replay buffer's sequence numbers and Acks
(``dll_replay_counts``). The replay order (``dll_replay``), the credit
counters (``ing_credit`` and ``ing_credit_return``) and the ordering queues
(``voq_order``) are bounded at the depths above:

* ``ing_credit`` at depth 8 never sees a return advertised while the slot is
  up. ``ing_credit_return`` reaches it at depth 14, but with one start a
  beat, so a beat of several starts is checked through a return only in
  simulation. k-induction has not been decided.
* ``voq_order`` at depth 9 takes decisions to both paths, to port 0 from
  step 5 on, but it reaches neither 8 queued entries (first at step 11, so
  depth 12 is needed) nor the reuse of an entry, and ``abc pdr`` did not
  converge.

``ing_banks`` is undecided by SymbiYosys. The complete search of its
reachable states by ``bank_reach.c`` decides it at 8 cells a bank, but that
search is run by hand. The header store of the ingress block has no proof.
