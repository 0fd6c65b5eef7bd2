// Types and classes shared by the Savona-IFU testbench models.
package sav_tb_pkg;
  import sav_pkg::*;

  typedef longint unsigned cycle_t;
  typedef logic [LineWidth-1:0] line_data_t;

  // LLC read latency
  typedef enum int {
    LAT_FIXED,  // last beat exactly N cycles after the AR handshake, first beat one earlier
    LAT_RANDOM  // first beat after a random delay, second beat a random gap later
  } llc_latency_e;

  // LLC beat order across IDs
  typedef enum int {
    ORDER_IN_ORDER,     // bursts in AR order, never interleaved
    ORDER_OUT_OF_ORDER, // bursts in any order, never interleaved
    ORDER_INTERLEAVED,  // beats of different IDs in any order
    ORDER_BEAT0_FIRST   // beat 0 of every outstanding ID before any beat 1
  } llc_order_e;

  // R error kinds
  typedef enum int {
    RERR_NONE,
    RERR_SLVERR,
    RERR_DECERR,
    RERR_PASS_DIRTY
  } llc_rerr_e;

  // One finished read burst, as logged by the LLC model
  typedef struct {
    ace_id_t    id;
    paddr_t     addr;
    cycle_t     ar_valid_cycle;  // first cycle of ARVALID
    logic       ar_queued;       // ARVALID was already high in the cycle before, for another AR
    cycle_t     ar_cycle;        // AR handshake
    cycle_t     last_cycle;      // RLAST handshake
    logic       error;
    line_data_t data;
  } llc_fill_t;

  function automatic bit acsnoop_invalidating(logic [3:0] snoop);
    return snoop inside {AcsnoopReadUnique, AcsnoopCleanInvalid, AcsnoopMakeInvalid};
  endfunction

  function automatic bit acsnoop_may_share(logic [3:0] snoop);
    return snoop inside {AcsnoopReadOnce, AcsnoopReadShared, AcsnoopReadClean,
                         AcsnoopReadNotSharedDirty, AcsnoopCleanShared};
  endfunction

  function automatic line_addr_t line_of(paddr_t pa);
    return pa[PaddrWidth-1:LineOffsetWidth];
  endfunction

  `include "sav_tb_line_tlm.sv"

endpackage
