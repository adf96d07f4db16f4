// Ordering queue harness testbench

module tb_fv_voq_order;
  import kus_pkg::*;
  import kus_xbar_pkg::*;

  localparam int CYCLES = 40000;
  localparam int HDR = 8;
  localparam int TRIES = 20;
  localparam int DRAIN_CYCLES = 500;

  logic clk = 1'b0;
  logic dec_valid;
  logic [$clog2(HDR)-1:0] dec_hid;
  logic dec_dest;
  cls_e dec_cls;
  logic dec_ro;
  logic dec_ido;
  logic dec_id;
  logic start;
  logic start_dest;
  cls_e start_cls;
  logic xfer_end;
  xfer_end_e result;
  int seed;
  int decisions;
  int starts;
  int commits;
  int retries;
  int passes;
  int full_cycles;
  int reuses;
  int dec_pct;
  int start_pct;
  int end_pct;
  int retry_pct;
  int left;

  fv_voq_order u_dut (
      .i_clk       (clk),
      .i_dec_valid (dec_valid),
      .i_dec_hid   (dec_hid),
      .i_dec_dest  (dec_dest),
      .i_dec_cls   (dec_cls),
      .i_dec_ro    (dec_ro),
      .i_dec_ido   (dec_ido),
      .i_dec_id    (dec_id),
      .i_start     (start),
      .i_start_dest(start_dest),
      .i_start_cls (start_cls),
      .i_end       (xfer_end),
      .i_result    (result)
  );

  always #5 clk = !clk;

  // Pick a free header entry for the decision, or offer none
  task automatic draw_decision();
    dec_valid = 1'b0;
    dec_hid = '0;
    dec_dest = 1'($urandom_range(1));
    dec_cls = cls_e'($urandom_range(2));
    dec_ro = $urandom_range(3) == 0;
    dec_ido = $urandom_range(3) == 0;
    dec_id = 1'($urandom_range(1));
    if (u_dut.rst_n_r && $urandom_range(99) < dec_pct) begin
      for (int attempt = 0; attempt < TRIES && !dec_valid; attempt++) begin
        dec_hid = 3'($urandom_range(HDR - 1));
        dec_valid = u_dut.state_r[dec_hid] == u_dut.ENTRY_FREE &&
            !u_dut.dest_flush[(dec_dest ? port_t'(0) : port_t'(LOCAL_PORT))];
      end
    end
  endtask

  // End the oldest open transfer, then start a presented head unless a retry ends them all
  task automatic draw_transfer();
    xfer_end = u_dut.rst_n_r && u_dut.open_count_r != '0 && $urandom_range(99) < end_pct;
    result = ($urandom_range(99) < retry_pct) ?
        XFER_RETRY : ($urandom_range(9) == 0) ? XFER_DROP : XFER_COMMIT;
    start = 1'b0;
    start_dest = 1'($urandom_range(1));
    start_cls = cls_e'($urandom_range(2));
    if (u_dut.rst_n_r && !(xfer_end && result == XFER_RETRY) &&
        u_dut.open_count_r < 4'(XFER_OPEN_MAX) && $urandom_range(
            99
        ) < start_pct) begin
      for (int attempt = 0; attempt < TRIES && !start; attempt++) begin
        start_dest = 1'($urandom_range(1));
        start_cls = cls_e'($urandom_range(2));
        start = u_dut.start_ok[0][(start_dest?port_t'(0) : port_t'(LOCAL_PORT))][start_cls];
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    dec_valid = 1'b0;
    dec_hid = '0;
    dec_dest = 1'b0;
    dec_cls = CLS_P;
    dec_ro = 1'b0;
    dec_ido = 1'b0;
    dec_id = 1'b0;
    start = 1'b0;
    start_dest = 1'b0;
    start_cls = CLS_P;
    xfer_end = 1'b0;
    result = XFER_COMMIT;
    dec_pct = 50;
    start_pct = 50;
    end_pct = 50;
    retry_pct = 5;
    decisions = 0;
    starts = 0;
    commits = 0;
    retries = 0;
    passes = 0;
    full_cycles = 0;
    reuses = 0;
    $display("tb_fv_voq_order: seed %0d, %0d cycles", seed, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        dec_pct   = 20 + 20 * $urandom_range(3);
        start_pct = 10 + 20 * $urandom_range(4);
        end_pct   = 20 + 20 * $urandom_range(3);
        retry_pct = 2 * $urandom_range(5);
      end
      draw_decision();
      draw_transfer();
      #1;
      if (dec_valid && u_dut.dec_ready) decisions++;
      if (start) starts++;
      if (xfer_end && result != XFER_RETRY) commits++;
      if (xfer_end && result == XFER_RETRY) retries++;
      if (int'(u_dut.queued_count) == HDR) full_cycles++;
      if (u_dut.dec_take && int'(u_dut.held_count) == HDR - 1 && decisions > HDR) reuses++;

      // Count the starts that leave an older posted entry of their path behind
      if (start && u_dut.cls_r[u_dut.start_id] != CLS_P) begin
        for (int entry = 0; entry < HDR; entry++) begin
          if ((u_dut.state_r[entry] == u_dut.ENTRY_QUEUED ||
               u_dut.state_r[entry] == u_dut.ENTRY_OPEN) && u_dut.cls_r[entry] == CLS_P &&
              u_dut.dest_r[entry] == u_dut.dest_r[u_dut.start_id] &&
              u_dut.older[entry]) begin
            passes++;
            break;
          end
        end
      end
      if (cycle % 10000 == 9999) begin
        $display("tb_fv_voq_order: %0d cycles, %0d decisions, %0d starts, %0d ends", cycle + 1,
                 decisions, starts, commits);
        $display("tb_fv_voq_order: %0d retries, %0d allowed passes of posted entries", retries,
                 passes);
        $display("tb_fv_voq_order: %0d cycles with every entry queued, %0d reuses", full_cycles,
                 reuses);
      end
    end

    // Stop new decisions and retries: every header entry must leave and be freed
    $display("tb_fv_voq_order: draining");
    dec_pct   = 0;
    start_pct = 100;
    end_pct   = 100;
    retry_pct = 0;
    for (int cycle = 0; cycle < DRAIN_CYCLES; cycle++) begin
      @(negedge clk);
      draw_decision();
      draw_transfer();
    end
    @(negedge clk);
    left = 0;
    for (int entry = 0; entry < HDR; entry++) begin
      if (u_dut.state_r[entry] != u_dut.ENTRY_FREE) begin
        $display("tb_fv_voq_order: header entry %0d still in state %0d after the drain", entry,
                 u_dut.state_r[entry]);
        left++;
      end
    end

    if (left != 0) begin
      $display("TEST FAILED: %0d header entries were not freed after the drain", left);
    end else if (decisions < 5000 || starts < 5000 || retries < 100 || passes < 100 ||
                 full_cycles < 10 || reuses < 10) begin
      $display("TEST FAILED: too little traffic (%0d decisions, %0d starts, %0d retries, %0d passes, %0d cycles full, %0d reuses)",
               decisions, starts, retries, passes, full_cycles, reuses);
    end else begin
      $display("tb_fv_voq_order: every start in order, every entry freed after the drain");
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
