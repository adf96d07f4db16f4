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

  // Reserve positions for the cells of the open TLPs in order, from two TLPs a cycle at most. The
  // cell numbers are read in the next cycle, so a TLP is counted from its data credits before its
  // header entry arrives.
  always_comb begin
    logic [4:0] budget;
    logic [2:0] used;
    logic       go;
    budget      = (i_space >= SPACE_W'(4)) ? 5'd4 : 5'(i_space);
    used        = '0;
    go          = 1'b1;
    o_adv       = '0;
    o_touch     = '0;
    o_done      = '0;
    o_cnt       = '0;
    o_base      = '0;
    o_lane_tlp  = '0;
    o_lane_cell = '0;
    for (int t = 0; t < 2; t++) begin
      dix_t       e;
      logic [4:0] ncell;
      logic [4:0] from;
      logic [4:0] avail;
      logic [4:0] n;
      e       = i_gp + dix_t'(t);
      o_ix[t] = e;
      avail   = '0;
      n       = '0;
      from    = (t == 0) ? i_from : 5'd0;
      ncell   = i_ncell[e];
      if (go && ((i_offset + (DW + 1)'(t)) < i_count)) begin
        if (i_adm[e].marker || i_gdone[e]) begin
          o_done[t] = 1'b1;
        end else begin
          avail      = i_stop[e] ? from : (i_ctl[e] ? xb_min5(i_arr[e], ncell) : ncell);
          n          = xb_min5(budget - 5'(used), (avail > from) ? avail - from : 5'd0);
          o_touch[t] = 1'b1;
          o_base[t]  = (from == '0) ? i_wp + xb_pos_t'(used) : i_base[e];
          o_cnt[t]   = from + n;
          o_done[t]  = i_stop[e] || (from + n == ncell);
          for (int j = 0; j < 4; j++) begin
            if (5'(j) < n) begin
              o_lane_tlp[used+3'(j)]  = 1'(t);
              o_lane_cell[used+3'(j)] = 4'(from + 5'(j));
            end
          end
          used = used + 3'(n);
        end
      end
      if (!o_done[t]) begin
        go = 1'b0;
      end
      if (go) begin
        o_adv = o_adv + 2'd1;
      end
    end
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
