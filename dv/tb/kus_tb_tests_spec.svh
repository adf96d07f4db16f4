// Top-level tests from the interface specification

localparam logic [15:0] SLOT_MRLSCE = 16'h0004;
localparam logic [15:0] STS_MRL = 16'h0024;

int spec_msi[NUM_PORTS];

// Compare the MSIs of every downstream bridge with those expected so far
task automatic spec_check_msis(string what);
  wait_cycles(200);
  for (int p = 1; p < NUM_PORTS; p++) begin
    int seen = msi_count(p);
    if (seen != spec_msi[p]) begin
      kus_tb_log::error($sformatf("%s: bridge %0d sent %0d MSIs, expected %0d", what, p, seen,
                                  spec_msi[p]));
      spec_msi[p] = seen;
    end
  end
endtask

// Close or reopen the one gate of a case that is not in Slot Control
task automatic spec_slot_gate(int port, kus_tb_slot_gate_e gate, bit open);
  case (gate)
    SLOT_GATE_MSI: set_msi_enable(port, open);
    SLOT_GATE_BME: cfg_write(INT_BUS, port - 1, 12'h004, open ? 32'h7 : 32'h3, 4'h3);
    SLOT_GATE_BME0: cfg_write(B0_BUS, 0, 12'h004, open ? 32'h7 : 32'h3, 4'h3);
    default: ;
  endcase
endtask

task automatic spec_wait_partner(int port, bit up, string what);
  int waited = 0;
  while ((agent[port].dl.state == REF_ACTIVE) != up) begin
    wait_cycles(1);
    waited++;
    if (waited > 20000) begin
      kus_tb_log::error($sformatf("port %0d: partner never went %s after %s", port,
                                  up ? "up" : "down", what));
      return;
    end
  end
endtask

// Wait until the switch has acknowledged every TLP of the host, because the model takes in a
// configuration write only at its Ack while it takes a slot pin at once
task automatic spec_host_acked();
  int waited = 0;
  while (agent[0].sent_tlps.size() > 0 && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
endtask

// Pulse the attention button or the power fault pin. Slot power and PERST# stay on throughout
// and for 200 cycles after, since the switch never removes power by itself.
task automatic spec_slot_pin(int port, bit fault, int unsigned pulse);
  int power_low = 0;
  int perst_low = 0;
  longint start = cycle;
  longint first_low = -1;
  if (fault) phy[port].vif.pwr_fault = 1'b1;
  else phy[port].vif.attn_btn = 1'b1;
  for (int n = 0; n < pulse + 200; n++) begin
    if (n == pulse) begin
      if (fault) phy[port].vif.pwr_fault = 1'b0;
      else phy[port].vif.attn_btn = 1'b0;
    end
    wait_cycles(1);
    if (phy[port].vif.pwr_en !== 1'b1) power_low++;
    if (phy[port].vif.perst_n !== 1'b1) perst_low++;
    if (first_low < 0 && (phy[port].vif.pwr_en !== 1'b1 || phy[port].vif.perst_n !== 1'b1)) begin
      first_low = cycle;
    end
  end
  if (power_low + perst_low > 0) begin
    kus_tb_log::error($sformatf({"port %0d: %s pin high in cycles %0d to %0d, then o_hp_pwr_en low ",
                                 "in %0d cycles and o_hp_perst_n low in %0d cycles from cycle %0d"},
                                port, fault ? "power fault" : "attention button", start + 1,
                                start + pulse, power_low, perst_low, first_low));
  end
endtask

// Check a status bit set, that a write of 0 leaves it, and that a write of 1 clears it
task automatic spec_status_rw1c(int port, logic [15:0] bits, string what);
  slot_expect(port, bits, bits, what);
  cfg_write(INT_BUS, port - 1, 12'h078, 32'h0, 4'hC);
  slot_expect(port, bits, bits, {what, " after a write of 0"});
  slot_clear(port, STS_EVENTS);
  slot_expect(port, STS_EVENTS, 16'h0, {what, " after a write of 1"});
endtask

// One slot event behind one closed gate, or with every gate open
task automatic spec_slot_case(int port, kus_tb_slot_case c);
  int dev = port - 1;
  bit open = (c.gate == SLOT_GATE_OPEN);
  string what = $sformatf("port %0d %s", port, c.describe());
  logic [15:0] enable;
  logic [15:0] status;
  logic [15:0] control;
  logic [31:0] link;
  kus_tb_log::info($sformatf("port %0d: %s", port, c.describe()));
  case (c.kind)
    SLOT_EV_BUTTON: begin
      enable = SLOT_ABPE;
      status = STS_ABP;
    end
    SLOT_EV_FAULT: begin
      enable = SLOT_PFDE;
      status = STS_PFD;
    end
    SLOT_EV_COMMAND: begin
      enable = SLOT_CCIE;
      status = STS_CC;
    end
    SLOT_EV_LINK: begin
      enable = SLOT_DLLSCE;
      status = STS_DLLSC;
    end
    default: begin
      enable = SLOT_PDCE;
      status = STS_PDC;
    end
  endcase
  control = ((c.gate == SLOT_GATE_EVENT) ? 16'h0 : enable) |
            ((c.gate == SLOT_GATE_HPIE) ? 16'h0 : SLOT_HPIE);

  // Arm with every status bit clear, so that arming raises nothing
  slot_clear(port, STS_EVENTS);
  cfg_write(INT_BUS, dev, 12'h078, {16'h0, (c.kind == SLOT_EV_COMMAND) ? 16'h0 : control}, 4'h3);
  wait_cycles(40);
  slot_clear(port, STS_EVENTS);
  slot_expect(port, STS_EVENTS, 16'h0, {what, ": events before the case"});
  spec_slot_gate(port, c.gate, 0);
  spec_host_acked();
  wait_cycles(c.gap);

  // Raise the event
  case (c.kind)
    SLOT_EV_BUTTON: spec_slot_pin(port, 0, c.pulse);
    SLOT_EV_FAULT: spec_slot_pin(port, 1, c.pulse);
    SLOT_EV_COMMAND: begin
      cfg_write(INT_BUS, dev, 12'h078, {16'h0, control}, 4'h3);
      wait_cycles(40);
    end
    SLOT_EV_LINK: begin
      cfg_read(INT_BUS, dev, 12'h070, link);
      cfg_write(INT_BUS, dev, 12'h070, (link & 32'hFF) | 32'h10, 4'h1);
      spec_wait_partner(port, 0, "Link Disable");
      if (phy[port].vif.link_disable !== 1'b1) begin
        kus_tb_log::error($sformatf("%s: o_pl_link_disable is %b", what, phy[port].vif.link_disable));
      end
    end
    default: begin
      phy[port].vif.card_present = 1'b0;
      spec_wait_partner(port, 0, "presence loss");
    end
  endcase
  if (open) spec_msi[port]++;
  spec_check_msis({what, ": event"});
  if (c.kind == SLOT_EV_PRESENCE) spec_status_rw1c(port, STS_PDC | STS_DLLSC, {what, ": card removed"});
  else spec_status_rw1c(port, status, what);

  // A link event ends with the link back up, a second event behind the same gate
  if (c.kind == SLOT_EV_LINK) begin
    cfg_write(INT_BUS, dev, 12'h070, link & 32'hEF, 4'h1);
    spec_wait_partner(port, 1, "Link Disable cleared");
    wait_cycles(40);
    if (open) spec_msi[port]++;
    spec_check_msis({what, ": link up"});
    spec_status_rw1c(port, STS_DLLSC, {what, ": link up"});
  end else if (c.kind == SLOT_EV_PRESENCE) begin
    phy[port].vif.card_present = 1'b1;
    wait_cycles(20);
    if (open) spec_msi[port]++;
    spec_check_msis({what, ": card inserted"});
    slot_expect(port, STS_PDC | STS_PDS, STS_PDC | STS_PDS, {what, ": card inserted"});
    slot_clear(port, STS_PDC);
    spec_wait_partner(port, 1, "card insertion");
    wait_cycles(40);
    spec_status_rw1c(port, STS_DLLSC, {what, ": link up after insertion"});
    forget_card(port);
  end

  // Reopen the gate with the condition false: nothing is sent
  spec_slot_gate(port, c.gate, 1);
  spec_check_msis({what, ": gate reopened"});
endtask

// Slot events of one port in a drawn order: with every gate for the events without link activity
// and, for the link events, the open gate, the event's own enable and one other (full), or one
// drawn gate for each event
task automatic spec_slot_port(int port, bit full);
  int dev = port - 1;
  kus_tb_slot_case cases[$];
  kus_tb_slot_case c;
  kus_tb_log::info($sformatf("port %0d: slot events and their gates, %s", port,
                             full ? "every gate" : "one drawn gate each"));

  // No MRL sensor: its enable, state and changed bits read 0 and ignore writes
  cfg_expect(INT_BUS, dev, 12'h074, 32'h0, 32'h4, $sformatf("bridge %0d MRL Sensor Present", port));
  cfg_write(INT_BUS, dev, 12'h078, {STS_MRL, SLOT_MRLSCE}, 4'hF);
  wait_cycles(40);
  cfg_expect(INT_BUS, dev, 12'h078, 32'h0, {STS_MRL, SLOT_MRLSCE},
             $sformatf("bridge %0d MRL bits of Slot Control and Slot Status", port));

  for (int k = 0; k < 5; k++) begin
    kus_tb_slot_event_e want_kind = kus_tb_slot_event_e'(k);
    bit linked = (want_kind == SLOT_EV_LINK || want_kind == SLOT_EV_PRESENCE);
    if (!full) begin
      c = new();
      if (!c.randomize() with {kind == want_kind;}) kus_tb_log::error("slot case could not be randomized");
      cases.push_back(c);
      continue;
    end
    for (int g = 0; g < 6; g++) begin
      kus_tb_slot_gate_e want_gate = kus_tb_slot_gate_e'(g);
      if (linked && g > 2) continue;
      c = new();
      if (linked && g == 2) begin
        if (!c.randomize() with {
              kind == want_kind;
              gate inside {SLOT_GATE_HPIE, SLOT_GATE_MSI, SLOT_GATE_BME, SLOT_GATE_BME0};
            }) begin
          kus_tb_log::error("slot case could not be randomized");
        end
      end else if (!c.randomize() with {
                     kind == want_kind;
                     gate == want_gate;
                   }) begin
        kus_tb_log::error("slot case could not be randomized");
      end
      cases.push_back(c);
    end
  end
  cases.shuffle();
  foreach (cases[i]) spec_slot_case(port, cases[i]);

  // Two events in one cycle: both bits, one MSI, and none while one bit is left
  cfg_write(INT_BUS, dev, 12'h078, {16'h0, SLOT_ABPE | SLOT_PFDE | SLOT_HPIE}, 4'h3);
  wait_cycles(40);
  slot_clear(port, STS_EVENTS);
  spec_host_acked();
  phy[port].vif.attn_btn = 1'b1;
  phy[port].vif.pwr_fault = 1'b1;
  wait_cycles(4);
  phy[port].vif.attn_btn = 1'b0;
  phy[port].vif.pwr_fault = 1'b0;
  spec_msi[port]++;
  spec_check_msis($sformatf("port %0d: button and power fault in one cycle", port));
  slot_expect(port, STS_ABP | STS_PFD, STS_ABP | STS_PFD, "button and power fault in one cycle");
  slot_clear(port, STS_ABP);
  spec_check_msis($sformatf("port %0d: one of two events cleared", port));
  slot_clear(port, STS_PFD);
  spec_host_acked();
  spec_slot_pin(port, 0, 2);
  spec_msi[port]++;
  spec_check_msis($sformatf("port %0d: button after both cleared", port));
  if (phy[port].vif.pwr_en !== 1'b1) begin
    kus_tb_log::error($sformatf("port %0d: slot power removed by a power fault", port));
  end

  // Leave the slot quiet
  cfg_write(INT_BUS, dev, 12'h078, 32'h0, 4'h3);
  wait_cycles(40);
  slot_clear(port, STS_EVENTS);
endtask

// Each slot event of every downstream port raises its MSI only with every gate open: its enable,
// Hot-Plug Interrupt Enable, MSI Enable and Bus Master Enable of the bridge and of bridge 0. One
// port, +port or drawn, takes every gate, and the others one drawn gate for each event.
task automatic test_spec_slot_gates();
  int ports[$];
  int full_port;
  bring_up_modes();
  node[0].log_order = 1;
  present_ports(ports);
  if (!$value$plusargs("port=%d", full_port)) full_port = ports[$urandom_range(ports.size() - 1)];
  foreach (ports[i]) spec_slot_port(ports[i], ports[i] == full_port);
  wait_idle(40000);
  spec_check_msis("end of test");
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (spec_msi[p] > 0) kus_tb_log::info($sformatf("bridge %0d: %0d MSIs", p, spec_msi[p]));
  end
  host_write_read(ports[0], 16, 4);
  check_credits_shares();
endtask

// Posted write of one DW to the host with a chosen Requester ID, which ACS may discard
function void spec_write(int src, logic [63:0] addr, logic [15:0] requester, bit may_block);
  kus_tlp tlp = node[src].new_tlp();
  byte unsigned bytes[$];
  string key;
  tlp.fmt = (addr[63:32] != 0) ? FMT_4DW_D : FMT_3DW_D;
  tlp.tlp_type = TYPE_MEM;
  tlp.length = 1;
  tlp.address = addr;
  tlp.first_be = 4'hF;
  tlp.requester_id = requester;
  tlp.payload.push_back($urandom);
  kus_tb_env::tlp_bytes(tlp, bytes);
  key = kus_tb_e2e::key_of(tlp.header(), bytes);
  e2e.expect_write(key, 0);
  if (may_block) e2e.mark_optional(key);
  node[src].send(tlp);
endfunction

// Writes of port a to the host queue behind the host's posted credits while Source Validation is
// turned on, or while the port's bus moves away from their Requester ID. The writes sent before
// the rewrite still pass, and every write sent after the host received the configuration write's
// completion is discarded as an ACS violation. No write is sent while the rewrite is in progress,
// because the model lets only TLPs acknowledged after the configuration write take the new value.
task automatic spec_sv_rewrite(int a, bit bus_change);
  int new_bus = SUB_BUS - 1;
  int count = 32;
  logic [15:0] requester = bus_change ? ep_id(a) : ep_id(other_port(a));
  logic [63:0] addrs[$];
  longint sent[$];
  longint done_cycle = -1;
  int first_blocked = -1;
  int last_passed = -1;
  int late_passed = 0;
  int gap = $urandom_range(4, 24);
  int accepted;
  int seen_before;
  string what = bus_change ? "bus number rewrite" : "ACS Control rewrite";
  kus_tb_log::info($sformatf("port %0d: %s with writes queued, requester %04h, one write every %0d cycles",
                             a, what, requester, gap));
  if (bus_change && en_acs) acs_control(a, ACS_SV);
  wait_idle();
  node[0].order_log.delete();
  agent[0].dl.hold_release[CLS_P] = 1;
  accepted = agent[a].accepted;
  seen_before = node[0].writes_seen;
  for (int i = 0; i < count; i++) begin
    logic [63:0] addr = node[0].slice_base(a, 0) + 64'h8000 + 64'(64 * i);

    // Rewrite once the first half is acknowledged and queued behind the host's credits
    if (i == count / 2) begin
      int waited = 0;
      while (agent[a].accepted - accepted < count / 2 && waited < 5000) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles(50);
      kus_tb_log::info($sformatf("%s with %0d of the first %0d writes still in the switch", what,
                                 count / 2 - (node[0].writes_seen - seen_before), count / 2));
      if (node[0].writes_seen - seen_before >= count / 2) begin
        kus_tb_log::error($sformatf("%s: no write queued in the switch at the rewrite", what));
      end
      if (bus_change) cfg_write(INT_BUS, a - 1, 12'h018, {8'h0, 8'(new_bus), 8'(new_bus), 8'(INT_BUS)});
      else acs_control(a, ACS_SV);
      done_cycle = cycle;
      kus_tb_log::info($sformatf("%s completed at the host in cycle %0d", what, done_cycle));
      wait_cycles(50);
    end
    while (!agent[a].queue_room()) wait_cycles(1);
    spec_write(a, addr, requester, en_acs);
    addrs.push_back(addr);
    sent.push_back(cycle);
    wait_cycles(gap);
  end
  wait_cycles(500);
  agent[0].dl.hold_release[CLS_P] = 0;
  wait_idle();

  // Sort the writes into passed and discarded, in the order port a sent them
  foreach (addrs[i]) begin
    bit passed = 0;
    foreach (node[0].order_log[k]) begin
      if (node[0].order_log[k].is_mem_write() && hdr_addr(node[0].order_log[k].hdr) == addrs[i]) passed = 1;
    end
    if (passed) begin
      last_passed = i;
      if (sent[i] > done_cycle) late_passed++;
    end else if (first_blocked < 0) begin
      first_blocked = i;
    end
  end
  kus_tb_log::info($sformatf("%s: %0d writes, passed up to %0d, first discarded %0d", what, count,
                             last_passed, first_blocked));
  if (!en_acs) begin
    if (first_blocked >= 0) begin
      kus_tb_log::error($sformatf("%s without ACS: write %0d did not reach the host", what,
                                  first_blocked));
    end
    expect_acs_violation(a, 0, what);
  end else begin
    if (last_passed < 0) kus_tb_log::error($sformatf("%s: no write passed before it", what));
    if (first_blocked < 0) kus_tb_log::error($sformatf("%s: no write was discarded after it", what));
    if (first_blocked >= 0 && last_passed > first_blocked) begin
      kus_tb_log::error($sformatf("%s: write %0d passed after write %0d was discarded", what,
                                  last_passed, first_blocked));
    end
    if (late_passed > 0) begin
      kus_tb_log::error($sformatf("%s: %0d writes sent after its completion reached the host passed",
                                  what, late_passed));
    end
    expect_acs_violation(a, 1, what);
  end

  // Restore the port
  if (bus_change) cfg_write(INT_BUS, a - 1, 12'h018, {8'h0, 8'(ep_bus(a)), 8'(ep_bus(a)), 8'(INT_BUS)});
  if (en_acs) acs_control(a, 16'h0);
endtask

// Source Validation against rewrites of ACS Control and of bus numbers with matching writes
// queued. The minimum build has no ACS, so every write passes.
task automatic test_spec_acs_rewrite();
  int a;
  agent[0].dl.adv_hdr[CLS_P] = 8;
  bring_up_modes();
  if (!$value$plusargs("port=%d", a)) a = 1;
  node[0].log_order = 1;
  spec_sv_rewrite(a, 0);
  spec_sv_rewrite(a, 1);
  host_write_read(a, 16, 4);
  check_credits_shares();
endtask

// Posted write of one DW framed for a receive stream, known to no requester
function kus_dl_pkt spec_junk_frame(int src, logic [63:0] addr);
  kus_tlp tlp = node[src].new_tlp();
  kus_dl_pkt pkt = new();
  tlp.fmt = (addr[63:32] != 0) ? FMT_4DW_D : FMT_3DW_D;
  tlp.tlp_type = TYPE_MEM;
  tlp.length = 1;
  tlp.address = addr;
  tlp.first_be = 4'hF;
  tlp.payload.push_back(32'hDEAD_0000 | 32'(src));
  pkt.data = tlp.link_frame(0);
  return pkt;
endfunction

// Global reset in mid-traffic. In every cycle of the reset each present receive stream carries a
// frame and an APB write to FC_UPDATE_PERIOD waits in its access phase; none of them is taken. A
// write to L1_IDLE set up in the last cycle of the reset completes in the first cycle after it.
task automatic test_spec_reset_rx();
  int ports[$];
  int reset_cycles;
  kus_dl_pkt junk[NUM_PORTS];
  logic [31:0] data;
  int l1_idle = $urandom_range(1000, 5000);
  if (!$value$plusargs("hold=%d", reset_cycles)) reset_cycles = 16;
  bring_up_modes();
  present_ports(ports);
  ports.push_front(0);
  foreach (ports[i]) begin
    int p = ports[i];
    junk[p] = spec_junk_frame(p, (p == 0) ? node[ports[1]].slice_base(0, 0) + 64'h9000 :
                                            node[0].slice_base(p, 0) + 64'h9000);
  end
  start_traffic(0, '{ports[1], ports[$]}, 40, 32, 0);
  start_traffic(ports[1], '{0, ports[$]}, 40, 32, 0);
  start_traffic(ports[$], '{0, ports[1]}, 40, 32, 0);
  wait_cycles($urandom_range(1500, 3000));

  // Reset with frames on the receive streams and a write in its access phase
  kus_tb_log::info($sformatf("global reset of %0d cycles with frames on ports %p", reset_cycles, ports));
  wait_cycles(1);
  apb_vif.rst_n = 1'b0;
  apb_vif.psel = 1'b1;
  apb_vif.penable = 1'b0;
  apb_vif.pwrite = 1'b1;
  apb_vif.paddr = 16'h002C;
  apb_vif.pwdata = 32'd7;
  apb_vif.pstrb = 4'hF;
  for (int n = 0; n < reset_cycles; n++) begin
    foreach (ports[i]) begin
      seg_t segs[$];
      pkt_to_segs(junk[ports[i]], segs);
      for (int j = 0; j < 4; j++) phy[ports[i]].vif.rx[j] = (j < segs.size()) ? segs[j] : '0;
    end
    if (n == 1) apb_vif.penable = 1'b1;

    // Set up the write to L1_IDLE in the last cycle
    if (n == reset_cycles - 1) begin
      apb_vif.penable = 1'b0;
      apb_vif.paddr = 16'h0030;
      apb_vif.pwdata = 32'(l1_idle);
    end
    wait_cycles(1);
    check_in_reset();
  end
  apb_vif.rst_n = 1'b1;
  foreach (ports[i]) for (int j = 0; j < 4; j++) phy[ports[i]].vif.rx[j] = '0;
  apb_vif.penable = 1'b1;
  #0.1;
  if (apb_vif.pready !== 1'b1) begin
    kus_tb_log::error($sformatf("APB write in the first cycle after the global reset: PREADY %b",
                                apb_vif.pready));
  end
  wait_cycles(1);
  apb_vif.psel = 1'b0;
  apb_vif.penable = 1'b0;
  apb_vif.pwrite = 1'b0;
  stop_traffic();
  apb.expect_read(16'h0030, 32'(l1_idle), "L1_IDLE written in the first cycle after the reset");
  apb.expect_read(16'h002C, 32'd60, "FC_UPDATE_PERIOD after a write held through the reset");

  // Everything in flight is gone, and the data written before the reset may or may not have landed
  for (int p = 0; p < NUM_PORTS; p++) begin
    foreach (node[p].outstanding[tag]) node[p].outstanding[tag].may_be_lost = 1;
  end
  foreach (e2e.expected_port[key]) e2e.mark_optional(key);
  wait_cycles(4);
  for (int p = 0; p < NUM_PORTS; p++) begin
    node[p].outstanding.delete();
    forget_card(p);
  end
  present_ports(ports);
  ports.push_front(0);
  wait_active(ports);
  program_bridge(0);
  foreach (ports[i]) if (ports[i] != 0) program_bridge(ports[i]);
  record_shares();

  // The switch carries traffic again, and no frame of the reset reaches a port
  start_traffic(0, '{ports[1], ports[$]}, 40, 32, 100);
  start_traffic(ports[1], '{0, ports[$]}, 40, 32, 100);
  start_traffic(ports[$], '{0, ports[1]}, 40, 32, 100);
  wait_generated(200000);
  wait_idle();
  check_credits_idle();
endtask

// Retrain Link of one port to its own speed and width, measured from the cycle the PHY pulses
// i_pl_recovered to the cycle o_pl_retrain is seen low
task automatic spec_retrain_port(int port);
  logic [31:0] link_ctl;
  longint rise = -1;
  longint pulse = -1;
  longint fall = -1;
  int ups = phy[port].link_ups;
  int retrains = phy[port].retrains;
  phy[port].next_lanes = phy[port].lanes;
  phy[port].next_speed = phy[port].speed;
  cfg_read(INT_BUS, port - 1, 12'h070, link_ctl);
  fork
    begin
      longint start = cycle;
      while (phy[port].vif.retrain !== 1'b1 && cycle < start + 3000) wait_cycles(1);
      rise = cycle;
      while (cycle < rise + 4000) begin
        if (phy[port].vif.recovered === 1'b1 && pulse < 0) pulse = cycle;
        if (phy[port].vif.retrain !== 1'b1) break;
        wait_cycles(1);
      end
      fall = cycle;
    end
  join_none
  cfg_write(INT_BUS, port - 1, 12'h070, (link_ctl & 32'h0000_FFDF) | 32'h20);
  while (fall < 0) wait_cycles(1);
  kus_tb_log::info($sformatf("port %0d: retrain request from cycle %0d, i_pl_recovered at %0d, request low at %0d",
                             port, rise, pulse, fall));
  if (pulse < 0 || rise == fall) begin
    kus_tb_log::error($sformatf("port %0d: Retrain Link did not raise and end the retrain request", port));
  end else if (fall - pulse > 1) begin
    kus_tb_log::error($sformatf("port %0d: o_pl_retrain still high %0d cycles after i_pl_recovered",
                                port, fall - pulse - 1));
  end
  if (phy[port].link_ups != ups || phy[port].vif.linkup !== 1'b1) begin
    kus_tb_log::error($sformatf("port %0d: PL_LinkUp dropped during the retrain", port));
  end
  if (phy[port].retrains != retrains + 1) begin
    kus_tb_log::error($sformatf("port %0d: %0d retrains for one request", port,
                                phy[port].retrains - retrains));
  end
  cfg_expect(INT_BUS, port - 1, 12'h070, 32'h0, 32'h0800_0000,
             $sformatf("bridge %0d Link Training after the retrain", port));
endtask

// Retrain Link to the same speed and width on every present downstream port under traffic: the
// request ends within one cycle of the PHY's return to L0, with PL_LinkUp held throughout
task automatic test_spec_retrain_exact();
  int ports[$];
  bring_up_modes();
  present_ports(ports);
  start_traffic(0, ports, 30, 16, 0, 50);
  foreach (ports[i]) start_traffic(ports[i], '{0}, 30, 16, 0, 30);
  wait_cycles(500);
  foreach (ports[i]) begin
    spec_retrain_port(ports[i]);
    wait_cycles($urandom_range(50, 300));
  end
  stop_traffic();
  wait_idle();
  check_credits_idle();
endtask

// Stack reset alone in mid-traffic in the modes of +modes: stack +stack takes its own mode again
// while the other stack and the host carry traffic. While it is in reset no transmit segment of
// its ports is valid and a frame on each of their receive streams is not taken. An APB read and
// a host read to one of its ports fall in the first cycle after the reset, and no port of the
// other stack leaves DL_Active.
task automatic test_spec_reset_stack();
  localparam int RESET_CYCLES = 16;
  int stack;
  int mine[$];
  int others[$];
  int victim;
  int low_cycles = 0;
  int other_down = 0;
  int first_id = -1;
  bif_e mode;
  logic [15:0] ctrl;
  logic [31:0] data;
  longint apply_cycle;
  longint end_cycle;
  kus_dl_pkt junk[NUM_PORTS];
  kus_tb_request first_read;
  int watched[$];
  if (!$value$plusargs("stack=%d", stack)) stack = 1;
  ctrl = (stack == 1) ? 16'h0120 : 16'h0140;
  bring_up_modes();
  stack_ports(stack, mine);
  stack_ports(3 - stack, others);
  victim = mine[$urandom_range(mine.size() - 1)];
  apb.read(ctrl + 16'h4, data);
  mode = bif_e'(data[5:4]);
  kus_tb_log::info($sformatf("stack %0d (%s, ports %p) reset with traffic on ports %p", stack,
                             mode.name(), mine, others));
  foreach (mine[i]) junk[mine[i]] = spec_junk_frame(mine[i], node[0].slice_base(mine[i], 0) + 64'h9000);
  watched = others;
  watched.push_front(0);

  // Traffic between the host and every port of both stacks
  start_traffic(0, {mine, others}, 40, 32, 0, 80);
  foreach (mine[i]) start_traffic(mine[i], '{0}, 40, 32, 0, 40);
  foreach (others[i]) start_traffic(others[i], '{0}, 40, 32, 0, 40);
  wait_cycles($urandom_range(1500, 3000));

  // Apply the stack's mode again. Traffic to and from its ports may now vanish or end in UR.
  node[0].gen_targets = others;
  foreach (mine[i]) node[mine[i]].gen_enable = 0;
  release_expectations(mine);
  measure_start(watched);
  apb.write(ctrl, 32'(mode));
  apply_cycle = cycle;
  apb.write(ctrl, 32'h0000_0100 | 32'(mode));
  sb.bif_event(stack, int'(mode));
  while (phy[mine[0]].vif.phy_rst_n !== 1'b0) begin
    wait_cycles(1);
    if (!all_active(watched)) other_down++;
    if (cycle - apply_cycle > 20000) begin
      kus_tb_log::error($sformatf("stack %0d never entered reset after the apply", stack));
      return;
    end
  end
  kus_tb_log::info($sformatf("stack %0d in reset %0d cycles after the apply", stack,
                             cycle - apply_cycle));

  // Every cycle of the reset: nothing sent, a frame offered on every receive stream
  node[0].gen_enable = 0;
  while (phy[mine[0]].vif.phy_rst_n === 1'b0) begin
    low_cycles++;
    foreach (mine[i]) begin
      seg_t segs[$];
      for (int j = 0; j < phy[mine[i]].vif.slot_segs; j++) begin
        if (phy[mine[i]].vif.tx[j].valid !== 1'b0) begin
          kus_tb_log::error($sformatf("port %0d: transmit segment %0d valid in the stack reset", mine[i], j));
        end
      end
      pkt_to_segs(junk[mine[i]], segs);
      for (int j = 0; j < 4; j++) phy[mine[i]].vif.rx[j] = (j < segs.size()) ? segs[j] : '0;
    end

    // Set up an APB read and a host read so that both meet the first cycle after the reset
    if (low_cycles == RESET_CYCLES) begin
      apb_vif.psel = 1'b1;
      apb_vif.penable = 1'b0;
      apb_vif.pwrite = 1'b0;
      apb_vif.paddr = 16'h0000;
      first_read = node[0].read_mem(node[victim].slice_base(0, 0), 1, victim, 1);
      if (first_read != null) first_id = agent[0].next_id - 1;
    end
    wait_cycles(1);
    if (!all_active(watched)) other_down++;
    if (low_cycles > 4 * RESET_CYCLES) begin
      kus_tb_log::error($sformatf("stack %0d still in reset after %0d cycles", stack, low_cycles));
      break;
    end
  end
  end_cycle = cycle;

  // First cycle after the reset: the APB access phase, and the host read on port 0's stream
  apb_vif.penable = 1'b1;
  #0.1;
  if (apb_vif.psel !== 1'b1 || apb_vif.pready !== 1'b1 || apb_vif.prdata !== 32'h4B55_0100) begin
    kus_tb_log::error($sformatf("APB read in the first cycle after the stack reset: PSEL %b PREADY %b, ID %08h",
                                apb_vif.psel, apb_vif.pready, apb_vif.prdata));
  end
  wait_cycles(1);
  apb_vif.psel = 1'b0;
  apb_vif.penable = 1'b0;
  if (first_read == null || !agent[0].start_cycle.exists(first_id) ||
      agent[0].start_cycle[first_id] != end_cycle) begin
    kus_tb_log::error($sformatf("the host read to port %0d did not start in cycle %0d, the first after the reset",
                                victim, end_cycle));
  end
  kus_tb_log::info($sformatf("stack %0d held in reset for %0d cycles", stack, low_cycles));
  if (low_cycles != RESET_CYCLES) begin
    kus_tb_log::error($sformatf("stack %0d held in reset for %0d cycles, the specification gives %0d",
                                stack, low_cycles, RESET_CYCLES));
  end

  // The other stack and the host kept their links and their traffic
  node[0].gen_enable = 1;
  wait_cycles(200);
  void'(measure_stop(watched));
  foreach (watched[i]) begin
    kus_tb_log::info($sformatf("port %0d: %0d bytes sent from the apply to 200 cycles after the reset",
                               watched[i], phy[watched[i]].tx_bytes));
    if (phy[watched[i]].tx_bytes == 0) begin
      kus_tb_log::error($sformatf("port %0d carried no traffic during the stack %0d reset",
                                  watched[i], stack));
    end
  end
  if (other_down != 0) begin
    kus_tb_log::error($sformatf("port 0 or a port of the other stack left DL_Active in %0d cycles of the stack %0d reset",
                                other_down, stack));
  end

  // The stack trains again, its bridges from reset values, and takes traffic
  apb_wait_bit(ctrl + 16'h4, 0, 1'b0, 20000, $sformatf("stack %0d BUSY", stack));
  wait_active(mine);
  stop_traffic();
  foreach (mine[i]) begin
    program_bridge(mine[i]);
    for (int c = 0; c < NUM_CLS; c++) begin
      share_hdr[mine[i]][c] = init_hdr[mine[i]][c];
      share_data[mine[i]][c] = init_data[mine[i]][c];
    end
  end
  wait_idle(80000);

  // Writes of the stack's cards and to them may or may not have landed, so their memories and
  // their slices of the host's memory start afresh
  foreach (mine[i]) begin
    logic [63:0] stale[$];
    logic [63:0] base = node[0].slice_base(mine[i], 0);
    forget_card(mine[i]);
    foreach (node[0].mem[addr]) if (addr >= base && addr < base + MEM_SPAN) stale.push_back(addr);
    foreach (stale[k]) node[0].mem.delete(stale[k]);
  end
  foreach (mine[i]) host_write_read(mine[i], 16, 4);
  start_traffic(0, {mine, others}, 40, 32, 150);
  start_traffic(victim, '{0, others[0]}, 40, 32, 150);
  wait_generated(200000);
  wait_idle(80000);
  check_credits_shares();
endtask

task automatic run_test_spec(string name);
  case (name)
    "spec_slot_gates": test_spec_slot_gates();
    "spec_acs_rewrite": test_spec_acs_rewrite();
    "spec_reset_rx": test_spec_reset_rx();
    "spec_retrain_exact": test_spec_retrain_exact();
    "spec_reset_stack": test_spec_reset_stack();
    default: kus_tb_log::error({"unknown test ", name});
  endcase
endtask
