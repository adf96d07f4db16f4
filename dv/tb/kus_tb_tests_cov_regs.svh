// Register map tests

// Tests written to close coverage, dispatched by name
task automatic run_test_cov(string name);
  case (name)
    "cov_regs": test_cov_regs();
    "cov_route": test_cov_route();
    "cov_traffic": test_cov_traffic();
    "cov_hp": test_cov_hp();
    default: kus_tb_log::error({"unknown test ", name});
  endcase
endtask

// One register of the map: reset value, writable bits and write-one-to-clear bits
typedef struct {
  logic [15:0] addr;
  string       name;
  logic [31:0] reset_value;
  logic [31:0] rw_mask;
  logic [31:0] w1c_mask;
} cov_reg_t;

// The map of doc/registers.rst in the build under test
function automatic void cov_reg_map(ref cov_reg_t regs[$]);
  logic [31:0] global_rw = 32'h0000_1F01 | (en_acs ? 32'h2 : 32'h0) | (en_cut_through ? 32'h4 : 32'h0);
  logic [31:0] global_reset = 32'h0000_0101 | (en_acs ? 32'h2 : 32'h0) | (en_cut_through ? 32'h4 : 32'h0);
  logic [31:0] build = {29'h0, en_cut_through, en_aspm_l1, en_acs};
  regs.delete();
  regs.push_back('{16'h0000, "ID", 32'h4B55_0100, 32'h0, 32'h0});
  regs.push_back('{16'h0004, "BUILD", build, 32'h0, 32'h0});
  regs.push_back('{16'h0010, "GLOBAL_CTRL", global_reset, global_rw, 32'h0});
  regs.push_back('{16'h0020, "REPLAY_TIMER", 900, 32'h0000_FFFF, 32'h0});
  regs.push_back('{16'h0024, "ACKNAK_LATENCY", 60, 32'h0000_FFFF, 32'h0});
  regs.push_back('{16'h0028, "FC_INIT_PERIOD", 1200, 32'h0000_FFFF, 32'h0});
  regs.push_back('{16'h002C, "FC_UPDATE_PERIOD", 60, 32'h0000_FFFF, 32'h0});
  regs.push_back('{16'h0030, "L1_IDLE", 6000, 32'h0000_FFFF, 32'h0});
  regs.push_back('{16'h0034, "BIF_DRAIN_LIMIT", 18750, 32'h0000_FFFF, 32'h0});
  regs.push_back('{16'h0040, "IRQ_STATUS", 0, 32'h0, 32'h000D_FE00});
  regs.push_back('{16'h0044, "IRQ_ENABLE", 0, 32'h000F_FFFF, 32'h0});
  regs.push_back('{16'h0050, "CNT_CLEAR", 0, 32'h0, 32'h0});
  regs.push_back('{16'h0060, "ACKNAK_LOG", 0, 32'h0, 32'hC000_0000});
  regs.push_back('{16'h0080, "ARB_WEIGHT0", 32'h2020_2020, 32'hFFFF_FFFF, 32'h0});
  regs.push_back('{16'h0084, "ARB_WEIGHT1", 32'h2020_2020, 32'hFFFF_FFFF, 32'h0});
  regs.push_back('{16'h0088, "ARB_WEIGHT2", 32'h0000_2020, 32'h0000_FFFF, 32'h0});
  regs.push_back('{16'h00C0, "CONTAIN_CTRL", 0, 32'h01FE_01FE, 32'h0});
  regs.push_back('{16'h00C4, "CONTAIN_TRIGGER", 0, 32'h0, 32'h0});
  regs.push_back('{16'h00C8, "CONTAIN_RELEASE", 0, 32'h0, 32'h0});
  regs.push_back('{16'h00CC, "CONTAIN_STATUS", 0, 32'h0, 32'h0});
  regs.push_back('{16'h00D0, "CONTAIN_REASON", 0, 32'h0, 32'h0});
  for (int s = 1; s <= 2; s++) begin
    logic [15:0] base = (s == 1) ? 16'h0120 : 16'h0140;
    regs.push_back('{base, $sformatf("STACK%0d_CTRL", s), 0, 32'h0000_0003, 32'h0});
    regs.push_back('{base + 16'h4, $sformatf("STACK%0d_STATUS", s), 0, 32'h0, 32'h0});
    regs.push_back('{base + 16'h8, $sformatf("STACK%0d_P_CREDIT", s), 32'h0800_0140,
                     32'hFFFC_0FFC, 32'h0});
    regs.push_back('{base + 16'hC, $sformatf("STACK%0d_CPL_CREDIT", s), 32'h0480_0140,
                     32'hFFFC_0FFC, 32'h0});
    regs.push_back('{base + 16'h10, $sformatf("STACK%0d_P_CREDIT_ACC", s), 32'h0800_0140, 32'h0,
                     32'h0});
    regs.push_back('{base + 16'h14, $sformatf("STACK%0d_CPL_CREDIT_ACC", s), 32'h0480_0140, 32'h0,
                     32'h0});
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [15:0] base = 16'(16'h0400 + 16 * p);
    regs.push_back('{base, $sformatf("PORT%0d_ERR_STATUS", p), 0, 32'h0, 32'h0000_0FFF});
    regs.push_back('{base + 16'h4, $sformatf("PORT%0d_REPLAY_COUNT", p), 0, 32'h0, 32'h0});
    regs.push_back('{base + 16'h8, $sformatf("PORT%0d_NAK_COUNT", p), 0, 32'h0, 32'h0});
    regs.push_back('{base + 16'hC, $sformatf("PORT%0d_RX_FIFO_LOST", p), 0, 32'h0, 32'h0});
  end
endfunction

// Addresses that the map leaves out, and misaligned ones
function automatic void cov_unmapped(ref logic [15:0] addrs[$]);
  addrs = '{16'h0008, 16'h000C, 16'h0014, 16'h0018, 16'h001C, 16'h0038, 16'h003C, 16'h0048,
            16'h004C, 16'h0054, 16'h0058, 16'h005C, 16'h0064, 16'h0070, 16'h007C, 16'h008C,
            16'h0090, 16'h00BC, 16'h00D4, 16'h00E0, 16'h00FC, 16'h0100, 16'h0110, 16'h011C,
            16'h0138, 16'h013C, 16'h0158, 16'h015C, 16'h0200, 16'h03FC, 16'h0490, 16'h0494,
            16'h0498, 16'h049C, 16'h04A0, 16'h0800, 16'h1000, 16'h8000, 16'hFFFC, 16'h0001,
            16'h0022, 16'h0043, 16'h00C5, 16'h0126, 16'h0405, 16'h0489, 16'h0152};
endfunction

// Read one register and compare it with the expected value
task automatic cov_expect(logic [15:0] addr, logic [31:0] expected, string what,
                          logic [31:0] mask = '1);
  apb.expect_read(addr, expected, what, mask);
endtask

// Wait until a register bit reads the given value
task automatic cov_wait_bit(logic [15:0] addr, int bit_index, bit value, int limit, string what);
  logic [31:0] data;
  int waited = 0;
  forever begin
    apb.read(addr, data);
    if (data[bit_index] === value) return;
    waited += 4;
    if (waited > limit) begin
      kus_tb_log::error($sformatf("%s: bit %0d of %04h still %b after %0d cycles", what,
                                  bit_index, addr, data[bit_index], limit));
      return;
    end
  end
endtask

// Reset values of every register, read right after the global reset
task automatic cov_check_reset_values(string when);
  cov_reg_t regs[$];
  cov_reg_map(regs);
  foreach (regs[i]) cov_expect(regs[i].addr, regs[i].reset_value, {regs[i].name, " ", when});
  kus_tb_log::info($sformatf("%0d reset values read %s", regs.size(), when));
endtask

// Every RW field: all ones, zeros, a pattern and each byte strobe alone, then the reset value
task automatic cov_check_rw();
  cov_reg_t regs[$];
  logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'h5A5A_A5A5, 32'h0000_0000};
  cov_reg_map(regs);
  foreach (regs[i]) begin
    logic [31:0] mask = regs[i].rw_mask;
    // Keep APPLY clear, because a 1 there starts a re-bifurcation
    logic [31:0] safe = (regs[i].addr inside {16'h0120, 16'h0140}) ? ~32'h100 : '1;
    if (mask == 0) continue;
    foreach (patterns[k]) begin
      apb.write(regs[i].addr, patterns[k] & safe);
      cov_expect(regs[i].addr, patterns[k] & mask, $sformatf("%s after %08h", regs[i].name,
                                                              patterns[k]));
    end
    for (int b = 0; b < 4; b++) begin
      apb.write(regs[i].addr, 32'h0);
      apb.write(regs[i].addr, 32'hFFFF_FFFF & safe, 4'(1 << b));
      cov_expect(regs[i].addr, mask & (32'hFF << (8 * b)),
                 $sformatf("%s after a write of byte %0d alone", regs[i].name, b));
    end
    apb.write(regs[i].addr, regs[i].reset_value);
    cov_expect(regs[i].addr, regs[i].reset_value, {regs[i].name, " restored"});
  end
  kus_tb_log::info("RW fields written and read back");
endtask

// Writes to RO registers and RO fields complete without error and change nothing
task automatic cov_check_ro();
  cov_reg_t regs[$];
  logic [31:0] old_value;
  logic [31:0] data;
  logic slverr;
  cov_reg_map(regs);
  foreach (regs[i]) begin
    // Skip registers whose writes act, which the other steps check
    if (regs[i].rw_mask != 0 || regs[i].w1c_mask != 0) continue;
    if (regs[i].addr inside {16'h0050, 16'h00C4, 16'h00C8}) continue;
    apb.read(regs[i].addr, old_value);
    apb.transfer(1, regs[i].addr, ~old_value, 4'hF, data, slverr);
    if (slverr) kus_tb_log::error($sformatf("write to RO %s answered PSLVERR", regs[i].name));
    cov_expect(regs[i].addr, old_value, {regs[i].name, " after a write"});
  end

  // The W1S registers read 0
  cov_expect(16'h00C4, 0, "CONTAIN_TRIGGER");
  cov_expect(16'h00C8, 0, "CONTAIN_RELEASE");
  cov_expect(16'h0050, 0, "CNT_CLEAR");
  kus_tb_log::info("RO registers ignore writes");
endtask

// Unmapped and misaligned addresses read 0 with PSLVERR, and writes to them change nothing
task automatic cov_check_unmapped();
  logic [15:0] addrs[$];
  logic [31:0] data;
  logic slverr;
  cov_unmapped(addrs);
  foreach (addrs[i]) begin
    apb.transfer(0, addrs[i], 0, 0, data, slverr);
    if (!slverr || data !== 32'h0) begin
      kus_tb_log::error($sformatf("read of unmapped %04h: data %08h PSLVERR %b", addrs[i], data,
                                  slverr));
    end
    apb.transfer(1, addrs[i], 32'hFFFF_FFFF, 4'hF, data, slverr);
    if (!slverr) kus_tb_log::error($sformatf("write to unmapped %04h without PSLVERR", addrs[i]));
  end

  // A misaligned write next to a register leaves the register alone
  apb.transfer(1, 16'h0021, 32'h0000_0001, 4'hF, data, slverr);
  apb.transfer(1, 16'h0012, 32'h0000_0000, 4'hF, data, slverr);
  apb.transfer(1, 16'h00C5, 32'hFFFF_FFFF, 4'hF, data, slverr);
  cov_check_reset_values("after the unmapped writes");
  kus_tb_log::info($sformatf("%0d unmapped or misaligned addresses answered PSLVERR", addrs.size()));
endtask

// Outstanding TLPs from the switch to a port: writes from another port, with the partner's Acks held
task automatic cov_send_toward(int port, int count);
  int src = (port == 0) ? 1 : 0;
  for (int n = 0; n < count; n++) begin
    node[src].write_mem(node[port].slice_base(src, 0) + 64'(64 * n), 8, port);
  end
endtask

// Replays the switch counted in one phase, against the starts and frames the partner's monitor saw
task automatic cov_compare_replays(int port, logic [31:0] count_before, int starts_before,
                                   int frames_before, string phase);
  logic [31:0] count_after;
  int starts = agent[port].mon.replay_starts - starts_before;
  apb.read(16'(16'h0404 + 16 * port), count_after);
  kus_tb_log::info($sformatf("port %0d %s: REPLAYS %0d, monitor %0d replay starts and %0d replayed frames",
                             port, phase, count_after[15:0] - count_before[15:0], starts,
                             agent[port].mon.replayed_frames - frames_before));
  if (starts == 0) kus_tb_log::error($sformatf("port %0d %s: no replay", port, phase));
  if (16'(count_after[15:0] - count_before[15:0]) != 16'(starts)) begin
    kus_tb_log::error($sformatf("port %0d %s: PORT%0d_REPLAY_COUNT.REPLAYS rose by %0d, the monitor saw %0d replays",
                                port, phase, port, count_after[15:0] - count_before[15:0], starts));
  end
endtask

// Replays on a port by REPLAY_TIMER and by a Nak, checked against the partner's monitor
task automatic cov_replays(int port, ref int naks_rcvd[NUM_PORTS]);
  kus_dl_ref dl = agent[port].dl;
  int starts_before;
  int frames_before;
  logic [31:0] count_before;
  int waited;
  seq_t acked;

  // REPLAY_TIMER: the partner drops every Ack until the first replay has been resent whole
  wait_idle();
  apb.read(16'(16'h0404 + 16 * port), count_before);
  starts_before = agent[port].mon.replay_starts;
  frames_before = agent[port].mon.replayed_frames;
  dl.drop_ack_pct = 100;
  cov_send_toward(port, 6);
  waited = 0;
  while (agent[port].mon.replayed_frames < frames_before + 6 && waited < 6000) begin
    wait_cycles(1);
    waited++;
  end
  dl.drop_ack_pct = 0;
  link_error(port, "replay_timeout");
  wait_idle();
  cov_compare_replays(port, count_before, starts_before, frames_before, "REPLAY_TIMER");

  // Nak in range: the partner holds its Acks, then names the last sequence it acknowledged, so
  // every TLP sent since is replayed
  acked = dl.next_rcv_seq - 1;
  apb.read(16'(16'h0404 + 16 * port), count_before);
  starts_before = agent[port].mon.replay_starts;
  frames_before = agent[port].mon.replayed_frames;
  dl.drop_ack_pct = 100;
  cov_send_toward(port, 4);
  waited = 0;
  while (dl.next_rcv_seq != seq_t'(acked + 4) && waited < 3000) begin
    wait_cycles(1);
    waited++;
  end
  dl.inject_acknak(1, acked);
  naks_rcvd[port]++;
  waited = 0;
  while (agent[port].mon.replayed_frames < frames_before + 4 && waited < 3000) begin
    wait_cycles(1);
    waited++;
  end
  dl.drop_ack_pct = 0;
  wait_idle();
  cov_compare_replays(port, count_before, starts_before, frames_before, "Nak");
endtask

// Error status, counters, the Ack and Nak log and the interrupt from real link events
task automatic cov_check_errors(int ports[$]);
  int naks_rcvd[NUM_PORTS] = '{default: 0};
  int naks_sent_before[NUM_PORTS];
  int partner_naks_before[NUM_PORTS];
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] old_value;
  seq_t acked;

  // Naks the switch sends for a bad LCRC from each partner
  foreach (ports[i]) naks_sent_before[ports[i]] = agent[ports[i]].dl.naks_received;
  foreach (ports[i]) begin
    int port = ports[i];
    int dst = (port == 0) ? 1 : 0;
    agent[port].dl.corrupt_next_tlps = 1;
    node[port].write_mem(node[dst].slice_base(port, 0), 4, dst);
    node[port].write_mem(node[dst].slice_base(port, 0) + 64, 4, dst);
    link_error(port, "lcrc");
  end
  wait_idle();
  foreach (ports[i]) begin
    int port = ports[i];
    int sent = agent[port].dl.naks_received - naks_sent_before[port];
    if (sent == 0) kus_tb_log::error($sformatf("port %0d: no Nak for a bad LCRC", port));
    cov_expect(16'(16'h0408 + 16 * port), 32'(sent), $sformatf("PORT%0d_NAK_COUNT.NAK_SENT", port),
               32'h0000_FFFF);
    cov_expect(16'(16'h0400 + 16 * port), 32'h1, $sformatf("PORT%0d_ERR_STATUS.BAD_TLP", port),
               32'h1);
  end

  // Replays by timer and by Nak
  foreach (ports[i]) partner_naks_before[ports[i]] = agent[ports[i]].dl.naks_sent;
  foreach (ports[i]) cov_replays(ports[i], naks_rcvd);
  foreach (ports[i]) naks_rcvd[ports[i]] += agent[ports[i]].dl.naks_sent - partner_naks_before[ports[i]];
  foreach (ports[i]) begin
    int port = ports[i];
    cov_expect(16'(16'h0408 + 16 * port), 32'(naks_rcvd[port]) << 16,
               $sformatf("PORT%0d_NAK_COUNT.NAK_RCVD", port), 32'hFFFF_0000);
    cov_expect(16'(16'h0400 + 16 * port), 32'h8, $sformatf("PORT%0d_ERR_STATUS.REPLAY_TIMEOUT", port),
               32'h8);
  end

  // The summary bit of each port with an error, and the interrupt line it drives
  apb.read(16'h0040, data);
  foreach (ports[i]) begin
    if (!data[ports[i]]) begin
      kus_tb_log::error($sformatf("IRQ_STATUS %08h without PORT_ERR of port %0d", data, ports[i]));
    end
  end
  wait_cycles(2);
  if (apb_vif.irq !== 1'b0) kus_tb_log::error("o_irq high with IRQ_ENABLE 0");
  apb.write(16'h0044, 32'(1) << ports[0]);
  wait_cycles(2);
  if (apb_vif.irq !== 1'b1) kus_tb_log::error("o_irq low with PORT_ERR and its enable set");

  // W1C: a zero, a one without its strobe, then the byte strobe that clears it
  foreach (ports[i]) begin
    logic [15:0] addr = 16'(16'h0400 + 16 * ports[i]);
    apb.read(addr, old_value);
    apb.write(addr, 32'h0);
    cov_expect(addr, old_value, $sformatf("PORT%0d_ERR_STATUS after writing 0", ports[i]));
    apb.write(addr, 32'hFFFF_FFFF, 4'hE);
    cov_expect(addr, old_value & 32'hFF, $sformatf("PORT%0d_ERR_STATUS after clearing bytes 3:1",
                                                 ports[i]));
    apb.write(addr, 32'h0000_00FF, 4'h1);
    cov_expect(addr, 0, $sformatf("PORT%0d_ERR_STATUS after clearing byte 0", ports[i]));
  end
  apb.read(16'h0040, data);
  if (data[8:0] != 0) kus_tb_log::error($sformatf("IRQ_STATUS %08h: PORT_ERR after the clears", data));
  wait_cycles(2);
  if (apb_vif.irq !== 1'b0) kus_tb_log::error("o_irq high after the error status was cleared");
  apb.write(16'h0044, 32'h0);

  // Out-of-range Ack on the first port, then a Nak out of range on the second while VALID is set
  acked = agent[ports[0]].dl.next_rcv_seq - 1;
  agent[ports[0]].dl.inject_acknak(0, seq_t'(acked + 100));
  link_error(ports[0], "acknak_range");
  wait_cycles(200);
  apb.read(16'h0060, data);
  if (data !== {1'b1, 1'b0, 10'h0, 4'(ports[0]), 3'h0, 1'b0, 12'(acked + 100)}) begin
    kus_tb_log::error($sformatf("ACKNAK_LOG %08h after an Ack of %0d on port %0d", data,
                                12'(acked + 100), ports[0]));
  end
  apb.read(16'h0040, data);
  if (!data[17]) kus_tb_log::error($sformatf("IRQ_STATUS %08h without ACKNAK_LOG", data));
  acked = agent[ports[1]].dl.next_rcv_seq - 1;
  agent[ports[1]].dl.inject_acknak(1, seq_t'(acked + 1000));
  agent[ports[1]].dl.inject_acknak(1, seq_t'(acked + 1001));
  link_error(ports[1], "acknak_range");
  wait_cycles(200);
  apb.read(16'h0060, data);
  if (data[31:30] != 2'b11 || data[19:16] != 4'(ports[0]) || data[12] != 1'b0) begin
    kus_tb_log::error($sformatf("ACKNAK_LOG %08h: first event not held or no OVERFLOW", data));
  end
  cov_expect(16'(16'h0404 + 16 * ports[0]), 32'(1) << 16,
             $sformatf("PORT%0d_REPLAY_COUNT.ACKNAK_RANGE", ports[0]), 32'hFFFF_0000);
  cov_expect(16'(16'h0404 + 16 * ports[1]), 32'(2) << 16,
             $sformatf("PORT%0d_REPLAY_COUNT.ACKNAK_RANGE", ports[1]), 32'hFFFF_0000);
  foreach (ports[i]) begin
    if (i > 1) break;
    cov_expect(16'(16'h0400 + 16 * ports[i]), 32'h0000_0C00,
               $sformatf("PORT%0d_ERR_STATUS DL_PROTOCOL and ACKNAK_RANGE", ports[i]), 32'h0000_0C00);
  end

  // OVERFLOW and VALID clear by their own bits; a new event is then captured
  apb.write(16'h0060, 32'h4000_0000);
  apb.read(16'h0060, data);
  if (data[31:30] != 2'b10) kus_tb_log::error($sformatf("ACKNAK_LOG %08h after clearing OVERFLOW", data));
  apb.write(16'h0060, 32'h8000_0000, 4'h7);
  cov_expect(16'h0060, 32'h8000_0000, "ACKNAK_LOG.VALID after a write without its strobe",
             32'h8000_0000);
  apb.write(16'h0060, 32'h8000_0000);
  cov_expect(16'h0060, 32'h0, "ACKNAK_LOG.VALID and OVERFLOW after clearing VALID", 32'hC000_0000);
  cov_expect(16'h0040, 32'h0, "IRQ_STATUS.ACKNAK_LOG after clearing VALID", 32'h0002_0000);
  acked = agent[ports[1]].dl.next_rcv_seq - 1;
  agent[ports[1]].dl.inject_acknak(1, seq_t'(acked + 7));
  link_error(ports[1], "acknak_range");
  wait_cycles(200);
  cov_expect(16'h0060, {1'b1, 1'b0, 10'h0, 4'(ports[1]), 3'h0, 1'b1, 12'(acked + 7)},
             "ACKNAK_LOG after a Nak once VALID was clear");
  apb.write(16'h0060, 32'hC000_0000);

  // A request that nothing claims is answered UR and sets the upstream port's UR bit. A
  // configuration read of an absent function on the internal bus does not set it.
  cfg_read(INT_BUS, 20, 12'h000, data, 1);
  cov_expect(16'h0400, 32'h0, "PORT0_ERR_STATUS.UR after a read of an absent function", 32'h80);
  void'(node[0].read_mem(64'h7000_0000, 1, 0, 1));
  wait_idle();
  cov_expect(16'h0400, 32'h80, "PORT0_ERR_STATUS.UR after an unclaimed memory read", 32'h80);

  // Counters are read only and clear together on any write to CNT_CLEAR, whatever its strobes
  foreach (ports[i]) begin
    apb.write(16'(16'h0404 + 16 * ports[i]), 32'h0);
    apb.read(16'(16'h0404 + 16 * ports[i]), data);
    if (data == 0) kus_tb_log::error($sformatf("PORT%0d_REPLAY_COUNT cleared by a write to it", ports[i]));
  end
  apb.write(16'h0050, 32'h0, 4'h0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    cov_expect(16'(16'h0404 + 16 * p), 0, $sformatf("PORT%0d_REPLAY_COUNT after CNT_CLEAR", p));
    cov_expect(16'(16'h0408 + 16 * p), 0, $sformatf("PORT%0d_NAK_COUNT after CNT_CLEAR", p));
  end
  for (int p = 0; p < NUM_PORTS; p++) apb.write(16'(16'h0400 + 16 * p), 32'hFFFF_FFFF);
endtask

// Software containment of a present and an absent port, its event bit and its release
task automatic cov_check_contain_regs(int port, int absent);
  logic [31:0] data;
  wait_idle();
  apb.write(16'h0044, 32'(1) << (8 + port));
  apb.write(16'h00C4, (32'(1) << port) | (32'(1) << absent));
  note_containment(COV_CONTAIN_SOFTWARE);
  wait_cycles(4);
  cov_expect(16'h00CC, 32'(1) << port, "CONTAIN_STATUS after a software trigger");
  cov_expect(16'h00D0, 32'h0, "CONTAIN_REASON after a software trigger",
             32'h3 << (2 * (port - 1)));
  cov_expect(16'h0040, 32'(1) << (8 + port), "IRQ_STATUS.CONTAIN_EVENT", 32'h0001_FE00);
  wait_cycles(2);
  if (apb_vif.irq !== 1'b1) kus_tb_log::error("o_irq low with CONTAIN_EVENT enabled");
  while (agent[port].dl.state != REF_INACTIVE) wait_cycles(1);

  // A second trigger keeps the port contained; the event bit is W1C
  apb.write(16'h00C4, 32'(1) << port);
  cov_expect(16'h00CC, 32'(1) << port, "CONTAIN_STATUS after a second trigger");
  apb.write(16'h0040, 32'h0);
  cov_expect(16'h0040, 32'(1) << (8 + port), "IRQ_STATUS.CONTAIN_EVENT after writing 0",
             32'h0001_FE00);
  apb.write(16'h0040, 32'(1) << (8 + port));
  cov_expect(16'h0040, 32'h0, "IRQ_STATUS.CONTAIN_EVENT after its clear", 32'h0001_FE00);
  wait_cycles(2);
  if (apb_vif.irq !== 1'b0) kus_tb_log::error("o_irq high after CONTAIN_EVENT was cleared");

  // Release of the absent port is ignored; the present port comes back up
  apb.write(16'h00C8, (32'(1) << port) | (32'(1) << absent));
  cov_expect(16'h00CC, 32'h0, "CONTAIN_STATUS after the release");
  wait_active('{port});
  program_bridge(port);
  apb.write(16'h0044, 32'h0);
  apb.write(16'(16'h0400 + 16 * port), 32'hFFFF_FFFF);
  host_write_read(port, 8, 4);
endtask

// Stack applies: each refusal rule, then an accepted split and its effect on the offered credits
typedef struct {
  logic [31:0] mode;
  logic [31:0] p_credit;
  logic [31:0] cpl_credit;
  string       why;
} cov_refusal_t;

task automatic cov_check_stack_regs();
  cov_refusal_t refusals[$];
  logic [31:0] data;
  refusals.push_back('{3, 32'h0800_0140, 32'h0480_0140, "mode 3"});
  refusals.push_back('{0, 32'h0A00_0140, 32'h0480_0140, "credit sum over 3840"});
  refusals.push_back('{0, 32'h0400_0200, 32'h0400_0100, "headers over 640"});
  refusals.push_back('{0, 32'h0800_0000, 32'h0480_0140, "posted headers below 4"});
  refusals.push_back('{0, 32'h0800_0140, 32'h0004_0140, "completion data below 128"});
  refusals.push_back('{0, 32'h0004_0140, 32'h0480_0140, "posted data below 128"});
  refusals.push_back('{0, 32'h0800_0140, 32'h0480_0000, "completion headers below 4"});
  foreach (refusals[i]) begin
    apb.write(16'h0148, refusals[i].p_credit);
    apb.write(16'h014C, refusals[i].cpl_credit);
    apb.write(16'h0140, refusals[i].mode);
    apb.write(16'h0140, refusals[i].mode | 32'h100);
    apb.read(16'h0144, data);
    if (data[1:0] != 2'b10 || data[5:4] != 0 || data[9:8] != 0) begin
      kus_tb_log::error($sformatf("STACK2_STATUS %08h after an apply with %s", data,
                                  refusals[i].why));
    end
    cov_expect(16'h0150, 32'h0800_0140, {"STACK2_P_CREDIT_ACC after ", refusals[i].why});
    cov_expect(16'h0154, 32'h0480_0140, {"STACK2_CPL_CREDIT_ACC after ", refusals[i].why});
    cov_expect(16'h0140, refusals[i].mode, {"STACK2_CTRL after ", refusals[i].why});
  end
  if (agent[5].dl.state != REF_ACTIVE) kus_tb_log::error("port 5 left DL_Active on a refused apply");

  // The limits themselves are accepted: 3840 in all, 640 headers, 4 headers and 128 data
  apb.write(16'h0148, 32'h0080_0004);
  apb.write(16'h014C, 32'h0C00_027C);
  apb.write(16'h0044, 32'h0008_0000);
  apply_stack(2, BIF_X16);
  cov_expect(16'h0144, 32'h0, "STACK2_STATUS after an accepted apply");
  cov_expect(16'h0150, 32'h0080_0004, "STACK2_P_CREDIT_ACC at the limits");
  cov_expect(16'h0154, 32'h0C00_027C, "STACK2_CPL_CREDIT_ACC at the limits");
  cov_expect(16'h0040, 32'h0008_0000, "IRQ_STATUS.STACK_DONE of stack 2", 32'h000C_0000);
  if (apb_vif.irq !== 1'b1) kus_tb_log::error("o_irq low with STACK_DONE enabled");
  if (init_hdr[5][CLS_P] != 4 || init_data[5][CLS_P] != 128) begin
    kus_tb_log::error($sformatf("port 5 offers posted %0d/%0d at InitFC, expected 4/128",
                                init_hdr[5][CLS_P], init_data[5][CLS_P]));
  end
  if (init_hdr[5][CLS_NP] != 64 || init_data[5][CLS_NP] != 64) begin
    kus_tb_log::error($sformatf("port 5 offers non-posted %0d/%0d at InitFC, expected 64/64",
                                init_hdr[5][CLS_NP], init_data[5][CLS_NP]));
  end
  apb.write(16'h0040, 32'h0008_0000);
  apb.write(16'h0044, 32'h0);
  program_bridge(5);
  host_write_read(5, 128, 8);

  // Back to the reset split
  apb.write(16'h0148, 32'h0800_0140);
  apb.write(16'h014C, 32'h0480_0140);
  apply_stack(2, BIF_X16);
  program_bridge(5);
  cov_expect(16'h0150, 32'h0800_0140, "STACK2_P_CREDIT_ACC back at reset");
  cov_expect(16'h0154, 32'h0480_0140, "STACK2_CPL_CREDIT_ACC back at reset");
endtask

// Every field of the register map: reset values, access types and side effects
task automatic test_cov_regs();
  int ports[$];
  reset_dut();
  cov_check_reset_values("after the global reset");

  // Link-up and enumeration, then every access type while the links idle. The timer limits
  // written here act only while TLPs are outstanding or a link initializes, and neither happens.
  present_ports(ports);
  ports.push_front(0);
  wait_active(ports);
  program_bridge(0);
  foreach (ports[i]) if (ports[i] != 0) program_bridge(ports[i]);
  wait_idle();
  cov_check_reset_values("after link-up");
  cov_check_rw();
  cov_check_ro();
  cov_check_unmapped();
  host_write_read(1, 16, 8);
  cov_check_errors('{0, 1, 5});
  cov_check_contain_regs(1, 2);
  cov_check_stack_regs();
  wait_idle();
  check_credits_idle();
endtask
