module sav_tage_cover #(
    parameter int unsigned Slack = 40,
    parameter int unsigned TaggedRowWidth = 7,
    parameter int unsigned TaggedTables = 8
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // P1
    input logic                                        p1_valid,
    input logic [             3:0]                     provider,
    input logic                                        alternate_selected,
    input logic                                        provider_taken,
    input logic                                        alternate_taken,
    input logic                                        sc_override,
    input logic                                        loop_used,
    input logic                                        loop_taken,
    input logic                                        tage_sc_taken,
    // histories
    input logic                                        restore,
    input logic [             7:0]                     count_q,
    input logic [             7:0]                     restore_count,
    input logic                                        predict,
    input logic                                        push,
    input logic                                        flip,
    // update path
    input logic                                        retire_only,
    input logic                                        u1_valid,
    input logic                                        train,
    input logic                                        queue_full,
    input logic                                        alloc,
    input logic                                        no_candidate,
    input logic                                        x1_update,
    input logic                                        sweep_start,
    input logic                                        sweep_issue,
    input logic                                        sweep_active,
    input logic                                        queue_valid,
    input logic                                        steal,
    // X1 forwarding
    input logic                                        x1_valid,
    input logic [TaggedTables-1:0]                     x2_tagged_write,
    input logic [TaggedTables-1:0][TaggedRowWidth-1:0] x2_tagged_row,
    input logic [TaggedTables-1:0][TaggedRowWidth-1:0] x1_tagged_row,
    input logic                                        x2_base_write,
    input logic [             6:0]                     x2_base_row,
    input logic [             6:0]                     x1_base_row,
    input logic                                        x2_bias_write,
    input logic [             5:0]                     x2_bias_row,
    input logic [             5:0]                     x1_bias_row
);

  logic [7:0] restore_depth;
  logic [TaggedTables-1:0] tagged_forward;

  assign restore_depth = count_q - restore_count;

  always_comb begin
    for (int table_index = 0; table_index < TaggedTables; table_index++) begin
      tagged_forward[table_index] = x2_tagged_write[table_index] &&
          (x2_tagged_row[table_index] == x1_tagged_row[table_index]);
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // PROVIDERS
  provider_base :
  cover property (p1_valid && (provider == 4'd0));
  provider_t1 :
  cover property (p1_valid && (provider == 4'd1));
  provider_t2 :
  cover property (p1_valid && (provider == 4'd2));
  provider_t3 :
  cover property (p1_valid && (provider == 4'd3));
  provider_t4 :
  cover property (p1_valid && (provider == 4'd4));
  provider_t5 :
  cover property (p1_valid && (provider == 4'd5));
  provider_t6 :
  cover property (p1_valid && (provider == 4'd6));
  provider_t7 :
  cover property (p1_valid && (provider == 4'd7));
  provider_t8 :
  cover property (p1_valid && (provider == 4'd8));

  // DIRECTION SOURCES
  alternate_used :
  cover property (p1_valid && alternate_selected && (alternate_taken != provider_taken));
  sc_overrides_tage :
  cover property (p1_valid && sc_override);
  loop_overrides_tage_sc :
  cover property (p1_valid && loop_used && (loop_taken != tage_sc_taken));

  // RESTORES AND MEETINGS
  restore_depth_0 :
  cover property (restore && (restore_depth == 8'd0));
  restore_depth_1 :
  cover property (restore && (restore_depth == 8'd1));
  restore_depth_deepest :
  cover property (restore && (restore_depth == 8'(Slack)));
  predict_push_flip :
  cover property (predict && push && flip);

  // UPDATES
  update_retire_only :
  cover property (retire_only);
  update_skipped :
  cover property (u1_valid && !train);
  update_into_full_queue :
  cover property (queue_full && u1_valid && train);
  allocation_found :
  cover property (alloc);
  allocation_not_found :
  cover property (x1_update && no_candidate);
  update_steals_cycle :
  cover property (steal && queue_valid);

  // AGING SWEEP
  aging_sweep_start :
  cover property (sweep_start);
  aging_sweep_row :
  cover property (sweep_issue);
  aging_sweep_row_ahead_of_queue :
  cover property (sweep_issue && queue_valid);

  // X1 FORWARDING
  forward_tagged_row :
  cover property (x1_valid && (tagged_forward != '0));
  forward_base_row :
  cover property (x1_update && x2_base_write && (x2_base_row == x1_base_row));
  forward_sc_row :
  cover property (x1_update && x2_bias_write && (x2_bias_row == x1_bias_row));

endmodule
