// Data link receiver

module kus_dll_rx
  import kus_pkg::*;
  import kus_crc_pkg::*;
#(
    parameter  int WIDTH      = 4,
    parameter  int FIFO_WORDS = 64,
    localparam int DWS        = WIDTH * SEG_DWS,
    localparam int CNT_W      = $clog2(DWS / 2 + 1),
    localparam int LEVEL_W    = $clog2(FIFO_WORDS * DWS + 1)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic   [         2:0]              i_lanes,
    input  rx_dw_t [     DWS-1:0]              i_phy_rx,
    input  logic                               i_pl_linkup,
    // own InitFC1 set sent, or later
    input  logic                               i_rx_open,
    input  logic                               i_purge,
    input  logic   [        15:0]              i_acknak_limit,
    input  seq_t                               i_nts,
    output seg_t   [   WIDTH-1:0]              o_tlp,
    output logic                               o_tlp_rcvd,
    output logic                               o_rcvd_acknak_valid,
    output logic                               o_rcvd_acknak_nak,
    output seq_t                               o_rcvd_acknak_seq,
    output logic   [   CNT_W-1:0]              o_rcvd_oor_count,
    output logic                               o_rcvd_oor_nak,
    output seq_t                               o_rcvd_oor_seq,
    output logic   [FC_KINDS-1:0][NUM_CLS-1:0] o_rcvd_fc_valid,
    output dllp_t  [FC_KINDS-1:0][NUM_CLS-1:0] o_rcvd_fc,
    // the beat of the FC results counts as received from FC_INIT2 on
    output logic                               o_rcvd_fc_live,
    output logic                               o_rcvd_feature_valid,
    output dllp_t                              o_rcvd_feature,
    output logic   [PM_KINDS-1:0]              o_rcvd_pm_valid,
    output logic                               o_acknak_req,
    output logic                               o_acknak_nak,
    output seq_t                               o_acknak_seq,
    input  logic                               i_acknak_sent,
    output logic   [ LEVEL_W-1:0]              o_fifo_level,
    output logic                               o_ev_bad_tlp,
    output logic                               o_ev_bad_dllp,
    output logic                               o_ev_fifo_overflow
);

  localparam int STAGES = 4;
  localparam int SLOT_W = $clog2(WIDTH + 1);

  // Segment fields carried down the pipeline
  typedef struct packed {
    logic                sop;
    logic                eop;
    logic [2:0]          last_dw;
    logic                nullify;
    logic [SEG_BITS-1:0] data;
  } rx_seg_t;

  logic link_flush;
  logic fill_busy_r;
  logic flush;
  assign link_flush = !i_pl_linkup || i_purge;
  assign flush = link_flush || fill_busy_r;

  // Take the DLLPs of the beat. The intake is flushed with the TLP path, so no DLLP that arrives
  // while the data link layer is held down reaches kus_dll_tx or kus_dlcm. Its copy of ACKD_SEQ is
  // reset by the purge alone, as the transmitter's is. A result dropped in the first cycle of the
  // fall can move the intake's copy alone, and the purge of the next cycle resets both.
  // Acks and Naks are taken only from live beats (below). Before FC_INIT2 no TLP of the link can
  // be outstanding, and an Ack left over from the old link would otherwise be reported out of
  // range against the purged sequence numbers.
  logic [  CNT_W-1:0] bad_dllp_count;
  logic [NUM_CLS-1:0] beat_init;
  logic               beat_open;
  logic               beat_live_r;

  kus_dll_rx_dllp #(
      .WIDTH(WIDTH)
  ) u_dllp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lanes        (i_lanes),
      .i_flush        (link_flush),
      .i_purge        (i_purge),
      .i_acknak_enable(i_rx_open),
      .i_beat_live    (beat_live_r),
      .i_rx           (i_phy_rx),
      .i_nts          (i_nts),
      .o_acknak_valid (o_rcvd_acknak_valid),
      .o_acknak_nak   (o_rcvd_acknak_nak),
      .o_acknak_seq   (o_rcvd_acknak_seq),
      .o_oor_count    (o_rcvd_oor_count),
      .o_oor_nak      (o_rcvd_oor_nak),
      .o_oor_seq      (o_rcvd_oor_seq),
      .o_fc_valid     (o_rcvd_fc_valid),
      .o_fc           (o_rcvd_fc),
      .o_feature_valid(o_rcvd_feature_valid),
      .o_feature      (o_rcvd_feature),
      .o_pm_valid     (o_rcvd_pm_valid),
      .o_bad_count    (bad_dllp_count),
      .o_beat_init    (beat_init),
      .o_beat_open    (beat_open),
      .o_fc_live      (o_rcvd_fc_live)
  );

  // Mark the live beats. A beat is live when, by its end, an InitFC1 or InitFC2 of every class has
  // arrived since PL_LinkUp rose and the own InitFC1 set had been sent when it arrived. The
  // receiver combines the DLLPs of a beat, so their order in it is lost, and the whole beat of the
  // record's last value counts as received in FC_INIT2. kus_dlcm records the same values from the
  // FC results, so it reaches FC_INIT2 on the FC results of the first live beat.
  logic [NUM_CLS-1:0] init_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_flush) begin
      init_seen_r <= '0;
      beat_live_r <= 1'b0;
    end else begin
      init_seen_r <= init_seen_r | beat_init;
      beat_live_r <= beat_open && &(init_seen_r | beat_init);
    end
  end

  logic bad_dllp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_dllp_r <= 1'b0;
    end else begin
      bad_dllp_r <= bad_dllp_count != '0;
    end
  end

  assign o_ev_bad_dllp = bad_dllp_r;

  // Admit the expected TLPs. The filter is flushed and restarts from sequence 0 until the own
  // InitFC1 set is sent, and it takes the TLP starts of live beats only, which it learns beside
  // its admission stage. A TLP of a beat before the first live one is discarded there and
  // schedules nothing, so both copies of NEXT_RCV_SEQ agree.
  logic             filter_flush;
  rx_dw_t [DWS-1:0] admitted;
  logic             sched_ack;
  logic             sched_nak;
  logic             rewind;
  seq_t             rewind_seq;
  logic             rewind_r;
  seq_t             rewind_seq_r;
  // The filter's copy of NEXT_RCV_SEQ is for its own testbench
  /* verilator lint_off UNUSEDSIGNAL */
  seq_t             filter_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign filter_flush = link_flush || !i_rx_open;

  kus_dll_rx_filter #(
      .WIDTH(WIDTH)
  ) u_filter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lanes       (i_lanes),
      .i_flush       (filter_flush),
      .i_purge       (i_purge || !i_rx_open),
      .i_live        (beat_live_r),
      .i_rx          (i_phy_rx),
      .i_rewind      (rewind_r),
      .i_rewind_seq  (rewind_seq_r),
      .o_rx          (admitted),
      .o_sched_ack   (sched_ack),
      .o_sched_nak   (sched_nak),
      .o_next_rcv_seq(filter_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_flush) begin
      rewind_r <= 1'b0;
    end else begin
      rewind_r <= rewind;
    end
  end

  always_ff @(posedge i_clk) begin
    rewind_seq_r <= rewind_seq;
  end

  // Expand the admitted TLPs into segments. The FIFO is emptied with the rewind of the filter,
  // because every DW it holds then was admitted behind the TLP whose LCRC failed, and the replay
  // sends those TLPs again.
  logic             fifo_drop;
  seg_t [WIDTH-1:0] fifo_seg;
  logic             fifo_overflow;
  // The register block counts the overflow pulses, so the FIFO's own count is for its testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     15:0] fifo_overflow_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kus_dll_rx_fifo #(
      .WIDTH(WIDTH),
      .WORDS(FIFO_WORDS)
  ) u_fifo (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lanes         (i_lanes),
      .i_flush         (fifo_drop),
      .i_rx            (admitted),
      .o_seg           (fifo_seg),
      .o_level         (o_fifo_level),
      .o_overflow      (fifo_overflow),
      .o_overflow_count(fifo_overflow_count)
  );

  assign fifo_drop = link_flush || rewind_r;
  assign o_ev_fifo_overflow = fifo_overflow;

  // Take the segments of the FIFO
  rx_seg_t [WIDTH-1:0] in_seg;
  logic    [WIDTH-1:0] in_tlp;
  logic    [WIDTH-1:0] in_sop;
  logic    [WIDTH-1:0] in_eop;
  logic    [WIDTH-1:0][2:0] in_last_dw;
  seq_t    [WIDTH-1:0] in_seq;
  logic    [WIDTH-1:0][SEG_BITS-1:0] in_data;

  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      in_tlp[seg] = fifo_seg[seg].valid && !flush;
      in_sop[seg] = fifo_seg[seg].sop;
      in_eop[seg] = fifo_seg[seg].eop;
      in_last_dw[seg] = fifo_seg[seg].last_dw;
      in_seq[seg] = fifo_seg[seg].data[11:0];
      in_data[seg] = fifo_seg[seg].data;
      in_seg[seg].sop = fifo_seg[seg].sop;
      in_seg[seg].eop = fifo_seg[seg].eop;
      in_seg[seg].last_dw = fifo_seg[seg].last_dw;
      in_seg[seg].nullify = fifo_seg[seg].eop && fifo_seg[seg].nullify;
      in_seg[seg].data = fifo_seg[seg].data;
    end
  end

  // LCRC of every frame
  logic [WIDTH-1:0][31:0] crc_state;

  kus_lcrc_pipe #(
      .WIDTH(WIDTH)
  ) u_lcrc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (1'b1),
      .i_flush  (flush),
      .i_tlp    (in_tlp),
      .i_sop    (in_sop),
      .i_eop    (in_eop),
      .i_last_dw(in_last_dw),
      .i_seq    (in_seq),
      .i_data   (in_data),
      .o_crc    (crc_state)
  );

  // Delay the segments alongside the LCRC pipeline
  rx_seg_t [STAGES-1:0][WIDTH-1:0] pipe_r;
  logic    [STAGES-1:0][WIDTH-1:0] pipe_tlp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pipe_tlp_r <= '0;
    end else begin
      pipe_tlp_r <= {pipe_tlp_r[STAGES-2:0], in_tlp};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      pipe_r[0][seg].sop <= in_seg[seg].sop;
      pipe_r[0][seg].eop <= in_seg[seg].eop;
      pipe_r[0][seg].last_dw <= in_seg[seg].last_dw;
      pipe_r[0][seg].nullify <= in_seg[seg].nullify;
      pipe_r[0][seg].data <= in_seg[seg].data;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      for (int seg = 0; seg < WIDTH; seg++) begin
        pipe_r[stage][seg].sop <= pipe_r[stage-1][seg].sop;
        pipe_r[stage][seg].eop <= pipe_r[stage-1][seg].eop;
        pipe_r[stage][seg].last_dw <= pipe_r[stage-1][seg].last_dw;
        pipe_r[stage][seg].nullify <= pipe_r[stage-1][seg].nullify;
        pipe_r[stage][seg].data <= pipe_r[stage-1][seg].data;
      end
    end
  end

  // Find the nullified ends a stage ahead of the sequence stage, so that the scan over the beat
  // stays off the path into the speculative NEXT_RCV_SEQ
  logic [WIDTH-1:0] null_end_r;
  logic             carry_null_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      null_end_r   <= '0;
      carry_null_r <= 1'b0;
    end else begin
      logic has_end;
      logic end_null;
      logic started;
      has_end      = 1'b0;
      end_null     = 1'b0;
      started      = 1'b0;
      carry_null_r <= 1'b0;
      for (int seg = WIDTH - 1; seg >= 0; seg--) begin
        if (pipe_tlp_r[STAGES-2][seg] && pipe_r[STAGES-2][seg].eop) begin
          has_end  = 1'b1;
          end_null = pipe_r[STAGES-2][seg].nullify;
        end
        null_end_r[seg] <= has_end && end_null;
      end
      for (int seg = 0; seg < WIDTH; seg++) begin
        if (pipe_tlp_r[STAGES-2][seg] && pipe_r[STAGES-2][seg].sop) begin
          started = 1'b1;
        end
        if (!started && pipe_tlp_r[STAGES-2][seg] && pipe_r[STAGES-2][seg].eop &&
            pipe_r[STAGES-2][seg].nullify) begin
          carry_null_r <= 1'b1;
        end
      end
    end
  end

  // Expected state from the received LCRC, advanced over the cleared DWs
  localparam crc_mat_t MAT_DW1 = crc_mat(1);
  localparam crc_mat_t MAT_DW2 = crc_mat(2);
  localparam crc_mat_t MAT_DW3 = crc_mat(3);
  localparam crc_mat_t MAT_DW4 = crc_mat(4);

  logic [WIDTH-1:0][31:0] lcrc_r;
  logic [WIDTH-1:0][ 3:0] pad_r;
  logic [WIDTH-1:0][31:0] expect1_r;
  logic [WIDTH-1:0]       pad_hi_r;
  logic [WIDTH-1:0][31:0] expect2_r;
  logic [WIDTH-1:0][31:0] expect3_r;

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      lcrc_r[seg] <= fifo_seg[seg].data[32*fifo_seg[seg].last_dw+:32] ^
                     {32{!fifo_seg[seg].nullify}};
      pad_r[seg] <= 4'd8 - {1'b0, fifo_seg[seg].last_dw};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      pad_hi_r[seg] <= pad_r[seg] > 4'd4;
      case (pad_r[seg])
        4'd1, 4'd5: expect1_r[seg] <= crc_mul(MAT_DW1, lcrc_r[seg]);
        4'd2, 4'd6: expect1_r[seg] <= crc_mul(MAT_DW2, lcrc_r[seg]);
        4'd3, 4'd7: expect1_r[seg] <= crc_mul(MAT_DW3, lcrc_r[seg]);
        default: expect1_r[seg] <= crc_mul(MAT_DW4, lcrc_r[seg]);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      expect2_r[seg] <= pad_hi_r[seg] ? crc_mul(MAT_DW4, expect1_r[seg]) : expect1_r[seg];
      expect3_r[seg] <= expect2_r[seg];
    end
  end

  // Register the open flag for the sequence stage. A TLP that the filter admitted takes longer
  // than a cycle to get here, so the delay costs nothing.
  logic tlp_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlp_enable_r <= 1'b0;
    end else begin
      tlp_enable_r <= i_rx_open;
    end
  end

  // Sequence and commit stages
  seg_t [WIDTH-1:0] seq_in;
  logic [WIDTH-1:0] crc_ok;
  seg_t [WIDTH-1:0] commit_seg;
  logic [WIDTH-1:0] keep;
  logic [WIDTH-1:0] end_bad;

  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      seq_in[seg].valid = pipe_tlp_r[STAGES-1][seg];
      seq_in[seg].sop = pipe_r[STAGES-1][seg].sop;
      seq_in[seg].dllp = 1'b0;
      seq_in[seg].eop = pipe_r[STAGES-1][seg].eop;
      seq_in[seg].last_dw = pipe_r[STAGES-1][seg].last_dw;
      seq_in[seg].nullify = pipe_r[STAGES-1][seg].nullify;
      seq_in[seg].data = pipe_r[STAGES-1][seg].data;
      crc_ok[seg] = crc_state[seg] == expect3_r[seg];
    end
  end

  kus_dll_rx_seq #(
      .WIDTH(WIDTH)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pl_linkup   (i_pl_linkup),
      .i_flush       (flush),
      .i_tlp_enable  (tlp_enable_r),
      .i_purge       (i_purge),
      .i_acknak_limit(i_acknak_limit),
      .i_seg         (seq_in),
      .i_null_end    (null_end_r),
      .i_carry_null  (carry_null_r),
      .i_crc_ok      (crc_ok),
      .i_sched_ack   (sched_ack),
      .i_sched_nak   (sched_nak),
      .o_rewind      (rewind),
      .o_rewind_seq  (rewind_seq),
      .o_seg         (commit_seg),
      .o_keep        (keep),
      .o_end_bad     (end_bad),
      .o_acknak_req  (o_acknak_req),
      .o_acknak_nak  (o_acknak_nak),
      .o_acknak_seq  (o_acknak_seq),
      .i_acknak_sent (i_acknak_sent),
      .o_ev_bad_tlp  (o_ev_bad_tlp)
  );

  // Pack the kept segments at the front of the beat
  seg_t [WIDTH-1:0] pack_seg;

  always_comb begin
    logic [SLOT_W-1:0] slot;
    slot = '0;
    pack_seg = '0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      if (keep[seg]) begin
        pack_seg[slot].valid = 1'b1;
        pack_seg[slot].sop = commit_seg[seg].sop;
        pack_seg[slot].eop = commit_seg[seg].eop;
        pack_seg[slot].last_dw = commit_seg[seg].eop ? commit_seg[seg].last_dw : 3'd0;
        pack_seg[slot].nullify = end_bad[seg];
        pack_seg[slot].data = commit_seg[seg].data;
        slot = slot + 1'b1;
      end
    end
  end

  // Count the kept segments from each segment to the end of the beat
  segs_t [WIDTH-1:0] kept_after;

  always_comb begin
    segs_t count;
    count = '0;
    for (int seg = WIDTH - 1; seg >= 0; seg--) begin
      count = count + segs_t'(keep[seg]);
      kept_after[seg] = count;
    end
  end

  // Track the frame open on the output, so that an abort can fill it to its length
  logic              fill_open_r;
  segs_t             fill_left_r;
  logic  [      2:0] fill_last_dw_r;
  logic              fill_open_nxt;
  segs_t             fill_left_nxt;
  logic  [      2:0] fill_last_dw_nxt;
  seg_t  [WIDTH-1:0] fill_seg;
  logic  [ SLOT_W:0] fill_count;

  always_comb begin
    logic [7:0] len_dw;
    len_dw = '0;
    fill_open_nxt = fill_open_r;
    fill_left_nxt = fill_left_r;
    fill_last_dw_nxt = fill_last_dw_r;
    fill_seg = '0;
    fill_count = '0;
    if (link_flush || fill_busy_r) begin
      // Fill the open frame up to its length and end it nullified
      for (int seg = 0; seg < WIDTH; seg++) begin
        if (fill_open_nxt && seg < int'(i_lanes)) begin
          fill_seg[seg].valid = 1'b1;
          fill_left_nxt = fill_left_nxt - 1'b1;
          if (fill_left_nxt == '0) begin
            fill_seg[seg].eop = 1'b1;
            fill_seg[seg].last_dw = fill_last_dw_r;
            fill_seg[seg].nullify = 1'b1;
            fill_open_nxt = 1'b0;
          end
          fill_count = fill_count + 1'b1;
        end
      end
    end else begin
      // Count down from the last kept start, or from the frame left open. The kept segments
      // are taken before the packing, which keeps their order, so the pack stays off this path.
      fill_left_nxt = fill_left_r - kept_after[0];
      for (int seg = 0; seg < WIDTH; seg++) begin
        if (keep[seg]) begin
          if (commit_seg[seg].sop) begin
            len_dw = commit_seg[seg].data[23:16];
            fill_left_nxt = frame_segs(len_dw) - kept_after[seg];
            fill_last_dw_nxt = len_dw[2:0] - 3'd1;
            fill_open_nxt = 1'b1;
          end
          if (commit_seg[seg].eop) begin
            fill_open_nxt = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_busy_r <= 1'b0;
    end else begin
      fill_busy_r <= (link_flush || fill_busy_r) && fill_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_open_r    <= 1'b0;
      fill_left_r    <= '0;
      fill_last_dw_r <= '0;
    end else begin
      fill_open_r    <= fill_open_nxt;
      fill_left_r    <= fill_left_nxt;
      fill_last_dw_r <= fill_last_dw_nxt;
    end
  end

  // Output register
  seg_t [WIDTH-1:0] tlp_r;
  logic [WIDTH-1:0] tlp_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlp_valid_r <= '0;
    end else begin
      for (int seg = 0; seg < WIDTH; seg++) begin
        tlp_valid_r[seg] <= flush ? fill_seg[seg].valid : pack_seg[seg].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      tlp_r[seg].valid <= 1'b0;
      tlp_r[seg].sop <= flush ? 1'b0 : pack_seg[seg].sop;
      tlp_r[seg].dllp <= 1'b0;
      tlp_r[seg].eop <= flush ? fill_seg[seg].eop : pack_seg[seg].eop;
      tlp_r[seg].last_dw <= flush ? fill_seg[seg].last_dw : pack_seg[seg].last_dw;
      tlp_r[seg].nullify <= flush ? fill_seg[seg].nullify : pack_seg[seg].nullify;
      tlp_r[seg].data <= pack_seg[seg].data;
    end
  end

  always_comb begin
    o_tlp = tlp_r;
    for (int seg = 0; seg < WIDTH; seg++) begin
      o_tlp[seg].valid = tlp_valid_r[seg];
    end
  end

  // Flag the end of a good TLP
  always_comb begin
    o_tlp_rcvd = 1'b0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      o_tlp_rcvd = o_tlp_rcvd || (tlp_valid_r[seg] && tlp_r[seg].eop && !tlp_r[seg].nullify);
    end
  end

  // Assertions
  logic [WIDTH-1:0] out_valid;
  logic [WIDTH-1:0] out_dllp;

  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      out_valid[seg] = o_tlp[seg].valid;
      out_dllp[seg]  = o_tlp[seg].valid && o_tlp[seg].dllp;
    end
  end

  a_tlp_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_valid & (out_valid + 1'b1)) == '0);

  a_no_dllp_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_dllp == '0);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_overflow);

  a_fifo_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind_r |=> o_fifo_level == '0);

  a_dllp_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_flush |=> !o_rcvd_acknak_valid && o_rcvd_oor_count == '0 && o_rcvd_fc_valid == '0 &&
                     !o_rcvd_feature_valid && o_rcvd_pm_valid == '0 && bad_dllp_count == '0);

endmodule
