// Update path: ID records, U0 and U1, the update queue and the X0 to X2 table training.
module sav_tage_update
  import sav_tage_pkg::*;
#(
    parameter int unsigned IdCount = DefaultIdCount,
    parameter int unsigned TaggedEntries = DefaultTaggedEntries,
    parameter int unsigned AgingPeriodLog2 = DefaultAgingPeriodLog2,
    localparam int unsigned IdWidth = $clog2(IdCount),
    localparam int unsigned IndexWidth = $clog2(TaggedEntries),
    localparam int unsigned TaggedRowIndexWidth = IndexWidth - TaggedColumnWidth
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          init_done_i,
    input  logic                                                          init_last_i,
    output logic                                                          predict_ready_o,
    input  logic                                                          predict_i,
    // record write at accept
    input  logic                                                          accept_i,
    input  logic         [          IdWidth-1:0]                          accept_id_i,
    input  tage_record_t                                                  accept_record_i,
    // training update in U0, already checked
    input  logic                                                          update_i,
    input  logic         [          IdWidth-1:0]                          update_id_i,
    input  logic                                                          update_taken_i,
    // counters read in P1
    output logic         [      UseAltWidth-1:0]                          use_alt_o,
    output logic         [       ThetaWidth-1:0]                          theta_o,
    // X0 reads
    output logic                                                          x0_base_read_o,
    output logic                                                          x0_tagged_read_o,
    output logic                                                          x0_sc_read_o,
    output logic         [BaseRowIndexWidth-1:0]                          x0_base_row_o,
    output logic         [     TaggedTables-1:0][TaggedRowIndexWidth-1:0] x0_tagged_row_o,
    output logic         [  ScRowIndexWidth-1:0]                          x0_bias_row_o,
    output logic         [       GehlTables-1:0][    ScRowIndexWidth-1:0] x0_gehl_row_o,
    // X1 rows
    input  logic         [     BaseRowWidth-1:0]                          base_row_i,
    input  logic         [     TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_row_i,
    input  logic         [       ScRowWidth-1:0]                          bias_row_i,
    input  logic         [       GehlTables-1:0][         ScRowWidth-1:0] gehl_row_i,
    // X2 writes
    output logic                                                          base_write_o,
    output logic         [BaseRowIndexWidth-1:0]                          base_write_row_o,
    output logic         [     BaseRowWidth-1:0]                          base_wdata_o,
    output logic         [     TaggedTables-1:0]                          tagged_write_o,
    output logic         [     TaggedTables-1:0][TaggedRowIndexWidth-1:0] tagged_write_row_o,
    output logic         [     TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_wdata_o,
    output logic                                                          bias_write_o,
    output logic         [  ScRowIndexWidth-1:0]                          bias_write_row_o,
    output logic         [       ScRowWidth-1:0]                          bias_wdata_o,
    output logic         [       GehlTables-1:0]                          gehl_write_o,
    output logic         [       GehlTables-1:0][    ScRowIndexWidth-1:0] gehl_write_row_o,
    output logic         [       GehlTables-1:0][         ScRowWidth-1:0] gehl_wdata_o,
    // events
    output logic                                                          drop_o,
    output logic                                                          alloc_o
);

  localparam int unsigned TaggedRows = TaggedEntries / TaggedRowEntries;
  localparam int unsigned QueuePointerWidth = $clog2(UpdateQueueDepth);
  localparam int unsigned QueueCountWidth = QueuePointerWidth + 1;
  localparam int unsigned WaitWidth = $clog2(StealWait);
  localparam logic [CounterWidth-1:0] CounterMax = '1;
  localparam logic [UsefulWidth-1:0] UsefulMax = '1;
  localparam logic [ScCounterWidth-1:0] ScCounterMax = {1'b0, {(ScCounterWidth - 1) {1'b1}}};
  localparam logic [ScCounterWidth-1:0] ScCounterMin = {1'b1, {(ScCounterWidth - 1) {1'b0}}};
  localparam logic [UseAltWidth-1:0] UseAltMax = {1'b0, {(UseAltWidth - 1) {1'b1}}};
  localparam logic [UseAltWidth-1:0] UseAltMin = {1'b1, {(UseAltWidth - 1) {1'b0}}};
  localparam logic [ThetaCountWidth-1:0] ThetaCountMax = {1'b0, {(ThetaCountWidth - 1) {1'b1}}};
  localparam logic [ThetaCountWidth-1:0] ThetaCountMin = {1'b1, {(ThetaCountWidth - 1) {1'b0}}};
  localparam logic [ProviderWidth-1:0] LastTable = ProviderWidth'(TaggedTables);

  typedef logic [QueuePointerWidth-1:0] queue_pointer_t;
  typedef logic [TaggedRowIndexWidth-1:0] tagged_row_t;

  // SATURATING STEPS
  function automatic logic [CounterWidth-1:0] counter_step(logic [CounterWidth-1:0] counter,
                                                           logic up);
    if (up) begin
      return (counter == CounterMax) ? counter : counter + CounterWidth'(1);
    end
    return (counter == '0) ? counter : counter - CounterWidth'(1);
  endfunction

  function automatic logic [UsefulWidth-1:0] useful_step(logic [UsefulWidth-1:0] useful, logic up);
    if (up) begin
      return (useful == UsefulMax) ? useful : useful + UsefulWidth'(1);
    end
    return (useful == '0) ? useful : useful - UsefulWidth'(1);
  endfunction

  function automatic logic [ScCounterWidth-1:0] sc_step(logic [ScCounterWidth-1:0] counter,
                                                        logic up);
    if (up) begin
      return (counter == ScCounterMax) ? counter : counter + ScCounterWidth'(1);
    end
    return (counter == ScCounterMin) ? counter : counter - ScCounterWidth'(1);
  endfunction

  // RECORDS
  // The record is read in U0 and used in U1, so an accept into the same ID
  // in U1 does not reach this update.
  logic [RecordWidth-1:0] record_rdata;

  sav_ram_1r1w #(
      .Depth(IdCount),
      .Width(RecordWidth)
  ) u_record_ram (
      .clk_i       (clk_i),
      .read_i      (update_i),
      .read_addr_i (update_id_i),
      .rdata_o     (record_rdata),
      .write_i     (accept_i),
      .write_addr_i(accept_id_i),
      .wdata_i     (accept_record_i)
  );

  // U1 STAGE
  logic         u1_valid_q;
  logic         u1_taken_q;
  // verilator lint_off UNUSEDSIGNAL
  // The alternate and the final TAGE-SC direction are kept for the record's
  // readers, and training needs neither.
  tage_record_t u1_record;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= update_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_i) begin
      u1_taken_q <= update_taken_i;
    end
  end

  assign u1_record = tage_record_t'(record_rdata);

  // SKIP RULE
  logic [    UseAltWidth-1:0] use_alt_q;
  logic [     ThetaWidth-1:0] theta_q;
  logic [ThetaCountWidth-1:0] theta_count_q;
  logic                       outcome;
  logic [     ScSumWidth-1:0] sc_magnitude;
  logic                       sc_low;
  logic                       allocate;
  logic                       provider_trains;
  logic                       base_trains;
  logic                       sc_update;
  logic                       train;

  assign outcome = u1_taken_q;
  assign sc_magnitude = u1_record.sc_sum[ScSumWidth-1] ? -u1_record.sc_sum : u1_record.sc_sum;
  assign sc_low = sc_magnitude < ScSumWidth'(theta_q);
  assign allocate = (u1_record.provider_taken != outcome) && (u1_record.provider < LastTable);
  assign provider_trains = (u1_record.provider != '0) &&
      ((u1_record.provider_counter != {CounterWidth{outcome}}) ||
       ((u1_record.provider_taken != u1_record.alternate_taken) &&
        (u1_record.provider_useful != {UsefulWidth{u1_record.provider_taken == outcome}})));
  assign base_trains = (u1_record.provider == '0) && (u1_record.base_entry != {outcome, 1'b1});
  assign sc_update = (u1_record.sc_taken != outcome) || sc_low;
  assign train = u1_valid_q && (allocate || provider_trains || base_trains || sc_update);

  // USE-ALT COUNTER AND THETA

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_q <= '0;
    end else if (u1_valid_q && u1_record.provider_new &&
                 (u1_record.provider_taken != u1_record.alternate_taken)) begin
      if (u1_record.alternate_taken == outcome) begin
        if (use_alt_q != UseAltMax) begin
          use_alt_q <= use_alt_q + UseAltWidth'(1);
        end
      end else if (use_alt_q != UseAltMin) begin
        use_alt_q <= use_alt_q - UseAltWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_q       <= ThetaWidth'(ThetaReset);
      theta_count_q <= '0;
    end else if (u1_valid_q) begin
      if (u1_record.sc_taken != outcome) begin
        if (theta_count_q == ThetaCountMax) begin
          theta_count_q <= '0;
          if (theta_q != ThetaWidth'(ThetaMax)) begin
            theta_q <= theta_q + ThetaWidth'(1);
          end
        end else begin
          theta_count_q <= theta_count_q + ThetaCountWidth'(1);
        end
      end else if (sc_low) begin
        if (theta_count_q == ThetaCountMin) begin
          theta_count_q <= '0;
          if (theta_q != ThetaWidth'(ThetaMin)) begin
            theta_q <= theta_q - ThetaWidth'(1);
          end
        end else begin
          theta_count_q <= theta_count_q - ThetaCountWidth'(1);
        end
      end
    end
  end

  assign use_alt_o = use_alt_q;
  assign theta_o   = theta_q;

  // UPDATE QUEUE
  update_op_t     [UpdateQueueDepth-1:0] queue_q;
  queue_pointer_t                        queue_head_q;
  queue_pointer_t                        queue_tail_q;
  logic           [ QueueCountWidth-1:0] queue_count_q;
  logic                                  queue_full;
  logic                                  queue_valid;
  logic                                  enqueue;
  logic                                  dequeue;
  update_op_t                            u1_op;
  update_op_t                            x0_op;

  always_comb begin
    u1_op.base_index = u1_record.base_index;
    u1_op.tagged_index = u1_record.tagged_index;
    u1_op.tag = u1_record.tag;
    u1_op.gehl_index = u1_record.gehl_index;
    u1_op.provider = u1_record.provider;
    u1_op.provider_taken = u1_record.provider_taken;
    u1_op.alternate_taken = u1_record.alternate_taken;
    u1_op.bias_column = {u1_record.base_index[0], u1_record.tage_taken, u1_record.tage_confident};
    u1_op.taken = outcome;
    u1_op.allocate = allocate;
    u1_op.sc_update = sc_update;
  end

  assign queue_full = queue_count_q == QueueCountWidth'(UpdateQueueDepth);
  assign queue_valid = queue_count_q != '0;
  assign enqueue = train && !queue_full;
  assign drop_o = train && queue_full;
  assign x0_op = queue_q[queue_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (dequeue) begin
        queue_head_q <= queue_head_q + queue_pointer_t'(1);
      end
      if (enqueue) begin
        queue_tail_q <= queue_tail_q + queue_pointer_t'(1);
      end
      if (enqueue && !dequeue) begin
        queue_count_q <= queue_count_q + QueueCountWidth'(1);
      end else if (!enqueue && dequeue) begin
        queue_count_q <= queue_count_q - QueueCountWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue) begin
      queue_q[queue_tail_q] <= u1_op;
    end
  end

  // AGING COUNT AND SWEEP
  // The wrap is known a count ahead, so the late update check only gates it.
  localparam logic [AgingPeriodLog2-1:0] AgingLast = '1;

  logic        [AgingPeriodLog2-1:0] aging_count_q;
  logic                              aging_last_q;
  logic                              sweep_active_q;
  tagged_row_t                       sweep_row_q;
  logic                              sweep_start;
  logic                              sweep_issue;

  assign sweep_start = update_i && aging_last_q && !sweep_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aging_count_q <= '0;
      aging_last_q  <= 1'b0;
    end else if (update_i) begin
      aging_count_q <= aging_count_q + AgingPeriodLog2'(1);
      aging_last_q  <= aging_count_q == AgingLast - AgingPeriodLog2'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
      sweep_row_q    <= '0;
    end else if (sweep_start) begin
      sweep_active_q <= 1'b1;
      sweep_row_q    <= '0;
    end else if (sweep_issue) begin
      sweep_row_q <= sweep_row_q + tagged_row_t'(1);
      if (sweep_row_q == tagged_row_t'(TaggedRows - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // X0 ISSUE AND STEAL
  // A request that has waited StealWait cycles lowers ready for the next
  // cycle, in which no predict can take the read ports.
  logic                 x0_request;
  logic                 x0_issue;
  logic                 steal;
  logic [WaitWidth-1:0] wait_q;
  logic                 ready_q;

  // SWEEP TURN
  // The sweep and the queue take turns while both wait, so that steady training
  // cannot starve the aging of the useful bits.
  logic                 sweep_turn_q;
  logic                 sweep_select;

  assign sweep_select = sweep_active_q && (!queue_valid || sweep_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_turn_q <= 1'b0;
    end else if (sweep_issue) begin
      sweep_turn_q <= 1'b0;
    end else if (dequeue && sweep_active_q) begin
      sweep_turn_q <= 1'b1;
    end
  end

  assign x0_request = queue_valid || sweep_active_q;
  assign x0_issue = x0_request && !predict_i;
  assign sweep_issue = x0_issue && sweep_select;
  assign dequeue = x0_issue && !sweep_select;
  assign steal = x0_request && !x0_issue && (wait_q == WaitWidth'(StealWait - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      if (x0_issue || !x0_request) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + WaitWidth'(1);
      end
      ready_q <= (init_done_i || init_last_i) && !steal;
    end
  end

  assign predict_ready_o = ready_q;

  // X0 ROWS
  tagged_row_t [TaggedTables-1:0] x0_tagged_row;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      x0_tagged_row[table_index] = sweep_select ? sweep_row_q :
          x0_op.tagged_index[table_index][IndexWidth-1:TaggedColumnWidth];
    end
  end

  assign x0_base_read_o = dequeue;
  assign x0_tagged_read_o = x0_issue;
  assign x0_sc_read_o = dequeue;
  assign x0_base_row_o = x0_op.base_index[BaseIndexWidth-1:BaseColumnWidth];
  assign x0_tagged_row_o = x0_tagged_row;
  assign x0_bias_row_o = x0_op.base_index[ScRowIndexWidth:1] ^
      x0_op.base_index[2*ScRowIndexWidth:ScRowIndexWidth+1];

  for (genvar gehl = 0; gehl < GehlTables; gehl++) begin : g_x0_gehl
    assign x0_gehl_row_o[gehl] = x0_op.gehl_index[gehl][ScIndexWidth-1:ScColumnWidth];
  end

  // X1 STAGE
  logic                                                     x1_valid_q;
  logic                                                     x1_sweep_q;
  update_op_t                                               x1_op_q;
  tagged_row_t [     TaggedTables-1:0]                      x1_tagged_row_q;
  logic        [BaseRowIndexWidth-1:0]                      x1_base_row_q;
  logic        [  ScRowIndexWidth-1:0]                      x1_bias_row_q;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] x1_gehl_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_valid_q <= 1'b0;
      x1_sweep_q <= 1'b0;
    end else begin
      x1_valid_q <= x0_issue;
      x1_sweep_q <= sweep_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x0_issue) begin
      x1_op_q         <= x0_op;
      x1_tagged_row_q <= x0_tagged_row;
      x1_base_row_q   <= x0_base_row_o;
      x1_bias_row_q   <= x0_bias_row_o;
      x1_gehl_row_q   <= x0_gehl_row_o;
    end
  end

  // X1 FORWARDING
  // The operation ahead writes in this cycle, after this one read the macro.
  logic                                                     x2_base_write_q;
  logic        [BaseRowIndexWidth-1:0]                      x2_base_row_q;
  logic        [     BaseRowWidth-1:0]                      x2_base_wdata_q;
  logic        [     TaggedTables-1:0]                      x2_tagged_write_q;
  tagged_row_t [     TaggedTables-1:0]                      x2_tagged_row_q;
  logic        [     TaggedTables-1:0][ TaggedRowWidth-1:0] x2_tagged_wdata_q;
  logic                                                     x2_bias_write_q;
  logic        [  ScRowIndexWidth-1:0]                      x2_bias_row_q;
  logic        [       ScRowWidth-1:0]                      x2_bias_wdata_q;
  logic        [       GehlTables-1:0]                      x2_gehl_write_q;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] x2_gehl_row_q;
  logic        [       GehlTables-1:0][     ScRowWidth-1:0] x2_gehl_wdata_q;

  logic        [     BaseRowWidth-1:0]                      x1_base_row;
  logic        [     TaggedTables-1:0][ TaggedRowWidth-1:0] x1_tagged_row;
  logic        [       ScRowWidth-1:0]                      x1_bias_row;
  logic        [       GehlTables-1:0][     ScRowWidth-1:0] x1_gehl_row;

  assign x1_base_row = (x2_base_write_q && (x2_base_row_q == x1_base_row_q)) ?
      x2_base_wdata_q : base_row_i;
  assign x1_bias_row = (x2_bias_write_q && (x2_bias_row_q == x1_bias_row_q)) ?
      x2_bias_wdata_q : bias_row_i;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      x1_tagged_row[table_index] = (x2_tagged_write_q[table_index] &&
          (x2_tagged_row_q[table_index] == x1_tagged_row_q[table_index])) ?
          x2_tagged_wdata_q[table_index] : tagged_row_i[table_index];
    end
    for (int unsigned gehl = 0; gehl < GehlTables; gehl++) begin
      x1_gehl_row[gehl] = (x2_gehl_write_q[gehl] && (x2_gehl_row_q[gehl] == x1_gehl_row_q[gehl])) ?
          x2_gehl_wdata_q[gehl] : gehl_row_i[gehl];
    end
  end

  // X1 ALLOCATION
  logic                             x1_update;
  logic                             x1_outcome;
  tagged_entry_t [TaggedTables-1:0] x1_entry;
  logic          [TaggedTables-1:0] x1_above;
  logic          [TaggedTables-1:0] x1_provider;
  logic          [TaggedTables-1:0] candidate;
  logic          [TaggedTables-1:0] candidate_first;
  logic          [TaggedTables-1:0] candidate_rest;
  logic          [TaggedTables-1:0] candidate_second;
  logic          [TaggedTables-1:0] chosen;
  logic          [TaggedTables-1:0] decrement;
  logic                             no_candidate;
  logic          [            15:0] lfsr_q;

  assign x1_update  = x1_valid_q && !x1_sweep_q;
  assign x1_outcome = x1_op_q.taken;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      x1_entry[table_index] = x1_tagged_row[table_index][
          x1_op_q.tagged_index[table_index][TaggedColumnWidth-1:0]*TaggedEntryWidth+:
          TaggedEntryWidth];
      x1_above[table_index] = ProviderWidth'(table_index + 1) > x1_op_q.provider;
      x1_provider[table_index] = ProviderWidth'(table_index + 1) == x1_op_q.provider;
      candidate[table_index] = x1_op_q.allocate && x1_above[table_index] &&
          (x1_entry[table_index].useful == '0);
    end
  end

  // Lowest and second lowest candidates
  assign candidate_first = candidate & (~candidate + TaggedTables'(1));
  assign candidate_rest = candidate & ~candidate_first;
  assign candidate_second = candidate_rest & (~candidate_rest + TaggedTables'(1));
  assign chosen = (lfsr_q[0] && (candidate_second != '0)) ? candidate_second : candidate_first;
  assign no_candidate = x1_op_q.allocate && (candidate == '0);
  assign decrement = no_candidate ? x1_above : '0;
  assign alloc_o = x1_update && (candidate != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrReset;
    end else if (x1_update && x1_op_q.allocate) begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  // X1 TAGGED ROWS
  tagged_entry_t [TaggedTables-1:0]                       x1_entry_next;
  tagged_entry_t [TaggedTables-1:0][TaggedRowEntries-1:0] x1_swept;
  logic          [TaggedTables-1:0][  TaggedRowWidth-1:0] x1_tagged_wdata;
  logic          [TaggedTables-1:0]                       x1_tagged_write;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      x1_entry_next[table_index] = x1_entry[table_index];
      if (x1_provider[table_index]) begin
        x1_entry_next[table_index].counter =
            counter_step(x1_entry[table_index].counter, x1_outcome);
        if (x1_op_q.provider_taken != x1_op_q.alternate_taken) begin
          x1_entry_next[table_index].useful =
              useful_step(x1_entry[table_index].useful, x1_op_q.provider_taken == x1_outcome);
        end
      end
      if (chosen[table_index]) begin
        x1_entry_next[table_index].counter = x1_outcome ? CounterWidth'(4) : CounterWidth'(3);
        x1_entry_next[table_index].useful  = '0;
        x1_entry_next[table_index].tag     = x1_op_q.tag[table_index];
      end
      if (decrement[table_index]) begin
        x1_entry_next[table_index].useful = useful_step(x1_entry[table_index].useful, 1'b0);
      end

      // The aging sweep halves every useful field of the row.
      x1_swept[table_index] = x1_tagged_row[table_index];
      for (int unsigned column = 0; column < TaggedRowEntries; column++) begin
        x1_swept[table_index][column].useful = {1'b0, x1_swept[table_index][column].useful[1]};
      end

      if (x1_sweep_q) begin
        x1_tagged_wdata[table_index] = x1_swept[table_index];
      end else begin
        x1_tagged_wdata[table_index] = x1_tagged_row[table_index];
        x1_tagged_wdata[table_index][
            x1_op_q.tagged_index[table_index][TaggedColumnWidth-1:0]*TaggedEntryWidth+:
            TaggedEntryWidth] = x1_entry_next[table_index];
      end

      x1_tagged_write[table_index] = x1_valid_q && (x1_sweep_q || x1_provider[table_index] ||
          chosen[table_index] || decrement[table_index]);
    end
  end

  // X1 BASE ROW
  base_entry_t                    base_entry;
  base_entry_t                    base_entry_next;
  logic        [BaseRowWidth-1:0] x1_base_wdata;

  assign base_entry = x1_base_row[x1_op_q.base_index[BaseColumnWidth-1:0]*2+:2];

  always_comb begin
    if (base_entry.prediction == x1_outcome) begin
      base_entry_next = '{prediction: x1_outcome, hysteresis: 1'b1};
    end else if (base_entry.hysteresis) begin
      base_entry_next = '{prediction: base_entry.prediction, hysteresis: 1'b0};
    end else begin
      base_entry_next = '{prediction: x1_outcome, hysteresis: 1'b0};
    end
    x1_base_wdata = x1_base_row;
    x1_base_wdata[x1_op_q.base_index[BaseColumnWidth-1:0]*2+:2] = base_entry_next;
  end

  // X1 SC ROWS
  logic [ScRowWidth-1:0]                 x1_bias_wdata;
  logic [GehlTables-1:0][ScRowWidth-1:0] x1_gehl_wdata;

  always_comb begin
    x1_bias_wdata = x1_bias_row;
    x1_bias_wdata[x1_op_q.bias_column*ScCounterWidth+:ScCounterWidth] =
        sc_step(x1_bias_row[x1_op_q.bias_column*ScCounterWidth+:ScCounterWidth], x1_outcome);
    for (int unsigned gehl = 0; gehl < GehlTables; gehl++) begin
      x1_gehl_wdata[gehl] = x1_gehl_row[gehl];
      x1_gehl_wdata[gehl][x1_op_q.gehl_index[gehl][ScColumnWidth-1:0]*ScCounterWidth+:
          ScCounterWidth] = sc_step(
        x1_gehl_row[gehl][
          x1_op_q.gehl_index[gehl][ScColumnWidth-1:0]*ScCounterWidth+:ScCounterWidth],
        x1_outcome
      );
    end
  end

  // X2 STAGE
  logic x1_base_write;
  logic x1_sc_write;

  assign x1_base_write = x1_update && (x1_op_q.provider == '0);
  assign x1_sc_write   = x1_update && x1_op_q.sc_update;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_base_write_q   <= 1'b0;
      x2_tagged_write_q <= '0;
      x2_bias_write_q   <= 1'b0;
      x2_gehl_write_q   <= '0;
    end else begin
      x2_base_write_q   <= x1_base_write;
      x2_tagged_write_q <= x1_tagged_write;
      x2_bias_write_q   <= x1_sc_write;
      x2_gehl_write_q   <= {GehlTables{x1_sc_write}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (x1_base_write) begin
      x2_base_row_q   <= x1_base_row_q;
      x2_base_wdata_q <= x1_base_wdata;
    end
    if (x1_sc_write) begin
      x2_bias_row_q   <= x1_bias_row_q;
      x2_bias_wdata_q <= x1_bias_wdata;
      x2_gehl_row_q   <= x1_gehl_row_q;
      x2_gehl_wdata_q <= x1_gehl_wdata;
    end
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      if (x1_tagged_write[table_index]) begin
        x2_tagged_row_q[table_index]   <= x1_tagged_row_q[table_index];
        x2_tagged_wdata_q[table_index] <= x1_tagged_wdata[table_index];
      end
    end
  end

  assign base_write_o       = x2_base_write_q;
  assign base_write_row_o   = x2_base_row_q;
  assign base_wdata_o       = x2_base_wdata_q;
  assign tagged_write_o     = x2_tagged_write_q;
  assign tagged_write_row_o = x2_tagged_row_q;
  assign tagged_wdata_o     = x2_tagged_wdata_q;
  assign bias_write_o       = x2_bias_write_q;
  assign bias_write_row_o   = x2_bias_row_q;
  assign bias_wdata_o       = x2_bias_wdata_q;
  assign gehl_write_o       = x2_gehl_write_q;
  assign gehl_write_row_o   = x2_gehl_row_q;
  assign gehl_wdata_o       = x2_gehl_wdata_q;

endmodule
