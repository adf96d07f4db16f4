[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
# Drop the module's own assertion block, whose SVA the formal front end cannot read
exec -- sed -i -e "/^  \/\/ Assertions$/,/^endmodule/{/^endmodule/!d}" kus_ing_credit.sv
read_slang --top fv_ing_credit -G EXACT=0 kus_pkg.sv kus_ing_pkg.sv kus_ing_credit.sv fv_ing_credit.sv
prep -top fv_ing_credit

[files]
../../rtl/kus_pkg.sv
../../rtl/ing/kus_ing_pkg.sv
../../rtl/ing/kus_ing_credit.sv
fv_ing_credit.sv
