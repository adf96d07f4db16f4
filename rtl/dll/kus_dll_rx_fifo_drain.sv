// Receive FIFO drain

module kus_dll_rx_fifo_drain
  import kus_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int SLOTS = 4,  // at most 7, the held count has three bits
    localparam int DWS = WIDTH * SEG_DWS,
    // Counts of segment starts: a row holds at most DWS, the window twice that, and a target adds
    // a lane to the starts already taken
    localparam int CNT_W = $clog2(2 * DWS + WIDTH + 1)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic        [      2:0]            i_lanes,
    input  logic                               i_flush,
    input  logic                               i_load,
    input  rx_fifo_dw_t [  DWS-1:0]            i_load_row,
    input  logic        [  DWS-1:0][CNT_W-1:0] i_load_ranks,
    input  logic        [CNT_W-1:0]            i_load_count,
    output logic        [      2:0]            o_held,
    output seg_t        [WIDTH-1:0]            o_seg,
    output logic        [WIDTH-1:0][      3:0] o_seg_dws
);

  localparam int WIN = 2 * DWS;
  localparam int WIN_W = $clog2(WIN) + 1;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef cnt_t [DWS-1:0] ranks_t;

  // Rows held in a ring of slots from the head: the first two form the window, the others wait.
  // Each row keeps the ranks and the count of its segment starts, which come with it, so that the
  // drain loop adds no count over the window.
  rx_fifo_dw_t [SLOTS-1:0][DWS-1:0] slot_r;
  ranks_t      [SLOTS-1:0]          slot_ranks_r;
  cnt_t        [SLOTS-1:0]          slot_count_r;
  logic        [SLOTS-1:0]          head_r;
  logic        [      2:0]          held_r;
  cnt_t                             used_r;

  // Take the window, its ranks and the start counts of its two rows
  rx_fifo_dw_t [  WIN-1:0]          window;
  ranks_t                           ranks_first;
  ranks_t                           ranks_second;
  cnt_t                             count_first;
  cnt_t                             count_second;
  logic                             first_held;
  logic                             second_held;

  // Slots past the held rows hold stale rows, so the window masks them. The head is one-hot.
  always_comb begin
    window       = '0;
    ranks_first  = '0;
    ranks_second = '0;
    count_first  = '0;
    count_second = '0;
    first_held   = held_r != '0;
    second_held  = held_r > 3'd1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      window[DWS-1:0] = window[DWS-1:0] |
          ({DWS * $bits(rx_fifo_dw_t) {head_r[slot]}} & slot_r[slot]);
      window[WIN-1:DWS] = window[WIN-1:DWS] |
          ({DWS * $bits(rx_fifo_dw_t) {head_r[slot]}} & slot_r[(slot+1)%SLOTS]);
      ranks_first = ranks_first | ({DWS * CNT_W{head_r[slot]}} & slot_ranks_r[slot]);
      ranks_second = ranks_second | ({DWS * CNT_W{head_r[slot]}} & slot_ranks_r[(slot+1)%SLOTS]);
      count_first = count_first | ({CNT_W{head_r[slot]}} & slot_count_r[slot]);
      count_second = count_second | ({CNT_W{head_r[slot]}} & slot_count_r[(slot+1)%SLOTS]);
    end
    if (!first_held) begin
      count_first = '0;
    end
    if (!second_held) begin
      count_second = '0;
    end
  end

  // Find the segment ends and starts that the drain may use
  // A segment also ends before a frame start or an unused DW, because a rewind of the filter can
  // cut a frame. The second row is stale until it is held.
  logic [WIN-1:0] ends;
  logic [WIN-1:0] mark;
  logic [WIN-1:0] last;

  always_comb begin
    for (int pos = 0; pos < WIN; pos++) begin
      ends[pos] = window[pos].valid && window[pos].last;
      if (pos + 1 < WIN && (pos + 1 != DWS || second_held)) begin
        ends[pos] = ends[pos] || (window[pos].valid &&
            (!window[(pos+1)%WIN].valid || window[(pos+1)%WIN].sop));
      end
    end
    for (int pos = 0; pos < WIN; pos++) begin
      logic usable;
      usable = (pos < DWS) ? first_held : second_held;
      mark[pos] = usable && window[pos].valid && window[pos].mark;
      last[pos] = usable && ends[pos];
    end
  end

  // Find whether the last start of the window lacks its end. Starts and ends alternate, so every
  // start but the last has its end in the window, and the last has it when an end follows it.
  logic open_tail;

  always_comb begin
    logic [WIN-1:0] mark_above;
    logic           closed;
    mark_above[WIN-1] = 1'b0;
    for (int pos = WIN - 2; pos >= 0; pos--) begin
      mark_above[pos] = mark_above[pos+1] || mark[pos+1];
    end
    closed = 1'b0;
    for (int pos = 0; pos < WIN; pos++) begin
      closed = closed || (last[pos] && !mark_above[pos]);
    end
    open_tail = (mark != '0) && !closed;
  end

  // Take up to the active lanes of whole segments, from the starts left in the window
  // This is the drain loop: the starts already taken from the first row are a count, so the
  // loop holds only a few narrow adds.
  cnt_t             left_first;
  cnt_t             left;
  cnt_t             whole;
  cnt_t             taken;
  logic             shift;
  logic             clear;
  cnt_t             used_nxt;
  logic [WIDTH-1:0] emit;

  always_comb begin
    left_first = count_first - used_r;
    left = left_first + count_second;
    whole = left - cnt_t'(open_tail && left != '0);
    taken = (whole > cnt_t'(i_lanes)) ? cnt_t'(i_lanes) : whole;
    clear = left <= taken && first_held;
    shift = left > taken && left_first <= taken;
    if (clear) begin
      used_nxt = '0;
    end else if (shift) begin
      used_nxt = taken - left_first;
    end else begin
      used_nxt = used_r + taken;
    end
    for (int lane = 0; lane < WIDTH; lane++) begin
      emit[lane] = cnt_t'(lane) < taken;
    end
  end

  // Select the start of every lane by its rank from the starts already taken
  logic [WIDTH-1:0][WIN-1:0] lane_start;

  always_comb begin
    for (int lane = 0; lane < WIDTH; lane++) begin
      cnt_t target_first;
      cnt_t target_second;
      logic second_reached;
      target_first   = used_r + cnt_t'(lane);
      target_second  = cnt_t'(lane) - left_first;
      second_reached = cnt_t'(lane) >= left_first;
      for (int pos = 0; pos < DWS; pos++) begin
        lane_start[lane][pos] = mark[pos] && ranks_first[pos] == target_first;
        lane_start[lane][DWS+pos] = mark[DWS+pos] && second_reached &&
            ranks_second[pos] == target_second;
      end
    end
  end

  // Load the new row into the first free slot and move the head past the rows dropped, so that
  // the free slot does not depend on the drain. It is written whether or not the row is valid.
  logic [SLOTS-1:0] free_slot;
  logic [SLOTS-1:0] head_nxt;
  logic [      2:0] held_nxt;

  always_comb begin
    free_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int held = 0; held < SLOTS; held++) begin
        if (head_r[slot] && int'(held_r) == held) begin
          free_slot[(slot+held)%SLOTS] = 1'b1;
        end
      end
    end
    if (clear && second_held) begin
      head_nxt = {head_r[SLOTS-3:0], head_r[SLOTS-1:SLOTS-2]};
      held_nxt = held_r - 3'd2 + 3'(i_load);
    end else if (shift || clear) begin
      head_nxt = {head_r[SLOTS-2:0], head_r[SLOTS-1]};
      held_nxt = held_r - 3'd1 + 3'(i_load);
    end else begin
      head_nxt = head_r;
      held_nxt = held_r + 3'(i_load);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r <= SLOTS'(1);
      held_r <= '0;
      used_r <= '0;
    end else begin
      head_r <= head_nxt;
      held_r <= held_nxt;
      used_r <= used_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (free_slot[slot]) begin
        slot_r[slot]       <= i_load_row;
        slot_ranks_r[slot] <= i_load_ranks;
        slot_count_r[slot] <= i_load_count;
      end
    end
  end

  // Build the segment that would start at every DW of the window. The DW index is held in an
  // unsigned variable because a size cast keeps the sign of the int sum, which would read the
  // second row at negative indices.
  seg_t [WIN-1:0]      candidate;
  logic [WIN-1:0][3:0] candidate_dws;
  logic [WIN-1:0]      candidate_whole;

  always_comb begin
    for (int pos = 0; pos < WIN; pos++) begin
      logic [      2:0] span;
      logic             ended;
      logic [WIN_W-2:0] at;
      span = 3'(SEG_DWS - 1);
      ended = 1'b0;
      candidate_whole[pos] = 1'b0;
      for (int step = SEG_DWS - 1; step >= 0; step--) begin
        at = (WIN_W - 1)'(pos + step);
        if (pos + step < WIN && ends[at]) begin
          span = 3'(step);
          candidate_whole[pos] = 1'b1;
        end
      end
      candidate[pos] = '0;
      candidate[pos].sop = window[pos].sop;
      for (int step = 0; step < SEG_DWS; step++) begin
        at = (WIN_W - 1)'(pos + step);
        if (pos + step < WIN && step <= int'(span)) begin
          candidate[pos].data[32*step+:32] = window[at].data;
          if (step == int'(span) && window[at].eop) begin
            ended = 1'b1;
            candidate[pos].nullify = window[at].nullify;
          end
        end
      end
      candidate[pos].eop = ended;
      candidate[pos].last_dw = ended ? span : 3'd0;
      candidate_dws[pos] = 4'(span) + 4'd1;
    end
  end

  // Select the segment of every lane
  seg_t [WIDTH-1:0]      seg_nxt;
  logic [WIDTH-1:0][3:0] dws_nxt;

  always_comb begin
    seg_nxt = '0;
    dws_nxt = '0;
    for (int lane = 0; lane < WIDTH; lane++) begin
      for (int pos = 0; pos < WIN; pos++) begin
        seg_nxt[lane] = seg_nxt[lane] | ({$bits(seg_t) {lane_start[lane][pos]}} & candidate[pos]);
        dws_nxt[lane] = dws_nxt[lane] | ({4{lane_start[lane][pos]}} & candidate_dws[pos]);
      end
    end
  end

  seg_t [WIDTH-1:0]      seg_r;
  logic [WIDTH-1:0][3:0] seg_dws_r;
  logic [WIDTH-1:0]      seg_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seg_valid_r <= '0;
    end else begin
      seg_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    seg_r     <= seg_nxt;
    seg_dws_r <= dws_nxt;
  end

  // Give the DWs of every lane for the level, zero where no segment is sent
  always_comb begin
    for (int lane = 0; lane < WIDTH; lane++) begin
      o_seg[lane] = seg_r[lane];
      o_seg[lane].valid = seg_valid_r[lane];
      o_seg_dws[lane] = seg_valid_r[lane] ? seg_dws_r[lane] : 4'd0;
    end
  end

  assign o_held = held_r;

  // Assertions
  a_load_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_load |-> int'(held_r) < SLOTS);

  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot(head_r));

  a_used_in_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      first_held ? used_r <= count_first : used_r == '0);

  for (genvar lane = 0; lane < WIDTH; lane++) begin : g_lane_check
    a_lane_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        emit[lane] |-> $onehot(lane_start[lane]));

    // A lane sends only a whole segment, which checks that starts and ends alternate
    a_lane_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        emit[lane] |-> (lane_start[lane] & candidate_whole) != '0);

    a_lane_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        seg_valid_r[lane] |-> !$isunknown(
        seg_r[lane]
    ));
  end

  a_output_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (seg_valid_r & (seg_valid_r + 1'b1)) == '0);

endmodule
