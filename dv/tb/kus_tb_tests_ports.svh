// Top-level tests of the bifurcated ports

// Mode of a stack from a plusarg word
function bif_e mode_of(string word);
  if (word == "x8" || word == "2x8") return BIF_X8;
  if (word == "x4" || word == "4x4") return BIF_X4;
  return BIF_X16;
endfunction

// Ports of a stack
function void stack_ports(int stack, ref int ports[$]);
  ports.delete();
  for (int p = 4 * stack - 3; p <= 4 * stack; p++) if (port_present(p)) ports.push_back(p);
endfunction

// Apply a mode to a stack and wait until its links are active
task automatic apply_stack(int stack, bif_e mode);
  logic [15:0] ctrl = (stack == 1) ? 16'h0120 : 16'h0140;
  logic [31:0] data;
  int ports[$];
  longint start = cycle;
  apb.write(ctrl, 32'(mode));
  apb.write(ctrl, 32'h0000_0100 | 32'(mode));
  start_change();
  wait_change_ingress();
  sb.bif_event(stack, int'(mode));
  end_change();
  kus_tb_log::info($sformatf("stack %0d apply of mode %s", stack, mode.name()));
  apb_wait_bit(ctrl + 16'h4, 0, 1'b0, 20000, $sformatf("stack %0d BUSY", stack));
  apb.read(ctrl + 16'h4, data);
  if (data[1] || data[5:4] != 2'(mode) || data[9:8] != 2'(mode)) begin
    kus_tb_log::error($sformatf("STACK%0d_STATUS %08h after the apply of mode %s", stack, data,
                                mode.name()));
  end
  stack_ports(stack, ports);
  wait_active(ports);
  kus_tb_log::info($sformatf("stack %0d in %s with ports %p active after %0d cycles", stack,
                             mode.name(), ports, cycle - start));
endtask

// Credits each port offered at its first link-up in the mode in force
longint share_hdr[NUM_PORTS][NUM_CLS];
longint share_data[NUM_PORTS][NUM_CLS];

function void record_shares();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      share_hdr[p][c] = init_hdr[p][c];
      share_data[p][c] = init_data[p][c];
    end
  end
endfunction

// At idle every active partner is offered its share, or less when it relinked with TLPs of its own
// still buffered (its InitFC was then short by them and the rest came back by UpdateFC), but never
// less than its last InitFC. A scaled limit may read up to factor-1 short.
function void check_credits_shares();
  for (int p = 0; p < NUM_PORTS; p++) begin
    kus_dl_ref dl = agent[p].dl;
    if (dl.state != REF_ACTIVE) continue;
    for (int c = 0; c < NUM_CLS; c++) begin
      longint hdr_left = dl.limit[c].hdr - dl.consumed[c].hdr;
      longint data_left = dl.limit[c].data - dl.consumed[c].data;
      longint hdr_slack = (longint'(1) << scale_shift(dl.limit_hdr_scale[c])) - 1;
      longint data_slack = (longint'(1) << scale_shift(dl.limit_data_scale[c])) - 1;
      longint hdr_top = (share_hdr[p][c] > init_hdr[p][c]) ? share_hdr[p][c] : init_hdr[p][c];
      longint data_top = (share_data[p][c] > init_data[p][c]) ? share_data[p][c] : init_data[p][c];
      if (!dl.limit_hdr_inf[c] && (hdr_left > hdr_top || hdr_left < init_hdr[p][c] - hdr_slack)) begin
        kus_tb_log::error($sformatf("port %0d class %0d: %0d header credits offered at idle, %0d at the last InitFC, share %0d",
                                    p, c, hdr_left, init_hdr[p][c], share_hdr[p][c]));
      end
      if (!dl.limit_data_inf[c] &&
          (data_left > data_top || data_left < init_data[p][c] - data_slack)) begin
        kus_tb_log::error($sformatf("port %0d class %0d: %0d data credits offered at idle, %0d at the last InitFC, share %0d",
                                    p, c, data_left, init_data[p][c], share_data[p][c]));
      end
    end
  end
endfunction

// Set both stacks from +modes=A,B (x16, x8 or x4), then program every present bridge
task automatic bring_up_modes();
  string modes;
  string words[$];
  int start = 0;
  int ports[$];
  if (!$value$plusargs("modes=%s", modes)) modes = "x16,x16";
  for (int i = 0; i <= modes.len(); i++) begin
    if (i == modes.len() || modes[i] == ",") begin
      words.push_back(modes.substr(start, i - 1));
      start = i + 1;
    end
  end
  bring_up(0);
  for (int s = 1; s <= 2; s++) begin
    bif_e mode = mode_of(words[s-1]);
    if (mode != BIF_X16) apply_stack(s, mode);
  end
  program_bridge(0);
  present_ports(ports);
  foreach (ports[i]) program_bridge(ports[i]);
  kus_tb_log::info($sformatf("modes %s: ports %p programmed", modes, ports));
  record_shares();
endtask

// Forget what the testbench knows about a port's card: its memory and every shadow of it, and
// what it wrote into the slices of other memories. Those writes landed before the card was
// forgotten, or were lost with its link, so the slices return to the pattern on both sides.
function void forget_card(int port);
  node[port].mem.delete();
  node[port].shadow.delete();
  node[port].reads_in_block.delete();
  for (int q = 0; q < NUM_PORTS; q++) begin
    logic [63:0] stale[$];
    foreach (node[q].shadow[addr]) if (node[port].owns(addr)) stale.push_back(addr);
    foreach (stale[i]) node[q].shadow.delete(stale[i]);
    if (q != port) begin
      forget_slice(q, node[q].slice_base(port, 0));
      forget_slice(q, node[q].slice_base(port, 1));
    end
  end
endfunction

// Clear the bytes written into one requester's slice of a node's memory
function void forget_slice(int q, logic [63:0] base);
  logic [63:0] addr = base;
  logic [63:0] written[$];
  if (!node[q].mem.exists(addr) && node[q].mem.next(addr) == 0) return;
  while (addr < base + SLICE) begin
    written.push_back(addr);
    if (node[q].mem.next(addr) == 0) break;
  end
  foreach (written[i]) node[q].mem.delete(written[i]);
endfunction

// Requests and writes toward or from a set of ports may be lost or answered with UR
function void release_expectations(int ports[$]);
  bit gone[int];
  foreach (ports[i]) gone[ports[i]] = 1;
  for (int q = 0; q < NUM_PORTS; q++) begin
    foreach (node[q].outstanding[tag]) begin
      kus_tb_request req = node[q].outstanding[tag];
      if (gone.exists(req.dest_port) || gone.exists(q)) begin
        req.may_be_lost = 1;
        req.is_cfg = 1;
      end
    end
  end
  foreach (e2e.expected_port[key]) begin
    if (gone.exists(e2e.expected_port[key]) && e2e.delivered[key] == 0) e2e.mark_optional(key);
  end
endfunction

// Random traffic from every present port to every other, host and peer-to-peer
function void start_all_traffic(int limit, int max_dw);
  int ports[$];
  present_ports(ports);
  ports.push_front(0);
  foreach (ports[i]) begin
    int targets[$];
    foreach (ports[j]) if (j != i) targets.push_back(ports[j]);
    start_traffic(ports[i], targets, 35, max_dw, limit, 60);
    node[ports[i]].use_pref = 1;
  end
endfunction

// Fault knobs of every partner
function void set_link_faults(bit on);
  for (int p = 0; p < NUM_PORTS; p++) begin
    agent[p].dl.corrupt_lcrc_pct = on ? 2 : 0;
    agent[p].dl.drop_tlp_pct = on ? 1 : 0;
    agent[p].dl.drop_ack_pct = on ? 10 : 0;
    agent[p].dl.drop_updatefc_pct = on ? 10 : 0;
    agent[p].dl.nullify_pct = on ? 1 : 0;
  end
endfunction

// Every present downstream port carries host and peer-to-peer traffic in the modes of +modes.
// +faults=1 adds link errors from every partner, +rebif=MODE re-bifurcates stack 1 in mid-traffic.
task automatic test_bif_traffic();
  int faults;
  string rebif;
  int ports[$];
  int delivered_before[NUM_PORTS];
  if (!$value$plusargs("faults=%d", faults)) faults = 0;
  if (!$value$plusargs("rebif=%s", rebif)) rebif = "";
  bring_up_modes();
  present_ports(ports);
  ports.push_front(0);
  set_link_faults(faults != 0);
  start_all_traffic(rebif == "" ? 150 : 0, 64);

  if (rebif != "") begin
    int old_ports[$];
    int new_ports[$];
    bif_e mode = mode_of(rebif);
    wait_cycles(3000);

    // Stack 1 sources stop and nobody targets stack 1, with its queues still full
    stack_ports(1, old_ports);
    foreach (old_ports[i]) node[old_ports[i]].gen_enable = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int keep[$];
      foreach (node[p].gen_targets[i]) begin
        if (node[p].gen_targets[i] == 0 || node[p].gen_targets[i] > 4) begin
          keep.push_back(node[p].gen_targets[i]);
        end
      end
      node[p].gen_targets = keep;
    end
    for (int p = 5; p < NUM_PORTS; p++) delivered_before[p] = agent[p].delivered;
    release_expectations(old_ports);
    apply_stack(1, mode);
    foreach (old_ports[i]) forget_card(old_ports[i]);
    stack_ports(1, new_ports);
    foreach (new_ports[i]) begin
      forget_card(new_ports[i]);
      program_bridge(new_ports[i]);
      for (int c = 0; c < NUM_CLS; c++) begin
        share_hdr[new_ports[i]][c] = init_hdr[new_ports[i]][c];
        share_data[new_ports[i]][c] = init_data[new_ports[i]][c];
      end
    end
    for (int p = 5; p < NUM_PORTS; p++) begin
      if (port_present(p) && agent[p].delivered == delivered_before[p]) begin
        kus_tb_log::error($sformatf("port %0d received nothing while stack 1 changed mode", p));
      end
    end
    kus_tb_log::info($sformatf("stack 1 now %s with ports %p; traffic to every port again",
                               mode.name(), new_ports));

    // Traffic everywhere in the new mode
    stop_traffic();
    start_all_traffic(120, 64);
  end

  wait_generated(400000);
  set_link_faults(0);
  wait_idle(100000);
  present_ports(ports);
  foreach (ports[i]) begin
    kus_tb_log::info($sformatf("port %0d (x%0d): %0d writes, %0d reads received, %0d requests issued",
                               ports[i], phy[ports[i]].lanes, node[ports[i]].writes_seen,
                               node[ports[i]].reads_seen, node[ports[i]].requests_issued));
    if (node[ports[i]].writes_seen + node[ports[i]].reads_seen == 0) begin
      kus_tb_log::error($sformatf("port %0d received no traffic", ports[i]));
    end
  end
  check_credits_shares();
endtask
