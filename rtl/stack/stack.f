rtl/stack/kus_stack_egress.sv
rtl/stack/kus_stack_slot.sv
rtl/stack/kus_stack_rb.sv
rtl/stack/kus_stack_ebuf.sv
rtl/stack/kus_stack_rxmap.sv
rtl/stack/kus_stack_bif.sv
rtl/stack/kus_stack_ur.sv
rtl/stack/kus_stack.sv
