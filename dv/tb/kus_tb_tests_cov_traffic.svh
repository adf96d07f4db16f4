// Traffic, replay and credit tests for the cover points

// Message with one DW of data from a node
function void cov_msg_data(int port, logic [2:0] routing, logic [7:0] code);
  kus_tlp tlp = node[port].new_tlp();
  tlp.fmt = FMT_4DW_D;
  tlp.tlp_type = {TYPE_MSG_HI, routing};
  tlp.message_code = code;
  tlp.address = 0;
  tlp.length = 1;
  tlp.payload.push_back($urandom);
  node[port].send(tlp);
endfunction

// Wait for room in a partner's transmit queue
task automatic cov_room(int port);
  while (!agent[port].queue_room()) wait_cycles(1);
endtask

// Every kind and payload size of TLP in both directions of one downstream port
task automatic cov_port_kinds(int port);
  int sizes[5] = '{1, 8, 32, 100, 128};
  logic [31:0] data;
  foreach (sizes[k]) begin
    logic [63:0] card_addr = node[port].slice_base(0, 0) + 64'(512 * k);
    logic [63:0] host_addr = node[0].slice_base(port, 0) + 64'(512 * k);
    cov_room(0);
    node[0].write_mem(card_addr, sizes[k], port);
    void'(node[0].read_mem(card_addr, sizes[k], port));
    cov_room(port);
    node[port].write_mem(host_addr, sizes[k], 0);
    void'(node[port].read_mem(host_addr, sizes[k], 0));
  end
  cov_room(0);
  void'(node[0].write_io(cov_io_base(port) + 32'h10, $urandom, port));
  cfg_read(ep_bus(port), 0, 12'h000, data);
  send_message(port, MSG_RT_RC, 8'h7F);
  cov_msg_data(port, MSG_RT_RC, 8'h7F);
  wait_idle();
  kus_tb_log::info($sformatf("port %0d: every TLP kind and size sent both ways", port));
endtask

// A replay by REPLAY_TIMER: the partner drops its Acks until the switch has resent
task automatic cov_timer_replay(int port);
  int starts = agent[port].mon.replay_starts;
  int waited = 0;
  agent[port].dl.drop_ack_pct = 100;
  cov_send_toward(port, 3);
  while (agent[port].mon.replay_starts == starts && waited < 5000) begin
    wait_cycles(4);
    waited += 4;
  end
  wait_cycles(40);
  agent[port].dl.drop_ack_pct = 0;
  link_error(port, "replay_timeout");
  if (agent[port].mon.replay_starts == starts) begin
    kus_tb_log::error($sformatf("port %0d: no replay with the Acks dropped", port));
  end
  wait_idle();
endtask

// A replay after a Nak of the partner: a retrain cuts a TLP from the switch, which the partner
// then sees with a bad LCRC. The retrain is asked for once the partner's PHY is inside a 512-byte
// write from the switch, so that the recovery starts in the middle of its frame.
task automatic cov_nak_replay(int port);
  int src = (port == 0) ? 1 : 0;
  logic [63:0] base = node[port].slice_base(src, 0) + 64'hC000;
  int naks = agent[port].dl.naks_sent;
  int cut_before = agent[port].mon.replay_starts;
  int tries = 0;
  int cuts = 0;
  phy[port].corrupt_tx_in_flight = 1;
  while (agent[port].dl.naks_sent == naks && tries < 8) begin
    int waited = 0;
    int retrains = phy[port].retrains;

    // Queue two long writes and wait for the first frame on the transmit stream
    cov_room(src);
    node[src].write_mem(base + 64'(1024 * (tries % 8)), 128, port);
    node[src].write_mem(base + 64'(1024 * (tries % 8)) + 64'd512, 128, port);
    while (!phy[port].assembler.in_packet && waited < 4000) begin
      wait_cycles(1);
      waited++;
    end

    // Retrain in the middle of the frame and wait for L0
    phy[port].request_retrain(phy[port].lanes, phy[port].speed);
    while (phy[port].retrains == retrains) wait_cycles(1);
    if (phy[port].tx_corrupt) cuts++;
    while (phy[port].state != PHY_L0) wait_cycles(1);
    wait_cycles(300);
    tries++;
  end
  phy[port].corrupt_tx_in_flight = 0;
  wait_idle();
  if (agent[port].dl.naks_sent == naks) begin
    kus_tb_log::error($sformatf("port %0d: no retrain cut a TLP in %0d tries", port, tries));
  end else if (agent[port].mon.replay_starts == cut_before) begin
    kus_tb_log::error($sformatf("port %0d: the partner sent a Nak and the switch did not replay",
                                port));
  end else begin
    kus_tb_log::info($sformatf("port %0d: %0d of %0d retrains cut a TLP, partner sent a Nak",
                               port, cuts, tries));
  end
endtask

// Exhaust every class of the credits the switch offers a card, by stalling the host's link. The
// card queues its TLPs without waiting for room, because nothing leaves until the link runs again.
// The counts exceed an x8 share: 160 headers, 1,024 posted and 576 completion data credits.
task automatic cov_exhaust_switch_credits(int port);
  logic [63:0] base = node[0].slice_base(port, 0);
  phy[0].ready_pct = 0;
  for (int n = 0; n < 40; n++) node[port].write_mem(base + 64'(512 * n), 128, 0);
  for (int n = 0; n < 180; n++) node[port].write_mem(base + 64'h8000 + 64'(4 * n), 1, 0);
  for (int n = 0; n < 40; n++) begin
    void'(node[port].read_mem(base + 64'(64 * n), 1, 0));
    void'(node[port].write_io(IO_HOST + 32'(4 * n), $urandom, 0));
  end
  wait_cycles(4000);
  phy[0].ready_pct = 100;
  wait_idle(100000);

  // Completions: the host reads the card while the host's link is stalled
  phy[0].ready_pct = 0;
  base = node[port].slice_base(0, 0);
  for (int n = 0; n < 24; n++) void'(node[0].read_mem(base + 64'(512 * n), 128, port));
  for (int n = 0; n < 180; n++) void'(node[0].read_mem(base + 64'h8000 + 64'(4 * n), 1, port));
  wait_cycles(4000);
  phy[0].ready_pct = 100;
  wait_idle(100000);
endtask

// Every TLP kind and size on every present port, then replays and credits
task automatic test_cov_traffic();
  int ports[$];
  int all_ports[$];
  int lean_port = 7;
  string modes;
  if (!$value$plusargs("modes=%s", modes)) modes = "x16,x16";

  // One partner offers few credits and returns them late, so that they run out
  agent[lean_port].dl.adv_hdr = '{4, 2, 4};
  agent[lean_port].dl.adv_data = '{64, 2, 64};
  agent[lean_port].dl.release_delay_max = 300;

  // The port 3 partner takes no part in DL_Feature, so the switch must leave it on InitFC1
  agent[3].dl.feature_exchange = 0;
  bring_up_modes();
  present_ports(ports);

  // I/O windows: bridge 0 spans ports 1 to 8, each present port has 4 KB
  cov_io_window(0, cov_io_base(1), cov_io_base(9) - 1);
  foreach (ports[i]) cov_io_window(ports[i], cov_io_base(ports[i]), cov_io_base(ports[i] + 1) - 1);

  // Kinds and sizes per port, then broadcasts from the host
  foreach (ports[i]) cov_port_kinds(ports[i]);
  send_message(0, MSG_RT_BCAST, 8'h7F);
  cov_msg_data(0, MSG_RT_BCAST, 8'h7F);
  wait_idle();

  // Replays on every port, by timer and by a Nak
  all_ports = ports;
  all_ports.push_front(0);
  foreach (all_ports[i]) begin
    cov_timer_replay(all_ports[i]);
    cov_nak_replay(all_ports[i]);
  end
  kus_tb_log::info("replays by timer and by Nak done on every port");

  // Credits of every class exhausted and refilled, on both sides
  cov_exhaust_switch_credits(ports[0]);
  // Exhaust the lean partner's credits. Every block is written again eight iterations later, and
  // that write may pass the read still waiting for the partner's non-posted credits, so the read
  // may return either image of its block.
  if (port_present(lean_port)) begin
    int passed_before = node[0].reads_passed;
    for (int n = 0; n < 16; n++) begin
      cov_room(0);
      node[0].write_mem(node[lean_port].slice_base(0, 0) + 64'(512 * (n % 8)), 64, lean_port);
      void'(node[0].read_mem(node[lean_port].slice_base(0, 0) + 64'(512 * (n % 8)), 1, lean_port));
      void'(node[0].write_io(cov_io_base(lean_port) + 32'(4 * n), $urandom, lean_port));
      cov_room(lean_port);
      void'(node[lean_port].read_mem(node[0].slice_base(lean_port, 0) + 64'(512 * (n % 8)), 64, 0));
    end
    wait_idle();
    kus_tb_log::info($sformatf("port %0d: %0d host reads returned the data of a later write that passed them",
                               lean_port, node[0].reads_passed - passed_before));
  end
  check_credits_idle();
endtask
