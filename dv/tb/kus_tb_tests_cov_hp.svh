// Containment tests for the cover points

// Contain one port by one trigger and release it, and count the reason only if that went as
// specified
task automatic cov_contain(int port, int peer, string trigger, int reason,
                           kus_tb_cov_contain_e bin);
  int errors = total_errors();
  contain_once(port, peer, trigger, reason);
  if (total_errors() == errors) note_containment(bin);
endtask

// Every containment trigger on a port of each stack while a peer carries traffic
task automatic test_cov_hp();
  int ports[2] = '{2, 8};
  bring_up_modes();
  foreach (ports[i]) begin
    int port = ports[i];
    int peer;
    if (!port_present(port)) begin
      kus_tb_log::error($sformatf("port %0d absent in the modes of this row", port));
      continue;
    end
    watch_handover(port);
    peer = other_port(port);
    cov_contain(port, peer, "software", 0, COV_CONTAIN_SOFTWARE);
    cov_contain(port, peer, "surprise_down", 1, COV_CONTAIN_SURPRISE_DOWN);
    cov_contain(port, peer, "presence", 2, COV_CONTAIN_PRESENCE);
    cov_contain(port, peer, "uncorrectable", 3, COV_CONTAIN_UNCORRECTABLE);
  end
  check_credits_shares();
endtask
