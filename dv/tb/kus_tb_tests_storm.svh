// Receive storm tests

// Receive FIFO bound of doc/dll.rst for a slot of the given segments, in bytes
function automatic int storm_fifo_bound(int segs);
  case (segs)
    4: return 8098;
    2: return 4049;
    default: return 2025;
  endcase
endfunction

// One storm: TLPs of one frame size from src to dst, back to back at line rate, as many as the
// switch has advertised header credits for, while the egress of dst is stalled
task automatic storm_round(int src, int dst, int link_bytes);
  cls_e   cls;
  int     dws;
  int     data_each;
  longint hdr_left;
  longint data_left;
  int     count;
  int     first_id;
  longint span;
  real    rate_pct;
  int     peak_bytes;
  int     bound;
  kus_dl_ref dl = agent[src].dl;

  // Pick the TLP: a 3-DW read for 20 bytes, 3-DW writes of 1, 4 and 8 DW for the others
  case (link_bytes)
    20: begin
      cls = CLS_NP;
      dws = 1;
      data_each = 0;
    end
    24: begin
      cls = CLS_P;
      dws = 1;
      data_each = 1;
    end
    36: begin
      cls = CLS_P;
      dws = 4;
      data_each = 1;
    end
    default: begin
      cls = CLS_P;
      dws = 8;
      data_each = 2;
    end
  endcase
  hdr_left = dl.limit[cls].hdr - dl.consumed[cls].hdr;
  data_left = dl.limit[cls].data - dl.consumed[cls].data;
  count = int'(hdr_left);
  if (data_each > 0 && data_left / data_each < count) count = int'(data_left / data_each);
  if (cls == CLS_NP && count > 256) count = 256;
  kus_tb_log::info($sformatf("storm of %0d-byte TLPs from port %0d: %0d of %0d header credits",
                             link_bytes, src, count, hdr_left));
  if (count < 8) begin
    kus_tb_log::error($sformatf("port %0d offers only %0d header credits for the storm", src,
                                hdr_left));
    return;
  end

  // Stall the egress, then send every TLP back to back with no idle DW between them
  phy[dst].ready_pct = 0;
  phy[src].idle_pct = 0;
  phy[src].rx_fifo_peak = 0;
  wait_cycles(50);
  first_id = agent[src].next_id;
  for (int i = 0; i < count; i++) begin
    logic [63:0] addr = node[dst].slice_base(src, 0) + 64'(64 * i);
    while (!agent[src].queue_room()) wait_cycles(1);
    if (cls == CLS_NP) void'(node[src].read_mem(addr, dws, dst));
    else node[src].write_mem(addr, dws, dst);
  end
  while (dl.tx_queue.size() > 0 && dl.state == REF_ACTIVE) wait_cycles(1);
  wait_cycles(500);

  // Measure the rate from the first start to the last, with the DLLPs in between counted as lost
  span = 0;
  rate_pct = 0.0;
  if (agent[src].start_cycle.exists(first_id) && agent[src].start_cycle.exists(first_id + count - 1))
  begin
    span = agent[src].start_cycle[first_id+count-1] - agent[src].start_cycle[first_id];
  end
  if (span > 0) begin
    rate_pct = 100.0 * 1000.0 * real'((count - 1) * link_bytes) /
               (real'(phy[src].rate_milli()) * real'(span));
  end else begin
    kus_tb_log::error("the storm's TLPs were not all seen starting on the link");
  end

  // Report the FIFO peak against the bound
  peak_bytes = 4 * phy[src].rx_fifo_peak;
  bound = storm_fifo_bound(int'(phy[src].vif.slot_segs));
  $display("STORM x%0d %0d-byte TLPs: %0d sent in %0d cycles at %0.1f%% of line rate, FIFO peak %0d bytes (bound %0d)",
           4 * int'(phy[src].vif.slot_segs), link_bytes, count, span, rate_pct, peak_bytes,
           bound);
  if (peak_bytes > bound) begin
    kus_tb_log::error($sformatf("receive FIFO peak %0d bytes over the bound of %0d", peak_bytes,
                                bound));
  end

  // Drain, and find every TLP delivered once and every credit back
  phy[dst].ready_pct = 100;
  phy[src].idle_pct = 20;
  wait_idle(80000);
  check_credits_idle();
endtask

task automatic test_rx_storm();
  int sizes[$] = '{20, 24, 36, 52};
  bring_up_modes();
  wait_idle();
  foreach (sizes[i]) storm_round(1, 5, sizes[i]);
  check_fifo_lost_zero("after the storms");
endtask
