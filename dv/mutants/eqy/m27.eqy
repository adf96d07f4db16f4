# Equivalence of the mutated kus_top with the original, its units kept as black boxes, because
# the fault sits in the port-vector defaults of kus_top itself

[gold]
read_slang --ignore-assertions --top kus_top --blackboxed-module kus_cfg --blackboxed-module kus_csr --blackboxed-module kus_hpc --blackboxed-module kus_hpc_route --blackboxed-module kus_ing --blackboxed-module kus_route --blackboxed-module kus_stack --blackboxed-module kus_voq --blackboxed-module kus_xbar @GOLD_FILES@
prep -top kus_top

[gate]
read_slang --ignore-assertions --top kus_top --blackboxed-module kus_cfg --blackboxed-module kus_csr --blackboxed-module kus_hpc --blackboxed-module kus_hpc_route --blackboxed-module kus_ing --blackboxed-module kus_route --blackboxed-module kus_stack --blackboxed-module kus_voq --blackboxed-module kus_xbar @GATE_FILES@
prep -top kus_top

# Keep the bits of each net in one partition, so that a net is one proof rather than one per
# bit. Partitions of several nets would lose the comparison of a net whose register is in the
# same partition.
[collect kus_top]
group * \1

[strategy sat]
use sat
depth 2
