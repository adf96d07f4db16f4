// Crossbar scheduler: requests, bursts, sink order and admissions

module kus_xbar_sched
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter bit KUS_EN_CUT_THROUGH = 1'b1
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic            [NUM_SOURCES-1:0]                   i_src_up,
    input  logic            [  NUM_DESTS-1:0]                   i_port_ok,
    // queue heads
    input  voq_head_valid_t [NUM_SOURCES-1:0]                   i_head_valid,
    input  voq_heads_t      [NUM_SOURCES-1:0]                   i_head,
    input  voq_head_valid_t [NUM_SOURCES-1:0]                   i_next_valid,
    input  voq_heads_t      [NUM_SOURCES-1:0]                   i_next,
    // TLPs arriving on each ingress slot
    input  logic            [            2:0][        3:0]      i_rx_busy,
    input  hid_t            [            2:0][        3:0]      i_rx_hid,
    input  logic            [            2:0][        3:0][4:0] i_rx_cells,
    input  logic            [            2:0][        3:0]      i_rx_end,
    input  logic            [            2:0][        3:0]      i_rx_end_bad,
    input  bif_e            [            2:0]                   i_bif_mode,
    input  logic            [  NUM_PORTS-1:0][        2:0]      i_pl_speed,
    input  logic            [  NUM_PORTS-1:0][        4:0]      i_pl_width,
    input  logic                                                i_ct_enable,
    input  logic            [            4:0]                   i_ct_margin,
    input  logic            [  NUM_DESTS-1:0][        7:0]      i_weight,
    // room at each egress port, registered
    input  logic            [  NUM_DESTS-1:0][NUM_CLS-1:0]      i_hdr_ok,
    input  logic            [  NUM_DESTS-1:0][NUM_CLS-1:0][7:0] i_data_avail,
    input  logic            [  NUM_DESTS-1:0][        6:0]      i_fifo_avail,
    // reservations
    output logic            [  NUM_DESTS-1:0][NUM_CLS-1:0]      o_take,
    output logic            [  NUM_DESTS-1:0][NUM_CLS-1:0][7:0] o_take_cr,
    output segs_t           [  NUM_DESTS-1:0][NUM_CLS-1:0]      o_take_segs,
    // source pipelines
    input  logic            [NUM_SOURCES-1:0]                   i_src_room,
    input  logic            [NUM_SOURCES-1:0]                   i_src_hold,
    input  logic            [NUM_SOURCES-1:0]                   i_src_retry,
    input  logic            [NUM_SOURCES-1:0]                   i_src_retry_now,
    input  slot_t           [NUM_SOURCES-1:0]                   i_src_retry_slot,
    input  hid_t            [NUM_SOURCES-1:0]                   i_src_retry_hid,
    output logic            [NUM_SOURCES-1:0]                   o_push,
    output xb_adm_t         [NUM_SOURCES-1:0]                   o_push_adm,
    input  logic            [NUM_SOURCES-1:0]                   i_end_valid,
    input  xb_end_t         [NUM_SOURCES-1:0]                   i_end,
    input  logic            [NUM_SOURCES-1:0]                   i_end_next,
    // queue starts
    output logic            [NUM_SOURCES-1:0]                   o_xfer_start,
    output slot_t           [NUM_SOURCES-1:0]                   o_xfer_slot,
    output port_t           [NUM_SOURCES-1:0]                   o_xfer_dest,
    output cls_e            [NUM_SOURCES-1:0]                   o_xfer_cls,
    output logic            [  NUM_DESTS-1:0]                   o_dest_inflight,
    // order of the bursts at each sink
    output logic            [            3:0]                   o_turn_valid,
    output logic            [            3:0][        1:0]      o_turn_src,
    input  logic            [            3:0]                   i_turn_pop,
    output logic            [            3:0]                   o_sink_busy,
    output logic            [NUM_SOURCES-1:0]                   o_src_bound
);

  localparam int NUM_SINKS = 4;
  localparam int LOCAL_SINK = 3;
  localparam int GUARD_ENTRIES = 2;
  localparam int IN_W = $clog2(NUM_DESTS);
  localparam int TURN_DEPTH = 4;
  localparam logic [2:0] WAIT_MAX = 3'd7;
  // Segments that a burst may reserve while the previous burst of its sink still sends, enough
  // to fill the source's pipeline for the handover
  localparam int AHEAD_SEGS = 24;
  // Quanta are twice the weights at an x16 port, so they need one bit more
  localparam int QUANTUM_W = 9;
  localparam int SPENT_W = QUANTUM_W + 1;
  localparam int OPEN_W = $clog2(XFER_OPEN_MAX + 2);

  typedef logic [IN_W-1:0] in_idx_t;
  typedef logic [QUANTUM_W-1:0] quantum_t;

  // Position of an egress port among the ports of its sink
  function automatic logic [1:0] bslot_of_port(port_t port);
    if ((port == '0) || (port == port_t'(LOCAL_PORT))) return 2'd0;
    if (port <= port_t'(4)) return 2'(port - port_t'(1));
    return 2'(port - port_t'(5));
  endfunction

  function automatic int port_at(int stack, int slot);
    if (stack == 0) return 0;
    if (stack == LOCAL_SOURCE) return LOCAL_PORT;
    return 4 * stack - 3 + slot;
  endfunction

  // Queue view of the admission: the head, or the next entry of the queue that the start
  // register pops in this cycle
  voq_head_valid_t [NUM_SOURCES-1:0]                               view_valid;
  voq_heads_t      [NUM_SOURCES-1:0]                               view;
  logic            [NUM_SOURCES-1:0]                               start_r;
  slot_t           [NUM_SOURCES-1:0]                               start_slot_r;
  port_t           [NUM_SOURCES-1:0]                               start_dest_r;
  cls_e            [NUM_SOURCES-1:0]                               start_cls_r;

  // Reservation stage: the admission of the cycle before, applied to the counts and the deficit
  logic            [NUM_SOURCES-1:0]                               take_r;
  logic            [NUM_SOURCES-1:0][  NUM_DESTS-1:0]              take_dest_r;
  logic            [NUM_SOURCES-1:0][            7:0]              take_cr;
  segs_t           [NUM_SOURCES-1:0]                               take_segs;
  logic            [  NUM_DESTS-1:0]                               drr_spending;
  quantum_t        [  NUM_DESTS-1:0][  NUM_DESTS-1:0]              drr_refund;
  logic            [NUM_SOURCES-1:0][  NUM_DESTS-1:0]              refund_port_r;
  logic            [NUM_SOURCES-1:0][STACK_SLOTS-1:0]              refund_slot_r;
  segs_t           [NUM_SOURCES-1:0]                               refund_segs_r;
  logic            [  NUM_DESTS-1:0][  NUM_DESTS-1:0]              drr_next;
  logic            [  NUM_DESTS-1:0]                               offer_next;
  logic            [  NUM_DESTS-1:0]                               offer_hit;
  logic            [  NUM_DESTS-1:0][NUM_SOURCES-1:0]              offer_src;
  slot_t           [  NUM_DESTS-1:0]                               offer_slot;
  logic            [  NUM_DESTS-1:0][  NUM_DESTS-1:0]              avail;

  // Requests, registered: wanted, with credits, with credits and FIFO space
  logic            [  NUM_DESTS-1:0][  NUM_DESTS-1:0][NUM_CLS-1:0] want_r;
  logic            [  NUM_DESTS-1:0][  NUM_DESTS-1:0][NUM_CLS-1:0] paid_r;
  logic            [  NUM_DESTS-1:0][  NUM_DESTS-1:0][NUM_CLS-1:0] cand_r;
  logic            [  NUM_DESTS-1:0][  NUM_DESTS-1:0]              drr_req;

  // Arbiters
  logic            [  NUM_DESTS-1:0]                               drr_valid;
  in_idx_t         [  NUM_DESTS-1:0]                               drr_owner;
  logic            [  NUM_DESTS-1:0][  NUM_DESTS-1:0]              drr_owner_hot;
  logic            [  NUM_DESTS-1:0]                               drr_accept;
  logic            [  NUM_DESTS-1:0]                               drr_end;
  logic            [  NUM_DESTS-1:0]                               drr_end_r;
  logic            [  NUM_DESTS-1:0]                               drr_turn_ends;
  quantum_t        [  NUM_DESTS-1:0]                               drr_cost;
  quantum_t        [  NUM_DESTS-1:0][  NUM_DESTS-1:0]              quantum_r;
  logic            [  NUM_SINKS-1:0][            3:0]              sink_req;
  logic            [  NUM_SINKS-1:0][            3:0]              sink_grant;
  logic            [  NUM_SINKS-1:0][            1:0]              sink_grant_idx;
  logic            [  NUM_SINKS-1:0]                               sink_advance;
  logic            [NUM_SOURCES-1:0][  NUM_SINKS-1:0]              src_req;
  logic            [NUM_SOURCES-1:0][  NUM_SINKS-1:0]              src_grant;
  logic            [NUM_SOURCES-1:0][            1:0]              src_grant_idx;
  logic            [NUM_SOURCES-1:0]                               src_advance;
  logic            [  NUM_DESTS-1:0]                               owner_stuck;
  logic            [  NUM_DESTS-1:0]                               others_ready;
  logic            [  NUM_DESTS-1:0][            2:0]              stuck_r;

  // Bursts: a source bound to one sink, ingress slot and egress port while it admits
  logic            [  NUM_SINKS-1:0]                               sink_bound_r;
  logic            [  NUM_SINKS-1:0]                               sink_handover;
  logic            [NUM_SOURCES-1:0]                               bound_r;
  logic            [NUM_SOURCES-1:0][            1:0]              bsink_r;
  slot_t           [NUM_SOURCES-1:0]                               bslot_r;
  port_t           [NUM_SOURCES-1:0]                               bport_r;
  logic            [NUM_SOURCES-1:0][            1:0]              cls_ptr_r;
  logic            [NUM_SOURCES-1:0]                               bind_now;
  logic            [NUM_SOURCES-1:0][            1:0]              bind_sink;
  port_t           [NUM_SOURCES-1:0]                               bind_port;
  slot_t           [NUM_SOURCES-1:0]                               bind_slot;
  port_t           [  NUM_SINKS-1:0]                               sink_port;
  slot_t           [  NUM_SINKS-1:0]                               sink_slot;
  logic            [NUM_SOURCES-1:0]                               burst_end;
  logic            [NUM_SOURCES-1:0]                               burst_quit;
  logic            [NUM_SOURCES-1:0]                               contested;
  logic            [  NUM_SINKS-1:0][            3:0]              sink_wanted;
  logic            [NUM_SOURCES-1:0]                               path_paid;
  logic            [NUM_SOURCES-1:0]                               owner_now;
  logic            [NUM_SOURCES-1:0][            2:0]              wait_r;
  logic            [NUM_SOURCES-1:0][            5:0]              ahead_r;
  logic            [NUM_SOURCES-1:0][    SPENT_W-1:0]              spent_r;
  logic            [NUM_SOURCES-1:0]                               spent;
  logic            [NUM_SOURCES-1:0][    SPENT_W-1:0]              spent_sum;
  logic            [NUM_SOURCES-1:0][            5:0]              ahead_sum;
  logic            [NUM_SOURCES-1:0]                               other_work_r;
  logic            [NUM_SOURCES-1:0]                               ahead_ok;
  logic            [NUM_SOURCES-1:0][     OPEN_W-1:0]              open_r;
  logic            [NUM_SOURCES-1:0][     OPEN_W-1:0]              open_sum;
  logic            [NUM_SOURCES-1:0]                               end_free;
  logic            [NUM_SOURCES-1:0]                               open_ok;

  // Admission
  logic            [NUM_SOURCES-1:0]                               admit;
  cls_e            [NUM_SOURCES-1:0]                               admit_cls;
  logic            [NUM_SOURCES-1:0]                               admit_go;
  logic            [NUM_SOURCES-1:0][    NUM_CLS-1:0]              admit_sel;
  logic            [NUM_SOURCES-1:0][    NUM_CLS-1:0]              path_valid;
  voq_head_t       [NUM_SOURCES-1:0][    NUM_CLS-1:0]              path_head;
  logic            [NUM_SOURCES-1:0][    NUM_CLS-1:0]              path_ok;
  logic            [NUM_SOURCES-1:0][    NUM_CLS-1:0]              path_arriving;
  // Push register: the admission's class select and the three heads of its path
  logic            [NUM_SOURCES-1:0][    NUM_CLS-1:0]              push_sel_r;
  voq_head_t       [NUM_SOURCES-1:0][    NUM_CLS-1:0]              push_head_r;
  logic            [NUM_SOURCES-1:0][    NUM_CLS-1:0]              push_arriving_r;
  voq_head_t       [NUM_SOURCES-1:0]                               push_head;
  logic            [NUM_SOURCES-1:0]                               push_r;
  xb_adm_t         [NUM_SOURCES-1:0]                               push_adm_r;

  // Sink order queues
  logic            [  NUM_SINKS-1:0]                               turn_room;

  // Show the next entry of the queue whose head the start register pops in this cycle, so that
  // one queue can be admitted in consecutive cycles. Both selects come from registers.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int k = 0; k < STACK_SLOTS; k++) begin
        for (int p = 0; p < NUM_DESTS; p++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            if (start_r[s] && (start_slot_r[s] == slot_t'(k)) && (start_dest_r[s] == port_t'(p)) &&
                (start_cls_r[s] == cls_e'(c))) begin
              view_valid[s][k][p][c] = i_next_valid[s][k][p][c];
              view[s][k][p][c]       = i_next[s][k][p][c];
            end else begin
              view_valid[s][k][p][c] = i_head_valid[s][k][p][c];
              view[s][k][p][c]       = i_head[s][k][p][c];
            end
          end
        end
      end
    end
  end

  // Requests of every ingress port to every egress port, and the admission's judgement of the
  // heads of each burst's path
  kus_xbar_req #(
      .KUS_EN_CUT_THROUGH(KUS_EN_CUT_THROUGH),
      .GUARD_ENTRIES     (GUARD_ENTRIES)
  ) u_req (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_src_up       (i_src_up),
      .i_port_ok      (i_port_ok),
      .i_head_valid   (view_valid),
      .i_head         (view),
      .i_rx_busy      (i_rx_busy),
      .i_rx_hid       (i_rx_hid),
      .i_rx_cells     (i_rx_cells),
      .i_rx_end       (i_rx_end),
      .i_rx_end_bad   (i_rx_end_bad),
      .i_bif_mode     (i_bif_mode),
      .i_pl_speed     (i_pl_speed),
      .i_pl_width     (i_pl_width),
      .i_ct_enable    (i_ct_enable),
      .i_ct_margin    (i_ct_margin),
      .i_hdr_ok       (i_hdr_ok),
      .i_data_avail   (i_data_avail),
      .i_fifo_avail   (i_fifo_avail),
      .i_retry        (i_src_retry),
      .i_retry_slot   (i_src_retry_slot),
      .i_retry_hid    (i_src_retry_hid),
      .o_want         (want_r),
      .o_paid         (paid_r),
      .o_cand         (cand_r),
      .i_path_slot    (bslot_r),
      .i_path_port    (bport_r),
      .i_path_valid   (path_valid),
      .i_path_head    (path_head),
      .o_path_ok      (path_ok),
      .o_path_arriving(path_arriving)
  );

  // Deficit round robin among ingress ports, one arbiter per egress port. A bound burst keeps
  // its request up so that only the quantum or the burst's end moves the arbiter on.
  always_comb begin
    for (int p = 0; p < NUM_DESTS; p++) begin
      for (int i = 0; i < NUM_DESTS; i++) begin
        drr_req[p][i] = |want_r[p][i];
      end
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (bound_r[s]) begin
        drr_req[bport_r[s]][port_at(s, int'(bslot_r[s]))] = 1'b1;
      end
    end
  end

  // Register the refund of every TLP that ends in retry or drop, decoded by egress port and
  // ingress slot, and give it to its port's arbiter in the next cycle. The end queue of a source
  // sends one end per cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refund_port_r <= '0;
      refund_slot_r <= '0;
      refund_segs_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        for (int p = 0; p < NUM_DESTS; p++) begin
          refund_port_r[s][p] <= i_end_valid[s] && (i_end[s].result != XFER_COMMIT) &&
              (i_end[s].port == port_t'(p));
        end
        for (int k = 0; k < STACK_SLOTS; k++) begin
          refund_slot_r[s][k] <= (i_end[s].slot == slot_t'(k));
        end
        refund_segs_r[s] <= i_end[s].segs;
      end
    end
  end

  always_comb begin
    drr_refund = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int k = 0; k < STACK_SLOTS; k++) begin
        if (((s != 0) && (s != LOCAL_SOURCE)) || (k == 0)) begin
          for (int p = 0; p < NUM_DESTS; p++) begin
            if (refund_port_r[s][p] && refund_slot_r[s][k]) begin
              drr_refund[p][port_at(s, k)] = quantum_t'(refund_segs_r[s]);
            end
          end
        end
      end
    end
  end

  // Register the quanta of every arbiter, twice the weights at an x16 port
  // A change of source costs an x16 sink about a beat while the next source finishes its burst
  // toward another stack, so its bursts are made twice as long. The ports of a split stack keep
  // the weights, because longer bursts there cost the other ports of the stack more than the
  // changes of source they save. Each arbiter has its own copy, so that the weights fan out
  // only to the registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quantum_r <= '0;
    end else begin
      for (int p = 0; p < NUM_DESTS; p++) begin
        logic wide;
        wide = (p == 0);
        for (int e = 1; e < LOCAL_SOURCE; e++) begin
          if (p == port_at(e, 0)) wide = (i_bif_mode[e] == BIF_X16);
        end
        for (int i = 0; i < NUM_DESTS; i++) begin
          quantum_r[p][i] <= wide ? {i_weight[i], 1'b0} : {1'b0, i_weight[i]};
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_DESTS; p++) begin : g_drr
    kus_xbar_drr #(
        .N        (NUM_DESTS),
        .QUANTUM_W(QUANTUM_W),
        .MAX_COST (MAX_FRAME_SEGS)
    ) u_drr (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (drr_req[p]),
        .i_quantum    (quantum_r[p]),
        .i_accept     (drr_accept[p]),
        .i_cost       (drr_cost[p]),
        .i_end        (drr_end_r[p]),
        .i_refund     (drr_refund[p]),
        .o_owner_valid(drr_valid[p]),
        .o_owner      (drr_owner_hot[p]),
        .o_owner_idx  (drr_owner[p]),
        .o_spending   (drr_spending[p]),
        .o_turn_ends  (drr_turn_ends[p]),
        .o_next       (drr_next[p])
    );
  end

  // Find the ingress ports whose source could bind a burst now, and the source and slot of each
  // port's offer: the next owner when the turn ends in this cycle, else the owner. Both sides are
  // judged from registers, and the end of the turn, which the charge decides late, only selects.
  always_comb begin
    for (int p = 0; p < NUM_DESTS; p++) begin
      logic  [NUM_SOURCES-1:0] next_src;
      logic  [NUM_SOURCES-1:0] owner_src;
      slot_t                   next_slot;
      slot_t                   owner_slot;
      next_src   = '0;
      owner_src  = '0;
      next_slot  = '0;
      owner_slot = '0;
      for (int i = 0; i < NUM_DESTS; i++) begin
        avail[p][i] = (|cand_r[p][i]) && !bound_r[xb_source_of(i)] && i_src_room[xb_source_of(i)] &&
            !i_src_hold[xb_source_of(i)];
        if (drr_next[p][i]) begin
          next_src[xb_source_of(i)] = 1'b1;
          next_slot = next_slot | slot_t'(xb_slot_of(i));
        end
        if (drr_owner_hot[p][i]) begin
          owner_src[xb_source_of(i)] = 1'b1;
          owner_slot = owner_slot | slot_t'(xb_slot_of(i));
        end
      end
      offer_next[p] = !drr_valid[p] || drr_turn_ends[p];
      offer_hit[p] = offer_next[p] ? ((drr_next[p] & avail[p]) != '0) :
          ((drr_owner_hot[p] & avail[p]) != '0);
      offer_src[p] = offer_next[p] ? next_src : owner_src;
      offer_slot[p] = offer_next[p] ? next_slot : owner_slot;
    end
  end

  // A sink that admits no burst, or whose burst ends this cycle because its port's arbiter moved
  // on, and that has room in its order queue offers one of its ports to the source of that
  // port's next owner. The handover binds the next burst in the cycle the previous one pushes its
  // marker, so that the sink loses one admission cycle between bursts.
  always_comb begin
    sink_handover = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (bound_r[s] && !owner_now[s] && i_src_room[s]) begin
        sink_handover[bsink_r[s]] = 1'b1;
      end
    end
  end

  always_comb begin
    sink_req = '0;
    for (int e = 0; e < NUM_SINKS; e++) begin
      for (int k = 0; k < 4; k++) begin
        if (((e != 0) && (e != LOCAL_SINK)) || (k == 0)) begin
          sink_req[e][k] = (!sink_bound_r[e] || sink_handover[e]) && turn_room[e] &&
              offer_hit[port_at(e, k)];
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_SINKS; e++) begin : g_sink_arb
    kus_rr_arb #(
        .N(4)
    ) u_rr (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (sink_req[e]),
        .i_advance  (sink_advance[e]),
        .o_grant    (sink_grant[e]),
        .o_grant_idx(sink_grant_idx[e])
    );
  end

  // A free source takes one of the sinks that offered and binds the burst
  always_comb begin
    src_req = '0;
    for (int e = 0; e < NUM_SINKS; e++) begin
      for (int k = 0; k < 4; k++) begin
        if (sink_grant[e][k]) begin
          for (int s = 0; s < NUM_SOURCES; s++) begin
            if (offer_src[port_at(e, k)][s]) src_req[s][e] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_src_arb
    kus_rr_arb #(
        .N(NUM_SINKS)
    ) u_rr (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (src_req[s]),
        .i_advance  (src_advance[s]),
        .o_grant    (src_grant[s]),
        .o_grant_idx(src_grant_idx[s])
    );
  end

  // Find the port and the ingress slot that each sink grants
  always_comb begin
    for (int e = 0; e < NUM_SINKS; e++) begin
      sink_port[e] = port_t'(port_at(e, int'(sink_grant_idx[e])));
      sink_slot[e] = '0;
      for (int k = 0; k < 4; k++) begin
        if ((((e != 0) && (e != LOCAL_SINK)) || (k == 0)) && sink_grant[e][k]) begin
          sink_slot[e] = sink_slot[e] | offer_slot[port_at(e, k)];
        end
      end
    end
  end

  always_comb begin
    bind_now     = '0;
    bind_sink    = '0;
    bind_port    = '0;
    bind_slot    = '0;
    sink_advance = '0;
    src_advance  = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int e = 0; e < NUM_SINKS; e++) begin
        if (src_grant[s][e] && !bound_r[s]) begin
          bind_now[s]     = 1'b1;
          bind_sink[s]    = src_grant_idx[s];
          bind_port[s]    = sink_port[e];
          bind_slot[s]    = sink_slot[e];
          sink_advance[e] = 1'b1;
          src_advance[s]  = 1'b1;
        end
      end
    end
  end

  // Tell each bound source whether it still owns its port
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      owner_now[s] = !drr_spending[bport_r[s]] &&
          drr_owner_hot[bport_r[s]][port_at(s, int'(bslot_r[s]))];
    end
  end

  // Select the heads of each burst's path, the next entry for the queue that the start register
  // pops in this cycle. Every select comes from a register.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (start_r[s] && (start_slot_r[s] == bslot_r[s]) && (start_dest_r[s] == bport_r[s]) &&
            (start_cls_r[s] == cls_e'(c))) begin
          path_valid[s][c] = i_next_valid[s][bslot_r[s]][bport_r[s]][c];
          path_head[s][c]  = i_next[s][bslot_r[s]][bport_r[s]][c];
        end else begin
          path_valid[s][c] = i_head_valid[s][bslot_r[s]][bport_r[s]][c];
          path_head[s][c]  = i_head[s][bslot_r[s]][bport_r[s]][c];
        end
      end
    end
  end

  // Find the bursts whose sink or source has other work waiting: another ingress port that
  // requests a port of the sink, or heads of the source for another port. A burst whose path
  // runs empty ends at once only then, and otherwise waits for its next head like a blocked
  // burst, so that a path fed at the rate of its sink keeps its burst.
  always_comb begin
    for (int e = 0; e < NUM_SINKS; e++) begin
      sink_wanted[e] = '0;
      for (int k = 0; k < 4; k++) begin
        if (((e != 0) && (e != LOCAL_SINK)) || (k == 0)) begin
          sink_wanted[e][k] = |drr_req[port_at(e, k)];
        end
      end
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      logic [3:0] others;
      others = sink_wanted[bsink_r[s]];
      others[bslot_of_port(bport_r[s])] = 1'b0;
      contested[s] = other_work_r[s] || (others != '0) ||
          ((drr_req[bport_r[s]] & ~drr_owner_hot[bport_r[s]]) != '0);
    end
  end

  // Admit one TLP per bound source, the first class of its path from the rotating pointer
  always_comb begin
    admit     = '0;
    admit_cls = '{default: CLS_P};
    admit_sel = '0;
    burst_end = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      int   p;
      int   k;
      int   i;
      logic found;
      p = int'(bport_r[s]);
      k = int'(bslot_r[s]);
      i = port_at(s, k);
      path_paid[s] = |paid_r[p][i];
      // The quantum ends the burst only when the source has TLPs for another port waiting
      // Count the reservation in progress with the burst's segments
      spent_sum[s] = spent_r[s] + (take_r[s] ? SPENT_W'(take_segs[s]) : '0);
      ahead_sum[s] = ahead_r[s] + (take_r[s] ? 6'(take_segs[s]) : '0);
      spent[s] = (spent_sum[s] >= SPENT_W'(quantum_r[p][i])) && other_work_r[s];
      ahead_ok[s] = (o_turn_valid[bsink_r[s]] && (o_turn_src[bsink_r[s]] == 2'(s))) ||
          (ahead_sum[s] < 6'(AHEAD_SEGS));
      // Admit while the queues have room for the start in the next cycle: the count with the
      // start register's start, less the commits and drops of this cycle and the next
      open_sum[s] = open_r[s] + OPEN_W'(start_r[s]);
      end_free[s] = i_end_valid[s] && i_end[s].report && (i_end[s].result != XFER_RETRY);
      open_ok[s] = (open_sum[s] < OPEN_W'(XFER_OPEN_MAX)) ||
          ((open_sum[s] == OPEN_W'(XFER_OPEN_MAX)) && (end_free[s] || i_end_next[s])) ||
          ((open_sum[s] == OPEN_W'(XFER_OPEN_MAX + 1)) && end_free[s] && i_end_next[s]);
      admit_go[s] = bound_r[s] && owner_now[s] && i_src_up[s] && i_src_room[s] &&
          !i_src_hold[s] && open_ok[s] && ahead_ok[s] && !spent[s];
      found = 1'b0;
      for (int n = 0; n < NUM_CLS; n++) begin
        int c;
        c = int'(cls_ptr_r[s]) + n;
        if (c >= NUM_CLS) begin
          c = c - NUM_CLS;
        end
        if (path_ok[s][c] && !found) begin
          found = 1'b1;
          admit_sel[s][c] = admit_go[s];
          admit_cls[s] = cls_e'(c);
        end
      end
      admit[s] = admit_go[s] && found;
      // End the burst when the arbiter moved on, the path has no head while other work waits,
      // or its heads have not been able to go for a few cycles (FIFO space, credits, a TLP
      // ending on the slot, an empty path) while the pipeline has room for the marker
      burst_quit[s] = !owner_now[s] || !i_src_up[s] || i_src_hold[s] || spent[s] ||
          (!(|path_valid[s]) && contested[s]);
      // Every term of burst_quit or of an empty path_ok stops the admission, so the burst end
      // needs no term of the admission itself
      burst_end[s] = bound_r[s] && (i_src_room[s] || spent[s]) &&
          (burst_quit[s] || (!(|path_ok[s]) && (wait_r[s] == WAIT_MAX)));
    end
  end

  // Find the ports that another ingress port than the owner could take now
  always_comb begin
    for (int p = 0; p < NUM_DESTS; p++) begin
      others_ready[p] = 1'b0;
      for (int j = 0; j < NUM_DESTS; j++) begin
        if ((in_idx_t'(j) != drr_owner[p]) && (|cand_r[p][j])) others_ready[p] = 1'b1;
      end
    end
  end

  // Reserve credits, FIFO space and deficit in the cycle after the admission, from the
  // reservation registers. The admission sees the counts less the reservation in progress. One
  // source at most takes a port, so the takes of the sources are merged with an OR.
  always_comb begin
    o_take      = '0;
    o_take_cr   = '0;
    o_take_segs = '0;
    drr_accept  = '0;
    drr_cost    = '0;
    for (int p = 0; p < NUM_DESTS; p++) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (take_r[s] && take_dest_r[s][p]) begin
          drr_accept[p] = 1'b1;
          drr_cost[p]   = drr_cost[p] | quantum_t'(take_segs[s]);
          for (int c = 0; c < NUM_CLS; c++) begin
            if (start_cls_r[s] == cls_e'(c)) begin
              o_take[p][c]      = 1'b1;
              o_take_cr[p][c]   = o_take_cr[p][c] | take_cr[s];
              o_take_segs[p][c] = o_take_segs[p][c] | take_segs[s];
            end
          end
        end
      end
    end
  end

  // End the turns of the arbiters
  always_comb begin
    drr_end = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      // A burst that only waited for FIFO space keeps its port's turn, because the space comes
      // back whatever the other ingress ports do; it is offered the sink again once it fits. So
      // does a burst out of credits while no other ingress port could go, which would otherwise
      // lose the rest of its deficit to a turn that nobody can use.
      if (burst_end[s] && owner_now[s] &&
          (burst_quit[s] || (!path_paid[s] && others_ready[bport_r[s]]))) begin
        drr_end[bport_r[s]] = 1'b1;
      end
    end
    // A port whose owner's source is busy with another burst passes its turn on, so that a free
    // sink is offered to another ingress port instead of waiting
    for (int e = 0; e < NUM_SINKS; e++) begin
      for (int k = 0; k < 4; k++) begin
        int p;
        int i;
        p = port_at(e, k);
        i = int'(drr_owner[p]);
        if ((((e != 0) && (e != LOCAL_SINK)) || (k == 0)) && !sink_bound_r[e] &&
            drr_valid[p] && bound_r[xb_source_of(
                i
            )] && ((drr_req[p] & ~(NUM_DESTS'(1) << i)) != '0)) begin
          drr_end[p] = 1'b1;
        end
      end
    end
    // An owner with no head that its partner's credits cover passes its turn on after a few
    // cycles when another ingress port could go, so that a class out of credits never holds
    // the port against the other classes
    for (int p = 0; p < NUM_DESTS; p++) begin
      int i;
      i = int'(drr_owner[p]);
      owner_stuck[p] = drr_valid[p] && !bound_r[xb_source_of(i)] && !(|paid_r[p][i]) &&
          others_ready[p];
      if (owner_stuck[p] && (stuck_r[p] == WAIT_MAX)) begin
        drr_end[p] = 1'b1;
      end
    end
  end

  // Register the ends of the turns, which come late in the cycle from the bursts. A turn that
  // ends anyway in this cycle drops its end, so that the end never meets the next owner.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drr_end_r <= '0;
    end else begin
      drr_end_r <= drr_end & ~drr_turn_ends;
    end
  end

  // Register the admitted TLP, or the marker that ends the burst, for the source. The push
  // register holds the three heads of the path and the one-hot select of the admitted class, so
  // that the class pick does not reach the wide head fields. A marker selects no head and
  // carries zeros.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r          <= '0;
      push_adm_r      <= '0;
      push_sel_r      <= '0;
      push_head_r     <= '0;
      push_arriving_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        push_r[s]            <= admit[s] || burst_end[s];
        push_adm_r[s]        <= '0;
        push_adm_r[s].marker <= !admit[s];
        push_adm_r[s].sink   <= bsink_r[s];
        push_adm_r[s].port   <= bport_r[s];
        push_adm_r[s].slot   <= bslot_r[s];
        push_adm_r[s].cls    <= admit_cls[s];
        push_sel_r[s]        <= admit_sel[s];
        push_head_r[s]       <= path_head[s];
        push_arriving_r[s]   <= path_arriving[s];
      end
    end
  end

  // Take the admitted head from the push register, two gates behind it
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      push_head[s]     = '0;
      o_push_adm[s]    = push_adm_r[s];
      o_push_adm[s].ct = 1'b0;
      for (int c = 0; c < NUM_CLS; c++) begin
        if (push_sel_r[s][c]) begin
          push_head[s]     = push_head[s] | push_head_r[s][c];
          o_push_adm[s].ct = o_push_adm[s].ct | push_arriving_r[s][c];
        end
      end
      o_push_adm[s].hid        = push_head[s].hid;
      o_push_adm[s].segs       = push_head[s].segs;
      o_push_adm[s].data_cr    = push_head[s].data_cr;
      o_push_adm[s].disp       = push_head[s].disp;
      o_push_adm[s].t0_convert = push_head[s].t0_convert;
    end
  end

  assign o_push = push_r;

  // Count the transfers open in the queues of each source as the queues do, from the start that
  // reaches them to its end. A retry ends every open transfer, and a source in reset has none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        logic opened;
        logic closed;
        opened = start_r[s];
        closed = i_end_valid[s] && i_end[s].report;
        if (!i_src_up[s] || (closed && (i_end[s].result == XFER_RETRY))) begin
          open_r[s] <= '0;
        end else if (opened) begin
          open_r[s] <= open_r[s] + OPEN_W'(1) - OPEN_W'(closed);
        end else begin
          open_r[s] <= open_r[s] - OPEN_W'(closed);
        end
      end
    end
  end

  // Register the starts toward the queues. A start admitted in the cycle of its source's retry is
  // dropped, because its source cancels it and the retry must find the queues without it.
  // The reservation registers keep a cancelled admission, whose source releases it at its end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r      <= '0;
      start_slot_r <= '0;
      start_dest_r <= '0;
      start_cls_r  <= '{default: CLS_P};
      take_r       <= '0;
      take_dest_r  <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        start_r[s]      <= admit[s] && !i_src_retry_now[s];
        // Decode the reservation's port into its register, off the path of the charge
        for (int p = 0; p < NUM_DESTS; p++) begin
          take_dest_r[s][p] <= (bport_r[s] == port_t'(p));
        end
        start_slot_r[s] <= bslot_r[s];
        start_dest_r[s] <= bport_r[s];
        start_cls_r[s]  <= admit_cls[s];
        take_r[s]       <= admit[s];
      end
    end
  end

  // Take the reservation's credits and segments from the push register, which holds the same
  // admission, selected by the start register's class so that the charge does not wait for the
  // wide select of the heads
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      take_cr[s]   = take_r[s] ? push_head_r[s][start_cls_r[s]].data_cr : '0;
      take_segs[s] = take_r[s] ? push_head_r[s][start_cls_r[s]].segs : '0;
    end
  end

  always_comb begin
    o_dest_inflight = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      o_xfer_start[s] = start_r[s];
      o_xfer_slot[s]  = start_slot_r[s];
      o_xfer_dest[s]  = start_dest_r[s];
      o_xfer_cls[s]   = start_cls_r[s];
      if (start_r[s]) o_dest_inflight[start_dest_r[s]] = 1'b1;
    end
  end

  // Bind and release bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sink_bound_r <= '0;
      bound_r      <= '0;
      bsink_r      <= '0;
      bslot_r      <= '0;
      bport_r      <= '0;
      cls_ptr_r    <= '0;
      wait_r       <= '0;
      ahead_r      <= '0;
      spent_r      <= '0;
      other_work_r <= '0;
      stuck_r      <= '0;
    end else begin
      // Count the cycles in which each port's owner could not go while another could, and start
      // again when the count ends the turn and when the turn ends
      for (int p = 0; p < NUM_DESTS; p++) begin
        if (!owner_stuck[p] || (stuck_r[p] == WAIT_MAX) || drr_turn_ends[p]) begin
          stuck_r[p] <= '0;
        end else begin
          stuck_r[p] <= stuck_r[p] + 1'b1;
        end
      end
      // Release ending bursts before binding new ones, since a handover does both on one sink
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (!bind_now[s] && burst_end[s]) begin
          bound_r[s]               <= 1'b0;
          sink_bound_r[bsink_r[s]] <= 1'b0;
        end
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (bind_now[s]) begin
          bound_r[s]                 <= 1'b1;
          bsink_r[s]                 <= bind_sink[s];
          bport_r[s]                 <= bind_port[s];
          bslot_r[s]                 <= bind_slot[s];
          sink_bound_r[bind_sink[s]] <= 1'b1;
        end
        if (admit[s]) begin
          cls_ptr_r[s] <= (admit_cls[s] == CLS_CPL) ? 2'd0 : 2'(admit_cls[s]) + 2'd1;
        end
        // Count the segments of the burst against its quantum, so that a source whose path
        // the arbiter keeps granting still lets its other sinks in
        other_work_r[s] <= 1'b0;
        for (int k = 0; k < STACK_SLOTS; k++) begin
          for (int p = 0; p < NUM_DESTS; p++) begin
            if ((port_t'(p) != bport_r[s]) && (|view_valid[s][k][p])) other_work_r[s] <= 1'b1;
          end
        end
        // Both counts are taken from the reservation registers, a cycle after the admission.
        if (bind_now[s]) begin
          spent_r[s] <= '0;
        end else if (take_r[s] && (spent_r[s] < SPENT_W'(512))) begin
          spent_r[s] <= spent_r[s] + SPENT_W'(take_segs[s]);
        end
        // Count the segments a burst admits before its sink's turn comes
        if (bind_now[s]) begin
          ahead_r[s] <= '0;
        end else if (take_r[s] && (ahead_r[s] < 6'(AHEAD_SEGS))) begin
          ahead_r[s] <= ahead_r[s] + 6'(take_segs[s]);
        end
        // Count the cycles in which a bound burst could admit nothing
        if (!bound_r[s] || admit[s] || !i_src_room[s] || !open_ok[s] || !ahead_ok[s]) begin
          wait_r[s] <= '0;
        end else if (wait_r[s] != WAIT_MAX) begin
          wait_r[s] <= wait_r[s] + 1'b1;
        end
      end
    end
  end

  // Order of the bursts at each sink: pushed at the bind, popped by the burst's marker
  kus_xbar_turn #(
      .NUM_SINKS (NUM_SINKS),
      .TURN_DEPTH(TURN_DEPTH)
  ) u_turn (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bind     (bind_now),
      .i_bind_sink(bind_sink),
      .i_pop      (i_turn_pop),
      .o_room     (turn_room),
      .o_valid    (o_turn_valid),
      .o_src      (o_turn_src)
  );

  always_comb begin
    for (int e = 0; e < NUM_SINKS; e++) begin
      o_sink_busy[e] = sink_bound_r[e] || o_turn_valid[e];
    end
  end

  assign o_src_bound = bound_r;

  // Assertions
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_checks
    a_admit_on_valid_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        admit[s] |-> view_valid[s][bslot_r[s]][bport_r[s]][admit_cls[s]]);

    // The next entry is taken only for the queue the start register pops
    a_next_only_behind_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (admit[s] && !(start_r[s] && (start_slot_r[s] == bslot_r[s]) &&
                       (start_dest_r[s] == bport_r[s]) && (start_cls_r[s] == admit_cls[s]))) |->
        i_head_valid[s][bslot_r[s]][bport_r[s]][admit_cls[s]]);

    a_one_offer_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(src_grant[s]));

    a_handover_ends_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bound_r[s] && !owner_now[s] && i_src_room[s]) |-> burst_end[s]);

    a_admit_when_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        admit[s] |-> (bound_r[s] && sink_bound_r[bsink_r[s]] && i_src_room[s]));

    a_open_within_queue_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r[s] <= OPEN_W'(XFER_OPEN_MAX));

    a_take_port_decoded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_r[s] |-> (take_dest_r[s] == (NUM_DESTS'(1) << start_dest_r[s])));

    // A burst is bound on its port's next owner, so its first admission finds its turn
    a_bind_on_next_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bind_now[s] |=> drr_owner_hot[bport_r[s]][port_at(
        s, int'(bslot_r[s])
    )]);

  end

  // A charge that ends a turn is never met by a release of it, so the look-ahead pick holds
  for (genvar p = 0; p < NUM_DESTS; p++) begin : g_turn_checks
    a_spending_not_released :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drr_spending[p] |-> !drr_end[p]);
  end

  a_local_never_cut_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_push_adm[LOCAL_SOURCE].ct);

  for (genvar e = 0; e < NUM_SINKS; e++) begin : g_sink_checks
    a_one_burst_per_sink :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          bound_r[3] && (bsink_r[3] == 2'(e)),
          bound_r[2] && (bsink_r[2] == 2'(e)),
          bound_r[1] && (bsink_r[1] == 2'(e)),
          bound_r[0] && (bsink_r[0] == 2'(e))
        }
    ));

  end

  for (genvar p = 0; p < NUM_DESTS; p++) begin : g_port_checks
    // One source admits toward a port in a cycle, so one reservation per port and class
    a_one_admission_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          admit[3] && (bport_r[3] == port_t'(p)),
          admit[2] && (bport_r[2] == port_t'(p)),
          admit[1] && (bport_r[1] == port_t'(p)),
          admit[0] && (bport_r[0] == port_t'(p))
        }
    ));
  end

endmodule
