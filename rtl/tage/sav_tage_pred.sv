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

  // P0 INDICES AND TAGS
  // verilator lint_off UNUSEDSIGNAL
  // Indices and tags take the low PC bits only.
  logic [HalfwordWidth-1:0] halfword;
  // verilator lint_on UNUSEDSIGNAL
  logic [BaseIndexWidth-1:0] p0_base_index;
  logic [TaggedTables-1:0][MaxIndexWidth-1:0] p0_tagged_index;
  logic [TaggedTables-1:0][MaxTagWidth-1:0] p0_tag;
  logic [GehlTables-1:0][ScIndexWidth-1:0] p0_gehl_index;
  logic [TaggedTables-1:0][IndexWidth-1:0] path_fold;

  assign halfword = predict_pc_i[PcWidth-1:1];
  assign p0_base_index = halfword[BaseIndexWidth-1:0];

  always_comb begin
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      path_fold[table_index] = '0;
      for (int unsigned bit_index = 0; bit_index < PathLength; bit_index++) begin
        if (bit_index < HistoryLength[table_index]) begin
          path_fold[table_index][bit_index%IndexWidth] ^= path_i[bit_index];
        end
      end
    end
  end

  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_index
    localparam int unsigned Width = TagWidth[table_index];

    logic [IndexWidth-1:0] index;
    logic [     Width-1:0] tag;

    assign tag = halfword[Width-1:0] ^ folds_i.tag_long[table_index][Width-1:0] ^
        {folds_i.tag_short[table_index][Width-2:0], 1'b0};
    assign p0_tag[table_index] = MaxTagWidth'(tag);
    assign index = halfword[IndexWidth-1:0] ^ halfword[2*IndexWidth-1:IndexWidth] ^
        folds_i.index[table_index][IndexWidth-1:0] ^ path_fold[table_index];
    assign p0_tagged_index[table_index] = MaxIndexWidth'(index);
    assign p0_tagged_row_o[table_index] = index[IndexWidth-1:TaggedColumnWidth];
  end

  for (genvar gehl = 0; gehl < GehlTables; gehl++) begin : g_gehl_index
    assign p0_gehl_index[gehl] = halfword[ScIndexWidth-1:0] ^ folds_i.gehl[gehl];
    assign p0_gehl_row_o[gehl] = p0_gehl_index[gehl][ScIndexWidth-1:ScColumnWidth];
  end

  assign p0_base_row_o = p0_base_index[BaseIndexWidth-1:BaseColumnWidth];
  assign p0_bias_row_o = halfword[ScRowIndexWidth:1] ^
      halfword[2*ScRowIndexWidth:ScRowIndexWidth+1];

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
      p1_pc_q           <= predict_pc_i;
      p1_count_q        <= count_i;
      p1_base_index_q   <= p0_base_index;
      p1_tagged_index_q <= p0_tagged_index;
      p1_tag_q          <= p0_tag;
      p1_gehl_index_q   <= p0_gehl_index;
    end
  end

  assign p1_pc_o = p1_pc_q;

  // P1 TAG COMPARE
  base_entry_t                      base_entry;
  tagged_entry_t [TaggedTables-1:0] tagged_entry;
  logic          [TaggedTables-1:0] hit;
  logic          [TaggedTables-1:0] provider_hit;
  logic          [TaggedTables-1:0] alternate_hit;

  assign base_entry = base_row_i[p1_base_index_q[BaseColumnWidth-1:0]*2+:2];

  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_compare
    assign tagged_entry[table_index] = tagged_row_i[table_index][
        p1_tagged_index_q[table_index][TaggedColumnWidth-1:0]*TaggedEntryWidth+:TaggedEntryWidth];
    assign hit[table_index] = tagged_entry[table_index].tag == p1_tag_q[table_index];
  end

  // PROVIDER AND ALTERNATE
  logic                     seen_one;
  logic                     seen_two;
  logic                     provider_any;
  logic                     alternate_any;
  logic [ProviderWidth-1:0] provider;
  logic [ProviderWidth-1:0] alternate;
  logic [ CounterWidth-1:0] provider_counter;
  logic [  UsefulWidth-1:0] provider_useful;
  logic [ CounterWidth-1:0] alternate_counter;

  always_comb begin
    seen_one = 1'b0;
    seen_two = 1'b0;
    for (int table_index = TaggedTables - 1; table_index >= 0; table_index--) begin
      provider_hit[table_index]  = hit[table_index] && !seen_one;
      alternate_hit[table_index] = hit[table_index] && seen_one && !seen_two;
      seen_two                   = seen_two || (seen_one && hit[table_index]);
      seen_one                   = seen_one || hit[table_index];
    end
  end

  always_comb begin
    provider          = '0;
    alternate         = '0;
    provider_counter  = '0;
    provider_useful   = '0;
    alternate_counter = '0;
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      if (provider_hit[table_index]) begin
        provider         = provider | ProviderWidth'(table_index + 1);
        provider_counter = provider_counter | tagged_entry[table_index].counter;
        provider_useful  = provider_useful | tagged_entry[table_index].useful;
      end
      if (alternate_hit[table_index]) begin
        alternate         = alternate | ProviderWidth'(table_index + 1);
        alternate_counter = alternate_counter | tagged_entry[table_index].counter;
      end
    end
  end

  // TAGE DIRECTION
  logic provider_taken;
  logic alternate_taken;
  logic provider_new;
  logic tage_taken;
  logic tage_confident;

  assign provider_any = |provider_hit;
  assign alternate_any = |alternate_hit;
  assign provider_taken = provider_any ? provider_counter[CounterWidth-1] : base_entry.prediction;
  assign alternate_taken = alternate_any ? alternate_counter[CounterWidth-1] :
      base_entry.prediction;
  assign provider_new = provider_any && (provider_useful == '0) &&
      ((provider_counter == CounterWidth'(3)) || (provider_counter == CounterWidth'(4)));
  assign tage_taken = (provider_new && !use_alt_i[UseAltWidth-1]) ? alternate_taken :
      provider_taken;
  assign tage_confident = provider_any && ((provider_counter == '0) || (provider_counter == '1));

  // SC SUMS
  // One sum per TAGE direction and confidence, formed beside the tag compare
  // so that the TAGE direction only selects among them.
  localparam int unsigned Classes = 4;

  sc_sum_t                                   gehl_total;
  sc_sum_t [Classes-1:0]                     class_sum;
  sc_sum_t [Classes-1:0]                     class_magnitude;
  logic    [Classes-1:0]                     class_sc_taken;
  logic    [Classes-1:0]                     class_override;
  logic    [Classes-1:0][ScCounterWidth-1:0] bias_counter;

  always_comb begin
    gehl_total = '0;
    for (int unsigned gehl = 0; gehl < GehlTables; gehl++) begin
      gehl_total += sc_term(gehl_row_i[gehl][p1_gehl_index_q[gehl][ScColumnWidth-1:0]*
                                             ScCounterWidth+:ScCounterWidth]);
    end
  end

  always_comb begin
    for (int unsigned class_index = 0; class_index < Classes; class_index++) begin
      // class_index is {TAGE taken, TAGE confident}
      bias_counter[class_index] = bias_row_i[{p1_pc_q[1], 2'(class_index)}*ScCounterWidth+:
          ScCounterWidth];
      class_sum[class_index] = gehl_total + sc_term(bias_counter[class_index]);
      class_sc_taken[class_index] = !class_sum[class_index][ScSumWidth-1];
      class_magnitude[class_index] = class_sc_taken[class_index] ? class_sum[class_index] :
          -class_sum[class_index];
      class_override[class_index] = (class_sc_taken[class_index] != class_index[1]) &&
          (class_magnitude[class_index] >= (class_index[0] ? ScSumWidth'({theta_i, 1'b0}) :
                                                              ScSumWidth'(theta_i)));
    end
  end

  // FINAL DIRECTION
  logic [1:0] class_select;
  logic       sc_override;
  logic       tage_sc_taken;
  logic       final_taken;
  logic       final_confident;

  assign class_select = {tage_taken, tage_confident};
  assign sc_override = class_override[class_select];
  assign tage_sc_taken = tage_taken ^ sc_override;
  assign final_taken = p1_loop_i.used ? p1_loop_i.taken : tage_sc_taken;
  assign final_confident = p1_loop_i.used || (tage_confident && !sc_override);

  // P1 RECORD
  tage_record_t p1_record;

  always_comb begin
    p1_record.base_index       = p1_base_index_q;
    p1_record.tagged_index     = p1_tagged_index_q;
    p1_record.tag              = p1_tag_q;
    p1_record.gehl_index       = p1_gehl_index_q;
    p1_record.provider         = provider;
    p1_record.alternate        = alternate;
    p1_record.provider_counter = provider_counter;
    p1_record.provider_useful  = provider_useful;
    p1_record.base_entry       = base_entry;
    p1_record.provider_taken   = provider_taken;
    p1_record.alternate_taken  = alternate_taken;
    p1_record.provider_new     = provider_new;
    p1_record.tage_taken       = tage_taken;
    p1_record.tage_confident   = tage_confident;
    p1_record.sc_sum           = class_sum[class_select];
    p1_record.sc_taken         = class_sc_taken[class_select];
    p1_record.tage_sc_taken    = tage_sc_taken;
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
  logic                              p2_advance;
  logic                              p2_load;

  assign p2_advance = !p2_valid_q || !hold_i || accept_i;
  assign p2_load = p2_advance && p1_valid_q && !restore_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else if (restore_i) begin
      p2_valid_q <= 1'b0;
    end else if (p2_advance) begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_load) begin
      p2_id_q        <= p1_id_q;
      p2_taken_q     <= final_taken;
      p2_confident_q <= final_confident;
      p2_record_q    <= p1_record;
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
