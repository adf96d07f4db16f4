// Replay, REPLAY_TIMER and REPLAY_NUM at the top level

// The specification gives no latency from an event to the link. A frame crosses the transmit
// pipeline in 16 cycles and 12 beats at the line rate, as the other timer rows allow, and the
// sender gets the transmit monitor's 64 cycles to act on an Ack or Nak.
localparam int REPLAY_PIPE_CYCLES = 16;
localparam int REPLAY_PIPE_BEATS = 12;
localparam int REPLAY_ACK_CYCLES = 64;
localparam int REPLAY_FRAME_DW = 128;
localparam int REPLAY_FRAME_SEGS = 17;
localparam int REPLAY_NEW_WRITES = 4;
localparam logic [31:0] REPLAY_ERR_ROLLOVER = 32'h0000_0004;
localparam logic [31:0] REPLAY_ERR_TIMEOUT = 32'h0000_0008;

// One TLP frame on the transmit stream: cycles of the beats holding its first and last segment
typedef struct {
  longint start;
  longint stop;
  int seq;
  int seg;
} replay_frame_t;

// What the watcher saw on the transmit stream of the port
int replay_port;
bit replay_watch_on;
replay_frame_t replay_frames[$];
longint replay_idle_cycle[$];
int replay_idle_segs[$];
longint replay_retrain_cycle;
longint replay_recovered_cycle;
int replay_stall_armed;
logic [63:0] replay_addrs[$];
int replay_allow;
int replay_count;

// Record every TLP frame and every ready beat with idle segments that the PHY of the port takes,
// the retrain request and the end of Recovery. With replay_stall_armed above 0, hold the
// transmit ready low for that many cycles after the beat that holds the next TLP start.
task automatic replay_watch(int port);
  kus_tb_phy ph = phy[port];
  int open = -1;
  replay_frames.delete();
  replay_idle_cycle.delete();
  replay_idle_segs.delete();
  replay_retrain_cycle = -1;
  replay_recovered_cycle = -1;
  replay_stall_armed = 0;
  replay_watch_on = 1;
  while (replay_watch_on) begin
    int width;
    int idle;
    wait_cycles(1);
    if (ph.vif.retrain === 1'b1 && replay_retrain_cycle < 0) replay_retrain_cycle = cycle;
    if (ph.vif.recovered === 1'b1 && replay_retrain_cycle >= 0 && replay_recovered_cycle < 0) begin
      replay_recovered_cycle = cycle;
    end
    if (ph.vif.tx_ready !== 1'b1) continue;
    width = int'(ph.vif.slot_segs);
    idle = 0;
    for (int j = 0; j < width; j++) begin
      seg_t seg = ph.vif.tx[j];
      if (seg.valid !== 1'b1) begin
        idle++;
        continue;
      end
      if (seg.sop && !seg.dllp) begin
        replay_frame_t frame;
        frame.start = cycle;
        frame.stop = -1;
        frame.seq = int'(seg.data[11:0]);
        frame.seg = j;
        replay_frames.push_back(frame);
        open = replay_frames.size() - 1;
        if (replay_stall_armed > 0) begin
          ph.tx_hold_until = cycle + 1 + replay_stall_armed;
          replay_stall_armed = 0;
        end
      end
      if (seg.eop && open >= 0 && !(seg.sop && seg.dllp)) begin
        replay_frames[open].stop = cycle;
        open = -1;
      end
    end
    if (idle > 0) begin
      replay_idle_cycle.push_back(cycle);
      replay_idle_segs.push_back(idle);
    end
  end
endtask

function automatic int replay_seq(int base, int offset);
  return (base + offset) & 12'hFFF;
endfunction

// Index of the first recorded start of a frame with a sequence number at or after a cycle
function automatic int replay_find(int seq, longint from);
  foreach (replay_frames[i]) begin
    if (replay_frames[i].start >= from && replay_frames[i].seq == seq) return i;
  end
  return -1;
endfunction

// Frames from index first on with consecutive sequence numbers, ending at the one of last
function automatic int replay_run(int first, int last);
  int count = 1;
  if (first < 0) return 0;
  while (first + count < replay_frames.size() && replay_frames[first+count-1].seq != last &&
         replay_frames[first+count].seq == replay_seq(replay_frames[first+count-1].seq, 1)) begin
    count++;
  end
  return count;
endfunction

// Idle segments of ready beats from the beat of one frame's start up to the beat of another's end
function automatic int replay_gaps(int first, int last);
  int total = 0;
  if (first < 0 || last < first || replay_frames[last].stop < 0) return -1;
  foreach (replay_idle_cycle[i]) begin
    if (replay_idle_cycle[i] >= replay_frames[first].start &&
        replay_idle_cycle[i] < replay_frames[last].stop) begin
      total += replay_idle_segs[i];
    end
  end
  return total;
endfunction

// Wait for a frame of seq to start at or after a cycle
task automatic replay_wait_start(int seq, longint from, int limit, output int index);
  int waited = 0;
  index = replay_find(seq, from);
  while (index < 0 && waited < limit) begin
    wait_cycles(1);
    waited++;
    index = replay_find(seq, from);
  end
endtask

// Wait until a recorded frame has ended
task automatic replay_wait_stop(int index, int limit);
  int waited = 0;
  while ((index >= replay_frames.size() || replay_frames[index].stop < 0) && waited < limit) begin
    wait_cycles(1);
    waited++;
  end
endtask

// Wait until count frames have been recorded
task automatic replay_wait_frames(int count, int limit, output bit seen);
  int waited = 0;
  while (replay_frames.size() < count && waited < limit) begin
    wait_cycles(1);
    waited++;
  end
  seen = replay_frames.size() >= count;
endtask

// Let the card send one Ack or Nak at Nak priority and return the cycle in which it went onto the
// receive stream
task automatic replay_acknak(bit nak, int seq, output longint when);
  kus_tb_agent card = agent[replay_port];
  int logged = card.acknak_cycles.size();
  int waited = 0;
  card.log_acknaks = 1;
  card.dl.inject_acknak(nak, seq_t'(seq));
  while (card.acknak_cycles.size() == logged && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  if (card.acknak_cycles.size() == logged) begin
    kus_tb_log::error($sformatf("the card of port %0d never sent its %s %0d", replay_port,
                                nak ? "Nak" : "Ack", seq));
    when = cycle;
  end else begin
    when = card.acknak_cycles[logged];
  end
  kus_tb_log::info($sformatf("card of port %0d sent %s %03h at cycle %0d", replay_port,
                             nak ? "Nak" : "Ack", seq, when));
endtask

// Queue count host writes of 512 bytes for the port, without waiting
task automatic replay_queue(int count);
  for (int i = 0; i < count; i++) begin
    logic [63:0] addr = node[replay_port].slice_base(0, 0) + 64'(512 * replay_addrs.size());
    while (!agent[0].queue_room()) wait_cycles(1);
    node[0].write_mem(addr, REPLAY_FRAME_DW, replay_port);
    replay_addrs.push_back(addr);
  end
endtask

// Queue count writes and wait until the card has received them all; first is the sequence number
// of the first
task automatic replay_send(int count, output int first);
  kus_dl_ref dl = agent[replay_port].dl;
  int waited = 0;
  first = int'(dl.next_rcv_seq);
  replay_queue(count);
  while (dl.next_rcv_seq != seq_t'(first + count) && waited < 20000 + 2000 * count) begin
    wait_cycles(1);
    waited++;
  end
  if (dl.next_rcv_seq != seq_t'(first + count)) begin
    kus_tb_log::error($sformatf("port %0d: the card received %0d of %0d writes from seq %03h",
                                replay_port, (int'(dl.next_rcv_seq) - first) & 12'hFFF, count,
                                first));
  end
endtask

// Cycles one 512-byte frame takes on the link, rounded up
function automatic int replay_frame_cycles();
  int segs = int'(phy[replay_port].vif.slot_segs);
  return (REPLAY_FRAME_SEGS * dll_beat_cycles(replay_port) + segs - 1) / segs;
endfunction

// Bring the switch up in the modes of +modes with the card of +port (default 1) trained at +lanes
// and +speed, and its transmit ready paced at the line rate with +paced=1. Frames are 512-byte
// writes, +count of them in a replay (40 at x16, 24 at x8, 12 at x4 and on a link of one or two
// lanes).
task automatic replay_setup(string what);
  int port;
  int lanes;
  int speed;
  int paced;
  int segs;
  if (!$value$plusargs("port=%d", port)) port = 1;
  replay_port = port;
  if ($value$plusargs("lanes=%d", lanes)) phy[port].card_lanes = lanes;
  if ($value$plusargs("speed=%d", speed)) phy[port].card_speed = speed;
  if (!$value$plusargs("paced=%d", paced)) paced = 0;
  bring_up_modes();
  wait_idle();
  phy[port].tx_paced = paced;
  phy[port].recovery_cycles = 200;
  segs = int'(phy[port].vif.slot_segs);
  if (!$value$plusargs("count=%d", replay_count)) begin
    if (phy[port].lanes <= 2) replay_count = 12;
    else replay_count = (segs == 4) ? 40 : ((segs == 2) ? 24 : 12);
  end
  replay_allow = REPLAY_PIPE_CYCLES + REPLAY_PIPE_BEATS * dll_beat_cycles(port);

  // Let the transmit monitor judge a replayed frame, which it sees only at its end, against the
  // Acks of its start, and let an Ack of every frame end a replay
  agent[port].mon.replay_latency = REPLAY_ACK_CYCLES + replay_allow + 2 * replay_frame_cycles();
  agent[port].mon.full_ack_ends_replay = 1;
  replay_addrs.delete();
  node[port].log_order = 1;
  node[port].order_log.delete();
  agent[port].log_acknaks = 1;
  agent[port].acknak_cycles.delete();
  agent[port].acknak_naks.delete();
  agent[port].acknak_seqs.delete();
  apb.write(err_status_addr(port), 32'hFFFF_FFFF);
  fork
    replay_watch(port);
  join_none
  wait_cycles(2);
  kus_tb_log::info($sformatf({"%s: port %0d at speed %0d x%0d in a slot of %0d segments, ready %s ",
                              "(a beat every %0d cycles), %0d frames of %0d segments (about %0d ",
                              "cycles each), pipeline allowance %0d cycles"}, what, port,
                             phy[port].speed, phy[port].lanes, segs,
                             paced ? "paced at the line rate" : "on the PHY's byte budget",
                             dll_beat_cycles(port), replay_count, REPLAY_FRAME_SEGS,
                             replay_frame_cycles(), replay_allow));
endtask

// Acknowledge everything, restore the registers, and find every write delivered once and in order
task automatic replay_finish();
  kus_tb_agent card = agent[replay_port];
  longint when;
  card.dl.skip_acks = 0;
  replay_acknak(0, (int'(card.dl.next_rcv_seq) - 1) & 12'hFFF, when);
  wait_idle(80000);
  replay_watch_on = 0;
  phy[replay_port].tx_paced = 0;
  card.mon.replay_latency = 64;
  card.mon.full_ack_ends_replay = 0;
  card.log_acknaks = 0;
  apb.write(DLL_REPLAY_TIMER, 900);
  if (node[replay_port].order_log.size() != replay_addrs.size()) begin
    kus_tb_log::error($sformatf("%0d writes delivered at port %0d, expected %0d",
                                node[replay_port].order_log.size(), replay_port,
                                replay_addrs.size()));
  end
  foreach (node[replay_port].order_log[i]) begin
    if (i >= replay_addrs.size()) break;
    if (hdr_addr(node[replay_port].order_log[i].hdr) != replay_addrs[i]) begin
      kus_tb_log::error($sformatf("write %0d delivered out of order at port %0d", i, replay_port));
      break;
    end
  end
  kus_tb_log::info($sformatf("port %0d: %0d writes delivered once and in order, card %s",
                             replay_port, node[replay_port].order_log.size(),
                             card.dl.summary()));
  check_credits_idle();
endtask

// One replay seen on the link: the frames from first_seq up to last_seq from its start on, in
// order and without an idle segment between them while the PHY is ready. Returns the index of
// its first frame and its frame count.
function automatic void replay_expect_run(string what, int start, int first_seq, int last_seq,
                                          bit whole, output int count);
  int want = ((last_seq - first_seq) & 12'hFFF) + 1;
  int gaps;
  count = replay_run(start, last_seq);
  if (start < 0) begin
    kus_tb_log::error($sformatf("%s: no frame of seq %03h on the link", what, first_seq));
    return;
  end
  gaps = replay_gaps(start, start + count - 1);
  $display("REPLAY_RUN %s: %0d frames seq %03h to %03h from cycle %0d to %0d, expected %0d%s, %0d idle segments between them (expected 0)",
           what, count, replay_frames[start].seq, replay_frames[start+count-1].seq,
           replay_frames[start].start, replay_frames[start+count-1].stop, want,
           whole ? "" : " or fewer", gaps);
  if (replay_frames[start].seq != first_seq) begin
    kus_tb_log::error($sformatf("%s: the replay starts with seq %03h, expected %03h", what,
                                replay_frames[start].seq, first_seq));
  end
  if (whole && count != want) begin
    kus_tb_log::error($sformatf("%s: %0d frames replayed from seq %03h in order, expected %0d up to %03h",
                                what, count, first_seq, want, last_seq));
  end
  if (gaps != 0) begin
    kus_tb_log::error($sformatf("%s: %0d idle segments in ready beats between replayed frames, expected them back to back",
                                what, gaps));
  end
endfunction

// New frames, with sequence numbers after newest, must all start after a cycle
function automatic void replay_expect_new_after(string what, int newest, longint after);
  int newer = 0;
  int early = 0;
  foreach (replay_frames[i]) begin
    int ahead = (replay_frames[i].seq - newest) & 12'hFFF;
    if (ahead >= 1 && ahead <= REPLAY_NEW_WRITES) begin
      newer++;
      if (replay_frames[i].start <= after) early++;
    end
  end
  $display("REPLAY_NEW %s: %0d new frames after seq %03h, %0d of them started by cycle %0d (expected none)",
           what, newer, newest, early, after);
  if (early > 0) begin
    kus_tb_log::error($sformatf("%s: %0d new TLPs started by cycle %0d, before the replay ended",
                                what, early, after));
  end
  if (newer < REPLAY_NEW_WRITES) begin
    kus_tb_log::error($sformatf("%s: %0d of %0d new TLPs sent after the replay", what, newer,
                                REPLAY_NEW_WRITES));
  end
endfunction

// REPLAYS of the port, read
task automatic replay_read_count(output int count);
  logic [31:0] data;
  apb.read(replay_count_addr(replay_port), data);
  count = int'(data[15:0]);
endtask

// A replay start must lie from earliest to latest
function automatic void replay_expect_time(string what, int index, longint earliest,
                                           longint latest);
  longint at = (index < 0) ? -1 : replay_frames[index].start;
  $display("REPLAY_TIME %s: replay started at cycle %0d, expected %0d to %0d", what, at, earliest,
           latest);
  if (index < 0) begin
    kus_tb_log::error($sformatf("%s: no replay, expected one from cycle %0d to %0d", what,
                                earliest, latest));
  end else if (at < earliest || at > latest) begin
    kus_tb_log::error($sformatf("%s: replay at cycle %0d, expected from %0d to %0d", what, at,
                                earliest, latest));
  end
endfunction

// REPLAY_TIMER from the cycle in which the PHY takes a TLP's last segment, held by a stalled PHY,
// and its restart by a replay's first TLP. Acks are withheld throughout. +limit sets REPLAY_TIMER,
// by default twice a replay plus four allowances and 200 cycles.
task automatic test_dll_replay_timer();
  kus_tb_agent card;
  int limit;
  int stall;
  int first;
  int index;
  int again;
  int third;
  int runs;
  int count_before;
  int count_after;
  longint when;
  longint earliest;
  logic [31:0] status;
  replay_setup("REPLAY_TIMER");
  card = agent[replay_port];
  if (!$value$plusargs("limit=%d", limit)) begin
    limit = 2 * replay_count * replay_frame_cycles() + 4 * replay_allow + 200;
  end
  stall = limit / 2;
  apb.write(DLL_REPLAY_TIMER, limit);
  card.dl.skip_acks = 1000000;
  kus_tb_log::info($sformatf("REPLAY_TIMER %0d, stalls of %0d cycles", limit, stall));

  // One write whose frame is stalled after its first beat: the timer starts at its last segment
  replay_read_count(count_before);
  replay_stall_armed = stall;
  replay_send(1, first);
  index = replay_find(first, 0);
  replay_wait_stop(index, 4 * limit);
  if (index < 0 || replay_frames[index].stop < 0) begin
    kus_tb_log::error("the stalled write never left the switch");
  end else begin
    $display("REPLAY_STALL seq %03h: first beat at cycle %0d, last segment taken at %0d after a stall of %0d cycles",
             first, replay_frames[index].start, replay_frames[index].stop, stall);
    if (replay_frames[index].stop - replay_frames[index].start < stall) begin
      kus_tb_log::error("the stall did not fall inside the frame");
    end

    // Its replay, stalled after the first beat of the replayed frame in the same way
    replay_stall_armed = stall;
    earliest = replay_frames[index].stop + limit;
    replay_wait_start(first, replay_frames[index].start + 1, 2 * limit + 4000, again);
    replay_expect_time("first replay of the stalled frame", again, earliest,
                       earliest + replay_allow);
    if (again >= 0) begin
      replay_wait_stop(again, 4 * limit);
      earliest = replay_frames[again].stop + limit;
      $display("REPLAY_STALL replayed seq %03h: first beat at cycle %0d, last segment at %0d",
               first, replay_frames[again].start, replay_frames[again].stop);
      if (replay_frames[again].stop - replay_frames[again].start < stall) begin
        kus_tb_log::error("the stall did not fall inside the replayed frame");
      end
      replay_wait_start(first, replay_frames[again].start + 1, 2 * limit + 4000, third);
      replay_expect_time("second replay, timed from the end of the first replayed frame", third,
                         earliest, earliest + replay_allow);
    end
  end
  replay_acknak(0, first, when);
  wait_cycles(200);
  replay_read_count(count_after);
  apb.read(err_status_addr(replay_port), status);
  apb.write(err_status_addr(replay_port), REPLAY_ERR_ROLLOVER | REPLAY_ERR_TIMEOUT);
  $display("REPLAY_COUNT stalled write: REPLAYS +%0d (expected 2), ERR_STATUS %08h", 
           16'(count_after - count_before), status);
  if (16'(count_after - count_before) != 2) begin
    kus_tb_log::error($sformatf("REPLAYS +%0d after two timer replays",
                                16'(count_after - count_before)));
  end
  if ((status & REPLAY_ERR_TIMEOUT) == 0 || (status & REPLAY_ERR_ROLLOVER) != 0) begin
    kus_tb_log::error($sformatf("ERR_STATUS %08h after two timer replays, expected REPLAY_TIMEOUT alone",
                                status));
  end

  // A batch: the timer runs from the first frame's end and later frames do not restart it
  replay_read_count(count_before);
  replay_send(replay_count, first);
  index = replay_find(first, 0);
  replay_wait_stop(index, limit);
  if (index < 0 || replay_frames[index].stop < 0) begin
    kus_tb_log::error("the batch never left the switch");
  end else begin
    int last_new;
    replay_wait_stop(index + replay_count - 1, limit);
    last_new = replay_find(replay_seq(first, replay_count - 1), replay_frames[index].start);
    earliest = replay_frames[index].stop + limit;
    $display("REPLAY_BATCH %0d frames from seq %03h: first ended at cycle %0d, last at %0d (%0d cycles later, allowance %0d)",
             replay_count, first, replay_frames[index].stop,
             (last_new < 0) ? -1 : replay_frames[last_new].stop,
             (last_new < 0) ? -1 : replay_frames[last_new].stop - replay_frames[index].stop,
             replay_allow);
    replay_wait_start(first, replay_frames[index].start + 1, 2 * limit + 4000, again);
    replay_expect_time("first replay of the batch", again, earliest, earliest + replay_allow);
    if (again >= 0) begin
      replay_wait_stop(again + replay_count - 1, 2 * limit);
      replay_expect_run("first replay of the batch", again, first,
                        replay_seq(first, replay_count - 1), 1, runs);
      // The replay's first TLP restarts the timer and later ones leave it running
      earliest = replay_frames[again].stop + limit;
      replay_wait_start(first, replay_frames[again].start + 1, 2 * limit + 4000, third);
      replay_expect_time("second replay of the batch, timed from the end of the first replayed frame",
                         third, earliest, earliest + replay_allow);
      if (third >= 0) begin
        replay_wait_stop(third + replay_count - 1, 2 * limit);
        replay_expect_run("second replay of the batch", third, first,
                          replay_seq(first, replay_count - 1), 1, runs);
      end
    end
  end
  replay_acknak(0, replay_seq(first, replay_count - 1), when);
  wait_cycles(200);
  replay_read_count(count_after);
  $display("REPLAY_COUNT batch: REPLAYS +%0d (expected 2)", 16'(count_after - count_before));
  if (16'(count_after - count_before) != 2) begin
    kus_tb_log::error($sformatf("REPLAYS +%0d after two timer replays of the batch",
                                16'(count_after - count_before)));
  end
  replay_finish();
endtask

// Start a replay of a batch with a Nak naming the frame before it. Returns the index of the
// replay's first frame.
task automatic replay_by_nak(int first, output int start, output longint when);
  replay_acknak(1, replay_seq(first, -1), when);
  replay_wait_start(first, when, 4000 + 20 * replay_allow, start);
  if (start < 0) kus_tb_log::error($sformatf("no replay after the Nak at cycle %0d", when));
endtask

// Wait for the frame at offset of the replay that starts at index start
task automatic replay_wait_offset(int start, int offset, output bit seen);
  replay_wait_frames(start + offset + 1, 4000 + 4 * replay_count * replay_frame_cycles(), seen);
  if (!seen) kus_tb_log::error($sformatf("frame %0d of the replay never started", offset));
endtask

// An Ack of every TLP early in a replay: the replay stops after the frame in progress, new TLPs
// follow it, and REPLAY_TIMER stops
task automatic test_dll_replay_ack_all();
  kus_tb_agent card;
  int first;
  int last;
  int start;
  int runs;
  int late = 0;
  int count_before;
  int count_after;
  int frame_cycles;
  int after_stop;
  bit seen;
  longint nak_cycle;
  longint ack_cycle;
  longint bound;
  replay_setup("Ack of every TLP in a replay");
  card = agent[replay_port];
  apb.write(DLL_REPLAY_TIMER, 40000);
  card.dl.skip_acks = 1000000;
  replay_read_count(count_before);
  replay_send(replay_count, first);
  last = replay_seq(first, replay_count - 1);
  start = replay_find(first, 0);
  replay_wait_stop(start + replay_count - 1, 4000);
  frame_cycles = int'((replay_frames[start+replay_count-1].stop - replay_frames[start].start) /
                      replay_count);

  // Nak, then the Ack of every TLP once the replay's second frame is on the link
  replay_by_nak(first, start, nak_cycle);
  if (start < 0) return;
  replay_wait_offset(start, 1, seen);
  replay_queue(REPLAY_NEW_WRITES);
  replay_acknak(0, last, ack_cycle);
  wait_cycles(2000 + 40 * replay_allow);

  // No replayed frame may start after the Ack's allowance
  bound = ack_cycle + REPLAY_ACK_CYCLES + replay_allow;
  runs = replay_run(start, last);
  for (int i = start; i < start + runs; i++) if (replay_frames[i].start > bound) late++;
  after_stop = (replay_count - 2) * frame_cycles - REPLAY_ACK_CYCLES - replay_allow;
  $display("REPLAY_ACK_ALL Nak at cycle %0d, replay from %0d, Ack of seq %03h at %0d: %0d of %0d frames replayed, the last starting at %0d; %0d started after cycle %0d (expected none); a whole replay would run about %0d cycles past that bound",
           nak_cycle, replay_frames[start].start, last, ack_cycle, runs, replay_count,
           replay_frames[start+runs-1].start, late, bound, after_stop);
  if (after_stop < 2 * frame_cycles) begin
    kus_tb_log::error($sformatf("corner not reached: a whole replay ends %0d cycles after the bound, under two frames",
                                after_stop));
  end
  replay_expect_run("replay stopped by the Ack", start, first, last, 0, runs);
  if (late > 0 || runs >= replay_count) begin
    kus_tb_log::error($sformatf("%0d of %0d frames replayed after an Ack of every TLP at cycle %0d, %0d of them after cycle %0d; expected the replay to stop after the frame in progress",
                                runs, replay_count, ack_cycle, late, bound));
  end
  if (replay_frames[start+runs-1].stop < 0) begin
    kus_tb_log::error("the frame in progress at the Ack was not finished");
  end
  replay_expect_new_after("after the stopped replay", last, replay_frames[start+runs-1].start);

  // Nothing is left unacknowledged, so REPLAY_TIMER is stopped even at a short limit
  begin
    int waited = 0;
    longint quiet_from;
    while (card.dl.next_rcv_seq != seq_t'(last + 1 + REPLAY_NEW_WRITES) && waited < 20000) begin
      wait_cycles(1);
      waited++;
    end
    replay_acknak(0, replay_seq(last, REPLAY_NEW_WRITES), ack_cycle);
    wait_cycles(REPLAY_ACK_CYCLES + replay_allow);
    apb.write(DLL_REPLAY_TIMER, 100);
    quiet_from = cycle;
    wait_cycles(1000);
    late = 0;
    foreach (replay_frames[i]) if (replay_frames[i].start >= quiet_from) late++;
    $display("REPLAY_ACK_ALL REPLAY_TIMER 100 with every TLP acknowledged: %0d frames in 1000 cycles (expected none)",
             late);
    if (late > 0) kus_tb_log::error($sformatf("%0d frames replayed with nothing unacknowledged", late));
  end
  replay_read_count(count_after);
  $display("REPLAY_COUNT Ack of every TLP: REPLAYS +%0d (expected 1)",
           16'(count_after - count_before));
  if (16'(count_after - count_before) != 1) begin
    kus_tb_log::error($sformatf("REPLAYS +%0d, expected 1 for the Nak",
                                16'(count_after - count_before)));
  end
  replay_finish();
endtask

// An Ack of part of the TLPs in mid-replay: the replay runs to its end and new TLPs wait for it,
// REPLAY_TIMER restarts at the Ack and REPLAY_NUM returns to 0, so three timer replays pass
// before the fourth expiry rolls REPLAY_NUM over and requests retraining
task automatic test_dll_replay_ack_part();
  kus_tb_agent card;
  int limit;
  int first;
  int last;
  int newest;
  int kept;
  int start;
  int runs;
  int count_before;
  int count_after;
  int timer_replays = 0;
  int index;
  bit seen;
  longint nak_cycle;
  longint ack_cycle;
  longint replay_end;
  longint when;
  logic [31:0] status;
  replay_setup("Ack of part of the TLPs in a replay");
  card = agent[replay_port];
  if (!$value$plusargs("limit=%d", limit)) begin
    limit = 3 * replay_count * replay_frame_cycles() + 4 * replay_allow + 400;
  end
  apb.write(DLL_REPLAY_TIMER, 40000);
  card.dl.skip_acks = 1000000;
  replay_read_count(count_before);
  replay_send(replay_count, first);
  last = replay_seq(first, replay_count - 1);
  newest = replay_seq(last, REPLAY_NEW_WRITES);
  kept = replay_seq(first, 3 * replay_count / 4 + 1);
  apb.write(DLL_REPLAY_TIMER, limit);

  // Nak, then an Ack of the first three quarters at the middle of the replay
  replay_by_nak(first, start, nak_cycle);
  if (start < 0) return;
  replay_wait_offset(start, replay_count / 2, seen);
  replay_queue(REPLAY_NEW_WRITES);
  replay_acknak(0, replay_seq(kept, -1), ack_cycle);
  replay_wait_stop(start + replay_count - 1, 4000 + 4 * replay_count * replay_frame_cycles());
  replay_expect_run("replay with an Ack of part of it", start, first, last, 1, runs);
  replay_end = replay_frames[start+runs-1].start;
  $display("REPLAY_ACK_PART Nak at cycle %0d, replay from %0d, Ack of seq %03h at %0d, replay ended at %0d with seq %03h",
           nak_cycle, replay_frames[start].start, replay_seq(kept, -1), ack_cycle,
           replay_frames[start+runs-1].stop, replay_frames[start+runs-1].seq);

  // The new TLPs follow the replay, and the timer, restarted by the Ack, replays from kept
  replay_wait_start(kept, replay_end + 1, 2 * limit + 4000, index);
  replay_expect_new_after("after the replay with an Ack of part of it", last, replay_end);
  replay_expect_time("first timer replay, timed from the Ack", index, ack_cycle + limit,
                     ack_cycle + REPLAY_ACK_CYCLES + limit + replay_allow);
  $display("REPLAY_ACK_PART the Ack came %0d cycles after the end of the first replayed frame, from which the timer had run",
           ack_cycle - replay_frames[start].stop);

  // Timer replays until the rollover's retrain request
  while (index >= 0 && replay_retrain_cycle < 0 && timer_replays < 6) begin
    timer_replays++;
    replay_wait_stop(index + ((newest - kept) & 12'hFFF), 4 * limit);
    replay_expect_run($sformatf("timer replay %0d", timer_replays), index, kept, newest, 1, runs);
    replay_wait_start(kept, replay_frames[index].start + 1, 2 * limit + 4000, index);
  end
  $display("REPLAY_ACK_PART %0d timer replays between the Ack and the retrain request at cycle %0d (expected 3)",
           timer_replays, replay_retrain_cycle);
  if (timer_replays != 3 || replay_retrain_cycle < 0) begin
    kus_tb_log::error($sformatf("%0d timer replays after the Ack of part of the TLPs, then %s; expected 3 and a rollover, since the Ack sets REPLAY_NUM to 0",
                                timer_replays,
                                (replay_retrain_cycle < 0) ? "no retrain request" : "the request"));
  end

  // After the retrain, one more replay from kept
  if (replay_retrain_cycle >= 0) begin
    int waited = 0;
    while (replay_recovered_cycle < 0 && waited < 4000) begin
      wait_cycles(1);
      waited++;
    end
    replay_wait_start(kept, replay_retrain_cycle, 4000 + 4 * limit, index);
    if (index >= 0 && replay_recovered_cycle >= 0 && replay_frames[index].start < replay_recovered_cycle)
    begin
      kus_tb_log::error($sformatf("replay at cycle %0d before the end of Recovery at %0d",
                                  replay_frames[index].start, replay_recovered_cycle));
    end
    replay_wait_stop(index + ((newest - kept) & 12'hFFF), 4 * limit);
    replay_expect_run("replay after the retrain", index, kept, newest, 1, runs);
  end
  apb.write(DLL_REPLAY_TIMER, 40000);
  replay_acknak(0, newest, when);
  wait_cycles(200);
  replay_read_count(count_after);
  apb.read(err_status_addr(replay_port), status);
  $display("REPLAY_COUNT Ack of part of the TLPs: REPLAYS +%0d (expected 5), ERR_STATUS %08h",
           16'(count_after - count_before), status);
  if (16'(count_after - count_before) != 5) begin
    kus_tb_log::error($sformatf("REPLAYS +%0d, expected 5: the Nak's, three by the timer and one after the retrain",
                                16'(count_after - count_before)));
  end
  if ((status & REPLAY_ERR_ROLLOVER) == 0 || (status & REPLAY_ERR_TIMEOUT) == 0) begin
    kus_tb_log::error($sformatf("ERR_STATUS %08h without REPLAY_ROLLOVER or REPLAY_TIMEOUT", status));
  end
  apb.write(err_status_addr(replay_port), REPLAY_ERR_ROLLOVER | REPLAY_ERR_TIMEOUT);
  replay_finish();
endtask

// Naks in mid-replay: each replay runs to its end, and one more replay of every unacknowledged
// TLP follows it. The first purges a quarter of the frames, the second none. New TLPs wait for
// the last replay.
task automatic test_dll_replay_nak();
  kus_tb_agent card;
  int first;
  int last;
  int kept;
  int start;
  int second;
  int third;
  int runs;
  int extra = 0;
  int count_before;
  int count_after;
  bit seen;
  longint nak_cycle;
  longint when;
  longint replay_end;
  replay_setup("Nak in a replay");
  card = agent[replay_port];
  apb.write(DLL_REPLAY_TIMER, 40000);
  card.dl.skip_acks = 1000000;
  replay_read_count(count_before);
  replay_send(replay_count, first);
  last = replay_seq(first, replay_count - 1);
  kept = replay_seq(first, replay_count / 4);

  // A Nak in the middle of the Nak's replay, purging up to kept-1
  replay_by_nak(first, start, nak_cycle);
  if (start < 0) return;
  replay_wait_offset(start, replay_count / 2, seen);
  replay_queue(REPLAY_NEW_WRITES);
  replay_acknak(1, replay_seq(kept, -1), when);
  replay_wait_stop(start + replay_count - 1, 4000 + 4 * replay_count * replay_frame_cycles());
  replay_expect_run("replay with a Nak in its middle", start, first, last, 1, runs);
  replay_end = replay_frames[start+runs-1].start;
  replay_wait_start(kept, replay_end + 1, 4000 + 20 * replay_allow, second);
  if (second >= 0 && second != start + runs) begin
    kus_tb_log::error($sformatf("%0d frames between the end of the replay and the one the Nak asked for",
                                second - start - runs));
  end

  // A Nak in the middle of that one, purging nothing
  if (second >= 0) begin
    replay_wait_offset(second, (replay_count - replay_count / 4) / 2, seen);
    replay_acknak(1, replay_seq(kept, -1), when);
    replay_wait_stop(second + ((last - kept) & 12'hFFF), 4000 + 4 * replay_count * replay_frame_cycles());
    replay_expect_run("replay after the first Nak", second, kept, last, 1, runs);
    replay_end = replay_frames[second+runs-1].start;
    replay_wait_start(kept, replay_end + 1, 4000 + 20 * replay_allow, third);
    if (third >= 0 && third != second + runs) begin
      kus_tb_log::error($sformatf("%0d frames between the end of the replay and the one the second Nak asked for",
                                  third - second - runs));
    end
    if (third < 0) kus_tb_log::error("no replay after the second Nak in a replay");
    else begin
      replay_wait_stop(third + ((last - kept) & 12'hFFF), 4000 + 4 * replay_count * replay_frame_cycles());
      replay_expect_run("replay after the second Nak", third, kept, last, 1, runs);
      replay_end = replay_frames[third+runs-1].start;
    end
  end else begin
    kus_tb_log::error("no replay after the first Nak in a replay");
  end

  // Exactly one more replay per Nak, and the new TLPs after the last
  wait_cycles(2000 + 20 * replay_allow);
  if (third >= 0) replay_expect_new_after("after the last replay", last, replay_end);
  if (third >= 0) begin
    foreach (replay_frames[i]) if (i > third && replay_frames[i].seq == kept) extra++;
  end
  replay_read_count(count_after);
  $display("REPLAY_COUNT Naks in replays: REPLAYS +%0d (expected 3), %0d replays after the last (expected none)",
           16'(count_after - count_before), extra);
  if (16'(count_after - count_before) != 3 || extra > 0) begin
    kus_tb_log::error($sformatf("REPLAYS +%0d and %0d further replays after two Naks in replays, expected +3 and none",
                                16'(count_after - count_before), extra));
  end
  replay_finish();
endtask

// Naks naming the frame before the batch, each in the middle of the replay in progress: the
// first starts replay A, the second and third schedule B and C, and the fourth rolls REPLAY_NUM
// over inside C. C stops after the frame in progress, the retrain is requested, no TLP starts
// until Recovery has ended (+recovery_ready=1 keeps transmit ready up meanwhile), and then every
// frame is replayed from the oldest.
task automatic test_dll_replay_rollover();
  kus_tb_agent card;
  kus_tb_phy ph;
  int first;
  int last;
  int start;
  int index;
  int runs;
  int recovery_ready;
  int late = 0;
  int starts_before;
  int dups_before;
  int count_before;
  int count_after;
  int replays[$];
  bit seen;
  longint nak_cycle;
  longint when;
  longint replay_end;
  logic [31:0] status;
  replay_setup("REPLAY_NUM rollover in a replay");
  card = agent[replay_port];
  ph = phy[replay_port];
  if (!$value$plusargs("recovery_ready=%d", recovery_ready)) recovery_ready = 0;
  ph.ready_in_recovery = recovery_ready;
  apb.write(DLL_REPLAY_TIMER, 40000);
  card.dl.skip_acks = 1000000;
  replay_read_count(count_before);
  replay_send(replay_count, first);
  last = replay_seq(first, replay_count - 1);
  starts_before = card.mon.replay_starts;
  dups_before = card.dl.duplicates;

  // Replays A and B run whole, and a Nak in the middle of each schedules the next
  replay_by_nak(first, start, nak_cycle);
  if (start < 0) return;
  replays.push_back(start);
  for (int r = 0; r < 3; r++) begin
    replay_wait_offset(replays[r], replay_count / 2, seen);
    if (!seen) return;
    replay_acknak(1, replay_seq(first, -1), when);
    if (r == 2) begin
      nak_cycle = when;
      break;
    end
    replay_wait_stop(replays[r] + replay_count - 1, 4000 + 4 * replay_count * replay_frame_cycles());
    replay_expect_run($sformatf("replay %s", (r == 0) ? "A" : "B"), replays[r], first, last, 1,
                      runs);
    replay_end = replay_frames[replays[r]+runs-1].start;
    replay_wait_start(first, replay_end + 1, 4000 + 20 * replay_allow, index);
    if (index < 0) begin
      kus_tb_log::error($sformatf("no replay after the Nak in replay %s", (r == 0) ? "A" : "B"));
      return;
    end
    replays.push_back(index);
  end

  // The retrain request and the end of Recovery
  begin
    int waited = 0;
    while (replay_recovered_cycle < 0 && waited < 6000 + 20 * replay_allow) begin
      wait_cycles(1);
      waited++;
    end
  end
  if (replay_retrain_cycle < 0 || replay_recovered_cycle < 0) begin
    kus_tb_log::error($sformatf("port %0d: retrain request at %0d, end of Recovery at %0d after the fourth Nak at cycle %0d",
                                replay_port, replay_retrain_cycle, replay_recovered_cycle,
                                nak_cycle));
    return;
  end

  // Replay C was in progress at the request, and stopped after its frame in progress
  runs = replay_run(replays[2], last);
  for (int i = replays[2]; i < replay_frames.size(); i++) begin
    if (replay_frames[i].start >= replay_retrain_cycle &&
        replay_frames[i].start < replay_recovered_cycle) begin
      late++;
    end
  end
  index = replays[2] + runs - 1;
  $display("REPLAY_ROLLOVER port %0d, ready %s in Recovery: fourth Nak at cycle %0d in replay C (started at %0d), retrain requested at %0d, Recovery ended at %0d; C sent %0d of %0d frames, its last seq %03h started at %0d and ended at %0d; %0d frames started from the request to the end of Recovery (expected none)",
           replay_port, recovery_ready ? "high" : "low", nak_cycle,
           replay_frames[replays[2]].start, replay_retrain_cycle, replay_recovered_cycle, runs,
           replay_count, replay_frames[index].seq, replay_frames[index].start,
           replay_frames[index].stop, late);
  if (replay_frames[replays[2]].start >= replay_retrain_cycle || runs >= replay_count) begin
    kus_tb_log::error($sformatf("the rollover did not fall inside replay C: %0d of %0d frames sent, C started at cycle %0d, request at %0d",
                                runs, replay_count, replay_frames[replays[2]].start,
                                replay_retrain_cycle));
  end
  if (late > 0) begin
    kus_tb_log::error($sformatf("%0d TLP frames started between the retrain request at cycle %0d and the end of Recovery at %0d",
                                late, replay_retrain_cycle, replay_recovered_cycle));
  end
  if (replay_frames[index].stop < 0 || replay_frames[index].stop > replay_retrain_cycle) begin
    kus_tb_log::error($sformatf("the frame in progress (seq %03h) ended at cycle %0d, after the retrain request at %0d",
                                replay_frames[index].seq, replay_frames[index].stop,
                                replay_retrain_cycle));
  end
  if (replay_retrain_cycle > nak_cycle + REPLAY_ACK_CYCLES + replay_allow +
      replay_frame_cycles()) begin
    kus_tb_log::error($sformatf("retrain requested %0d cycles after the fourth Nak, expected within %0d",
                                replay_retrain_cycle - nak_cycle,
                                REPLAY_ACK_CYCLES + replay_allow + replay_frame_cycles()));
  end
  replay_expect_run("replay C", replays[2], first, last, 0, runs);

  // Every frame again after Recovery, from the oldest
  replay_wait_start(first, replay_recovered_cycle, 4000 + 20 * replay_allow, index);
  if (index < 0) begin
    kus_tb_log::error("no replay after the retrain");
  end else begin
    replay_wait_stop(index + replay_count - 1, 4000 + 4 * replay_count * replay_frame_cycles());
    replay_expect_run("replay after the retrain", index, first, last, 1, runs);
  end
  replay_acknak(0, last, when);
  wait_cycles(200);
  replay_read_count(count_after);
  apb.read(err_status_addr(replay_port), status);
  $display("REPLAY_COUNT rollover: REPLAYS +%0d (expected 4), card saw %0d replays (expected 4) and %0d duplicates, ERR_STATUS %08h",
           16'(count_after - count_before), card.mon.replay_starts - starts_before,
           card.dl.duplicates - dups_before, status);
  if (16'(count_after - count_before) != 4 || card.mon.replay_starts - starts_before != 4) begin
    kus_tb_log::error($sformatf("REPLAYS +%0d and %0d replays seen by the card, expected 4 each",
                                16'(count_after - count_before),
                                card.mon.replay_starts - starts_before));
  end
  if ((status & REPLAY_ERR_ROLLOVER) == 0) begin
    kus_tb_log::error($sformatf("ERR_STATUS %08h without REPLAY_ROLLOVER", status));
  end
  apb.write(err_status_addr(replay_port), REPLAY_ERR_ROLLOVER | REPLAY_ERR_TIMEOUT);
  ph.ready_in_recovery = 0;
  replay_finish();
endtask

task automatic run_test_replay(string name);
  case (name)
    "dll_replay_timer": test_dll_replay_timer();
    "dll_replay_ack_all": test_dll_replay_ack_all();
    "dll_replay_ack_part": test_dll_replay_ack_part();
    "dll_replay_nak": test_dll_replay_nak();
    "dll_replay_rollover": test_dll_replay_rollover();
    default: kus_tb_log::error({"unknown test ", name});
  endcase
endtask
