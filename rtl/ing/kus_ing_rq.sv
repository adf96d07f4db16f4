// Ingress route queue

module kus_ing_rq
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int DEPTH = 736,
    localparam int ROWS = DEPTH / 4,
    localparam int ROW_W = $clog2(ROWS),
    localparam int POS_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [ING_LANES-1:0] i_wr_valid,
    input  rq_entry_t [ING_LANES-1:0] i_wr,
    output logic                      o_rq_valid,
    output rq_entry_t                 o_rq,
    input  logic                      i_rq_ready
);

  localparam int PF_DEPTH = 4;
  localparam int PF_W = $clog2(PF_DEPTH + 1);

  logic [1:0] wr_bank_r;
  logic [3:0][ROW_W-1:0] wr_row_r;
  logic [POS_W-1:0] rd_pos_r;
  logic [COUNT_W-1:0] ram_count_r;
  rq_entry_t pf_r[PF_DEPTH];
  logic [PF_W-1:0] pf_count_r;
  logic [1:0] pf_head_r;
  logic [1:0] pf_tail_r;
  logic inflight_r;
  logic [1:0] inflight_bank_r;
  logic pop;
  logic bypass_ok;
  logic read;
  logic [PF_W-1:0] room;
  logic [ING_LANES-1:0] to_pf;
  logic [ING_LANES-1:0] to_ram;
  logic [ING_LANES-1:0][2:0] order;
  logic [2:0] total;
  logic [2:0] bypassed;
  logic [3:0] bank_wr;
  logic [3:0][ROW_W-1:0] bank_row;
  rq_entry_t [3:0] bank_data;
  rq_entry_t [3:0] bank_rd;

  // Leave the pop of this cycle out of the room for writes and reads, so that the ready of the
  // next unit reaches no write or read enable
  assign pop = o_rq_valid && i_rq_ready;
  assign bypass_ok = (ram_count_r == '0) && !inflight_r;
  assign room = PF_W'(PF_DEPTH) - pf_count_r;
  assign read = (ram_count_r != '0) && ((pf_count_r + PF_W'(inflight_r)) < PF_W'(PF_DEPTH));

  // Pack the writes in lane order, the oldest into the prefetch buffer when the RAM is empty
  always_comb begin
    logic [2:0] count;
    count = '0;
    to_pf = '0;
    to_ram = '0;
    bypassed = '0;
    for (int j = 0; j < ING_LANES; j++) begin
      order[j] = count;
      if (i_wr_valid[j]) begin
        if (bypass_ok && count < room) begin
          to_pf[j] = 1'b1;
          bypassed = bypassed + 3'd1;
        end else begin
          to_ram[j] = 1'b1;
        end
        count = count + 3'd1;
      end
    end
    total = count;
  end

  // Place RAM writes on consecutive positions, one per bank. Position 4r+b is row r of bank b,
  // and each bank keeps its own write row, so a write needs no position add.
  always_comb begin
    bank_wr   = '0;
    bank_row  = '0;
    bank_data = '0;
    for (int j = 0; j < ING_LANES; j++) begin
      logic [1:0] bank;
      bank = wr_bank_r + 2'(order[j] - bypassed);
      if (to_ram[j]) begin
        bank_wr[bank]   = 1'b1;
        bank_row[bank]  = wr_row_r[bank];
        bank_data[bank] = i_wr[j];
      end
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_bank
    kus_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH($bits(rq_entry_t))
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (bank_wr[b]),
        .i_wr_addr(bank_row[b]),
        .i_wr_data(bank_data[b]),
        .i_rd_en  (read && rd_pos_r[1:0] == 2'(b)),
        .i_rd_addr(ROW_W'(rd_pos_r >> 2)),
        .o_rd_data(bank_rd[b])
    );
  end

  // Advance the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r <= '0;
      wr_row_r <= '0;
      rd_pos_r <= '0;
      ram_count_r <= '0;
      inflight_r <= 1'b0;
      inflight_bank_r <= '0;
    end else begin
      wr_bank_r <= wr_bank_r + 2'(total - bypassed);
      for (int b = 0; b < 4; b++) begin
        if (bank_wr[b]) begin
          wr_row_r[b] <= (wr_row_r[b] == ROW_W'(ROWS - 1)) ? '0 : wr_row_r[b] + 1'b1;
        end
      end
      if (read) begin
        rd_pos_r <= (rd_pos_r == POS_W'(DEPTH - 1)) ? '0 : rd_pos_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(total - bypassed) - COUNT_W'(read);
      inflight_r <= read;
      inflight_bank_r <= rd_pos_r[1:0];
    end
  end

  // Fill the prefetch buffer from the RAM or from the bypass. The buffer is a ring, so that a pop
  // moves only the head and the ready of the next unit reaches no entry register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_count_r <= '0;
      pf_head_r  <= '0;
      pf_tail_r  <= '0;
    end else begin
      pf_count_r <= pf_count_r - PF_W'(pop) + PF_W'(inflight_r) + bypassed;
      pf_head_r  <= pf_head_r + 2'(pop);
      pf_tail_r  <= pf_tail_r + 2'(inflight_r) + 2'(bypassed);
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      pf_r[pf_tail_r] <= bank_rd[inflight_bank_r];
    end
    for (int j = 0; j < ING_LANES; j++) begin
      if (to_pf[j]) begin
        pf_r[pf_tail_r+2'(order[j])] <= i_wr[j];
      end
    end
  end

  assign o_rq_valid = (pf_count_r != '0);
  assign o_rq = pf_r[pf_head_r];

  // Assertions
  if (DEPTH % 4 != 0) begin : g_depth_check
    $error("kus_ing_rq: DEPTH must be a multiple of 4");
  end

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ));

  a_ram_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= COUNT_W'(DEPTH));

  a_prefetch_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_count_r <= PF_W'(PF_DEPTH));

  a_bypass_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypassed != '0 |-> !inflight_r);

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rq_ready));

endmodule
