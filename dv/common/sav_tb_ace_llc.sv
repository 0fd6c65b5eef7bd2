// Interconnect and LLC model for the ACE read and snoop channels.
//
// Ports carry the names of the sav_top ACE ports with the directions turned.
// Knobs are plain variables, set by the testbench at any time:
//   latency_mode, fixed_latency, fixed_beat_gap, min_latency, max_latency, beat_gap_max,
//   order_mode,
//   ar_ready_permille, cr_ready_permille, error_permille, error_kinds_mask, error_beats,
//   snoop_permille, write_permille, snoop_bias_permille, snoop_pool (line addresses), or
//   snoop_base and snoop_lines when the pool is empty,
//   reserved_snoops, check_cr_bound
// Backdoor and directed tasks:
//   load_hex(file, base)                 hex bytes (objcopy -O verilog), @ addresses in bytes
//   read_line(pa)                        current memory of the line
//   write_bytes(pa, data, len)           another master writes: invalidating snoop, CR, then memory
//   write_bytes_unsnooped(pa, data, len) memory changes with no snoop (needs fence.i to be seen)
//   apply_write(line, data, byte_mask)   the same for one line, as a function
//   snoop(pa, acsnoop, crresp)           directed snoop, returns CRRESP
//   set_line_error(pa, kind)             every burst to the line gets this error (RERR_NONE clears)
//   note_fence_i(effect_cycle)           a fence.i clears the cache in that cycle (IsShared check)
//   report()                             statistics
// Checks (each failure prints ERROR and counts in errors):
//   AR fields, ARID < MshrCount, one burst per ID and one AR per line in flight, RREADY high,
//   RACK exactly one cycle after each RLAST handshake, CRVALID within 12 cycles of the AC
//   handshake (plus cycles this model held CRREADY low), AC handshakes at least 4 cycles
//   apart, CRRESP per snoop type, CDVALID, AWVALID, WVALID and WACK low.
module sav_tb_ace_llc
  import sav_pkg::*;
  import sav_tb_pkg::*;
#(
    parameter int unsigned MshrCount = DefaultMshrCount
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    ifu_ace_ar_valid_o,
    input  ace_ar_t ifu_ace_ar_o,
    output logic    ace_ifu_ar_ready_i,
    output logic    ace_ifu_r_valid_i,
    output ace_r_t  ace_ifu_r_i,
    input  logic    ifu_ace_r_ready_o,
    input  logic    ifu_ace_rack_o,
    output logic    ace_ifu_ac_valid_i,
    output ace_ac_t ace_ifu_ac_i,
    input  logic    ifu_ace_ac_ready_o,
    input  logic    ifu_ace_cr_valid_o,
    input  ace_cr_t ifu_ace_cr_o,
    output logic    ace_ifu_cr_ready_i,
    input  logic    ifu_ace_cd_valid_o,
    input  ace_cd_t ifu_ace_cd_o,
    output logic    ace_ifu_cd_ready_i,
    input  logic    ifu_ace_aw_valid_o,
    input  ace_aw_t ifu_ace_aw_o,
    output logic    ace_ifu_aw_ready_i,
    input  logic    ifu_ace_w_valid_o,
    input  ace_w_t  ifu_ace_w_o,
    output logic    ace_ifu_w_ready_i,
    output logic    ace_ifu_b_valid_i,
    output ace_b_t  ace_ifu_b_i,
    input  logic    ifu_ace_b_ready_o,
    input  logic    ifu_ace_wack_o
);

  localparam int unsigned CrBound = 12;
  localparam int unsigned AcSpacing = 4;
  localparam int unsigned RetireSlack = 48;  // MSHR retirement bound plus margin
  localparam int unsigned RecentLines = 32;
  localparam int unsigned SharedGrace = 256;  // cycles an IsShared answer may precede its AR
  localparam int unsigned FillLogDepth = 4096;

  // KNOBS
  llc_latency_e latency_mode = LAT_RANDOM;
  int unsigned fixed_latency = 48;
  int unsigned fixed_beat_gap = 1;  // first beat this many cycles before the last
  int unsigned min_latency = 2;
  int unsigned max_latency = 40;
  int unsigned beat_gap_max = 4;
  llc_order_e order_mode = ORDER_INTERLEAVED;
  int unsigned beat0_gather = 8;  // quiet AR cycles before ORDER_BEAT0_FIRST sends a beat 1
  int unsigned ar_ready_permille = 1000;
  int unsigned cr_ready_permille = 1000;
  int unsigned error_permille = 0;
  logic [3:1] error_kinds_mask = 3'b111;  // SLVERR, DECERR, PassDirty
  int unsigned error_beats = 0;  // 1 beat 0, 2 beat 1, 3 both, 0 chosen at random
  int unsigned snoop_permille = 0;
  int unsigned write_permille = 0;  // random writes by another master
  int unsigned  snoop_bias_permille = 500;   // share of random snoops aimed at lines in flight or recent
  paddr_t snoop_pool[$];
  paddr_t snoop_base = '0;
  int unsigned snoop_lines = 1024;
  bit reserved_snoops = 1;  // also send ACSNOOP codes with no defined meaning
  bit check_cr_bound = 1;
  int unsigned max_errors = 20;

  // STATE
  sav_tb_line_tlm tlm = new();
  cycle_t cycle = 0;
  int unsigned errors = 0;
  line_data_t mem[line_addr_t];
  llc_rerr_e line_error[line_addr_t];
  llc_fill_t fill_log[$];

  typedef struct {
    ace_id_t    id;
    paddr_t     addr;
    cycle_t     ar_valid_cycle;
    logic       ar_queued;
    cycle_t     ar_cycle;
    cycle_t     ready0;
    cycle_t     ready1;
    int         sent;
    bit         sampled;
    line_data_t data;
    logic [3:0] resp0;
    logic [3:0] resp1;
    bit         error;
  } txn_t;

  typedef struct {
    int unsigned          tag;
    paddr_t               addr;
    logic [3:0]           snoop;
    bit                   write;
    line_data_t           write_data;
    logic [LineBytes-1:0] write_mask;
    cycle_t               ac_cycle;
    cycle_t               stalled;
    bit                   cr_seen;
    bit                   late_flagged;
  } snoop_t;

  txn_t txns[$];
  int unsigned in_flight_line[line_addr_t];
  bit in_flight_id[ace_id_t];
  cycle_t last_rlast[line_addr_t];
  bit may_hold[line_addr_t];
  cycle_t hold_cleared[line_addr_t];  // when may_hold was last cleared

  typedef struct {
    line_addr_t line;
    cycle_t     cycle;
    logic [3:0] snoop;
  } shared_t;
  shared_t shared_unconfirmed[$];  // IsShared answers waiting for an AR of their line
  line_addr_t recent[$];
  snoop_t ac_queue[$];
  snoop_t cr_queue[$];
  int unsigned write_pending[line_addr_t];
  int unsigned next_tag = 1;
  bit snoop_done[int unsigned];
  ace_cr_t snoop_resp[int unsigned];
  bit r_holding;
  bit rlast_prev;
  bit cr_valid_prev;
  ace_cr_t cr_prev;
  bit ac_seen;
  cycle_t last_ac_cycle;
  cycle_t last_ar_cycle;
  cycle_t line_last_ar[line_addr_t];  // AR handshake cycle of the newest burst per line
  cycle_t ar_valid_since;
  bit ar_waiting;
  bit ar_valid_prev;
  bit ar_queued;

  // STATISTICS
  int unsigned ar_count = 0;
  int unsigned beat_count = 0;
  int unsigned late_beats = 0;
  int unsigned errors_injected = 0;
  int unsigned snoop_count[16];
  int unsigned write_count = 0;
  int unsigned max_cr_latency = 0;
  int unsigned is_shared_count = 0;
  int unsigned max_outstanding = 0;
  int unsigned interleaved_beats = 0;  // beats sent while another burst was between its beats

  initial foreach (snoop_count[i]) snoop_count[i] = 0;

  function automatic void fail(string msg);
    errors++;
    $display("%0d sav_tb_ace_llc ERROR: %s", cycle, msg);
  endfunction

  // MEMORY
  function automatic line_data_t default_line(line_addr_t line);
    line_data_t d;
    for (int w = 0; w < LineWidth / 32; w++) begin
      logic [63:0] h = {line, 6'(w)} * 64'h9e37_79b9_7f4a_7c15;
      d[w*32+:32] = h[63:32] ^ h[31:0];
    end
    return d;
  endfunction

  function automatic line_data_t line_data(line_addr_t line);
    if (!mem.exists(line)) begin
      mem[line] = default_line(line);
      tlm.note_write(line, mem[line], cycle);
    end
    return mem[line];
  endfunction

  function automatic line_data_t read_line(paddr_t pa);
    return line_data(line_of(pa));
  endfunction

  function automatic void apply_write(line_addr_t line, line_data_t data,
                                      logic [LineBytes-1:0] mask);
    line_data_t d = line_data(line);
    for (int b = 0; b < LineBytes; b++) if (mask[b]) d[b*8+:8] = data[b*8+:8];
    mem[line] = d;
    tlm.note_write(line, d, cycle);
  endfunction

  line_data_t hex_staged[line_addr_t];

  function automatic void poke_byte(paddr_t pa, logic [7:0] value);
    line_addr_t line = line_of(pa);
    if (!hex_staged.exists(line))
      hex_staged[line] = mem.exists(line) ? mem[line] : default_line(line);
    hex_staged[line][pa[LineOffsetWidth-1:0]*8+:8] = value;
  endfunction

  // Hex tokens are bytes; a longer token is a little-endian word of that many bytes.
  task automatic load_hex(input string file, input paddr_t base);
    int     fd;
    string  token;
    paddr_t address = base;
    hex_staged.delete();
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", file));
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", token) != 1) break;
      if (token.len() == 0) continue;
      if (token[0] == "@") begin
        address = base + paddr_t'(token.substr(1, token.len() - 1).atohex());
      end else begin
        for (int b = 0; b < token.len() / 2; b++) begin
          string byte_text = token.substr(token.len() - 2 * b - 2, token.len() - 2 * b - 1);
          poke_byte(address, 8'(byte_text.atohex()));
          address++;
        end
      end
    end
    $fclose(fd);
    foreach (hex_staged[line]) begin
      mem[line] = hex_staged[line];
      tlm.note_write(line, hex_staged[line], cycle);
    end
    hex_staged.delete();
  endtask

  function automatic logic [LineBytes-1:0] byte_mask(int unsigned first, int unsigned count);
    logic [LineBytes-1:0] m = '0;
    for (int b = 0; b < LineBytes; b++) if (b >= first && b < first + count) m[b] = 1'b1;
    return m;
  endfunction

  // data holds byte i of the write at bits [8i+7:8i]; len is at most 64 bytes
  task automatic write_bytes(input paddr_t pa, input line_data_t data, input int unsigned len);
    int unsigned done = 0;
    while (done < len) begin
      paddr_t      at = pa + done;
      int unsigned first = int'(at[LineOffsetWidth-1:0]);
      int unsigned count = (LineBytes - first < len - done) ? LineBytes - first : len - done;
      line_data_t  shifted = '0;
      snoop_t      s;
      for (int b = 0; b < count; b++) shifted[(first+b)*8+:8] = data[(done+b)*8+:8];
      s = new_snoop({line_of(at), 6'd0}, ($urandom % 2) ? AcsnoopReadUnique : AcsnoopMakeInvalid);
      s.write = 1;
      s.write_data = shifted;
      s.write_mask = byte_mask(first, count);
      queue_snoop(s);
      while (!snoop_done.exists(s.tag)) @(posedge clk_i);
      snoop_done.delete(s.tag);
      snoop_resp.delete(s.tag);
      done += count;
    end
  endtask

  task automatic write_bytes_unsnooped(input paddr_t pa, input line_data_t data,
                                       input int unsigned len);
    int unsigned done = 0;
    @(posedge clk_i);
    while (done < len) begin
      paddr_t      at = pa + done;
      int unsigned first = int'(at[LineOffsetWidth-1:0]);
      int unsigned count = (LineBytes - first < len - done) ? LineBytes - first : len - done;
      line_data_t  shifted = '0;
      for (int b = 0; b < count; b++) shifted[(first+b)*8+:8] = data[(done+b)*8+:8];
      apply_write(line_of(at), shifted, byte_mask(first, count));
      write_count++;
      done += count;
    end
  endtask

  task automatic set_line_error(input paddr_t pa, input llc_rerr_e kind);
    if (kind == RERR_NONE) line_error.delete(line_of(pa));
    else line_error[line_of(pa)] = kind;
  endtask

  function automatic void note_fence_i(cycle_t effect_cycle);
    line_addr_t held[$];
    foreach (may_hold[line]) begin
      if (!fill_recent(line)) held.push_back(line);
    end
    foreach (held[i]) begin
      may_hold.delete(held[i]);
      hold_cleared[held[i]] = effect_cycle;
    end
  endfunction

  // A burst of the line is in flight or retired so recently that its MSHR may still hold it.
  function automatic bit fill_recent(line_addr_t line);
    if (in_flight_line.exists(line)) return 1;
    return last_rlast.exists(line) && cycle - last_rlast[line] < RetireSlack;
  endfunction

  // SNOOPS
  function automatic snoop_t new_snoop(paddr_t pa, logic [3:0] kind);
    snoop_t s;
    s.tag = next_tag++;
    s.addr = pa;
    s.snoop = kind;
    s.write = 0;
    s.write_data = '0;
    s.write_mask = '0;
    s.ac_cycle = 0;
    s.stalled = 0;
    s.cr_seen = 0;
    s.late_flagged = 0;
    return s;
  endfunction

  function automatic void queue_snoop(snoop_t s);
    line_addr_t line = line_of(s.addr);
    if (s.write) begin
      if (write_pending.exists(line)) write_pending[line]++;
      else write_pending[line] = 1;
    end
    ac_queue.push_back(s);
  endfunction

  task automatic snoop(input paddr_t pa, input logic [3:0] kind, output ace_cr_t resp);
    snoop_t s = new_snoop(pa, kind);
    queue_snoop(s);
    while (!snoop_done.exists(s.tag)) @(posedge clk_i);
    resp = snoop_resp[s.tag];
    snoop_done.delete(s.tag);
    snoop_resp.delete(s.tag);
  endtask

  function automatic logic [3:0] random_snoop_kind();
    logic [3:0] kinds[$] = '{
        AcsnoopReadOnce,
        AcsnoopReadShared,
        AcsnoopReadClean,
        AcsnoopReadNotSharedDirty,
        AcsnoopReadUnique,
        AcsnoopCleanShared,
        AcsnoopCleanInvalid,
        AcsnoopMakeInvalid,
        AcsnoopDvmComplete,
        AcsnoopDvmMessage
    };
    if (reserved_snoops && ($urandom % 20) == 0) begin
      logic [3:0] reserved[$] = '{4'b0100, 4'b0101, 4'b0110, 4'b1010, 4'b1011, 4'b1100};
      return reserved[$urandom%reserved.size()];
    end
    return kinds[$urandom%kinds.size()];
  endfunction

  function automatic paddr_t random_snoop_line();
    if (($urandom % 1000) < snoop_bias_permille) begin
      if (txns.size() > 0 && ($urandom % 2))
        return {line_of(txns[$urandom%txns.size()].addr), 6'd0};
      if (recent.size() > 0) return {recent[$urandom%recent.size()], 6'd0};
    end
    if (snoop_pool.size() > 0) return snoop_pool[$urandom%snoop_pool.size()];
    return snoop_base + paddr_t'(($urandom % snoop_lines) * LineBytes);
  endfunction

  function automatic void random_traffic();
    if (ac_queue.size() >= 2) return;
    if (write_permille > 0 && ($urandom % 1000) < write_permille) begin
      snoop_t s = new_snoop(
          random_snoop_line(), ($urandom % 2) ? AcsnoopReadUnique : AcsnoopMakeInvalid
      );
      s.write = 1;
      for (int w = 0; w < LineWidth / 32; w++) s.write_data[w*32+:32] = $urandom;
      s.write_mask = ($urandom % 2) ? '1 : byte_mask($urandom % LineBytes, 1 + $urandom % 8);
      queue_snoop(s);
    end else if (snoop_permille > 0 && ($urandom % 1000) < snoop_permille) begin
      queue_snoop(new_snoop(random_snoop_line(), random_snoop_kind()));
    end
  endfunction

  // READ BEATS
  function automatic bit beat_eligible(int i, cycle_t next_cycle);
    line_addr_t line = line_of(txns[i].addr);
    if (txns[i].sent >= 2) return 0;
    if (!txns[i].sampled && write_pending.exists(line)) return 0;
    if (txns[i].sent == 0) return txns[i].ready0 <= next_cycle;
    if (txns[i].ready1 > next_cycle) return 0;
    if (order_mode == ORDER_BEAT0_FIRST) begin
      foreach (txns[j]) if (txns[j].sent == 0) return 0;
      if (next_cycle - last_ar_cycle <= beat0_gather) return 0;
    end
    return 1;
  endfunction

  function automatic int pick_beat(cycle_t next_cycle);
    int candidates[$];
    if (txns.size() == 0) return -1;
    if (order_mode == ORDER_IN_ORDER) return beat_eligible(0, next_cycle) ? 0 : -1;
    if (order_mode == ORDER_OUT_OF_ORDER) begin
      foreach (txns[i]) if (txns[i].sent == 1) return beat_eligible(i, next_cycle) ? i : -1;
    end
    foreach (txns[i]) if (beat_eligible(i, next_cycle)) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    if (latency_mode == LAT_FIXED) return candidates[0];
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic logic [3:0] error_resp(llc_rerr_e kind);
    case (kind)
      RERR_SLVERR:     return 4'b0010;
      RERR_DECERR:     return 4'b0011;
      RERR_PASS_DIRTY: return 4'b0100;
      default:         return 4'b0000;
    endcase
  endfunction

  function automatic llc_rerr_e random_error_kind();
    llc_rerr_e kinds[$];
    if (error_kinds_mask[1]) kinds.push_back(RERR_SLVERR);
    if (error_kinds_mask[2]) kinds.push_back(RERR_DECERR);
    if (error_kinds_mask[3]) kinds.push_back(RERR_PASS_DIRTY);
    if (kinds.size() == 0) return RERR_NONE;
    return kinds[$urandom%kinds.size()];
  endfunction

  // AR CHECKS AND ACCEPTANCE
  function automatic void accept_ar(ace_ar_t ar);
    txn_t        t;
    line_addr_t  line = line_of(ar.addr);
    llc_rerr_e   kind = RERR_NONE;
    int unsigned delay;

    if (ar.len != 8'd1) fail($sformatf("ARLEN %0d", ar.len));
    if (ar.size != 3'd5) fail($sformatf("ARSIZE %0d", ar.size));
    if (ar.burst != BurstWrap) fail($sformatf("ARBURST %0d", ar.burst));
    if (ar.snoop != ArsnoopReadClean) fail($sformatf("ARSNOOP %b", ar.snoop));
    if (ar.domain != ArdomainInner) fail($sformatf("ARDOMAIN %b", ar.domain));
    if (ar.prot != ArprotInstruction) fail($sformatf("ARPROT %b", ar.prot));
    if (ar.cache != 4'b1111) fail($sformatf("ARCACHE %b", ar.cache));
    if (ar.lock || ar.qos != 0 || ar.bar != 0) fail("ARLOCK, ARQOS or ARBAR not zero");
    if (ar.addr[ChunkOffsetWidth-1:0] != 0) fail($sformatf("ARADDR %h not chunk aligned", ar.addr));
    if (ar.id >= MshrCount) fail($sformatf("ARID %0d not below MshrCount %0d", ar.id, MshrCount));
    if (in_flight_id.exists(ar.id)) fail($sformatf("ARID %0d reused before its RLAST", ar.id));
    if (in_flight_line.exists(line))
      fail($sformatf("second AR for line %h while one is in flight", ar.addr));

    t.id = ar.id;
    t.addr = ar.addr;
    t.ar_cycle = cycle;
    t.ar_valid_cycle = ar_valid_since;
    t.ar_queued = ar_queued;
    line_last_ar[line] = cycle;
    if (latency_mode == LAT_FIXED) begin
      t.ready0 = cycle + fixed_latency - fixed_beat_gap;
      t.ready1 = cycle + fixed_latency;
    end else begin
      delay = min_latency + $urandom % (max_latency - min_latency + 1);
      t.ready0 = cycle + (delay < 1 ? 1 : delay);
      t.ready1 = t.ready0 + 1 + $urandom % beat_gap_max;
    end
    t.sent = 0;

    // An AR that meets a write of its line is ordered after the write. Otherwise the
    // burst is ordered at the AR or at its first beat, chosen at random.
    t.sampled = 0;
    t.data = '0;
    if (!write_pending.exists(line) && ($urandom % 2)) begin
      t.data = line_data(line);
      t.sampled = 1;
    end

    if (line_error.exists(line)) kind = line_error[line];
    else if (error_permille > 0 && ($urandom % 1000) < error_permille) kind = random_error_kind();
    t.resp0 = {$urandom_range(1, 0) == 1, 3'b000};
    t.resp1 = {$urandom_range(1, 0) == 1, 3'b000};
    t.error = (kind != RERR_NONE);
    if (t.error) begin
      int unsigned which = (error_beats != 0) ? error_beats : 1 + $urandom % 3;
      errors_injected++;
      if (which[0]) t.resp0 = error_resp(kind);
      if (which[1]) t.resp1 = error_resp(kind);
    end
    txns.push_back(t);
    if (txns.size() > max_outstanding) max_outstanding = txns.size();

    in_flight_id[ar.id] = 1;
    if (in_flight_line.exists(line)) in_flight_line[line]++;
    else in_flight_line[line] = 1;
    recent.push_back(line);
    if (recent.size() > RecentLines) void'(recent.pop_front());
    last_ar_cycle = cycle;
    ar_count++;
  endfunction

  function automatic void finish_beat(int i);
    line_addr_t line = line_of(txns[i].addr);
    txns[i].sent++;
    beat_count++;
    if (txns[i].sent == 2) begin
      llc_fill_t f;
      f.id = txns[i].id;
      f.addr = txns[i].addr;
      f.ar_cycle = txns[i].ar_cycle;
      f.ar_valid_cycle = txns[i].ar_valid_cycle;
      f.ar_queued = txns[i].ar_queued;
      f.last_cycle = cycle;
      f.error = txns[i].error;
      f.data = txns[i].data;
      fill_log.push_back(f);
      if (fill_log.size() > FillLogDepth) void'(fill_log.pop_front());
      in_flight_id.delete(txns[i].id);
      in_flight_line[line]--;
      if (in_flight_line[line] == 0) in_flight_line.delete(line);
      last_rlast[line] = cycle;
      txns.delete(i);
    end
  endfunction

  // CR CHECKS
  function automatic void finish_snoop(ace_cr_t cr);
    snoop_t     s = cr_queue.pop_front();
    line_addr_t line = line_of(s.addr);
    bit         holdable;
    holdable = may_hold.exists(line);
    if (ifu_ace_ar_valid_o && line_of(ifu_ace_ar_o.addr) == line) holdable = 1;
    if (hold_cleared.exists(line) && hold_cleared[line] + 1 >= s.ac_cycle) holdable = 1;
    if (cr.resp[2:0] != 0 || cr.resp[4] != 0)
      fail($sformatf(
           "CRRESP %b on ACSNOOP %b to %h sets more than IsShared", cr.resp, s.snoop, s.addr));
    if (cr.resp[CrrespIsShared]) begin
      is_shared_count++;
      if (!acsnoop_may_share(s.snoop)) begin
        fail($sformatf("IsShared on ACSNOOP %b to line %h", s.snoop, s.addr));
      end else if (!holdable) begin
        // An MSHR may hold the line before its AR can leave, so the AR must follow soon.
        shared_unconfirmed.push_back('{line: line, cycle: cycle, snoop: s.snoop});
      end
    end
    if (acsnoop_invalidating(s.snoop)) begin
      tlm.note_snoop_invalidate(s.addr, cycle);
      if (!fill_recent(line)) begin
        may_hold.delete(line);
        hold_cleared[line] = cycle;
      end
    end
    if (s.write) begin
      apply_write(line, s.write_data, s.write_mask);
      write_count++;
      write_pending[line]--;
      if (write_pending[line] == 0) write_pending.delete(line);
    end
    snoop_resp[s.tag] = cr;
    snoop_done[s.tag] = 1;
  endfunction

  function automatic void reset_state();
    foreach (cr_queue[i]) begin
      snoop_resp[cr_queue[i].tag] = '0;
      snoop_done[cr_queue[i].tag] = 1;
    end
    foreach (ac_queue[i]) begin
      snoop_resp[ac_queue[i].tag] = '0;
      snoop_done[ac_queue[i].tag] = 1;
    end
    cr_queue.delete();
    ac_queue.delete();
    write_pending.delete();
    txns.delete();
    in_flight_line.delete();
    in_flight_id.delete();
    may_hold.delete();
    shared_unconfirmed.delete();
    r_holding = 0;
    ar_waiting = 0;
    ar_valid_prev = 0;
    rlast_prev = 0;
    cr_valid_prev = 0;
    ac_seen = 0;
  endfunction

  // CLOCKED MODEL
  // Handshakes of the cycle that just ended are sampled first, then the outputs for
  // the next cycle are chosen.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      ace_ifu_ar_ready_i <= 1'b0;
      ace_ifu_r_valid_i  <= 1'b0;
      ace_ifu_r_i        <= '0;
      ace_ifu_ac_valid_i <= 1'b0;
      ace_ifu_ac_i       <= '0;
      ace_ifu_cr_ready_i <= 1'b0;
    end else begin
      cycle_t       next_cycle;
      int           pick;
      logic   [4:0] controls;
      next_cycle = cycle + 1;

      // TIED-OFF CHANNELS
      if (ifu_ace_cd_valid_o !== 1'b0) fail("CDVALID not low");
      if (ifu_ace_aw_valid_o !== 1'b0) fail("AWVALID not low");
      if (ifu_ace_w_valid_o !== 1'b0) fail("WVALID not low");
      if (ifu_ace_wack_o !== 1'b0) fail("WACK not low");
      controls = {
        ifu_ace_ar_valid_o,
        ifu_ace_cr_valid_o,
        ifu_ace_ac_ready_o,
        ifu_ace_rack_o,
        ifu_ace_r_ready_o
      };
      if ($isunknown(controls)) fail("unknown ACE control output");

      // AR
      if (ifu_ace_ar_valid_o && !ar_waiting) begin
        ar_valid_since = cycle;
        ar_queued = ar_valid_prev;
      end
      ar_valid_prev = ifu_ace_ar_valid_o;
      ar_waiting = ifu_ace_ar_valid_o && !ace_ifu_ar_ready_i;
      if (ifu_ace_ar_valid_o) begin
        may_hold[line_of(ifu_ace_ar_o.addr)] = 1;
        for (int i = shared_unconfirmed.size() - 1; i >= 0; i--) begin
          if (shared_unconfirmed[i].line == line_of(ifu_ace_ar_o.addr))
            shared_unconfirmed.delete(i);
        end
        if ($isunknown(ifu_ace_ar_o)) fail("unknown AR payload");
        else if (ace_ifu_ar_ready_i) accept_ar(ifu_ace_ar_o);
      end

      // R
      if (ace_ifu_r_valid_i) begin
        if (ifu_ace_r_ready_o !== 1'b1) begin
          fail("RREADY low while RVALID");
          r_holding = 1;
        end else begin
          for (int i = 0; i < txns.size(); i++) begin
            if (txns[i].id == ace_ifu_r_i.id) begin
              tlm.note_fill_data(txns[i].addr ^ (paddr_t'(txns[i].sent) << ChunkOffsetWidth),
                                 ace_ifu_r_i.data, cycle);
              finish_beat(i);
              break;
            end
          end
          r_holding = 0;
        end
      end

      // RACK
      if (ifu_ace_rack_o != rlast_prev)
        fail(rlast_prev ? "no RACK one cycle after RLAST" : "RACK without RLAST one cycle earlier");
      rlast_prev = ace_ifu_r_valid_i && ifu_ace_r_ready_o && ace_ifu_r_i.last;

      // AC
      if (ace_ifu_ac_valid_i && ifu_ace_ac_ready_o) begin
        snoop_t s;
        s = ac_queue.pop_front();
        if (ac_seen && cycle - last_ac_cycle < AcSpacing)
          fail($sformatf("AC handshakes %0d cycles apart", cycle - last_ac_cycle));
        ac_seen = 1;
        last_ac_cycle = cycle;
        s.ac_cycle = cycle;
        snoop_count[s.snoop]++;
        cr_queue.push_back(s);
      end

      // CR
      if (cr_valid_prev && !(ifu_ace_cr_valid_o && ifu_ace_cr_o == cr_prev))
        fail("CRVALID or CRRESP changed before CRREADY");
      if (ifu_ace_cr_valid_o) begin
        if (cr_queue.size() == 0) begin
          fail("CRVALID with no snoop waiting");
        end else begin
          if (!cr_queue[0].cr_seen) begin
            int unsigned latency;
            latency = int'(cycle - cr_queue[0].ac_cycle - cr_queue[0].stalled);
            cr_queue[0].cr_seen = 1;
            if (latency > max_cr_latency) max_cr_latency = latency;
          end
          if (ace_ifu_cr_ready_i) finish_snoop(ifu_ace_cr_o);
        end
      end
      cr_valid_prev = ifu_ace_cr_valid_o && !ace_ifu_cr_ready_i;
      cr_prev = ifu_ace_cr_o;
      foreach (cr_queue[i]) begin
        if (!ace_ifu_cr_ready_i && ifu_ace_cr_valid_o) cr_queue[i].stalled++;
        if (check_cr_bound && !cr_queue[i].cr_seen && !cr_queue[i].late_flagged &&
            cycle >= cr_queue[i].ac_cycle + cr_queue[i].stalled + CrBound) begin
          cr_queue[i].late_flagged = 1;
          fail($sformatf("no CRVALID for %h (AC at %0d)", cr_queue[i].addr, cr_queue[i].ac_cycle));
        end
      end

      if (shared_unconfirmed.size() > 0) begin
        shared_t oldest;
        paddr_t  line_pa;
        oldest  = shared_unconfirmed[0];
        line_pa = {oldest.line, 6'd0};
        if (cycle > oldest.cycle + SharedGrace) begin
          fail($sformatf("IsShared for %h at %0d, and no AR followed", line_pa, oldest.cycle));
          void'(shared_unconfirmed.pop_front());
        end
      end

      // NEXT CYCLE
      random_traffic();

      ace_ifu_ar_ready_i <= ($urandom % 1000) < ar_ready_permille;
      ace_ifu_cr_ready_i <= ($urandom % 1000) < cr_ready_permille;

      if (!r_holding) begin
        pick = pick_beat(next_cycle);
        if (pick >= 0) begin
          logic   chunk;
          ace_r_t r;
          chunk = txns[pick].addr[ChunkOffsetWidth] ^ (txns[pick].sent == 1);
          if (!txns[pick].sampled) begin
            txns[pick].data = line_data(line_of(txns[pick].addr));
            txns[pick].sampled = 1;
          end
          r.id   = txns[pick].id;
          r.data = txns[pick].data[chunk*ChunkWidth+:ChunkWidth];
          r.resp = (txns[pick].sent == 0) ? txns[pick].resp0 : txns[pick].resp1;
          r.last = (txns[pick].sent == 1);
          foreach (txns[j]) if (j != pick && txns[j].sent == 1) interleaved_beats++;
          if (latency_mode == LAT_FIXED &&
              next_cycle > ((txns[pick].sent == 0) ? txns[pick].ready0 : txns[pick].ready1))
            late_beats++;
          ace_ifu_r_valid_i <= 1'b1;
          ace_ifu_r_i <= r;
        end else begin
          ace_ifu_r_valid_i <= 1'b0;
          ace_ifu_r_i <= '0;
        end
      end

      if (!(ace_ifu_ac_valid_i && !ifu_ace_ac_ready_o)) begin
        if (ac_queue.size() > 0) begin
          ace_ac_t ac;
          ac.addr  = ac_queue[0].addr;
          ac.snoop = ac_queue[0].snoop;
          ac.prot  = 3'b000;
          ace_ifu_ac_valid_i <= 1'b1;
          ace_ifu_ac_i <= ac;
        end else begin
          ace_ifu_ac_valid_i <= 1'b0;
          ace_ifu_ac_i <= '0;
        end
      end
      if (errors > max_errors) begin
        $fatal(1, "sav_tb_ace_llc: more than %0d errors", max_errors);
      end
    end
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // Sampled on clock edges only, because the reset edge races the flops it clears.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (ifu_ace_ar_valid_o === 1'b1) fail("ARVALID high in reset");
      if (ifu_ace_cr_valid_o === 1'b1) fail("CRVALID high in reset");
      if (ifu_ace_ac_ready_o === 1'b1) fail("ACREADY high in reset");
    end
  end

  // UNUSED WRITE CHANNELS
  assign ace_ifu_cd_ready_i = 1'b1;
  assign ace_ifu_aw_ready_i = 1'b1;
  assign ace_ifu_w_ready_i  = 1'b1;
  assign ace_ifu_b_valid_i  = 1'b0;
  assign ace_ifu_b_i        = '0;

  // STATISTICS
  function automatic void report();
    int unsigned snoops = 0;
    foreach (snoop_count[i]) snoops += snoop_count[i];
    $display("sav_tb_ace_llc: %0d ARs, %0d beats, %0d late beats, %0d error bursts, %0d writes",
             ar_count, beat_count, late_beats, errors_injected, write_count);
    $display("sav_tb_ace_llc: %0d snoops (%0d IsShared), max CR latency %0d, %0d errors", snoops,
             is_shared_count, max_cr_latency, errors);
    $display("sav_tb_ace_llc: at most %0d bursts in flight, %0d interleaved beats",
             max_outstanding, interleaved_beats);
    $display("sav_tb_ace_llc: TLM %0d checks, %0d legal stale, %0d failures", tlm.checks,
             tlm.stale_legal, tlm.failures);
  endfunction

endmodule
