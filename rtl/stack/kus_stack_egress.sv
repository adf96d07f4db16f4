// Egress FIFO of one slot

module kus_stack_egress
  import kus_pkg::*;
#(
    parameter  int WIDTH   = 4,
    localparam int WORD_W  = $clog2(EG_WORDS_MAX),
    localparam int COUNT_W = $clog2(BEAT_SEGS * EG_WORDS_MAX + 1)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic     [          2:0]             i_lanes,
    input  logic                                 i_down,
    // crossbar write
    input  logic                                 i_wr_valid,
    input  beat_t                                i_wr_beat,
    output logic     [          2:0]             o_ret,
    // toward kus_dll_tx
    output seg_t     [    WIDTH-1:0]             o_tlp,
    output logic                                 o_tlp_valid,
    input  logic                                 i_tlp_ready,
    // NP headers left at DL_Down
    output logic                                 o_ur_valid,
    output tlp_hdr_t                             o_ur_hdr,
    input  logic                                 i_ur_pop,
    output logic                                 o_draining,
    output logic                                 o_idle,
    // partition of the stack's egress buffer
    output logic     [BEAT_SEGS-1:0]             o_ram_we,
    output logic     [BEAT_SEGS-1:0][WORD_W-1:0] o_ram_wr_word,
    output seg_t     [BEAT_SEGS-1:0]             o_ram_wr_seg,
    output logic     [BEAT_SEGS-1:0]             o_ram_re,
    output logic     [BEAT_SEGS-1:0][WORD_W-1:0] o_ram_rd_word,
    input  seg_t     [BEAT_SEGS-1:0]             i_ram_rd_seg
);

  localparam int LANE_W = 2;
  localparam int NUM_W = 3;
  localparam int OPEN_W = 5;
  localparam int HDR_LSB = 32;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [NUM_W-1:0] num_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Write pointer, read pointer and occupancy
  word_t                    wr_word_r;
  lane_t                    wr_bank_r;
  word_t                    wr_word_inc_r;
  word_t                    rd_word_r;
  lane_t                    rd_bank_r;
  word_t                    rd_word_inc_r;
  count_t                   count_r;
  count_t                   count_nxt;
  count_t                   count_kept;
  count_t                   avail_r;
  count_t                   avail_nxt;

  // Open frame still held back by the start rule
  logic                     open_r;
  logic                     open_nxt;
  open_t                    open_cnt_r;
  open_t                    open_cnt_nxt;
  open_t                    open_sum;
  open_t                    threshold;

  // Beat written by the crossbar
  num_t                     wr_count;
  logic                     wr_has_sop;
  logic                     wr_tail_done;
  num_t                     wr_tail;
  logic     [     LANE_W:0] wr_bank_sum;
  logic                     wr_open_r;
  logic                     wr_open_nxt;

  // RAM banks
  logic     [BEAT_SEGS-1:0] bank_we;
  word_t    [BEAT_SEGS-1:0] bank_wr_word;
  seg_t     [BEAT_SEGS-1:0] bank_wr_seg;
  logic     [BEAT_SEGS-1:0] bank_re;
  word_t    [BEAT_SEGS-1:0] bank_rd_word;
  seg_t     [BEAT_SEGS-1:0] bank_rd_seg;

  // Read issue
  num_t                     rd_norm;
  num_t                     rd_drain;
  num_t                     rd_size;
  num_t                     rd_count;
  logic                     rd_issue;
  logic     [     LANE_W:0] rd_bank_sum;

  // Output groups: the RAM output registers, and a spare behind a stalled hand-over
  num_t                     out_n_r;
  num_t                     out_n_nxt;
  lane_t                    out_base_r;
  seg_t     [    WIDTH-1:0] out_seg;
  num_t                     spare_n_r;
  num_t                     spare_n_nxt;
  seg_t     [    WIDTH-1:0] spare_seg_r;
  logic                     spare_load;
  num_t                     head_n;
  seg_t     [    WIDTH-1:0] head_seg;
  logic                     take;
  logic                     consume;

  // NP headers of the head group while the slot is down
  logic     [    WIDTH-1:0] lane_np;
  logic     [    WIDTH-1:0] lane_event;
  logic     [    WIDTH-1:0] ur_done_r;
  logic     [    WIDTH-1:0] ur_pend;
  logic     [    WIDTH-1:0] ur_pick;
  logic                     pick_np;
  logic                     pick_eop;
  logic                     pick_nullify;
  tlp_hdr_t                 pick_hdr;
  logic                     pick_to_ur;
  logic                     pick_step;
  logic                     ur_load;
  tlp_hdr_t                 ur_load_hdr;
  logic                     ur_valid_r;
  tlp_hdr_t                 ur_hdr_r;
  logic                     cand_valid_r;
  tlp_hdr_t                 cand_hdr_r;


  // Take the lane count and the partition in reset
  // The lane count changes only while the slot is held in reset, so it is loaded in reset and held
  // in operation. This keeps the port off the read sizing and the space returned. The slot's
  // partition holds a quarter of the buffer per lane.
  logic     [          2:0] lanes_r;
  word_t                    last_word_r;
  word_t                    last_word_reset;
  count_t                   capacity_r;

  assign last_word_reset = word_t'(EG_QUARTER_WORDS * int'(i_lanes) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_r     <= i_lanes;
      last_word_r <= last_word_reset;
      capacity_r  <= count_t'(BEAT_SEGS * EG_QUARTER_WORDS * int'(i_lanes));
    end
  end

  // Drain mode, held until the FIFO is empty
  logic down;
  logic down_r;
  logic sweep_r;

  // Keep draining after the slot comes back until nothing is left and no frame is half written
  assign down = i_down || sweep_r;

  // The RAM side follows the drain a cycle late, so that DL_Down reaches no RAM pin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_r    <= 1'b0;
      sweep_r   <= 1'b0;
      wr_open_r <= 1'b0;
    end else begin
      down_r <= down;
      sweep_r   <= down && (wr_open_nxt || (count_nxt != '0) || (out_n_nxt != '0) ||
                            (spare_n_nxt != '0));
      wr_open_r <= wr_open_nxt;
    end
  end

  // Step a word pointer with wrap
  // Each pointer keeps its successor in a register as well, so that the bank addresses are a
  // two-way pick of registers and no compare or increment reaches the RAM pins.
  function automatic word_t word_step(word_t word, word_t last);
    return (word == last) ? '0 : word + 1'b1;
  endfunction

  // Scan the written beat for its last frame start
  always_comb begin
    wr_count     = '0;
    wr_has_sop   = 1'b0;
    wr_tail_done = 1'b0;
    wr_tail      = '0;
    wr_open_nxt  = wr_open_r;
    for (int i = 0; i < BEAT_SEGS; i++) begin
      if (i_wr_valid && i_wr_beat[i].valid) begin
        wr_count    = wr_count + 1'b1;
        wr_open_nxt = (wr_open_nxt || i_wr_beat[i].sop) && !i_wr_beat[i].eop;
        if (i_wr_beat[i].sop) begin
          wr_has_sop   = 1'b1;
          wr_tail      = '0;
          wr_tail_done = 1'b0;
        end
        wr_tail = wr_tail + 1'b1;
        if (i_wr_beat[i].eop) begin
          wr_tail_done = 1'b1;
        end
      end
    end
  end

  // Decode the beat again in parallel form for the occupancy update
  // The valid segments form a prefix, so counts and positions are one-hot picks rather than sums,
  // which keeps adders off the path from the crossbar.
  logic [BEAT_SEGS-1:0] seg_in;
  logic [BEAT_SEGS-1:0] seg_start;
  logic [BEAT_SEGS-1:0] seg_late;
  logic [  BEAT_SEGS:0] count_hot;
  logic [BEAT_SEGS-1:0] head_hot;
  logic [  BEAT_SEGS:0] tail_at_least;
  logic                 beat_start;
  logic                 beat_tail_done;

  always_comb begin
    for (int i = 0; i < BEAT_SEGS; i++) begin
      seg_in[i]    = i_wr_valid && i_wr_beat[i].valid;
      seg_start[i] = seg_in[i] && i_wr_beat[i].sop;
    end
    beat_start = seg_start != '0;

    // Segments at or after the last start
    for (int i = 0; i < BEAT_SEGS; i++) begin
      seg_late[i] = seg_in[i];
      for (int j = i + 1; j < BEAT_SEGS; j++) begin
        if (seg_start[j]) begin
          seg_late[i] = 1'b0;
        end
      end
      head_hot[i] = seg_start[i] && seg_late[i];
    end

    beat_tail_done = 1'b0;
    for (int i = 0; i < BEAT_SEGS; i++) begin
      if (seg_late[i] && i_wr_beat[i].eop) begin
        beat_tail_done = 1'b1;
      end
    end

    count_hot[0] = !seg_in[0];
    for (int k = 1; k < BEAT_SEGS; k++) begin
      count_hot[k] = seg_in[k-1] && !seg_in[k];
    end
    count_hot[BEAT_SEGS] = seg_in[BEAT_SEGS-1];

    // The late segments are contiguous, so at least n of them means a run of n
    tail_at_least[0] = 1'b1;
    for (int n = 1; n <= BEAT_SEGS; n++) begin
      tail_at_least[n] = 1'b0;
      for (int i = 0; i + n <= BEAT_SEGS; i++) begin
        logic run;
        run = 1'b1;
        for (int j = i; j < i + n; j++) begin
          run = run && seg_late[j];
        end
        tail_at_least[n] = tail_at_least[n] || run;
      end
    end
  end

  // Hold the open frame until it is complete or 4 beats of the slot are in
  // The room left to the threshold comes from registers, so the beat only meets a pick.
  logic  open_close;
  logic  reach_new;
  logic  reach_cont;
  open_t need_cont;

  assign threshold = open_t'({lanes_r, 2'b00});
  assign open_sum  = (wr_has_sop ? '0 : open_cnt_r) + open_t'(wr_tail);
  assign need_cont = threshold - open_cnt_r;

  always_comb begin
    reach_new  = 1'b0;
    reach_cont = 1'b0;
    for (int n = 0; n <= BEAT_SEGS; n++) begin
      if (threshold == open_t'(n)) begin
        reach_new = tail_at_least[n];
      end
      if (need_cont == open_t'(n)) begin
        reach_cont = tail_at_least[n];
      end
    end
  end

  assign open_close = beat_tail_done || (beat_start ? reach_new : reach_cont);

  always_comb begin
    open_nxt     = open_r;
    open_cnt_nxt = open_cnt_r;
    if (down_r) begin
      open_nxt     = 1'b0;
      open_cnt_nxt = '0;
    end else if ((wr_count != '0) && (wr_has_sop || open_r)) begin
      if (open_close) begin
        open_nxt     = 1'b0;
        open_cnt_nxt = '0;
      end else begin
        open_nxt     = 1'b1;
        open_cnt_nxt = open_sum;
      end
    end
  end

  // Spread the written segments over the banks
  always_comb begin
    for (int b = 0; b < BEAT_SEGS; b++) begin
      lane_t offset;
      offset          = lane_t'(b) - wr_bank_r;
      bank_we[b]      = i_rst_n && (num_t'(offset) < wr_count);
      bank_wr_word[b] = (lane_t'(b) >= wr_bank_r) ? wr_word_r : wr_word_inc_r;
      bank_wr_seg[b]  = i_wr_beat[offset];
    end
  end

  assign wr_bank_sum = {1'b0, wr_bank_r} + wr_count;

  // Size the next read group, a slot's width at most
  assign rd_norm = (avail_r >= count_t'(lanes_r)) ? lanes_r : num_t'(avail_r);
  assign rd_drain = (count_r >= count_t'(WIDTH)) ? num_t'(WIDTH) : num_t'(count_r);
  assign rd_size = down_r ? rd_drain : rd_norm;

  // Read only while the spare is free, so that i_tlp_ready never reaches the RAM pins
  assign rd_issue = (spare_n_r == '0) && (rd_size != '0);
  assign rd_count = rd_issue ? rd_size : '0;

  always_comb begin
    for (int b = 0; b < BEAT_SEGS; b++) begin
      lane_t offset;
      offset          = lane_t'(b) - rd_bank_r;
      bank_re[b]      = i_rst_n && rd_issue && (num_t'(offset) < rd_size);
      bank_rd_word[b] = (lane_t'(b) >= rd_bank_r) ? rd_word_r : rd_word_inc_r;
    end
  end

  assign rd_bank_sum   = {1'b0, rd_bank_r} + rd_size;

  assign o_ram_we      = bank_we;
  assign o_ram_wr_word = bank_wr_word;
  assign o_ram_wr_seg  = bank_wr_seg;
  assign o_ram_re      = bank_re;
  assign o_ram_rd_word = bank_rd_word;
  assign bank_rd_seg   = i_ram_rd_seg;

  // Update pointers and occupancy
  assign count_kept    = count_r + count_t'(wr_count);
  assign count_nxt     = count_kept - count_t'(rd_count);

  // Count what a read may take from the count before the beat, so that the write scan only
  // selects a sum. A frame still held keeps its share back, a frame that starts held keeps back
  // everything from its start, and otherwise the whole beat counts.
  logic                 hold_kept;
  logic                 hold_new;
  count_t               count_base;
  count_t               avail_kept;
  count_t [BEAT_SEGS:0] count_plus;

  assign hold_kept  = !down_r && open_r && !beat_start && open_nxt;
  assign hold_new   = !down_r && beat_start && open_nxt;
  assign count_base = count_r - count_t'(rd_count);
  assign avail_kept = avail_r - count_t'(rd_count);

  always_comb begin
    for (int k = 0; k <= BEAT_SEGS; k++) begin
      count_plus[k] = count_base + count_t'(k);
    end
  end

  always_comb begin
    logic [BEAT_SEGS:0] pick;
    pick = hold_new ? {1'b0, head_hot} : count_hot;
    avail_nxt = '0;
    for (int k = 0; k <= BEAT_SEGS; k++) begin
      avail_nxt = avail_nxt | (count_plus[k] & {COUNT_W{pick[k]}});
    end
    if (hold_kept) begin
      avail_nxt = avail_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_word_r     <= '0;
      wr_word_inc_r <= word_step('0, last_word_reset);
      wr_bank_r     <= '0;
      rd_word_r     <= '0;
      rd_word_inc_r <= word_step('0, last_word_reset);
      rd_bank_r     <= '0;
      count_r       <= '0;
      avail_r       <= '0;
      open_r        <= 1'b0;
      open_cnt_r    <= '0;
    end else begin
      wr_bank_r  <= wr_bank_sum[LANE_W-1:0];
      count_r    <= count_nxt;
      avail_r    <= avail_nxt;
      open_r     <= open_nxt;
      open_cnt_r <= open_cnt_nxt;
      if (wr_bank_sum[LANE_W]) begin
        wr_word_r     <= wr_word_inc_r;
        wr_word_inc_r <= word_step(wr_word_inc_r, last_word_r);
      end
      if (rd_issue) begin
        rd_bank_r <= rd_bank_sum[LANE_W-1:0];
      end
      if (rd_issue && rd_bank_sum[LANE_W]) begin
        rd_word_r     <= rd_word_inc_r;
        rd_word_inc_r <= word_step(rd_word_inc_r, last_word_r);
      end
    end
  end

  // Rotate the bank outputs into lane order
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      out_seg[i] = bank_rd_seg[lane_t'(i)+out_base_r];
    end
  end

  // Hand over the spare first, then the RAM output
  assign head_n = (spare_n_r != '0) ? spare_n_r : out_n_r;
  assign head_seg = (spare_n_r != '0) ? spare_seg_r : out_seg;

  assign o_tlp_valid = !down && (head_n != '0);
  assign take = o_tlp_valid && i_tlp_ready;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      o_tlp[i]       = head_seg[i];
      o_tlp[i].valid = (num_t'(i) < head_n);
    end
  end

  // Find the NP starts and the frame ends of the head group
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      lane_np[i] = (num_t'(i) < head_n) && head_seg[i].sop && !head_seg[i].dllp &&
          (tlp_class(head_seg[i].data[HDR_LSB+:$bits(tlp_hdr_t)]) == CLS_NP);
      lane_event[i] = lane_np[i] || ((num_t'(i) < head_n) && head_seg[i].eop);
    end
  end

  // Take one start or end per cycle, in lane order, while the slot is down
  assign ur_pend = down ? (lane_event & ~ur_done_r) : '0;

  always_comb begin
    ur_pick = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (ur_pend[i]) begin
        ur_pick    = '0;
        ur_pick[i] = 1'b1;
      end
    end
  end

  always_comb begin
    pick_np      = 1'b0;
    pick_eop     = 1'b0;
    pick_nullify = 1'b0;
    pick_hdr     = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (ur_pick[i]) begin
        pick_np      = lane_np[i];
        pick_eop     = head_seg[i].eop;
        pick_nullify = head_seg[i].nullify;
        pick_hdr     = head_seg[i].data[HDR_LSB+:$bits(tlp_hdr_t)];
      end
    end
  end

  // An NP request is reported at its end, and not at all when the crossbar nullified it.
  assign pick_to_ur = pick_eop && !pick_nullify && (pick_np || cand_valid_r);
  assign pick_step = (ur_pend != '0) && (!pick_to_ur || !ur_valid_r || i_ur_pop);
  assign ur_load = pick_step && pick_to_ur;
  assign ur_load_hdr = pick_np ? pick_hdr : cand_hdr_r;

  // Retire the head group when kus_dll_tx takes it or the drain is done with it
  assign consume = take || (down && (head_n != '0) && ((ur_pend & ~(pick_step ? ur_pick : '0)) == '0));

  // Park a stalled RAM output in the spare when a new read lands behind it
  assign spare_load = (spare_n_r == '0) && (out_n_r != '0) && !consume && rd_issue;
  assign spare_n_nxt = spare_load ? out_n_r : (((spare_n_r != '0) && consume) ? '0 : spare_n_r);
  assign out_n_nxt = rd_issue ? rd_size : (((spare_n_r == '0) && consume) ? '0 : out_n_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_n_r      <= '0;
      out_base_r   <= '0;
      spare_n_r    <= '0;
      ur_done_r    <= '0;
      ur_valid_r   <= 1'b0;
      cand_valid_r <= 1'b0;
    end else begin
      out_n_r   <= out_n_nxt;
      spare_n_r <= spare_n_nxt;
      if (rd_issue) begin
        out_base_r <= rd_bank_r;
      end
      if (consume) begin
        ur_done_r <= '0;
      end else if (pick_step) begin
        ur_done_r <= ur_done_r | ur_pick;
      end
      if (pick_step) begin
        cand_valid_r <= pick_np && !pick_eop;
      end
      if (ur_load) begin
        ur_valid_r <= 1'b1;
      end else if (i_ur_pop) begin
        ur_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Load the spare whenever it is empty, since its count alone says whether it holds a group.
    // This keeps the drain and the ready input off the enable of the wide register.
    if (spare_n_r == '0) begin
      spare_seg_r <= out_seg;
    end
    if (ur_load) begin
      ur_hdr_r <= ur_load_hdr;
    end
    if (pick_step && pick_np) begin
      cand_hdr_r <= pick_hdr;
    end
  end

  assign o_ur_valid = ur_valid_r;
  assign o_ur_hdr   = ur_hdr_r;
  // Space returns in the cycle its segments are read, so that the crossbar sees it a cycle sooner
  assign o_ret      = rd_count;
  assign o_draining = sweep_r || down_r;
  assign o_idle     = (count_r == '0) && (out_n_r == '0) && (spare_n_r == '0) && !ur_valid_r;

  // Track a frame in progress toward kus_dll_tx
  logic in_frame_r;
  logic in_frame_nxt;

  always_comb begin
    in_frame_nxt = in_frame_r;
    if (down) begin
      in_frame_nxt = 1'b0;
    end else if (take) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (o_tlp[i].valid && o_tlp[i].sop) begin
          in_frame_nxt = 1'b1;
        end
        if (o_tlp[i].valid && o_tlp[i].eop) begin
          in_frame_nxt = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else begin
      in_frame_r <= in_frame_nxt;
    end
  end

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r + count_t'(wr_count)) <= capacity_r);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_issue |-> (count_t'(rd_count) <= (down_r ? count_r : avail_r)));

  logic tail_matches;

  always_comb begin
    tail_matches = 1'b1;
    for (int n = 1; n <= BEAT_SEGS; n++) begin
      if (tail_at_least[n] != (wr_tail >= num_t'(n))) begin
        tail_matches = 1'b0;
      end
    end
  end

  a_parallel_decode_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_start == wr_has_sop && beat_tail_done == wr_tail_done && $onehot(
      count_hot
  ) && count_hot[wr_count] && tail_matches);

  a_open_below_threshold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_cnt_r < threshold);

  a_avail_is_count_less_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      avail_r == count_r - (open_r ? count_t'(open_cnt_r) : '0));

  a_avail_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= count_r);

  a_word_successors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_word_inc_r == word_step(wr_word_r, last_word_r)) &&
      (rd_word_inc_r == word_step(rd_word_r, last_word_r)));

  a_group_in_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tlp_valid |-> (head_n <= i_lanes) && (i_lanes <= num_t'(WIDTH)));

  a_spare_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spare_n_r != '0) |-> (out_n_r != '0));

  a_no_underrun_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_frame_r && !down && i_tlp_ready |-> o_tlp_valid);

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tlp_valid && !i_tlp_ready && !i_down |=> $stable(
      head_n
  ) && $stable(
      o_tlp
  ));

  a_np_start_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_step && pick_np |-> !cand_valid_r);

  a_no_candidate_when_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !down |-> !cand_valid_r);

  a_ur_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ur_valid && !i_ur_pop |=> o_ur_valid && $stable(
      o_ur_hdr
  ));

  a_ur_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ur_pop |-> o_ur_valid);

  a_write_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> (i_wr_beat[0].valid &&
                      (i_wr_beat[1].valid -> i_wr_beat[0].valid) &&
                      (i_wr_beat[2].valid -> i_wr_beat[1].valid) &&
                      (i_wr_beat[3].valid -> i_wr_beat[2].valid)));

  a_lanes_only_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_lanes));

  a_partition_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(last_word_r) < EG_WORDS_MAX && capacity_r >= count_t'(MAX_FRAME_SEGS));

  a_lanes_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lanes == 3'd1) || (i_lanes == 3'd2) || (i_lanes == 3'd4));

endmodule
