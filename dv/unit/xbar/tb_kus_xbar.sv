// Crossbar unit testbench

`timescale 1ns / 1ps

module tb_kus_xbar;
  import kus_pkg::*;
  import kus_xbar_pkg::*;

  localparam int CELLS = 2048;
  localparam int HIDS = 1024;
  localparam int MAX_TLPS = 8192;
  localparam int SLOT0_FIFO_SEGS = 120;
  localparam int MAX_FRAME_SEGS = 17;

  logic                                                      clk;
  logic                                                      rst_n;
  logic            [            2:0]                         stack_rst_n;
  logic            [            2:0]                         hdr_rd_en;
  hid_t            [            2:0]                         hdr_rd_hid;
  hdr_entry_t      [            2:0]                         hdr_rd_data;
  logic            [            2:0][3:0]                    cell_rd_en;
  cell_t           [            2:0][3:0]                    cell_rd_cell;
  logic            [            2:0][3:0][     SEG_BITS-1:0] cell_rd_data;
  logic            [            2:0][3:0]                    rx_busy;
  hid_t            [            2:0][3:0]                    rx_hid;
  logic            [            2:0][3:0][              4:0] rx_cells;
  cell_t           [            2:0][3:0][MAX_TLP_CELLS-1:0] rx_cellmap;
  logic            [            2:0][3:0]                    rx_end;
  logic            [            2:0][3:0]                    rx_end_bad;
  logic                                                      lhdr_rd_en;
  hid_t                                                      lhdr_rd_hid;
  hdr_entry_t                                                lhdr_rd_data;
  logic            [            2:0]                         eg_valid;
  slot_t           [            2:0]                         eg_slot;
  beat_t           [            2:0]                         eg_beat;
  logic            [            2:0][3:0][              2:0] eg_ret;
  logic                                                      loc_valid;
  beat_t                                                     loc_beat;
  logic            [            2:0]                         loc_ret;
  fc_lim_set_t     [  NUM_PORTS-1:0]                         fc_limit;
  logic            [  NUM_PORTS-1:0]                         fc_limit_valid;
  port_state_t     [  NUM_DESTS-1:0]                         port_state;
  logic            [  NUM_DESTS-1:0][7:0]                    weight;
  csr_dl_t                                                   csr_dl;
  bif_e            [            2:0]                         bif_mode;
  logic            [  NUM_PORTS-1:0][              2:0]      pl_speed;
  logic            [  NUM_PORTS-1:0][              4:0]      pl_width;
  logic            [            2:0]                         stack_idle;
  voq_head_valid_t [NUM_SOURCES-1:0]                         head_valid;
  voq_heads_t      [NUM_SOURCES-1:0]                         head;
  voq_head_valid_t [NUM_SOURCES-1:0]                         next_valid;
  voq_heads_t      [NUM_SOURCES-1:0]                         next;
  logic            [  NUM_DESTS-1:0]                         dest_inflight;
  logic            [NUM_SOURCES-1:0]                         xfer_start;
  slot_t           [NUM_SOURCES-1:0]                         xfer_slot;
  port_t           [NUM_SOURCES-1:0]                         xfer_dest;
  cls_e            [NUM_SOURCES-1:0]                         xfer_cls;
  logic            [NUM_SOURCES-1:0]                         xfer_end;
  xfer_end_e       [NUM_SOURCES-1:0]                         xfer_result;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kus_xbar #(
      .KUS_EN_CUT_THROUGH(1'b1),
      .LOC_FIFO_SEGS     (32)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_stack_rst_n   (stack_rst_n),
      .o_hdr_rd_en     (hdr_rd_en),
      .o_hdr_rd_hid    (hdr_rd_hid),
      .i_hdr_rd_data   (hdr_rd_data),
      .o_cell_rd_en    (cell_rd_en),
      .o_cell_rd_cell  (cell_rd_cell),
      .i_cell_rd_data  (cell_rd_data),
      .i_rx_busy       (rx_busy),
      .i_rx_hid        (rx_hid),
      .i_rx_cells      (rx_cells),
      .i_rx_cellmap    (rx_cellmap),
      .i_rx_end        (rx_end),
      .i_rx_end_bad    (rx_end_bad),
      .o_lhdr_rd_en    (lhdr_rd_en),
      .o_lhdr_rd_hid   (lhdr_rd_hid),
      .i_lhdr_rd_data  (lhdr_rd_data),
      .o_eg_valid      (eg_valid),
      .o_eg_slot       (eg_slot),
      .o_eg_beat       (eg_beat),
      .i_eg_ret        (eg_ret),
      .o_loc_valid     (loc_valid),
      .o_loc_beat      (loc_beat),
      .i_loc_ret       (loc_ret),
      .i_fc_limit      (fc_limit),
      .i_fc_limit_valid(fc_limit_valid),
      .i_port_state    (port_state),
      .i_weight        (weight),
      .i_csr_dl        (csr_dl),
      .i_bif_mode      (bif_mode),
      .i_pl_speed      (pl_speed),
      .i_pl_width      (pl_width),
      .o_stack_idle    (stack_idle),
      .i_head_valid    (head_valid),
      .i_head          (head),
      .i_next_valid    (next_valid),
      .i_next          (next),
      .o_dest_inflight (dest_inflight),
      .o_xfer_start    (xfer_start),
      .o_xfer_slot     (xfer_slot),
      .o_xfer_dest     (xfer_dest),
      .o_xfer_cls      (xfer_cls),
      .o_xfer_end      (xfer_end),
      .o_xfer_result   (xfer_result)
  );

  // Random numbers that every simulator draws alike
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // TLPs of the test, indexed by number
  int                         t_source       [ MAX_TLPS];
  int                         t_slot         [ MAX_TLPS];
  int                         t_dest         [ MAX_TLPS];
  cls_e                       t_cls          [ MAX_TLPS];
  int                         t_hid          [ MAX_TLPS];
  int                         t_pay          [ MAX_TLPS];
  int                         t_len          [ MAX_TLPS];
  int                         t_segs         [ MAX_TLPS];
  int                         t_cr           [ MAX_TLPS];
  bit                         t_bad          [ MAX_TLPS];
  bit                         t_good         [ MAX_TLPS];
  int                         t_nullified    [ MAX_TLPS];
  logic       [         31:0] t_dw           [ MAX_TLPS] [        $];
  int                         tlps;

  // Ingress buffer model
  hdr_entry_t                 hdr_store      [        3] [     HIDS];
  hdr_entry_t                 lhdr_store     [     HIDS];
  logic       [ SEG_BITS-1:0] cell_mem       [        3] [    CELLS];
  int                         hid_tlp        [        4] [     HIDS];
  int                         next_hid       [        4];
  int                         next_cell      [        3];

  // Queue model: TLP numbers per source, slot, egress port and class
  int                         queue          [        4] [        4] [NUM_DESTS][NUM_CLS][$];
  int                         open_list      [        4] [        $];
  bit                         t_unlinked     [ MAX_TLPS];
  int                         max_open       [        4];

  // Arriving TLPs per slot
  int                         arrive_tlp     [        3] [        4];
  int                         arrive_rate    [        3] [        4];
  int                         arrive_stall   [        3] [        4];
  int                         arrive_milli   [        3] [        4];
  int                         arrive_budget  [        3] [        4];
  int                         end_wait       [        3] [        4];
  bit                         was_shown      [        3] [        4];
  bit                         prev_busy      [        3] [        4];
  int                         prev_hid       [        3] [        4];
  int                         prev_cells     [        3] [        4];
  bit                         prev2_busy     [        3] [        4];
  int                         prev2_hid      [        3] [        4];
  int                         prev2_cells    [        3] [        4];
  voq_head_valid_t [NUM_SOURCES-1:0] prev_head_valid;
  voq_head_valid_t [NUM_SOURCES-1:0] prev_next_valid;
  logic            [NUM_SOURCES-1:0] prev_start;
  slot_t           [NUM_SOURCES-1:0] prev_start_slot;
  port_t           [NUM_SOURCES-1:0] prev_start_dest;
  cls_e            [NUM_SOURCES-1:0] prev_start_cls;
  // Queues hidden for a cycle before a bad entry is unlinked from them
  bit                         q_hidden       [4] [4] [NUM_DESTS] [NUM_CLS];
  int                         unlink_armed   [$];
  int                         prev_arrive_tlp[        3] [        4];

  // Egress side
  int                         fifo_fill      [NUM_DESTS];
  int                         fifo_size      [NUM_DESTS];
  int                         drain_rate     [NUM_DESTS];
  logic       [         31:0] frame_dw       [NUM_DESTS] [        $];
  bit                         in_frame       [NUM_DESTS];
  int                         good_hdr       [NUM_PORTS] [  NUM_CLS];
  int                         good_data      [NUM_PORTS] [  NUM_CLS];
  int                         lim_hdr        [NUM_PORTS] [  NUM_CLS];
  int                         lim_data       [NUM_PORTS] [  NUM_CLS];
  int                         ret_delay      [        $];
  int                         ret_port       [        $];
  int                         ret_cls        [        $];
  int                         ret_cr         [        $];

  longint                     cycle;
  int                         errors;
  int                         frames_good;
  int                         frames_null;
  int                         retries;
  int                         drops;
  int                         seed;
  int                         expect_retries;
  int                         force_pay;
  bit                         force_pay_zero;
  bit                         no_stall;
  bit                         hold_returns;
  bit                         stale_show;
  bit                         stall_port     [NUM_DESTS];
  bit                         t_lost         [ MAX_TLPS];
  bit                         t_nocredit     [ MAX_TLPS];
  // Cycle in which each port was first sampled down, and frames its FIFO dropped
  int                         down_at        [NUM_DESTS];
  bit                         was_down       [NUM_DESTS];
  int                         frames_dropped;
  int                         down_retries;
  // Posted TLPs of each path in queue order, for the ordering check
  int                         posted_order   [4] [4] [NUM_DESTS] [$];
  // Bad ends are unlinked this many cycles later at most, 12 unless a case stretches it
  int                         unlink_max;
  // Retries seen with each count of commits waiting in the source's end queue
  int                         retry_eq       [3];
  logic       [NUM_DESTS-1:0] t_bmask        [ MAX_TLPS];
  bit                         t_is_bcast     [ MAX_TLPS];
  int                         port_frames    [NUM_DESTS];
  int                         port_segs      [NUM_DESTS];
  int                         pair_segs      [NUM_DESTS] [NUM_DESTS];
  longint                     port_first     [NUM_DESTS];
  longint                     port_last      [NUM_DESTS];
  int                         ct_starts      [        3];
  int                         ct_fraction    [        3];
  bit                         inf_port       [NUM_PORTS];
  bit                         l1_port        [NUM_DESTS];
  int                         unlink_tlp     [        $];
  bit                         t_started      [ MAX_TLPS];
  int                         starts_total;
  int                         unlink_at      [        $];

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("ERROR: [%0d] %s", cycle, what);
  endfunction

  function automatic int port_source(int port);
    if (port == 0) return 0;
    if (port <= 4) return 1;
    if (port <= 8) return 2;
    return 3;
  endfunction

  function automatic int port_slot(int port);
    if ((port == 0) || (port == 9)) return 0;
    if (port <= 4) return port - 1;
    return port - 5;
  endfunction

  function automatic int port_number(int source, int slot);
    if (source == 0) return 0;
    if (source == 3) return 9;
    return 4 * source - 3 + slot;
  endfunction

  // Make one TLP, store it in its ingress buffer and describe its expected frame
  function automatic int make_tlp(int source, int slot, int dest, cls_e cls, bit arriving, bit bad);
    int            n;
    int            pay;
    int            hdws;
    bit            td;
    bit            t0;
    tlp_hdr_t      hdr;
    int            h;
    int            cells;
    int            first;
    int_frame_dw_t frame;
    if (tlps >= MAX_TLPS) $fatal(1, "tb_kus_xbar: more than %0d TLPs", MAX_TLPS);
    n = tlps++;
    h = next_hid[source];
    next_hid[source] = (next_hid[source] + 1) % HIDS;
    hdws = (range(0, 1) == 1) ? 4 : 3;
    td = (source != 3) && (range(0, 3) == 0);
    t0 = 1'b0;
    if (source == 3) begin
      // The local source carries at most one payload DW
      if (force_pay_zero) pay = 0;
      else if (force_pay > 0) pay = 1;
      else pay = range(0, 1);
    end else if (force_pay_zero) begin
      pay = 0;
    end else if (force_pay > 0) begin
      pay = force_pay;
    end else begin
      pay = (cls == CLS_NP) ? 0 : range(1, 128);
    end
    hdr = '0;
    hdr[7:5] = (pay != 0) ? ((hdws == 4) ? FMT_4DW_D : FMT_3DW_D) : ((hdws == 4) ? FMT_4DW : FMT_3DW);
    if (cls == CLS_CPL) begin
      hdr[4:0] = TYPE_CPL;
    end else if ((cls == CLS_NP) && (range(0, 2) == 0)) begin
      hdr[4:0] = TYPE_CFG1;
      t0 = 1'b1;
    end else begin
      hdr[4:0] = TYPE_MEM;
    end
    hdr[23]            = td;
    hdr[17:16]         = 2'(pay >> 8);
    hdr[31:24]         = 8'(pay);
    hdr[79:64]         = 16'(n);
    hdr[127:96]        = 32'(rnd());
    t_source[n]        = source;
    t_slot[n]          = slot;
    t_dest[n]          = dest;
    t_cls[n]           = cls;
    t_hid[n]           = h;
    t_pay[n]           = pay;
    t_len[n]           = 1 + hdws + pay + int'(td) + 1;
    t_segs[n]          = (t_len[n] + 7) / 8;
    t_cr[n]            = (pay + 3) / 4;
    t_bad[n]           = bad;
    t_good[n]          = 1'b0;
    t_nullified[n]     = 0;
    t_unlinked[n]      = 1'b0;
    t_lost[n]          = 1'b0;
    t_nocredit[n]      = 1'b0;
    t_bmask[n]         = '0;
    t_is_bcast[n]      = 1'b0;
    t_started[n]       = 1'b0;
    hid_tlp[source][h] = n;

    // Expected frame with the internal framing DW
    frame              = '0;
    frame.len_dw       = 11'(t_len[n]);
    frame.src_port     = port_t'(port_number(source, slot));
    frame.disp         = DISP_FWD;
    t_dw[n].delete();
    t_dw[n].push_back(frame);
    for (int i = 0; i < hdws; i++) begin
      logic [31:0] dw;
      dw = hdr[32*i+:32];
      if ((i == 0) && t0) dw[4:0] = TYPE_CFG0;
      t_dw[n].push_back(dw);
    end

    if (source == 3) begin
      lhdr_store[h].hdr    = hdr;
      lhdr_store[h].digest = 32'(rnd());
      lhdr_store[h].pay_dw = pay_dw_t'(pay);
      lhdr_store[h].cells  = '0;
      if (pay != 0) t_dw[n].push_back(lhdr_store[h].digest);
    end else begin
      hdr_store[source][h].hdr    = hdr;
      hdr_store[source][h].digest = 32'(rnd());
      hdr_store[source][h].pay_dw = pay_dw_t'(pay);
      cells = (pay + 7) / 8;
      first = next_cell[source];
      next_cell[source] = (next_cell[source] + cells + range(0, 3)) % CELLS;
      for (int c = 0; c < MAX_TLP_CELLS; c++) begin
        hdr_store[source][h].cells[c] = cell_t'((first + c) % CELLS);
      end
      for (int c = 0; c < cells; c++) begin
        logic [SEG_BITS-1:0] data;
        for (int w = 0; w < SEG_DWS; w++) data[32*w+:32] = 32'(rnd());
        cell_mem[source][(first+c)%CELLS] = data;
        for (int w = 0; w < SEG_DWS; w++) begin
          if (8 * c + w < pay) t_dw[n].push_back(data[32*w+:32]);
        end
      end
      if (td) t_dw[n].push_back(hdr_store[source][h].digest);
    end
    t_dw[n].push_back(32'd0);

    queue[source][slot][dest][cls].push_back(n);
    if (cls == CLS_P) posted_order[source][slot][dest].push_back(n);
    if (arriving) begin
      arrive_tlp[source][slot] = n;
    end
    return n;
  endfunction

  bit rollback_busy[4];

  // A port is down for the queues' flush unless it is present, dl_up, not contained and not flushed
  function automatic bit port_is_down(int port);
    if (port == 9) return 1'b0;
    return !(port_state[port].present && port_state[port].dl_up && !port_state[port].contained &&
             !port_state[port].flush);
  endfunction

  // Present the heads of the queue model
  // A TLP reaches its queue head only after its slot has shown it, as routing takes cycles, and
  // the crossbar relies on that
  function automatic bit entry_shown(int s, int k, int n);
    return !((s < 3) && (arrive_tlp[s][k] == n) &&
             !(prev_busy[s][k] && (prev_hid[s][k] == t_hid[n])));
  endfunction

  function automatic voq_head_t entry_of(int n);
    voq_head_t h;
    h            = '0;
    h.hid        = hid_t'(t_hid[n]);
    h.segs       = segs_t'(t_segs[n]);
    h.data_cr    = 8'(t_cr[n]);
    h.disp       = DISP_FWD;
    h.t0_convert = (t_dw[n][1][4:0] == TYPE_CFG0);
    return h;
  endfunction

  // Show the head and the next entry of every queue, as the queues do from their registers
  function automatic void update_heads();
    head_valid = '0;
    next_valid = '0;
    for (int s = 0; s < 4; s++) head[s] = '0;
    for (int s = 0; s < 4; s++) next[s] = '0;
    for (int s = 0; s < 4; s++) begin
      for (int k = 0; k < 4; k++) begin
        for (int d = 0; d < NUM_DESTS; d++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            if ((queue[s][k][d][c].size() != 0) && !rollback_busy[s] && !q_hidden[s][k][d][c]) begin
              int n;
              n = queue[s][k][d][c][0];
              if (entry_shown(s, k, n)) begin
                head_valid[s][k][d][c] = 1'b1;
                head[s][k][d][c]       = entry_of(n);
                if (queue[s][k][d][c].size() > 1) begin
                  int m;
                  m = queue[s][k][d][c][1];
                  if (entry_shown(s, k, m)) begin
                    next_valid[s][k][d][c] = 1'b1;
                    next[s][k][d][c]       = entry_of(m);
                  end
                end
              end
            end
          end
        end
      end
    end
  endfunction

  // Ingress reads, data two cycles later
  hid_t  [2:0]      hdr_hid_q [2];
  logic  [2:0]      hdr_en_q  [2];
  cell_t [2:0][3:0] cell_q    [2];
  logic  [2:0][3:0] cell_en_q [2];
  hid_t             lhdr_hid_q[2];

  always @(posedge clk) begin
    hdr_hid_q[1]  <= hdr_hid_q[0];
    hdr_hid_q[0]  <= hdr_rd_hid;
    hdr_en_q[1]   <= hdr_en_q[0];
    hdr_en_q[0]   <= hdr_rd_en;
    cell_q[1]     <= cell_q[0];
    cell_q[0]     <= cell_rd_cell;
    cell_en_q[1]  <= cell_en_q[0];
    cell_en_q[0]  <= cell_rd_en;
    lhdr_hid_q[1] <= lhdr_hid_q[0];
    lhdr_hid_q[0] <= lhdr_rd_hid;
  end

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      hdr_rd_data[s] = hdr_store[s][hdr_hid_q[1][s]];
      for (int b = 0; b < 4; b++) begin
        cell_rd_data[s][b] = cell_mem[s][cell_q[1][s][b]];
      end
    end
    lhdr_rd_data = lhdr_store[lhdr_hid_q[1]];
  end

  // Check each cell read against the bank rule and the cells that have arrived
  function automatic void check_reads();
    for (int s = 0; s < 3; s++) begin
      for (int b = 0; b < 4; b++) begin
        if (cell_rd_en[s][b]) begin
          if (int'(cell_rd_cell[s][b][1:0]) != b) begin
            fail($sformatf(
                 "source %0d lane %0d read cell %0d of another bank", s, b, cell_rd_cell[s][b]));
          end
          for (int k = 0; k < 4; k++) begin
            int n;
            n = arrive_tlp[s][k];
            if ((n >= 0) && rx_busy[s][k]) begin
              int index;
              index = (int'(cell_rd_cell[s][b]) - int'(hdr_store[s][t_hid[n]].cells[0]) + CELLS) %
                  CELLS;
              if ((index < (t_pay[n] + 7) / 8) && (index >= int'(rx_cells[s][k]))) begin
                fail($sformatf(
                     "TLP %0d cell %0d read before it arrived (%0d in)", n, index, rx_cells[s][k]));
              end
            end
          end
        end
      end
    end
  endfunction

  // Advance the arriving TLPs at their link rate
  function automatic void arrive_step();
    rx_end     = '0;
    rx_end_bad = '0;
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        int n;
        n = arrive_tlp[s][k];
        if (n >= 0) begin
          int total;
          total            = (t_pay[n] + 7) / 8;
          rx_busy[s][k]    = 1'b1;
          rx_hid[s][k]     = hid_t'(t_hid[n]);
          rx_cellmap[s][k] = hdr_store[s][t_hid[n]].cells;
          if (arrive_stall[s][k] > 0) begin
            arrive_stall[s][k]--;
          end else if (int'(rx_cells[s][k]) < total) begin
            // A link slower than its slot hands over a beat of the slot once it has carried it
            bit beat_in;
            beat_in = 1'b1;
            if (arrive_milli[s][k] > 0) begin
              arrive_budget[s][k] += arrive_milli[s][k];
              beat_in = arrive_budget[s][k] >= 32000 * arrive_rate[s][k];
              if (beat_in) arrive_budget[s][k] -= 32000 * arrive_rate[s][k];
            end
            if (beat_in) begin
              rx_cells[s][k] = 5'((int'(rx_cells[s][k]) + arrive_rate[s][k] > total) ? total :
                                  int'(rx_cells[s][k]) + arrive_rate[s][k]);
            end
          end else if (end_wait[s][k] > 0) begin
            end_wait[s][k]--;
          end else if (!was_shown[s][k]) begin
            // Show the TLP for a cycle first, because the ingress ends only a TLP it has shown
          end else begin
            // End a cycle after the TLP was last shown, as the ingress does, while the slot
            // already shows another TLP
            rx_end[s][k]     = 1'b1;
            rx_end_bad[s][k] = t_bad[n];
            rx_busy[s][k]    = 1'b0;
            rx_hid[s][k]     = hid_t'(t_hid[n] + 1 + $urandom_range(0, 3));
            if (stale_show) begin
              // Show an earlier TLP that held the same header entry, with its own cells, as the
              // ingress shows a retired tracker entry on an idle slot
              rx_hid[s][k] = hid_t'(t_hid[n]);
              for (int c = 0; c < MAX_TLP_CELLS; c++) begin
                rx_cellmap[s][k][c] = cell_t'((int'(hdr_store[s][t_hid[n]].cells[c]) + 256) % CELLS);
              end
            end
            arrive_tlp[s][k] = -1;
            if (t_bad[n]) begin
              unlink_tlp.push_back(n);
              unlink_at.push_back(int'(cycle) + range(unlink_max - 10, unlink_max));
            end
          end
        end else begin
          rx_busy[s][k]  = 1'b0;
          rx_cells[s][k] = '0;
        end
        was_shown[s][k] = arrive_tlp[s][k] >= 0;
      end
    end
  endfunction

  // Unlink a TLP that ended bad a few cycles later, as the queues would
  // Unlink a bad entry as the queues do: its queue is hidden for a cycle first, so that a start
  // admitted from the queue's head or next entry in the cycle before still pops the entry it saw.
  // An entry started meanwhile is an open transfer and is freed at its end.
  function automatic void unlink_step();
    while (unlink_armed.size() != 0) begin
      int n;
      n = unlink_armed.pop_front();
      q_hidden[t_source[n]][t_slot[n]][t_dest[n]][t_cls[n]] = 1'b0;
      for (int i = 0; i < queue[t_source[n]][t_slot[n]][t_dest[n]][t_cls[n]].size(); i++) begin
        if (queue[t_source[n]][t_slot[n]][t_dest[n]][t_cls[n]][i] == n) begin
          queue[t_source[n]][t_slot[n]][t_dest[n]][t_cls[n]].delete(i);
          break;
        end
      end
    end
    while ((unlink_at.size() != 0) && (unlink_at[0] <= int'(cycle))) begin
      int n;
      n = unlink_tlp.pop_front();
      void'(unlink_at.pop_front());
      t_unlinked[n] = 1'b1;
      q_hidden[t_source[n]][t_slot[n]][t_dest[n]][t_cls[n]] = 1'b1;
      unlink_armed.push_back(n);
    end
  endfunction

  // Follow transfers and their ends as the queues would: a start pops the head into the open
  // transfers, an end takes the oldest, and a retry puts every open transfer back in order

  function automatic void queue_step();
    for (int s = 0; s < 4; s++) begin
      bit retried;
      retried = 1'b0;
      rollback_busy[s] = 1'b0;
      if (xfer_end[s]) begin
        int n;
        if (open_list[s].size() == 0) begin
          fail($sformatf("end from source %0d without a transfer", s));
        end else begin
          n = open_list[s].pop_front();
          if (xfer_result[s] == XFER_RETRY) begin
            retries++;
            retried = 1'b1;
            if (t_good[n]) fail($sformatf("TLP %0d retried after it was delivered", n));
            // Every open transfer goes back in front of its queue, the youngest first
            open_list[s].push_front(n);
            while (open_list[s].size() != 0) begin
              int m;
              m = open_list[s].pop_back();
              if (port_is_down(t_dest[m])) begin
                // The queue of a down port is in flush mode, which discards the entry or
                // answers it with UR
                t_lost[m] = 1'b1;
                if (m == n) down_retries++;
              end else if (!t_unlinked[m]) begin
                queue[s][t_slot[m]][t_dest[m]][t_cls[m]].push_front(m);
              end
            end
            rollback_busy[s] = 1'b1;
          end else begin
            if (xfer_result[s] == XFER_DROP) begin
              drops++;
              if (t_good[n]) fail($sformatf("TLP %0d dropped after it was delivered", n));
            end else if (!t_good[n] && !t_is_bcast[n] && !t_lost[n]) begin
              fail($sformatf("TLP %0d committed before its frame was delivered", n));
            end
          end
          if ((xfer_result[s] == XFER_COMMIT) && t_bad[n]) begin
            fail($sformatf("TLP %0d committed although it ended bad", n));
          end
        end
      end
      // An instance in reset ignores the start that its crossbar admitted before the reset
      if (xfer_start[s] && ((s == 3) || stack_rst_n[s])) begin
        int n;
        if (retried) fail($sformatf("source %0d started in the cycle of a retry", s));
        if (l1_port[xfer_dest[s]] && port_state[xfer_dest[s]].l1_block) begin
          fail($sformatf("source %0d started a TLP toward port %0d in L1 entry", s, xfer_dest[s]));
        end
        // A start pops the entry the crossbar admitted a cycle before: the head shown then, or
        // the next entry when the start of that cycle popped the same queue
        if (!((prev_start[s] && (prev_start_slot[s] == xfer_slot[s]) &&
               (prev_start_dest[s] == xfer_dest[s]) && (prev_start_cls[s] == xfer_cls[s])) ?
              prev_next_valid[s][xfer_slot[s]][xfer_dest[s]][xfer_cls[s]] :
              prev_head_valid[s][xfer_slot[s]][xfer_dest[s]][xfer_cls[s]])) begin
          fail($sformatf("source %0d started a queue entry that was not shown", s));
        end else if (queue[s][xfer_slot[s]][xfer_dest[s]][xfer_cls[s]].size() == 0) begin
          fail($sformatf("source %0d started an empty queue", s));
        end else begin
          n = queue[s][xfer_slot[s]][xfer_dest[s]][xfer_cls[s]].pop_front();
          if ((s < 3) && (prev_arrive_tlp[s][xfer_slot[s]] == n)) begin
            check_start_rule(s, int'(xfer_slot[s]), n);
            ct_starts[s]++;
            ct_fraction[s] += 100 * int'(rx_cells[s][xfer_slot[s]]) / (((t_pay[n] + 7) / 8 == 0) ? 1 :
                                                                      (t_pay[n] + 7) / 8);
          end
          open_list[s].push_back(n);
          t_started[n] = 1'b1;
          starts_total++;
          if (open_list[s].size() > max_open[s]) max_open[s] = open_list[s].size();
          if (open_list[s].size() > XFER_OPEN_MAX) begin
            fail($sformatf("source %0d has %0d open transfers", s, open_list[s].size()));
          end
        end
      end
    end
  endfunction

  // Link bytes per cycle and lane, in thousandths, for 2.5 to 32 GT/s at 600 MHz
  function automatic int lane_milli(int speed);
    case (speed)
      1: return 417;
      2: return 833;
      3: return 1641;
      4: return 3281;
      default: return 6563;
    endcase
  endfunction

  // A TLP still arriving may start only on the start rule judged a cycle before, while the slot
  // already showed it. The beats of the slot that still hold cells, at the slower of the slot and
  // its link, must arrive within (C + 7) / 4 cycles less the margin.
  function automatic void check_start_rule(int s, int k, int n);
    int  total;
    int  slot_cells;
    int  port;
    real cell_cycles;
    real link_cells;
    total = (t_cr[n] + 1) / 2;
    slot_cells = (s == 0) ? 4 : ((s == 1) ? 2 : 1);
    port = (s == 0) ? 0 : 1 + 4 * (s - 1) + k;
    link_cells = real'(int'(pl_width[port]) * lane_milli(int'(pl_speed[port]))) / 32000.0;
    cell_cycles = 1.0 / ((link_cells < real'(slot_cells)) ? link_cells : real'(slot_cells));
    if (!prev2_busy[s][k] || (prev2_hid[s][k] != t_hid[n])) begin
      fail($sformatf(
           "TLP %0d started while arriving, but its slot did not show it a cycle before", n));
    end else if ((prev2_cells[s][k] < total) &&
                 (real'((total - prev2_cells[s][k] + slot_cells - 1) / slot_cells * slot_cells) *
                  cell_cycles +
                  real'(csr_dl.ct_margin) > real'(total + 7) / 4.0)) begin
      fail($sformatf(
           "TLP %0d started with %0d of %0d cells in, against the start rule",
           n,
           prev2_cells[s][k],
           total
           ));
    end
  endfunction

  // Collect frames at every egress port and compare them with the expected TLPs
  function automatic void take_beat(int port, beat_t beat);
    for (int k = 0; k < BEAT_SEGS; k++) begin
      if (beat[k].valid) begin
        if (beat[k].sop) begin
          if (in_frame[port]) fail($sformatf("port %0d frame restarted", port));
          in_frame[port] = 1'b1;
          frame_dw[port].delete();
        end else if (!in_frame[port]) begin
          fail($sformatf("port %0d segment outside a frame", port));
        end
        fifo_fill[port]++;
        port_segs[port]++;
        if (port_first[port] < 0) port_first[port] = cycle;
        port_last[port] = cycle;
        for (int w = 0; w < SEG_DWS; w++) begin
          if (!beat[k].eop || (w <= int'(beat[k].last_dw)))
            frame_dw[port].push_back(beat[k].data[32*w+:32]);
        end
        if (beat[k].eop) begin
          in_frame[port] = 1'b0;
          end_frame(port, beat[k].nullify);
        end
      end else if ((k < BEAT_SEGS - 1) && beat[k+1].valid) begin
        fail($sformatf("port %0d beat valid segments are not a prefix", port));
      end
    end
    if (fifo_fill[port] > fifo_size[port]) begin
      fail($sformatf("port %0d FIFO overfilled: %0d of %0d", port, fifo_fill[port], fifo_size[port]
           ));
    end
  endfunction

  // A posted write leaves after every earlier posted write of its path that is still to be
  // delivered. Writes that ended bad, were lost to a flush or are broadcast copies are skipped.
  function automatic void check_posted_order(int n);
    int s;
    int k;
    int d;
    s = t_source[n];
    k = t_slot[n];
    d = t_dest[n];
    // A write that a stack reset took as lost can still leave from the source's output registers
    if (t_lost[n]) return;
    while ((posted_order[s][k][d].size() != 0) &&
           (t_bad[posted_order[s][k][d][0]] || t_lost[posted_order[s][k][d][0]] ||
            t_is_bcast[posted_order[s][k][d][0]])) begin
      void'(posted_order[s][k][d].pop_front());
    end
    if ((posted_order[s][k][d].size() == 0) || (posted_order[s][k][d][0] != n)) begin
      fail($sformatf("posted write %0d of port %0d to port %0d passed write %0d", n,
                     port_number(s, k), d,
                     (posted_order[s][k][d].size() == 0) ? -1 : posted_order[s][k][d][0]));
      for (int i = 0; i < posted_order[s][k][d].size(); i++) begin
        if (posted_order[s][k][d][i] == n) begin
          posted_order[s][k][d].delete(i);
          break;
        end
      end
    end else begin
      void'(posted_order[s][k][d].pop_front());
    end
  endfunction

  function automatic void end_frame(int port, bit nullify);
    int_frame_dw_t frame;
    int            n;
    frame = frame_dw[port][0];
    if (frame_dw[port].size() < 5) begin
      fail($sformatf("port %0d short frame", port));
      return;
    end
    n = int'(frame_dw[port][3][15:0]);
    // The egress FIFO of a down port drops every write. The source registers the port state of
    // each open TLP, so a frame packed from the cycle after the one in which the port was first
    // sampled down leaves the crossbar three cycles after that sample or later.
    if (was_down[port] && (int'(cycle) >= down_at[port] + 3)) begin
      frames_dropped++;
      return;
    end
    if (nullify) begin
      frames_null++;
      if (int'(frame.len_dw) != frame_dw[port].size()) begin
        fail($sformatf(
             "port %0d nullified frame holds %0d DW, its framing DW says %0d",
             port,
             frame_dw[port].size(),
             frame.len_dw
             ));
      end
      return;
    end
    if ((n < 0) || (n >= tlps)) begin
      fail($sformatf("port %0d frame names no TLP (%0d)", port, n));
      return;
    end
    if (t_is_bcast[n]) begin
      if (!t_bmask[n][port])
        fail($sformatf("broadcast TLP %0d arrived twice or at port %0d", n, port));
      t_bmask[n][port] = 1'b0;
      t_good[n] = (t_bmask[n] == '0);
    end else begin
      if (t_dest[n] != port)
        fail($sformatf("TLP %0d arrived at port %0d, not %0d", n, port, t_dest[n]));
      if (t_good[n]) fail($sformatf("TLP %0d delivered twice", n));
      t_good[n] = 1'b1;
      if (t_cls[n] == CLS_P) check_posted_order(n);
    end
    if (t_bad[n]) fail($sformatf("TLP %0d delivered although it ended bad", n));
    frames_good++;
    port_frames[port]++;
    pair_segs[port][port_number(t_source[n], t_slot[n])] += t_segs[n];
    if (frame_dw[port].size() != t_dw[n].size()) begin
      fail($sformatf(
           "TLP %0d frame holds %0d DW, expected %0d", n, frame_dw[port].size(), t_dw[n].size()));
    end else begin
      for (int i = 0; i < t_dw[n].size(); i++) begin
        if (frame_dw[port][i] !== t_dw[n][i]) begin
          fail($sformatf("TLP %0d DW %0d is %h, expected %h", n, i, frame_dw[port][i], t_dw[n][i]));
          break;
        end
      end
    end
    if ((port != 9) && !t_nocredit[n]) begin
      good_hdr[port][t_cls[n]]++;
      good_data[port][t_cls[n]] += t_cr[n];
      if (!inf_port[port] && ((good_hdr[port][t_cls[n]] > lim_hdr[port][t_cls[n]]) ||
                              (good_data[port][t_cls[n]] > lim_data[port][t_cls[n]]))) begin
        fail($sformatf("port %0d class %0d used more credits than advertised", port, t_cls[n]));
      end
      ret_delay.push_back(int'(cycle) + range(5, 60));
      ret_port.push_back(port);
      ret_cls.push_back(int'(t_cls[n]));
      ret_cr.push_back(t_cr[n]);
    end
  endfunction

  // Drain the egress FIFOs and return credits later
  function automatic void egress_step();
    eg_ret  = '0;
    loc_ret = '0;
    for (int p = 0; p < NUM_DESTS; p++) begin
      int popped;
      popped = (fifo_fill[p] < drain_rate[p]) ? fifo_fill[p] : drain_rate[p];
      if (!no_stall && (range(0, 9) == 0)) popped = 0;
      if (stall_port[p]) popped = 0;
      fifo_fill[p] -= popped;
      if (p == 9) begin
        loc_ret = 3'(popped);
      end else begin
        eg_ret[port_source(p)][port_slot(p)] = 3'(popped);
      end
    end
    while (!hold_returns && (ret_delay.size() != 0) && (ret_delay[0] <= int'(cycle))) begin
      lim_hdr[ret_port[0]][ret_cls[0]] += 1;
      lim_data[ret_port[0]][ret_cls[0]] += ret_cr[0];
      void'(ret_delay.pop_front());
      void'(ret_port.pop_front());
      void'(ret_cls.pop_front());
      void'(ret_cr.pop_front());
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        fc_limit[p][c].hdr      = FC_HDR_W'(lim_hdr[p][c]);
        fc_limit[p][c].data     = FC_DATA_W'(lim_data[p][c]);
        fc_limit[p][c].hdr_inf  = inf_port[p];
        fc_limit[p][c].data_inf = inf_port[p];
        if (inf_port[p]) begin
          fc_limit[p][c].hdr  = '0;
          fc_limit[p][c].data = '0;
        end
      end
    end
  endfunction

  function automatic void sample ();
    // Count the retries of stack 0 by the commits waiting behind them in its end queue
    if (u_dut.g_src[0].g_stack.u_src.any_retry) begin
      int waiting;
      waiting = int'(u_dut.g_src[0].g_stack.u_src.eq_cnt_r) +
          int'(u_dut.g_src[0].g_stack.u_src.e_pend[0]) + int'(u_dut.g_src[0].g_stack.u_src.e_pend[1]);
      retry_eq[(waiting > 2) ? 2 : waiting]++;
    end
    for (int p = 0; p < NUM_DESTS; p++) begin
      if (port_is_down(p) && !was_down[p]) down_at[p] = int'(cycle);
      was_down[p] = port_is_down(p);
    end
    check_reads();
    for (int e = 0; e < 3; e++) begin
      if (eg_valid[e]) take_beat(port_number(e, int'(eg_slot[e])), eg_beat[e]);
    end
    if (loc_valid) take_beat(9, loc_beat);
    queue_step();
    for (int s = 0; s < 3; s++) begin
      for (int k = 0; k < 4; k++) begin
        prev2_busy[s][k]  = prev_busy[s][k];
        prev2_hid[s][k]   = prev_hid[s][k];
        prev2_cells[s][k] = prev_cells[s][k];
        prev_arrive_tlp[s][k] = arrive_tlp[s][k];
        prev_busy[s][k]   = rx_busy[s][k];
        prev_hid[s][k]    = int'(rx_hid[s][k]);
        prev_cells[s][k]  = int'(rx_cells[s][k]);
      end
    end
    prev_head_valid = head_valid;
    prev_next_valid = next_valid;
    prev_start      = xfer_start;
    prev_start_slot = xfer_slot;
    prev_start_dest = xfer_dest;
    prev_start_cls  = xfer_cls;
  endfunction

  // One driver process: inputs after the falling edge, checks before the rising edge
  bit engine_on;

  initial begin
    engine_on = 1'b0;
    forever begin
      @(negedge clk);
      if (engine_on) begin
        cycle++;
        arrive_step();
        egress_step();
        unlink_step();
        update_heads();
        #4;
        sample ();
      end
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_idle(string phase);
    int n;
    bit busy;
    n = 0;
    do begin
      run(1);
      n++;
      busy = 1'b0;
      for (int s = 0; s < 4; s++) begin
        if (open_list[s].size() != 0) busy = 1'b1;
        for (int k = 0; k < 4; k++) begin
          if ((s < 3) && (arrive_tlp[s][k] >= 0)) busy = 1'b1;
          for (int d = 0; d < NUM_DESTS; d++) begin
            for (int c = 0; c < NUM_CLS; c++) begin
              if (queue[s][k][d][c].size() != 0) busy = 1'b1;
            end
          end
        end
      end
      for (int p = 0; p < NUM_DESTS; p++) if (fifo_fill[p] != 0) busy = 1'b1;
    end while (busy && (n < 20000));
    run(100);
    if (busy) fail($sformatf("%s: traffic did not drain", phase));
    $display("[%0d] %s done: %0d good frames, %0d nullified, %0d retries, %0d drops", cycle, phase,
             frames_good, frames_null, retries, drops);
    for (int s = 0; s < 3; s++) begin
      $display("[%0d]   stack %0d: %0d cut-through starts, %0d%% of the cells in on average",
               cycle, s, ct_starts[s], (ct_starts[s] == 0) ? 0 : ct_fraction[s] / ct_starts[s]);
    end
  endtask

  // Clear the per-port delivery counters of a measurement
  function automatic void clear_port_counts();
    for (int p = 0; p < NUM_DESTS; p++) begin
      port_frames[p] = 0;
      port_segs[p]   = 0;
      port_first[p]  = -1;
      port_last[p]   = -1;
      for (int i = 0; i < NUM_DESTS; i++) pair_segs[p][i] = 0;
    end
  endfunction

  // A broadcast-like TLP: one header entry queued as a posted copy toward every port of dests
  function automatic int make_copies(int source, int slot, int dests[$]);
    int n;
    n = make_tlp(source, slot, dests[0], CLS_P, 1'b0, 1'b0);
    t_is_bcast[n] = 1'b1;
    t_bmask[n][dests[0]] = 1'b1;
    for (int i = 1; i < dests.size(); i++) begin
      queue[source][slot][dests[i]][CLS_P].push_back(n);
      t_bmask[n][dests[i]] = 1'b1;
    end
    return n;
  endfunction

  // A port that goes down loses what is queued toward it, as the queues' flush would discard it,
  // and what is open toward it no longer counts against the partner's fresh credits
  function automatic void lose_port(int port, bit lose_open = 1'b0);
    for (int s = 0; s < 4; s++) begin
      for (int k = 0; k < 4; k++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          // The start in the start register was admitted before the port went down, and reaches
          // the queue before its flush, so its entry stays to be popped
          int keep;
          keep = (xfer_start[s] && (xfer_slot[s] == slot_t'(k)) && (xfer_dest[s] == port_t'(port)) &&
                  (xfer_cls[s] == cls_e'(c))) ? 1 : 0;
          for (int i = 0; i < queue[s][k][port][c].size(); i++) begin
            t_lost[queue[s][k][port][c][i]]     = 1'b1;
            t_nocredit[queue[s][k][port][c][i]] = 1'b1;
          end
          while (queue[s][k][port][c].size() > keep) begin
            void'(queue[s][k][port][c].pop_back());
          end
        end
      end
      // An open transfer toward a down port is either delivered in full, committed and counted,
      // or retried into the flush. Only a stack reset loses it outright.
      for (int i = 0; i < open_list[s].size(); i++) begin
        if (t_dest[open_list[s][i]] == port) begin
          if (lose_open) t_lost[open_list[s][i]] = 1'b1;
          t_nocredit[open_list[s][i]] = 1'b1;
        end
      end
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      good_hdr[port][c]  = 0;
      good_data[port][c] = 0;
      lim_hdr[port][c]   = range(2, 12);
      lim_data[port][c]  = range(40, 200);
    end
    for (int i = ret_port.size() - 1; i >= 0; i--) begin
      if (ret_port[i] == port) begin
        ret_delay.delete(i);
        ret_port.delete(i);
        ret_cls.delete(i);
        ret_cr.delete(i);
      end
    end
  endfunction

  // An ingress stack in reset loses its queues, its open transfers and its arriving TLPs, and its
  // egress FIFOs start empty
  function automatic void lose_stack(int stack);
    for (int k = 0; k < 4; k++) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          while (queue[stack][k][d][c].size() != 0) begin
            int n;
            n = queue[stack][k][d][c].pop_front();
            t_lost[n] = 1'b1;
          end
        end
      end
      if (arrive_tlp[stack][k] >= 0) t_lost[arrive_tlp[stack][k]] = 1'b1;
      arrive_tlp[stack][k] = -1;
    end
    for (int i = 0; i < open_list[stack].size(); i++) t_lost[open_list[stack][i]] = 1'b1;
    open_list[stack].delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_source(p) == stack) begin
        lose_port(p, 1'b1);
        fifo_fill[p] = 0;
        in_frame[p]  = 1'b0;
      end
    end
  endfunction

  // Pick a present port and a source slot of the test's modes
  function automatic int random_ingress_port();
    int choices[8] = '{0, 1, 3, 5, 6, 7, 8, 9};
    return choices[range(0, 7)];
  endfunction

  function automatic int random_egress_port();
    int choices[8] = '{0, 1, 3, 5, 6, 7, 8, 9};
    return choices[range(0, 7)];
  endfunction

  // Ports 1 and 5 keep writes queued toward one egress port that drains one source's stream
  // only; over a window in which both stay backlogged, each must get the share of the segments
  // that the DRR weights give it
  task automatic shared_sink(string phase, int sink, int pay_a, int count_a, int pay_b, int count_b,
                             int weight_a, int weight_b, bit limited_credits, int window,
                             real min_rate);
    int  saved_a;
    int  saved_b;
    int  base_a;
    int  base_b;
    int  segs_a;
    int  segs_b;
    int  total_a;
    int  total_b;
    real share;
    real expected;
    real rate;
    $display("[%0d] %s", cycle, phase);
    saved_a = int'(weight[1]);
    saved_b = int'(weight[5]);
    weight[1] = 8'(weight_a);
    weight[5] = 8'(weight_b);
    inf_port[sink] = !limited_credits;
    clear_port_counts();
    total_a = 0;
    total_b = 0;
    for (int i = 0; (i < count_a) || (i < count_b); i++) begin
      int n;
      if (i < count_a) begin
        force_pay = pay_a;
        n = make_tlp(1, 0, sink, CLS_P, 1'b0, 1'b0);
        total_a += t_segs[n];
      end
      if (i < count_b) begin
        force_pay = pay_b;
        n = make_tlp(2, 0, sink, CLS_P, 1'b0, 1'b0);
        total_b += t_segs[n];
      end
    end
    force_pay = 0;
    run(50);
    base_a = pair_segs[sink][1];
    base_b = pair_segs[sink][5];
    run(window);
    segs_a = pair_segs[sink][1] - base_a;
    segs_b = pair_segs[sink][5] - base_b;
    if ((pair_segs[sink][1] >= total_a) || (pair_segs[sink][5] >= total_b)) begin
      fail($sformatf("%s: a port ran out of writes inside the window", phase));
    end
    expected = real'(weight_a) / real'(weight_a + weight_b);
    share = (segs_a + segs_b == 0) ? 0.0 : real'(segs_a) / real'(segs_a + segs_b);
    rate = real'(segs_a + segs_b) / real'(window);
    $display(
        "[%0d] %s: port 1 %0d segments, port 5 %0d, share of port 1 %0.3f against %0.3f, %0.2f segments per cycle at port %0d",
        cycle, phase, segs_a, segs_b, share, expected, rate, sink);
    if ((share < expected - 0.08) || (share > expected + 0.08)) begin
      fail($sformatf(
           "%s: port 1 got %0.3f of the segments, its weights give %0.3f", phase, share, expected));
    end
    if (rate < min_rate) begin
      fail($sformatf(
           "%s: port %0d took %0.2f segments per cycle, under %0.2f", phase, sink, rate, min_rate));
    end
    wait_idle(phase);
    weight[1]      = 8'(saved_a);
    weight[5]      = 8'(saved_b);
    inf_port[sink] = 1'b0;
  endtask

  task automatic random_traffic(int count, int ct_percent);
    for (int i = 0; i < count; i++) begin
      int   in_port;
      int   s;
      int   k;
      int   d;
      cls_e cls;
      in_port = random_ingress_port();
      s = port_source(in_port);
      k = port_slot(in_port);
      d = random_egress_port();
      cls = cls_e'(range(0, 2));
      if ((s < 3) && (range(0, 99) < ct_percent) && (arrive_tlp[s][k] < 0)) begin
        void'(make_tlp(s, k, d, cls, 1'b1, range(0, 9) == 0));
      end else begin
        void'(make_tlp(s, k, d, cls, 1'b0, 1'b0));
      end
      run(range(0, 3));
    end
  endtask

    // R5-2: a cut-through TLP stalls while the end queue of its source holds commits of short
    // TLPs packed two to a beat, and another queue of the source shows a head. The source must
    // start nothing in the retry's cycle and deliver nothing twice. The stall is swept over the
    // TLPs ahead of it so that one and two commits wait in the end queue at the retry.
  task automatic retry_with_commits();
    $display("[%0d] R5-2: retry with commits waiting in the end queue", cycle);
    begin
      int retries_before;
      retries_before = retries;
      for (int i = 0; i < 3; i++) retry_eq[i] = 0;
      for (int trial = 0; trial < 48; trial++) begin
        int n;
        // Writes of five segments and of two toward the local port, then a cut-through TLP
        // from the x16 slot in the same queue that stalls with four cells in, all held by the
        // local FIFO until the TLP is admitted. Once the FIFO drains, the stalled TLP starts in
        // or right after the last beat of the writes ahead of it and is retried on its next
        // beat, while one or two of their commits still wait to leave the end queue. Port 5
        // shows a head of the same source meanwhile.
        stall_port[9] = 1'b1;
        for (int i = 0; i < (trial / 2) % 3; i++) begin
          force_pay = 30;
          void'(make_tlp(0, 0, 9, CLS_P, 1'b0, 1'b0));
          force_pay = 4;
          void'(make_tlp(0, 0, 9, CLS_P, 1'b0, 1'b0));
        end
        force_pay = 28 + 2 * ((trial / 6) % 4);
        void'(make_tlp(0, 0, 9, CLS_P, 1'b0, 1'b0));
        // In odd trials a write of two segments ends in the same beat as the write before it
        if (trial % 2 == 1) begin
          force_pay = 4;
          void'(make_tlp(0, 0, 9, CLS_P, 1'b0, 1'b0));
        end
        force_pay = 128;
        n = make_tlp(0, 0, 9, CLS_P, 1'b1, 1'b0);
        force_pay = 4;
        for (int i = 0; i < 3; i++) void'(make_tlp(0, 0, 5, CLS_P, 1'b0, 1'b0));
        force_pay = 0;
        run(1 + (trial / 24));
        arrive_stall[0][0] = 40;
        run(14);
        stall_port[9] = 1'b0;
        wait_idle($sformatf("R5-2 trial %0d", trial));
        if (!t_good[n]) fail($sformatf("R5-2: stalled TLP %0d was not delivered", n));
      end
      $display("[%0d] R5-2: %0d retries, %0d with no commit waiting, %0d with one, %0d with two or more",
               cycle, retries - retries_before, retry_eq[0], retry_eq[1], retry_eq[2]);
      // The sweep reaches one commit waiting at the retry. Two were not reached: the packing
      // leaves a cycle between a beat with two ends and the next TLP's first beat, and the end
      // queue drains one end a cycle.
      if (retry_eq[1] == 0) fail("R5-2: no retry met a commit waiting in the end queue");
    end
  endtask

  // Sustained admission of short TLPs. One source keeps one queue deep with header-only TLPs, or
  // with TLPs of 1 to 4 DW of payload, toward a sink that takes every beat on unlimited credits.
  // A source admits one TLP a cycle, and a beat carries at most one frame start, so frames of up
  // to four segments are bound to one TLP a cycle by the sink. The starts of the source and the
  // frames at the sink must both reach that rate over the window.
  localparam int SHORT_DEPTH = 128;
  localparam int SHORT_WARMUP = 100;
  localparam int SHORT_WINDOW = 600;
  localparam real SHORT_BOUND = 1.0;

  function automatic void short_top_up(int source, int sink, cls_e cls, bit with_payload);
    while (queue[source][0][sink][cls].size() < SHORT_DEPTH) begin
      if (with_payload) force_pay = range(1, 4);
      else force_pay_zero = 1'b1;
      void'(make_tlp(source, 0, sink, cls, 1'b0, 1'b0));
      force_pay = 0;
      force_pay_zero = 1'b0;
    end
  endfunction

  task automatic short_rate(int source, bit with_payload);
    int    sink;
    cls_e  cls;
    string phase;
    int    wait_cycles;
    int    starts;
    int    frames_base;
    int    frames;
    int    gap;
    int    gap_max;
    int    idle_full;
    int    open_peak;
    real   start_rate;
    real   sink_rate;
    sink = (source == 0) ? 9 : 0;
    cls = (with_payload || (source == 3)) ? CLS_CPL : CLS_NP;
    phase = $sformatf("short rate, source %0d, ", source);
    if (with_payload) phase = {phase, "1 to 4 DW of payload"};
    else phase = {phase, "header only"};
    $display("[%0d] %s, toward port %0d, weight %0d", cycle, phase, sink,
             weight[port_number(source, 0)]);
    inf_port[sink] = 1'b1;
    no_stall = 1'b1;
    clear_port_counts();

    // Fill the queue and wait for its first start
    short_top_up(source, sink, cls, with_payload);
    wait_cycles = 0;
    while (!xfer_start[source] && (wait_cycles < 200)) begin
      run(1);
      short_top_up(source, sink, cls, with_payload);
      wait_cycles++;
    end
    if (!xfer_start[source]) fail($sformatf("%s: no start within 200 cycles", phase));

    // Warm up with the queue kept deep
    for (int i = 0; i < SHORT_WARMUP; i++) begin
      run(1);
      short_top_up(source, sink, cls, with_payload);
    end

    // Count the starts and the frames at the sink over the window
    starts = 0;
    gap = 0;
    gap_max = 0;
    idle_full = 0;
    open_peak = 0;
    frames_base = port_frames[sink];
    for (int i = 0; i < SHORT_WINDOW; i++) begin
      run(1);
      if (xfer_start[source]) begin
        starts++;
        gap = 0;
      end else begin
        gap++;
        if (gap > gap_max) gap_max = gap;
        if (open_list[source].size() >= XFER_OPEN_MAX - 1) idle_full++;
      end
      if (open_list[source].size() > open_peak) open_peak = open_list[source].size();
      short_top_up(source, sink, cls, with_payload);
    end
    frames = port_frames[sink] - frames_base;
    start_rate = real'(starts) / real'(SHORT_WINDOW);
    sink_rate = real'(frames) / real'(SHORT_WINDOW);
    $display(
        "[%0d] %s: %0d starts and %0d frames at port %0d in %0d cycles, %0.3f starts and %0.3f TLPs per cycle against %0.2f",
        cycle, phase, starts, frames, sink, SHORT_WINDOW, start_rate, sink_rate, SHORT_BOUND);
    $display(
        "[%0d] %s: longest gap %0d cycles, %0d cycles without a start with %0d or more transfers open, at most %0d open",
        cycle, phase, gap_max, idle_full, XFER_OPEN_MAX - 1, open_peak);
    if (start_rate < SHORT_BOUND) begin
      fail($sformatf("%s: %0.3f starts per cycle, under %0.2f", phase, start_rate, SHORT_BOUND));
    end
    if (sink_rate < SHORT_BOUND) begin
      fail($sformatf("%s: %0.3f TLPs per cycle at port %0d, under %0.2f", phase, sink_rate, sink,
                     SHORT_BOUND));
    end

    // Drain the queue
    wait_idle(phase);
    inf_port[sink] = 1'b0;
    no_stall = 1'b0;
  endtask

  // Check the counts at idle and end the test
  task automatic finish_test();
    // Credits and FIFO space return to their initial values when idle
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if ((int'(u_dut.u_credit.used_hdr_r[p][c]) != good_hdr[p][c]) ||
            (int'(u_dut.u_credit.used_data_r[p][c]) != good_data[p][c])) begin
          fail($sformatf(
               "port %0d class %0d consumed %0d/%0d credits, delivered %0d/%0d",
               p,
               c,
               u_dut.u_credit.used_hdr_r[p][c],
               u_dut.u_credit.used_data_r[p][c],
               good_hdr[p][c],
               good_data[p][c]
               ));
        end
      end
    end
    for (int p = 0; p < NUM_DESTS; p++) begin
      if (int'(u_dut.u_credit.fifo_r[p]) != fifo_size[p]) begin
        fail($sformatf(
             "port %0d FIFO credits %0d at idle, expected %0d",
             p,
             u_dut.u_credit.fifo_r[p],
             fifo_size[p]
             ));
      end
    end
    for (int n = 0; n < tlps; n++) begin
      if (!t_bad[n] && !t_good[n] && !t_lost[n]) fail($sformatf("TLP %0d never delivered", n));
    end

    if (errors == 0) begin
      $display("TEST PASSED tb_kus_xbar");
    end else begin
      $display("TEST FAILED tb_kus_xbar: %0d errors", errors);
    end
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1;
    cycle = 0;
    errors = 0;
    tlps = 0;
    frames_good = 0;
    frames_null = 0;
    frames_dropped = 0;
    down_retries = 0;
    unlink_max = 12;
    for (int i = 0; i < 3; i++) retry_eq[i] = 0;
    for (int p = 0; p < NUM_DESTS; p++) begin
      down_at[p]  = 0;
      was_down[p] = 1'b0;
    end
    retries = 0;
    drops = 0;
    force_pay = 0;
    force_pay_zero = 1'b0;
    no_stall = 1'b0;
    hold_returns = 1'b0;
    // With +stale_show, an idle slot shows a retired TLP that held the same header entry as the
    // TLP that just ended there, with the earlier TLP's cells, as the ingress can
    stale_show = $test$plusargs("stale_show");
    for (int p = 0; p < NUM_DESTS; p++) stall_port[p] = 1'b0;
    clear_port_counts();
    for (int s = 0; s < 3; s++) begin
      ct_starts[s]   = 0;
      ct_fraction[s] = 0;
    end
    for (int s = 0; s < 4; s++) begin
      open_list[s].delete();
      next_hid[s]      = 0;
      max_open[s]      = 0;
      rollback_busy[s] = 1'b0;
    end
    starts_total = 0;
    for (int s = 0; s < 3; s++) begin
      next_cell[s] = 0;
      for (int k = 0; k < 4; k++) begin
        arrive_tlp[s][k]   = -1;
        arrive_stall[s][k] = 0;
        arrive_milli[s][k] = 0;
        arrive_budget[s][k] = 0;
        end_wait[s][k]     = 0;
        was_shown[s][k]    = 1'b0;
        prev_busy[s][k]    = 1'b0;
        prev_hid[s][k]     = 0;
        prev_cells[s][k]   = 0;
        prev2_busy[s][k]   = 1'b0;
        prev_arrive_tlp[s][k] = -1;
        prev2_hid[s][k]    = 0;
        prev2_cells[s][k]  = 0;
      end
    end
    // Stack 0 at x16, stack 1 as two x8, stack 2 as four x4
    bif_mode = '{BIF_X4, BIF_X8, BIF_X16};
    for (int p = 0; p < NUM_PORTS; p++) begin
      pl_speed[p] = 3'd5;
      pl_width[p] = (p == 0) ? 5'd16 : ((p <= 4) ? 5'd8 : 5'd4);
    end
    for (int k = 0; k < 4; k++) begin
      arrive_rate[0][k] = 4;
      arrive_rate[1][k] = 2;
      arrive_rate[2][k] = 1;
    end
    for (int p = 0; p < NUM_DESTS; p++) begin
      fifo_fill[p]  = 0;
      in_frame[p]   = 1'b0;
      fifo_size[p]  = (p == 9) ? 32 : eg_fifo_segs(bif_mode[port_source(p)], port_slot(p));
      drain_rate[p] = (p == 0) ? 4 : ((p <= 4) ? 2 : 1);
      if (p == 9) drain_rate[p] = 4;
      port_state[p] = '0;
      port_state[p].present = !((p == 2) || (p == 4));
      port_state[p].dl_up = port_state[p].present;
      weight[p] = 8'(range(4, 40));
    end
    for (int p = 0; p < NUM_DESTS; p++) l1_port[p] = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      inf_port[p] = 1'b0;
      for (int c = 0; c < NUM_CLS; c++) begin
        good_hdr[p][c]  = 0;
        good_data[p][c] = 0;
        lim_hdr[p][c]   = range(2, 12);
        lim_data[p][c]  = range(40, 200);
      end
    end
    csr_dl           = '0;
    csr_dl.ct_enable = 1'b1;
    csr_dl.ct_margin = 5'd2;
    fc_limit_valid   = '1;
    stack_rst_n      = '1;
    rx_busy          = '0;
    rx_hid           = '0;
    rx_cells         = '0;
    rx_cellmap       = '0;
    rx_end           = '0;
    rx_end_bad       = '0;
    eg_ret           = '0;
    loc_ret          = '0;
    egress_step();
    update_heads();
    rst_n = 1'b0;
    $display("tb_kus_xbar: seed %0d%s", seed, stale_show ? ", idle slots show stale entries" : "");
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    engine_on = 1'b1;
    run(5);

    // The R5-2 row runs its sweep alone
    if ($test$plusargs("r5_2")) begin
      retry_with_commits();
      finish_test();
    end

    // The short-rate row measures each source in turn, header-only TLPs first
    if ($test$plusargs("short_rate")) begin
      for (int with_payload = 0; with_payload < 2; with_payload++) begin
        for (int source = 0; source < 4; source++) short_rate(source, with_payload == 1);
      end
      finish_test();
    end

    // Complete TLPs from every source to every port
    $display("[%0d] store and forward", cycle);
    random_traffic(300, 0);
    wait_idle("store and forward");

    // TLPs that start while they still arrive, some ending bad
    $display("[%0d] cut-through", cycle);
    random_traffic(300, 60);
    wait_idle("cut-through");
    if (retries != 0) fail($sformatf("%0d retries while every link kept its rate", retries));

    // Single large TLPs on an idle crossbar start before they have fully arrived. The margin is
    // 0 from here to the late ends, because at 2 a TLP must wait for all but one beat of its
    // link, and the x8 and x16 TLPs and the 16 GT/s source have then fully arrived.
    $display("[%0d] cut-through on an idle crossbar", cycle);
    csr_dl.ct_margin = 5'd0;
    // Let every slot refill its start thresholds, which are store-and-forward meanwhile
    run(20);
    begin
      int good_x16;
      int good_x8;
      int bad_x8;
      int starts_before[3];
      int drops_before;
      int null_before;
      for (int s = 0; s < 3; s++) starts_before[s] = ct_starts[s];
      drops_before = drops;
      null_before = frames_null;
      force_pay = 128;
      good_x16 = make_tlp(0, 0, 6, CLS_P, 1'b1, 1'b0);
      good_x8 = make_tlp(1, 0, 0, CLS_CPL, 1'b1, 1'b0);
      wait_idle("cut-through, good");
      // The x16 TLP's end comes late, so its copy has started when it ends bad
      bad_x8 = make_tlp(0, 0, 7, CLS_P, 1'b1, 1'b1);
      end_wait[0][0] = 8;
      force_pay = 0;
      wait_idle("cut-through, ending bad");
      if (ct_starts[0] == starts_before[0]) fail("the x16 TLP did not start before it arrived");
      if (ct_starts[1] == starts_before[1]) fail("the x8 TLP did not start before it arrived");
      if (!t_good[good_x16] || !t_good[good_x8]) fail("a cut-through TLP was not delivered");
      if ((drops != drops_before + 1) || (frames_null != null_before + 1)) begin
        fail("the TLP that ended bad during its transfer was not dropped and nullified");
      end
    end

    // A x16 source trained below 32 GT/s hands over its beats at the link rate. Its copy must
    // never start so early that it runs out of cells. Below 8 GT/s it waits for the whole TLP, at
    // 8 and 16 GT/s it starts while the last beat is still on the link.
    for (int speed = 1; speed <= 4; speed++) begin
      int n;
      int starts_before;
      $display("[%0d] x16 source at speed %0d", cycle, speed);
      expect_retries = retries;
      starts_before = ct_starts[0];
      pl_speed[0] = 3'(speed);
      arrive_milli[0][0] = 16 * lane_milli(speed);
      run(2);
      for (int i = 0; i < 4; i++) begin
        force_pay = 128;
        n = make_tlp(0, 0, 5 + (i % 4), CLS_P, 1'b1, 1'b0);
        force_pay = 0;
        wait_idle("slow x16 source");
        if (!t_good[n]) fail($sformatf("TLP %0d from the x16 source at speed %0d was lost", n, speed));
      end
      $display("[%0d] x16 source at speed %0d: %0d retries, %0d cut-through starts", cycle, speed,
               retries - expect_retries, ct_starts[0] - starts_before);
      if (retries != expect_retries) begin
        fail($sformatf("%0d retries from the x16 source at speed %0d", retries - expect_retries,
                       speed));
      end
      if ((speed >= 3) && (ct_starts[0] == starts_before)) begin
        fail($sformatf("no TLP from the x16 source at speed %0d started before it had arrived",
                       speed));
      end
      if ((speed < 3) && (ct_starts[0] != starts_before)) begin
        fail($sformatf("a TLP from the x16 source at speed %0d started before it had arrived",
                       speed));
      end
    end
    pl_speed[0] = 3'd5;
    arrive_milli[0][0] = 0;
    run(2);

    // An arriving TLP stalls mid-way: the copy is nullified and sent again
    $display("[%0d] stalled arrival", cycle);
    begin
      int n;
      expect_retries = retries;
      force_pay = 128;
      n = make_tlp(0, 0, 5, CLS_P, 1'b1, 1'b0);
      force_pay = 0;
      run(3);
      arrive_stall[0][0] = 40;
      wait_idle("stalled arrival");
      if (!t_good[n]) fail("stalled TLP was never delivered");
      $display("[%0d] stalled arrival: %0d retries", cycle, retries - expect_retries);
    end

    // The end of an arriving TLP comes 0 to 8 cycles after its last cell, so that in one case it
    // falls in the cycle in which the last group of the transfer is read back
    $display("[%0d] late end of an arriving TLP", cycle);
    for (int wait_cycles = 0; wait_cycles <= 8; wait_cycles++) begin
      int n;
      int starts_before;
      starts_before = ct_starts[0];
      force_pay = 128;
      n = make_tlp(0, 0, 6, CLS_P, 1'b1, 1'b0);
      force_pay = 0;
      end_wait[0][0] = wait_cycles;
      wait_idle($sformatf("end %0d cycles after the last cell", wait_cycles));
      // Without a late end the x16 slot shows the TLP for one cycle only, before its head can
      // be presented, so only the later ends can start early
      if ((wait_cycles > 0) && (ct_starts[0] == starts_before)) begin
        fail("the TLP with a late end did not start early");
      end
      if (!t_good[n]) begin
        fail($sformatf(
             "the TLP ending %0d cycles after its last cell was not delivered", wait_cycles));
      end else begin
        $display("[%0d] end %0d cycles after the last cell: delivered", cycle, wait_cycles);
      end
    end
    csr_dl.ct_margin = 5'd2;

    // No TLP starts toward a port blocked for L1, and infinite credits never stall a port
    $display("[%0d] L1 block and infinite credits", cycle);
    inf_port[1] = 1'b1;
    port_state[6].l1_block = 1'b1;
    run(1);
    l1_port[6] = 1'b1;
    random_traffic(150, 0);
    run(50);
    l1_port[6] = 1'b0;
    port_state[6].l1_block = 1'b0;
    wait_idle("L1 block and infinite credits");

    // Back-to-back mixes of 1 to 17 segments from one slot to one port, every class
    $display("[%0d] back-to-back mixes of 1 to 17 segments", cycle);
    begin
      int segs_seen[18];
      inf_port[0] = 1'b1;
      no_stall    = 1'b1;
      clear_port_counts();
      for (int i = 0; i < 18; i++) segs_seen[i] = 0;
      for (int i = 0; i < 200; i++) begin
        int n;
        n = make_tlp(1, 0, 0, cls_e'(range(0, 2)), 1'b0, 1'b0);
        segs_seen[t_segs[n]]++;
      end
      wait_idle("mixes of 1 to 17 segments");
      for (int i = 1; i <= 17; i++) begin
        if (segs_seen[i] == 0) fail($sformatf("the mix had no TLP of %0d segments", i));
      end
      $display("[%0d] mix: %0d frames, %0d segments in %0d cycles, %0.2f segments per cycle",
               cycle, port_frames[0], port_segs[0], port_last[0] - port_first[0] + 1,
               real'(port_segs[0]) / real'(port_last[0] - port_first[0] + 1));
      if (port_frames[0] != 200) fail($sformatf("%0d of 200 frames of the mix", port_frames[0]));
    end

    // R3-5: back-to-back 128-byte writes from one source, segments per cycle at its x16 sink
    $display("[%0d] R3-5: back-to-back 128-byte writes", cycle);
    begin
      real rate;
      clear_port_counts();
      force_pay = 32;
      for (int i = 0; i < 96; i++) void'(make_tlp(1, 0, 0, CLS_P, 1'b0, 1'b0));
      force_pay = 0;
      wait_idle("R3-5 128-byte writes");
      rate = real'(port_segs[0]) / real'(port_last[0] - port_first[0] + 1);
      $display(
          "R3-5 source throughput: %0d segments of 96 128-byte writes in %0d cycles, %0.2f segments per cycle (4 is the beat)",
          port_segs[0], port_last[0] - port_first[0] + 1, rate);
      if (rate < 3.9)
        fail($sformatf("128-byte writes at %0.2f segments per cycle, under 3.9", rate));
    end

    // One queue pops in consecutive cycles: one-segment reads from one slot to one port
    $display("[%0d] back-to-back one-segment reads of one queue", cycle);
    begin
      longint first;
      longint last;
      int     seen;
      force_pay_zero = 1'b1;
      for (int i = 0; i < 32; i++) void'(make_tlp(1, 0, 0, CLS_NP, 1'b0, 1'b0));
      force_pay_zero = 1'b0;
      first = -1;
      last = -1;
      seen = 0;
      for (int i = 0; i < 200; i++) begin
        run(1);
        if (xfer_start[1] && (xfer_dest[1] == 4'd0) && (xfer_cls[1] == CLS_NP)) begin
          if (first < 0) first = cycle;
          last = cycle;
          seen++;
        end
      end
      wait_idle("one-segment reads");
      $display("[%0d] %0d reads of one queue started in %0d cycles", cycle, seen, last - first + 1);
      if ((seen < 32) || (last - first + 1 > longint'(seen) + 2)) begin
        fail($sformatf("32 one-segment reads of one queue took %0d cycles", last - first + 1));
      end
    end
    inf_port[0] = 1'b0;
    no_stall    = 1'b0;

    // Retry in the middle of the pipeline: an arriving TLP stalls after its copy started, with
    // complete TLPs of the same and other queues behind it in its source
    $display("[%0d] retry with TLPs behind it", cycle);
    begin
      int n;
      int behind[$];
      int retries_before;
      retries_before = retries;
      force_pay = 128;
      n = make_tlp(0, 0, 6, CLS_P, 1'b1, 1'b0);
      force_pay = 0;
      for (int i = 0; i < 6; i++) behind.push_back(make_tlp(0, 0, 6, cls_e'(i % 3), 1'b0, 1'b0));
      run(3);
      arrive_stall[0][0] = 60;
      wait_idle("retry with TLPs behind it");
      if (retries == retries_before) fail("the stalled TLP was not retried");
      if (!t_good[n]) fail("the retried TLP was not delivered");
      foreach (behind[i])
      if (!t_good[behind[i]]) fail($sformatf("TLP %0d behind the retry was lost", behind[i]));
    end

    // Abort in the middle of the pipeline: an arriving TLP ends bad after its copy started, with
    // TLPs behind it that go on
    $display("[%0d] abort with TLPs behind it", cycle);
    begin
      int n;
      int behind[$];
      int drops_before;
      drops_before = drops;
      force_pay = 128;
      n = make_tlp(0, 0, 5, CLS_P, 1'b1, 1'b1);
      end_wait[0][0] = 8;
      force_pay = 0;
      for (int i = 0; i < 6; i++) behind.push_back(make_tlp(0, 0, 5, cls_e'(i % 3), 1'b0, 1'b0));
      wait_idle("abort with TLPs behind it");
      if (drops != drops_before + 1) fail("the TLP that ended bad was not dropped");
      foreach (behind[i])
      if (!t_good[behind[i]]) fail($sformatf("TLP %0d behind the abort was lost", behind[i]));
    end

    // A broadcast-like copy set behind a burst of writes to its ports
    $display("[%0d] broadcast behind a burst", cycle);
    begin
      int b;
      for (int i = 0; i < 12; i++) void'(make_tlp(0, 0, 5 + (i % 4), CLS_P, 1'b0, 1'b0));
      b = make_copies(0, 0, '{5, 6, 7, 8, 1});
      for (int i = 0; i < 4; i++) void'(make_tlp(0, 0, 5 + i, CLS_P, 1'b0, 1'b0));
      wait_idle("broadcast behind a burst");
      if (t_bmask[b] != '0) fail($sformatf("broadcast copies missing at ports %b", t_bmask[b]));
    end

    // Backpressure from every egress FIFO: all drains stop in the middle of random traffic
    $display("[%0d] backpressure from every egress FIFO", cycle);
    random_traffic(80, 20);
    for (int p = 0; p < NUM_DESTS; p++) stall_port[p] = 1'b1;
    random_traffic(120, 0);
    run(200);
    for (int p = 0; p < NUM_DESTS; p++) stall_port[p] = 1'b0;
    wait_idle("backpressure");

    // Flush during a burst: port 0 goes down with a burst open toward it
    $display("[%0d] flush during a burst", cycle);
    begin
      for (int i = 0; i < 40; i++)
      void'(make_tlp(range(1, 2), 0, 0, cls_e'(range(0, 2)), 1'b0, 1'b0));
      run(20);
      port_state[0].dl_up = 1'b0;
      fc_limit_valid[0]   = 1'b0;
      run(2);
      lose_port(0);
      run(60);
      port_state[0].dl_up = 1'b1;
      fc_limit_valid[0]   = 1'b1;
      wait_idle("flush during a burst");
    end

    // R5-1: a port goes down while TLPs admitted toward it are still in the source pipeline. A
    // TLP whose frame was not packed in full before the source saw the port down must end in
    // retry, so that the flush answers or discards it, and never in commit. The drop is swept
    // over the admissions of a read queued behind writes of the same source.
    $display("[%0d] R5-1: port down with admitted TLPs in the source pipeline", cycle);
    begin
      int flushed_started;
      int delivered;
      int down_retries_before;
      flushed_started = 0;
      delivered = 0;
      down_retries_before = down_retries;
      for (int delay = 0; delay < 16; delay++) begin
        int r;
        for (int i = 0; i < 4; i++) void'(make_tlp(0, 0, 6, CLS_P, 1'b0, 1'b0));
        r = make_tlp(0, 0, 6, CLS_NP, 1'b0, 1'b0);
        for (int i = 0; i < 2; i++) void'(make_tlp(0, 0, 7, CLS_P, 1'b0, 1'b0));
        run(delay);
        port_state[6].dl_up = 1'b0;
        fc_limit_valid[6]   = 1'b0;
        run(2);
        lose_port(6);
        run(40);
        port_state[6].dl_up = 1'b1;
        fc_limit_valid[6]   = 1'b1;
        wait_idle($sformatf("R5-1, port down %0d cycles after the read was queued", delay));
        if (t_good[r]) begin
          delivered++;
        end else if (t_started[r] && t_lost[r]) begin
          flushed_started++;
        end
      end
      $display("[%0d] R5-1: %0d reads delivered, %0d started and then flushed, %0d retries into the flush, %0d frames dropped by down FIFOs",
               cycle, delivered, flushed_started, down_retries - down_retries_before,
               frames_dropped);
      if (flushed_started == 0) fail("R5-1: no admitted read was retried into the flush");
      if (delivered == 0) fail("R5-1: no read was delivered before its port went down");
    end

    // An ingress and egress stack reset in the middle of a burst
    $display("[%0d] stack reset mid-burst", cycle);
    begin
      for (int i = 0; i < 30; i++) void'(make_tlp(1, 0, 0, CLS_P, 1'b0, 1'b0));
      for (int i = 0; i < 30; i++) void'(make_tlp(0, 0, 1, CLS_P, 1'b0, 1'b0));
      run(25);
      stack_rst_n[1] = 1'b0;
      for (int p = 1; p <= 4; p++) fc_limit_valid[p] = 1'b0;
      lose_stack(1);
      run(30);
      lose_stack(1);
      stack_rst_n[1] = 1'b1;
      for (int p = 1; p <= 4; p++) fc_limit_valid[p] = 1'b1;
      random_traffic(60, 0);
      wait_idle("stack reset mid-burst");
    end

    // R3-2: the partner's credits cover exactly one maximum TLP while two sources and two
    // back-to-back TLPs of one queue want them
    $display("[%0d] R3-2: credits for one maximum TLP", cycle);
    begin
      hold_returns = 1'b1;
      lim_hdr[3][CLS_P] = good_hdr[3][CLS_P] + 1;
      lim_data[3][CLS_P] = good_data[3][CLS_P] + 32;
      run(5);
      clear_port_counts();
      force_pay = 128;
      void'(make_tlp(0, 0, 3, CLS_P, 1'b0, 1'b0));
      void'(make_tlp(0, 0, 3, CLS_P, 1'b0, 1'b0));
      void'(make_tlp(2, 1, 3, CLS_P, 1'b0, 1'b0));
      force_pay = 0;
      run(300);
      if (port_frames[3] != 1) begin
        fail($sformatf("%0d maximum TLPs went to port 3 on the credits of one", port_frames[3]));
      end else begin
        $display("[%0d] R3-2 credits: one of three maximum TLPs admitted", cycle);
      end
      hold_returns = 1'b0;
      wait_idle("R3-2 credits");
    end

    // R5-3: two and three TLPs of one queue end bad on one slot, two cycles apart, while the
    // head of the queue waits for credits and the first of them waits as its next entry. Their
    // reports reach the queues late, and none of them may be admitted meanwhile.
    for (int count = 2; count <= 3; count++) begin
      int a;
      int bad[$];
      $display("[%0d] R5-3: %0d bad ends on one slot behind a head waiting for credits", cycle,
               count);
      unlink_max = 28;
      hold_returns = 1'b1;
      lim_hdr[5][CLS_P] = good_hdr[5][CLS_P];
      run(5);
      a = make_tlp(0, 0, 5, CLS_P, 1'b0, 1'b0);
      bad.delete();
      for (int i = 0; i < count; i++) begin
        force_pay = 8;
        bad.push_back(make_tlp(0, 0, 5, CLS_P, 1'b1, 1'b1));
        force_pay = 0;
        while (arrive_tlp[0][0] >= 0) run(1);
        run(1);
      end
      run(3);
      lim_hdr[5][CLS_P] = good_hdr[5][CLS_P] + 8;
      lim_data[5][CLS_P] = good_data[5][CLS_P] + 200;
      hold_returns = 1'b0;
      wait_idle("R5-3 bad ends");
      unlink_max = 12;
      if (!t_good[a]) fail("R5-3: the head that waited for credits was not delivered");
      foreach (bad[i]) begin
        if (t_started[bad[i]]) begin
          fail($sformatf("R5-3: TLP %0d that ended bad was admitted after its end", bad[i]));
        end
      end
    end

    // R4-2: one source bound in turn by two sinks while several admissions of one queue of
    // posted writes are in flight, and a cut-through TLP ahead of them stalls, so that admitted
    // writes are cancelled and admitted again. The writes of each path must leave in order.
    $display("[%0d] R4-2: posted writes of one queue retried with admissions in flight", cycle);
    begin
      int retries_before;
      retries_before = retries;
      for (int trial = 0; trial < 8; trial++) begin
        force_pay = 128;
        void'(make_tlp(1, 0, 0, CLS_P, 1'b1, 1'b0));
        force_pay = 0;
        for (int i = 0; i < 12; i++) begin
          force_pay = 4;
          void'(make_tlp(1, 0, (i % 3 == 2) ? 5 : 0, CLS_P, 1'b0, 1'b0));
          force_pay = 0;
        end
        run(3 + trial);
        arrive_stall[1][0] = 20;
        wait_idle($sformatf("R4-2 trial %0d", trial));
      end
      $display("[%0d] R4-2: %0d retries", cycle, retries - retries_before);
      if (retries == retries_before) fail("R4-2: no admission was retried");
    end

    // R3-2: the FIFO space of port 0 covers exactly one maximum TLP while the same three compete
    $display("[%0d] R3-2: FIFO space for one maximum TLP", cycle);
    begin
      int fill;
      inf_port[0]   = 1'b1;
      stall_port[0] = 1'b1;
      clear_port_counts();
      force_pay = 128;
      void'(make_tlp(0, 0, 9, CLS_P, 1'b0, 1'b0));

      // Fill port 0 to one maximum frame below its size. A write of 8n-8 DWs takes n segments
      // with any header and digest, and no frame is left with a single segment.
      fill = SLOT0_FIFO_SEGS - MAX_FRAME_SEGS;
      while (fill > 0) begin
        int take;
        take = (fill > MAX_FRAME_SEGS) ? MAX_FRAME_SEGS : fill;
        if (fill - take == 1) take = take - 1;
        force_pay = (take == MAX_FRAME_SEGS) ? 128 : 8 * take - 8;
        void'(make_tlp(1, 0, 0, CLS_P, 1'b0, 1'b0));
        fill -= take;
      end
      force_pay = 0;
      run(100);
      if (fifo_fill[0] != SLOT0_FIFO_SEGS - MAX_FRAME_SEGS)
        fail($sformatf("port 0 FIFO holds %0d segments, expected %0d", fifo_fill[0],
                       SLOT0_FIFO_SEGS - MAX_FRAME_SEGS));
      force_pay = 128;
      void'(make_tlp(1, 0, 0, CLS_P, 1'b0, 1'b0));
      void'(make_tlp(1, 0, 0, CLS_P, 1'b0, 1'b0));
      void'(make_tlp(2, 0, 0, CLS_P, 1'b0, 1'b0));
      force_pay = 0;
      run(200);
      if (fifo_fill[0] != SLOT0_FIFO_SEGS) begin
        fail($sformatf("port 0 FIFO holds %0d segments, expected one more maximum TLP (%0d)",
                       fifo_fill[0], SLOT0_FIFO_SEGS));
      end else begin
        $display("[%0d] R3-2 FIFO space: one of three maximum TLPs admitted, FIFO full at %0d",
                 cycle, SLOT0_FIFO_SEGS);
      end
      stall_port[0] = 1'b0;
      wait_idle("R3-2 FIFO space");
      inf_port[0] = 1'b0;
    end

    // Two sources share one sink that drains one stream, by FIFO space and by credits
    // Four-segment writes at the x16 port 0, large and small writes at the x4 port 6, and
    // four-segment writes on the partner's credits of port 0
    shared_sink("shared sink, equal weights", 0, 24, 300, 24, 300, 16, 16, 1'b0, 350, 3.0);
    shared_sink("shared sink, large and small writes", 6, 56, 150, 9, 300, 16, 16, 1'b0, 350, 0.8);
    shared_sink("shared sink, large and small writes, weights 2 to 1", 6, 56, 150, 9, 300, 32, 16,
                1'b0, 350, 0.8);
    shared_sink("shared sink, partner credits", 0, 24, 300, 24, 300, 16, 16, 1'b1, 1400, 0.0);

    finish_test();
  end

  // Cycle watchdog
  initial begin
    #(10 * 200000);
    $display("TEST FAILED tb_kus_xbar: watchdog");
    $finish;
  end

endmodule
