// Port state reset check

`timescale 1ns / 1ps

module tb_kus_hpc_reset;
  import kus_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 32;

  // Clock, reset and the unit
  logic                                  clk;
  logic                                  rst_n;
  logic        [NUM_DS_PORTS-1:0]        pwr_en;
  logic        [NUM_DS_PORTS-1:0][1:0]   attn_ind;
  logic        [NUM_DS_PORTS-1:0][1:0]   pwr_ind;
  logic        [NUM_DS_PORTS-1:0]        perst_n;
  slot_ctl_t   [NUM_DS_PORTS-1:0]        slot_ctl;
  slot_sts_t   [NUM_DS_PORTS-1:0]        slot_sts;
  link_ctl_t   [   NUM_PORTS-1:0]        link_ctl;
  dl_ev_t      [   NUM_PORTS-1:0]        dl_ev;
  tl_ev_t      [   NUM_PORTS-1:0]        tl_ev;
  logic        [NUM_DS_PORTS-1:0]        surprise_down;
  logic        [NUM_DS_PORTS-1:0]        contained;
  logic        [NUM_DS_PORTS-1:0][1:0]   dpc_reason;
  logic        [   NUM_PORTS-1:0]        link_disable;
  logic        [   NUM_PORTS-1:0]        pl_hot_reset;
  port_state_t [   NUM_DESTS-1:0]        port_state;
  logic                                  switch_rst_n;
  int                                    errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kus_hpc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hp_present     ('0),
      .i_hp_attn_btn    ('0),
      .i_hp_pwr_fault   ('0),
      .o_hp_pwr_en      (pwr_en),
      .o_hp_attn_ind    (attn_ind),
      .o_hp_pwr_ind     (pwr_ind),
      .o_hp_perst_n     (perst_n),
      .i_slot_ctl       (slot_ctl),
      .o_slot_sts       (slot_sts),
      .i_link_ctl       (link_ctl),
      .i_sec_bus_reset  ('0),
      .i_present        ('0),
      .i_dl_up          ('0),
      .i_l1_block       ('0),
      .i_up_hot_reset   (1'b0),
      .i_stack_busy     ('0),
      .i_stack_rst_n    ('1),
      .i_dl_ev          (dl_ev),
      .i_tl_ev          (tl_ev),
      .i_dpc_trigger    ('0),
      .i_dpc_release    ('0),
      .i_dpc_presence_en('0),
      .i_dpc_uncor_en   ('0),
      .o_surprise_down  (surprise_down),
      .o_contained      (contained),
      .o_dpc_reason     (dpc_reason),
      .o_link_disable   (link_disable),
      .o_pl_hot_reset   (pl_hot_reset),
      .o_port_state     (port_state),
      .o_switch_rst_n   (switch_rst_n)
  );

  // Check one cycle with every link down: no port other than the local one reads DL up
  task automatic check_links_down(string when);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_state[p].dl_up !== 1'b0) begin
        $error("%s: port %0d reads DL up while its link is down", when, p);
        errors++;
      end
    end
  endtask

  initial begin
    errors = 0;
    slot_ctl = '0;
    link_ctl = '0;
    dl_ev = '0;
    tl_ev = '0;

    // Hold reset, then check from the first cycle after it ends
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("reset released, checking %0d cycles with every link down", IDLE_CYCLES);
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_links_down($sformatf("cycle %0d after reset", cycle));
    end

    if (errors == 0) $display("TEST PASSED tb_kus_hpc_reset");
    else $display("TEST FAILED tb_kus_hpc_reset: %0d errors", errors);
    $finish;
  end
endmodule
