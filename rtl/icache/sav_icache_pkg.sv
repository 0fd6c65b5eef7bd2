// Types shared by the instruction cache submodules.
package sav_icache_pkg;

  // FETCH RESPONSE QUEUE
  typedef enum logic [2:0] {
    FQ_READY   = 3'd0,  // data held in the entry
    FQ_ARRAY   = 3'd1,  // data leaves the macro in this cycle
    FQ_WAIT    = 3'd2,  // waiting for a beat of its MSHR
    FQ_BLOCKED = 3'd3,  // to replay once an MSHR leaves
    FQ_ISSUED  = 3'd4   // replay in the lookup pipeline
  } fetchq_state_e;

  // LOOKUP KINDS
  typedef enum logic [1:0] {
    KIND_SNOOP = 2'd0,
    KIND_FETCH = 2'd1,
    KIND_WALK  = 2'd2
  } lookup_kind_e;

endpackage
