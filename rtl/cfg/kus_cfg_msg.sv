// Local message sources

module kus_cfg_msg
  import kus_pkg::*;
  import kus_cfg_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // requests from the bridges
    input  logic     [   NUM_PORTS-1:0]      i_msi_req,
    input  logic     [   NUM_PORTS-1:0]      i_spl_req,
    input  logic     [   NUM_PORTS-1:0][2:0] i_err_req,
    // ASPM L1 refusals of the downstream ports
    input  logic     [   NUM_PORTS-1:0]      i_nak_req,
    // PME_Turn_Off handshake
    input  logic                             i_pme_turn_off,
    input  logic                             i_pme_ack,
    input  port_t                            i_pme_ack_port,
    input  logic     [NUM_DS_PORTS-1:0]      i_can_send,
    // request toward the executor
    output logic                             o_gen_valid,
    output gen_req_t                         o_gen,
    input  logic                             i_gen_take,
    input  hid_t                             i_take_hid,
    // release of local buffer entries
    input  logic                             i_free_valid,
    input  hid_t                             i_free_hid
);

  // Pending requests: PME_TO_Ack, Set_Slot_Power_Limit, MSI, three error classes per bridge, then
  // PM_Active_State_Nak
  localparam int N_PME = 1;
  localparam int N_SPL = NUM_DS_PORTS;
  localparam int N_MSI = NUM_DS_PORTS;
  localparam int N_ERR = 3 * NUM_PORTS;
  localparam int N_NAK = NUM_DS_PORTS;
  localparam int O_SPL = N_PME;
  localparam int O_MSI = O_SPL + N_SPL;
  localparam int O_ERR = O_MSI + N_MSI;
  localparam int O_NAK = O_ERR + N_ERR;
  localparam int N_REQ = O_NAK + N_NAK;
  localparam int REQ_W = $clog2(N_REQ);
  localparam int ERR_W = $clog2(N_ERR);

  typedef logic [LOCAL_HID_W-1:0] entry_t;

  logic     [        N_REQ-1:0]            pending_r;
  logic     [        N_REQ-1:0]            pending_nxt;
  logic     [        N_REQ-1:0]            raise;
  logic     [        N_REQ-1:0]            grant;
  logic     [        REQ_W-1:0]            grant_idx;
  logic                                    waiting_r;
  logic     [        N_ERR-1:0]            err_busy_r;
  logic     [        N_ERR-1:0]            err_busy_set;
  logic     [        N_ERR-1:0]            err_busy_clear;
  logic     [LOCAL_ENTRIES-1:0]            held_err_r;
  logic     [LOCAL_ENTRIES-1:0][ERR_W-1:0] held_err_idx_r;
  logic                                    take_err;
  logic                                    load;
  gen_req_t                                named;
  logic                                    out_valid_r;
  gen_req_t                                out_r;
  logic                                    out_err_r;
  logic     [        ERR_W-1:0]            out_err_idx_r;
  logic     [        ERR_W-1:0]            load_err_idx;
  logic                                    take_err_r;
  entry_t                                  take_entry_r;
  logic     [        ERR_W-1:0]            take_err_idx_r;
  logic                                    free_valid_r;
  entry_t                                  free_entry_r;
  logic     [ NUM_DS_PORTS-1:0]            wait_mask_r;
  logic     [ NUM_DS_PORTS-1:0]            wait_mask_nxt;
  logic                                    pme_done;
  logic                                    starting;
  logic                                    ack_down;

  // Wait for every downstream port that could send at the PME_Turn_Off
  // Gathering also starts at the first PME_TO_Ack, because the local copy of the broadcast can
  // be missing or late. A PME_Turn_Off that arrives while gathering does not restart it, so
  // ports that have already answered are not waited for twice.
  assign starting = !waiting_r && (i_pme_turn_off || ack_down);
  assign ack_down = i_pme_ack && (i_pme_ack_port != port_t'(0));

  always_comb begin
    wait_mask_nxt = (starting ? i_can_send : wait_mask_r) & i_can_send;
    if (ack_down) begin
      wait_mask_nxt = wait_mask_nxt & ~(NUM_DS_PORTS'(1) << (i_pme_ack_port - port_t'(1)));
    end
  end

  assign pme_done = (waiting_r || starting) && (wait_mask_nxt == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r   <= 1'b0;
      wait_mask_r <= '0;
    end else begin
      waiting_r   <= (waiting_r || starting) && !pme_done;
      wait_mask_r <= wait_mask_nxt;
    end
  end

  // Collect the requests
  always_comb begin
    raise    = '0;
    raise[0] = pme_done;
    for (int p = 1; p < NUM_PORTS; p++) begin
      raise[O_SPL+p-1] = i_spl_req[p];
      raise[O_MSI+p-1] = i_msi_req[p];
      raise[O_NAK+p-1] = i_nak_req[p];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      raise[O_ERR+3*p+:3] = i_err_req[p];
    end
    raise[O_ERR+:N_ERR] = raise[O_ERR+:N_ERR] & ~((err_busy_r & ~err_busy_clear) | err_busy_set);
  end

  // Present one request in an output register, refilled only once it is empty. The take comes
  // from the executor's arbiter, which follows the UR inputs of the unit, so waiting a cycle
  // keeps it off the path to this arbiter. Messages are rare, so one every two cycles is enough.
  assign load = !out_valid_r && (|pending_r);

  kus_rr_arb #(
      .N(N_REQ)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pending_r),
      .i_advance  (load),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // A request raised in the cycle its bit is loaded stays pending, as it is a new event
  assign pending_nxt = (pending_r & ~(grant &{N_REQ{load}})) | raise;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  // Name the granted request from the one-hot grant with AND-OR trees
  always_comb begin
    logic        spl;
    logic        msi;
    logic        nak;
    logic  [2:0] err;
    port_t       port;
    spl  = |grant[O_SPL+:N_SPL];
    msi  = |grant[O_MSI+:N_MSI];
    nak  = |grant[O_NAK+:N_NAK];
    err  = '0;
    port = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      port = port | ({4{grant[O_SPL+p-1] || grant[O_MSI+p-1] || grant[O_NAK+p-1]}} & port_t'(p));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      err  = err | grant[O_ERR+3*p+:3];
      port = port | ({4{|grant[O_ERR+3*p+:3]}} & port_t'(p));
    end
    named      = '0;
    named.port = port;
    named.kind = GEN_PME_ACK;
    if (spl) begin
      named.kind = GEN_SSPL;
    end
    if (msi) begin
      named.kind = GEN_MSI;
    end
    if (nak) begin
      named.kind = GEN_AS_NAK;
    end
    if (err[0]) begin
      named.kind = GEN_ERR_COR;
    end
    if (err[1]) begin
      named.kind = GEN_ERR_NONFATAL;
    end
    if (err[2]) begin
      named.kind = GEN_ERR_FATAL;
    end
  end

  // Hold back a second error message of a class from the load until its entry is freed
  // The entry table is written and read a cycle late, which is safe because an entry is freed
  // many cycles after it is taken.
  assign err_busy_set = grant[O_ERR+:N_ERR] & {N_ERR{load}};

  always_comb begin
    load_err_idx = '0;
    for (int i = 0; i < N_ERR; i++) begin
      load_err_idx = load_err_idx | ({ERR_W{grant[O_ERR+i]}} & ERR_W'(i));
    end
  end

  always_comb begin
    err_busy_clear = '0;
    if (free_valid_r && held_err_r[free_entry_r]) begin
      err_busy_clear[held_err_idx_r[free_entry_r]] = 1'b1;
    end
  end

  assign take_err = i_gen_take && out_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_err_r    <= 1'b0;
      err_busy_r   <= '0;
      held_err_r   <= '0;
      take_err_r   <= 1'b0;
      free_valid_r <= 1'b0;
    end else begin
      if (load) begin
        out_valid_r <= 1'b1;
        out_err_r   <= |err_busy_set;
      end
      if (i_gen_take) begin
        out_valid_r <= 1'b0;
        out_err_r   <= 1'b0;
      end
      err_busy_r   <= (err_busy_r & ~err_busy_clear) | err_busy_set;
      take_err_r   <= take_err;
      free_valid_r <= i_free_valid;
      if (free_valid_r) begin
        held_err_r[free_entry_r] <= 1'b0;
      end
      if (take_err_r) begin
        held_err_r[take_entry_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_r         <= named;
      out_err_idx_r <= load_err_idx;
    end
    take_entry_r   <= entry_t'(i_take_hid);
    take_err_idx_r <= out_err_idx_r;
    free_entry_r   <= entry_t'(i_free_hid);
    if (take_err_r) begin
      held_err_idx_r[take_entry_r] <= take_err_idx_r;
    end
  end

  assign o_gen_valid = out_valid_r;
  assign o_gen       = out_r;

  // Assertions
  a_hids_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_err |-> i_take_hid < hid_t'(LOCAL_ENTRIES))
      and (i_free_valid |-> i_free_hid < hid_t'(LOCAL_ENTRIES)));

  a_busy_error_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_busy_set & err_busy_r) == '0);

  a_no_upstream_nak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_nak_req[0]);

  a_take_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen_take |-> o_gen_valid);

  a_grant_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> pending_r[grant_idx]);

  a_gen_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gen_valid && !i_gen_take |=> o_gen_valid && $stable(
      o_gen
  ));

endmodule
