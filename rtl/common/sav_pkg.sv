// Types, widths and fixed sizes shared by every Savona-IFU unit.
package sav_pkg;

  // ADDRESSES
  localparam int unsigned VaddrWidth = 48;
  localparam int unsigned PaddrWidth = 48;
  localparam int unsigned PcWidth = 64;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned VpnWidth = VaddrWidth - PageOffsetWidth;
  localparam int unsigned PpnWidth = PaddrWidth - PageOffsetWidth;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = PaddrWidth - LineOffsetWidth;
  localparam int unsigned ChunkBytes = 32;
  localparam int unsigned ChunkOffsetWidth = 5;
  localparam int unsigned ChunkAddrWidth = PaddrWidth - ChunkOffsetWidth;
  localparam int unsigned ChunkWidth = 8 * ChunkBytes;
  localparam int unsigned ParcelWidth = 16;
  localparam int unsigned ParcelsPerChunk = ChunkBytes / 2;
  localparam int unsigned ParcelIndexWidth = 4;
  localparam int unsigned LineWidth = 8 * LineBytes;

  typedef logic [VaddrWidth-1:0] vaddr_t;
  typedef logic [PaddrWidth-1:0] paddr_t;
  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [VpnWidth-1:0] vpn_t;
  typedef logic [PpnWidth-1:0] ppn_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [ChunkAddrWidth-1:0] chunk_addr_t;
  typedef logic [ChunkWidth-1:0] chunk_data_t;
  typedef logic [ParcelWidth-1:0] parcel_t;

  // DEFAULT SIZES (module parameters, tested ranges in the specification)
  localparam int unsigned DefaultBtbEntries = 4096;
  localparam int unsigned DefaultFtqDepth = 32;
  localparam int unsigned DefaultMshrCount = 24;
  localparam int unsigned DefaultPbLines = 16;

  // FIXED SIZES
  localparam int unsigned BtbWays = 4;
  localparam int unsigned BtbWayWidth = 2;
  localparam int unsigned BtbFifoEntries = 32;
  localparam int unsigned FarEntries = 256;
  localparam int unsigned FarIndexWidth = 8;
  localparam int unsigned GhistWidth = 14;
  localparam int unsigned GshareCounters = 16384;
  localparam int unsigned GshareRowCounters = 32;
  localparam int unsigned GshareRowWidth = 2 * GshareRowCounters;
  localparam int unsigned GshareRows = GshareCounters / GshareRowCounters;
  localparam int unsigned GshareRowIndexWidth = 9;
  localparam int unsigned RasDepth = 32;
  localparam int unsigned RasIndexWidth = 5;
  localparam int unsigned IcacheWays = 4;
  localparam int unsigned IcacheWayWidth = 2;
  localparam int unsigned IcacheSets = 256;
  localparam int unsigned IcacheSetWidth = 8;
  localparam int unsigned IcacheTagWidth = PaddrWidth - IcacheSetWidth - LineOffsetWidth;
  localparam int unsigned WalkMaxLines = 4;
  localparam int unsigned ThrottleWidth = 4;
  localparam int unsigned ThrottleMax = 8;

  // BLOCKS
  // A block ID is {wrap, index} right-aligned, so an FTQ of depth D uses
  // the low $clog2(D)+1 bits and drives the rest to zero.
  localparam int unsigned BlockIdWidth = 6;
  localparam int unsigned BlockLengthWidth = 8;  // parcels, at most 4 lines plus one straddle
  localparam int unsigned BranchOffsetWidth = 8;  // parcels from block start

  typedef logic [BlockIdWidth-1:0] block_id_t;
  typedef logic [BlockLengthWidth-1:0] block_length_t;

  // Distance of a block ahead of the read pointer, which also orders the marks of two blocks
  // that fetch has not left.
  function automatic block_id_t block_distance(block_id_t block, block_id_t read,
                                               int unsigned ftq_depth);
    return (block - read) & block_id_t'(2 * ftq_depth - 1);
  endfunction

  // Fetch has left a block once the block lies behind the read pointer of the L1-I, the
  // block of the oldest fetch request not yet looked up. A marked block is at most
  // FtqDepth + 1 blocks ahead of that pointer (the block after a walk that waits behind a
  // full FTQ), and the pointer moves at most FtqDepth - 2 blocks per cycle, so a block just
  // passed lies 1 to FtqDepth - 2 behind it. The distance modulo 2 * FtqDepth tells the two
  // apart, because every holder checks its block in every cycle.
  function automatic logic fetch_left_block(block_id_t block, block_id_t read,
                                            int unsigned ftq_depth);
    return block_distance(block, read, ftq_depth) > block_id_t'(ftq_depth + 1);
  endfunction

  // BRANCH TYPES
  // Calls and returns follow the link-register hints (x1 or x5).
  typedef enum logic [2:0] {
    BR_NONE     = 3'd0,  // sequential block, or no branch at this parcel
    BR_COND     = 3'd1,
    BR_JUMP     = 3'd2,  // jal or c.j, rd not a link register
    BR_CALL     = 3'd3,  // jal or c.jal with rd a link register
    BR_IND      = 3'd4,  // jalr, no link hint
    BR_IND_CALL = 3'd5,  // jalr with rd a link register, rs1 not a link or rs1 == rd
    BR_RET      = 3'd6,  // jalr with rs1 a link register, rd not a link
    BR_RET_CALL = 3'd7   // pop then push: rd and rs1 links and rs1 != rd
  } br_type_e;

  // BACK-END PORTS
  typedef enum logic [1:0] {
    CAUSE_MISPREDICT = 2'd0,
    CAUSE_EXCEPTION  = 2'd1,
    CAUSE_FENCE_I    = 2'd2
  } redirect_cause_e;

  typedef struct packed {
    redirect_cause_e cause;
    vaddr_t          target;
    block_id_t       block_id;
    logic            keep;
    vaddr_t          branch_pc;
    br_type_e        branch_type;
    logic            branch_compressed;
    logic            taken;
  } redirect_t;

  typedef struct packed {
    block_id_t block_id;
    logic      last;
    logic      branch_valid;
    vaddr_t    branch_pc;
    br_type_e  branch_type;
    logic      branch_compressed;
    logic      taken;
    vaddr_t    target;
  } commit_t;

  // DECODE PACKET
  // Parcel i sits at pc + 2*i. Valid parcels form a prefix and hold whole
  // instructions only.
  typedef struct packed {
    pc_t                                         pc;
    logic [ParcelsPerChunk-1:0][ParcelWidth-1:0] parcels;
    logic [ParcelsPerChunk-1:0]                  parcel_valid;
    logic [ParcelsPerChunk-1:0]                  inst_start;
    logic [ParcelsPerChunk-1:0]                  inst_32;
    br_type_e [ParcelsPerChunk-1:0]              branch_class;
    block_id_t                                   block_id;
    logic                                        split_valid;
    logic [ParcelIndexWidth-1:0]                 split_index;
    logic                                        pred_taken;
    pc_t                                         pred_target;
    logic                                        page_fault;
    logic                                        access_fault;
    logic                                        upper_half;
  } dec_packet_t;

  // TRANSLATION
  typedef enum logic [1:0] {
    XLATE_OK           = 2'd0,
    XLATE_MISS         = 2'd1,
    XLATE_PAGE_FAULT   = 2'd2,
    XLATE_ACCESS_FAULT = 2'd3
  } xlate_result_e;

  typedef struct packed {
    vpn_t vpn;
    logic prefetch;  // prefetch kind never walks page tables
  } xlate_req_t;

  typedef struct packed {
    ppn_t          ppn;
    xlate_result_e result;
  } xlate_resp_t;

  // ACE
  localparam int unsigned AceIdWidth = 5;
  localparam int unsigned AceDataWidth = ChunkWidth;

  typedef logic [AceIdWidth-1:0] ace_id_t;

  localparam logic [3:0] ArsnoopReadClean = 4'b0010;
  localparam logic [1:0] ArdomainInner = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [2:0] ArprotInstruction = 3'b100;

  localparam logic [3:0] AcsnoopReadOnce = 4'b0000;
  localparam logic [3:0] AcsnoopReadShared = 4'b0001;
  localparam logic [3:0] AcsnoopReadClean = 4'b0010;
  localparam logic [3:0] AcsnoopReadNotSharedDirty = 4'b0011;
  localparam logic [3:0] AcsnoopReadUnique = 4'b0111;
  localparam logic [3:0] AcsnoopCleanShared = 4'b1000;
  localparam logic [3:0] AcsnoopCleanInvalid = 4'b1001;
  localparam logic [3:0] AcsnoopMakeInvalid = 4'b1101;
  localparam logic [3:0] AcsnoopDvmComplete = 4'b1110;
  localparam logic [3:0] AcsnoopDvmMessage = 4'b1111;

  localparam int unsigned CrrespIsShared = 3;  // bit index in CRRESP

  typedef struct packed {
    ace_id_t    id;
    paddr_t     addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] snoop;
    logic [1:0] domain;
    logic [1:0] bar;
  } ace_ar_t;

  typedef struct packed {
    ace_id_t     id;
    chunk_data_t data;
    logic [3:0]  resp;  // [1:0] RESP, [2] PassDirty, [3] IsShared
    logic        last;
  } ace_r_t;

  typedef struct packed {
    paddr_t     addr;
    logic [3:0] snoop;
    logic [2:0] prot;
  } ace_ac_t;

  typedef struct packed {logic [4:0] resp;} ace_cr_t;

  typedef struct packed {
    chunk_data_t data;
    logic        last;
  } ace_cd_t;

  typedef struct packed {
    ace_id_t    id;
    paddr_t     addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [2:0] snoop;
    logic [1:0] domain;
    logic [1:0] bar;
  } ace_aw_t;

  typedef struct packed {
    chunk_data_t           data;
    logic [ChunkBytes-1:0] strb;
    logic                  last;
  } ace_w_t;

  typedef struct packed {
    ace_id_t    id;
    logic [1:0] resp;
  } ace_b_t;

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  typedef struct packed {
    logic [ApbAddrWidth-1:0] addr;
    logic                    write;
    logic [ApbDataWidth-1:0] wdata;
  } apb_req_t;

  // FTQ ENTRY
  typedef struct packed {
    logic [RasIndexWidth-1:0] top;
    vaddr_t                   value;
  } ras_checkpoint_t;

  typedef struct packed {
    vaddr_t                    start;
    block_length_t             length;       // parcels up to the end of the block
    vaddr_t                    next_pc;
    logic                      taken;
    br_type_e                  branch_type;
    logic                      btb_miss;
    logic                      btb_hit;
    logic [BtbWayWidth-1:0]    btb_way;
    logic [GhistWidth-1:0]     ghist;        // history before this block
    ras_checkpoint_t           ras;
    logic [GshareRowWidth-1:0] gshare_row;
  } ftq_entry_t;

  // Read by fetch
  typedef struct packed {
    vaddr_t        start;
    block_length_t length;
    vaddr_t        next_pc;
    logic          taken;
  } ftq_block_t;

  // Read by the prefetch engine
  typedef struct packed {
    vaddr_t        start;
    block_length_t length;
  } ftq_extent_t;

  // Fetch's place in the block at the fetch pointer, read by the prefetch engine
  localparam int unsigned ChunkVaWidth = VaddrWidth - ChunkOffsetWidth;

  typedef struct packed {
    logic                    started;     // a chunk of the block was requested
    logic                    shared;      // its first chunk came with the block before
    logic [ChunkVaWidth-1:0] next_chunk;  // VA of the next chunk to request
  } fetch_progress_t;

  // Read by the BPU on a redirect or resteer
  typedef struct packed {
    vaddr_t                 start;
    logic                   btb_hit;
    logic [BtbWayWidth-1:0] btb_way;
    logic [GhistWidth-1:0]  ghist;
    ras_checkpoint_t        ras;
  } ftq_repair_t;

  // Read by commit training
  typedef struct packed {
    vaddr_t                    start;
    block_length_t             length;
    vaddr_t                    next_pc;
    logic                      taken;
    br_type_e                  branch_type;
    logic                      btb_hit;
    logic [BtbWayWidth-1:0]    btb_way;
    logic [GhistWidth-1:0]     ghist;
    logic [GshareRowWidth-1:0] gshare_row;
  } ftq_training_t;

  // Slot 0 holds the page of the block start, slot 1 the page after it.
  typedef struct packed {
    logic          valid;
    xlate_result_e result;
    ppn_t          ppn;
  } ftq_xlate_t;

  typedef struct packed {
    block_id_t  block_id;
    logic       slot;
    vpn_t       vpn;       // dropped by the FTQ unless it matches the entry
    ftq_xlate_t xlate;
  } ftq_xlate_write_t;

  // BTB
  typedef struct packed {
    logic                         valid;
    logic [5:0]                   tag;
    logic [BranchOffsetWidth-1:0] offset;         // parcel of the terminating branch
    logic                         compressed;
    br_type_e                     branch_type;
    logic [PageOffsetWidth-2:0]   target_offset;  // target[11:1]
    logic                         far_target;
    logic [FarIndexWidth-1:0]     far_index;
  } btb_entry_t;

  localparam int unsigned BtbEntryWidth = $bits(btb_entry_t);

  // ICACHE CLIENTS
  typedef struct packed {chunk_addr_t addr;} icache_fetch_req_t;

  typedef struct packed {
    chunk_data_t data;
    logic        error;
  } icache_fetch_resp_t;

  localparam int unsigned WalkIdWidth = 3;

  typedef struct packed {
    line_addr_t             line;
    logic [WalkIdWidth-1:0] walk_id;
  } icache_walk_req_t;

  typedef struct packed {
    chunk_data_t            data;
    logic                   chunk;    // PA[5]
    logic                   error;
    logic [WalkIdWidth-1:0] walk_id;
  } icache_walk_resp_t;

  typedef struct packed {
    line_addr_t line;
    block_id_t  block_id;  // block that listed the line
    logic       fresh;     // fetch has not left that block
  } icache_probe_req_t;

  // FETCH RESTEER
  // Fetch found a predicted block end inside an instruction. A kept block
  // is cut at pc, a dropped one (nothing of it delivered) restarts at pc.
  typedef struct packed {
    block_id_t block_id;
    vaddr_t    pc;
    logic      keep;
  } resteer_t;

  // PREDECODE
  localparam int unsigned ParcelsPerLine = 32;
  localparam int unsigned LineParcelWidth = 5;
  localparam int unsigned PageLineWidth = PageOffsetWidth - LineOffsetWidth;

  typedef logic [PageLineWidth-1:0] page_line_t;  // line within its page

  typedef struct packed {
    chunk_data_t                data;
    logic                       chunk;         // PA[5] of this chunk, 0 first
    page_line_t                 page_line;     // VA[11:6] of the line
    logic [LineParcelWidth-1:0] start_parcel;  // parse from here, earlier parcels ignored
    logic                       carry_valid;   // an instruction started in the previous line
    parcel_t                    carry_parcel;  // its lower half
    logic [WalkIdWidth-1:0]     walk_id;
  } predec_chunk_t;

  // A direct target is kept as target[11:1] and the signed count of pages from the page of
  // the branch itself. The 21-bit jal immediate reaches at most 256 pages either way.
  localparam int unsigned PageDeltaWidth = 10;

  typedef logic [PageOffsetWidth-2:0] target_offset_t;
  typedef logic [PageDeltaWidth-1:0] page_delta_t;

  typedef struct packed {
    logic [WalkIdWidth-1:0]              walk_id;
    logic [ParcelsPerLine-1:0]           inst_32;                 // at instruction starts
    br_type_e [ParcelsPerLine-1:0]       branch_type;             // at each branch's first parcel
    target_offset_t [ParcelsPerLine-1:0] target_offset;           // direct branches, zero otherwise
    page_delta_t [ParcelsPerLine-1:0]    target_page_delta;       // direct branches, zero otherwise
    logic                                carry_in_used;
    br_type_e                            carry_in_branch_type;
    target_offset_t                      carry_in_target_offset;
    page_delta_t                         carry_in_page_delta;     // from the page of line_va - 2
    logic                                carry_out_valid;         // last instruction continues
    parcel_t                             carry_out_parcel;
  } predec_line_t;

  // PERIPHERY
  // Up to two prefetches of the L1-I and two of the prefetch engine are dropped in one cycle.
  localparam int unsigned DropCountWidth = 3;

  typedef struct packed {
    logic [5:0]                bytes_delivered;
    logic                      demand_miss;
    logic                      pb_hit;
    logic                      mshr_merge;
    logic                      prefetch_issued;
    logic [DropCountWidth-1:0] prefetch_dropped;
    logic                      btb_lookup;
    logic                      btb_miss;
    logic                      walk;
    logic                      install;
    logic                      fifo_hit;
    logic                      snoop;
    logic                      snoop_invalidate;
    logic                      redirect;
    logic                      train_drop;
    logic                      committed_btb_miss;  // a flagged block retired from the FTQ
  } sav_events_t;

  typedef struct packed {
    logic                     prefetch_enable;
    logic [ThrottleWidth-1:0] throttle_depth;
  } sav_config_t;

  typedef struct packed {logic pass_dirty;} sav_status_t;

endpackage
