// Shared ingress buffer of one stack

module kus_ing
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int NUM_SLOTS   = 4,
    parameter int HDR_ENTRIES = 736,
    parameter int DATA_CELLS  = 2048
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  bif_e                                i_mode,
    input  csr_stack_t                          i_csr_stack,
    input  beat_t                               i_beat,
    input  logic       [3:0]                    i_slot_up,
    // route queue
    output logic                                o_rq_valid,
    output rq_entry_t                           o_rq,
    input  logic                                i_rq_ready,
    // TLP in progress per slot
    output logic       [3:0]                    o_rx_busy,
    output hid_t       [3:0]                    o_rx_hid,
    output logic       [3:0][              4:0] o_rx_cells,
    output cell_t      [3:0][MAX_TLP_CELLS-1:0] o_rx_cellmap,
    output logic       [3:0]                    o_rx_end,
    output logic       [3:0]                    o_rx_end_bad,
    // bad TLPs already in the route queue, one per cycle
    output logic                                o_bad_valid,
    output hid_t                                o_bad_hid,
    // reads for the crossbar, data two cycles after the request
    input  logic                                i_hdr_rd_en,
    input  hid_t                                i_hdr_rd_hid,
    output hdr_entry_t                          o_hdr_rd_data,
    input  logic       [3:0]                    i_cell_rd_en,
    input  cell_t      [3:0]                    i_cell_rd_cell,
    output logic       [3:0][     SEG_BITS-1:0] o_cell_rd_data,
    // release from kus_voq
    input  logic                                i_free_valid,
    input  hid_t                                i_free_hid,
    // credits toward kus_dlcm, and the limits it advertised
    output fc_set_t    [3:0]                    o_fc_alloc,
    output fc_set_t    [3:0]                    o_fc_rcvd,
    output logic       [3:0]                    o_fc_init_ok,
    input  fc_set_t    [3:0]                    i_fc_adv,
    output logic                                o_empty,
    output tl_ev_t     [3:0]                    o_tl_ev
);

  localparam int BANK_HDRS = HDR_ENTRIES / 4;
  localparam int BANK_CELLS = DATA_CELLS / 4;
  localparam int HLOCAL_W = $clog2(BANK_HDRS);
  localparam int HCOUNT_W = $clog2(BANK_HDRS + 1);
  localparam int CLOCAL_W = $clog2(BANK_CELLS);
  localparam int CCOUNT_W = $clog2(BANK_CELLS + 1);
  localparam int PUSHES = 2 * ING_LANES;

  // State of the TLP a slot carries across beats
  typedef struct packed {
    logic act;
    logic keep;
    logic counted;
    logic overflow;
    logic malformed;
    logic [1:0] bank;
    cls_e cls;
    logic [DCR_W-1:0] dcr;
  } ctx_t;

  ing_tlp_t [ING_LANES-1:0] tlp;
  ing_lane_t [ING_LANES-1:0] lane;
  logic parse_busy;
  logic [ING_LANES-1:0] overflow;
  logic [ING_LANES-1:0] counted;
  logic [ING_LANES-1:0] keep;
  logic [ING_LANES-1:0][1:0] hdr_bank;
  logic [ING_LANES-1:0][1:0] first_bank;
  tc_t [ING_LANES-1:0] free_tc;
  logic [$clog2(TC_ENTRIES+1)-1:0] free_tc_count;
  ctx_t [STACK_SLOTS-1:0] ctx_r;
  ctx_t [STACK_SLOTS-1:0] ctx_nxt;

  logic [3:0] hlist_pop;
  logic [3:0] hlist_avail;
  logic [3:0][HLOCAL_W-1:0] hlist_idx;
  logic [3:0][HCOUNT_W-1:0] hlist_count;
  logic [3:0] hlist_free;
  logic [3:0][HLOCAL_W-1:0] hlist_free_idx;
  logic [NUM_CLS-1:0][3:0][1:0] hdr_rank_r;
  logic [NUM_CLS-1:0][3:0][HCOUNT_W-1:0] hdr_class_count_r;
  logic [ING_LANES-1:0] start_valid;
  logic [ING_LANES-1:0][1:0] start_leftover;
  cls_e [ING_LANES-1:0] start_cls;
  logic [HCOUNT_W-1:0] min_hdrs_r;
  logic [1:0] cell_least;
  logic [CCOUNT_W-1:0] min_cells;

  logic [PUSHES-1:0] push_valid;
  logic [PUSHES-1:0][1:0] push_bank;
  ing_cell_t [PUSHES-1:0] push_cell;
  ing_cellq_t [PUSHES-1:0] push;
  ing_cell_done_t [3:0] done;
  logic [3:0][6:0] reserve;
  logic [3:0][6:0] unreserve;
  logic [3:0][3:0] cell_free;
  logic [3:0][3:0][CLOCAL_W-1:0] cell_free_local;
  logic cells_idle;

  logic [ING_LANES-1:0] end_valid;
  logic [ING_LANES-1:0] dig_valid;
  tc_t [ING_LANES-1:0] end_tc;
  tc_t [ING_LANES-1:0] dig_tc;

  // Second stage: starts and lanes of the beat accepted in the cycle before
  ing_tlp_t [ING_LANES-1:0] start_r;
  logic [ING_LANES-1:0] keep_r;
  logic [ING_LANES-1:0][1:0] hdr_bank_r;
  logic [ING_LANES-1:0][1:0] first_bank_r;
  logic [PUSHES-1:0] push_valid_r;
  logic [PUSHES-1:0][1:0] push_bank_r;
  ing_cell_t [PUSHES-1:0] push_cell_r;
  logic [ING_LANES-1:0] lane_new_r;
  logic [ING_LANES-1:0][1:0] lane_owner_r;
  slot_t [ING_LANES-1:0] lane_slot_r;
  logic [ING_LANES-1:0] end_valid_r;
  logic [ING_LANES-1:0] end_null_r;
  logic [ING_LANES-1:0] end_bad_r;
  cell_cnt_t [ING_LANES-1:0] end_cells_r;
  logic [ING_LANES-1:0] dig_valid_r;
  logic [ING_LANES-1:0][31:0] dig_r;
  logic second_busy_r;
  tc_t [STACK_SLOTS-1:0] owner_tc_r;
  tc_t [ING_LANES-1:0] tc;
  tc_t [ING_LANES-1:0] lane_tc;
  hid_t [ING_LANES-1:0] hid;
  ing_cr_t [ING_LANES-1:0] cr_return;
  ing_cr_t [ING_LANES-1:0] cr_uncount;
  ing_cr_t [ING_LANES-1:0] cr_uncount_r;
  ing_cr_t cr_release;
  logic [STACK_SLOTS-1:0] ev_overflow;
  logic [STACK_SLOTS-1:0] ev_malformed;
  tl_ev_t [STACK_SLOTS-1:0] tl_ev_r;

  rq_entry_t [ING_LANES-1:0] rq_wr;

  logic free_valid_r;
  logic free_valid_r2;
  hid_t free_hid_r;
  hid_t free_hid_r2;
  logic free_valid_r3;
  hid_t free_hid_r3;
  logic rel_valid;
  hid_t rel_hid;
  logic rel_cancel;
  ing_rel_t rel_data;
  ing_rel_t rel;
  logic track_empty;
  logic empty_r;

  // Parse and check frames
  kus_ing_parse #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_parse (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mode (i_mode),
      .i_beat (i_beat),
      .o_tlp  (tlp),
      .o_lane (lane),
      .o_busy (parse_busy)
  );

  // Check credits and account for them
  kus_ing_credit #(
      .NUM_SLOTS     (NUM_SLOTS),
      .CELLS_PER_BANK(BANK_CELLS),
      .HDRS_PER_BANK (BANK_HDRS)
  ) u_credit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_mode      (i_mode),
      .i_csr_stack (i_csr_stack),
      .i_slot_up   (i_slot_up),
      .i_tlp       (tlp),
      .o_overflow  (overflow),
      .i_fc_adv    (i_fc_adv),
      .i_return    (cr_return),
      .i_uncount   (cr_uncount_r),
      .i_release   (cr_release),
      .i_min_cells (min_cells),
      .i_min_hdrs  (min_hdrs_r),
      .o_fc_alloc  (o_fc_alloc),
      .o_fc_rcvd   (o_fc_rcvd),
      .o_fc_init_ok(o_fc_init_ok)
  );

  // Header entry free lists, one per bank
  for (genvar b = 0; b < 4; b++) begin : g_hdr_list
    kus_ing_freelist #(
        .DEPTH     (BANK_HDRS),
        .FREE_PORTS(1)
    ) u_list (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_free_valid(hlist_free[b]),
        .i_free_idx  (hlist_free_idx[b]),
        .i_pop       (hlist_pop[b]),
        .o_avail     (hlist_avail[b]),
        .o_idx       (hlist_idx[b]),
        .o_count     (hlist_count[b])
    );
  end

  // Count the header entries of each class in each bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_class_count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int b = 0; b < 4; b++) begin
          logic [HCOUNT_W-1:0] count;
          count = hdr_class_count_r[c][b];
          for (int j = 0; j < ING_LANES; j++) begin
            if (keep_r[j] && start_r[j].cls == cls_e'(c) && hdr_bank_r[j] == 2'(b)) begin
              count = count + 1'b1;
            end
          end
          if (free_valid_r3 && rel.cls == cls_e'(c) && free_hid_r3[1:0] == 2'(b)) begin
            count = count - 1'b1;
          end
          hdr_class_count_r[c][b] <= count;
        end
      end
    end
  end

  // Rank the header banks for each class: fewest entries of the class first, then most free
  // entries, then lowest index. Balancing each class keeps the entries that a stalled class
  // holds spread over the banks, so the guard does not hold other classes back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_rank_r <= {NUM_CLS{2'd3, 2'd2, 2'd1, 2'd0}};
      min_hdrs_r <= HCOUNT_W'(BANK_HDRS);
    end else begin
      logic [HCOUNT_W-1:0] least;
      logic [3:0][HCOUNT_W-1:0] unclaimed;
      // Count the entries taken in this cycle as gone, so that the guard sees every start of
      // the beat before, as the lists did when they were taken at acceptance
      for (int b = 0; b < 4; b++) begin
        unclaimed[b] = hlist_count[b] - HCOUNT_W'(hlist_pop[b]);
      end
      least = unclaimed[0];
      for (int b = 0; b < 4; b++) begin
        if (unclaimed[b] < least) begin
          least = unclaimed[b];
        end
      end
      min_hdrs_r <= least;
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int b = 0; b < 4; b++) begin
          logic [1:0] place;
          place = '0;
          for (int a = 0; a < 4; a++) begin
            if (a != b && (hdr_class_count_r[c][a] < hdr_class_count_r[c][b]
                           || (hdr_class_count_r[c][a] == hdr_class_count_r[c][b]
                               && (hlist_count[a] > hlist_count[b]
                                   || (hlist_count[a] == hlist_count[b] && a < b))))) begin
              place = place + 2'd1;
            end
          end
          hdr_rank_r[c][place] <= 2'(b);
        end
      end
    end
  end

  // Choose the header bank and first cell bank of each start
  always_comb begin
    for (int j = 0; j < ING_LANES; j++) begin
      start_valid[j] = tlp[j].valid;
      start_leftover[j] = tlp[j].ncells[1:0];
      start_cls[j] = tlp[j].cls;
    end
  end

  kus_ing_place u_place (
      .i_valid     (start_valid),
      .i_leftover  (start_leftover),
      .i_cls       (start_cls),
      .i_cell_least(cell_least),
      .i_hdr_rank  (hdr_rank_r),
      .o_first_bank(first_bank),
      .o_hdr_bank  (hdr_bank)
  );

  // Accept the TLPs that start in this beat
  always_comb begin
    for (int j = 0; j < ING_LANES; j++) begin
      counted[j] = tlp[j].cand && !overflow[j];
      keep[j] = counted[j] && !tlp[j].malformed && (tlp[j].multi || !tlp[j].end_bad);
    end
  end

  // Claim the cells of accepted TLPs in each bank
  always_comb begin
    for (int a = 0; a < 4; a++) begin
      reserve[a] = '0;
      for (int j = 0; j < ING_LANES; j++) begin
        if (keep[j]) begin
          reserve[a] = reserve[a] + 7'(cells_in_bank(tlp[j].ncells, first_bank[j], 2'(a)));
        end
      end
    end
  end

  // Resolve each lane's cells, end and digest to its TLP
  always_comb begin
    ctx_nxt = ctx_r;
    cr_return = '0;
    cr_uncount = '0;
    ev_overflow = '0;
    ev_malformed = '0;
    for (int k = 0; k < ING_LANES; k++) begin
      ctx_t owner;
      logic owner_keep;
      logic [1:0] owner_bank;
      owner = ctx_r[lane[k].slot];
      if (lane[k].own_new) begin
        owner_keep = keep[lane[k].own_lane];
        owner_bank = first_bank[lane[k].own_lane];
      end else begin
        owner_keep = owner.act && owner.keep;
        owner_bank = owner.bank;
      end
      for (int c = 0; c < 2; c++) begin
        push_valid[2*k+c] = lane[k].valid && lane[k].piece[c].valid && owner_keep;
        push_bank[2*k+c]  = owner_bank + lane[k].piece[c].idx[1:0];
        push_cell[2*k+c]  = lane[k].piece[c];
      end
      dig_valid[k] = lane[k].dig_valid && owner_keep;

      // End of a TLP carried from an earlier beat
      end_valid[k] = lane[k].end_valid && owner.act && owner.keep;
      if (lane[k].end_valid && owner.act) begin
        ctx_nxt[lane[k].slot].act = 1'b0;
        if (owner.counted && lane[k].end_null) begin
          cr_uncount[k] = '{valid: 1'b1, slot: lane[k].slot, cls: owner.cls, dcr: owner.dcr};
        end else if (owner.counted && !owner.keep) begin
          cr_return[k] = '{valid: 1'b1, slot: lane[k].slot, cls: owner.cls, dcr: owner.dcr};
        end
        if (!lane[k].end_null) begin
          ev_overflow[lane[k].slot] = ev_overflow[lane[k].slot] || owner.overflow;
          ev_malformed[lane[k].slot] = ev_malformed[lane[k].slot] || owner.malformed
                                     || lane[k].end_bad;
        end
      end
    end

    // TLPs starting in this beat
    for (int j = 0; j < ING_LANES; j++) begin
      if (tlp[j].valid && tlp[j].multi) begin
        ctx_nxt[tlp[j].slot] = '{
            act: 1'b1,
            keep: keep[j],
            counted: counted[j],
            overflow: tlp[j].cand && overflow[j],
            malformed: tlp[j].malformed,
            bank: first_bank[j],
            cls: tlp[j].cls,
            dcr: tlp[j].dcr
        };
      end
      if (tlp[j].valid && !tlp[j].multi && !tlp[j].end_null) begin
        if (counted[j] && !keep[j]) begin
          cr_return[j] = '{valid: 1'b1, slot: tlp[j].slot, cls: tlp[j].cls, dcr: tlp[j].dcr};
        end
        ev_overflow[tlp[j].slot] = ev_overflow[tlp[j].slot] || overflow[j];
        ev_malformed[tlp[j].slot] = ev_malformed[tlp[j].slot] || tlp[j].malformed || tlp[j].end_bad;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r   <= '0;
      tl_ev_r <= '0;
    end else begin
      ctx_r <= ctx_nxt;
      for (int s = 0; s < STACK_SLOTS; s++) begin
        tl_ev_r[s] <= '0;
        tl_ev_r[s].rx_overflow <= ev_overflow[s];
        tl_ev_r[s].malformed <= ev_malformed[s];
      end
    end
  end

  // Register the accepted starts and the resolved lanes for the second stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r <= '0;
      push_valid_r <= '0;
      end_valid_r <= '0;
      dig_valid_r <= '0;
      second_busy_r <= 1'b0;
    end else begin
      keep_r <= keep;
      push_valid_r <= push_valid;
      end_valid_r <= end_valid;
      dig_valid_r <= dig_valid;
      second_busy_r <= (keep != '0) || (push_valid != '0) || (end_valid != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    start_r <= tlp;
    hdr_bank_r <= hdr_bank;
    first_bank_r <= first_bank;
    push_bank_r <= push_bank;
    push_cell_r <= push_cell;
    for (int k = 0; k < ING_LANES; k++) begin
      lane_new_r[k] <= lane[k].own_new;
      lane_owner_r[k] <= lane[k].own_lane;
      lane_slot_r[k] <= lane[k].slot;
      end_null_r[k] <= lane[k].end_null;
      end_bad_r[k] <= lane[k].end_bad;
      end_cells_r[k] <= lane[k].end_cells;
      dig_r[k] <= lane[k].dig;
    end
  end

  // Give each kept start the next offered tracker entry and the head of its header bank
  always_comb begin
    logic [1:0] rank;
    rank = '0;
    hlist_pop = '0;
    for (int j = 0; j < ING_LANES; j++) begin
      tc[j]  = free_tc[rank];
      hid[j] = hid_t'({hlist_idx[hdr_bank_r[j]], hdr_bank_r[j]});
      if (keep_r[j]) begin
        rank = rank + 2'd1;
        hlist_pop[hdr_bank_r[j]] = 1'b1;
      end
      rq_wr[j] = '{hid: hid[j], slot: start_r[j].slot, hdr: start_r[j].hdr};
    end
  end

  // Find the tracker entry of each lane's TLP. A TLP carried from an earlier beat has its entry
  // in the slot's register, which a start of this beat overwrites only at the end of the cycle.
  always_comb begin
    for (int k = 0; k < ING_LANES; k++) begin
      lane_tc[k] = lane_new_r[k] ? tc[lane_owner_r[k]] : owner_tc_r[lane_slot_r[k]];
      end_tc[k]  = owner_tc_r[lane_slot_r[k]];
      dig_tc[k]  = lane_tc[k];
      for (int c = 0; c < 2; c++) begin
        push[2*k+c] = '{
            tc: lane_tc[k],
            idx: push_cell_r[2*k+c].idx,
            data: push_cell_r[2*k+c].data
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_tc_r <= '0;
    end else begin
      for (int j = 0; j < ING_LANES; j++) begin
        if (keep_r[j] && start_r[j].multi) begin
          owner_tc_r[start_r[j].slot] <= tc[j];
        end
      end
    end
  end

  // Register the credits taken back from discarded TLPs, which resolve late in the cycle, before
  // the counters add them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cr_uncount_r <= '0;
    end else begin
      cr_uncount_r <= cr_uncount;
    end
  end

  assign o_tl_ev = tl_ev_r;

  // Payload cells
  kus_ing_cells #(
      .DATA_CELLS(DATA_CELLS)
  ) u_cells (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (push_valid_r),
      .i_push_bank   (push_bank_r),
      .i_push        (push),
      .o_done        (done),
      .i_reserve     (reserve),
      .i_unreserve   (unreserve),
      .i_free_valid  (cell_free),
      .i_free_local  (cell_free_local),
      .o_least       (cell_least),
      .o_min_free    (min_cells),
      .i_rd_en       (i_cell_rd_en),
      .i_rd_cell     (i_cell_rd_cell),
      .o_rd_data     (o_cell_rd_data),
      .o_queues_empty(cells_idle)
  );

  // Tracker and header store
  kus_ing_track #(
      .HDR_ENTRIES(HDR_ENTRIES)
  ) u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(keep_r),
      .i_alloc_tc   (tc),
      .i_alloc_hid  (hid),
      .i_alloc_tlp  (start_r),
      .i_alloc_bank (first_bank_r),
      .o_free_tc    (free_tc),
      .o_free_count (free_tc_count),
      .i_done       (done),
      .i_end_valid  (end_valid_r),
      .i_end_tc     (end_tc),
      .i_end_null   (end_null_r),
      .i_end_bad    (end_bad_r),
      .i_end_cells  (end_cells_r),
      .i_dig_valid  (dig_valid_r),
      .i_dig_tc     (dig_tc),
      .i_dig        (dig_r),
      .o_unreserve  (unreserve),
      .o_rx_busy    (o_rx_busy),
      .o_rx_hid     (o_rx_hid),
      .o_rx_cells   (o_rx_cells),
      .o_rx_cellmap (o_rx_cellmap),
      .o_rx_end     (o_rx_end),
      .o_rx_end_bad (o_rx_end_bad),
      .o_bad_valid  (o_bad_valid),
      .o_bad_hid    (o_bad_hid),
      .i_hdr_rd_en  (i_hdr_rd_en),
      .i_hdr_rd_hid (i_hdr_rd_hid),
      .o_hdr_rd_data(o_hdr_rd_data),
      .i_rel_rd_en  (i_free_valid),
      .i_rel_rd_hid (i_free_hid),
      .o_rel_valid  (rel_valid),
      .o_rel_hid    (rel_hid),
      .o_rel_cancel (rel_cancel),
      .o_rel_data   (rel_data),
      .o_empty      (track_empty)
  );

  // Route queue
  kus_ing_rq #(
      .DEPTH(HDR_ENTRIES)
  ) u_rq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(keep_r),
      .i_wr      (rq_wr),
      .o_rq_valid(o_rq_valid),
      .o_rq      (o_rq),
      .i_rq_ready(i_rq_ready)
  );

  // Release a TLP once its record is read, unless the tracker holds it back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r  <= 1'b0;
      free_valid_r2 <= 1'b0;
      free_valid_r3 <= 1'b0;
    end else begin
      free_valid_r  <= rel_valid;
      free_valid_r2 <= free_valid_r;
      free_valid_r3 <= free_valid_r2 && !rel_cancel;
    end
  end

  // Register the record as it leaves its RAM, before it frees anything
  always_ff @(posedge i_clk) begin
    free_hid_r  <= rel_hid;
    free_hid_r2 <= free_hid_r;
    free_hid_r3 <= free_hid_r2;
    rel         <= rel_data;
  end

  always_comb begin
    logic [1:0] start;
    logic [1:0] turn;
    hlist_free = '0;
    hlist_free_idx = '0;
    hlist_free[free_hid_r3[1:0]] = free_valid_r3;
    hlist_free_idx[free_hid_r3[1:0]] = HLOCAL_W'(free_hid_r3 >> 2);
    // Take the first bank only from a record that has cells, since the map is not written otherwise
    start = (rel.ncells != '0) ? rel.cells[0][1:0] : 2'd0;
    for (int b = 0; b < 4; b++) begin
      for (int m = 0; m < 4; m++) begin
        logic [4:0] index;
        turn = 2'(b) - start;
        index = 5'(turn) + 5'(4 * m);
        cell_free[b][m] = free_valid_r3 && (index < rel.ncells);
        cell_free_local[b][m] = CLOCAL_W'(rel.cells[index[3:0]] >> 2);
      end
    end
    cr_release = '{
        valid: free_valid_r3 && rel.counted,
        slot: rel.slot,
        cls: rel.cls,
        dcr: DCR_W'(rel.dcr)
    };
  end

  // Report an empty buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r <= 1'b1;
    end else begin
      logic all_free;
      all_free = 1'b1;
      for (int b = 0; b < 4; b++) begin
        all_free = all_free && (hlist_count[b] == HCOUNT_W'(BANK_HDRS));
      end
      empty_r <= all_free && !parse_busy && !second_busy_r && track_empty && cells_idle;
    end
  end

  assign o_empty = empty_r;

  // Ownership of header entries and cells, kept for the assertions below
  logic [(1<<$bits(hid_t))-1:0] hid_owned_r;
  logic [(1<<$bits(cell_t))-1:0] cell_owned_r;
  logic hid_double_alloc;
  logic hid_double_free;
  logic cell_double_alloc;
  logic cell_double_free;

  always_comb begin
    hid_double_alloc  = 1'b0;
    hid_double_free   = 1'b0;
    cell_double_alloc = 1'b0;
    cell_double_free  = 1'b0;
    for (int j = 0; j < ING_LANES; j++) begin
      if (keep_r[j] && hid_owned_r[hid[j]]) begin
        hid_double_alloc = 1'b1;
      end
    end
    if (free_valid_r3 && !hid_owned_r[free_hid_r3]) begin
      hid_double_free = 1'b1;
    end
    for (int b = 0; b < 4; b++) begin
      if (done[b].valid && cell_owned_r[done[b].number]) begin
        cell_double_alloc = 1'b1;
      end
      for (int m = 0; m < 4; m++) begin
        if (cell_free[b][m] && !cell_owned_r[cell_t'({cell_free_local[b][m], 2'(b)})]) begin
          cell_double_free = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hid_owned_r  <= '0;
      cell_owned_r <= '0;
    end else begin
      if (free_valid_r3) begin
        hid_owned_r[free_hid_r3] <= 1'b0;
      end
      for (int j = 0; j < ING_LANES; j++) begin
        if (keep_r[j]) begin
          hid_owned_r[hid[j]] <= 1'b1;
        end
      end
      for (int b = 0; b < 4; b++) begin
        for (int m = 0; m < 4; m++) begin
          if (cell_free[b][m]) begin
            cell_owned_r[cell_t'({cell_free_local[b][m], 2'(b)})] <= 1'b0;
          end
        end
        if (done[b].valid) begin
          cell_owned_r[done[b].number] <= 1'b1;
        end
      end
    end
  end

  // Assertions
  a_hid_not_allocated_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hid_double_alloc);

  a_hid_not_freed_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hid_double_free);

  a_cell_not_allocated_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cell_double_alloc);

  a_cell_not_freed_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cell_double_free);

  a_free_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> hid_owned_r[i_free_hid]);

  a_bad_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bad_valid |-> hid_owned_r[o_bad_hid]);

  a_header_entry_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hlist_pop & ~hlist_avail) == '0);

  for (genvar b = 0; b < 4; b++) begin : g_hdr_bank_checks
    a_class_counts_match_free_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hdr_class_count_r[0][b] + hdr_class_count_r[1][b] + hdr_class_count_r[2][b]
        + hlist_count[b] == HCOUNT_W'(BANK_HDRS));
  end

  a_tracker_entries_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_tc_count) >= ING_LANES);

  a_rq_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ));

  a_rq_entry_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rq_valid |-> hid_owned_r[o_rq.hid]);

  a_released_cells_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid_r3 && rel.ncells != '0 |->
      rel.cells[rel.ncells[3:0]-4'd1][1:0] == rel.cells[0][1:0] + 2'(rel.ncells - 5'd1));

  a_rx_end_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rx_end & ~$past(o_rx_busy)) == '0);

endmodule
