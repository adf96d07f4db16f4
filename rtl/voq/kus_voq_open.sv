// Open transfers of kus_voq: started entries in order, their ends and the rollback of a retry

module kus_voq_open
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_SLOTS = 4,
    parameter int NUM_QUEUES = 120,
    parameter int NUM_PATHS = 40,
    parameter int NODES = 752,
    localparam int NODE_W = $clog2(NODES),
    localparam int Q_W = $clog2(NUM_QUEUES),
    localparam int PATH_W = $clog2(NUM_PATHS)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // a start adds the youngest transfer
    input  logic                      i_start,
    input  logic      [      Q_W-1:0] i_start_q,
    input  logic      [   NODE_W-1:0] i_start_node,
    input  voq_node_t                 i_start_info,
    // an end takes the oldest
    input  logic                      i_end,
    input  xfer_end_e                 i_result,
    // a bad report marks every open transfer of its header entry
    input  logic                      i_bad,
    input  hid_t                      i_bad_hid,
    output logic                      o_bad_hit,
    // the oldest leaves for good (commit, drop, or a bad one rolled back)
    output logic                      o_rel_valid,
    output logic      [   NODE_W-1:0] o_rel_node,
    output voq_node_t                 o_rel_info,
    // rollback: the youngest goes back in front of its queue, one per cycle
    output logic                      o_rollback,
    output logic                      o_rolling,
    output logic                      o_pushf,
    output logic      [      Q_W-1:0] o_pushf_q,
    output logic      [   NODE_W-1:0] o_pushf_node,
    output voq_node_t                 o_pushf_info,
    // state for ordering and flush
    output logic                      o_empty,
    output logic      [NUM_PATHS-1:0] o_posted_valid,
    output voq_seq_t  [NUM_PATHS-1:0] o_posted_seq,
    output logic      [NUM_DESTS-1:0] o_dest_busy
);

  localparam int N = XFER_OPEN_MAX;
  localparam int IX_W = $clog2(N);
  localparam int CNT_W = $clog2(N + 1);

  typedef logic [IX_W-1:0] ix_t;

  logic      [NODE_W-1:0] node_r      [N];
  logic      [   Q_W-1:0] q_r         [N];
  voq_node_t              info_r      [N];
  logic      [     N-1:0] bad_r;
  ix_t                    rd_r;
  ix_t                    wr_r;
  logic      [ CNT_W-1:0] cnt_r;
  logic                   rb_r;
  logic                   rb_wait_r;
  ix_t                    youngest;
  ix_t                    oldest;
  logic                   end_release;
  logic                   rb_step;
  logic      [     N-1:0] hit;

  // Entry that the next step of a rollback puts back or releases, taken a cycle ahead
  ix_t                    rb_ix;
  logic      [NODE_W-1:0] rb_node_r;
  logic      [   Q_W-1:0] rb_q_r;
  voq_node_t              rb_info_r;
  logic                   rb_bad_r;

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
      rb_q_r   <= '0;
      rb_bad_r <= 1'b0;
    end else if (rb_r) begin
      rb_q_r   <= q_r[rb_ix];
      rb_bad_r <= bad_r[rb_ix];
    end
  end

  // Node and information need no reset, they are used only in a rollback step
  always_ff @(posedge i_clk) begin
    if (rb_r) begin
      rb_node_r <= node_r[rb_ix];
      rb_info_r <= info_r[rb_ix];
    end
  end

  always_comb begin
    o_rel_valid  = 1'b0;
    o_rel_node   = node_r[oldest];
    o_rel_info   = info_r[oldest];
    o_pushf      = 1'b0;
    o_pushf_q    = rb_q_r;
    o_pushf_node = rb_node_r;
    o_pushf_info = rb_info_r;
    if (end_release) begin
      o_rel_valid = 1'b1;
    end else if (rb_step) begin
      if (rb_bad_r) begin
        o_rel_valid = 1'b1;
        o_rel_node  = rb_node_r;
        o_rel_info  = rb_info_r;
      end else begin
        o_pushf = 1'b1;
      end
    end
  end

  assign o_rollback = rb_r || (i_end && (i_result == XFER_RETRY));
  assign o_rolling  = rb_r;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      ix_t off;
      off    = ix_t'(i) - rd_r;
      hit[i] = i_bad && (info_r[i].hid == i_bad_hid) && (CNT_W'(off) < cnt_r);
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
        node_r[wr_r] <= i_start_node;
        q_r[wr_r]    <= i_start_q;
        info_r[wr_r] <= i_start_info;
        bad_r[wr_r]  <= 1'b0;
        wr_r         <= wr_r + 1'b1;
        c = c + 1'b1;
      end
      cnt_r <= c;
    end
  end

  // The oldest open posted entry of each path, and the ports with open transfers. Every entry
  // finds its own path, and the oldest on a path is the first at or after the read pointer, else
  // the first from entry 0, so that the read pointer does not select the entries first.
  always_comb begin
    logic [N-1:0] live;
    logic [N-1:0] upper;
    o_dest_busy = '0;
    for (int i = 0; i < N; i++) begin
      ix_t off;
      off      = ix_t'(i) - rd_r;
      live[i]  = (CNT_W'(off) < cnt_r);
      upper[i] = (ix_t'(i) >= rd_r);
      if (live[i]) o_dest_busy[info_r[i].dest] = 1'b1;
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic [N-1:0] on_path;
      logic [N-1:0] later;
      logic [N-1:0] first;
      for (int i = 0; i < N; i++) begin
        on_path[i] = live[i] && (info_r[i].cls == CLS_P) &&
            (PATH_W'(voq_path_of(NUM_SLOTS, info_r[i].slot, info_r[i].dest)) == PATH_W'(p));
      end
      later = on_path & upper;
      first = (later != '0) ? (later & (~later + 1'b1)) : (on_path & (~on_path + 1'b1));
      o_posted_valid[p] = (on_path != '0);
      o_posted_seq[p] = '0;
      for (int i = 0; i < N; i++) begin
        o_posted_seq[p] = o_posted_seq[p] | (info_r[i].seq & {VOQ_SEQ_W{first[i]}});
      end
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

  a_no_start_in_rollback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !(rb_r || (i_end && (i_result == XFER_RETRY))));

endmodule
