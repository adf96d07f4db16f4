// Flow control DLLPs and partner credit limits

module kus_dlcm_fc
  import kus_pkg::*;
  import kus_crc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  dl_state_e                       i_state,
    input  logic                            i_purge,
    input  logic                            i_scaled,
    input  logic        [       15:0]       i_init_period,
    input  logic        [       15:0]       i_update_period,
    // partner FC DLLPs of one beat, the last of each class, and whether the beat is live
    input  logic                            i_live,
    input  logic        [NUM_CLS-1:0]       i_init_valid,
    input  logic        [NUM_CLS-1:0]       i_update_valid,
    input  logic        [NUM_CLS-1:0][31:0] i_fc_word,
    // own credits
    input  fc_set_t                         i_fc_alloc,
    input  fc_set_t                         i_fc_rcvd,
    input  logic                            i_fc_init_ok,
    // receive FIFO holds more than one beat
    input  logic                            i_rx_backlog,
    output logic                            o_init_recorded,
    output logic                            o_init_sent,
    output fc_lim_set_t                     o_fc_limit,
    output fc_set_t                         o_fc_adv,
    output logic                            o_protocol_error,
    output logic                            o_fc_req,
    output logic                            o_fc_urgent,
    output dllp_t                           o_fc_dllp,
    input  logic                            i_fc_sent
);

  localparam logic [FC_HDR_W-1:0] HDR_FIELD_MAX = FC_HDR_W'(127);
  localparam logic [FC_DATA_W-1:0] DATA_FIELD_MAX = FC_DATA_W'(2047);

  // Scale code and its shift, 00 when Scaled FC is off
  function automatic logic [1:0] hdr_scale_of(logic [FC_HDR_W-1:0] value, logic scaled);
    if (!scaled) return 2'b00;
    if (value <= FC_HDR_W'(127)) return 2'b01;
    if (value <= FC_HDR_W'(508)) return 2'b10;
    return 2'b11;
  endfunction

  function automatic logic [1:0] data_scale_of(logic [FC_DATA_W-1:0] value, logic scaled);
    if (!scaled) return 2'b00;
    if (value <= FC_DATA_W'(2047)) return 2'b01;
    if (value <= FC_DATA_W'(8188)) return 2'b10;
    return 2'b11;
  endfunction

  function automatic logic [2:0] shift_of(logic [1:0] scale);
    case (scale)
      2'b10:   return 3'd2;
      2'b11:   return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

  // Own scales, fixed at the first InitFC1
  logic    [NUM_CLS-1:0][1:0] own_hdr_scale_r;
  logic    [NUM_CLS-1:0][1:0] own_data_scale_r;
  fc_set_t                    init_value;
  fc_set_t                    init_value_r;
  logic    [NUM_CLS-1:0][1:0] init_hdr_scale;
  logic    [NUM_CLS-1:0][1:0] init_data_scale;
  logic                       init_held_r;
  logic                       init_frozen_r;

  // The ingress counts received credits across link drops, so the partner's counters are the
  // ingress counters less the received count at InitFC
  fc_set_t                    base_r;
  fc_set_t                    init_offer;
  fc_set_t                    adv_link;

  // Scale that the whole share needs. A port that relinks while its TLPs still hold credits
  // offers less at InitFC, and keeps the scale of its first link after reset so that it can
  // offer the whole share again.
  logic    [NUM_CLS-1:0][1:0] hdr_need_r;
  logic    [NUM_CLS-1:0][1:0] data_need_r;
  logic    [NUM_CLS-1:0][1:0] hdr_need;
  logic    [NUM_CLS-1:0][1:0] data_need;

  // Advertised credits, limited to what the partner's counters can hold. The own counters are
  // registered at the inputs, and the limit is taken from the received credits of the same
  // cycle. Each UpdateFC is then built a cycle ahead, so an UpdateFC carries the allocation of
  // two cycles before it is sent, and a release is seen two cycles late to match.
  fc_set_t                    adv;
  fc_set_t                    room_limit_r;
  fc_set_t                    room_link_r;
  dllp_t   [NUM_CLS-1:0]      update_dllp_r;
  fc_set_t                    update_adv_r;
  dllp_t                      update_dllp;
  fc_set_t                    alloc_q_r;
  fc_set_t                    rcvd_q_r;
  logic    [NUM_CLS-1:0]      changed_r;

  // Hold the header credits while the receive FIFO holds more than one beat. The hold is off in
  // FC_INIT1, because the InitFC offer is taken from i_fc_alloc directly and the held value must
  // not fall behind it.
  fc_set_t                    alloc_guarded;
  logic                       guard_hold;

  assign guard_hold = i_rx_backlog && (i_state == DL_INIT2 || i_state == DL_ACTIVE);

  always_comb begin
    alloc_guarded = i_fc_alloc;
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      if (guard_hold) begin
        alloc_guarded[cls].hdr = alloc_q_r[cls].hdr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_q_r <= alloc_guarded;
    rcvd_q_r  <= i_fc_rcvd;
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      changed_r[cls] <= alloc_guarded[cls] != alloc_q_r[cls];
      room_limit_r[cls].hdr <= i_fc_rcvd[cls].hdr + (HDR_FIELD_MAX << shift_of(
          own_hdr_scale_r[cls]
      ));
      room_limit_r[cls].data <= i_fc_rcvd[cls].data + (DATA_FIELD_MAX << shift_of(
          own_data_scale_r[cls]
      ));
    end
  end

  // Take the base off the room limit as it is registered, with an offset that holds the base, so
  // that the UpdateFC value waits for one subtract and a select rather than for two subtracts.
  // The base and the scales only move before DL_Active, where no UpdateFC is built.
  fc_set_t room_offset_r;

  // Add the data credits in two halves, the upper one for both carries
  // The received count comes late from the port, and a ripple adder of the full width misses
  // the cycle behind it.
  localparam int DATA_LOW_W = FC_DATA_W / 2;
  localparam int DATA_HIGH_W = FC_DATA_W - DATA_LOW_W;

  function automatic logic [FC_DATA_W-1:0] add_carry_select(logic [FC_DATA_W-1:0] left,
                                                            logic [FC_DATA_W-1:0] right);
    logic [DATA_LOW_W:0] low;
    logic [DATA_HIGH_W-1:0] high_carry;
    logic [DATA_HIGH_W-1:0] high_plain;
    low = {1'b0, left[DATA_LOW_W-1:0]} + {1'b0, right[DATA_LOW_W-1:0]};
    high_plain = left[FC_DATA_W-1:DATA_LOW_W] + right[FC_DATA_W-1:DATA_LOW_W];
    high_carry = left[FC_DATA_W-1:DATA_LOW_W] + right[FC_DATA_W-1:DATA_LOW_W] + 1'b1;
    return {low[DATA_LOW_W] ? high_carry : high_plain, low[DATA_LOW_W-1:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      room_offset_r[cls].hdr <= (HDR_FIELD_MAX << shift_of(own_hdr_scale_r[cls])) -
          base_r[cls].hdr;
      room_offset_r[cls].data <= (DATA_FIELD_MAX << shift_of(own_data_scale_r[cls])) -
          base_r[cls].data;
      room_link_r[cls].hdr <= i_fc_rcvd[cls].hdr + room_offset_r[cls].hdr;
      room_link_r[cls].data <= add_carry_select(i_fc_rcvd[cls].data, room_offset_r[cls].data);
    end
  end

  // Form the InitFC offer from the inputs into a register, and the base from the received count
  // of the same cycle, so their sum is the allocation of that cycle
  fc_set_t init_offer_r;
  logic    init_capture;

  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      init_offer_r[cls].hdr  <= i_fc_alloc[cls].hdr - i_fc_rcvd[cls].hdr;
      init_offer_r[cls].data <= i_fc_alloc[cls].data - i_fc_rcvd[cls].data;
    end
  end

  assign init_capture = i_state == DL_INIT1 && !init_frozen_r && i_fc_init_ok;

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      logic [ FC_HDR_W-1:0] hdr_over;
      logic [FC_DATA_W-1:0] data_over;
      hdr_over = room_limit_r[cls].hdr - alloc_q_r[cls].hdr;
      data_over = room_limit_r[cls].data - alloc_q_r[cls].data;
      adv[cls].hdr = hdr_over[FC_HDR_W-1] ? room_limit_r[cls].hdr : alloc_q_r[cls].hdr;
      adv[cls].data = data_over[FC_DATA_W-1] ? room_limit_r[cls].data : alloc_q_r[cls].data;
      adv_link[cls].hdr = hdr_over[FC_HDR_W-1] ? room_link_r[cls].hdr :
          alloc_q_r[cls].hdr - base_r[cls].hdr;
      adv_link[cls].data = data_over[FC_DATA_W-1] ? room_link_r[cls].data :
          alloc_q_r[cls].data - base_r[cls].data;
      init_offer[cls] = init_offer_r[cls];
      hdr_need[cls] = hdr_scale_of(init_offer[cls].hdr, 1'b1);
      data_need[cls] = data_scale_of(init_offer[cls].data, 1'b1);
      if (hdr_need_r[cls] > hdr_need[cls]) begin
        hdr_need[cls] = hdr_need_r[cls];
      end
      if (data_need_r[cls] > data_need[cls]) begin
        data_need[cls] = data_need_r[cls];
      end
    end
  end

  // Remember the largest scale needed since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_need_r  <= '0;
      data_need_r <= '0;
    end else if (init_capture) begin
      hdr_need_r  <= hdr_need;
      data_need_r <= data_need;
    end
  end

  // Take the InitFC values until the first InitFC1 goes out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge || i_state == DL_INACTIVE || i_state == DL_FEATURE) begin
      init_frozen_r    <= 1'b0;
      init_held_r      <= 1'b0;
      base_r           <= '0;
      own_hdr_scale_r  <= '0;
      own_data_scale_r <= '0;
    end else if (i_state == DL_INIT1 && !init_frozen_r) begin
      init_frozen_r <= i_fc_init_ok;
      init_held_r   <= 1'b1;
      base_r        <= rcvd_q_r;
      own_hdr_scale_r  <= init_hdr_scale;
      own_data_scale_r <= init_data_scale;
    end
  end

  // Pick the scales of the InitFC values
  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      init_hdr_scale[cls]  = i_scaled ? hdr_need[cls] : 2'b00;
      init_data_scale[cls] = i_scaled ? data_need[cls] : 2'b00;
    end
  end

  // Clamp the InitFC values to the field
  // The values take no clear, and the held flag zeroes them instead, so that the late reset
  // reaches one flag rather than the clamp of every value.
  always_ff @(posedge i_clk) begin
    if (i_state == DL_INIT1 && !init_frozen_r) begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        init_value_r[cls].hdr  <= init_offer[cls].hdr;
        init_value_r[cls].data <= init_offer[cls].data;
        if (init_offer[cls].hdr > (HDR_FIELD_MAX << shift_of(init_hdr_scale[cls]))) begin
          init_value_r[cls].hdr <= HDR_FIELD_MAX << shift_of(init_hdr_scale[cls]);
        end
        if (init_offer[cls].data > (DATA_FIELD_MAX << shift_of(init_data_scale[cls]))) begin
          init_value_r[cls].data <= DATA_FIELD_MAX << shift_of(init_data_scale[cls]);
        end
      end
    end
  end

  assign init_value = init_held_r ? init_value_r : '0;

  // Build one FC DLLP
  function automatic dllp_t fc_dllp(logic [3:0] kind, logic [1:0] hdr_scale,
                                    logic [FC_HDR_W-1:0] hdr, logic [1:0] data_scale,
                                    logic [FC_DATA_W-1:0] data);
    logic [ 7:0] hdr_field;
    logic [11:0] data_field;
    hdr_field  = 8'(hdr >> shift_of(hdr_scale));
    data_field = 12'(data >> shift_of(data_scale));
    return dllp_from_be({kind, 4'd0, hdr_scale, hdr_field, data_scale, data_field});
  endfunction

  function automatic logic [3:0] kind_of(dl_state_e state, logic [1:0] cls);
    if (state == DL_INIT1) return {2'b01, cls};
    if (state == DL_INIT2) return {2'b11, cls};
    return {2'b10, cls};
  endfunction

  // Init sets resent every period, UpdateFCs after a release and as keepalive
  localparam int KEEP_W = 20;

  // An UpdateFC is also requested once the credits released since the last one exceed this
  // fraction (a right shift) of the InitFC offer, so that a busy partner does not wait for the
  // period. At the x16 reset shares that is 20 headers or 128 data credits of P.
  localparam int BATCH_SHIFT = 4;

  logic      [NUM_CLS-1:0]             pending_r;
  logic      [NUM_CLS-1:0]             urgent_r;
  fc_set_t                             last_adv;
  fc_set_t                             last_adv_r;
  logic      [NUM_CLS-1:0]             last_adv_held_r;
  logic      [NUM_CLS-1:0]             unreported_r;
  logic      [NUM_CLS-1:0][      15:0] age_r;
  logic      [NUM_CLS-1:0][KEEP_W-1:0] keep_r;
  logic      [       15:0]             timer_r;
  logic                                set_sent_r;
  logic                                req_r;
  logic                                req_update_r;
  logic                                req_urgent_r;
  dllp_t                               req_dllp_r;
  logic      [        1:0]             req_cls_r;
  logic      [        1:0]             next_cls;
  logic                                next_any;

  logic                                init_phase;
  logic                                active_phase;
  logic                                init2_entry;
  logic                                active_entry;
  dl_state_e                           state_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_prev_r <= DL_INACTIVE;
    end else begin
      state_prev_r <= i_state;
    end
  end

  assign init2_entry  = i_state == DL_INIT2 && state_prev_r != DL_INIT2;
  assign active_entry = i_state == DL_ACTIVE && state_prev_r != DL_ACTIVE;
  assign init_phase   = (i_state == DL_INIT1 && init_frozen_r) || i_state == DL_INIT2;
  assign active_phase = i_state == DL_ACTIVE;

  // Pick the next class: urgent first, then in P, NP, Cpl order
  always_comb begin
    next_any = 1'b0;
    next_cls = '0;
    for (int cls = NUM_CLS - 1; cls >= 0; cls--) begin
      if (pending_r[cls]) begin
        next_any = 1'b1;
        next_cls = 2'(cls);
      end
    end
    for (int cls = NUM_CLS - 1; cls >= 0; cls--) begin
      if (pending_r[cls] && urgent_r[cls]) begin
        next_cls = 2'(cls);
      end
    end
  end

  // Find releases, and a partner short of credits before them
  logic    [NUM_CLS-1:0]      released;
  logic    [NUM_CLS-1:0]      starved;
  logic    [NUM_CLS-1:0]      taken;
  logic    [ KEEP_W-1:0]      keep_limit;

  // Credits offered beyond the last UpdateFC, and whether they exceed the batch. The difference
  // lags a take by two cycles, so the compare is ignored for two cycles after one.
  fc_set_t                    unsent_r;
  fc_set_t                    batch_r;
  logic    [NUM_CLS-1:0]      plenty_r;
  logic    [NUM_CLS-1:0][1:0] settle_r;
  logic    [NUM_CLS-1:0]      batch_due;

  assign keep_limit = {i_update_period, 4'd0};

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      released[cls] = changed_r[cls];
      starved[cls] = ((last_adv[cls].hdr - rcvd_q_r[cls].hdr) < FC_HDR_W'(1)) ||
                     ((last_adv[cls].data - rcvd_q_r[cls].data) < FC_DATA_W'(32));
      taken[cls] = req_r && req_update_r && i_fc_sent && req_cls_r == 2'(cls);
    end
  end

  // Measure the unsent credits against the batch
  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      batch_r[cls].hdr   <= init_value[cls].hdr >> BATCH_SHIFT;
      batch_r[cls].data  <= init_value[cls].data >> BATCH_SHIFT;
      unsent_r[cls].hdr  <= update_adv_r[cls].hdr - last_adv[cls].hdr;
      unsent_r[cls].data <= update_adv_r[cls].data - last_adv[cls].data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plenty_r <= '0;
      settle_r <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        plenty_r[cls] <= (unsent_r[cls].hdr > batch_r[cls].hdr)
                      || (unsent_r[cls].data > batch_r[cls].data);
        settle_r[cls] <= {settle_r[cls][0], taken[cls]};
      end
    end
  end

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      batch_due[cls] = plenty_r[cls] && unreported_r[cls] && settle_r[cls] == 2'b00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge || i_state == DL_INACTIVE || i_state == DL_FEATURE) begin
      pending_r    <= '0;
      urgent_r     <= '0;
      last_adv_held_r <= '0;
      unreported_r <= '0;
      age_r        <= '0;
      keep_r       <= '0;
      timer_r      <= '0;
      set_sent_r   <= 1'b0;
      req_r        <= 1'b0;
      req_update_r <= 1'b0;
      req_urgent_r <= 1'b0;
      req_dllp_r   <= '0;
      req_cls_r    <= '0;
    end else begin
      // Period timer
      if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end

      if (init_phase) begin
        // Resend the whole set when the period expires
        if (pending_r == '0 && !req_r && (timer_r >= i_init_period || !set_sent_r)) begin
          pending_r <= '1;
          timer_r   <= '0;
        end
        last_adv_held_r <= '1;
      end

      // Age the first release not yet reported. Start in the cycle the InitFC values are taken,
      // because they hold the counters of the cycle before and a release after that is not in
      // them. A release seen here may already be in them, which costs one early UpdateFC.
      // A release seen in the cycle an UpdateFC is taken is not in that DLLP, which was built a
      // cycle earlier, so it starts a new age.
      if (init_capture || init_phase || active_phase) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (taken[cls]) begin
            unreported_r[cls] <= released[cls];
            age_r[cls] <= released[cls] ? 16'd1 : '0;
          end else if (unreported_r[cls]) begin
            if (age_r[cls] != '1) begin
              age_r[cls] <= age_r[cls] + 1'b1;
            end
          end else if (released[cls]) begin
            unreported_r[cls] <= 1'b1;
            age_r[cls] <= 16'd1;
          end
        end
      end

      // Drop the InitFC sets still due
      if (active_entry) begin
        pending_r <= '0;
        urgent_r  <= '0;
      end

      if (active_phase) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (taken[cls]) begin
            last_adv_held_r[cls] <= 1'b1;
            keep_r[cls] <= '0;
          end else if (keep_r[cls] != '1) begin
            keep_r[cls] <= keep_r[cls] + 1'b1;
          end

          // Request after the period, at once for a starved partner, and as keepalive
          if (!(req_r && req_cls_r == 2'(cls)) || taken[cls]) begin
            if (((unreported_r[cls] && age_r[cls] >= i_update_period) || batch_due[cls] ||
                 keep_r[cls] >= keep_limit) && !taken[cls]) begin
              pending_r[cls] <= 1'b1;
            end
            if (released[cls] && starved[cls]) begin
              pending_r[cls] <= 1'b1;
              urgent_r[cls]  <= 1'b1;
            end
          end else if (released[cls] && starved[cls]) begin
            req_urgent_r <= 1'b1;
          end
        end
      end

      // Hold one request until sent
      if (req_r && i_fc_sent) begin
        req_r <= 1'b0;
        req_urgent_r <= 1'b0;
        if (init_phase && pending_r == '0) begin
          set_sent_r <= 1'b1;
        end
      end

      // Send the first InitFC2 set at once
      if (init2_entry) begin
        set_sent_r <= 1'b0;
      end
      if ((!req_r || i_fc_sent) && next_any && (init_phase || (active_phase && !active_entry))) begin
        req_r <= 1'b1;
        req_cls_r <= next_cls;
        req_update_r <= active_phase;
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (next_cls == 2'(cls)) begin
            req_urgent_r <= active_phase && urgent_r[cls];
            pending_r[cls] <= 1'b0;
            urgent_r[cls] <= 1'b0;
            req_dllp_r <= fc_dllp(
                kind_of(
                    i_state, next_cls
                ),
                own_hdr_scale_r[cls],
                init_value[cls].hdr,
                own_data_scale_r[cls],
                init_value[cls].data
            );
          end
        end
      end
    end
  end

  // Keep the last value offered to the partner
  // The values take no clear, and their held flags zero them instead, to keep the late reset off
  // their load logic.
  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      if (init_phase) begin
        last_adv_r[cls].hdr  <= init_value[cls].hdr + base_r[cls].hdr;
        last_adv_r[cls].data <= init_value[cls].data + base_r[cls].data;
      end else if (active_phase && taken[cls]) begin
        last_adv_r[cls] <= update_adv_r[cls];
      end
    end
  end

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      last_adv[cls] = last_adv_held_r[cls] ? last_adv_r[cls] : '0;
    end
  end

  // Build the UpdateFC of every class a cycle ahead, with the value it advertises
  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      update_dllp_r[cls] <= fc_dllp(
          kind_of(
              DL_ACTIVE, 2'(cls)
          ),
          own_hdr_scale_r[cls],
          adv_link[cls].hdr,
          own_data_scale_r[cls],
          adv_link[cls].data
      );
    end
    update_adv_r <= adv;
  end

  always_comb begin
    update_dllp = '0;
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      if (req_cls_r == 2'(cls)) begin
        update_dllp = update_dllp_r[cls];
      end
    end
  end

  // Track the limit that the partner was given, in the ingress counters, for the receiver overflow
  // check. The field drops the bits below the scale factor. The limit moves when an InitFC value
  // is frozen, or a cycle after an UpdateFC is taken, ahead of the DLLP on the link, and holds
  // while the link is down, so that the TLPs still in the ingress are checked against the limit
  // they were sent for.
  fc_set_t                    adv_limit_r;
  fc_set_t                    adv_taken_r;
  fc_set_t                    adv_cut_r;
  logic    [NUM_CLS-1:0]      adv_take_r;
  logic    [NUM_CLS-1:0][3:0] hdr_low;
  logic    [NUM_CLS-1:0][3:0] data_low;

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      hdr_low[cls]  = (4'd1 << shift_of(own_hdr_scale_r[cls])) - 4'd1;
      data_low[cls] = (4'd1 << shift_of(own_data_scale_r[cls])) - 4'd1;
    end
  end

  // Keep the value of each UpdateFC and the bits its field drops, so that the limit waits for one
  // subtract from registers rather than for a take
  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      logic [3:0] hdr_cut;
      logic [3:0] data_cut;
      hdr_cut  = (update_adv_r[cls].hdr[3:0] - base_r[cls].hdr[3:0]) & hdr_low[cls];
      data_cut = (update_adv_r[cls].data[3:0] - base_r[cls].data[3:0]) & data_low[cls];
      adv_taken_r[cls] <= update_adv_r[cls];
      adv_cut_r[cls].hdr <= FC_HDR_W'(hdr_cut);
      adv_cut_r[cls].data <= FC_DATA_W'(data_cut);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adv_take_r  <= '0;
      adv_limit_r <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        adv_take_r[cls] <= active_phase && taken[cls];
        if (init_phase) begin
          adv_limit_r[cls].hdr <= base_r[cls].hdr +
              (init_value[cls].hdr & ~FC_HDR_W'(hdr_low[cls]));
          adv_limit_r[cls].data <= base_r[cls].data +
              (init_value[cls].data & ~FC_DATA_W'(data_low[cls]));
        end else if (adv_take_r[cls]) begin
          adv_limit_r[cls].hdr  <= adv_taken_r[cls].hdr - adv_cut_r[cls].hdr;
          adv_limit_r[cls].data <= adv_taken_r[cls].data - adv_cut_r[cls].data;
        end
      end
    end
  end

  assign o_fc_adv = adv_limit_r;

  // Withdraw the request in the purge cycle, because the request is only cleared after it
  assign o_fc_req = req_r && !i_purge;
  assign o_fc_urgent = req_urgent_r;
  assign o_fc_dllp = req_update_r ? update_dllp : req_dllp_r;
  assign o_init_sent = set_sent_r;

  // Partner limits from InitFC and UpdateFC, scale factors applied
  fc_lim_set_t                    limit_r;
  logic        [NUM_CLS-1:0]      recorded_r;
  logic        [NUM_CLS-1:0][2:0] hdr_shift_r;
  logic        [NUM_CLS-1:0][2:0] data_shift_r;
  logic                           protocol_error_r;
  logic        [NUM_CLS-1:0]      record;
  logic        [NUM_CLS-1:0]      update;

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      record[cls] = i_init_valid[cls] && !recorded_r[cls] &&
          (i_state == DL_FEATURE || i_state == DL_INIT1);
      update[cls] = i_update_valid[cls] && recorded_r[cls] &&
          (i_state == DL_INIT2 || i_state == DL_ACTIVE || (i_state == DL_INIT1 && i_live));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_purge || i_state == DL_INACTIVE) begin
      recorded_r       <= '0;
      hdr_shift_r      <= '0;
      data_shift_r     <= '0;
      protocol_error_r <= 1'b0;
    end else begin
      protocol_error_r <= 1'b0;
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        if (record[cls]) begin
          recorded_r[cls] <= 1'b1;
          hdr_shift_r[cls] <= i_scaled ? shift_of(i_fc_word[cls][23:22]) : 3'd0;
          data_shift_r[cls] <= i_scaled ? shift_of(i_fc_word[cls][13:12]) : 3'd0;
        end else if (update[cls]) begin
          // Flag a finite count for an infinite type
          if (limit_r[cls].hdr_inf && i_fc_word[cls][21:14] != '0) begin
            protocol_error_r <= 1'b1;
          end
          if (limit_r[cls].data_inf && i_fc_word[cls][11:0] != '0) begin
            protocol_error_r <= 1'b1;
          end
        end
      end
    end
  end

  // Record and grow the limits
  // The limits take no clear, and the recorded flags zero them instead, to keep the late reset
  // off their update logic.
  always_ff @(posedge i_clk) begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      logic [          1:0] hdr_scale;
      logic [          1:0] data_scale;
      logic [          7:0] hdr_field;
      logic [         11:0] data_field;
      logic [ FC_HDR_W-1:0] hdr_new;
      logic [FC_DATA_W-1:0] data_new;
      logic [ FC_HDR_W-1:0] hdr_mask;
      logic [FC_DATA_W-1:0] data_mask;
      hdr_scale = i_fc_word[cls][23:22];
      hdr_field = i_fc_word[cls][21:14];
      data_scale = i_fc_word[cls][13:12];
      data_field = i_fc_word[cls][11:0];
      hdr_new = FC_HDR_W'(hdr_field) << hdr_shift_r[cls];
      data_new = FC_DATA_W'(data_field) << data_shift_r[cls];
      hdr_mask = (FC_HDR_W'(256) << hdr_shift_r[cls]) - 1'b1;
      data_mask = (FC_DATA_W'(4096) << data_shift_r[cls]) - 1'b1;

      if (record[cls]) begin
        limit_r[cls].hdr_inf <= hdr_field == '0;
        limit_r[cls].data_inf <= data_field == '0;
        limit_r[cls].hdr <= FC_HDR_W'(hdr_field) << (i_scaled ? shift_of(hdr_scale) : 3'd0);
        limit_r[cls].data <= FC_DATA_W'(data_field) << (i_scaled ? shift_of(data_scale) : 3'd0);
      end else if (update[cls]) begin
        // Limits only grow, so the field's modulus gives the increment
        if (!limit_r[cls].hdr_inf) begin
          limit_r[cls].hdr <= limit_r[cls].hdr + ((hdr_new - limit_r[cls].hdr) & hdr_mask);
        end
        if (!limit_r[cls].data_inf) begin
          limit_r[cls].data <= limit_r[cls].data + ((data_new - limit_r[cls].data) & data_mask);
        end
      end
    end
  end

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      o_fc_limit[cls] = recorded_r[cls] ? limit_r[cls] : '0;
    end
  end

  assign o_init_recorded = &recorded_r;
  assign o_protocol_error = protocol_error_r;

  // Assertions
  a_fc_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_purge || i_state == DL_INACTIVE ||
                                                 i_state == DL_FEATURE)
                   o_fc_req && !i_fc_sent |=> o_fc_req && $stable(
      o_fc_dllp[7:0]
  ));

  a_init_fc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_purge || i_state == DL_INACTIVE ||
                                                 i_state == DL_FEATURE)
                   o_fc_req && !i_fc_sent && !req_update_r |=> $stable(
      o_fc_dllp
  ));

  for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_check
    a_link_values :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_state != DL_ACTIVE)
                     adv_link[cls] == fc_cnt_t'({adv[cls].hdr - base_r[cls].hdr,
                                            adv[cls].data - base_r[cls].data}));

    a_hdr_held_on_backlog :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     guard_hold |=> alloc_q_r[cls].hdr == $past(
        alloc_q_r[cls].hdr
    ));

    a_hdr_offered_within_field :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_state != DL_ACTIVE)
                     (last_adv[cls].hdr - i_fc_rcvd[cls].hdr) <=
                     (HDR_FIELD_MAX << shift_of(
        own_hdr_scale_r[cls]
    )));

    a_data_offered_within_field :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_state != DL_ACTIVE)
                     (last_adv[cls].data - i_fc_rcvd[cls].data) <=
                     (DATA_FIELD_MAX << shift_of(
        own_data_scale_r[cls]
    )));
  end

endmodule
