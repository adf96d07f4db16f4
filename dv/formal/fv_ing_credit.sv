// Ingress credit counter proof harness

module fv_ing_credit
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int SHARE   = 8,
    parameter int MAX_DCR = 4,
    parameter bit EXACT   = 1'b1,
    parameter int STARTS  = ING_LANES
) (
    input logic                            i_clk,
    input logic                            i_slot_up,
    // starts of a beat
    input logic       [ING_LANES-1:0]      i_cand,
    input cls_e       [ING_LANES-1:0]      i_cls,
    input logic       [ING_LANES-1:0][2:0] i_dcr,
    // credits given back at the start, taken back, released
    input logic       [ING_LANES-1:0]      i_return,
    input logic       [ING_LANES-1:0]      i_uncount,
    input cls_e       [ING_LANES-1:0]      i_uncount_cls,
    input logic       [ING_LANES-1:0][2:0] i_uncount_dcr,
    input logic                            i_release,
    input cls_e                            i_release_cls,
    input logic       [          2:0]      i_release_dcr
);

  localparam int W = 20;

  typedef logic signed [W-1:0] wide_t;

  logic started_r = 1'b0;
  logic rst_n_r = 1'b0;
  csr_stack_t csr;
  ing_tlp_t [ING_LANES-1:0] tlp;
  ing_cr_t [ING_LANES-1:0] cr_return;
  ing_cr_t [ING_LANES-1:0] cr_uncount;
  ing_cr_t cr_release;
  logic [ING_LANES-1:0] overflow;
  fc_set_t [STACK_SLOTS-1:0] alloc;
  fc_set_t [STACK_SLOTS-1:0] rcvd;
  fc_set_t [STACK_SLOTS-1:0] adv_limit;
  logic [STACK_SLOTS-1:0] init_ok;

  // Per class: header credits in [c][0], data credits in [c][1]
  wide_t [NUM_CLS-1:0][1:0] share;
  wide_t [NUM_CLS-1:0][1:0] accepted;
  wide_t [NUM_CLS-1:0][1:0] returned;
  wide_t [NUM_CLS-1:0][1:0] taken;
  wide_t [NUM_CLS-1:0][1:0] released;
  wide_t [NUM_CLS-1:0][1:0] back;
  wide_t [NUM_CLS-1:0][1:0] advertised;
  wide_t [NUM_CLS-1:0][1:0] held_nxt;
  wide_t [NUM_CLS-1:0][1:0] ret_now;
  wide_t [NUM_CLS-1:0][1:0] unspent_now;
  wide_t [NUM_CLS-1:0][1:0] unspent_out;
  wide_t [NUM_CLS-1:0][1:0] accepted_r;
  wide_t [NUM_CLS-1:0][1:0] pending_r;
  wide_t [NUM_CLS-1:0][1:0] returned_r;
  wide_t [NUM_CLS-1:0][1:0] back_r;
  wide_t [NUM_CLS-1:0][1:0] taken_r;
  wide_t [NUM_CLS-1:0][1:0] held_r;
  wide_t [NUM_CLS-1:0][1:0] held_prev_r;
  wide_t [NUM_CLS-1:0][1:0] ret_r;
  wide_t [NUM_CLS-1:0][1:0] unspent_r;
  wide_t [NUM_CLS-1:0][1:0] counted_nxt;
  wide_t [NUM_CLS-1:0][1:0] counted_r;
  fc_set_t alloc_prev_r;
  logic up_r;
  logic was_up_r;
  logic [1:0] down_cycles_r;

  // Hold reset for two cycles, so that the block's registers are reset before its assertions run
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r   <= started_r;
  end

  // Give P and Cpl SHARE credits of each kind, NP keeps its fixed 64
  always_comb begin
    csr = '0;
    csr.p_hdr = FC_HDR_W'(SHARE);
    csr.p_data = FC_DATA_W'(SHARE);
    csr.cpl_hdr = FC_HDR_W'(SHARE);
    csr.cpl_data = FC_DATA_W'(SHARE);
    for (int c = 0; c < NUM_CLS; c++) begin
      share[c][0] = (c == int'(CLS_NP)) ? wide_t'(64) : wide_t'(SHARE);
      share[c][1] = (c == int'(CLS_NP)) ? wide_t'(64) : wide_t'(SHARE);
    end
  end

  // Build the starts as the parser does, credits of earlier starts of the class included
  always_comb begin
    tlp = '0;
    cr_return = '0;
    cr_uncount = '0;
    for (int k = 0; k < ING_LANES; k++) begin
      tlp[k].cand = i_cand[k];
      tlp[k].cls = i_cls[k];
      tlp[k].dcr = DCR_W'(i_dcr[k]);
      for (int j = 0; j <= k; j++) begin
        if (i_cand[j] && i_cls[j] == i_cls[k]) begin
          tlp[k].pfx_h = tlp[k].pfx_h + 3'd1;
          tlp[k].pfx_d = tlp[k].pfx_d + PFX_D_W'(i_dcr[j]);
        end
      end
      cr_return[k] = '{valid: i_return[k], slot: '0, cls: i_cls[k], dcr: DCR_W'(i_dcr[k])};
      cr_uncount[k] = '{valid: i_uncount[k], slot: '0, cls: i_uncount_cls[k],
                        dcr: DCR_W'(i_uncount_dcr[k])};
    end
    cr_release = '{valid: i_release, slot: '0, cls: i_release_cls, dcr: DCR_W'(i_release_dcr)};
  end

  // Advertise every allocated credit, as the link layer does below its field limits
  always_comb begin
    adv_limit = '0;
    adv_limit[0] = alloc[0];
  end

  kus_ing_credit #(
      .NUM_SLOTS(1)
  ) u_credit (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_mode      (BIF_X16),
      .i_csr_stack (csr),
      .i_slot_up   ({3'b000, i_slot_up}),
      .i_tlp       (tlp),
      .o_overflow  (overflow),
      .i_fc_adv    (adv_limit),
      .i_return    (cr_return),
      .i_uncount   (cr_uncount),
      .i_release   (cr_release),
      .i_min_cells ('1),
      .i_min_hdrs  ('1),
      .o_fc_alloc  (alloc),
      .o_fc_rcvd   (rcvd),
      .o_fc_init_ok(init_ok)
  );

  // Count the credits of each class that this cycle accepts, gives back and releases
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      accepted[c] = '0;
      returned[c] = '0;
      taken[c] = '0;
      released[c] = '0;
      for (int j = 0; j < ING_LANES; j++) begin
        if (i_cand[j] && !overflow[j] && i_cls[j] == cls_e'(c)) begin
          accepted[c][0] = accepted[c][0] + wide_t'(1);
          accepted[c][1] = accepted[c][1] + wide_t'(i_dcr[j]);
        end
        if (i_return[j] && i_cls[j] == cls_e'(c)) begin
          returned[c][0] = returned[c][0] + wide_t'(1);
          returned[c][1] = returned[c][1] + wide_t'(i_dcr[j]);
        end
        if (i_uncount[j] && i_uncount_cls[j] == cls_e'(c)) begin
          taken[c][0] = taken[c][0] + wide_t'(1);
          taken[c][1] = taken[c][1] + wide_t'(i_uncount_dcr[j]);
        end
      end
      if (i_release && i_release_cls == cls_e'(c)) begin
        released[c][0] = wide_t'(1);
        released[c][1] = wide_t'(i_release_dcr);
      end
      for (int k = 0; k < 2; k++) begin
        back[c][k] = released[c][k] + returned_r[c][k];
        held_nxt[c][k] = held_r[c][k] + accepted_r[c][k] - back[c][k] - taken[c][k];
        counted_nxt[c][k] = counted_r[c][k] + accepted[c][k] - taken[c][k];
      end
    end
  end

  // Derive the credits advertised in the last cycle from the change of o_fc_alloc. The block
  // registers the slot state, so the last update used the state of two cycles ago. While the slot
  // is down every credit given back goes to the partner's allocation at once.
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      advertised[c][0] = wide_t'(FC_HDR_W'(alloc[0][c].hdr - alloc_prev_r[c].hdr));
      advertised[c][1] = wide_t'(FC_DATA_W'(alloc[0][c].data - alloc_prev_r[c].data));
      unspent_out[c][0] = wide_t'(FC_HDR_W'(alloc[0][c].hdr - rcvd[0][c].hdr));
      unspent_out[c][1] = wide_t'(FC_DATA_W'(alloc[0][c].data - rcvd[0][c].data));
      for (int k = 0; k < 2; k++) begin
        if (was_up_r) begin
          ret_now[c][k] = ret_r[c][k] + back_r[c][k] - advertised[c][k];
        end else begin
          ret_now[c][k] = '0;
        end
        unspent_now[c][k] = unspent_r[c][k] - pending_r[c][k] + taken_r[c][k] + advertised[c][k];
      end
    end
  end

  // Keep the model counts, a cycle behind where they depend on o_fc_alloc
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      accepted_r <= '0;
      pending_r <= '0;
      returned_r <= '0;
      back_r <= '0;
      taken_r <= '0;
      held_r <= '0;
      held_prev_r <= '0;
      ret_r <= '0;
      unspent_r <= share;
      counted_r <= '0;
      up_r <= 1'b0;
      was_up_r <= 1'b0;
      down_cycles_r <= 2'd3;
      alloc_prev_r <= alloc[0];
    end else begin
      accepted_r <= accepted;
      pending_r <= accepted_r;
      returned_r <= returned;
      back_r <= back;
      taken_r <= taken;
      held_r <= held_nxt;
      held_prev_r <= held_r;
      ret_r <= ret_now;
      unspent_r <= unspent_now;
      counted_r <= counted_nxt;
      up_r <= i_slot_up;
      was_up_r <= up_r;
      down_cycles_r <= i_slot_up ? 2'd0 : (down_cycles_r == 2'd3) ? 2'd3 : down_cycles_r + 2'd1;
      alloc_prev_r <= alloc[0];
    end
  end

  // Keep the partner to credit sizes of up to MAX_DCR, and send only while the slot is up
  for (genvar j = 0; j < ING_LANES; j++) begin : g_lane_rules
    m_dcr_in_range :
    assume property (@(posedge i_clk) i_dcr[j] <= 3'(MAX_DCR) && i_uncount_dcr[j] <= 3'(MAX_DCR));

    m_class_legal :
    assume property (@(posedge i_clk) i_cls[j] != cls_e'(2'd3) && i_uncount_cls[j] != cls_e'(2'd3));

    m_starts_while_up :
    assume property (@(posedge i_clk) i_slot_up || !i_cand[j]);

    // Leave the lanes from STARTS on idle, for the deeper bounded proof
    if (j >= STARTS) begin : g_unused
      m_starts_limited :
      assume property (@(posedge i_clk) !i_cand[j] && !i_uncount[j]);
    end

    // Give back at the start only a start that was counted
    m_return_counted :
    assume property (@(posedge i_clk) !i_return[j] || (i_cand[j] && !overflow[j]));
  end

  m_release_legal :
  assume property (@(posedge i_clk) i_release_dcr <= 3'(MAX_DCR)
                   && i_release_cls != cls_e'(2'd3));

  m_no_events_in_reset :
  assume property (@(posedge i_clk) rst_n_r || (i_cand == '0 && i_return == '0
                   && i_uncount == '0 && !i_release));

  // Release only credits that are held, and take back only credits counted since the slot came up
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_class_rules
    m_release_held :
    assume property (@(posedge i_clk) !rst_n_r || (held_nxt[c][0] >= 0 && held_nxt[c][1] >= 0));

    m_uncount_counted :
    assume property (@(posedge i_clk) !rst_n_r
        || (counted_nxt[c][0] >= 0 && counted_nxt[c][1] >= 0));
  end

  // Consumed credits stay within those advertised, returns within those released
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_checks
    for (genvar k = 0; k < 2; k++) begin : g_kind
      a_unspent_not_negative :
      assert property (@(posedge i_clk) !rst_n_r || unspent_now[c][k] >= 0);

      a_unspent_within_share :
      assert property (@(posedge i_clk) !rst_n_r || unspent_now[c][k] <= share[c][k]);

      a_unspent_matches :
      assert property (@(posedge i_clk) !rst_n_r || unspent_out[c][k] == unspent_now[c][k]);

      a_returns_not_negative :
      assert property (@(posedge i_clk) !rst_n_r || ret_now[c][k] >= 0);

      a_credits_within_share :
      assert property (@(posedge i_clk) !rst_n_r
                       || unspent_now[c][k] + held_r[c][k] + ret_now[c][k] <= share[c][k]);

      // Every credit released or taken back must come back to the partner, whether the slot is
      // up or down
      if (EXACT) begin : g_exact
        a_credits_conserved :
        assert property (@(posedge i_clk) !rst_n_r
                         || unspent_now[c][k] + held_r[c][k] + ret_now[c][k] == share[c][k]);
      end
    end
  end

  // Reach: the guard advertises released credits while the slot stays up
  c_return_while_up :
  cover property (@(posedge i_clk) rst_n_r && was_up_r && up_r && i_slot_up
                  && advertised[CLS_P][0] > 0);

  // Sum the starts given back that the block has registered
  wide_t [NUM_CLS-1:0] given_back_hdr;
  wide_t [NUM_CLS-1:0] given_back_data;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      given_back_hdr[c] = '0;
      given_back_data[c] = '0;
      for (int j = 0; j < ING_LANES; j++) begin
        if (u_credit.return_r[j].valid && u_credit.return_r[j].slot == 2'd0
            && u_credit.return_r[j].cls == cls_e'(c)) begin
          given_back_hdr[c] = given_back_hdr[c] + wide_t'(1);
          given_back_data[c] = given_back_data[c] + wide_t'(u_credit.return_r[j].dcr);
        end
      end
    end
  end

  // Auxiliary invariants for induction: reset runs its two cycles in order, and the block shows its
  // reset allocation in the second one, where the model takes its first sample of it
  a_reset_sequence :
  assert property (@(posedge i_clk) started_r || !rst_n_r);

  // Auxiliary invariants: the model's slot state agrees with the block's, and the guard is in a
  // legal phase
  a_slot_state_matches :
  assert property (@(posedge i_clk) !rst_n_r || (u_credit.slot_up_r == {3'b000, up_r}
                   && up_r == (down_cycles_r == 2'd0) && (down_cycles_r != 2'd1 || was_up_r)
                   && (down_cycles_r < 2'd2 || !was_up_r)));

  a_guard_phase_legal :
  assert property (@(posedge i_clk) !rst_n_r || u_credit.guard_r inside {3'd0, 3'd1, 3'd2, 3'd3}
                   || (u_credit.guard_r == 3'd4 && u_credit.hold_r inside {2'd1, 2'd2}));

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_reset
    a_reset_allocation :
    assert property (@(posedge i_clk) rst_n_r || !started_r
        || (alloc[0][c].hdr == FC_HDR_W'(share[c][0])
            && alloc[0][c].data == FC_DATA_W'(share[c][1]) && rcvd[0][c] == '0));
  end

  // Auxiliary invariants: no starts while the slot is down, and the counters of the block agree
  // with the model counts
  a_quiet_while_down :
  assert property (@(posedge i_clk) !rst_n_r || ((up_r || accepted_r == '0)
      && (down_cycles_r < 2'd2 || pending_r == '0) && (!up_r || down_cycles_r == '0)));

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_aux
    a_pending_matches :
    assert property (@(posedge i_clk) !rst_n_r
        || (u_credit.pend_r[0][c].hdr == FC_HDR_W'(accepted_r[c][0])
            && u_credit.pend_r[0][c].data == FC_DATA_W'(accepted_r[c][1])));

    a_held_matches :
    assert property (@(posedge i_clk) !rst_n_r
        || (u_credit.held_r[0][c].hdr == FC_HDR_W'(held_r[c][0])
            && u_credit.held_r[0][c].data == FC_DATA_W'(held_r[c][1])));

    a_returns_match :
    assert property (@(posedge i_clk) !rst_n_r
        || (u_credit.ret_r[0][c].hdr == FC_HDR_W'(ret_now[c][0])
            && u_credit.ret_r[0][c].data == FC_DATA_W'(ret_now[c][1])));

    a_avail_matches :
    assert property (@(posedge i_clk) !rst_n_r
        || (u_credit.avail_r[0][c].hdr == FC_HDR_W'(unspent_now[c][0])
            && u_credit.avail_r[0][c].data == FC_DATA_W'(unspent_now[c][1])));

    a_model_bounded :
    assert property (@(posedge i_clk) !rst_n_r
        || (held_r[c][0] >= 0 && held_r[c][0] <= share[c][0] && held_r[c][1] >= 0
            && held_r[c][1] <= share[c][1] && ret_now[c][0] <= share[c][0]
            && ret_now[c][1] <= share[c][1]));

    a_model_steps_bounded :
    assert property (@(posedge i_clk) !rst_n_r
        || (accepted_r[c][0] >= 0 && accepted_r[c][0] <= wide_t'(4) && accepted_r[c][1] >= 0
            && accepted_r[c][1] <= wide_t'(4 * MAX_DCR) && pending_r[c][0] >= 0
            && pending_r[c][0] <= wide_t'(4)
            && pending_r[c][1] >= 0 && pending_r[c][1] <= wide_t'(4 * MAX_DCR)
            && returned_r[c][0] >= 0 && returned_r[c][0] <= accepted_r[c][0]
            && returned_r[c][1] >= 0 && returned_r[c][1] <= accepted_r[c][1]
            && taken_r[c][0] >= 0 && taken_r[c][0] <= wide_t'(4) && taken_r[c][1] >= 0
            && taken_r[c][1] <= wide_t'(4 * MAX_DCR) && back_r[c][0] >= 0
            && back_r[c][0] <= wide_t'(5)
            && back_r[c][1] >= 0 && back_r[c][1] <= wide_t'(5 * MAX_DCR)));

    a_pending_within_unspent :
    assert property (@(posedge i_clk) !rst_n_r
        || (unspent_now[c][0] >= accepted_r[c][0] && unspent_now[c][1] >= accepted_r[c][1]));

    a_held_history :
    assert property (@(posedge i_clk) !rst_n_r
        || (held_r[c][0] == held_prev_r[c][0] + pending_r[c][0] - back_r[c][0] - taken_r[c][0]
            && held_r[c][1] == held_prev_r[c][1] + pending_r[c][1] - back_r[c][1]
                               - taken_r[c][1]));

    a_given_back_matches :
    assert property (@(posedge i_clk) !rst_n_r
        || (returned_r[c][0] == wide_t'(given_back_hdr[c])
            && returned_r[c][1] == wide_t'(given_back_data[c])));

    a_received_matches :
    assert property (@(posedge i_clk) !rst_n_r
        || (rcvd[0][c].hdr == FC_HDR_W'(counted_r[c][0] - accepted_r[c][0])
            && rcvd[0][c].data == FC_DATA_W'(counted_r[c][1] - accepted_r[c][1])));

    // Between the sample and the decision the snapshot stays within the returns
    a_snapshot_within_returns :
    assert property (@(posedge i_clk) !rst_n_r
        || !(u_credit.guard_r == 3'd1 || u_credit.guard_r == 3'd2 || u_credit.guard_r == 3'd3)
        || (u_credit.snap_r[0][c].hdr <= u_credit.ret_r[0][c].hdr
            && u_credit.snap_r[0][c].data <= u_credit.ret_r[0][c].data));
  end

endmodule
