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
  logic  [PTR_W-1:0] committed_r;
  logic              open_r;
  segs_t             open_segs_r;

  // Arbiter state
  // The offsets into the heads are one-hot, so that the views are a single level of selects.
  logic              cont_r;
  logic              cont_replay_r;
  logic              drain_r;
  logic  [WIDTH-1:0] new_at_r;
  logic  [WIDTH-1:0] rpl_at_r;

  // Take the lane count in reset
  // The lane count changes only while the slot is held in reset, so it is loaded in reset and held
  // in operation. This keeps the port off the arbitration paths.
  logic  [      2:0] lanes_r;

  // Lane masks of the placement, also loaded in reset
  // fit_r[ahead][seg] is set when a take that ends at view segment seg fits in the beat behind
  // ahead DLLPs, and room_r[pos] when output position pos lies in the active lanes.
  logic  [4:0][WIDTH-1:0] fit_r;
  logic  [WIDTH:0]        room_r;

  // Buffer use allowed at a frame start, one frame or a frame per lane
  logic  [PTR_W-1:0]      one_limit_r;
  logic  [PTR_W-1:0]      many_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_r <= i_lanes;
      for (int pos = 0; pos <= WIDTH; pos++) begin
        room_r[pos] <= pos < int'(i_lanes);
      end
      for (int ahead = 0; ahead < 5; ahead++) begin
        for (int seg = 0; seg < WIDTH; seg++) begin
          fit_r[ahead][seg] <= seg + 1 + ahead <= int'(i_lanes);
        end
      end
      one_limit_r  <= PTR_W'(RB_BANK_WORDS) * PTR_W'(i_lanes) - PTR_W'(MAX_FRAME_SEGS);
      many_limit_r <= PTR_W'(RB_BANK_WORDS - MAX_FRAME_SEGS) * PTR_W'(i_lanes);
    end
  end

  // Buffer space of the active lanes
  // The space reserved for the open frame is kept in committed_r, which is summed for every take
  // ahead of the arbitration. The checks compare the use against the limits by the sign of the
  // difference, which holds because the use never exceeds the capacity and the capacity is at
  // most half the pointer range.
  logic [PTR_W-1:0] capacity;
  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] one_left;
  logic [PTR_W-1:0] many_left;
  logic             start_ok;
  logic             start_many;
  seq_t             outstanding;

  assign capacity = PTR_W'(RB_BANK_WORDS) * PTR_W'(lanes_r);
  assign used = committed_r - i_tail;
  assign one_left = one_limit_r + i_tail - committed_r;
  assign many_left = many_limit_r + i_tail - committed_r;
  assign outstanding = nts_r - 1'b1 - i_ackd;
  // Start frames only while the largest frame still fits; start one per beat when space is short
  assign start_many = !many_left[PTR_W-1];
  assign start_ok = !one_left[PTR_W-1] && (outstanding < seq_t'(2048 - 2 * WIDTH));

  // Keep the markers and the length field of a segment
  function automatic seg_t [WIDTH-1:0] marks_of(seg_t [WIDTH-1:0] source);
    seg_t [WIDTH-1:0] marks;
    for (int slot = 0; slot < WIDTH; slot++) begin
      marks[slot] = source[slot];
      marks[slot].data = '0;
      marks[slot].data[23:16] = source[slot].data[23:16];
    end
    return marks;
  endfunction

  // Shift a source beat past the segments already taken
  function automatic seg_t [WIDTH-1:0] view_of(seg_t [WIDTH-1:0] source, logic [WIDTH-1:0] at);
    seg_t [WIDTH-1:0] view;
    view = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int src = slot; src < WIDTH; src++) begin
        if (at[src-slot]) begin
          view[slot] = view[slot] | source[src];
        end
      end
    end
    return view;
  endfunction

  // Move a one-hot offset past the segments taken
  function automatic logic [WIDTH-1:0] skip(logic [WIDTH-1:0] at, logic [WIDTH:0] taken);
    logic [WIDTH-1:0] next;
    next = '0;
    for (int pos = 0; pos < WIDTH; pos++) begin
      for (int count = 0; count <= pos; count++) begin
        next[pos] = next[pos] || (at[pos-count] && taken[count]);
      end
    end
    return next;
  endfunction

  // Placement of one beat from one source
  typedef struct packed {
    logic [WIDTH-1:0][WIDTH-1:0] sel;
    logic [WIDTH-1:0]            put_view;
    logic [WIDTH-1:0]            put_acknak;
    logic [WIDTH-1:0]            put_fc;
    logic [WIDTH-1:0]            put_pm;
    logic [WIDTH-1:0]            word_acknak;
    logic [WIDTH-1:0]            word_fc;
    logic [WIDTH:0]              taken;
    logic                        all;
    logic                        open;
    logic                        started;
    logic                        take_acknak;
    logic                        take_fc;
    logic                        take_pm;
  } place_t;

  // Arbitrate one beat
  // Both sources are placed side by side and the source of the beat selects one result.
  seg_t [WIDTH-1:0] new_view;
  seg_t [WIDTH-1:0] rpl_view;
  logic [WIDTH-1:0] new_valid_view;
  logic [WIDTH-1:0] new_sop_view;
  logic [WIDTH-1:0] new_eop_view;
  logic [WIDTH-1:0] new_last_view;
  logic [WIDTH-1:0] rpl_valid_view;
  logic [WIDTH-1:0] rpl_sop_view;
  logic [WIDTH-1:0] rpl_eop_view;
  place_t           new_place;
  place_t           new_none;
  place_t           new_one;
  place_t           new_many;
  place_t           rpl_place;
  // The counts taken are used per source
  /* verilator lint_off UNUSEDSIGNAL */
  place_t           place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             use_replay;
  logic             drain_now;
  logic             new_go;

  assign new_view = view_of(marks_of(i_tlp), new_at_r);
  assign rpl_view = view_of(marks_of(i_rpl_head), rpl_at_r);

  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      new_valid_view[seg] = new_view[seg].valid;
      new_sop_view[seg]   = new_view[seg].sop;
      new_eop_view[seg]   = new_view[seg].eop;
      rpl_valid_view[seg] = rpl_view[seg].valid;
      rpl_sop_view[seg]   = rpl_view[seg].sop;
      rpl_eop_view[seg]   = rpl_view[seg].eop;
      new_last_view[seg]  = new_view[seg].valid && (seg == WIDTH - 1 || !new_view[(seg+1)%WIDTH].valid);
    end
  end

  assign drain_now = drain_r;
  assign new_go = i_tlp_enable && !i_replay_req && !i_replay_active && !drain_now;
  assign use_replay = cont_r ? cont_replay_r : i_replay_active;

  // The beat of a purge cycle is dropped behind the arbiter, and its DLLPs are not reported sent,
  // so the late purge stays out of the arbitration
  // Place the new source for every outcome of the start check, which needs the buffer
  // arithmetic, and select by it at the end
  kus_dll_tx_place #(
      .WIDTH(WIDTH)
  ) u_new_none (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (new_valid_view),
      .i_sop        (new_sop_view),
      .i_eop        (new_eop_view),
      .i_avail      (i_tlp_valid),
      .i_cont       (cont_r),
      .i_take_en    (1'b0),
      .i_one_frame  (1'b0),
      .i_acknak_req (i_acknak_req),
      .i_fc_ahead   (i_fc_req),
      .i_fc_behind  (1'b0),
      .i_pm_req     (i_pm_req),
      .i_fit        (fit_r),
      .i_room       (room_r),
      .o_sel        (new_none.sel),
      .o_put_view   (new_none.put_view),
      .o_put_acknak (new_none.put_acknak),
      .o_put_fc     (new_none.put_fc),
      .o_put_pm     (new_none.put_pm),
      .o_word_acknak(new_none.word_acknak),
      .o_word_fc    (new_none.word_fc),
      .o_taken      (new_none.taken),
      .o_all        (new_none.all),
      .o_open       (new_none.open),
      .o_started    (new_none.started),
      .o_take_acknak(new_none.take_acknak),
      .o_take_fc    (new_none.take_fc),
      .o_take_pm    (new_none.take_pm)
  );

  kus_dll_tx_place #(
      .WIDTH(WIDTH)
  ) u_new_one (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (new_valid_view),
      .i_sop        (new_sop_view),
      .i_eop        (new_eop_view),
      .i_avail      (i_tlp_valid),
      .i_cont       (cont_r),
      .i_take_en    (new_go),
      .i_one_frame  (1'b1),
      .i_acknak_req (i_acknak_req),
      .i_fc_ahead   (i_fc_req),
      .i_fc_behind  (1'b0),
      .i_pm_req     (i_pm_req),
      .i_fit        (fit_r),
      .i_room       (room_r),
      .o_sel        (new_one.sel),
      .o_put_view   (new_one.put_view),
      .o_put_acknak (new_one.put_acknak),
      .o_put_fc     (new_one.put_fc),
      .o_put_pm     (new_one.put_pm),
      .o_word_acknak(new_one.word_acknak),
      .o_word_fc    (new_one.word_fc),
      .o_taken      (new_one.taken),
      .o_all        (new_one.all),
      .o_open       (new_one.open),
      .o_started    (new_one.started),
      .o_take_acknak(new_one.take_acknak),
      .o_take_fc    (new_one.take_fc),
      .o_take_pm    (new_one.take_pm)
  );

  kus_dll_tx_place #(
      .WIDTH(WIDTH)
  ) u_new_many (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (new_valid_view),
      .i_sop        (new_sop_view),
      .i_eop        (new_eop_view),
      .i_avail      (i_tlp_valid),
      .i_cont       (cont_r),
      .i_take_en    (new_go),
      .i_one_frame  (1'b0),
      .i_acknak_req (i_acknak_req),
      .i_fc_ahead   (i_fc_req),
      .i_fc_behind  (1'b0),
      .i_pm_req     (i_pm_req),
      .i_fit        (fit_r),
      .i_room       (room_r),
      .o_sel        (new_many.sel),
      .o_put_view   (new_many.put_view),
      .o_put_acknak (new_many.put_acknak),
      .o_put_fc     (new_many.put_fc),
      .o_put_pm     (new_many.put_pm),
      .o_word_acknak(new_many.word_acknak),
      .o_word_fc    (new_many.word_fc),
      .o_taken      (new_many.taken),
      .o_all        (new_many.all),
      .o_open       (new_many.open),
      .o_started    (new_many.started),
      .o_take_acknak(new_many.take_acknak),
      .o_take_fc    (new_many.take_fc),
      .o_take_pm    (new_many.take_pm)
  );

  assign new_place = !start_ok ? new_none : start_many ? new_many : new_one;

  kus_dll_tx_place #(
      .WIDTH(WIDTH)
  ) u_rpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (rpl_valid_view),
      .i_sop        (rpl_sop_view),
      .i_eop        (rpl_eop_view),
      .i_avail      (i_rpl_head_valid),
      .i_cont       (cont_r),
      .i_take_en    (i_replay_take),
      .i_one_frame  (1'b0),
      .i_acknak_req (i_acknak_req),
      .i_fc_ahead   (i_fc_req && i_fc_urgent),
      .i_fc_behind  (i_fc_req && !i_fc_urgent),
      .i_pm_req     (i_pm_req),
      .i_fit        (fit_r),
      .i_room       (room_r),
      .o_sel        (rpl_place.sel),
      .o_put_view   (rpl_place.put_view),
      .o_put_acknak (rpl_place.put_acknak),
      .o_put_fc     (rpl_place.put_fc),
      .o_put_pm     (rpl_place.put_pm),
      .o_word_acknak(rpl_place.word_acknak),
      .o_word_fc    (rpl_place.word_fc),
      .o_taken      (rpl_place.taken),
      .o_all        (rpl_place.all),
      .o_open       (rpl_place.open),
      .o_started    (rpl_place.started),
      .o_take_acknak(rpl_place.take_acknak),
      .o_take_fc    (rpl_place.take_fc),
      .o_take_pm    (rpl_place.take_pm)
  );

  assign place = use_replay ? rpl_place : new_place;

  // Drop the rest of an input frame cut by a purge in whole beats, since the source sees only
  // whole beats taken. A frame that starts in a dropped beat is dropped to its end as well.
  // A beat that opens with a frame start holds no rest, because a source that drained the rest
  // itself while the link was down offers the next frame first, and that frame is kept.
  logic drain_all;
  logic drain_done;

  assign drain_all  = !new_sop_view[0] || !new_valid_view[0];
  assign drain_done = i_tlp_valid && (new_sop_view[0] || !(|(new_last_view & ~new_eop_view)));

  // Build the beat
  // Stage B places the segment data from the registered view and DLLP words, so that the late
  // placement here drives only the markers and the numbering and not the wide data multiplexers.
  seg_t  [WIDTH-1:0]            beat;
  logic  [WIDTH-1:0]            beat_new;
  seg_t  [WIDTH-1:0]            new_data;
  seg_t  [WIDTH-1:0]            rpl_data;
  logic  [WIDTH-1:0][SEG_BITS-1:0] view_data;
  seg_t  [WIDTH-1:0]            view_taken;
  put_e  [WIDTH-1:0]            put;
  logic  [WIDTH-1:0][CNT_W-1:0] put_slot;
  dllp_t [WIDTH-1:0]            dllp_word;
  dllp_t                        acknak_word;

  assign new_data    = view_of(i_tlp, new_at_r);
  assign rpl_data    = view_of(i_rpl_head, rpl_at_r);
  assign view_taken  = use_replay ? rpl_view : new_view;

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      view_data[slot] = use_replay ? rpl_data[slot].data : new_data[slot].data;
    end
  end
  assign acknak_word = dllp_acknak(i_acknak_nak, i_acknak_seq);

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      put[slot] = PUT_NONE;
      if (place.put_view[slot]) begin
        put[slot] = PUT_VIEW;
      end
      if (place.put_acknak[slot]) begin
        put[slot] = PUT_ACKNAK;
      end
      if (place.put_fc[slot]) begin
        put[slot] = PUT_FC;
      end
      if (place.put_pm[slot]) begin
        put[slot] = PUT_PM;
      end
      put_slot[slot] = '0;
      for (int seg = 0; seg < WIDTH; seg++) begin
        if (place.sel[slot][seg]) begin
          put_slot[slot] = put_slot[slot] | CNT_W'(seg);
        end
      end
      dllp_word[slot] = place.word_acknak[slot] ? acknak_word :
                        place.word_fc[slot] ? i_fc_dllp : i_pm_dllp;
    end
  end

  always_comb begin
    beat = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int seg = 0; seg < WIDTH; seg++) begin
        if (place.sel[slot][seg]) begin
          beat[slot] = beat[slot] | view_taken[seg];
          beat[slot].data = beat[slot].data | view_data[seg];
        end
      end
      beat_new[slot] = place.put_view[slot] && !use_replay;
      if (place.put_acknak[slot] || place.put_fc[slot] || place.put_pm[slot]) begin
        beat[slot].data[31:0] = dllp_word[slot];
        beat[slot].valid = 1'b1;
        beat[slot].sop = 1'b1;
        beat[slot].dllp = 1'b1;
        beat[slot].eop = 1'b1;
        beat[slot].last_dw = 3'd1;
      end
    end
  end

  // Number the segments of the new view ahead of the arbitration, for every possible take
  logic  [WIDTH-1:0]            view_write;
  logic  [WIDTH-1:0]            view_index;
  logic  [WIDTH-1:0][PTR_W-1:0] view_pos;
  seq_t  [WIDTH-1:0]            view_seq;
  logic  [  WIDTH:0]            new_take;
  seq_t                         nts_nxt;
  logic  [PTR_W-1:0]            wp_nxt;
  logic  [PTR_W-1:0]            frame_start_nxt;
  logic  [PTR_W-1:0]            committed_nxt;
  logic                         open_nxt;
  segs_t                        open_segs_nxt;

  assign new_take = use_replay ? (WIDTH + 1)'(1) : new_place.taken;

  kus_dll_tx_number #(
      .WIDTH(WIDTH),
      .PTR_W(PTR_W)
  ) u_number (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_view       (new_view),
      .i_open_new   (cont_r && !cont_replay_r),
      .i_take       (new_take),
      .i_nts        (nts_r),
      .i_wp         (wp_r),
      .i_frame_start(frame_start_r),
      .i_committed  (committed_r),
      .i_open       (open_r),
      .i_open_segs  (open_segs_r),
      .o_view_write (view_write),
      .o_view_index (view_index),
      .o_view_pos   (view_pos),
      .o_view_seq   (view_seq),
      .o_nts        (nts_nxt),
      .o_wp         (wp_nxt),
      .o_frame_start(frame_start_nxt),
      .o_committed  (committed_nxt),
      .o_open       (open_nxt),
      .o_open_segs  (open_segs_nxt)
  );

  // Pick the numbers of the segments taken
  logic [WIDTH-1:0]            beat_write;
  logic [WIDTH-1:0][PTR_W-1:0] beat_pos;
  seq_t [WIDTH-1:0]            beat_seq;
  logic [WIDTH-1:0]            beat_index;
  logic                        any_new;

  assign any_new = !new_take[0];

  always_comb begin
    beat_write = '0;
    beat_pos   = '0;
    beat_seq   = '0;
    beat_index = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int src = 0; src < WIDTH; src++) begin
        if (!use_replay && new_place.sel[slot][src]) begin
          beat_write[slot] = beat_write[slot] | view_write[src];
          beat_pos[slot]   = beat_pos[slot] | view_pos[src];
          beat_seq[slot]   = beat_seq[slot] | view_seq[src];
          beat_index[slot] = beat_index[slot] | view_index[src];
        end
      end
    end
  end

  // Track the frame open on the output
  logic cont_nxt;
  logic cont_replay_nxt;

  assign cont_nxt = place.open;
  assign cont_replay_nxt = place.started ? use_replay : cont_replay_r;

  // Update the arbiter state
  logic new_pop;

  assign new_pop = i_tlp_valid && (drain_now ? drain_all :
                                   use_replay ? !new_valid_view[0] : new_place.all);
  assign o_rpl_pop = advance && use_replay && i_rpl_head_valid && rpl_place.all && !i_purge;
  assign o_tlp_ready = advance && new_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cont_r        <= 1'b0;
      cont_replay_r <= 1'b0;
      drain_r       <= 1'b0;
      new_at_r      <= WIDTH'(1);
      rpl_at_r      <= WIDTH'(1);
    end else if (advance) begin
      cont_r <= cont_nxt && !i_purge;
      cont_replay_r <= cont_replay_nxt;
      drain_r <= i_purge ? i_purge_drain : drain_now && !drain_done;
      if (new_pop || i_purge) begin
        new_at_r <= WIDTH'(1);
      end else if (i_tlp_valid) begin
        new_at_r <= skip(new_at_r, new_take);
      end
      if (i_purge || o_rpl_pop || !i_replay_active) begin
        rpl_at_r <= WIDTH'(1);
      end else if (use_replay && i_rpl_head_valid) begin
        rpl_at_r <= skip(rpl_at_r, rpl_place.taken);
      end
    end else if (i_purge) begin
      cont_r   <= 1'b0;
      drain_r  <= i_purge_drain;
      new_at_r <= WIDTH'(1);
      rpl_at_r <= WIDTH'(1);
    end else if (!i_replay_active) begin
      rpl_at_r <= WIDTH'(1);
    end
  end

  // Sequence and buffer pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge) begin
      nts_r         <= '0;
      wp_r          <= '0;
      frame_start_r <= '0;
      committed_r   <= '0;
      open_r        <= 1'b0;
      open_segs_r   <= '0;
    end else if (advance && any_new) begin
      nts_r         <= nts_nxt;
      wp_r          <= wp_nxt;
      frame_start_r <= frame_start_nxt;
      committed_r   <= committed_nxt;
      open_r        <= open_nxt;
      open_segs_r   <= open_segs_nxt;
    end
  end

  assign o_take_acknak = place.take_acknak;
  assign o_take_fc = place.take_fc;
  assign o_take_pm = place.take_pm;
  assign o_any_put = |put;
  assign o_beat = beat;
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      o_view_data[slot] = view_data[slot];
    end
  end
  assign o_put_view = place.put_view;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= capacity);

  a_written_within_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wp_r - i_tail) <= used);

  a_committed_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   committed_r == (open_r ? frame_start_r + PTR_W'(open_segs_r) : wp_r));

  a_offsets_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(new_at_r) && $onehot0(rpl_at_r));

  a_input_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_purge)
                   advance && cont_r && !cont_replay_r |-> i_tlp_valid);

  a_open_frame_is_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r == (cont_r && !cont_replay_r));

  a_lanes_only_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_lanes));

  // The start checks compare by sign, so the capacity must fit in half the pointer range
  if (RB_BANK_WORDS * WIDTH > 2 ** (PTR_W - 1) || RB_BANK_WORDS < MAX_FRAME_SEGS) begin : g_check_range
    $error("kus_dll_tx_arb: RB_BANK_WORDS out of range for PTR_W");
  end

  // The placement takes each head as a prefix of valid segments inside the active lanes
  logic [WIDTH-1:0] new_valid;
  logic [WIDTH-1:0] rpl_valid;

  always_comb begin
    for (int seg = 0; seg < WIDTH; seg++) begin
      new_valid[seg] = i_tlp[seg].valid;
      rpl_valid[seg] = i_rpl_head[seg].valid;
    end
  end

  a_input_head_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tlp_valid |-> (new_valid & (new_valid + 1'b1)) == '0 &&
                   (new_valid & ~room_r[WIDTH-1:0]) == '0);

  a_replay_head_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rpl_head_valid |-> (rpl_valid & (rpl_valid + 1'b1)) == '0 &&
                   (rpl_valid & ~room_r[WIDTH-1:0]) == '0);

  a_drain_outside_new_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r |-> !(cont_r && !cont_replay_r));

  a_no_new_during_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_active |-> !any_new);

endmodule
