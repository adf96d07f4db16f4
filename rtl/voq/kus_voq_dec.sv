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
    localparam int NUM_PATHS = NUM_QUEUES / NUM_CLS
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
    input  logic      [ NUM_QUEUES-1:0] i_walk_app_qsel,
    input  logic      [  NUM_PATHS-1:0] i_walk_app_psel,
    // broadcast copies
    input  logic                        i_bc_active,
    input  logic                        i_bc_first,
    input  logic                        i_bc_none,
    input  logic                        i_bc_room,
    input  logic                        i_bc_last,
    input  port_t                       i_bc_dest,
    input  logic      [  NUM_DESTS-1:0] i_bc_dest_sel,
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
    // the posted numbers of every path and the ID table lookup of the decision's ID
    input  voq_seq_t  [  NUM_PATHS-1:0] i_path_seq,
    input  logic      [  NUM_PATHS-1:0] i_untracked,
    // the appended node, and the posted entry that the ID table counts
    output logic                        o_app_valid,
    output logic      [ NUM_QUEUES-1:0] o_app_qsel,
    output logic      [     NODE_W-1:0] o_app_node,
    output voq_node_t                   o_app_info,
    output logic                        o_track,
    output logic      [  NUM_PATHS-1:0] o_track_psel,
    output logic      [           15:0] o_track_id
);

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [$clog2(HDR_ENTRIES)-1:0] entry_t;

  rt_dec_t                    dec_r;
  logic                       valid_r;
  logic                       pending_bad_r;
  logic      [ NUM_SLOTS-1:0] slot_sel_r;
  logic      [ NUM_DESTS-1:0] dest_sel_r;
  logic      [NUM_QUEUES-1:0] qsel_r;
  logic      [ NUM_PATHS-1:0] psel_r;
  logic      [NUM_QUEUES-1:0] move_qsel_r;
  logic      [ NUM_PATHS-1:0] move_psel_r;
  slot_t                      slot_in;
  logic                       flushed;
  logic                       np_move;
  logic                       posted;
  logic                       walk_app;
  logic      [NUM_QUEUES-1:0] bc_qsel;
  logic      [ NUM_PATHS-1:0] bc_psel;
  voq_seq_t                   seq_dec;
  voq_seq_t                   seq_move;
  voq_seq_t                   seq_bc;
  voq_seq_t                   seq_walk;
  logic                       untracked_dec;
  logic                       untracked_bc;
  voq_node_t                  app_base;

  // A header number is sized for the full build, and a reduced build reads its low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(hid_t hid);
    return entry_t'(hid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot, port and class of queue q and of path p
  function automatic int slot_of_queue(int q);
    return (NUM_SLOTS > 1) ? q / (NUM_DESTS * NUM_CLS) : 0;
  endfunction

  function automatic int dest_of_queue(int q);
    return (q / NUM_CLS) % NUM_DESTS;
  endfunction

  function automatic int slot_of_path(int p);
    return (NUM_SLOTS > 1) ? p / NUM_DESTS : 0;
  endfunction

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

  // Decode the queues and paths of a decision one-hot and look up its pending bad report as it
  // enters the stage, so that the append only picks among registered selects. Later reports for
  // the decision are followed while it waits in the stage.
  assign slot_in = (NUM_SLOTS > 1) ? i_dec.slot : slot_t'(0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_bad_r <= 1'b0;
      slot_sel_r    <= '0;
      dest_sel_r    <= '0;
      qsel_r        <= '0;
      psel_r        <= '0;
      move_qsel_r   <= '0;
      move_psel_r   <= '0;
    end else if (o_dec_ready) begin
      pending_bad_r <= i_pending_bad[entry_of(
          i_dec.hid
      )] || (i_bad_to_pending && (i_bad_hid == i_dec.hid));
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_sel_r[s] <= (slot_in == slot_t'(s));
      end
      for (int d = 0; d < NUM_DESTS; d++) begin
        dest_sel_r[d] <= (i_dec.dest == port_t'(d));
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        qsel_r[q] <= (slot_in == slot_t'(slot_of_queue(
            q
        ))) && (i_dec.dest == port_t'(dest_of_queue(
            q
        ))) && (i_dec.cls == cls_e'(q % NUM_CLS));
        move_qsel_r[q] <= (slot_in == slot_t'(slot_of_queue(
            q
        ))) && (dest_of_queue(
            q
        ) == LOCAL_PORT) && (q % NUM_CLS == int'(CLS_NP));
      end
      for (int p = 0; p < NUM_PATHS; p++) begin
        psel_r[p] <= (slot_in == slot_t'(slot_of_path(
            p
        ))) && (i_dec.dest == port_t'(p % NUM_DESTS));
        move_psel_r[p] <= (slot_in == slot_t'(slot_of_path(p))) && (p % NUM_DESTS == LOCAL_PORT);
      end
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
  assign flushed       = |(dest_sel_r & i_flush & ~(NUM_DESTS'(1) << LOCAL_PORT));
  assign np_move       = flushed && !LOCAL && (dec_r.cls == CLS_NP);
  assign posted        = (dec_r.cls == CLS_P);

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
  assign walk_app    = i_walk_go && i_walk_move;

  // Queue and path of the current broadcast copy
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bc_qsel[q] = slot_sel_r[slot_of_queue(q)] && i_bc_dest_sel[dest_of_queue(q)] &&
          (q % NUM_CLS == int'(CLS_P));
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      bc_psel[p] = slot_sel_r[slot_of_path(p)] && i_bc_dest_sel[p%NUM_DESTS];
    end
  end

  // Read the posted number and the ID table lookup of every path the append can take, so that
  // the late decision only picks among the results
  always_comb begin
    seq_dec       = '0;
    seq_move      = '0;
    seq_bc        = '0;
    seq_walk      = '0;
    untracked_dec = 1'b0;
    untracked_bc  = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      seq_dec       = seq_dec | (i_path_seq[p] & {VOQ_SEQ_W{psel_r[p]}});
      seq_move      = seq_move | (i_path_seq[p] & {VOQ_SEQ_W{move_psel_r[p]}});
      seq_bc        = seq_bc | (i_path_seq[p] & {VOQ_SEQ_W{bc_psel[p]}});
      seq_walk      = seq_walk | (i_path_seq[p] & {VOQ_SEQ_W{i_walk_app_psel[p]}});
      untracked_dec = untracked_dec || (psel_r[p] && i_untracked[p]);
      untracked_bc  = untracked_bc || (bc_psel[p] && i_untracked[p]);
    end
  end

  // Build the appended node. A moved request is a non-posted entry and is never tracked.
  always_comb begin
    app_base            = '0;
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
    app_base.seq        = seq_dec;
    app_base.untracked  = posted && untracked_dec;
    o_app_node          = node_t'(dec_r.hid);
    if (dec_r.bcast) begin
      app_base.dest      = i_bc_dest;
      app_base.cls       = CLS_P;
      app_base.bcast     = 1'b1;
      app_base.group     = i_bc_group;
      app_base.seq       = seq_bc;
      app_base.untracked = untracked_bc;
      if (!i_bc_first) begin
        o_app_node = i_bc_spare_node;
      end
    end else if (np_move) begin
      app_base.dest = port_t'(LOCAL_PORT);
      app_base.disp = DISP_UR;
      app_base.seq  = seq_move;
    end
    o_app_info = app_base;
    if (walk_app) begin
      o_app_info           = i_walk_info;
      o_app_info.dest      = port_t'(LOCAL_PORT);
      o_app_info.disp      = DISP_UR;
      o_app_info.seq       = seq_walk;
      o_app_info.untracked = 1'b0;
      o_app_node           = i_walk_node;
    end
  end

  assign o_app_valid = walk_app || o_append;

  // Select the appended queue one-hot from the registered selects, with the late decision last
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_app_qsel[q] = (walk_app && i_walk_app_qsel[q]) ||
          (o_append && (dec_r.bcast ? bc_qsel[q] : (np_move ? move_qsel_r[q] : qsel_r[q])));
    end
  end

  // Posted entries of a decision, a broadcast copy among them, enter the ID table of their path
  assign o_track      = o_append && (dec_r.bcast || posted);
  assign o_track_psel = dec_r.bcast ? bc_psel : psel_r;
  assign o_track_id   = dec_r.order_id;

  // Assertions
  a_pending_bad_followed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r |-> (pending_bad_r == i_pending_bad[entry_of(
      dec_r.hid
  )]));

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r |-> (int'(dec_r.slot) < NUM_SLOTS) && (int'(dec_r.dest) < NUM_DESTS));

  a_app_select_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_app_valid |->
      (o_app_qsel == (NUM_QUEUES'(1) << voq_queue_of(
      NUM_SLOTS, o_app_info.slot, o_app_info.dest, o_app_info.cls
  ))));

  a_track_select_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_track |->
      (o_track_psel == (NUM_PATHS'(1) << voq_path_of(
      NUM_SLOTS, o_app_info.slot, o_app_info.dest
  ))));

  a_walk_app_never_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_app |-> (i_walk_info.cls == CLS_NP));

endmodule
