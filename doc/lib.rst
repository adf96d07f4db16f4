Common library
==============

The library holds the RAM wrappers, FIFOs, pipeline registers, arbiters and the synchronizer that
the units are built from. Every block runs on the core clock ``i_clk`` and has a synchronous,
active-low reset ``i_rst_n``. Its concurrent assertions sit at the end of its module and are
disabled while ``i_rst_n`` is low. The file list is ``rtl/lib.f``.

In the tables, ``clog2(x)`` is the base-2 logarithm of ``x`` rounded up. An address or index that
has only one possible value is still one bit wide. A cycle is named by the clock edge that ends it,
so a register loaded at the end of cycle *n* shows its new value in cycle *n+1*.

kus_ram_1r1w
------------

``kus_ram_1r1w`` is a RAM with one write port and one read port. It is the only place in the
design that declares a RAM array, so that synthesis can build the array from macros without
changing any unit. An array of up to ``MACRO_MIN_BITS`` bits is a behavioural array, which
synthesis builds from flip-flops. A larger one is built from the ASAP7 platform's 1R1W register
file macros (``fakeregfile_128x64``, ``fakeregfile_64x64`` and ``fakeregfile_32x46``), written with
the write mask all ones. The wrapper picks the one shape whose tiles cover DEPTH by WIDTH in the
least macro area, places tiles in rows of the macro's depth and columns of its width, and selects
the row of the last read with a register. Unused address and data bits of the last row and column
are tied low.

=============== ======= ====================================================
Parameter       Default Meaning
=============== ======= ====================================================
DEPTH           64      Number of words
WIDTH           32      Bits per word
MACRO_MIN_BITS  4096    Arrays of more bits are built from macros
=============== ======= ====================================================

============ ========= ============== ==========================================
Port         Direction Width          Meaning
============ ========= ============== ==========================================
i_clk        input     1              Core clock
i_rst_n      input     1              Reset, used only to disable the assertions
i_wr_en      input     1              Write the word at ``i_wr_addr``
i_wr_addr    input     clog2(DEPTH)   Write address, below DEPTH
i_wr_data    input     WIDTH          Write data
i_rd_en      input     1              Read the word at ``i_rd_addr``
i_rd_addr    input     clog2(DEPTH)   Read address, below DEPTH
o_rd_data    output    WIDTH          Read data, registered
============ ========= ============== ==========================================

A write in cycle *n* is stored at the end of that cycle. A read in cycle *n* shows the word on
``o_rd_data`` in cycle *n+1*, and ``o_rd_data`` holds it until the next read. When a read and a
write meet on one address in the same cycle, the read returns the old word. Neither the array nor
``o_rd_data`` is reset, and a word that was never written reads as unknown. The block that owns the
RAM must keep its enables low while it is in reset.

kus_ram_sp
----------

``kus_ram_sp`` is a single-port RAM without a write mask. Above ``MACRO_MIN_BITS`` it is built
in the same way from the platform's single-port macros (``fakeram7_256x256``, ``fakeram7_256x32``,
``fakeram7_256x34``, ``fakeram7_128x64``, ``fakeram7_64x256``, ``fakeram7_64x21``,
``fakeram7_64x25``, ``fakeram7_64x28`` and ``fakeram7_2048x39``).

=============== ======= ====================================================
Parameter       Default Meaning
=============== ======= ====================================================
DEPTH           256     Number of words
WIDTH           32      Bits per word
MACRO_MIN_BITS  4096    Arrays of more bits are built from macros
=============== ======= ====================================================

========== ========= ============== ==========================================
Port       Direction Width          Meaning
========== ========= ============== ==========================================
i_clk      input     1              Core clock
i_rst_n    input     1              Reset, used only to disable the assertions
i_en       input     1              Access the word at ``i_addr``
i_we       input     1              With ``i_en``, write instead of read
i_addr     input     clog2(DEPTH)   Address, below DEPTH
i_wdata    input     WIDTH          Write data
o_rdata    output    WIDTH          Read data, registered
========== ========= ============== ==========================================

A write in cycle *n* is stored at the end of that cycle. A read in cycle *n* shows the word on
``o_rdata`` in cycle *n+1*. ``o_rdata`` keeps the last word read through writes and idle cycles.
As with ``kus_ram_1r1w``, nothing is reset.

Macro models
------------

The platform's macros come with timing and layout views only, so the project has its own
simulation models in ``rtl/lib/macros/`` (file list ``rtl/lib/macros.f``, included by
``rtl/lib.f``). Each model has the ports of its LEF view, and ``make synth`` checks them against
the LEF files. The models assume that a read shows its word in the next cycle and holds it until
the next read, that a write does not change the read output of a single-port macro, and that a
register file read of the word being written returns the old word. Synthesis does not read the
models and takes the macros from their Liberty files.

The macros in use at full size are listed below, as counted in the unit netlists of ``make synth``,
which hold one copy of each unit.

===================== ========= ==========================================================
Macro                 Instances Arrays
===================== ========= ==========================================================
fakeram7_256x256      4         Replay RAM banks of a stack (256 by 256)
fakeregfile_128x64    202       Ingress cells, headers, releases and requests, VOQ nodes
fakeregfile_32x46     24        Egress banks (16 by 264)
fakeregfile_64x64     3         Local buffer of the configuration unit (64 by 160)
===================== ========= ==========================================================

kus_fifo
--------

``kus_fifo`` is a synchronous first-word-fall-through FIFO. The oldest entry is always on
``o_data`` while ``o_empty`` is low, and a pop takes it away.

========== ==================== ========================================================
Parameter  Default              Meaning
========== ==================== ========================================================
DEPTH      16                   Number of entries
WIDTH      32                   Bits per entry
USE_RAM    DEPTH × WIDTH > 2048 0 keeps the entries in registers. 1 keeps them in a
                                ``kus_ram_1r1w`` of DEPTH words and needs DEPTH of 3 or more.
========== ==================== ========================================================

========== ========= ================ ==============================================
Port       Direction Width            Meaning
========== ========= ================ ==============================================
i_clk      input     1                Core clock
i_rst_n    input     1                Reset
i_push     input     1                Append ``i_data``. Never while ``o_full``.
i_data     input     WIDTH            Entry to append
o_full     output    1                DEPTH entries held, registered
i_pop      input     1                Remove the entry on ``o_data``. Never while ``o_empty``.
o_data     output    WIDTH            Oldest entry, valid while ``o_empty`` is low
o_empty    output    1                No entry held, registered
o_count    output    clog2(DEPTH + 1) Entries held, registered
========== ========= ================ ==============================================

A push in cycle *n* is counted in ``o_count``, ``o_full`` and ``o_empty`` in cycle *n+1*. If the
FIFO was empty, or held only the entry popped in cycle *n*, the pushed entry is on ``o_data`` in
cycle *n+1*. A pop in cycle *n* brings the next entry to ``o_data`` in cycle *n+1*. A push and a pop
in the same cycle leave the count unchanged. A push while ``o_full`` is high is refused even
together with a pop, so you must test ``o_full`` alone. An illegal push or pop is ignored, and an
assertion reports it. Push and pop are ignored in every reset cycle, and the FIFO is empty and
accepts a push in the first cycle after reset. Both storage forms have the same timing. The RAM
form places the two oldest entries in output registers, so ``o_data`` is always a register.

kus_skid
--------

``kus_skid`` is a two-entry valid and ready pipeline register. It breaks the ready path, because
``o_ready`` is a register.

========== ======= ====================================================
Parameter  Default Meaning
========== ======= ====================================================
WIDTH      32      Bits per transfer
========== ======= ====================================================

========== ========= ======= ==================================================
Port       Direction Width   Meaning
========== ========= ======= ==================================================
i_clk      input     1       Core clock
i_rst_n    input     1       Reset
i_valid    input     1       Input transfer offered
o_ready    output    1       Input transfer taken when ``i_valid`` is high, registered
i_data     input     WIDTH   Input data
o_valid    output    1       Output transfer offered, registered
i_ready    input     1       Output transfer taken when ``o_valid`` is high
o_data     output    WIDTH   Output data, registered
========== ========= ======= ==================================================

A transfer takes place in a cycle in which valid and ready are both high. An input taken in cycle
*n* is offered on ``o_valid`` in cycle *n+1* when the output register is empty or drains in cycle
*n*. Otherwise it waits in the spare entry, and ``o_ready`` is low in cycle *n+1*. With ``i_ready``
held high the buffer passes one transfer per cycle. Once ``o_valid`` is high, ``o_valid`` and
``o_data`` hold until the output transfer takes place, and an assertion checks this. The buffer
does not rely on ``i_data`` being held while ``o_ready`` is low. ``o_ready`` is low in every reset
cycle and in the first cycle after reset, so nothing is taken before the buffer is out of reset.

kus_rr_arb
----------

``kus_rr_arb`` grants one of N requesters in round-robin order. The grant is combinational from
``i_req`` and a registered pointer.

========== ======= ====================================================
Parameter  Default Meaning
========== ======= ====================================================
N          4       Number of requesters
========== ======= ====================================================

============ ========= ========= ==================================================
Port         Direction Width     Meaning
============ ========= ========= ==================================================
i_clk        input     1         Core clock
i_rst_n      input     1         Reset
i_req        input     N         One request bit per requester
i_advance    input     1         The grant was used: move the pointer past the winner
o_grant      output    N         One-hot grant, zero when no bit of ``i_req`` is set
o_grant_idx  output    clog2(N)  Index of the granted requester, 0 with no grant
============ ========= ========= ==================================================

In each cycle the grant goes to the first requester at or after the pointer, in rising index order,
wrapping from N-1 to 0. The pointer is 0 after reset. When ``i_advance`` is high and some request
is set, the pointer moves to the index after the winner at the end of the cycle. Without
``i_advance`` it stays, so the same requester keeps the grant while it requests. If you assert
``i_advance`` for every grant that is used, a requester that holds its request is granted after
at most N-1 grants to the others.

kus_drr_arb
-----------

``kus_drr_arb`` shares a resource among N requesters by deficit round robin. A grant holds for a
burst of transfers from one requester, and each requester's share of the transfers, counted in
segments, follows its weight. The grant is registered, and a new owner is picked in the same cycle
in which the previous burst ends, so bursts follow each other without an idle cycle.

=========== =============== ======================================================
Parameter   Default         Meaning
=========== =============== ======================================================
N           4               Number of requesters
NUM_CLASSES 1               Classes whose costs are offered at once
QUANTUM_W   8               Bits of a weight and of a cost, both in segments
DEFICIT_W   QUANTUM_W + 1   Bits of a signed deficit counter, at least QUANTUM_W + 1
=========== =============== ======================================================

============== ========= =============== =======================================================
Port           Direction Width           Meaning
============== ========= =============== =======================================================
i_clk          input     1               Core clock
i_rst_n        input     1               Reset
i_req          input     N               Requester has a transfer to offer
i_weight       input     N × QUANTUM_W   Quantum of each requester, read when it is picked and
                                         when it gets a refund as the owner
i_cost         input     NUM_CLASSES ×   Segments of the transfer that the owner offers now in
                         QUANTUM_W       each class
i_accept       input     NUM_CLASSES     One-hot: the owner's transfer of that class is taken,
                                         charge its ``i_cost``
i_burst_end    input     1               End the owner's burst after this cycle
i_refund       input     N × QUANTUM_W   Segments given back to each requester, 0 for none
o_grant_valid  output    1               A requester owns the grant, registered
o_grant_idx    output    clog2(N)        Owner, registered
============== ========= =============== =======================================================

The arbiter keeps a signed deficit per requester, the owner K with its valid bit, and a start
position P for the next search. After reset every deficit is 0, there is no owner, and P is 0.
``i_cost``, ``i_accept`` and ``i_burst_end`` always refer to the owner shown in the same cycle,
and ``i_accept`` must be low while ``o_grant_valid`` is low. The charge of every class is
prepared from the costs, so that a late ``i_accept`` only selects one of them, and at most one
bit of ``i_accept`` is high. Below, ``i_cost`` stands for the cost of that class. In every cycle the arbiter does the
following, in this order.

1. Each ``i_refund[i]`` is added to deficit i. The sum of the owner is limited to its weight
   (``i_weight`` of this cycle), and the sum of every other requester to 0.
2. If there is an owner and ``i_accept`` is high, ``i_cost`` is subtracted from the owner's
   deficit.
3. The burst ends if there is an owner and ``i_burst_end`` is high, or ``i_req[K]`` is low, or
   ``i_accept`` is high with ``i_cost`` at least the owner's deficit after step 1. In the first
   two cases the owner is released.
4. A released owner whose deficit is still positive has it set to 0. A negative deficit is kept.
5. If there is no owner or the burst has ended, a requester is picked. The candidates are the set
   bits of ``i_req``, less a released owner. The first candidate from P upward, wrapping from N-1
   to 0, is picked. P becomes the index after it. Its weight is added to its deficit, after step 2
   if it is the owner. It becomes the owner, and it is granted from the next cycle if its deficit
   is now above 0. Otherwise the next cycle has no owner, and the search goes on from P. With no
   candidate, the next cycle has no owner.

Because P follows the owner, an owner whose quantum runs out is picked again only when no other
requester asks. A burst overdraws the deficit by less than one cost, and the overdraft is repaid
from the next quantum, so a requester that keeps requesting gets, over many rounds, segments in
proportion to its weight. The deficit stays between 2 - 2^QUANTUM_W and 2^QUANTUM_W - 1. Set every
weight to at least the largest cost, so that a refill always leaves a positive deficit. A smaller
weight is allowed, but each round in which the refill leaves the deficit at 0 or below costs a
cycle with no grant. A requester with weight 0 is never granted. Every requester that is not the
owner has a deficit of 0 or below, and the owner's is positive. Assertions check both. A refund
to the owner in a cycle in which its weight is 0 would leave it with a deficit of 0, which
``a_owner_in_credit`` reports, so you must not refund a requester whose weight is 0.

The refills of all requesters are added in parallel, ahead of the pick. The longest paths are
therefore the priority pick from ``i_req`` and the compare of ``i_cost`` with the owner's deficit,
which both end in the registers of the owner and the deficits. An owner that is picked again in
the cycle its quantum runs out gets a three-input sum (deficit, less cost, plus weight).

kus_sync
--------

``kus_sync`` brings a signal from a pin or another clock domain onto ``i_clk`` through two
registers per bit.

============ ============== ====================================================
Parameter    Default        Meaning
============ ============== ====================================================
WIDTH        1              Bits synchronized
RESET_VALUE  0              Value of both stages in reset
============ ============== ====================================================

========== ========= ======= ==================================================
Port       Direction Width   Meaning
========== ========= ======= ==================================================
i_clk      input     1       Core clock
i_rst_n    input     1       Reset
i_async    input     WIDTH   Signal to synchronize
o_sync     output    WIDTH   Synchronized signal, registered
========== ========= ======= ==================================================

The value of ``i_async`` in cycle *n* is on ``o_sync`` in cycle *n+2*. Every reset cycle loads
both stages with RESET_VALUE, so ``o_sync`` shows RESET_VALUE in the two cycles after reset and
then the values of ``i_async`` from the first cycle after reset on. With ``i_rst_n`` tied high the
stages follow ``i_async`` through a reset of the rest of the design, as the hot-plug controller
uses them. Each bit is synchronized on its own, so a value that changes in more than one bit at
once can be seen mixed for a cycle.

Tests
-----

Each block has a self-checking testbench in ``dv/lib/``, listed in ``dv/suites/lib.tsv``, which
``make test`` runs at its first seed and ``make regress`` on three fixed seeds, in both Verilator and the simulator. Every testbench drives
random traffic in phases of varied load and backpressure, compares the outputs in every cycle
with a reference model of its own, resets the blocks twice or more in mid-traffic, and makes an
access in the first cycle after each reset. The blocks start from random register values.

============== ========================================================================
Test           What it checks
============== ========================================================================
lib_ram        Both RAMs at two shapes each built from registers, and at 184 by 140
               (register files in two rows and three columns), 16 by 264 (six columns)
               and 320 by 72 (single-port macros in five rows), against an array, with
               same-address read and write pairs and words kept across reset
lib_fifo       Register FIFOs of depth 1 and 5, RAM FIFOs of depth 3 and 16, against a
               queue, filled and emptied often
lib_skid       Order, no loss or duplication, held output, registered ready, one
               transfer per cycle for at least 50 cycles
lib_rr_arb     Arbiters of 1, 3, 4 and 10 requesters against a software arbiter, and
               that no holding requester waits N grants
lib_drr_arb    Arbiters of 1, 3 and 4 requesters against a model of the steps above,
               grants and every deficit in every cycle, picks in debt, refunds to the
               owner and to other requesters with and without their limit, service
               per weight within 5% over 8,000 saturated cycles without refunds, and
               one of 4 requesters with three cost classes, in which the costs of the
               classes not accepted differ from the charged one
lib_sync       Synchronizers of 1 and 5 bits with a reset value and of 3 bits with the
               reset tied high, against two model stages, with the reset value in the
               two cycles after every reset
============== ========================================================================

The macro models are tested only through the wrappers, against the behaviour that the wrappers
need. How the platform's macros behave on a same-address read and write is not known from their
views, so the models' choice there is an assumption.
