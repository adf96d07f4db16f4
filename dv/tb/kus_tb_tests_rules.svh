// Register, capability and routing rules

// Read back both credit splits of a stack and its status after an apply that must be refused
task automatic rules_expect_refused(int stack, logic [31:0] p_acc, logic [31:0] cpl_acc,
                                    string what);
  logic [15:0] base = (stack == 1) ? 16'h0120 : 16'h0140;
  logic [31:0] status;
  wait_cycles(4);
  apb.read(base + 16'h0004, status);
  if (status[1:0] != 2'b10) begin
    kus_tb_log::error($sformatf("stack %0d, %s: STATUS %08h, expected REFUSED set and BUSY clear",
                                stack, what, status));
  end
  apb.expect_read(base + 16'h0010, p_acc, $sformatf("STACK%0d_P_CREDIT_ACC, %s", stack, what));
  apb.expect_read(base + 16'h0014, cpl_acc, $sformatf("STACK%0d_CPL_CREDIT_ACC, %s", stack, what));
  kus_tb_log::info($sformatf("stack %0d: %s refused", stack, what));
endtask

// Request one split and mode on a stack and apply it
task automatic rules_apply(int stack, logic [1:0] mode, int p_hdr, int p_data, int cpl_hdr,
                           int cpl_data);
  logic [15:0] base = (stack == 1) ? 16'h0120 : 16'h0140;
  apb.write(base + 16'h0008, {16'(p_data), 16'(p_hdr)});
  apb.write(base + 16'h000C, {16'(cpl_data), 16'(cpl_hdr)});
  apb.write(base, {30'h0, mode});
  apb.write(base, {23'h0, 1'b1, 6'h0, mode});
endtask

// Every refusal rule of a stack apply, each case on its own. A refused apply leaves BUSY clear
// and the accepted split as it was, which tells a refusal from an acceptance after the first.
task automatic test_split_refused();
  logic [31:0] p_reset = {16'd2048, 16'd320};
  logic [31:0] cpl_reset = {16'd1152, 16'd320};
  bring_up();
  for (int stack = 1; stack <= 2; stack++) begin
    logic [15:0] base = (stack == 1) ? 16'h0120 : 16'h0140;
    apb.expect_read(base + 16'h0004, 32'h0, $sformatf("STACK%0d_STATUS before the applies", stack));

    // Sum of the four fields above 3,840, with the posted data below the other three
    rules_apply(stack, 2'd0, 320, 1024, 320, 2560);
    rules_expect_refused(stack, p_reset, cpl_reset, "sum 4,224");

    // Sum above 3,840 with the posted data largest
    rules_apply(stack, 2'd0, 320, 2560, 320, 1024);
    rules_expect_refused(stack, p_reset, cpl_reset, "sum 4,224, posted data largest");

    // Headers above 640 with a sum that fits
    rules_apply(stack, 2'd0, 324, 1024, 320, 1024);
    rules_expect_refused(stack, p_reset, cpl_reset, "header sum 644");

    // Minimum header and data shares
    rules_apply(stack, 2'd0, 0, 2048, 320, 1152);
    rules_expect_refused(stack, p_reset, cpl_reset, "posted headers 0");
    rules_apply(stack, 2'd0, 320, 2048, 0, 1152);
    rules_expect_refused(stack, p_reset, cpl_reset, "completion headers 0");
    rules_apply(stack, 2'd0, 320, 124, 320, 1152);
    rules_expect_refused(stack, p_reset, cpl_reset, "posted data 124");
    rules_apply(stack, 2'd0, 320, 2048, 320, 124);
    rules_expect_refused(stack, p_reset, cpl_reset, "completion data 124");

    // Mode 3 with the reset split
    rules_apply(stack, 2'd3, 320, 2048, 320, 1152);
    rules_expect_refused(stack, p_reset, cpl_reset, "mode 3");
  end

  // The stacks still carry traffic in the mode in force
  node[0].write_mem(node[1].slice_base(0, 0), 4, 1);
  void'(node[0].read_mem(node[1].slice_base(0, 0), 4, 1));
  node[0].write_mem(node[5].slice_base(0, 0), 4, 5);
  void'(node[0].read_mem(node[5].slice_base(0, 0), 4, 5));
  wait_idle();
endtask

// MSI capability header and Message Control of every bridge at reset
task automatic test_msi_capability();
  int ports[$];
  bring_up();
  present_ports(ports);
  ports.push_front(0);
  foreach (ports[i]) begin
    int port = ports[i];
    int bus = (port == 0) ? B0_BUS : INT_BUS;
    int dev = (port == 0) ? 0 : port - 1;
    cfg_expect(bus, dev, 12'h040, 32'h0000_4801, 32'h0000_FFFF,
               $sformatf("bridge %0d Power Management header", port));
    // Leave out MSI Enable, which the bring-up sets
    cfg_expect(bus, dev, 12'h048, 32'h0080_6005, 32'h01FE_FFFF,
               $sformatf("bridge %0d MSI header and Message Control", port));
  end
  kus_tb_log::info($sformatf("MSI capability read on bridges %p", ports));
  wait_idle();
endtask

// Untranslated requests pass a downstream port with Translation Blocking set, while a translated
// one is still blocked
task automatic test_acs_untranslated();
  int a = 1;
  kus_tb_request reads[$];
  kus_tb_request blocked;
  bring_up();
  if (!en_acs) begin
    kus_tb_log::info("minimum build: no ACS capability, untranslated traffic only");
  end else begin
    acs_control(a, ACS_TB);
    cfg_expect(INT_BUS, a - 1, 12'h114, {ACS_TB, 16'h001F}, '1, "ACS Control with TB");
  end
  node[0].accept_foreign = 1;

  // Reads and writes to host memory with AT 00b
  for (int i = 0; i < 4; i++) begin
    logic [63:0] addr = node[0].slice_base(a, 0) + 64'(256 * i);
    node[a].write_mem(addr, 1 + i, 0);
    reads.push_back(node[a].read_mem(addr, 1 + i, 0));
  end
  wait_idle(8000);
  foreach (reads[i]) begin
    if (!reads[i].done || reads[i].status != CPL_SC) begin
      kus_tb_log::error($sformatf("untranslated read %0d under Translation Blocking: done %0d, status %0d",
                                  i, reads[i].done, reads[i].status));
    end
  end
  if (en_acs) begin
    expect_acs_violation(a, 0, "untranslated requests under Translation Blocking");

    // A translated read is still answered with Completer Abort
    blocked = read_at(a, node[0].slice_base(a, 0) + 64'h800, 0, 2'b10);
    wait_idle(8000);
    if (!blocked.done || blocked.status != CPL_CA) begin
      kus_tb_log::error("translated read under Translation Blocking not answered with CA");
    end
    expect_acs_violation(a, 1, "translated read under Translation Blocking");
    acs_control(a, 16'h0);
  end
  wait_idle(8000);
endtask

// Type 1 requests to the bus below a bridge whose link is disabled get UR, and the bridges and
// the other port keep their registers and traffic
task automatic test_cfg1_link_down();
  int          port = 1;
  int          peer = 5;
  logic [31:0] link;
  logic [31:0] data;
  logic [ 2:0] status;
  bring_up();
  cfg_expect(ep_bus(port), 0, 12'h000, {16'h1000 + 16'(port), 16'h1AB4}, '1, "card before the disable");

  // Disable the link of the port
  cfg_read(INT_BUS, port - 1, 12'h070, link);
  cfg_write(INT_BUS, port - 1, 12'h070, (link & 32'hFF) | 32'h10, 4'h1);
  spec_wait_partner(port, 0, "Link Disable");
  wait_cycles(100);

  // Type 1 reads and writes below the bridge
  node[port].expect_no_cfg = 1;
  for (int dev = 0; dev < 2; dev++) begin
    cfg_access(0, ep_bus(port), dev, 0, 12'h000, 0, data, status);
    if (status != CPL_UR) begin
      kus_tb_log::error($sformatf("Type 1 read of %0d:%0d with the link disabled: status %0d, expected UR",
                                  ep_bus(port), dev, status));
    end
    cfg_access(1, ep_bus(port), dev, 0, 12'h010, 32'hFFFF_FFFF, data, status);
    if (status != CPL_UR) begin
      kus_tb_log::error($sformatf("Type 1 write of %0d:%0d with the link disabled: status %0d, expected UR",
                                  ep_bus(port), dev, status));
    end
  end
  kus_tb_log::info($sformatf("port %0d: Type 1 requests below a disabled link answered UR", port));

  // The bridges above keep their IDs and buses
  cfg_expect(INT_BUS, port - 1, 12'h000, 32'h0101_4B55, '1, "bridge IDs after the UR requests");
  cfg_expect(INT_BUS, port - 1, 12'h018, {8'h0, 8'(ep_bus(port)), 8'(ep_bus(port)), 8'(INT_BUS)},
             32'h00FF_FFFF, "bridge buses after the UR requests");
  cfg_expect(INT_BUS, port - 1, 12'h010, 32'h0, 32'hFFFF_FFFF, "bridge BAR0 after the UR write");
  cfg_expect(B0_BUS, 0, 12'h018, {8'h0, 8'(SUB_BUS), 8'(INT_BUS), 8'(B0_BUS)}, 32'h00FF_FFFF,
             "bridge 0 buses after the UR requests");
  cfg_expect(ep_bus(peer), 0, 12'h000, {16'h1000 + 16'(peer), 16'h1AB4}, '1, "card at the peer port");
  node[port].expect_no_cfg = 0;

  // Enable the link again and reach the card
  cfg_write(INT_BUS, port - 1, 12'h070, link & 32'hEF, 4'h1);
  spec_wait_partner(port, 1, "Link Disable cleared");
  wait_cycles(200);
  cfg_expect(ep_bus(port), 0, 12'h000, {16'h1000 + 16'(port), 16'h1AB4}, '1, "card after the enable");
  wait_idle();
endtask
