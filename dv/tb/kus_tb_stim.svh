// Constrained-random stimulus

// Request kinds a node draws
typedef enum int {
  REQ_MEM_WRITE,
  REQ_MEM_READ
} kus_tb_req_kind_e;

// One request, randomized alone where a test wants a single shaped TLP
class kus_tb_item;
  int max_dw;
  int num_targets;
  int read_pct;
  int td_pct;
  int ep_pct;
  int ro_pct;
  int ido_pct;
  int pref_pct;

  rand kus_tb_req_kind_e kind;
  rand int unsigned dws;
  rand int unsigned block;
  rand int unsigned offset;
  rand int unsigned target;
  rand bit td;
  rand bit ep;
  rand bit ro;
  rand bit ido;
  rand bit pref;

  constraint c_kind {
    kind dist {
      REQ_MEM_READ  := read_pct,
      REQ_MEM_WRITE := 100 - read_pct
    };
  }
  constraint c_length {dws inside {[1 : max_dw]};}
  constraint c_address {
    block < 128;
    offset + dws <= 128;
  }
  constraint c_target {target < num_targets;}
  constraint c_attributes {
    ro dist {
      1 := ro_pct,
      0 := 100 - ro_pct
    };
    ido dist {
      1 := ido_pct,
      0 := 100 - ido_pct
    };
    pref dist {
      1 := pref_pct,
      0 := 100 - pref_pct
    };
    if (kind == REQ_MEM_WRITE) {
      td dist {
        1 := td_pct,
        0 := 100 - td_pct
      };
      ep dist {
        1 := ep_pct,
        0 := 100 - ep_pct
      };
    } else {
      !td;
      !ep;
    }
  }

  function new();
    max_dw = 32;
    num_targets = 1;
    read_pct = 40;
    td_pct = 10;
    ep_pct = 0;
    ro_pct = 0;
    ido_pct = 0;
    pref_pct = 0;
  endfunction
endclass

// A run of requests to one target and block range, drawn by one randomize() call. The lengths
// and offsets of its requests are drawn in post_randomize, because the constraint solver is too
// slow to call per request and mishandles constraints on array sizes.
class kus_tb_burst;
  int max_dw;
  int max_count;
  int num_targets;
  int read_pct;
  int td_pct;
  int ep_pct;
  int ro_pct;
  int ido_pct;
  int pref_pct;

  rand kus_tb_req_kind_e kind;
  rand int unsigned count;
  rand int unsigned target;
  rand int unsigned block;
  rand bit td;
  rand bit ep;
  rand bit ro;
  rand bit ido;
  rand bit pref;

  int unsigned dws[$];
  int unsigned offset[$];
  int next;

  constraint c_kind {
    kind dist {
      REQ_MEM_READ  := read_pct,
      REQ_MEM_WRITE := 100 - read_pct
    };
  }
  constraint c_count {count inside {[1 : max_count]};}
  constraint c_target {target < num_targets;}
  constraint c_block {block < 128;}
  constraint c_attributes {
    ro dist {
      1 := ro_pct,
      0 := 100 - ro_pct
    };
    ido dist {
      1 := ido_pct,
      0 := 100 - ido_pct
    };
    pref dist {
      1 := pref_pct,
      0 := 100 - pref_pct
    };
    if (kind == REQ_MEM_WRITE) {
      td dist {
        1 := td_pct,
        0 := 100 - td_pct
      };
      ep dist {
        1 := ep_pct,
        0 := 100 - ep_pct
      };
    } else {
      !td;
      !ep;
    }
  }

  function new();
    max_dw = 32;
    max_count = 8;
    num_targets = 1;
    read_pct = 40;
    td_pct = 10;
    ep_pct = 0;
    ro_pct = 0;
    ido_pct = 0;
    pref_pct = 0;
    next = 0;
  endfunction

  // Size the burst and place each request inside its 512-byte block
  function void post_randomize();
    dws.delete();
    offset.delete();
    for (int i = 0; i < count; i++) begin
      int unsigned length = $urandom_range(max_dw, 1);
      dws.push_back(length);
      offset.push_back($urandom_range(128 - length));
    end
    next = 0;
  endfunction

  function bit empty();
    return next >= dws.size();
  endfunction
endclass

// Traffic mix of a requester, drawn once per scenario
class kus_tb_scenario;
  string name;
  int num_targets;
  bit split_blocks;  // reads use blocks 0 to 63 of a slice and writes blocks 64 to 127

  // Offered load: share of cycles in which the requester tries to issue
  rand int unsigned issue_pct;
  rand int unsigned read_pct;
  rand int unsigned max_dw;
  rand int unsigned max_reads;
  rand int unsigned max_burst;
  rand int unsigned td_pct;
  rand int unsigned ep_pct;
  rand int unsigned ro_pct;
  rand int unsigned ido_pct;
  rand int unsigned pref_pct;

  // Link fault rates, in percent of TLPs, Acks or UpdateFCs
  rand int unsigned lcrc_pct;
  rand int unsigned drop_tlp_pct;
  rand int unsigned drop_ack_pct;
  rand int unsigned drop_fc_pct;
  rand int unsigned nullify_pct;

  constraint c_ranges {
    issue_pct inside {[1 : 100]};
    read_pct <= 100;
    max_dw inside {[1 : 128]};
    max_reads inside {[1 : 1024]};
    max_burst inside {[1 : 32]};
    td_pct <= 100;
    ep_pct <= 100;
    ro_pct <= 100;
    ido_pct <= 100;
    pref_pct <= 100;
    lcrc_pct <= 20;
    drop_tlp_pct <= 20;
    drop_ack_pct <= 50;
    drop_fc_pct <= 50;
    nullify_pct <= 20;
  }

  constraint c_load {
    issue_pct dist {
      [30 : 60] :/ 60,
      [61 : 100] :/ 40
    };
    read_pct dist {
      [20 : 40] :/ 70,
      [41 : 60] :/ 30
    };
    max_dw dist {
      [1 : 16] :/ 20,
      [17 : 64] :/ 60,
      [65 : 128] :/ 20
    };
    max_reads == 16;
    max_burst == 8;
    td_pct dist {
      0 := 40,
      [1 : 20] :/ 60
    };
    ep_pct == 0;
    ro_pct dist {
      0 := 60,
      [1 : 30] :/ 40
    };
    ido_pct dist {
      0 := 60,
      [1 : 30] :/ 40
    };
    pref_pct == 0;
  }

  constraint c_faults {
    lcrc_pct == 0;
    drop_tlp_pct == 0;
    drop_ack_pct == 0;
    drop_fc_pct == 0;
    nullify_pct == 0;
  }

  function new(string name = "random");
    this.name = name;
    num_targets = 1;
    split_blocks = 0;
  endfunction

  function string describe();
    return $sformatf({"scenario %s: issue %0d%% reads %0d%% up to %0d DW, %0d reads open, ",
                      "TD %0d%% EP %0d%% RO %0d%% IDO %0d%% prefetchable %0d%%, faults LCRC %0d%% ",
                      "drop %0d%% Ack %0d%% UpdateFC %0d%% nullify %0d%%"}, name, issue_pct,
                     read_pct, max_dw, max_reads, td_pct, ep_pct, ro_pct, ido_pct, pref_pct,
                     lcrc_pct, drop_tlp_pct, drop_ack_pct, drop_fc_pct, nullify_pct);
  endfunction

  // Copy the mix into a burst before it is randomized
  function void shape(kus_tb_burst burst);
    burst.max_dw = max_dw;
    burst.max_count = max_burst;
    burst.num_targets = num_targets;
    burst.read_pct = read_pct;
    burst.td_pct = td_pct;
    burst.ep_pct = ep_pct;
    burst.ro_pct = ro_pct;
    burst.ido_pct = ido_pct;
    burst.pref_pct = pref_pct;
  endfunction
endclass

// Tray mix of the utilization_mix test: a quarter reads, 1 to 128 DW, every link saturated, up
// to 512 reads open as with 10-bit tags. Reads and writes use separate blocks, so that no write
// waits for a read of its block.
class kus_tb_scn_tray extends kus_tb_scenario;
  constraint c_load {
    issue_pct == 100;
    read_pct == 25;
    max_dw == 128;
    max_reads == 512;
    max_burst == 8;
    td_pct == 0;
    ep_pct == 0;
    ro_pct == 0;
    ido_pct == 0;
    pref_pct == 0;
  }

  function new(string name = "tray");
    super.new(name);
    split_blocks = 1;
  endfunction
endclass

// Mix of the utilization_rw test: as the tray mix, with half the bursts to an endpoint in its
// prefetchable window and every 10-bit tag open, so that open reads never hold a requester back
class kus_tb_scn_rw extends kus_tb_scenario;
  constraint c_load {
    issue_pct == 100;
    read_pct == 25;
    max_dw == 128;
    max_reads == 1024;
    max_burst == 8;
    td_pct == 0;
    ep_pct == 0;
    ro_pct == 0;
    ido_pct == 0;
    pref_pct == 50;
  }

  function new(string name = "rw");
    super.new(name);
    split_blocks = 1;
  endfunction
endclass

// Link faults of the link_errors test, drawn around its fixed rates. Each rate is drawn evenly
// from its range by inside, the same draw as a dist of one range. A dist would fail in Verilator,
// which emits an overriding constraint twice and draws the two copies of a dist apart.
class kus_tb_scn_faults extends kus_tb_scenario;
  constraint c_faults {
    lcrc_pct inside {[2 : 6]};
    drop_tlp_pct inside {[1 : 3]};
    drop_ack_pct inside {[10 : 30]};
    drop_fc_pct inside {[10 : 30]};
    nullify_pct inside {[1 : 3]};
  }

  function new(string name = "faults");
    super.new(name);
  endfunction
endclass

// Slot event of the slot event test and the gate in front of its MSI
typedef enum int {
  SLOT_EV_BUTTON,
  SLOT_EV_FAULT,
  SLOT_EV_COMMAND,
  SLOT_EV_LINK,
  SLOT_EV_PRESENCE
} kus_tb_slot_event_e;

typedef enum int {
  SLOT_GATE_OPEN,
  SLOT_GATE_EVENT,
  SLOT_GATE_HPIE,
  SLOT_GATE_MSI,
  SLOT_GATE_BME,
  SLOT_GATE_BME0
} kus_tb_slot_gate_e;

// One case: the event, the one gate closed for it, how long its pin is held and the idle time
// before it
class kus_tb_slot_case;
  rand kus_tb_slot_event_e kind;
  rand kus_tb_slot_gate_e gate;
  rand int unsigned pulse;
  rand int unsigned gap;

  constraint c_timing {
    pulse inside {[1 : 12]};
    gap inside {[0 : 64]};
  }

  function string describe();
    return $sformatf("%s with %s, pin held %0d cycles after %0d idle", kind.name(), gate.name(),
                     pulse, gap);
  endfunction
endclass
