// Top-level source accept tests

// The host writes to port 1 (stack 1) and port 5 (stack 2) in turn, with both queues kept full,
// so that both egress stacks keep offering to the host's source. A burst ends once it has admitted
// its port's quantum while the source has heads for the other port, and a free source accepts the
// offers of the egress stacks in round robin, so neither port may take half of its writes before
// the other has received one.
task automatic test_accept_two_sinks();
  localparam int WRITES = 64;
  localparam int WRITE_DW = 128;
  localparam int LIMIT = 60000;
  int ports[2] = '{1, 5};
  int start[2];
  int got[2];
  int other_at_half[2];
  int queued = 0;
  int waited = 0;
  bring_up();
  wait_idle();
  foreach (ports[k]) begin
    start[k] = node[ports[k]].writes_seen;
    other_at_half[k] = -1;
  end

  // Queue the writes in turn and watch both ports as they arrive
  kus_tb_log::info($sformatf("host writes %0d times %0d bytes to ports 1 and 5 in turn", WRITES,
                             4 * WRITE_DW));
  while (waited < LIMIT) begin
    bit done = 1;
    while (queued < 2 * WRITES && agent[0].queue_room()) begin
      int k = queued % 2;
      node[0].write_mem(node[ports[k]].slice_base(0, 0) + 64'(4 * WRITE_DW * (queued / 2)),
                        WRITE_DW, ports[k]);
      queued++;
    end
    foreach (ports[k]) got[k] = node[ports[k]].writes_seen - start[k];
    foreach (ports[k]) begin
      if (other_at_half[k] < 0 && got[k] >= WRITES / 2) begin
        other_at_half[k] = got[1-k];
        kus_tb_log::info($sformatf("port %0d has %0d writes, port %0d has %0d", ports[k], got[k],
                                   ports[1-k], got[1-k]));
      end
      if (got[k] < WRITES) done = 0;
    end
    if (done) break;
    wait_cycles(1);
    waited++;
  end

  // Check that both ports were served while both had writes queued
  foreach (ports[k]) begin
    if (got[k] != WRITES) begin
      kus_tb_log::error($sformatf("port %0d received %0d of %0d writes in %0d cycles", ports[k],
                                  got[k], WRITES, LIMIT));
    end else if (other_at_half[k] < 1) begin
      kus_tb_log::error($sformatf(
                        "port %0d received %0d writes before port %0d received one, with both queues full",
                        ports[k], WRITES / 2, ports[1-k]));
    end
  end
  wait_idle(80000);
  check_credits_idle();
endtask
