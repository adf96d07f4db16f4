// Queue unit testbench

`timescale 1ns / 1ps

module tb_kus_voq #(
    parameter int SLOTS = 4,
    parameter bit LOCAL = 1'b0
);
  import kus_pkg::*;
  import kus_xbar_pkg::*;

  localparam int HDR = 64;
  localparam int NUM_IDS = 6;
  localparam int FLUSH_BOUND = 4096;
  // Writes passing the held read: 3,000 leave its stamp in the far half of the 4,096 numbers
  localparam int WRAP_WRITES = 3000;
  localparam int DRAIN_LIMIT = 20000;
  localparam string TEST_NAME_LOCAL = "tb_kus_voq_local";
  string                           test_name = LOCAL ? TEST_NAME_LOCAL : "tb_kus_voq";

  // Clock, reset and the unit
  logic                            clk;
  logic                            rst_n;
  logic                            dec_valid;
  rt_dec_t                         dec;
  logic                            dec_ready;
  logic                            bad_valid;
  hid_t                            bad_hid;
  port_state_t     [NUM_DESTS-1:0] port_state;
  logic                            free_valid;
  hid_t                            free_hid;
  logic            [NUM_DESTS-1:0] dest_empty;
  logic            [NUM_DESTS-1:0] dest_flush;
  voq_head_valid_t                 head_valid;
  voq_heads_t                      head;
  voq_head_valid_t                 next_valid;
  voq_heads_t                      next;
  logic            [NUM_DESTS-1:0] dest_inflight;
  logic                            xfer_start;
  slot_t                           xfer_slot;
  port_t                           xfer_dest;
  cls_e                            xfer_cls;
  logic                            xfer_end;
  xfer_end_e                       xfer_result;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kus_voq #(
      .NUM_SLOTS  (SLOTS),
      .HDR_ENTRIES(HDR),
      .LOCAL      (LOCAL)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_dec_valid    (dec_valid),
      .i_dec          (dec),
      .o_dec_ready    (dec_ready),
      .i_bad_valid    (bad_valid),
      .i_bad_hid      (bad_hid),
      .i_port_state   (port_state),
      .o_free_valid   (free_valid),
      .o_free_hid     (free_hid),
      .o_dest_empty   (dest_empty),
      .o_dest_flush   (dest_flush),
      .o_head_valid   (head_valid),
      .o_head         (head),
      .o_next_valid   (next_valid),
      .o_next         (next),
      .i_xfer_start   (xfer_start),
      .i_xfer_slot    (xfer_slot),
      .i_xfer_dest    (xfer_dest),
      .i_xfer_cls     (xfer_cls),
      .i_xfer_end     (xfer_end),
      .i_xfer_result  (xfer_result),
      .i_dest_inflight(dest_inflight)
  );

  // Random numbers that every simulator draws alike
  class rng_c;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    function int range(int low, int high);
      return low + int'(next() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // One queued copy of a decision as the reference sees it
  class entry_c;
    int     hid;
    int     slot;
    int     dest;
    cls_e   cls;
    int     segs;
    int     data_cr;
    disp_e  disp;
    bit     t0;
    bit     ro;
    bit     ido;
    int     order_id;
    int     seq;
    longint cycle;
    longint down_snap;
    bit     bcast;
    bit     maybe;
    bit     in_xfer;
    bit     done;
  endclass

  // Reference model written from the queueing and ordering rules
  class model_c;
    entry_c queue          [SLOTS][NUM_DESTS] [NUM_CLS][$];
    entry_c copies[int]           [        $];
    bit     bad[int];
    longint bad_cycle[int];
    bit     committed[int];
    entry_c open[$];
    int     open_left      [    $];
    int     dec_seq;
    int     errors;
    int     starts;
    int     frees;
    int     moves;
    int     ordered_passes;
    longint now_cycle;

    function new();
      open.delete();
    endfunction

    function void add(entry_c e);
      queue[e.slot][e.dest][e.cls].push_back(e);
      copies[e.hid].push_back(e);
    endfunction

    function void requeue(entry_c e);
      queue[e.slot][e.dest][e.cls].push_front(e);
    endfunction

    function void fail(string what);
      errors++;
      if (errors < 20) $display("ERROR: [%0d] %s", now_cycle, what);
    endfunction

    function bit flushable(entry_c e, longint now, longint down_total[NUM_DESTS],
                           longint last_down[NUM_DESTS]);
      return (down_total[e.dest] > e.down_snap) || (last_down[e.dest] + 8 >= e.cycle) || e.maybe;
    endfunction
  endclass

  rng_c    rng;
  model_c  model;
  longint  cycle;
  longint  down_total    [NUM_DESTS];
  longint  down_old      [NUM_DESTS];
  longint  last_down     [NUM_DESTS];
  bit      window_open   [NUM_DESTS];
  int      window_ready  [NUM_DESTS];
  longint  down_since    [NUM_DESTS];
  longint  down_prev1    [NUM_DESTS];
  longint  down_prev2    [NUM_DESTS];
  int      bad_force     [        $];
  bit      port_up       [NUM_DESTS];
  int      hid_state     [      HDR];
  longint  hid_freed     [      HDR];
  int      hid_starts    [      HDR];
  int      hid_frees     [      HDR];
  bit      blocked       [    SLOTS] [NUM_DESTS][NUM_CLS];
  int      max_flush;
  int      xfer_hold_min;
  int      xfer_hold_max;
  bit      end_hold;
  bit      force_retry;
  bit      retry_enable;
  int      start_percent;
  int      burst_percent;
  int      rollbacks;
  bit      gen_enable;
  bit      flap_enable;
  bit      block_enable;
  bit      start_enable;
  bit      bad_enable;
  int      gen_percent;
  rt_dec_t pending       [        $];
  int      seed;
  int      cycles_random;
  int      trace_hid;

  localparam int HID_FREE = 0;
  localparam int HID_PENDING = 1;
  localparam int HID_USED = 2;

  // Make a decision for a free header entry
  function automatic int take_hid();
    int start;
    start = rng.range(0, HDR - 1);
    for (int n = 0; n < HDR; n++) begin
      int h;
      h = (start + n) % HDR;
      if ((hid_state[h] == HID_FREE) && (cycle > hid_freed[h] + 4)) begin
        hid_state[h] = HID_PENDING;
        return h;
      end
    end
    return -1;
  endfunction

  function automatic rt_dec_t make_dec(int h, int slot, int dest, cls_e cls, bit ro, bit ido,
                                       int order_id, bit bcast, bit drop);
    rt_dec_t d;
    d            = '0;
    d.hid        = hid_t'(h);
    d.slot       = slot_t'(slot);
    d.dest       = port_t'(dest);
    d.cls        = cls;
    d.ro         = ro;
    d.ido        = ido;
    d.order_id   = 16'(order_id);
    d.bcast      = bcast;
    d.drop       = drop;
    d.segs       = segs_t'(rng.range(1, 17));
    d.data_cr    = 8'(rng.range(0, 32));
    d.t0_convert = rng.chance(20);
    d.disp       = (dest == LOCAL_PORT) ? disp_e'(rng.range(1, 3)) : DISP_FWD;
    return d;
  endfunction

  function automatic void random_dec();
    int   h;
    int   dest;
    int   pick;
    cls_e cls;
    h = take_hid();
    if (h < 0) return;
    pick = rng.range(0, 99);
    cls  = (pick < 45) ? CLS_P : ((pick < 70) ? CLS_NP : CLS_CPL);
    dest = rng.chance(8) ? LOCAL_PORT : rng.range(0, 8);
    if (rng.chance(3)) begin
      pending.push_back(make_dec(
                        h,
                        rng.range(
                            0, SLOTS - 1
                        ),
                        rng.chance(
                            50
                        ) ? LOCAL_PORT : 0,
                        CLS_P,
                        1'b0,
                        1'b0,
                        'h100 + rng.range(
                            0, NUM_IDS - 1
                        ),
                        1'b1,
                        1'b0
                        ));
    end else begin
      pending.push_back(make_dec(
                        h,
                        rng.range(
                            0, SLOTS - 1
                        ),
                        dest,
                        cls,
                        rng.chance(
                            25
                        ),
                        rng.chance(
                            30
                        ),
                        'h100 + rng.range(
                            0, NUM_IDS - 1
                        ),
                        1'b0,
                        rng.chance(
                            4)
                        ));
    end
  endfunction

  // Reference: a decision was accepted
  function automatic void model_append(rt_dec_t d);
    entry_c e;
    int     h;
    h = int'(d.hid);
    hid_state[h] = HID_USED;
    model.dec_seq++;
    model.committed[h] = 1'b0;
    if (model.bad.exists(h) && model.bad[h]) begin
      return;
    end
    if (d.drop) begin
      return;
    end
    if (d.bcast) begin
      for (int p = 1; p <= NUM_DS_PORTS + 1; p++) begin
        // Copy to the local port only when the decision names it
        if ((p == LOCAL_PORT) ? (int'(d.dest) == LOCAL_PORT) :
            (port_up[p] || (last_down[p] + 8 >= cycle))) begin
          e           = new();
          e.hid       = h;
          e.slot      = int'(d.slot);
          e.dest      = p;
          e.cls       = CLS_P;
          e.segs      = int'(d.segs);
          e.data_cr   = int'(d.data_cr);
          e.disp      = d.disp;
          e.t0        = d.t0_convert;
          e.ido       = d.ido;
          e.ro        = d.ro;
          e.order_id  = int'(d.order_id);
          e.seq       = model.dec_seq;
          e.cycle     = cycle;
          e.down_snap = down_total[p];
          e.bcast     = 1'b1;
          e.maybe     = (p != LOCAL_PORT) && (!port_up[p] || (last_down[p] + 8 >= cycle));
          model.add(e);
        end
      end
      return;
    end
    e           = new();
    e.hid       = h;
    e.slot      = int'(d.slot);
    e.dest      = int'(d.dest);
    e.cls       = d.cls;
    e.segs      = int'(d.segs);
    e.data_cr   = int'(d.data_cr);
    e.disp      = d.disp;
    e.t0        = d.t0_convert;
    e.ro        = d.ro;
    e.ido       = d.ido;
    e.order_id  = int'(d.order_id);
    e.seq       = model.dec_seq;
    e.cycle     = cycle;
    e.down_snap = down_total[e.dest];
    model.add(e);
  endfunction

  function automatic bit removable(entry_c e);
    if (model.bad.exists(e.hid) && model.bad[e.hid]) return 1'b1;
    return model.flushable(e, cycle, down_total, last_down);
  endfunction

  // Reference: the crossbar started a head
  function automatic void model_start(int slot, int dest, cls_e cls, voq_head_t shown);
    entry_c e;
    int     h;
    int     pos;
    bit     moved;
    h     = int'(shown.hid);
    e     = null;
    moved = 1'b0;
    model.starts++;
    if (h < HDR) hid_starts[h]++;

    if (int'(shown.hid) != start_hid) begin
      model.fail($sformatf("start pops hid %0d, but hid %0d was admitted", h, start_hid));
    end
    if (model.bad.exists(h) && model.bad[h] && (start_adm_cycle > model.bad_cycle[h] + 1)) begin
      model.fail($sformatf(
                 "hid %0d admitted %0d cycles after its bad report",
                 h,
                 start_adm_cycle - model.bad_cycle[h]
                 ));
    end
    if ((dest != LOCAL_PORT) && (down_old[dest] > down_since[dest]) && !port_up[dest]) begin
      model.fail($sformatf("hid %0d started toward port %0d, which is down", h, dest));
    end

    // Find the entry in its own queue, or a non-posted entry moved to the local port
    pos = -1;
    for (int i = 0; i < model.queue[slot][dest][cls].size(); i++) begin
      if ((pos < 0) && (model.queue[slot][dest][cls][i].hid == h)) pos = i;
    end
    if (pos >= 0) begin
      e = model.queue[slot][dest][cls][pos];
      if ((dest != LOCAL_PORT) && (down_prev2[dest] > e.down_snap)) begin
        model.fail($sformatf("hid %0d queued before port %0d went down was sent to it", h, dest));
      end
      for (int i = 0; i < pos; i++) begin
        if (!removable(model.queue[slot][dest][cls][0])) begin
          model.fail($sformatf(
                     "hid %0d started on (%0d,%0d,%0d) ahead of hid %0d",
                     h,
                     slot,
                     dest,
                     cls,
                     model.queue[slot][dest][cls][0].hid
                     ));
        end
        void'(model.queue[slot][dest][cls].pop_front());
      end
      void'(model.queue[slot][dest][cls].pop_front());
    end else if ((dest == LOCAL_PORT) && (cls == CLS_NP)) begin
      if (model.copies.exists(h)) begin
        for (int i = 0; i < model.copies[h].size(); i++) begin
          if ((e == null) && !model.copies[h][i].done && !model.copies[h][i].in_xfer &&
              (model.copies[h][i].cls == CLS_NP)) begin
            e = model.copies[h][i];
          end
        end
      end
      if (e != null) begin
        for (int i = 0; i < model.queue[slot][e.dest][CLS_NP].size(); i++) begin
          if (model.queue[slot][e.dest][CLS_NP][i] == e) begin
            model.queue[slot][e.dest][CLS_NP].delete(i);
            break;
          end
        end
      end
      if (e == null) begin
        model.fail($sformatf("hid %0d started on the local queue but was never queued", h));
        e = new();
        e.hid = h;
        e.slot = slot;
        e.dest = dest;
        e.cls = cls;
        model.open.push_back(e);
        model.open_left.push_back(0);
        return;
      end
      moved = 1'b1;
      model.moves++;
      if (!removable(e)) begin
        model.fail($sformatf(
                   "hid %0d moved to the local port without a flush of port %0d", h, e.dest));
      end
      if (shown.disp != DISP_UR) begin
        model.fail($sformatf("hid %0d moved to the local port without UR", h));
      end
    end else begin
      model.fail($sformatf(
                 "hid %0d started on (%0d,%0d,%0d) where it was never queued", h, slot, dest, cls));
      e = new();
      e.hid = h;
      e.slot = slot;
      e.dest = dest;
      e.cls = cls;
      model.open.push_back(e);
      model.open_left.push_back(0);
      return;
    end

    // Compare the head with the decision
    if ((int'(shown.segs) != e.segs) || (int'(shown.data_cr) != e.data_cr) ||
        (shown.t0_convert != e.t0) || (!moved && (shown.disp != e.disp))) begin
      model.fail($sformatf("hid %0d head fields differ from its decision", h));
    end

    // Check the posted entries queued earlier on the same path
    if (!moved && (cls != CLS_P)) begin
      bit blocked_by_posted;
      bit same_id;
      blocked_by_posted = 1'b0;
      same_id           = 1'b0;
      for (int i = 0; i < model.queue[slot][dest][CLS_P].size(); i++) begin
        entry_c p;
        p = model.queue[slot][dest][CLS_P][i];
        if ((p.seq < e.seq) && !removable(p)) begin
          blocked_by_posted = 1'b1;
          if (p.order_id == e.order_id) same_id = 1'b1;
        end
      end
      foreach (model.open[i]) begin
        if ((model.open[i].slot == slot) && (model.open[i].dest == dest) &&
            (model.open[i].cls == CLS_P) && (model.open[i].seq < e.seq)) begin
          blocked_by_posted = 1'b1;
          if (model.open[i].order_id == e.order_id) same_id = 1'b1;
        end
      end
      if (blocked_by_posted) begin
        if ((cls == CLS_CPL) && e.ro) begin
          model.ordered_passes++;
        end else if (e.ido && !same_id) begin
          model.ordered_passes++;
        end else begin
          model.fail(
              $sformatf(
              "hid %0d (class %0d) passed an earlier posted entry on (%0d,%0d)", h, cls, slot, dest
              ));
        end
      end
    end

    e.in_xfer = 1'b1;
    if (moved) begin
      e.dest = LOCAL_PORT;
      e.disp = DISP_UR;
      e.maybe = 1'b0;
      e.down_snap = 0;
    end
    model.open.push_back(e);
    model.open_left.push_back(xfer_hold_min + rng.range(0, xfer_hold_max));
    if (model.open.size() > XFER_OPEN_MAX) begin
      model.fail($sformatf("%0d open transfers", model.open.size()));
    end
  endfunction

  // Reference: the oldest open transfer ended; a retry puts every open transfer back in order
  function automatic void model_end(xfer_end_e result);
    entry_c e;
    if (model.open.size() == 0) begin
      model.fail("end without a transfer");
      return;
    end
    e = model.open.pop_front();
    void'(model.open_left.pop_front());
    e.in_xfer = 1'b0;
    if (result == XFER_RETRY) begin
      model.open.push_front(e);
      model.open_left.push_front(0);
      while (model.open.size() != 0) begin
        entry_c r;
        r = model.open.pop_back();
        void'(model.open_left.pop_back());
        r.in_xfer = 1'b0;
        if (model.bad.exists(r.hid) && model.bad[r.hid]) begin
          r.done = 1'b1;
        end else begin
          model.requeue(r);
        end
      end
      rollbacks++;
    end else begin
      e.done = 1'b1;
      if (result == XFER_COMMIT) model.committed[e.hid] = 1'b1;
    end
  endfunction

  // Reference: a header entry was freed
  function automatic void model_free(int h);
    model.frees++;
    if (h < HDR) hid_frees[h]++;
    if ((h >= HDR) || (hid_state[h] != HID_USED)) begin
      model.fail($sformatf("hid %0d freed while not in use", h));
      return;
    end
    if (model.copies.exists(h)) begin
      for (int i = 0; i < model.copies[h].size(); i++) begin
        entry_c e;
        e = model.copies[h][i];
        if (e.in_xfer) begin
          model.fail($sformatf("hid %0d freed during its transfer", h));
        end else if (!e.done && !removable(e)) begin
          model.fail($sformatf(
                     "hid %0d freed while still queued toward port %0d (decided %0d, last down %0d, down %0d/%0d)",
                     h,
                     e.dest,
                     e.cycle,
                     last_down[e.dest],
                     e.down_snap,
                     down_total[e.dest]
                     ));
        end
        if (!e.done) begin
          for (int d = 0; d < NUM_DESTS; d++) begin
            for (int c = 0; c < NUM_CLS; c++) begin
              for (int j = 0; j < model.queue[e.slot][d][c].size(); j++) begin
                if (model.queue[e.slot][d][c][j] == e) begin
                  model.queue[e.slot][d][c].delete(j);
                  break;
                end
              end
            end
          end
        end
      end
      model.copies.delete(h);
    end
    hid_state[h] = HID_FREE;
    hid_freed[h] = cycle;
    model.bad[h] = 1'b0;
  endfunction

  function automatic int model_queued();
    int n;
    n = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          n += model.queue[s][d][c].size();
        end
      end
    end
    return n;
  endfunction

  // Crossbar model: keep up to XFER_OPEN_MAX open transfers, end the oldest after a few cycles,
  // and admit a shown head, preferring the queue of the last admission so that queues pop back
  // to back. An admission is held in a start register and reaches the queues in the next cycle,
  // and while that register holds a start of a queue, the queue's next entry is admitted instead.
  int     last_s;
  int     last_d;
  int     last_c;
  logic   adm_valid_r;
  int     adm_s_r;
  int     adm_d_r;
  int     adm_c_r;
  int     adm_hid_r;
  longint adm_cycle_r;
  int     adm_next_count;
  // An admission that fills the open transfers relies on a commit or drop in its start's cycle
  bit     end_promised;
  int     adm_full_count;
  int     start_hid;
  longint start_adm_cycle;

  function automatic bit shown_now(int s, int d, int c, bit start_now);
    bit same;
    same = start_now && (adm_s_r == s) && (adm_d_r == d) && (adm_c_r == c);
    if (block_enable && blocked[s][d][c]) return 1'b0;
    if ((d != LOCAL_PORT) && !port_up[d]) return 1'b0;
    return same ? next_valid[s][d][c] : head_valid[s][d][c];
  endfunction

  function automatic void admit(int s, int d, int c, bit start_now);
    bit same;
    same        = start_now && (adm_s_r == s) && (adm_d_r == d) && (adm_c_r == c);
    adm_valid_r = 1'b1;
    adm_s_r     = s;
    adm_d_r     = d;
    adm_c_r     = c;
    adm_hid_r   = same ? int'(next[s][d][c].hid) : int'(head[s][d][c].hid);
    adm_cycle_r = cycle;
    if (same) adm_next_count++;
  endfunction

  function automatic void xbar_step(output logic start, output slot_t slot, output port_t dest,
                                    output cls_e cls, output logic ended, output xfer_end_e result);
    int count;
    int pick;
    bit retried;
    bit full;
    int open_after;
    int oldest_left;
    start           = adm_valid_r;
    start_hid       = adm_hid_r;
    start_adm_cycle = adm_cycle_r;
    slot            = slot_t'(adm_s_r);
    dest            = port_t'(adm_d_r);
    cls             = cls_e'(adm_c_r);
    ended           = 1'b0;
    result          = XFER_COMMIT;
    retried         = 1'b0;
    for (int i = 0; i < model.open_left.size(); i++) begin
      if (model.open_left[i] > 0) model.open_left[i]--;
    end
    if ((model.open.size() != 0) && (model.open_left[0] == 0) && (!end_hold || end_promised)) begin
      ended = 1'b1;
      if (model.bad.exists(model.open[0].hid) && model.bad[model.open[0].hid]) begin
        result = XFER_DROP;
      end else if (end_promised) begin
        pick   = rng.range(0, 99);
        result = (pick < 88) ? XFER_COMMIT : XFER_DROP;
      end else if (force_retry) begin
        result = XFER_RETRY;
        force_retry = 1'b0;
      end else begin
        pick   = rng.range(0, 99);
        result = (pick < 88) ? XFER_COMMIT : ((pick < 95) ? XFER_DROP : XFER_RETRY);
        if (!retry_enable && (result == XFER_RETRY)) result = XFER_COMMIT;
      end
      retried = (result == XFER_RETRY);
    end

    // A retry cancels the admission in the start register, which the queues never see
    if (retried) start = 1'b0;
    adm_valid_r = 1'b0;
    end_promised = 1'b0;
    if (retried || !start_enable || !rng.chance(start_percent)) return;
    // Admit into a full set of open transfers, as the crossbar does, only when the oldest that
    // stays open now ends in the start's cycle
    open_after = model.open.size() - int'(ended) + int'(start);
    full = (open_after + 1) > XFER_OPEN_MAX;
    oldest_left = 2;
    if (!ended && (model.open.size() > 0)) oldest_left = model.open_left[0];
    if (ended && (model.open.size() > 1)) oldest_left = model.open_left[1];
    if (full && !((open_after == XFER_OPEN_MAX) && (oldest_left <= 1) && !end_hold)) return;
    if (shown_now(last_s, last_d, last_c, start) && rng.chance(burst_percent)) begin
      admit(last_s, last_d, last_c, start);
      end_promised = full;
      if (full) adm_full_count++;
      return;
    end
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (shown_now(s, d, c, start)) count++;
        end
      end
    end
    if (count == 0) return;
    pick = rng.range(0, count - 1);
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (shown_now(s, d, c, start)) begin
            if (pick == 0) begin
              admit(s, d, c, start);
              end_promised = full;
              if (full) adm_full_count++;
              last_s = s;
              last_d = d;
              last_c = c;
            end
            pick--;
          end
        end
      end
    end
  endfunction

  // Port flaps and credit stalls
  function automatic void port_step();
    for (int d = 0; d < NUM_DESTS; d++) begin
      if (!port_up[d]) begin
        down_total[d]++;
        window_open[d]  = 1'b1;
        window_ready[d] = 0;
      end else if (window_open[d]) begin
        if (dec_ready) window_ready[d]++;
        if ((window_ready[d] > 34) && dest_empty[d]) window_open[d] = 1'b0;
      end
      if (window_open[d]) last_down[d] = cycle;
    end
    if (flap_enable && rng.chance(1) && rng.chance(20)) begin
      int d;
      d = rng.range(0, 8);
      if (port_up[d]) begin
        port_up[d]    = 1'b0;
        down_since[d] = down_total[d];
      end else begin
        port_up[d] = 1'b1;
      end
    end
    if (block_enable && gen_enable && rng.chance(3)) begin
      int s;
      int d;
      int c;
      s = rng.range(0, SLOTS - 1);
      d = rng.range(0, NUM_DESTS - 1);
      c = rng.range(0, NUM_CLS - 1);
      blocked[s][d][c] = !blocked[s][d][c];
    end
    for (int d = 0; d < NUM_DESTS; d++) begin
      port_state[d].present   = 1'b1;
      port_state[d].dl_up     = port_up[d];
      port_state[d].contained = 1'b0;
      port_state[d].l1_block  = 1'b0;
      port_state[d].flush     = 1'b0;
    end
  endfunction

  // Report a bad TLP that has not left yet
  function automatic void bad_step(output logic valid, output hid_t hid);
    int start;
    valid = 1'b0;
    hid   = '0;
    if (bad_force.size() != 0) begin
      int h;
      h                  = bad_force.pop_front();
      valid              = 1'b1;
      hid                = hid_t'(h);
      model.bad[h]       = 1'b1;
      model.bad_cycle[h] = cycle;
      return;
    end
    if (!bad_enable || !rng.chance(2)) return;
    if (dec_valid && rng.chance(
            30
        ) && !(model.bad.exists(
            int'(dec.hid)
        ) && model.bad[int'(dec.hid)])) begin
      valid                          = 1'b1;
      hid                            = dec.hid;
      model.bad[int'(dec.hid)]       = 1'b1;
      model.bad_cycle[int'(dec.hid)] = cycle;
      return;
    end
    start = rng.range(0, HDR - 1);
    for (int n = 0; n < HDR; n++) begin
      int h;
      h = (start + n) % HDR;
      if ((hid_state[h] == HID_USED) && !(model.bad.exists(
              h
          ) && model.bad[h]) && !model.committed[h] && model.copies.exists(
              h
          )) begin
        valid              = 1'b1;
        hid                = hid_t'(h);
        model.bad[h]       = 1'b1;
        model.bad_cycle[h] = cycle;
        return;
      end
    end
  endfunction

  // One clock cycle: drive after the falling edge, check before the rising edge
  logic      cyc_start;
  slot_t     cyc_slot;
  port_t     cyc_dest;
  cls_e      cyc_cls;
  logic      cyc_ended;
  xfer_end_e cyc_result;
  bit        engine_on;
  bit        dec_taken;

  function automatic void drive();
    logic bad;
    hid_t bad_h;
    cycle++;
    for (int d = 0; d < NUM_DESTS; d++) begin
      down_old[d]   = down_total[d];
      down_prev2[d] = down_prev1[d];
      down_prev1[d] = down_total[d];
    end
    if (dec_taken) begin
      dec_valid = 1'b0;
      dec_taken = 1'b0;
    end
    port_step();
    if (gen_enable && (pending.size() < 2) && rng.chance(gen_percent)) random_dec();
    if (!dec_valid && (pending.size() != 0)) begin
      dec_valid = 1'b1;
      dec       = pending.pop_front();
    end
    xbar_step(cyc_start, cyc_slot, cyc_dest, cyc_cls, cyc_ended, cyc_result);
    xfer_start  = cyc_start;
    xfer_slot   = cyc_slot;
    xfer_dest   = cyc_dest;
    xfer_cls    = cyc_cls;
    xfer_end    = cyc_ended;
    xfer_result = cyc_result;
    for (int d = 0; d < NUM_DESTS; d++) begin
      dest_inflight[d] = cyc_start && (cyc_dest == port_t'(d));
    end
    bad_step(bad, bad_h);
    bad_valid = bad;
    bad_hid   = bad_h;
  endfunction

  function automatic void trace();
    if (trace_hid < 0) return;
    if (cyc_start && (int'(head[cyc_slot][cyc_dest][cyc_cls].hid) == trace_hid)) begin
      $display("trace [%0d] start (%0d,%0d,%0d)", cycle, cyc_slot, cyc_dest, cyc_cls);
    end
    if (cyc_ended && (model.open.size() != 0) && (model.open[0].hid == trace_hid)) begin
      $display("trace [%0d] end %0d", cycle, cyc_result);
    end
    if (dec_valid && dec_ready && (int'(dec.hid) == trace_hid)) begin
      $display("trace [%0d] decision slot %0d dest %0d cls %0d drop %0d bcast %0d", cycle,
               dec.slot, dec.dest, dec.cls, dec.drop, dec.bcast);
    end
    if (free_valid && (int'(free_hid) == trace_hid)) $display("trace [%0d] free", cycle);
    if (bad_valid && (int'(bad_hid) == trace_hid)) $display("trace [%0d] bad", cycle);
  endfunction

  function automatic void check();
    model.now_cycle = cycle;
    trace();
    if (cyc_ended) model_end(cyc_result);
    if (cyc_start)
      model_start(int'(cyc_slot), int'(cyc_dest), cyc_cls, head[cyc_slot][cyc_dest][cyc_cls]);
    if (dec_valid && dec_ready) begin
      model_append(dec);
      dec_taken = 1'b1;
    end
    if (free_valid) model_free(int'(free_hid));
  endfunction

  initial begin
    engine_on = 1'b0;
    dec_taken = 1'b0;
    forever begin
      @(negedge clk);
      if (engine_on) begin
        drive();
        #4;
        check();
      end
    end
  end

  task automatic step();
    @(negedge clk);
    #3;
  endtask

  // Measure how long each flush takes, from the port going down to no entry left for it
  bit flush_seen[NUM_DESTS];

  always @(posedge clk) begin
    if (rst_n && engine_on) begin
      for (int d = 0; d < 9; d++) begin
        if (port_up[d]) begin
          flush_seen[d] = 1'b0;
        end else if (!flush_seen[d]) begin
          if (dest_empty[d]) begin
            flush_seen[d] = 1'b1;
            if (int'(down_total[d] - down_since[d]) > max_flush) begin
              max_flush = int'(down_total[d] - down_since[d]);
            end
          end else if (down_total[d] - down_since[d] > longint'(FLUSH_BOUND)) begin
            flush_seen[d] = 1'b1;
            model.fail($sformatf(
                       "port %0d still has queued entries %0d cycles after it went down",
                       d,
                       down_total[d] - down_since[d]
                       ));
          end
        end
      end
    end
  end

  task automatic run(int cycles);
    for (int n = 0; n < cycles; n++) step();
  endtask

  // Wait until a head shows up, or until the budget runs out
  task automatic expect_head(int slot, int dest, cls_e cls, bit want, int cycles, string what);
    bit seen;
    seen = 1'b0;
    for (int n = 0; n < cycles; n++) begin
      step();
      if (head_valid[slot][dest][cls]) seen = 1'b1;
    end
    if (seen != want) begin
      model.fail(
          $sformatf(
          "%s: head (%0d,%0d,%0d) %s", what, slot, dest, cls, want ? "never presented" : "presented"
          ));
      dump();
    end else begin
      $display("[%0d] %s: ok", cycle, what);
    end
  endtask

  task automatic push(int slot, int dest, cls_e cls, bit ro, bit ido, int order_id, bit bcast);
    int h;
    h = take_hid();
    if (h < 0) begin
      model.fail("no free header entry for a directed decision");
      return;
    end
    pending.push_back(make_dec(h, slot, dest, cls, ro, ido, order_id, bcast, 1'b0));
    while ((pending.size() != 0) || dec_valid) step();
  endtask

  task automatic block_all(bit value);
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          blocked[s][d][c] = value;
        end
      end
    end
  endtask

  // Print what is left in the reference and which heads the unit shows
  function automatic void dump();
    for (int s = 0; s < SLOTS; s++) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (model.queue[s][d][c].size() != 0) begin
            string line;
            line = "";
            for (int i = 0; i < model.queue[s][d][c].size(); i++) begin
              line = {line, $sformatf(" %0d", model.queue[s][d][c][i].hid)};
            end
            $display("  queue (%0d,%0d,%0d):%s  head valid %0b", s, d, c, line,
                     head_valid[s][d][c]);
          end
        end
      end
    end
    $display("  unit: dec_valid %0b lock %0b bad_state %0d flush %b dec_ready %0b",
             u_dut.dec_valid, u_dut.lock_r, u_dut.u_bad.state_r, u_dut.flush_r, dec_ready);
    $display("  dest_empty %b, transfer %0s, pending %0d", dest_empty,
             (model.open.size() == 0) ? "none" : $sformatf("%0d open", model.open.size()),
             pending.size());
  endfunction

  // Report port state changes while tracing
  logic [NUM_DESTS-1:0] flush_seen_r;

  always @(posedge clk) begin
    if (trace_hid >= 0) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (u_dut.flush_r[d] != flush_seen_r[d]) begin
          $display("trace [%0d] port %0d flush %0b up %0b", cycle, d, u_dut.flush_r[d], port_up[d]);
        end
      end
    end
    flush_seen_r <= u_dut.flush_r;
  end

  task automatic drain(string phase);
    int n;
    gen_enable  = 1'b0;
    flap_enable = 1'b0;
    bad_enable  = 1'b0;
    for (int d = 0; d < NUM_DESTS; d++) port_up[d] = 1'b1;
    block_all(1'b0);
    block_enable = 1'b0;
    start_enable = 1'b1;
    n = 0;
    end_hold = 1'b0;
    while (((model_queued() != 0) || (model.open.size() != 0) || (pending.size() != 0) || dec_valid ||
            !(&dest_empty) || free_valid) && (n < DRAIN_LIMIT)) begin
      step();
      n++;
    end
    run(100);
    if (n >= DRAIN_LIMIT) begin
      model.fail($sformatf("%s: queues did not drain", phase));
      dump();
    end
    for (int h = 0; h < HDR; h++) begin
      if (hid_state[h] != HID_FREE) begin
        model.fail($sformatf("%s: hid %0d never freed", phase, h));
      end
    end
    if (!(&dest_empty)) model.fail($sformatf("%s: o_dest_empty is %b", phase, dest_empty));
    $display("[%0d] %s drained in %0d cycles: %0d starts, %0d frees, %0d moves to UR, %0d passes",
             cycle, phase, n, model.starts, model.frees, model.moves, model.ordered_passes);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_random)) cycles_random = 20000;
    if (!$value$plusargs("trace_hid=%d", trace_hid)) trace_hid = -1;
    rng             = new(longint'(seed));
    model           = new();
    cycle           = 0;
    max_flush       = 0;
    xfer_hold_min   = 0;
    xfer_hold_max   = 6;
    end_hold        = 1'b0;
    force_retry     = 1'b0;
    retry_enable    = 1'b1;
    start_percent   = 70;
    burst_percent   = 60;
    rollbacks       = 0;
    last_s          = 0;
    last_d          = 0;
    last_c          = 0;
    adm_valid_r     = 1'b0;
    adm_s_r         = 0;
    adm_d_r         = 0;
    adm_c_r         = 0;
    adm_hid_r       = -1;
    adm_cycle_r     = 0;
    adm_next_count  = 0;
    adm_full_count  = 0;
    end_promised    = 1'b0;
    start_hid       = -1;
    start_adm_cycle = 0;
    for (int d = 0; d < NUM_DESTS; d++) begin
      down_total[d] = 0;
      down_old[d]   = 0;
      last_down[d]  = -1000;
      window_open[d] = 1'b0;
      window_ready[d] = 0;
      down_since[d] = 0;
      down_prev1[d] = 0;
      down_prev2[d] = 0;
      port_up[d]    = 1'b1;
    end
    for (int h = 0; h < HDR; h++) begin
      hid_state[h]  = HID_FREE;
      hid_freed[h]  = -100;
      hid_starts[h] = 0;
      hid_frees[h]  = 0;
    end
    block_all(1'b0);
    gen_enable    = 1'b0;
    flap_enable   = 1'b0;
    block_enable  = 1'b0;
    start_enable  = 1'b0;
    bad_enable    = 1'b0;
    gen_percent   = 60;
    dec_valid     = 1'b0;
    dec           = '0;
    bad_valid     = 1'b0;
    bad_hid       = '0;
    xfer_start    = 1'b0;
    xfer_slot     = '0;
    xfer_dest     = '0;
    xfer_cls      = CLS_P;
    xfer_end      = 1'b0;
    xfer_result   = XFER_COMMIT;
    dest_inflight = '0;
    port_state    = '0;
    rst_n         = 1'b0;
    $display("%s: seed %0d, %0d random cycles, %0d slots", test_name, seed, cycles_random, SLOTS);
    repeat (5) @(posedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    engine_on = 1'b1;

    // Let the ports come up and the flush hold of reset run out
    run(60);

    // IDO table overflow: three posted IDs on a path whose table holds two
    $display("[%0d] directed: IDO table overflow", cycle);
    block_enable = 1'b1;
    start_enable = 1'b1;
    blocked[1%SLOTS][2][CLS_P] = 1'b1;
    push(1 % SLOTS, 2, CLS_P, 0, 0, 'h200, 0);
    push(1 % SLOTS, 2, CLS_P, 0, 0, 'h201, 0);
    push(1 % SLOTS, 2, CLS_P, 0, 0, 'h202, 0);
    push(1 % SLOTS, 2, CLS_CPL, 0, 1, 'h203, 0);
    expect_head(1 % SLOTS, 2, CLS_CPL, 0, 40, "IDO completion waits while the table overflowed");
    blocked[1%SLOTS][2][CLS_P]   = 1'b0;
    blocked[1%SLOTS][2][CLS_CPL] = 1'b1;
    run(60);
    blocked[1%SLOTS][2][CLS_CPL] = 1'b0;
    drain("IDO overflow");

    // An ID that the table matches blocks IDO, one that it does not match passes
    $display("[%0d] directed: IDO match and RO", cycle);
    block_enable = 1'b1;
    blocked[2%SLOTS][3][CLS_P] = 1'b1;
    push(2 % SLOTS, 3, CLS_P, 0, 0, 'h300, 0);
    push(2 % SLOTS, 3, CLS_P, 0, 0, 'h301, 0);
    blocked[2%SLOTS][3][CLS_NP] = 1'b1;
    push(2 % SLOTS, 3, CLS_NP, 0, 1, 'h302, 0);
    expect_head(2 % SLOTS, 3, CLS_NP, 1, 20, "IDO request with a new ID passes blocked writes");
    blocked[2%SLOTS][3][CLS_NP] = 1'b0;
    run(20);
    blocked[2%SLOTS][3][CLS_CPL] = 1'b1;
    push(2 % SLOTS, 3, CLS_CPL, 0, 1, 'h300, 0);
    expect_head(2 % SLOTS, 3, CLS_CPL, 0, 30, "IDO completion with the ID of a queued write waits");
    blocked[2%SLOTS][3][CLS_CPL] = 1'b0;
    blocked[2%SLOTS][3][CLS_NP]  = 1'b1;
    push(2 % SLOTS, 3, CLS_NP, 1, 0, 'h304, 0);
    expect_head(2 % SLOTS, 3, CLS_NP, 0, 30, "request with RO set waits behind writes");
    drain("IDO match");

    // A broadcast follows a held write on every path
    $display("[%0d] directed: broadcast behind a held write", cycle);
    block_enable = 1'b1;
    blocked[0%SLOTS][3][CLS_P] = 1'b1;
    push(0 % SLOTS, 3, CLS_P, 0, 0, 'h400, 0);
    push(0 % SLOTS, 1, CLS_P, 0, 0, 'h401, 1);
    run(30);
    drain("broadcast");

    // A broadcast with a local copy follows a held write on the local path
    $display("[%0d] directed: broadcast with a local copy", cycle);
    block_enable = 1'b1;
    blocked[0%SLOTS][LOCAL_PORT][CLS_P] = 1'b1;
    push(0 % SLOTS, LOCAL_PORT, CLS_P, 0, 0, 'h410, 0);
    push(0 % SLOTS, LOCAL_PORT, CLS_P, 0, 0, 'h411, 1);
    run(30);
    drain("broadcast with a local copy");

    // A port goes down with requests, writes and completions queued
    $display("[%0d] directed: flush with NP to UR", cycle);
    block_enable = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) blocked[1%SLOTS][5][c] = 1'b1;
    for (int n = 0; n < 4; n++) push(1 % SLOTS, 5, CLS_NP, 0, 0, 'h500, 0);
    for (int n = 0; n < 3; n++) push(1 % SLOTS, 5, CLS_P, 0, 0, 'h501, 0);
    for (int n = 0; n < 2; n++) push(1 % SLOTS, 5, CLS_CPL, 0, 0, 'h502, 0);
    port_up[5] = 1'b0;
    down_since[5] = down_total[5];
    run(200);
    if (!dest_empty[5]) model.fail("port 5 was not flushed within 200 cycles");
    push(1 % SLOTS, 5, CLS_NP, 0, 0, 'h503, 0);
    push(1 % SLOTS, 5, CLS_P, 0, 0, 'h504, 0);
    run(50);
    port_up[5] = 1'b1;
    run(100);
    drain("flush");

    // Bad TLPs reported in every state
    $display("[%0d] directed: bad TLP unlink", cycle);
    block_enable = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) blocked[3%SLOTS][4][c] = 1'b1;
    for (int n = 0; n < 6; n++) push(3 % SLOTS, 4, cls_e'(n % 3), 0, 0, 'h600, 0);
    for (int n = 0; n < 6; n++) begin
      int     h;
      int     size;
      entry_c victim;
      h    = -1;
      size = model.queue[3 % SLOTS][4][n%3].size();
      if (size != 0) begin
        victim = model.queue[3%SLOTS][4][n%3][rng.range(0, size-1)];
        if (!(model.bad.exists(victim.hid) && model.bad[victim.hid])) h = victim.hid;
      end
      if (h >= 0) begin
        bad_force.push_back(h);
        run(6);
      end
    end
    run(30);
    drain("bad unlink");

    // Bad TLPs at every depth of one long queue: the second and third entries are held in the
    // queue registers, the fourth by its node number, and deeper ones only in the node RAMs
    for (int depth = 1; depth < 6; depth++) begin
      $display("[%0d] directed: bad TLP unlink at depth %0d of a queue of 8", cycle, depth);
      block_enable = 1'b1;
      blocked[2%SLOTS][6][CLS_P] = 1'b1;
      for (int n = 0; n < 8; n++) push(2 % SLOTS, 6, CLS_P, 0, 0, 'h680 + n, 0);
      run(10);
      if (model.queue[2%SLOTS][6][CLS_P].size() != 8) begin
        model.fail($sformatf("queue of 8 holds %0d entries", model.queue[2%SLOTS][6][CLS_P].size()));
      end else begin
        bad_force.push_back(model.queue[2%SLOTS][6][CLS_P][depth].hid);
        if (depth < 5) bad_force.push_back(model.queue[2%SLOTS][6][CLS_P][depth+2].hid);
      end
      run(20);
      blocked[2%SLOTS][6][CLS_P] = 1'b0;
      drain("bad unlink at depth");
    end

    // One queue pops in consecutive cycles: a burst of posted writes, then of reads, then of
    // reads with held writes queued behind them on their path, which pass as a clear prefix
    for (int k = 0; k < 3; k++) begin
      cls_e bc;
      int   first;
      int   last;
      int   seen;
      bc = (k == 0) ? CLS_P : CLS_NP;
      $display("[%0d] directed: consecutive pops of one queue (class %0d%0s)", cycle, bc,
               (k == 2) ? ", writes held behind" : "");
      block_all(1'b1);
      block_enable = 1'b1;
      start_enable = 1'b1;
      end_hold     = 1'b1;
      for (int n = 0; n < XFER_OPEN_MAX; n++) push(1 % SLOTS, 2, bc, 0, 0, 'h700, 0);
      if (k == 2) begin
        for (int n = 0; n < 2; n++) push(1 % SLOTS, 2, CLS_P, 0, 0, 'h701, 0);
      end
      run(5);
      start_percent = 100;
      burst_percent = 100;
      last_s = 1 % SLOTS;
      last_d = 2;
      last_c = int'(bc);
      blocked[1%SLOTS][2][bc] = 1'b0;
      first = -1;
      last = -1;
      seen = 0;
      for (int n = 0; n < 3 * XFER_OPEN_MAX; n++) begin
        step();
        if (cyc_start && (cyc_slot == slot_t'(1 % SLOTS)) && (cyc_dest == 4'd2) && (cyc_cls == bc)) begin
          if (first < 0) first = int'(cycle);
          last = int'(cycle);
          seen++;
        end
      end
      if ((seen != XFER_OPEN_MAX) || (last - first != XFER_OPEN_MAX - 1)) begin
        model.fail($sformatf(
                   "%0d pops of one queue took cycles %0d to %0d, not %0d in a row",
                   seen,
                   first,
                   last,
                   XFER_OPEN_MAX
                   ));
      end else begin
        $display("[%0d] %0d pops of one queue in %0d consecutive cycles", cycle, seen,
                 last - first + 1);
      end
      end_hold      = 1'b0;
      start_percent = 70;
      burst_percent = 60;
      block_all(1'b0);
      drain("consecutive pops");
    end

    // A retry with open transfers of one queue and of others puts them all back in order
    $display("[%0d] directed: retry with several open transfers", cycle);
    block_all(1'b1);
    block_enable = 1'b1;
    retry_enable = 1'b0;
    end_hold     = 1'b1;
    for (int n = 0; n < 4; n++) push(0, 3, CLS_P, 0, 0, 'h710, 0);
    for (int n = 0; n < 3; n++) push(0, 4, CLS_NP, 0, 0, 'h711, 0);
    for (int n = 0; n < 2; n++) push(0, 6, CLS_CPL, 0, 0, 'h712, 0);
    blocked[0][3][CLS_P] = 1'b0;
    blocked[0][4][CLS_NP] = 1'b0;
    blocked[0][6][CLS_CPL] = 1'b0;
    start_percent = 100;
    run(30);
    if (model.open.size() != XFER_OPEN_MAX) begin
      model.fail(
          $sformatf(
          "%0d open transfers before the retry, expected %0d", model.open.size(), XFER_OPEN_MAX));
    end
    begin
      int rb_before;
      rb_before = rollbacks;
      force_retry = 1'b1;
      end_hold    = 1'b0;
      run(1);
      end_hold = 1'b1;
      run(20);
      if (rollbacks != rb_before + 1) model.fail("the forced retry did not roll back");
      if (model.open.size() == 0) model.fail("nothing was restarted after the rollback");
    end
    end_hold      = 1'b0;
    retry_enable  = 1'b1;
    start_percent = 70;
    block_all(1'b0);
    drain("retry rollback");

    // A bad report for a queued entry right behind an open one: the open one ends normally and the
    // queued one is unlinked without ever starting
    $display("[%0d] directed: bad report next to an open transfer", cycle);
    block_all(1'b1);
    block_enable = 1'b1;
    end_hold     = 1'b1;
    for (int n = 0; n < 3; n++) push(2 % SLOTS, 5, CLS_P, 0, 0, 'h720, 0);
    blocked[2%SLOTS][5][CLS_P] = 1'b0;
    start_percent = 100;
    burst_percent = 0;
    while (!adm_valid_r && (model.open.size() == 0)) step();
    blocked[2%SLOTS][5][CLS_P] = 1'b1;
    run(2);
    if (model.queue[2%SLOTS][5][CLS_P].size() != 0) begin
      bad_force.push_back(model.queue[2%SLOTS][5][CLS_P][0].hid);
    end else begin
      model.fail("no queued entry behind the open transfer");
    end
    run(20);
    end_hold = 1'b0;
    blocked[2%SLOTS][5][CLS_P] = 1'b0;
    start_percent = 70;
    burst_percent = 60;
    block_all(1'b0);
    drain("bad next to an open transfer");

    // A read held at its head while more posted writes pass it than half the range of the posted
    // numbers, then writes queued after it and held: the read must pass them
    $display("[%0d] directed: held read with the posted numbers wrapped", cycle);
    block_all(1'b1);
    block_enable = 1'b1;
    push(0, 1, CLS_NP, 0, 0, 'h730, 0);
    blocked[0][1][CLS_P] = 1'b0;
    start_percent = 100;
    burst_percent = 0;
    for (int n = 0; n < WRAP_WRITES; n++) begin
      push(0, 1, CLS_P, 0, 0, 'h731, 0);
    end
    run(40);
    blocked[0][1][CLS_P] = 1'b1;
    for (int n = 0; n < 4; n++) push(0, 1, CLS_P, 0, 0, 'h731, 0);
    expect_head(0, 1, CLS_NP, 1'b1, 20, "held read passes the writes queued after it");
    blocked[0][1][CLS_NP] = 1'b0;
    run(40);
    if (model.queue[0][1][CLS_NP].size() != 0) begin
      model.fail("the held read did not start after the posted numbers wrapped");
    end
    start_percent = 70;
    burst_percent = 60;
    block_all(1'b0);
    drain("held read");

    // Bad reports, retries and port downs against admissions in flight
    run_r4_cases();

    // Random traffic with flaps, stalls, bad TLPs and retries
    $display("[%0d] random traffic", cycle);
    gen_enable   = 1'b1;
    flap_enable  = 1'b1;
    block_enable = 1'b1;
    start_enable = 1'b1;
    bad_enable   = 1'b1;
    for (int n = 0; n < cycles_random; n += 1000) begin
      // Hold every other block's transfers longer, so that all eight are open at times
      xfer_hold_min = ((n / 1000) % 2 == 1) ? 8 : 0;
      run(1000);
      $display("[%0d] %0d starts, %0d frees, %0d queued, %0d errors", cycle, model.starts,
               model.frees, model_queued(), model.errors);
    end
    drain("random");
    $display("[%0d] longest flush %0d cycles (bound %0d)", cycle, max_flush, FLUSH_BOUND);
    $display("[%0d] %0d admissions from a next entry", cycle, adm_next_count);
    $display("[%0d] %0d admissions into a full set of open transfers", cycle, adm_full_count);
    if (adm_next_count == 0) model.fail("no entry was admitted from a next register");
    if (adm_full_count == 0) model.fail("no entry was admitted into a full set of open transfers");

    if (model.errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, model.errors);
    end
    $finish;
  end

  `include "tb_kus_voq_r4.svh"

  // Cycle watchdog
  initial begin
    #(10 * 400000);
    $display("TEST FAILED %s: watchdog", test_name);
    $finish;
  end

endmodule
