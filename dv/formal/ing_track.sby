[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
# Drop the module's own assertion block, whose SVA the formal front end cannot read
exec -- sed -i -e "/^  \/\/ Assertions$/,/^endmodule/{/^endmodule/!d}" kus_ing_track.sv kus_ram_1r1w.sv
read_slang --top fv_ing_track kus_pkg.sv kus_ing_pkg.sv kus_ram_1r1w.sv kus_macro_rf_model.sv kus_macro_sp_model.sv kus_ing_track.sv fv_ing_track.sv
prep -top fv_ing_track

[files]
../../rtl/kus_pkg.sv
../../rtl/ing/kus_ing_pkg.sv
../../rtl/lib/kus_ram_1r1w.sv
../../rtl/lib/macros/kus_macro_rf_model.sv
../../rtl/lib/macros/kus_macro_sp_model.sv
../../rtl/ing/kus_ing_track.sv
fv_ing_track.sv
