// Posted ordering per path

module kus_voq_order
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_PATHS = 40,
    parameter int CNT_W = 11,
    parameter int IDO_ENTRIES = 2,
    localparam int PATH_W = $clog2(NUM_PATHS)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // posted entry appended, its path one-hot and its ID, and the lookup of that ID on every path
    input  logic                                 i_track,
    input  logic     [NUM_PATHS-1:0]             i_track_sel,
    input  logic     [         15:0]             i_track_id,
    output voq_seq_t [NUM_PATHS-1:0]             o_path_seq,
    output logic     [NUM_PATHS-1:0]             o_untracked,
    // posted entries leaving, from the crossbar end and from the walk or unlink
    input  logic     [          1:0]             i_rel_valid,
    input  logic     [          1:0][PATH_W-1:0] i_rel_path,
    input  logic     [          1:0][      15:0] i_rel_id,
    input  logic     [          1:0]             i_rel_untracked,
    // oldest posted entry still queued or in transfer
    input  logic     [NUM_PATHS-1:0]             i_oldest_valid,
    input  logic     [NUM_PATHS-1:0]             i_oldest_known,
    input  voq_seq_t [NUM_PATHS-1:0]             i_oldest_seq,
    // non-posted and completion heads
    input  voq_seq_t [NUM_PATHS-1:0]             i_np_stamp,
    input  logic     [NUM_PATHS-1:0]             i_np_ido,
    input  logic     [NUM_PATHS-1:0][      15:0] i_np_id,
    input  voq_seq_t [NUM_PATHS-1:0]             i_cpl_stamp,
    input  logic     [NUM_PATHS-1:0]             i_cpl_ro,
    input  logic     [NUM_PATHS-1:0]             i_cpl_ido,
    input  logic     [NUM_PATHS-1:0][      15:0] i_cpl_id,
    output logic     [NUM_PATHS-1:0]             o_np_ok,
    output logic     [NUM_PATHS-1:0]             o_cpl_ok,
    // the second entries of the non-posted and completion queues
    input  voq_seq_t [NUM_PATHS-1:0]             i_np2_stamp,
    input  logic     [NUM_PATHS-1:0]             i_np2_ido,
    input  logic     [NUM_PATHS-1:0][      15:0] i_np2_id,
    input  voq_seq_t [NUM_PATHS-1:0]             i_cpl2_stamp,
    input  logic     [NUM_PATHS-1:0]             i_cpl2_ro,
    input  logic     [NUM_PATHS-1:0]             i_cpl2_ido,
    input  logic     [NUM_PATHS-1:0][      15:0] i_cpl2_id,
    output logic     [NUM_PATHS-1:0]             o_np2_ok,
    output logic     [NUM_PATHS-1:0]             o_cpl2_ok
);

  voq_seq_t                                             seq_r       [NUM_PATHS];
  logic     [NUM_PATHS-1:0][IDO_ENTRIES-1:0]            ido_valid_r;
  logic     [NUM_PATHS-1:0][IDO_ENTRIES-1:0][     15:0] ido_id_r;
  logic     [NUM_PATHS-1:0][IDO_ENTRIES-1:0][CNT_W-1:0] ido_cnt_r;
  logic     [NUM_PATHS-1:0][      CNT_W-1:0]            ovf_cnt_r;

  logic     [NUM_PATHS-1:0][IDO_ENTRIES-1:0]            app_match;
  logic     [NUM_PATHS-1:0][IDO_ENTRIES-1:0]            app_alloc;
  logic     [NUM_PATHS-1:0]                             app_hit;
  logic     [NUM_PATHS-1:0]                             app_full;

  // Look up the appended ID on every path at once, from the registered ID. The late append only
  // picks the path's result and the step of each count.
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      app_alloc[p] = '0;
      for (int e = 0; e < IDO_ENTRIES; e++) begin
        app_match[p][e] = ido_valid_r[p][e] && (ido_id_r[p][e] == i_track_id);
      end
      for (int e = IDO_ENTRIES - 1; e >= 0; e--) begin
        if (!ido_valid_r[p][e]) begin
          app_alloc[p]    = '0;
          app_alloc[p][e] = 1'b1;
        end
      end
      app_hit[p]    = |app_match[p];
      app_full[p]   = &ido_valid_r[p];
      o_untracked[p] = !app_hit[p] && app_full[p];
      o_path_seq[p] = seq_r[p];
    end
  end

  // Step a count by one increment and up to two decrements. The steps and their zero checks are
  // formed from the register, and the late strobes only pick a result.
  typedef struct packed {
    logic [CNT_W-1:0] less2;
    logic [CNT_W-1:0] less;
    logic [CNT_W-1:0] same;
    logic [CNT_W-1:0] more;
    logic             some_less2;
    logic             some_less;
    logic             some_same;
    logic             some_more;
  } steps_t;

  function automatic steps_t steps_of(logic [CNT_W-1:0] count);
    steps_t steps;
    steps.less2      = CNT_W'(voq_decrement(voq_decrement(voq_step_t'(count))));
    steps.less       = CNT_W'(voq_decrement(voq_step_t'(count)));
    steps.same       = count;
    steps.more       = CNT_W'(voq_increment(voq_step_t'(count)));
    steps.some_less2 = (count != CNT_W'(2));
    steps.some_less  = (count != CNT_W'(1));
    steps.some_same  = (count != '0);
    steps.some_more  = (count != '1);
    return steps;
  endfunction

  function automatic logic [CNT_W:0] count_step(steps_t steps, logic inc, logic dec_a, logic dec_b);
    logic [CNT_W:0] same;
    logic [CNT_W:0] up;
    case ({
      dec_a, dec_b
    })
      2'b10, 2'b01: begin
        same = {steps.some_less, steps.less};
        up   = {steps.some_same, steps.same};
      end
      2'b11: begin
        same = {steps.some_less2, steps.less2};
        up   = {steps.some_less, steps.less};
      end
      default: begin
        same = {steps.some_same, steps.same};
        up   = {steps.some_more, steps.more};
      end
    endcase
    return inc ? up : same;
  endfunction

  steps_t ovf_steps[NUM_PATHS];
  steps_t ido_steps[NUM_PATHS] [IDO_ENTRIES];

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      ovf_steps[p] = steps_of(ovf_cnt_r[p]);
      for (int e = 0; e < IDO_ENTRIES; e++) begin
        ido_steps[p][e] = steps_of(ido_cnt_r[p][e]);
      end
    end
  end

  // Update the sequence numbers, the ID table and the overflow counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        seq_r[p] <= '0;
      end
      ido_valid_r <= '0;
      ido_id_r    <= '0;
      ido_cnt_r   <= '0;
      ovf_cnt_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        logic             app_here;
        logic [CNT_W-1:0] ovf;
        app_here = i_track && i_track_sel[p];
        if (app_here) begin
          seq_r[p] <= seq_r[p] + 1'b1;
        end

        // Count posted entries that found no table entry
        ovf = CNT_W'(count_step(
          ovf_steps[p],
          app_here && o_untracked[p],
          i_rel_valid[0] && i_rel_untracked[0] && (i_rel_path[0] == PATH_W'(p)),
          i_rel_valid[1] && i_rel_untracked[1] && (i_rel_path[1] == PATH_W'(p))
        ));
        ovf_cnt_r[p] <= ovf;

        // Count tracked entries per ID
        for (int e = 0; e < IDO_ENTRIES; e++) begin
          logic [CNT_W:0] step;
          logic           inc;
          logic [    1:0] dec;
          inc = app_here && (app_match[p][e] || (!app_hit[p] && app_alloc[p][e]));
          if (inc && !app_hit[p]) begin
            ido_id_r[p][e] <= i_track_id;
          end
          for (int r = 0; r < 2; r++) begin
            dec[r] = i_rel_valid[r] && !i_rel_untracked[r] && (i_rel_path[r] == PATH_W'(p)) &&
                ido_valid_r[p][e] && (ido_id_r[p][e] == i_rel_id[r]);
          end
          step = count_step(ido_steps[p][e], inc, dec[0], dec[1]);
          ido_cnt_r[p][e]   <= step[CNT_W-1:0];
          ido_valid_r[p][e] <= step[CNT_W];
        end
      end
    end
  end

  // Tell whether an entry stamped with stamp may pass the posted entries queued before it
  function automatic logic may_leave(int p, voq_seq_t stamp, logic ro, logic ido, logic [15:0] id);
    logic     behind;
    logic     match;
    voq_seq_t gap;
    gap    = i_oldest_seq[p] - stamp;
    behind = i_oldest_valid[p] && (!i_oldest_known[p] || gap[VOQ_SEQ_W-1]);
    match  = (ovf_cnt_r[p] != '0);
    for (int e = 0; e < IDO_ENTRIES; e++) begin
      match = match || (ido_valid_r[p][e] && (ido_id_r[p][e] == id));
    end
    return !behind || ro || (ido && !match);
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      o_np2_ok[p]  = may_leave(p, i_np2_stamp[p], 1'b0, i_np2_ido[p], i_np2_id[p]);
      o_cpl2_ok[p] = may_leave(p, i_cpl2_stamp[p], i_cpl2_ro[p], i_cpl2_ido[p], i_cpl2_id[p]);
    end
  end

  // Decide which heads may pass the posted entries before them
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic     np_before;
      logic     cpl_before;
      logic     np_match;
      logic     cpl_match;
      voq_seq_t np_gap;
      voq_seq_t cpl_gap;
      np_gap     = i_oldest_seq[p] - i_np_stamp[p];
      cpl_gap    = i_oldest_seq[p] - i_cpl_stamp[p];
      np_before  = i_oldest_valid[p] && (!i_oldest_known[p] || np_gap[VOQ_SEQ_W-1]);
      cpl_before = i_oldest_valid[p] && (!i_oldest_known[p] || cpl_gap[VOQ_SEQ_W-1]);
      np_match   = (ovf_cnt_r[p] != '0);
      cpl_match  = (ovf_cnt_r[p] != '0);
      for (int e = 0; e < IDO_ENTRIES; e++) begin
        np_match  = np_match || (ido_valid_r[p][e] && (ido_id_r[p][e] == i_np_id[p]));
        cpl_match = cpl_match || (ido_valid_r[p][e] && (ido_id_r[p][e] == i_cpl_id[p]));
      end
      o_np_ok[p]  = !np_before || (i_np_ido[p] && !np_match);
      o_cpl_ok[p] = !cpl_before || i_cpl_ro[p] || (i_cpl_ido[p] && !cpl_match);
    end
  end

  // Assertions
  a_track_sel_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_track |-> $onehot(i_track_sel));

  logic [1:0] rel_found;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      rel_found[r] = 1'b0;
      for (int e = 0; e < IDO_ENTRIES; e++) begin
        rel_found[r] = rel_found[r] ||
            (ido_valid_r[i_rel_path[r]][e] && (ido_id_r[i_rel_path[r]][e] == i_rel_id[r]));
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_release_checks
    a_release_tracked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_rel_valid[r] && !i_rel_untracked[r]) |-> rel_found[r]);

    a_release_untracked_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_rel_valid[r] && i_rel_untracked[r]) |-> (ovf_cnt_r[i_rel_path[r]] != '0));
  end

  a_releases_distinct_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&i_rel_valid && &i_rel_untracked && (i_rel_path[0] == i_rel_path[1])) |->
      (ovf_cnt_r[i_rel_path[0]] > CNT_W'(1)));

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path_checks
    for (genvar e = 0; e < IDO_ENTRIES; e++) begin : g_entry
      a_valid_matches_count :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ido_valid_r[p][e] == (ido_cnt_r[p][e] != '0));
    end
  end

endmodule
