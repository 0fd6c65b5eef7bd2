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
    input  logic                                                          predict_p0_i,
    // record write at accept
    input  logic                                                          accept_p2_i,
    input  logic         [          IdWidth-1:0]                          accept_id_p2_i,
    input  tage_record_t                                                  accept_record_p2_i,
    // training update in U0, already checked
    input  logic                                                          update_u0_i,
    input  logic         [          IdWidth-1:0]                          update_id_u0_i,
    input  logic                                                          update_taken_u0_i,
    // counters read in P1
    output logic         [      UseAltWidth-1:0]                          use_alt_o,
    output logic         [       ThetaWidth-1:0]                          theta_o,
    // X0 reads
    output logic                                                          base_read_x0_o,
    output logic                                                          tagged_read_x0_o,
    output logic                                                          sc_read_x0_o,
    output logic         [BaseRowIndexWidth-1:0]                          base_row_x0_o,
    output logic         [     TaggedTables-1:0][TaggedRowIndexWidth-1:0] tagged_row_x0_o,
    output logic         [  ScRowIndexWidth-1:0]                          bias_row_x0_o,
    output logic         [       GehlTables-1:0][    ScRowIndexWidth-1:0] gehl_row_x0_o,
    // X1 rows
    input  logic         [     BaseRowWidth-1:0]                          base_data_x1_i,
    input  logic         [     TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_data_x1_i,
    input  logic         [       ScRowWidth-1:0]                          bias_data_x1_i,
    input  logic         [       GehlTables-1:0][         ScRowWidth-1:0] gehl_data_x1_i,
    // X2 writes
    output logic                                                          base_write_x2_o,
    output logic         [BaseRowIndexWidth-1:0]                          base_row_x2_o,
    output logic         [     BaseRowWidth-1:0]                          base_wdata_x2_o,
    output logic         [     TaggedTables-1:0]                          tagged_write_x2_o,
    output logic         [     TaggedTables-1:0][TaggedRowIndexWidth-1:0] tagged_row_x2_o,
    output logic         [     TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_wdata_x2_o,
    output logic                                                          bias_write_x2_o,
    output logic         [  ScRowIndexWidth-1:0]                          bias_row_x2_o,
    output logic         [       ScRowWidth-1:0]                          bias_wdata_x2_o,
    output logic         [       GehlTables-1:0]                          gehl_write_x2_o,
    output logic         [       GehlTables-1:0][    ScRowIndexWidth-1:0] gehl_row_x2_o,
    output logic         [       GehlTables-1:0][         ScRowWidth-1:0] gehl_wdata_x2_o,
    // events
    output logic                                                          alloc_x1_o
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
  localparam logic [QueueCountWidth-1:0] QueueFull = QueueCountWidth'(UpdateQueueDepth);

  typedef logic [QueuePointerWidth-1:0] queue_pointer_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [TaggedRowIndexWidth-1:0] tagged_row_t;
  typedef base_entry_t [BaseRowEntries-1:0] base_row_t;
  typedef tagged_entry_t [TaggedRowEntries-1:0] tagged_row_data_t;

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
  logic [RecordWidth-1:0] record_data_u1;

  sav_ram_1r1w #(
      .Depth(IdCount),
      .Width(RecordWidth)
  ) u_record_ram (
      .clk_i       (clk_i),
      .read_i      (update_u0_i),
      .read_addr_i (update_id_u0_i),
      .rdata_o     (record_data_u1),
      .write_i     (accept_p2_i),
      .write_addr_i(accept_id_p2_i),
      .wdata_i     (accept_record_p2_i)
  );

  // U1 STAGE
  logic         valid_u1_q;
  logic         taken_u1_q;
  // verilator lint_off UNUSEDSIGNAL
  // The alternate and the final TAGE-SC direction are kept for the record's
  // readers, and training needs neither.
  tage_record_t record_u1;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_u1_q <= 1'b0;
    end else begin
      valid_u1_q <= update_u0_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_u0_i) begin
      taken_u1_q <= update_taken_u0_i;
    end
  end

  assign record_u1 = tage_record_t'(record_data_u1);

  // SKIP RULE
  logic [    UseAltWidth-1:0] use_alt_q;
  logic [     ThetaWidth-1:0] theta_q;
  logic [ThetaCountWidth-1:0] theta_count_q;
  logic                       outcome_u1;
  logic [     ScSumWidth-1:0] sc_magnitude_u1;
  logic                       sc_low_u1;
  logic                       allocate_u1;
  logic                       provider_trains_u1;
  logic                       base_trains_u1;
  logic                       sc_update_u1;
  logic                       train_u1;

  assign outcome_u1 = taken_u1_q;
  assign sc_magnitude_u1 = record_u1.sc_sum[ScSumWidth-1] ? -record_u1.sc_sum : record_u1.sc_sum;
  assign sc_low_u1 = sc_magnitude_u1 < ScSumWidth'(theta_q);
  assign allocate_u1 = (record_u1.provider_taken != outcome_u1) && (record_u1.provider < LastTable);
  assign provider_trains_u1 = (record_u1.provider != '0) &&
      ((record_u1.provider_counter != {CounterWidth{outcome_u1}}) ||
       ((record_u1.provider_taken != record_u1.alternate_taken) &&
        (record_u1.provider_useful != {UsefulWidth{record_u1.provider_taken == outcome_u1}})));
  assign base_trains_u1 = (record_u1.provider == '0) && (record_u1.base_entry != base_entry_t
'{prediction: outcome_u1, hysteresis: 1'b1}
      );
  assign sc_update_u1 = (record_u1.sc_taken != outcome_u1) || sc_low_u1;
  assign train_u1 = valid_u1_q &&
      (allocate_u1 || provider_trains_u1 || base_trains_u1 || sc_update_u1);

  // USE-ALT COUNTER AND THETA

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_alt_q <= '0;
    end else if (valid_u1_q && record_u1.provider_new &&
                 (record_u1.provider_taken != record_u1.alternate_taken)) begin
      if (record_u1.alternate_taken == outcome_u1) begin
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
    end else if (valid_u1_q) begin
      if (record_u1.sc_taken != outcome_u1) begin
        if (theta_count_q == ThetaCountMax) begin
          theta_count_q <= '0;
          if (theta_q != ThetaWidth'(ThetaMax)) begin
            theta_q <= theta_q + ThetaWidth'(1);
          end
        end else begin
          theta_count_q <= theta_count_q + ThetaCountWidth'(1);
        end
      end else if (sc_low_u1) begin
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
  // Every update that trains enters at the end of U1. A cycle that starts with
  // the queue full is stolen and reads the head, so an update entering then
  // takes the head's slot and the queue never overflows.
  update_op_t     [UpdateQueueDepth-1:0] queue_q;
  queue_pointer_t                        queue_head_q;
  queue_pointer_t                        queue_tail_q;
  queue_count_t                          queue_count_q;
  queue_count_t                          queue_count_next;
  logic                                  queue_full;
  logic                                  queue_valid;
  logic                                  enqueue_u1;
  logic                                  dequeue_x0;
  update_op_t                            op_u1;
  update_op_t                            op_x0;

  always_comb begin
    op_u1.base_index = record_u1.base_index;
    op_u1.tagged_index = record_u1.tagged_index;
    op_u1.tag = record_u1.tag;
    op_u1.gehl_index = record_u1.gehl_index;
    op_u1.provider = record_u1.provider;
    op_u1.provider_taken = record_u1.provider_taken;
    op_u1.alternate_taken = record_u1.alternate_taken;
    op_u1.bias_column = {record_u1.base_index[0], record_u1.tage_taken, record_u1.tage_confident};
    op_u1.taken = outcome_u1;
    op_u1.allocate = allocate_u1;
    op_u1.sc_update = sc_update_u1;
  end

  assign queue_full = queue_count_q == QueueFull;
  assign queue_valid = queue_count_q != '0;
  assign enqueue_u1 = train_u1;
  assign op_x0 = queue_q[queue_head_q];
  assign queue_count_next = queue_count_q + queue_count_t'(enqueue_u1) - queue_count_t'(dequeue_x0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (dequeue_x0) begin
        queue_head_q <= queue_head_q + queue_pointer_t'(1);
      end
      if (enqueue_u1) begin
        queue_tail_q <= queue_tail_q + queue_pointer_t'(1);
      end
      if (enqueue_u1 != dequeue_x0) begin
        queue_count_q <= queue_count_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue_u1) begin
      queue_q[queue_tail_q] <= op_u1;
    end
  end

  // AGING COUNT AND SWEEP
  // The wrap is known a count ahead, so the late update check only gates it.
  localparam logic [AgingPeriodLog2-1:0] AgingLast = '1;

  logic        [AgingPeriodLog2-1:0] aging_count_q;
  logic                              aging_last_q;
  logic                              sweep_active_q;
  tagged_row_t                       sweep_row_q;
  logic                              sweep_start_u0;
  logic                              sweep_issue_x0;

  assign sweep_start_u0 = update_u0_i && aging_last_q && !sweep_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aging_count_q <= '0;
      aging_last_q  <= 1'b0;
    end else if (update_u0_i) begin
      aging_count_q <= aging_count_q + AgingPeriodLog2'(1);
      aging_last_q  <= aging_count_q == AgingLast - AgingPeriodLog2'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
      sweep_row_q    <= '0;
    end else if (sweep_start_u0) begin
      sweep_active_q <= 1'b1;
      sweep_row_q    <= '0;
    end else if (sweep_issue_x0) begin
      sweep_row_q <= sweep_row_q + tagged_row_t'(1);
      if (sweep_row_q == tagged_row_t'(TaggedRows - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // SWEEP TURN
  // The sweep and the queue take turns while both wait, so that steady training
  // cannot starve the aging of the useful bits. A full queue goes first.
  logic sweep_turn_q;
  logic sweep_select_x0;

  assign sweep_select_x0 = sweep_active_q && !queue_full && (!queue_valid || sweep_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_turn_q <= 1'b0;
    end else if (sweep_issue_x0) begin
      sweep_turn_q <= 1'b0;
    end else if (dequeue_x0 && sweep_active_q) begin
      sweep_turn_q <= 1'b1;
    end
  end

  // X0 ISSUE AND STEAL
  // Ready is low in a cycle that starts with the queue full, and in the cycle
  // after an operation has waited StealWait cycles, so every stolen cycle reads.
  logic                 request_x0;
  logic                 issue_x0;
  logic                 steal_wait_x0;
  logic                 steal_full_x0;
  logic                 steal_x0;
  logic [WaitWidth-1:0] wait_q;
  logic                 ready_q;

  assign request_x0 = queue_valid || sweep_active_q;
  assign issue_x0 = request_x0 && !predict_p0_i;
  assign sweep_issue_x0 = issue_x0 && sweep_select_x0;
  assign dequeue_x0 = issue_x0 && !sweep_select_x0;
  assign steal_wait_x0 = request_x0 && !issue_x0 && (wait_q == WaitWidth'(StealWait - 1));
  assign steal_full_x0 = queue_count_next == QueueFull;
  assign steal_x0 = steal_wait_x0 || steal_full_x0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      if (issue_x0 || !request_x0) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + WaitWidth'(1);
      end
      ready_q <= (init_done_i || init_last_i) && !steal_x0;
    end
  end

  assign predict_ready_o = ready_q;

  // X0 ROWS
  tagged_row_t [TaggedTables-1:0] tagged_row_x0;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      tagged_row_x0[table_index] = sweep_select_x0 ? sweep_row_q :
          op_x0.tagged_index[table_index][IndexWidth-1:TaggedColumnWidth];
    end
  end

  assign base_read_x0_o = dequeue_x0;
  assign tagged_read_x0_o = issue_x0;
  assign sc_read_x0_o = dequeue_x0;
  assign base_row_x0_o = op_x0.base_index[BaseIndexWidth-1:BaseColumnWidth];
  assign tagged_row_x0_o = tagged_row_x0;
  assign bias_row_x0_o = op_x0.base_index[ScRowIndexWidth:1] ^
      op_x0.base_index[2*ScRowIndexWidth:ScRowIndexWidth+1];

  for (genvar gehl = 0; gehl < GehlTables; gehl++) begin : g_gehl_row_x0
    assign gehl_row_x0_o[gehl] = op_x0.gehl_index[gehl][ScIndexWidth-1:ScColumnWidth];
  end

  // X1 STAGE
  logic                                                     valid_x1_q;
  logic                                                     sweep_x1_q;
  update_op_t                                               op_x1_q;
  tagged_row_t [     TaggedTables-1:0]                      tagged_row_x1_q;
  logic        [BaseRowIndexWidth-1:0]                      base_row_x1_q;
  logic        [  ScRowIndexWidth-1:0]                      bias_row_x1_q;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] gehl_row_x1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_x1_q <= 1'b0;
      sweep_x1_q <= 1'b0;
    end else begin
      valid_x1_q <= issue_x0;
      sweep_x1_q <= sweep_issue_x0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_x0) begin
      op_x1_q         <= op_x0;
      tagged_row_x1_q <= tagged_row_x0;
      base_row_x1_q   <= base_row_x0_o;
      bias_row_x1_q   <= bias_row_x0_o;
      gehl_row_x1_q   <= gehl_row_x0_o;
    end
  end

  // X1 FORWARDING
  // The operation ahead writes in this cycle, after this one read the macro.
  logic                                                          base_write_x2_q;
  logic             [BaseRowIndexWidth-1:0]                      base_row_x2_q;
  logic             [     BaseRowWidth-1:0]                      base_wdata_x2_q;
  logic             [     TaggedTables-1:0]                      tagged_write_x2_q;
  tagged_row_t      [     TaggedTables-1:0]                      tagged_row_x2_q;
  logic             [     TaggedTables-1:0][ TaggedRowWidth-1:0] tagged_wdata_x2_q;
  logic                                                          bias_write_x2_q;
  logic             [  ScRowIndexWidth-1:0]                      bias_row_x2_q;
  logic             [       ScRowWidth-1:0]                      bias_wdata_x2_q;
  logic             [       GehlTables-1:0]                      gehl_write_x2_q;
  logic             [       GehlTables-1:0][ScRowIndexWidth-1:0] gehl_row_x2_q;
  logic             [       GehlTables-1:0][     ScRowWidth-1:0] gehl_wdata_x2_q;

  base_row_t                                                     base_data_x1;
  tagged_row_data_t [     TaggedTables-1:0]                      tagged_data_x1;
  logic             [       ScRowWidth-1:0]                      bias_data_x1;
  logic             [       GehlTables-1:0][     ScRowWidth-1:0] gehl_data_x1;

  assign base_data_x1 = (base_write_x2_q && (base_row_x2_q == base_row_x1_q)) ?
      base_wdata_x2_q : base_data_x1_i;
  assign bias_data_x1 = (bias_write_x2_q && (bias_row_x2_q == bias_row_x1_q)) ?
      bias_wdata_x2_q : bias_data_x1_i;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      tagged_data_x1[table_index] = (tagged_write_x2_q[table_index] &&
          (tagged_row_x2_q[table_index] == tagged_row_x1_q[table_index])) ?
          tagged_wdata_x2_q[table_index] : tagged_data_x1_i[table_index];
    end
    for (int unsigned gehl = 0; gehl < GehlTables; gehl++) begin
      gehl_data_x1[gehl] = (gehl_write_x2_q[gehl] && (gehl_row_x2_q[gehl] == gehl_row_x1_q[gehl])) ?
          gehl_wdata_x2_q[gehl] : gehl_data_x1_i[gehl];
    end
  end

  // X1 ALLOCATION
  logic                             update_x1;
  logic                             outcome_x1;
  tagged_entry_t [TaggedTables-1:0] entry_x1;
  logic          [TaggedTables-1:0] above_x1;
  logic          [TaggedTables-1:0] provider_x1;
  logic          [TaggedTables-1:0] candidate_x1;
  logic          [TaggedTables-1:0] candidate_first_x1;
  logic          [TaggedTables-1:0] candidate_rest_x1;
  logic          [TaggedTables-1:0] candidate_second_x1;
  logic          [TaggedTables-1:0] chosen_x1;
  logic          [TaggedTables-1:0] decrement_x1;
  logic                             no_candidate_x1;
  logic          [   LfsrWidth-1:0] lfsr_q;

  assign update_x1  = valid_x1_q && !sweep_x1_q;
  assign outcome_x1 = op_x1_q.taken;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      entry_x1[table_index] = tagged_data_x1[table_index][
          op_x1_q.tagged_index[table_index][TaggedColumnWidth-1:0]];
      above_x1[table_index] = ProviderWidth'(table_index + 1) > op_x1_q.provider;
      provider_x1[table_index] = ProviderWidth'(table_index + 1) == op_x1_q.provider;
      candidate_x1[table_index] = op_x1_q.allocate && above_x1[table_index] &&
          (entry_x1[table_index].useful == '0);
    end
  end

  // Lowest and second lowest candidates
  assign candidate_first_x1 = candidate_x1 & (~candidate_x1 + TaggedTables'(1));
  assign candidate_rest_x1 = candidate_x1 & ~candidate_first_x1;
  assign candidate_second_x1 = candidate_rest_x1 & (~candidate_rest_x1 + TaggedTables'(1));
  assign chosen_x1 = (lfsr_q[0] && (candidate_second_x1 != '0)) ? candidate_second_x1 :
      candidate_first_x1;
  assign no_candidate_x1 = op_x1_q.allocate && (candidate_x1 == '0);
  assign decrement_x1 = no_candidate_x1 ? above_x1 : '0;
  assign alloc_x1_o = update_x1 && (candidate_x1 != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrReset;
    end else if (update_x1 && op_x1_q.allocate) begin
      lfsr_q <= {lfsr_q[LfsrWidth-2:0], ^(lfsr_q & LfsrTaps)};
    end
  end

  // X1 TAGGED ROWS
  tagged_entry_t    [TaggedTables-1:0] entry_next_x1;
  tagged_row_data_t [TaggedTables-1:0] swept_x1;
  tagged_row_data_t [TaggedTables-1:0] tagged_wdata_x1;
  logic             [TaggedTables-1:0] tagged_write_x1;

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      entry_next_x1[table_index] = entry_x1[table_index];
      if (provider_x1[table_index]) begin
        entry_next_x1[table_index].counter =
            counter_step(entry_x1[table_index].counter, outcome_x1);
        if (op_x1_q.provider_taken != op_x1_q.alternate_taken) begin
          entry_next_x1[table_index].useful =
              useful_step(entry_x1[table_index].useful, op_x1_q.provider_taken == outcome_x1);
        end
      end
      if (chosen_x1[table_index]) begin
        entry_next_x1[table_index].counter = outcome_x1 ? CounterWidth'(4) : CounterWidth'(3);
        entry_next_x1[table_index].useful  = '0;
        entry_next_x1[table_index].tag     = op_x1_q.tag[table_index];
      end
      if (decrement_x1[table_index]) begin
        entry_next_x1[table_index].useful = useful_step(entry_x1[table_index].useful, 1'b0);
      end

      // The aging sweep halves every useful field of the row.
      swept_x1[table_index] = tagged_data_x1[table_index];
      for (int unsigned column = 0; column < TaggedRowEntries; column++) begin
        swept_x1[table_index][column].useful = {1'b0, swept_x1[table_index][column].useful[1]};
      end

      if (sweep_x1_q) begin
        tagged_wdata_x1[table_index] = swept_x1[table_index];
      end else begin
        tagged_wdata_x1[table_index] = tagged_data_x1[table_index];
        tagged_wdata_x1[table_index][op_x1_q.tagged_index[table_index][TaggedColumnWidth-1:0]] =
            entry_next_x1[table_index];
      end

      tagged_write_x1[table_index] = valid_x1_q && (sweep_x1_q || provider_x1[table_index] ||
          chosen_x1[table_index] || decrement_x1[table_index]);
    end
  end

  // X1 BASE ROW
  base_entry_t base_entry_x1;
  base_entry_t base_entry_next_x1;
  base_row_t   base_wdata_x1;

  assign base_entry_x1 = base_data_x1[op_x1_q.base_index[BaseColumnWidth-1:0]];

  always_comb begin
    if (base_entry_x1.prediction == outcome_x1) begin
      base_entry_next_x1 = '{prediction: outcome_x1, hysteresis: 1'b1};
    end else if (base_entry_x1.hysteresis) begin
      base_entry_next_x1 = '{prediction: base_entry_x1.prediction, hysteresis: 1'b0};
    end else begin
      base_entry_next_x1 = '{prediction: outcome_x1, hysteresis: 1'b0};
    end
    base_wdata_x1 = base_data_x1;
    base_wdata_x1[op_x1_q.base_index[BaseColumnWidth-1:0]] = base_entry_next_x1;
  end

  // X1 SC ROWS
  logic [ScRowWidth-1:0]                 bias_wdata_x1;
  logic [GehlTables-1:0][ScRowWidth-1:0] gehl_wdata_x1;

  always_comb begin
    bias_wdata_x1 = bias_data_x1;
    bias_wdata_x1[op_x1_q.bias_column*ScCounterWidth+:ScCounterWidth] =
        sc_step(bias_data_x1[op_x1_q.bias_column*ScCounterWidth+:ScCounterWidth], outcome_x1);
    for (int unsigned gehl = 0; gehl < GehlTables; gehl++) begin
      gehl_wdata_x1[gehl] = gehl_data_x1[gehl];
      gehl_wdata_x1[gehl][op_x1_q.gehl_index[gehl][ScColumnWidth-1:0]*ScCounterWidth+:
          ScCounterWidth] = sc_step(
        gehl_data_x1[gehl][
          op_x1_q.gehl_index[gehl][ScColumnWidth-1:0]*ScCounterWidth+:ScCounterWidth],
        outcome_x1
      );
    end
  end

  // X2 STAGE
  logic base_write_x1;
  logic sc_write_x1;

  assign base_write_x1 = update_x1 && (op_x1_q.provider == '0);
  assign sc_write_x1   = update_x1 && op_x1_q.sc_update;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_write_x2_q   <= 1'b0;
      tagged_write_x2_q <= '0;
      bias_write_x2_q   <= 1'b0;
      gehl_write_x2_q   <= '0;
    end else begin
      base_write_x2_q   <= base_write_x1;
      tagged_write_x2_q <= tagged_write_x1;
      bias_write_x2_q   <= sc_write_x1;
      gehl_write_x2_q   <= {GehlTables{sc_write_x1}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (base_write_x1) begin
      base_row_x2_q   <= base_row_x1_q;
      base_wdata_x2_q <= base_wdata_x1;
    end
    if (sc_write_x1) begin
      bias_row_x2_q   <= bias_row_x1_q;
      bias_wdata_x2_q <= bias_wdata_x1;
      gehl_row_x2_q   <= gehl_row_x1_q;
      gehl_wdata_x2_q <= gehl_wdata_x1;
    end
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      if (tagged_write_x1[table_index]) begin
        tagged_row_x2_q[table_index]   <= tagged_row_x1_q[table_index];
        tagged_wdata_x2_q[table_index] <= tagged_wdata_x1[table_index];
      end
    end
  end

  assign base_write_x2_o   = base_write_x2_q;
  assign base_row_x2_o     = base_row_x2_q;
  assign base_wdata_x2_o   = base_wdata_x2_q;
  assign tagged_write_x2_o = tagged_write_x2_q;
  assign tagged_row_x2_o   = tagged_row_x2_q;
  assign tagged_wdata_x2_o = tagged_wdata_x2_q;
  assign bias_write_x2_o   = bias_write_x2_q;
  assign bias_row_x2_o     = bias_row_x2_q;
  assign bias_wdata_x2_o   = bias_wdata_x2_q;
  assign gehl_write_x2_o   = gehl_write_x2_q;
  assign gehl_row_x2_o     = gehl_row_x2_q;
  assign gehl_wdata_x2_o   = gehl_wdata_x2_q;

endmodule
