// Placement of one head in a transmitted beat

module kus_dll_tx_place #(
    parameter int WIDTH = 4
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [WIDTH-1:0]            i_valid,
    input  logic [WIDTH-1:0]            i_sop,
    input  logic [WIDTH-1:0]            i_eop,
    input  logic                        i_avail,
    input  logic                        i_cont,
    input  logic                        i_take_en,
    input  logic                        i_one_frame,
    input  logic                        i_acknak_req,
    input  logic                        i_fc_ahead,
    input  logic                        i_fc_behind,
    input  logic                        i_pm_req,
    input  logic [4:0][WIDTH-1:0]       i_fit,
    input  logic [WIDTH:0]              i_room,
    output logic [WIDTH-1:0][WIDTH-1:0] o_sel,
    output logic [WIDTH-1:0]            o_put_view,
    output logic [WIDTH-1:0]            o_put_acknak,
    output logic [WIDTH-1:0]            o_put_fc,
    output logic [WIDTH-1:0]            o_put_pm,
    output logic [WIDTH-1:0]            o_word_acknak,
    output logic [WIDTH-1:0]            o_word_fc,
    output logic [WIDTH:0]              o_taken,
    output logic                        o_all,
    output logic                        o_open,
    output logic                        o_started,
    output logic                        o_take_acknak,
    output logic                        o_take_fc,
    output logic                        o_take_pm
);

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

  function automatic bounds_t bounds_of(logic [WIDTH-1:0] valid, logic [WIDTH-1:0] sop,
                                        logic [WIDTH-1:0] eop);
    bounds_t        bounds;
    logic [WIDTH:0] valid_up;
    logic           one_seen;
    logic           two_seen;
    bounds   = '0;
    valid_up = '0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      bounds.valid[seg] = valid[seg];
      bounds.sop[seg]   = sop[seg];
      bounds.eop[seg]   = eop[seg];
      valid_up[seg]     = valid[seg];
    end
    one_seen = 1'b0;
    two_seen = 1'b0;
    for (int seg = 0; seg < WIDTH; seg++) begin
      bounds.last[seg]   = valid_up[seg] && !valid_up[seg+1];
      bounds.stop[seg]   = valid_up[seg] && (eop[seg] || !valid_up[seg+1]);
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

  // Place the head
  bounds_t head_bounds;
  place_t  head_place;

  assign head_bounds = bounds_of(i_valid, i_sop, i_eop);
  assign head_place = place_of(
      head_bounds,
      i_avail,
      i_cont,
      i_take_en,
      i_one_frame,
      i_acknak_req,
      i_fc_ahead,
      i_fc_behind,
      i_pm_req,
      i_fit,
      i_room
  );

  assign o_sel         = head_place.sel;
  assign o_put_view    = head_place.put_view;
  assign o_put_acknak  = head_place.put_acknak;
  assign o_put_fc      = head_place.put_fc;
  assign o_put_pm      = head_place.put_pm;
  assign o_word_acknak = head_place.word_acknak;
  assign o_word_fc     = head_place.word_fc;
  assign o_taken       = head_place.taken;
  assign o_all         = head_place.all;
  assign o_open        = head_place.open;
  assign o_started     = head_place.started;
  assign o_take_acknak = head_place.take_acknak;
  assign o_take_fc     = head_place.take_fc;
  assign o_take_pm     = head_place.take_pm;

  // Assertions
  a_taken_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(head_place.taken));

endmodule
