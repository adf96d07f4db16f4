// Directed tests of configuration, re-bifurcation and port-state signalling

// Posted writes from one port to the host, counted as delivered or not
task automatic send_writes_to_host(int port, int count, int dws);
  for (int i = 0; i < count; i++) begin
    while (!agent[port].queue_room()) wait_cycles(1);
    node[port].write_mem(node[0].slice_base(port, 0) + 64'(256 * i), dws, 0);
  end
endtask

// Forget the TLPs that one port sent and that have not left the switch
function void forget_from_port(int port, int dest);
  bit stale[string];
  int count = 0;
  foreach (sb.pending[dest][i]) begin
    if (sb.pending[dest][i].path == port && !sb.pending[dest][i].matched) begin
      sb.pending[dest][i].may_vanish = 1;
      count++;
    end
  end
  undelivered_writes(dest, stale);
  foreach (stale[key]) e2e.mark_optional(key);
  kus_tb_log::info($sformatf("%0d TLPs from port %0d to port %0d may be discarded", count, port,
                             dest));
endfunction

// Re-bifurcation drain timeout: a stalled upstream egress holds stack 2's ingress buffer, so the
// sequence resets the stack at the limit, reports it and the switch carries traffic again
task automatic test_bif_timeout();
  localparam int WRITES = 48;
  localparam int LIMIT_UNITS = 3;
  logic [31:0] data;
  int          change;
  int          host_before;
  longint      start;
  bring_up();
  wait_idle();
  apb.expect_read(16'h0034, 18750, "BIF_DRAIN_LIMIT reset value");

  // Apply under a short stall: the drain ends before the limit and every write arrives
  phy[0].ready_pct = 0;
  send_writes_to_host(5, WRITES, 16);
  while (agent[5].dl.tx_queue.size() > 0) wait_cycles(16);
  wait_cycles(200);
  fork
    begin
      wait_cycles(1500);
      phy[0].ready_pct = 100;
    end
  join_none
  start = cycle;
  apply_stack2(BIF_X16, change);
  apb.read(16'h0144, data);
  kus_tb_log::info($sformatf("apply with a 1,500-cycle stall: %0d cycles, STACK2_STATUS %08h",
                             cycle - start, data));
  if (data[2]) kus_tb_log::error("TIMEOUT set after a drain inside the limit");
  program_bridge(5);
  wait_idle();

  // Apply under a stall longer than the limit
  apb.write(16'h0034, LIMIT_UNITS);
  apb.expect_read(16'h0034, LIMIT_UNITS, "BIF_DRAIN_LIMIT");
  host_before = node[0].writes_seen;
  phy[0].ready_pct = 0;
  send_writes_to_host(5, WRITES, 16);
  while (agent[5].dl.tx_queue.size() > 0) wait_cycles(16);
  wait_cycles(200);
  forget_from_port(5, 0);
  start = cycle;
  apply_stack2(BIF_X16, change);
  apb.read(16'h0144, data);
  kus_tb_log::info($sformatf("apply with the egress stalled: %0d cycles, STACK2_STATUS %08h",
                             cycle - start, data));
  if (!data[2]) kus_tb_log::error("TIMEOUT clear after the drain limit expired");
  if (cycle - start < LIMIT_UNITS * 1024) begin
    kus_tb_log::error($sformatf("stack left reset after %0d cycles, before the limit of %0d",
                                cycle - start, LIMIT_UNITS * 1024));
  end
  phy[0].ready_pct = 100;
  wait_cycles(2000);
  kus_tb_log::info($sformatf("%0d of %0d writes from port 5 reached the host after the timeout",
                             node[0].writes_seen - host_before, WRITES));
  if (node[0].writes_seen - host_before >= WRITES) begin
    kus_tb_log::error("every write left before the reset, so the timeout was not exercised");
  end

  // The stack carries traffic both ways after the forced reset
  program_bridge(5);
  host_write_read(5, 16, 16);
  send_writes_to_host(5, 16, 8);
  wait_idle();

  // The next apply clears TIMEOUT
  apb.write(16'h0034, 18750);
  apply_stack2(BIF_X16, change);
  apb.read(16'h0144, data);
  if (data[2]) kus_tb_log::error($sformatf("TIMEOUT still set after a clean apply: %08h", data));
  program_bridge(5);
  host_write_read(5, 16, 8);
  wait_idle();
  check_credits_idle();
endtask

// Configuration read and write of one function that must be answered UR
task automatic cfg_expect_ur(int bus, int dev, int fn, string what);
  logic [31:0] data;
  logic [ 2:0] status;
  cfg_access(0, bus, dev, fn, 12'h018, 0, data, status);
  if (status != CPL_UR) kus_tb_log::error($sformatf("%s: read status %0d, expected UR", what, status));
  cfg_access(1, bus, dev, fn, 12'h018, 32'h00FF_FFFF, data, status);
  if (status != CPL_UR) kus_tb_log::error($sformatf("%s: write status %0d, expected UR", what, status));
endtask

// Every function on the internal bus that has no bridge in the current modes answers UR, without
// Unsupported Request Detected in bridge 0 and without changing the bridges that exist
task automatic probe_internal_bus(string mode_name);
  int count = 0;
  logic [31:0] buses[int];
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (port_present(p)) cfg_read(INT_BUS, p - 1, 12'h018, buses[p]);
  end
  for (int dev = 0; dev < 32; dev++) begin
    if (dev < 8 && port_present(dev + 1)) begin
      for (int fn = 1; fn < 8; fn++) begin
        cfg_expect_ur(INT_BUS, dev, fn, $sformatf("%s: %0d:%0d.%0d", mode_name, INT_BUS, dev, fn));
        count++;
      end
    end else begin
      cfg_expect_ur(INT_BUS, dev, 0, $sformatf("%s: absent %0d:%0d.0", mode_name, INT_BUS, dev));
      count++;
    end
  end
  kus_tb_log::info($sformatf("%s: %0d absent functions on the internal bus read and written",
                             mode_name, count));
  cfg_expect(B0_BUS, 0, 12'h068, 32'h0, 32'h0008_0000,
             $sformatf("%s: Unsupported Request Detected of bridge 0 after the probes", mode_name));
  foreach (buses[p]) begin
    cfg_expect(INT_BUS, p - 1, 12'h018, buses[p], 32'h00FF_FFFF,
               $sformatf("%s: bus numbers of bridge %0d after writes to its other functions",
                         mode_name, p));
  end
endtask

// Data Link Feature Status of one bridge: valid and the partner's Scaled FC bit
task automatic expect_feature_status(int port, bit valid, bit scaled);
  int bus = (port == 0) ? B0_BUS : INT_BUS;
  int dev = (port == 0) ? 0 : port - 1;
  cfg_expect(bus, dev, 12'h108, {valid, 30'd0, scaled}, 32'hFFFF_FFFF,
             $sformatf("bridge %0d Data Link Feature Status", port));
endtask

// Requests from the upstream port to absent devices on the internal bus, in x16 and 4x4 and
// after the return to x16, and the partner's Data_Link_Feature in every bridge
task automatic test_absent_device();
  int change;
  logic [31:0] control;
  bring_up();
  wait_idle();

  // Report unsupported requests from bridge 0, so a logged probe would send ERR_NONFATAL
  cfg_read(B0_BUS, 0, 12'h068, control);
  cfg_write(B0_BUS, 0, 12'h068, {16'h000F, control[15:0] | 16'h000A});
  probe_internal_bus("x16");
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p == 0 || port_present(p)) begin
      expect_feature_status(p, 1, agent[p].dl.scaled_fc_support);
    end
  end

  // Stack 2 in 4x4, then back in x16
  apply_stack2(BIF_X4, change);
  for (int p = 5; p <= 8; p++) program_bridge(p);
  probe_internal_bus("stack 2 in 4x4");
  for (int p = 5; p <= 8; p++) expect_feature_status(p, 1, agent[p].dl.scaled_fc_support);
  apply_stack2(BIF_X16, change);
  program_bridge(5);
  probe_internal_bus("stack 2 back in x16");

  // A partner that drops Scaled FC across a relink, and one whose link is down
  agent[1].dl.scaled_fc_support = !agent[1].dl.scaled_fc_support;
  phy[1].request_retrain(16, 5, 1);
  while (agent[1].dl.state == REF_ACTIVE) wait_cycles(1);
  wait_active('{1});
  expect_feature_status(1, 1, agent[1].dl.scaled_fc_support);
  phy[5].card_enable = 0;
  while (agent[5].dl.state != REF_INACTIVE) wait_cycles(1);
  wait_cycles(50);
  expect_feature_status(5, 0, 0);
  phy[5].card_enable = 1;
  wait_active('{5});
  expect_feature_status(5, 1, agent[5].dl.scaled_fc_support);
  host_write_read(1, 16, 8);
  host_write_read(5, 16, 8);
  wait_idle();
endtask

// Retrain Link to the same speed and width with PL_LinkUp held: the request and Link Training
// end when the PHY reports the end of Recovery
task automatic test_retrain_done();
  localparam int SLACK = 16;
  logic   [31:0] link_ctl;
  longint        rise;
  longint        fall;
  int            ups;
  int            retrains;
  bring_up();
  start_traffic(0, '{1}, 0, 16, 0, 50);
  start_traffic(1, '{0}, 0, 16, 0, 50);
  wait_cycles(500);
  for (int round = 0; round < 3; round++) begin
    ups = phy[1].link_ups;
    retrains = phy[1].retrains;
    phy[1].next_lanes = 16;
    phy[1].next_speed = 5;
    cfg_read(INT_BUS, 0, 12'h070, link_ctl);
    rise = -1;
    fall = -1;
    fork
      begin
        longint start = cycle;
        while (phy[1].vif.retrain !== 1'b1 && cycle < start + 3000) wait_cycles(1);
        rise = cycle;
        while (phy[1].vif.retrain === 1'b1 && cycle < rise + 4000) wait_cycles(1);
        fall = cycle;
      end
    join_none
    cfg_write(INT_BUS, 0, 12'h070, (link_ctl & 32'h0000_FFDF) | 32'h20);
    while (fall < 0) wait_cycles(1);
    if (phy[1].vif.retrain === 1'b1 || rise == fall) begin
      kus_tb_log::error("Retrain Link did not raise and release the retrain request");
      break;
    end
    kus_tb_log::info($sformatf("round %0d: retrain request held %0d cycles, Recovery %0d cycles",
                               round, fall - rise, phy[1].recovery_cycles));
    if (fall - rise > phy[1].recovery_cycles + SLACK) begin
      kus_tb_log::error($sformatf("retrain request held %0d cycles after a %0d-cycle Recovery",
                                  fall - rise, phy[1].recovery_cycles));
    end
    if (phy[1].link_ups != ups) kus_tb_log::error("PL_LinkUp dropped during the retrain");
    if (phy[1].retrains != retrains + 1) begin
      kus_tb_log::error($sformatf("%0d retrains for one request", phy[1].retrains - retrains));
    end
    cfg_expect(INT_BUS, 0, 12'h070, {16'h3105, 16'h0}, 32'h3BFF_0000,
               "bridge 1 Link Status after the retrain (Link Training clear)");
    wait_cycles(300);
  end
  stop_traffic();
  wait_idle();
  check_credits_idle();
endtask

// Reads from the host to port 1 around its link-up: a read that reaches the switch after routing
// sees the port up must be forwarded, never answered UR as if the port were down
task automatic test_flush_at_linkup();
  localparam int AFTER = 400;
  kus_tb_request reads[$];
  int            ids[$];
  longint        up_cycle;
  int            early_ur;
  int            late_ur;
  int            late_sc;
  bring_up();
  wait_idle();

  // Port 1 goes down and its queues are flushed
  phy[1].card_enable = 0;
  while (phy[1].vif.route_up === 1'b1) wait_cycles(1);
  wait_cycles(3000);

  // Reads every few cycles while the link trains and after routing sees it up
  phy[1].card_enable = 1;
  up_cycle = -1;
  fork
    begin
      while (phy[1].vif.route_up !== 1'b1) wait_cycles(1);
      up_cycle = cycle;
    end
  join_none
  while (up_cycle < 0 || cycle < up_cycle + AFTER) begin
    if (agent[0].queue_room() && node[0].outstanding.size() < 200) begin
      reads.push_back(node[0].read_mem(node[1].slice_base(0, 0) + 64'(64 * (reads.size() % 64)),
                                       1, 1));
      // Judge UR or success below rather than in the node
      reads[$].is_cfg = 1;
      ids.push_back(agent[0].dl.tx_queue[agent[0].dl.tx_queue.size()-1].id);
    end
    wait_cycles(3);
    if (cycle > 40000) begin
      kus_tb_log::error("routing never saw port 1 up");
      return;
    end
  end
  wait_idle();
  kus_tb_log::info($sformatf("routing saw port 1 up at cycle %0d, %0d reads sent", up_cycle,
                             reads.size()));

  // Classify each read by the cycle it started on the host link
  early_ur = 0;
  late_ur = 0;
  late_sc = 0;
  foreach (reads[i]) begin
    longint start;
    if (!agent[0].start_cycle.exists(ids[i]) || !reads[i].done) continue;
    start = agent[0].start_cycle[ids[i]];
    if (start < up_cycle) begin
      if (reads[i].status == CPL_UR) early_ur++;
    end else if (reads[i].status == CPL_UR) begin
      late_ur++;
      if (late_ur <= 5) begin
        kus_tb_log::error($sformatf("read tag %0d reached the switch %0d cycles after port 1 was up, answered UR",
                                    reads[i].tag, start - up_cycle));
      end
    end else begin
      late_sc++;
    end
  end
  kus_tb_log::info($sformatf("%0d reads before the link-up answered UR, %0d after it UR and %0d completed",
                             early_ur, late_ur, late_sc));
  if (late_sc == 0) kus_tb_log::error("no read after the link-up completed");
  host_write_read(1, 16, 8);
  wait_idle();
endtask

// TLPs in the first cycles after DL_Up of port 1. The card's first TLPs, sent in the cycle its
// partner is DL_Active, are all answered or delivered, routing opens the port within 36 cycles of
// DL_Up, and every host read sent from then on is forwarded, never answered UR.
task automatic test_linkup_first_tlps();
  localparam int OPEN_LIMIT = 36;
  localparam int WINDOW = 200;
  kus_tb_request host_reads[$];
  int            host_ids[$];
  kus_tb_request card_read;
  kus_tb_request card_cfg;
  longint        dl_up_cycle;
  longint        open_cycle;
  longint        active_cycle;
  int            early_ur;
  int            late_ur;
  int            late_sc;
  bring_up();
  wait_idle();

  // Port 1 goes down and its queues are flushed
  phy[1].card_enable = 0;
  while (phy[1].vif.route_up === 1'b1) wait_cycles(1);
  wait_cycles(3000);

  // Record DL_Up and the cycle routing opens the port
  phy[1].card_enable = 1;
  dl_up_cycle = -1;
  open_cycle = -1;
  fork
    begin
      while (phy[1].vif.dl_up !== 1'b1) wait_cycles(1);
      dl_up_cycle = cycle;
      while (phy[1].vif.route_up !== 1'b1) wait_cycles(1);
      open_cycle = cycle;
    end
  join_none

  // Send the card's first TLPs in the cycle its partner is DL_Active
  while (agent[1].dl.state != REF_ACTIVE) begin
    wait_cycles(1);
    if (cycle > 40000) begin
      kus_tb_log::error("port 1 never returned to DL_Active");
      return;
    end
  end
  active_cycle = cycle;
  card_read = node[1].read_mem(node[0].slice_base(1, 0), 1, 0);
  node[1].write_mem(node[0].slice_base(1, 0) + 64'h40, 4, 0);
  card_cfg = node[1].cfg(0, INT_BUS, 0, 0, 12'h000, 0);
  kus_tb_log::info($sformatf("port 1 partner DL_Active at cycle %0d, DL_Up at %0d: read, write and configuration read sent",
                             active_cycle, dl_up_cycle));

  // Send host reads to port 1 every other cycle until the window after DL_Up ends
  while (dl_up_cycle < 0 || cycle < dl_up_cycle + WINDOW) begin
    if (agent[0].queue_room() && node[0].outstanding.size() < 200) begin
      host_reads.push_back(node[0].read_mem(
                           node[1].slice_base(0, 0) + 64'(64 * (host_reads.size() % 64)), 1, 1));
      // Judge UR or success below rather than in the node
      host_reads[$].is_cfg = 1;
      host_ids.push_back(agent[0].dl.tx_queue[agent[0].dl.tx_queue.size()-1].id);
    end
    wait_cycles(2);
    if (cycle > active_cycle + 4000) begin
      kus_tb_log::error("port 1 DL_Up never seen");
      return;
    end
  end
  wait_idle();

  // Check the routing opening against the limit
  if (open_cycle < 0) begin
    kus_tb_log::error("routing never opened port 1");
  end else begin
    kus_tb_log::info($sformatf("DL_Up of port 1 at cycle %0d, routing opened it %0d cycles later (limit %0d)",
                               dl_up_cycle, open_cycle - dl_up_cycle, OPEN_LIMIT));
    if (open_cycle - dl_up_cycle > OPEN_LIMIT) begin
      kus_tb_log::error($sformatf("routing opened port 1 %0d cycles after DL_Up, over the limit of %0d",
                                  open_cycle - dl_up_cycle, OPEN_LIMIT));
    end
  end

  // Check the card's first requests
  if (!card_read.done || card_read.status != CPL_SC) begin
    kus_tb_log::error($sformatf("card read sent at DL_Active: done %0d status %0d, expected SC",
                                card_read.done, card_read.status));
  end
  if (!card_cfg.done || card_cfg.status != CPL_UR) begin
    kus_tb_log::error($sformatf("card configuration read sent at DL_Active: done %0d status %0d, expected UR",
                                card_cfg.done, card_cfg.status));
  end

  // Classify each host read by the cycle it started on the host link
  early_ur = 0;
  late_ur = 0;
  late_sc = 0;
  foreach (host_reads[i]) begin
    longint start;
    if (!agent[0].start_cycle.exists(host_ids[i]) || !host_reads[i].done) continue;
    start = agent[0].start_cycle[host_ids[i]];
    if (host_reads[i].status != CPL_UR) begin
      late_sc++;
    end else if (start < dl_up_cycle + OPEN_LIMIT) begin
      early_ur++;
    end else begin
      late_ur++;
      if (late_ur <= 5) begin
        kus_tb_log::error($sformatf("host read tag %0d started %0d cycles after DL_Up, answered UR",
                                    host_reads[i].tag, start - dl_up_cycle));
      end
    end
  end
  kus_tb_log::info($sformatf("%0d host reads: %0d UR within %0d cycles of DL_Up, %0d UR later, %0d completed",
                             host_reads.size(), early_ur, OPEN_LIMIT, late_ur, late_sc));
  if (late_sc == 0) kus_tb_log::error("no host read after DL_Up completed");
  host_write_read(1, 16, 8);
  wait_idle();
  check_credits_idle();
endtask

// PM_Active_State_Nak both ways. A downstream port refuses its partner's ASPM L1 request while
// ASPM L1 is disabled (and always in the minimum build), and port 0 leaves its own request for L0
// without an error when the host's port refuses it.
task automatic test_pm_nak();
  int ports[$];
  int port;
  int naks;
  int index;
  int requests;
  int entries;
  bit acked;
  logic [15:0] requester;
  logic [31:0] data;
  bring_up();
  present_ports(ports);
  port = ports[$];
  wait_idle();
  for (int p = 0; p < NUM_PORTS; p++) node[p].log_order = 1;

  // Refused request of a downstream partner
  naks = msg_total(port, MSG_PM_AS_NAK);
  card_requests_l1(port, 0, 3000, acked);
  wait_cycles(600);
  if (acked) kus_tb_log::error($sformatf("port %0d acknowledged ASPM L1 with it disabled", port));
  if (phy[port].vif.l1 === 1'b1) kus_tb_log::error($sformatf("port %0d entered L1", port));
  if (msg_total(port, MSG_PM_AS_NAK) != naks + 1) begin
    kus_tb_log::error($sformatf("port %0d: %0d PM_Active_State_Nak messages for one request, expected 1",
                                port, msg_total(port, MSG_PM_AS_NAK) - naks));
  end
  index = msg_index(port, MSG_PM_AS_NAK);
  if (index >= 0) begin
    tlp_hdr_t hdr = node[port].order_log[index].hdr;
    requester = {hdr[39:32], hdr[47:40]};
    if (hdr_type(hdr) != {TYPE_MSG_HI, MSG_RT_LOCAL} || hdr_has_data(hdr)) begin
      kus_tb_log::error($sformatf("PM_Active_State_Nak type %02h, expected a Local message without data",
                                  hdr_type(hdr)));
    end
    if (requester != {8'(INT_BUS), 5'(port - 1), 3'd0}) begin
      kus_tb_log::error($sformatf("PM_Active_State_Nak requester %04h, expected bridge %0d", requester,
                                  port));
    end
    kus_tb_log::info($sformatf("port %0d: PM_Active_State_Nak from %04h", port, requester));
  end
  host_write_read(port, 16, 4);

  // Refused request of port 0, only in the build that makes it
  if (en_aspm_l1) begin
    foreach (ports[i]) begin
      cfg_write(INT_BUS, ports[i] - 1, 12'h070, 32'h0000_0002, 4'h1);
      card_requests_l1(ports[i], 0, 3000, acked);
      if (!acked) kus_tb_log::error($sformatf("port %0d: ASPM L1 request not acknowledged", ports[i]));
    end
    agent[0].pm_ack_enable = 0;
    requests = agent[0].pm_requests_seen;
    entries = phy[0].l1_entries;
    cfg_write(B0_BUS, 0, 12'h070, 32'h0000_0002, 4'h1);
    apb.write(16'h0030, 300);
    while (agent[0].pm_requests_seen == requests && cycle < 60000) wait_cycles(1);
    if (agent[0].pm_requests_seen == requests) begin
      kus_tb_log::error("port 0 never asked for ASPM L1");
      return;
    end

    // Answer with the Nak and keep the next request far away
    apb.write(16'h0030, 16'hFFFF);
    send_message(0, MSG_RT_LOCAL, MSG_PM_AS_NAK);
    kus_tb_log::info("port 0: request refused with PM_Active_State_Nak");
    wait_cycles(200);
    requests = agent[0].pm_requests_seen;
    wait_cycles(1500);
    if (agent[0].pm_requests_seen != requests) begin
      kus_tb_log::error($sformatf("port 0 sent %0d more requests after the Nak",
                                  agent[0].pm_requests_seen - requests));
    end
    if (phy[0].l1_entries != entries) kus_tb_log::error("port 0 entered L1 after the Nak");
    apb.read(16'h0400, data);
    if (data[10]) kus_tb_log::error($sformatf("PORT0_ERR_STATUS %08h: DL protocol error after the Nak", data));

    // Port 0 is back in L0 and carries traffic
    agent[0].pm_ack_enable = 1;
    host_write_read(ports[0], 16, 4);
    apb.write(16'h0030, 6000);
  end
  wait_idle();
  check_credits_idle();
endtask

// An error message from a card keeps its place behind the card's earlier posted writes to the
// host, which wait in the switch while the host holds its posted credits
task automatic test_err_msg_order();
  int held;
  int after = 16;
  int err_at;
  int late = 0;
  int waited = 0;
  logic [63:0] base;
  bring_up();
  node[0].log_order = 1;
  node[0].order_log.delete();
  base = node[0].slice_base(1, 0);

  // SERR# Enable in Bridge Control of bridges 0 and 1, so bridge 1 forwards error messages
  cfg_write(B0_BUS, 0, 12'h03C, 32'h0002_0000, 4'h4);
  cfg_write(INT_BUS, 0, 12'h03C, 32'h0002_0000, 4'h4);
  wait_cycles(300);

  // Spend the host's posted credits and queue more writes from port 1 behind them
  agent[0].dl.hold_release[CLS_P] = 1;
  held = int'(agent[0].dl.advertised[CLS_P].hdr - agent[0].dl.received[CLS_P].hdr) + 16;
  for (int i = 0; i < held; i++) begin
    while (!agent[1].queue_room()) wait_cycles(1);
    node[1].write_mem(base + 64'(64 * i), 4, 0);
  end
  send_message(1, MSG_RT_RC, MSG_ERR_NONFATAL);
  for (int i = held; i < held + after; i++) begin
    while (!agent[1].queue_room()) wait_cycles(1);
    node[1].write_mem(base + 64'(64 * i), 4, 0);
  end
  kus_tb_log::info($sformatf("port 1 sent %0d writes, ERR_NONFATAL and %0d writes, host credits held",
                             held, after));
  wait_cycles(1000);

  // Release the credits; every earlier write must reach the host ahead of the message
  agent[0].dl.hold_release[CLS_P] = 0;
  while (msg_index(0, MSG_ERR_NONFATAL) < 0 && waited < 40000) begin
    wait_cycles(10);
    waited += 10;
  end
  wait_idle();
  err_at = msg_index(0, MSG_ERR_NONFATAL);
  if (err_at < 0) kus_tb_log::error("ERR_NONFATAL of port 1 never reached the host");
  foreach (node[0].order_log[i]) begin
    kus_tb_rx rx = node[0].order_log[i];
    logic [63:0] addr = hdr_addr(rx.hdr);
    if (!rx.is_mem_write() || addr < base || addr >= base + 64'(64 * held)) continue;
    if (err_at >= 0 && i > err_at) late++;
  end
  kus_tb_log::info($sformatf("ERR_NONFATAL at position %0d of %0d at the host, %0d earlier writes after it",
                             err_at, node[0].order_log.size(), late));
  if (late > 0) kus_tb_log::error($sformatf("%0d writes of port 1 reached the host after its later ERR_NONFATAL",
                                             late));
  if (msg_total(0, MSG_ERR_NONFATAL) != 1) begin
    kus_tb_log::error($sformatf("%0d ERR_NONFATAL at the host, expected 1",
                                msg_total(0, MSG_ERR_NONFATAL)));
  end
  cfg_expect(INT_BUS, 0, 12'h01C, 32'h4000_0000, 32'h4000_0000,
             "Received System Error of bridge 1");

  // Without SERR# Enable in bridge 1 the message is discarded
  cfg_write(INT_BUS, 0, 12'h03C, 32'h0000_0000, 4'h4);
  wait_cycles(300);
  send_message(1, MSG_RT_RC, MSG_ERR_FATAL);
  wait_idle();
  if (msg_total(0, MSG_ERR_FATAL) != 0) kus_tb_log::error("ERR_FATAL forwarded without SERR# Enable");

  // Let the last UpdateFC go out before the credits are compared
  wait_cycles(500);
  check_credits_idle();
endtask

// Re-bifurcation drain timeout with requests stuck toward a stack port: port 5 stalls its
// transmit side and keeps its link through the link disable, so host reads wait in its egress
// FIFO and in the queues past the limit. Every read that its data link layer did not take must
// end in UR from the local port.
task automatic test_bif_timeout_ur();
  localparam int READS = 48;
  localparam int LIMIT_UNITS = 3;
  // Two APB writes and the register stages from the accepted apply to the routing state
  localparam int ROUTE_DOWN_LIMIT = 32;
  kus_tb_request taken[$];
  logic   [31:0] data;
  int            change;
  int            ur_count;
  int            sent;
  longint        start;
  longint        down_cycle;
  longint        route_down_cycle;
  bring_up();
  wait_idle();
  watch_handover(5);
  node[5].log_order = 1;
  node[5].order_log.delete();
  apb.write(16'h0034, LIMIT_UNITS);

  // Stall port 5 and queue host reads to it
  phy[5].ready_pct = 0;
  phy[5].ignore_disable = 1;
  for (int i = 0; i < READS; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    void'(node[0].read_mem(node[5].slice_base(0, 0) + 64'(512 * i), 8, 5));
  end
  while (agent[0].dl.tx_queue.size() > 0) wait_cycles(16);
  wait_cycles(500);
  take_open_requests(0, 5, taken);
  forget_from_port(0, 5);
  kus_tb_log::info($sformatf("%0d host reads open toward stalled port 5", taken.size()));
  if (taken.size() == 0) kus_tb_log::error("no host read stayed open toward port 5");

  // Apply with the stall held past the limit, and release the partner once the stack is reset
  start = cycle;
  down_cycle = -1;
  route_down_cycle = -1;
  fork
    begin
      while (phy[5].vif.route_up === 1'b1) wait_cycles(1);
      route_down_cycle = cycle;
    end
    begin
      while (phy[5].vif.dl_up === 1'b1) wait_cycles(1);
      down_cycle = cycle;
      while (phy[5].vif.phy_rst_n === 1'b1) wait_cycles(1);
      phy[5].ready_pct = 100;
      phy[5].ignore_disable = 0;
    end
  join_none
  apply_stack2(BIF_X16, change);
  apb.read(16'h0144, data);
  kus_tb_log::info($sformatf("apply with port 5 stalled: %0d cycles, port 5 down at cycle %0d of the apply, STACK2_STATUS %08h",
                             cycle - start, down_cycle - start, data));
  if (!data[2]) kus_tb_log::error("TIMEOUT clear after the drain limit expired");
  kus_tb_log::info($sformatf("routing closed port 5 %0d cycles after the apply's first write",
                             route_down_cycle - start));
  if (route_down_cycle < 0 || route_down_cycle - start > ROUTE_DOWN_LIMIT) begin
    kus_tb_log::error($sformatf("routing closed port 5 at cycle %0d of the apply, expected within %0d",
                                route_down_cycle - start, ROUTE_DOWN_LIMIT));
  end
  if (down_cycle - start < LIMIT_UNITS * 1024) begin
    kus_tb_log::error($sformatf("port 5 went down %0d cycles after the apply, before the limit of %0d",
                                down_cycle - start, LIMIT_UNITS * 1024));
  end

  // Every read not taken by the data link layer ends in UR
  while (cycle < down_cycle + 4096) wait_cycles(16);
  ur_count = check_flushed(0, 5, taken, down_cycle, "drain timeout");
  sent = 0;
  foreach (taken[i]) if (taken[i].may_be_lost) sent++;
  kus_tb_log::info($sformatf("drain timeout: %0d reads UR, %0d left open as sent", ur_count,
                             sent));
  if (ur_count == 0) kus_tb_log::error("no read toward port 5 was answered UR");

  // The stack carries traffic after the forced reset
  apb.write(16'h0034, 18750);
  program_bridge(5);
  host_write_read(5, 16, 8);
  send_writes_to_host(5, 16, 8);
  wait_idle();
  check_credits_idle();
endtask

// ID-routed message from the host with a target ID on the upstream or internal bus
function void send_id_message(int bus, int dev, int fn, logic [7:0] code);
  kus_tlp tlp = node[0].new_tlp();
  tlp.fmt = FMT_4DW;
  tlp.tlp_type = {TYPE_MSG_HI, MSG_RT_ID};
  tlp.message_code = code;
  tlp.address = {8'(bus), 5'(dev), 3'(fn), 48'h0};
  node[0].send(tlp);
endfunction

// ID-routed messages from the host for functions the switch does not have are unsupported:
// discarded, logged as UR in bridge 0 and never completed
task automatic test_id_msg_absent();
  localparam logic [7:0] MSG_VENDOR_1 = 8'h7F;
  typedef struct {
    int bus;
    int dev;
    int fn;
    bit absent;
    string what;
  } target_t;
  target_t targets[$];
  int      count;
  bring_up();
  wait_idle();
  for (int p = 1; p < NUM_PORTS; p++) begin
    node[p].log_order = 1;
    node[p].order_log.delete();
  end
  targets = '{
      '{INT_BUS, 0, 0, 0, "bridge 1"},
      '{B0_BUS, 0, 0, 0, "bridge 0"},
      '{INT_BUS, 9, 0, 1, "internal bus device 9"},
      '{INT_BUS, 31, 0, 1, "internal bus device 31"},
      '{INT_BUS, 0, 2, 1, "bridge 1 function 2"},
      '{INT_BUS, 2, 0, 1, "device 2, no bridge in x16"},
      '{B0_BUS, 0, 5, 1, "bridge 0 function 5"}
  };
  cfg_write(B0_BUS, 0, 12'h068, 32'h000F_0000, 4'hC);
  foreach (targets[i]) begin
    target_t t = targets[i];
    send_id_message(t.bus, t.dev, t.fn, MSG_VENDOR_1);
    wait_idle();
    cfg_expect(B0_BUS, 0, 12'h068, {12'h0, t.absent, 19'h0}, 32'h0008_0000,
               $sformatf("Unsupported Request Detected of bridge 0 after a message for %s",
                         t.what));
    cfg_write(B0_BUS, 0, 12'h068, 32'h000F_0000, 4'hC);
    kus_tb_log::info($sformatf("Vendor_Defined Type 1 message for %0d:%0d.%0d (%s) sent", t.bus,
                               t.dev, t.fn, t.what));
  end

  // None of them left the switch
  count = 0;
  for (int p = 1; p < NUM_PORTS; p++) count += msg_total(p, MSG_VENDOR_1);
  if (count != 0) kus_tb_log::error($sformatf("%0d messages reached a downstream port", count));
  host_write_read(1, 16, 4);
  wait_idle();
  check_credits_idle();
endtask

task automatic run_test_ctrl(string name);
  case (name)
    "bif_timeout": test_bif_timeout();
    "bif_timeout_ur": test_bif_timeout_ur();
    "id_msg_absent": test_id_msg_absent();
    "absent_device": test_absent_device();
    "retrain_done": test_retrain_done();
    "flush_at_linkup": test_flush_at_linkup();
    "linkup_first_tlps": test_linkup_first_tlps();
    "pm_nak": test_pm_nak();
    "err_msg_order": test_err_msg_order();
    default: kus_tb_log::error({"unknown test ", name});
  endcase
endtask
