rtl/kus_pkg.sv
-f rtl/lib.f
-f rtl/dll/dll.f
dv/common/kus_dl_ref_pkg.sv
dv/dll/tb_kus_dll_slot.sv
dv/dll/tb_kus_dll_init.sv
