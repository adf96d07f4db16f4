// Ingress buffer internal types
package kus_ing_pkg;

  import kus_pkg::*;

  localparam int ING_LANES = 4;
  localparam int TC_ENTRIES = 32;
  localparam int TC_W = $clog2(TC_ENTRIES);
  localparam int CELL_QUEUE_DEPTH = 8;
  localparam int SHOW_DEPTH = 8;
  localparam int BAD_DEPTH = 8;
  localparam int HELD_DEPTH = 8;
  localparam int DCR_W = 9;
  localparam int PFX_D_W = 11;

  typedef logic [3:0] cell_idx_t;
  typedef logic [4:0] cell_cnt_t;
  typedef logic [TC_W-1:0] tc_t;

  // TLP that starts in a beat, by its start lane
  typedef struct packed {
    logic valid;
    slot_t slot;
    tlp_hdr_t hdr;
    cls_e cls;
    logic [DCR_W-1:0] dcr;
    pay_dw_t pay;
    cell_cnt_t ncells;
    logic malformed;
    logic multi;
    logic end_null;
    logic end_bad;
    cell_cnt_t cells_total;
    logic cand;
    logic [2:0] pfx_h;
    logic [PFX_D_W-1:0] pfx_d;
  } ing_tlp_t;

  // Payload cell realigned from the frame
  typedef struct packed {
    logic valid;
    cell_idx_t idx;
    logic [SEG_BITS-1:0] data;
  } ing_cell_t;

  // Segment lane after parsing
  typedef struct packed {
    logic valid;
    slot_t slot;
    logic own_new;
    logic [1:0] own_lane;
    ing_cell_t [1:0] piece;
    logic end_valid;
    logic end_null;
    logic end_bad;
    cell_cnt_t end_cells;
    logic dig_valid;
    logic [31:0] dig;
  } ing_lane_t;

  // Cell waiting for its bank
  typedef struct packed {
    tc_t tc;
    cell_idx_t idx;
    logic [SEG_BITS-1:0] data;
  } ing_cellq_t;

  // Cell written, reported to the tracker
  typedef struct packed {
    logic valid;
    tc_t tc;
    cell_idx_t idx;
    cell_t number;
  } ing_cell_done_t;

  // Release information kept per header entry
  typedef struct packed {
    slot_t slot;
    cls_e cls;
    logic counted;
    logic [5:0] dcr;
    cell_cnt_t ncells;
    cell_t [MAX_TLP_CELLS-1:0] cells;
  } ing_rel_t;

  // Credit event of one TLP
  typedef struct packed {
    logic valid;
    slot_t slot;
    cls_e cls;
    logic [DCR_W-1:0] dcr;
  } ing_cr_t;

  // Cells of a TLP of n cells starting at bank f that fall in bank b
  function automatic cell_cnt_t cells_in_bank(cell_cnt_t n, logic [1:0] f, logic [1:0] b);
    logic [1:0] offset;
    offset = b - f;
    return cell_cnt_t'(n[4:2]) + cell_cnt_t'({3'b0, offset} < {3'b0, n[1:0]});
  endfunction

endpackage
