rtl/dll/kus_crc_pkg.sv
rtl/dll/kus_dll_rx_pkg.sv
rtl/dll/kus_lcrc_pipe.sv
rtl/dll/kus_dll_rx_dllp.sv
rtl/dll/kus_dll_rx_filter.sv
rtl/dll/kus_dll_rx_fifo_gather.sv
rtl/dll/kus_dll_rx_fifo_drain.sv
rtl/dll/kus_dll_rx_fifo.sv
rtl/dll/kus_dll_rx_seq.sv
rtl/dll/kus_dll_rx.sv
rtl/dll/kus_dll_tx_replay.sv
rtl/dll/kus_dll_tx_in.sv
rtl/dll/kus_dll_tx_place.sv
rtl/dll/kus_dll_tx_number.sv
rtl/dll/kus_dll_tx_arb.sv
rtl/dll/kus_dll_tx_retry.sv
rtl/dll/kus_dll_tx_sent.sv
rtl/dll/kus_dll_tx.sv
rtl/dll/kus_dlcm_fc.sv
rtl/dll/kus_dlcm_pm.sv
rtl/dll/kus_dlcm.sv
