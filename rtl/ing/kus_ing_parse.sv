// Ingress frame parser and checker

module kus_ing_parse
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int NUM_SLOTS = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  bif_e                      i_mode,
    input  beat_t                     i_beat,
    output ing_tlp_t  [ING_LANES-1:0] o_tlp,
    output ing_lane_t [ING_LANES-1:0] o_lane,
    output logic                      o_busy
);

  typedef logic [7:0] seg_idx_t;

  // Frame state of the TLP a slot carries into the next beat
  typedef struct packed {
    logic act;
    seg_idx_t seg;
    logic hdr4;
    logic td;
    cell_cnt_t ncells;
    seg_idx_t last_seg;
    logic [2:0] last_dw;
    seg_idx_t dig_seg;
    logic [2:0] dig_dw;
  } carry_t;

  // Frame fields of a segment's owner
  typedef struct packed {
    logic hdr4;
    logic td;
    cell_cnt_t ncells;
    seg_idx_t last_seg;
    logic [2:0] last_dw;
    seg_idx_t dig_seg;
    logic [2:0] dig_dw;
  } frame_t;

  // Stage 1 registers per lane
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic nullify;
    logic [2:0] seg_last_dw;
    slot_t slot;
    logic [1:0] first_lane;
    logic [1:0] last_lane;
    logic own_new;
    logic [1:0] own_lane;
    seg_idx_t seg;
    frame_t frame;
    logic short_frame;
    logic [10:0] pay_rcv;
    logic [DCR_W-1:0] dcr;
    cls_e cls;
  } stage1_t;

  bif_e mode;
  beat_t beat_r;
  bif_e mode_r;
  carry_t [STACK_SLOTS-1:0] carry_r;
  carry_t [STACK_SLOTS-1:0] carry_nxt;
  logic [STACK_SLOTS-1:0][SEG_BITS/2-1:0] carry_data_r;
  logic [STACK_SLOTS-1:0][SEG_BITS/2-1:0] carry_data_nxt;
  stage1_t [ING_LANES-1:0] s1_nxt;
  stage1_t [ING_LANES-1:0] s1_r;
  logic [ING_LANES-1:0][SEG_BITS-1:0] data1_r;
  logic [ING_LANES-1:0][SEG_BITS/2-1:0] prev1_nxt;
  logic [ING_LANES-1:0][SEG_BITS/2-1:0] prev1_r;
  frame_t [ING_LANES-1:0] start_frames;
  ing_tlp_t [ING_LANES-1:0] tlp_nxt;
  ing_lane_t [ING_LANES-1:0] lane_nxt;
  ing_tlp_t [ING_LANES-1:0] tlp_r;
  ing_lane_t [ING_LANES-1:0] lane_r;

  assign mode = (NUM_SLOTS == 1) ? BIF_X16 : i_mode;

  // Register the beat
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ING_LANES; k++) begin
      beat_r[k].sop     <= i_beat[k].sop;
      beat_r[k].dllp    <= i_beat[k].dllp;
      beat_r[k].eop     <= i_beat[k].eop;
      beat_r[k].last_dw <= i_beat[k].last_dw;
      beat_r[k].nullify <= i_beat[k].nullify;
      beat_r[k].data    <= i_beat[k].data;
    end
    if (!i_rst_n) begin
      for (int k = 0; k < ING_LANES; k++) begin
        beat_r[k].valid <= 1'b0;
      end
      mode_r <= BIF_X16;
    end else begin
      for (int k = 0; k < ING_LANES; k++) begin
        beat_r[k].valid <= i_beat[k].valid;
      end
      mode_r <= mode;
    end
  end

  // Decode the frame fields of a start segment
  function automatic frame_t start_frame(logic [10:0] len, logic hdr4, logic td,
                                         output logic short_frame, output logic [10:0] pay_rcv);
    frame_t f;
    logic [10:0] overhead;
    logic [10:0] last;
    logic [10:0] dig_pos;
    logic [11:0] cells;
    f.hdr4 = hdr4;
    f.td = td;
    overhead = 11'd5 + 11'(f.hdr4) + 11'(f.td);
    short_frame = (len < overhead);
    pay_rcv = len - overhead;
    cells = (12'(pay_rcv) + 12'd7) >> 3;
    f.ncells = (short_frame || cells > 12'd16) ? 5'd16 : cell_cnt_t'(cells);
    last = len - 11'd1;
    f.last_seg = seg_idx_t'(last >> 3);
    f.last_dw = last[2:0];
    dig_pos = pay_rcv + 11'd4 + 11'(f.hdr4);
    f.dig_seg = seg_idx_t'(dig_pos >> 3);
    f.dig_dw = dig_pos[2:0];
    return f;
  endfunction

  // Find each lane's slot, owner and frame position
  always_comb begin
    carry_nxt      = carry_r;
    carry_data_nxt = carry_data_r;
    for (int k = 0; k < ING_LANES; k++) begin
      logic [1:0] first;
      logic [1:0] last;
      slot_t slot;
      logic found;
      logic [1:0] owner;
      logic short_frame;
      logic [10:0] pay_rcv;
      tlp_hdr_t hdr;
      logic [9:0] length;
      logic [10:0] length_eff;
      case (mode_r)
        BIF_X8: begin
          first = 2'(k) & 2'b10;
          last  = 2'(k) | 2'b01;
          slot  = first;
        end
        BIF_X4: begin
          first = 2'(k);
          last  = 2'(k);
          slot  = 2'(k);
        end
        default: begin
          first = 2'd0;
          last  = 2'd3;
          slot  = 2'd0;
        end
      endcase
      found = 1'b0;
      owner = '0;
      for (int j = 0; j <= k; j++) begin
        if (2'(j) >= first && beat_r[j].valid && beat_r[j].sop) begin
          found = 1'b1;
          owner = 2'(j);
        end
      end

      s1_nxt[k].sop = beat_r[k].valid && beat_r[k].sop;
      s1_nxt[k].eop = beat_r[k].eop;
      s1_nxt[k].nullify = beat_r[k].nullify;
      s1_nxt[k].seg_last_dw = beat_r[k].last_dw;
      s1_nxt[k].slot = slot;
      s1_nxt[k].first_lane = first;
      s1_nxt[k].last_lane = last;
      s1_nxt[k].own_new = found;
      s1_nxt[k].own_lane = owner;

      // Decode the start fields of this lane
      hdr = beat_r[k].data[159:32];
      length = hdr_length(hdr);
      length_eff = (length == '0) ? 11'd1024 : 11'(length);
      start_frames[k] = start_frame(beat_r[k].data[26:16], beat_r[k].data[37], beat_r[k].data[55],
                                    short_frame, pay_rcv);
      s1_nxt[k].short_frame = short_frame;
      s1_nxt[k].pay_rcv = pay_rcv;
      s1_nxt[k].cls = tlp_class(hdr);
      s1_nxt[k].dcr = hdr_has_data(hdr) ? DCR_W'((length_eff + 11'd3) >> 2) : '0;
    end

    // Take the owner's frame fields
    for (int k = 0; k < ING_LANES; k++) begin
      if (s1_nxt[k].own_new) begin
        s1_nxt[k].frame = start_frames[s1_nxt[k].own_lane];
        s1_nxt[k].seg   = seg_idx_t'(k) - seg_idx_t'(s1_nxt[k].own_lane);
        s1_nxt[k].valid = beat_r[k].valid;
      end else begin
        s1_nxt[k].frame.hdr4 = carry_r[s1_nxt[k].slot].hdr4;
        s1_nxt[k].frame.td = carry_r[s1_nxt[k].slot].td;
        s1_nxt[k].frame.ncells = carry_r[s1_nxt[k].slot].ncells;
        s1_nxt[k].frame.last_seg = carry_r[s1_nxt[k].slot].last_seg;
        s1_nxt[k].frame.last_dw = carry_r[s1_nxt[k].slot].last_dw;
        s1_nxt[k].frame.dig_seg = carry_r[s1_nxt[k].slot].dig_seg;
        s1_nxt[k].frame.dig_dw = carry_r[s1_nxt[k].slot].dig_dw;
        s1_nxt[k].seg            = carry_r[s1_nxt[k].slot].seg
                                 + seg_idx_t'(k) - seg_idx_t'(s1_nxt[k].first_lane);
        s1_nxt[k].valid = beat_r[k].valid && carry_r[s1_nxt[k].slot].act;
      end
      prev1_nxt[k] = (2'(k) > s1_nxt[k].first_lane) ? beat_r[(k+3)%4].data[255:128]
                                                     : carry_data_r[s1_nxt[k].slot];
    end

    // Carry the frame state of the last valid lane of each slot
    for (int k = 0; k < ING_LANES; k++) begin
      logic last_valid;
      last_valid = s1_nxt[k].valid && (2'(k) == s1_nxt[k].last_lane || !beat_r[(k+1)%4].valid);
      if (last_valid) begin
        carry_nxt[s1_nxt[k].slot].act      = !beat_r[k].eop;
        carry_nxt[s1_nxt[k].slot].seg      = s1_nxt[k].seg + 8'd1;
        carry_nxt[s1_nxt[k].slot].hdr4     = s1_nxt[k].frame.hdr4;
        carry_nxt[s1_nxt[k].slot].td       = s1_nxt[k].frame.td;
        carry_nxt[s1_nxt[k].slot].ncells   = s1_nxt[k].frame.ncells;
        carry_nxt[s1_nxt[k].slot].last_seg = s1_nxt[k].frame.last_seg;
        carry_nxt[s1_nxt[k].slot].last_dw  = s1_nxt[k].frame.last_dw;
        carry_nxt[s1_nxt[k].slot].dig_seg  = s1_nxt[k].frame.dig_seg;
        carry_nxt[s1_nxt[k].slot].dig_dw   = s1_nxt[k].frame.dig_dw;
        carry_data_nxt[s1_nxt[k].slot]     = beat_r[k].data[255:128];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    carry_data_r <= carry_data_nxt;
    for (int k = 0; k < ING_LANES; k++) begin
      data1_r[k] <= beat_r[k].data;
      prev1_r[k] <= prev1_nxt[k];
      s1_r[k].eop <= s1_nxt[k].eop;
      s1_r[k].nullify <= s1_nxt[k].nullify;
      s1_r[k].seg_last_dw <= s1_nxt[k].seg_last_dw;
      s1_r[k].slot <= s1_nxt[k].slot;
      s1_r[k].first_lane <= s1_nxt[k].first_lane;
      s1_r[k].last_lane <= s1_nxt[k].last_lane;
      s1_r[k].own_new <= s1_nxt[k].own_new;
      s1_r[k].own_lane <= s1_nxt[k].own_lane;
      s1_r[k].seg <= s1_nxt[k].seg;
      s1_r[k].frame <= s1_nxt[k].frame;
      s1_r[k].short_frame <= s1_nxt[k].short_frame;
      s1_r[k].pay_rcv <= s1_nxt[k].pay_rcv;
      s1_r[k].dcr <= s1_nxt[k].dcr;
      s1_r[k].cls <= s1_nxt[k].cls;
    end
    if (!i_rst_n) begin
      carry_r <= '0;
      for (int k = 0; k < ING_LANES; k++) begin
        s1_r[k].valid <= 1'b0;
        s1_r[k].sop   <= 1'b0;
      end
    end else begin
      carry_r <= carry_nxt;
      for (int k = 0; k < ING_LANES; k++) begin
        s1_r[k].valid <= s1_nxt[k].valid;
        s1_r[k].sop   <= s1_nxt[k].sop;
      end
    end
  end

  // Check one TLP header against its frame
  function automatic logic header_malformed(tlp_hdr_t hdr, logic [10:0] pay_rcv, logic short_frame);
    logic [2:0] fmt;
    logic [4:0] tlp_type;
    logic legal;
    logic is_mem;
    logic is_io_cfg;
    logic [9:0] length;
    logic [10:0] length_eff;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [9:0] addr_dw;
    logic bad;
    fmt = hdr_fmt(hdr);
    tlp_type = hdr_type(hdr);
    length = hdr_length(hdr);
    length_eff = (length == '0) ? 11'd1024 : 11'(length);
    first_be = hdr_first_be(hdr);
    last_be = hdr_last_be(hdr);
    addr_dw = hdr_is_4dw(hdr) ? {hdr_byte(hdr, 14) [3:0], hdr_byte(hdr, 15) [7:2]} :
        {hdr_byte(hdr, 10) [3:0], hdr_byte(hdr, 11) [7:2]};
    is_mem = 1'b0;
    is_io_cfg = 1'b0;
    legal = 1'b0;
    case (tlp_type)
      TYPE_MEM: begin
        legal  = (fmt != FMT_PREFIX) && !fmt[2];
        is_mem = 1'b1;
      end
      TYPE_MEM_LK: begin
        legal  = (fmt == FMT_3DW) || (fmt == FMT_4DW);
        is_mem = 1'b1;
      end
      TYPE_IO, TYPE_CFG0, TYPE_CFG1: begin
        legal     = (fmt == FMT_3DW) || (fmt == FMT_3DW_D);
        is_io_cfg = 1'b1;
      end
      TYPE_CPL, TYPE_CPL_LK: legal = (fmt == FMT_3DW) || (fmt == FMT_3DW_D);
      TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: legal = (fmt == FMT_3DW_D) || (fmt == FMT_4DW_D);
      default: begin
        if (tlp_type[4:3] == TYPE_MSG_HI) begin
          legal = ((fmt == FMT_4DW) || (fmt == FMT_4DW_D)) && (tlp_type[2:0] <= MSG_RT_GATHER);
        end
      end
    endcase
    bad = !legal || short_frame;

    // Received payload against Length and Max_Payload_Size
    if (hdr_has_data(hdr)) begin
      bad = bad || (pay_rcv != length_eff) || (length_eff > 11'(MPS_DW));
    end else begin
      bad = bad || (pay_rcv != '0);
    end

    // Byte enables and the 4 KB boundary
    if (is_mem) begin
      if (length_eff == 11'd1) begin
        bad = bad || (last_be != '0);
      end else begin
        bad = bad || (first_be == '0) || (last_be == '0);
      end
      bad = bad || ((11'(addr_dw) + length_eff) > 11'd1024);
    end
    if (is_io_cfg) begin
      bad = bad || (length_eff != 11'd1) || (last_be != '0);
    end
    return bad;
  endfunction

  // Build the TLP and lane records
  always_comb begin
    for (int k = 0; k < ING_LANES; k++) begin
      tlp_hdr_t hdr;
      logic ends;
      hdr = data1_r[k][159:32];
      if (!hdr_is_4dw(hdr)) begin
        hdr[127:96] = '0;
      end

      tlp_nxt[k].valid = s1_r[k].sop;
      tlp_nxt[k].slot = s1_r[k].slot;
      tlp_nxt[k].hdr = hdr;
      tlp_nxt[k].cls = s1_r[k].cls;
      tlp_nxt[k].dcr = s1_r[k].dcr;
      tlp_nxt[k].pay = pay_dw_t'(s1_r[k].pay_rcv);
      tlp_nxt[k].ncells = s1_r[k].frame.ncells;
      tlp_nxt[k].malformed = header_malformed(hdr, s1_r[k].pay_rcv, s1_r[k].short_frame);

      // Find the end of this TLP in the same beat
      ends = 1'b0;
      tlp_nxt[k].end_null = 1'b0;
      tlp_nxt[k].end_bad = 1'b0;
      tlp_nxt[k].cells_total = '0;
      for (int e = k; e < ING_LANES; e++) begin
        if (s1_r[e].valid && s1_r[e].eop && s1_r[e].own_new && s1_r[e].own_lane == 2'(k)
            && s1_r[e].slot == s1_r[k].slot) begin
          ends = 1'b1;
          tlp_nxt[k].end_null = s1_r[e].nullify;
          tlp_nxt[k].end_bad = (s1_r[e].seg != s1_r[e].frame.last_seg)
                             || (s1_r[e].seg_last_dw != s1_r[e].frame.last_dw);
          tlp_nxt[k].cells_total = (s1_r[e].seg >= 8'(s1_r[e].frame.ncells))
                                 ? s1_r[e].frame.ncells : cell_cnt_t'(s1_r[e].seg + 8'd1);
        end
      end
      tlp_nxt[k].multi = !ends;
      tlp_nxt[k].cand  = s1_r[k].sop && !(ends && tlp_nxt[k].end_null);
    end

    // Sum credits of earlier starts of the same slot and class
    for (int k = 0; k < ING_LANES; k++) begin
      logic [2:0] pfx_h;
      logic [PFX_D_W-1:0] pfx_d;
      pfx_h = '0;
      pfx_d = '0;
      for (int j = 0; j <= k; j++) begin
        if (tlp_nxt[j].cand && tlp_nxt[j].slot == tlp_nxt[k].slot
            && tlp_nxt[j].cls == tlp_nxt[k].cls) begin
          pfx_h = pfx_h + 3'd1;
          pfx_d = pfx_d + PFX_D_W'(tlp_nxt[j].dcr);
        end
      end
      tlp_nxt[k].pfx_h = pfx_h;
      tlp_nxt[k].pfx_d = pfx_d;
    end

    // Realign payload into cells and find ends and digests
    for (int k = 0; k < ING_LANES; k++) begin
      seg_idx_t seg;
      frame_t frame;
      logic [SEG_BITS-1:0] data;
      logic [SEG_BITS/2-1:0] prev;
      seg = s1_r[k].seg;
      frame = s1_r[k].frame;
      data = data1_r[k];
      prev = prev1_r[k];
      lane_nxt[k].valid = s1_r[k].valid;
      lane_nxt[k].slot = s1_r[k].slot;
      lane_nxt[k].own_new = s1_r[k].own_new;
      lane_nxt[k].own_lane = s1_r[k].own_lane;

      lane_nxt[k].piece[0].valid = s1_r[k].valid && (seg != '0)
                                && ((seg - 8'd1) < 8'(frame.ncells));
      lane_nxt[k].piece[0].idx = cell_idx_t'(seg - 8'd1);
      lane_nxt[k].piece[0].data = frame.hdr4 ? {data[159:0], prev[127:32]} : {data[127:0], prev};
      lane_nxt[k].piece[1].valid = s1_r[k].valid && s1_r[k].eop && (seg < 8'(frame.ncells));
      lane_nxt[k].piece[1].idx = cell_idx_t'(seg);
      lane_nxt[k].piece[1].data = frame.hdr4 ? {160'd0, data[255:160]} : {128'd0, data[255:128]};

      lane_nxt[k].end_valid = s1_r[k].valid && s1_r[k].eop && !s1_r[k].own_new;
      lane_nxt[k].end_null = s1_r[k].nullify;
      lane_nxt[k].end_bad = (seg != frame.last_seg) || (s1_r[k].seg_last_dw != frame.last_dw);
      lane_nxt[k].end_cells = (seg >= 8'(frame.ncells)) ? frame.ncells : cell_cnt_t'(seg + 8'd1);

      lane_nxt[k].dig_valid = s1_r[k].valid && frame.td && (seg == frame.dig_seg);
      lane_nxt[k].dig = data[32*frame.dig_dw+:32];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ING_LANES; k++) begin
      tlp_r[k].slot <= tlp_nxt[k].slot;
      tlp_r[k].hdr <= tlp_nxt[k].hdr;
      tlp_r[k].cls <= tlp_nxt[k].cls;
      tlp_r[k].dcr <= tlp_nxt[k].dcr;
      tlp_r[k].pay <= tlp_nxt[k].pay;
      tlp_r[k].ncells <= tlp_nxt[k].ncells;
      tlp_r[k].malformed <= tlp_nxt[k].malformed;
      tlp_r[k].multi <= tlp_nxt[k].multi;
      tlp_r[k].end_null <= tlp_nxt[k].end_null;
      tlp_r[k].end_bad <= tlp_nxt[k].end_bad;
      tlp_r[k].cells_total <= tlp_nxt[k].cells_total;
      tlp_r[k].pfx_h <= tlp_nxt[k].pfx_h;
      tlp_r[k].pfx_d <= tlp_nxt[k].pfx_d;
      lane_r[k].slot <= lane_nxt[k].slot;
      lane_r[k].own_new <= lane_nxt[k].own_new;
      lane_r[k].own_lane <= lane_nxt[k].own_lane;
      lane_r[k].piece[0].idx <= lane_nxt[k].piece[0].idx;
      lane_r[k].piece[0].data <= lane_nxt[k].piece[0].data;
      lane_r[k].piece[1].idx <= lane_nxt[k].piece[1].idx;
      lane_r[k].piece[1].data <= lane_nxt[k].piece[1].data;
      lane_r[k].end_null <= lane_nxt[k].end_null;
      lane_r[k].end_bad <= lane_nxt[k].end_bad;
      lane_r[k].end_cells <= lane_nxt[k].end_cells;
      lane_r[k].dig <= lane_nxt[k].dig;
    end
    if (!i_rst_n) begin
      for (int k = 0; k < ING_LANES; k++) begin
        tlp_r[k].valid <= 1'b0;
        tlp_r[k].cand <= 1'b0;
        lane_r[k].valid <= 1'b0;
        lane_r[k].piece[0].valid <= 1'b0;
        lane_r[k].piece[1].valid <= 1'b0;
        lane_r[k].end_valid <= 1'b0;
        lane_r[k].dig_valid <= 1'b0;
      end
    end else begin
      for (int k = 0; k < ING_LANES; k++) begin
        tlp_r[k].valid <= tlp_nxt[k].valid;
        tlp_r[k].cand <= tlp_nxt[k].cand;
        lane_r[k].valid <= lane_nxt[k].valid;
        lane_r[k].piece[0].valid <= lane_nxt[k].piece[0].valid;
        lane_r[k].piece[1].valid <= lane_nxt[k].piece[1].valid;
        lane_r[k].end_valid <= lane_nxt[k].end_valid;
        lane_r[k].dig_valid <= lane_nxt[k].dig_valid;
      end
    end
  end

  assign o_tlp  = tlp_r;
  assign o_lane = lane_r;

  // Report frames still in the pipeline
  always_comb begin
    o_busy = 1'b0;
    for (int s = 0; s < STACK_SLOTS; s++) begin
      o_busy = o_busy || carry_r[s].act;
    end
    for (int k = 0; k < ING_LANES; k++) begin
      o_busy = o_busy || beat_r[k].valid || s1_r[k].valid || tlp_r[k].valid || lane_r[k].valid;
    end
  end

  // Assertions
  for (genvar k = 0; k < ING_LANES; k++) begin : g_lane_checks
    a_no_dllp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_r[k].valid |-> !(beat_r[k].sop && beat_r[k].dllp));

    a_owned_segment :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_nxt[k].valid || !beat_r[k].valid);

    a_known_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_beat[k].valid));
  end

  a_mode_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode == mode_r || !o_busy);

endmodule
