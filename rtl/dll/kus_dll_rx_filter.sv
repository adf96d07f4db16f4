// Receive sequence filter

module kus_dll_rx_filter
  import kus_pkg::*;
  import kus_dll_rx_pkg::*;
#(
    parameter  int WIDTH = 4,
    localparam int DWS   = WIDTH * SEG_DWS,
    // Shortest TLP frame is five DW
    localparam int LANES = (DWS + 4) / 5
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic   [    2:0] i_lanes,
    input  logic             i_flush,
    input  logic             i_purge,
    // TLP starts at the admission stage, three cycles behind i_rx, may be taken
    input  logic             i_live,
    input  rx_dw_t [DWS-1:0] i_rx,
    input  logic             i_rewind,
    input  seq_t             i_rewind_seq,
    output rx_dw_t [DWS-1:0] o_rx,
    output logic             o_sched_ack,
    output logic             o_sched_nak,
    output seq_t             o_next_rcv_seq
);

  localparam int RANK_W = $clog2(LANES + 1);
  localparam int STEPS = LANES + 2;

  // DWs at or below a position
  function automatic logic [DWS-1:0] low_mask(int pos);
    logic [DWS-1:0] mask;
    for (int bit_index = 0; bit_index < DWS; bit_index++) begin
      mask[bit_index] = bit_index <= pos;
    end
    return mask;
  endfunction

  // Register the beat
  rx_dw_t [DWS-1:0] in_r;
  logic             live0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      live0_r <= 1'b0;
    end else begin
      live0_r <= 1'b1;
    end
  end

  // Keep the DWs of the slot's lanes
  logic [DWS-1:0] in_valid;

  always_comb begin
    for (int pos = 0; pos < DWS; pos++) begin
      in_valid[pos] = i_rx[pos].valid && (pos < SEG_DWS * int'(i_lanes));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pos = 0; pos < DWS; pos++) begin
      in_r[pos] <= i_rx[pos];
      in_r[pos].valid <= in_valid[pos];
    end
  end

  // Decode the markers as the beat is registered, so the rank trees start at a flop
  logic [DWS-1:0] start0_r;
  logic [DWS-1:0] frame0_r;
  logic [DWS-1:0] eop0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      start0_r <= '0;
      frame0_r <= '0;
      eop0_r   <= '0;
    end else begin
      for (int pos = 0; pos < DWS; pos++) begin
        start0_r[pos] <= in_valid[pos] && i_rx[pos].tlp;
        frame0_r[pos] <= in_valid[pos] && (i_rx[pos].tlp || i_rx[pos].dllp);
        eop0_r[pos]   <= in_valid[pos] && i_rx[pos].eop;
      end
    end
  end

  // Rank the TLP starts and find the end of each frame
  logic     [DWS-1:0]             start;
  logic     [DWS-1:0]             frame_start;
  logic     [DWS-1:0]             eop;
  logic     [DWS-1:0][RANK_W-1:0] rank;
  logic     [DWS-1:0]             end_seen;
  logic     [DWS-1:0]             end_null;
  logic     [DWS-1:0]             nullify;
  rx_mask_t                       eop_wide;
  rx_mask_t                       null_wide;
  rx_end_t                        ends;
  logic     [DWS-1:0]             carry_at;
  logic                           carry_end;
  logic                           carry_null;

  always_comb begin
    for (int pos = 0; pos < DWS; pos++) begin
      start[pos] = start0_r[pos];
      frame_start[pos] = frame0_r[pos];
      eop[pos] = eop0_r[pos];
      nullify[pos] = in_r[pos].nullify;
    end

    // Count the starts below each DW as separate trees, because a running sum is too deep
    for (int pos = 0; pos < DWS; pos++) begin
      rank[pos] = RANK_W'($countones(start & (pos == 0 ? '0 : low_mask(pos - 1))));
    end

    // Find the first end at or above each DW
    eop_wide = '0;
    null_wide = '0;
    eop_wide[DWS-1:0] = eop;
    null_wide[DWS-1:0] = nullify;
    ends = end_scan(eop_wide, null_wide);
    end_seen = ends.seen[DWS-1:0];
    end_null = ends.null_end[DWS-1:0];

    // The frame open at the start of the beat ends at the first end, if no start comes before it
    for (int pos = 0; pos < DWS; pos++) begin
      carry_at[pos] = eop[pos] && !(|(eop & (pos == 0 ? '0 : low_mask(pos - 1)))) &&
          !(|(frame_start & low_mask(pos)));
    end
    carry_end  = |carry_at;
    carry_null = |(carry_at & nullify);
  end

  logic   [DWS-1:0]             start1_r;
  logic   [DWS-1:0]             frame1_r;
  logic   [DWS-1:0][RANK_W-1:0] rank1_r;
  logic   [DWS-1:0]             end_seen1_r;
  logic   [DWS-1:0]             end_null1_r;
  logic                         carry_end1_r;
  logic                         carry_null1_r;
  rx_dw_t [DWS-1:0]             beat1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      start1_r     <= '0;
      frame1_r     <= '0;
      carry_end1_r <= 1'b0;
    end else begin
      start1_r     <= start;
      frame1_r     <= frame_start;
      carry_end1_r <= carry_end;
    end
  end

  always_ff @(posedge i_clk) begin
    rank1_r       <= rank;
    end_seen1_r   <= end_seen;
    end_null1_r   <= end_null;
    carry_null1_r <= carry_null;
    for (int pos = 0; pos < DWS; pos++) begin
      beat1_r[pos] <= in_r[pos];
      beat1_r[pos].valid <= live0_r && in_r[pos].valid;
    end
  end

  // Gather the starts into lanes in order
  logic       [LANES-1:0] lane_valid;
  seq_t       [LANES-1:0] lane_seq;
  logic       [LANES-1:0] lane_ends;
  logic       [LANES-1:0] lane_null;
  rx_mask_t               start_wide;
  rx_rank_t               rank_wide;
  rx_select_t             lane_select;

  always_comb begin
    rank_wide  = '0;
    start_wide = '0;
    for (int pos = 0; pos < DWS; pos++) begin
      rank_wide[pos][RANK_W-1:0] = rank1_r[pos];
    end
    start_wide[DWS-1:0] = start1_r;
    lane_select = rank_select(start_wide, rank_wide);
    lane_valid  = '0;
    lane_seq    = '0;
    lane_ends   = '0;
    lane_null   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pos = 0; pos < DWS; pos++) begin
        lane_valid[lane] = lane_valid[lane] || lane_select[lane][pos];
        lane_seq[lane] = lane_seq[lane] |
            ({$bits(seq_t) {lane_select[lane][pos]}} & beat1_r[pos].data[11:0]);
        lane_ends[lane] = lane_ends[lane] || (lane_select[lane][pos] && end_seen1_r[pos]);
        lane_null[lane] = lane_null[lane] || (lane_select[lane][pos] && end_null1_r[pos]);
      end
    end
  end

  logic   [LANES-1:0]             lane2_valid_r;
  seq_t   [LANES-1:0]             lane2_seq_r;
  logic   [LANES-1:0]             lane2_ends_r;
  logic   [LANES-1:0]             lane2_null_r;
  logic                           carry_end2_r;
  logic                           carry_null2_r;
  logic   [  DWS-1:0]             start2_r;
  logic   [  DWS-1:0]             frame2_r;
  logic   [  DWS-1:0][RANK_W-1:0] rank2_r;
  rx_dw_t [  DWS-1:0]             beat2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lane2_valid_r <= '0;
      carry_end2_r  <= 1'b0;
      start2_r      <= '0;
      frame2_r      <= '0;
    end else begin
      lane2_valid_r <= lane_valid;
      carry_end2_r  <= carry_end1_r;
      start2_r      <= start1_r;
      frame2_r      <= frame1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lane2_seq_r   <= lane_seq;
    lane2_ends_r  <= lane_ends;
    lane2_null_r  <= lane_null;
    carry_null2_r <= carry_null1_r;
    rank2_r       <= rank1_r;
    beat2_r       <= beat1_r;
  end

  // Admit the TLP that carries the expected sequence number. expect_r[k] holds NEXT_RCV_SEQ+k-1,
  // so the chain needs only compares, and the step one-hot marks the entry that the next lane
  // must match. The next row is picked from sums of expect_r[0] that are formed beside the
  // chain, so the loop ends in a multiplexer.
  localparam int AHEAD = 2 * STEPS - 1;
  // The chain is cut in two: the upper lanes run from every step that the lower ones can leave,
  // and the step at the cut picks one of those runs.
  localparam int LOW_LANES = (LANES + 1) / 2;
  localparam int CUT_STEPS = LOW_LANES + 2;

  typedef struct packed {
    logic [STEPS-1:0]            step;
    logic [LANES-1:0]            admit;
    logic [LANES-1:0][STEPS-1:0] lane_step;
    logic                        open_seen;
    logic                        open;
  } chain_t;

  seq_t   [    STEPS-1:0]            expect_r;
  seq_t   [    AHEAD-1:0]            ahead;
  logic   [    LANES-1:0][STEPS-1:0] match;
  logic   [    LANES-1:0]            passes;
  logic   [    STEPS-1:0]            first_step;
  chain_t                            low_run;
  chain_t [CUT_STEPS-1:0]            high_run;
  chain_t                            high_pick;
  logic   [    LANES-1:0]            admit;
  logic   [    LANES-1:0][STEPS-1:0] lane_step;
  logic                              open_admit_r;
  logic                              open_admit_nxt;
  seq_t   [    STEPS-1:0]            expect_nxt;
  seq_t   [CUT_STEPS-1:0][STEPS-1:0] high_expect;

  // Run the chain over lanes first to last from one step
  function automatic chain_t run_chain(
      logic [STEPS-1:0] step_in, int first, int last, logic [LANES-1:0][STEPS-1:0] lane_match,
      logic [LANES-1:0] lane_passes, logic [LANES-1:0] valid, logic [LANES-1:0] ending);
    chain_t run;
    run      = '0;
    run.step = step_in;
    for (int lane = first; lane <= last; lane++) begin
      run.lane_step[lane] = run.step;
      run.admit[lane] = |(run.step & lane_match[lane]);
      if (run.admit[lane] && lane_passes[lane]) begin
        run.step = run.step << 1;
      end
      if (valid[lane]) begin
        run.open_seen = 1'b1;
        run.open = run.admit[lane] && !ending[lane];
      end
    end
    return run;
  endfunction

  always_comb begin
    for (int sum = 0; sum < AHEAD; sum++) begin
      ahead[sum] = expect_r[0] + seq_t'(sum) - 1'b1;
    end
  end

  // Drop the starts of a beat that is not live, without a verdict
  logic [LANES-1:0] lane_live;

  assign lane_live = lane2_valid_r & {LANES{i_live}};

  // Compare every lane with every expected value
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < STEPS; k++) begin
        match[lane][k] = lane_live[lane] && lane2_seq_r[lane] == expect_r[k];
      end
      passes[lane] = !(lane2_ends_r[lane] && lane2_null_r[lane]);
    end
    first_step = '0;
    first_step[(carry_end2_r&&carry_null2_r&&open_admit_r)?0 : 1] = 1'b1;
  end

  // Run both halves of the chain, then pick the upper run
  always_comb begin
    low_run = run_chain(first_step, 0, LOW_LANES - 1, match, passes, lane_live, lane2_ends_r);
    for (int cut = 0; cut < CUT_STEPS; cut++) begin
      high_run[cut] = run_chain(STEPS'(1) << cut, LOW_LANES, LANES - 1, match, passes,
                                lane_live, lane2_ends_r);
    end
    high_pick = '0;
    for (int cut = 0; cut < CUT_STEPS; cut++) begin
      if (low_run.step[cut]) begin
        high_pick = high_pick | high_run[cut];
      end
    end
    admit     = low_run.admit | high_pick.admit;
    lane_step = low_run.lane_step | high_pick.lane_step;
    if (high_pick.open_seen) begin
      open_admit_nxt = high_pick.open;
    end else if (low_run.open_seen) begin
      open_admit_nxt = low_run.open;
    end else begin
      open_admit_nxt = open_admit_r && !carry_end2_r;
    end
  end

  // Pick the next row for each upper run beside the lower chain, so the lower step picks the row
  always_comb begin
    for (int cut = 0; cut < CUT_STEPS; cut++) begin
      high_expect[cut] = '0;
      for (int index = 0; index < STEPS; index++) begin
        for (int k = 0; k < STEPS; k++) begin
          high_expect[cut][k] = high_expect[cut][k] |
              ({$bits(seq_t) {high_run[cut].step[index]}} & ahead[index+k]);
        end
      end
    end
    expect_nxt = '0;
    for (int cut = 0; cut < CUT_STEPS; cut++) begin
      for (int k = 0; k < STEPS; k++) begin
        expect_nxt[k] = expect_nxt[k] | ({$bits(seq_t) {low_run.step[cut]}} & high_expect[cut][k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge) begin
      for (int k = 0; k < STEPS; k++) begin
        expect_r[k] <= seq_t'(k) - 1'b1;
      end
      open_admit_r <= 1'b0;
    end else if (i_rewind) begin
      for (int k = 0; k < STEPS; k++) begin
        expect_r[k] <= i_rewind_seq + seq_t'(k) - 1'b1;
      end
      open_admit_r <= 1'b0;
    end else begin
      expect_r     <= expect_nxt;
      open_admit_r <= i_flush ? 1'b0 : open_admit_nxt;
    end
  end

  // Carry the verdicts and the expected value that each lane met
  logic   [LANES-1:0]             admit3_r;
  logic   [LANES-1:0]             lane3_valid_r;
  seq_t   [LANES-1:0]             lane3_seq_r;
  seq_t   [LANES-1:0]             lane3_expect_r;
  logic   [LANES-1:0]             lane3_ends_r;
  logic   [LANES-1:0]             lane3_null_r;
  logic                           carry_end3_r;
  logic                           carry_null3_r;
  logic   [  DWS-1:0]             start3_r;
  logic   [  DWS-1:0]             frame3_r;
  logic   [  DWS-1:0][RANK_W-1:0] rank3_r;
  rx_dw_t [  DWS-1:0]             beat3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_rewind) begin
      admit3_r      <= '0;
      lane3_valid_r <= '0;
      carry_end3_r  <= 1'b0;
      start3_r      <= '0;
      frame3_r      <= '0;
    end else begin
      admit3_r      <= admit;
      lane3_valid_r <= lane_live;
      carry_end3_r  <= carry_end2_r;
      start3_r      <= start2_r;
      frame3_r      <= frame2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane3_expect_r[lane] <= '0;
      for (int k = 0; k < STEPS; k++) begin
        if (lane_step[lane][k]) begin
          lane3_expect_r[lane] <= expect_r[k];
        end
      end
    end
    lane3_seq_r   <= lane2_seq_r;
    lane3_ends_r  <= lane2_ends_r;
    lane3_null_r  <= lane2_null_r;
    carry_null3_r <= carry_null2_r;
    rank3_r       <= rank2_r;
    beat3_r       <= beat2_r;
  end

  // Find the distance of each rejected TLP. Its Ack or Nak is scheduled one cycle after the DWs
  // of its beat leave.
  logic [LANES-1:0] reject4_r;
  logic [LANES-1:0] lane4_ends_r;
  logic [LANES-1:0] lane4_null_r;
  seq_t [LANES-1:0] lane4_dist_r;
  logic             carry_end4_r;
  logic             carry_null4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_rewind) begin
      reject4_r    <= '0;
      carry_end4_r <= 1'b0;
    end else begin
      reject4_r    <= lane3_valid_r & ~admit3_r;
      carry_end4_r <= carry_end3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane4_dist_r[lane] <= lane3_seq_r[lane] - lane3_expect_r[lane];
    end
    lane4_ends_r  <= lane3_ends_r;
    lane4_null_r  <= lane3_null_r;
    carry_null4_r <= carry_null3_r;
  end

  // Mark each frame start with its verdict and pass the DWs of admitted TLPs. Each DW belongs to
  // the last frame start at or below it, or to the frame open from the beat before.
  logic           keep_carry_r;
  logic [DWS-1:0] keep_start;
  logic [DWS-1:0] keep_dw;
  logic           keep_last;

  always_comb begin
    keep_last = keep_carry_r;
    for (int pos = 0; pos < DWS; pos++) begin
      keep_start[pos] = start3_r[pos] && int'(rank3_r[pos]) < LANES &&
          admit3_r[int'(rank3_r[pos])%LANES];
      if (frame3_r[pos]) begin
        keep_last = keep_start[pos];
      end
      keep_dw[pos] = keep_last && beat3_r[pos].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_rewind) begin
      keep_carry_r <= 1'b0;
    end else begin
      keep_carry_r <= keep_last;
    end
  end

  // Schedule an Ack for a duplicate and a Nak for a gap once the rejected TLP has ended, because
  // a nullified one is discarded silently
  logic pend_r;
  logic pend_dup_r;
  logic pend_nxt;
  logic pend_dup_nxt;
  logic sched_ack;
  logic sched_nak;

  always_comb begin
    sched_ack = 1'b0;
    sched_nak = 1'b0;
    pend_nxt = pend_r && !carry_end4_r;
    pend_dup_nxt = pend_dup_r;
    if (pend_r && carry_end4_r && !carry_null4_r) begin
      sched_ack = pend_dup_r;
      sched_nak = !pend_dup_r;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (reject4_r[lane]) begin
        if (!lane4_ends_r[lane]) begin
          pend_nxt = 1'b1;
          pend_dup_nxt = lane4_dist_r[lane][11];
        end else if (!lane4_null_r[lane]) begin
          sched_ack = sched_ack || lane4_dist_r[lane][11];
          sched_nak = sched_nak || !lane4_dist_r[lane][11];
        end
      end
    end
  end

  // Output register
  rx_dw_t [DWS-1:0] out_r;
  logic   [DWS-1:0] out_valid_r;
  logic             sched_ack_r;
  logic             sched_nak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_rewind) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= keep_dw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pend_r      <= 1'b0;
      pend_dup_r  <= 1'b0;
      sched_ack_r <= 1'b0;
      sched_nak_r <= 1'b0;
    end else begin
      pend_r      <= pend_nxt;
      pend_dup_r  <= pend_dup_nxt;
      sched_ack_r <= sched_ack;
      sched_nak_r <= sched_nak;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= beat3_r;
  end

  always_comb begin
    for (int pos = 0; pos < DWS; pos++) begin
      o_rx[pos] = out_r[pos];
      o_rx[pos].valid = out_valid_r[pos];
      o_rx[pos].dllp = 1'b0;
    end
  end

  assign o_sched_ack    = sched_ack_r;
  assign o_sched_nak    = sched_nak_r;
  assign o_next_rcv_seq = expect_r[1];

  // Track the frame open on the input for the receive rules. A TLP may pause for whole idle beats
  // from a link slower than its slot, and otherwise runs on without an idle DW. A DLLP never
  // pauses.
  logic           rule_open_r;
  logic           rule_tlp_r;
  logic           rule_open;
  logic           rule_tlp;
  logic           rule_any;
  logic [DWS-1:0] rule_gap;
  logic [DWS-1:0] rule_restart;
  logic [DWS-1:0] rule_two_kinds;
  logic [DWS-1:0] rule_stray_nullify;

  always_comb begin
    rule_open = rule_open_r;
    rule_tlp = rule_tlp_r;
    rule_any = in_valid != '0;
    rule_gap = '0;
    rule_restart = '0;
    rule_two_kinds = '0;
    rule_stray_nullify = '0;
    for (int pos = 0; pos < DWS; pos++) begin
      if (pos < SEG_DWS * int'(i_lanes)) begin
        rule_gap[pos] = rule_open && !in_valid[pos] && !(rule_tlp && !rule_any);
        rule_restart[pos] = rule_open && in_valid[pos] && (i_rx[pos].tlp || i_rx[pos].dllp);
        rule_two_kinds[pos] = in_valid[pos] && i_rx[pos].tlp && i_rx[pos].dllp;
        rule_stray_nullify[pos] = in_valid[pos] && i_rx[pos].nullify && !i_rx[pos].eop;
        if (in_valid[pos] && (i_rx[pos].tlp || i_rx[pos].dllp)) begin
          rule_open = 1'b1;
          rule_tlp  = i_rx[pos].tlp;
        end
        if (in_valid[pos] && i_rx[pos].eop) begin
          rule_open = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rule_open_r <= 1'b0;
      rule_tlp_r  <= 1'b0;
    end else begin
      rule_open_r <= rule_open;
      rule_tlp_r  <= rule_tlp;
    end
  end

  // Assertions
  a_rx_no_gap_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rule_gap == '0);

  a_rx_no_start_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rule_restart == '0);

  a_rx_one_start_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rule_two_kinds == '0);

  a_rx_nullify_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rule_stray_nullify == '0);

  a_starts_fit_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      int'(rank[DWS-1]) + int'(start[DWS-1]) <= LANES);

  a_expect_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_r[1] == expect_r[0] + 1'b1);

  a_cut_step_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (low_run.step >> CUT_STEPS) == '0);

  a_no_start_before_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_live |-> admit == '0);

  a_one_open_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(
      lane2_valid_r & ~lane2_ends_r
  ));

endmodule
