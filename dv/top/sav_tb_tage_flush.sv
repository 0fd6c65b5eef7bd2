// Counts back-end flushes of the FTQ tail and checks how sav_tage is told of each.
module sav_tb_tage_flush
  import sav_pkg::*;
#(
    parameter  int unsigned IdCount = 32,
    localparam int unsigned IdWidth = $clog2(IdCount)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    // sav_tage ports
    input logic                    predict_valid_i,
    input logic      [IdWidth-1:0] predict_id_i,
    input logic                    predict_ready_i,
    input logic                    result_valid_i,
    input logic      [IdWidth-1:0] result_id_i,
    input logic                    accept_i,
    input logic                    push_valid_i,
    input logic                    restore_valid_i,
    input logic      [IdWidth-1:0] restore_id_i,
    input logic                    restore_keep_i,
    input logic                    restore_push_i,
    input logic                    update_valid_i,
    // back-end redirect and FTQ tail, at the ports of sav_bpu
    input logic                    redirect_valid_i,
    input redirect_t               redirect_i,
    input block_id_t               ftq_tail_id_i,
    input logic                    ftq_ready_i
);

  typedef logic [IdWidth-1:0] id_t;

  longint unsigned push_serial;
  longint unsigned predict_serial[IdCount];  // pushes made up to each ID's latest P0

  int unsigned tail_flushes = 0;
  int unsigned b2_flushes = 0;  // flushes of the FTQ tail with its block in B2
  int unsigned b2_flushes_with_bit = 0;  // of those, after a push since that block's P0
  int unsigned b2_full_flushes = 0;  // of those, with a full FTQ
  int unsigned b2_full_pushes = 0;  // of those, pushing the bit of the block before the tail
  int unsigned b2_full_updates = 0;  // of those, with an update in the same cycle
  int unsigned b2_empty_flushes = 0;
  int unsigned errors = 0;
  bit active = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 5) $display("FAIL tage flush: %s (time %0t)", message, $time);
  endfunction

  // Each edge takes the port values of the cycle that ends there.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active = 1'b1;
      push_serial = 0;
      foreach (predict_serial[i]) predict_serial[i] = 0;
    end else if (active) begin
      automatic
      bit
      tail_flush = redirect_valid_i === 1'b1 &&
          redirect_i.cause == CAUSE_EXCEPTION && !redirect_i.keep &&
          redirect_i.block_id == ftq_tail_id_i;
      automatic id_t tail_id = id_t'(int'(redirect_i.block_id) % IdCount);
      automatic id_t youngest_id = id_t'((int'(tail_id) + IdCount - 1) % IdCount);

      if (tail_flush) begin
        tail_flushes++;
        if (result_valid_i === 1'b1 && result_id_i == tail_id) begin
          b2_flushes++;
          if (push_serial != predict_serial[tail_id]) b2_flushes_with_bit++;
          // With a full FTQ the tail's ID still belongs to the oldest block, so the youngest
          // block is restored as kept instead.
          if (ftq_ready_i !== 1'b1) begin
            b2_full_flushes++;
            if (restore_push_i === 1'b1) b2_full_pushes++;
            if (update_valid_i === 1'b1) b2_full_updates++;
            if (accept_i !== 1'b0 || restore_valid_i !== 1'b1 || restore_id_i != youngest_id ||
                restore_keep_i !== 1'b1)
              fail($sformatf(
                   "flush of block %0d in B2 with a full FTQ: accept %b, restore %b of ID %0d keep %b, expected no accept and a restore of ID %0d as kept",
                   redirect_i.block_id,
                   accept_i,
                   restore_valid_i,
                   restore_id_i,
                   restore_keep_i,
                   youngest_id
                   ));
          end else if (accept_i !== 1'b1 || restore_valid_i !== 1'b1 || restore_id_i != tail_id ||
              restore_keep_i !== 1'b0)
            fail($sformatf(
                 "flush of block %0d in B2: accept %b, restore %b of ID %0d keep %b, expected an accept and a restore of ID %0d as dropped",
                 redirect_i.block_id,
                 accept_i,
                 restore_valid_i,
                 restore_id_i,
                 restore_keep_i,
                 tail_id
                 ));
        end else begin
          b2_empty_flushes++;
          if (restore_valid_i === 1'b1)
            fail($sformatf(
                 "flush of block %0d, the FTQ tail, with B2 empty restores ID %0d",
                 redirect_i.block_id,
                 restore_id_i
                 ));
        end
      end

      // A push applies to the predict of its own cycle, and a restore takes both their places.
      if (restore_valid_i === 1'b1) begin
        if (restore_push_i === 1'b1) push_serial++;
      end else begin
        if (push_valid_i === 1'b1) push_serial++;
        if (predict_valid_i === 1'b1 && predict_ready_i === 1'b1)
          predict_serial[predict_id_i] = push_serial;
      end
    end
  end

endmodule
