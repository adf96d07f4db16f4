// Port error status, counters and the out-of-range Ack and Nak log
module kus_csr_port
  import kus_pkg::*;
  import kus_csr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic   [    NUM_PORTS-1:0] i_err_wr,
    input  logic                       i_cnt_clear,
    input  logic                       i_log_wr,
    // Only the error bits and the log's clear bits are written here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [             31:0] i_pwdata,
    input  logic   [             31:0] i_wr_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [    NUM_PORTS-1:0] i_port_hit,
    input  logic   [CSR_PORT_REGS-1:0] i_port_reg,
    output logic   [             31:0] o_rd_data,
    output logic   [             31:0] o_log_data,
    output logic                       o_log_valid,
    output logic   [    NUM_PORTS-1:0] o_port_err,
    input  logic   [ NUM_DS_PORTS-1:0] i_surprise_down,
    input  dl_ev_t [    NUM_PORTS-1:0] i_dl_ev,
    input  tl_ev_t [    NUM_PORTS-1:0] i_tl_ev,
    input  logic   [    NUM_PORTS-1:0] i_rx_overflow
);

  logic [NUM_PORTS-1:0][CSR_ERR_BITS-1:0] err_r;
  logic [NUM_PORTS-1:0][            15:0] replay_count_r;
  logic [NUM_PORTS-1:0][            15:0] oor_count_r;
  logic [NUM_PORTS-1:0][  DLLP_CNT_W-1:0] oor_amount_r;
  logic [NUM_PORTS-1:0][            15:0] nak_sent_r;
  logic [NUM_PORTS-1:0][            15:0] nak_rcvd_r;
  logic [NUM_PORTS-1:0][            15:0] fifo_lost_r;
  logic [         11:0]                   log_seq_r;
  logic                                   log_nak_r;
  logic [          3:0]                   log_port_r;
  logic                                   log_overflow_r;
  logic                                   log_valid_r;
  logic                                   log_clear;

  // Hardware events
  logic [NUM_PORTS-1:0][CSR_ERR_BITS-1:0] err_set;
  logic [NUM_PORTS-1:0]                   oor_event;
  logic                                   oor_any;
  logic                                   oor_many;
  logic [          3:0]                   oor_port;

  // Gather hardware error events
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      err_set[port] = '0;
      err_set[port][0] = i_dl_ev[port].bad_tlp;
      err_set[port][1] = i_dl_ev[port].bad_dllp;
      err_set[port][2] = i_dl_ev[port].replay_rollover;
      err_set[port][3] = i_dl_ev[port].replay_timeout;
      err_set[port][4] = i_tl_ev[port].rx_overflow;
      err_set[port][5] = i_tl_ev[port].malformed;
      err_set[port][6] = i_tl_ev[port].unexpected_cpl;
      err_set[port][7] = i_tl_ev[port].ur;
      err_set[port][8] = (port != 0) && i_tl_ev[port].acs_violation;
      err_set[port][9] = (port != 0) && i_surprise_down[(port==0)?0 : port-1];
      err_set[port][10] = i_dl_ev[port].dl_protocol || i_dl_ev[port].oor_acknak;
      err_set[port][11] = i_dl_ev[port].oor_acknak;
      oor_event[port] = i_dl_ev[port].oor_acknak;
    end
  end

  // Pick the lowest logging port
  always_comb begin
    oor_any  = 1'b0;
    oor_many = 1'b0;
    oor_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (oor_event[port]) begin
        oor_many = oor_any || i_dl_ev[port].oor_count > DLLP_CNT_W'(1);
        oor_any  = 1'b1;
        oor_port = 4'(port);
      end
    end
  end

  // Error status, W1C with hardware set winning
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_err_wr[port]) begin
          err_r[port] <= (err_r[port] &
              ~(i_pwdata[CSR_ERR_BITS-1:0] & i_wr_mask[CSR_ERR_BITS-1:0])) | err_set[port];
        end else begin
          err_r[port] <= err_r[port] | err_set[port];
        end
      end
    end
  end

  // Counters, clear first and then count
  // The increment depends on the register alone, and the clear and the event select late,
  // because both arrive from ports.
  function automatic logic [15:0] count_up(logic [15:0] value, logic clear, logic event_in);
    logic [15:0] counted;
    counted = (value != 16'hFFFF) ? value + 16'd1 : value;
    if (clear) return {15'd0, event_in};
    return event_in ? counted : value;
  endfunction

  function automatic logic [15:0] count_add(logic [15:0] value, logic clear,
                                            logic [DLLP_CNT_W-1:0] amount);
    logic [15:0] summed;
    summed = (value > 16'hFFFF - 16'(amount)) ? 16'hFFFF : value + 16'(amount);
    return clear ? 16'(amount) : summed;
  endfunction

  // Register the out-of-range count ahead of its adder
  // A count that meets the clear in the adder's cycle is counted after the clear, as an event in
  // the cycle of the clear is, so no count is lost.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oor_amount_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        oor_amount_r[port] <= i_dl_ev[port].oor_count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_count_r <= '0;
      oor_count_r <= '0;
      nak_sent_r <= '0;
      nak_rcvd_r <= '0;
      fifo_lost_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        replay_count_r[port] <= count_up(replay_count_r[port], i_cnt_clear, i_dl_ev[port].replay);
        oor_count_r[port] <= count_add(oor_count_r[port], i_cnt_clear, oor_amount_r[port]);
        nak_sent_r[port] <= count_up(nak_sent_r[port], i_cnt_clear, i_dl_ev[port].nak_sent);
        nak_rcvd_r[port] <= count_up(nak_rcvd_r[port], i_cnt_clear, i_dl_ev[port].nak_rcvd);
        fifo_lost_r[port] <= count_up(fifo_lost_r[port], i_cnt_clear, i_rx_overflow[port]);
      end
    end
  end

  // Out-of-range Ack and Nak log
  assign log_clear = i_log_wr && i_wr_mask[31] && i_pwdata[31];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_seq_r <= '0;
      log_nak_r <= 1'b0;
      log_port_r <= '0;
      log_overflow_r <= 1'b0;
      log_valid_r <= 1'b0;
    end else begin
      if (i_log_wr) begin
        if (i_wr_mask[31] && i_pwdata[30]) log_overflow_r <= 1'b0;
        if (log_clear) log_valid_r <= 1'b0;
      end
      if (oor_any && (!log_valid_r || log_clear)) begin
        log_valid_r <= 1'b1;
        log_seq_r   <= i_dl_ev[oor_port].oor_seq;
        log_nak_r   <= i_dl_ev[oor_port].oor_is_nak;
        log_port_r  <= oor_port;
        if (oor_many) log_overflow_r <= 1'b1;
      end else if (oor_any) begin
        log_overflow_r <= 1'b1;
      end
    end
  end

  // Read data of the port blocks, an AND-OR of the selected register
  always_comb begin
    o_rd_data = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [CSR_PORT_REGS-1:0][31:0] port_data;
      port_data[0] = {20'd0, err_r[port]};
      port_data[1] = {oor_count_r[port], replay_count_r[port]};
      port_data[2] = {nak_rcvd_r[port], nak_sent_r[port]};
      port_data[3] = {16'd0, fifo_lost_r[port]};
      for (int r = 0; r < CSR_PORT_REGS; r++) begin
        o_rd_data = o_rd_data | ({32{i_port_hit[port] && i_port_reg[r]}} & port_data[r]);
      end
    end
  end

  assign o_log_data  = {log_valid_r, log_overflow_r, 10'd0, log_port_r, 3'd0, log_nak_r, log_seq_r};
  assign o_log_valid = log_valid_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_port_err[port] = |err_r[port];
    end
  end

  // Assertions
  a_log_valid_on_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oor_any |=> log_valid_r);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    a_fifo_lost_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_cnt_clear |=> fifo_lost_r[port] >= $past(
        fifo_lost_r[port]
    ));
  end

endmodule
