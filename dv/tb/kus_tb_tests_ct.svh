// Top-level cut-through corner cases

// Queue one 512-byte write from a port to the host and return its testbench id
function int queue_long_write(int src, int index, output string key, output int frame_dw);
  kus_tlp tlp;
  byte unsigned bytes[$];
  node[src].write_mem(node[0].slice_base(src, 0) + 64'(512 * (index % 128)), 128, 0);
  tlp = agent[src].dl.tx_queue[agent[src].dl.tx_queue.size()-1];
  kus_tb_env::tlp_bytes(tlp, bytes);
  key = kus_tb_e2e::key_of(tlp.header(), bytes);
  frame_dw = tlp.frame_dw();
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

// Check the nullified copies that port 0's partner received since a count: each must run to the
// declared length of the write's frame
function int check_nullified(int trial, int count_before, int frame_dw);
  int copies = agent[0].dl.nullified_received - count_before;
  for (int i = agent[0].dl.nullified_len_dw.size() - copies;
       i < agent[0].dl.nullified_len_dw.size(); i++) begin
    if (agent[0].dl.nullified_len_dw[i] != frame_dw) begin
      kus_tb_log::error($sformatf("trial %0d: nullified copy of %0d DW, the write's frame has %0d",
                                  trial, agent[0].dl.nullified_len_dw[i], frame_dw));
    end
  end
  return copies;
endfunction

// The source link drops in the middle of a 512-byte write to port 0 (+case=drop), or the write
// ends with a bad LCRC after its header waited behind a stalled port 0 (+case=badlcrc). +src picks
// the source port, the modes of +modes set its width and +speed its link speed (1 to 5 for 2.5 to
// 32 GT/s), at which its PHY hands over the write. +expect=ct asks that some trial cut a write
// whose copy had started, +expect=store that no copy ever starts before its write has arrived.
// Each trial moves the event by one cycle.
task automatic test_ct_corner();
  string which;
  string expect_mode;
  int src;
  int speed;
  int trials;
  int arrival;
  int frame_dw;
  int copies = 0;
  int cut = 0;
  int corner = 0;
  int delivered_bad = 0;
  int whole_lost = 0;
  if (!$value$plusargs("case=%s", which)) which = "drop";
  if (!$value$plusargs("src=%d", src)) src = 1;
  if (!$value$plusargs("speed=%d", speed)) speed = 5;
  if (!$value$plusargs("expect=%s", expect_mode)) expect_mode = "";

  // Train the source at the chosen speed and hand its packets over at that link rate
  phy[src].card_speed = speed;
  phy[src].rx_paced = 1;
  bring_up_modes();
  wait_idle();

  // Sweep the event over the arrival of the write and a few cycles past it. A drop sweeps 28
  // cycles further, while the write's last beats are still in the receive path and its copy can
  // have started, and then takes three offsets well past them.
  arrival = (1000 * 4 * 136 + phy[src].rate_milli() - 1) / phy[src].rate_milli();
  trials = arrival + 4;
  if (which == "drop") trials += 28 + 3;
  kus_tb_log::info($sformatf({"%s from port %0d (x%0d at speed %0d, a 512-byte write arrives in ",
                              "%0d cycles) to port 0 (x%0d), %0d trials"}, which, src,
                             phy[src].lanes, phy[src].speed, arrival, phy[0].lanes, trials));

  // Unloaded write: how early its copy starts against the arrival of its last segment. A copy that
  // ran out of cells would reach port 0 nullified before the good one.
  begin
    string key;
    int nullified_before = agent[0].dl.nullified_received;
    int id = queue_long_write(src, 200, key, frame_dw);
    longint first_out;
    node[0].log_order = 1;
    node[0].order_log.delete();
    wait_idle();
    first_out = (node[0].order_log.size() > 0) ? node[0].order_log[0].first_cycle : -1;
    kus_tb_log::info($sformatf({"unloaded 512-byte write from port %0d: first segment in at %0d, ",
                                "out at %0d, %0d cycles later, %0d nullified copies"},
                               src, agent[src].start_cycle[id], first_out,
                               first_out - agent[src].start_cycle[id],
                               agent[0].dl.nullified_received - nullified_before));
    if (agent[0].dl.nullified_received != nullified_before) begin
      kus_tb_log::error("the copy of an unloaded write ran out of cells and was sent again");
    end
    node[0].log_order = 0;
    node[0].order_log.delete();
  end

  // Each offset twice: with the reset CT_MARGIN of 1 and with 0
  for (int t = 0; t < 2 * trials; t++) begin
    string key;
    int id;
    int trial_copies;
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
      id = queue_long_write(src, t, key, frame_dw);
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
      trial_copies = check_nullified(t, nullified_before, frame_dw);
      if (!truncated && !(e2e.delivered.exists(key) && e2e.delivered[key] != 0)) begin
        whole_lost++;
        // A write whose last segment went in well before its link dropped had fully arrived
        if (drop_at - arrived >= 16) begin
          kus_tb_log::error($sformatf({"trial %0d: a write that had fully arrived %0d cycles ",
                                       "before its link dropped was not forwarded"}, t,
                                      drop_at - arrived));
        end
      end
      // The copy of a write that its link drop cut at the ingress is nullified, and the write is
      // not forwarded, whether or not its last beat had left the PHY
      if (trial_copies > 0 && !(e2e.delivered.exists(key) && e2e.delivered[key] != 0)) corner++;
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
      id = queue_long_write(src, t, key, frame_dw);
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
      trial_copies = check_nullified(t, nullified_before, frame_dw);
      if (truncated) cut++;
      if (trial_copies > 0) corner++;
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
                               trial_copies, node[0].writes_seen - writes_before));
    copies += trial_copies;
  end

  $display("%s", $sformatf({"CUT_THROUGH %s port %0d x%0d speed %0d: %0d trials mid-packet, ",
                            "%0d nullified copies at port 0, %0d trials with a nullified copy"},
                           which, src, phy[src].lanes, phy[src].speed, cut, copies, corner));
  if (which == "drop") begin
    kus_tb_log::info($sformatf("%0d writes whose last segment arrived before the drop were not delivered",
                               whole_lost));
  end
  apb.write(16'h0010, en_acs ? 32'h0000_0107 : 32'h0000_0101);
  if (cut == 0) kus_tb_log::error("no trial hit the write in mid-packet");
  if (expect_mode == "ct" && corner == 0) begin
    kus_tb_log::error("no trial cut a write whose copy had started, so the corner case was not reached");
  end
  if (expect_mode == "store" && copies != 0) begin
    kus_tb_log::error($sformatf("%0d copies started before their write had arrived", copies));
  end
  check_credits_shares();
endtask
