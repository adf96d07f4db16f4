// Transmit priority testbench of kus_dll_tx
// Sequence numbers and ints are mixed in modular arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_kus_dll_prio
  import kus_pkg::*;
  import kus_dl_ref_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int RB_BANK_WORDS = 256
);

  localparam int RB_ADDR_W = $clog2(RB_BANK_WORDS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  seg_t [WIDTH-1:0] tlp;
  logic tlp_valid;
  logic tlp_ready;
  seg_t [WIDTH-1:0] phy_tx;
  logic phy_tx_ready;
  logic acknak_req;
  logic acknak_nak;
  seq_t acknak_seq;
  logic acknak_sent;
  logic rcvd_valid;
  seq_t rcvd_seq;
  seq_t nts;
  logic fc_req;
  logic fc_urgent;
  dllp_t fc_dllp;
  logic fc_sent;
  logic pm_req;
  dllp_t pm_dllp;
  logic pm_sent;
  logic [WIDTH-1:0] rb_en;
  logic [WIDTH-1:0] rb_we;
  logic [WIDTH-1:0][RB_ADDR_W-1:0] rb_addr;
  logic [WIDTH-1:0][SEG_BITS-1:0] rb_wdata;
  logic [WIDTH-1:0][SEG_BITS-1:0] rb_rdata;
  logic retrain;
  logic idle;
  logic [7:0] events;
  seq_t oor_seq;
  logic [DLLP_CNT_W-1:0] oor_count;

  always #1 clk = !clk;

  kus_dll_tx #(
      .WIDTH        (WIDTH),
      .RB_BANK_WORDS(RB_BANK_WORDS)
  ) u_tx (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_lanes             (3'(WIDTH)),
      .i_tlp               (tlp),
      .i_tlp_valid         (tlp_valid),
      .o_tlp_ready         (tlp_ready),
      .o_phy_tx            (phy_tx),
      .i_phy_tx_ready      (phy_tx_ready),
      .i_retrain_busy      (1'b0),
      .i_tlp_enable        (1'b1),
      .i_purge             (1'b0),
      .i_replay_limit      (16'd60000),
      .i_acknak_req        (acknak_req),
      .i_acknak_nak        (acknak_nak),
      .i_acknak_seq        (acknak_seq),
      .o_acknak_sent       (acknak_sent),
      .i_rcvd_acknak_valid (rcvd_valid),
      .i_rcvd_acknak_nak   (1'b1),
      .i_rcvd_acknak_seq   (rcvd_seq),
      .i_rcvd_oor_count    ('0),
      .i_rcvd_oor_nak      (1'b0),
      .i_rcvd_oor_seq      ('0),
      .o_nts               (nts),
      .i_fc_req            (fc_req),
      .i_fc_urgent         (fc_urgent),
      .i_fc_dllp           (fc_dllp),
      .o_fc_sent           (fc_sent),
      .i_pm_req            (pm_req),
      .i_pm_dllp           (pm_dllp),
      .o_pm_sent           (pm_sent),
      .o_rb_en             (rb_en),
      .o_rb_we             (rb_we),
      .o_rb_addr           (rb_addr),
      .o_rb_wdata          (rb_wdata),
      .i_rb_rdata          (rb_rdata),
      .o_retrain           (retrain),
      .o_idle              (idle),
      .o_ev_replay         (events[0]),
      .o_ev_replay_timeout (events[1]),
      .o_ev_replay_rollover(events[2]),
      .o_ev_nak_rcvd       (events[3]),
      .o_ev_nak_sent       (events[4]),
      .o_ev_oor            (events[5]),
      .o_ev_oor_is_nak     (events[6]),
      .o_ev_oor_seq        (oor_seq),
      .o_ev_oor_count      (oor_count)
  );

  for (genvar lane = 0; lane < WIDTH; lane++) begin : g_ram
    tb_kus_dll_ram #(
        .WORDS(RB_BANK_WORDS)
    ) u_ram (
        .i_clk  (clk),
        .i_en   (rb_en[lane]),
        .i_we   (rb_we[lane]),
        .i_addr (rb_addr[lane]),
        .i_wdata(rb_wdata[lane]),
        .o_rdata(rb_rdata[lane])
    );
  end

  int errors = 0;
  int seed;
  longint cycle = 0;
  seg_t source[$];
  kus_dl_link_mon monitor;
  kus_seg_assembler assembler;
  int ranks[$];
  string names[$];
  bit acknak_done;
  bit fc_done;
  bit pm_done;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endfunction

  // Queue one-segment posted writes on the TLP input
  function automatic void offer_tlps(int count);
    kus_tlp    tlp_item;
    kus_dl_pkt pkt;
    for (int i = 0; i < count; i++) begin
      tlp_item = new();
      tlp_item.fill_small();
      pkt = new();
      pkt.data = tlp_item.internal_frame();
      pkt_to_segs(pkt, source);
    end
  endfunction

  // Drive the TLP input, up to WIDTH segments a beat
  always @(posedge clk) begin
    seg_t [WIDTH-1:0] beat;
    cycle++;
    if (!rst_n) begin
      tlp_valid <= 1'b0;
      tlp <= '0;
    end else begin
      if (tlp_valid && tlp_ready) begin
        for (int k = 0; k < WIDTH; k++) if (tlp[k].valid) void'(source.pop_front());
      end
      beat = '0;
      for (int k = 0; k < WIDTH && k < source.size(); k++) beat[k] = source[k];
      tlp <= beat;
      tlp_valid <= (source.size() > 0) && !(tlp_valid && tlp_ready && source.size() == 0);
    end
  end

  // Record the order of packet starts on the link
  always @(posedge clk) begin
    kus_dl_pkt pkt;
    kus_dllp   item;
    if (rst_n && phy_tx_ready) begin
      for (int k = 0; k < WIDTH; k++) begin
        if (!phy_tx[k].valid) continue;
        if (phy_tx[k].sop) begin
          if (phy_tx[k].dllp) begin
            item = kus_dllp::decode(phy_tx[k].data[31:0]);
            case (item.kind)
              DK_NAK: ranks.push_back(2);
              DK_ACK: ranks.push_back(3);
              DK_UPDATEFC: ranks.push_back(fc_urgent ? 4 : 6);
              default: ranks.push_back(8);
            endcase
            names.push_back(item.describe());
          end else begin
            seq_t seq;
            bit   is_new;
            seq = phy_tx[k].data[11:0];
            is_new = !monitor.any_sent || seq == seq_t'(monitor.newest + 1);
            ranks.push_back(is_new ? 7 : 5);
            names.push_back($sformatf("%s TLP %0d", is_new ? "new" : "replayed", seq));
          end
        end
        pkt = assembler.push(phy_tx[k]);
        if (pkt != null && !pkt.is_dllp) void'(monitor.frame(pkt));
      end
    end
    if (acknak_sent) acknak_done = 1;
    if (fc_sent) fc_done = 1;
    if (pm_sent) pm_done = 1;
  end

  // Trace the ports with +trace
  always @(posedge clk) begin
    if ($test$plusargs("trace") && rst_n) begin
      $display("%0d: ready %0b valid %0b%0b%0b%0b sop %0b%0b%0b%0b dllp %0b%0b%0b%0b | req %0b%0b%0b sent %0b%0b%0b | tlp valid %0b ready %0b",
               cycle, phy_tx_ready, phy_tx[0].valid, phy_tx[1].valid, phy_tx[2].valid,
               phy_tx[3].valid, phy_tx[0].sop, phy_tx[1].sop, phy_tx[2].sop, phy_tx[3].sop,
               phy_tx[0].dllp, phy_tx[1].dllp, phy_tx[2].dllp, phy_tx[3].dllp, acknak_req,
               fc_req, pm_req, acknak_sent, fc_sent, pm_sent, tlp_valid, tlp_ready);
    end
  end

  // Raise the DLLP requests together and drop each once it has been sent
  bit start_requests = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      acknak_req <= 1'b0;
      fc_req <= 1'b0;
      pm_req <= 1'b0;
    end else if (start_requests) begin
      start_requests = 0;
      acknak_req <= 1'b1;
      fc_req <= 1'b1;
      pm_req <= 1'b1;
    end else begin
      if (acknak_sent) acknak_req <= 1'b0;
      if (fc_sent) fc_req <= 1'b0;
      if (pm_sent) pm_req <= 1'b0;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Hold the PHY, raise every request, then release the PHY and check the order of the starts
  task automatic round(string name, bit nak, bit urgent, int replay_from, int new_tlps);
    int expected;
    int waited;
    int replayed;
    phy_tx_ready <= 1'b0;
    wait_cycles(2);
    ranks.delete();
    names.delete();
    acknak_done = 0;
    fc_done = 0;
    pm_done = 0;
    replayed = (replay_from >= 0) ? int'(seq_t'(monitor.newest - replay_from + 1)) : 0;
    if (replay_from >= 0) begin
      // Hand the transmitter a Nak as the receiver combines it
      rcvd_seq <= seq_t'(replay_from - 1);
      rcvd_valid <= 1;
      monitor.acknak(seq_t'(replay_from - 1));
      @(posedge clk);
      rcvd_valid <= 0;
    end
    start_requests = 1;
    acknak_nak <= nak;
    acknak_seq <= 12'd100;
    fc_urgent <= urgent;
    fc_dllp <= kus_dllp::make_fc(DK_UPDATEFC, CLS_P, 0, 8'd20, 0, 12'd300).encode();
    pm_dllp <= kus_dllp::make_feature(0, 23'h1).encode();
    offer_tlps(new_tlps);
    wait_cycles(12);
    expected = 3 + new_tlps + replayed;
    phy_tx_ready <= 1'b1;
    waited = 0;
    while (ranks.size() < expected && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    if (!(acknak_done && fc_done && pm_done)) begin
      fail($sformatf("%s: requests not all sent: Ack/Nak %0d FC %0d PM %0d", name, acknak_done,
                     fc_done, pm_done));
    end
    $display("%s: link order:", name);
    foreach (names[i]) $display("  %0d %s", ranks[i], names[i]);
    // New TLPs wait for a replay to end, so a PM DLLP may overtake them then
    for (int i = 1; i < ranks.size(); i++) begin
      if (ranks[i] < ranks[i-1] && !(replayed > 0 && ranks[i] == 7 && ranks[i-1] == 8)) begin
        fail($sformatf("%s: %s (priority %0d) sent after %s (priority %0d)", name, names[i],
                       ranks[i], names[i-1], ranks[i-1]));
      end
    end
    if (ranks.size() != expected) begin
      fail($sformatf("%s: %0d packets sent, expected %0d", name, ranks.size(), expected));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_kus_dll_prio: seed %0d, width %0d", seed, WIDTH);
    monitor = new("link monitor");
    assembler = new("transmit stream");
    phy_tx_ready = 1'b0;
    acknak_nak = 1'b0;
    acknak_seq = '0;
    fc_urgent = 1'b0;
    fc_dllp = '0;
    pm_dllp = '0;
    rcvd_valid = 1'b0;
    rcvd_seq = '0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    // Send eight TLPs to have something to replay
    phy_tx_ready <= 1'b1;
    offer_tlps(8);
    wait_cycles(40);
    if (monitor.new_frames != 8) fail($sformatf("%0d of 8 TLPs sent", monitor.new_frames));

    round("Nak, urgent UpdateFC, replay, new TLPs, PM", 1, 1, 4, 2);
    round("Ack, UpdateFC, new TLPs, PM", 0, 0, -1, 3);
    round("Ack, urgent UpdateFC, replay, new TLP, PM", 0, 1, 9, 1);

    if (monitor.errors != 0 || assembler.errors != 0) errors++;
    if (errors == 0) $display("TEST PASSED tb_kus_dll_prio");
    else $display("TEST FAILED tb_kus_dll_prio: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED tb_kus_dll_prio: watchdog expired");
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
