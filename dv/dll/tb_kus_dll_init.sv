// Flow control initialization testbench
module tb_kus_dll_init
  import kus_pkg::*;
  import kus_dl_ref_pkg::*;
#(
    parameter int WIDTH = 4
);

  localparam int DWS = WIDTH * SEG_DWS;

  // Cycles allowed from the beat that must end FC_INIT2 to DL_Active: 14 cycles for a TLP to
  // reach o_tlp (doc/dll.rst), its end flag and the two registers of kus_dlcm, with some margin
  localparam int UP_LIMIT = 24;

  // Cycles watched for DL_Active, and for the Ack of an accepted TLP (ACKNAK_LATENCY is 60)
  localparam int WAIT_LIMIT = 400;

  // Partner's InitFC values per class, unscaled
  localparam logic [7:0] PARTNER_HDR[NUM_CLS] = '{8'd64, 8'd16, 8'd0};
  localparam logic [11:0] PARTNER_DATA[NUM_CLS] = '{12'd512, 12'd16, 12'd0};

  // What follows the partner's InitFC1 set
  typedef enum {
    FOLLOW_INIT2,
    FOLLOW_UPDATE,
    FOLLOW_TLP,
    FOLLOW_INIT2_TLP
  } follow_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic linkup = 1'b0;
  csr_dl_t csr;
  rx_dw_t [DWS-1:0] phy_rx;
  seg_t [WIDTH-1:0] phy_tx;
  seg_t [WIDTH-1:0] ing_tlp;
  fc_set_t fc_alloc;
  fc_lim_set_t fc_limit;
  logic fc_limit_valid;
  dl_state_e dl_state;
  logic dl_up;
  logic tx_idle;
  logic ev_oor;
  logic ev_nak_sent;
  int slot_errors;

  always #1 clk = !clk;

  tb_kus_dll_slot #(
      .WIDTH(WIDTH)
  ) u_slot (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_lanes             (3'(WIDTH)),
      .i_csr_dl            (csr),
      .i_phy_rx            (phy_rx),
      .o_phy_tx            (phy_tx),
      .i_phy_tx_ready      (1'b1),
      .i_pl_linkup         (linkup),
      .i_retrain_busy      (1'b0),
      .o_retrain           (),
      .i_tlp               ('0),
      .i_tlp_valid         (1'b0),
      .o_tlp_ready         (),
      .i_tx_pending        (1'b0),
      .o_tlp               (ing_tlp),
      .i_fc_alloc          (fc_alloc),
      .i_fc_rcvd           ('0),
      .i_fc_init_ok        (1'b1),
      .o_fc_limit          (fc_limit),
      .o_fc_limit_valid    (fc_limit_valid),
      .o_dl_state          (dl_state),
      .o_dl_up             (dl_up),
      .o_tx_idle           (tx_idle),
      .o_ev_bad_tlp        (),
      .o_ev_bad_dllp       (),
      .o_ev_replay         (),
      .o_ev_replay_timeout (),
      .o_ev_replay_rollover(),
      .o_ev_nak_rcvd       (),
      .o_ev_nak_sent       (ev_nak_sent),
      .o_ev_oor            (ev_oor),
      .o_ev_oor_is_nak     (),
      .o_ev_oor_seq        (),
      .o_ev_oor_count      (),
      .o_ev_dl_protocol    (),
      .o_ev_dl_down        (),
      .o_errors            (slot_errors)
  );

  // Beats toward the slot, built packet by packet
  rx_dw_t [DWS-1:0] beats[$];
  rx_dw_t [DWS-1:0] building;
  int building_pos = 0;
  int mark_beat = -1;
  longint mark_cycle = -1;
  longint cycle = 0;
  int played = 0;

  function automatic void put(kus_dl_pkt pkt);
    rx_dw_t dws[$];
    pkt_to_dws(pkt, dws);
    foreach (dws[index]) begin
      building[building_pos] = dws[index];
      building_pos++;
      if (building_pos == DWS) begin
        beats.push_back(building);
        building = '0;
        building_pos = 0;
      end
    end
  endfunction

  // Close the beat being built, then leave whole idle beats until the next packet starts gap
  // beats after it
  function automatic void gap(int count);
    if (count == 0) return;
    if (building_pos > 0) begin
      beats.push_back(building);
      building = '0;
      building_pos = 0;
    end
    repeat (count - 1) beats.push_back('0);
  endfunction

  function automatic void close();
    gap(1);
  endfunction

  // Mark the beat of the next packet, whose arrival starts the count to DL_Active
  function automatic void mark();
    mark_beat = played + beats.size();
  endfunction

  function automatic void put_dllp(kus_dllp dllp);
    put(kus_dl_pkt::from_dllp(dllp));
  endfunction

  function automatic void put_fc_set(dllp_kind_e kind, logic [1:0] scale = 2'b00,
                                     int shift = 0);
    for (int c = 0; c < NUM_CLS; c++) begin
      put_dllp(kus_dllp::make_fc(kind, cls_e'(c), scale, PARTNER_HDR[c] >> shift, scale,
                                 PARTNER_DATA[c] >> shift));
    end
  endfunction

  function automatic void put_tlp(seq_t seq);
    kus_tlp    tlp = new();
    kus_dl_pkt pkt = new();
    tlp.fill_small(0);
    pkt.data = tlp.link_frame(seq);
    put(pkt);
  endfunction

  // Play the beats, one per cycle
  always @(negedge clk) begin
    if (beats.size() > 0) begin
      phy_rx = beats.pop_front();
      if (played == mark_beat) mark_cycle = cycle;
      played++;
    end else begin
      phy_rx = '0;
    end
  end

  // Watch the slot's DLLPs and the TLPs it passes on
  kus_seg_assembler tx_assembler = new("slot transmit stream");
  int slot_init1 = 0;
  int acks = 0;
  int naks = 0;
  seq_t last_ack = '0;
  int tlps_in = 0;
  int oor_events = 0;
  longint up_cycle = -1;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int seg = 0; seg < WIDTH; seg++) begin
        kus_dl_pkt pkt;
        kus_dllp   dllp;
        pkt = tx_assembler.push(phy_tx[seg]);
        if (pkt != null && pkt.is_dllp) begin
          dllp = kus_dllp::decode(pkt.dllp_content());
          case (dllp.kind)
            DK_INITFC1: slot_init1++;
            DK_ACK: begin
              acks++;
              last_ack = dllp.seq;
            end
            DK_NAK: naks++;
            default: ;
          endcase
        end
        if (ing_tlp[seg].valid && ing_tlp[seg].eop && !ing_tlp[seg].nullify) tlps_in++;
      end
      if (ev_oor) oor_events++;
      if (dl_up && up_cycle < 0) up_cycle = cycle;
    end
  end

  int errors = 0;
  int cases = 0;
  string group;

  function automatic void fail(string name, string text);
    errors++;
    $display("ERROR %s: %s", name, text);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset the slot and bring it to FC_INIT1 with its InitFC1 set sent. With a feature beat the
  // partner's Data_Link_Feature and InitFC1 set share one beat, sent while the slot is still in
  // DL_Feature.
  task automatic start(string name, bit scaled, bit feature_beat);
    int waited = 0;
    rst_n = 1'b0;
    linkup = 1'b0;
    beats.delete();
    building = '0;
    building_pos = 0;
    mark_beat = -1;
    mark_cycle = -1;
    wait_cycles(4);
    tx_assembler.flush();
    slot_init1 = 0;
    acks = 0;
    naks = 0;
    tlps_in = 0;
    oor_events = 0;
    up_cycle = -1;
    rst_n = 1'b1;
    wait_cycles(2);
    linkup = 1'b1;
    wait_cycles(40);
    put_dllp(kus_dllp::make_feature(1'b1, {22'd0, scaled}));
    if (feature_beat) put_fc_set(DK_INITFC1, scaled ? 2'b10 : 2'b00, scaled ? 2 : 0);
    close();
    while (slot_init1 < 3 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (slot_init1 < 3) fail(name, "the slot sent no InitFC1 set");
    wait_cycles(4);
    if (dl_state != (feature_beat ? DL_INIT2 : DL_INIT1)) begin
      fail(name, $sformatf("slot in %s after its InitFC1 set", dl_state.name()));
    end
  endtask

  // Wait for DL_Active and require it within UP_LIMIT cycles of the marked beat
  task automatic expect_up(string name);
    int waited = 0;
    while (beats.size() > 0 || (up_cycle < 0 && waited < WAIT_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    if (up_cycle < 0) begin
      fail(name, $sformatf("slot still in %s %0d cycles after the partner's beat",
                           dl_state.name(), waited));
    end else if (up_cycle - mark_cycle > longint'(UP_LIMIT) || up_cycle < mark_cycle) begin
      fail(name, $sformatf("DL_Active %0d cycles after the marked beat, limit %0d",
                           up_cycle - mark_cycle, UP_LIMIT));
    end else begin
      $display("%s: DL_Active %0d cycles after the marked beat", name, up_cycle - mark_cycle);
    end
  endtask

  // Require the TLPs taken and the Ack of the last, and no Nak
  task automatic expect_tlps(string name, int count);
    wait_cycles(WAIT_LIMIT);
    if (tlps_in != count) fail(name, $sformatf("%0d TLPs passed on, expected %0d", tlps_in, count));
    if (count > 0 && (acks == 0 || last_ack != seq_t'(count - 1))) begin
      fail(name, $sformatf("%0d Acks, last %0d, expected one naming %0d", acks, last_ack,
                           count - 1));
    end
    if (count == 0 && acks != 0) fail(name, $sformatf("%0d Acks for a discarded TLP", acks));
    if (naks != 0) fail(name, $sformatf("%0d Naks", naks));
  endtask

  // The partner's InitFC1 set, then after gap beats the DLLPs or TLP that must end FC_INIT2
  task automatic run_follow(follow_e follow, int gap_beats, int tlp_gap = 0);
    string name = $sformatf("%s gap %0d", follow.name(), gap_beats);
    if (follow == FOLLOW_INIT2_TLP) name = $sformatf("%s tlp gap %0d", name, tlp_gap);
    cases++;
    start(name, 1'b0, 1'b0);
    put_fc_set(DK_INITFC1);
    gap(gap_beats);
    mark();
    case (follow)
      FOLLOW_INIT2: put_fc_set(DK_INITFC2);
      FOLLOW_UPDATE: put_fc_set(DK_UPDATEFC);
      FOLLOW_TLP: put_tlp(0);
      default: begin
        put_fc_set(DK_INITFC2);
        gap(tlp_gap);
        put_tlp(0);
      end
    endcase
    close();
    expect_up(name);
    if (follow inside {FOLLOW_TLP, FOLLOW_INIT2_TLP}) expect_tlps(name, 1);
  endtask

  // A TLP between two InitFC1 of the set is received in FC_INIT1 and discarded without an Ack or
  // Nak, unless the last InitFC1 is in its beat, which makes the whole beat count as received in
  // FC_INIT2. The same TLP sent again after the InitFC2 set is accepted, or acknowledged as a
  // duplicate, so both copies of NEXT_RCV_SEQ agree.
  task automatic run_early_tlp(int gap_beats);
    string name = $sformatf("early TLP gap %0d", gap_beats);
    int want = (gap_beats == 0) ? 1 : 0;
    cases++;
    start(name, 1'b0, 1'b0);
    put_dllp(kus_dllp::make_fc(DK_INITFC1, CLS_P, 2'b00, PARTNER_HDR[0], 2'b00,
                               PARTNER_DATA[0]));
    put_dllp(kus_dllp::make_fc(DK_INITFC1, CLS_NP, 2'b00, PARTNER_HDR[1], 2'b00,
                               PARTNER_DATA[1]));
    put_tlp(0);
    gap(gap_beats);
    put_dllp(kus_dllp::make_fc(DK_INITFC1, CLS_CPL, 2'b00, PARTNER_HDR[2], 2'b00,
                               PARTNER_DATA[2]));
    gap(1);
    mark();
    put_fc_set(DK_INITFC2);
    close();
    expect_up(name);
    expect_tlps(name, want);
    put_tlp(0);
    close();
    expect_tlps(name, 1);
  endtask

  // An out-of-range Ack after the InitFC1 that completes the record is taken and reported. One
  // before it is discarded silently.
  task automatic run_acknak(bit after, int gap_beats);
    string name = $sformatf("Ack %s the record gap %0d", after ? "after" : "before", gap_beats);
    cases++;
    start(name, 1'b0, 1'b0);
    if (after) begin
      put_fc_set(DK_INITFC1);
      gap(gap_beats);
      put_dllp(kus_dllp::make_acknak(1'b0, 12'd100));
    end else begin
      put_dllp(kus_dllp::make_fc(DK_INITFC1, CLS_P, 2'b00, PARTNER_HDR[0], 2'b00,
                                 PARTNER_DATA[0]));
      put_dllp(kus_dllp::make_acknak(1'b0, 12'd100));
      gap(gap_beats);
      put_dllp(kus_dllp::make_fc(DK_INITFC1, CLS_NP, 2'b00, PARTNER_HDR[1], 2'b00,
                                 PARTNER_DATA[1]));
      put_dllp(kus_dllp::make_fc(DK_INITFC1, CLS_CPL, 2'b00, PARTNER_HDR[2], 2'b00,
                                 PARTNER_DATA[2]));
    end
    gap(1);
    mark();
    put_fc_set(DK_INITFC2);
    close();
    expect_up(name);
    if (after && oor_events != 1) begin
      fail(name, $sformatf("%0d out-of-range events, expected 1", oor_events));
    end
    if (!after && oor_events != 0) begin
      fail(name, $sformatf("%0d out-of-range events for an Ack before FC_INIT2", oor_events));
    end
  endtask

  // The partner's Data_Link_Feature with Scaled FC and its InitFC1 set in one beat, scale 4: the
  // InitFC1 values are recorded with their scale
  task automatic run_feature_beat(bit same_beat);
    string name = $sformatf("Scaled FC, Data_Link_Feature %s the InitFC1 set",
                            same_beat ? "in the beat of" : "a beat before");
    cases++;
    if (same_beat) begin
      start(name, 1'b1, 1'b1);
    end else begin
      start(name, 1'b1, 1'b0);
      put_fc_set(DK_INITFC1, 2'b10, 2);
    end
    gap(1);
    mark();
    put_fc_set(DK_INITFC2, 2'b10, 2);
    close();
    expect_up(name);
    for (int c = 0; c < NUM_CLS; c++) begin
      int want_hdr = (int'(PARTNER_HDR[c]) >> 2) << 2;
      int want_data = (int'(PARTNER_DATA[c]) >> 2) << 2;
      if (int'(fc_limit[c].hdr) != want_hdr || int'(fc_limit[c].data) != want_data ||
          fc_limit[c].hdr_inf != (want_hdr == 0) || fc_limit[c].data_inf != (want_data == 0)) begin
        fail(name, $sformatf("class %0d limit %0d/%0d, expected %0d/%0d", c, fc_limit[c].hdr,
                             fc_limit[c].data, want_hdr, want_data));
      end
    end
  endtask

  initial begin
    phy_rx = '0;
    csr = '0;
    csr.replay_timer = 16'd900;
    csr.acknak_timer = 16'd60;
    csr.fc_init_period = 16'd2000;
    csr.fc_update_period = 16'd60;
    csr.l1_idle = 16'd6000;
    csr.scaled_fc_en = 1'b1;
    fc_alloc[CLS_P] = '{hdr: FC_HDR_W'(320), data: FC_DATA_W'(2048)};
    fc_alloc[CLS_NP] = '{hdr: FC_HDR_W'(64), data: FC_DATA_W'(64)};
    fc_alloc[CLS_CPL] = '{hdr: FC_HDR_W'(320), data: FC_DATA_W'(1152)};
    $display("tb_kus_dll_init: %0d DW per beat", DWS);

    if (!$value$plusargs("case=%s", group)) group = "all";
    $display("case group %s", group);
    if (group inside {"all", "init2"}) begin
      for (int gap_beats = 0; gap_beats <= 5; gap_beats++) run_follow(FOLLOW_INIT2, gap_beats);
    end
    if (group inside {"all", "update"}) begin
      for (int gap_beats = 0; gap_beats <= 2; gap_beats++) run_follow(FOLLOW_UPDATE, gap_beats);
    end
    if (group inside {"all", "tlp"}) begin
      for (int gap_beats = 0; gap_beats <= 3; gap_beats++) run_follow(FOLLOW_TLP, gap_beats);
    end
    if (group inside {"all", "init2_tlp"}) begin
      for (int gap_beats = 0; gap_beats <= 3; gap_beats++) begin
        for (int tlp_gap = 0; tlp_gap <= 1; tlp_gap++) begin
          run_follow(FOLLOW_INIT2_TLP, gap_beats, tlp_gap);
        end
      end
    end
    if (group inside {"all", "early_tlp"}) begin
      for (int gap_beats = 0; gap_beats <= 2; gap_beats++) run_early_tlp(gap_beats);
    end
    if (group inside {"all", "acknak"}) begin
      for (int gap_beats = 0; gap_beats <= 1; gap_beats++) begin
        run_acknak(1'b1, gap_beats);
        run_acknak(1'b0, gap_beats + 1);
      end
    end
    if (group inside {"all", "feature"}) begin
      run_feature_beat(1'b0);
      run_feature_beat(1'b1);
    end
    if (cases == 0) fail(group, "no case of this name");

    errors += slot_errors + tx_assembler.errors;
    $display("%0d cases, %0d errors", cases, errors);
    if (errors == 0) $display("TEST PASSED dll_init");
    else $display("TEST FAILED dll_init: %0d errors", errors);
    $finish;
  end

endmodule

module tb_kus_dll_init_w2;
  tb_kus_dll_init #(.WIDTH(2)) u_tb ();
endmodule
