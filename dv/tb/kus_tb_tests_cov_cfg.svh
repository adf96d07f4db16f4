// Configuration block tests

localparam logic [7:0] COV_MSG_VENDOR_0 = 8'h7E;
localparam logic [7:0] COV_MSG_VENDOR_1 = 8'h7F;
localparam logic [31:0] COV_ERR_ACS = 32'h0000_0100;

// Configuration bus and device of a port's bridge
function automatic int cov_cfg_bus(int port);
  return (port == 0) ? B0_BUS : INT_BUS;
endfunction

function automatic int cov_cfg_dev(int port);
  return (port == 0) ? 0 : port - 1;
endfunction

// Read one bridge register and compare the masked bits
task automatic cov_cfg_expect(int port, int reg_addr, logic [31:0] expected, logic [31:0] mask,
                              string what);
  cfg_expect(cov_cfg_bus(port), cov_cfg_dev(port), reg_addr, expected, mask,
             $sformatf("bridge %0d %s", port, what));
endtask

task automatic cov_cfg_write(int port, int reg_addr, logic [31:0] data, logic [3:0] be = 4'hF);
  cfg_write(cov_cfg_bus(port), cov_cfg_dev(port), reg_addr, data, be);
endtask

task automatic cov_cfg_read(int port, int reg_addr, output logic [31:0] data);
  cfg_read(cov_cfg_bus(port), cov_cfg_dev(port), reg_addr, data);
endtask

// Clear a port's error status and its bridge's Device Status
task automatic cov_cfg_clear_errors(int port);
  apb.write(16'(16'h0400 + 16 * port), 32'h0000_0FFF);
  cov_cfg_write(port, 12'h068, 32'h000F_0000, 4'h4);
  cov_expect(16'(16'h0400 + 16 * port), 32'h0, $sformatf("PORT%0d_ERR_STATUS after its clear", port));
  cov_cfg_expect(port, 12'h068, 32'h0, 32'h000F_0000, "Device Status after its clear");
endtask

// Status bits set by hardware and cleared by a write of 1 in byte 3
task automatic cov_cfg_rw1c_status(int down, int other);
  logic [31:0] saved;
  int nonfatal;
  int fatal;

  // Error messages from a port whose SERR# Enable is clear are discarded here
  nonfatal = msg_total(0, MSG_ERR_NONFATAL);
  fatal = msg_total(0, MSG_ERR_FATAL);
  send_message(down, MSG_RT_RC, MSG_ERR_NONFATAL);
  send_message(other, MSG_RT_RC, MSG_ERR_FATAL);
  wait_idle();
  wait_cycles(200);
  if (msg_total(0, MSG_ERR_NONFATAL) != nonfatal || msg_total(0, MSG_ERR_FATAL) != fatal) begin
    kus_tb_log::error("error message forwarded to the host with SERR# Enable clear");
  end
  cov_cfg_expect(down, 12'h01C, 32'h4000_0000, 32'h4800_0000,
                 "Secondary Status after ERR_NONFATAL");
  cov_cfg_expect(other, 12'h01C, 32'h4000_0000, 32'h4800_0000,
                 "Secondary Status after ERR_FATAL");

  // Clear Received System Error with byte 3 only, keeping the I/O window
  cov_cfg_read(down, 12'h01C, saved);
  cov_cfg_write(down, 12'h01C, 32'h4000_0000, 4'h8);
  cov_cfg_expect(down, 12'h01C, saved & 32'h0000_FFFF, 32'h4800_FFFF,
                 "Secondary Status after clearing Received System Error");
  cov_cfg_write(other, 12'h01C, 32'h4000_0000, 4'h8);
  cov_cfg_expect(other, 12'h01C, 32'h0, 32'h4000_0000,
                 "Received System Error after its clear");
  kus_tb_log::info("Received System Error set by discarded error messages and cleared");

  // Signaled Target Abort from a posted write that Source Validation blocks
  if (en_acs) begin
    cov_cfg_clear_errors(down);
    acs_control(down, ACS_SV);
    stray_write(down, node[0].slice_base(down, 0), {8'hEE, 8'h00}, 2'b00);
    wait_idle();
    cov_expect(16'(16'h0400 + 16 * down), COV_ERR_ACS,
               $sformatf("PORT%0d_ERR_STATUS.ACS_VIOLATION after a blocked write", down), COV_ERR_ACS);
    cov_cfg_expect(down, 12'h01C, 32'h0800_0000, 32'h4800_0000,
                   "Secondary Status after a blocked write");
    acs_control(down, 16'h0000);
  end else begin
    kus_tb_log::info("minimum build: no ACS, Signaled Target Abort stays clear");
  end
  cov_cfg_read(down, 12'h01C, saved);
  cov_cfg_write(down, 12'h01C, 32'h0800_0000, 4'h8);
  cov_cfg_expect(down, 12'h01C, saved & 32'h0000_FFFF, 32'h4800_FFFF,
                 "Secondary Status after clearing Signaled Target Abort");

  // Signaled System Error of bridge 0 from the ERR_NONFATAL of an unsupported request
  cov_cfg_read(0, 12'h004, saved);
  cov_cfg_write(0, 12'h004, saved | 32'h0000_0100, 4'h3);
  wait_cycles(300);
  nonfatal = msg_total(0, MSG_ERR_NONFATAL);
  void'(node[0].read_mem(64'h7000_0000, 1, 0, 1));
  wait_idle();
  if (msg_total(0, MSG_ERR_NONFATAL) != nonfatal + 1) begin
    kus_tb_log::error($sformatf("%0d ERR_NONFATAL for a UR at bridge 0 with SERR# Enable, expected 1",
                                msg_total(0, MSG_ERR_NONFATAL) - nonfatal));
  end
  cov_cfg_expect(0, 12'h004, 32'h4000_0100 | (saved & 32'h0000_0547), 32'h4000_FFFF,
                 "Status and Command after ERR_NONFATAL");
  cov_cfg_write(0, 12'h004, 32'h4000_0000, 4'h8);
  cov_cfg_expect(0, 12'h004, 32'h0000_0100 | (saved & 32'h0000_0547), 32'h4000_FFFF,
                 "Status and Command after clearing Signaled System Error");
  cov_cfg_write(0, 12'h004, saved, 4'h3);
  kus_tb_log::info("Signaled System Error set by ERR_NONFATAL and cleared");
endtask

// PowerState takes D0 and D3hot only
task automatic cov_cfg_power_state(int port);
  cov_cfg_expect(port, 12'h044, 32'h0000_0008, '1, "PMCSR at D0");
  cov_cfg_write(port, 12'h044, 32'h0000_0001);
  cov_cfg_expect(port, 12'h044, 32'h0000_0008, '1, "PMCSR after a write of D1");
  cov_cfg_write(port, 12'h044, 32'h0000_0002);
  cov_cfg_expect(port, 12'h044, 32'h0000_0008, '1, "PMCSR after a write of D2");
  cov_cfg_write(port, 12'h044, 32'h0000_0003, 4'h2);
  cov_cfg_expect(port, 12'h044, 32'h0000_0008, '1, "PMCSR after D3hot without byte 0");
  cov_cfg_write(port, 12'h044, 32'h0000_0003);
  cov_cfg_expect(port, 12'h044, 32'h0000_000B, '1, "PMCSR after a write of D3hot");
  cov_cfg_expect(port, 12'h000, 32'h0101_0000, 32'hFFFF_0000, "Device ID in D3hot");
  cov_cfg_write(port, 12'h044, 32'h0000_0000);
  cov_cfg_expect(port, 12'h044, 32'h0000_0008, '1, "PMCSR back at D0");
  kus_tb_log::info($sformatf("bridge %0d PowerState took D3hot and D0 and ignored D1 and D2", port));
endtask

// Fields of the downstream bridges read 0 and ignore writes on bridge 0
task automatic cov_cfg_upstream_fields(int down);
  logic [31:0] link_ctl;
  cov_cfg_read(0, 12'h070, link_ctl);
  cov_cfg_write(0, 12'h070, 32'h0000_00D0, 4'h1);
  cov_cfg_expect(0, 12'h070, 32'h0000_00C0, 32'h0000_00F3, "Link Control after Link Disable");
  cov_cfg_write(0, 12'h070, link_ctl, 4'h1);
  cov_cfg_expect(0, 12'h070, link_ctl, 32'h0000_00F3, "Link Control restored");

  cov_cfg_write(0, 12'h078, 32'h0000_1FFF, 4'h3);
  cov_cfg_expect(0, 12'h078, 32'h0, '1, "Slot Control and Status");

  cov_cfg_write(0, 12'h088, 32'h0000_0020, 4'h1);
  cov_cfg_expect(0, 12'h088, 32'h0, '1, "Device Control 2 after ARI Forwarding Enable");
  cov_cfg_write(down, 12'h088, 32'h0000_0020, 4'h1);
  cov_cfg_expect(down, 12'h088, 32'h0000_0020, '1, "Device Control 2 after ARI Forwarding Enable");
  cov_cfg_write(down, 12'h088, 32'h0000_0000, 4'h1);
  cov_cfg_expect(down, 12'h088, 32'h0, '1, "Device Control 2 after its clear");

  cov_cfg_write(0, 12'h114, 32'h001F_0000, 4'hC);
  cov_cfg_expect(0, 12'h110, 32'h0, '1, "register at the ACS header offset");
  cov_cfg_expect(0, 12'h114, 32'h0, '1, "register at the ACS Control offset");
  kus_tb_log::info("bridge 0 ignored Link Disable, Slot Control, ARI Forwarding and ACS Control");
endtask

// Messages for the switch that count as unsupported requests
task automatic cov_cfg_ur_messages(int down);
  kus_tlp tlp;
  int completions;

  // Vendor_Defined Type 0 from a downstream port, then Type 1, which is discarded silently
  cov_cfg_clear_errors(down);
  send_message(down, MSG_RT_LOCAL, COV_MSG_VENDOR_0);
  wait_idle();
  cov_cfg_expect(down, 12'h068, 32'h000A_0000, 32'h000F_0000,
                 "Device Status after Vendor_Defined Type 0");
  cov_cfg_clear_errors(down);
  send_message(down, MSG_RT_LOCAL, COV_MSG_VENDOR_1);
  wait_idle();
  cov_expect(16'(16'h0400 + 16 * down), 32'h0,
             $sformatf("PORT%0d_ERR_STATUS after Vendor_Defined Type 1", down));
  cov_cfg_expect(down, 12'h068, 32'h0, 32'h000F_0000, "Device Status after Vendor_Defined Type 1");

  // ID-routed message from the host for device 20 of the internal bus, which does not exist
  cov_cfg_clear_errors(0);
  completions = node[0].order_log.size();
  tlp = node[0].new_tlp();
  tlp.fmt = FMT_4DW;
  tlp.tlp_type = {TYPE_MSG_HI, MSG_RT_ID};
  tlp.message_code = COV_MSG_VENDOR_1;
  tlp.address = {8'(INT_BUS), 5'd20, 3'd0, 48'h0};
  node[0].send(tlp);
  wait_idle();
  for (int i = completions; i < node[0].order_log.size(); i++) begin
    kus_tb_log::error({"the host received a TLP for its ID-routed message: ",
                       node[0].order_log[i].describe()});
  end
  cov_cfg_expect(0, 12'h068, 32'h000A_0000, 32'h000F_0000,
                 "Device Status after an ID-routed message for a missing device");
  kus_tb_log::info("Vendor_Defined Type 0 and an ID-routed message for a missing device logged as UR");
endtask

task automatic test_cov_cfg();
  int ports[$];
  bring_up();
  present_ports(ports);
  if (ports.size() < 2) begin
    kus_tb_log::error("cov_cfg needs two present downstream ports");
    return;
  end
  foreach (ports[i]) node[ports[i]].log_order = 1;
  node[0].log_order = 1;
  cov_cfg_rw1c_status(ports[0], ports[1]);
  cov_cfg_power_state(ports[1]);
  cov_cfg_upstream_fields(ports[0]);
  cov_cfg_ur_messages(ports[1]);
  wait_idle();
  check_credits_idle();
endtask
