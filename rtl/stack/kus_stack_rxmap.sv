// PHY lane map of a stack

module kus_stack_rxmap
  import kus_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  bif_e                            i_mode,
    input  logic     [STACK_SLOTS-1:0]      i_present,
    input  logic     [STACK_SLOTS-1:0][2:0] i_lanes,
    // receive
    input  rx_beat_t                        i_phy_rx_beat,
    output rx_beat_t [STACK_SLOTS-1:0]      o_slot_rx,
    input  beat_t    [STACK_SLOTS-1:0]      i_slot_tlp,
    output beat_t                           o_ing_beat,
    // transmit
    input  beat_t    [STACK_SLOTS-1:0]      i_slot_tx,
    output beat_t                           o_phy_tx_beat
);

  localparam int SLOT_W = 2;

  typedef logic [SLOT_W-1:0] slot_idx_t;

  rx_beat_t                  rx_beat_r;
  slot_idx_t [BEAT_SEGS-1:0] owner;
  slot_idx_t [BEAT_SEGS-1:0] owner_lane;
  beat_t                     ing_beat;
  beat_t                     ing_beat_r;

  // Map each segment to its slot and lane in the mode in force
  slot_idx_t [BEAT_SEGS-1:0] owner_nxt;

  always_comb begin
    for (int s = 0; s < BEAT_SEGS; s++) begin
      case (i_mode)
        BIF_X8: begin
          owner_nxt[s] = (s < 2) ? slot_idx_t'(0) : slot_idx_t'(2);
        end
        BIF_X4: begin
          owner_nxt[s] = slot_idx_t'(s);
        end
        default: begin
          owner_nxt[s] = slot_idx_t'(0);
        end
      endcase
    end
  end

  // Take the map in reset
  // The mode changes only while the stack is held in reset, so the map is loaded then and held in
  // operation. This keeps the mode decode off the segment muxes.
  logic [STACK_SLOTS-1:0]      present_r;
  logic [STACK_SLOTS-1:0][2:0] lanes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= i_present;
      lanes_r   <= i_lanes;
      for (int s = 0; s < BEAT_SEGS; s++) begin
        owner[s]      <= owner_nxt[s];
        owner_lane[s] <= slot_idx_t'(s) - owner_nxt[s];
      end
    end
  end

  // Register the receive beat, idle while the stack is in reset
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < RX_BEAT_DWS; d++) begin
      rx_beat_r[d].data <= i_phy_rx_beat[d].data;
      if (!i_rst_n) begin
        rx_beat_r[d].valid   <= 1'b0;
        rx_beat_r[d].tlp     <= 1'b0;
        rx_beat_r[d].dllp    <= 1'b0;
        rx_beat_r[d].eop     <= 1'b0;
        rx_beat_r[d].nullify <= 1'b0;
      end else begin
        rx_beat_r[d].valid   <= i_phy_rx_beat[d].valid;
        rx_beat_r[d].tlp     <= i_phy_rx_beat[d].valid && i_phy_rx_beat[d].tlp;
        rx_beat_r[d].dllp    <= i_phy_rx_beat[d].valid && i_phy_rx_beat[d].dllp;
        rx_beat_r[d].eop     <= i_phy_rx_beat[d].valid && i_phy_rx_beat[d].eop;
        rx_beat_r[d].nullify <= i_phy_rx_beat[d].valid && i_phy_rx_beat[d].nullify;
      end
    end
  end

  // Hand DW d of a present slot k the DW 8k + d, within the slot's lanes
  always_comb begin
    for (int k = 0; k < STACK_SLOTS; k++) begin
      for (int d = 0; d < RX_BEAT_DWS; d++) begin
        o_slot_rx[k][d] = '0;
        if (present_r[k] && (SEG_DWS * k + d < RX_BEAT_DWS) && (3'(d / SEG_DWS) < lanes_r[k])) begin
          o_slot_rx[k][d] = rx_beat_r[(SEG_DWS*k+d)%RX_BEAT_DWS];
        end
      end
    end
  end

  // Gather the received TLPs and the transmit lanes in segment order
  always_comb begin
    for (int s = 0; s < BEAT_SEGS; s++) begin
      ing_beat[s]      = i_slot_tlp[owner[s]][owner_lane[s]];
      o_phy_tx_beat[s] = i_slot_tx[owner[s]][owner_lane[s]];
    end
  end

  // Register the ingress beat, the same delay for every slot
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < BEAT_SEGS; s++) begin
      ing_beat_r[s].data    <= ing_beat[s].data;
      ing_beat_r[s].last_dw <= ing_beat[s].last_dw;
      if (!i_rst_n) begin
        ing_beat_r[s].valid   <= 1'b0;
        ing_beat_r[s].sop     <= 1'b0;
        ing_beat_r[s].dllp    <= 1'b0;
        ing_beat_r[s].eop     <= 1'b0;
        ing_beat_r[s].nullify <= 1'b0;
      end else begin
        ing_beat_r[s].valid   <= ing_beat[s].valid;
        ing_beat_r[s].sop     <= ing_beat[s].valid && ing_beat[s].sop;
        ing_beat_r[s].dllp    <= ing_beat[s].valid && ing_beat[s].dllp;
        ing_beat_r[s].eop     <= ing_beat[s].valid && ing_beat[s].eop;
        ing_beat_r[s].nullify <= ing_beat[s].valid && ing_beat[s].nullify;
      end
    end
  end

  // Keep the ingress beat idle from the first cycle of a stack reset
  always_comb begin
    o_ing_beat = ing_beat_r;
    for (int s = 0; s < BEAT_SEGS; s++) begin
      o_ing_beat[s].valid = ing_beat_r[s].valid && i_rst_n;
    end
  end

  // Assertions
  a_ing_no_dllp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_ing_beat[0].valid && o_ing_beat[0].dllp) && !(o_ing_beat[1].valid && o_ing_beat[1].dllp) &&
      !(o_ing_beat[2].valid && o_ing_beat[2].dllp) && !(o_ing_beat[3].valid && o_ing_beat[3].dllp));

  a_mode_only_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_mode
  ) && $stable(
      i_present
  ) && $stable(
      i_lanes
  ));

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mode == BIF_X16) || (i_mode == BIF_X8) || (i_mode == BIF_X4));

endmodule
