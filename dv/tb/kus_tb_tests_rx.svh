// Receive path and replay tests

// Per-port data link counters
function automatic logic [15:0] replay_count_addr(int port);
  return 16'(16'h0404 + 16 * port);
endfunction

function automatic logic [15:0] nak_count_addr(int port);
  return 16'(16'h0408 + 16 * port);
endfunction

// The first n counts of a per-DW table, as text
function automatic string rx_counts(int counts[RX_BEAT_DWS + 1], int n);
  string text = "";
  for (int d = 0; d < n; d++) text = {text, (d == 0) ? "" : " ", $sformatf("%0d", counts[d])};
  return text;
endfunction

// Wait until the partner's replay has been sent, with a limit
task automatic rx_wait_replay_done(kus_dl_ref dl, int limit, string what);
  int waited = 0;
  while (dl.replay_pending || dl.replay_index >= 0) begin
    wait_cycles(1);
    if (++waited > limit) begin
      kus_tb_log::error($sformatf("%s: replay not finished within %0d cycles", what, limit));
      return;
    end
  end
endtask

// Queue one 36-byte write (a 3-DW header and 4 DW of data) from src to dst
function void rx_write36(int src, int dst, ref int index);
  node[src].write_mem(node[dst].slice_base(src, 0) + 64'(64 * (index % 1024)), 4, dst);
  index++;
endfunction

// Keep the partner's queue full of 36-byte writes for the given number of cycles
task automatic rx_feed36(int src, int dst, int cycles, ref int index);
  repeat (cycles) begin
    while (agent[src].dl.tx_queue.size() < 16) rx_write36(src, dst, index);
    wait_cycles(1);
  end
endtask

// Queue as many 36-byte writes as the posted credits left to the partner of src cover
function int rx_queue_credits(int src, int dst, ref int index);
  kus_dl_ref dl = agent[src].dl;
  longint left = dl.limit[CLS_P].hdr - dl.consumed[CLS_P].hdr - dl.tx_queue.size();
  if (dl.limit[CLS_P].data - dl.consumed[CLS_P].data - dl.tx_queue.size() < left) begin
    left = dl.limit[CLS_P].data - dl.consumed[CLS_P].data - dl.tx_queue.size();
  end
  if (left <= 0) return 0;
  repeat (left) rx_write36(src, dst, index);
  return int'(left);
endfunction

// With the egress of dst stalled, queue writes until the partner of src has spent every posted
// header credit and no credit has come back for 300 cycles
task automatic rx_spend_credits(int src, int dst, ref int index);
  kus_dl_ref dl = agent[src].dl;
  int quiet = 0;
  int waited = 0;
  while (quiet < 300) begin
    if (rx_queue_credits(src, dst, index) > 0) begin
      quiet = 0;
    end else if (dl.tx_queue.size() == 0) begin
      quiet++;
    end
    wait_cycles(1);
    if (++waited > 20000) begin
      kus_tb_log::error($sformatf("port %0d: %0d writes still queued after 20000 cycles", src,
                                  dl.tx_queue.size()));
      return;
    end
  end
endtask

// Print the receive FIFO peak of src against the bound of doc/dll.rst
function void rx_fifo_report(int src, string what);
  int peak_bytes = 4 * phy[src].rx_fifo_peak;
  int bound = storm_fifo_bound(int'(phy[src].vif.slot_segs));
  $display("RX_FIFO %s x%0d: peak %0d bytes (bound %0d)", what, 4 * int'(phy[src].vif.slot_segs),
           peak_bytes, bound);
  if (peak_bytes > bound) begin
    kus_tb_log::error($sformatf("%s: receive FIFO peak %0d bytes over the bound of %0d", what,
                                peak_bytes, bound));
  end
endfunction

// Acks lost for a whole REPLAY_TIMER period, or a Nak loop, under a storm of 36-byte writes from
// port 1 to port 5 at line rate. The partner then replays and spends every credit against a
// stalled egress. Nothing may be lost or duplicated, and the credits return at idle.
task automatic test_rx_replay_storm(bit nak_loop);
  localparam int SRC = 1;
  localparam int DST = 5;
  kus_dl_ref dl = agent[SRC].dl;
  int index = 0;
  int replays_before;
  int naks_before;
  int sent_before;
  int buffered;
  int replayed_before;
  int waited;
  longint burst_bytes;
  longint burst_start;
  logic [31:0] nak_count_before;
  logic [31:0] nak_count_after;
  string what = nak_loop ? "Nak loop" : "Acks lost";

  bring_up_modes();
  wait_idle();
  apb.read(nak_count_addr(SRC), nak_count_before);
  phy[SRC].idle_pct = 0;
  phy[SRC].rx_fifo_peak = 0;
  replays_before = dl.replays;
  naks_before = dl.naks_received;
  sent_before = dl.tlps_sent;

  if (!nak_loop) begin
    // Lose every Ack from the first write until the replay has been sent
    agent[SRC].drop_rx_acks = 1;
    kus_tb_log::info($sformatf("storm with the switch's Acks lost, REPLAY_TIMER %0d cycles",
                               dl.replay_limit));
    rx_feed36(SRC, DST, dl.replay_limit - 200, index);

    // Let the switch return its credits, then stall the egress as the replay starts
    replayed_before = agent[SRC].replayed_sent;
    waited = 0;
    while (dl.replays == replays_before) begin
      wait_cycles(1);
      if (++waited > 2 * dl.replay_limit) begin
        kus_tb_log::error("the partner's REPLAY_TIMER never expired");
        break;
      end
    end
    phy[DST].ready_pct = 0;
    burst_bytes = phy[SRC].rx_bytes;
    burst_start = cycle;
    buffered = dl.replay_buffer.size();
    void'(rx_queue_credits(SRC, DST, index));
    kus_tb_log::info($sformatf("replay of %0d frames starts, %0d writes sent so far, %0d Acks lost",
                               buffered, dl.tlps_sent - sent_before,
                               agent[SRC].rx_acks_dropped));
    rx_wait_replay_done(dl, 20000, what);
    if (agent[SRC].replayed_sent - replayed_before != buffered) begin
      kus_tb_log::error($sformatf("the partner replayed %0d frames of the %0d it held",
                                  agent[SRC].replayed_sent - replayed_before, buffered));
    end
    if (buffered < 300) begin
      kus_tb_log::error($sformatf("only %0d frames unacknowledged at the replay", buffered));
    end
    agent[SRC].drop_rx_acks = 0;
  end else begin
    // Damage about one new or replayed frame in 40 for a REPLAY_TIMER period
    dl.corrupt_lcrc_pct = 3;
    agent[SRC].corrupt_replay_pct = 3;
    kus_tb_log::info($sformatf("storm with damaged LCRCs for %0d cycles", dl.replay_limit));
    rx_feed36(SRC, DST, dl.replay_limit, index);
    dl.corrupt_lcrc_pct = 0;
    agent[SRC].corrupt_replay_pct = 0;
    phy[DST].ready_pct = 0;
    burst_bytes = phy[SRC].rx_bytes;
    burst_start = cycle;
    void'(rx_queue_credits(SRC, DST, index));
    kus_tb_log::info($sformatf("loop ends: %0d Naks, %0d replays, %0d replayed frames, %0d damaged",
                               dl.naks_received - naks_before, dl.replays - replays_before,
                               agent[SRC].replayed_sent, agent[SRC].replays_corrupted));
    if (dl.naks_received - naks_before < 3) begin
      kus_tb_log::error($sformatf("only %0d Naks in the loop", dl.naks_received - naks_before));
    end
  end

  // Report the rate up to the last queued write, then spend every credit against the stalled
  // egress
  waited = 0;
  while (dl.tx_queue.size() > 0 && waited < 20000) begin
    wait_cycles(1);
    waited++;
  end
  $display("RX_RATE %s x%0d: %0d bytes in %0d cycles from the replay or loop end, %0.1f%% of line rate",
           what, 4 * int'(phy[SRC].vif.slot_segs), phy[SRC].rx_bytes - burst_bytes,
           cycle - burst_start, offered_pct(SRC, phy[SRC].rx_bytes - burst_bytes,
                                            int'(cycle - burst_start)));
  rx_spend_credits(SRC, DST, index);
  wait_cycles(500);
  rx_fifo_report(SRC, what);

  // Drain, and find every write delivered once and every credit back
  phy[DST].ready_pct = 100;
  phy[SRC].idle_pct = 20;
  wait_idle(100000);
  check_credits_idle();
  apb.read(nak_count_addr(SRC), nak_count_after);
  kus_tb_log::info($sformatf("%s: %0d writes, %0d replays, %0d Naks received, NAK_SENT %0d",
                             what, dl.tlps_sent - sent_before, dl.replays - replays_before,
                             dl.naks_received - naks_before,
                             nak_count_after[15:0] - nak_count_before[15:0]));
  if (16'(nak_count_after[15:0] - nak_count_before[15:0]) != 16'(dl.naks_received - naks_before)) begin
    kus_tb_log::error($sformatf("NAK_SENT of port %0d rose by %0d, the partner received %0d Naks",
                                SRC, 16'(nak_count_after[15:0] - nak_count_before[15:0]),
                                dl.naks_received - naks_before));
  end
  if (!nak_loop) begin
    // Duplicates are answered with Acks, never with a Nak
    if (dl.naks_received != naks_before) begin
      kus_tb_log::error($sformatf("%0d Naks for duplicate TLPs", dl.naks_received - naks_before));
    end
    if (dl.replays - replays_before != 1) begin
      kus_tb_log::error($sformatf("%0d replays, expected exactly one", dl.replays - replays_before));
    end
  end
endtask

// A nullified TLP followed at once by the TLP with the same sequence number, for every pair of
// start DWs of the two in the receive beat of port 1
task automatic test_rx_null_phase();
  localparam int SRC = 1;
  localparam int DST = 5;
  kus_dl_ref dl = agent[SRC].dl;
  int width;
  int count = 0;
  int seen;
  int nullified_before;
  int missing_null = 0;
  int missing_reuse = 0;

  bring_up_modes();
  wait_idle();
  width = SEG_DWS * int'(phy[SRC].vif.slot_segs);
  node[DST].log_order = 1;
  node[DST].order_log.delete();
  seen = node[DST].writes_seen;
  nullified_before = dl.nullified_sent;
  phy[SRC].clear_starts();
  phy[SRC].idle_pct = 0;
  phy[SRC].align_nullified = 1;
  dl.nullify_pct = 100;

  // Choose the payload so that the good TLP starts at DW q when its nullified copy starts at p
  for (int p = 0; p < width; p++) begin
    for (int q = 0; q < width; q++) begin
      int dws = (q - p - 5 + 3 * width) % width;
      if (dws == 0) dws = width;
      while (dl.tx_queue.size() >= 16) wait_cycles(1);
      phy[SRC].align_dws.push_back(p);
      node[SRC].write_mem(node[DST].slice_base(SRC, 0) + 64'(128 * (count % 512)), dws, DST);
      count++;
    end
  end
  kus_tb_log::info($sformatf("%0d writes queued behind nullified copies at x%0d", count,
                             width / 2));
  wait_writes_seen(DST, seen + count, 100000, "writes behind nullified copies");
  dl.nullify_pct = 0;
  phy[SRC].align_nullified = 0;
  phy[SRC].idle_pct = 20;
  wait_idle();

  // Every phase met, every write once and in order, no Nak and no replay
  for (int d = 0; d < width; d++) begin
    if (phy[SRC].null_starts[d] == 0) missing_null++;
    if (phy[SRC].reuse_starts[d] == 0) missing_reuse++;
  end
  $display("NULL_PHASE x%0d: %0d nullified copies, starts per DW %s, good TLPs behind them per DW %s",
           width / 2, dl.nullified_sent - nullified_before, rx_counts(phy[SRC].null_starts, width),
           rx_counts(phy[SRC].reuse_starts, width));
  if (missing_null > 0 || missing_reuse > 0) begin
    kus_tb_log::error($sformatf("%0d DWs without a nullified start, %0d without a good TLP behind one",
                                missing_null, missing_reuse));
  end
  foreach (node[DST].order_log[i]) begin
    if (hdr_addr(node[DST].order_log[i].hdr) != node[DST].slice_base(SRC, 0) + 64'(128 * (i % 512)))
    begin
      kus_tb_log::error($sformatf("write %0d delivered out of order", i));
      break;
    end
  end
  if (node[DST].order_log.size() != count) begin
    kus_tb_log::error($sformatf("%0d writes delivered at port %0d, expected %0d",
                                node[DST].order_log.size(), DST, count));
  end
  if (dl.naks_received != 0 || dl.replays != 0) begin
    kus_tb_log::error($sformatf("%0d Naks and %0d replays with nullified copies on a clean link",
                                dl.naks_received, dl.replays));
  end
  check_credits_idle();
endtask

// Minimum-size TLPs back to back from port 1, the first of each burst at each DW of the beat
task automatic test_rx_min_phase();
  localparam int SRC = 1;
  localparam int DST = 5;
  kus_dl_ref dl = agent[SRC].dl;
  int width;
  int most;
  int reads = 0;
  int missing = 0;
  int waited;

  bring_up_modes();
  wait_idle();
  width = SEG_DWS * int'(phy[SRC].vif.slot_segs);
  most = (width + 4) / 5;
  phy[SRC].clear_starts();
  phy[SRC].idle_pct = 0;
  phy[SRC].align_nullified = 0;

  // One burst of 20-byte reads per start DW, as many as the switch offers non-posted credits for
  for (int p = 0; p < width; p++) begin
    longint left = dl.limit[CLS_NP].hdr - dl.consumed[CLS_NP].hdr;
    if (left > 128) left = 128;
    phy[SRC].align_dws.push_back(p);
    for (int i = 0; i < left; i++) begin
      if (node[SRC].read_mem(node[DST].slice_base(SRC, 0) + 64'(512 * i + 4 * p), 1, DST) == null)
      begin
        kus_tb_log::error("no free tag for a read");
        break;
      end
      reads++;
    end
    waited = 0;
    while (node[SRC].outstanding.size() > 0 || dl.tx_queue.size() > 0) begin
      wait_cycles(16);
      waited += 16;
      if (waited > 20000) begin
        kus_tb_log::error($sformatf("burst %0d: reads open after 20000 cycles", p));
        break;
      end
    end
    if (p % 8 == 7) kus_tb_log::info($sformatf("%0d bursts done, %0d reads", p + 1, reads));
  end
  phy[SRC].idle_pct = 20;
  wait_idle();

  // Every start DW met by a five-DW frame, beats with the most starts seen, nothing replayed
  for (int d = 0; d < width; d++) if (phy[SRC].short_starts[d] == 0) missing++;
  $display("MIN_PHASE x%0d: %0d reads, five-DW starts per DW %s, beats by TLP starts %s",
           width / 2, reads, rx_counts(phy[SRC].short_starts, width),
           rx_counts(phy[SRC].beats_by_starts, most + 1));
  if (missing > 0) kus_tb_log::error($sformatf("%0d DWs of the beat without a five-DW start", missing));
  if (phy[SRC].beats_by_starts[most] == 0) begin
    kus_tb_log::error($sformatf("no beat with %0d TLP starts", most));
  end
  if (dl.naks_received != 0 || dl.replays != 0) begin
    kus_tb_log::error($sformatf("%0d Naks and %0d replays for minimum-size TLPs on a clean link",
                                dl.naks_received, dl.replays));
  end
  check_credits_idle();
endtask

// Draw the next storm DLLP: mostly Acks and UpdateFCs, a Nak at most every 48 cycles, and now and
// then a stale Ack right behind another Ack or Nak. Half of the Acks repeat the last one, so
// that TLPs received since are left for the next Nak to name.
function storm_dllp_e rx_storm_kind(ref longint last_nak);
  int roll = $urandom_range(99);
  if (roll < 10 && cycle - last_nak >= 48) begin
    last_nak = cycle;
    return STORM_NAK;
  end
  if (roll < 13) return STORM_STALE_ACK;
  if (roll < 25) return STORM_ACK;
  if (roll < 50) return STORM_ACK_SAME;
  return storm_dllp_e'(int'(STORM_UPDATEFC_P) + $urandom_range(2));
endfunction

// DLLP storm on port 1: phases of back-to-back DLLPs and phases with TLPs between them, while
// the host and port 1 exchange reads and writes
task automatic test_rx_dllp_storm();
  localparam int SRC = 1;
  localparam int PURE = 300;
  localparam int MIXED = 300;
  kus_dl_ref dl = agent[SRC].dl;
  longint last_nak = 0;
  int naks_sent_before;
  int replays_seen_before;
  int storm_before[NUM_STORM_DLLPS];
  int storm_count[NUM_STORM_DLLPS];
  int dllp_beats = 0;
  logic [31:0] replay_before;
  logic [31:0] replay_after;
  logic [31:0] nak_before;
  logic [31:0] nak_after;
  int range_seen;
  int naks_seen;
  int naks_expected;

  bring_up_modes();
  wait_idle();
  apb.read(replay_count_addr(SRC), replay_before);
  apb.read(nak_count_addr(SRC), nak_before);
  naks_sent_before = dl.naks_sent;
  storm_before = agent[SRC].storm_sent;
  replays_seen_before = agent[SRC].mon.replay_starts;
  phy[SRC].idle_pct = 0;
  start_traffic(0, '{SRC}, 30, 32, 0, 100);
  start_traffic(SRC, '{0, 5}, 30, 32, 0, 100);
  wait_cycles(500);

  for (int round = 0; round < 4; round++) begin
    // Nothing but DLLPs
    repeat (PURE) begin
      while (agent[SRC].storm_queue.size() < 24) begin
        agent[SRC].storm_queue.push_back(rx_storm_kind(last_nak));
      end
      wait_cycles(1);
      dllp_beats++;
    end

    // DLLPs with TLPs in the gaps
    repeat (MIXED) begin
      repeat (6) agent[SRC].storm_queue.push_back(rx_storm_kind(last_nak));
      wait_cycles(1);
    end
    kus_tb_log::info($sformatf("storm round %0d: %0d Acks, %0d Naks and %0d UpdateFCs sent so far",
                               round, agent[SRC].storm_sent[STORM_ACK] +
                               agent[SRC].storm_sent[STORM_ACK_SAME] +
                               agent[SRC].storm_sent[STORM_STALE_ACK],
                               agent[SRC].storm_sent[STORM_NAK],
                               agent[SRC].storm_sent[STORM_UPDATEFC_P] +
                               agent[SRC].storm_sent[STORM_UPDATEFC_NP] +
                               agent[SRC].storm_sent[STORM_UPDATEFC_CPL]));
  end
  agent[SRC].storm_queue.delete();
  stop_traffic();
  phy[SRC].idle_pct = 20;
  wait_idle(80000);
  check_credits_idle();

  // Compare the counters with the DLLPs processed one by one
  apb.read(replay_count_addr(SRC), replay_after);
  apb.read(nak_count_addr(SRC), nak_after);
  foreach (storm_count[k]) storm_count[k] = agent[SRC].storm_sent[k] - storm_before[k];
  range_seen = 16'(replay_after[31:16] - replay_before[31:16]);
  naks_seen = 16'(nak_after[31:16] - nak_before[31:16]);
  naks_expected = storm_count[STORM_NAK] + dl.naks_sent - naks_sent_before;
  $display("%s", $sformatf({"DLLP_STORM x%0d: %0d cycles of DLLPs alone, Acks %0d new and ",
                           "%0d repeated, Naks %0d, stale Acks %0d, UpdateFCs %0d/%0d/%0d, ",
                           "REPLAYS %0d, replay starts seen %0d"},
           4 * int'(phy[SRC].vif.slot_segs), dllp_beats, storm_count[STORM_ACK],
           storm_count[STORM_ACK_SAME], storm_count[STORM_NAK], storm_count[STORM_STALE_ACK],
           storm_count[STORM_UPDATEFC_P], storm_count[STORM_UPDATEFC_NP],
           storm_count[STORM_UPDATEFC_CPL], 16'(replay_after[15:0] - replay_before[15:0]),
           agent[SRC].mon.replay_starts - replays_seen_before));
  if (range_seen != storm_count[STORM_STALE_ACK]) begin
    kus_tb_log::error($sformatf("ACKNAK_RANGE rose by %0d for %0d stale Acks", range_seen,
                                storm_count[STORM_STALE_ACK]));
  end
  if (naks_seen != naks_expected) begin
    kus_tb_log::error($sformatf("NAK_RCVD rose by %0d for %0d Naks in range", naks_seen,
                                naks_expected));
  end
  if (storm_count[STORM_NAK] == 0 || storm_count[STORM_STALE_ACK] == 0) begin
    kus_tb_log::error("the storm carried no Nak or no stale Ack");
  end
  if (storm_count[STORM_NAK] > 0 && replay_after[15:0] == replay_before[15:0]) begin
    kus_tb_log::error("REPLAYS did not rise after the storm's Naks");
  end
endtask

// Completions toward port 5 held for 20,000 cycles while posted writes flow from port 1 to port 5
// (the path of the held completions), from the host to port 5 and port 1, and from port 1 to the
// host. Every write must be delivered before the completions are released.
task automatic test_rx_cpl_hold();
  localparam int HOLD = 20000;
  localparam int WINDOW = 2000;
  localparam int READS = 32;
  int dests[3] = '{5, 0, 1};
  int window_writes[3];
  int idle_windows[3];
  int seen_before[3];
  int waited;
  longint start;
  kus_tb_request reads[$];
  agent[5].dl.adv_hdr[CLS_CPL] = 8;
  agent[5].dl.adv_data[CLS_CPL] = 256;
  bring_up();
  record_shares();
  wait_idle();

  // Port 5 keeps its completion credits and reads from port 1 past them
  agent[5].dl.hold_release[CLS_CPL] = 1;
  for (int i = 0; i < READS; i++) begin
    while (!agent[5].queue_room()) wait_cycles(1);
    reads.push_back(node[5].read_mem(node[1].slice_base(5, 0) + 64'(512 * i), 128, 1));
  end
  wait_cycles(1500);
  kus_tb_log::info($sformatf("port 5 holds completion credits: %0d of %0d reads answered",
                             node[5].reads_done, READS));

  // Writes on every path toward port 5, the host and port 1, counted per window
  node[0].td_pct = 0;
  node[1].td_pct = 0;
  start_traffic(1, '{0, 5}, 0, 32, 0, 60);
  start_traffic(0, '{1, 5}, 0, 32, 0, 60);
  idle_windows = '{0, 0, 0};
  start = cycle;
  while (cycle < start + HOLD) begin
    foreach (dests[k]) seen_before[k] = node[dests[k]].writes_seen;
    wait_cycles(WINDOW);
    foreach (dests[k]) begin
      window_writes[k] = node[dests[k]].writes_seen - seen_before[k];
      if (window_writes[k] == 0) idle_windows[k]++;
    end
    kus_tb_log::info($sformatf("writes delivered in %0d cycles: %0d at port 5, %0d at the host, %0d at port 1",
                               WINDOW, window_writes[0], window_writes[1], window_writes[2]));
  end
  stop_traffic();

  // Every write leaves while the completions are still held
  waited = 0;
  while (e2e.missing(0) > 0 && waited < 4000) begin
    wait_cycles(16);
    waited += 16;
  end
  kus_tb_log::info($sformatf("end of the hold: %0d writes missing after %0d cycles, %0d of %0d reads answered",
                             e2e.missing(0), waited, node[5].reads_done, READS));
  if (e2e.missing(0) > 0) begin
    kus_tb_log::error($sformatf("%0d posted writes not delivered behind the held completions",
                                e2e.missing(1)));
  end
  if (node[5].reads_done >= READS) kus_tb_log::error("every completion reached port 5, none held");
  foreach (idle_windows[k]) begin
    if (idle_windows[k] > 0) begin
      kus_tb_log::error($sformatf("%0d windows of %0d cycles without a write at port %0d",
                                  idle_windows[k], WINDOW, dests[k]));
    end
  end

  // Release the credits: every read completes
  agent[5].dl.hold_release[CLS_CPL] = 0;
  wait_idle(80000);
  foreach (reads[i]) begin
    if (reads[i] == null || !reads[i].done) kus_tb_log::error($sformatf("read %0d never completed", i));
  end
  check_credits_shares();
endtask

// Busy periods of the receive FIFO seen by the release guard test
typedef struct {
  longint returned;
  longint spent;
  longint spent_most;
} rx_busy_t;

// Keep the partner's queue full of 36-byte writes for a number of cycles, and count the posted
// credits returned and spent while the receive FIFO of src is not empty
task automatic rx_guard_feed(int src, int dst, int cycles, ref int index, ref rx_busy_t busy);
  kus_dl_ref dl = agent[src].dl;
  longint limit_before;
  longint spent_before;
  repeat (cycles) begin
    while (dl.tx_queue.size() < 16) rx_write36(src, dst, index);
    limit_before = dl.limit[CLS_P].hdr;
    spent_before = dl.consumed[CLS_P].hdr;
    wait_cycles(1);
    if (phy[src].vif.rx_fifo_level > 0) begin
      busy.returned += dl.limit[CLS_P].hdr - limit_before;
      busy.spent += dl.consumed[CLS_P].hdr - spent_before;
      if (busy.spent > busy.spent_most) busy.spent_most = busy.spent;
    end else begin
      busy.spent = 0;
    end
  end
endtask

// Keep the partner's queue full of writes of 21 DW (104-byte frames) for a number of cycles, and
// count as rx_guard_feed does. Such a frame takes four segments and arrives just faster than the
// FIFO drains four segments, so a busy period lasts tens of cycles while the crossbar keeps up,
// and UpdateFCs come back during it.
task automatic rx_guard_feed_long(int src, int dst, int cycles, ref int index,
                                  ref rx_busy_t busy);
  kus_dl_ref dl = agent[src].dl;
  longint limit_before;
  longint spent_before;
  repeat (cycles) begin
    while (dl.tx_queue.size() < 16) begin
      node[src].write_mem(node[dst].slice_base(src, 0) + 64'(128 * (index % 512)), 21, dst);
      index++;
    end
    limit_before = dl.limit[CLS_P].hdr;
    spent_before = dl.consumed[CLS_P].hdr;
    wait_cycles(1);
    if (phy[src].vif.rx_fifo_level > 0) begin
      busy.returned += dl.limit[CLS_P].hdr - limit_before;
      busy.spent += dl.consumed[CLS_P].hdr - spent_before;
      if (busy.spent > busy.spent_most) busy.spent_most = busy.spent;
    end else begin
      busy.spent = 0;
    end
  end
endtask

// A storm of 36-byte writes from port 1 to port 5 against an egress that is stalled and then
// released in steps. The partner keeps its queue full, so it spends every posted credit the
// moment an UpdateFC returns it, also while the receive FIFO still drains a backlog. The FIFO
// peak is checked against the premise of the credit guard, one beat plus 11.32 bytes for each
// posted header credit offered, with 256 bytes added for the line budget that the PHY model
// banks while the link is quiet, and against the bound of doc/dll.rst. A last phase sends 104-byte
// frames to the running egress, where the FIFO holds data for long stretches while credits come
// back.
task automatic test_rx_release_guard();
  localparam int SRC = 1;
  localparam int DST = 5;
  localparam int STALL_CYCLES = 1200;
  localparam int STEP_CYCLES = 600;
  localparam int PHY_BANK_BYTES = 256;
  localparam int LONG_CYCLES = 2000;
  int ready_steps[$] = '{10, 25, 50, 75, 100};
  longint returned_storm;
  kus_dl_ref dl = agent[SRC].dl;
  rx_busy_t busy = '{0, 0, 0};
  int index = 0;
  int width;
  int beat_bytes;
  longint hdr_credits;
  longint spent_before;
  int premise_bytes;
  int peak_bytes;
  int bound;

  bring_up_modes();
  wait_idle();
  width = 4 * int'(phy[SRC].vif.slot_segs);
  beat_bytes = 4 * SEG_DWS * int'(phy[SRC].vif.slot_segs);
  hdr_credits = dl.limit[CLS_P].hdr - dl.consumed[CLS_P].hdr;
  premise_bytes = beat_bytes + int'(real'(hdr_credits) * 11.32);
  bound = storm_fifo_bound(int'(phy[SRC].vif.slot_segs));
  kus_tb_log::info($sformatf("port %0d (x%0d) offers %0d posted header credits, beat %0d bytes",
                             SRC, width, hdr_credits, beat_bytes));

  // Stall the egress while the partner spends its credits and those that come back
  phy[DST].ready_pct = 0;
  phy[SRC].idle_pct = 0;
  phy[SRC].rx_fifo_peak = 0;
  spent_before = dl.consumed[CLS_P].hdr;
  rx_guard_feed(SRC, DST, STALL_CYCLES, index, busy);
  kus_tb_log::info($sformatf("egress stalled: %0d writes sent, FIFO peak %0d bytes",
                             dl.consumed[CLS_P].hdr - spent_before, 4 * phy[SRC].rx_fifo_peak));

  // Release the egress in steps
  foreach (ready_steps[i]) begin
    phy[DST].ready_pct = ready_steps[i];
    rx_guard_feed(SRC, DST, STEP_CYCLES, index, busy);
    kus_tb_log::info($sformatf("egress ready %0d%%: %0d writes sent, FIFO peak %0d bytes",
                               ready_steps[i], dl.consumed[CLS_P].hdr - spent_before,
                               4 * phy[SRC].rx_fifo_peak));
  end

  // Frames of four segments to the running egress
  returned_storm = busy.returned;
  rx_guard_feed_long(SRC, DST, LONG_CYCLES, index, busy);
  kus_tb_log::info($sformatf("104-byte frames: %0d writes sent, %0d posted credits returned while the FIFO held data, FIFO peak %0d bytes",
                             dl.consumed[CLS_P].hdr - spent_before, busy.returned - returned_storm,
                             4 * phy[SRC].rx_fifo_peak));

  // Report the peak against the premise and the bound
  peak_bytes = 4 * phy[SRC].rx_fifo_peak;
  $display("RELEASE_GUARD x%0d: %0d writes, %0d posted credits returned while the FIFO held data (%0d in the storm, %0d with 104-byte frames), at most %0d writes in one busy period",
           width, dl.consumed[CLS_P].hdr - spent_before, busy.returned, returned_storm,
           busy.returned - returned_storm, busy.spent_most);
  $display("RELEASE_GUARD x%0d: FIFO peak %0d bytes, premise %0d bytes (one beat plus %0d credits of 11.32 bytes), bound %0d bytes",
           width, peak_bytes, premise_bytes, hdr_credits, bound);
  if (busy.returned == 0) begin
    kus_tb_log::error("no posted credit came back while the FIFO held data");
  end
  if (peak_bytes > premise_bytes + PHY_BANK_BYTES) begin
    kus_tb_log::error($sformatf("receive FIFO peak %0d bytes over the premise of %0d and %0d banked bytes",
                                peak_bytes, premise_bytes, PHY_BANK_BYTES));
  end
  if (peak_bytes > bound) begin
    kus_tb_log::error($sformatf("receive FIFO peak %0d bytes over the bound of %0d", peak_bytes,
                                bound));
  end

  // Drain, and find every write delivered once and every credit back
  phy[DST].ready_pct = 100;
  phy[SRC].idle_pct = 20;
  wait_idle(80000);
  check_credits_idle();
  check_fifo_lost_zero("after the storm");
endtask

task automatic run_test_rx(string name);
  case (name)
    "rx_ack_loss": test_rx_replay_storm(0);
    "rx_nak_loop": test_rx_replay_storm(1);
    "rx_null_phase": test_rx_null_phase();
    "rx_min_phase": test_rx_min_phase();
    "rx_dllp_storm": test_rx_dllp_storm();
    "rx_cpl_hold": test_rx_cpl_hold();
    "rx_release_guard": test_rx_release_guard();
    default: kus_tb_log::error({"unknown test ", name});
  endcase
endtask
