// Ingress TLP tracker and header store

module kus_ing_track
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int HDR_ENTRIES = 736,
    localparam int BANK_HDRS = HDR_ENTRIES / 4,
    localparam int ROW_W = $clog2(BANK_HDRS)
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    // TLPs accepted at their start
    input  logic           [           ING_LANES-1:0]                    i_alloc_valid,
    input  tc_t            [           ING_LANES-1:0]                    i_alloc_tc,
    input  hid_t           [           ING_LANES-1:0]                    i_alloc_hid,
    input  ing_tlp_t       [           ING_LANES-1:0]                    i_alloc_tlp,
    input  logic           [           ING_LANES-1:0][              1:0] i_alloc_bank,
    output tc_t            [           ING_LANES-1:0]                    o_free_tc,
    output logic           [$clog2(TC_ENTRIES+1)-1:0]                    o_free_count,
    // progress of TLPs in the buffer
    input  ing_cell_done_t [                     3:0]                    i_done,
    input  logic           [           ING_LANES-1:0]                    i_end_valid,
    input  tc_t            [           ING_LANES-1:0]                    i_end_tc,
    input  logic           [           ING_LANES-1:0]                    i_end_null,
    input  logic           [           ING_LANES-1:0]                    i_end_bad,
    input  cell_cnt_t      [           ING_LANES-1:0]                    i_end_cells,
    input  logic           [           ING_LANES-1:0]                    i_dig_valid,
    input  tc_t            [           ING_LANES-1:0]                    i_dig_tc,
    input  logic           [           ING_LANES-1:0][             31:0] i_dig,
    output logic           [                     3:0][              6:0] o_unreserve,
    // TLPs in progress per slot
    output logic           [         STACK_SLOTS-1:0]                    o_rx_busy,
    output hid_t           [         STACK_SLOTS-1:0]                    o_rx_hid,
    output logic           [         STACK_SLOTS-1:0][              4:0] o_rx_cells,
    output cell_t          [         STACK_SLOTS-1:0][MAX_TLP_CELLS-1:0] o_rx_cellmap,
    output logic           [         STACK_SLOTS-1:0]                    o_rx_end,
    output logic           [         STACK_SLOTS-1:0]                    o_rx_end_bad,
    output logic                                                         o_bad_valid,
    output hid_t                                                         o_bad_hid,
    // header reads and release reads
    input  logic                                                         i_hdr_rd_en,
    input  hid_t                                                         i_hdr_rd_hid,
    output hdr_entry_t                                                   o_hdr_rd_data,
    input  logic                                                         i_rel_rd_en,
    input  hid_t                                                         i_rel_rd_hid,
    output logic                                                         o_rel_valid,
    output hid_t                                                         o_rel_hid,
    output logic                                                         o_rel_cancel,
    output ing_rel_t                                                     o_rel_data,
    output logic                                                         o_empty
);

  localparam int FREE_W = $clog2(TC_ENTRIES + 1);
  localparam int SHOW_W = $clog2(SHOW_DEPTH + 1);
  localparam int BAD_W = $clog2(BAD_DEPTH + 1);
  localparam int HELD_W = $clog2(HELD_DEPTH + 1);

  // Tracker entry of one TLP until its header entry is written
  typedef struct packed {
    logic valid;
    logic released;
    hid_t hid;
    slot_t slot;
    cls_e cls;
    logic counted;
    logic bad;
    logic ended;
    logic multi;
    tlp_hdr_t hdr;
    logic [31:0] digest;
    pay_dw_t pay;
    logic [5:0] dcr;
    cell_cnt_t ncells;
    logic [1:0] bank;
    cell_cnt_t total;
    logic [MAX_TLP_CELLS-1:0] mask;
    cell_t [MAX_TLP_CELLS-1:0] cells;
  } entry_t;

  entry_t [TC_ENTRIES-1:0] tc_r;
  logic [TC_ENTRIES-1:0] ready;
  logic [TC_ENTRIES-1:0] chosen;
  logic [3:0][TC_ENTRIES-1:0] choice;
  logic [3:0] retire_r;
  logic [3:0][TC_ENTRIES-1:0] retire_sel_r;
  logic [TC_ENTRIES-1:0][TC_ENTRIES-1:0] older_r;
  logic [3:0][TC_ENTRIES-1:0] bank_valid;
  tc_t [TC_ENTRIES-1:0] free_r;
  tc_t free_head_r;
  logic [FREE_W-1:0] free_count_r;
  logic [2:0] alloc_count;
  tc_t [3:0] retire_tc;
  entry_t [3:0] leaving_entry;
  logic [TC_ENTRIES-1:0] retiring;
  logic [TC_ENTRIES-1:0] allocating;
  tc_t [STACK_SLOTS-1:0][SHOW_DEPTH-1:0] show_r;
  logic [STACK_SLOTS-1:0][SHOW_W-1:0] show_count_r;
  logic [TC_ENTRIES-1:0] head_r;
  logic [TC_ENTRIES-1:0] head_set;
  logic [STACK_SLOTS-1:0] show_pop;
  logic [STACK_SLOTS-1:0] end_r;
  logic [STACK_SLOTS-1:0] end_bad_r;
  hid_t [BAD_DEPTH-1:0] bad_r;
  logic [BAD_W-1:0] bad_count_r;
  logic bad_valid_r;
  hid_t bad_hid_r;
  logic [3:0][6:0] unreserve_r;
  logic [3:0] retired_r;
  logic [3:0] retired_bad_r;
  hid_t [3:0] retired_hid_r;
  logic [3:0][3:0][2:0] retired_unused_r;
  hdr_entry_t [3:0] hdr_wr_data;
  ing_rel_t [3:0] rel_wr_data;
  logic [3:0][ROW_W-1:0] wr_row;
  hdr_entry_t [3:0] hdr_rd_data;
  ing_rel_t [3:0] rel_rd_data;
  logic hdr_rd_en_r;
  hid_t hdr_rd_hid_r;
  logic [1:0] hdr_bank_r2;
  logic bypass_hit_r;
  hdr_entry_t bypass_r;
  logic rel_rd_en_r;
  hid_t rel_rd_hid_r;
  logic [1:0] rel_bank_r2;
  logic [TC_ENTRIES-1:0] rel_hit;
  logic [TC_ENTRIES-1:0] rel_hit_r;
  logic rel_rd_en_r2;
  hid_t rel_rd_hid_r2;
  logic [3:0][TC_ENTRIES-1:0] retire_sel_prev_r;
  logic [3:0] late_release;
  logic rel_go_r;
  hid_t rel_go_hid_r;
  logic [3:0] retired_released_r;
  hid_t [HELD_DEPTH-1:0] held_r;
  logic [$clog2(HELD_DEPTH)-1:0] held_head_r;
  logic [$clog2(HELD_DEPTH)-1:0] held_tail_r;
  logic [HELD_W-1:0] held_count_r;
  logic rel_cmp_en_r;
  hid_t rel_cmp_hid_r;
  logic held_pop;
  logic rel_valid;
  hid_t rel_hid;

  function automatic logic cells_complete(logic [MAX_TLP_CELLS-1:0] mask, cell_cnt_t total);
    logic [MAX_TLP_CELLS-1:0] need;
    need = '0;
    for (int i = 0; i < MAX_TLP_CELLS; i++) begin
      need[i] = (5'(i) < total);
    end
    return (mask & need) == need;
  endfunction

  // Keep the free entries in a ring in the order they retire. The offers are the first four
  // places from a registered head, so taking entries needs no search of the entry flags.
  always_comb begin
    alloc_count = '0;
    for (int j = 0; j < ING_LANES; j++) begin
      alloc_count = alloc_count + 3'(i_alloc_valid[j]);
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      retire_tc[b] = '0;
      for (int i = 0; i < TC_ENTRIES; i++) begin
        retire_tc[b] = retire_tc[b] | (tc_t'(i) & {TC_W{retire_sel_r[b][i]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < TC_ENTRIES; i++) begin
        free_r[i] <= tc_t'(i);
      end
      free_head_r  <= '0;
      free_count_r <= FREE_W'(TC_ENTRIES);
    end else begin
      tc_t tail;
      logic [FREE_W-1:0] count;
      tail  = free_head_r + tc_t'(free_count_r);
      count = free_count_r - FREE_W'(alloc_count);
      for (int b = 0; b < 4; b++) begin
        if (retire_r[b]) begin
          free_r[tail] <= retire_tc[b];
          tail  = tail + 1'b1;
          count = count + 1'b1;
        end
      end
      free_head_r  <= free_head_r + tc_t'(alloc_count);
      free_count_r <= count;
    end
  end

  for (genvar n = 0; n < ING_LANES; n++) begin : g_offer
    assign o_free_tc[n] = free_r[free_head_r+tc_t'(n)];
  end

  assign o_free_count = free_count_r;

  // Find entries ready to leave: ended, every cell written, and first of their slot. An entry
  // chosen in the cycle before is still valid while it retires, so it is left out.
  always_comb begin
    for (int i = 0; i < TC_ENTRIES; i++) begin
      ready[i] = tc_r[i].valid && tc_r[i].ended && cells_complete(tc_r[i].mask, tc_r[i].total) &&
          (!tc_r[i].multi || head_r[i]) && !retiring[i];
    end
  end

  // Choose the oldest ready entry of each bank. A bank can take a new header every cycle, so a
  // fixed order by entry number would let a stream of short TLPs, which take the lowest free
  // entries, hold an older TLP back for good.
  always_comb begin
    for (int i = 0; i < TC_ENTRIES; i++) begin
      chosen[i] = ready[i] && ((ready & older_r[i]) == '0);
    end
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < TC_ENTRIES; i++) begin
        choice[b][i] = chosen[i] && tc_r[i].hid[1:0] == 2'(b);
      end
    end
  end

  // Retire the chosen entries a cycle later. The choice and the read of the leaving entries do
  // not fit in one cycle together.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_sel_r <= '0;
    end else begin
      retire_sel_r <= choice;
    end
  end

  always_comb begin
    retiring = '0;
    for (int b = 0; b < 4; b++) begin
      retire_r[b] = retire_sel_r[b] != '0;
      retiring = retiring | retire_sel_r[b];
    end
  end

  // Read the retiring entry of each bank through an AND-OR tree
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      leaving_entry[b] = '0;
      for (int i = 0; i < TC_ENTRIES; i++) begin
        leaving_entry[b] = leaving_entry[b] | (tc_r[i] & {$bits(entry_t) {retire_sel_r[b][i]}});
      end
    end
  end

  always_comb begin
    allocating = '0;
    for (int j = 0; j < ING_LANES; j++) begin
      if (i_alloc_valid[j]) begin
        allocating[i_alloc_tc[j]] = 1'b1;
      end
    end
  end

  // List the entries in use in each header bank
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < TC_ENTRIES; i++) begin
        bank_valid[b][i] = tc_r[i].valid && tc_r[i].hid[1:0] == 2'(b);
      end
    end
  end

  // Record the entries of the same bank that are older than each new entry. A new entry is
  // younger than every other, so its column is cleared in every row. The starts of one beat take
  // distinct header banks, so they need no order among themselves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else begin
      for (int i = 0; i < TC_ENTRIES; i++) begin
        older_r[i] <= older_r[i] & ~allocating;
        for (int j = 0; j < ING_LANES; j++) begin
          if (i_alloc_valid[j] && i_alloc_tc[j] == tc_t'(i)) begin
            older_r[i] <= bank_valid[i_alloc_hid[j][1:0]];
          end
        end
      end
    end
  end

  // Update each entry in its own register
  for (genvar i = 0; i < TC_ENTRIES; i++) begin : g_entry
    entry_t entry_r;

    assign tc_r[i] = entry_r;

    always_ff @(posedge i_clk) begin
      for (int j = 0; j < ING_LANES; j++) begin
        if (i_alloc_valid[j] && i_alloc_tc[j] == tc_t'(i)) begin
          entry_r.hid <= i_alloc_hid[j];
          entry_r.slot <= i_alloc_tlp[j].slot;
          entry_r.cls <= i_alloc_tlp[j].cls;
          entry_r.counted <= 1'b1;
          entry_r.released <= 1'b0;
          entry_r.bad <= 1'b0;
          entry_r.ended <= !i_alloc_tlp[j].multi;
          entry_r.multi <= i_alloc_tlp[j].multi;
          entry_r.hdr <= i_alloc_tlp[j].hdr;
          entry_r.digest <= '0;
          entry_r.pay <= i_alloc_tlp[j].pay;
          entry_r.dcr <= 6'(i_alloc_tlp[j].dcr);
          entry_r.ncells <= i_alloc_tlp[j].ncells;
          entry_r.bank <= i_alloc_bank[j];
          entry_r.total <= i_alloc_tlp[j].cells_total;
          entry_r.mask <= '0;
        end
      end
      for (int j = 0; j < ING_LANES; j++) begin
        if (i_end_valid[j] && i_end_tc[j] == tc_t'(i)) begin
          entry_r.ended <= 1'b1;
          entry_r.bad <= i_end_null[j] || i_end_bad[j];
          entry_r.counted <= !i_end_null[j];
          entry_r.total <= i_end_cells[j];
        end
        if (i_dig_valid[j] && i_dig_tc[j] == tc_t'(i)) begin
          entry_r.digest <= i_dig[j];
        end
      end
      if (rel_hit_r[i] && entry_r.valid) begin
        entry_r.released <= 1'b1;
      end
      for (int b = 0; b < 4; b++) begin
        if (i_done[b].valid && i_done[b].tc == tc_t'(i)) begin
          entry_r.mask[i_done[b].idx]  <= 1'b1;
          entry_r.cells[i_done[b].idx] <= i_done[b].number;
        end
      end
      if (!i_rst_n) begin
        entry_r.valid <= 1'b0;
      end else begin
        if (retiring[i]) begin
          entry_r.valid <= 1'b0;
        end
        if (allocating[i]) begin
          entry_r.valid <= 1'b1;
        end
      end
    end
  end

  // Write the header entry and its release record
  for (genvar b = 0; b < 4; b++) begin : g_bank
    // The record is read field by field
    /* verilator lint_off UNUSEDSIGNAL */
    entry_t leaving;
    /* verilator lint_on UNUSEDSIGNAL */
    assign leaving = leaving_entry[b];
    assign wr_row[b] = ROW_W'(leaving.hid >> 2);
    assign hdr_wr_data[b] = '{
            hdr: leaving.hdr,
            digest: leaving.digest,
            pay_dw: leaving.pay,
            cells: leaving.cells
        };
    assign rel_wr_data[b] = '{
            slot: leaving.slot,
            cls: leaving.cls,
            counted: leaving.counted,
            dcr: leaving.dcr,
            ncells: leaving.total,
            cells: leaving.cells
        };

    kus_ram_1r1w #(
        .DEPTH(BANK_HDRS),
        .WIDTH($bits(hdr_entry_t))
    ) u_hdr_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (retire_r[b]),
        .i_wr_addr(wr_row[b]),
        .i_wr_data(hdr_wr_data[b]),
        .i_rd_en  (hdr_rd_en_r && hdr_rd_hid_r[1:0] == 2'(b)),
        .i_rd_addr(ROW_W'(hdr_rd_hid_r >> 2)),
        .o_rd_data(hdr_rd_data[b])
    );

    kus_ram_1r1w #(
        .DEPTH(BANK_HDRS),
        .WIDTH($bits(ing_rel_t))
    ) u_rel_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (retire_r[b]),
        .i_wr_addr(wr_row[b]),
        .i_wr_data(rel_wr_data[b]),
        .i_rd_en  (rel_rd_en_r && rel_rd_hid_r[1:0] == 2'(b)),
        .i_rd_addr(ROW_W'(rel_rd_hid_r >> 2)),
        .o_rd_data(rel_rd_data[b])
    );
  end

  // Read a header entry, from the tracker while its TLP is still there
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_rd_en_r  <= 1'b0;
      rel_rd_en_r  <= 1'b0;
      rel_cmp_en_r <= 1'b0;
      bypass_hit_r <= 1'b0;
    end else begin
      hdr_rd_en_r  <= i_hdr_rd_en;
      rel_rd_en_r  <= rel_valid;
      rel_cmp_en_r <= rel_valid;
      bypass_hit_r <= 1'b0;
      for (int i = 0; i < TC_ENTRIES; i++) begin
        if (hdr_rd_en_r && tc_r[i].valid && tc_r[i].hid == hdr_rd_hid_r) begin
          bypass_hit_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hdr_rd_hid_r  <= i_hdr_rd_hid;
    rel_rd_hid_r  <= rel_hid;
    // Keep a copy of the release for the tracker compare, apart from the one that drives the RAM
    // address pins, whose load slows the compare
    rel_cmp_hid_r <= rel_hid;
    hdr_bank_r2   <= hdr_rd_hid_r[1:0];
    rel_bank_r2   <= rel_rd_hid_r[1:0];
    for (int i = 0; i < TC_ENTRIES; i++) begin
      if (tc_r[i].valid && tc_r[i].hid == hdr_rd_hid_r) begin
        bypass_r <= '{
            hdr: tc_r[i].hdr,
            digest: tc_r[i].digest,
            pay_dw: tc_r[i].pay,
            cells: tc_r[i].cells
        };
      end
    end
  end

  assign o_hdr_rd_data = bypass_hit_r ? bypass_r : hdr_rd_data[hdr_bank_r2];
  assign o_rel_data = rel_rd_data[rel_bank_r2];

  // Take releases from the queues first, and held releases in cycles without one
  assign held_pop = (held_count_r != '0) && !i_rel_rd_en;
  assign rel_valid = i_rel_rd_en || (held_count_r != '0);
  assign rel_hid = i_rel_rd_en ? i_rel_rd_hid : held_r[held_head_r];

  assign o_rel_valid = rel_valid;
  assign o_rel_hid = rel_hid;

  // Hold the release of a TLP still in the tracker
  // The queues can drop a TLP at its routing decision while the rest of it still arrives, for
  // example toward a port in flush mode. Its record is written only when it retires, so the release
  // is cancelled, flagged in the entry and issued again from the held list after the retirement.
  // The compare is registered and acts a cycle later, so it also covers an entry that retires in
  // the cycle of the compare or in the cycle after.
  always_comb begin
    for (int i = 0; i < TC_ENTRIES; i++) begin
      rel_hit[i] = rel_cmp_en_r && tc_r[i].valid && tc_r[i].hid == rel_cmp_hid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_hit_r <= '0;
      rel_rd_en_r2 <= 1'b0;
      retire_sel_prev_r <= '0;
    end else begin
      rel_hit_r <= rel_hit;
      rel_rd_en_r2 <= rel_rd_en_r;
      retire_sel_prev_r <= retire_sel_r;
    end
  end

  assign o_rel_cancel = rel_hit_r != '0;

  // Catch an entry that retired in the cycle of the compare, whose retirement is being queued now
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      late_release[b] = (rel_hit_r & retire_sel_prev_r[b]) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_go_r <= 1'b0;
    end else begin
      rel_go_r <= rel_rd_en_r2 && !o_rel_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_rd_hid_r2 <= rel_rd_hid_r;
    rel_go_hid_r  <= rel_rd_hid_r2;
  end

  // Show the oldest TLP of each slot that spans beats. Only the flagged head of a slot's list
  // can be chosen among its TLPs that span beats, so its choice pops the list. The list moves
  // on the choice rather than the retirement to keep one such TLP per cycle.
  always_comb begin
    show_pop = '0;
    for (int i = 0; i < TC_ENTRIES; i++) begin
      if (chosen[i] && head_r[i]) begin
        show_pop[tc_r[i].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      show_count_r <= '0;
      end_r <= '0;
      end_bad_r <= '0;
    end else begin
      for (int s = 0; s < STACK_SLOTS; s++) begin
        logic [SHOW_W-1:0] count;
        count = show_count_r[s] - SHOW_W'(show_pop[s]);
        for (int j = 0; j < ING_LANES; j++) begin
          if (i_alloc_valid[j] && i_alloc_tlp[j].multi && i_alloc_tlp[j].slot == slot_t'(s)) begin
            count = count + 1'b1;
          end
        end
        show_count_r[s] <= count;
        end_r[s] <= show_pop[s];
        end_bad_r[s] <= show_pop[s] && tc_r[show_r[s][0]].bad;
      end
    end
  end

  // Flag the head of each list in its entry, so that the retire choice reads no list. The
  // second entry moves up when the head leaves, and a new entry leads an emptied list.
  always_comb begin
    head_set = '0;
    for (int s = 0; s < STACK_SLOTS; s++) begin
      if (show_pop[s] && show_count_r[s] > SHOW_W'(1)) begin
        head_set[show_r[s][1]] = 1'b1;
      end
      if (show_count_r[s] == SHOW_W'(show_pop[s])) begin
        for (int j = 0; j < ING_LANES; j++) begin
          if (i_alloc_valid[j] && i_alloc_tlp[j].multi && i_alloc_tlp[j].slot == slot_t'(s)) begin
            head_set[i_alloc_tc[j]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
    end else begin
      head_r <= (head_r & ~chosen) | head_set;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STACK_SLOTS; s++) begin
      logic [SHOW_W-1:0] tail;
      if (show_pop[s]) begin
        for (int i = 0; i < SHOW_DEPTH - 1; i++) begin
          show_r[s][i] <= show_r[s][i+1];
        end
      end
      tail = show_count_r[s] - SHOW_W'(show_pop[s]);
      for (int j = 0; j < ING_LANES; j++) begin
        if (i_alloc_valid[j] && i_alloc_tlp[j].multi && i_alloc_tlp[j].slot == slot_t'(s)) begin
          if (tail < SHOW_W'(SHOW_DEPTH)) begin
            show_r[s][tail[$clog2(SHOW_DEPTH)-1:0]] <= i_alloc_tc[j];
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < STACK_SLOTS; s++) begin
      // The record is read field by field
      /* verilator lint_off UNUSEDSIGNAL */
      entry_t shown;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [4:0] cells;
      logic stop;
      shown = tc_r[show_r[s][0]];
      o_rx_busy[s] = (show_count_r[s] != '0);
      o_rx_hid[s] = shown.hid;
      o_rx_cellmap[s] = shown.cells;
      cells = '0;
      stop = 1'b0;
      for (int i = 0; i < MAX_TLP_CELLS; i++) begin
        if (!shown.mask[i]) begin
          stop = 1'b1;
        end
        if (!stop) begin
          cells = cells + 5'd1;
        end
      end
      o_rx_cells[s] = cells;
    end
  end

  assign o_rx_end = end_r;
  assign o_rx_end_bad = end_bad_r;

  // Register the retirees of each bank, so that the bad list and the unclaimed cells are packed
  // a cycle after the retirement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= '0;
    end else begin
      retired_r <= retire_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 4; b++) begin
      logic released;
      released = leaving_entry[b].released || ((rel_hit_r & retire_sel_r[b]) != '0);
      retired_released_r[b] <= released;
      retired_bad_r[b] <= leaving_entry[b].bad && !released;
      retired_hid_r[b] <= leaving_entry[b].hid;
      for (int a = 0; a < 4; a++) begin
        retired_unused_r[b][a] <=
            3'(cells_in_bank(leaving_entry[b].ncells, leaving_entry[b].bank, 2'(a))) -
            3'(cells_in_bank(leaving_entry[b].total, leaving_entry[b].bank, 2'(a)));
      end
    end
  end

  // Queue bad TLPs that already went to the route queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_count_r <= '0;
      bad_valid_r <= 1'b0;
    end else begin
      logic [BAD_W-1:0] count;
      count = bad_count_r - BAD_W'(bad_count_r != '0);
      for (int b = 0; b < 4; b++) begin
        if (retired_r[b] && retired_bad_r[b] && !late_release[b]) begin
          count = count + 1'b1;
        end
      end
      bad_count_r <= count;
      bad_valid_r <= (bad_count_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    logic [BAD_W-1:0] tail;
    bad_hid_r <= bad_r[0];
    if (bad_count_r != '0) begin
      for (int i = 0; i < BAD_DEPTH - 1; i++) begin
        bad_r[i] <= bad_r[i+1];
      end
    end
    tail = bad_count_r - BAD_W'(bad_count_r != '0);
    for (int b = 0; b < 4; b++) begin
      if (retired_r[b] && retired_bad_r[b] && !late_release[b]) begin
        if (tail < BAD_W'(BAD_DEPTH)) begin
          bad_r[tail[$clog2(BAD_DEPTH)-1:0]] <= retired_hid_r[b];
        end
        tail = tail + 1'b1;
      end
    end
  end

  assign o_bad_valid = bad_valid_r;
  assign o_bad_hid   = bad_hid_r;

  // Queue the held releases of retired TLPs in a ring, so that a release from the queues moves
  // only the head and never the stored entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_head_r  <= '0;
      held_tail_r  <= '0;
      held_count_r <= '0;
    end else begin
      logic [HELD_W-1:0] count;
      logic [$clog2(HELD_DEPTH)-1:0] tail;
      count = held_count_r - HELD_W'(held_pop);
      tail  = held_tail_r;
      for (int b = 0; b < 4; b++) begin
        if (retired_r[b] && (retired_released_r[b] || late_release[b])) begin
          count = count + 1'b1;
          tail  = tail + 1'b1;
        end
      end
      held_head_r  <= held_head_r + $clog2(HELD_DEPTH)'(held_pop);
      held_tail_r  <= tail;
      held_count_r <= count;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [$clog2(HELD_DEPTH)-1:0] tail;
    tail = held_tail_r;
    for (int b = 0; b < 4; b++) begin
      if (retired_r[b] && (retired_released_r[b] || late_release[b])) begin
        held_r[tail] <= retired_hid_r[b];
        tail = tail + 1'b1;
      end
    end
  end

  // Give back cells claimed for payload that never arrived
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unreserve_r <= '0;
    end else begin
      for (int a = 0; a < 4; a++) begin
        logic [6:0] sum;
        sum = '0;
        for (int b = 0; b < 4; b++) begin
          if (retired_r[b]) begin
            sum = sum + 7'(retired_unused_r[b][a]);
          end
        end
        unreserve_r[a] <= sum;
      end
    end
  end

  assign o_unreserve = unreserve_r;

  always_comb begin
    o_empty = (held_count_r == '0);
    for (int i = 0; i < TC_ENTRIES; i++) begin
      o_empty = o_empty && !tc_r[i].valid;
    end
  end

  // Assertions
  logic [FREE_W-1:0] idle_entries;
  logic [ING_LANES-1:0][2:0] alloc_rank;

  always_comb begin
    idle_entries = '0;
    for (int i = 0; i < TC_ENTRIES; i++) begin
      idle_entries = idle_entries + FREE_W'(!tc_r[i].valid);
    end
    for (int j = 0; j < ING_LANES; j++) begin
      alloc_rank[j] = '0;
      for (int k = 0; k < j; k++) begin
        alloc_rank[j] = alloc_rank[j] + 3'(i_alloc_valid[k]);
      end
    end
  end

  for (genvar n = 0; n < ING_LANES; n++) begin : g_offer_checks
    a_offer_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        FREE_W'(n) < free_count_r |-> !tc_r[o_free_tc[n]].valid);
  end

  a_free_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r == idle_entries);

  a_alloc_within_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) FREE_W'(alloc_count) <= free_count_r);

  for (genvar j = 0; j < ING_LANES; j++) begin : g_take_checks
    a_alloc_takes_offer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[j] |-> i_alloc_tc[j] == o_free_tc[alloc_rank[j][1:0]]);
  end

  a_bad_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_count_r <= BAD_W'(BAD_DEPTH));

  a_held_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_count_r <= HELD_W'(HELD_DEPTH));

  a_release_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rel_hit));

  for (genvar s = 0; s < STACK_SLOTS; s++) begin : g_slot_checks
    a_show_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        show_count_r[s] <= SHOW_W'(SHOW_DEPTH));

    a_head_flagged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        show_count_r[s] != '0 |-> head_r[show_r[s][0]]);
  end

  for (genvar i = 0; i < TC_ENTRIES; i++) begin : g_entry_checks
    a_head_is_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_r[i] |-> tc_r[i].valid && tc_r[i].multi
        && show_count_r[tc_r[i].slot] != '0 && show_r[tc_r[i].slot][0] == tc_t'(i));
  end

  for (genvar b = 0; b < 4; b++) begin : g_retire_checks
    a_retire_one_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(choice[b]));
  end

  for (genvar i = 0; i < TC_ENTRIES; i++) begin : g_retiring_checks
    a_retiring_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) retiring[i] |-> tc_r[i].valid);

    a_retiring_not_chosen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) retiring[i] |-> !chosen[i]);

    a_release_after_retire :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rel_go_r |-> !(tc_r[i].valid && tc_r[i].hid == rel_go_hid_r));

    a_released_entry_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tc_r[i].valid && tc_r[i].released |-> !rel_hit[i]);
  end

  for (genvar i = 0; i < TC_ENTRIES; i++) begin : g_age_checks
    for (genvar k = 0; k < TC_ENTRIES; k++) begin : g_pair
      if (k != i) begin : g_other
        a_age_ordered :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            tc_r[i].valid && tc_r[k].valid && tc_r[i].hid[1:0] == tc_r[k].hid[1:0]
            |-> older_r[i][k] != older_r[k][i]);
      end
    end
  end

  for (genvar j = 0; j < ING_LANES; j++) begin : g_alloc_checks
    for (genvar n = j + 1; n < ING_LANES; n++) begin : g_later
      a_alloc_banks_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_alloc_valid[j] && i_alloc_valid[n] |-> i_alloc_hid[j][1:0] != i_alloc_hid[n][1:0]);
    end
  end

  for (genvar j = 0; j < ING_LANES; j++) begin : g_lane_checks
    a_alloc_free_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[j] |-> !tc_r[i_alloc_tc[j]].valid);

    a_end_live_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_end_valid[j] |-> tc_r[i_end_tc[j]].valid && !tc_r[i_end_tc[j]].ended);

    a_digest_live_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dig_valid[j] |-> tc_r[i_dig_tc[j]].valid || allocating[i_dig_tc[j]]);
  end

  for (genvar b = 0; b < 4; b++) begin : g_done_checks
    a_done_live_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_done[b].valid |-> tc_r[i_done[b].tc].valid && !tc_r[i_done[b].tc].mask[i_done[b].idx]);
  end

endmodule
