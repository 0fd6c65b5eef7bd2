// Records of BTB and FIFO entries, fetch requests and fetch lookups, kept for the targets.
package sav_tgt_btb_pkg;
  import sav_pkg::*;

  localparam longint unsigned Open = 64'hffff_ffff_ffff_ffff;

  typedef enum int {
    SOURCE_WALK,    // BTB install
    SOURCE_TRAIN,   // BTB write without install
    SOURCE_FIFO,    // FIFO push by a walk
    SOURCE_PROMOTE  // FIFO entry moved into the BTB by a hit
  } entry_source_e;

  // One entry of one start, from the cycle it was written until it was replaced or removed
  typedef struct {
    longint unsigned              from_cycle;
    longint unsigned              until_cycle;
    entry_source_e                source;
    logic [BranchOffsetWidth-1:0] offset;
    br_type_e                     branch_type;
    bit                           has_target;   // an indirect installed by a walk has none
    vaddr_t                       target;
  } entry_life_t;

  entry_life_t btb_lives[vaddr_t][$];
  entry_life_t fifo_lives[vaddr_t][$];
  longint unsigned first_request[chunk_addr_t];
  longint unsigned chunk_requests[chunk_addr_t][$];
  longint unsigned btb_writes = 0;
  longint unsigned btb_invalidations = 0;
  longint unsigned fifo_pushes = 0;
  longint unsigned fifo_overwrites = 0;
  longint unsigned promotions = 0;
  longint unsigned walk_cycles = 0;
  longint unsigned walk_lost_cycles = 0;  // walk active, decode ready, no packet

  // Counted outcomes of fetch lookups, the latest per line
  typedef enum int {
    LOOKUP_NONE,         // no counted event: a hit in the array or in a demand MSHR
    LOOKUP_DEMAND_MISS,
    LOOKUP_PB_HIT,       // first fetch hit on a line that a prefetch brought
    LOOKUP_MERGE         // fetch lookup joined a prefetch MSHR
  } lookup_outcome_e;

  lookup_outcome_e lookup_outcomes[line_addr_t];
  longint unsigned lookup_events_unmatched = 0;  // event pulse without a fetch lookup result

  function automatic void close_life(ref entry_life_t lives[vaddr_t][$], input vaddr_t start,
                                     input longint unsigned cycle);
    if (!lives.exists(start) || lives[start].size() == 0) return;
    if (lives[start][$].until_cycle == Open) lives[start][$].until_cycle = cycle;
  endfunction

  function automatic void open_life(ref entry_life_t lives[vaddr_t][$], input vaddr_t start,
                                    input entry_life_t life);
    close_life(lives, start, life.from_cycle);
    lives[start].push_back(life);
  endfunction

  // An entry's in-page target lies in the page of its branch.
  function automatic entry_life_t decode_entry(vaddr_t start, btb_entry_t entry,
                                               logic [VpnWidth-1:0] target_page,
                                               longint unsigned cycle, entry_source_e source);
    entry_life_t life;
    vaddr_t branch_pc = start + vaddr_t'(2 * entry.offset);
    life.from_cycle = cycle;
    life.until_cycle = Open;
    life.source = source;
    life.offset = entry.offset;
    life.branch_type = entry.branch_type;
    life.has_target = entry.far_target || entry.far_index != '1;
    life.target = {
      entry.far_target ? target_page : branch_pc[VaddrWidth-1:PageOffsetWidth],
      entry.target_offset,
      1'b0
    };
    if (!life.has_target) life.target = '0;
    return life;
  endfunction

  // Whether an entry of this start for the branch at branch_pc, with this type and target, was
  // live in the cycle of the request
  function automatic bit live_match(ref entry_life_t lives[vaddr_t][$], input vaddr_t start,
                                    input vaddr_t branch_pc, input br_type_e branch_type,
                                    input vaddr_t target, input longint unsigned request_cycle,
                                    output longint unsigned from_cycle);
    from_cycle = 0;
    if (!lives.exists(start)) return 1'b0;
    foreach (lives[start][i]) begin
      if (lives[start][i].from_cycle < request_cycle &&
          lives[start][i].until_cycle >= request_cycle &&
          start + vaddr_t'(2 * lives[start][i].offset) == branch_pc &&
          lives[start][i].branch_type == branch_type && lives[start][i].has_target &&
          lives[start][i].target == target) begin
        from_cycle = lives[start][i].from_cycle;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endpackage
