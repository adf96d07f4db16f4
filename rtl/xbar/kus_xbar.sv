// Crossbar: scheduler, reservations and one pipelined source per ingress stack and the local port

module kus_xbar
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter bit KUS_EN_CUT_THROUGH = 1'b1,
    parameter int LOC_FIFO_SEGS = 32
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic            [            2:0]                         i_stack_rst_n,
    // ingress buffer reads, stacks 0 to 2
    output logic            [            2:0]                         o_hdr_rd_en,
    output hid_t            [            2:0]                         o_hdr_rd_hid,
    input  hdr_entry_t      [            2:0]                         i_hdr_rd_data,
    output logic            [            2:0][3:0]                    o_cell_rd_en,
    output cell_t           [            2:0][3:0]                    o_cell_rd_cell,
    input  logic            [            2:0][3:0][     SEG_BITS-1:0] i_cell_rd_data,
    input  logic            [            2:0][3:0]                    i_rx_busy,
    input  hid_t            [            2:0][3:0]                    i_rx_hid,
    input  logic            [            2:0][3:0][              4:0] i_rx_cells,
    input  cell_t           [            2:0][3:0][MAX_TLP_CELLS-1:0] i_rx_cellmap,
    input  logic            [            2:0][3:0]                    i_rx_end,
    input  logic            [            2:0][3:0]                    i_rx_end_bad,
    // local buffer reads
    output logic                                                      o_lhdr_rd_en,
    output hid_t                                                      o_lhdr_rd_hid,
    input  hdr_entry_t                                                i_lhdr_rd_data,
    // egress stacks
    output logic            [            2:0]                         o_eg_valid,
    output slot_t           [            2:0]                         o_eg_slot,
    output beat_t           [            2:0]                         o_eg_beat,
    input  logic            [            2:0][3:0][              2:0] i_eg_ret,
    // local sink
    output logic                                                      o_loc_valid,
    output beat_t                                                     o_loc_beat,
    input  logic            [            2:0]                         i_loc_ret,
    // credits, state and controls
    input  fc_lim_set_t     [  NUM_PORTS-1:0]                         i_fc_limit,
    input  logic            [  NUM_PORTS-1:0]                         i_fc_limit_valid,
    input  port_state_t     [  NUM_DESTS-1:0]                         i_port_state,
    input  logic            [  NUM_DESTS-1:0][7:0]                    i_weight,
    // Only the cut-through fields of the data link controls are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_dl_t                                                   i_csr_dl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bif_e            [            2:0]                         i_bif_mode,
    input  logic            [  NUM_PORTS-1:0][2:0]                    i_pl_speed,
    input  logic            [  NUM_PORTS-1:0][4:0]                    i_pl_width,
    output logic            [            2:0]                         o_stack_idle,
    // queue heads and transfers, one set per source
    input  voq_head_valid_t [NUM_SOURCES-1:0]                         i_head_valid,
    input  voq_heads_t      [NUM_SOURCES-1:0]                         i_head,
    input  voq_head_valid_t [NUM_SOURCES-1:0]                         i_next_valid,
    input  voq_heads_t      [NUM_SOURCES-1:0]                         i_next,
    output logic            [NUM_SOURCES-1:0]                         o_xfer_start,
    output slot_t           [NUM_SOURCES-1:0]                         o_xfer_slot,
    output port_t           [NUM_SOURCES-1:0]                         o_xfer_dest,
    output cls_e            [NUM_SOURCES-1:0]                         o_xfer_cls,
    output logic            [NUM_SOURCES-1:0]                         o_xfer_end,
    output xfer_end_e       [NUM_SOURCES-1:0]                         o_xfer_result,
    output logic            [  NUM_DESTS-1:0]                         o_dest_inflight
);

  localparam int NUM_SINKS = 4;
  localparam int LOCAL_SINK = 3;

  logic    [NUM_SOURCES-1:0]                   src_up;
  logic    [  NUM_DESTS-1:0]                   sink_up;
  logic    [  NUM_DESTS-1:0]                   port_ok;
  logic    [  NUM_DESTS-1:0]                   fc_valid;
  logic    [  NUM_DESTS-1:0]                   port_down;

  // Reservations
  logic    [  NUM_DESTS-1:0][NUM_CLS-1:0]      take;
  logic    [  NUM_DESTS-1:0][NUM_CLS-1:0][7:0] take_cr;
  segs_t   [  NUM_DESTS-1:0][NUM_CLS-1:0]      take_segs;
  logic    [  NUM_DESTS-1:0][NUM_CLS-1:0]      hdr_ok;
  logic    [  NUM_DESTS-1:0][NUM_CLS-1:0][7:0] data_avail;
  logic    [  NUM_DESTS-1:0][        6:0]      fifo_avail;

  // Sources
  logic    [NUM_SOURCES-1:0]                   push;
  xb_adm_t [NUM_SOURCES-1:0]                   push_adm;
  logic    [NUM_SOURCES-1:0]                   src_room;
  logic    [NUM_SOURCES-1:0]                   src_hold;
  logic    [NUM_SOURCES-1:0]                   src_empty;
  logic    [NUM_SOURCES-1:0]                   src_retry;
  logic    [NUM_SOURCES-1:0]                   src_retry_now;
  slot_t   [NUM_SOURCES-1:0]                   src_retry_slot;
  hid_t    [NUM_SOURCES-1:0]                   src_retry_hid;
  logic    [NUM_SOURCES-1:0]                   end_valid;
  xb_end_t [NUM_SOURCES-1:0]                   end_rec;
  logic    [NUM_SOURCES-1:0]                   end_next;
  logic    [NUM_SOURCES-1:0]                   beat_valid;
  logic    [NUM_SOURCES-1:0][        1:0]      beat_sink;
  slot_t   [NUM_SOURCES-1:0]                   beat_slot;
  beat_t   [NUM_SOURCES-1:0]                   beat;
  logic    [NUM_SOURCES-1:0][        3:0]      src_turn_pop;
  logic    [            3:0]                   turn_pop;
  logic    [            3:0]                   turn_valid;
  logic    [            3:0][        1:0]      turn_src;
  logic    [            3:0]                   sink_busy;
  logic    [NUM_SOURCES-1:0]                   src_bound;
  logic    [            3:0]                   local_cell_rd_en;
  cell_t   [            3:0]                   local_cell_rd_cell;

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      src_up[s] = (s == LOCAL_SOURCE) ? 1'b1 : i_stack_rst_n[s];
    end
    for (int p = 0; p < NUM_DESTS; p++) begin
      sink_up[p] = (p == LOCAL_PORT) ? 1'b1 : i_stack_rst_n[xb_source_of(p)];
      if (p == LOCAL_PORT) begin
        port_ok[p]   = 1'b1;
        fc_valid[p]  = 1'b1;
        port_down[p] = 1'b0;
      end else begin
        // Down as the queues see it for their flush
        port_down[p] = !(i_port_state[p].present && i_port_state[p].dl_up &&
                         !i_port_state[p].contained && !i_port_state[p].flush);
        fc_valid[p] = i_fc_limit_valid[p];
        port_ok[p] = i_port_state[p].present && i_port_state[p].dl_up &&
            !i_port_state[p].contained && !i_port_state[p].l1_block && i_fc_limit_valid[p] &&
            sink_up[p];
      end
    end
  end

  kus_xbar_sched #(
      .KUS_EN_CUT_THROUGH(KUS_EN_CUT_THROUGH)
  ) u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_src_up        (src_up),
      .i_port_ok       (port_ok),
      .i_head_valid    (i_head_valid),
      .i_head          (i_head),
      .i_next_valid    (i_next_valid),
      .i_next          (i_next),
      .i_rx_busy       (i_rx_busy),
      .i_rx_hid        (i_rx_hid),
      .i_rx_cells      (i_rx_cells),
      .i_rx_end        (i_rx_end),
      .i_rx_end_bad    (i_rx_end_bad),
      .i_bif_mode      (i_bif_mode),
      .i_pl_speed      (i_pl_speed),
      .i_pl_width      (i_pl_width),
      .i_ct_enable     (i_csr_dl.ct_enable),
      .i_ct_margin     (i_csr_dl.ct_margin),
      .i_weight        (i_weight),
      .i_hdr_ok        (hdr_ok),
      .i_data_avail    (data_avail),
      .i_fifo_avail    (fifo_avail),
      .o_take          (take),
      .o_take_cr       (take_cr),
      .o_take_segs     (take_segs),
      .i_src_room      (src_room),
      .i_src_hold      (src_hold),
      .i_src_retry     (src_retry),
      .i_src_retry_now (src_retry_now),
      .i_src_retry_slot(src_retry_slot),
      .i_src_retry_hid (src_retry_hid),
      .o_push          (push),
      .o_push_adm      (push_adm),
      .i_end_valid     (end_valid),
      .i_end           (end_rec),
      .i_end_next      (end_next),
      .o_xfer_start    (o_xfer_start),
      .o_xfer_slot     (o_xfer_slot),
      .o_xfer_dest     (o_xfer_dest),
      .o_xfer_cls      (o_xfer_cls),
      .o_dest_inflight (o_dest_inflight),
      .o_turn_valid    (turn_valid),
      .o_turn_src      (turn_src),
      .i_turn_pop      (turn_pop),
      .o_sink_busy     (sink_busy),
      .o_src_bound     (src_bound)
  );

  kus_xbar_credit #(
      .LOC_FIFO_SEGS(LOC_FIFO_SEGS)
  ) u_credit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fc_limit      (i_fc_limit),
      .i_fc_limit_valid(i_fc_limit_valid),
      .i_sink_up       (sink_up),
      .i_bif_mode      (i_bif_mode),
      .i_eg_ret        (i_eg_ret),
      .i_loc_ret       (i_loc_ret),
      .i_take          (take),
      .i_take_cr       (take_cr),
      .i_take_segs     (take_segs),
      .i_rel_valid     (end_valid),
      .i_rel           (end_rec),
      .o_hdr_ok        (hdr_ok),
      .o_data_avail    (data_avail),
      .o_fifo_avail    (fifo_avail)
  );

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_src
    if (s == LOCAL_SOURCE) begin : g_local
      kus_xbar_src #(
          .SOURCE   (s),
          .LOCAL_SRC(1'b1)
      ) u_src (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_src_up      (1'b1),
          .i_sink_up     (sink_up),
          .i_fc_valid    (fc_valid),
          .i_port_down   (port_down),
          .i_push        (push[s]),
          .i_push_adm    (push_adm[s]),
          .o_room        (src_room[s]),
          .o_hold        (src_hold[s]),
          .o_empty       (src_empty[s]),
          .o_retry       (src_retry[s]),
          .o_retry_now   (src_retry_now[s]),
          .o_retry_slot  (src_retry_slot[s]),
          .o_retry_hid   (src_retry_hid[s]),
          .i_turn_valid  (turn_valid),
          .i_turn_src    (turn_src),
          .o_turn_pop    (src_turn_pop[s]),
          .o_end_valid   (end_valid[s]),
          .o_end         (end_rec[s]),
          .o_end_next    (end_next[s]),
          .o_beat_valid  (beat_valid[s]),
          .o_beat_sink   (beat_sink[s]),
          .o_beat_slot   (beat_slot[s]),
          .o_beat        (beat[s]),
          .i_hdr_rd_data (i_lhdr_rd_data),
          .o_cell_rd_en  (local_cell_rd_en),
          .o_cell_rd_cell(local_cell_rd_cell),
          .i_cell_rd_data('0),
          .i_rx_busy     ('0),
          .i_rx_cells    ('0),
          .i_rx_cellmap  ('0),
          .i_rx_end      ('0),
          .i_rx_end_bad  ('0),
          .i_rx_hid      ('0)
      );
    end else begin : g_stack
      kus_xbar_src #(
          .SOURCE   (s),
          .LOCAL_SRC(1'b0)
      ) u_src (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_src_up      (i_stack_rst_n[s]),
          .i_sink_up     (sink_up),
          .i_fc_valid    (fc_valid),
          .i_port_down   (port_down),
          .i_push        (push[s]),
          .i_push_adm    (push_adm[s]),
          .o_room        (src_room[s]),
          .o_hold        (src_hold[s]),
          .o_empty       (src_empty[s]),
          .o_retry       (src_retry[s]),
          .o_retry_now   (src_retry_now[s]),
          .o_retry_slot  (src_retry_slot[s]),
          .o_retry_hid   (src_retry_hid[s]),
          .i_turn_valid  (turn_valid),
          .i_turn_src    (turn_src),
          .o_turn_pop    (src_turn_pop[s]),
          .o_end_valid   (end_valid[s]),
          .o_end         (end_rec[s]),
          .o_end_next    (end_next[s]),
          .o_beat_valid  (beat_valid[s]),
          .o_beat_sink   (beat_sink[s]),
          .o_beat_slot   (beat_slot[s]),
          .o_beat        (beat[s]),
          .i_hdr_rd_data (i_hdr_rd_data[s]),
          .o_cell_rd_en  (o_cell_rd_en[s]),
          .o_cell_rd_cell(o_cell_rd_cell[s]),
          .i_cell_rd_data(i_cell_rd_data[s]),
          .i_rx_busy     (i_rx_busy[s]),
          .i_rx_cells    (i_rx_cells[s]),
          .i_rx_cellmap  (i_rx_cellmap[s]),
          .i_rx_end      (i_rx_end[s]),
          .i_rx_end_bad  (i_rx_end_bad[s]),
          .i_rx_hid      (i_rx_hid[s])
      );
    end
  end

  // Read the header entry of every admitted TLP
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      o_hdr_rd_en[s]  = push[s] && !push_adm[s].marker;
      o_hdr_rd_hid[s] = push_adm[s].hid;
    end
    o_lhdr_rd_en  = push[LOCAL_SOURCE] && !push_adm[LOCAL_SOURCE].marker;
    o_lhdr_rd_hid = push_adm[LOCAL_SOURCE].hid;
  end

  // Each sink takes the marker pops of its sources
  always_comb begin
    turn_pop = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      turn_pop = turn_pop | src_turn_pop[s];
    end
  end

  // Tell the queues how transfers end
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      o_xfer_end[s]    = end_valid[s] && end_rec[s].report && src_up[s];
      o_xfer_result[s] = end_rec[s].result;
    end
  end

  // Each sink takes the beat of the source that holds its turn
  always_comb begin
    for (int e = 0; e < NUM_SINKS; e++) begin
      logic  valid;
      slot_t slot;
      beat_t b;
      valid = 1'b0;
      slot  = '0;
      b     = '0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (beat_valid[s] && (beat_sink[s] == 2'(e))) begin
          valid = 1'b1;
          slot  = slot | beat_slot[s];
          b     = b | beat[s];
        end
      end
      if (e == LOCAL_SINK) begin
        o_loc_valid = valid;
        o_loc_beat  = b;
      end else begin
        o_eg_valid[e] = valid && i_stack_rst_n[e];
        o_eg_slot[e]  = slot;
        o_eg_beat[e]  = o_eg_valid[e] ? b : '0;
      end
    end
  end

  // Report idle stacks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stack_idle <= '1;
    end else begin
      for (int s = 0; s < 3; s++) begin
        o_stack_idle[s] <= src_empty[s] && !src_bound[s] && !push[s] && !sink_busy[s];
      end
    end
  end

  // Assertions
  for (genvar e = 0; e < NUM_SINKS; e++) begin : g_sink_checks
    a_one_source_per_sink :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          beat_valid[3] && (beat_sink[3] == 2'(e)),
          beat_valid[2] && (beat_sink[2] == 2'(e)),
          beat_valid[1] && (beat_sink[1] == 2'(e)),
          beat_valid[0] && (beat_sink[0] == 2'(e))
        }
    ));
  end

  for (genvar e = 0; e < 3; e++) begin : g_stream_checks
    a_prefix_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_eg_valid[e] |-> (o_eg_beat[e][0].valid && (!o_eg_beat[e][2].valid || o_eg_beat[e][1].valid) &&
                           (!o_eg_beat[e][3].valid || o_eg_beat[e][2].valid)));
  end

  // A retry reaches the queues in a cycle without a start from the same instance
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_start_checks
    a_no_start_with_retry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(o_xfer_start[s] && o_xfer_end[s] && (o_xfer_result[s] == XFER_RETRY)));
  end

  a_local_source_reads_no_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (local_cell_rd_en == '0) && (local_cell_rd_cell == '0));

  a_local_prefix_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_valid |-> (o_loc_beat[0].valid && (!o_loc_beat[2].valid || o_loc_beat[1].valid) &&
                       (!o_loc_beat[3].valid || o_loc_beat[2].valid)));

endmodule
