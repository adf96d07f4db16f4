// Sequence numbers and buffer positions of the new frames

module kus_dll_tx_number
  import kus_pkg::seg_t;
  import kus_pkg::seq_t;
  import kus_pkg::segs_t;
  import kus_crc_pkg::frame_segs;
#(
    parameter int WIDTH = 4,
    parameter int PTR_W = 11
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  seg_t  [WIDTH-1:0]            i_view,
    input  logic                         i_open_new,
    input  logic  [  WIDTH:0]            i_take,
    input  seq_t                         i_nts,
    input  logic  [PTR_W-1:0]            i_wp,
    input  logic  [PTR_W-1:0]            i_frame_start,
    input  logic  [PTR_W-1:0]            i_committed,
    input  logic                         i_open,
    input  segs_t                        i_open_segs,
    output logic  [WIDTH-1:0]            o_view_write,
    output logic  [WIDTH-1:0]            o_view_index,
    output logic  [WIDTH-1:0][PTR_W-1:0] o_view_pos,
    output seq_t  [WIDTH-1:0]            o_view_seq,
    output seq_t                         o_nts,
    output logic  [PTR_W-1:0]            o_wp,
    output logic  [PTR_W-1:0]            o_frame_start,
    output logic  [PTR_W-1:0]            o_committed,
    output logic                         o_open,
    output segs_t                        o_open_segs
);

  // Number the segments of the new view ahead of the arbitration, for every possible take
  logic  [WIDTH-1:0]            view_null;
  logic  [WIDTH-1:0]            view_write;
  logic  [WIDTH-1:0]            view_index;
  logic  [WIDTH-1:0][PTR_W-1:0] view_pos;
  seq_t  [WIDTH-1:0]            view_seq;
  segs_t [WIDTH-1:0]            view_segs;
  logic  [WIDTH-1:0][PTR_W-1:0] view_end;
  logic                         carry_null;

  always_comb begin
    logic has_end;
    logic end_null;
    has_end  = 1'b0;
    end_null = 1'b0;
    for (int slot = WIDTH - 1; slot >= 0; slot--) begin
      if (i_view[slot].valid && i_view[slot].eop) begin
        has_end  = 1'b1;
        end_null = i_view[slot].nullify;
      end
      view_null[slot] = i_view[slot].valid && has_end && end_null;
    end
  end

  // A frame in progress that ends nullified gives back its number and space
  always_comb begin
    logic started;
    carry_null = 1'b0;
    started = 1'b0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (i_view[slot].valid && i_view[slot].sop) begin
        started = 1'b1;
      end
      if (i_view[slot].valid && !started && i_view[slot].eop && i_view[slot].nullify) begin
        carry_null = 1'b1;
      end
    end
  end

  // Step the pointers by every possible count from the registers
  seq_t [WIDTH+1:0]            nts_step;
  logic [  WIDTH:0][PTR_W-1:0] pos_step;

  always_comb begin
    for (int count = 0; count <= WIDTH + 1; count++) begin
      nts_step[count] = i_nts + seq_t'(count) - 1'b1;
    end
    for (int count = 0; count <= WIDTH; count++) begin
      pos_step[count] = (carry_null ? i_frame_start : i_wp) + PTR_W'(count);
    end
  end

  // Count the frames and segments ahead of each slot, one-hot
  // seq_at[slot] selects the number of a frame that starts at slot from nts_step, and pos_at[slot]
  // the buffer position of the segment from pos_step. A nullified carry gives its number to the
  // first new frame, which is i_nts - 1.
  logic [WIDTH:0][WIDTH+1:0] seq_at;
  logic [WIDTH:0][  WIDTH:0] pos_at;

  always_comb begin
    logic [WIDTH+1:0] seq_count;
    logic [  WIDTH:0] pos_count;
    seq_count = carry_null ? (WIDTH + 2)'(1) : (WIDTH + 2)'(2);
    pos_count = (WIDTH + 1)'(1);
    seq_at[0] = seq_count;
    pos_at[0] = pos_count;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (i_view[slot].valid && !view_null[slot]) begin
        pos_count = pos_count << 1;
        if (i_view[slot].sop) begin
          seq_count = seq_count << 1;
        end
      end
      seq_at[slot+1] = seq_count;
      pos_at[slot+1] = pos_count;
    end
  end

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      view_write[slot] = i_view[slot].valid && !view_null[slot];
      view_index[slot] = i_view[slot].valid && i_view[slot].sop && !view_null[slot];
      view_pos[slot] = '0;
      view_seq[slot] = '0;
      for (int count = 0; count <= WIDTH; count++) begin
        if (i_view[slot].valid && pos_at[slot][count]) begin
          view_pos[slot] = view_pos[slot] | pos_step[count];
        end
      end
      for (int index = 0; index <= WIDTH + 1; index++) begin
        if (i_view[slot].valid && i_view[slot].sop && seq_at[slot][index]) begin
          view_seq[slot] = view_seq[slot] | nts_step[index];
        end
      end
      view_segs[slot] = frame_segs(i_view[slot].data[23:16]);
      view_end[slot]  = view_pos[slot] + PTR_W'(view_segs[slot]);
    end
  end

  // State of the open frame after every possible take
  logic [  WIDTH:0][PTR_W-1:0] wp_after;
  logic [  WIDTH:0][PTR_W-1:0] start_after;
  logic [  WIDTH:0][PTR_W-1:0] committed_after;
  logic [  WIDTH:0]            open_after;
  segs_t [ WIDTH:0]            segs_after;

  always_comb begin
    logic             open_any;
    logic             has_start;
    logic [PTR_W-1:0] open_pos;
    logic [PTR_W-1:0] open_end;
    segs_t            open_segs;

    open_any = i_open_new;
    has_start = 1'b0;
    open_pos = i_frame_start;
    open_end = i_committed;
    open_segs = i_open_segs;
    wp_after[0] = i_wp;
    start_after[0] = i_frame_start;
    committed_after[0] = i_committed;
    open_after[0] = i_open;
    segs_after[0] = i_open_segs;

    for (int slot = 0; slot < WIDTH; slot++) begin
      if (i_view[slot].valid) begin
        if (i_view[slot].sop) begin
          open_any = 1'b1;
          has_start = 1'b1;
          open_pos = view_pos[slot];
          open_end = view_end[slot];
          open_segs = view_segs[slot];
        end
        if (i_view[slot].eop) begin
          open_any = 1'b0;
        end
      end
      wp_after[slot+1] = '0;
      for (int count = 0; count <= WIDTH; count++) begin
        if (pos_at[slot+1][count]) begin
          wp_after[slot+1] = wp_after[slot+1] | pos_step[count];
        end
      end
      start_after[slot+1] = open_pos;
      open_after[slot+1] = open_any;
      segs_after[slot+1] = open_segs;
      // An open frame carried in without a start keeps its reservation
      committed_after[slot+1] = !open_any ? wp_after[slot+1] : has_start ? open_end : i_committed;
    end
  end

  logic  [WIDTH+1:0]            seq_take;
  seq_t                         nts_nxt;
  logic  [PTR_W-1:0]            wp_nxt;
  logic  [PTR_W-1:0]            frame_start_nxt;
  logic  [PTR_W-1:0]            committed_nxt;
  logic                         open_nxt;
  segs_t                        open_segs_nxt;

  // Select the counts of the take from the steps of the registers
  // The placement ends in a one-hot take, and the frames and segments it holds select among
  // counters stepped ahead, so that no add waits for the placement.
  always_comb begin
    seq_take = '0;
    seq_take[1] = i_take[0];
    for (int take = 1; take <= WIDTH; take++) begin
      if (i_take[take]) begin
        seq_take = seq_take | seq_at[take];
      end
    end
    nts_nxt = '0;
    for (int index = 0; index <= WIDTH + 1; index++) begin
      if (seq_take[index]) begin
        nts_nxt = nts_nxt | nts_step[index];
      end
    end
    wp_nxt = '0;
    frame_start_nxt = '0;
    committed_nxt = '0;
    open_nxt = 1'b0;
    open_segs_nxt = '0;
    for (int take = 0; take <= WIDTH; take++) begin
      if (i_take[take]) begin
        wp_nxt = wp_nxt | wp_after[take];
        frame_start_nxt = frame_start_nxt | start_after[take];
        committed_nxt = committed_nxt | committed_after[take];
        open_nxt = open_nxt | open_after[take];
        open_segs_nxt = open_segs_nxt | segs_after[take];
      end
    end
  end

  assign o_view_write  = view_write;
  assign o_view_index  = view_index;
  assign o_view_pos    = view_pos;
  assign o_view_seq    = view_seq;
  assign o_nts         = nts_nxt;
  assign o_wp          = wp_nxt;
  assign o_frame_start = frame_start_nxt;
  assign o_committed   = committed_nxt;
  assign o_open        = open_nxt;
  assign o_open_segs   = open_segs_nxt;

  // Assertions
  a_counts_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(i_take) |-> $onehot(seq_take));

endmodule
