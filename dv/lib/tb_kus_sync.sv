// Synchronizer testbench

module tb_kus_sync_bench #(
    parameter int SALT = 0,
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit USE_RESET = 1'b1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_errors,
    output int   o_checks,
    output int   o_changes,
    output int   o_reset_checks
);

  logic [WIDTH-1:0] async_in;
  logic [WIDTH-1:0] sync_out;
  logic             dut_rst_n;

  // Model of the two stages
  logic [WIDTH-1:0] first_stage;
  logic [WIDTH-1:0] second_stage;
  int               known_edges;
  int               since_reset;
  int               seed;
  int               change_pct;

  assign dut_rst_n = USE_RESET ? i_rst_n : 1'b1;

  kus_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(dut_rst_n),
      .i_async(async_in),
      .o_sync (sync_out)
  );

  function automatic void fail(string what);
    o_errors++;
    if (o_errors <= 10) begin
      $error("sync %0d/%0b: %s", WIDTH, USE_RESET, what);
    end
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed * 7919 + SALT);
    o_errors       = 0;
    o_checks       = 0;
    o_changes      = 0;
    o_reset_checks = 0;
    async_in       = '0;
    first_stage    = '0;
    second_stage   = '0;
    known_edges    = 0;
    since_reset    = 2;
    change_pct     = 50;
    forever begin
      @(posedge i_clk);

      // Check the output once both stages hold known values
      if (known_edges >= 2) begin
        if (sync_out !== second_stage) begin
          fail($sformatf("o_sync %b, expected %b", sync_out, second_stage));
        end
        o_checks++;
        if (since_reset < 2) o_reset_checks++;
      end

      // Step the model by the edge that ended the cycle
      if (!dut_rst_n) begin
        first_stage  = RESET_VALUE;
        second_stage = RESET_VALUE;
        known_edges  = 2;
        since_reset  = 0;
      end else begin
        second_stage = first_stage;
        first_stage  = async_in;
        known_edges++;
        if (since_reset < 2) since_reset++;
      end

      // Drive the next input, with runs of quiet and busy cycles
      if ($urandom_range(199) == 0) change_pct = $urandom_range(4) * 25;
      if ($urandom_range(99) < change_pct) begin
        logic [WIDTH-1:0] next_in;
        next_in = WIDTH'($urandom());
        if (next_in != async_in) o_changes++;
        async_in <= next_in;
      end
    end
  end

endmodule

module tb_kus_sync;

  localparam int CYCLES = 20000;
  localparam int BENCHES = 3;

  logic clk;
  logic rst_n;
  int   seed;
  int   errors       [BENCHES];
  int   checks       [BENCHES];
  int   changes      [BENCHES];
  int   reset_checks [BENCHES];
  int   resets;
  int   total_errors;

  tb_kus_sync_bench #(
      .SALT       (1),
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .USE_RESET  (1'b1)
  ) u_bit (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_errors      (errors[0]),
      .o_checks      (checks[0]),
      .o_changes     (changes[0]),
      .o_reset_checks(reset_checks[0])
  );

  tb_kus_sync_bench #(
      .SALT       (2),
      .WIDTH      (5),
      .RESET_VALUE(5'b10110),
      .USE_RESET  (1'b1)
  ) u_word (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_errors      (errors[1]),
      .o_checks      (checks[1]),
      .o_changes     (changes[1]),
      .o_reset_checks(reset_checks[1])
  );

  // Reset tied high, as the hot-plug controller connects it
  tb_kus_sync_bench #(
      .SALT       (3),
      .WIDTH      (3),
      .RESET_VALUE(3'b111),
      .USE_RESET  (1'b0)
  ) u_free (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_errors      (errors[2]),
      .o_checks      (checks[2]),
      .o_changes     (changes[2]),
      .o_reset_checks(reset_checks[2])
  );

  always #5 clk = !clk;

  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    resets = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_kus_sync: seed %0d, %0d cycles", seed, CYCLES);

    // Reset at the start, twice at fixed cycles and at random, but not in the last cycles
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit random_reset;
      @(posedge clk);
      random_reset = (cycle < CYCLES - 10) && ($urandom_range(999) == 0);
      if ((cycle == CYCLES / 3) || (cycle == 2 * CYCLES / 3) || random_reset) begin
        if (rst_n) resets++;
        rst_n <= 1'b0;
      end else if (!rst_n && ($urandom_range(2) == 0)) begin
        rst_n <= 1'b1;
      end
      if (((cycle + 1) % 5000) == 0) begin
        $display("tb_kus_sync: cycle %0d, checks %0d/%0d/%0d, errors %0d", cycle + 1, checks[0],
                 checks[1], checks[2], errors.sum());
      end
    end

    // Judge the run
    total_errors = errors.sum();
    $display("tb_kus_sync: %0d resets, cycles checked after reset %0d/%0d", resets,
             reset_checks[0], reset_checks[1]);
    for (int i = 0; i < BENCHES; i++) begin
      if ((checks[i] < CYCLES - 10) || (changes[i] < CYCLES / 10)) begin
        $error("bench %0d: %0d checks, %0d input changes", i, checks[i], changes[i]);
        total_errors++;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (reset_checks[i] < 2 * resets) begin
        $error("bench %0d: %0d checks in the two cycles after %0d resets", i, reset_checks[i],
               resets);
        total_errors++;
      end
    end
    if (reset_checks[2] != 0) begin
      $error("bench 2: its tied reset was seen low");
      total_errors++;
    end
    if (total_errors == 0) begin
      $display("TEST PASSED tb_kus_sync");
    end else begin
      $display("TEST FAILED tb_kus_sync: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
