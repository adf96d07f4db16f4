// Crossbar source: open TLPs in order, header capture, cell generation, packing and ends

module kus_xbar_src
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int SOURCE = 0,
    parameter bit LOCAL_SRC = 1'b0,
    parameter int OPEN_DEPTH = 2 * XFER_OPEN_MAX,
    parameter int STAGE_DEPTH = XB_STAGE
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_src_up,
    input  logic       [NUM_DESTS-1:0]                    i_sink_up,
    input  logic       [NUM_DESTS-1:0]                    i_fc_valid,
    input  logic       [NUM_DESTS-1:0]                    i_port_down,
    // admissions and burst markers from the scheduler
    input  logic                                          i_push,
    input  xb_adm_t                                       i_push_adm,
    output logic                                          o_room,
    output logic                                          o_hold,
    output logic                                          o_empty,
    output logic                                          o_retry,
    output logic                                          o_retry_now,
    output slot_t                                         o_retry_slot,
    output hid_t                                          o_retry_hid,
    // order of the bursts at each sink
    input  logic       [          3:0]                    i_turn_valid,
    input  logic       [          3:0][              1:0] i_turn_src,
    output logic       [          3:0]                    o_turn_pop,
    // ends, in order, toward the queues and the credit counters
    output logic                                          o_end_valid,
    output xb_end_t                                       o_end,
    output logic                                          o_end_next,
    // beats toward the sinks
    output logic                                          o_beat_valid,
    output logic       [          1:0]                    o_beat_sink,
    output slot_t                                         o_beat_slot,
    output beat_t                                         o_beat,
    // ingress buffer reads
    input  hdr_entry_t                                    i_hdr_rd_data,
    output logic       [          3:0]                    o_cell_rd_en,
    output cell_t      [          3:0]                    o_cell_rd_cell,
    // The local source reads no cells
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [          3:0][     SEG_BITS-1:0] i_cell_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // TLPs still arriving
    input  logic       [          3:0]                    i_rx_busy,
    input  logic       [          3:0][              4:0] i_rx_cells,
    input  cell_t      [          3:0][MAX_TLP_CELLS-1:0] i_rx_cellmap,
    input  logic       [          3:0]                    i_rx_end,
    input  logic       [          3:0]                    i_rx_end_bad,
    input  hid_t       [          3:0]                    i_rx_hid
);

  localparam int D = OPEN_DEPTH;
  localparam int SPACE_W = $clog2(STAGE_DEPTH + 1);
  localparam int DW = $clog2(D);
  localparam int EQ = 6;

  typedef logic [DW-1:0] dix_t;

  // Open TLPs and markers
  xb_adm_t                                    d_adm           [D];
  tlp_hdr_t                                   d_hdr           [D];
  logic     [             31:0]               d_dig           [D];
  logic     [             10:0]               d_len           [D];
  logic     [             10:0]               d_pend          [D];
  logic     [              4:0]               d_ncell         [D];
  cell_t    [MAX_TLP_CELLS-1:0]               d_map           [D];
  logic     [              4:0]               d_arr           [D];
  xb_pos_t                                    d_base          [D];
  logic     [              4:0]               d_gcnt          [D];
  logic     [            D-1:0]               d_hv;
  logic     [            D-1:0]               d_h4;
  logic     [            D-1:0]               d_td;
  logic     [            D-1:0]               d_ctl;
  logic     [            D-1:0]               d_drop;
  logic     [            D-1:0]               d_retry;
  logic     [            D-1:0]               d_cancel;
  logic     [            D-1:0]               d_nore;
  logic     [            D-1:0]               d_lostc;
  logic     [            D-1:0]               d_lostf;
  logic     [            D-1:0]               d_sent;
  logic     [            D-1:0]               d_gdone;
  logic     [            D-1:0]               d_stop;

  dix_t                                       wr_r;
  dix_t                                       bp_r;
  logic     [             DW:0]               cnt_r;
  logic     [             DW:0]               goff_r;
  dix_t                                       gp_r;
  logic     [              4:0]               gi_r;
  segs_t                                      bseg_r;
  xb_pos_t                                    cf_r;
  logic                                       hold_r;
  logic                                       hold_drained_r;
  logic     [              1:0]               hq_v_r;
  dix_t     [              1:0]               hq_ix_r;

  // End queue
  logic     [ $clog2(EQ+1)-1:0]               eq_cnt_r;

  // Staging buffer. The local source has none, and the space never exceeds four in use.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [              2:0]               wr_n;
  logic     [              2:0]               res_n;
  cell_t    [              3:0]               wr_cell;
  logic     [      SPACE_W-1:0]               res_space;
  xb_pos_t                                    st_fr;
  /* verilator lint_on UNUSEDSIGNAL */
  xb_pos_t                                    res_wp_r;
  xb_pos_t                                    st_fr_r;
  logic     [              3:0]               res_tlp;
  logic     [              3:0][         3:0] res_cell;
  logic     [              2:0]               cn_n_r;
  dix_t     [              1:0]               cn_ix_r;
  logic     [              1:0]               cn_hdr_r;
  logic     [              3:0]               cn_tlp_r;
  logic     [              3:0][         3:0] cn_cell_r;
  logic     [              4:0]               win_full;
  logic     [              4:0][SEG_BITS-1:0] win_data;

  // Generator decisions
  logic     [              1:0]               g_adv;
  logic     [              4:0]               gi_nxt;
  logic     [              1:0]               g_touch;
  logic     [              1:0]               g_done;
  logic     [              1:0][         4:0] g_cnt;
  xb_pos_t  [              1:0]               g_base;
  dix_t     [              1:0]               g_ix;

  // Builder decisions
  logic     [              1:0]               b_adv;
  segs_t                                      bseg_nxt;
  xb_pos_t                                    cf_nxt;
  logic                                       b_beat;
  logic     [              3:0]               l_valid;
  logic     [              3:0]               l_next;
  segs_t    [              3:0]               l_seg;
  logic     [              3:0]               l_fill;
  logic     [              3:0]               l_null;
  logic     [              3:0][         2:0] l_ca;
  logic     [              3:0][         2:0] l_cb;
  logic     [              1:0]               e_push;
  xb_end_t  [              1:0]               e_rec;
  logic     [              1:0]               b_sent;
  logic                                       b_retry;
  logic     [            D-1:0]               d_down;
  logic     [            D-1:0]               d_stop_down;
  logic                                       down_x;
  logic                                       down_y;
  logic                                       any_retry;
  logic                                       turn_pop;
  logic     [              1:0]               pop_sink;
  logic     [              1:0]               b_sink;
  slot_t                                      beat_slot;
  logic                                       out_idle;
  logic     [              1:0]               e_pend;
  dix_t                                       xi;
  dix_t                                       yi;

  // Admission written into the table
  logic                                       push;
  xb_adm_t                                    push_adm;
  logic                                       push_end_now;
  logic                                       push_end_before;
  logic                                       push_ct;
  logic                                       push_bad;
  xb_adm_t                                    push_entry;
  logic     [              3:0]               rx_end_r;
  logic     [              3:0]               rx_end_bad_r;
  hid_t     [              3:0]               rx_end_hid_r;
  hid_t     [              3:0]               rx_end_hid2_r;

  // Payload cells of the header entry arriving this cycle, and of the admission from its data
  // credits, so that the cell count is in the table before its header entry arrives
  logic     [              4:0]               cells_in;
  logic     [              4:0]               cells_of_cr;
  assign cells_in = LOCAL_SRC ? 5'd0 : 5'((9'(i_hdr_rd_data.pay_dw) + 9'd7) >> 3);
  assign cells_of_cr = LOCAL_SRC ? 5'd0 : 5'((9'(push_adm.data_cr) + 9'd1) >> 1);

  function automatic port_t src_port_of(slot_t slot);
    if (LOCAL_SRC) return port_t'(LOCAL_PORT);
    if (SOURCE == 0) return port_t'(0);
    return port_t'(4 * SOURCE - 3) + port_t'(slot);
  endfunction

  assign xi = bp_r;
  assign yi = bp_r + 1'b1;

  // Keep the end reports of the last cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_end_r      <= '0;
      rx_end_bad_r  <= '0;
      rx_end_hid_r  <= '0;
      rx_end_hid2_r <= '0;
    end else begin
      rx_end_r      <= i_rx_end;
      rx_end_bad_r  <= i_rx_end_bad;
      rx_end_hid_r  <= i_rx_hid;
      rx_end_hid2_r <= rx_end_hid_r;
    end
  end

  // The scheduler can admit a TLP in the cycle its last cell arrives, without looking at the late
  // end reports. The TLP is written into the table as fully arrived, and dropped if it ended bad.
  // An end belongs to the TLP shown on its slot a cycle earlier, so an end of this cycle is
  // matched against last cycle's TLP and an end of last cycle against the TLP before that. The
  // scheduler admits on last cycle's view of the slot, so a cut-through TLP can also end in the
  // cycle of its admission, when the slot already shows other cells.
  assign push_end_now = !LOCAL_SRC && i_rx_end[push_adm.slot] &&
      (rx_end_hid_r[push_adm.slot] == push_adm.hid);
  assign push_end_before = !LOCAL_SRC && rx_end_r[push_adm.slot] &&
      (rx_end_hid2_r[push_adm.slot] == push_adm.hid);
  assign push_ct = push_adm.ct && !push_end_before && !push_end_now;
  assign push_bad = (push_end_now && i_rx_end_bad[push_adm.slot]) ||
      (push_end_before && rx_end_bad_r[push_adm.slot]);

  always_comb begin
    push_entry    = push_adm;
    push_entry.ct = push_ct;
  end

  assign push     = i_push;
  assign push_adm = i_push_adm;

  // Staging buffer and payload reads
  if (!LOCAL_SRC) begin : g_stage
    kus_xbar_stage #(
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_wr_n        (wr_n),
        .i_wr_cell     (wr_cell),
        .o_fr          (st_fr),
        .i_cf          (cf_r),
        .o_win_full    (win_full),
        .o_win_data    (win_data),
        .o_cell_rd_en  (o_cell_rd_en),
        .o_cell_rd_cell(o_cell_rd_cell),
        .i_cell_rd_data(i_cell_rd_data)
    );
  end else begin : g_no_stage
    assign st_fr          = '0;
    assign win_full       = '0;
    assign win_data       = '0;
    assign o_cell_rd_en   = '0;
    assign o_cell_rd_cell = '0;
  end

  // Reserve staging positions for the cells of the open TLPs, from two TLPs a cycle at most
  assign d_stop = d_drop | d_retry | d_cancel;
  assign res_space = SPACE_W'(STAGE_DEPTH) - SPACE_W'(res_wp_r - st_fr_r);

  kus_xbar_gen #(
      .LOCAL_SRC  (LOCAL_SRC),
      .D          (D),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_gen (
      .i_space    (res_space),
      .i_wp       (res_wp_r),
      .i_gp       (gp_r),
      .i_offset   (goff_r),
      .i_count    (cnt_r),
      .i_from     (gi_r),
      .i_adm      (d_adm),
      .i_gdone    (d_gdone),
      .i_stop     (d_stop),
      .i_ctl      (d_ctl),
      .i_arr      (d_arr),
      .i_ncell    (d_ncell),
      .i_base     (d_base),
      .o_wr_n     (res_n),
      .o_lane_tlp (res_tlp),
      .o_lane_cell(res_cell),
      .o_adv      (g_adv),
      .o_from_nxt (gi_nxt),
      .o_touch    (g_touch),
      .o_done     (g_done),
      .o_cnt      (g_cnt),
      .o_base     (g_base),
      .o_ix       (g_ix)
  );

  // Keep the reservations of this cycle. Their cell numbers are read in the next cycle, from the
  // header entry arriving then or from the table. The free pointer of the staging buffer is taken
  // a cycle late, which only delays the reuse of a freed position.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_wp_r <= '0;
      st_fr_r  <= '0;
      cn_n_r   <= '0;
    end else begin
      res_wp_r <= res_wp_r + xb_pos_t'(res_n);
      st_fr_r  <= st_fr;
      cn_n_r   <= res_n;
    end
  end

  always_ff @(posedge i_clk) begin
    cn_ix_r   <= g_ix;
    cn_tlp_r  <= res_tlp;
    cn_cell_r <= res_cell;
    for (int t = 0; t < 2; t++) begin
      cn_hdr_r[t] <= hq_v_r[0] && (hq_ix_r[0] == g_ix[t]) && !d_adm[g_ix[t]].ct;
    end
  end

  // Read the cell numbers of last cycle's reservations
  always_comb begin
    cell_t [1:0][MAX_TLP_CELLS-1:0] map;
    for (int t = 0; t < 2; t++) begin
      map[t] = cn_hdr_r[t] ? i_hdr_rd_data.cells : d_map[cn_ix_r[t]];
    end
    for (int k = 0; k < 4; k++) begin
      wr_cell[k] = map[cn_tlp_r[k]][cn_cell_r[k]];
    end
    wr_n = cn_n_r;
  end

  // Register per open TLP whether its port is down. The free entry takes the port of the
  // admission that may be written into it, so that a TLP is judged from its first cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_down <= '0;
    end else begin
      for (int e = 0; e < D; e++) begin
        if ((dix_t'(e) == wr_r) && (cnt_r != (DW + 1)'(D))) begin
          d_down[e] <= i_port_down[push_adm.port];
        end else begin
          d_down[e] <= i_port_down[d_adm[e].port];
        end
      end
    end
  end

  // A TLP toward a port that is shown down and whose frame is not yet packed in full ends in retry,
  // so that the queues, which flush the port, discard it or answer it with UR. Its last beat
  // would go to an egress FIFO that drops it. The younger TLPs are cancelled as in a retry.
  always_comb begin
    for (int e = 0; e < D; e++) begin
      d_stop_down[e] = d_down[e] && !d_adm[e].marker && !d_drop[e];
    end
    down_x = (cnt_r != '0) && d_stop_down[xi] && !d_retry[xi] && !d_cancel[xi];
    down_y = d_stop_down[yi];
    any_retry = b_retry || down_x;
  end

  // Pack the next beat
  kus_xbar_build #(
      .SOURCE(SOURCE),
      .D     (D),
      .EQ    (EQ)
  ) u_build (
      .i_count      (cnt_r),
      .i_seg        (bseg_r),
      .i_cf         (cf_r),
      .i_adm        ({d_adm[yi], d_adm[xi]}),
      .i_hv         ({d_hv[yi], d_hv[xi]}),
      .i_cancel     ({d_cancel[yi], d_cancel[xi]}),
      .i_drop       ({d_drop[yi], d_drop[xi]}),
      .i_retry      ({d_retry[yi] || down_y, d_retry[xi] || d_stop_down[xi]}),
      .i_sent       (d_sent[xi]),
      .i_gdone      ({d_gdone[yi], d_gdone[xi]}),
      .i_nore       (d_nore[xi]),
      .i_lostc      (d_lostc[xi]),
      .i_lostf      (d_lostf[xi]),
      .i_ctl        ({d_ctl[yi], d_ctl[xi]}),
      .i_ncell      ({d_ncell[yi], d_ncell[xi]}),
      .i_arr        ({d_arr[yi], d_arr[xi]}),
      .i_gcnt       (d_gcnt[xi]),
      .i_base       (d_base[xi]),
      .i_win_full   (win_full),
      .i_end_count  (eq_cnt_r),
      .i_end_pending(e_pend),
      .i_turn_valid (i_turn_valid),
      .i_turn_src   (i_turn_src),
      .o_adv        (b_adv),
      .o_seg_nxt    (bseg_nxt),
      .o_cf_nxt     (cf_nxt),
      .o_beat       (b_beat),
      .o_lane_valid (l_valid),
      .o_lane_next  (l_next),
      .o_lane_seg   (l_seg),
      .o_lane_fill  (l_fill),
      .o_lane_null  (l_null),
      .o_lane_ca    (l_ca),
      .o_lane_cb    (l_cb),
      .o_end_push   (e_push),
      .o_end        (e_rec),
      .o_sent       (b_sent),
      .o_retry      (b_retry),
      .o_turn_pop   (turn_pop),
      .o_pop_sink   (pop_sink),
      .o_sink       (b_sink)
  );

  // A marker right behind a TLP that ends now gives the sink away in the same cycle
  logic merge_marker;

  always_comb begin
    merge_marker = (b_adv == 2'd1) && !turn_pop && (cnt_r >= (DW + 1)'(2)) && d_adm[yi].marker &&
        i_turn_valid[d_adm[yi].sink] && (i_turn_src[d_adm[yi].sink] == 2'(SOURCE));
  end

  // Slot of the beat's egress port
  always_comb begin
    beat_slot = (d_adm[xi].port == port_t'(LOCAL_PORT)) ? slot_t'(0) :
        ((d_adm[xi].port == '0) ? slot_t'(0) :
         ((d_adm[xi].port <= port_t'(4)) ? slot_t'(d_adm[xi].port - port_t'(1)) :
          slot_t'(d_adm[xi].port - port_t'(5))));
  end

  // Beat assembly and end queue
  kus_xbar_out #(
      .LOCAL_SRC(LOCAL_SRC),
      .EQ       (EQ)
  ) u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (b_beat),
      .i_sink       (b_sink),
      .i_slot       (beat_slot),
      .i_lane_valid (l_valid),
      .i_lane_next  (l_next),
      .i_lane_seg   (l_seg),
      .i_lane_fill  (l_fill),
      .i_lane_null  (l_null),
      .i_lane_ca    (l_ca),
      .i_lane_cb    (l_cb),
      .i_frame_dw   ({frame_dw_of(yi), frame_dw_of(xi)}),
      .i_hdr        ({d_hdr[yi], d_hdr[xi]}),
      .i_digest     ({d_dig[yi], d_dig[xi]}),
      .i_h4         ({d_h4[yi], d_h4[xi]}),
      .i_td         ({d_td[yi], d_td[xi]}),
      .i_pay_end    ({d_pend[yi], d_pend[xi]}),
      .i_len        ({d_len[yi], d_len[xi]}),
      .i_segs       ({d_adm[yi].segs, d_adm[xi].segs}),
      .i_win        (win_data),
      .i_end_push   (e_push),
      .i_end        (e_rec),
      .o_end_valid  (o_end_valid),
      .o_end        (o_end),
      .o_end_next   (o_end_next),
      .o_end_count  (eq_cnt_r),
      .o_end_pending(e_pend),
      .o_idle       (out_idle),
      .o_beat_valid (o_beat_valid),
      .o_beat_sink  (o_beat_sink),
      .o_beat_slot  (o_beat_slot),
      .o_beat       (o_beat)
  );

  function automatic logic [31:0] frame_dw_of(dix_t e);
    int_frame_dw_t f;
    f          = '0;
    f.len_dw   = d_len[e];
    f.disp     = d_adm[e].disp;
    f.src_port = src_port_of(d_adm[e].slot);
    return f;
  endfunction

  // Match the arrivals of the open cut-through TLPs. The slot shows a TLP's cells only while it
  // is busy with it, and its end one cycle after it was last shown.
  logic [D-1:0] rx_seen;
  logic [D-1:0] rx_done;

  always_comb begin
    for (int e = 0; e < D; e++) begin
      rx_seen[e] = 1'b0;
      rx_done[e] = 1'b0;
      for (int s = 0; s < 4; s++) begin
        if (d_adm[e].slot == slot_t'(s)) begin
          rx_seen[e] = i_rx_busy[s] && (i_rx_hid[s] == d_adm[e].hid);
          rx_done[e] = i_rx_end[s] && (rx_end_hid_r[s] == d_adm[e].hid);
        end
      end
      rx_seen[e] = rx_seen[e] && d_ctl[e] && !LOCAL_SRC;
      rx_done[e] = rx_done[e] && d_ctl[e] && !LOCAL_SRC;
    end
  end

  // Keep the control state of the open TLPs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r           <= '0;
      bp_r           <= '0;
      cnt_r          <= '0;
      goff_r         <= '0;
      gp_r           <= '0;
      gi_r           <= '0;
      bseg_r         <= '0;
      cf_r           <= '0;
      hold_r         <= 1'b0;
      hold_drained_r <= 1'b0;
      hq_v_r         <= '0;
      hq_ix_r        <= '0;
      d_hv           <= '0;
      d_ctl          <= '0;
      d_drop         <= '0;
      d_retry        <= '0;
      d_cancel       <= '0;
      d_nore         <= '0;
      d_lostc        <= '0;
      d_lostf        <= '0;
      d_sent         <= '0;
      d_gdone        <= '0;
    end else begin
      logic [DW:0] goff;
      hq_v_r  <= {hq_v_r[0], push && !push_adm.marker};
      hq_ix_r <= {hq_ix_r[0], wr_r};

      // Mark the TLPs whose cells are all generated
      for (int t = 0; t < 2; t++) begin
        if (g_touch[t] && g_done[t]) d_gdone[g_ix[t]] <= 1'b1;
      end
      gi_r <= gi_nxt;
      goff = goff_r + (DW + 1)'(g_adv);
      gp_r <= gp_r + dix_t'(g_adv);
      if (goff < ((DW + 1)'(b_adv) + (DW + 1)'(merge_marker))) begin
        goff_r <= '0;
        gp_r   <= bp_r + dix_t'(b_adv) + dix_t'(merge_marker);
        gi_r   <= '0;
      end else begin
        goff_r <= goff - (DW + 1)'(b_adv) - (DW + 1)'(merge_marker);
      end

      // Close the TLPs that end, and drop everything while the source is in reset
      for (int e = 0; e < D; e++) begin
        if (rx_done[e]) begin
          d_ctl[e] <= 1'b0;
          if (i_rx_end_bad[d_adm[e].slot]) d_drop[e] <= 1'b1;
        end
        if (!i_src_up) begin
          d_drop[e] <= 1'b1;
          d_nore[e] <= 1'b1;
          d_ctl[e]  <= 1'b0;
        end
        if (!i_sink_up[d_adm[e].port]) d_lostf[e] <= 1'b1;
        if (!i_fc_valid[d_adm[e].port]) d_lostc[e] <= 1'b1;
      end

      // Take the header entry two cycles after the admission
      if (hq_v_r[1]) begin
        d_hv[hq_ix_r[1]] <= 1'b1;
        if (d_ncell[hq_ix_r[1]] == '0) d_gdone[hq_ix_r[1]] <= 1'b1;
      end

      // Builder progress
      if (b_sent[0]) d_sent[xi] <= 1'b1;
      if (b_sent[1]) d_sent[yi] <= 1'b1;
      if (any_retry) begin
        d_retry[xi] <= 1'b1;
        for (int e = 0; e < D; e++) begin
          if (dix_t'(e) != xi) d_cancel[e] <= 1'b1;
        end
        hold_r <= 1'b1;
      end else if (hold_drained_r && !push && (cnt_r == '0) && (eq_cnt_r == '0) &&
                   (e_pend == '0)) begin
        hold_r <= 1'b0;
      end
      hold_drained_r <= hold_r && !push && (cnt_r == '0) && (eq_cnt_r == '0) && (e_pend == '0);
      bseg_r <= bseg_nxt;
      cf_r <= cf_nxt;
      bp_r <= bp_r + dix_t'(b_adv) + dix_t'(merge_marker);

      // Take a new TLP or marker
      if (push) begin
        d_hv[wr_r]     <= 1'b0;
        d_ctl[wr_r]    <= !LOCAL_SRC && push_ct && !push_end_now && i_src_up;
        d_drop[wr_r]   <= push_bad || !i_src_up;
        d_retry[wr_r]  <= 1'b0;
        d_cancel[wr_r] <= any_retry || hold_r;
        d_nore[wr_r]   <= !i_src_up;
        d_lostc[wr_r]  <= !i_fc_valid[push_adm.port];
        d_lostf[wr_r]  <= !i_sink_up[push_adm.port];
        d_sent[wr_r]   <= 1'b0;
        d_gdone[wr_r]  <= 1'b0;
        wr_r           <= wr_r + 1'b1;
      end
      cnt_r <= cnt_r + (DW + 1)'(push) - (DW + 1)'(b_adv) - (DW + 1)'(merge_marker);
    end
  end

  // Keep the contents of the open TLPs. They need no reset, because an entry is read only once
  // its admission has written it.
  always_ff @(posedge i_clk) begin
    // Record the generator's progress
    for (int t = 0; t < 2; t++) begin
      if (g_touch[t]) begin
        d_base[g_ix[t]] <= g_base[t];
        d_gcnt[g_ix[t]] <= g_cnt[t];
      end
    end

    // Count the cells of the admission
    if (push) begin
      d_ncell[wr_r] <= cells_of_cr;
    end

    // Capture the header entry two cycles after the admission
    if (hq_v_r[1]) begin
      tlp_hdr_t hdr;
      hdr = i_hdr_rd_data.hdr;
      if (d_adm[hq_ix_r[1]].t0_convert && (hdr_type(hdr) == TYPE_CFG1)) begin
        hdr[4:0] = TYPE_CFG0;
      end
      d_hdr[hq_ix_r[1]] <= hdr;
      d_dig[hq_ix_r[1]] <= i_hdr_rd_data.digest;
      d_h4[hq_ix_r[1]] <= hdr_is_4dw(hdr);
      d_td[hq_ix_r[1]] <= hdr_td(hdr) && !LOCAL_SRC;
      d_pend[hq_ix_r[1]] <= 11'd1 + 11'(hdr_dws(hdr)) + 11'(i_hdr_rd_data.pay_dw);
      d_len[hq_ix_r[1]] <= 11'd1 + 11'(hdr_dws(
          hdr
      )) + 11'(i_hdr_rd_data.pay_dw) + 11'(hdr_td(
          hdr
      ) && !LOCAL_SRC) + 11'd1;
      if (d_ncell[hq_ix_r[1]] == '0) d_gcnt[hq_ix_r[1]] <= '0;
    end

    // Take a new TLP or marker
    if (push) begin
      d_adm[wr_r]  <= push_entry;
      d_gcnt[wr_r] <= '0;
    end

    // Load the cell maps. The free entry takes the arriving TLP of the burst's slot in every
    // cycle, so that the late admission does not gate these wide writes, and a TLP admitted whole
    // takes its map from its header entry. The local source has no arrivals and loads zero
    // cells. The arrival match comes late from the inputs, so it selects last.
    for (int e = 0; e < D; e++) begin
      logic load_free;
      logic load_hdr;
      load_free = (dix_t'(e) == wr_r) && (cnt_r != (DW + 1)'(D));
      load_hdr  = hq_v_r[1] && (dix_t'(e) == hq_ix_r[1]) && !d_adm[e].ct;
      if (rx_seen[e] && !load_free && !load_hdr) begin
        d_map[e] <= i_rx_cellmap[d_adm[e].slot];
      end else if (load_free && !LOCAL_SRC) begin
        d_map[e] <= i_rx_cellmap[push_adm.slot];
      end else if (load_hdr) begin
        d_map[e] <= i_hdr_rd_data.cells;
      end
      if (rx_seen[e] && !load_free) begin
        d_arr[e] <= i_rx_cells[d_adm[e].slot];
      end else if (load_free) begin
        d_arr[e] <= i_rx_cells[push_adm.slot];
      end
    end
  end

  always_comb begin
    o_turn_pop = '0;
    o_turn_pop[pop_sink] = turn_pop;
    if (merge_marker) o_turn_pop[d_adm[yi].sink] = 1'b1;
  end

  // Take admissions while the table has room. The scheduler keeps the open TLPs within the
  // queues' limit.
  assign o_room       = (cnt_r <= (DW + 1)'(D - 3)) && !hold_r;
  assign o_hold = hold_r;
  assign o_retry_now = any_retry;
  assign o_empty = (cnt_r == '0) && (eq_cnt_r == '0) && (e_pend == '0) && out_idle;

  // Tell the scheduler of a retry one cycle later, while the hold already stops admissions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_retry      <= 1'b0;
      o_retry_slot <= '0;
      o_retry_hid  <= '0;
    end else begin
      o_retry      <= any_retry;
      o_retry_slot <= d_adm[xi].slot;
      o_retry_hid  <= d_adm[xi].hid;
    end
  end

  // Assertions
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (cnt_r < (DW + 1)'(D)));

  a_generator_behind_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) goff_r <= cnt_r);

  a_generator_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gp_r == (bp_r + dix_t'(goff_r)));

  a_frame_length_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hq_v_r[1] && i_src_up) |-> (((11'd1 + 11'(hdr_dws(
      i_hdr_rd_data.hdr
  )) + 11'(i_hdr_rd_data.pay_dw) + 11'(hdr_td(
      i_hdr_rd_data.hdr
  ) && !LOCAL_SRC) + 11'd1 + 11'd7) >> 3) == 11'(d_adm[hq_ix_r[1]].segs)));

  a_cells_match_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hq_v_r[1] && i_src_up) |-> (cells_in == d_ncell[hq_ix_r[1]]));

  a_beat_holds_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_beat |-> (i_turn_valid[b_sink] && (i_turn_src[b_sink] == 2'(SOURCE))));

  // Count the TLPs that hold an open transfer of the queues: started, not cancelled, in the
  // table or with a report still to leave
  localparam int OPEN_W = $clog2(D + EQ + 3);

  logic [OPEN_W-1:0] report_cnt_r;
  logic [OPEN_W-1:0] open_tlps;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_cnt_r <= '0;
    end else begin
      report_cnt_r <= report_cnt_r + OPEN_W'(e_push[0] && e_rec[0].report) +
          OPEN_W'(e_push[1] && e_rec[1].report) - OPEN_W'(o_end_valid && o_end.report);
    end
  end

  always_comb begin
    dix_t offset;
    open_tlps = report_cnt_r;
    for (int e = 0; e < D; e++) begin
      offset = dix_t'(e) - bp_r;
      if (((DW + 1)'(offset) < cnt_r) && !d_adm[e].marker && !d_nore[e] && !d_cancel[e]) begin
        open_tlps = open_tlps + 1'b1;
      end
    end
  end

  a_open_within_queue_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_tlps <= OPEN_W'(XFER_OPEN_MAX));

  if (LOCAL_SRC) begin : g_local_checks
    a_local_reads_no_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_rd_en == '0);
  end

endmodule
