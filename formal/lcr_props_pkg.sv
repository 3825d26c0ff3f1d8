// Bounds shared by the proofs and the testbench copies of their properties.
package lcr_props_pkg;

  // CACHE SIDE OF THE STORE BUFFER
  localparam int unsigned CSB_READY_BOUND = 1;  // cycles an offer waits for drain_ready_i
  localparam int unsigned CSB_ANSWER_BOUND = 2;  // cycles from acceptance to the answer
  localparam int unsigned CSB_RETRY_BOUND = 2;  // cycles from DRAIN_NEED_M to retry_i
  localparam int unsigned CSB_DRAIN_BOUND = 30;  // cycles from the last write to an empty buffer

  // MISS PATH, testbench only
  localparam int unsigned MSHR_GACK_BOUND = 64;  // cycles from the last grant beat to the grant-ack
  localparam int unsigned MSHR_WAKE_BOUND = 1000;  // cycles from a load's wait to the fill event of its id

endpackage
