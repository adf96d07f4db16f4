Mutation testing
================

A mutant is a one-line fault planted in a copy of the RTL. It shows whether a test notices when
the line is wrong. Every mutant is a deliberate test bug: it is applied only to a copy of the tree
under ``build/mutants/``, never through a switch in the product.

The table
---------

``dv/mutants/mutants.tsv`` holds one row per mutant. Its header comment says that the rows are
deliberate test bugs. A row is located by file and exact old text, because the line number moves
while the RTL is edited. The line number at draw time is kept for reference only.

=========== ===========================================================================
Column      Meaning
=========== ===========================================================================
id          ``m01`` and up, never given to another fault
unit        RTL unit folder (``dll``, ``stack``, ``ing`` and so on)
file        RTL file the line is in
line        Line number at draw time, or where the line stood when its row came back
class       ``control`` (state machines, handshakes, counters, pointers, arbitration,
            conditions) or ``data``
operator    Fault operator, from the list below
old text    The line as drawn, without its indentation
new text    The mutated line
test        Catching test, a row name of ``dv/suites/*.tsv``, or ``eqy`` for a row
            that is decided by its equivalence job ``dv/mutants/eqy/<id>.eqy``
seed        Seed of the catching test (``-`` for ``eqy``)
status      Result of the last recorded run
waiver      Reason for a waiver, or ``-``
=========== ===========================================================================

The table is meant to be committed before any run. For the first draw that order was not kept:
the first run started about eight minutes before the table was committed. A row leaves the table
only if its mutant does not build or its line is gone, and a later draw only adds rows. When a
line that a row names is rewritten, the same fault is put on the line that now does that job, in
the commit that changes the line, and the row keeps its id.

The draw
--------

``dv/mutants/draw.sh`` lists the candidate lines of every unit in ``rtl/<unit>/``. It leaves out
packages, comments, blank lines, declarations, constant and enumeration items, generate headers,
assertion statements and lines whose text occurs more than once in their file. Each unit's list is
shuffled once by ``shuf`` with the committed random source ``dv/mutants/random_source``, so the
draw is the same on every machine. The script then takes one line from each unit in turn (dll,
stack, ing, route, voq, xbar, cfg, hpc, csr, top, lib), which spreads the draw evenly across
units, until it has 15 control lines and 15 data lines. A line is classed as control when it holds a
condition, a comparison, a ternary, or a name of a state, handshake, counter, pointer or arbiter
signal.

For each drawn line, the script collects the operators that apply and give a line that still
parses (``verible-verilog-syntax``). The row number selects one of them. The operators are:

==================== ===============================================================
Operator             Fault
==================== ===============================================================
invert_condition     ``if (x)`` becomes ``if (!(x))``
swap_eq_ne           ``==`` and ``!=`` are exchanged
swap_lt_le           ``<`` and ``<=``, or ``>`` and ``>=``, are exchanged in a comparison
swap_add_sub         ``+`` and ``-`` are exchanged
swap_and_or          ``&`` and ``|`` are exchanged
swap_land_lor        ``&&`` and ``||`` are exchanged
replace_constant     ``'0`` and ``'1`` are exchanged, or the low bit of a sized literal flips
drop_term            One operand of ``&&``, ``||``, ``&``, ``|``, ``^`` or ``+`` is removed
stuck_enable         An enable, valid, ready or request assignment is tied to ``'0``
drop_negation        A ``!`` or ``~`` is removed
==================== ===============================================================

Run ``bash dv/mutants/draw.sh`` to append rows. Set ``PER_CLASS`` to draw more than 15 of each
class.

Rows removed, drawn again and brought back
------------------------------------------

The rewrites of the crossbar, the queues and the hot-plug reset removed the lines of m05, m06,
m17, m19 and m25, so those rows left the table, and ``draw.sh`` drew m31 to m35 from the
rewritten files in their place. m05, m06 and m25 had been killed. m17 (waived) and m19 had
survived, and a survivor may not leave the table while the logic it faults is still in the
design, so both rows are back with their ids and their original faults, on the lines that now do
their jobs:

==== ===================================== ===================================== ===========================
Id   Drawn on                              Now on                                Fault
==== ===================================== ===================================== ===========================
m17  ``rtl/xbar/kus_xbar.sv:410``           ``rtl/xbar/kus_xbar_sched.sv:306``    ``src_advance = '0`` to
                                                                                   ``'1``, the default of the
                                                                                   source arbiters' advance
m19  ``rtl/hpc/kus_hpc.sv:79``              ``rtl/hpc/kus_hpc.sv:82``             ``reset_count_nxt = '0`` to
                                                                                   ``'1``, the start of the
                                                                                   switch reset count
==== ===================================== ===================================== ===========================

No fault has been redrawn or rewritten. The catching test of a row changes when another test is
found that kills its mutant: m08, m16 and m28 after their first runs, m31 after its first run, m02
and m23 when existing tests were found that kill them, and m19 on its return. m04, m07, m09 and
m15 name the tests of ``dv/tb/kus_tb_tests_rules.svh`` that were written for them, which m15
survives. m20, m22, m27 and m30 are decided by equivalence jobs.

Running the mutants
-------------------

``make mutants`` runs ``dv/mutants/run_mutants.sh`` over every row of the table, four at a time
(``MUTANT_JOBS``). ``MUTANT_UNITS`` limits the run to some units, for example ``make mutants
MUTANT_UNITS="stack route"``, and ``MUTANT_ARGS`` passes other options. The script copies
``rtl/``, ``dv/``, ``tools/`` and ``include/`` once into a snapshot, so that every run sees the
same files while the tree is edited, and first runs every catching test once on an unmutated copy,
capped at the suite's own timeout or at ``MUTANT_TIMEOUT`` seconds (900 by default), whichever is
shorter. With ``--baselines build/test`` a catching test that the test runner's build folder holds
as a simulator run at the same seed is not run again, and its verdict and time there serve as the
baseline. CI passes its test stage this way, so no catching test runs twice.

The script then copies the snapshot into ``build/mutants/<id>/``, replaces the row's old text by
its new text (the old text must stand alone on exactly one line), and runs the catching test there
with the simulator, so that the test's file lists resolve to the copy. The simulator compiles each
copy once, which takes about 12 s of processor time for the top level, against one to four
minutes for the run. The wall-clock limit of a mutant is ``MUTANT_MARGIN`` (15) times its
baseline's time, and at least ``MUTANT_MIN_CAP`` seconds (300), replacing the suite's own timeout.
A mutant that hangs its test runs until the testbench's cycle watchdog fails the test, which counts
as a kill and takes longer than a passing run: in a run of the whole table, m10 took 4.5 times its
baseline's time and m21 4.1 times, and no other row more than 2.3 times. The margin is three times
the largest of these. The mutants start longest limit first. ``--jobs-file FILE`` makes the
script read its job count from ``FILE`` before each start, so that CI can hand it the cores of
stages that end.

A row whose test is ``eqy`` runs its equivalence job instead (see below), capped at
``MUTANT_EQY_TIMEOUT`` seconds (3,600 by default). The largest job, m30, proves 2,288 partitions
of the stack, and on one job it had proved 2,266 of them when it reached the old limit of 1,200 s
on a loaded machine, so the limit is three times that. ``MUTANT_EQY_JOBS`` (1) sets the jobs of
each equivalence job, which count as that many of the runner's jobs, and CI sets it to 4.

=============== ===========================================================================
Result          Meaning
=============== ===========================================================================
killed          The test failed, by its own check, an assertion or its cycle watchdog
survived        The test passed
proved          The equivalence job proved the mutated unit equal to the original
not proved      The equivalence job failed, found a difference or ended without a proof
no-build        The mutant does not compile. This is not a kill, and the row leaves the table.
line gone       The old text is no longer on exactly one line. The row leaves the table.
timeout         The wall-clock limit ran out. This is not a kill.
baseline fails  The catching test fails without the mutant, so the row is not decided
=============== ===========================================================================

The script ends with a line of counts, ``mutants: N run, K killed, S survived, P proved
equivalent, W waived, L known survivors, U undecided``, where a survivor with a waiver in the
table counts as waived, a survivor named in ``dv/mutants/known_survivors.txt`` counts as a known
survivor, and every result other than killed, proved and survived counts as undecided. It exits
non-zero if any selected mutant survived without a waiver or a line in that list, or if any row is
undecided. ``--record`` writes the
results into the status column. ``--ids m02,m23`` runs only those rows. ``--test NAME/SEED`` runs
another suite row instead of each row's catching test, to look for a test that kills a survivor,
and never records.

Known survivors
---------------

A survivor that has neither a killing test nor a proof after a real attempt stays in the table and
is listed in ``dv/mutants/known_survivors.txt``, one a line, as the row's id, a tab and the reason,
in the way that ``dv/known_failures.txt`` lists known failing tests. Every line of the list is
also a known issue in the README. The runner reads the list before it starts and stops with an
error if a line has no tab or no reason, names an id that is not in the table, or names a row that
has a waiver, because such a line could hide a survivor.

A listed row that survives is printed as ``survived (known survivor: <reason>)`` and counted
apart, so it does not fail the run. Everything else is unchanged: an unlisted survivor, a timeout,
a build error, a failing baseline or an undecided equivalence job fails the run whether or not the
row is listed. A listed row that is now killed or proved is named on a line of its own after the
counts (``known survivor no longer survives: m15 (killed); remove it ...``) so that its line can be
removed. A mutant that a test kills or a job proves is never put on the list.

The runner's handling of the list was checked on a copy of the tree whose test script was
replaced by one that passes or fails a named mutant at will. A listed survivor was counted as
known and the run passed, an unlisted survivor beside it failed the run, a listed row that was
killed was named for removal, a listed row whose baseline timed out failed the run, and a list with
an unknown id, a waived id and a line without a tab stopped the run before any test.

Equivalence jobs
----------------

A survivor whose fault cannot change what the unit does is proved equivalent by eqy, never by an
argument in this document. ``dv/mutants/eqy/<id>.eqy`` is the job of row ``<id>``. The runner
fills its ``@GOLD_FILES@`` with the files of ``rtl/kus.f`` in the unmutated snapshot and its
``@GATE_FILES@`` with those of the mutated copy, runs eqy in ``build/mutants/<id>/eqy`` and counts
the row as proved only when eqy exits 0 and writes its ``PASS`` file. Each job reads both trees
with slang (assertions left out), keeps the units that the fault cannot reach as black boxes, and
proves every partition with eqy's ``sat`` strategy, a temporal induction from an undefined start
state. The bits of each net are collected into one partition (``group * \1``), which cuts a
``kus_top`` job from about 5,300 partitions to a few dozen.

Note that eqy loses a difference when one partition holds both a net and the register that samples
it. Run by hand outside the tree, a job that collected all nets into one partition (``group *``),
or merged all partitions, proved a two-line module with a flipped constant equal, and so did a job
that left a net unmatched whose only reader was a black box. The jobs therefore group each net on
its own, and a net is left unmatched only where matched registers or nets of the unit read it.

==== =================================== =====================================================
Id   Unit compared                       Why the fault changes nothing
==== =================================== =====================================================
m20  ``kus_top``, units as black boxes   The defaults of ``port_present``, ``port_dl_up`` and
m22                                      ``o_pl_link_disable`` are overwritten for every one of
m27                                      the nine ports, because every port has a stack slot.
m30  ``kus_stack`` of stack 0, with its  Stack 0 builds slot 0 only. The UR header of an unbuilt
     UR channel and arbiter flattened    slot is read only when its slot is granted, and an
                                         unbuilt slot never requests.
==== =================================== =====================================================

A job must fail on a real difference, so each kind of job was also run on a copy with a fault
that does change behaviour. The ``kus_top`` job, on a copy whose default of
``slot_link_disable`` is 0 for the stack slots that no port uses, found the partition of
``slot_link_disable`` not equivalent. The ``kus_stack`` job, on a copy whose unbuilt slots request
a UR, found the UR channel's valid, port and arbiter registers not equivalent. Both ended with eqy's
FAIL.

Results
-------

The results below are those of the last run of each row, by ``run_mutants.sh`` with ``--ids``
on this tree. Rows whose note reads "first run of the table" or "earlier run" were not run
again on this tree, so their results are those of an older tree. Where a note names tests that a
row survived, those are the tests that it was run against before its present test.

==== ====== ======= ================ ====================== ========= =====================================
Id   Unit   Class   Operator         Test                   Result    Note
==== ====== ======= ================ ====================== ========= =====================================
m01  dll    control replace_constant dll_faults_w4/1        killed    first run of the table
m02  stack  control stuck_enable     top_bif_timeout_ur/1   killed    survived top_x16_basic, top_enum,
                                                                      reset_mid, multi_port
m03  ing    control replace_constant ing_unit/1             killed    first run of the table
m04  route  control swap_land_lor    top_acs_untranslated/1 killed    survived top_x16_basic, top_enum,
                                                                      reset_mid, multi_port
m07  cfg    control replace_constant top_msi_capability/1   killed    survived top_enum, reset_mid, multi_port
m08  hpc    control replace_constant mut_hpc_reset/1        killed    earlier run; survived top_link_errors/1
m09  csr    data    swap_add_sub     top_split_refused/1    killed    survived top_reset_apb, top_enum
m10  top    control stuck_enable     top_x16_basic/1        killed    first run of the table
m11  lib    data    replace_constant lib_fifo/1             killed    first run of the table
m12  dll    data    stuck_enable     dll_faults_w4/1        killed    first run of the table
m13  stack  control swap_lt_le       top_x16_basic/1        killed    earlier run, with a 900 s limit
m14  ing    control swap_add_sub     ing_unit/1             killed    earlier run, with a 900 s limit
m15  route  control replace_constant top_cfg1_link_down/1   survived  known survivor
m16  voq    control replace_constant mut_voq_reset/1        killed    earlier run; survived voq_unit/1
m17  xbar   data    replace_constant xbar_unit/1            survived  known survivor; survived
                                                                      top_accept_two_sinks/1 too
m18  cfg    control replace_constant top_enum/1             killed    first run of the table
m19  hpc    control replace_constant top_upstream_down/1    killed    back in the table; by the
                                                                      assertion that the switch reset
                                                                      lasts SWITCH_RESET_CYCLES
m20  top    data    replace_constant eqy                    proved    survived the top-level tests
m21  hpc    data    replace_constant top_link_errors/1      killed    first run of the table
m22  top    data    replace_constant eqy                    proved    survived the top-level tests
m23  stack  data    replace_constant top_bif_2x8/1          killed    by an assertion on the lanes; survived
                                                                      top_x16_basic, top_enum, reset_mid,
                                                                      multi_port
m24  ing    data    swap_add_sub     ing_unit/1             killed    first run of the table
m26  cfg    data    replace_constant top_enum/1             killed    first run of the table
m27  top    data    replace_constant eqy                    proved    survived the top-level tests
m28  route  data    swap_and_or      top_enum/1             killed    earlier run; survived top_x16_basic/1
m29  cfg    data    replace_constant top_enum/1             survived  waived; first run of the table
m30  stack  data    replace_constant eqy                    proved    survived the top-level tests
m31  dll    control replace_constant top_x16_basic/1        killed    survived dll_faults_w4/1
m32  stack  control swap_lt_le       top_x16_basic/1        survived  known survivor; survived
                                                                      top_bif_timeout_ur/1,
                                                                      top_surprise_down/1 and
                                                                      top_adm_down_sweep/1 too
m33  ing    control swap_add_sub     ing_unit/1             killed    first run of m31 to m35
m34  route  data    swap_lt_le       top_x16_basic/1        survived  waived
m35  xbar   data    swap_add_sub     xbar_unit/1            killed    first run of m31 to m35
==== ====== ======= ================ ====================== ========= =====================================

Of the 32 rows, 23 are killed, 4 are proved equivalent, 2 are waived and 3 survive (m15, m17 and
m32), all three listed as known survivors. ``make mutants`` prints these counts on its last lines.

Waivers
-------

Two rows are waived, the most that the table allows. Neither fault can be shown by a test, and
neither can be proved by an equivalence job of its unit alone, because the unit's inputs allow
the difference and only its neighbours rule it out.

- m29 sets the reset value of ``out_err_r`` in ``kus_cfg_msg``. The register is read only through
  ``take_err = i_gen_take && out_err_r``, ``i_gen_take`` may be high only while ``o_gen_valid``
  is (the assertion on ``i_gen_take`` in the same module), and the load that sets ``o_gen_valid``
  writes ``out_err_r`` in the same cycle, so its reset value is never read.
- m34 changes ``addr_lo <= pref_limit[31:0]`` to ``<`` in ``kus_route``. The address of a request
  always has bits 1:0 clear (``hdr_addr``), and the prefetchable limit that the bridges give the
  router ends in twenty 1 bits (``kus_cfg_bridge``), so the two can be equal only in the first
  cycle after reset, before the routing snapshot is loaded and while no link is up.

Survivors
---------

Three rows survive without a waiver. Each is listed in ``dv/mutants/known_survivors.txt``, so
``make mutants`` reports them with their reasons and passes, and each remains open until a test
kills it or a job proves it.

- m15 sets ``t0_convert`` on a forwarded Type 1 request that routing then turns into UR because its
  port cannot take it. ``top_cfg1_link_down`` sends such requests below a disabled link and gets
  UR for each, with the bridges' registers unchanged, so the flag is not seen there. The request
  goes to the local port with its disposition UR, and no test has shown where the flag could
  matter. Its equivalence would need the router, the queues, the crossbar and the configuration
  unit together, which no job here covers.
- m17 advances every source arbiter of the crossbar in every cycle, which changes only the order in
  which a source takes the offers of the egress stacks. ``xbar_unit`` checks what is delivered, not
  that order, so it passes. ``top_accept_two_sinks`` (``dv/tb/kus_tb_tests_accept.svh``) has the
  host write 64 writes of 512 bytes to port 1 and to port 5 in turn and requires, from the accept
  rule of ``doc/voq_xbar.rst``, that neither port takes half of its writes before the other gets
  one. It passes with and without the fault, and each port's 32nd write arrives in the same cycle
  in both (2,823 and 2,828, seed 1). The pointer that the fault moves is read only when a source
  becomes free, and by reading the scheduler it changes the choice only if offers passed over
  during the burst meet a new offer in that cycle, which that traffic does not produce. A test with
  three egress stacks offering to one source, or a unit test of the accept order, is still needed.
- m32 lets the UR scan of ``kus_stack_egress`` see the segment just past the head's valid lanes.
  That can matter only when a port goes down with a partial head in its egress FIFO whose next,
  stale segment holds an end of packet. ``top_x16_basic`` and ``top_bif_timeout_ur``, which
  answers 48 reads queued toward a stalled port with UR, both pass, and so do
  ``top_surprise_down`` and ``top_adm_down_sweep`` (49 drops of port 1 over a read's way through
  the switch), run against it with ``--test``. By reading the egress unit, the extra end turns into
  a UR only while a non-posted request that spans segments has its start drained and its end not
  yet in the FIFO, and otherwise it costs one drain cycle. A test needs a port drop in the middle
  of the copy of such a request (an AtomicOp with two segments, for example).
