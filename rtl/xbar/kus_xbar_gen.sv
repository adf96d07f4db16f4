// Cell numbers of the open TLPs of a crossbar source

module kus_xbar_gen
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter bit LOCAL_SRC = 1'b0,
    parameter int D = 2 * XFER_OPEN_MAX,
    parameter int STAGE_DEPTH = XB_STAGE,
    localparam int DW = $clog2(D),
    localparam int SPACE_W = $clog2(STAGE_DEPTH + 1)
) (
    // staging buffer positions not yet reserved, and the next one
    // The space never exceeds four in use
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [SPACE_W-1:0]         i_space,
    /* verilator lint_on UNUSEDSIGNAL */
    input  xb_pos_t                       i_wp,
    // generator position: the entry and cell it resumes at, and that entry's place from the oldest
    input  logic    [     DW-1:0]         i_gp,
    input  logic    [       DW:0]         i_offset,
    input  logic    [       DW:0]         i_count,
    input  logic    [        4:0]         i_from,
    // open TLPs
    // Only the marker flag of an admission is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  xb_adm_t                       i_adm      [D],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [      D-1:0]         i_gdone,
    input  logic    [      D-1:0]         i_stop,
    input  logic    [      D-1:0]         i_ctl,
    input  logic    [        4:0]         i_arr      [D],
    input  logic    [        4:0]         i_ncell    [D],
    input  xb_pos_t                       i_base     [D],
    // positions reserved, the cells they take and the progress of the two TLPs looked at
    output logic    [        2:0]         o_wr_n,
    output logic    [        3:0]         o_lane_tlp,
    output logic    [        3:0][   3:0] o_lane_cell,
    output logic    [        1:0]         o_adv,
    output logic    [        4:0]         o_from_nxt,
    output logic    [        1:0]         o_touch,
    output logic    [        1:0]         o_done,
    output logic    [        1:0][   4:0] o_cnt,
    output xb_pos_t [        1:0]         o_base,
    output logic    [        1:0][DW-1:0] o_ix
);

  typedef logic [DW-1:0] dix_t;

  // Cells each open TLP can take now, worked out for every entry ahead of the pointer
  logic [D-1:0][4:0] limit;
  logic [D-1:0]      whole;

  always_comb begin
    for (int e = 0; e < D; e++) begin
      limit[e] = i_ctl[e] ? xb_min5(i_arr[e], i_ncell[e]) : i_ncell[e];
      whole[e] = (limit[e] == i_ncell[e]);
    end
  end

  // Reserve positions for the cells of the open TLPs in order, from two TLPs a cycle at most. The
  // cell numbers are read in the next cycle, so a TLP is counted from its data credits before its
  // header entry arrives. The second TLP is looked at only once the first is done, so the count
  // of both is the first TLP's rest plus the second TLP's cells, up to the budget.
  always_comb begin
    logic [4:0] budget;
    logic [1:0] open;
    logic [1:0] skip;
    logic [1:0] stop;
    logic [4:0] from;
    logic [4:0] rest0;
    logic [4:0] rest1;
    logic [4:0] both;
    logic [4:0] n0;
    logic [2:0] used;
    logic       first_done;
    logic [4:0] start;
    logic [4:0] total;
    budget = (i_space >= SPACE_W'(4)) ? 5'd4 : 5'(i_space);
    from   = i_from;
    for (int t = 0; t < 2; t++) begin
      o_ix[t] = i_gp + dix_t'(t);
      open[t] = (i_offset + (DW + 1)'(t)) < i_count;
      skip[t] = i_adm[o_ix[t]].marker || i_gdone[o_ix[t]];
      stop[t] = i_stop[o_ix[t]];
    end
    rest0      = (!stop[0] && (limit[o_ix[0]] > from)) ? limit[o_ix[0]] - from : 5'd0;
    rest1      = stop[1] ? 5'd0 : limit[o_ix[1]];
    both       = rest0 + rest1;
    n0         = (open[0] && !skip[0]) ? xb_min5(budget, rest0) : 5'd0;
    first_done = open[0] && (skip[0] || stop[0] || (whole[o_ix[0]] && (rest0 <= budget)));

    o_touch    = '0;
    o_done     = '0;
    o_cnt      = '0;
    o_base     = '0;
    used       = '0;
    start      = '0;
    total      = '0;
    if (open[0] && !skip[0]) begin
      o_touch[0] = 1'b1;
      o_cnt[0]   = from + n0;
      o_base[0]  = (from == '0) ? i_wp : i_base[o_ix[0]];
      used       = 3'(n0);
    end
    o_done[0] = first_done;
    if (first_done && open[1]) begin
      start = skip[0] ? 5'd0 : rest0;
      if (skip[1]) begin
        o_done[1] = 1'b1;
      end else begin
        total      = skip[0] ? xb_min5(budget, rest1) : xb_min5(budget, both);
        o_touch[1] = 1'b1;
        o_cnt[1]   = total - start;
        o_base[1]  = i_wp + xb_pos_t'(start);
        o_done[1]  = stop[1] || (whole[o_ix[1]] && (total - start == rest1));
        used       = 3'(total);
      end
    end

    // Place the cells on the write lanes in stream order
    o_lane_tlp  = '0;
    o_lane_cell = '0;
    for (int k = 0; k < 4; k++) begin
      if (5'(k) < n0) begin
        o_lane_cell[k] = 4'(from + 5'(k));
      end else begin
        o_lane_tlp[k]  = 1'b1;
        o_lane_cell[k] = 4'(5'(k) - n0);
      end
    end

    o_adv = (first_done && o_done[1]) ? 2'd2 : (first_done ? 2'd1 : 2'd0);
    if (o_adv == 2'd0) begin
      o_from_nxt = o_cnt[0];
    end else if ((o_adv == 2'd1) && o_touch[1]) begin
      o_from_nxt = o_cnt[1];
    end else begin
      o_from_nxt = '0;
    end
    o_wr_n = LOCAL_SRC ? 3'd0 : used;
  end

endmodule
