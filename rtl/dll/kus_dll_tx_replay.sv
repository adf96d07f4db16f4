// Replay reader of the transmit data link layer

module kus_dll_tx_replay
  import kus_pkg::seg_t;
  import kus_pkg::SEG_BITS;
  import kus_crc_pkg::*;
#(
    parameter int WIDTH = 4,
    parameter int RB_BANK_WORDS = 256,
    parameter int PTR_W = 11,
    localparam int RB_ADDR_W = $clog2(RB_BANK_WORDS)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic [      2:0]                i_lanes,
    input  logic                            i_start,
    input  logic [PTR_W-1:0]                i_start_pos,
    input  logic [PTR_W-1:0]                i_end_pos,
    input  logic                            i_inhibit,
    output logic [WIDTH-1:0]                o_rd_en,
    output logic [WIDTH-1:0][RB_ADDR_W-1:0] o_rd_addr,
    input  logic [WIDTH-1:0][ SEG_BITS-1:0] i_rd_data,
    output logic                            o_head_valid,
    output seg_t [WIDTH-1:0]                o_head,
    input  logic                            i_pop,
    output logic                            o_busy
);

  localparam int DEPTH = 4;
  localparam int CNT_W = $clog2(WIDTH + 1);
  localparam int LANE_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  typedef logic [5:0] spos_t;
  typedef spos_t [WIDTH:0] chain_t;

  logic                                      active_r;
  logic  [          PTR_W-1:0]               rd_ptr_r;
  logic  [          PTR_W-1:0]               left_r;
  logic                                      read1_r;
  logic  [          CNT_W-1:0]               count1_r;
  logic  [         LANE_W-1:0]               rot1_r;
  logic                                      read2_r;
  logic  [          CNT_W-1:0]               count2_r;
  logic  [          WIDTH-1:0][SEG_BITS-1:0] data2_r;
  spos_t [          WIDTH-1:0]               next2_r;
  logic  [          WIDTH-1:0][         2:0] last_dw2_r;
  logic  [                4:0]               frame_left_r;
  logic  [                2:0]               frame_last_dw_r;
  logic                                      fifo_full;
  logic                                      fifo_empty;
  logic  [$clog2(DEPTH+1)-1:0]               fifo_count;

  // Lane of a buffer position
  // A lane or bank takes the low bits of the position only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LANE_W-1:0] pos_lane(logic [PTR_W-1:0] pos, logic [2:0] lanes);
    return LANE_W'(pos) & LANE_W'(lanes - 3'd1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank word of a buffer position
  function automatic logic [RB_ADDR_W-1:0] pos_word(logic [PTR_W-1:0] pos, logic [2:0] lanes);
    return RB_ADDR_W'(pos >> ((lanes == 3'd4) ? 2 : (lanes == 3'd2) ? 1 : 0));
  endfunction

  // Issue reads while the FIFO has room for everything in flight
  // The segments left to read are counted down in a register, and a read in the cycle of a flush
  // is let through, because only the read pipeline behind it is cleared. Both keep the RAM pins
  // off the late inputs and the subtract.
  logic [CNT_W-1:0] read_count;
  logic             issue;
  logic [      3:0] room_used;

  assign room_used = 4'(fifo_count) + 4'(read1_r) + 4'(read2_r);
  assign issue = active_r && (left_r != '0) && (room_used < 4'(DEPTH)) && !i_inhibit;

  always_comb begin
    read_count = i_lanes[CNT_W-1:0];
    if (left_r < PTR_W'(i_lanes)) begin
      read_count = CNT_W'(left_r);
    end
  end

  always_comb begin
    o_rd_en   = '0;
    o_rd_addr = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (issue && slot < int'(read_count)) begin
        o_rd_en[pos_lane(rd_ptr_r+PTR_W'(slot), i_lanes)] = 1'b1;
        o_rd_addr[pos_lane(rd_ptr_r+PTR_W'(slot), i_lanes)] =
            pos_word(rd_ptr_r + PTR_W'(slot), i_lanes);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r <= 1'b0;
      rd_ptr_r <= '0;
      left_r   <= '0;
      read1_r  <= 1'b0;
      count1_r <= '0;
      rot1_r   <= '0;
    end else begin
      if (active_r && !o_busy) begin
        active_r <= 1'b0;
      end
      if (i_start) begin
        active_r <= 1'b1;
        rd_ptr_r <= i_start_pos;
        left_r   <= i_end_pos - i_start_pos;
      end else if (issue) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(read_count);
        left_r   <= left_r - PTR_W'(read_count);
      end
      read1_r  <= issue;
      count1_r <= read_count;
      rot1_r   <= pos_lane(rd_ptr_r, i_lanes);
    end
  end

  // Put the lanes back into segment order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read2_r  <= 1'b0;
      count2_r <= '0;
    end else begin
      read2_r  <= read1_r;
      count2_r <= count1_r;
    end
  end

  // Size a frame that would start at each segment as the data is registered
  logic [WIDTH-1:0][SEG_BITS-1:0] data_rot;

  always_comb begin
    data_rot = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int lane = 0; lane < WIDTH; lane++) begin
        if (((rot1_r + LANE_W'(slot)) & LANE_W'(i_lanes - 3'd1)) == LANE_W'(lane)) begin
          data_rot[slot] = i_rd_data[lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data2_r <= data_rot;
    for (int slot = 0; slot < WIDTH; slot++) begin
      next2_r[slot]    <= spos_t'(slot) + spos_t'(frame_segs(data_rot[slot][23:16]));
      last_dw2_r[slot] <= data_rot[slot][18:16] - 3'd1;
    end
  end

  // Rebuild the markers from each framing DW
  // The starts of a beat follow each other through the next-start table, so the chain holds a
  // mux per start and no add.
  seg_t   [WIDTH-1:0] rebuilt;
  logic   [      4:0] left_nxt;
  logic   [      2:0] last_dw_nxt;
  chain_t             start_at;
  spos_t              beat_count;
  spos_t              beyond;

  function automatic chain_t chain_of(spos_t first, spos_t [WIDTH-1:0] next);
    chain_t chain;
    chain[0] = first;
    for (int step = 0; step < WIDTH; step++) begin
      chain[step+1] = chain[step];
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (chain[step] == spos_t'(slot)) begin
          chain[step+1] = next[slot];
        end
      end
    end
    return chain;
  endfunction

  assign beat_count = read2_r ? spos_t'(count2_r) : '0;
  assign start_at   = chain_of(spos_t'(frame_left_r), next2_r);

  // Carry the distance from the end of the beat to the first start beyond it
  always_comb begin
    beyond = start_at[WIDTH];
    for (int step = WIDTH; step >= 0; step--) begin
      if (start_at[step] >= beat_count) begin
        beyond = start_at[step];
      end
    end
    left_nxt = 5'(beyond - beat_count);
    last_dw_nxt = frame_last_dw_r;
    for (int step = 0; step < WIDTH; step++) begin
      if (start_at[step] < beat_count) begin
        last_dw_nxt = last_dw2_r[start_at[step][LANE_W-1:0]];
      end
    end
  end

  // Mark the starts and ends of the beat
  always_comb begin
    rebuilt = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      logic ended;
      ended = 1'b0;
      if (spos_t'(slot) < beat_count) begin
        rebuilt[slot].valid = 1'b1;
        rebuilt[slot].data  = data2_r[slot];
        for (int step = 0; step < WIDTH; step++) begin
          if (start_at[step] == spos_t'(slot)) begin
            rebuilt[slot].sop = 1'b1;
          end
        end
        if (start_at[0] == spos_t'(slot + 1)) begin
          ended = 1'b1;
          rebuilt[slot].eop = 1'b1;
          rebuilt[slot].last_dw = frame_last_dw_r;
        end
        for (int step = 1; step <= WIDTH; step++) begin
          if (!ended && start_at[step] == spos_t'(slot + 1)) begin
            ended = 1'b1;
            rebuilt[slot].eop = 1'b1;
            rebuilt[slot].last_dw = last_dw2_r[start_at[step-1][LANE_W-1:0]];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      frame_left_r    <= '0;
      frame_last_dw_r <= '0;
    end else begin
      frame_left_r    <= left_nxt;
      frame_last_dw_r <= last_dw_nxt;
    end
  end

  // Beats ready for the arbiter, one FIFO per segment so that none holds a memory too wide
  logic [WIDTH-1:0]                      seg_full;
  logic [WIDTH-1:0]                      seg_empty;
  logic [WIDTH-1:0][$clog2(DEPTH+1)-1:0] seg_count;

  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_fifo
    kus_fifo #(
        .DEPTH  (DEPTH),
        .WIDTH  ($bits(seg_t)),
        .USE_RAM(1'b0)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n && !i_flush),
        .i_push (read2_r),
        .i_data (rebuilt[slot]),
        .o_full (seg_full[slot]),
        .i_pop  (i_pop),
        .o_data (o_head[slot]),
        .o_empty(seg_empty[slot]),
        .o_count(seg_count[slot])
    );
  end

  assign fifo_full = seg_full[0];
  assign fifo_empty = seg_empty[0];
  assign fifo_count = seg_count[0];

  assign o_head_valid = !fifo_empty;
  assign o_busy = active_r && ((left_r != '0) || read1_r || read2_r || !fifo_empty);

  // Assertions
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) read2_r |-> !fifo_full);

  a_fifos_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   seg_empty == {WIDTH{seg_empty[0]}} && seg_full == {WIDTH{seg_full[0]}} &&
                   seg_count == {WIDTH{seg_count[0]}});

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> !fifo_empty);

  a_frame_has_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   read2_r && count2_r != '0 && frame_left_r == '0 |-> next2_r[0] != '0);

  a_frame_starts_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !o_busy);

endmodule
