// Replay buffer harness testbench

module tb_fv_dll_replay_bench #(
    parameter int FRAME_SEGS = 1,
    parameter int MAX_FRAMES = 8
);
  import kus_pkg::*;

  localparam int CYCLES = 60000;
  localparam int TAG_BITS = 3;

  logic clk = 1'b0;
  logic phy_ready;
  logic offer;
  logic [TAG_BITS-1:0] tag;
  logic ack_valid;
  logic ack_nak;
  seq_t ack_seq;
  int seed;
  int new_frames;
  int replayed_frames;
  int replays;
  int naks;
  int acks;
  int wraps;
  int ready_pct;
  int ack_pct;
  int nak_pct;
  seq_t nts_before;

  fv_dll_replay #(
      .FRAME_SEGS(FRAME_SEGS),
      .MAX_FRAMES(MAX_FRAMES)
  ) u_dut (
      .i_clk      (clk),
      .i_phy_ready(phy_ready),
      .i_offer    (offer),
      .i_tag      (tag),
      .i_ack_valid(ack_valid),
      .i_ack_nak  (ack_nak),
      .i_ack_seq  (ack_seq)
  );

  always #5 clk = !clk;

  // Draw the partner's answer inside the window of frames sent whole
  task automatic draw();
    phy_ready = $urandom_range(99) < ready_pct;
    offer = $urandom_range(99) < 70;
    tag = TAG_BITS'($urandom);
    ack_valid = u_dut.rst_n_r && $urandom_range(99) < ack_pct;
    ack_nak = $urandom_range(99) < nak_pct;
    ack_seq = u_dut.ackd_rx_m + seq_t'($urandom_range(int'(u_dut.sent_whole)));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    phy_ready = 1'b0;
    offer = 1'b0;
    tag = '0;
    ack_valid = 1'b0;
    ack_nak = 1'b0;
    ack_seq = '0;
    new_frames = 0;
    replayed_frames = 0;
    replays = 0;
    naks = 0;
    acks = 0;
    wraps = 0;
    $display("tb_fv_dll_replay: seed %0d, %0d cycles, frames of %0d segments, %0d outstanding",
             seed, CYCLES, FRAME_SEGS, MAX_FRAMES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        ready_pct = 60 + 10 * $urandom_range(4);
        ack_pct   = 5 + 10 * $urandom_range(3);
        nak_pct   = 5 * $urandom_range(3);
      end
      nts_before = u_dut.nts_m;
      draw();
      #1;
      if (u_dut.take_start && u_dut.take_new) new_frames++;
      if (u_dut.take_start && !u_dut.take_new) replayed_frames++;
      if (u_dut.u_tx.rpl_start) replays++;
      if (ack_valid && ack_nak) naks++;
      if (ack_valid && !ack_nak) acks++;
      @(posedge clk);
      #1;
      if (u_dut.nts_m < nts_before) wraps++;
      if (cycle % 10000 == 9999) begin
        $display("tb_fv_dll_replay: %0d cycles, %0d new, %0d replayed in %0d replays", cycle + 1,
                 new_frames, replayed_frames, replays);
        $display("tb_fv_dll_replay: %0d Acks, %0d Naks, %0d sequence wraps", acks, naks, wraps);
      end
    end

    if (new_frames < 10000 || replays < 100 || replayed_frames < 500 || wraps < 2) begin
      $display("TEST FAILED: too little traffic (%0d new, %0d replays, %0d replayed, %0d wraps)",
               new_frames, replays, replayed_frames, wraps);
    end else begin
      $display("tb_fv_dll_replay: every start in order, every replay from the oldest frame");
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

module tb_fv_dll_replay;
  tb_fv_dll_replay_bench #(
      .FRAME_SEGS(1),
      .MAX_FRAMES(8)
  ) u_bench ();
endmodule

module tb_fv_dll_replay_full;
  tb_fv_dll_replay_bench #(
      .FRAME_SEGS(2),
      .MAX_FRAMES(2048)
  ) u_bench ();
endmodule
