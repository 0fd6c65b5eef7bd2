// Hash functions and request types private to the BPU and the BTB.
package sav_bpu_pkg;
  import sav_pkg::*;

  localparam int unsigned BtbMaxSetWidth = 10;
  localparam int unsigned BtbTagWidth = 6;
  localparam int unsigned GshareIndexWidth = 14;
  localparam int unsigned GshareColumnWidth = 5;
  localparam int unsigned BtbQueueDepth = 8;
  localparam int unsigned BtbQueueAgeLimit = 8;

  typedef logic [BtbMaxSetWidth-1:0] btb_set_t;
  typedef logic [BtbTagWidth-1:0] btb_tag_t;
  typedef logic [GhistWidth-1:0] ghist_t;

  // BTB write request
  // A way is carried when known. A request without one reads its set
  // before it is written.
  typedef struct packed {
    vaddr_t                 start;
    logic                   install;      // stalls when the queue is full instead of being dropped
    logic                   way_valid;
    logic [BtbWayWidth-1:0] way;
    btb_entry_t             entry;        // tag and far index are filled in by the BTB
    logic [VpnWidth-1:0]    target_page;  // far-table data when entry.far_target is set
  } btb_write_t;

  // Indirect jump installed by a walk before training: no far target and
  // every far-index bit set. Training and far entries never write this value.
  localparam logic [FarIndexWidth-1:0] NoTargetIndex = '1;

  // Walk result, pushed from B2 in place of the missed lookup
  typedef struct packed {
    block_length_t length;
    vaddr_t        fall_through;
    br_type_e      branch_type;
    vaddr_t        target;        // direct target, zero for indirect and sequential
  } walk_result_t;

  // SET INDEX AND TAG
  // The index is the parcel address folded once onto itself, and the tag
  // folds every bit above the index, so (index, tag) names a start uniquely
  // within 2^(tag width) aliases.
  function automatic btb_set_t btb_index(vaddr_t start, int unsigned set_width);
    btb_set_t index;
    index = '0;
    for (int unsigned i = 0; i < BtbMaxSetWidth; i++) begin
      if (i < set_width) begin
        index[i] = start[1+i] ^ start[1+set_width+i];
      end
    end
    return index;
  endfunction

  function automatic btb_tag_t btb_tag(vaddr_t start, int unsigned set_width);
    logic [VaddrWidth-1:0] upper;
    btb_tag_t tag;
    upper = start >> (set_width + 1);
    tag   = '0;
    for (int unsigned i = 0; i < VaddrWidth; i += BtbTagWidth) begin
      tag ^= BtbTagWidth'(upper >> i);
    end
    return tag;
  endfunction

  // FAR-TABLE INDEX
  function automatic logic [FarIndexWidth-1:0] far_index(logic [VpnWidth-1:0] page);
    logic [FarIndexWidth-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < VpnWidth; i += FarIndexWidth) begin
      index ^= FarIndexWidth'(page >> i);
    end
    return index;
  endfunction

  // GSHARE INDEX
  // The counter is chosen by block start, so one block has one counter.
  // verilator lint_off UNUSEDSIGNAL
  // Only the low parcel bits of the start index the table.
  function automatic logic [GshareIndexWidth-1:0] gshare_index(vaddr_t start, ghist_t ghist);
    return start[GshareIndexWidth:1] ^ GshareIndexWidth'(ghist);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
