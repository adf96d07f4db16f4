// Receive front end unit testbench
// Sequence numbers and ints are mixed in modular arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_kus_dll_rx_front
  import kus_pkg::*;
  import kus_dl_ref_pkg::*;
#(
    parameter int WIDTH = 4
);

  localparam int DWS = WIDTH * SEG_DWS;
  localparam int LEVELS = $clog2(DWS);
  localparam int CNT_W = $clog2(DWS / 2 + 1);

  // Cycles from the beat to the results, and from the beat to the window sample. The filter
  // schedules the Ack or Nak of a beat one cycle after its DWs.
  localparam int LAT_DLLP = LEVELS + 5;
  localparam int LAT_FILTER = 4;
  localparam int NTS_SAMPLE = 3;

  // Receive FIFO rows per bank, and the largest backlog per TLP in bytes (36-byte TLPs)
  localparam int FIFO_WORDS = 64;
  localparam real BACKLOG_PER_TLP = 11.3203;

  // One DW on the link, with what the generator meant by it
  typedef struct {
    rx_dw_t dw;
    bit     crc_good;
  } link_dw_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b1;
  logic purge = 1'b1;
  logic [2:0] lanes;
  rx_dw_t [DWS-1:0] rx;
  seq_t nts;
  logic rewind = 1'b0;
  seq_t rewind_seq = '0;

  logic acknak_valid;
  logic acknak_nak;
  seq_t acknak_seq;
  logic [CNT_W-1:0] oor_count;
  logic oor_nak;
  seq_t oor_seq;
  logic [FC_KINDS-1:0][NUM_CLS-1:0] fc_valid;
  dllp_t [FC_KINDS-1:0][NUM_CLS-1:0] fc;
  logic feature_valid;
  dllp_t feature;
  logic [PM_KINDS-1:0] pm_valid;
  logic [CNT_W-1:0] bad_count;
  rx_dw_t [DWS-1:0] filtered;
  logic sched_ack;
  logic sched_nak;
  seq_t next_rcv_seq;
  seg_t [WIDTH-1:0] fifo_seg;
  logic [$clog2(FIFO_WORDS * DWS + 1)-1:0] fifo_level;
  logic fifo_overflow;
  logic [15:0] fifo_overflow_count;

  kus_dll_rx_dllp #(
      .WIDTH(WIDTH)
  ) u_dllp (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_lanes        (lanes),
      .i_flush        (flush),
      .i_purge        (purge),
      .i_acknak_enable(1'b1),
      .i_beat_live    (1'b1),
      .i_rx           (rx),
      .i_nts          (nts),
      .o_acknak_valid (acknak_valid),
      .o_acknak_nak   (acknak_nak),
      .o_acknak_seq   (acknak_seq),
      .o_oor_count    (oor_count),
      .o_oor_nak      (oor_nak),
      .o_oor_seq      (oor_seq),
      .o_fc_valid     (fc_valid),
      .o_fc           (fc),
      .o_feature_valid(feature_valid),
      .o_feature      (feature),
      .o_pm_valid     (pm_valid),
      .o_bad_count    (bad_count),
      .o_beat_init    (),
      .o_beat_open    (),
      .o_fc_live      ()
  );

  kus_dll_rx_filter #(
      .WIDTH(WIDTH)
  ) u_filter (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lanes       (lanes),
      .i_flush       (flush),
      .i_purge       (purge),
      .i_live        (1'b1),
      .i_rx          (rx),
      .i_rewind      (rewind),
      .i_rewind_seq  (rewind_seq),
      .o_rx          (filtered),
      .o_sched_ack   (sched_ack),
      .o_sched_nak   (sched_nak),
      .o_next_rcv_seq(next_rcv_seq)
  );

  kus_dll_rx_fifo #(
      .WIDTH(WIDTH),
      .WORDS(FIFO_WORDS)
  ) u_fifo (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_lanes         (lanes),
      .i_flush         (flush || rewind),
      .i_rx            (filtered),
      .o_seg           (fifo_seg),
      .o_level         (fifo_level),
      .o_overflow      (fifo_overflow),
      .o_overflow_count(fifo_overflow_count)
  );

  always #1 clk = ~clk;

  // Settings
  string test_name;
  int seed;
  int beats_total;
  int errors = 0;
  int ndw;

  function void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endfunction

  // Link stream: the generator appends whole frames with idle DWs between them
  link_dw_t link[$];
  int idle_max;
  int idle_chance;
  int dllp_chance;
  int tlp_sizes[$];
  bit storm;

  // Generator state of the partner, with its header credits
  int credits_init;
  int credits;
  seq_t gen_seq;
  seq_t gen_ackd;
  seq_t sent_seqs[$];
  bit nullify_next_same;
  int mix_dup;
  int mix_gap;
  int mix_null;
  int mix_bad_crc;
  int mix_ack_oor;

  // Keep the link at its line rate, 105.03 bytes per cycle at x16: a beat holds 32 DW, so every
  // packet DW owes 0.2188 idle DW. The PHY fills whole beats, so the idle DWs go in as a whole
  // beat between packets once a beat is owed.
  real idle_owed = 0.0;

  // Paced packing, as a link partner that starts a packet only while it has line-rate bytes in
  // hand: a packet runs on without a gap once started, the next one may start on the DW after its
  // end, and the beat stays idle from there once the bytes are spent
  bit paced = 0;
  int paced_idle_chance;
  real paced_bytes = 0.0;

  // A link slower than the slot (8 or 16 GT/s on a 32 GT/s slot) hands over whole beats at its
  // own rate, so whole idle beats fall inside TLPs. The rate is a fraction of the slot's beats.
  real slow_rate = 1.0;
  real slow_credit = 0.0;
  bit paced_open = 0;
  bit paced_open_tlp = 0;
  bit paced_open_unaligned = 0;
  bit paced_paused = 0;
  int paused_tlps = 0;
  int paused_unaligned_tlps = 0;
  int idle_beats_in_tlp = 0;

  function void push_idle(int count);
    link_dw_t item;
    item.dw = '0;
    item.crc_good = 0;
    for (int i = 0; i < count; i++) link.push_back(item);
    idle_owed = (idle_owed > count) ? idle_owed - count : 0.0;
  endfunction


  function void pace(int packet_dws);
    if (paced) return;
    idle_owed += packet_dws * (32.0 / (105.0256 / 4.0) - 1.0);
    if (idle_owed >= ndw) push_idle(ndw);
  endfunction

  function void push_tlp(seq_t seq, int len_dw, bit nullify);
    link_dw_t item;
    for (int i = 0; i < len_dw; i++) begin
      item.dw = '0;
      item.crc_good = 0;
      item.dw.valid = 1'b1;
      item.dw.data = $urandom;
      if (i == 0) begin
        item.dw.tlp  = 1'b1;
        item.dw.data = {5'd0, 11'(len_dw), 4'd0, seq};
      end
      if (i == len_dw - 1) begin
        item.dw.eop = 1'b1;
        item.dw.nullify = nullify;
      end
      link.push_back(item);
    end
    pace(len_dw);
  endfunction

  function void push_dllp(dllp_t content, bit good);
    link_dw_t item;
    logic [15:0] crc;
    crc = dllp_crc(content);
    if (!good) crc ^= 16'h1 << ($urandom % 16);
    item.dw = '0;
    item.dw.valid = 1'b1;
    item.dw.dllp = 1'b1;
    item.dw.data = content;
    item.crc_good = good;
    link.push_back(item);
    item.dw = '0;
    item.dw.valid = 1'b1;
    item.dw.eop = 1'b1;
    item.dw.data = {$urandom_range(16'hFFFF, 0), crc};
    item.crc_good = 0;
    link.push_back(item);
    pace(2);
  endfunction

  function dllp_t be_dllp(logic [31:0] word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  // Pick a DLLP of any kind the receiver combines
  function void push_random_dllp();
    int kind;
    logic [31:0] word;
    seq_t seq;
    bit good;
    good = ($urandom % 100) >= mix_bad_crc;
    kind = $urandom % 10;
    if (kind < 5) begin
      if (($urandom % 100) < mix_ack_oor) begin
        seq = $urandom;
      end else begin
        seq = gen_ackd + $urandom_range(seq_t'(nts - 1'b1 - gen_ackd), 0);
        if (good) gen_ackd = seq;
      end
      word = {(kind == 4) ? DLLP_NAK : DLLP_ACK, 12'd0, seq};
    end else if (kind < 8) begin
      logic [3:0] type_hi;
      logic [1:0] cls;
      case ($urandom % 3)
        0: type_hi = 4'b0100;
        1: type_hi = 4'b1100;
        default: type_hi = 4'b1000;
      endcase
      cls = $urandom % 4;
      word = {
        type_hi[3:2],
        cls,
        4'd0,
        2'(($urandom % 4)),
        12'($urandom),
        2'(($urandom % 4)),
        12'($urandom)
      };
      word[27:24] = ($urandom % 8 == 0) ? 4'd1 : 4'd0;
    end else if (kind == 8) begin
      word = {DLLP_FEATURE, 24'($urandom)};
    end else begin
      case ($urandom % 5)
        0: word = {DLLP_PM_ENTER_L1, 24'd0};
        1: word = {DLLP_PM_ENTER_L23, 24'd0};
        2: word = {DLLP_PM_AS_REQ_L1, 24'd0};
        3: word = {DLLP_PM_REQ_ACK, 24'd0};
        default: word = {DLLP_NOP, 24'($urandom)};
      endcase
    end
    push_dllp(be_dllp(word), good);
  endfunction

  // Pick the next TLP: mostly the next sequence number, some duplicates, gaps and nullified
  function void push_random_tlp();
    int   len_dw;
    int   pick;
    seq_t seq;
    bit   nullify;
    if (credits == 0) begin
      push_idle(1);
      return;
    end
    len_dw = tlp_sizes[$urandom%tlp_sizes.size()];
    if (len_dw == 0) len_dw = $urandom_range(140, 5);
    pick = $urandom % 100;
    nullify = 0;
    if (nullify_next_same) begin
      seq = gen_seq;
      nullify_next_same = 0;
    end else if (pick < mix_dup && sent_seqs.size() > 0) begin
      seq = sent_seqs[$urandom%sent_seqs.size()];
    end else if (pick < mix_dup + mix_gap) begin
      seq = gen_seq + $urandom_range(40, 1);
    end else if (pick < mix_dup + mix_gap + mix_null) begin
      seq = gen_seq;
      nullify = 1;
      nullify_next_same = 1;
    end else begin
      seq = gen_seq;
    end
    if (!nullify && seq == gen_seq) begin
      credits--;
      sent_seqs.push_back(seq);
      if (sent_seqs.size() > 64) void'(sent_seqs.pop_front());
      gen_seq++;
    end
    push_tlp(seq, len_dw, nullify);
  endfunction

  bit hold_gen = 0;

  // Fill one beat from packets started at the line rate
  task automatic fill_paced_beat(ref link_dw_t row[DWS]);
    int pos;
    bit idle_beat;
    paced_bytes += 105.0256 * real'(lanes) / 4.0 * slow_rate;
    if (paced_bytes > 256.0) paced_bytes = 256.0;
    pos = 0;
    idle_beat = 0;

    // Leave the beat idle while the slow link has not delivered a whole beat. A DLLP split over
    // two beats is never paused, as the receive rules require.
    if (slow_rate < 1.0) begin
      slow_credit += slow_rate * (0.5 + real'($urandom % 1000) / 1000.0);
      if (slow_credit < 1.0 && !(paced_open && !paced_open_tlp)) begin
        if (paced_open) begin
          idle_beats_in_tlp++;
          if (!paced_paused) begin
            paused_tlps++;
            if (paced_open_unaligned) paused_unaligned_tlps++;
          end
          paced_paused = 1;
        end
        idle_beat = 1;
      end else begin
        slow_credit = (slow_credit >= 1.0) ? slow_credit - 1.0 : 0.0;
      end
    end

    while (pos < ndw && !idle_beat) begin
      if (link.size() == 0) begin
        if (hold_gen || paced_bytes < 0.0) break;
        if (($urandom % 100) < paced_idle_chance) push_idle($urandom_range(3, 1));
        begin
          int queued;
          queued = link.size();
          if (($urandom % 100) < dllp_chance) push_random_dllp();
          else push_random_tlp();
          paced_bytes -= 4.0 * real'(link.size() - queued);
        end
      end
      row[pos] = link.pop_front();
      if (row[pos].dw.valid && (row[pos].dw.tlp || row[pos].dw.dllp)) begin
        paced_open = 1;
        paced_open_tlp = row[pos].dw.tlp;
        paced_open_unaligned = (pos % SEG_DWS) != 0;
        paced_paused = 0;
      end
      if (row[pos].dw.valid && row[pos].dw.eop) paced_open = 0;
      pos++;
    end
    while (pos < DWS) begin
      row[pos].dw = '0;
      row[pos].crc_good = 0;
      pos++;
    end
  endtask

  // A slow link can still hold frames when the generator stops
  function bit link_busy();
    foreach (link[i]) if (link[i].dw.valid) return 1;
    return 0;
  endfunction

  function void fill_link();
    if (hold_gen) begin
      while (link.size() < DWS) push_idle(1);
      return;
    end
    while (link.size() < 2 * DWS) begin
      if (!storm && ($urandom % 100) < idle_chance) push_idle($urandom_range(idle_max, 1));
      if (($urandom % 100) < dllp_chance) push_random_dllp();
      else push_random_tlp();
    end
  endfunction

  // Beats as driven, by the cycle that registers them
  link_dw_t beats[$][DWS];
  seq_t nts_at[$];

  // Partner credits: a TLP with a new sequence number takes a header credit, returned once the
  // TLP has left the FIFO and a release delay has passed. A release waits while the FIFO holds
  // more than one beat, as the credit release must. Storm tests hold every release until the
  // partner has spent all its credits and the FIFO is empty, as against a stalled egress.
  longint release_at[$];
  bit stalled;
  int storm_rounds = 0;

  // Reference: the admitted DWs leave the FIFO as segments, one TLP start per segment
  rx_dw_t admitted_dws[$];
  int fifo_segments = 0;
  int fifo_taken_back = 0;
  longint admitted_starts[$];
  bit admitted_must_back[$];
  int must_back_total = 0;
  int overflows_seen = 0;
  bit allow_loss = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int fifo_tlps = 0;
  int fifo_peak = 0;
  int ram_rows_peak = 0;
  int fifo_busy_cycles = 0;
  int fifo_busy_segments = 0;
  longint cycle = 0;

  // A nullified frame may be taken back before it leaves. Skip it when the segment out is not
  // its first one.
  function void skip_taken_back(seg_t seg);
    int frame_end;
    bit first_matches;
    if (admitted_dws.size() == 0 || !admitted_dws[0].tlp) return;
    frame_end = -1;
    foreach (admitted_dws[i]) begin
      if (admitted_dws[i].eop) begin
        frame_end = i;
        break;
      end
    end
    if (frame_end < 0 || !admitted_dws[frame_end].nullify) return;
    first_matches = seg.sop;
    for (int i = 0; i < SEG_DWS && i <= frame_end; i++) begin
      if (seg.data[32*i+:32] !== admitted_dws[i].data) first_matches = 0;
    end
    if (first_matches) return;
    for (int i = 0; i <= frame_end; i++) void'(admitted_dws.pop_front());
    void'(admitted_starts.pop_front());
    void'(admitted_must_back.pop_front());
    fifo_taken_back++;
    skip_taken_back(seg);
  endfunction

  // The FIFO drops every DW it holds with the rewind. The TLPs that end in the dropped DWs give
  // their credits back, because the replay spends them again.
  function void drop_tail();
    foreach (admitted_dws[i]) begin
      if (admitted_dws[i].eop && !admitted_dws[i].nullify) credits++;
    end
    if (admitted_dws.size() > 0) tails_dropped++;
    tail_dws_dropped += admitted_dws.size();
    admitted_dws.delete();
    admitted_starts.delete();
    admitted_must_back.delete();
    if (fifo_level != 0) error($sformatf("FIFO level %0d after the rewind", fifo_level));
  endfunction

  task automatic check_fifo(int beat);
    int emitted = 0;
    for (int lane = 0; lane < WIDTH; lane++) begin
      seg_t seg;
      seg_t expected;
      int   dws;
      seg = fifo_seg[lane];
      if (!seg.valid) continue;
      emitted++;
      if (seg.sop) out_seq = seg.data[11:0];
      if (seg.sop && !allow_loss) begin
        skip_taken_back(seg);
        if (admitted_must_back.size() > 0 && admitted_must_back.pop_front()) begin
          error($sformatf(
                "FIFO lane %0d: a nullified TLP left the FIFO, though it ended %s",
                lane,
                "with its first row still behind the drain"
                ));
        end
        if (admitted_starts.size() > 0) begin
          int latency;
          latency = beat - int'(admitted_starts.pop_front());
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
      end
      expected = '0;
      dws = 0;
      while (dws < SEG_DWS && admitted_dws.size() > 0) begin
        rx_dw_t dw;
        dw = admitted_dws.pop_front();
        if (dws == 0) expected.sop = dw.tlp;
        expected.data[32*dws+:32] = dw.data;
        dws++;
        if (dw.eop) begin
          expected.eop = 1'b1;
          expected.last_dw = 3'(dws - 1);
          expected.nullify = dw.nullify;
          break;
        end
      end
      if (allow_loss) begin
        // Rows were lost on purpose, so the segments are not compared
      end else if (dws == 0) begin
        error($sformatf("FIFO lane %0d: segment out with no admitted DW left", lane));
      end else if (seg.sop !== expected.sop || seg.eop !== expected.eop ||
                   (expected.eop && (seg.last_dw !== expected.last_dw ||
                                     seg.nullify !== expected.nullify)) ||
                   seg.data !== expected.data) begin
        error($sformatf(
              "FIFO lane %0d: segment sop %0b eop %0b last %0d nullify %0b, expected %0b %0b %0d %0b%s",
              lane,
              seg.sop,
              seg.eop,
              seg.last_dw,
              seg.nullify,
              expected.sop,
              expected.eop,
              expected.last_dw,
              expected.nullify,
              seg.data !== expected.data ? ", data differs" : ""
              ));
      end
      fifo_segments++;
      if (seg.eop && !allow_loss) begin
        fifo_tlps++;
        if (!seg.nullify) release_at.push_back(stalled ? -1 : cycle + $urandom_range(200, 20));
      end
    end
    if (allow_loss) begin
      admitted_dws.delete();
      admitted_starts.delete();
      admitted_must_back.delete();
    end
    if (int'(fifo_level) > fifo_peak) fifo_peak = int'(fifo_level);
    if (int'(u_fifo.rows_r) > ram_rows_peak) ram_rows_peak = int'(u_fifo.rows_r);
    if (int'(fifo_level) > 2 * ndw) begin
      fifo_busy_cycles++;
      fifo_busy_segments += emitted;
    end
    if (fifo_overflow) begin
      overflows_seen++;
      if (!allow_loss) error("FIFO overflow");
    end
  endtask

  task automatic release_credits();
    if (int'(fifo_level) > ndw) return;
    if (stalled) begin
      if (credits == 0 && fifo_level == 0 && admitted_dws.size() == 0) begin
        storm_rounds++;
        $display("storm %0d: FIFO peak %0d bytes against the bound of %0d bytes", storm_rounds,
                 4 * fifo_peak, bound_bytes());
        credits = allow_loss ? credits_init : credits + release_at.size();
        release_at.delete();
      end
      return;
    end
    while (release_at.size() > 0 && release_at[0] <= cycle) begin
      void'(release_at.pop_front());
      credits++;
    end
  endtask

  function int bound_bytes();
    return int'($ceil(real'(credits_init) * BACKLOG_PER_TLP)) + 4 * ndw;
  endfunction

  // Counts for the summary
  int   dllp_beats = 0;
  int   dllps_max = 0;
  int   acks_taken = 0;
  int   oor_total = 0;
  int   bad_total = 0;
  int   tlps_admitted = 0;
  int   dups = 0;
  int   gaps = 0;
  int   nullified = 0;
  int   rewinds = 0;
  int   rewind_every = 0;
  int   rewind_hold = 40;
  int   tails_dropped = 0;
  int   tail_dws_dropped = 0;
  bit   rewind_at_out = 0;
  seq_t out_seq = '0;

  // Reference: DLLPs one by one
  seq_t ref_ackd;

  task automatic check_dllp(int beat);
    bit exp_valid = 0;
    bit exp_nak = 0;
    int exp_oor = 0;
    bit exp_oor_nak = 0;
    seq_t exp_oor_seq = '0;
    bit exp_fc_valid[FC_KINDS][NUM_CLS];
    dllp_t exp_fc[FC_KINDS][NUM_CLS];
    bit exp_feature_valid = 0;
    dllp_t exp_feature = '0;
    logic [PM_KINDS-1:0] exp_pm = '0;
    int exp_bad = 0;
    seq_t window_nts;
    int beat_dllps = 0;
    window_nts = nts_at[beat+NTS_SAMPLE];
    foreach (exp_fc_valid[k, c]) begin
      exp_fc_valid[k][c] = 0;
      exp_fc[k][c] = '0;
    end
    for (int pos = 0; pos < ndw; pos++) begin
      rx_dw_t dw;
      logic [31:0] word;
      dw = beats[beat][pos].dw;
      if (!(dw.valid && dw.dllp)) continue;
      beat_dllps++;
      if (!beats[beat][pos].crc_good) begin
        exp_bad++;
        continue;
      end
      word = {dw.data[7:0], dw.data[15:8], dw.data[23:16], dw.data[31:24]};
      if (word[31:24] == DLLP_ACK || word[31:24] == DLLP_NAK) begin
        seq_t seq = word[11:0];
        if (seq_t'(seq - ref_ackd) <= seq_t'(window_nts - 1'b1 - ref_ackd)) begin
          ref_ackd  = seq;
          exp_valid = 1;
          if (word[31:24] == DLLP_NAK) exp_nak = 1;
        end else begin
          if (exp_oor == 0) begin
            exp_oor_nak = word[31:24] == DLLP_NAK;
            exp_oor_seq = seq;
          end
          exp_oor++;
        end
      end else if (word[31:30] != 2'b00 && word[27:24] == 4'd0 && word[29:28] != 2'b11) begin
        int kind;
        kind = (word[31:30] == 2'b01) ? FC_KIND_INIT1 :
               (word[31:30] == 2'b11) ? FC_KIND_INIT2 : FC_KIND_UPDATE;
        exp_fc_valid[kind][word[29:28]] = 1;
        exp_fc[kind][word[29:28]] = dw.data;
      end else if (word[31:24] == DLLP_FEATURE) begin
        exp_feature_valid = 1;
        exp_feature = dw.data;
      end else if (word[31:24] == DLLP_PM_ENTER_L1) begin
        exp_pm[PM_KIND_ENTER_L1] = 1;
      end else if (word[31:24] == DLLP_PM_ENTER_L23) begin
        exp_pm[PM_KIND_ENTER_L23] = 1;
      end else if (word[31:24] == DLLP_PM_AS_REQ_L1) begin
        exp_pm[PM_KIND_AS_REQ_L1] = 1;
      end else if (word[31:24] == DLLP_PM_REQ_ACK) begin
        exp_pm[PM_KIND_REQ_ACK] = 1;
      end
    end
    dllp_beats++;
    if (acknak_valid !== exp_valid || (exp_valid && (acknak_seq !== ref_ackd ||
                                                     acknak_nak !== exp_nak))) begin
      error($sformatf(
            "beat %0d: Ack/Nak valid %0b seq %0d nak %0b, expected %0b %0d %0b",
            beat,
            acknak_valid,
            acknak_seq,
            acknak_nak,
            exp_valid,
            ref_ackd,
            exp_nak
            ));
    end
    if (int'(oor_count) != exp_oor || (exp_oor > 0 && (oor_seq !== exp_oor_seq ||
                                                       oor_nak !== exp_oor_nak))) begin
      error($sformatf(
            "beat %0d: %0d out of range (newest %0d nak %0b), expected %0d (%0d %0b)",
            beat,
            oor_count,
            oor_seq,
            oor_nak,
            exp_oor,
            exp_oor_seq,
            exp_oor_nak
            ));
    end
    if (int'(bad_count) != exp_bad) begin
      error($sformatf("beat %0d: %0d bad DLLPs, expected %0d", beat, bad_count, exp_bad));
    end
    foreach (exp_fc_valid[k, c]) begin
      if (fc_valid[k][c] !== exp_fc_valid[k][c] || (exp_fc_valid[k][c] && fc[k][c] !== exp_fc[k][c]))
      begin
        error($sformatf(
              "beat %0d: FC kind %0d class %0d valid %0b %h, expected %0b %h",
              beat,
              k,
              c,
              fc_valid[k][c],
              fc[k][c],
              exp_fc_valid[k][c],
              exp_fc[k][c]
              ));
      end
    end
    if (feature_valid !== exp_feature_valid || (exp_feature_valid && feature !== exp_feature)) begin
      error($sformatf(
            "beat %0d: feature %0b %h, expected %0b %h",
            beat,
            feature_valid,
            feature,
            exp_feature_valid,
            exp_feature
            ));
    end
    if (pm_valid !== exp_pm) begin
      error($sformatf("beat %0d: PM %b, expected %b", beat, pm_valid, exp_pm));
    end
    if (beat_dllps > dllps_max) dllps_max = beat_dllps;
    acks_taken += exp_valid;
    oor_total += exp_oor;
    bad_total += exp_bad;
  endtask

  // Reference: the receive rules one TLP at a time
  seq_t ref_nrs;
  bit ref_open;
  bit ref_open_tlp;
  bit ref_open_admit;
  seq_t ref_open_seq;
  bit ref_after_null;
  seq_t ref_null_seq;

  // DW positions at which a TLP start, and a start right after a nullified TLP of the same
  // sequence number, were admitted
  bit start_seen[DWS];
  bit renull_seen[DWS];

  bit sched_exp_ack = 0;
  bit sched_exp_nak = 0;

  task automatic check_filter(int beat);
    bit exp_ack = 0;
    bit exp_nak = 0;
    for (int pos = 0; pos < DWS; pos++) begin
      rx_dw_t dw;
      bit exp_valid;
      dw = (pos < ndw) ? beats[beat][pos].dw : rx_dw_t'('0);
      exp_valid = 0;
      if (dw.valid) begin
        if (dw.tlp || dw.dllp) begin
          ref_open = 1;
          ref_open_tlp = dw.tlp;
          ref_open_seq = dw.data[11:0];
          ref_open_admit = dw.tlp && ref_open_seq == ref_nrs;
          if (ref_open_admit) start_seen[pos] = 1;
          if (ref_open_admit && ref_after_null && ref_open_seq == ref_null_seq) begin
            renull_seen[pos] = 1;
          end
          ref_after_null = 0;
        end
        exp_valid = ref_open && ref_open_tlp && ref_open_admit;
        if (exp_valid) admitted_dws.push_back(dw);
        if (exp_valid && dw.tlp) begin
          admitted_starts.push_back(beat);
          admitted_must_back.push_back(0);
        end
        // A nullified TLP that ends with more than eight rows ahead of it has its first row
        // still in the staging rows or the RAM, so it must be taken back
        if (exp_valid && dw.eop && dw.nullify && !dw.tlp && admitted_must_back.size() > 0 &&
            int'(fifo_level) > 8 * ndw + 24) begin
          admitted_must_back[$] = 1;
          must_back_total++;
        end
        if (dw.eop) begin
          if (ref_open_tlp && !dw.nullify) begin
            if (ref_open_admit) begin
              ref_nrs++;
              tlps_admitted++;
            end else if (seq_t'(ref_open_seq - ref_nrs) >= 12'd2048) begin
              exp_ack = 1;
              dups++;
            end else begin
              exp_nak = 1;
              gaps++;
            end
          end else if (ref_open_tlp) begin
            nullified++;
            ref_after_null = 1;
            ref_null_seq   = ref_open_seq;
          end
          ref_open = 0;
        end
      end
      if (filtered[pos].valid !== exp_valid) begin
        error($sformatf(
              "beat %0d DW %0d: filtered valid %0b, expected %0b",
              beat,
              pos,
              filtered[pos].valid,
              exp_valid
              ));
      end else if (exp_valid && (filtered[pos].data !== dw.data || filtered[pos].eop !== dw.eop ||
                                 filtered[pos].tlp !== dw.tlp ||
                                 (dw.eop && filtered[pos].nullify !== dw.nullify))) begin
        error($sformatf("beat %0d DW %0d: filtered DW differs from the link", beat, pos));
      end
    end
    if (sched_ack !== sched_exp_ack || sched_nak !== sched_exp_nak) begin
      error($sformatf(
            "beat %0d: scheduled Ack %0b Nak %0b, expected %0b %0b",
            beat - 1,
            sched_ack,
            sched_nak,
            sched_exp_ack,
            sched_exp_nak
            ));
    end
    sched_exp_ack = exp_ack;
    sched_exp_nak = exp_nak;
  endtask

  // Set the mix of a test
  task automatic set_test();
    idle_max = 3;
    idle_chance = 40;
    dllp_chance = 35;
    storm = 0;
    mix_dup = 8;
    mix_gap = 4;
    mix_null = 4;
    mix_bad_crc = 5;
    mix_ack_oor = 15;
    tlp_sizes = '{5, 6, 9, 13, 0, 0};
    stalled = 0;
    case (test_name)
      "random": ;
      "storm": begin
        storm = 1;
        stalled = 1;
        tlp_sizes = '{5, 6, 9, 13};
        dllp_chance = 0;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 0;
      end
      "storm36": begin
        storm = 1;
        stalled = 1;
        dllp_chance = 0;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 0;
        tlp_sizes = '{9};
      end
      "min_storm": begin
        storm = 1;
        stalled = 1;
        dllp_chance = 0;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 0;
        tlp_sizes = '{5};
      end
      "nullify": begin
        storm = 1;
        dllp_chance = 10;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 40;
        tlp_sizes = '{5, 6, 9};
      end
      "nullify_storm": begin
        storm = 1;
        stalled = 1;
        dllp_chance = 0;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 25;
        tlp_sizes = '{9};
      end
      "overflow": begin
        // Offer more header credits than the registers accept, so that rows are lost
        storm = 1;
        stalled = 1;
        dllp_chance = 0;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 0;
        tlp_sizes = '{9};
        credits_init = 256 * int'(lanes);
        credits = credits_init;
        allow_loss = 1;
        $assertoff(0, u_fifo);
      end
      "paced": begin
        // Completions of 128 DW payload between small TLPs and DLLPs, packed as the cocotb link
        // partner packs them
        paced = 1;
        paced_idle_chance = 20;
        dllp_chance = 15;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 0;
        tlp_sizes = '{133, 133, 133, 6, 7, 8, 69};
      end
      "paced_slow": begin
        // The paced mix from a link at a quarter or half of the slot's rate, with TLPs that start
        // at any DW and pause for whole idle beats
        paced = 1;
        paced_idle_chance = 30;
        dllp_chance = 15;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 0;
        tlp_sizes = '{133, 133, 6, 7, 8, 9, 13, 69};
        slow_rate = ($urandom % 2 == 0) ? 0.25 : 0.5;
        $display("slow link at %0.2f of the slot's beats", slow_rate);
      end
      "rewind_tail": begin
        // Rewind to the last TLP out of the FIFO while it holds a backlog, as after its LCRC
        // failed behind the FIFO
        storm = 1;
        dllp_chance = 0;
        mix_dup = 0;
        mix_gap = 0;
        mix_null = 0;
        tlp_sizes = '{5, 6, 9};
        rewind_every = 120;
        rewind_hold = 10;
        rewind_at_out = 1;
      end
      "dllp_storm": begin
        storm = 1;
        dllp_chance = 85;
        mix_bad_crc = 2;
        tlp_sizes = '{5, 9, 13};
      end
      "replay": begin
        storm = 1;
        stalled = 1;
        dllp_chance = 5;
        mix_dup = 45;
        mix_gap = 15;
        mix_null = 5;
        tlp_sizes = '{9};
      end
      default: begin
        $display("TEST FAILED %s: no such test", test_name);
        $finish;
      end
    endcase
  endtask

  // Drive one beat from the link stream
  task automatic drive_beat(int beat);
    link_dw_t row[DWS];
    if (paced) begin
      fill_paced_beat(row);
    end else begin
      fill_link();
      for (int pos = 0; pos < DWS; pos++) begin
        if (pos < ndw) begin
          row[pos] = link.pop_front();
        end else begin
          row[pos].dw = '0;
          row[pos].crc_good = 0;
        end
      end
    end
    for (int pos = 0; pos < DWS; pos++) rx[pos] = row[pos].dw;
    beats.push_back(row);
  endtask

  // Advance NEXT_TRANSMIT_SEQ of the local transmitter now and then, outstanding below 2048
  task automatic step_nts();
    if (($urandom % 4) == 0 && seq_t'(nts - ref_ackd) < 12'd1800 &&
        seq_t'(nts - gen_ackd) < 12'd1800) begin
      nts = nts + $urandom_range(3, 1);
    end
  endtask

  initial begin
    int phase;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("beats=%d", beats_total)) beats_total = 4000;
    lanes = 3'(WIDTH);
    if ($value$plusargs("lanes=%d", phase)) lanes = 3'(phase);
    ndw = SEG_DWS * int'(lanes);
    credits_init = 176 * int'(lanes);
    credits = credits_init;
    void'($urandom(seed));
    set_test();
    $display("test %s seed %0d: %0d DW per beat, %0d beats", test_name, seed, ndw, beats_total);

    rx = '0;
    nts = '0;
    gen_seq = '0;
    gen_ackd = 12'hFFF;
    ref_ackd = 12'hFFF;
    ref_nrs = '0;
    ref_open = 0;
    ref_after_null = 0;
    nullify_next_same = 0;
    if (test_name == "random" || test_name == "replay") rewind_every = 500;

    // Start each run at a random DW phase
    phase = $urandom % DWS;
    push_idle(phase);
    $display("first frame at DW %0d", phase);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    flush = 1'b0;
    purge = 1'b0;

    fork
      begin
        automatic int last_busy = 0;
        for (
            int beat = 0;
            beat < beats_total + LAT_DLLP + 2 ||
             ((admitted_dws.size() > 0 || fifo_level != 0 || link_busy() ||
              beat - last_busy <= LAT_FILTER + 2) && beat < beats_total + 4000);
            beat++
        ) begin
          if (beat >= beats_total) begin
            // Finish the frames already queued, then idle
            hold_gen = 1;
            drive_beat(beat);
            foreach (rx[pos]) if (rx[pos].valid) last_busy = beat;
          end else begin
            // Rewind with the pipeline empty, as after a bad LCRC behind the FIFO
            hold_gen = rewind_every > 0 && beat % rewind_every >= rewind_every - rewind_hold;
            if (rewind_every > 0 && beat % rewind_every == rewind_every - 1 &&
                beat - last_busy > LAT_FILTER + 2) begin
              rewind = 1'b1;
              rewind_seq = rewind_at_out ? out_seq : gen_seq - $urandom_range(5, 0);
              gen_seq = rewind_seq;
            end
            drive_beat(beat);
            foreach (rx[pos]) if (rx[pos].valid) last_busy = beat;
          end
          step_nts();
          nts_at.push_back(nts);
          @(negedge clk);
          if (rewind) begin
            rewinds++;
            ref_nrs = rewind_seq;
            rewind  = 1'b0;
            drop_tail();
          end
          cycle++;
          if (beat >= LAT_FILTER) check_filter(beat - LAT_FILTER);
          check_fifo(beat);
          release_credits();
          if (beat >= LAT_DLLP) check_dllp(beat - LAT_DLLP);
        end
      end
      begin
        repeat (beats_total * 4 + 8000) @(negedge clk);
        $display("TEST FAILED %s: watchdog expired", test_name);
        $finish;
      end
    join_any

    // Everything admitted has left the FIFO or was a nullified frame taken back, and every
    // credit comes back
    begin
      seg_t none;
      none = '0;
      skip_taken_back(none);
    end
    // After a lost row the drain can hold a segment whose end was lost until more DWs arrive
    if (allow_loss) begin
      $display("FIFO level after the loss test: %0d DWs", fifo_level);
    end else if (admitted_dws.size() > 0 || fifo_level != 0) begin
      error($sformatf(
            "%0d admitted DWs never left the FIFO (level %0d)", admitted_dws.size(), fifo_level));
    end
    credits += release_at.size();
    if (credits != credits_init && !allow_loss) begin
      error($sformatf("partner credits %0d after the drain, expected %0d", credits, credits_init));
    end
    $display(
        "FIFO: %0d segments, %0d TLP ends, %0d nullified TLPs taken back, peak %0d bytes against the bound of %0d bytes",
        fifo_segments, fifo_tlps, fifo_taken_back, 4 * fifo_peak, bound_bytes());
    $display("FIFO RAM: peak %0d of %0d rows", ram_rows_peak, FIFO_WORDS);
    if (fifo_busy_cycles > 0) begin
      $display("FIFO drain with more than two beats held: %0.2f segments per cycle over %0d cycles",
               real'(fifo_busy_segments) / fifo_busy_cycles, fifo_busy_cycles);
    end
    if (allow_loss) begin
      $display("FIFO overflow: %0d rows lost, %0d counted by the FIFO", overflows_seen,
               fifo_overflow_count);
      if (overflows_seen == 0) error("no row was lost with credits beyond the bound");
      if (int'(fifo_overflow_count) != overflows_seen) begin
        error("the FIFO count of lost rows differs from the overflows seen");
      end
    end else if (4 * fifo_peak > bound_bytes()) begin
      error("FIFO peak above the bound");
    end
    if (rewind_every > 0) begin
      $display("%0d rewinds dropped the FIFO tail, %0d DWs in all", tails_dropped,
               tail_dws_dropped);
    end
    if (test_name == "rewind_tail" && tails_dropped == 0) error("no rewind found DWs in the FIFO");
    if (slow_rate < 1.0) begin
      $display("%0d idle beats inside %0d TLPs, %0d of them started inside a segment",
               idle_beats_in_tlp, paused_tlps, paused_unaligned_tlps);
      if (paused_unaligned_tlps == 0) error("no TLP that started inside a segment paused");
    end
    if (test_name == "nullify_storm") begin
      $display("%0d nullified TLPs ended with their first row behind the drain", must_back_total);
      if (must_back_total == 0) error("no nullified TLP ended behind a backlog");
    end
    $display("cycles from the first DW of a TLP on i_rx to its first segment: %0d to %0d",
             latency_min, latency_max);
    $display("%0d TLPs admitted, %0d duplicates, %0d gaps, %0d nullified, %0d rewinds",
             tlps_admitted, dups, gaps, nullified, rewinds);
    $display("%0d beats of DLLPs checked: %0d Ack/Nak results, %0d out of range, %0d bad CRC",
             dllp_beats, acks_taken, oor_total, bad_total);
    if (tlps_admitted == 0 && dllp_chance < 100) error("no TLP was admitted");
    $display("at most %0d DLLPs in one beat", dllps_max);
    if (test_name == "dllp_storm" && dllps_max < ndw / 2) begin
      error($sformatf("no beat carried %0d DLLPs", ndw / 2));
    end
    if (test_name == "min_storm" || test_name == "nullify") begin
      automatic int missed = 0;
      automatic int missed_renull = 0;
      for (int pos = 0; pos < ndw; pos++) begin
        missed += !start_seen[pos];
        missed_renull += !renull_seen[pos];
      end
      $display("TLP starts admitted at %0d of %0d DW phases", ndw - missed, ndw);
      if (missed > 0) error($sformatf("%0d DW phases saw no admitted TLP start", missed));
      if (test_name == "nullify") begin
        $display("same sequence after a nullified TLP admitted at %0d of %0d DW phases",
                 ndw - missed_renull, ndw);
        if (missed_renull > 0) begin
          error($sformatf("%0d DW phases saw no TLP after a nullified one", missed_renull));
        end
      end
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule

module tb_kus_dll_rx_front_w2;
  tb_kus_dll_rx_front #(.WIDTH(2)) u_tb ();
endmodule

module tb_kus_dll_rx_front_w1;
  tb_kus_dll_rx_front #(.WIDTH(1)) u_tb ();
endmodule
