// Crossbar credit and FIFO space reservations

module kus_xbar_credit
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int LOC_FIFO_SEGS = 32
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  fc_lim_set_t [  NUM_PORTS-1:0]                   i_fc_limit,
    input  logic        [  NUM_PORTS-1:0]                   i_fc_limit_valid,
    input  logic        [  NUM_DESTS-1:0]                   i_sink_up,
    input  bif_e        [            2:0]                   i_bif_mode,
    input  logic        [            2:0][        3:0][2:0] i_eg_ret,
    input  logic        [            2:0]                   i_loc_ret,
    // reservations of the admissions of the cycle before, from the reservation registers
    input  logic        [  NUM_DESTS-1:0][NUM_CLS-1:0]      i_take,
    input  logic        [  NUM_DESTS-1:0][NUM_CLS-1:0][7:0] i_take_cr,
    input  segs_t       [  NUM_DESTS-1:0][NUM_CLS-1:0]      i_take_segs,
    // releases of TLPs that were not sent, were dropped or were retried
    input  logic        [NUM_SOURCES-1:0]                   i_rel_valid,
    input  xb_end_t     [NUM_SOURCES-1:0]                   i_rel,
    // room left after the counts and this cycle's reservations, for the admission of this cycle
    output logic        [  NUM_DESTS-1:0][NUM_CLS-1:0]      o_hdr_ok,
    output logic        [  NUM_DESTS-1:0][NUM_CLS-1:0][7:0] o_data_avail,
    output logic        [  NUM_DESTS-1:0][        6:0]      o_fifo_avail
);

  typedef logic [6:0] fifo_cr_t;
  typedef logic [FC_HDR_W-1:0] hcnt_t;
  typedef logic [FC_DATA_W-1:0] dcnt_t;

  fifo_cr_t fifo_r     [NUM_DESTS];
  fifo_cr_t fifo_base  [NUM_DESTS];
  fifo_cr_t fifo_taken [NUM_DESTS];
  fifo_cr_t fifo_after [NUM_DESTS] [NUM_CLS];
  hcnt_t    used_hdr_r [NUM_PORTS] [NUM_CLS];
  dcnt_t    used_data_r[NUM_PORTS] [NUM_CLS];
  hcnt_t    base_hdr   [NUM_PORTS] [NUM_CLS];
  dcnt_t    base_data  [NUM_PORTS] [NUM_CLS];
  logic     any_take   [NUM_DESTS];

  // Room registered after the counts of the cycle before, with a second header for the
  // reservation in progress
  logic     [NUM_DESTS-1:0][NUM_CLS-1:0]      hdr_ok_r;
  logic     [NUM_DESTS-1:0][NUM_CLS-1:0]      hdr_two_r;
  logic     [NUM_DESTS-1:0][NUM_CLS-1:0][7:0] data_avail_r;
  fifo_cr_t [NUM_DESTS-1:0]                   fifo_avail_r;
  logic     [NUM_PORTS-1:0]                   limit_valid_r;

  function automatic int stack_of(int port);
    if (port == 0) return 0;
    if (port <= 4) return 1;
    return 2;
  endfunction

  function automatic fifo_cr_t fifo_init(int port);
    if (port == LOCAL_PORT) return fifo_cr_t'(LOC_FIFO_SEGS);
    return fifo_cr_t'(eg_fifo_segs(i_bif_mode[stack_of(port)], xb_slot_of(port)));
  endfunction

  // Header credit left after a count. Each check reads only its own fields of the limit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hdr_room(fc_lim_t lim, hcnt_t used);
    hcnt_t left;
    left = lim.hdr - used;
    return lim.hdr_inf || ((left != '0) && !left[FC_HDR_W-1]);
  endfunction

  function automatic logic hdr_room_two(fc_lim_t lim, hcnt_t used);
    hcnt_t left;
    left = lim.hdr - used;
    return lim.hdr_inf || ((left > hcnt_t'(1)) && !left[FC_HDR_W-1]);
  endfunction

  // Data credits left after a count, saturated to what one TLP can need. The count is given as
  // what is left before the take, so that the late take only subtracts its own credits.
  function automatic logic [7:0] data_room(fc_lim_t lim, dcnt_t left_before, logic [7:0] take);
    dcnt_t left;
    left = left_before - dcnt_t'(take);
    if (lim.data_inf || (!left[FC_DATA_W-1] && (left > dcnt_t'(255)))) return 8'hFF;
    if (left[FC_DATA_W-1]) return '0;
    return left[7:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Counts after this cycle's releases, before the late take. The releases of the four sources
  // are summed in a tree before they meet the count.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        hcnt_t hdr_rel [NUM_SOURCES];
        dcnt_t data_rel[NUM_SOURCES];
        for (int s = 0; s < NUM_SOURCES; s++) begin
          logic hit;
          hit = i_rel_valid[s] && i_rel[s].rel_cr && (i_rel[s].port == port_t'(p)) &&
              (i_rel[s].cls == cls_e'(c));
          hdr_rel[s] = hcnt_t'(hit);
          data_rel[s] = hit ? dcnt_t'(i_rel[s].data_cr) : '0;
        end
        base_hdr[p][c] = used_hdr_r[p][c] - ((hdr_rel[0] + hdr_rel[1]) + (hdr_rel[2] + hdr_rel[3]));
        base_data[p][c] = used_data_r[p][c] -
            ((data_rel[0] + data_rel[1]) + (data_rel[2] + data_rel[3]));
      end
    end
    for (int p = 0; p < NUM_DESTS; p++) begin
      fifo_cr_t ret;
      fifo_cr_t fifo_rel[NUM_SOURCES];
      for (int s = 0; s < NUM_SOURCES; s++) begin
        fifo_rel[s] = (i_rel_valid[s] && (i_rel[s].port == port_t'(p))) ?
            fifo_cr_t'(i_rel[s].rel_segs) : '0;
      end
      if (p == LOCAL_PORT) begin
        ret = fifo_cr_t'(i_loc_ret);
      end else begin
        ret = fifo_cr_t'(i_eg_ret[stack_of(p)][xb_slot_of(p)]);
      end
      fifo_base[p] = (fifo_r[p] + ret) + ((fifo_rel[0] + fifo_rel[1]) + (fifo_rel[2] + fifo_rel[3]));
      any_take[p] = |i_take[p];
      fifo_taken[p] = '0;
      for (int c = 0; c < NUM_CLS; c++) begin
        fifo_taken[p] = fifo_taken[p] | (i_take[p][c] ? fifo_cr_t'(i_take_segs[p][c]) : '0);
        fifo_after[p][c] = fifo_base[p] - fifo_cr_t'(i_take_segs[p][c]);
      end
    end
  end

  // Update the counts with the releases and the reservations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_DESTS; p++) begin
        fifo_r[p]       <= fifo_init(p);
        fifo_avail_r[p] <= fifo_init(p);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          used_hdr_r[p][c]  <= '0;
          used_data_r[p][c] <= '0;
        end
      end
      hdr_ok_r      <= '0;
      hdr_two_r     <= '0;
      data_avail_r  <= '0;
      limit_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_DESTS; p++) begin
        if (!i_sink_up[p]) begin
          fifo_r[p]       <= fifo_init(p);
          fifo_avail_r[p] <= fifo_init(p);
        end else begin
          fifo_r[p]       <= fifo_base[p];
          fifo_avail_r[p] <= fifo_base[p];
          for (int c = 0; c < NUM_CLS; c++) begin
            if (i_take[p][c]) begin
              fifo_r[p]       <= fifo_after[p][c];
              fifo_avail_r[p] <= fifo_after[p][c];
            end
          end
        end
      end
      limit_valid_r <= i_fc_limit_valid;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          hcnt_t h_take;
          dcnt_t d_take;
          dcnt_t d_left;
          h_take = base_hdr[p][c] + 1'b1;
          d_take = base_data[p][c] + dcnt_t'(i_take_cr[p][c]);
          d_left = i_fc_limit[p][c].data - base_data[p][c];
          if (!i_fc_limit_valid[p]) begin
            used_hdr_r[p][c]   <= '0;
            used_data_r[p][c]  <= '0;
            hdr_ok_r[p][c]     <= 1'b0;
            hdr_two_r[p][c]    <= 1'b0;
            data_avail_r[p][c] <= '0;
          end else if (i_take[p][c]) begin
            used_hdr_r[p][c]   <= h_take;
            used_data_r[p][c]  <= d_take;
            hdr_ok_r[p][c]     <= hdr_room(i_fc_limit[p][c], h_take);
            hdr_two_r[p][c]    <= hdr_room_two(i_fc_limit[p][c], h_take);
            data_avail_r[p][c] <= data_room(i_fc_limit[p][c], d_left, i_take_cr[p][c]);
          end else begin
            used_hdr_r[p][c]   <= base_hdr[p][c];
            used_data_r[p][c]  <= base_data[p][c];
            hdr_ok_r[p][c]     <= hdr_room(i_fc_limit[p][c], base_hdr[p][c]);
            hdr_two_r[p][c]    <= hdr_room_two(i_fc_limit[p][c], base_hdr[p][c]);
            data_avail_r[p][c] <= data_room(i_fc_limit[p][c], d_left, 8'd0);
          end
        end
      end
      for (int c = 0; c < NUM_CLS; c++) begin
        hdr_ok_r[LOCAL_PORT][c]     <= 1'b1;
        hdr_two_r[LOCAL_PORT][c]    <= 1'b1;
        data_avail_r[LOCAL_PORT][c] <= 8'hFF;
      end
    end
  end

  // Show the room less the reservation in progress. A saturated data count stays a lower bound.
  always_comb begin
    for (int p = 0; p < NUM_DESTS; p++) begin
      o_fifo_avail[p] = fifo_avail_r[p] - fifo_taken[p];
      for (int c = 0; c < NUM_CLS; c++) begin
        o_hdr_ok[p][c]     = i_take[p][c] ? hdr_two_r[p][c] : hdr_ok_r[p][c];
        o_data_avail[p][c] = data_avail_r[p][c];
        if (i_take[p][c]) begin
          o_data_avail[p][c] = (data_avail_r[p][c] >= i_take_cr[p][c]) ?
              (data_avail_r[p][c] - i_take_cr[p][c]) : '0;
        end
      end
    end
  end

  // Assertions
  for (genvar p = 0; p < NUM_DESTS; p++) begin : g_fifo_checks
    a_fifo_space_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_sink_up[p] |-> fifo_r[p] <= ((p == LOCAL_PORT) ? fifo_cr_t'(LOC_FIFO_SEGS) :
        fifo_cr_t'(eg_fifo_segs(
        i_bif_mode[stack_of(p)], xb_slot_of(p)
    ))));

    a_one_take_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_take[p]));

    a_fifo_space_covers_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        any_take[p] |-> (fifo_r[p] >= fifo_taken[p]));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_credit_checks
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      hcnt_t hdr_left;
      dcnt_t data_left;
      assign hdr_left  = i_fc_limit[p][c].hdr - used_hdr_r[p][c];
      assign data_left = i_fc_limit[p][c].data - used_data_r[p][c];

      // Credits reserved and consumed never exceed the advertised ones, checked every cycle
      a_hdr_within_limit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_fc_limit_valid[p] && !i_fc_limit[p][c].hdr_inf) |-> !hdr_left[FC_HDR_W-1]);

      a_data_within_limit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_fc_limit_valid[p] && !i_fc_limit[p][c].data_inf) |-> !data_left[FC_DATA_W-1]);

      // A reservation was admitted on the room of the cycle before, which only grows until it
      // is applied, unless the limit was withdrawn in between and the counts were cleared
      a_take_covered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_take[p][c] && limit_valid_r[p]) |->
          (hdr_ok_r[p][c] && (data_avail_r[p][c] >= i_take_cr[p][c])));
    end
  end

endmodule
