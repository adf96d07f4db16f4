// Ordering queue proof harness

module fv_voq_order
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int HDR = 8,
    parameter int PRESENT_AGE = 4,
    parameter int QUIET_CYCLES = 12,
    parameter bit REMOTE = 1'b1
) (
    input logic                        i_clk,
    input logic                        i_dec_valid,
    input logic      [$clog2(HDR)-1:0] i_dec_hid,
    input logic                        i_dec_dest,
    input cls_e                        i_dec_cls,
    input logic                        i_dec_ro,
    input logic                        i_dec_ido,
    input logic                        i_dec_id,
    input logic                        i_start,
    input logic                        i_start_dest,
    input cls_e                        i_start_cls,
    input logic                        i_end,
    input xfer_end_e                   i_result
);

  localparam int HID_W = $clog2(HDR);
  localparam int OPEN_W = $clog2(XFER_OPEN_MAX + 1);

  typedef logic [HID_W-1:0] id_t;

  // Header entry states of the reference model
  typedef enum logic [1:0] {
    ENTRY_FREE   = 2'd0,
    ENTRY_QUEUED = 2'd1,
    ENTRY_OPEN   = 2'd2,
    ENTRY_DONE   = 2'd3
  } entry_e;

  logic started_r = 1'b0;
  logic rst_n_r = 1'b0;

  // Hold reset for two cycles, so that the block's registers are reset before its assertions run
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r   <= started_r;
  end

  // Decisions from slot 0 toward the local port and port 0, every port up. The remote ports leave
  // reset in flush mode, so decisions go to port 0 only once its flush has ended. Without REMOTE
  // every decision goes to the local port.
  rt_dec_t                         dec;
  port_state_t     [NUM_DESTS-1:0] port_state;
  logic                            dec_ready;
  logic                            free_valid;
  hid_t                            free_hid;
  voq_head_valid_t                 head_valid;
  voq_heads_t                      head;
  port_t                           start_port;
  logic            [NUM_DESTS-1:0] dest_flush;
  logic                            dec_remote;
  logic                            start_remote;

  function automatic port_t port_of(logic dest);
    return (REMOTE && dest) ? port_t'(0) : port_t'(LOCAL_PORT);
  endfunction

  always_comb begin
    dec = '0;
    dec.hid = hid_t'(i_dec_hid);
    dec.dest = port_of(i_dec_dest);
    dec.cls = i_dec_cls;
    dec.disp = DISP_FWD;
    dec.ro = i_dec_ro;
    dec.ido = i_dec_ido;
    dec.order_id = 16'(i_dec_id);
    dec.data_cr = 8'd1;
    dec.segs = 5'd2;
    for (int port = 0; port < NUM_DESTS; port++) begin
      port_state[port] = '{
          present: 1'b1,
          dl_up: 1'b1,
          contained: 1'b0,
          l1_block: 1'b0,
          flush: 1'b0
      };
    end
  end

  assign start_port   = port_of(i_start_dest);

  // Queues that may start: shown as head in this cycle and the one before and not started then,
  // as the crossbar's start register presents a head a cycle after it was shown
  voq_head_valid_t head_prev_r = '0;
  voq_head_valid_t start_ok;
  logic            start_prev_r = 1'b0;
  port_t           start_prev_port_r = '0;
  cls_e            start_prev_cls_r = CLS_P;

  always_ff @(posedge i_clk) begin
    head_prev_r       <= head_valid;
    start_prev_r      <= i_start;
    start_prev_port_r <= start_port;
    start_prev_cls_r  <= i_start_cls;
  end

  always_comb begin
    start_ok = head_valid & head_prev_r;
    if (start_prev_r) start_ok[0][start_prev_port_r][start_prev_cls_r] = 1'b0;
  end
  assign dec_remote   = REMOTE && i_dec_dest;
  assign start_remote = REMOTE && i_start_dest;

  kus_voq #(
      .NUM_SLOTS  (1),
      .HDR_ENTRIES(HDR)
  ) u_voq (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_dec_valid  (i_dec_valid),
      .i_dec        (dec),
      .o_dec_ready  (dec_ready),
      .i_bad_valid  (1'b0),
      .i_bad_hid    ('0),
      .i_port_state (port_state),
      .o_free_valid (free_valid),
      .o_free_hid   (free_hid),
      .o_dest_empty (),
      .o_dest_flush (dest_flush),
      .o_head_valid (head_valid),
      .o_head       (head),
      .o_next_valid (),
      .o_next       (),
      .i_xfer_start (i_start),
      .i_xfer_slot  ('0),
      .i_xfer_dest  (start_port),
      .i_xfer_cls   (i_start_cls),
      .i_xfer_end   (i_end),
      .i_xfer_result(i_result),
      .i_dest_inflight(i_start ? (NUM_DESTS'(1) << start_port) : '0)
  );

  // Reference model: state, arrival order and fields of every header entry, and the open FIFO
  // before_r[a][b] is set when entry a was held as entry b arrived. An order matrix rather than
  // arrival stamps keeps the model finite, so that no count wraps in an unbounded proof.
  entry_e [          HDR-1:0]      state_r;
  logic   [          HDR-1:0][HDR-1:0] before_r;
  logic   [          HDR-1:0]      dest_r;
  cls_e   [          HDR-1:0]      cls_r;
  logic   [          HDR-1:0]      ro_r;
  logic   [          HDR-1:0]      ido_r;
  logic   [          HDR-1:0]      id_r;
  logic   [          HDR-1:0][2:0] age_r;
  logic   [         HID_W:0]      arrivals_r;
  id_t    [XFER_OPEN_MAX-1:0]      open_r;
  logic   [       OPEN_W-1:0]      open_count_r;
  logic   [              4:0]      quiet_r;

  logic                            dec_take;
  logic                            retry;
  logic                            finish;
  id_t                             start_id;
  id_t                             oldest_id;

  assign dec_take  = i_dec_valid && dec_ready;
  assign retry     = i_end && i_result == XFER_RETRY;
  assign finish    = i_end && i_result != XFER_RETRY;
  assign start_id  = id_t'(head[0][start_port][i_start_cls].hid);
  assign oldest_id = open_r[0];

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      state_r      <= '{default: ENTRY_FREE};
      before_r     <= '0;
      dest_r       <= '0;
      cls_r        <= '{default: CLS_P};
      ro_r         <= '0;
      ido_r        <= '0;
      id_r         <= '0;
      age_r        <= '0;
      arrivals_r   <= '0;
      open_r       <= '0;
      open_count_r <= '0;
      quiet_r      <= '0;
    end else begin
      // Age the queued entries
      for (int entry = 0; entry < HDR; entry++) begin
        if (state_r[entry] == ENTRY_QUEUED && age_r[entry] != 3'd7) begin
          age_r[entry] <= age_r[entry] + 3'd1;
        end
      end

      // Free what the block frees
      if (free_valid) begin
        state_r[id_t'(free_hid)] <= ENTRY_FREE;
      end

      // End the oldest open transfer, then start the head
      if (finish) begin
        state_r[oldest_id] <= ENTRY_DONE;
        for (int slot = 0; slot < XFER_OPEN_MAX - 1; slot++) begin
          open_r[slot] <= open_r[slot+1];
        end
      end
      if (retry) begin
        for (int slot = 0; slot < XFER_OPEN_MAX; slot++) begin
          if (OPEN_W'(slot) < open_count_r) begin
            state_r[open_r[slot]] <= ENTRY_QUEUED;
            age_r[open_r[slot]]   <= '0;
          end
        end
      end
      if (i_start) begin
        state_r[start_id] <= ENTRY_OPEN;
        open_r[OPEN_W'(open_count_r)-OPEN_W'(finish)] <= start_id;
      end
      if (retry) begin
        open_count_r <= '0;
      end else begin
        open_count_r <= open_count_r + OPEN_W'(i_start) - OPEN_W'(finish);
      end
      quiet_r <= retry ? '0 : (quiet_r == 5'd31 ? quiet_r : quiet_r + 5'd1);

      // Queue the decision taken
      if (dec_take) begin
        state_r[i_dec_hid] <= ENTRY_QUEUED;
        for (int entry = 0; entry < HDR; entry++) begin
          before_r[entry][i_dec_hid] <= state_r[entry] != ENTRY_FREE;
          before_r[i_dec_hid][entry] <= 1'b0;
        end
        dest_r[i_dec_hid]  <= dec_remote;
        cls_r[i_dec_hid]   <= i_dec_cls;
        ro_r[i_dec_hid]    <= i_dec_ro;
        ido_r[i_dec_hid]   <= i_dec_ido;
        id_r[i_dec_hid]    <= i_dec_id;
        age_r[i_dec_hid]   <= '0;
        if (arrivals_r != (HID_W + 1)'(HDR)) begin
          arrivals_r <= arrivals_r + 1'b1;
        end
      end
    end
  end

  // Crossbar and routing rules
  m_dec_free_entry :
  assume property (@(posedge i_clk) !i_dec_valid || (rst_n_r && state_r[i_dec_hid] == ENTRY_FREE
                                                     && i_dec_cls != cls_e'(2'd3)
                                                     && !dest_flush[port_of(
      i_dec_dest
  )]));

  m_start_presented :
  assume property (@(posedge i_clk) !i_start || (rst_n_r && i_start_cls != cls_e'(2'd3)
                                                 && start_ok[0][start_port][i_start_cls]
                                                 && (open_count_r < OPEN_W'(XFER_OPEN_MAX)
                                                     || finish)
                                                 && !retry));

  m_end_open :
  assume property (@(posedge i_clk) !i_end || (rst_n_r && open_count_r != '0
                                               && i_result != xfer_end_e'(2'd3)));

  // Entries that the started head may not pass, and the oldest queued entries of each queue
  logic   [HDR-1:0] older;
  logic   [HDR-1:0] blocks_start;
  logic   [HDR-1:0] older_in_queue;
  logic   [HDR-1:0] older_posted;
  logic   [HDR-1:0] older_waiting;
  logic   [    1:0] posted_due;

  always_comb begin
    blocks_start = '0;
    older_in_queue = '0;
    older_posted = '0;
    older_waiting = '0;
    posted_due = '0;
    for (int entry = 0; entry < HDR; entry++) begin
      older[entry] = before_r[entry][start_id];
      if ((state_r[entry] == ENTRY_QUEUED || state_r[entry] == ENTRY_OPEN) &&
          cls_r[entry] == CLS_P && dest_r[entry] == dest_r[start_id] &&
          older[entry] && !(cls_r[start_id] == CLS_CPL && ro_r[start_id]) &&
          !(ido_r[start_id] && id_r[entry] != id_r[start_id])) begin
        blocks_start[entry] = 1'b1;
      end
      if ((state_r[entry] == ENTRY_QUEUED || state_r[entry] == ENTRY_OPEN) &&
          cls_r[entry] == CLS_P && dest_r[entry] == dest_r[start_id] && older[entry]) begin
        older_posted[entry] = 1'b1;
      end
      if (state_r[entry] == ENTRY_QUEUED && cls_r[entry] != CLS_P &&
          dest_r[entry] == dest_r[start_id] && older[entry]) begin
        older_waiting[entry] = 1'b1;
      end
      if (state_r[entry] == ENTRY_QUEUED && dest_r[entry] == dest_r[start_id] &&
          cls_r[entry] == cls_r[start_id] && older[entry]) begin
        older_in_queue[entry] = 1'b1;
      end
      if (state_r[entry] == ENTRY_QUEUED && cls_r[entry] == CLS_P &&
          age_r[entry] >= 3'(PRESENT_AGE)) begin
        posted_due[dest_r[entry]] = 1'b1;
      end
    end
  end

  // Checks
  a_start_queued :
  assert property (@(posedge i_clk) !rst_n_r || !i_start ||
                   (hid_t'(start_id) == head[0][start_port][i_start_cls].hid &&
                    state_r[start_id] == ENTRY_QUEUED));

  a_start_own_queue :
  assert property (@(posedge i_clk) !rst_n_r || !i_start ||
                   (dest_r[start_id] == start_remote && cls_r[start_id] == i_start_cls));

  a_start_oldest_in_queue :
  assert property (@(posedge i_clk) !rst_n_r || !i_start || older_in_queue == '0);

  a_no_pass_of_posted :
  assert property (@(posedge i_clk) !rst_n_r || !i_start || cls_r[start_id] == CLS_P ||
                   blocks_start == '0);

  a_free_once :
  assert property (@(posedge i_clk) !rst_n_r || !free_valid ||
                   (hid_t'(id_t'(free_hid)) == free_hid &&
                    (state_r[id_t'(free_hid)] == ENTRY_DONE ||
                     (finish && state_r[id_t'(free_hid)] == ENTRY_OPEN &&
                      oldest_id == id_t'(free_hid)))));

  for (genvar dest = 0; dest < 2; dest++) begin : g_posted
    a_posted_not_held :
    assert property (@(posedge i_clk) !rst_n_r || !posted_due[dest] || retry ||
                     quiet_r < 5'(QUIET_CYCLES) || head_valid[0][port_of(
        1'(dest)
    )][CLS_P]);
  end

  // Count the entries held and queued
  logic [HID_W:0] held_count;
  logic [HID_W:0] queued_count;

  always_comb begin
    held_count   = '0;
    queued_count = '0;
    for (int entry = 0; entry < HDR; entry++) begin
      held_count   = held_count + (HID_W + 1)'(state_r[entry] != ENTRY_FREE);
      queued_count = queued_count + (HID_W + 1)'(state_r[entry] == ENTRY_QUEUED);
    end
  end

  // Reach: every entry queued, a decision after every entry was used once, and on each path an
  // NP or Cpl that RO or IDO lets pass a posted entry and a posted entry passing a waiting NP or
  // Cpl
  c_entries_queued :
  cover property (@(posedge i_clk) rst_n_r && queued_count == (HID_W + 1)'(HDR));

  c_entry_reused :
  cover property (@(posedge i_clk) rst_n_r && dec_take && held_count == (HID_W + 1)'(HDR - 1) &&
                  arrivals_r == (HID_W + 1)'(HDR));

  for (genvar dest = 0; dest < 2; dest++) begin : g_reach
    c_allowed_pass :
    cover property (@(posedge i_clk) rst_n_r && i_start && dest_r[start_id] == 1'(dest) &&
                    cls_r[start_id] != CLS_P && older_posted != '0);

    c_posted_passes :
    cover property (@(posedge i_clk) rst_n_r && i_start && dest_r[start_id] == 1'(dest) &&
                    cls_r[start_id] == CLS_P && older_waiting != '0);
  end

endmodule
