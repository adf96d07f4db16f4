// Crossbar requests: every head judged for the arbiters and the admission

module kus_xbar_req
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter bit KUS_EN_CUT_THROUGH = 1'b1,
    parameter int GUARD_ENTRIES = 2
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic            [NUM_SOURCES-1:0]                             i_src_up,
    input  logic            [  NUM_DESTS-1:0]                             i_port_ok,
    // queue heads
    input  voq_head_valid_t [NUM_SOURCES-1:0]                             i_head_valid,
    input  voq_heads_t      [NUM_SOURCES-1:0]                             i_head,
    // TLPs arriving on each ingress slot
    input  logic            [            2:0][          3:0]              i_rx_busy,
    input  hid_t            [            2:0][          3:0]              i_rx_hid,
    input  logic            [            2:0][          3:0][        4:0] i_rx_cells,
    input  logic            [            2:0][          3:0]              i_rx_end,
    input  logic            [            2:0][          3:0]              i_rx_end_bad,
    input  bif_e            [            2:0]                             i_bif_mode,
    input  logic            [  NUM_PORTS-1:0][          2:0]              i_pl_speed,
    input  logic            [  NUM_PORTS-1:0][          4:0]              i_pl_width,
    input  logic                                                          i_ct_enable,
    input  logic            [            4:0]                             i_ct_margin,
    // room at each egress port, registered
    input  logic            [  NUM_DESTS-1:0][  NUM_CLS-1:0]              i_hdr_ok,
    input  logic            [  NUM_DESTS-1:0][  NUM_CLS-1:0][        7:0] i_data_avail,
    input  logic            [  NUM_DESTS-1:0][          6:0]              i_fifo_avail,
    // retries of the sources
    input  logic            [NUM_SOURCES-1:0]                             i_retry,
    input  slot_t           [NUM_SOURCES-1:0]                             i_retry_slot,
    input  hid_t            [NUM_SOURCES-1:0]                             i_retry_hid,
    // requests per egress port, ingress port and class, registered
    output logic            [  NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] o_want,
    output logic            [  NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] o_paid,
    output logic            [  NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] o_cand,
    // heads of the path of each source's burst, judged for the admission
    input  slot_t           [NUM_SOURCES-1:0]                             i_path_slot,
    input  port_t           [NUM_SOURCES-1:0]                             i_path_port,
    input  logic            [NUM_SOURCES-1:0][  NUM_CLS-1:0]              i_path_valid,
    input  voq_head_t       [NUM_SOURCES-1:0][  NUM_CLS-1:0]              i_path_head,
    output logic            [NUM_SOURCES-1:0][  NUM_CLS-1:0]              o_path_ok,
    output logic            [NUM_SOURCES-1:0][  NUM_CLS-1:0]              o_path_arriving
);

  logic [NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] want_nxt;
  logic [NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] paid_nxt;
  logic [NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] cand_nxt;

  // Cut-through and bad TLP guards per ingress slot
  logic [2:0][3:0][MAX_TLP_CELLS:0] size_ok;
  logic [2:0][3:0] in_progress_ok_r;
  logic [2:0][3:0] retried_r;
  hid_t [2:0][3:0] retried_hid_r;
  logic [2:0][3:0][GUARD_ENTRIES-1:0] guard_valid_r;
  hid_t [2:0][3:0][GUARD_ENTRIES-1:0] guard_hid_r;
  logic [2:0][3:0] slot_block_r;
  logic ct_allowed;

  // TLP shown on each slot last cycle, and whether the slot still shows it
  logic [2:0][3:0] rx_busy_r;
  hid_t [2:0][3:0] rx_hid_r;
  logic [2:0][3:0] rx_same;
  logic [NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] arriving;
  logic [NUM_DESTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] arrived_last;

  assign ct_allowed = KUS_EN_CUT_THROUGH && i_ct_enable;

  // Credit check of one head against the registered remainders
  function automatic logic credit_for(int port, cls_e cls, logic [7:0] data_cr);
    logic ok;
    ok = 1'b1;
    if (port != LOCAL_PORT) begin
      ok = i_hdr_ok[port][cls] && (i_data_avail[port][cls] >= data_cr);
    end
    return ok;
  endfunction

  // Tell whether the head's TLP was arriving on its slot last cycle. A queued TLP has been
  // arriving for several cycles before its head is shown, so it is still arriving now only if it
  // was last cycle and the slot still shows it (rx_same), which compares the late slot inputs
  // once per slot instead of once per head.
  function automatic logic arrived_on(int source, int slot, hid_t hid);
    if (source == LOCAL_SOURCE) return 1'b0;
    return rx_busy_r[source][slot] && (rx_hid_r[source][slot] == hid);
  endfunction

  // Take this cycle's start rule for a head of the TLP arriving on its slot. The head selects
  // the bit of its own size, so the arrival cycle holds the compare and one multiplexer, and no
  // search of the slot's heads.
  function automatic logic rule_now(int source, int slot, logic [7:0] data_cr);
    logic [7:0] total;
    if (source == LOCAL_SOURCE) return 1'b0;
    total = 8'((9'(data_cr) + 9'd1) >> 1);
    return (total <= 8'(MAX_TLP_CELLS)) && size_ok[source][slot][total[4:0]];
  endfunction

  // Take last cycle's start rule for the TLP the slot showed then
  function automatic logic rule_last(int source, slot_t slot);
    if (source == LOCAL_SOURCE) return 1'b0;
    return in_progress_ok_r[source][slot];
  endfunction

  // Tell whether the head's TLP may leave the ingress buffer now
  // (the requests use this cycle's start rule, the admission last cycle's, which only grows)
  function automatic logic ready_to_send(int source, int slot, hid_t hid, logic in_progress,
                                         logic ct_ok);
    logic ok;
    ok = 1'b1;
    if (source != LOCAL_SOURCE) begin
      if (in_progress) begin
        ok = ct_allowed && ct_ok &&
            !(retried_r[source][slot] && (retried_hid_r[source][slot] == hid));
      end
      for (int g = 0; g < GUARD_ENTRIES; g++) begin
        if (guard_valid_r[source][slot][g] && (guard_hid_r[source][slot][g] == hid)) begin
          ok = 1'b0;
        end
      end
      if (slot_block_r[source][slot]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        rx_same[s][k] = i_rx_busy[s][k] && (i_rx_hid[s][k] == rx_hid_r[s][k]);
      end
    end
  end

  // Register the requests of every ingress port to every egress port. The arbiters see every
  // head that may leave, whatever the room at its port, so that a port whose room another
  // ingress port keeps taking still gets its turn.
  always_comb begin
    want_nxt = '0;
    paid_nxt = '0;
    cand_nxt = '0;
    for (int p = 0; p < NUM_DESTS; p++) begin
      for (int i = 0; i < NUM_DESTS; i++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          int   s;
          int   k;
          logic head_ok;
          logic credit;
          logic room;
          s = xb_source_of(i);
          k = xb_slot_of(i);
          head_ok = i_head_valid[s][k][p][c] && i_port_ok[p];
          credit = credit_for(p, cls_e'(c), i_head[s][k][p][c].data_cr);
          room = credit && (i_fifo_avail[p] >= 7'(i_head[s][k][p][c].segs));
          arrived_last[p][i][c] = arrived_on(s, k, i_head[s][k][p][c].hid);
          arriving[p][i][c] = 1'b0;
          if (s != LOCAL_SOURCE) begin
            arriving[p][i][c] = arrived_last[p][i][c] && rx_same[s][k];
          end
          want_nxt[p][i][c] = head_ok && i_src_up[s] && ready_to_send(
            s,
            k,
            i_head[s][k][p][c].hid,
            arriving[p][i][c],
            rule_now(
              s, k, i_head[s][k][p][c].data_cr)
          );
          paid_nxt[p][i][c] = want_nxt[p][i][c] && credit;
          cand_nxt[p][i][c] = want_nxt[p][i][c] && room;
        end
      end
    end
  end

  // Judge the heads of each burst's path for the admission: valid, credits and FIFO space
  // against the registered remainders, the start rule and the bad TLP guard. The path is
  // selected first, so each source compares three heads. A TLP that was arriving last cycle is
  // judged by last cycle's start rule, whether it is still arriving or has just ended, so that
  // no slot input of this cycle reaches the admission. Its source takes a TLP whose end came in
  // the cycle of its push or the cycle before as fully arrived.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        int   p;
        int   k;
        logic room;
        p = int'(i_path_port[s]);
        k = int'(i_path_slot[s]);
        room = credit_for(p, cls_e'(c), i_path_head[s][c].data_cr) &&
            (i_fifo_avail[p] >= 7'(i_path_head[s][c].segs));
        o_path_arriving[s][c] = arrived_on(s, k, i_path_head[s][c].hid);
        o_path_ok[s][c] = i_path_valid[s][c] && i_port_ok[p] && room &&
            ready_to_send(s, k, i_path_head[s][c].hid, o_path_arriving[s][c], rule_last(s, slot_t'(k)));
      end
    end
  end

  // Cut-through start rule, retried TLPs and bad TLP guard of each ingress slot
  kus_xbar_guard #(
      .GUARD_ENTRIES(GUARD_ENTRIES)
  ) u_guard (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_valid (i_head_valid[2:0]),
      .i_head       (i_head[2:0]),
      .i_rx_busy    (i_rx_busy),
      .i_rx_hid     (i_rx_hid),
      .i_rx_cells   (i_rx_cells),
      .i_rx_end     (i_rx_end),
      .i_rx_end_bad (i_rx_end_bad),
      .i_bif_mode   (i_bif_mode),
      .i_pl_speed   (i_pl_speed),
      .i_pl_width   (i_pl_width),
      .i_ct_margin  (i_ct_margin),
      .i_retry      (i_retry),
      .i_retry_slot (i_retry_slot),
      .i_retry_hid  (i_retry_hid),
      .o_size_ok    (size_ok),
      .o_ct_ok      (in_progress_ok_r),
      .o_retried    (retried_r),
      .o_retried_hid(retried_hid_r),
      .o_guard_valid(guard_valid_r),
      .o_guard_hid  (guard_hid_r),
      .o_slot_block (slot_block_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_want    <= '0;
      o_paid    <= '0;
      o_cand    <= '0;
      rx_busy_r <= '0;
      rx_hid_r  <= '0;
    end else begin
      o_want    <= want_nxt;
      o_paid    <= paid_nxt;
      o_cand    <= cand_nxt;
      rx_busy_r <= i_rx_busy;
      rx_hid_r  <= i_rx_hid;
    end
  end


  // Assertions
  for (genvar s = 0; s < 3; s++) begin : g_arrival_checks
    for (genvar k = 0; k < ((s == 0) ? 1 : STACK_SLOTS); k++) begin : g_slot
      logic [NUM_DESTS-1:0][NUM_CLS-1:0] shown;
      logic [NUM_DESTS-1:0][NUM_CLS-1:0] seen;
      always_comb begin
        for (int p = 0; p < NUM_DESTS; p++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            shown[p][c] = i_head_valid[s][k][p][c] && i_rx_busy[s][k] &&
                (i_rx_hid[s][k] == i_head[s][k][p][c].hid);
            seen[p][c] = arriving[p][xb_port_of(s, k)][c];
          end
        end
      end

      // A head whose TLP is still arriving was arriving on its slot in the cycle before
      a_arrival_seen_before :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (shown & ~seen) == '0);
    end
  end

endmodule
