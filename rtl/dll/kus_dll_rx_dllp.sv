// Receive DLLP intake

module kus_dll_rx_dllp
  import kus_pkg::*;
  import kus_crc_pkg::*;
#(
    parameter  int WIDTH = 4,
    localparam int DWS   = WIDTH * SEG_DWS,
    localparam int CNT_W = $clog2(DWS / 2 + 1)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic   [         2:0]              i_lanes,
    input  logic                               i_flush,
    input  logic                               i_purge,
    input  logic                               i_acknak_enable,
    // beat three cycles behind i_rx counts as received from FC_INIT2 on
    input  logic                               i_beat_live,
    input  rx_dw_t [     DWS-1:0]              i_rx,
    input  seq_t                               i_nts,
    output logic                               o_acknak_valid,
    output logic                               o_acknak_nak,
    output seq_t                               o_acknak_seq,
    output logic   [   CNT_W-1:0]              o_oor_count,
    output logic                               o_oor_nak,
    output seq_t                               o_oor_seq,
    output logic   [FC_KINDS-1:0][NUM_CLS-1:0] o_fc_valid,
    output dllp_t  [FC_KINDS-1:0][NUM_CLS-1:0] o_fc,
    output logic                               o_feature_valid,
    output dllp_t                              o_feature,
    output logic   [PM_KINDS-1:0]              o_pm_valid,
    output logic   [   CNT_W-1:0]              o_bad_count,
    // good InitFC1 or InitFC2 per class in the beat two cycles behind i_rx, and whether Acks and
    // Naks could be taken from it
    output logic   [ NUM_CLS-1:0]              o_beat_init,
    output logic                               o_beat_open,
    // i_beat_live of the beat whose FC results are on the outputs
    output logic                               o_fc_live
);

  localparam int LEVELS = $clog2(DWS);
  localparam int POS_W = $clog2(DWS);

  // Sideband stages that run beside the prefix maximum
  localparam int SIDE_STAGES = LEVELS;

  // Register stages from a beat on i_rx to its marked Ack and Nak positions
  localparam int MARK_STAGES = 4;

  // Register the beat and keep the one before it
  rx_dw_t [DWS-1:0] cur_r;
  rx_dw_t [DWS-1:0] prev_r;
  logic             cur_live_r;
  logic             prev_live_r;
  logic             cur_acknak_live_r;
  logic             prev_acknak_live_r;
  logic   [POS_W:0] ndw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cur_live_r         <= 1'b0;
      prev_live_r        <= 1'b0;
      cur_acknak_live_r  <= 1'b0;
      prev_acknak_live_r <= 1'b0;
    end else begin
      cur_live_r         <= 1'b1;
      prev_live_r        <= cur_live_r;
      cur_acknak_live_r  <= i_acknak_enable;
      prev_acknak_live_r <= cur_acknak_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pos = 0; pos < DWS; pos++) begin
      cur_r[pos] <= i_rx[pos];
      cur_r[pos].valid <= i_rx[pos].valid && (pos < SEG_DWS * int'(i_lanes));
    end
    prev_r <= cur_r;
    ndw_r  <= (POS_W + 1)'(SEG_DWS * int'(i_lanes));
  end

  // Check the CRC of every DLLP start, its CRC in the next DW
  logic  [DWS-1:0] crc_start_r;
  logic  [DWS-1:0] crc_ok_r;
  dllp_t [DWS-1:0] crc_content_r;

  // Clear the starts with the flush, because a DLLP taken in the purge cycle would otherwise reach
  // the Ack stages after it and meet the purged ACKD_SEQ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      crc_start_r <= '0;
    end else begin
      for (int pos = 0; pos < DWS; pos++) begin
        crc_start_r[pos] <= prev_live_r && prev_r[pos].valid && prev_r[pos].dllp;
      end
    end
  end

  logic [DWS-1:0] crc_match;

  always_comb begin
    for (int pos = 0; pos < DWS; pos++) begin
      logic [15:0] next_dw;
      next_dw = (pos + 1 < DWS && pos + 1 < int'(ndw_r)) ? prev_r[(pos+1)%DWS].data[15:0] :
                cur_r[0].data[15:0];
      crc_match[pos] = dllp_crc(prev_r[pos].data) == next_dw;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pos = 0; pos < DWS; pos++) begin
      crc_ok_r[pos]      <= crc_match[pos];
      crc_content_r[pos] <= prev_r[pos].data;
    end
  end

  // Find the good InitFC1 and InitFC2 of the beat a stage ahead of the classification, so that
  // kus_dll_rx can register the live flag of the beat beside the filter's admission stage
  always_comb begin
    o_beat_init = '0;
    for (int pos = 0; pos < DWS; pos++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] word;
      /* verilator lint_on UNUSEDSIGNAL */
      word = dllp_to_be(prev_r[pos].data);
      if (prev_live_r && prev_r[pos].valid && prev_r[pos].dllp && crc_match[pos] &&
          word[30] && word[27:24] == 4'd0 && word[29:28] != 2'b11) begin
        o_beat_init[word[29:28]] = 1'b1;
      end
    end
  end

  assign o_beat_open = prev_acknak_live_r;

  // Classify the good DLLPs. An Ack or Nak of a beat that is not live is dropped here, before it
  // can be range-checked or move ackd_r.
  logic [DWS-1:0] good;
  logic [DWS-1:0] bad;
  logic [DWS-1:0] is_acknak;
  logic [DWS-1:0] is_nak;
  seq_t [DWS-1:0] dllp_seq;
  logic [DWS-1:0][FC_KINDS-1:0][NUM_CLS-1:0] is_fc;
  logic [DWS-1:0] is_feature;
  logic [DWS-1:0][PM_KINDS-1:0] is_pm;

  always_comb begin
    for (int pos = 0; pos < DWS; pos++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] word;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [ 1:0] cls;
      word = dllp_to_be(crc_content_r[pos]);
      cls = word[29:28];
      good[pos] = crc_start_r[pos] && crc_ok_r[pos];
      bad[pos] = crc_start_r[pos] && !crc_ok_r[pos];
      is_acknak[pos] = good[pos] && i_beat_live &&
                       (word[31:24] == DLLP_ACK || word[31:24] == DLLP_NAK);
      is_nak[pos] = word[31:24] == DLLP_NAK;
      dllp_seq[pos] = word[11:0];
      is_fc[pos] = '0;
      if (good[pos] && word[27:24] == 4'd0 && cls != 2'b11) begin
        is_fc[pos][FC_KIND_INIT1][cls]  = word[31:30] == 2'b01;
        is_fc[pos][FC_KIND_INIT2][cls]  = word[31:30] == 2'b11;
        is_fc[pos][FC_KIND_UPDATE][cls] = word[31:30] == 2'b10;
      end
      is_feature[pos] = good[pos] && word[31:24] == DLLP_FEATURE;
      is_pm[pos][PM_KIND_ENTER_L1] = good[pos] && word[31:24] == DLLP_PM_ENTER_L1;
      is_pm[pos][PM_KIND_ENTER_L23] = good[pos] && word[31:24] == DLLP_PM_ENTER_L23;
      is_pm[pos][PM_KIND_AS_REQ_L1] = good[pos] && word[31:24] == DLLP_PM_AS_REQ_L1;
      is_pm[pos][PM_KIND_REQ_ACK] = good[pos] && word[31:24] == DLLP_PM_REQ_ACK;
    end
  end

  // Local copy of ACKD_SEQ, moved by the combined Ack or Nak of each beat. The transmitter moves
  // its own copy by the same result, so the two agree.
  seq_t           ackd_r;
  seq_t           ackd_nxt;

  // Distance of each Ack or Nak from a reference ACKD_SEQ, and the last outstanding one
  seq_t           ref1_r;
  seq_t           span1_r;
  logic [DWS-1:0] acknak1_r;
  logic [DWS-1:0] nak1_r;
  seq_t [DWS-1:0] dist1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acknak1_r <= '0;
    end else begin
      acknak1_r <= is_acknak;
    end
  end

  always_ff @(posedge i_clk) begin
    ref1_r  <= ackd_r;
    span1_r <= i_nts - 1'b1 - ackd_r;
    for (int pos = 0; pos < DWS; pos++) begin
      nak1_r[pos]  <= is_nak[pos];
      dist1_r[pos] <= dllp_seq[pos] - ackd_r;
    end
  end

  // Keep only the distances inside the outstanding window
  seq_t           ref2_r;
  logic [DWS-1:0] acknak2_r;
  logic [DWS-1:0] nak2_r;
  logic [DWS-1:0] window2_r;
  seq_t [DWS-1:0] dist2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acknak2_r <= '0;
    end else begin
      acknak2_r <= acknak1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ref2_r <= ref1_r;
    for (int pos = 0; pos < DWS; pos++) begin
      nak2_r[pos]    <= nak1_r[pos];
      window2_r[pos] <= acknak1_r[pos] && dist1_r[pos] <= span1_r;
      dist2_r[pos]   <= dist1_r[pos];
    end
  end

  // Prefix maximum of the windowed distances, one level per stage
  seq_t [   DWS-1:0]          max_first;
  seq_t [LEVELS-1:0][DWS-1:0] max_r;
  seq_t [LEVELS-1:0][DWS-1:0] max_in;

  always_comb begin
    for (int pos = 0; pos < DWS; pos++) begin
      max_first[pos] = window2_r[pos] ? dist2_r[pos] : '0;
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    if (level == 0) begin : g_first
      assign max_in[level] = max_first;
    end else begin : g_next
      assign max_in[level] = max_r[level-1];
    end

    always_ff @(posedge i_clk) begin
      for (int pos = 0; pos < DWS; pos++) begin
        if (pos >= (1 << level) && max_in[level][(pos+DWS-(1<<level))%DWS] > max_in[level][pos])
        begin
          max_r[level][pos] <= max_in[level][(pos+DWS-(1<<level))%DWS];
        end else begin
          max_r[level][pos] <= max_in[level][pos];
        end
      end
    end
  end

  // Carry the Ack and Nak fields beside the prefix maximum
  seq_t [SIDE_STAGES-1:0]          side_ref_r;
  logic [SIDE_STAGES-1:0][DWS-1:0] side_acknak_r;
  logic [SIDE_STAGES-1:0][DWS-1:0] side_nak_r;
  logic [SIDE_STAGES-1:0][DWS-1:0] side_window_r;
  seq_t [SIDE_STAGES-1:0][DWS-1:0] side_dist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      side_acknak_r <= '0;
    end else begin
      side_acknak_r[0] <= acknak2_r;
      for (int stage = 1; stage < SIDE_STAGES; stage++) begin
        side_acknak_r[stage] <= side_acknak_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_ref_r[0]    <= ref2_r;
    side_nak_r[0]    <= nak2_r;
    side_window_r[0] <= window2_r;
    side_dist_r[0]   <= dist2_r;
    for (int stage = 1; stage < SIDE_STAGES; stage++) begin
      side_ref_r[stage]    <= side_ref_r[stage-1];
      side_nak_r[stage]    <= side_nak_r[stage-1];
      side_window_r[stage] <= side_window_r[stage-1];
      side_dist_r[stage]   <= side_dist_r[stage-1];
    end
  end

  // Take each Ack or Nak that lies from ACKD_SEQ, as the ones before it have moved it, to
  // NEXT_TRANSMIT_SEQ-1. The reference is never ahead of ackd_r, so one distance serves both.
  localparam int LAST = SIDE_STAGES - 1;

  seq_t           take_ref;
  seq_t           base;
  seq_t           beat_max;
  logic [DWS-1:0] taken;
  logic [DWS-1:0] out_of_range;
  logic           take_any;
  logic           take_nak;

  always_comb begin
    take_ref = side_ref_r[LAST];
    base = ackd_r - take_ref;
    beat_max = max_r[LEVELS-1][DWS-1];
    for (int pos = 0; pos < DWS; pos++) begin
      seq_t earlier_max;
      earlier_max = (pos == 0) ? '0 : max_r[LEVELS-1][(pos+DWS-1)%DWS];
      taken[pos] = side_acknak_r[LAST][pos] && side_window_r[LAST][pos] &&
                   side_dist_r[LAST][pos] >= base &&
                   side_dist_r[LAST][pos] >= earlier_max;
      out_of_range[pos] = side_acknak_r[LAST][pos] && !taken[pos];
    end
    take_any = |taken;
    take_nak = |(taken & side_nak_r[LAST]);
    ackd_nxt = take_any ? take_ref + beat_max : ackd_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge) begin
      ackd_r <= 12'hFFF;
    end else begin
      ackd_r <= ackd_nxt;
    end
  end

  // Result of the Acks and Naks
  logic           acknak_valid_r;
  logic           acknak_nak_r;
  seq_t           acknak_seq_r;
  logic [DWS-1:0] oor_r;
  logic [DWS-1:0] oor_nak_r;
  seq_t [DWS-1:0] oor_dist_r;
  seq_t           oor_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acknak_valid_r <= 1'b0;
      oor_r          <= '0;
    end else begin
      acknak_valid_r <= take_any;
      oor_r          <= out_of_range;
    end
  end

  always_ff @(posedge i_clk) begin
    acknak_nak_r <= take_nak;
    acknak_seq_r <= ackd_nxt;
    oor_nak_r    <= side_nak_r[LAST];
    oor_dist_r   <= side_dist_r[LAST];
    oor_ref_r    <= take_ref;
  end

  // Count the rejected ones and log the first, as the log register captures it
  logic [CNT_W-1:0] oor_count;
  logic             oor_pick_nak;
  seq_t             oor_pick_dist;

  always_comb begin
    oor_count = '0;
    oor_pick_nak = 1'b0;
    oor_pick_dist = '0;
    for (int pos = DWS - 1; pos >= 0; pos--) begin
      oor_count = oor_count + CNT_W'(oor_r[pos]);
      if (oor_r[pos]) begin
        oor_pick_nak  = oor_nak_r[pos];
        oor_pick_dist = oor_dist_r[pos];
      end
    end
  end

  // Pick the newest FC DLLP of each kind and class, and the newest Data_Link_Feature
  logic  [FC_KINDS-1:0][NUM_CLS-1:0] fc_valid;
  dllp_t [FC_KINDS-1:0][NUM_CLS-1:0] fc_pick;
  logic                              feature_valid;
  dllp_t                             feature_pick;
  logic  [PM_KINDS-1:0]              pm_valid;
  logic  [   CNT_W-1:0]              bad_count;

  always_comb begin
    fc_valid = '0;
    fc_pick = '0;
    feature_valid = 1'b0;
    feature_pick = '0;
    pm_valid = '0;
    bad_count = '0;
    for (int pos = 0; pos < DWS; pos++) begin
      for (int kind = 0; kind < FC_KINDS; kind++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (is_fc[pos][kind][cls]) begin
            fc_valid[kind][cls] = 1'b1;
            fc_pick[kind][cls]  = crc_content_r[pos];
          end
        end
      end
      if (is_feature[pos]) begin
        feature_valid = 1'b1;
        feature_pick  = crc_content_r[pos];
      end
      pm_valid  = pm_valid | is_pm[pos];
      bad_count = bad_count + CNT_W'(bad[pos]);
    end
  end

  // Delay the FC, feature and PM results to line up with the Acks
  localparam int FC_DELAY = LEVELS + 3;

  logic  [FC_DELAY-1:0][FC_KINDS-1:0][NUM_CLS-1:0] fc_valid_r;
  dllp_t [FC_DELAY-1:0][FC_KINDS-1:0][NUM_CLS-1:0] fc_r;
  logic  [FC_DELAY-1:0]                            feature_valid_r;
  dllp_t [FC_DELAY-1:0]                            feature_r;
  logic  [FC_DELAY-1:0][PM_KINDS-1:0]              pm_valid_r;
  logic  [FC_DELAY-1:0][   CNT_W-1:0]              bad_count_r;
  logic  [FC_DELAY-1:0]                            fc_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fc_valid_r      <= '0;
      feature_valid_r <= '0;
      pm_valid_r      <= '0;
      bad_count_r     <= '0;
      fc_live_r       <= '0;
    end else begin
      fc_live_r[0]       <= i_beat_live;
      fc_valid_r[0]      <= fc_valid;
      feature_valid_r[0] <= feature_valid;
      pm_valid_r[0]      <= pm_valid;
      bad_count_r[0]     <= bad_count;
      for (int stage = 1; stage < FC_DELAY; stage++) begin
        fc_valid_r[stage]      <= fc_valid_r[stage-1];
        feature_valid_r[stage] <= feature_valid_r[stage-1];
        pm_valid_r[stage]      <= pm_valid_r[stage-1];
        bad_count_r[stage]     <= bad_count_r[stage-1];
        fc_live_r[stage]       <= fc_live_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fc_r[0]      <= fc_pick;
    feature_r[0] <= feature_pick;
    for (int stage = 1; stage < FC_DELAY; stage++) begin
      fc_r[stage]      <= fc_r[stage-1];
      feature_r[stage] <= feature_r[stage-1];
    end
  end

  // Outputs
  assign o_acknak_valid  = acknak_valid_r;
  assign o_acknak_nak    = acknak_nak_r;
  assign o_acknak_seq    = acknak_seq_r;
  assign o_oor_count     = oor_count;
  assign o_oor_nak       = oor_pick_nak;
  assign o_oor_seq       = oor_ref_r + oor_pick_dist;
  assign o_fc_valid      = fc_valid_r[FC_DELAY-1];
  assign o_fc            = fc_r[FC_DELAY-1];
  assign o_feature_valid = feature_valid_r[FC_DELAY-1];
  assign o_feature       = feature_r[FC_DELAY-1];
  assign o_pm_valid      = pm_valid_r[FC_DELAY-1];
  assign o_bad_count     = bad_count_r[FC_DELAY-1];
  assign o_fc_live       = fc_live_r[FC_DELAY-1];

  // Assertions
  a_ackd_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take_any |-> beat_max >= base);

  a_oor_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) int'(o_oor_count) <= DWS / 2);

  a_acknak_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acknak1_r != '0 |-> $past(
      i_acknak_enable, MARK_STAGES
  ));

  a_acknak_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acknak1_r != '0 |-> $past(
      i_beat_live
  ));

  a_dllp_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (crc_start_r & (crc_start_r >> 1)) == '0);

endmodule
