// Loop predictor: table and per-ID loop fields in flops, trained at the end of U0.
module sav_tage_loop
  import sav_tage_pkg::*;
#(
    parameter  int unsigned IdCount = DefaultIdCount,
    localparam int unsigned IdWidth = $clog2(IdCount)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // P1 lookup
    // verilator lint_off UNUSEDSIGNAL
    // The set and tag take PC bits 13 to 1, and P2 gives only its hit and entry.
    input  tage_pc_t                 p1_pc_i,
    input  logic       [IdCount-1:0] live_i,
    input  logic                     p2_valid_i,
    input  loop_info_t               p2_loop_i,
    // verilator lint_on UNUSEDSIGNAL
    output loop_info_t               p1_loop_o,
    // accept into an ID
    input  logic                     accept_i,
    input  logic       [IdWidth-1:0] accept_id_i,
    input  loop_info_t               accept_loop_i,
    input  logic                     accept_tage_sc_taken_i,
    // end of U0 of a training update
    input  logic                     update_i,
    input  logic       [IdWidth-1:0] update_id_i,
    input  logic                     update_taken_i
);

  localparam int unsigned InFlightWidth = $clog2(IdCount + 2);
  localparam int unsigned IterationWidth = LoopCountWidth + 1;
  localparam logic [LoopCountWidth-1:0] CountMax = '1;
  localparam logic [LoopConfidenceWidth-1:0] ConfidenceMax = '1;
  localparam logic [LoopAgeWidth-1:0] AgeMax = '1;

  typedef logic [LoopSetWidth-1:0] set_t;
  typedef logic [LoopWayWidth-1:0] way_t;
  typedef logic [LoopEntryWidth-1:0] entry_t;
  typedef logic [LoopTagWidth-1:0] tag_t;
  typedef logic [InFlightWidth-1:0] in_flight_t;
  typedef logic [IterationWidth-1:0] iteration_t;

  loop_entry_t [LoopEntries-1:0] table_q;
  loop_info_t  [    IdCount-1:0] id_loop_q;
  logic        [    IdCount-1:0] id_tage_sc_taken_q;

  // P1 LOOKUP
  // Every way of the set forms its in-flight count and trip compare beside
  // the tag compare, so the hit only selects the way's result.
  set_t                          lookup_set;
  tag_t                          lookup_tag;
  logic        [   LoopWays-1:0] way_hit;
  logic        [   LoopWays-1:0] way_taken;
  loop_entry_t [   LoopWays-1:0] way_entry;
  in_flight_t  [   LoopWays-1:0] way_in_flight;
  iteration_t  [   LoopWays-1:0] way_iteration;
  logic                          lookup_hit;
  way_t                          lookup_way;

  assign lookup_set = p1_pc_i[LoopSetWidth:1];
  assign lookup_tag = p1_pc_i[LoopSetWidth+LoopTagWidth:LoopSetWidth+1];

  for (genvar way = 0; way < LoopWays; way++) begin : g_way
    localparam way_t Way = way_t'(way);

    logic [IdCount-1:0] id_match;
    logic               p2_match;

    assign way_entry[way] = table_q[{lookup_set, Way}];
    assign way_hit[way]   = way_entry[way].valid && (way_entry[way].tag == lookup_tag);

    for (genvar id = 0; id < IdCount; id++) begin : g_id
      assign id_match[id] = live_i[id] && id_loop_q[id].hit &&
          (id_loop_q[id].entry == {lookup_set, Way});
    end

    assign p2_match = p2_valid_i && p2_loop_i.hit && (p2_loop_i.entry == {lookup_set, Way});

    always_comb begin
      way_in_flight[way] = in_flight_t'(p2_match);
      for (int id = 0; id < IdCount; id++) begin
        way_in_flight[way] += in_flight_t'(id_match[id]);
      end
    end

    assign way_iteration[way] = iteration_t'(way_entry[way].count) + iteration_t'(way_in_flight[way]);
    assign way_taken[way] = (way_iteration[way] == iteration_t'(way_entry[way].trip)) ?
        !way_entry[way].direction : way_entry[way].direction;
  end

  // Lowest hitting way
  always_comb begin
    lookup_way = '0;
    for (int way = LoopWays - 1; way >= 0; way--) begin
      if (way_hit[way]) begin
        lookup_way = way_t'(way);
      end
    end
  end

  assign lookup_hit = |way_hit;

  assign p1_loop_o.hit = lookup_hit;
  assign p1_loop_o.entry = lookup_hit ? {lookup_set, lookup_way} : '0;
  assign p1_loop_o.used = lookup_hit && (way_entry[lookup_way].confidence == ConfidenceMax);
  assign p1_loop_o.taken = lookup_hit && way_taken[lookup_way];
  assign p1_loop_o.set = lookup_set;
  assign p1_loop_o.tag = lookup_tag;

  // PER-ID LOOP FIELDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_loop_q          <= '0;
      id_tage_sc_taken_q <= '0;
    end else if (accept_i) begin
      id_loop_q[accept_id_i]          <= accept_loop_i;
      id_tage_sc_taken_q[accept_id_i] <= accept_tage_sc_taken_i;
    end
  end

  // TRAINING
  loop_info_t                 record;
  logic                       record_tage_sc_taken;
  loop_entry_t                hit_entry;
  logic                       hit_current;
  loop_entry_t                hit_trained;
  loop_entry_t [LoopWays-1:0] set_entry;
  logic        [LoopWays-1:0] set_tag_match;
  logic        [LoopWays-1:0] set_free;
  way_t                       free_way;
  logic                       miss_train;
  logic                       allocate;
  logic                       age_down;
  loop_entry_t                allocated;

  assign record = id_loop_q[update_id_i];
  assign record_tage_sc_taken = id_tage_sc_taken_q[update_id_i];

  // Hit: train the recorded entry if nothing has replaced it
  assign hit_entry = table_q[record.entry];
  assign hit_current = record.hit && hit_entry.valid && (hit_entry.tag == record.tag);

  always_comb begin
    hit_trained = hit_entry;
    if (record.used && (record.taken != update_taken_i)) begin
      hit_trained.valid = 1'b0;
    end else begin
      if (record.used && (hit_entry.age != AgeMax)) begin
        hit_trained.age = hit_entry.age + 1'b1;
      end

      if (update_taken_i == hit_entry.direction) begin
        if (hit_entry.count == CountMax) begin
          hit_trained.valid = 1'b0;
        end else begin
          hit_trained.count = hit_entry.count + 1'b1;
        end
      end else begin
        if (hit_entry.count == hit_entry.trip) begin
          if (hit_entry.confidence != ConfidenceMax) begin
            hit_trained.confidence = hit_entry.confidence + 1'b1;
          end
        end else begin
          hit_trained.trip       = hit_entry.count;
          hit_trained.confidence = '0;
        end
        hit_trained.count = '0;
      end
    end
  end

  // Miss after a TAGE-SC misprediction: allocate or age the set
  for (genvar way = 0; way < LoopWays; way++) begin : g_set_way
    assign set_entry[way] = table_q[{record.set, way_t'(way)}];
    assign set_tag_match[way] = set_entry[way].valid && (set_entry[way].tag == record.tag);
    assign set_free[way] = !set_entry[way].valid || (set_entry[way].age == '0);
  end

  always_comb begin
    free_way = '0;
    for (int way = LoopWays - 1; way >= 0; way--) begin
      if (set_free[way]) begin
        free_way = way_t'(way);
      end
    end
  end

  assign miss_train = !record.hit && (record_tage_sc_taken != update_taken_i) && !(|set_tag_match);
  assign allocate   = miss_train && (|set_free);
  assign age_down   = miss_train && !(|set_free);

  always_comb begin
    allocated           = '0;
    allocated.valid     = 1'b1;
    allocated.tag       = record.tag;
    allocated.direction = !update_taken_i;
    allocated.age       = AgeMax;
  end

  // TABLE
  for (genvar entry = 0; entry < LoopEntries; entry++) begin : g_entry
    localparam entry_t Entry = entry_t'(entry);
    localparam set_t Set = set_t'(entry / LoopWays);
    localparam way_t Way = way_t'(entry % LoopWays);

    logic        train_hit;
    logic        train_allocate;
    logic        train_age;
    logic        write;
    loop_entry_t entry_next;

    assign train_hit = hit_current && (record.entry == Entry);
    assign train_allocate = allocate && (record.set == Set) && (free_way == Way);
    assign train_age = age_down && (record.set == Set) && (table_q[entry].age != '0);
    assign write = update_i && (train_hit || train_allocate || train_age);

    always_comb begin
      entry_next = table_q[entry];
      if (train_hit) begin
        entry_next = hit_trained;
      end else if (train_allocate) begin
        entry_next = allocated;
      end else begin
        entry_next.age = table_q[entry].age - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[entry] <= '0;
      end else if (write) begin
        table_q[entry] <= entry_next;
      end
    end
  end

endmodule
