// Local port buffer

module kus_cfg_lbuf
  import kus_pkg::*;
  import kus_cfg_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    // allocation at issue
    input  logic              i_alloc,
    output logic              o_alloc_ok,
    output hid_t              o_alloc_hid,
    // entry write and decision push
    input  logic              i_wr_en,
    input  hid_t              i_wr_hid,
    input  tlp_hdr_t          i_wr_hdr,
    input  logic       [31:0] i_wr_data,
    input  rt_dec_t           i_wr_dec,
    // decisions toward the local queues
    output logic              o_ldec_valid,
    output rt_dec_t           o_ldec,
    input  logic              i_ldec_ready,
    // reads by the crossbar
    input  logic              i_rd_en,
    input  hid_t              i_rd_hid,
    output hdr_entry_t        o_rd_data,
    // release
    input  logic              i_free_valid,
    input  hid_t              i_free_hid,
    // release of an entry that was never written
    input  logic              i_drop_valid,
    input  hid_t              i_drop_hid
);

  localparam int ENTRY_W = $bits(tlp_hdr_t) + 32;
  localparam int DEC_W = $bits(rt_dec_t);

  typedef logic [LOCAL_HID_W-1:0] idx_t;

  logic       [LOCAL_ENTRIES-1:0] free_r;
  logic       [LOCAL_ENTRIES-1:0] free_nxt;
  idx_t                           pick;
  logic                           alloc;
  logic       [      ENTRY_W-1:0] rd_word;
  logic                           rd_valid_r;
  hdr_entry_t                     rd_data_r;
  logic                           dec_full;
  logic                           dec_empty;
  logic       [        DEC_W-1:0] dec_data;
  logic                           dec_pop;
  logic                           dec_ready;
  logic       [        DEC_W-1:0] ldec_data;
  logic       [    LOCAL_HID_W:0] dec_count;

  // Take the lowest free entry
  always_comb begin
    pick = '0;
    for (int i = LOCAL_ENTRIES - 1; i >= 0; i--) begin
      if (free_r[i]) begin
        pick = idx_t'(i);
      end
    end
  end

  assign o_alloc_ok  = |free_r;
  assign o_alloc_hid = hid_t'(pick);
  assign alloc       = i_alloc && o_alloc_ok;

  always_comb begin
    free_nxt = free_r;
    if (alloc) begin
      free_nxt[pick] = 1'b0;
    end
    if (i_free_valid) begin
      free_nxt[idx_t'(i_free_hid)] = 1'b1;
    end
    if (i_drop_valid) begin
      free_nxt[idx_t'(i_drop_hid)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  // Store the header and its one payload DW
  kus_ram_1r1w #(
      .DEPTH(LOCAL_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(idx_t'(i_wr_hid)),
      .i_wr_data({i_wr_hdr, i_wr_data}),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(idx_t'(i_rd_hid)),
      .o_rd_data(rd_word)
  );

  // Register the read data, two cycles after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      rd_data_r        <= '0;
      rd_data_r.hdr    <= rd_word[ENTRY_W-1:32];
      rd_data_r.digest <= rd_word[31:0];
      rd_data_r.pay_dw <= pay_dw_t'(hdr_has_data(rd_word[ENTRY_W-1:32]));
    end
  end

  assign o_rd_data = rd_data_r;

  // Queue one decision per entry, so the queue never overflows
  kus_fifo #(
      .DEPTH(LOCAL_ENTRIES),
      .WIDTH(DEC_W)
  ) u_dec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_wr_en),
      .i_data (i_wr_dec),
      .o_full (dec_full),
      .i_pop  (dec_pop),
      .o_data (dec_data),
      .o_empty(dec_empty),
      .o_count(dec_count)
  );

  // Present the decisions through a skid buffer, whose registered ready keeps the ready input off
  // the queue's write path. This adds one cycle to a local decision.
  assign dec_pop = !dec_empty && dec_ready;

  kus_skid #(
      .WIDTH(DEC_W)
  ) u_dec_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(!dec_empty),
      .o_ready(dec_ready),
      .i_data (dec_data),
      .o_valid(o_ldec_valid),
      .i_ready(i_ldec_ready),
      .o_data (ldec_data)
  );

  assign o_ldec = rt_dec_t'(ldec_data);

  // Count allocated entries for the assertions
  logic [LOCAL_HID_W:0] used_count;

  always_comb begin
    used_count = '0;
    for (int i = 0; i < LOCAL_ENTRIES; i++) begin
      used_count = used_count + (LOCAL_HID_W + 1)'(!free_r[i]);
    end
  end

  // Assertions
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> free_r[pick]);

  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> !free_r[idx_t'(i_free_hid)]);

  a_no_double_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_valid |-> !free_r[idx_t'(i_drop_hid)] &&
      !(i_free_valid && (i_free_hid == i_drop_hid)));

  a_free_not_just_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_free_valid && alloc && (idx_t'(i_free_hid) == pick)));

  a_hid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_free_valid |-> i_free_hid < hid_t'(LOCAL_ENTRIES))
      and (i_drop_valid |-> i_drop_hid < hid_t'(LOCAL_ENTRIES))
      and (i_rd_en |-> i_rd_hid < hid_t'(LOCAL_ENTRIES))
      and (i_wr_en |-> i_wr_hid < hid_t'(LOCAL_ENTRIES)));

  a_write_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !free_r[idx_t'(i_wr_hid)]);

  a_decisions_within_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dec_full || !i_wr_en);

  a_queued_not_above_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_count <= used_count);

  a_ldec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ldec_valid && !i_ldec_ready |=> o_ldec_valid && $stable(
      o_ldec
  ));

endmodule
