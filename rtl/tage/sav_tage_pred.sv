// Prediction pipeline: P0 indices and tags, P1 provider, SC and loop select, P2 result.
module sav_tage_pred
  import sav_tage_pkg::*;
#(
    parameter int unsigned IdCount = DefaultIdCount,
    parameter int unsigned TaggedEntries = DefaultTaggedEntries,
    localparam int unsigned IdWidth = $clog2(IdCount),
    localparam int unsigned IndexWidth = $clog2(TaggedEntries),
    localparam int unsigned TaggedRowIndexWidth = IndexWidth - TaggedColumnWidth
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // P0
    input  logic                                                          predict_i,
    input  logic         [          IdWidth-1:0]                          predict_id_i,
    input  tage_pc_t                                                      predict_pc_i,
    input  logic                                                          late_i,
    input  tage_pc_t                                                      late_pc_i,
    // verilator lint_off UNUSEDSIGNAL
    // Folds are right-aligned, and a build uses the bits of its own widths.
    input  folds_t                                                        folds_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [       PathLength-1:0]                          path_i,
    input  logic         [   PushCountWidth-1:0]                          count_i,
    output logic         [BaseRowIndexWidth-1:0]                          p0_base_row_o,
    output logic         [     TaggedTables-1:0][TaggedRowIndexWidth-1:0] p0_tagged_row_o,
    output logic         [  ScRowIndexWidth-1:0]                          p0_bias_row_o,
    output logic         [       GehlTables-1:0][    ScRowIndexWidth-1:0] p0_gehl_row_o,
    // P1
    input  logic         [     BaseRowWidth-1:0]                          base_row_i,
    input  logic         [     TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_row_i,
    input  logic         [       ScRowWidth-1:0]                          bias_row_i,
    input  logic         [       GehlTables-1:0][         ScRowWidth-1:0] gehl_row_i,
    input  logic         [      UseAltWidth-1:0]                          use_alt_i,
    input  logic         [       ThetaWidth-1:0]                          theta_i,
    output tage_pc_t                                                      p1_pc_o,
    input  loop_info_t                                                    p1_loop_i,
    // P2
    input  logic                                                          hold_i,
    input  logic                                                          accept_i,
    input  logic                                                          restore_i,
    output logic                                                          p2_valid_o,
    output logic         [          IdWidth-1:0]                          p2_id_o,
    output logic                                                          p2_taken_o,
    output logic                                                          p2_confident_o,
    output tage_record_t                                                  p2_record_o,
    output logic         [   PushCountWidth-1:0]                          p2_count_o,
    output loop_info_t                                                    p2_loop_o
);

  localparam int unsigned HalfwordWidth = PcWidth - 1;

  typedef logic [ScSumWidth-1:0] sc_sum_t;

  // 2c+1 of a counter c, sign-extended to the sum width
  function automatic sc_sum_t sc_term(logic [ScCounterWidth-1:0] counter);
    return {{(ScSumWidth - ScCounterWidth - 1) {counter[ScCounterWidth-1]}}, counter, 1'b1};
  endfunction

  // P0 CANDIDATES
  // The late PC is hashed beside the other one and the select picks among
  // finished row indices, so that it meets only XOR gates and selects before the
  // table macros. The P1 flops take the selected PC, indices and tags.
  localparam int unsigned Candidates = 2;
  localparam int unsigned Late = 1;

  // verilator lint_off UNUSEDSIGNAL
  // Indices and tags take the low PC bits only.
  logic     [   Candidates-1:0][HalfwordWidth-1:0] candidate_halfword_p0;
  logic     [HalfwordWidth-1:0]                    halfword_p0;
  // verilator lint_on UNUSEDSIGNAL
  tage_pc_t                                        pc_p0;

  assign candidate_halfword_p0[0]    = predict_pc_i[PcWidth-1:1];
  assign candidate_halfword_p0[Late] = late_pc_i[PcWidth-1:1];
  assign pc_p0                       = late_i ? late_pc_i : predict_pc_i;
  assign halfword_p0                 = pc_p0[PcWidth-1:1];

  // P0 INDICES AND TAGS
  logic [BaseIndexWidth-1:0] base_index_p0;
  logic [TaggedTables-1:0][MaxIndexWidth-1:0] tagged_index_p0;
  logic [TaggedTables-1:0][MaxTagWidth-1:0] tag_p0;
  logic [GehlTables-1:0][ScIndexWidth-1:0] gehl_index_p0;
  logic [TaggedTables-1:0][IndexWidth-1:0] path_fold_p0;
  logic [Candidates-1:0][ScRowIndexWidth-1:0] candidate_bias_row_p0;

  assign base_index_p0 = halfword_p0[BaseIndexWidth-1:0];

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      path_fold_p0[table_index] = '0;
      for (int unsigned bit_index = 0; bit_index < PathLength; bit_index++) begin
        if (bit_index < HistoryLength[table_index]) begin
          path_fold_p0[table_index][bit_index%IndexWidth] ^= path_i[bit_index];
        end
      end
    end
  end

  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_index
    localparam int unsigned Width = TagWidth[table_index];

    logic [IndexWidth-1:0]                 history_part_p0;
    logic [Candidates-1:0][IndexWidth-1:0] candidate_index_p0;
    logic [     Width-1:0]                 table_tag_p0;

    assign history_part_p0 = folds_i.index[table_index][IndexWidth-1:0] ^ path_fold_p0[table_index];

    for (genvar candidate = 0; candidate < Candidates; candidate++) begin : g_candidate
      assign candidate_index_p0[candidate] =
          candidate_halfword_p0[candidate][IndexWidth-1:0] ^
          candidate_halfword_p0[candidate][2*IndexWidth-1:IndexWidth] ^ history_part_p0;
    end

    assign table_tag_p0 = halfword_p0[Width-1:0] ^ folds_i.tag_long[table_index][Width-1:0] ^
        {folds_i.tag_short[table_index][Width-2:0], 1'b0};
    assign tag_p0[table_index] = MaxTagWidth'(table_tag_p0);
    assign tagged_index_p0[table_index] = MaxIndexWidth'(late_i ?
        candidate_index_p0[Late] : candidate_index_p0[0]);
    assign p0_tagged_row_o[table_index] = late_i ?
        candidate_index_p0[Late][IndexWidth-1:TaggedColumnWidth] :
        candidate_index_p0[0][IndexWidth-1:TaggedColumnWidth];
  end

  for (genvar gehl = 0; gehl < GehlTables; gehl++) begin : g_gehl_index
    logic [Candidates-1:0][ScIndexWidth-1:0] candidate_index_p0;

    for (genvar candidate = 0; candidate < Candidates; candidate++) begin : g_candidate
      assign candidate_index_p0[candidate] =
          candidate_halfword_p0[candidate][ScIndexWidth-1:0] ^ folds_i.gehl[gehl];
    end

    assign gehl_index_p0[gehl] = late_i ? candidate_index_p0[Late] : candidate_index_p0[0];
    assign p0_gehl_row_o[gehl] = late_i ?
        candidate_index_p0[Late][ScIndexWidth-1:ScColumnWidth] :
        candidate_index_p0[0][ScIndexWidth-1:ScColumnWidth];
  end

  for (genvar candidate = 0; candidate < Candidates; candidate++) begin : g_bias_row
    assign candidate_bias_row_p0[candidate] =
        candidate_halfword_p0[candidate][ScRowIndexWidth:1] ^
        candidate_halfword_p0[candidate][2*ScRowIndexWidth:ScRowIndexWidth+1];
  end

  assign p0_base_row_o = base_index_p0[BaseIndexWidth-1:BaseColumnWidth];
  assign p0_bias_row_o = late_i ? candidate_bias_row_p0[Late] : candidate_bias_row_p0[0];

  // P1 STAGE
  logic                                             p1_valid_q;
  logic     [       IdWidth-1:0]                    p1_id_q;
  tage_pc_t                                         p1_pc_q;
  logic     [PushCountWidth-1:0]                    p1_count_q;
  logic     [BaseIndexWidth-1:0]                    p1_base_index_q;
  logic     [  TaggedTables-1:0][MaxIndexWidth-1:0] p1_tagged_index_q;
  logic     [  TaggedTables-1:0][  MaxTagWidth-1:0] p1_tag_q;
  logic     [    GehlTables-1:0][ ScIndexWidth-1:0] p1_gehl_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= predict_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (predict_i) begin
      p1_id_q           <= predict_id_i;
      p1_pc_q           <= pc_p0;
      p1_count_q        <= count_i;
      p1_base_index_q   <= base_index_p0;
      p1_tagged_index_q <= tagged_index_p0;
      p1_tag_q          <= tag_p0;
      p1_gehl_index_q   <= gehl_index_p0;
    end
  end

  assign p1_pc_o = p1_pc_q;

  // P1 TAG COMPARE
  base_entry_t                      base_entry_p1;
  tagged_entry_t [TaggedTables-1:0] tagged_entry_p1;
  logic          [TaggedTables-1:0] hit_p1;
  logic          [TaggedTables-1:0] provider_hit_p1;
  logic          [TaggedTables-1:0] alternate_hit_p1;

  assign base_entry_p1 = base_row_i[p1_base_index_q[BaseColumnWidth-1:0]*2+:2];

  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_compare
    assign tagged_entry_p1[table_index] = tagged_row_i[table_index][
        p1_tagged_index_q[table_index][TaggedColumnWidth-1:0]*TaggedEntryWidth+:TaggedEntryWidth];
    assign hit_p1[table_index] = tagged_entry_p1[table_index].tag == p1_tag_q[table_index];
  end

  // PROVIDER AND ALTERNATE
  logic                     seen_one_p1;
  logic                     seen_two_p1;
  logic                     provider_any_p1;
  logic                     alternate_any_p1;
  logic [ProviderWidth-1:0] provider_p1;
  logic [ProviderWidth-1:0] alternate_p1;
  logic [ CounterWidth-1:0] provider_counter_p1;
  logic [  UsefulWidth-1:0] provider_useful_p1;
  logic [ CounterWidth-1:0] alternate_counter_p1;

  always_comb begin
    seen_one_p1 = 1'b0;
    seen_two_p1 = 1'b0;
    for (int table_index = TaggedTables - 1; table_index >= 0; table_index--) begin
      provider_hit_p1[table_index]  = hit_p1[table_index] && !seen_one_p1;
      alternate_hit_p1[table_index] = hit_p1[table_index] && seen_one_p1 && !seen_two_p1;
      seen_two_p1                   = seen_two_p1 || (seen_one_p1 && hit_p1[table_index]);
      seen_one_p1                   = seen_one_p1 || hit_p1[table_index];
    end
  end

  always_comb begin
    provider_p1          = '0;
    alternate_p1         = '0;
    provider_counter_p1  = '0;
    provider_useful_p1   = '0;
    alternate_counter_p1 = '0;
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      if (provider_hit_p1[table_index]) begin
        provider_p1         = provider_p1 | ProviderWidth'(table_index + 1);
        provider_counter_p1 = provider_counter_p1 | tagged_entry_p1[table_index].counter;
        provider_useful_p1  = provider_useful_p1 | tagged_entry_p1[table_index].useful;
      end
      if (alternate_hit_p1[table_index]) begin
        alternate_p1         = alternate_p1 | ProviderWidth'(table_index + 1);
        alternate_counter_p1 = alternate_counter_p1 | tagged_entry_p1[table_index].counter;
      end
    end
  end

  // TAGE DIRECTION
  logic provider_taken_p1;
  logic alternate_taken_p1;
  logic provider_new_p1;
  logic tage_taken_p1;
  logic tage_confident_p1;

  assign provider_any_p1 = |provider_hit_p1;
  assign alternate_any_p1 = |alternate_hit_p1;
  assign provider_taken_p1 = provider_any_p1 ? provider_counter_p1[CounterWidth-1] : base_entry_p1.prediction;
  assign alternate_taken_p1 = alternate_any_p1 ? alternate_counter_p1[CounterWidth-1] :
      base_entry_p1.prediction;
  assign provider_new_p1 = provider_any_p1 && (provider_useful_p1 == '0) &&
      ((provider_counter_p1 == CounterWidth'(3)) || (provider_counter_p1 == CounterWidth'(4)));
  assign tage_taken_p1 = (provider_new_p1 && !use_alt_i[UseAltWidth-1]) ? alternate_taken_p1 :
      provider_taken_p1;
  assign tage_confident_p1 = provider_any_p1 && ((provider_counter_p1 == '0) || (provider_counter_p1 == '1));

  // SC SUMS
  // One sum per TAGE direction and confidence, formed beside the tag compare
  // so that the TAGE direction only selects among them.
  localparam int unsigned Classes = 4;

  sc_sum_t                                   gehl_total_p1;
  sc_sum_t [Classes-1:0]                     class_sum_p1;
  sc_sum_t [Classes-1:0]                     class_magnitude_p1;
  logic    [Classes-1:0]                     class_sc_taken_p1;
  logic    [Classes-1:0]                     class_override_p1;
  logic    [Classes-1:0][ScCounterWidth-1:0] bias_counter_p1;

  always_comb begin
    gehl_total_p1 = '0;
    for (int unsigned gehl = 0; gehl < GehlTables; gehl++) begin
      gehl_total_p1 += sc_term(gehl_row_i[gehl][p1_gehl_index_q[gehl][ScColumnWidth-1:0]*
                                                ScCounterWidth+:ScCounterWidth]);
    end
  end

  always_comb begin
    for (int unsigned class_index = 0; class_index < Classes; class_index++) begin
      // class_index is {TAGE taken, TAGE confident}
      bias_counter_p1[class_index] = bias_row_i[{p1_pc_q[1], 2'(class_index)}*ScCounterWidth+:
          ScCounterWidth];
      class_sum_p1[class_index] = gehl_total_p1 + sc_term(bias_counter_p1[class_index]);
      class_sc_taken_p1[class_index] = !class_sum_p1[class_index][ScSumWidth-1];
      class_magnitude_p1[class_index] = class_sc_taken_p1[class_index] ? class_sum_p1[class_index] :
          -class_sum_p1[class_index];
      class_override_p1[class_index] = (class_sc_taken_p1[class_index] != class_index[1]) &&
          (class_magnitude_p1[class_index] >= (class_index[0] ? ScSumWidth'({theta_i, 1'b0}) :
                                                              ScSumWidth'(theta_i)));
    end
  end

  // FINAL DIRECTION
  logic [1:0] class_select_p1;
  logic       sc_override_p1;
  logic       tage_sc_taken_p1;
  logic       final_taken_p1;
  logic       final_confident_p1;

  assign class_select_p1 = {tage_taken_p1, tage_confident_p1};
  assign sc_override_p1 = class_override_p1[class_select_p1];
  assign tage_sc_taken_p1 = tage_taken_p1 ^ sc_override_p1;
  assign final_taken_p1 = p1_loop_i.used ? p1_loop_i.taken : tage_sc_taken_p1;
  assign final_confident_p1 = p1_loop_i.used || (tage_confident_p1 && !sc_override_p1);

  // P1 RECORD
  tage_record_t record_p1;

  always_comb begin
    record_p1.base_index       = p1_base_index_q;
    record_p1.tagged_index     = p1_tagged_index_q;
    record_p1.tag              = p1_tag_q;
    record_p1.gehl_index       = p1_gehl_index_q;
    record_p1.provider         = provider_p1;
    record_p1.alternate        = alternate_p1;
    record_p1.provider_counter = provider_counter_p1;
    record_p1.provider_useful  = provider_useful_p1;
    record_p1.base_entry       = base_entry_p1;
    record_p1.provider_taken   = provider_taken_p1;
    record_p1.alternate_taken  = alternate_taken_p1;
    record_p1.provider_new     = provider_new_p1;
    record_p1.tage_taken       = tage_taken_p1;
    record_p1.tage_confident   = tage_confident_p1;
    record_p1.sc_sum           = class_sum_p1[class_select_p1];
    record_p1.sc_taken         = class_sc_taken_p1[class_select_p1];
    record_p1.tage_sc_taken    = tage_sc_taken_p1;
  end

  // P2 STAGE
  // P2 takes P1 unless it keeps a held prediction. A held P2 drops P1, which
  // is never held.
  logic                              p2_valid_q;
  logic         [       IdWidth-1:0] p2_id_q;
  logic                              p2_taken_q;
  logic                              p2_confident_q;
  tage_record_t                      p2_record_q;
  logic         [PushCountWidth-1:0] p2_count_q;
  loop_info_t                        p2_loop_q;
  logic                              advance_p2;
  logic                              load_p2;

  assign advance_p2 = !p2_valid_q || !hold_i || accept_i;
  assign load_p2 = advance_p2 && p1_valid_q && !restore_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else if (restore_i) begin
      p2_valid_q <= 1'b0;
    end else if (advance_p2) begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_p2) begin
      p2_id_q        <= p1_id_q;
      p2_taken_q     <= final_taken_p1;
      p2_confident_q <= final_confident_p1;
      p2_record_q    <= record_p1;
      p2_count_q     <= p1_count_q;
      p2_loop_q      <= p1_loop_i;
    end
  end

  assign p2_valid_o     = p2_valid_q;
  assign p2_id_o        = p2_id_q;
  assign p2_taken_o     = p2_taken_q;
  assign p2_confident_o = p2_confident_q;
  assign p2_record_o    = p2_record_q;
  assign p2_count_o     = p2_count_q;
  assign p2_loop_o      = p2_loop_q;

endmodule
