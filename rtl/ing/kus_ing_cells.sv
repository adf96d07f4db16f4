// Ingress payload cell store

module kus_ing_cells
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int DATA_CELLS = 2048,
    localparam int BANK_CELLS = DATA_CELLS / 4,
    localparam int LOCAL_W = $clog2(BANK_CELLS),
    localparam int COUNT_W = $clog2(BANK_CELLS + 1),
    localparam int PUSHES = 2 * ING_LANES
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    // cells to write, each with its bank
    input  logic           [ PUSHES-1:0]                            i_push_valid,
    input  logic           [ PUSHES-1:0][         1:0]              i_push_bank,
    input  ing_cellq_t     [ PUSHES-1:0]                            i_push,
    output ing_cell_done_t [        3:0]                            o_done,
    // space accounting
    input  logic           [        3:0][         6:0]              i_reserve,
    input  logic           [        3:0][         6:0]              i_unreserve,
    input  logic           [        3:0][         3:0]              i_free_valid,
    input  logic           [        3:0][         3:0][LOCAL_W-1:0] i_free_local,
    output logic           [        1:0]                            o_least,
    output logic           [COUNT_W-1:0]                            o_min_free,
    // crossbar reads
    input  logic           [        3:0]                            i_rd_en,
    input  cell_t          [        3:0]                            i_rd_cell,
    output logic           [        3:0][SEG_BITS-1:0]              o_rd_data,
    output logic                                                    o_queues_empty
);

  localparam int QUEUE_W = $clog2(CELL_QUEUE_DEPTH + 1);

  localparam int SLOT_W = $clog2(CELL_QUEUE_DEPTH);

  logic [3:0][QUEUE_W-1:0] queue_count_r;
  logic [3:0][SLOT_W-1:0] queue_head_r;
  logic [3:0][SLOT_W-1:0] queue_tail_r;
  logic [3:0] write;
  logic [3:0] pushed;
  ing_cellq_t [3:0] head;
  logic [3:0] list_avail;
  logic [3:0][LOCAL_W-1:0] list_idx;
  logic [3:0][COUNT_W-1:0] list_count;
  logic signed [COUNT_W+1:0] space_r[4];
  logic [3:0] rd_en_r;
  logic [3:0][LOCAL_W-1:0] rd_local_r;
  ing_cell_done_t [3:0] done_r;

  // Queue cells per bank in a ring, several pushes and one write a cycle. Pushes go to the places
  // after the registered tail whatever the write does, so the write reaches no queue register.
  for (genvar b = 0; b < 4; b++) begin : g_bank
    ing_cellq_t [CELL_QUEUE_DEPTH-1:0] queue_r;

    // Write the first pushed cell at once when the queue is empty, so that the queue costs no
    // cycle on an unloaded bank. The cell also takes the head place, which the write passes.
    always_comb begin
      pushed[b] = 1'b0;
      head[b]   = queue_r[queue_head_r[b]];
      for (int p = PUSHES - 1; p >= 0; p--) begin
        if (i_push_valid[p] && i_push_bank[p] == 2'(b)) begin
          pushed[b] = 1'b1;
          if (queue_count_r[b] == '0) begin
            head[b] = i_push[p];
          end
        end
      end
    end

    assign write[b] = ((queue_count_r[b] != '0) || pushed[b]) && list_avail[b];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queue_count_r[b] <= '0;
        queue_head_r[b]  <= '0;
        queue_tail_r[b]  <= '0;
      end else begin
        logic [QUEUE_W-1:0] count;
        logic [ SLOT_W-1:0] tail;
        count = queue_count_r[b] - QUEUE_W'(write[b]);
        tail  = queue_tail_r[b];
        for (int p = 0; p < PUSHES; p++) begin
          if (i_push_valid[p] && i_push_bank[p] == 2'(b)) begin
            count = count + 1'b1;
            tail  = tail + 1'b1;
          end
        end
        queue_count_r[b] <= count;
        queue_head_r[b]  <= queue_head_r[b] + SLOT_W'(write[b]);
        queue_tail_r[b]  <= tail;
      end
    end

    always_ff @(posedge i_clk) begin
      logic [SLOT_W-1:0] tail;
      tail = queue_tail_r[b];
      for (int p = 0; p < PUSHES; p++) begin
        if (i_push_valid[p] && i_push_bank[p] == 2'(b)) begin
          queue_r[tail] <= i_push[p];
          tail = tail + 1'b1;
        end
      end
    end

    kus_ing_freelist #(
        .DEPTH     (BANK_CELLS),
        .FREE_PORTS(4)
    ) u_list (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_free_valid(i_free_valid[b]),
        .i_free_idx  (i_free_local[b]),
        .i_pop       (write[b]),
        .o_avail     (list_avail[b]),
        .o_idx       (list_idx[b]),
        .o_count     (list_count[b])
    );

    kus_ram_1r1w #(
        .DEPTH(BANK_CELLS),
        .WIDTH(SEG_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (write[b]),
        .i_wr_addr(list_idx[b]),
        .i_wr_data(head[b].data),
        .i_rd_en  (rd_en_r[b]),
        .i_rd_addr(rd_local_r[b]),
        .o_rd_data(o_rd_data[b])
    );

    // Report the written cell
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_r[b].valid <= 1'b0;
      end else begin
        done_r[b].valid <= write[b];
      end
    end

    always_ff @(posedge i_clk) begin
      done_r[b].tc <= head[b].tc;
      done_r[b].idx <= head[b].idx;
      done_r[b].number <= cell_t'({list_idx[b], 2'(b)});
    end

    // Register the read request
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_en_r[b] <= 1'b0;
      end else begin
        rd_en_r[b] <= i_rd_en[b];
      end
    end

    always_ff @(posedge i_clk) begin
      rd_local_r[b] <= LOCAL_W'(i_rd_cell[b] >> 2);
    end

    // Track space that no TLP has claimed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        space_r[b] <= (COUNT_W + 2)'(BANK_CELLS);
      end else begin
        logic signed [COUNT_W+1:0] freed;
        freed = '0;
        for (int m = 0; m < 4; m++) begin
          freed = freed + (COUNT_W + 2)'(i_free_valid[b][m]);
        end
        space_r[b] <= space_r[b] - (COUNT_W + 2)'(i_reserve[b]) + (COUNT_W + 2)'(i_unreserve[b])
                    + freed;
      end
    end
  end

  assign o_done = done_r;

  // Find the least free bank by unclaimed space, the highest index on ties
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_least    <= 2'd3;
      o_min_free <= COUNT_W'(BANK_CELLS);
    end else begin
      for (int b = 0; b < 4; b++) begin
        logic last;
        last = 1'b1;
        for (int a = 0; a < 4; a++) begin
          if (a != b && !(space_r[a] > space_r[b] || (space_r[a] == space_r[b] && a < b))) begin
            last = 1'b0;
          end
        end
        if (last) begin
          o_least    <= 2'(b);
          o_min_free <= (space_r[b] < 0) ? '0 : COUNT_W'(space_r[b]);
        end
      end
    end
  end

  assign o_queues_empty = (queue_count_r == '0);

  // Assertions
  for (genvar b = 0; b < 4; b++) begin : g_checks
    a_queue_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_count_r[b] <= QUEUE_W'(CELL_QUEUE_DEPTH));

    a_read_own_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_en[b] |-> i_rd_cell[b][1:0] == 2'(b));

    a_space_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) space_r[b] >= 0);

    a_space_within_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        space_r[b] <= (COUNT_W + 2)'(list_count[b]));

    a_queue_waits_for_space :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_count_r[b] != '0 |-> list_count[b] != '0);
  end

endmodule
