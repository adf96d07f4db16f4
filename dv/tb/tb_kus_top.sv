// Switch top-level testbench

module tb_kus_top;
  import kus_pkg::*;

`ifdef KUS_TB_MINIMUM
  localparam bit EN_ACS = 1'b0;
  localparam bit EN_ASPM_L1 = 1'b0;
  localparam bit EN_CUT_THROUGH = 1'b0;
`else
  localparam bit EN_ACS = 1'b1;
  localparam bit EN_ASPM_L1 = 1'b1;
  localparam bit EN_CUT_THROUGH = 1'b1;
`endif

  // 600 MHz core clock
  logic clk = 1'b0;
  always #0.8333 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  kus_tb_apb_if apb_if (.clk(clk));
  kus_tb_link_if link_if[NUM_PORTS] (.clk(clk));

  // DUT pins
  rx_beat_t  [2:0]      phy_rx_beat;
  beat_t     [2:0]      phy_tx_beat;
  logic      [2:0][3:0] phy_tx_ready;
  logic      [8:0]      pl_linkup;
  logic      [8:0][2:0] pl_speed;
  logic      [8:0][4:0] pl_width;
  logic      [8:0]      pl_l1;
  logic      [8:0]      pl_recovered;
  logic      [8:0]      pl_hot_reset_in;
  logic      [8:0]      pl_retrain;
  logic      [8:0]      pl_l1_enter;
  logic      [8:0]      pl_l1_exit;
  logic      [8:0]      pl_link_disable;
  logic      [8:0]      pl_hot_reset_out;
  bif_e      [1:0]      phy_bif_mode;
  logic      [1:0]      phy_rst_n;
  logic      [7:0]      hp_present;
  logic      [7:0]      hp_attn_btn;
  logic      [7:0]      hp_pwr_fault;
  logic      [7:0]      hp_pwr_en;
  logic      [7:0][1:0] hp_attn_ind;
  logic      [7:0][1:0] hp_pwr_ind;
  logic      [7:0]      hp_perst_n;

  // Flat copies of the link interfaces
  rx_beat_t             port_rx       [NUM_PORTS];
  logic                 port_present  [NUM_PORTS];

  kus_top #(
      .KUS_EN_ACS        (EN_ACS),
      .KUS_EN_ASPM_L1    (EN_ASPM_L1),
      .KUS_EN_CUT_THROUGH(EN_CUT_THROUGH)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (apb_if.rst_n),
      .i_phy_rx_beat    (phy_rx_beat),
      .o_phy_tx_beat    (phy_tx_beat),
      .i_phy_tx_ready   (phy_tx_ready),
      .i_pl_linkup      (pl_linkup),
      .i_pl_speed       (pl_speed),
      .i_pl_width       (pl_width),
      .i_pl_l1          (pl_l1),
      .i_pl_recovered   (pl_recovered),
      .i_pl_hot_reset   (pl_hot_reset_in),
      .o_pl_retrain     (pl_retrain),
      .o_pl_l1_enter    (pl_l1_enter),
      .o_pl_l1_exit     (pl_l1_exit),
      .o_pl_link_disable(pl_link_disable),
      .o_pl_hot_reset   (pl_hot_reset_out),
      .o_phy_bif_mode   (phy_bif_mode),
      .o_phy_rst_n      (phy_rst_n),
      .i_hp_present     (hp_present),
      .i_hp_attn_btn    (hp_attn_btn),
      .i_hp_pwr_fault   (hp_pwr_fault),
      .o_hp_pwr_en      (hp_pwr_en),
      .o_hp_attn_ind    (hp_attn_ind),
      .o_hp_pwr_ind     (hp_pwr_ind),
      .o_hp_perst_n     (hp_perst_n),
      .i_apb_psel       (apb_if.psel),
      .i_apb_penable    (apb_if.penable),
      .i_apb_pwrite     (apb_if.pwrite),
      .i_apb_paddr      (apb_if.paddr),
      .i_apb_pwdata     (apb_if.pwdata),
      .i_apb_pstrb      (apb_if.pstrb),
      .o_apb_prdata     (apb_if.prdata),
      .o_apb_pready     (apb_if.pready),
      .o_apb_pslverr    (apb_if.pslverr),
      .o_irq            (apb_if.irq)
  );

  assign apb_if.cycle = cycle;

  // Stack mode at the PHY
  function automatic bif_e stack_mode(int stack);
    if (stack == 0) return BIF_X16;
    return phy_bif_mode[stack-1];
  endfunction

  // Segments of a slot in a mode, 0 when the slot has no port
  function automatic int slot_segs(bif_e mode, int slot);
    case (mode)
      BIF_X16: return (slot == 0) ? 4 : 0;
      BIF_X8:  return (slot == 0 || slot == 2) ? 2 : 0;
      BIF_X4:  return 1;
      default: return 0;
    endcase
  endfunction

  // Slot that owns a segment in a mode
  function automatic int seg_owner(bif_e mode, int seg);
    case (mode)
      BIF_X16: return 0;
      BIF_X8:  return (seg < 2) ? 0 : 2;
      default: return seg;
    endcase
  endfunction

  function automatic int port_of(int stack, int slot);
    return (stack == 0) ? 0 : 4 * stack - 3 + slot;
  endfunction

  // Per-port wiring
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int STACK = (p == 0) ? 0 : (p - 1) / 4 + 1;
    localparam int SLOT = (p == 0) ? 0 : (p - 1) % 4;
    localparam int SLOT_WIDTH = (SLOT == 0) ? 4 : ((SLOT == 2) ? 2 : 1);

    assign port_rx[p] = link_if[p].rx;
    assign port_present[p] = (slot_segs(stack_mode(STACK), SLOT) != 0);
    assign link_if[p].slot_present = port_present[p];
    assign link_if[p].slot_segs = 3'(slot_segs(stack_mode(STACK), SLOT));
    assign link_if[p].phy_rst_n = (STACK == 0) ? 1'b1 : phy_rst_n[STACK-1];
    assign link_if[p].chip_rst_n = apb_if.rst_n;
    assign phy_tx_ready[STACK][SLOT] = link_if[p].tx_ready & port_present[p];
    assign pl_linkup[p] = link_if[p].linkup;
    assign pl_speed[p] = link_if[p].speed;
    assign pl_width[p] = link_if[p].width;
    assign pl_l1[p] = link_if[p].l1;
    assign pl_recovered[p] = link_if[p].recovered;
    assign link_if[p].dl_up = u_dut.port_dl_up[p];
    assign link_if[p].route_up = u_dut.route_port_state[p].dl_up;
    assign link_if[p].rx_fifo_level =
        int'(u_dut.g_stack[STACK].u_stack.g_slot[SLOT].g_on.u_slot.rx_fifo_level);

    // Force the slot's receive FIFO overflow pulse, which a partner that keeps to the credits
    // cannot cause. Verilator builds leave it out, as forcing a port of a generated instance has
    // not been tried there, so the test that uses it runs in the simulator only.
`ifndef VERILATOR
    always @(link_if[p].rx_fifo_lost_inject) begin
      if (link_if[p].rx_fifo_lost_inject) begin
        force u_dut.g_stack[STACK].u_stack.g_slot[SLOT].g_on.u_slot.o_ev_rx_overflow = 1'b1;
      end else begin
        release u_dut.g_stack[STACK].u_stack.g_slot[SLOT].g_on.u_slot.o_ev_rx_overflow;
      end
    end
`endif
    assign link_if[p].dl_tx_take =
        u_dut.g_stack[STACK].u_stack.g_slot[SLOT].g_on.u_slot.eg_tlp_valid &&
        u_dut.g_stack[STACK].u_stack.g_slot[SLOT].g_on.u_slot.eg_tlp_ready;
    always_comb begin
      link_if[p].dl_tx = '0;
      for (int j = 0; j < SLOT_WIDTH; j++) begin
        link_if[p].dl_tx[j] = u_dut.g_stack[STACK].u_stack.g_slot[SLOT].g_on.u_slot.eg_tlp[j];
      end
    end
    assign pl_hot_reset_in[p] = link_if[p].hot_reset_rcvd;
    assign link_if[p].retrain = pl_retrain[p];
    assign link_if[p].l1_enter = pl_l1_enter[p];
    assign link_if[p].l1_exit = pl_l1_exit[p];
    assign link_if[p].link_disable = pl_link_disable[p];
    assign link_if[p].hot_reset_send = pl_hot_reset_out[p];

    // transmit segments of the slot, moved to positions 0 and up
    always_comb begin
      link_if[p].tx = '0;
      for (int j = 0; j < 4; j++) begin
        if (j < slot_segs(stack_mode(STACK), SLOT)) begin
          link_if[p].tx[j] = phy_tx_beat[STACK][SLOT+j];
        end
      end
    end

    if (p == 0) begin : g_up
      assign link_if[p].pwr_en = 1'b1;
      assign link_if[p].perst_n = 1'b1;
      assign link_if[p].attn_ind = 2'b11;
      assign link_if[p].pwr_ind = 2'b01;
    end else begin : g_down
      assign hp_present[p-1] = link_if[p].card_present;
      assign hp_attn_btn[p-1] = link_if[p].attn_btn;
      assign hp_pwr_fault[p-1] = link_if[p].pwr_fault;
      assign link_if[p].pwr_en = hp_pwr_en[p-1];
      assign link_if[p].perst_n = hp_perst_n[p-1];
      assign link_if[p].attn_ind = hp_attn_ind[p-1];
      assign link_if[p].pwr_ind = hp_pwr_ind[p-1];
    end
  end

  // Unused slots of stack 0
  assign phy_tx_ready[0][3:1] = '0;

  // Receive beats from the slots' DW positions
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      for (int d = 0; d < RX_BEAT_DWS; d++) begin
        int owner;
        int port;
        int j;
        j = d / SEG_DWS;
        owner = seg_owner(stack_mode(s), j);
        port = port_of(s, owner);
        phy_rx_beat[s][d] = '0;
        if (port_present[port] && (j - owner) < slot_segs(stack_mode(s), owner)) begin
          phy_rx_beat[s][d] = port_rx[port][d-SEG_DWS*owner];
        end
      end
    end
  end

  // Virtual interfaces for the classes
  virtual kus_tb_link_if link_vif[NUM_PORTS];
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_vif
    initial link_vif[p] = link_if[p];
  end

  // Test
  initial begin
    kus_tb_env_pkg::kus_tb_env env;
    int seed;
    apb_if.rst_n = 1'b0;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    #0.1;

    // Seed this thread before the environment is built, because every object and thread of the
    // environment draws its own generator from it
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    env = new(apb_if, link_vif, EN_ACS, EN_ASPM_L1, EN_CUT_THROUGH);
    env.run();
    $finish;
  end
endmodule
