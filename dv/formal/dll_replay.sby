[options]
mode bmc
depth 21

[engines]
abc bmc3

[script]
# Drop the modules' own assertion statements, whose SVA the formal front end cannot read
exec -- sed -i -e "/^ *[a-z][a-z0-9_]* :$/,/;$/d" kus_fifo.sv kus_ram_1r1w.sv kus_lcrc_pipe.sv kus_dll_tx_place.sv kus_dll_tx_number.sv kus_dll_tx_arb.sv kus_dll_tx_in.sv kus_dll_tx_retry.sv kus_dll_tx_sent.sv kus_dll_tx_replay.sv kus_dll_tx.sv
# A limit of 1 cycle, because REPLAY_TIMER starts only when the PHY takes a frame's end, and a
# time-out after 12 cycles falls beyond the bound
read_slang --top fv_dll_replay -G CHECK_COUNTS=0 -G REPLAY_LIMIT=1 kus_pkg.sv kus_crc_pkg.sv kus_fifo.sv kus_ram_1r1w.sv kus_lcrc_pipe.sv kus_dll_tx_place.sv kus_dll_tx_number.sv kus_dll_tx_arb.sv kus_dll_tx_in.sv kus_dll_tx_retry.sv kus_dll_tx_sent.sv kus_dll_tx_replay.sv kus_dll_tx.sv fv_dll_replay.sv
prep -top fv_dll_replay

[files]
../../rtl/kus_pkg.sv
../../rtl/lib/kus_fifo.sv
../../rtl/lib/kus_ram_1r1w.sv
../../rtl/dll/kus_crc_pkg.sv
../../rtl/dll/kus_lcrc_pipe.sv
../../rtl/dll/kus_dll_tx_place.sv
../../rtl/dll/kus_dll_tx_number.sv
../../rtl/dll/kus_dll_tx_arb.sv
../../rtl/dll/kus_dll_tx_in.sv
../../rtl/dll/kus_dll_tx_retry.sv
../../rtl/dll/kus_dll_tx_sent.sv
../../rtl/dll/kus_dll_tx_replay.sv
../../rtl/dll/kus_dll_tx.sv
fv_dll_replay.sv
