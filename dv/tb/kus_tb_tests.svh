// Top-level tests

`include "kus_tb_tests_ports.svh"
`include "kus_tb_tests_hotplug.svh"
`include "kus_tb_tests_ct.svh"
`include "kus_tb_tests_flow.svh"
`include "kus_tb_tests_removal.svh"
`include "kus_tb_tests_pm.svh"
`include "kus_tb_tests_acs.svh"
`include "kus_tb_tests_dr.svh"
`include "kus_tb_tests_perf.svh"
`include "kus_tb_tests_errors.svh"
`include "kus_tb_tests_audit.svh"
`include "kus_tb_tests_storm.svh"
`include "kus_tb_tests_spec.svh"
`include "kus_tb_tests_rx.svh"
`include "kus_tb_tests_rules.svh"
`include "kus_tb_tests_cov_regs.svh"
`include "kus_tb_tests_cov_route.svh"
`include "kus_tb_tests_cov_traffic.svh"
`include "kus_tb_tests_cov_hp.svh"
`include "kus_tb_tests_cov_cfg.svh"
`include "kus_tb_tests_adm.svh"
`include "kus_tb_tests_race.svh"
`include "kus_tb_tests_accept.svh"
`include "kus_tb_tests_conform.svh"
`include "kus_tb_tests_resets.svh"
`include "kus_tb_tests_dll.svh"
`include "kus_tb_tests_timer.svh"
`include "kus_tb_tests_replay.svh"
`include "kus_tb_tests_initfc.svh"
`include "kus_tb_tests_dltrans.svh"

task automatic run_test(string name);
  case (name)
    "reset_apb": test_reset_apb();
    "enum": test_enum();
    "x16_basic": test_x16_basic();
    "multi_port": test_multi_port();
    "backpressure": test_backpressure();
    "link_errors": test_link_errors();
    "reset_mid": test_reset_mid();
    "latency": test_latency();
    "utilization": test_utilization();
    "utilization_mix": test_utilization_mix();
    "utilization_mix_floor": test_utilization_mix(1);
    "utilization_rw": test_utilization_rw();
    "random_mix": test_random_mix();
    "reset_stack_mid": test_reset_stack_mid();
    "hotplug_msi": test_hotplug_msi();
    "error_msg": test_error_msg();
    "dr1": test_dr1();
    "dr2": test_dr2();
    "dr14": test_dr14();
    "dr15": test_dr15();
    "l1": test_l1();
    "surprise_down": test_surprise_down();
    "rebifurcate": test_rebifurcate();
    "retrain_width": test_retrain_width();
    "rollover_mid_replay": test_rollover_mid_replay();
    "window_rewrite": test_window_rewrite();
    "bif_timeout", "absent_device", "retrain_done", "flush_at_linkup", "pm_nak",
        "err_msg_order", "bif_timeout_ur", "id_msg_absent", "linkup_first_tlps":
    run_test_ctrl(name);
    "bif_traffic": test_bif_traffic();
    "hotplug": test_hotplug();
    "ct_corner": test_ct_corner();
    "cpl_hold_posted": test_cpl_hold_posted();
    "surprise_port": test_surprise_port();
    "contain": test_contain();
    "upstream_down": test_upstream_down();
    "pm": test_pm();
    "acs": test_acs();
    "bus_rewrite": test_bus_rewrite();
    "dr6": test_dr6();
    "dr8": test_dr8();
    "model_dr2_second_bad", "model_dr15_busy", "model_r3_2", "model_stamp_wrap",
        "model_ido_overflow", "model_null_reuse", "model_retry_release", "model_unsent_fifo",
        "model_head_once":
    run_model_test(name);
    "link_malformed": test_link_malformed();
    "disturb_line": test_disturb_line();
    "empty_slot": test_empty_slot();
    "hot_reset_mid": test_hot_reset_mid();
    "sbr_mid": test_sbr_mid();
    "perf_size", "perf_p2p_x4", "perf_x8_acks", "perf_one_credit": run_test_perf(name);
    "rx_storm": test_rx_storm();
    "accept_two_sinks": test_accept_two_sinks();
    "rx_fifo_lost": test_rx_fifo_lost();
    "rx_ack_loss", "rx_nak_loop", "rx_null_phase", "rx_min_phase", "rx_dllp_storm", "rx_cpl_hold",
        "rx_release_guard":
    run_test_rx(name);
    "adm_bad_next", "adm_two_sinks", "adm_down_sweep": run_test_adm(name);
    "spec_slot_gates", "spec_acs_rewrite", "spec_reset_rx", "spec_retrain_exact",
        "spec_reset_stack":
    run_test_spec(name);
    "split_refused": test_split_refused();
    "msi_capability": test_msi_capability();
    "acs_untranslated": test_acs_untranslated();
    "cfg1_link_down": test_cfg1_link_down();
    "cov_regs", "cov_route", "cov_hp", "cov_traffic": run_test_cov(name);
    "cov_cfg": test_cov_cfg();
    "race_rebif", "perf_x4_acks", "perf_reads": run_test_race(name);
    "conform_devcap2", "conform_cfg_reset", "conform_dlf_scaled", "conform_ur_enables",
        "conform_ack_purge", "conform_system_error":
    run_test_conform(name);
    "rebif_surprise", "rebif_release", "rebif_bridges", "rebif_route", "contain_rx",
        "busy_hot_reset", "slot_poweron", "slot_pins_held":
    run_test_resets(name);
    "dll_replay_ready", "dll_l1_ack_first", "dll_up_l1_idle", "dll_acknak_range", "dll_rx_overflow",
        "dll_init2_tlp", "dll_rollover_cut", "dll_disable_acks", "dll_rebif_acks", "dll_pm_relink",
        "dll_init_acks":
    run_test_dll(name);
    "dll_timer_stall", "dll_timer_x1", "dll_timer_fire": run_test_timer(name);
    "dll_replay_timer", "dll_replay_ack_all", "dll_replay_ack_part", "dll_replay_nak",
        "dll_replay_rollover":
    run_test_replay(name);
    "dll_init2_sets": test_dll_init2_sets();
    "dll_edge_feature", "dll_edge_init1", "dll_edge_acknak": run_test_dltrans(name);
    default: kus_tb_log::error({"unknown test ", name});
  endcase
endtask

// Register reset values, an access in the first cycle after reset, strobes and errors
task automatic test_reset_apb();
  logic [31:0] data;
  logic        slverr;
  wait_cycles(1);
  apb_vif.rst_n = 1'b0;
  repeat (8) begin
    wait_cycles(1);
    check_in_reset();
  end

  // Put the setup phase in the last reset cycle, so the access phase is the first cycle after it
  apb_vif.psel = 1'b1;
  apb_vif.penable = 1'b0;
  apb_vif.pwrite = 1'b0;
  apb_vif.paddr = 16'h0000;
  wait_cycles(1);
  apb_vif.rst_n = 1'b1;
  apb_vif.penable = 1'b1;
  #0.1;
  if (apb_vif.pready !== 1'b1 || apb_vif.prdata !== 32'h4B55_0100) begin
    kus_tb_log::error($sformatf("first access after reset: PREADY %b, ID %08h", apb_vif.pready,
                                apb_vif.prdata));
  end
  wait_cycles(1);
  apb_vif.psel = 1'b0;
  apb_vif.penable = 1'b0;
  kus_tb_log::info("access in the first cycle after reset done");

  // Reset values
  apb.expect_read(16'h0000, 32'h4B55_0100, "ID");
  apb.expect_read(16'h0004, en_acs ? 32'h7 : 32'h0, "BUILD");
  apb.expect_read(16'h0010, en_acs ? 32'h107 : 32'h101, "GLOBAL_CTRL");
  apb.expect_read(16'h0020, 900, "REPLAY_TIMER");
  apb.expect_read(16'h0024, 60, "ACKNAK_LATENCY");
  apb.expect_read(16'h0028, 1200, "FC_INIT_PERIOD");
  apb.expect_read(16'h002C, 60, "FC_UPDATE_PERIOD");
  apb.expect_read(16'h0030, 6000, "L1_IDLE");
  apb.expect_read(16'h0080, 32'h2020_2020, "ARB_WEIGHT0");
  apb.expect_read(16'h0088, 32'h0000_2020, "ARB_WEIGHT2");
  apb.expect_read(16'h0128, 32'h0800_0140, "STACK1_P_CREDIT");
  apb.expect_read(16'h014C, 32'h0480_0140, "STACK2_CPL_CREDIT");
  for (int p = 0; p < NUM_PORTS; p++) apb.expect_read(16'(16'h0404 + 16 * p), 0, "REPLAY_COUNT");
  for (int p = 0; p < NUM_PORTS; p++) apb.expect_read(16'(16'h040C + 16 * p), 0, "RX_FIFO_LOST");

  // Byte strobes
  apb.write(16'h0020, 32'h0000_1234, 4'h1);
  apb.expect_read(16'h0020, 32'h0000_0334, "REPLAY_TIMER after a byte write");
  apb.write(16'h0020, 900);

  // Unmapped and misaligned addresses
  apb.transfer(0, 16'h0100, 0, 0, data, slverr);
  if (!slverr || data != 0) kus_tb_log::error("unmapped read without PSLVERR");
  apb.transfer(0, 16'h0022, 0, 0, data, slverr);
  if (!slverr) kus_tb_log::error("misaligned read without PSLVERR");
  apb.transfer(1, 16'h0490, 32'hFFFF_FFFF, 4'hF, data, slverr);
  if (!slverr) kus_tb_log::error("unmapped write without PSLVERR");

  // Read-only counter
  apb.transfer(1, 16'h040C, 32'hFFFF_FFFF, 4'hF, data, slverr);
  if (slverr) kus_tb_log::error("write to PORT0_RX_FIFO_LOST answered PSLVERR");
  apb.expect_read(16'h040C, 0, "PORT0_RX_FIFO_LOST after a write");

  // Read-only register
  apb.transfer(1, 16'h0000, 32'h0, 4'hF, data, slverr);
  if (slverr) kus_tb_log::error("write to ID answered PSLVERR");
  apb.expect_read(16'h0000, 32'h4B55_0100, "ID after a write");

  // Reset again in mid-access and read once more in the first cycle after it
  reset_dut(4);
  apb.expect_read(16'h0020, 900, "REPLAY_TIMER after the second reset");
endtask

// Enumeration: identities, buses, windows, the card below each port and the DR-13 probe
task automatic test_enum();
  int          ports[$];
  logic [31:0] data;
  bring_up(0);
  present_ports(ports);

  // Upstream bridge, Type 0
  cfg_expect(B0_BUS, 0, 12'h000, 32'h0100_4B55, '1, "bridge 0 IDs");
  cfg_expect(B0_BUS, 0, 12'h008, 32'h0604_0000, 32'hFFFF_FF00, "bridge 0 class");
  cfg_expect(B0_BUS, 0, 12'h00C, 32'h0001_0000, 32'h00FF_0000, "bridge 0 header type");
  cfg_expect(B0_BUS, 0, 12'h034, 32'h40, 32'hFF, "bridge 0 capabilities pointer");
  cfg_expect(B0_BUS, 0, 12'h060, 32'h0052_0010, 32'h01FF_FFFF, "bridge 0 PCIe capability");
  cfg_expect(B0_BUS, 0, 12'h06C, 32'h0041_0105 | (en_aspm_l1 ? 32'h800 : 32'h0), 32'hFFFF_FFFF,
             "bridge 0 Link Capabilities");
  cfg_read(B0_BUS, 0, 12'h000, data, 1, 1);
  cfg_read(B0_BUS, 0, 12'h000, data, 1, 7);
  program_bridge(0);
  cfg_expect(B0_BUS, 0, 12'h018, {8'h0, 8'(SUB_BUS), 8'(INT_BUS), 8'(B0_BUS)}, 32'h00FF_FFFF,
             "bridge 0 buses");

  // Downstream bridges on the internal bus
  for (int dev = 0; dev < 32; dev++) begin
    int port = dev + 1;
    if (dev < 8 && port_present(port)) begin
      cfg_expect(INT_BUS, dev, 12'h000, 32'h0101_4B55, '1, $sformatf("bridge %0d IDs", port));
      cfg_expect(INT_BUS, dev, 12'h008, 32'h0604_0000, 32'hFFFF_FF00,
                 $sformatf("bridge %0d class", port));
      cfg_expect(INT_BUS, dev, 12'h060, 32'h0162_0010, 32'h01FF_FFFF,
                 $sformatf("bridge %0d PCIe capability", port));
      cfg_expect(INT_BUS, dev, 12'h06C, {8'(port), 24'h59_0105} | (en_aspm_l1 ? 32'h800 : 32'h0),
                 32'hFFFF_FFFF, $sformatf("bridge %0d Link Capabilities", port));
      program_bridge(port);
      cfg_expect(INT_BUS, dev, 12'h018, {8'h0, 8'(ep_bus(port)), 8'(ep_bus(port)), 8'(INT_BUS)},
                 32'h00FF_FFFF, $sformatf("bridge %0d buses", port));
      // DLL Link Active, Slot Clock Configuration, width x16 and speed 5 from the PHY model
      cfg_expect(INT_BUS, dev, 12'h070, {16'h3105, 16'h0}, 32'h33FF_0000,
                 $sformatf("bridge %0d link status", port));
    end else begin
      cfg_read(INT_BUS, dev, 12'h000, data, 1);
    end
  end

  // Cards below each downstream port, then the probe of devices 1 to 31
  foreach (ports[i]) begin
    int port = ports[i];
    cfg_expect(ep_bus(port), 0, 12'h000, {16'h1000 + 16'(port), 16'h1AB4}, '1,
               $sformatf("card at port %0d", port));
    node[port].expect_no_cfg = 1;
    for (int dev = 1; dev < 32; dev++) cfg_read(ep_bus(port), dev, 12'h000, data, 1);
    node[port].expect_no_cfg = 0;
    kus_tb_log::info($sformatf("port %0d: devices 1 to 31 answered UR and reached no card",
                               port));
  end

  // Bus outside every range
  cfg_read(SUB_BUS + 5, 0, 12'h000, data, 1);
  wait_idle();
endtask

// Posted writes, reads and completions between port 0 and port 1, both directions
task automatic test_x16_basic();
  kus_tb_request req;
  bring_up();

  // Directed writes and read-back from the host
  for (int i = 0; i < 8; i++) begin
    logic [63:0] addr = node[1].slice_base(0, 0) + 64'(512 * i);
    node[0].write_mem(addr, 1 << (i % 8), 1);
    void'(node[0].read_mem(addr, 1 << (i % 8), 1));
  end
  wait_idle();
  kus_tb_log::info("host writes and read-back done");

  // And from the endpoint to host memory
  for (int i = 0; i < 8; i++) begin
    logic [63:0] addr = node[0].slice_base(1, 0) + 64'(512 * i);
    node[1].write_mem(addr, 1 << (i % 8), 0);
    void'(node[1].read_mem(addr, 1 << (i % 8), 0));
  end
  wait_idle();
  kus_tb_log::info("endpoint writes and read-back done");

  // Random traffic both ways
  start_traffic(0, '{1}, 40, 64, 300);
  start_traffic(1, '{0}, 40, 64, 300);
  wait_generated(200000);
  wait_idle();
  check_credits_idle();
  check_fifo_lost_zero("after the traffic");
endtask

// Read every port's count of receive FIFO rows lost and expect none
task automatic check_fifo_lost_zero(string when);
  for (int p = 0; p < NUM_PORTS; p++) begin
    apb.expect_read(16'(16'h040C + 16 * p), 0, $sformatf("PORT%0d_RX_FIFO_LOST %s", p, when));
  end
  kus_tb_log::info($sformatf("receive FIFO rows lost read 0 on every port %s", when));
endtask

// Force the receive FIFO overflow pulse of one port for a number of cycles
task automatic inject_fifo_lost(int port, int rows);
  kus_tb_log::info($sformatf("port %0d: %0d receive FIFO rows lost by force", port, rows));
  phy[port].vif.rx_fifo_lost_inject = 1'b1;
  wait_cycles(rows);
  phy[port].vif.rx_fifo_lost_inject = 1'b0;
endtask

task automatic expect_fifo_lost(int expected[NUM_PORTS], string when);
  for (int p = 0; p < NUM_PORTS; p++) begin
    apb.expect_read(16'(16'h040C + 16 * p), 32'(expected[p]),
                    $sformatf("PORT%0d_RX_FIFO_LOST %s", p, when));
  end
  kus_tb_log::info($sformatf("receive FIFO rows lost read back %s", when));
endtask

// Per-port counts of receive FIFO rows lost, from a forced overflow pulse of each slot to the
// register, with the read-only write and the counter clear
task automatic test_rx_fifo_lost();
  int expected[NUM_PORTS] = '{default: 0};
  bring_up(0);
  check_fifo_lost_zero("after link-up");

  // Pulses in ports of all three stacks, present in the mode in force or not
  inject_fifo_lost(0, 1);
  inject_fifo_lost(1, 3);
  inject_fifo_lost(6, 2);
  inject_fifo_lost(8, 5);
  wait_cycles(8);
  expected[0] = 1;
  expected[1] = 3;
  expected[6] = 2;
  expected[8] = 5;
  expect_fifo_lost(expected, "after the first pulses");

  // Count on from the value held, and ignore a write to the counter
  inject_fifo_lost(1, 4);
  wait_cycles(8);
  apb.write(16'h041C, 32'hFFFF_FFFF);
  expected[1] = 7;
  expect_fifo_lost(expected, "after more pulses and a write");

  // Clear every counter
  apb.write(16'h0050, 32'h0, 4'h0);
  check_fifo_lost_zero("after CNT_CLEAR");
endtask

// Several ports: host, GPU on port 5 and NVMe on port 1, with peer-to-peer
task automatic test_multi_port();
  agent[5].dl.adv_hdr[CLS_CPL] = 0;
  agent[5].dl.adv_data[CLS_CPL] = 0;
  bring_up();
  node[5].use_pref = 1;
  node[0].use_pref = 1;
  start_traffic(0, '{1, 5}, 40, 64, 300);
  start_traffic(1, '{0, 5}, 40, 64, 300);
  start_traffic(5, '{0, 1}, 40, 128, 300);
  wait_generated(300000);
  wait_idle();
  check_credits_idle();
endtask

// Transmit ready held low often and small partner credits
task automatic test_backpressure();
  for (int p = 0; p < NUM_PORTS; p++) begin
    phy[p].ready_pct = 25 + $urandom_range(30);
    agent[p].dl.adv_hdr = '{4, 2, 4};
    agent[p].dl.adv_data = '{64, 2, 64};
    agent[p].dl.release_delay_max = 300;
    agent[p].dl.scaled_fc_support = $urandom_range(1);
  end
  bring_up();
  start_traffic(0, '{1, 5}, 40, 64, 200);
  start_traffic(1, '{0, 5}, 40, 64, 200);
  start_traffic(5, '{0, 1}, 40, 64, 200);
  wait_generated(300000);
  wait_idle(80000);
  check_credits_idle();
endtask

// Bad LCRCs, lost TLPs, Acks and UpdateFCs, and retrains in mid-packet. +faults=LIST picks a
// subset of lcrc, drop_tlp, drop_ack, drop_fc, nullify and retrain; the default is all of them.
task automatic test_link_errors();
  string faults;
  if (!$value$plusargs("faults=%s", faults)) faults = "lcrc,drop_tlp,drop_ack,drop_fc,nullify,retrain";
  kus_tb_log::info({"faults: ", faults});
  bring_up();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (has_word(faults, "lcrc")) agent[p].dl.corrupt_lcrc_pct = 4;
    if (has_word(faults, "drop_tlp")) agent[p].dl.drop_tlp_pct = 2;
    if (has_word(faults, "drop_ack")) agent[p].dl.drop_ack_pct = 20;
    if (has_word(faults, "drop_fc")) agent[p].dl.drop_updatefc_pct = 20;
    if (has_word(faults, "nullify")) agent[p].dl.nullify_pct = 2;
    phy[p].corrupt_rx_in_flight = 1;
    phy[p].corrupt_tx_in_flight = 1;
  end
  start_traffic(0, '{1, 5}, 40, 64, 250);
  start_traffic(1, '{0, 5}, 40, 64, 250);
  start_traffic(5, '{0, 1}, 40, 64, 250);
  if (has_word(faults, "retrain")) begin
    for (int i = 0; i < 4; i++) begin
      wait_cycles(1500);
      phy[(i % 2 == 0) ? 0 : 1].request_retrain(16, 5);
      kus_tb_log::info("retrain requested in mid-traffic");
    end
  end
  wait_generated(300000);
  for (int p = 0; p < NUM_PORTS; p++) begin
    agent[p].dl.corrupt_lcrc_pct = 0;
    agent[p].dl.drop_tlp_pct = 0;
    agent[p].dl.drop_ack_pct = 0;
    agent[p].dl.drop_updatefc_pct = 0;
    agent[p].dl.nullify_pct = 0;
  end
  wait_idle(80000);
  if (has_word(faults, "lcrc") && agent[0].dl.naks_received == 0) begin
    kus_tb_log::error("the switch never sent a Nak on port 0");
  end
endtask

// Global reset in mid-traffic, then an APB access and a TLP in the first cycle after it
task automatic test_reset_mid();
  kus_tlp      tlp;
  kus_dl_pkt   pkt;
  logic [31:0] data;
  bring_up();
  start_traffic(0, '{1, 5}, 40, 64, 0);
  start_traffic(1, '{0, 5}, 40, 64, 0);
  start_traffic(5, '{0, 1}, 40, 64, 0);
  wait_cycles(3000);

  // Reset with port 0's PHY staying in L0, so its partner keeps sending
  phy[0].keep_through_reset = 1;
  tlp = node[0].new_tlp();
  tlp.fmt = FMT_3DW_D;
  tlp.tlp_type = TYPE_MEM;
  tlp.length = 1;
  tlp.address = mem_base(1);
  tlp.first_be = 4'hF;
  tlp.payload.push_back(32'hC0DE_0001);
  pkt = new();
  pkt.data = tlp.link_frame(agent[0].dl.next_transmit_seq);
  phy[0].force_pkt = pkt;
  wait_cycles(1);
  apb_vif.rst_n = 1'b0;

  // Hold the partner's next packet until after the forced TLP, which needs an idle receive lane
  phy[0].rx_budget = -16 * longint'(phy[0].rate_milli());
  repeat (12) begin
    wait_cycles(1);
    check_in_reset();
  end
  apb_vif.psel = 1'b1;
  apb_vif.penable = 1'b0;
  apb_vif.pwrite = 1'b0;
  apb_vif.paddr = 16'h0000;
  phy[0].force_cycle = cycle + 1;
  wait_cycles(1);
  apb_vif.rst_n = 1'b1;
  apb_vif.penable = 1'b1;
  #0.1;
  if (apb_vif.pready !== 1'b1 || apb_vif.prdata !== 32'h4B55_0100) begin
    kus_tb_log::error($sformatf("first access after reset: PREADY %b, ID %08h", apb_vif.pready,
                                apb_vif.prdata));
  end
  wait_cycles(1);
  apb_vif.psel = 1'b0;
  apb_vif.penable = 1'b0;
  if (phy[0].force_done != phy[0].force_cycle) begin
    kus_tb_log::error("the TLP was not placed in the first cycle after reset");
  end
  kus_tb_log::info($sformatf("%0d transmit packets to port 0 cut by the reset",
                             phy[0].cut_by_reset));
  stop_traffic();

  // Everything in flight is gone; forget it and retrain port 0
  for (int p = 0; p < NUM_PORTS; p++) begin
    foreach (node[p].outstanding[tag]) node[p].outstanding[tag].may_be_lost = 1;
  end
  foreach (e2e.expected_port[key]) e2e.mark_optional(key);
  wait_cycles(4);
  phy[0].keep_through_reset = 0;
  phy[0].card_enable = 0;
  wait_cycles(8);
  phy[0].card_enable = 1;
  // The data written before the reset may or may not have landed, so memories start afresh
  for (int p = 0; p < NUM_PORTS; p++) begin
    node[p].outstanding.delete();
    node[p].shadow.delete();
    node[p].mem.delete();
    node[p].reads_in_block.delete();
  end
  begin
    int ports[$];
    present_ports(ports);
    ports.push_front(0);
    wait_active(ports);
  end
  apb.read(16'h0400, data);
  if (data[0] || data[5]) kus_tb_log::error($sformatf("port 0 error status %08h after reset", data));
  program_bridge(0);
  for (int p = 1; p < NUM_PORTS; p++) if (port_present(p)) program_bridge(p);
  start_traffic(0, '{1, 5}, 40, 64, 150);
  start_traffic(1, '{0, 5}, 40, 64, 150);
  start_traffic(5, '{0, 1}, 40, 64, 150);
  wait_generated(200000);
  wait_idle();
  check_credits_idle();
endtask

// Unloaded 64-byte read from port 0 to port 1, ingress PHY to egress PHY
task automatic test_latency();
  int worst = 0;
  int best = 1 << 30;
  bring_up();
  wait_idle();
  wait_cycles(500);
  lat_enable = 1;
  for (int i = 0; i < 8; i++) begin
    kus_tb_request req;
    logic [63:0] addr = node[1].slice_base(0, 0) + 64'(64 * i);
    req = node[0].read_mem(addr, 16, 1);
    wait_idle();
    wait_cycles(400);
  end
  lat_enable = 0;
  foreach (lat_samples[i]) begin
    kus_tb_log::info($sformatf("read64 sample %0d: %0d cycles", i, lat_samples[i]));
    if (lat_samples[i] > worst) worst = lat_samples[i];
    if (lat_samples[i] < best) best = lat_samples[i];
  end
  if (lat_samples.size() != 8) begin
    kus_tb_log::error($sformatf("%0d latency samples of 8", lat_samples.size()));
  end
  $display("LATENCY read64 = %0d cycles (target 48)", worst);
  $display("LATENCY read64 best = %0d cycles", best);
  if (worst > 48) kus_tb_log::error($sformatf("read latency %0d cycles over the 48-cycle target", worst));
endtask

// Egress segment utilization over 20,000 cycles of saturating writes, all stacks at x16
task automatic test_utilization();
  int   ports[$];
  real  worst = 100.0;
  bring_up();
  present_ports(ports);
  ports.push_front(0);
  foreach (ports[i]) begin
    int targets[$];
    foreach (ports[j]) if (j != i) targets.push_back(ports[j]);
    start_traffic(ports[i], targets, 0, 128, 0, 100);
    node[ports[i]].td_pct = 0;
  end
  wait_cycles(3000);
  foreach (ports[i]) begin
    phy[ports[i]].clear_measure();
    phy[ports[i]].measure = 1;
  end
  wait_cycles(20000);
  foreach (ports[i]) begin
    real used;
    real tlp;
    kus_tb_phy ph = phy[ports[i]];
    ph.measure = 0;
    used = (ph.seg_slots == 0) ? 0.0 : 100.0 * ph.segs_used / ph.seg_slots;
    tlp = (ph.seg_slots == 0) ? 0.0 : 100.0 * ph.segs_tlp / ph.seg_slots;
    $display("UTILIZATION port %0d = %0.1f%% (TLP-only %0.1f%%, ready in %0d of 20000 cycles)",
             ports[i], used, tlp, ph.ready_cycles);
    kus_tb_log::info($sformatf({"port %0d ingress: %0.1f%% of its line rate sent to the switch, ",
                                "new TLPs held for switch credits in %0d cycles, none queued in %0d"},
                               ports[i], 100.0 * 1000.0 * ph.rx_bytes / (ph.rate_milli() * 20000.0),
                               agent[ports[i]].credit_blocked, agent[ports[i]].source_empty));
    if (used < worst) worst = used;
  end
  $display("UTILIZATION egress = %0.1f%% (target 90%%)", worst);
  if (worst < 90.0) kus_tb_log::error($sformatf("egress utilization %0.1f%% under the 90%% target", worst));
  stop_traffic();
  wait_idle(80000);
  check_credits_idle();
endtask

// Egress figure of one port at the end of a measured window of a mix, printed with the
// segments it lost and what its partner did as a source and a requester
function real mix_port_figure(string label, int port, int window);
  kus_tb_phy ph = phy[port];
  real slots;
  real used;
  real tlp;
  ph.measure = 0;
  slots = (ph.seg_slots == 0) ? 1.0 : real'(ph.seg_slots);
  used = 100.0 * ph.segs_used / slots;
  tlp = 100.0 * ph.segs_tlp / slots;
  $display("%s port %0d = %0.1f%% (TLP-only %0.1f%%, ready in %0d of %0d cycles)", label, port,
           used, tlp, ph.ready_cycles, window);
  $display("%s", $sformatf({"%s port %0d lost: DLLP segments %0.1f%%, idle ",
                            "segments of partly used beats %0.1f%%, empty ready beats %0.1f%% ",
                            "(%0.1f%% with a class of the partner's credits under one maximum ",
                            "TLP)"}, label, port, used - tlp, 100.0 * ph.segs_idle_partial / slots,
                           100.0 * ph.segs_idle_empty / slots,
                           100.0 * ph.segs_idle_credits / slots));
  kus_tb_log::info($sformatf({"port %0d ingress: %0.1f%% of its line rate sent to the switch, ",
                              "new TLPs held for switch credits in %0d cycles, none queued in %0d, ",
                              "%0d requests from %0d bursts"},
                             port, 100.0 * 1000.0 * ph.rx_bytes / (ph.rate_milli() * real'(window)),
                             agent[port].credit_blocked, agent[port].source_empty,
                             node[port].gen_count, node[port].bursts_drawn));
  kus_tb_log::info($sformatf({"port %0d requester: %0d reads open, waited for one of its %0d ",
                              "open reads in %0d cycles, mean read round trip %0d cycles, %0d ",
                              "reads with tags of 256 or more completed, %0d reads answered in ",
                              "split completions"},
                             port, node[port].outstanding.size(), node[port].scenario.max_reads,
                             node[port].stall_reads,
                             (node[port].reads_done == 0) ? 0 :
                             node[port].read_cycles / node[port].reads_done,
                             node[port].tags_high_done, node[port].cpl_split));
  return used;
endfunction

// Egress segment utilization under the tray mix of reads, writes and completions. Every requester
// keeps up to 512 reads open with 10-bit tags, the host answers reads with completions split at
// its 64-byte Read Completion Boundary and the endpoints at 128 bytes, and the endpoints advertise
// infinite completion credits, as endpoints must. With against_floor the worst port is held to
// +util_floor=PERCENT, a figure that an earlier tree measured, instead of every port to the 90%
// target.
task automatic test_utilization_mix(bit against_floor = 0);
  int ports[$];
  real worst = 100.0;
  real floor_pct = 0.0;
  if (against_floor && !$value$plusargs("util_floor=%f", floor_pct)) begin
    kus_tb_log::error("no +util_floor=PERCENT given, so there is no floor to hold the mix to");
    return;
  end
  for (int p = 1; p < NUM_PORTS; p++) begin
    agent[p].dl.adv_hdr[CLS_CPL] = 0;
    agent[p].dl.adv_data[CLS_CPL] = 0;
  end
  bring_up();
  present_ports(ports);
  ports.push_front(0);
  foreach (ports[i]) begin
    node[ports[i]].tag_bits = 10;
    node[ports[i]].cpl_chunk = (ports[i] == 0) ? 64 : 128;
  end
  foreach (ports[i]) begin
    int targets[$];
    kus_tb_scn_tray tray = new();
    foreach (ports[j]) if (j != i) targets.push_back(ports[j]);
    start_scenario(ports[i], targets, tray, 0);
  end
  wait_cycles(3000);
  foreach (ports[i]) begin
    phy[ports[i]].clear_measure();
    phy[ports[i]].measure = 1;
    agent[ports[i]].credit_blocked = 0;
    agent[ports[i]].source_empty = 0;
    node[ports[i]].stall_reads = 0;
  end
  wait_cycles(20000);
  foreach (ports[i]) begin
    real used = mix_port_figure("UTILIZATION_MIX", ports[i], 20000);
    if (used < worst) worst = used;
    if (!against_floor && used < 90.0) begin
      kus_tb_log::error($sformatf("tray mix port %0d egress %0.1f%% under the 90%% target",
                                  ports[i], used));
    end
  end
  if (against_floor) begin
    $display("UTILIZATION_MIX egress = %0.1f%% (floor %0.1f%%, measured on an earlier tree)",
             worst, floor_pct);

    // Compare at the printed precision, so that a tree that measures the floor itself passes
    if ($rtoi(10.0 * worst + 0.5) < $rtoi(10.0 * floor_pct + 0.5)) begin
      kus_tb_log::error($sformatf({"tray mix worst port egress %0.1f%% under the %0.1f%% ",
                                   "that an earlier tree measured"}, worst, floor_pct));
    end
  end else begin
    $display("UTILIZATION_MIX egress = %0.1f%% (target 90%%)", worst);
  end
  stop_traffic();
  wait_idle(80000);
  foreach (ports[i]) begin
    if (node[ports[i]].tags_high_done == 0) begin
      kus_tb_log::error($sformatf("port %0d: no read with a 10-bit tag of 256 or more completed",
                                  ports[i]));
    end
    if (node[ports[i]].cpl_split == 0) begin
      kus_tb_log::error($sformatf("port %0d answered no read with split completions", ports[i]));
    end
  end
  check_credits_idle();
endtask

// Egress segment utilization of ports 0, 1 and 5 under memory reads and writes, both stacks at
// x16. Every partner offers 250 posted headers, 4,000 posted data credits, 120 non-posted headers
// and data credits and infinite completion credits, returns credits 30 cycles after it takes a
// TLP, acknowledges 20 cycles after a TLP, and answers each read at once with completions split
// at its 64-byte Read Completion Boundary.
task automatic test_utilization_rw();
  localparam int WARM_CYCLES = 1500;
  localparam int WINDOW_CYCLES = 20000;
  localparam int STEP_CYCLES = 5000;
  int ports[$] = '{0, 1, 5};
  real worst = 100.0;

  // Set the partners before their links come up
  for (int p = 0; p < NUM_PORTS; p++) begin
    kus_dl_ref dl = agent[p].dl;
    dl.adv_hdr[CLS_P] = 250;
    dl.adv_data[CLS_P] = 4000;
    dl.adv_hdr[CLS_NP] = 120;
    dl.adv_data[CLS_NP] = 120;
    dl.adv_hdr[CLS_CPL] = 0;
    dl.adv_data[CLS_CPL] = 0;
    dl.acknak_limit = 20;

    // A release delay of 29 puts the UpdateFC on the link 30 cycles after the partner took the
    // TLP, because the count starts at the next tick. An update period of 1 sends it at the
    // release, and the keepalive stays at the usual 16 periods of 60 cycles.
    dl.release_delay_min = 29;
    dl.release_delay_max = 29;
    dl.fc_update_period = 1;
    dl.keepalive_cycles = 960;
  end
  bring_up();

  // Check the links and the credits that each partner offers, within its scale factor
  foreach (ports[i]) begin
    int p = ports[i];
    kus_dl_ref dl = agent[p].dl;
    if ((p != 0 && !port_present(p)) || port_mode(p) != 0 || phy[p].lanes != 16 ||
        phy[p].speed != 5) begin
      kus_tb_log::error($sformatf("port %0d is not up at Gen5 x16 (%0d lanes, speed %0d)", p,
                                  phy[p].lanes, phy[p].speed));
      return;
    end
    kus_tb_log::info($sformatf("port %0d: partner offers P %0d/%0d NP %0d/%0d Cpl infinite", p,
                               partner_init[p][CLS_P][0], partner_init[p][CLS_P][1],
                               partner_init[p][CLS_NP][0], partner_init[p][CLS_NP][1]));
    for (int c = CLS_P; c <= CLS_NP; c++) begin
      longint hdr_slack = (longint'(1) << scale_shift(dl.own_hdr_scale[c])) - 1;
      longint data_slack = (longint'(1) << scale_shift(dl.own_data_scale[c])) - 1;
      if (partner_init[p][c][0] > dl.adv_hdr[c] ||
          partner_init[p][c][0] < dl.adv_hdr[c] - hdr_slack ||
          partner_init[p][c][1] > dl.adv_data[c] ||
          partner_init[p][c][1] < dl.adv_data[c] - data_slack) begin
        kus_tb_log::error($sformatf("port %0d class %0d: partner offers %0d/%0d, set to %0d/%0d",
                                    p, c, partner_init[p][c][0], partner_init[p][c][1],
                                    dl.adv_hdr[c], dl.adv_data[c]));
      end
    end
  end

  // Start every source
  foreach (ports[i]) begin
    node[ports[i]].tag_bits = 10;
    node[ports[i]].cpl_chunk = 64;
  end
  foreach (ports[i]) begin
    int targets[$];
    kus_tb_scn_rw mix = new();
    foreach (ports[j]) if (j != i) targets.push_back(ports[j]);
    start_scenario(ports[i], targets, mix, 0);
  end
  kus_tb_log::info($sformatf("sources started, %0d cycles of warm-up", WARM_CYCLES));
  wait_cycles(WARM_CYCLES);

  // Measure the window, reporting each step
  foreach (ports[i]) begin
    phy[ports[i]].clear_measure();
    phy[ports[i]].measure = 1;
    agent[ports[i]].credit_blocked = 0;
    agent[ports[i]].source_empty = 0;
    node[ports[i]].stall_reads = 0;
  end
  for (int done = STEP_CYCLES; done <= WINDOW_CYCLES; done += STEP_CYCLES) begin
    string line = "";
    wait_cycles(STEP_CYCLES);
    foreach (ports[i]) begin
      kus_tb_phy ph = phy[ports[i]];
      line = {line, $sformatf(" port %0d %0.1f%%", ports[i],
                              (ph.seg_slots == 0) ? 0.0 : 100.0 * ph.segs_used / ph.seg_slots)};
    end
    kus_tb_log::info($sformatf("%0d of %0d cycles measured:%s", done, WINDOW_CYCLES, line));
  end
  foreach (ports[i]) begin
    real used = mix_port_figure("UTILIZATION_RW", ports[i], WINDOW_CYCLES);
    if (used < worst) worst = used;
    if (node[ports[i]].stall_reads > 0) begin
      kus_tb_log::error($sformatf("port %0d: requester waited for an open read in %0d cycles",
                                  ports[i], node[ports[i]].stall_reads));
    end
  end
  $display("UTILIZATION_RW egress = %0.1f%% (target 90%%)", worst);
  if (worst < 90.0) begin
    kus_tb_log::error($sformatf("read and write mix egress %0.1f%% under the 90%% target",
                                worst));
  end

  // Drain and check the credits
  stop_traffic();
  kus_tb_log::info("sources stopped, draining");
  wait_idle(80000);
  foreach (ports[i]) begin
    if (node[ports[i]].cpl_split == 0) begin
      kus_tb_log::error($sformatf("port %0d answered no read with split completions", ports[i]));
    end
  end
  check_credits_idle();
endtask

// Scenario-driven random traffic between the host and ports 1 and 5, with a random mix per source
task automatic test_random_mix();
  kus_tb_scenario host = new("host");
  kus_tb_scenario nvme = new("port 1");
  kus_tb_scenario gpu = new("port 5");
  bring_up();
  start_scenario(0, '{1, 5}, host, 300);
  start_scenario(1, '{0, 5}, nvme, 300);
  start_scenario(5, '{0, 1}, gpu, 300);
  wait_generated(300000);
  wait_idle(80000);
  check_credits_idle();
endtask

// Stack reset alone in mid-traffic: +stack=N re-applies x16 to stack N while the other stack and
// the host keep exchanging traffic, then an APB access and a TLP in the first cycle after it
task automatic test_reset_stack_mid();
  localparam int RESET_CYCLES = 16;
  int stack;
  int other;
  int first_port;
  int other_port;
  int low_cycles = 0;
  int other_down_events;
  int first_id = -1;
  longint apply_cycle;
  longint end_cycle;
  longint other_bytes_to_host;
  longint host_bytes_to_other;
  logic [15:0] ctrl;
  kus_tlp junk;
  kus_dl_pkt junk_pkt;
  rx_dw_t junk_dws[$];
  kus_tb_request first_read;
  if (!$value$plusargs("stack=%d", stack)) stack = 2;
  other = 3 - stack;
  first_port = (stack == 1) ? 1 : 5;
  other_port = (other == 1) ? 1 : 5;
  ctrl = (stack == 1) ? 16'h0120 : 16'h0140;
  kus_tb_log::info($sformatf("stack %0d reset with traffic on stack %0d", stack, other));
  bring_up();

  // Traffic on both stacks and from the host to both
  start_traffic(0, '{first_port, other_port}, 40, 32, 0, 80);
  start_traffic(first_port, '{0}, 40, 32, 0, 60);
  start_traffic(other_port, '{0}, 40, 32, 0, 60);
  wait_cycles(3000);

  // Apply x16 again to the stack. Traffic to and from it may now vanish or end in UR
  node[0].gen_targets = '{other_port};
  node[first_port].gen_enable = 0;
  foreach (node[0].outstanding[t]) begin
    if (node[0].outstanding[t].dest_port == first_port) begin
      node[0].outstanding[t].is_cfg = 1;
      node[0].outstanding[t].may_be_lost = 1;
    end
  end
  foreach (node[first_port].outstanding[t]) begin
    node[first_port].outstanding[t].is_cfg = 1;
    node[first_port].outstanding[t].may_be_lost = 1;
  end
  foreach (e2e.expected_port[key]) if (e2e.expected_port[key] == first_port) e2e.mark_optional(key);
  other_down_events = 0;
  measure_start('{0, other_port});
  apb.write(ctrl, 32'(BIF_X16));
  apply_cycle = cycle;
  apb.write(ctrl, 32'h0000_0100 | 32'(BIF_X16));
  sb.bif_event(stack, int'(BIF_X16));
  kus_tb_log::info($sformatf("stack %0d apply of x16 at cycle %0d", stack, apply_cycle));

  // A frame for the stack's port, driven onto its receive stream throughout its reset
  junk = node[first_port].new_tlp();
  junk.fmt = FMT_4DW_D;
  junk.tlp_type = TYPE_MEM;
  junk.length = 1;
  junk.address = node[0].slice_base(first_port, 0) + 64'h8000;
  junk.first_be = 4'hF;
  junk.payload.push_back(32'hDEAD_0001);
  junk_pkt = new();
  junk_pkt.data = junk.link_frame(0);

  // Wait for the reset, then check every cycle of it
  while (phy[first_port].vif.phy_rst_n !== 1'b0) begin
    wait_cycles(1);
    if (agent[other_port].dl.state != REF_ACTIVE || agent[0].dl.state != REF_ACTIVE) other_down_events++;
    if (cycle - apply_cycle > 20000) begin
      kus_tb_log::error($sformatf("stack %0d never entered reset after the apply", stack));
      return;
    end
  end
  kus_tb_log::info($sformatf("stack %0d in reset %0d cycles after the apply", stack,
                             cycle - apply_cycle));

  // Stop the host's requests and hold its completions for the other stack's reads, so that the
  // read below is alone in the host's transmit queue when the reset ends
  node[0].gen_enable = 0;
  node[0].hold_cpl = 1;
  while (phy[first_port].vif.phy_rst_n === 1'b0) begin
    low_cycles++;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if ((p - 1) / 4 + 1 != stack || !port_present(p)) continue;
      for (int j = 0; j < 4; j++) begin
        if (j < phy[p].vif.slot_segs && phy[p].vif.tx[j].valid !== 1'b0) begin
          kus_tb_log::error($sformatf("port %0d: transmit segment %0d valid in the stack reset", p, j));
        end
      end
    end
    if (junk_dws.size() == 0) pkt_to_dws(junk_pkt, junk_dws);
    for (int d = 0; d < RX_BEAT_DWS; d++) begin
      phy[first_port].vif.rx[d] = (junk_dws.size() > 0) ? junk_dws.pop_front() : '0;
    end

    // Set up an APB read and queue a host read so that both meet the first cycle after the reset
    if (low_cycles == RESET_CYCLES) begin
      apb_vif.psel = 1'b1;
      apb_vif.penable = 1'b0;
      apb_vif.pwrite = 1'b0;
      apb_vif.paddr = 16'h0000;
      kus_tb_log::info($sformatf("host read queued behind %0d TLPs, host link %s",
                                 agent[0].dl.tx_queue.size(), agent[0].dl.state.name()));
      first_read = node[0].read_mem(node[first_port].slice_base(0, 0), 1, first_port, 1);
      if (first_read != null) first_id = agent[0].next_id - 1;
    end
    wait_cycles(1);
    if (agent[other_port].dl.state != REF_ACTIVE || agent[0].dl.state != REF_ACTIVE) other_down_events++;
    if (low_cycles > 4 * RESET_CYCLES) begin
      kus_tb_log::error($sformatf("stack %0d still in reset after %0d cycles", stack, low_cycles));
      break;
    end
  end
  end_cycle = cycle;

  // First cycle after the reset: the APB access phase, and the host read on port 0's stream
  apb_vif.penable = 1'b1;
  if (apb_vif.psel !== 1'b1) kus_tb_log::error("APB setup phase was not placed before the reset ended");
  #0.1;
  if (apb_vif.pready !== 1'b1 || apb_vif.prdata !== 32'h4B55_0100) begin
    kus_tb_log::error($sformatf("APB read in the first cycle after the stack reset: PREADY %b, ID %08h",
                                apb_vif.pready, apb_vif.prdata));
  end
  wait_cycles(1);
  apb_vif.psel = 1'b0;
  apb_vif.penable = 1'b0;
  if (first_read == null) begin
    kus_tb_log::error("no tag free for the read after the stack reset");
  end else if (!agent[0].start_cycle.exists(first_id) || agent[0].start_cycle[first_id] != end_cycle) begin
    kus_tb_log::error($sformatf("the host read to port %0d did not start in cycle %0d, the first after the reset (started in %0d)",
                                first_port, end_cycle,
                                agent[0].start_cycle.exists(first_id) ? agent[0].start_cycle[first_id] : -1));
  end else begin
    kus_tb_log::info($sformatf("host read to port %0d started in cycle %0d, the first after the reset",
                               first_port, end_cycle));
  end
  node[0].hold_cpl = 0;
  node[0].release_held();
  kus_tb_log::info($sformatf("stack %0d held in reset for %0d cycles", stack, low_cycles));
  if (low_cycles != RESET_CYCLES) begin
    kus_tb_log::error($sformatf("stack %0d held in reset for %0d cycles, the specification gives %0d",
                                stack, low_cycles, RESET_CYCLES));
  end

  // The other stack and the host kept their links and their traffic
  node[0].gen_enable = 1;
  wait_cycles(200);
  other_bytes_to_host = phy[0].tx_bytes;
  host_bytes_to_other = phy[other_port].tx_bytes;
  void'(measure_stop('{0, other_port}));
  kus_tb_log::info($sformatf("from the apply to 200 cycles after the reset: %0d bytes to the host, %0d to port %0d",
                             phy[0].tx_bytes, phy[other_port].tx_bytes, other_port));
  if (other_down_events != 0) begin
    kus_tb_log::error($sformatf("port 0 or port %0d left DL_Active during the stack %0d reset",
                                other_port, stack));
  end
  if (phy[0].tx_bytes == 0 || phy[other_port].tx_bytes == 0) begin
    kus_tb_log::error($sformatf("traffic between the host and port %0d stopped during the stack %0d reset",
                                other_port, stack));
  end

  // The stack trains again and takes traffic
  apb_wait_bit(ctrl + 16'h4, 0, 1'b0, 20000, $sformatf("stack %0d BUSY", stack));
  wait_active('{first_port});
  program_bridge(first_port);
  stop_traffic();
  wait_idle(80000);

  // Writes to the stack before its reset may or may not have landed, so its memory starts afresh
  node[first_port].mem.delete();
  node[first_port].reads_in_block.delete();
  foreach (node[0].shadow[addr]) if (node[first_port].owns(addr)) node[0].shadow.delete(addr);
  host_write_read(first_port, 16, 8);
  start_traffic(0, '{first_port, other_port}, 40, 32, 200);
  start_traffic(first_port, '{0, other_port}, 40, 32, 200);
  wait_generated(200000);
  wait_idle(80000);
  check_credits_idle();
endtask

// Press the attention button of port p for a few cycles
task automatic press_button(int port);
  phy[port].vif.attn_btn = 1'b1;
  wait_cycles(8);
  phy[port].vif.attn_btn = 1'b0;
  wait_cycles(8);
endtask

// MSI of a downstream bridge on each rise of its hot-plug interrupt condition, with host traffic
task automatic test_hotplug_msi();
  int msi_before;
  bring_up();
  start_traffic(0, '{1, 5}, 40, 32, 200);
  start_traffic(5, '{0}, 40, 32, 200);

  // Clear Slot Status of bridge 1, then enable the button event and the interrupt
  cfg_write(INT_BUS, 0, 12'h078, 32'h011B_0000, 4'hC);
  cfg_write(INT_BUS, 0, 12'h078, 32'h0000_0021, 4'h3);
  wait_cycles(100);
  if (node[0].msi_seen != 0) kus_tb_log::error("MSI before any enabled slot event");

  // First press raises the condition, a second press with the bit still set does not
  msi_before = node[0].msi_seen;
  press_button(1);
  wait_cycles(300);
  if (node[0].msi_seen != msi_before + 1) begin
    kus_tb_log::error($sformatf("%0d MSIs after the first button press, expected 1",
                                node[0].msi_seen - msi_before));
  end
  press_button(1);
  wait_cycles(300);
  if (node[0].msi_seen != msi_before + 1) begin
    kus_tb_log::error("MSI for a press while Attention Button Pressed was still set");
  end

  // Clearing the bit drops the condition, and the next press raises it again. The model learns
  // of the write only when its Ack reaches the host, which can follow the completion.
  cfg_write(INT_BUS, 0, 12'h078, 32'h0001_0000, 4'h4);
  wait_cycles(300);
  press_button(1);
  wait_cycles(300);
  if (node[0].msi_seen != msi_before + 2) begin
    kus_tb_log::error($sformatf("%0d MSIs after the press that followed the clear, expected 2",
                                node[0].msi_seen - msi_before));
  end

  // Without MSI Enable the rise sends nothing, and nothing is sent for it later
  cfg_write(INT_BUS, 0, 12'h078, 32'h0001_0000, 4'h4);
  cfg_write(INT_BUS, 0, 12'h048, 32'h0000_0000, 4'h4);
  wait_cycles(300);
  press_button(1);
  wait_cycles(300);
  cfg_write(INT_BUS, 0, 12'h048, 32'h0001_0000, 4'h4);
  wait_cycles(300);
  if (node[0].msi_seen != msi_before + 2) kus_tb_log::error("MSI sent while MSI Enable was clear");
  kus_tb_log::info($sformatf("bridge 1 sent %0d MSIs", node[0].msi_seen - msi_before));
  wait_generated(200000);
  wait_idle();
  check_credits_idle();
endtask

// Count the ERR_NONFATAL messages the host received since a mark
function int nonfatal_seen();
  int count = 0;
  foreach (node[0].order_log[i]) begin
    if (node[0].order_log[i].is_msg() && hdr_msg_code(node[0].order_log[i].hdr) == MSG_ERR_NONFATAL)
      count++;
  end
  return count;
endfunction

// Unsupported requests reported by ERR_NONFATAL from bridge 0 and from bridge 1
task automatic test_error_msg();
  logic [31:0] control;
  kus_tb_request req;
  int seen_earlier;
  bring_up();
  node[0].log_order = 1;

  // Without reporting enabled a UR sends no message
  req = node[0].read_mem(64'h7000_0000, 1, 0, 1);
  wait_idle();
  if (nonfatal_seen() != 0) kus_tb_log::error("ERR_NONFATAL with error reporting disabled");

  // Bridge 0 with Non-Fatal and Unsupported Request Reporting Enable
  cfg_read(B0_BUS, 0, 12'h068, control);
  cfg_write(B0_BUS, 0, 12'h068, control | 32'h0000_000A, 4'h1);
  wait_cycles(300);
  seen_earlier = nonfatal_seen();
  req = node[0].read_mem(64'h7000_0000, 1, 0, 1);
  wait_idle();
  if (nonfatal_seen() != seen_earlier + 1) begin
    kus_tb_log::error($sformatf("%0d ERR_NONFATAL for a UR at bridge 0, expected 1",
                                nonfatal_seen() - seen_earlier));
  end

  // Bridge 1 reports only with SERR# Enable in bridge 0's Bridge Control
  cfg_read(INT_BUS, 0, 12'h068, control);
  cfg_write(INT_BUS, 0, 12'h068, control | 32'h0000_000A, 4'h1);
  wait_cycles(300);
  seen_earlier = nonfatal_seen();
  req = node[1].read_mem(mem_base(1) + 64'h100, 1, 1, 1);
  wait_idle();
  if (nonfatal_seen() != seen_earlier) kus_tb_log::error("ERR_NONFATAL of bridge 1 without SERR# Enable of bridge 0");
  cfg_write(B0_BUS, 0, 12'h03C, 32'h0002_0000, 4'h4);
  wait_cycles(300);
  req = node[1].read_mem(mem_base(1) + 64'h100, 1, 1, 1);
  wait_idle();
  if (nonfatal_seen() != seen_earlier + 1) begin
    kus_tb_log::error($sformatf("%0d ERR_NONFATAL for a UR at bridge 1, expected 1",
                                nonfatal_seen() - seen_earlier));
  end
  kus_tb_log::info($sformatf("host received %0d ERR_NONFATAL messages", nonfatal_seen()));
  check_credits_idle();
endtask

// DR-1: every TLP with TD set, the partner spends every credit at once against a stalled egress
task automatic test_dr1();
  kus_tb_request reads[$];
  bring_up();

  // Reads from the host whose completions port 1 holds back
  node[1].hold_cpl = 1;
  node[1].cpl_td_pct = 100;
  for (int i = 0; i < 256; i++) begin
    kus_tb_request req;
    while (!agent[0].queue_room() || node[0].outstanding.size() >= 256) wait_cycles(1);
    req = node[0].read_mem(node[1].slice_base(0, 0) + 64'(64 * i), 16, 1);
    reads.push_back(req);
  end
  while (node[1].held.size() < 256) wait_cycles(16);
  kus_tb_log::info("256 completions held at port 1");

  // Stall port 0's egress, then spend every credit of port 1 at once
  phy[0].ready_pct = 0;
  wait_cycles(50);
  node[1].release_held();
  for (int i = 0; i < 256; i++) begin
    node[1].write_mem(node[0].slice_base(1, 0) + 64'(128 * i), 32, 0, 1);
  end
  for (int i = 0; i < 64; i++) void'(node[1].write_io(IO_HOST + 32'(4 * i), $urandom, 0));
  while (agent[1].dl.tx_queue.size() > 0) begin
    wait_cycles(16);
    if (agent[1].dl.state != REF_ACTIVE) break;
  end
  kus_tb_log::info($sformatf("port 1 spent its credits: %0d TLPs sent", agent[1].dl.tlps_sent));
  wait_cycles(2000);
  phy[0].ready_pct = 100;
  wait_idle(80000);
  check_credits_idle();
endtask

// DR-2: bad LCRC on the first of four TLPs in one beat
task automatic test_dr2();
  int ids[$];
  bring_up();
  wait_idle();
  node[1].log_order = 1;
  node[1].order_log.delete();
  for (int round = 0; round < 4; round++) begin
    wait_cycles(300);
    agent[0].dl.corrupt_next_tlps = 1;
    ids.delete();
    for (int i = 0; i < 4; i++) begin
      node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * (4 * round + i)), 1, 1);
      ids.push_back(agent[0].dl.tx_queue[agent[0].dl.tx_queue.size()-1].id);
    end
    wait_cycles(40);
    foreach (ids[i]) begin
      if (!agent[0].start_cycle.exists(ids[i]) ||
          agent[0].start_cycle[ids[i]] != agent[0].start_cycle[ids[0]]) begin
        kus_tb_log::error("the four TLPs did not start in one beat");
      end
    end
    wait_idle();
  end
  if (node[1].order_log.size() != 16) begin
    kus_tb_log::error($sformatf("%0d writes delivered at port 1, expected 16", node[1].order_log.size()));
  end
  foreach (node[1].order_log[i]) begin
    if (hdr_addr(node[1].order_log[i].hdr) != node[1].slice_base(0, 0) + 64'(512 * i)) begin
      kus_tb_log::error($sformatf("write %0d delivered out of order", i));
    end
  end
  if (agent[0].dl.naks_received < 4) begin
    kus_tb_log::error($sformatf("%0d Naks received for 4 bad TLPs", agent[0].dl.naks_received));
  end
  begin
    logic [31:0] status;
    apb.read(16'h0400, status);
    if (!status[0]) kus_tb_log::error($sformatf("PORT0_ERR_STATUS %08h without BAD_TLP", status));
  end
  check_credits_idle();
endtask

// DR-14: an IDO completion must not pass a posted write of its own completer
task automatic test_dr14();
  kus_tb_request req;
  agent[0].dl.adv_hdr = '{1, 64, 320};
  agent[0].dl.adv_data = '{64, 64, 1152};
  bring_up();
  wait_idle();
  node[0].log_order = 1;

  // Hold the host's posted credits: its one header is taken by a write that stays unreleased
  agent[0].dl.release_delay_max = 1000000;
  node[1].write_mem(node[0].slice_base(1, 0), 1, 0);
  wait_cycles(400);
  node[0].order_log.delete();

  // The host reads from port 1, which answers with a posted write first and then an IDO completion
  node[1].cpl_ido = 1;
  node[1].hold_cpl = 1;
  req = node[0].read_mem(node[1].slice_base(0, 0), 1, 1);
  while (node[1].held.size() == 0) wait_cycles(4);
  node[1].write_mem(node[0].slice_base(1, 0) + 64'h200, 1, 0);
  wait_cycles(50);
  node[1].release_held();
  wait_cycles(1500);
  foreach (node[0].order_log[i]) begin
    if (node[0].order_log[i].is_cpl()) begin
      kus_tb_log::error("IDO completion passed a posted write of its own completer (DR-14)");
    end
  end

  // Return the credits and check the order
  agent[0].dl.release_delay_max = 40;
  foreach (agent[0].dl.release_when[i]) agent[0].dl.release_when[i] = 0;
  wait_idle();
  if (node[0].order_log.size() < 2 || !node[0].order_log[0].is_mem_write()) begin
    kus_tb_log::error("the posted write did not arrive ahead of the IDO completion");
  end
endtask

// DR-15: after saturating random traffic every credit is back and usable in full
task automatic test_dr15();
  int ports[$];
  bring_up();
  present_ports(ports);
  ports.push_front(0);
  foreach (ports[i]) begin
    int targets[$];
    foreach (ports[j]) if (j != i) targets.push_back(ports[j]);
    start_traffic(ports[i], targets, 30, 128, 400, 100);
  end
  wait_generated(300000);
  wait_idle(80000);
  check_credits_idle();

  // Spend the whole posted credit of port 1's partner with no UpdateFC in between
  begin
    longint hdrs = agent[1].dl.advertised[CLS_P].hdr - agent[1].dl.received[CLS_P].hdr;
    longint datas = agent[1].dl.advertised[CLS_P].data - agent[1].dl.received[CLS_P].data;
    int count;
    int seen_start = node[1].writes_seen;
    agent[1].dl.release_delay_max = 1000000;
    count = int'((hdrs < datas / 2) ? hdrs : datas / 2);
    kus_tb_log::info($sformatf("port 1 offers %0d headers and %0d data credits; sending %0d writes",
                               hdrs, datas, count));
    for (int i = 0; i < count; i++) begin
      while (!agent[0].queue_room()) wait_cycles(1);
      node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * (i % 128)) + 64'h8000 * (i / 128),
                        8, 1);
    end
    wait_cycles(4000);
    if (node[1].writes_seen - seen_start != count) begin
      kus_tb_log::error($sformatf("%0d of %0d writes reached port 1 on its full credit (DR-15)",
                                  node[1].writes_seen - seen_start, count));
    end
    agent[1].dl.release_delay_max = 40;
    foreach (agent[1].dl.release_when[i]) agent[1].dl.release_when[i] = 0;
  end
  wait_idle();
endtask

// ASPM L1 requested by the card on port 5, then woken by host traffic
task automatic test_l1();
  int waited = 0;
  bring_up();
  cfg_write(INT_BUS, 4, 12'h070, 32'h0000_0002, 4'h1);
  wait_idle();

  // The card asks until the switch acknowledges
  while (agent[5].pm_req_acks_seen == 0 && waited < 3000) begin
    agent[5].request_aspm_l1();
    wait_cycles(16);
    waited += 16;
  end
  if (agent[5].pm_req_acks_seen == 0) begin
    kus_tb_log::error("port 5: no PM_Request_Ack for PM_Active_State_Request_L1");
    return;
  end
  kus_tb_log::info("port 5: PM_Request_Ack received");
  waited = 0;
  while (phy[5].vif.l1 !== 1'b1 && waited < 2000) begin
    wait_cycles(4);
    waited += 4;
  end
  if (phy[5].vif.l1 !== 1'b1) begin
    kus_tb_log::error("port 5: the switch never took the link to L1");
    return;
  end
  wait_cycles(200);

  // Host traffic for port 5 wakes the link
  for (int i = 0; i < 4; i++) begin
    logic [63:0] addr = node[5].slice_base(0, 0) + 64'(512 * i);
    node[0].write_mem(addr, 16, 5);
    void'(node[0].read_mem(addr, 16, 5));
  end
  wait_idle();
  if (phy[5].l1_entries == 0) kus_tb_log::error("port 5: L1 never entered");
  if (phy[5].vif.l1 === 1'b1 && node[5].writes_seen < 4) kus_tb_log::error("port 5: still in L1");
  kus_tb_log::info($sformatf("port 5: %0d L1 entries, %0d writes received after wake-up",
                             phy[5].l1_entries, node[5].writes_seen));
endtask

// Start measuring link bytes on a set of ports
function void measure_start(int ports[$]);
  foreach (ports[i]) begin
    phy[ports[i]].clear_measure();
    phy[ports[i]].measure = 1;
  end
endfunction

// Stop measuring and return the bytes the switch sent on those ports
function longint measure_stop(int ports[$]);
  longint total = 0;
  foreach (ports[i]) begin
    phy[ports[i]].measure = 0;
    total += phy[ports[i]].tx_bytes;
  end
  return total;
endfunction

// Report a disturbed window against an undisturbed one and check the 90% target
function void report_disturbance(string what, longint undisturbed, longint disturbed);
  real share = (undisturbed == 0) ? 0.0 : 100.0 * disturbed / undisturbed;
  kus_tb_log::info($sformatf("%s: %0d bytes undisturbed, %0d bytes disturbed", what, undisturbed,
                             disturbed));
  $display("DISTURBANCE %s = %0.1f%% of undisturbed (target 90%%)", what, share);
  if (undisturbed == 0) begin
    kus_tb_log::error($sformatf("%s: no traffic in the undisturbed window", what));
  end
  else if (share < 90.0) begin
    kus_tb_log::error($sformatf("%s: other paths kept %0.1f%% of their throughput, under 90%%",
                                what, share));
  end
endfunction

// Offered load of a source over a window, as a share of its link rate
function real offered_pct(int port, longint bytes, int cycles);
  return 100.0 * 1000.0 * bytes / (phy[port].rate_milli() * real'(cycles));
endfunction

// Wait for a bit of an APB register to reach a value
task automatic apb_wait_bit(logic [15:0] addr, int bit_index, bit value, int limit, string what);
  logic [31:0] data;
  int waited = 0;
  forever begin
    apb.read(addr, data);
    if (data[bit_index] == value) break;
    wait_cycles(16);
    waited += 16;
    if (waited > limit) begin
      kus_tb_log::error($sformatf("%s: %04h bit %0d still %b after %0d cycles", what, addr,
                                  bit_index, data[bit_index], limit));
      break;
    end
  end
endtask

// Keys of posted writes for a port that were not delivered
function void undelivered_writes(int port, ref bit keys[string]);
  foreach (e2e.expected_port[key]) begin
    if (e2e.expected_port[key] == port && e2e.delivered[key] == 0) keys[key] = 1;
  end
endfunction

// A request seen by a node's order log
function bit node_saw(int port, kus_tb_request req);
  foreach (node[port].order_log[i]) begin
    kus_tb_rx rx = node[port].order_log[i];
    if (rx.is_cpl() || rx.is_msg()) continue;
    if (hdr_addr(rx.hdr) == req.addr && hdr_byte(rx.hdr, 6) == 8'(req.tag) &&
        hdr_byte(rx.hdr, 4) == hdr_byte(req.hdr, 4) &&
        hdr_byte(rx.hdr, 5) == hdr_byte(req.hdr, 5)) begin
      return 1;
    end
  end
  return 0;
endfunction

// DR-7 and R2-4: the card on port 1 is pulled under host traffic, then a new card is inserted.
// +contain=1 enables containment on presence loss through CONTAIN_CTRL.
task automatic test_surprise_down();
  localparam int WINDOW = 4096;
  int contain;
  kus_tb_request snapshot[$];
  kus_tb_request later[$];
  bit stale[string];
  longint undisturbed;
  longint disturbed;
  longint down_cycle;
  int ur_count;
  logic [31:0] data;
  if (!$value$plusargs("contain=%d", contain)) contain = 0;
  kus_tb_log::info($sformatf("surprise down of port 1, containment %s", contain ? "on" : "off"));
  bring_up();
  watch_handover(1);
  if (contain) begin
    apb.write(16'h00C0, 32'h0000_0002);
    apb.expect_read(16'h00C0, 32'h0000_0002, "CONTAIN_CTRL");
  end

  // Host reads and writes to port 1 and port 5, port 1 slow so that its queues fill
  node[1].log_order = 1;
  phy[1].ready_pct = 15;
  start_traffic(0, '{1, 5}, 50, 32, 0, 100);
  start_traffic(5, '{0}, 30, 32, 0, 60);
  wait_cycles(2000);
  measure_start('{5});
  wait_cycles(WINDOW);
  undisturbed = measure_stop('{5});
  kus_tb_log::info($sformatf("undisturbed: %0d bytes to port 5 in %0d cycles, %0d requests open",
                             undisturbed, WINDOW, node[0].outstanding.size()));

  // Pull the card. A request open toward port 1 may end in UR, or in success if the card had it
  node[0].gen_targets = '{5};
  foreach (node[0].outstanding[tag]) begin
    if (node[0].outstanding[tag].dest_port == 1 && !node[0].outstanding[tag].is_cfg) begin
      node[0].outstanding[tag].is_cfg = 1;
      snapshot.push_back(node[0].outstanding[tag]);
    end
  end
  measure_start('{5});
  phy[1].vif.card_present = 1'b0;
  if (contain) begin
    sb.port_event(1, "contained");
    note_containment(COV_CONTAIN_PRESENCE);
  end
  kus_tb_log::info($sformatf("card on port 1 pulled with %0d host requests to it open",
                             snapshot.size()));
  while (phy[1].vif.linkup === 1'b1) wait_cycles(1);
  down_cycle = cycle;
  kus_tb_log::info($sformatf("port 1 PL_LinkUp low at cycle %0d", down_cycle));

  // Later host requests to the removed card
  wait_cycles(200);
  for (int i = 0; i < 4; i++) begin
    logic [63:0] addr = node[1].slice_base(0, 0) + 64'h8000 + 64'(512 * i);
    while (!agent[0].queue_room()) wait_cycles(1);
    later.push_back(node[0].read_mem(addr, 8, 1, 1));
    node[0].write_mem(addr + 64'h100, 8, 1);
  end

  // Every queued request is answered within the bound, and one already sent counts as sent
  while (cycle < down_cycle + WINDOW) wait_cycles(1);
  disturbed = measure_stop('{5});
  ur_count = check_flushed(0, 1, snapshot, down_cycle, "surprise down");
  if (ur_count == 0) kus_tb_log::error("no request queued for port 1 was left to answer with UR");
  foreach (later[i]) begin
    if (later[i] != null && !later[i].done) begin
      kus_tb_log::error($sformatf("later read tag %0d to the removed card not answered",
                                  later[i].tag));
      later[i].may_be_lost = 1;
    end
  end
  report_disturbance("surprise_down", undisturbed, disturbed);

  // Status of the port
  apb.read(16'h0410, data);
  kus_tb_log::info($sformatf("PORT1_ERR_STATUS %08h", data));
  if (!contain && !data[9]) kus_tb_log::error("SURPRISE_DOWN not set at port 1");
  if (contain) begin
    apb.expect_read(16'h00CC, 32'h0000_0002, "CONTAIN_STATUS");
    apb.expect_read(16'h00D0, 32'h0000_0002, "CONTAIN_REASON", 32'h3);
  end

  // Writes for the old card are discarded and must never reach the new one
  undelivered_writes(1, stale);
  foreach (stale[key]) e2e.mark_optional(key);
  kus_tb_log::info($sformatf("%0d host writes for port 1 discarded or lost", stale.size()));
  node[1].mem.delete();
  foreach (node[0].shadow[addr]) if (node[1].owns(addr)) node[0].shadow.delete(addr);
  node[1].order_log.delete();
  phy[1].ready_pct = 100;

  // Insert a new card, then release containment
  wait_cycles(100);
  phy[1].vif.card_present = 1'b1;
  if (contain) begin
    wait_cycles(200);
    if (phy[1].vif.linkup === 1'b1) kus_tb_log::error("port 1 trained while contained");
    apb.write(16'h00C8, 32'h0000_0002);
    sb.port_event(1, "released");
    apb.expect_read(16'h00CC, 32'h0000_0000, "CONTAIN_STATUS after release");
  end
  wait_active('{1});
  wait_cycles(500);
  foreach (node[1].order_log[i]) begin
    if (!node[1].order_log[i].is_msg()) begin
      kus_tb_log::error($sformatf("new card on port 1 received %s from before",
                                  node[1].order_log[i].describe()));
    end
  end

  // Fresh traffic to the new card in a slice nothing used before
  for (int i = 0; i < 16; i++) begin
    logic [63:0] addr = node[1].slice_base(15, 0) + 64'(512 * i);
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(addr, 16, 1);
    void'(node[0].read_mem(addr, 16, 1));
  end
  stop_traffic();
  wait_idle(60000);
  foreach (node[1].order_log[i]) begin
    kus_tb_rx rx = node[1].order_log[i];
    logic [63:0] addr = hdr_addr(rx.hdr);
    if (rx.is_msg() || rx.is_cpl()) continue;
    if (addr < node[1].slice_base(15, 0) || addr >= node[1].slice_base(15, 0) + SLICE) begin
      kus_tb_log::error($sformatf("new card on port 1 received %s from before the pull",
                                  rx.describe()));
    end
  end
  kus_tb_log::info($sformatf("new card on port 1 received %0d TLPs, all issued after insertion",
                             node[1].order_log.size()));
  check_credits_idle();
endtask

// Apply a mode to stack 2 and wait until it is in force with its links active
task automatic apply_stack2(bif_e mode, output int change_cycles);
  longint start = cycle;
  int ports[$];
  logic [31:0] data;
  // Write the mode first and apply it in a second write
  apb.write(16'h0140, 32'(mode));
  apb.write(16'h0140, 32'h0000_0100 | 32'(mode));
  start_change();
  wait_change_ingress();
  sb.bif_event(2, int'(mode));
  end_change();
  kus_tb_log::info($sformatf("stack 2 apply of mode %s", mode.name()));
  apb_wait_bit(16'h0144, 0, 1'b0, 20000, "stack 2 BUSY");
  apb.read(16'h0144, data);
  if (data[1] || data[5:4] != 2'(mode) || data[9:8] != 2'(mode)) begin
    kus_tb_log::error($sformatf("STACK2_STATUS %08h after the apply of mode %0d", data, mode));
  end
  kus_tb_log::info($sformatf("stack 2 BUSY clear after %0d cycles", cycle - start));
  for (int p = 5; p <= 8; p++) if (port_present(p)) ports.push_back(p);
  wait_active(ports);
  change_cycles = int'(cycle - start);
  kus_tb_log::info($sformatf("stack 2 ports %p active %0d cycles after the apply", ports,
                             change_cycles));
endtask

// Change stack 2 and enumerate its bridges while port 0 and port 1 exchange traffic, then compare
// port 0 to port 1 over the change with an equal window after it
task automatic measure_stack2_change(bif_e mode, int ports[$], logic [15:0] link_status);
  longint undisturbed;
  longint disturbed;
  longint start;
  int change;
  int length;
  start_traffic(0, '{1}, 20, 32, 0, 100);
  start_traffic(1, '{0}, 20, 32, 0, 100);
  wait_cycles(2000);

  // Apply and enumerate, measuring throughout
  measure_start('{1, 0});
  start = cycle;
  apply_stack2(mode, change);
  foreach (ports[i]) begin
    if (!port_present(ports[i])) begin
      kus_tb_log::error($sformatf("port %0d absent in %s", ports[i], mode.name()));
    end else begin
      program_bridge(ports[i]);
      cfg_expect(INT_BUS, ports[i] - 1, 12'h070, {link_status, 16'h0}, 32'h33FF_0000,
                 $sformatf("bridge %0d link status in %s", ports[i], mode.name()));
    end
  end
  length = int'(cycle - start);
  void'(measure_stop('{1, 0}));
  disturbed = phy[1].tx_bytes;
  kus_tb_log::info($sformatf("change to %s: links active after %0d cycles, enumerated after %0d",
                             mode.name(), change, length));
  kus_tb_log::info($sformatf("change to %s: %0d bytes to port 1, host offered %0.1f%% of its link",
                             mode.name(), disturbed, offered_pct(0, phy[0].rx_bytes, length)));

  // Undisturbed window of the same length under the same load
  measure_start('{1, 0});
  wait_cycles(length);
  void'(measure_stop('{1, 0}));
  undisturbed = phy[1].tx_bytes;
  kus_tb_log::info($sformatf("undisturbed: %0d bytes to port 1 in %0d cycles, host offered %0.1f%%",
                             undisturbed, length, offered_pct(0, phy[0].rx_bytes, length)));
  report_disturbance("rebifurcate", undisturbed, disturbed);
  stop_traffic();
endtask

// Writes and read-back from the host to one port
task automatic host_write_read(int port, int dws, int count);
  int writes_start = node[port].writes_seen;
  for (int i = 0; i < count; i++) begin
    logic [63:0] addr = node[port].slice_base(0, 0) + 64'(512 * i);
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(addr, dws, port);
    void'(node[0].read_mem(addr, dws, port));
  end
  wait_idle(60000);
  kus_tb_log::info($sformatf("port %0d (x%0d): %0d writes and %0d reads received", port,
                             phy[port].lanes, node[port].writes_seen, node[port].reads_seen));
  if (node[port].writes_seen - writes_start != count) begin
    kus_tb_log::error($sformatf("port %0d received %0d of %0d writes", port,
                                node[port].writes_seen - writes_start, count));
  end
endtask

// Requirements priority 4: stack 2 goes x16, 4x4, 2x8 while ports 0 and 1 exchange traffic
task automatic test_rebifurcate();
  bring_up();

  // To 4x4, then traffic to one x4 port
  measure_stack2_change(BIF_X4, '{5, 6, 7, 8}, 16'h3045);
  host_write_read(6, 16, 16);

  // To 2x8, then traffic to one x8 port
  measure_stack2_change(BIF_X8, '{5, 7}, 16'h3085);
  if (port_present(6) || port_present(8)) kus_tb_log::error("ports 6 or 8 present in 2x8");
  host_write_read(7, 32, 16);
  check_credits_idle();
endtask

// Port 1 retrains to x8 and back with PL_LinkUp held, port 5 drops its link and returns
task automatic test_retrain_width();
  localparam int WINDOW = 3000;
  longint undisturbed;
  longint disturbed;
  longint start;
  longint share_hdr[NUM_CLS];
  longint share_data[NUM_CLS];
  bring_up();

  // Port 1 retrains while the host writes to port 5 and port 1 writes to the host
  start_traffic(0, '{5}, 0, 32, 0, 100);
  start_traffic(1, '{0}, 0, 32, 0, 100);
  wait_cycles(1500);
  measure_start('{5});
  phy[0].clear_measure();
  wait_cycles(WINDOW);
  undisturbed = measure_stop('{5});
  kus_tb_log::info($sformatf({"offered load: host %0.1f%% of its link to port 5, ",
                              "port 1 %0.1f%% of its ",
                              "link to the host, writes of 1 to 32 DW"},
                             offered_pct(0, phy[0].rx_bytes, WINDOW),
                             offered_pct(1, phy[1].rx_bytes, WINDOW)));
  measure_start('{5});
  start = cycle;
  phy[1].request_retrain(8, 5);
  while (phy[1].state != PHY_L0 || phy[1].lanes != 8) wait_cycles(1);
  kus_tb_log::info($sformatf("Recovery time %0d cycles: port 1 at x%0d after %0d cycles, link held",
                             phy[1].recovery_cycles, phy[1].lanes, cycle - start));
  cfg_expect(INT_BUS, 0, 12'h070, {16'h3085, 16'h0}, 32'h33FF_0000, "bridge 1 link status at x8");
  wait_cycles(200);
  phy[1].request_retrain(16, 5);
  while (phy[1].state != PHY_L0 || phy[1].lanes != 16) wait_cycles(1);
  kus_tb_log::info($sformatf("port 1 back at x16 after %0d cycles", cycle - start));
  if (phy[1].link_ups != 1) kus_tb_log::error("port 1 dropped PL_LinkUp during a width change");
  while (cycle < start + WINDOW) wait_cycles(1);
  disturbed = measure_stop('{5});
  report_disturbance("retrain", undisturbed, disturbed);
  stop_traffic();
  wait_idle(60000);

  // Port 5 drops its link and returns while the host writes to port 1
  foreach (share_hdr[c]) begin
    share_hdr[c] = init_hdr[5][c];
    share_data[c] = init_data[5][c];
  end
  start_traffic(0, '{1}, 0, 32, 0, 100);
  start_traffic(5, '{0}, 0, 32, 0, 100);
  wait_cycles(1500);
  measure_start('{1});
  phy[0].clear_measure();
  wait_cycles(WINDOW);
  undisturbed = measure_stop('{1});
  kus_tb_log::info($sformatf("offered load: host %0.1f%% of its link to port 1, port 5 %0.1f%%",
                             offered_pct(0, phy[0].rx_bytes, WINDOW),
                             offered_pct(5, phy[5].rx_bytes, WINDOW)));
  measure_start('{1});
  start = cycle;
  phy[5].request_retrain(16, 5, 1);
  while (agent[5].dl.state == REF_ACTIVE) wait_cycles(1);
  kus_tb_log::info($sformatf("port 5 left DL_Active after %0d cycles", cycle - start));
  wait_active('{5});
  kus_tb_log::info($sformatf("Recovery time %0d cycles: port 5 back in DL_Active after %0d cycles",
                             phy[5].recovery_cycles, cycle - start));
  while (cycle < start + WINDOW) wait_cycles(1);
  disturbed = measure_stop('{1});
  report_disturbance("retrain", undisturbed, disturbed);
  stop_traffic();
  wait_idle(60000);

  // Port 5 may have relinked with TLPs still buffered, so its InitFC was its share less those TLPs
  // and the rest came back by UpdateFC: at idle it offers its whole share again. A scaled limit
  // is sent rounded down to its scale factor, so it may read up to factor-1 short.
  for (int c = 0; c < NUM_CLS; c++) begin
    longint hdr_left = agent[5].dl.limit[c].hdr - agent[5].dl.consumed[c].hdr;
    longint data_left = agent[5].dl.limit[c].data - agent[5].dl.consumed[c].data;
    longint hdr_slack = (longint'(1) << scale_shift(agent[5].dl.limit_hdr_scale[c])) - 1;
    longint data_slack = (longint'(1) << scale_shift(agent[5].dl.limit_data_scale[c])) - 1;
    kus_tb_log::info($sformatf({"port 5 class %0d: %0d/%0d offered at idle, %0d/%0d at relink, ",
                                "%0d/%0d before"},
                               c, hdr_left, data_left, init_hdr[5][c], init_data[5][c],
                               share_hdr[c], share_data[c]));
    if (hdr_left < share_hdr[c] - hdr_slack || hdr_left > share_hdr[c] ||
        data_left < share_data[c] - data_slack || data_left > share_data[c]) begin
      kus_tb_log::error($sformatf("port 5 class %0d: %0d/%0d credits offered at idle", c, hdr_left,
                                  data_left));
    end
    init_hdr[5][c] = share_hdr[c];
    init_data[5][c] = share_data[c];
  end
  check_credits_idle();
endtask

// The port 1 partner sends no Acks until REPLAY_NUM rolls over while a replay is in progress
task automatic test_rollover_mid_replay();
  localparam int COUNT = 48;
  logic [31:0] data;
  longint start;
  int dups_at_retrain;
  int waited = 0;
  bring_up();
  wait_idle();

  // A REPLAY_TIMER shorter than one replay of the buffer
  apb.write(16'h0020, 150);
  apb.write(16'h0410, 32'hFFFF_FFFF);
  node[1].log_order = 1;
  node[1].order_log.delete();
  agent[1].dl.skip_acks = 1000000;
  for (int i = 0; i < COUNT; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * i), 128, 1);
  end
  kus_tb_log::info($sformatf("%0d writes of 512 bytes queued for port 1, its Acks suppressed",
                             COUNT));

  // Wait for the retrain request
  start = cycle;
  while (phy[1].vif.retrain !== 1'b1 && waited < 30000) begin
    wait_cycles(1);
    waited++;
  end
  if (phy[1].vif.retrain !== 1'b1) begin
    kus_tb_log::error("port 1 never requested retraining");
  end else begin
    kus_tb_log::info($sformatf("o_pl_retrain of port 1 after %0d cycles, %0d duplicates seen",
                               cycle - start, agent[1].dl.duplicates));
  end
  apb.read(16'h0410, data);
  if (!data[2]) kus_tb_log::error($sformatf("PORT1_ERR_STATUS %08h without REPLAY_ROLLOVER", data));
  if (!data[3]) kus_tb_log::error($sformatf("PORT1_ERR_STATUS %08h without REPLAY_TIMEOUT", data));
  apb.read(16'h0414, data);
  kus_tb_log::info($sformatf("port 1 replay count %0d", data[15:0]));
  // The fourth replay rolls REPLAY_NUM over and waits for the retrain, so three have started
  if (data[15:0] != 3) kus_tb_log::error($sformatf("%0d replays before the rollover", data[15:0]));
  dups_at_retrain = agent[1].dl.duplicates;
  // Check the rollover fell inside a replay: whole replays leave a multiple of COUNT duplicates
  kus_tb_log::info($sformatf("%0d duplicates at the request: %0d replays of %0d, %0d TLPs more",
                             dups_at_retrain, dups_at_retrain / COUNT, COUNT,
                             dups_at_retrain % COUNT));
  if (dups_at_retrain % COUNT == 0) kus_tb_log::error("the rollover did not fall inside a replay");
  apb.write(16'h0020, 900);

  // After the link returns every TLP is replayed; Acks resume once the whole buffer is seen again,
  // because an Ack in mid-replay lets the replay run on past the acknowledged frames
  while (phy[1].state != PHY_L0) wait_cycles(1);
  kus_tb_log::info("port 1 link back");
  waited = 0;
  while (agent[1].dl.duplicates < dups_at_retrain + COUNT && waited < 5000) begin
    wait_cycles(1);
    waited++;
  end
  kus_tb_log::info($sformatf("partner saw %0d duplicates %0d cycles after the link returned",
                             agent[1].dl.duplicates - dups_at_retrain, waited));
  wait_cycles(20);
  agent[1].dl.skip_acks = 0;
  wait_idle(60000);
  apb.read(16'h0414, data);
  kus_tb_log::info($sformatf("port 1 replay count %0d after the retrain", data[15:0]));
  if (data[15:0] < 4) kus_tb_log::error("the replay did not resume after the retrain");
  if (agent[1].dl.duplicates < dups_at_retrain + COUNT) begin
    kus_tb_log::error($sformatf("%0d of %0d TLPs replayed after the link returned",
                                agent[1].dl.duplicates - dups_at_retrain, COUNT));
  end
  if (node[1].order_log.size() != COUNT) begin
    kus_tb_log::error($sformatf("%0d writes delivered at port 1, expected %0d",
                                node[1].order_log.size(), COUNT));
  end
  foreach (node[1].order_log[i]) begin
    if (hdr_addr(node[1].order_log[i].hdr) != node[1].slice_base(0, 0) + 64'(512 * i)) begin
      kus_tb_log::error($sformatf("write %0d delivered out of order", i));
      break;
    end
  end
  check_credits_idle();
endtask

// Writes queued for port 1 without credits keep their destination across a window rewrite
task automatic test_window_rewrite();
  localparam int QUEUED = 16;
  localparam logic [63:0] UPPER = 64'h80_0000;
  bit queued_keys[string];
  bit after_upper[string];
  int seen_start;
  int count;
  longint hdrs;
  longint datas;
  logic [63:0] limit;
  bring_up();
  wait_idle();
  node[1].log_order = 1;
  node[1].order_log.delete();

  // Freeze the partner's posted credit
  // Releases already scheduled and an UpdateFC not yet sent still raise the switch's limit to
  // the partner's current offer, so the writes that fit are counted against that offer.
  agent[1].dl.hold_release[CLS_P] = 1;
  if (!agent[1].dl.scaled_active) kus_tb_log::error("port 1 link without Scaled FC");
  hdrs = agent[1].dl.offer_hdr(CLS_P) - agent[1].dl.received[CLS_P].hdr;
  datas = agent[1].dl.offer_data(CLS_P) - agent[1].dl.received[CLS_P].data;
  count = int'((hdrs < datas / data_credits(2)) ? hdrs : datas / data_credits(2));
  kus_tb_log::info($sformatf("partner offers %0d headers, %0d data credits, %0d releases pending",
                             hdrs, datas, agent[1].dl.release_when.size()));
  kus_tb_log::info($sformatf("its last FC DLLP gave %0d headers, %0d data credits",
                             agent[1].dl.advertised[CLS_P].hdr - agent[1].dl.received[CLS_P].hdr,
                             agent[1].dl.advertised[CLS_P].data - agent[1].dl.received[CLS_P].data));

  // Spend that credit, then queue writes for the upper half of the window
  for (int i = 0; i < count; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(node[1].slice_base(0, 0) + 64'(512 * (i % 128)) + 64'h8000 * (i / 128), 8, 1);
  end
  for (int i = 0; i < QUEUED; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(node[1].slice_base(0, 0) + UPPER + 64'(512 * i), 8, 1);
  end
  undelivered_writes(1, queued_keys);
  wait_cycles(2000);
  seen_start = node[1].order_log.size();
  kus_tb_log::info($sformatf("%0d writes delivered on the partner's credit, %0d queued",
                             seen_start, count + QUEUED - seen_start));
  if (seen_start != count) kus_tb_log::error("the queued writes were not held for credits");

  // Shrink port 1's memory window to its lower half
  limit = mem_base(1) + UPPER - 1;
  cfg_write(INT_BUS, 0, 12'h020, {limit[31:20], 4'h0, mem_base(1)[31:20], 4'h0});
  kus_tb_log::info("port 1 memory window rewritten to its lower half");

  // Writes after the completion follow the new window
  for (int i = 0; i < 4; i++) begin
    node[0].write_mem(node[1].slice_base(0, 0) + UPPER + 64'h4000 + 64'(512 * i), 8, 1);
    node[0].write_mem(node[1].slice_base(0, 0) + 64'h4000 + 64'(512 * i), 8, 1);
  end
  begin
    bit all[string];
    undelivered_writes(1, all);
    foreach (all[key]) begin
      if (!queued_keys.exists(key)) begin
        if (hdr_addr(key_header(key)) >= node[1].slice_base(0, 0) + UPPER) begin
          after_upper[key] = 1;
          e2e.mark_optional(key);
        end
      end
    end
  end
  if (after_upper.size() != 4) begin
    kus_tb_log::error($sformatf("%0d later upper writes found", after_upper.size()));
  end

  // Return the credits: the queued writes reach port 1, the later upper ones never do
  agent[1].dl.hold_release[CLS_P] = 0;
  foreach (agent[1].dl.release_when[i]) agent[1].dl.release_when[i] = 0;
  wait_idle(60000);
  foreach (after_upper[key]) begin
    if (e2e.delivered[key] != 0) begin
      kus_tb_log::error({"write outside the new window delivered: ", key});
    end
  end
  kus_tb_log::info($sformatf("port 1 received %0d writes: %0d on credit, %0d queued, %0d later",
                             node[1].order_log.size(), count, QUEUED,
                             node[1].order_log.size() - count - QUEUED));
  if (node[1].order_log.size() != count + QUEUED + 4) begin
    kus_tb_log::error($sformatf("port 1 received %0d writes, expected %0d", node[1].order_log.size(),
                                count + QUEUED + 4));
  end
  check_credits_idle();
endtask

// Header of an end-to-end write key
function tlp_hdr_t key_header(string key);
  tlp_hdr_t hdr;
  void'($sscanf(key.substr(0, 31), "%h", hdr));
  return hdr;
endfunction

`include "kus_tb_tests_ctrl.svh"
`include "kus_tb_tests_model.svh"
