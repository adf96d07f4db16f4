rtl/kus_pkg.sv
-f rtl/lib.f
-f rtl/dll/dll.f
dv/dll/tb_kus_dll_rx_purge.sv
