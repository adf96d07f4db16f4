// Receive FIFO drain

module kus_dll_rx_fifo_drain
  import kus_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int SLOTS = 4,  // at most 7, the held count has three bits
    localparam int DWS = WIDTH * SEG_DWS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [      2:0]      i_lanes,
    input  logic                         i_flush,
    input  logic                         i_load,
    input  rx_fifo_dw_t [  DWS-1:0]      i_load_row,
    output logic        [      2:0]      o_held,
    output seg_t        [WIDTH-1:0]      o_seg,
    output logic        [WIDTH-1:0][3:0] o_seg_dws
);

  localparam int WIN = 2 * DWS;
  localparam int WIN_W = $clog2(WIN) + 1;

  localparam int SAT_W = $clog2(WIDTH + 2);

  // Add two counts of the drain, saturated at one past the widest beat
  function automatic logic [SAT_W-1:0] saturate(logic [SAT_W-1:0] left, logic [SAT_W-1:0] right);
    logic [SAT_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (int'(sum) > WIDTH + 1) ? SAT_W'(WIDTH + 1) : SAT_W'(sum);
  endfunction

  // Rows held in a ring of slots from the head: the first two form the window, the others wait
  rx_fifo_dw_t [SLOTS-1:0][DWS-1:0] slot_r;
  logic        [SLOTS-1:0]          head_r;
  logic        [      2:0]          held_r;
  logic        [  DWS-1:0]          ptr_mask_r;

  // Take the segment starts and ends from the pointer on
  localparam int RANK_W = $clog2(WIDTH + 2);

  rx_fifo_dw_t [WIN-1:0] window;
  logic        [WIN-1:0] ends;
  logic        [WIN-1:0] mark;
  logic        [WIN-1:0] last;

  // Slots past the held rows hold stale rows, so the window masks them. The head is one-hot.
  always_comb begin
    window = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      window[DWS-1:0] = window[DWS-1:0] |
          ({DWS * $bits(rx_fifo_dw_t) {head_r[slot]}} & slot_r[slot]);
      window[WIN-1:DWS] = window[WIN-1:DWS] |
          ({DWS * $bits(rx_fifo_dw_t) {head_r[slot]}} & slot_r[(slot+1)%SLOTS]);
    end
    // End a segment also before a frame start or an unused DW, because a rewind of the filter
    // can cut a frame. The second row is stale until it is held.
    for (int pos = 0; pos < WIN; pos++) begin
      ends[pos] = window[pos].valid && window[pos].last;
      if (pos + 1 < WIN && (pos + 1 != DWS || held_r > 3'd1)) begin
        ends[pos] = ends[pos] || (window[pos].valid &&
            (!window[(pos+1)%WIN].valid || window[(pos+1)%WIN].sop));
      end
    end
    for (int pos = 0; pos < WIN; pos++) begin
      logic usable;
      usable = (pos < DWS) ? held_r != '0 && ptr_mask_r[pos%DWS] : held_r > 3'd1;
      mark[pos] = usable && window[pos].valid && window[pos].mark;
      last[pos] = usable && ends[pos];
    end
  end

  // Rank the starts and count the ends, both saturated past the widest beat. Starts and ends
  // alternate from the pointer, so the segments that are whole are those of the first ends.
  logic [   WIN-1:0][RANK_W-1:0] mark_rank;
  logic [   WIN-1:0][RANK_W-1:0] mark_upto;
  logic [RANK_W-1:0]             mark_first_row;
  logic [RANK_W-1:0]             mark_count;
  logic [RANK_W-1:0]             last_count;

  always_comb begin
    logic [WIN-1:0][RANK_W-1:0] mark_sum;
    logic [WIN-1:0][RANK_W-1:0] last_sum;
    logic [WIN-1:0][RANK_W-1:0] mark_next;
    logic [WIN-1:0][RANK_W-1:0] last_next;
    for (int pos = 0; pos < WIN; pos++) begin
      mark_sum[pos] = RANK_W'(mark[pos]);
      last_sum[pos] = RANK_W'(last[pos]);
    end
    for (int span = 1; span < WIN; span = 2 * span) begin
      mark_next = mark_sum;
      last_next = last_sum;
      for (int pos = span; pos < WIN; pos++) begin
        mark_next[pos] = saturate(mark_sum[pos], mark_sum[pos-span]);
        last_next[pos] = saturate(last_sum[pos], last_sum[pos-span]);
      end
      mark_sum = mark_next;
      last_sum = last_next;
    end
    mark_upto = mark_sum;
    mark_rank[0] = '0;
    for (int pos = 1; pos < WIN; pos++) begin
      mark_rank[pos] = mark_sum[pos-1];
    end
    mark_first_row = mark_sum[DWS-1];
    mark_count = mark_sum[WIN-1];
    last_count = last_sum[WIN-1];
  end

  // Take up to the active lanes of whole segments
  logic [ WIDTH-1:0]          emit;
  logic [RANK_W-1:0]          taken;
  logic [ WIDTH-1:0][WIN-1:0] lane_start;

  always_comb begin
    taken = RANK_W'((int'(last_count) > int'(i_lanes)) ? int'(i_lanes) : int'(last_count));
    for (int lane = 0; lane < WIDTH; lane++) begin
      emit[lane] = lane < int'(taken);
      for (int pos = 0; pos < WIN; pos++) begin
        lane_start[lane][pos] = mark[pos] && int'(mark_rank[pos]) == lane;
      end
    end
  end

  // Move the pointer to the next start, and drop the first row once nothing in it is left. The
  // pointer is kept as the mask of the DWs of the first row at and after it, which are those
  // with more starts up to them than were taken.
  logic           shift;
  logic           clear;
  logic [DWS-1:0] ptr_mask_nxt;

  always_comb begin
    clear = mark_count <= taken && held_r != '0;
    shift = mark_count > taken && mark_first_row <= taken;
    for (int pos = 0; pos < DWS; pos++) begin
      if (mark_count <= taken) begin
        ptr_mask_nxt[pos] = 1'b1;
      end else if (shift) begin
        ptr_mask_nxt[pos] = mark_upto[DWS+pos] > taken;
      end else begin
        ptr_mask_nxt[pos] = mark_upto[pos] > taken;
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
    if (clear && held_r > 3'd1) begin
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
      head_r     <= SLOTS'(1);
      held_r     <= '0;
      ptr_mask_r <= '1;
    end else begin
      head_r     <= head_nxt;
      held_r     <= held_nxt;
      ptr_mask_r <= ptr_mask_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (free_slot[slot]) begin
        slot_r[slot] <= i_load_row;
      end
    end
  end

  // Build the segment that would start at every DW of the window. The DW index is held in an
  // unsigned variable because a size cast keeps the sign of the int sum, which would read the
  // second row at negative indices.
  seg_t [WIN-1:0]      candidate;
  logic [WIN-1:0][3:0] candidate_dws;

  always_comb begin
    for (int pos = 0; pos < WIN; pos++) begin
      logic [      2:0] span;
      logic             ended;
      logic [WIN_W-2:0] at;
      span  = 3'(SEG_DWS - 1);
      ended = 1'b0;
      for (int step = SEG_DWS - 1; step >= 0; step--) begin
        at = (WIN_W - 1)'(pos + step);
        if (pos + step < WIN && ends[at]) begin
          span = 3'(step);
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

  for (genvar lane = 0; lane < WIDTH; lane++) begin : g_lane_check
    a_lane_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        emit[lane] |-> lane_start[lane] != '0);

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
