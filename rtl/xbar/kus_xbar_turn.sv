// Crossbar sink order queues

module kus_xbar_turn
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int NUM_SINKS  = 4,
    parameter int TURN_DEPTH = 4
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // bursts bound in this cycle, one per source at most
    input  logic [NUM_SOURCES-1:0]      i_bind,
    input  logic [NUM_SOURCES-1:0][1:0] i_bind_sink,
    // marker pops of the sources, late in the cycle
    input  logic [  NUM_SINKS-1:0]      i_pop,
    output logic [  NUM_SINKS-1:0]      o_room,
    output logic [  NUM_SINKS-1:0]      o_valid,
    output logic [  NUM_SINKS-1:0][1:0] o_src
);

  localparam int CNT_W = $clog2(TURN_DEPTH + 1);

  logic [  NUM_SINKS-1:0][TURN_DEPTH-1:0][1:0] turn_q_r;
  logic [  NUM_SINKS-1:0][     CNT_W-1:0]      turn_cnt_r;
  logic [  NUM_SINKS-1:0]                      turn_pop_r;
  logic [NUM_SOURCES-1:0]                      bind_r;
  logic [NUM_SOURCES-1:0][           1:0]      bind_sink_r;
  logic [  NUM_SINKS-1:0]                      bind_pending;
  logic [  NUM_SINKS-1:0][TURN_DEPTH-1:0][1:0] turn_q;
  logic [  NUM_SINKS-1:0][     CNT_W-1:0]      turn_cnt;

  // Apply last cycle's marker pop
  always_comb begin
    for (int e = 0; e < NUM_SINKS; e++) begin
      turn_q[e]   = turn_q_r[e];
      turn_cnt[e] = turn_cnt_r[e];
      if (turn_pop_r[e]) begin
        for (int j = 0; j < TURN_DEPTH - 1; j++) begin
          turn_q[e][j] = turn_q_r[e][j+1];
        end
        turn_cnt[e] = turn_cnt_r[e] - 1'b1;
      end
    end
  end

  // Push a cycle after the bind and pop at the burst's marker. The bind and the pop both come
  // late in the cycle, so they are only registered here. The source sends the burst's first beat
  // several cycles after its bind, and the room counts the pending push.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_q_r    <= '0;
      turn_cnt_r  <= '0;
      turn_pop_r  <= '0;
      bind_r      <= '0;
      bind_sink_r <= '0;
    end else begin
      turn_pop_r  <= i_pop;
      bind_r      <= i_bind;
      bind_sink_r <= i_bind_sink;
      for (int e = 0; e < NUM_SINKS; e++) begin
        logic [     CNT_W-1:0]      cnt;
        logic [TURN_DEPTH-1:0][1:0] q;
        q   = turn_q[e];
        cnt = turn_cnt[e];
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (bind_r[s] && (bind_sink_r[s] == 2'(e))) begin
            q[cnt[$clog2(TURN_DEPTH)-1:0]] = 2'(s);
            cnt = cnt + 1'b1;
          end
        end
        turn_q_r[e]   <= q;
        turn_cnt_r[e] <= cnt;
      end
    end
  end

  always_comb begin
    bind_pending = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (bind_r[s]) bind_pending[bind_sink_r[s]] = 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_SINKS; e++) begin
      o_room[e]  = (turn_cnt[e] + CNT_W'(bind_pending[e])) < CNT_W'(TURN_DEPTH);
      o_valid[e] = (turn_cnt[e] != '0);
      o_src[e]   = turn_q[e][0];
    end
  end

  // Assertions
  for (genvar e = 0; e < NUM_SINKS; e++) begin : g_sink_checks
    a_turn_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_cnt[e] <= CNT_W'(TURN_DEPTH));

    a_one_bind_per_sink :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          i_bind[3] && (i_bind_sink[3] == 2'(e)),
          i_bind[2] && (i_bind_sink[2] == 2'(e)),
          i_bind[1] && (i_bind_sink[1] == 2'(e)),
          i_bind[0] && (i_bind_sink[0] == 2'(e))
        }
    ));

    a_turn_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[e] |-> o_valid[e]);
  end

endmodule
