// Configuration space and local port

module kus_cfg
  import kus_pkg::*;
  import kus_cfg_pkg::*;
#(
    parameter bit KUS_EN_ACS = 1'b1,
    parameter bit KUS_EN_ASPM_L1 = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // local sink
    input  logic                                 i_loc_valid,
    input  beat_t                                i_loc_beat,
    output logic         [             2:0]      o_loc_ret,
    // UR requests drained from egress FIFOs, one channel per stack
    input  logic         [             2:0]      i_ur_valid,
    input  port_t        [             2:0]      i_ur_port,
    input  tlp_hdr_t     [             2:0]      i_ur_hdr,
    output logic         [             2:0]      o_ur_ready,
    // local source
    output logic                                 o_ldec_valid,
    output rt_dec_t                              o_ldec,
    input  logic                                 i_ldec_ready,
    input  logic                                 i_lhdr_rd_en,
    input  hid_t                                 i_lhdr_rd_hid,
    output hdr_entry_t                           o_lhdr_rd_data,
    input  logic                                 i_lfree_valid,
    input  hid_t                                 i_lfree_hid,
    // routing state
    output rt_snapshot_t                         o_snapshot,
    input  bif_e         [             2:0]      i_bif_mode,
    input  logic         [             2:0]      i_stack_busy,
    input  logic         [             2:0]      i_stack_rst_n,
    input  logic                                 i_acs_global_en,
    input  logic                                 i_scaled_fc_en,
    // links and slots
    input  logic         [   NUM_PORTS-1:0]      i_dl_up,
    input  logic         [   NUM_PORTS-1:0][1:0] i_dl_feature,
    input  logic         [   NUM_PORTS-1:0][2:0] i_pl_speed,
    input  logic         [   NUM_PORTS-1:0][4:0] i_pl_width,
    input  logic         [   NUM_PORTS-1:0]      i_pl_linkup,
    input  logic         [   NUM_PORTS-1:0]      i_pl_recovered,
    output link_ctl_t    [   NUM_PORTS-1:0]      o_link_ctl,
    output slot_ctl_t    [NUM_DS_PORTS-1:0]      o_slot_ctl,
    input  slot_sts_t    [NUM_DS_PORTS-1:0]      i_slot_sts,
    input  dl_ev_t       [   NUM_PORTS-1:0]      i_dl_ev,
    input  tl_ev_t       [   NUM_PORTS-1:0]      i_tl_ev,
    input  logic         [NUM_DS_PORTS-1:0]      i_surprise_down,
    output logic         [NUM_DS_PORTS-1:0]      o_sec_bus_reset,
    // PM_Active_State_Nak to send to a port, and one received from a port
    input  logic         [   NUM_PORTS-1:0]      i_as_nak_send,
    output logic         [   NUM_PORTS-1:0]      o_as_nak_rcvd
);

  // Bridge interconnect
  logic         [   NUM_PORTS-1:0]       present;
  logic         [   NUM_PORTS-1:0][ 5:0] max_width;
  logic         [   NUM_PORTS-1:0]       bridge_rst_n_r;
  bridge_rt_t   [   NUM_PORTS-1:0]       bridge_rt;
  logic         [   NUM_PORTS-1:0]       bridge_sbr;
  logic         [   NUM_PORTS-1:0]       bridge_msi_req;
  logic         [   NUM_PORTS-1:0][63:0] bridge_msi_addr;
  logic         [   NUM_PORTS-1:0][15:0] bridge_msi_data;
  logic         [   NUM_PORTS-1:0]       bridge_spl_req;
  logic         [   NUM_PORTS-1:0][ 9:0] bridge_spl;
  logic         [   NUM_PORTS-1:0][ 2:0] bridge_err_req;
  logic         [   NUM_PORTS-1:0][31:0] bridge_rd_data;
  slot_ctl_t    [   NUM_PORTS-1:0]       bridge_slot_ctl;
  slot_sts_t    [   NUM_PORTS-1:0]       bridge_slot_sts;
  err_ev_t      [   NUM_PORTS-1:0]       err_ev;
  logic         [   NUM_PORTS-1:0]       surprise_down;
  bdf_t         [   NUM_PORTS-1:0]       bridge_id;
  rt_snapshot_t                          snapshot_r;
  logic         [             7:0]       cap_bus_r;
  logic         [             4:0]       cap_dev_r;

  // Executor interconnect
  logic                                  req_valid;
  loc_req_t                              req;
  logic                                  req_pop;
  logic                                  gen_valid;
  gen_req_t                              gen;
  logic                                  gen_take;
  logic         [   NUM_PORTS-1:0]       rd_en;
  logic         [   NUM_PORTS-1:0]       wr_en;
  reg_addr_t                             addr;
  logic         [             3:0]       be;
  logic         [            31:0]       wdata;
  logic                                  capture_id;
  bdf_t                                  captured_id;
  logic                                  spl_capture;
  logic         [             9:0]       spl_captured;
  logic                                  pme_turn_off;
  logic                                  pme_ack;
  port_t                                 pme_ack_port;
  logic         [   NUM_PORTS-1:0]       sys_err_rcvd;
  logic         [   NUM_PORTS-1:0]       local_ur;
  logic                                  alloc;
  logic                                  alloc_ok;
  hid_t                                  alloc_hid;
  logic                                  buf_wr_en;
  hid_t                                  buf_wr_hid;
  tlp_hdr_t                              buf_wr_hdr;
  logic         [            31:0]       buf_wr_data;
  rt_dec_t                               buf_wr_dec;
  logic                                  buf_drop_valid;
  hid_t                                  buf_drop_hid;
  logic         [NUM_DS_PORTS-1:0]       can_send;

  // Find the ports that the bifurcation modes leave in place
  assign present[0]   = 1'b1;
  assign max_width[0] = 6'd16;
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_present
    localparam int STACK = (p - 1) / STACK_SLOTS + 1;
    localparam int SLOT = (p - 1) % STACK_SLOTS;
    always_comb begin
      case (i_bif_mode[STACK])
        BIF_X16: begin
          present[p]   = (SLOT == 0);
          max_width[p] = 6'd16;
        end
        BIF_X8: begin
          present[p]   = (SLOT == 0) || (SLOT == 2);
          max_width[p] = 6'd8;
        end
        default: begin
          present[p]   = 1'b1;
          max_width[p] = 6'd4;
        end
      endcase
    end
  end

  // Hold absent bridges, downstream bridges under bridge 0's Secondary Bus Reset, and the bridges
  // of a stack in reset, in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bridge_rst_n_r <= '0;
    end else begin
      bridge_rst_n_r[0] <= 1'b1;
      for (int p = 1; p < NUM_PORTS; p++) begin
        bridge_rst_n_r[p] <= present[p] && !bridge_sbr[0] &&
            i_stack_rst_n[(p-1)/STACK_SLOTS+1];
      end
    end
  end

  // Sort events into error classes
  assign surprise_down[0] = 1'b0;
  assign surprise_down[NUM_PORTS-1:1] = i_surprise_down;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_err
    assign err_ev[p].cor = i_dl_ev[p].bad_tlp || i_dl_ev[p].bad_dllp
        || i_dl_ev[p].replay_timeout || i_dl_ev[p].replay_rollover;
    assign err_ev[p].fatal = i_dl_ev[p].oor_acknak || i_dl_ev[p].dl_protocol
        || i_tl_ev[p].rx_overflow || i_tl_ev[p].malformed || surprise_down[p];
    assign err_ev[p].nonfatal = i_tl_ev[p].unexpected_cpl || i_tl_ev[p].acs_violation;
    assign err_ev[p].ur = i_tl_ev[p].ur || local_ur[p];
  end

  // Bridge IDs
  assign bridge_id[0] = {cap_bus_r, cap_dev_r, 3'b000};
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_id
    assign bridge_id[p] = {snapshot_r[0].sec_bus, 5'(p - 1), 3'b000};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_bus_r <= '0;
      cap_dev_r <= '0;
    end else if (capture_id) begin
      cap_bus_r <= captured_id[15:8];
      cap_dev_r <= captured_id[7:3];
    end
  end

  // Bridges
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bridge
    kus_cfg_bridge #(
        .PORT          (p),
        .KUS_EN_ACS    (KUS_EN_ACS),
        .KUS_EN_ASPM_L1(KUS_EN_ASPM_L1)
    ) u_bridge (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n && bridge_rst_n_r[p]),
        .i_rd_en        (rd_en[p]),
        .i_wr_en        (wr_en[p]),
        .i_addr         (addr),
        .i_be           (be),
        .i_wdata        (wdata),
        .o_rd_data      (bridge_rd_data[p]),
        .i_max_width    (max_width[p]),
        .i_acs_en       (i_acs_global_en),
        .i_scaled_fc_en (i_scaled_fc_en),
        .i_pl_speed     (i_pl_speed[p]),
        .i_pl_width     (i_pl_width[p]),
        .i_pl_linkup    (i_pl_linkup[p]),
        .i_pl_recovered (i_pl_recovered[p]),
        .i_dl_up        (i_dl_up[p]),
        .i_dl_feature   (i_dl_feature[p]),
        .i_slot_sts     (bridge_slot_sts[p]),
        .i_err_ev       (err_ev[p]),
        .i_target_abort (i_tl_ev[p].acs_violation),
        .i_sys_err_rcvd (sys_err_rcvd[p] || i_tl_ev[p].sys_err_msg),
        .i_spl_capture  (spl_capture),
        .i_spl_captured (spl_captured),
        .i_bm0          (bridge_rt[0].bus_master),
        .i_serr0        (bridge_rt[0].serr_en),
        .o_rt           (bridge_rt[p]),
        .o_link_ctl     (o_link_ctl[p]),
        .o_slot_ctl     (bridge_slot_ctl[p]),
        .o_sec_bus_reset(bridge_sbr[p]),
        .o_msi_req      (bridge_msi_req[p]),
        .o_msi_addr     (bridge_msi_addr[p]),
        .o_msi_data     (bridge_msi_data[p]),
        .o_spl_req      (bridge_spl_req[p]),
        .o_spl          (bridge_spl[p]),
        .o_err_req      (bridge_err_req[p])
    );
  end

  assign bridge_slot_sts[0] = '0;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_slot
    assign bridge_slot_sts[p]   = i_slot_sts[p-1];
    assign o_slot_ctl[p-1]      = bridge_slot_ctl[p];
    assign o_sec_bus_reset[p-1] = bridge_sbr[p] || bridge_sbr[0];
    assign can_send[p-1]        = present[p] && i_dl_up[p] && !i_stack_busy[(p-1)/STACK_SLOTS+1];
  end

  // Export the routing state one cycle after each change
  // A bridge held in reset by bridge 0's Secondary Bus Reset stays present with its reset values,
  // so configuration reads of it see those values and routing finds its windows closed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        snapshot_r[p]         <= bridge_rt[p];
        snapshot_r[p].present <= present[p];
      end
      snapshot_r[0].pri_bus <= cap_bus_r;
    end
  end

  assign o_snapshot = snapshot_r;

  // Local sink
  kus_cfg_sink u_sink (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_loc_valid(i_loc_valid),
      .i_loc_beat (i_loc_beat),
      .o_loc_ret  (o_loc_ret),
      .o_req_valid(req_valid),
      .o_req      (req),
      .i_req_pop  (req_pop)
  );

  // Messages the switch makes
  kus_cfg_msg u_msg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_msi_req     (bridge_msi_req),
      .i_spl_req     (bridge_spl_req),
      .i_err_req     (bridge_err_req),
      .i_nak_req     (i_as_nak_send),
      .i_pme_turn_off(pme_turn_off),
      .i_pme_ack     (pme_ack),
      .i_pme_ack_port(pme_ack_port),
      .i_can_send    (can_send),
      .o_gen_valid   (gen_valid),
      .o_gen         (gen),
      .i_gen_take    (gen_take),
      .i_take_hid    (alloc_hid),
      .i_free_valid  (i_lfree_valid),
      .i_free_hid    (i_lfree_hid)
  );

  // Executor
  kus_cfg_exec u_exec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (req_valid),
      .i_req         (req),
      .o_req_pop     (req_pop),
      .i_ur_valid    (i_ur_valid),
      .i_ur_hdr      (i_ur_hdr),
      .o_ur_ready    (o_ur_ready),
      .i_gen_valid   (gen_valid),
      .i_gen         (gen),
      .o_gen_take    (gen_take),
      .i_snapshot    (snapshot_r),
      .i_bridge_id   (bridge_id),
      .i_msi_addr    (bridge_msi_addr),
      .i_msi_data    (bridge_msi_data),
      .i_spl         (bridge_spl),
      .o_rd_en       (rd_en),
      .o_wr_en       (wr_en),
      .o_addr        (addr),
      .o_be          (be),
      .o_wdata       (wdata),
      .i_rd_data     (bridge_rd_data),
      .o_capture_id  (capture_id),
      .o_captured_id (captured_id),
      .o_spl_capture (spl_capture),
      .o_spl_captured(spl_captured),
      .o_pme_turn_off(pme_turn_off),
      .o_pme_ack     (pme_ack),
      .o_pme_ack_port(pme_ack_port),
      .o_sys_err_rcvd(sys_err_rcvd),
      .o_local_ur    (local_ur),
      .o_as_nak_rcvd (o_as_nak_rcvd),
      .o_alloc       (alloc),
      .i_alloc_ok    (alloc_ok),
      .i_alloc_hid   (alloc_hid),
      .o_wr_en_buf   (buf_wr_en),
      .o_wr_hid      (buf_wr_hid),
      .o_wr_hdr      (buf_wr_hdr),
      .o_wr_data     (buf_wr_data),
      .o_wr_dec      (buf_wr_dec),
      .o_drop_valid  (buf_drop_valid),
      .o_drop_hid    (buf_drop_hid)
  );

  // Local buffer
  kus_cfg_lbuf u_lbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (alloc),
      .o_alloc_ok  (alloc_ok),
      .o_alloc_hid (alloc_hid),
      .i_wr_en     (buf_wr_en),
      .i_wr_hid    (buf_wr_hid),
      .i_wr_hdr    (buf_wr_hdr),
      .i_wr_data   (buf_wr_data),
      .i_wr_dec    (buf_wr_dec),
      .o_ldec_valid(o_ldec_valid),
      .o_ldec      (o_ldec),
      .i_ldec_ready(i_ldec_ready),
      .i_rd_en     (i_lhdr_rd_en),
      .i_rd_hid    (i_lhdr_rd_hid),
      .o_rd_data   (o_lhdr_rd_data),
      .i_free_valid(i_lfree_valid),
      .i_free_hid  (i_lfree_hid),
      .i_drop_valid(buf_drop_valid),
      .i_drop_hid  (buf_drop_hid)
  );

  // The drained requests are answered by Requester ID, so their egress port is not needed
  logic unused;
  assign unused = ^{i_ur_port, bridge_slot_ctl[0], captured_id[2:0]};

  // Assertions
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_present_assert
    a_snapshot_present_in_mode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snapshot[p].present |-> $past(
        present[p]
    ));
  end

  a_loc_ret_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loc_ret <= 3'd5);

endmodule
