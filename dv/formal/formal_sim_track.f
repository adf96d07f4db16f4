-f rtl/lib.f
rtl/kus_pkg.sv
rtl/ing/kus_ing_pkg.sv
rtl/ing/kus_ing_track.sv
dv/formal/fv_ing_track.sv
dv/formal/tb_fv_ing_track.sv
