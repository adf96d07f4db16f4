// Throughput runs

// Sources kept busy by the runs
bit perf_busy[NUM_PORTS];

// Partner counts at the start of a measured window
longint perf_tlps_start[NUM_PORTS];
longint perf_window_start;

// Most TLPs a partner received between two of its Acks, while perf_watch is set
int perf_unacked_peak[NUM_PORTS];
bit perf_watch;

task automatic run_test_perf(string name);
  case (name)
    "perf_size": test_perf_size();
    "perf_p2p_x4": test_perf_p2p_x4();
    "perf_x8_acks": test_perf_x8_acks();
    "perf_one_credit": test_perf_one_credit();
    default: kus_tb_log::error({"unknown throughput run ", name});
  endcase
endtask

// Zero-length write: one DW on the link, no byte enabled
function void perf_zero_write(int src, logic [63:0] addr, int dest);
  kus_tlp tlp = node[src].new_tlp();
  byte unsigned bytes[$];
  logic [31:0] dw = $urandom;
  tlp.fmt = FMT_3DW_D;
  tlp.tlp_type = TYPE_MEM;
  tlp.length = 10'd1;
  tlp.address = addr;
  tlp.first_be = 4'h0;
  tlp.last_be = 4'h0;
  tlp.tag = 8'(node[src].writes_issued);
  tlp.payload.push_back(dw);
  for (int k = 0; k < 4; k++) bytes.push_back(dw[8*k+:8]);
  e2e.expect_write(kus_tb_e2e::key_of(tlp.header(), bytes), dest);
  node[src].writes_issued++;
  node[src].send(tlp);
endfunction

// Zero-length read. Its completion carries one DW whose value is undefined.
function kus_tb_request perf_zero_read(int src, logic [63:0] addr, int dest);
  kus_tb_request req = new();
  kus_tlp tlp = node[src].new_tlp();
  int tag = node[src].alloc_tag();
  if (tag < 0) return null;
  tlp.fmt = FMT_3DW;
  tlp.tlp_type = TYPE_MEM;
  tlp.length = 10'd1;
  tlp.address = addr;
  tlp.first_be = 4'h0;
  tlp.last_be = 4'h0;
  tlp.tag = 8'(tag);
  req.tag = tag;
  req.dest_port = dest;
  req.addr = addr;
  req.dws = 1;
  req.check_data = 0;
  for (int i = 0; i < 4; i++) req.expected.push_back(pattern(addr + i));
  req.issue_cycle = cycle;
  req.hdr = tlp.header();
  node[src].outstanding[tag] = req;
  node[src].reads_in_block[addr>>9]++;
  node[src].requests_issued++;
  node[src].send(tlp);
  return req;
endfunction

// Keep a partner's transmit queue full of writes of one size, to the targets in turn. Writes go
// to blocks 64 to 127 of each slice and reads to blocks 0 to 63, so no read covers a write.
task automatic perf_write_loop(int src, int dests[$], int bytes);
  int n = 0;
  while (perf_busy[src]) begin
    while (perf_busy[src] && agent[src].queue_room()) begin
      int dest = dests[n % dests.size()];
      logic [63:0] addr = node[dest].slice_base(src, 0) +
          64'(512 * (64 + (n / dests.size()) % 64));
      if (bytes == 0) perf_zero_write(src, addr, dest);
      else node[src].write_mem(addr, bytes / 4, dest);
      n++;
    end
    wait_cycles(1);
  end
endtask

// Keep a requester's transmit queue full of reads of one size, up to 240 open
task automatic perf_read_loop(int src, int dest, int bytes);
  int n = 0;
  while (perf_busy[src]) begin
    while (perf_busy[src] && agent[src].queue_room() && node[src].outstanding.size() < 240) begin
      kus_tb_request req;
      logic [63:0] addr = node[dest].slice_base(src, 0) + 64'(512 * (n % 64));
      if (bytes == 0) req = perf_zero_read(src, addr, dest);
      else req = node[src].read_mem(addr, bytes / 4, dest);
      if (req == null) break;
      n++;
    end
    wait_cycles(1);
  end
endtask

// Track how many TLPs each partner holds unacknowledged
task automatic perf_ack_watch(int ports[$]);
  int acks[NUM_PORTS];
  longint base[NUM_PORTS];
  foreach (ports[i]) begin
    acks[ports[i]] = agent[ports[i]].dl.acks_sent;
    base[ports[i]] = agent[ports[i]].dl.tlps_received;
    perf_unacked_peak[ports[i]] = 0;
  end
  while (perf_watch) begin
    wait_cycles(1);
    foreach (ports[i]) begin
      int p = ports[i];
      int held = int'(agent[p].dl.tlps_received - base[p]);
      if (held > perf_unacked_peak[p]) perf_unacked_peak[p] = held;
      if (agent[p].dl.acks_sent != acks[p]) begin
        acks[p] = agent[p].dl.acks_sent;
        base[p] = agent[p].dl.tlps_received;
      end
    end
  end
endtask

function void perf_start(int ports[$]);
  foreach (ports[i]) begin
    phy[ports[i]].clear_measure();
    phy[ports[i]].measure = 1;
    perf_tlps_start[ports[i]] = agent[ports[i]].dl.tlps_received;
  end
  perf_window_start = cycle;
endfunction

function void perf_stop(int ports[$]);
  foreach (ports[i]) phy[ports[i]].measure = 0;
endfunction

// Transmit segments used in ready cycles, in percent
function real perf_used(int port);
  kus_tb_phy ph = phy[port];
  return (ph.seg_slots == 0) ? 0.0 : 100.0 * ph.segs_used / ph.seg_slots;
endfunction

function real perf_tlp_used(int port);
  kus_tb_phy ph = phy[port];
  return (ph.seg_slots == 0) ? 0.0 : 100.0 * ph.segs_tlp / ph.seg_slots;
endfunction

// TLPs that the partner received per cycle of the window
function real perf_rate(int port);
  longint span = cycle - perf_window_start;
  return (span == 0) ? 0.0 : real'(agent[port].dl.tlps_received - perf_tlps_start[port]) / span;
endfunction

// Bytes the partner sent to the switch, as a share of its line rate
function real perf_ingress(int port);
  longint span = cycle - perf_window_start;
  return (span == 0) ? 0.0 : 100.0 * 1000.0 * phy[port].rx_bytes / (phy[port].rate_milli() * span);
endfunction

// TLPs per cycle that the port's line carries for frames of a given TLP size
function real perf_link_bound(int port, int tlp_dw);
  return phy[port].rate_milli() / (1000.0 * 4 * (tlp_dw + 2));
endfunction

function void perf_egress_line(string what, int port, int tlp_dw);
  real bound = perf_link_bound(port, tlp_dw);
  $display("%s", $sformatf({"PERF %s: egress port %0d beats %5.1f%% (TLP %5.1f%%) target 90%%, ",
                            "%4.2f TLP/cycle, line bound %4.2f, routing target %4.2f"},
                           what, port, perf_used(port), perf_tlp_used(port), perf_rate(port),
                           bound, (bound < 1.0) ? bound : 1.0));
endfunction

// DR-11: throughput per payload size on x16, writes from the host to port 1, then reads of the
// host from port 1 (requests leave at port 1, completions at port 0)
task automatic test_perf_size();
  int sizes[$] = '{0, 4, 32, 64, 128, 256, 512};
  int down[$] = '{1};
  int both[$] = '{0, 1};
  int warm = 200;
  int window = 800;
  bring_up();
  wait_idle();
  foreach (sizes[i]) begin
    int bytes = sizes[i];
    int dws = (bytes == 0) ? 1 : bytes / 4;
    kus_tb_log::info($sformatf("writes of %0d bytes from port 0 to port 1", bytes));
    perf_busy[0] = 1;
    fork
      perf_write_loop(0, down, bytes);
    join_none
    wait_cycles(warm);
    perf_start(both);
    wait_cycles(window);
    perf_stop(both);
    perf_busy[0] = 0;
    perf_egress_line($sformatf("x16 write %3d B", bytes), 1, 3 + dws);
    $display("PERF x16 write %3d B: port 0 sent %5.1f%% of its line rate", bytes, perf_ingress(0));
    wait_idle();

    kus_tb_log::info($sformatf("reads of %0d bytes by port 0 from port 1", bytes));
    perf_busy[0] = 1;
    fork
      perf_read_loop(0, 1, bytes);
    join_none
    wait_cycles(warm);
    perf_start(both);
    wait_cycles(window);
    perf_stop(both);
    perf_busy[0] = 0;
    perf_egress_line($sformatf("x16 read  %3d B", bytes), 1, 3);
    perf_egress_line($sformatf("x16 cpl   %3d B", bytes), 0, 3 + dws);
    $display("PERF x16 read  %3d B: %0d reads open at the end of the window", bytes,
             node[0].outstanding.size());
    wait_idle();
  end
  check_credits_idle();
endtask

// DR-5: every x4 port of stack 1 writes 512-byte TLPs to its peer in stack 2 at line rate
task automatic test_perf_p2p_x4();
  int sources[$] = '{1, 2, 3, 4};
  int sinks[$] = '{5, 6, 7, 8};
  int all[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
  int window = 2500;
  real worst = 100.0;
  bring_up_modes();
  wait_idle();
  foreach (sources[i]) begin
    int src = sources[i];
    int dests[$];
    dests.push_back(sinks[i]);
    perf_busy[src] = 1;
    fork
      perf_write_loop(src, dests, 512);
    join_none
  end
  wait_cycles(500);
  perf_start(all);
  wait_cycles(window);
  perf_stop(all);
  foreach (sources[i]) perf_busy[sources[i]] = 0;
  foreach (sinks[i]) begin
    perf_egress_line($sformatf("4x4 p2p port %0d to %0d", sources[i], sinks[i]), sinks[i],
                     3 + 128);
    $display("PERF 4x4 p2p port %0d to %0d: source sent %5.1f%% of its line rate",
             sources[i], sinks[i], perf_ingress(sources[i]));
    if (perf_used(sinks[i]) < worst) worst = perf_used(sinks[i]);
    if (perf_used(sinks[i]) < 90.0) begin
      kus_tb_log::error($sformatf("4x4 p2p port %0d egress %5.1f%% under the 90%% target",
                                  sinks[i], perf_used(sinks[i])));
    end
  end
  $display("PERF 4x4 p2p worst egress %5.1f%% (target 90%%)", worst);
  wait_idle(80000);
  check_credits_shares();
endtask

// DR-4: the host and port 5 write 512-byte TLPs to both x8 ports of stack 1, first with the
// partners' usual Ack latency, then with each partner holding its Acks for 290 cycles, so that
// a TLP is acknowledged up to 300 cycles (500 ns) after the switch sent it
task automatic test_perf_x8_acks();
  int sources[$] = '{0, 5};
  int sinks[$] = '{1, 3};
  int window = 2500;
  real used[2][2];
  int replays[2][2];
  int peak[2][2];
  int usual = agent[1].dl.acknak_limit;
  bring_up_modes();
  wait_idle();
  foreach (sources[i]) begin
    int src = sources[i];
    perf_busy[src] = 1;
    fork
      perf_write_loop(src, sinks, 512);
    join_none
  end
  for (int phase = 0; phase < 2; phase++) begin
    int ack_limit = (phase == 0) ? usual : 290;
    foreach (sinks[i]) agent[sinks[i]].dl.acknak_limit = ack_limit;
    kus_tb_log::info($sformatf("partners of ports 1 and 3 acknowledge after %0d cycles", ack_limit));
    wait_cycles(500);
    foreach (sinks[i]) replays[phase][i] = agent[sinks[i]].mon.replay_starts;
    perf_watch = 1;
    fork
      perf_ack_watch(sinks);
    join_none
    perf_start(sinks);
    wait_cycles(window);
    perf_stop(sinks);
    perf_watch = 0;
    foreach (sinks[i]) begin
      used[phase][i] = perf_used(sinks[i]);
      replays[phase][i] = agent[sinks[i]].mon.replay_starts - replays[phase][i];
      peak[phase][i] = perf_unacked_peak[sinks[i]];
      perf_egress_line($sformatf("2x8 Ack latency %3d", ack_limit), sinks[i], 3 + 128);
      $display("%s", $sformatf({"PERF 2x8 Ack latency %3d: port %0d held up to %0d TLPs ",
                                "(%0d bytes) unacknowledged, %0d replays"},
                               ack_limit, sinks[i], peak[phase][i], peak[phase][i] * 532,
                               replays[phase][i]));
    end
  end
  foreach (sources[i]) perf_busy[sources[i]] = 0;
  foreach (sinks[i]) begin
    $display("%s", $sformatf({"PERF 2x8 port %0d: beats %5.1f%% with 500 ns Acks against ",
                              "%5.1f%% with prompt Acks (target 90%%)"},
                             sinks[i], used[1][i], used[0][i]));
    for (int phase = 0; phase < 2; phase++) begin
      if (used[phase][i] < 90.0) begin
        kus_tb_log::error($sformatf("2x8 port %0d egress %5.1f%% with %s Acks under the 90%% target",
                                    sinks[i], used[phase][i], (phase == 0) ? "prompt" : "500 ns"));
      end
    end
  end
  foreach (sinks[i]) agent[sinks[i]].dl.acknak_limit = usual;
  wait_idle(80000);
  check_credits_shares();
endtask

// R3-2: port 1 (x4) is offered posted and completion credits for exactly one 512-byte TLP while
// the host and port 5 write to it back to back and the host returns 512-byte completions to its
// reads. The partner's data link layer flags any TLP beyond the credits it advertised.
task automatic test_perf_one_credit();
  int writes = 40;
  int reads = 16;
  int issued_writes[NUM_PORTS];
  int issued_reads = 0;
  int waited = 0;
  int sink[$] = '{1};
  agent[1].dl.adv_hdr = '{1, 64, 1};
  agent[1].dl.adv_data = '{32, 64, 32};
  agent[1].dl.fc_update_period = 16;
  agent[1].dl.release_delay_max = 24;
  bring_up_modes();
  wait_idle();
  phy[1].ready_pct = 60;
  kus_tb_log::info($sformatf("port 1 partner offers P %0d/%0d and Cpl %0d/%0d",
                             agent[1].dl.adv_hdr[CLS_P], agent[1].dl.adv_data[CLS_P],
                             agent[1].dl.adv_hdr[CLS_CPL], agent[1].dl.adv_data[CLS_CPL]));
  issued_writes = '{default: 0};
  perf_start(sink);
  while ((issued_writes[0] < writes || issued_writes[5] < writes || issued_reads < reads) &&
         waited < 40000) begin
    if (issued_writes[0] < writes && agent[0].queue_room()) begin
      node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * issued_writes[0]), 128, 1);
      issued_writes[0]++;
    end
    if (issued_writes[5] < writes && agent[5].queue_room()) begin
      node[5].write_mem(node[1].slice_base(5, 0) + 64'(512 * issued_writes[5]), 128, 1);
      issued_writes[5]++;
    end
    if (issued_reads < reads && agent[1].queue_room()) begin
      if (node[1].read_mem(node[0].slice_base(1, 0) + 64'(512 * issued_reads), 128, 0) != null)
        issued_reads++;
    end
    wait_cycles(1);
    waited++;
  end
  wait_idle(80000);
  perf_stop(sink);
  $display("%s", $sformatf({"PERF one credit: port 1 received %0d TLPs in %0d cycles ",
                            "(%4.2f TLP/cycle), beats %5.1f%%, %0d errors at its partner"},
                           agent[1].dl.tlps_received - perf_tlps_start[1],
                           cycle - perf_window_start, perf_rate(1), perf_used(1),
                           agent[1].dl.errors));
  if (issued_writes[0] < writes || issued_writes[5] < writes || issued_reads < reads) begin
    kus_tb_log::error($sformatf("sources issued %0d and %0d of %0d writes and %0d of %0d reads",
                                issued_writes[0], issued_writes[5], writes, issued_reads, reads));
  end
  phy[1].ready_pct = 100;
  check_credits_shares();
endtask
