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
  held by buffered TLPs taken off at a relink, the partner's InitFC2, UpdateFC,
  TLPs, Acks and Naks taken from the receive beat that completes its InitFC
  record on, UpdateFC with the header
  credits held while the receive FIFO holds more than one beat, ASPM L1 (with
  PM_Active_State_Nak through the local port) and PCI-PM L1 handshakes.
- 64 KB shared ingress buffer per stack with header and data credit
  accounting, malformed-TLP checks and ECRC passed through.
- Routing by address, ID and implicit rules, Type 1 to Type 0 conversion, ACS
  (source validation, translation blocking, P2P redirect, upstream
  forwarding), UR and CA answered by the local port.
- Virtual output queues per ingress slot, egress port and class under the
  PCIe ordering rules with RO and IDO, flush with UR on DL_Down, broadcast.
- Crossbar with several TLPs in flight per source, TLPs packed back to back
  by segment, cell reads staged ahead per payload bank, and cut-through. An
  admission stage is followed by a reservation stage that takes the credits,
  FIFO space and deficit round robin charge, and a retried or dropped TLP is
  refunded. Queue heads and next entries are registers, so one queue is
  admitted in consecutive cycles, and the port state, stack resets and
  arbitration controls are registered once for the crossbar and every queue
  instance.
- One egress buffer of 256 segments per stack, partitioned by the
  bifurcation mode (whole for x16, halves for 2x8, quarters for 4x4) and
  repartitioned only under the stack reset of a re-bifurcation.
- Hot-plug slot control, surprise-down handling and a containment subset of
  DPC, a routing hold at link-up until the port's queues leave flush mode, and
  a re-bifurcation drain timeout. Link Disable, containment and slot power
  take a port to DL_Down whatever its PHY does. A re-bifurcation closes
  routing to the stack at the apply, returns its bridges to reset values and
  releases its containment. APB register block (`include/kus_regs.h`).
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
| `make mutants` | every row of `dv/mutants/mutants.tsv` (the deliberate test bugs, each against its catching test) and the eqy jobs of the rows proved equivalent; prints the counts, and reports the rows of `dv/mutants/known_survivors.txt` without failing |
| `make model` | the Murphi models of `dv/model/` and their planted faults (outside CI) |
| `make coverage` | Verilator line, branch and covergroup coverage per unit against the 90% target and per covergroup bin, with the known gaps of `dv/coverage/known_gaps.txt`; in CI it summarizes the coverage files of the test stage |
| `make synth` | synthesis of the top and every unit for ASAP7 at 600 MHz, slow corner; lists the units that miss the clock without failing on them (outside CI) |
| `make pnr` | the reduced build for layout, then the layout of every unit through detailed route (`PNR_JOBS` units at once) and the equivalence of each routed netlist with its RTL; fails a unit over 40,000 cells, on a failed flow step, an unrouted net, an open, a rule violation, an unconstrained endpoint or input, a missing or negative setup or hold slack at either corner on the extracted wires, or a proof that does not pass (outside CI) |
| `make eq` | the equivalence of the synthesized and laid-out netlists of an existing layout build with their RTL (outside CI) |

`bash .ci/run` runs the tests on six cores with coverage-instrumented
Verilator models, and lint, elab and formal one after another on the other
two. It then summarizes the coverage of the test stage and runs the whole
mutant table, whose baselines are the test stage's own simulator runs. It ends
with the wall and processor time of each stage, the coverage figures, the
mutant counts and a list of everything that failed or is known to fail. Tests
named in `dv/known_failures.txt` run and are reported, and do not fail the
run; units under the coverage target that are listed in
`dv/coverage/known_gaps.txt` are reported the same way, and so are the
mutants of `dv/mutants/known_survivors.txt`. The tools, their versions and
which one runs each step are in `tools/README.rst`.

`make pnr` lays the switch out unit by unit, all from `syn/config.mk` and
`syn/constraints.sdc`, at the reduced sizes of `syn/reduced.mk`. Every unit of
its list is to be laid out under 40,000 cells, with shallower tables where
the full size is larger: `kus_ing` with 184 headers and 512 data cells, `kus_voq`
with 184 headers, the crossbar's credit unit with 8 local FIFO segments, its
source with 8 open-TLP entries and its staging buffer with 16 cells, and the
data link layer at x1. A unit that holds other units of the list (`kus_top`,
`kus_stack`, `kus_stack_slot`, `kus_cfg` and `kus_xbar`) is laid out with them
cut out, and the pins at the cut get the default port budgets. Each child is
laid out once, with the parameters of its own entry. The die of a unit follows
its cell area and its port bits. `kus_ing`, `kus_voq` and the crossbar's
scheduler are still over 40,000 cells at these sizes, so `make pnr` fails them
without a layout (see Known issues). `tools/README.rst` describes the checks of
each layout and the equivalence check of each routed netlist.

## Measured results

Targets are the requirements'. Each figure names the make target or test that
measured it. Simulation figures are from the simulator at seed 1 on this tree
unless a row says otherwise (the Verilator figures are from the test stage of
a local CI run); synthesis figures are from one `make synth` run of this
tree, with the global reset timed as a data input.

| Figure | Target | Measured | Make target or test |
|---|---|---|---|
| Unloaded 64-byte read, ingress to egress PHY interface | at most 48 cycles | 48 cycles in the default and the minimum build: met | `top_latency`, `top_min_latency` |
| Egress beat utilization, memory writes with lengths drawn uniformly from 1 to 128 DW, all stacks x16, 20,000 cycles, worst port | at least 90% | 93.1% in the simulator (ports 0, 1 and 5: 95.1%, 93.1%, 94.7%; 93.9% before the change to the count of open transfers) and 93.9% in Verilator (94.6%, 93.9%, 94.5%; 92.9% before): met | `top_utilization` |
| Egress beat utilization, tray mix (reads a quarter, 4 to 512 bytes, 10-bit tags with up to 512 reads open, completions split at the Read Completion Boundary), worst port | at least 90% | 77.7% (ports 0, 1 and 5: 85.8%, 80.3%, 77.7%): missed, asserted and listed. `top_utilization_mix_floor` holds the worst port to the 77.3% of the tree before the crossbar and queue timing changes, and passes (75.2% before the change to the count of open transfers) | `top_utilization_mix`, `top_utilization_mix_floor` |
| Egress beat utilization, reads a quarter and writes, 4 to 512 bytes, partners with 250 posted and 120 non-posted headers, credits back 30 cycles and Acks 20 cycles after a TLP, completions split at 64 bytes, worst of ports 0, 1 and 5 | at least 90% | 75.1%, 72.5%, 74.3% and 74.5% at seeds 1 to 4 in the simulator (73.8%, 68.7%, 70.8% and 71.1% before the change to the count of open transfers) and 77.6% at seed 1 in Verilator: missed, asserted and listed | `top_utilization_rw` |
| Egress beats, 4x4 to 4x4 peer-to-peer, 512-byte writes at line rate, worst port | at least 90% at every port | 93.7% in Verilator (93.4% before the change to the count of open transfers) and 97.5% in the simulator on the tree before it: met | `top_perf_p2p_x4` |
| Egress beats in 2x8, prompt and 500 ns Acks (DR-4) | at least 90% at both ports | port 1 99.8% and 95.5%, port 3 99.8% and 95.7%: met | `top_perf_x8_acks` |
| Egress beats in 4x4, 500 ns Acks (DR-4) | at least 90% at every port | 88.5%, 89.2%, 88.9%, 89.2% in Verilator (prompt Acks 100.0% at each port): missed and listed | `top_perf_x4_acks` |
| TLPs per cycle on x16 by size (DR-11) | 1.00 up to the line bound | writes of 0 to 64 bytes 1.00; reads 0.57 to 0.59 against a partner with 64 non-posted headers, and 1.00, 0.95, 1.00, 1.00 for reads of 0, 4, 32 and 64 bytes with 256 (0.83 for 128 bytes, the bound of their completions); writes of 128 to 512 bytes at the line bound (`top_perf_reads` measured on the previous tree) | `top_perf_size`, `top_perf_reads` |
| TLPs sent beyond the partner's credits, one maximum TLP of credit, two sources | none | none | `top_perf_one_credit`, `top_model_r3_2` |
| UR for queued non-posted requests after a card is pulled or contained | within 4,096 cycles of DL_Down | 46 to 180 cycles for the last UR, 94 cycles after an out-of-range Ack triggered containment (on the tree before the crossbar and queue timing changes; on this tree `top_surprise_down` and `top_surprise_down_contain` give 74 to 113 at seeds 1 and 2 with port 1 ready in 15% of cycles, and `top_contain` 80 to 87 on the tree before the change to the count of open transfers) | `top_surprise_*`, `top_contain` |
| Throughput kept by the other paths during retrain, link drop, card pull, containment and re-bifurcation | at least 90% | every `top_disturb_*` row passes its check; retrain with host traffic 100.7% and 99.3%, card pull with host traffic 193.6% and 157.1%, card pull 100.1% and 156.5% (on the tree before the crossbar and queue timing changes; on this tree the retrain gives 100.0% and 100.7%) | `top_disturb_*` |
| Re-bifurcation while completions and writes toward the stack are in the crossbar, swept over the cycle of the stack reset | no cell freed twice, credits back at idle | 24 trials at seeds 1 and 2 pass | `top_race_rebif` |
| Receive storms, 20 to 52-byte TLPs against a stalled egress, FIFO peak at x16/x8/x4 | no loss, within the bounds of `doc/dll.rst` (8,098/4,049/2,025 bytes) | no loss; 36-byte peaks 3,816/2,016/1,144 bytes | `top_rx_storm_x16`, `_x8`, `_x4` |
| Receive FIFO peak with credits returned while it holds data, then a phase of 104-byte frames, x16/x8/x4 | one beat plus 11.32 bytes per posted header credit plus the PHY model's 256 banked bytes | 3,816/2,016/1,224 bytes in the simulator (1,240 at x4 on the tree before); x4 misses its 1,194 and is listed; 4,320/3,276/1,692 with the guard tied low on a copy | `top_rx_release_guard_x16`, `_x8`, `_x4` |
| Routing open for a downstream port after DL_Up | within 36 cycles | 36 cycles from the data link layer's DL_Up | `top_linkup_first_tlps` |
| Rules of stack resets, containment, the configuration space and the data link layer | as `doc/interface.rst`, `doc/registers.rst` and `doc/config_space.rst` state them | 95 rows pass in the simulator at seed 1; each row written for a mend failed on the tree before it, and the replay and DL_Feature edge rows (`top_dll_replay_*`, `top_dll_edge_feature*`, `top_dll_edge_init1*`) passed there too | `top_resets_*`, `top_conform_*`, `top_dll_*` |
| Worst setup slack at 600 MHz, ASAP7 slow corner, per unit, global reset timed | at least 0 ps | met: `kus_route` +16.0, `kus_csr` +101.0, `kus_hpc` +163.6, `kus_cfg` +21.9, `kus_stack` +703.5, `kus_stack_bif` +160.5, `kus_stack_slot` +693.0, `kus_stack_ur` +82.6, `kus_stack_rxmap` +185.0, `kus_stack_rb` +415.3, `kus_dll_rx_dllp` +85.3, `kus_dll_rx_filter` +32.5, `kus_dlcm` +25.9, `kus_dll_tx` +53.2, `kus_stack_egress` +70.7, `kus_top` +687.5, `kus_xbar` +492.9 (its own wiring and beat multiplexers); missed: `kus_xbar_stage` -641.6, `kus_xbar_src` -397.2, `kus_xbar_credit` -226.2, `kus_ing` -185.1, `kus_dll_rx_fifo` -149.6, `kus_dll_rx` -93.0, `kus_xbar_sched` -52.4, `kus_voq` -18.2; every path from the reset meets. `kus_xbar_src`, `kus_xbar_sched`, `kus_xbar_stage` and `kus_voq` were synthesized again at full size after the change to the count of open transfers, by `make pnr-synth` with those four names alone as `PNR_UNITS`; the other figures are from `make synth` of the tree before that change, which left their RTL as it was. The crossbar is synthesized as five units, each timed at its pins with the port budgets (the whole crossbar missed by 1,195.2 ps on the tree before, and `kus_voq` by 339.2 ps) | `make synth` |
| Worst setup slack of the whole default build in one flat run | at least 0 ps | -1,111.0 ps (-967.0 by the layout estimate), over 20,000 failing endpoints, 3.99 M cells and 1,046 RAM macros, 2,149 s on two threads; the worst paths are the crossbar's, from an arbiter's owner register into the burst slot registers in 62 logic levels (-715.9 ps on the previous tree, whose worst path was the egress buffer's read address) | `make synth-top` |
| Layout of every unit of the reduced build through detailed route, slow (WC) and fast (BC) corners on the extracted wires, global reset timed | every net routed, no rule violation, no negative setup or hold slack at either corner, each routed netlist proved equal to its RTL | 18 of 26 units pass with no unrouted net, open, rule violation or unconstrained endpoint, among them `kus_dll_rx` (WC setup +11.27 ps), `kus_route` (+16.04), `kus_dlcm` (+25.67), `kus_xbar_credit` (+2.03), `kus_cfg_exec` (+62.64) and `kus_cfg` (WC setup +37.54, hold +67.75; BC setup +183.21, hold +7.41); fail: `kus_stack_rxmap` WC setup -96.87, `kus_xbar` -475.85 (BC -99.76), `kus_xbar_src` -282.81, `kus_xbar_stage` -366.31 (BC -66.48), `kus_stack` -471.46 setup and -326.05 hold at WC (a run of that unit alone; its run in this build had not ended when these figures were taken), and `kus_ing`, `kus_voq` and `kus_xbar_sched` over 40,000 cells without a layout. `kus_xbar`, `kus_xbar_src`, `kus_xbar_credit`, `kus_xbar_sched` and `kus_cfg` were laid out again on this tree (`PNR_LAYOUT_UNITS`), and the other figures are of the tree before the change to the count of open transfers, which left their RTL as it was. On this tree the equivalence check proved `kus_xbar_credit` and `kus_cfg`, could not flatten the wrapper of `kus_xbar` and found no answer for `kus_xbar_src` in 2,807 s. Run on the tree before the crossbar and queue changes, it proved 13 units and failed `kus_dll_tx` (no answer in 877 s) and the three cut parents `kus_stack`, `kus_stack_slot` and `kus_top` (their wrappers could not be flattened): missed | `make pnr` |
| Proofs | decided | 7 of 8 pass: `ing_place` by induction, `dll_replay_counts` without a bound (abc pdr), and bounded with abc bmc3 `ing_credit` (depth 8), `ing_credit_return` (depth 14, past the first return advertised while the slot is up at step 13, one start a beat), `dll_replay` (depth 21, with REPLAY_TIMER 1 so that a time-out is reached at step 14), `voq_order` (8 entries, both paths, depth 9; 8 queued entries first at step 11), `ing_track` (depth 8); `ing_banks` undecided by SymbiYosys (a complete search of its reachable states at 8 cells a bank, `dv/formal/bank_reach.c`, run by hand, finds no negative space in 25,420,710 states) | `make formal` |
| Murphi models | under 5 minutes each, every planted fault caught | Ack/Nak 2,287,528 states in 45 s, commit pipeline 134,319 states in 39 s, 11 of 11 planted faults caught (not run again on this tree) | `make model` |
| Mutants (deliberate test bugs), 32 rows | every row killed or proved equivalent, at most two waived | 23 killed, 4 proved equivalent by eqy (m20, m22, m27, m30), 2 waived (m29, m34), 3 known survivors (m15, m17, m32), none undecided; the whole table in a local CI run of this tree, 2,920 s of processor time with its baselines from that run's test stage | `make mutants` |
| Line and branch coverage of the RTL, test stage's Verilator rows | 90% of lines and of branches per unit | lines 98.2% (5,677 of 5,783) and branches 96.9% (2,660 of 2,746) over 178 Verilator runs of a local CI run of this tree, no exclusions; `cfg` branches 95.9% (188 of 196) and `lib` branches 96.2% (102 of 106); every unit at 90% but `hpc` lines 73.6% (its unreached lines are property declarations and assertions), `lib` lines 84.0% (constant functions that run at elaboration) and `route` branches 88.9% (eight untaken branches, listed in `dv/coverage/known_gaps.txt`) | `make coverage` |
| Cover points of `dv/tb/kus_tb_cov.svh` | every bin | 318 of 326 bins (97.5%); missed: IDO and RO passes of a posted write, the DLCMSM leaving DL_Feature or DL_Init2 for DL_Inactive, the switch's non-posted data credits exhausted and refilled, a reset of stack 2 under traffic and an upstream hot reset when idle | `make coverage` |
| CI time | about half an hour | 4,325 s for a local `.ci/run` of this tree, 32,798 s of processor time on 8 cores, 511 passed and the listed failures: missed | `.ci/run` |

## Limits

- Routing makes one decision per cycle per stack, 600 million TLPs per second.
  That matches a x16 link for TLPs of 105 link bytes or more (a 64-byte write
  reaches 84% of line rate).
- PCIe flow control is per ingress port, so while one port retrains, traffic
  held for it fills its sources' buffer share in about 4 us at an even share of
  a x16, after which other paths from those sources stall.
- The timer limits are registers in core clock cycles; their reset values and
  the reasoning behind them are in `doc/registers.rst`.

## Known issues

Tests listed in `dv/known_failures.txt` are named here with their reason.

Timing (600 MHz, slow corner, `make synth`, global reset timed as a data input)
- `kus_xbar_stage` -641.6 ps: from the front `i_cf` through the choice of the
  packing window and of the oldest unread cells into the slot states `st_r`,
  26 logic levels. The boundary between the staging buffer and its source is
  not registered.
- `kus_xbar_src` -397.2 ps: from the open-TLP table's cell counts `d_ncell`
  through the packing decision into the cell generator's entry pointers, 38
  logic levels.
- `kus_xbar_credit` -226.2 ps: from the release input `i_rel` into the data
  credit counts `data_avail_r`, 28 logic levels.
- `kus_xbar_sched` -52.4 ps: from an arbiter's owner register into the burst
  slot register `bslot_r`. The figure moves by tens of picoseconds with
  unrelated edits (-151.7 ps before the reservation's port got its own
  decoded register). The sources decide the turn pop and the retry
  that the scheduler reads in the same cycle, so that boundary cannot be
  registered without a cycle at every hand-over of a sink.
- `kus_voq` -18.2 ps: from `i_xfer_slot` into the read address of a node RAM,
  18 logic levels.
- `kus_ing` -185.1 ps: from the parsed TLP register into the header bank
  select, 37 logic levels, and from the release tracker's read tag into its
  hit flags (-178.6 ps, 6 levels after a RAM read).
- `kus_dll_rx_fifo` -149.6 ps after two attempts: from the gather stage's
  carried flag into the drain's slot ranks, 28 logic levels (-91.7 ps with the
  reset untimed).
- `kus_dll_rx` -93.0 ps, 25 failing endpoints: from `i_purge` through the
  flush into the LCRC pipeline's carry registers, 12 logic levels, where one
  net drives 24 loads (+254.8 ps on the tree before, and -166 ps in a trial
  version, with no change to that logic). The NEXT_RCV_SEQ loop of the
  sequence stage, which missed by 94.0 ps and then by 188.6 ps after the
  receive-beat mend, now meets by 143 ps or more.
- `kus_dll_tx` meets by 53.2 ps, from the replay reader's head select
  (107 loads) through the arbitration into stage B, 23 logic levels. Logic
  variants that behaved the same moved the unit between -125.6 and +53.2 ps
  (-19.6 ps before the write pointer was taken from the per-take values that
  the other pointers use), so its margin is not a reliable one.
- `kus_dlcm` meets by 25.9 ps, from the received FC values into the InitFC
  offer registers, 18 logic levels.
- `make synth-top` misses by 1,111.0 ps on the crossbar's own worst path
  (reset untimed, not run again); synthesis relaxes the whole clock at a miss
  this size, so the paths between units behind it were not listed, and the
  input delays of `syn/constraints.sdc` have not been checked against their
  drivers in a flat run.
Layout (`make pnr`, ASAP7, 600 MHz, slow and fast corners, not run again in
full after the last change)
- `make pnr` fails. The port delays of the constraints are taken from the
  clock edge at `i_clk`, while the registers and macros inside a unit see it
  only after the clock tree, so every port path of a large unit is charged
  with the tree's latency. In `kus_stack` the tree reaches its sinks after 351
  to 614 ps, and its layout ends at -471.46 ps setup and -326.05 ps hold at WC
  at the write ports of the egress buffer macros, where the hold buffers of
  one input lie on the setup path of another. `kus_stack_rxmap` misses by
  96.87 ps from `owner` to `o_phy_tx_beat`, on a die sized for its 16,500
  port bits. Tree settings and a repair after detailed route did not close
  either. The constraints were not changed.
- The crossbar is laid out as five units. `kus_xbar` (-475.85 ps WC and
  -99.76 ps BC),
  `kus_xbar_src` (-282.81 ps) and `kus_xbar_stage` (-366.31 ps) miss, and
  `kus_xbar_sched` has 99,359 cells. The change to the count of open
  transfers made two of these worse, and no repair has been tried yet. On the
  tree before it the same flow gives `kus_xbar` -349.17 ps (BC -65.41) and
  `kus_xbar_src` -234.85 ps. The worst path of `kus_xbar` runs from a source's
  `o_beat_valid` at the cut to `o_eg_beat`, through the beat multiplexer
  alone, whose logic the change left as it was, on a die of the same size.
  The eight new pins of the open-count look-ahead moved the placement of the
  pins, which is the likely cause; this was not confirmed. That of
  `kus_xbar_src` runs from the table's base pointer `bp_r` through the packing
  decision to `o_retry_now`, 29 logic levels, where synthesis of the reduced
  unit went from -202.5 ps to -286.8 ps although that logic is unchanged.
- `kus_ing` (225,616 cells) and `kus_voq` (249,698 cells) are not yet split
  into units under 40,000 cells, so they have no layout. A split of the
  ingress buffer into five units and a rework of its failing paths were begun
  and not finished, and neither was a rework of the receive FIFO; none of it
  is in this tree.
- The equivalence check cannot yet flatten the wrappers of `kus_stack`,
  `kus_stack_slot` and `kus_top`, and found no answer for `kus_dll_tx` in
  877 s. A child unit is laid out once, at the parameters of its own entry
  (`kus_stack_slot` at one of its three widths, for example).
- The gate-level run of a top-level test from unknown values (`make gates`)
  was built beside this tree and is not part of it.

Throughput
- Tray mix (`top_utilization_mix`, listed): 77.7% on the worst port. The
  scheduler counts a source's transfers open in the queues as `kus_voq` does,
  from the start to the end, and credits a commit or drop that leaves in the
  next cycle, so short TLPs no longer wait for their count. On an earlier
  tree the host's partner waited for the switch's credits in 4,999 of 20,000
  cycles, 4,388 of them for completion headers, and a probe in a scratch copy
  of the testbench found the upstream ingress holding 201 to 254 of its 320
  completion headers in buffered TLPs. The 64-byte completions wait for the
  crossbar, whose rate for short TLPs (one admission a cycle per source, one
  TLP start a beat per sink) is the suspected limit; this was not confirmed.
- Read and write mix with the partners' credits and Ack and credit delays of
  `top_utilization_rw` (listed): 72.5% to 75.1% on the worst port at seeds 1
  to 4, with the partners held for the switch's credits in 15% to 21% of the
  cycles at seed 2. The limit has not been traced.
- `top_utilization` fell from 93.9% to 93.1% in the simulator with the change
  to the count of open transfers (and rose from 92.9% to 93.9% in Verilator);
  it still meets its 90% target.
- 4x4 with 500 ns Acks (`top_perf_x4_acks`, listed): each partner holds 15
  frames unacknowledged, the 8 KB replay bank of a x4 port (32 KB per x16, as
  required). A 532-byte frame takes 17 segments. The switch's own share of the
  Ack loop is 18 to 20 cycles by the RTL, and 4 to 7 of them would have to go.
- The credit-release guard costs rate where small TLPs arrive faster than the
  receive FIFO drains: 481 and 237 36-byte writes in 600 cycles at x8 and x4,
  against 600 and 299 with the guard tied low on a copy.
- A queue whose entries pass posted entries by RO or IDO admits about two of
  every three cycles, because a non-posted request or completion that has
  just moved up to the next place is shown only in its clear prefix.

Cut-through
- No cut-through corner row reaches its corner on this tree
  (`top_ct_drop_x16`, `top_ct_badlcrc_x16`, `top_ct_drop_x4`,
  `top_ct_badlcrc_x4` and their `_anydw` rows, listed). The start rule
  depends on the source link alone and lets a x16 write start with at most
  one beat to come, which needs 8 GT/s or faster, where a 512-byte write
  arrives in 20 cycles, while a header needs 32 cycles from the PHY to the
  admission. At 8 GT/s the unloaded copy leaves port 0 at 67 cycles
  (`CT_MARGIN` 1) and 62 (0) against a last DW at 20; from x4 at 32 GT/s it
  leaves at 77 to 78 against 32, later than on the previous tree, where the
  x4 rows reached their corners (the cause was not traced). So the copy of a
  maximum write starts after its last DW on every link, and the nullify path
  of a cut-through copy is tested only in the crossbar's unit test. At
  2.5 GT/s a x16 write is stored whole as specified
  (`top_ct_drop_x16_2g5`, `top_ct_badlcrc_x16_2g5` pass).
- A transfer admitted before DL_Down whose frame starts after the port is
  back up is written whole to the new link outside its credit counts; the
  RTL relies on a retrain taking longer than a transfer stays open
  (`doc/model.rst`). No test covers it, and the commit model still ends such
  a transfer in a drop while the RTL now retries it into the flush (R5-1).

Receive path and data link layer
- The unloaded 64-byte read meets the 48-cycle limit with no cycle to spare.
- `top_rx_release_guard_x4` (listed): with the 104-byte phase the x4 FIFO
  peaks at 1,224 bytes against 1,194 (1,240 on the tree before); 2 posted header credits came back while
  it held 230 DW. Whether the guard released credits above one beat was not
  determined.
- A rewind after a bad LCRC empties the receive FIFO, so the TLPs behind the
  failed one are dropped there instead of at the sequence stage. Rows lost to
  an overflow are counted in `PORTp_RX_FIFO_LOST`, tested only by forcing the
  overflow pulse (`top_rx_fifo_lost`). A filter rewind drops TLPs inside the
  filter, which the unit test reaches only when idle.
- The receiver does not keep the order of DLLPs and TLPs inside one receive
  beat, so the beat that completes the partner's InitFC record counts as
  received in FC_INIT2 as a whole (`doc/interface.rst`, Flow control). A TLP,
  Ack or Nak ahead of the completing InitFC in that beat is taken, which a
  partner that follows the protocol never sends. When the record is complete
  before the port's own InitFC1 set is sent, the beats received until then
  stay not live, and their InitFC2s, TLPs and Acks are not taken.
- A packet cut by a global reset is not completed by the switch; a PHY that
  keeps its link through the reset must end it with EDB.
- With Scaled FC a partner can be offered up to one scale unit less than its
  share at idle, and an UpdateFC carries the allocation of two cycles before
  it is sent.
- Each DLLP reaches the PHY one cycle after its offer register, and one DLLP
  kind is sent at most every two cycles.
- An Ack or Nak of an old link that reaches a port after it has entered
  FC_INIT2 is still reported out of range. A partner that sends its DLLPs in
  order cannot do this, because its old Acks come before its InitFC1 DLLPs.
- A replay that lasts longer than REPLAY_TIMER with its Acks lost times out
  as soon as it ends, so with a limit shorter than a replay one new TLP is
  sent between replays. An Ack that names a TLP still in the transmit
  pipeline stops REPLAY_TIMER as if no TLP were sent.
- An Ack that leaves some TLPs unacknowledged lets a replay run to its end,
  which resends the acknowledged ones from freed replay buffer space. That
  space is not rewritten during a replay, because no new TLP is taken while a
  replay is due or running.

Queues, ingress and configuration
- The head and next valid flags of `kus_voq` are a few gates after registers
  and fall in the cycle of a retry end; the entries themselves are registers.
- The flush walk of `kus_voq` pops one queue at most every four cycles, a
  bound of 3,008 cycles per instance against the 4,096-cycle limit.
- The ingress tracker and the held release list are rings with no proved
  bound on their occupancy; their assertions check it.
- After a re-bifurcation drain timeout the stack waits for its UR channel to
  empty, and the local port's UR completions need credits from the
  requester's port, so a port that returns no credits can hold the stack in
  quiesce past the limit. No test covers this case.
- During a re-bifurcation, a link partner that ignores the link disable keeps
  its slot DL_Active until the drain limit, and the TLPs it sends until then
  are forwarded. Routing sends it nothing from the apply on.
- A slot pin that rises during a re-bifurcation's stack reset is not tested.
- `top_sbr_mid` (listed): after the Secondary Bus Reset of bridge 0 clears
  the downstream bridges' bus numbers, completions of peer-to-peer reads
  still in flight go to port 0, as `doc/interface.rst` routes a completion
  whose bus is in no range, but the host model rejects them and the
  reference model does not predict that route. It fails with the queue or
  the ingress changes alone, whose timing leaves such a completion in flight,
  and passed on the tree before them by timing.

Verification
- Proofs: `voq_order` reaches 8 queued entries only at step 11 and runs to
  depth 9 (abc bmc3 does not reach 12 in time, abc pdr does not converge);
  `ing_credit_return` checks one start a beat, and several starts through a
  return only in simulation; `ing_banks` is undecided in `make formal`
  (`formal_ing_banks`, listed).
- The credit proofs advertise every allocated credit, so a receiver overflow
  against an advertised limit below the allocation is checked only by the
  ingress unit test and `top_dll_rx_overflow`. `dll_replay` ties the retrain
  hold low, so it does not reach the replay stop at a REPLAY_NUM rollover.
- `top_dll_l1_ack_first` sees only the first PM_Request_Ack, because the PHY
  model drops its transmit ready once it starts L1 entry, and
  `top_dll_rollover_cut` accepts frames up to 12 cycles after the retrain
  request, where the rule allows none after the frame in progress.
- `top_conform_ack_purge` takes the link down by a card pull only and sends
  Acks, not Naks. `top_dll_disable_acks` sends Acks and Naks through a Link
  Disable with a PHY that keeps PL_LinkUp high, and `top_dll_rebif_acks`
  through the expiry of a re-bifurcation drain timer with cards that ignore
  the link disable. Acks in flight at containment or slot power off are not
  tested. The PHY model reports an idle transmit beat inside a packet when a
  port cuts a frame at DL_Down while its link stays up, unless the row sets
  `drop_cut_frames`, which the older `ignore_disable` rows do not.
- Signaled System Error is tested through an unsupported request reported
  with ERR_NONFATAL only. The switch model allows the bit once SERR# Enable
  has been set and never requires it, so the set case rests on the tests' own
  checks.
- `dll_replay` reaches a time-out but, within its depth, no replayed frame
  after it and no second replay, and an Ack of every TLP only in the start
  cycle of a replay; the Ack of every TLP in mid-replay is reached at the top
  level by `top_dll_replay_ack_all_*` and `top_rollover_mid_replay`, and a
  REPLAY_NUM rollover inside a replay by `top_dll_replay_rollover_*` and
  `top_dll_rollover_cut`. The transmit monitor allows a replay at most 64
  cycles after an Ack, which a x1 link, whose transmit pipeline takes about
  620 cycles, could exceed legally, and it takes a replayed frame that ends
  after an Ack of every TLP as a replay still open unless the row sets
  `full_ack_ends_replay`, which only the `top_dll_replay_*` rows do. The
  specification gives no latency from an Ack or Nak to the link, so the
  replay rows use their own allowance (16 cycles and 12 beat times), which at
  x1 cannot tell a slow pipeline from a legal one. A Nak that names the
  newest TLP during a replay is not specified or tested.
- The transmit arbiter's rewritten buffer check was compared with the former
  one cycle by cycle in a scratch testbench outside the tree, which never
  brought the replay buffer within 99 segments of full; the full buffer is
  reached only by the data link unit tests.
- Data Link Layer Link Active is read by the host's configuration reads, so
  the initialization rows sample it some tens of cycles after their
  16-cycle bound; the upstream port has no such bit, and its rows judge
  DL_Active by the switch's InitFC2 DLLPs stopping. No cover bin counts the
  step from FC_INIT1 straight to DL_Active.
- `xbar_r5_2` reaches one commit waiting at a retry, never two, and no test
  measures the share that a deficit refund restores.
- The switch model learns of a TLP only when the switch acknowledges it, lets
  a local TLP made within 400 ns of a slot-event MSI leave ahead of it, and
  lets only TLPs acknowledged after a configuration write use the new value,
  which is narrower than the specification.
- Reads in the traffic tests accept the bytes at their issue or after any
  later write to them, because a posted write may legally pass a read that
  waits for credits.
- The rows of `dv/suites/top_spec.tsv`, `top_audit.tsv`, `top_resets.tsv`,
  `top_conform.tsv` and `top_dll.tsv` run in the simulator only; two top-level rows run `kus_top` in four states from X
  (`top_cov_x_x16_basic`, `top_cov_x_rx_min_phase`), every other one in two
  states from random values.
- `kus_drr_arb` is kept in the library and tested by its unit bench
  (`lib_drr_arb` rows), but no unit of the design instantiates it since the
  crossbar got its own arbiter. The crossbar's unit row `xbar_short_rate`
  asserts one admission a cycle toward a port; toward the local sink, whose
  FIFO holds 32 segments, three- and four-segment TLPs were seen at 0.81 a
  cycle in a scratch run, which is not asserted because no rate is specified
  for that sink.
- Mutants m15, m17 and m32 survive and are listed in
  `dv/mutants/known_survivors.txt` with their reasons; m29 and m34 are the two
  waivers. The table keeps each row's line number at its draw and finds rows
  by their text.
- Coverage (`make coverage` on the Verilator runs of a local CI run of this
  tree): `hpc` lines, `lib` lines and `route` branches stay under 90%, and
  eight cover bins are missed, each listed with its reason and lines in
  `dv/coverage/known_gaps.txt`. Toggle coverage is not collected, and the
  summary skips Verilator's cover property points.
- CI misses its half-hour aim (see Measured results). The test stage is most
  of it, the 37 data link rows added with the receive-beat mend and the replay
  corners take 17% of its summed run time, and the coverage build of the
  top-level Verilator model is its longest single step.
