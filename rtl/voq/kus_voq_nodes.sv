// Queue node RAMs

module kus_voq_nodes
  import kus_xbar_pkg::*;
#(
    parameter  int NODES  = 752,
    localparam int NODE_W = $clog2(NODES)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // writes
    input  logic                   i_info_wr_en,
    input  logic      [NODE_W-1:0] i_info_wr_addr,
    input  voq_node_t              i_info_wr_data,
    input  logic                   i_next_wr_en,
    input  logic      [NODE_W-1:0] i_next_wr_addr,
    input  logic      [NODE_W-1:0] i_next_wr_data,
    input  logic                   i_prev_wr_en,
    input  logic      [NODE_W-1:0] i_prev_wr_addr,
    input  logic      [NODE_W-1:0] i_prev_wr_data,
    // port A reads, for crossbar pops
    input  logic                   i_rda_en,
    input  logic      [NODE_W-1:0] i_rda_addr,
    output voq_node_t              o_info_a,
    output logic      [NODE_W-1:0] o_next_a,
    // port B reads, for the walk and the unlink
    input  logic                   i_rdb_en,
    input  logic      [NODE_W-1:0] i_rdb_addr,
    output voq_node_t              o_info_b,
    output logic      [NODE_W-1:0] o_next_b,
    input  logic                   i_prev_rd_en,
    input  logic      [NODE_W-1:0] i_prev_rd_addr,
    output logic      [NODE_W-1:0] o_prev
);

  localparam int NODE_BITS = $bits(voq_node_t);

  typedef logic [NODE_W-1:0] node_t;

  logic                      info_wr_en_r;
  node_t                     info_wr_addr_r;
  voq_node_t                 info_wr_data_r;
  logic                      next_wr_en_r;
  node_t                     next_wr_addr_r;
  node_t                     next_wr_data_r;
  logic                      prev_wr_en_r;
  node_t                     prev_wr_addr_r;
  node_t                     prev_wr_data_r;
  logic      [NODE_BITS-1:0] info_a_word;
  logic      [NODE_BITS-1:0] info_b_word;
  node_t                     next_a_word;
  node_t                     next_b_word;
  node_t                     prev_word;
  logic                      info_a_fwd_r;
  logic                      info_b_fwd_r;
  logic                      next_a_fwd_r;
  logic                      next_b_fwd_r;
  logic                      prev_fwd_r;
  voq_node_t                 info_a_fwd_data_r;
  voq_node_t                 info_b_fwd_data_r;
  node_t                     next_a_fwd_data_r;
  node_t                     next_b_fwd_data_r;
  node_t                     prev_fwd_data_r;

  // Register the writes, so that the decisions of a cycle do not reach the RAM inputs. A read of
  // a node whose write is still in the register takes the registered data, so a read sees every
  // write of the cycles before, as with an unregistered write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_wr_en_r <= 1'b0;
      next_wr_en_r <= 1'b0;
      prev_wr_en_r <= 1'b0;
    end else begin
      info_wr_en_r <= i_info_wr_en;
      next_wr_en_r <= i_next_wr_en;
      prev_wr_en_r <= i_prev_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    info_wr_addr_r <= i_info_wr_addr;
    info_wr_data_r <= i_info_wr_data;
    next_wr_addr_r <= i_next_wr_addr;
    next_wr_data_r <= i_next_wr_data;
    prev_wr_addr_r <= i_prev_wr_addr;
    prev_wr_data_r <= i_prev_wr_data;
  end

  // Forward a registered write to a read of the same node. Like the RAM output, the forward
  // holds while its port does not read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_a_fwd_r <= 1'b0;
      info_b_fwd_r <= 1'b0;
      next_a_fwd_r <= 1'b0;
      next_b_fwd_r <= 1'b0;
      prev_fwd_r   <= 1'b0;
    end else begin
      if (i_rda_en) begin
        info_a_fwd_r <= info_wr_en_r && (i_rda_addr == info_wr_addr_r);
        next_a_fwd_r <= next_wr_en_r && (i_rda_addr == next_wr_addr_r);
      end
      if (i_rdb_en) begin
        info_b_fwd_r <= info_wr_en_r && (i_rdb_addr == info_wr_addr_r);
        next_b_fwd_r <= next_wr_en_r && (i_rdb_addr == next_wr_addr_r);
      end
      if (i_prev_rd_en) begin
        prev_fwd_r <= prev_wr_en_r && (i_prev_rd_addr == prev_wr_addr_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rda_en) begin
      info_a_fwd_data_r <= info_wr_data_r;
      next_a_fwd_data_r <= next_wr_data_r;
    end
    if (i_rdb_en) begin
      info_b_fwd_data_r <= info_wr_data_r;
      next_b_fwd_data_r <= next_wr_data_r;
    end
    if (i_prev_rd_en) begin
      prev_fwd_data_r <= prev_wr_data_r;
    end
  end

  assign o_info_a = info_a_fwd_r ? info_a_fwd_data_r : voq_node_t'(info_a_word);
  assign o_info_b = info_b_fwd_r ? info_b_fwd_data_r : voq_node_t'(info_b_word);
  assign o_next_a = next_a_fwd_r ? next_a_fwd_data_r : next_a_word;
  assign o_next_b = next_b_fwd_r ? next_b_fwd_data_r : next_b_word;
  assign o_prev   = prev_fwd_r ? prev_fwd_data_r : prev_word;

  // Node information, one copy per read port
  kus_voq_node_ram #(
      .NODES(NODES),
      .WIDTH(NODE_BITS)
  ) u_info_a (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (info_wr_en_r),
      .i_wr_addr(info_wr_addr_r),
      .i_wr_data(info_wr_data_r),
      .i_rd_en  (i_rda_en),
      .i_rd_addr(i_rda_addr),
      .o_rd_data(info_a_word)
  );

  kus_voq_node_ram #(
      .NODES(NODES),
      .WIDTH(NODE_BITS)
  ) u_info_b (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (info_wr_en_r),
      .i_wr_addr(info_wr_addr_r),
      .i_wr_data(info_wr_data_r),
      .i_rd_en  (i_rdb_en),
      .i_rd_addr(i_rdb_addr),
      .o_rd_data(info_b_word)
  );

  // Next pointers, one copy per read port
  kus_voq_node_ram #(
      .NODES(NODES),
      .WIDTH(NODE_W)
  ) u_next_a (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (next_wr_en_r),
      .i_wr_addr(next_wr_addr_r),
      .i_wr_data(next_wr_data_r),
      .i_rd_en  (i_rda_en),
      .i_rd_addr(i_rda_addr),
      .o_rd_data(next_a_word)
  );

  kus_voq_node_ram #(
      .NODES(NODES),
      .WIDTH(NODE_W)
  ) u_next_b (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (next_wr_en_r),
      .i_wr_addr(next_wr_addr_r),
      .i_wr_data(next_wr_data_r),
      .i_rd_en  (i_rdb_en),
      .i_rd_addr(i_rdb_addr),
      .o_rd_data(next_b_word)
  );

  // Previous pointers
  kus_voq_node_ram #(
      .NODES(NODES),
      .WIDTH(NODE_W)
  ) u_prev (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (prev_wr_en_r),
      .i_wr_addr(prev_wr_addr_r),
      .i_wr_data(prev_wr_data_r),
      .i_rd_en  (i_prev_rd_en),
      .i_rd_addr(i_prev_rd_addr),
      .o_rd_data(prev_word)
  );

  // Assertions
  a_reads_one_cycle_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_rda_en, i_rdb_en, i_prev_rd_en, i_info_wr_en, i_next_wr_en, i_prev_wr_en}
  ));

  a_prev_read_with_port_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prev_rd_en |-> i_rdb_en);

endmodule
