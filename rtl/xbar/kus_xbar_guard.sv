// Cut-through start rule and bad TLP guard of the crossbar scheduler

module kus_xbar_guard
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int GUARD_ENTRIES = 2
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    // queue heads of the stacks' sources
    input  voq_head_valid_t [            2:0]                         i_head_valid,
    input  voq_heads_t      [            2:0]                         i_head,
    // TLPs arriving on each ingress slot
    input  logic            [            2:0][3:0]                    i_rx_busy,
    input  hid_t            [            2:0][3:0]                    i_rx_hid,
    input  logic            [            2:0][3:0][              4:0] i_rx_cells,
    input  logic            [            2:0][3:0]                    i_rx_end,
    input  logic            [            2:0][3:0]                    i_rx_end_bad,
    input  bif_e            [            2:0]                         i_bif_mode,
    input  logic            [            4:0]                         i_ct_margin,
    // retries of the sources; the local source reads no cells and never retries
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [NUM_SOURCES-1:0]                         i_retry,
    input  slot_t           [NUM_SOURCES-1:0]                         i_retry_slot,
    input  hid_t            [NUM_SOURCES-1:0]                         i_retry_hid,
    /* verilator lint_on UNUSEDSIGNAL */
    // the start rule of the arriving TLP, this cycle's and last cycle's for the TLP shown then
    output logic            [            2:0][3:0]                    o_ct_ok_nxt,
    output logic            [            2:0][3:0]                    o_ct_ok,
    // the TLP retried on each slot, and the TLPs that ended bad
    output logic            [            2:0][3:0]                    o_retried,
    output hid_t            [            2:0][3:0]                    o_retried_hid,
    output logic            [            2:0][3:0][GUARD_ENTRIES-1:0] o_guard_valid,
    output hid_t            [            2:0][3:0][GUARD_ENTRIES-1:0] o_guard_hid
);

  localparam int GUARD_CYCLES = 31;

  logic [2:0][3:0][GUARD_ENTRIES-1:0][4:0] guard_timer_r;
  hid_t [2:0][3:0] rx_hid_r;
  logic [2:0][3:0] ct_ok_r;

  // Judge the cut-through start rule for the TLP arriving on each slot
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        logic [ 7:0] credits;
        logic [11:0] total;
        logic [11:0] arrived;
        logic [11:0] behind;
        logic [11:0] ahead;
        logic [ 1:0] rate_log;
        logic        matched;
        credits = '0;
        matched = 1'b0;
        for (int p = 0; p < NUM_DESTS; p++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            if (i_head_valid[s][k][p][c] && (i_head[s][k][p][c].hid == i_rx_hid[s][k])) begin
              credits = i_head[s][k][p][c].data_cr;
              matched = 1'b1;
            end
          end
        end
        rate_log = 2'd0;
        if ((s == 0) || ((i_bif_mode[s] == BIF_X16) && (k == 0))) begin
          rate_log = 2'd2;
        end else if ((i_bif_mode[s] == BIF_X8) && ((k == 0) || (k == 2))) begin
          rate_log = 2'd1;
        end
        total = (12'(credits) + 12'd1) >> 1;
        arrived = 12'(i_rx_cells[s][k]);
        behind = ((total - arrived) << 2) + (12'(i_ct_margin) << (2 + rate_log));
        ahead = (total + 12'd7) << rate_log;
        o_ct_ok_nxt[s][k] = matched && ((arrived >= total) || (behind <= ahead));
      end
    end
  end

  // Keep last cycle's start rule for the TLP the slot was busy with. The admission matches it
  // against that cycle's TLP of the slot, never against another TLP.
  assign o_ct_ok = ct_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ct_ok_r       <= '0;
      o_guard_valid <= '0;
      o_guard_hid   <= '0;
      guard_timer_r <= '0;
      o_retried     <= '0;
      o_retried_hid <= '0;
      rx_hid_r      <= '0;
    end else begin
      ct_ok_r  <= o_ct_ok_nxt & i_rx_busy;
      rx_hid_r <= i_rx_hid;

      // Send a TLP that fell behind again only once it has fully arrived
      for (int s = 0; s < 3; s++) begin
        for (int k = 0; k < 4; k++) begin
          if (i_rx_end[s][k]) begin
            o_retried[s][k] <= 1'b0;
          end
        end
        if (i_retry[s]) begin
          o_retried[s][i_retry_slot[s]]     <= 1'b1;
          o_retried_hid[s][i_retry_slot[s]] <= i_retry_hid[s];
        end
      end

      // Hold back a TLP that ended bad until its queue has unlinked it. Its end comes a cycle
      // after it was last shown, so the guard takes last cycle's TLP of the slot.
      for (int s = 0; s < 3; s++) begin
        for (int k = 0; k < 4; k++) begin
          for (int g = 0; g < GUARD_ENTRIES; g++) begin
            if (guard_timer_r[s][k][g] != '0) begin
              guard_timer_r[s][k][g] <= guard_timer_r[s][k][g] - 1'b1;
            end else begin
              o_guard_valid[s][k][g] <= 1'b0;
            end
          end
          if (i_rx_end[s][k] && i_rx_end_bad[s][k]) begin
            for (int g = 1; g < GUARD_ENTRIES; g++) begin
              o_guard_valid[s][k][g] <= o_guard_valid[s][k][g-1];
              o_guard_hid[s][k][g]   <= o_guard_hid[s][k][g-1];
              guard_timer_r[s][k][g] <= guard_timer_r[s][k][g-1];
            end
            o_guard_valid[s][k][0] <= 1'b1;
            o_guard_hid[s][k][0]   <= rx_hid_r[s][k];
            guard_timer_r[s][k][0] <= 5'(GUARD_CYCLES);
          end
        end
      end
    end
  end

  // Assertions
  for (genvar s = 0; s < 3; s++) begin : g_checks
    a_retry_slot_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retry[s] |-> (int'(i_retry_slot[s]) < STACK_SLOTS));
  end

endmodule
