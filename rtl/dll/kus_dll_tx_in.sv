// Input beat buffer of the data link transmitter

module kus_dll_tx_in
  import kus_pkg::seg_t;
#(
    parameter int WIDTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  seg_t [WIDTH-1:0] i_tlp,
    input  logic             i_tlp_valid,
    output logic             o_tlp_ready,
    output seg_t [WIDTH-1:0] o_head,
    output logic             o_head_valid,
    input  logic             i_pop,
    output logic             o_open,
    output logic             o_empty
);

  localparam int ENTRIES = 2;

  typedef logic [$clog2(ENTRIES + 1)-1:0] count_t;

  seg_t   [ENTRIES-1:0][WIDTH-1:0] entry_r;
  seg_t   [ENTRIES-1:0][WIDTH-1:0] marker_r;
  logic                            wr_ptr_r;
  logic                            rd_ptr_r;
  count_t                          count_r;
  count_t                          count_nxt;
  logic                            ready_r;
  logic                            open_r;
  logic                            open_nxt;
  logic                            take;

  assign take = i_tlp_valid && ready_r;

  // Frame state of the input stream after this cycle's beat
  always_comb begin
    open_nxt = open_r;
    if (take) begin
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (i_tlp[slot].valid) begin
          open_nxt = !i_tlp[slot].eop;
        end
      end
    end
  end

  // Occupancy
  // Ready comes from a register, so the late pop of the arbiter does not reach the source. A
  // flush empties the buffer, and the arbiter drops the rest of a frame left open by the flush.
  always_comb begin
    count_nxt = count_r + count_t'(take) - count_t'(i_pop);
    if (i_flush) begin
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
      count_r  <= '0;
      ready_r  <= 1'b0;
      open_r   <= 1'b0;
    end else begin
      count_r <= count_nxt;
      ready_r <= count_nxt < count_t'(ENTRIES);
      open_r  <= open_nxt;
      if (i_flush) begin
        wr_ptr_r <= 1'b0;
        rd_ptr_r <= 1'b0;
      end else begin
        if (take) begin
          wr_ptr_r <= !wr_ptr_r;
        end
        if (i_pop) begin
          rd_ptr_r <= !rd_ptr_r;
        end
      end
    end
  end

  // Beat storage, written only by the early take
  always_ff @(posedge i_clk) begin
    if (take) begin
      entry_r[wr_ptr_r] <= i_tlp;
    end
  end

  // Markers of the beats, also in a shift register whose first entry is the head, so that the
  // arbitration starts from registers. The late pop moves only these few bits, while the data
  // is read through the pointer and goes no further than the data registers behind the arbiter.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (i_pop) begin
        if (take && entry + 1 == int'(count_r)) begin
          marker_r[entry] <= i_tlp;
        end else if (entry + 1 < ENTRIES) begin
          marker_r[entry] <= marker_r[entry+1];
        end
      end else if (take && entry == int'(count_r)) begin
        marker_r[entry] <= i_tlp;
      end
      for (int slot = 0; slot < WIDTH; slot++) begin
        marker_r[entry][slot].data <= '0;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      o_head[slot]      = marker_r[0][slot];
      o_head[slot].data = entry_r[rd_ptr_r][slot].data;
    end
  end

  assign o_tlp_ready  = ready_r;
  assign o_head_valid = count_r != '0;
  assign o_open       = open_nxt;
  assign o_empty      = count_r == '0;

  // Assertions
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(ENTRIES));

  a_ready_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r |-> count_r < count_t'(ENTRIES));

  a_markers_follow_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count_r != '0 |-> marker_r[0][0].valid == entry_r[rd_ptr_r][0].valid &&
                   marker_r[0][0].sop == entry_r[rd_ptr_r][0].sop &&
                   marker_r[0][0].eop == entry_r[rd_ptr_r][0].eop);

  a_pop_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_tlp_valid, i_pop, i_flush}
  ));

endmodule
