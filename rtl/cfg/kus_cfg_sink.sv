// Local sink record queue

module kus_cfg_sink
  import kus_pkg::*;
  import kus_cfg_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_loc_valid,
    input  beat_t          i_loc_beat,
    output logic     [2:0] o_loc_ret,
    output logic           o_req_valid,
    output loc_req_t       o_req,
    input  logic           i_req_pop
);

  localparam int BANKS = BEAT_SEGS;
  localparam int BANK_WORDS = SINK_RECORDS / BANKS;
  localparam int PTR_W = $clog2(SINK_RECORDS) + 1;
  localparam int IDX_W = $clog2(SINK_RECORDS);
  localparam int WORD_W = $clog2(BANK_WORDS);
  localparam int REQ_W = $bits(loc_req_t);
  localparam int KEEP_BITS = 192;
  localparam int OUT_DEPTH = 4;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SINK_RECORDS-1:0] record_mask_t;

  // Segment fields the sink keeps from the input beat
  typedef struct packed {
    logic sop;
    logic eop;
    logic nullify;
    logic [KEEP_BITS-1:0] data;
  } kept_seg_t;

  kept_seg_t    [              BANKS-1:0]             seg_r;
  logic         [              BANKS-1:0]             seg_valid_r;

  // Record pointers: written, fetched from the banks, and popped
  ptr_t                                               wr_ptr_r;
  ptr_t                                               fetch_ptr_r;
  ptr_t                                               rd_ptr_r;
  logic         [       SINK_RECORDS-1:0]             ended_r;
  logic         [       SINK_RECORDS-1:0]             nullified_r;
  idx_t                                               open_idx_r;
  idx_t         [              BANKS-1:0]             wr_plus_r;
  record_mask_t [              BANKS-1:0]             wr_plus_hot_r;
  record_mask_t                                       open_hot_r;
  record_mask_t [              BANKS-1:0]             seg_hot;
  record_mask_t                                       last_hot;
  logic         [                BANKS:0]             starts_hot;
  record_mask_t [              BANKS-1:0]             wr_plus_hot_nxt;
  ptr_t                                               wr_nxt;
  idx_t         [              BANKS-1:0]             seg_idx;
  idx_t                                               last_idx;
  logic         [       SINK_RECORDS-1:0]             start_mask;
  logic         [       SINK_RECORDS-1:0]             end_mask;
  logic         [       SINK_RECORDS-1:0]             null_mask;

  // Beat decode
  logic         [              BANKS-1:0]             seg_start;
  logic         [              BANKS-1:0][       2:0] start_rank;
  logic         [                    2:0]             starts;
  logic         [                    2:0]             others;
  loc_req_t     [              BANKS-1:0]             seg_req;

  // Bank ports
  logic         [              BANKS-1:0]             bank_we;
  logic         [              BANKS-1:0][WORD_W-1:0] bank_waddr;
  logic         [              BANKS-1:0][ REQ_W-1:0] bank_wdata;
  logic         [              BANKS-1:0]             bank_re;
  logic         [             WORD_W-1:0]             bank_raddr;
  logic         [              BANKS-1:0][ REQ_W-1:0] bank_rdata;

  // Output queue
  logic                                               fetch;
  logic                                               landing_r;
  logic         [                    1:0]             landing_bank_r;
  logic                                               out_full;
  logic                                               out_empty;
  logic         [$clog2(OUT_DEPTH+1)-1:0]             out_count;
  logic         [              REQ_W-1:0]             out_data;
  logic                                               pop;
  logic                                               drop;
  idx_t                                               rd_idx;
  logic         [                    2:0]             ret_r;

  // Register the input beat, keeping the framing DW, the header and the first payload DW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < BANKS; k++) begin
        seg_valid_r[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        seg_valid_r[k] <= i_loc_valid && i_loc_beat[k].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < BANKS; k++) begin
      seg_r[k].sop     <= i_loc_beat[k].sop;
      seg_r[k].eop     <= i_loc_beat[k].eop;
      seg_r[k].nullify <= i_loc_beat[k].nullify;
      seg_r[k].data    <= i_loc_beat[k].data[KEEP_BITS-1:0];
    end
  end

  // Find the frames that start in this beat
  always_comb begin
    logic [2:0] rank;
    rank   = '0;
    others = '0;
    for (int k = 0; k < BANKS; k++) begin
      seg_start[k]  = seg_valid_r[k] && seg_r[k].sop;
      start_rank[k] = rank;
      rank          = rank + 3'(seg_start[k]);
      others        = others + 3'(seg_valid_r[k] && !seg_r[k].sop);
    end
    starts = rank;
  end

  // Extract the framing DW, the header and the first payload DW of each start
  for (genvar k = 0; k < BANKS; k++) begin : g_extract
    tlp_hdr_t hdr;
    assign hdr = seg_r[k].data[159:32];
    assign seg_req[k].hdr = hdr;
    assign seg_req[k].data = hdr_is_4dw(hdr) ? seg_r[k].data[191:160] : seg_r[k].data[159:128];
    assign seg_req[k].disp = disp_e'(seg_r[k].data[5:4]);
    assign seg_req[k].src_port = port_t'(seg_r[k].data[3:0]);
    assign seg_req[k].np = (tlp_class(hdr) == CLS_NP);
    assign seg_req[k].cfg_write = ((hdr_type(
        hdr
    ) == TYPE_CFG0) || (hdr_type(
        hdr
    ) == TYPE_CFG1)) && hdr_has_data(
        hdr
    );
  end

  // Find each segment's record: its own start, the last start before it, or the open frame
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      seg_idx[k] = open_idx_r;
      if (seg_start[k]) begin
        seg_idx[k] = wr_plus_r[start_rank[k][1:0]];
      end else if (start_rank[k] != '0) begin
        seg_idx[k] = wr_plus_r[start_rank[k][1:0]-2'd1];
      end
    end
  end

  // Spread the starts of a beat over the banks in record order
  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int k = 0; k < BANKS; k++) begin
      if (seg_start[k]) begin
        bank_we[seg_idx[k][1:0]]    = 1'b1;
        bank_waddr[seg_idx[k][1:0]] = seg_idx[k][2+:WORD_W];
        bank_wdata[seg_idx[k][1:0]] = seg_req[k];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    kus_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(REQ_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (bank_we[b]),
        .i_wr_addr(bank_waddr[b]),
        .i_wr_data(bank_wdata[b]),
        .i_rd_en  (bank_re[b]),
        .i_rd_addr(bank_raddr),
        .o_rd_data(bank_rdata[b])
    );
  end

  // Find each segment's record again as a one-hot mask, from one-hot copies of the pointers
  // The masks mark the starts and ends of every record in the same cycle, and taking them from
  // registers keeps a 32-way decode of the computed index off that path.
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      seg_hot[k] = open_hot_r;
      if (seg_start[k]) begin
        seg_hot[k] = wr_plus_hot_r[start_rank[k][1:0]];
      end else if (start_rank[k] != '0) begin
        seg_hot[k] = wr_plus_hot_r[start_rank[k][1:0]-2'd1];
      end
    end
  end

  // Mark the end of each frame, nullified or not
  always_comb begin
    start_mask = '0;
    end_mask   = '0;
    null_mask  = '0;
    last_idx   = open_idx_r;
    last_hot   = open_hot_r;
    for (int k = 0; k < BANKS; k++) begin
      if (seg_start[k]) begin
        start_mask = start_mask | seg_hot[k];
      end
      if (seg_valid_r[k] && seg_r[k].eop) begin
        end_mask = end_mask | seg_hot[k];
        if (seg_r[k].nullify) begin
          null_mask = null_mask | seg_hot[k];
        end
      end
      if (seg_valid_r[k]) begin
        last_idx = seg_idx[k];
        last_hot = seg_hot[k];
      end
    end
  end

  assign wr_nxt = wr_ptr_r + ptr_t'(starts);

  // Rotate the one-hot pointers by the number of starts, counted again as a one-hot
  // A second count keeps the wide rotation off the adder that feeds the index pointers.
  always_comb begin
    for (int n = 0; n <= BANKS; n++) begin
      starts_hot[n] = ($countones(seg_start) == n);
    end
    for (int j = 0; j < BANKS; j++) begin
      wr_plus_hot_nxt[j] = '0;
      for (int n = 0; n <= BANKS; n++) begin
        wr_plus_hot_nxt[j] = wr_plus_hot_nxt[j] | ({SINK_RECORDS{starts_hot[n]}}
            & ((wr_plus_hot_r[j] << n) | (wr_plus_hot_r[j] >> (SINK_RECORDS - n))));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      open_idx_r  <= '0;
      ended_r     <= '0;
      nullified_r <= '0;
      open_hot_r  <= record_mask_t'(1);
      for (int j = 0; j < BANKS; j++) begin
        wr_plus_r[j]     <= idx_t'(j);
        wr_plus_hot_r[j] <= record_mask_t'(1) << j;
      end
    end else begin
      wr_ptr_r    <= wr_nxt;
      open_idx_r  <= last_idx;
      ended_r     <= end_mask | (ended_r & ~start_mask);
      nullified_r <= (end_mask & null_mask) | (nullified_r & ~start_mask & ~end_mask);
      open_hot_r  <= last_hot;
      for (int j = 0; j < BANKS; j++) begin
        wr_plus_r[j] <= idx_t'(wr_nxt) + idx_t'(j);
        wr_plus_hot_r[j] <= wr_plus_hot_nxt[j];
      end
    end
  end

  // Fetch records while the output queue has room for them, whatever is popped
  assign fetch      = (fetch_ptr_r != wr_ptr_r) && ((out_count + 3'(landing_r)) < 3'(OUT_DEPTH));
  assign bank_raddr = fetch_ptr_r[2+:WORD_W];

  always_comb begin
    bank_re                   = '0;
    bank_re[fetch_ptr_r[1:0]] = fetch;
  end

  kus_fifo #(
      .DEPTH  (OUT_DEPTH),
      .WIDTH  (REQ_W),
      .USE_RAM(1'b0)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (landing_r),
      .i_data (bank_rdata[landing_bank_r]),
      .o_full (out_full),
      .i_pop  (pop),
      .o_data (out_data),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  // Offer the oldest record once its frame has ended, and drop it if nullified
  assign rd_idx = rd_ptr_r[IDX_W-1:0];
  assign drop   = !out_empty && ended_r[rd_idx] && nullified_r[rd_idx];
  assign pop    = !out_empty && ended_r[rd_idx] && (i_req_pop || nullified_r[rd_idx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r    <= '0;
      rd_ptr_r       <= '0;
      landing_r      <= 1'b0;
      landing_bank_r <= '0;
      ret_r          <= '0;
    end else begin
      fetch_ptr_r    <= fetch_ptr_r + ptr_t'(fetch);
      rd_ptr_r       <= rd_ptr_r + ptr_t'(pop);
      landing_r      <= fetch;
      landing_bank_r <= fetch_ptr_r[1:0];
      ret_r          <= others + 3'(pop);
    end
  end

  assign o_req_valid = !out_empty && ended_r[rd_idx] && !nullified_r[rd_idx];
  assign o_req       = loc_req_t'(out_data);
  assign o_loc_ret   = ret_r;

  // Count the segments the crossbar has sent and not yet got back
  logic [5:0] held_segs_r;
  logic [2:0] beat_segs;

  always_comb begin
    beat_segs = '0;
    for (int k = 0; k < BANKS; k++) begin
      beat_segs = beat_segs + 3'(i_loc_valid && i_loc_beat[k].valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_segs_r <= '0;
    end else begin
      held_segs_r <= held_segs_r + 6'(beat_segs) - 6'(ret_r);
    end
  end

  // Assertions
  for (genvar j = 0; j < BANKS; j++) begin : g_hot_assert
    a_plus_hot_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_plus_hot_r[j] == (record_mask_t'(1) << wr_plus_r[j]));
  end

  a_open_hot_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_hot_r == (record_mask_t'(1) << open_idx_r));

  a_credits_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 6'(ret_r) <= held_segs_r);

  a_credits_within_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_segs_r <= 6'(SINK_RECORDS));

  a_records_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_ptr_r - rd_ptr_r) <= ptr_t'(SINK_RECORDS));

  a_fetch_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_ptr_r - fetch_ptr_r) <= (wr_ptr_r - rd_ptr_r));

  a_out_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) landing_r |-> !out_full);

  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_pop |-> o_req_valid);

  a_drop_not_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !o_req_valid);

  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_loc_valid));

endmodule
