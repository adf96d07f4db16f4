// Ingress credit accounting

module kus_ing_credit
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int NUM_SLOTS = 4,
    parameter int CELLS_PER_BANK = 512,
    parameter int HDRS_PER_BANK = 184,
    parameter int GUARD_CELLS = 4,
    parameter int GUARD_HDRS = 4
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  bif_e                                      i_mode,
    input  csr_stack_t                                i_csr_stack,
    input  logic       [             STACK_SLOTS-1:0] i_slot_up,
    // overflow check of this beat's starts
    input  ing_tlp_t   [               ING_LANES-1:0] i_tlp,
    output logic       [               ING_LANES-1:0] o_overflow,
    // limit advertised to each partner, in the counters of this block
    input  fc_set_t    [             STACK_SLOTS-1:0] i_fc_adv,
    // credits given back to the partner, taken back, released
    input  ing_cr_t    [               ING_LANES-1:0] i_return,
    input  ing_cr_t    [               ING_LANES-1:0] i_uncount,
    input  ing_cr_t                                   i_release,
    // space left in the least free banks
    input  logic       [$clog2(CELLS_PER_BANK+1)-1:0] i_min_cells,
    input  logic       [ $clog2(HDRS_PER_BANK+1)-1:0] i_min_hdrs,
    output fc_set_t    [             STACK_SLOTS-1:0] o_fc_alloc,
    output fc_set_t    [             STACK_SLOTS-1:0] o_fc_rcvd,
    output logic       [             STACK_SLOTS-1:0] o_fc_init_ok
);

  localparam int SUM_W = 24;
  localparam int HOLD_CYCLES = 2;

  typedef logic [FC_HDR_W-1:0] hcnt_t;
  typedef logic [FC_DATA_W-1:0] dcnt_t;

  function automatic hcnt_t min_hdr(hcnt_t share_hdr);
    if (share_hdr > FC_HDR_W'(508)) return FC_HDR_W'(16);
    if (share_hdr > FC_HDR_W'(127)) return FC_HDR_W'(4);
    return FC_HDR_W'(1);
  endfunction

  function automatic dcnt_t min_data(dcnt_t share_data, logic non_posted);
    if (share_data > FC_DATA_W'(8188)) return FC_DATA_W'(32);
    if (non_posted) return (share_data > FC_DATA_W'(2047)) ? FC_DATA_W'(4) : FC_DATA_W'(2);
    return FC_DATA_W'(32);
  endfunction

  typedef enum logic [2:0] {
    GUARD_SAMPLE  = 3'd0,
    GUARD_SUM     = 3'd1,
    GUARD_COMPARE = 3'd2,
    GUARD_DECIDE  = 3'd3,
    GUARD_HOLD    = 3'd4
  } guard_e;

  bif_e mode;
  fc_set_t [STACK_SLOTS-1:0] share;
  fc_set_t [STACK_SLOTS-1:0] share_r;
  logic [STACK_SLOTS-1:0] slot_up_r;
  fc_set_t [STACK_SLOTS-1:0] alloc_r;
  fc_set_t [STACK_SLOTS-1:0] rcvd_r;
  fc_set_t [STACK_SLOTS-1:0] held_r;
  fc_set_t [STACK_SLOTS-1:0] avail_r;
  fc_set_t [STACK_SLOTS-1:0] room_r;
  fc_set_t [STACK_SLOTS-1:0] ret_r;
  fc_set_t [STACK_SLOTS-1:0] snap_r;
  logic [STACK_SLOTS-1:0] snap_load_r;
  fc_set_t [STACK_SLOTS-1:0] pend_r;
  fc_set_t [STACK_SLOTS-1:0] pend_nxt;
  logic [STACK_SLOTS-1:0] init_ok_r;
  guard_e guard_r;
  logic [1:0] hold_r;
  logic guard_wrap;
  logic [STACK_SLOTS-1:0][SUM_W-1:0] slot_cells_r;
  logic [STACK_SLOTS-1:0][SUM_W-1:0] slot_hdrs_r;
  logic [SUM_W-1:0] total_cells_r;
  logic [SUM_W-1:0] total_hdrs_r;
  logic pass;
  fc_set_t [STACK_SLOTS-1:0] adv_r;
  ing_cr_t [ING_LANES-1:0] return_r;
  logic unused_csr;

  // The mode fields of the stack controls reach this block through i_mode
  assign unused_csr = ^{i_csr_stack.bif_mode, i_csr_stack.bif_apply};

  assign mode = (NUM_SLOTS == 1) ? BIF_X16 : i_mode;

  // Share of each slot in the mode in force
  always_comb begin
    fc_set_t full;
    full[CLS_P].hdr    = i_csr_stack.p_hdr;
    full[CLS_P].data   = i_csr_stack.p_data;
    full[CLS_NP].hdr   = FC_HDR_W'(64);
    full[CLS_NP].data  = FC_DATA_W'(64);
    full[CLS_CPL].hdr  = i_csr_stack.cpl_hdr;
    full[CLS_CPL].data = i_csr_stack.cpl_data;
    share = '0;
    for (int c = 0; c < NUM_CLS; c++) begin
      case (mode)
        BIF_X8: begin
          share[0][c].hdr  = full[c].hdr >> 1;
          share[0][c].data = full[c].data >> 1;
          share[2][c].hdr  = full[c].hdr >> 1;
          share[2][c].data = full[c].data >> 1;
        end
        BIF_X4: begin
          for (int s = 0; s < STACK_SLOTS; s++) begin
            share[s][c].hdr  = full[c].hdr >> 2;
            share[s][c].data = full[c].data >> 2;
          end
        end
        default: share[0][c] = full[c];
      endcase
    end
  end

  // Check each start against the advertised credits left, in lane order
  always_comb begin
    o_overflow = '0;
    pend_nxt   = '0;
    for (int j = 0; j < ING_LANES; j++) begin
      fc_cnt_t room;
      fc_cnt_t used;
      room = room_r[i_tlp[j].slot][i_tlp[j].cls];
      used = pend_r[i_tlp[j].slot][i_tlp[j].cls];
      if (i_tlp[j].cand) begin
        o_overflow[j] = ((FC_HDR_W + 1)'(i_tlp[j].pfx_h) + (FC_HDR_W + 1)'(used.hdr)
                         > (FC_HDR_W + 1)'(room.hdr))
                     || ((FC_DATA_W + 1)'(i_tlp[j].pfx_d) + (FC_DATA_W + 1)'(used.data)
                         > (FC_DATA_W + 1)'(room.data));
      end
    end

    // Consumption is the prefix of the last start that fits
    for (int j = 0; j < ING_LANES; j++) begin
      if (i_tlp[j].cand && !o_overflow[j]) begin
        pend_nxt[i_tlp[j].slot][i_tlp[j].cls].hdr  = FC_HDR_W'(i_tlp[j].pfx_h);
        pend_nxt[i_tlp[j].slot][i_tlp[j].cls].data = FC_DATA_W'(i_tlp[j].pfx_d);
      end
    end
  end

  // Guard sequence: sample the returns, sum what is outstanding, then decide
  assign pass = ((SUM_W'(i_min_cells) << 3) >= total_cells_r + SUM_W'(8 * GUARD_CELLS))
             && ((SUM_W'(i_min_hdrs) << 2) >= total_hdrs_r + SUM_W'(4 * GUARD_HDRS));

  // Register the credits to advertise in the compare cycle, so that the decision adds a register
  // to the counters instead of a select of every sample. A slot that is down in the compare cycle
  // has its sample cleared, so it advertises nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adv_r <= '0;
    end else begin
      for (int s = 0; s < STACK_SLOTS; s++) begin
        adv_r[s] <= (guard_r == GUARD_COMPARE && pass && slot_up_r[s]) ? snap_r[s] : '0;
      end
    end
  end

  // Last hold cycle, after which the guard samples again
  assign guard_wrap = !(guard_r inside {GUARD_SAMPLE, GUARD_SUM, GUARD_COMPARE, GUARD_DECIDE})
      && hold_r == 2'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r <= GUARD_SAMPLE;
      hold_r  <= '0;
    end else begin
      case (guard_r)
        GUARD_SAMPLE: guard_r <= GUARD_SUM;
        GUARD_SUM: guard_r <= GUARD_COMPARE;
        GUARD_COMPARE: guard_r <= GUARD_DECIDE;
        GUARD_DECIDE: begin
          guard_r <= GUARD_HOLD;
          hold_r  <= 2'(HOLD_CYCLES);
        end
        default: begin
          hold_r <= hold_r - 2'd1;
          if (guard_wrap) begin
            guard_r <= GUARD_SAMPLE;
          end
        end
      endcase
    end
  end

  // Sample the returns of the slots that are up. Clear the sample of a slot that goes down,
  // because its returns then go to the partner at once and must not be advertised again if it
  // comes back up before the decision.
  // Decide the load a cycle ahead, and write the load and the hold as masks rather than as an
  // enable. An enable would be merged with the reset into one wide select, and the reset would
  // then miss the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_load_r <= '1;
    end else begin
      for (int s = 0; s < STACK_SLOTS; s++) begin
        snap_load_r[s] <= !i_slot_up[s] || guard_wrap;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r <= '0;
    end else begin
      for (int s = 0; s < STACK_SLOTS; s++) begin
        snap_r[s] <= (ret_r[s] & {$bits(fc_set_t) {snap_load_r[s] && slot_up_r[s]}}) |
            (snap_r[s] & {$bits(fc_set_t) {!snap_load_r[s]}});
      end
    end
  end

  // Sum the outstanding credits of every slot, the sampled returns included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_cells_r  <= '0;
      slot_hdrs_r   <= '0;
      total_cells_r <= '0;
      total_hdrs_r  <= '0;
    end else begin
      for (int s = 0; s < STACK_SLOTS; s++) begin
        logic [SUM_W-1:0] cells;
        logic [SUM_W-1:0] hdrs;
        cells = '0;
        hdrs  = '0;
        for (int c = 0; c < NUM_CLS; c++) begin
          cells = cells + SUM_W'(avail_r[s][c].data) + SUM_W'(ret_r[s][c].data)
                + SUM_W'(avail_r[s][c].hdr) + SUM_W'(ret_r[s][c].hdr);
          hdrs = hdrs + SUM_W'(avail_r[s][c].hdr) + SUM_W'(ret_r[s][c].hdr);
        end
        slot_cells_r[s] <= cells;
        slot_hdrs_r[s]  <= hdrs;
      end
      total_cells_r <= slot_cells_r[0] + slot_cells_r[1] + slot_cells_r[2] + slot_cells_r[3];
      total_hdrs_r  <= slot_hdrs_r[0] + slot_hdrs_r[1] + slot_hdrs_r[2] + slot_hdrs_r[3];
    end
  end

  // Delay returns so that a TLP given back at its start is counted first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_r <= '0;
    end else begin
      return_r <= i_return;
    end
  end

  // Register the slot states and the shares, which come from other units
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_up_r <= '0;
    end else begin
      slot_up_r <= i_slot_up;
    end
  end

  // Take the shares in reset
  // The split of posted and completion credits is applied with the mode, and the register block
  // shows the new split from the apply on, while the stack still drains. The shares are therefore
  // loaded only while the stack is held in reset, with the counters, and held in operation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r <= share;
    end
  end

  // Update the counters of each slot and class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r   <= share;
      rcvd_r    <= '0;
      held_r    <= '0;
      avail_r   <= share;
      room_r    <= '0;
      ret_r     <= '0;
      pend_r    <= '0;
      init_ok_r <= '0;
    end else begin
      pend_r <= pend_nxt;
      for (int s = 0; s < STACK_SLOTS; s++) begin
        logic ok;
        ok = 1'b1;
        for (int c = 0; c < NUM_CLS; c++) begin
          fc_cnt_t back;
          fc_cnt_t taken;
          fc_cnt_t free_now;
          fc_cnt_t adv;
          back  = '0;
          taken = '0;
          for (int j = 0; j < ING_LANES; j++) begin
            if (return_r[j].valid && return_r[j].slot == slot_t'(s) && return_r[j].cls == cls_e'(c)) begin
              back.hdr  = back.hdr + 1'b1;
              back.data = back.data + FC_DATA_W'(return_r[j].dcr);
            end
            if (i_uncount[j].valid && i_uncount[j].slot == slot_t'(s)
                && i_uncount[j].cls == cls_e'(c)) begin
              taken.hdr  = taken.hdr + 1'b1;
              taken.data = taken.data + FC_DATA_W'(i_uncount[j].dcr);
            end
          end
          if (i_release.valid && i_release.slot == slot_t'(s) && i_release.cls == cls_e'(c)) begin
            back.hdr  = back.hdr + 1'b1;
            back.data = back.data + FC_DATA_W'(i_release.dcr);
          end
          adv = adv_r[s][c];

          free_now.hdr = share_r[s][c].hdr - held_r[s][c].hdr;
          free_now.data = share_r[s][c].data - held_r[s][c].data;
          rcvd_r[s][c].hdr  <= rcvd_r[s][c].hdr + pend_r[s][c].hdr - taken.hdr;
          rcvd_r[s][c].data <= rcvd_r[s][c].data + pend_r[s][c].data - taken.data;
          held_r[s][c].hdr  <= held_r[s][c].hdr + pend_r[s][c].hdr - back.hdr - taken.hdr;
          held_r[s][c].data <= held_r[s][c].data + pend_r[s][c].data - back.data - taken.data;

          // Keep the room under the advertised limit beside the counter it is measured from
          room_r[s][c].hdr <= i_fc_adv[s][c].hdr -
              (rcvd_r[s][c].hdr + pend_r[s][c].hdr - taken.hdr);
          room_r[s][c].data <= i_fc_adv[s][c].data -
              (rcvd_r[s][c].data + pend_r[s][c].data - taken.data);

          // Count received credits across link drops, so that the partner's credits stay the
          // difference of the two counters. Returns skip the guard while the slot is down, and
          // the returns that the guard still holds are given back when it goes down.
          if (slot_up_r[s]) begin
            alloc_r[s][c].hdr  <= alloc_r[s][c].hdr + adv.hdr;
            alloc_r[s][c].data <= alloc_r[s][c].data + adv.data;
            avail_r[s][c].hdr  <= avail_r[s][c].hdr - pend_r[s][c].hdr + taken.hdr + adv.hdr;
            avail_r[s][c].data <= avail_r[s][c].data - pend_r[s][c].data + taken.data + adv.data;
            ret_r[s][c].hdr    <= ret_r[s][c].hdr + back.hdr - adv.hdr;
            ret_r[s][c].data   <= ret_r[s][c].data + back.data - adv.data;
          end else begin
            alloc_r[s][c].hdr <= alloc_r[s][c].hdr + ret_r[s][c].hdr + back.hdr;
            alloc_r[s][c].data <= alloc_r[s][c].data + ret_r[s][c].data + back.data;
            avail_r[s][c].hdr  <= avail_r[s][c].hdr + ret_r[s][c].hdr + back.hdr
                                - pend_r[s][c].hdr + taken.hdr;
            avail_r[s][c].data <= avail_r[s][c].data + ret_r[s][c].data + back.data
                                - pend_r[s][c].data + taken.data;
            ret_r[s][c] <= '0;
          end

          // Check the minimum InitFC: one header, 32 data credits for P and Cpl, 2 for NP, and
          // one scale unit where the share needs Scaled FC, because a field of 0 is infinite
          if (free_now.hdr < min_hdr(share_r[s][c].hdr)) begin
            ok = 1'b0;
          end
          if (free_now.data < min_data(share_r[s][c].data, c == int'(CLS_NP))) begin
            ok = 1'b0;
          end
          if (share_r[s][c].data < free_now.data) begin
            ok = 1'b0;
          end
        end
        init_ok_r[s] <= ok;
      end
    end
  end

  assign o_fc_alloc   = alloc_r;
  assign o_fc_rcvd    = rcvd_r;
  assign o_fc_init_ok = init_ok_r;

  // Assertions
  for (genvar s = 0; s < STACK_SLOTS; s++) begin : g_load_checks
    a_snap_load_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        snap_load_r[s] == (!slot_up_r[s] || guard_r == GUARD_SAMPLE));
  end

  for (genvar s = 0; s < STACK_SLOTS; s++) begin : g_slot_checks
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_class_checks
      a_rcvd_within_alloc_hdr :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (alloc_r[s][c].hdr - rcvd_r[s][c].hdr) <= share_r[s][c].hdr);

      a_rcvd_within_alloc_data :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (alloc_r[s][c].data - rcvd_r[s][c].data) <= share_r[s][c].data);

      a_avail_matches :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          avail_r[s][c].hdr == alloc_r[s][c].hdr - rcvd_r[s][c].hdr &&
          avail_r[s][c].data == alloc_r[s][c].data - rcvd_r[s][c].data);

      a_share_split :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          avail_r[s][c].hdr + held_r[s][c].hdr + ret_r[s][c].hdr == share_r[s][c].hdr &&
          avail_r[s][c].data + held_r[s][c].data + ret_r[s][c].data == share_r[s][c].data);

      a_room_within_avail :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          room_r[s][c].hdr <= avail_r[s][c].hdr && room_r[s][c].data <= avail_r[s][c].data);

      a_held_within_share :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          held_r[s][c].hdr <= share_r[s][c].hdr && held_r[s][c].data <= share_r[s][c].data);

      a_sample_within_returns :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          guard_r inside {GUARD_SUM, GUARD_COMPARE, GUARD_DECIDE} |->
          snap_r[s][c].hdr <= ret_r[s][c].hdr && snap_r[s][c].data <= ret_r[s][c].data);
    end
  end

endmodule
