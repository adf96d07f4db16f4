// Data link layer reference model
// Sequence numbers, credit counters and ints are mixed in modular arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off SIDEEFFECT */
package kus_dl_ref_pkg;
  import kus_pkg::*;

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------------------------
  // CRCs
  // ---------------------------------------------------------------------------------------------

  // Reverse the bits of a byte
  function automatic byte unsigned bit_reverse8(byte unsigned value);
    byte unsigned result = 0;
    for (int i = 0; i < 8; i++) result[7-i] = value[i];
    return result;
  endfunction

  // Run the CRC-32 register over bytes, bit 0 of each byte first, polynomial 04C11DB7h
  function automatic logic [31:0] crc32_update(logic [31:0] crc, const ref bytes_t data);
    logic feedback;
    foreach (data[i]) begin
      for (int b = 0; b < 8; b++) begin
        feedback = crc[31] ^ data[i][b];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ 32'h04C1_1DB7;
      end
    end
    return crc;
  endfunction

  // LCRC of a TLP with its sequence number. The result is the LCRC DW as placed in the frame:
  // byte 0, the first sent, in bits 7:0. The register starts at all ones and is complemented, and
  // the bits of each output byte are reversed, so CRC bit 31 is sent first.
  function automatic logic [31:0] lcrc(seq_t seq, const ref bytes_t tlp);
    bytes_t       prefix;
    logic  [31:0] crc;
    logic  [31:0] result;
    prefix = '{{4'h0, seq[11:8]}, seq[7:0]};
    crc = crc32_update(32'hFFFF_FFFF, prefix);
    crc = crc32_update(crc, tlp);
    crc = ~crc;
    for (int k = 0; k < 4; k++) result[8*k+:8] = bit_reverse8(crc[31-8*k-:8]);
    return result;
  endfunction

  // CRC-16 of a DLLP's four content bytes, polynomial 100Bh, seed FFFFh, bit 0 of byte 0 first.
  // The result holds byte 4 of the DLLP in bits 7:0 and byte 5 in bits 15:8, as in segment bits
  // 47:32.
  function automatic logic [15:0] dllp_crc(dllp_t content);
    logic [15:0] crc = 16'hFFFF;
    logic        feedback;
    for (int i = 0; i < 4; i++) begin
      for (int b = 0; b < 8; b++) begin
        feedback = crc[15] ^ content[8*i+b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h100B;
      end
    end
    crc = ~crc;
    return {bit_reverse8(crc[7:0]), bit_reverse8(crc[15:8])};
  endfunction

  // Credits of a TLP of a given payload length in DW
  function automatic int data_credits(int payload_dw);
    return (payload_dw + 3) / 4;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // TLP
  // ---------------------------------------------------------------------------------------------

  // A TLP with its header fields, payload and optional digest. pack() gives the TLP bytes,
  // link_frame() the frame on the link and internal_frame() the frame toward kus_dll_tx.
  class kus_tlp;
    logic [2:0] fmt;
    logic [4:0] tlp_type;
    logic [2:0] tc;
    logic [2:0] attr;  // bit 2 is IDO, bit 1 RO, bit 0 No Snoop
    logic th;
    logic td;
    logic ep;
    logic [1:0] at;
    logic [9:0] length;  // 0 means 1024 DW
    logic [15:0] requester_id;
    logic [15:0] completer_id;
    logic [7:0] tag;
    logic [1:0] tag_hi;  // T9 and T8 of a 10-bit tag
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [63:0] address;
    logic [2:0] status;
    logic bcm;
    logic [11:0] byte_count;
    logic [6:0] lower_address;
    logic [7:0] message_code;
    logic [31:0] payload[$];  // DW n byte 0 in bits 7:0
    logic [31:0] ecrc;  // sent after the payload when td is set
    int id;  // testbench tag, not part of the TLP

    function new();
      fmt = FMT_3DW;
      tlp_type = TYPE_MEM;
      tc = 0;
      attr = 0;
      th = 0;
      td = 0;
      ep = 0;
      at = 0;
      length = 0;
      requester_id = 0;
      completer_id = 0;
      tag = 0;
      tag_hi = 0;
      first_be = 0;
      last_be = 0;
      address = 0;
      status = 0;
      bcm = 0;
      byte_count = 0;
      lower_address = 0;
      message_code = 0;
      ecrc = 0;
      id = 0;
    endfunction

    function bit is_4dw();
      return fmt[0];
    endfunction

    function bit has_data();
      return fmt[1];
    endfunction

    function bit is_completion();
      return tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LK;
    endfunction

    function bit is_message();
      return tlp_type[4:3] == TYPE_MSG_HI;
    endfunction

    function int header_dw();
      return is_4dw() ? 4 : 3;
    endfunction

    function int payload_dw();
      if (!has_data()) return 0;
      return (length == 0) ? 1024 : int'(length);
    endfunction

    // TLP length in DW: header, payload and digest
    function int tlp_dw();
      return header_dw() + payload_dw() + (td ? 1 : 0);
    endfunction

    // Frame length in DW: framing DW, TLP and LCRC DW
    function int frame_dw();
      return tlp_dw() + 2;
    endfunction

    function cls_e cls();
      return tlp_class(header());
    endfunction

    function int hdr_credits();
      return 1;
    endfunction

    function int dat_credits();
      return data_credits(payload_dw());
    endfunction

    // Header as kus_pkg::tlp_hdr_t, byte 0 in bits 7:0
    function tlp_hdr_t header();
      bytes_t   image;
      tlp_hdr_t hdr = '0;
      image = header_bytes();
      foreach (image[i]) hdr[8*i+:8] = image[i];
      return hdr;
    endfunction

    function bytes_t header_bytes();
      bytes_t image;
      image.push_back({fmt, tlp_type});
      image.push_back({tag_hi[1], tc, tag_hi[0], attr[2], 1'b0, th});
      image.push_back({td, ep, attr[1:0], at, length[9:8]});
      image.push_back(length[7:0]);
      if (is_completion()) begin
        image.push_back(completer_id[15:8]);
        image.push_back(completer_id[7:0]);
        image.push_back({status, bcm, byte_count[11:8]});
        image.push_back(byte_count[7:0]);
        image.push_back(requester_id[15:8]);
        image.push_back(requester_id[7:0]);
        image.push_back(tag);
        image.push_back({1'b0, lower_address});
      end else begin
        image.push_back(requester_id[15:8]);
        image.push_back(requester_id[7:0]);
        image.push_back(tag);
        image.push_back(is_message() ? message_code : {last_be, first_be});
        if (tlp_type == TYPE_CFG0 || tlp_type == TYPE_CFG1) begin
          image.push_back(completer_id[15:8]);
          image.push_back(completer_id[7:0]);
          image.push_back({4'h0, address[11:8]});
          image.push_back({address[7:2], 2'b00});
        end else if (is_4dw()) begin
          for (int k = 7; k >= 1; k--) image.push_back(address[8*k+:8]);
          image.push_back({address[7:2], 2'b00});
        end else begin
          for (int k = 3; k >= 1; k--) image.push_back(address[8*k+:8]);
          image.push_back({address[7:2], 2'b00});
        end
      end
      return image;
    endfunction

    // TLP bytes: header, payload, digest
    function bytes_t pack();
      bytes_t image;
      image = header_bytes();
      for (int n = 0; n < payload_dw(); n++) begin
        for (int k = 0; k < 4; k++) image.push_back(payload[n][8*k+:8]);
      end
      if (td) for (int k = 0; k < 4; k++) image.push_back(ecrc[8*k+:8]);
      return image;
    endfunction

    // Link frame: framing DW with sequence number and length, TLP, LCRC (inverted when nullified)
    function bytes_t link_frame(seq_t seq, bit nullified = 0);
      bytes_t       image;
      bytes_t       body;
      frame_dw_t    framing;
      logic  [31:0] crc;
      body = pack();
      framing = '0;
      framing.seq = seq;
      framing.len_dw = 11'(frame_dw());
      for (int k = 0; k < 4; k++) image.push_back(framing[8*k+:8]);
      image = {image, body};
      crc = lcrc(seq, body);
      if (nullified) crc = ~crc;
      for (int k = 0; k < 4; k++) image.push_back(crc[8*k+:8]);
      return image;
    endfunction

    // Internal frame toward kus_dll_tx: internal framing DW, TLP, zero LCRC DW
    function bytes_t internal_frame(port_t src_port = '0, disp_e disp = DISP_FWD);
      bytes_t        image;
      int_frame_dw_t framing;
      framing = '0;
      framing.len_dw = 11'(frame_dw());
      framing.src_port = src_port;
      framing.disp = disp;
      for (int k = 0; k < 4; k++) image.push_back(framing[8*k+:8]);
      image = {image, pack()};
      for (int k = 0; k < 4; k++) image.push_back(8'h00);
      return image;
    endfunction

    // Fill a random memory write, read or completion of up to max_dw payload DW
    function void fill_random(int max_dw = 32);
      int kind = $urandom_range(4);
      int dws = $urandom_range(max_dw < 1 ? 1 : max_dw, 1);
      payload.delete();
      td = ($urandom_range(7) == 0);
      ecrc = $urandom;
      tc = 3'($urandom);
      attr = 3'($urandom);
      requester_id = 16'($urandom);
      tag = 8'($urandom);
      case (kind)
        0, 1: begin
          fmt = (kind == 0) ? FMT_3DW_D : FMT_4DW_D;
          tlp_type = TYPE_MEM;
          length = 10'(dws);
          address = (kind == 0) ? {32'h0, $urandom} : {$urandom, $urandom};
          if (kind == 1 && address[63:32] == 0) address[40] = 1'b1;
          first_be = 4'hF;
          last_be = (dws == 1) ? 4'h0 : 4'hF;
          for (int n = 0; n < dws; n++) payload.push_back($urandom);
        end
        2: begin
          fmt = FMT_3DW;
          tlp_type = TYPE_MEM;
          length = 10'(dws);
          address = {32'h0, $urandom};
          first_be = 4'hF;
          last_be = (dws == 1) ? 4'h0 : 4'hF;
        end
        3: begin
          fmt = FMT_3DW_D;
          tlp_type = TYPE_CPL;
          length = 10'(dws);
          completer_id = 16'($urandom);
          byte_count = 12'(4 * dws);
          lower_address = 7'($urandom);
          for (int n = 0; n < dws; n++) payload.push_back($urandom);
        end
        default: begin
          fmt = FMT_3DW;
          tlp_type = TYPE_CPL;
          length = 0;
          completer_id = 16'($urandom);
          status = CPL_UR;
        end
      endcase
    endfunction

    // One-segment TLP: a posted write of one DW, or a one-DW read
    function void fill_small(bit read = 0);
      fill_random(1);
      fmt = read ? FMT_3DW : FMT_3DW_D;
      tlp_type = TYPE_MEM;
      td = 0;
      length = 1;
      address = {32'h0, $urandom};
      first_be = 4'hF;
      last_be = 4'h0;
      payload.delete();
      if (!read) payload.push_back($urandom);
    endfunction

    function string describe();
      return $sformatf("tlp %0d fmt %0d type %02h len %0d td %0d", id, fmt, tlp_type, payload_dw(),
                       td);
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // DLLP
  // ---------------------------------------------------------------------------------------------

  typedef enum int {
    DK_ACK,
    DK_NAK,
    DK_INITFC1,
    DK_INITFC2,
    DK_UPDATEFC,
    DK_FEATURE,
    DK_PM_ENTER_L1,
    DK_PM_ENTER_L23,
    DK_PM_AS_REQ_L1,
    DK_PM_REQ_ACK,
    DK_VENDOR,
    DK_NOP,
    DK_UNKNOWN
  } dllp_kind_e;

  // Scale field of an FC DLLP: 0 when Scaled FC is not in use, else 1, 2, 3 for factor 1, 4, 16
  function automatic int scale_shift(logic [1:0] scale);
    return (scale == 2'd3) ? 4 : (scale == 2'd2) ? 2 : 0;
  endfunction

  // A DLLP with its fields. encode() gives kus_pkg::dllp_t, encode_crc() adds the CRC, and
  // decode() reads a received dllp_t.
  class kus_dllp;
    dllp_kind_e kind;
    seq_t seq;
    cls_e fc_cls;
    logic [2:0] vc;
    logic [1:0] hdr_scale;
    logic [7:0] hdr_fc;
    logic [1:0] data_scale;
    logic [11:0] data_fc;
    logic feature_ack;
    logic [22:0] feature_support;
    dllp_t raw;

    function new(dllp_kind_e kind = DK_NOP);
      this.kind = kind;
      seq = 0;
      fc_cls = CLS_P;
      vc = 0;
      hdr_scale = 0;
      hdr_fc = 0;
      data_scale = 0;
      data_fc = 0;
      feature_ack = 0;
      feature_support = 0;
      raw = 0;
    endfunction

    static function kus_dllp make_acknak(bit nak, seq_t seq);
      kus_dllp dllp = new(nak ? DK_NAK : DK_ACK);
      dllp.seq = seq;
      return dllp;
    endfunction

    static function kus_dllp make_feature(bit ack, logic [22:0] support);
      kus_dllp dllp = new(DK_FEATURE);
      dllp.feature_ack = ack;
      dllp.feature_support = support;
      return dllp;
    endfunction

    // FC DLLP carrying raw field values and scale codes
    static function kus_dllp make_fc(dllp_kind_e kind, cls_e fc_cls, logic [1:0] hdr_scale,
                                     logic [7:0] hdr_fc, logic [1:0] data_scale,
                                     logic [11:0] data_fc);
      kus_dllp dllp = new(kind);
      dllp.fc_cls = fc_cls;
      dllp.hdr_scale = hdr_scale;
      dllp.hdr_fc = hdr_fc;
      dllp.data_scale = data_scale;
      dllp.data_fc = data_fc;
      return dllp;
    endfunction

    function bit is_fc();
      return kind inside {DK_INITFC1, DK_INITFC2, DK_UPDATEFC};
    endfunction

    // Content bytes as kus_pkg::dllp_t, byte 0 in bits 7:0
    function dllp_t encode();
      logic [7:0] b[4];
      logic [3:0] fc_type;
      b = '{default: 8'h00};
      case (kind)
        DK_ACK, DK_NAK: begin
          b[0] = (kind == DK_ACK) ? DLLP_ACK : DLLP_NAK;
          b[2] = {4'h0, seq[11:8]};
          b[3] = seq[7:0];
        end
        DK_FEATURE: begin
          b[0] = DLLP_FEATURE;
          b[1] = {feature_ack, feature_support[22:16]};
          b[2] = feature_support[15:8];
          b[3] = feature_support[7:0];
        end
        DK_INITFC1, DK_INITFC2, DK_UPDATEFC: begin
          case (kind)
            DK_INITFC1: fc_type = DLLP_INITFC1_P;
            DK_INITFC2: fc_type = DLLP_INITFC2_P;
            default: fc_type = DLLP_UPDATEFC_P;
          endcase
          fc_type[1:0] = 2'(fc_cls);
          b[0] = {fc_type, 1'b0, vc};
          b[1] = {hdr_scale, hdr_fc[7:2]};
          b[2] = {hdr_fc[1:0], data_scale, data_fc[11:8]};
          b[3] = data_fc[7:0];
        end
        DK_PM_ENTER_L1: b[0] = DLLP_PM_ENTER_L1;
        DK_PM_ENTER_L23: b[0] = DLLP_PM_ENTER_L23;
        DK_PM_AS_REQ_L1: b[0] = DLLP_PM_AS_REQ_L1;
        DK_PM_REQ_ACK: b[0] = DLLP_PM_REQ_ACK;
        DK_VENDOR: b[0] = DLLP_VENDOR;
        DK_NOP: b[0] = DLLP_NOP;
        default: return raw;
      endcase
      return {b[3], b[2], b[1], b[0]};
    endfunction

    // Content and CRC as in segment bits 47:0
    function logic [47:0] encode_crc();
      dllp_t content = encode();
      return {dllp_crc(content), content};
    endfunction

    static function kus_dllp decode(dllp_t content);
      kus_dllp    dllp = new(DK_UNKNOWN);
      logic [7:0] b0;
      b0 = content[7:0];
      dllp.raw = content;
      case (b0)
        DLLP_ACK, DLLP_NAK: begin
          dllp.kind = (b0 == DLLP_ACK) ? DK_ACK : DK_NAK;
          dllp.seq = {content[19:16], content[31:24]};
        end
        DLLP_FEATURE: begin
          dllp.kind = DK_FEATURE;
          dllp.feature_ack = content[15];
          dllp.feature_support = {content[14:8], content[23:16], content[31:24]};
        end
        DLLP_PM_ENTER_L1: dllp.kind = DK_PM_ENTER_L1;
        DLLP_PM_ENTER_L23: dllp.kind = DK_PM_ENTER_L23;
        DLLP_PM_AS_REQ_L1: dllp.kind = DK_PM_AS_REQ_L1;
        DLLP_PM_REQ_ACK: dllp.kind = DK_PM_REQ_ACK;
        DLLP_VENDOR: dllp.kind = DK_VENDOR;
        DLLP_NOP: dllp.kind = DK_NOP;
        default: begin
          if (b0[3] == 1'b0 && b0[1:0] != 2'b11 && b0[7:6] != 2'b00) begin
            case (b0[7:6])
              2'b01: dllp.kind = DK_INITFC1;
              2'b11: dllp.kind = DK_INITFC2;
              default: dllp.kind = (b0[5] == 1'b0 || b0[4] == 1'b0) ? DK_UPDATEFC : DK_UNKNOWN;
            endcase
            if (b0[5:4] == 2'b11) dllp.kind = DK_UNKNOWN;
            dllp.fc_cls = cls_e'(b0[5:4]);
            dllp.vc = b0[2:0];
            dllp.hdr_scale = content[15:14];
            dllp.hdr_fc = {content[13:8], content[23:22]};
            dllp.data_scale = content[21:20];
            dllp.data_fc = {content[19:16], content[31:24]};
          end
        end
      endcase
      return dllp;
    endfunction

    function string describe();
      case (kind)
        DK_ACK: return $sformatf("Ack %0d", seq);
        DK_NAK: return $sformatf("Nak %0d", seq);
        DK_FEATURE: return $sformatf("Feature ack %0d support %06h", feature_ack, feature_support);
        DK_INITFC1, DK_INITFC2, DK_UPDATEFC:
        return $sformatf("%s %s hdr %0d/%0d data %0d/%0d", kind.name(), fc_cls.name(), hdr_fc,
                         hdr_scale, data_fc, data_scale);
        default: return kind.name();
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // Packets and segments
  // ---------------------------------------------------------------------------------------------

  // One packet on the link: the whole TLP frame or the six DLLP bytes, with the nullify marker.
  // drop and corrupt are requests that the sender makes of the link channel.
  class kus_dl_pkt;
    bit is_dllp;
    bit nullify;
    bytes_t data;  // whole frame, or the 6 DLLP bytes
    int tlp_id;  // testbench tag of the TLP, -1 for none
    bit replay;  // set by the sender on a replayed frame
    bit drop;  // the sender asks the channel to lose it
    bit corrupt;  // the sender asks the channel to damage its LCRC

    function new();
      is_dllp = 0;
      nullify = 0;
      tlp_id = -1;
      replay = 0;
      drop = 0;
      corrupt = 0;
    endfunction

    static function kus_dl_pkt from_dllp(kus_dllp dllp);
      kus_dl_pkt   pkt = new();
      logic [47:0] image;
      image = dllp.encode_crc();
      pkt.is_dllp = 1;
      for (int k = 0; k < 6; k++) pkt.data.push_back(image[8*k+:8]);
      return pkt;
    endfunction

    function dllp_t dllp_content();
      return {data[3], data[2], data[1], data[0]};
    endfunction

    function bit dllp_crc_ok();
      return dllp_crc(dllp_content()) == {data[5], data[4]};
    endfunction

    function seq_t frame_seq();
      return {data[1][3:0], data[0]};
    endfunction

    function int frame_len_dw();
      return int'({data[3][2:0], data[2]});
    endfunction

    function bytes_t frame_tlp();
      bytes_t body;
      for (int i = 4; i < data.size() - 4; i++) body.push_back(data[i]);
      return body;
    endfunction

    function logic [31:0] frame_lcrc();
      int n = data.size();
      return {data[n-1], data[n-2], data[n-3], data[n-4]};
    endfunction

    function bit lcrc_ok();
      bytes_t body;
      body = frame_tlp();
      return frame_lcrc() == lcrc(frame_seq(), body);
    endfunction

    function kus_dl_pkt copy();
      kus_dl_pkt other = new();
      other.is_dllp = is_dllp;
      other.nullify = nullify;
      other.data = data;
      other.tlp_id = tlp_id;
      other.replay = replay;
      other.drop = drop;
      other.corrupt = corrupt;
      return other;
    endfunction
  endclass

  // Cut a packet into segments. A DLLP takes one segment with last_dw 1.
  function automatic void pkt_to_segs(kus_dl_pkt pkt, ref seg_t segs[$]);
    seg_t seg;
    int   count;
    if (pkt.is_dllp) begin
      seg = '0;
      seg.valid = 1;
      seg.sop = 1;
      seg.dllp = 1;
      seg.eop = 1;
      seg.last_dw = 3'd1;
      for (int k = 0; k < 6; k++) seg.data[8*k+:8] = pkt.data[k];
      segs.push_back(seg);
      return;
    end
    count = (pkt.data.size() + SEG_BYTES - 1) / SEG_BYTES;
    for (int s = 0; s < count; s++) begin
      seg = '0;
      seg.valid = 1;
      seg.sop = (s == 0);
      seg.eop = (s == count - 1);
      for (int k = 0; k < SEG_BYTES; k++) begin
        if (s * SEG_BYTES + k < pkt.data.size()) seg.data[8*k+:8] = pkt.data[s*SEG_BYTES+k];
      end
      if (seg.eop) begin
        seg.last_dw = 3'(((pkt.data.size() / 4) - 1) % SEG_DWS);
        seg.nullify = pkt.nullify;
      end
      segs.push_back(seg);
    end
  endfunction

  // DWs of a packet on the receive stream
  function automatic void pkt_to_dws(kus_dl_pkt pkt, ref rx_dw_t dws[$]);
    rx_dw_t dw;
    int     count;
    count = pkt.is_dllp ? 2 : pkt.data.size() / 4;
    for (int d = 0; d < count; d++) begin
      dw = '0;
      dw.valid = 1'b1;
      dw.tlp = !pkt.is_dllp && d == 0;
      dw.dllp = pkt.is_dllp && d == 0;
      dw.eop = d == count - 1;
      dw.nullify = !pkt.is_dllp && d == count - 1 && pkt.nullify;
      for (int k = 0; k < 4; k++) begin
        if (4 * d + k < pkt.data.size()) dw.data[8*k+:8] = pkt.data[4*d+k];
      end
      dws.push_back(dw);
    end
  endfunction

  // Collect segments into packets and report stream rule violations
  class kus_seg_assembler;
    string name;
    bit in_packet;
    kus_dl_pkt current;
    int errors;

    function new(string name);
      this.name = name;
      in_packet = 0;
      errors = 0;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 20) $display("ERROR %0t %s: %s", $time, name, what);
    endfunction

    function void flush();
      in_packet = 0;
    endfunction

    // Take one valid segment; returns a finished packet or null
    function kus_dl_pkt push(seg_t seg);
      kus_dl_pkt done;
      int        bytes;
      if (!seg.valid) return null;
      if (seg.sop) begin
        if (in_packet) error("start inside a packet");
        current = new();
        current.is_dllp = seg.dllp;
        in_packet = 1;
      end else if (!in_packet) begin
        error("segment without a start");
        return null;
      end
      if (current.is_dllp) begin
        if (!(seg.sop && seg.eop && seg.last_dw == 3'd1)) error("DLLP segment malformed");
        for (int k = 0; k < 6; k++) current.data.push_back(seg.data[8*k+:8]);
      end else begin
        bytes = seg.eop ? 4 * (int'(seg.last_dw) + 1) : SEG_BYTES;
        for (int k = 0; k < bytes; k++) current.data.push_back(seg.data[8*k+:8]);
      end
      if (!seg.eop) return null;
      current.nullify = seg.nullify;
      in_packet = 0;
      done = current;
      current = null;
      return done;
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // Reference data link layer of one side
  // ---------------------------------------------------------------------------------------------

  typedef enum int {
    REF_INACTIVE,
    REF_FEATURE,
    REF_INIT1,
    REF_INIT2,
    REF_ACTIVE
  } ref_state_e;

  // Credits of one class: header and data, cumulative since the last InitFC
  typedef struct {
    longint hdr;
    longint data;
  } credit_pair_t;

  // Data link layer of one side of a link. The owner sets the configuration and fault knobs,
  // drives link_up and link_hold, and every cycle calls tick(), then next_packet() while its
  // line budget allows, and receive() for each packet from the partner. TLPs to send go into
  // tx_queue; received TLPs come out of rx_delivered_bytes. retrain_request asks the PHY to
  // retrain after a REPLAY_NUM rollover, and retrain_done() reports the link back.
  class kus_dl_ref;
    string name;

    // Configuration, set before link-up
    bit feature_exchange;  // take part in DL_Feature
    bit scaled_fc_support;  // Local Scaled FC Supported
    int adv_hdr[NUM_CLS];  // credits this side advertises, 0 for infinite
    int adv_data[NUM_CLS];
    int replay_limit;
    int acknak_limit;
    int fc_init_period;
    int fc_update_period;
    int release_delay_max;  // most cycles before a received TLP's credits are released
    int release_delay_min;  // fewest, with the delay drawn evenly between the two
    bit hold_release[NUM_CLS];  // keep the credits of a class until cleared
    int keepalive_cycles;  // longest gap between UpdateFCs of a type, 0 for 16 update periods
    int init_fc_delay;  // cycles in FC_INIT1 before the first InitFC1 set, which then goes out before FC_INIT2
    // With init_fc_delay: cycles from the InitFC1 set that completes both records to the first
    // InitFC2 set, 0 to pack it right behind, -1 for the 4 cycles of init_fc_delay alone
    int init2_gap;
    // With init2_gap: the head of tx_queue goes right behind the InitFC1 set (1) or the first
    // InitFC2 set (2), in FC_INIT2, as a partner already in DL_Active may send it; 0 for none
    int init2_tlp_at;

    // Fault knobs: percentages, and one-shot requests by the testbench
    int corrupt_lcrc_pct;
    int drop_tlp_pct;
    int drop_ack_pct;
    int drop_updatefc_pct;
    int nullify_pct;  // send a TLP nullified first, then again good
    int corrupt_next_tlps;  // corrupt the LCRC of the next n new TLPs sent
    int skip_acks;  // suppress the next n Acks entirely
    int credit_overrun;  // send the next n TLPs that the partner's credits do not cover
    int overrun_sent;
    int silent_fc_cycles;  // send no InitFC2, and no UpdateFC for this long after DL_Active
    longint silent_until;
    bit oor_pending;
    bit oor_nak_q[$];
    seq_t oor_seq_q[$];

    // Link-up edge knobs: where the first DL_Feature and FC_INIT1 DLLPs fall after PL_LinkUp
    int feature_delay;  // cycles from link-up to the first Data_Link_Feature
    bit feature_ack_first;  // Feature Ack set already on the first Data_Link_Feature
    int feature_hold;  // no further Data_Link_Feature until this many cycles after link-up
    bit init1_behind_feature;  // InitFC1 set right behind the Data_Link_Feature with Feature Ack
    int init1_feature_gap;  // cycles from that Data_Link_Feature to the set, 0 for the same beat
    int init1_acknak_pos;  // Ack or Nak at the link's first InitFC1-Cpl: -1 ahead, 1 behind, 0 none
    int init1_acknak_gap;  // cycles between the two, 0 for the same beat
    bit init1_acknak_nak;
    seq_t init1_acknak_seq;
    int init1_acknak_init2_gap;  // cycles from that InitFC1-Cpl to the InitFC2 set
    longint link_up_cycle;
    bit feature_first_sent;
    bit init1_acknak_done;
    bit edge_acknak_pending;
    longint edge_acknak_at;

    // Link state from the PHY model
    bit link_up;
    bit link_hold;  // retraining or in L1: no replay timer, no transmission

    // DLCMSM
    ref_state_e state;
    bit partner_feature_seen;
    bit partner_feature_ack_seen;
    bit partner_scaled;
    bit scaled_active;
    int init_timer;
    int init_phase;  // FC DLLPs of the current InitFC set still to send
    longint init_hold_until;  // no InitFC before this cycle
    bit partner_init_seen[NUM_CLS];
    // InitFC1 of each type from the partner since its link came up
    bit partner_init1_sent[NUM_CLS];
    bit feature_pending;
    int feature_timer;
    bit init2_tlp_due;  // the init2_tlp_at TLP goes next
    bit init2_tlp_done;  // and has gone on this link

    // Transmit side
    seq_t next_transmit_seq;
    seq_t ackd_seq;
    kus_dl_pkt replay_buffer[$];  // unacknowledged frames, oldest first
    int replay_index;  // next frame of a replay in progress, -1 for none
    bit replay_pending;
    int replay_timer;
    bit replay_timer_running;
    int replay_num;
    bit retrain_request;  // REPLAY_NUM rolled over
    int replays;
    int rollovers;
    kus_tlp tx_queue[$];  // transaction layer TLPs waiting to be sent
    bit head_nullified;
    int nullified_sent;

    // Partner credits as this side tracks them
    credit_pair_t limit[NUM_CLS];
    credit_pair_t consumed[NUM_CLS];
    bit limit_hdr_inf[NUM_CLS];
    bit limit_data_inf[NUM_CLS];
    logic [1:0] limit_hdr_scale[NUM_CLS];
    logic [1:0] limit_data_scale[NUM_CLS];
    int max_outstanding_hdr;  // most posted credits offered and unused at once
    int max_outstanding_data;

    // Receive side
    seq_t next_rcv_seq;
    bit nak_scheduled;
    bit nak_pending;
    bit ack_pending;  // an Ack is due at the latency timer
    bit ack_now;  // an Ack is due at once, for a duplicate
    int acknak_timer;
    bit acknak_running;
    bytes_t rx_delivered_bytes[$];

    // Own credits as receiver
    credit_pair_t allocated[NUM_CLS];
    credit_pair_t received[NUM_CLS];
    credit_pair_t advertised[NUM_CLS];  // what the last FC DLLP of each class carried
    int release_when[$];
    cls_e release_cls[$];
    int release_data[$];
    bit update_due[NUM_CLS];
    bit update_urgent[NUM_CLS];
    int update_timer[NUM_CLS];
    int keepalive_timer[NUM_CLS];
    logic [1:0] own_hdr_scale[NUM_CLS];
    logic [1:0] own_data_scale[NUM_CLS];

    // Statistics and errors
    longint cycle;
    int errors;
    int tlps_sent;
    int tlps_received;
    int bad_tlps;
    int duplicates;
    int naks_sent;
    int acks_sent;
    int naks_received;
    int acks_received;
    int oor_received;
    int nullified_received;
    int nullified_len_dw[$];  // frame length of each nullified frame received
    int bad_dllps;
    int oor_allowed;  // out-of-range Acks or Naks from the partner that a test expects
    int updatefcs_received;
    int initfc_gap_max;  // longest gap between InitFC sets seen from the partner
    longint last_initfc_cycle;
    bit verbose;

    function new(string name);
      this.name = name;
      feature_exchange = 1;
      scaled_fc_support = 1;
      adv_hdr = '{320, 64, 320};
      adv_data = '{2048, 64, 1152};
      replay_limit = 900;
      acknak_limit = 60;
      fc_init_period = 1200;
      fc_update_period = 60;
      release_delay_max = 40;
      release_delay_min = 0;
      hold_release = '{0, 0, 0};
      corrupt_lcrc_pct = 0;
      drop_tlp_pct = 0;
      drop_ack_pct = 0;
      drop_updatefc_pct = 0;
      nullify_pct = 0;
      corrupt_next_tlps = 0;
      skip_acks = 0;
      credit_overrun = 0;
      overrun_sent = 0;
      silent_fc_cycles = 0;
      silent_until = 0;
      keepalive_cycles = 0;
      init_fc_delay = 0;
      init2_gap = -1;
      init2_tlp_at = 0;
      oor_pending = 0;
      oor_nak_q.delete();
      oor_seq_q.delete();
      feature_delay = 0;
      feature_ack_first = 0;
      feature_hold = 0;
      init1_behind_feature = 0;
      init1_feature_gap = 0;
      init1_acknak_pos = 0;
      init1_acknak_gap = 0;
      init1_acknak_nak = 0;
      init1_acknak_seq = 0;
      init1_acknak_init2_gap = 12;
      link_up_cycle = 0;
      verbose = 0;
      errors = 0;
      cycle = 0;
      link_up = 0;
      link_hold = 0;
      tlps_sent = 0;
      tlps_received = 0;
      bad_tlps = 0;
      duplicates = 0;
      naks_sent = 0;
      acks_sent = 0;
      naks_received = 0;
      acks_received = 0;
      oor_received = 0;
      nullified_received = 0;
      nullified_len_dw.delete();
      bad_dllps = 0;
      oor_allowed = 0;
      nullified_sent = 0;
      updatefcs_received = 0;
      replays = 0;
      rollovers = 0;
      initfc_gap_max = 0;
      last_initfc_cycle = -1;
      max_outstanding_hdr = 0;
      max_outstanding_data = 0;
      purge();
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 20) $display("ERROR %0t %s: %s", $time, name, what);
    endfunction

    function void note(string what);
      if (verbose) $display("%0t %s: %s", $time, name, what);
    endfunction

    // Forget every link state, as at DL_Down
    function void purge();
      state = REF_INACTIVE;
      partner_feature_seen = 0;
      partner_feature_ack_seen = 0;
      partner_scaled = 0;
      scaled_active = 0;
      init_timer = 0;
      init_phase = 0;
      init_hold_until = 0;
      feature_pending = 0;
      feature_timer = 0;
      init2_tlp_due = 0;
      init2_tlp_done = 0;
      feature_first_sent = 0;
      init1_acknak_done = 0;
      edge_acknak_pending = 0;
      next_transmit_seq = 0;
      ackd_seq = 12'hFFF;
      replay_buffer.delete();
      replay_index = -1;
      replay_pending = 0;
      replay_timer = 0;
      replay_timer_running = 0;
      replay_num = 0;
      retrain_request = 0;
      head_nullified = 0;
      next_rcv_seq = 0;
      nak_scheduled = 0;
      nak_pending = 0;
      ack_pending = 0;
      ack_now = 0;
      acknak_timer = 0;
      acknak_running = 0;
      for (int c = 0; c < NUM_CLS; c++) begin
        partner_init_seen[c] = 0;
        partner_init1_sent[c] = 0;
        limit[c] = '{0, 0};
        consumed[c] = '{0, 0};
        limit_hdr_inf[c] = 0;
        limit_data_inf[c] = 0;
        limit_hdr_scale[c] = 0;
        limit_data_scale[c] = 0;
        update_due[c] = 0;
        update_urgent[c] = 0;
        update_timer[c] = 0;
        keepalive_timer[c] = 0;
        received[c] = '{0, 0};
      end
      drop_injected();
    endfunction

    // Injected Acks and Naks not yet sent are lost with the link
    function void drop_injected();
      if (oor_pending) note($sformatf("%0d injected Acks and Naks dropped", oor_seq_q.size()));
      oor_pending = 0;
      oor_nak_q.delete();
      oor_seq_q.delete();
    endfunction

    // Credits still held by TLPs received before a DL_Down are released on their own schedule,
    // so the new advertisement starts from what is free.
    function void start_credits();
      int held_hdr[NUM_CLS];
      int held_data[NUM_CLS];
      for (int c = 0; c < NUM_CLS; c++) begin
        held_hdr[c] = 0;
        held_data[c] = 0;
      end
      foreach (release_cls[i]) begin
        held_hdr[release_cls[i]]++;
        held_data[release_cls[i]] += release_data[i];
      end
      for (int c = 0; c < NUM_CLS; c++) begin
        allocated[c].hdr = (adv_hdr[c] == 0) ? 0 : adv_hdr[c] - held_hdr[c];
        allocated[c].data = (adv_data[c] == 0) ? 0 : adv_data[c] - held_data[c];
        received[c] = '{0, 0};
      end
    endfunction

    function bit hdr_infinite(int c);
      return adv_hdr[c] == 0;
    endfunction

    function bit data_infinite(int c);
      return adv_data[c] == 0;
    endfunction

    // Scale code and shift of a value this side advertises
    function void choose_scale(int value, int field_max, output logic [1:0] code);
      if (!scaled_active) code = 2'd0;
      else if (value <= field_max) code = 2'd1;
      else if (value / 4 <= field_max) code = 2'd2;
      else code = 2'd3;
    endfunction

    // Value to advertise: capped to the unscaled field without Scaled FC, rounded down to the
    // scale factor with it
    function longint offer_hdr(int c);
      longint offer = allocated[c].hdr;
      int     shift = scale_shift(own_hdr_scale[c]);
      if (!scaled_active && offer - received[c].hdr > 127) offer = received[c].hdr + 127;
      return (offer >> shift) << shift;
    endfunction

    function longint offer_data(int c);
      longint offer = allocated[c].data;
      int     shift = scale_shift(own_data_scale[c]);
      if (!scaled_active && offer - received[c].data > 2047) offer = received[c].data + 2047;
      return (offer >> shift) << shift;
    endfunction

    function kus_dllp fc_dllp(dllp_kind_e kind, cls_e c);
      longint  hdr_value;
      longint  data_value;
      kus_dllp dllp;
      hdr_value = hdr_infinite(c) ? 0 : offer_hdr(c);
      data_value = data_infinite(c) ? 0 : offer_data(c);
      dllp = kus_dllp::make_fc(kind, c, own_hdr_scale[c],
                               8'(hdr_value >> scale_shift(own_hdr_scale[c])), own_data_scale[c],
                               12'(data_value >> scale_shift(own_data_scale[c])));
      advertised[c].hdr = hdr_value;
      advertised[c].data = data_value;
      return dllp;
    endfunction

    // Pick the scale of each class once Scaled FC is known
    function void fix_scales();
      logic [1:0] code;
      for (int c = 0; c < NUM_CLS; c++) begin
        choose_scale(adv_hdr[c], 127, code);
        own_hdr_scale[c] = code;
        choose_scale(adv_data[c], 2047, code);
        own_data_scale[c] = code;
      end
    endfunction

    // One cycle of timers. Call once per clock before the packet exchange.
    function void tick();
      cycle++;
      if (!link_up) begin
        if (state != REF_INACTIVE) begin
          note("link down, purge");
          purge();
        end
        drop_injected();
        return;
      end
      if (state == REF_INACTIVE) begin
        link_up_cycle = cycle;
        start_credits();
        scaled_active = 0;
        fix_scales();
        if (feature_exchange) begin
          state = REF_FEATURE;
          feature_pending = 1;
          feature_timer = 0;
        end else begin
          enter_init1();
        end
      end

      // Resend Data_Link_Feature and InitFC sets on their period
      if (state == REF_FEATURE) begin
        feature_timer++;
        if (feature_timer >= fc_init_period) begin
          feature_timer = 0;
          feature_pending = 1;
        end
      end
      if (state == REF_INIT1 || state == REF_INIT2) begin
        init_timer++;
        if (init_timer >= fc_init_period) begin
          init_timer = 0;
          init_phase = 3;
        end
      end

      // Release received credits
      for (int i = 0; i < release_when.size(); i++) begin
        if (hold_release[release_cls[i]]) continue;
        if (release_when[i] <= 0) begin
          cls_e c = release_cls[i];
          if (!update_due[c]) update_timer[c] = 0;
          if (state == REF_ACTIVE && offer_hdr(c) - received[c].hdr < 1) update_urgent[c] = 1;
          if (state == REF_ACTIVE && c != CLS_NP && offer_data(c) - received[c].data < 32) begin
            update_urgent[c] = 1;
          end
          allocated[c].hdr++;
          allocated[c].data += release_data[i];
          update_due[c] = 1;
          release_when.delete(i);
          release_cls.delete(i);
          release_data.delete(i);
          i--;
        end else begin
          release_when[i]--;
        end
      end
      for (int c = 0; c < NUM_CLS; c++) begin
        if (update_due[c]) update_timer[c]++;
        keepalive_timer[c]++;
      end

      // Ack coalescing timer
      if (acknak_running) acknak_timer++;

      // Replay timer, held while retraining
      if (replay_timer_running && !link_hold && !retrain_request) begin
        replay_timer++;
        if (replay_timer >= replay_limit) begin
          note("replay timer expired");
          start_replay();
        end
      end
    endfunction

    function void enter_init1();
      state = REF_INIT1;
      init_timer = 0;
      init_phase = 3;
      init_hold_until = cycle + init_fc_delay;
      for (int c = 0; c < NUM_CLS; c++) partner_init_seen[c] = 0;
    endfunction

    // With init_fc_delay, FC_INIT1 lasts until this side's first InitFC1 set is out
    function bit init1_held();
      return init_fc_delay > 0 && (cycle < init_hold_until || init_phase > 0);
    endfunction

    function void enter_init2();
      state = REF_INIT2;
      init_timer = 0;
      init_phase = 3;
    endfunction

    function void start_replay();
      if (replay_buffer.size() == 0) return;
      replay_num++;
      replays++;
      if (replay_num == 4) begin
        replay_num = 0;
        rollovers++;
        retrain_request = 1;
        note("REPLAY_NUM rolled over, retrain requested");
      end
      replay_pending = 1;
      replay_timer = 0;
      replay_timer_running = 1;
    endfunction

    // The PHY model calls this when the retrain it was asked for has finished
    function void retrain_done();
      retrain_request = 0;
    endfunction

    function bit tlp_allowed(kus_tlp tlp);
      if (((next_transmit_seq - ackd_seq - 1) & 12'hFFF) >= 2047) return 0;
      if (credit_overrun > 0) return 1;
      return tlp_covered(tlp);
    endfunction

    // The partner's limit covers the TLP whole
    function bit tlp_covered(kus_tlp tlp);
      int     c = int'(tlp.cls());
      longint need_data = tlp.dat_credits();
      if (!limit_hdr_inf[c] && limit[c].hdr - consumed[c].hdr < 1) return 0;
      if (!limit_data_inf[c] && limit[c].data - consumed[c].data < need_data) return 0;
      return 1;
    endfunction

    // Pick the next packet to send, in the transmit priority order. Returns null when nothing is
    // due. The caller sends it at once.
    function kus_dl_pkt next_packet();
      kus_dl_pkt pkt;
      kus_dllp   dllp;
      if (!link_up || link_hold || state == REF_INACTIVE) return null;

      // Nak, then Ack
      if (nak_pending) begin
        nak_pending = 0;
        naks_sent++;
        ack_pending = 0;
        ack_now = 0;
        acknak_running = 0;
        acknak_timer = 0;
        return kus_dl_pkt::from_dllp(kus_dllp::make_acknak(1, next_rcv_seq - 1));
      end
      if (oor_pending) begin
        bit   is_nak = oor_nak_q.pop_front();
        seq_t seq = oor_seq_q.pop_front();
        oor_pending = oor_seq_q.size() > 0;
        note($sformatf("injected %s %0d", is_nak ? "Nak" : "Ack", seq));
        return kus_dl_pkt::from_dllp(kus_dllp::make_acknak(is_nak, seq));
      end
      if (edge_acknak_pending && cycle >= edge_acknak_at) begin
        edge_acknak_pending = 0;
        note($sformatf("%s %0d behind the InitFC1-Cpl", init1_acknak_nak ? "Nak" : "Ack",
                       init1_acknak_seq));
        return kus_dl_pkt::from_dllp(kus_dllp::make_acknak(init1_acknak_nak, init1_acknak_seq));
      end
      if (ack_now || (ack_pending && acknak_timer >= acknak_limit && !nak_scheduled)) begin
        ack_now = 0;
        ack_pending = 0;
        acknak_running = 0;
        acknak_timer = 0;
        if (skip_acks > 0) begin
          skip_acks--;
        end else begin
          acks_sent++;
          pkt = kus_dl_pkt::from_dllp(kus_dllp::make_acknak(0, next_rcv_seq - 1));
          if ($urandom_range(99) < drop_ack_pct) pkt.drop = 1;
          return pkt;
        end
      end

      // Urgent UpdateFC
      if (state == REF_ACTIVE && cycle >= silent_until) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (update_urgent[c] && !(hdr_infinite(c) && data_infinite(c))) return send_update(c);
        end
      end

      // Replayed TLPs
      if (state == REF_ACTIVE && !retrain_request) begin
        if (replay_index < 0 && replay_pending) begin
          replay_pending = 0;
          replay_index = 0;
        end
        if (replay_index >= 0) begin
          if (replay_index < replay_buffer.size()) begin
            pkt = replay_buffer[replay_index].copy();
            pkt.replay = 1;
            replay_index++;
            if (replay_index >= replay_buffer.size()) replay_index = -1;
            return pkt;
          end
          replay_index = -1;
        end
      end

      // The TLP that init2_tlp_at places behind an InitFC set
      if (init2_tlp_due && (state == REF_INIT2 || state == REF_ACTIVE) && replay_index < 0 &&
          !replay_pending && !retrain_request && tx_queue.size() > 0 && tlp_allowed(tx_queue[0])) begin
        init2_tlp_due = 0;
        init2_tlp_done = 1;
        return send_new_tlp();
      end

      // InitFC sets and other UpdateFCs
      if ((state == REF_INIT1 || (state == REF_INIT2 && silent_fc_cycles == 0)) && init_phase > 0 &&
          cycle >= init_hold_until) begin
        cls_e c = cls_e'(3 - init_phase);
        dllp_kind_e kind = (state == REF_INIT1) ? DK_INITFC1 : DK_INITFC2;

        // Place the Ack or Nak of the edge knob ahead of the first InitFC1-Cpl, or arm it behind
        if (init1_acknak_pos != 0 && !init1_acknak_done && kind == DK_INITFC1 && c == CLS_CPL)
        begin
          init1_acknak_done = 1;
          if (init1_acknak_pos < 0) begin
            init_hold_until = cycle + init1_acknak_gap;
            note($sformatf("%s %0d ahead of the InitFC1-Cpl", init1_acknak_nak ? "Nak" : "Ack",
                           init1_acknak_seq));
            return kus_dl_pkt::from_dllp(kus_dllp::make_acknak(init1_acknak_nak,
                                                               init1_acknak_seq));
          end
          edge_acknak_pending = 1;
          edge_acknak_at = cycle + init1_acknak_gap;
        end
        init_phase--;
        pkt = kus_dl_pkt::from_dllp(fc_dllp(kind, c));
        // Start the InitFC2 set init2_gap cycles after the InitFC1 set that completes both
        // records, and arm the TLP to follow one of the two sets
        if (init_fc_delay > 0 && init2_gap >= 0 && init_phase == 0) begin
          if (state == REF_INIT1 && partner_init_seen[0] && partner_init_seen[1] &&
              partner_init_seen[2]) begin
            enter_init2();
            init_hold_until = cycle + init2_gap;
            init2_tlp_due = (init2_tlp_at == 1);
          end else if (state == REF_INIT2 && init2_tlp_at == 2 && !init2_tlp_done) begin
            init2_tlp_due = 1;
          end
          return pkt;
        end
        // Start the InitFC2 set 4 cycles after the InitFC1 set. An InitFC2 within a cycle of
        // the InitFC1 set that completes the partner's records is a separate case, which this
        // knob leaves out.
        if (state == REF_INIT1 && init_fc_delay > 0 && init_phase == 0 && partner_init_seen[0] &&
            partner_init_seen[1] && partner_init_seen[2]) begin
          enter_init2();
          init_hold_until = cycle + 4;
        end

        // Keep the InitFC2 set clear of the port's FC_INIT1 exit while the edge Ack or Nak is armed
        if (init1_acknak_pos != 0 && kind == DK_INITFC1 && state == REF_INIT2) begin
          init_hold_until = cycle + init1_acknak_init2_gap;
        end
        return pkt;
      end
      if (state == REF_ACTIVE && cycle >= silent_until) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (hdr_infinite(c) && data_infinite(c)) continue;
          if ((update_due[c] && update_timer[c] >= fc_update_period) ||
              keepalive_timer[c] >= ((keepalive_cycles > 0) ? keepalive_cycles :
                                     16 * fc_update_period)) begin
            return send_update(c);
          end
        end
      end

      // New TLPs, a nullified copy first when asked
      if (state == REF_ACTIVE && replay_index < 0 && !replay_pending && !retrain_request) begin
        if (tx_queue.size() > 0 && tlp_allowed(tx_queue[0])) return send_new_tlp();
      end

      // Data_Link_Feature
      if (state == REF_FEATURE && feature_pending && (feature_delay > 0 || feature_hold > 0 ||
          feature_ack_first || init1_behind_feature)) begin
        return edge_feature();
      end
      if (state == REF_FEATURE && feature_pending) begin
        feature_pending = 0;
        return kus_dl_pkt::from_dllp(kus_dllp::make_feature(
            partner_feature_seen, {22'h0, scaled_fc_support}));
      end
      return null;
    endfunction

    // Data_Link_Feature under the edge knobs. The first waits feature_delay cycles after link-up
    // and the others until feature_hold. With init1_behind_feature, the one with Feature Ack
    // ends DL_Feature here, and the InitFC1 set follows init1_feature_gap cycles later.
    function kus_dl_pkt edge_feature();
      kus_dl_pkt pkt;
      bit        ack = partner_feature_seen || feature_ack_first;
      longint    due = link_up_cycle + (feature_first_sent ? feature_hold : feature_delay);
      if (cycle < due) return null;
      feature_pending = 0;
      feature_first_sent = 1;
      pkt = kus_dl_pkt::from_dllp(kus_dllp::make_feature(ack, {22'h0, scaled_fc_support}));
      if (init1_behind_feature && ack) begin
        leave_feature();
        init_hold_until = cycle + init1_feature_gap;
        note($sformatf("InitFC1 set %0d cycles behind the Feature Ack", init1_feature_gap));
      end
      return pkt;
    endfunction

    function kus_dl_pkt send_update(int c);
      kus_dl_pkt pkt;
      update_due[c] = 0;
      update_urgent[c] = 0;
      update_timer[c] = 0;
      keepalive_timer[c] = 0;
      pkt = kus_dl_pkt::from_dllp(fc_dllp(DK_UPDATEFC, cls_e'(c)));
      if ($urandom_range(99) < drop_updatefc_pct) pkt.drop = 1;
      return pkt;
    endfunction

    function kus_dl_pkt send_new_tlp();
      kus_tlp    tlp;
      kus_dl_pkt pkt;
      kus_dl_pkt nullified;
      int        c;
      tlp = tx_queue[0];

      // Send a nullified copy ahead of the TLP; it takes no sequence number and no credits
      if (!head_nullified && nullify_pct > 0 && $urandom_range(99) < nullify_pct) begin
        head_nullified = 1;
        nullified = new();
        nullified.data = tlp.link_frame(next_transmit_seq, 1);
        nullified.nullify = 1;
        nullified.tlp_id = tlp.id;
        nullified_sent++;
        return nullified;
      end

      void'(tx_queue.pop_front());
      head_nullified = 0;
      c = int'(tlp.cls());

      // A TLP beyond the partner's limit is discarded there and takes no credit
      if (credit_overrun > 0 && !tlp_covered(tlp)) begin
        credit_overrun--;
        overrun_sent++;
      end else begin
        consumed[c].hdr += 1;
        consumed[c].data += tlp.dat_credits();
      end
      if (c == CLS_P && !limit_hdr_inf[c] && limit[c].hdr - consumed[c].hdr + 1 > max_outstanding_hdr)
      begin
        max_outstanding_hdr = int'(limit[c].hdr - consumed[c].hdr + 1);
      end
      if (c == CLS_P && !limit_data_inf[c] &&
          limit[c].data - consumed[c].data + tlp.dat_credits() > max_outstanding_data) begin
        max_outstanding_data = int'(limit[c].data - consumed[c].data + tlp.dat_credits());
      end
      pkt = new();
      pkt.data = tlp.link_frame(next_transmit_seq);
      pkt.tlp_id = tlp.id;
      replay_buffer.push_back(pkt.copy());
      next_transmit_seq++;
      tlps_sent++;
      if (!replay_timer_running) begin
        replay_timer_running = 1;
        replay_timer = 0;
      end
      pkt = pkt.copy();
      if (corrupt_next_tlps > 0) begin
        corrupt_next_tlps--;
        pkt.corrupt = 1;
      end else if ($urandom_range(99) < corrupt_lcrc_pct) begin
        pkt.corrupt = 1;
      end
      if ($urandom_range(99) < drop_tlp_pct) pkt.drop = 1;
      return pkt;
    endfunction

    // A packet arrives from the partner
    function void receive(kus_dl_pkt pkt);
      if (!link_up) return;
      if (pkt.is_dllp) receive_dllp(pkt);
      else receive_tlp(pkt);
    endfunction

    function void receive_dllp(kus_dl_pkt pkt);
      kus_dllp dllp;
      if (!pkt.dllp_crc_ok()) begin
        bad_dllps++;
        error($sformatf("DLLP with a bad CRC: %012h", {pkt.data[5], pkt.data[4], pkt.dllp_content()}));
        return;
      end
      dllp = kus_dllp::decode(pkt.dllp_content());
      note($sformatf("got %s", dllp.describe()));
      case (dllp.kind)
        DK_ACK, DK_NAK: receive_acknak(dllp);
        DK_FEATURE: begin
          if (state == REF_FEATURE) begin
            partner_feature_seen = 1;
            partner_scaled = dllp.feature_support[FEATURE_SCALED_FC_BIT];
            feature_pending = 1;
            if (dllp.feature_ack) begin
              partner_feature_ack_seen = 1;
              // The card's own Feature Ack ends DL_Feature, with the InitFC1 set behind it
              if (!init1_behind_feature) leave_feature();
            end
          end
        end
        DK_INITFC1, DK_INITFC2: receive_initfc(dllp);
        DK_UPDATEFC: receive_updatefc(dllp);
        DK_UNKNOWN: error($sformatf("unknown DLLP %08h", dllp.raw));
        default: ;
      endcase
    endfunction

    function void leave_feature();
      scaled_active = scaled_fc_support && partner_scaled && partner_feature_seen;
      fix_scales();
      enter_init1();
    endfunction

    function void receive_initfc(kus_dllp dllp);
      int c = int'(dllp.fc_cls);
      if (dllp.kind == DK_INITFC1 && c == 0) begin
        if (last_initfc_cycle >= 0 && cycle - last_initfc_cycle > initfc_gap_max) begin
          initfc_gap_max = int'(cycle - last_initfc_cycle);
        end
        last_initfc_cycle = cycle;
      end
      if (state == REF_FEATURE && dllp.kind == DK_INITFC1) leave_feature();

      // Check that the partner sent a whole InitFC1 set before its first InitFC2
      if (dllp.kind == DK_INITFC1) partner_init1_sent[c] = 1;
      if (dllp.kind == DK_INITFC2 && state != REF_ACTIVE &&
          !(partner_init1_sent[0] && partner_init1_sent[1] && partner_init1_sent[2])) begin
        error($sformatf("%s before an InitFC1 of every type (P %0d NP %0d Cpl %0d)",
                        dllp.describe(), partner_init1_sent[0], partner_init1_sent[1],
                        partner_init1_sent[2]));
      end
      if (state == REF_INIT1 || (state == REF_INIT2 && dllp.kind == DK_INITFC2)) begin
        if (!partner_init_seen[c]) begin
          partner_init_seen[c] = 1;
          limit_hdr_scale[c] = dllp.hdr_scale;
          limit_data_scale[c] = dllp.data_scale;
          limit_hdr_inf[c] = (dllp.hdr_fc == 0);
          limit_data_inf[c] = (dllp.data_fc == 0);
          limit[c].hdr = longint'(dllp.hdr_fc) << scale_shift(dllp.hdr_scale);
          limit[c].data = longint'(dllp.data_fc) << scale_shift(dllp.data_scale);
          consumed[c] = '{0, 0};
          check_scale(dllp);
          if (!scaled_active && (dllp.hdr_fc > 127 || dllp.data_fc > 2047)) begin
            error($sformatf("%s offers more than the unscaled limits", dllp.describe()));
          end
        end
      end
      if (state == REF_INIT1 && partner_init_seen[0] && partner_init_seen[1] &&
          partner_init_seen[2] && !init1_held()) begin
        enter_init2();
      end
      if (state == REF_INIT2 && dllp.kind == DK_INITFC2) go_active();
    endfunction

    // The partner must use scale codes only with Scaled FC in force, and values that fit
    function void check_scale(kus_dllp dllp);
      if (!scaled_active && (dllp.hdr_scale != 0 || dllp.data_scale != 0)) begin
        error($sformatf("%s with scale codes while Scaled FC is not in use", dllp.describe()));
      end
      if (scaled_active && (dllp.hdr_scale == 0 || dllp.data_scale == 0)) begin
        error($sformatf("%s without scale codes while Scaled FC is in use", dllp.describe()));
      end
    endfunction

    function void go_active();
      if (state != REF_ACTIVE) note("DL_Active");
      if (state != REF_ACTIVE && silent_fc_cycles > 0) silent_until = cycle + silent_fc_cycles;
      state = REF_ACTIVE;
      for (int c = 0; c < NUM_CLS; c++) keepalive_timer[c] = 0;
    endfunction

    function void receive_updatefc(kus_dllp dllp);
      int     c = int'(dllp.fc_cls);
      int     shift;
      longint modulus;
      longint field;
      updatefcs_received++;
      if (state == REF_INIT2) go_active();
      if (state != REF_ACTIVE) return;
      if (dllp.hdr_scale != limit_hdr_scale[c] || dllp.data_scale != limit_data_scale[c]) begin
        error($sformatf("%s changes the scale set at InitFC", dllp.describe()));
      end
      if (!limit_hdr_inf[c]) begin
        shift = scale_shift(limit_hdr_scale[c]);
        modulus = longint'(1) << (8 + shift);
        field = longint'(dllp.hdr_fc) << shift;
        limit[c].hdr += (field - limit[c].hdr) & (modulus - 1);
      end
      if (!limit_data_inf[c]) begin
        shift = scale_shift(limit_data_scale[c]);
        modulus = longint'(1) << (12 + shift);
        field = longint'(dllp.data_fc) << shift;
        limit[c].data += (field - limit[c].data) & (modulus - 1);
      end
      if (!scaled_active) begin
        if (!limit_hdr_inf[c] && limit[c].hdr - consumed[c].hdr > 127) begin
          error($sformatf("%s offers %0d headers to a partner without Scaled FC",
                          dllp.describe(), limit[c].hdr - consumed[c].hdr));
        end
        if (!limit_data_inf[c] && limit[c].data - consumed[c].data > 2047) begin
          error($sformatf("%s offers %0d data credits to a partner without Scaled FC",
                          dllp.describe(), limit[c].data - consumed[c].data));
        end
      end
    endfunction

    function void receive_acknak(kus_dllp dllp);
      int span;
      int offset;
      if (state != REF_ACTIVE && state != REF_INIT2) return;
      if (dllp.kind == DK_NAK) naks_received++;
      else acks_received++;
      span = (next_transmit_seq - 1 - ackd_seq) & 12'hFFF;
      offset = (dllp.seq - ackd_seq) & 12'hFFF;
      if (offset > span || replay_buffer.size() == 0 && offset != 0) begin
        oor_received++;
        if (oor_allowed > 0) oor_allowed--;
        else error($sformatf("%s out of range: ACKD_SEQ %0d NEXT_TRANSMIT_SEQ %0d",
                             dllp.describe(), ackd_seq, next_transmit_seq));
        return;
      end
      if (offset > 0) begin
        repeat (offset) begin
          void'(replay_buffer.pop_front());
          if (replay_index > 0) replay_index--;
        end
        if (replay_index == 0 && replay_buffer.size() == 0) replay_index = -1;
        ackd_seq = dllp.seq;
        replay_num = 0;
        if (replay_buffer.size() == 0) begin
          replay_timer_running = 0;
          replay_index = -1;
        end
        replay_timer = 0;
      end
      if (dllp.kind == DK_NAK) begin
        note($sformatf("Nak %0d, replay %0d frames", dllp.seq, replay_buffer.size()));
        start_replay();
      end
    endfunction

    function void receive_tlp(kus_dl_pkt pkt);
      seq_t   seq;
      int     distance;
      kus_tlp tlp;
      bytes_t body;
      cls_e   c;
      if (state != REF_INIT2 && state != REF_ACTIVE) return;
      body = pkt.frame_tlp();
      if (pkt.nullify) begin
        nullified_received++;
        nullified_len_dw.push_back(pkt.frame_len_dw());
        if (pkt.frame_lcrc() != ~lcrc(pkt.frame_seq(), body)) begin
          error($sformatf("nullified frame seq %0d without an inverted LCRC", pkt.frame_seq()));
        end
        // A nullified frame still runs to the length in its framing DW
        if (pkt.frame_len_dw() * 4 != pkt.data.size()) begin
          error($sformatf("nullified frame of %0d bytes with length field %0d DW", pkt.data.size(),
                          pkt.frame_len_dw()));
        end
        return;
      end
      if (pkt.data.size() < 20 || pkt.frame_len_dw() * 4 != pkt.data.size()) begin
        error($sformatf("frame of %0d bytes with length field %0d DW", pkt.data.size(),
                        pkt.frame_len_dw()));
      end
      if (!pkt.lcrc_ok()) begin
        bad_tlps++;
        note($sformatf("bad LCRC seq %0d", pkt.frame_seq()));
        schedule_nak();
        return;
      end
      if (state == REF_INIT2) go_active();
      seq = pkt.frame_seq();
      distance = (next_rcv_seq - seq) & 12'hFFF;
      if (seq == next_rcv_seq) begin
        next_rcv_seq++;
        nak_scheduled = 0;
        ack_pending = 1;
        if (!acknak_running) begin
          acknak_running = 1;
          acknak_timer = 0;
        end
        tlps_received++;
        body = pkt.frame_tlp();
        rx_delivered_bytes.push_back(body);
        c = tlp_class_of(body);
        received[c].hdr++;
        received[c].data += data_credits(payload_dw_of(body));
        if (!hdr_infinite(c) && received[c].hdr > advertised[c].hdr) begin
          error($sformatf("receiver overflow: %0d headers of class %s over %0d advertised",
                          received[c].hdr, c.name(), advertised[c].hdr));
        end
        if (!data_infinite(c) && received[c].data > advertised[c].data) begin
          error($sformatf("receiver overflow: %0d data credits of class %s over %0d advertised",
                          received[c].data, c.name(), advertised[c].data));
        end
        if (release_delay_min > 0) begin
          release_when.push_back($urandom_range(release_delay_max, release_delay_min));
        end else begin
          release_when.push_back($urandom_range(release_delay_max));
        end
        release_cls.push_back(c);
        release_data.push_back(data_credits(payload_dw_of(body)));
      end else if (distance >= 1 && distance <= 2048) begin
        duplicates++;
        ack_now = 1;
      end else begin
        note($sformatf("sequence gap: got %0d, expected %0d", seq, next_rcv_seq));
        schedule_nak();
      end
    endfunction

    function void schedule_nak();
      if (!nak_scheduled) begin
        nak_scheduled = 1;
        nak_pending = 1;
      end
    endfunction

    // Queue one Ack or Nak with the given sequence number, in range or not, at Nak priority.
    // Several queued in one cycle go out back to back. Those still queued when the link goes
    // down, or queued while it is down, are dropped.
    function void inject_acknak(bit is_nak, seq_t seq);
      oor_pending = 1;
      oor_nak_q.push_back(is_nak);
      oor_seq_q.push_back(seq);
    endfunction

    function bit idle();
      return replay_buffer.size() == 0 && tx_queue.size() == 0 && !ack_pending && !nak_pending &&
          release_when.size() == 0;
    endfunction

    function string summary();
      string text;
      text = $sformatf("%s: state %s sent %0d received %0d bad %0d dup %0d", name, state.name(),
                       tlps_sent, tlps_received, bad_tlps, duplicates);
      text = {text, $sformatf(" acks %0d/%0d naks %0d/%0d replays %0d rollovers %0d", acks_sent,
                              acks_received, naks_sent, naks_received, replays, rollovers)};
      text = {text, $sformatf(" oor %0d nullified %0d", oor_received, nullified_received)};
      return text;
    endfunction
  endclass

  // Class and payload of a TLP image
  function automatic cls_e tlp_class_of(const ref bytes_t body);
    tlp_hdr_t hdr = '0;
    for (int i = 0; i < 16 && i < body.size(); i++) hdr[8*i+:8] = body[i];
    return tlp_class(hdr);
  endfunction

  function automatic int payload_dw_of(const ref bytes_t body);
    tlp_hdr_t hdr = '0;
    for (int i = 0; i < 16 && i < body.size(); i++) hdr[8*i+:8] = body[i];
    if (!hdr_has_data(hdr)) return 0;
    return (hdr_length(hdr) == 0) ? 1024 : int'(hdr_length(hdr));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transmit-direction monitor
  // ---------------------------------------------------------------------------------------------

  // Watches the frames one side sends and the Acks and Naks it receives. New TLPs take
  // consecutive sequence numbers from 0. A replay starts at the oldest frame not yet purged by
  // an Ack or Nak that reached the sender, resends the frames up to the newest in order and with
  // the same bytes, and no new TLP goes out before a replay has finished. The sender gets
  // replay_latency cycles to act on an Ack or Nak.
  class kus_dl_link_mon;
    string name;
    bytes_t sent[int];  // frame bytes by sequence number
    bit any_sent;
    seq_t newest;  // newest sequence number sent
    seq_t last;  // sequence number of the last frame sent
    bit in_replay;
    seq_t acked;  // newest in-range Ack or Nak delivered to the sender
    seq_t acked_old;  // newest one delivered at least replay_latency cycles ago
    seq_t ack_seqs[$];
    longint ack_times[$];
    longint cycle;
    int replay_latency;
    bit full_ack_ends_replay;  // an Ack of the newest frame may end a replay after its frame in progress
    int errors;
    int frames;
    int new_frames;
    int replayed_frames;
    int replay_starts;
    int nullified;

    function new(string name);
      this.name = name;
      replay_latency = 64;
      full_ack_ends_replay = 0;
      errors = 0;
      frames = 0;
      new_frames = 0;
      replayed_frames = 0;
      replay_starts = 0;
      nullified = 0;
      cycle = 0;
      reset();
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 20) $display("ERROR %0t %s: %s", $time, name, what);
    endfunction

    // Forget the sequence state, as at DL_Down
    function void reset();
      sent.delete();
      any_sent = 0;
      newest = 12'hFFF;
      last = 12'hFFF;
      in_replay = 0;
      acked = 12'hFFF;
      acked_old = 12'hFFF;
      ack_seqs.delete();
      ack_times.delete();
    endfunction

    function void tick();
      cycle++;
      while (ack_times.size() > 0 && cycle - ack_times[0] >= replay_latency) begin
        acked_old = ack_seqs.pop_front();
        void'(ack_times.pop_front());
      end
    endfunction

    function bit outstanding(seq_t seq, seq_t from);
      int offset = (seq - from) & 12'hFFF;
      return offset >= 1 && offset <= ((newest - from) & 12'hFFF);
    endfunction

    // An Ack or Nak reached the sender; those out of range are ignored here
    function void acknak(seq_t seq);
      if (!any_sent) return;
      if (seq != acked && !outstanding(seq, acked)) return;
      acked = seq;
      ack_seqs.push_back(seq);
      ack_times.push_back(cycle);
      if (acked == newest) in_replay = 0;
    endfunction

    // A TLP frame left the sender; returns 1 for a new TLP
    function bit frame(kus_dl_pkt pkt);
      seq_t   seq;
      bytes_t body;
      frames++;
      seq = pkt.frame_seq();
      body = pkt.frame_tlp();
      if (pkt.data.size() != 4 * pkt.frame_len_dw()) begin
        error($sformatf("frame seq %0d: %0d bytes but length field %0d DW", seq, pkt.data.size(),
                        pkt.frame_len_dw()));
      end
      if (pkt.data[1][7:4] != 0 || pkt.data[3][7:3] != 0) begin
        error($sformatf("frame seq %0d: reserved framing bits set: %02h %02h", seq, pkt.data[1],
                        pkt.data[3]));
      end

      // Nullified frames take the next new number and leave the state alone
      if (pkt.nullify) begin
        nullified++;
        if (pkt.frame_lcrc() != ~lcrc(seq, body)) begin
          error($sformatf("nullified frame seq %0d without an inverted LCRC", seq));
        end
        if (seq != seq_t'(newest + 1)) begin
          error($sformatf("nullified frame seq %0d, expected the next new number %0d", seq,
                          seq_t'(newest + 1)));
        end
        return 0;
      end
      if (pkt.frame_lcrc() != lcrc(seq, body)) begin
        error($sformatf("frame seq %0d sent with a bad LCRC %08h, expected %08h", seq,
                        pkt.frame_lcrc(), lcrc(seq, body)));
      end

      // New TLP
      if (!any_sent || seq == seq_t'(newest + 1)) begin
        if (!any_sent && seq != 0) error($sformatf("first TLP after link-up has seq %0d", seq));
        if (in_replay && full_ack_ends_replay && acked == newest) begin
          // Replayed frames that were on their way at the Ack left the replay open
          in_replay = 0;
        end
        if (in_replay) begin
          error($sformatf("new TLP %0d before the replay reached %0d (last %0d)", seq, newest,
                          last));
        end
        any_sent = 1;
        newest = seq;
        last = seq;
        in_replay = 0;
        sent[seq] = pkt.data;
        new_frames++;
        return 1;
      end

      // Replayed TLP. A replay that has started may go on through frames that an Ack purged
      // since, so only its first frame must still be outstanding.
      replayed_frames++;
      if (!(in_replay && seq == seq_t'(last + 1)) && !outstanding(seq, acked_old)) begin
        error($sformatf("replayed frame %0d is not outstanding (Ack %0d, newest %0d)", seq,
                        acked_old, newest));
      end else if (!sent.exists(seq) || sent[seq] != pkt.data) begin
        error($sformatf("replayed frame %0d differs from the original", seq));
      end
      if (!(in_replay && seq == seq_t'(last + 1))) begin
        replay_starts++;
        if (((seq - 1 - acked_old) & 12'hFFF) > ((acked - acked_old) & 12'hFFF)) begin
          error($sformatf("replay starts at %0d, but the oldest unacknowledged is %0d", seq,
                          seq_t'(acked + 1)));
        end
      end
      last = seq;
      in_replay = (seq != newest);
      return 0;
    endfunction
  endclass

endpackage
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on SIDEEFFECT */
