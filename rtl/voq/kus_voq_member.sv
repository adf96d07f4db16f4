// Header entries that have arrived, sit in a queue or wait with a bad report

module kus_voq_member
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int HDR_ENTRIES = HDR_ENTRIES_MAX,
    parameter int NODE_W = 10
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // a decision done or its broadcast started, and a header entry freed
    input  logic                        i_arrive,
    input  hid_t                        i_arrive_hid,
    input  logic                        i_free,
    input  hid_t                        i_free_hid,
    // nodes that leave a queue: the crossbar's start, the walk and the unlink
    input  logic                        i_start,
    input  logic      [     NODE_W-1:0] i_start_node,
    input  logic                        i_walk,
    input  logic      [     NODE_W-1:0] i_walk_node,
    input  logic                        i_fix,
    input  hid_t                        i_fix_hid,
    // nodes that enter a queue: a push in front and an append
    // Only the header number and the broadcast flag of a node are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        i_pushf,
    input  voq_node_t                   i_pushf_info,
    input  logic                        i_app,
    input  voq_node_t                   i_app_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // a bad report held for its decision, and the decision freed with it
    input  logic                        i_bad_to_pending,
    input  hid_t                        i_bad_hid,
    input  logic                        i_pending_free,
    input  hid_t                        i_pending_free_hid,
    output logic      [HDR_ENTRIES-1:0] o_queued,
    output logic      [HDR_ENTRIES-1:0] o_pending_bad,
    output logic      [HDR_ENTRIES-1:0] o_arrived
);

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [$clog2(HDR_ENTRIES)-1:0] entry_t;

  // A header number is sized for the full build, and a reduced build reads its low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(hid_t hid);
    return entry_t'(hid);
  endfunction

  function automatic entry_t entry_of_node(node_t node);
    return entry_t'(node);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Spare nodes of broadcast copies lie above the header entries and have no membership
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_queued      <= '0;
      o_pending_bad <= '0;
      o_arrived     <= '0;
    end else begin
      if (i_arrive) begin
        o_arrived[entry_of(i_arrive_hid)] <= 1'b1;
      end
      if (i_free) begin
        o_arrived[entry_of(i_free_hid)] <= 1'b0;
      end
      if (i_start && (i_start_node < node_t'(HDR_ENTRIES))) begin
        o_queued[entry_of_node(i_start_node)] <= 1'b0;
      end
      if (i_walk && (i_walk_node < node_t'(HDR_ENTRIES))) begin
        o_queued[entry_of_node(i_walk_node)] <= 1'b0;
      end
      if (i_fix) begin
        o_queued[entry_of(i_fix_hid)] <= 1'b0;
      end
      if (i_pushf && !i_pushf_info.bcast) begin
        o_queued[entry_of(i_pushf_info.hid)] <= 1'b1;
      end
      if (i_app && !i_app_info.bcast) begin
        o_queued[entry_of(i_app_info.hid)] <= 1'b1;
      end
      if (i_bad_to_pending) begin
        o_pending_bad[entry_of(i_bad_hid)] <= 1'b1;
      end
      if (i_pending_free) begin
        o_pending_bad[entry_of(i_pending_free_hid)] <= 1'b0;
      end
    end
  end

  // Assertions
  a_no_arrive_and_free_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_arrive && i_free) |-> (i_arrive_hid != i_free_hid));

endmodule
