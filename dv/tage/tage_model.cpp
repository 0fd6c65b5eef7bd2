#include <svdpi.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <string>
#include <vector>

namespace {

// FIXED SIZES
constexpr int TaggedTables = 8;
constexpr int GehlTables = 4;
constexpr int TableCount = 14;
constexpr int BaseTable = 0;
constexpr int BiasTable = 9;
constexpr int FirstGehlTable = 10;
constexpr int HistoryLength[TaggedTables] = {5, 9, 16, 29, 52, 93, 168, 300};
constexpr int TagWidth[TaggedTables] = {9, 9, 10, 10, 11, 11, 11, 11};
constexpr int GehlLength[GehlTables] = {6, 12, 24, 48};
constexpr int MaxHistory = 300;
constexpr int PathLength = 16;
constexpr int SlackBeyondIds = 8;
constexpr int InitRows = 128;
constexpr int InitDoneEdge = InitRows + 1;  // the sweep starts one edge after the reset release
constexpr int QueueDepth = 4;
constexpr int StealWait = 8;
constexpr int LoopSets = 8;
constexpr int LoopWays = 4;
constexpr int MaxFailureReports = 30;

const char* const TableName[TableCount] = {"base", "T1", "T2", "T3", "T4", "T5", "T6",
                                           "T7",   "T8", "bias", "G1", "G2", "G3", "G4"};

// ROWS AND FIELDS
struct Row {
  uint64_t word[2] = {0, 0};
  bool operator==(const Row& other) const {
    return word[0] == other.word[0] && word[1] == other.word[1];
  }
  bool operator!=(const Row& other) const { return !(*this == other); }
  unsigned field(int low, int width) const {
    uint64_t mask = (1ull << width) - 1;
    return (word[low / 64] >> (low % 64)) & mask;
  }
  void set_field(int low, int width, unsigned value) {
    uint64_t mask = ((1ull << width) - 1) << (low % 64);
    word[low / 64] = (word[low / 64] & ~mask) | ((uint64_t(value) << (low % 64)) & mask);
  }
  std::string text(int bits) const {
    char buffer[40];
    if (bits > 64)
      snprintf(buffer, sizeof buffer, "%016llx%016llx", (unsigned long long)word[1],
               (unsigned long long)word[0]);
    else
      snprintf(buffer, sizeof buffer, "%012llx", (unsigned long long)word[0]);
    return buffer;
  }
};

int sc_value(unsigned raw) { return (raw & 32) ? int(raw) - 64 : int(raw); }

struct Indices {
  int base = 0;
  int tagged_index[TaggedTables] = {};
  int tagged_tag[TaggedTables] = {};
  int bias_row = 0;
  int gehl_index[GehlTables] = {};
  int loop_set = 0;
  int loop_tag = 0;
};

struct Record {
  int id = 0;
  uint64_t pc = 0;
  Indices index;
  int count = 0;
  int provider = 0;
  int alternate = 0;
  int provider_counter = 0;
  int provider_useful = 0;
  int base_bits = 0;
  bool provider_taken = false;
  bool alternate_taken = false;
  bool tage_taken = false;
  bool provider_new = false;
  bool alternate_used = false;
  bool tage_confident = false;
  int bias_entry = 0;
  int sc_sum = 0;
  bool sc_taken = false;
  bool sc_override = false;
  bool tage_sc_taken = false;
  bool loop_hit = false;
  int loop_entry = 0;
  bool loop_used = false;
  bool loop_taken = false;
  bool loop_direction = false;
  bool loop_exit = false;  // the path took the exit: final or restored direction not the entry's
  bool taken = false;
  bool confident = false;
};

struct Lookup {
  bool valid = false;
  int id = 0;
  uint64_t pc = 0;
  int count = 0;
  Indices index;
  Row rows[TableCount];
};

struct LoopEntry {
  bool valid = false;
  int tag = 0;
  bool direction = false;
  int trip = 0;
  int count = 0;
  int confidence = 0;
  int age = 0;
};

struct Write {
  int table;
  int row;
  Row data;
};

struct QueuedUpdate {
  Record record;
  bool taken;
  bool sc_update;
  uint64_t ready_cycle;
};

struct Sample {
  int rst_n;
  int predict_valid, predict_id;
  uint64_t predict_pc;
  int hold, accept;
  int push_valid, push_taken, push_path, flip;
  int restore_valid, restore_id, restore_keep, restore_push, restore_taken, restore_path;
  int update_valid, update_id, update_taken, update_train;
  int ready, result_valid, result_id, result_taken, result_confident;
  int init_done, alloc, error;
  bool read[TableCount];
  int read_addr[TableCount];
  bool write[TableCount];
  int write_addr[TableCount];
  Row wdata[TableCount];
};

// MODEL
class TageModel {
 public:
  TageModel(int id_count, int tagged_entries, int aging_log2)
      : id_count_(id_count),
        aging_log2_(aging_log2),
        slack_(id_count + SlackBeyondIds) {
    index_width_ = 0;
    while ((1 << index_width_) < tagged_entries) index_width_++;
    rows_[BaseTable] = 128;
    for (int i = 1; i <= TaggedTables; i++) rows_[i] = tagged_entries / 8;
    for (int i = BiasTable; i < TableCount; i++) rows_[i] = 64;
    for (int t = 0; t < TableCount; t++) {
      mirror_[t].assign(rows_[t], Row());
      mirror_known_[t].assign(rows_[t], false);
      table_[t].assign(rows_[t], Row());
    }
    records_.assign(id_count, Record());
    reset();
  }

  void cycle(const Sample& s);
  void set_verbose(bool verbose) { verbose_ = verbose; }

  int failures() const { return failures_; }
  const std::string& first_failure() const { return first_failure_; }
  int live_count() const { return int(live_order().size()); }
  int live_id(int n) const {
    auto order = live_order();
    return n < int(order.size()) ? order[n] : -1;
  }
  int oldest() const { return commit_pointer_; }
  int depth(int id) const { return (count_ - records_[id].count) & 255; }
  int pending_depth() const {
    int deepest = 0;
    if (p1_.valid) deepest = std::max(deepest, (count_ - p1_.count) & 255);
    if (p2_valid_) deepest = std::max(deepest, (count_ - p2_.count) & 255);
    return deepest;
  }
  int slack() const { return slack_; }
  uint64_t record_pc(int id) const { return records_[id].pc; }
  bool sweep_running() const { return sweep_running_; }
  bool busy() const {
    return !queue_.empty() || !expected_writes_.empty() || update_u1_valid_ || sweep_running_;
  }
  long long stat(const std::string& name) const {
    auto found = stats_.find(name);
    return found == stats_.end() ? 0 : found->second;
  }
  void report() const {
    printf("model statistics:");
    int column = 0;
    for (auto& item : stats_) {
      printf("%s %s %lld", column % 6 ? "," : "\n ", item.first.c_str(), item.second);
      column++;
    }
    printf("\n");
  }

 private:
  // CONFIGURATION
  int id_count_;
  int aging_log2_;
  int slack_;
  int index_width_;
  int rows_[TableCount];

  // TABLES
  std::vector<Row> mirror_[TableCount];
  std::vector<bool> mirror_known_[TableCount];
  std::vector<Row> table_[TableCount];

  // STATE CLEARED BY RESET
  uint64_t cycle_ = 0;
  int edges_ = 0;
  std::vector<uint8_t> history_;
  std::vector<uint8_t> path_;
  int count_ = 0;
  std::vector<bool> live_;
  std::vector<Record> records_;
  int commit_pointer_ = 0;
  Lookup p1_;
  bool p2_valid_ = false;
  Record p2_;
  int use_alt_ = 0;
  int theta_ = 20;
  int theta_count_ = 0;
  unsigned lfsr_ = 0xACE1;
  unsigned aging_count_ = 0;
  bool sweep_running_ = false;
  bool sweep_turn_ = false;  // an update read while the sweep row waited
  int sweep_row_ = 0;
  LoopEntry loop_[LoopSets * LoopWays];
  bool update_u1_valid_ = false;
  Record update_u1_record_;
  bool update_u1_taken_ = false;
  std::deque<QueuedUpdate> queue_;
  uint64_t last_x0_cycle_ = 0;
  int steal_wait_ = 0;
  struct PendingWrites {
    uint64_t cycle;
    std::vector<Write> writes;
    bool aging;
  };
  std::deque<PendingWrites> expected_writes_;
  std::vector<PendingWrites> current_writes_;
  std::vector<uint64_t> expected_alloc_;
  unsigned errors_ = 0;
  int failures_ = 0;
  std::string first_failure_;
  bool verbose_ = false;
  std::map<std::string, long long> stats_;

  void reset() {
    edges_ = 0;
    history_.assign(MaxHistory + slack_, 0);
    path_.assign(PathLength + slack_, 0);
    count_ = 0;
    live_.assign(id_count_, false);
    commit_pointer_ = 0;
    p1_.valid = false;
    p2_valid_ = false;
    use_alt_ = 0;
    theta_ = 20;
    theta_count_ = 0;
    lfsr_ = 0xACE1;
    aging_count_ = 0;
    sweep_running_ = false;
    sweep_turn_ = false;
    sweep_row_ = 0;
    steal_wait_ = 0;
    for (auto& entry : loop_) entry = LoopEntry();
    update_u1_valid_ = false;
    count("updates_cleared_by_reset", (long long)queue_.size());
    queue_.clear();
    expected_writes_.clear();
    expected_alloc_.clear();
    errors_ = 0;
    for (int t = 0; t < TableCount; t++)
      for (int r = 0; r < rows_[t]; r++) table_[t][r] = init_row(t);
  }

  void fail(const std::string& text) {
    if (failures_ == 0) first_failure_ = format("cycle %llu: %s", (unsigned long long)cycle_, text.c_str());
    if (failures_ < MaxFailureReports)
      printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
    if (failures_ == MaxFailureReports) printf("ERROR further failures are counted only\n");
    failures_++;
  }
  void count(const std::string& name, long long amount = 1) { stats_[name] += amount; }
  static std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2))) {
    char buffer[512];
    va_list args;
    va_start(args, pattern);
    vsnprintf(buffer, sizeof buffer, pattern, args);
    va_end(args);
    return buffer;
  }

  int row_bits(int table) const { return table < BiasTable ? 128 : 48; }

  Row init_row(int table) const {
    Row row;
    if (table == BaseTable)
      for (int c = 0; c < 64; c++) row.set_field(2 * c, 2, 1);
    else if (table < BiasTable)
      for (int c = 0; c < 8; c++) row.set_field(16 * c, 16, 0x6000);
    return row;
  }

  // HISTORIES
  unsigned fold(int length, int width) const {
    unsigned value = 0;
    for (int k = 0; k < length; k++)
      if (history_[k]) value ^= 1u << (k % width);
    return value;
  }
  unsigned path_fold(int length, int width) const {
    unsigned value = 0;
    for (int k = 0; k < length; k++)
      if (path_[k]) value ^= 1u << (k % width);
    return value;
  }
  void push(bool taken, bool path_bit) {
    for (int k = int(history_.size()) - 1; k > 0; k--) history_[k] = history_[k - 1];
    history_[0] = taken;
    for (int k = int(path_.size()) - 1; k > 0; k--) path_[k] = path_[k - 1];
    path_[0] = path_bit;
    count_ = (count_ + 1) & 255;
  }
  void shift_back(int steps) {
    for (int k = 0; k < int(history_.size()); k++)
      history_[k] = k + steps < int(history_.size()) ? history_[k + steps] : 0;
    for (int k = 0; k < int(path_.size()); k++)
      path_[k] = k + steps < int(path_.size()) ? path_[k + steps] : 0;
  }

  Indices indices(uint64_t pc) const {
    Indices index;
    uint64_t w = (pc >> 1) & ((1ull << 47) - 1);
    unsigned mask = (1u << index_width_) - 1;
    index.base = w & 0x1fff;
    for (int i = 0; i < TaggedTables; i++) {
      int length = HistoryLength[i];
      int width = TagWidth[i];
      unsigned tag_mask = (1u << width) - 1;
      index.tagged_index[i] = ((w & mask) ^ ((w >> index_width_) & mask) ^
                               fold(length, index_width_) ^
                               path_fold(std::min(length, PathLength), index_width_)) &
                              mask;
      index.tagged_tag[i] =
          ((w & tag_mask) ^ fold(length, width) ^ (fold(length, width - 1) << 1)) & tag_mask;
    }
    index.bias_row = ((w >> 1) ^ (w >> 7)) & 63;
    for (int g = 0; g < GehlTables; g++) index.gehl_index[g] = ((w & 511) ^ fold(GehlLength[g], 9)) & 511;
    index.loop_set = w & 7;
    index.loop_tag = (w >> 3) & 1023;
    return index;
  }

  int read_row(int table, const Indices& index) const {
    if (table == BaseTable) return index.base >> 6;
    if (table < BiasTable) return index.tagged_index[table - 1] >> 3;
    if (table == BiasTable) return index.bias_row;
    return index.gehl_index[table - FirstGehlTable] >> 3;
  }

  // LIVE IDS
  std::vector<int> live_order() const {
    std::vector<int> order;
    for (int n = 0; n < id_count_; n++) {
      int id = (commit_pointer_ + n) % id_count_;
      if (live_[id]) order.push_back(id);
    }
    return order;
  }

  // PREDICTION (P1)
  Record predict(const Lookup& lookup) {
    Record r;
    r.id = lookup.id;
    r.pc = lookup.pc;
    r.index = lookup.index;
    r.count = lookup.count;
    uint64_t w = lookup.pc >> 1;

    // base and tagged entries
    r.base_bits = lookup.rows[BaseTable].field(2 * (r.index.base & 63), 2);
    bool base_taken = r.base_bits >> 1;
    bool hit[TaggedTables];
    int counter[TaggedTables];
    int useful[TaggedTables];
    for (int i = 0; i < TaggedTables; i++) {
      unsigned entry = lookup.rows[1 + i].field(16 * (r.index.tagged_index[i] & 7), 16);
      hit[i] = (entry & 0x7ff) == unsigned(r.index.tagged_tag[i]);
      counter[i] = entry >> 13;
      useful[i] = (entry >> 11) & 3;
    }

    // provider and alternate
    for (int i = TaggedTables; i >= 1; i--) {
      if (!hit[i - 1]) continue;
      if (!r.provider)
        r.provider = i;
      else if (!r.alternate)
        r.alternate = i;
    }
    r.provider_taken = r.provider ? counter[r.provider - 1] >= 4 : base_taken;
    r.alternate_taken = r.alternate ? counter[r.alternate - 1] >= 4 : base_taken;
    if (r.provider) {
      r.provider_counter = counter[r.provider - 1];
      r.provider_useful = useful[r.provider - 1];
    }
    r.provider_new = r.provider && r.provider_useful == 0 &&
                     (r.provider_counter == 3 || r.provider_counter == 4);
    r.alternate_used = r.provider_new && use_alt_ >= 0;
    r.tage_taken = r.alternate_used ? r.alternate_taken : r.provider_taken;
    r.tage_confident = r.provider && (r.provider_counter == 0 || r.provider_counter == 7);

    // statistical corrector
    r.bias_entry = int((w & 1) << 2) | (r.tage_taken << 1) | int(r.tage_confident);
    r.sc_sum = 2 * sc_value(lookup.rows[BiasTable].field(6 * r.bias_entry, 6)) + 1;
    for (int g = 0; g < GehlTables; g++)
      r.sc_sum +=
          2 * sc_value(lookup.rows[FirstGehlTable + g].field(6 * (r.index.gehl_index[g] & 7), 6)) + 1;
    r.sc_taken = r.sc_sum >= 0;
    int threshold = r.tage_confident ? 2 * theta_ : theta_;
    r.sc_override = r.sc_taken != r.tage_taken && std::abs(r.sc_sum) >= threshold;
    r.tage_sc_taken = r.sc_override ? r.sc_taken : r.tage_taken;

    // loop predictor
    for (int way = 0; way < LoopWays; way++) {
      const LoopEntry& entry = loop_[r.index.loop_set * LoopWays + way];
      if (entry.valid && entry.tag == r.index.loop_tag) {
        r.loop_hit = true;
        r.loop_entry = r.index.loop_set * LoopWays + way;
        break;
      }
    }
    if (r.loop_hit) {
      const LoopEntry& entry = loop_[r.loop_entry];
      r.loop_direction = entry.direction;
      r.loop_taken = loop_iteration(r.loop_entry) == entry.trip ? !entry.direction : entry.direction;
      r.loop_used = entry.confidence == 3;
    }

    r.taken = r.loop_used ? r.loop_taken : r.tage_sc_taken;
    r.loop_exit = r.loop_hit && r.taken != r.loop_direction;
    r.confident = r.loop_used || (r.tage_confident && !r.sc_override);
    return r;
  }

  // Speculative iteration of a loop entry: the committed count, walked forward over the live
  // predictions that hit the entry from the oldest, then over the one in P2. An exit on the
  // predicted path starts the count again at 0.
  int loop_iteration(int loop_entry) const {
    int iteration = loop_[loop_entry].count;
    auto step = [&](const Record& r) {
      if (!r.loop_hit || r.loop_entry != loop_entry) return;
      iteration = r.loop_exit ? 0 : iteration + 1;
    };
    for (int id : live_order()) step(records_[id]);
    if (p2_valid_) step(p2_);
    return iteration;
  }

  // UPDATE (U0 loop training)
  void train_loop(const Record& r, bool taken) {
    if (r.loop_hit) {
      LoopEntry& entry = loop_[r.loop_entry];
      if (!entry.valid || entry.tag != r.index.loop_tag) return;
      if (r.loop_used && r.loop_taken != taken) {
        entry.valid = false;
        count("loop_invalidated");
        return;
      }
      if (r.loop_used) entry.age = std::min(entry.age + 1, 7);
      if (taken == entry.direction) {
        if (entry.count == 1023)
          entry.valid = false;
        else
          entry.count++;
      } else {
        if (entry.count == entry.trip) {
          entry.confidence = std::min(entry.confidence + 1, 3);
        } else if (entry.trip == 0) {
          entry.trip = entry.count;
          entry.confidence = 0;
        } else {
          entry.valid = false;
          count("loop_trip_changed");
          return;
        }
        entry.count = 0;
      }
      return;
    }
    if (r.tage_sc_taken == taken) return;
    int base = r.index.loop_set * LoopWays;
    for (int way = 0; way < LoopWays; way++)
      if (loop_[base + way].valid && loop_[base + way].tag == r.index.loop_tag) return;
    for (int way = 0; way < LoopWays; way++) {
      LoopEntry& entry = loop_[base + way];
      if (!entry.valid || entry.age == 0) {
        entry = LoopEntry();
        entry.valid = true;
        entry.tag = r.index.loop_tag;
        entry.direction = !taken;
        entry.age = 7;
        count("loop_allocated");
        return;
      }
    }
    for (int way = 0; way < LoopWays; way++) loop_[base + way].age = std::max(loop_[base + way].age - 1, 0);
  }

  // UPDATE (U1 skip rule, use-alt and theta)
  bool update_u1(QueuedUpdate& entering) {
    const Record& r = update_u1_record_;
    bool o = update_u1_taken_;
    bool sc_update = r.sc_taken != o || std::abs(r.sc_sum) < theta_;
    bool allocate = r.provider_taken != o && r.provider < TaggedTables;
    bool provider_moves =
        r.provider > 0 &&
        ((o ? r.provider_counter != 7 : r.provider_counter != 0) ||
         (r.provider_taken != r.alternate_taken &&
          (r.provider_taken == o ? r.provider_useful != 3 : r.provider_useful != 0)));
    bool base_moves = r.provider == 0 && r.base_bits != ((int(o) << 1) | 1);
    bool skip = !(allocate || provider_moves || base_moves || sc_update);
    if (verbose_)
      printf("cycle %llu: U1 ID %d skip %d queue %zu\n", (unsigned long long)cycle_, r.id, skip, queue_.size());

    // use-alt counter and theta
    if (r.provider_new && r.provider_taken != r.alternate_taken)
      use_alt_ = std::clamp(use_alt_ + (r.alternate_taken == o ? 1 : -1), -8, 7);
    if (r.sc_taken != o) {
      if (theta_count_ == 31) {
        theta_count_ = 0;
        theta_ = std::min(theta_ + 1, 63);
        count("theta_raised");
      } else {
        theta_count_++;
      }
    } else if (std::abs(r.sc_sum) < theta_) {
      if (theta_count_ == -32) {
        theta_count_ = 0;
        theta_ = std::max(theta_ - 1, 4);
        count("theta_lowered");
      } else {
        theta_count_--;
      }
    }

    // every update that the skip rule keeps enters the queue
    if (skip) {
      count("updates_skipped");
      return false;
    }
    count("updates_queued");
    entering = {r, o, sc_update, cycle_ + 1};
    return true;
  }

  // X PIPELINE
  static int toward(int value, bool up, int low, int high) {
    return std::clamp(value + (up ? 1 : -1), low, high);
  }

  void start_update(const Sample& s) {
    bool queue_full = int(queue_.size()) == QueueDepth;
    if (sweep_running_ && sweep_turn_ && !queue_full) fail("update read while the waiting aging row had the turn");
    if (sweep_running_) {
      sweep_turn_ = true;
      count("update_read_during_sweep");
    }
    QueuedUpdate update = queue_.front();
    queue_.pop_front();
    const Record& r = update.record;
    bool o = update.taken;
    uint64_t eligible = std::max(update.ready_cycle, last_x0_cycle_ + 1);
    long long wait = (long long)(cycle_ - eligible);
    stats_["update_wait_max"] = std::max(stats_["update_wait_max"], wait);
    last_x0_cycle_ = cycle_;
    count("update_operations");
    if (verbose_)
      printf("cycle %llu: X0 update of ID %d taken %d provider %d sc %d wait %lld\n", (unsigned long long)cycle_,
             r.id, o, r.provider, update.sc_update, wait);

    // rows read
    std::vector<Write> writes;
    Row rows[TableCount];
    for (int t = 0; t < TableCount; t++) rows[t] = table_[t][read_row(t, r.index)];
    note_forwarding(r.index, false, 0);

    // provider
    if (r.provider > 0) {
      int t = r.provider;
      int column = 16 * (r.index.tagged_index[t - 1] & 7);
      unsigned entry = rows[t].field(column, 16);
      int counter = toward(entry >> 13, o, 0, 7);
      int useful = (entry >> 11) & 3;
      if (r.provider_taken != r.alternate_taken) useful = toward(useful, r.provider_taken == o, 0, 3);
      rows[t].set_field(column, 16, (counter << 13) | (useful << 11) | (entry & 0x7ff));
      writes.push_back({t, read_row(t, r.index), rows[t]});
    } else {
      int column = 2 * (r.index.base & 63);
      unsigned entry = rows[BaseTable].field(column, 2);
      bool prediction = entry >> 1;
      bool hysteresis = entry & 1;
      unsigned next = prediction == o ? ((unsigned(o) << 1) | 1)
                      : hysteresis    ? (unsigned(prediction) << 1)
                                      : (unsigned(o) << 1);
      rows[BaseTable].set_field(column, 2, next);
      writes.push_back({BaseTable, read_row(BaseTable, r.index), rows[BaseTable]});
    }

    // allocation
    bool allocated = false;
    if (r.provider_taken != o && r.provider < TaggedTables) {
      std::vector<int> candidates;
      for (int j = r.provider + 1; j <= TaggedTables; j++) {
        unsigned entry = rows[j].field(16 * (r.index.tagged_index[j - 1] & 7), 16);
        if (((entry >> 11) & 3) == 0) candidates.push_back(j);
      }
      if (candidates.empty()) {
        for (int j = r.provider + 1; j <= TaggedTables; j++) {
          int column = 16 * (r.index.tagged_index[j - 1] & 7);
          unsigned entry = rows[j].field(column, 16);
          int useful = std::max(int((entry >> 11) & 3) - 1, 0);
          rows[j].set_field(column, 16, (entry & ~0x1800u) | (useful << 11));
          writes.push_back({j, read_row(j, r.index), rows[j]});
        }
        count("allocation_none");
      } else {
        int chosen = (lfsr_ & 1) && candidates.size() >= 2 ? candidates[1] : candidates[0];
        int column = 16 * (r.index.tagged_index[chosen - 1] & 7);
        rows[chosen].set_field(column, 16, ((o ? 4u : 3u) << 13) | unsigned(r.index.tagged_tag[chosen - 1]));
        writes.push_back({chosen, read_row(chosen, r.index), rows[chosen]});
        allocated = true;
        count("allocations");
        count(format("allocation_T%d", chosen));
      }
      unsigned feedback = (lfsr_ >> 15) ^ (lfsr_ >> 13) ^ (lfsr_ >> 12) ^ (lfsr_ >> 10);
      lfsr_ = ((lfsr_ << 1) & 0xffff) | (feedback & 1);
    }

    // statistical corrector
    if (update.sc_update) {
      int column = 6 * r.bias_entry;
      int bias = toward(sc_value(rows[BiasTable].field(column, 6)), o, -32, 31);
      rows[BiasTable].set_field(column, 6, unsigned(bias) & 63);
      writes.push_back({BiasTable, read_row(BiasTable, r.index), rows[BiasTable]});
      for (int g = 0; g < GehlTables; g++) {
        int t = FirstGehlTable + g;
        column = 6 * (r.index.gehl_index[g] & 7);
        rows[t].set_field(column, 6, unsigned(toward(sc_value(rows[t].field(column, 6)), o, -32, 31)) & 63);
        writes.push_back({t, read_row(t, r.index), rows[t]});
      }
      count("sc_updates");
    }

    // read ports of this X0
    for (int t = 0; t < TableCount; t++) {
      if (!s.read[t] || s.read_addr[t] != read_row(t, r.index))
        fail(format("update of ID %d read %s %s row %d, expected row %d", r.id, TableName[t],
                    s.read[t] ? "at" : "not", s.read_addr[t], read_row(t, r.index)));
    }

    for (auto& write : writes) table_[write.table][write.row] = write.data;
    if (allocated) expected_alloc_.push_back(cycle_ + 1);
    expected_writes_.push_back({cycle_ + 2, writes, false});
  }

  void start_aging(const Sample& s) {
    if (!sweep_running_) {
      fail("tagged rows read for an aging operation while no sweep runs");
      return;
    }
    if (!queue_.empty() && !sweep_turn_)
      fail(format("aging row read ahead of %zu queued updates, although no update read while it waited",
                  queue_.size()));
    if (int(queue_.size()) == QueueDepth) fail("aging row read while the queue is full");
    if (!queue_.empty()) count("aging_turn_taken");
    sweep_turn_ = false;
    count("aging_operations");
    int row = sweep_row_;
    if (verbose_) printf("cycle %llu: X0 aging row %d\n", (unsigned long long)cycle_, row);
    std::vector<Write> writes;
    Indices index;
    for (int i = 0; i < TaggedTables; i++) index.tagged_index[i] = row << 3;
    note_forwarding(index, true, row);
    for (int t = 1; t <= TaggedTables; t++) {
      if (!s.read[t] || s.read_addr[t] != row)
        fail(format("aging operation read %s %s row %d, expected row %d", TableName[t], s.read[t] ? "at" : "not",
                    s.read_addr[t], row));
      Row data = table_[t][row];
      for (int c = 0; c < 8; c++) {
        unsigned useful = data.field(16 * c + 11, 2);
        data.set_field(16 * c + 11, 2, useful >> 1);
      }
      table_[t][row] = data;
      writes.push_back({t, row, data});
    }
    for (int t = BiasTable; t < TableCount; t++)
      if (s.read[t]) fail(format("aging operation read %s", TableName[t]));
    expected_writes_.push_back({cycle_ + 2, writes, true});
    last_x0_cycle_ = cycle_;
    sweep_row_++;
    if (sweep_row_ == rows_[1]) {
      sweep_running_ = false;
      count("aging_sweeps");
    }
  }

  // Counts operations that read a row which an earlier operation writes in this cycle or the next.
  void note_forwarding(const Indices& index, bool aging, int aging_row) {
    auto matches = [&](const PendingWrites& pending) {
      for (auto& write : pending.writes) {
        bool tagged = write.table >= 1 && write.table <= TaggedTables;
        int row = aging ? (tagged ? aging_row : -1) : read_row(write.table, index);
        if (write.row == row) return true;
      }
      return false;
    };
    for (auto& pending : current_writes_) {
      if (!matches(pending)) continue;
      count("forward_from_x2");
      if (aging != pending.aging) count("forward_between_update_and_aging");
    }
    for (auto& pending : expected_writes_) {
      if (pending.cycle != cycle_ + 1 || !matches(pending)) continue;
      count("forward_from_x1");
      if (aging != pending.aging) count("forward_between_update_and_aging");
    }
  }

  void note_accept(const Record& r) {
    count("accepts");
    count(r.provider ? format("accepted_provider_T%d", r.provider) : "accepted_provider_base");
    if (r.alternate_used) count("accepted_alternate_used");
    if (r.sc_override) count("accepted_sc_override");
    if (r.sc_override && r.tage_confident) count("accepted_sc_override_of_confident_tage");
    if (r.loop_hit) count("accepted_loop_hit");
    if (r.loop_used) count("accepted_loop_used");
    if (r.loop_used && r.loop_taken != r.tage_sc_taken) count("accepted_loop_override");
    if (r.confident) count("accepted_confident");
  }

  // CHECKS OF ONE CYCLE
  void check_writes(const Sample& s) {
    std::vector<Write> expected;
    if (edges_ >= 1 && edges_ < InitDoneEdge) {
      int row = edges_ - 1;
      for (int t = 0; t < TableCount; t++)
        if (row < rows_[t]) expected.push_back({t, row, init_row(t)});
    }
    current_writes_.clear();
    while (!expected_writes_.empty() && expected_writes_.front().cycle <= cycle_) {
      if (expected_writes_.front().cycle == cycle_) {
        for (auto& write : expected_writes_.front().writes) expected.push_back(write);
        current_writes_.push_back(expected_writes_.front());
      }
      expected_writes_.pop_front();
    }
    bool seen[TableCount] = {};
    for (auto& write : expected) {
      int t = write.table;
      seen[t] = true;
      if (!s.write[t]) {
        fail(format("%s row %d not written, expected %s", TableName[t], write.row,
                    write.data.text(row_bits(t)).c_str()));
      } else if (s.write_addr[t] != write.row || s.wdata[t] != write.data) {
        fail(format("%s written at row %d with %s, expected row %d with %s", TableName[t], s.write_addr[t],
                    s.wdata[t].text(row_bits(t)).c_str(), write.row, write.data.text(row_bits(t)).c_str()));
        if (s.write_addr[t] == write.row) table_[t][write.row] = s.wdata[t];
      }
    }
    for (int t = 0; t < TableCount; t++) {
      if (!s.write[t]) continue;
      if (!seen[t])
        fail(format("unexpected write of %s row %d with %s", TableName[t], s.write_addr[t],
                    s.wdata[t].text(row_bits(t)).c_str()));
      if (s.write_addr[t] >= rows_[t]) {
        fail(format("%s written at row %d, beyond its %d rows", TableName[t], s.write_addr[t], rows_[t]));
        continue;
      }
      mirror_[t][s.write_addr[t]] = s.wdata[t];
      mirror_known_[t][s.write_addr[t]] = true;
    }
  }

  void check_outputs(const Sample& s) {
    bool init_done = edges_ >= InitDoneEdge;
    if (bool(s.init_done) != init_done) fail(format("init done %d, expected %d", s.init_done, init_done));
    if (!init_done && s.ready) fail("predict ready before init done");
    if (bool(s.result_valid) != p2_valid_) {
      fail(format("result valid %d, expected %d", s.result_valid, p2_valid_));
    } else if (p2_valid_) {
      if (s.result_id != p2_.id || bool(s.result_taken) != p2_.taken || bool(s.result_confident) != p2_.confident)
        fail(format("result ID %d taken %d confident %d, expected ID %d taken %d confident %d (pc %llx, provider %d, "
                    "alternate %d, new %d, TAGE %d, SC sum %d override %d, loop hit %d used %d)",
                    s.result_id, s.result_taken, s.result_confident, p2_.id, p2_.taken, p2_.confident,
                    (unsigned long long)p2_.pc, p2_.provider, p2_.alternate, p2_.provider_new, p2_.tage_taken,
                    p2_.sc_sum, p2_.sc_override, p2_.loop_hit, p2_.loop_used));
    }
    if (unsigned(s.error) != errors_) fail(format("error bits %x, expected %x", s.error, errors_));
    bool alloc_expected = false;
    for (auto it = expected_alloc_.begin(); it != expected_alloc_.end();) {
      if (*it == cycle_) alloc_expected = true;
      it = *it <= cycle_ ? expected_alloc_.erase(it) : it + 1;
    }
    if (bool(s.alloc) != alloc_expected)
      fail(format("allocation pulse %d, expected %d", s.alloc, alloc_expected));
  }
};

void TageModel::cycle(const Sample& s) {
  cycle_++;
  if (!s.rst_n) {
    reset();
    if (s.ready || s.result_valid || s.init_done || s.error || s.alloc)
      fail("outputs not cleared in reset");
    for (int t = 0; t < TableCount; t++)
      if (s.write[t]) fail(format("%s written in reset at row %d", TableName[t], s.write_addr[t]));
    return;
  }
  bool init_done = edges_ >= InitDoneEdge;

  // OUTPUTS, THEN P1 ON THE STATE AT THE START OF THE CYCLE
  check_outputs(s);
  Record p1_result;
  if (p1_.valid) p1_result = predict(p1_);

  // WRITES, THEN READS
  check_writes(s);
  bool predict_taken = s.predict_valid && s.ready && !s.restore_valid;
  bool x0_update = false;
  bool x0_aging = false;
  Indices predict_index;
  int predict_count = count_;
  if (predict_taken) {
    if (!init_done) fail("prediction taken before init done");
    std::vector<uint8_t> saved_history = history_;
    std::vector<uint8_t> saved_path = path_;
    int saved_count = count_;
    if (s.flip) history_[0] ^= 1;
    if (s.push_valid) push(s.push_taken, s.push_path);
    predict_index = indices(s.predict_pc);
    predict_count = count_;
    history_ = saved_history;
    path_ = saved_path;
    count_ = saved_count;
    for (int t = 0; t < TableCount; t++) {
      int row = read_row(t, predict_index);
      if (!s.read[t] || s.read_addr[t] != row)
        fail(format("prediction of pc %llx read %s %s row %d, expected row %d", (unsigned long long)s.predict_pc,
                    TableName[t], s.read[t] ? "at" : "not", s.read_addr[t], row));
      if (!mirror_known_[t][row])
        fail(format("prediction reads %s row %d, which was never written", TableName[t], row));
      if (s.write[t] && s.write_addr[t] == row) count("predict_read_of_written_row");
    }
  } else if (init_done) {
    bool tagged_read = false;
    for (int t = 1; t <= TaggedTables; t++) tagged_read |= s.read[t];
    if (s.read[BaseTable]) {
      x0_update = true;
    } else if (tagged_read) {
      x0_aging = true;
    } else {
      for (int t = BiasTable; t < TableCount; t++)
        if (s.read[t]) fail(format("%s read with no prediction and no update", TableName[t]));
    }
    if (!s.ready && !x0_update && !x0_aging)
      fail("predict ready low in a cycle without an update or aging read");
  }
  // Ready is low in a cycle that starts with the queue full, and after the pipeline has waited
  // StealWait cycles.
  bool queue_full = int(queue_.size()) == QueueDepth;
  bool steal_expected = queue_full || steal_wait_ == StealWait;
  if (init_done && bool(s.ready) == steal_expected)
    fail(format("predict ready %d with %zu queued updates after %d cycles in which the table pipeline waited",
                s.ready, queue_.size(), steal_wait_));
  if (queue_full && !x0_update)
    fail(format("the queue is full and its head did not read (%s)", x0_aging ? "aging read" : "no read"));
  bool pipeline_waiting = init_done && (!queue_.empty() || sweep_running_);
  if (init_done && !s.ready) count("ready_low_cycles");
  if (init_done && queue_full) count("stolen_full_queue");
  if (init_done && !queue_full && steal_wait_ == StealWait) count("stolen_after_wait");
  if (init_done && s.ready && s.predict_valid && s.restore_valid) count("predict_in_restore_cycle");

  // U1, WITH THE QUEUE AS IT IS AT THE START OF THE CYCLE
  bool enqueue = false;
  QueuedUpdate entering;
  int u1_id = update_u1_valid_ ? update_u1_record_.id : -1;
  if (update_u1_valid_) {
    update_u1_valid_ = false;
    enqueue = update_u1(entering);
  }

  // X0
  if (x0_update) {
    if (queue_.empty())
      fail("base table read with no prediction and no queued update");
    else
      start_update(s);
  }
  if (x0_aging) start_aging(s);
  if (enqueue) {
    if (queue_full) count("enqueue_into_full_queue");
    if (int(queue_.size()) >= QueueDepth)
      fail(format("update of ID %d enters a queue that holds %zu updates", entering.record.id, queue_.size()));
    else
      queue_.push_back(entering);
    stats_["queue_depth_max"] = std::max(stats_["queue_depth_max"], (long long)queue_.size());
  }

  // P2 AND ACCEPT
  int pointer = commit_pointer_;
  std::vector<bool> live_start = live_;
  std::vector<bool> live_next = live_;
  bool accept_ok = s.accept && p2_valid_ && !live_start[p2_.id];
  if (s.accept && !accept_ok) {
    errors_ |= 4;
    count("accept_errors");
  }
  int accepted_id = accept_ok ? p2_.id : -1;
  if (accept_ok) {
    records_[p2_.id] = p2_;
    live_next[p2_.id] = true;
    note_accept(p2_);
    if (p2_.id == u1_id) count("accept_into_id_in_u1");
  }
  if (s.accept && s.update_valid && p2_valid_ && p2_.id == s.update_id) count("accept_into_id_in_u0");
  bool p2_leaves = !s.hold || accept_ok;
  if (p2_valid_ && !p2_leaves && p1_.valid) count("p1_dropped_at_held_p2");
  if (p2_valid_ && s.hold && !s.accept) count("p2_held_cycles");
  if (!p2_valid_ || p2_leaves) {
    p2_valid_ = p1_.valid;
    if (p1_.valid) p2_ = p1_result;
  }

  // U0
  if (s.update_valid) {
    auto order = live_order();
    if (!init_done || order.empty() || order[0] != s.update_id) {
      errors_ |= 1;
      count("update_errors");
    } else {
      live_next[s.update_id] = false;
      commit_pointer_ = (s.update_id + 1) % id_count_;
      count("updates");
      if (s.update_train) {
        Record record = records_[s.update_id];
        train_loop(record, s.update_taken);
        update_u1_valid_ = true;
        update_u1_record_ = record;
        update_u1_taken_ = s.update_taken;
        count("updates_trained");
        aging_count_ = (aging_count_ + 1) & ((1u << aging_log2_) - 1);
        if (aging_count_ == 0 && !sweep_running_) {
          sweep_running_ = true;
          sweep_turn_ = false;
          sweep_row_ = 0;
          count("aging_sweeps_started");
        }
      } else {
        count("updates_retired");
        if (records_[s.update_id].loop_hit) count("updates_retired_loop_hit");
      }
      if (s.restore_valid && s.restore_id == s.update_id) count("restore_of_id_in_u0");
    }
  }

  // RESTORE, OR FLIP AND PUSH
  if (s.restore_valid) {
    // the accept of this cycle is taken first, so a restore may name the accepted ID
    int r = s.restore_id;
    bool r_live = live_start[r] || r == accepted_id;
    int k = r_live ? depth(r) : 0;
    if (!init_done || !r_live || k > slack_) {
      errors_ |= 2;
      count("restore_errors");
    } else {
      shift_back(k);
      count_ = records_[r].count;
      if (s.restore_keep && s.restore_push && records_[r].loop_hit) {
        bool exit = bool(s.restore_taken) != records_[r].loop_direction;
        if (exit != records_[r].loop_exit) count("restore_turned_loop_exit");
        records_[r].loop_exit = exit;
      }
      if (s.restore_push) push(s.restore_taken, s.restore_path);
      int restore_distance = (r - pointer + id_count_) % id_count_;
      for (int id = 0; id < id_count_; id++) {
        int d = (id - pointer + id_count_) % id_count_;
        if (d > restore_distance || (id == r && !s.restore_keep)) {
          if (live_next[id]) count("restore_dropped_ids");
          if (id == accepted_id) count("restore_dropped_accepted_id");
          live_next[id] = false;
        }
      }
      p2_valid_ = false;
      count("restores");
      if (k == 0) count("restore_depth_0");
      if (k == 1) count("restore_depth_1");
      if (k == slack_) count("restore_depth_deepest");
      if (r == accepted_id) count("restore_of_accepted_id");
      if (s.predict_valid || s.push_valid || s.flip) count("restore_beats_predict_push_flip");
    }
  } else {
    if (s.flip) {
      history_[0] ^= 1;
      count("flips");
      if (s.push_valid) count("flip_with_push");
      if (predict_taken) count("flip_with_predict");
    }
    if (s.push_valid) {
      push(s.push_taken, s.push_path);
      if (predict_taken) count("push_with_predict");
    }
  }

  // P0 TO P1
  p1_.valid = predict_taken;
  if (predict_taken) {
    p1_.id = s.predict_id;
    p1_.pc = s.predict_pc;
    p1_.count = predict_count;
    p1_.index = predict_index;
    for (int t = 0; t < TableCount; t++) p1_.rows[t] = mirror_[t][read_row(t, predict_index)];
    count("predictions");
  }
  live_ = live_next;
  if (x0_update || x0_aging)
    steal_wait_ = 0;
  else if (pipeline_waiting)
    steal_wait_++;
  if (edges_ < InitDoneEdge) edges_++;
}

TageModel* model = nullptr;

}  // namespace

// DPI
extern "C" {

void tage_model_new(int id_count, int tagged_entries, int aging_log2, int verbose) {
  delete model;
  model = new TageModel(id_count, tagged_entries, aging_log2);
  model->set_verbose(verbose != 0);
}

void tage_model_cycle(int rst_n, int predict_valid, int predict_id, long long predict_pc, int hold, int accept,
                      int push_valid, int push_taken, int push_path, int flip, int restore_valid, int restore_id,
                      int restore_keep, int restore_push, int restore_taken, int restore_path, int update_valid,
                      int update_id, int update_taken, int update_train, int ready, int result_valid, int result_id,
                      int result_taken, int result_confident, int init_done, int alloc, int error,
                      const svBitVecVal* read, const svBitVecVal* read_addr, const svBitVecVal* write,
                      const svBitVecVal* write_addr, const svBitVecVal* write_data) {
  Sample s;
  s.rst_n = rst_n;
  s.predict_valid = predict_valid;
  s.predict_id = predict_id;
  s.predict_pc = uint64_t(predict_pc) & ((1ull << 48) - 1);
  s.hold = hold;
  s.accept = accept;
  s.push_valid = push_valid;
  s.push_taken = push_taken;
  s.push_path = push_path;
  s.flip = flip;
  s.restore_valid = restore_valid;
  s.restore_id = restore_id;
  s.restore_keep = restore_keep;
  s.restore_push = restore_push;
  s.restore_taken = restore_taken;
  s.restore_path = restore_path;
  s.update_valid = update_valid;
  s.update_id = update_id;
  s.update_taken = update_taken;
  s.update_train = update_train;
  s.ready = ready;
  s.result_valid = result_valid;
  s.result_id = result_id;
  s.result_taken = result_taken;
  s.result_confident = result_confident;
  s.init_done = init_done;
  s.alloc = alloc;
  s.error = error;
  for (int t = 0; t < TableCount; t++) {
    s.read[t] = (read[0] >> t) & 1;
    s.write[t] = (write[0] >> t) & 1;
    s.read_addr[t] = (read_addr[t / 4] >> (8 * (t % 4))) & 255;
    s.write_addr[t] = (write_addr[t / 4] >> (8 * (t % 4))) & 255;
    const svBitVecVal* data = write_data + 4 * t;
    s.wdata[t].word[0] = uint64_t(data[0]) | (uint64_t(data[1]) << 32);
    s.wdata[t].word[1] = uint64_t(data[2]) | (uint64_t(data[3]) << 32);
  }
  model->cycle(s);
}

int tage_model_failures() { return model->failures(); }
const char* tage_model_first_failure() { return model->first_failure().c_str(); }
int tage_model_live_count() { return model->live_count(); }
int tage_model_live_id(int n) { return model->live_id(n); }
int tage_model_oldest() { return model->oldest(); }
int tage_model_depth(int id) { return model->depth(id); }
int tage_model_slack() { return model->slack(); }
int tage_model_pending_depth() { return model->pending_depth(); }
int tage_model_busy() { return model->busy(); }
long long tage_model_record_pc(int id) { return (long long)model->record_pc(id); }
int tage_model_sweep_running() { return model->sweep_running(); }
long long tage_model_stat(const char* name) { return model->stat(name); }
void tage_model_report() { model->report(); }
}
