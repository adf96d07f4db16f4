// Data link state edges at the top level

// A port that takes every DLLP in the order received needs three DLLP exchanges from PL_LinkUp to
// DL_Active (Data_Link_Feature, InitFC1, InitFC2) with a card that answers at once. Each fits in
// the 300-cycle Ack and UpdateFC round trip on which doc/registers.rst bases the timer reset
// values, so DL_Active is due 900 cycles after PL_LinkUp. The trials move the card's resends and
// keepalives to 4,000 cycles and more, so a port that dropped a DLLP is still waiting then.
localparam int EDGE_BOUND = 900;
localparam int EDGE_TURN = 300;
localparam int EDGE_RESEND = 4000;
localparam int EDGE_UPDATE_PERIOD = 16;
localparam logic [15:0] EDGE_FC_UPDATE_PERIOD = 16'h002C;
localparam logic [15:0] EDGE_ACKNAK_LOG = 16'h0060;
localparam logic [15:0] EDGE_IRQ_STATUS = 16'h0040;
localparam logic [15:0] EDGE_CONTAIN_STATUS = 16'h00CC;

// Cycle at which the card placed, or received from the switch, the first DLLP of a kind after a
// cycle, -1 for none. cls -1 takes every class, and ack 1 only a Data_Link_Feature with Feature Ack.
function longint edge_first(int port, bit rx, dllp_kind_e kind, longint from, int cls = -1,
                            bit ack = 0);
  foreach (agent[port].dllp_log[i]) begin
    kus_dllp dllp = agent[port].dllp_log[i];
    if (agent[port].dllp_log_rx[i] != rx || dllp.kind != kind) continue;
    if (agent[port].dllp_log_cycles[i] < from) continue;
    if (cls >= 0 && int'(dllp.fc_cls) != cls) continue;
    if (ack && !dllp.feature_ack) continue;
    return agent[port].dllp_log_cycles[i];
  end
  return -1;
endfunction

// Position in the log of that DLLP, -1 for none
function int edge_index(int port, bit rx, dllp_kind_e kind, longint from, int cls = -1);
  foreach (agent[port].dllp_log[i]) begin
    kus_dllp dllp = agent[port].dllp_log[i];
    if (agent[port].dllp_log_rx[i] != rx || dllp.kind != kind) continue;
    if (agent[port].dllp_log_cycles[i] < from) continue;
    if (cls >= 0 && int'(dllp.fc_cls) != cls) continue;
    return i;
  end
  return -1;
endfunction

function string edge_at(longint at, longint from);
  return (at < 0) ? "none" : $sformatf("+%0d", at - from);
endfunction

// Bring up the port under test. Port 0 runs alone, so that its DL_Down reaches no other link.
task automatic edge_bring_up(int port);
  if (port != 0) begin
    bring_up_modes();
    wait_idle();
    return;
  end
  for (int p = 1; p < NUM_PORTS; p++) phy[p].vif.card_present = 1'b0;
  reset_dut();
  wait_cycles(4);
  wait_active('{0});
  program_bridge(0);
  wait_idle();
endtask

// Card settings for the trials: slow resends, small credits, and DLLPs packed from DW 0
task automatic edge_card(int port);
  kus_dl_ref dl = agent[port].dl;
  dl.fc_init_period = EDGE_RESEND;
  dl.keepalive_cycles = 2 * EDGE_RESEND;
  dl.adv_hdr = '{2, 1, 2};
  dl.adv_data = '{16, 1, 16};
  phy[port].idle_pct = 0;
  apb.write(EDGE_FC_UPDATE_PERIOD, EDGE_UPDATE_PERIOD);
  kus_tb_log::info($sformatf("port %0d: card resends every %0d cycles and offers P %0d/%0d NP %0d/%0d Cpl %0d/%0d; FC_UPDATE_PERIOD %0d",
                             port, EDGE_RESEND, dl.adv_hdr[0], dl.adv_data[0], dl.adv_hdr[1],
                             dl.adv_data[1], dl.adv_hdr[2], dl.adv_data[2], EDGE_UPDATE_PERIOD));
endtask

// Take the port's link down and wait for PL_LinkUp to rise again. Link Disable on a downstream
// port, and the loss of the link on port 0. The knobs of the new link are set by then.
task automatic edge_relink(int port, output longint rise);
  kus_tb_phy ph = phy[port];
  logic [31:0] link;
  int waited = 0;
  int ups = ph.link_ups;
  wait_idle();
  if (port == 0) begin
    ph.card_enable = 0;
    while (ph.vif.linkup === 1'b1) wait_cycles(1);
    wait_cycles(32);
  end else begin
    cfg_read(INT_BUS, port - 1, 12'h070, link);
    cfg_write(INT_BUS, port - 1, 12'h070, (link & 32'hFF) | 32'h10, 4'h1);
    while (ph.vif.linkup === 1'b1 && waited < 4000) begin
      wait_cycles(1);
      waited++;
    end
    if (ph.vif.linkup === 1'b1) kus_tb_log::error($sformatf("port %0d: PL_LinkUp high 4000 cycles after Link Disable", port));
    drop_stale_writes(port);
  end

  // Log every DLLP of the new link
  agent[port].dllp_log.delete();
  agent[port].dllp_log_cycles.delete();
  agent[port].dllp_log_rx.delete();
  agent[port].log_dllps = 1;
  node[port].log_order = 1;
  node[port].order_log.delete();
  if (port == 0) ph.card_enable = 1;
  else cfg_write(INT_BUS, port - 1, 12'h070, link & 32'hEF, 4'h1);
  waited = 0;
  while (!(ph.link_ups > ups && agent[port].up_cycles >= 0) && waited < 4000) begin
    wait_cycles(1);
    waited++;
  end
  rise = agent[port].up_cycle;
  if (ph.link_ups == ups) kus_tb_log::error($sformatf("port %0d: PL_LinkUp did not rise again", port));
endtask

// DL_Active of the switch's port by EDGE_BOUND cycles after PL_LinkUp. The card must be
// DL_Active by then, which it becomes on the port's InitFC2. A downstream port reports DL_Active in
// Link Status and sends Set_Slot_Power_Limit on entering it, and every port sends UpdateFC only in
// DL_Active, the first within 16 FC_UPDATE_PERIODs. A port found late is given until the card's
// resends to get there, and active tells whether it did, so that a trial can skip its traffic.
task automatic edge_check_active(int port, longint rise, string trial, output bit active);
  kus_dl_ref dl = agent[port].dl;
  longint card_active = -1;
  longint sspl = -1;
  longint update;
  logic [31:0] link = '0;
  while (cycle < rise + EDGE_BOUND) begin
    if (card_active < 0 && dl.state == REF_ACTIVE) card_active = cycle;
    wait_cycles(1);
  end
  if (card_active < 0 && dl.state == REF_ACTIVE) card_active = cycle;
  if (port != 0) cfg_read(INT_BUS, port - 1, 12'h070, link);
  while (cycle < rise + EDGE_BOUND + 16 * EDGE_UPDATE_PERIOD + 32) wait_cycles(1);
  update = edge_first(port, 1, DK_UPDATEFC, rise);
  if (port != 0 && msg_index(port, MSG_SET_SLOT_POWER) >= 0) begin
    sspl = node[port].order_log[msg_index(port, MSG_SET_SLOT_POWER)].first_cycle;
  end
  $display("EDGE %s: card DL_Active %s, switch's first UpdateFC %s, Set_Slot_Power_Limit %s, Link Status %04h after PL_LinkUp (bound %0d)",
           trial, edge_at(card_active, rise), edge_at(update, rise), edge_at(sspl, rise),
           link[31:16], EDGE_BOUND);
  if (card_active < 0) begin
    kus_tb_log::error($sformatf("%s: card not DL_Active %0d cycles after PL_LinkUp (state %s), so the port sent no InitFC2",
                                trial, EDGE_BOUND, dl.state.name()));
  end
  if (update < 0 || update > rise + EDGE_BOUND + 16 * EDGE_UPDATE_PERIOD + 32) begin
    kus_tb_log::error($sformatf("%s: no UpdateFC from the port %0d cycles after PL_LinkUp, so it was not DL_Active by %0d",
                                trial, EDGE_BOUND + 16 * EDGE_UPDATE_PERIOD + 32, EDGE_BOUND));
  end
  active = update >= 0;
  if (update < 0) begin
    while (edge_first(port, 1, DK_UPDATEFC, rise) < 0 && cycle < rise + 3 * EDGE_RESEND) begin
      wait_cycles(16);
    end
    update = edge_first(port, 1, DK_UPDATEFC, rise);
    active = update >= 0;
    kus_tb_log::info($sformatf("%s: switch's first UpdateFC %s after PL_LinkUp", trial,
                               edge_at(update, rise)));
    if (!active) kus_tb_log::error($sformatf("%s: port never DL_Active, trial traffic skipped", trial));
  end
  if (port == 0) return;
  if (!link[29]) begin
    kus_tb_log::error($sformatf("%s: Link Status %04h read after +%0d without Data Link Layer Link Active",
                                trial, link[31:16], EDGE_BOUND));
  end
  if (sspl < 0 || sspl > rise + EDGE_BOUND) begin
    kus_tb_log::error($sformatf("%s: Set_Slot_Power_Limit %s after PL_LinkUp, expected by +%0d",
                                trial, edge_at(sspl, rise), EDGE_BOUND));
  end
endtask

// The port's Data Link Feature Status holds the card's Data_Link_Feature, or nothing
task automatic edge_check_feature(int port, bit exchanged, string trial);
  int bus = (port == 0) ? B0_BUS : INT_BUS;
  int dev = (port == 0) ? 0 : port - 1;
  bit scaled = exchanged && agent[port].dl.scaled_fc_support;
  cfg_expect(bus, dev, 12'h108, {exchanged, 30'd0, scaled}, 32'hFFFF_FFFF,
             $sformatf("%s: bridge %0d Data Link Feature Status", trial, port));
endtask

// The port uses the credits the card offered: host traffic beyond them, which the card checks for
// overruns, and each TLP delivered once. Port 0 takes completions of configuration reads issued
// back to back.
task automatic edge_traffic(int port, string trial);
  kus_tb_request reqs[$];
  int waited = 0;
  if (port != 0) begin
    host_write_read(port, 16, 6);
    return;
  end
  for (int i = 0; i < 6; i++) begin
    while (!agent[0].queue_room()) wait_cycles(1);
    reqs.push_back(node[0].cfg(0, B0_BUS, 0, 0, 12'h000, 0));
  end
  foreach (reqs[i]) begin
    while (!reqs[i].done && waited < 4000) begin
      wait_cycles(1);
      waited++;
    end
    if (!reqs[i].done) begin
      kus_tb_log::error($sformatf("%s: configuration read %0d of 6 never completed", trial, i));
    end else if (reqs[i].status != CPL_SC) begin
      kus_tb_log::error($sformatf("%s: configuration read %0d completed with status %0d", trial, i,
                                  reqs[i].status));
    end
  end
  kus_tb_log::info($sformatf("%s: 6 configuration reads completed under %0d completion header credits",
                             trial, agent[0].dl.adv_hdr[CLS_CPL]));
  wait_idle();
endtask

// Port under test (+port, 1 by default) in the stack modes of +modes
task automatic edge_port(output int port);
  if (!$value$plusargs("port=%d", port)) port = 1;
  edge_bring_up(port);
  if (port != 0 && !port_present(port)) begin
    kus_tb_log::error($sformatf("port %0d is absent in the stack modes given", port));
    port = -1;
    return;
  end
  edge_card(port);
endtask

// The card's first Data_Link_Feature falls in beat 0 to 3 after PL_LinkUp rises, without and with
// Feature Ack, and the card sends no other until 600 cycles after link-up. The port must take it:
// without Feature Ack it answers with a Data_Link_Feature with Feature Ack (doc/dll.rst sends one
// more after the partner's first), and with Feature Ack it leaves DL_Feature and sends InitFC1
// (doc/interface.rst). Either comes within one round trip of the card's DLLP. A card that sets
// Feature Ack before it has seen the port's is outside the PCIe rules, but doc/interface.rst
// still decides the outcome.
task automatic test_dll_edge_feature();
  localparam int HOLD = 600;
  int port;
  int index = 0;
  edge_port(port);
  if (port < 0) return;
  for (int ack = 0; ack <= 1; ack++) begin
    for (int beat = 0; beat <= 3; beat++) begin
      kus_dl_ref dl = agent[port].dl;
      longint rise;
      longint card_feature;
      longint answer;
      int first;
      bit active;
      string trial = $sformatf("feature trial %0d (port %0d, card's first Data_Link_Feature %s Feature Ack in beat %0d after PL_LinkUp)",
                               index, port, ack ? "with" : "without", beat);
      dl.feature_delay = beat;
      dl.feature_hold = HOLD;
      dl.feature_ack_first = ack;
      edge_relink(port, rise);
      edge_check_active(port, rise, trial, active);
      card_feature = edge_first(port, 0, DK_FEATURE, rise);
      first = edge_index(port, 0, DK_FEATURE, rise);
      answer = ack ? edge_first(port, 1, DK_INITFC1, rise) :
          edge_first(port, 1, DK_FEATURE, rise, -1, 1);
      $display("EDGE %s: PL_LinkUp at cycle %0d; card's Feature %s; switch's Feature %s, Feature with Feature Ack %s, InitFC1 %s; %s %0d cycles after the card's Feature (bound %0d)",
               trial, rise, edge_at(card_feature, rise),
               edge_at(edge_first(port, 1, DK_FEATURE, rise), rise),
               edge_at(edge_first(port, 1, DK_FEATURE, rise, -1, 1), rise),
               edge_at(edge_first(port, 1, DK_INITFC1, rise), rise),
               ack ? "InitFC1" : "Feature Ack", (answer < 0) ? -1 : answer - card_feature,
               EDGE_TURN);
      if (first < 0 || card_feature != rise + beat || agent[port].dllp_log[first].feature_ack != ack) begin
        kus_tb_log::error($sformatf("%s: arrangement not reached, the card's Feature went out at %s",
                                    trial, edge_at(card_feature, rise)));
      end else if (answer < 0 || answer - card_feature > EDGE_TURN) begin
        kus_tb_log::error($sformatf("%s: the port's %s came %s after PL_LinkUp, expected within %0d cycles of the card's Feature at +%0d",
                                    trial, ack ? "InitFC1" : "Data_Link_Feature with Feature Ack",
                                    edge_at(answer, rise), EDGE_TURN, beat));
      end
      agent[port].log_dllps = 0;
      if (active) begin
        wait_idle();
        edge_check_feature(port, 1, trial);
        edge_traffic(port, trial);
      end
      index++;
    end
  end
  agent[port].dl.feature_delay = 0;
  agent[port].dl.feature_hold = 0;
  agent[port].dl.feature_ack_first = 0;
  check_credits_idle();
endtask

// The card sends its InitFC1 set right behind its Data_Link_Feature with Feature Ack, in the same
// beat and in the next, and a card without DL_Feature sends it at once in beat 0. The port leaves
// DL_Feature on the Feature Ack or on the InitFC1, and must record every InitFC1 of the set,
// because it takes the first InitFC1 or InitFC2 of each type (doc/interface.rst). A port that
// dropped them would wait for the card's next set, 4,000 cycles later.
task automatic test_dll_edge_init1();
  int port;
  int index = 0;
  edge_port(port);
  if (port < 0) return;
  for (int round = 0; round < 2; round++) begin
    for (int how = 0; how <= 2; how++) begin
      kus_dl_ref dl = agent[port].dl;
      longint rise;
      longint ack_at;
      longint set_at[NUM_CLS];
      longint expected;
      bit exchange = how < 2;
      bit active;
      string trial;
      trial = exchange ? $sformatf("InitFC1 trial %0d (port %0d, card's InitFC1 set %s its Feature Ack)",
                                   index, port, (how == 0) ? "in the same beat as" : "in the beat after") :
          $sformatf("InitFC1 trial %0d (port %0d, card without DL_Feature, InitFC1 set in beat 0)", index,
                    port);
      dl.feature_exchange = exchange;
      dl.init1_behind_feature = exchange;
      dl.init1_feature_gap = how;
      edge_relink(port, rise);
      edge_check_active(port, rise, trial, active);

      // The set went where the trial put it. Same beat relies on the order inside one beat.
      ack_at = edge_first(port, 0, DK_FEATURE, rise, -1, 1);
      for (int c = 0; c < NUM_CLS; c++) set_at[c] = edge_first(port, 0, DK_INITFC1, rise, c);
      expected = exchange ? ack_at + how : rise;
      $display("EDGE %s: card's Feature Ack %s, InitFC1 P %s NP %s Cpl %s; switch's Feature Ack %s, InitFC1 %s, InitFC2 %s",
               trial, edge_at(ack_at, rise), edge_at(set_at[0], rise), edge_at(set_at[1], rise),
               edge_at(set_at[2], rise), edge_at(edge_first(port, 1, DK_FEATURE, rise, -1, 1), rise),
               edge_at(edge_first(port, 1, DK_INITFC1, rise), rise),
               edge_at(edge_first(port, 1, DK_INITFC2, rise), rise));
      if ((exchange && ack_at < 0) || set_at[0] != expected || set_at[1] != expected ||
          set_at[2] != expected) begin
        kus_tb_log::error($sformatf("%s: arrangement not reached", trial));
      end
      if (exchange && edge_first(port, 1, DK_INITFC1, rise) >= 0 &&
          edge_first(port, 1, DK_INITFC1, rise) < set_at[2]) begin
        kus_tb_log::error($sformatf("%s: arrangement not reached, the port's InitFC1 came before the card's set",
                                    trial));
      end
      agent[port].log_dllps = 0;
      if (active) begin
        wait_idle();
        edge_check_feature(port, exchange, trial);
        edge_traffic(port, trial);
      end
      index++;
    end
  end
  agent[port].dl.feature_exchange = 1;
  agent[port].dl.init1_behind_feature = 0;
  agent[port].dl.init1_feature_gap = 0;
  check_credits_idle();
endtask

// An Ack or Nak right ahead of the card's InitFC1-Cpl that completes the port's record, or behind
// it, in the same beat or 1 to 32 beats later. The card sends its set 120 cycles into its FC_INIT1,
// after the port's whole InitFC1 set has reached it, so the port enters FC_INIT2 on the
// InitFC1-Cpl. The card's InitFC2 set follows 12 cycles after it, clear of the exit from FC_INIT1,
// and the Acks from 16 beats on come after that set. Acks and Naks are taken from FC_INIT2 on, in
// the order received between beats (doc/interface.rst): one in an earlier beat than the
// InitFC1-Cpl is discarded silently, and one behind it is taken. One ahead of it in the same beat
// is taken too, because the beat that completes the record is live as a whole.
// A Nak of 4095, in range while nothing was sent, counts in NAK_RCVD. An Ack of 0x123 is out of
// range, sets ACKNAK_RANGE and DL_PROTOCOL and is logged.
task automatic test_dll_edge_acknak();
  localparam seq_t OUT_OF_RANGE = 12'h123;
  int port;
  int index = 0;
  int gaps[$] = '{0, 1, 2, 4, 8, 12, 16, 24, 32};
  int taken_wrong = 0;
  edge_port(port);
  if (port < 0) return;
  apb.write(EDGE_ACKNAK_LOG, 32'hC000_0000);
  for (int nak = 1; nak >= 0; nak--) begin
    for (int pos = -1; pos <= 1; pos += 2) begin
      foreach (gaps[g]) begin
        kus_dl_ref dl = agent[port].dl;
        int gap = gaps[g];
        seq_t seq = nak ? 12'hFFF : OUT_OF_RANGE;
        bit taken = pos > 0 || gap == 0;
        longint rise;
        longint cpl_at;
        longint acknak_at;
        int cpl_index;
        int acknak_index;
        logic [31:0] replay_before;
        logic [31:0] nak_before;
        logic [31:0] replay_after;
        logic [31:0] nak_after;
        logic [31:0] status;
        logic [31:0] acknak_log;
        logic [31:0] contained;
        logic [31:0] expected_log;
        int range_delta;
        int nak_delta;
        bit want_range;
        bit want_nak;
        bit active;
        longint init2_at;
        string trial = $sformatf("Ack/Nak trial %0d (port %0d, %s %03h %s the card's InitFC1-Cpl, %0d beats apart)",
                                 index, port, nak ? "Nak" : "Ack", seq,
                                 (pos < 0) ? "ahead of" : "behind", gap);
        if (pos < 0 && gap > 1) continue;
        apb.read(replay_count_addr(port), replay_before);
        apb.read(16'(16'h0408 + 16 * port), nak_before);
        dl.init_fc_delay = 120;
        dl.init1_acknak_pos = pos;
        dl.init1_acknak_gap = gap;
        dl.init1_acknak_nak = nak;
        dl.init1_acknak_seq = seq;
        if (taken && !nak) link_error(port, "acknak_range");
        edge_relink(port, rise);
        edge_check_active(port, rise, trial, active);
        wait_cycles(100);

        // Where the Ack or Nak fell. Zero beats apart relies on the order inside one beat.
        cpl_index = edge_index(port, 0, DK_INITFC1, rise, CLS_CPL);
        acknak_index = edge_index(port, 0, nak ? DK_NAK : DK_ACK, rise);
        cpl_at = (cpl_index < 0) ? -1 : agent[port].dllp_log_cycles[cpl_index];
        init2_at = edge_first(port, 0, DK_INITFC2, rise);
        acknak_at = (acknak_index < 0) ? -1 : agent[port].dllp_log_cycles[acknak_index];
        $display("EDGE %s: switch's InitFC1 P %s NP %s Cpl %s; card's InitFC1-Cpl %s, %s %s, InitFC2 %s; switch's InitFC2 %s",
                 trial, edge_at(edge_first(port, 1, DK_INITFC1, rise, CLS_P), rise),
                 edge_at(edge_first(port, 1, DK_INITFC1, rise, CLS_NP), rise),
                 edge_at(edge_first(port, 1, DK_INITFC1, rise, CLS_CPL), rise), edge_at(cpl_at, rise),
                 nak ? "Nak" : "Ack", edge_at(acknak_at, rise),
                 edge_at(init2_at, rise),
                 edge_at(edge_first(port, 1, DK_INITFC2, rise), rise));
        if (cpl_index < 0 || acknak_index < 0 || acknak_at - cpl_at != pos * gap ||
            (gap == 0 && (acknak_index - cpl_index) * pos <= 0)) begin
          kus_tb_log::error($sformatf("%s: arrangement not reached", trial));
        end
        if (init2_at < 0 || (edge_first(port, 1, DK_INITFC2, rise) >= 0 &&
                             edge_first(port, 1, DK_INITFC2, rise) < init2_at)) begin
          kus_tb_log::error($sformatf("%s: arrangement not reached, the card's InitFC2 set came at %s, after the port's",
                                      trial, edge_at(init2_at, rise)));
        end
        for (int c = 0; c < NUM_CLS; c++) begin
          longint at = edge_first(port, 1, DK_INITFC1, rise, c);
          if (at < 0 || at > cpl_at) begin
            kus_tb_log::error($sformatf("%s: arrangement not reached, the port's InitFC1 of class %0d came at %s, after the card's InitFC1-Cpl",
                                        trial, c, edge_at(at, rise)));
          end
        end
        agent[port].log_dllps = 0;

        // Taken behind or in the same beat, discarded in an earlier beat
        apb.read(replay_count_addr(port), replay_after);
        apb.read(16'(16'h0408 + 16 * port), nak_after);
        apb.read(err_status_addr(port), status);
        apb.read(EDGE_ACKNAK_LOG, acknak_log);
        apb.read(EDGE_CONTAIN_STATUS, contained);
        range_delta = 16'(replay_after[31:16] - replay_before[31:16]);
        nak_delta = 16'(nak_after[31:16] - nak_before[31:16]);
        want_range = taken && !nak;
        want_nak = taken && nak;
        expected_log = want_range ? {1'b1, 1'b0, 10'h0, 4'(port), 3'h0, 1'b0, 12'(seq)} : 32'h0;
        $display("EDGE %s: expected %s; ACKNAK_RANGE +%0d (expected %0d), NAK_RCVD +%0d (expected %0d), REPLAYS +%0d, PORT%0d_ERR_STATUS %08h, ACKNAK_LOG %08h (expected %08h), CONTAIN_STATUS %08h",
                 trial, taken ? "taken" : "discarded", range_delta, want_range, nak_delta, want_nak,
                 16'(replay_after[15:0] - replay_before[15:0]), port, status, acknak_log,
                 expected_log, contained);
        // The log fields hold their old values once VALID is cleared
        if (range_delta != want_range || nak_delta != want_nak || status[11:10] != {2{want_range}} ||
            (want_range ? acknak_log !== expected_log : acknak_log[31:30] != 2'b00)) begin
          taken_wrong++;
          kus_tb_log::error($sformatf("%s: the %s was %s, expected %s (ACKNAK_RANGE +%0d, NAK_RCVD +%0d, ERR_STATUS %08h, ACKNAK_LOG %08h)",
                                      trial, nak ? "Nak" : "Ack",
                                      (range_delta + nak_delta > 0) ? "taken" : "not taken",
                                      taken ? "taken" : "discarded", range_delta, nak_delta,
                                      status, acknak_log));
        end
        if (port != 0 && contained[port]) begin
          kus_tb_log::error($sformatf("%s: port %0d contained with CONTAIN_CTRL clear", trial, port));
        end

        // Clear the logs for the next trial
        apb.write(err_status_addr(port), 32'hFFFF_FFFF);
        apb.write(EDGE_ACKNAK_LOG, 32'hC000_0000);
        apb.write(EDGE_IRQ_STATUS, 32'hFFFF_FFFF);
        if (active) begin
          wait_idle();
          edge_traffic(port, trial);
        end
        index++;
      end
    end
  end
  kus_tb_log::info($sformatf("port %0d: %0d of %0d Ack and Nak trials handled against the order rule",
                             port, taken_wrong, index));
  agent[port].dl.init1_acknak_pos = 0;
  agent[port].dl.init_fc_delay = 0;
  check_credits_idle();
endtask

task automatic run_test_dltrans(string name);
  case (name)
    "dll_edge_feature": test_dll_edge_feature();
    "dll_edge_init1": test_dll_edge_init1();
    "dll_edge_acknak": test_dll_edge_acknak();
    default: kus_tb_log::error({"unknown test ", name});
  endcase
endtask
