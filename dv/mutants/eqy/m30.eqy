# Equivalence of the mutated kus_stack of stack 0, the only stack with slots that it does not
# build, with the original. The UR channel and its arbiter are flattened into the stack, so that
# the proof sees that only a requesting slot's header is ever taken; the slots, the replay
# banks, the receive map and the mode sequencer are black boxes.

[gold]
read_slang --ignore-assertions --top kus_stack -G STACK=0 --blackboxed-module kus_stack_bif --blackboxed-module kus_stack_rb --blackboxed-module kus_stack_rxmap --blackboxed-module kus_stack_slot @GOLD_FILES@
prep -top kus_stack
flatten

[gate]
read_slang --ignore-assertions --top kus_stack -G STACK=0 --blackboxed-module kus_stack_bif --blackboxed-module kus_stack_rb --blackboxed-module kus_stack_rxmap --blackboxed-module kus_stack_slot @GATE_FILES@
prep -top kus_stack
flatten

# Leave the UR headers and the arbiter's grant unmatched, so that the header register of the UR
# channel is proved with the grant worked out from the requests inside its partition. Every
# unmatched net is read by matched registers or nets of the stack, never by a black box only.
[match kus_stack]
gold-nomatch slot_ur_hdr
gold-nomatch u_ur.i_hdr
gold-nomatch u_ur.i_req
gold-nomatch u_ur.load
gold-nomatch u_ur.grant
gold-nomatch u_ur.grant_idx
gold-nomatch u_ur.u_arb.i_req
gold-nomatch u_ur.u_arb.i_advance
gold-nomatch u_ur.u_arb.late_req
gold-nomatch u_ur.u_arb.pool
gold-nomatch u_ur.u_arb.o_grant
gold-nomatch u_ur.u_arb.o_grant_idx
gate-nomatch slot_ur_hdr
gate-nomatch u_ur.i_hdr
gate-nomatch u_ur.i_req
gate-nomatch u_ur.load
gate-nomatch u_ur.grant
gate-nomatch u_ur.grant_idx
gate-nomatch u_ur.u_arb.i_req
gate-nomatch u_ur.u_arb.i_advance
gate-nomatch u_ur.u_arb.late_req
gate-nomatch u_ur.u_arb.pool
gate-nomatch u_ur.u_arb.o_grant
gate-nomatch u_ur.u_arb.o_grant_idx

# Keep the bits of each net in one partition, so that a net is one proof rather than one per
# bit. Partitions of several nets would lose the comparison of a net whose register is in the
# same partition.
[collect kus_stack]
group * \1

[strategy sat]
use sat
depth 2
