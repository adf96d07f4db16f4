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

// With +expect=ct_all the copy of an unloaded write must reach port 0 before the write's last DW
// has left the source's PHY, or no event can meet a copy in progress on both links
function void ct_check_reachable(string expect_mode, int copy_start, int copy_end, int margin);
  if (expect_mode == "ct_all" && !(copy_start >= 0 && copy_start < copy_end)) begin
    kus_tb_log::error($sformatf({"CT_MARGIN %0d: the copy of an unloaded write leaves port 0 %0d ",
                                 "cycles after the write's first beat, not before its last DW at ",
                                 "%0d, so no event can meet a copy in progress on both links"},
                                margin, copy_start, copy_end));
  end
endfunction

// Send one write unloaded and measure, from its first beat, when its copy reaches port 0's partner
// and when its last DW left the source's PHY
task automatic ct_unloaded_copy(int src, int index, output int copy_start, output int copy_end);
  string key;
  int nullified_before = agent[0].dl.nullified_received;
  int frame;
  int id = queue_long_write(src, index, key, frame);
  bit started;
  longint first_out;
  longint last_in = -1;
  copy_start = -1;
  copy_end = -1;
  node[0].log_order = 1;
  node[0].order_log.delete();
  wait_started(src, id, 2000, started);
  while (started && last_in < 0) begin
    wait_cycles(1);
    if (phy[src].rx_dws.size() == 0) last_in = cycle;
  end
  wait_idle();
  first_out = (node[0].order_log.size() > 0) ? node[0].order_log[0].first_cycle : -1;
  if (started && first_out >= 0) begin
    copy_start = int'(first_out - agent[src].start_cycle[id]);
    copy_end = int'(last_in - agent[src].start_cycle[id]);
  end
  kus_tb_log::info($sformatf({"unloaded 512-byte write from port %0d: first segment in at %0d, ",
                              "last at %0d, out at %0d, %0d cycles after the first in, %0d ",
                              "nullified copies"},
                             src, agent[src].start_cycle[id], last_in, first_out, copy_start,
                             agent[0].dl.nullified_received - nullified_before));
  if (agent[0].dl.nullified_received != nullified_before) begin
    kus_tb_log::error("the copy of an unloaded write ran out of cells and was sent again");
  end
  node[0].log_order = 0;
  node[0].order_log.delete();
endtask

// The source link drops in the middle of a 512-byte write to port 0 (+case=drop), or the write
// ends with a bad LCRC after its header waited behind a stalled port 0 (+case=badlcrc). +src picks
// the source port, the modes of +modes set its width and +speed its link speed (1 to 5 for 2.5 to
// 32 GT/s), at which its PHY hands over the write. Port 0 trains at +dst_speed, by default the
// source's speed. +paced_any_dw lets the source's PHY start a TLP at any DW. +expect=ct asks that
// some trial cut a write whose copy had started, +expect=ct_all that the copy of an unloaded write
// start at port 0 before the write has fully left the source's PHY and that every trial whose
// event falls between the two reach the corner, and +expect=store that no copy ever starts before
// its write has arrived. Each trial moves the event by one cycle.
task automatic test_ct_corner();
  string which;
  string expect_mode;
  int src;
  int speed;
  int dst_speed;
  int trials;
  int arrival;
  int frame_dw;
  int copies = 0;
  int cut = 0;
  int corner = 0;
  int in_window = 0;
  int missed = 0;
  int delivered_bad = 0;
  int whole_lost = 0;
  int copy_start = -1;
  int copy_end = -1;
  if (!$value$plusargs("case=%s", which)) which = "drop";
  if (!$value$plusargs("src=%d", src)) src = 1;
  if (!$value$plusargs("speed=%d", speed)) speed = 5;
  if (!$value$plusargs("dst_speed=%d", dst_speed)) dst_speed = speed;
  if (!$value$plusargs("expect=%s", expect_mode)) expect_mode = "";

  // Train the source and port 0 at the chosen speeds and hand the source's packets over at its
  // link rate
  phy[src].card_speed = speed;
  phy[0].card_speed = dst_speed;
  phy[src].rx_paced = 1;
  phy[src].rx_paced_any_dw = $test$plusargs("paced_any_dw");
  bring_up_modes();
  wait_idle();

  // Sweep the event over the arrival of the write and a few cycles past it. A drop sweeps 28
  // cycles further, while the write's last beats are still in the receive path and its copy can
  // have started, and then takes three offsets well past them.
  arrival = (1000 * 4 * 136 + phy[src].rate_milli() - 1) / phy[src].rate_milli();
  trials = arrival + 4;
  if (which == "drop") trials += 28 + 3;
  kus_tb_log::info($sformatf({"%s from port %0d (x%0d at speed %0d, a 512-byte write arrives in ",
                              "%0d cycles) to port 0 (x%0d at speed %0d), %0d trials%s"}, which,
                             src, phy[src].lanes, phy[src].speed, arrival, phy[0].lanes,
                             phy[0].speed, trials,
                             phy[src].rx_paced_any_dw ? ", TLPs starting at any DW" : ""));

  // Unloaded write at the reset CT_MARGIN of 1
  ct_unloaded_copy(src, 200, copy_start, copy_end);
  ct_check_reachable(expect_mode, copy_start, copy_end, 1);

  // Acknowledge every accepted TLP at once, so that the source's partner sees which writes the
  // data link layer had accepted when its link dropped
  if (which == "drop") apb.write(16'h0024, 32'd1);

  // Each offset twice: with the reset CT_MARGIN of 1 and with 0
  for (int t = 0; t < 2 * trials; t++) begin
    string key;
    int id;
    int trial_copies;
    bit started;
    bit truncated;
    bit reached;
    bit copy_before;
    bit window;
    int nullified_before;
    int writes_before;
    int offset = t % trials;
    longint arrived = -1;
    longint drop_at = -1;
    longint began;
    bit acked;
    bit delivered;
    // The last three drops fall well after the write has fully arrived
    if (which == "drop" && offset >= trials - 3) offset = 8 * (offset - trials + 5) + trials;
    if (t == trials) begin
      apb.write(16'h0010, 32'h0000_0007);
      kus_tb_log::info("CT_MARGIN 0");
      ct_unloaded_copy(src, 201, copy_start, copy_end);
      ct_check_reachable(expect_mode, copy_start, copy_end, 0);
    end
    nullified_before = agent[0].dl.nullified_received;
    writes_before = node[0].writes_seen;

    if (which == "drop") begin
      // Drop the source link t cycles after the write started toward the switch
      id = queue_long_write(src, t, key, frame_dw);
      wait_started(src, id, 2000, started);
      if (!started) begin
        kus_tb_log::error($sformatf("trial %0d: the write never started", t));
        break;
      end
      began = agent[src].start_cycle[id];
      for (int k = 0; k < offset; k++) begin
        if (arrived < 0 && phy[src].rx_dws.size() == 0) arrived = cycle;
        wait_cycles(1);
      end
      if (arrived < 0 && phy[src].rx_dws.size() == 0) arrived = cycle;
      truncated = phy[src].rx_dws.size() > 0;
      drop_at = cycle;
      copy_before = agent[0].tlp_frame_first >= began && agent[0].tlp_frame_first <= drop_at;
      acked = !agent[src].sent_tlps.exists(id);
      phy[src].card_enable = 0;
      wait_cycles(300);
      phy[src].card_enable = 1;
      wait_active('{src});
      wait_idle(40000);
      trial_copies = check_nullified(t, nullified_before, frame_dw);
      delivered = e2e.delivered.exists(key) && e2e.delivered[key] != 0;

      // A write is received once the data link layer accepts it, which the Ack shows. One the
      // switch acknowledged before the drop must be forwarded. One still in the receive path
      // at DL_Down is arriving and is aborted, even after its last DW has left the PHY.
      if (acked && !delivered) begin
        kus_tb_log::error($sformatf({"trial %0d: a write acknowledged before its link dropped ",
                                     "was not forwarded"}, t));
      end
      if (!truncated && !delivered) begin
        whole_lost++;
        kus_tb_log::info($sformatf({"trial %0d: write not acknowledged and not forwarded, its ",
                                    "last DW left the PHY %0d cycles before the drop"}, t,
                                   drop_at - arrived));
      end
      // The copy of a write that its link drop cut at the ingress is nullified, and the write is
      // not forwarded, whether or not its last beat had left the PHY
      reached = trial_copies > 0 && !delivered;
      if (truncated) begin
        cut++;
        if (delivered) begin
          kus_tb_log::error($sformatf("trial %0d: a write cut short by its link drop was delivered",
                                      t));
          delivered_bad++;
        end
        // A copy that had started at port 0 before the drop cut its write must end nullified
        if (copy_before && trial_copies == 0) begin
          kus_tb_log::error($sformatf({"trial %0d: a copy in progress at the drop of its source ",
                                       "did not leave nullified"}, t));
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
      reached = trial_copies > 0;
      if (truncated) cut++;
      // The replay brings the good copy exactly once
      if (!e2e.delivered.exists(key) || e2e.delivered[key] != 1) begin
        kus_tb_log::error($sformatf("trial %0d: the write was delivered %0d times after its replay",
                                    t, e2e.delivered.exists(key) ? e2e.delivered[key] : 0));
        delivered_bad++;
      end
    end
    if (reached) corner++;

    // Every trial whose event falls after the unloaded copy had started and before the write had
    // arrived must reach the corner
    window = copy_start >= 0 && offset >= copy_start && offset < copy_end;
    if (window) begin
      in_window++;
      if (expect_mode == "ct_all" && !reached) begin
        missed++;
        kus_tb_log::error($sformatf({"trial %0d: event %0d cycles after the write's first beat, ",
                                     "inside the copy's window (%0d to %0d), reached no ",
                                     "nullified copy"}, t, offset, copy_start, copy_end - 1));
      end
    end
    kus_tb_log::info($sformatf({"trial %0d: event %0d cycles after the start, %s, ",
                                "%0d nullified copies at port 0, %0d writes delivered there%s"},
                               t, offset, truncated ? "mid-packet" : "after the last segment",
                               trial_copies, node[0].writes_seen - writes_before,
                               reached ? ", corner reached" : ""));
    copies += trial_copies;
  end

  $display("%s", $sformatf({"CUT_THROUGH %s port %0d x%0d speed %0d to port 0 speed %0d: %0d ",
                            "trials mid-packet, %0d nullified copies at port 0, %0d trials with ",
                            "a nullified copy, %0d of %0d trials in the copy's window missed it"},
                           which, src, phy[src].lanes, phy[src].speed, phy[0].speed, cut, copies,
                           corner, missed, in_window));
  if (which == "drop") begin
    kus_tb_log::info($sformatf({"%0d writes whose last segment left the PHY before the drop ",
                                "were neither acknowledged nor delivered"}, whole_lost));
  end
  apb.write(16'h0010, en_acs ? 32'h0000_0107 : 32'h0000_0101);
  apb.write(16'h0024, 32'd60);
  if (cut == 0) kus_tb_log::error("no trial hit the write in mid-packet");
  if ((expect_mode == "ct" || expect_mode == "ct_all") && corner == 0) begin
    kus_tb_log::error("no trial cut a write whose copy had started, so the corner case was not reached");
  end
  if (expect_mode == "store" && copies != 0) begin
    kus_tb_log::error($sformatf("%0d copies started before their write had arrived", copies));
  end
  check_credits_shares();
endtask
