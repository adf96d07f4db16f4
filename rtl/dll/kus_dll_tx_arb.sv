// Beat arbiter of the data link transmitter

module kus_dll_tx_arb
  import kus_pkg::seg_t;
  import kus_pkg::seq_t;
  import kus_pkg::segs_t;
  import kus_pkg::dllp_t;
  import kus_pkg::MAX_FRAME_SEGS;
  import kus_pkg::SEG_BITS;
  import kus_crc_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int RB_BANK_WORDS = 256,
    parameter int PTR_W = 11,
    localparam int CNT_W = $clog2(WIDTH + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic  [      2:0]            i_lanes,
    input  logic                         i_advance,
    input  logic                         i_tlp_enable,
    input  logic                         i_purge,
    input  logic                         i_purge_drain,
    input  seg_t  [WIDTH-1:0]            i_tlp,
    input  logic                         i_tlp_valid,
    output logic                         o_tlp_ready,
    input  logic                         i_acknak_req,
    input  logic                         i_acknak_nak,
    input  seq_t                         i_acknak_seq,
    input  logic                         i_fc_req,
    input  logic                         i_fc_urgent,
    input  dllp_t                        i_fc_dllp,
    input  logic                         i_pm_req,
    input  dllp_t                        i_pm_dllp,
    input  logic                         i_rpl_head_valid,
    input  seg_t  [WIDTH-1:0]            i_rpl_head,
    output logic                         o_rpl_pop,
    input  logic                         i_replay_req,
    input  logic                         i_replay_active,
    input  logic                         i_replay_take,
    input  seq_t                         i_ackd,
    input  logic  [PTR_W-1:0]            i_tail,
    output logic                         o_take_acknak,
    output logic                         o_take_fc,
    output logic                         o_take_pm,
    output logic                         o_any_put,
    output seg_t  [WIDTH-1:0]            o_beat,
    output logic  [WIDTH-1:0][SEG_BITS-1:0] o_view_data,
    output logic  [WIDTH-1:0]            o_put_view,
    output logic  [WIDTH-1:0][CNT_W-1:0] o_put_slot,
    output dllp_t [WIDTH-1:0]            o_dllp,
    output logic  [WIDTH-1:0]            o_beat_new,
    output logic  [WIDTH-1:0]            o_beat_write,
    output logic  [WIDTH-1:0][PTR_W-1:0] o_beat_pos,
    output seq_t  [WIDTH-1:0]            o_beat_seq,
    output logic  [WIDTH-1:0]            o_beat_index,
    output logic                         o_any_new,
    output seq_t                         o_nts,
    output logic  [PTR_W-1:0]            o_wp,
    output seq_t                         o_outstanding,
    output logic                         o_cont,
    output logic                         o_cont_replay
);

  // What fills one output segment
  typedef enum logic [2:0] {
    PUT_NONE = 3'd0,
    PUT_VIEW = 3'd1,
    PUT_ACKNAK = 3'd2,
    PUT_FC = 3'd3,
    PUT_PM = 3'd4
  } put_e;

  logic advance;
  assign advance = i_advance;

  // Sequence and buffer pointers
  seq_t              nts_r;
  logic  [PTR_W-1:0] wp_r;
  logic  [PTR_W-1:0] frame_start_r;
  logic              open_r;
  segs_t             open_segs_r;

  // Arbiter state
  logic              cont_r;
  logic              cont_replay_r;
  logic              drain_r;
  logic  [CNT_W-1:0] new_off_r;
  logic  [CNT_W-1:0] rpl_off_r;

  // Take the lane count in reset
  // The lane count changes only while the slot is held in reset, so it is loaded in reset and held
  // in operation. This keeps the port off the arbitration paths.
  logic  [      2:0] lanes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_r <= i_lanes;
    end
  end

  // Buffer capacity of the active lanes
  // The space reserved for the open frame is its start plus its length, summed here from registers
  // rather than at the take, to keep the length decode and the add off the input path.
  logic [PTR_W-1:0] committed;
  logic [PTR_W-1:0] capacity;
  logic [PTR_W-1:0] free_space;
  logic             start_ok;
  logic             start_many;
  seq_t             outstanding;

  assign committed = open_r ? frame_start_r + PTR_W'(open_segs_r) : wp_r;
  assign capacity = PTR_W'(RB_BANK_WORDS) * PTR_W'(lanes_r);
  assign free_space = capacity - (committed - i_tail);
  assign outstanding = nts_r - 1'b1 - i_ackd;
  // Start frames only while the largest frame still fits; start one per beat when space is short
  assign start_many = free_space >= PTR_W'(MAX_FRAME_SEGS) * PTR_W'(lanes_r);
  assign start_ok = (free_space >= PTR_W'(MAX_FRAME_SEGS)) &&
                    (outstanding < seq_t'(2048 - 2 * WIDTH));

  // Shift a source beat past the segments already taken
  function automatic seg_t [WIDTH-1:0] view_of(seg_t [WIDTH-1:0] source, logic [CNT_W-1:0] off);
    seg_t [WIDTH-1:0] view;
    view = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int src = 0; src < WIDTH; src++) begin
        if (src == slot + int'(off)) begin
          view[slot] = source[src];
        end
      end
    end
    return view;
  endfunction

  function automatic logic [CNT_W-1:0] count_of(seg_t [WIDTH-1:0] source);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (source[slot].valid) begin
        count = CNT_W'(slot + 1);
      end
    end
    return count;
  endfunction

  // Largest take from a view that starts at first and ends at a frame boundary
  function automatic logic [CNT_W-1:0] take_of(seg_t [WIDTH-1:0] view, logic [CNT_W-1:0] first,
                                               logic [CNT_W-1:0] room, logic one_frame);
    logic [CNT_W-1:0] take;
    logic [CNT_W-1:0] count;
    logic             ended;
    count = count_of(view);
    take  = '0;
    ended = 1'b0;
    for (int stop = 1; stop <= WIDTH; stop++) begin
      if (stop > int'(first) && stop <= int'(count) && stop - int'(first) <= int'(room) &&
          (view[stop-1].eop || stop == int'(count)) && !(one_frame && ended)) begin
        take = CNT_W'(stop - int'(first));
      end
      if (stop > int'(first) && stop <= int'(count) && view[stop-1].eop) begin
        ended = 1'b1;
      end
    end
    return take;
  endfunction

  // Rest of the frame in progress at the front of a view
  function automatic logic [CNT_W-1:0] rest_of(seg_t [WIDTH-1:0] view);
    logic [CNT_W-1:0] rest;
    logic             found;
    rest  = count_of(view);
    found = 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (!found && view[slot].valid && view[slot].eop) begin
        rest  = CNT_W'(slot + 1);
        found = 1'b1;
      end
    end
    return rest;
  endfunction

  // The segment before stop is not the end of its frame
  function automatic logic open_at(seg_t [WIDTH-1:0] view, logic [CNT_W-1:0] stop);
    logic open;
    open = 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (slot + 1 == int'(stop)) begin
        open = !view[slot].eop;
      end
    end
    return open;
  endfunction

  function automatic seg_t pick(seg_t [WIDTH-1:0] view, logic [CNT_W-1:0] index);
    seg_t seg;
    seg = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (slot == int'(index)) begin
        seg = view[slot];
      end
    end
    return seg;
  endfunction


  // Arbitrate one beat
  seg_t [WIDTH-1:0] new_view;
  seg_t [WIDTH-1:0] rpl_view;
  logic [CNT_W-1:0] new_count;
  logic [CNT_W-1:0] rpl_count;

  assign new_view  = view_of(i_tlp, new_off_r);
  assign rpl_view  = view_of(i_rpl_head, rpl_off_r);
  assign new_count = count_of(i_tlp) - new_off_r;
  assign rpl_count = count_of(i_rpl_head) - rpl_off_r;

  put_e [WIDTH-1:0]            put;
  logic [WIDTH-1:0][CNT_W-1:0] put_slot;
  logic                        use_replay;
  logic [CNT_W-1:0]            src_take;
  logic [CNT_W-1:0]            drain_take;
  logic                        drain_done;
  logic                        take_acknak;
  logic                        take_fc;
  logic                        take_pm;
  logic                        drain_now;
  logic                        new_ok;

  assign drain_now = drain_r;
  assign new_ok = i_tlp_enable && !i_replay_req && !i_replay_active && !drain_now && start_ok;

  always_comb begin
    seg_t [WIDTH-1:0] view;
    logic             avail;
    logic [CNT_W-1:0] pos;
    logic [CNT_W-1:0] first;
    logic [CNT_W-1:0] take;
    logic             done;
    logic [CNT_W-1:0] lanes;

    lanes = lanes_r[CNT_W-1:0];
    put = '{default: PUT_NONE};
    put_slot = '0;
    take_acknak = 1'b0;
    take_fc = 1'b0;
    take_pm = 1'b0;
    drain_take = '0;
    drain_done = 1'b0;
    pos = '0;
    first = '0;
    take = '0;

    // The beat of a purge cycle is dropped behind the arbiter, and its DLLPs are not reported sent,
    // so the late purge stays out of the arbitration
    done = 1'b0;

    use_replay = cont_r ? cont_replay_r : i_replay_active;
    view = use_replay ? rpl_view : new_view;
    avail = use_replay ? i_rpl_head_valid : i_tlp_valid;

    if (cont_r && !done) begin
      // Finish the frame in progress
      if (avail) begin
        first = rest_of(view);
        for (int slot = 0; slot < WIDTH; slot++) begin
          if (slot < int'(first)) begin
            put[slot] = PUT_VIEW;
            put_slot[slot] = CNT_W'(slot);
          end
        end
        pos = first;
        if (open_at(view, first)) begin
          done = 1'b1;
        end
      end else begin
        done = 1'b1;
      end
    end

    // Nak or Ack, then an urgent UpdateFC
    if (!done && i_acknak_req && pos < lanes) begin
      put[pos] = PUT_ACKNAK;
      take_acknak = 1'b1;
      pos = pos + 1'b1;
    end
    if (!done && i_fc_req && i_fc_urgent && pos < lanes) begin
      put[pos] = PUT_FC;
      take_fc = 1'b1;
      pos = pos + 1'b1;
    end

    // Replayed frames, none after a rollover has stopped the replay
    if (!done && use_replay && i_replay_take && avail) begin
      take = take_of(view, first, lanes - pos, 1'b0);
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (slot >= int'(pos) && slot < int'(pos) + int'(take)) begin
          put[slot] = PUT_VIEW;
          put_slot[slot] = CNT_W'(slot - int'(pos) + int'(first));
        end
      end
      if (take != '0 && open_at(view, first + take)) begin
        done = 1'b1;
      end
      pos   = pos + take;
      first = first + take;
    end

    // Other FC DLLPs
    if (!done && i_fc_req && !i_fc_urgent && pos < lanes) begin
      put[pos] = PUT_FC;
      take_fc = 1'b1;
      pos = pos + 1'b1;
    end

    // New frames
    if (!done && !use_replay && new_ok && avail) begin
      take = take_of(view, first, lanes - pos, !start_many);
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (slot >= int'(pos) && slot < int'(pos) + int'(take)) begin
          put[slot] = PUT_VIEW;
          put_slot[slot] = CNT_W'(slot - int'(pos) + int'(first));
        end
      end
      if (take != '0 && open_at(view, first + take)) begin
        done = 1'b1;
      end
      pos   = pos + take;
      first = first + take;
    end

    // PM and other DLLPs
    if (!done && i_pm_req && pos < lanes) begin
      put[pos] = PUT_PM;
      take_pm  = 1'b1;
    end

    src_take = first;

    // Drop the rest of an input frame cut by a purge in whole beats, since the source sees only
    // whole beats taken. A frame that starts in a dropped beat is dropped to its end as well.
    // A beat that opens with a frame start holds no rest, because a source that drained the rest
    // itself while the link was down offers the next frame first, and that frame is kept.
    if (drain_now && i_tlp_valid) begin
      if (new_view[0].sop) begin
        drain_done = 1'b1;
      end else begin
        drain_take = new_count;
        drain_done = !open_at(new_view, new_count);
      end
    end
  end

  // Build the beat
  // Stage B places the segment data from the registered view and DLLP words, so that the late
  // placement here drives only the markers and the numbering and not the wide data multiplexers.
  seg_t  [WIDTH-1:0] beat;
  logic  [WIDTH-1:0] beat_new;
  seg_t  [WIDTH-1:0] view_taken;
  logic  [WIDTH-1:0] put_view;
  dllp_t [WIDTH-1:0] dllp_word;

  assign view_taken = use_replay ? rpl_view : new_view;

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      put_view[slot] = put[slot] == PUT_VIEW;
      case (put[slot])
        PUT_ACKNAK: dllp_word[slot] = dllp_acknak(i_acknak_nak, i_acknak_seq);
        PUT_FC: dllp_word[slot] = i_fc_dllp;
        PUT_PM: dllp_word[slot] = i_pm_dllp;
        default: dllp_word[slot] = '0;
      endcase
    end
  end

  always_comb begin
    seg_t [WIDTH-1:0] view;
    view = view_taken;
    beat = '0;
    beat_new = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      case (put[slot])
        PUT_VIEW: begin
          beat[slot] = pick(view, put_slot[slot]);
          beat_new[slot] = !use_replay;
        end
        PUT_ACKNAK: begin
          beat[slot].data[31:0] = dllp_acknak(i_acknak_nak, i_acknak_seq);
        end
        PUT_FC: begin
          beat[slot].data[31:0] = i_fc_dllp;
        end
        PUT_PM: begin
          beat[slot].data[31:0] = i_pm_dllp;
        end
        default: begin
        end
      endcase
      if (put[slot] == PUT_ACKNAK || put[slot] == PUT_FC || put[slot] == PUT_PM) begin
        beat[slot].valid = 1'b1;
        beat[slot].sop = 1'b1;
        beat[slot].dllp = 1'b1;
        beat[slot].eop = 1'b1;
        beat[slot].last_dw = 3'd1;
      end
    end
  end

  // Number the segments of the new view ahead of the arbitration, for every possible take
  logic  [WIDTH-1:0]            view_null;
  logic  [WIDTH-1:0]            view_write;
  logic  [WIDTH-1:0]            view_index;
  logic  [WIDTH-1:0][PTR_W-1:0] view_pos;
  seq_t  [WIDTH-1:0]            view_seq;
  seq_t  [  WIDTH:0]            nts_after;
  logic  [  WIDTH:0][PTR_W-1:0] wp_after;
  logic  [  WIDTH:0][PTR_W-1:0] start_after;
  logic  [  WIDTH:0]            open_after;
  segs_t [  WIDTH:0]            segs_after;

  // Step the pointers by every possible count ahead of the input
  seq_t  [WIDTH+1:0]            nts_step;
  logic  [  WIDTH:0][PTR_W-1:0] wp_step;
  logic  [  WIDTH:0][PTR_W-1:0] start_step;

  always_comb begin
    for (int count = 0; count <= WIDTH + 1; count++) begin
      nts_step[count] = nts_r + seq_t'(count) - 1'b1;
    end
    for (int count = 0; count <= WIDTH; count++) begin
      wp_step[count]    = wp_r + PTR_W'(count);
      start_step[count] = frame_start_r + PTR_W'(count);
    end
  end

  always_comb begin
    logic has_end;
    logic end_null;
    has_end  = 1'b0;
    end_null = 1'b0;
    for (int slot = WIDTH - 1; slot >= 0; slot--) begin
      if (new_view[slot].valid && new_view[slot].eop) begin
        has_end  = 1'b1;
        end_null = new_view[slot].nullify;
      end
      view_null[slot] = new_view[slot].valid && has_end && end_null;
    end
  end

  always_comb begin
    logic              carry_null;
    logic              started;
    logic  [CNT_W-1:0] count_pos;
    logic  [  CNT_W:0] seq_index;
    logic              open_any;
    logic  [PTR_W-1:0] open_pos;
    segs_t             open_segs;

    // A frame in progress that ends nullified gives back its number and space
    carry_null = 1'b0;
    started = 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (new_view[slot].valid && new_view[slot].sop) begin
        started = 1'b1;
      end
      if (new_view[slot].valid && !started && new_view[slot].eop && new_view[slot].nullify) begin
        carry_null = 1'b1;
      end
    end

    count_pos = '0;
    // A nullified carry gives its number to the first new frame, which is nts_r - 1
    seq_index = carry_null ? '0 : (CNT_W + 1)'(1);
    open_any = cont_r && !cont_replay_r;
    open_pos = frame_start_r;
    open_segs = open_segs_r;
    view_write = '0;
    view_index = '0;
    view_pos = '0;
    view_seq = '0;
    nts_after[0] = nts_r;
    wp_after[0] = wp_r;
    start_after[0] = frame_start_r;
    open_after[0] = open_r;
    segs_after[0] = open_segs_r;

    for (int slot = 0; slot < WIDTH; slot++) begin
      if (new_view[slot].valid) begin
        view_write[slot] = !view_null[slot];
        view_pos[slot]   = carry_null ? start_step[count_pos] : wp_step[count_pos];
        if (new_view[slot].sop) begin
          view_seq[slot] = nts_step[seq_index];
          view_index[slot] = !view_null[slot];
          open_any = 1'b1;
          open_pos = carry_null ? start_step[count_pos] : wp_step[count_pos];
          open_segs = frame_segs(new_view[slot].data[23:16]);
          if (!view_null[slot]) begin
            seq_index = seq_index + 1'b1;
          end
        end
        if (!view_null[slot]) begin
          count_pos = count_pos + 1'b1;
        end
        if (new_view[slot].eop) begin
          open_any = 1'b0;
        end
      end
      nts_after[slot+1] = nts_step[seq_index];
      wp_after[slot+1] = carry_null ? start_step[count_pos] : wp_step[count_pos];
      start_after[slot+1] = open_pos;
      open_after[slot+1] = open_any;
      segs_after[slot+1] = open_segs;
    end
  end

  // Pick the numbers of the segments taken
  logic  [WIDTH-1:0]            beat_write;
  logic  [WIDTH-1:0][PTR_W-1:0] beat_pos;
  seq_t  [WIDTH-1:0]            beat_seq;
  logic  [WIDTH-1:0]            beat_index;
  logic  [CNT_W-1:0]            new_take;
  logic                         any_new;
  seq_t                         nts_nxt;
  logic  [PTR_W-1:0]            wp_nxt;
  logic  [PTR_W-1:0]            frame_start_nxt;
  logic                         open_nxt;
  segs_t                        open_segs_nxt;

  assign new_take = use_replay ? '0 : src_take;
  assign any_new  = new_take != '0;

  always_comb begin
    beat_write = '0;
    beat_pos   = '0;
    beat_seq   = '0;
    beat_index = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int src = 0; src < WIDTH; src++) begin
        if (beat_new[slot] && put_slot[slot] == CNT_W'(src)) begin
          beat_write[slot] = view_write[src];
          beat_pos[slot]   = view_pos[src];
          beat_seq[slot]   = view_seq[src];
          beat_index[slot] = view_index[src];
        end
      end
    end
    nts_nxt = nts_r;
    wp_nxt = wp_r;
    frame_start_nxt = frame_start_r;
    open_nxt = open_r;
    open_segs_nxt = open_segs_r;
    for (int take = 1; take <= WIDTH; take++) begin
      if (new_take == CNT_W'(take)) begin
        nts_nxt = nts_after[take];
        wp_nxt = wp_after[take];
        frame_start_nxt = start_after[take];
        open_nxt = open_after[take];
        open_segs_nxt = segs_after[take];
      end
    end
  end

  // Track the frame open on the output
  logic cont_nxt;
  logic cont_replay_nxt;

  always_comb begin
    cont_nxt = cont_r;
    cont_replay_nxt = cont_replay_r;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (put[slot] == PUT_VIEW) begin
        if (beat[slot].sop) begin
          cont_replay_nxt = use_replay;
        end
        cont_nxt = !beat[slot].eop;
      end
    end
  end

  // Update the arbiter state
  logic new_pop;
  logic [CNT_W-1:0] new_taken;

  assign new_taken = use_replay ? drain_take : src_take | drain_take;
  assign new_pop = i_tlp_valid && (new_taken == new_count) && (new_taken != '0 || new_count == '0);
  assign o_rpl_pop = advance && use_replay && i_rpl_head_valid &&
                   (src_take == rpl_count) && !i_purge;
  assign o_tlp_ready = advance && new_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cont_r        <= 1'b0;
      cont_replay_r <= 1'b0;
      drain_r       <= 1'b0;
      new_off_r     <= '0;
      rpl_off_r     <= '0;
    end else if (advance) begin
      cont_r <= cont_nxt && !i_purge;
      cont_replay_r <= cont_replay_nxt;
      drain_r <= i_purge ? i_purge_drain : drain_now && !drain_done;
      new_off_r <= (new_pop || i_purge) ? '0 : (i_tlp_valid ? new_off_r + new_taken : new_off_r);
      if (i_purge || o_rpl_pop || !i_replay_active) begin
        rpl_off_r <= '0;
      end else if (use_replay && i_rpl_head_valid) begin
        rpl_off_r <= rpl_off_r + src_take;
      end
    end else if (i_purge) begin
      cont_r    <= 1'b0;
      drain_r   <= i_purge_drain;
      new_off_r <= '0;
      rpl_off_r <= '0;
    end else if (!i_replay_active) begin
      rpl_off_r <= '0;
    end
  end

  // Sequence and buffer pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge) begin
      nts_r         <= '0;
      wp_r          <= '0;
      frame_start_r <= '0;
      open_r        <= 1'b0;
      open_segs_r   <= '0;
    end else if (advance && any_new) begin
      nts_r         <= nts_nxt;
      wp_r          <= wp_nxt;
      frame_start_r <= frame_start_nxt;
      open_r        <= open_nxt;
      open_segs_r   <= open_segs_nxt;
    end
  end


  assign o_take_acknak = take_acknak;
  assign o_take_fc = take_fc;
  assign o_take_pm = take_pm;
  assign o_any_put = |put;
  assign o_beat = beat;
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      o_view_data[slot] = view_taken[slot].data;
    end
  end
  assign o_put_view = put_view;
  assign o_put_slot = put_slot;
  assign o_dllp = dllp_word;
  assign o_beat_new = beat_new;
  assign o_beat_write = beat_write;
  assign o_beat_pos = beat_pos;
  assign o_beat_seq = beat_seq;
  assign o_beat_index = beat_index;
  assign o_any_new = any_new;
  assign o_nts = nts_r;
  assign o_wp = wp_r;
  assign o_outstanding = outstanding;
  assign o_cont = cont_r;
  assign o_cont_replay = cont_replay_r;

  // Assertions
  a_outstanding_below_2048 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding < seq_t'(2048));

  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (committed - i_tail) <= capacity);

  a_written_within_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wp_r - i_tail) <= (committed - i_tail));

  a_input_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_purge)
                   advance && cont_r && !cont_replay_r |-> i_tlp_valid);

  a_open_frame_is_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r == (cont_r && !cont_replay_r));

  a_lanes_only_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_lanes));

  a_no_new_during_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_active |-> !any_new);

endmodule
