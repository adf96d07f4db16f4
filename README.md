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
  held by buffered TLPs taken off at a relink, UpdateFC with the header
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
  by segment, cell reads staged ahead per payload bank, credits and FIFO space
  reserved at admission, deficit round robin and cut-through. Queue heads are
  shown two deep (head and next entry), so one queue is admitted in
  consecutive cycles from a registered start, and the port state, stack
  resets and arbitration controls are registered once for the crossbar and
  every queue instance.
- One egress buffer of 256 segments per stack, partitioned by the
  bifurcation mode (whole for x16, halves for 2x8, quarters for 4x4) and
  repartitioned only under the stack reset of a re-bifurcation.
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
| `make mutants` | every row of `dv/mutants/mutants.tsv` (the deliberate test bugs, each against its catching test) and the eqy jobs of the rows proved equivalent; prints the counts, and reports the rows of `dv/mutants/known_survivors.txt` without failing |
| `make model` | the Murphi models of `dv/model/` and their planted faults (outside CI) |
| `make coverage` | Verilator line, branch and covergroup coverage per unit against the 90% target and per covergroup bin, with the known gaps of `dv/coverage/known_gaps.txt`; in CI it summarizes the coverage files of the test stage |
| `make synth` | synthesis of the top and every unit for ASAP7 at 600 MHz, slow corner (outside CI) |
| `make pnr` | the reduced build for layout, and the layout of its units up to global route (outside CI) |

`bash .ci/run` runs the tests with coverage-instrumented Verilator models,
with lint, elab, formal and the whole mutant table beside them, then
summarizes the coverage of the test stage. It ends with the wall time of each
stage and of each Verilator model build, the coverage figures and the mutant
counts. Tests named in `dv/known_failures.txt` run and are reported, and do
not fail the run; units under the coverage target that are listed in
`dv/coverage/known_gaps.txt` are reported the same way. The tools, their versions and which one runs each step are in
`tools/README.rst`.

## Measured results

Targets are the requirements'. Each figure names the make target or test that
measured it. The simulation figures are from the simulator, seed 1, on a
machine shared with other runs; the synthesis figures are from `make synth`
run one unit at a time (see Known issues for what that leaves out).

| Figure | Target | Measured | Make target or test |
|---|---|---|---|
| Unloaded 64-byte read, ingress to egress PHY interface | at most 48 cycles | 48 cycles, default and minimum build: met | `top_latency`, `top_min_latency` |
| Egress beat utilization, writes of 4 to 512 bytes, all stacks x16, 20,000 cycles, worst port | at least 90% | 94.1% in the simulator on the landed tree (ports 0, 1 and 5: 94.7%, 94.1%, 94.6%), and 93.7% in Verilator on the merged tree before its last fixes, in the local `.ci/run` (the fixes touch only stack mode changes) | `top_utilization` |
| Egress beat utilization, tray mix (reads a quarter, 4 to 512 bytes, 10-bit tags with up to 512 reads open, completions split at the Read Completion Boundary), worst port | at least 90% | 77.4% (ports 0, 1 and 5: 83.1%, 79.6%, 77.4%), seed 1, simulator, on its test branch before the merge: missed, asserted and listed; 55.5% with 16 open reads | `top_utilization_mix` |
| Egress beats, 4x4 to 4x4 peer-to-peer, 512-byte writes at line rate, worst port | at least 90%, asserted at every port | 98.4% in the simulator on the landed tree (seed 1), with the partitioned egress buffer; 91.7% in the simulator and 93.0% in Verilator before it | `top_perf_p2p_x4` |
| Egress beats in 2x8 with Acks at a 500 ns round trip against 60-cycle Acks (DR-4) | at least 90%, asserted at both ports | with the partitioned egress buffer, prompt and 500 ns Acks: port 1 99.8% and 95.5%, port 3 99.8% and 95.7%, in the simulator on the landed tree and in Verilator on the merged tree before its last fixes; no replay; port 3 was 63.0% and 68.0% with its 34-segment FIFO | `top_perf_x8_acks` |
| Egress beats in 4x4 with Acks at a 500 ns round trip (DR-4) | at least 90%, asserted at every port | prompt Acks 100.0%, 98.2%, 100.0%, 100.0%; 500 ns Acks 88.1%, 88.2%, 88.8%, 88.4% (simulator and Verilator, seed 1, before the merge): missed, held by the 8 KB replay bank of a x4 port (Known issues) | `top_perf_x4_acks` |
| TLPs per cycle on x16 by size (DR-11) | 1.00 up to the line bound | writes of 0 to 64 bytes 1.00; read requests 0.58 to 0.60 where the egress partner offers 64 non-posted headers (`top_perf_size`), and with 256: 1.00, 0.95, 1.00 and 1.00 for 0, 4, 32 and 64 bytes and 0.83 for 128 bytes, bound by their completions on the host link (`top_perf_reads`, asserted at 95% of the bound, seed 1, simulator, before the merge); writes of 128 to 512 bytes at the line bound | `top_perf_size`, `top_perf_reads` |
| TLPs sent beyond the partner's credits, one maximum TLP of credit, two sources | none | none | `top_perf_one_credit`, `top_model_r3_2` |
| Posted writes sent while completions are held, ingress unit, seeds 1 to 50 | 1,000 of 1,000 | 1,000 on every seed | `ing_unit` |
| UR for queued non-posted requests after a card is pulled | within 4,096 cycles of DL_Down | 46 to 180 cycles for the last UR; requests the data link layer had taken count as sent and get none | `top_surprise_*`, `top_contain`, `top_min_contain` |
| Throughput kept by the other paths during retrain, link drop, card pull, containment and re-bifurcation, sources at line rate | at least 90% | every `top_disturb_*` row passes its 90% check; retrain with host traffic 100.7% and 98.6%, card pull with host traffic 192.7% and 159.9%, card pull 101.0% and 158.5% | `top_disturb_*` |
| Relink with TLPs still buffered (DR-6) | whole share back at idle | InitFC 112 of 1,636 posted data credits, 320 of 320 headers and 2,048 of 2,048 at idle | `top_dr6` |
| Re-bifurcation with an egress stalled past `BIF_DRAIN_LIMIT` | no hang | stack back 3,128 cycles after a 3,072-cycle limit | `top_bif_timeout` |
| Re-bifurcation while completions and writes toward the stack are in the crossbar, swept over the cycle of the stack reset | no cell freed twice, credits back at idle | 24 trials per seed pass at seeds 1 and 2 in the simulator (seed 1 in Verilator before the tracker's release compare was registered); the ingress before its fix fails seed 1 in trial 8 | `top_race_rebif` |
| Admission hazards at the ports: bad LCRC, malformed end and link drop of a TLP queued behind a head waiting for credits; two sinks granting one source; a surprise down swept over a read's way to the egress | each TLP delivered the expected number of times and in order, every read answered once | 33, 33 and 49 trials; 5,581 TLPs with no ordering error; 79 URs, the last 56 cycles after DL_Down, on the single-cycle admission before the merge (both simulators) | `top_adm_*` |
| Receive storms at line rate, 20/24/36/52-byte TLPs spending every header credit against a stalled egress, FIFO peak at x16/x8/x4 | no loss, within the bound of `doc/dll.rst` (8,098/4,049/2,025 bytes) | no loss, credits restored; 36-byte peaks 3,816/2,016/1,144 bytes | `top_rx_storm_x16`, `_x8`, `_x4` |
| Receive FIFO peak, 36-byte storm against an egress stalled and then released in steps, credits spent as soon as they return, x16/x8/x4 | within one beat plus 11.32 bytes per posted header credit and the PHY model's 256 banked bytes, and within the bound of `doc/dll.rst`; no loss, credits restored | 3,816/2,016/1,144 bytes with the credit-release guard, against 4,320/3,276/1,692 on a copy with the guard input tied low | `top_rx_release_guard_x16`, `_x8`, `_x4` |
| Receive front end alone, 36-byte storm and 16 DLLPs and 7 TLP starts per x16 beat at every DW phase | within the bound | 8,064/4,032/2,016 bytes | `dll_front_*` |
| Receive FIFO peak with every Ack lost for one REPLAY_TIMER period under a 36-byte storm, then every credit spent, x16 (R3-1) | within 8,098 bytes, no loss | 4,284 bytes, one replay of 956 frames, no loss | `top_rx_ack_loss` |
| Receive FIFO peak in a Nak loop under a 36-byte storm, x16 (R3-1) | within 8,098 bytes, no loss | 4,140 bytes, 22 Naks and 22 replays, no loss | `top_rx_nak_loop` |
| Posted writes while 24 completions toward port 5 are held for 20,000 cycles | every write delivered | every write delivered within 64 cycles of the sources stopping | `top_rx_cpl_hold`, `top_min_rx_cpl_hold` |
| Routing open for a downstream port after DL_Up | within 36 cycles | 35 cycles | `top_linkup_first_tlps` |
| UR for requests left in a stack at the re-bifurcation drain timeout | within 4,096 cycles | 48 of 48 reads answered, the last 74 cycles after the links went down | `top_bif_timeout_ur` |
| Worst setup slack at 600 MHz, ASAP7 slow corner, per unit | at least 0 ps | met: `kus_route` +36.7, `kus_csr` +50.9, `kus_stack_rb` +683, `kus_hpc` +207, `kus_stack` +709.0, `kus_stack_bif` +655, `kus_stack_slot` +700.9, `kus_stack_ur` +82.9, `kus_stack_rxmap` +186, `kus_stack_ebuf` +0.6 (+4.0 by the layout estimate), `kus_dll_rx_dllp` +85.8, `kus_cfg` +125.3, `kus_dll_rx_filter` +77.7, `kus_dlcm` +7.5 (+68.0; -20.0 before the UpdateFC base was taken off the room limit as it is registered); missed: `kus_xbar` -1,311.7 (-938 by the layout estimate, 9,746 failing endpoints, from the start register through the next-entry selection and the admission into the deficits; -1,088.5 with the threshold table and the registered shared inputs but before the start register, -1,009.9 before the staged admission; the per-queue next-entry select that followed has not been synthesized), `kus_voq` -267.4 (+8.0; -293.2 before the staged admission), `kus_ing` -359.5 (-18.0; from the tracker's free-entry offer, 45 logic levels; -183.8 before the release hold), `kus_dll_rx_fifo` -203.9 (+35.0; -162.7 for the tree before the idle-beat change, on the same drain paths), `kus_dll_tx` -158.6 (+63.0; -502.7 before its DLLP offer registers, head markers, stage-B placement and registered replay RAM pins), `kus_dll_rx` -98.1 (+16.0), `kus_stack_egress` -3.3 (-68.8 with its write inputs timed as outputs of the stack's crossbar write register, 0.0 by the layout estimate; +58.7 before the partitioned buffer). Each figure was taken on the branch of the last change to its unit, one unit at a time, before the branches were merged; `kus_hpc`, `kus_stack_bif`, `kus_route`, `kus_cfg`, `kus_csr` and `kus_dll_rx` were not measured again after their last changes | `make synth` |
| Worst setup slack of the whole default build in one flat run | at least 0 ps | -715.9 ps (-468.0 by the layout estimate), over 20,000 failing endpoints, 3.92 M cells and 1,046 RAM macros, 23 minutes and 10.3 GB on this machine, measured on the merged tree before the crossbar took its bifurcation mode from a register. The worst path runs from the egress read word register of the upstream stack's slot 0 (`rd_word_r`) to the read address pins of its egress buffer macros in 6 logic levels, a fan-out to the macros of a quarter; synthesis relaxes the whole clock at a miss this size, so the paths between units behind it were not listed, and the input delays of `syn/constraints.sdc` were not checked against their drivers in this run | `make synth-top` |
| Router and data link control unit after layout, global route | no negative slack | router setup +45.4 ps, hold +7.4 ps; `kus_dlcm` setup +30.1 ps, hold +0.04 ps | `make pnr` |
| Proofs | decided | `ing_place` proved by induction; `dll_replay_counts` (replay buffer sequence numbers and Acks, 8 entries) proved without a bound (abc pdr); bounded with abc bmc3: `ing_credit` to depth 8 (a return advertised while the slot is up needs depth 13), `dll_replay` (replay order and content, 8 entries) to depth 21, `voq_order` (ordering queues at 8 entries, decisions to port 0 and the local port, route wait cut to one decision in the proof's copy) to depth 9 (8 queued entries need depth 10 or more), `ing_track` (a release of a TLP goes ahead only after it retired, with its own length and cell map; 8 header entries) to depth 8; `ing_banks` undecided | `make formal` |
| Murphi models | each under 5 minutes, every planted fault caught | Ack/Nak 2,287,528 states in 45 s; commit pipeline with burst binding 134,319 states in 39 s; 11 of 11 planted faults caught; 378 s in all with the model builds (one verifier reused), at load 8 to 15 | `make model` |
| Mutants (deliberate test bugs), 32 rows: 30 drawn and m17 and m19 brought back | every row killed or proved equivalent, at most two waived | 23 killed, 4 proved equivalent by eqy (m20, m22, m27, m30), 2 waived (m29, m34), 3 known survivors (m15, m17, m32); 15 of the killed rows last run on earlier trees | `make mutants` |
| Line and branch coverage of the RTL, 34 top-level rows that run in Verilator and 66 unit rows, first seed | 90% of lines and of branches, every exclusion with a reason | lines 96.7% (4,310 of 4,459), branches 92.5% (2,089 of 2,258), no exclusions; met by `dll`, `ing`, `stack`, `top`, `voq` and `xbar`; missed by `cfg` (branches 88.2%), `csr` (branches 55.8%), `hpc` (lines 72.5%), `lib` (lines 80.4%) and `route` (branches 72.2%) | `make coverage` |
| Cover points of `dv/tb/kus_tb_cov.svh`, same runs | every bin | 201 of 342 bins; 12 of 28 coverpoints and crosses complete, 16 with bins missed (Known issues) | `make coverage` |
| CI time on 8 cores | about half an hour | not measured on this tree. A local `.ci/run` of the merged tree before its last fixes, on this machine with other runs beside it (load 25 to 50), was stopped after 46 minutes with 78 runs passed and 33 failed: 27 by the crossbar's FIFO-space assertion at a stack mode change and 3 by formal harness builds that lacked the queues' new ports, both fixed since (the affected rows were run again in the simulator and pass), and the listed `top_cov_traffic_*` and `top_rx_release_guard_x16` rows. In that run Verilator lint took 2,454 s, elab 130 s and the coverage build of the top-level Verilator model 1,820 s; formal and mutants had not finished. The last CI run before these changes took 2,917 s | `.ci/run` |

### Egress beats lost in `top_utilization`

A probe added to a scratch copy of the testbench, which is not in the tree,
charged each idle segment of a ready transmit beat to the state of the
transmitter, the egress FIFO and the crossbar in the same cycle, and each
segment the crossbar did not write to the port's FIFO to the state of the
sink. The table gives x16 port 1 on seed 1 in the simulator, with the quanta
equal to the weights (worst port 88.5%) and with the quanta of x16 ports
doubled (worst port 94.8%, at port 5). Transmit figures are shares of the
segment slots of ready beats, crossbar figures shares of four segments a
cycle.

| Cause | Quanta equal to weights | x16 quanta doubled |
|---|---|---|
| Transmit slots used | 88.5% | 95.2% |
| Beat ended early after a DLLP or a frame end | 1.8% | 2.1% |
| FIFO group shorter than the beat | 3.1% | 2.3% |
| Frame start held by the FIFO | 1.8% | 0.2% |
| FIFO read in flight | 2.2% | 0.2% |
| FIFO empty with a crossbar burst under way | 2.6% | 0.1% |
| FIFO empty for want of TLPs, credits, FIFO space or a grant | 0 | 0 |
| Replay or replay buffer full | 0 | 0 |
| Crossbar segments written | 81.6% | 85.6% |
| Sink waiting for a source still sending to another stack | 11.8% | 5.4% |
| Partial crossbar beats (TLP ends, short TLPs) | 5.2% | 4.7% |
| Source waiting for header or cells | 0.8% | 2.4% |
| No burst queued at the sink | 0.4% | 1.9% |
| Changes of source in 20,000 cycles | 1,931 | 1,073 |

With the quanta equal to the weights the crossbar fed the sink 3.27 segments
per cycle, less than the transmitter took, so the FIFO ran low. No idle
segment was charged to a partner's credits, and the sources always had TLPs
queued. Of the 4.8% still lost, 2.1% is in the data link transmitter, which
takes an egress FIFO group whole or up to a frame end, so a DLLP placed in a
beat can push the rest of a group to the next beat, and 2.3% is in FIFO
groups shorter than a beat.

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
- The pipelined receive FIFO failed `cocotb_enum` when it was first merged:
  its drain indexed the second row of its window through a size cast of a
  signed int sum, which is a negative index by the language rules. The
  simulator's four-state runs read it as out of range, so a short last
  segment in that row left as eight DWs with X bytes; Verilator and the
  simulator's two-state runs wrap the index and hide the fault. Every
  top-level row starts `kus_top` in two states, and only `cocotb_enum` runs
  the switch in four, which is why no top-level test showed it. The drain now
  indexes through an unsigned variable. `dll_front_paced_*` run the front
  end in four states and failed on the old drain in the simulator (5 of 5
  runs), while their Verilator runs passed on it. `dll_front_rewind_tail_*`
  run in four states too.
- A rewind after a bad LCRC empties the receive FIFO, so the TLPs behind the
  failed one that are still in it are dropped there instead of at the
  sequence stage. A nullified TLP gives back its FIFO space only while its
  first row has not reached the drain. Rows lost to an overflow are counted
  per port in `PORTp_RX_FIFO_LOST`; at the top level that count is tested only by
  forcing the overflow pulse (`top_rx_fifo_lost`, simulator only), because
  the partner model cannot send beyond its credits. A filter rewind drops TLPs inside the filter (the unit test rewinds
  only when idle).
- `top_rx_release_guard_x16` fails on its precondition (listed): at x16 the
  receive FIFO drains faster than routing takes TLPs, so it seldom holds data
  when an UpdateFC returns posted credits. In Verilator (seed 1) no credit came
  back while it held data, and since the transmitter's DLLP offer registers
  none did in the simulator either (0 of 2,536 writes, 24 before); which part
  of that change moved it was not traced. Its FIFO peak stays within the bound.
- Each DLLP reaches the PHY one cycle later than before the transmitter's
  offer registers, and one DLLP kind is sent at most every two cycles.
- The receive FIFO takes TLPs that start at any DW and pause for whole idle
  beats, as a PHY hands a link slower than its slot over a beat at a time
  (`dll_front_paced_slow_*`, four states, both simulators), and
  `kus_dll_rx_filter` asserts the receive rules that remain. The cut-through
  rows with such a PHY (`top_ct_*_anydw`, listed) now run without receive
  FIFO assertions but reach no corner: at x16 as `top_ct_drop_x16` below,
  and from x4 no trial cut a write whose copy had started. In
  `top_ct_drop_x4_anydw` (seed 1) a write whose last DW left the PHY 16
  cycles before its link dropped was not forwarded; whether it was still in
  the receive path, and so rightly purged at DL_Down, was not analysed.
- The replay proofs (`dll_replay` to depth 21, `dll_replay_counts`
  unbounded) pass on this tree, but their harness run in simulation
  (`formal_sim_replay`, `formal_sim_replay_full`, listed) fires
  `a_frame_has_segments` of the replay reader and then `a_no_idle_in_packet`
  of the transmitter with frames of one segment, since the transmitter
  stores each frame's size in its framing DW in the replay RAM. The data link
  suites pass; whether the harness's stimulus or the replay of one-segment
  frames is at fault was not analysed, so a transmit fault on replay is not
  ruled out.
- The credit-release guard costs rate where small TLPs arrive faster than the
  receive FIFO drains them: with the egress always ready, a stream of 36-byte
  writes into port 1 delivered 481 and 237 writes in 600 cycles at x8 and x4,
  against 600 and 299 with the guard input tied low on a copy
  (`top_rx_release_guard_x8`, `_x4`). The FIFO runs empty while the partner
  waits for the UpdateFC that follows a release. At x16 both gave 600.
- TLPs that a partner sends from its FC_INIT2 before this port has entered
  DL_Init2 are dropped by the sequence filter, which is flushed while TLPs
  are refused. The partner recovers them by a Nak or its replay timer.
- The top-level DLLP storm (`top_rx_dllp_storm`) sends UpdateFCs that all
  carry the current credits, so the order of several UpdateFCs in one beat is
  checked only by the data link front-end tests.
- The new receive and replay tests (`dv/suites/top_rx.tsv`) run in the
  simulator only and at seed 1, except `top_rx_release_guard_*`, which also
  run in Verilator (same FIFO peaks) and were run by hand at seeds 2 (x4) and
  3 (x8) in the simulator with the same peaks.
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
- Egress utilization of the tray mix (`top_utilization_mix`, listed, seed 1,
  simulator, on its branch before the merge) is 77.4% on the worst port
  (ports 0, 1 and 5: 83.1%, 79.6%, 77.4%), with 10-bit tags and up to 512
  reads open, completions split at the Read Completion Boundary and endpoints
  that advertise infinite completion credits; it was 55.5% with 16 open reads.
  Seen at the ports: DLLPs take 1.7 to 2.0% of the segments, idle segments in
  partly used beats 7.3 to 10.8% (short completions ending mid-beat), and
  empty ready beats 9.5 to 12.2% while ports 1 and 5 offered port 0 about 91%
  of a line; the host's partner was held for the upstream stack's credits in
  5,209 of the 20,000 cycles. No internal probe was made, and the causes were
  not fixed.
- `top_perf_p2p_x4` asserts 90% at every port. On seed 3 its worst port
  reached 89.1% on an earlier tree; the rows run seed 1 in CI.
- The cut-through start rule judges a TLP's arrival by the slower of its
  slot and its link's negotiated speed and width, in whole beats of the slot,
  so a copy from a link slower than its slot no longer runs out of cells. The
  old rule, which took the slot's width alone, retried every 512-byte write
  from a x16 source at 2.5, 5 and 8 GT/s whose PHY hands over beats at the
  link rate (`xbar_unit`, 4 of 4 at each speed, run on a copy of the old
  rule). At the top level the old rule sent the unloaded write of
  `top_ct_drop_x16` (8 GT/s) nullified and then again, 74 cycles from PHY to
  PHY against 67 with the new rule, which that row now checks. The rule's
  multiplier has been synthesized with `kus_xbar` (`make synth`, worst path
  unchanged in kind, see Timing), but the slack of its own path was not
  extracted.
- The x16 cut-through corner cases are still not reached at the top level
  (`top_ct_drop_x16`, `top_ct_badlcrc_x16`, listed). The rows now train port
  0 at the source's speed (`+dst_speed`) and sweep the drop and the bad LCRC
  over the whole write, and with `+expect=ct_all` every trial between the
  copy's start and the write's last DW must reach the corner. At 8 GT/s on
  both links the unloaded copy still leaves port 0 67 cycles after the
  write's first beat, while its last DW left the source's PHY at cycle 20, as
  with port 0 at 32 GT/s, because the start rule depends only on the source
  link. Before that change the rows trained the source at 8 GT/s, the slowest x16 speed at which the start rule lets a
  512-byte write start with a beat still to come (at `CT_MARGIN` 0). The
  receive path hands such a write to the ingress about 21 cycles after its
  first beat on the PHY, with its last nine cells within 4 cycles, so its
  header is admitted only once the write is complete, and the port's DL_Down
  reaches the crossbar's port state within 3 cycles of a link drop (a probe
  of one run, not committed). The drop row sweeps the drop from 0 to 52 cycles
  after the write's first beat. Shortening the header path was not attempted:
  under the start rule it could save at most the last beat, about 5 cycles at
  8 GT/s, and the header path belongs to the ingress, routing and queues. At
  16 and 32 GT/s the write has fully arrived before its header is admitted;
  the 32 GT/s rows (`top_ct_drop_x16_32g`, `top_ct_badlcrc_x16_32g`) check
  that no copy starts early and that a write cut by its link drop is never
  forwarded.
- From a x4 source at 32 GT/s both corners are reached at `CT_MARGIN` 0 and
  asserted: the bad-LCRC row in 25 of 50 trials, and the source-drop row in 2
  of 112 trials, in which the link dropped 45 and 46 cycles after the write's
  first beat, after its last beat had left the PHY but while its last cells
  were still in the receive path (`top_ct_badlcrc_x4`, `top_ct_drop_x4`).
  Every nullified copy had the write's full frame length and an inverted
  LCRC, no cut write was delivered, and each bad-LCRC write was delivered
  once by its replay.
- The crossbar admits a TLP only on a registered view of its slot, so a
  queue head must not be shown before its slot has shown its TLP, which
  routing guarantees and `a_arrival_seen_before` checks. `xbar_unit` presents
  its heads that way, and its x16 case whose TLP is shown for one cycle only
  can therefore no longer start cut-through and is not checked for it. A
  store-and-forward TLP whose burst is already bound is admitted one cycle
  after its end report rather than in that cycle.
- A sink loses one admission cycle at each change of source, and waits
  while its next source finishes a burst toward another stack. With two
  sources at equal weights of 16 segments, x16 port 0 takes 3.55 segments per
  cycle with its doubled quanta and took 3.20 with quanta equal to the weights
  (`xbar_unit`, seed 1).
- The clear prefix that lets a held non-posted request survive a wrap of the
  posted stamps is checked by the queue unit test (3,000 passing writes); the
  top-level test `top_model_stamp_wrap` passes 1,100 writes, below the wrap
  point. An unlink behind the head shortens the prefix by one entry, which can
  hold a clear entry longer than needed.
- The ingress release race is fixed: `kus_voq` frees a TLP at its routing
  decision when its egress port is down or in flush mode, while the rest of a
  long TLP from a slow port may still be arriving, and `kus_ing` read that
  TLP's release record before the tracker had written it, so it freed the
  cells of the header entry's previous TLP. A release of a TLP still in the
  tracker is now held on a list of 8 entries and issued after it retires
  (`top_race_rebif`, which fails on the old ingress at seed 1; proof
  `ing_track`). The held list drains only in cycles without a release from
  the queues, and no bound on it is proved, only asserted.
- In 4x4 with 500 ns Acks the x4 ports use 88.1% to 88.8% of their transmit
  segments (`top_perf_x4_acks`, listed): each partner then holds 15 TLPs
  (7,980 bytes) unacknowledged, the whole 8 KB replay bank of a x4 port, so
  the transmitter waits for replay space. With prompt Acks the same run is at
  line rate, so the partitioned egress buffer is not the limit. The replay
  buffer is the requirements' 32 KB per x16.
- Read requests: `top_perf_size` is held at 0.58 to 0.60 read requests per
  cycle by its egress partner, which advertises 64 non-posted headers and
  returns them by UpdateFC about every 100 cycles. With a partner that
  advertises 256, `top_perf_reads` measures 1.00, 0.95, 1.00 and 1.00 for
  reads of 0, 4, 32 and 64 bytes and 0.83 for 128 bytes, which is bound by
  their completions on the host link; the 4-byte case passes exactly at its
  0.95 threshold.
- A down port's egress FIFO drains and discards its writes until the port is
  up and empty, answering non-posted requests with UR, so their space comes
  back at the drain rate rather than at once.
- The staged admission is not complete. Queue heads are shown two deep and
  the start toward the queues is registered, but request, grant and
  admission are still one registered stage, a retried or dropped TLP's
  deficit charge is not refunded (the lower bound is asserted,
  `a_deficit_lower_bound`), and a read admitted in the cycle before its port
  goes down can be dropped by the down port's FIFO and get a completion
  timeout instead of UR (R5-1 in `doc/design_review.rst`, no fix). Directed
  crossbar unit tests of R4-2, R5-2 and R5-3 were not written; the top-level
  rows of `dv/suites/top_adm.tsv` cover R4-1 to R4-3 at the ports.
- `kus_voq` shows its next entry straight from the node RAM read in the cycle
  after a pop, and its head and next valid flags are a few gates after
  registers, which departs from the interface page's registered outputs. A
  non-posted request or completion landing as the next entry is shown only
  while its path has no posted entry outstanding, so such a queue admits
  about two of every three cycles.
- The flush walk of `kus_voq` pops one queue at most every four cycles, so its
  bound is 3,008 cycles per instance against the 4,096-cycle limit.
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
  time, figures in Measured results): `kus_xbar` (-1,311.7 ps with the start
  register and next entries, best -1,088.5 ps before them; the admission
  still selects a queue, reserves credits and FIFO space and charges the
  deficit in one cycle from heads timed at 40% of the cycle, and the packing
  decision reads a source's two oldest TLPs through its 16-entry table
  pointer in 42 to 49 logic levels; the cut-through rule no longer
  multiplies in the arrival cycle, it compares against a per-slot threshold
  table refilled one entry a cycle after a change of pace or margin, and is
  store-and-forward while it refills; synthesis relaxes the whole clock at
  this miss, so the figures move between runs), `kus_voq` (-267.4 ps, from
  the rollback push out of the open-transfer FIFO into the head registers,
  from `i_xfer_dest` through the started head into the members' queued
  flags, and from the decision stage and `i_xfer_end` into the ordering ID
  table), `kus_ing` (-359.5 ps, from the tracker's free-entry offer back
  into itself in 45 logic levels; the start and the push of its cells were
  not split), `kus_dll_rx_fifo` (-203.9 ps, the drain's loop from the head of
  the held rows through the window and the ranks of the segment starts back
  to the pointer, which was not pipelined), `kus_dll_tx` (-158.6 ps, the
  beat arbiter is still 35 logic levels from the input buffer's offset to
  the open-frame state and the numbering of stage B), `kus_dll_rx` (-98.1 ps,
  from the segment valids through the nullify chain to the speculative
  NEXT_RCV_SEQ, not attempted) and `kus_stack_egress` (-3.3 ps, from
  `i_down` into the sweep register).
- The whole switch in one flat run: see Measured results (`make synth-top`).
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
  finds the property holding at 5, 6 and 7 cells a bank, with a least margin
  of the least free bank over the outstanding credits of 20, 16 and 14 cells
  where 2 would do; no inductive invariant has been found (induction with
  those margins fails from an unreachable state), abc pdr does not converge
  and a BDD reachability run at 8 cells did not finish its second frame in
  380 s. The credit proof `ing_credit` is bounded at depth 8, in which the
  guard decides only once, so it never sees returned credits advertised while
  the slot is up (depth 13 would be needed); k-induction with four helper
  invariants was undecided after 15 minutes. The exact credit proof
  (`ing_credit_exact`, about 40 minutes) is run by hand. The replay order
  proof (`dll_replay`) is bounded at depth 21: it reaches a second replay and
  a replay of three frames after an Ack, but never a wrap of the sequence
  numbers, which only the unbounded `dll_replay_counts` and the simulation
  rows cover. The ordering queue proof (`voq_order`) now checks decisions to
  port 0 and the local port, with the package cut to two ports and the route
  wait of flush mode cut to one decision in the proof's copy, but at depth 9
  it reaches neither 8 queued entries nor the reuse of an entry, which its
  simulation row reaches. Its harness starts a queue only on a head shown
  in the cycle before and not started then, as the crossbar's start register
  does, so back-to-back starts of one queue through its next entry are
  checked in simulation only (`voq_unit`). When `voq_order` fails, abc's witness cannot be converted,
  so the run ends in ERROR rather than FAIL; `make formal` fails either way.
  The release proof `ing_track` is bounded at depth 8 (depth 9 took 387 s),
  so the later steps of a held release are covered only in simulation.
- The commit model cuts the crossbar's scheduling down: a burst ends in the
  first cycle in which it admits nothing, the sink's order queue of bursts and
  the beats are not modelled, and a retry rolls back at once, and it was not
  brought up to the staged admission. A transfer still open when its port is
  up again after DL_Down writes nothing to the new link (`doc/interface.rst`);
  no test covers that sentence, because no link can come back within one
  transfer. The counterexamples of its three newest planted faults are in
  `doc/model_tests.rst` with `top_model_retry_release`,
  `top_model_unsent_fifo` and `top_model_head_once`; the ports do not show
  whether a retry or an early drop took place, so those tests check what the
  faults would break.
- Mutants (`make mutants`, deliberate test bugs): m15, m17 and m32 survive
  and are listed in `dv/mutants/known_survivors.txt`, so the run reports them
  without failing. m15 (routing sets the Type 0 conversion flag on a Type 1
  request that it turns into UR) survives `top_cfg1_link_down`, and no
  behaviour the specification states was found to depend on it; an
  equivalence job would need the router, queues, crossbar and configuration
  unit together. m17 (the crossbar's source arbiters advance every cycle)
  survives `xbar_unit` and `top_accept_two_sinks`: the accept order changes
  only when offers skipped during a burst meet a new offer as the source
  becomes free, which no test produces. m32 (the egress drain's UR scan sees
  one segment past the head) survives `top_x16_basic`, `top_bif_timeout_ur`,
  `top_surprise_down` and `top_adm_down_sweep`; it needs a port drop partway
  through a multi-segment non-posted request. m29 and m34 are the two
  waivers, each with its reason in the table.

Verification and CI
- The CI time with coverage-instrumented Verilator models and the whole
  mutant table was not measured (Measured results). The runner compiles one simulator
  image per testbench and seed and runs up to four rows from it, starts the
  longest runs first and builds the Verilator models at -O1. Lint, elab,
  formal and mutants run beside the tests at a lower priority, and lint and
  elab check both shipped builds at once. The top-level Verilator build is
  still the longest single step. It took 305 s on four jobs at load 12 to 17
  (698 s of CPU), and its 139 files of start-up code are compiled one by one,
  because Verilator groups only the code that runs every cycle. With coverage
  it has 214 such files. The minimum build and 47 default-build
  rows run in the simulator only to keep the run shorter. The proofs run three
  at a time.
- Verilator lint of the top runs every conversion stage (about 95 s of CPU a
  build, most of it in loop unrolling, parameter elaboration and the DFG
  passes), since `-Wall` reports circular logic found by ordering. With
  the DFG passes turned off (`-fno-dfg`) it reports `UNOPTFLAT` on
  `stage_en` of `kus_route`, a combinational cycle that only those passes
  remove, so they are kept.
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
- `make coverage` was not measured on this tree: the top-level coverage
  model did not finish building on the loaded machine before the branches
  were merged. CI now builds the test stage's Verilator models with coverage
  and summarizes their files (`make coverage COVERAGE_ARGS="--from
  build/test"`); units under 90% are reported from
  `dv/coverage/known_gaps.txt`, whose figures are those of the last full run,
  on an earlier tree (2,031 s with the top-level model already built, 100 of
  100 runs collected): `cfg` branches 88.2%, `csr` branches 55.8%, `hpc`
  lines 72.5%, `lib` lines 80.4% and `route` branches 72.2%. The library
  suite alone now reaches `lib` lines 82.8% and branches 95.7%; its missed
  lines are RAM wrapper tiling shapes that only the top-level rows build. The
  register, routing, traffic and hot-plug tests of `dv/suites/top_cov.tsv`
  were written for the units under 90%, but their effect on the figures was
  not measured. Toggle coverage is not collected.
- Cover points missed in that earlier run: `cg_tlp.cp_kind` (io),
  `cg_order.cp_case` (ido_passes_p, ro_cpl_passes_p), `cg_order.cp_port`
  (ports 2, 3, 4, 6, 7 and 8), `cg_replay.cp_cause` (nak),
  `cg_replay.cp_port` (every port but 1), `cg_hotplug.cp_event`
  (power_fault, power_off), `cg_contain.cp_reason` (software,
  surprise_down, uncorrectable) and `cg_reset.cp_kind` (upstream_hot), and
  most crosses of ports, modes, kinds and sizes. The new tests aim at each of
  these, except IDO and RO passing, for which no directed stimulus was
  added. The DLCMSM transitions are now nine explicit bins of the legal
  transitions (`cp_transition`), because Verilator ignores `binsof`.
- `top_cov_traffic_4x4` and `top_cov_traffic_2x8` fail (listed): the
  replay-by-Nak step cannot make a retrain cut a TLP from the switch on any
  port, and the host read four 512-byte blocks of port 7 back with bytes
  other than the testbench's own record of the writes, while the reference
  model's scoreboard found no unexpected, missing or misordered TLP. Neither
  was analysed, so a data fault of the switch is not ruled out.
- `top_cov_regs` compared `PORTp_REPLAY_COUNT.REPLAYS` (2) with the partner
  monitor's replay starts (4) on ports 0, 1 and 5 in its first version; the
  test now compares each phase apart, and whether the switch undercounts was
  not settled.
- ARI Forwarding with a Device Number other than 0 is not tested, because
  the card model reports such a configuration request as a fault.
- Two top-level rows run `kus_top` in four states from X
  (`top_cov_x_x16_basic`, `top_cov_x_rx_min_phase`); every other top-level
  row starts it in two states from random values.
- `dv/mutants/mutants.tsv` keeps the line numbers of each row at its draw;
  splits of `kus_xbar_src` and `kus_route` have moved several of them, and the
  rows are found by their text.
