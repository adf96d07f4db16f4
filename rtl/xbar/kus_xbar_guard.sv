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
    input  logic            [  NUM_PORTS-1:0][2:0]                    i_pl_speed,
    input  logic            [  NUM_PORTS-1:0][4:0]                    i_pl_width,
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

  // Arrival time of one 32-byte cell in sixteenths of a cycle, rounded up. A x16 link carries
  // 6.7, 13.3, 26.3, 52.5 and 105 bytes a cycle at 2.5 to 32 GT/s, and each halving of the width
  // doubles the time. A slot never takes more than its own width of the receive stream.
  localparam int CELL_TIME_W = 11;
  localparam int SPEED_CODES = 6;
  localparam logic [SPEED_CODES-1:0][CELL_TIME_W-1:0] X16_CELL_TIME = {
    11'd5, 11'd10, 11'd20, 11'd39, 11'd77, 11'd77
  };
  localparam logic [CELL_TIME_W-1:0] SLOT_X16_CELL_TIME = 11'd4;
  localparam logic [CELL_TIME_W-1:0] SLOT_X8_CELL_TIME = 11'd8;
  localparam logic [CELL_TIME_W-1:0] SLOT_X4_CELL_TIME = 11'd16;
  localparam logic [2:0] SLOT_X16_BEAT_CELLS = 3'd4;
  localparam logic [2:0] SLOT_X8_BEAT_CELLS = 3'd2;
  localparam logic [2:0] SLOT_X4_BEAT_CELLS = 3'd1;

  logic [2:0][3:0][GUARD_ENTRIES-1:0][4:0] guard_timer_r;
  hid_t [2:0][3:0] rx_hid_r;
  logic [2:0][3:0] ct_ok_r;
  logic [2:0][3:0][CELL_TIME_W-1:0] cell_time_r;
  logic [2:0][3:0][2:0] beat_cells_r;

  // Cell time of a link at its negotiated speed and width, the slowest for a code out of range
  function automatic logic [CELL_TIME_W-1:0] link_cell_time(logic [2:0] speed, logic [4:0] width);
    logic [CELL_TIME_W-1:0] x16_time;
    logic [CELL_TIME_W-1:0] link_time;
    x16_time = X16_CELL_TIME[0];
    if (int'(speed) < SPEED_CODES) begin
      x16_time = X16_CELL_TIME[speed];
    end
    case (width)
      5'd16:   link_time = x16_time;
      5'd8:    link_time = x16_time << 1;
      5'd4:    link_time = x16_time << 2;
      5'd2:    link_time = x16_time << 3;
      default: link_time = x16_time << 4;
    endcase
    return link_time;
  endfunction

  // Register the arrival pace of each slot: its link's cell time, never below the slot's own, and
  // the cells of one beat of the slot, because a link slower than its slot hands over whole beats.
  // Reset takes the slowest pace.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_time_r  <= {12{X16_CELL_TIME[0] << 4}};
      beat_cells_r <= {12{SLOT_X4_BEAT_CELLS}};
    end else begin
      for (int s = 0; s < 3; s++) begin
        for (int k = 0; k < 4; k++) begin
          logic [CELL_TIME_W-1:0] slot_time;
          logic [CELL_TIME_W-1:0] link_time;
          logic [            2:0] beat_cells;
          int                     port;
          port = (s == 0) ? 0 : 1 + 4 * (s - 1) + k;
          slot_time = SLOT_X4_CELL_TIME;
          beat_cells = SLOT_X4_BEAT_CELLS;
          if ((s == 0) || ((i_bif_mode[s] == BIF_X16) && (k == 0))) begin
            slot_time  = SLOT_X16_CELL_TIME;
            beat_cells = SLOT_X16_BEAT_CELLS;
          end else if ((i_bif_mode[s] == BIF_X8) && ((k == 0) || (k == 2))) begin
            slot_time  = SLOT_X8_CELL_TIME;
            beat_cells = SLOT_X8_BEAT_CELLS;
          end
          link_time = link_cell_time(i_pl_speed[port], i_pl_width[port]);
          cell_time_r[s][k]  <= (link_time > slot_time) ? link_time : slot_time;
          beat_cells_r[s][k] <= beat_cells;
        end
      end
    end
  end

  // Judge the cut-through start rule for the TLP arriving on each slot. The beats that still hold
  // cells must arrive before the crossbar needs the last cell: ceil((C - a) / b) b t + 16 m <=
  // 4 (C + 7), in sixteenths of a cycle. The next beat can be up to one beat time away.
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        logic [ 7:0] credits;
        logic [ 8:0] total;
        logic [ 8:0] arrived;
        logic [ 8:0] remaining;
        logic [19:0] behind;
        logic [19:0] ahead;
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
        total = (9'(credits) + 9'd1) >> 1;
        arrived = 9'(i_rx_cells[s][k]);
        remaining = (total - arrived + 9'(beat_cells_r[s][k]) - 9'd1) &
            ~(9'(beat_cells_r[s][k]) - 9'd1);
        behind = (20'(remaining) * 20'(cell_time_r[s][k])) + (20'(i_ct_margin) << 4);
        ahead = 20'(total + 9'd7) << 2;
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

    // The rounding to whole beats masks with b - 1, so b must be a power of two
    for (genvar k = 0; k < 4; k++) begin : g_slot_checks
      a_beat_cells_power_of_two :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (beat_cells_r[s][k] != '0) &&
          ((beat_cells_r[s][k] & (beat_cells_r[s][k] - 3'd1)) == '0));

      a_cell_time_at_least_slot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          cell_time_r[s][k] >= SLOT_X16_CELL_TIME);
    end
  end

endmodule
