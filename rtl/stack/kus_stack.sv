// Stack of four port slots

module kus_stack
  import kus_pkg::*;
#(
    parameter int STACK = 1,
    parameter bit KUS_EN_ASPM_L1 = 1'b1,
    parameter int RB_BANK_WORDS = 256
) (
    input  logic                               i_clk,
    input  logic                               i_chip_rst_n,
    input  logic                               i_rst_n,
    output logic                               o_stack_rst_n,
    // PHY
    input  rx_beat_t                           i_phy_rx_beat,
    output beat_t                              o_phy_tx_beat,
    input  logic        [STACK_SLOTS-1:0]      i_phy_tx_ready,
    input  logic        [STACK_SLOTS-1:0]      i_pl_linkup,
    input  logic        [STACK_SLOTS-1:0]      i_pl_l1,
    input  logic        [STACK_SLOTS-1:0]      i_pl_recovered,
    output logic        [STACK_SLOTS-1:0]      o_pl_retrain,
    output logic        [STACK_SLOTS-1:0]      o_pl_l1_enter,
    output logic        [STACK_SLOTS-1:0]      o_pl_l1_exit,
    output logic        [STACK_SLOTS-1:0]      o_pl_link_disable,
    output bif_e                               o_phy_bif_mode,
    output logic                               o_phy_rst_n,
    // controls
    input  csr_dl_t                            i_csr_dl,
    // The credit split is read by the ingress buffer, so only the mode fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_stack_t                         i_csr_stack,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [STACK_SLOTS-1:0]      i_link_disable,
    input  link_ctl_t   [STACK_SLOTS-1:0]      i_link_ctl,
    output bif_e                               o_bif_mode,
    output logic                               o_bif_busy,
    input  logic        [           15:0]      i_bif_drain_limit,
    output logic                               o_bif_timeout,
    input  logic                               i_ing_empty,
    input  logic        [STACK_SLOTS-1:0]      i_port_drained,
    input  logic                               i_xbar_idle,
    // slot state
    output logic        [STACK_SLOTS-1:0]      o_present,
    output dl_state_e   [STACK_SLOTS-1:0]      o_dl_state,
    output logic        [STACK_SLOTS-1:0]      o_dl_up,
    output logic        [STACK_SLOTS-1:0]      o_l1_block,
    output logic        [STACK_SLOTS-1:0]      o_as_nak_send,
    input  logic        [STACK_SLOTS-1:0]      i_as_nak_rcvd,
    input  logic        [STACK_SLOTS-1:0]      i_tx_pending,
    output dl_ev_t      [STACK_SLOTS-1:0]      o_dl_ev,
    output logic        [STACK_SLOTS-1:0]      o_rx_overflow,
    output logic        [STACK_SLOTS-1:0][1:0] o_remote_feature,
    // ingress
    output beat_t                              o_ing_beat,
    input  fc_set_t     [STACK_SLOTS-1:0]      i_fc_alloc,
    input  fc_set_t     [STACK_SLOTS-1:0]      i_fc_rcvd,
    input  logic        [STACK_SLOTS-1:0]      i_fc_init_ok,
    // partner credits
    output fc_lim_set_t [STACK_SLOTS-1:0]      o_fc_limit,
    output fc_set_t     [STACK_SLOTS-1:0]      o_fc_adv,
    output logic        [STACK_SLOTS-1:0]      o_fc_limit_valid,
    // egress
    input  logic                               i_eg_valid,
    input  slot_t                              i_eg_slot,
    input  beat_t                              i_eg_beat,
    output logic        [STACK_SLOTS-1:0][2:0] o_eg_ret,
    // UR for NP requests left in an egress FIFO at DL_Down
    output logic                               o_ur_valid,
    output port_t                              o_ur_port,
    output tlp_hdr_t                           o_ur_hdr,
    input  logic                               i_ur_ready
);

  localparam int NUM_SLOTS = (STACK == 0) ? 1 : STACK_SLOTS;
  localparam int RB_ADDR_W = $clog2(RB_BANK_WORDS);
  localparam int EB_WORD_W = $clog2(EG_WORDS_MAX);

  // Mode, resets and sequencer
  bif_e                                                      mode;
  logic                                                      stack_rst_n;
  logic                                                      bif_disable;
  logic                                                      bif_link_down;
  logic      [STACK_SLOTS-1:0]                               slot_rst_n;
  logic      [STACK_SLOTS-1:0]                               present;
  logic      [STACK_SLOTS-1:0][          2:0]                lanes;
  logic                                                      eg_idle;
  logic      [STACK_SLOTS-1:0]                               link_disable_r;
  logic      [STACK_SLOTS-1:0]                               link_off_r;

  // Crossbar write register
  logic                                                      eg_valid_r;
  slot_t                                                     eg_slot_r;
  beat_t                                                     eg_beat_r;

  // Slot lanes, lane j of slot k in [k][j]
  rx_beat_t  [STACK_SLOTS-1:0]                               slot_rx;
  beat_t     [STACK_SLOTS-1:0]                               slot_tx;
  beat_t     [STACK_SLOTS-1:0]                               slot_tlp;
  logic      [STACK_SLOTS-1:0][ RB_BANKS-1:0]                rb_en;
  logic      [STACK_SLOTS-1:0][ RB_BANKS-1:0]                rb_we;
  logic      [STACK_SLOTS-1:0][ RB_BANKS-1:0][RB_ADDR_W-1:0] rb_addr;
  logic      [STACK_SLOTS-1:0][ RB_BANKS-1:0][ SEG_BITS-1:0] rb_wdata;
  logic      [STACK_SLOTS-1:0][ RB_BANKS-1:0][ SEG_BITS-1:0] rb_rdata;

  // Slot state before gating
  dl_state_e [STACK_SLOTS-1:0]                               slot_dl_state;
  logic      [STACK_SLOTS-1:0]                               slot_dl_up;
  logic      [STACK_SLOTS-1:0]                               slot_limit_valid;
  logic      [STACK_SLOTS-1:0][          1:0]                slot_remote_feature;
  logic      [STACK_SLOTS-1:0]                               slot_eg_idle;
  logic      [STACK_SLOTS-1:0]                               slot_ur_valid;
  tlp_hdr_t  [STACK_SLOTS-1:0]                               slot_ur_hdr;
  logic      [STACK_SLOTS-1:0]                               slot_ur_pop;
  logic                                                      ur_idle;

  // Egress buffer lanes of each slot
  logic      [STACK_SLOTS-1:0][BEAT_SEGS-1:0]                ebuf_we;
  logic      [STACK_SLOTS-1:0][BEAT_SEGS-1:0][EB_WORD_W-1:0] ebuf_wr_word;
  seg_t      [STACK_SLOTS-1:0][BEAT_SEGS-1:0]                ebuf_wr_seg;
  logic      [STACK_SLOTS-1:0][BEAT_SEGS-1:0]                ebuf_re;
  logic      [STACK_SLOTS-1:0][BEAT_SEGS-1:0][EB_WORD_W-1:0] ebuf_rd_word;
  seg_t      [STACK_SLOTS-1:0][BEAT_SEGS-1:0]                ebuf_rd_seg;

  kus_stack_bif #(
      .STACK(STACK)
  ) u_bif (
      .i_clk         (i_clk),
      .i_chip_rst_n  (i_chip_rst_n),
      .i_rst_n       (i_rst_n),
      .i_bif_mode    (i_csr_stack.bif_mode),
      .i_bif_apply   (i_csr_stack.bif_apply),
      .i_dl_state    (o_dl_state),
      .i_port_drained(i_port_drained),
      .i_ing_empty   (i_ing_empty),
      .i_xbar_idle   (i_xbar_idle),
      .i_eg_idle     (eg_idle),
      .i_drain_limit (i_bif_drain_limit),
      .o_mode        (mode),
      .o_busy        (o_bif_busy),
      .o_timeout     (o_bif_timeout),
      .o_link_disable(bif_disable),
      .o_link_down   (bif_link_down),
      .o_stack_rst_n (stack_rst_n),
      .o_phy_rst_n   (o_phy_rst_n),
      .o_slot_rst_n  (slot_rst_n),
      .o_present     (present),
      .o_lanes       (lanes)
  );

  assign o_stack_rst_n  = stack_rst_n;
  assign o_bif_mode     = mode;
  assign o_phy_bif_mode = mode;
  assign o_present      = present;

  // Disable the links of the stack while it changes mode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_disable_r <= '0;
    end else begin
      for (int k = 0; k < STACK_SLOTS; k++) begin
        link_disable_r[k] <= (k < NUM_SLOTS) && (i_link_disable[k] || bif_disable);
      end
    end
  end

  assign o_pl_link_disable = link_disable_r;

  // Hold a slot's data link layer down while its own link is disabled
  // Link Disable, containment and slot power take the slot to DL_Down even when the partner does
  // not answer the link disable and the PHY keeps PL_LinkUp high. The re-bifurcation disable is
  // left out, because the sequence lets a slot stay up until the drain timer expires.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_off_r <= '0;
    end else begin
      link_off_r <= i_link_disable;
    end
  end

  // Register the crossbar write, refused while the stack is in reset
  always_ff @(posedge i_clk) begin
    if (!stack_rst_n) begin
      eg_valid_r <= 1'b0;
    end else begin
      eg_valid_r <= i_eg_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_eg_valid) begin
      eg_slot_r <= i_eg_slot;
      eg_beat_r <= i_eg_beat;
    end
  end

  kus_stack_rxmap u_rxmap (
      .i_clk        (i_clk),
      .i_rst_n      (stack_rst_n),
      .i_mode       (mode),
      .i_present    (present),
      .i_lanes      (lanes),
      .i_phy_rx_beat(i_phy_rx_beat),
      .o_slot_rx    (slot_rx),
      .i_slot_tlp   (slot_tlp),
      .o_ing_beat   (o_ing_beat),
      .i_slot_tx    (slot_tx),
      .o_phy_tx_beat(o_phy_tx_beat)
  );

  // Egress buffer partitioned by mode
  kus_stack_ebuf #(
      .STACK(STACK)
  ) u_ebuf (
      .i_clk    (i_clk),
      .i_rst_n  (stack_rst_n),
      .i_mode   (mode),
      .i_we     (ebuf_we),
      .i_wr_word(ebuf_wr_word),
      .i_wr_seg (ebuf_wr_seg),
      .i_re     (ebuf_re),
      .i_rd_word(ebuf_rd_word),
      .o_rd_seg (ebuf_rd_seg)
  );

  kus_stack_rb #(
      .RB_BANK_WORDS(RB_BANK_WORDS)
  ) u_rb (
      .i_clk  (i_clk),
      .i_rst_n(stack_rst_n),
      .i_mode (mode),
      .i_en   (rb_en),
      .i_we   (rb_we),
      .i_addr (rb_addr),
      .i_wdata(rb_wdata),
      .o_rdata(rb_rdata)
  );

  // Slots
  for (genvar k = 0; k < STACK_SLOTS; k++) begin : g_slot
    localparam int W = (k == 0) ? 4 : ((k == 2) ? 2 : 1);

    if (k < NUM_SLOTS) begin : g_on
      kus_stack_slot #(
          .WIDTH         (W),
          .UPSTREAM      (STACK == 0),
          .KUS_EN_ASPM_L1(KUS_EN_ASPM_L1),
          .RB_BANK_WORDS (RB_BANK_WORDS)
      ) u_slot (
          .i_clk           (i_clk),
          .i_rst_n         (slot_rst_n[k]),
          .i_lanes         (lanes[k]),
          .i_phy_rx        (slot_rx[k][W*SEG_DWS-1:0]),
          .o_phy_tx        (slot_tx[k][W-1:0]),
          .i_phy_tx_ready  (i_phy_tx_ready[k]),
          .i_pl_linkup     (i_pl_linkup[k] && !link_off_r[k] && !bif_link_down),
          .i_pl_l1         (i_pl_l1[k]),
          .i_pl_recovered  (i_pl_recovered[k]),
          .o_pl_retrain    (o_pl_retrain[k]),
          .o_pl_l1_enter   (o_pl_l1_enter[k]),
          .o_pl_l1_exit    (o_pl_l1_exit[k]),
          .i_csr_dl        (i_csr_dl),
          .i_link_ctl      (i_link_ctl[k]),
          .o_dl_state      (slot_dl_state[k]),
          .o_dl_up         (slot_dl_up[k]),
          .o_l1_block      (o_l1_block[k]),
          .o_as_nak_send   (o_as_nak_send[k]),
          .i_as_nak_rcvd   (i_as_nak_rcvd[k]),
          .i_tx_pending    (i_tx_pending[k]),
          .o_dl_ev         (o_dl_ev[k]),
          .o_ev_rx_overflow(o_rx_overflow[k]),
          .o_remote_feature(slot_remote_feature[k]),
          .o_tlp           (slot_tlp[k][W-1:0]),
          .i_fc_alloc      (i_fc_alloc[k]),
          .i_fc_rcvd       (i_fc_rcvd[k]),
          .i_fc_init_ok    (i_fc_init_ok[k]),
          .o_fc_limit      (o_fc_limit[k]),
          .o_fc_adv        (o_fc_adv[k]),
          .o_fc_limit_valid(slot_limit_valid[k]),
          .i_eg_valid      (eg_valid_r && (eg_slot_r == slot_t'(k))),
          .i_eg_beat       (eg_beat_r),
          .o_eg_ret        (o_eg_ret[k]),
          .o_ur_valid      (slot_ur_valid[k]),
          .o_ur_hdr        (slot_ur_hdr[k]),
          .i_ur_pop        (slot_ur_pop[k]),
          .o_eg_idle       (slot_eg_idle[k]),
          .o_ebuf_we       (ebuf_we[k]),
          .o_ebuf_wr_word  (ebuf_wr_word[k]),
          .o_ebuf_wr_seg   (ebuf_wr_seg[k]),
          .o_ebuf_re       (ebuf_re[k]),
          .o_ebuf_rd_word  (ebuf_rd_word[k]),
          .i_ebuf_rd_seg   (ebuf_rd_seg[k]),
          .o_rb_en         (rb_en[k][W-1:0]),
          .o_rb_we         (rb_we[k][W-1:0]),
          .o_rb_addr       (rb_addr[k][W-1:0]),
          .o_rb_wdata      (rb_wdata[k][W-1:0]),
          .i_rb_rdata      (rb_rdata[k][W-1:0])
      );

      if (W < RB_BANKS) begin : g_pad
        assign slot_tx[k][RB_BANKS-1:W]  = '0;
        assign slot_tlp[k][RB_BANKS-1:W] = '0;
        assign rb_en[k][RB_BANKS-1:W]    = '0;
        assign rb_we[k][RB_BANKS-1:W]    = '0;
        assign rb_addr[k][RB_BANKS-1:W]  = '0;
        assign rb_wdata[k][RB_BANKS-1:W] = '0;
      end
    end else begin : g_off
      logic unused_slot;

      // Sink the inputs of a slot that this stack does not build
      assign unused_slot = ^{i_phy_tx_ready[k], i_pl_linkup[k], i_pl_l1[k], i_pl_recovered[k],
                             i_link_ctl[k], link_off_r[k],
                             i_tx_pending[k], i_as_nak_rcvd[k], i_fc_alloc[k], i_fc_rcvd[k],
                             i_fc_init_ok[k], slot_rx[k], rb_rdata[k], slot_ur_pop[k],
                             ebuf_rd_seg[k]};

      assign slot_tx[k] = '0;
      assign slot_tlp[k] = '0;
      assign rb_en[k] = '0;
      assign rb_we[k] = '0;
      assign rb_addr[k] = '0;
      assign rb_wdata[k] = '0;
      assign ebuf_we[k] = '0;
      assign ebuf_wr_word[k] = '0;
      assign ebuf_wr_seg[k] = '0;
      assign ebuf_re[k] = '0;
      assign ebuf_rd_word[k] = '0;
      assign o_pl_retrain[k] = 1'b0;
      assign o_pl_l1_enter[k] = 1'b0;
      assign o_pl_l1_exit[k] = 1'b0;
      assign slot_dl_state[k] = DL_INACTIVE;
      assign slot_dl_up[k] = 1'b0;
      assign o_l1_block[k] = 1'b0;
      assign o_as_nak_send[k] = 1'b0;
      assign o_dl_ev[k] = '0;
      assign o_rx_overflow[k] = 1'b0;
      assign slot_remote_feature[k] = '0;
      assign o_fc_limit[k] = '0;
      assign o_fc_adv[k] = '0;
      assign slot_limit_valid[k] = 1'b0;
      assign o_eg_ret[k] = '0;
      assign slot_ur_valid[k] = 1'b0;
      assign slot_ur_hdr[k] = '0;
      assign slot_eg_idle[k] = 1'b1;
    end
  end

  // Report a slot in reset as down
  always_comb begin
    for (int k = 0; k < STACK_SLOTS; k++) begin
      o_dl_state[k]       = slot_rst_n[k] ? slot_dl_state[k] : DL_INACTIVE;
      o_dl_up[k]          = slot_rst_n[k] && slot_dl_up[k];
      o_fc_limit_valid[k] = slot_rst_n[k] && slot_limit_valid[k];
      o_remote_feature[k] = slot_rst_n[k] ? slot_remote_feature[k] : 2'b00;
    end
  end

  kus_stack_ur #(
      .STACK(STACK)
  ) u_ur (
      .i_clk  (i_clk),
      .i_rst_n(stack_rst_n),
      .i_req  (slot_ur_valid),
      .i_hdr  (slot_ur_hdr),
      .o_pop  (slot_ur_pop),
      .o_valid(o_ur_valid),
      .o_port (o_ur_port),
      .o_hdr  (o_ur_hdr),
      .i_ready(i_ur_ready),
      .o_idle (ur_idle)
  );

  assign eg_idle = (&slot_eg_idle) && ur_idle && !eg_valid_r;

  // Assertions
  a_no_eg_write_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stack_rst_n |-> !i_eg_valid);

  a_eg_write_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eg_valid |-> present[i_eg_slot] && (32'(i_eg_slot) < NUM_SLOTS));

  a_eg_write_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eg_valid |-> i_eg_beat[0].valid && (i_eg_beat[1].valid -> i_eg_beat[0].valid) &&
                     (i_eg_beat[2].valid -> i_eg_beat[1].valid) &&
                     (i_eg_beat[3].valid -> i_eg_beat[2].valid));

  a_phy_rst_with_stack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_phy_rst_n |-> !stack_rst_n);

  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_slot_checks
    a_link_off_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) link_off_r[k] |-> o_pl_link_disable[k]);
  end

  a_ur_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ur_valid && !i_ur_ready |=> o_ur_valid && $stable(
      o_ur_port
  ) && $stable(
      o_ur_hdr
  ));

endmodule
