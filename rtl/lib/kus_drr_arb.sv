// Deficit round-robin arbiter

module kus_drr_arb #(
    parameter int N = 4,
    parameter int NUM_CLASSES = 1,
    parameter int QUANTUM_W = 8,
    parameter int DEFICIT_W = QUANTUM_W + 1,
    // Largest charge of one grant, which bounds how far a deficit goes below zero
    parameter int MAX_COST = (1 << QUANTUM_W) - 1,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic [          N-1:0]                i_req,
    input  logic [          N-1:0][QUANTUM_W-1:0] i_weight,
    // cost of each class's head, early, and the class admitted, late and one-hot
    input  logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] i_cost,
    input  logic [NUM_CLASSES-1:0]                i_accept,
    input  logic                                  i_burst_end,
    // segments given back to each requester for grants that were not used, from registers
    input  logic [          N-1:0][QUANTUM_W-1:0] i_refund,
    // the accepted charge ends the owner's turn this cycle: it spends the deficit, and another
    // requester waits or the refill leaves the owner no credit
    output logic                                  o_spending,
    // the owner of the next cycle when the turn ends in this one, for a caller that hands over
    output logic                                  o_next_valid,
    output logic [      IDX_W-1:0]                o_next_idx,
    output logic                                  o_grant_valid,
    output logic [      IDX_W-1:0]                o_grant_idx
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [DEFICIT_W:0] refunded_t;

  deficit_t                   deficit_r              [N];
  deficit_t                   deficit_nxt            [N];
  deficit_t                   refill                 [N];
  deficit_t                   current                [N];
  logic     [          N-1:0] refill_positive;
  logic                       owner_valid_r;
  logic     [      IDX_W-1:0] owner_r;
  logic     [          N-1:0] after_r;
  logic     [          N-1:0] after_nxt;
  logic                       passed;

  deficit_t                   owner_deficit;
  deficit_t                   owner_weight;
  deficit_t                   owner_refill;
  deficit_t [NUM_CLASSES-1:0] class_left;
  deficit_t [NUM_CLASSES-1:0] class_renewed;
  logic     [NUM_CLASSES-1:0] class_spent;
  logic     [NUM_CLASSES-1:0] class_renewed_positive;
  logic     [NUM_CLASSES-1:0] accept;
  deficit_t                   spent_deficit;
  deficit_t                   renewed;
  logic                       renewed_positive;
  logic                       spent;
  logic                       release_owner;
  logic                       finish;
  logic                       free;

  logic     [          N-1:0] candidates;
  logic     [          N-1:0] late_candidates;
  logic     [          N-1:0] pool;
  logic     [          N-1:0] pick;
  logic     [      IDX_W-1:0] pick_idx;
  logic                       pick_found;
  logic                       repick;
  logic                       pick_positive;
  logic     [          N-1:0] ahead_pool;
  logic     [      IDX_W-1:0] ahead_idx;

  if (DEFICIT_W < QUANTUM_W + 1) begin : g_width_check
    $error("kus_drr_arb: DEFICIT_W must be at least QUANTUM_W + 1");
  end

  // Add the refunds. The owner keeps at most its quantum, and every other requester at most a
  // deficit of zero, so that a refund never makes a requester that waits for its turn richer.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      refunded_t sum;
      sum = refunded_t'(deficit_r[i]) + refunded_t'({2'b0, i_refund[i]});
      current[i] = deficit_r[i];
      if (i_refund[i] != '0) begin
        if (owner_valid_r && (owner_r == IDX_W'(i))) begin
          current[i] = (sum > refunded_t'({2'b0, i_weight[i]})) ?
              deficit_t'({1'b0, i_weight[i]}) : deficit_t'(sum);
        end else begin
          current[i] = (sum > refunded_t'(0)) ? deficit_t'(0) : deficit_t'(sum);
        end
      end
    end
  end

  // Refill every deficit in parallel, ahead of the pick
  for (genvar i = 0; i < N; i++) begin : g_refill
    assign refill[i]          = current[i] + deficit_t'({1'b0, i_weight[i]});
    assign refill_positive[i] = refill[i] > deficit_t'(0);
  end

  // Prepare the owner's charge for every class, so that the late accept only selects one
  assign owner_deficit = current[owner_r];
  assign owner_weight  = deficit_t'({1'b0, i_weight[owner_r]});
  assign owner_refill  = owner_deficit + owner_weight;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit_t cost;
      cost                      = deficit_t'({1'b0, i_cost[c]});
      class_spent[c]            = cost >= owner_deficit;
      class_left[c]             = owner_deficit - cost;
      class_renewed[c]          = owner_refill - cost;
      class_renewed_positive[c] = class_renewed[c] > deficit_t'(0);
    end
  end

  // Select the charge of the accepted class
  always_comb begin
    accept           = owner_valid_r ? i_accept : '0;
    spent            = |(accept & class_spent);
    spent_deficit    = (accept == '0) ? owner_deficit : '0;
    renewed          = (i_accept == '0) ? owner_refill : '0;
    renewed_positive = (i_accept == '0) && (owner_refill > deficit_t'(0));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (accept[c]) spent_deficit = spent_deficit | class_left[c];
      if (i_accept[c]) begin
        renewed          = renewed | class_renewed[c];
        renewed_positive = renewed_positive | class_renewed_positive[c];
      end
    end
  end

  assign release_owner = owner_valid_r && (i_burst_end || !i_req[owner_r]);
  assign finish        = release_owner || spent;
  assign free          = !owner_valid_r || finish;

  // Pick the next requester after the owner, the owner itself last
  always_comb begin
    candidates = i_req;
    if (release_owner) begin
      candidates[owner_r] = 1'b0;
    end
  end

  assign late_candidates = candidates & after_r;
  assign pool            = (|late_candidates) ? late_candidates : candidates;
  assign pick_found      = |pool;

  always_comb begin
    pick     = '0;
    pick_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pool[i]) begin
        pick     = '0;
        pick[i]  = 1'b1;
        pick_idx = IDX_W'(i);
      end
    end
  end

  always_comb begin
    passed = 1'b0;
    for (int i = 0; i < N; i++) begin
      after_nxt[i] = passed;
      passed       = passed || pick[i];
    end
  end

  // Grant only a requester whose refilled deficit is positive
  assign repick        = owner_valid_r && (pick_idx == owner_r);
  assign pick_positive = repick ? renewed_positive : refill_positive[pick_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= 1'b0;
      owner_r       <= '0;
      after_r       <= '1;
    end else if (free) begin
      owner_valid_r <= pick_found && pick_positive;
      if (pick_found) begin
        owner_r <= pick_idx;
        after_r <= after_nxt;
      end
    end
  end

  // Update the deficits
  always_comb begin
    for (int i = 0; i < N; i++) begin
      deficit_nxt[i] = current[i];
      if (owner_valid_r && (owner_r == IDX_W'(i))) begin
        if (free && pick_found && repick) begin
          deficit_nxt[i] = renewed;
        end else if (release_owner && (spent_deficit > deficit_t'(0))) begin
          deficit_nxt[i] = '0;
        end else begin
          deficit_nxt[i] = spent_deficit;
        end
      end else if (free && pick[i]) begin
        deficit_nxt[i] = refill[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N; i++) begin
        deficit_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        deficit_r[i] <= deficit_nxt[i];
      end
    end
  end

  // A sole requester whose charge spends its deficit is granted again with the refill, unless its
  // burst ends in the same cycle, which the caller knows without this output
  assign o_spending    = spent && (((i_req & ~(N'(1) << owner_r)) != '0) || !renewed_positive);
  // Pick the next owner from the requests alone for the caller. A turn that a charge ends is
  // never released in the same cycle, so this is the pick that the arbiter takes then.
  assign ahead_pool = (|(i_req & after_r)) ? (i_req & after_r) : i_req;

  always_comb begin
    ahead_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (ahead_pool[i]) ahead_idx = IDX_W'(i);
    end
  end

  assign o_next_valid  = (|i_req) &&
      ((owner_valid_r && (ahead_idx == owner_r)) ? renewed_positive : refill_positive[ahead_idx]);
  assign o_next_idx    = ahead_idx;
  assign o_grant_valid = owner_valid_r;
  assign o_grant_idx   = owner_r;

  // Assertions
  a_owner_in_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owner_valid_r |-> owner_deficit > deficit_t'(0));

  for (genvar i = 0; i < N; i++) begin : g_idle_deficit
    a_others_not_in_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(owner_valid_r && (owner_r == IDX_W'(i))) |-> deficit_r[i] <= deficit_t'(0));
  end

  // A charge is taken only by the owner, whose deficit is positive, so no deficit goes below zero
  // by a whole charge
  for (genvar i = 0; i < N; i++) begin : g_deficit_bound
    a_deficit_lower_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_r[i] > -deficit_t'(MAX_COST));
  end

  a_next_is_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_spending && !release_owner) |->
      ((o_next_idx == pick_idx) && (o_next_valid == (pick_found && pick_positive))));

  a_one_class_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_accept));

  a_accept_needs_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_accept != '0) |-> o_grant_valid);

  if (N < (1 << IDX_W)) begin : g_range
    a_owner_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_r < IDX_W'(N));
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_req, i_accept, i_burst_end, i_refund}
  ));

endmodule
