// APB register block
module kus_csr
  import kus_pkg::*;
  import kus_csr_pkg::*;
#(
    parameter bit KUS_EN_ACS = 1'b1,
    parameter bit KUS_EN_ASPM_L1 = 1'b1,
    parameter bit KUS_EN_CUT_THROUGH = 1'b1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_switch_rst_n,
    input  logic                               i_psel,
    input  logic                               i_penable,
    input  logic                               i_pwrite,
    input  logic       [            15:0]      i_paddr,
    input  logic       [            31:0]      i_pwdata,
    input  logic       [             3:0]      i_pstrb,
    output logic       [            31:0]      o_prdata,
    output logic                               o_pready,
    output logic                               o_pslverr,
    output csr_dl_t                            o_csr_dl,
    output csr_stack_t [  NUM_STACKS-1:0]      o_csr_stack,
    output logic       [   NUM_DESTS-1:0][7:0] o_weight,
    output logic                               o_acs_global_en,
    output logic       [NUM_DS_PORTS-1:0]      o_dpc_trigger,
    output logic       [NUM_DS_PORTS-1:0]      o_dpc_release,
    output logic       [NUM_DS_PORTS-1:0]      o_dpc_presence_en,
    output logic       [NUM_DS_PORTS-1:0]      o_dpc_uncor_en,
    output logic       [            15:0]      o_bif_drain_limit,
    input  bif_e       [  NUM_STACKS-1:0]      i_bif_mode,
    input  logic       [  NUM_STACKS-1:0]      i_bif_busy,
    input  logic       [  NUM_STACKS-1:0]      i_bif_timeout,
    input  logic       [NUM_DS_PORTS-1:0]      i_contained,
    input  logic       [NUM_DS_PORTS-1:0][1:0] i_dpc_reason,
    input  logic       [NUM_DS_PORTS-1:0]      i_surprise_down,
    input  dl_ev_t     [   NUM_PORTS-1:0]      i_dl_ev,
    input  tl_ev_t     [   NUM_PORTS-1:0]      i_tl_ev,
    input  logic       [   NUM_PORTS-1:0]      i_rx_overflow,
    output logic                               o_irq
);

  // Register offsets
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_GLOBAL_CTRL = 16'h0010;
  localparam logic [15:0] ADDR_REPLAY_TIMER = 16'h0020;
  localparam logic [15:0] ADDR_ACKNAK_LATENCY = 16'h0024;
  localparam logic [15:0] ADDR_FC_INIT_PERIOD = 16'h0028;
  localparam logic [15:0] ADDR_FC_UPDATE_PERIOD = 16'h002C;
  localparam logic [15:0] ADDR_L1_IDLE = 16'h0030;
  localparam logic [15:0] ADDR_BIF_DRAIN_LIMIT = 16'h0034;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0040;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0044;
  localparam logic [15:0] ADDR_CNT_CLEAR = 16'h0050;
  localparam logic [15:0] ADDR_ACKNAK_LOG = 16'h0060;
  localparam logic [15:0] ADDR_ARB_WEIGHT0 = 16'h0080;
  localparam logic [15:0] ADDR_ARB_WEIGHT1 = 16'h0084;
  localparam logic [15:0] ADDR_ARB_WEIGHT2 = 16'h0088;
  localparam logic [15:0] ADDR_CONTAIN_CTRL = 16'h00C0;
  localparam logic [15:0] ADDR_CONTAIN_TRIGGER = 16'h00C4;
  localparam logic [15:0] ADDR_CONTAIN_RELEASE = 16'h00C8;
  localparam logic [15:0] ADDR_CONTAIN_STATUS = 16'h00CC;
  localparam logic [15:0] ADDR_CONTAIN_REASON = 16'h00D0;
  localparam logic [15:0] ADDR_STACK_BASE = 16'h0100;
  localparam logic [15:0] ADDR_PORT_BASE = 16'h0400;

  // Stack block offsets
  localparam logic [4:0] STACK_CTRL = 5'h00;
  localparam logic [4:0] STACK_STATUS = 5'h04;
  localparam logic [4:0] STACK_P_CREDIT = 5'h08;
  localparam logic [4:0] STACK_CPL_CREDIT = 5'h0C;
  localparam logic [4:0] STACK_P_CREDIT_ACC = 5'h10;
  localparam logic [4:0] STACK_CPL_CREDIT_ACC = 5'h14;

  // Port block offsets
  localparam logic [3:0] PORT_ERR_STATUS = 4'h0;
  localparam logic [3:0] PORT_REPLAY_COUNT = 4'h4;
  localparam logic [3:0] PORT_NAK_COUNT = 4'h8;
  localparam logic [3:0] PORT_RX_FIFO_LOST = 4'hC;

  // Reset values
  localparam logic [31:0] ID_VALUE = 32'h4B55_0100;
  localparam logic [15:0] REPLAY_TIMER_RESET = 16'd900;
  localparam logic [15:0] ACKNAK_LATENCY_RESET = 16'd60;
  localparam logic [15:0] FC_INIT_PERIOD_RESET = 16'd1200;
  localparam logic [15:0] FC_UPDATE_PERIOD_RESET = 16'd60;
  localparam logic [15:0] L1_IDLE_RESET = 16'd6000;
  localparam logic [15:0] BIF_DRAIN_LIMIT_RESET = 16'd18750;
  localparam logic [4:0] CT_MARGIN_RESET = 5'd1;
  localparam logic [7:0] WEIGHT_RESET = 8'd32;
  localparam logic [11:0] P_HDR_RESET = 12'd320;
  localparam logic [15:0] P_DATA_RESET = 16'd2048;
  localparam logic [11:0] CPL_HDR_RESET = 12'd320;
  localparam logic [15:0] CPL_DATA_RESET = 16'd1152;

  // Split limits in x16 terms
  localparam int SPLIT_SUM_MAX = 3840;
  localparam int SPLIT_HDR_MAX = 640;
  localparam int SPLIT_HDR_MIN = 4;
  localparam int SPLIT_DATA_MIN = 128;

  localparam int STACK_DS = 2;
  localparam int STACK_REGS = 6;

  typedef struct packed {
    logic [11:0] hdr;
    logic [15:0] data;
  } split_t;

  // Registers outside the stack and port blocks
  typedef enum int {
    R_ID,
    R_BUILD,
    R_GLOBAL_CTRL,
    R_REPLAY_TIMER,
    R_ACKNAK_LATENCY,
    R_FC_INIT_PERIOD,
    R_FC_UPDATE_PERIOD,
    R_L1_IDLE,
    R_BIF_DRAIN_LIMIT,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_CNT_CLEAR,
    R_ACKNAK_LOG,
    R_ARB_WEIGHT0,
    R_ARB_WEIGHT1,
    R_ARB_WEIGHT2,
    R_CONTAIN_CTRL,
    R_CONTAIN_TRIGGER,
    R_CONTAIN_RELEASE,
    R_CONTAIN_STATUS,
    R_CONTAIN_REASON,
    FLAT_REGS
  } flat_reg_e;

  localparam logic [FLAT_REGS-1:0][15:0] FLAT_ADDR = {
    ADDR_CONTAIN_REASON,
    ADDR_CONTAIN_STATUS,
    ADDR_CONTAIN_RELEASE,
    ADDR_CONTAIN_TRIGGER,
    ADDR_CONTAIN_CTRL,
    ADDR_ARB_WEIGHT2,
    ADDR_ARB_WEIGHT1,
    ADDR_ARB_WEIGHT0,
    ADDR_ACKNAK_LOG,
    ADDR_CNT_CLEAR,
    ADDR_IRQ_ENABLE,
    ADDR_IRQ_STATUS,
    ADDR_BIF_DRAIN_LIMIT,
    ADDR_L1_IDLE,
    ADDR_FC_UPDATE_PERIOD,
    ADDR_FC_INIT_PERIOD,
    ADDR_ACKNAK_LATENCY,
    ADDR_REPLAY_TIMER,
    ADDR_GLOBAL_CTRL,
    ADDR_BUILD,
    ADDR_ID
  };

  localparam logic [STACK_REGS-1:0][4:0] STACK_OFFSET = {
    STACK_CPL_CREDIT_ACC,
    STACK_P_CREDIT_ACC,
    STACK_CPL_CREDIT,
    STACK_P_CREDIT,
    STACK_STATUS,
    STACK_CTRL
  };

  localparam logic [CSR_PORT_REGS-1:0][3:0] PORT_OFFSET = {
    PORT_RX_FIFO_LOST, PORT_NAK_COUNT, PORT_REPLAY_COUNT, PORT_ERR_STATUS
  };

  // Address decode, one-hot per register
  typedef struct packed {
    logic hit;
    logic [FLAT_REGS-1:0] flat;
    logic [STACK_DS-1:0] stack_hit;
    logic [STACK_REGS-1:0] stack_reg;
    logic [NUM_PORTS-1:0] port_hit;
    logic [CSR_PORT_REGS-1:0] port_reg;
  } apb_dec_t;

  // Access decode
  logic access;
  logic wr_access;
  logic rd_access;
  logic [31:0] wr_mask;
  apb_dec_t dec_nxt;
  apb_dec_t dec_r;
  logic [31:0] rd_data;

  // Registers
  logic scaled_fc_en_r;
  logic acs_en_r;
  logic ct_en_r;
  logic [4:0] ct_margin_r;
  logic [15:0] replay_timer_r;
  logic [15:0] acknak_latency_r;
  logic [15:0] fc_init_period_r;
  logic [15:0] fc_update_period_r;
  logic [15:0] l1_idle_r;
  logic [15:0] bif_drain_limit_r;
  logic [8:0] irq_port_err;
  logic [7:0] irq_contain_r;
  logic [1:0] irq_stack_done_r;
  logic [19:0] irq_enable_r;
  logic [19:0] irq_status;
  logic irq_r;
  logic [31:0] log_data;
  logic log_valid;
  logic [NUM_DESTS-1:0][7:0] weight_r;
  logic [NUM_DS_PORTS-1:0] presence_en_r;
  logic [NUM_DS_PORTS-1:0] uncor_en_r;
  logic [NUM_DS_PORTS-1:0] dpc_trigger_r;
  logic [NUM_DS_PORTS-1:0] dpc_release_r;
  logic [NUM_DS_PORTS-1:0] contained_r;
  bif_e [STACK_DS-1:0] req_mode_r;
  split_t [STACK_DS-1:0] req_p_r;
  split_t [STACK_DS-1:0] req_cpl_r;
  split_t [STACK_DS-1:0] acc_p_r;
  split_t [STACK_DS-1:0] acc_cpl_r;
  bif_e [STACK_DS-1:0] acc_mode_r;
  logic [STACK_DS-1:0] busy_r;
  logic [STACK_DS-1:0] refused_r;
  logic [STACK_DS-1:0] apply_r;
  logic [STACK_DS-1:0] bif_busy_r;
  logic switch_rst_n_r;
  logic [31:0] port_rd_data;

  // Per-stack apply checks
  logic [STACK_DS-1:0] apply_request;
  logic [STACK_DS-1:0] apply_accept;
  logic [STACK_DS-1:0] apply_refuse;
  bif_e [STACK_DS-1:0] apply_mode;
  logic [STACK_DS-1:0] stack_done;

  // Decode the address in the setup phase
  // The decode has no reset, because a setup phase in the last reset cycle must still be decoded
  // for an access phase in the first cycle after it.
  always_comb begin
    logic aligned;
    logic [STACK_DS-1:0] block;
    aligned = i_paddr[1:0] == 2'b00;
    dec_nxt = '0;
    for (int r = 0; r < FLAT_REGS; r++) begin
      dec_nxt.flat[r] = i_paddr == FLAT_ADDR[r];
    end

    for (int stack = 0; stack < STACK_DS; stack++) begin
      block[stack] = i_paddr[15:5] == ADDR_STACK_BASE[15:5] + 11'(stack + 1);
    end
    for (int r = 0; r < STACK_REGS; r++) begin
      dec_nxt.stack_reg[r] = i_paddr[4:0] == STACK_OFFSET[r];
    end
    if (|dec_nxt.stack_reg) begin
      dec_nxt.stack_hit = block;
    end

    for (int r = 0; r < CSR_PORT_REGS; r++) begin
      dec_nxt.port_reg[r] = i_paddr[3:0] == PORT_OFFSET[r];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      dec_nxt.port_hit[p] = (i_paddr[15:8] == ADDR_PORT_BASE[15:8]) && (i_paddr[7:4] == 4'(p)) &&
          (|dec_nxt.port_reg);
    end

    dec_nxt.hit = aligned && ((|dec_nxt.flat) || (|dec_nxt.stack_hit) || (|dec_nxt.port_hit));
  end

  always_ff @(posedge i_clk) begin
    dec_r <= dec_nxt;
  end

  // Decode the access phase
  // The read-only registers leave their write strobes unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FLAT_REGS-1:0] flat_wr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ STACK_DS-1:0] ctrl_wr;
  logic [ STACK_DS-1:0] p_credit_wr;
  logic [ STACK_DS-1:0] cpl_credit_wr;
  logic [NUM_PORTS-1:0] err_wr;

  assign access = i_psel && i_penable && i_rst_n;
  assign wr_access = access && i_pwrite;
  assign rd_access = access && !i_pwrite;
  assign wr_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign flat_wr = {FLAT_REGS{wr_access}} & dec_r.flat;
  assign ctrl_wr = {STACK_DS{wr_access && dec_r.stack_reg[0]}} & dec_r.stack_hit;
  assign p_credit_wr = {STACK_DS{wr_access && dec_r.stack_reg[2]}} & dec_r.stack_hit;
  assign cpl_credit_wr = {STACK_DS{wr_access && dec_r.stack_reg[3]}} & dec_r.stack_hit;
  assign err_wr = {NUM_PORTS{wr_access && dec_r.port_reg[0]}} & dec_r.port_hit;

  // Merge written bytes into a register value
  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Read data, an AND-OR of the selected register
  always_comb begin
    logic [FLAT_REGS-1:0][31:0] flat_data;
    flat_data = '0;
    flat_data[R_ID] = ID_VALUE;
    flat_data[R_BUILD] = {29'd0, KUS_EN_CUT_THROUGH, KUS_EN_ASPM_L1, KUS_EN_ACS};
    flat_data[R_GLOBAL_CTRL] = {19'd0, ct_margin_r, 5'd0, ct_en_r, acs_en_r, scaled_fc_en_r};
    flat_data[R_REPLAY_TIMER] = {16'd0, replay_timer_r};
    flat_data[R_ACKNAK_LATENCY] = {16'd0, acknak_latency_r};
    flat_data[R_FC_INIT_PERIOD] = {16'd0, fc_init_period_r};
    flat_data[R_FC_UPDATE_PERIOD] = {16'd0, fc_update_period_r};
    flat_data[R_L1_IDLE] = {16'd0, l1_idle_r};
    flat_data[R_BIF_DRAIN_LIMIT] = {16'd0, bif_drain_limit_r};
    flat_data[R_IRQ_STATUS] = {12'd0, irq_status};
    flat_data[R_IRQ_ENABLE] = {12'd0, irq_enable_r};
    flat_data[R_ACKNAK_LOG] = log_data;
    flat_data[R_ARB_WEIGHT0] = {weight_r[3], weight_r[2], weight_r[1], weight_r[0]};
    flat_data[R_ARB_WEIGHT1] = {weight_r[7], weight_r[6], weight_r[5], weight_r[4]};
    flat_data[R_ARB_WEIGHT2] = {16'd0, weight_r[9], weight_r[8]};
    flat_data[R_CONTAIN_CTRL] = {7'd0, uncor_en_r, 8'd0, presence_en_r, 1'b0};
    flat_data[R_CONTAIN_STATUS] = {23'd0, contained_r, 1'b0};
    flat_data[R_CONTAIN_REASON] = {16'd0, i_dpc_reason};

    rd_data = '0;
    for (int r = 0; r < FLAT_REGS; r++) begin
      rd_data = rd_data | ({32{dec_r.flat[r]}} & flat_data[r]);
    end

    for (int stack = 0; stack < STACK_DS; stack++) begin
      logic [STACK_REGS-1:0][31:0] stack_data;
      stack_data = '0;
      stack_data[0] = {30'd0, req_mode_r[stack]};
      stack_data[1] = {
        22'd0,
        i_bif_mode[stack+1],
        2'd0,
        acc_mode_r[stack],
        1'b0,
        i_bif_timeout[stack+1],
        refused_r[stack],
        busy_r[stack]
      };
      stack_data[2] = {req_p_r[stack].data, 4'd0, req_p_r[stack].hdr};
      stack_data[3] = {req_cpl_r[stack].data, 4'd0, req_cpl_r[stack].hdr};
      stack_data[4] = {acc_p_r[stack].data, 4'd0, acc_p_r[stack].hdr};
      stack_data[5] = {acc_cpl_r[stack].data, 4'd0, acc_cpl_r[stack].hdr};
      for (int r = 0; r < STACK_REGS; r++) begin
        rd_data = rd_data | ({32{dec_r.stack_hit[stack] && dec_r.stack_reg[r]}} & stack_data[r]);
      end
    end

    rd_data = rd_data | port_rd_data;
  end

  // Complete every transfer at once outside reset
  assign o_pready  = i_rst_n;
  assign o_pslverr = access && !dec_r.hit;
  assign o_prdata  = (rd_access && dec_r.hit) ? rd_data : '0;

  // Check a requested split and mode
  function automatic logic split_ok(bif_e mode, split_t p, split_t cpl);
    logic [17:0] sum;
    logic [12:0] hdr_sum;
    sum = 18'(p.hdr) + 18'(p.data) + 18'(cpl.hdr) + 18'(cpl.data);
    hdr_sum = 13'(p.hdr) + 13'(cpl.hdr);
    return (mode != bif_e'(2'd3)) && (sum <= 18'(SPLIT_SUM_MAX)) &&
        (hdr_sum <= 13'(SPLIT_HDR_MAX)) && (p.hdr >= 12'(SPLIT_HDR_MIN)) &&
        (cpl.hdr >= 12'(SPLIT_HDR_MIN)) && (p.data >= 16'(SPLIT_DATA_MIN)) &&
        (cpl.data >= 16'(SPLIT_DATA_MIN));
  endfunction

  always_comb begin
    for (int stack = 0; stack < STACK_DS; stack++) begin
      // Check the mode written with the apply, when the write carries one
      apply_mode[stack] = i_pstrb[0] ? bif_e'(i_pwdata[1:0]) : req_mode_r[stack];
      apply_request[stack] = ctrl_wr[stack] && i_pstrb[1] && i_pwdata[8];
      apply_accept[stack] = apply_request[stack] && !busy_r[stack] && i_switch_rst_n &&
          split_ok(apply_mode[stack], req_p_r[stack], req_cpl_r[stack]);
      apply_refuse[stack] = apply_request[stack] && !busy_r[stack] && !apply_accept[stack];

      // Clear BUSY when the sequence ends, or when a switch reset ends
      // The sequencer is held in a switch reset, which drops an apply pulse and cuts a running
      // sequence short while the stack takes the accepted mode, so BUSY waits for that reset.
      stack_done[stack] = busy_r[stack] && i_switch_rst_n && !i_bif_busy[stack+1] &&
          (bif_busy_r[stack] || !switch_rst_n_r);
    end
  end

  assign irq_status = {irq_stack_done_r, log_valid, irq_contain_r, irq_port_err};

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_fc_en_r <= 1'b1;
      acs_en_r <= KUS_EN_ACS;
      ct_en_r <= KUS_EN_CUT_THROUGH;
      ct_margin_r <= CT_MARGIN_RESET;
      replay_timer_r <= REPLAY_TIMER_RESET;
      acknak_latency_r <= ACKNAK_LATENCY_RESET;
      fc_init_period_r <= FC_INIT_PERIOD_RESET;
      fc_update_period_r <= FC_UPDATE_PERIOD_RESET;
      l1_idle_r <= L1_IDLE_RESET;
      bif_drain_limit_r <= BIF_DRAIN_LIMIT_RESET;
      irq_enable_r <= '0;
      weight_r <= {NUM_DESTS{WEIGHT_RESET}};
      presence_en_r <= '0;
      uncor_en_r <= '0;
    end else begin
      if (flat_wr[R_GLOBAL_CTRL]) begin
        if (i_pstrb[0]) begin
          scaled_fc_en_r <= i_pwdata[0];
          acs_en_r <= KUS_EN_ACS && i_pwdata[1];
          ct_en_r <= KUS_EN_CUT_THROUGH && i_pwdata[2];
        end
        if (i_pstrb[1]) ct_margin_r <= i_pwdata[12:8];
      end
      if (flat_wr[R_REPLAY_TIMER]) begin
        replay_timer_r <= merge({16'd0, replay_timer_r}, i_pwdata, wr_mask) [15:0];
      end
      if (flat_wr[R_ACKNAK_LATENCY]) begin
        acknak_latency_r <= merge({16'd0, acknak_latency_r}, i_pwdata, wr_mask) [15:0];
      end
      if (flat_wr[R_FC_INIT_PERIOD]) begin
        fc_init_period_r <= merge({16'd0, fc_init_period_r}, i_pwdata, wr_mask) [15:0];
      end
      if (flat_wr[R_FC_UPDATE_PERIOD]) begin
        fc_update_period_r <= merge({16'd0, fc_update_period_r}, i_pwdata, wr_mask) [15:0];
      end
      if (flat_wr[R_L1_IDLE]) begin
        l1_idle_r <= merge({16'd0, l1_idle_r}, i_pwdata, wr_mask) [15:0];
      end
      if (flat_wr[R_BIF_DRAIN_LIMIT]) begin
        bif_drain_limit_r <= merge({16'd0, bif_drain_limit_r}, i_pwdata, wr_mask) [15:0];
      end
      if (flat_wr[R_IRQ_ENABLE]) begin
        irq_enable_r <= merge({12'd0, irq_enable_r}, i_pwdata, wr_mask) [19:0];
      end
      if (flat_wr[R_ARB_WEIGHT0]) begin
        weight_r[3:0] <= merge(weight_r[3:0], i_pwdata, wr_mask);
      end
      if (flat_wr[R_ARB_WEIGHT1]) begin
        weight_r[7:4] <= merge(weight_r[7:4], i_pwdata, wr_mask);
      end
      if (flat_wr[R_ARB_WEIGHT2]) begin
        weight_r[9:8] <= merge({16'd0, weight_r[9:8]}, i_pwdata, wr_mask) [15:0];
      end
      if (flat_wr[R_CONTAIN_CTRL]) begin
        presence_en_r <= merge({23'd0, presence_en_r, 1'b0}, i_pwdata, wr_mask) [8:1];
        uncor_en_r <= merge({7'd0, uncor_en_r, 17'd0}, i_pwdata, wr_mask) [24:17];
      end
    end
  end

  // Containment pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dpc_trigger_r <= '0;
      dpc_release_r <= '0;
      contained_r   <= '0;
    end else begin
      dpc_trigger_r <= '0;
      dpc_release_r <= '0;
      contained_r   <= i_contained;
      if (flat_wr[R_CONTAIN_TRIGGER]) begin
        dpc_trigger_r <= i_pwdata[8:1] & wr_mask[8:1];
      end
      if (flat_wr[R_CONTAIN_RELEASE]) begin
        dpc_release_r <= i_pwdata[8:1] & wr_mask[8:1];
      end
    end
  end

  // Stack requests and applies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stack = 0; stack < STACK_DS; stack++) begin
        req_mode_r[stack] <= BIF_X16;
        req_p_r[stack] <= '{hdr: P_HDR_RESET, data: P_DATA_RESET};
        req_cpl_r[stack] <= '{hdr: CPL_HDR_RESET, data: CPL_DATA_RESET};
        acc_mode_r[stack] <= BIF_X16;
        acc_p_r[stack] <= '{hdr: P_HDR_RESET, data: P_DATA_RESET};
        acc_cpl_r[stack] <= '{hdr: CPL_HDR_RESET, data: CPL_DATA_RESET};
      end
      busy_r <= '0;
      refused_r <= '0;
      apply_r <= '0;
      bif_busy_r <= '0;
      switch_rst_n_r <= 1'b1;
    end else begin
      apply_r <= '0;
      switch_rst_n_r <= i_switch_rst_n;
      for (int stack = 0; stack < STACK_DS; stack++) begin
        bif_busy_r[stack] <= i_bif_busy[stack+1];
        if (ctrl_wr[stack] && i_pstrb[0]) begin
          req_mode_r[stack] <= bif_e'(i_pwdata[1:0]);
        end
        if (p_credit_wr[stack]) begin
          if (i_pstrb[0]) req_p_r[stack].hdr[7:2] <= i_pwdata[7:2];
          if (i_pstrb[1]) req_p_r[stack].hdr[11:8] <= i_pwdata[11:8];
          if (i_pstrb[2]) req_p_r[stack].data[7:2] <= i_pwdata[23:18];
          if (i_pstrb[3]) req_p_r[stack].data[15:8] <= i_pwdata[31:24];
        end
        if (cpl_credit_wr[stack]) begin
          if (i_pstrb[0]) req_cpl_r[stack].hdr[7:2] <= i_pwdata[7:2];
          if (i_pstrb[1]) req_cpl_r[stack].hdr[11:8] <= i_pwdata[11:8];
          if (i_pstrb[2]) req_cpl_r[stack].data[7:2] <= i_pwdata[23:18];
          if (i_pstrb[3]) req_cpl_r[stack].data[15:8] <= i_pwdata[31:24];
        end
        if (apply_accept[stack]) begin
          acc_mode_r[stack] <= apply_mode[stack];
          acc_p_r[stack] <= req_p_r[stack];
          acc_cpl_r[stack] <= req_cpl_r[stack];
          busy_r[stack] <= 1'b1;
          refused_r[stack] <= 1'b0;
          apply_r[stack] <= 1'b1;
        end else if (apply_refuse[stack]) begin
          refused_r[stack] <= 1'b1;
        end else if (stack_done[stack]) begin
          busy_r[stack] <= 1'b0;
        end
      end
    end
  end

  // Port error status, counters and the Ack and Nak log
  kus_csr_port u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_err_wr       (err_wr),
      .i_cnt_clear    (flat_wr[R_CNT_CLEAR]),
      .i_log_wr       (flat_wr[R_ACKNAK_LOG]),
      .i_pwdata       (i_pwdata),
      .i_wr_mask      (wr_mask),
      .i_port_hit     (dec_r.port_hit),
      .i_port_reg     (dec_r.port_reg),
      .o_rd_data      (port_rd_data),
      .o_log_data     (log_data),
      .o_log_valid    (log_valid),
      .o_port_err     (irq_port_err),
      .i_surprise_down(i_surprise_down),
      .i_dl_ev        (i_dl_ev),
      .i_tl_ev        (i_tl_ev),
      .i_rx_overflow  (i_rx_overflow)
  );

  // Interrupt sources
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_contain_r <= '0;
      irq_stack_done_r <= '0;
      irq_r <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_DS_PORTS; port++) begin
        if (i_contained[port] && !contained_r[port]) begin
          irq_contain_r[port] <= 1'b1;
        end else if (flat_wr[R_IRQ_STATUS] && wr_mask[9+port] && i_pwdata[9+port]) begin
          irq_contain_r[port] <= 1'b0;
        end
      end
      for (int stack = 0; stack < STACK_DS; stack++) begin
        if (stack_done[stack]) begin
          irq_stack_done_r[stack] <= 1'b1;
        end else if (flat_wr[R_IRQ_STATUS] && wr_mask[18+stack] && i_pwdata[18+stack]) begin
          irq_stack_done_r[stack] <= 1'b0;
        end
      end
      irq_r <= |(irq_status & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Hand-off to the other units
  always_comb begin
    o_csr_dl.replay_timer = replay_timer_r;
    o_csr_dl.acknak_timer = acknak_latency_r;
    o_csr_dl.fc_init_period = fc_init_period_r;
    o_csr_dl.fc_update_period = fc_update_period_r;
    o_csr_dl.l1_idle = l1_idle_r;
    o_csr_dl.scaled_fc_en = scaled_fc_en_r;
    o_csr_dl.ct_enable = ct_en_r;
    o_csr_dl.ct_margin = ct_margin_r;

    o_csr_stack[0].bif_mode = BIF_X16;
    o_csr_stack[0].bif_apply = 1'b0;
    o_csr_stack[0].p_hdr = P_HDR_RESET;
    o_csr_stack[0].p_data = P_DATA_RESET;
    o_csr_stack[0].cpl_hdr = CPL_HDR_RESET;
    o_csr_stack[0].cpl_data = CPL_DATA_RESET;
    for (int stack = 0; stack < STACK_DS; stack++) begin
      o_csr_stack[stack+1].bif_mode = acc_mode_r[stack];
      o_csr_stack[stack+1].bif_apply = apply_r[stack];
      o_csr_stack[stack+1].p_hdr = acc_p_r[stack].hdr;
      o_csr_stack[stack+1].p_data = acc_p_r[stack].data;
      o_csr_stack[stack+1].cpl_hdr = acc_cpl_r[stack].hdr;
      o_csr_stack[stack+1].cpl_data = acc_cpl_r[stack].data;
    end

    for (int port = 0; port < NUM_DESTS; port++) begin
      o_weight[port] = (weight_r[port] == 8'd0) ? 8'd1 : weight_r[port];
    end
  end

  assign o_acs_global_en = acs_en_r;
  assign o_dpc_trigger = dpc_trigger_r;
  assign o_dpc_release = dpc_release_r;
  assign o_dpc_presence_en = presence_en_r;
  assign o_dpc_uncor_en = uncor_en_r;
  assign o_bif_drain_limit = bif_drain_limit_r;

  // No transfer completes in reset
  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_pready;
  endproperty
  assert property (p_no_ready_in_reset);

  // Error only in an access phase
  property p_error_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable;
  endproperty
  assert property (p_error_in_access);

  // At most one register decoded
  property p_decode_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $onehot0(
        {dec_r.flat, dec_r.stack_hit, dec_r.port_hit}
    );
  endproperty
  assert property (p_decode_onehot);

  // An apply pulse always follows an accepted request
  property p_apply_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) apply_accept[0] |=> apply_r[0] && busy_r[0];
  endproperty
  assert property (p_apply_pulse);

  // BUSY and the sequencer agree outside a switch reset
  for (genvar stack = 0; stack < STACK_DS; stack++) begin : g_busy_checks
    a_busy_covers_sequence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_bif_busy[stack+1] |-> busy_r[stack]);

    a_busy_has_sequence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_switch_rst_n && switch_rst_n_r && busy_r[stack] && !apply_r[stack] |->
            i_bif_busy[stack+1] || bif_busy_r[stack]);
  end

endmodule
