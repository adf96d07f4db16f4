// Banked node RAM

module kus_voq_node_ram #(
    parameter  int NODES          = 752,
    parameter  int WIDTH          = 67,
    // Nodes per bank, the depth of the platform's register file macro
    parameter  int BANK_NODES     = 128,
    // A RAM of one bank and up to this many bits stays one register array, as in the RAM wrapper
    parameter  int ARRAY_MAX_BITS = 4096,
    localparam int NODE_W         = $clog2(NODES)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_wr_en,
    input  logic [NODE_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [NODE_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // A RAM deeper than one bank is built from macro banks whatever its width, so that the narrow
  // pointer RAMs of a reduced build are read through macros as in the full build
  localparam bit SPLIT = NODES > BANK_NODES;
  localparam int BANKS = SPLIT ? (NODES + BANK_NODES - 1) / BANK_NODES : 1;
  localparam int WORD_W = SPLIT ? $clog2(BANK_NODES) : NODE_W;
  localparam int BANK_W = SPLIT ? $clog2(BANKS) : 1;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [BANK_W-1:0] bank_t;

  bank_t                            wr_bank;
  bank_t                            rd_bank;
  word_t                            wr_word;
  word_t                            rd_word;
  bank_t                            rd_bank_r;
  logic  [2**BANK_W-1:0][WIDTH-1:0] bank_data;

  // Split the node number into bank and word
  if (BANKS > 1) begin : g_banks
    assign wr_bank = i_wr_addr[NODE_W-1:WORD_W];
    assign rd_bank = i_rd_addr[NODE_W-1:WORD_W];
  end else begin : g_one_bank
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  assign wr_word = i_wr_addr[WORD_W-1:0];
  assign rd_word = i_rd_addr[WORD_W-1:0];

  // Remember the bank of the last read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bank_r <= '0;
    end else if (i_rd_en) begin
      rd_bank_r <= rd_bank;
    end
  end

  // One wrapper per bank
  // The read word is gated with the bank's read enable, so that every bank has an address net of
  // its own. Synthesis leaves a net that reaches the pins of several macros unbuffered, and one
  // shared net for all banks took 640 ps at the slow corner.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int DEPTH = !SPLIT ? NODES :
        ((b + 1) * BANK_NODES <= NODES) ? BANK_NODES : NODES - b * BANK_NODES;
    localparam int DEPTH_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic  bank_wr_en;
    logic  bank_rd_en;
    word_t bank_rd_word;

    assign bank_wr_en   = i_wr_en && (wr_bank == bank_t'(b));
    assign bank_rd_en   = i_rd_en && (rd_bank == bank_t'(b));
    assign bank_rd_word = rd_word & {WORD_W{bank_rd_en}};

    kus_ram_1r1w #(
        .DEPTH         (DEPTH),
        .WIDTH         (WIDTH),
        .MACRO_MIN_BITS(SPLIT ? 0 : ARRAY_MAX_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (bank_wr_en),
        .i_wr_addr(DEPTH_W'(wr_word)),
        .i_wr_data(i_wr_data),
        .i_rd_en  (bank_rd_en),
        .i_rd_addr(DEPTH_W'(bank_rd_word)),
        .o_rd_data(bank_data[b])
    );
  end

  for (genvar b = BANKS; b < 2 ** BANK_W; b++) begin : g_no_bank
    assign bank_data[b] = '0;
  end

  assign o_rd_data = bank_data[rd_bank_r];

  // Assertions
  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (int'(i_rd_addr) < NODES));

  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (int'(i_wr_addr) < NODES));

endmodule
