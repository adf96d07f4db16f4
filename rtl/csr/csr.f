rtl/csr/kus_csr_pkg.sv
rtl/csr/kus_csr_port.sv
rtl/csr/kus_csr.sv
