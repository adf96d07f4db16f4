// Queue types
package kus_voq_pkg;

  import kus_pkg::*;

  // Queue number, sized for an instance with every slot of a stack
  localparam int VOQ_QUEUES_MAX = STACK_SLOTS * NUM_DESTS * NUM_CLS;
  localparam int VOQ_Q_W = $clog2(VOQ_QUEUES_MAX);
  typedef logic [VOQ_Q_W-1:0] voq_qidx_t;

  // Events of one cycle on the queue registers: a pop of the head from each read port, a push
  // in front for a rollback, the unlink of an entry behind the head, and an append at the tail
  typedef struct packed {
    logic      pop_a;
    voq_qidx_t pop_a_q;
    logic      pop_b;
    voq_qidx_t pop_b_q;
    logic      pushf;
    voq_qidx_t pushf_q;
    logic      fix;
    voq_qidx_t fix_q;
    logic      app;
    voq_qidx_t app_q;
  } voq_qevent_t;

endpackage
