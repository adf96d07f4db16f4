// Crossbar deficit round-robin arbiter of one egress port

module kus_xbar_drr #(
    parameter int N = 10,
    parameter int QUANTUM_W = 9,
    parameter int DEFICIT_W = QUANTUM_W + 1,
    // Largest charge of one grant, which bounds how far a deficit goes below zero
    parameter int MAX_COST = 17,
    localparam int IDX_W = $clog2(N),
    localparam int DEBT_W = $clog2(MAX_COST + 1)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [        N-1:0]                i_req,
    // quanta, from registers
    input  logic [        N-1:0][QUANTUM_W-1:0] i_quantum,
    // charge of the owner's admission of the cycle before
    input  logic                                i_accept,
    input  logic [QUANTUM_W-1:0]                i_cost,
    // end of the owner's turn, registered by the caller in the cycle before
    input  logic                                i_end,
    // segments given back to each requester, from registers
    input  logic [        N-1:0][QUANTUM_W-1:0] i_refund,
    output logic                                o_owner_valid,
    output logic [        N-1:0]                o_owner,
    output logic [    IDX_W-1:0]                o_owner_idx,
    // the charge ends the owner's turn in this cycle
    output logic                                o_spending,
    // the turn ends in this cycle, so a registered end of it no longer applies
    output logic                                o_turn_ends,
    // owner of the next cycle if the turn ends in this one, one-hot or zero
    output logic [        N-1:0]                o_next
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  // Sums of a deficit, a quantum and a refund
  typedef logic signed [DEFICIT_W+1:0] sum_t;

  deficit_t [N-1:0] deficit_r;
  deficit_t [N-1:0] deficit_nxt;
  logic             owner_valid_r;
  logic     [N-1:0] owner_r;
  logic     [N-1:0] after_r;

  sum_t     [N-1:0] with_refund;
  sum_t     [N-1:0] with_refill;
  deficit_t [N-1:0] kept;
  deficit_t [N-1:0] refilled;
  logic     [N-1:0] positive;
  logic     [N-1:0] waiting_positive;
  deficit_t         owner_deficit;
  deficit_t         owner_quantum;
  sum_t             owner_refill;
  sum_t             owner_refund;
  sum_t             owner_renew;
  sum_t             cost;
  logic             spent;
  logic             left_positive;
  logic             renewed_positive;
  deficit_t         left_refunded;
  deficit_t         renewed_refunded;
  deficit_t         charged;
  deficit_t         charged_out;
  deficit_t         renewed;
  logic             release_owner;
  logic             free;

  logic     [N-1:0] pick_keep;
  logic     [N-1:0] pick_drop;
  logic     [N-1:0] pick;
  logic             pick_found;
  logic             pick_positive;
  logic             repick;
  logic     [N-1:0] after_nxt;
  logic     [N-1:0] offer;

  if (DEFICIT_W < QUANTUM_W + 1) begin : g_width_check
    $error("kus_xbar_drr: DEFICIT_W must be at least QUANTUM_W + 1");
  end

  // Take the lowest requester at or after the pointer, else the lowest one
  function automatic logic [N-1:0] rr_pick(logic [N-1:0] req, logic [N-1:0] after);
    logic [N-1:0] late;
    logic [N-1:0] pool;
    logic [N-1:0] one;
    logic         seen;
    late = req & after;
    pool = (late != '0) ? late : req;
    one  = '0;
    seen = 1'b0;
    for (int i = 0; i < N; i++) begin
      one[i] = pool[i] && !seen;
      seen   = seen || pool[i];
    end
    return one;
  endfunction

  // Sum every deficit with its refund and its refill ahead of the charge. A requester that does
  // not own the turn has a deficit between zero and less than one charge below it, so its refill
  // is positive when its quantum exceeds that debt, a compare of a few bits.
  for (genvar i = 0; i < N; i++) begin : g_refill
    logic [DEBT_W-1:0] debt;
    assign debt = DEBT_W'(-deficit_r[i]);
    assign with_refund[i] = sum_t'(deficit_r[i]) + sum_t'({1'b0, i_refund[i]});
    assign with_refill[i] = sum_t'(deficit_r[i]) + sum_t'({1'b0, i_quantum[i]}) +
        sum_t'({1'b0, i_refund[i]});
    assign waiting_positive[i] = ((i_quantum[i] >> DEBT_W) != '0) ||
        (i_quantum[i][DEBT_W-1:0] > debt);
    assign positive[i] = (owner_valid_r && owner_r[i]) ? renewed_positive : waiting_positive[i];
    // Limit the refunded deficits: the owner of the next cycle keeps at most its quantum and
    // every other requester at most a deficit of zero, so that a refund never makes a requester
    // that waits for its turn richer. The refill exceeds the quantum exactly when the refunded
    // deficit is positive, so each limit is the sign of a sum.
    assign kept[i] = (with_refund[i] > sum_t'(0)) ? deficit_t'(0) : deficit_t'(with_refund[i]);
    assign refilled[i] = waiting_positive[i] ?
        ((with_refund[i] > sum_t'(0)) ? deficit_t'({1'b0, i_quantum[i]}) :
         deficit_t'(with_refill[i])) :
        ((with_refill[i] > sum_t'(0)) ? deficit_t'(0) : deficit_t'(with_refill[i]));
  end

  // Select the owner's deficit, quantum and sums
  always_comb begin
    owner_deficit = '0;
    owner_quantum = '0;
    owner_refund  = '0;
    owner_renew   = '0;
    for (int i = 0; i < N; i++) begin
      if (owner_r[i]) begin
        owner_deficit = owner_deficit | deficit_r[i];
        owner_quantum = owner_quantum | deficit_t'({1'b0, i_quantum[i]});
        owner_refund  = owner_refund | with_refund[i];
        owner_renew   = owner_renew | with_refill[i];
      end
    end
    owner_refill = sum_t'(owner_deficit) + sum_t'(owner_quantum);
  end

  // Charge the owner and end its turn when the deficit is spent or released. The charge comes
  // last: each outcome is one compare or one subtraction of the charge from a sum of registers.
  assign cost = i_accept ? sum_t'({1'b0, i_cost}) : '0;
  assign spent = owner_valid_r && i_accept && (cost >= sum_t'(owner_deficit));
  assign left_positive = sum_t'(owner_deficit) > cost;
  assign renewed_positive = owner_refill > cost;
  assign left_refunded = deficit_t'(owner_refund - cost);
  assign renewed_refunded = deficit_t'(owner_renew - cost);
  assign charged = ((owner_refund - sum_t'(owner_quantum)) > cost) ? owner_quantum : left_refunded;
  assign charged_out = (owner_refund > cost) ? deficit_t'(0) : left_refunded;
  assign renewed          = renewed_positive ?
      (((owner_renew - sum_t'(owner_quantum)) > cost) ? owner_quantum :
       renewed_refunded) :
      ((owner_renew > cost) ? deficit_t'(0) : renewed_refunded);
  assign release_owner = owner_valid_r && (i_end || ((i_req & owner_r) == '0));
  assign free = !owner_valid_r || release_owner || spent;

  // Pick the next requester after the owner, the owner itself last. Both picks come from
  // registers, and the release only selects one.
  assign pick_keep = rr_pick(i_req, after_r);
  assign pick_drop = rr_pick(i_req & ~owner_r, after_r);
  assign pick = (owner_valid_r && release_owner) ? pick_drop : pick_keep;
  assign pick_found = pick != '0;
  assign pick_positive = (pick & positive) != '0;
  assign repick = owner_valid_r && ((pick & owner_r) != '0);

  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int i = 0; i < N; i++) begin
      after_nxt[i] = passed;
      passed       = passed || pick[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= 1'b0;
      owner_r       <= '0;
      after_r       <= '1;
    end else if (free) begin
      owner_valid_r <= pick_found && pick_positive;
      owner_r       <= pick;
      if (pick_found) begin
        after_r <= after_nxt;
      end
    end
  end

  // Update the deficits, refunds included
  always_comb begin
    for (int i = 0; i < N; i++) begin
      if (owner_valid_r && owner_r[i]) begin
        if (!free) begin
          deficit_nxt[i] = charged;
        end else if (repick) begin
          deficit_nxt[i] = renewed;
        end else if (release_owner && left_positive) begin
          deficit_nxt[i] = '0;
        end else begin
          deficit_nxt[i] = charged_out;
        end
      end else if (free && pick[i]) begin
        deficit_nxt[i] = refilled[i];
      end else begin
        deficit_nxt[i] = kept[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
    end else begin
      deficit_r <= deficit_nxt;
    end
  end

  // Show the owner that the turn has in the next cycle if it ends now. The caller offers it when
  // the turn ends, and the owner otherwise. A sole owner that is granted again with its refill is
  // bound already, so it is not shown.
  assign o_spending    = spent && !(repick && renewed_positive);
  assign o_turn_ends   = owner_valid_r && (release_owner || spent);
  assign o_next        = pick & positive & ~owner_r;
  assign offer         = free ? o_next : owner_r;
  assign o_owner_valid = owner_valid_r;
  assign o_owner       = owner_valid_r ? owner_r : '0;

  always_comb begin
    o_owner_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (owner_r[i]) o_owner_idx = o_owner_idx | IDX_W'(i);
    end
  end

  // Assertions
  a_owner_in_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owner_valid_r |-> owner_deficit > deficit_t'(0));

  a_owner_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_valid_r |-> $onehot(owner_r));

  a_offer_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(offer));

  // The offer is the owner of the next cycle, so a burst bound on it finds its turn
  a_offer_is_next_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offer != '0) |=> (owner_valid_r && (owner_r == $past(
      offer
  ))));

  a_accept_needs_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> owner_valid_r);

  for (genvar i = 0; i < N; i++) begin : g_deficit_checks
    a_others_not_in_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(owner_valid_r && owner_r[i]) |-> deficit_r[i] <= deficit_t'(0));

    // A charge is taken only by the owner, whose deficit is positive, so no deficit goes below
    // zero by a whole charge
    a_deficit_lower_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_r[i] > -deficit_t'(MAX_COST));
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_req, i_accept, i_end, i_refund}
  ));

endmodule
