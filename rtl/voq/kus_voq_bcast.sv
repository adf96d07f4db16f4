// Broadcast copies and releases of kus_voq

module kus_voq_bcast
  import kus_pkg::*;
  import kus_xbar_pkg::*;
#(
    parameter int HDR_ENTRIES = HDR_ENTRIES_MAX,
    parameter int NODE_W = 10
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [NUM_DESTS-1:0] i_flush,
    // broadcast decision in the stage register
    input  hid_t                      i_hid,
    input  logic                      i_local_copy,
    input  logic                      i_start,
    input  logic                      i_append,
    input  logic                      i_spare_take,
    output logic                      o_active,
    output logic                      o_first,
    output logic                      o_none,
    output logic                      o_room,
    output logic                      o_last,
    output port_t                     o_dest,
    output logic      [NUM_DESTS-1:0] o_dest_sel,
    output logic                      o_group,
    output logic      [   NODE_W-1:0] o_spare_node,
    // nodes that leave for good: A from the crossbar end and the rollback, B from the walk and
    // the unlink, and a decision freed without being queued
    input  logic                      i_rel_a_valid,
    input  logic      [   NODE_W-1:0] i_rel_a_node,
    // Only the header entry and the broadcast fields of a released node are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  voq_node_t                 i_rel_a_info,
    input  voq_node_t                 i_rel_b_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_rel_b_valid,
    input  logic      [   NODE_W-1:0] i_rel_b_node,
    input  logic                      i_dec_free,
    output logic                      o_free_a_push,
    output hid_t                      o_free_a_hid,
    output logic                      o_free_b_push,
    output hid_t                      o_free_b_hid,
    // bad reports
    input  logic                      i_bad_eval,
    input  hid_t                      i_bad_hid,
    output logic                      o_bad_group_hit,
    output logic      [          1:0] o_group_bad
);

  localparam int SPARE_NODES = 16;
  localparam int SPARE_W = $clog2(SPARE_NODES + 1);
  localparam int PICK_W = $clog2(SPARE_NODES);
  localparam int BCAST_GROUPS = 2;
  localparam int BC_COPIES = NUM_DS_PORTS + 1;

  typedef logic [NODE_W-1:0] node_t;

  logic                    active_r;
  logic [   BC_COPIES-1:0] mask_r;
  logic                    group_r;
  logic                    first_r;
  logic [   BC_COPIES-1:0] mask_now;
  logic [             3:0] copies;
  logic                    group_free_found;
  logic                    group_free_idx;
  logic [BCAST_GROUPS-1:0] grp_valid_r;
  logic [BCAST_GROUPS-1:0] grp_bad_r;
  hid_t                    grp_hid_r        [BCAST_GROUPS];
  logic [             3:0] grp_count_r      [BCAST_GROUPS];
  logic [ SPARE_NODES-1:0] spare_free_r;
  logic [     SPARE_W-1:0] spare_count;
  logic [      PICK_W-1:0] spare_pick;
  logic                    bad_group_idx;

  // Copy i of a broadcast goes to downstream port i + 1, the last copy to the local port
  function automatic port_t copy_port(int i);
    return (i == NUM_DS_PORTS) ? port_t'(LOCAL_PORT) : port_t'(i + 1);
  endfunction

  function automatic logic [PICK_W-1:0] spare_index(node_t node);
    return PICK_W'(node - node_t'(HDR_ENTRIES));
  endfunction

  // Copies of a new broadcast, a free group and the next copy's port
  always_comb begin
    for (int i = 0; i < NUM_DS_PORTS; i++) begin
      mask_now[i] = !i_flush[i+1];
    end
    mask_now[NUM_DS_PORTS] = i_local_copy;
    copies = '0;
    for (int i = 0; i < BC_COPIES; i++) begin
      copies = copies + 4'(mask_now[i]);
    end
    group_free_found = 1'b0;
    group_free_idx   = 1'b0;
    for (int g = BCAST_GROUPS - 1; g >= 0; g--) begin
      if (!grp_valid_r[g]) begin
        group_free_found = 1'b1;
        group_free_idx   = 1'(g);
      end
    end
    o_dest = '0;
    for (int i = BC_COPIES - 1; i >= 0; i--) begin
      if (mask_r[i]) begin
        o_dest = copy_port(i);
      end
    end
  end

  // Port of the next copy, one-hot from the lowest copy still to go
  always_comb begin
    logic [BC_COPIES-1:0] lowest;
    lowest     = mask_r & (~mask_r + 1'b1);
    o_dest_sel = '0;
    for (int i = 0; i < BC_COPIES; i++) begin
      o_dest_sel[copy_port(i)] = lowest[i];
    end
  end

  // Count and pick the free spare nodes
  always_comb begin
    spare_count = '0;
    spare_pick  = '0;
    for (int i = 0; i < SPARE_NODES; i++) begin
      spare_count = spare_count + SPARE_W'(spare_free_r[i]);
    end
    for (int i = SPARE_NODES - 1; i >= 0; i--) begin
      if (spare_free_r[i]) begin
        spare_pick = PICK_W'(i);
      end
    end
  end

  assign o_active     = active_r;
  assign o_first      = first_r;
  assign o_none       = (mask_now == '0);
  assign o_room       = group_free_found && (SPARE_W'(copies) <= spare_count + 1'b1);
  assign o_last       = ($countones(mask_r) == 1);
  assign o_group      = group_r;
  assign o_spare_node = node_t'(HDR_ENTRIES) + node_t'(spare_pick);
  assign o_group_bad  = grp_bad_r;

  // Follow the copies of the broadcast in the stage register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      mask_r   <= '0;
      group_r  <= 1'b0;
      first_r  <= 1'b0;
    end else begin
      if (i_start) begin
        active_r <= 1'b1;
        mask_r   <= mask_now;
        group_r  <= group_free_idx;
        first_r  <= 1'b1;
      end else if (i_append) begin
        first_r <= 1'b0;
        for (int i = 0; i < BC_COPIES; i++) begin
          if (o_dest == copy_port(i)) begin
            mask_r[i] <= 1'b0;
          end
        end
        if (o_last) begin
          active_r <= 1'b0;
        end
      end
    end
  end

  // Broadcast groups and spare nodes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_valid_r  <= '0;
      grp_bad_r    <= '0;
      spare_free_r <= '1;
      for (int g = 0; g < BCAST_GROUPS; g++) begin
        grp_hid_r[g]   <= '0;
        grp_count_r[g] <= '0;
      end
    end else begin
      for (int g = 0; g < BCAST_GROUPS; g++) begin
        logic [3:0] count;
        count = grp_count_r[g];
        if (i_rel_a_valid && i_rel_a_info.bcast && (i_rel_a_info.group == 1'(g))) begin
          count = count - 1'b1;
        end
        if (i_rel_b_valid && i_rel_b_info.bcast && (i_rel_b_info.group == 1'(g))) begin
          count = count - 1'b1;
        end
        if (i_start && (group_free_idx == 1'(g))) begin
          grp_valid_r[g] <= 1'b1;
          grp_bad_r[g]   <= 1'b0;
          grp_hid_r[g]   <= i_hid;
          grp_count_r[g] <= copies;
        end else begin
          grp_count_r[g] <= count;
          if (grp_valid_r[g] && (count == '0)) begin
            grp_valid_r[g] <= 1'b0;
          end
          if (i_bad_eval && o_bad_group_hit && (bad_group_idx == 1'(g))) begin
            grp_bad_r[g] <= 1'b1;
          end
        end
      end
      if (i_spare_take) begin
        spare_free_r[spare_pick] <= 1'b0;
      end
      if (i_rel_a_valid && (i_rel_a_node >= node_t'(HDR_ENTRIES))) begin
        spare_free_r[spare_index(i_rel_a_node)] <= 1'b1;
      end
      if (i_rel_b_valid && (i_rel_b_node >= node_t'(HDR_ENTRIES))) begin
        spare_free_r[spare_index(i_rel_b_node)] <= 1'b1;
      end
    end
  end

  // Count broadcast copies and free the shared header entry with the last one
  always_comb begin
    logic [1:0] drop_count;
    logic       group_a;
    o_free_a_push = 1'b0;
    o_free_a_hid  = i_rel_a_info.hid;
    o_free_b_push = 1'b0;
    o_free_b_hid  = i_rel_b_info.hid;
    group_a       = i_rel_a_valid && i_rel_a_info.bcast;
    if (i_rel_a_valid && !i_rel_a_info.bcast) begin
      o_free_a_push = 1'b1;
    end
    if (i_rel_b_valid && !i_rel_b_info.bcast) begin
      o_free_b_push = 1'b1;
    end
    if (i_dec_free) begin
      o_free_b_push = 1'b1;
      o_free_b_hid  = i_hid;
    end
    for (int g = 0; g < BCAST_GROUPS; g++) begin
      drop_count = 2'(i_rel_a_valid && i_rel_a_info.bcast && (i_rel_a_info.group == 1'(g))) +
          2'(i_rel_b_valid && i_rel_b_info.bcast && (i_rel_b_info.group == 1'(g)));
      if ((drop_count != 2'd0) && (grp_count_r[g] == 4'(drop_count))) begin
        if (group_a && (i_rel_a_info.group == 1'(g))) begin
          o_free_a_push = 1'b1;
          o_free_a_hid  = grp_hid_r[g];
        end else begin
          o_free_b_push = 1'b1;
          o_free_b_hid  = grp_hid_r[g];
        end
      end
    end
  end

  // Find the group of a reported broadcast header
  always_comb begin
    o_bad_group_hit = 1'b0;
    bad_group_idx   = 1'b0;
    for (int g = 0; g < BCAST_GROUPS; g++) begin
      if (grp_valid_r[g] && (grp_hid_r[g] == i_bad_hid)) begin
        o_bad_group_hit = 1'b1;
        bad_group_idx   = 1'(g);
      end
    end
  end

  // Assertions
  a_spare_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spare_take |-> spare_free_r[spare_pick]);

  a_start_with_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> group_free_found);

endmodule
