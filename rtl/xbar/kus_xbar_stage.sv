// Staging buffer of a crossbar source: cell reads scheduled per payload bank

module kus_xbar_stage
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int DEPTH = XB_STAGE
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // cell numbers written in stream order, up to four per cycle
    input  logic    [2:0]               i_wr_n,
    input  cell_t   [3:0]               i_wr_cell,
    output xb_pos_t                     o_fr,
    // consumption front: every position below it is no longer needed
    input  xb_pos_t                     i_cf,
    output logic    [4:0]               o_win_full,
    output logic    [4:0][SEG_BITS-1:0] o_win_data,
    // payload reads, data two cycles after the request
    output logic    [3:0]               o_cell_rd_en,
    output cell_t   [3:0]               o_cell_rd_cell,
    input  logic    [3:0][SEG_BITS-1:0] i_cell_rd_data
);

  localparam int IDX_W = $clog2(DEPTH);
  localparam int FREE_MAX = 8;
  localparam int HALF = DEPTH / 2;
  localparam int GROUP_W = IDX_W - 2;

  typedef logic [IDX_W-1:0] idx_t;

  // Slot of a stream position
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic idx_t ix(xb_pos_t pos);
    return pos[IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [1:0] {
    ST_FREE   = 2'd0,
    ST_PEND   = 2'd1,
    ST_ISSUED = 2'd2,
    ST_FULL   = 2'd3
  } st_e;

  st_e                                         st_r        [DEPTH];
  cell_t                                       cell_r      [DEPTH];
  logic    [          SEG_BITS-1:0]            data_lo_r   [ HALF];
  logic    [          SEG_BITS-1:0]            data_hi_r   [ HALF];
  xb_pos_t                                     wp_r;
  xb_pos_t                                     fr_r;
  logic    [             DEPTH-1:0]            live;
  logic    [                   3:0][DEPTH-1:0] pend;
  logic    [                   3:0][DEPTH-1:0] old_pick;
  logic    [                   3:0]            old_any;
  logic    [                   3:0][      3:0] new_pick;
  logic    [                   3:0]            new_issued;
  logic    [                   3:0]            rd_en_nxt;
  cell_t   [                   3:0]            rd_cell_nxt;
  idx_t    [                   3:0]            rd_idx_nxt;
  logic    [                   3:0]            rd_en_r;
  cell_t   [                   3:0]            rd_cell_r;
  idx_t    [                   3:0]            rd_idx_r;
  logic    [                   1:0][      3:0] iss_v_r;
  idx_t    [                   1:0][      3:0] iss_idx_r;
  logic    [$clog2(FREE_MAX+1)-1:0]            free_n;
  logic    [   $clog2(DEPTH+1)-1:0]            space;
  // The occupancy never exceeds the buffer, so its top bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  xb_pos_t                                     used;
  /* verilator lint_on UNUSEDSIGNAL */

  // Data of a slot, from the half of the buffer that holds it
  function automatic logic [SEG_BITS-1:0] data_of(idx_t i);
    return i[IDX_W-1] ? data_hi_r[i[IDX_W-2:0]] : data_lo_r[i[IDX_W-2:0]];
  endfunction

  // Positions from the consumption front to the write pointer are the ones still wanted
  always_comb begin
    xb_pos_t ahead;
    ahead = wp_r - i_cf;
    for (int i = 0; i < DEPTH; i++) begin
      idx_t off;
      off     = idx_t'(i) - ix(i_cf);
      live[i] = (xb_pos_t'(off) < ahead);
      for (int b = 0; b < 4; b++) begin
        pend[b][i] = live[i] && (st_r[i] == ST_PEND) && (cell_r[i][1:0] == 2'(b));
      end
    end
  end

  // Pick the oldest pending cell of each bank from the front: the lowest slot at or above the
  // front's slot, else the lowest slot below it
  always_comb begin
    logic [DEPTH-1:0] upper;
    for (int i = 0; i < DEPTH; i++) begin
      upper[i] = (idx_t'(i) >= ix(i_cf));
    end
    for (int b = 0; b < 4; b++) begin
      logic [DEPTH-1:0] high;
      high        = pend[b] & upper;
      old_pick[b] = (high != '0) ? (high & (~high + 1'b1)) : (pend[b] & (~pend[b] + 1'b1));
      old_any[b]  = (pend[b] != '0);
    end
  end

  // A bank without a pending cell reads the first of this cycle's new cells in it
  always_comb begin
    new_pick   = '0;
    new_issued = '0;
    for (int b = 0; b < 4; b++) begin
      logic taken;
      taken = old_any[b];
      for (int k = 0; k < 4; k++) begin
        if ((3'(k) < i_wr_n) && (i_wr_cell[k][1:0] == 2'(b)) && !taken) begin
          new_pick[b][k] = 1'b1;
          new_issued[k]  = 1'b1;
          taken          = 1'b1;
        end
      end
    end
  end

  // Requests of the next cycle
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      cell_t old_cell;
      idx_t  old_idx;
      cell_t new_cell;
      idx_t  new_idx;
      old_cell = '0;
      old_idx  = '0;
      new_cell = '0;
      new_idx  = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (old_pick[b][i]) begin
          old_cell = old_cell | cell_r[i];
          old_idx  = old_idx | idx_t'(i);
        end
      end
      for (int k = 0; k < 4; k++) begin
        if (new_pick[b][k]) begin
          new_cell = new_cell | i_wr_cell[k];
          new_idx  = new_idx | ix(wp_r + xb_pos_t'(k));
        end
      end
      rd_en_nxt[b]   = old_any[b] || (new_pick[b] != '0);
      rd_cell_nxt[b] = old_any[b] ? old_cell : new_cell;
      rd_idx_nxt[b]  = old_any[b] ? old_idx : new_idx;
    end
  end

  assign o_cell_rd_en   = rd_en_r;
  assign o_cell_rd_cell = rd_cell_r;

  // Free the slots below the front whose read is not in flight, in order
  always_comb begin
    logic stop;
    stop   = 1'b0;
    free_n = '0;
    for (int j = 0; j < FREE_MAX; j++) begin
      xb_pos_t pos;
      pos = fr_r + xb_pos_t'(j);
      if (!stop && (xb_pos_t'(j) < (i_cf - fr_r)) && (st_r[ix(pos)] != ST_ISSUED)) begin
        free_n = free_n + 1'b1;
      end else begin
        stop = 1'b1;
      end
    end
  end

  assign used  = wp_r - fr_r;
  assign space = ($clog2(DEPTH + 1))'(DEPTH) - ($clog2(DEPTH + 1))'(used);
  assign o_fr  = fr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        st_r[i] <= ST_FREE;
      end
      wp_r      <= '0;
      fr_r      <= '0;
      rd_en_r   <= '0;
      rd_cell_r <= '0;
      rd_idx_r  <= '0;
      iss_v_r   <= '0;
      iss_idx_r <= '0;
    end else begin
      // Free first, so that a slot written in the same cycle is the newer state
      for (int j = 0; j < FREE_MAX; j++) begin
        if (($clog2(FREE_MAX + 1))'(j) < free_n) begin
          st_r[ix(fr_r+xb_pos_t'(j))] <= ST_FREE;
        end
      end
      for (int b = 0; b < 4; b++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (old_pick[b][i]) st_r[i] <= ST_ISSUED;
        end
        if (iss_v_r[1][b]) begin
          st_r[iss_idx_r[1][b]] <= ST_FULL;
        end
      end
      for (int k = 0; k < 4; k++) begin
        if (3'(k) < i_wr_n) begin
          st_r[ix(wp_r+xb_pos_t'(k))] <= new_issued[k] ? ST_ISSUED : ST_PEND;
        end
      end
      wp_r      <= wp_r + xb_pos_t'(i_wr_n);
      fr_r      <= fr_r + xb_pos_t'(free_n);
      rd_en_r   <= rd_en_nxt;
      rd_cell_r <= rd_cell_nxt;
      rd_idx_r  <= rd_idx_nxt;
      iss_v_r   <= {iss_v_r[0], rd_en_r};
      iss_idx_r <= {iss_idx_r[0], rd_idx_r};
    end
  end

  // Cell numbers and data need no reset. The data is kept in two halves, because synthesis
  // builds no register array of more than 4,096 bits.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 4; j++) begin
      if (3'(j) < i_wr_n) begin
        cell_r[ix(wp_r+xb_pos_t'(j))] <= i_wr_cell[j];
      end
    end
    for (int b = 0; b < 4; b++) begin
      if (iss_v_r[1][b] && iss_idx_r[1][b][IDX_W-1]) begin
        data_hi_r[iss_idx_r[1][b][IDX_W-2:0]] <= i_cell_rd_data[b];
      end
      if (iss_v_r[1][b] && !iss_idx_r[1][b][IDX_W-1]) begin
        data_lo_r[iss_idx_r[1][b][IDX_W-2:0]] <= i_cell_rd_data[b];
      end
    end
  end

  // Read the window of five positions from the front as two groups of four slots, then pick the
  // five from the eight
  always_comb begin
    xb_pos_t                             ahead;
    logic    [GROUP_W-1:0]               group;
    logic    [        7:0][SEG_BITS-1:0] eight;
    ahead = wp_r - i_cf;
    group = GROUP_W'(ix(i_cf) >> 2);
    for (int k = 0; k < 8; k++) begin
      eight[k] = data_of({group + GROUP_W'(k / 4), 2'(k % 4)});
    end
    for (int j = 0; j < 5; j++) begin
      idx_t i;
      i             = ix(i_cf) + idx_t'(j);
      o_win_full[j] = (xb_pos_t'(j) < ahead) && (st_r[i] == ST_FULL);
      o_win_data[j] = eight[3'(i_cf[1:0])+3'(j)];
      // A cell whose data lands this cycle can be packed at once
      for (int b = 0; b < 4; b++) begin
        if (iss_v_r[1][b] && (iss_idx_r[1][b] == i) && (xb_pos_t'(j) < ahead)) begin
          o_win_full[j] = 1'b1;
          o_win_data[j] = i_cell_rd_data[b];
        end
      end
    end
  end

  // Assertions
  a_write_has_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_wr_n) <= 32'(space));

  a_front_within_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_cf - fr_r) <= (wp_r - fr_r)) && ((wp_r - fr_r) <= xb_pos_t'(DEPTH)));

  for (genvar j = 0; j < 4; j++) begin : g_write_checks
    a_write_free_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (3'(j) < i_wr_n) |-> (st_r[ix(
        wp_r+xb_pos_t'(j)
    )] == ST_FREE));
  end

  for (genvar b = 0; b < 4; b++) begin : g_read_checks
    a_read_own_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cell_rd_en[b] |-> (o_cell_rd_cell[b][1:0] == 2'(b)));

    a_return_to_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        iss_v_r[1][b] |-> (st_r[iss_idx_r[1][b]] == ST_ISSUED));

    a_one_pick_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        old_pick[b]
    ) && $onehot0(
        new_pick[b]
    ) && !(old_any[b] && (new_pick[b] != '0)));
  end

endmodule
