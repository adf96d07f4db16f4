-f rtl/lib.f
rtl/kus_pkg.sv
rtl/ing/kus_ing_pkg.sv
rtl/ing/kus_ing_place.sv
rtl/ing/kus_ing_credit.sv
rtl/dll/kus_crc_pkg.sv
rtl/dll/kus_lcrc_pipe.sv
rtl/dll/kus_dll_tx_replay.sv
rtl/dll/kus_dll_tx_place.sv
rtl/dll/kus_dll_tx_number.sv
rtl/dll/kus_dll_tx_arb.sv
rtl/dll/kus_dll_tx_in.sv
rtl/dll/kus_dll_tx_retry.sv
rtl/dll/kus_dll_tx_sent.sv
rtl/dll/kus_dll_tx.sv
rtl/xbar/kus_xbar_pkg.sv
-f rtl/voq/voq.f
dv/formal/fv_ing_place.sv
dv/formal/fv_ing_banks.sv
dv/formal/fv_ing_credit.sv
dv/formal/fv_dll_replay.sv
dv/formal/fv_voq_order.sv
dv/formal/tb_fv_ing_place.sv
dv/formal/tb_fv_ing_banks.sv
dv/formal/tb_fv_ing_credit.sv
dv/formal/tb_fv_dll_replay.sv
dv/formal/tb_fv_voq_order.sv
