// Crossbar and queue types
package kus_xbar_pkg;

  import kus_pkg::*;

  // Head of one queue as the crossbar sees it
  typedef struct packed {
    hid_t hid;
    segs_t segs;
    logic [7:0] data_cr;
    disp_e disp;
    logic t0_convert;
  } voq_head_t;

  typedef voq_head_t [NUM_CLS-1:0] voq_path_heads_t;
  typedef voq_path_heads_t [NUM_DESTS-1:0] voq_slot_heads_t;
  typedef voq_slot_heads_t [STACK_SLOTS-1:0] voq_heads_t;

  typedef logic [STACK_SLOTS-1:0][NUM_DESTS-1:0][NUM_CLS-1:0] voq_head_valid_t;

  // Transfers open at once per crossbar source and kus_voq instance
  localparam int XFER_OPEN_MAX = 8;

  // End of a crossbar transfer
  typedef enum logic [1:0] {
    XFER_COMMIT = 2'd0,
    XFER_DROP   = 2'd1,
    XFER_RETRY  = 2'd2
  } xfer_end_e;

  // TLP admitted into a crossbar source, or a marker that ends the source's burst toward a sink
  typedef struct packed {
    logic marker;
    logic [1:0] sink;
    port_t port;
    slot_t slot;
    cls_e cls;
    hid_t hid;
    segs_t segs;
    logic [7:0] data_cr;
    disp_e disp;
    logic t0_convert;
    logic ct;
  } xb_adm_t;

  // End of a TLP in a crossbar source: the report toward the queues, the counts given back and the
  // segments refunded to the arbiter
  typedef struct packed {
    logic report;
    xfer_end_e result;
    port_t port;
    slot_t slot;
    segs_t segs;
    cls_e cls;
    logic rel_cr;
    logic [7:0] data_cr;
    segs_t rel_segs;
  } xb_end_t;

  // Staging buffer of a crossbar source
  localparam int XB_STAGE = 32;
  localparam int XB_POS_W = 8;
  typedef logic [XB_POS_W-1:0] xb_pos_t;

  // Posted sequence numbers on one path
  localparam int VOQ_SEQ_W = 12;
  typedef logic [VOQ_SEQ_W-1:0] voq_seq_t;

  // Queue node as stored in the node RAM and the head registers
  typedef struct packed {
    hid_t hid;
    slot_t slot;
    port_t dest;
    cls_e cls;
    segs_t segs;
    logic [7:0] data_cr;
    disp_e disp;
    logic t0_convert;
    logic ro;
    logic ido;
    logic [15:0] order_id;
    voq_seq_t seq;
    logic untracked;
    logic bcast;
    logic group;
  } voq_node_t;

  // Crossbar source and ingress slot of a port
  function automatic int xb_source_of(int port);
    if (port == 0) return 0;
    if (port <= 4) return 1;
    if (port <= 8) return 2;
    return LOCAL_SOURCE;
  endfunction

  function automatic int xb_slot_of(int port);
    if ((port == 0) || (port == LOCAL_PORT)) return 0;
    if (port <= 4) return port - 1;
    return port - 5;
  endfunction

  // Port of a crossbar source's ingress slot
  function automatic int xb_port_of(int source, int slot);
    if (source == 0) return 0;
    if (source == LOCAL_SOURCE) return LOCAL_PORT;
    return 4 * source - 3 + slot;
  endfunction

  // Smaller of two cell counts
  function automatic logic [4:0] xb_min5(logic [4:0] a, logic [4:0] b);
    return (a < b) ? a : b;
  endfunction

endpackage
