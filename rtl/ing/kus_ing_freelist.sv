// Ingress free list

module kus_ing_freelist #(
    parameter int DEPTH = 512,
    parameter int FREE_PORTS = 4,
    localparam int IDX_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [FREE_PORTS-1:0]            i_free_valid,
    input  logic [FREE_PORTS-1:0][IDX_W-1:0] i_free_idx,
    input  logic                             i_pop,
    output logic                             o_avail,
    output logic [     IDX_W-1:0]            o_idx,
    output logic [   COUNT_W-1:0]            o_count
);

  localparam int GROUP_BITS = 16;
  localparam int GROUPS = (DEPTH + GROUP_BITS - 1) / GROUP_BITS;
  localparam int PAD = GROUPS * GROUP_BITS;
  localparam int READY_DEPTH = 4;
  localparam int READY_W = $clog2(READY_DEPTH + 1);

  logic [PAD-1:0] free_vec_r;
  logic [PAD-1:0] free_vec_nxt;

  // Group summaries, one cycle behind the vector
  logic [GROUPS-1:0] first_valid_r;
  logic [GROUPS-1:0] second_valid_r;
  logic [GROUPS-1:0][3:0] first_r;
  logic [GROUPS-1:0][3:0] second_r;

  logic last_valid_r;
  logic [IDX_W-1:0] last_idx_r;

  logic [READY_DEPTH-1:0][IDX_W-1:0] ready_r;
  logic [READY_W-1:0] ready_count_r;
  logic [READY_W-1:0] ready_count_nxt;
  logic [COUNT_W-1:0] count_r;

  logic pick;
  logic [IDX_W-1:0] pick_idx;
  logic room;

  // Summarize each group of the vector
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r  <= '0;
      second_valid_r <= '0;
      first_r        <= '0;
      second_r       <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        logic found_first;
        logic found_second;
        found_first  = 1'b0;
        found_second = 1'b0;
        first_r[g]  <= '0;
        second_r[g] <= '0;
        for (int b = 0; b < GROUP_BITS; b++) begin
          if (free_vec_r[g*GROUP_BITS+b]) begin
            if (!found_first) begin
              first_r[g] <= 4'(b);
              found_first = 1'b1;
            end else if (!found_second) begin
              second_r[g] <= 4'(b);
              found_second = 1'b1;
            end
          end
        end
        first_valid_r[g]  <= found_first;
        second_valid_r[g] <= found_second;
      end
    end
  end

  // Pick the lowest free entry, skipping the one taken in the previous cycle. The room leaves the
  // pop of this cycle out, so that the pop reaches no vector bit, and a full ready queue that is
  // popped refills a cycle later.
  assign room = ready_count_r < READY_W'(READY_DEPTH);

  always_comb begin
    pick     = 1'b0;
    pick_idx = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      logic [IDX_W-1:0] first_idx;
      logic [IDX_W-1:0] second_idx;
      first_idx  = IDX_W'(g * GROUP_BITS + int'(first_r[g]));
      second_idx = IDX_W'(g * GROUP_BITS + int'(second_r[g]));
      if (first_valid_r[g] && !(last_valid_r && last_idx_r == first_idx)) begin
        pick     = 1'b1;
        pick_idx = first_idx;
      end else if (second_valid_r[g] && !(last_valid_r && last_idx_r == second_idx)) begin
        pick     = 1'b1;
        pick_idx = second_idx;
      end
    end
    pick = pick && room;
  end

  // Update the vector
  always_comb begin
    free_vec_nxt = free_vec_r;
    if (pick) begin
      free_vec_nxt[pick_idx] = 1'b0;
    end
    for (int p = 0; p < FREE_PORTS; p++) begin
      if (i_free_valid[p]) begin
        free_vec_nxt[i_free_idx[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_vec_r <= '0;
      for (int i = READY_DEPTH; i < DEPTH; i++) begin
        free_vec_r[i] <= 1'b1;
      end
      last_valid_r <= 1'b0;
      last_idx_r   <= '0;
    end else begin
      free_vec_r   <= free_vec_nxt;
      last_valid_r <= pick;
      last_idx_r   <= pick_idx;
    end
  end

  // Ready queue, prefilled with the first entries after reset
  always_comb begin
    ready_count_nxt = ready_count_r;
    if (i_pop) begin
      ready_count_nxt = ready_count_nxt - 1'b1;
    end
    if (pick) begin
      ready_count_nxt = ready_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < READY_DEPTH; i++) begin
        ready_r[i] <= IDX_W'(i);
      end
      ready_count_r <= READY_W'(READY_DEPTH);
    end else begin
      for (int i = 0; i < READY_DEPTH; i++) begin
        logic [READY_W-1:0] src;
        src = READY_W'(i) + READY_W'(i_pop);
        if (src < ready_count_r) begin
          ready_r[i] <= ready_r[src[$clog2(READY_DEPTH)-1:0]];
        end else if (pick && READY_W'(i) == ready_count_r - READY_W'(i_pop)) begin
          ready_r[i] <= pick_idx;
        end
      end
      ready_count_r <= ready_count_nxt;
    end
  end

  // Count free entries, the ready queue included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= COUNT_W'(DEPTH);
    end else begin
      logic [COUNT_W-1:0] freed;
      freed = '0;
      for (int p = 0; p < FREE_PORTS; p++) begin
        freed = freed + COUNT_W'(i_free_valid[p]);
      end
      count_r <= count_r + freed - COUNT_W'(i_pop);
    end
  end

  assign o_avail = (ready_count_r != '0);
  assign o_idx   = ready_r[0];
  assign o_count = count_r;

  // Assertions
  a_pop_when_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_avail);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(DEPTH));

  a_ready_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_count_r <= READY_W'(READY_DEPTH));

  a_ready_within_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(ready_count_r) <= o_count);

  a_pick_was_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> free_vec_r[pick_idx]);

  if (PAD > DEPTH) begin : g_pad_check
    a_pad_never_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_vec_r[PAD-1:DEPTH] == '0);
  end

  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_free_checks
    a_free_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free_valid[p] |-> int'(i_free_idx[p]) < DEPTH);

    a_free_not_already_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free_valid[p] |-> !free_vec_r[i_free_idx[p]]);
  end

endmodule
