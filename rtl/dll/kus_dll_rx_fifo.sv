// Receive FIFO

module kus_dll_rx_fifo
  import kus_pkg::*;
  import kus_dll_rx_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int WORDS = 64,
    localparam int DWS = WIDTH * SEG_DWS,
    localparam int LEVEL_W = $clog2(WORDS * DWS + 1)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic   [        2:0] i_lanes,
    input  logic                 i_flush,
    input  rx_dw_t [    DWS-1:0] i_rx,
    output seg_t   [  WIDTH-1:0] o_seg,
    output logic   [LEVEL_W-1:0] o_level,
    output logic                 o_overflow
);

  localparam int POS_W = $clog2(DWS);
  localparam int WIN = 2 * DWS;
  localparam int WIN_W = $clog2(WIN) + 1;
  localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int ROWS_W = $clog2(WORDS + 1);
  // Rows held after the RAM: two drained, two more so that two reads can be in flight
  localparam int SLOTS = 4;
  localparam int ENTRY_BITS = $bits(rx_fifo_dw_t);

  typedef rx_fifo_dw_t [DWS-1:0] row_t;

  // Find the end of every frame. A frame that starts and ends nullified in the beat is dropped
  // here, and the end of the frame left open from an earlier beat is reported on.
  logic     [DWS-1:0] in_valid;
  logic     [DWS-1:0] in_eop;
  logic     [DWS-1:0] in_null;
  rx_mask_t           eop_wide;
  rx_mask_t           null_wide;
  rx_end_t            ends;
  logic     [DWS-1:0] end_seen;
  logic     [DWS-1:0] end_null;

  always_comb begin
    for (int pos = 0; pos < DWS; pos++) begin
      in_valid[pos] = i_rx[pos].valid && (pos < SEG_DWS * int'(i_lanes));
      in_eop[pos]   = in_valid[pos] && i_rx[pos].eop;
      in_null[pos]  = i_rx[pos].nullify;
    end
    eop_wide = '0;
    null_wide = '0;
    eop_wide[DWS-1:0] = in_eop;
    null_wide[DWS-1:0] = in_null;
    ends = end_scan(eop_wide, null_wide);
    end_seen = ends.seen[DWS-1:0];
    end_null = ends.null_end[DWS-1:0];
  end

  // Mark the DWs that start a segment: every eighth DW of a frame, counted from its start.
  // Beats are whole segments, so the position of the last start carries to the next beat.
  logic [2:0] carry_base_r;
  logic [2:0] base_last;
  rx_fifo_dw_t [DWS-1:0] marked;
  logic [DWS-1:0][POS_W:0] rank;
  logic [POS_W:0] count;
  logic [POS_W:0] carried_count;
  logic carry_end;
  logic carry_null;
  logic open_start;
  logic [POS_W:0] open_rank;

  always_comb begin
    logic [2:0] base;
    logic       in_carried;
    logic       drop;
    base = carry_base_r;
    count = '0;
    carried_count = '0;
    carry_end = 1'b0;
    carry_null = 1'b0;
    open_start = 1'b0;
    open_rank = '0;
    in_carried = 1'b1;
    drop = 1'b0;
    for (int pos = 0; pos < DWS; pos++) begin
      if (in_valid[pos] && i_rx[pos].tlp) begin
        base = 3'(pos);
        in_carried = 1'b0;
        drop = end_seen[pos] && end_null[pos];
        open_start = !end_seen[pos];
        open_rank = count;
      end
      marked[pos].valid = in_valid[pos] && !drop;
      marked[pos].mark = marked[pos].valid && 3'(pos) == base;
      marked[pos].sop = i_rx[pos].tlp;
      marked[pos].eop = i_rx[pos].eop;
      marked[pos].nullify = i_rx[pos].nullify;
      marked[pos].data = i_rx[pos].data;
      rank[pos] = count;
      count = count + (POS_W + 1)'(marked[pos].valid);
      if (in_carried && in_valid[pos]) begin
        carried_count = carried_count + 1'b1;
        if (i_rx[pos].eop) begin
          carry_end  = 1'b1;
          carry_null = i_rx[pos].nullify;
        end
      end
    end
    base_last = base;
  end

  rx_fifo_dw_t [DWS-1:0]          tag_r;
  logic        [DWS-1:0][POS_W:0] rank_r;
  logic        [POS_W:0]          count_r;
  logic        [POS_W:0]          carried1_r;
  logic                           carry_end1_r;
  logic                           carry_null1_r;
  logic                           open_start1_r;
  logic        [POS_W:0]          open_rank1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      carry_base_r  <= '0;
      count_r       <= '0;
      carry_end1_r  <= 1'b0;
      open_start1_r <= 1'b0;
    end else begin
      carry_base_r  <= base_last;
      count_r       <= count;
      carry_end1_r  <= carry_end;
      open_start1_r <= open_start;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r         <= marked;
    rank_r        <= rank;
    carried1_r    <= carried_count;
    carry_null1_r <= carry_null;
    open_rank1_r  <= open_rank;
  end

  // Gather the valid DWs to the front
  rx_fifo_dw_t [DWS-1:0] packed_dw;
  rx_mask_t              tag_valid;
  rx_rank_t              rank_wide;
  rx_select_t            pack_select;

  always_comb begin
    tag_valid = '0;
    rank_wide = '0;
    for (int pos = 0; pos < DWS; pos++) begin
      tag_valid[pos] = tag_r[pos].valid;
      rank_wide[pos][POS_W:0] = rank_r[pos];
    end
    pack_select = rank_select(tag_valid, rank_wide);
    packed_dw   = '0;
    for (int slot = 0; slot < DWS; slot++) begin
      for (int pos = 0; pos < DWS; pos++) begin
        packed_dw[slot] = packed_dw[slot] |
            ({$bits(rx_fifo_dw_t) {pack_select[slot][pos]}} & tag_r[pos]);
      end
    end
  end

  rx_fifo_dw_t [DWS-1:0] pack_r;
  logic        [POS_W:0] pack_count_r;
  logic        [POS_W:0] carried2_r;
  logic                  carry_end2_r;
  logic                  carry_null2_r;
  logic                  open_start2_r;
  logic        [POS_W:0] open_rank2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pack_count_r  <= '0;
      carry_end2_r  <= 1'b0;
      open_start2_r <= 1'b0;
    end else begin
      pack_count_r  <= count_r;
      carry_end2_r  <= carry_end1_r;
      open_start2_r <= open_start1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pack_r        <= packed_dw;
    carried2_r    <= carried1_r;
    carry_null2_r <= carry_null1_r;
    open_rank2_r  <= open_rank1_r;
  end

  // Take back a nullified frame that started in an earlier beat while its first row is still in
  // the staging rows or unread in the RAM. The staging rows go back to the copy taken at its
  // start, the rows written since are dropped, and its DWs at the front of this beat are skipped.
  rx_fifo_dw_t [    WIN-1:0] stage_r;
  logic        [  POS_W-1:0] fill_r;
  rx_fifo_dw_t [    DWS-1:0] snap_r;
  logic        [  POS_W-1:0] snap_fill_r;
  logic        [ ROWS_W-1:0] since_r;
  logic                      open_r;
  logic        [LEVEL_W-1:0] open_dws_r;
  logic        [ ROWS_W-1:0] rows_r;
  logic                      takeback;
  logic        [    POS_W:0] skip;
  logic        [    POS_W:0] add_count;
  rx_fifo_dw_t [    WIN-1:0] stage_base;
  logic        [  POS_W-1:0] fill_base;

  always_comb begin
    takeback = carry_end2_r && carry_null2_r && open_r && (since_r == '0 || rows_r > since_r);
    skip = takeback ? carried2_r : '0;
    add_count = pack_count_r - skip;
    stage_base = stage_r;
    fill_base = fill_r;
    if (takeback) begin
      stage_base = {{DWS{rx_fifo_dw_t'('0)}}, snap_r};
      fill_base  = snap_fill_r;
    end
  end

  // Append to the staging rows and write each full row. A beat without new DWs writes the
  // partial row, padded with invalid DWs, so the tail of a frame never waits for the next one.
  // While the bypass is ready, a beat that leaves no frame open writes its partial row at once.
  // Staging DWs at and above the fill are always invalid.
  rx_fifo_dw_t [  WIN-1:0] stage_add;
  logic        [POS_W+1:0] fill_sum;
  logic                    frame_open;
  logic                    bypass_ready;
  logic                    row_write;
  row_t                    row_data;
  rx_fifo_dw_t [  WIN-1:0] stage_nxt;
  logic        [POS_W-1:0] fill_nxt;

  always_comb begin
    stage_add = stage_base;
    for (int slot = 0; slot < WIN; slot++) begin
      int index;
      index = slot - int'(fill_base);
      if (slot >= int'(fill_base) && index < int'(add_count)) begin
        stage_add[slot] = pack_r[(index+int'(skip))%DWS];
      end
    end
    fill_sum   = (POS_W + 2)'(fill_base) + (POS_W + 2)'(add_count);
    frame_open = open_start2_r || (open_r && !carry_end2_r);
    row_write  = 1'b0;
    row_data   = stage_add[DWS-1:0];
    stage_nxt  = stage_add;
    fill_nxt   = fill_sum[POS_W-1:0];
    if (fill_sum >= (POS_W + 2)'(DWS)) begin
      row_write = 1'b1;
      stage_nxt = {{DWS{rx_fifo_dw_t'('0)}}, stage_add[WIN-1:DWS]};
    end else if (fill_sum != '0 && !takeback &&
                 (add_count == '0 || (bypass_ready && !frame_open))) begin
      row_write = 1'b1;
      stage_nxt = '0;
      fill_nxt  = '0;
    end
  end

  // Copy the staging row at the start of a frame that stays open past its beat
  logic        [POS_W+1:0] start_slot;
  rx_fifo_dw_t [  DWS-1:0] snap_nxt;

  always_comb begin
    start_slot = (POS_W + 2)'(fill_base) + (POS_W + 2)'(open_rank2_r - skip);
    for (int slot = 0; slot < DWS; slot++) begin
      if (start_slot >= (POS_W + 2)'(DWS)) begin
        snap_nxt[slot] = (slot + DWS < int'(start_slot)) ? stage_add[slot+DWS] : '0;
      end else begin
        snap_nxt[slot] = (slot < int'(start_slot)) ? stage_add[slot] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage_r     <= '0;
      fill_r      <= '0;
      snap_r      <= '0;
      snap_fill_r <= '0;
      since_r     <= '0;
      open_r      <= 1'b0;
      open_dws_r  <= '0;
    end else begin
      stage_r <= stage_nxt;
      fill_r  <= fill_nxt;
      if (open_start2_r) begin
        snap_r      <= snap_nxt;
        snap_fill_r <= POS_W'(start_slot);
        since_r     <= (start_slot < (POS_W + 2)'(DWS) && row_write) ? ROWS_W'(1) : '0;
        open_r      <= 1'b1;
        open_dws_r  <= LEVEL_W'(add_count) - LEVEL_W'(open_rank2_r - skip);
      end else if (carry_end2_r) begin
        open_r     <= 1'b0;
        open_dws_r <= '0;
      end else begin
        since_r    <= since_r + ROWS_W'(row_write);
        open_dws_r <= open_dws_r + LEVEL_W'(add_count);
      end
    end
  end

  // Row RAM, one bank per segment of the slot
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ROWS_W-1:0] rows_base;
  logic [ADDR_W-1:0] wr_addr_base;
  logic              wr_en;
  logic              rd_en;
  logic              overflow;
  logic              bypass;
  row_t              rd_row;

  always_comb begin
    rows_base = takeback ? rows_r - since_r : rows_r;
    wr_addr_base = wr_addr_r;
    if (takeback) begin
      wr_addr_base = (wr_addr_r >= ADDR_W'(since_r)) ? wr_addr_r - ADDR_W'(since_r) :
                     ADDR_W'(WORDS - int'(since_r)) + wr_addr_r;
    end
  end

  // Bypass the RAM while it holds no row and no read is in flight, so the row joins the
  // held rows behind every older one. The window must have room before the drain moves.
  assign bypass = row_write && bypass_ready;
  assign overflow = row_write && !bypass && int'(rows_base) == WORDS;
  assign wr_en = row_write && !bypass && !overflow;

  for (genvar bank = 0; bank < WIDTH; bank++) begin : g_bank
    kus_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(SEG_DWS * ENTRY_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr_base),
        .i_wr_data(row_data[bank*SEG_DWS+:SEG_DWS]),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr_r),
        .o_rd_data(rd_row[bank*SEG_DWS+:SEG_DWS])
    );
  end

  // Window of rows read back: the first two are drained, the others wait
  rx_fifo_dw_t [SLOTS-1:0][DWS-1:0] slot_r;
  logic        [      2:0]          held_r;
  logic        [      1:0]          inflight_r;
  logic        [POS_W-1:0]          ptr_r;
  logic                             rd_valid_r;

  assign bypass_ready = rows_base == '0 && !rd_valid_r && int'(held_r) < SLOTS;
  assign rd_en = rows_r != '0 && (int'(held_r) + int'(inflight_r)) < SLOTS;

  // Find the segment starts from the pointer on
  rx_fifo_dw_t [  WIN-1:0] window;
  logic        [  WIN-1:0] mark;
  logic        [  WIN-1:0] eop;
  logic        [WIN_W-1:0] avail;

  always_comb begin
    window = {slot_r[1], slot_r[0]};
    avail  = (held_r >= 3'd2) ? WIN_W'(WIN) : (held_r == 3'd1) ? WIN_W'(DWS) : '0;
    for (int pos = 0; pos < WIN; pos++) begin
      mark[pos] = window[pos].valid && window[pos].mark && pos >= int'(ptr_r) && pos < int'(avail);
      eop[pos]  = window[pos].valid && window[pos].eop && pos < int'(avail);
    end
  end

  // Rank the segment starts, and take up to the active lanes of segments. A segment is complete
  // once its end or its eighth DW is in the window.
  localparam int RANK_W = $clog2(WIDTH + 2);

  logic [WIDTH:0]            found;
  logic [WIDTH:0][WIN_W-1:0] start_pos;

  always_comb begin
    logic [RANK_W-1:0] seen;
    seen = '0;
    found = '0;
    start_pos = '0;
    for (int pos = 0; pos < WIN; pos++) begin
      for (int rank_index = 0; rank_index <= WIDTH; rank_index++) begin
        if (mark[pos] && int'(seen) == rank_index) begin
          found[rank_index] = 1'b1;
          start_pos[rank_index] = WIN_W'(pos);
        end
      end
      if (mark[pos] && int'(seen) <= WIDTH) begin
        seen = seen + 1'b1;
      end
    end
  end

  logic [WIDTH-1:0]            emit;
  logic [WIDTH-1:0][WIN_W-1:0] seg_first;
  logic [WIDTH-1:0][WIN_W-1:0] seg_last;
  logic [WIDTH-1:0]            seg_end;
  logic                        next_found;
  logic [WIN_W-1:0]            next_first;
  logic [WIN_W-1:0]            emit_dws;

  always_comb begin
    logic open;
    int   taken;
    open = 1'b1;
    taken = 0;
    emit = '0;
    seg_end = '0;
    emit_dws = '0;
    for (int lane = 0; lane < WIDTH; lane++) begin
      logic whole;
      seg_first[lane] = start_pos[lane];
      seg_last[lane]  = start_pos[lane] + WIN_W'(SEG_DWS - 1);
      for (int step = SEG_DWS - 1; step >= 0; step--) begin
        if (eop[(int'(start_pos[lane])+step)%WIN] && int'(start_pos[lane]) + step < WIN) begin
          seg_end[lane]  = 1'b1;
          seg_last[lane] = start_pos[lane] + WIN_W'(step);
        end
      end
      whole = seg_end[lane] || int'(start_pos[lane]) + SEG_DWS <= int'(avail);
      if (found[lane] && whole && open && lane < int'(i_lanes)) begin
        emit[lane] = 1'b1;
        emit_dws = emit_dws + (seg_last[lane] - seg_first[lane] + 1'b1);
        taken = lane + 1;
      end else begin
        open = 1'b0;
      end
    end
    next_found = found[taken];
    next_first = start_pos[taken];
  end

  // Move the pointer to the next start, and drop the first row once nothing in it is left
  logic             shift;
  logic             clear;
  logic [POS_W-1:0] ptr_nxt;

  always_comb begin
    shift   = 1'b0;
    clear   = 1'b0;
    ptr_nxt = ptr_r;
    if (!next_found) begin
      clear   = held_r != '0;
      ptr_nxt = '0;
    end else if (next_first >= WIN_W'(DWS)) begin
      shift   = 1'b1;
      ptr_nxt = POS_W'(next_first - WIN_W'(DWS));
    end else begin
      ptr_nxt = POS_W'(next_first);
    end
  end

  // Load the rows: drop or shift, then take the row from the RAM or the bypass into the first
  // free slot
  logic        [      2:0]          held_nxt;
  rx_fifo_dw_t [SLOTS-1:0][DWS-1:0] slot_nxt;
  row_t                             load_row;

  assign load_row = rd_valid_r ? rd_row : row_data;

  always_comb begin
    logic [2:0] held;
    slot_nxt = slot_r;
    held = held_r;
    if (clear) begin
      // Nothing is left in the first two rows, so the waiting ones move to the front
      slot_nxt = {{DWS{rx_fifo_dw_t'('0)}}, {DWS{rx_fifo_dw_t'('0)}}, slot_r[3], slot_r[2]};
      held = (held_r > 3'd2) ? held_r - 3'd2 : 3'd0;
    end else if (shift) begin
      slot_nxt = {{DWS{rx_fifo_dw_t'('0)}}, slot_r[3], slot_r[2], slot_r[1]};
      held = held_r - 1'b1;
    end
    if ((rd_valid_r || bypass) && int'(held) < SLOTS) begin
      slot_nxt[held] = load_row;
      held = held + 1'b1;
    end
    held_nxt = held;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_r     <= '0;
      held_r     <= '0;
      inflight_r <= '0;
      rd_valid_r <= 1'b0;
      ptr_r      <= '0;
      wr_addr_r  <= '0;
      rd_addr_r  <= '0;
      rows_r     <= '0;
    end else begin
      slot_r     <= slot_nxt;
      held_r     <= held_nxt;
      inflight_r <= inflight_r + 2'(rd_en) - 2'(rd_valid_r);
      rd_valid_r <= rd_en;
      ptr_r      <= ptr_nxt;
      wr_addr_r  <= wr_addr_base;
      if (wr_en) begin
        wr_addr_r <= (int'(wr_addr_base) == WORDS - 1) ? '0 : wr_addr_base + 1'b1;
      end
      if (rd_en) begin
        rd_addr_r <= (int'(rd_addr_r) == WORDS - 1) ? '0 : rd_addr_r + 1'b1;
      end
      rows_r <= rows_base + ROWS_W'(wr_en) - ROWS_W'(rd_en);
    end
  end

  // Build the segments
  seg_t [WIDTH-1:0] seg_nxt;

  always_comb begin
    seg_nxt = '0;
    for (int lane = 0; lane < WIDTH; lane++) begin
      logic [WIN_W-1:0] span;
      span = seg_last[lane] - seg_first[lane];
      seg_nxt[lane].valid = emit[lane];
      seg_nxt[lane].sop = window[int'(seg_first[lane])%WIN].sop;
      seg_nxt[lane].eop = seg_end[lane];
      seg_nxt[lane].last_dw = seg_end[lane] ? 3'(span) : 3'd0;
      for (int step = 0; step < SEG_DWS; step++) begin
        if (step <= int'(span)) begin
          seg_nxt[lane].data[32*step+:32] = window[(int'(seg_first[lane])+step)%WIN].data;
          if (window[(int'(seg_first[lane])+step)%WIN].eop) begin
            seg_nxt[lane].nullify = window[(int'(seg_first[lane])+step)%WIN].nullify;
          end
        end
      end
    end
  end

  seg_t [WIDTH-1:0] seg_r;
  logic [WIDTH-1:0] seg_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seg_valid_r <= '0;
    end else begin
      seg_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    seg_r <= seg_nxt;
  end

  always_comb begin
    for (int lane = 0; lane < WIDTH; lane++) begin
      o_seg[lane] = seg_r[lane];
      o_seg[lane].valid = seg_valid_r[lane];
    end
  end

  // Count the DWs held, from the gather stage to the drain
  logic [LEVEL_W-1:0] level_r;
  logic               overflow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      level_r    <= '0;
      overflow_r <= 1'b0;
    end else begin
      level_r <= level_r + LEVEL_W'(add_count) - LEVEL_W'(emit_dws) - (takeback ? open_dws_r : '0);
      overflow_r <= overflow;
    end
  end

  assign o_level    = level_r;
  assign o_overflow = overflow_r;

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !overflow);

  a_window_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      int'(held_r) + int'(inflight_r) <= SLOTS);

  a_bypass_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bypass |-> rows_r == '0 && inflight_r == '0 && !rd_en);

  a_bypass_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bypass |-> !wr_en && !rd_valid_r && int'(held_r) < SLOTS);

  a_bypass_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) bypass |=> held_r != '0);

  a_partial_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      row_write && fill_sum < (POS_W + 2)'(DWS) && add_count != '0 |-> bypass && !frame_open);

  a_output_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (seg_valid_r & (seg_valid_r + 1'b1)) == '0);

endmodule
