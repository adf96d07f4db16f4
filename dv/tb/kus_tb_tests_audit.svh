// Top-level tests of disturbance at line rate, an empty slot, hot reset and Secondary Bus Reset

localparam int DISTURB_WINDOW = 1500;

// Host reads kept open toward a set of ports while audit_reads_on is set
bit audit_reads_on;

task automatic audit_read_loop(int dests[$], int open_max);
  int n = 0;
  while (audit_reads_on) begin
    if (agent[0].queue_room() && node[0].outstanding.size() < open_max) begin
      int dest = dests[n%dests.size()];
      void'(node[0].read_mem(node[dest].slice_base(0, 0) + 64'(512 * (n % 64)), 16, dest));
      n++;
    end
    wait_cycles(4);
  end
endtask

// Payload bytes of the writes that a node received from a set of requesters, from an order log
// index on
function longint write_bytes_from(int port, int sources[$], int first);
  longint total = 0;
  for (int i = first; i < node[port].order_log.size(); i++) begin
    kus_tb_rx rx = node[port].order_log[i];
    if (!rx.is_mem_write()) continue;
    foreach (sources[s]) begin
      if ({hdr_byte(rx.hdr, 4), hdr_byte(rx.hdr, 5)} == ep_id(sources[s])) begin
        total += rx.payload.size();
      end
    end
  end
  return total;
endfunction

function longint tx_bytes_sum(int ports[$]);
  longint total = 0;
  foreach (ports[i]) total += phy[ports[i]].tx_bytes;
  return total;
endfunction

// Compare the rate of a disturbed window with that of the undisturbed one
function void report_rate(string what, longint undisturbed, int undisturbed_cycles,
                          longint disturbed, int disturbed_cycles);
  longint scaled = undisturbed * disturbed_cycles / undisturbed_cycles;
  report_disturbance(what, scaled, disturbed);
endfunction

// One stack, port or card of stack +stack is disturbed while the host and the other stack
// exchange 512-byte writes at line rate. With +host_victim=1 the host writes to the disturbed
// stack as well until the disturbance starts. +event is retrain (width halved and restored with
// PL_LinkUp held), drop (link lost and regained), pull (card removed and inserted again),
// contain (software containment and release) or rebif (stack changed to +to).
task automatic test_disturb_line();
  string event_name;
  string to;
  int stack;
  int victims[$];
  int others[$];
  int measured[$];
  int victim;
  int width;
  int host_victim;
  int host_dests[$];
  longint down_u;
  longint up_u;
  longint down_d;
  longint up_d;
  longint start;
  longint down_cycle;
  int length;
  int mark;
  kus_tb_request taken[$];
  if (!$value$plusargs("event=%s", event_name)) event_name = "retrain";
  if (!$value$plusargs("stack=%d", stack)) stack = 1;
  if (!$value$plusargs("to=%s", to)) to = "x4";
  if (!$value$plusargs("host_victim=%d", host_victim)) host_victim = 0;
  bring_up_modes();
  wait_idle();
  stack_ports(stack, victims);
  stack_ports(3 - stack, others);
  victim = victims[0];
  width = phy[victim].lanes;
  watch_handover(victim);
  measured = others;
  measured.push_back(0);
  node[0].log_order = 1;
  foreach (victims[i]) node[victims[i]].log_order = 1;
  kus_tb_log::info($sformatf("%s of stack %0d (ports %p), measured paths 0 to %p and back",
                             event_name, stack, victims, others));

  // Line-rate writes from the host to the other stack, from every downstream port to the host,
  // and a few host reads open toward the disturbed stack
  host_dests = others;
  if (host_victim) foreach (victims[i]) host_dests.push_back(victims[i]);
  perf_busy[0] = 1;
  fork
    perf_write_loop(0, host_dests, 512);
  join_none
  foreach (others[i]) begin
    int src = others[i];
    perf_busy[src] = 1;
    fork
      perf_write_loop(src, '{0}, 512);
    join_none
  end
  foreach (victims[i]) begin
    int src = victims[i];
    perf_busy[src] = 1;
    fork
      perf_write_loop(src, '{0}, 512);
    join_none
  end
  audit_reads_on = 1;
  fork
    audit_read_loop(victims, 8);
  join_none
  wait_cycles(1000);

  // Undisturbed window
  perf_start(measured);
  mark = node[0].order_log.size();
  wait_cycles(DISTURB_WINDOW);
  perf_stop(measured);
  down_u = tx_bytes_sum(others);
  up_u = write_bytes_from(0, others, mark);
  foreach (measured[i]) begin
    $display("DISTURB undisturbed: port %0d sent %5.1f%% of its line rate, egress beats %5.1f%%",
             measured[i], perf_ingress(measured[i]), perf_used(measured[i]));
  end

  // Disturbance, measured from its start until the stack is back or one window, whichever is
  // longer
  audit_reads_on = 0;
  perf_start(measured);
  mark = node[0].order_log.size();
  start = cycle;
  if (event_name != "retrain" && event_name != "rebif") take_open_requests(0, victim, taken);

  // The host turns its writes away from the disturbed stack, and those still on their way to it
  // may be discarded
  if (host_victim && event_name != "retrain") begin
    perf_busy[0] = 0;
    wait_cycles(2);
    foreach (victims[i]) begin
      bit stale[string];
      undelivered_writes(victims[i], stale);
      foreach (stale[key]) e2e.mark_optional(key);
    end
    perf_busy[0] = 1;
    fork
      perf_write_loop(0, others, 512);
    join_none
  end
  case (event_name)
    "retrain": begin
      phy[victim].request_retrain(width / 2, 5);
      while (phy[victim].state != PHY_L0 || phy[victim].lanes != width / 2) wait_cycles(1);
      wait_cycles(200);
      phy[victim].request_retrain(width, 5);
      while (phy[victim].state != PHY_L0 || phy[victim].lanes != width) wait_cycles(1);
      if (phy[victim].link_ups != 1) begin
        kus_tb_log::error($sformatf("port %0d dropped PL_LinkUp during a width change", victim));
      end
    end
    "drop", "pull", "contain": begin
      perf_busy[victim] = 0;
      case (event_name)
        "drop": phy[victim].request_retrain(width, 5, 1);
        "pull": phy[victim].vif.card_present = 1'b0;
        default: begin
          apb.write(16'h00C4, 32'(1) << victim);
          sb.port_event(victim, "contained");
          note_containment(COV_CONTAIN_SOFTWARE);
        end
      endcase
      while (agent[victim].dl.state == REF_ACTIVE) wait_cycles(1);
      down_cycle = cycle;
      foreach (node[victim].outstanding[tag]) node[victim].outstanding[tag].may_be_lost = 1;
      if (event_name == "pull") begin
        wait_cycles(600);
        phy[victim].vif.card_present = 1'b1;
      end
      if (event_name == "contain") begin
        wait_cycles(600);
        apb.write(16'h00C8, 32'(1) << victim);
        sb.port_event(victim, "released");
      end
      wait_active('{victim});
    end
    "rebif": begin
      foreach (victims[i]) perf_busy[victims[i]] = 0;
      release_expectations(victims);
      apply_stack(stack, mode_of(to));
    end
    default: kus_tb_log::error({"unknown disturbance ", event_name});
  endcase
  kus_tb_log::info($sformatf("%s over after %0d cycles", event_name, cycle - start));
  while (cycle < start + DISTURB_WINDOW) wait_cycles(1);
  length = int'(cycle - start);
  perf_stop(measured);
  down_d = tx_bytes_sum(others);
  up_d = write_bytes_from(0, others, mark);
  foreach (measured[i]) begin
    $display("%s", $sformatf({"DISTURB disturbed (%0d cycles): port %0d sent %5.1f%% of its ",
                              "line rate, egress beats %5.1f%%"}, length, measured[i],
                             perf_ingress(measured[i]), perf_used(measured[i])));
  end
  report_rate($sformatf("%s host to stack %0d", event_name, 3 - stack), down_u, DISTURB_WINDOW,
              down_d, length);
  report_rate($sformatf("%s stack %0d to host", event_name, 3 - stack), up_u, DISTURB_WINDOW, up_d,
              length);

  // Drain, then check the requests that were open toward the disturbed ports
  foreach (perf_busy[p]) perf_busy[p] = 0;
  if (event_name != "retrain" && event_name != "rebif") begin
    while (cycle < down_cycle + 4096) wait_cycles(1);
    void'(check_flushed(0, victim, taken, down_cycle, event_name));
  end
  wait_idle(80000);

  // The disturbed stack carries traffic again
  if (event_name == "rebif") begin
    int ports[$];
    foreach (victims[i]) forget_card(victims[i]);
    stack_ports(stack, ports);
    foreach (ports[i]) begin
      forget_card(ports[i]);
      program_bridge(ports[i]);
      for (int c = 0; c < NUM_CLS; c++) begin
        share_hdr[ports[i]][c] = init_hdr[ports[i]][c];
        share_data[ports[i]][c] = init_data[ports[i]][c];
      end
    end
    foreach (ports[i]) host_write_read(ports[i], 16, 8);
  end else begin
    if (event_name == "pull" || event_name == "contain") forget_card(victim);
    host_write_read(victim, 16, 8);
  end
  check_credits_shares();
endtask

// Reset, the modes of +modes and every bridge programmed, with one port's slot left out of the
// ports that must train
task automatic bring_up_without(int port);
  string modes;
  string words[$];
  int start = 0;
  int ports[$];
  int trained[$];
  if (!$value$plusargs("modes=%s", modes)) modes = "x16,x16";
  for (int i = 0; i <= modes.len(); i++) begin
    if (i == modes.len() || modes[i] == ",") begin
      words.push_back(modes.substr(start, i - 1));
      start = i + 1;
    end
  end
  reset_dut();
  wait_cycles(4);
  wait_active('{0});
  for (int s = 1; s <= 2; s++) begin
    bif_e mode = mode_of(words[s-1]);
    logic [15:0] ctrl = (s == 1) ? 16'h0120 : 16'h0140;
    if (mode == BIF_X16) continue;
    apb.write(ctrl, 32'(mode));
    apb.write(ctrl, 32'h0000_0100 | 32'(mode));
    sb.bif_event(s, int'(mode));
    apb_wait_bit(ctrl + 16'h4, 0, 1'b0, 20000, $sformatf("stack %0d BUSY", s));
  end
  present_ports(ports);
  foreach (ports[i]) if (ports[i] != port) trained.push_back(ports[i]);
  wait_active(trained);
  program_bridge(0);
  foreach (ports[i]) program_bridge(ports[i]);
  kus_tb_log::info($sformatf("modes %s: ports %p programmed, slot %0d left empty", modes, ports,
                             port));
  record_shares();
endtask

// A slot is empty from reset on. Its bridge is programmed, requests to it end in UR, and a card
// inserted later under traffic trains, is announced and carries traffic. +port picks the slot.
task automatic test_empty_slot();
  int port;
  int peer = 0;
  int ports[$];
  int waited = 0;
  logic [15:0] ctrl;
  logic [15:0] status;
  kus_tb_request req;
  if (!$value$plusargs("port=%d", port)) port = 5;
  phy[port].vif.card_present = 1'b0;
  bring_up_without(port);
  present_ports(ports);
  foreach (ports[i]) if (ports[i] != port && peer == 0) peer = ports[i];
  kus_tb_log::info($sformatf("slot of port %0d empty, peer port %0d", port, peer));

  // Empty slot: powered with PERST# released, no link, Presence Detect State clear
  if (phy[port].vif.pwr_en !== 1'b1 || phy[port].vif.perst_n !== 1'b1) begin
    kus_tb_log::error($sformatf("empty slot %0d: pwr_en %b perst_n %b after reset", port,
                                phy[port].vif.pwr_en, phy[port].vif.perst_n));
  end
  if (phy[port].vif.linkup === 1'b1) begin
    kus_tb_log::error($sformatf("empty slot %0d has a link", port));
  end
  slot_read(port, ctrl, status);
  kus_tb_log::info($sformatf("empty slot %0d: Slot Control %04h, Slot Status %04h", port, ctrl,
                             status));
  if (status & STS_PDS) begin
    kus_tb_log::error($sformatf("empty slot %0d: Presence Detect State set", port));
  end
  cfg_expect(INT_BUS, port - 1, 12'h070, 32'h0, 32'h2000_0000,
             "Data Link Layer Link Active of the empty slot");

  // Requests to the empty slot end in UR
  for (int i = 0; i < 4; i++) begin
    req = node[0].read_mem(node[port].slice_base(0, 0) + 64'(512 * i), 8, port, 1);
    req = node[peer].read_mem(node[port].slice_base(peer, 0) + 64'(512 * i), 8, port, 1);
  end
  wait_idle(20000);

  // Insert the card under traffic between the host and the peer
  slot_clear(port, STS_EVENTS);
  start_traffic(0, '{peer}, 40, 32, 0, 60);
  start_traffic(peer, '{0}, 40, 32, 0, 60);
  wait_cycles(1000);
  phy[port].vif.card_present = 1'b1;
  kus_tb_log::info($sformatf("card inserted in slot %0d", port));
  fork
    begin
      longint inserted = cycle;
      while (phy[port].vif.perst_n !== 1'b1 && cycle < inserted + 4000) wait_cycles(1);
      kus_tb_log::info($sformatf("slot %0d: PERST# high %0d cycles after insertion", port,
                                 cycle - inserted));
    end
  join_none
  wait_cycles(20);
  slot_expect(port, STS_PDC | STS_PDS, STS_PDC | STS_PDS, "card inserted in an empty slot");
  while (agent[port].dl.state != REF_ACTIVE && waited < 4000) begin
    wait_cycles(1);
    waited++;
  end
  if (agent[port].dl.state != REF_ACTIVE) begin
    kus_tb_log::error($sformatf("card in slot %0d not in DL_Active %0d cycles after insertion",
                                port, waited));
  end else begin
    kus_tb_log::info($sformatf("card in slot %0d in DL_Active %0d cycles after insertion", port,
                               waited));
  end
  wait_cycles(40);
  slot_expect(port, STS_DLLSC, STS_DLLSC, "Data Link Layer State Changed at the first link-up");
  cfg_expect(INT_BUS, port - 1, 12'h070, 32'h2000_0000, 32'h2000_0000,
             "Data Link Layer Link Active after insertion");
  slot_clear(port, STS_EVENTS);
  for (int c = 0; c < NUM_CLS; c++) begin
    share_hdr[port][c] = init_hdr[port][c];
    share_data[port][c] = init_data[port][c];
  end

  // The new card carries host and peer traffic both ways
  stop_traffic();
  start_traffic(0, '{peer, port}, 40, 32, 150, 60);
  start_traffic(peer, '{0, port}, 40, 32, 150, 60);
  start_traffic(port, '{0, peer}, 40, 32, 150, 60);
  wait_generated(100000);
  wait_idle(60000);
  kus_tb_log::info($sformatf("port %0d: %0d writes and %0d reads received, %0d requests issued",
                             port, node[port].writes_seen, node[port].reads_seen,
                             node[port].requests_issued));
  if (node[port].writes_seen + node[port].reads_seen == 0) begin
    kus_tb_log::error($sformatf("card inserted in slot %0d received no traffic", port));
  end
  check_credits_shares();
endtask

// One APB read driven by hand: setup now, access in the next cycle, which must complete at once
task automatic apb_read_now(logic [15:0] addr, logic [31:0] expected, string what);
  apb_vif.psel = 1'b1;
  apb_vif.penable = 1'b0;
  apb_vif.pwrite = 1'b0;
  apb_vif.paddr = addr;
  wait_cycles(1);
  apb_vif.penable = 1'b1;
  #0.1;
  if (apb_vif.pready !== 1'b1 || apb_vif.prdata !== expected) begin
    kus_tb_log::error($sformatf("%s: APB read of %04h gives PREADY %b, data %08h, expected %08h",
                                what, addr, apb_vif.pready, apb_vif.prdata, expected));
  end
  wait_cycles(1);
  apb_vif.psel = 1'b0;
  apb_vif.penable = 1'b0;
endtask

// Upstream hot reset of +hold cycles in mid-traffic with one port contained. The register block
// keeps its values and answers throughout, every downstream link is sent hot reset for at least
// 16 cycles and as long as port 0 receives it, containment is released and the stacks keep their
// modes.
task automatic test_hot_reset_mid();
  int hold;
  int ports[$];
  int traffic[$];
  int contained;
  int first_high[NUM_PORTS];
  int last_high[NUM_PORTS];
  int downs[NUM_PORTS];
  logic [31:0] stack_status[2];
  logic [31:0] contain_ctrl;
  longint start;
  longint end_cycle;
  bit watching;
  if (!$value$plusargs("hold=%d", hold)) hold = 40;
  bring_up_modes();
  present_ports(ports);
  contained = ports[$];
  foreach (ports[i]) if (ports[i] != contained) traffic.push_back(ports[i]);

  // Register values that the hot reset must keep
  contain_ctrl = 32'h0;
  foreach (ports[i]) contain_ctrl |= 32'(1) << (16 + ports[i]);
  apb.write(16'h0030, 5000);
  apb.write(16'h0028, 1100);
  apb.write(16'h00C0, contain_ctrl);
  apb.read(16'h0124, stack_status[0]);
  apb.read(16'h0144, stack_status[1]);

  // One port contained by software
  apb.write(16'h00C4, 32'(1) << contained);
  sb.port_event(contained, "contained");
  note_containment(COV_CONTAIN_SOFTWARE);
  while (agent[contained].dl.state == REF_ACTIVE) wait_cycles(1);
  apb.expect_read(16'h00CC, 32'(1) << contained, "CONTAIN_STATUS before the hot reset");
  foreach (ports[i]) apb.write(16'(16'h0400 + 16 * ports[i]), 32'hFFFF_FFFF);

  // Traffic between the host and the other ports
  traffic.push_front(0);
  foreach (traffic[i]) begin
    int targets[$];
    foreach (traffic[j]) if (j != i) targets.push_back(traffic[j]);
    start_traffic(traffic[i], targets, 35, 32, 0, 60);
  end
  wait_cycles(3000);
  foreach (ports[i]) downs[ports[i]] = phy[ports[i]].link_ups;
  stop_traffic();
  for (int p = 0; p < NUM_PORTS; p++) begin
    foreach (node[p].outstanding[tag]) node[p].outstanding[tag].may_be_lost = 1;
  end
  foreach (e2e.expected_port[key]) if (e2e.delivered[key] == 0) e2e.mark_optional(key);

  // Hot reset from the host, watching every downstream hot reset request
  // A PHY in reset cannot send the hot reset, and the cards keep PERST# high
  foreach (ports[i]) begin
    first_high[ports[i]] = -1;
    last_high[ports[i]] = -1;
  end
  watching = 1;
  foreach (ports[i]) begin
    automatic int p = ports[i];
    fork
      count_slot_resets(p, watching);
    join_none
  end
  fork
    while (watching) begin
      foreach (ports[i]) begin
        if (phy[ports[i]].vif.hot_reset_send === 1'b1) begin
          if (first_high[ports[i]] < 0) first_high[ports[i]] = int'(cycle);
          last_high[ports[i]] = int'(cycle);
        end
      end
      wait_cycles(1);
    end
  join_none
  phy[0].host_hot_reset = 1;
  start = cycle;
  kus_tb_log::info("host sends hot reset under traffic");
  wait_cycles(8);
  apb_read_now(16'h0030, 5000, "L1_IDLE during the hot reset");
  while (cycle < start + hold) wait_cycles(1);
  phy[0].host_hot_reset = 0;

  // First cycle after every downstream hot reset request has fallen: an APB access completes
  begin
    int waited = 0;
    bit any_high = 1;
    while (any_high && waited < 2000) begin
      any_high = 0;
      foreach (ports[i]) if (phy[ports[i]].vif.hot_reset_send === 1'b1) any_high = 1;
      if (any_high) begin
        wait_cycles(1);
        waited++;
      end
    end
    if (any_high) kus_tb_log::error("a downstream hot reset request still high 2,000 cycles later");
  end
  end_cycle = cycle;
  apb_read_now(16'h0028, 1100, "FC_INIT_PERIOD in the first cycle after the hot reset");
  watching = 0;
  foreach (ports[i]) begin
    int p = ports[i];
    int length = last_high[p] - first_high[p] + 1;
    kus_tb_log::info($sformatf("port %0d: hot reset in cycles %0d to %0d (%0d), host's %0d to %0d",
                               p, first_high[p], last_high[p], length, start, start + hold - 1));
    if (first_high[p] < 0) begin
      kus_tb_log::error($sformatf("port %0d: no hot reset sent on an upstream hot reset", p));
    end else if (length < 16 || last_high[p] < start + hold - 1) begin
      kus_tb_log::error($sformatf("port %0d: hot reset for %0d cycles to %0d, host's to %0d",
                                  p, length, last_high[p], start + hold - 1));
    end
    check_slot_resets(p, "the upstream hot reset");
  end

  // Links back; registers kept, containment released, bridges at reset values, modes kept
  foreach (ports[i]) forget_card(ports[i]);
  forget_card(0);
  begin
    int active[$] = ports;
    active.push_front(0);
    wait_active(active);
  end
  for (int p = 0; p < NUM_PORTS; p++) node[p].outstanding.delete();
  foreach (ports[i]) begin
    if (phy[ports[i]].link_ups == downs[ports[i]] && ports[i] != contained) begin
      kus_tb_log::error($sformatf("port %0d link never went down for the hot reset", ports[i]));
    end
  end
  apb.expect_read(16'h0030, 5000, "L1_IDLE after the hot reset");
  apb.expect_read(16'h0028, 1100, "FC_INIT_PERIOD after the hot reset");
  apb.expect_read(16'h00C0, contain_ctrl, "CONTAIN_CTRL after the hot reset");
  apb.expect_read(16'h00CC, 32'h0, "CONTAIN_STATUS after the hot reset");
  apb.expect_read(16'h0124, stack_status[0], "STACK1_STATUS after the hot reset");
  apb.expect_read(16'h0144, stack_status[1], "STACK2_STATUS after the hot reset");
  foreach (ports[i]) begin
    apb.expect_read(16'(16'h0400 + 16 * ports[i]), 32'h0,
                    $sformatf("PORT%0d_ERR_STATUS SURPRISE_DOWN after the hot reset", ports[i]),
                    32'h0000_0200);
  end
  cfg_expect(B0_BUS, 0, 12'h018, 32'h0, 32'h00FF_FFFF, "bridge 0 buses after the hot reset");
  cfg_expect(B0_BUS, 0, 12'h004, 32'h0, 32'h0000_0007, "bridge 0 Command after the hot reset");
  program_bridge(0);
  foreach (ports[i]) begin
    cfg_expect(INT_BUS, ports[i] - 1, 12'h018, 32'h0, 32'h00FF_FFFF,
               $sformatf("bridge %0d buses after the hot reset", ports[i]));
    program_bridge(ports[i]);
  end
  kus_tb_log::info($sformatf("links back and bridges programmed %0d cycles after the hot reset",
                             cycle - end_cycle));

  // Every port, the released one included, carries traffic again
  start_all_traffic(100, 32);
  wait_generated(200000);
  wait_idle(80000);
  if (node[contained].writes_seen + node[contained].reads_seen == 0) begin
    kus_tb_log::error($sformatf("port %0d received no traffic after its release", contained));
  end
  check_credits_shares();
endtask

// Forget every memory and every shadow of it once traffic is idle, because writes lost with a
// link may have landed or not
function void forget_all_cards();
  for (int p = 0; p < NUM_PORTS; p++) forget_card(p);
endfunction

// Secondary Bus Reset of a bridge, set and cleared through Bridge Control
task automatic set_sbr(int port, bit value);
  int bus = (port == 0) ? B0_BUS : INT_BUS;
  int dev = (port == 0) ? 0 : port - 1;
  cfg_write(bus, dev, 12'h03C, {9'h0, value, 22'h0}, 4'h4);
endtask

// Cycles a port's hot reset request stays high, checked every cycle while watching
task automatic count_hot_reset(int port, ref bit watching, ref int high_cycles);
  high_cycles = 0;
  while (watching) begin
    if (phy[port].vif.hot_reset_send === 1'b1) high_cycles++;
    wait_cycles(1);
  end
endtask

// Cycles in which a port's PERST# or PHY reset is low, counted every cycle while watching
int perst_low_cycles[NUM_PORTS];
int phy_reset_low_cycles[NUM_PORTS];

task automatic count_slot_resets(int port, ref bit watching);
  perst_low_cycles[port] = 0;
  phy_reset_low_cycles[port] = 0;
  while (watching) begin
    if (phy[port].vif.perst_n !== 1'b1) perst_low_cycles[port]++;
    if (phy[port].vif.phy_rst_n !== 1'b1) phy_reset_low_cycles[port]++;
    wait_cycles(1);
  end
endtask

// A hot reset leaves the card's PERST# high and the PHY out of reset
function void check_slot_resets(int port, string what);
  if (perst_low_cycles[port] != 0) begin
    kus_tb_log::error($sformatf("port %0d: PERST# low for %0d cycles of %s", port,
                                perst_low_cycles[port], what));
  end
  if (phy_reset_low_cycles[port] != 0) begin
    kus_tb_log::error($sformatf("port %0d: PHY reset low for %0d cycles of %s", port,
                                phy_reset_low_cycles[port], what));
  end
endfunction

// Secondary Bus Reset of one downstream bridge in mid-traffic, then of bridge 0. The port below
// a downstream bridge goes through DL_Down while the other ports keep their traffic; on bridge
// 0 every downstream bridge returns to reset values and port 0 stays up.
task automatic test_sbr_mid();
  int ports[$];
  int victim;
  int peer;
  int high_cycles;
  int downs[NUM_PORTS];
  bit watching;
  longint down_cycle;
  longint peer_before;
  int mark;
  kus_tb_request taken[$];
  logic [31:0] data;
  bring_up_modes();
  present_ports(ports);
  victim = ports[0];
  peer = other_port(victim);
  kus_tb_log::info($sformatf("Secondary Bus Reset of bridge %0d, peer port %0d", victim, peer));
  foreach (ports[i]) apb.write(16'(16'h0400 + 16 * ports[i]), 32'hFFFF_FFFF);

  // Traffic between the host, the port and its peer, with the probe of requests sent to the card
  watch_handover(victim);
  node[victim].log_order = 1;
  start_traffic(0, '{victim, peer}, 40, 32, 0, 60);
  start_traffic(peer, '{0, victim}, 40, 32, 0, 60);
  start_traffic(victim, '{0, peer}, 40, 32, 0, 60);
  wait_cycles(3000);

  // Reset the link below the bridge; nobody sends to it until it is back
  node[victim].gen_enable = 0;
  node[0].gen_targets = '{peer};
  node[peer].gen_targets = '{0};
  take_open_requests(0, victim, taken);
  begin
    kus_tb_request peer_taken[$];
    take_open_requests(peer, victim, peer_taken);
    foreach (peer_taken[i]) taken.push_back(peer_taken[i]);
  end
  peer_before = node[peer].writes_seen + node[peer].reads_done;
  watching = 1;
  fork
    count_hot_reset(victim, watching, high_cycles);
    count_slot_resets(victim, watching);
  join_none
  set_sbr(victim, 1);
  while (agent[victim].dl.state == REF_ACTIVE) wait_cycles(1);
  down_cycle = cycle;
  foreach (node[victim].outstanding[tag]) node[victim].outstanding[tag].may_be_lost = 1;
  begin
    bit stale[string];
    undelivered_writes(victim, stale);
    foreach (stale[key]) e2e.mark_optional(key);
  end
  wait_cycles(300);
  if (phy[victim].vif.hot_reset_send !== 1'b1) begin
    kus_tb_log::error($sformatf("port %0d: no hot reset sent while Secondary Bus Reset is set",
                                victim));
  end
  if (phy[victim].vif.linkup === 1'b1) begin
    kus_tb_log::error($sformatf("port %0d link up in hot reset", victim));
  end
  set_sbr(victim, 0);
  while (phy[victim].vif.hot_reset_send === 1'b1) wait_cycles(1);
  mark = node[victim].order_log.size();
  apb_read_now(16'h0000, 32'h4B55_0100, "ID in the first cycle after the Secondary Bus Reset");
  watching = 0;
  kus_tb_log::info($sformatf("port %0d: hot reset sent for %0d cycles", victim, high_cycles));
  check_slot_resets(victim, "its Secondary Bus Reset");
  while (cycle < down_cycle + 4096) wait_cycles(1);
  void'(check_flushed(0, victim, taken, down_cycle, "secondary bus reset"));
  if (node[peer].writes_seen + node[peer].reads_done == peer_before) begin
    kus_tb_log::error($sformatf("port %0d carried no traffic during the Secondary Bus Reset",
                                peer));
  end
  apb.read(16'(16'h0400 + 16 * victim), data);
  if (data[9]) begin
    kus_tb_log::error($sformatf("SURPRISE_DOWN of port %0d set by a Secondary Bus Reset", victim));
  end

  // The card was reset; its bridge kept its settings and it carries traffic again
  wait_active('{victim});
  for (int i = mark; i < node[victim].order_log.size(); i++) begin
    if (!node[victim].order_log[i].is_msg()) begin
      kus_tb_log::error($sformatf("card on port %0d received %s from before its reset", victim,
                                  node[victim].order_log[i].describe()));
    end
  end
  node[victim].order_log.delete();
  stop_traffic();
  wait_idle(60000);
  forget_all_cards();
  cfg_expect(INT_BUS, victim - 1, 12'h018,
             {8'h0, 8'(ep_bus(victim)), 8'(ep_bus(victim)), 8'(INT_BUS)}, 32'h00FF_FFFF,
             "buses of the bridge after its Secondary Bus Reset");
  fresh_traffic(victim, peer);

  // Secondary Bus Reset of bridge 0 under traffic: every downstream link, port 0 stays up
  start_all_traffic(0, 32);
  wait_cycles(2000);
  foreach (ports[i]) downs[ports[i]] = phy[ports[i]].link_ups;
  stop_traffic();
  wait_cycles(200);
  release_expectations(ports);
  watching = 1;
  foreach (ports[i]) begin
    automatic int p = ports[i];
    fork
      count_slot_resets(p, watching);
    join_none
  end
  set_sbr(0, 1);
  wait_cycles(300);
  foreach (ports[i]) begin
    if (phy[ports[i]].vif.hot_reset_send !== 1'b1) begin
      kus_tb_log::error($sformatf("port %0d: no hot reset on the Secondary Bus Reset of bridge 0",
                                  ports[i]));
    end
  end
  cfg_expect(INT_BUS, ports[0] - 1, 12'h018, 32'h0, 32'h00FF_FFFF,
             "downstream bridge buses while bridge 0 drives Secondary Bus Reset");
  if (agent[0].dl.state != REF_ACTIVE) begin
    kus_tb_log::error("port 0 left DL_Active on the Secondary Bus Reset of bridge 0");
  end
  set_sbr(0, 0);
  begin
    int active[$] = ports;
    active.push_front(0);
    wait_active(active);
  end
  watching = 0;
  wait_cycles(1);
  foreach (ports[i]) begin
    check_slot_resets(ports[i], "the Secondary Bus Reset of bridge 0");
  end
  wait_idle(60000);
  forget_all_cards();
  foreach (ports[i]) begin
    if (phy[ports[i]].link_ups == downs[ports[i]]) begin
      kus_tb_log::error($sformatf("port %0d link never went down for the Secondary Bus Reset",
                                  ports[i]));
    end
    cfg_expect(INT_BUS, ports[i] - 1, 12'h018, 32'h0, 32'h00FF_FFFF,
               $sformatf("bridge %0d buses after the Secondary Bus Reset of bridge 0", ports[i]));
    program_bridge(ports[i]);
  end
  cfg_expect(B0_BUS, 0, 12'h018, {8'h0, 8'(SUB_BUS), 8'(INT_BUS), 8'(B0_BUS)}, 32'h00FF_FFFF,
             "bridge 0 buses after its Secondary Bus Reset");
  start_all_traffic(100, 32);
  wait_generated(200000);
  wait_idle(80000);
  check_credits_shares();
endtask
