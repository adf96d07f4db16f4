-f rtl/lib.f
dv/lib/tb_kus_sync.sv
