// Local port executor

module kus_cfg_exec
  import kus_pkg::*;
  import kus_cfg_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // local sink
    input  logic                               i_req_valid,
    input  loc_req_t                           i_req,
    output logic                               o_req_pop,
    // UR requests drained from egress FIFOs
    input  logic         [          2:0]       i_ur_valid,
    input  tlp_hdr_t     [          2:0]       i_ur_hdr,
    output logic         [          2:0]       o_ur_ready,
    // messages the switch makes
    input  logic                               i_gen_valid,
    input  gen_req_t                           i_gen,
    output logic                               o_gen_take,
    // bridge state
    input  rt_snapshot_t                       i_snapshot,
    input  bdf_t         [NUM_PORTS-1:0]       i_bridge_id,
    input  logic         [NUM_PORTS-1:0][63:0] i_msi_addr,
    input  logic         [NUM_PORTS-1:0][15:0] i_msi_data,
    input  logic         [NUM_PORTS-1:0][ 9:0] i_spl,
    // bridge register access
    output logic         [NUM_PORTS-1:0]       o_rd_en,
    output logic         [NUM_PORTS-1:0]       o_wr_en,
    output reg_addr_t                          o_addr,
    output logic         [          3:0]       o_be,
    output logic         [         31:0]       o_wdata,
    input  logic         [NUM_PORTS-1:0][31:0] i_rd_data,
    // side effects
    output logic                               o_capture_id,
    output bdf_t                               o_captured_id,
    output logic                               o_spl_capture,
    output logic         [          9:0]       o_spl_captured,
    output logic                               o_pme_turn_off,
    output logic                               o_pme_ack,
    output port_t                              o_pme_ack_port,
    output logic         [NUM_PORTS-1:0]       o_sys_err_rcvd,
    output logic         [NUM_PORTS-1:0]       o_local_ur,
    output logic         [NUM_PORTS-1:0]       o_as_nak_rcvd,
    // local buffer
    output logic                               o_alloc,
    input  logic                               i_alloc_ok,
    input  hid_t                               i_alloc_hid,
    output logic                               o_wr_en_buf,
    output hid_t                               o_wr_hid,
    output tlp_hdr_t                           o_wr_hdr,
    output logic         [         31:0]       o_wr_data,
    output rt_dec_t                            o_wr_dec,
    output logic                               o_drop_valid,
    output hid_t                               o_drop_hid
);

  localparam int NSRC = 5;
  localparam int SRC_SINK = 0;
  localparam int SRC_GEN = 4;
  localparam int HOLD_CYCLES = 6;

  // Job sources
  typedef enum logic [1:0] {
    JOB_SINK = 2'd0,
    JOB_UR   = 2'd1,
    JOB_GEN  = 2'd2
  } job_e;

  // What a job produces
  typedef enum logic [2:0] {
    OUT_NONE = 3'd0,
    OUT_CPL  = 3'd1,
    OUT_CPLD = 3'd2,
    OUT_GEN  = 3'd3,
    OUT_DROP = 3'd4
  } out_e;

  typedef struct packed {
    job_e kind;
    tlp_hdr_t hdr;
    logic [31:0] data;
    disp_e disp;
    port_t src_port;
    gen_req_t gen;
    hid_t hid;
    logic needs_out;
    logic internal;
    logic exists;
    port_t target;
    port_t req_port;
    logic req_lost;
  } job_t;

  // Where a drained request's completion goes
  typedef struct packed {
    port_t port;
    logic  lost;
  } req_route_t;

  typedef struct packed {
    out_e out;
    tlp_hdr_t hdr;
    hid_t hid;
    port_t dest;
    port_t target;
    logic [2:0] status;
    bdf_t cpl_id;
    gen_req_t gen;
  } build_t;

  // TLP as it is written to the local buffer
  typedef struct packed {
    tlp_hdr_t hdr;
    logic [31:0] data;
    logic read;
    port_t target;
    hid_t hid;
    port_t dest;
    cls_e cls;
  } out_t;

  logic       [NSRC-1:0]           src_valid;
  logic       [NSRC-1:0]           src_needs;
  logic       [NSRC-1:0]           src_eligible;
  logic       [NSRC-1:0]           after_r;
  logic       [NSRC-1:0]           after_nxt;
  logic       [NSRC-1:0][NSRC-1:0] beats;
  logic       [NSRC-1:0]           pick;
  logic       [NSRC-1:0]           grant;
  logic                            issue;
  logic                            run_r;
  logic                            sink_needs;
  logic                            sink_write;
  logic                            sink_internal;
  logic                            sink_exists;
  port_t                           sink_target;
  req_route_t [     2:0]           ur_route;
  logic       [     2:0]           hold_r;
  job_t                            job_nxt;
  logic                            job_valid_r;
  job_t                            job_r;
  logic       [     1:0]           job_type_hi;
  port_t                           job_src;
  build_t                          build_nxt;
  logic                            build_valid_r;
  build_t                          build_r;
  out_t                            out_nxt;
  logic                            out_valid_r;
  out_t                            out_r;

  // Pad the per-bridge inputs to every value of a port number, so no index passes their end
  localparam int PADDED = 16;
  bdf_t [PADDED-1:0]       id_pad;
  logic [PADDED-1:0][63:0] msi_addr_pad;
  logic [PADDED-1:0][15:0] msi_data_pad;
  logic [PADDED-1:0][ 9:0] spl_pad;
  logic [PADDED-1:0][31:0] rd_data_pad;
  logic [PADDED-1:0]       present_pad;

  always_comb begin
    id_pad       = '0;
    msi_addr_pad = '0;
    msi_data_pad = '0;
    spl_pad      = '0;
    rd_data_pad  = '0;
    present_pad  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      id_pad[p]       = i_bridge_id[p];
      msi_addr_pad[p] = i_msi_addr[p];
      msi_data_pad[p] = i_msi_data[p];
      spl_pad[p]      = i_spl[p];
      rd_data_pad[p]  = i_rd_data[p];
      present_pad[p]  = i_snapshot[p].present;
    end
  end

  // Find the downstream bridge whose bus range holds the Requester bus of a drained request
  // Bridge 0's Secondary Bus Reset returns every downstream bridge to bus 0 while their requests
  // are still drained, so a Requester inside bridge 0's range that no downstream bridge holds is
  // lost and its completion has nowhere to go.
  function automatic req_route_t route_requester(tlp_hdr_t hdr, rt_snapshot_t snapshot);
    req_route_t       route;
    logic       [7:0] req_bus;
    logic             below;
    req_bus = hdr_byte(hdr, 4);
    route   = '0;
    below   = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 1; p--) begin
      if (snapshot[p].present && req_bus >= snapshot[p].sec_bus
          && req_bus <= snapshot[p].sub_bus) begin
        route.port = port_t'(p);
        below      = 1'b1;
      end
    end
    route.lost = !below && (req_bus >= snapshot[0].sec_bus) && (req_bus <= snapshot[0].sub_bus)
        && (snapshot[0].sec_bus != 8'd0);
    return route;
  endfunction

  // Decide whether a sink request needs a local buffer entry
  assign sink_needs = i_req.np;
  assign sink_write = i_req.cfg_write;

  // Decode the sink request against the snapshot while it is picked
  // Type 1 for the internal bus arrives as Type 0 once converted, so the bus tells them apart.
  // Routing sends no Type 1 here while bridge 0's Secondary Bus Number is 0, so bus 0 is then the
  // upstream bus.
  always_comb begin
    logic  [4:0] tlp_type;
    logic  [7:0] bus;
    logic  [4:0] dev;
    logic  [2:0] func;
    port_t       ds_port;

    tlp_type = hdr_type(i_req.hdr);
    bus = hdr_byte(i_req.hdr, 8);
    dev = i_req.hdr[79:75];
    func = i_req.hdr[74:72];
    ds_port = port_t'({1'b0, dev[2:0]} + 4'd1);
    sink_internal = (tlp_type == TYPE_CFG1)
        || ((bus == i_snapshot[0].sec_bus) && (i_snapshot[0].sec_bus != 8'd0));
    sink_target = sink_internal ? ds_port : port_t'(0);
    sink_exists = (func == '0) && (!sink_internal || ((dev < 5'd8) && present_pad[ds_port]));
  end

  // Route each drained request while it waits
  for (genvar c = 0; c < 3; c++) begin : g_ur_route
    assign ur_route[c] = route_requester(i_ur_hdr[c], i_snapshot);
  end

  // Find the eligible sources
  // A configuration write holds back later sink requests until the bridges and the snapshot show
  // its effect, so that requests execute strictly one after the other.
  always_comb begin
    src_valid    = '0;
    src_needs    = '0;
    src_valid[0] = i_req_valid && (hold_r == '0);
    src_needs[0] = sink_needs;
    for (int c = 0; c < 3; c++) begin
      src_valid[1+c] = i_ur_valid[c];
      src_needs[1+c] = 1'b1;
    end
    src_valid[SRC_GEN] = i_gen_valid;
    src_needs[SRC_GEN] = 1'b1;
    src_valid          = src_valid & {NSRC{run_r}};
    src_eligible       = src_valid & (~src_needs | {NSRC{i_alloc_ok}});
  end

  // Pick one job per cycle in round robin
  // The grants leave the unit as pops and readies in the cycle of the request, so the pick is a
  // priority matrix, one AND-OR level over the requests. A source beats another that lies before
  // the pointer, and the lower of two on the same side. The pick assumes a free local buffer
  // entry, and i_alloc_ok selects it only at the end, because without one only a posted sink
  // request can go.
  always_comb begin
    for (int j = 0; j < NSRC; j++) begin
      for (int i = 0; i < NSRC; i++) begin
        beats[j][i] = (j != i) && ((after_r[j] && !after_r[i])
            || ((after_r[j] == after_r[i]) && (j < i)));
      end
    end
    for (int i = 0; i < NSRC; i++) begin
      logic blocked;
      blocked = 1'b0;
      for (int j = 0; j < NSRC; j++) begin
        blocked = blocked || (src_valid[j] && beats[j][i]);
      end
      pick[i] = src_valid[i] && !blocked;
    end
    grant = i_alloc_ok ? pick : NSRC'(src_valid[SRC_SINK] && !sink_needs) << SRC_SINK;
  end

  // Move the pointer past the winner
  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int i = 0; i < NSRC; i++) begin
      after_nxt[i] = passed;
      passed       = passed || grant[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '1;
    end else if (issue) begin
      after_r <= after_nxt;
    end
  end

  assign issue      = |grant;
  assign o_req_pop  = grant[SRC_SINK];
  assign o_ur_ready = grant[3:1] & {3{i_rst_n}};
  assign o_gen_take = grant[SRC_GEN];
  assign o_alloc    = i_alloc_ok && |(pick & src_needs);

  // Select the picked job with AND-OR over the one-hot grant
  // The selects are as wide as a header, and AND-OR keeps them one level deep. It also keeps
  // synthesis from sharing one set of route compares behind the header select.
  always_comb begin
    job_nxt           = '0;
    job_nxt.kind      = grant[SRC_GEN] ? JOB_GEN : (grant[SRC_SINK] ? JOB_SINK : JOB_UR);
    job_nxt.hid       = i_alloc_hid;
    job_nxt.needs_out = |(grant & src_needs);
    job_nxt.gen       = i_gen;
    job_nxt.hdr       = {$bits(tlp_hdr_t) {grant[SRC_SINK]}} & i_req.hdr;
    job_nxt.data      = {32{grant[SRC_SINK]}} & i_req.data;
    job_nxt.disp      = grant[SRC_SINK] ? i_req.disp : DISP_UR;
    job_nxt.src_port  = {$bits(port_t) {grant[SRC_SINK]}} & i_req.src_port;
    job_nxt.internal  = grant[SRC_SINK] && sink_internal;
    job_nxt.exists    = grant[SRC_SINK] && sink_exists;
    job_nxt.target    = {$bits(port_t) {grant[SRC_SINK]}} & sink_target;
    for (int c = 0; c < 3; c++) begin
      job_nxt.hdr      = job_nxt.hdr | ({$bits(tlp_hdr_t) {grant[1+c]}} & i_ur_hdr[c]);
      job_nxt.req_port = job_nxt.req_port | ({$bits(port_t) {grant[1+c]}} & ur_route[c].port);
      job_nxt.req_lost = job_nxt.req_lost || (grant[1+c] && ur_route[c].lost);
    end
  end

  // Pick nothing in the cycle after reset, so no grant depends on the reset input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      hold_r      <= '0;
    end else begin
      job_valid_r <= issue;
      if (grant[SRC_SINK] && sink_write) begin
        hold_r <= 3'(HOLD_CYCLES);
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 3'd1;
      end
    end
  end

  // Load the job register every cycle, as job_valid_r qualifies it, to keep the grant off its
  // enable
  always_ff @(posedge i_clk) begin
    job_r <= job_nxt;
  end

  assign job_type_hi = job_r.hdr[4:3];
  assign job_src     = (job_r.src_port < port_t'(NUM_PORTS)) ? job_r.src_port : port_t'(0);

  // Decode the job
  always_comb begin
    logic [4:0] tlp_type;
    logic [7:0] bus;
    logic [4:0] dev;
    logic       is_cfg;

    tlp_type = hdr_type(job_r.hdr);
    bus = hdr_byte(job_r.hdr, 8);
    dev = job_r.hdr[79:75];
    is_cfg = (tlp_type == TYPE_CFG0 || tlp_type == TYPE_CFG1) && (job_r.disp == DISP_LOCAL);

    build_nxt = '0;
    build_nxt.hdr = job_r.hdr;
    build_nxt.hid = job_r.hid;
    build_nxt.gen = job_r.gen;
    build_nxt.target = job_r.target;
    build_nxt.dest = job_src;
    build_nxt.cpl_id = id_pad[job_src];
    build_nxt.status = CPL_UR;
    build_nxt.out = OUT_NONE;

    case (job_r.kind)
      JOB_SINK: begin
        if (tlp_class(job_r.hdr) == CLS_NP) begin
          build_nxt.out = OUT_CPL;
          if (job_r.disp == DISP_CA) begin
            build_nxt.status = CPL_CA;
          end else if (is_cfg && job_r.exists) begin
            build_nxt.status = CPL_SC;
            build_nxt.cpl_id = id_pad[job_r.target];
            // A Type 0 write to bridge 0 completes with the ID it captures
            if (!job_r.internal && hdr_has_data(job_r.hdr)) begin
              build_nxt.cpl_id = {bus, dev, 3'b000};
            end
            build_nxt.out = hdr_has_data(job_r.hdr) ? OUT_CPL : OUT_CPLD;
          end
        end
      end
      JOB_UR: begin
        build_nxt.out    = job_r.req_lost ? OUT_DROP : OUT_CPL;
        build_nxt.dest   = job_r.req_port;
        build_nxt.cpl_id = id_pad[job_r.req_port];
      end
      default: begin
        build_nxt.out  = OUT_GEN;
        build_nxt.dest = port_t'(0);
        if ((job_r.gen.kind == GEN_SSPL) || (job_r.gen.kind == GEN_AS_NAK)) begin
          build_nxt.dest = job_r.gen.port;
        end
      end
    endcase
  end

  // Access the bridge and act on messages for the switch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_valid_r  <= 1'b0;
      o_rd_en        <= '0;
      o_wr_en        <= '0;
      o_capture_id   <= 1'b0;
      o_spl_capture  <= 1'b0;
      o_pme_turn_off <= 1'b0;
      o_pme_ack      <= 1'b0;
      o_sys_err_rcvd <= '0;
      o_local_ur     <= '0;
      o_as_nak_rcvd  <= '0;
    end else begin
      logic       sink_job;
      logic       message;
      logic [7:0] code;
      logic       from_up;
      logic       access;

      sink_job = job_valid_r && (job_r.kind == JOB_SINK);
      message  = sink_job && (job_type_hi == TYPE_MSG_HI);
      code     = hdr_msg_code(job_r.hdr);
      from_up  = (job_src == port_t'(0));
      access   = sink_job && (build_nxt.status == CPL_SC);

      build_valid_r <= job_valid_r;
      o_rd_en       <= '0;
      o_wr_en       <= '0;
      if (access) begin
        o_rd_en[build_nxt.target] <= !hdr_has_data(job_r.hdr);
        o_wr_en[build_nxt.target] <= hdr_has_data(job_r.hdr);
      end
      o_capture_id   <= access && hdr_has_data(job_r.hdr) && (build_nxt.target == port_t'(0));
      o_spl_capture  <= message && from_up && (code == MSG_SET_SLOT_POWER);
      o_pme_turn_off <= message && from_up && (code == MSG_PME_TURN_OFF);
      o_pme_ack      <= message && !from_up && (code == MSG_PME_TO_ACK);
      o_sys_err_rcvd <= '0;
      o_local_ur     <= '0;
      if (message && !from_up && ((code == MSG_ERR_NONFATAL) || (code == MSG_ERR_FATAL))) begin
        o_sys_err_rcvd[job_src] <= 1'b1;
      end
      if (message && (code == MSG_VENDOR_0)) begin
        o_local_ur[job_src] <= 1'b1;
      end

      // Log an ID-routed message for a function the switch does not have as UR
      if (message && from_up && (job_r.hdr[2:0] == MSG_RT_ID) && !job_r.exists) begin
        o_local_ur[0] <= 1'b1;
      end
      o_as_nak_rcvd <= '0;
      if (message && (job_r.hdr[2:0] == MSG_RT_LOCAL) && (code == MSG_PM_AS_NAK)) begin
        o_as_nak_rcvd[job_src] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_valid_r) begin
      build_r        <= build_nxt;
      o_addr         <= {job_r.hdr[83:80], job_r.hdr[95:90]};
      o_be           <= hdr_first_be(job_r.hdr);
      o_wdata        <= job_r.data;
      o_captured_id  <= {hdr_byte(job_r.hdr, 8), job_r.hdr[79:75], 3'b000};
      o_spl_captured <= job_r.data[9:0];
      o_pme_ack_port <= job_src;
    end
  end

  // Build the TLP while the bridge read data arrive
  // The message fields of the bridges are taken here, a cycle ahead of the buffer write, so that
  // no bridge input reaches the buffer header without a register. Message Address and Data are
  // stable while MSI is enabled, so the earlier sample sees the same values.
  always_comb begin
    tlp_hdr_t        hdr;
    logic     [31:0] data;
    logic     [63:0] addr;
    bdf_t            req_id;
    cls_e            cls;

    hdr    = '0;
    data   = '0;
    cls    = CLS_P;
    req_id = id_pad[build_r.gen.port];
    addr   = msi_addr_pad[build_r.gen.port];

    case (build_r.out)
      OUT_CPL, OUT_CPLD: begin
        cls        = CLS_CPL;
        hdr[7:0]   = (build_r.out == OUT_CPLD) ? 8'h4A : 8'h0A;
        hdr[15:8]  = build_r.hdr[15:8] & 8'hFC;
        hdr[21:20] = build_r.hdr[21:20];
        hdr[31:24] = (build_r.out == OUT_CPLD) ? 8'd1 : 8'd0;
        hdr[39:32] = build_r.cpl_id[15:8];
        hdr[47:40] = build_r.cpl_id[7:0];
        hdr[55:53] = build_r.status;
        hdr[63:56] = 8'd4;
        hdr[79:64] = build_r.hdr[47:32];
        hdr[87:80] = build_r.hdr[55:48];
      end
      default: begin
        hdr[39:32] = req_id[15:8];
        hdr[47:40] = req_id[7:0];
        case (build_r.gen.kind)
          GEN_MSI: begin
            hdr[63:56] = 8'h0F;
            hdr[31:24] = 8'd1;
            if (addr[63:32] == '0) begin
              hdr[7:0]   = {FMT_3DW_D, TYPE_MEM};
              hdr[95:64] = {addr[7:0], addr[15:8], addr[23:16], addr[31:24]};
            end else begin
              hdr[7:0]    = {FMT_4DW_D, TYPE_MEM};
              hdr[95:64]  = {addr[39:32], addr[47:40], addr[55:48], addr[63:56]};
              hdr[127:96] = {addr[7:0], addr[15:8], addr[23:16], addr[31:24]};
            end
            data = {16'h0000, msi_data_pad[build_r.gen.port]};
          end
          GEN_SSPL: begin
            hdr[7:0]   = {FMT_4DW_D, TYPE_MSG_HI, MSG_RT_LOCAL};
            hdr[31:24] = 8'd1;
            hdr[63:56] = MSG_SET_SLOT_POWER;
            data       = {22'h0, spl_pad[build_r.gen.port]};
          end
          GEN_AS_NAK: begin
            hdr[7:0]   = {FMT_4DW, TYPE_MSG_HI, MSG_RT_LOCAL};
            hdr[63:56] = MSG_PM_AS_NAK;
          end
          GEN_PME_ACK: begin
            hdr[7:0]   = {FMT_4DW, TYPE_MSG_HI, MSG_RT_GATHER};
            hdr[63:56] = MSG_PME_TO_ACK;
          end
          GEN_ERR_COR: begin
            hdr[7:0]   = {FMT_4DW, TYPE_MSG_HI, MSG_RT_RC};
            hdr[63:56] = MSG_ERR_COR;
          end
          GEN_ERR_NONFATAL: begin
            hdr[7:0]   = {FMT_4DW, TYPE_MSG_HI, MSG_RT_RC};
            hdr[63:56] = MSG_ERR_NONFATAL;
          end
          default: begin
            hdr[7:0]   = {FMT_4DW, TYPE_MSG_HI, MSG_RT_RC};
            hdr[63:56] = MSG_ERR_FATAL;
          end
        endcase
      end
    endcase

    out_nxt        = '0;
    out_nxt.hdr    = hdr;
    out_nxt.data   = data;
    out_nxt.read   = (build_r.out == OUT_CPLD);
    out_nxt.target = build_r.target;
    out_nxt.hid    = build_r.hid;
    out_nxt.dest   = build_r.dest;
    out_nxt.cls    = cls;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= build_valid_r && (build_r.out != OUT_NONE) && (build_r.out != OUT_DROP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_valid_r) begin
      out_r <= out_nxt;
    end
  end

  // Write the TLP and its decision, with the register DW of a read
  always_comb begin
    o_wr_en_buf       = out_valid_r;
    o_wr_hid          = out_r.hid;
    o_wr_hdr          = out_r.hdr;
    o_wr_data         = out_r.read ? rd_data_pad[out_r.target] : out_r.data;
    o_wr_dec          = '0;
    o_wr_dec.hid      = out_r.hid;
    o_wr_dec.dest     = out_r.dest;
    o_wr_dec.cls      = out_r.cls;
    o_wr_dec.disp     = DISP_FWD;
    o_wr_dec.ro       = hdr_ro(out_r.hdr);
    o_wr_dec.ido      = hdr_ido(out_r.hdr);
    o_wr_dec.order_id = hdr_id_b45(out_r.hdr);
    o_wr_dec.data_cr  = 8'(hdr_has_data(out_r.hdr));
    o_wr_dec.segs     = segs_t'(1);
  end

  // Release the entry of a dropped completion
  assign o_drop_valid = build_valid_r && (build_r.out == OUT_DROP);
  assign o_drop_hid   = build_r.hid;

  // Assertions
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~src_eligible) == '0);

  a_grant_when_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue == (|src_eligible));

  a_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_alloc_ok);

  a_output_had_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      build_valid_r && (build_r.out != OUT_NONE) |-> $past(
      job_r.needs_out, 1
  ));

  a_single_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_en | o_wr_en));

  for (genvar c = 0; c < 3; c++) begin : g_ur_assert
    a_ur_hdr_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ur_valid[c] && !o_ur_ready[c] |=> i_ur_valid[c] && $stable(
        i_ur_hdr[c]
    ));
  end

  a_src_port_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> i_req.src_port < port_t'(NUM_PORTS));

endmodule
