// Sequence and commit stages of the data link receiver

module kus_dll_rx_seq
  import kus_pkg::*;
#(
    parameter int WIDTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_pl_linkup,
    input  logic             i_flush,
    input  logic             i_tlp_enable,
    input  logic             i_purge,
    input  logic [     15:0] i_acknak_limit,
    input  seg_t [WIDTH-1:0] i_seg,
    input  logic [WIDTH-1:0] i_null_end,
    input  logic             i_carry_null,
    input  logic [WIDTH-1:0] i_crc_ok,
    input  logic             i_sched_ack,
    input  logic             i_sched_nak,
    output logic             o_rewind,
    output seq_t             o_rewind_seq,
    output seg_t [WIDTH-1:0] o_seg,
    output logic [WIDTH-1:0] o_keep,
    output logic [WIDTH-1:0] o_end_bad,
    output logic             o_acknak_req,
    output logic             o_acknak_nak,
    output seq_t             o_acknak_seq,
    input  logic             i_acknak_sent,
    output logic             o_ev_bad_tlp
);

  localparam int OFFSETS = WIDTH + 2;
  localparam int CANDS = 2 * WIDTH + 3;
  localparam int CNT_W = $clog2(WIDTH + 1);
  localparam int SEQ_BITS = $bits(seq_t);

  // Sequence class of a received TLP
  typedef enum logic [1:0] {
    RX_IGNORE = 2'd0,
    RX_ACCEPT = 2'd1,
    RX_DUP = 2'd2,
    RX_GAP = 2'd3
  } rx_class_e;

  // Segment fields carried down the pipeline
  typedef struct packed {
    logic                sop;
    logic                eop;
    logic [2:0]          last_dw;
    logic                nullify;
    logic [SEG_BITS-1:0] data;
  } rx_seg_t;

  logic flush;
  assign flush = i_flush;

  // Sequence stage inputs
  rx_seg_t [WIDTH-1:0] seq_seg;
  logic    [WIDTH-1:0] seq_tlp;

  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      seq_tlp[seg] = i_seg[seg].valid;
      seq_seg[seg].sop = i_seg[seg].sop;
      seq_seg[seg].eop = i_seg[seg].eop;
      seq_seg[seg].last_dw = i_seg[seg].last_dw;
      seq_seg[seg].nullify = i_seg[seg].nullify;
      seq_seg[seg].data = i_seg[seg].data;
    end
  end

  // Sequence stage: speculative NEXT_RCV_SEQ. It is held as the value of the last beat
  // (base_r[3], with copies at the offsets from -3 upwards) and the step that beat took (step_r,
  // one-hot, index 1 for no step). The step is added in the compares, so the one-hot offset of the
  // last start goes straight to a register and drives no wide select. After a rewind or a purge
  // the value is the committed one (from_commit_r), which commit_r holds by then. The base is
  // reloaded from it, so neither the rewind nor the purge reaches the base registers.

  seq_t      [  CANDS-1:0]            base_r;
  seq_t      [  CANDS-1:0]            base_nxt;
  logic      [OFFSETS-1:0]            step_r;
  logic                               open_accept_r;
  logic                               open_accept_nxt;
  logic                               from_commit_r;
  logic                               rewind;
  seq_t                               commit_r;
  seq_t      [  CANDS-1:0]            commit_copy;

  rx_class_e [  WIDTH-1:0]            seg_class;
  logic      [  WIDTH-1:0]            crc_ok;

  // Compare each start with every copy of the base
  logic      [  WIDTH-1:0][CANDS-1:0] base_equal;
  logic      [  WIDTH-1:0][CANDS-1:0] base_dup;

  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      for (int cand = 0; cand < CANDS; cand++) begin
        base_equal[seg][cand] = seq_seg[seg].data[11:0] == base_r[cand];
        base_dup[seg][cand]   = (base_r[cand] - seq_seg[seg].data[11:0]) < seq_t'(2048);
      end
    end
  end

  // Compare each start with the committed value, for the beat after a rewind or a purge
  logic [WIDTH-1:0][WIDTH:0] commit_equal;
  logic [WIDTH-1:0][WIDTH:0] commit_dup;

  always_comb begin
    for (int cand = 0; cand < CANDS; cand++) begin
      commit_copy[cand] = commit_r + seq_t'(cand - 3);
    end
    for (int seg = 0; seg < WIDTH; seg++) begin
      for (int offset = 0; offset <= WIDTH; offset++) begin
        commit_equal[seg][offset] = seq_seg[seg].data[11:0] == commit_copy[offset+2];
        commit_dup[seg][offset] = (commit_copy[offset+1] - seq_seg[seg].data[11:0]) < seq_t'(2048);
      end
    end
  end

  // Add the last step to find each start's compares at every offset the beat can reach. Offset
  // index 0 is one below NEXT_RCV_SEQ, for a carried frame that ends nullified.
  logic [WIDTH-1:0][WIDTH:0] seq_equal;
  logic [WIDTH-1:0][WIDTH:0] seq_dup;

  always_comb begin
    seq_equal = '0;
    seq_dup   = '0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      for (int offset = 0; offset <= WIDTH; offset++) begin
        for (int step = 0; step < OFFSETS; step++) begin
          seq_equal[seg][offset] |= step_r[step] && base_equal[seg][offset+step+1];
          seq_dup[seg][offset] |= step_r[step] && base_dup[seg][offset+step];
        end
      end
    end
    if (from_commit_r) begin
      seq_equal = commit_equal;
      seq_dup   = commit_dup;
    end
  end

  // Ends of frames that were nullified by the sender, found a stage earlier: for each segment,
  // whether the first end at or after it in the beat is nullified, and whether a frame carried
  // from the last beat ends nullified before the first start
  logic [WIDTH-1:0] null_end;

  assign null_end = i_null_end;

  // Mark the starts that can be accepted, the ones that move NEXT_RCV_SEQ if they are, and the
  // last start of the beat when its frame stays open
  logic [WIDTH-1:0] start;
  logic [WIDTH-1:0] advance;
  logic [WIDTH-1:0] last_open;
  logic             no_boundary;

  always_comb begin
    logic later_start;
    logic later_end;
    later_start = 1'b0;
    later_end   = 1'b0;
    for (int seg = WIDTH - 1; seg >= 0; seg--) begin
      later_end = later_end || (seq_tlp[seg] && seq_seg[seg].eop);
      start[seg] = seq_tlp[seg] && seq_seg[seg].sop && i_tlp_enable;
      advance[seg] = start[seg] && !null_end[seg];
      last_open[seg] = seq_tlp[seg] && seq_seg[seg].sop && !later_start && !later_end;
      later_start = later_start || (seq_tlp[seg] && seq_seg[seg].sop);
    end
    no_boundary = !later_start && !later_end;
  end

  // Track the offset into NEXT_RCV_SEQ one-hot from start to start. The offset only moves by a
  // compare that matches at the current index, so no adder or index decode lies on the loop.
  logic [OFFSETS-1:0] end_offset;
  logic [  WIDTH-1:0] accept;
  logic [  WIDTH-1:0] dup;

  always_comb begin
    logic [OFFSETS-1:0] offset;
    logic [OFFSETS-1:0] moved;
    offset = '0;
    offset[0] = i_carry_null && open_accept_r;
    offset[1] = !(i_carry_null && open_accept_r);
    for (int seg = 0; seg < WIDTH; seg++) begin
      accept[seg] = 1'b0;
      dup[seg] = 1'b0;
      for (int index = 0; index <= WIDTH; index++) begin
        accept[seg] = accept[seg] || (offset[index] && seq_equal[seg][index]);
        dup[seg] = dup[seg] || (offset[index] && seq_dup[seg][index]);
      end
      accept[seg] = accept[seg] && start[seg];
      moved = offset;
      for (int index = 0; index <= WIDTH; index++) begin
        if (advance[seg] && seq_equal[seg][index]) begin
          moved[index] = 1'b0;
        end
      end
      for (int index = 0; index <= WIDTH; index++) begin
        if (advance[seg] && seq_equal[seg][index] && offset[index]) begin
          moved[index+1] = 1'b1;
        end
      end
      offset = moved;
    end
    end_offset = offset;
  end

  // Classify every start
  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      if (!start[seg]) begin
        seg_class[seg] = RX_IGNORE;
      end else if (accept[seg]) begin
        seg_class[seg] = RX_ACCEPT;
      end else if (dup[seg]) begin
        seg_class[seg] = RX_DUP;
      end else begin
        seg_class[seg] = RX_GAP;
      end
    end
  end

  // Keep the accepted frame open over a beat without a start or an end
  assign open_accept_nxt = |(accept & last_open) || (no_boundary && open_accept_r);

  // Move the base by the last step, or set it to the committed value after a rewind. A candidate
  // past the copies is the top copy plus the rest.
  seq_t [CANDS+OFFSETS-2:0] next_cand;

  always_comb begin
    for (int cand = 0; cand < CANDS + OFFSETS - 1; cand++) begin
      if (cand == 0) begin
        next_cand[cand] = base_r[0] - 1'b1;
      end else if (cand <= CANDS) begin
        next_cand[cand] = base_r[cand-1];
      end else begin
        next_cand[cand] = base_r[CANDS-1] + seq_t'(cand - CANDS);
      end
    end
    for (int copy = 0; copy < CANDS; copy++) begin
      base_nxt[copy] = '0;
      for (int step = 0; step < OFFSETS; step++) begin
        base_nxt[copy] |= next_cand[copy+step] & {SEQ_BITS{step_r[step]}};
      end
    end
    if (from_commit_r) begin
      base_nxt = commit_copy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge) begin
      step_r <= OFFSETS'(2);
      from_commit_r <= 1'b1;
      open_accept_r <= 1'b0;
    end else if (!i_pl_linkup) begin
      open_accept_r <= 1'b0;
    end else begin
      step_r <= end_offset;
      from_commit_r <= rewind;
      open_accept_r <= open_accept_nxt && !rewind;
    end
  end

  // The base copies take no reset, to keep it off their many flops. They are read only while
  // from_commit_r is clear, and the reset and the purge set that flag.
  always_ff @(posedge i_clk) begin
    if (i_pl_linkup) begin
      base_r <= base_nxt;
    end
  end

  assign crc_ok = i_crc_ok;

  // Commit stage registers
  rx_seg_t   [WIDTH-1:0] out_seg_r;
  logic      [WIDTH-1:0] out_tlp_r;
  rx_class_e [WIDTH-1:0] class_r;
  logic      [WIDTH-1:0] crc_ok_r;
  logic                  squash_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      out_tlp_r <= '0;
      squash_beat_r <= 1'b0;
    end else begin
      out_tlp_r <= seq_tlp;
      squash_beat_r <= rewind;
    end
  end

  // Clear the link fields that the ingress buffer does not use
  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      out_seg_r[seg].sop <= seq_seg[seg].sop;
      out_seg_r[seg].eop <= seq_seg[seg].eop;
      out_seg_r[seg].last_dw <= seq_seg[seg].last_dw;
      out_seg_r[seg].nullify <= seq_seg[seg].nullify;
      out_seg_r[seg].data <= seq_seg[seg].data;
      if (seq_seg[seg].sop) begin
        out_seg_r[seg].data[15:0] <= 16'd0;
      end
      if (seq_seg[seg].eop) begin
        out_seg_r[seg].data[32*seq_seg[seg].last_dw+:32] <= 32'd0;
      end
      class_r[seg]  <= seg_class[seg];
      crc_ok_r[seg] <= crc_ok[seg];
    end
  end

  // Commit stage: confirm ends, rewind after a bad LCRC
  seq_t                  commit_nxt;
  logic                  open_r;
  rx_class_e             open_class_r;
  logic                  open_squash_r;
  logic                  nak_sched_r;

  logic                  open_nxt;
  rx_class_e             open_class_nxt;
  logic                  open_squash_nxt;
  logic      [WIDTH-1:0] keep;
  logic      [WIDTH-1:0] end_bad;
  logic      [CNT_W-1:0] good_count;
  logic                  nak_new;
  logic                  nak_sched_nxt;
  logic                  good_event;
  logic                  dup_event;
  logic                  bad_event;

  always_comb begin
    rx_class_e cur_class;
    logic      cur_squash;
    logic      squash_rest;
    logic      cur_open;
    logic      nak_state;
    cur_class = open_class_r;
    cur_squash = open_squash_r;
    cur_open = open_r;
    squash_rest = 1'b0;
    nak_state = nak_sched_r;
    keep = '0;
    end_bad = '0;
    good_count = '0;
    rewind = 1'b0;
    nak_new = 1'b0;
    good_event = 1'b0;
    dup_event = 1'b0;
    bad_event = 1'b0;

    for (int seg = 0; seg < WIDTH; seg++) begin
      if (out_tlp_r[seg]) begin
        if (out_seg_r[seg].sop) begin
          cur_class  = squash_beat_r ? RX_IGNORE : class_r[seg];
          cur_squash = squash_rest;
          cur_open   = 1'b1;
        end
        keep[seg] = cur_open && cur_class == RX_ACCEPT;

        if (out_seg_r[seg].eop && cur_open) begin
          cur_open = 1'b0;
          if (!cur_squash) begin
            case (cur_class)
              RX_ACCEPT: begin
                if (!crc_ok_r[seg] || out_seg_r[seg].nullify) begin
                  end_bad[seg] = 1'b1;
                end
                if (!crc_ok_r[seg]) begin
                  bad_event = 1'b1;
                  if (!nak_state) begin
                    nak_new = 1'b1;
                  end
                  nak_state = 1'b1;
                  if (!out_seg_r[seg].nullify) begin
                    rewind = 1'b1;
                    squash_rest = 1'b1;
                  end
                end else if (!out_seg_r[seg].nullify) begin
                  good_count = good_count + 1'b1;
                  good_event = 1'b1;
                  nak_state  = 1'b0;
                end
              end
              RX_DUP: begin
                if (!crc_ok_r[seg]) begin
                  bad_event = 1'b1;
                  if (!nak_state) begin
                    nak_new = 1'b1;
                  end
                  nak_state = 1'b1;
                end else if (!out_seg_r[seg].nullify) begin
                  dup_event = 1'b1;
                end
              end
              RX_GAP: begin
                if (!crc_ok_r[seg] || !out_seg_r[seg].nullify) begin
                  bad_event = 1'b1;
                  if (!nak_state) begin
                    nak_new = 1'b1;
                  end
                  nak_state = 1'b1;
                end
              end
              default: begin
              end
            endcase
          end else begin
            end_bad[seg] = 1'b1;
          end
        end
      end
    end
    // Take the Ack or Nak scheduled by the filter for a TLP it discarded
    if (i_sched_ack) begin
      dup_event = 1'b1;
    end
    if (i_sched_nak) begin
      if (!nak_state) begin
        nak_new = 1'b1;
      end
      nak_state = 1'b1;
    end
    open_nxt = cur_open;
    open_class_nxt = cur_class;
    open_squash_nxt = cur_squash;
    nak_sched_nxt = nak_state;
  end

  // Rewind to the first frame that failed, which is the next one to commit
  assign commit_nxt   = commit_r + seq_t'(good_count);

  assign o_rewind     = rewind;
  assign o_rewind_seq = commit_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge) begin
      commit_r      <= '0;
      open_r        <= 1'b0;
      open_class_r  <= RX_IGNORE;
      open_squash_r <= 1'b0;
      nak_sched_r   <= 1'b0;
    end else if (!i_pl_linkup) begin
      open_r <= 1'b0;
    end else begin
      commit_r      <= commit_nxt;
      open_r        <= open_nxt;
      open_class_r  <= open_class_nxt;
      open_squash_r <= open_squash_nxt;
      nak_sched_r   <= nak_sched_nxt;
    end
  end


  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      o_seg[seg].valid = out_tlp_r[seg];
      o_seg[seg].sop = out_seg_r[seg].sop;
      o_seg[seg].dllp = 1'b0;
      o_seg[seg].eop = out_seg_r[seg].eop;
      o_seg[seg].last_dw = out_seg_r[seg].last_dw;
      o_seg[seg].nullify = out_seg_r[seg].nullify;
      o_seg[seg].data = out_seg_r[seg].data;
    end
  end

  assign o_keep = keep;
  assign o_end_bad = end_bad;

  // Ack and Nak scheduling with the AckNak latency timer
  logic        nak_pend_r;
  logic        ack_pend_r;
  logic        ack_req_r;
  logic [15:0] ack_timer_r;
  logic        bad_tlp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge) begin
      nak_pend_r  <= 1'b0;
      ack_pend_r  <= 1'b0;
      ack_req_r   <= 1'b0;
      ack_timer_r <= '0;
    end else begin
      // Clear what was sent; a Nak also acknowledges
      if (i_acknak_sent) begin
        nak_pend_r  <= 1'b0;
        ack_req_r   <= 1'b0;
        ack_pend_r  <= 1'b0;
        ack_timer_r <= '0;
      end else if (ack_pend_r && !ack_req_r) begin
        ack_timer_r <= ack_timer_r + 1'b1;
        if (ack_timer_r + 1'b1 >= i_acknak_limit) begin
          ack_req_r <= 1'b1;
        end
      end

      if (good_event) begin
        ack_pend_r <= 1'b1;
      end
      if (dup_event) begin
        ack_req_r <= 1'b1;
      end

      // A Nak not yet sent turns into an Ack once the expected frame has arrived
      if (nak_new) begin
        nak_pend_r <= 1'b1;
      end else if (good_event && !nak_sched_nxt && nak_pend_r && !i_acknak_sent) begin
        nak_pend_r <= 1'b0;
        ack_req_r  <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_tlp_r <= 1'b0;
    end else begin
      bad_tlp_r <= bad_event;
    end
  end

  // Withdraw the request in the purge cycle, because the request is only cleared after it
  assign o_acknak_req = (nak_pend_r || ack_req_r) && !i_purge;
  assign o_acknak_nak = nak_pend_r;
  assign o_acknak_seq = commit_r - 1'b1;
  assign o_ev_bad_tlp = bad_tlp_r;

  // Assertions
  a_acknak_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_purge)
                   o_acknak_req && !i_acknak_sent |=> o_acknak_req);

  a_sent_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acknak_sent |-> o_acknak_req);

  // The nullified ends found a stage earlier must match the beat they are used with
  logic [WIDTH-1:0] null_end_check;
  logic             carry_null_check;

  always_comb begin
    logic has_end;
    logic end_null;
    logic started;
    has_end = 1'b0;
    end_null = 1'b0;
    started = 1'b0;
    carry_null_check = 1'b0;
    for (int seg = WIDTH - 1; seg >= 0; seg--) begin
      if (seq_tlp[seg] && seq_seg[seg].eop) begin
        has_end  = 1'b1;
        end_null = seq_seg[seg].nullify;
      end
      null_end_check[seg] = has_end && end_null;
    end
    for (int seg = 0; seg < WIDTH; seg++) begin
      if (seq_tlp[seg] && seq_seg[seg].sop) begin
        started = 1'b1;
      end
      if (!started && seq_tlp[seg] && seq_seg[seg].eop && seq_seg[seg].nullify) begin
        carry_null_check = 1'b1;
      end
    end
  end

  a_null_end_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   null_end == null_end_check && i_carry_null == carry_null_check);

  a_offset_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(end_offset));

  // Speculative NEXT_RCV_SEQ, the base plus the last step or the committed value
  seq_t next_check;

  always_comb begin
    next_check = '0;
    for (int step = 0; step < OFFSETS; step++) begin
      next_check |= base_r[step+2] & {SEQ_BITS{step_r[step]}};
    end
    if (from_commit_r) begin
      next_check = commit_r;
    end
  end

  a_step_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(step_r));

  a_base_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !from_commit_r |-> base_r[CANDS-1] == base_r[0] + seq_t'(CANDS - 1));

  a_commit_before_speculative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (next_check - commit_r) < seq_t'(2048));

endmodule
