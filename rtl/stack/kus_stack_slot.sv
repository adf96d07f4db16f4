// Data link layer of one stack slot

module kus_stack_slot
  import kus_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter bit UPSTREAM = 1'b0,
    parameter bit KUS_EN_ASPM_L1 = 1'b1,
    parameter int RB_BANK_WORDS = 256,
    localparam int RB_ADDR_W = $clog2(RB_BANK_WORDS),
    localparam int EB_WORD_W = $clog2(EG_WORDS_MAX)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic        [              2:0]                i_lanes,
    // PHY
    input  rx_dw_t      [WIDTH*SEG_DWS-1:0]                i_phy_rx,
    output seg_t        [        WIDTH-1:0]                o_phy_tx,
    input  logic                                           i_phy_tx_ready,
    input  logic                                           i_pl_linkup,
    input  logic                                           i_pl_l1,
    input  logic                                           i_pl_recovered,
    output logic                                           o_pl_retrain,
    output logic                                           o_pl_l1_enter,
    output logic                                           o_pl_l1_exit,
    // controls
    input  csr_dl_t                                        i_csr_dl,
    input  link_ctl_t                                      i_link_ctl,
    // slot state
    output dl_state_e                                      o_dl_state,
    output logic                                           o_dl_up,
    output logic                                           o_l1_block,
    output logic                                           o_as_nak_send,
    input  logic                                           i_as_nak_rcvd,
    input  logic                                           i_tx_pending,
    output dl_ev_t                                         o_dl_ev,
    output logic                                           o_ev_rx_overflow,
    output logic        [              1:0]                o_remote_feature,
    // ingress
    output seg_t        [        WIDTH-1:0]                o_tlp,
    input  fc_set_t                                        i_fc_alloc,
    input  fc_set_t                                        i_fc_rcvd,
    input  logic                                           i_fc_init_ok,
    output fc_lim_set_t                                    o_fc_limit,
    output fc_set_t                                        o_fc_adv,
    output logic                                           o_fc_limit_valid,
    // egress
    input  logic                                           i_eg_valid,
    input  beat_t                                          i_eg_beat,
    output logic        [              2:0]                o_eg_ret,
    output logic                                           o_ur_valid,
    output tlp_hdr_t                                       o_ur_hdr,
    input  logic                                           i_ur_pop,
    output logic                                           o_eg_idle,
    output logic        [    BEAT_SEGS-1:0]                o_ebuf_we,
    output logic        [    BEAT_SEGS-1:0][EB_WORD_W-1:0] o_ebuf_wr_word,
    output seg_t        [    BEAT_SEGS-1:0]                o_ebuf_wr_seg,
    output logic        [    BEAT_SEGS-1:0]                o_ebuf_re,
    output logic        [    BEAT_SEGS-1:0][EB_WORD_W-1:0] o_ebuf_rd_word,
    input  seg_t        [    BEAT_SEGS-1:0]                i_ebuf_rd_seg,
    // replay RAM lanes
    output logic        [        WIDTH-1:0]                o_rb_en,
    output logic        [        WIDTH-1:0]                o_rb_we,
    output logic        [        WIDTH-1:0][RB_ADDR_W-1:0] o_rb_addr,
    output logic        [        WIDTH-1:0][ SEG_BITS-1:0] o_rb_wdata,
    input  logic        [        WIDTH-1:0][ SEG_BITS-1:0] i_rb_rdata
);

  localparam int OOR_W = $clog2(WIDTH * SEG_DWS / 2 + 1);
  localparam int RX_LEVEL_W = $clog2(64 * WIDTH * SEG_DWS + 1);

  // Receive side toward transmit side and kus_dlcm
  logic                                rcvd_acknak_valid;
  logic                                rcvd_acknak_nak;
  seq_t                                rcvd_acknak_seq;
  logic  [     OOR_W-1:0]              rcvd_oor_count;
  logic                                rcvd_oor_nak;
  seq_t                                rcvd_oor_seq;
  logic  [  FC_KINDS-1:0][NUM_CLS-1:0] rcvd_fc_valid;
  dllp_t [  FC_KINDS-1:0][NUM_CLS-1:0] rcvd_fc;
  logic                                rcvd_feature_valid;
  dllp_t                               rcvd_feature;
  logic  [  PM_KINDS-1:0]              rcvd_pm_valid;
  seq_t                                nts;
  logic  [RX_LEVEL_W-1:0]              rx_fifo_level;
  logic                                rx_backlog_r;
  logic                                acknak_req;
  logic                                acknak_nak;
  seq_t                                acknak_seq;
  logic                                acknak_sent;
  logic                                ev_bad_tlp;
  logic                                ev_bad_dllp;
  logic                                rcvd_tlp;

  // kus_dlcm toward the transmit side
  logic                                tlp_enable;
  logic                                rx_open;
  logic                                rcvd_fc_live;
  logic                                purge;
  logic                                dl_up;
  logic                                fc_req;
  logic                                fc_urgent;
  dllp_t                               fc_dllp;
  logic                                fc_sent;
  logic                                pm_req;
  dllp_t                               pm_dllp;
  logic                                pm_sent;
  logic                                ev_dl_protocol;
  logic                                ev_dl_down;

  // Transmit side
  seg_t  [     WIDTH-1:0]              eg_tlp;
  logic                                eg_tlp_valid;
  logic                                eg_tlp_ready;
  logic                                eg_draining;
  logic                                tx_retrain;
  logic                                tx_idle;
  logic                                ev_replay;
  logic                                ev_replay_timeout;
  logic                                ev_replay_rollover;
  logic                                ev_nak_rcvd;
  logic                                ev_nak_sent;
  logic                                ev_oor;
  logic                                ev_oor_is_nak;
  seq_t                                ev_oor_seq;
  logic  [DLLP_CNT_W-1:0]              ev_oor_count;

  // Retrain hold
  logic                                retrain_r;
  logic                                linkup_r;
  logic                                link_fell_r;

  kus_dll_rx #(
      .WIDTH(WIDTH)
  ) u_dll_rx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_lanes             (i_lanes),
      .i_phy_rx            (i_phy_rx),
      .i_pl_linkup         (i_pl_linkup),
      .i_rx_open           (rx_open),
      .i_purge             (purge),
      .i_acknak_limit      (i_csr_dl.acknak_timer),
      .i_nts               (nts),
      .o_tlp               (o_tlp),
      .o_tlp_rcvd          (rcvd_tlp),
      .o_rcvd_acknak_valid (rcvd_acknak_valid),
      .o_rcvd_acknak_nak   (rcvd_acknak_nak),
      .o_rcvd_acknak_seq   (rcvd_acknak_seq),
      .o_rcvd_oor_count    (rcvd_oor_count),
      .o_rcvd_oor_nak      (rcvd_oor_nak),
      .o_rcvd_oor_seq      (rcvd_oor_seq),
      .o_rcvd_fc_valid     (rcvd_fc_valid),
      .o_rcvd_fc           (rcvd_fc),
      .o_rcvd_fc_live      (rcvd_fc_live),
      .o_rcvd_feature_valid(rcvd_feature_valid),
      .o_rcvd_feature      (rcvd_feature),
      .o_rcvd_pm_valid     (rcvd_pm_valid),
      .o_acknak_req        (acknak_req),
      .o_acknak_nak        (acknak_nak),
      .o_acknak_seq        (acknak_seq),
      .i_acknak_sent       (acknak_sent),
      .o_fifo_level        (rx_fifo_level),
      .o_ev_bad_tlp        (ev_bad_tlp),
      .o_ev_bad_dllp       (ev_bad_dllp),
      .o_ev_fifo_overflow  (o_ev_rx_overflow)
  );

  // Flag a receive FIFO backlog over one beat of the active lanes for the credit guard
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_backlog_r <= 1'b0;
    end else begin
      rx_backlog_r <= rx_fifo_level > RX_LEVEL_W'(SEG_DWS * int'(i_lanes));
    end
  end

  kus_dll_tx #(
      .WIDTH        (WIDTH),
      .RB_BANK_WORDS(RB_BANK_WORDS)
  ) u_dll_tx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_lanes             (i_lanes),
      .i_tlp               (eg_tlp),
      .i_tlp_valid         (eg_tlp_valid),
      .o_tlp_ready         (eg_tlp_ready),
      .o_phy_tx            (o_phy_tx),
      .i_phy_tx_ready      (i_phy_tx_ready),
      .i_retrain_busy      (retrain_r || i_pl_l1),
      .i_tlp_enable        (tlp_enable),
      .i_purge             (purge),
      .i_replay_limit      (i_csr_dl.replay_timer),
      .i_acknak_req        (acknak_req),
      .i_acknak_nak        (acknak_nak),
      .i_acknak_seq        (acknak_seq),
      .o_acknak_sent       (acknak_sent),
      .i_rcvd_acknak_valid (rcvd_acknak_valid),
      .i_rcvd_acknak_nak   (rcvd_acknak_nak),
      .i_rcvd_acknak_seq   (rcvd_acknak_seq),
      .i_rcvd_oor_count    (rcvd_oor_count),
      .i_rcvd_oor_nak      (rcvd_oor_nak),
      .i_rcvd_oor_seq      (rcvd_oor_seq),
      .o_nts               (nts),
      .i_fc_req            (fc_req),
      .i_fc_urgent         (fc_urgent),
      .i_fc_dllp           (fc_dllp),
      .o_fc_sent           (fc_sent),
      .i_pm_req            (pm_req),
      .i_pm_dllp           (pm_dllp),
      .o_pm_sent           (pm_sent),
      .o_rb_en             (o_rb_en),
      .o_rb_we             (o_rb_we),
      .o_rb_addr           (o_rb_addr),
      .o_rb_wdata          (o_rb_wdata),
      .i_rb_rdata          (i_rb_rdata),
      .o_retrain           (tx_retrain),
      .o_idle              (tx_idle),
      .o_ev_replay         (ev_replay),
      .o_ev_replay_timeout (ev_replay_timeout),
      .o_ev_replay_rollover(ev_replay_rollover),
      .o_ev_nak_rcvd       (ev_nak_rcvd),
      .o_ev_nak_sent       (ev_nak_sent),
      .o_ev_oor            (ev_oor),
      .o_ev_oor_is_nak     (ev_oor_is_nak),
      .o_ev_oor_seq        (ev_oor_seq),
      .o_ev_oor_count      (ev_oor_count)
  );

  kus_dlcm #(
      .KUS_EN_ASPM_L1(KUS_EN_ASPM_L1),
      .UPSTREAM      (UPSTREAM)
  ) u_dlcm (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_pl_linkup         (i_pl_linkup),
      .i_pl_l1             (i_pl_l1),
      .i_rcvd_fc_valid     (rcvd_fc_valid),
      .i_rcvd_fc           (rcvd_fc),
      .i_rcvd_fc_live      (rcvd_fc_live),
      .i_rcvd_feature_valid(rcvd_feature_valid),
      .i_rcvd_feature      (rcvd_feature),
      .i_rcvd_pm_valid     (rcvd_pm_valid),
      .i_rcvd_tlp          (rcvd_tlp),
      .i_csr_dl            (i_csr_dl),
      .i_link_ctl          (i_link_ctl),
      .o_dl_state          (o_dl_state),
      .o_dl_up             (dl_up),
      .o_tlp_enable        (tlp_enable),
      .o_rx_open           (rx_open),
      .o_purge             (purge),
      .i_fc_alloc          (i_fc_alloc),
      .i_fc_rcvd           (i_fc_rcvd),
      .i_fc_init_ok        (i_fc_init_ok),
      .i_rx_backlog        (rx_backlog_r),
      .o_fc_limit          (o_fc_limit),
      .o_fc_adv            (o_fc_adv),
      .o_fc_limit_valid    (o_fc_limit_valid),
      .o_fc_req            (fc_req),
      .o_fc_urgent         (fc_urgent),
      .o_fc_dllp           (fc_dllp),
      .i_fc_sent           (fc_sent),
      .o_pm_req            (pm_req),
      .o_pm_dllp           (pm_dllp),
      .i_pm_sent           (pm_sent),
      .i_tx_pending        (i_tx_pending),
      .i_tx_idle           (tx_idle && !o_tlp[0].valid),
      .o_pl_l1_enter       (o_pl_l1_enter),
      .o_pl_l1_exit        (o_pl_l1_exit),
      .o_l1_block          (o_l1_block),
      .o_as_nak_send       (o_as_nak_send),
      .i_as_nak_rcvd       (i_as_nak_rcvd),
      .o_ev_dl_protocol    (ev_dl_protocol),
      .o_ev_dl_down        (ev_dl_down),
      .o_remote_feature    (o_remote_feature)
  );

  // Report the slot down until its FIFO holds nothing from before DL_Down
  assign o_dl_up = dl_up && !eg_draining;

  kus_stack_egress #(
      .WIDTH(WIDTH)
  ) u_egress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lanes      (i_lanes),
      .i_down       (!dl_up || purge),
      .i_wr_valid   (i_eg_valid),
      .i_wr_beat    (i_eg_beat),
      .o_ret        (o_eg_ret),
      .o_tlp        (eg_tlp),
      .o_tlp_valid  (eg_tlp_valid),
      .i_tlp_ready  (eg_tlp_ready),
      .o_ur_valid   (o_ur_valid),
      .o_ur_hdr     (o_ur_hdr),
      .i_ur_pop     (i_ur_pop),
      .o_draining   (eg_draining),
      .o_idle       (o_eg_idle),
      .o_ram_we     (o_ebuf_we),
      .o_ram_wr_word(o_ebuf_wr_word),
      .o_ram_wr_seg (o_ebuf_wr_seg),
      .o_ram_re     (o_ebuf_re),
      .o_ram_rd_word(o_ebuf_rd_word),
      .i_ram_rd_seg (i_ebuf_rd_seg)
  );

  // Hold a retrain request until Recovery ends or PL_LinkUp falls and rises again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retrain_r   <= 1'b0;
      linkup_r    <= 1'b0;
      link_fell_r <= 1'b0;
    end else begin
      linkup_r <= i_pl_linkup;
      if (tx_retrain || i_link_ctl.retrain) begin
        retrain_r   <= 1'b1;
        link_fell_r <= 1'b0;
      end else if (retrain_r) begin
        if (linkup_r && !i_pl_linkup) begin
          link_fell_r <= 1'b1;
        end
        if ((link_fell_r && i_pl_linkup) || i_pl_recovered) begin
          retrain_r <= 1'b0;
        end
      end
    end
  end

  assign o_pl_retrain = retrain_r;

  // Collect the event pulses
  always_comb begin
    o_dl_ev                 = '0;
    o_dl_ev.bad_tlp         = ev_bad_tlp;
    o_dl_ev.bad_dllp        = ev_bad_dllp;
    o_dl_ev.nak_sent        = ev_nak_sent;
    o_dl_ev.nak_rcvd        = ev_nak_rcvd;
    o_dl_ev.replay          = ev_replay;
    o_dl_ev.replay_timeout  = ev_replay_timeout;
    o_dl_ev.replay_rollover = ev_replay_rollover;
    o_dl_ev.oor_acknak      = ev_oor;
    o_dl_ev.oor_is_nak      = ev_oor_is_nak;
    o_dl_ev.oor_seq         = ev_oor_seq;
    o_dl_ev.oor_count       = ev_oor_count;
    o_dl_ev.dl_protocol     = ev_dl_protocol;
    o_dl_ev.dl_down         = ev_dl_down;
  end

  // Assertions
  a_retrain_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_pl_retrain));

  a_ur_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ur_pop |-> o_ur_valid);

  a_eg_write_tlp_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eg_valid |-> !(i_eg_beat[0].valid && i_eg_beat[0].dllp) &&
                     !(i_eg_beat[1].valid && i_eg_beat[1].dllp) &&
                     !(i_eg_beat[2].valid && i_eg_beat[2].dllp) &&
                     !(i_eg_beat[3].valid && i_eg_beat[3].dllp));

endmodule
