// Crossbar source packing: the next beat from the two oldest open TLPs

module kus_xbar_build
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int SOURCE = 0,
    parameter int D = 2 * XFER_OPEN_MAX,
    parameter int EQ = 6,
    localparam int DW = $clog2(D)
) (
    // open TLPs and the position in the oldest
    input  logic    [            DW:0]      i_count,
    input  segs_t                           i_seg,
    input  xb_pos_t                         i_cf,
    // the oldest open TLP (0) and the one behind it (1), and more of the oldest
    input  xb_adm_t [             1:0]      i_adm,
    input  logic    [             1:0]      i_hv,
    input  logic    [             1:0]      i_cancel,
    input  logic    [             1:0]      i_drop,
    input  logic    [             1:0]      i_retry,
    input  logic                            i_sent,
    input  logic    [             1:0]      i_gdone,
    input  logic                            i_nore,
    input  logic                            i_lostc,
    input  logic                            i_lostf,
    input  logic    [             1:0]      i_ctl,
    input  logic    [             1:0][4:0] i_ncell,
    input  logic    [             1:0][4:0] i_arr,
    input  logic    [             4:0]      i_gcnt,
    input  xb_pos_t                         i_base,
    // staging window, end queue and the sinks' turns
    input  logic    [             4:0]      i_win_full,
    input  logic    [$clog2(EQ+1)-1:0]      i_end_count,
    input  logic    [             1:0]      i_end_pending,
    input  logic    [             3:0]      i_turn_valid,
    input  logic    [             3:0][1:0] i_turn_src,
    // decisions
    output logic    [             1:0]      o_adv,
    output segs_t                           o_seg_nxt,
    output xb_pos_t                         o_cf_nxt,
    output logic                            o_beat,
    output logic    [             3:0]      o_lane_valid,
    output logic    [             3:0]      o_lane_next,
    output segs_t   [             3:0]      o_lane_seg,
    output logic    [             3:0]      o_lane_fill,
    output logic    [             3:0]      o_lane_null,
    output logic    [             3:0][2:0] o_lane_ca,
    output logic    [             3:0][2:0] o_lane_cb,
    output logic    [             1:0]      o_end_push,
    output xb_end_t [             1:0]      o_end,
    output logic    [             1:0]      o_sent,
    output logic                            o_retry,
    output logic                            o_turn_pop,
    output logic    [             1:0]      o_pop_sink,
    output logic    [             1:0]      o_sink
);

  // Pack the next beat: the oldest TLP's next segments, then the start of the next TLP of the
  // same burst in the segments left
  always_comb begin
    // Only some fields of the two admissions decide the beat
    /* verilator lint_off UNUSEDSIGNAL */
    xb_adm_t       ax;
    xb_adm_t       ay;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    [4:0] n;
    logic    [4:0] lo;
    logic    [4:0] hi_seg;
    logic    [4:0] need;
    logic          last_x;
    logic          ready;
    logic          eq_room1;
    logic          eq_room2;
    logic    [4:0] off_y;
    logic    [4:0] m;
    logic    [4:0] need_y;
    logic          last_y;
    logic          ready_y;
    last_x       = 1'b0;
    hi_seg       = '0;
    need         = '0;
    ready        = 1'b0;
    off_y        = '0;
    m            = '0;
    need_y       = '0;
    last_y       = 1'b0;
    ready_y      = 1'b0;
    ax           = i_adm[0];
    ay           = i_adm[1];
    o_adv        = '0;
    o_seg_nxt    = i_seg;
    o_cf_nxt     = i_cf;
    o_beat       = 1'b0;
    o_lane_valid = '0;
    o_lane_next  = '0;
    o_lane_seg   = '0;
    o_lane_fill  = '0;
    o_lane_null  = '0;
    o_lane_ca    = '1;
    o_lane_cb    = '1;
    o_end_push   = '0;
    o_end        = '0;
    o_sent       = '0;
    o_retry      = 1'b0;
    o_turn_pop   = 1'b0;
    o_pop_sink   = ax.sink;
    o_sink       = ax.sink;
    eq_room1     = ((i_end_count + ($clog2(EQ + 1))'(i_end_pending)) <= ($clog2(EQ + 1))'(EQ - 1));
    eq_room2     = ((i_end_count + ($clog2(EQ + 1))'(i_end_pending)) <= ($clog2(EQ + 1))'(EQ - 2));
    for (int k = 0; k < 2; k++) begin
      o_end[k].result = XFER_COMMIT;
    end
    o_end[0].port    = ax.port;
    o_end[0].slot    = ax.slot;
    o_end[0].segs    = ax.segs;
    o_end[0].cls     = ax.cls;
    o_end[0].data_cr = ax.data_cr;
    o_end[1].port    = ay.port;
    o_end[1].slot    = ay.slot;
    o_end[1].segs    = ay.segs;
    o_end[1].cls     = ay.cls;
    o_end[1].data_cr = ay.data_cr;
    n                = '0;
    lo               = '0;
    if (i_count == '0) begin
      // nothing open
    end else if (ax.marker) begin
      // A marker gives the sink to the next burst
      if (i_turn_valid[ax.sink] && (i_turn_src[ax.sink] == 2'(SOURCE))) begin
        o_turn_pop = 1'b1;
        o_adv    = 2'd1;
      end
    end else if (!i_hv[0]) begin
      // the header entry is on its way
    end else if (i_cancel[0] || ((i_drop[0] || i_retry[0]) && !i_sent)) begin
      // Skip a TLP of which no beat was sent, once no more of its cells are coming
      if (i_gdone[0] && eq_room1) begin
        o_adv             = 2'd1;
        o_seg_nxt         = '0;
        o_cf_nxt          = i_cf + xb_pos_t'(i_gcnt);
        o_end_push[0]     = 1'b1;
        o_end[0].report   = !i_cancel[0] && !i_nore;
        o_end[0].result   = i_retry[0] ? XFER_RETRY : XFER_DROP;
        o_end[0].rel_cr   = !i_lostc;
        o_end[0].rel_segs = i_lostf ? '0 : ax.segs;
      end
    end else if (i_drop[0] || i_retry[0]) begin
      // Fill a started frame up to its length and nullify it
      n = xb_min5(5'd4, ax.segs - i_seg);
      if (i_turn_valid[ax.sink] && (i_turn_src[ax.sink] == 2'(SOURCE)) && eq_room1 &&
          ((i_seg + n != ax.segs) || i_gdone[0])) begin
        o_beat = 1'b1;
        for (int l = 0; l < 4; l++) begin
          if (5'(l) < n) begin
            o_lane_valid[l] = 1'b1;
            o_lane_seg[l]   = i_seg + segs_t'(l);
            o_lane_fill[l]  = 1'b1;
            o_lane_null[l]  = 1'b1;
          end
        end
        if (i_seg + n == ax.segs) begin
          o_adv             = 2'd1;
          o_seg_nxt         = '0;
          o_cf_nxt          = (i_gcnt == '0) ? i_cf : i_base + xb_pos_t'(i_gcnt);
          o_end_push[0]     = 1'b1;
          o_end[0].report   = !i_nore;
          o_end[0].result   = i_retry[0] ? XFER_RETRY : XFER_DROP;
          o_end[0].rel_cr   = !i_lostc;
          o_end[0].rel_segs = '0;
        end else begin
          o_seg_nxt = i_seg + n;
        end
      end
    end else if (i_turn_valid[ax.sink] && (i_turn_src[ax.sink] == 2'(SOURCE)) && eq_room2) begin
      // Send the current TLP's next segments, holding the last one of a TLP still arriving
      n      = xb_min5(5'd4, ax.segs - i_seg);
      last_x = (i_seg + n == ax.segs);
      if (i_ctl[0] && last_x) begin
        n      = n - 5'd1;
        last_x = 1'b0;
      end
      lo     = (i_seg == '0) ? 5'd0 : i_seg - 5'd1;
      hi_seg = i_seg + n - 5'd1;
      need   = '0;
      if ((n != '0) && (i_ncell[0] != '0) && (lo < i_ncell[0])) begin
        need = xb_min5(hi_seg, i_ncell[0] - 5'd1) - lo + 5'd1;
      end
      ready = 1'b1;
      for (int j = 0; j < 5; j++) begin
        if ((5'(j) < need) && !i_win_full[j]) ready = 1'b0;
      end
      if ((n != '0) && !ready) begin
        // A started frame whose next cells have not even arrived is retried
        if (i_ctl[0] && i_sent && (lo + need > i_arr[0])) begin
          o_retry = 1'b1;
        end
      end else if (n != '0) begin
        o_beat    = 1'b1;
        o_sent[0] = 1'b1;
        for (int l = 0; l < 4; l++) begin
          if (5'(l) < n) begin
            o_lane_valid[l] = 1'b1;
            o_lane_seg[l]   = i_seg + segs_t'(l);
            o_lane_ca[l]    = (i_seg == '0) ? 3'(l - 1) : 3'(l);
            o_lane_cb[l]    = (i_seg == '0) ? 3'(l) : 3'(l + 1);
          end
        end
        if (!last_x) begin
          o_seg_nxt = i_seg + n;
          o_cf_nxt  = i_cf + xb_pos_t'(n) - xb_pos_t'(i_seg == '0);
        end else begin
          off_y           = i_ncell[0] - lo;
          o_end_push[0]   = 1'b1;
          o_end[0].report = 1'b1;
          o_end[0].result = XFER_COMMIT;
          o_adv           = 2'd1;
          o_seg_nxt       = '0;
          o_cf_nxt        = i_cf + xb_pos_t'(off_y);
          // Start the next TLP of the burst in the segments left
          m               = xb_min5(5'd4 - n, ay.segs);
          last_y          = (m == ay.segs);
          if (i_ctl[1] && last_y) begin
            m      = m - 5'd1;
            last_y = 1'b0;
          end
          need_y = '0;
          if ((m != '0) && (i_ncell[1] != '0)) begin
            need_y = xb_min5(m, i_ncell[1]);
          end
          ready_y = (off_y + need_y <= 5'd5) && (!i_ctl[1] || (need_y <= i_arr[1]));
          for (int j = 0; j < 5; j++) begin
            if ((5'(j) >= off_y) && (5'(j) < off_y + need_y) && !i_win_full[j]) ready_y = 1'b0;
          end
          if ((n < 5'd4) && (i_seg != '0) && (i_count >= (DW + 1)'(2)) && !ay.marker && i_hv[1] &&
              !i_drop[1] && !i_retry[1] && !i_cancel[1] && (ay.port == ax.port) &&
              (m != '0) && ready_y && (!last_y || i_gdone[1])) begin
            o_sent[1] = 1'b1;
            for (int l = 0; l < 4; l++) begin
              if ((5'(l) >= n) && (5'(l) < n + m)) begin
                o_lane_valid[l] = 1'b1;
                o_lane_next[l]  = 1'b1;
                o_lane_seg[l]   = segs_t'(5'(l) - n);
                o_lane_ca[l]    = 3'(off_y + 5'(l) - n - 5'd1);
                o_lane_cb[l]    = 3'(off_y + 5'(l) - n);
              end
            end
            if (last_y) begin
              o_end_push[1]   = 1'b1;
              o_end[1].report = 1'b1;
              o_end[1].result = XFER_COMMIT;
              o_adv           = 2'd2;
              o_cf_nxt        = i_cf + xb_pos_t'(off_y) + xb_pos_t'(i_ncell[1]);
            end else begin
              o_seg_nxt = m;
              o_cf_nxt  = i_cf + xb_pos_t'(off_y) + xb_pos_t'(m) - 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
