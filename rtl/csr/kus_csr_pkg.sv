// Register block types
package kus_csr_pkg;

  // Error status bits of a port
  localparam int CSR_ERR_BITS = 12;

  // Registers of a port block: error status, replay count, Nak count, receive FIFO rows lost
  localparam int CSR_PORT_REGS = 4;

endpackage
