// Egress buffer of one stack

module kus_stack_ebuf
  import kus_pkg::*;
#(
    parameter  int STACK  = 1,
    localparam int WORD_W = $clog2(EG_WORDS_MAX),
    localparam int ROW_W  = $clog2(EG_QUARTER_WORDS),
    localparam int SEG_W  = $bits(seg_t)
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  bif_e                                              i_mode,
    // lanes of each slot's FIFO
    input  logic [STACK_SLOTS-1:0][BEAT_SEGS-1:0]             i_we,
    input  logic [STACK_SLOTS-1:0][BEAT_SEGS-1:0][WORD_W-1:0] i_wr_word,
    input  seg_t [STACK_SLOTS-1:0][BEAT_SEGS-1:0]             i_wr_seg,
    input  logic [STACK_SLOTS-1:0][BEAT_SEGS-1:0]             i_re,
    input  logic [STACK_SLOTS-1:0][BEAT_SEGS-1:0][WORD_W-1:0] i_rd_word,
    output seg_t [STACK_SLOTS-1:0][BEAT_SEGS-1:0]             o_rd_seg
);

  localparam int QUARTERS = 4;

  logic [QUARTERS-1:0][1:0] owner;
  logic [QUARTERS-1:0][BEAT_SEGS-1:0] ram_we;
  logic [QUARTERS-1:0][BEAT_SEGS-1:0][ROW_W-1:0] ram_wr_row;
  seg_t [QUARTERS-1:0][BEAT_SEGS-1:0] ram_wr_seg;
  logic [QUARTERS-1:0][BEAT_SEGS-1:0] ram_re;
  logic [QUARTERS-1:0][BEAT_SEGS-1:0][ROW_W-1:0] ram_rd_row;
  seg_t [QUARTERS-1:0][BEAT_SEGS-1:0] ram_rd_seg;
  logic [STACK_SLOTS-1:0][BEAT_SEGS-1:0][1:0] rd_quarter_r;

  // Quarter of a slot's word: slot k owns the quarters from k upward
  function automatic logic [1:0] quarter_of(logic [1:0] slot, logic [WORD_W-1:0] word);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_W-1:0] unused_row;
    /* verilator lint_on UNUSEDSIGNAL */
    unused_row = word;
    return slot + word[WORD_W-1:ROW_W];
  endfunction

  // Give each quarter to the slot of the mode
  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      if ((STACK == 0) || (i_mode == BIF_X16)) begin
        owner[q] = 2'd0;
      end else if (i_mode == BIF_X8) begin
        owner[q] = (q < 2) ? 2'd0 : 2'd2;
      end else begin
        owner[q] = 2'(q);
      end
    end
  end

  // Steer each quarter's lanes from its owner
  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      for (int b = 0; b < BEAT_SEGS; b++) begin
        ram_we[q][b] = 1'b0;
        ram_wr_row[q][b] = '0;
        ram_wr_seg[q][b] = '0;
        ram_re[q][b] = 1'b0;
        ram_rd_row[q][b] = '0;
        for (int k = 0; k < STACK_SLOTS; k++) begin
          if (owner[q] == 2'(k)) begin
            ram_we[q][b] = i_we[k][b] && (quarter_of(2'(k), i_wr_word[k][b]) == 2'(q));
            ram_wr_row[q][b] = i_wr_word[k][b][ROW_W-1:0];
            ram_wr_seg[q][b] = i_wr_seg[k][b];
            ram_re[q][b] = i_re[k][b] && (quarter_of(2'(k), i_rd_word[k][b]) == 2'(q));
            ram_rd_row[q][b] = i_rd_word[k][b][ROW_W-1:0];
          end
        end
      end
    end
  end

  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
    for (genvar b = 0; b < BEAT_SEGS; b++) begin : g_bank
      kus_ram_1r1w #(
          .DEPTH(EG_QUARTER_WORDS),
          .WIDTH(SEG_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_wr_en  (ram_we[q][b]),
          .i_wr_addr(ram_wr_row[q][b]),
          .i_wr_data(ram_wr_seg[q][b]),
          .i_rd_en  (ram_re[q][b]),
          .i_rd_addr(ram_rd_row[q][b]),
          .o_rd_data(ram_rd_seg[q][b])
      );
    end
  end

  // Return each read from the quarter it went to
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < STACK_SLOTS; k++) begin
      for (int b = 0; b < BEAT_SEGS; b++) begin
        if (i_re[k][b]) begin
          rd_quarter_r[k][b] <= quarter_of(2'(k), i_rd_word[k][b]);
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < STACK_SLOTS; k++) begin
      for (int b = 0; b < BEAT_SEGS; b++) begin
        o_rd_seg[k][b] = ram_rd_seg[rd_quarter_r[k][b]][b];
      end
    end
  end

  // Assertions
  for (genvar k = 0; k < STACK_SLOTS; k++) begin : g_slot_checks
    for (genvar b = 0; b < BEAT_SEGS; b++) begin : g_lane_checks
      a_write_in_partition :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we[k][b] |-> owner[quarter_of(
          2'(k), i_wr_word[k][b]
      )] == 2'(k));

      a_read_in_partition :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re[k][b] |-> owner[quarter_of(
          2'(k), i_rd_word[k][b]
      )] == 2'(k));
    end
  end

  a_mode_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_mode));

endmodule
