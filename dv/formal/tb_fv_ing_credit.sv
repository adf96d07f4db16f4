// Credit harness testbench

module tb_fv_ing_credit_bench #(
    parameter bit EXACT = 1'b0
);
  import kus_pkg::*;
  import kus_ing_pkg::*;

  localparam int CYCLES = 40000;
  localparam int TRIES = 40;

  logic clk = 1'b0;
  logic slot_up;
  logic [ING_LANES-1:0] cand;
  cls_e [ING_LANES-1:0] cls;
  logic [ING_LANES-1:0][2:0] dcr;
  logic [ING_LANES-1:0] give_back;
  logic [ING_LANES-1:0] uncount;
  cls_e [ING_LANES-1:0] uncount_cls;
  logic [ING_LANES-1:0][2:0] uncount_dcr;
  logic release_valid;
  cls_e release_cls;
  logic [2:0] release_dcr;
  int seed;
  int accepted;
  int overflows;
  int releases;
  int advertisements;
  int bounces;
  int load_pct;
  int release_pct;
  int flip_per_mille;
  int lost;

  fv_ing_credit #(
      .EXACT(EXACT)
  ) u_dut (
      .i_clk        (clk),
      .i_slot_up    (slot_up),
      .i_cand       (cand),
      .i_cls        (cls),
      .i_dcr        (dcr),
      .i_return     (give_back),
      .i_uncount    (uncount),
      .i_uncount_cls(uncount_cls),
      .i_uncount_dcr(uncount_dcr),
      .i_release    (release_valid),
      .i_release_cls(release_cls),
      .i_release_dcr(release_dcr)
  );

  always #50 clk = !clk;

  // Check the drawn inputs against the harness rules, as the proof assumes them
  function automatic bit legal();
    if (!u_dut.rst_n_r) begin
      return cand == '0 && give_back == '0 && uncount == '0 && !release_valid;
    end
    for (int j = 0; j < ING_LANES; j++) begin
      if (cand[j] && !slot_up) begin
        return 1'b0;
      end
      if (give_back[j] && !(cand[j] && !u_dut.overflow[j])) begin
        return 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int k = 0; k < 2; k++) begin
        if (u_dut.held_nxt[c][k] < 0 || u_dut.counted_nxt[c][k] < 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic draw();
    if ($urandom_range(999) < flip_per_mille) begin
      slot_up = !slot_up;
    end
    for (int j = 0; j < ING_LANES; j++) begin
      cand[j] = slot_up && $urandom_range(99) < load_pct;
      cls[j] = cls_e'($urandom_range(2));
      dcr[j] = 3'($urandom_range(4));
      give_back[j] = $urandom_range(19) == 0;
      uncount[j] = $urandom_range(49) == 0;
      uncount_cls[j] = cls_e'($urandom_range(2));
      uncount_dcr[j] = 3'($urandom_range(4));
    end
    release_valid = $urandom_range(99) < release_pct;
    release_cls = cls_e'($urandom_range(2));
    release_dcr = 3'($urandom_range(4));
  endtask

  task automatic idle();
    cand = '0;
    give_back = '0;
    uncount = '0;
    release_valid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    slot_up = 1'b0;
    idle();
    cls = {ING_LANES{CLS_P}};
    dcr = '0;
    uncount_cls = {ING_LANES{CLS_P}};
    uncount_dcr = '0;
    release_cls = CLS_P;
    release_dcr = '0;
    accepted = 0;
    overflows = 0;
    releases = 0;
    advertisements = 0;
    bounces = 0;
    flip_per_mille = 1;
    $display("tb_fv_ing_credit: seed %0d, exact %0d, %0d cycles", seed, EXACT, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        load_pct = $urandom_range(4) * 20;
        release_pct = $urandom_range(4) * 25;
        flip_per_mille = ($urandom_range(3) == 0) ? 150 : 1;
      end
      if (cycle == 5) begin
        slot_up = 1'b1;
      end

      // Draw until the inputs are legal, idle otherwise
      begin
        logic up_before;
        bit found;
        up_before = slot_up;
        found = 1'b0;
        for (int attempt = 0; attempt < TRIES && !found; attempt++) begin
          slot_up = up_before;
          draw();
          #1;
          found = legal();
        end
        if (!found) begin
          slot_up = up_before;
          idle();
          #1;
        end
        if (slot_up != u_dut.up_r && u_dut.rst_n_r) begin
          bounces++;
        end
      end

      for (int j = 0; j < ING_LANES; j++) begin
        if (cand[j] && !u_dut.overflow[j]) accepted++;
        if (cand[j] && u_dut.overflow[j]) overflows++;
      end
      if (release_valid) releases++;
      if (u_dut.u_credit.adv_r != '0) advertisements++;
      if (cycle % 10000 == 9999) begin
        $display({"tb_fv_ing_credit: %0d cycles, %0d accepted, %0d overflows, %0d releases, ",
                  "%0d advertisements, %0d slot changes"},
                 cycle + 1, accepted, overflows, releases, advertisements, bounces);
      end
    end

    // Let the slot stay up with no traffic: every credit not held must come back to the partner
    $display("tb_fv_ing_credit: idle with the slot up");
    @(negedge clk);
    slot_up = 1'b1;
    idle();
    repeat (40) @(negedge clk);
    lost = 0;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (u_dut.u_credit.ret_r[0][c] != '0
          || u_dut.u_credit.avail_r[0][c].hdr != FC_HDR_W'(u_dut.share[c][0] - u_dut.held_r[c][0])
          || u_dut.u_credit.avail_r[0][c].data
             != FC_DATA_W'(u_dut.share[c][1] - u_dut.held_r[c][1])) begin
        $display("class %0d at idle: %0d/%0d offered, %0d/%0d held, %0d/%0d not yet advertised",
                 c, u_dut.u_credit.avail_r[0][c].hdr, u_dut.u_credit.avail_r[0][c].data,
                 u_dut.held_r[c][0], u_dut.held_r[c][1], u_dut.u_credit.ret_r[0][c].hdr,
                 u_dut.u_credit.ret_r[0][c].data);
        lost++;
      end
    end
    if (lost != 0) begin
      $display("TEST FAILED: credits of %0d classes did not come back at idle", lost);
    end else if (accepted < 1000 || overflows == 0 || releases < 1000 || advertisements == 0
        || bounces < 4) begin
      $display({"TEST FAILED: too little traffic (%0d accepted, %0d overflows, %0d releases, ",
                "%0d advertisements, %0d slot changes)"},
               accepted, overflows, releases, advertisements, bounces);
    end else begin
      $display("tb_fv_ing_credit: every credit not held came back at idle");
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

module tb_fv_ing_credit;
  tb_fv_ing_credit_bench #(.EXACT(1'b0)) u_bench ();
endmodule

module tb_fv_ing_credit_exact;
  tb_fv_ing_credit_bench #(.EXACT(1'b1)) u_bench ();
endmodule
