=========================
Top-level verification
=========================

The top-level testbench drives ``kus_top`` through its nine PHY interfaces and
its APB port, the way the switch sees a tray of cards and a host. It is written
in class-based SystemVerilog from ``doc/interface.rst`` alone, without the RTL,
and it runs in Verilator and in the simulator from one file list.

Environment
===========

``dv/tb/tb_kus_top.sv`` instantiates ``kus_top`` with a 600 MHz clock, the
synchronous global reset and one link per port 0 to 8. It maps each port's
link onto the segment positions of its slot in the bifurcation mode that
``o_phy_bif_mode`` reports, so a port exists only while its slot does. The
default build sets ``KUS_EN_ACS``, ``KUS_EN_ASPM_L1`` and
``KUS_EN_CUT_THROUGH`` to 1, and the minimum build (``dv/tb/tb_min.f``, which
defines ``KUS_TB_MINIMUM``) sets all three to 0. PERST# rises 64 cycles after
slot power, so the downstream links train within about 110 cycles of reset.

Every port has the same stack of models:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour
   * - PHY (``kus_tb_phy``)
     - Trains to L0 with a speed and width when the slot exists, its power is
       on and PERST# is high, and the link is neither disabled nor in hot
       reset. It paces both directions at the negotiated line rate (Gen5 x16
       is 105 bytes per cycle): the transmit ready of the slot is high only
       while the byte budget is positive, and received packets start only
       then. Received packets are packed by DW, as a real PHY finds them on
       the link, with one to three idle DWs before one packet in five (none in
       the storm tests). It runs Recovery on ``o_pl_retrain`` or on request, keeping
       PL_LinkUp and reporting a new speed or width, or dropping and raising
       PL_LinkUp. It enters L1 on ``o_pl_l1_enter`` and leaves it on
       ``o_pl_l1_exit`` or when its partner has traffic. It checks the
       transmit stream rules: segments as a prefix, no idle beat inside a
       packet while ready is high, DLLP shape, and frame length against the
       framing DW. It also counts the egress utilization. A test can have it
       pad the receive stream so that chosen TLPs start at a chosen DW of
       the beat. With ``rx_paced`` set (the cut-through rows only) it hands
       over each receive beat only once the link has carried it, so that on a
       link slower than its slot a packet has whole idle beats inside it, and it
       starts every TLP at a segment boundary. With ``rx_paced_any_dw`` as well
       (``+paced_any_dw``) it starts each TLP at a random DW of its segment
       instead, as a PHY at 8 or 16 GT/s does.
   * - Link partner (``kus_tb_agent``)
     - Owns a ``kus_dl_ref`` data link layer from ``dv/common`` with its own
       sequence numbers, LCRC, Ack and Nak, replay, flow control, DL_Feature
       and Scaled FC, and a ``kus_dl_link_mon`` that checks the switch's
       transmit direction (replay order, LCRC, nullified frames). It answers
       PM_Active_State_Request_L1 and PM_Enter_L1 with PM_Request_Ack. Faults
       are injected through the reference layer's knobs: corrupted LCRCs,
       dropped TLPs, Acks and UpdateFCs, nullified copies, and retrains in
       mid-packet through the PHY. The agent can also lose the switch's
       Acks, damage the LCRC of replayed frames, and send storms of Acks,
       Naks and UpdateFCs ahead of its other packets.
   * - Endpoint or host (``kus_tb_node``)
     - A memory target over a sparse memory that returns completions, a
       requester that reads back what it wrote, and a configuration
       responder. The node on port 0 is the host: it enumerates the switch
       with Type 0 and Type 1 configuration requests and programs bus
       numbers, windows and Command. Endpoints can hold their completions,
       set IDO on them or add ECRC digests, and a partner can advertise
       infinite completion credits.

A posted write is counted as accepted when the switch acknowledges it at the
ingress port and as delivered when the egress partner receives it good. The
testbench keeps its own record of every write, request and completion, apart
from the reference model: every write must arrive exactly once at the port
that owns its address, every read must return the bytes that its requester
wrote or the target's initial pattern, and every request must complete. A
posted write may pass an earlier read on its path, so a read whose bytes
its requester writes again before the completion arrives may return them as
they were at its issue or after any one of those later writes. A
write or request that was on a link when the link went down may or may not
have been accepted, so it is then allowed to be missing.

The same TLPs feed the transaction-level switch model and its scoreboard
(``dv/tb/model``): every TLP that the switch acknowledges goes to
``observe_ingress``, one whose Ack was lost with its link to
``observe_uncertain_ingress``, every TLP a partner receives good to
``observe_egress``, and every change of a partner's data link state to
``port_event``. The switch may acknowledge a TLP up to its AckNak latency
after it took the TLP, and after it answered it, so a test that changes the
configuration (a stack apply) waits until every TLP sent before the change is
acknowledged or lost before the model takes the change. TLPs sent after the
change and port events wait for it. The scoreboard checks routing, contents
and the ordering rules and reports what is missing at the end of the test. It
accepts every order that the ordering rules allow and no other. Completions of
different requests may pass each other on a path, including those that the
local port makes, while the completions of one request (one Transaction ID)
must keep their order and no completion may pass an earlier posted TLP of its
path without RO or IDO.

At idle every partner checks that the credits the switch offers are back to
its InitFC values. A limit sent with Scaled FC is rounded down to its scale
factor, so it may read up to three (factor 4) or fifteen (factor 16) short.

The address plan that the host programs is:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Bridge 0
     - Bus 1, device 0. Secondary bus 2, subordinate bus 12.
   * - Bridge of port p
     - Bus 2, device p-1. Secondary and subordinate bus 2+p.
   * - Memory window of port p
     - 0x8000_0000 + p x 16 MB, 16 MB.
   * - Prefetchable window of port p
     - 0x40_0000_0000 + p x 4 GB, 4 GB.
   * - Host memory
     - 0x1_0000_0000 to 0x1_FFFF_FFFF, outside every window.

Each requester writes and reads only its own 64 KB slice of each target, and
the random traffic never writes a 512-byte block that one of its reads still
covers, so every read has exactly one correct answer under the ordering
rules. Directed steps that rewrite a block under an open read use the rule
above.

Stimulus
========

Random traffic is drawn from constrained-random classes in
``dv/tb/kus_tb_stim.svh``. A test picks its mix by choosing a scenario
class, or by adding constraints to one, and hands it to
``start_scenario(source, targets, scenario, limit)``, which randomizes the
scenario once and prints it. The older ``start_traffic`` knobs still work for
the tests that use them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Contents
   * - ``kus_tb_scenario``
     - The mix of one requester, randomized once per test: the share of
       cycles in which it issues, the read share, the longest request, the
       reads it keeps open, the longest burst, the TD, EP, RO, IDO and
       prefetchable-window rates, and the link fault rates of its partner
       (corrupted LCRC, dropped TLPs, Acks and UpdateFCs, nullified copies).
       Mixes are drawn by ``dist``. By default EP is 0 and no fault is
       injected.
   * - ``kus_tb_scn_tray``
     - The mix of ``utilization_mix``, with every field fixed.
   * - ``kus_tb_scn_faults``
     - The default mix with fault rates around those of ``link_errors``.
   * - ``kus_tb_burst``
     - A run of requests to one target, randomized once per burst: kind
       (read or write by the scenario's read share), count, target, first
       512-byte block and attributes. Reads carry no attribute. The length
       of each request (uniform from 1 to the scenario's longest) and its
       offset in its block are drawn in ``post_randomize``, because the
       constraint solver is too slow to run per request in Verilator and
       mishandles constraints on array sizes. Request i of a burst uses
       block (first + i) modulo 128 of the requester's slice.
   * - ``kus_tb_item``
     - One request with the same fields, for a test that wants a single
       shaped TLP.

Payload bytes are filled with random values when a write is built.

Cover points
============

The top-level testbench samples the covergroups of ``kus_tb_cov``
(``dv/tb/kus_tb_cov.svh``) from the partners, the pins and the scoreboard,
and prints the bins each test hit at its end (``COVERAGE`` lines). The
simulator prints each covergroup's coverage as well. Verilator collects the
covergroups with ``--coverage-user``, but its ``get_coverage()`` returns 0,
so the printed bin counts are kept by the testbench itself.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Covergroup
     - Bins and where they are sampled
   * - ``cg_tlp``
     - Every TLP a partner sends and receives: port, direction, kind (memory
       read and write, I/O, configuration, completion with and without data,
       message with and without data), payload size (none, 1, 2 to 16, 17 to
       64, 65 to 127 and 128 DW) and the port's bifurcation, crossed port by
       kind, port by size, mode by kind, mode by size and direction by kind.
   * - ``cg_order``
     - Ordering cases met at an egress, as the scoreboard matches TLPs: a
       posted TLP passing an earlier non-posted request or completion still
       queued on its path, a completion with RO passing a posted TLP, a
       request or completion with IDO passing a posted TLP, and a non-posted
       request held behind a posted TLP that leaves before it.
   * - ``cg_replay``
     - Replays of the switch seen by the partner's monitor, after a Nak the
       partner sent (Nak) or without one (timer), and a retrain that the
       switch requests while the port has replayed (rollover).
   * - ``cg_dlcmsm``
     - Every change of the partner's data link state, as its from and to
       states, its port, and one bin for each legal transition: DL_Inactive
       to DL_Feature, or to FC_INIT1 for a partner that skips the feature
       exchange, DL_Feature to FC_INIT1, FC_INIT1 to FC_INIT2, FC_INIT2 to
       DL_Active, and each of the four other states back to DL_Inactive. The
       transitions are the bins of one coverpoint, not a cross of from and to,
       because Verilator ignores ``binsof``, so a cross could not leave out
       the sixteen pairs that are not transitions. The partner follows the
       switch's DLCMSM through the link.
   * - ``cg_credit``
     - Each credit class, header and data, exhausted (the switch offers
       none) and refilled (back within 15 of its InitFC value).
   * - ``cg_hotplug``
     - Presence rising and falling, attention button, power fault, slot
       power on and off, PERST# rising, Link Disable, and a surprise down (a
       downstream partner leaving DL_Active with power on, the link enabled
       and no hot reset, stack reset or global reset).
   * - ``cg_contain``
     - Containment triggers, as the test that sets them up reports them:
       software, surprise down, uncorrectable error and presence loss.
   * - ``cg_reset``
     - Global reset, each stack reset (``o_phy_rst_n`` falling) and upstream
       hot reset, each with traffic open or idle.

Running the tests
=================

Each test is a plusarg of the one top, ``+test=NAME``, and ends with exactly
``TEST PASSED NAME`` or ``TEST FAILED NAME``. A cycle watchdog
(``+watchdog=N``) fails a test that hangs. ``+report=N`` prints every link's
state every N cycles, and ``+verbose`` prints every TLP that a node sends or
receives. The suites are ``dv/suites/top*.tsv``, and every row starts
``kus_top`` from random values in the simulator (Verilator always does),
except the rows ``top_cov_x_*`` of ``dv/suites/top_cov.tsv``. Those leave the
random start column empty, so the simulator starts ``kus_top`` from X in four
states, and a register that is read before it is written or reset shows as X
instead of a random value that may happen to work. You run them with the test
runner:

.. code-block:: sh

   TEST_BUILD=build/topv/run bash dv/run_tests.sh dv/suites/top.tsv
   TEST_BUILD=build/topv/run bash dv/run_tests.sh --sim sim -k top_latency dv/suites/top.tsv

The runner builds the testbench once for each file list and top, so every
top-level row of one shipped build runs from the same model, with its test
chosen by plusargs. There are two such models in each simulator, the default
build (``dv/tb/tb.f``) and the minimum build (``dv/tb/tb_min.f``). Verilator
splits its functions at about 2,000 statements and its files at about 20,000,
and the files are compiled in 48 groups, so the compile of the top level is
spread over every job that the runner is given (``-j``) while each compile
loads the large precompiled header only once. The C++ that runs every cycle
is compiled at ``-O1`` unless you set ``VERILATOR_OPT``, and the code that runs
once at the start at ``-O0`` unless you set ``VERILATOR_OPT_SLOW``. The random
start of the simulator is fixed when the
testbench is compiled, so the runner hands every simulator row of one model
and seed to the simulator as one batch, which compiles the testbench once and
then runs the rows side by side. Each row still starts from the random values
of its own seed.

The runner orders its work longest first, with a row's timeout standing in for
its run time. It splits the simulator rows of each model and seed, longest
first, into batches of four rows (``TEST_BATCH_ROWS``) that run two at a time,
so that every job stays busy to the end while each batch compiles once. The
simulator's compile of the top-level testbench takes about 12 s of processor
time against a minute or more for a row, so larger batches would save little
and leave cores idle at the end. The Verilator builds take half of the jobs
while they run, as compile jobs of one shared make job server, and a Verilator
row starts once its model is built. A row that runs past its timeout in a batch
fails like one that is stopped at its timeout. Set ``TEST_SERIAL_BUILDS=1`` to
build one Verilator model at a time, which keeps a shared machine to one large
compile.

A top-level row runs in both simulators once it has been run in Verilator.
A row that fails in Verilator alone is listed in ``dv/known_failures.txt``
with its reason. The rows that have not been run in Verilator yet stay in the
simulator only, and ``make coverage`` runs them in Verilator as well.

Verilator solves ``randomize()`` with the SMT solver ``z3``, which must be on
the path. It draws each ``dist`` as a fixed value before it solves the other
constraints, so a ``dist`` must not conflict with a constraint that depends on
another random variable (put it under an ``if`` instead), and a ``dist`` of a
single range is written as ``inside``. It also emits an overriding constraint
of a derived class twice. The stimulus classes of ``dv/tb/kus_tb_stim.svh``
follow these rules.

The runner prints each run's time, a line with the rows of each simulator
batch as the batch starts, and at the end the wall time, the ten longest runs,
the run time summed over all runs, and the processor time (user and system)
of the runs and of the Verilator model builds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - What it runs
   * - ``make test``
     - Every row of every suite at its first seed, in each simulator of its
       row. This is the CI set.
   * - ``make regress``
     - Every row at every seed of its row.
   * - ``make coverage``
     - The top-level rows that CI runs in Verilator and the unit suites, in
       Verilator with coverage (see below). In CI it runs nothing and
       summarizes the coverage files of the test stage.

Both targets pass their ``TEST_ARGS`` to the runner, for example
``make regress TEST_ARGS="-k ing_unit"``.

Continuous integration
======================

``.ci/run`` installs the packages it needs, checks that every tool is on the
path and then shares the cores of the machine among the stages so that the
jobs never outnumber the cores:

#. ``make test TEST_ARGS="--coverage -j N"`` runs in the foreground on all
   cores but two. Its Verilator models are built with coverage, so every
   Verilator run writes a coverage file.
#. Beside it, ``make lint``, ``make elab`` and ``make formal`` run one after
   another on the other two cores. Each keeps two processes busy: a linter or
   the elaboration check on the default and the minimum build at once, or two
   proofs (``FORMAL_JOBS=2``). When they end, CI writes the number of cores
   into ``build/ci-test-jobs``, which the test runner reads before each start
   (``--jobs-file``), so the test stage takes their cores.
#. Once the tests end, ``make coverage COVERAGE_ARGS="--from build/test"``
   merges the coverage files of the test stage and prints the summary
   described under Coverage, without building or running anything again.
#. At the same time ``make mutants`` runs every row of
   ``dv/mutants/mutants.tsv`` (``doc/mutants.rst``) on the cores that are
   free. It takes its baselines from the simulator runs of the test stage
   (``--baselines build/test``), so no catching test runs twice, and it reads
   its job count from ``build/ci-mutant-jobs``, which CI raises as coverage
   and the checks end. Each equivalence job runs on four of these jobs
   (``MUTANT_EQY_JOBS=4``), so that the largest, m30, does not end the stage
   long after the simulator rows.

The test stage runs the 50 top-level rows that name both simulators in
Verilator only (``--top-once verilator``). Their simulator runs would add
about 8,500 s of processor time, measured as 113 s of wall time a run at
about 1.5 cores in a local run of the whole stage, and they kept that local
run past 100 minutes. ``make test`` and ``make regress`` still run those rows
in both simulators, and every unit row that names both runs in both in CI as
well.

The mutants do not start beside the test stage. A mutant run of a top-level
row takes one to five minutes of processor time, and it stretches past
any sensible wall-clock limit when it only gets what a full machine leaves
over. A run stopped at its limit is undecided and fails the step, so the
mutants wait for free cores.

The output of lint, elab, formal and mutants is printed once they end,
followed by the build time of every Verilator model, the runner's summary,
the coverage figures, the mutant counts, a table of the wall time and the
processor time (user and system, summed over all processes) of every stage,
the total and the peak size of ``build/``, which is sampled every 20 seconds.
The run then repeats what failed or is known to fail, so that the end of its
output names it: the ``FAILED`` and known-failure lines of the test stage,
every failed lint or elaboration check, every failed or known-failing proof,
the failures of the coverage step, and every mutant that was not killed,
proved or listed as a known survivor, with its result and reason. The last
lines name the failed steps and repeat the runner's closing line
``N passed, N failed``. A stage fails CI when it exits with an error or writes
no status, and a missing tool stops CI before any stage starts.

The processor time of each stage, user and system summed over its
processes, was measured on this tree on an eight-core machine of the kind
that CI runs on, while other work kept its load average between 30 and 60. The processor
times are therefore a little high and the wall times far too high, and only
the processor times are given.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Stage
     - Processor time
     - How it was measured
   * - lint
     - 299 s
     - ``/usr/bin/time`` around each of the four commands of ``make lint``:
       Verilator 146 s for the default build and 136 s for the minimum
       build, slang 9 s and 8 s.
   * - elab
     - 17 s
     - ``/usr/bin/time`` around the elaboration check of each build
       (8 s and 9 s).
   * - formal
     - 687 s
     - The figure that ``make formal`` prints, one proof at a time. The
       longest proof is ``dll_replay`` (368 s).
   * - mutants
     - 3,485 s
     - ``/usr/bin/time`` around ``make mutants MUTANT_JOBS=2`` (the script
       itself) over the whole table, with its 16 baselines run by the script. The baselines took about a
       quarter of the wall time, and CI takes them from the test stage. m30
       was stopped at the old limit of 1,200 s in that run, and proved in
       556 s of processor time on its own.
   * - test
     - not measured
     - The whole test stage was not run on this tree. The runner now prints
       its processor time (``Processor time of the runs`` and ``of the
       Verilator model builds``). One simulator batch of four top-level rows
       (``top_link_errors``, ``top_bif_2x8``, ``top_enum`` and
       ``top_x16_basic``, seed 1) took 472 s, or 118 s a row with its share
       of the compile. The last CI run, on an earlier tree, summed 21,848 s of
       run wall time and built the top level in 1,496 s of wall time.
   * - coverage
     - not measured
     - It merges the coverage files of the test stage, which were not
       written on this tree.

Lint, elab and formal together need about 1,000 s of processor time, so on
their two cores they end within the first ten minutes of the test stage,
whose length sets the length of the run.

Only the default build of the top level is built in Verilator in CI, because
the 45 rows of the minimum build and 84 of the 144 rows of the default build
are marked ``sim`` in their suites. Each of those rows would add a Verilator
run of one to several minutes to the test step, and the minimum build would
add a second large Verilator build. ``make coverage COVERAGE_ARGS=--all`` runs all of them in
Verilator.

Coverage
========

``make coverage`` runs ``dv/coverage/run_coverage.sh``. In CI it is given
``--from build/test`` and only collects the coverage file of every Verilator
run of the test step, which ``dv/run_tests.sh --coverage`` wrote into
``build/test/coverage``. A run that passed and wrote no file fails the step,
and a failed run without a file is named and left to the test step. Run on
its own, the script runs the rows of
``dv/suites/top*.tsv`` that CI runs in Verilator and the unit suites
(``dll``, ``ing``, ``voq``, ``lib``, ``unit_reset`` and ``formal_sim``) at
their first seed in Verilator, with line, branch and covergroup coverage
(``--coverage-line --coverage-user``). Toggle coverage is not collected,
because the requirement is stated for lines and branches and toggles of the
wide data paths would enlarge the top-level model that is already the slowest
build. The script merges the coverage files of all runs with
``verilator_coverage``, writes the annotated sources to
``build/coverage/annotated`` and prints a summary to
``build/coverage/summary.txt``. For every unit under the target,
``build/coverage/missed.txt`` lists the unreached lines or the lines of the
untaken branches, file by file. ``COVERAGE_ARGS`` passes ``-j``, ``-k``,
``--seeds all`` and ``--all`` to the script, for example
``make coverage COVERAGE_ARGS="-j 4"``. With ``--all`` the rows that run in
the simulator only in CI run in Verilator as well, which adds a Verilator
build of the minimum build and many long runs.

The Verilator models are kept in ``build/models`` (``MODEL_CACHE``) between
runs. ``dv/build_model.sh`` reuses a model only when its options, its file
lists and every source that its last build read (as listed in Verilator's
dependency file) hash to the same stamp, so you can run the target again
after a change to the summary or the suites without the top-level build. A
model one of whose inputs changed while it was built is not stored, because
it may not hold the change.

The summary has two parts:

- Lines and branches per RTL unit, that is per folder under ``rtl/`` (the
  package counts as ``package``), against the target of 90%. A point counts
  once over all instances of its module, and it is covered when any instance
  reaches it. No line or branch is excluded.
- Every coverpoint and cross of ``dv/tb/kus_tb_cov.svh`` with its bins hit
  and the names of the bins missed. The bins come from Verilator's coverage
  file, because the simulator counts no coverage and Verilator's
  ``get_coverage()`` returns 0. Ignore and illegal bins are not counted.

The tests of ``dv/suites/top_cov.tsv`` were written from the specification
to reach what the other suites leave out, with their expected values from the
register map, the routing rules, the reference model and the partners'
counters:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Row
     - What it checks
   * - ``top_cov_regs``
     - Every register of ``doc/registers.rst`` at its reset value, every RW
       field with all ones, zeros, a pattern and each byte strobe alone, RO
       registers and fields against writes, 47 unmapped or misaligned
       addresses, and then the registers that hardware sets: BAD_TLP and
       NAK_SENT after a bad LCRC from the partners of ports 0, 1 and 5, replays
       by REPLAY_TIMER and by a Nak on the same ports against the partner's
       monitor, REPLAY_TIMEOUT, NAK_RCVD, the out-of-range Ack and Nak log with
       OVERFLOW and its W1C bits, ACKNAK_RANGE and DL_PROTOCOL, UR, the
       W1C strobes, ``o_irq`` from each interrupt source, the counter clear,
       a software containment of a present and an absent port with its event
       and release, every refusal rule of a stack apply, and an apply of a
       split at the limits with the credits that the port then offers.
   * - ``top_cov_route``
     - Memory requests that no bridge claims from port 0 and from a downstream
       port, a downstream port's own window, MRdLk, Memory Space, I/O Space and
       Bus Master Enable cleared in a downstream bridge and in bridge 0, I/O
       routing to a port and peer to peer, unclaimed I/O, Type 1 requests
       beyond bridge 0, to an absent port's bus and to Device Number 1
       without ARI, Type 0 to a function other than 0, unexpected completions
       from port 0 and from a downstream port, ID-routed and local vendor
       messages, and Translation Blocking with ``GLOBAL_CTRL.ACS_EN`` set,
       cleared and set again.
   * - ``top_cov_traffic_4x4``, ``top_cov_traffic_2x8``
     - Every TLP kind of ``cg_tlp`` and every payload size bin in both
       directions of every present downstream port, broadcasts from the host,
       a replay by REPLAY_TIMER and a replay after a partner's Nak on every
       port, and every credit class exhausted and refilled on both sides (a
       stalled host link, and a partner that offers 4 headers and 64 data
       credits and returns them late). For the Nak, the retrain is asked for
       once the partner's PHY is inside a 512-byte write from the switch, so
       the partner receives that frame with a bad LCRC. The partner of port 3
       takes no part in DL_Feature, so the switch must leave DL_Feature when
       its InitFC1 arrives. The host rewrites each block of port 7 while its
       read may still wait for the partner's two non-posted credits, and a
       posted write may pass that read, so each read must return its bytes as
       they were at its issue or after one of the later writes to them.
   * - ``top_cov_hp_4x4``
     - Containment of port 2 and of port 8 by each trigger in turn (software,
       surprise down, presence detect lost and an uncorrectable error), each
       with its reason, event, release and the traffic of a peer, sampled in
       ``cg_contain`` only when that containment went as specified.
   * - ``top_cov_v_*``
     - The hot-plug, containment, surprise-down, ACS, upstream DL_Down, stack
       reset, hot reset, link error and enumeration tests of the other suites,
       run in Verilator so that their lines and branches count. Their
       simulator rows stay in their own suites.

Of these rows, ``top_cov_regs`` and ``top_cov_route`` have been run in the
simulator, each before its last correction, and ``top_cov_regs`` is listed in
``dv/known_failures.txt``. ``top_cov_x_x16_basic`` passes in the simulator
from X. The other rows have passed Verilator lint in both builds but have not
been run yet, so their verdicts and the coverage they add are not known.

No line, branch or bin is excluded. The ARI Forwarding case of a Type 1
request to a Device Number other than 0 is not tested, because the card model
reports every configuration request for a device other than 0 as a fault of
the Device Number check.

The target fails with exit status 1 when a run fails, cannot be built or
writes no coverage file, when the merge or the annotation fails, when the
coverage file holds a line that the summary cannot parse, or when a
coverpoint or cross of the source has no bins in the file. A failing test
still ends with ``$finish`` and writes its coverage file, and a row listed in
``dv/known_failures.txt`` does not fail the target. A run stopped at its time
limit or by a crash writes none, so its coverage is lost and the target fails.
The wall-clock limit of every Verilator row is doubled in the test step and
tripled when the script runs the rows itself (``COVERAGE_TIMEOUT_SCALE``),
because the instrumented models run slower.

A unit figure under 90% or a coverpoint or cross with bins missed is a gap.
``dv/coverage/known_gaps.txt`` lists the known gaps, one a line, as
``UNIT:lines``, ``UNIT:branches`` or ``GROUP.ITEM`` with the reason, in the
way that ``dv/known_failures.txt`` lists known failing tests. The summary
prints every unit and every coverpoint with its figure, marks each gap as
known or not, repeats each known gap with its reason at the end, and names
any listed gap that is now met so that its line can be removed. The target
then ends with status 0 when every gap is known, so that a known gap is
reported on every run without failing CI, and with status 3 when a gap is not
in the list. Each known gap is also a line in the README's known issues.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Test
     - What it does and checks
     - Requirement or review case
   * - ``reset_apb``
     - Reset values of the register map, an APB read whose access phase is
       the first cycle after reset, byte strobes, PSLVERR on unmapped and
       misaligned addresses, writes to read-only registers, and during reset:
       PREADY low, no PHY request, slot power off, no transmit beat.
     - Resets, register map
   * - ``rx_fifo_lost``
     - Forces the receive FIFO overflow pulse of ports 0, 1, 6 and 8 for a
       known number of cycles and reads every ``PORTp_RX_FIFO_LOST``, which
       must equal those counts, then counts on, ignores a write and reads 0
       after ``CNT_CLEAR``. The pulse is forced because a partner that keeps
       to the credits cannot overflow the FIFO and the partner model has no
       way to exceed them. No test makes the FIFO itself lose a row. Runs in
       the simulator only.
     - Register map
   * - ``enum``
     - Reads every bridge's IDs, class, header type and capabilities,
       expects UR for absent bridges, other functions and devices 8 to 31,
       programs buses and windows and reads them back, reads each card
       through Type 1 to Type 0 conversion, then probes devices 1 to 31 below
       each downstream port: every probe must complete with UR and none may
       reach the card.
     - Configuration space, DR-13
   * - ``x16_basic``
     - Posted writes of 1 to 128 DW and read-back in both directions between
       port 0 and port 1 (stack 1 at x16), then random reads and writes both
       ways. Every write once, every read correct, credits back at idle,
       and every ``PORTp_RX_FIFO_LOST`` reads 0.
     - Requirement 1
   * - ``multi_port``
     - Random traffic between the host, port 1 (NVMe) and port 5 (GPU)
       including GPU-to-NVMe peer-to-peer and 64-bit prefetchable windows.
       The GPU partner advertises infinite completion credits.
     - Requirements 1 and 3
   * - ``backpressure``
     - Transmit ready low 45% to 75% of the time on every port, four
       posted and completion headers and 64 data credits at every partner,
       releases delayed up to 300 cycles, Scaled FC on or off at random.
     - Requirement 2, backpressure
   * - ``link_errors``
     - Random traffic with 4% corrupted LCRCs, 2% dropped TLPs, 20% dropped
       Acks and UpdateFCs, 2% nullified copies and four retrains that hit
       packets in flight in both directions. Data must still arrive exactly
       once, and the switch must Nak. ``+faults=LIST`` picks a subset.
     - Requirement 2, acceptance fault list
   * - ``reset_mid``
     - Global reset in mid-traffic with port 0's PHY kept in L0, an APB read
       and a TLP on port 0 in the first cycle after reset (the TLP must be
       discarded), then retraining, enumeration and traffic again. Rows
       ``top_reset_mid`` and ``top_min_reset_mid`` run both builds.
     - Resets
   * - ``reset_stack_mid``
     - Stack reset alone in mid-traffic (``+stack=1`` or ``+stack=2``). The
       host exchanges reads and writes with port 1 and port 5, which also
       read and write host memory, when x16 is applied again to the stack.
       While ``o_phy_rst_n`` of the stack is low, every transmit segment of
       its ports must be invalid, and a TLP frame is driven onto its port's
       receive stream, which must reach no port. The reset must last 16
       cycles. An APB read of ``ID`` has its access phase in the first cycle
       after the reset and must complete there with the ID value, and a host
       read to the stack's port starts on port 0's stream in that cycle and
       must end in UR. Port 0 and the other stack's port must stay in
       DL_Active and exchange traffic throughout. The stack then trains
       again, is programmed and takes traffic, with credits back at idle.
       Rows ``top_reset_stack1``, ``top_reset_stack2`` and their ``top_min``
       twins.
     - Resets
   * - ``hotplug_msi``
     - With host traffic running, bridge 1's Slot Status is cleared and
       Hot-Plug Interrupt Enable and Attention Button Pressed Enable are set.
       A button press must send one MSI, a second press with the status bit
       still set none, a press after the bit is cleared one more, and a press
       while MSI Enable is clear none, then or later. The host counts the
       MSIs and the scoreboard matches each against the model's prediction.
       Both builds.
     - MSI capability, slot events
   * - ``error_msg``
     - A host read outside every window must end in UR without a message.
       With Non-Fatal and Unsupported Request Reporting Enable set in bridge
       0, the next one must also send one ERR_NONFATAL from bridge 0. With
       both set in bridge 1, a read from port 1 inside its own window must
       end in UR without a message until bridge 0's SERR# Enable is set, and
       with one after. Both builds.
     - Errors
   * - ``err_msg_order``
     - With SERR# Enable set in bridges 0 and 1 and the host holding its
       posted credits, port 1 sends more writes to the host than the credits
       cover, then ERR_NONFATAL, then more writes. After the release every
       earlier write must reach the host ahead of the message, which arrives
       once. Received System Error of bridge 1 must be set, and an ERR_FATAL
       sent after SERR# Enable of bridge 1 is cleared must be discarded. Both
       builds.
     - Errors, ordering
   * - ``bif_timeout_ur``
     - ``BIF_DRAIN_LIMIT`` is set to 3 units. Port 5 stops taking transmit
       beats and keeps its link up through a link disable, and the host sends
       48 reads to it. Stack 2 is then applied in x16. ``STACK2_STATUS.TIMEOUT``
       must be set and port 5 must not go down before the limit. Within 4,096
       cycles of the port going down, every read that port 5's data link layer
       had not taken must end in UR, none may reach the card unseen by the
       handover probe, and at least one must end in UR. Port 5 then takes host
       traffic both ways, with credits back at idle.
     - Re-bifurcation, flush
   * - ``id_msg_absent``
     - The host sends Vendor_Defined Type 1 messages with ID routing to
       bridge 1, to bridge 0, to devices 9 and 31 of the internal bus, to
       function 2 of bridge 1, to device 2 (no bridge in x16) and to function
       5 of bridge 0. Unsupported Request Detected of bridge 0 must be set
       after each message for a missing function and stay clear after the
       others, no downstream port may receive any of them and the host may
       receive no completion.
     - Messages, errors
   * - ``absent_device``
     - With Non-Fatal and Unsupported Request Reporting Enable set in bridge
       0, the host reads and writes offset 0x018 of every function of the
       internal bus that has no bridge, in x16, in 4x4 and back in x16. Each
       access must end in UR, Unsupported Request Detected of bridge 0 must
       stay clear, no error message may reach the host, and the bus numbers
       of the bridges that exist must not change. Data Link Feature Status
       of every bridge must show the partner's Scaled FC bit, also after a
       relink that changes it and after a link loss. Both builds.
     - Configuration space
   * - ``linkup_first_tlps``
     - Port 1's card is removed for 3,000 cycles and returns. In the cycle
       its partner reaches DL_Active it sends a read and a write to the host
       and a configuration read, and the host sends reads to port 1 every
       other cycle until 200 cycles after the switch's DL_Up. The card's read
       must complete, its write arrive and its configuration read end in UR.
       Routing must open the port within 36 cycles of DL_Up, and every host
       read that starts on the host link from then on must be forwarded.
       Rows ``top_linkup_first_tlps`` and ``top_min_linkup_first_tlps``.
     - Flush, hot-plug
   * - ``link_malformed``
     - With Fatal Error Reporting Enable set in bridge 1 and SERR# Enable
       in bridge 0, port 1 sends a write that crosses a 4 KB boundary amid
       host and port 1 traffic. The test reports it to the model with
       ``link_error``, so the scoreboard requires one ERR_FATAL from bridge
       1 at port 0, and ``MALFORMED`` must be set in ``PORT1_ERR_STATUS``.
     - Errors
   * - ``random_mix``
     - Scenario-driven traffic: the host, port 1 and port 5 each draw their
       own mix from ``kus_tb_scenario`` and send 300 requests to the other
       two. Two seeds.
     - Requirements 1 and 3
   * - ``x16_basic`` (suite row ``top_random_start``)
     - The basic test on two more seeds, from random initial state.
     - Random initial state
   * - ``latency``
     - Eight unloaded 64-byte memory reads from port 0 to port 1, each
       measured from its first segment on the port 0 receive stream to its
       first segment accepted on the port 1 transmit stream. Prints
       ``LATENCY read64 = N cycles (target 48)`` with the worst sample and
       fails above 48.
     - Latency target
   * - ``utilization``
     - Saturating random writes of 1 to 128 DW from every present port to the
       others, all stacks at x16. After 3,000 cycles of warm-up it counts,
       for 20,000 cycles, the segments carrying TLP or DLLP bytes over the
       segment slots of the cycles in which the PHY was ready, per egress
       port, and prints each port, the TLP-only share and the worst port.
       Fails below 90%.
     - Utilization target
   * - ``utilization_mix``
     - The traffic mix of a tray, all stacks at x16, every link paced by the
       PHY model at its line rate. Every present port sends to every other
       present port, as many requests as its partner's queue and credits
       take. A request is a memory read with probability 1/4 and a memory
       write otherwise, and its length is drawn uniformly from 1 to 128 DW
       (4 to 512 bytes). TD is clear. Each requester keeps up to 512 reads
       open with 10-bit tags. The host answers a read with completions that
       end at multiples of its 64-byte Read Completion Boundary, the
       endpoints at multiples of 128 bytes, and the endpoints' partners
       advertise infinite completion credits. Requests are drawn in bursts
       of 1 to 8 to consecutive 512-byte blocks of one target, each burst
       all reads or all writes, reads in blocks 0 to 63 of the slice and
       writes in blocks 64 to 127. After 3,000 cycles of warm-up it counts
       segments as ``utilization`` does for 20,000 cycles and prints
       ``UTILIZATION_MIX egress = N% (target 90%)`` with every port, and per
       port the lost segments: DLLP segments, idle segments of partly used
       beats, and empty ready beats, with the share of those in which the
       partner offered less than one maximum TLP of some class. It fails
       below 90% at any port, on data errors, missing or unexpected TLPs,
       credits not back at idle, and when a port completed no read with a
       tag of 256 or more or sent no split completion. The mix is fixed here
       and is not changed on results.
     - Utilization target
   * - ``utilization_mix_floor``
     - The stimulus and checks of ``utilization_mix``, with the worst port
       held to the figure that ``+util_floor=PERCENT`` gives instead of every
       port to 90%. Row ``top_utilization_mix_floor`` gives 77.3%, the worst
       port that ``top_utilization_mix`` measured on an earlier tree (seed 1,
       simulator), so the row guards against a further loss and does not
       stand for the requirement's target. The figure is compared at its
       printed precision of 0.1%, and the test fails when the plusarg is
       missing. It prints ``UTILIZATION_MIX egress = N% (floor F%, measured
       on an earlier tree)``. The row runs in the simulator alone, because
       the floor is a simulator figure and Verilator draws a different
       stimulus from the same seed.
     - Utilization, non-regression
   * - ``utilization_rw``
     - Memory reads and writes between the host, port 1 and port 5 in the
       default build, both stacks at Gen5 x16. Each source keeps its
       partner's queue full, so it sends as fast as the switch's credits
       allow, to one of the other two ports. A request is a read with
       probability 1/4 and a write otherwise, 1 to 128 DW drawn uniformly
       inside a 512-byte block, in bursts of 1 to 8 as in
       ``utilization_mix``, and half the bursts to an endpoint use its
       prefetchable window. Requesters use 10-bit tags with up to 1,024 reads
       open. Every partner advertises 250 posted headers (248 at the scale
       factor of 4), 4,000 posted data credits, 120 non-posted headers and
       data credits and infinite completion credits. It releases a TLP's
       credits so that their UpdateFC leaves 30 cycles after it took the
       TLP, sends an Ack 20 cycles after a TLP, and answers each read at once
       with completions split at its 64-byte Read Completion Boundary. After
       1,500 cycles of warm-up the test counts segments as ``utilization``
       does for 20,000 cycles, reports every 5,000 cycles, and prints each
       port and ``UTILIZATION_RW egress = N% (target 90%)``. It fails below
       90% at the worst of ports 0, 1 and 5, when a requester waited for an
       open read, when a partner's offer differs from the one set, on data
       errors, missing or unexpected TLPs, and when credits are not back at
       idle. Row ``top_utilization_rw`` has seeds 1 to 4.
     - Utilization target
   * - ``l1``
     - Enables ASPM L1 in bridge 5, lets the card on port 5 request it until
       the switch answers PM_Request_Ack and takes the link to L1, then sends
       host writes and reads to the card, which must wake the link and
       arrive. Default build only.
     - ASPM L1
   * - ``dr1``
     - Every TLP with TD set: port 1 holds 256 64-byte completions for host
       reads, port 0's transmit ready is held low, and port 1 then spends
       every credit at once (the completions, 256 128-byte writes, 64 one-DW
       I/O writes). After the egress is released all data must arrive
       correct.
     - DR-1
   * - ``dr2``
     - Four one-segment writes in one beat on port 0 with the first LCRC
       corrupted, four times. The switch must Nak, set ``BAD_TLP``, and
       deliver all sixteen writes once and in order, with credits back at
       idle.
     - DR-2
   * - ``dr14``
     - The host offers one posted header, which a write from port 1 keeps
       busy. Port 1 then sends a posted write and an IDO completion with its
       own ID as Completer ID. The completion must not reach the host before
       the write.
     - DR-14
   * - ``dr15``
     - Saturating random reads and writes between all present ports, credits
       back to their InitFC values at idle, then port 1's partner stops
       releasing credits and the host sends exactly as many writes as the
       partner's advertisement allows. All of them must arrive.
     - DR-15

Reconfiguration in operation
============================

These tests change a port, a stack, a window or a link's replay state while
traffic runs. The surprise-down, re-bifurcation and retrain tests compare the
bytes the switch sends on an undisturbed path during the change with the bytes
it sends on that path in an undisturbed window of the same length and the same
offered load, and print ``DISTURBANCE name = N%`` against the 90% target. The
PHY model's Recovery takes 48 cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - What it does and checks
     - Covers
   * - ``surprise_down``
     - Host reads and writes go to ports 1 and 5 while port 5 writes and
       reads host memory, and port 1's transmit ready is held at 15% so that
       its queues and egress FIFO fill. The card on port 1 is pulled
       (presence falls and the link drops). The testbench probes the egress
       FIFO of port 1 and records every request that ``kus_dll_tx`` takes
       from it. Such a request counts as sent: it may end with a completion
       from the card if the card had received it, or stay unanswered for its
       requester's completion timeout, and it must not get UR. Every other
       host request open toward port 1 must end with UR within 4,096 cycles
       of DL_Down, and at least one must. Later host reads to the removed
       card must get UR. Port 0 to port 5 is measured over 4,096
       cycles before and after DL_Down. A new card is then inserted, and it
       must receive nothing but TLPs issued after its insertion. The row
       ``top_surprise_down_contain`` runs the same case with
       ``CONTAIN_CTRL.PRESENCE_EN`` set for port 1, checks
       ``CONTAIN_STATUS`` and ``CONTAIN_REASON`` (presence lost), that the
       link stays down while contained, and releases the port through
       ``CONTAIN_RELEASE``.
     - DR-7, R2-4
   * - ``rebifurcate``
     - With traffic between ports 0 and 1, stack 2 is set to 4x4 through
       ``STACK2_CTRL`` (mode written first, then ``APPLY``), ``BUSY`` must
       clear with ``ACC_MODE`` and ``CUR_MODE`` equal to the mode, and the
       four x4 links train and are enumerated (Link Status width x4). Port 0
       to port 1 is measured from the apply to the end of enumeration and
       over an equal window after it. Port 6 (x4) then takes 16 writes and
       reads. The stack goes to 2x8 in the same way, measured again, and
       port 7 (x8) takes 16 writes and reads.
     - Requirements, reconfiguration
   * - ``retrain_width``
     - Port 1 retrains to x8 and back to x16 with PL_LinkUp held, while the
       host writes to port 5 (measured) and port 1 writes to the host. Then
       port 5 drops its link and returns while the host writes to port 1
       (measured). Port 5's offered credits at idle must lie between its
       relink InitFC and its share before the drop.
     - Requirements, reconfiguration
   * - ``rollover_mid_replay``
     - ``REPLAY_TIMER`` is set to 150 cycles, shorter than one replay of 48
       512-byte writes to port 1, whose partner then sends no Acks. The
       switch must request retraining, set ``REPLAY_ROLLOVER`` and
       ``REPLAY_TIMEOUT``, count at least four replays, replay all 48 TLPs
       once the link is back, and deliver each write once and in order.
     - Corner case
   * - ``window_rewrite``
     - Port 1's partner stops releasing credits. The host spends them, then
       queues 16 writes to the upper half of port 1's memory window and
       shrinks the window to its lower half. After the configuration
       completion it writes 4 times to each half. Once credits return, the
       16 queued writes must reach port 1 and the 4 later writes to the
       upper half must never arrive.
     - Corner case

The figures below come from the simulator with seed 1 on the default build,
through ``make test TEST_ARGS="--sim sim -k NAME dv/suites/top.tsv"`` with the
row name as NAME. The offered load is the share of the source's link rate that
its partner sent to the switch during the undisturbed window.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Figure
     - Target
     - Measured
     - Row
   * - Other paths during surprise down, containment on
     - 90%
     - 161.4%
     - ``top_surprise_down_contain``
   * - Other paths during surprise down, containment off
     - 90%
     - 174.0%
     - ``top_surprise_down``
   * - UR after DL_Down, last of the queued requests
     - 4,096 cycles
     - 89 (13 requests), 93 (13 requests)
     - ``top_surprise_down_contain``, ``top_surprise_down``
   * - Port 0 to port 1 during the change to 4x4 (11,046 cycles, host offering
       18.3% of its link)
     - 90%
     - 98.1%
     - ``top_rebifurcate``
   * - Port 0 to port 1 during the change back to 2x8 (5,532 cycles, host
       offering 18.0% of its link)
     - 90%
     - 98.3%
     - ``top_rebifurcate``
   * - Port 0 to port 5 while port 1 retrains to x8 and back (host offering
       18.6%, port 1 37.3%)
     - 90%
     - 101.7%
     - ``top_retrain_width``
   * - Port 0 to port 1 while port 5 drops its link and returns (host
       offering 18.8%, port 5 38.0%)
     - 90%
     - 97.6%
     - ``top_retrain_width``

The throughput on the measured path rises during a surprise down because the
host's traffic to the removed card stops competing for its link. The offered
loads are low because the sources wait for switch credits, as in the
utilization test.

The surprise down figures are of the tree with port 1's transmit ready held
at 15%. The other rows were not run again since their figures were taken.

Three points are left open by the specification. A single write of
``BIF_MODE`` and ``APPLY`` to ``STACKn_CTRL`` applies the mode held before
the write, which is why the test writes the mode first. A port that relinks
with TLPs still buffered chooses its InitFC scale from the reduced value, so
its offer can only grow back to 127 headers and 2,047 data credits (port 5
offers P 127/2047 at idle after an InitFC of 29/780, against 320/2048 before).
With containment on presence loss, ``SURPRISE_DOWN`` is set as well.

Disturbance at line rate
========================

``disturb_line`` measures the same share with every source at its line rate.
The host writes 512-byte TLPs in turn to the ports of the measured stack, each
of those ports writes 512-byte TLPs to the host, and every port of the
disturbed stack writes 512-byte TLPs to the host as well. With
``+host_victim=1`` the host also writes to the ports of the disturbed stack,
in turn with the others, until the disturbance starts (throughout for
``retrain``), and its writes still on their way there may then be discarded.
Each source keeps its partner's transmit queue full, as in the throughput
runs. The host also
keeps up to eight 64-byte reads open toward the disturbed stack. After 1,000
cycles of warm-up the test measures an undisturbed window of 1,500 cycles. It
then disturbs the stack named by ``+stack`` and measures from the start of the
disturbance until the stack is back, or for 1,500 cycles if that is longer.
Two paths are compared by their bytes per cycle: the bytes the switch sends on
the ports of the measured stack (host to stack) and the write payload the host
receives from them (stack to host). Each prints ``DISTURBANCE`` and fails
below 90%.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - ``+event``
     - Disturbance
   * - ``retrain``
     - The first port of the disturbed stack retrains to half its width and
       back with PL_LinkUp held. Its writes to the host continue.
   * - ``drop``
     - The first port of the disturbed stack drops its link and relinks. Its
       source stops, and every read open toward it must end in UR within
       4,096 cycles of DL_Down or complete from the card, as in
       ``surprise_port``.
   * - ``pull``
     - As ``drop``, with the card removed (presence falls) and inserted again
       600 cycles after DL_Down.
   * - ``contain``
     - As ``drop``, with the port contained by ``CONTAIN_TRIGGER`` and
       released through ``CONTAIN_RELEASE`` 600 cycles after DL_Down.
   * - ``rebif``
     - The disturbed stack is applied the mode of ``+to``. Its sources stop
       at the apply, and the reads open toward it may end in UR. Afterwards
       every port of the new mode is programmed and takes 8 writes of 64
       bytes, each read back.

After the drain, the disturbed port takes 8 host writes with read-back, and
the credits offered at idle are checked. The stack-to-host path shares port
0's egress with the writes of the disturbed stack, so its share rises above
100% when those stop. The host-to-stack path shares only the host's ingress
and the crossbar with the disturbed stack.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Row
     - Modes and disturbance
   * - ``top_disturb_retrain``
     - x16, x16. Port 1 retrains to x8 and back.
   * - ``top_disturb_drop``
     - x16, x16. Port 1 drops its link.
   * - ``top_disturb_pull``, ``top_min_disturb_pull``
     - x16, x16. The card on port 1 is pulled and inserted again.
   * - ``top_disturb_contain``
     - x16, x16. Port 1 is contained by software and released.
   * - ``top_disturb_rebif``, ``top_min_disturb_rebif``
     - x16, x16. Stack 1 goes to 4x4 while stack 2 carries traffic.
   * - ``top_disturb_rebif_x8``
     - 2x8, x16. Stack 2 goes to 4x4 while both x8 ports of stack 1 carry
       traffic.
   * - ``top_disturb_pull_host``, ``top_disturb_rebif_host``,
       ``top_disturb_retrain_host``
     - x16, x16. As ``top_disturb_pull``, ``top_disturb_rebif`` and
       ``top_disturb_retrain`` with ``+host_victim=1``, so the host's link
       is shared between port 1 and port 5 in the undisturbed window.

The figures below come from the simulator with seed 1, through ``make test
TEST_ARGS="--sim sim -k ROW dv/suites/top_audit.tsv"``. In the undisturbed
window the host sent 99.8% (100.0% in 2x8) of its line rate, and the measured
x16 port used 91.0% of its transmit segments.

.. list-table::
   :header-rows: 1
   :widths: 40 12 22 26

   * - Figure
     - Target
     - Measured
     - Row
   * - Host to stack 2 while port 1 retrains to x8 and back
     - 90%
     - 100.7%
     - ``top_disturb_retrain``
   * - Stack 2 to host while port 1 retrains
     - 90%
     - 118.7%
     - ``top_disturb_retrain``
   * - Host to stack 2, stack 2 to host while port 1 drops its link
       (back after 86 cycles)
     - 90%
     - 100.7%, 168.3%
     - ``top_disturb_drop``
   * - Host to stack 2, stack 2 to host while the card on port 1 is pulled
       and inserted (back after 729 cycles)
     - 90%
     - 100.7%, 168.3%
     - ``top_disturb_pull``
   * - Host to stack 2, stack 2 to host while port 1 is contained and
       released (back after 671 cycles)
     - 90%
     - 100.7%, 167.6%
     - ``top_disturb_contain``
   * - UR after DL_Down for the reads open toward port 1
     - 4,096 cycles
     - 408 (drop, pull), 455 (contain), 1 UR among the 8 reads open at
       DL_Down each time
     - ``top_disturb_drop``, ``top_disturb_pull``, ``top_disturb_contain``
   * - Host to stack 2, stack 2 to host while stack 1 goes to 4x4 (links
       active 671 cycles after the apply)
     - 90%
     - 100.7%, 167.6%
     - ``top_disturb_rebif``
   * - Host to stack 1, stack 1 to host in 2x8 while stack 2 goes to 4x4
       (links active 1,096 cycles after the apply)
     - 90%
     - 100.4%, 124.9%
     - ``top_disturb_rebif_x8``

With ``+host_victim=1`` the host's writes to port 5 nearly double once port 1
is pulled (194.0%, ``top_disturb_pull_host``) or stack 1 is re-bifurcated
(194.1%, ``top_disturb_rebif_host``), and port 5's writes to the host keep
163.0% and 161.6%. While port 1 retrains (``top_disturb_retrain_host``) the
host's writes to port 5 keep 100.7%, but port 5's writes to the host keep
89.7%, under the target: its partner sent 43.8% of its line rate during the
retrain against 50.6% before. The row is listed in ``dv/known_failures.txt``.

The minimum-build rows ``top_min_disturb_pull`` and ``top_min_disturb_rebif``
gave the same figures as their default-build twins, to the tenth of a
percent. In every case but ``retrain`` the disturbed port's source stops when
the disturbance starts, so the measured paths see the same offered load
whatever happens to that port, and equal figures show that its removal,
containment or re-bifurcation took nothing from them.

In ``top_disturb_rebif_x8`` the host writes to ports 1 and 3 in turn, and
port 3 used 75.2% and 75.8% of its transmit segments in the two windows,
against 96.4% and 98.3% at port 1, although each receives half of the host's
x16 traffic.

Slots and resets
================

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Test
     - What it does and checks
     - Covers
   * - ``empty_slot``
     - The slot of ``+port`` holds no card from reset on (``i_hp_present``
       low), in the modes of ``+modes``. Its slot power must be on with
       PERST# high, its link down, Presence Detect State and Data Link Layer
       Link Active clear. Its bridge is programmed, and four reads from the
       host and four from a peer to its window must end in UR. With host and
       peer traffic running a card is inserted: Presence Detect Changed and
       Presence Detect State must be set, the link must reach DL_Active
       within 4,000 cycles with Data Link Layer State Changed set. The host,
       the peer and the new card then each send 150 random requests to the
       other two. Rows ``top_empty_slot`` (port 5, x16),
       ``top_empty_slot_x4`` (port 3 in 4x4) and ``top_min_empty_slot``.
     - Hot-plug, card insertion
   * - ``hot_reset_mid``
     - ``L1_IDLE``, ``FC_INIT_PERIOD`` and ``CONTAIN_CTRL`` (the
       uncorrectable-error trigger of every port) are written, the last
       present port is contained by software, and the host and the other
       ports exchange random traffic. Port 0's PHY then reports hot reset
       (``i_pl_hot_reset[0]``) for 40 cycles (``+hold=N`` changes it). An
       APB read 8 cycles into it must complete in its access cycle with the
       written value. Every downstream port must raise ``o_pl_hot_reset``
       before the host's hot reset ends and hold it until then, for at least
       16 cycles, and an APB read in the first cycle after the last one
       falls must complete at once. ``o_phy_rst_n`` and PERST# of every
       downstream port must stay high from the start of the host's hot reset
       until then. Afterwards every link trains again, the three registers keep
       their values, ``CONTAIN_STATUS`` is 0, both ``STACKn_STATUS`` are
       unchanged, no port has ``SURPRISE_DOWN``, and every bridge has bus
       numbers 0 (bridge 0 also Command 0). The bridges are programmed and
       every port, the released one included, carries traffic. No TLP is
       placed in the first cycle after the reset, because every link is down
       then. Rows ``top_hot_reset_mid`` (2x8, 4x4), ``top_hot_reset_mid_x16``,
       ``top_hot_reset_long`` (x16, 200 cycles) and
       ``top_min_hot_reset_mid``.
     - Resets, containment release
   * - ``sbr_mid``
     - Secondary Bus Reset of the bridge of the first present port while the
       host, that port and a peer exchange random traffic. The port must
       raise ``o_pl_hot_reset`` and its link must stay down while the bit is
       set, its PERST# and ``o_phy_rst_n`` must stay high, an APB read in
       the first cycle after ``o_pl_hot_reset`` falls
       must complete at once, every read open toward the port must end in UR
       within 4,096 cycles of DL_Down or complete from the card, the peer
       must keep receiving, ``SURPRISE_DOWN`` must stay clear, and the card
       must receive nothing sent before the reset. The bridge keeps its bus
       numbers and the card then takes fresh traffic. Secondary Bus Reset of
       bridge 0 follows under traffic from every port: every downstream port
       must raise ``o_pl_hot_reset`` with PERST# and ``o_phy_rst_n`` high
       until every link is back, a downstream bridge must read bus
       numbers 0 while the bit is set, port 0 must stay in DL_Active, every
       downstream link must go down and return, and the writes toward the
       host that the switch had accepted must still arrive. Rows
       ``top_sbr_mid`` (4x4, 2x8) and ``top_min_sbr_mid``.
     - Resets, Secondary Bus Reset

In the ``sbr_mid`` rows the testbench records every request that port's data
link layer takes from its egress FIFO, because a request that reached the
card before the hot reset counts as sent and needs no UR.

Receive path and replay
=======================

These tests run in ``dv/suites/top_rx.tsv`` and drive the DW-packed receive
stream of port 1 at its line rate, with no idle DW between packets. The PHY
model can pad the stream so that chosen TLPs start at a chosen DW of the beat,
and it counts the TLP starts at each DW and the TLP starts of each beat. Every
test also checks that each write arrives once, that each read completes, and
that the credits offered at idle are back at their InitFC values. Each row
runs x16 in the default and the minimum build, and ``rx_null_phase`` and
``rx_min_phase`` run once more with port 1 at x4 (stack 1 in 4x4).
``rx_release_guard`` runs in the default build only, with port 1 at x16, x8
and x4, in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Test
     - What it does and checks
     - Covers
   * - ``rx_ack_loss``
     - Port 1 sends 36-byte writes (a 3-DW header and 16 bytes of data) to
       port 5 back to back while its partner loses every Ack from the switch.
       The partner stops adding writes 200 cycles before its REPLAY_TIMER of
       900 cycles expires. When the replay starts, port 5's transmit ready
       is held low and the partner queues as many writes as its posted
       credits cover, so they follow the replay at once. The partner must
       replay every frame it held, all of them duplicates, and then spend its
       credits. The test expects exactly one replay and no Nak from the
       switch, and prints the receive FIFO peak of port 1 (``RX_FIFO``),
       which must stay within the bound of ``doc/dll.rst``.
     - R3-1
   * - ``rx_nak_loop``
     - The same storm for one REPLAY_TIMER period, with 3% of the new and of
       the replayed frames sent with a damaged LCRC, so that the switch Naks
       again and again and the partner replays from each Nak. The egress
       stall and the credit spend follow as above. At least three Naks are
       required, ``NAK_SENT`` of port 1 must rise by the number of Naks the
       partner received, and the FIFO peak must stay within the bound.
     - R3-1
   * - ``rx_null_phase``
     - Port 1's partner sends every write first nullified and then good with
       the same sequence number, and the PHY model starts the nullified copy
       at DW p of the beat. The payload (1 to 32 DW at x16) is chosen so that
       the good TLP starts at DW q, for every pair p and q of the beat (1,024
       writes at x16, 64 at x4). Every DW must see a nullified start and a
       good TLP right behind one, the writes must arrive in order, and the
       partner must receive no Nak and make no replay.
     - R3-3
   * - ``rx_min_phase``
     - Port 1 sends bursts of 20-byte reads (5-DW frames) to port 5 back to
       back, as many as its non-posted credits allow, the first of burst p at
       DW p of the beat, for every DW. Every DW must see a 5-DW frame start,
       some beat must carry ``(8 * W + 4) / 5`` TLP starts for a slot of
       ``W`` segments (7 at x16, 2 at x4), and the partner must receive no
       Nak and make no replay.
     - R3-4
   * - ``rx_dllp_storm``
     - The host and port 1 exchange random reads and writes, and port 1 also
       writes to and reads from port 5. In four rounds, port 1's partner sends
       nothing but DLLPs for 300 cycles (about 13 per cycle at x16), then
       queues six DLLPs per cycle for 300 cycles with TLPs in the gaps. The
       DLLPs are Acks naming the newest TLP received or repeating the last
       Ack, UpdateFCs of every class with the current credits, a Nak at most
       every 48 cycles when it names a TLP beyond the last Ack or Nak, and
       stale Acks naming the sequence number just before the last Ack or Nak.
       A stale Ack is out of range once the DLLPs ahead of it have been
       processed in order. ``ACKNAK_RANGE`` of port 1 must rise by the number
       of stale Acks, ``NAK_RCVD`` by the number of Naks, and ``REPLAYS``
       must rise. The partner's monitor checks each replay, and its data link
       layer fails the test on any TLP beyond the credits it advertised.
     - Transmit priority, Ack and Nak rules
   * - ``rx_cpl_hold``
     - Port 5's partner advertises 8 completion headers and 256 data credits
       and releases none, and port 5 reads 32 blocks of 512 bytes from port
       1, so that 24 reads stay unanswered with their completions held in the
       switch. For 20,000 cycles port 1 writes to port 5 (the path of the
       held completions) and to the host, and the host writes to port 5 and
       port 1, with 1 to 32 DW each. Every window of 2,000 cycles must
       deliver writes at port 5, the host and port 1, and every write must be
       delivered before the completions are released. Every read then
       completes.
     - Requirement 3
   * - ``rx_release_guard``
     - Port 1's partner keeps its queue full of 36-byte writes to port 5, so
       it spends every posted credit as soon as an UpdateFC returns it. Port
       5's egress is stalled for 1,200 cycles and then ready in 10%, 25%,
       50%, 75% and 100% of cycles for 600 cycles each, and then the
       partner sends writes of 21 DW (104-byte frames) to the running egress
       for 2,000 cycles. Some posted credit must come back while port 1's
       receive FIFO holds data, and the FIFO
       peak must stay within one beat plus 11.32 bytes per posted header
       credit offered plus the 256 bytes the PHY model banks, and within the
       bound of ``doc/dll.rst``. Every write is then delivered once and the
       credits return to their initial values.
     - Receive FIFO bound

The figures below come from the simulator with seed 1 on the default build,
through ``make test TEST_ARGS="--sim sim -k ROW dv/suites/top_rx.tsv"``. The
minimum build gave the same figures in ``top_min_rx_ack_loss``,
``top_min_rx_nak_loop``, ``top_min_rx_null_phase`` and
``top_min_rx_min_phase``. ``RX_RATE`` is
the rate at which the partner sent from the start of the replay (or the end
of the Nak loop) to its last queued write.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Row
     - Figures
   * - ``top_rx_ack_loss``
     - 924 writes sent and 12 Acks lost before the replay, 924 frames
       replayed and 288 new writes behind them at 100.1% of line rate,
       receive FIFO peak 3,816 bytes against a bound of 8,098, one replay,
       no Nak.
   * - ``top_rx_nak_loop``
     - 14 Naks and 14 replays in 900 cycles, 1,157 frames replayed of which
       36 damaged (new or replayed), then 12,012 bytes in 845 cycles (13.5%
       of line rate), ``NAK_SENT`` 14, FIFO peak 3,780 bytes. Before the
       credit-release guard this tree gave 12 Naks, 12,060 bytes in 632
       cycles (18.2%) and a peak of 4,320 bytes.
   * - ``top_rx_release_guard_x16``, ``_x8``, ``_x4``
     - FIFO peaks 3,816, 2,016 and 1,240 bytes, and 1,368, 404 and 238
       posted credits returned while the FIFO held data, of which 0, 324 and
       203 in the 36-byte storm and the rest with 104-byte frames. The x4
       row fails (listed): its peak exceeds one beat plus 80 x 11.32 bytes
       plus the 256 banked bytes (1,194) when the 104-byte frames follow the
       storm. Before the 104-byte phase a copy with the guard input tied low
       gave 4,320, 3,276 and 1,692 bytes and failed.
   * - ``top_rx_null_phase``
     - 1,024 writes behind nullified copies, 32 nullified starts at every DW
       and 31 or 32 good TLPs right behind one at every DW (x4: 64 writes, 7
       or 8 at every DW).
   * - ``top_rx_min_phase``
     - 2,048 reads in 32 bursts, 49 to 131 five-DW starts at every DW, 87
       beats with 7 TLP starts (x4: 128 reads, 16 starts at every DW, 44
       beats with 2 starts).
   * - ``top_rx_dllp_storm``
     - 1,200 cycles of DLLPs alone, 8,576 Acks (5,705 of them repeats), 24
       Naks, 2,865 stale Acks and 11,539 UpdateFCs, ``ACKNAK_RANGE`` 2,865,
       ``NAK_RCVD`` 24, ``REPLAYS`` 23.
   * - ``top_rx_cpl_hold``
     - 24 of 32 reads held for 20,000 cycles, 1,145 to 1,238 writes
       delivered at port 5, 560 to 628 at the host and 554 to 636 at port 1
       in every window of 2,000 cycles, every write delivered 64 cycles after
       the sources stopped.

Data link layer rules
=====================

The rows of ``dv/suites/top_dll.tsv`` check single rules of the data link
layer at the ports and registers, each with the figure or rule of
``doc/interface.rst`` or ``doc/registers.rst`` as the expected value. They run
in the simulator only. Where a rule gives no time, the test states its
allowance for the pipelines and prints it next to the value it measured. The
PHY model and the link partner have these knobs for them, all off by default:
transmit ready paced at the line rate (``tx_paced``), ready kept high in
Recovery (``ready_in_recovery``), DLLPs placed together from DW 0 of one
receive beat (``rx_burst``), a log of the cycle and sequence number of every
TLP frame start on the transmit stream (``log_tx_starts``), TLPs sent beyond
the switch's credits (``credit_overrun``), a partner that sends no InitFC2 and
no UpdateFC for a while after DL_Active (``silent_fc_cycles``), a longer
UpdateFC keepalive (``keepalive_cycles``), a link that stays in L0 and passes
packets for a number of cycles after ``o_pl_link_disable`` rises
(``disable_lag``), an L1 entry that never completes, so the link stays in L0
with ``o_pl_l1_enter`` high (``l1_stall``), a PHY that discards a transmit
frame the port leaves unfinished at DL_Down while its link stays up
(``drop_cut_frames``), a log of every Ack and Nak that the partner sends
(``log_acknaks``), a log of every DLLP on the link in both directions
(``log_dllps``), a partner that sends its first InitFC1 set a number of
cycles after it enters FC_INIT1 and stays there until the set is out
(``init_fc_delay``), and Acks and Naks queued for the next link, each sent a
number of cycles after PL_LinkUp rises on it (``send_on_next_link``). The PHY
model can also hold its transmit ready low up to a given cycle
(``tx_hold_until``, 0 by default). The partner drops the Acks and Naks that a
test injected and that were not yet sent when its link goes down, and those
injected while it is down.

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Test
     - What it does and checks
     - Rows
   * - ``dll_replay_ready``
     - ``REPLAY_TIMER`` is 1,075 and port 1's partner withholds its Acks.
       The host sends one 1-DW write to port 1, first with transmit ready
       always high and then with ready paced at the link's line rate (82% of
       cycles at 32 GT/s x16, 5% at 2.5 GT/s x16). The replay of the frame
       must start 1,075 cycles after the frame, within 16 cycles and 12 beat
       times at the line rate, because both frames cross the transmit
       pipeline, which moves only with ready. Prints ``REPLAY_GAP``.
     - ``top_dll_replay_ready``, ``top_dll_replay_ready_2g5``
   * - ``dll_l1_ack_first``
     - Port 1's card sends PM_Enter_L1 (``+kind=pm``) or, with ASPM L1
       enabled in its bridge, PM_Active_State_Request_L1 (``+kind=aspm``)
       every 16 cycles until it sees PM_Request_Ack. The PHY model enters L1
       when ``o_pl_l1_enter`` rises and it has nothing of its own to send, and
       raises ``i_pl_l1`` eight cycles later (24 in the ASPM row). The first PM_Request_Ack must be
       on the link before ``o_pl_l1_enter`` rises, at least one must have
       been sent when the link enters L1, and ``o_pl_l1_enter`` must stay high
       until ``i_pl_l1``. Prints ``L1_ACK_FIRST``.
     - ``top_dll_l1_ack_first``, ``top_dll_l1_ack_first_aspm``,
       ``top_min_dll_l1_ack_first``
   * - ``dll_up_l1_idle``
     - Every downstream card is absent, the host's partner sends its
       UpdateFC keepalive only every 40,000 cycles, and ``L1_IDLE`` and
       ``FC_UPDATE_PERIOD`` keep their reset values (6,000 and 60). With ASPM
       L1 enabled in bridge 0 (``+kind=aspm``) port 0 must send
       PM_Active_State_Request_L1, and with bridge 0 in D3hot
       (``+kind=d3hot``) PM_Enter_L1, from 100 cycles before to 300 cycles
       after ``L1_IDLE`` cycles past the last TLP, Ack or Nak on its link,
       and the link must then enter L1. The minimum build must send no ASPM
       request. Prints ``UP_L1_IDLE``.
     - ``top_dll_up_l1_aspm``, ``top_min_dll_up_l1_aspm``,
       ``top_dll_up_l1_d3hot``
   * - ``dll_acknak_range``
     - After ``CNT_CLEAR``, port 1's partner sends bursts of 1 to 16
       out-of-range Acks and Naks, each burst in one x16 receive beat with
       idle beats between, and then 404 of them at the line rate.
       ``ACKNAK_RANGE`` of ``PORT1_REPLAY_COUNT`` must rise by the number
       sent, read 32 cycles after each burst, and ``ACKNAK_RANGE`` and
       ``DL_PROTOCOL`` of ``PORT1_ERR_STATUS`` must be set.
     - ``top_dll_acknak_range``
   * - ``dll_rx_overflow``
     - Port 1's partner, with Scaled FC off (``+scaled=0``, 127 posted
       headers advertised) or on (``+scaled=1``, 320), sends 1-DW writes to
       port 5, whose partner offers 8 posted headers and releases none, until
       the switch has returned no credit for 300 cycles and the partner's
       limit is spent. It then sends 1, 2, 3 or 4 writes beyond the limit, one
       trial each, after as many writes to the host so that the credits
       returned before the fill differ by trial. 64 cycles after the last of
       them ``RX_OVERFLOW`` of port 1 must be set, none of them may reach
       port 5 once it releases its credits, and the credits offered at idle
       must be back at their InitFC values. Prints ``RX_OVERFLOW``.
     - ``top_dll_rx_overflow``, ``top_dll_rx_overflow_scaled``
   * - ``dll_init2_tlp``
     - Port 1 relinks with a partner that sends no InitFC2 and no UpdateFC
       for 3,000 cycles after it is DL_Active. 50 to 150 cycles after that
       it sends one posted write to the host, which makes the port
       DL_Active, so Set_Slot_Power_Limit must reach the partner within 500
       cycles of the write's start on the link. Prints ``INIT2_TLP``.
     - ``top_dll_init2_tlp``
   * - ``dll_rollover_cut``
     - ``REPLAY_TIMER`` is 40,000 and the partner of port 1 (or port 5 with
       ``+port=5``) withholds its Acks. The host sends 40 to 55 writes of 512
       bytes, and the partner then sends a Nak naming the sequence number
       before the first of them every 30 to 70 cycles, until REPLAY_NUM
       rolls over inside a replay and ``o_pl_retrain`` rises. Recovery lasts
       100 to 300 cycles, with ready low or, with ``+recovery_ready=1``,
       high. No TLP frame may start from 12 cycles (the transmit pipeline)
       after the retrain request to the end of Recovery, and the first frames
       after it must be every write from the oldest unacknowledged one, in
       order. Prints ``ROLLOVER_CUT``.
     - ``top_dll_rollover_cut``, ``top_dll_rollover_cut_ready``
   * - ``dll_disable_acks``
     - Bridge 1 sends ERR_FATAL for fatal errors, bridge 0 has SERR# Enable
       and ``CONTAIN_CTRL.UNCOR_EN`` is set for port 1. The host writes 1 to
       16 DW to port 1 every 8 to 24 cycles and then sets Link Disable in
       bridge 1. The PHY keeps PL_LinkUp high and delivers what the card
       sends for 200 to 400 cycles after ``o_pl_link_disable`` rises. The
       card's Ack latency is swept from 20 to 80 cycles in 7 steps, each once
       with Acks alone and once with two Naks after the rise as well, and a
       trial in which no Ack or Nak reached the receive stream after the rise
       is drawn again, at most three times. ``PORT1_ERR_STATUS`` must read 0,
       ``ACKNAK_LOG.VALID`` and the ``ACKNAK_RANGE`` count must not change,
       the port must not be contained, no ERR_FATAL may reach the host and
       bridge 1 must not report Fatal Error Detected. After Link Disable is
       cleared a write and a read must pass. Prints ``DISABLE_ACKS``.
     - ``top_dll_disable_acks``, ``top_min_dll_disable_acks``
   * - ``dll_rebif_acks``
     - Stack 2 in 4x4 is re-bifurcated with ``BIF_DRAIN_LIMIT`` 0 while the
       host writes up to 512 bytes to each of its ports every 8 to 24 cycles.
       The cards ignore the link disable and go on acknowledging until the
       stack reset, with the Ack latency swept from 20 to 80 cycles in 4
       steps, each once with Acks alone and once with one Nak after DL_Up of
       a port falls. The checks are those of ``dll_disable_acks`` for every
       port of the stack, except Fatal Error Detected, which the stack reset
       clears, and every port must carry a write and a read in the new mode.
       Prints ``REBIF_ACKS``.
     - ``top_dll_rebif_acks``, ``top_min_dll_rebif_acks``
   * - ``dll_pm_relink``
     - Port 5's card sends PM_Enter_L1 every 16 cycles until it sees
       PM_Request_Ack, and its PHY never enters L1, so the switch goes on
       sending PM_Request_Ack. 0 to 40 cycles after the card stops asking the
       host sets Link Disable in bridge 5 or the link is lost, and the link
       trains again 50 to 350 cycles later, in 5 pairs of the two sweeps for
       each cause. No PM DLLP may leave the port on the new link, and
       ``o_pl_l1_enter`` must stay low, from the PHY's return to L0 until 600
       cycles after the partner is DL_Active.
       The card's PM_Enter_L1 must then be answered and the link must enter
       L1, and a write and a read must pass. Prints ``PM_RELINK``.
     - ``top_dll_pm_relink``, ``top_min_dll_pm_relink``
   * - ``dll_timer_stall``
     - Port 1's transmit ready is paced at its line rate (32 GT/s x16), and
       its card acknowledges every TLP 12 cycles after it arrives.
       ``REPLAY_TIMER`` is set by ``+limit`` (150 to 250). The host sends 21
       1-DW writes to port 1 one at a time, and from 20 to 80 cycles after
       each was queued at the host's link (in steps of 3) the PHY holds ready
       low for twice ``REPLAY_TIMER``. No write may be replayed on the link,
       ``REPLAYS`` of ``PORT1_REPLAY_COUNT`` must not change and
       ``REPLAY_TIMEOUT`` must stay clear. A card Ack later than 32 cycles
       after the TLP's last segment fails the trial, which then does not test
       the timer. Prints ``TIMER_QUIET`` for each write and ``TIMER_STALL``.
     - ``top_dll_timer_stall``, ``top_dll_timer_stall_250``,
       ``top_min_dll_timer_stall``
   * - ``dll_timer_x1``
     - Port 1 trains x1 at 8 GT/s with ready paced at that rate (one beat
       about every 78 cycles), ``REPLAY_TIMER`` is 255, and the host sends
       four 1-DW writes one at a time, with the card and the checks of
       ``dll_timer_stall``. Prints ``TIMER_QUIET`` and ``TIMER_X1``.
     - ``top_dll_timer_x1``
   * - ``dll_timer_fire``
     - As ``dll_timer_stall`` with ``REPLAY_TIMER`` 200, the card's Acks
       withheld until the replay, and ready held low for half of
       ``REPLAY_TIMER``. The test takes a TLP as sent in the cycle in which
       the PHY takes its last segment. The replay must start no earlier than
       ``REPLAY_TIMER`` cycles after that, and no later than 16 cycles and 12
       beat times after the later of that expiry and the end of the stall,
       because the replay crosses the transmit pipeline. ``REPLAYS`` must
       rise by 1 and ``REPLAY_TIMEOUT`` must be set. Prints ``TIMER_FIRE``.
     - ``top_dll_timer_fire``
   * - ``dll_init_acks``
     - Bridge 1 (bridge 6 in the ``_x4`` rows, whose stack 2 is 4x4) sends
       ERR_FATAL for fatal errors, bridge 0 has SERR# Enable and
       ``CONTAIN_CTRL.UNCOR_EN`` is set for the port. The host writes to the
       port every 8 to 24 cycles, and the link then goes down by Link Disable
       or is lost, and trains again. A lost link is a surprise down, so
       ``SURPRISE_DOWN``, its ERR_FATAL and containment with reason 1 are
       checked, and the port is released. The card sends an Ack naming the
       last TLP it took on the old link and a Nak naming its last Ack there,
       both in range on the old link and out of range on the purged one, at
       8 points from 0 to 91 cycles after PL_LinkUp rises, and its InitFC1
       set 120 cycles after it enters FC_INIT1. The order of the card's DLLPs
       on the receive stream places each delivery in DL_Feature (before the
       card's first Data_Link_Feature with Feature Ack) or FC_INIT1 (before
       its first InitFC of the Cpl type). Every delivery must fall in one of
       them and each cause must have both. ``PORTp_ERR_STATUS`` must read 0,
       the ``ACKNAK_RANGE`` count must not change, ``ACKNAK_LOG.VALID`` must
       be clear, the port must not be contained, no ERR_FATAL may reach the
       host, the bridge must not report Fatal Error Detected, and a write and
       a read must pass. An Ack queued on the old link, in its last cycle or
       after it went down, must never reach the new link. After each cause,
       an Ack of a sequence number never sent, 1,000 past the next one, must
       set ``ACKNAK_RANGE`` and ``DL_PROTOCOL``, raise the count by 1, be
       captured in ``ACKNAK_LOG``, send one ERR_FATAL and contain the port
       with reason 3. Prints ``INIT_ACKS``.
     - ``top_dll_init_acks``, ``top_dll_init_acks_x4``,
       ``top_min_dll_init_acks``, ``top_min_dll_init_acks_x4``

The replay rows (``dv/tb/kus_tb_tests_replay.svh``) record every TLP frame
that the PHY model takes from the port, with the cycles of the beats that hold
its first and last segment, and every ready beat with idle segments. They
write 512-byte TLPs (17 segments a frame) from the host to one port, 40 at
x16, 24 at x8, and 12 at x4 and on a x1 link (``+count``), with the card's Acks
withheld, and the card sends the Acks and Naks that the test asks for at Nak
priority. ``+port``, ``+modes``, ``+lanes``, ``+speed`` and ``+paced`` (ready
paced at the line rate) choose the link. Every replay is checked to carry the
frames from the oldest unacknowledged one in order, the transmit monitor
compares each replayed frame with the original, and no ready beat from the
start of a replay's first frame to the end of its last may have an idle
segment. The allowance is 16 cycles and 12 beat times at the line rate for the
transmit pipeline, plus 64 cycles for the switch to act on an Ack or Nak. The
transmit monitor sees a frame only at its end, so these rows give it that
allowance and two frame times as its Ack latency (``replay_latency``), and
let an Ack of every frame end a replay after the frames already on their way
(``full_ack_ends_replay``, off by default). Every row ends with each write delivered once and in
order and the credits back at idle.

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Test
     - What it does and checks
     - Rows
   * - ``dll_replay_timer``
     - ``REPLAY_TIMER`` is twice a replay of the batch plus four allowances
       and 200 cycles (``+limit``). One write is sent, and ready is held low
       for half of ``REPLAY_TIMER`` after the beat that holds the frame's
       first segment. Its replay must start from ``REPLAY_TIMER`` cycles
       after the beat that holds its last segment to one allowance later.
       The replayed frame is stalled in the same way, and the next replay is
       timed from the end of the replayed frame. Then a batch is sent: its
       first replay is timed from the end of its first frame, and the second
       from the end of the first replayed frame, so neither the later frames
       of the batch nor those of the replay restart the timer. ``REPLAYS``
       must rise by 2 in each part, with ``REPLAY_TIMEOUT`` set. Prints
       ``REPLAY_STALL``, ``REPLAY_TIME`` and ``REPLAY_RUN``.
     - ``top_dll_replay_timer_x16``, ``_x8``, ``_x4``, ``_x1``,
       ``top_dll_replay_min_timer_x4``
   * - ``dll_replay_ack_all``
     - A Nak starts a replay of the batch, and the card sends an Ack of every
       TLP once the replay's second frame is on the link, while the host
       queues four more writes. No replayed frame may start later than the
       allowance after the Ack, fewer frames than the batch must have been
       replayed, the frame in progress must be finished, and the new TLPs
       must start after the last replayed frame. With the new TLPs
       acknowledged too, ``REPLAY_TIMER`` is set to 100 and no frame may
       leave in the next 1,000 cycles. ``REPLAYS`` must rise by 1. The row
       fails as not reaching its corner when a whole replay would end less
       than two frames after the bound. Prints ``REPLAY_ACK_ALL``.
     - ``top_dll_replay_ack_all_x16``, ``_x4``, ``_x1``
   * - ``dll_replay_ack_part``
     - A Nak starts a replay of the batch, and at its middle the card
       acknowledges the first three quarters while the host queues four
       more writes. The replay must run to its end and the new TLPs must
       follow it. The Ack restarts ``REPLAY_TIMER``, so the first timer
       replay must start from ``REPLAY_TIMER`` cycles after the Ack to that
       plus 64 cycles and one allowance, and it sets REPLAY_NUM to 0, so
       exactly three timer replays must pass before the fourth expiry rolls
       REPLAY_NUM over and ``o_pl_retrain`` rises. After Recovery every
       unacknowledged frame is replayed. ``REPLAYS`` must rise by 5, with
       ``REPLAY_TIMEOUT`` and ``REPLAY_ROLLOVER`` set. Prints
       ``REPLAY_ACK_PART``.
     - ``top_dll_replay_ack_part_x16``, ``_x8``
   * - ``dll_replay_nak``
     - A Nak starts a replay of the batch. In its middle a Nak purges the
       first quarter, and in the middle of the next replay a Nak purges
       nothing. Each replay must run to its end and be followed at once by
       one more replay of every unacknowledged frame, the new TLPs queued
       at the first of these Naks must start after the last replay, no
       further replay may follow within 2,000 cycles, and ``REPLAYS`` must
       rise by 3. Prints ``REPLAY_NEW``.
     - ``top_dll_replay_nak_x16``, ``_x4``
   * - ``dll_replay_rollover``
     - ``REPLAY_TIMER`` is 40,000. Four Naks naming the frame before the
       batch go out, the first to start replay A and each later one once
       the replay in progress has sent half of its frames, so that the
       second and third schedule replays B and C, and the fourth rolls
       REPLAY_NUM over inside C. A and B must run whole. C must have started
       before ``o_pl_retrain`` rose and sent fewer frames than the batch,
       its last frame must have ended by the request, the request must come
       within 64 cycles, one allowance and one frame of the fourth Nak, and
       no TLP frame may start from the request to the end of Recovery (200
       cycles, ready high with ``+recovery_ready=1``). Then every frame must
       be replayed from the oldest. ``REPLAYS`` must rise by 4, the card
       must count 4 replays, and ``REPLAY_ROLLOVER`` must be set. Prints
       ``REPLAY_ROLLOVER``.
     - ``top_dll_replay_rollover_x16``, ``_x8_ready``, ``_x4``, ``_x1``,
       ``top_dll_replay_min_rollover_x16``

The initialization rows (``dv/tb/kus_tb_tests_initfc.svh`` and
``dv/tb/kus_tb_tests_dltrans.svh``) drop and retrain one port per trial and
place the card's first DLLPs by the card model's knobs: ``init_fc_delay``
with ``init2_gap`` and ``init2_tlp_at`` for the InitFC2 set and a TLP behind
the InitFC1 set, ``feature_delay``, ``feature_ack_first`` and
``init1_behind_feature`` for DL_Feature, and ``init1_acknak_pos`` and
``init1_acknak_gap`` for an Ack or Nak at the InitFC1-Cpl. The PHY model's
``initfc1_align_dws`` starts the InitFC1 set at a chosen DW of the beat, and
each trial checks from the PHY or DLLP log that the arrangement it asked for
was reached, failing otherwise. The card's InitFC1 set always reaches the
switch after the switch's own set has reached the card.

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Test
     - What it does and checks
     - Rows
   * - ``dll_init2_sets``
     - The card's InitFC2 set follows its InitFC1 set by 0 to 5 beats, with
       the InitFC1-P at DW 0 and near the end of the beat so that the sets
       share a beat, straddle a boundary or meet at one. With ``+tlp`` a
       posted write (a configuration read at port 0) goes right behind the
       InitFC1 set or the InitFC2 set at gaps 0 to 3. Data Link Layer Link
       Active must be set 16 cycles after the InitFC2 set, Set_Slot_Power_Limit
       must leave within 120 cycles, the switch must send no InitFC2 later
       than 100 cycles after it, a host read of the card must not be answered
       UR, and the TLP must be delivered once and acknowledged with no Nak
       from the switch and no replay by the card.
     - ``top_dll_init2_sets_x16``, ``_x8``, ``_x4``,
       ``top_dll_init2_write_x16``, ``_x8``, ``_x4``,
       ``top_dll_init2_up_sets``, ``top_dll_init2_up_read``,
       ``top_dll_init2_min_sets_x16``, ``top_dll_init2_min_write_x4``
   * - ``dll_edge_feature``
     - The card's first Data_Link_Feature arrives in beat 0 to 3 after
       PL_LinkUp, with or without Feature Ack. The port must answer with
       Feature Ack, reach DL_Active within 900 cycles of PL_LinkUp, show the
       card's features in Data Link Feature Status and pass writes and reads
       beyond the card's small credits without an overrun.
     - ``top_dll_edge_feature``, ``_x4``, ``_up``
   * - ``dll_edge_init1``
     - The card's InitFC1 set follows its Feature Ack in the same beat or
       the next, or the card skips DL_Feature and sends its set in beat 0.
       The switch must keep the card's InitFC1 values (its InitFC2 set
       leaves before the card's could arrive) and meet the checks above.
     - ``top_dll_edge_init1``, ``_x4``, ``_up``
   * - ``dll_edge_acknak``
     - A Nak of 4095 or an out-of-range Ack of 0x123 goes ahead of the
       card's InitFC1-Cpl that completes the record, in the same beat or the
       one before, or behind it by 0 to 32 beats. One in an earlier beat
       must change nothing. One in the same beat or later must be taken: the
       Nak counts in ``NAK_RCVD``, and the Ack sets ``ACKNAK_RANGE`` and
       ``DL_PROTOCOL`` and is logged in ``ACKNAK_LOG``, with no containment.
     - ``top_dll_edge_acknak``, ``_x4``, ``_up``,
       ``top_dll_edge_min_acknak``

Throughput runs
===============

The throughput runs in ``dv/suites/top_perf.tsv`` measure the switch at line
rate and print their figures next to the targets. They fail on a data error,
a missing or unexpected TLP, a receiver overflow flagged by a partner's data
link layer and credits not back at idle, and ``perf_p2p_x4`` and
``perf_x8_acks`` also below 90% of the beats at any port they measure (in
both phases of ``perf_x8_acks``). Each source
keeps its partner's transmit queue full, so it sends as fast as its link and
the switch's credits allow. Writes go to blocks 64 to 127 of the source's
slice and reads to blocks 0 to 63. A size of 0 bytes is a zero-length
request, which carries one DW with no byte enabled (a write) or asks for one
(a read).

Each figure is counted over a window that starts after a warm-up. *Beats* is
the share of transmit segments used in the cycles in which the PHY was
ready, as in ``utilization``, and *TLP* counts only segments of TLPs. *TLP
per cycle* counts the TLPs that the egress partner received. The *line
bound* is the number of frames of that size that the link carries per cycle,
and the *routing target* is the smaller of the line bound and one routing
decision per cycle per stack.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - What it does and prints
     - Review case
   * - ``perf_size``
     - All stacks x16. For each payload size of 0, 4, 32, 64, 128, 256 and
       512 bytes the host writes to port 1 for 200 cycles of warm-up and
       800 measured, then reads from port 1 with up to 240 reads open for as
       long. It prints the beats and TLPs per cycle of the writes at port 1,
       of the read requests at port 1 and of the completions at port 0.
     - DR-11
   * - ``perf_p2p_x4``
     - Both stacks 4x4. Port p of stack 1 writes 512-byte TLPs to port p+4
       for 500 cycles of warm-up and 2,500 measured. It prints the beats and
       TLPs per cycle at ports 5 to 8 and the share of its line rate that
       each source sent.
     - DR-5
   * - ``perf_x8_acks``
     - Stack 1 2x8, stack 2 x16. The host and port 5 write 512-byte TLPs to
       ports 1 and 3 in turn. The partners of ports 1 and 3 first use the
       usual 60-cycle Ack latency, then hold every Ack for 290 cycles, so
       that a TLP is acknowledged up to 300 cycles (500 ns) after the switch
       sent it. Each phase measures 2,500 cycles. It prints the beats in
       both phases, the most TLPs that a partner received between two of
       its Acks and the replays. Equal beats in both phases show that
       transmission did not stall for replay space.
     - DR-4
   * - ``perf_one_credit``
     - Stack 1 4x4. The partner of port 1 advertises posted and completion
       credits for exactly one 512-byte TLP (1 header, 32 data credits) and
       returns them within 24 cycles by UpdateFC every 16 cycles, and its
       transmit ready is high 60% of the time. The host and port 5 each
       write 40 512-byte TLPs back to back to port 1, and port 1 reads 16
       blocks of 512 bytes from the host. Every write and completion must
       arrive, and the partner's data link layer fails the test on any TLP
       beyond the credits it advertised.
     - R3-2
   * - ``split_refused``
     - Both stacks x16. On each stack, requests a credit split that breaks
       one refusal rule of ``STACKn_CTRL`` at a time (a sum of 4,224 with the
       posted data below and above the other fields, 644 headers, 0 headers,
       124 data credits) and then mode 3, each written before its apply.
       Every apply must leave ``REFUSED`` set, ``BUSY`` clear and the
       ``_ACC`` registers at their reset split, and both stacks must still
       carry a write and a read.
     - Registers, stacks
   * - ``msi_capability``
     - Reads the Power Management and MSI capability headers of bridge 0 and
       of every present downstream bridge, and Message Control with its
       64-bit Address Capable bit set and no per-vector masking.
     - Configuration space
   * - ``acs_untranslated``
     - Sets ACS Translation Blocking on port 1 and sends four writes and four
       reads with AT 00b from its card to host memory. Every read must
       complete successfully and no ACS violation may be logged. A read with
       AT 10b is then answered with Completer Abort and logged.
     - ACS
   * - ``cfg1_link_down``
     - Disables the link of port 1 through Link Control and sends Type 1
       reads and writes to devices 0 and 1 of its secondary bus. Each must
       get UR, and the bridges' IDs, bus numbers and BAR, bridge 0's buses
       and the card at port 5 must read as before. The link is then enabled
       again and the card at port 1 answers.
     - Configuration routing

Cut-through corners
===================

``ct_corner`` (rows ``top_ct_*`` of ``dv/suites/top_ports.tsv``) sends
512-byte writes from port 1 to the host one at a time. The source trains at
``+speed`` and port 0 at ``+dst_speed``, by default the source's speed, and
the source's PHY is paced (``rx_paced``). At each ``CT_MARGIN``, 1 and then
0, it first sends one write unloaded and prints when its copy starts at port
0 and when its last DW left the source's PHY. Each trial then drops the
source's link (``+case=drop``) or corrupts the write's LCRC behind a stalled
port 0 and frees port 0 (``+case=badlcrc``), one cycle later than the trial
before, over the whole write and past it. In every trial a nullified copy
must run to the write's frame length with an inverted LCRC (the partner's
data link layer checks both), a write cut by its link drop must never
arrive, a copy that had started at port 0 before the drop of a write still
arriving must end nullified, and a bad-LCRC write must arrive exactly once
by its replay.

A write counts as received once the data link layer has accepted it, and
only then must it be forwarded after a DL_Down (``doc/interface.rst``, DL_Down
of a downstream port). Acceptance is seen at the port by the Ack, so the drop
trials set ``ACKNAK_LATENCY`` to 1 and require that every write whose Ack
reached the partner before the drop arrive. A write whose last DW had left
the PHY but which was not yet acknowledged may still be in the receive path
(filter, receive FIFO and sequence stage, at least 15 cycles), and is then
aborted. The test prints how long before the drop each such write left the
PHY.

``+expect=ct`` asks for the corner in some trial, ``+expect=ct_all`` asks
that the unloaded copy start before the write has left the source's PHY and
that every trial between the two reach the corner, and ``+expect=store``
that no copy ever starts early. Rows ending in ``_anydw`` set
``+paced_any_dw``.

The corner cannot be reached from a x16 slot. The start rule counts whole
beats, so such a slot can start a 512-byte write only with one beat to come,
which needs a link of 8 GT/s or faster, where the write arrives in about 20
cycles, and its header needs 32 cycles from the PHY to its admission (the
latency table of ``doc/architecture.rst``). At 5 GT/s and below the write is
forwarded only once it is complete. ``top_ct_drop_x16`` and
``top_ct_badlcrc_x16`` (8 GT/s, ``+expect=ct_all``) therefore fail and are
listed, and ``top_ct_drop_x16_2g5`` and ``top_ct_badlcrc_x16_2g5`` check the
store-and-forward outcome at 2.5 GT/s, where a write lasts 80 cycles on the
link.

Admission hazards
=================

The rows of ``dv/suites/top_adm.tsv`` attack the admission with the cases of
review rows R4-1 to R4-3 and R3-2. Their expected results come from the
reference model, the scoreboard and the partners' data link layers.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - What it does and checks
     - Review case
   * - ``adm_bad_next``
     - Port 1 (x16, 2.5 GT/s, paced) writes A (64 bytes) and then B (512
       bytes) to the host. The host's partner offers one posted header
       credit and holds its release, and a write from port 5 takes it, so A
       waits for credits at the head of its queue with B behind it. B ends
       with a bad LCRC (``+case=lcrc``), one DW short of its frame length
       with a good LCRC, so that it is malformed at its end
       (``+case=malformed``), or is cut by a drop of port 1's link
       (``+case=drop``). Each trial moves the release of the credit, or the
       drop, by one cycle, from 8 cycles before B's last DW to 24 after it
       (drops from 40 cycles before B's last DW to 8 after it). Port 1's
       error status must show BAD_TLP (lcrc) or MALFORMED (malformed) in
       every trial. A must arrive exactly once and before B, B exactly once
       by its replay (lcrc) or never (malformed, and a drop while B was
       arriving), every nullified copy of B must run to its frame length
       with an inverted LCRC, and the credits must be back at idle.
     - R4-1
   * - ``adm_two_sinks``
     - Port 1 keeps its queues of short writes and reads (1 to 8 DW, 20%
       reads) toward the host and port 5 full, 2,000 requests, while the host
       and port 5 write to each other and each one's ready changes at random
       every 8 to 40 cycles, so that the two sinks offer grants to port 1's
       source at changing times while one of its queues is admitted in
       consecutive cycles. The scoreboard checks per-path order and that
       every TLP leaves once, and the credits must be back at idle.
     - R4-2
   * - ``adm_down_sweep``
     - The host sends a write and two reads to port 1, and port 1's link
       drops t cycles after the first read started toward the switch, for t
       from 12 to 60, which covers the reads' way through the switch to port
       1's link. Every read must end in exactly one UR or one completion
       within 4,096 cycles of DL_Down, unless port 1's data link layer had
       taken it (then it counts as sent, and a UR for it is an error), and
       the card trained next must receive nothing sent before the drop.
     - R4-3
   * - ``perf_one_credit`` (``top_adm_one_credit_x16``)
     - As in the throughput runs, with port 1 at x16.
     - R3-2

Configuration space and data link conformance
=============================================

The rows of ``dv/suites/top_conform.tsv`` compare registers and error
reporting with the rules of ``doc/config_space.rst``, ``doc/registers.rst``
and ``doc/interface.rst``. Each check prints the value read and the value
expected, and you can add ``+verbose`` to see the checks that pass.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it does and checks
     - Rows
   * - ``conform_devcap2``
     - The host sends a Type 1 read for device 1, function 0 on the
       secondary bus of each downstream port, with ARI Forwarding Enable
       (0x88 bit 5) clear, set and clear again. It must end in UR while the
       bit is clear, and be converted to Type 0 and answered by the card
       while it is set. Then 0x80, 0x84 and 0x88 of bridge 0 and every
       downstream bridge are read, written with all ones and read again:
       0x80 must read 0, 0x84 must read 0x20 on a downstream bridge and 0 on
       bridge 0, and 0x88 must hold only bit 5, on downstream bridges only.
     - ``top_conform_devcap2`` (4x4, 4x4), ``top_min_conform_devcap2``
   * - ``conform_cfg_reset``
     - Every register with a fixed reset or read-only value in bridge 0 and
       in bridge ``+port`` (1), read after link-up and before the bridges
       are programmed, from 0x000 to 0x09C, 0x100 to 0x118 and 0xFFC. Link
       Status is compared with the PHY's speed and width, and Data Link
       Feature Status with the partner's Scaled FC support. Presence Detect
       Changed and Data Link Layer State Changed are left out, because the
       link-up sets them.
     - ``top_conform_cfg_reset``, ``top_min_conform_cfg_reset``
   * - ``conform_dlf_scaled``
     - Data Link Feature Capabilities (0x104) of bridge 0 and every
       downstream bridge with ``GLOBAL_CTRL.SCALED_FC_EN`` set, clear and
       set again. Bit 0 must equal ``SCALED_FC_EN`` and bit 31 must be 1.
     - ``top_conform_dlf_scaled`` (4x4, 4x4)
   * - ``conform_ur_enables``
     - A host read that no bridge claims, once under each of the eight
       combinations of SERR# Enable, Unsupported Request Reporting Enable
       and Non-Fatal Error Reporting Enable of bridge 0. The read must end
       in UR with Unsupported Request Detected and ``PORT0_ERR_STATUS.UR``
       set, and exactly one ERR_NONFATAL must follow when SERR# Enable is
       set or both reporting enables are set, none otherwise. Signaled System
       Error must then be set exactly when SERR# Enable is set.
     - ``top_conform_ur_enables``
   * - ``conform_ack_purge``
     - The host writes to a port until every TLP is acknowledged. One more
       Ack, naming the last sequence number the partner received, is then
       placed alone on the receive stream from each DW of ``+dws`` (0, or
       ``last``, which splits it over two beats), and the card is pulled so
       that PL_LinkUp falls k cycles after the beat with its last DW, for k
       from 0 to ``+kmax`` (12). After
       each trial ``ACKNAK_RANGE`` and ``DL_PROTOCOL`` of the port's error
       status, ``ACKNAK_LOG.VALID`` and the port's range count must be
       unchanged, and ``SURPRISE_DOWN`` must be set. The card is inserted
       again before the next trial. The ports are one of each stack, or
       those of ``+ports``.
     - ``top_conform_ack_purge`` (ports 1 and 5, DWs 0 and last),
       ``top_min_conform_ack_purge`` (stack 1 in 4x4 and stack 2 in 2x8,
       ports 4 and 7, DWs 0 and last)
   * - ``conform_system_error``
     - Bridge 0 and then downstream bridge ``+port`` (1) get Unsupported
       Request and Non-Fatal Error Reporting Enable, and each is sent one
       request that no bridge claims, first with SERR# Enable of its Command
       clear and then set. Bridge 0 gets a host read outside its windows. The
       downstream bridge gets a read from its card inside the memory window
       of bridge 0 and outside every downstream window, with SERR# Enable of
       bridge 0's Bridge Control set. Each read must end in UR, with exactly
       one ERR_NONFATAL from the bridge's ID, Unsupported Request Detected
       and ``PORTp_ERR_STATUS.UR``. Signaled System Error must be clear in the
       first trial and set in the second, and that of bridge 0 must stay
       clear in the downstream trials.
     - ``top_conform_system_error``, ``top_min_conform_system_error``
       (bridge 5)

Stack resets and containment
============================

The rows of ``dv/suites/top_resets.tsv`` check what a stack reset, an upstream
hot reset and containment must do to the rest of the switch, with the rules of
Resets, Errors and Hot-plug and containment in ``doc/interface.rst``. They run
in the simulator, each for a few thousand cycles. ``+stack`` picks the stack
and ``+mode`` the mode applied, and ``+modes`` sets both stacks first.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - What it does and checks
     - Rule
   * - ``rebif_surprise``
     - Applies a mode to the stack twice, first with ``UNCOR_EN`` clear and
       then with it set for every port of the stack. After each apply no
       port of the stack may have ``SURPRISE_DOWN``, no bridge of the stack
       Fatal Error Detected, and after the second ``CONTAIN_STATUS`` must
       read 0 for the stack's ports, with ``o_pl_link_disable`` low and the
       links in DL_Active in the new mode.
     - Surprise down, stack reset
   * - ``rebif_release``
     - Contains the first port of the stack by ``CONTAIN_TRIGGER`` and then
       applies a mode. 2,000 cycles after ``BUSY`` falls ``CONTAIN_STATUS``
       must read 0 for the stack's ports, ``o_pl_link_disable`` must be low
       and the links must reach DL_Active.
     - Stack reset
   * - ``rebif_bridges``
     - Enumerates the bridges of the stack, writes 0x5A to their Interrupt
       Line and applies a mode. Every bridge of the stack in the new mode
       must then read Command, bus numbers, both memory windows and
       Interrupt Line at their reset values (0, and 0xFF for Interrupt
       Line).
     - Stack reset
   * - ``rebif_route``
     - Sets ``BIF_DRAIN_LIMIT`` to ``+drain`` (1) and lets the partner of
       the stack's first port keep PL_LinkUp high through the link disable.
       From 25 cycles after the apply, for ``+window`` (700) cycles, the host
       sends reads and writes to that port's window every 1 to 24 cycles.
       No request sent after the apply may reach the card, and every read
       must end in UR.
     - Stack reset, requests the switch answers
   * - ``contain_rx``
     - Contains ``+port`` (1) by ``CONTAIN_TRIGGER`` while its partner keeps
       PL_LinkUp high. From 20 cycles after the trigger the card sends 60
       posted writes to the host every 1 to 30 cycles. None may reach port
       0, and ``o_pl_link_disable`` must stay high.
     - Containment
   * - ``busy_hot_reset``
     - Holds ``i_pl_hot_reset[0]`` for 40 cycles (``+hold``) and writes an
       apply of 2x8 to stack 1 while it lasts. 3,000 cycles after the hot
       reset ``STACK1_STATUS`` must have ``BUSY`` clear and ``CUR_MODE``
       equal to ``ACC_MODE``, and the PHY must run in ``CUR_MODE``. An apply
       of x16 then must leave ``STACK1_STATUS`` at 0 with the stack in x16
       after 3,000 cycles.
     - ``STACKn_STATUS``, upstream hot reset
   * - ``slot_poweron``
     - Every card is present from before the global reset. Slot Status of
       every present downstream bridge must read 0x0140 once the links are
       up (Presence Detect State and Data Link Layer State Changed).
     - Slot behaviour
   * - ``slot_pins_held``
     - The attention button of slot 0 and the power fault of slot 4 are high
       from power-on, through a second global reset and through an upstream
       hot reset of ``+hold`` (40) cycles, after which the bridges are
       enumerated again. After each reset Slot Status of bridges 1 and 5
       must read 0x0140. Both pins are then lowered and raised twice. After
       each fall the two registers must still read 0x0140, and after each
       rise bridge 1 must read 0x0141 and bridge 5 0x0142 until the event
       bit is cleared.
     - Slot behaviour

Results
=======

The measured figures (latency, utilization, the throughput runs of DR-4,
DR-5, DR-11 and R3-2, receive storms, disturbance and the reset and removal
times) are kept in one place, the Measured results table of the README, each
with the test or make target that measured it. ``perf_size`` prints its
figures without asserting them, the other runs assert the 90% target, and a
figure taken while its test still fails is marked so there.

Not covered yet
===============

These parts of the specification have no passing top-level test:

* The source-drop and bad-LCRC cut-through corner cases. From a x16 source
  the corner cannot be reached under the start rule and the header latency
  (see Cut-through corners), so ``top_ct_drop_x16`` and
  ``top_ct_badlcrc_x16`` fail, and ``top_ct_drop_x16_2g5``,
  ``top_ct_badlcrc_x16_2g5`` and the 32 GT/s rows check the
  store-and-forward outcome instead. From a x4 source at 32 GT/s the
  unloaded copy leaves port 0 77 to 80 cycles after the write's first beat,
  well after its last DW left the PHY (32 to 34 cycles), and no trial of
  ``top_ct_drop_x4``, ``top_ct_badlcrc_x4`` or their ``_anydw`` rows met a
  started copy, so they fail too.
* Scaled FC with more than 127 headers offered to a partner without it.
* DR-9, DR-10 at maximum size, R2-3 and R2-6 at the top level (several have
  unit tests, see ``doc/design_review.rst``).
* Error messages for errors that only the link sees, other than the
  malformed TLP of ``link_malformed``. A test reports such an error to the
  model with ``link_error(port, kind)``, where kind is ``lcrc``,
  ``bad_dllp``, ``replay_timeout``, ``replay_rollover``, ``malformed``,
  ``overflow``, ``acknak_range`` or ``surprise_down``, and the scoreboard
  then expects ERR_COR or ERR_FATAL under the bridge's enables. The other
  tests do not enable their reporting, because they do not report every
  error their faults cause.
* The receive stream of a stack in reset is checked only through the
  absence of any TLP from the frame the stack reset test drives.
* Configuration writes that change routing while traffic runs, other than
  the window rewrite of ``top_window_rewrite`` and the bus number rewrite of
  ``top_bus_rewrite``.

Egress beats lost in top_utilization
====================================

A probe added to a scratch copy of the testbench, which is not in the tree,
charged each idle segment of a ready transmit beat to the state of the
transmitter, the egress FIFO and the crossbar in the same cycle, and each
segment the crossbar did not write to the port's FIFO to the state of the
sink. The table gives x16 port 1 on seed 1 in the simulator, with the quanta
equal to the weights (worst port 88.5%) and with the quanta of x16 ports
doubled (worst port 94.8%, at port 5). Transmit figures are shares of the
segment slots of ready beats, crossbar figures shares of four segments a
cycle.

.. list-table::
   :header-rows: 1

   * - Cause
     - Quanta equal to weights
     - x16 quanta doubled
   * - Transmit slots used
     - 88.5%
     - 95.2%
   * - Beat ended early after a DLLP or a frame end
     - 1.8%
     - 2.1%
   * - FIFO group shorter than the beat
     - 3.1%
     - 2.3%
   * - Frame start held by the FIFO
     - 1.8%
     - 0.2%
   * - FIFO read in flight
     - 2.2%
     - 0.2%
   * - FIFO empty with a crossbar burst under way
     - 2.6%
     - 0.1%
   * - FIFO empty for want of TLPs, credits, FIFO space or a grant
     - 0
     - 0
   * - Replay or replay buffer full
     - 0
     - 0
   * - Crossbar segments written
     - 81.6%
     - 85.6%
   * - Sink waiting for a source still sending to another stack
     - 11.8%
     - 5.4%
   * - Partial crossbar beats (TLP ends, short TLPs)
     - 5.2%
     - 4.7%
   * - Source waiting for header or cells
     - 0.8%
     - 2.4%
   * - No burst queued at the sink
     - 0.4%
     - 1.9%
   * - Changes of source in 20,000 cycles
     - 1,931
     - 1,073


With the quanta equal to the weights the crossbar fed the sink 3.27 segments
per cycle, less than the transmitter took, so the FIFO ran low. No idle
segment was charged to a partner's credits, and the sources always had TLPs
queued. Of the 4.8% still lost, 2.1% is in the data link transmitter, which
takes an egress FIFO group whole or up to a frame end, so a DLLP placed in a
beat can push the rest of a group to the next beat, and 2.3% is in FIFO
groups shorter than a beat.
