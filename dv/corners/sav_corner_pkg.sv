// Values the bound corner monitors leave for the corner testbench.
package sav_corner_pkg;
  import sav_pkg::*;
  import sav_bpu_pkg::*;

  // One write into a BTB way macro
  typedef struct {
    int unsigned way;
    int unsigned row;
    btb_entry_t  entry;
  } way_write_t;

  // BTB write handshake of the current cycle
  bit btb_write_seen;
  bit btb_write_offered;
  bit btb_write_ready;
  btb_write_t btb_write_value;

  // prefetch FIFO push of the current cycle
  bit fifo_push_valid;
  vaddr_t fifo_push_start;
  btb_entry_t fifo_push_entry;
  logic [VpnWidth-1:0] fifo_push_target_page;

  // write queue drop of the current cycle
  bit queue_drop;
  btb_set_t queue_drop_set;
  btb_tag_t queue_drop_tag;
  int queue_count;  // writes held in the queue

  // way macro writes, taken by the corner testbench every cycle
  int unsigned way_count = 0;
  way_write_t way_writes[$];

  function automatic int unsigned add_way();
    way_count++;
    return way_count - 1;
  endfunction
endpackage
