// Routing pipeline

module kus_route
  import kus_pkg::*;
  import kus_route_pkg::*;
#(
    parameter int STACK = 1,
    parameter bit KUS_EN_ACS = 1'b1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_rq_valid,
    input  rq_entry_t                    i_rq,
    output logic                         o_rq_ready,
    input  rt_snapshot_t                 i_snapshot,
    input  port_state_t  [NUM_DESTS-1:0] i_port_state,
    output logic                         o_dec_valid,
    output rt_dec_t                      o_dec,
    input  logic                         i_dec_ready,
    output tl_ev_t       [          3:0] o_tl_ev
);

  localparam int NB = NUM_PORTS;
  localparam int STAGES = 5;

  // Pipeline registers
  logic    [STAGES-1:1] valid_r;
  logic    [  STAGES:1] stage_en;
  st1_t                 st1_r;
  st1_t                 st1_nxt;
  st2_t                 st2_r;
  st2_t                 st2_nxt;
  st3_t                 st3_r;
  st3_t                 st3_nxt;
  st4_t                 st4_r;
  st4_t                 st4_nxt;
  rt_dec_t              dec_nxt;
  logic                 dec_take;
  logic                 out_ready;
  tl_ev_t               ev_nxt;
  tl_ev_t  [       3:0] tl_ev_r;

  // First set bit among the downstream bridges, as a port number
  function automatic port_t first_port(bridge_mask_t mask);
    port_t port;
    port = '0;
    for (int b = NB - 1; b >= 1; b--) begin
      if (mask[b]) begin
        port = port_t'(b);
      end
    end
    return port;
  endfunction

  // Stall only where a stage holds a decision that cannot move on
  // The last stage is a skid buffer, so that i_dec_ready drives its registers alone and the stall
  // of the earlier stages starts from its registered ready.
  assign stage_en[STAGES] = out_ready;
  for (genvar k = 1; k < STAGES; k++) begin : g_stage_en
    assign stage_en[k] = !valid_r[k] || stage_en[k+1];
  end

  // Take nothing while in reset, and take a request in the first cycle after it
  assign o_rq_ready = stage_en[1] && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (stage_en[1]) begin
        valid_r[1] <= i_rq_valid;
      end
      for (int k = 2; k < STAGES; k++) begin
        if (stage_en[k]) begin
          valid_r[k] <= valid_r[k-1];
        end
      end
    end
  end

  // Stage 1: decode the header
  always_comb begin
    logic  [ 4:0] tlp_type;
    logic  [10:0] pay_dw;
    logic  [10:0] frame_dw;
    logic  [63:0] addr;
    logic  [ 7:0] tgt_bus;
    logic  [ 4:0] tgt_dev;
    port_t        ing_port;

    tlp_type = hdr_type(i_rq.hdr);
    addr     = hdr_addr(i_rq.hdr);
    tgt_bus  = hdr_byte(i_rq.hdr, 8);
    tgt_dev  = i_rq.hdr[8*9+3+:5];
    ing_port = slot_port(stack_t'(STACK), i_rq.slot);

    // Count payload and frame size
    pay_dw   = '0;
    if (hdr_has_data(i_rq.hdr)) begin
      pay_dw = (hdr_length(i_rq.hdr) == '0) ? 11'd1024 : {1'b0, hdr_length(i_rq.hdr)};
    end
    frame_dw = pay_dw + 11'(hdr_dws(i_rq.hdr)) + 11'(hdr_td(i_rq.hdr)) + 11'd2;

    st1_nxt = '0;
    st1_nxt.carry.hid = i_rq.hid;
    st1_nxt.carry.slot = i_rq.slot;
    st1_nxt.carry.cls = tlp_class(i_rq.hdr);
    st1_nxt.carry.ro = hdr_ro(i_rq.hdr);
    st1_nxt.carry.ido = hdr_ido(i_rq.hdr);
    st1_nxt.carry.order_id = hdr_id_b45(i_rq.hdr);
    st1_nxt.carry.data_cr = 8'((pay_dw + 11'd3) >> 2);
    st1_nxt.carry.segs = segs_t'((frame_dw + 11'd7) >> 3);
    st1_nxt.carry.from_up = (ing_port == port_t'(0));
    st1_nxt.carry.ing_mask = bridge_mask_t'(1) << ing_port;
    st1_nxt.carry.msg_rt = tlp_type[2:0];
    st1_nxt.carry.dev_nonzero = (tgt_dev != '0);
    st1_nxt.carry.at_nonzero = (i_rq.hdr[19:18] != 2'b00) && (tlp_type[4:3] != TYPE_MSG_HI);
    st1_nxt.carry.addr_msg = (tlp_type == {TYPE_MSG_HI, MSG_RT_ADDR});
    st1_nxt.carry.locked = (tlp_type == TYPE_MEM_LK);
    st1_nxt.carry.err_msg = (hdr_msg_code(i_rq.hdr) == MSG_ERR_COR) ||
        (hdr_msg_code(i_rq.hdr) == MSG_ERR_NONFATAL) || (hdr_msg_code(i_rq.hdr) == MSG_ERR_FATAL);
    st1_nxt.carry.sys_err_msg = (tlp_type == {TYPE_MSG_HI, MSG_RT_RC}) &&
        ((hdr_msg_code(i_rq.hdr) == MSG_ERR_NONFATAL) || (hdr_msg_code(i_rq.hdr) == MSG_ERR_FATAL));
    st1_nxt.carry.pme_turn_off = (hdr_msg_code(i_rq.hdr) == MSG_PME_TURN_OFF);
    st1_nxt.addr_hi = addr[63:32];
    st1_nxt.addr_lo = addr[31:0];
    st1_nxt.tgt_bus = tgt_bus;
    st1_nxt.req_bus = hdr_byte(i_rq.hdr, 4);

    // Classify by Type
    if (tlp_type[4:3] == TYPE_MSG_HI) begin
      case (tlp_type[2:0])
        MSG_RT_ADDR: st1_nxt.carry.kind = KIND_MEM;
        MSG_RT_ID:   st1_nxt.carry.kind = KIND_MSG_ID;
        default:     st1_nxt.carry.kind = KIND_MSG_IMPL;
      endcase
    end else begin
      case (tlp_type)
        TYPE_MEM, TYPE_MEM_LK, TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: st1_nxt.carry.kind = KIND_MEM;
        TYPE_IO: st1_nxt.carry.kind = KIND_IO;
        TYPE_CFG0: st1_nxt.carry.kind = KIND_CFG0;
        TYPE_CFG1: st1_nxt.carry.kind = KIND_CFG1;
        TYPE_CPL, TYPE_CPL_LK: st1_nxt.carry.kind = KIND_CPL;
        default: st1_nxt.carry.kind = KIND_OTHER;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_en[1]) begin
      st1_r <= st1_nxt;
    end
  end

  // Stage 2: compare against the snapshot
  // This is the only stage that reads i_snapshot, so every decision sees one version of it.
  always_comb begin
    logic        is_io;
    logic [ 7:0] ing_sec;
    logic [ 7:0] ing_sub;
    logic        ing_bm;
    logic [ 4:0] ing_acs;
    logic        ing_serr;
    logic [31:0] base_lo;
    logic [31:0] limit_lo;

    is_io           = (st1_r.carry.kind == KIND_IO);
    ing_sec         = '0;
    ing_sub         = '0;
    ing_bm          = 1'b0;
    ing_acs         = '0;
    ing_serr        = 1'b0;

    st2_nxt         = '0;
    st2_nxt.carry   = st1_r.carry;
    st2_nxt.hi_zero = (st1_r.addr_hi == '0);

    for (int b = 0; b < NB; b++) begin
      base_lo = is_io ? i_snapshot[b].io_base : i_snapshot[b].mem_base;
      limit_lo = is_io ? i_snapshot[b].io_limit : i_snapshot[b].mem_limit;
      // Compare the window in halves of 16 bits, joined in the next stage, to keep a 32-bit
      // compare after the window select out of one cycle
      st2_nxt.win_hi_gt_base[b] = (st1_r.addr_lo[31:16] > base_lo[31:16]);
      st2_nxt.win_hi_eq_base[b] = (st1_r.addr_lo[31:16] == base_lo[31:16]);
      st2_nxt.win_lo_ge_base[b] = (st1_r.addr_lo[15:0] >= base_lo[15:0]);
      st2_nxt.win_hi_lt_limit[b] = (st1_r.addr_lo[31:16] < limit_lo[31:16]);
      st2_nxt.win_hi_eq_limit[b] = (st1_r.addr_lo[31:16] == limit_lo[31:16]);
      st2_nxt.win_lo_le_limit[b] = (st1_r.addr_lo[15:0] <= limit_lo[15:0]);
      st2_nxt.pref_hi_gt[b] = (st1_r.addr_hi > i_snapshot[b].pref_base[63:32]);
      st2_nxt.pref_hi_eq_base[b] = (st1_r.addr_hi == i_snapshot[b].pref_base[63:32]);
      st2_nxt.pref_lo_ge[b] = (st1_r.addr_lo >= i_snapshot[b].pref_base[31:0]);
      st2_nxt.pref_hi_lt[b] = (st1_r.addr_hi < i_snapshot[b].pref_limit[63:32]);
      st2_nxt.pref_hi_eq_limit[b] = (st1_r.addr_hi == i_snapshot[b].pref_limit[63:32]);
      st2_nxt.pref_lo_le[b] = (st1_r.addr_lo <= i_snapshot[b].pref_limit[31:0]);
      st2_nxt.tgt_eq_sec[b] = (st1_r.tgt_bus == i_snapshot[b].sec_bus);
      // A bridge with Secondary Bus Number 0 is not enumerated and holds no bus
      st2_nxt.tgt_ge_sec[b]       = (st1_r.tgt_bus >= i_snapshot[b].sec_bus) &&
          (i_snapshot[b].sec_bus != 8'd0);
      st2_nxt.tgt_le_sub[b] = (st1_r.tgt_bus <= i_snapshot[b].sub_bus);
      st2_nxt.present[b] = i_snapshot[b].present;
      st2_nxt.mem_en[b] = i_snapshot[b].mem_en;
      st2_nxt.io_en[b] = i_snapshot[b].io_en;
      st2_nxt.ari_fwd[b] = i_snapshot[b].ari_fwd;
    end

    st2_nxt.tgt_eq_pri0 = (st1_r.tgt_bus == i_snapshot[0].pri_bus);
    st2_nxt.bm0         = i_snapshot[0].bus_master;
    // Select the ingress bridge with its one-hot mask
    for (int b = 0; b < NB; b++) begin
      if (st1_r.carry.ing_mask[b]) begin
        ing_sec = ing_sec | i_snapshot[b].sec_bus;
        ing_sub = ing_sub | i_snapshot[b].sub_bus;
        ing_bm = ing_bm | i_snapshot[b].bus_master;
        ing_acs = ing_acs | {i_snapshot[b].acs_sv, i_snapshot[b].acs_tb, i_snapshot[b].acs_rr,
                             i_snapshot[b].acs_cr, i_snapshot[b].acs_uf};
        ing_serr = ing_serr | i_snapshot[b].serr_en;
      end
    end
    st2_nxt.ing_bm         = ing_bm;
    st2_nxt.ing_req_ge_sec = (st1_r.req_bus >= ing_sec) && (ing_sec != 8'd0);
    st2_nxt.ing_req_le_sub = (st1_r.req_bus <= ing_sub);
    st2_nxt.ing_sv         = KUS_EN_ACS && ing_acs[4];
    st2_nxt.ing_tb         = KUS_EN_ACS && ing_acs[3];
    st2_nxt.ing_rr         = KUS_EN_ACS && ing_acs[2];
    st2_nxt.ing_cr         = KUS_EN_ACS && ing_acs[1];
    st2_nxt.ing_uf         = KUS_EN_ACS && ing_acs[0];
    st2_nxt.serr_fwd       = ing_serr && i_snapshot[0].serr_en;
  end

  always_ff @(posedge i_clk) begin
    if (stage_en[2]) begin
      st2_r <= st2_nxt;
    end
  end

  // Stage 3: combine the halves into claims
  always_comb begin
    logic is_io;
    logic lo_hit;
    logic pref_hit;

    is_io         = (st2_r.carry.kind == KIND_IO);

    st3_nxt       = '0;
    st3_nxt.carry = st2_r.carry;

    for (int b = 0; b < NB; b++) begin
      lo_hit = st2_r.hi_zero
          && (st2_r.win_hi_gt_base[b] || (st2_r.win_hi_eq_base[b] && st2_r.win_lo_ge_base[b]))
          && (st2_r.win_hi_lt_limit[b] || (st2_r.win_hi_eq_limit[b] && st2_r.win_lo_le_limit[b]));
      pref_hit = !is_io
          && (st2_r.pref_hi_gt[b] || (st2_r.pref_hi_eq_base[b] && st2_r.pref_lo_ge[b]))
          && (st2_r.pref_hi_lt[b] || (st2_r.pref_hi_eq_limit[b] && st2_r.pref_lo_le[b]));
      st3_nxt.addr_win[b] = st2_r.present[b] && (lo_hit || pref_hit);
      st3_nxt.addr_claim[b] = st3_nxt.addr_win[b] && (is_io ? st2_r.io_en[b] : st2_r.mem_en[b]);
      st3_nxt.bus_sec[b] = st2_r.present[b] && st2_r.tgt_eq_sec[b];
      st3_nxt.bus_range[b] = st2_r.present[b] && st2_r.tgt_ge_sec[b] && st2_r.tgt_le_sub[b];
    end

    st3_nxt.tgt_eq_pri0 = st2_r.tgt_eq_pri0;
    st3_nxt.ari_fwd     = st2_r.ari_fwd;
    st3_nxt.bm0         = st2_r.bm0;
    st3_nxt.ing_bm      = st2_r.ing_bm;
    st3_nxt.ing_src_ok  = st2_r.ing_req_ge_sec && st2_r.ing_req_le_sub;
    st3_nxt.ing_sv      = st2_r.ing_sv;
    st3_nxt.ing_tb      = st2_r.ing_tb;
    st3_nxt.ing_rr      = st2_r.ing_rr;
    st3_nxt.ing_cr      = st2_r.ing_cr;
    st3_nxt.ing_uf      = st2_r.ing_uf;
    st3_nxt.serr_fwd    = st2_r.serr_fwd;
  end

  always_ff @(posedge i_clk) begin
    if (stage_en[3]) begin
      st3_r <= st3_nxt;
    end
  end

  // Stage 4: pick the outcome and destination
  always_comb begin
    carry_t       carry;
    bridge_mask_t down;
    bridge_mask_t down_claim;
    bridge_mask_t peer_claim;
    bridge_mask_t peer_range;
    bridge_mask_t down_range;
    bridge_mask_t first_range;
    logic         own_win;
    logic         own_range;
    logic         up_range;
    logic         acs_block;
    logic         bm_gated;

    carry = st3_r.carry;
    down = ~bridge_mask_t'(1);
    down_claim = st3_r.addr_claim & down;
    peer_claim = down_claim & ~carry.ing_mask;
    peer_range = st3_r.bus_range & down & ~carry.ing_mask;
    down_range = st3_r.bus_range & down;
    first_range = down_range & ~(down_range - bridge_mask_t'(1));
    own_win = |(st3_r.addr_win & carry.ing_mask);
    own_range = |(st3_r.bus_range & carry.ing_mask);
    up_range = st3_r.bus_range[0];
    bm_gated = !carry.addr_msg;

    // Check ACS at the downstream ingress
    acs_block   = !carry.from_up && (carry.kind != KIND_CPL)
        && ((st3_r.ing_sv && !st3_r.ing_src_ok)
            || (st3_r.ing_tb && carry.at_nonzero && (carry.kind == KIND_MEM)));

    st4_nxt = '0;
    st4_nxt.carry = carry;
    st4_nxt.outcome = OUT_UR;
    st4_nxt.dest = port_t'(LOCAL_PORT);
    st4_nxt.t0_convert = 1'b0;

    if (acs_block) begin
      st4_nxt.outcome = OUT_CA;
    end else begin
      case (carry.kind)
        // Route by address
        KIND_MEM, KIND_IO: begin
          if (carry.locked) begin
            st4_nxt.outcome = OUT_UR;
          end else if (carry.from_up) begin
            if (st3_r.addr_claim[0] && |down_claim) begin
              st4_nxt.outcome = OUT_FWD;
              st4_nxt.dest    = first_port(down_claim);
            end
          end else if (own_win) begin
            if (st3_r.ing_uf) begin
              st4_nxt.outcome = OUT_FWD;
              st4_nxt.dest    = port_t'(0);
            end
          end else if (bm_gated && !st3_r.ing_bm) begin
            st4_nxt.outcome = OUT_UR;
          end else if (|peer_claim) begin
            if (bm_gated && st3_r.ing_rr) begin
              if (st3_r.bm0) begin
                st4_nxt.outcome = OUT_FWD;
                st4_nxt.dest    = port_t'(0);
              end
            end else begin
              st4_nxt.outcome = OUT_FWD;
              st4_nxt.dest    = first_port(peer_claim);
            end
          end else if (!st3_r.addr_win[0] && (st3_r.bm0 || !bm_gated)) begin
            st4_nxt.outcome = OUT_FWD;
            st4_nxt.dest    = port_t'(0);
          end
        end

        // Configuration requests enter from the upstream port only
        KIND_CFG0: begin
          if (carry.from_up) begin
            st4_nxt.outcome = OUT_LOCAL;
          end
        end

        KIND_CFG1: begin
          if (carry.from_up && up_range) begin
            if (st3_r.bus_sec[0]) begin
              st4_nxt.outcome    = OUT_LOCAL;
              st4_nxt.t0_convert = 1'b1;
            end else if (|down_range) begin
              st4_nxt.dest = first_port(down_range);
              if (|(first_range & st3_r.bus_sec)) begin
                if (!carry.dev_nonzero || |(first_range & st3_r.ari_fwd)) begin
                  st4_nxt.outcome    = OUT_FWD;
                  st4_nxt.t0_convert = 1'b1;
                end else begin
                  st4_nxt.dest = port_t'(LOCAL_PORT);
                end
              end else begin
                st4_nxt.outcome = OUT_FWD;
              end
            end
          end
        end

        // Route completions by Requester ID
        KIND_CPL: begin
          st4_nxt.outcome = OUT_UNEXP;
          if (carry.from_up) begin
            if (up_range && !st3_r.bus_sec[0] && |down_range) begin
              st4_nxt.outcome = OUT_FWD;
              st4_nxt.dest    = first_port(down_range);
            end
          end else if (st3_r.bus_sec[0]) begin
            st4_nxt.outcome = OUT_UNEXP;
          end else if (own_range) begin
            if (st3_r.ing_uf) begin
              st4_nxt.outcome = OUT_FWD;
              st4_nxt.dest    = port_t'(0);
            end
          end else begin
            st4_nxt.outcome = OUT_FWD;
            st4_nxt.dest    = port_t'(0);
            if (|peer_range && !st3_r.ing_cr) begin
              st4_nxt.dest = first_port(peer_range);
            end
          end
        end

        // Route messages by target ID
        KIND_MSG_ID: begin
          if (carry.from_up) begin
            if (st3_r.bus_sec[0] || st3_r.tgt_eq_pri0) begin
              st4_nxt.outcome = OUT_LOCAL;
            end else if (up_range && |down_range) begin
              st4_nxt.outcome = OUT_FWD;
              st4_nxt.dest    = first_port(down_range);
            end
          end else if (st3_r.bus_sec[0]) begin
            st4_nxt.outcome = OUT_UR;
          end else if (own_range) begin
            if (st3_r.ing_uf) begin
              st4_nxt.outcome = OUT_FWD;
              st4_nxt.dest    = port_t'(0);
            end
          end else begin
            st4_nxt.outcome = OUT_FWD;
            st4_nxt.dest    = (|peer_range) ? first_port(peer_range) : port_t'(0);
          end
        end

        // Route implicit messages
        KIND_MSG_IMPL: begin
          case (carry.msg_rt)
            MSG_RT_RC: begin
              if (!carry.from_up) begin
                st4_nxt.outcome = OUT_FWD;
                st4_nxt.dest    = port_t'(0);
                if (carry.err_msg && !st3_r.serr_fwd) begin
                  st4_nxt.outcome = OUT_LOCAL;
                  st4_nxt.dest    = port_t'(LOCAL_PORT);
                end
              end
            end
            MSG_RT_BCAST: begin
              if (carry.from_up) begin
                st4_nxt.outcome = OUT_BCAST;
                st4_nxt.dest    = carry.pme_turn_off ? port_t'(LOCAL_PORT) : port_t'(0);
              end
            end
            MSG_RT_GATHER: begin
              if (!carry.from_up) begin
                st4_nxt.outcome = OUT_LOCAL;
              end
            end
            default: st4_nxt.outcome = OUT_LOCAL;
          endcase
        end

        default: st4_nxt.outcome = OUT_UR;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_en[4]) begin
      st4_r <= st4_nxt;
    end
  end

  // Stage 5: check the destination port and build the decision
  always_comb begin
    logic dest_ok;
    logic is_np;

    dest_ok = 1'b0;
    for (int p = 0; p < NUM_DESTS; p++) begin
      if (st4_r.dest == port_t'(p)) begin
        dest_ok = i_port_state[p].present && i_port_state[p].dl_up && !i_port_state[p].contained;
      end
    end
    is_np = (st4_r.carry.cls == CLS_NP);

    dec_nxt = '0;
    dec_nxt.hid = st4_r.carry.hid;
    dec_nxt.slot = st4_r.carry.slot;
    dec_nxt.cls = st4_r.carry.cls;
    dec_nxt.ro = st4_r.carry.ro;
    dec_nxt.ido = st4_r.carry.ido;
    dec_nxt.order_id = st4_r.carry.order_id;
    dec_nxt.data_cr = st4_r.carry.data_cr;
    dec_nxt.segs = st4_r.carry.segs;
    dec_nxt.dest = st4_r.dest;
    dec_nxt.disp = DISP_FWD;
    ev_nxt = '0;

    case (st4_r.outcome)
      OUT_FWD: begin
        dec_nxt.t0_convert = st4_r.t0_convert;
        ev_nxt.sys_err_msg = st4_r.carry.sys_err_msg;
        if (!dest_ok) begin
          dec_nxt.dest       = port_t'(LOCAL_PORT);
          dec_nxt.t0_convert = 1'b0;
          dec_nxt.disp       = DISP_UR;
          dec_nxt.drop       = !is_np;
          ev_nxt.ur          = (st4_r.carry.cls != CLS_CPL);
        end
      end
      OUT_LOCAL: begin
        dec_nxt.dest       = port_t'(LOCAL_PORT);
        dec_nxt.disp       = DISP_LOCAL;
        dec_nxt.t0_convert = st4_r.t0_convert;
      end
      OUT_BCAST: begin
        dec_nxt.bcast = 1'b1;
      end
      OUT_CA: begin
        dec_nxt.dest         = port_t'(LOCAL_PORT);
        dec_nxt.disp         = DISP_CA;
        dec_nxt.drop         = !is_np;
        ev_nxt.acs_violation = 1'b1;
      end
      OUT_UNEXP: begin
        dec_nxt.dest          = port_t'(LOCAL_PORT);
        dec_nxt.drop          = 1'b1;
        ev_nxt.unexpected_cpl = 1'b1;
      end
      default: begin
        dec_nxt.dest = port_t'(LOCAL_PORT);
        dec_nxt.disp = DISP_UR;
        dec_nxt.drop = !is_np;
        ev_nxt.ur    = 1'b1;
      end
    endcase
  end

  assign dec_take = valid_r[STAGES-1] && out_ready;

  kus_skid #(
      .WIDTH($bits(rt_dec_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[STAGES-1]),
      .o_ready(out_ready),
      .i_data (dec_nxt),
      .o_valid(o_dec_valid),
      .i_ready(i_dec_ready),
      .o_data (o_dec)
  );

  // Report events of the ingress slot once per decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tl_ev_r <= '0;
    end else begin
      tl_ev_r <= '0;
      if (dec_take) begin
        tl_ev_r[st4_r.carry.slot] <= ev_nxt;
      end
    end
  end

  assign o_tl_ev = tl_ev_r;

  // Count decisions in flight for the assertions
  logic [3:0] inflight_r;
  logic [3:0] inflight_nxt;
  logic [3:0] stage_count;
  logic [1:0] held_r;
  logic [1:0] held_nxt;

  always_comb begin
    inflight_nxt = inflight_r;
    if (i_rq_valid && o_rq_ready) begin
      inflight_nxt = inflight_nxt + 4'd1;
    end
    if (o_dec_valid && i_dec_ready) begin
      inflight_nxt = inflight_nxt - 4'd1;
    end
    held_nxt = held_r;
    if (dec_take) begin
      held_nxt = held_nxt + 2'd1;
    end
    if (o_dec_valid && i_dec_ready) begin
      held_nxt = held_nxt - 2'd1;
    end
    stage_count = 4'(held_r);
    for (int k = 1; k < STAGES; k++) begin
      stage_count = stage_count + 4'(valid_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
      held_r     <= '0;
    end else begin
      inflight_r <= inflight_nxt;
      held_r     <= held_nxt;
    end
  end

  // Assertions
  a_dec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && !i_dec_ready |=> o_dec_valid && $stable(
      o_dec
  ));

  a_rq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rq_valid && !o_rq_ready |=> i_rq_valid && $stable(
      i_rq
  ));

  a_no_decision_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r == stage_count);

  a_output_holds_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_r <= 2'd2) && (o_dec_valid == (held_r != 2'd0)));

  a_dest_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid |-> o_dec.dest <= port_t'(LOCAL_PORT));

  a_answered_np_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && (o_dec.disp != DISP_FWD) && !o_dec.drop |-> o_dec.dest == port_t'(LOCAL_PORT));

  a_drop_not_np :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && o_dec.drop |-> o_dec.cls != CLS_NP);

  a_bcast_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && o_dec.bcast |-> (o_dec.cls == CLS_P) && !o_dec.drop);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rq_valid, i_dec_ready}));

endmodule
