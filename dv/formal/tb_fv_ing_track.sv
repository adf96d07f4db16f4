// Tracker release harness testbench

module tb_fv_ing_track;
  import kus_pkg::*;
  import kus_ing_pkg::*;

  localparam int CYCLES = 40000;
  localparam int HIDS = 8;
  localparam int CELLS = 2;

  logic clk = 1'b0;
  logic alloc;
  logic [2:0] alloc_hid;
  logic alloc_multi;
  logic [1:0] alloc_cells;
  logic [1:0] alloc_bank;
  logic [1:0] alloc_slot;
  logic [3:0] done;
  tc_t [3:0] done_tc;
  logic [3:0] done_idx;
  logic [3:0][5:0] done_number;
  logic end_valid;
  tc_t end_tc;
  logic end_null;
  logic rel;
  logic [2:0] rel_hid;
  int seed;
  int releases = 0;
  int early = 0;
  int held = 0;

  fv_ing_track #(
      .HIDS (HIDS),
      .CELLS(CELLS)
  ) u_dut (
      .i_clk        (clk),
      .i_alloc      (alloc),
      .i_alloc_hid  (alloc_hid),
      .i_alloc_multi(alloc_multi),
      .i_alloc_cells(alloc_cells),
      .i_alloc_bank (alloc_bank),
      .i_alloc_slot (alloc_slot),
      .i_done       (done),
      .i_done_tc    (done_tc),
      .i_done_idx   (done_idx),
      .i_done_number(done_number),
      .i_end        (end_valid),
      .i_end_tc     (end_tc),
      .i_end_null   (end_null),
      .i_rel        (rel),
      .i_rel_hid    (rel_hid)
  );

  always #5 clk = !clk;

  // Count releases that went ahead, requests made before the TLP was complete and held releases
  always @(posedge clk) begin
    if (u_dut.rst_n_r) begin
      if (u_dut.go) releases++;
      if (u_dut.rel_ok && !u_dut.complete_r[rel_hid]) early++;
      if (u_dut.rel_cancel) held++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    alloc = 1'b0;
    alloc_hid = '0;
    alloc_multi = 1'b0;
    alloc_cells = '0;
    alloc_bank = '0;
    alloc_slot = '0;
    done = '0;
    done_tc = '0;
    done_idx = '0;
    done_number = '0;
    end_valid = 1'b0;
    end_tc = '0;
    end_null = 1'b0;
    rel = 1'b0;
    rel_hid = '0;
    $display("tb_fv_ing_track: seed %0d, %0d cycles", seed, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int start;
      @(negedge clk);

      // Start a TLP on a free header entry
      alloc = $urandom_range(2) == 0;
      alloc_hid = 3'($urandom_range(HIDS - 1));
      alloc_multi = $urandom_range(1) == 1;
      alloc_cells = 2'($urandom_range(CELLS));
      alloc_bank = 2'($urandom_range(3));
      alloc_slot = 2'($urandom_range(3));

      // Write a missing cell in each bank, some cycles none
      for (int b = 0; b < 4; b++) begin
        done[b] = 1'b0;
        start   = $urandom_range(TC_ENTRIES - 1);
        if ($urandom_range(3) != 0) begin
          for (int n = 0; n < TC_ENTRIES && !done[b]; n++) begin
            int t;
            t = (start + n) % TC_ENTRIES;
            for (int k = 0; k < CELLS && !done[b]; k++) begin
              if (u_dut.live_r[t] && 2'(k) < u_dut.total_r[t] && !u_dut.mask_r[t][k] &&
                  u_dut.bank_of_r[t] + 2'(k) == 2'(b)) begin
                done[b] = 1'b1;
                done_tc[b] = tc_t'(t);
                done_idx[b] = 1'(k);
                done_number[b] = 6'($urandom_range(63));
              end
            end
          end
        end
      end

      // End a TLP that spans beats
      end_valid = 1'b0;
      start = $urandom_range(TC_ENTRIES - 1);
      if ($urandom_range(2) == 0) begin
        for (int n = 0; n < TC_ENTRIES && !end_valid; n++) begin
          int t;
          t = (start + n) % TC_ENTRIES;
          if (u_dut.live_r[t] && u_dut.multi_r[t] && !u_dut.ended_r[t]) begin
            end_valid = 1'b1;
            end_tc = tc_t'(t);
            end_null = $urandom_range(3) == 0;
          end
        end
      end

      // Release an entry, often before its TLP is complete, and leave gaps for held releases
      rel   = 1'b0;
      start = $urandom_range(HIDS - 1);
      if ($urandom_range(2) != 0) begin
        for (int n = 0; n < HIDS && !rel; n++) begin
          int h;
          h = (start + n) % HIDS;
          if (u_dut.owned_r[h] && !u_dut.asked_r[h]) begin
            rel = 1'b1;
            rel_hid = 3'(h);
          end
        end
      end

      if (cycle % 10000 == 9999) begin
        $display("tb_fv_ing_track: %0d cycles, %0d releases, %0d asked early, %0d held", cycle + 1,
                 releases, early, held);
      end
    end
    @(negedge clk);
    if (releases < CYCLES / 8 || held < 100) begin
      $display("TEST FAILED: %0d releases and %0d held releases are too few", releases, held);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
