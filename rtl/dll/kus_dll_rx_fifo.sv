// Receive FIFO

module kus_dll_rx_fifo
  import kus_pkg::*;
  import kus_dll_rx_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int WORDS = 64,
    localparam int DWS = WIDTH * SEG_DWS,
    localparam int LEVEL_W = $clog2(WORDS * DWS + 1),
    localparam int COUNT_W = 16
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic   [        2:0] i_lanes,
    input  logic                 i_flush,
    input  rx_dw_t [    DWS-1:0] i_rx,
    output seg_t   [  WIDTH-1:0] o_seg,
    output logic   [LEVEL_W-1:0] o_level,
    output logic                 o_overflow,
    output logic   [COUNT_W-1:0] o_overflow_count
);

  localparam int POS_W = $clog2(DWS);
  localparam int WIN = 2 * DWS;
  localparam int WIN_W = $clog2(WIN) + 1;
  localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int ROWS_W = $clog2(WORDS + 1);
  // Rows held after the RAM: two drained, three more for the reads in flight, which take three
  // cycles from the decision to the held rows
  localparam int SLOTS = 5;
  localparam int FLIGHT_W = $clog2(SLOTS + 1);
  localparam int ENTRY_BITS = $bits(rx_fifo_dw_t);
  localparam int RANK_W = $clog2(WIN + WIDTH + 1);

  typedef rx_fifo_dw_t [DWS-1:0] row_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef rank_t [DWS-1:0] ranks_t;

  // Take the segment starts of a row
  function automatic logic [DWS-1:0] start_marks(row_t row);
    logic [DWS-1:0] marks;
    for (int pos = 0; pos < DWS; pos++) begin
      marks[pos] = row[pos].valid && row[pos].mark;
    end
    return marks;
  endfunction

  // Rank the segment starts of a row by the starts below them
  function automatic ranks_t start_ranks(logic [DWS-1:0] marks);
    ranks_t sum;
    ranks_t sum_next;
    ranks_t ranks;
    for (int pos = 0; pos < DWS; pos++) begin
      sum[pos] = rank_t'(marks[pos]);
    end
    for (int span = 1; span < DWS; span = 2 * span) begin
      sum_next = sum;
      for (int pos = span; pos < DWS; pos++) begin
        sum_next[pos] = sum[pos] + sum[pos-span];
      end
      sum = sum_next;
    end
    ranks[0] = '0;
    for (int pos = 1; pos < DWS; pos++) begin
      ranks[pos] = sum[pos-1];
    end
    return ranks;
  endfunction

  // Count the segment starts of a row from its ranks
  function automatic rank_t start_count(ranks_t ranks, logic [DWS-1:0] marks);
    return ranks[DWS-1] + rank_t'(marks[DWS-1]);
  endfunction

  // Take the lane count from a register, as it changes only while the link is down
  logic [2:0] lanes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_r <= '0;
    end else begin
      lanes_r <= i_lanes;
    end
  end

  // Mark and gather the admitted DWs
  rx_fifo_dw_t [DWS-1:0] pack_r;
  logic        [POS_W:0] pack_count_r;
  logic        [POS_W:0] carried2_r;
  logic        [POS_W:0] back_count2_r;
  logic                  carry_end2_r;
  logic                  carry_null2_r;
  logic                  open_start2_r;
  logic        [POS_W:0] open_rank2_r;
  logic                  gather_busy;

  kus_dll_rx_fifo_gather #(
      .WIDTH(WIDTH)
  ) u_gather (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lanes     (lanes_r),
      .i_flush     (i_flush),
      .i_rx        (i_rx),
      .o_pack      (pack_r),
      .o_count     (pack_count_r),
      .o_back_count(back_count2_r),
      .o_carried   (carried2_r),
      .o_carry_end (carry_end2_r),
      .o_carry_null(carry_null2_r),
      .o_open_start(open_start2_r),
      .o_open_rank (open_rank2_r),
      .o_busy      (gather_busy)
  );

  // Take back a nullified frame that started in an earlier beat while its first row is still in
  // the staging rows or unread in the RAM. The staging rows go back to the copy taken at its
  // start, the rows written since are dropped, and its DWs at the front of this beat are skipped.
  rx_fifo_dw_t [    WIN-1:0] stage_r;
  logic                      head_r;
  logic        [  POS_W-1:0] fill_r;
  rx_fifo_dw_t [    DWS-1:0] snap_r;
  logic        [  POS_W-1:0] snap_fill_r;
  logic        [ ROWS_W-1:0] since_r;
  logic signed [   ROWS_W:0] ahead_r;
  logic                      open_r;
  logic        [LEVEL_W-1:0] open_dws_r;
  logic        [ ROWS_W-1:0] rows_r;
  logic                      takeback;
  logic        [    POS_W:0] skip;
  logic        [    POS_W:0] add_count;
  rx_fifo_dw_t [    WIN-1:0] stage_base;
  logic        [  POS_W-1:0] fill_base;

  // Work out both cases ahead of the decision, which compares the row counts
  logic        [  POS_W-1:0] rotate;
  logic        [  POS_W+1:0] fill_sum;

  always_comb begin
    takeback = carry_end2_r && carry_null2_r && open_r && (since_r == '0 || ahead_r > 0);
    skip = takeback ? carried2_r : '0;
    add_count = takeback ? back_count2_r : pack_count_r;
    rotate = takeback ? snap_fill_r - POS_W'(carried2_r) : fill_r;
    fill_sum = takeback ? (POS_W + 2)'(snap_fill_r) + (POS_W + 2)'(back_count2_r) :
                          (POS_W + 2)'(fill_r) + (POS_W + 2)'(pack_count_r);
    stage_base = stage_r;
    fill_base = fill_r;
    if (takeback) begin
      stage_base[head_r*DWS+:DWS] = snap_r;
      fill_base = snap_fill_r;
    end
  end

  // Append to the staging rows and write each full row. A beat without new DWs writes the
  // partial row, padded with invalid DWs, so the tail of a frame never waits for the next one.
  // While the bypass is ready, a beat that leaves no frame open writes its partial row at once.
  // A partial row is never written while a frame is open, because the drain cannot rejoin a
  // segment split by the padding. An idle beat inside a TLP, from a link slower than the slot,
  // therefore leaves the staging rows as they are.
  // The two staging rows form a ring that starts at the head row, and the fill alone tells which
  // DWs are valid, so that the decision to write a row selects no staging DW.
  rx_fifo_dw_t [  WIN-1:0] stage_add;
  logic                    frame_open;
  logic                    bypass_ready;
  logic                    row_write;
  row_t                    row_data;
  rx_fifo_dw_t [  WIN-1:0] stage_nxt;
  logic        [POS_W-1:0] fill_nxt;

  logic                    head_nxt;

  always_comb begin
    stage_add = stage_base;
    for (int slot = 0; slot < WIN; slot++) begin
      logic [POS_W-1:0] index;
      logic [  POS_W:0] place;
      index = POS_W'(slot) - rotate;
      place = {slot[POS_W] ^ head_r, slot[POS_W-1:0]};
      if (int'(place) >= int'(fill_base) && int'(place) < int'(fill_base) + int'(add_count)) begin
        stage_add[slot] = pack_r[index];
      end
    end
    frame_open = open_start2_r || (open_r && !carry_end2_r);
    row_data   = stage_add[head_r*DWS+:DWS];
    for (int pos = 0; pos < DWS; pos++) begin
      row_data[pos].valid = row_data[pos].valid && pos < int'(fill_sum);
    end
    row_write = 1'b0;
    stage_nxt = stage_add;
    head_nxt  = head_r;
    fill_nxt  = fill_sum[POS_W-1:0];
    if (fill_sum >= (POS_W + 2)'(DWS)) begin
      row_write = 1'b1;
      head_nxt  = !head_r;
    end else if (fill_sum != '0 && !takeback && !frame_open &&
                 (add_count == '0 || bypass_ready)) begin
      row_write = 1'b1;
      fill_nxt  = '0;
    end
  end

  // Take the segment starts of the row written for both outcomes of the take-back decision, as
  // the append above places them, and rank each. The decision then selects ready ranks, because
  // the rank tree behind the staging rows would not fit in the cycle.
  logic   [DWS-1:0] pack_marks;
  logic   [DWS-1:0] keep_marks;
  logic   [DWS-1:0] back_marks;
  logic   [DWS-1:0] bypass_marks;
  ranks_t           keep_ranks;
  ranks_t           back_ranks;
  ranks_t           bypass_ranks;
  rank_t            bypass_count;

  always_comb begin
    logic [POS_W-1:0] back_rotate;
    logic [  DWS-1:0] keep_base;
    logic [  DWS-1:0] back_base;
    back_rotate = snap_fill_r - POS_W'(carried2_r);
    pack_marks  = start_marks(pack_r);
    keep_base   = start_marks(stage_r[head_r*DWS+:DWS]);
    back_base   = start_marks(snap_r);
    for (int pos = 0; pos < DWS; pos++) begin
      logic [POS_W-1:0] keep_index;
      logic [POS_W-1:0] back_index;
      keep_index = POS_W'(pos) - fill_r;
      back_index = POS_W'(pos) - back_rotate;
      if (pos >= int'(fill_r) && pos < int'(fill_r) + int'(pack_count_r)) begin
        keep_marks[pos] = pack_marks[keep_index];
      end else begin
        keep_marks[pos] = keep_base[pos] && pos < int'(fill_r) + int'(pack_count_r);
      end
      if (pos >= int'(snap_fill_r) && pos < int'(snap_fill_r) + int'(back_count2_r)) begin
        back_marks[pos] = pack_marks[back_index];
      end else begin
        back_marks[pos] = back_base[pos] && pos < int'(snap_fill_r) + int'(back_count2_r);
      end
    end
    keep_ranks = start_ranks(keep_marks);
    back_ranks = start_ranks(back_marks);
    bypass_marks = takeback ? back_marks : keep_marks;
    bypass_ranks = takeback ? back_ranks : keep_ranks;
    bypass_count = takeback ? start_count(back_ranks, back_marks) :
        start_count(keep_ranks, keep_marks);
  end

  // Copy the staging row at the start of a frame that stays open past its beat
  logic        [POS_W+1:0] start_slot;
  rx_fifo_dw_t [  DWS-1:0] snap_nxt;

  always_comb begin
    start_slot = (POS_W + 2)'(fill_base) + (POS_W + 2)'(open_rank2_r - skip);
    if (start_slot >= (POS_W + 2)'(DWS)) begin
      snap_nxt = stage_add[!head_r*DWS+:DWS];
    end else begin
      snap_nxt = stage_add[head_r*DWS+:DWS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r      <= 1'b0;
      fill_r      <= '0;
      snap_fill_r <= '0;
      since_r     <= '0;
      open_r      <= 1'b0;
      open_dws_r  <= '0;
    end else begin
      head_r <= head_nxt;
      fill_r <= fill_nxt;
      if (open_start2_r) begin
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

  always_ff @(posedge i_clk) begin
    stage_r <= stage_nxt;
    if (open_start2_r) begin
      snap_r <= snap_nxt;
    end
  end

  // Row RAM, one bank per segment of the slot
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ROWS_W-1:0] rows_base;
  logic [ADDR_W-1:0] wr_addr_base;
  logic [ADDR_W-1:0] wr_addr_step;
  logic              rows_empty;
  logic              rows_full;
  logic              wr_en;
  logic              rd_en;
  logic              overflow;
  logic              bypass;
  row_t              rd_row;

  // Rewind the row count and the write address by the rows of a frame taken back, in parallel
  // with the decision, and step the address ahead of the write enable
  always_comb begin
    logic [ROWS_W-1:0] rows_back;
    logic [ADDR_W-1:0] addr_back;
    rows_back = ROWS_W'(ahead_r);
    addr_back = (wr_addr_r >= ADDR_W'(since_r)) ? wr_addr_r - ADDR_W'(since_r) :
                ADDR_W'(WORDS - int'(since_r)) + wr_addr_r;
    rows_base = takeback ? rows_back : rows_r;
    rows_empty = takeback ? rows_back == '0 : rows_r == '0;
    rows_full = takeback ? since_r == '0 && int'(rows_r) == WORDS : int'(rows_r) == WORDS;
    wr_addr_base = takeback ? addr_back : wr_addr_r;
    if (takeback) begin
      wr_addr_step = (int'(addr_back) == WORDS - 1) ? '0 : addr_back + 1'b1;
    end else begin
      wr_addr_step = (int'(wr_addr_r) == WORDS - 1) ? '0 : wr_addr_r + 1'b1;
    end
  end

  // Keep the rows in the RAM ahead of the rows of the open frame beside the two counts, so that
  // the take-back decision starts from registers
  logic        [ROWS_W-1:0] rows_nxt;
  logic signed [  ROWS_W:0] ahead_nxt;

  always_comb begin
    logic first_written;
    first_written = start_slot < (POS_W + 2)'(DWS) && row_write;
    rows_nxt = wr_en ? rows_base + 1'b1 - ROWS_W'(rd_en) : rows_base - ROWS_W'(rd_en);
    if (open_start2_r) begin
      ahead_nxt = $signed({1'b0, rows_nxt}) - $signed((ROWS_W + 1)'(first_written));
    end else begin
      ahead_nxt = ahead_r + $signed((ROWS_W + 1)'(wr_en)) - $signed((ROWS_W + 1)'(rd_en)) -
          $signed((ROWS_W + 1)'(row_write && !carry_end2_r));
    end
  end

  // Bypass the RAM while it holds no row and no read is in flight, so the row joins the
  // held rows behind every older one. The window must have room before the drain moves.
  assign bypass = row_write && bypass_ready;
  assign overflow = row_write && !bypass && rows_full;
  assign wr_en = row_write && !bypass && !overflow;

  // Write the RAM a cycle after the decision, from registers that drive nothing else, because the
  // write enable and the data load every macro of the banks. The readable rows leave out the row
  // still in these registers.
  logic              wr_pending_r;
  logic [ROWS_W-1:0] readable_r;
  logic [ADDR_W-1:0] wr_at_r;
  row_t              wr_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_pending_r <= 1'b0;
    end else begin
      wr_pending_r <= wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_at_r  <= wr_addr_base;
    wr_row_r <= row_data;
  end

  // Start each read a cycle after the decision for the same reason, so a read takes two cycles
  logic              rd_go_r;
  logic [ADDR_W-1:0] rd_at_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_go_r <= 1'b0;
    end else begin
      rd_go_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_at_r <= rd_addr_r;
  end

  for (genvar bank = 0; bank < WIDTH; bank++) begin : g_bank
    kus_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(SEG_DWS * ENTRY_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (wr_pending_r),
        .i_wr_addr(wr_at_r),
        .i_wr_data(wr_row_r[bank*SEG_DWS+:SEG_DWS]),
        .i_rd_en  (rd_go_r),
        .i_rd_addr(rd_at_r),
        .o_rd_data(rd_row[bank*SEG_DWS+:SEG_DWS])
    );
  end

  // Rows read back and their drain
  logic [FLIGHT_W-1:0]      inflight_r;
  logic                     rd_valid_r;
  logic [         2:0]      held;
  row_t                     load_row;
  seg_t [   WIDTH-1:0]      seg_out;
  logic [   WIDTH-1:0][3:0] seg_dws;

  assign bypass_ready = rows_empty && inflight_r == '0 && int'(held) < SLOTS;
  assign rd_en = readable_r != '0 && (int'(held) + int'(inflight_r)) < SLOTS;
  assign load_row = rd_valid_r ? rd_row : row_data;

  // Rank the row read back, and take the ranks of the bypass otherwise
  logic   [DWS-1:0] read_marks;
  ranks_t           read_ranks;
  ranks_t           load_ranks;
  rank_t            load_count;

  always_comb begin
    read_marks = start_marks(rd_row);
    read_ranks = start_ranks(read_marks);
    load_ranks = rd_valid_r ? read_ranks : bypass_ranks;
    load_count = rd_valid_r ? start_count(read_ranks, read_marks) : bypass_count;
  end

  kus_dll_rx_fifo_drain #(
      .WIDTH(WIDTH),
      .SLOTS(SLOTS)
  ) u_drain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lanes     (lanes_r),
      .i_flush     (i_flush),
      .i_load      (rd_valid_r || bypass),
      .i_load_row  (load_row),
      .i_load_ranks(load_ranks),
      .i_load_count(load_count),
      .o_held      (held),
      .o_seg       (seg_out),
      .o_seg_dws   (seg_dws)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      inflight_r <= '0;
      rd_valid_r <= 1'b0;
      wr_addr_r  <= '0;
      rd_addr_r  <= '0;
      rows_r     <= '0;
      readable_r <= '0;
      ahead_r    <= '0;
    end else begin
      inflight_r <= inflight_r + FLIGHT_W'(rd_en) - FLIGHT_W'(rd_valid_r);
      rd_valid_r <= rd_go_r;
      wr_addr_r  <= wr_en ? wr_addr_step : wr_addr_base;
      if (rd_en) begin
        rd_addr_r <= (int'(rd_addr_r) == WORDS - 1) ? '0 : rd_addr_r + 1'b1;
      end
      rows_r     <= rows_nxt;
      readable_r <= rows_base - ROWS_W'(rd_en);
      ahead_r    <= ahead_nxt;
    end
  end

  assign o_seg = seg_out;

  // Count the DWs held, from the gather stage to the drain. The register counts the segments of
  // the output register as well, so that the drain does not wait for the sum of its lanes.
  logic [LEVEL_W-1:0] level_r;
  logic               overflow_r;
  logic [  WIN_W-1:0] out_dws;
  logic [LEVEL_W-1:0] lost_dws;

  // Take the DWs of a lost row off the count: a row holds a whole row or the staged DWs
  assign lost_dws = (fill_sum >= (POS_W + 2)'(DWS)) ? LEVEL_W'(DWS) : LEVEL_W'(fill_sum);

  always_comb begin
    out_dws = '0;
    for (int lane = 0; lane < WIDTH; lane++) begin
      out_dws = out_dws + WIN_W'(seg_dws[lane]);
    end
  end

  // Find the FIFO empty from the gather stage to the output. The count is exact until a row is
  // lost, and a lost row can leave DWs that no segment takes, so the count restarts from zero
  // whenever the FIFO is empty.
  logic empty;

  always_comb begin
    empty = pack_count_r == '0 && fill_r == '0 && rows_r == '0 && inflight_r == '0 &&
        held == '0 && !gather_busy;
    for (int lane = 0; lane < WIDTH; lane++) begin
      empty = empty && !seg_out[lane].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      level_r    <= '0;
      overflow_r <= 1'b0;
    end else if (empty) begin
      level_r    <= '0;
      overflow_r <= 1'b0;
    end else begin
      level_r <= level_r + LEVEL_W'(add_count) - LEVEL_W'(out_dws) - (takeback ? open_dws_r : '0) -
          (overflow ? lost_dws : '0);
      overflow_r <= overflow;
    end
  end

  // Count the rows lost, saturating
  logic [COUNT_W-1:0] overflow_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_count_r <= '0;
    end else if (overflow_r && overflow_count_r != '1) begin
      overflow_count_r <= overflow_count_r + 1'b1;
    end
  end

  assign o_level          = level_r - LEVEL_W'(out_dws);
  assign o_overflow       = overflow_r;
  assign o_overflow_count = overflow_count_r;

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !overflow);

  a_level_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      empty && overflow_count_r == '0 |-> level_r == '0);

  a_rows_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) open_r |-> ahead_r == $signed(
      {1'b0, rows_r}
  ) - $signed(
      {1'b0, since_r}
  ));

  a_readable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      readable_r == rows_r - ROWS_W'(wr_pending_r));

  a_window_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      int'(held) + int'(inflight_r) <= SLOTS);

  a_bypass_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bypass |-> rows_r == '0 && inflight_r == '0 && !rd_en);

  a_bypass_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bypass |-> !wr_en && !rd_valid_r && int'(held) < SLOTS);

  // A flush pulse from a register has already fallen when the next cycle is checked, so the
  // implication leaves out the cycle of a flush
  a_bypass_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bypass && !i_flush |=> held != '0);

  a_bypass_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bypass |-> bypass_marks == start_marks(row_data));

  a_partial_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      row_write && fill_sum < (POS_W + 2)'(DWS) |-> !frame_open);

  a_partial_with_data_bypassed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      row_write && fill_sum < (POS_W + 2)'(DWS) && add_count != '0 |-> bypass);

endmodule
