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
    // The set and tag take PC bits 13 to 1, and P2 gives only its hit, entry and direction.
    input  tage_pc_t                 p1_pc_i,
    input  logic       [IdCount-1:0] live_i,
    input  logic                     p2_valid_i,
    input  loop_info_t               p2_loop_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     p2_taken_i,
    output loop_info_t               p1_loop_o,
    // accept into an ID
    input  logic                     accept_i,
    input  logic       [IdWidth-1:0] accept_id_i,
    input  loop_info_t               accept_loop_i,
    input  logic                     accept_tage_sc_taken_i,
    // restore taken by the ID checks
    input  logic                     restore_i,
    input  logic       [IdWidth-1:0] restore_id_i,
    input  logic                     restore_keep_i,
    input  logic                     restore_push_i,
    input  logic                     restore_taken_i,
    // every update taken in U0, and those that train
    input  logic                     retire_i,
    input  logic                     update_i,
    input  logic       [IdWidth-1:0] update_id_i,
    input  logic                     update_taken_i
);

  localparam int unsigned InFlightWidth = $clog2(IdCount + 2);
  localparam int unsigned IterationWidth = LoopCountWidth + 1;
  localparam logic [LoopCountWidth-1:0] CountMax = '1;
  localparam logic [LoopConfidenceWidth-1:0] ConfidenceMax = '1;
  localparam logic [LoopAgeWidth-1:0] AgeMax = '1;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [LoopSetWidth-1:0] set_t;
  typedef logic [LoopWayWidth-1:0] way_t;
  typedef logic [LoopEntryWidth-1:0] entry_t;
  typedef logic [LoopTagWidth-1:0] tag_t;
  typedef logic [InFlightWidth-1:0] in_flight_t;
  typedef logic [IterationWidth-1:0] iteration_t;

  loop_entry_t [LoopEntries-1:0] table_q;
  loop_info_t  [    IdCount-1:0] id_loop_q;
  logic        [    IdCount-1:0] id_tage_sc_taken_q;
  logic        [    IdCount-1:0] id_exit_q;  // the path took the exit of the entry hit
  logic        [    IdCount-1:0] id_wrapped_q;  // below the oldest ID, so younger than the rest

  // ID ORDER
  // IDs from the oldest upwards come first, then the wrapped ones from 0.
  // The split is kept as a mask so that P1 needs no subtract per ID.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_wrapped_q <= '0;
    end else if (retire_i) begin
      for (int unsigned id = 0; id < IdCount; id++) begin
        id_wrapped_q[id] <= id_t'(id) < id_t'(update_id_i + id_t'(1));
      end
    end
  end

  // P1 LOOKUP
  // Every way of the set forms its iteration and trip compare beside the tag
  // compare, so the hit only selects the way's result. The iteration counts
  // the live hits younger than the youngest live exit of the entry on the
  // predicted path, and adds the committed count only when no such exit is
  // live.
  set_t                       lookup_set_p1;
  tag_t                       lookup_tag_p1;
  logic        [LoopWays-1:0] way_hit_p1;
  logic        [LoopWays-1:0] way_exit_p1;
  loop_entry_t [LoopWays-1:0] way_entry_p1;
  iteration_t  [LoopWays-1:0] way_iteration_p1;
  logic                       lookup_hit_p1;
  way_t                       lookup_way_p1;

  assign lookup_set_p1 = p1_pc_i[LoopSetWidth:1];
  assign lookup_tag_p1 = p1_pc_i[LoopSetWidth+LoopTagWidth:LoopSetWidth+1];

  for (genvar way = 0; way < LoopWays; way++) begin : g_way
    localparam way_t Way = way_t'(way);

    logic       [IdCount-1:0] id_hit_p1;
    logic       [IdCount-1:0] id_exit_p1;
    logic       [IdCount-1:0] id_younger_exit_p1;
    logic       [IdCount-1:0] id_run_p1;
    logic                     exit_live_p1;
    logic                     p2_hit_p1;
    logic                     p2_exit_p1;
    in_flight_t               run_p1;
    iteration_t               base_p1;

    assign way_entry_p1[way] = table_q[{lookup_set_p1, Way}];
    assign way_hit_p1[way]   = way_entry_p1[way].valid && (way_entry_p1[way].tag == lookup_tag_p1);

    for (genvar id = 0; id < IdCount; id++) begin : g_id
      localparam logic [IdCount-1:0] Above = ~({IdCount{1'b1}} >> (IdCount - 1 - id));

      assign id_hit_p1[id] = live_i[id] && id_loop_q[id].hit &&
          (id_loop_q[id].entry == {lookup_set_p1, Way});
      assign id_exit_p1[id] = id_hit_p1[id] && id_exit_q[id];

      // A wrapped ID has only wrapped IDs above it in age, and an unwrapped
      // one has every wrapped ID above it as well.
      assign id_younger_exit_p1[id] = id_wrapped_q[id] ?
          |(id_exit_p1 & id_wrapped_q & Above) :
          (|(id_exit_p1 & ~id_wrapped_q & Above)) || (|(id_exit_p1 & id_wrapped_q));
      assign id_run_p1[id] = id_hit_p1[id] && !id_exit_p1[id] && !id_younger_exit_p1[id];
    end

    assign exit_live_p1 = |id_exit_p1;
    assign p2_hit_p1 = p2_valid_i && p2_loop_i.hit && (p2_loop_i.entry == {lookup_set_p1, Way});
    assign p2_exit_p1 = p2_hit_p1 && (p2_taken_i != p2_loop_i.direction);

    always_comb begin
      run_p1 = in_flight_t'(p2_hit_p1);
      for (int id = 0; id < IdCount; id++) begin
        run_p1 += in_flight_t'(id_run_p1[id]);
      end
    end

    // The prediction in P2 is younger than every live ID.
    assign base_p1 = exit_live_p1 ? '0 : iteration_t'(way_entry_p1[way].count);
    assign way_iteration_p1[way] = p2_exit_p1 ? '0 : base_p1 + iteration_t'(run_p1);
    assign way_exit_p1[way] = way_iteration_p1[way] == iteration_t'(way_entry_p1[way].trip);
  end

  // Hitting way
  // Training allocates a tag only where no way holds it, so at most one way hits and the
  // index is an OR of the hitting way numbers, with no priority.
  always_comb begin
    lookup_way_p1 = '0;
    for (int way = 0; way < LoopWays; way++) begin
      lookup_way_p1 |= way_hit_p1[way] ? way_t'(way) : '0;
    end
  end

  assign lookup_hit_p1 = |way_hit_p1;

  assign p1_loop_o.hit = lookup_hit_p1;
  assign p1_loop_o.entry = lookup_hit_p1 ? {lookup_set_p1, lookup_way_p1} : '0;
  assign p1_loop_o.used = lookup_hit_p1 &&
      (way_entry_p1[lookup_way_p1].confidence == ConfidenceMax);
  assign p1_loop_o.direction = lookup_hit_p1 && way_entry_p1[lookup_way_p1].direction;
  assign p1_loop_o.taken = lookup_hit_p1 &&
      (way_exit_p1[lookup_way_p1] ^ way_entry_p1[lookup_way_p1].direction);
  assign p1_loop_o.set = lookup_set_p1;
  assign p1_loop_o.tag = lookup_tag_p1;

  // PER-ID LOOP FIELDS
  // The exit bit follows the path: the final direction at the accept, and
  // the pushed direction of a restore that keeps the ID. A restore comes
  // after the accept of its cycle.
  logic restore_of_accept;
  logic restore_hit;
  logic restore_direction;

  assign restore_of_accept = accept_i && (accept_id_i == restore_id_i);
  assign restore_hit = restore_of_accept ? accept_loop_i.hit : id_loop_q[restore_id_i].hit;
  assign restore_direction = restore_of_accept ? accept_loop_i.direction :
      id_loop_q[restore_id_i].direction;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_loop_q          <= '0;
      id_tage_sc_taken_q <= '0;
    end else if (accept_i) begin
      id_loop_q[accept_id_i]          <= accept_loop_i;
      id_tage_sc_taken_q[accept_id_i] <= accept_tage_sc_taken_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_exit_q <= '0;
    end else begin
      for (int unsigned id = 0; id < IdCount; id++) begin
        if (restore_i && restore_keep_i && restore_push_i && (restore_id_i == id_t'(id))) begin
          id_exit_q[id] <= restore_hit && (restore_taken_i != restore_direction);
        end else if (accept_i && (accept_id_i == id_t'(id))) begin
          id_exit_q[id] <= accept_loop_i.hit && (p2_taken_i != accept_loop_i.direction);
        end
      end
    end
  end

  // U0 TRAINING
  // verilator lint_off UNUSEDSIGNAL
  // Training reads the direction from the entry, not from the record.
  loop_info_t                 record_u0;
  // verilator lint_on UNUSEDSIGNAL
  logic                       record_tage_sc_taken_u0;
  loop_entry_t                hit_entry_u0;
  logic                       hit_current_u0;
  loop_entry_t                hit_trained_u0;
  loop_entry_t [LoopWays-1:0] set_entry_u0;
  logic        [LoopWays-1:0] set_tag_match_u0;
  logic        [LoopWays-1:0] set_free_u0;
  way_t                       free_way_u0;
  logic                       miss_train_u0;
  logic                       allocate_u0;
  logic                       age_down_u0;
  loop_entry_t                allocated_u0;

  assign record_u0 = id_loop_q[update_id_i];
  assign record_tage_sc_taken_u0 = id_tage_sc_taken_q[update_id_i];

  // Hit: train the recorded entry if nothing has replaced it
  assign hit_entry_u0 = table_q[record_u0.entry];
  assign hit_current_u0 = record_u0.hit && hit_entry_u0.valid &&
      (hit_entry_u0.tag == record_u0.tag);

  always_comb begin
    hit_trained_u0 = hit_entry_u0;
    if (record_u0.used && (record_u0.taken != update_taken_i)) begin
      hit_trained_u0.valid = 1'b0;
    end else begin
      if (record_u0.used && (hit_entry_u0.age != AgeMax)) begin
        hit_trained_u0.age = hit_entry_u0.age + 1'b1;
      end

      if (update_taken_i == hit_entry_u0.direction) begin
        if (hit_entry_u0.count == CountMax) begin
          hit_trained_u0.valid = 1'b0;
        end else begin
          hit_trained_u0.count = hit_entry_u0.count + 1'b1;
        end
      end else begin
        if (hit_entry_u0.count == hit_entry_u0.trip) begin
          if (hit_entry_u0.confidence != ConfidenceMax) begin
            hit_trained_u0.confidence = hit_entry_u0.confidence + 1'b1;
          end
        end else if (hit_entry_u0.trip == '0) begin
          hit_trained_u0.trip       = hit_entry_u0.count;
          hit_trained_u0.confidence = '0;
        end else begin
          hit_trained_u0.valid = 1'b0;
        end
        hit_trained_u0.count = '0;
      end
    end
  end

  // Miss after a TAGE-SC misprediction: allocate or age the set
  for (genvar way = 0; way < LoopWays; way++) begin : g_set_way
    assign set_entry_u0[way] = table_q[{record_u0.set, way_t'(way)}];
    assign set_tag_match_u0[way] = set_entry_u0[way].valid &&
        (set_entry_u0[way].tag == record_u0.tag);
    assign set_free_u0[way] = !set_entry_u0[way].valid || (set_entry_u0[way].age == '0);
  end

  always_comb begin
    free_way_u0 = '0;
    for (int way = LoopWays - 1; way >= 0; way--) begin
      if (set_free_u0[way]) begin
        free_way_u0 = way_t'(way);
      end
    end
  end

  assign miss_train_u0 = !record_u0.hit && (record_tage_sc_taken_u0 != update_taken_i) &&
      !(|set_tag_match_u0);
  assign allocate_u0 = miss_train_u0 && (|set_free_u0);
  assign age_down_u0 = miss_train_u0 && !(|set_free_u0);

  always_comb begin
    allocated_u0           = '0;
    allocated_u0.valid     = 1'b1;
    allocated_u0.tag       = record_u0.tag;
    allocated_u0.direction = !update_taken_i;
    allocated_u0.age       = AgeMax;
  end

  // TABLE
  for (genvar entry = 0; entry < LoopEntries; entry++) begin : g_entry
    localparam entry_t Entry = entry_t'(entry);
    localparam set_t Set = set_t'(entry / LoopWays);
    localparam way_t Way = way_t'(entry % LoopWays);

    logic        train_hit_u0;
    logic        train_allocate_u0;
    logic        train_age_u0;
    logic        write_u0;
    loop_entry_t entry_next_u0;

    assign train_hit_u0 = hit_current_u0 && (record_u0.entry == Entry);
    assign train_allocate_u0 = allocate_u0 && (record_u0.set == Set) && (free_way_u0 == Way);
    assign train_age_u0 = age_down_u0 && (record_u0.set == Set) && (table_q[entry].age != '0);
    assign write_u0 = update_i && (train_hit_u0 || train_allocate_u0 || train_age_u0);

    always_comb begin
      entry_next_u0 = table_q[entry];
      if (train_hit_u0) begin
        entry_next_u0 = hit_trained_u0;
      end else if (train_allocate_u0) begin
        entry_next_u0 = allocated_u0;
      end else begin
        entry_next_u0.age = table_q[entry].age - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[entry] <= '0;
      end else if (write_u0) begin
        table_q[entry] <= entry_next_u0;
      end
    end
  end

endmodule
