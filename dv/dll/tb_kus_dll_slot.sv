// Data link layer slot under test

// Single-port replay RAM lane with one cycle of read latency
module tb_kus_dll_ram #(
    parameter int WORDS = 256
) (
    input  logic                        i_clk,
    input  logic                        i_en,
    input  logic                        i_we,
    input  logic [  $clog2(WORDS)-1:0]  i_addr,
    input  logic [kus_pkg::SEG_BITS-1:0] i_wdata,
    output logic [kus_pkg::SEG_BITS-1:0] o_rdata
);

  logic [kus_pkg::SEG_BITS-1:0] memory[WORDS];

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) memory[i_addr] <= i_wdata;
    if (i_en && !i_we) o_rdata <= memory[i_addr];
  end

endmodule

// kus_dll_rx, kus_dll_tx and kus_dlcm wired as kus_stack wires one slot
module tb_kus_dll_slot
  import kus_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int RB_BANK_WORDS = 256
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic       [      2:0] i_lanes,
    input  csr_dl_t                i_csr_dl,
    // PHY
    input  rx_dw_t     [WIDTH*SEG_DWS-1:0] i_phy_rx,
    output seg_t       [WIDTH-1:0] o_phy_tx,
    input  logic                   i_phy_tx_ready,
    input  logic                   i_pl_linkup,
    input  logic                   i_retrain_busy,
    output logic                   o_retrain,
    // egress TLPs
    input  seg_t       [WIDTH-1:0] i_tlp,
    input  logic                   i_tlp_valid,
    output logic                   o_tlp_ready,
    input  logic                   i_tx_pending,
    // ingress TLPs and credits
    output seg_t       [WIDTH-1:0] o_tlp,
    input  fc_set_t                i_fc_alloc,
    input  fc_set_t                i_fc_rcvd,
    input  logic                   i_fc_init_ok,
    output fc_lim_set_t            o_fc_limit,
    output logic                   o_fc_limit_valid,
    // state and events
    output dl_state_e              o_dl_state,
    output logic                   o_dl_up,
    output logic                   o_tx_idle,
    output logic                   o_ev_bad_tlp,
    output logic                   o_ev_bad_dllp,
    output logic                   o_ev_replay,
    output logic                   o_ev_replay_timeout,
    output logic                   o_ev_replay_rollover,
    output logic                   o_ev_nak_rcvd,
    output logic                   o_ev_nak_sent,
    output logic                   o_ev_oor,
    output logic                   o_ev_oor_is_nak,
    output seq_t                   o_ev_oor_seq,
    output logic       [DLLP_CNT_W-1:0] o_ev_oor_count,
    output logic                   o_ev_dl_protocol,
    output logic                   o_ev_dl_down,
    output int                     o_errors
);

  localparam int RB_ADDR_W = $clog2(RB_BANK_WORDS);

  logic                                tlp_enable;
  logic                                rx_open;
  logic                                rcvd_fc_live;
  logic                                purge;
  localparam int OOR_W = $clog2(WIDTH * SEG_DWS / 2 + 1);

  logic                                acknak_valid;
  logic                                acknak_rcvd_nak;
  seq_t                                acknak_rcvd_seq;
  logic        [OOR_W-1:0]             oor_count;
  logic                                oor_nak;
  seq_t                                oor_seq;
  logic        [FC_KINDS-1:0][NUM_CLS-1:0] fc_valid;
  dllp_t       [FC_KINDS-1:0][NUM_CLS-1:0] fc;
  logic                                feature_valid;
  dllp_t                               feature;
  logic        [PM_KINDS-1:0]          pm_valid;
  seq_t                                nts;
  logic                                acknak_req;
  logic                                acknak_nak;
  seq_t                                acknak_seq;
  logic                                acknak_sent;
  logic                                fc_req;
  logic                                fc_urgent;
  dllp_t                               fc_dllp;
  logic                                fc_sent;
  logic                                pm_req;
  dllp_t                               pm_dllp;
  logic                                pm_sent;
  logic        [WIDTH-1:0]             rb_en;
  logic        [WIDTH-1:0]             rb_we;
  logic        [WIDTH-1:0][RB_ADDR_W-1:0] rb_addr;
  logic        [WIDTH-1:0][ SEG_BITS-1:0] rb_wdata;
  logic        [WIDTH-1:0][ SEG_BITS-1:0] rb_rdata;
  logic                                pl_l1_enter;
  logic                                pl_l1_exit;
  logic                                l1_block;
  logic                                tlp_rcvd;

  kus_dll_rx #(
      .WIDTH(WIDTH)
  ) u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lanes       (i_lanes),
      .i_phy_rx      (i_phy_rx),
      .i_pl_linkup   (i_pl_linkup),
      .i_rx_open     (rx_open),
      .i_purge       (purge),
      .i_acknak_limit(i_csr_dl.acknak_timer),
      .i_nts         (nts),
      .o_tlp         (o_tlp),
      .o_tlp_rcvd    (tlp_rcvd),
      .o_rcvd_acknak_valid (acknak_valid),
      .o_rcvd_acknak_nak   (acknak_rcvd_nak),
      .o_rcvd_acknak_seq   (acknak_rcvd_seq),
      .o_rcvd_oor_count    (oor_count),
      .o_rcvd_oor_nak      (oor_nak),
      .o_rcvd_oor_seq      (oor_seq),
      .o_rcvd_fc_valid     (fc_valid),
      .o_rcvd_fc           (fc),
      .o_rcvd_fc_live      (rcvd_fc_live),
      .o_rcvd_feature_valid(feature_valid),
      .o_rcvd_feature      (feature),
      .o_rcvd_pm_valid     (pm_valid),
      .o_acknak_req  (acknak_req),
      .o_acknak_nak  (acknak_nak),
      .o_acknak_seq  (acknak_seq),
      .i_acknak_sent (acknak_sent),
      .o_fifo_level  (),
      .o_ev_bad_tlp  (o_ev_bad_tlp),
      .o_ev_bad_dllp (o_ev_bad_dllp),
      .o_ev_fifo_overflow()
  );

  kus_dll_tx #(
      .WIDTH        (WIDTH),
      .RB_BANK_WORDS(RB_BANK_WORDS)
  ) u_tx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_lanes             (i_lanes),
      .i_tlp               (i_tlp),
      .i_tlp_valid         (i_tlp_valid),
      .o_tlp_ready         (o_tlp_ready),
      .o_phy_tx            (o_phy_tx),
      .i_phy_tx_ready      (i_phy_tx_ready),
      .i_retrain_busy      (i_retrain_busy),
      .i_tlp_enable        (tlp_enable),
      .i_purge             (purge),
      .i_replay_limit      (i_csr_dl.replay_timer),
      .i_acknak_req        (acknak_req),
      .i_acknak_nak        (acknak_nak),
      .i_acknak_seq        (acknak_seq),
      .o_acknak_sent       (acknak_sent),
      .i_rcvd_acknak_valid (acknak_valid),
      .i_rcvd_acknak_nak   (acknak_rcvd_nak),
      .i_rcvd_acknak_seq   (acknak_rcvd_seq),
      .i_rcvd_oor_count    (oor_count),
      .i_rcvd_oor_nak      (oor_nak),
      .i_rcvd_oor_seq      (oor_seq),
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
      .o_retrain           (o_retrain),
      .o_idle              (o_tx_idle),
      .o_ev_replay         (o_ev_replay),
      .o_ev_replay_timeout (o_ev_replay_timeout),
      .o_ev_replay_rollover(o_ev_replay_rollover),
      .o_ev_nak_rcvd       (o_ev_nak_rcvd),
      .o_ev_nak_sent       (o_ev_nak_sent),
      .o_ev_oor            (o_ev_oor),
      .o_ev_oor_is_nak     (o_ev_oor_is_nak),
      .o_ev_oor_seq        (o_ev_oor_seq),
      .o_ev_oor_count      (o_ev_oor_count)
  );

  kus_dlcm #(
      .KUS_EN_ASPM_L1(1),
      .UPSTREAM      (0)
  ) u_dlcm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pl_linkup     (i_pl_linkup),
      .i_pl_l1         (1'b0),
      .i_rcvd_fc_valid     (fc_valid),
      .i_rcvd_fc           (fc),
      .i_rcvd_fc_live      (rcvd_fc_live),
      .i_rcvd_feature_valid(feature_valid),
      .i_rcvd_feature      (feature),
      .i_rcvd_pm_valid     (pm_valid),
      .i_rcvd_tlp          (tlp_rcvd),
      .i_csr_dl        (i_csr_dl),
      .i_link_ctl      ('0),
      .o_dl_state      (o_dl_state),
      .o_dl_up         (o_dl_up),
      .o_tlp_enable    (tlp_enable),
      .o_rx_open       (rx_open),
      .o_purge         (purge),
      .i_fc_alloc      (i_fc_alloc),
      .i_fc_rcvd       (i_fc_rcvd),
      .i_fc_init_ok    (i_fc_init_ok),
      // Leave the credit guard open, because the UpdateFC timing checks of this testbench count
      // from the change of i_fc_alloc
      .i_rx_backlog    (1'b0),
      .o_fc_limit      (o_fc_limit),
      .o_fc_adv        (),
      .o_fc_limit_valid(o_fc_limit_valid),
      .o_fc_req        (fc_req),
      .o_fc_urgent     (fc_urgent),
      .o_fc_dllp       (fc_dllp),
      .i_fc_sent       (fc_sent),
      .o_pm_req        (pm_req),
      .o_pm_dllp       (pm_dllp),
      .i_pm_sent       (pm_sent),
      .i_tx_pending    (i_tx_pending),
      .i_tx_idle       (o_tx_idle),
      .o_pl_l1_enter   (pl_l1_enter),
      .o_pl_l1_exit    (pl_l1_exit),
      .o_l1_block      (l1_block),
      .o_as_nak_send   (),
      .i_as_nak_rcvd   (1'b0),
      .o_ev_dl_protocol(o_ev_dl_protocol),
      .o_ev_dl_down    (o_ev_dl_down),
      .o_remote_feature()
  );

  for (genvar lane = 0; lane < WIDTH; lane++) begin : g_ram
    tb_kus_dll_ram #(
        .WORDS(RB_BANK_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (rb_en[lane]),
        .i_we   (rb_we[lane]),
        .i_addr (rb_addr[lane]),
        .i_wdata(rb_wdata[lane]),
        .o_rdata(rb_rdata[lane])
    );
  end

  // Check the link-side outputs once the slot has been in reset for a cycle
  int reset_cycles = 0;
  int errors = 0;

  assign o_errors = errors;

  always @(posedge i_clk) begin
    reset_cycles = i_rst_n ? 0 : reset_cycles + 1;
    if (reset_cycles >= 2) begin
      for (int s = 0; s < WIDTH; s++) begin
        if (o_phy_tx[s].valid === 1'b1) begin
          errors++;
          $display("ERROR %0t: slot sends on the PHY while in reset", $time);
        end
      end
      if (o_tlp_ready === 1'b1) begin
        errors++;
        $display("ERROR %0t: slot accepts TLPs while in reset", $time);
      end
    end
  end

endmodule
