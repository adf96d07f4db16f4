// Flush walk of kus_voq

module kus_voq_walk
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_SLOTS = 4,
    parameter bit LOCAL = 1'b0,
    parameter int NUM_QUEUES = 120,
    parameter int CNT_W = 11,
    parameter int NODE_W = 10,
    localparam int NUM_PATHS = NUM_QUEUES / NUM_CLS,
    localparam int Q_W = $clog2(NUM_QUEUES)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // queue registers
    input  logic      [     CNT_W-1:0] i_count      [NUM_QUEUES],
    input  logic      [    NODE_W-1:0] i_head       [NUM_QUEUES],
    input  voq_node_t                  i_hinfo      [NUM_QUEUES],
    input  logic      [NUM_QUEUES-1:0] i_hld,
    input  logic      [NUM_QUEUES-1:0] i_sld,
    // ports in flush mode and bad broadcast groups
    input  logic      [ NUM_DESTS-1:0] i_flush,
    input  logic      [           1:0] i_group_bad,
    input  logic                       i_hold,
    input  logic                       i_free_room,
    // heads that the crossbar may see
    output logic      [NUM_QUEUES-1:0] o_presentable,
    // the head popped now, and where a moved request is appended
    output logic                       o_go,
    output logic                       o_move,
    output logic      [       Q_W-1:0] o_q,
    output logic      [NUM_QUEUES-1:0] o_qsel,
    output logic      [    NODE_W-1:0] o_node,
    output voq_node_t                  o_info,
    output logic      [NUM_QUEUES-1:0] o_app_qsel,
    output logic      [ NUM_PATHS-1:0] o_app_psel
);

  typedef logic [Q_W-1:0] qidx_t;

  logic      [NUM_QUEUES-1:0] walkable;
  logic                       found;
  qidx_t                      pick;
  logic                       pick_valid_r;
  qidx_t                      pick_q_r;
  voq_node_t                  pick_info;
  logic                       valid_r;

  // Pick a queue head to flush or to discard as a bad broadcast copy. A walk pops only a head
  // whose successor's information is ready, so the next head is loaded at once. The queues picked
  // in the last two cycles are still in the walk and are not picked again.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_presentable[q] = !i_flush[(q/NUM_CLS)%NUM_DESTS] &&
          !(i_hinfo[q].bcast && i_group_bad[i_hinfo[q].group]);
      walkable[q] = (i_count[q] != '0) && i_hld[q] && !o_presentable[q] &&
          ((i_count[q] == CNT_W'(1)) || i_sld[q]);
    end
    found = 1'b0;
    pick  = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (walkable[q] && !(valid_r && (o_q == qidx_t'(q))) &&
          !(pick_valid_r && (pick_q_r == qidx_t'(q)))) begin
        found = 1'b1;
        pick  = qidx_t'(q);
      end
    end
  end

  // Register the pick alone, then its head in the next cycle, and pop it in the cycle after.
  // The search over the queues and the selection of the picked head are each a cycle's work.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_q_r     <= '0;
    end else begin
      pick_valid_r <= found && !i_hold;
      pick_q_r     <= pick;
    end
  end

  assign pick_info = i_hinfo[pick_q_r];

  // Register the picked head, and pop it in the next cycle. The head cannot change in between:
  // a walkable queue is not presented, the queue popped by the walk is not picked again, and no
  // pick is taken while a rollback or a bad report can push or unlink.
  // The popped queue and the queue and path of a moved request are kept one-hot, so that the
  // pop and the append select without a compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      o_q        <= '0;
      o_qsel     <= '0;
      o_move     <= 1'b0;
      o_node     <= '0;
      o_app_qsel <= '0;
      o_app_psel <= '0;
    end else begin
      valid_r <= pick_valid_r && walkable[pick_q_r] && !i_hold;
      o_q <= pick_q_r;
      o_move     <= !LOCAL && !(pick_info.bcast && i_group_bad[pick_info.group]) &&
          (pick_info.cls == CLS_NP);
      o_node <= i_head[pick_q_r];
      for (int q = 0; q < NUM_QUEUES; q++) begin
        o_qsel[q] <= (pick_q_r == qidx_t'(q));
        o_app_qsel[q] <= (voq_queue_of(
            NUM_SLOTS, pick_info.slot, port_t'(LOCAL_PORT), CLS_NP
        ) == voq_qidx_t'(q));
      end
      for (int p = 0; p < NUM_PATHS; p++) begin
        o_app_psel[p] <=
            (voq_path_of(NUM_SLOTS, pick_info.slot, port_t'(LOCAL_PORT)) == voq_path_t'(p));
      end
    end
  end

  // Node information needs no reset, it is used only with its valid flag
  always_ff @(posedge i_clk) begin
    o_info <= pick_info;
  end

  assign o_go = valid_r && !i_hold && (o_move || i_free_room);

  // Assertions
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_go |-> (walkable[o_q] && (i_head[o_q] == o_node) && (i_hinfo[o_q] == o_info)));

endmodule
