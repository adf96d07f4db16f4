// Clear prefixes of the non-posted and completion queues

module kus_voq_clear
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_PATHS = 40,
    parameter int NUM_QUEUES = 120,
    parameter int CNT_W = 11
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // queue events, as kus_voq_queues takes them, and the stamps pushed and appended
    // An instance with fewer queues reads the low bits of the queue numbers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  voq_qevent_t                      i_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  voq_seq_t                         i_pushf_seq,
    input  voq_seq_t                         i_app_seq,
    input  logic        [    CNT_W-1:0]      i_count       [NUM_QUEUES],
    // oldest posted entry of each path
    input  logic        [NUM_PATHS-1:0]      i_oldest_valid,
    input  logic        [NUM_PATHS-1:0]      i_oldest_known,
    input  voq_seq_t    [NUM_PATHS-1:0]      i_oldest_seq,
    // no posted entry is left ahead of the head, or of the second entry
    output logic        [NUM_PATHS-1:0][1:0] o_head_clear,
    output logic        [NUM_PATHS-1:0][1:0] o_second_clear
);

  localparam int NUM_ORDERED = 2 * NUM_PATHS;

  typedef logic [CNT_W-1:0] cnt_t;

  // The first clear_r entries of a queue have no posted entry ahead of them. A mark covers the
  // first mark_r entries, whose last was stamped mark_seq_r, and turns into the clear prefix once
  // that stamp has no posted entry ahead of it. A new mark is then taken at the tail.
  cnt_t                       clear_r        [NUM_ORDERED];
  cnt_t                       mark_r         [NUM_ORDERED];
  voq_seq_t                   mark_seq_r     [NUM_ORDERED];
  voq_seq_t                   tail_seq_r     [NUM_ORDERED];
  logic     [NUM_ORDERED-1:0] mark_clear_nxt;
  logic     [NUM_ORDERED-1:0] mark_clear_r;
  logic     [NUM_ORDERED-1:0] mark_clear;

  // Number the ordered queues: the non-posted and the completion queue of each path
  function automatic int queue_of(int i);
    return (i / 2) * NUM_CLS + ((i % 2 == 0) ? int'(CLS_NP) : int'(CLS_CPL));
  endfunction

  // Compare each mark with the oldest posted entry of its path
  always_comb begin
    for (int i = 0; i < NUM_ORDERED; i++) begin
      voq_seq_t gap;
      int       p;
      p = i / 2;
      gap = i_oldest_seq[p] - mark_seq_r[i];
      mark_clear_nxt[i] = (mark_r[i] != '0) &&
          (!i_oldest_valid[p] || (i_oldest_known[p] && !gap[VOQ_SEQ_W-1]));
    end
  end

  // Register the compare and turn the mark into the prefix a cycle later, because the oldest
  // posted entry comes from the open transfers through a long path. A mark found clear stays
  // clear: posted entries ahead of it only leave, and a rolled-back one was counted while open.
  // The pops and unlinks of that cycle have already adjusted the mark, and a mark emptied
  // meanwhile is not taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_clear_r <= '0;
    end else begin
      mark_clear_r <= mark_clear_nxt;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_ORDERED; i++) begin
      mark_clear[i] = mark_clear_r[i] && (|mark_r[i]);
    end
  end

  // Follow the head out of the queue on a pop, count a transfer put back in front when the head
  // behind it is clear, and take an unlinked entry, which sits somewhere behind the head, off
  // both counts. A queue meets at most one of these in a cycle. Each count is stepped from a base
  // chosen by registered state. The steps are formed on every register ahead of the choice of
  // the base, so that no carry chain follows a compare or a late event.
  logic [NUM_ORDERED-1:0] take;
  cnt_t                   clear_base    [NUM_ORDERED];
  cnt_t                   clear_less    [NUM_ORDERED];
  cnt_t                   clear_more    [NUM_ORDERED];
  cnt_t                   mark_base     [NUM_ORDERED];
  cnt_t                   mark_less     [NUM_ORDERED];
  cnt_t                   mark_more     [NUM_ORDERED];
  logic [NUM_ORDERED-1:0] clear_some;
  logic [NUM_ORDERED-1:0] clear_many;
  logic [NUM_ORDERED-1:0] mark_some;
  logic [NUM_ORDERED-1:0] mark_many;
  cnt_t                   sum_clear_less[NUM_ORDERED];
  cnt_t                   sum_clear_more[NUM_ORDERED];
  cnt_t                   sum_mark_less [NUM_ORDERED];
  cnt_t                   sum_mark_more [NUM_ORDERED];
  cnt_t                   sum_count_less[NUM_ORDERED];
  cnt_t                   sum_count_more[NUM_ORDERED];

  always_comb begin
    for (int i = 0; i < NUM_ORDERED; i++) begin
      sum_clear_less[i] = cnt_t'(voq_decrement(voq_step_t'(clear_r[i])));
      sum_clear_more[i] = cnt_t'(voq_increment(voq_step_t'(clear_r[i])));
      sum_mark_less[i]  = cnt_t'(voq_decrement(voq_step_t'(mark_r[i])));
      sum_mark_more[i]  = cnt_t'(voq_increment(voq_step_t'(mark_r[i])));
      sum_count_less[i] = cnt_t'(voq_decrement(voq_step_t'(i_count[queue_of(i)])));
      sum_count_more[i] = cnt_t'(voq_increment(voq_step_t'(i_count[queue_of(i)])));
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_ORDERED; i++) begin
      take[i] = !mark_clear[i] && (mark_r[i] == '0) && (i_count[queue_of(i)] > clear_r[i]);
      clear_base[i] = mark_clear[i] ? mark_r[i] : clear_r[i];
      clear_some[i] = mark_clear[i] ? (|mark_r[i]) : (|clear_r[i]);
      clear_many[i] = mark_clear[i] ? (|mark_r[i][CNT_W-1:1]) : (|clear_r[i][CNT_W-1:1]);
      mark_some[i] = take[i] ? (|i_count[queue_of(i)]) : (|mark_r[i]);
      mark_many[i] = take[i] ? (|i_count[queue_of(i)][CNT_W-1:1]) : (|mark_r[i][CNT_W-1:1]);
      clear_less[i] = mark_clear[i] ? sum_mark_less[i] : sum_clear_less[i];
      clear_more[i] = mark_clear[i] ? sum_mark_more[i] : sum_clear_more[i];
      mark_base[i] = take[i] ? i_count[queue_of(i)] : mark_r[i];
      mark_less[i] = take[i] ? sum_count_less[i] : sum_mark_less[i];
      mark_more[i] = take[i] ? sum_count_more[i] : sum_mark_more[i];
    end
  end

  // Step a count without a pop, and let the pop, which can come from the crossbar's start, pick
  // between that and the popped count last
  function automatic cnt_t follow(cnt_t count, cnt_t less, cnt_t more, logic some, logic many,
                                  logic pop, logic push, logic fix);
    cnt_t kept;
    cnt_t popped;
    kept   = (fix && many) ? less : ((push && some) ? more : count);
    popped = some ? less : count;
    return pop ? popped : kept;
  endfunction

  // Take a mark at the tail, or turn a cleared mark into the prefix. The crossbar's pop is taken
  // from its path select and class, whose nets are lighter than the queue select's.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_ORDERED; i++) begin
        clear_r[i]    <= '0;
        mark_r[i]     <= '0;
        mark_seq_r[i] <= '0;
        tail_seq_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_ORDERED; i++) begin
        logic pop;
        logic push;
        logic fix;
        pop  = (i_event.pop_a_psel[i/2] && (i_event.pop_a_cls == ((i % 2 == 0) ? CLS_NP : CLS_CPL))) ||
            i_event.pop_b_sel[queue_of(i)];
        push = i_event.pushf_sel[queue_of(i)];
        fix = i_event.fix_sel[queue_of(i)];

        clear_r[i] <= follow(
            clear_base[i],
            clear_less[i],
            clear_more[i],
            clear_some[i],
            clear_many[i],
            pop,
            push,
            fix
        );
        if (mark_clear[i]) begin
          mark_r[i] <= '0;
        end else begin
          mark_r[i] <= follow(mark_base[i], mark_less[i], mark_more[i], mark_some[i], mark_many[i],
                              pop, push, fix);
        end
        if (take[i]) begin
          mark_seq_r[i] <= tail_seq_r[i];
        end

        if (i_event.app && i_event.app_sel[queue_of(i)]) begin
          tail_seq_r[i] <= i_app_seq;
        end else if (push && (i_count[queue_of(i)] == '0)) begin
          tail_seq_r[i] <= i_pushf_seq;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      for (int k = 0; k < 2; k++) begin
        o_head_clear[p][k]   = (clear_r[2*p+k] != '0);
        o_second_clear[p][k] = (clear_r[2*p+k] > cnt_t'(1));
      end
    end
  end

  // Assertions
  for (genvar i = 0; i < NUM_ORDERED; i++) begin : g_queue_checks
    localparam int Q = (i / 2) * NUM_CLS + ((i % 2 == 0) ? int'(CLS_NP) : int'(CLS_CPL));

    a_clear_within_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (clear_r[i] <= i_count[Q]) && (mark_r[i] <= i_count[Q]));
  end

endmodule
