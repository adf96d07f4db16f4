[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
# Reduce the port count to port 0 and the local port in the proof's copy of the package
exec -- sed -i -e "s/int NUM_DESTS = 10;/int NUM_DESTS = 2;/" -e "s/int LOCAL_PORT = 9;/int LOCAL_PORT = 1;/" -e "s/int NUM_DS_PORTS = 8;/int NUM_DS_PORTS = 1;/" kus_pkg.sv
# Wait one decision for the route pipeline after flush mode, as the local queue instance does, and
# keep 8 spare nodes, since broadcasts are tied off
exec -- sed -i -e "s/localparam int ROUTE_DEPTH = 32;/localparam int ROUTE_DEPTH = 1;/" -e "s/localparam int SPARE_NODES = 16;/localparam int SPARE_NODES = 8;/" kus_voq.sv
exec -- sed -i -e "s/localparam int SPARE_NODES = 16;/localparam int SPARE_NODES = 8;/" kus_voq_bcast.sv
# Stop here if a line above was not found
exec -- grep -q "int NUM_DESTS = 2;" kus_pkg.sv
exec -- grep -q "localparam int ROUTE_DEPTH = 1;" kus_voq.sv
exec -- grep -q "localparam int SPARE_NODES = 8;" kus_voq.sv
exec -- grep -q "localparam int SPARE_NODES = 8;" kus_voq_bcast.sv
# Drop the modules' own assertion statements, whose SVA the formal front end cannot read
exec -- sed -i -e "/^ *[a-z][a-z0-9_]* :$/,/;$/d" kus_fifo.sv kus_ram_1r1w.sv kus_voq_order.sv kus_voq_nodes.sv kus_voq_node_ram.sv kus_voq_queues.sv kus_voq_open.sv kus_voq_clear.sv kus_voq_elig.sv kus_voq_bad.sv kus_voq_bcast.sv kus_voq_walk.sv kus_voq_dec.sv kus_voq_free.sv kus_voq_flush.sv kus_voq_member.sv kus_voq.sv
read_slang --top fv_voq_order kus_pkg.sv kus_xbar_pkg.sv kus_fifo.sv kus_ram_1r1w.sv kus_voq_pkg.sv kus_voq_order.sv kus_voq_nodes.sv kus_voq_node_ram.sv kus_voq_queues.sv kus_voq_open.sv kus_voq_clear.sv kus_voq_elig.sv kus_voq_bad.sv kus_voq_bcast.sv kus_voq_walk.sv kus_voq_dec.sv kus_voq_free.sv kus_voq_flush.sv kus_voq_member.sv kus_voq.sv fv_voq_order.sv
prep -top fv_voq_order

[files]
../../rtl/kus_pkg.sv
../../rtl/xbar/kus_xbar_pkg.sv
../../rtl/lib/kus_fifo.sv
../../rtl/lib/kus_ram_1r1w.sv
../../rtl/voq/kus_voq_pkg.sv
../../rtl/voq/kus_voq_order.sv
../../rtl/voq/kus_voq_nodes.sv
../../rtl/voq/kus_voq_node_ram.sv
../../rtl/voq/kus_voq_queues.sv
../../rtl/voq/kus_voq_open.sv
../../rtl/voq/kus_voq_clear.sv
../../rtl/voq/kus_voq_elig.sv
../../rtl/voq/kus_voq_bad.sv
../../rtl/voq/kus_voq_bcast.sv
../../rtl/voq/kus_voq_walk.sv
../../rtl/voq/kus_voq_dec.sv
../../rtl/voq/kus_voq_free.sv
../../rtl/voq/kus_voq_flush.sv
../../rtl/voq/kus_voq_member.sv
../../rtl/voq/kus_voq.sv
fv_voq_order.sv
