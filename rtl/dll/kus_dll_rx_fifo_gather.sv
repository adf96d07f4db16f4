// Receive FIFO marking and gathering

module kus_dll_rx_fifo_gather
  import kus_pkg::*;
  import kus_dll_rx_pkg::*;
#(
    parameter  int WIDTH = 4,
    localparam int DWS   = WIDTH * SEG_DWS,
    localparam int POS_W = $clog2(DWS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic        [    2:0] i_lanes,
    input  logic                  i_flush,
    input  rx_dw_t      [DWS-1:0] i_rx,
    output rx_fifo_dw_t [DWS-1:0] o_pack,
    output logic        [POS_W:0] o_count,
    output logic        [POS_W:0] o_back_count,
    output logic        [POS_W:0] o_carried,
    output logic                  o_carry_end,
    output logic                  o_carry_null,
    output logic                  o_open_start,
    output logic        [POS_W:0] o_open_rank,
    output logic                  o_busy
);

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

  // Find the last frame start at or below every DW and the low bits of its position, and whether
  // a start lies above. The scans double their span at each level.
  logic [DWS-1:0]      in_start;
  logic [DWS-1:0]      start_below;
  logic [DWS-1:0][2:0] start_base;
  logic [DWS-1:0]      start_above;

  always_comb begin
    logic [DWS-1:0]      below_next;
    logic [DWS-1:0][2:0] base_next;
    logic [DWS-1:0]      above_next;
    for (int pos = 0; pos < DWS; pos++) begin
      in_start[pos]    = in_valid[pos] && i_rx[pos].tlp;
      start_below[pos] = in_start[pos];
      start_base[pos]  = 3'(pos);
      start_above[pos] = 1'b0;
    end
    for (int span = 1; span < DWS; span = 2 * span) begin
      below_next = start_below;
      base_next  = start_base;
      for (int pos = span; pos < DWS; pos++) begin
        if (!start_below[pos]) begin
          below_next[pos] = start_below[pos-span];
          base_next[pos]  = start_base[pos-span];
        end
      end
      start_below = below_next;
      start_base  = base_next;
    end
    for (int pos = 0; pos < DWS - 1; pos++) begin
      start_above[pos] = in_start[pos+1];
    end
    for (int span = 1; span < DWS; span = 2 * span) begin
      above_next = start_above;
      for (int pos = 0; pos + span < DWS; pos++) begin
        above_next[pos] = start_above[pos] || start_above[pos+span];
      end
      start_above = above_next;
    end
  end

  // Mark the first and the last DW of every segment: a segment starts at a frame start and at
  // every eighth DW after it. Beats are whole segments, so the low bits of the last start carry
  // to the next beat. A frame that starts and ends nullified in the beat is dropped.
  logic        [    2:0] carry_base_r;
  rx_fifo_dw_t [DWS-1:0] marked;
  logic        [DWS-1:0] first_start;
  logic        [DWS-1:0] last_start;
  logic                  carry_end;
  logic                  open_start;

  always_comb begin
    carry_end  = 1'b0;
    open_start = 1'b0;
    for (int pos = 0; pos < DWS; pos++) begin
      logic [2:0] base;
      base = start_below[pos] ? start_base[pos] : carry_base_r;
      marked[pos].valid = in_valid[pos] && !(start_below[pos] && end_seen[pos] && end_null[pos]);
      marked[pos].mark = marked[pos].valid && 3'(pos) == base;
      marked[pos].last = marked[pos].valid && (i_rx[pos].eop || 3'(pos) == base - 3'd1);
      marked[pos].sop = i_rx[pos].tlp;
      marked[pos].eop = i_rx[pos].eop;
      marked[pos].nullify = i_rx[pos].nullify;
      marked[pos].data = i_rx[pos].data;
      last_start[pos] = in_start[pos] && !start_above[pos];
      carry_end = carry_end || (in_eop[pos] && !start_below[pos]);
      open_start = open_start || (in_start[pos] && !end_seen[pos]);
    end
    first_start[0] = in_start[0];
    for (int pos = 1; pos < DWS; pos++) begin
      first_start[pos] = in_start[pos] && !start_below[pos-1];
    end
  end

  rx_fifo_dw_t [DWS-1:0] tag_r;
  logic        [DWS-1:0] first_start1_r;
  logic        [DWS-1:0] last_start1_r;
  logic                  carry_end1_r;
  logic                  carry_null1_r;
  logic                  open_start1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      carry_base_r  <= '0;
      tag_r         <= '0;
      carry_end1_r  <= 1'b0;
      open_start1_r <= 1'b0;
    end else begin
      carry_base_r  <= start_below[DWS-1] ? start_base[DWS-1] : carry_base_r;
      tag_r         <= marked;
      carry_end1_r  <= carry_end;
      open_start1_r <= open_start;
    end
  end

  always_ff @(posedge i_clk) begin
    first_start1_r <= first_start;
    last_start1_r  <= last_start;
    carry_null1_r  <= end_null[0];
  end

  // Rank every valid DW by the valid DWs below it
  logic [DWS-1:0][POS_W:0] rank;
  logic [POS_W:0] count;

  always_comb begin
    logic [DWS-1:0][POS_W:0] sum;
    logic [DWS-1:0][POS_W:0] sum_next;
    for (int pos = 0; pos < DWS; pos++) begin
      sum[pos] = (POS_W + 1)'(tag_r[pos].valid);
    end
    for (int span = 1; span < DWS; span = 2 * span) begin
      sum_next = sum;
      for (int pos = span; pos < DWS; pos++) begin
        sum_next[pos] = sum[pos] + sum[pos-span];
      end
      sum = sum_next;
    end
    rank[0] = '0;
    for (int pos = 1; pos < DWS; pos++) begin
      rank[pos] = sum[pos-1];
    end
    count = sum[DWS-1];
  end

  // Gather the valid DWs to the front, and take the ranks of the first and the last start
  rx_fifo_dw_t [DWS-1:0] packed_dw;
  rx_mask_t              tag_valid;
  rx_rank_t              rank_wide;
  rx_select_t            pack_select;
  logic        [POS_W:0] carried_count;
  logic        [POS_W:0] open_rank;

  always_comb begin
    tag_valid = '0;
    rank_wide = '0;
    for (int pos = 0; pos < DWS; pos++) begin
      tag_valid[pos] = tag_r[pos].valid;
      rank_wide[pos][POS_W:0] = rank[pos];
    end
    pack_select = rank_select(tag_valid, rank_wide);
    packed_dw   = '0;
    for (int slot = 0; slot < DWS; slot++) begin
      for (int pos = 0; pos < DWS; pos++) begin
        packed_dw[slot] = packed_dw[slot] |
            ({$bits(rx_fifo_dw_t) {pack_select[slot][pos]}} & tag_r[pos]);
      end
    end
    carried_count = (first_start1_r == '0) ? count : '0;
    open_rank = '0;
    for (int pos = 0; pos < DWS; pos++) begin
      carried_count = carried_count | ({(POS_W + 1) {first_start1_r[pos]}} & rank[pos]);
      open_rank = open_rank | ({(POS_W + 1) {last_start1_r[pos]}} & rank[pos]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_count      <= '0;
      o_back_count <= '0;
      o_carry_end  <= 1'b0;
      o_open_start <= 1'b0;
    end else begin
      o_count      <= count;
      o_back_count <= count - carried_count;
      o_carry_end  <= carry_end1_r;
      o_open_start <= open_start1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pack       <= packed_dw;
    o_carried    <= carried_count;
    o_carry_null <= carry_null1_r;
    o_open_rank  <= open_rank;
  end

  assign o_busy = tag_valid != '0;

endmodule
