// Ingress tracker release proof harness

module fv_ing_track
  import kus_pkg::*;
  import kus_ing_pkg::*;
#(
    parameter int HIDS  = 8,
    parameter int CELLS = 2
) (
    input logic            i_clk,
    // TLP starts on lane 0
    input logic            i_alloc,
    input logic [2:0]      i_alloc_hid,
    input logic            i_alloc_multi,
    input logic [1:0]      i_alloc_cells,
    input logic [1:0]      i_alloc_bank,
    input logic [1:0]      i_alloc_slot,
    // cells written, one per bank
    input logic [3:0]      i_done,
    input tc_t  [3:0]      i_done_tc,
    input logic [3:0]      i_done_idx,
    input logic [3:0][5:0] i_done_number,
    // ends of TLPs that span beats
    input logic            i_end,
    input tc_t             i_end_tc,
    input logic            i_end_null,
    // releases from the queues
    input logic            i_rel,
    input logic [2:0]      i_rel_hid
);

  localparam int HID_W = $clog2(HIDS);

  logic started_r = 1'b0;
  logic rst_n_r = 1'b0;

  // Tracker ports
  logic [ING_LANES-1:0] alloc_valid;
  tc_t [ING_LANES-1:0] alloc_tc;
  hid_t [ING_LANES-1:0] alloc_hid;
  ing_tlp_t [ING_LANES-1:0] alloc_tlp;
  logic [ING_LANES-1:0][1:0] alloc_bank;
  tc_t [ING_LANES-1:0] free_tc;
  logic [$clog2(TC_ENTRIES+1)-1:0] free_count;
  ing_cell_done_t [3:0] done;
  logic [ING_LANES-1:0] end_valid;
  tc_t [ING_LANES-1:0] end_tc;
  logic [ING_LANES-1:0] end_null;
  cell_cnt_t [ING_LANES-1:0] end_cells;
  logic rel_rd_en;
  hid_t rel_rd_hid;
  logic rel_valid;
  hid_t rel_hid;
  logic rel_cancel;
  ing_rel_t rel_data;

  // Shadow of each tracker entry and header entry
  logic [TC_ENTRIES-1:0] live_r;
  logic [TC_ENTRIES-1:0] multi_r;
  logic [TC_ENTRIES-1:0] ended_r;
  logic [TC_ENTRIES-1:0][HID_W-1:0] hid_of_r;
  logic [TC_ENTRIES-1:0][1:0] total_r;
  logic [TC_ENTRIES-1:0][1:0] bank_of_r;
  logic [TC_ENTRIES-1:0][CELLS-1:0] mask_r;
  logic [HIDS-1:0] owned_r;
  logic [HIDS-1:0] asked_r;
  logic [HIDS-1:0] complete_r;
  logic [HIDS-1:0][1:0] rec_total_r;
  logic [HIDS-1:0][CELLS-1:0][5:0] rec_cell_r;

  // Release stages, as kus_ing runs them
  logic go1_r;
  logic [HID_W-1:0] go1_hid_r;
  logic go2_r;
  logic [HID_W-1:0] go2_hid_r;

  // Hold reset for two cycles
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r   <= started_r;
  end

  // Make the stimulus legal
  logic alloc_ok;
  logic [3:0] done_ok;
  logic end_ok;
  logic rel_ok;

  always_comb begin
    alloc_ok = rst_n_r && i_alloc && (int'(i_alloc_hid) < HIDS) && !owned_r[i_alloc_hid] &&
        (int'(i_alloc_cells) <= CELLS);
    for (int b = 0; b < 4; b++) begin
      tc_t t;
      t = i_done_tc[b];
      done_ok[b] = rst_n_r && i_done[b] && live_r[t] && (2'(i_done_idx[b]) < total_r[t]) &&
          (int'(i_done_idx[b]) < CELLS) && !mask_r[t][i_done_idx[b]] &&
          (bank_of_r[t] + 2'(i_done_idx[b]) == 2'(b));
    end
    end_ok = rst_n_r && i_end && live_r[i_end_tc] && multi_r[i_end_tc] && !ended_r[i_end_tc];
    rel_ok = rst_n_r && i_rel && (int'(i_rel_hid) < HIDS) && owned_r[i_rel_hid] &&
        !asked_r[i_rel_hid];
  end

  always_comb begin
    alloc_valid = '0;
    alloc_tc = free_tc;
    alloc_hid = '0;
    alloc_tlp = '0;
    alloc_bank = '0;
    alloc_valid[0] = alloc_ok;
    alloc_hid[0] = hid_t'(i_alloc_hid);
    alloc_bank[0] = i_alloc_bank;
    alloc_tlp[0].valid = alloc_ok;
    alloc_tlp[0].slot = slot_t'(i_alloc_slot);
    alloc_tlp[0].multi = i_alloc_multi;
    alloc_tlp[0].ncells = cell_cnt_t'(i_alloc_cells);
    alloc_tlp[0].cells_total = cell_cnt_t'(i_alloc_cells);
    alloc_tlp[0].cand = 1'b1;
    for (int b = 0; b < 4; b++) begin
      done[b] = '{
          valid: done_ok[b],
          tc: i_done_tc[b],
          idx: cell_idx_t'(i_done_idx[b]),
          number: cell_t'(i_done_number[b])
      };
    end
    end_valid = '0;
    end_tc = '0;
    end_null = '0;
    end_cells = '0;
    end_valid[0] = end_ok;
    end_tc[0] = i_end_tc;
    end_null[0] = i_end_null;
    end_cells[0] = cell_cnt_t'(total_r[i_end_tc]);
    rel_rd_en = rel_ok;
    rel_rd_hid = hid_t'(i_rel_hid);
  end

  kus_ing_track #(
      .HDR_ENTRIES(HIDS)
  ) u_track (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_alloc_valid(alloc_valid),
      .i_alloc_tc   (alloc_tc),
      .i_alloc_hid  (alloc_hid),
      .i_alloc_tlp  (alloc_tlp),
      .i_alloc_bank (alloc_bank),
      .o_free_tc    (free_tc),
      .o_free_count (free_count),
      .i_done       (done),
      .i_end_valid  (end_valid),
      .i_end_tc     (end_tc),
      .i_end_null   (end_null),
      .i_end_bad    ('0),
      .i_end_cells  (end_cells),
      .i_dig_valid  ('0),
      .i_dig_tc     ('0),
      .i_dig        ('0),
      .o_unreserve  (),
      .o_rx_busy    (),
      .o_rx_hid     (),
      .o_rx_cells   (),
      .o_rx_cellmap (),
      .o_rx_end     (),
      .o_rx_end_bad (),
      .o_bad_valid  (),
      .o_bad_hid    (),
      .i_hdr_rd_en  (1'b0),
      .i_hdr_rd_hid ('0),
      .o_hdr_rd_data(),
      .i_rel_rd_en  (rel_rd_en),
      .i_rel_rd_hid (rel_rd_hid),
      .o_rel_valid  (rel_valid),
      .o_rel_hid    (rel_hid),
      .o_rel_cancel (rel_cancel),
      .o_rel_data   (rel_data),
      .o_empty      ()
  );

  // Follow the release pipeline: issued, record out two cycles later unless cancelled then
  logic go;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      go1_r <= 1'b0;
      go2_r <= 1'b0;
    end else begin
      go1_r <= rel_valid;
      go2_r <= go1_r;
    end
    go1_hid_r <= HID_W'(rel_hid);
    go2_hid_r <= go1_hid_r;
  end

  assign go = go2_r && !rel_cancel;

  // Update the shadow
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      live_r <= '0;
      owned_r <= '0;
      asked_r <= '0;
      complete_r <= '0;
    end else begin
      for (int t = 0; t < TC_ENTRIES; t++) begin
        logic full;
        full = 1'b1;
        for (int k = 0; k < CELLS; k++) begin
          if ((2'(k) < total_r[t]) && !mask_r[t][k]) full = 1'b0;
        end
        if (live_r[t] && ended_r[t] && full) begin
          complete_r[hid_of_r[t]] <= 1'b1;
          live_r[t] <= 1'b0;
        end
      end
      if (alloc_ok) begin
        live_r[free_tc[0]] <= 1'b1;
        multi_r[free_tc[0]] <= i_alloc_multi;
        ended_r[free_tc[0]] <= !i_alloc_multi;
        hid_of_r[free_tc[0]] <= i_alloc_hid[HID_W-1:0];
        total_r[free_tc[0]] <= i_alloc_cells;
        bank_of_r[free_tc[0]] <= i_alloc_bank;
        mask_r[free_tc[0]] <= '0;
        owned_r[i_alloc_hid] <= 1'b1;
        complete_r[i_alloc_hid] <= 1'b0;
        rec_total_r[i_alloc_hid] <= i_alloc_cells;
      end
      for (int b = 0; b < 4; b++) begin
        if (done_ok[b]) begin
          mask_r[i_done_tc[b]][i_done_idx[b]] <= 1'b1;
          rec_cell_r[hid_of_r[i_done_tc[b]]][i_done_idx[b]] <= i_done_number[b];
        end
      end
      if (end_ok) begin
        ended_r[i_end_tc] <= 1'b1;
      end
      if (rel_ok) begin
        asked_r[i_rel_hid] <= 1'b1;
      end
      if (go) begin
        owned_r[go2_hid_r] <= 1'b0;
        asked_r[go2_hid_r] <= 1'b0;
      end
    end
  end

  // Compare the cell map of the record with the cells the TLP wrote
  logic record_cells_match;

  always_comb begin
    record_cells_match = 1'b1;
    for (int k = 0; k < CELLS; k++) begin
      if ((2'(k) < rec_total_r[go2_hid_r]) &&
          (rel_data.cells[k] != cell_t'(rec_cell_r[go2_hid_r][k]))) begin
        record_cells_match = 1'b0;
      end
    end
  end

  // A release goes ahead only once it was asked for, after its TLP has fully arrived, and with
  // the record that this TLP wrote
  always_ff @(posedge i_clk) begin
    if (rst_n_r && go) begin
      a_release_asked : assert (asked_r[go2_hid_r] && owned_r[go2_hid_r]);
      a_release_after_retire : assert (complete_r[go2_hid_r]);
      a_release_record_total : assert (rel_data.ncells == cell_cnt_t'(rec_total_r[go2_hid_r]));
      a_release_record_cells : assert (record_cells_match);
    end
  end

endmodule
