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
| `make coverage` | Verilator line, branch and covergroup coverage of the top-level rows that run in Verilator and of the unit suites, per unit against the 90% target and per covergroup bin (outside CI) |
| `make synth` | synthesis of the top and every unit for ASAP7 at 600 MHz, slow corner (outside CI) |
| `make pnr` | the reduced build for layout, and the layout of its units up to global route (outside CI) |

`bash .ci/run` runs the tests with lint, elab, formal and mutants beside
them, and ends with the wall time of each stage and of each Verilator model
build. Tests named in `dv/known_failures.txt` run and are reported, and do not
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
| Egress beat utilization, writes of 4 to 512 bytes, all stacks x16, 20,000 cycles, worst port | at least 90% | 94.0% in the simulator (ports 0, 1 and 5: 94.7%, 94.0%, 94.8%; TLP beats alone 92.5% at port 1) and 94.1% in Verilator (95.4%, 94.1%, 94.3%) on this tree, in its local `.ci/run`: met. On the branch that doubled the quanta of x16 ports, before the transmitter and queue changes were merged, 94.8% and 93.9%; before the quanta were doubled, 88.5% and 87.9%. Seed 2, run by hand in the simulator on that branch: 94.5%, and 89.8% before | `top_utilization` |
| Egress beat utilization, tray mix (reads a quarter, 4 to 512 bytes), worst port | at least 90% | 55.5% on this tree (55.4% on the branch that doubled the quanta of x16 ports, 54.2% before): missed (reported by the test, not asserted); the sources wait for their open reads, not for credits | `top_utilization_mix` |
| Egress beats, 4x4 to 4x4 peer-to-peer, 512-byte writes at line rate, worst port | at least 90% | 628 of 628 writes delivered in order on seeds 1 to 4; on this tree 91.7% in the simulator and 93.0% in Verilator on seed 1; on the branch that doubled the quanta of x16 ports 91.1%, 90.8%, 89.1% and 91.2% on seeds 1 to 4 (seed 3 missed, reported and not asserted) | `top_perf_p2p_x4` |
| Egress beats in 2x8 with Acks at a 500 ns round trip against 60-cycle Acks (DR-4) | at least 90%, no loss from the Ack delay | on this tree, prompt and 500 ns Acks as the test prints them: port 1 99.8% and 85.1% in the simulator, 99.8% and 93.6% in Verilator; port 3 63.0% and 68.0% in the simulator, 67.7% and 67.5% in Verilator; no replay; under 90% (port 3 see Known issues) | `top_perf_x8_acks` |
| TLPs per cycle on x16 by size (DR-11) | 1.00 up to the line bound | writes of 0 to 64 bytes 1.00; read requests of 0 to 128 bytes 0.58 to 0.60; writes of 128 to 512 bytes at the line bound | `top_perf_size` |
| TLPs sent beyond the partner's credits, one maximum TLP of credit, two sources | none | none | `top_perf_one_credit`, `top_model_r3_2` |
| Posted writes sent while completions are held, ingress unit, seeds 1 to 50 | 1,000 of 1,000 | 1,000 on every seed | `ing_unit` |
| UR for queued non-posted requests after a card is pulled | within 4,096 cycles of DL_Down | 46 to 180 cycles for the last UR; requests the data link layer had taken count as sent and get none | `top_surprise_*`, `top_contain`, `top_min_contain` |
| Throughput kept by the other paths during retrain, link drop, card pull, containment and re-bifurcation, sources at line rate | at least 90% | every `top_disturb_*` row passes its 90% check; retrain with host traffic 100.7% and 98.6%, card pull with host traffic 192.7% and 159.9%, card pull 101.0% and 158.5% | `top_disturb_*` |
| Relink with TLPs still buffered (DR-6) | whole share back at idle | InitFC 112 of 1,636 posted data credits, 320 of 320 headers and 2,048 of 2,048 at idle | `top_dr6` |
| Re-bifurcation with an egress stalled past `BIF_DRAIN_LIMIT` | no hang | stack back 3,128 cycles after a 3,072-cycle limit | `top_bif_timeout` |
| Receive storms at line rate, 20/24/36/52-byte TLPs spending every header credit against a stalled egress, FIFO peak at x16/x8/x4 | no loss, within the bound of `doc/dll.rst` (8,098/4,049/2,025 bytes) | no loss, credits restored; 36-byte peaks 3,816/2,016/1,144 bytes | `top_rx_storm_x16`, `_x8`, `_x4` |
| Receive FIFO peak, 36-byte storm against an egress stalled and then released in steps, credits spent as soon as they return, x16/x8/x4 | within one beat plus 11.32 bytes per posted header credit and the PHY model's 256 banked bytes, and within the bound of `doc/dll.rst`; no loss, credits restored | 3,816/2,016/1,144 bytes with the credit-release guard, against 4,320/3,276/1,692 on a copy with the guard input tied low | `top_rx_release_guard_x16`, `_x8`, `_x4` |
| Receive front end alone, 36-byte storm and 16 DLLPs and 7 TLP starts per x16 beat at every DW phase | within the bound | 8,064/4,032/2,016 bytes | `dll_front_*` |
| Receive FIFO peak with every Ack lost for one REPLAY_TIMER period under a 36-byte storm, then every credit spent, x16 (R3-1) | within 8,098 bytes, no loss | 4,284 bytes, one replay of 956 frames, no loss | `top_rx_ack_loss` |
| Receive FIFO peak in a Nak loop under a 36-byte storm, x16 (R3-1) | within 8,098 bytes, no loss | 4,140 bytes, 22 Naks and 22 replays, no loss | `top_rx_nak_loop` |
| Posted writes while 24 completions toward port 5 are held for 20,000 cycles | every write delivered | every write delivered within 64 cycles of the sources stopping | `top_rx_cpl_hold`, `top_min_rx_cpl_hold` |
| Routing open for a downstream port after DL_Up | within 36 cycles | 35 cycles | `top_linkup_first_tlps` |
| UR for requests left in a stack at the re-bifurcation drain timeout | within 4,096 cycles | 48 of 48 reads answered, the last 74 cycles after the links went down | `top_bif_timeout_ur` |
| Worst setup slack at 600 MHz, ASAP7 slow corner, per unit | at least 0 ps | met: `kus_route` +36.7, `kus_csr` +50.9, `kus_stack_rb` +683, `kus_hpc` +207, `kus_stack` +709.0, `kus_stack_bif` +655, `kus_stack_slot` +700.9, `kus_stack_ur` +82.9, `kus_stack_rxmap` +186, `kus_stack_egress` +58.7, `kus_dll_rx_dllp` +85.8, `kus_cfg` +125.3, `kus_dll_rx_filter` +77.7; missed: `kus_xbar` -1,009.9 (-870 by the layout estimate; -1,097.5 on the same flow before its last restructuring), `kus_dll_tx` -502.7 (-688.6 before its input buffer and Ack register), `kus_voq` -293.2 (-681.9 before the node RAM banks; +35 by the layout estimate), `kus_ing` -183.8, `kus_dll_rx_fifo` -162.7 (+37.0 by the layout estimate; -2,821 for the FIFO it replaced), `kus_dll_rx` -98.1 (+16.0), `kus_dlcm` -20.0 (-1.2 before the credit-release guard, on a path through the UpdateFC's CRC that the guard does not lengthen). `kus_xbar` and `kus_stack` were measured on this tree; the other figures were taken on the branch of the last change to each unit, and `kus_hpc`, `kus_stack_bif`, `kus_route`, `kus_cfg` and `kus_csr` were not measured again after their last changes | `make synth` |
| Worst setup slack of the whole default build in one flat run | at least 0 ps | -1,557.9 ps, 3.11 M cells, measured before this tree's queue, crossbar, ingress and receive changes were merged | `make synth-top` |
| Router and data link control unit after layout, global route | no negative slack | router setup +45.4 ps, hold +7.4 ps; `kus_dlcm` setup +30.1 ps, hold +0.04 ps | `make pnr` |
| Proofs | decided | `ing_place` proved by induction; `dll_replay_counts` (replay buffer sequence numbers and Acks, 8 entries) proved without a bound (abc pdr); bounded with abc bmc3: `ing_credit` to depth 8, `dll_replay` (replay order and content, 8 entries) to depth 21, `voq_order` (ordering queues at 8 entries, one path) to depth 9; `ing_banks` undecided | `make formal` |
| Murphi models | each under 5 minutes, every planted fault caught | Ack/Nak 2,287,528 states in 45 s; commit pipeline with burst binding 134,319 states in 39 s; 11 of 11 planted faults caught; 378 s in all with the model builds (one verifier reused), at load 8 to 15 | `make model` |
| Line and branch coverage of the RTL, 34 top-level rows that run in Verilator and 66 unit rows, first seed | 90% of lines and of branches, every exclusion with a reason | lines 96.7% (4,310 of 4,459), branches 92.5% (2,089 of 2,258), no exclusions; met by `dll`, `ing`, `stack`, `top`, `voq` and `xbar`; missed by `cfg` (branches 88.2%), `csr` (branches 55.8%), `hpc` (lines 72.5%), `lib` (lines 80.4%) and `route` (branches 72.2%) | `make coverage` |
| Cover points of `dv/tb/kus_tb_cov.svh`, same runs | every bin | 201 of 342 bins; 12 of 28 coverpoints and crosses complete, 16 with bins missed (Known issues) | `make coverage` |
| CI time on 8 cores | about 10 minutes | missed: 2,081 s for a local `.ci/run` of this tree before its last proof harness fix, on this machine shared with other runs (load about 15 to 20): tests 2,077 s of wall time (8,013 s summed over the runs, top-level Verilator build 633 s), with lint (737 s), elab (28 s), formal (636 s) and mutants (740 s, 10 of 10 killed) beside them; 343 runs passed and 5 failed there, namely the two listed x16 cut-through rows, `top_rx_release_guard_x16` in Verilator (listed since), and the two replay harness rows whose harness was then brought up to the transmitter's input buffer (they pass since, with `make formal`). The last CI run before these changes took 3,595 s. Peak build folder 3,510 MB | `.ci/run` |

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
- `top_rx_release_guard_x16` fails in Verilator (listed): at x16 the receive
  FIFO drains faster than routing takes TLPs, so it seldom holds data when an
  UpdateFC returns posted credits, and in Verilator (seed 1) no credit came
  back while it held data (24 in the simulator). The test fails on that
  precondition; its FIFO peak of 3,816 bytes is within the bound in both.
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
- Egress utilization of the tray mix is 55.4% on the worst port
  (`top_utilization_mix`, seed 1), where the sources wait for their open
  reads.
- `top_perf_p2p_x4` delivers every write in order, but its worst port reaches
  89.1% on seed 3 (port 7) against the 90% it reports. On seeds 1, 2 and 4
  port 5 is the worst at 90.8% to 91.2% while the other ports reach 99% or
  more. Not analysed.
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
  (`top_ct_drop_x16`, `top_ct_badlcrc_x16`, listed). The rows train the
  source at 8 GT/s, the slowest x16 speed at which the start rule lets a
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
- Only the cut-through rows drive a PHY that hands a link slower than its slot
  over a beat at a time with idle beats inside a TLP. Such a PHY must start
  every TLP at a segment boundary (`doc/ports.rst`), because the receive FIFO
  closes a partial row at an idle beat and its drain cannot rejoin a segment
  split that way. With the cut-through rows' PHY starting TLPs at any DW, the
  FIFO's `a_lane_start` and `a_level_empty` assertions fire and port 0 sends
  an idle beat inside a frame (`top_ct_badlcrc_x4`, `top_ct_drop_x4`, run on a
  copy of the testbench). No input assertion flags a PHY that breaks the rule.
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
- In 2x8 the second x8 port (port 3) uses 63.0% of its transmit segments
  against 99.8% at port 1 under the same offered load with prompt Acks
  (`top_perf_x8_acks`, seed 1, simulator). Its egress FIFO (slot 2) holds 34 segments
  against 120 at slot 0, and quanta of 64 segments at every port lowered it
  to 59.8%, which is why only x16 ports have doubled quanta. On a copy with
  slot 2 at 120 segments, port 3 reached 99.8% and 95.7% (prompt and 500 ns
  Acks) and port 1 with 500 ns Acks 95.6%, and 64 segments gave 88.1%. That
  change is not in the tree: with it, `top_bif_rebif` (seed 1) fired ingress
  assertions of stack 1 at its re-bifurcation, `a_release_after_retire` of
  `kus_ing_track` and then `a_cell_not_freed_twice` and
  `a_free_not_already_free`, a payload cell freed twice. Seeds 2 and 3
  passed with it, and this tree passes seeds 1 to 4. The ingress release
  race behind it is latent in this tree and was not analysed.
- Read requests on x16 reach 0.58 to 0.60 TLPs per cycle against one
  (`top_perf_size`, seed 1).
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
  time): `kus_xbar` (-1,009.9 ps on this tree, 13,451 failing endpoints,
  from `i_rx_hid` through the speed-aware cut-through rule into the
  registered requests in 39 logic levels; -1,017.9 ps on its own branch
  before the cut-through rule and the doubled quanta were merged, listed for
  good after a third attempt, from the stack resets and the cut-through enable,
  inputs at their 40% delay, through the port check of the admission into
  the deficit of the port's arbiter in 37 logic levels, then from a source's
  oldest open TLP through the packing decision into its table pointers,
  -964.4 ps, and from `i_rx_hid` through the cut-through rule into the
  registered requests, -957.0 ps. Registering the sink order queue's marker
  pop, judging arriving TLPs from last cycle's view of their slot, preparing
  the arbiters' charge per class and counting payload cells from the data
  credits took the former worst paths (into the order queue, from `i_rx_hid`
  and `i_head` through the admission, and from the arriving header entry
  into the staging buffer) out of the lead. The admission cannot leave the
  queue head inputs without losing back-to-back starts of one queue;
  synthesis relaxes the whole clock at this miss, so the figures move
  between runs), `kus_dll_tx` (-502.7 ps, from -688.6 ps: the
  source beat now comes from an input buffer, the received Ack from a register
  and the purge no longer enters the arbitration, but the beat arbiter itself
  is 33 logic levels deep from the DLLP requests to the beat registers, and
  the replay reader's frame sizing misses by 151 ps and the replay RAM address
  output by 125 ps; the DLLP requests, purge, TLP enable, retrain hold and
  replay limit are timed at 20% of the cycle as register outputs of the
  receiver and control units, which gained about 20 ps), `kus_voq` (-293.2 ps, from the start's class
  `i_xfer_cls` into the loaded flags and node registers of the popped queue,
  from `i_bad_hid` into the bad report members, and from the bad report's
  queue number through the unlink into the queue registers; the node RAM read
  addresses, at -681.9 ps when one net per address bit reached 18 macro pins,
  now have a net per bank and miss by at most 152 ps on port B; the estimate
  with the buffers layout adds is +35 ps), `kus_ing` (-183.8 ps,
  from the registered start through the cell bank queues, header lists and
  age matrix, which accept a start and push its cells in one cycle; the
  retire choice is now registered and meets), `kus_dll_rx_fifo` (-162.7 ps,
  776 failing endpoints, the drain's loop of 37 logic levels from the head
  of the held rows through the window and the ranks of the segment starts
  back to the head, the held count and the pointer) and
  `kus_dll_rx`
  (-98.1 ps, from the segment valids through the nullify chain to the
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
  40 minutes) is run by hand. The replay order proof (`dll_replay`) is
  bounded at depth 21: it reaches a second replay and a replay of three
  frames after an Ack, but never a wrap of the sequence numbers, which only
  the unbounded `dll_replay_counts` and the simulation rows cover. The
  ordering queue proof (`voq_order`) is bounded at depth 9, reads the package
  cut to two ports, and sends every decision to the local port, because a
  remote port stays in flush mode for 32 cycles after reset; the simulation
  row runs both paths with ten ports. When `voq_order` fails, abc's trace
  cannot be converted (an AssertionError in the witness conversion), so the
  run ends in ERROR rather than FAIL; `make formal` fails either way.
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
- `.ci/run` misses the 10-minute aim. The runner compiles one simulator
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
- `make coverage` misses its target (2,031 s with the top-level model
  already built, 100 of 100 runs collected, on a tree on which
  `top_utilization` still failed). Units under 90%: `cfg` branches 88.2%, `csr` branches 55.8%,
  `hpc` lines 72.5%, `lib` lines 80.4% and `route` branches 72.2%. The 77
  rows that CI runs in the simulator only were not run with coverage
  (`COVERAGE_ARGS=--all`), and no run was made to find which of their lines
  they would add. Toggle coverage is not collected.
- Cover points missed in the same run: `cg_tlp.cp_kind` (io),
  `cg_order.cp_case` (ido_passes_p, ro_cpl_passes_p), `cg_order.cp_port`
  (ports 2, 3, 4, 6, 7 and 8), `cg_replay.cp_cause` (nak),
  `cg_replay.cp_port` (every port but 1), `cg_hotplug.cp_event`
  (power_fault, power_off), `cg_contain.cp_reason` (software,
  surprise_down, uncorrectable) and `cg_reset.cp_kind` (upstream_hot). Of
  the crosses, `cg_tlp.x_port_kind` hit 28 of 72 bins (no I/O anywhere, and
  ports 2, 3, 4, 6, 7 and 8 carry only memory writes and messages with
  data), `x_port_size` 30 of 54 (those ports carry only 1-DW and 128-DW
  payloads), `x_mode_kind` 15 of 24, `x_mode_size` 14 of 18 (no 17 to 127
  DW payload at x4 or x8), `x_dir_kind` 11 of 16, `cg_credit.x_credit` 16 of
  24 (no completion credit of the switch exhausted or refilled, and no
  non-posted data credit of either side), `cg_reset.x_reset_traffic` 4 of 8
  (stack resets only when idle, no upstream hot reset) and
  `cg_dlcmsm.x_transition` 6 of 25. That last cross counts every pair of
  states, self-transitions and transitions that the DLCMSM cannot make
  included, and Verilator ignores `binsof`, so ignore bins cannot remove
  them and the cross cannot reach 100% as written.
- `dv/mutants/mutants.tsv` keeps the line numbers of each row at its draw;
  splits of `kus_xbar_src` and `kus_route` have moved several of them, and the
  rows are found by their text.
