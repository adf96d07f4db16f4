// Receive front end helpers
package kus_dll_rx_pkg;

  import kus_pkg::*;

  // Widest beat of the front end, in DWs
  localparam int RX_MAX_DWS = 4 * SEG_DWS;
  localparam int RX_RANK_W = $clog2(RX_MAX_DWS + 1);

  typedef logic [RX_MAX_DWS-1:0] rx_mask_t;
  typedef logic [RX_MAX_DWS-1:0][RX_RANK_W-1:0] rx_rank_t;
  typedef logic [RX_MAX_DWS-1:0][RX_MAX_DWS-1:0] rx_select_t;

  typedef struct packed {
    rx_mask_t seen;
    rx_mask_t null_end;
  } rx_end_t;

  // Select the DW of each rank: bit [slot][pos] is set where DW pos is valid and has rank slot.
  // Ranks are counts of valid DWs below, so every slot has at most one bit, and a DW with a rank
  // past the slots in use is simply not selected.
  function automatic rx_select_t rank_select(rx_mask_t valid, rx_rank_t rank);
    rx_select_t select;
    for (int slot = 0; slot < RX_MAX_DWS; slot++) begin
      for (int pos = 0; pos < RX_MAX_DWS; pos++) begin
        select[slot][pos] = valid[pos] && rank[pos] == RX_RANK_W'(slot);
      end
    end
    return select;
  endfunction

  // Find for every DW whether a frame ends at or above it, and the nullify bit of the first such
  // end. The scan doubles its span at each level, so its depth grows with the log of the width.
  function automatic rx_end_t end_scan(rx_mask_t eop, rx_mask_t nullify);
    rx_mask_t seen;
    rx_mask_t null_end;
    rx_mask_t seen_next;
    rx_mask_t null_next;
    seen     = eop;
    null_end = eop & nullify;
    for (int span = 1; span < RX_MAX_DWS; span = 2 * span) begin
      seen_next = seen;
      null_next = null_end;
      for (int pos = 0; pos + span < RX_MAX_DWS; pos++) begin
        seen_next[pos] = seen[pos] || seen[pos+span];
        null_next[pos] = seen[pos] ? null_end[pos] : null_end[pos+span];
      end
      seen     = seen_next;
      null_end = null_next;
    end
    return '{seen: seen, null_end: null_end};
  endfunction

endpackage
