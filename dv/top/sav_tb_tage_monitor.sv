// Checks a sav_tage instance cycle by cycle against the reference model of its specification.
module sav_tb_tage_monitor
  import sav_tage_pkg::*;
#(
    parameter int unsigned IdCount = DefaultIdCount,
    parameter int unsigned TaggedEntries = DefaultTaggedEntries,
    parameter int unsigned AgingPeriodLog2 = DefaultAgingPeriodLog2,
    localparam int unsigned IdWidth = $clog2(IdCount),
    localparam int unsigned Tables = 14
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    // predict and result
    input logic                             fe_tage_predict_valid_i,
    input logic     [   IdWidth-1:0]        fe_tage_predict_id_i,
    input tage_pc_t                         fe_tage_predict_pc_i,
    input logic                             tage_fe_predict_ready_o,
    input logic                             tage_fe_result_valid_o,
    input logic     [   IdWidth-1:0]        tage_fe_result_id_o,
    input logic                             tage_fe_result_taken_o,
    input logic                             tage_fe_result_confident_o,
    input logic                             fe_tage_result_hold_i,
    input logic                             fe_tage_result_accept_i,
    // history
    input logic                             fe_tage_push_valid_i,
    input logic                             fe_tage_push_taken_i,
    input logic                             fe_tage_push_path_i,
    input logic                             fe_tage_flip_i,
    input logic                             fe_tage_restore_valid_i,
    input logic     [   IdWidth-1:0]        fe_tage_restore_id_i,
    input logic                             fe_tage_restore_keep_i,
    input logic                             fe_tage_restore_push_i,
    input logic                             fe_tage_restore_taken_i,
    input logic                             fe_tage_restore_path_i,
    // commit update
    input logic                             fe_tage_update_valid_i,
    input logic     [   IdWidth-1:0]        fe_tage_update_id_i,
    input logic                             fe_tage_update_taken_i,
    input logic                             fe_tage_update_train_i,
    // status
    input logic                             tage_fe_init_done_o,
    input logic                             tage_fe_alloc_o,
    input logic     [ErrorWidth-1:0]        tage_fe_error_o,
    // table ports (base, T1 to T8, bias, G1 to G4)
    input logic     [    Tables-1:0]        ram_read_i,
    input logic     [    Tables-1:0][  7:0] ram_read_addr_i,
    input logic     [    Tables-1:0]        ram_write_i,
    input logic     [    Tables-1:0][  7:0] ram_write_addr_i,
    input logic     [    Tables-1:0][127:0] ram_wdata_i
);

  // MODEL
  `include "sav_tage_model_dpi.svh"

  initial begin
    tage_model_new(int'(IdCount), int'(TaggedEntries), int'(AgingPeriodLog2), 0);
  end

  // RESET
  // The model starts at the first reset that has reached the flops, because they hold random
  // values until then. A synchronized reset that starts low has no falling edge and clears the
  // flops only at the first clock edge, so reset_applied is a flop of the same kind. A reset
  // pulse that falls between two samples is still passed on as one reset cycle.
  bit started = 1'b0;
  bit reset_seen = 1'b0;
  bit reset_applied = 1'b0;
  int unsigned early_reset_samples = 0;  // reset low before it reached the flops
  bit failed = 1'b0;
  bit sample_rst_n;

  always @(negedge rst_ni) reset_seen = 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_applied <= 1'b1;
  end

  // SAMPLE
  // Every port is sampled one step after the falling clock edge, when the requests and
  // outputs of the cycle have settled and a reset asserted at that edge has taken effect.
  always @(negedge clk_i) begin
    #1;
    sample_rst_n = rst_ni === 1'b1 && !reset_seen;
    reset_seen   = 1'b0;
    if (!sample_rst_n && !reset_applied) early_reset_samples++;
    if (!sample_rst_n && reset_applied) started = 1'b1;
    if (started && !failed) begin
      tage_model_cycle(
          int'(sample_rst_n), int'(fe_tage_predict_valid_i), int'(fe_tage_predict_id_i),
          longint'(fe_tage_predict_pc_i), int'(fe_tage_result_hold_i),
          int'(fe_tage_result_accept_i), int'(fe_tage_push_valid_i), int'(fe_tage_push_taken_i),
          int'(fe_tage_push_path_i), int'(fe_tage_flip_i), int'(fe_tage_restore_valid_i),
          int'(fe_tage_restore_id_i), int'(fe_tage_restore_keep_i), int'(fe_tage_restore_push_i),
          int'(fe_tage_restore_taken_i), int'(fe_tage_restore_path_i), int'(fe_tage_update_valid_i),
          int'(fe_tage_update_id_i), int'(fe_tage_update_taken_i), int'(fe_tage_update_train_i),
          int'(tage_fe_predict_ready_o), int'(tage_fe_result_valid_o), int'(tage_fe_result_id_o),
          int'(tage_fe_result_taken_o), int'(tage_fe_result_confident_o), int'(tage_fe_init_done_o),
          int'(tage_fe_alloc_o), int'(tage_fe_error_o), ram_read_i, ram_read_addr_i, ram_write_i,
          ram_write_addr_i, ram_wdata_i);
      if (tage_model_failures() != 0) begin
        failed = 1'b1;
        $display("FAIL tage model: %s (time %0t, %m)", tage_model_first_failure(), $time);
        $fatal(1, "sav_tage differs from its reference model");
      end
    end
  end

  // STATISTICS
  final begin
    automatic longint predictions = tage_model_stat("predictions");
    automatic longint updates = tage_model_stat("updates");
    automatic longint trained = tage_model_stat("updates_trained");
    automatic longint queued = tage_model_stat("updates_queued");
    automatic longint read = tage_model_stat("update_operations");
    automatic longint stolen = tage_model_stat("ready_low_cycles");
    automatic longint stolen_full = tage_model_stat("stolen_full_queue");
    automatic longint allocations = tage_model_stat("allocations");
    $display("INFO tage: predictions %0d, updates %0d, trained %0d, allocations %0d", predictions,
             updates, trained, allocations);
    $display("INFO tage: %0d updates queued, %0d read their rows, %0d stolen cycles (%0d full)",
             queued, read, stolen, stolen_full);
    $display("INFO tage: %0d samples with the reset low before it reached the flops",
             early_reset_samples);
  end

endmodule
