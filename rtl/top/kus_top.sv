// Kuskokwim switch top level
module kus_top
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter bit KUS_EN_ACS = 1'b1,
    parameter bit KUS_EN_ASPM_L1 = 1'b1,
    parameter bit KUS_EN_CUT_THROUGH = 1'b1,
    parameter int HDR_ENTRIES = HDR_ENTRIES_MAX,
    parameter int DATA_CELLS = DATA_CELLS_MAX,
    parameter int RB_BANK_WORDS = RB_BANK_WORDS_MAX
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // PHY streams
    input  rx_beat_t [NUM_STACKS-1:0]     i_phy_rx_beat,
    output beat_t [  NUM_STACKS-1:0]      o_phy_tx_beat,
    input  logic  [  NUM_STACKS-1:0][3:0] i_phy_tx_ready,
    // PHY control
    input  logic  [   NUM_PORTS-1:0]      i_pl_linkup,
    input  logic  [   NUM_PORTS-1:0][2:0] i_pl_speed,
    input  logic  [   NUM_PORTS-1:0][4:0] i_pl_width,
    input  logic  [   NUM_PORTS-1:0]      i_pl_l1,
    input  logic  [   NUM_PORTS-1:0]      i_pl_recovered,
    // Hot reset is acted on for the upstream port only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [   NUM_PORTS-1:0]      i_pl_hot_reset,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  [   NUM_PORTS-1:0]      o_pl_retrain,
    output logic  [   NUM_PORTS-1:0]      o_pl_l1_enter,
    output logic  [   NUM_PORTS-1:0]      o_pl_l1_exit,
    output logic  [   NUM_PORTS-1:0]      o_pl_link_disable,
    output logic  [   NUM_PORTS-1:0]      o_pl_hot_reset,
    output bif_e  [             1:0]      o_phy_bif_mode,
    output logic  [             1:0]      o_phy_rst_n,
    // hot-plug
    input  logic  [NUM_DS_PORTS-1:0]      i_hp_present,
    input  logic  [NUM_DS_PORTS-1:0]      i_hp_attn_btn,
    input  logic  [NUM_DS_PORTS-1:0]      i_hp_pwr_fault,
    output logic  [NUM_DS_PORTS-1:0]      o_hp_pwr_en,
    output logic  [NUM_DS_PORTS-1:0][1:0] o_hp_attn_ind,
    output logic  [NUM_DS_PORTS-1:0][1:0] o_hp_pwr_ind,
    output logic  [NUM_DS_PORTS-1:0]      o_hp_perst_n,
    // APB
    input  logic                          i_apb_psel,
    input  logic                          i_apb_penable,
    input  logic                          i_apb_pwrite,
    input  logic  [            15:0]      i_apb_paddr,
    input  logic  [            31:0]      i_apb_pwdata,
    input  logic  [             3:0]      i_apb_pstrb,
    output logic  [            31:0]      o_apb_prdata,
    output logic                          o_apb_pready,
    output logic                          o_apb_pslverr,
    output logic                          o_irq
);

  // Port of each stack slot, 4'hf where the stack has no such slot
  function automatic port_t stack_slot_port(int stack, int slot);
    if (stack == 0) return (slot == 0) ? port_t'(0) : port_t'(4'hf);
    return port_t'(4 * (stack - 1) + 1 + slot);
  endfunction

  // Resets
  logic switch_rst_n;
  logic core_rst_n;
  logic [NUM_STACKS-1:0] stack_rst_n;

  // Register block outputs
  csr_dl_t csr_dl;
  csr_stack_t [NUM_STACKS-1:0] csr_stack;
  logic [NUM_DESTS-1:0][7:0] weight;
  logic acs_global_en;
  logic [NUM_DS_PORTS-1:0] dpc_trigger;
  logic [NUM_DS_PORTS-1:0] dpc_release;
  logic [NUM_DS_PORTS-1:0] dpc_presence_en;
  logic [NUM_DS_PORTS-1:0] dpc_uncor_en;
  logic [15:0] bif_drain_limit;
  logic [NUM_DS_PORTS-1:0] surprise_down;
  logic [NUM_DS_PORTS-1:0] contained;
  logic [NUM_DS_PORTS-1:0][1:0] dpc_reason;

  // Per-port state gathered from the stacks
  logic [NUM_PORTS-1:0] port_present;
  logic [NUM_PORTS-1:0] port_dl_up;
  logic [NUM_PORTS-1:0] port_l1_block;
  logic [NUM_PORTS-1:0] port_tx_pending;
  logic [NUM_PORTS-1:0] port_drained;
  logic [NUM_PORTS-1:0] link_disable;
  dl_ev_t [NUM_PORTS-1:0] port_dl_ev;
  logic [NUM_PORTS-1:0] port_rx_overflow;
  logic [NUM_PORTS-1:0] port_rx_overflow_r;
  logic [NUM_PORTS-1:0][1:0] port_remote_feature;
  tl_ev_t [NUM_PORTS-1:0] port_tl_ev;
  fc_lim_set_t [NUM_PORTS-1:0] port_fc_limit;
  logic [NUM_PORTS-1:0] port_fc_limit_valid;
  port_state_t [NUM_DESTS-1:0] port_state;
  port_state_t [NUM_DESTS-1:0] route_port_state;
  port_state_t [NUM_DESTS-1:0] port_state_r;
  logic [NUM_STACKS-1:0] stack_up_r;
  bif_e [NUM_STACKS-1:0] xbar_bif_mode_r;
  csr_dl_t xbar_csr_dl_r;
  logic [NUM_DESTS-1:0][7:0] weight_r;

  // Stack-indexed wiring
  logic [NUM_STACKS-1:0][3:0] stack_pl_retrain;
  logic [NUM_STACKS-1:0][3:0] stack_pl_l1_enter;
  logic [NUM_STACKS-1:0][3:0] stack_pl_l1_exit;
  logic [NUM_STACKS-1:0][3:0] stack_pl_link_disable;
  // Stack 0 always runs as x16 and has no PHY mode or reset output at the top.
  /* verilator lint_off UNUSEDSIGNAL */
  bif_e [NUM_STACKS-1:0] stack_phy_bif_mode;
  logic [NUM_STACKS-1:0] stack_phy_rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  bif_e [NUM_STACKS-1:0] bif_mode;
  logic [NUM_STACKS-1:0] bif_busy;
  logic [NUM_STACKS-1:0] bif_timeout;
  logic [NUM_STACKS-1:0][3:0] slot_present;
  logic [NUM_STACKS-1:0][3:0] slot_dl_up;
  logic [NUM_STACKS-1:0][3:0] slot_l1_block;
  dl_ev_t [NUM_STACKS-1:0][3:0] slot_dl_ev;
  logic [NUM_STACKS-1:0][3:0] slot_rx_overflow;
  logic [NUM_STACKS-1:0][3:0][1:0] slot_remote_feature;
  fc_lim_set_t [NUM_STACKS-1:0][3:0] slot_fc_limit;
  logic [NUM_STACKS-1:0][3:0] slot_fc_limit_valid;
  logic [NUM_STACKS-1:0][3:0] slot_pl_linkup;
  logic [NUM_STACKS-1:0][3:0] slot_pl_l1;
  logic [NUM_STACKS-1:0][3:0] slot_pl_recovered;
  logic [NUM_STACKS-1:0][3:0] slot_link_disable;
  link_ctl_t [NUM_STACKS-1:0][3:0] slot_link_ctl;
  logic [NUM_STACKS-1:0][3:0] slot_tx_pending;
  logic [NUM_STACKS-1:0][3:0] slot_as_nak_send;
  logic [NUM_STACKS-1:0][3:0] slot_as_nak_rcvd;
  logic [NUM_PORTS-1:0] port_as_nak_send;
  logic [NUM_PORTS-1:0] port_as_nak_rcvd;
  logic [NUM_STACKS-1:0][3:0] slot_drained;

  // Ingress buffers
  beat_t [NUM_STACKS-1:0] ing_beat;
  fc_set_t [NUM_STACKS-1:0][3:0] fc_alloc;
  fc_set_t [NUM_STACKS-1:0][3:0] fc_rcvd;
  logic [NUM_STACKS-1:0][3:0] fc_init_ok;
  fc_set_t [NUM_STACKS-1:0][3:0] fc_adv;
  logic [NUM_STACKS-1:0] ing_empty;
  tl_ev_t [NUM_STACKS-1:0][3:0] ing_tl_ev;
  logic [NUM_STACKS-1:0] rq_valid;
  rq_entry_t [NUM_STACKS-1:0] rq;
  logic [NUM_STACKS-1:0] rq_ready;
  logic [NUM_STACKS-1:0][3:0] rx_busy;
  hid_t [NUM_STACKS-1:0][3:0] rx_hid;
  logic [NUM_STACKS-1:0][3:0][4:0] rx_cells;
  cell_t [NUM_STACKS-1:0][3:0][MAX_TLP_CELLS-1:0] rx_cellmap;
  logic [NUM_STACKS-1:0][3:0] rx_end;
  logic [NUM_STACKS-1:0][3:0] rx_end_bad;
  logic [NUM_STACKS-1:0] bad_valid;
  hid_t [NUM_STACKS-1:0] bad_hid;
  logic [NUM_STACKS-1:0] hdr_rd_en;
  hid_t [NUM_STACKS-1:0] hdr_rd_hid;
  hdr_entry_t [NUM_STACKS-1:0] hdr_rd_data;
  logic [NUM_STACKS-1:0][3:0] cell_rd_en;
  cell_t [NUM_STACKS-1:0][3:0] cell_rd_cell;
  logic [NUM_STACKS-1:0][3:0][SEG_BITS-1:0] cell_rd_data;

  // Routing
  rt_snapshot_t snapshot;
  tl_ev_t [NUM_STACKS-1:0][3:0] route_tl_ev;

  // Queues, indexed by crossbar source
  logic [NUM_SOURCES-1:0] dec_valid;
  rt_dec_t [NUM_SOURCES-1:0] dec;
  logic [NUM_SOURCES-1:0] dec_ready;
  logic [NUM_SOURCES-1:0] free_valid;
  hid_t [NUM_SOURCES-1:0] free_hid;
  logic [NUM_SOURCES-1:0][NUM_DESTS-1:0] dest_empty;
  logic [NUM_STACKS-1:0][NUM_DESTS-1:0] dest_flush;
  voq_head_valid_t [NUM_SOURCES-1:0] head_valid;
  voq_heads_t [NUM_SOURCES-1:0] head;
  voq_head_valid_t [NUM_SOURCES-1:0] next_valid;
  voq_heads_t [NUM_SOURCES-1:0] next;
  logic [NUM_DESTS-1:0] dest_inflight;
  logic [NUM_SOURCES-1:0] xfer_start;
  slot_t [NUM_SOURCES-1:0] xfer_slot;
  port_t [NUM_SOURCES-1:0] xfer_dest;
  cls_e [NUM_SOURCES-1:0] xfer_cls;
  logic [NUM_SOURCES-1:0] xfer_end;
  xfer_end_e [NUM_SOURCES-1:0] xfer_result;

  // Crossbar sinks
  logic [NUM_STACKS-1:0] eg_valid;
  logic [NUM_STACKS-1:0] eg_write;
  slot_t [NUM_STACKS-1:0] eg_slot;
  beat_t [NUM_STACKS-1:0] eg_beat;
  logic [NUM_STACKS-1:0][3:0][2:0] eg_ret;
  logic loc_valid;
  beat_t loc_beat;
  logic [2:0] loc_ret;
  logic [NUM_STACKS-1:0] xbar_stack_idle;

  // Local port
  logic lhdr_rd_en;
  hid_t lhdr_rd_hid;
  hdr_entry_t lhdr_rd_data;
  logic [NUM_STACKS-1:0] ur_valid;
  port_t [NUM_STACKS-1:0] ur_port;
  tlp_hdr_t [NUM_STACKS-1:0] ur_hdr;
  logic [NUM_STACKS-1:0] ur_ready;

  // Configuration and hot-plug
  link_ctl_t [NUM_PORTS-1:0] link_ctl;
  slot_ctl_t [NUM_DS_PORTS-1:0] slot_ctl;
  slot_sts_t [NUM_DS_PORTS-1:0] slot_sts;
  logic [NUM_DS_PORTS-1:0] sec_bus_reset;
  logic [NUM_PORTS-1:0] hpc_pl_hot_reset;

  // Hot reset or DL_Down upstream resets all but the register block and hot-plug
  assign core_rst_n = i_rst_n && switch_rst_n;

  // Map port vectors onto stack slots
  always_comb begin
    for (int stack = 0; stack < NUM_STACKS; stack++) begin
      for (int slot = 0; slot < 4; slot++) begin
        slot_pl_linkup[stack][slot] = 1'b0;
        slot_pl_l1[stack][slot] = 1'b0;
        slot_pl_recovered[stack][slot] = 1'b0;
        slot_link_disable[stack][slot] = 1'b1;
        slot_link_ctl[stack][slot] = '0;
        slot_tx_pending[stack][slot] = 1'b0;
        slot_as_nak_rcvd[stack][slot] = 1'b0;
        slot_drained[stack][slot] = 1'b1;
        if (stack_slot_port(stack, slot) != port_t'(4'hf)) begin
          slot_pl_linkup[stack][slot] = i_pl_linkup[stack_slot_port(stack, slot)];
          slot_pl_l1[stack][slot] = i_pl_l1[stack_slot_port(stack, slot)];
          slot_pl_recovered[stack][slot] = i_pl_recovered[stack_slot_port(stack, slot)];
          slot_link_disable[stack][slot] = link_disable[stack_slot_port(stack, slot)];
          slot_link_ctl[stack][slot] = link_ctl[stack_slot_port(stack, slot)];
          slot_tx_pending[stack][slot] = port_tx_pending[stack_slot_port(stack, slot)];
          slot_as_nak_rcvd[stack][slot] = port_as_nak_rcvd[stack_slot_port(stack, slot)];
          slot_drained[stack][slot] = port_drained[stack_slot_port(stack, slot)];
        end
      end
    end
  end

  // Gather stack slots into port vectors
  always_comb begin
    o_pl_retrain = '0;
    o_pl_l1_enter = '0;
    o_pl_l1_exit = '0;
    o_pl_link_disable = '0;
    port_present = '0;
    port_dl_up = '0;
    port_l1_block = '0;
    port_as_nak_send = '0;
    port_dl_ev = '0;
    port_rx_overflow = '0;
    port_remote_feature = '0;
    port_tl_ev = '0;
    port_fc_limit = '0;
    port_fc_limit_valid = '0;
    for (int stack = 0; stack < NUM_STACKS; stack++) begin
      for (int slot = 0; slot < 4; slot++) begin
        if (stack_slot_port(stack, slot) != port_t'(4'hf)) begin
          o_pl_retrain[stack_slot_port(stack, slot)] = stack_pl_retrain[stack][slot];
          o_pl_l1_enter[stack_slot_port(stack, slot)] = stack_pl_l1_enter[stack][slot];
          o_pl_l1_exit[stack_slot_port(stack, slot)] = stack_pl_l1_exit[stack][slot];
          o_pl_link_disable[stack_slot_port(stack, slot)] = stack_pl_link_disable[stack][slot];
          port_present[stack_slot_port(stack, slot)] = slot_present[stack][slot];
          port_dl_up[stack_slot_port(stack, slot)] = slot_dl_up[stack][slot];
          port_l1_block[stack_slot_port(stack, slot)] = slot_l1_block[stack][slot];
          port_as_nak_send[stack_slot_port(stack, slot)] = slot_as_nak_send[stack][slot];
          port_dl_ev[stack_slot_port(stack, slot)] = slot_dl_ev[stack][slot];
          port_rx_overflow[stack_slot_port(stack, slot)] = slot_rx_overflow[stack][slot];
          port_remote_feature[stack_slot_port(stack, slot)] = slot_remote_feature[stack][slot];
          port_tl_ev[stack_slot_port(stack, slot)] = ing_tl_ev[stack][slot] |
              route_tl_ev[stack][slot];
          port_fc_limit[stack_slot_port(stack, slot)] = slot_fc_limit[stack][slot];
          port_fc_limit_valid[stack_slot_port(stack, slot)] = slot_fc_limit_valid[stack][slot];
        end
      end
    end
  end

  // Traffic queued anywhere for a port
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_drained[port] = 1'b1;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        port_drained[port] = port_drained[port] && dest_empty[source][port];
      end
      port_tx_pending[port] = !port_drained[port];
    end
  end

  assign o_pl_hot_reset = hpc_pl_hot_reset;
  assign o_phy_bif_mode = {stack_phy_bif_mode[2], stack_phy_bif_mode[1]};
  assign o_phy_rst_n = {stack_phy_rst_n[2], stack_phy_rst_n[1]};

  // Stacks with their data link layers, ingress buffers, routes and queues
  for (genvar stack = 0; stack < NUM_STACKS; stack++) begin : g_stack
    localparam int NumSlots = (stack == 0) ? 1 : 4;

    kus_stack #(
        .STACK         (stack),
        .KUS_EN_ASPM_L1(KUS_EN_ASPM_L1),
        .RB_BANK_WORDS (RB_BANK_WORDS)
    ) u_stack (
        .i_clk            (i_clk),
        .i_chip_rst_n     (i_rst_n),
        .i_rst_n          (core_rst_n),
        .o_stack_rst_n    (stack_rst_n[stack]),
        .i_phy_rx_beat    (i_phy_rx_beat[stack]),
        .o_phy_tx_beat    (o_phy_tx_beat[stack]),
        .i_phy_tx_ready   (i_phy_tx_ready[stack]),
        .i_pl_linkup      (slot_pl_linkup[stack]),
        .i_pl_l1          (slot_pl_l1[stack]),
        .i_pl_recovered   (slot_pl_recovered[stack]),
        .o_pl_retrain     (stack_pl_retrain[stack]),
        .o_pl_l1_enter    (stack_pl_l1_enter[stack]),
        .o_pl_l1_exit     (stack_pl_l1_exit[stack]),
        .o_pl_link_disable(stack_pl_link_disable[stack]),
        .o_phy_bif_mode   (stack_phy_bif_mode[stack]),
        .o_phy_rst_n      (stack_phy_rst_n[stack]),
        .i_csr_dl         (csr_dl),
        .i_csr_stack      (csr_stack[stack]),
        .i_link_disable   (slot_link_disable[stack]),
        .i_link_ctl       (slot_link_ctl[stack]),
        .o_bif_mode       (bif_mode[stack]),
        .o_bif_busy       (bif_busy[stack]),
        .i_bif_drain_limit(bif_drain_limit),
        .o_bif_timeout    (bif_timeout[stack]),
        .i_ing_empty      (ing_empty[stack]),
        .i_port_drained   (slot_drained[stack]),
        .i_xbar_idle      (xbar_stack_idle[stack]),
        .o_present        (slot_present[stack]),
        // Only DL_Active is used above the stack.
        /* verilator lint_off PINCONNECTEMPTY */
        .o_dl_state       (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_dl_up          (slot_dl_up[stack]),
        .o_l1_block       (slot_l1_block[stack]),
        .i_tx_pending     (slot_tx_pending[stack]),
        .o_as_nak_send    (slot_as_nak_send[stack]),
        .i_as_nak_rcvd    (slot_as_nak_rcvd[stack]),
        .o_dl_ev          (slot_dl_ev[stack]),
        .o_rx_overflow    (slot_rx_overflow[stack]),
        .o_remote_feature (slot_remote_feature[stack]),
        .o_ing_beat       (ing_beat[stack]),
        .i_fc_alloc       (fc_alloc[stack]),
        .i_fc_rcvd        (fc_rcvd[stack]),
        .i_fc_init_ok     (fc_init_ok[stack]),
        .o_fc_limit       (slot_fc_limit[stack]),
        .o_fc_adv         (fc_adv[stack]),
        .o_fc_limit_valid (slot_fc_limit_valid[stack]),
        .i_eg_valid       (eg_write[stack]),
        .i_eg_slot        (eg_slot[stack]),
        .i_eg_beat        (eg_beat[stack]),
        .o_eg_ret         (eg_ret[stack]),
        .o_ur_valid       (ur_valid[stack]),
        .o_ur_port        (ur_port[stack]),
        .o_ur_hdr         (ur_hdr[stack]),
        .i_ur_ready       (ur_ready[stack])
    );

    kus_ing #(
        .NUM_SLOTS  (NumSlots),
        .HDR_ENTRIES(HDR_ENTRIES),
        .DATA_CELLS (DATA_CELLS)
    ) u_ing (
        .i_clk         (i_clk),
        .i_rst_n       (stack_rst_n[stack]),
        .i_mode        (bif_mode[stack]),
        .i_csr_stack   (csr_stack[stack]),
        .i_beat        (ing_beat[stack]),
        .i_slot_up     (slot_dl_up[stack]),
        .o_rq_valid    (rq_valid[stack]),
        .o_rq          (rq[stack]),
        .i_rq_ready    (rq_ready[stack]),
        .o_rx_busy     (rx_busy[stack]),
        .o_rx_hid      (rx_hid[stack]),
        .o_rx_cells    (rx_cells[stack]),
        .o_rx_cellmap  (rx_cellmap[stack]),
        .o_rx_end      (rx_end[stack]),
        .o_rx_end_bad  (rx_end_bad[stack]),
        .o_bad_valid   (bad_valid[stack]),
        .o_bad_hid     (bad_hid[stack]),
        .i_hdr_rd_en   (hdr_rd_en[stack]),
        .i_hdr_rd_hid  (hdr_rd_hid[stack]),
        .o_hdr_rd_data (hdr_rd_data[stack]),
        .i_cell_rd_en  (cell_rd_en[stack]),
        .i_cell_rd_cell(cell_rd_cell[stack]),
        .o_cell_rd_data(cell_rd_data[stack]),
        .i_free_valid  (free_valid[stack]),
        .i_free_hid    (free_hid[stack]),
        .o_fc_alloc    (fc_alloc[stack]),
        .o_fc_rcvd     (fc_rcvd[stack]),
        .o_fc_init_ok  (fc_init_ok[stack]),
        .i_fc_adv      (fc_adv[stack]),
        .o_empty       (ing_empty[stack]),
        .o_tl_ev       (ing_tl_ev[stack])
    );

    kus_route #(
        .STACK     (stack),
        .KUS_EN_ACS(KUS_EN_ACS)
    ) u_route (
        .i_clk       (i_clk),
        .i_rst_n     (stack_rst_n[stack]),
        .i_rq_valid  (rq_valid[stack]),
        .i_rq        (rq[stack]),
        .o_rq_ready  (rq_ready[stack]),
        .i_snapshot  (snapshot),
        .i_port_state(route_port_state),
        .o_dec_valid (dec_valid[stack]),
        .o_dec       (dec[stack]),
        .i_dec_ready (dec_ready[stack]),
        .o_tl_ev     (route_tl_ev[stack])
    );

    kus_voq #(
        .NUM_SLOTS  (NumSlots),
        .HDR_ENTRIES(HDR_ENTRIES),
        .LOCAL      (0)
    ) u_voq (
        .i_clk        (i_clk),
        .i_rst_n      (stack_rst_n[stack]),
        .i_dec_valid  (dec_valid[stack]),
        .i_dec        (dec[stack]),
        .o_dec_ready  (dec_ready[stack]),
        .i_bad_valid  (bad_valid[stack]),
        .i_bad_hid    (bad_hid[stack]),
        .i_port_state (port_state_r),
        .o_free_valid (free_valid[stack]),
        .o_free_hid   (free_hid[stack]),
        .o_dest_empty (dest_empty[stack]),
        .o_dest_flush (dest_flush[stack]),
        .o_head_valid (head_valid[stack]),
        .o_head       (head[stack]),
        .o_next_valid (next_valid[stack]),
        .o_next       (next[stack]),
        .i_xfer_start (xfer_start[stack]),
        .i_xfer_slot  (xfer_slot[stack]),
        .i_xfer_dest  (xfer_dest[stack]),
        .i_xfer_cls   (xfer_cls[stack]),
        .i_xfer_end   (xfer_end[stack]),
        .i_xfer_result(xfer_result[stack]),
        .i_dest_inflight(dest_inflight)
    );
  end

  // Local port queues
  kus_voq #(
      .NUM_SLOTS  (1),
      .HDR_ENTRIES(HDR_ENTRIES),
      .LOCAL      (1)
  ) u_voq_local (
      .i_clk        (i_clk),
      .i_rst_n      (core_rst_n),
      .i_dec_valid  (dec_valid[LOCAL_SOURCE]),
      .i_dec        (dec[LOCAL_SOURCE]),
      .o_dec_ready  (dec_ready[LOCAL_SOURCE]),
      .i_bad_valid  (1'b0),
      .i_bad_hid    ('0),
      .i_port_state (port_state_r),
      .o_free_valid (free_valid[LOCAL_SOURCE]),
      .o_free_hid   (free_hid[LOCAL_SOURCE]),
      .o_dest_empty (dest_empty[LOCAL_SOURCE]),
      // Routing waits only for the stack queues, because the local port is not routed.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_dest_flush (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_head_valid (head_valid[LOCAL_SOURCE]),
      .o_head       (head[LOCAL_SOURCE]),
      .o_next_valid (next_valid[LOCAL_SOURCE]),
      .o_next       (next[LOCAL_SOURCE]),
      .i_xfer_start (xfer_start[LOCAL_SOURCE]),
      .i_xfer_slot  (xfer_slot[LOCAL_SOURCE]),
      .i_xfer_dest  (xfer_dest[LOCAL_SOURCE]),
      .i_xfer_cls   (xfer_cls[LOCAL_SOURCE]),
      .i_xfer_end   (xfer_end[LOCAL_SOURCE]),
      .i_xfer_result(xfer_result[LOCAL_SOURCE]),
      .i_dest_inflight(dest_inflight)
  );

  // Crossbar
  kus_xbar #(
      .KUS_EN_CUT_THROUGH(KUS_EN_CUT_THROUGH)
  ) u_xbar (
      .i_clk           (i_clk),
      .i_rst_n         (core_rst_n),
      .i_stack_rst_n   (stack_up_r),
      .i_head_valid    (head_valid),
      .i_head          (head),
      .i_next_valid    (next_valid),
      .i_next          (next),
      .o_dest_inflight (dest_inflight),
      .o_xfer_start    (xfer_start),
      .o_xfer_slot     (xfer_slot),
      .o_xfer_dest     (xfer_dest),
      .o_xfer_cls      (xfer_cls),
      .o_xfer_end      (xfer_end),
      .o_xfer_result   (xfer_result),
      .o_hdr_rd_en     (hdr_rd_en),
      .o_hdr_rd_hid    (hdr_rd_hid),
      .i_hdr_rd_data   (hdr_rd_data),
      .o_cell_rd_en    (cell_rd_en),
      .o_cell_rd_cell  (cell_rd_cell),
      .i_cell_rd_data  (cell_rd_data),
      .i_rx_busy       (rx_busy),
      .i_rx_hid        (rx_hid),
      .i_rx_cells      (rx_cells),
      .i_rx_cellmap    (rx_cellmap),
      .i_rx_end        (rx_end),
      .i_rx_end_bad    (rx_end_bad),
      .o_lhdr_rd_en    (lhdr_rd_en),
      .o_lhdr_rd_hid   (lhdr_rd_hid),
      .i_lhdr_rd_data  (lhdr_rd_data),
      .o_eg_valid      (eg_valid),
      .o_eg_slot       (eg_slot),
      .o_eg_beat       (eg_beat),
      .i_eg_ret        (eg_ret),
      .o_loc_valid     (loc_valid),
      .o_loc_beat      (loc_beat),
      .i_loc_ret       (loc_ret),
      .i_fc_limit      (port_fc_limit),
      .i_fc_limit_valid(port_fc_limit_valid),
      .i_port_state    (port_state_r),
      .i_weight        (weight_r),
      .i_csr_dl        (xbar_csr_dl_r),
      .i_bif_mode      (xbar_bif_mode_r),
      .i_pl_speed      (i_pl_speed),
      .i_pl_width      (i_pl_width),
      .o_stack_idle    (xbar_stack_idle)
  );

  // Virtual bridges and the local port
  kus_cfg #(
      .KUS_EN_ACS    (KUS_EN_ACS),
      .KUS_EN_ASPM_L1(KUS_EN_ASPM_L1)
  ) u_cfg (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n),
      .i_loc_valid    (loc_valid),
      .i_loc_beat     (loc_beat),
      .o_loc_ret      (loc_ret),
      .i_ur_valid     (ur_valid),
      .i_ur_port      (ur_port),
      .i_ur_hdr       (ur_hdr),
      .o_ur_ready     (ur_ready),
      .o_ldec_valid   (dec_valid[LOCAL_SOURCE]),
      .o_ldec         (dec[LOCAL_SOURCE]),
      .i_ldec_ready   (dec_ready[LOCAL_SOURCE]),
      .i_lhdr_rd_en   (lhdr_rd_en),
      .i_lhdr_rd_hid  (lhdr_rd_hid),
      .o_lhdr_rd_data (lhdr_rd_data),
      .i_lfree_valid  (free_valid[LOCAL_SOURCE]),
      .i_lfree_hid    (free_hid[LOCAL_SOURCE]),
      .o_snapshot     (snapshot),
      .i_bif_mode     (bif_mode),
      .i_stack_busy   (bif_busy),
      .i_stack_rst_n  (stack_rst_n),
      .i_acs_global_en(acs_global_en),
      .i_scaled_fc_en (csr_dl.scaled_fc_en),
      .i_dl_up        (port_dl_up),
      .i_dl_feature   (port_remote_feature),
      .i_pl_speed     (i_pl_speed),
      .i_pl_width     (i_pl_width),
      .i_pl_linkup    (i_pl_linkup),
      .i_pl_recovered (i_pl_recovered),
      .o_link_ctl     (link_ctl),
      .o_slot_ctl     (slot_ctl),
      .i_slot_sts     (slot_sts),
      .i_dl_ev        (port_dl_ev),
      .i_tl_ev        (port_tl_ev),
      .i_surprise_down(surprise_down),
      .o_sec_bus_reset(sec_bus_reset),
      .i_as_nak_send  (port_as_nak_send),
      .o_as_nak_rcvd  (port_as_nak_rcvd)
  );

  // Hot-plug, containment and port states
  kus_hpc u_hpc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hp_present     (i_hp_present),
      .i_hp_attn_btn    (i_hp_attn_btn),
      .i_hp_pwr_fault   (i_hp_pwr_fault),
      .o_hp_pwr_en      (o_hp_pwr_en),
      .o_hp_attn_ind    (o_hp_attn_ind),
      .o_hp_pwr_ind     (o_hp_pwr_ind),
      .o_hp_perst_n     (o_hp_perst_n),
      .i_slot_ctl       (slot_ctl),
      .o_slot_sts       (slot_sts),
      .i_link_ctl       (link_ctl),
      .i_sec_bus_reset  (sec_bus_reset),
      .i_present        (port_present),
      .i_dl_up          (port_dl_up),
      .i_l1_block       (port_l1_block),
      .i_up_hot_reset   (i_pl_hot_reset[0]),
      .i_stack_busy     (bif_busy),
      .i_stack_rst_n    (stack_rst_n),
      .i_dl_ev          (port_dl_ev),
      .i_tl_ev          (port_tl_ev),
      .i_dpc_trigger    (dpc_trigger),
      .i_dpc_release    (dpc_release),
      .i_dpc_presence_en(dpc_presence_en),
      .i_dpc_uncor_en   (dpc_uncor_en),
      .o_surprise_down  (surprise_down),
      .o_contained      (contained),
      .o_dpc_reason     (dpc_reason),
      .o_link_disable   (link_disable),
      .o_pl_hot_reset   (hpc_pl_hot_reset),
      .o_port_state     (port_state),
      .o_switch_rst_n   (switch_rst_n)
  );

  // Port state toward routing, up only once the stack queues have left flush mode
  kus_hpc_route u_hpc_route (
      .i_clk        (i_clk),
      .i_rst_n      (core_rst_n),
      .i_port_state (port_state),
      .i_dest_flush (dest_flush),
      .o_route_state(route_port_state)
  );

  // Register the port state, the stack resets, the cut-through controls and the arbitration
  // weights once. The crossbar's admission and the queues' flush walk read the same registers, so
  // that a port going down is seen by both in the same cycle and a TLP is never both admitted and
  // flushed. The crossbar takes the bifurcation mode from a register too, because the mode changes
  // in the first cycle of a stack reset, which the crossbar sees a cycle late.
  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      port_state_r    <= '0;
      stack_up_r      <= '0;
      xbar_bif_mode_r <= '{default: BIF_X16};
      xbar_csr_dl_r   <= '0;
      weight_r        <= '0;
    end else begin
      port_state_r    <= port_state;
      stack_up_r      <= stack_rst_n;
      xbar_bif_mode_r <= bif_mode;
      xbar_csr_dl_r   <= csr_dl;
      weight_r        <= weight;
    end
  end

  // Write no beat into a stack in its first cycle of reset, which the crossbar sees a cycle late
  assign eg_write = eg_valid & stack_rst_n;

  // Register the receive FIFO overflows on their way across the chip to the register block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_rx_overflow_r <= '0;
    end else begin
      port_rx_overflow_r <= port_rx_overflow;
    end
  end

  // Register block
  kus_csr #(
      .KUS_EN_ACS        (KUS_EN_ACS),
      .KUS_EN_ASPM_L1    (KUS_EN_ASPM_L1),
      .KUS_EN_CUT_THROUGH(KUS_EN_CUT_THROUGH)
  ) u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_switch_rst_n   (switch_rst_n),
      .i_psel           (i_apb_psel),
      .i_penable        (i_apb_penable),
      .i_pwrite         (i_apb_pwrite),
      .i_paddr          (i_apb_paddr),
      .i_pwdata         (i_apb_pwdata),
      .i_pstrb          (i_apb_pstrb),
      .o_prdata         (o_apb_prdata),
      .o_pready         (o_apb_pready),
      .o_pslverr        (o_apb_pslverr),
      .o_csr_dl         (csr_dl),
      .o_csr_stack      (csr_stack),
      .o_weight         (weight),
      .o_acs_global_en  (acs_global_en),
      .o_dpc_trigger    (dpc_trigger),
      .o_dpc_release    (dpc_release),
      .o_dpc_presence_en(dpc_presence_en),
      .o_dpc_uncor_en   (dpc_uncor_en),
      .o_bif_drain_limit(bif_drain_limit),
      .i_bif_mode       (bif_mode),
      .i_bif_busy       (bif_busy),
      .i_bif_timeout    (bif_timeout),
      .i_contained      (contained),
      .i_dpc_reason     (dpc_reason),
      .i_surprise_down  (surprise_down),
      .i_dl_ev          (port_dl_ev),
      .i_tl_ev          (port_tl_ev),
      .i_rx_overflow    (port_rx_overflow_r),
      .o_irq            (o_irq)
  );

endmodule
