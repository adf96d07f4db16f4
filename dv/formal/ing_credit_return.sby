[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
# Drop the module's own assertion block, whose SVA the formal front end cannot read
exec -- sed -i -e "/^  \/\/ Assertions$/,/^endmodule/{/^endmodule/!d}" kus_ing_credit.sv
# One start a beat, so that the bound reaches a return advertised while the slot is up
read_slang --top fv_ing_credit -G EXACT=1 -G STARTS=1 kus_pkg.sv kus_ing_pkg.sv kus_ing_credit.sv fv_ing_credit.sv
prep -top fv_ing_credit
# Leave the guard's bank check free, so that every decision may advertise or not
cutpoint fv_ing_credit/w:u_credit.pass
opt_clean

[files]
../../rtl/kus_pkg.sv
../../rtl/ing/kus_ing_pkg.sv
../../rtl/ing/kus_ing_credit.sv
fv_ing_credit.sv
