// Queue registers of kus_voq: count, first four nodes, tail, and the information of the first three

module kus_voq_queues
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_QUEUES = 120,
    parameter int NODES = 752,
    localparam int NODE_W = $clog2(NODES),
    localparam int NUM_PATHS = NUM_QUEUES / NUM_CLS,
    localparam int CNT_W = NODE_W + 1,
    localparam int Q_W = $clog2(NUM_QUEUES)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // pops, push in front, unlink and append of this cycle
    // An instance with fewer queues reads the low bits of the queue numbers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  voq_qevent_t                  i_event,
    /* verilator lint_on UNUSEDSIGNAL */
    // the node pushed in front, for the rollback of open transfers
    input  logic        [    NODE_W-1:0] i_pushf_node,
    input  voq_node_t                    i_pushf_info,
    // the node appended at the tail
    input  logic        [    NODE_W-1:0] i_app_node,
    input  voq_node_t                    i_app_info,
    // unlink of a bad entry behind the head, with its neighbours read from the RAMs, after a
    // cycle that registers where the entry sits in its queue
    input  logic                         i_fix_prep,
    input  logic        [    NODE_W-1:0] i_fix_node,
    input  logic        [    NODE_W-1:0] i_fix_next,
    input  logic        [    NODE_W-1:0] i_fix_prev,
    // node RAM reads issued here and their data
    output logic                         o_rda_en,
    output logic        [    NODE_W-1:0] o_rda_addr,
    input  voq_node_t                    i_info_a,
    input  logic        [    NODE_W-1:0] i_next_a,
    output logic                         o_rdb_en,
    output logic        [    NODE_W-1:0] o_rdb_addr,
    input  voq_node_t                    i_info_b,
    input  logic        [    NODE_W-1:0] i_next_b,
    // link writes
    output logic                         o_next_wr_en,
    output logic        [    NODE_W-1:0] o_next_wr_addr,
    output logic        [    NODE_W-1:0] o_next_wr_data,
    output logic                         o_prev_wr_en,
    output logic        [    NODE_W-1:0] o_prev_wr_addr,
    output logic        [    NODE_W-1:0] o_prev_wr_data,
    // state
    output logic        [     CNT_W-1:0] o_count       [NUM_QUEUES],
    output logic        [    NODE_W-1:0] o_head        [NUM_QUEUES],
    output voq_node_t                    o_hinfo       [NUM_QUEUES],
    output voq_node_t                    o_sinfo       [NUM_QUEUES],
    output logic        [NUM_QUEUES-1:0] o_hld,
    output logic        [NUM_QUEUES-1:0] o_sld,
    output logic        [NUM_QUEUES-1:0] o_popped,
    output logic        [NUM_QUEUES-1:0] o_changed,
    output logic                         o_loading
);

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [Q_W-1:0] qidx_t;

  // Nodes of the first four entries (head, second, third, fourth) and the information of the
  // first three. The loaded flags say that the information of the head, second and third entry
  // and the node number of the fourth are held.
  cnt_t                       cnt_r        [NUM_QUEUES];
  node_t                      h_r          [NUM_QUEUES];
  node_t                      s_r          [NUM_QUEUES];
  node_t                      t_r          [NUM_QUEUES];
  node_t                      u_r          [NUM_QUEUES];
  node_t                      tail_r       [NUM_QUEUES];
  voq_node_t                  hinfo_r      [NUM_QUEUES];
  voq_node_t                  sinfo_r      [NUM_QUEUES];
  voq_node_t                  tinfo_r      [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] hld_r;
  logic      [NUM_QUEUES-1:0] sld_r;
  logic      [NUM_QUEUES-1:0] tld_r;
  logic      [NUM_QUEUES-1:0] uld_r;
  logic      [NUM_QUEUES-1:0] popped_r;
  logic      [NUM_QUEUES-1:0] changed_r;

  // Queue events, with the queue numbers of this instance
  logic                       pop_a;
  logic      [NUM_QUEUES-1:0] pop_a_sel;
  qidx_t                      pop_a_q;
  logic      [ NUM_PATHS-1:0] pop_a_psel;
  cls_e                       pop_a_cls;
  logic                       pop_b;
  qidx_t                      pop_b_q;
  logic      [NUM_QUEUES-1:0] pop_b_sel;
  logic                       pushf;
  qidx_t                      pushf_q;
  logic      [NUM_QUEUES-1:0] pushf_sel;
  logic                       fix;
  qidx_t                      fix_q;
  logic                       app;
  logic                       app_linked;
  node_t                      app_tail;

  // Place of the entry to unlink, registered in the cycle before the unlink
  logic      [NUM_QUEUES-1:0] fix_sel_r;
  logic                       fix_second_r;
  logic                       fix_third_r;
  logic                       fix_fourth_r;
  logic                       fix_tail_r;
  logic                       fix_read_r;
  node_t                      fix_h_r;
  node_t                      fix_u_r;

  // Loads in flight, one per read port, landing the cycle after the read
  logic                       lda_r;
  logic      [NUM_QUEUES-1:0] lda_sel_r;
  logic                       ldb_r;
  logic      [NUM_QUEUES-1:0] ldb_sel_r;
  logic      [NUM_QUEUES-1:0] land;
  logic      [NUM_QUEUES-1:0] land_b;
  logic      [NUM_QUEUES-1:0] deep;
  node_t                      u_known      [NUM_QUEUES];
  cnt_t                       cnt_less     [NUM_QUEUES];
  cnt_t                       cnt_more     [NUM_QUEUES];

  cnt_t                       cnt_n        [NUM_QUEUES];
  node_t                      h_n          [NUM_QUEUES];
  node_t                      s_n          [NUM_QUEUES];
  node_t                      t_n          [NUM_QUEUES];
  node_t                      u_n          [NUM_QUEUES];
  node_t                      tail_n       [NUM_QUEUES];
  voq_node_t                  hinfo_n      [NUM_QUEUES];
  voq_node_t                  sinfo_n      [NUM_QUEUES];
  voq_node_t                  tinfo_n      [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] hld_n;
  logic      [NUM_QUEUES-1:0] sld_n;
  logic      [NUM_QUEUES-1:0] tld_n;
  logic      [NUM_QUEUES-1:0] uld_n;
  logic      [NUM_QUEUES-1:0] popped_n;
  logic      [NUM_QUEUES-1:0] changed_n;

  assign pop_a      = i_event.pop_a;
  assign pop_a_sel  = i_event.pop_a_sel[NUM_QUEUES-1:0];
  assign pop_a_q    = qidx_t'(i_event.pop_a_q);
  assign pop_a_psel = i_event.pop_a_psel[NUM_PATHS-1:0];
  assign pop_a_cls  = i_event.pop_a_cls;
  assign pop_b      = i_event.pop_b;
  assign pop_b_q    = qidx_t'(i_event.pop_b_q);
  assign pop_b_sel  = i_event.pop_b_sel[NUM_QUEUES-1:0];
  assign pushf      = i_event.pushf;
  assign pushf_q    = qidx_t'(i_event.pushf_q);
  assign pushf_sel  = i_event.pushf_sel[NUM_QUEUES-1:0];
  assign fix        = i_event.fix;
  assign fix_q      = qidx_t'(i_event.fix_q);
  assign app        = i_event.app;

  // Queues whose third entry lands from a read now, the port it lands from, the queues that
  // hold a fourth entry, and the fourth nodes held in registers
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      land_b[q]  = ldb_r && ldb_sel_r[q];
      land[q]    = (lda_r && lda_sel_r[q]) || land_b[q];
      deep[q]    = (cnt_r[q] >= cnt_t'(4));
      cnt_less[q] = cnt_t'(voq_decrement(voq_step_t'(cnt_r[q])));
      cnt_more[q] = cnt_t'(voq_increment(voq_step_t'(cnt_r[q])));
      u_known[q] = u_r[q] & {NODE_W{uld_r[q]}};
    end
  end

  // Fourth node if it is known now: in a register or landing this cycle
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic node_t fourth_now(int q);
    if (uld_r[q]) return u_r[q];
    if (land_b[q]) return i_next_b;
    return i_next_a;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // State of one queue
  typedef struct packed {
    cnt_t      cnt;
    node_t     h;
    node_t     s;
    node_t     t;
    node_t     u;
    node_t     tail;
    voq_node_t hinfo;
    voq_node_t sinfo;
    voq_node_t tinfo;
    logic      hld;
    logic      sld;
    logic      tld;
    logic      uld;
    logic      popped;
    logic      changed;
  } qstate_t;

  // Next state of queue q with or without a pop: landing loads, a pop or a push in front, an
  // unlink, an append. At most one of a pop, a push in front and an unlink meets a queue in a
  // cycle, and an append only a pop. The count compares are made on the registered count and
  // selected by the events, so that no compare waits for the count's own step.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic qstate_t advance(int q, logic pop_here);
    qstate_t   next;
    voq_node_t land_info;
    node_t     land_next;
    logic      push_here;
    logic      fix_here;
    logic      app_here;
    logic      was0;
    logic      was1;
    logic      was2;
    logic      was3;
    logic      was4;
    logic      mid0;
    logic      mid1;
    logic      mid2;
    logic      mid3;
    land_info = land_b[q] ? i_info_b : i_info_a;
    land_next = land_b[q] ? i_next_b : i_next_a;
    push_here = pushf_sel[q] && !pop_here;
    fix_here = fix && fix_sel_r[q] && !pop_here;
    app_here = app && i_event.app_sel[q];

    // Count compares before the events, then after a pop, push in front or unlink
    was0 = (cnt_r[q] == cnt_t'(0));
    was1 = (cnt_r[q] == cnt_t'(1));
    was2 = (cnt_r[q] == cnt_t'(2));
    was3 = (cnt_r[q] == cnt_t'(3));
    was4 = (cnt_r[q] == cnt_t'(4));
    if (pop_here || fix_here) begin
      mid0 = was1;
      mid1 = was2;
      mid2 = was3;
      mid3 = was4;
    end else if (push_here) begin
      mid0 = 1'b0;
      mid1 = was0;
      mid2 = was1;
      mid3 = was2;
    end else begin
      mid0 = was0;
      mid1 = was1;
      mid2 = was2;
      mid3 = was3;
    end

    // A read landing now fills the third entry and the fourth node. In the cycle of a pop it
    // fills them too, and the pop marks them not loaded.
    next.cnt = cnt_r[q];
    next.h = h_r[q];
    next.s = s_r[q];
    next.t = t_r[q];
    next.u = u_r[q];
    next.tail = tail_r[q];
    next.hinfo = hinfo_r[q];
    next.sinfo = sinfo_r[q];
    next.tinfo = tinfo_r[q];
    next.hld = hld_r[q];
    next.sld = sld_r[q];
    next.tld = tld_r[q];
    next.uld = uld_r[q];
    next.popped = pop_here;
    next.changed = 1'b0;
    if (land[q]) begin
      next.tinfo = land_info;
      next.tld   = 1'b1;
      if (!uld_r[q]) begin
        next.u   = land_next;
        next.uld = !(was0 || was1 || was2 || was3);
      end
    end

    // Put an open transfer back in front. No load is in flight during a rollback.
    if (push_here) begin
      next.u       = t_r[q];
      next.uld     = !(was0 || was1 || was2);
      next.t       = s_r[q];
      next.tinfo   = sinfo_r[q];
      next.tld     = sld_r[q];
      next.s       = h_r[q];
      next.sinfo   = hinfo_r[q];
      next.sld     = hld_r[q];
      next.h       = i_pushf_node;
      next.hinfo   = i_pushf_info;
      next.hld     = 1'b1;
      next.changed = 1'b1;
      if (was0) next.tail = i_pushf_node;
    end

    // Unlink a bad entry behind the head. Taking out the second or third entry reads the
    // fourth, whose information lands the next cycle as the new third.
    if (fix_here) begin
      if (fix_second_r) begin
        next.s     = t_r[q];
        next.sinfo = tinfo_r[q];
        next.sld   = tld_r[q];
        next.t     = u_r[q];
        next.tld   = 1'b0;
        next.uld   = 1'b0;
        if (fix_tail_r) next.tail = h_r[q];
      end else begin
        if (fix_third_r) begin
          next.t   = u_r[q];
          next.tld = 1'b0;
          next.uld = 1'b0;
        end else if (fix_fourth_r) begin
          next.u = i_fix_next;
        end
        if (fix_tail_r) next.tail = i_fix_prev;
      end
    end

    // Pop: the second and third entries move up from their registers, or the third from the
    // read landing now, and the fourth is read for its information and successor
    if (pop_here) begin
      next.h     = s_r[q];
      next.hinfo = sinfo_r[q];
      next.hld   = sld_r[q];
      next.s     = t_r[q];
      next.sinfo = tld_r[q] ? tinfo_r[q] : land_info;
      next.sld   = tld_r[q] || land[q];
      next.t     = fourth_now(q);
      next.tld   = 1'b0;
      next.uld   = 1'b0;
    end

    // Append at the tail
    if (app_here) begin
      if (mid0) begin
        next.h       = i_app_node;
        next.hinfo   = i_app_info;
        next.hld     = 1'b1;
        next.changed = 1'b1;
      end else if (mid1) begin
        next.s     = i_app_node;
        next.sinfo = i_app_info;
        next.sld   = 1'b1;
      end else if (mid2) begin
        next.t     = i_app_node;
        next.tinfo = i_app_info;
        next.tld   = 1'b1;
      end else if (mid3) begin
        next.u   = i_app_node;
        next.uld = 1'b1;
      end
      next.tail = i_app_node;
    end

    // Loaded flags of entries that no longer exist
    if (app_here ? 1'b0 : mid0) begin
      next.hld = 1'b0;
    end
    if (app_here ? mid0 : (mid0 || mid1)) begin
      next.sld = 1'b0;
    end
    if (app_here ? (mid0 || mid1) : (mid0 || mid1 || mid2)) begin
      next.tld = 1'b0;
    end
    if (app_here ? (mid0 || mid1 || mid2) : (mid0 || mid1 || mid2 || mid3)) begin
      next.uld = 1'b0;
    end

    // Count: one up or down, or unchanged, with both steps formed from the register
    if ((pop_here || fix_here) && !app_here) begin
      next.cnt = cnt_less[q];
    end else if ((push_here || app_here) && !(pop_here || fix_here)) begin
      next.cnt = cnt_more[q];
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Form the state of every queue with and without a pop, and let the pop, which can come from
  // the crossbar's start, pick one last
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qstate_t next;
      next         = (pop_a_sel[q] || pop_b_sel[q]) ? advance(q, 1'b1) : advance(q, 1'b0);
      cnt_n[q]     = next.cnt;
      h_n[q]       = next.h;
      s_n[q]       = next.s;
      t_n[q]       = next.t;
      u_n[q]       = next.u;
      tail_n[q]    = next.tail;
      hinfo_n[q]   = next.hinfo;
      sinfo_n[q]   = next.sinfo;
      tinfo_n[q]   = next.tinfo;
      hld_n[q]     = next.hld;
      sld_n[q]     = next.sld;
      tld_n[q]     = next.tld;
      uld_n[q]     = next.uld;
      popped_n[q]  = next.popped;
      changed_n[q] = next.changed;
    end
  end

  // Node RAM reads. A pop reads the entry that becomes the new third, and the unlink of the
  // second or third entry reads the fourth. Each port serves one queue per cycle and takes it
  // one-hot from its event. The flags and fourth nodes are prepared per queue from registers, and
  // a fourth node that lands now is gated in beside the held one instead of behind a multiplexer.
  // Port A selects among the paths of each class first and takes the crossbar's class last,
  // because the class select arrives early and the path select carries the one-hot's fanout.
  always_comb begin
    logic  [NUM_CLS-1:0] cls_ready;
    node_t               cls_fourth [NUM_CLS];
    logic  [NUM_CLS-1:0] cls_take_a;
    logic  [NUM_CLS-1:0] cls_take_b;
    o_rda_en   = 1'b0;
    o_rda_addr = '0;
    for (int c = 0; c < NUM_CLS; c++) begin
      cls_ready[c]  = 1'b0;
      cls_fourth[c] = '0;
      cls_take_a[c] = 1'b0;
      cls_take_b[c] = 1'b0;
      for (int p = 0; p < NUM_PATHS; p++) begin
        cls_ready[c] = cls_ready[c] || (pop_a_psel[p] && deep[p*NUM_CLS+c]);
        cls_fourth[c] = cls_fourth[c] | (u_known[p*NUM_CLS+c] & {NODE_W{pop_a_psel[p]}});
        cls_take_a[c] = cls_take_a[c] ||
            (pop_a_psel[p] && !uld_r[p*NUM_CLS+c] && !land_b[p*NUM_CLS+c]);
        cls_take_b[c] = cls_take_b[c] || (pop_a_psel[p] && !uld_r[p*NUM_CLS+c] && land_b[p*NUM_CLS+c]);
      end
      if (pop_a_cls == cls_e'(c)) begin
        o_rda_en = cls_ready[c];
        o_rda_addr = cls_fourth[c] | (i_next_a & {NODE_W{cls_take_a[c]}}) |
            (i_next_b & {NODE_W{cls_take_b[c]}});
      end
    end
  end

  always_comb begin
    logic take_a;
    logic take_b;
    o_rdb_en   = 1'b0;
    o_rdb_addr = '0;
    take_a     = 1'b0;
    take_b     = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_rdb_en   = o_rdb_en || (pop_b_sel[q] && deep[q]);
      o_rdb_addr = o_rdb_addr | (u_known[q] & {NODE_W{pop_b_sel[q]}});
      take_a     = take_a || (pop_b_sel[q] && !uld_r[q] && !land_b[q]);
      take_b     = take_b || (pop_b_sel[q] && !uld_r[q] && land_b[q]);
    end
    o_rdb_addr = o_rdb_addr | (i_next_a & {NODE_W{take_a}}) | (i_next_b & {NODE_W{take_b}});
    if (fix && (fix_second_r || fix_third_r)) begin
      o_rdb_en   = fix_read_r;
      o_rdb_addr = fix_u_r;
    end
  end

  // Link writes of a push in front, an unlink or an append, which never meet in one cycle. An
  // append links behind the tail as it was at the start of the cycle, also when a pop takes that
  // tail in the same cycle. The links of a popped node are not read again before they are
  // rewritten, so the write is harmless, and the address does not wait for the late pop.
  always_comb begin
    o_next_wr_en   = 1'b0;
    o_next_wr_addr = i_app_node;
    o_next_wr_data = i_app_node;
    o_prev_wr_en   = 1'b0;
    o_prev_wr_addr = i_app_node;
    o_prev_wr_data = '0;
    if (pushf) begin
      o_next_wr_en   = (cnt_r[pushf_q] != '0);
      o_next_wr_addr = i_pushf_node;
      o_next_wr_data = h_r[pushf_q];
      o_prev_wr_en   = (cnt_r[pushf_q] != '0);
      o_prev_wr_addr = h_r[pushf_q];
      o_prev_wr_data = i_pushf_node;
    end else if (fix && fix_second_r) begin
      o_next_wr_en   = !fix_tail_r;
      o_next_wr_addr = fix_h_r;
      o_next_wr_data = i_fix_next;
      o_prev_wr_en   = !fix_tail_r;
      o_prev_wr_addr = i_fix_next;
      o_prev_wr_data = fix_h_r;
    end else if (fix) begin
      o_next_wr_en   = 1'b1;
      o_next_wr_addr = i_fix_prev;
      o_next_wr_data = i_fix_next;
      o_prev_wr_en   = !fix_tail_r;
      o_prev_wr_addr = i_fix_next;
      o_prev_wr_data = i_fix_prev;
    end else if (app) begin
      o_next_wr_en   = app_linked;
      o_next_wr_addr = app_tail;
      o_next_wr_data = i_app_node;
      o_prev_wr_en   = app_linked;
      o_prev_wr_addr = i_app_node;
      o_prev_wr_data = app_tail;
    end
  end

  // Tail and occupancy of the appended queue, through its one-hot select
  always_comb begin
    app_linked = 1'b0;
    app_tail   = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      app_linked = app_linked || (i_event.app_sel[q] && (cnt_r[q] != '0));
      app_tail   = app_tail | (tail_r[q] & {NODE_W{i_event.app_sel[q]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cnt_r[q]  <= '0;
        h_r[q]    <= '0;
        s_r[q]    <= '0;
        t_r[q]    <= '0;
        u_r[q]    <= '0;
        tail_r[q] <= '0;
      end
      hld_r     <= '0;
      sld_r     <= '0;
      tld_r     <= '0;
      uld_r     <= '0;
      popped_r  <= '0;
      changed_r <= '0;
      lda_r     <= 1'b0;
      lda_sel_r <= '0;
      ldb_r     <= 1'b0;
      ldb_sel_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cnt_r[q]  <= cnt_n[q];
        h_r[q]    <= h_n[q];
        s_r[q]    <= s_n[q];
        t_r[q]    <= t_n[q];
        u_r[q]    <= u_n[q];
        tail_r[q] <= tail_n[q];
      end
      hld_r     <= hld_n;
      sld_r     <= sld_n;
      tld_r     <= tld_n;
      uld_r     <= uld_n;
      popped_r  <= popped_n;
      changed_r <= changed_n;
      lda_r     <= o_rda_en;
      lda_sel_r <= pop_a_sel;
      ldb_r     <= o_rdb_en;
      ldb_sel_r <= pop_b ? pop_b_sel : fix_sel_r;
    end
  end

  // Register the place of the entry to unlink. The queues do not change in between, because the
  // bad report's lock hides every head and holds the walk and the decisions.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_sel_r    <= '0;
      fix_second_r <= 1'b0;
      fix_third_r  <= 1'b0;
      fix_fourth_r <= 1'b0;
      fix_tail_r   <= 1'b0;
      fix_read_r   <= 1'b0;
      fix_h_r      <= '0;
      fix_u_r      <= '0;
    end else if (i_fix_prep) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        fix_sel_r[q] <= (fix_q == qidx_t'(q));
      end
      fix_second_r <= (i_fix_node == s_r[fix_q]);
      fix_third_r  <= (i_fix_node == t_r[fix_q]) && (cnt_r[fix_q] >= cnt_t'(3));
      fix_fourth_r <= (i_fix_node == u_r[fix_q]) && uld_r[fix_q];
      fix_tail_r   <= (i_fix_node == tail_r[fix_q]);
      fix_read_r   <= (cnt_r[fix_q] >= cnt_t'(4));
      fix_h_r      <= h_r[fix_q];
      fix_u_r      <= u_r[fix_q];
    end
  end

  // Node information needs no reset, it is valid only with its loaded flag
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      hinfo_r[q] <= hinfo_n[q];
      sinfo_r[q] <= sinfo_n[q];
      tinfo_r[q] <= tinfo_n[q];
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_count[q] = cnt_r[q];
      o_head[q]  = h_r[q];
      o_hinfo[q] = hinfo_r[q];
      o_sinfo[q] = sinfo_r[q];
    end
  end

  assign o_hld     = hld_r;
  assign o_sld     = sld_r;
  assign o_popped  = popped_r;
  assign o_changed = changed_r;
  assign o_loading = lda_r || ldb_r;

  // Assertions
  a_pop_a_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_a_sel == (pop_a ? (NUM_QUEUES'(1) << pop_a_q) : '0));

  a_pop_a_path_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_a |-> (pop_a_psel == (NUM_PATHS'(1) << (int'(pop_a_q) / NUM_CLS))) &&
      (int'(pop_a_q) % NUM_CLS == int'(pop_a_cls)));

  a_pop_b_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_b_sel == (pop_b ? (NUM_QUEUES'(1) << pop_b_q) : '0));

  a_pushf_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pushf_sel == (pushf ? (NUM_QUEUES'(1) << pushf_q) : '0));

  a_fix_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fix |-> (fix_sel_r == (NUM_QUEUES'(1) << fix_q)));

  a_one_pop_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pop_a && pop_b) |-> (pop_a_q != pop_b_q));

  a_no_pushf_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pushf |-> !(pop_a || pop_b));

  a_no_pushf_with_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pushf |-> !(lda_r || ldb_r));

  a_fix_after_prep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix |-> $past(i_fix_prep));

  a_queues_still_in_prep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fix_prep |-> !(pop_a || pop_b || pushf || app || lda_r || ldb_r));

  a_fix_without_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix |-> !(lda_r || ldb_r));

  a_one_read_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pop_b && fix));

  a_one_link_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pushf && (fix || app)) && !(fix && app));

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_checks
    a_pop_needs_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((pop_a && (pop_a_q == qidx_t'(q))) || (pop_b && (pop_b_q == qidx_t'(q)))) |->
        ((cnt_r[q] != '0) && hld_r[q]));

    a_count_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r[q] <= cnt_t'(NODES));

    a_loaded_needs_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!hld_r[q] || (cnt_r[q] != '0)) && (!sld_r[q] || (cnt_r[q] >= cnt_t'(2))) &&
        (!tld_r[q] || (cnt_r[q] >= cnt_t'(3))) && (!uld_r[q] || (cnt_r[q] >= cnt_t'(4))));

    // The head and the second entry are always in the registers, so that the crossbar sees both
    // from registers, and the third and the fourth node are held or land now
    a_first_two_loaded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((cnt_r[q] == '0) || hld_r[q]) && ((cnt_r[q] < cnt_t'(2)) || sld_r[q]));

    a_third_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((cnt_r[q] < cnt_t'(3)) || tld_r[q] || land[q]) &&
        ((cnt_r[q] < cnt_t'(4)) || uld_r[q] || land[q]));
  end

endmodule
