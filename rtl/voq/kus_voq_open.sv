// Open transfers of kus_voq: started entries in order, their ends and the rollback of a retry

module kus_voq_open
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_QUEUES = 120,
    parameter int NUM_PATHS = 40,
    parameter int NODES = 752,
    localparam int NODE_W = $clog2(NODES),
    localparam int Q_W = $clog2(NUM_QUEUES)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // a start adds the youngest transfer
    input  logic                       i_start,
    input  logic      [       Q_W-1:0] i_start_q,
    // path of a posted start, one-hot, and the stamp of that entry
    input  logic      [ NUM_PATHS-1:0] i_start_posted,
    input  voq_seq_t                   i_start_seq,
    input  logic      [    NODE_W-1:0] i_start_node,
    input  voq_node_t                  i_start_info,
    // an end takes the oldest
    input  logic                       i_end,
    input  xfer_end_e                  i_result,
    // a bad report marks every open transfer of its header entry
    input  logic                       i_bad,
    input  hid_t                       i_bad_hid,
    output logic                       o_bad_hit,
    // the oldest leaves for good (commit, drop, or a bad one rolled back)
    output logic                       o_rel_valid,
    output logic      [    NODE_W-1:0] o_rel_node,
    output voq_node_t                  o_rel_info,
    // rollback: the youngest goes back in front of its queue, one per cycle
    output logic                       o_rollback,
    output logic                       o_rolling,
    output logic                       o_pushf,
    output logic      [       Q_W-1:0] o_pushf_q,
    output logic      [NUM_QUEUES-1:0] o_pushf_sel,
    output logic      [    NODE_W-1:0] o_pushf_node,
    output voq_node_t                  o_pushf_info,
    // state for ordering and flush
    output logic                       o_empty,
    output logic      [ NUM_PATHS-1:0] o_posted_valid,
    output voq_seq_t  [ NUM_PATHS-1:0] o_posted_seq,
    output logic      [ NUM_DESTS-1:0] o_dest_busy
);

  localparam int N = XFER_OPEN_MAX;
  localparam int IX_W = $clog2(N);
  localparam int CNT_W = $clog2(N + 1);

  typedef logic [IX_W-1:0] ix_t;

  logic      [    NODE_W-1:0] node_r           [N];
  logic      [       Q_W-1:0] q_r              [N];
  voq_node_t                  info_r           [N];
  logic      [         N-1:0] bad_r;
  logic      [         N-1:0] live_r;
  logic      [         N-1:0] live_nxt;
  logic      [         N-1:0] live_keep;
  logic      [         N-1:0] live_end;
  ix_t                        rd_nxt;
  ix_t                        wr_nxt;
  logic      [         N-1:0] rd_sel_r;
  logic      [         N-1:0] young_sel_r;
  logic      [         N-1:0] upper_keep_r;
  logic      [         N-1:0] upper_end_r;
  logic      [ NUM_PATHS-1:0] posted_valid_nxt;
  voq_seq_t  [ NUM_PATHS-1:0] posted_seq_nxt;
  // Path of each open posted entry, one-hot, and zero for the other classes
  logic      [ NUM_PATHS-1:0] posted_path_r    [N];
  ix_t                        rd_r;
  ix_t                        wr_r;
  logic      [     CNT_W-1:0] cnt_r;
  logic                       rb_r;
  logic                       rb_wait_r;
  ix_t                        youngest;
  ix_t                        oldest;
  logic                       end_release;
  logic                       rb_step;
  logic      [         N-1:0] hit;

  // Entry that the next step of a rollback puts back or releases, taken a cycle ahead
  ix_t                        rb_ix;
  logic      [    NODE_W-1:0] rb_node_r;
  logic      [       Q_W-1:0] rb_q_r;
  logic      [NUM_QUEUES-1:0] rb_qsel_r;
  voq_node_t                  rb_info_r;
  logic                       rb_bad_r;

  assign oldest      = rd_r;
  assign youngest    = wr_r - 1'b1;

  // A retry ends the oldest and rolls back every open transfer, the youngest first, after one
  // cycle that lets the node loads in flight land
  assign end_release = i_end && (i_result != XFER_RETRY);
  assign rb_step     = rb_r && !rb_wait_r && (cnt_r != '0);

  // Take the entry of the next rollback step into registers, so that the push in front starts
  // from a register. The youngest is taken in the cycle that waits for the loads, and each step
  // takes the one below it. Starts, ends and bad reports stand still during a rollback.
  assign rb_ix       = rb_step ? (wr_r - ix_t'(2)) : youngest;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_q_r    <= '0;
      rb_qsel_r <= '0;
      rb_bad_r  <= 1'b0;
    end else if (rb_r) begin
      rb_q_r   <= q_r[rb_ix];
      rb_bad_r <= bad_r[rb_ix];
      for (int q = 0; q < NUM_QUEUES; q++) begin
        rb_qsel_r[q] <= (q_r[rb_ix] == Q_W'(q));
      end
    end
  end

  // Node and information need no reset, they are used only in a rollback step
  always_ff @(posedge i_clk) begin
    if (rb_r) begin
      rb_node_r <= node_r[rb_ix];
      rb_info_r <= info_r[rb_ix];
    end
  end

  // Release the oldest at a commit or drop, or the entry of a rollback step that was reported
  // bad, and push the others back in front. No end falls in a rollback, so the rollback step
  // does not wait for the crossbar's end.
  always_comb begin
    o_rel_valid  = end_release || (rb_step && rb_bad_r);
    o_rel_node   = rb_r ? rb_node_r : node_r[oldest];
    o_rel_info   = rb_r ? rb_info_r : info_r[oldest];
    o_pushf      = rb_step && !rb_bad_r;
    o_pushf_q    = rb_q_r;
    o_pushf_node = rb_node_r;
    o_pushf_info = rb_info_r;
    o_pushf_sel  = rb_qsel_r & {NUM_QUEUES{o_pushf}};
  end

  assign o_rollback = rb_r || (i_end && (i_result == XFER_RETRY));
  assign o_rolling  = rb_r;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      hit[i] = i_bad && (info_r[i].hid == i_bad_hid) && live_r[i];
    end
  end

  assign o_bad_hit = |hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r      <= '0;
      wr_r      <= '0;
      cnt_r     <= '0;
      rb_r      <= 1'b0;
      rb_wait_r <= 1'b0;
      bad_r     <= '0;
      live_r    <= '0;
    end else begin
      logic [CNT_W-1:0] c;
      c = cnt_r;
      bad_r <= bad_r | hit;
      if (end_release) begin
        rd_r <= rd_r + 1'b1;
        c = c - 1'b1;
      end
      if (i_end && (i_result == XFER_RETRY)) begin
        rb_r      <= 1'b1;
        rb_wait_r <= 1'b1;
      end else if (rb_r) begin
        rb_wait_r <= 1'b0;
        if (rb_step) begin
          wr_r <= youngest;
          c = c - 1'b1;
        end
        if ((cnt_r == '0) || (rb_step && (cnt_r == CNT_W'(1)))) begin
          rb_r <= 1'b0;
        end
      end
      if (i_start) begin
        posted_path_r[wr_r] <= i_start_posted;
        node_r[wr_r]        <= i_start_node;
        q_r[wr_r]           <= i_start_q;
        info_r[wr_r]        <= i_start_info;
        bad_r[wr_r]         <= 1'b0;
        wr_r                <= wr_r + 1'b1;
        c = c + 1'b1;
      end
      cnt_r  <= c;
      live_r <= live_nxt;
      if (i_start) live_r[wr_r] <= 1'b1;
    end
  end

  // Ports with open transfers
  always_comb begin
    o_dest_busy = '0;
    for (int i = 0; i < N; i++) begin
      if (live_r[i]) o_dest_busy[info_r[i].dest] = 1'b1;
    end
  end

  // Entries at or after a read pointer
  function automatic logic [N-1:0] upper_of(ix_t rd);
    logic [N-1:0] upper;
    for (int i = 0; i < N; i++) begin
      upper[i] = (ix_t'(i) >= rd);
    end
    return upper;
  endfunction

  // Keep the read pointer, the entries at or after it and after the next one, and the youngest
  // entry as masks in registers, so that the search for the oldest posted entries does not
  // decode the pointers
  always_comb begin
    rd_nxt = end_release ? rd_r + 1'b1 : rd_r;
    wr_nxt = i_start ? wr_r + 1'b1 : (rb_step ? youngest : wr_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_sel_r     <= N'(1);
      young_sel_r  <= N'(1) << (N - 1);
      upper_keep_r <= '1;
      upper_end_r  <= upper_of(ix_t'(1));
    end else begin
      rd_sel_r     <= N'(1) << rd_nxt;
      young_sel_r  <= N'(1) << (wr_nxt - 1'b1);
      upper_keep_r <= upper_of(rd_nxt);
      upper_end_r  <= upper_of(rd_nxt + 1'b1);
    end
  end

  // Live entries as they will be after this cycle's rollback step, with and without an end, and
  // before its start
  always_comb begin
    live_keep = live_r & ~(young_sel_r &{N{rb_step}});
    live_end  = live_keep & ~rd_sel_r;
    live_nxt  = end_release ? live_end : live_keep;
  end

  // Find the oldest open posted entry of a path among the live entries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [VOQ_SEQ_W:0] oldest_posted(int p, logic [N-1:0] live,
                                                       logic [N-1:0] upper);
    logic     [N-1:0] on_path;
    logic     [N-1:0] later;
    logic     [N-1:0] first;
    voq_seq_t         seq;
    for (int i = 0; i < N; i++) begin
      on_path[i] = live[i] && posted_path_r[i][p];
    end
    later = on_path & upper;
    first = (later != '0) ? (later & (~later + 1'b1)) : (on_path & (~on_path + 1'b1));
    seq   = '0;
    for (int i = 0; i < N; i++) begin
      seq = seq | (info_r[i].seq & {VOQ_SEQ_W{first[i]}});
    end
    return {on_path != '0, seq};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the oldest open posted entry of each path for the next cycle and register it, so that
  // the ordering checks start from a register. The oldest on a path is the first at or after the
  // read pointer, else the first from entry 0. It is found with and without this cycle's end,
  // and the end picks one. A posted entry started now is the youngest, so it is the oldest only
  // on a path without another one.
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic [VOQ_SEQ_W:0] keep;
      logic [VOQ_SEQ_W:0] left;
      logic [VOQ_SEQ_W:0] found;
      keep = oldest_posted(p, live_keep, upper_keep_r);
      left = oldest_posted(p, live_end, upper_end_r);
      found = end_release ? left : keep;
      posted_valid_nxt[p] = found[VOQ_SEQ_W] || i_start_posted[p];
      posted_seq_nxt[p] = found[VOQ_SEQ_W] ? found[VOQ_SEQ_W-1:0] : i_start_seq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_posted_valid <= '0;
      o_posted_seq   <= '0;
    end else begin
      o_posted_valid <= posted_valid_nxt;
      o_posted_seq   <= posted_seq_nxt;
    end
  end

  assign o_empty = (cnt_r == '0);

  // Assertions
  a_start_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> ((cnt_r < CNT_W'(N)) || end_release));

  a_end_needs_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end |-> (cnt_r != '0) && !rb_r);

  a_rollback_entry_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rb_step |-> ((rb_q_r == q_r[youngest]) && (rb_node_r == node_r[youngest]) &&
      (rb_bad_r == bad_r[youngest])));

  // The live entries are exactly those from the read pointer on, as many as the count
  for (genvar i = 0; i < N; i++) begin : g_live_checks
    ix_t offset;
    assign offset = ix_t'(i) - rd_r;

    a_live_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[i] == (CNT_W'(offset) < cnt_r));
  end

  a_pointer_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_sel_r == (N'(1) << rd_r)) && (young_sel_r == (N'(1) << youngest)) &&
      (upper_keep_r == upper_of(
      rd_r
  )) && (upper_end_r == upper_of(
      rd_r + 1'b1
  )));

  a_no_start_in_rollback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !(rb_r || (i_end && (i_result == XFER_RETRY))));

endmodule
