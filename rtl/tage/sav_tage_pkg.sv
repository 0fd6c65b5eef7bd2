// Types, widths and fixed sizes of the sav_tage direction predictor.
package sav_tage_pkg;

  // DEFAULT SIZES (module parameters, tested ranges in the specification)
  localparam int unsigned DefaultIdCount = 32;
  localparam int unsigned DefaultTaggedEntries = 1024;
  localparam int unsigned DefaultAgingPeriodLog2 = 18;

  // PC
  localparam int unsigned PcWidth = 48;
  typedef logic [PcWidth-1:0] tage_pc_t;

  // HISTORIES
  localparam int unsigned MaxHistory = 300;
  localparam int unsigned PathLength = 16;
  localparam int unsigned PushCountWidth = 8;
  localparam int unsigned SlackBeyondIds = 8;  // S = IdCount + SlackBeyondIds

  // TAGGED TABLES
  localparam int unsigned TaggedTables = 8;
  localparam int unsigned MaxIndexWidth = 10;
  localparam int unsigned MaxTagWidth = 11;
  localparam int unsigned CounterWidth = 3;
  localparam int unsigned UsefulWidth = 2;
  localparam int unsigned TaggedEntryWidth = 16;
  localparam int unsigned TaggedRowEntries = 8;
  localparam int unsigned TaggedColumnWidth = 3;
  localparam int unsigned TaggedRowWidth = TaggedRowEntries * TaggedEntryWidth;
  localparam int unsigned ProviderWidth = 4;  // 0 is the base table, 1 to 8 are T1 to T8

  localparam int unsigned HistoryLength[TaggedTables] = '{5, 9, 16, 29, 52, 93, 168, 300};
  localparam int unsigned TagWidth[TaggedTables] = '{9, 9, 10, 10, 11, 11, 11, 11};

  typedef struct packed {
    logic [CounterWidth-1:0] counter;
    logic [UsefulWidth-1:0]  useful;
    logic [MaxTagWidth-1:0]  tag;
  } tagged_entry_t;

  localparam tagged_entry_t TaggedEntryInit = '{counter: 3'd3, useful: '0, tag: '0};

  // BASE TABLE
  localparam int unsigned BaseIndexWidth = 13;
  localparam int unsigned BaseRows = 128;
  localparam int unsigned BaseRowIndexWidth = 7;
  localparam int unsigned BaseRowEntries = 64;
  localparam int unsigned BaseColumnWidth = 6;
  localparam int unsigned BaseRowWidth = 2 * BaseRowEntries;

  typedef struct packed {
    logic prediction;
    logic hysteresis;
  } base_entry_t;

  localparam base_entry_t BaseEntryInit = '{prediction: 1'b0, hysteresis: 1'b1};

  // STATISTICAL CORRECTOR
  localparam int unsigned GehlTables = 4;
  localparam int unsigned ScCounterWidth = 6;
  localparam int unsigned ScIndexWidth = 9;
  localparam int unsigned ScRows = 64;
  localparam int unsigned ScRowIndexWidth = 6;
  localparam int unsigned ScRowEntries = 8;
  localparam int unsigned ScColumnWidth = 3;
  localparam int unsigned ScRowWidth = ScRowEntries * ScCounterWidth;
  localparam int unsigned ScSumWidth = 10;  // five terms of 2c+1, |sum| <= 315

  localparam int unsigned GehlLength[GehlTables] = '{6, 12, 24, 48};

  localparam int unsigned ThetaWidth = 6;
  localparam int unsigned ThetaReset = 20;
  localparam int unsigned ThetaMin = 4;
  localparam int unsigned ThetaMax = 63;
  localparam int unsigned ThetaCountWidth = 6;
  localparam int unsigned UseAltWidth = 4;

  // LOOP PREDICTOR
  localparam int unsigned LoopSets = 8;
  localparam int unsigned LoopSetWidth = 3;
  localparam int unsigned LoopWays = 4;
  localparam int unsigned LoopWayWidth = 2;
  localparam int unsigned LoopEntries = LoopSets * LoopWays;
  localparam int unsigned LoopEntryWidth = LoopSetWidth + LoopWayWidth;
  localparam int unsigned LoopTagWidth = 10;
  localparam int unsigned LoopCountWidth = 10;
  localparam int unsigned LoopConfidenceWidth = 2;
  localparam int unsigned LoopAgeWidth = 3;

  typedef struct packed {
    logic                           valid;
    logic [LoopTagWidth-1:0]        tag;
    logic                           direction;
    logic [LoopCountWidth-1:0]      trip;
    logic [LoopCountWidth-1:0]      count;
    logic [LoopConfidenceWidth-1:0] confidence;
    logic [LoopAgeWidth-1:0]        age;
  } loop_entry_t;

  // Loop fields of one prediction, carried from P1 to its ID's flops
  typedef struct packed {
    logic                      hit;
    logic [LoopEntryWidth-1:0] entry;
    logic                      used;
    logic                      taken;
    logic                      direction;  // the entry's direction
    logic [LoopSetWidth-1:0]   set;
    logic [LoopTagWidth-1:0]   tag;
  } loop_info_t;

  // FOLDED HISTORIES
  // Index folds are IndexWidth bits wide (log2 of the tagged entries), held right-aligned.
  typedef struct packed {
    logic [TaggedTables-1:0][MaxIndexWidth-1:0] index;
    logic [TaggedTables-1:0][MaxTagWidth-1:0]   tag_long;   // fold(L, tag width)
    logic [TaggedTables-1:0][MaxTagWidth-1:0]   tag_short;  // fold(L, tag width - 1)
    logic [GehlTables-1:0][ScIndexWidth-1:0]    gehl;
  } folds_t;

  // ID RECORD
  // Everything an accepted prediction read and decided, written under its ID
  typedef struct packed {
    logic [BaseIndexWidth-1:0]                  base_index;
    logic [TaggedTables-1:0][MaxIndexWidth-1:0] tagged_index;
    logic [TaggedTables-1:0][MaxTagWidth-1:0]   tag;
    logic [GehlTables-1:0][ScIndexWidth-1:0]    gehl_index;
    logic [ProviderWidth-1:0]                   provider;
    logic [ProviderWidth-1:0]                   alternate;
    logic [CounterWidth-1:0]                    provider_counter;
    logic [UsefulWidth-1:0]                     provider_useful;
    base_entry_t                                base_entry;
    logic                                       provider_taken;
    logic                                       alternate_taken;
    logic                                       provider_new;
    logic                                       tage_taken;
    logic                                       tage_confident;
    logic [ScSumWidth-1:0]                      sc_sum;
    logic                                       sc_taken;
    logic                                       tage_sc_taken;
  } tage_record_t;

  localparam int unsigned RecordWidth = $bits(tage_record_t);

  // One table training, held in the update queue and the X0 to X2 pipeline
  typedef struct packed {
    logic [BaseIndexWidth-1:0]                  base_index;
    logic [TaggedTables-1:0][MaxIndexWidth-1:0] tagged_index;
    logic [TaggedTables-1:0][MaxTagWidth-1:0]   tag;
    logic [GehlTables-1:0][ScIndexWidth-1:0]    gehl_index;
    logic [ProviderWidth-1:0]                   provider;
    logic                                       provider_taken;
    logic                                       alternate_taken;
    logic [ScColumnWidth-1:0]                   bias_column;
    logic                                       taken;
    logic                                       allocate;         // allocation attempt
    logic                                       sc_update;
  } update_op_t;

  // UPDATE PIPELINE
  localparam int unsigned UpdateQueueDepth = 4;
  localparam int unsigned StealWait = 8;  // cycles an operation waits before it steals one
  localparam int unsigned InitRows = 128;
  localparam int unsigned InitRowWidth = 7;

  // ALLOCATION LFSR
  localparam int unsigned LfsrWidth = 16;
  localparam logic [LfsrWidth-1:0] LfsrReset = 16'hACE1;
  localparam logic [LfsrWidth-1:0] LfsrTaps = 16'hB400;  // bits 15, 13, 12 and 10

  // ERROR BITS
  localparam int unsigned ErrorWidth = 3;
  localparam int unsigned ErrorUpdate = 0;
  localparam int unsigned ErrorRestore = 1;
  localparam int unsigned ErrorAccept = 2;

endpackage
