// Routing rule tests

// I/O windows of 4 KB per downstream port and their span in bridge 0
function automatic logic [31:0] cov_io_base(int port);
  return 32'h0000_1000 * port;
endfunction

// I/O Base and Limit of one bridge, in 4 KB units
task automatic cov_io_window(int port, logic [31:0] base, logic [31:0] limit);
  int bus = (port == 0) ? B0_BUS : INT_BUS;
  int dev = (port == 0) ? 0 : port - 1;
  cfg_write(bus, dev, 12'h01C, {16'h0, limit[15:12], 4'h0, base[15:12], 4'h0}, 4'h3);
endtask

// Command register of one bridge: Bus Master, Memory Space and I/O Space Enable in bits 2 to 0
task automatic cov_command(int port, logic [2:0] enables);
  int bus = (port == 0) ? B0_BUS : INT_BUS;
  int dev = (port == 0) ? 0 : port - 1;
  cfg_write(bus, dev, 12'h004, {29'h0, enables}, 4'h3);
endtask

// Memory read built by hand, with an AT field and a lock type where asked
function kus_tb_request cov_read(int src, logic [63:0] addr, int dest, logic [1:0] at, bit locked,
                                 bit expect_ur, bit expect_ca);
  kus_tb_request req = new();
  kus_tlp tlp = node[src].new_tlp();
  int tag = node[src].alloc_tag();
  tlp.fmt = (addr[63:32] != 0) ? FMT_4DW : FMT_3DW;
  tlp.tlp_type = locked ? TYPE_MEM_LK : TYPE_MEM;
  tlp.length = 1;
  tlp.address = addr;
  tlp.first_be = 4'hF;
  tlp.tag = 8'(tag);
  tlp.at = at;
  req.tag = tag;
  req.dest_port = dest;
  req.addr = addr;
  req.dws = 1;
  req.expect_ur = expect_ur;
  req.expect_ca = expect_ca;
  req.check_data = !expect_ur && !expect_ca;
  for (int i = 0; i < 4; i++) begin
    req.expected.push_back(node[src].shadow.exists(addr + i) ? node[src].shadow[addr+i] :
                           pattern(addr + i));
  end
  req.issue_cycle = cycle;
  req.hdr = tlp.header();
  node[src].outstanding[tag] = req;
  node[src].send(tlp);
  return req;
endfunction

// Completion that no request asked for, sent by a node with the given Requester ID
function void cov_stray_cpl(int src, logic [15:0] requester);
  kus_tlp tlp = node[src].new_tlp();
  tlp.fmt = FMT_3DW;
  tlp.tlp_type = TYPE_CPL;
  tlp.length = 0;
  tlp.completer_id = node[src].req_id;
  tlp.requester_id = requester;
  tlp.tag = 8'hEE;
  tlp.status = CPL_UR;
  tlp.byte_count = 12'd4;
  tlp.lower_address = 7'h0;
  node[src].send(tlp);
endfunction

// Check an error status bit of a port, then clear the register
task automatic cov_expect_err(int port, int bit_index, string what);
  logic [31:0] data;
  apb.read(16'(16'h0400 + 16 * port), data);
  if (!data[bit_index]) begin
    kus_tb_log::error($sformatf("%s: PORT%0d_ERR_STATUS %08h without bit %0d", what, port, data,
                                bit_index));
  end
  apb.write(16'(16'h0400 + 16 * port), 32'hFFFF_FFFF);
endtask

// Wait for every open request, then check that none went wrong
task automatic cov_settle(string what);
  wait_idle();
  kus_tb_log::info({what, " done"});
endtask

// Address, I/O and ID routing, the unsupported and unexpected cases, and ACS under its global enable
task automatic test_cov_route();
  kus_tb_request req;
  logic [31:0] data;
  bring_up();
  for (int p = 0; p < NUM_PORTS; p++) apb.write(16'(16'h0400 + 16 * p), 32'hFFFF_FFFF);

  // Memory: from port 0 outside bridge 0, inside bridge 0 but claimed by no downstream bridge
  void'(node[0].read_mem(64'h7000_0000, 1, 0, 1));
  void'(node[0].read_mem(mem_base(0) + 64'h40, 1, 0, 1));
  void'(node[0].read_mem(mem_base(12) + 64'h40, 1, 0, 1));
  cov_settle("memory reads that no bridge claims");
  cov_expect_err(0, 7, "unclaimed reads from port 0");

  // Memory from a downstream port: its own window, bridge 0's window, host memory and a peer
  void'(node[1].read_mem(mem_base(1) + 64'h80, 1, 1, 1));
  void'(node[1].read_mem(mem_base(12) + 64'h80, 1, 0, 1));
  void'(node[1].read_mem(node[0].slice_base(1, 0), 4, 0));
  void'(node[1].read_mem(node[5].slice_base(1, 1), 4, 5));
  node[1].write_mem(node[5].slice_base(1, 1) + 64'h100, 4, 5);
  cov_settle("reads from port 1");
  cov_expect_err(1, 7, "unclaimed reads from port 1");

  // MRdLk is unsupported
  void'(cov_read(0, node[1].slice_base(0, 0), 1, 2'b00, 1, 1, 0));
  cov_settle("MRdLk");
  cov_expect_err(0, 7, "MRdLk from port 0");

  // Memory Space Enable of bridge 1 off: the host's reads to its window are unsupported
  cov_command(1, 3'b101);
  void'(node[0].read_mem(node[1].slice_base(0, 0), 1, 1, 1));
  cov_settle("read with Memory Space Enable off");
  cov_command(1, 3'b111);
  void'(node[0].read_mem(node[1].slice_base(0, 0), 1, 1));
  cov_settle("read with Memory Space Enable back on");

  // Bus Master Enable of bridge 5 off: its requests are unsupported, to peers and upstream
  cov_command(5, 3'b011);
  void'(node[5].read_mem(node[0].slice_base(5, 0), 1, 0, 1));
  void'(node[5].read_mem(node[1].slice_base(5, 0), 1, 1, 1));
  cov_settle("reads with Bus Master Enable off");
  cov_command(5, 3'b111);

  // Bus Master Enable of bridge 0 off: nothing goes upstream, peer traffic still flows
  cov_command(0, 3'b011);
  void'(node[5].read_mem(node[0].slice_base(5, 0), 1, 0, 1));
  void'(node[5].read_mem(node[1].slice_base(5, 0), 1, 1));
  cov_settle("reads with bridge 0 Bus Master Enable off");
  cov_command(0, 3'b111);

  // I/O windows: bridge 0 spans ports 1 to 8, ports 1 and 5 have 4 KB each
  cov_io_window(0, cov_io_base(1), cov_io_base(9) - 1);
  cov_io_window(1, cov_io_base(1), cov_io_base(2) - 1);
  cov_io_window(5, cov_io_base(5), cov_io_base(6) - 1);
  void'(node[0].write_io(cov_io_base(1) + 32'h10, 32'h1234_5678, 1));
  void'(node[0].write_io(cov_io_base(5) + 32'h20, 32'h8765_4321, 5));
  void'(node[1].write_io(cov_io_base(5) + 32'h30, 32'h0BAD_F00D, 5));
  req = node[0].write_io(cov_io_base(3) + 32'h10, 32'h0, 0);
  if (req != null) req.expect_ur = 1;
  req = node[0].write_io(cov_io_base(12) + 32'h10, 32'h0, 0);
  if (req != null) req.expect_ur = 1;
  cov_settle("I/O writes");

  // I/O Space Enable of bridge 1 off
  cov_command(1, 3'b110);
  req = node[0].write_io(cov_io_base(1) + 32'h40, 32'h0, 0);
  if (req != null) req.expect_ur = 1;
  cov_settle("I/O write with I/O Space Enable off");
  cov_command(1, 3'b111);

  // Configuration: Type 1 beyond bridge 0, to an absent port's bus, Device Number 1 without ARI,
  // and Type 0 to function 3 of bridge 0
  cfg_read(200, 0, 12'h000, data, 1);
  cfg_read(ep_bus(3), 0, 12'h000, data, 1);
  cfg_read(ep_bus(5), 1, 12'h000, data, 1);
  cfg_read(B0_BUS, 0, 12'h000, data, 1, 3);
  cfg_read(ep_bus(5), 0, 12'h000, data);
  cov_settle("configuration requests");

  // Completions that nothing expects: bus outside port 0's range, the internal bus, a bus of an
  // absent port, and from port 1 its own bus and the internal bus
  cov_stray_cpl(0, {8'd200, 8'h00});
  cov_stray_cpl(0, {8'(INT_BUS), 8'h00});
  cov_stray_cpl(0, {8'(ep_bus(3)), 8'h00});
  cov_settle("unexpected completions from port 0");
  cov_expect_err(0, 6, "unexpected completions from port 0");
  cov_stray_cpl(1, {8'(INT_BUS), 8'h08});
  cov_stray_cpl(1, {8'(ep_bus(1)), 8'h00});
  cov_settle("unexpected completions from port 1");
  cov_expect_err(1, 6, "unexpected completions from port 1");

  // ID-routed messages from port 0 to a card and from a card to the host
  send_id_message(ep_bus(5), 0, 0, 8'h7F);
  send_message(5, MSG_RT_RC, 8'h7F);
  send_message(1, MSG_RT_LOCAL, 8'h7F);
  cov_settle("vendor messages");

  // ACS Translation Blocking under GLOBAL_CTRL.ACS_EN, when the build has ACS
  if (en_acs) begin
    logic [31:0] global_on;
    apb.read(16'h0010, global_on);
    acs_control(1, ACS_TB);
    void'(cov_read(1, node[5].slice_base(1, 0), 5, 2'b01, 0, 0, 1));
    cov_settle("translated read with ACS enabled");
    expect_acs_violation(1, 1, "translated read with ACS enabled");
    apb.write(16'h0010, global_on & ~32'h2);
    model.set_acs_global(0);
    void'(cov_read(1, node[5].slice_base(1, 0), 5, 2'b01, 0, 0, 0));
    cov_settle("translated read with ACS_EN clear");
    expect_acs_violation(1, 0, "translated read with ACS_EN clear");
    apb.write(16'h0010, global_on);
    model.set_acs_global(1);
    void'(cov_read(1, node[5].slice_base(1, 0), 5, 2'b01, 0, 0, 1));
    cov_settle("translated read with ACS_EN set again");
    expect_acs_violation(1, 1, "translated read with ACS_EN set again");
    acs_control(1, 16'h0);
  end
  wait_idle();
  check_credits_idle();
endtask
