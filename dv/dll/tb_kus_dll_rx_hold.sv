// Receiver hold-down testbench
module tb_kus_dll_rx_hold
  import kus_pkg::*;
  import kus_dl_ref_pkg::*;
#(
    parameter int WIDTH = 4
);

  localparam int DWS = WIDTH * SEG_DWS;
  localparam int LEVELS = $clog2(DWS);
  localparam int CNT_W = $clog2(DWS / 2 + 1);
  localparam int LEVEL_W = $clog2(64 * DWS + 1);

  // Cycles from a beat on i_phy_rx to its DLLP results (doc/dll.rst)
  localparam int LAT_DLLP = LEVELS + 5;

  // Cycle of the fall of PL_LinkUp, and the hold-down times swept
  localparam int FALL = 4 * LAT_DLLP;
  localparam int HOLDS = 6;
  localparam int HOLD[HOLDS] = '{1, 2, LAT_DLLP - 1, LAT_DLLP, LAT_DLLP + 1, 3 * LAT_DLLP + 7};
  localparam int HOLD_MAX = 3 * LAT_DLLP + 7;

  // Cycles from the rise of PL_LinkUp to the own InitFC1 set, when the open flag rises
  localparam int INIT = 2 * LAT_DLLP;
  localparam int CYCLES = FALL + HOLD_MAX + INIT + 4 * LAT_DLLP;

  // NEXT_TRANSMIT_SEQ of the link before the fall and of the new link from FC_INIT2, far ahead of
  // every Ack sent
  localparam seq_t NTS_UP = 12'h800;
  localparam seq_t NTS_NEW = 12'h800;

  // Which link an Ack or Nak of the stream belongs to, by the cycle of its beat
  typedef enum {
    LINK_OLD,
    LINK_INIT,
    LINK_NEW
  } link_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic linkup = 1'b0;
  logic rx_open = 1'b0;
  logic purge = 1'b0;
  rx_dw_t [DWS-1:0] phy_rx;
  seq_t nts;

  seg_t [WIDTH-1:0] tlp;
  logic tlp_rcvd;
  logic acknak_valid;
  logic acknak_nak;
  seq_t acknak_seq;
  logic [CNT_W-1:0] oor_count;
  logic oor_nak;
  seq_t oor_seq;
  logic [FC_KINDS-1:0][NUM_CLS-1:0] fc_valid;
  dllp_t [FC_KINDS-1:0][NUM_CLS-1:0] fc;
  logic fc_live;
  logic feature_valid;
  dllp_t feature;
  logic [PM_KINDS-1:0] pm_valid;
  logic acknak_req;
  logic send_nak;
  seq_t send_seq;
  logic [LEVEL_W-1:0] fifo_level;
  logic ev_bad_tlp;
  logic ev_bad_dllp;
  logic ev_fifo_overflow;

  kus_dll_rx #(
      .WIDTH(WIDTH)
  ) u_rx (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_lanes             (3'(WIDTH)),
      .i_phy_rx            (phy_rx),
      .i_pl_linkup         (linkup),
      .i_rx_open           (rx_open),
      .i_purge             (purge),
      .i_acknak_limit      (16'd100),
      .i_nts               (nts),
      .o_tlp               (tlp),
      .o_tlp_rcvd          (tlp_rcvd),
      .o_rcvd_acknak_valid (acknak_valid),
      .o_rcvd_acknak_nak   (acknak_nak),
      .o_rcvd_acknak_seq   (acknak_seq),
      .o_rcvd_oor_count    (oor_count),
      .o_rcvd_oor_nak      (oor_nak),
      .o_rcvd_oor_seq      (oor_seq),
      .o_rcvd_fc_valid     (fc_valid),
      .o_rcvd_fc           (fc),
      .o_rcvd_fc_live      (fc_live),
      .o_rcvd_feature_valid(feature_valid),
      .o_rcvd_feature      (feature),
      .o_rcvd_pm_valid     (pm_valid),
      .o_acknak_req        (acknak_req),
      .o_acknak_nak        (send_nak),
      .o_acknak_seq        (send_seq),
      .i_acknak_sent       (1'b0),
      .o_fifo_level        (fifo_level),
      .o_ev_bad_tlp        (ev_bad_tlp),
      .o_ev_bad_dllp       (ev_bad_dllp),
      .o_ev_fifo_overflow  (ev_fifo_overflow)
  );

  always #1 clk = ~clk;

  // Expected DLLP results of one beat
  typedef struct {
    bit acknak;
    bit nak;
    seq_t seq;
    logic [FC_KINDS-1:0][NUM_CLS-1:0] fc_valid;
    dllp_t fc[FC_KINDS][NUM_CLS];
    bit feature_valid;
    dllp_t feature;
    logic [PM_KINDS-1:0] pm_valid;
    int bad;
    int acknaks;
    logic [NUM_CLS-1:0] init;
  } beat_expect_t;

  beat_expect_t expect_beat[CYCLES];
  bit flushed[CYCLES];
  bit enabled[CYCLES];
  bit live[CYCLES];

  int errors = 0;
  int held_leaks = 0;
  int beats_before = 0;
  int beats_after = 0;
  int acknaks_dropped = 0;
  int acknaks_new = 0;
  seq_t next_ack;
  seq_t new_ack;
  int tag;

  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("ERROR: %s", text);
  endfunction

  function automatic beat_expect_t empty_beat();
    beat_expect_t none;
    none.acknak = 0;
    none.nak = 0;
    none.seq = '0;
    none.fc_valid = '0;
    none.feature_valid = 0;
    none.feature = '0;
    none.pm_valid = '0;
    none.bad = 0;
    none.acknaks = 0;
    none.init = '0;
    foreach (none.fc[kind, cls]) none.fc[kind][cls] = '0;
    return none;
  endfunction

  // Pick the next DLLP of the stream. The Acks and Naks of the old link name frames that were in
  // range when they were sent. Between the rise of PL_LinkUp and FC_INIT2 they name either a frame
  // of the old link or one in the upper half of the new link's window, which would move ACKD_SEQ
  // past every Ack of the new link if it were taken. The new link's own Acks count up from 0.
  function automatic kus_dl_pkt next_dllp(link_e link, output kus_dllp dllp, output bit bad);
    kus_dl_pkt pkt;
    int        pick;
    cls_e      cls;
    seq_t      seq;
    pick = $urandom_range(11);
    cls  = cls_e'($urandom_range(2));
    seq  = '0;
    if (link == LINK_OLD || (link == LINK_INIT && $urandom_range(1) == 0)) begin
      seq = next_ack;
      if (pick >= 10) next_ack++;
    end else if (link == LINK_INIT) begin
      seq = 12'($urandom_range(int'(NTS_NEW) - 1, int'(NTS_NEW) / 2));
    end else begin
      seq = new_ack;
      if (pick >= 10) new_ack++;
    end
    tag++;
    bad = 0;
    case (pick)
      0: dllp = kus_dllp::make_fc(DK_INITFC1, cls, 2'd0, 8'(tag), 2'd0, 12'(tag >> 8));
      1: dllp = kus_dllp::make_fc(DK_INITFC2, cls, 2'd0, 8'(tag), 2'd0, 12'(tag >> 8));
      2: dllp = kus_dllp::make_fc(DK_UPDATEFC, cls, 2'd0, 8'(tag), 2'd0, 12'(tag >> 8));
      3, 4: dllp = kus_dllp::make_feature(tag[0], 23'(tag));
      5: dllp = new(DK_PM_ENTER_L1);
      6: dllp = new(DK_PM_ENTER_L23);
      7: dllp = new(DK_PM_AS_REQ_L1);
      8: dllp = new(DK_PM_REQ_ACK);
      9: begin
        dllp = kus_dllp::make_feature(1'b0, 23'(tag));
        bad  = 1;
      end
      10: dllp = kus_dllp::make_acknak(1'b0, seq);
      default: dllp = kus_dllp::make_acknak(1'b1, seq);
    endcase
    pkt = kus_dl_pkt::from_dllp(dllp);
    if (bad) pkt.data[4] ^= 8'h01;
    return pkt;
  endfunction

  // Record a DLLP that starts in the beat of a cycle
  function automatic void record(int cycle, kus_dllp dllp, bit bad);
    int pm;
    if (bad) begin
      expect_beat[cycle].bad++;
      return;
    end
    pm = -1;
    case (dllp.kind)
      DK_ACK, DK_NAK: begin
        // Whether the beat is live is decided once the whole beat is known
        expect_beat[cycle].acknaks++;
        expect_beat[cycle].acknak = 1;
        expect_beat[cycle].seq = dllp.seq;
        if (dllp.kind == DK_NAK) expect_beat[cycle].nak = 1;
      end
      DK_INITFC1, DK_INITFC2, DK_UPDATEFC: begin
        int kind;
        kind = (dllp.kind == DK_INITFC1) ? FC_KIND_INIT1 :
            (dllp.kind == DK_INITFC2) ? FC_KIND_INIT2 : FC_KIND_UPDATE;
        expect_beat[cycle].fc_valid[kind][int'(dllp.fc_cls)] = 1'b1;
        if (kind != FC_KIND_UPDATE) expect_beat[cycle].init[int'(dllp.fc_cls)] = 1'b1;
        expect_beat[cycle].fc[kind][int'(dllp.fc_cls)] = dllp.encode();
      end
      DK_FEATURE: begin
        expect_beat[cycle].feature_valid = 1;
        expect_beat[cycle].feature = dllp.encode();
      end
      DK_PM_ENTER_L1: pm = PM_KIND_ENTER_L1;
      DK_PM_ENTER_L23: pm = PM_KIND_ENTER_L23;
      DK_PM_AS_REQ_L1: pm = PM_KIND_AS_REQ_L1;
      DK_PM_REQ_ACK: pm = PM_KIND_REQ_ACK;
      default: error($sformatf("the stream holds a %s", dllp.describe()));
    endcase
    if (pm >= 0) expect_beat[cycle].pm_valid[pm] = 1'b1;
  endfunction

  // Mark the live beats by the rule of doc/interface.rst: the open flag was high when the beat
  // arrived, and by its end an InitFC1 or InitFC2 of every class has arrived since the receiver
  // was last flushed. A beat's DLLPs reach the record unless a flush falls within two cycles of
  // it, and every flush clears the record.
  function automatic void mark_live();
    logic [NUM_CLS-1:0] seen;
    seen = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [NUM_CLS-1:0] beat_init;
      bit kept;
      kept = cycle + 2 < CYCLES && !flushed[cycle] && !flushed[cycle+1] && !flushed[cycle+2];
      beat_init = kept ? expect_beat[cycle].init : '0;
      live[cycle] = kept && enabled[cycle] && (seen | beat_init) == '1;
      for (int c = cycle; c <= cycle + 2 && c < CYCLES; c++) begin
        if (flushed[c]) seen = '0;
      end
      if (kept) seen = seen | beat_init;
    end
  endfunction

  // A beat's results leave only if no cycle from the beat to its results flushes the receiver
  function automatic bit delivered(int beat);
    if (beat < 0) return 0;
    for (int cycle = beat; cycle <= beat + LAT_DLLP; cycle++) begin
      if (cycle >= CYCLES || flushed[cycle]) return 0;
    end
    return 1;
  endfunction

  // Compare the DLLP results after the edge that ended a cycle, LAT_DLLP cycles after the beat as
  // the front-end testbench counts them
  function automatic void check_results(int cycle, int hold, int lead);
    int beat = cycle - LAT_DLLP;
    int bad_beat = beat - 1;
    string run;
    beat_expect_t want;
    bit bad_want;
    run = $sformatf("hold %0d lead %0d cycle %0d", hold, lead, cycle);
    mark_live();
    want = delivered(beat) ? expect_beat[beat] : empty_beat();
    if (delivered(beat) && !live[beat]) begin
      acknaks_dropped += want.acknaks;
      want.acknak = 0;
      want.nak = 0;
      want.seq = '0;
    end
    bad_want = delivered(bad_beat) && expect_beat[bad_beat].bad > 0;

    // Count the results of beats taken while held down
    if (beat >= 0 && beat < CYCLES && !delivered(beat) && (acknak_valid || oor_count != '0 ||
                                                            fc_valid != '0 || feature_valid ||
                                                            pm_valid != '0)) begin
      held_leaks++;
    end

    if (oor_count != '0) begin
      error($sformatf("%s: %0d out-of-range Acks or Naks, first %0d nak %0b", run, oor_count,
                      oor_seq, oor_nak));
    end
    if (acknak_valid != want.acknak) begin
      error($sformatf("%s: Ack/Nak result %0b, expected %0b (beat %0d)", run, acknak_valid,
                      want.acknak, beat));
    end else if (acknak_valid && (acknak_seq != want.seq || acknak_nak != want.nak)) begin
      error($sformatf("%s: Ack/Nak result %0d nak %0b, expected %0d nak %0b", run, acknak_seq,
                      acknak_nak, want.seq, want.nak));
    end
    if (fc_valid != want.fc_valid) begin
      error($sformatf("%s: FC flags %b, expected %b (beat %0d)", run, fc_valid, want.fc_valid,
                      beat));
    end else begin
      for (int kind = 0; kind < FC_KINDS; kind++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (fc_valid[kind][cls] && fc[kind][cls] != want.fc[kind][cls]) begin
            error($sformatf("%s: FC kind %0d class %0d is %08h, expected %08h", run, kind, cls,
                            fc[kind][cls], want.fc[kind][cls]));
          end
        end
      end
    end
    if (feature_valid != want.feature_valid) begin
      error($sformatf("%s: Data_Link_Feature flag %0b, expected %0b (beat %0d)", run,
                      feature_valid, want.feature_valid, beat));
    end else if (feature_valid && feature != want.feature) begin
      error($sformatf("%s: Data_Link_Feature %08h, expected %08h", run, feature, want.feature));
    end
    if (beat >= 0 && fc_live !== (delivered(beat) && live[beat])) begin
      error($sformatf("%s: live flag %0b with the FC results, expected %0b (beat %0d)", run,
                      fc_live, delivered(beat) && live[beat], beat));
    end
    if (pm_valid != want.pm_valid) begin
      error($sformatf("%s: PM flags %b, expected %b (beat %0d)", run, pm_valid, want.pm_valid,
                      beat));
    end
    if (ev_bad_dllp != bad_want) begin
      error($sformatf("%s: bad DLLP event %0b, expected %0b (beat %0d)", run, ev_bad_dllp,
                      bad_want, bad_beat));
    end
    if (want.acknak || want.fc_valid != '0 || want.feature_valid) begin
      if (beat < FALL) beats_before++;
      else beats_after++;
    end
    if (want.acknak && beat > FALL) acknaks_new++;

    // No TLP is sent, so the TLP path stays idle
    if (tlp[0].valid || acknak_req || ev_bad_tlp) error($sformatf("%s: TLP path active", run));
  endfunction

  // One run: DLLPs back to back from the first beat, PL_LinkUp low from FALL for a hold time,
  // the purge in the cycle after the fall, as kus_dlcm gives it, and the open flag from INIT
  // cycles after the rise
  task automatic run(int hold, int lead);
    rx_dw_t stream[$];
    int     rise;
    int     init2;
    link_e  link;

    rise  = FALL + hold;
    init2 = rise + INIT;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      expect_beat[cycle] = empty_beat();
      flushed[cycle] = (cycle >= FALL && cycle < rise) || cycle == FALL + 1;
      enabled[cycle] = cycle <= FALL || cycle >= init2;
    end
    next_ack = '0;
    new_ack = '0;
    tag = 0;
    phy_rx = '0;
    linkup = 1'b1;
    rx_open = 1'b1;
    purge = 1'b0;
    nts = NTS_UP;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Start the stream after some idle DWs
    repeat (lead) stream.push_back('0);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin

      // Fill the beat, a DLLP counting in the beat of its first DW
      for (int pos = 0; pos < DWS; pos++) begin
        if (stream.size() == 0 && cycle < CYCLES - 2 * LAT_DLLP) begin
          kus_dllp   dllp;
          kus_dl_pkt pkt;
          bit        bad;
          int        start_cycle;
          if ($urandom_range(9) == 0) begin
            repeat ($urandom_range(3, 1)) stream.push_back('0);
          end
          start_cycle = (pos + stream.size() < DWS) ? cycle : cycle + 1;
          link = (start_cycle < rise) ? LINK_OLD : (start_cycle < init2) ? LINK_INIT : LINK_NEW;
          pkt = next_dllp(link, dllp, bad);
          record(start_cycle, dllp, bad);
          pkt_to_dws(pkt, stream);
        end
        phy_rx[pos] = (stream.size() > 0) ? stream.pop_front() : rx_dw_t'('0);
      end

      // DL_Down: PL_LinkUp low, the purge a cycle later, then DL_Inactive and NEXT_TRANSMIT_SEQ 0
      // until FC_INIT2
      linkup = !(cycle >= FALL && cycle < rise);
      purge = cycle == FALL + 1;
      rx_open = enabled[cycle];
      if (cycle >= FALL + 2) nts = '0;
      if (cycle >= init2) nts = NTS_NEW;
      @(negedge clk);
      check_results(cycle, hold, lead);
    end
    phy_rx = '0;
  endtask

  initial begin
    phy_rx = '0;
    nts = '0;
    $display("hold-down sweep: %0d DW per beat, DLLP results after %0d cycles, fall at cycle %0d",
             DWS, LAT_DLLP, FALL);
    for (int index = 0; index < HOLDS; index++) begin
      for (int lead = 0; lead < 4; lead++) begin
        run(HOLD[index], lead);
      end
      $display("held down %0d cycles: %0d errors, %0d results of beats taken while down",
               HOLD[index], errors, held_leaks);
    end

    // The check must have seen results on both sides of the hold
    $display("%0d beats with results before the fall, %0d after the rise", beats_before,
             beats_after);
    if (beats_before == 0 || beats_after == 0) error("no DLLP result on one side of the hold");

    // Require Acks and Naks on both sides of FC_INIT2 of the new link
    $display("%0d Acks and Naks dropped before FC_INIT2, %0d beats with Ack results after it",
             acknaks_dropped, acknaks_new);
    if (acknaks_dropped == 0 || acknaks_new == 0) error("no Ack or Nak on one side of FC_INIT2");
    if (held_leaks > 0) error($sformatf("%0d results of beats taken while held down", held_leaks));
    if (errors == 0) $display("TEST PASSED rx_hold");
    else $display("TEST FAILED rx_hold: %0d errors", errors);
    $finish;
  end

endmodule

module tb_kus_dll_rx_hold_w2;
  tb_kus_dll_rx_hold #(.WIDTH(2)) u_tb ();
endmodule

module tb_kus_dll_rx_hold_w1;
  tb_kus_dll_rx_hold #(.WIDTH(1)) u_tb ();
endmodule
