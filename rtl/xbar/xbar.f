rtl/xbar/kus_xbar_pkg.sv
rtl/xbar/kus_xbar_credit.sv
rtl/xbar/kus_xbar_guard.sv
rtl/xbar/kus_xbar_req.sv
rtl/xbar/kus_xbar_turn.sv
rtl/xbar/kus_xbar_drr.sv
rtl/xbar/kus_xbar_sched.sv
rtl/xbar/kus_xbar_stage.sv
rtl/xbar/kus_xbar_pack.sv
rtl/xbar/kus_xbar_out.sv
rtl/xbar/kus_xbar_gen.sv
rtl/xbar/kus_xbar_build.sv
rtl/xbar/kus_xbar_src.sv
rtl/xbar/kus_xbar.sv
