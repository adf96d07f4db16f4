// Deficit round-robin arbiter testbench

module tb_kus_drr_arb_bench #(
    parameter int SALT = 0,
    parameter int N = 4,
    parameter int NUM_CLASSES = 1,
    parameter int QUANTUM_W = 5,
    parameter int DEFICIT_W = QUANTUM_W + 1,
    parameter int MAX_COST = 20
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_saturate,
    output int   o_errors,
    output int   o_accepts,
    output int   o_debt_picks,
    output int   o_fair_checks,
    output int   o_owner_refunds,
    output int   o_owner_limited,
    output int   o_other_refunds,
    output int   o_other_limited
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int QUEUE_DEPTH = 8;

  logic   [          N-1:0]                req;
  logic   [          N-1:0][QUANTUM_W-1:0] weight;
  logic   [          N-1:0][QUANTUM_W-1:0] weight_next;
  logic   [  QUANTUM_W-1:0]                cost;
  logic                                    accept;
  logic   [NUM_CLASSES-1:0][QUANTUM_W-1:0] class_cost;
  logic   [NUM_CLASSES-1:0]                class_accept;
  logic                                    burst_end;
  logic   [          N-1:0][QUANTUM_W-1:0] refund;
  logic                                    grant_valid;
  logic   [      IDX_W-1:0]                grant_idx;

  // Model state
  int                                      deficit      [N];
  bit                                      owner_valid;
  int                                      owner;
  int                                      start;
  bit                                      model_valid;
  bit                                      after_reset;

  // Stimulus state
  int                                      queue        [N] [$];
  bit                                      blocked      [N];
  int                                      seed;
  int                                      accept_pct;
  int                                      block_pct;
  int                                      end_pct;
  int                                      refund_pct;
  int                                      phase_left;
  bit                                      saturated;
  longint                                  served       [N];

  kus_drr_arb #(
      .N          (N),
      .NUM_CLASSES(NUM_CLASSES),
      .QUANTUM_W  (QUANTUM_W),
      .DEFICIT_W  (DEFICIT_W)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (req),
      .i_weight     (weight),
      .i_cost       (class_cost),
      .i_accept     (class_accept),
      .i_burst_end  (burst_end),
      .i_refund     (refund),
      .o_spending   (),
      .o_next_valid (),
      .o_next_idx   (),
      .o_grant_valid(grant_valid),
      .o_grant_idx  (grant_idx)
  );

  function automatic void fail(string what);
    o_errors++;
    if (o_errors <= 10) begin
      $error("drr_arb %0d/%0d/%0d/%0d: %s", N, NUM_CLASSES, QUANTUM_W, DEFICIT_W, what);
    end
  endfunction

  // Advance the arbiter model by one cycle, as the library guide describes it
  function automatic void model_step();
    bit released = 1'b0;
    bit finished = 1'b0;
    bit found = 1'b0;
    int pick = 0;

    // Add the refunds, the owner's up to its weight and every other one up to 0
    for (int i = 0; i < N; i++) begin
      int sum = deficit[i] + int'(refund[i]);
      if (refund[i] == '0) continue;
      if (owner_valid && (owner == i)) begin
        o_owner_refunds++;
        if (sum > int'(weight[i])) o_owner_limited++;
        deficit[i] = (sum > int'(weight[i])) ? int'(weight[i]) : sum;
      end else begin
        o_other_refunds++;
        if (sum > 0) o_other_limited++;
        deficit[i] = (sum > 0) ? 0 : sum;
      end
    end

    if (owner_valid) begin
      int held = deficit[owner];
      if (accept) deficit[owner] -= int'(cost);
      released = burst_end || !req[owner];
      finished = released || (accept && (int'(cost) >= held));
      if (released && (deficit[owner] > 0)) deficit[owner] = 0;
    end
    if (!owner_valid || finished) begin
      for (int step = 0; step < N; step++) begin
        int candidate = (start + step) % N;
        if (!found && req[candidate] && !(released && (candidate == owner))) begin
          found = 1'b1;
          pick  = candidate;
        end
      end
      if (found) begin
        start = (pick + 1) % N;
        deficit[pick] += int'(weight[pick]);
        owner_valid = deficit[pick] > 0;
        owner       = pick;
        if (!owner_valid) o_debt_picks++;
      end else begin
        owner_valid = 1'b0;
      end
    end
  endfunction

  // Check that saturated requesters were served in proportion to their weights
  function automatic void check_shares();
    real share[N];
    real lowest = 1.0e30;
    real highest = 0.0;
    for (int i = 0; i < N; i++) begin
      share[i] = real'(served[i]) / real'(weight[i]);
      if (share[i] < lowest) lowest = share[i];
      if (share[i] > highest) highest = share[i];
    end
    if ((lowest <= 0.0) || (highest > lowest * 1.05)) begin
      fail($sformatf("service per weight ranges from %0.1f to %0.1f", lowest, highest));
    end
    o_fair_checks++;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed * 7919 + SALT);
    o_errors        = 0;
    o_accepts       = 0;
    o_debt_picks    = 0;
    o_fair_checks   = 0;
    o_owner_refunds = 0;
    o_owner_limited = 0;
    o_other_refunds = 0;
    o_other_limited = 0;
    model_valid     = 1'b0;
    after_reset     = 1'b0;
    owner_valid     = 1'b0;
    owner           = 0;
    start           = 0;
    phase_left      = 0;
    saturated       = 1'b0;
    req             = '0;
    weight          = '0;
    weight_next     = '0;
    cost            = '0;
    accept          = 1'b0;
    class_cost      = '0;
    class_accept    = '0;
    burst_end       = 1'b0;
    refund          = '0;
    for (int i = 0; i < N; i++) begin
      deficit[i] = 0;
      blocked[i] = 1'b0;
      served[i]  = 0;
    end
    forever begin
      @(posedge i_clk);

      // Check the registered grant
      if (model_valid) begin
        if (grant_valid !== owner_valid) begin
          fail($sformatf("grant valid %0b, expected %0b", grant_valid, owner_valid));
        end else if (owner_valid && (grant_idx !== IDX_W'(owner))) begin
          fail($sformatf("grant to %0d, expected %0d", grant_idx, owner));
        end
        for (int i = 0; i < N; i++) begin
          if (int'(u_dut.deficit_r[i]) != deficit[i]) begin
            fail($sformatf(
                 "deficit %0d is %0d, expected %0d", i, int'(u_dut.deficit_r[i]), deficit[i]));
          end
        end
      end

      // Serve the accepted head, then step the model
      if (!i_rst_n) begin
        for (int i = 0; i < N; i++) deficit[i] = 0;
        owner_valid = 1'b0;
        owner       = 0;
        start       = 0;
        model_valid = 1'b1;
        after_reset = 1'b1;
      end else if (model_valid) begin
        if (accept && owner_valid) begin
          void'(queue[owner].pop_front());
          served[owner] += longint'(cost);
          o_accepts++;
        end
        model_step();
        after_reset = 1'b0;
      end

      // Start and end the saturated window that measures shares
      if (i_saturate && !saturated) begin
        for (int i = 0; i < N; i++) begin
          served[i] = 0;
          weight_next[i] = QUANTUM_W'($urandom_range((1 << QUANTUM_W) - 1, MAX_COST));
        end
      end
      if (!i_saturate && saturated) begin
        check_shares();
      end
      saturated = i_saturate;

      // Refill the queues and choose this cycle's behaviour
      if (model_valid) begin
        logic [N-1:0] next_req;
        if (phase_left == 0) begin
          accept_pct = $urandom_range(1, 4) * 25;
          block_pct  = $urandom_range(3) * 10;
          end_pct    = $urandom_range(2) * 5;
          refund_pct = $urandom_range(2) * 15;
          phase_left = $urandom_range(300, 30);
          if (!saturated && ($urandom_range(3) == 0)) begin
            for (int i = 0; i < N; i++) begin
              weight_next[i] = QUANTUM_W'($urandom_range((1 << QUANTUM_W) - 1));
            end
          end
        end
        phase_left--;
        for (int i = 0; i < N; i++) begin
          while (queue[i].size() < QUEUE_DEPTH) queue[i].push_back($urandom_range(MAX_COST, 1));
          blocked[i]  = !saturated && ($urandom_range(99) < block_pct);
          next_req[i] = !blocked[i];
        end
        req <= next_req;

        // Give segments back at random outside the saturated window, which measures shares. A
        // requester whose weight is 0 gets no refund, because the refund would leave it, as the
        // owner, without credit.
        for (int i = 0; i < N; i++) begin
          if (!saturated && (weight_next[i] != '0) && ($urandom_range(99) < refund_pct)) begin
            refund[i] <= QUANTUM_W'($urandom_range(MAX_COST, 1));
          end else begin
            refund[i] <= '0;
          end
        end

        // The grant that the model holds now is the one the arbiter shows next cycle. The head's
        // cost is offered in one class and the others carry unrelated costs, so that only the
        // accepted class may be charged.
        if (owner_valid) begin
          logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] costs;
          int taken_class;
          bit take;
          taken_class = $urandom_range(NUM_CLASSES - 1);
          take = (saturated || after_reset || ($urandom_range(99) < accept_pct)) && next_req[owner];
          for (int k = 0; k < NUM_CLASSES; k++) costs[k] = QUANTUM_W'($urandom_range(MAX_COST));
          costs[taken_class] = QUANTUM_W'(queue[owner][0]);
          cost <= QUANTUM_W'(queue[owner][0]);
          accept <= take;
          class_cost <= costs;
          class_accept <= take ? (NUM_CLASSES'(1) << taken_class) : '0;
          burst_end <= !saturated && ($urandom_range(99) < end_pct);
        end else begin
          logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] costs;
          for (int k = 0; k < NUM_CLASSES; k++) costs[k] = QUANTUM_W'($urandom_range(MAX_COST));
          cost         <= costs[0];
          accept       <= 1'b0;
          class_cost   <= costs;
          class_accept <= '0;
          burst_end    <= !saturated && ($urandom_range(99) < end_pct);
        end
      end
      weight <= weight_next;
    end
  end

endmodule

module tb_kus_drr_arb;

  localparam int CYCLES = 40000;
  localparam int BENCHES = 4;
  localparam int WINDOW_START = 2000;
  localparam int WINDOW_END = 10000;

  logic clk;
  logic rst_n;
  logic saturate;
  int   seed;
  int   errors       [BENCHES];
  int   accepts      [BENCHES];
  int   debt_picks   [BENCHES];
  int   fair_checks  [BENCHES];
  int   owner_refunds[BENCHES];
  int   owner_limited[BENCHES];
  int   other_refunds[BENCHES];
  int   other_limited[BENCHES];
  int   total_errors;

  tb_kus_drr_arb_bench #(
      .SALT     (1),
      .N        (4),
      .QUANTUM_W(5),
      .DEFICIT_W(6),
      .MAX_COST (20)
  ) u_four (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_saturate     (saturate),
      .o_errors       (errors[0]),
      .o_accepts      (accepts[0]),
      .o_debt_picks   (debt_picks[0]),
      .o_fair_checks  (fair_checks[0]),
      .o_owner_refunds(owner_refunds[0]),
      .o_owner_limited(owner_limited[0]),
      .o_other_refunds(other_refunds[0]),
      .o_other_limited(other_limited[0])
  );

  tb_kus_drr_arb_bench #(
      .SALT     (2),
      .N        (3),
      .QUANTUM_W(6),
      .DEFICIT_W(9),
      .MAX_COST (40)
  ) u_three (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_saturate     (saturate),
      .o_errors       (errors[1]),
      .o_accepts      (accepts[1]),
      .o_debt_picks   (debt_picks[1]),
      .o_fair_checks  (fair_checks[1]),
      .o_owner_refunds(owner_refunds[1]),
      .o_owner_limited(owner_limited[1]),
      .o_other_refunds(other_refunds[1]),
      .o_other_limited(other_limited[1])
  );

  tb_kus_drr_arb_bench #(
      .SALT     (3),
      .N        (1),
      .QUANTUM_W(4),
      .DEFICIT_W(5),
      .MAX_COST (12)
  ) u_one (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_saturate     (saturate),
      .o_errors       (errors[2]),
      .o_accepts      (accepts[2]),
      .o_debt_picks   (debt_picks[2]),
      .o_fair_checks  (fair_checks[2]),
      .o_owner_refunds(owner_refunds[2]),
      .o_owner_limited(owner_limited[2]),
      .o_other_refunds(other_refunds[2]),
      .o_other_limited(other_limited[2])
  );

  // Three classes of cost, as the crossbar charges posted, non-posted and completion TLPs
  tb_kus_drr_arb_bench #(
      .SALT       (4),
      .N          (4),
      .NUM_CLASSES(3),
      .QUANTUM_W  (6),
      .DEFICIT_W  (7),
      .MAX_COST   (40)
  ) u_classes (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_saturate     (saturate),
      .o_errors       (errors[3]),
      .o_accepts      (accepts[3]),
      .o_debt_picks   (debt_picks[3]),
      .o_fair_checks  (fair_checks[3]),
      .o_owner_refunds(owner_refunds[3]),
      .o_owner_limited(owner_limited[3]),
      .o_other_refunds(other_refunds[3]),
      .o_other_limited(other_limited[3])
  );

  always #5 clk = !clk;

  initial begin
    clk      = 1'b0;
    rst_n    = 1'b0;
    saturate = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_kus_drr_arb: seed %0d, %0d cycles", seed, CYCLES);

    // Reset at the start and twice in mid-traffic, never inside the saturated window
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      saturate <= (cycle >= WINDOW_START) && (cycle < WINDOW_END);
      if ((cycle == CYCLES / 3) || (cycle == 2 * CYCLES / 3) ||
          ((cycle > WINDOW_END) && ($urandom_range(
              9999
          ) == 0))) begin
        rst_n <= 1'b0;
      end else if (!rst_n && ($urandom_range(2) == 0)) begin
        rst_n <= 1'b1;
      end
      if (((cycle + 1) % 10000) == 0) begin
        $display("tb_kus_drr_arb: cycle %0d, accepts %0d/%0d/%0d/%0d, errors %0d", cycle + 1,
                 accepts[0], accepts[1], accepts[2], accepts[3], errors.sum());
      end
    end

    // Judge the run
    total_errors = errors.sum();
    for (int i = 0; i < BENCHES; i++) begin
      if ((accepts[i] < 5000) || (fair_checks[i] != 1)) begin
        $error("bench %0d: %0d accepts, %0d share checks", i, accepts[i], fair_checks[i]);
        total_errors++;
      end
    end
    // Require refunds of every kind in every bench, limited and not
    for (int i = 0; i < BENCHES; i++) begin
      $display(
          "tb_kus_drr_arb: bench %0d, owner refunds %0d (%0d limited), others %0d (%0d limited)",
          i, owner_refunds[i], owner_limited[i], other_refunds[i], other_limited[i]);
      if ((owner_limited[i] < 20) || (owner_refunds[i] - owner_limited[i] < 20) ||
          (other_limited[i] < 20) || (other_refunds[i] - other_limited[i] < 20)) begin
        $error("bench %0d: too few refunds of some kind", i);
        total_errors++;
      end
    end
    if (debt_picks[0] + debt_picks[1] < 10) begin
      $error("requesters were picked in debt only %0d times", debt_picks[0] + debt_picks[1]);
      total_errors++;
    end
    if (total_errors == 0) begin
      $display("TEST PASSED tb_kus_drr_arb");
    end else begin
      $display("TEST FAILED tb_kus_drr_arb: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
