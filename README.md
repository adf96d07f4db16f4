# Kuskokwim

Kuskokwim is a PCIe 5.0 switch IP in SystemVerilog. It has one x16 upstream
port and two downstream stacks of 16 lanes, each split x16, 2x8 or 4x4, for up
to eight downstream ports. Each stack moves one 128-byte beat per cycle at
600 MHz. The switch carries VC0, forwards cut-through, and runs the full data
link layer on every port down to a PHY interface that delivers received
packets packed by DW and takes transmitted ones in 32-byte segments.

```
                 upstream PHY (x16)            downstream PHYs (2 x 16 lanes)
                        |                           |                 |
                 +------+------+             +------+------+   +------+------+
                 | kus_stack 0 |             | kus_stack 1 |   | kus_stack 2 |
                 | 1 slot      |             | 4 slots     |   | 4 slots     |
                 | dll_rx/tx,  |             | dll_rx/tx,  |   | dll_rx/tx,  |
                 | dlcm,replay,|             | dlcm,replay,|   | dlcm,replay,|
                 | egress FIFO |             | egress FIFO |   | egress FIFO |
                 +--+-------^--+             +--+-------^--+   +--+-------^--+
                    |       |                   |       |         |       |
                 kus_ing    |                kus_ing    |      kus_ing    |
                 kus_route  |                kus_route  |      kus_route  |
                 kus_voq    |                kus_voq    |      kus_voq    |
                    |       |                   |       |         |       |
                 +--v-------+-------------------v-------+---------v-------+--+
                 |                         kus_xbar                          |
                 +--^-------------------------------------------------+------+
                    |  local kus_voq                                  |
                 +--+-------------------------------------------------v------+
                 | kus_cfg: nine virtual bridges, local port (UR, CA, config, |
                 | MSI, messages)       kus_hpc: hot-plug, containment        |
                 | kus_csr: APB registers                                     |
                 +------------------------------------------------------------+
```

## Features

- One x16 upstream port and eight downstream port slots in two stacks, each
  stack x16, 2x8 or 4x4, changed at run time by a register write while the
  other stacks keep running.
- DW-packed receive front end per stack: up to sixteen DLLPs and seven TLP
  starts per x16 beat, DLLPs checked and combined at line rate, a sequence
  filter in front of a receive FIFO that is bypassed when empty.
- Data link layer per port: LCRC over several packets per beat, speculative
  receive sequence with rewind, coalesced Acks, Nak scheduling, 32 KB replay
  buffer per x16 in four single-port banks, REPLAY_TIMER and REPLAY_NUM with
  retraining on rollover (the replay waits for the retrain to finish), DLLP
  priority, DL_Feature with Scaled FC, InitFC1/InitFC2 with the credits still
  held by buffered TLPs taken off at a relink, UpdateFC, ASPM L1 (with
  PM_Active_State_Nak through the local port) and PCI-PM L1 handshakes.
- 64 KB shared ingress buffer per stack with header and data credit
  accounting, malformed-TLP checks and ECRC passed through.
- Routing by address, ID and implicit rules, Type 1 to Type 0 conversion, ACS
  (source validation, translation blocking, P2P redirect, upstream
  forwarding), UR and CA answered by the local port.
- Virtual output queues per ingress slot, egress port and class under the
  PCIe ordering rules with RO and IDO, flush with UR on DL_Down, broadcast.
- Crossbar with several TLPs in flight per source, TLPs packed back to back
  by segment, cell reads staged ahead per payload bank, credits and FIFO space
  reserved at admission, deficit round robin and cut-through.
- Hot-plug slot control, surprise-down handling and a containment subset of
  DPC, a routing hold at link-up until the port's queues leave flush mode, and
  a re-bifurcation drain timeout. APB register block (`include/kus_regs.h`).
- Build parameters `KUS_EN_ACS`, `KUS_EN_ASPM_L1` and `KUS_EN_CUT_THROUGH`.
  The default build has all three on, the minimum build all off.

The specification is `doc/interface.rst`, with the port lists in
`doc/ports.rst`, the registers in `doc/registers.rst` and the configuration
space in `doc/config_space.rst`. `doc/architecture.rst` describes the design,
and each unit has its own page in `doc/`.

## Build and test

`bash .ci/run` installs what it needs and runs the checks of every landing.
The test command is `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the default and the minimum build |
| `make test` | every row of `dv/suites/` at its first seed through `dv/run_tests.sh`, in each simulator its row names |
| `make regress` | every row at every seed |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs of `dv/formal/proofs.txt`; an undecided proof fails |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` in the units whose tests pass |
| `make model` | the Murphi models of `dv/model/` and their planted faults (outside CI) |
| `make coverage` | Verilator line, toggle and covergroup coverage of the top-level rows, summarized per unit (outside CI) |
| `make synth` | synthesis of the top and every unit for ASAP7 at 600 MHz, slow corner (outside CI) |
| `make pnr` | the reduced build for layout, and the layout of its units up to global route (outside CI) |

`bash .ci/run` runs lint, then the tests with elab, formal and mutants beside
them. Tests named in `dv/known_failures.txt` run and are reported, and do not
fail the run. The tools, their versions and which one runs each step are in
`tools/README.rst`.

## Measured results

Targets are the requirements'. Each figure names the make target or test that
measured it. The simulation figures are from the simulator, seed 1, on a
machine shared with other runs; the synthesis figures are from `make synth`
run one unit at a time (see Known issues for what that leaves out).

| Figure | Target | Measured | Make target or test |
|---|---|---|---|
| Unloaded 64-byte read, ingress to egress PHY interface | at most 48 cycles | 48 cycles, default and minimum build: met | `top_latency`, `top_min_latency` |
| Egress beat utilization, writes of 4 to 512 bytes, all stacks x16, 20,000 cycles, worst port | at least 90% | 88.5% on the merged tree in the simulator (ports 0, 1 and 5: 90.5%, 88.5%, 89.7%) and 87.9% in Verilator: missed; 90.0% (TLP beats alone 88.5%) on the branch that deepened the egress FIFO, before the other fixes were merged | `top_utilization` |
| Egress beat utilization, tray mix (reads a quarter, 4 to 512 bytes), worst port | at least 90% | 54.2%: missed (reported by the test, not asserted); the sources wait for their open reads, not for credits | `top_utilization_mix` |
| Egress beats, 4x4 to 4x4 peer-to-peer, 512-byte writes at line rate, worst port | at least 90% | 628 of 628 writes delivered in order on seeds 1 to 4; worst port 89.1% on seed 1 (missed, reported and not asserted), 94.1%, 94.9% and 94.9% on seeds 2 to 4 | `top_perf_p2p_x4` |
| Egress beats in 2x8 with Acks at a 500 ns round trip against 60-cycle Acks (DR-4) | at least 90%, no loss from the Ack delay | port 1 99.7% and 86.3%, port 3 64.6% and 68.1% as the test prints them, no replay; under 90% and not analysed | `top_perf_x8_acks` |
| TLPs per cycle on x16 by size (DR-11) | 1.00 up to the line bound | writes of 0 to 64 bytes 1.00; read requests of 0 to 128 bytes 0.57 to 0.66; writes of 128 to 512 bytes at the line bound | `top_perf_size` |
| TLPs sent beyond the partner's credits, one maximum TLP of credit, two sources | none | none | `top_perf_one_credit`, `top_model_r3_2` |
| Posted writes sent while completions are held, ingress unit, seeds 1 to 50 | 1,000 of 1,000 | 1,000 on every seed | `ing_unit` |
| UR for queued non-posted requests after a card is pulled | within 4,096 cycles of DL_Down | 46 to 180 cycles for the last UR; requests the data link layer had taken count as sent and get none | `top_surprise_*`, `top_contain`, `top_min_contain` |
| Throughput kept by the other paths during retrain, link drop, card pull, containment and re-bifurcation, sources at line rate | at least 90% | every `top_disturb_*` row passes its 90% check; retrain with host traffic 100.7% and 98.6%, card pull with host traffic 192.7% and 159.9%, card pull 101.0% and 158.5% | `top_disturb_*` |
| Relink with TLPs still buffered (DR-6) | whole share back at idle | InitFC 112 of 1,636 posted data credits, 320 of 320 headers and 2,048 of 2,048 at idle | `top_dr6` |
| Re-bifurcation with an egress stalled past `BIF_DRAIN_LIMIT` | no hang | stack back 3,128 cycles after a 3,072-cycle limit | `top_bif_timeout` |
| Receive storms at line rate, 20/24/36/52-byte TLPs spending every header credit against a stalled egress, FIFO peak at x16/x8/x4 | no loss, within the bound of `doc/dll.rst` (8,098/4,049/2,025 bytes) | no loss, credits restored; 36-byte peaks 3,816/2,016/1,144 bytes | `top_rx_storm_x16`, `_x8`, `_x4` |
| Receive front end alone, 36-byte storm and 16 DLLPs and 7 TLP starts per x16 beat at every DW phase | within the bound | 8,064/4,032/2,016 bytes | `dll_front_*` |
| Receive FIFO peak with every Ack lost for one REPLAY_TIMER period under a 36-byte storm, then every credit spent, x16 (R3-1) | within 8,098 bytes, no loss | 3,816 bytes, one replay of 924 frames, no loss | `top_rx_ack_loss` |
| Receive FIFO peak in a Nak loop under a 36-byte storm, x16 (R3-1) | within 8,098 bytes, no loss | 4,068 bytes, 22 Naks and 22 replays, no loss | `top_rx_nak_loop` |
| Posted writes while 24 completions toward port 5 are held for 20,000 cycles | every write delivered | every write delivered within 64 cycles of the sources stopping | `top_rx_cpl_hold`, `top_min_rx_cpl_hold` |
| Routing open for a downstream port after DL_Up | within 36 cycles | 35 cycles | `top_linkup_first_tlps` |
| UR for requests left in a stack at the re-bifurcation drain timeout | within 4,096 cycles | 48 of 48 reads answered, the last 74 cycles after the links went down | `top_bif_timeout_ur` |
| Worst setup slack at 600 MHz, ASAP7 slow corner, per unit | at least 0 ps | met: `kus_route` +36.7, `kus_csr` +50.9, `kus_stack_rb` +683, `kus_hpc` +207, `kus_stack` +709, `kus_stack_bif` +655, `kus_stack_slot` +751, `kus_stack_ur` +82.9, `kus_stack_rxmap` +186, `kus_stack_egress` +58.7, `kus_dll_rx_dllp` +85.8, `kus_cfg` +125.3, `kus_dlcm` +16.3, `kus_dll_rx_filter` +77.7; missed: `kus_xbar` -1,283.5, `kus_dll_tx` -688.6, `kus_voq` -681.9 (+35 by the estimate with the buffers layout adds), `kus_ing` -183.8 (from -579.6), `kus_dll_rx_fifo` -2,821, `kus_dll_rx` -93.2. Each figure was taken on its own unit's branch; units changed since (`kus_hpc`, `kus_stack` with its deeper egress FIFO, `kus_stack_bif`, `kus_stack_slot`, `kus_route`, `kus_dlcm`, and `kus_csr` with its loss counters) have not been measured again | `make synth` |
| Worst setup slack of the whole default build in one flat run | at least 0 ps | -1,557.9 ps, 3.11 M cells, measured before this tree's queue, crossbar, ingress and receive changes were merged | `make synth-top` |
| Router and data link control unit after layout, global route | no negative slack | router setup +45.4 ps, hold +7.4 ps; `kus_dlcm` setup +30.1 ps, hold +0.04 ps | `make pnr` |
| Proofs | decided | `ing_place` proved by induction; `ing_credit` holds to depth 8 (bounded, abc bmc3); `ing_banks` undecided | `make formal` |
| Murphi models | each under 5 minutes, every planted fault caught | Ack/Nak 2,287,528 states in 45 s; commit pipeline with burst binding 134,319 states in 39 s; 11 of 11 planted faults caught; 378 s in all with the model builds (one verifier reused), at load 8 to 15 | `make model` |
| CI time on 8 cores | about 10 minutes | missed: 3,649 s on the CI machine for the previous tree, whose test step failed on a full disk. A local run of this tree before its receive FIFO revert and last fixes, on the machine at load 25 to 30, was stopped after 88 minutes: lint (1,376 s), formal (828 s) and mutants (637 s, 10 of 10 killed) passed, and the tests had 139 of 323 runs passed and 3 failed (`top_utilization` in both simulators, listed; `cocotb_enum`, caused by the receive FIFO that was then taken out). Peak build folder 3.3 GB in an earlier local run | `.ci/run` |

## Timer reset values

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

## Limits

- Routing makes one decision per cycle per stack, 600 million TLPs per second.
  That matches a x16 link for TLPs of 105 link bytes or more (a 64-byte write
  reaches 84% of line rate).
- PCIe flow control is per ingress port, so while one port retrains, traffic
  held for it fills its sources' buffer share in about 4 us at an even share of
  a x16, after which other paths from those sources stall.

## Known issues

Each line names the issue and its reason. Tests listed in
`dv/known_failures.txt` are marked with their test name.

Receive path and data link layer
- The unloaded 64-byte read meets the 48-cycle limit with no cycle to spare.
- A pipelined receive FIFO (gather, staging and RAM, drain stages; -163 ps
  against the -2,821 ps of the FIFO in the tree, nullified TLPs giving their
  space back, lost rows counted) was built and taken out again before it
  landed: with it, `cocotb_enum` failed. Port 1's FIFO fired `a_level_empty`,
  and about 37 cycles later the copy forwarded to port 0 carried X bytes and
  an idle segment inside its frame (`kus_dll_tx_arb` `a_input_in_packet`).
  The same test passes on the tree without it. The SystemVerilog PHY model's
  packing did not show the fault in any top-level test; the cause was not
  analysed.
- The receive FIFO drops no FIFO tail behind a TLP whose LCRC fails; those
  TLPs reach the sequence stage and are discarded there as a gap. The
  credit-release guard that keeps the size bound of `doc/dll.rst` is not
  built, so the bound holds only if the partner does not spend credits
  returned while a backlog drains. A nullified TLP does not give back its
  FIFO space. Rows lost to an overflow are counted per port
  in `PORTp_RX_FIFO_LOST`; at the top level that count is tested only by
  forcing the overflow pulse (`top_rx_fifo_lost`, simulator only), because
  the partner model cannot send beyond its credits. A filter rewind drops TLPs inside the filter (the unit test rewinds
  only when idle).
- TLPs that a partner sends from its FC_INIT2 before this port has entered
  DL_Init2 are dropped by the sequence filter, which is flushed while TLPs
  are refused. The partner recovers them by a Nak or its replay timer.
- The top-level DLLP storm (`top_rx_dllp_storm`) sends UpdateFCs that all
  carry the current credits, so the order of several UpdateFCs in one beat is
  checked only by the data link front-end tests.
- The new receive and replay tests (`dv/suites/top_rx.tsv`) run in the
  simulator only and at seed 1.
- The DLLP intake logs the first out-of-range Ack or Nak of a beat, as the log
  register captures the first, and counts every one.
- A Nak during a replay schedules one more replay after the one in progress
  (PCIe Daily Q&A, May 2022 archive, entry 2022.05.22). A replay already on
  the link when REPLAY_NUM rolls over runs to its end during the retrain.
- A packet cut by a global reset is not completed by the switch. A PHY that
  keeps its link through the reset must end it with EDB (`doc/interface.rst`).
- With Scaled FC a partner can be offered up to one scale unit less than its
  share at idle, because a scaled limit is sent rounded down.
- An UpdateFC carries the allocation of two cycles before it is sent, so a
  released credit reaches the partner two cycles later than it could.
- The data link testbench's credit model clears the received count at a link
  drop, while the ingress keeps it across drops, so that testbench does not
  model the ingress at a relink.

Crossbar, queues, ingress and cut-through
- Egress utilization of the write mix misses 90%: 88.5% on the worst port of
  the merged tree (`top_utilization`, listed). The egress FIFO of a x16 port
  was deepened from 64 to 120 segments because the crossbar holds space
  reserved for about 36 segments in flight, and an UpdateFC now also leaves
  once a sixteenth of the InitFC offer has been released; on their own branch
  the two gave 90.0% (88.5% counting TLP beats alone). They were not measured
  apart, and the drop on the merged tree was not analysed. The tray mix reaches
  54.2% (`top_utilization_mix`), where the sources wait for their open reads.
- `top_perf_p2p_x4` delivers every write in order, but its worst port reaches
  89.1% on seed 1 against the 90% it reports.
- No cut-through copy starts from a x16 source at 32 GT/s: the header of a
  512-byte write reaches the crossbar queue head after its last cell has
  arrived, so the x16 source-drop and bad-LCRC corner cases are not reached
  (`top_ct_drop_x16`, `top_ct_badlcrc_x16`). The start rule would have to
  judge arrival by the negotiated speed and width.
- A sink loses one admission cycle at each change of source: with two sources
  at equal weights, x16 port 0 takes 3.20 rather than about 3.6 segments per
  cycle (`xbar_unit`).
- The clear prefix that lets a held non-posted request survive a wrap of the
  posted stamps is checked by the queue unit test (3,000 passing writes); the
  top-level test `top_model_stamp_wrap` passes 1,100 writes, below the wrap
  point. An unlink behind the head shortens the prefix by one entry, which can
  hold a clear entry longer than needed.
- In 2x8 the second x8 port (port 3) uses about 76% of its transmit segments
  against 96% to 100% at port 1 under the same offered load
  (`top_perf_x8_acks`). Not analysed.
- Read requests on x16 reach 0.57 to 0.66 TLPs per cycle against one
  (`top_perf_size`).
- The ingress tracker offers its free entries from a register a cycle ahead,
  so it needs 8 free entries of 32 where 4 were enough. No bound on its
  occupancy is proved; only its assertions check it.

Configuration, hot-plug and containment
- After a re-bifurcation drain timeout the stack waits for its UR channel to
  empty before its reset. The local port's UR completions need credits from
  the requester's port, so a port that returns no credits can hold the stack
  in quiesce past the limit. No test covers this case.
- The switch model learns of a TLP only when the switch acknowledges it, so
  its stack-apply helpers wait for the Acks of every TLP sent before an apply
  before they give the model the new mode.
- The switch model lets a local TLP made within 400 ns of a slot-event MSI
  leave ahead of it, because it cannot know when the switch made the MSI. A
  real passing within that window is not caught.
- The switch model lets only TLPs acknowledged after a configuration write use
  the new register value, which is narrower than the specification (any TLP
  not received on port 0 may use either value), so `top_spec_acs_rewrite`
  sends no write while the rewrite is in progress.

Timing, synthesis and layout
- Missed at 600 MHz after two attempts each (`make synth`, one unit at a
  time): `kus_xbar` (-1,283.5 ps, from a source's oldest open TLP through the
  packing decision and the pop of a burst marker into the sink order queue in
  52 logic levels, and from the queue heads and ingress TLP numbers through
  the admission; synthesis relaxes the whole clock at this miss, so the
  figure moves between runs), `kus_dll_tx` (-688.6 ps, from `i_tlp` at its
  40% input delay through the beat arbiter, and the retry index read from the
  received Ack sequence), `kus_voq` (-681.9 ps: each node RAM read-address
  bit drives 18 macro pins over one net that the netlist leaves unbuffered;
  the estimate with the buffers layout adds is +35 ps), `kus_ing` (-183.8 ps,
  from the registered start through the cell bank queues, header lists and
  age matrix, which accept a start and push its cells in one cycle; the
  retire choice is now registered and meets), `kus_dll_rx_fifo` (-2,821 ps,
  the drain finds, checks and moves segment starts in one stage) and
  `kus_dll_rx`
  (-93.2 ps, from the segment valids through the nullify chain to the
  speculative NEXT_RCV_SEQ).
- The deeper egress FIFO of slot 0 (120 segments) has not been synthesized;
  its banks use the same macro shape as before by the RAM wrapper's choice.
- The whole switch in one flat run (`make synth-top`, about 9 GB and 40
  minutes) misses by 1,558 ps, led by paths from `kus_ing` into `kus_voq` and
  inside `kus_voq`. It was measured before the queue, crossbar, ingress and
  receive path changes were merged, and cannot resume after being stopped.
- `make pnr` stops at its cell check for `kus_voq` (244,736 cells at
  `HDR_ENTRIES=184`), `kus_xbar` (its reduced synthesis ran out of memory on
  this machine) and `kus_ing` (sized by the `kus_ing_pkg` constants, which the
  reduced config cannot change). The router, the data link control unit and
  the configuration blocks are laid out, to global route. Equivalence checks
  and gate-level simulation are not built.
- The RAM macro models assume what the macros do on a read and write of one
  address in one cycle; their views do not say.

Formal, models and mutants
- `make formal`: the cell-bank proof `ing_banks` is undecided
  (`formal_ing_banks`). An explicit search of the harness's reachable states
  finds the property holding at 5, 6 and 7 cells a bank; no inductive
  invariant has been found at 6 and abc pdr does not converge. The credit
  proofs are bounded at depth 8, in which the guard decides only once, so
  they never see returned credits advertised while the slot is up; only
  simulation covers that. The exact credit proof (`ing_credit_exact`, about
  40 minutes) is run by hand. The replay buffer and ordering queue proofs are
  not written.
- The commit model cuts the crossbar's scheduling down: a burst ends in the
  first cycle in which it admits nothing, the sink's order queue of bursts and
  the beats are not modelled, and a retry rolls back at once. A probe of it
  found that the crossbar's specification does not say what a transfer
  toward a port that went down and is already back up does, and the model
  takes it as skipped (`doc/model.rst`, case of a frame admitted before
  DL_Down). Its flush-early case and that case have no top-level test,
  because a link cannot come back within the 32-cycle route wait or the life
  of one transfer. The counterexamples of its three new planted faults are
  not yet in `doc/model_tests.rst` and have no top-level test.
- `doc/mutants.rst` still lists earlier results for some rows.

Verification and CI
- `.ci/run` misses the 10-minute aim. The runner now compiles one simulator
  image per testbench and seed and runs up to four rows from it, starts the
  longest runs first and builds the Verilator models at -O1, and lint, elab,
  formal and mutants run beside the tests. The top-level Verilator build is
  still the longest single step, and the minimum build and 47 default-build
  rows run in the simulator only to keep the run shorter.
- The top-level Verilator build is slow: the receive FIFO's packing stage
  alone compiles into one C++ function of several MB. Functions are now split
  at 2,000 statements and compiled in 48 groups, with start-up code at -O0;
  on the loaded machine no clean before and after time of that build was
  taken, and its time limit was raised to two hours.
- `top_dr14` and `top_dr8` failed in Verilator once, before the queue and
  crossbar changes, and have passed in both simulators since. The cause was
  not found. `top_dr14` holds the host's posted credit through a release delay
  drawn at random, so a short draw (about 0.5% of seeds) would let the write
  and the completion through legally and the test would flag it.
- `make coverage` has not completed on the top level: the only merged run
  covers three unit rows (hpc lines 52.3%, lib lines 62.3%), and none of the
  28 covergroups was collected in it.
- `dv/mutants/mutants.tsv` keeps the line numbers of each row at its draw;
  splits of `kus_xbar_src` and `kus_route` have moved several of them, and the
  rows are found by their text.
