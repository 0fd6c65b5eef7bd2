// Included by sav_tb_pkg, not compiled alone.
//
// Line validity model. Every memory change is a new version of its line.
// An invalidation (a snoop CR handshake on the line, or a fence.i) at cycle
// E makes every version written at or before E the oldest one that a lookup
// issued after E may still see. Data delivered for a lookup must equal that
// version or a newer one.
//
//   note_write(line, data, cycle)         memory of the line changed (first call: initial data)
//   note_snoop_invalidate(pa, cycle)      CR handshake of an invalidating snoop
//   note_fence_i(cycle)                   fence.i redirect valid in this cycle
//   note_fill_data(pa, data, cycle)       an R beat for chunk pa[5] (self-check, statistics)
//   check_delivered(pa, chunk, data, lookup_cycle)  one delivered chunk, returns 1 when legal
//   check_parcel(pa, parcel, lookup_cycle)          one delivered parcel at byte address pa
//
// A lookup issued in the same cycle as the invalidation may see either version.
class sav_tb_line_tlm;

  typedef struct {
    line_data_t data;
    cycle_t     cycle;
  } version_t;

  version_t versions[line_addr_t][$];
  cycle_t invalidations[line_addr_t][$];
  cycle_t fences[$];

  int unsigned checks;
  int unsigned stale_legal;  // legal deliveries of a version older than the newest
  int unsigned failures;
  int unsigned fills;
  string last_message;

  function new();
    checks = 0;
    stale_legal = 0;
    failures = 0;
    fills = 0;
    last_message = "";
  endfunction

  // UPDATES
  function void note_write(line_addr_t line, line_data_t data, cycle_t cycle);
    version_t v;
    v.data  = data;
    v.cycle = cycle;
    versions[line].push_back(v);
  endfunction

  function void note_snoop_invalidate(paddr_t pa, cycle_t cycle);
    invalidations[line_of(pa)].push_back(cycle);
  endfunction

  function void note_fence_i(cycle_t cycle);
    fences.push_back(cycle);
  endfunction

  function bit known(line_addr_t line);
    return versions.exists(line);
  endfunction

  function line_data_t newest(line_addr_t line);
    return versions[line][versions[line].size()-1].data;
  endfunction

  // OLDEST LEGAL VERSION
  function cycle_t last_invalidation_before(line_addr_t line, cycle_t lookup_cycle,
                                            output bit found);
    cycle_t last = 0;
    found = 0;
    if (invalidations.exists(line)) begin
      for (int i = invalidations[line].size() - 1; i >= 0; i--) begin
        if (invalidations[line][i] < lookup_cycle) begin
          last  = invalidations[line][i];
          found = 1;
          break;
        end
      end
    end
    for (int i = fences.size() - 1; i >= 0; i--) begin
      if (fences[i] < lookup_cycle) begin
        if (!found || fences[i] > last) last = fences[i];
        found = 1;
        break;
      end
    end
    return last;
  endfunction

  function int oldest_legal(line_addr_t line, cycle_t lookup_cycle);
    bit     found;
    cycle_t event_cycle = last_invalidation_before(line, lookup_cycle, found);
    int     oldest = 0;
    if (found) begin
      for (int k = versions[line].size() - 1; k > 0; k--) begin
        if (versions[line][k].cycle <= event_cycle) begin
          oldest = k;
          break;
        end
      end
    end
    return oldest;
  endfunction

  // CHECKS
  function void note_fill_data(paddr_t pa, chunk_data_t data, cycle_t cycle);
    line_addr_t line = line_of(pa);
    bit         match = 0;
    fills++;
    if (!known(line)) begin
      $display("%0d sav_tb_line_tlm ERROR: fill of line %h that memory never held", cycle, pa);
      failures++;
      return;
    end
    foreach (versions[line][k]) begin
      if (versions[line][k].data[pa[ChunkOffsetWidth]*ChunkWidth+:ChunkWidth] == data) match = 1;
    end
    if (!match) begin
      $display("%0d sav_tb_line_tlm ERROR: fill data of %h matches no version", cycle, pa);
      failures++;
    end
  endfunction

  function bit check_delivered(paddr_t pa, int chunk, chunk_data_t data, cycle_t lookup_cycle);
    line_addr_t line = line_of(pa);
    int         oldest;
    checks++;
    if (!known(line)) begin
      $sformat(last_message, "chunk %0d of line %h delivered, but memory never held the line",
               chunk, {line, 6'd0});
      failures++;
      return 0;
    end
    oldest = oldest_legal(line, lookup_cycle);
    for (int k = versions[line].size() - 1; k >= oldest; k--) begin
      if (versions[line][k].data[chunk*ChunkWidth+:ChunkWidth] == data) begin
        if (k != versions[line].size() - 1) stale_legal++;
        return 1;
      end
    end
    begin
      paddr_t      line_pa = {line, 6'd0};
      chunk_data_t expected = newest(line) [chunk*ChunkWidth+:ChunkWidth];
      int          older = -1;
      for (int k = oldest - 1; k >= 0; k--) begin
        if (versions[line][k].data[chunk*ChunkWidth+:ChunkWidth] == data) begin
          older = k;
          break;
        end
      end
      if (older >= 0) begin
        last_message = $sformatf("chunk %0d of %h looked up at %0d is version %0d", chunk, line_pa,
                                 lookup_cycle, older);
        last_message = {
          last_message,
          $sformatf(", but version %0d was written at %0d", oldest, versions[line][oldest].cycle)
        };
      end else begin
        last_message = $sformatf("chunk %0d of %h looked up at %0d matches no version", chunk,
                                 line_pa, lookup_cycle);
        last_message = {last_message, $sformatf(": got %h expected %h", data, expected)};
      end
    end
    failures++;
    return 0;
  endfunction

  function bit check_parcel(paddr_t pa, parcel_t parcel, cycle_t lookup_cycle);
    line_addr_t line = line_of(pa);
    int         oldest;
    int         bit_index = int'(pa[LineOffsetWidth-1:1]) * ParcelWidth;
    checks++;
    if (!known(line)) begin
      $sformat(last_message, "parcel at %h delivered, but memory never held the line", pa);
      failures++;
      return 0;
    end
    oldest = oldest_legal(line, lookup_cycle);
    for (int k = versions[line].size() - 1; k >= oldest; k--) begin
      if (versions[line][k].data[bit_index+:ParcelWidth] == parcel) begin
        if (k != versions[line].size() - 1) stale_legal++;
        return 1;
      end
    end
    $sformat(last_message, "parcel at %h (lookup cycle %0d) is %h, newest version holds %h", pa,
             lookup_cycle, parcel,
             versions[line][versions[line].size()-1].data[bit_index+:ParcelWidth]);
    failures++;
    return 0;
  endfunction

endclass
