// Top-level tests of TLPs released while they still arrive

// Long writes and reads from every port of a stack, to its peers and the host, and host writes
// toward it. The reads bring completions toward the stack while the writes are still arriving.
task automatic race_burst(int ports[$], int round);
  logic [63:0] offset = 64'(4096 * (round % 8));
  foreach (ports[i]) begin
    int port = ports[i];
    int peer = ports[(i+1)%ports.size()];
    kus_tb_request req;
    for (int k = 0; k < 4 && peer != port; k++) begin
      node[port].write_mem(node[peer].slice_base(port, 0) + offset + 64'(512 * k), 128, peer);
    end
    node[port].write_mem(node[0].slice_base(port, 0) + offset + 64'h800, 128, 0);
    req = node[port].read_mem(node[0].slice_base(port, 0) + offset, 128, 0);
    node[0].write_mem(node[port].slice_base(0, 0) + offset, 128, port);
    node[0].write_mem(node[port].slice_base(0, 0) + offset + 64'h200, 32, port);
  end
endtask

// Every write not yet delivered may be lost with the links of the stack
function void race_release_writes();
  foreach (e2e.expected_port[key]) begin
    if (e2e.delivered[key] == 0) e2e.mark_optional(key);
  end
endfunction

// Re-bifurcate stack 1 between 4x4 and 2x8 while writes and completions toward it, and long
// writes from its own ports, are in flight. Each trial applies the new mode one cycle later after
// the burst than the trial before, so that the links drop, the queues flush and the stack reset
// land on every phase of the arrivals. +trials=N, +first=C and +step=C set the sweep.
task automatic test_race_rebif();
  int trials;
  int first;
  int step;
  int ports[$];
  bif_e mode;
  if (!$value$plusargs("trials=%d", trials)) trials = 24;
  if (!$value$plusargs("first=%d", first)) first = 0;
  if (!$value$plusargs("step=%d", step)) step = 1;
  bring_up_modes();
  mode = BIF_X4;
  for (int trial = 0; trial < trials; trial++) begin
    int delay = first + step * trial;
    bif_e next = (mode == BIF_X4) ? BIF_X8 : BIF_X4;
    stack_ports(1, ports);
    kus_tb_log::info($sformatf("trial %0d: burst on ports %p, %s applied %0d cycles later", trial,
                               ports, next.name(), delay));
    race_burst(ports, trial);
    wait_cycles(delay);
    release_expectations(ports);
    race_release_writes();
    apply_stack(1, next);
    foreach (ports[i]) forget_card(ports[i]);
    stack_ports(1, ports);
    foreach (ports[i]) begin
      forget_card(ports[i]);
      program_bridge(ports[i]);
      for (int c = 0; c < NUM_CLS; c++) begin
        share_hdr[ports[i]][c] = init_hdr[ports[i]][c];
        share_data[ports[i]][c] = init_data[ports[i]][c];
      end
    end
    mode = next;
    wait_idle(40000);
  end

  // Check the buffer with traffic everywhere after the last change
  kus_tb_log::info("random traffic on every port after the sweep");
  start_all_traffic(150, 128);
  wait_generated(300000);
  wait_idle(100000);
  check_credits_shares();
endtask

// DR-4 in 4x4: the host and port 5 write 512-byte TLPs to the four x4 ports of stack 1, first with
// the partners' usual Ack latency, then with each partner holding its Acks for 290 cycles, so that
// a TLP is acknowledged up to 300 cycles (500 ns) after the switch sent it. Every port must use 90%
// of its transmit segments in both phases.
task automatic test_perf_x4_acks();
  int sources[$] = '{0, 5};
  int sinks[$] = '{1, 2, 3, 4};
  int window = 2500;
  int usual = agent[1].dl.acknak_limit;
  real used[2][4];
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
    kus_tb_log::info($sformatf("partners of ports 1 to 4 acknowledge after %0d cycles", ack_limit));
    wait_cycles(800);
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
      perf_egress_line($sformatf("4x4 Ack latency %3d", ack_limit), sinks[i], 3 + 128);
      $display("%s", $sformatf({"PERF 4x4 Ack latency %3d: port %0d held up to %0d TLPs ",
                                "(%0d bytes) unacknowledged"},
                               ack_limit, sinks[i], perf_unacked_peak[sinks[i]],
                               perf_unacked_peak[sinks[i]] * 532));
    end
  end
  foreach (sources[i]) perf_busy[sources[i]] = 0;
  foreach (sinks[i]) begin
    $display("%s", $sformatf("PERF 4x4 port %0d: beats %5.1f%% with 500 ns Acks against %5.1f%% with prompt Acks",
                             sinks[i], used[1][i], used[0][i]));
    for (int phase = 0; phase < 2; phase++) begin
      if (used[phase][i] < 90.0) begin
        kus_tb_log::error($sformatf("4x4 port %0d used %4.1f%% of its transmit segments with %s Acks, target 90%%",
                                    sinks[i], used[phase][i], (phase == 0) ? "prompt" : "500 ns"));
      end
    end
  end
  foreach (sinks[i]) agent[sinks[i]].dl.acknak_limit = usual;
  wait_idle(80000);
  check_credits_shares();
endtask

// DR-11 for reads: the host reads from port 1 with up to 240 reads open, while the partner of
// port 1 advertises 256 non-posted headers, enough for its 100-cycle credit loop (UpdateFC every
// 60 cycles, releases up to 40 cycles late). Read requests of 0 to 64 bytes must leave at port 1
// at one per cycle, the routing rate. Reads of 128 bytes are bound by their completions, which
// fill the host's link, so their rate is checked against the completions' line bound.
task automatic test_perf_reads();
  int sizes[$] = '{0, 4, 32, 64, 128};
  int both[$] = '{0, 1};
  int warm = 200;
  int window = 800;
  agent[1].dl.adv_hdr[CLS_NP] = 256;
  bring_up();
  wait_idle();
  foreach (sizes[i]) begin
    int bytes = sizes[i];
    int dws = (bytes == 0) ? 1 : bytes / 4;
    real target;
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
    target = perf_link_bound(0, 3 + dws);
    if (target > 1.0) target = 1.0;
    if (perf_rate(1) < 0.95 * target) begin
      kus_tb_log::error($sformatf("reads of %0d bytes: %4.2f requests per cycle at port 1, target %4.2f",
                                  bytes, perf_rate(1), target));
    end
    wait_idle();
  end
  check_credits_idle();
endtask

task automatic run_test_race(string name);
  case (name)
    "race_rebif": test_race_rebif();
    "perf_x4_acks": test_perf_x4_acks();
    "perf_reads": test_perf_reads();
    default: kus_tb_log::error({"unknown race test ", name});
  endcase
endtask
