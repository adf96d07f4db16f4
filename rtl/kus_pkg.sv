// Kuskokwim shared types
package kus_pkg;

  // Datapath geometry
  localparam int SEG_BYTES = 32;
  localparam int SEG_DWS = 8;
  localparam int SEG_BITS = 256;
  localparam int BEAT_SEGS = 4;
  localparam int NUM_STACKS = 3;
  localparam int STACK_SLOTS = 4;
  localparam int NUM_PORTS = 9;
  localparam int NUM_DS_PORTS = 8;
  localparam int LOCAL_PORT = 9;
  localparam int NUM_DESTS = 10;
  localparam int NUM_SOURCES = 4;
  localparam int LOCAL_SOURCE = 3;

  // Width of a count of the DLLPs in one beat of a x16 slot
  localparam int DLLP_CNT_W = $clog2(BEAT_SEGS * SEG_DWS / 2 + 1);

  // Buffer sizes of the full build
  localparam int HDR_ENTRIES_MAX = 736;
  localparam int DATA_CELLS_MAX = 2048;
  localparam int RB_BANKS = 4;
  localparam int RB_BANK_WORDS_MAX = 256;
  localparam int MAX_TLP_CELLS = 16;
  localparam int MAX_FRAME_SEGS = 17;
  localparam int MPS_DW = 128;

  typedef logic [3:0] port_t;
  typedef logic [1:0] slot_t;
  typedef logic [1:0] stack_t;
  typedef logic [9:0] hid_t;
  typedef logic [10:0] cell_t;
  typedef logic [11:0] seq_t;
  typedef logic [4:0] segs_t;
  typedef logic [7:0] pay_dw_t;

  // Stack bifurcation
  typedef enum logic [1:0] {
    BIF_X16 = 2'd0,
    BIF_X8  = 2'd1,
    BIF_X4  = 2'd2
  } bif_e;

  // Segment of the packet stream
  typedef struct packed {
    logic valid;
    logic sop;
    logic dllp;
    logic eop;
    logic [2:0] last_dw;
    logic nullify;
    logic [SEG_BITS-1:0] data;
  } seg_t;

  typedef seg_t [BEAT_SEGS-1:0] beat_t;

  // DW of the receive stream from the PHY, packed by DW
  localparam int RX_BEAT_DWS = 32;

  typedef struct packed {
    logic valid;
    logic tlp;
    logic dllp;
    logic eop;
    logic nullify;
    logic [31:0] data;
  } rx_dw_t;

  typedef rx_dw_t [RX_BEAT_DWS-1:0] rx_beat_t;

  // DW of the receive FIFO, marked where a segment starts and where it ends
  typedef struct packed {
    logic valid;
    logic mark;
    logic last;
    logic sop;
    logic eop;
    logic nullify;
    logic [31:0] data;
  } rx_fifo_dw_t;

  // Flow control DLLP kinds as the receiver combines them
  localparam int FC_KINDS = 3;
  localparam int FC_KIND_INIT1 = 0;
  localparam int FC_KIND_INIT2 = 1;
  localparam int FC_KIND_UPDATE = 2;

  // PM DLLPs as the receiver combines them
  localparam int PM_KINDS = 4;
  localparam int PM_KIND_ENTER_L1 = 0;
  localparam int PM_KIND_ENTER_L23 = 1;
  localparam int PM_KIND_AS_REQ_L1 = 2;
  localparam int PM_KIND_REQ_ACK = 3;

  // Framing DW on the link
  typedef struct packed {
    logic [4:0] reserved_hi;
    logic [10:0] len_dw;
    logic [3:0] reserved_mid;
    seq_t seq;
  } frame_dw_t;

  // Disposition of a TLP inside the switch
  typedef enum logic [1:0] {
    DISP_FWD = 2'd0,
    DISP_UR = 2'd1,
    DISP_CA = 2'd2,
    DISP_LOCAL = 2'd3
  } disp_e;

  // Framing DW inside the switch
  typedef struct packed {
    logic [4:0] reserved_hi;
    logic [10:0] len_dw;
    logic [3:0] reserved_mid;
    logic [5:0] reserved_lo;
    disp_e disp;
    port_t src_port;
  } int_frame_dw_t;

  // Traffic classes for ordering and credits
  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } cls_e;

  localparam int NUM_CLS = 3;

  // TLP header as it sits on the bus, byte 0 in bits 7:0
  typedef logic [127:0] tlp_hdr_t;

  // Fmt field
  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [2:0] FMT_3DW_D = 3'b010;
  localparam logic [2:0] FMT_4DW_D = 3'b011;
  localparam logic [2:0] FMT_PREFIX = 3'b100;

  // Type field
  localparam logic [4:0] TYPE_MEM = 5'b0_0000;
  localparam logic [4:0] TYPE_MEM_LK = 5'b0_0001;
  localparam logic [4:0] TYPE_IO = 5'b0_0010;
  localparam logic [4:0] TYPE_CFG0 = 5'b0_0100;
  localparam logic [4:0] TYPE_CFG1 = 5'b0_0101;
  localparam logic [4:0] TYPE_CPL = 5'b0_1010;
  localparam logic [4:0] TYPE_CPL_LK = 5'b0_1011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b0_1100;
  localparam logic [4:0] TYPE_SWAP = 5'b0_1101;
  localparam logic [4:0] TYPE_CAS = 5'b0_1110;
  localparam logic [1:0] TYPE_MSG_HI = 2'b10;

  // Message routing subfield
  localparam logic [2:0] MSG_RT_RC = 3'b000;
  localparam logic [2:0] MSG_RT_ADDR = 3'b001;
  localparam logic [2:0] MSG_RT_ID = 3'b010;
  localparam logic [2:0] MSG_RT_BCAST = 3'b011;
  localparam logic [2:0] MSG_RT_LOCAL = 3'b100;
  localparam logic [2:0] MSG_RT_GATHER = 3'b101;

  // Message codes the switch acts on
  localparam logic [7:0] MSG_PME_TURN_OFF = 8'h19;
  localparam logic [7:0] MSG_PME_TO_ACK = 8'h1B;
  localparam logic [7:0] MSG_SET_SLOT_POWER = 8'h50;
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  // Completion status
  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA = 3'b100;

  // Header field accessors
  // Each accessor takes the whole header and reads one field, so most input bits are unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] hdr_byte(tlp_hdr_t hdr, int index);
    return hdr[8*index+:8];
  endfunction

  function automatic logic [2:0] hdr_fmt(tlp_hdr_t hdr);
    return hdr[7:5];
  endfunction

  function automatic logic [4:0] hdr_type(tlp_hdr_t hdr);
    return hdr[4:0];
  endfunction

  function automatic logic [2:0] hdr_tc(tlp_hdr_t hdr);
    return hdr[14:12];
  endfunction

  function automatic logic hdr_ido(tlp_hdr_t hdr);
    return hdr[10];
  endfunction

  function automatic logic hdr_td(tlp_hdr_t hdr);
    return hdr[23];
  endfunction

  function automatic logic hdr_ep(tlp_hdr_t hdr);
    return hdr[22];
  endfunction

  function automatic logic hdr_ro(tlp_hdr_t hdr);
    return hdr[21];
  endfunction

  // Length field, 0 meaning 1024 DW
  function automatic logic [9:0] hdr_length(tlp_hdr_t hdr);
    return {hdr[17:16], hdr[31:24]};
  endfunction

  function automatic logic hdr_is_4dw(tlp_hdr_t hdr);
    return hdr[5];
  endfunction

  function automatic logic hdr_has_data(tlp_hdr_t hdr);
    return hdr[6];
  endfunction

  // Requester ID of a request, Completer ID of a completion
  function automatic logic [15:0] hdr_id_b45(tlp_hdr_t hdr);
    return {hdr_byte(hdr, 4), hdr_byte(hdr, 5)};
  endfunction

  // Requester ID of a completion, target ID of an ID-routed TLP
  function automatic logic [15:0] hdr_id_b89(tlp_hdr_t hdr);
    return {hdr_byte(hdr, 8), hdr_byte(hdr, 9)};
  endfunction

  function automatic logic [7:0] hdr_tag(tlp_hdr_t hdr);
    return hdr_byte(hdr, 6);
  endfunction

  function automatic logic [7:0] hdr_msg_code(tlp_hdr_t hdr);
    return hdr_byte(hdr, 7);
  endfunction

  function automatic logic [3:0] hdr_first_be(tlp_hdr_t hdr);
    return hdr[59:56];
  endfunction

  function automatic logic [3:0] hdr_last_be(tlp_hdr_t hdr);
    return hdr[63:60];
  endfunction

  // Address of a memory or I/O request, bits 1:0 zero
  function automatic logic [63:0] hdr_addr(tlp_hdr_t hdr);
    logic [63:0] addr;
    if (hdr_is_4dw(hdr)) begin
      addr = {
        hdr_byte(hdr, 8),
        hdr_byte(hdr, 9),
        hdr_byte(hdr, 10),
        hdr_byte(hdr, 11),
        hdr_byte(hdr, 12),
        hdr_byte(hdr, 13),
        hdr_byte(hdr, 14),
        hdr_byte(hdr, 15)
      };
    end else begin
      addr = {32'd0, hdr_byte(hdr, 8), hdr_byte(hdr, 9), hdr_byte(hdr, 10), hdr_byte(hdr, 11)};
    end
    addr[1:0] = 2'b00;
    return addr;
  endfunction

  function automatic logic [2:0] hdr_cpl_status(tlp_hdr_t hdr);
    return hdr[55:53];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Class of a TLP from its Fmt and Type
  function automatic cls_e tlp_class(tlp_hdr_t hdr);
    logic [4:0] tlp_type;
    tlp_type = hdr_type(hdr);
    if (tlp_type[4:3] == TYPE_MSG_HI) return CLS_P;
    if (tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LK) return CLS_CPL;
    if (tlp_type == TYPE_MEM && hdr_has_data(hdr)) return CLS_P;
    return CLS_NP;
  endfunction

  // Header DWs
  function automatic logic [2:0] hdr_dws(tlp_hdr_t hdr);
    return hdr_is_4dw(hdr) ? 3'd4 : 3'd3;
  endfunction

  // DLLP content as on the bus, byte 0 in bits 7:0, CRC in bytes 4-5 of the segment
  typedef logic [31:0] dllp_t;

  localparam logic [7:0] DLLP_ACK = 8'h00;
  localparam logic [7:0] DLLP_FEATURE = 8'h02;
  localparam logic [7:0] DLLP_NAK = 8'h10;
  localparam logic [7:0] DLLP_PM_ENTER_L1 = 8'h20;
  localparam logic [7:0] DLLP_PM_ENTER_L23 = 8'h21;
  localparam logic [7:0] DLLP_PM_AS_REQ_L1 = 8'h23;
  localparam logic [7:0] DLLP_PM_REQ_ACK = 8'h24;
  localparam logic [7:0] DLLP_VENDOR = 8'h30;
  localparam logic [7:0] DLLP_NOP = 8'h31;
  localparam logic [3:0] DLLP_INITFC1_P = 4'b0100;
  localparam logic [3:0] DLLP_INITFC1_NP = 4'b0101;
  localparam logic [3:0] DLLP_INITFC1_CPL = 4'b0110;
  localparam logic [3:0] DLLP_INITFC2_P = 4'b1100;
  localparam logic [3:0] DLLP_INITFC2_NP = 4'b1101;
  localparam logic [3:0] DLLP_INITFC2_CPL = 4'b1110;
  localparam logic [3:0] DLLP_UPDATEFC_P = 4'b1000;
  localparam logic [3:0] DLLP_UPDATEFC_NP = 4'b1001;
  localparam logic [3:0] DLLP_UPDATEFC_CPL = 4'b1010;

  // Feature bits of a Data_Link_Feature DLLP
  localparam int FEATURE_SCALED_FC_BIT = 0;

  // Flow control counters, header and data
  localparam int FC_HDR_W = 12;
  localparam int FC_DATA_W = 16;

  typedef struct packed {
    logic [FC_HDR_W-1:0]  hdr;
    logic [FC_DATA_W-1:0] data;
  } fc_cnt_t;

  typedef fc_cnt_t [NUM_CLS-1:0] fc_set_t;

  // Link partner limit, infinite when the partner advertised 0
  typedef struct packed {
    logic hdr_inf;
    logic data_inf;
    logic [FC_HDR_W-1:0] hdr;
    logic [FC_DATA_W-1:0] data;
  } fc_lim_t;

  typedef fc_lim_t [NUM_CLS-1:0] fc_lim_set_t;

  // Header store entry
  typedef struct packed {
    tlp_hdr_t hdr;
    logic [31:0] digest;
    pay_dw_t pay_dw;
    cell_t [MAX_TLP_CELLS-1:0] cells;
  } hdr_entry_t;

  // Route queue entry from the ingress buffer
  typedef struct packed {
    hid_t hid;
    slot_t slot;
    tlp_hdr_t hdr;
  } rq_entry_t;

  // Routing decision
  typedef struct packed {
    hid_t hid;
    slot_t slot;
    logic drop;
    logic bcast;
    port_t dest;
    cls_e cls;
    disp_e disp;
    logic t0_convert;
    logic ro;
    logic ido;
    logic [15:0] order_id;
    logic [7:0] data_cr;
    segs_t segs;
  } rt_dec_t;

  // Routing state of one virtual bridge
  typedef struct packed {
    logic present;
    logic mem_en;
    logic io_en;
    logic bus_master;
    logic [7:0] pri_bus;
    logic [7:0] sec_bus;
    logic [7:0] sub_bus;
    logic [31:0] io_base;
    logic [31:0] io_limit;
    logic [31:0] mem_base;
    logic [31:0] mem_limit;
    logic [63:0] pref_base;
    logic [63:0] pref_limit;
    logic ari_fwd;
    logic acs_sv;
    logic acs_tb;
    logic acs_rr;
    logic acs_cr;
    logic acs_uf;
    logic serr_en;
  } bridge_rt_t;

  typedef bridge_rt_t [NUM_PORTS-1:0] rt_snapshot_t;

  // State of one port as the queues and the crossbar see it
  typedef struct packed {
    logic present;
    logic dl_up;
    logic contained;
    logic l1_block;
    logic flush;
  } port_state_t;

  // Global controls from the register block
  typedef struct packed {
    logic [15:0] replay_timer;
    logic [15:0] acknak_timer;
    logic [15:0] fc_init_period;
    logic [15:0] fc_update_period;
    logic [15:0] l1_idle;
    logic scaled_fc_en;
    logic ct_enable;
    logic [4:0] ct_margin;
  } csr_dl_t;

  // Per-stack controls
  typedef struct packed {
    bif_e bif_mode;
    logic bif_apply;
    logic [FC_HDR_W-1:0] p_hdr;
    logic [FC_DATA_W-1:0] p_data;
    logic [FC_HDR_W-1:0] cpl_hdr;
    logic [FC_DATA_W-1:0] cpl_data;
  } csr_stack_t;

  // Data link events of one port, single-cycle pulses
  typedef struct packed {
    logic bad_tlp;
    logic bad_dllp;
    logic nak_sent;
    logic nak_rcvd;
    logic replay;
    logic replay_timeout;
    logic replay_rollover;
    logic oor_acknak;
    logic oor_is_nak;
    seq_t oor_seq;
    logic [DLLP_CNT_W-1:0] oor_count;
    logic dl_protocol;
    logic dl_down;
  } dl_ev_t;

  // Transaction layer events of one port, single-cycle pulses
  typedef struct packed {
    logic rx_overflow;
    logic malformed;
    logic unexpected_cpl;
    logic ur;
    logic acs_violation;
    logic sys_err_msg;
  } tl_ev_t;

  // Data link state
  typedef enum logic [2:0] {
    DL_INACTIVE = 3'd0,
    DL_FEATURE = 3'd1,
    DL_INIT1 = 3'd2,
    DL_INIT2 = 3'd3,
    DL_ACTIVE = 3'd4
  } dl_state_e;

  // Slot control as software wrote it
  typedef struct packed {
    logic [1:0] attn_ind;
    logic [1:0] pwr_ind;
    logic pwr_off;
    logic written;
  } slot_ctl_t;

  // Slot events and states from the hot-plug controller
  typedef struct packed {
    logic attn_pressed;
    logic pwr_fault;
    logic presence_changed;
    logic cmd_completed;
    logic dll_changed;
    logic presence;
    logic pwr_fault_state;
  } slot_sts_t;

  // Link control bits of one bridge
  typedef struct packed {
    logic link_disable;
    logic retrain;
    logic aspm_l1_en;
    logic d3hot;
  } link_ctl_t;

  // Egress buffer of a stack, in quarters of four segment banks
  localparam int EG_QUARTER_WORDS = 16;
  localparam int EG_WORDS_MAX = 4 * EG_QUARTER_WORDS;
  localparam int EG_CREDIT_MAX = 120;

  // Segments of the egress buffer that a mode gives a slot: all four quarters to the x16 port,
  // two to each x8 port and one to each x4 port
  function automatic int eg_part_segs(bif_e mode, int slot);
    if (mode == BIF_X4) return 4 * EG_QUARTER_WORDS;
    if (mode == BIF_X8) return ((slot == 0) || (slot == 2)) ? 8 * EG_QUARTER_WORDS : 0;
    return (slot == 0) ? 16 * EG_QUARTER_WORDS : 0;
  endfunction

  // Segments that the crossbar reserves against in a slot's partition. The crossbar counts the
  // space of a port in seven bits, so it uses at most EG_CREDIT_MAX segments of a partition.
  function automatic int eg_fifo_segs(bif_e mode, int slot);
    return (eg_part_segs(mode, slot) > EG_CREDIT_MAX) ? EG_CREDIT_MAX : eg_part_segs(mode, slot);
  endfunction

  // Port number of a stack slot
  function automatic port_t slot_port(stack_t stack, slot_t slot);
    if (stack == 2'd0) return port_t'(0);
    return port_t'({stack, 2'b00}) - port_t'(3) + port_t'(slot);
  endfunction

endpackage
