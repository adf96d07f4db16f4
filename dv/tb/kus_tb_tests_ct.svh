// Top-level cut-through corner cases

// Queue one 512-byte write from a port to the host and return its testbench id
function int queue_long_write(int src, int index, output string key);
  kus_tlp tlp;
  byte unsigned bytes[$];
  node[src].write_mem(node[0].slice_base(src, 0) + 64'(512 * (index % 128)), 128, 0);
  tlp = agent[src].dl.tx_queue[agent[src].dl.tx_queue.size()-1];
  kus_tb_env::tlp_bytes(tlp, bytes);
  key = kus_tb_e2e::key_of(tlp.header(), bytes);
  return tlp.id;
endfunction

// Wait until the partner has put a TLP on the link, at most limit cycles
task automatic wait_started(int src, int id, int limit, output bit started);
  int waited = 0;
  started = 0;
  while (waited < limit) begin
    if (agent[src].start_cycle.exists(id)) begin
      started = 1;
      return;
    end
    wait_cycles(1);
    waited++;
  end
endtask

// The source link drops in the middle of a 512-byte write to port 0 (+case=drop), or the write
// ends with a bad LCRC after its header waited behind a stalled port 0 (+case=badlcrc). +src picks
// the source port; the modes of +modes set its width. Each trial moves the event by one cycle.
task automatic test_ct_corner();
  string which;
  int src;
  int trials;
  int copies = 0;
  int cut = 0;
  int delivered_bad = 0;
  int whole_lost = 0;
  if (!$value$plusargs("case=%s", which)) which = "drop";
  if (!$value$plusargs("src=%d", src)) src = 1;
  bring_up_modes();
  wait_idle();
  trials = (phy[src].lanes >= 16) ? 12 : 26;
  if (which == "drop") trials += 3;
  kus_tb_log::info($sformatf("%s from port %0d (x%0d) to port 0 (x%0d), %0d trials", which, src,
                             phy[src].lanes, phy[0].lanes, trials));

  // Unloaded write: how early its copy starts against the arrival of its last segment
  begin
    string key;
    int id = queue_long_write(src, 200, key);
    longint first_out;
    node[0].log_order = 1;
    node[0].order_log.delete();
    wait_idle();
    first_out = (node[0].order_log.size() > 0) ? node[0].order_log[0].first_cycle : -1;
    kus_tb_log::info($sformatf({"unloaded 512-byte write from port %0d: first segment in at %0d, ",
                                "out at %0d, %0d cycles later"},
                               src, agent[src].start_cycle[id], first_out,
                               first_out - agent[src].start_cycle[id]));
    node[0].log_order = 0;
    node[0].order_log.delete();
  end

  // Each offset twice: with the reset CT_MARGIN of 1 and with 0
  for (int t = 0; t < 2 * trials; t++) begin
    string key;
    int id;
    bit started;
    bit truncated;
    int nullified_before = agent[0].dl.nullified_received;
    int writes_before = node[0].writes_seen;
    int offset = t % trials;
    longint arrived = -1;
    longint drop_at = -1;
    // The last three drops fall well after the write has fully arrived
    if (which == "drop" && offset >= trials - 3) offset = 8 * (offset - trials + 5) + trials;
    if (t == trials) begin
      apb.write(16'h0010, 32'h0000_0007);
      kus_tb_log::info("CT_MARGIN 0");
    end

    if (which == "drop") begin
      // Drop the source link t cycles after the write started toward the switch
      id = queue_long_write(src, t, key);
      wait_started(src, id, 2000, started);
      if (!started) begin
        kus_tb_log::error($sformatf("trial %0d: the write never started", t));
        break;
      end
      for (int k = 0; k < offset; k++) begin
        if (arrived < 0 && phy[src].rx_dws.size() == 0) arrived = cycle;
        wait_cycles(1);
      end
      if (arrived < 0 && phy[src].rx_dws.size() == 0) arrived = cycle;
      truncated = phy[src].rx_dws.size() > 0;
      drop_at = cycle;
      phy[src].card_enable = 0;
      wait_cycles(300);
      phy[src].card_enable = 1;
      wait_active('{src});
      wait_idle(40000);
      if (!truncated && !(e2e.delivered.exists(key) && e2e.delivered[key] != 0)) begin
        whole_lost++;
        // A write whose last segment went in well before its link dropped had fully arrived
        if (drop_at - arrived >= 16) begin
          kus_tb_log::error($sformatf({"trial %0d: a write that had fully arrived %0d cycles ",
                                       "before its link dropped was not forwarded"}, t,
                                      drop_at - arrived));
        end
      end
      if (truncated) begin
        cut++;
        if (e2e.delivered.exists(key) && e2e.delivered[key] != 0) begin
          kus_tb_log::error($sformatf("trial %0d: a write cut short by its link drop was delivered",
                                      t));
          delivered_bad++;
        end
      end
    end else begin
      // Stall port 0, let the header queue, corrupt the LCRC and free port 0 t cycles later
      phy[0].ready_pct = 0;
      wait_cycles(20);
      agent[src].dl.corrupt_next_tlps = 1;
      id = queue_long_write(src, t, key);
      wait_started(src, id, 2000, started);
      if (!started) begin
        kus_tb_log::error($sformatf("trial %0d: the write never started", t));
        phy[0].ready_pct = 100;
        break;
      end
      wait_cycles(offset);
      truncated = phy[src].rx_dws.size() > 0;
      phy[0].ready_pct = 100;
      wait_idle(40000);
      if (truncated) cut++;
      // The replay brings the good copy exactly once
      if (!e2e.delivered.exists(key) || e2e.delivered[key] != 1) begin
        kus_tb_log::error($sformatf("trial %0d: the write was delivered %0d times after its replay",
                                    t, e2e.delivered.exists(key) ? e2e.delivered[key] : 0));
        delivered_bad++;
      end
    end
    kus_tb_log::info($sformatf({"trial %0d: event %0d cycles after the start, %s, ",
                                "%0d nullified copies at port 0, %0d writes delivered there"},
                               t, offset, truncated ? "mid-packet" : "after the last segment",
                               agent[0].dl.nullified_received - nullified_before,
                               node[0].writes_seen - writes_before));
    copies += agent[0].dl.nullified_received - nullified_before;
  end

  $display("CUT_THROUGH %s port %0d x%0d: %0d trials mid-packet, %0d nullified copies at port 0",
           which, src, phy[src].lanes, cut, copies);
  if (which == "drop") begin
    kus_tb_log::info($sformatf("%0d writes whose last segment arrived before the drop were not delivered",
                               whole_lost));
  end
  apb.write(16'h0010, en_acs ? 32'h0000_0107 : 32'h0000_0101);
  if (cut == 0) kus_tb_log::error("no trial hit the write in mid-packet");
  if (copies == 0 && phy[src].lanes >= 16) begin
    kus_tb_log::error("no trial started a cut-through copy, so the corner case was not reached");
  end
  check_credits_shares();
endtask
