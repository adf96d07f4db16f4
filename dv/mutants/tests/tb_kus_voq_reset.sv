// Queue reset check

`timescale 1ns / 1ps

module tb_kus_voq_reset;
  import kus_pkg::*;
  import kus_xbar_pkg::*;

  localparam int HDR = 64;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 32;

  // Clock, reset and the unit
  logic                            clk;
  logic                            rst_n;
  rt_dec_t                         dec;
  port_state_t     [NUM_DESTS-1:0] port_state;
  logic                            dec_ready;
  logic                            free_valid;
  hid_t                            free_hid;
  logic            [NUM_DESTS-1:0] dest_empty;
  logic            [NUM_DESTS-1:0] dest_flush;
  voq_head_valid_t                 head_valid;
  voq_heads_t                      head;
  int                              errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kus_voq #(
      .NUM_SLOTS  (4),
      .HDR_ENTRIES(HDR),
      .LOCAL      (1'b0)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dec_valid  (1'b0),
      .i_dec        (dec),
      .o_dec_ready  (dec_ready),
      .i_bad_valid  (1'b0),
      .i_bad_hid    ('0),
      .i_port_state (port_state),
      .o_free_valid (free_valid),
      .o_free_hid   (free_hid),
      .o_dest_empty (dest_empty),
      .o_dest_flush (dest_flush),
      .o_head_valid (head_valid),
      .o_head       (head),
      .o_next_valid (),
      .o_next       (),
      .i_xfer_start (1'b0),
      .i_xfer_slot  ('0),
      .i_xfer_dest  ('0),
      .i_xfer_cls   (CLS_P),
      .i_xfer_end   (1'b0),
      .i_xfer_result(xfer_end_e'(0)),
      .i_dest_inflight('0)
  );

  // Check one idle cycle: nothing is queued, so every port reads empty and nothing is freed
  task automatic check_idle(string when);
    if (dest_empty !== '1) begin
      $error("%s: o_dest_empty is %b, expected all ones with nothing queued", when, dest_empty);
      errors++;
    end
    if (free_valid !== 1'b0) begin
      $error("%s: o_free_valid is high with nothing queued", when);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    dec = '0;
    for (int d = 0; d < NUM_DESTS; d++) begin
      port_state[d] = '0;
      port_state[d].present = 1'b1;
      port_state[d].dl_up = 1'b1;
    end

    // Hold reset, then check from the first cycle after it ends
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("reset released, checking %0d idle cycles", IDLE_CYCLES);
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_idle($sformatf("cycle %0d after reset", cycle));
    end

    // Repeat with a second reset in the middle of operation
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("second reset released");
    for (int cycle = 0; cycle < 4; cycle++) begin
      @(negedge clk);
      check_idle($sformatf("cycle %0d after the second reset", cycle));
    end

    if (errors == 0) $display("TEST PASSED tb_kus_voq_reset");
    else $display("TEST FAILED tb_kus_voq_reset: %0d errors", errors);
    $finish;
  end
endmodule
