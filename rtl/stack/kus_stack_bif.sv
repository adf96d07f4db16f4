// Re-bifurcation sequencer and stack resets

module kus_stack_bif
  import kus_pkg::*;
#(
    parameter int STACK = 1,
    parameter int DRAIN_LIMIT_W = 16,
    parameter int DRAIN_UNIT_W = 10
) (
    input  logic                               i_clk,
    input  logic                               i_chip_rst_n,
    input  logic                               i_rst_n,
    input  bif_e                               i_bif_mode,
    input  logic                               i_bif_apply,
    input  dl_state_e [  STACK_SLOTS-1:0]      i_dl_state,
    input  logic      [  STACK_SLOTS-1:0]      i_port_drained,
    input  logic                               i_ing_empty,
    input  logic                               i_xbar_idle,
    input  logic                               i_eg_idle,
    input  logic      [DRAIN_LIMIT_W-1:0]      i_drain_limit,
    output bif_e                               o_mode,
    output logic                               o_busy,
    output logic                               o_timeout,
    output logic                               o_link_disable,
    output logic                               o_link_down,
    output logic                               o_stack_rst_n,
    output logic                               o_phy_rst_n,
    output logic      [  STACK_SLOTS-1:0]      o_slot_rst_n,
    output logic      [  STACK_SLOTS-1:0]      o_present,
    output logic      [  STACK_SLOTS-1:0][2:0] o_lanes
);

  // Quiet time before reset, reset time and settle time after reset, in cycles
  localparam int QUIET_CYCLES = 8;
  localparam int RESET_CYCLES = 16;
  localparam int SETTLE_CYCLES = 8;
  localparam int CNT_W = 5;

  typedef enum logic [1:0] {
    S_IDLE = 2'd0,
    S_QUIESCE = 2'd1,
    S_RESET = 2'd2,
    S_SETTLE = 2'd3
  } bif_state_e;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [DRAIN_UNIT_W-1:0] unit_cnt_t;
  typedef logic [DRAIN_LIMIT_W-1:0] drain_cnt_t;

  bif_state_e                   state_r;
  bif_state_e                   state_nxt;
  cnt_t                         cnt_r;
  cnt_t                         cnt_nxt;
  bif_e                         mode_r;
  bif_e                         mode_nxt;
  bif_e                         target_r;
  logic                         quiet;
  logic                         quiet_r;
  logic                         busy_r;
  logic                         disable_r;
  logic                         stack_rst_n_r;
  logic                         phy_rst_n_r;
  logic       [STACK_SLOTS-1:0] slot_rst_n_r;
  bif_e                         switch_mode;

  // Drain timer
  unit_cnt_t                    unit_cnt_r;
  logic                         unit_tick_r;
  drain_cnt_t                   drain_cnt_r;
  logic                         expired_r;
  logic                         forced_r;
  logic                         timeout_r;

  // Slots with a port in a mode
  function automatic logic [STACK_SLOTS-1:0] present_of(bif_e mode);
    if (STACK == 0) return 4'b0001;
    case (mode)
      BIF_X8:  return 4'b0101;
      BIF_X4:  return 4'b1111;
      default: return 4'b0001;
    endcase
  endfunction

  // Active segments of each slot in a mode
  function automatic logic [STACK_SLOTS-1:0][2:0] lanes_of(bif_e mode);
    logic [STACK_SLOTS-1:0][2:0] lanes;
    lanes = {3'd1, 3'd1, 3'd1, 3'd1};
    if ((STACK == 0) || (mode == BIF_X16)) begin
      lanes[0] = 3'd4;
    end else if (mode == BIF_X8) begin
      lanes[0] = 3'd2;
      lanes[2] = 3'd2;
    end
    return lanes;
  endfunction

  // Mode taken in a switch reset
  assign switch_mode = (STACK == 0) ? BIF_X16 : i_bif_mode;

  // Sample the stack's quiet conditions
  // Once the drain timer has expired the links are taken down, and only the crossbar and the
  // egress drain are waited for. A crossbar transfer that touches the stack ends within one TLP,
  // and the drain answers every request left in the egress FIFOs with UR, while queues and the
  // ingress buffer can wait on a stalled port elsewhere for as long as that port stalls.
  always_comb begin
    quiet = (&i_port_drained) && i_ing_empty && i_xbar_idle && i_eg_idle;
    for (int k = 0; k < STACK_SLOTS; k++) begin
      if (i_dl_state[k] != DL_INACTIVE) begin
        quiet = 1'b0;
      end
    end
    if (forced_r) begin
      quiet = i_xbar_idle && i_eg_idle;
    end
  end

  // Count the drain time in units of 2**DRAIN_UNIT_W cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_cnt_r  <= '0;
      unit_tick_r <= 1'b0;
      drain_cnt_r <= '0;
      expired_r   <= 1'b0;
      forced_r    <= 1'b0;
      timeout_r   <= 1'b0;
    end else begin
      if (state_r == S_QUIESCE) begin
        unit_cnt_r  <= unit_cnt_r + 1'b1;
        unit_tick_r <= (unit_cnt_r == '1);
        if (unit_tick_r && (drain_cnt_r != '1)) begin
          drain_cnt_r <= drain_cnt_r + 1'b1;
        end
        expired_r <= (drain_cnt_r >= i_drain_limit);
        if (expired_r && !forced_r) begin
          forced_r  <= 1'b1;
          timeout_r <= 1'b1;
        end
      end else begin
        unit_cnt_r  <= '0;
        unit_tick_r <= 1'b0;
        drain_cnt_r <= '0;
        expired_r   <= 1'b0;
        forced_r    <= 1'b0;
      end
      if ((state_r == S_IDLE) && (state_nxt == S_QUIESCE)) begin
        timeout_r <= 1'b0;
      end
    end
  end

  // Step the sequence
  always_comb begin
    state_nxt = state_r;
    cnt_nxt   = cnt_r;
    mode_nxt  = mode_r;
    case (state_r)
      S_QUIESCE: begin
        if (!quiet_r) begin
          cnt_nxt = '0;
        end else if (cnt_r == cnt_t'(QUIET_CYCLES - 1)) begin
          state_nxt = S_RESET;
          cnt_nxt   = '0;
          mode_nxt  = target_r;
        end else begin
          cnt_nxt = cnt_r + 1'b1;
        end
      end
      S_RESET: begin
        if (cnt_r == cnt_t'(RESET_CYCLES - 1)) begin
          state_nxt = S_SETTLE;
          cnt_nxt   = '0;
        end else begin
          cnt_nxt = cnt_r + 1'b1;
        end
      end
      S_SETTLE: begin
        if (cnt_r == cnt_t'(SETTLE_CYCLES - 1)) begin
          state_nxt = S_IDLE;
          cnt_nxt   = '0;
        end else begin
          cnt_nxt = cnt_r + 1'b1;
        end
      end
      default: begin
        if ((STACK != 0) && i_bif_apply) begin
          state_nxt = S_QUIESCE;
          cnt_nxt   = '0;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= S_IDLE;
      cnt_r         <= '0;
      target_r      <= BIF_X16;
      quiet_r       <= 1'b0;
      busy_r        <= 1'b0;
      disable_r     <= 1'b0;
      stack_rst_n_r <= 1'b0;
      slot_rst_n_r  <= '0;
    end else begin
      state_r       <= state_nxt;
      cnt_r         <= cnt_nxt;
      quiet_r       <= quiet && (state_r == S_QUIESCE);
      busy_r        <= (state_nxt != S_IDLE);
      disable_r     <= (state_nxt != S_IDLE);
      stack_rst_n_r <= (state_nxt != S_RESET);
      slot_rst_n_r  <= (state_nxt != S_RESET) ? present_of(mode_nxt) : '0;
      if ((state_r == S_IDLE) && (state_nxt == S_QUIESCE)) begin
        target_r <= i_bif_mode;
      end
    end
  end

  // Keep the PHY out of reset through a switch reset
  // The ports send hot reset on their links while the switch reset lasts, which a PHY in reset
  // cannot do. The PHY is reset only when the mode changes, so a switch reset that takes a new
  // mode, or that cuts short a sequence with the PHY already in reset, holds it until the end.
  always_ff @(posedge i_clk) begin
    if (!i_chip_rst_n) begin
      phy_rst_n_r <= 1'b0;
    end else if (!i_rst_n) begin
      phy_rst_n_r <= phy_rst_n_r && (mode_r == switch_mode);
    end else begin
      phy_rst_n_r <= (state_nxt != S_RESET);
    end
  end

  // Keep the accepted mode through a switch reset
  // Only the global reset returns the stack to x16. A switch reset takes the mode that the
  // register block accepted, which also finishes a sequence that the reset cut short while the
  // whole stack and its PHY are held in reset.
  always_ff @(posedge i_clk) begin
    if (!i_chip_rst_n) begin
      mode_r <= BIF_X16;
    end else if (!i_rst_n) begin
      mode_r <= switch_mode;
    end else begin
      mode_r <= mode_nxt;
    end
  end

  assign o_mode         = mode_r;
  assign o_busy         = busy_r;
  assign o_timeout      = timeout_r;
  assign o_link_disable = disable_r;
  assign o_link_down    = forced_r;
  // Assert the stack resets with the global reset in its first cycle
  // The registered resets start from random values, so the global reset is
  // added back in to hold the stack's logic from the first clock edge.
  assign o_stack_rst_n  = i_rst_n && stack_rst_n_r;
  assign o_phy_rst_n    = i_chip_rst_n && phy_rst_n_r;
  assign o_slot_rst_n   = {STACK_SLOTS{i_rst_n}} & slot_rst_n_r;
  assign o_present      = present_of(mode_r);
  assign o_lanes        = lanes_of(mode_r);

  // Assertions
  a_mode_changes_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mode_r != $past(
      mode_r
  )) |-> !stack_rst_n_r);

  a_reset_only_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_QUIESCE) && (state_nxt == S_RESET) |-> quiet_r);

  a_forced_only_after_expiry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      forced_r
  ) |-> $past(
      expired_r
  ) && $past(
      state_r == S_QUIESCE
  ));

  a_link_down_in_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_link_down |-> (state_r == S_QUIESCE) || (state_r == S_RESET));

  a_timeout_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forced_r |-> timeout_r);

  a_busy_covers_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_RESET) |-> o_busy && !o_stack_rst_n && !o_phy_rst_n);

  a_phy_reset_in_stack_reset :
  assert property (@(posedge i_clk) !o_phy_rst_n |-> !o_stack_rst_n);

  a_mode_changes_with_phy_reset :
  assert property (@(posedge i_clk) disable iff (!i_chip_rst_n) (mode_r != $past(
      mode_r
  )) |-> !phy_rst_n_r);

  a_phy_kept_in_switch_reset :
  assert property (@(posedge i_clk) disable iff (!i_chip_rst_n)
      !i_rst_n && phy_rst_n_r && (mode_r == switch_mode) |=> phy_rst_n_r);

  a_links_disabled_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> o_link_disable);

  if (STACK == 0) begin : g_stack0
    a_stack0_fixed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r == BIF_X16);
  end

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mode_r == BIF_X16) || (mode_r == BIF_X8) || (mode_r == BIF_X4));

endmodule
