// Top-level tests of the protocol models' counterexamples

task automatic run_model_test(string name);
  case (name)
    "model_dr2_second_bad": test_model_dr2_second_bad();
    "model_dr15_busy": test_model_dr15_busy();
    "model_r3_2": test_model_r3_2();
    "model_stamp_wrap": test_model_stamp_wrap();
    "model_ido_overflow": test_model_ido_overflow();
    "model_null_reuse": test_model_null_reuse();
    "model_retry_release": test_model_retry_release();
    "model_unsent_fifo": test_model_unsent_fifo();
    "model_head_once": test_model_head_once();
    default: kus_tb_log::error({"unknown model test ", name});
  endcase
endtask

// An active downstream port other than port 1, for a second source toward port 1
function int second_source();
  int ports[$];
  present_ports(ports);
  for (int i = ports.size() - 1; i >= 0; i--) begin
    if (ports[i] != 1 && agent[ports[i]].dl.state == REF_ACTIVE) return ports[i];
  end
  kus_tb_log::error("no active downstream port besides port 1");
  return 0;
endfunction

// Wait until a node's reads are answered; wait_idle cannot be used while a partner holds credits
task automatic wait_reads_done(int port, int limit, string what);
  int waited = 0;
  while (node[port].open_requests(0) > 0 && waited < limit) begin
    wait_cycles(8);
    waited += 8;
  end
  if (node[port].open_requests(0) > 0) begin
    kus_tb_log::error($sformatf("%s: %0d requests of port %0d open after %0d cycles", what,
                                node[port].open_requests(0), port, limit));
  end
endtask

// Hold every credit release of a partner, or let them go again
function void hold_releases(int port, bit hold);
  agent[port].dl.release_delay_max = hold ? 1000000 : 40;
  if (!hold) foreach (agent[port].dl.release_when[i]) agent[port].dl.release_when[i] = 0;
endfunction

// Wait until a node has seen a number of writes
task automatic wait_writes_seen(int port, int count, int limit, string what);
  int waited = 0;
  while (node[port].writes_seen < count && waited < limit) begin
    wait_cycles(8);
    waited += 8;
  end
  if (node[port].writes_seen < count) begin
    kus_tb_log::error($sformatf("%s: %0d of %0d writes reached port %0d in %0d cycles", what,
                                node[port].writes_seen, count, port, limit));
  end
endtask

// DR-2 model case: TLP 0 good, TLP 1 bad, with the AckNak latency timer expiring between their
// LCRC results. The Ack must name TLP 0 only, so TLP 1 is replayed and delivered once.
task automatic test_model_dr2_second_bad();
  int rounds = 8;
  bring_up();
  wait_idle();
  apb.write(16'h0024, 4);
  node[1].log_order = 1;
  node[1].order_log.delete();
  for (int round = 0; round < rounds; round++) begin
    int first_id;
    wait_cycles(200);
    node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * (2 * round)), 1, 1);
    first_id = agent[0].dl.tx_queue[agent[0].dl.tx_queue.size()-1].id;

    // Corrupt only the second TLP, queued as the first one starts
    while (!agent[0].start_cycle.exists(first_id)) wait_cycles(1);
    agent[0].dl.corrupt_next_tlps = 1;
    node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * (2 * round + 1)), 1, 1);
    wait_idle();
  end
  apb.write(16'h0024, 60);

  if (node[1].order_log.size() != 2 * rounds) begin
    kus_tb_log::error($sformatf("%0d writes delivered at port 1, expected %0d",
                                node[1].order_log.size(), 2 * rounds));
  end
  foreach (node[1].order_log[i]) begin
    if (hdr_addr(node[1].order_log[i].hdr) != node[1].slice_base(0, 0) + 64'(512 * i)) begin
      kus_tb_log::error($sformatf("write %0d delivered out of order", i));
    end
  end
  if (agent[0].dl.naks_received < rounds) begin
    kus_tb_log::error($sformatf("%0d Naks received for %0d bad TLPs", agent[0].dl.naks_received,
                                rounds));
  end
  kus_tb_log::info($sformatf("%0d rounds, %0d Naks, %0d replays at the host's partner", rounds,
                             agent[0].dl.naks_received, agent[0].dl.replays));
  check_credits_idle();
endtask

// DR-15 model case: one source writes to two ports back to back, so the second grant can meet a
// busy source. Every write arrives and every credit returns.
task automatic test_model_dr15_busy();
  int source;
  bring_up();
  wait_idle();
  source = second_source();
  kus_tb_log::info($sformatf("port %0d writes to ports 0 and 1 back to back", source));
  for (int i = 0; i < 64; i++) begin
    while (!agent[source].queue_room()) wait_cycles(1);
    node[source].write_mem(node[0].slice_base(source, 0) + 64'(64 * i), 1 + i % 16, 0);
    node[source].write_mem(node[1].slice_base(source, 0) + 64'(64 * i), 1 + i % 16, 1);
    if (i % 8 == 7) wait_cycles(1 + $urandom_range(40));
  end
  wait_idle();
  check_credits_idle();
endtask

// Spend a partner's posted credits, with its releases held, until hdr_left headers and data_left
// data credits remain. The data is spread evenly over the writes, at most 128 DW each.
task automatic spend_posted(int port, int hdr_left, int data_left, string what);
  longint hdrs = agent[port].dl.advertised[CLS_P].hdr - agent[port].dl.received[CLS_P].hdr;
  longint datas = agent[port].dl.advertised[CLS_P].data - agent[port].dl.received[CLS_P].data;
  longint writes = hdrs - hdr_left;
  longint data_spend = datas - data_left;
  int seen = node[port].writes_seen;
  kus_tb_log::info($sformatf("%s: port %0d offers %0d headers and %0d data credits", what, port,
                             hdrs, datas));
  if (agent[port].dl.advertised[CLS_P].hdr == 0 || agent[port].dl.advertised[CLS_P].data == 0 ||
      writes < 0 || data_spend < writes || data_spend > 32 * writes) begin
    kus_tb_log::error($sformatf("%s: cannot spend down to %0d headers and %0d data credits", what,
                                hdr_left, data_left));
    return;
  end

  for (int i = 0; i < writes; i++) begin
    int credits = int'(data_spend / writes) + ((i < data_spend % writes) ? 1 : 0);
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(node[port].slice_base(0, 0) + 64'h10000 + 64'(512 * (i % 64)), 4 * credits,
                      port);
  end
  wait_writes_seen(port, seen + int'(writes), 40000, what);
  wait_cycles(200);

  hdrs = agent[port].dl.advertised[CLS_P].hdr - agent[port].dl.received[CLS_P].hdr;
  datas = agent[port].dl.advertised[CLS_P].data - agent[port].dl.received[CLS_P].data;
  kus_tb_log::info($sformatf("%s: %0d writes sent, %0d headers and %0d data credits left", what,
                             writes, hdrs, datas));
endtask

// Two sources and back-to-back writes of one queue compete for exactly one maximum TLP of credit
task automatic race_one_credit(int source, string what);
  int seen;
  longint hdrs;
  longint datas;

  // Hold every posted release through the race, because a release delay drawn short would
  // return a credit in the middle of it
  agent[1].dl.hold_release[CLS_P] = 1;
  seen = node[1].writes_seen;
  hdrs = agent[1].dl.advertised[CLS_P].hdr - agent[1].dl.received[CLS_P].hdr;
  datas = agent[1].dl.advertised[CLS_P].data - agent[1].dl.received[CLS_P].data;

  // An UpdateFC still in flight can leave a little more data, so check that exactly one
  // 512-byte write fits
  if (((hdrs < datas / 32) ? hdrs : datas / 32) != 1) begin
    kus_tb_log::error($sformatf("%s: %0d headers and %0d data credits fit other than one write",
                                what, hdrs, datas));
  end
  for (int i = 0; i < 2; i++) begin
    node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * i) + 64'h20000, 128, 1);
  end
  node[source].write_mem(node[1].slice_base(source, 0) + 64'h20000, 128, 1);
  wait_cycles(4000);
  if (node[1].writes_seen - seen != 1) begin
    kus_tb_log::error($sformatf("%s: %0d of 3 competing writes reached port 1 on one TLP of credit",
                                what, node[1].writes_seen - seen));
  end else begin
    kus_tb_log::info($sformatf("%s: one of 3 competing writes sent, the others wait", what));
  end
  agent[1].dl.hold_release[CLS_P] = 0;
  hold_releases(1, 0);
  wait_idle();
endtask

// R3-2 model case: a header credit, then a data credit, at exactly one 512-byte write
task automatic test_model_r3_2();
  int source;
  bring_up();
  wait_idle();
  source = second_source();
  kus_tb_log::info($sformatf("port %0d is the second source toward port 1", source));

  // Headers bind: 1-DW writes leave one header and plenty of data
  hold_releases(1, 1);
  begin
    longint hdrs = agent[1].dl.advertised[CLS_P].hdr - agent[1].dl.received[CLS_P].hdr;
    longint datas = agent[1].dl.advertised[CLS_P].data - agent[1].dl.received[CLS_P].data;
    spend_posted(1, 1, int'(datas - (hdrs - 1)), "one header credit");
  end
  race_one_credit(source, "one header credit");

  // Data binds: 32 data credits and three headers left
  hold_releases(1, 1);
  spend_posted(1, 3, 32, "32 data credits");
  race_one_credit(source, "32 data credits");
  check_credits_idle();
endtask

// M-1 model case: an NP request waits for credits behind a posted write while more than
// 2^(w-1) posted writes pass it, w = 11. Once the posted traffic stops and the NP credits
// return, the request must be sent.
task automatic test_model_stamp_wrap();
  int passes = 1100;
  int np_hdrs;
  int seen;
  bit hold_np = 1;
  kus_tb_request read;
  void'($value$plusargs("passes=%d", passes));
  bring_up();
  wait_idle();

  // Hold port 1's NP credit releases and let the other classes go at once. A release delay is
  // drawn at random up to its maximum and can be short, so every NP release is put back to the
  // maximum each cycle until the hold ends.
  agent[1].dl.release_delay_max = 1000000;
  fork
    while (hold_np) begin
      wait_cycles(1);
      foreach (agent[1].dl.release_when[i]) begin
        if (agent[1].dl.release_cls[i] != CLS_NP) agent[1].dl.release_when[i] = 0;
        else if (hold_np) agent[1].dl.release_when[i] = 1000000;
      end
    end
  join_none

  // Spend every NP header credit of port 1's partner with reads that complete
  np_hdrs = int'(agent[1].dl.advertised[CLS_NP].hdr - agent[1].dl.received[CLS_NP].hdr);
  kus_tb_log::info($sformatf("spending %0d NP header credits of port 1", np_hdrs));
  for (int i = 0; i < np_hdrs; i++) begin
    kus_tb_request spent = null;
    while (spent == null) begin
      while (!agent[0].queue_room()) wait_cycles(1);
      spent = node[0].read_mem(node[1].slice_base(0, 0) + 64'(4 * i), 1, 1);
      if (spent == null) wait_cycles(1);
    end
  end
  wait_reads_done(0, 40000, "reads spending the NP credits");

  // A posted write, then the NP request queued behind it
  seen = node[1].writes_seen;
  node[0].write_mem(node[1].slice_base(0, 0) + 64'h30000, 1, 1);
  read = node[0].read_mem(node[1].slice_base(0, 0) + 64'h30000, 1, 1);
  wait_writes_seen(1, seen + 1, 4000, "the write ahead of the request");

  // Posted writes pass the waiting request
  kus_tb_log::info($sformatf("%0d posted writes pass the waiting request", passes));
  for (int i = 0; i < passes; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(node[1].slice_base(0, 0) + 64'h40000 + 64'(4 * (i % 1024)), 1, 1);
  end
  wait_writes_seen(1, seen + 1 + passes, 200000, "passing writes");
  if (!node[0].outstanding.exists(read.tag)) begin
    kus_tb_log::error("the request completed while port 1 offered no NP credit");
  end

  // Return the NP credits; the request must now complete
  hold_np = 0;
  hold_releases(1, 0);
  wait_idle(20000);
  if (node[0].outstanding.exists(read.tag)) begin
    kus_tb_log::error("the NP request that posted writes passed was never sent (M-1)");
  end
  check_credits_idle();
endtask

// ID table model case: posted writes of three requester IDs, one more than a path's IDO table
// holds, wait for host credits. An IDO completion whose completer ID is the write left out of the
// table must still wait behind them.
task automatic test_model_ido_overflow();
  logic [15:0] own_id;
  logic [15:0] ids[3];
  int cpl_at;
  kus_tb_request req;
  agent[0].dl.adv_hdr = '{1, 64, 320};
  agent[0].dl.adv_data = '{64, 64, 1152};
  bring_up();
  wait_idle();
  node[0].log_order = 1;

  // Take the host's one posted header with a write that stays unreleased
  agent[0].dl.release_delay_max = 1000000;
  node[1].write_mem(node[0].slice_base(1, 0), 1, 0);
  wait_cycles(400);
  node[0].order_log.delete();

  // The host reads from port 1, which holds its IDO completion
  node[1].cpl_ido = 1;
  node[1].hold_cpl = 1;
  req = node[0].read_mem(node[1].slice_base(0, 0), 1, 1);
  while (node[1].held.size() == 0) wait_cycles(4);

  // Queue writes from three functions of port 1's device
  own_id = node[1].req_id;
  foreach (ids[f]) begin
    ids[f] = own_id | 16'(f);
    node[1].req_id = ids[f];
    node[1].write_mem(node[0].slice_base(1, 0) + 64'(512 * (f + 1)), 1, 0);
  end
  node[1].req_id = own_id;
  wait_cycles(200);

  // Release the completion as function 2, the write the full table left out
  node[1].held[0].completer_id = ids[2];
  kus_tb_log::info($sformatf("IDO completion from %04h behind writes of %04h, %04h and %04h",
                             ids[2], ids[0], ids[1], ids[2]));
  node[1].release_held();
  wait_cycles(1500);
  foreach (node[0].order_log[i]) begin
    if (node[0].order_log[i].is_cpl()) begin
      kus_tb_log::error("IDO completion passed a write of its completer missing from the ID table");
    end
  end

  // Return the credits and check that every write arrived ahead of the completion
  agent[0].dl.release_delay_max = 40;
  foreach (agent[0].dl.release_when[i]) agent[0].dl.release_when[i] = 0;
  wait_idle();
  cpl_at = -1;
  foreach (node[0].order_log[i]) begin
    if (node[0].order_log[i].is_cpl() && cpl_at < 0) cpl_at = i;
  end
  if (cpl_at != 3) begin
    kus_tb_log::error($sformatf("the completion arrived as TLP %0d at the host, expected 3",
                                cpl_at));
  end
  if (node[0].outstanding.exists(req.tag)) begin
    kus_tb_log::error("the host's read was never completed");
  end
  check_credits_idle();
endtask

// Nullified TLP model case: the host's partner sends many TLPs first as a nullified copy and then
// good with the same sequence number. Each good TLP must be taken as the next at once, so every
// write arrives once and in order with no Nak and no replay.
task automatic test_model_null_reuse();
  int writes = 200;
  int seen;
  int nullified_before;
  bring_up();
  wait_idle();
  node[1].log_order = 1;
  node[1].order_log.delete();
  seen = node[1].writes_seen;
  nullified_before = agent[0].dl.nullified_sent;
  agent[0].dl.nullify_pct = 30;
  for (int i = 0; i < writes; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(node[1].slice_base(0, 0) + 64'(64 * i), 1 + i % 16, 1);
  end
  wait_writes_seen(1, seen + writes, 100000, "writes behind nullified copies");
  agent[0].dl.nullify_pct = 0;
  wait_idle();

  // Check the order, and that no TLP was lost and replayed
  foreach (node[1].order_log[i]) begin
    if (hdr_addr(node[1].order_log[i].hdr) != node[1].slice_base(0, 0) + 64'(64 * i)) begin
      kus_tb_log::error($sformatf("write %0d delivered out of order", i));
    end
  end
  if (node[1].order_log.size() != writes) begin
    kus_tb_log::error($sformatf("%0d writes delivered at port 1, expected %0d",
                                node[1].order_log.size(), writes));
  end
  if (agent[0].dl.nullified_sent == nullified_before) begin
    kus_tb_log::error("the host's partner sent no nullified copy");
  end
  if (agent[0].dl.naks_received != 0 || agent[0].dl.replays != 0) begin
    kus_tb_log::error($sformatf("%0d Naks and %0d replays with nullified copies on a clean link",
                                agent[0].dl.naks_received, agent[0].dl.replays));
  end
  kus_tb_log::info($sformatf("%0d writes, %0d nullified copies ahead of them",
                             writes, agent[0].dl.nullified_sent - nullified_before));
  check_credits_idle();
endtask

// Train a source at a lower speed with a paced PHY, which leaves idle beats inside its packets,
// so that its long writes to port 1 can be forwarded while they still arrive
function void pace_source(int source, int speed);
  phy[source].card_speed = speed;
  phy[source].rx_paced = 1;
endfunction

// Send long writes from a paced source and from the host to port 1, count what port 1 receives,
// and return the number sent
task automatic cut_through_burst(int source, int writes, int corrupt_pct, string what);
  int seen = node[1].writes_seen;
  agent[source].dl.corrupt_lcrc_pct = corrupt_pct;
  for (int i = 0; i < writes; i++) begin
    while (!agent[source].queue_room() || !agent[0].queue_room()) wait_cycles(1);
    node[source].write_mem(node[1].slice_base(source, 0) + 64'(512 * (i % 64)), 128, 1);
    if (i % 2 == 0) node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * (i % 64)), 128, 1);
    if (i % 16 == 15) wait_cycles($urandom_range(60));
  end
  wait_writes_seen(1, seen + writes + (writes + 1) / 2, 200000, what);
  agent[source].dl.corrupt_lcrc_pct = 0;
  wait_idle();
  kus_tb_log::info($sformatf("%s: %0d writes from port %0d and %0d from the host reached port 1",
                             what, writes, source, (writes + 1) / 2));
endtask

// Retry model case: a cut-through write is admitted and its frame started, then its ingress falls
// behind and the transfer is retried. The retry must release the credit it reserved, so after
// many such writes port 1's partner can still be sent every credit it advertises.
task automatic test_model_retry_release();
  int source;
  int speed;
  if (!$value$plusargs("speed=%d", speed)) speed = 3;
  source = 5;
  pace_source(source, speed);
  bring_up_modes();
  wait_idle();
  kus_tb_log::info($sformatf("port %0d at speed %0d and the host write 512-byte TLPs to port 1",
                             source, phy[source].speed));
  cut_through_burst(source, 256, 0, "cut-through writes");

  // Every advertised posted credit must be usable: a reservation kept by a retry would leave the
  // last writes waiting
  hold_releases(1, 1);
  spend_posted(1, 0, 0, "every posted credit after the retries");
  hold_releases(1, 0);
  wait_idle();
  check_credits_idle();
endtask

// Unsent TLP model case: a cut-through write is admitted and then ends bad before its transfer
// has sent a beat. The drop must release its credit and its reserved FIFO space. Kept FIFO space
// would add up over many such writes until port 1's egress stalls, so many bad writes are sent,
// then long writes must still flow to port 1.
task automatic test_model_unsent_fifo();
  int source;
  int speed;
  if (!$value$plusargs("speed=%d", speed)) speed = 3;
  source = 5;
  pace_source(source, speed);
  bring_up_modes();
  wait_idle();
  kus_tb_log::info($sformatf("port %0d at speed %0d sends writes to port 1, 30%% with a bad LCRC",
                             source, phy[source].speed));
  cut_through_burst(source, 256, 30, "writes with bad LCRCs");
  if (agent[source].dl.naks_received == 0) begin
    kus_tb_log::error("no write with a bad LCRC was answered with a Nak");
  end

  // Port 1's egress FIFO and credits must be whole again
  cut_through_burst(source, 128, 0, "writes after the bad ones");
  hold_releases(1, 1);
  spend_posted(1, 0, 0, "every posted credit after the bad writes");
  hold_releases(1, 0);
  wait_idle();
  check_credits_idle();
endtask

// Head model case: one queue is admitted in consecutive cycles, so its head must not be presented
// again after its admission. Every write of a back-to-back stream arrives exactly once and in
// order while port 1's partner returns credits slowly.
task automatic test_model_head_once();
  int writes = 400;
  int seen;
  bring_up();
  wait_idle();
  node[1].log_order = 1;
  node[1].order_log.delete();
  seen = node[1].writes_seen;
  agent[1].dl.release_delay_max = 400;
  for (int i = 0; i < writes; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(node[1].slice_base(0, 0) + 64'(64 * i), 1 + i % 8, 1);
  end
  wait_writes_seen(1, seen + writes, 100000, "back-to-back writes of one queue");
  hold_releases(1, 0);
  wait_idle();
  if (node[1].order_log.size() != writes) begin
    kus_tb_log::error($sformatf("%0d writes delivered at port 1, expected %0d once each",
                                node[1].order_log.size(), writes));
  end
  foreach (node[1].order_log[i]) begin
    if (hdr_addr(node[1].order_log[i].hdr) != node[1].slice_base(0, 0) + 64'(64 * i)) begin
      kus_tb_log::error($sformatf("write %0d delivered out of order or twice", i));
      break;
    end
  end
  check_credits_idle();
endtask
