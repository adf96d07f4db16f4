// Virtual output queues

module kus_voq
  import kus_pkg::*;
  import kus_xbar_pkg::*;
  import kus_voq_pkg::*;
#(
    parameter int NUM_SLOTS = 4,
    parameter int HDR_ENTRIES = HDR_ENTRIES_MAX,
    parameter bit LOCAL = 1'b0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_dec_valid,
    input  rt_dec_t                         i_dec,
    output logic                            o_dec_ready,
    input  logic                            i_bad_valid,
    input  hid_t                            i_bad_hid,
    input  port_state_t     [NUM_DESTS-1:0] i_port_state,
    output logic                            o_free_valid,
    output hid_t                            o_free_hid,
    output logic            [NUM_DESTS-1:0] o_dest_empty,
    output logic            [NUM_DESTS-1:0] o_dest_flush,
    // heads and next entries toward kus_xbar
    output voq_head_valid_t                 o_head_valid,
    output voq_heads_t                      o_head,
    output voq_head_valid_t                 o_next_valid,
    output voq_heads_t                      o_next,
    input  logic                            i_xfer_start,
    input  slot_t                           i_xfer_slot,
    input  port_t                           i_xfer_dest,
    input  cls_e                            i_xfer_cls,
    input  logic                            i_xfer_end,
    input  xfer_end_e                       i_xfer_result,
    input  logic            [NUM_DESTS-1:0] i_dest_inflight
);

  localparam int SPARE_NODES = 16;
  localparam int NODES = HDR_ENTRIES + SPARE_NODES;
  localparam int NODE_W = $clog2(NODES);
  localparam int CNT_W = NODE_W + 1;
  localparam int NUM_PATHS = NUM_SLOTS * NUM_DESTS;
  localparam int NUM_QUEUES = NUM_PATHS * NUM_CLS;
  localparam int PATH_W = $clog2(NUM_PATHS);
  localparam int Q_W = $clog2(NUM_QUEUES);
  localparam int ROUTE_DEPTH = 32;
  localparam int FREE_DEPTH = 8;
  localparam int BCAST_GROUPS = 2;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [$clog2(HDR_ENTRIES)-1:0] entry_t;
  typedef logic [Q_W-1:0] qidx_t;
  typedef logic [PATH_W-1:0] path_t;

  // A header number is sized for the full build, and a reduced build reads its low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(hid_t hid);
    return entry_t'(hid);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Queue state
  logic        [       CNT_W-1:0]             q_count           [NUM_QUEUES];
  node_t                                      q_head            [NUM_QUEUES];
  voq_node_t                                  q_info            [NUM_QUEUES];
  voq_node_t                                  q_sinfo           [NUM_QUEUES];
  logic        [  NUM_QUEUES-1:0]             q_hld;
  logic        [  NUM_QUEUES-1:0]             q_sld;
  logic        [  NUM_QUEUES-1:0]             q_popped;
  logic        [  NUM_QUEUES-1:0]             q_changed;
  logic                                       q_loading;
  logic        [  NUM_QUEUES-1:0]             presentable;

  // Header entries that sit in a queue, and bad reports waiting for their decision
  logic        [ HDR_ENTRIES-1:0]             queued_r;
  logic        [ HDR_ENTRIES-1:0]             pending_bad_r;
  logic        [ HDR_ENTRIES-1:0]             arrived_r;
  logic                                       bad_to_pending;

  // Open transfers
  logic                                       open_empty;
  logic                                       open_bad_hit;
  logic                                       rollback;
  // A retry pushes nothing back in its own cycle, so the walk and the decisions wait only for the
  // registered rollback, which keeps the crossbar's end off their paths
  logic                                       rolling;
  logic                                       pushf;
  qidx_t                                      pushf_q;
  logic        [  NUM_QUEUES-1:0]             pushf_sel;
  node_t                                      pushf_node;
  voq_node_t                                  pushf_info;
  logic        [   NUM_PATHS-1:0]             open_posted_valid;
  voq_seq_t    [   NUM_PATHS-1:0]             open_posted_seq;
  logic        [   NUM_DESTS-1:0]             open_dest_busy;

  // RAM ports
  logic                                       next_wr_en;
  node_t                                      next_wr_addr;
  node_t                                      next_wr_data;
  logic                                       prev_wr_en;
  node_t                                      prev_wr_addr;
  node_t                                      prev_wr_data;
  logic                                       rda_en;
  node_t                                      rda_addr;
  logic                                       qrdb_en;
  node_t                                      qrdb_addr;
  logic                                       rdb_en;
  node_t                                      rdb_addr;
  logic                                       prev_rd_en;
  voq_node_t                                  info_a_data;
  voq_node_t                                  info_b_data;
  node_t                                      next_a_data;
  node_t                                      next_b_data;
  node_t                                      prev_data;

  // Port state and flush mode
  logic        [   NUM_DESTS-1:0]             flush_r;
  logic        [   NUM_DESTS-1:0]             dest_busy;

  // Crossbar events
  voq_qevent_t                                queue_event;
  qidx_t                                      start_q;
  logic        [  NUM_QUEUES-1:0]             start_sel;
  logic        [   NUM_PATHS-1:0]             start_psel;
  logic        [   NUM_PATHS-1:0]             start_posted;
  voq_seq_t                                   start_seq;
  node_t                                      start_node;
  logic                                       start;
  logic                                       started_r;
  node_t                                      started_node_r;

  // Walk
  logic                                       walk_move;
  logic                                       walk_go;
  qidx_t                                      walk_q;
  logic        [  NUM_QUEUES-1:0]             walk_qsel;
  node_t                                      walk_node;
  logic        [  NUM_QUEUES-1:0]             walk_app_qsel;
  logic        [   NUM_PATHS-1:0]             walk_app_psel;
  voq_node_t                                  walk_info;

  // Decision stage
  logic                                       dec_valid;
  hid_t                                       dec_hid;
  logic                                       dec_bcast;
  port_t                                      dec_dest;
  logic                                       dec_done;
  logic                                       dec_pending_bad;
  logic                                       dec_free;
  logic                                       dec_append;
  logic                                       free_room_b;

  // Broadcast copies
  logic                                       bc_active;
  logic                                       bc_first;
  logic                                       bc_none;
  logic                                       bc_room;
  logic                                       bc_last_copy;
  logic                                       bc_group;
  node_t                                      bc_spare_node;
  logic                                       bc_start;
  port_t                                      bc_dest;
  logic        [   NUM_DESTS-1:0]             bc_dest_sel;
  logic        [BCAST_GROUPS-1:0]             grp_bad;
  logic                                       spare_take;

  // Append, and the posted entry that the ID table counts
  logic                                       app_valid;
  node_t                                      app_node;
  voq_node_t                                  app_info;
  logic        [  NUM_QUEUES-1:0]             app_qsel;
  logic                                       track;
  logic        [   NUM_PATHS-1:0]             track_psel;
  logic        [            15:0]             track_id;
  voq_seq_t    [   NUM_PATHS-1:0]             path_seq;
  logic        [   NUM_PATHS-1:0]             path_untracked;

  // Releases: A from the crossbar end and the rollback, B from the walk and the unlink
  logic                                       rel_a_valid;
  node_t                                      rel_a_node;
  logic                                       rel_b_valid;
  node_t                                      rel_b_node;
  // A released node is passed whole, and only its class, path, ID and broadcast fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  voq_node_t                                  rel_a_info;
  voq_node_t                                  rel_b_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       free_a_push;
  hid_t                                       free_a_hid;
  logic                                       free_b_push;
  hid_t                                       free_b_hid;

  // Bad TLP handling
  hid_t                                       report_hid;
  logic                                       lock_r;
  logic                                       bad_evaluating;
  logic                                       bad_loading_entry;
  hid_t                                       bad_hid;
  logic                                       bad_group_hit;
  logic                                       bad_eval;
  logic                                       fix_prep;
  logic                                       fix_valid;
  qidx_t                                      fix_q_r;
  logic        [  NUM_QUEUES-1:0]             fix_sel;
  voq_node_t                                  fix_info;
  node_t                                      fix_node;
  logic                                       fix_is_head;

  // Ordering per path
  voq_node_t                                  start_info;
  logic        [             1:0]             rel_valid;
  logic        [             1:0][PATH_W-1:0] rel_path;
  logic        [             1:0][      15:0] rel_id;
  logic        [             1:0]             rel_untracked;
  logic        [             1:0]             rel_valid_r;
  logic        [             1:0][PATH_W-1:0] rel_path_r;
  logic        [             1:0][      15:0] rel_id_r;
  logic        [             1:0]             rel_untracked_r;

  // Crossbar start, from the start register of the crossbar. It pops the current head.
  assign start_q = qidx_t'(voq_queue_of(NUM_SLOTS, i_xfer_slot, i_xfer_dest, i_xfer_cls));
  assign start   = i_xfer_start;

  // Decode the started path one-hot from the slot and port, for the node RAM address, which
  // takes the class in its last multiplexer
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      start_psel[p] = start && ((NUM_SLOTS == 1) || (i_xfer_slot == slot_t'(p / NUM_DESTS))) &&
          (i_xfer_dest == port_t'(p % NUM_DESTS));
    end
  end

  // Take the path and stamp of a posted start for the oldest open posted entries, through the
  // path select and the posted queues alone
  always_comb begin
    start_seq = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      start_posted[p] = start_psel[p] && (i_xfer_cls == CLS_P);
      start_seq = start_seq | (q_info[p*NUM_CLS+int'(CLS_P)].seq & {VOQ_SEQ_W{start_psel[p]}});
    end
  end

  // Decode the started queue one-hot from the slot, port and class, and take its head node
  always_comb begin
    start_node = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      start_sel[q] = start && ((NUM_SLOTS == 1) || (i_xfer_slot == slot_t'(q / (NUM_DESTS * NUM_CLS)))) &&
          (i_xfer_dest == port_t'((q / NUM_CLS) % NUM_DESTS)) && (i_xfer_cls == cls_e'(q % NUM_CLS));
      start_node = start_node | (q_head[q] & {NODE_W{start_sel[q]}});
    end
  end

  // Flush walk
  kus_voq_walk #(
      .NUM_SLOTS (NUM_SLOTS),
      .LOCAL     (LOCAL),
      .NUM_QUEUES(NUM_QUEUES),
      .CNT_W     (CNT_W),
      .NODE_W    (NODE_W)
  ) u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_count      (q_count),
      .i_head       (q_head),
      .i_hinfo      (q_info),
      .i_hld        (q_hld),
      .i_sld        (q_sld),
      .i_flush      (flush_r),
      .i_group_bad  (grp_bad),
      .i_hold       (lock_r || rolling),
      .i_free_room  (free_room_b),
      .o_presentable(presentable),
      .o_go         (walk_go),
      .o_move       (walk_move),
      .o_q          (walk_q),
      .o_qsel       (walk_qsel),
      .o_node       (walk_node),
      .o_info       (walk_info),
      .o_app_qsel   (walk_app_qsel),
      .o_app_psel   (walk_app_psel)
  );

  // Decision stage and append
  kus_voq_dec #(
      .NUM_SLOTS  (NUM_SLOTS),
      .LOCAL      (LOCAL),
      .HDR_ENTRIES(HDR_ENTRIES),
      .NUM_QUEUES (NUM_QUEUES),
      .NODE_W     (NODE_W)
  ) u_dec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (i_dec_valid),
      .i_dec           (i_dec),
      .o_dec_ready     (o_dec_ready),
      .i_pending_bad   (pending_bad_r),
      .i_bad_to_pending(bad_to_pending),
      .i_bad_hid       (report_hid),
      .i_flush         (flush_r),
      .i_hold          (lock_r || rolling),
      .i_free_room     (free_room_b),
      .i_walk_go       (walk_go),
      .i_walk_move     (walk_move),
      .i_walk_info     (walk_info),
      .i_walk_node     (walk_node),
      .i_walk_app_qsel (walk_app_qsel),
      .i_walk_app_psel (walk_app_psel),
      .i_bc_active     (bc_active),
      .i_bc_first      (bc_first),
      .i_bc_none       (bc_none),
      .i_bc_room       (bc_room),
      .i_bc_last       (bc_last_copy),
      .i_bc_dest       (bc_dest),
      .i_bc_dest_sel   (bc_dest_sel),
      .i_bc_group      (bc_group),
      .i_bc_spare_node (bc_spare_node),
      .o_bc_start      (bc_start),
      .o_spare_take    (spare_take),
      .o_valid         (dec_valid),
      .o_hid           (dec_hid),
      .o_bcast         (dec_bcast),
      .o_dest          (dec_dest),
      .o_pending_bad   (dec_pending_bad),
      .o_free          (dec_free),
      .o_append        (dec_append),
      .o_done          (dec_done),
      .i_path_seq      (path_seq),
      .i_untracked     (path_untracked),
      .o_app_valid     (app_valid),
      .o_app_qsel      (app_qsel),
      .o_app_node      (app_node),
      .o_app_info      (app_info),
      .o_track         (track),
      .o_track_psel    (track_psel),
      .o_track_id      (track_id)
  );

  // Releases of nodes that leave for good
  assign rel_b_valid = (walk_go && !walk_move) || fix_valid;
  assign rel_b_info  = fix_valid ? fix_info : walk_info;
  assign rel_b_node  = fix_valid ? fix_node : walk_node;

  // Broadcast copies, groups and the release of header entries
  kus_voq_bcast #(
      .HDR_ENTRIES(HDR_ENTRIES),
      .NODE_W     (NODE_W)
  ) u_bcast (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush_r),
      .i_hid          (dec_hid),
      .i_local_copy   (dec_dest == port_t'(LOCAL_PORT)),
      .i_start        (bc_start),
      .i_append       (dec_append && dec_bcast),
      .i_spare_take   (spare_take),
      .o_active       (bc_active),
      .o_first        (bc_first),
      .o_none         (bc_none),
      .o_room         (bc_room),
      .o_last         (bc_last_copy),
      .o_dest         (bc_dest),
      .o_dest_sel     (bc_dest_sel),
      .o_group        (bc_group),
      .o_spare_node   (bc_spare_node),
      .i_rel_a_valid  (rel_a_valid),
      .i_rel_a_node   (rel_a_node),
      .i_rel_a_info   (rel_a_info),
      .i_rel_b_info   (rel_b_info),
      .i_rel_b_valid  (rel_b_valid),
      .i_rel_b_node   (rel_b_node),
      .i_dec_free     (dec_free),
      .o_free_a_push  (free_a_push),
      .o_free_a_hid   (free_a_hid),
      .o_free_b_push  (free_b_push),
      .o_free_b_hid   (free_b_hid),
      .i_bad_eval     (bad_eval),
      .i_bad_hid      (bad_hid),
      .o_bad_group_hit(bad_group_hit),
      .o_group_bad    (grp_bad)
  );

  // Bad TLP reports
  kus_voq_bad #(
      .NUM_SLOTS  (NUM_SLOTS),
      .HDR_ENTRIES(HDR_ENTRIES),
      .NUM_QUEUES (NUM_QUEUES),
      .NODE_W     (NODE_W)
  ) u_bad (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bad_valid    (i_bad_valid),
      .i_bad_hid      (i_bad_hid),
      .i_free_valid   (o_free_valid),
      .i_free_hid     (o_free_hid),
      .o_report_hid   (report_hid),
      .i_dec_valid    (dec_valid),
      .i_dec_hid      (dec_hid),
      .i_dec_bcast    (dec_bcast),
      .i_dec_done     (dec_done),
      .i_bc_busy      (bc_active || bc_start),
      .i_arrived      (arrived_r),
      .i_arrive       (dec_done || bc_start),
      .i_arrive_hid   (dec_hid),
      .i_queued       (queued_r),
      .i_started      (started_r),
      .i_started_node (started_node_r),
      .i_pushf        (pushf && !pushf_info.bcast),
      .i_pushf_hid    (pushf_info.hid),
      .i_open_hit     (open_bad_hit),
      .i_open_empty   (open_empty),
      .i_group_hit    (bad_group_hit),
      .i_rollback     (rollback),
      .i_free_room    (free_room_b),
      .i_loading      (q_loading),
      .i_info_b       (info_b_data),
      .i_head         (q_head),
      .o_to_pending   (bad_to_pending),
      .o_hid          (bad_hid),
      .o_eval         (bad_eval),
      .o_evaluating   (bad_evaluating),
      .o_loading_entry(bad_loading_entry),
      .o_prep         (fix_prep),
      .o_fix          (fix_valid),
      .o_fix_q        (fix_q_r),
      .o_fix_sel      (fix_sel),
      .o_fix_is_head  (fix_is_head),
      .o_lock         (lock_r)
  );

  // Hold the unlinked entry's information from the preparation cycle, so that its release in the
  // unlink cycle starts from a register and not from the RAM output
  always_ff @(posedge i_clk) begin
    if (fix_prep) begin
      fix_info <= info_b_data;
    end
  end
  assign fix_node = node_t'(bad_hid);

  // Pops, push in front, unlink and append of this cycle
  always_comb begin
    queue_event = '0;
    queue_event.pop_a = start;
    queue_event.pop_a_q = voq_qidx_t'(start_q);
    queue_event.pop_a_sel[NUM_QUEUES-1:0] = start_sel;
    queue_event.pop_a_psel[NUM_PATHS-1:0] = start_psel;
    queue_event.pop_a_cls = i_xfer_cls;
    queue_event.pop_b = walk_go || (fix_valid && fix_is_head);
    queue_event.pop_b_q = fix_valid ? voq_qidx_t'(fix_q_r) : voq_qidx_t'(walk_q);
    queue_event.pop_b_sel[NUM_QUEUES-1:0] = (walk_qsel & {NUM_QUEUES{walk_go}}) |
        (fix_sel & {NUM_QUEUES{fix_valid && fix_is_head}});
    queue_event.pushf = pushf;
    queue_event.pushf_q = voq_qidx_t'(pushf_q);
    queue_event.pushf_sel[NUM_QUEUES-1:0] = pushf_sel;
    queue_event.fix = fix_valid && !fix_is_head;
    queue_event.fix_q = voq_qidx_t'(fix_q_r);
    queue_event.fix_sel[NUM_QUEUES-1:0] = fix_sel & {NUM_QUEUES{fix_valid && !fix_is_head}};
    queue_event.app = app_valid;
    queue_event.app_sel[NUM_QUEUES-1:0] = app_qsel;
  end

  // Queue registers
  kus_voq_queues #(
      .NUM_QUEUES(NUM_QUEUES),
      .NODES     (NODES)
  ) u_queues (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_event       (queue_event),
      .i_pushf_node  (pushf_node),
      .i_pushf_info  (pushf_info),
      .i_app_node    (app_node),
      .i_app_info    (app_info),
      .i_fix_prep    (fix_prep),
      .i_fix_node    (fix_node),
      .i_fix_next    (next_b_data),
      .i_fix_prev    (prev_data),
      .o_rda_en      (rda_en),
      .o_rda_addr    (rda_addr),
      .i_info_a      (info_a_data),
      .i_next_a      (next_a_data),
      .o_rdb_en      (qrdb_en),
      .o_rdb_addr    (qrdb_addr),
      .i_info_b      (info_b_data),
      .i_next_b      (next_b_data),
      .o_next_wr_en  (next_wr_en),
      .o_next_wr_addr(next_wr_addr),
      .o_next_wr_data(next_wr_data),
      .o_prev_wr_en  (prev_wr_en),
      .o_prev_wr_addr(prev_wr_addr),
      .o_prev_wr_data(prev_wr_data),
      .o_count       (q_count),
      .o_head        (q_head),
      .o_hinfo       (q_info),
      .o_sinfo       (q_sinfo),
      .o_hld         (q_hld),
      .o_sld         (q_sld),
      .o_popped      (q_popped),
      .o_changed     (q_changed),
      .o_loading     (q_loading)
  );

  // Open transfers
  kus_voq_open #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PATHS (NUM_PATHS),
      .NODES     (NODES)
  ) u_open (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start),
      .i_start_q     (start_q),
      .i_start_posted(start_posted),
      .i_start_seq   (start_seq),
      .i_start_node  (start_node),
      .i_start_info  (start_info),
      .i_end         (i_xfer_end),
      .i_result      (i_xfer_result),
      .i_bad         (bad_eval),
      .i_bad_hid     (bad_hid),
      .o_bad_hit     (open_bad_hit),
      .o_rel_valid   (rel_a_valid),
      .o_rel_node    (rel_a_node),
      .o_rel_info    (rel_a_info),
      .o_rollback    (rollback),
      .o_rolling     (rolling),
      .o_pushf       (pushf),
      .o_pushf_q     (pushf_q),
      .o_pushf_sel   (pushf_sel),
      .o_pushf_node  (pushf_node),
      .o_pushf_info  (pushf_info),
      .o_empty       (open_empty),
      .o_posted_valid(open_posted_valid),
      .o_posted_seq  (open_posted_seq),
      .o_dest_busy   (open_dest_busy)
  );

  // Head eligibility, posted ordering and the heads toward the crossbar
  kus_voq_elig #(
      .NUM_QUEUES(NUM_QUEUES),
      .CNT_W     (CNT_W)
  ) u_elig (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_count            (q_count),
      .i_hinfo            (q_info),
      .i_sinfo            (q_sinfo),
      .i_hld              (q_hld),
      .i_sld              (q_sld),
      .i_popped           (q_popped),
      .i_changed          (q_changed),
      .i_open_posted_valid(open_posted_valid),
      .i_open_posted_seq  (open_posted_seq),
      .i_event            (queue_event),
      .i_pushf_seq        (pushf_info.seq),
      .i_app_seq          (app_info.seq),
      .i_track            (track),
      .i_track_sel        (track_psel),
      .i_track_id         (track_id),
      .o_path_seq         (path_seq),
      .o_untracked        (path_untracked),
      .i_rel_valid        (rel_valid_r),
      .i_rel_path         (rel_path_r),
      .i_rel_id           (rel_id_r),
      .i_rel_untracked    (rel_untracked_r),
      .i_start            (start),
      .i_start_q          (start_q),
      .o_start_info       (start_info),
      .i_presentable      (presentable),
      .i_group_bad        (grp_bad),
      .i_hide             (lock_r || rollback),
      .o_head_valid       (o_head_valid),
      .o_head             (o_head),
      .o_next_valid       (o_next_valid),
      .o_next             (o_next)
  );

  // Posted entries leaving, for the ordering
  assign rel_valid[0]     = rel_a_valid && (rel_a_info.cls == CLS_P);
  assign rel_path[0]      = path_t'(voq_path_of(NUM_SLOTS, rel_a_info.slot, rel_a_info.dest));
  assign rel_id[0]        = rel_a_info.order_id;
  assign rel_untracked[0] = rel_a_info.untracked;
  assign rel_valid[1]     = rel_b_valid && (rel_b_info.cls == CLS_P);
  assign rel_path[1]      = path_t'(voq_path_of(NUM_SLOTS, rel_b_info.slot, rel_b_info.dest));
  assign rel_id[1]        = rel_b_info.order_id;
  assign rel_untracked[1] = rel_b_info.untracked;

  // Register the posted releases before the ID table. The table then counts a released entry
  // for one more cycle, which can only hold an IDO request longer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= '0;
    end else begin
      rel_valid_r <= rel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_path_r      <= rel_path;
    rel_id_r        <= rel_id;
    rel_untracked_r <= rel_untracked;
  end

  // Port B reads: the unlink read of a bad entry, or a reload from the queues. The entry of a bad
  // report is read in every evaluation cycle, whether it is unlinked or not, so that the address
  // waits only for the state register. The lock keeps the queues off port B meanwhile.
  always_comb begin
    rdb_en     = qrdb_en;
    rdb_addr   = qrdb_addr;
    prev_rd_en = bad_evaluating;
    if (bad_evaluating) begin
      rdb_en   = 1'b1;
      rdb_addr = node_t'(bad_hid);
    end
  end

  kus_voq_nodes #(
      .NODES(NODES)
  ) u_nodes (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_info_wr_en  (app_valid),
      .i_info_wr_addr(app_node),
      .i_info_wr_data(app_info),
      .i_next_wr_en  (next_wr_en),
      .i_next_wr_addr(next_wr_addr),
      .i_next_wr_data(next_wr_data),
      .i_prev_wr_en  (prev_wr_en),
      .i_prev_wr_addr(prev_wr_addr),
      .i_prev_wr_data(prev_wr_data),
      .i_rda_en      (rda_en),
      .i_rda_addr    (rda_addr),
      .o_info_a      (info_a_data),
      .o_next_a      (next_a_data),
      .i_rdb_en      (rdb_en),
      .i_rdb_addr    (rdb_addr),
      .o_info_b      (info_b_data),
      .o_next_b      (next_b_data),
      .i_prev_rd_en  (prev_rd_en),
      .i_prev_rd_addr(node_t'(bad_hid)),
      .o_prev        (prev_data)
  );

  // Take a started node out of the queued set a cycle after its start, so that the selection of
  // the started head does not reach the membership flags. A bad report is evaluated at the
  // earliest two cycles after the last start, and it finds the entry open by then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r      <= 1'b0;
      started_node_r <= '0;
    end else begin
      started_r      <= start;
      started_node_r <= start_node;
    end
  end

  // Membership of header entries
  kus_voq_member #(
      .HDR_ENTRIES(HDR_ENTRIES),
      .NODE_W     (NODE_W)
  ) u_member (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_arrive          (dec_done || bc_start),
      .i_arrive_hid      (dec_hid),
      .i_free            (o_free_valid),
      .i_free_hid        (o_free_hid),
      .i_start           (started_r),
      .i_start_node      (started_node_r),
      .i_walk            (walk_go),
      .i_walk_node       (walk_node),
      .i_fix             (fix_valid),
      .i_fix_hid         (bad_hid),
      .i_pushf           (pushf),
      .i_pushf_info      (pushf_info),
      .i_app             (app_valid),
      .i_app_info        (app_info),
      .i_bad_to_pending  (bad_to_pending),
      .i_bad_hid         (report_hid),
      .i_pending_free    (dec_free && dec_pending_bad),
      .i_pending_free_hid(dec_hid),
      .o_queued          (queued_r),
      .o_pending_bad     (pending_bad_r),
      .o_arrived         (arrived_r)
  );

  // Flush mode per egress port
  // The local instance takes its decisions from kus_cfg, not the route pipeline, so it does not
  // wait for that pipeline to empty before it leaves flush mode
  kus_voq_flush #(
      .ROUTE_DEPTH(LOCAL ? 1 : ROUTE_DEPTH),
      .NUM_QUEUES (NUM_QUEUES),
      .CNT_W      (CNT_W)
  ) u_flush (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_state(i_port_state),
      .i_count     (q_count),
      .i_open_busy (open_dest_busy),
      .i_inflight  (i_dest_inflight),
      .o_dest_busy (dest_busy),
      .i_advance   (o_dec_ready),
      .o_flush     (flush_r)
  );

  assign o_dest_flush = flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dest_empty <= '1;
    end else begin
      o_dest_empty <= ~dest_busy;
    end
  end

  // Free queue, drained one entry per cycle
  kus_voq_free #(
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_a    (free_a_push),
      .i_hid_a     (free_a_hid),
      .i_push_b    (free_b_push),
      .i_hid_b     (free_b_hid),
      .o_room_b    (free_room_b),
      .o_free_valid(o_free_valid),
      .o_free_hid  (o_free_hid)
  );

  // Assertions
  a_start_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xfer_start |-> ((q_count[start_q] != '0) && q_hld[start_q]));

  // A flush walk never meets a start toward its port. A bad broadcast copy can be discarded while
  // another queue of its port starts.
  a_no_flush_walk_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (walk_go && flush_r[(int'(walk_q) / NUM_CLS) % NUM_DESTS]) |->
      !i_dest_inflight[(int'(walk_q) / NUM_CLS) % NUM_DESTS]);

  a_no_start_in_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_xfer_end && (i_xfer_result == XFER_RETRY)) |-> !i_xfer_start);

  a_port_b_free_in_evaluation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_evaluating |-> !qrdb_en);

  a_unlink_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bad_loading_entry || fix_prep) |-> (!rdb_en && !prev_rd_en && open_empty && !start));

  a_fix_info_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix_valid |-> (fix_info == info_b_data));

  a_free_b_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_b_push |-> free_room_b);

  a_linked_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (app_valid && !app_info.bcast && !(walk_go && walk_move)) |-> !queued_r[entry_of(
      app_info.hid
  )]);

  a_single_pop_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start && walk_go) |-> (start_q != walk_q));


  // A popped head's successor is ready, so the queue presents its next head at once
  a_pop_successor_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> ((q_count[start_q] == CNT_W'(1)) || q_sld[start_q] || q_popped[start_q]));

endmodule
