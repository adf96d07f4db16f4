+incdir+dv/unit/voq
rtl/kus_pkg.sv
-f rtl/lib/macros.f
rtl/lib/kus_ram_1r1w.sv
rtl/lib/kus_fifo.sv
rtl/xbar/kus_xbar_pkg.sv
-f rtl/voq/voq.f
dv/unit/voq/tb_kus_voq.sv
