// InitFC2 sets and TLPs behind the completing InitFC1 set

// From the beat holding the first InitFC2, or the first TLP, behind the card's InitFC1 set that
// completes the port's records to DL_Active of the port. The DLLP intake gives the combined
// result of a beat LEVELS + 5 cycles after it (10 at x16, 9 at x8, 8 at x4, doc/dll.rst), and a
// TLP reaches i_rcvd_tlp 14 cycles after its first DW (doc/dll.rst), one more when its LCRC DW
// falls in the next beat. The DLCMSM state register adds a cycle, so 16 cycles cover both. Link
// Status is read by a configuration request issued at the bound, which samples the bit some tens
// of cycles later, so the check is looser than the bound.
localparam int INIT2_ACTIVE_BOUND = 16;

// Routing opens for the port at most 36 cycles after DL_Active (doc/interface.rst, Requests the
// switch answers), so a host request placed on port 0's link after that is forwarded.
localparam int INIT2_ROUTE_OPEN = 36;

// Set_Slot_Power_Limit leaves a downstream port when it enters DL_Active (doc/interface.rst,
// Hot-plug and containment). The bound adds up DL_Active (16), the flush exit of routing (36)
// and the unloaded forwarding latency target from ingress PHY to egress PHY (48, which also
// holds the receive path that a local TLP does not cross). FC DLLPs go ahead of new TLPs in the
// transmit priority, and the port's InitFC2 set and UpdateFCs at DL_Active take a few more
// cycles, so the bound is 120.
localparam int INIT2_SSPL_BOUND = 120;

// A port still in FC_INIT2 sends its next InitFC2 set FC_INIT_PERIOD (1,200) cycles after the
// last. An InitFC2 from the switch later than this after the card's set means it stayed there.
localparam int INIT2_LAST_INITFC2 = 100;

// Each trial watches the link for one FC_INIT_PERIOD and 200 cycles after the card's sets. A
// port left in FC_INIT2 sends its next InitFC2 set in that time, and a write that the card had
// to replay after REPLAY_TIMER (900) arrives within it.
localparam int INIT2_WINDOW = 1400;

// What one trial saw
typedef struct {
  bit arranged;
  bit active;
  bit sspl;
  bit write_ok;
  bit no_late_initfc2;
} init2_result_t;

// Kind and class of a packet start that a PHY logged, as text
function string init2_start_name(rx_dw_t word);
  kus_dllp dllp;
  string kind;
  string classes[3] = '{"P", "NP", "Cpl"};
  if (word.tlp) return "TLP";
  dllp = kus_dllp::decode(word.data);
  case (dllp.kind)
    DK_INITFC1: kind = "InitFC1";
    DK_INITFC2: kind = "InitFC2";
    DK_UPDATEFC: kind = "UpdateFC";
    default: return dllp.kind.name();
  endcase
  return {kind, "-", classes[int'(dllp.fc_cls)]};
endfunction

function bit init2_is_fc(rx_dw_t word, dllp_kind_e kind, cls_e c);
  kus_dllp dllp;
  if (!word.dllp) return 0;
  dllp = kus_dllp::decode(word.data);
  return dllp.kind == kind && dllp.fc_cls == c;
endfunction

// DWs of a logged start: two for a DLLP, the frame length of the framing DW for a TLP
function int init2_start_dws(rx_dw_t word);
  return word.dllp ? 2 : int'(word.data[26:16]);
endfunction

// Position of a logged start counted in DWs of the slot from a reference beat
function longint init2_linear(int port, int i, longint from);
  int width = SEG_DWS * int'(phy[port].vif.slot_segs);
  return (phy[port].rx_start_cycle[i] - from) * width + phy[port].rx_start_dw[i];
endfunction

// The stream from the card's first InitFC1-P on, as text
function string init2_stream(int port, int first, int count, longint from);
  string text = "";
  for (int i = first; i < first + count && i < phy[port].rx_start_cycle.size(); i++) begin
    text = {text, $sformatf(" %s@+%0d:%0d", init2_start_name(phy[port].rx_start_word[i]),
                            phy[port].rx_start_cycle[i] - from, phy[port].rx_start_dw[i])};
  end
  return text;
endfunction

// Check that the card placed its sets as asked, and give the beat of the first packet that must
// make the port DL_Active. The order inside one beat is the DW order of the stream, which the
// receiver takes in turn (doc/interface.rst: packets are found as on the link).
function bit init2_arrangement(int port, int gap, int tlp_at, int position, string trial,
                               output longint t0, output longint tlp_cycle,
                               output longint card_first);
  kus_tb_phy ph = phy[port];
  int first = -1;
  int order[$];
  int fc2;
  int behind;
  int tlp_index = -1;
  string names[$];
  longint from;
  t0 = -1;
  tlp_cycle = -1;
  card_first = -1;
  foreach (ph.rx_start_word[i]) begin
    if (init2_is_fc(ph.rx_start_word[i], DK_INITFC1, CLS_P)) begin
      first = i;
      break;
    end
  end
  if (first < 0 || ph.rx_start_word.size() < first + ((tlp_at != 0) ? 7 : 6)) begin
    kus_tb_log::error($sformatf("%s: the card's InitFC1 and InitFC2 sets never reached the stream", trial));
    return 0;
  end
  from = ph.rx_start_cycle[first];
  card_first = from;
  kus_tb_log::info($sformatf("%s: card stream (kind@beat:DW)%s", trial,
                             init2_stream(port, first, 8, from)));

  // Expected order: the InitFC1 set, the TLP when it goes behind that set, the InitFC2 set, the
  // TLP when it goes behind that one
  names = '{"InitFC1-P", "InitFC1-NP", "InitFC1-Cpl"};
  if (tlp_at == 1) names.push_back("TLP");
  names = {names, "InitFC2-P", "InitFC2-NP", "InitFC2-Cpl"};
  if (tlp_at == 2) names.push_back("TLP");
  foreach (names[k]) begin
    string seen = init2_start_name(ph.rx_start_word[first+k]);
    if (seen != names[k]) begin
      kus_tb_log::error($sformatf("%s: packet %0d from the InitFC1-P on is %s, expected %s", trial,
                                  k, seen, names[k]));
      return 0;
    end
  end
  if (ph.rx_start_dw[first] != position % (SEG_DWS * int'(ph.vif.slot_segs))) begin
    kus_tb_log::error($sformatf("%s: InitFC1-P at DW %0d, asked for DW %0d", trial,
                                ph.rx_start_dw[first], position));
    return 0;
  end

  // The InitFC1 set and what goes right behind it are contiguous
  fc2 = first + ((tlp_at == 1) ? 4 : 3);
  for (int k = first + 1; k < first + names.size(); k++) begin
    bit contiguous = init2_linear(port, k, from) ==
        init2_linear(port, k - 1, from) + init2_start_dws(ph.rx_start_word[k-1]);
    if (k == fc2 && gap > 0) begin
      // The InitFC2-P starts gap beats after the InitFC1-Cpl, or later right behind a packet
      // that spilled into that beat
      longint beats = ph.rx_start_cycle[k] - ph.rx_start_cycle[first+2];
      if (!(beats == gap || (beats > gap && contiguous))) begin
        kus_tb_log::error($sformatf("%s: InitFC2-P %0d beats after the InitFC1-Cpl, asked for %0d",
                                    trial, beats, gap));
        return 0;
      end
    end else if (!contiguous) begin
      kus_tb_log::error($sformatf("%s: %s is not right behind the packet before it", trial,
                                  init2_start_name(ph.rx_start_word[k])));
      return 0;
    end
  end
  if (tlp_at == 1) tlp_index = first + 3;
  if (tlp_at == 2) tlp_index = first + 6;
  t0 = ph.rx_start_cycle[fc2];
  if (tlp_index >= 0) begin
    tlp_cycle = ph.rx_start_cycle[tlp_index];
    if (tlp_cycle < t0) t0 = tlp_cycle;
  end
  return 1;
endfunction

// The switch's InitFC1 values reached the card before its own InitFC1 set
function bit init2_switch_first(int port, longint card_first);
  foreach (agent[port].dllp_log[i]) begin
    kus_dllp dllp = agent[port].dllp_log[i];
    if (agent[port].dllp_log_rx[i] && dllp.kind == DK_INITFC1 && dllp.fc_cls == CLS_CPL) begin
      return agent[port].dllp_log_cycles[i] < card_first;
    end
  end
  return 0;
endfunction

// The switch's InitFC2 DLLPs that reached the card after a cycle, and the last of them
function int init2_initfc2_after(int port, longint after, output longint last);
  int count = 0;
  last = -1;
  foreach (agent[port].dllp_log[i]) begin
    if (!agent[port].dllp_log_rx[i] || agent[port].dllp_log[i].kind != DK_INITFC2) continue;
    if (agent[port].dllp_log_cycles[i] <= after) continue;
    count++;
    last = agent[port].dllp_log_cycles[i];
  end
  return count;
endfunction

// Take a downstream port's link down and up again with the card's sets placed as asked. With
// tlp_at the card sends a 1-DW posted write to host memory in FC_INIT2, behind its InitFC1 set
// (1) or its InitFC2 set (2).
task automatic init2_trial_down(int port, int gap, int tlp_at, int position, int index,
                                output init2_result_t result);
  kus_dl_ref dl = agent[port].dl;
  kus_tb_phy ph = phy[port];
  int dev = port - 1;
  int delay = $urandom_range(160, 60);
  int waited = 0;
  int replays_before = dl.replays;
  int replayed_before = agent[port].replayed_sent;
  int naks_before = dl.naks_received;
  int link_ups_before;
  int write_id = -1;
  int host_writes_before = node[0].writes_seen;
  int late;
  int sspl_index;
  longint t0;
  longint tlp_cycle;
  longint card_first;
  longint sspl_cycle;
  longint late_cycle;
  logic [31:0] link;
  kus_tb_request req;
  string where = (tlp_at == 1) ? "behind its InitFC1 set" : "behind its InitFC2 set";
  string trial = $sformatf("trial %0d (port %0d x%0d, InitFC1-P at DW %0d, InitFC2 set %0d cycles after the InitFC1 set%s, card's InitFC1 %0d cycles into FC_INIT1)",
                           index, port, ph.lanes, position, gap,
                           (tlp_at != 0) ? {", posted write ", where} : "", delay);
  result = '{default: 0};
  kus_tb_log::info({trial, ": start"});

  // Card knobs for this link
  dl.init_fc_delay = delay;
  dl.init2_gap = gap;
  dl.init2_tlp_at = tlp_at;
  dl.keepalive_cycles = 5000;
  ph.idle_pct = 0;
  ph.initfc1_align_dws = '{position};
  ph.log_rx_starts = 1;
  ph.rx_start_cycle.delete();
  ph.rx_start_dw.delete();
  ph.rx_start_word.delete();
  agent[port].log_dllps = 1;
  agent[port].dllp_log.delete();
  agent[port].dllp_log_cycles.delete();
  agent[port].dllp_log_rx.delete();
  node[port].log_order = 1;
  node[port].order_log.delete();

  // Drop the link and train again
  ph.card_enable = 0;
  wait_cycles(40);
  ph.card_enable = 1;
  while (dl.state == REF_INACTIVE && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  link_ups_before = ph.link_ups;
  if (tlp_at != 0) begin
    write_id = agent[port].next_id;
    node[port].write_mem(node[0].slice_base(port, 0) + 64'(64 * (index % 64)), 1, 0);
  end

  // The sets and the write on the stream
  waited = 0;
  while (dl.init2_tlp_due || dl.state == REF_INACTIVE || dl.state == REF_FEATURE ||
         dl.state == REF_INIT1 || (tlp_at != 0 && !dl.init2_tlp_done) ||
         (dl.state == REF_INIT2 && dl.init_phase > 0)) begin
    wait_cycles(1);
    waited++;
    if (waited > 3000) break;
  end
  wait_cycles(4);
  result.arranged = init2_arrangement(port, gap, tlp_at, position, trial, t0, tlp_cycle,
                                      card_first);
  if (!result.arranged) begin
    init2_restore(port);
    wait_cycles(INIT2_WINDOW);
    wait_idle(20000);
    return;
  end
  if (!init2_switch_first(port, card_first)) begin
    kus_tb_log::error($sformatf("%s: the switch's InitFC1 set did not reach the card before the card's own",
                                trial));
  end

  // Data Link Layer Link Active, read once the bound has passed, and a host read once routing
  // is open for the port
  while (cycle < t0 + INIT2_ACTIVE_BOUND) wait_cycles(1);
  fork
    begin
      cfg_read(INT_BUS, dev, 12'h070, link);
    end
    begin
      while (cycle < t0 + INIT2_ACTIVE_BOUND + INIT2_ROUTE_OPEN) wait_cycles(1);
      while (!agent[0].queue_room()) wait_cycles(1);
      req = node[0].read_mem(node[port].slice_base(0, 0) + 64'(64 * (index % 64)), 1, port);
    end
  join
  result.active = link[29];
  kus_tb_log::info($sformatf("%s: Link Status %04h read from +%0d, Data Link Layer Link Active %0d",
                             trial, link[31:16], INIT2_ACTIVE_BOUND, link[29]));
  if (!link[29]) begin
    kus_tb_log::error($sformatf("%s: Link Status %04h, Data Link Layer Link Active clear when read %0d cycles or more after the card's %s",
                                trial, link[31:16], INIT2_ACTIVE_BOUND,
                                (t0 == tlp_cycle) ? "write" : "InitFC2 set"));
  end

  // Set_Slot_Power_Limit soon after DL_Active
  sspl_index = -1;
  while (cycle < t0 + INIT2_WINDOW) begin
    sspl_index = msg_index(port, MSG_SET_SLOT_POWER);
    if (sspl_index >= 0) break;
    wait_cycles(8);
  end
  sspl_cycle = (sspl_index >= 0) ? node[port].order_log[sspl_index].first_cycle : -1;
  result.sspl = sspl_cycle >= 0 && sspl_cycle - t0 <= INIT2_SSPL_BOUND;
  kus_tb_log::info($sformatf("%s: Set_Slot_Power_Limit at +%0d (bound %0d)", trial,
                             (sspl_cycle >= 0) ? sspl_cycle - t0 : -1, INIT2_SSPL_BOUND));
  if (!result.sspl) begin
    kus_tb_log::error($sformatf("%s: Set_Slot_Power_Limit %s, expected within %0d cycles of the card's %s",
                                trial, (sspl_cycle >= 0) ? $sformatf("%0d cycles after", sspl_cycle - t0) :
                                $sformatf("not sent within %0d cycles", INIT2_WINDOW),
                                INIT2_SSPL_BOUND, (t0 == tlp_cycle) ? "write" : "InitFC2 set"));
  end

  // No InitFC2 set from the switch one period later
  while (cycle < t0 + INIT2_WINDOW) wait_cycles(8);
  late = init2_initfc2_after(port, t0 + INIT2_LAST_INITFC2, late_cycle);
  result.no_late_initfc2 = late == 0;
  if (late > 0) begin
    kus_tb_log::error($sformatf("%s: the switch sent %0d InitFC2 DLLPs after +%0d, the last at +%0d, so it stayed in FC_INIT2",
                                trial, late, INIT2_LAST_INITFC2, late_cycle - t0));
  end

  // The write reached the host once, acknowledged, with no Nak and no replay
  wait_idle(20000);
  if (tlp_at != 0) begin
    int host_writes = node[0].writes_seen - host_writes_before;
    int replays = dl.replays - replays_before;
    int replayed = agent[port].replayed_sent - replayed_before;
    int naks = dl.naks_received - naks_before;
    bit acked = !agent[port].sent_tlps.exists(write_id) && ph.link_ups == link_ups_before &&
        agent[port].accepted > 0;
    result.write_ok = host_writes == 1 && replays == 0 && replayed == 0 && naks == 0 && acked;
    kus_tb_log::info($sformatf("%s: write reached the host %0d times, Acked %0d, card replays %0d (%0d frames), switch Naks %0d",
                               trial, host_writes, acked, replays, replayed, naks));
    if (!result.write_ok) begin
      kus_tb_log::error($sformatf("%s: the write sent in FC_INIT2 reached the host %0d times, Acked %0d, with %0d card replays and %0d Naks from the switch, expected once, Acked, without replay or Nak",
                                  trial, host_writes, acked, replays, naks));
    end
  end else begin
    result.write_ok = 1;
  end
  if (req != null && !req.done) kus_tb_log::error($sformatf("%s: the host read never completed", trial));
  init2_restore(port);
endtask

// Card knobs back to their defaults
function void init2_restore(int port);
  agent[port].dl.init_fc_delay = 0;
  agent[port].dl.init2_gap = -1;
  agent[port].dl.init2_tlp_at = 0;
  agent[port].dl.keepalive_cycles = 0;
  phy[port].idle_pct = 20;
  phy[port].initfc1_align_dws.delete();
  phy[port].log_rx_starts = 0;
  agent[port].log_dllps = 0;
endfunction

// The host's link goes down and up again with its partner's sets placed as asked. Every unit
// but the register block is reset and the downstream links train again. With tlp_at the host
// sends a configuration read of bridge 0 in FC_INIT2, behind its InitFC1 set (1) or its InitFC2
// set (2).
task automatic init2_trial_up(int gap, int tlp_at, int position, int index,
                              output init2_result_t result);
  kus_dl_ref dl = agent[0].dl;
  kus_tb_phy ph = phy[0];
  int delay = $urandom_range(160, 60);
  int waited = 0;
  int replays_before = dl.replays;
  int replayed_before = agent[0].replayed_sent;
  int naks_before = dl.naks_received;
  int late;
  int ports[$];
  longint t0;
  longint tlp_cycle;
  longint card_first;
  longint late_cycle;
  kus_tb_request req;
  string where = (tlp_at == 1) ? "behind its InitFC1 set" : "behind its InitFC2 set";
  string trial = $sformatf("trial %0d (port 0 x%0d, InitFC1-P at DW %0d, InitFC2 set %0d cycles after the InitFC1 set%s, host's InitFC1 %0d cycles into FC_INIT1)",
                           index, ph.lanes, position, gap,
                           (tlp_at != 0) ? {", configuration read ", where} : "", delay);
  result = '{default: 0};
  result.sspl = 1;
  kus_tb_log::info({trial, ": start"});
  dl.init_fc_delay = delay;
  dl.init2_gap = gap;
  dl.init2_tlp_at = tlp_at;
  dl.keepalive_cycles = 5000;
  ph.idle_pct = 0;
  ph.initfc1_align_dws = '{position};
  ph.log_rx_starts = 1;
  ph.rx_start_cycle.delete();
  ph.rx_start_dw.delete();
  ph.rx_start_word.delete();
  agent[0].log_dllps = 1;
  agent[0].dllp_log.delete();
  agent[0].dllp_log_cycles.delete();
  agent[0].dllp_log_rx.delete();

  // Drop the host's link; everything held in the switch is lost
  for (int p = 0; p < NUM_PORTS; p++) foreach (node[p].outstanding[tag]) node[p].outstanding[tag].may_be_lost = 1;
  foreach (e2e.expected_port[key]) if (e2e.delivered[key] == 0) e2e.mark_optional(key);
  ph.card_enable = 0;
  wait_cycles(40);
  ph.card_enable = 1;
  present_ports(ports);
  foreach (ports[i]) forget_card(ports[i]);
  forget_card(0);
  while (dl.state == REF_INACTIVE && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  for (int p = 0; p < NUM_PORTS; p++) node[p].outstanding.delete();
  if (tlp_at != 0) req = node[0].cfg(0, B0_BUS, 0, 0, 12'h000, 0);

  // The sets and the read on the stream
  waited = 0;
  while (dl.init2_tlp_due || dl.state == REF_INACTIVE || dl.state == REF_FEATURE ||
         dl.state == REF_INIT1 || (tlp_at != 0 && !dl.init2_tlp_done) ||
         (dl.state == REF_INIT2 && dl.init_phase > 0)) begin
    wait_cycles(1);
    waited++;
    if (waited > 3000) break;
  end
  wait_cycles(4);
  result.arranged = init2_arrangement(0, gap, tlp_at, position, trial, t0, tlp_cycle, card_first);
  if (result.arranged && !init2_switch_first(0, card_first)) begin
    kus_tb_log::error($sformatf("%s: the switch's InitFC1 set did not reach the host before the host's own",
                                trial));
  end

  // No InitFC2 set from the switch one period later. Without a read in the stream nothing else
  // goes to port 0 until then, because any TLP from the host would make it DL_Active.
  if (result.arranged) begin
    while (cycle < t0 + INIT2_WINDOW) wait_cycles(8);
    late = init2_initfc2_after(0, t0 + INIT2_LAST_INITFC2, late_cycle);
    result.no_late_initfc2 = late == 0;
    result.active = late == 0;
    if (late > 0) begin
      kus_tb_log::error($sformatf("%s: the switch sent %0d InitFC2 DLLPs after +%0d, the last at +%0d, so port 0 stayed in FC_INIT2",
                                  trial, late, INIT2_LAST_INITFC2, late_cycle - t0));
    end
  end

  // The read sent in FC_INIT2, or one sent now, completes with SC
  if (tlp_at == 0) req = node[0].cfg(0, B0_BUS, 0, 0, 12'h000, 0);
  waited = 0;
  while (req != null && !req.done && waited < 6000) begin
    wait_cycles(1);
    waited++;
  end
  if (req == null || !req.done) begin
    kus_tb_log::error($sformatf("%s: the configuration read of bridge 0 never completed", trial));
  end else begin
    kus_tb_log::info($sformatf("%s: configuration read of bridge 0 completed with status %0d after %0d cycles, data %08h",
                               trial, req.status, req.done_cycle - req.issue_cycle, req.data));
    if (req.status != CPL_SC || req.data != 32'h0100_4B55) begin
      kus_tb_log::error($sformatf("%s: configuration read of bridge 0 answered status %0d data %08h, expected SC and 01004B55",
                                  trial, req.status, req.data));
    end
  end
  result.write_ok = 1;
  if (tlp_at != 0) begin
    int replays = dl.replays - replays_before;
    int replayed = agent[0].replayed_sent - replayed_before;
    int naks = dl.naks_received - naks_before;
    result.write_ok = replays == 0 && replayed == 0 && naks == 0 && req != null && req.done &&
        req.status == CPL_SC;
    kus_tb_log::info($sformatf("%s: host replays %0d (%0d frames), switch Naks %0d", trial, replays,
                               replayed, naks));
    if (replays != 0 || replayed != 0 || naks != 0) begin
      kus_tb_log::error($sformatf("%s: the read sent in FC_INIT2 needed %0d host replays and met %0d Naks from the switch, expected none",
                                  trial, replays, naks));
    end
  end
  init2_restore(0);

  // Every link up again, and the bridges programmed afresh
  present_ports(ports);
  ports.push_front(0);
  wait_active(ports);
  program_bridge(0);
  foreach (ports[i]) if (ports[i] != 0) program_bridge(ports[i]);
  wait_idle(20000);
endtask

// Trials of +port (1) in +modes: the card's InitFC2 set 0 to +gaps (5) cycles after its InitFC1
// set, with the InitFC1-P at each DW of +positions (by default spread so that the sets fall
// inside one beat and across the boundary at each point). Gaps above +full_gaps (1) take the
// first, the fourth and the last position only, because their InitFC2 set starts a later beat
// anyway. +tlp=init1,init2 adds a posted write (a configuration read on port 0) right behind the
// InitFC1 set or the InitFC2 set; without it the trials carry no TLP. At gap 0 the InitFC2 set or
// the TLP shares a beat with the InitFC1 set at most positions, and the trial then expects the
// receiver to take the packets of a beat in their DW order, as the stream order requires.
task automatic test_dll_init2_sets();
  int port;
  int gaps;
  int full_gaps;
  int width;
  int index = 0;
  int failed = 0;
  int trials = 0;
  int positions[$];
  int tlp_ats[$];
  string list;
  string tlps;
  string summary = "";
  if (!$value$plusargs("port=%d", port)) port = 1;
  if (!$value$plusargs("tlp=%s", tlps)) tlps = "none";
  if (!$value$plusargs("gaps=%d", gaps)) gaps = (tlps == "none") ? 5 : 3;
  if (!$value$plusargs("full_gaps=%d", full_gaps)) full_gaps = 1;
  if (tlps == "none") tlp_ats.push_back(0);
  if (has_word(tlps, "init1")) tlp_ats.push_back(1);
  if (has_word(tlps, "init2")) tlp_ats.push_back(2);
  if (tlp_ats.size() == 0) begin
    kus_tb_log::error({"+tlp names none of none, init1 and init2: ", tlps});
    return;
  end
  bring_up_modes();
  wait_idle();
  if (!port_present(port)) begin
    kus_tb_log::error($sformatf("port %0d is absent in the stack modes given", port));
    return;
  end
  width = SEG_DWS * int'(phy[port].vif.slot_segs);
  if ($value$plusargs("positions=%s", list)) begin
    int start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        string word = list.substr(start, i - 1);
        positions.push_back(word.atoi());
        start = i + 1;
      end
    end
  end else begin
    // From the beat end back: both sets in one beat, the InitFC2 set across the boundary, the
    // boundary between the sets, the InitFC1 set across it, and a DLLP split by it
    int offsets[$];
    if (tlps == "none") offsets = '{0, 12, 8, 6, 4, 1};
    else offsets = '{0, 12, 6, 1};
    foreach (offsets[i]) begin
      int dw = (offsets[i] == 0) ? 0 : width - offsets[i];
      bit known = 0;
      foreach (positions[j]) if (positions[j] == dw) known = 1;
      if (dw >= 0 && !known) positions.push_back(dw);
    end
  end
  kus_tb_log::info($sformatf("port %0d x%0d: %0d-DW beats, InitFC1-P at DWs %p, gaps 0 to %0d, TLP %s",
                             port, phy[port].lanes, width, positions, gaps, tlps));

  foreach (tlp_ats[t]) begin
    for (int gap = 0; gap <= gaps; gap++) begin
      foreach (positions[i]) begin
        init2_result_t result;
        int errors_before = kus_tb_log::errors;
        if (gap > full_gaps && positions.size() > 3 && !(i == 0 || i == 3 || i == positions.size() - 1)) begin
          continue;
        end
        if (port == 0) init2_trial_up(gap, tlp_ats[t], positions[i], index, result);
        else init2_trial_down(port, gap, tlp_ats[t], positions[i], index, result);
        trials++;
        if (kus_tb_log::errors != errors_before) begin
          failed++;
          summary = {summary, $sformatf(" %s/gap%0d/DW%0d", (tlp_ats[t] == 0) ? "sets" :
                                        (tlp_ats[t] == 1) ? "tlp1" : "tlp2", gap, positions[i])};
        end
        // Port 0 has no Link Active bit and sends no Set_Slot_Power_Limit, so its DL_Active is
        // the absence of a late InitFC2 and its TLP is a configuration read
        kus_tb_log::info($sformatf("trial %0d done: arranged %0d, DL_Active %0d, Set_Slot_Power_Limit %0d, TLP %0d, no late InitFC2 %0d, %s",
                                   index, result.arranged, result.active, result.sspl,
                                   result.write_ok, result.no_late_initfc2,
                                   (kus_tb_log::errors == errors_before) ? "pass" : "FAIL"));
        index++;
      end
    end
  end
  $display("INIT2_SETS port %0d x%0d: %0d of %0d trials failed%s", port, phy[port].lanes, failed,
           trials, (failed > 0) ? {":", summary} : "");

  // A last relink with the card's defaults, so that no trial leaves the port in FC_INIT2
  if (port == 0) return;
  phy[port].card_enable = 0;
  wait_cycles(40);
  phy[port].card_enable = 1;
  wait_active('{0, port});
  wait_idle(20000);
  host_write_read(port, 4, 2);
  check_credits_idle();
endtask
