// Head eligibility and posted ordering of kus_voq

module kus_voq_elig
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_QUEUES = 120,
    parameter int CNT_W = 11,
    localparam int NUM_PATHS = NUM_QUEUES / NUM_CLS,
    localparam int PATH_W = $clog2(NUM_PATHS),
    localparam int Q_W = $clog2(NUM_QUEUES)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // queue registers
    input  logic            [     CNT_W-1:0]             i_count            [NUM_QUEUES],
    // Only the fields that the crossbar and the ordering read are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  voq_node_t                                    i_hinfo            [NUM_QUEUES],
    input  voq_node_t                                    i_sinfo            [NUM_QUEUES],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [NUM_QUEUES-1:0]             i_hld,
    input  logic            [NUM_QUEUES-1:0]             i_sld,
    input  logic            [NUM_QUEUES-1:0]             i_popped,
    input  logic            [NUM_QUEUES-1:0]             i_changed,
    // oldest open posted entry of each path
    input  logic            [ NUM_PATHS-1:0]             i_open_posted_valid,
    input  voq_seq_t        [ NUM_PATHS-1:0]             i_open_posted_seq,
    // queue events, and the stamp of an entry pushed back in front
    input  voq_qevent_t                                  i_event,
    input  voq_seq_t                                     i_pushf_seq,
    // append: the stamp of the appended entry, the posted entry that the ID table counts, and
    // the posted numbers and ID table lookup of every path
    input  voq_seq_t                                     i_app_seq,
    input  logic                                         i_track,
    input  logic            [ NUM_PATHS-1:0]             i_track_sel,
    input  logic            [          15:0]             i_track_id,
    output voq_seq_t        [ NUM_PATHS-1:0]             o_path_seq,
    output logic            [ NUM_PATHS-1:0]             o_untracked,
    // posted entries leaving, from the crossbar end and from the walk or unlink
    input  logic            [           1:0]             i_rel_valid,
    input  logic            [           1:0][PATH_W-1:0] i_rel_path,
    input  logic            [           1:0][      15:0] i_rel_id,
    input  logic            [           1:0]             i_rel_untracked,
    // crossbar start, and the started entry with its stamp
    input  logic                                         i_start,
    input  logic            [       Q_W-1:0]             i_start_q,
    output voq_node_t                                    o_start_info,
    // heads and next entries toward the crossbar
    input  logic            [NUM_QUEUES-1:0]             i_presentable,
    input  logic            [           1:0]             i_group_bad,
    input  logic                                         i_hide,
    output voq_head_valid_t                              o_head_valid,
    output voq_heads_t                                   o_head,
    output voq_head_valid_t                              o_next_valid,
    output voq_heads_t                                   o_next
);

  typedef logic [Q_W-1:0] qidx_t;

  logic     [NUM_QUEUES-1:0]       sld_last_r;
  logic     [NUM_QUEUES-1:0]       okh_r;
  logic     [NUM_QUEUES-1:0]       oks_r;
  logic     [NUM_QUEUES-1:0]       okh_nxt;
  logic     [NUM_QUEUES-1:0]       oks_nxt;
  logic     [ NUM_PATHS-1:0]       path_clear_r;

  logic     [ NUM_PATHS-1:0]       oldest_valid;
  logic     [ NUM_PATHS-1:0]       oldest_known;
  voq_seq_t [ NUM_PATHS-1:0]       oldest_seq;
  voq_seq_t [ NUM_PATHS-1:0]       np_stamp;
  logic     [ NUM_PATHS-1:0]       np_ido;
  logic     [ NUM_PATHS-1:0][15:0] np_id;
  voq_seq_t [ NUM_PATHS-1:0]       cpl_stamp;
  logic     [ NUM_PATHS-1:0]       cpl_ro;
  logic     [ NUM_PATHS-1:0]       cpl_ido;
  logic     [ NUM_PATHS-1:0][15:0] cpl_id;
  voq_seq_t [ NUM_PATHS-1:0]       np2_stamp;
  logic     [ NUM_PATHS-1:0]       np2_ido;
  logic     [ NUM_PATHS-1:0][15:0] np2_id;
  voq_seq_t [ NUM_PATHS-1:0]       cpl2_stamp;
  logic     [ NUM_PATHS-1:0]       cpl2_ro;
  logic     [ NUM_PATHS-1:0]       cpl2_ido;
  logic     [ NUM_PATHS-1:0][15:0] cpl2_id;
  logic     [ NUM_PATHS-1:0]       np_ok;
  logic     [ NUM_PATHS-1:0]       cpl_ok;
  logic     [ NUM_PATHS-1:0]       np2_ok;
  logic     [ NUM_PATHS-1:0]       cpl2_ok;
  logic     [ NUM_PATHS-1:0][ 1:0] head_clear;
  logic     [ NUM_PATHS-1:0][ 1:0] second_clear;
  voq_seq_t [ NUM_PATHS-1:0]       path_seq;
  logic     [NUM_QUEUES-1:0]       head_shown;
  logic     [NUM_QUEUES-1:0]       next_shown;

  // Oldest posted entry of each path and the ordering fields of the heads and second entries
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      qidx_t qp;
      qidx_t qn;
      qidx_t qc;
      qp = qidx_t'(p * NUM_CLS) + qidx_t'(CLS_P);
      qn = qidx_t'(p * NUM_CLS) + qidx_t'(CLS_NP);
      qc = qidx_t'(p * NUM_CLS) + qidx_t'(CLS_CPL);
      if (i_open_posted_valid[p]) begin
        oldest_valid[p] = 1'b1;
        oldest_known[p] = 1'b1;
        oldest_seq[p]   = i_open_posted_seq[p];
      end else begin
        oldest_valid[p] = (i_count[qp] != '0);
        oldest_known[p] = i_hld[qp];
        oldest_seq[p]   = i_hinfo[qp].seq;
      end
      np_stamp[p]   = i_hinfo[qn].seq;
      np_ido[p]     = i_hinfo[qn].ido;
      np_id[p]      = i_hinfo[qn].order_id;
      cpl_stamp[p]  = i_hinfo[qc].seq;
      cpl_ro[p]     = i_hinfo[qc].ro;
      cpl_ido[p]    = i_hinfo[qc].ido;
      cpl_id[p]     = i_hinfo[qc].order_id;
      np2_stamp[p]  = i_sinfo[qn].seq;
      np2_ido[p]    = i_sinfo[qn].ido;
      np2_id[p]     = i_sinfo[qn].order_id;
      cpl2_stamp[p] = i_sinfo[qc].seq;
      cpl2_ro[p]    = i_sinfo[qc].ro;
      cpl2_ido[p]   = i_sinfo[qc].ido;
      cpl2_id[p]    = i_sinfo[qc].order_id;
      okh_nxt[qp]   = 1'b1;
      okh_nxt[qn]   = np_ok[p] || head_clear[p][0];
      okh_nxt[qc]   = cpl_ok[p] || head_clear[p][1];
      oks_nxt[qp]   = 1'b1;
      oks_nxt[qn]   = np2_ok[p] || second_clear[p][0];
      oks_nxt[qc]   = cpl2_ok[p] || second_clear[p][1];
    end
  end

  assign o_path_seq = path_seq;

  // Register the eligibility of each head and of each second entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      okh_r        <= '0;
      oks_r        <= '0;
      sld_last_r   <= '0;
      path_clear_r <= '0;
    end else begin
      okh_r        <= okh_nxt;
      oks_r        <= oks_nxt;
      sld_last_r   <= i_sld;
      path_clear_r <= ~oldest_valid;
    end
  end

  // Track the entries of each non-posted and completion queue that no posted entry is ahead of.
  // Their stamps can fall any number of posted numbers behind while a held head keeps them
  // queued, so they are no longer compared.
  kus_voq_clear #(
      .NUM_PATHS (NUM_PATHS),
      .NUM_QUEUES(NUM_QUEUES),
      .CNT_W     (CNT_W)
  ) u_clear (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_event       (i_event),
      .i_pushf_seq   (i_pushf_seq),
      .i_app_seq     (i_app_seq),
      .i_count       (i_count),
      .i_oldest_valid(oldest_valid),
      .i_oldest_known(oldest_known),
      .i_oldest_seq  (oldest_seq),
      .o_head_clear  (head_clear),
      .o_second_clear(second_clear)
  );

  // Take the started head through the one-hot pop, and restamp it as it starts when it is clear,
  // so that a rollback puts it back with a current stamp
  always_comb begin
    logic     restamp;
    voq_seq_t stamp;
    o_start_info = '0;
    restamp      = 1'b0;
    stamp        = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_start_info = o_start_info | (i_hinfo[q] & {$bits(voq_node_t) {i_event.pop_a_sel[q]}});
      if (q % NUM_CLS != int'(CLS_P)) begin
        restamp = restamp ||
            (i_event.pop_a_sel[q] && head_clear[q/NUM_CLS][(q%NUM_CLS)==int'(CLS_CPL)]);
      end
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic on_path;
      on_path = |i_event.pop_a_sel[p*NUM_CLS+:NUM_CLS];
      stamp = stamp | (((oldest_valid[p] && oldest_known[p]) ? oldest_seq[p] : path_seq[p]) &
          {VOQ_SEQ_W{on_path}});
    end
    if (restamp) begin
      o_start_info.seq = stamp;
    end
  end

  kus_voq_order #(
      .NUM_PATHS(NUM_PATHS),
      .CNT_W    (CNT_W)
  ) u_order (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_track        (i_track),
      .i_track_sel    (i_track_sel),
      .i_track_id     (i_track_id),
      .o_path_seq     (path_seq),
      .o_untracked    (o_untracked),
      .i_rel_valid    (i_rel_valid),
      .i_rel_path     (i_rel_path),
      .i_rel_id       (i_rel_id),
      .i_rel_untracked(i_rel_untracked),
      .i_oldest_valid (oldest_valid),
      .i_oldest_known (oldest_known),
      .i_oldest_seq   (oldest_seq),
      .i_np_stamp     (np_stamp),
      .i_np_ido       (np_ido),
      .i_np_id        (np_id),
      .i_cpl_stamp    (cpl_stamp),
      .i_cpl_ro       (cpl_ro),
      .i_cpl_ido      (cpl_ido),
      .i_cpl_id       (cpl_id),
      .o_np_ok        (np_ok),
      .o_cpl_ok       (cpl_ok),
      .i_np2_stamp    (np2_stamp),
      .i_np2_ido      (np2_ido),
      .i_np2_id       (np2_id),
      .i_cpl2_stamp   (cpl2_stamp),
      .i_cpl2_ro      (cpl2_ro),
      .i_cpl2_ido     (cpl2_ido),
      .i_cpl2_id      (cpl2_id),
      .o_np2_ok       (np2_ok),
      .o_cpl2_ok      (cpl2_ok)
  );

  // Heads toward the crossbar. A non-posted or completion head uses the check registered for it,
  // or for the second entry when it moved up in the last cycle.
  always_comb begin
    o_head_valid = '0;
    o_head       = '0;
    o_next_valid = '0;
    o_next       = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int        slot;
      int        dest;
      int        cls;
      logic      clear;
      logic      ok;
      logic      next_ok;
      // Only the fields of the head toward the crossbar and the broadcast group are read
      /* verilator lint_off UNUSEDSIGNAL */
      voq_node_t second;
      /* verilator lint_on UNUSEDSIGNAL */
      slot = q / (NUM_DESTS * NUM_CLS);
      dest = (q / NUM_CLS) % NUM_DESTS;
      cls = q % NUM_CLS;
      // A path without posted entries queued or open lets every class go. Posted entries that
      // arrived since were queued after the head, so they do not hold it back.
      clear = (cls == int'(CLS_P)) || path_clear_r[q/NUM_CLS];
      ok = clear || (!i_changed[q] && (i_popped[q] ? (sld_last_r[q] && oks_r[q]) : okh_r[q]));
      head_shown[q] = (i_count[q] != '0) && i_hld[q] && ok && i_presentable[q] && !i_hide;
      o_head_valid[slot][dest][cls] = head_shown[q];
      o_head[slot][dest][cls].hid = i_hinfo[q].hid;
      o_head[slot][dest][cls].segs = i_hinfo[q].segs;
      o_head[slot][dest][cls].data_cr = i_hinfo[q].data_cr;
      o_head[slot][dest][cls].disp = i_hinfo[q].disp;
      o_head[slot][dest][cls].t0_convert = i_hinfo[q].t0_convert;

      // Show the second entry from its registers. A second entry that moved up or was put behind
      // a pushed head in the last cycle has no ordering check yet, and only its clear prefix or a
      // path without posted entries outstanding lets it follow the head.
      second = i_sinfo[q];
      next_ok = clear || ((cls != int'(CLS_P)) && second_clear[q/NUM_CLS][cls==int'(CLS_CPL)]) ||
          (!i_changed[q] && !i_popped[q] && sld_last_r[q] && oks_r[q]);
      next_shown[q] = head_shown[q] && (i_count[q] >= CNT_W'(2)) && i_sld[q] && next_ok &&
          !(second.bcast && i_group_bad[second.group]);
      o_next_valid[slot][dest][cls] = next_shown[q];
      o_next[slot][dest][cls].hid = second.hid;
      o_next[slot][dest][cls].segs = second.segs;
      o_next[slot][dest][cls].data_cr = second.data_cr;
      o_next[slot][dest][cls].disp = second.disp;
      o_next[slot][dest][cls].t0_convert = second.t0_convert;
    end
  end

  // Views of the last cycle, for the start check
  logic  [NUM_QUEUES-1:0] last_head_shown_r;
  logic  [NUM_QUEUES-1:0] last_next_shown_r;
  logic                   last_start_r;
  qidx_t                  last_start_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_head_shown_r <= '0;
      last_next_shown_r <= '0;
      last_start_r      <= 1'b0;
      last_start_q_r    <= '0;
    end else begin
      last_head_shown_r <= head_shown;
      last_next_shown_r <= next_shown;
      last_start_r      <= i_start;
      last_start_q_r    <= i_start_q;
    end
  end

  // Assertions
  // A start was admitted in the cycle before, from the head shown then, or from the next entry
  // when that cycle started the same queue
  a_start_on_shown_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> ((last_start_r && (last_start_q_r == i_start_q)) ?
      last_next_shown_r[i_start_q] : last_head_shown_r[i_start_q]));

  a_next_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (next_shown & ~head_shown) == '0);

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path_checks
    localparam int QN = p * NUM_CLS + int'(CLS_NP);
    localparam int QC = p * NUM_CLS + int'(CLS_CPL);
    voq_seq_t np_ahead;
    voq_seq_t cpl_ahead;
    voq_seq_t np_age;
    assign np_ahead  = i_hinfo[QN].seq - oldest_seq[p];
    assign cpl_ahead = i_hinfo[QC].seq - oldest_seq[p];
    assign np_age    = path_seq[p] - i_hinfo[QN].seq;

    // Keep the stamp of a head that may still have posted entries ahead of it within half the
    // range of the posted numbers, where the comparison with the oldest posted entry holds
    a_np_stamp_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((i_count[QN] != '0) && i_hld[QN] && !i_hinfo[QN].bcast && !head_clear[p][0]) |->
        !np_age[VOQ_SEQ_W-1]);

    // Let no NP or completion pass an earlier posted entry, queued or open, unless RO or IDO
    // allows it. While the posted head is loading its number is not known here, and the check is
    // skipped. A head in the clear prefix may carry a stamp from before a wrap of the posted
    // numbers, so it is not compared.
    a_np_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_start && (i_start_q == qidx_t'(QN))) |->
        (!oldest_valid[p] || !oldest_known[p] || (np_ahead == '0) || np_ahead[VOQ_SEQ_W-1] ||
         i_hinfo[QN].ido || head_clear[p][0]));

    a_cpl_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_start && (i_start_q == qidx_t'(QC))) |->
        (!oldest_valid[p] || !oldest_known[p] || (cpl_ahead == '0) || cpl_ahead[VOQ_SEQ_W-1] ||
         i_hinfo[QC].ro || i_hinfo[QC].ido || head_clear[p][1]));
  end

endmodule
