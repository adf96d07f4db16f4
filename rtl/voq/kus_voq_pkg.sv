// Queue types
package kus_voq_pkg;

  import kus_pkg::*;

  // Queue number, sized for an instance with every slot of a stack
  localparam int VOQ_QUEUES_MAX = STACK_SLOTS * NUM_DESTS * NUM_CLS;
  localparam int VOQ_Q_W = $clog2(VOQ_QUEUES_MAX);
  typedef logic [VOQ_Q_W-1:0] voq_qidx_t;

  // Path number, sized the same way
  localparam int VOQ_PATHS_MAX = STACK_SLOTS * NUM_DESTS;
  localparam int VOQ_PATH_W = $clog2(VOQ_PATHS_MAX);
  typedef logic [VOQ_PATH_W-1:0] voq_path_t;

  // Number the path of a slot and port, and the queue of a class on it. An instance with one
  // slot numbers its paths by port alone and casts the result to its own narrower width.
  function automatic voq_path_t voq_path_of(int num_slots, slot_t slot, port_t dest);
    if (num_slots > 1) begin
      return voq_path_t'(slot) * voq_path_t'(NUM_DESTS) + voq_path_t'(dest);
    end
    return voq_path_t'(dest);
  endfunction

  function automatic voq_qidx_t voq_queue_of(int num_slots, slot_t slot, port_t dest, cls_e cls);
    return voq_qidx_t'(voq_path_of(num_slots, slot, dest)) * voq_qidx_t'(NUM_CLS) +
        voq_qidx_t'(cls);
  endfunction

  // Events of one cycle on the queue registers: a pop of the head from each read port, a push
  // in front for a rollback, the unlink of an entry behind the head, and an append at the tail.
  // Every event also names its queue one-hot, decoded from registered fields or from the
  // crossbar's start register, so that the queue registers and the ordering take them without
  // a queue number's adder and compare. The one-hot selects are zero without their event. The
  // crossbar's pop also names its path one-hot and its class apart, for the node RAM address.
  typedef struct packed {
    logic                      pop_a;
    voq_qidx_t                 pop_a_q;
    logic [VOQ_QUEUES_MAX-1:0] pop_a_sel;
    logic [VOQ_PATHS_MAX-1:0]  pop_a_psel;
    cls_e                      pop_a_cls;
    logic                      pop_b;
    voq_qidx_t                 pop_b_q;
    logic [VOQ_QUEUES_MAX-1:0] pop_b_sel;
    logic                      pushf;
    voq_qidx_t                 pushf_q;
    logic [VOQ_QUEUES_MAX-1:0] pushf_sel;
    logic                      fix;
    voq_qidx_t                 fix_q;
    logic [VOQ_QUEUES_MAX-1:0] fix_sel;
    logic                      app;
    logic [VOQ_QUEUES_MAX-1:0] app_sel;
  } voq_qevent_t;

  // Step a count of up to 16 bits by one, written out bit by bit. The counts of the queues are
  // stepped ahead of the late events that pick a result, and synthesis shares two arithmetic
  // operators that feed one multiplexer into a single adder behind that multiplexer, so the
  // steps are kept out of its arithmetic.
  localparam int VOQ_STEP_W = 16;
  typedef logic [VOQ_STEP_W-1:0] voq_step_t;

  function automatic voq_step_t voq_increment(voq_step_t value);
    voq_step_t result;
    logic      carry;
    carry = 1'b1;
    for (int i = 0; i < VOQ_STEP_W; i++) begin
      result[i] = value[i] ^ carry;
      carry     = carry && value[i];
    end
    return result;
  endfunction

  function automatic voq_step_t voq_decrement(voq_step_t value);
    voq_step_t result;
    logic      borrow;
    borrow = 1'b1;
    for (int i = 0; i < VOQ_STEP_W; i++) begin
      result[i] = value[i] ^ borrow;
      borrow    = borrow && !value[i];
    end
    return result;
  endfunction

endpackage
