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
    // the start rule of the arriving TLP for every size in this cycle, and last cycle's rule for
    // the TLP shown then
    output logic            [            2:0][3:0][  MAX_TLP_CELLS:0] o_size_ok,
    output logic            [            2:0][3:0]                    o_ct_ok,
    // the TLP retried on each slot, and the TLPs that ended bad
    output logic            [            2:0][3:0]                    o_retried,
    output hid_t            [            2:0][3:0]                    o_retried_hid,
    output logic            [            2:0][3:0][GUARD_ENTRIES-1:0] o_guard_valid,
    output hid_t            [            2:0][3:0][GUARD_ENTRIES-1:0] o_guard_hid,
    output logic            [            2:0][3:0]                    o_slot_block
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
  logic [2:0][3:0][4:0] block_timer_r;
  hid_t [2:0][3:0] rx_hid_r;
  logic [2:0][3:0] ct_ok_r;
  logic [2:0][3:0] ct_ok_nxt;
  logic [2:0][3:0][CELL_TIME_W-1:0] cell_time_r;
  logic [2:0][3:0][2:0] beat_cells_r;
  logic [NUM_PORTS-1:0][2:0] pl_speed_r;
  logic [NUM_PORTS-1:0][4:0] pl_width_r;
  bif_e [2:0] bif_mode_r;
  logic [4:0] margin_in_r;
  logic [2:0][3:0][CELL_TIME_W-1:0] cell_time_nxt;
  logic [2:0][3:0][2:0] beat_cells_nxt;
  logic [2:0][3:0] pace_changed;

  // Threshold table per slot: the cells that must have arrived for a TLP of C cells to start
  localparam int MAX_CELLS = MAX_TLP_CELLS;
  localparam int ACC_W = 15;
  logic [2:0][3:0][MAX_CELLS:0][4:0] thr_tbl_r;
  logic [2:0][3:0] tbl_valid_r;
  logic [2:0][3:0][4:0] step_r;
  logic [2:0][3:0][ACC_W-1:0] acc_r;
  logic [4:0] margin_r;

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

  // Find the arrival pace of each slot: its link's cell time, never below the slot's own, and
  // the cells of one beat of the slot, because a link slower than its slot hands over whole beats
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        logic [CELL_TIME_W-1:0] slot_time;
        logic [CELL_TIME_W-1:0] link_time;
        int                     port;
        port = (s == 0) ? 0 : 1 + 4 * (s - 1) + k;
        slot_time = SLOT_X4_CELL_TIME;
        beat_cells_nxt[s][k] = SLOT_X4_BEAT_CELLS;
        if ((s == 0) || ((bif_mode_r[s] == BIF_X16) && (k == 0))) begin
          slot_time = SLOT_X16_CELL_TIME;
          beat_cells_nxt[s][k] = SLOT_X16_BEAT_CELLS;
        end else if ((bif_mode_r[s] == BIF_X8) && ((k == 0) || (k == 2))) begin
          slot_time = SLOT_X8_CELL_TIME;
          beat_cells_nxt[s][k] = SLOT_X8_BEAT_CELLS;
        end
        link_time = link_cell_time(pl_speed_r[port], pl_width_r[port]);
        cell_time_nxt[s][k] = (link_time > slot_time) ? link_time : slot_time;
        pace_changed[s][k] = (cell_time_nxt[s][k] != cell_time_r[s][k]) ||
            (beat_cells_nxt[s][k] != beat_cells_r[s][k]) || (margin_in_r != margin_r);
      end
    end
  end

  // Register the link inputs, then the pace found from them. Reset takes the slowest pace.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pl_speed_r   <= '0;
      pl_width_r   <= '0;
      bif_mode_r   <= {3{BIF_X4}};
      margin_in_r  <= '0;
      cell_time_r  <= {12{X16_CELL_TIME[0] << 4}};
      beat_cells_r <= {12{SLOT_X4_BEAT_CELLS}};
      margin_r     <= '0;
    end else begin
      pl_speed_r   <= i_pl_speed;
      pl_width_r   <= i_pl_width;
      bif_mode_r   <= i_bif_mode;
      margin_in_r  <= i_ct_margin;
      cell_time_r  <= cell_time_nxt;
      beat_cells_r <= beat_cells_nxt;
      margin_r     <= margin_in_r;
    end
  end

  // Refill the threshold table of each slot after a change of its pace or of the margin. Step r
  // of the refill takes r cells still to come, whose last beat arrives r t + 16 m sixteenths of a
  // cycle after the admission (acc), and lowers the threshold of every size C whose last cell the
  // crossbar needs no earlier, 4 (C + 7), to C - r. Only whole beats count, so r steps by b. A size
  // that no step reaches keeps the threshold C, which is store-and-forward, and so does every size
  // while the table refills.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_valid_r <= '0;
      step_r      <= '0;
      acc_r       <= '0;
      for (int s = 0; s < 3; s++) begin
        for (int k = 0; k < 4; k++) begin
          for (int c = 0; c <= MAX_CELLS; c++) begin
            thr_tbl_r[s][k][c] <= 5'(c);
          end
        end
      end
    end else begin
      for (int s = 0; s < 3; s++) begin
        for (int k = 0; k < 4; k++) begin
          if (pace_changed[s][k]) begin
            tbl_valid_r[s][k] <= 1'b0;
            step_r[s][k]      <= '0;
            acc_r[s][k]       <= ACC_W'(margin_in_r) << 4;
            for (int c = 0; c <= MAX_CELLS; c++) begin
              thr_tbl_r[s][k][c] <= 5'(c);
            end
          end else if (!tbl_valid_r[s][k]) begin
            if ((step_r[s][k] & (5'(beat_cells_r[s][k]) - 5'd1)) == '0) begin
              for (int c = 1; c <= MAX_CELLS; c++) begin
                if (acc_r[s][k] <= ACC_W'(4 * (c + 7))) begin
                  thr_tbl_r[s][k][c] <= (step_r[s][k] >= 5'(c)) ? 5'd0 : 5'(c) - step_r[s][k];
                end
              end
            end
            if (acc_r[s][k] <= ACC_W'(4 * (MAX_CELLS + 7))) begin
              acc_r[s][k] <= acc_r[s][k] + ACC_W'(cell_time_r[s][k]);
            end
            if (step_r[s][k] == 5'(MAX_CELLS)) begin
              tbl_valid_r[s][k] <= 1'b1;
            end else begin
              step_r[s][k] <= step_r[s][k] + 5'd1;
            end
          end
        end
      end
    end
  end

  // Judge the start rule of the TLP arriving on each slot. The arrived cell count is compared
  // with the threshold of every size at once, and each head whose header entry the slot shows
  // selects the bit of its own size, so the arrival cycle holds one compare and a multiplexer.
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        for (int c = 0; c <= MAX_CELLS; c++) begin
          o_size_ok[s][k][c] = tbl_valid_r[s][k] ? (i_rx_cells[s][k] >= thr_tbl_r[s][k][c]) :
              (i_rx_cells[s][k] >= 5'(c));
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        logic ok;
        ok = 1'b0;
        for (int p = 0; p < NUM_DESTS; p++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            logic [7:0] total;
            total = 8'((9'(i_head[s][k][p][c].data_cr) + 9'd1) >> 1);
            if (i_head_valid[s][k][p][c] && (i_head[s][k][p][c].hid == i_rx_hid[s][k]) &&
                (total <= 8'(MAX_CELLS)) && o_size_ok[s][k][total[4:0]]) begin
              ok = 1'b1;
            end
          end
        end
        ct_ok_nxt[s][k] = ok && i_rx_busy[s][k];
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
      block_timer_r <= '0;
      o_retried     <= '0;
      o_retried_hid <= '0;
      rx_hid_r      <= '0;
    end else begin
      ct_ok_r  <= ct_ok_nxt;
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
          if (block_timer_r[s][k] != '0) begin
            block_timer_r[s][k] <= block_timer_r[s][k] - 1'b1;
          end
          // A bad end that pushes out the oldest entry still held blocks the whole slot for as
          // long, because the pushed-out TLP can still sit at a queue head or in a next entry
          if (i_rx_end[s][k] && i_rx_end_bad[s][k] && o_guard_valid[s][k][GUARD_ENTRIES-1] &&
              (guard_timer_r[s][k][GUARD_ENTRIES-1] != '0)) begin
            block_timer_r[s][k] <= 5'(GUARD_CYCLES);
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

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        o_slot_block[s][k] = (block_timer_r[s][k] != '0);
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
