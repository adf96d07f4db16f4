// Top-level tests of removal, containment and upstream link loss

// Requests of one requester open toward a port, taken over by the test: they may end in UR or in
// success if the card had them, and their data are not checked
function void take_open_requests(int requester, int port, ref kus_tb_request taken[$]);
  foreach (node[requester].outstanding[tag]) begin
    kus_tb_request req = node[requester].outstanding[tag];
    if (req.dest_port == port && !req.is_cfg) begin
      req.is_cfg = 1;
      taken.push_back(req);
    end
  end
endfunction

// Requests that the data link layer of a port took from its egress FIFO, by requester, tag and
// address, with the cycle. At DL_Down these count as sent and every other queued request gets UR.
longint handed_over[NUM_PORTS][string];
bit handover_watched[NUM_PORTS];

function string request_key(tlp_hdr_t hdr);
  return $sformatf("%02h%02h tag %02h at %h", hdr_byte(hdr, 4), hdr_byte(hdr, 5), hdr_byte(hdr, 6),
                   hdr_addr(hdr));
endfunction

// Record every non-posted request that the data link layer of a port takes
task automatic watch_handover(int port);
  if (handover_watched[port]) return;
  handover_watched[port] = 1;
  fork
    begin
      automatic int watched = port;
      forever begin
        @(negedge apb_vif.clk);
        #0.3;
        if (phy[watched].vif.dl_tx_take === 1'b1) begin
          for (int j = 0; j < 4; j++) begin
            seg_t seg = phy[watched].vif.dl_tx[j];
            tlp_hdr_t hdr = seg.data[32+:$bits(tlp_hdr_t)];
            if (seg.valid === 1'b1 && seg.sop === 1'b1 && seg.dllp === 1'b0 &&
                tlp_class(hdr) == CLS_NP) begin
              handed_over[watched][request_key(hdr)] = cycle;
            end
          end
        end
      end
    end
  join_none
endtask

// Check the requests open toward a port at its DL_Down. One that its data link layer had taken
// counts as sent: it may end in success if the card had it, and otherwise stays open for its
// requester's completion timeout. Every other one must end in UR within 4,096 cycles.
function int check_flushed(int requester, int port, kus_tb_request taken[$], longint down_cycle,
                           string what);
  longint worst = 0;
  int ur_count = 0;
  int sent_count = 0;
  int card_count = 0;
  foreach (taken[i]) begin
    kus_tb_request req = taken[i];
    bit seen = node_saw(port, req);
    string key = request_key(req.hdr);
    bit sent = handed_over[port].exists(key) && handed_over[port][key] >= req.issue_cycle;
    if (sent) sent_count++;
    if (seen) card_count++;
    if (seen && !sent) begin
      kus_tb_log::error($sformatf("%s: request tag %0d of port %0d reached the card unseen by the probe",
                                  what, req.tag, requester));
    end
    if (req.done && req.status == CPL_UR) begin
      ur_count++;
      if (req.done_cycle - down_cycle > worst) worst = req.done_cycle - down_cycle;
      if (sent) begin
        kus_tb_log::error($sformatf("%s: request tag %0d of port %0d was sent and also answered UR",
                                    what, req.tag, requester));
      end
    end else if (req.done && !(req.status == CPL_SC && seen)) begin
      kus_tb_log::error($sformatf("%s: request tag %0d of port %0d ended with status %0d%s", what,
                                  req.tag, requester, req.status,
                                  seen ? "" : " though the card never had it"));
    end else if (!req.done && !sent) begin
      kus_tb_log::error($sformatf("%s: request tag %0d of port %0d queued for port %0d got no UR in 4,096 cycles",
                                  what, req.tag, requester, port));
    end
    if (!req.done) req.may_be_lost = 1;
  end
  kus_tb_log::info($sformatf("%s: %0d requests of port %0d open toward port %0d, %0d sent, %0d at the card, %0d UR",
                             what, taken.size(), requester, port, sent_count, card_count,
                             ur_count));
  $display("UR after DL_Down (%s, requester %0d) = %0d cycles, last of %0d (limit 4096)", what,
           requester, worst, ur_count);
  if (worst > 4096) kus_tb_log::error($sformatf("%s: UR %0d cycles after DL_Down", what, worst));
  return ur_count;
endfunction

// Host and peer requests to a port that cannot send are answered with UR, writes discarded
task automatic send_to_gone_port(int port, int peer, int count);
  for (int i = 0; i < count; i++) begin
    logic [63:0] addr = node[port].slice_base(0, 0) + 64'h8000 + 64'(512 * i);
    kus_tb_request req;
    while (!agent[0].queue_room()) wait_cycles(1);
    req = node[0].read_mem(addr, 8, port, 1);
    node[0].write_mem(addr + 64'h100, 8, port);
    if (peer > 0 && agent[peer].queue_room()) begin
      req = node[peer].read_mem(node[port].slice_base(peer, 0) + 64'h8000 + 64'(512 * i), 8, port,
                                1);
    end
    wait_cycles(40);
  end
endtask

// Every write for a port not delivered yet may be lost, and the card's memory starts afresh
function void drop_stale_writes(int port);
  bit stale[string];
  undelivered_writes(port, stale);
  foreach (stale[key]) e2e.mark_optional(key);
  kus_tb_log::info($sformatf("%0d writes for port %0d discarded or lost", stale.size(), port));
  forget_card(port);
endfunction

// Fresh traffic to a card from the host and a peer, in a slice nothing used before; nothing from
// before may reach it
task automatic fresh_traffic(int port, int peer);
  node[port].log_order = 1;
  for (int i = 0; i < 16; i++) begin
    logic [63:0] addr = node[port].slice_base(15, 0) + 64'(512 * i);
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(addr, 16, port);
    void'(node[0].read_mem(addr, 16, port));
  end
  wait_idle(20000);
  foreach (node[port].order_log[i]) begin
    kus_tb_rx rx = node[port].order_log[i];
    logic [63:0] addr = hdr_addr(rx.hdr);
    if (rx.is_msg() || rx.is_cpl()) continue;
    if (addr < node[port].slice_base(15, 0) || addr >= node[port].slice_base(15, 0) + SLICE) begin
      kus_tb_log::error($sformatf("card on port %0d received %s from before", port,
                                  rx.describe()));
    end
  end
  node[port].log_order = 0;
  node[port].order_log.delete();
  kus_tb_log::info($sformatf("port %0d carries fresh traffic", port));
endtask

// Pick a present downstream port other than the one under test
function int other_port(int port);
  int ports[$];
  present_ports(ports);
  foreach (ports[i]) if (ports[i] != port && (ports[i] - 1) / 4 != (port - 1) / 4) return ports[i];
  foreach (ports[i]) if (ports[i] != port) return ports[i];
  return 0;
endfunction

// The card of +port is pulled under host and peer traffic while the host keeps sending to it,
// then a new card is inserted. +contain=1 enables containment on presence loss.
task automatic test_surprise_port();
  int port;
  int peer;
  int contain;
  kus_tb_request host_taken[$];
  kus_tb_request peer_taken[$];
  longint down_cycle;
  logic [31:0] data;
  if (!$value$plusargs("port=%d", port)) port = 2;
  if (!$value$plusargs("contain=%d", contain)) contain = 0;
  bring_up_modes();
  watch_handover(port);
  peer = other_port(port);
  kus_tb_log::info($sformatf("surprise removal of port %0d (x%0d), peer port %0d, containment %s",
                             port, phy[port].lanes, peer, contain ? "on" : "off"));
  if (contain) apb.write(16'h00C0, 32'(1) << port);

  // Host and peer traffic to the port, the port slowed so that its queues fill
  phy[port].ready_pct = 30;
  node[port].log_order = 1;
  start_traffic(0, '{port, peer}, 50, 32, 0, 100);
  start_traffic(peer, '{0, port}, 40, 32, 0, 60);
  start_traffic(port, '{0, peer}, 30, 32, 0, 40);
  wait_cycles(4000);

  // Pull the card; the host keeps its generator on the other port and sends to the gone one
  node[0].gen_targets = '{peer};
  node[peer].gen_targets = '{0};
  node[port].gen_enable = 0;
  take_open_requests(0, port, host_taken);
  take_open_requests(peer, port, peer_taken);
  phy[port].vif.card_present = 1'b0;
  if (contain) sb.port_event(port, "contained");
  while (phy[port].vif.linkup === 1'b1) wait_cycles(1);
  down_cycle = cycle;
  kus_tb_log::info($sformatf("port %0d PL_LinkUp low at cycle %0d, %0d host and %0d peer requests open",
                             port, down_cycle, host_taken.size(), peer_taken.size()));
  foreach (node[port].outstanding[tag]) node[port].outstanding[tag].may_be_lost = 1;
  wait_cycles(100);
  send_to_gone_port(port, peer, 32);
  while (cycle < down_cycle + 4096) wait_cycles(1);
  void'(check_flushed(0, port, host_taken, down_cycle, "surprise removal"));
  void'(check_flushed(peer, port, peer_taken, down_cycle, "surprise removal"));

  // Status of the port
  apb.read(16'(16'h0400 + 16 * port), data);
  kus_tb_log::info($sformatf("PORT%0d_ERR_STATUS %08h", port, data));
  if (!contain && !data[9]) kus_tb_log::error($sformatf("SURPRISE_DOWN not set at port %0d", port));
  if (contain) begin
    apb.expect_read(16'h00CC, 32'(1) << port, "CONTAIN_STATUS");
    apb.expect_read(16'h00D0, 32'(2) << (2 * (port - 1)), "CONTAIN_REASON",
                    32'(3) << (2 * (port - 1)));
  end

  // Insert a new card, release containment, and traffic reaches only what was sent after
  drop_stale_writes(port);
  node[port].order_log.delete();
  phy[port].ready_pct = 100;
  wait_cycles(100);
  phy[port].vif.card_present = 1'b1;
  if (contain) begin
    wait_cycles(300);
    if (phy[port].vif.linkup === 1'b1) kus_tb_log::error($sformatf("port %0d trained while contained", port));
    apb.write(16'h00C8, 32'(1) << port);
    sb.port_event(port, "released");
    apb.expect_read(16'h00CC, 32'h0, "CONTAIN_STATUS after release");
  end
  wait_active('{port});
  wait_cycles(500);
  foreach (node[port].order_log[i]) begin
    if (!node[port].order_log[i].is_msg()) begin
      kus_tb_log::error($sformatf("new card on port %0d received %s from before", port,
                                  node[port].order_log[i].describe()));
    end
  end
  stop_traffic();
  fresh_traffic(port, peer);
  check_credits_shares();
endtask

// Contain a port by one trigger, check it, send to it, release it and use it again
task automatic contain_once(int port, int peer, string trigger, int reason);
  logic [31:0] data;
  kus_tb_request host_taken[$];
  longint down_cycle;
  int waited = 0;
  kus_tb_log::info($sformatf("port %0d: containment by %s", port, trigger));
  apb.write(16'h0044, 32'h0001_FE00);
  node[port].log_order = 1;
  start_traffic(0, '{port, peer}, 50, 32, 0, 60);
  start_traffic(peer, '{0}, 40, 32, 0, 60);
  phy[port].ready_pct = 30;
  wait_cycles(2000);
  node[0].gen_targets = '{peer};
  take_open_requests(0, port, host_taken);

  // Enable only the trigger under test, since a pulled card also drops its link
  case (trigger)
    "software": apb.write(16'h00C0, 32'h0);
    "presence": apb.write(16'h00C0, 32'(1) << port);
    default: apb.write(16'h00C0, 32'(1) << (16 + port));
  endcase
  case (trigger)
    "software": apb.write(16'h00C4, 32'(1) << port);
    "surprise_down": phy[port].card_enable = 0;
    "presence": phy[port].vif.card_present = 1'b0;
    "uncorrectable": begin
      // A write crossing a 4 KB boundary is malformed; it is sent outside the scoreboard
      kus_tlp tlp = node[port].new_tlp();
      tlp.fmt = FMT_3DW_D;
      tlp.tlp_type = TYPE_MEM;
      tlp.length = 2;
      tlp.address = HOST_MEM + 64'h0FFC;
      tlp.first_be = 4'hF;
      tlp.last_be = 4'hF;
      tlp.payload = '{32'h1, 32'h2};
      tlp.id = -1;
      agent[port].dl.tx_queue.push_back(tlp);
    end
    "acknak_range": begin
      // An Ack half the sequence space past the partner's last received TLP is out of range
      seq_t acked = agent[port].dl.next_rcv_seq - 1;
      agent[port].dl.inject_acknak(0, seq_t'(acked + 2048));
      link_error(port, "acknak_range");
    end
    default: kus_tb_log::error({"unknown containment trigger ", trigger});
  endcase
  sb.port_event(port, "contained");
  while (phy[port].vif.linkup === 1'b1 && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  down_cycle = cycle;
  if (phy[port].vif.linkup === 1'b1) kus_tb_log::error($sformatf("port %0d link still up", port));
  foreach (node[port].outstanding[tag]) node[port].outstanding[tag].may_be_lost = 1;
  send_to_gone_port(port, 0, 16);
  while (cycle < down_cycle + 4096) wait_cycles(1);
  void'(check_flushed(0, port, host_taken, down_cycle, trigger));

  // Registers of the containment
  apb.expect_read(16'h00CC, 32'(1) << port, {"CONTAIN_STATUS after ", trigger});
  apb.expect_read(16'h00D0, 32'(reason) << (2 * (port - 1)), {"CONTAIN_REASON after ", trigger},
                  32'(3) << (2 * (port - 1)));
  apb.read(16'h0040, data);
  if (!data[8+port]) kus_tb_log::error($sformatf("IRQ_STATUS %08h without CONTAIN_EVENT of port %0d", data, port));
  if (apb_vif.irq !== 1'b1) kus_tb_log::error("o_irq low with an enabled CONTAIN_EVENT");
  apb.write(16'h0040, 32'(1) << (8 + port));
  if (phy[port].vif.link_disable !== 1'b1) kus_tb_log::error("link not held disabled while contained");

  // Release and use the port again
  drop_stale_writes(port);
  node[port].order_log.delete();
  phy[port].ready_pct = 100;
  phy[port].card_enable = 1;
  phy[port].vif.card_present = 1'b1;
  stop_traffic();
  wait_cycles(200);
  apb.write(16'h00C8, 32'(1) << port);
  sb.port_event(port, "released");
  apb.expect_read(16'h00CC, 32'h0, "CONTAIN_STATUS after release");
  wait_active('{port});
  // Requests that reach routing before it sees the port up again are answered UR
  while (phy[port].vif.route_up !== 1'b1) wait_cycles(1);
  apb.write(16'(16'h0400 + 16 * port), 32'hFFFF_FFFF);
  fresh_traffic(port, peer);
endtask

// Containment of +port by every trigger the registers allow while a peer carries traffic
task automatic test_contain();
  int port;
  int peer;
  if (!$value$plusargs("port=%d", port)) port = 3;
  bring_up_modes();
  watch_handover(port);
  peer = other_port(port);
  contain_once(port, peer, "software", 0);
  contain_once(port, peer, "surprise_down", 1);
  contain_once(port, peer, "presence", 2);
  contain_once(port, peer, "uncorrectable", 3);
  contain_once(port, peer, "acknak_range", 3);
  check_credits_shares();
endtask

// DL_Down of the upstream port under traffic: everything in the switch is discarded without UR,
// every bridge returns to its reset values and the downstream links are sent hot reset
task automatic test_upstream_down();
  int ports[$];
  int downs[NUM_PORTS];
  bring_up_modes();
  present_ports(ports);
  start_all_traffic(0, 32);
  wait_cycles(4000);
  foreach (ports[i]) downs[ports[i]] = phy[ports[i]].link_ups;
  stop_traffic();

  // Every request and write in flight may be lost
  for (int p = 0; p < NUM_PORTS; p++) foreach (node[p].outstanding[tag]) node[p].outstanding[tag].may_be_lost = 1;
  foreach (e2e.expected_port[key]) if (e2e.delivered[key] == 0) e2e.mark_optional(key);
  phy[0].card_enable = 0;
  kus_tb_log::info("upstream link dropped under traffic");
  wait_cycles(400);
  phy[0].card_enable = 1;
  foreach (ports[i]) forget_card(ports[i]);
  forget_card(0);
  present_ports(ports);
  ports.push_front(0);
  wait_active(ports);
  for (int p = 0; p < NUM_PORTS; p++) node[p].outstanding.delete();

  // Downstream links went through hot reset, bridges are at reset values
  foreach (ports[i]) begin
    if (ports[i] != 0 && phy[ports[i]].link_ups == downs[ports[i]]) begin
      kus_tb_log::error($sformatf("port %0d link never went down for the hot reset", ports[i]));
    end
  end
  cfg_expect(B0_BUS, 0, 12'h018, 32'h0, 32'h00FF_FFFF, "bridge 0 buses after upstream DL_Down");
  cfg_expect(B0_BUS, 0, 12'h004, 32'h0, 32'h0000_0007, "bridge 0 Command after upstream DL_Down");
  program_bridge(0);
  foreach (ports[i]) begin
    if (ports[i] == 0) continue;
    cfg_expect(INT_BUS, ports[i] - 1, 12'h018, 32'h0, 32'h00FF_FFFF,
               $sformatf("bridge %0d buses after upstream DL_Down", ports[i]));
    program_bridge(ports[i]);
  end
  start_all_traffic(100, 32);
  wait_generated(200000);
  wait_idle(80000);
  check_credits_shares();
endtask
