# Switch constraints

# Clock of 600 MHz, times in ps
set clock_period 1667
create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets
# The PHY, hot-plug and APB sides launch and capture in their own registers, so a port keeps
# 60% of the cycle inside the switch and at least 50 ps of hold outside it. The synchronous reset
# gets the same budget, because it reaches the registers through their next-state logic as data
# does. Layout buffers its net in the repair steps before global route, where slacks are checked.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {0.4 * $clock_period}] -clock core_clk $data_inputs
set_input_delay -min 50 -clock core_clk $data_inputs
set_output_delay -max [expr {0.4 * $clock_period}] -clock core_clk [all_outputs]
set_output_delay -min 50 -clock core_clk [all_outputs]

# Transfer inputs of the queues
# kus_voq takes the start, slot, port and class of a transfer from the start register of kus_xbar
# (start_r, start_slot_r, start_dest_r and start_cls_r of kus_xbar_sched), and its end from the
# end queue of a source, so these inputs get the delay of a register output instead of 40% of the
# cycle.
set xfer_register_inputs [get_ports -quiet {i_xfer_start* i_xfer_slot* i_xfer_dest* i_xfer_cls* \
  i_xfer_end* i_xfer_result*}]
if {[llength $xfer_register_inputs] > 0} {
  set_input_delay -max [expr {0.1 * $clock_period}] -clock core_clk $xfer_register_inputs
}

# Link control inputs of the transmitter
# kus_dll_tx takes its DLLP requests, the purge, the TLP enable, the retrain hold and the replay
# limit from registers of kus_dll_rx, kus_dlcm, kus_stack_slot and the CSR block, behind at most
# two gates or the 12-bit decrement of the Ack sequence number, so these inputs get 20% of the
# cycle. The DLLP contents, the source beat and the PHY ready keep the port budget.
if {[llength [get_ports -quiet i_acknak_req]] > 0} {
  set link_register_inputs [get_ports {i_acknak_req i_acknak_nak i_acknak_seq* i_fc_req \
    i_fc_urgent i_pm_req i_tlp_enable i_purge i_retrain_busy i_replay_limit*}]
  set_input_delay -max [expr {0.2 * $clock_period}] -clock core_clk $link_register_inputs
}

# Port state, stack resets, cut-through controls and weights of the crossbar and the queues
# kus_top registers the port state (port_state_r), the stack resets (stack_up_r), the data link
# controls (xbar_csr_dl_r) and the arbitration weights (weight_r) once for kus_xbar and every
# kus_voq, so these inputs of the two units get the delay of a register output instead of 40% of
# the cycle.
if {[llength [get_ports -quiet {o_xfer_start* i_xfer_start*}]] > 0} {
  set shared_state_inputs [get_ports -quiet {i_port_state* i_stack_rst_n* i_csr_dl* i_weight*}]
  if {[llength $shared_state_inputs] > 0} {
    set_input_delay -max [expr {0.1 * $clock_period}] -clock core_clk $shared_state_inputs
  }
}

# Egress buffer read data
# kus_stack_egress takes the read data of its partition from the RAM macros of kus_stack_ebuf
# through one four-way quarter select whose select is a register. The macros give their data
# 218 ps after the clock in the slow-corner library, so these inputs get 20% of the cycle.
set ebuf_read_inputs [get_ports -quiet {i_ram_rd_seg*}]
if {[llength $ebuf_read_inputs] > 0} {
  set_input_delay -max [expr {0.2 * $clock_period}] -clock core_clk $ebuf_read_inputs
}

# Egress FIFO drain input
# kus_stack_egress takes i_down from kus_stack_slot as the OR of the negated DL_Active compare of
# the data link control state register (state_r) and the purge register (purge_r) of its kus_dlcm,
# two levels after those registers, so it gets 20% of the cycle.
set egress_down_inputs [get_ports -quiet {i_down}]
if {[llength $egress_down_inputs] > 0} {
  set_input_delay -max [expr {0.2 * $clock_period}] -clock core_clk $egress_down_inputs
}

# Egress FIFO write inputs
# kus_stack_egress takes the crossbar's beat from the write register of kus_stack, behind the
# compare of its two-bit slot number, so these inputs get 20% of the cycle.
set egress_write_inputs [get_ports -quiet {i_wr_valid i_wr_beat*}]
if {[llength $egress_write_inputs] > 0} {
  set_input_delay -max [expr {0.2 * $clock_period}] -clock core_clk $egress_write_inputs
}

# Live flag of the receive beats
# kus_dll_rx registers the live flag of a beat (beat_live_r) from o_beat_init and o_beat_open of
# kus_dll_rx_dllp behind an OR with its record and two ANDs, and drives i_beat_live of
# kus_dll_rx_dllp and i_live of kus_dll_rx_filter from that register. The outputs keep 80% of the
# cycle and the inputs get the delay of a register output.
set beat_flag_outputs [get_ports -quiet {o_beat_init* o_beat_open}]
if {[llength $beat_flag_outputs] > 0} {
  set_output_delay -max [expr {0.2 * $clock_period}] -clock core_clk $beat_flag_outputs
}
set beat_live_inputs [get_ports -quiet {i_beat_live i_live}]
if {[llength $beat_live_inputs] > 0} {
  set_input_delay -max [expr {0.1 * $clock_period}] -clock core_clk $beat_live_inputs
}
