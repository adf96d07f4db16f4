// Decision stage and append of kus_voq

module kus_voq_dec
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_SLOTS = 4,
    parameter bit LOCAL = 1'b0,
    parameter int HDR_ENTRIES = HDR_ENTRIES_MAX,
    parameter int NUM_QUEUES = 120,
    parameter int NODE_W = 10,
    localparam int NUM_PATHS = NUM_QUEUES / NUM_CLS,
    localparam int PATH_W = $clog2(NUM_PATHS),
    localparam int Q_W = $clog2(NUM_QUEUES)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_dec_valid,
    input  rt_dec_t                     i_dec,
    output logic                        o_dec_ready,
    // bad reports held for decisions still to come
    input  logic      [HDR_ENTRIES-1:0] i_pending_bad,
    input  logic                        i_bad_to_pending,
    input  hid_t                        i_bad_hid,
    // state that holds or redirects the decision
    input  logic      [  NUM_DESTS-1:0] i_flush,
    input  logic                        i_hold,
    input  logic                        i_free_room,
    // the walk's pop, which takes the append and the free of this cycle
    input  logic                        i_walk_go,
    input  logic                        i_walk_move,
    input  voq_node_t                   i_walk_info,
    input  logic      [     NODE_W-1:0] i_walk_node,
    input  logic      [        Q_W-1:0] i_walk_app_q,
    input  logic      [     PATH_W-1:0] i_walk_app_path,
    // broadcast copies
    input  logic                        i_bc_active,
    input  logic                        i_bc_first,
    input  logic                        i_bc_none,
    input  logic                        i_bc_room,
    input  logic                        i_bc_last,
    input  port_t                       i_bc_dest,
    input  logic                        i_bc_group,
    input  logic      [     NODE_W-1:0] i_bc_spare_node,
    output logic                        o_bc_start,
    output logic                        o_spare_take,
    // the decision in the stage register and what happens to it
    output logic                        o_valid,
    output hid_t                        o_hid,
    output logic                        o_bcast,
    output port_t                       o_dest,
    output logic                        o_pending_bad,
    output logic                        o_free,
    output logic                        o_append,
    output logic                        o_done,
    // the appended node, with its stamp and ID table lookup
    input  voq_seq_t                    i_app_seq,
    input  logic                        i_app_untracked,
    output logic                        o_app_valid,
    output logic      [ NUM_QUEUES-1:0] o_app_qsel,
    output logic      [  NUM_PATHS-1:0] o_app_psel,
    output logic      [     NODE_W-1:0] o_app_node,
    output voq_node_t                   o_app_info,
    output logic                        o_app_posted,
    output logic      [           15:0] o_app_id
);

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [$clog2(HDR_ENTRIES)-1:0] entry_t;
  typedef logic [Q_W-1:0] qidx_t;
  typedef logic [PATH_W-1:0] path_t;

  rt_dec_t   dec_r;
  logic      valid_r;
  logic      pending_bad_r;
  qidx_t     q_r;
  path_t     path_r;
  qidx_t     move_q_r;
  path_t     move_path_r;
  slot_t     slot_in;
  logic      flushed;
  logic      np_move;
  voq_node_t app_base;

  // A header number is sized for the full build, and a reduced build reads its low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(hid_t hid);
    return entry_t'(hid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take a decision into the stage register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      dec_r   <= '0;
    end else if (o_dec_ready) begin
      valid_r <= i_dec_valid;
      if (i_dec_valid) begin
        dec_r <= i_dec;
      end
    end
  end

  // Look up the queues of a decision and its pending bad report as it enters the stage, and
  // follow later reports for it while it waits there
  assign slot_in = (NUM_SLOTS > 1) ? i_dec.slot : slot_t'(0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_bad_r <= 1'b0;
      q_r           <= '0;
      path_r        <= '0;
      move_q_r      <= '0;
      move_path_r   <= '0;
    end else if (o_dec_ready) begin
      pending_bad_r <= i_pending_bad[entry_of(
          i_dec.hid
      )] || (i_bad_to_pending && (i_bad_hid == i_dec.hid));
      q_r <= qidx_t'(voq_queue_of(NUM_SLOTS, slot_in, i_dec.dest, i_dec.cls));
      path_r <= path_t'(voq_path_of(NUM_SLOTS, slot_in, i_dec.dest));
      move_q_r <= qidx_t'(voq_queue_of(NUM_SLOTS, slot_in, port_t'(LOCAL_PORT), CLS_NP));
      move_path_r <= path_t'(voq_path_of(NUM_SLOTS, slot_in, port_t'(LOCAL_PORT)));
    end else if (i_bad_to_pending && valid_r && (dec_r.hid == i_bad_hid)) begin
      pending_bad_r <= 1'b1;
    end
  end

  assign o_valid       = valid_r;
  assign o_hid         = dec_r.hid;
  assign o_bcast       = dec_r.bcast;
  assign o_dest        = dec_r.dest;
  assign o_pending_bad = pending_bad_r;

  // Classify the decision in the stage register
  assign flushed       = (dec_r.dest != port_t'(LOCAL_PORT)) && i_flush[dec_r.dest];
  assign np_move       = flushed && !LOCAL && (dec_r.cls == CLS_NP);

  // Decide what the decision stage does this cycle. Nothing is appended during a rollback.
  always_comb begin
    o_free       = 1'b0;
    o_append     = 1'b0;
    o_bc_start   = 1'b0;
    o_spare_take = 1'b0;
    o_done       = 1'b0;
    if (valid_r && !i_hold) begin
      if (pending_bad_r || dec_r.drop || (dec_r.bcast && !i_bc_active && i_bc_none) ||
          (flushed && !np_move && !dec_r.bcast)) begin
        o_free = i_free_room && !(i_walk_go && !i_walk_move);
        o_done = o_free;
      end else if (dec_r.bcast && !i_bc_active) begin
        o_bc_start = i_bc_room;
      end else if (dec_r.bcast) begin
        o_append     = !(i_walk_go && i_walk_move);
        o_spare_take = o_append && !i_bc_first;
        o_done       = o_append && i_bc_last;
      end else begin
        o_append = !(i_walk_go && i_walk_move);
        o_done   = o_append;
      end
    end
  end

  assign o_dec_ready = !valid_r || o_done;

  // Build the appended node
  always_comb begin
    o_app_valid = 1'b0;
    app_base    = '0;
    o_app_node  = '0;
    if (i_walk_go && i_walk_move) begin
      o_app_valid   = 1'b1;
      app_base      = i_walk_info;
      app_base.dest = port_t'(LOCAL_PORT);
      app_base.disp = DISP_UR;
      o_app_node    = i_walk_node;
    end else if (o_append) begin
      o_app_valid         = 1'b1;
      app_base.hid        = dec_r.hid;
      app_base.slot       = (NUM_SLOTS > 1) ? dec_r.slot : slot_t'(0);
      app_base.dest       = dec_r.dest;
      app_base.cls        = dec_r.cls;
      app_base.segs       = dec_r.segs;
      app_base.data_cr    = dec_r.data_cr;
      app_base.disp       = dec_r.disp;
      app_base.t0_convert = dec_r.t0_convert;
      app_base.ro         = dec_r.ro;
      app_base.ido        = dec_r.ido;
      app_base.order_id   = dec_r.order_id;
      o_app_node          = node_t'(dec_r.hid);
      if (dec_r.bcast) begin
        app_base.dest  = i_bc_dest;
        app_base.cls   = CLS_P;
        app_base.bcast = 1'b1;
        app_base.group = i_bc_group;
        if (!i_bc_first) begin
          o_app_node = i_bc_spare_node;
        end
      end else if (np_move) begin
        app_base.dest = port_t'(LOCAL_PORT);
        app_base.disp = DISP_UR;
      end
    end
  end

  // Select the appended queue and path one-hot from registered numbers and the broadcast's port,
  // so that no queue number is computed in the cycle of the append
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic bc_hit;
      bc_hit = ((NUM_SLOTS == 1) || (dec_r.slot == slot_t'((q / NUM_CLS) / NUM_DESTS))) &&
          (i_bc_dest == port_t'((q / NUM_CLS) % NUM_DESTS)) && (cls_e'(q % NUM_CLS) == CLS_P);
      if (i_walk_go && i_walk_move) begin
        o_app_qsel[q] = (i_walk_app_q == qidx_t'(q));
      end else if (dec_r.bcast) begin
        o_app_qsel[q] = bc_hit;
      end else if (np_move) begin
        o_app_qsel[q] = (move_q_r == qidx_t'(q));
      end else begin
        o_app_qsel[q] = (q_r == qidx_t'(q));
      end
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic bc_hit;
      bc_hit = ((NUM_SLOTS == 1) || (dec_r.slot == slot_t'(p / NUM_DESTS))) &&
          (i_bc_dest == port_t'(p % NUM_DESTS));
      if (i_walk_go && i_walk_move) begin
        o_app_psel[p] = (i_walk_app_path == path_t'(p));
      end else if (dec_r.bcast) begin
        o_app_psel[p] = bc_hit;
      end else if (np_move) begin
        o_app_psel[p] = (move_path_r == path_t'(p));
      end else begin
        o_app_psel[p] = (path_r == path_t'(p));
      end
    end
  end

  always_comb begin
    o_app_info           = app_base;
    o_app_info.seq       = i_app_seq;
    o_app_info.untracked = (app_base.cls == CLS_P) && i_app_untracked;
  end

  assign o_app_posted = (app_base.cls == CLS_P);
  assign o_app_id     = app_base.order_id;

  // Assertions
  a_pending_bad_followed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r |-> (pending_bad_r == i_pending_bad[entry_of(
      dec_r.hid
  )]));

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r |-> (int'(dec_r.slot) < NUM_SLOTS) && (int'(dec_r.dest) < NUM_DESTS));

  a_app_selects_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_app_valid |->
      ((o_app_qsel == (NUM_QUEUES'(1) << voq_queue_of(
      NUM_SLOTS, app_base.slot, app_base.dest, app_base.cls
  ))) && (o_app_psel == (NUM_PATHS'(1) << voq_path_of(
      NUM_SLOTS, app_base.slot, app_base.dest
  )))));

endmodule
