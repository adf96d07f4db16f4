// Beat assembly and end queue of a crossbar source

module kus_xbar_out
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter bit LOCAL_SRC = 1'b0,
    parameter int EQ = 6,
    localparam int EQ_W = $clog2(EQ + 1)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // beat decided by the builder: its lanes and the two frames it can carry
    input  logic                              i_beat,
    input  logic     [     1:0]               i_sink,
    input  slot_t                             i_slot,
    input  logic     [     3:0]               i_lane_valid,
    input  logic     [     3:0]               i_lane_next,
    input  segs_t    [     3:0]               i_lane_seg,
    input  logic     [     3:0]               i_lane_fill,
    input  logic     [     3:0]               i_lane_null,
    input  logic     [     3:0][         2:0] i_lane_ca,
    input  logic     [     3:0][         2:0] i_lane_cb,
    input  logic     [     1:0][        31:0] i_frame_dw,
    input  tlp_hdr_t [     1:0]               i_hdr,
    input  logic     [     1:0][        31:0] i_digest,
    input  logic     [     1:0]               i_h4,
    input  logic     [     1:0]               i_td,
    input  logic     [     1:0][        10:0] i_pay_end,
    input  logic     [     1:0][        10:0] i_len,
    input  segs_t    [     1:0]               i_segs,
    input  logic     [     4:0][SEG_BITS-1:0] i_win,
    // ends decided with the beat
    input  logic     [     1:0]               i_end_push,
    input  xb_end_t  [     1:0]               i_end,
    // ends toward the queues and the credit counters, in order
    output logic                              o_end_valid,
    output xb_end_t                           o_end,
    output logic                              o_end_next,
    output logic     [EQ_W-1:0]               o_end_count,
    output logic     [     1:0]               o_end_pending,
    output logic                              o_idle,
    // beat toward its sink
    output logic                              o_beat_valid,
    output logic     [     1:0]               o_beat_sink,
    output slot_t                             o_beat_slot,
    output beat_t                             o_beat
);

  logic                              pk_valid_r;
  logic     [     1:0]               pk_sink_r;
  slot_t                             pk_slot_r;
  logic     [     3:0]               pk_l_valid_r;
  logic     [     3:0]               pk_l_next_r;
  segs_t    [     3:0]               pk_l_seg_r;
  logic     [     3:0]               pk_l_fill_r;
  logic     [     3:0]               pk_l_null_r;
  logic     [     3:0][         2:0] pk_l_ca_r;
  logic     [     3:0][         2:0] pk_l_cb_r;
  logic     [     1:0][        31:0] pk_frame_dw_r;
  tlp_hdr_t [     1:0]               pk_hdr_r;
  logic     [     1:0][        31:0] pk_dig_r;
  logic     [     1:0]               pk_h4_r;
  logic     [     1:0]               pk_td_r;
  logic     [     1:0][        10:0] pk_pend_r;
  logic     [     1:0][        10:0] pk_len_r;
  segs_t    [     1:0]               pk_segs_r;
  logic     [     4:0][SEG_BITS-1:0] pk_win_r;
  beat_t                             packed_beat;
  logic     [     1:0]               e_push_r;
  xb_end_t  [     1:0]               e_rec_r;
  xb_end_t  [  EQ-1:0]               eq_r;
  logic     [EQ_W-1:0]               eq_cnt_r;

  // The beat's lanes, its two frames and the staged cells are registered, and the beat is
  // assembled from them in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pk_valid_r <= 1'b0;
    end else begin
      pk_valid_r <= i_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    pk_sink_r     <= i_sink;
    pk_slot_r     <= i_slot;
    pk_l_valid_r  <= i_lane_valid;
    pk_l_next_r   <= i_lane_next;
    pk_l_seg_r    <= i_lane_seg;
    pk_l_fill_r   <= i_lane_fill;
    pk_l_null_r   <= i_lane_null;
    pk_l_ca_r     <= i_lane_ca;
    pk_l_cb_r     <= i_lane_cb;
    pk_frame_dw_r <= i_frame_dw;
    pk_hdr_r      <= i_hdr;
    pk_dig_r      <= i_digest;
    pk_h4_r       <= i_h4;
    pk_td_r       <= i_td;
    pk_pend_r     <= i_pay_end;
    pk_len_r      <= i_len;
    pk_segs_r     <= i_segs;
    pk_win_r      <= i_win;
  end

  kus_xbar_pack #(
      .LOCAL_SRC(LOCAL_SRC)
  ) u_pack (
      .i_lane_valid(pk_l_valid_r),
      .i_lane_next (pk_l_next_r),
      .i_lane_seg  (pk_l_seg_r),
      .i_lane_fill (pk_l_fill_r),
      .i_lane_null (pk_l_null_r),
      .i_lane_ca   (pk_l_ca_r),
      .i_lane_cb   (pk_l_cb_r),
      .i_frame_dw  (pk_frame_dw_r),
      .i_hdr       (pk_hdr_r),
      .i_digest    (pk_dig_r),
      .i_h4        (pk_h4_r),
      .i_td        (pk_td_r),
      .i_pay_end   (pk_pend_r),
      .i_len       (pk_len_r),
      .i_segs      (pk_segs_r),
      .i_win       (pk_win_r),
      .o_beat      (packed_beat)
  );

  // Register the beat toward its sink. The beat's contents need no reset, because they are
  // cleared in every cycle without a beat, and so from the second cycle of reset on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
      o_beat_sink  <= '0;
      o_beat_slot  <= '0;
    end else begin
      o_beat_valid <= pk_valid_r;
      o_beat_sink  <= pk_sink_r;
      o_beat_slot  <= pk_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_beat <= pk_valid_r ? packed_beat : '0;
  end

  // An end enters the queue with its last beat's registers, so it is not reported before the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_push_r <= '0;
      e_rec_r  <= '0;
    end else begin
      e_push_r <= i_end_push;
      e_rec_r  <= i_end;
    end
  end

  // Ends wait here and leave one per cycle. The entries need no reset, because the head entry is
  // cleared whenever the queue runs empty, and so from the second cycle of reset on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_cnt_r <= '0;
    end else begin
      eq_cnt_r <= eq_cnt_r - EQ_W'(eq_cnt_r != '0) + EQ_W'(e_push_r[0]) + EQ_W'(e_push_r[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    logic    [EQ_W-1:0] c;
    xb_end_t [  EQ-1:0] q;
    q = eq_r;
    c = eq_cnt_r;
    if (c != '0) begin
      for (int j = 0; j < EQ - 1; j++) q[j] = q[j+1];
      c = c - 1'b1;
    end
    if (c == '0) q[0] = '0;
    for (int k = 0; k < 2; k++) begin
      if (e_push_r[k]) begin
        q[c[$clog2(EQ)-1:0]] = e_rec_r[k];
        c = c + 1'b1;
      end
    end
    eq_r <= q;
  end

  assign o_end_valid   = (eq_cnt_r != '0);
  assign o_end         = eq_r[0];

  // Tell whether the end shown in the next cycle releases an open transfer of the queues
  always_comb begin
    logic      next_report;
    xfer_end_e next_result;
    if (eq_cnt_r >= EQ_W'(2)) begin
      next_report = eq_r[1].report;
      next_result = eq_r[1].result;
    end else if (e_push_r[0]) begin
      next_report = e_rec_r[0].report;
      next_result = e_rec_r[0].result;
    end else begin
      next_report = e_rec_r[1].report;
      next_result = e_rec_r[1].result;
    end
    o_end_next = ((eq_cnt_r >= EQ_W'(2)) || (e_push_r != '0)) && next_report &&
        (next_result != XFER_RETRY);
  end

  assign o_end_count   = eq_cnt_r;
  assign o_end_pending = 2'(e_push_r[0]) + 2'(e_push_r[1]);
  assign o_idle        = !pk_valid_r && !o_beat_valid;

  // Assertions
  a_end_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (eq_cnt_r + EQ_W'(e_push_r[0]) + EQ_W'(e_push_r[1])) <= EQ_W'(EQ));

  a_end_next_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_end_valid && o_end.report && (o_end.result != XFER_RETRY)) == $past(o_end_next));

  a_beat_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid |-> (o_beat[0].valid && (!o_beat[2].valid || o_beat[1].valid) &&
                        (!o_beat[3].valid || o_beat[2].valid)));

  a_one_start_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid |-> $onehot0(
      {o_beat[3].sop, o_beat[2].sop, o_beat[1].sop, o_beat[0].sop}
  ));

endmodule
