// Routing pipeline types

package kus_route_pkg;
  import kus_pkg::*;

  // One bit per bridge
  typedef logic [NUM_PORTS-1:0] bridge_mask_t;

  // Request kinds after decode
  typedef enum logic [2:0] {
    KIND_MEM = 3'd0,
    KIND_IO = 3'd1,
    KIND_CFG0 = 3'd2,
    KIND_CFG1 = 3'd3,
    KIND_CPL = 3'd4,
    KIND_MSG_ID = 3'd5,
    KIND_MSG_IMPL = 3'd6,
    KIND_OTHER = 3'd7
  } kind_e;

  // Routing outcome before the port-state check
  typedef enum logic [2:0] {
    OUT_FWD = 3'd0,
    OUT_LOCAL = 3'd1,
    OUT_BCAST = 3'd2,
    OUT_UR = 3'd3,
    OUT_CA = 3'd4,
    OUT_UNEXP = 3'd5
  } outcome_e;

  // Fields carried unchanged to the decision
  typedef struct packed {
    hid_t hid;
    slot_t slot;
    cls_e cls;
    logic ro;
    logic ido;
    logic [15:0] order_id;
    logic [7:0] data_cr;
    segs_t segs;
    logic from_up;
    bridge_mask_t ing_mask;
    kind_e kind;
    logic [2:0] msg_rt;
    logic dev_nonzero;
    logic at_nonzero;
    logic addr_msg;
    logic locked;
    logic err_msg;
    logic sys_err_msg;
    logic pme_turn_off;
  } carry_t;

  // Stage 1: decoded header
  typedef struct packed {
    carry_t carry;
    logic [31:0] addr_hi;
    logic [31:0] addr_lo;
    logic [7:0] tgt_bus;
    logic [7:0] req_bus;
  } st1_t;

  // Stage 2: compares against one snapshot version
  typedef struct packed {
    carry_t carry;
    logic hi_zero;
    bridge_mask_t win_hi_gt_base;
    bridge_mask_t win_hi_eq_base;
    bridge_mask_t win_lo_ge_base;
    bridge_mask_t win_hi_lt_limit;
    bridge_mask_t win_hi_eq_limit;
    bridge_mask_t win_lo_le_limit;
    bridge_mask_t pref_hi_gt;
    bridge_mask_t pref_hi_eq_base;
    bridge_mask_t pref_lo_ge;
    bridge_mask_t pref_hi_lt;
    bridge_mask_t pref_hi_eq_limit;
    bridge_mask_t pref_lo_le;
    bridge_mask_t tgt_eq_sec;
    bridge_mask_t tgt_ge_sec;
    bridge_mask_t tgt_le_sub;
    logic tgt_eq_pri0;
    bridge_mask_t present;
    bridge_mask_t mem_en;
    bridge_mask_t io_en;
    bridge_mask_t ari_fwd;
    logic bm0;
    logic ing_bm;
    logic ing_req_ge_sec;
    logic ing_req_le_sub;
    logic ing_sv;
    logic ing_tb;
    logic ing_rr;
    logic ing_cr;
    logic ing_uf;
    logic serr_fwd;
  } st2_t;

  // Stage 3: per-bridge claims
  typedef struct packed {
    carry_t carry;
    bridge_mask_t addr_win;
    bridge_mask_t addr_claim;
    bridge_mask_t bus_sec;
    bridge_mask_t bus_range;
    logic tgt_eq_pri0;
    bridge_mask_t ari_fwd;
    logic bm0;
    logic ing_bm;
    logic ing_src_ok;
    logic ing_sv;
    logic ing_tb;
    logic ing_rr;
    logic ing_cr;
    logic ing_uf;
    logic serr_fwd;
  } st3_t;

  // Stage 4: outcome
  typedef struct packed {
    carry_t carry;
    outcome_e outcome;
    port_t dest;
    logic t0_convert;
  } st4_t;

endpackage
