// Cover points of the verification plan

// TLP kinds as the cover points name them
typedef enum int {
  COV_MEM_READ,
  COV_MEM_WRITE,
  COV_IO,
  COV_CFG,
  COV_CPL,
  COV_CPL_DATA,
  COV_MSG,
  COV_MSG_DATA,
  COV_OTHER
} kus_tb_cov_kind_e;

// Ordering cases met at an egress port
typedef enum int {
  COV_P_PASSES_NP,
  COV_P_PASSES_CPL,
  COV_RO_CPL_PASSES_P,
  COV_IDO_PASSES_P,
  COV_NP_HELD_BEHIND_P
} kus_tb_cov_order_e;

typedef enum int {
  COV_REPLAY_NAK,
  COV_REPLAY_TIMER,
  COV_REPLAY_ROLLOVER
} kus_tb_cov_replay_e;

typedef enum int {
  COV_CREDIT_EXHAUSTED,
  COV_CREDIT_REFILLED
} kus_tb_cov_credit_e;

typedef enum int {
  COV_HP_PRESENT_RISE,
  COV_HP_PRESENT_FALL,
  COV_HP_BUTTON,
  COV_HP_POWER_FAULT,
  COV_HP_POWER_ON,
  COV_HP_POWER_OFF,
  COV_HP_PERST_RISE,
  COV_HP_LINK_DISABLE,
  COV_HP_SURPRISE_DOWN
} kus_tb_cov_hotplug_e;

typedef enum int {
  COV_CONTAIN_SOFTWARE,
  COV_CONTAIN_SURPRISE_DOWN,
  COV_CONTAIN_UNCORRECTABLE,
  COV_CONTAIN_PRESENCE
} kus_tb_cov_contain_e;

typedef enum int {
  COV_RESET_GLOBAL,
  COV_RESET_STACK1,
  COV_RESET_STACK2,
  COV_RESET_UPSTREAM_HOT
} kus_tb_cov_reset_e;

class kus_tb_cov;
  // Sampled values
  int port;
  int mode;
  kus_tb_cov_kind_e kind;
  int size_dw;
  bit egress;
  kus_tb_cov_order_e order_case;
  kus_tb_cov_replay_e replay_cause;
  int state_from;
  int state_to;
  int transition;
  bit credit_side;
  int credit_class;
  bit credit_data;
  kus_tb_cov_credit_e credit_event;
  kus_tb_cov_hotplug_e hotplug_event;
  kus_tb_cov_contain_e contain_reason;
  kus_tb_cov_reset_e reset_kind;
  bit in_traffic;

  covergroup cg_tlp;
    cp_port: coverpoint port {bins port[] = {[0 : 8]};}
    cp_dir: coverpoint egress {bins ingress = {0}; bins egress = {1};}
    cp_kind: coverpoint kind {
      bins mem_read = {COV_MEM_READ};
      bins mem_write = {COV_MEM_WRITE};
      bins io = {COV_IO};
      bins cfg = {COV_CFG};
      bins cpl = {COV_CPL};
      bins cpl_data = {COV_CPL_DATA};
      bins msg = {COV_MSG};
      bins msg_data = {COV_MSG_DATA};
    }
    cp_size: coverpoint size_dw {
      bins no_data = {0};
      bins dw_1 = {1};
      bins dw_2_16 = {[2 : 16]};
      bins dw_17_64 = {[17 : 64]};
      bins dw_65_127 = {[65 : 127]};
      bins dw_128 = {128};
    }
    cp_mode: coverpoint mode {bins x16 = {0}; bins x8 = {1}; bins x4 = {2};}
    x_port_kind: cross cp_port, cp_kind;
    x_port_size: cross cp_port, cp_size;
    x_mode_kind: cross cp_mode, cp_kind;
    x_mode_size: cross cp_mode, cp_size;
    x_dir_kind: cross cp_dir, cp_kind;
  endgroup

  covergroup cg_order;
    cp_case: coverpoint order_case {
      bins p_passes_np = {COV_P_PASSES_NP};
      bins p_passes_cpl = {COV_P_PASSES_CPL};
      bins ro_cpl_passes_p = {COV_RO_CPL_PASSES_P};
      bins ido_passes_p = {COV_IDO_PASSES_P};
      bins np_held_behind_p = {COV_NP_HELD_BEHIND_P};
    }
    cp_port: coverpoint port {bins port[] = {[0 : 8]};}
  endgroup

  covergroup cg_replay;
    cp_cause: coverpoint replay_cause {
      bins nak = {COV_REPLAY_NAK};
      bins timer = {COV_REPLAY_TIMER};
      bins rollover = {COV_REPLAY_ROLLOVER};
    }
    cp_port: coverpoint port {bins port[] = {[0 : 8]};}
  endgroup

  // The legal transitions of the partner's DLCMSM, one bin each, coded as 8 * from + to over
  // ref_state_e (0 DL_Inactive, 1 DL_Feature, 2 FC_INIT1, 3 FC_INIT2, 4 DL_Active). Written as
  // bins of one coverpoint because Verilator ignores binsof, so a cross could not drop the
  // transitions that the state machine does not have.
  covergroup cg_dlcmsm;
    cp_from: coverpoint state_from {bins state[] = {[0 : 4]};}
    cp_to: coverpoint state_to {bins state[] = {[0 : 4]};}
    cp_port: coverpoint port {bins port[] = {[0 : 8]};}
    cp_transition: coverpoint transition {
      bins inactive_to_feature = {8 * 0 + 1};
      bins inactive_to_init1 = {8 * 0 + 2};
      bins feature_to_init1 = {8 * 1 + 2};
      bins feature_to_inactive = {8 * 1 + 0};
      bins init1_to_init2 = {8 * 2 + 3};
      bins init1_to_inactive = {8 * 2 + 0};
      bins init2_to_active = {8 * 3 + 4};
      bins init2_to_inactive = {8 * 3 + 0};
      bins active_to_inactive = {8 * 4 + 0};
    }
  endgroup

  covergroup cg_credit;
    cp_side: coverpoint credit_side {bins switch_offers = {0}; bins partner_offers = {1};}
    cp_class: coverpoint credit_class {bins posted = {0}; bins non_posted = {1}; bins completion = {2};}
    cp_data: coverpoint credit_data {bins header = {0}; bins data = {1};}
    cp_event: coverpoint credit_event {
      bins exhausted = {COV_CREDIT_EXHAUSTED};
      bins refilled = {COV_CREDIT_REFILLED};
    }
    x_credit: cross cp_side, cp_class, cp_data, cp_event;
  endgroup

  covergroup cg_hotplug;
    cp_event: coverpoint hotplug_event {
      bins present_rise = {COV_HP_PRESENT_RISE};
      bins present_fall = {COV_HP_PRESENT_FALL};
      bins button = {COV_HP_BUTTON};
      bins power_fault = {COV_HP_POWER_FAULT};
      bins power_on = {COV_HP_POWER_ON};
      bins power_off = {COV_HP_POWER_OFF};
      bins perst_rise = {COV_HP_PERST_RISE};
      bins link_disable = {COV_HP_LINK_DISABLE};
      bins surprise_down = {COV_HP_SURPRISE_DOWN};
    }
  endgroup

  covergroup cg_contain;
    cp_reason: coverpoint contain_reason {
      bins software = {COV_CONTAIN_SOFTWARE};
      bins surprise_down = {COV_CONTAIN_SURPRISE_DOWN};
      bins uncorrectable = {COV_CONTAIN_UNCORRECTABLE};
      bins presence = {COV_CONTAIN_PRESENCE};
    }
  endgroup

  covergroup cg_reset;
    cp_kind: coverpoint reset_kind {
      bins global_reset = {COV_RESET_GLOBAL};
      bins stack1 = {COV_RESET_STACK1};
      bins stack2 = {COV_RESET_STACK2};
      bins upstream_hot = {COV_RESET_UPSTREAM_HOT};
    }
    cp_traffic: coverpoint in_traffic {bins idle = {0}; bins traffic = {1};}
    x_reset_traffic: cross cp_kind, cp_traffic;
  endgroup

  // Hit counts kept here as well, because Verilator's get_coverage() returns 0
  int hits_kind[kus_tb_cov_kind_e];
  int hits_order[kus_tb_cov_order_e];
  int hits_replay[kus_tb_cov_replay_e];
  int hits_credit[int];
  int hits_hotplug[kus_tb_cov_hotplug_e];
  int hits_contain[kus_tb_cov_contain_e];
  int hits_reset[int];
  int hits_dlcmsm[int];

  function new();
    cg_tlp = new();
    cg_order = new();
    cg_replay = new();
    cg_dlcmsm = new();
    cg_credit = new();
    cg_hotplug = new();
    cg_contain = new();
    cg_reset = new();
  endfunction

  static function kus_tb_cov_kind_e kind_of(tlp_hdr_t hdr);
    logic [4:0] tlp_type = hdr_type(hdr);
    bit data = hdr_has_data(hdr);
    if (tlp_type == TYPE_MEM) return data ? COV_MEM_WRITE : COV_MEM_READ;
    if (tlp_type == TYPE_IO) return COV_IO;
    if (tlp_type == TYPE_CFG0 || tlp_type == TYPE_CFG1) return COV_CFG;
    if (tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LK) return data ? COV_CPL_DATA : COV_CPL;
    if (tlp_type[4:3] == TYPE_MSG_HI) return data ? COV_MSG_DATA : COV_MSG;
    return COV_OTHER;
  endfunction

  function void sample_tlp(int port, int mode, tlp_hdr_t hdr, bit egress);
    this.port = port;
    this.mode = mode;
    this.kind = kind_of(hdr);
    this.size_dw = hdr_has_data(hdr) ? ((hdr_length(hdr) == 0) ? 1024 : int'(hdr_length(hdr))) : 0;
    this.egress = egress;
    cg_tlp.sample();
    hits_kind[kind]++;
  endfunction

  function void sample_order(int port, kus_tb_cov_order_e order_case);
    this.port = port;
    this.order_case = order_case;
    cg_order.sample();
    hits_order[order_case]++;
  endfunction

  function void sample_replay(int port, kus_tb_cov_replay_e cause);
    this.port = port;
    this.replay_cause = cause;
    cg_replay.sample();
    hits_replay[cause]++;
  endfunction

  function void sample_dlcmsm(int port, int state_from, int state_to);
    this.port = port;
    this.state_from = state_from;
    this.state_to = state_to;
    this.transition = 8 * state_from + state_to;
    cg_dlcmsm.sample();
    hits_dlcmsm[8*state_from+state_to]++;
  endfunction

  function void sample_credit(bit credit_side, int credit_class, bit credit_data,
                             kus_tb_cov_credit_e credit_event);
    this.credit_side = credit_side;
    this.credit_class = credit_class;
    this.credit_data = credit_data;
    this.credit_event = credit_event;
    cg_credit.sample();
    hits_credit[12*credit_side+4*credit_class+2*credit_data+credit_event]++;
  endfunction

  function void sample_hotplug(kus_tb_cov_hotplug_e hotplug_event);
    this.hotplug_event = hotplug_event;
    cg_hotplug.sample();
    hits_hotplug[hotplug_event]++;
  endfunction

  function void sample_contain(kus_tb_cov_contain_e reason);
    this.contain_reason = reason;
    cg_contain.sample();
    hits_contain[reason]++;
  endfunction

  function void sample_reset(kus_tb_cov_reset_e reset_kind, bit in_traffic);
    this.reset_kind = reset_kind;
    this.in_traffic = in_traffic;
    cg_reset.sample();
    hits_reset[2*reset_kind+in_traffic]++;
  endfunction

  // Print the bins this test hit, and the tool's figures where it computes them
  function void summary();
    string text;
    text = "";
    foreach (hits_kind[k]) text = {text, $sformatf(" %s %0d", k.name(), hits_kind[k])};
    $display("COVERAGE TLP kinds:%s", text);
    text = "";
    foreach (hits_order[k]) text = {text, $sformatf(" %s %0d", k.name(), hits_order[k])};
    $display("COVERAGE ordering cases:%s", (text == "") ? " none" : text);
    text = "";
    foreach (hits_replay[k]) text = {text, $sformatf(" %s %0d", k.name(), hits_replay[k])};
    $display("COVERAGE replay causes:%s", (text == "") ? " none" : text);
    $display("COVERAGE DLCMSM transitions: %0d distinct", hits_dlcmsm.num());
    $display("COVERAGE credit events: %0d of 24 side, class, type and event bins", hits_credit.num());
    text = "";
    foreach (hits_hotplug[k]) text = {text, $sformatf(" %s %0d", k.name(), hits_hotplug[k])};
    $display("COVERAGE hot-plug events:%s", (text == "") ? " none" : text);
    text = "";
    foreach (hits_contain[k]) text = {text, $sformatf(" %s %0d", k.name(), hits_contain[k])};
    $display("COVERAGE containment triggers:%s", (text == "") ? " none" : text);
    text = "";
    foreach (hits_reset[k]) begin
      kus_tb_cov_reset_e r = kus_tb_cov_reset_e'(k / 2);
      text = {text, $sformatf(" %s%s %0d", r.name(), (k % 2) ? "_in_traffic" : "", hits_reset[k])};
    end
    $display("COVERAGE resets:%s", (text == "") ? " none" : text);
`ifndef VERILATOR
    $display("COVERAGE covergroups: tlp %0.1f%% order %0.1f%% replay %0.1f%% dlcmsm %0.1f%% credit %0.1f%% hotplug %0.1f%% contain %0.1f%% reset %0.1f%%",
             cg_tlp.get_coverage(), cg_order.get_coverage(), cg_replay.get_coverage(),
             cg_dlcmsm.get_coverage(), cg_credit.get_coverage(), cg_hotplug.get_coverage(),
             cg_contain.get_coverage(), cg_reset.get_coverage());
`else
    $display("COVERAGE covergroups: written to the coverage database (get_coverage() reads 0 here)");
`endif
  endfunction
endclass
