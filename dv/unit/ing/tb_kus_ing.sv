// Ingress buffer testbench

`timescale 1ns / 1ps

module tb_kus_ing;
  import kus_pkg::*;

  localparam int HDR_ENTRIES = 736;
  localparam int DATA_CELLS = 2048;
  localparam int MAX_CYCLES = 2000000;
  localparam int EV_LATENCY = 4;
  localparam int RQ_LATENCY = 5;
  localparam int SETTLE = 24;

  // Random numbers, the same sequence in every simulator
  class rng_c;
    logic [63:0] state;

    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'd6364136223846793005);
      if (state == '0) state = 64'd1;
    endfunction

    function logic [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % 32'(hi - lo + 1));
    endfunction

    function bit chance(int pct);
      return int'(next() % 32'd100) < pct;
    endfunction
  endclass

  // One TLP as sent by the link partner, with what the rules predict for it
  class tlp_c;
    int id;
    int slot;
    tlp_hdr_t hdr;
    logic [31:0] pay[$];
    bit ecrc_in_frame;
    logic [31:0] ecrc;
    bit nullify;
    bit overflow;
    logic [31:0] frame[$];
    int rcv_pay;
    bit malformed;
    int cls;
    int dcr;
    int start_cycle;
    int end_cycle;
    bit started;
    bit ended;
    bit keep;
    bit bad_after_rq;
    bit counted;
    int hid;
    bit popped;
    bit bad_seen;
    bit checked;
    bit queued_check;
    bit freed;

    function int hdr_dws();
      return hdr[5] ? 4 : 3;
    endfunction

    function int length_eff();
      int len;
      len = int'({hdr[17:16], hdr[31:24]});
      return (len == 0) ? 1024 : len;
    endfunction

    function bit has_data();
      return hdr[6];
    endfunction

    function tlp_hdr_t stored_hdr();
      tlp_hdr_t h;
      h = hdr;
      if (!hdr[5]) h[127:96] = '0;
      return h;
    endfunction

    // Frame: framing DW, header, payload, digest, LCRC
    function void build(logic [31:0] lcrc);
      int len;
      len = 1 + hdr_dws() + pay.size() + (ecrc_in_frame ? 1 : 0) + 1;
      frame.delete();
      frame.push_back({5'd0, 11'(len), 4'd0, 12'(id)});
      for (int i = 0; i < hdr_dws(); i++) frame.push_back(hdr[32*i+:32]);
      foreach (pay[i]) frame.push_back(pay[i]);
      if (ecrc_in_frame) frame.push_back(ecrc);
      frame.push_back(lcrc);
      rcv_pay = len - 2 - hdr_dws() - (hdr[23] ? 1 : 0);
    endfunction

    function int segs();
      return (frame.size() + 7) / 8;
    endfunction
  endclass

  // Reference rules for one TLP
  function automatic bit ref_malformed(tlp_c t);
    logic [2:0] fmt;
    logic [4:0] kind;
    int len;
    bit legal;
    bit mem;
    bit io_cfg;
    bit bad;
    int addr_dw;
    fmt = t.hdr[7:5];
    kind = t.hdr[4:0];
    len = t.length_eff();
    mem = (kind == 5'b00000) || (kind == 5'b00001);
    io_cfg = (kind == 5'b00010) || (kind == 5'b00100) || (kind == 5'b00101);
    if (kind == 5'b00000) legal = (fmt inside {3'b000, 3'b001, 3'b010, 3'b011});
    else if (kind == 5'b00001) legal = (fmt inside {3'b000, 3'b001});
    else if (io_cfg) legal = (fmt inside {3'b000, 3'b010});
    else if (kind == 5'b01010 || kind == 5'b01011) legal = (fmt inside {3'b000, 3'b010});
    else if (kind inside {5'b01100, 5'b01101, 5'b01110}) legal = (fmt inside {3'b010, 3'b011});
    else if (kind[4:3] == 2'b10) legal = (fmt inside {3'b001, 3'b011}) && (kind[2:0] <= 3'b101);
    else legal = 1'b0;
    bad = !legal || (t.rcv_pay < 0);
    if (t.has_data()) bad = bad || (t.rcv_pay != len) || (len > 128);
    else bad = bad || (t.rcv_pay != 0);
    if (mem) begin
      if (len == 1) bad = bad || (t.hdr[63:60] != 4'd0);
      else bad = bad || (t.hdr[63:60] == 4'd0) || (t.hdr[59:56] == 4'd0);
      addr_dw = t.hdr[5] ? int'({t.hdr[115:112], t.hdr[127:122]}) : int'({t.hdr[83:80], t.hdr[95:90]});
      bad = bad || (addr_dw + len > 1024);
    end
    if (io_cfg) bad = bad || (len != 1) || (t.hdr[63:60] != 4'd0);
    return bad;
  endfunction

  function automatic int ref_class(tlp_hdr_t h);
    if (h[4:3] == 2'b10) return 0;
    if (h[4:0] == 5'b01010 || h[4:0] == 5'b01011) return 2;
    if (h[4:0] == 5'b00000 && h[6]) return 0;
    return 1;
  endfunction

  // Kinds of TLP the generator makes
  typedef enum int {
    K_MWR,
    K_MRD,
    K_CPLD,
    K_CPL,
    K_NPW,
    K_NPR,
    K_MSG,
    K_MSGD
  } kind_e;

  // Errors the generator can plant
  typedef enum int {
    E_NONE,
    E_TYPE,
    E_LENGTH,
    E_MPS,
    E_BE,
    E_4K,
    E_TD
  } err_e;

  logic clk;
  logic rst_n;
  bif_e mode;
  csr_stack_t csr;
  beat_t beat;
  logic [3:0] slot_up;
  logic rq_valid;
  rq_entry_t rq;
  logic rq_ready;
  logic [3:0] rx_busy;
  hid_t [3:0] rx_hid;
  logic [3:0][4:0] rx_cells;
  cell_t [3:0][MAX_TLP_CELLS-1:0] rx_cellmap;
  logic [3:0] rx_end;
  logic [3:0] rx_end_bad;
  logic bad_valid;
  hid_t bad_hid;
  logic hdr_rd_en;
  hid_t hdr_rd_hid;
  hdr_entry_t hdr_rd_data;
  logic [3:0] cell_rd_en;
  cell_t [3:0] cell_rd_cell;
  logic [3:0][SEG_BITS-1:0] cell_rd_data;
  logic free_valid;
  hid_t free_hid;
  fc_set_t [3:0] fc_alloc;
  fc_set_t [3:0] fc_rcvd;
  logic [3:0] fc_init_ok;
  fc_set_t [3:0] fc_adv;
  fc_set_t [3:0] fc_adv_r;
  fc_set_t [3:0] adv_cut = '0;
  logic empty;
  tl_ev_t [3:0] tl_ev;

  kus_ing #(
      .NUM_SLOTS  (4),
      .HDR_ENTRIES(HDR_ENTRIES),
      .DATA_CELLS (DATA_CELLS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_mode        (mode),
      .i_csr_stack   (csr),
      .i_beat        (beat),
      .i_slot_up     (slot_up),
      .o_rq_valid    (rq_valid),
      .o_rq          (rq),
      .i_rq_ready    (rq_ready),
      .o_rx_busy     (rx_busy),
      .o_rx_hid      (rx_hid),
      .o_rx_cells    (rx_cells),
      .o_rx_cellmap  (rx_cellmap),
      .o_rx_end      (rx_end),
      .o_rx_end_bad  (rx_end_bad),
      .o_bad_valid   (bad_valid),
      .o_bad_hid     (bad_hid),
      .i_hdr_rd_en   (hdr_rd_en),
      .i_hdr_rd_hid  (hdr_rd_hid),
      .o_hdr_rd_data (hdr_rd_data),
      .i_cell_rd_en  (cell_rd_en),
      .i_cell_rd_cell(cell_rd_cell),
      .o_cell_rd_data(cell_rd_data),
      .i_free_valid  (free_valid),
      .i_free_hid    (free_hid),
      .o_fc_alloc    (fc_alloc),
      .o_fc_rcvd     (fc_rcvd),
      .o_fc_init_ok  (fc_init_ok),
      .i_fc_adv      (fc_adv),
      .o_empty       (empty),
      .o_tl_ev       (tl_ev)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  rng_c rng;
  int errors;
  int cycle;
  int next_id;
  int seed;

  // Link partner and driver state per slot
  tlp_c slot_queue[4][$];
  tlp_c slot_cur[4];
  int slot_seg[4];
  int consumed_h[4][3];
  int consumed_d[4][3];
  int release_at[$];
  tlp_c release_tlp[$];

  // Scoreboard state
  tlp_c all_tlps[$];
  tlp_c exp_rq[$];
  tlp_c live[int];
  int pending_bad[$];
  tlp_c free_pool[$];
  tlp_c check_queue[$];
  bit [3:0] exp_mal[int];
  bit [3:0] exp_ovf[int];

  // Reader state
  typedef struct {
    int due;
    int kind;
    int bank;
    int k;
    tlp_c t;
    cell_t [MAX_TLP_CELLS-1:0] map;
  } capture_t;
  capture_t captures[$];
  tlp_c reading;
  int read_k;
  cell_t read_cells[MAX_TLP_CELLS];
  bit read_hdr_done;
  logic [1:0] read_cells_of[int];

  // Test controls
  int gen_left;
  int err_pct;
  int null_pct;
  int free_pct;
  int ready_pct;
  int start_pct;
  int td_pct;
  bit hold_frees;
  bit running;
  event cycle_done;
  bit hold_cpl;
  int sent_p;
  int kinds_mask;
  int size_max;
  int stat_tlps;
  int stat_cells;
  int stat_bad;
  int stat_mal;
  int stat_ovf;
  int stat_probe;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit slot_active(int s);
    case (mode)
      BIF_X8:  return (s == 0) || (s == 2);
      BIF_X4:  return 1'b1;
      default: return (s == 0);
    endcase
  endfunction

  function automatic int share_of(int s, int c, bit data);
    int full;
    int shift;
    if (!slot_active(s)) return 0;
    case (c)
      0: full = data ? int'(csr.p_data) : int'(csr.p_hdr);
      1: full = 64;
      default: full = data ? int'(csr.cpl_data) : int'(csr.cpl_hdr);
    endcase
    shift = (mode == BIF_X8) ? 1 : (mode == BIF_X4) ? 2 : 0;
    return full >> shift;
  endfunction

  // Advertise the allocated credits less adv_cut, as the link layer does at its field limits, and
  // let the partner see the advertisement a cycle later
  always_comb begin
    for (int s = 0; s < 4; s++) begin
      for (int c = 0; c < 3; c++) begin
        fc_adv[s][c].hdr  = fc_alloc[s][c].hdr - adv_cut[s][c].hdr;
        fc_adv[s][c].data = fc_alloc[s][c].data - adv_cut[s][c].data;
      end
    end
  end

  always_ff @(posedge clk) begin
    fc_adv_r <= fc_adv;
  end

  // Credits the partner still may use
  function automatic int room_h(int s, int c);
    return int'(12'(fc_adv_r[s][c].hdr - 12'(consumed_h[s][c])));
  endfunction

  function automatic int room_d(int s, int c);
    return int'(16'(fc_adv_r[s][c].data - 16'(consumed_d[s][c])));
  endfunction

  // Make a TLP of one kind, with an error planted when asked
  function automatic tlp_c make_tlp(int s, kind_e kind, err_e err, int size, bit td);
    tlp_c t;
    int   len;
    int   off;
    bit   four;
    t = new();
    t.id = next_id++;
    t.slot = s;
    for (int i = 0; i < 4; i++) t.hdr[32*i+:32] = rng.next();
    t.hdr[22] = rng.chance(10);
    t.hdr[23] = td;
    len = size;
    four = rng.chance(50);
    case (kind)
      K_MWR, K_MRD: begin
        t.hdr[7:5] = (kind == K_MWR) ? (four ? 3'b011 : 3'b010) : (four ? 3'b001 : 3'b000);
        t.hdr[4:0] = 5'b00000;
        if (len == 1) begin
          t.hdr[63:60] = 4'd0;
          t.hdr[59:56] = 4'(rng.range(0, 15));
        end else begin
          t.hdr[63:60] = 4'(rng.range(1, 15));
          t.hdr[59:56] = 4'(rng.range(1, 15));
        end
        off = rng.range(0, 1024 - len);
        if (four) {t.hdr[115:112], t.hdr[127:122]} = 10'(off);
        else {t.hdr[83:80], t.hdr[95:90]} = 10'(off);
      end
      K_CPLD, K_CPL: begin
        t.hdr[7:5] = (kind == K_CPLD) ? 3'b010 : 3'b000;
        t.hdr[4:0] = 5'b01010;
      end
      K_NPW, K_NPR: begin
        t.hdr[7:5] = (kind == K_NPW) ? 3'b010 : 3'b000;
        t.hdr[4:0] = rng.chance(50) ? 5'b00010 : 5'b00100;
        t.hdr[63:60] = 4'd0;
        len = 1;
      end
      default: begin
        t.hdr[7:5] = (kind == K_MSGD) ? 3'b011 : 3'b001;
        t.hdr[4:0] = {2'b10, 3'(rng.range(0, 5))};
      end
    endcase
    t.hdr[17:16] = len[9:8];
    t.hdr[31:24] = len[7:0];
    if (t.has_data()) begin
      for (int i = 0; i < len; i++) t.pay.push_back(rng.next());
    end
    t.ecrc = rng.next();
    t.ecrc_in_frame = td;

    // Plant the error
    case (err)
      E_TYPE: t.hdr[7:0] = rng.chance(50) ? 8'b100_00000 : {3'b000, 5'b00011};
      E_LENGTH: begin
        if (t.has_data() && t.pay.size() > 1 && rng.chance(50)) void'(t.pay.pop_back());
        else t.pay.push_back(rng.next());
      end
      E_MPS: begin
        t.hdr[7:5] = 3'b010;
        t.hdr[4:0] = 5'b00000;
        len = rng.range(129, 140);
        t.hdr[17:16] = len[9:8];
        t.hdr[31:24] = len[7:0];
        t.hdr[63:60] = 4'hf;
        t.hdr[59:56] = 4'hf;
        {t.hdr[83:80], t.hdr[95:90]} = 10'd0;
        t.pay.delete();
        for (int i = 0; i < len; i++) t.pay.push_back(rng.next());
      end
      E_BE: begin
        t.hdr[4:0] = 5'b00000;
        if (len == 1) t.hdr[63:60] = 4'(rng.range(1, 15));
        else t.hdr[59:56] = 4'd0;
      end
      E_4K: begin
        t.hdr[4:0] = 5'b00000;
        if (len < 2) begin
          len = 2;
          t.hdr[17:16] = 2'd0;
          t.hdr[31:24] = 8'd2;
          if (t.has_data()) t.pay.push_back(rng.next());
        end
        t.hdr[63:60] = 4'hf;
        t.hdr[59:56] = 4'hf;
        off = 1025 - len + rng.range(0, len - 2);
        if (t.hdr[5]) {t.hdr[115:112], t.hdr[127:122]} = 10'(off);
        else {t.hdr[83:80], t.hdr[95:90]} = 10'(off);
      end
      E_TD: t.ecrc_in_frame = !td;
      default: ;
    endcase
    t.build(rng.next());
    t.malformed = ref_malformed(t);
    t.cls = ref_class(t.hdr);
    t.dcr = t.has_data() ? (t.length_eff() + 3) / 4 : 0;
    return t;
  endfunction

  function automatic int random_size();
    int pick;
    pick = rng.range(0, 99);
    if (pick < 50) return rng.range(1, (size_max < 8) ? size_max : 8);
    if (pick < 80) return rng.range(1, (size_max < 32) ? size_max : 32);
    return rng.range(1, size_max);
  endfunction

  // Queue a TLP at the partner, counting its credits
  function automatic void send(tlp_c t);
    if (t.cls == 0) sent_p++;
    slot_queue[t.slot].push_back(t);
    all_tlps.push_back(t);
    if (!t.overflow) begin
      consumed_h[t.slot][t.cls] += 1;
      consumed_d[t.slot][t.cls] += t.dcr;
      t.counted = !t.nullify;
    end
    stat_tlps++;
  endfunction

  // Generate random traffic within the credits
  function automatic void generate_traffic();
    for (int s = 0; s < 4; s++) begin
      tlp_c  t;
      kind_e kind;
      err_e  err;
      if (gen_left <= 0 || !slot_active(s) || !slot_up[s] || slot_queue[s].size() > 1) continue;
      if (!rng.chance(start_pct)) continue;
      do kind = kind_e'(rng.range(0, 7)); while (((kinds_mask >> int'(kind)) & 1) == 0);
      err = rng.chance(err_pct) ? err_e'(rng.range(1, 6)) : E_NONE;
      t = make_tlp(s, kind, err, random_size(), rng.chance(td_pct));
      t.nullify = rng.chance(null_pct);
      if (room_h(s, t.cls) < 1 || room_d(s, t.cls) < t.dcr) continue;
      send(t);
      gen_left--;
    end
  endfunction

  // Record what a TLP starting in this beat must do
  function automatic void predict_start(tlp_c t, bit in_beat);
    t.keep = !t.malformed && !t.overflow && !(in_beat && t.nullify);
    t.bad_after_rq = t.keep && t.nullify;
    if (t.keep) exp_rq.push_back(t);
  endfunction

  function automatic void predict_end(tlp_c t);
    int due;
    due = cycle + EV_LATENCY;
    if (t.nullify) begin
      release_at.push_back(cycle + 6);
      release_tlp.push_back(t);
      return;
    end
    if (t.malformed) begin
      exp_mal[due] = exp_mal.exists(due) ? (exp_mal[due] | (4'b1 << t.slot)) : (4'b1 << t.slot);
      stat_mal++;
    end
    if (t.overflow) begin
      exp_ovf[due] = exp_ovf.exists(due) ? (exp_ovf[due] | (4'b1 << t.slot)) : (4'b1 << t.slot);
      stat_ovf++;
    end
  endfunction

  // Build the next beat from the slots' frames
  function automatic beat_t build_beat();
    beat_t b;
    tlp_c  starts[$];
    b = '0;
    for (int s = 0; s < 4; s++) begin
      int first;
      int last;
      if (!slot_active(s)) continue;
      first = (mode == BIF_X16) ? 0 : s;
      last  = (mode == BIF_X16) ? 3 : (mode == BIF_X8) ? s + 1 : s;
      for (int k = first; k <= last; k++) begin
        tlp_c t;
        int   base;
        if (slot_cur[s] == null) begin
          if (slot_queue[s].size() == 0 || !(rng.chance(start_pct) || k == first && rng.chance(50)))
            break;
          slot_cur[s] = slot_queue[s].pop_front();
          slot_seg[s] = 0;
        end
        t = slot_cur[s];
        base = slot_seg[s] * 8;
        b[k].valid = 1'b1;
        b[k].sop = (slot_seg[s] == 0);
        for (int d = 0; d < 8; d++) begin
          b[k].data[32*d+:32] = (base + d < t.frame.size()) ? t.frame[base+d] : 32'd0;
        end
        if (b[k].sop) begin
          t.start_cycle = cycle;
          t.started = 1'b1;
        end
        if (slot_seg[s] == t.segs() - 1) begin
          b[k].eop = 1'b1;
          b[k].last_dw = 3'((t.frame.size() - 1) % 8);
          b[k].nullify = t.nullify;
          t.end_cycle = cycle;
          t.ended = 1'b1;
          slot_cur[s] = null;
        end
        if (b[k].sop) starts.push_back(t);
        if (b[k].eop) predict_end(t);
        slot_seg[s]++;
      end
    end
    foreach (starts[i]) predict_start(starts[i], starts[i].ended && starts[i].end_cycle == cycle);
    return b;
  endfunction

  // Check the route queue head when it is taken
  function automatic void observe_rq();
    tlp_c t;
    if (!(rq_valid && rq_ready)) return;
    if (exp_rq.size() == 0) begin
      fail($sformatf("route queue entry hid %0d with none expected", rq.hid));
      return;
    end
    t = exp_rq.pop_front();
    if (rq.slot != slot_t'(t.slot) || rq.hdr != t.stored_hdr()) begin
      fail($sformatf(
           "route queue entry of TLP %0d: slot %0d hdr %h, expected slot %0d hdr %h",
           t.id,
           rq.slot,
           rq.hdr,
           t.slot,
           t.stored_hdr()
           ));
    end
    if (live.exists(int'(rq.hid))) begin
      fail($sformatf(
           "hid %0d given to TLP %0d while TLP %0d holds it", rq.hid, t.id, live[int'(rq.hid)].id));
    end
    t.hid = int'(rq.hid);
    t.popped = 1'b1;
    live[t.hid] = t;
    foreach (pending_bad[i]) begin
      if (pending_bad[i] == t.hid) begin
        mark_bad(t);
        pending_bad.delete(i);
        break;
      end
    end
  endfunction

  function automatic void mark_bad(tlp_c t);
    if (!t.bad_after_rq) fail($sformatf("o_bad for good TLP %0d hid %0d", t.id, t.hid));
    if (t.bad_seen) fail($sformatf("o_bad twice for TLP %0d", t.id));
    t.bad_seen = 1'b1;
    stat_bad++;
    if (t.bad_after_rq) free_pool.push_back(t);
  endfunction

  function automatic void observe_bad();
    if (!bad_valid) return;
    if (live.exists(int'(bad_hid)) && !live[int'(bad_hid)].bad_seen) mark_bad(live[int'(bad_hid)]);
    else pending_bad.push_back(int'(bad_hid));
  endfunction

  // Compare transaction layer events with the prediction
  function automatic void observe_events();
    bit [3:0] mal;
    bit [3:0] ovf;
    mal = exp_mal.exists(cycle) ? exp_mal[cycle] : 4'd0;
    ovf = exp_ovf.exists(cycle) ? exp_ovf[cycle] : 4'd0;
    for (int s = 0; s < 4; s++) begin
      if (tl_ev[s].malformed != mal[s])
        fail($sformatf("slot %0d malformed %0b, expected %0b", s, tl_ev[s].malformed, mal[s]));
      if (tl_ev[s].rx_overflow != ovf[s])
        fail($sformatf("slot %0d overflow %0b, expected %0b", s, tl_ev[s].rx_overflow, ovf[s]));
      if (tl_ev[s].unexpected_cpl || tl_ev[s].ur || tl_ev[s].acs_violation)
        fail("event of another unit");
      if (rx_end_bad[s] && !rx_end[s]) fail("o_rx_end_bad without o_rx_end");
    end
    if (exp_mal.exists(cycle)) exp_mal.delete(cycle);
    if (exp_ovf.exists(cycle)) exp_ovf.delete(cycle);
  endfunction

  // Check the data read back through the crossbar ports
  function automatic void observe_reads();
    for (int i = captures.size() - 1; i >= 0; i--) begin
      capture_t c;
      c = captures[i];
      if (c.due != cycle) continue;
      if (c.kind == 0) begin
        check_header(c.t);
      end else if (c.kind == 2) begin
        if (hdr_rd_data.hdr !== c.t.stored_hdr()) begin
          fail($sformatf(
               "TLP %0d in progress: header %h, expected %h",
               c.t.id,
               hdr_rd_data.hdr,
               c.t.stored_hdr()
               ));
        end
        for (int k = 0; k < c.k; k++) begin
          if (hdr_rd_data.cells[k] !== c.map[k]) begin
            fail($sformatf(
                 "TLP %0d in progress: cell map %0d is %0d, o_rx_cellmap said %0d",
                 c.t.id,
                 k,
                 hdr_rd_data.cells[k],
                 c.map[k]
                 ));
          end
        end
        stat_probe++;
      end else begin
        for (int d = 0; d < 8; d++) begin
          int n;
          n = c.k * 8 + d;
          if (n < c.t.pay.size() && cell_rd_data[c.bank][32*d+:32] !== c.t.pay[n]) begin
            fail($sformatf(
                 "TLP %0d hid %0d cell %0d DW %0d: %h, expected %h",
                 c.t.id,
                 c.t.hid,
                 c.k,
                 d,
                 cell_rd_data[c.bank][32*d+:32],
                 c.t.pay[n]
                 ));
          end
        end
        stat_cells++;
      end
      captures.delete(i);
    end
  endfunction

  function automatic void check_header(tlp_c t);
    int n;
    n = (t.pay.size() + 7) / 8;
    if (hdr_rd_data.hdr !== t.stored_hdr())
      fail($sformatf("TLP %0d header %h, expected %h", t.id, hdr_rd_data.hdr, t.stored_hdr()));
    if (t.hdr[23] && hdr_rd_data.digest !== t.ecrc)
      fail($sformatf("TLP %0d digest %h, expected %h", t.id, hdr_rd_data.digest, t.ecrc));
    if (int'(hdr_rd_data.pay_dw) != (t.has_data() ? t.pay.size() % 256 : 0))
      fail($sformatf("TLP %0d payload %0d DW, expected %0d", t.id, hdr_rd_data.pay_dw, t.pay.size()
           ));
    for (int k = 0; k < n; k++) begin
      read_cells[k] = hdr_rd_data.cells[k];
      if (hdr_rd_data.cells[k][1:0] != 2'(hdr_rd_data.cells[0][1:0] + 2'(k)))
        fail($sformatf("TLP %0d cell %0d not in rotation", t.id, k));
    end
    read_cells_of[t.id] = hdr_rd_data.cells[0][1:0];
    read_hdr_done = 1'b1;
  endfunction

  // Issue header and cell reads, one TLP at a time, and probe TLPs in progress
  function automatic void issue_reads();
    bit [3:0] lanes;
    hdr_rd_en = 1'b0;
    hdr_rd_hid = '0;
    cell_rd_en = '0;
    cell_rd_cell = '0;
    lanes = '0;
    if (reading == null && check_queue.size() > 0) begin
      reading = check_queue.pop_front();
      read_k = 0;
      read_hdr_done = 1'b0;
      hdr_rd_en = 1'b1;
      hdr_rd_hid = hid_t'(reading.hid);
      captures.push_back('{due: cycle + 2, kind: 0, bank: 0, k: 0, t: reading, map: '0});
    end else if (reading != null && read_hdr_done) begin
      int n;
      n = (reading.pay.size() + 7) / 8;
      if (!reading.has_data()) n = 0;
      for (int i = 0; i < 4 && read_k < n; i++) begin
        int b;
        b = int'(read_cells[read_k][1:0]);
        cell_rd_en[b] = 1'b1;
        cell_rd_cell[b] = read_cells[read_k];
        lanes[b] = 1'b1;
        captures.push_back('{due: cycle + 2, kind: 1, bank: b, k: read_k, t: reading, map: '0
                           });
        read_k++;
      end
      if (read_k >= n) begin
        reading.checked = 1'b1;
        free_pool.push_back(reading);
        reading = null;
      end
    end

    // Probe the header entry of a TLP still arriving
    for (int s = 0; s < 4; s++) begin
      if (!hdr_rd_en && rx_busy[s] && live.exists(int'(rx_hid[s])) && rng.chance(20)) begin
        tlp_c t;
        t = live[int'(rx_hid[s])];
        if (t.slot != s) continue;
        hdr_rd_en  = 1'b1;
        hdr_rd_hid = rx_hid[s];
        captures.push_back('{due: cycle + 2, kind: 2, bank: 0, k: int'(rx_cells[s]), t: t,
                           map: rx_cellmap[s]});
      end
    end

    // Probe a cell already written of a TLP still arriving
    for (int s = 0; s < 4; s++) begin
      if (rx_busy[s] && rx_cells[s] != '0 && live.exists(int'(rx_hid[s])) && rng.chance(30)) begin
        tlp_c t;
        int   k;
        int   b;
        t = live[int'(rx_hid[s])];
        k = rng.range(0, int'(rx_cells[s]) - 1);
        b = int'(rx_cellmap[s][k][1:0]);
        if (lanes[b] || t.slot != s) continue;
        cell_rd_en[b] = 1'b1;
        cell_rd_cell[b] = rx_cellmap[s][k];
        lanes[b] = 1'b1;
        captures.push_back('{due: cycle + 2, kind: 1, bank: b, k: k, t: t, map: '0});
        stat_probe++;
      end
    end
  endfunction

  // Queue finished TLPs for their read-back
  function automatic void schedule_checks();
    foreach (live[h]) begin
      tlp_c t;
      t = live[h];
      if (t.queued_check || t.bad_after_rq || !t.ended || cycle < t.end_cycle + SETTLE) continue;
      if (rx_busy[t.slot] && int'(rx_hid[t.slot]) == h) continue;
      t.queued_check = 1'b1;
      check_queue.push_back(t);
    end
  endfunction

  // Release TLPs in random order
  function automatic void issue_free();
    free_valid = 1'b0;
    free_hid   = '0;
    if (hold_frees || free_pool.size() == 0 || !rng.chance(free_pct)) return;
    begin
      int   i;
      tlp_c t;
      i = rng.range(0, free_pool.size() - 1);
      if (hold_cpl) begin
        for (int n = 0; n < free_pool.size() && free_pool[i].cls == 2; n++) begin
          i = (i + 1) % free_pool.size();
        end
        if (free_pool[i].cls == 2) return;
      end
      t = free_pool[i];
      free_pool.delete(i);
      free_valid = 1'b1;
      free_hid = hid_t'(t.hid);
      t.freed = 1'b1;
      live.delete(t.hid);
    end
  endfunction

  // Give the partner back the credits of TLPs that the data link layer dropped
  function automatic void partner_release();
    for (int i = release_at.size() - 1; i >= 0; i--) begin
      if (release_at[i] <= cycle) begin
        consumed_h[release_tlp[i].slot][release_tlp[i].cls] -= 1;
        consumed_d[release_tlp[i].slot][release_tlp[i].cls] -= release_tlp[i].dcr;
        release_at.delete(i);
        release_tlp.delete(i);
      end
    end
  endfunction

  // One cycle of the testbench, between two rising edges. The work runs in one process, and the
  // phases wait for it, so that it is compiled once.
  always @(negedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > MAX_CYCLES) begin
        fail("cycle watchdog expired");
        finish_test();
      end
      observe_events();
      observe_bad();
      observe_reads();
      rq_ready = rng.chance(ready_pct);
      observe_rq();
      partner_release();
      schedule_checks();
      issue_reads();
      issue_free();
      generate_traffic();
      beat = build_beat();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  function automatic bit traffic_done();
    for (int s = 0; s < 4; s++) begin
      if (slot_queue[s].size() != 0 || slot_cur[s] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until every TLP sent has been routed, checked and released
  task automatic drain(int limit);
    int waited;
    int saved_free;
    saved_free = free_pct;
    gen_left = 0;
    waited = 0;
    while (!(traffic_done() && exp_rq.size() == 0 && live.size() == 0 && captures.size() == 0
             && reading == null && release_at.size() == 0)) begin
      if (waited > 1000) begin
        free_pct  = 100;
        ready_pct = 100;
      end
      step();
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "drain stuck: queue %0d live %0d pending bad %0d",
             exp_rq.size(),
             live.size(),
             pending_bad.size()
             ));
        foreach (live[h]) begin
          $display("  live hid %0d TLP %0d ended %0d checked %0d bad %0d/%0d", h, live[h].id,
                   live[h].ended, live[h].checked, live[h].bad_after_rq, live[h].bad_seen);
          break;
        end
        break;
      end
    end
    free_pct = saved_free;
    repeat (SETTLE) step();
    if (pending_bad.size() != 0)
      fail($sformatf("%0d o_bad reports for unknown hids", pending_bad.size()));
    foreach (all_tlps[i]) begin
      if (all_tlps[i].bad_after_rq && !all_tlps[i].bad_seen)
        fail($sformatf("TLP %0d never reported bad", all_tlps[i].id));
    end
  endtask

  // Credits return to their initial values when idle
  task automatic check_idle(string where);
    if (!empty) fail($sformatf("%s: o_empty low when idle", where));
    for (int s = 0; s < 4; s++) begin
      for (int c = 0; c < 3; c++) begin
        int ah;
        int ad;
        ah = int'(12'(fc_alloc[s][c].hdr - fc_rcvd[s][c].hdr));
        ad = int'(16'(fc_alloc[s][c].data - fc_rcvd[s][c].data));
        if (ah != share_of(s, c, 0) || ad != share_of(s, c, 1)) begin
          fail($sformatf(
               "%s: slot %0d class %0d idle credits %0d/%0d, expected %0d/%0d",
               where,
               s,
               c,
               ah,
               ad,
               share_of(
                   s, c, 0
               ),
               share_of(
                   s, c, 1
               )
               ));
        end
        if (slot_up[s] && (fc_rcvd[s][c].hdr != 12'(consumed_h[s][c]) || fc_rcvd[s][c].data != 16'(consumed_d[s][c]))) begin
          fail($sformatf(
               "%s: slot %0d class %0d received %0d/%0d, partner sent %0d/%0d",
               where,
               s,
               c,
               fc_rcvd[s][c].hdr,
               fc_rcvd[s][c].data,
               consumed_h[s][c],
               consumed_d[s][c]
               ));
        end
      end
    end
    $display(
        "[%0d] %s idle: TLPs %0d, cells read %0d, probes %0d, bad %0d, malformed %0d, overflow %0d",
        cycle, where, stat_tlps, stat_cells, stat_probe, stat_bad, stat_mal, stat_ovf);
  endtask

  // Reset the design and forget everything in flight
  task automatic do_reset(bif_e new_mode, int cycles);
    running = 1'b0;
    rst_n = 1'b0;
    beat = '0;
    free_valid = 1'b0;
    hdr_rd_en = 1'b0;
    cell_rd_en = '0;
    for (int s = 0; s < 4; s++) begin
      slot_queue[s].delete();
      slot_cur[s] = null;
      for (int c = 0; c < 3; c++) begin
        consumed_h[s][c] = 0;
        consumed_d[s][c] = 0;
      end
    end
    release_at.delete();
    release_tlp.delete();
    all_tlps.delete();
    exp_rq.delete();
    live.delete();
    pending_bad.delete();
    free_pool.delete();
    check_queue.delete();
    exp_mal.delete();
    exp_ovf.delete();
    captures.delete();
    reading = null;
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
    mode = new_mode;
    for (int s = 0; s < 4; s++) slot_up[s] = slot_active(s);
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;
    running <= 1'b1;
  endtask

  task automatic set_traffic(int n, int errp, int nullp, int freep, int readyp, int startp,
                             int tdp);
    gen_left = n;
    err_pct = errp;
    null_pct = nullp;
    free_pct = freep;
    ready_pct = readyp;
    start_pct = startp;
    td_pct = tdp;
    hold_frees = 1'b0;
    hold_cpl = 1'b0;
    kinds_mask = 255;
    size_max = 128;
  endtask

  task automatic run_random(bif_e m, int n, string name);
    $display("[%0d] phase %s: %0d random TLPs", cycle, name, n);
    do_reset(m, 3);
    set_traffic(n, 8, 6, 40, 70, 60, 30);
    while (gen_left > 0) step();
    drain(200000);
    check_idle(name);
  endtask

  // Send TLPs of one shape until the class has no credits left
  task automatic fill_class(int s, kind_e kind, int size, bit td);
    forever begin
      tlp_c t;
      t = make_tlp(s, kind, E_NONE, size, td);
      if (room_h(s, t.cls) < 1 || room_d(s, t.cls) < t.dcr) break;
      send(t);
      while (slot_queue[s].size() > 4) step();
    end
  endtask

  // Every TLP has TD set and the partner uses every credit while nothing is released
  task automatic run_all_credits();
    $display("[%0d] phase all-credits: TD on every TLP, no release until all credits are used",
             cycle);
    do_reset(BIF_X16, 3);
    set_traffic(0, 0, 0, 0, 100, 100, 100);
    hold_frees = 1'b1;
    repeat (10) step();
    fill_class(0, K_MWR, 32, 1'b1);
    fill_class(0, K_MSG, 1, 1'b1);
    fill_class(0, K_CPLD, 16, 1'b1);
    fill_class(0, K_CPL, 1, 1'b1);
    fill_class(0, K_NPW, 1, 1'b1);
    while (!(traffic_done() && exp_rq.size() == 0)) step();
    repeat (SETTLE) step();
    for (int c = 0; c < 3; c++) begin
      if (fc_alloc[0][c] != fc_rcvd[0][c])
        fail($sformatf("class %0d credits left after filling", c));
    end
    while (check_queue.size() != 0 || reading != null || captures.size() != 0) step();
    $display("[%0d] all-credits: %0d TLPs buffered and read back", cycle, live.size());
    hold_frees = 1'b0;
    free_pct   = 60;
    drain(100000);
    check_idle("all-credits");
  endtask

  // Leave the banks uneven, then let the partner use every credit with two- and six-cell TLPs
  task automatic run_bank_balance();
    int held[4];
    tlp_c keep_list[$];
    $display("[%0d] phase bank-balance: 32/16/16/0 one-cell TLPs held, then every credit used",
             cycle);
    do_reset(BIF_X16, 3);
    set_traffic(0, 0, 0, 0, 100, 100, 20);
    hold_frees = 1'b1;
    repeat (10) step();
    for (int i = 0; i < 128; i++) begin
      send(make_tlp(0, K_MWR, E_NONE, 1 + rng.range(0, 7), 1'b0));
      while (slot_queue[0].size() > 4) step();
    end
    while (!(traffic_done() && exp_rq.size() == 0 && check_queue.size() == 0 && reading == null
             && captures.size() == 0))
      step();
    repeat (SETTLE) step();
    while (check_queue.size() != 0 || reading != null || captures.size() != 0) step();

    // Keep 32, 16, 16 and 0 in banks 0 to 3 and release the rest
    held = '{0, 0, 0, 0};
    for (int i = free_pool.size() - 1; i >= 0; i--) begin
      int b;
      b = int'(read_cell_bank(free_pool[i]));
      if (held[b] < ((b == 0) ? 32 : (b == 3) ? 0 : 16)) begin
        held[b]++;
        keep_list.push_back(free_pool[i]);
        free_pool.delete(i);
      end
    end
    $display("[%0d] bank-balance: held %0d/%0d/%0d/%0d", cycle, held[0], held[1], held[2], held[3]);
    hold_frees = 1'b0;
    free_pct   = 100;
    while (free_pool.size() != 0) step();
    hold_frees = 1'b1;
    repeat (60) step();

    // Fill every class with two- and six-cell TLPs while nothing is released
    forever begin
      bit sent;
      sent = 1'b0;
      for (int c = 0; c < 2; c++) begin
        tlp_c t;
        t = make_tlp(0, (c == 0) ? K_MWR : K_CPLD, E_NONE, rng.chance(75) ? 12 : 44, 1'b0);
        if (room_h(0, t.cls) >= 1 && room_d(0, t.cls) >= t.dcr) begin
          send(t);
          sent = 1'b1;
        end
      end
      while (slot_queue[0].size() > 4) step();
      if (!sent) begin
        repeat (40) step();
        if (room_h(0, 0) < 1 || room_d(0, 0) < 3) begin
          if (room_h(0, 2) < 1 || room_d(0, 2) < 3) break;
        end
      end
    end
    while (!(traffic_done() && exp_rq.size() == 0)) step();
    while (check_queue.size() != 0 || reading != null || captures.size() != 0) step();
    $display("[%0d] bank-balance: %0d TLPs buffered, %0d cells read", cycle, live.size(),
             stat_cells);
    foreach (keep_list[i]) free_pool.push_back(keep_list[i]);
    hold_frees = 1'b0;
    free_pct   = 60;
    drain(100000);
    check_idle("bank-balance");
  endtask

  function automatic logic [1:0] read_cell_bank(tlp_c t);
    return read_cells_of[t.id];
  endfunction

  // Every x4 port fills its credits with short TLPs of every leftover while the banks are uneven
  task automatic run_fill_x4();
    int   held   [4];
    int   idle;
    tlp_c keep_list[$];
    $display("[%0d] phase fill-x4: uneven banks, then four ports fill their credits at once",
             cycle);
    do_reset(BIF_X4, 3);
    set_traffic(0, 0, 0, 0, 100, 100, 20);
    hold_frees = 1'b1;
    repeat (10) step();
    for (int i = 0; i < 32; i++) begin
      for (int s = 0; s < 4; s++) send(make_tlp(s, K_MWR, E_NONE, rng.range(1, 8), 1'b0));
      while (slot_queue[0].size() > 2) step();
    end
    while (!(traffic_done() && exp_rq.size() == 0 && check_queue.size() == 0 && reading == null
             && captures.size() == 0))
      step();
    repeat (SETTLE) step();
    while (check_queue.size() != 0 || reading != null || captures.size() != 0) step();

    // Keep 24, 12, 12 and 0 in banks 0 to 3 and release the rest
    held = '{0, 0, 0, 0};
    for (int i = free_pool.size() - 1; i >= 0; i--) begin
      int b;
      b = int'(read_cell_bank(free_pool[i]));
      if (held[b] < ((b == 0) ? 24 : (b == 3) ? 0 : 12)) begin
        held[b]++;
        keep_list.push_back(free_pool[i]);
        free_pool.delete(i);
      end
    end
    hold_frees = 1'b0;
    free_pct   = 100;
    while (free_pool.size() != 0) step();
    hold_frees = 1'b1;
    repeat (60) step();

    // Fill P and Cpl of every port with one- to five-cell TLPs, nothing released
    idle = 0;
    while (idle < 200) begin
      bit sent;
      sent = 1'b0;
      for (int s = 0; s < 4; s++) begin
        tlp_c t;
        int   cells;
        if (slot_queue[s].size() > 1) continue;
        cells = rng.range(1, 5);
        t = make_tlp(s, rng.chance(50) ? K_MWR : K_CPLD, E_NONE,
                     rng.range(cells * 8 - 7, cells * 8), 1'b0);
        if (room_h(s, t.cls) >= 1 && room_d(s, t.cls) >= t.dcr) begin
          send(t);
          sent = 1'b1;
        end
      end
      step();
      idle = sent ? 0 : idle + 1;
    end
    while (!(traffic_done() && exp_rq.size() == 0)) step();
    while (check_queue.size() != 0 || reading != null || captures.size() != 0) step();
    $display("[%0d] fill-x4: %0d TLPs buffered, %0d cells read", cycle, live.size(), stat_cells);
    foreach (keep_list[i]) free_pool.push_back(keep_list[i]);
    hold_frees = 1'b0;
    free_pct   = 60;
    drain(100000);
    check_idle("fill-x4");
  endtask

  // Completions stall in the buffer while posted writes keep flowing
  task automatic run_stalled_cpl();
    int start;
    int waited;
    $display("[%0d] phase stalled-cpl: completions held until their credits run out", cycle);
    do_reset(BIF_X16, 3);
    set_traffic(1000000, 0, 0, 50, 100, 60, 20);
    kinds_mask = (1 << int'(K_MWR)) | (1 << int'(K_CPLD)) | (1 << int'(K_CPL));
    hold_cpl = 1'b1;
    waited = 0;
    while ((room_h(
        0, 2
    ) >= 1 && room_d(
        0, 2
    ) >= 32) && waited < 100000) begin
      step();
      waited++;
    end
    start  = sent_p;
    waited = 0;
    while (sent_p - start < 1000 && waited < 50000) begin
      step();
      waited++;
    end
    if (sent_p - start < 1000) begin
      fail($sformatf("posted writes stalled behind held completions: %0d sent", sent_p - start));
    end
    $display("[%0d] stalled-cpl: %0d posted TLPs sent while %0d TLPs are held", cycle,
             sent_p - start, live.size());
    gen_left = 0;
    hold_cpl = 1'b0;
    drain(100000);
    check_idle("stalled-cpl");
  endtask

  // A port drops while its TLPs are buffered: the share less the credits held
  task automatic run_slot_down();
    int held_h[3];
    int held_d[3];
    $display("[%0d] phase slot-down: slot 1 drops with TLPs buffered", cycle);
    do_reset(BIF_X4, 3);
    set_traffic(200, 0, 0, 0, 100, 60, 20);
    hold_frees = 1'b1;
    while (gen_left > 0) step();
    while (!(traffic_done() && exp_rq.size() == 0 && check_queue.size() == 0 && reading == null
             && captures.size() == 0))
      step();
    repeat (SETTLE) step();
    slot_up[1] = 1'b0;
    repeat (4) begin
      for (int c = 0; c < 3; c++) begin
        held_h[c] = 0;
        held_d[c] = 0;
      end
      foreach (live[h]) begin
        if (live[h].slot == 1 && !live[h].freed) begin
          held_h[live[h].cls] += 1;
          held_d[live[h].cls] += live[h].dcr;
        end
      end
      repeat (SETTLE) step();
      for (int c = 0; c < 3; c++) begin
        if (int'(12'(fc_alloc[1][c].hdr - fc_rcvd[1][c].hdr)) != share_of(1, c, 0) - held_h[c] ||
            int'(16'(fc_alloc[1][c].data - fc_rcvd[1][c].data)) != share_of(1, c, 1) - held_d[c] ||
            fc_rcvd[1][c].hdr != 12'(consumed_h[1][c]) ||
            fc_rcvd[1][c].data != 16'(consumed_d[1][c])) begin
          fail($sformatf(
               "slot down: class %0d offers %0d/%0d with %0d/%0d received, expected %0d/%0d and %0d/%0d",
               c,
               12'(fc_alloc[1][c].hdr - fc_rcvd[1][c].hdr),
               16'(fc_alloc[1][c].data - fc_rcvd[1][c].data),
               fc_rcvd[1][c].hdr,
               fc_rcvd[1][c].data,
               share_of(1, c, 0) - held_h[c],
               share_of(1, c, 1) - held_d[c],
               consumed_h[1][c],
               consumed_d[1][c]
               ));
        end
      end
      if (fc_init_ok[1] != ((share_of(
              1, 0, 0
          ) - held_h[0] >= 1) && (share_of(
              1, 0, 1
          ) - held_d[0] >= 32) && (share_of(
              1, 1, 0
          ) - held_h[1] >= 1) && (share_of(
              1, 1, 1
          ) - held_d[1] >= 2) && (share_of(
              1, 2, 0
          ) - held_h[2] >= 1) && (share_of(
              1, 2, 1
          ) - held_d[2] >= 32))) begin
        fail("slot down: o_fc_init_ok wrong");
      end
      // Release a few of the slot's TLPs while it is down
      hold_frees = 1'b0;
      free_pct   = 30;
      repeat (10) step();
      hold_frees = 1'b1;
      repeat (SETTLE) step();
    end

    // The port comes back and its partner uses every credit offered. The received counts
    // carry on across the drop.
    slot_up[1] = 1'b1;
    step();
    fill_class(1, K_MWR, 8, 1'b0);
    fill_class(1, K_CPLD, 8, 1'b0);
    fill_class(1, K_NPW, 1, 1'b0);
    hold_frees = 1'b0;
    free_pct   = 50;
    drain(100000);
    check_idle("slot-down");
  endtask

  // The partner sends beyond the credits: the TLP is reported and dropped
  task automatic run_overflow();
    tlp_c t;
    $display("[%0d] phase overflow: TLPs beyond the advertised credits", cycle);
    do_reset(BIF_X8, 3);
    set_traffic(0, 0, 0, 0, 100, 100, 0);
    hold_frees = 1'b1;
    repeat (10) step();
    fill_class(2, K_NPR, 1, 1'b0);
    fill_class(2, K_MWR, 64, 1'b0);
    repeat (SETTLE) step();
    t = make_tlp(2, K_NPR, E_NONE, 1, 1'b0);
    t.overflow = 1'b1;
    send(t);
    t = make_tlp(2, K_MWR, E_NONE, 64, 1'b0);
    t.overflow = 1'b1;
    send(t);
    repeat (SETTLE) step();
    hold_frees = 1'b0;
    free_pct   = 60;
    drain(100000);
    check_idle("overflow");
  endtask

  // The partner sends beyond an advertised limit that lies below the allocation: the x16 posted
  // share of 320 headers and 2048 data credits offered as 127 and 2047 without Scaled FC
  task automatic run_adv_overflow();
    tlp_c t;
    $display("[%0d] phase adv-overflow: TLPs beyond an advertised limit below the allocation",
             cycle);
    do_reset(BIF_X16, 3);
    set_traffic(0, 0, 0, 0, 100, 100, 0);
    hold_frees = 1'b1;
    adv_cut[0][0].hdr = 12'd193;
    adv_cut[0][0].data = 16'd1;
    repeat (10) step();
    fill_class(0, K_MWR, 1, 1'b0);
    repeat (SETTLE) step();
    $display("[%0d] adv-overflow: %0d posted headers used of 127 advertised", cycle,
             consumed_h[0][0]);
    if (consumed_h[0][0] != 127) fail("the partner did not use the advertised headers");
    for (int i = 0; i < 4; i++) begin
      t = make_tlp(0, K_MWR, E_NONE, 1, 1'b0);
      t.overflow = 1'b1;
      send(t);
    end
    repeat (SETTLE) step();
    if (fc_rcvd[0][0].hdr != 12'd127) begin
      fail($sformatf("%0d posted headers received, expected the 127 advertised",
                     fc_rcvd[0][0].hdr));
    end
    adv_cut = '0;
    hold_frees = 1'b0;
    free_pct = 60;
    drain(100000);
    check_idle("adv-overflow");
  endtask

  // Reset in mid-traffic, then a TLP in the first cycle after reset
  task automatic run_reset();
    tlp_c t;
    $display("[%0d] phase reset: reset in mid-traffic", cycle);
    do_reset(BIF_X4, 3);
    set_traffic(400, 8, 6, 40, 70, 60, 30);
    repeat (300) step();
    do_reset(BIF_X8, 2);
    set_traffic(0, 0, 0, 40, 100, 100, 0);
    t = make_tlp(0, K_MWR, E_NONE, 4, 1'b0);
    send(t);
    beat = build_beat();
    for (int i = 0; i < RQ_LATENCY; i++) begin
      step();
    end
    if (!(rq_valid && rq.hdr == t.stored_hdr()))
      fail($sformatf("first TLP after reset not at the route queue after %0d cycles", RQ_LATENCY));
    set_traffic(300, 8, 6, 40, 70, 60, 30);
    while (gen_left > 0) step();
    drain(100000);
    check_idle("reset");
  endtask

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED tb_kus_ing");
    else $display("TEST FAILED tb_kus_ing (%0d errors)", errors);
    $finish;
  endtask

  initial begin
    running = 1'b0;
    sent_p  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    $display("tb_kus_ing seed %0d", seed);
    errors = 0;
    cycle = 0;
    next_id = 0;
    rst_n = 1'b0;
    mode = BIF_X16;
    csr = '0;
    csr.p_hdr = 12'd320;
    csr.p_data = 16'd2048;
    csr.cpl_hdr = 12'd320;
    csr.cpl_data = 16'd1152;
    beat = '0;
    slot_up = '0;
    rq_ready = 1'b0;
    hdr_rd_en = 1'b0;
    hdr_rd_hid = '0;
    cell_rd_en = '0;
    cell_rd_cell = '0;
    free_valid = 1'b0;
    free_hid = '0;
    run_random(BIF_X16, 1500, "x16");
    run_random(BIF_X8, 1500, "2x8");
    run_random(BIF_X4, 1500, "4x4");
    run_all_credits();
    run_bank_balance();
    run_fill_x4();
    run_stalled_cpl();
    run_slot_down();
    run_overflow();
    run_adv_overflow();
    run_reset();
    finish_test();
  end

endmodule
