// Top-level admission hazard tests

task automatic run_test_adm(string name);
  case (name)
    "adm_bad_next": test_adm_bad_next();
    "adm_two_sinks": test_adm_two_sinks();
    "adm_down_sweep": test_adm_down_sweep();
    default: kus_tb_log::error({"unknown admission test ", name});
  endcase
endtask

// Queue a write from a port to the host and return its testbench id, key and frame length
function int adm_queue_write(int src, logic [63:0] addr, int dws, output string key,
                             output int frame_dw);
  kus_tlp tlp;
  byte unsigned bytes[$];
  node[src].write_mem(addr, dws, 0);
  tlp = agent[src].dl.tx_queue[agent[src].dl.tx_queue.size()-1];
  kus_tb_env::tlp_bytes(tlp, bytes);
  key = kus_tb_e2e::key_of(tlp.header(), bytes);
  frame_dw = tlp.frame_dw();
  return tlp.id;
endfunction

// Queue a write outside the scoreboard whose frame the partner ends one DW early, with the LCRC
// of the shortened frame, so that the switch finds it malformed at its end
function void adm_queue_short_write(int src, logic [63:0] addr, int dws);
  kus_tlp tlp = node[src].new_tlp();
  tlp.fmt = FMT_3DW_D;
  tlp.tlp_type = TYPE_MEM;
  tlp.length = 10'(dws);
  tlp.address = addr;
  tlp.first_be = 4'hF;
  tlp.last_be = 4'hF;
  for (int n = 0; n < dws; n++) tlp.payload.push_back($urandom);
  tlp.id = -1;
  agent[src].shorten_next = 1;
  agent[src].dl.tx_queue.push_back(tlp);
  link_error(src, "malformed");
endfunction

// Index of the first TLP in a node's order log that writes at an address, -1 for none
function int adm_log_index(int port, logic [63:0] addr);
  foreach (node[port].order_log[i]) begin
    kus_tb_rx rx = node[port].order_log[i];
    if (rx.is_mem_write() && hdr_addr(rx.hdr) == addr) return i;
  end
  return -1;
endfunction

// Wait until a node has received a number of writes, at most limit cycles
task automatic adm_wait_writes(int port, int count, int limit, output bit seen);
  int waited = 0;
  seen = 0;
  while (waited < limit) begin
    if (node[port].writes_seen >= count) begin
      seen = 1;
      return;
    end
    wait_cycles(1);
    waited++;
  end
endtask

// R4-1: port 1 (x16, 2.5 GT/s, handed over at the link rate) writes A (64 bytes) then B
// (512 bytes) to the host, whose partner offers one posted header credit and holds it, taken by a
// write from port 5, so that A waits for credits at the head of its queue and B sits behind it.
// B then ends with a bad LCRC (+case=lcrc), ends one DW before its frame length (+case=malformed)
// or is cut by a drop of port 1's link (+case=drop). Each trial moves the release of the credit
// (or the drop) by one cycle against B's arrival, so B's end meets it in the next register and in
// every cycle of the admission (+from and +to set the range against B's last DW). Port 1's error
// status must show B's bad LCRC or malformed end in every trial. A is delivered exactly once and
// before B, B exactly once after its replay (lcrc) or never (malformed, and drop while B was
// still arriving), a copy of B leaves only nullified at its full length, and the credits return
// to their initial values.
task automatic test_adm_bad_next();
  string which;
  int first;
  int last;
  int arrival;
  int reached_next = 0;
  int nullified_total = 0;
  if (!$value$plusargs("case=%s", which)) which = "lcrc";
  agent[0].dl.adv_hdr[CLS_P] = 1;
  agent[0].dl.release_delay_max = 1;
  agent[0].dl.fc_update_period = 16;
  phy[1].card_speed = 1;
  phy[1].rx_paced = 1;
  bring_up();
  wait_idle();
  node[0].log_order = 1;

  // B takes arrival cycles on the link. Releases sweep from 16 cycles before its last DW to 48
  // after it, drops from 32 cycles after its first DW (its header queued) to 8 after its last.
  arrival = (1000 * 4 * 136 + phy[1].rate_milli() - 1) / phy[1].rate_milli();
  first = (which == "drop") ? 32 : arrival - 16;
  last = (which == "drop") ? arrival + 8 : arrival + 48;
  if ($value$plusargs("from=%d", first)) first += arrival;
  if ($value$plusargs("to=%d", last)) last += arrival;
  kus_tb_log::info($sformatf({"B %s, port 1 x%0d at speed %0d (B arrives in %0d cycles), events ",
                              "%0d to %0d cycles after B's first DW"}, which, phy[1].lanes,
                             phy[1].speed, arrival, first, last));

  for (int offset = first; offset <= last; offset++) begin
    int t = offset - first;
    string key_a;
    string key_b;
    int frame_a;
    int frame_b = 0;
    int id_a;
    int id_b;
    int nullified_before;
    int writes_before;
    bit seen;
    bit started;
    bit truncated = 0;
    longint b_start;
    logic [63:0] addr_a = node[0].slice_base(1, 0) + 64'(512 * (2 * (t % 32)));
    logic [63:0] addr_b = addr_a + 64'd512;
    int index_a;
    int index_b;

    // Take the host's one posted header credit and hold its release
    node[0].order_log.delete();
    agent[0].dl.hold_release[CLS_P] = 1;
    writes_before = node[0].writes_seen;
    node[5].write_mem(node[0].slice_base(5, 0) + 64'(512 * (t % 64)), 4, 0);
    adm_wait_writes(0, writes_before + 1, 4000, seen);
    if (!seen) begin
      kus_tb_log::error($sformatf("trial %0d: the write that takes the credit never arrived", t));
      break;
    end
    wait_cycles(40);
    nullified_before = agent[0].dl.nullified_received;
    apb.write(16'h0410, 32'h0000_0021);

    // A, then B right behind it
    id_a = adm_queue_write(1, addr_a, 16, key_a, frame_a);
    wait_started(1, id_a, 2000, started);
    if (!started) begin
      kus_tb_log::error($sformatf("trial %0d: A never started", t));
      break;
    end
    agent[1].start_cycle.delete(-1);
    case (which)
      "lcrc": begin
        agent[1].dl.corrupt_next_tlps = 1;
        id_b = adm_queue_write(1, addr_b, 128, key_b, frame_b);
      end
      "malformed": begin
        adm_queue_short_write(1, addr_b, 128);
        id_b = -1;
      end
      default: id_b = adm_queue_write(1, addr_b, 128, key_b, frame_b);
    endcase
    wait_started(1, id_b, 2000, started);
    if (!started) begin
      kus_tb_log::error($sformatf("trial %0d: B never started", t));
      break;
    end
    b_start = agent[1].start_cycle[id_b];
    while (cycle < b_start + offset) wait_cycles(1);

    // Release the credit, or drop port 1's link and release the credit after the drop
    if (which == "drop") begin
      truncated = phy[1].rx_dws.size() > 0;
      phy[1].card_enable = 0;
      wait_cycles(300);
      agent[0].dl.hold_release[CLS_P] = 0;
      phy[1].card_enable = 1;
      wait_active('{1});
    end else begin
      agent[0].dl.hold_release[CLS_P] = 0;
    end
    wait_idle(40000);

    // Check that port 1 saw B's fault, and what reached the host
    if (which != "drop") begin
      logic [31:0] status;
      apb.read(16'h0410, status);
      if (which == "lcrc" && !status[0]) begin
        kus_tb_log::error($sformatf("trial %0d: PORT1_ERR_STATUS %08h without BAD_TLP", t, status));
      end
      if (which == "malformed" && !status[5]) begin
        kus_tb_log::error($sformatf("trial %0d: PORT1_ERR_STATUS %08h without MALFORMED", t, status));
      end
    end
    index_a = adm_log_index(0, addr_a);
    index_b = adm_log_index(0, addr_b);
    if (which != "malformed") void'(check_nullified(t, nullified_before, frame_b));
    if (!e2e.delivered.exists(key_a) || e2e.delivered[key_a] != 1) begin
      kus_tb_log::error($sformatf("trial %0d: A delivered %0d times", t,
                                  e2e.delivered.exists(key_a) ? e2e.delivered[key_a] : 0));
    end
    case (which)
      "lcrc": begin
        if (!e2e.delivered.exists(key_b) || e2e.delivered[key_b] != 1) begin
          kus_tb_log::error($sformatf("trial %0d: B delivered %0d times after its replay", t,
                                      e2e.delivered.exists(key_b) ? e2e.delivered[key_b] : 0));
        end
        if (index_a < 0 || index_b < 0 || index_b < index_a) begin
          kus_tb_log::error($sformatf("trial %0d: A at %0d and B at %0d in the host's order", t,
                                      index_a, index_b));
        end
      end
      "malformed": begin
        if (index_b >= 0) kus_tb_log::error($sformatf("trial %0d: the malformed B was delivered", t));
      end
      default: begin
        if (truncated && e2e.delivered.exists(key_b) && e2e.delivered[key_b] != 0) begin
          kus_tb_log::error($sformatf("trial %0d: B, cut by its link drop, was delivered", t));
        end
        if (!truncated) e2e.mark_optional(key_b);
      end
    endcase
    if (agent[0].dl.nullified_received != nullified_before) reached_next++;
    nullified_total += agent[0].dl.nullified_received - nullified_before;
    kus_tb_log::info($sformatf({"trial %0d: event %0d cycles after B's first DW%s, A at %0d and ",
                                "B at %0d in the host's order, %0d nullified copies"}, t, offset,
                               truncated ? " (B still arriving)" : "", index_a, index_b,
                               agent[0].dl.nullified_received - nullified_before));
  end
  node[0].log_order = 0;
  node[0].order_log.delete();
  $display("%s", $sformatf("ADMISSION bad next (%s): %0d trials, %0d with a nullified copy of B, %0d copies",
                           which, last - first + 1, reached_next, nullified_total));
  check_credits_idle();
endtask

// R4-2: port 1 keeps queues of short writes and reads toward the host (stack 0) and port 5
// (stack 2) full, so one queue is admitted in consecutive cycles, while the host and port 5 also
// write to each other and their ready toggles at random, so that the two sinks offer grants to
// port 1's source at changing times. The scoreboard checks per-path order and that every TLP
// leaves once, and the credits return to their initial values.
task automatic test_adm_two_sinks();
  int sinks[$] = '{0, 5};
  int rounds = 0;
  bring_up();
  wait_idle();
  start_traffic(1, '{0, 5}, 20, 8, 2000, 100);
  start_traffic(0, '{5}, 20, 16, 1500, 60);
  start_traffic(5, '{0}, 20, 16, 1500, 60);
  while (node[1].gen_count < 2000 && rounds < 4000) begin
    foreach (sinks[i]) phy[sinks[i]].ready_pct = $urandom_range(2) == 0 ? 100 : $urandom_range(90, 20);
    wait_cycles($urandom_range(40, 8));
    rounds++;
  end
  foreach (sinks[i]) phy[sinks[i]].ready_pct = 100;
  kus_tb_log::info($sformatf("port 1 issued %0d requests, the host %0d and port 5 %0d",
                             node[1].gen_count, node[0].gen_count, node[5].gen_count));
  if (node[1].gen_count < 2000) kus_tb_log::error("port 1 did not issue its requests");
  wait_generated(40000);
  wait_idle(80000);
  check_credits_idle();
endtask

// R4-3: the host sends a posted write and two reads to port 1, and port 1's link drops t cycles
// after the first read started toward the switch, for every t over the reads' way through the
// switch to port 1's link. Every read ends in exactly one UR or one completion, or counts as sent
// when port 1's data link layer had taken it, and the card trained next receives nothing sent
// before the drop.
task automatic test_adm_down_sweep();
  int first;
  int last;
  int ur_total = 0;
  int port = 1;
  if (!$value$plusargs("first=%d", first)) first = 0;
  if (!$value$plusargs("last=%d", last)) last = 72;
  bring_up();
  watch_handover(port);
  wait_idle();
  for (int offset = first; offset <= last; offset++) begin
    int t = offset - first;
    kus_tb_request taken[$];
    kus_tb_request read;
    kus_tlp tlp;
    bit started;
    longint down_cycle;
    int waited = 0;
    bit open;
    logic [63:0] addr = node[port].slice_base(0, 0) + 64'(512 * (3 * (t % 40)));

    // A write and two reads to port 1, the drop t cycles after the first read started
    node[port].log_order = 1;
    node[port].order_log.delete();
    node[0].write_mem(addr + 64'd1024, 8, port);
    read = node[0].read_mem(addr, 16, port);
    tlp = agent[0].dl.tx_queue[agent[0].dl.tx_queue.size()-1];
    void'(node[0].read_mem(addr + 64'd512, 4, port));
    wait_started(0, tlp.id, 2000, started);
    if (!started || read == null) begin
      kus_tb_log::error($sformatf("trial %0d: the read never started", t));
      break;
    end
    while (cycle < agent[0].start_cycle[tlp.id] + offset) wait_cycles(1);
    take_open_requests(0, port, taken);
    phy[port].card_enable = 0;
    while (phy[port].vif.linkup === 1'b1) wait_cycles(1);
    down_cycle = cycle;

    // Wait for every read to end or count as sent, at most 4,096 cycles
    do begin
      wait_cycles(1);
      waited++;
      open = 0;
      foreach (taken[i]) begin
        string key = request_key(taken[i].hdr);
        bit sent = handed_over[port].exists(key) && handed_over[port][key] >= taken[i].issue_cycle;
        if (!taken[i].done && !sent) open = 1;
      end
    end while (open && waited < 4096);
    ur_total += check_flushed(0, port, taken, down_cycle, $sformatf("trial %0d", t));

    // The card trained next gets nothing from before the drop
    drop_stale_writes(port);
    node[port].order_log.delete();
    phy[port].card_enable = 1;
    wait_active('{port});
    wait_cycles(300);
    foreach (node[port].order_log[i]) begin
      if (!node[port].order_log[i].is_msg()) begin
        kus_tb_log::error($sformatf("trial %0d: the card trained after the drop received %s", t,
                                    node[port].order_log[i].describe()));
      end
    end
    node[port].log_order = 0;
    wait_idle(40000);
    kus_tb_log::info($sformatf("trial %0d: drop %0d cycles after the read started", t, offset));
  end
  $display("%s", $sformatf("ADMISSION down sweep: %0d trials, %0d reads answered UR", last - first + 1,
                           ur_total));
  check_credits_idle();
endtask
