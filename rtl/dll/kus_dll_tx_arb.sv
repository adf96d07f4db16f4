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

  // Lane masks of the placement, also loaded in reset
  // fit_r[ahead][seg] is set when a take that ends at view segment seg fits in the beat behind
  // ahead DLLPs, and room_r[pos] when output position pos lies in the active lanes.
  logic  [4:0][WIDTH-1:0] fit_r;
  logic  [WIDTH:0]        room_r;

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
  function automatic seg_t [WIDTH-1:0] view_of(seg_t [WIDTH-1:0] source, logic [CNT_W-1:0] off);
    seg_t [WIDTH-1:0] view;
    view = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int src = slot; src < WIDTH; src++) begin
        if (src == slot + int'(off)) begin
          view[slot] = source[src];
        end
      end
    end
    return view;
  endfunction

  function automatic logic [CNT_W-1:0] count_of(logic [WIDTH:0] count);
    logic [CNT_W-1:0] value;
    value = '0;
    for (int take = 1; take <= WIDTH; take++) begin
      if (count[take]) begin
        value = value | CNT_W'(take);
      end
    end
    return value;
  endfunction

  // Frame boundaries of a view
  // A view holds a prefix of valid segments. A take may stop after a frame end or after the last
  // valid segment, so each mask marks segments by those stops.
  typedef struct packed {
    logic [WIDTH-1:0] valid;
    logic [WIDTH-1:0] sop;
    logic [WIDTH-1:0] eop;
    logic [WIDTH-1:0] stop;
    logic [WIDTH-1:0] second;
    logic [WIDTH-1:0] last;
  } bounds_t;

  function automatic bounds_t bounds_of(seg_t [WIDTH-1:0] view);
    bounds_t        bounds;
    logic [WIDTH:0] valid_up;
    logic           one_seen;
    logic           two_seen;
    bounds   = '0;
    valid_up = '0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      bounds.valid[seg] = view[seg].valid;
      bounds.sop[seg]   = view[seg].sop;
      bounds.eop[seg]   = view[seg].eop;
      valid_up[seg]     = view[seg].valid;
    end
    one_seen = 1'b0;
    two_seen = 1'b0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      bounds.last[seg]   = valid_up[seg] && !valid_up[seg+1];
      bounds.stop[seg]   = valid_up[seg] && (view[seg].eop || !valid_up[seg+1]);
      bounds.second[seg] = bounds.stop[seg] && one_seen && !two_seen;
      two_seen           = two_seen || (one_seen && bounds.stop[seg]);
      one_seen           = one_seen || bounds.stop[seg];
    end
    return bounds;
  endfunction

  // Placement of one beat from one source
  // Positions are one-hot over 0 to WIDTH. Each DLLP and frame decision is taken from the view
  // masks and the registered offers in parallel, and never from the position an earlier item
  // reached, so that the decisions do not form a chain of adds and compares.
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

  function automatic logic [WIDTH:0] step(logic [WIDTH:0] pos, logic move);
    return move ? pos << 1 : pos;
  endfunction

  function automatic place_t place_of(bounds_t bounds, logic avail, logic cont, logic take_en,
                                      logic one_frame, logic acknak_req, logic fc_ahead,
                                      logic fc_behind, logic pm_req,
                                      logic [4:0][WIDTH-1:0] fit, logic [WIDTH:0] room);
    place_t           result;
    logic [WIDTH-1:0] rest;
    logic [WIDTH-1:0] past_rest;
    logic [WIDTH-1:0] first;
    logic [WIDTH-1:0] open_tail;
    logic             rest_done;
    logic             go;
    logic [WIDTH:0]   at_first;
    logic [WIDTH:0]   at_fc;
    logic [WIDTH:0]   at_take;
    logic [WIDTH:0]   at_end;
    logic [WIDTH:0]   at_pm;
    logic [WIDTH-1:0] reach;
    logic [WIDTH:0]   up_to;
    logic [WIDTH-1:0] end_seg;
    logic [WIDTH-1:0] take_segs;
    logic [1:0]       room_after;
    logic             take;
    logic             take_open;
    logic             done;
    logic             ahead_one;
    logic             ahead_two;
    logic [3:0]       fits;
    logic [1:0]       behind;
    logic             fa_put;
    logic             fn_put;

    result = '0;

    // Rest of the frame in progress, up to its first stop
    past_rest = '0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      for (int low = 0; low < seg; low++) begin
        past_rest[seg] = past_rest[seg] || bounds.stop[low];
      end
    end
    first = bounds.stop & ~past_rest;
    open_tail = bounds.last & ~bounds.eop;
    rest = (cont && avail) ? bounds.valid & ~past_rest : '0;
    rest_done = cont && (!avail || (|bounds.valid && !(|(bounds.valid & bounds.eop))));
    go = !rest_done;
    at_first = (cont && |bounds.valid) ? {first, 1'b0} : (WIDTH + 1)'(1);
    if (!cont) begin
      past_rest = '1;
    end

    // DLLPs in priority order, placed while they fit
    // Each DLLP goes behind the ones requested ahead of it, because a request that does not fit
    // leaves no room for the later ones either. So the requests alone give the positions, and
    // the checks against the lanes do not wait for each other.
    for (int ahead = 0; ahead < 4; ahead++) begin
      fits[ahead] = |(at_first & (room >> ahead));
    end
    at_fc = step(at_first, acknak_req);
    at_take = step(at_fc, fc_ahead);
    result.take_acknak = go && acknak_req && fits[0];
    fa_put = go && fc_ahead && fits[2'(acknak_req)];

    // Frames
    // The take ends at the last stop that fits behind the DLLPs ahead, or at the first stop past
    // the rest for a single frame. A take that does not fit leaves no room for those DLLPs either,
    // so the requests select the fit without waiting for the placements. Every segment up to a
    // reachable stop is taken, and the room behind the take is known from whether a stop reaches
    // the last lanes, so none of these waits for the position of the end.
    ahead_one = acknak_req ^ fc_ahead;
    ahead_two = acknak_req && fc_ahead;
    if (one_frame) begin
      reach = cont ? bounds.second : first;
    end else begin
      reach = bounds.stop & past_rest;
    end
    if (ahead_two) begin
      reach = reach & fit[2];
      room_after = {!(|(reach & ~fit[4])), !(|(reach & ~fit[3]))};
    end else if (ahead_one) begin
      reach = reach & fit[1];
      room_after = {!(|(reach & ~fit[3])), !(|(reach & ~fit[2]))};
    end else begin
      reach = reach & fit[0];
      room_after = {!(|(reach & ~fit[2])), !(|(reach & ~fit[1]))};
    end
    take = go && take_en && avail && |reach;
    take_open = take && |(reach & open_tail);
    up_to = '0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      for (int high = seg; high < WIDTH; high++) begin
        up_to[seg] = up_to[seg] || reach[high];
      end
    end
    take_segs = take ? up_to[WIDTH-1:0] & past_rest : '0;
    end_seg = up_to[WIDTH-1:0] & ~up_to[WIDTH:1];
    done = rest_done || take_open;

    // Output slot of each segment taken
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int seg = 0; seg < WIDTH; seg++) begin
        result.sel[slot][seg] = (rest[seg] && slot == seg) ||
            (take_segs[seg] && !ahead_one && !ahead_two && slot == seg) ||
            (take_segs[seg] && ahead_one && slot == seg + 1) ||
            (take_segs[seg] && ahead_two && slot == seg + 2);
      end
      result.put_view[slot] = |result.sel[slot];
    end

    // FC DLLP placed behind the frames, then PM
    at_end = {end_seg, 1'b0};
    if (!take) begin
      at_end = at_take;
    end else if (ahead_two) begin
      at_end = step(step(at_end, 1'b1), 1'b1);
    end else if (ahead_one) begin
      at_end = step(at_end, 1'b1);
    end
    at_pm = step(at_end, fc_behind);
    behind = 2'(acknak_req) + 2'(fc_ahead);
    fn_put = !done && fc_behind && (take ? room_after[0] : fits[behind]);
    result.take_pm = !done && pm_req && (take ? room_after[fc_behind] : fits[behind+2'(fc_behind)]);
    result.take_fc = fa_put || fn_put;

    // DLLP word of each slot, which counts only where a DLLP is placed
    for (int slot = 0; slot < WIDTH; slot++) begin
      result.put_acknak[slot] = result.take_acknak && at_first[slot];
      result.put_fc[slot] = (fa_put && at_fc[slot]) || (fn_put && at_end[slot]);
      result.put_pm[slot] = result.take_pm && at_pm[slot];
      result.word_acknak[slot] = acknak_req && at_first[slot];
      result.word_fc[slot] = (fc_ahead && at_fc[slot]) || (fc_behind && !(pm_req && at_pm[slot]));
    end

    // Segments taken from the view and the frame left open
    result.taken = {WIDTH + 1{1'b0}};
    if (take) begin
      result.taken = {end_seg, 1'b0};
      result.all = |(reach & bounds.last);
      result.open = take_open;
    end else if (cont && avail && |bounds.valid) begin
      result.taken = {first, 1'b0};
      result.all = |(first & bounds.last);
      result.open = |(first & open_tail);
    end else begin
      result.taken[0] = 1'b1;
      result.all = !(|bounds.valid);
      result.open = cont;
    end
    result.started = |((rest | take_segs) & bounds.sop);
    return result;
  endfunction

  // Arbitrate one beat
  // Both sources are placed side by side and the source of the beat selects one result.
  seg_t [WIDTH-1:0] new_view;
  seg_t [WIDTH-1:0] rpl_view;
  bounds_t          new_bounds;
  bounds_t          rpl_bounds;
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

  assign new_view   = view_of(marks_of(i_tlp), new_off_r);
  assign rpl_view   = view_of(marks_of(i_rpl_head), rpl_off_r);
  assign new_bounds = bounds_of(new_view);
  assign rpl_bounds = bounds_of(rpl_view);

  assign drain_now = drain_r;
  assign new_go = i_tlp_enable && !i_replay_req && !i_replay_active && !drain_now;
  assign use_replay = cont_r ? cont_replay_r : i_replay_active;

  // The beat of a purge cycle is dropped behind the arbiter, and its DLLPs are not reported sent,
  // so the late purge stays out of the arbitration
  // Place the new source for every outcome of the start check, which needs the buffer
  // arithmetic, and select by it at the end
  assign new_none = place_of(
      new_bounds,
      i_tlp_valid,
      cont_r,
      1'b0,
      1'b0,
      i_acknak_req,
      i_fc_req,
      1'b0,
      i_pm_req,
      fit_r,
      room_r
  );
  assign new_one = place_of(
      new_bounds,
      i_tlp_valid,
      cont_r,
      new_go,
      1'b1,
      i_acknak_req,
      i_fc_req,
      1'b0,
      i_pm_req,
      fit_r,
      room_r
  );
  assign new_many = place_of(
      new_bounds,
      i_tlp_valid,
      cont_r,
      new_go,
      1'b0,
      i_acknak_req,
      i_fc_req,
      1'b0,
      i_pm_req,
      fit_r,
      room_r
  );
  assign new_place = !start_ok ? new_none : start_many ? new_many : new_one;
  assign rpl_place = place_of(
      rpl_bounds,
      i_rpl_head_valid,
      cont_r,
      i_replay_take,
      1'b0,
      i_acknak_req,
      i_fc_req && i_fc_urgent,
      i_fc_req && !i_fc_urgent,
      i_pm_req,
      fit_r,
      room_r
  );
  assign place = use_replay ? rpl_place : new_place;

  // Drop the rest of an input frame cut by a purge in whole beats, since the source sees only
  // whole beats taken. A frame that starts in a dropped beat is dropped to its end as well.
  // A beat that opens with a frame start holds no rest, because a source that drained the rest
  // itself while the link was down offers the next frame first, and that frame is kept.
  logic drain_all;
  logic drain_done;

  assign drain_all  = !new_bounds.sop[0] || !new_bounds.valid[0];
  assign drain_done = i_tlp_valid && (new_bounds.sop[0] || !(|(new_bounds.last & ~new_bounds.eop)));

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

  assign new_data    = view_of(i_tlp, new_off_r);
  assign rpl_data    = view_of(i_rpl_head, rpl_off_r);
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
  logic [WIDTH-1:0]            beat_write;
  logic [WIDTH-1:0][PTR_W-1:0] beat_pos;
  seq_t [WIDTH-1:0]            beat_seq;
  logic [WIDTH-1:0]            beat_index;
  logic [WIDTH:0]              new_take;
  logic                        any_new;
  seq_t                        nts_nxt;
  logic [PTR_W-1:0]            wp_nxt;
  logic [PTR_W-1:0]            frame_start_nxt;
  logic                        open_nxt;
  segs_t                       open_segs_nxt;

  assign new_take = use_replay ? (WIDTH + 1)'(1) : new_place.taken;
  assign any_new  = !new_take[0];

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
    nts_nxt = '0;
    wp_nxt = '0;
    frame_start_nxt = '0;
    open_nxt = 1'b0;
    open_segs_nxt = '0;
    for (int take = 0; take <= WIDTH; take++) begin
      if (new_take[take]) begin
        nts_nxt = nts_nxt | nts_after[take];
        wp_nxt = wp_nxt | wp_after[take];
        frame_start_nxt = frame_start_nxt | start_after[take];
        open_nxt = open_nxt | open_after[take];
        open_segs_nxt = open_segs_nxt | segs_after[take];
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
                                   use_replay ? !new_bounds.valid[0] : new_place.all);
  assign o_rpl_pop = advance && use_replay && i_rpl_head_valid && rpl_place.all && !i_purge;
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
      if (new_pop || i_purge) begin
        new_off_r <= '0;
      end else if (i_tlp_valid) begin
        new_off_r <= new_off_r + count_of(new_take);
      end
      if (i_purge || o_rpl_pop || !i_replay_active) begin
        rpl_off_r <= '0;
      end else if (use_replay && i_rpl_head_valid) begin
        rpl_off_r <= rpl_off_r + count_of(rpl_place.taken);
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
