// Flush mode per egress port

module kus_voq_flush
  import kus_pkg::*;
#(
    parameter int ROUTE_DEPTH = 32,
    parameter int NUM_QUEUES = 120,
    parameter int CNT_W = 11
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  port_state_t [NUM_DESTS-1:0] i_port_state,
    output logic        [NUM_DESTS-1:0] o_port_ok,
    input  logic        [    CNT_W-1:0] i_count     [NUM_QUEUES],
    input  logic        [NUM_DESTS-1:0] i_open_busy,
    output logic        [NUM_DESTS-1:0] o_dest_busy,
    input  logic                        i_advance,
    output logic        [NUM_DESTS-1:0] o_flush
);

  localparam int HOLD_W = $clog2(ROUTE_DEPTH + 1);

  localparam logic [NUM_DESTS-1:0] REMOTE_PORTS = ~(NUM_DESTS'(1) << LOCAL_PORT);

  logic [HOLD_W-1:0] hold_r[NUM_DESTS];
  port_state_t [NUM_DESTS-1:0] port_state_r;

  // Register the port state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_state_r <= '0;
    end else begin
      port_state_r <= i_port_state;
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DESTS; d++) begin
      o_port_ok[d] = port_state_r[d].present && port_state_r[d].dl_up &&
          !port_state_r[d].contained && !port_state_r[d].flush;
    end
  end

  // Find the ports with queued entries or open transfers
  always_comb begin
    o_dest_busy = i_open_busy;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_count[q] != '0) begin
        o_dest_busy[(q/NUM_CLS)%NUM_DESTS] = 1'b1;
      end
    end
  end

  // Stay in flush mode until the port is up, the route pipeline has moved on and the queues are empty
  always_ff @(posedge i_clk) begin
    // Leave reset in flush mode, since every port state resets to down and the check after the
    // reset edge sees the port down one cycle before this register can follow
    if (!i_rst_n) begin
      o_flush <= REMOTE_PORTS;
      for (int d = 0; d < NUM_DESTS; d++) begin
        hold_r[d] <= '0;
      end
    end else begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (d == LOCAL_PORT) begin
          o_flush[d] <= 1'b0;
        end else if (!o_port_ok[d]) begin
          o_flush[d] <= 1'b1;
          hold_r[d]  <= '0;
        end else if (o_flush[d]) begin
          if (hold_r[d] != HOLD_W'(ROUTE_DEPTH)) begin
            if (i_advance) hold_r[d] <= hold_r[d] + 1'b1;
          end else if (!o_dest_busy[d]) begin
            o_flush[d] <= 1'b0;
          end
        end
      end
    end
  end

  // Assertions
  for (genvar d = 0; d < NUM_DESTS; d++) begin : g_checks
    a_leave_when_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_flush[d] && o_port_ok[d] && (hold_r[d] == HOLD_W'(ROUTE_DEPTH)) && !o_dest_busy[d]) |=>
        !o_flush[d]);

    if (d != LOCAL_PORT) begin : g_remote
      a_enter_when_down :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_port_ok[d] |=> o_flush[d]);
    end
  end

  a_local_never_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_flush[LOCAL_PORT]);

endmodule
