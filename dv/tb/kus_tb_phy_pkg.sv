// PHY model and APB driver

// Testbench arithmetic mixes widths freely
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package kus_tb_phy_pkg;
  import kus_pkg::*;
  import kus_dl_ref_pkg::*;

  // Error count of the whole testbench
  class kus_tb_log;
    static int errors = 0;
    static int shown = 0;
    static longint cycle = 0;

    static function void error(string what);
      errors++;
      if (shown < 40) begin
        shown++;
        $display("ERROR at cycle %0d: %s", cycle, what);
      end
    endfunction

    static function void info(string what);
      $display("[%0d] %s", cycle, what);
    endfunction
  endclass

  // Link bytes per 600 MHz cycle and lane, in thousandths, for 2.5 to 32 GT/s
  function automatic int lane_rate_milli(int speed);
    case (speed)
      1: return 417;
      2: return 833;
      3: return 1641;
      4: return 3281;
      default: return 6563;
    endcase
  endfunction

  // What sits behind a PHY model: the link partner's data link layer
  virtual class kus_tb_link_user;
    // next packet to start on the receive stream, null when nothing is due
    pure virtual function kus_dl_pkt tx_pull();
    // a packet that was started on the receive stream
    pure virtual function void tx_started(kus_dl_pkt pkt, longint cycle);
    // a packet received from the switch, to be seen damaged by the partner when corrupt is set
    pure virtual function void rx_packet(kus_dl_pkt pkt, longint first_cycle, bit corrupt);
    // link state: up, and held (Recovery or L1)
    pure virtual function void link_state(bit up, bit hold);
    // the partner wants to leave L1 or has traffic
    pure virtual function bit tx_waiting();
    // the partner asked for retraining (REPLAY_NUM rollover)
    pure virtual function bit retrain_wanted();
    pure virtual function void retrain_finished();
    // the partner offers no header or data credits of some class
    virtual function bit credits_out();
      return 0;
    endfunction
  endclass

  typedef enum int {
    PHY_DOWN,
    PHY_TRAIN,
    PHY_L0,
    PHY_RECOVERY,
    PHY_L1,
    PHY_L1_EXIT
  } phy_state_e;

  class kus_tb_phy;
    int port;
    virtual kus_tb_link_if vif;
    kus_tb_link_user user;
    kus_seg_assembler assembler;

    // Settings
    int card_lanes;
    int card_speed;
    int train_cycles;
    int recovery_cycles;
    int l1_entry_cycles;
    int l1_exit_cycles;
    int ready_pct;  // share of cycles with transmit ready, for backpressure
    bit card_enable;  // the partner is powered and trains
    bit ignore_disable;  // the link stays up through a link disable
    int disable_lag;  // cycles a trained link stays in L0, passing packets, after a link disable
    bit l1_stall;  // L1 entry never completes: the link stays in L0 with o_pl_l1_enter high
    bit drop_cut_frames;  // discard a transmit frame that the port leaves unfinished at DL_Down
    bit retrain_drop;  // a retrain drops PL_LinkUp
    int next_lanes;  // width after the next retrain, 0 to keep
    int next_speed;  // speed after the next retrain, 0 to toggle
    bit host_hot_reset;  // port 0: hot reset received from the host
    bit keep_through_reset;  // port 0: PL_LinkUp stays up through the global reset
    int cut_by_reset;  // transmit packets cut short by the global reset
    kus_dl_pkt force_pkt;  // packet placed on the receive stream in cycle force_cycle
    longint force_cycle;
    longint force_done;
    bit corrupt_rx_in_flight;  // a retrain hits the packet toward the switch
    bit corrupt_tx_in_flight;  // a retrain hits the packet from the switch
    int idle_pct;  // share of packet starts preceded by idle DWs
    int idle_max;  // most idle DWs put before a packet
    int align_dws[$];  // DW of the beat at which each of the next TLPs starts
    bit align_nullified;  // align nullified TLPs only
    bit rx_paced;  // hand over each receive beat at the link rate, idle beats inside packets
    bit rx_paced_any_dw;  // a paced PHY starts TLPs at any DW, not only at segment boundaries
    bit tx_paced;  // transmit ready in the share of cycles that the line rate fills, idle or not
    bit ready_in_recovery;  // transmit ready stays up in Recovery as in L0
    longint tx_hold_until;  // transmit ready low in every cycle before this one
    kus_dl_pkt rx_burst[$];  // DLLPs placed together from DW 0 of one receive beat
    int rx_bursts;  // bursts placed so far
    bit log_tx_starts;  // record the cycle and sequence number of every TLP frame start sent
    longint tx_start_cycle[$];
    int tx_start_seq[$];
    int initfc1_align_dws[$];  // DW of the beat at which each of the next InitFC1-P DLLPs starts
    bit log_rx_starts;  // record the beat, DW and first DW of every packet start received
    longint rx_start_cycle[$];
    int rx_start_dw[$];
    rx_dw_t rx_start_word[$];

    // State
    phy_state_e state;
    int timer;
    int lanes;
    int speed;
    longint rx_budget;
    longint tx_budget;
    longint pace_budget;
    bit pace_dllp_open;
    longint tx_pace;
    rx_dw_t rx_dws[$];
    bit rx_corrupt;
    bit tx_corrupt;
    bit retrain_armed;
    bit tb_retrain;
    longint tx_first_cycle;
    int retrains;
    int l1_entries;
    int link_ups;
    int disable_cycles;

    // Egress measurement
    bit measure;
    longint ready_cycles;
    longint seg_slots;
    longint segs_used;
    longint segs_tlp;
    longint segs_idle_partial;  // idle segments of ready beats that carried something
    longint segs_idle_empty;  // segments of ready beats that carried nothing
    longint segs_idle_credits;  // of those, while the partner offered no credits of a class
    longint tx_bytes;
    longint rx_bytes;
    int rx_fifo_peak;  // most DWs seen in the slot's receive FIFO

    // Packet starts on the receive stream, by DW of the beat
    int tlp_starts[RX_BEAT_DWS + 1];
    int short_starts[RX_BEAT_DWS + 1];  // five-DW frames
    int null_starts[RX_BEAT_DWS + 1];  // nullified frames
    int reuse_starts[RX_BEAT_DWS + 1];  // TLPs that follow a nullified frame at once
    int beats_by_starts[RX_BEAT_DWS + 1];  // beats by their number of TLP starts
    int start_info[$];  // frame DWs of each queued packet, 0 for a DLLP, negative when nullified
    bit after_null;

    function new(int port, virtual kus_tb_link_if vif);
      this.port = port;
      this.vif = vif;
      assembler = new($sformatf("port %0d transmit stream", port));
      card_lanes = 16;
      card_speed = 5;
      train_cycles = 24;
      recovery_cycles = 48;
      l1_entry_cycles = 8;
      l1_exit_cycles = 32;
      ready_pct = 100;
      card_enable = 1;
      ignore_disable = 0;
      disable_lag = 0;
      l1_stall = 0;
      drop_cut_frames = 0;
      retrain_drop = 0;
      next_lanes = 0;
      next_speed = 0;
      host_hot_reset = 0;
      keep_through_reset = 0;
      cut_by_reset = 0;
      force_pkt = null;
      force_cycle = -1;
      force_done = -1;
      corrupt_rx_in_flight = 0;
      corrupt_tx_in_flight = 0;
      idle_pct = 20;
      idle_max = 3;
      align_nullified = 0;
      rx_paced = 0;
      rx_paced_any_dw = 0;
      tx_paced = 0;
      ready_in_recovery = 0;
      tx_hold_until = 0;
      rx_bursts = 0;
      log_tx_starts = 0;
      log_rx_starts = 0;
      tx_pace = 0;
      pace_budget = 0;
      pace_dllp_open = 0;
      state = PHY_DOWN;
      timer = 0;
      lanes = 16;
      speed = 5;
      rx_budget = 0;
      tx_budget = 0;
      rx_corrupt = 0;
      tx_corrupt = 0;
      retrain_armed = 1;
      tb_retrain = 0;
      retrains = 0;
      l1_entries = 0;
      link_ups = 0;
      disable_cycles = 0;
      clear_measure();
      clear_starts();
      drive_idle();
    endfunction

    function void clear_starts();
      tlp_starts = '{default: 0};
      short_starts = '{default: 0};
      null_starts = '{default: 0};
      reuse_starts = '{default: 0};
      beats_by_starts = '{default: 0};
      after_null = 0;
    endfunction

    function void clear_measure();
      ready_cycles = 0;
      seg_slots = 0;
      segs_used = 0;
      segs_tlp = 0;
      segs_idle_partial = 0;
      segs_idle_empty = 0;
      segs_idle_credits = 0;
      tx_bytes = 0;
      rx_bytes = 0;
      rx_fifo_peak = 0;
    endfunction

    function void drive_idle();
      vif.rx = '0;
      vif.tx_ready = 1'b0;
      vif.linkup = 1'b0;
      vif.speed = 3'd0;
      vif.width = 5'd0;
      vif.l1 = 1'b0;
      vif.hot_reset_rcvd = 1'b0;
      vif.recovered = 1'b0;
      if (port != 0) begin
        vif.card_present = 1'b1;
        vif.attn_btn = 1'b0;
        vif.pwr_fault = 1'b0;
      end
    endfunction

    function int rate_milli();
      return lane_rate_milli(speed) * lanes;
    endfunction

    // The link may train. A trained link answers a link disable after disable_lag cycles, as a
    // PHY does once its link has left L0.
    function bit allowed();
      bit lagging = disable_lag > 0 && disable_cycles <= disable_lag && state != PHY_DOWN &&
          state != PHY_TRAIN;
      if (!card_enable || vif.phy_rst_n !== 1'b1 || vif.slot_present !== 1'b1) return 0;
      if (vif.chip_rst_n !== 1'b1 && !keep_through_reset) return 0;
      if ((vif.link_disable === 1'b1 && !ignore_disable && !lagging) ||
          vif.hot_reset_send === 1'b1 || host_hot_reset) begin
        return 0;
      end
      if (port != 0 && !(vif.card_present && vif.pwr_en === 1'b1 && vif.perst_n === 1'b1)) begin
        return 0;
      end
      return 1;
    endfunction

    function void go_down();
      if (state != PHY_DOWN && state != PHY_TRAIN) begin
        kus_tb_log::info($sformatf("port %0d: PHY link down", port));
      end
      state = PHY_DOWN;
      rx_dws.delete();
      start_info.delete();
      rx_corrupt = 0;
      tx_corrupt = 0;
      pace_budget = 0;
      pace_dllp_open = 0;
      assembler.flush();
      vif.linkup = 1'b0;
      vif.l1 = 1'b0;
    endfunction

    // Ask for a retrain from the testbench
    function void request_retrain(int new_lanes = 0, int new_speed = 0, bit drop = 0);
      next_lanes = new_lanes;
      next_speed = new_speed;
      retrain_drop = drop;
      tb_retrain = 1;
    endfunction

    function void start_recovery();
      retrains++;
      state = PHY_RECOVERY;
      timer = recovery_cycles;
      if (rx_dws.size() > 0 && corrupt_rx_in_flight) rx_corrupt = 1;
      if (assembler.in_packet && corrupt_tx_in_flight) tx_corrupt = 1;
      if (retrain_drop) begin
        vif.linkup = 1'b0;
        rx_dws.delete();
        start_info.delete();
        assembler.flush();
      end
    endfunction

    function void finish_recovery();
      int slot_lanes = 4 * int'(vif.slot_segs);
      if (next_lanes != 0) lanes = next_lanes;
      if (next_speed != 0) speed = next_speed;
      else if (next_lanes == 0) speed = (speed == card_speed) ? card_speed - 1 : card_speed;
      if (lanes > slot_lanes) lanes = slot_lanes;
      next_lanes = 0;
      next_speed = 0;
      retrain_drop = 0;
      retrain_armed = 0;
      tb_retrain = 0;
      vif.speed = 3'(speed);
      vif.width = 5'(lanes);
      vif.linkup = 1'b1;
      vif.recovered = 1'b1;
      state = PHY_L0;
      user.retrain_finished();
      kus_tb_log::info($sformatf("port %0d: retrained to speed %0d width x%0d", port, speed,
                                 lanes));
    endfunction

    // Update the link state at the falling edge
    function void update_state();
      bit busy;
      vif.recovered = 1'b0;
      disable_cycles = (vif.link_disable === 1'b1) ? disable_cycles + 1 : 0;
      if (!allowed()) begin
        if (state != PHY_DOWN) go_down();
        vif.hot_reset_rcvd = host_hot_reset;
        user.link_state(0, 0);
        return;
      end
      vif.hot_reset_rcvd = 1'b0;
      if (vif.retrain === 1'b0) retrain_armed = 1;
      busy = (rx_dws.size() > 0) || assembler.in_packet;
      case (state)
        PHY_DOWN: begin
          state = PHY_TRAIN;
          timer = train_cycles;
        end
        PHY_TRAIN: begin
          if (timer > 0) timer--;
          else begin
            lanes = card_lanes;
            if (lanes > 4 * int'(vif.slot_segs)) lanes = 4 * int'(vif.slot_segs);
            speed = card_speed;
            vif.speed = 3'(speed);
            vif.width = 5'(lanes);
            vif.linkup = 1'b1;
            state = PHY_L0;
            link_ups++;
            rx_budget = 0;
            tx_budget = 0;
            kus_tb_log::info($sformatf("port %0d: PHY in L0 at speed %0d width x%0d", port, speed,
                                       lanes));
          end
        end
        PHY_L0: begin
          if ((vif.retrain === 1'b1 && retrain_armed) || tb_retrain || user.retrain_wanted()) begin
            start_recovery();
          end else if (vif.l1_enter === 1'b1 && !busy && !l1_stall) begin
            state = PHY_L1;
            timer = l1_entry_cycles;
          end
        end
        PHY_RECOVERY: begin
          // A packet toward the switch is finished before the link goes quiet
          if (rx_dws.size() == 0) begin
            if (timer > 0) timer--;
            else begin
              if (retrain_drop) link_ups++;
              finish_recovery();
            end
          end
        end
        PHY_L1: begin
          if (timer > 0) begin
            timer--;
            if (timer == 0) begin
              vif.l1 = 1'b1;
              l1_entries++;
              kus_tb_log::info($sformatf("port %0d: PHY in L1", port));
            end
          end else if (vif.l1_exit === 1'b1 || user.tx_waiting()) begin
            state = PHY_L1_EXIT;
            timer = l1_exit_cycles;
          end
        end
        PHY_L1_EXIT: begin
          if (timer > 0) timer--;
          else begin
            vif.l1 = 1'b0;
            state = PHY_L0;
            kus_tb_log::info($sformatf("port %0d: PHY left L1", port));
          end
        end
        default: ;
      endcase
      user.link_state(vif.linkup, state != PHY_L0 && !(state == PHY_L1 && timer > 0));
    endfunction

    // Drive the receive DWs and the transmit ready for the coming rising edge. Packets follow one
    // another on any DW, with a few idle DWs before some of them, as the PHY finds them on the
    // link. A paced PHY hands over a full beat only once the link has carried it, so below the
    // slot's rate a packet is spread over beats with whole idle beats between them. It starts each
    // TLP at a segment boundary, or with rx_paced_any_dw at any DW, and never holds back the CRC
    // DW of a DLLP split over two beats.
    function void drive(longint cycle);
      rx_dw_t    beat   [RX_BEAT_DWS];
      int        width;
      int        used;
      kus_dl_pkt pkt;
      longint    cap;
      bit        held;
      for (int d = 0; d < RX_BEAT_DWS; d++) beat[d] = '0;
      width = SEG_DWS * int'(vif.slot_segs);
      used = 0;
      cap = 2 * 128000;
      held = 0;

      // Receive direction
      if (rx_paced && state != PHY_DOWN && state != PHY_TRAIN) begin
        pace_budget += rate_milli();
        if (pace_budget > 4000 * width) pace_budget = 4000 * width;
        held = (pace_budget < 4000 * width) && !pace_dllp_open;
      end
      if (!held && (state == PHY_L0 || (state == PHY_RECOVERY && rx_dws.size() > 0) ||
          (state == PHY_L1 && timer > 0 && rx_dws.size() > 0))) begin
        if (state == PHY_L0) begin
          rx_budget += rate_milli();
          if (rx_budget > cap) rx_budget = cap;
        end
        // Place a burst of DLLPs from DW 0, all in this beat
        if (state == PHY_L0 && rx_burst.size() > 0 && rx_dws.size() == 0) begin
          for (int k = 0; k < width / 2 && rx_burst.size() > 0; k++) begin
            pkt = rx_burst.pop_front();
            start_info.push_back(0);
            pkt_to_dws(pkt, rx_dws);
            rx_bytes += 8;
          end
          rx_bursts++;
        end
        if (force_pkt != null && cycle == force_cycle && rx_dws.size() == 0) begin
          start_info.push_back(force_pkt.is_dllp ? 0 : force_pkt.data.size() / 4);
          pkt_to_dws(force_pkt, rx_dws);
          if (force_pkt.corrupt && !force_pkt.is_dllp) rx_corrupt = 1;
          force_pkt = null;
          force_done = cycle;
        end
        while (used < width) begin
          if (rx_dws.size() == 0) begin
            if (state != PHY_L0 || rx_budget <= 0 || rx_burst.size() > 0) break;
            pkt = user.tx_pull();
            if (pkt == null) break;
            if (pkt.drop) continue;
            if (rx_paced && rx_paced_any_dw) begin
              // Start a TLP at a random DW of its segment, so that its idle beats split segments
              if (!pkt.is_dllp) repeat ($urandom_range(SEG_DWS - 1)) rx_dws.push_back('0);
            end else if (rx_paced && !pkt.is_dllp) begin
              // Start a TLP at a segment boundary, so that its idle beats fall between segments
              repeat ((SEG_DWS - used % SEG_DWS) % SEG_DWS) rx_dws.push_back('0);
            end else if (align_dws.size() > 0 && !pkt.is_dllp &&
                         (pkt.nullify || !align_nullified)) begin
              // Pad so that this TLP starts at the chosen DW
              repeat ((align_dws.pop_front() - used + 2 * width) % width) rx_dws.push_back('0);
            end else if (initfc1_align_dws.size() > 0 && is_initfc1_p(pkt)) begin
              // Pad so that this InitFC1-P starts at the chosen DW
              repeat ((initfc1_align_dws.pop_front() % width - used + width) % width) begin
                rx_dws.push_back('0);
              end
            end else if ($urandom_range(99) < idle_pct) begin
              repeat ($urandom_range(idle_max, 1)) rx_dws.push_back('0);
            end
            start_info.push_back(pkt.is_dllp ? 0 :
                                 (pkt.nullify ? -(pkt.data.size() / 4) : pkt.data.size() / 4));
            pkt_to_dws(pkt, rx_dws);
            // Damage the LCRC of a TLP whose sender asked for it
            if (pkt.corrupt && !pkt.is_dllp) rx_corrupt = 1;
            rx_budget -= 1000 * (pkt.is_dllp ? 8 : pkt.data.size());
            rx_bytes += pkt.is_dllp ? 8 : pkt.data.size();
            user.tx_started(pkt, cycle);
          end
          beat[used] = rx_dws.pop_front();
          if (beat[used].tlp || beat[used].dllp) count_start(used);
          if (log_rx_starts && (beat[used].tlp || beat[used].dllp)) begin
            rx_start_cycle.push_back(cycle);
            rx_start_dw.push_back(used);
            rx_start_word.push_back(beat[used]);
          end
          if (beat[used].valid && beat[used].eop && rx_corrupt) begin
            beat[used].data[7:0] ^= 8'h81;
            rx_corrupt = 0;
          end
          used++;
        end
        if (rx_paced && used > 0) begin
          pace_budget -= 4000 * width;
          pace_dllp_open = (used == width) && beat[width-1].dllp;
        end
      end
      for (int d = 0; d < RX_BEAT_DWS; d++) vif.rx[d] = beat[d];
      if (used > 0) begin
        int starts = 0;
        for (int d = 0; d < used; d++) if (beat[d].tlp) starts++;
        beats_by_starts[starts]++;
      end

      // Transmit direction, with no line budget gathered during a hold
      if (cycle < tx_hold_until) begin
        vif.tx_ready = 1'b0;
      end else if (state == PHY_L0 && tx_paced) begin
        // Take one beat of the slot each time the line has carried one
        tx_pace += rate_milli();
        if (tx_pace > 2 * 4000 * width) tx_pace = 2 * 4000 * width;
        vif.tx_ready = tx_pace >= 4000 * width;
        if (vif.tx_ready) tx_pace -= 4000 * width;
      end else if (state == PHY_L0 || (state == PHY_RECOVERY && ready_in_recovery)) begin
        tx_budget += rate_milli();
        if (tx_budget > cap) tx_budget = cap;
        vif.tx_ready = (tx_budget > 0) && ($urandom_range(99) < ready_pct);
      end else begin
        vif.tx_ready = 1'b0;
      end
    endfunction

    function bit is_initfc1_p(kus_dl_pkt pkt);
      kus_dllp dllp;
      if (!pkt.is_dllp) return 0;
      dllp = kus_dllp::decode(pkt.dllp_content());
      return dllp.kind == DK_INITFC1 && dllp.fc_cls == CLS_P;
    endfunction

    // Count a packet start at DW d of the beat
    function void count_start(int d);
      int info = (start_info.size() > 0) ? start_info.pop_front() : 0;
      if (info == 0) begin
        after_null = 0;
        return;
      end
      tlp_starts[d]++;
      if (info == 5 || info == -5) short_starts[d]++;
      if (info < 0) null_starts[d]++;
      else if (after_null) reuse_starts[d]++;
      after_null = info < 0;
    endfunction

    // Sample the transmit beat accepted at the coming rising edge
    function void sample(longint cycle);
      int        width;
      int        valid_count;
      bit        gap;
      seg_t      seg;
      kus_dl_pkt pkt;
      if (vif.rx_fifo_level > rx_fifo_peak) rx_fifo_peak = vif.rx_fifo_level;
      if (vif.chip_rst_n !== 1'b1 && !(vif.tx_ready === 1'b1 && vif.tx[0].valid === 1'b1)) begin
        end_cut_packet();
      end
      if (vif.tx_ready !== 1'b1) return;
      width = int'(vif.slot_segs);
      valid_count = 0;
      gap = 0;
      if (measure) begin
        ready_cycles++;
        seg_slots += width;
      end

      // The transmitter drops its pipeline at DL_Down, and a link that stays up discards the
      // frame it had partly taken
      if (drop_cut_frames && assembler.in_packet && vif.dl_up !== 1'b1 &&
          (vif.tx[0].valid !== 1'b1 || vif.tx[0].sop === 1'b1)) begin
        kus_tb_log::info($sformatf("port %0d: transmit frame cut at DL_Down, discarded by the PHY",
                                   port));
        assembler.flush();
        tx_corrupt = 0;
      end
      if (assembler.in_packet && vif.tx[0].valid !== 1'b1) begin
        kus_tb_log::error($sformatf("port %0d: idle transmit beat inside a packet", port));
      end
      for (int j = 0; j < width; j++) begin
        seg = vif.tx[j];
        if (seg.valid !== 1'b1) begin
          gap = 1;
          continue;
        end
        if (gap) kus_tb_log::error($sformatf("port %0d: transmit segments not a prefix", port));
        valid_count++;
        if (seg.sop) tx_first_cycle = cycle;
        if (seg.sop && !seg.dllp && log_tx_starts) begin
          tx_start_cycle.push_back(cycle);
          tx_start_seq.push_back(int'(seg.data[11:0]));
        end
        if (measure) begin
          segs_used++;
          if (!(seg.sop && seg.dllp)) segs_tlp++;
        end
        if (seg.sop && seg.dllp) tx_budget -= 8000;
        else tx_budget -= 1000 * (seg.eop ? 4 * (int'(seg.last_dw) + 1) : SEG_BYTES);
        pkt = assembler.push(seg);
        if (pkt != null) begin
          tx_bytes += pkt.is_dllp ? 8 : pkt.data.size();
          user.rx_packet(pkt, tx_first_cycle, tx_corrupt && !pkt.is_dllp);
          if (!pkt.is_dllp) tx_corrupt = 0;
        end
      end
      if (measure) begin
        if (valid_count == 0) begin
          segs_idle_empty += width;
          if (user.credits_out()) segs_idle_credits += width;
        end else begin
          segs_idle_partial += width - valid_count;
        end
      end
      if (assembler.errors > 0) begin
        kus_tb_log::error($sformatf("port %0d: transmit stream rule broken", port));
        assembler.errors = 0;
      end
    endfunction

    // A PHY that keeps its link through the global reset ends the packet that the reset cut
    // short (with EDB on a real link, so the partner discards it), at the first beat of the reset
    // that carries nothing
    function void end_cut_packet();
      if (keep_through_reset && vif.chip_rst_n !== 1'b1 && assembler.in_packet) begin
        kus_tb_log::info($sformatf("port %0d: transmit packet cut by the global reset, ended by the PHY",
                                   port));
        assembler.flush();
        tx_corrupt = 0;
        cut_by_reset++;
      end
    endfunction
  endclass

  // APB3 driver
  class kus_tb_apb;
    virtual kus_tb_apb_if vif;
    int transfers;

    function new(virtual kus_tb_apb_if vif);
      this.vif = vif;
      transfers = 0;
    endfunction

    // One transfer: setup phase, then access phases until PREADY
    task automatic transfer(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output logic slverr,
                            input bit zero_wait = 1);
      int waits = 0;
      @(negedge vif.clk);
      #0.1;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = write ? strb : 4'h0;
      @(negedge vif.clk);
      #0.1;
      vif.penable = 1'b1;
      forever begin
        #0.2;
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > 64) begin
          kus_tb_log::error($sformatf("APB transfer at %04h never completes", addr));
          break;
        end
        @(negedge vif.clk);
        #0.1;
      end
      if (zero_wait && waits > 0 && vif.rst_n === 1'b1) begin
        kus_tb_log::error($sformatf("APB transfer at %04h took %0d wait states", addr, waits));
      end
      rdata = vif.prdata;
      slverr = vif.pslverr;
      transfers++;
      @(negedge vif.clk);
      #0.1;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    endtask

    task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      logic        slverr;
      transfer(1, addr, data, strb, rdata, slverr);
      if (slverr) kus_tb_log::error($sformatf("APB write %04h answered PSLVERR", addr));
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data);
      logic slverr;
      transfer(0, addr, 0, 0, data, slverr);
      if (slverr) kus_tb_log::error($sformatf("APB read %04h answered PSLVERR", addr));
    endtask

    task automatic expect_read(logic [15:0] addr, logic [31:0] expected, string what,
                               logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        kus_tb_log::error($sformatf("APB %s (%04h) reads %08h, expected %08h", what, addr, data,
                                    expected & mask));
      end
    endtask
  endclass

endpackage
