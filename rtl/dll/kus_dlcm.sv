// Data link control and management

module kus_dlcm
  import kus_pkg::*;
  import kus_crc_pkg::*;
#(
    parameter bit KUS_EN_ASPM_L1 = 1'b1,
    parameter bit UPSTREAM = 1'b0
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_pl_linkup,
    input  logic                                    i_pl_l1,
    input  logic        [FC_KINDS-1:0][NUM_CLS-1:0] i_rcvd_fc_valid,
    input  dllp_t       [FC_KINDS-1:0][NUM_CLS-1:0] i_rcvd_fc,
    // the beat of the FC DLLPs counts as received from FC_INIT2 on
    input  logic                                    i_rcvd_fc_live,
    input  logic                                    i_rcvd_feature_valid,
    input  dllp_t                                   i_rcvd_feature,
    input  logic        [PM_KINDS-1:0]              i_rcvd_pm_valid,
    // good TLP received
    input  logic                                    i_rcvd_tlp,
    // The bundle also carries the timers of the receiver and transmitter and the cut-through controls
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_dl_t                                 i_csr_dl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  link_ctl_t                               i_link_ctl,
    output dl_state_e                               o_dl_state,
    output logic                                    o_dl_up,
    output logic                                    o_tlp_enable,
    // own InitFC1 set sent, or later: the receiver may take TLPs, Acks and Naks of live beats
    output logic                                    o_rx_open,
    output logic                                    o_purge,
    input  fc_set_t                                 i_fc_alloc,
    input  fc_set_t                                 i_fc_rcvd,
    input  logic                                    i_fc_init_ok,
    // receive FIFO holds more than one beat
    input  logic                                    i_rx_backlog,
    output fc_lim_set_t                             o_fc_limit,
    // credits advertised to the partner, in the ingress counters
    output fc_set_t                                 o_fc_adv,
    output logic                                    o_fc_limit_valid,
    output logic                                    o_fc_req,
    output logic                                    o_fc_urgent,
    output dllp_t                                   o_fc_dllp,
    input  logic                                    i_fc_sent,
    output logic                                    o_pm_req,
    output dllp_t                                   o_pm_dllp,
    input  logic                                    i_pm_sent,
    input  logic                                    i_tx_pending,
    input  logic                                    i_tx_idle,
    output logic                                    o_pl_l1_enter,
    output logic                                    o_pl_l1_exit,
    output logic                                    o_l1_block,
    // PM_Active_State_Nak: refusal to send, and one received by the local port
    output logic                                    o_as_nak_send,
    input  logic                                    i_as_nak_rcvd,
    output logic                                    o_ev_dl_protocol,
    output logic                                    o_ev_dl_down,
    // Partner's Data_Link_Feature: bit 1 received in DL_Feature, bit 0 Scaled FC supported
    output logic        [         1:0]              o_remote_feature
);

  // Decode the combined DLLPs of one beat
  logic [31:0] feature_word;

  assign feature_word = dllp_to_be(i_rcvd_feature);

  logic                     rx_feature;
  logic                     rx_feature_ack;
  logic                     rx_feature_scaled;
  logic                     rx_init1;
  logic                     rx_init2_or_update;
  logic [NUM_CLS-1:0]       rx_init_valid;
  logic [NUM_CLS-1:0]       rx_update_valid;
  logic [NUM_CLS-1:0][31:0] rx_fc_word;
  logic                     rx_enter_l1;
  logic                     rx_as_req_l1;
  logic                     rx_req_ack;
  logic                     rx_tlp;
  logic                     rx_live;
  logic                     purge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_feature         <= 1'b0;
      rx_feature_ack     <= 1'b0;
      rx_feature_scaled  <= 1'b0;
      rx_init1           <= 1'b0;
      rx_init2_or_update <= 1'b0;
      rx_init_valid      <= '0;
      rx_update_valid    <= '0;
      rx_enter_l1        <= 1'b0;
      rx_as_req_l1       <= 1'b0;
      rx_req_ack         <= 1'b0;
      rx_tlp             <= 1'b0;
      rx_live            <= 1'b0;
    end else begin
      rx_feature         <= 1'b0;
      rx_init1           <= 1'b0;
      rx_init2_or_update <= 1'b0;
      rx_init_valid      <= '0;
      rx_update_valid    <= '0;
      rx_enter_l1        <= 1'b0;
      rx_as_req_l1       <= 1'b0;
      rx_req_ack         <= 1'b0;
      rx_tlp             <= 1'b0;
      rx_live            <= 1'b0;
      // Drop what the receiver delivers in the purge cycle, which was received before DL_Down
      if (i_pl_linkup && !purge_r) begin
        if (i_rcvd_feature_valid) begin
          rx_feature        <= 1'b1;
          rx_feature_ack    <= feature_word[23];
          rx_feature_scaled <= feature_word[FEATURE_SCALED_FC_BIT];
        end
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (i_rcvd_fc_valid[FC_KIND_INIT1][cls]) begin
            rx_init1 <= 1'b1;
            rx_init_valid[cls] <= 1'b1;
          end
          if (i_rcvd_fc_valid[FC_KIND_INIT2][cls]) begin
            rx_init2_or_update <= 1'b1;
            rx_init_valid[cls] <= 1'b1;
          end
          if (i_rcvd_fc_valid[FC_KIND_UPDATE][cls]) begin
            rx_init2_or_update <= 1'b1;
            rx_update_valid[cls] <= 1'b1;
          end
        end
        rx_enter_l1  <= i_rcvd_pm_valid[PM_KIND_ENTER_L1];
        rx_as_req_l1 <= i_rcvd_pm_valid[PM_KIND_AS_REQ_L1];
        rx_req_ack   <= i_rcvd_pm_valid[PM_KIND_REQ_ACK];
        rx_tlp       <= i_rcvd_tlp;
        rx_live      <= i_rcvd_fc_live;
      end
    end
  end

  // Keep the FC word of each class
  // The word is read only with its valid bit, so it takes no reset, to keep the late reset off
  // its select.
  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      if (i_rcvd_fc_valid[FC_KIND_INIT1][cls]) begin
        rx_fc_word[cls] <= dllp_to_be(i_rcvd_fc[FC_KIND_INIT1][cls]);
      end
      if (i_rcvd_fc_valid[FC_KIND_INIT2][cls]) begin
        rx_fc_word[cls] <= dllp_to_be(i_rcvd_fc[FC_KIND_INIT2][cls]);
      end
      if (i_rcvd_fc_valid[FC_KIND_UPDATE][cls]) begin
        rx_fc_word[cls] <= dllp_to_be(i_rcvd_fc[FC_KIND_UPDATE][cls]);
      end
    end
  end

  // Feature exchange state
  dl_state_e state_r;
  logic      remote_valid_r;
  logic      remote_scaled_r;
  logic      remote_ack_r;
  logic      local_ack_sent_r;
  logic      scaled;
  logic      init_recorded;
  logic      init_sent;
  logic      feature_now;

  // Take the Scaled FC support of a Data_Link_Feature in the beat of the InitFC1 that ends
  // DL_Feature, because the partner sent it first and that InitFC1 is recorded with its scales
  assign feature_now = state_r == DL_FEATURE && rx_feature;
  assign scaled = i_csr_dl.scaled_fc_en &&
      (feature_now ? rx_feature_scaled : remote_valid_r && remote_scaled_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == DL_INACTIVE) begin
      remote_valid_r  <= 1'b0;
      remote_scaled_r <= 1'b0;
      remote_ack_r    <= 1'b0;
    end else if (state_r == DL_FEATURE && rx_feature) begin
      remote_valid_r  <= 1'b1;
      remote_scaled_r <= rx_feature_scaled;
      remote_ack_r    <= remote_ack_r || rx_feature_ack;
    end
  end

  // DLCMSM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DL_INACTIVE;
      purge_r <= 1'b0;
    end else begin
      purge_r <= 1'b0;
      if (state_r != DL_INACTIVE && !i_pl_linkup) begin
        state_r <= DL_INACTIVE;
        purge_r <= 1'b1;
      end else begin
        case (state_r)
          DL_INACTIVE: begin
            if (i_pl_linkup) begin
              state_r <= DL_FEATURE;
            end
          end
          DL_FEATURE: begin
            if (rx_init1 || (remote_valid_r && remote_ack_r && local_ack_sent_r)) begin
              state_r <= DL_INIT1;
            end
          end
          // The first live beat holds the value that completes the record, and whatever else
          // it holds counts as received in FC_INIT2. A port whose record was complete before its
          // own set went out moves on when the set is sent.
          DL_INIT1: begin
            if (rx_live && rx_init2_or_update) begin
              state_r <= DL_ACTIVE;
            end else if (rx_live || (init_recorded && init_sent)) begin
              state_r <= DL_INIT2;
            end
          end
          DL_INIT2: begin
            if ((rx_live && rx_init2_or_update) || rx_tlp) begin
              state_r <= DL_ACTIVE;
            end
          end
          DL_ACTIVE: begin
          end
          default: begin
            state_r <= DL_INACTIVE;
          end
        endcase
      end
    end
  end

  assign o_dl_state = state_r;
  assign o_dl_up = state_r == DL_ACTIVE;
  assign o_tlp_enable = state_r == DL_INIT2 || state_r == DL_ACTIVE;
  assign o_rx_open = (state_r == DL_INIT1 && init_sent) || state_r == DL_INIT2 ||
      state_r == DL_ACTIVE;
  assign o_fc_limit_valid = state_r == DL_INIT2 || state_r == DL_ACTIVE;
  assign o_purge = purge_r;
  assign o_ev_dl_down = purge_r;
  assign o_remote_feature = {remote_valid_r, remote_scaled_r};

  // Data_Link_Feature DLLPs, resent every InitFC period
  logic         feature_req_r;
  dllp_t        feature_dllp_r;
  logic         feature_sent_once_r;
  logic         feature_ack_pending_r;
  logic  [15:0] feature_timer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == DL_INACTIVE) begin
      feature_req_r         <= 1'b0;
      feature_dllp_r        <= '0;
      feature_sent_once_r   <= 1'b0;
      feature_ack_pending_r <= 1'b0;
      feature_timer_r       <= '0;
      local_ack_sent_r      <= 1'b0;
    end else begin
      if (feature_timer_r != '1) begin
        feature_timer_r <= feature_timer_r + 1'b1;
      end
      if (feature_req_r && i_pm_sent) begin
        feature_req_r <= 1'b0;
        feature_sent_once_r <= 1'b1;
        // Feature Ack is bit 7 of byte 1
        local_ack_sent_r <= local_ack_sent_r || feature_dllp_r[15];
      end
      if (state_r == DL_FEATURE && rx_feature && !remote_valid_r) begin
        feature_ack_pending_r <= 1'b1;
      end
      if (state_r == DL_FEATURE && !feature_req_r &&
          (!feature_sent_once_r || feature_ack_pending_r ||
           feature_timer_r >= i_csr_dl.fc_init_period)) begin
        feature_req_r <= 1'b1;
        feature_ack_pending_r <= 1'b0;
        feature_timer_r <= '0;
        feature_dllp_r <= dllp_from_be(
            {DLLP_FEATURE, remote_valid_r || rx_feature, 22'd0, i_csr_dl.scaled_fc_en}
        );
      end
    end
  end

  // Flow control
  logic fc_protocol_error;
  logic pm_protocol_error;

  kus_dlcm_fc u_fc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (state_r),
      .i_purge         (purge_r),
      .i_scaled        (scaled),
      .i_init_period   (i_csr_dl.fc_init_period),
      .i_update_period (i_csr_dl.fc_update_period),
      .i_live          (rx_live),
      .i_init_valid    (rx_init_valid),
      .i_update_valid  (rx_update_valid),
      .i_fc_word       (rx_fc_word),
      .i_fc_alloc      (i_fc_alloc),
      .i_fc_rcvd       (i_fc_rcvd),
      .i_fc_init_ok    (i_fc_init_ok),
      .i_rx_backlog    (i_rx_backlog),
      .o_init_recorded (init_recorded),
      .o_init_sent     (init_sent),
      .o_fc_limit      (o_fc_limit),
      .o_fc_adv        (o_fc_adv),
      .o_protocol_error(fc_protocol_error),
      .o_fc_req        (o_fc_req),
      .o_fc_urgent     (o_fc_urgent),
      .o_fc_dllp       (o_fc_dllp),
      .i_fc_sent       (i_fc_sent)
  );

  // Power management
  logic       pm_req;
  logic [7:0] pm_type;

  kus_dlcm_pm #(
      .KUS_EN_ASPM_L1(KUS_EN_ASPM_L1),
      .UPSTREAM      (UPSTREAM)
  ) u_pm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_active        (state_r == DL_ACTIVE),
      .i_pl_l1         (i_pl_l1),
      .i_rcvd_enter_l1 (rx_enter_l1),
      .i_rcvd_as_req_l1(rx_as_req_l1),
      .i_rcvd_req_ack  (rx_req_ack),
      .i_rcvd_as_nak   (i_as_nak_rcvd),
      .i_link_ctl      (i_link_ctl),
      .i_l1_idle       (i_csr_dl.l1_idle),
      .i_timeout       (i_csr_dl.fc_init_period),
      .i_tx_pending    (i_tx_pending),
      .i_tx_idle       (i_tx_idle),
      .o_pm_req        (pm_req),
      .o_pm_type       (pm_type),
      .i_pm_sent       (i_pm_sent && !feature_req_r),
      .o_pl_l1_enter   (o_pl_l1_enter),
      .o_pl_l1_exit    (o_pl_l1_exit),
      .o_l1_block      (o_l1_block),
      .o_as_nak_send   (o_as_nak_send),
      .o_protocol_error(pm_protocol_error)
  );

  // One request channel for feature and PM DLLPs
  assign o_pm_req = feature_req_r || pm_req;
  assign o_pm_dllp = feature_req_r ? feature_dllp_r : dllp_t'({24'd0, pm_type});
  assign o_ev_dl_protocol = fc_protocol_error || pm_protocol_error;

  // Assertions
  a_purge_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_purge |=> !o_purge);

  // A request still pending when the link falls is dropped in the cycle after the purge
  a_pm_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pm_req && !i_pm_sent && !o_purge && i_pl_linkup |=> o_pm_req);

  // The transmitter keeps the DLLP it took and credits i_pm_sent to the request shown, so the
  // DLLP must hold until it is sent. A feature request is raised only in DL_Feature and a PM
  // request is shown only in DL_Active, which keeps the two apart.
  a_pm_dllp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pm_req && !i_pm_sent && !o_purge && i_pl_linkup |=> $stable(
      o_pm_dllp
  ));

  a_pm_req_in_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pm_req |-> state_r == DL_ACTIVE || o_purge);

  a_fc_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_purge)
                   o_fc_req && !i_fc_sent |=> o_fc_req);

  a_up_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_dl_up
  ) |-> $past(
      state_r
  ) == DL_INIT2 || $past(
      state_r == DL_INIT1 && rx_live
  ));

  // A live beat and an accepted TLP come only after the record is complete and the set sent
  a_live_after_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || purge_r)
                   rx_live |=> init_recorded && state_r inside {DL_INIT2, DL_ACTIVE});

  a_tlp_after_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || purge_r)
                   rx_tlp |-> init_recorded && state_r inside {DL_INIT2, DL_ACTIVE});

  a_no_tlp_before_init2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tlp_enable |-> state_r inside {DL_INIT2, DL_ACTIVE});

  a_open_after_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rx_open |-> init_sent || state_r inside {DL_INIT2, DL_ACTIVE});

endmodule
