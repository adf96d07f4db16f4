// Bad TLP reports of kus_voq

module kus_voq_bad
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_SLOTS = 4,
    parameter int HDR_ENTRIES = HDR_ENTRIES_MAX,
    parameter int NUM_QUEUES = 120,
    parameter int NODE_W = 10,
    localparam int Q_W = $clog2(NUM_QUEUES)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_bad_valid,
    input  hid_t                        i_bad_hid,
    // the entry freed now, whose report in the same cycle is dropped
    input  logic                        i_free_valid,
    input  hid_t                        i_free_hid,
    // the registered report
    output hid_t                        o_report_hid,
    // decision stage
    input  logic                        i_dec_valid,
    input  hid_t                        i_dec_hid,
    input  logic                        i_dec_bcast,
    input  logic                        i_dec_done,
    input  logic                        i_bc_busy,
    // header entries seen by the queues, and those in a queue
    input  logic      [HDR_ENTRIES-1:0] i_arrived,
    input  logic                        i_arrive,
    input  hid_t                        i_arrive_hid,
    input  logic      [HDR_ENTRIES-1:0] i_queued,
    // changes to the queued set that can meet an evaluation: a started node leaving it and an
    // entry put back by a rollback
    input  logic                        i_started,
    input  logic      [     NODE_W-1:0] i_started_node,
    input  logic                        i_pushf,
    input  hid_t                        i_pushf_hid,
    // where the reported entry is: open, a broadcast copy, or queued
    input  logic                        i_open_hit,
    input  logic                        i_open_empty,
    input  logic                        i_group_hit,
    input  logic                        i_rollback,
    input  logic                        i_free_room,
    input  logic                        i_loading,
    // Only the path and class of the entry read for the unlink are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  voq_node_t                   i_info_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [     NODE_W-1:0] i_head         [NUM_QUEUES],
    // report handled now, and the unlink of a queued entry
    output logic                        o_to_pending,
    output hid_t                        o_hid,
    output logic                        o_eval,
    output logic                        o_evaluating,
    output logic                        o_loading_entry,
    output logic                        o_prep,
    output logic                        o_fix,
    output logic      [        Q_W-1:0] o_fix_q,
    output logic      [ NUM_QUEUES-1:0] o_fix_sel,
    output logic                        o_fix_is_head,
    output logic                        o_lock
);

  localparam int BAD_DEPTH = 16;
  localparam int COUNT_W = $clog2(BAD_DEPTH + 1);

  typedef logic [$clog2(HDR_ENTRIES)-1:0] entry_t;

  typedef enum logic [2:0] {
    BAD_IDLE,
    BAD_SETTLE,
    BAD_LOAD,
    BAD_EVAL,
    BAD_PREP,
    BAD_FIX
  } bad_state_e;

  bad_state_e                  state_r;
  logic                        report_valid_r;
  logic                        report_arrived_r;
  hid_t                        report_hid_r;
  logic                        lock_r;
  logic       [       Q_W-1:0] fix_q_r;
  logic       [NUM_QUEUES-1:0] fix_sel_r;
  logic                        fix_is_head_r;
  logic                        in_stage;
  logic                        push;
  logic                        more;
  logic                        empty;
  logic                        full;
  logic       [   COUNT_W-1:0] count;
  logic                        pop;
  logic                        unlink_read;
  logic                        queued;
  logic                        queued_look_r;
  hid_t                        head_hid;
  hid_t                        hid_r;
  logic                        queued_set_r;
  logic                        queued_clear_r;

  // A header number is sized for the full build, and a reduced build reads its low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(hid_t hid);
    return entry_t'(hid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the reports of the ingress before any lookup. A report for the entry freed in the
  // same cycle is dropped here, because the freed number can be decided again before the
  // registered report is looked up, and would then be taken as bad.
  // The arrival of the reported entry is looked up with the report, together with an arrival in
  // the same cycle, so that the lookup does not precede the decision that holds the report. A
  // free in that cycle drops the report instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r   <= 1'b0;
      report_hid_r     <= '0;
      report_arrived_r <= 1'b0;
    end else begin
      report_valid_r <= i_bad_valid && !(i_free_valid && (i_free_hid == i_bad_hid));
      report_hid_r <= i_bad_hid;
      report_arrived_r <= i_arrived[entry_of(
          i_bad_hid
      )] || (i_arrive && (i_arrive_hid == i_bad_hid));
    end
  end

  assign o_report_hid = report_hid_r;

  // Hold a report for a decision still to come, queue the others for the unlink
  assign in_stage = i_dec_valid && (i_dec_hid == report_hid_r);
  assign o_to_pending = report_valid_r &&
      ((in_stage && !i_dec_done && !(i_dec_bcast && i_bc_busy)) ||
       (!in_stage && !report_arrived_r));
  assign push = report_valid_r && !o_to_pending;

  // Keep the heads masked while further reports wait
  assign more = (count > COUNT_W'(1)) || push;

  // Reports wait here while one is handled
  kus_fifo #(
      .DEPTH(BAD_DEPTH),
      .WIDTH($bits(hid_t))
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push && !full),
      .i_data (report_hid_r),
      .o_full (full),
      .i_pop  (pop),
      .o_data (head_hid),
      .o_empty(empty),
      .o_count(count)
  );

  // An open transfer is marked and freed at its end. A queued entry is unlinked once no
  // transfer is open, which the hidden heads bring about.
  // Hold the evaluation while a rollback runs. An open entry pushed back in front in the cycle
  // of its evaluation would be marked as open and then be queued again, and never unlinked.
  // Copy the report at the head of the FIFO into a register. The head stands still from the
  // settling cycle to the report's last cycle, so the evaluation and the unlink read the copy and
  // not the FIFO's read multiplexer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hid_r <= '0;
    end else begin
      hid_r <= head_hid;
    end
  end

  assign o_hid = hid_r;

  // Look up the reported entry in the queued set a cycle ahead, with the changes of that cycle.
  // An evaluation follows a settling cycle or another evaluation with the same entry, and the
  // lock holds the decisions, the walk and the unlink meanwhile, so only a start admitted before
  // the lock and a rollback can change the set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_look_r  <= 1'b0;
      queued_set_r   <= 1'b0;
      queued_clear_r <= 1'b0;
    end else begin
      queued_look_r  <= i_queued[entry_of(head_hid)];
      queued_set_r   <= i_pushf && (i_pushf_hid == head_hid);
      queued_clear_r <= i_started && (i_started_node == NODE_W'(head_hid));
    end
  end

  assign queued = queued_set_r || (queued_look_r && !queued_clear_r);
  assign o_eval = (state_r == BAD_EVAL) && !i_rollback;
  assign unlink_read = o_eval && !i_open_hit && !i_group_hit && queued && i_open_empty &&
      i_free_room;
  assign pop = (o_eval && !unlink_read && (i_open_hit || i_group_hit || !queued)) ||
      (state_r == BAD_FIX);
  assign o_evaluating = (state_r == BAD_EVAL);
  assign o_loading_entry = (state_r == BAD_LOAD);
  assign o_prep = (state_r == BAD_PREP);
  assign o_fix = (state_r == BAD_FIX);
  assign o_fix_q = fix_q_r;
  assign o_fix_sel = fix_sel_r;
  assign o_fix_is_head = fix_is_head_r;
  // Hide the heads as soon as a report waits, a cycle ahead of the state register, so that the
  // input register of the reports adds no cycle in which a reported head can start
  assign o_lock = lock_r || !empty;

  // Register the queue of the entry read for the unlink, so that the RAM output does not select
  // among the queues in the same cycle. The read data holds while the lock stops every other read.
  // Compare the entry with its queue's head a cycle later, in the preparation of the unlink.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_q_r       <= '0;
      fix_sel_r     <= '0;
      fix_is_head_r <= 1'b0;
    end else if (state_r == BAD_LOAD) begin
      fix_q_r <= Q_W'(voq_queue_of(NUM_SLOTS, i_info_b.slot, i_info_b.dest, i_info_b.cls));
      for (int q = 0; q < NUM_QUEUES; q++) begin
        fix_sel_r[q] <= ((NUM_SLOTS == 1) || (i_info_b.slot == slot_t'(q / (NUM_DESTS * NUM_CLS)))) &&
            (i_info_b.dest == port_t'((q / NUM_CLS) % NUM_DESTS)) && (i_info_b.cls == cls_e'(q % NUM_CLS));
      end
    end else if (state_r == BAD_PREP) begin
      fix_is_head_r <= (i_head[fix_q_r] == NODE_W'(o_hid));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BAD_IDLE;
      lock_r  <= 1'b0;
    end else begin
      case (state_r)
        BAD_IDLE: begin
          if (!empty) begin
            state_r <= BAD_SETTLE;
            lock_r  <= 1'b1;
          end else begin
            lock_r <= 1'b0;
          end
        end
        BAD_SETTLE: begin
          if (!i_loading) state_r <= BAD_EVAL;
        end
        BAD_LOAD: begin
          state_r <= BAD_PREP;
        end
        BAD_PREP: begin
          state_r <= BAD_FIX;
        end
        BAD_EVAL: begin
          if (unlink_read) begin
            state_r <= BAD_LOAD;
          end else if (pop && more) begin
            state_r <= BAD_SETTLE;
          end else if (pop) begin
            state_r <= BAD_IDLE;
            lock_r  <= 1'b0;
          end
        end
        // Keep the heads masked for one more cycle after an unlink, while the reload of the
        // queue's new second entry lands, so that no head is popped before its successor is known
        default: begin
          if (more) begin
            state_r <= BAD_SETTLE;
          end else begin
            state_r <= BAD_IDLE;
          end
        end
      endcase
    end
  end

  // Assertions
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_valid_r |-> !full);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (count == '0));

  a_arrival_looked_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_valid_r |-> (report_arrived_r == i_arrived[entry_of(
      report_hid_r
  )]));

  a_head_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r != BAD_IDLE) && (state_r != BAD_SETTLE)) |-> (hid_r == head_hid));

  a_queued_looked_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == BAD_EVAL) |-> (queued == i_queued[entry_of(
      o_hid
  )]));

  a_unlink_only_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unlink_read |-> (queued && i_open_empty));

endmodule
