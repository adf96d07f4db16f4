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

  localparam int DEPTH = 5;
  localparam int CNT_W = $clog2(WIDTH + 1);
  localparam int LANE_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  typedef logic [5:0] spos_t;

  logic                                      active_r;
  logic  [          PTR_W-1:0]               rd_ptr_r;
  logic  [          PTR_W-1:0]               left_r;
  logic                                      read0_r;
  logic  [          CNT_W-1:0]               count0_r;
  logic  [         LANE_W-1:0]               rot0_r;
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

  assign room_used = 4'(fifo_count) + 4'(read0_r) + 4'(read1_r) + 4'(read2_r);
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
      read0_r  <= 1'b0;
      count0_r <= '0;
      rot0_r   <= '0;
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
      read0_r  <= issue;
      count0_r <= read_count;
      rot0_r   <= pos_lane(rd_ptr_r, i_lanes);
      read1_r  <= read0_r;
      count1_r <= count0_r;
      rot1_r   <= rot0_r;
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

  // Take the size of a frame that would start at each segment from its framing DW, where the
  // transmitter stored it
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
      next2_r[slot]    <= spos_t'(slot) + spos_t'(data_rot[slot][31:27]);
      last_dw2_r[slot] <= data_rot[slot][18:16] - 3'd1;
    end
  end

  // Rebuild the markers from each framing DW
  // The frame carried from the last beat either ends in this beat, so that the next start falls on
  // one of its WIDTH slots, or passes it whole. The starts and ends that follow from each entry slot
  // are worked out from the stage registers alone, so the loop through frame_left_r holds only the
  // choice of entry slot and the count-down of a frame that passes the beat.
  seg_t [WIDTH-1:0]                 rebuilt;
  logic [      4:0]                 left_nxt;
  logic [      2:0]                 last_dw_nxt;
  logic [      3:0]                 beat_count;
  logic [WIDTH-1:0]                 in_beat;
  logic [WIDTH-1:0][  WIDTH:0]      succ;
  logic [WIDTH-1:0]                 leaves;
  logic [WIDTH-1:0][      4:0]      rest;
  logic [WIDTH-1:0][WIDTH-1:0]      entry_sop;
  logic [WIDTH-1:0][WIDTH-1:0]      entry_eop;
  logic [WIDTH-1:0][WIDTH-1:0][2:0] entry_last_dw;
  logic [WIDTH-1:0][      4:0]      entry_left;
  logic [WIDTH-1:0][      2:0]      entry_carry_dw;
  logic [WIDTH-1:0]                 entered;
  logic                             passes;

  assign beat_count = read2_r ? 4'(count2_r) : '0;

  // Decode where each frame that would start at a slot ends
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      in_beat[slot] = 4'(slot) < beat_count;
      leaves[slot]  = next2_r[slot] >= spos_t'(beat_count);
      rest[slot]    = 5'(next2_r[slot] - spos_t'(beat_count));
      for (int pos = 0; pos <= WIDTH; pos++) begin
        succ[slot][pos] = (pos > slot) && (next2_r[slot] == spos_t'(pos));
      end
    end
  end

  // Follow the starts from every entry slot
  always_comb begin
    entry_sop      = '0;
    entry_eop      = '0;
    entry_last_dw  = '0;
    entry_left     = '0;
    entry_carry_dw = '0;
    for (int first = 0; first < WIDTH; first++) begin
      entry_sop[first][first] = 1'b1;
      for (int pos = first + 1; pos < WIDTH; pos++) begin
        for (int slot = first; slot < pos; slot++) begin
          if (entry_sop[first][slot] && succ[slot][pos]) begin
            entry_sop[first][pos] = 1'b1;
          end
        end
      end
      entry_sop[first] = entry_sop[first] & in_beat;
      for (int slot = first; slot < WIDTH; slot++) begin
        for (int pos = slot + 1; pos <= WIDTH; pos++) begin
          if (entry_sop[first][slot] && succ[slot][pos] && in_beat[pos-1]) begin
            entry_eop[first][pos-1] = 1'b1;
            entry_last_dw[first][pos-1] = last_dw2_r[slot];
          end
        end
        if (entry_sop[first][slot] && leaves[slot]) begin
          entry_left[first] = rest[slot];
          entry_carry_dw[first] = last_dw2_r[slot];
        end
      end
    end
  end

  // Choose the entry slot, or count down a frame that passes the beat
  always_comb begin
    for (int first = 0; first < WIDTH; first++) begin
      entered[first] = (frame_left_r == 5'(first)) && in_beat[first];
    end
    passes = entered == '0;
    left_nxt = passes ? frame_left_r - 5'(beat_count) : '0;
    last_dw_nxt = passes ? frame_last_dw_r : '0;
    for (int first = 0; first < WIDTH; first++) begin
      if (entered[first]) begin
        left_nxt    = entry_left[first];
        last_dw_nxt = entry_carry_dw[first];
      end
    end
  end

  // Mark the starts and ends of the beat
  always_comb begin
    rebuilt = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (in_beat[slot]) begin
        rebuilt[slot].valid = 1'b1;
        rebuilt[slot].data  = data2_r[slot];
        for (int first = 0; first < WIDTH; first++) begin
          if (entered[first] && entry_sop[first][slot]) begin
            rebuilt[slot].sop = 1'b1;
          end
          if (entered[first] && entry_eop[first][slot]) begin
            rebuilt[slot].eop = 1'b1;
            rebuilt[slot].last_dw = entry_last_dw[first][slot];
          end
        end
        if (frame_left_r == 5'(slot + 1)) begin
          rebuilt[slot].eop = 1'b1;
          rebuilt[slot].last_dw = frame_last_dw_r;
        end
        // Clear the stored size, which the link must not see
        if (rebuilt[slot].sop) begin
          rebuilt[slot].data[31:27] = '0;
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

  // Beats ready for the arbiter
  // The data sit in a ring read through a pointer. The head markers are kept in two registers, one
  // loaded with the head if nothing is popped and the other with the head after a pop, and a
  // select bit names the head. Both are formed from registers and the rebuilt beat, so the late pop
  // only flips the select bit and steps the pointer and count.
  localparam int SLOT_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);

  seg_t [ DEPTH-1:0][WIDTH-1:0] beat_r;
  seg_t [       1:0][WIDTH-1:0] head_r;
  logic                         head_sel_r;
  seg_t [ WIDTH-1:0]            head;
  logic [SLOT_W-1:0]            beat_wr_r;
  logic [SLOT_W-1:0]            beat_rd_r;
  logic [FILL_W-1:0]            beat_count_r;
  logic [SLOT_W-1:0]            rd_step;
  logic [FILL_W-1:0]            count_hold;
  logic [FILL_W-1:0]            count_pop;
  seg_t [ WIDTH-1:0]            head_hold;
  seg_t [ WIDTH-1:0]            head_pop;

  // Form the next values with and without a pop
  assign rd_step    = (int'(beat_rd_r) == DEPTH - 1) ? '0 : beat_rd_r + 1'b1;
  assign count_hold = beat_count_r + FILL_W'(read2_r);
  assign count_pop  = beat_count_r + FILL_W'(read2_r) - 1'b1;

  assign head = head_r[head_sel_r];

  always_comb begin
    head_hold = (beat_count_r == '0) ? rebuilt : head;
    head_pop  = (beat_count_r == FILL_W'(1)) ? rebuilt : beat_r[rd_step];
    for (int slot = 0; slot < WIDTH; slot++) begin
      head_hold[slot].data = '0;
      head_pop[slot].data  = '0;
    end
  end

  // Step by the pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_count_r <= '0;
      beat_wr_r    <= '0;
      beat_rd_r    <= '0;
      head_sel_r   <= 1'b0;
    end else begin
      beat_count_r <= i_pop ? count_pop : count_hold;
      head_sel_r   <= head_sel_r ^ i_pop;
      if (read2_r) begin
        beat_wr_r <= (int'(beat_wr_r) == DEPTH - 1) ? '0 : beat_wr_r + 1'b1;
      end
      if (i_pop) begin
        beat_rd_r <= rd_step;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read2_r) begin
      beat_r[beat_wr_r] <= rebuilt;
    end
  end

  // Load both head candidates
  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < 2; copy++) begin
      head_r[copy] <= (copy == int'(head_sel_r)) ? head_hold : head_pop;
    end
  end

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      o_head[slot]      = head[slot];
      o_head[slot].data = beat_r[beat_rd_r][slot].data;
    end
  end

  assign fifo_count = beat_count_r;
  assign fifo_full = int'(beat_count_r) == DEPTH;
  assign fifo_empty = beat_count_r == '0;

  assign o_head_valid = !fifo_empty;
  assign o_busy = active_r && ((left_r != '0) || read0_r || read1_r || read2_r || !fifo_empty);

  // Assertions
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) read2_r |-> !fifo_full);

  a_markers_follow_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   beat_count_r != '0 |-> head[0].valid == beat_r[beat_rd_r][0].valid &&
                   head[0].sop == beat_r[beat_rd_r][0].sop &&
                   head[0].eop == beat_r[beat_rd_r][0].eop);

  a_fifo_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(beat_count_r) <= DEPTH);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> !fifo_empty);

  a_frame_has_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   read2_r && count2_r != '0 && frame_left_r == '0 |-> next2_r[0] != '0);

  a_frame_starts_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !o_busy);

endmodule
