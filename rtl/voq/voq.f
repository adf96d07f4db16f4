rtl/voq/kus_voq_pkg.sv
rtl/voq/kus_voq_order.sv
rtl/voq/kus_voq_node_ram.sv
rtl/voq/kus_voq_nodes.sv
rtl/voq/kus_voq_queues.sv
rtl/voq/kus_voq_open.sv
rtl/voq/kus_voq_clear.sv
rtl/voq/kus_voq_elig.sv
rtl/voq/kus_voq_bad.sv
rtl/voq/kus_voq_bcast.sv
rtl/voq/kus_voq_walk.sv
rtl/voq/kus_voq_dec.sv
rtl/voq/kus_voq_free.sv
rtl/voq/kus_voq_flush.sv
rtl/voq/kus_voq_member.sv
rtl/voq/kus_voq.sv
