// Testbench environment and tests

class kus_tb_env;
  virtual kus_tb_apb_if apb_vif;
  kus_tb_apb apb;
  kus_tb_phy phy[NUM_PORTS];
  kus_tb_agent agent[NUM_PORTS];
  kus_tb_node node[NUM_PORTS];
  kus_tb_e2e e2e;
  kus_switch_model model;
  kus_scoreboard sb;
  longint cycle;
  bit en_acs;
  bit en_aspm_l1;
  bit en_cut_through;
  string test_name;
  int seed;
  longint watchdog;
  longint lat_start[string];
  int lat_samples[$];
  bit lat_enable;
  int events;
  bit verbose;
  longint init_hdr[NUM_PORTS][NUM_CLS];
  longint init_data[NUM_PORTS][NUM_CLS];

  // Model inputs held while a configuration change waits for the TLPs sent before it
  longint change_cycle;
  held_input_t held[$];

  // Cover points and the state their monitors keep between cycles
  kus_tb_cov cov;
  int cov_replay_starts[NUM_PORTS];
  int cov_naks_sent[NUM_PORTS];
  ref_state_e cov_state[NUM_PORTS];
  bit cov_exhausted[NUM_PORTS][2][NUM_CLS][2];
  longint partner_init[NUM_PORTS][NUM_CLS][2];
  logic cov_pins[NUM_PORTS][8];
  logic cov_rst_n[3];
  bit stack_in_reset[3];

  function new(virtual kus_tb_apb_if apb_vif, virtual kus_tb_link_if link_vif[NUM_PORTS],
               bit en_acs, bit en_aspm_l1, bit en_cut_through);
    this.apb_vif = apb_vif;
    this.en_acs = en_acs;
    this.en_aspm_l1 = en_aspm_l1;
    this.en_cut_through = en_cut_through;
    apb = new(apb_vif);
    e2e = new();
    model = new(en_acs, en_cut_through, en_aspm_l1);
    sb = new(model);
    cycle = 0;
    change_cycle = -1;
    events = 0;
    lat_enable = 0;
    cov = new();
    for (int p = 0; p < NUM_PORTS; p++) begin
      phy[p] = new(p, link_vif[p]);
      agent[p] = new(p, this, phy[p]);
      node[p] = new(p, this);
      phy[p].user = agent[p];
      agent[p].node = node[p];
      node[p].agent = agent[p];
    end
  endfunction

  // Hooks toward the reference model and scoreboard
  static function void tlp_bytes(kus_tlp tlp, ref byte unsigned bytes[$]);
    bytes.delete();
    foreach (tlp.payload[n]) for (int k = 0; k < 4; k++) bytes.push_back(tlp.payload[n][8*k+:8]);
  endfunction

  // A TLP the switch acknowledged, first sent to the PHY in cycle pulled
  function void observe_ingress(int port, kus_tlp tlp, longint pulled);
    byte unsigned bytes[$];
    if (change_cycle >= 0 && pulled >= change_cycle) begin
      held.push_back('{kind: HELD_INGRESS, port: port, tlp: tlp, what: ""});
      return;
    end
    tlp_bytes(tlp, bytes);
    cov.sample_tlp(port, port_mode(port), tlp.header(), 0);
    sb.observe_ingress(port, tlp.header(), bytes, tlp.td, tlp.ecrc);
  endfunction

  // Mark a configuration change that the switch has just taken. The model learns of a TLP at its
  // Ack, which the switch may send up to the AckNak latency after it took the TLP, and after it
  // answered it. TLPs sent before the change therefore go to the model first, and port events
  // and TLPs sent after it wait for the change.
  function void start_change();
    change_cycle = cycle;
  endfunction

  // Wait until every TLP sent to the PHY before the change is acknowledged or lost
  task automatic wait_change_ingress(int limit = 4000);
    int waited = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (agent[p].unacked_before(change_cycle)) begin
        wait_cycles(1);
        waited++;
        if (waited > limit) begin
          kus_tb_log::error($sformatf("port %0d: TLPs sent before the change at cycle %0d not acknowledged within %0d cycles",
                                      p, change_cycle, limit));
          return;
        end
      end
    end
  endtask

  // The model has the change: pass it what waited, in order
  function void end_change();
    change_cycle = -1;
    while (held.size() > 0) begin
      held_input_t input_item = held.pop_front();
      case (input_item.kind)
        HELD_INGRESS: observe_ingress(input_item.port, input_item.tlp, 0);
        HELD_UNCERTAIN: lost_in_flight(input_item.port, input_item.tlp, 0);
        default: sb.port_event(input_item.port, input_item.what);
      endcase
    end
  endfunction

  // Bifurcation of the port's stack, 0 for x16, 1 for x8 and 2 for x4
  function int port_mode(int port);
    case (phy[port].vif.slot_segs)
      3'd4: return 0;
      3'd2: return 1;
      default: return 2;
    endcase
  endfunction

  function void observe_egress(kus_tb_rx rx);
    string key;
    cov.sample_tlp(rx.port, port_mode(rx.port), rx.hdr, 1);
    sb.observe_egress(rx.port, rx.hdr, rx.payload, rx.td, rx.digest);
    if (lat_enable) begin
      key = $sformatf("%032h", rx.hdr);
      if (lat_start.exists(key)) begin
        lat_samples.push_back(int'(rx.first_cycle - lat_start[key]));
        lat_start.delete(key);
      end
    end
  endfunction

  function void port_event(int port, string what);
    events++;
    kus_tb_log::info($sformatf("port %0d: partner data link %s", port, what));
    if (change_cycle >= 0) held.push_back('{kind: HELD_PORT_EVENT, port: port, tlp: null, what: what});
    else sb.port_event(port, what);

    // Record the credits the switch offers at InitFC, before the first TLP consumes any
    if (what == "up") begin
      for (int c = 0; c < NUM_CLS; c++) begin
        init_hdr[port][c] = agent[port].dl.limit[c].hdr - agent[port].dl.consumed[c].hdr;
        init_data[port][c] = agent[port].dl.limit[c].data - agent[port].dl.consumed[c].data;
        partner_init[port][c][0] = agent[port].dl.advertised[c].hdr - agent[port].dl.received[c].hdr;
        partner_init[port][c][1] = agent[port].dl.advertised[c].data - agent[port].dl.received[c].data;
      end
    end
  endfunction

  // An error that only the link of a port sees, so that the model predicts its error message
  function void link_error(int port, string kind);
    case (kind)
      "lcrc", "bad_dllp", "replay_timeout", "replay_rollover": sb.link_error(port, 0);
      "malformed", "overflow", "acknak_range", "surprise_down": sb.link_error(port, 1);
      default: kus_tb_log::error({"unknown link error ", kind});
    endcase
  endfunction

  // A TLP whose fate is unknown after its link went down
  function void lost_in_flight(int port, kus_tlp tlp, longint pulled);
    tlp_hdr_t hdr = tlp.header();
    int requester;
    byte unsigned payload[$];
    if (change_cycle >= 0 && pulled >= change_cycle) begin
      held.push_back('{kind: HELD_UNCERTAIN, port: port, tlp: tlp, what: ""});
      return;
    end
    tlp_bytes(tlp, payload);
    sb.observe_uncertain_ingress(port, hdr, payload, tlp.td, tlp.ecrc);
    if (tlp.cls() == CLS_P && tlp.tlp_type == TYPE_MEM) begin
      byte unsigned bytes[$];
      foreach (tlp.payload[n]) for (int k = 0; k < 4; k++) bytes.push_back(tlp.payload[n][8*k+:8]);
      e2e.mark_optional(kus_tb_e2e::key_of(hdr, bytes));
    end else if (tlp.cls() == CLS_NP) begin
      if (node[port].outstanding.exists(tlp.tag)) node[port].outstanding[tlp.tag].may_be_lost = 1;
    end else if (tlp.cls() == CLS_CPL) begin
      requester = (tlp.requester_id == 0) ? 0 : int'(tlp.requester_id[15:8]) - INT_BUS;
      if (requester >= 0 && requester < NUM_PORTS && node[requester].outstanding.exists(tlp.tag)) begin
        node[requester].outstanding[tlp.tag].may_be_lost = 1;
      end
    end
  endfunction

  // Clock loop: partners tick, PHYs drive at the falling edge and sample before the rising edge
  task automatic clock_loop();
    forever begin
      @(negedge apb_vif.clk);
      cycle++;
      kus_tb_log::cycle = cycle;
      for (int p = 0; p < NUM_PORTS; p++) begin
        phy[p].update_state();
        agent[p].tick();
        phy[p].drive(cycle);
      end
      #0.2;
      for (int p = 0; p < NUM_PORTS; p++) phy[p].sample(cycle);
      cover_cycle();
    end
  endtask

  function bit traffic_open();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (node[p].gen_enable || node[p].outstanding.size() > 0) return 1;
      if (agent[p].dl.tx_queue.size() > 0) return 1;
    end
    return 0;
  endfunction

  // Containment triggers are known to the test that sets them up
  function void note_containment(kus_tb_cov_contain_e reason);
    cov.sample_contain(reason);
  endfunction

  // Watch the pins and partners for the cover points that no TLP carries
  function void cover_cycle();
    logic pins[8];
    logic rst_n[3];
    int order_case;
    int order_port;

    // Resets, the global one and each stack's
    rst_n[0] = apb_vif.rst_n;
    rst_n[1] = phy[1].vif.phy_rst_n;
    rst_n[2] = phy[5].vif.phy_rst_n;
    for (int s = 0; s < 3; s++) begin
      if (cov_rst_n[s] === 1'b1 && rst_n[s] === 1'b0 && (s == 0 || apb_vif.rst_n === 1'b1)) begin
        cov.sample_reset(kus_tb_cov_reset_e'(s), traffic_open());
      end
      if (s > 0) stack_in_reset[s] = (rst_n[s] === 1'b0) && (apb_vif.rst_n === 1'b1);
      cov_rst_n[s] = rst_n[s];
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      kus_tb_phy ph = phy[p];
      kus_dl_ref dl = agent[p].dl;

      // Hot-plug pins and the switch's slot outputs
      pins = '{ph.vif.card_present, ph.vif.attn_btn, ph.vif.pwr_fault, ph.vif.pwr_en,
               ph.vif.perst_n, ph.vif.link_disable, ph.vif.hot_reset_rcvd, ph.vif.retrain};
      if (p == 0 && cov_pins[p][6] === 1'b0 && pins[6] === 1'b1) begin
        cov.sample_reset(COV_RESET_UPSTREAM_HOT, traffic_open());
      end
      if (p != 0 && apb_vif.rst_n === 1'b1) begin
        if (cov_pins[p][0] === 1'b0 && pins[0] === 1'b1) cov.sample_hotplug(COV_HP_PRESENT_RISE);
        if (cov_pins[p][0] === 1'b1 && pins[0] === 1'b0) cov.sample_hotplug(COV_HP_PRESENT_FALL);
        if (cov_pins[p][1] === 1'b0 && pins[1] === 1'b1) cov.sample_hotplug(COV_HP_BUTTON);
        if (cov_pins[p][2] === 1'b0 && pins[2] === 1'b1) cov.sample_hotplug(COV_HP_POWER_FAULT);

        // Slot events that the bridge records in Slot Status
        if (cov_pins[p][0] !== pins[0] && cov_pins[p][0] !== 1'bx) sb.slot_event(p, SLOT_PDC);
        if (cov_pins[p][1] === 1'b0 && pins[1] === 1'b1) sb.slot_event(p, SLOT_ABP);
        if (cov_pins[p][2] === 1'b0 && pins[2] === 1'b1) sb.slot_event(p, SLOT_PFD);
        if (cov_pins[p][3] === 1'b0 && pins[3] === 1'b1) cov.sample_hotplug(COV_HP_POWER_ON);
        if (cov_pins[p][3] === 1'b1 && pins[3] === 1'b0) cov.sample_hotplug(COV_HP_POWER_OFF);
        if (cov_pins[p][4] === 1'b0 && pins[4] === 1'b1) cov.sample_hotplug(COV_HP_PERST_RISE);
        if (cov_pins[p][5] === 1'b0 && pins[5] === 1'b1) cov.sample_hotplug(COV_HP_LINK_DISABLE);
      end

      // A retrain the switch asks for while TLPs wait for their Ack follows a REPLAY_NUM rollover
      if (cov_pins[p][7] === 1'b0 && pins[7] === 1'b1 && ph.vif.linkup === 1'b1 &&
          agent[p].mon.replay_starts > 0) begin
        cov.sample_replay(p, COV_REPLAY_ROLLOVER);
      end
      cov_pins[p] = pins;

      // Replays seen by the partner's monitor, after a Nak it sent or on the switch's timer
      if (agent[p].mon.replay_starts > cov_replay_starts[p]) begin
        cov.sample_replay(p, (dl.naks_sent > cov_naks_sent[p]) ? COV_REPLAY_NAK : COV_REPLAY_TIMER);
        cov_naks_sent[p] = dl.naks_sent;
      end
      cov_replay_starts[p] = agent[p].mon.replay_starts;

      // Data link state of the partner, and a surprise down where the port had no cause to drop
      if (dl.state != cov_state[p]) begin
        cov.sample_dlcmsm(p, int'(cov_state[p]), int'(dl.state));
        if (p != 0 && cov_state[p] == REF_ACTIVE && dl.state == REF_INACTIVE &&
            ph.vif.pwr_en === 1'b1 && ph.vif.link_disable === 1'b0 &&
            ph.vif.hot_reset_send === 1'b0 && !stack_in_reset[(p - 1) / 4 + 1] &&
            apb_vif.rst_n === 1'b1 && phy[0].vif.hot_reset_rcvd !== 1'b1) begin
          cov.sample_hotplug(COV_HP_SURPRISE_DOWN);
        end
        cov_state[p] = dl.state;
      end

      // Credits the switch and the partner offer, exhausted and back to their InitFC values
      if (dl.state == REF_ACTIVE) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          longint left[2][2];
          longint init[2][2];
          bit infinite[2][2];
          left[0][0] = dl.limit[c].hdr - dl.consumed[c].hdr;
          left[0][1] = dl.limit[c].data - dl.consumed[c].data;
          init[0][0] = init_hdr[p][c];
          init[0][1] = init_data[p][c];
          infinite[0][0] = dl.limit_hdr_inf[c];
          infinite[0][1] = dl.limit_data_inf[c];
          left[1][0] = dl.advertised[c].hdr - dl.received[c].hdr;
          left[1][1] = dl.advertised[c].data - dl.received[c].data;
          init[1] = partner_init[p][c];
          infinite[1][0] = dl.adv_hdr[c] == 0;
          infinite[1][1] = dl.adv_data[c] == 0;
          for (int side = 0; side < 2; side++) begin
            for (int d = 0; d < 2; d++) begin
              if (infinite[side][d]) continue;
              if (!cov_exhausted[p][side][c][d] && left[side][d] <= 0) begin
                cov_exhausted[p][side][c][d] = 1;
                cov.sample_credit(side, c, d, COV_CREDIT_EXHAUSTED);
              end else if (cov_exhausted[p][side][c][d] && left[side][d] >= init[side][d] - 15) begin
                cov_exhausted[p][side][c][d] = 0;
                cov.sample_credit(side, c, d, COV_CREDIT_REFILLED);
              end
            end
          end
        end
      end else begin
        cov_exhausted[p] = '{default: 0};
      end
    end

    // Ordering cases that the scoreboard met
    while (sb.take_order_case(order_port, order_case)) cov.sample_order(order_port, kus_tb_cov_order_e'(order_case));
  endfunction

  // Test threads act 0.3 ns after the falling edge, once the PHY models have driven and sampled
  task automatic wait_cycles(int count);
    repeat (count) @(negedge apb_vif.clk);
    #0.3;
  endtask

  // Global reset, driven at the falling edge
  task automatic reset_dut(int count = 16);
    wait_cycles(1);
    apb_vif.rst_n = 1'b0;
    repeat (count) begin
      wait_cycles(1);
      check_in_reset();
    end
    apb_vif.rst_n = 1'b1;
  endtask

  // While the global reset is low every request toward the PHYs and the slots is low
  bit reset_reported[NUM_PORTS];

  function void check_in_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (reset_reported[p]) continue;
      if (phy[p].vif.retrain !== 1'b0 || phy[p].vif.l1_enter !== 1'b0 ||
          phy[p].vif.l1_exit !== 1'b0 || phy[p].vif.hot_reset_send !== 1'b0) begin
        kus_tb_log::error($sformatf("port %0d: PHY request high during the global reset", p));
        reset_reported[p] = 1;
      end
      if (p > 0 && phy[p].vif.pwr_en !== 1'b0) begin
        kus_tb_log::error($sformatf("port %0d: slot power on during the global reset", p));
        reset_reported[p] = 1;
      end
      if (phy[p].vif.tx[0].valid === 1'b1 && phy[p].vif.slot_present === 1'b1) begin
        kus_tb_log::error($sformatf("port %0d: transmit beat valid during the global reset", p));
        reset_reported[p] = 1;
      end
    end
    if (apb_vif.pready !== 1'b0) kus_tb_log::error("APB PREADY high during the global reset");
  endfunction

  // Word in a comma-separated list
  static function bit has_word(string list, string word);
    int start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (list.substr(start, i - 1) == word) return 1;
        start = i + 1;
      end
    end
    return 0;
  endfunction

  function bit port_present(int p);
    return phy[p].vif.slot_present === 1'b1;
  endfunction

  function bit all_active(int ports[$]);
    foreach (ports[i]) if (agent[ports[i]].dl.state != REF_ACTIVE) return 0;
    return 1;
  endfunction

  task automatic wait_active(int ports[$], int limit = 20000);
    int waited = 0;
    while (!all_active(ports)) begin
      wait_cycles(1);
      waited++;
      if (waited > limit) begin
        foreach (ports[i]) begin
          kus_tb_log::info($sformatf("port %0d: PHY state %s, partner %s", ports[i],
                                     phy[ports[i]].state.name(), agent[ports[i]].dl.summary()));
        end
        kus_tb_log::error($sformatf("links did not reach DL_Active within %0d cycles", limit));
        return;
      end
    end
    kus_tb_log::info($sformatf("ports %p in DL_Active", ports));
  endtask

  // Present downstream ports in the modes in force
  function void present_ports(ref int ports[$]);
    ports.delete();
    for (int p = 1; p < NUM_PORTS; p++) if (port_present(p)) ports.push_back(p);
  endfunction

  // Host configuration access, waiting for its completion
  task automatic cfg_access(bit write, int bus, int dev, int fn, int reg_addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic [2:0] status,
                            input logic [3:0] be = 4'hF);
    kus_tb_request req;
    int waited = 0;
    while (!agent[0].queue_room()) wait_cycles(1);
    req = node[0].cfg(write, bus, dev, fn, reg_addr, wdata, be);
    while (!req.done) begin
      wait_cycles(1);
      waited++;
      if (waited > 3000) begin
        kus_tb_log::error($sformatf("configuration %s of %0d:%0d.%0d offset %03h never completed",
                                    write ? "write" : "read", bus, dev, fn, reg_addr));
        rdata = 'x;
        status = 3'b111;
        node[0].outstanding.delete(req.tag);
        return;
      end
    end
    rdata = req.data;
    status = req.status;
  endtask

  task automatic cfg_read(int bus, int dev, int reg_addr, output logic [31:0] data,
                          input bit expect_ur = 0, input int fn = 0);
    logic [2:0] status;
    cfg_access(0, bus, dev, fn, reg_addr, 0, data, status);
    if (expect_ur && status != CPL_UR) begin
      kus_tb_log::error($sformatf("configuration read of %0d:%0d.%0d offset %03h: status %0d, expected UR",
                                  bus, dev, fn, reg_addr, status));
    end
    if (!expect_ur && status != CPL_SC) begin
      kus_tb_log::error($sformatf("configuration read of %0d:%0d.%0d offset %03h: status %0d",
                                  bus, dev, fn, reg_addr, status));
    end
  endtask

  task automatic cfg_write(int bus, int dev, int reg_addr, logic [31:0] data,
                           logic [3:0] be = 4'hF);
    logic [31:0] rdata;
    logic [ 2:0] status;
    cfg_access(1, bus, dev, 0, reg_addr, data, rdata, status, be);
    if (status != CPL_SC) begin
      kus_tb_log::error($sformatf("configuration write of %0d:%0d offset %03h: status %0d", bus,
                                  dev, reg_addr, status));
    end
  endtask

  task automatic cfg_expect(int bus, int dev, int reg_addr, logic [31:0] expected,
                            logic [31:0] mask, string what);
    logic [31:0] data;
    cfg_read(bus, dev, reg_addr, data);
    if ((data & mask) !== (expected & mask)) begin
      kus_tb_log::error($sformatf("%s at %0d:%0d offset %03h reads %08h, expected %08h", what, bus,
                                  dev, reg_addr, data & mask, expected & mask));
    end
  endtask

  // Program one bridge: buses, windows and Command
  task automatic program_bridge(int port);
    int bus = (port == 0) ? B0_BUS : INT_BUS;
    int dev = (port == 0) ? 0 : port - 1;
    logic [63:0] mem_lo;
    logic [63:0] mem_hi;
    logic [63:0] pref_lo;
    logic [63:0] pref_hi;
    if (port == 0) begin
      cfg_write(bus, dev, 12'h018, {8'h0, 8'(SUB_BUS), 8'(INT_BUS), 8'(B0_BUS)});
      mem_lo = MEM_WINDOW;
      mem_hi = MEM_WINDOW + MEM_SPAN * 16 - 1;
      pref_lo = PREF_WINDOW;
      pref_hi = PREF_WINDOW + PREF_SPAN * 16 - 1;
    end else begin
      cfg_write(bus, dev, 12'h018, {8'h0, 8'(ep_bus(port)), 8'(ep_bus(port)), 8'(INT_BUS)});
      mem_lo = mem_base(port);
      mem_hi = mem_base(port) + MEM_SPAN - 1;
      pref_lo = pref_base(port);
      pref_hi = pref_base(port) + PREF_SPAN - 1;
    end
    cfg_write(bus, dev, 12'h020, {mem_hi[31:20], 4'h0, mem_lo[31:20], 4'h0});
    cfg_write(bus, dev, 12'h024, {pref_hi[31:20], 4'h0, pref_lo[31:20], 4'h0});
    cfg_write(bus, dev, 12'h028, pref_lo[63:32]);
    cfg_write(bus, dev, 12'h02C, pref_hi[63:32]);
    cfg_write(bus, dev, 12'h01C, 32'h0000_00F0, 4'h3);
    cfg_write(bus, dev, 12'h004, 32'h0000_0007, 4'h3);

    // MSI of a downstream bridge: address in host memory, data the port number, then enable
    if (port != 0) begin
      logic [63:0] msi = MSI_ADDR + 64'(16 * port);
      cfg_write(bus, dev, 12'h04C, msi[31:0]);
      cfg_write(bus, dev, 12'h050, msi[63:32]);
      cfg_write(bus, dev, 12'h054, 32'(port), 4'h3);
      cfg_write(bus, dev, 12'h048, 32'h0001_0000, 4'h4);
    end
  endtask

  // Bring the switch up: reset, link training, buses and windows
  task automatic bring_up(bit configure = 1);
    int ports[$];
    reset_dut();
    wait_cycles(4);
    present_ports(ports);
    ports.push_front(0);
    wait_active(ports);
    if (!configure) return;
    program_bridge(0);
    foreach (ports[i]) if (ports[i] != 0) program_bridge(ports[i]);
    kus_tb_log::info("bridges programmed");
  endtask

  function bit idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (node[p].open_requests(0) > 0) return 0;
      if (agent[p].dl.state == REF_ACTIVE && !agent[p].dl.idle()) return 0;
      if (node[p].held.size() > 0) return 0;
    end
    return e2e.missing(0) == 0;
  endfunction

  // Wait until every request is answered and every write delivered
  task automatic wait_idle(int limit = 40000);
    int waited = 0;
    while (!idle()) begin
      wait_cycles(16);
      waited += 16;
      if (waited > limit) begin
        kus_tb_log::error($sformatf("traffic did not drain within %0d cycles", limit));
        for (int p = 0; p < NUM_PORTS; p++) begin
          void'(node[p].open_requests(1));
          if (agent[p].dl.state != REF_INACTIVE) kus_tb_log::info(agent[p].dl.summary());
        end
        void'(e2e.missing(1));
        return;
      end
    end
    wait_cycles(200);
  endtask

  // Credits offered by the switch are back to their InitFC values at every active partner. A
  // scaled limit is sent rounded down to its scale factor, so it may read up to factor-1 short.
  function void check_credits_idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      kus_dl_ref dl = agent[p].dl;
      if (dl.state != REF_ACTIVE) continue;
      for (int c = 0; c < NUM_CLS; c++) begin
        longint hdr_left = dl.limit[c].hdr - dl.consumed[c].hdr;
        longint data_left = dl.limit[c].data - dl.consumed[c].data;
        longint hdr_slack = (longint'(1) << scale_shift(dl.limit_hdr_scale[c])) - 1;
        longint data_slack = (longint'(1) << scale_shift(dl.limit_data_scale[c])) - 1;
        if (!dl.limit_hdr_inf[c] &&
            (hdr_left > init_hdr[p][c] || hdr_left < init_hdr[p][c] - hdr_slack)) begin
          kus_tb_log::error($sformatf("port %0d class %0d: %0d header credits offered at idle, %0d at InitFC",
                                      p, c, hdr_left, init_hdr[p][c]));
        end
        if (!dl.limit_data_inf[c] &&
            (data_left > init_data[p][c] || data_left < init_data[p][c] - data_slack)) begin
          kus_tb_log::error($sformatf("port %0d class %0d: %0d data credits offered at idle, %0d at InitFC",
                                      p, c, data_left, init_data[p][c]));
        end
      end
    end
  endfunction


  function void start_traffic(int src, int targets[$], int read_pct, int max_dw, int limit,
                              int pct = 60);
    node[src].gen_targets = targets;
    node[src].read_pct = read_pct;
    node[src].max_dw = max_dw;
    node[src].gen_limit = limit;
    node[src].gen_count = 0;
    node[src].gen_pct = pct;
    node[src].gen_enable = 1;
  endfunction

  // Constrained-random traffic from src, with the mix of a scenario randomized here
  function void start_scenario(int src, int targets[$], kus_tb_scenario scenario, int limit);
    if (!scenario.randomize()) begin
      kus_tb_log::error($sformatf("port %0d: scenario %s could not be randomized", src,
                                  scenario.name));
      return;
    end
    kus_tb_log::info($sformatf("port %0d: %s", src, scenario.describe()));
    node[src].scenario = scenario;
    node[src].gen_targets = targets;
    node[src].gen_limit = limit;
    node[src].gen_count = 0;
    node[src].burst.next = node[src].burst.dws.size();
    node[src].gen_enable = 1;
    agent[src].dl.corrupt_lcrc_pct = scenario.lcrc_pct;
    agent[src].dl.drop_tlp_pct = scenario.drop_tlp_pct;
    agent[src].dl.drop_ack_pct = scenario.drop_ack_pct;
    agent[src].dl.drop_updatefc_pct = scenario.drop_fc_pct;
    agent[src].dl.nullify_pct = scenario.nullify_pct;
  endfunction

  function void stop_traffic();
    for (int p = 0; p < NUM_PORTS; p++) node[p].gen_enable = 0;
  endfunction

  task automatic wait_generated(int limit_cycles);
    int waited = 0;
    forever begin
      bit busy = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (node[p].gen_enable && node[p].gen_count < node[p].gen_limit) busy = 1;
      end
      if (!busy) break;
      wait_cycles(16);
      waited += 16;
      if (waited > limit_cycles) begin
        kus_tb_log::error("requesters could not issue their requests in time");
        break;
      end
    end
    stop_traffic();
  endtask

  function int total_errors();
    int count = kus_tb_log::errors + sb.errors;
    for (int p = 0; p < NUM_PORTS; p++) count += agent[p].errors();
    return count;
  endfunction

  function void summary();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (agent[p].dl.tlps_sent + agent[p].dl.tlps_received == 0) continue;
      kus_tb_log::info($sformatf("%s accepted %0d delivered %0d", agent[p].dl.summary(),
                                 agent[p].accepted, agent[p].delivered));
      kus_tb_log::info($sformatf({"port %0d: partner offers P %0d/%0d NP %0d/%0d Cpl %0d/%0d, ",
                                  "switch offers P %0d/%0d NP %0d/%0d Cpl %0d/%0d, queued %0d"},
                                 p, agent[p].dl.advertised[0].hdr - agent[p].dl.received[0].hdr,
                                 agent[p].dl.advertised[0].data - agent[p].dl.received[0].data,
                                 agent[p].dl.advertised[1].hdr - agent[p].dl.received[1].hdr,
                                 agent[p].dl.advertised[1].data - agent[p].dl.received[1].data,
                                 agent[p].dl.advertised[2].hdr - agent[p].dl.received[2].hdr,
                                 agent[p].dl.advertised[2].data - agent[p].dl.received[2].data,
                                 agent[p].dl.limit[0].hdr - agent[p].dl.consumed[0].hdr,
                                 agent[p].dl.limit[0].data - agent[p].dl.consumed[0].data,
                                 agent[p].dl.limit[1].hdr - agent[p].dl.consumed[1].hdr,
                                 agent[p].dl.limit[1].data - agent[p].dl.consumed[1].data,
                                 agent[p].dl.limit[2].hdr - agent[p].dl.consumed[2].hdr,
                                 agent[p].dl.limit[2].data - agent[p].dl.consumed[2].data,
                                 agent[p].dl.tx_queue.size()));
    end
    kus_tb_log::info($sformatf("posted writes: %0d expected, %0d delivered", e2e.writes_expected,
                               e2e.writes_delivered));
  endfunction

  // Print the state of every link every few thousand cycles
  function void report_links();
    for (int p = 0; p < NUM_PORTS; p++) begin
      kus_tb_phy ph = phy[p];
      kus_tb_log::info($sformatf({"port %0d: slot %0d segs %0d phy_rst_n %b pwr %b perst %b ",
                                  "disable %b PHY %s partner %s"}, p, ph.vif.slot_present,
                                 ph.vif.slot_segs, ph.vif.phy_rst_n, ph.vif.pwr_en, ph.vif.perst_n,
                                 ph.vif.link_disable, ph.state.name(), agent[p].dl.state.name()));
    end
  endfunction

  task automatic watchdog_loop();
    int report_every;
    if (!$value$plusargs("report=%d", report_every)) report_every = 0;
    while (cycle < watchdog) begin
      wait_cycles(64);
      if (report_every > 0 && cycle % report_every < 64) report_links();
    end
    kus_tb_log::error($sformatf("cycle watchdog expired at %0d cycles", watchdog));
    summary();
    $display("TEST FAILED %s", test_name);
    $finish;
  endtask

  `include "kus_tb_tests.svh"

  // Run the test named by +test=NAME
  task automatic run();
    if (!$value$plusargs("test=%s", test_name)) test_name = "x16_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    kus_tb_log::info($sformatf("test %s seed %0d build ACS %0d ASPM_L1 %0d CUT_THROUGH %0d",
                               test_name, seed, en_acs, en_aspm_l1, en_cut_through));
    fork
      clock_loop();
      watchdog_loop();
    join_none
    run_test(test_name);
    void'(sb.check_idle());
    sb.summary();
    summary();
    cov.summary();
    if (total_errors() == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("%0d errors", total_errors());
      $display("TEST FAILED %s", test_name);
    end
  endtask
endclass
