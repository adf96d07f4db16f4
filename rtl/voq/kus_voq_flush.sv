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
    input  logic        [    CNT_W-1:0] i_count     [NUM_QUEUES],
    input  logic        [NUM_DESTS-1:0] i_open_busy,
    input  logic        [NUM_DESTS-1:0] i_inflight,
    output logic        [NUM_DESTS-1:0] o_dest_busy,
    input  logic                        i_advance,
    output logic        [NUM_DESTS-1:0] o_flush
);

  localparam int HOLD_W = $clog2(ROUTE_DEPTH + 1);

  localparam logic [NUM_DESTS-1:0] REMOTE_PORTS = ~(NUM_DESTS'(1) << LOCAL_PORT);

  logic [HOLD_W-1:0] hold_r[NUM_DESTS];
  logic [NUM_DESTS-1:0] port_ok;

  // Read the port state from the one register that the crossbar reads too, so that the
  // admission, the walk and the credit purge see a port go down in the same cycle
  always_comb begin
    for (int d = 0; d < NUM_DESTS; d++) begin
      port_ok[d] = i_port_state[d].present && i_port_state[d].dl_up &&
          !i_port_state[d].contained && !i_port_state[d].flush;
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
        end else if (!port_ok[d]) begin
          // Enter flush mode only in a cycle without a start toward the port, so that the walk
          // never meets a head that an admission in flight is about to pop
          if (!i_inflight[d]) o_flush[d] <= 1'b1;
          hold_r[d] <= '0;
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
        (o_flush[d] && port_ok[d] && (hold_r[d] == HOLD_W'(ROUTE_DEPTH)) && !o_dest_busy[d]) |=>
        !o_flush[d]);

    if (d != LOCAL_PORT) begin : g_remote
      a_enter_when_down :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (!port_ok[d] && !i_inflight[d]) |=> o_flush[d]);
    end
  end

  a_local_never_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_flush[LOCAL_PORT]);

endmodule
