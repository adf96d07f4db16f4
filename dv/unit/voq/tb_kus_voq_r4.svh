// Staged admission cases of the queue testbench

  // Queue of the staged admission cases
  localparam int R4_DEST = 6;
  // Cycles after the first admission at which a port goes down, covering the admission, the start
  // and the open transfer of the first two entries
  localparam int R4_DOWN_OFFSETS = 7;

  // Where the reported entry is when its bad report is given
  typedef enum int {
    R4_BAD_NEXT,
    R4_BAD_TWO_BEFORE_ADMISSION,
    R4_BAD_BEFORE_ADMISSION,
    R4_BAD_AT_ADMISSION,
    R4_BAD_AT_START,
    R4_BAD_OPEN
  } r4_bad_stage_e;

  // Wait for the admission of one header entry, up to a budget
  task automatic r4_wait_admission(int h, int cycles, output bit seen);
    seen = 1'b0;
    for (int n = 0; (n < cycles) && !seen; n++) begin
      step();
      if (adm_valid_r && (adm_hid_r == h)) seen = 1'b1;
    end
  endtask

  // R4-1: the second entry of a queue is reported bad in the next register or in an admission
  // stage; it must leave exactly once, never be requeued, and the entries around it must leave
  task automatic r4_bad_case(r4_bad_stage_e stage);
    int slot;
    int first;
    int victim;
    bit seen;
    slot = 2 % SLOTS;
    $display("[%0d] directed: bad report of the next entry, stage %0s", cycle, stage.name());
    block_all(1'b1);
    block_enable = 1'b1;
    end_hold     = 1'b1;
    for (int n = 0; n < 3; n++) push(slot, R4_DEST, CLS_P, 0, 0, 'h740, 0);
    run(5);
    if (model.queue[slot][R4_DEST][CLS_P].size() != 3) begin
      model.fail("bad report case: three entries were not queued");
      return;
    end
    first  = model.queue[slot][R4_DEST][CLS_P][0].hid;
    victim = model.queue[slot][R4_DEST][CLS_P][1].hid;
    if (!(next_valid[slot][R4_DEST][CLS_P] && (int'(next[slot][R4_DEST][CLS_P].hid) == victim))) begin
      model.fail($sformatf("bad report case: hid %0d is not shown as the next entry", victim));
    end
    hid_starts[victim] = 0;
    hid_frees[victim]  = 0;
    start_percent      = 100;
    burst_percent      = 100;
    last_s             = slot;
    last_d             = R4_DEST;
    last_c             = int'(CLS_P);

    // Report the entry at the chosen point of its admission
    case (stage)
      R4_BAD_NEXT: begin
        bad_force.push_back(victim);
        run(20);
        blocked[slot][R4_DEST][CLS_P] = 1'b0;
      end
      R4_BAD_TWO_BEFORE_ADMISSION: begin
        bad_force.push_back(victim);
        step();
        blocked[slot][R4_DEST][CLS_P] = 1'b0;
      end
      R4_BAD_BEFORE_ADMISSION: begin
        blocked[slot][R4_DEST][CLS_P] = 1'b0;
        bad_force.push_back(victim);
      end
      R4_BAD_AT_ADMISSION: begin
        blocked[slot][R4_DEST][CLS_P] = 1'b0;
        r4_wait_admission(first, 10, seen);
        bad_force.push_back(victim);
      end
      R4_BAD_AT_START: begin
        blocked[slot][R4_DEST][CLS_P] = 1'b0;
        r4_wait_admission(victim, 10, seen);
        bad_force.push_back(victim);
      end
      default: begin
        blocked[slot][R4_DEST][CLS_P] = 1'b0;
        r4_wait_admission(victim, 10, seen);
        run(3);
        bad_force.push_back(victim);
      end
    endcase
    run(20);
    end_hold = 1'b0;
    drain($sformatf("bad report of the next entry, stage %0s", stage.name()));

    // Check that the reported entry left once and that it started only where its stage allows
    if (hid_frees[victim] != 1) begin
      model.fail($sformatf("hid %0d reported bad was freed %0d times", victim, hid_frees[victim]));
    end
    if (hid_starts[victim] > 1) begin
      model.fail($sformatf("hid %0d reported bad started %0d times", victim, hid_starts[victim]));
    end
    if ((stage <= R4_BAD_TWO_BEFORE_ADMISSION) && (hid_starts[victim] != 0)) begin
      model.fail($sformatf("hid %0d reported bad in the next register was started", victim));
    end
    if ((stage >= R4_BAD_AT_START) && (hid_starts[victim] != 1)) begin
      model.fail($sformatf("hid %0d admitted before its bad report never opened", victim));
    end
    start_percent = 70;
    burst_percent = 60;
  endtask

  // R4-2: posted writes A, B and C of one queue with a read behind them on the same path. A and B
  // are open and C sits in the start register when A ends in retry. C's start is cancelled, both
  // open writes return in order, and the read stays hidden until every write has ended.
  task automatic r4_retry_case();
    int  slot;
    int  order[$];
    int  rb_before;
    bit  read_shown;
    bit  seen;
    slot = 1 % SLOTS;
    $display("[%0d] directed: retry with consecutive admissions of one queue in flight", cycle);
    block_all(1'b1);
    block_enable = 1'b1;
    end_hold     = 1'b1;
    retry_enable = 1'b0;
    for (int n = 0; n < 3; n++) push(slot, R4_DEST, CLS_P, 0, 0, 'h750, 0);
    push(slot, R4_DEST, CLS_NP, 0, 0, 'h751, 0);
    run(5);
    for (int n = 0; n < 3; n++) order.push_back(model.queue[slot][R4_DEST][CLS_P][n].hid);
    start_percent = 100;
    burst_percent = 100;
    last_s        = slot;
    last_d        = R4_DEST;
    last_c        = int'(CLS_P);
    blocked[slot][R4_DEST][CLS_P] = 1'b0;
    r4_wait_admission(order[2], 10, seen);
    if (!seen) model.fail("retry case: the third write was not admitted");
    blocked[slot][R4_DEST][CLS_P] = 1'b1;

    // End the oldest in retry in the next cycle, while the third write is in the start register
    rb_before   = rollbacks;
    force_retry = 1'b1;
    end_hold    = 1'b0;
    if (model.open_left.size() != 0) model.open_left[0] = 0;
    run(1);
    end_hold = 1'b1;
    run(10);
    if (rollbacks != rb_before + 1) model.fail("retry case: the retry did not roll back");
    if (model.open.size() != 0) model.fail("retry case: a transfer stayed open after the retry");
    for (int n = 0; n < 3; n++) begin
      if ((model.queue[slot][R4_DEST][CLS_P].size() <= n) ||
          (model.queue[slot][R4_DEST][CLS_P][n].hid != order[n])) begin
        model.fail($sformatf("retry case: write %0d is not back in its place", n));
      end
    end
    if (!(head_valid[slot][R4_DEST][CLS_P] && (int'(head[slot][R4_DEST][CLS_P].hid) == order[0]))) begin
      model.fail("retry case: the queue is not presented again from the retried write");
    end

    // Let the writes start again and hold their ends: the read must not be shown meanwhile
    read_shown = 1'b0;
    blocked[slot][R4_DEST][CLS_P] = 1'b0;
    for (int n = 0; n < 10; n++) begin
      step();
      if (head_valid[slot][R4_DEST][CLS_NP]) read_shown = 1'b1;
    end
    if (model.open.size() != 3) model.fail("retry case: the writes did not start again");
    if (read_shown) model.fail("retry case: the read was shown while writes ahead of it were open");
    end_hold = 1'b0;
    expect_head(slot, R4_DEST, CLS_NP, 1'b1, 30, "retry case: read shown once the writes ended");
    retry_enable = 1'b1;
    drain("retry with admissions in flight");
  endtask

  // R4-3: a port goes down at one cycle of the admission of its first two entries. Every entry
  // must be either started or flushed, which the reference checks at each start and free.
  task automatic r4_down_case(int offset);
    int slot;
    bit seen;
    int first;
    slot = 0;
    $display("[%0d] directed: port down %0d cycles after an admission", cycle, offset);
    block_all(1'b1);
    block_enable = 1'b1;
    end_hold     = 1'b1;
    for (int n = 0; n < 3; n++) push(slot, R4_DEST, CLS_P, 0, 0, 'h760, 0);
    for (int n = 0; n < 2; n++) push(slot, R4_DEST, CLS_NP, 0, 0, 'h761, 0);
    run(5);
    first         = model.queue[slot][R4_DEST][CLS_P][0].hid;
    start_percent = 100;
    burst_percent = 100;
    last_s        = slot;
    last_d        = R4_DEST;
    last_c        = int'(CLS_P);
    blocked[slot][R4_DEST][CLS_P] = 1'b0;
    r4_wait_admission(first, 10, seen);
    if (!seen) model.fail("port down case: the first write was not admitted");
    run(offset);
    port_up[R4_DEST] = 1'b0;
    down_since[R4_DEST] = down_total[R4_DEST];
    run(10);
    end_hold = 1'b0;
    run(100);
    if (!dest_empty[R4_DEST]) model.fail("port down case: the port was not flushed");
    port_up[R4_DEST] = 1'b1;
    run(50);
    drain($sformatf("port down %0d cycles after an admission", offset));
  endtask

  task automatic run_r4_cases();
    if (!LOCAL) begin
      for (int stage = 0; stage <= int'(R4_BAD_OPEN); stage++) begin
        r4_bad_case(r4_bad_stage_e'(stage));
      end
    end
    r4_retry_case();
    for (int offset = 0; offset < R4_DOWN_OFFSETS; offset++) r4_down_case(offset);
  endtask
