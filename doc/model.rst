Protocol models
===============

Two Murphi models check the protocols that the RTL must get right before it
is written: ``dv/model/kus_acknak.m`` models the Ack/Nak protocol of the data
link layer message by message, and ``dv/model/kus_commit.m`` models the queue,
credit and commit pipeline between ``kus_voq`` and ``kus_xbar`` cycle by
cycle. Each is cut to the smallest size at which requests collide, so a run
takes minutes. The models run under ``make model``, which is
``bash dv/model/run_models.sh``, and not in CI.

Running the models
------------------

You need the Debian package ``rumur`` and a C compiler. The script generates
each verifier's C source in ``build/model/``, compiles it with
``cc -O2 -mcx16``, runs it and prints the states explored, the rules fired and
the time. Each log stays in ``build/model/NAME.log``. Deadlock detection is
set to ``stuck``, and every state of either model keeps a rule enabled, so
freedom from deadlock is checked by the Ack/Nak model's liveness property and
by the commit-pipeline model's drain check.

Beside the correct models, the script plants deliberate test bugs, each in
a copy in ``build/model/`` made by replacing whole lines of the committed
model (see Planted faults below). A fault copy passes only if the verifier
stops with the expected message, so you see in every run that the checks
still have teeth. Every verifier is generated and compiled first,
``MODEL_JOBS`` (2) at a time, and then run one after another. The correct
models and the liveness fault copy search on ``MODEL_THREADS`` (2) threads,
and the other fault copies on one, so that their counterexamples are
shortest ones. The script exits non-zero when rumur is missing, a verifier
does not build, a model finds an error or misses a cover, a fault copy is
not caught, or a run exceeds ``MODEL_TIME_LIMIT`` (300 s unless you set it).
``MODEL_ONLY`` takes a comma-separated list of run names and skips the
others, and with ``MODEL_REUSE`` set a verifier already built from an
unchanged model or fault copy is kept. Each run reports its wall time and
its processor time.

.. list-table:: Results of the correct models
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Wall time
     - Processor time
   * - ``kus_commit``
     - No error, every cover hit
     - 134,319
     - 761,264
     - 39 s
     - 78 s
   * - ``kus_acknak``
     - No error, liveness proved
     - 2,287,528
     - 32,912,552
     - 45 s
     - 68 s

The figures are from one ``make model`` run of the present models with
``MODEL_JOBS=4`` and ``MODEL_REUSE=1`` (the ``kus_commit`` verifier was
reused from an earlier run of the same model), on the project's 8-core
machine at a load average between 8 and 15. It passed in 378 s, 267 s of
them spent building the verifiers. Processor time is the sum over both
search threads.

Ack/Nak model
-------------

The model holds a transmitter, a link in each direction, a receiver and the
receiving transaction layer. Each TLP carries a ghost tag, the payload that
the transaction layer checks.

The transmitter assigns NEXT_TRANSMIT_SEQ, keeps every unacknowledged TLP in
its retry buffer, and replays all of them in order on a Nak or a REPLAY_TIMER
expiry. Each replay counts in the 2-bit REPLAY_NUM. A rollover requests
retraining, which loses everything on the link in both directions and keeps
the retry buffer, the counters and a pending replay, which then runs when the
link returns. An Ack or Nak naming a sequence outside ACKD_SEQ to
NEXT_TRANSMIT_SEQ-1 is ignored. An aborted egress transfer leaves as a
nullified TLP that gives its sequence number back, so the next TLP reuses it.

The receiver checks the sequence at a TLP's start against the speculative
NEXT_RCV_SEQ and passes the TLP on at once when it is the next. The LCRC result
comes out of a two-entry pipeline in order. A TLP that ends bad rewinds
NEXT_RCV_SEQ to its own sequence, and every later TLP already passed on is
ended bad silently. Good TLPs set an Ack due, and one coalesced Ack is sent
whenever the AckNak latency timer expires. A gap or a bad LCRC schedules a
Nak unless NAK_SCHEDULED is set.

The receive-side sequence filter follows two rules. A nullified TLP is
dropped at its end marker and does not advance NEXT_RCV_SEQ, so the TLP after
it, which carries the same sequence number, is accepted as the next. A TLP up
to half the sequence space behind NEXT_RCV_SEQ is a duplicate, as after a
replay of frames whose Ack was lost: it is discarded and answered with an
Ack, or with a Nak when its LCRC is bad.

.. list-table:: Protocol features and where the model holds them
   :header-rows: 1

   * - Feature
     - Model
   * - Drop and corruption of TLPs
     - Rules ``link drops a TLP`` and ``receiver takes a TLP off the link``
       with ``corrupt`` set
   * - Drop and corruption of Acks and Naks
     - Rule ``link drops or corrupts an Ack or Nak`` (a DLLP that fails its
       CRC is discarded, which is a drop)
   * - Sequence wrap
     - 3-bit sequence numbers, wrapping every 8 TLPs
   * - Coalesced Acks
     - ``ack_due``, sent when the AckNak latency timer expires
   * - NAK_SCHEDULED
     - ``nak_scheduled``, set by a Nak and cleared by a TLP that ends good
   * - REPLAY_TIMER expiry
     - Rule ``REPLAY_TIMER expires``, allowed whenever TLPs are outstanding
       and no replay runs
   * - REPLAY_NUM rollover and retraining
     - 2-bit ``replay_num``. Rollover, and the rule ``physical layer
       retrains`` at any time, lose every TLP and DLLP on the link
   * - Nullified TLPs
     - Rule ``transmitter sends a nullified TLP`` and the filter rule above
   * - Unexpected messages
     - An Ack or Nak from the receiver outside ACKD_SEQ to
       NEXT_TRANSMIT_SEQ-1, or a TLP carrying a sequence other than its
       own, stops the search with an error
   * - Exactly-once, in-order delivery
     - The transaction layer checks each TLP's ghost tag against the next
       one it expects
   * - Replay resends exactly the unacknowledged TLPs
     - Invariant on the retry buffer, and each resent TLP is read from it
       with its own sequence number
   * - Freedom from deadlock
     - Liveness property ``retry buffer drains``, and rumur's check for
       states without an enabled rule

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Size
     - Reason
   * - Sequence space
     - 3 bits
     - A new TLP waits while (NEXT_TRANSMIT_SEQ - ACKD_SEQ) mod 8 is 4 or more,
       the specification's 2048-of-4096 rule scaled, so at most 3 TLPs are
       outstanding. With 2 bits the rule allows one, too few for two TLPs in
       the receive pipeline plus one on the link. The sequence wraps every 8
       TLPs.
   * - Receive pipeline
     - 2 TLPs
     - The fewest with which a rewind ends a later TLP bad
   * - Link, TLPs
     - 2
     - A TLP can follow one that is lost or still in the receiver
   * - Link, DLLPs
     - 1
     - Acks coalesce, so one in flight shows a stale or lost Ack
   * - REPLAY_NUM
     - 2 bits
     - Rollover after four replays without progress

The link may drop or corrupt any TLP and drop any Ack or Nak, and the physical
layer may retrain at any time. A corrupted nullified TLP arrives as a framing
error, a bad TLP with the unconsumed sequence number. The timers may expire at
any time their state allows. A partner fault delivers an Ack or Nak naming any
sequence outside the range.

These properties are checked:

- The transaction layer receives every TLP exactly once and in order.
- The retry buffer holds exactly the unacknowledged TLPs, in order, and a
  replay resends them with their own sequence numbers.
- An Ack or Nak names only a sequence already delivered, and a purge never
  removes a TLP not yet delivered.
- An Ack or Nak from the receiver is never outside the transmitter's range.
  Such a message, which no state expects, is an error; a stray one from a
  partner fault is ignored.
- From every state the retry buffer can drain with the link up (liveness).

The model leaves out DL_Down and its purge, flow control, the timer values,
more than two TLPs in the receive pipeline, and an Ack and a Nak in flight
together. TLPs are whole messages, so a retrain cannot cut one in half; such
a TLP is covered as a corrupted one.

Commit pipeline model
---------------------

The model holds two crossbar sources (ingress stacks, one slot each) and two
egress ports. Source 0 sends posted writes to ports 0 and 1, and source 1
sends every class to port 0, so two paths meet at port 0 and port 1 can
bind source 0 while port 0 binds source 1. Each source has the plan's
tables: header entries with linked-list queues per path and class, the stamp
on each NP and Cpl entry, the fences described below, and a Requester-ID
table per path. When the table is full, a new posted entry is flagged
unrecorded, and while any unrecorded entry is queued on the path every ID
counts as matching.

The crossbar follows its specification in ``doc/voq_xbar.rst``. A grant
binds a burst of one source to one egress port, and the bound source admits
at most one TLP a cycle from the queues of that path. The admission reserves
the TLP's credit and FIFO space against the advertised credits and FIFO
depth less what is consumed and reserved, as the counts stood at the start
of the cycle, so they include the admission of the cycle before. An admitted
TLP is an open transfer. A source keeps up to two open transfers and ends
them in admission order. An entry stays linked at the head of its queue
until its transfer ends, and the entries behind it can be admitted
meanwhile, so one queue is popped in consecutive cycles. A queue's launch
head is its first entry that is not in transfer.

Every cycle applies at most one outside event and then runs these stages.
Each stage reads the state as it was at the start of the cycle, except the
send stage, which follows the end stage as the packing of the next TLP into
the same beat does.

.. list-table:: Stages of one cycle
   :header-rows: 1

   * - Stage
     - Action
   * - End
     - The oldest transfer of each source commits when its frame has been
       sent and its TLP is good. The reservation then becomes consumption
       (the partner holds the credit) and the entry leaves its queue. A
       transfer whose TLP is bad is dropped, whether or not its frame was
       sent. It releases its credit, and its FIFO space too when it sent no
       beat. A transfer admitted before its port went down is dropped and
       releases nothing. A transfer that is not sent, or whose TLP is still
       pending, waits, and so do the transfers behind it.
   * - Send
     - The oldest open transfer of each source that has not sent its frame
       sends it, so the reserved FIFO space becomes FIFO space in use.
       A transfer admitted before its port went down sends nothing.
   * - Queue write
     - One per source: unlink a queued TLP found bad, else one step of a flush
       walk, else enqueue the routed TLP.
   * - Admission
     - A bound source admits the first class of its path (P before NP before
       Cpl) whose launch head ordering allows, that is linked, not bad and
       toward a port that is up and not flushing, and that the credits and
       FIFO space left after what is consumed and reserved cover, while it
       has a free transfer slot. It reserves the credit and FIFO space and,
       at port 0, one TLP of the holder's deficit. A burst that admits
       nothing ends.
   * - Turn
     - Port 0's holder loses its turn and its burst when its deficit is
       spent. The turn passes to the other source when that source requests
       port 0, no burst holds port 0, and the holder does not request port
       0 or is bound to port 1.
   * - Bind
     - A source without a burst takes a free port whose owner it is (the
       holder at port 0, source 0 at port 1) and that it requests, port 0
       first.
   * - Request
     - Each source registers one request bit per port, set when a launch
       head of the path is allowed by ordering and fits in the credits and
       FIFO space.

A routed TLP is normally taken by the queue write of its own cycle. Source 1
can also route a posted write to port 0 that stays in the route pipeline
until a later cycle passes it on, as a decision does in the RTL while the
stages ahead of the queues hold it. The queue write then handles it as it
would a new decision: discarded while port 0 is in flush mode, queued
otherwise.

The outside events are: a TLP is routed; a held TLP leaves the route
pipeline; a cut-through TLP ends good or bad; the ingress stream falls
behind the oldest transfer of a source while its frame is sent and its TLP
still pending (that transfer and every later one of its source are retried,
their reservations released except the FIFO space of the sent frame, and
their entries stay queued); port 0's FIFO drains; a partner returns a
credit; port 0 goes down (DL_Down clears its credits, reservations and FIFO
and ends its burst, and its open transfers are left to end in drop) or comes
up.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Size
     - Reason
   * - Header entries (``QUEUE_DEPTH``)
     - 3 a source. Three are held only by source 1 while source 0 holds
       none, none of the three is cut-through, and port 0 stays up while
       they are held. At most 2 are held in all otherwise.
     - The fewest with which a path's NP fence count passes its modulus
       while an NP entry waits (an NP request, a posted write, a second NP
       request), and with which the ID table overflows with an IDO entry
       queued behind (two writes with different IDs, then the IDO entry).
       Two admissions of one burst compete for one credit.
   * - Ingress header credits
     - 2 posted, 2 NP and 1 Cpl in source 1
     - Two NP entries of one path are needed for the fence count to move
       while an NP entry waits
   * - Open transfers
     - 2 per source
     - A later transfer can be admitted behind an earlier one and is rolled
       back by its retry
   * - Port 0 partner credits and FIFO
     - 1 header credit per class, FIFO of 1 TLP that drains at random
     - One admission exhausts a class, which is where R3-2 shows
   * - Port 1 partner credits and FIFO
     - 2 posted credits returned when the TLP commits, FIFO of 2 TLPs that
       drains one per cycle
     - Two transfers of one queue can be open toward one port
   * - Deficit quantum
     - 2 TLPs at port 0
     - A burst admits twice before its turn ends
   * - Requester IDs, ID table
     - 2 IDs, 1 slot per path
     - A second ID overflows the table
   * - Fence counts (``STAMP_BITS``)
     - 2 bits, modulo 4
     - The fewest that the rule 2\ :sup:`w-1` >= ``QUEUE_DEPTH`` - 1 allows
       at three entries. A waiting entry is at most ``QUEUE_DEPTH`` - 1
       fences ahead of its path's cleared count and ``QUEUE_DEPTH`` - 2
       behind it. With 1 bit the model fails (``kus_commit_stamp_narrow``).

Source 1 routes posted writes with ID 0 or 1, a cut-through posted write with
ID 0, NP requests, and completions with either RO or IDO (ID 0). Source 0
routes posted writes, cut-through ones to port 1 only.

These properties are checked:

- No TLP passes an earlier TLP of its class on its path, and no NP or Cpl
  passes an earlier posted write on its path unless it is a Cpl with RO or has
  IDO and the write's ID differs from its own.
- Only good TLPs are committed, and nothing routed before port 0 went down
  is committed after it came back.
- Consumed credits equal what the partner holds. Reserved credits equal the
  open transfers of the port and class, and reserved FIFO space equals the
  open transfers of the port that have not sent their frame. Consumed and
  reserved credits never exceed the advertised ones, and FIFO space in use
  and reserved never exceeds the FIFO. Consumed and reserved credits and
  reserved FIFO space are zero when idle.
- Deficit is spent only on admitted TLPs, a port has at most one burst, and
  port 0's burst belongs to its holder.
- Every held entry sits exactly once in the queue of its port and class or in
  the route stage, and the table counts match the queues. Every entry in
  transfer is listed once, behind only entries that are also in transfer,
  and the sent frames of a source are its oldest transfers. This is the
  check that nothing is lost or duplicated.
- A queue head with no earlier posted write still held is not held back by
  its stamp.
- From every state the switch returns to idle within 40 cycles once new
  traffic stops, port 0 comes up, partners return every credit, FIFOs drain,
  held TLPs leave the route pipeline and cut-through TLPs end good. This
  drain check rules out deadlock.

The drain check is a rule that runs those cycles from the current state,
asserts that the switch is idle at the end, and restores the state. Like a
liveness property it shows that idle can be reached, and it does not show that
every behaviour of the partners leads there. It replaces rumur's liveness
property, whose proof after the search re-expands every unproven state once
per pass, which on an earlier version of this model with about 318,000
states settled about two states a second.

``QUEUE_DEPTH`` and ``STAMP_BITS`` are constants at the top of the model,
and the fence counts run modulo 2\ :sup:`STAMP_BITS`. The counts are set
back to zero while a class holds nothing on a path, which changes no
comparison and keeps the state space small. Covers confirm that a full run
reaches each case that the sizes were chosen for, and the run fails if one
is not hit:

- an NP entry waits while its path's fence count passes the modulus,
- an IDO entry is queued behind a posted write that the full ID table
  missed,
- two transfers of one source are open,
- a cut-through TLP is in transfer before its end is known, so that it can
  be aborted or retried next,
- both ports hold bursts, of different sources,
- a retry can roll back a later transfer that sent nothing, and
- port 0 flushes queued TLPs.

So that a run fits the time limit, both sources together hold at most two
TLPs, and source 1 holds a third only while source 0 holds none. A
cut-through TLP is routed only while at most one other TLP is held, and port
0 goes down only while at most two are held. An abort, a retry or a flush is
therefore checked with at most two TLPs held. A TLP is held in the route
pipeline only while no other TLP is held, so a held decision meets DL_Down,
the flush and the return of port 0, and never queued TLPs of its own
source.

The functions take the state of a source or port by reference (``var``
parameters). Passed by value, every call copied a whole source, and the
copies took about 40% of the processor time.

The crossbar's scheduling is cut down to what decides ownership, credits
and order. A burst ends in the first cycle in which it admits nothing,
where the specification waits seven blocked cycles, and it ends when the
holder's deficit is spent, without the rule that a burst ends early when its
source has heads for another port. The turn at port 0 passes as soon as the
holder has no head that fits, where the specification keeps it while the
head waits for FIFO space and passes it after seven cycles without credits. The request, the owner and the bind each
take one registered stage as specified, but the sink's order queue of
bursts, the 24-segment limit of a burst while an earlier burst holds the
sink, the marker and the beats themselves are not modelled, because a frame
is one beat. A retry rolls the open transfers back in the cycle it happens,
and the retried TLP can be admitted again before its end is known, where
the queues hide their heads during the rollback and the crossbar waits until
the TLP has fully arrived. Both only add behaviours.

The model also leaves out the bytes of a TLP and its data credits, the
packing of several TLPs into one beat and the staging buffer with its bank
schedule (R3-5), more than one slot per stack, the local port (a flushed NP
is taken as answered by UR), the route pipeline beyond one stage, L1, a
completion with neither RO nor IDO (the NP request follows the same rule),
and two outside events in one cycle. Same-cycle writes to one queue are
applied in order, the commit's pop before the enqueue. Class heads are taken
P before NP before Cpl, where the crossbar rotates a pointer, and the drain
check does not detect one class starving another, so the RTL's choice
between class heads needs its own fairness argument.

Planted faults
--------------

The faults below are deliberate test bugs. ``make model`` plants each in a
copy of a model under ``build/model/``, never in the committed model, and
passes only if the copy stops with the expected message. The rows are
from the ``make model`` run given above.

.. list-table::
   :header-rows: 1

   * - Run
     - Fault planted in the copy
     - Stopped on
     - Steps
     - States
     - Wall time
   * - ``kus_acknak_dr2``
     - An Ack or Nak names NEXT_RCV_SEQ-1 instead of the last TLP ended good
       (DR-2)
     - Ack or Nak names a sequence not yet delivered
     - 6
     - 311
     - below 1 s
   * - ``kus_acknak_null_advance``
     - A nullified TLP that is the next advances NEXT_RCV_SEQ
     - TLP delivered out of order or twice
     - 7
     - 1,371
     - below 1 s
   * - ``kus_acknak_dup_no_ack``
     - A good duplicate is discarded without an Ack
     - Liveness ``retry buffer drains``, after the full search (two
       threads)
     - 61
     - 1,175,152
     - 24 s
   * - ``kus_commit_retry_keeps_reservation``
     - A retry releases nothing, so the retried TLPs keep their credits
       reserved
     - Reservations equal the open transfers
     - 6
     - 1,240
     - 1 s
   * - ``kus_commit_unsent_keeps_fifo``
     - A TLP dropped or retried before its first beat keeps its FIFO space
     - Reservations equal the open transfers
     - 5
     - 755
     - below 1 s
   * - ``kus_commit_head_not_popped``
     - A queue presents its head again in the cycle after the head was
       admitted, and the admission takes it
     - Admitted entry is already in transfer (in the drain check)
     - 2
     - 33
     - below 1 s
   * - ``kus_commit_r3_2``
     - Admissions check credits and FIFO space against what is consumed,
       without the reservation of the admission in the cycle before (R3-2)
     - Credits never above advertised
     - 5
     - 683
     - below 1 s
   * - ``kus_commit_posted_count``
     - Stamps count every posted entry of the path, as the plan did
     - Stamps hold back nothing the ordering rules allow
     - 7
     - 3,682
     - 1 s
   * - ``kus_commit_stamp_narrow``
     - ``STAMP_BITS`` is 1
     - Stamps hold back nothing the ordering rules allow
     - 6
     - 1,709
     - 1 s
   * - ``kus_commit_id_overflow``
     - The ID match ignores posted writes that the full table left out
     - Non-posted request or completion passes an earlier posted write
     - 4
     - 563
     - below 1 s
   * - ``kus_commit_flush_early``
     - Flush mode ends while a TLP routed before DL_Down is still in the
       route pipeline
     - TLP routed before its port went down is sent after it came back
     - 4
     - 478
     - below 1 s

Every fault copy except ``kus_acknak_dup_no_ack`` searched on one thread, so
its counterexample is a shortest one. The counterexamples of the fault
copies are the cases of ``doc/model_tests.rst``, each with its top-level test
or the reason it has none.

The earlier fault ``kus_commit_dr15`` took credits at a grant that the
source could still decline. The crossbar now reserves only at the admission
of a bound source, so that fault has no line to change and was replaced by
the three faults above. A retry that rolled back only the transfer that fell
behind, leaving the later ones open, was also planted and not found in a
full search (134,319 states). The later transfers are never on the retried
TLP's path, because a slot routes its next TLP only after the previous one
has ended, so that fault breaks the in-order end of transfers without
breaking ownership, credits or order, and the model does not check the end
order as such.

``kus_commit_flush_early`` was not caught by the earlier model, because the
case could not be reached in it. That model took a routed TLP into its queue
in the same cycle unless the source's one queue write went to a flush step.
To keep a TLP routed to port 0 in the route stage through the cycle of
DL_Down and the cycle in which port 0 comes up, the flush walk had to pop an
entry of the same source in both cycles, so that source had to hold two
queued TLPs for port 0 beside the routed one, three in all, while port 0
went down only with at most two held. Run without a time limit on one
thread, the fault copy explored 131,818 states, exactly the states of the
correct model, and found no error. The held decision of the route pipeline
(see above) reaches the case in four steps: a posted write to port 0 is held
in the route pipeline, port 0 goes down and comes back up, the faulty flush
mode ends at once, and the drain check passes the write on, which is queued
and sent to the port that came back.

Case: a frame admitted before DL_Down
-------------------------------------

The crossbar's specification clears a port's credits and FIFO space when the
port goes down and says that a TLP admitted before then releases nothing
afterwards, and that nothing is written to an egress stack while it is in
reset. It does not say what a transfer toward the port that is still open
when the port is back up does. The committed model takes such a transfer as
skipped: it writes nothing and ends in drop. A probe copy of the model, in
which that transfer may send its frame once the port is up again and which
asserts that this never happens, was run on one thread and stopped after 14
steps and 41,835 states.

Stimulus
    Source 0 routes a posted write to port 0, which commits and whose
    credit the partner returns. It then routes a cut-through posted write to
    port 1 and a posted write to port 0. The cut-through write is admitted
    and its frame sent while it is still arriving, and the write to port 0 is
    admitted behind it. Port 0 goes down in the next cycle and comes back up
    in the cycle after that.

Expected
    The write to port 0, admitted before DL_Down, never reaches the port
    after it came back, and it holds no FIFO space or credit in the cleared
    counts.

Seen
    The write is still an open transfer behind the unfinished cut-through
    write when port 0 is up again, so a crossbar that only stops writing
    while the stack is in reset sends its frame into the new link's FIFO,
    where no FIFO space was reserved for it, and its commit would consume a
    credit that the cleared counts never reserved.

What the RTL does
~~~~~~~~~~~~~~~~~

The crossbar does not skip such a transfer. Its source builds the frame in
admission order whatever the state of the port, and the transfer is marked
when the port's credit limit becomes invalid at DL_Down, so that its end
releases no credit (``d_lostc`` in ``kus_xbar_src``). From DL_Down the
port's egress FIFO drops every write and returns its space. It keeps doing
so after the data link layer is back in DL_Active, until the FIFO is empty
and no frame is half written, and the port is shown down to the crossbar
over the same time (``o_dl_up`` of ``kus_stack_slot``). The frame of a
transfer admitted before DL_Down is therefore handled whole in one of two
ways:

* If its first beat reaches the FIFO while the FIFO drains, the whole frame
  is dropped and its FIFO space is returned. The transfer commits as if sent
  and releases no credit. This is the rule of the crossbar specification.
* If its first beat reaches the FIFO after the drain has ended, the frame is
  written whole and sent to the new link partner with a good LCRC, and the
  transfer commits. The crossbar's consumed counts of the new link never
  included it, so they stay below the partner's by that TLP's header and
  data credits until the port next goes down, and the port can then be sent
  one TLP more than the partner advertised.

Only the second case differs from the model, and it needs the transfer to
stay open from before DL_Down until after DL_Active. An open transfer ends
once its TLP has arrived, or is retried when the ingress stream falls
behind, so it stays open for at most the arrival of one TLP and the turns of
the sink ahead of it. A link returns from DL_Down only through a full
training and flow control initialization, which takes longer. The RTL
therefore depends on that timing. Skipping a transfer that is still marked
when its frame starts, as the model does, would make the rule hold without
it. No top-level test produces the case, because a link cannot come back
within the life of one transfer.

Rules for the RTL
-----------------

The plan left these points open. The models take each as stated, and the RTL
must follow it.

.. list-table:: Ack/Nak rules
   :header-rows: 1

   * - Rule
     - Reason
   * - An Ack or Nak names the sequence of the last TLP ended good, never
       NEXT_RCV_SEQ-1.
     - NEXT_RCV_SEQ runs ahead of the LCRC results (DR-2).
   * - The nullify marker rewinds NEXT_RCV_SEQ before the sequence check of
       the next TLP, without waiting for the LCRC pipeline.
     - The next TLP reuses the nullified TLP's sequence. Checked against the
       unrewound value it would be taken for a duplicate and lost until a
       replay.
   * - A TLP that is not the next is classified at its start, and its Ack
       (duplicate) or Nak (gap, or bad LCRC) is scheduled at its end.
     - A bad LCRC overrides the classification. A rewind does not reclassify
       it, which costs at most a replay.
   * - NAK_SCHEDULED is cleared when a TLP ends good, not at its start.
     - A TLP passed on at its start can still end bad.
   * - An Ack received during a replay purges the acknowledged frames, and the
       replay goes on with the oldest frame that it has not resent. A Nak
       during a replay restarts it at the oldest frame. REPLAY_TIMER is
       restarted when a replay starts and does not expire before it ends.
     - A replay resends exactly the unacknowledged TLPs.
   * - REPLAY_NUM is reset by every Ack or Nak that purges a frame. A Nak that
       leaves nothing outstanding starts no replay and does not count.
     - Rollover means four replays without progress.
   * - After a rollover the replay stays pending, REPLAY_TIMER is held while
       the link retrains, and the replay starts when the link returns.
     - The retry buffer and counters survive retraining.

.. list-table:: Commit pipeline rules
   :header-rows: 1

   * - Rule
     - Reason
   * - A port admits a TLP against its advertised credits and FIFO depth
       less what is consumed and what is reserved, and reserves them in the
       same stage. The commit turns the credit reservation into consumption.
       A drop or retry releases the credit, and the FIFO space too when the
       frame sent no beat.
     - Admissions in consecutive cycles see each other only through the
       reservation. Checked against the consumed count alone, two posted
       writes back to back from one queue both pass against one credit
       (R3-2).
   * - Only the admission reserves. It checks, from the state at the start of
       its cycle, that the entry is linked, not in transfer and not bad, the
       port is up and not flushing, every entry ahead of it in its queue is
       in transfer, and the source has a free transfer slot. A grant or bind
       takes nothing.
     - A bind that admits nothing, or a port that a source does not take,
       costs no credit and no deficit (DR-15).
   * - NP and Cpl stamps count fences, not posted entries. When an NP or Cpl
       entry is queued behind posted writes, the last posted entry of its path
       is marked as a fence for its class (once) and the path's fence count
       for that class is incremented; the entry's stamp is that count. A
       posted entry carrying a fence increments the path's cleared count as it
       leaves. The entry is eligible by order when the cleared count has
       reached its stamp, compared modulo 2^w with 2^(w-1) at least the
       header entries less one (w = 11 for 736).
     - The plan's count of posted entries wraps: posted writes may pass a
       waiting entry without limit, and after half the counter's range the
       entry looks unpassed while later writes are queued. The RTL's posted
       numbers, compared with the oldest queued posted entry, behave so
       (``top_model_stamp_wrap``). A fence count is at most the header
       entries less one ahead of the cleared count, and less than that
       behind it.
   * - A slot's next TLP is routed only after the previous TLP's status is
       known, so a TLP found bad after it is queued is the tail of its queue.
       Each queue keeps the tail's predecessor, cleared when that entry leaves
       the head, and the bad TLP is unlinked through it before its header
       entry is freed. It undoes its ID table entry and never carries a fence.
     - A freed entry that is still linked corrupts the list once it is
       reused.
   * - Each source makes one queue write per cycle: unlinking a bad tail
       first, then a flush walk step, then an enqueue.
     - The enqueue never links behind a tail that is about to be unlinked.
   * - Transfers of a source end in admission order. A retry (the ingress
       stream fell behind) nullifies that transfer and every later one of
       its source, releases their reservations, and leaves their entries
       queued, so the launch heads fall back to them.
     - The cell reads of the later transfers were scheduled behind the
       retried one. None of them is on the retried TLP's path, because a
       slot's next TLP is routed only after the previous one has ended, so
       the retry costs throughput and never ordering.
   * - The ordering tables (fence cleared counts, ID table) change when a
       posted write commits, not at its admission, so an NP or Cpl entry
       that waits on a posted write is admitted after that write has left.
     - Each TLP leaves the tables exactly once, and a retry or DL_Down has
       nothing to undo. It costs a few cycles to an NP or Cpl queued directly
       behind a posted write of its path. The model does not check the
       faster choice of changing them at the admission.
   * - An aborted transfer releases its credit at once. The nullified copy's
       FIFO space is freed as it drains.
     - The partner consumes nothing for it.
   * - DL_Down clears the port's credits, reservations and FIFO space and
       ends its burst. A transfer toward the port admitted before DL_Down
       writes nothing to the port and releases nothing at its end, and its
       entry leaves. Transfers of the same source to other ports stay open
       in their order.
     - A release into the cleared counters would exceed the advertised
       credits after the port comes back. See the case below for a frame
       written after the port came back.
   * - The flush walk skips an entry in transfer and waits at a head whose
       status is pending. A pending TLP that reaches a flushing port is
       queued and walked once its status is known.
     - A TLP that may still end bad must not be completed with UR.
   * - Flush mode ends only when the port is up, its queues are empty and no
       routing decision made before it went down is left.
     - Otherwise a TLP meant for the removed card reaches the next one (DR-7).
   * - An admission spends one TLP of the holder's deficit. The turn and its
       burst end when the deficit is spent, and the turn passes to another
       requester when no burst holds the port and the holder does not request
       it or is bound to another port.
     - Deficit pays only for admitted TLPs, and a turn never changes under a
       bound burst that is still admitting.

Counterexamples as tests
------------------------

Each counterexample that the models find, from the correct models or from a
planted fault, becomes a directed top-level test where the testbench can
produce it. The cases, their tests and the cases without a test are listed
in ``doc/model_tests.rst``.
