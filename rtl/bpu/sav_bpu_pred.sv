// B0 to B2 block prediction pipeline with its direction predictor, FTQ push and flush repair.
module sav_bpu_pred
  import sav_pkg::*;
  import sav_bpu_pkg::*;
#(
    parameter  bit          UseTage  = 1'b0,
    parameter  int unsigned FtqDepth = DefaultFtqDepth,
    localparam int unsigned IdWidth  = $clog2(FtqDepth)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      be_bpu_redirect_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The cause of a redirect is not needed here, nor its block ID in the gshare build.
    input  redirect_t                                 be_bpu_redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      fetch_bpu_resteer_valid_i,
    input  resteer_t                                  fetch_bpu_resteer_i,
    // fetch target queue
    output logic                                      bpu_ftq_push_valid_o,
    output ftq_entry_t                                bpu_ftq_push_entry_o,
    input  logic                                      ftq_bpu_ready_i,
    input  block_id_t                                 ftq_bpu_tail_id_i,
    input  ftq_repair_t                               ftq_bpu_repair_entry_i,
    output logic                                      bpu_top_init_done_o,
    output sav_events_t                               bpu_csr_events_o,
    // BTB lookup
    input  logic                                      btb_bpu_init_done_i,
    input  logic                                      btb_bpu_lookup_ready_i,
    output logic                                      bpu_btb_lookup_valid_o,
    output vaddr_t                                    bpu_btb_lookup_start_o,
    output logic                                      bpu_btb_lookup_ignore_o,
    input  logic                                      btb_bpu_hit_i,
    input  logic                                      btb_bpu_fifo_hit_i,
    input  logic            [        BtbWayWidth-1:0] btb_bpu_hit_way_i,
    input  logic            [        BtbWayWidth-1:0] btb_bpu_victim_way_i,
    input  btb_entry_t                                btb_bpu_entry_i,
    input  vaddr_t                                    btb_bpu_fall_through_i,
    output logic                                      bpu_btb_accept_o,
    input  logic            [           VpnWidth-1:0] btb_bpu_far_page_i,
    // BTB write queue and prefetch FIFO
    output logic                                      bpu_btb_write_valid_o,
    output btb_write_t                                bpu_btb_write_o,
    input  logic                                      btb_bpu_write_ready_i,
    output logic                                      bpu_btb_fifo_push_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    // The BTB raises only install and train_drop.
    input  sav_events_t                               btb_bpu_events_i,
    // verilator lint_on UNUSEDSIGNAL
    // return address stack
    input  ras_checkpoint_t                           top_i,
    output logic                                      restore_o,
    output ras_checkpoint_t                           restore_checkpoint_o,
    output logic                                      pop_o,
    output logic                                      push_o,
    output vaddr_t                                    push_value_o,
    // commit training
    input  logic                                      gshare_write_i,
    input  logic            [GshareRowIndexWidth-1:0] gshare_write_row_i,
    input  logic            [     GshareRowWidth-1:0] gshare_write_data_i,
    input  logic                                      btb_write_valid_i,
    input  btb_write_t                                btb_write_i,
    // probe walk
    output logic                                      bpu_walk_start_o,
    output vaddr_t                                    bpu_walk_start_pc_o,
    output logic            [        BtbWayWidth-1:0] bpu_walk_way_o,
    output logic                                      bpu_walk_abort_o,
    input  logic                                      walk_bpu_idle_i,
    input  logic                                      walk_bpu_lookup_ok_i,
    input  logic                                      walk_bpu_result_valid_i,
    input  walk_result_t                              walk_bpu_result_i,
    output logic                                      bpu_walk_result_accept_o,
    input  logic                                      walk_btb_install_valid_i,
    input  btb_write_t                                walk_btb_install_i,
    output logic                                      btb_walk_install_ready_o,
    input  logic                                      walk_btb_fifo_valid_i,
    output logic                                      btb_walk_fifo_ready_o,
    // sav_tage, TAGE build only
    input  logic                                      tage_bpu_init_done_i,
    input  logic                                      tage_bpu_predict_ready_i,
    output logic                                      bpu_tage_predict_valid_o,
    output logic            [            IdWidth-1:0] bpu_tage_predict_id_o,
    output vaddr_t                                    bpu_tage_predict_pc_o,
    output logic                                      bpu_tage_predict_late_o,
    input  logic                                      tage_bpu_result_taken_i,
    output logic                                      bpu_tage_result_hold_o,
    output logic                                      bpu_tage_result_accept_o,
    output logic                                      bpu_tage_push_valid_o,
    output logic                                      bpu_tage_push_taken_o,
    output logic                                      bpu_tage_push_path_o,
    output logic                                      bpu_tage_flip_o,
    output logic                                      bpu_tage_restore_valid_o,
    output logic            [            IdWidth-1:0] bpu_tage_restore_id_o,
    output logic                                      bpu_tage_restore_keep_o,
    output logic                                      bpu_tage_restore_push_o,
    output logic                                      bpu_tage_restore_taken_o,
    output logic                                      bpu_tage_restore_path_o
);

  // INIT
  logic gshare_init_done;
  logic direction_init_done;
  logic init_done_q;

  assign direction_init_done = UseTage ? tage_bpu_init_done_i : gshare_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (btb_bpu_init_done_i && direction_init_done) begin
      init_done_q <= 1'b1;
    end
  end

  assign bpu_top_init_done_o = init_done_q;

  // PIPELINE STATE
  logic                                  pending_valid_q;
  vaddr_t                                pending_start_q;
  ghist_t                                pending_ghist_q;
  logic                                  pending_ignore_q;

  logic                                  b1_valid_q;
  vaddr_t                                b1_start_q;
  ghist_t                                b1_ghist_q;
  logic                                  b1_ignore_q;
  logic          [GshareColumnWidth-1:0] b1_column_q;

  logic                                  b2_valid_q;
  vaddr_t                                b2_start_q;
  ghist_t                                b2_ghist_q;
  logic                                  b2_way_hit_q;
  logic                                  b2_fifo_hit_q;
  logic          [      BtbWayWidth-1:0] b2_way_q;
  // verilator lint_off UNUSEDSIGNAL
  // The tag and far index of the entry are spent in B1.
  btb_entry_t                            b2_entry_q;
  // verilator lint_on UNUSEDSIGNAL
  vaddr_t                                b2_fall_through_q;
  block_length_t                         b2_length_q;
  logic                                  b2_counter_taken_q;
  logic          [   GshareRowWidth-1:0] b2_row_q;
  logic          [         VpnWidth-1:0] b2_branch_page_q;

  // REDIRECT AND RESTEER REPAIR
  // A kept block replays its actual branch on the history and the RAS saved
  // before it. A dropped block, or a resteered one, gets its saved state back.
  logic                                  redirect;
  logic                                  resteer;
  logic                                  flush;
  logic                                  pushed_q;
  logic                                  repair_keep;
  ftq_repair_t                           repair_entry;
  vaddr_t                                repair_start;
  ghist_t                                repair_ghist;
  logic                                  repair_ignore;
  logic                                  repair_pop;
  logic                                  repair_push;
  vaddr_t                                repair_push_value;
  br_type_e                              redirect_type;

  assign redirect      = be_bpu_redirect_valid_i;
  assign resteer       = fetch_bpu_resteer_valid_i && !be_bpu_redirect_valid_i;
  assign flush         = redirect || resteer;
  assign redirect_type = be_bpu_redirect_i.keep ? be_bpu_redirect_i.branch_type : BR_NONE;
  assign repair_keep   = redirect ? be_bpu_redirect_i.keep : fetch_bpu_resteer_i.keep;
  assign repair_entry  = ftq_bpu_repair_entry_i;

  always_comb begin
    repair_start = redirect ? be_bpu_redirect_i.target : fetch_bpu_resteer_i.pc;
    repair_ghist = pushed_q ? repair_entry.ghist : '0;
    repair_ignore = resteer && !fetch_bpu_resteer_i.keep;
    repair_pop = 1'b0;
    repair_push = 1'b0;
    repair_push_value = be_bpu_redirect_i.branch_pc +
        (be_bpu_redirect_i.branch_compressed ? vaddr_t'(2) : vaddr_t'(4));
    if (redirect) begin
      if (redirect_type == BR_COND) begin
        repair_ghist = {repair_ghist[GhistWidth-2:0], be_bpu_redirect_i.taken};
      end
      repair_pop = (redirect_type == BR_RET) || (redirect_type == BR_RET_CALL);
      repair_push = (redirect_type == BR_CALL) || (redirect_type == BR_IND_CALL) ||
          (redirect_type == BR_RET_CALL);
    end
  end

  // B2 DECISION
  logic b2_any_hit;
  logic b2_miss;
  logic b2_no_target;
  logic b2_indirect;
  vaddr_t b2_fall_through;
  block_length_t b2_length;
  br_type_e b2_type;
  logic b2_taken;
  logic b2_return;
  logic b2_call;
  vaddr_t b2_target;
  vaddr_t b2_next_pc;
  ghist_t b2_next_ghist;
  logic b2_stall;
  logic b2_direction_taken;
  logic push;

  assign b2_any_hit = b2_way_hit_q || b2_fifo_hit_q;
  assign b2_miss = b2_valid_q && !b2_any_hit;
  assign b2_type = b2_any_hit ? b2_entry_q.branch_type :
      walk_bpu_result_valid_i ? walk_bpu_result_i.branch_type : BR_NONE;
  assign b2_no_target = b2_any_hit && !b2_entry_q.far_target &&
      (b2_entry_q.far_index == NoTargetIndex);
  assign b2_indirect = (b2_type == BR_IND) || (b2_type == BR_IND_CALL);
  assign b2_return = (b2_type == BR_RET) || (b2_type == BR_RET_CALL);
  assign b2_call = (b2_type == BR_CALL) || (b2_type == BR_IND_CALL) || (b2_type == BR_RET_CALL);
  // An indirect jump installed by a walk has no target until training, and
  // is predicted not taken.
  assign b2_taken = b2_valid_q && (b2_any_hit || walk_bpu_result_valid_i) &&
      ((b2_type == BR_COND) ? b2_direction_taken :
       (b2_type != BR_NONE) && !(b2_indirect && (b2_no_target || !b2_any_hit)));
  assign b2_target = b2_return ? top_i.value : !b2_any_hit ? walk_bpu_result_i.target :
      {b2_entry_q.far_target ? btb_bpu_far_page_i : b2_branch_page_q,
       b2_entry_q.target_offset, 1'b0};
  assign b2_fall_through = b2_any_hit ? b2_fall_through_q : walk_bpu_result_i.fall_through;
  assign b2_length = b2_any_hit ? b2_length_q : walk_bpu_result_i.length;
  assign b2_next_pc = b2_taken ? b2_target : b2_fall_through;
  assign b2_next_ghist = (b2_type == BR_COND) ? {b2_ghist_q[GhistWidth-2:0], b2_taken} : b2_ghist_q;
  assign b2_stall = b2_valid_q && (!ftq_bpu_ready_i || (b2_miss && !walk_bpu_result_valid_i));
  assign push = b2_valid_q && ftq_bpu_ready_i && !flush && (!b2_miss || walk_bpu_result_valid_i);

  // B1 RESULT
  logic                               b1_any_hit;
  logic                               b1_live;
  logic                               b1_advance;
  ghist_t                             b1_next_ghist;
  logic          [GshareRowWidth-1:0] gshare_row;
  block_length_t                      b1_length;
  // verilator lint_off UNUSEDSIGNAL
  // Only the page of the branch is kept.
  vaddr_t                             b1_branch_pc;
  // verilator lint_on UNUSEDSIGNAL

  assign b1_any_hit = btb_bpu_hit_i || btb_bpu_fifo_hit_i;
  // A redirect only clears the stage registers, so the input never reaches
  // the macro enables. A miss in B2 drops B1, which looked up the line end.
  assign b1_live = b1_valid_q && !b2_taken && !b2_miss;
  assign b1_advance = b1_live && !b2_stall;
  assign b1_next_ghist = (b1_any_hit && (btb_bpu_entry_i.branch_type == BR_COND)) ?
      {b1_ghist_q[GhistWidth-2:0], 1'b0} : b1_ghist_q;
  assign b1_length = b1_any_hit ?
      block_length_t'(btb_bpu_entry_i.offset) +
      (btb_bpu_entry_i.compressed ? block_length_t'(1) : block_length_t'(2)) :
      block_length_t'(ParcelsPerLine) - block_length_t'(b1_start_q[LineOffsetWidth-1:1]);
  assign b1_branch_pc = b1_start_q + vaddr_t'({btb_bpu_entry_i.offset, 1'b0});

  // The TAGE direction comes from sav_tage's P2 flops, which hold while B2
  // stalls, exactly like the gshare counter registered here.
  assign b2_direction_taken = UseTage ? tage_bpu_result_taken_i : b2_counter_taken_q;

  // B0 SELECT
  // A walked block in B2 comes first. Otherwise a taken branch in B2 wins
  // over the fall-through of B1, which wins over a start held from a cycle
  // in which B0 could not read. A live B1 excludes the first two, so the
  // BTB's late fall-through enters at the last mux.
  logic early_valid;
  vaddr_t early_start;
  ghist_t early_ghist;
  logic early_ignore;
  logic candidate_valid;
  vaddr_t candidate_start;
  ghist_t candidate_ghist;
  logic candidate_ignore;
  logic b0_fire;
  // verilator lint_off UNUSEDSIGNAL
  // Only the gshare build reads the row bits.
  logic [GshareIndexWidth-1:0] candidate_index;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    early_valid  = pending_valid_q;
    early_start  = pending_start_q;
    early_ghist  = pending_ghist_q;
    early_ignore = pending_ignore_q;
    if (b2_miss) begin
      early_valid  = walk_bpu_result_valid_i;
      early_start  = b2_next_pc;
      early_ghist  = b2_next_ghist;
      early_ignore = 1'b0;
    end else if (b2_taken) begin
      early_valid  = 1'b1;
      early_start  = b2_target;
      early_ghist  = b2_next_ghist;
      early_ignore = 1'b0;
    end
  end

  assign candidate_valid = b1_live || early_valid;
  assign candidate_start = b1_live ? btb_bpu_fall_through_i : early_start;
  assign candidate_ghist = b1_live ? b1_next_ghist : early_ghist;
  assign candidate_ignore = !b1_live && early_ignore;

  assign bpu_btb_lookup_valid_o = candidate_valid && init_done_q && !b2_stall &&
      walk_bpu_lookup_ok_i && (!UseTage || tage_bpu_predict_ready_i);
  assign b0_fire = bpu_btb_lookup_valid_o && btb_bpu_lookup_ready_i;
  assign candidate_index = gshare_index(candidate_start, candidate_ghist);

  assign bpu_btb_lookup_start_o = candidate_start;
  assign bpu_btb_lookup_ignore_o = candidate_ignore;
  assign bpu_btb_accept_o = b1_advance;

  // PENDING START
  // B2 stalled on a full FTQ sends a live B1 block back here, to be read
  // again once the push goes through.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else if (flush) begin
      pending_valid_q <= 1'b1;
    end else if (b0_fire) begin
      pending_valid_q <= 1'b0;
    end else if (b2_stall && b1_live) begin
      pending_valid_q <= 1'b1;
    end else begin
      pending_valid_q <= candidate_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush) begin
      pending_start_q  <= repair_start;
      pending_ghist_q  <= repair_ghist;
      pending_ignore_q <= repair_ignore;
    end else if (b2_stall && b1_live) begin
      pending_start_q  <= b1_start_q;
      pending_ghist_q  <= b1_ghist_q;
      pending_ignore_q <= b1_ignore_q;
    end else if (!b0_fire && candidate_valid) begin
      pending_start_q  <= candidate_start;
      pending_ghist_q  <= candidate_ghist;
      pending_ignore_q <= candidate_ignore;
    end
  end

  // B1 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= b0_fire && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b0_fire) begin
      b1_start_q  <= candidate_start;
      b1_ghist_q  <= candidate_ghist;
      b1_ignore_q <= candidate_ignore;
      b1_column_q <= candidate_index[GshareColumnWidth-1:0];
    end
  end

  // B2 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
      pushed_q   <= 1'b0;
    end else begin
      if (flush) begin
        b2_valid_q <= 1'b0;
      end else if (b1_advance) begin
        b2_valid_q <= 1'b1;
      end else if (push) begin
        b2_valid_q <= 1'b0;
      end
      if (push) begin
        pushed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_advance) begin
      b2_start_q         <= b1_start_q;
      b2_ghist_q         <= b1_ghist_q;
      b2_way_hit_q       <= btb_bpu_hit_i;
      b2_fifo_hit_q      <= btb_bpu_fifo_hit_i;
      b2_way_q           <= btb_bpu_hit_i ? btb_bpu_hit_way_i : btb_bpu_victim_way_i;
      b2_entry_q         <= btb_bpu_entry_i;
      b2_fall_through_q  <= btb_bpu_fall_through_i;
      b2_length_q        <= b1_length;
      b2_counter_taken_q <= gshare_row[2*b1_column_q+1];
      b2_row_q           <= gshare_row;
      b2_branch_page_q   <= b1_branch_pc[VaddrWidth-1:PageOffsetWidth];
    end
  end

  // GSHARE
  if (!UseTage) begin : g_gshare
    sav_bpu_gshare u_gshare (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_done_o (gshare_init_done),
        .read_i      (b0_fire),
        .read_row_i  (candidate_index[GshareIndexWidth-1:GshareColumnWidth]),
        .read_data_o (gshare_row),
        .write_i     (gshare_write_i),
        .write_row_i (gshare_write_row_i),
        .write_data_i(gshare_write_data_i)
    );
  end else begin : g_no_gshare
    // verilator lint_off UNUSEDSIGNAL
    logic unused_gshare_write;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_gshare_write = ^{gshare_write_i, gshare_write_row_i, gshare_write_data_i};
    assign gshare_init_done = 1'b1;
    assign gshare_row = '0;
  end

  // TAGE PORTS
  // B0 names each prediction with the FTQ slot its block will take: the tail
  // plus the blocks still ahead of it in B2 and B1.
  block_id_t               repair_id;
  logic                    repair_pushed;
  logic                    b1_path;
  logic                    b2_path;
  logic                    b1_cond_push;
  logic                    b2_cond_push;
  logic                    repair_cond_push;
  logic                    live_tail_flush;
  logic      [IdWidth-1:0] tail_slot;
  logic                    youngest_write;
  logic                    youngest_cond_q;  // block before the FTQ tail pushed a bit
  logic                    youngest_taken_q;
  logic                    youngest_path_q;

  assign tail_slot = ftq_bpu_tail_id_i[IdWidth-1:0];
  assign repair_id = redirect ? be_bpu_redirect_i.block_id : fetch_bpu_resteer_i.block_id;
  assign repair_pushed = repair_id != ftq_bpu_tail_id_i;

  // Path bits are bit 2 of the address after the conditional branch.
  assign b1_path = b1_start_q[2] ^ b1_length[1] ^ (b1_start_q[1] & b1_length[0]);
  assign b2_path = b2_start_q[2] ^ b2_length[1] ^ (b2_start_q[1] & b2_length[0]);
  assign b1_cond_push = b1_advance && !flush && b1_any_hit &&
      (btb_bpu_entry_i.branch_type == BR_COND);
  assign b2_cond_push = push && b2_miss && (b2_type == BR_COND);
  assign repair_cond_push = redirect && (redirect_type == BR_COND);

  // LAST BIT OF THE YOUNGEST BLOCK
  // The bit that sav_tage last took for the block before the FTQ tail, after
  // any flip or repair. A dropping flush leaves it alone, because it either
  // keeps the tail or leaves the FTQ short of full until the next push.
  assign youngest_write = push || (flush && repair_pushed && repair_keep);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      youngest_cond_q  <= 1'b0;
      youngest_taken_q <= 1'b0;
      youngest_path_q  <= 1'b0;
    end else if (youngest_write) begin
      youngest_cond_q  <= flush ? repair_cond_push : (b2_type == BR_COND);
      youngest_taken_q <= flush ? be_bpu_redirect_i.taken : b2_taken;
      youngest_path_q  <= flush ? repair_push_value[2] : b2_path;
    end
  end

  // With a full FTQ the block in B2 has the ID of the oldest live block, so a
  // flush that drops it cannot accept its prediction. The youngest live block
  // is restored as kept instead, and its own bit pushed again, which leaves
  // the history as it stood at the P0 cycle of the block in B2.
  assign live_tail_flush = flush && !repair_pushed && b2_valid_q && !ftq_bpu_ready_i;

  // The gshare build ties every output off.
  assign bpu_tage_predict_valid_o = UseTage && b0_fire;
  assign bpu_tage_predict_id_o = UseTage ?
      tail_slot + IdWidth'(b2_valid_q) + IdWidth'(b1_live) : '0;
  // sav_tage takes the BTB's fall-through itself and hashes it beside the
  // early start, so that the late answer does not cross this part.
  assign bpu_tage_predict_pc_o = UseTage ? early_start : '0;
  assign bpu_tage_predict_late_o = UseTage && b1_live;
  assign bpu_tage_result_hold_o = UseTage && b2_stall;
  // A flush that names the block in B2, not yet pushed, keeps its prediction
  // only so that the restore can return to it, and only while its ID is free.
  assign bpu_tage_result_accept_o = UseTage &&
      (push || (flush && !repair_pushed && b2_valid_q && ftq_bpu_ready_i));
  assign bpu_tage_push_valid_o = UseTage && (b1_cond_push || b2_cond_push);
  assign bpu_tage_push_taken_o = UseTage && b2_cond_push && b2_taken;
  assign bpu_tage_push_path_o = UseTage && (b2_cond_push ? b2_path : b1_path);
  assign bpu_tage_flip_o = UseTage && push && b2_any_hit && (b2_type == BR_COND) && b2_taken;
  assign bpu_tage_restore_valid_o = UseTage && flush && (repair_pushed || b2_valid_q);
  assign bpu_tage_restore_id_o = !UseTage ? '0 :
      live_tail_flush ? tail_slot - IdWidth'(1) : repair_id[IdWidth-1:0];
  assign bpu_tage_restore_keep_o = UseTage && (live_tail_flush || (repair_pushed && repair_keep));
  assign bpu_tage_restore_push_o = UseTage &&
      (live_tail_flush ? youngest_cond_q : repair_cond_push);
  assign bpu_tage_restore_taken_o = UseTage &&
      (live_tail_flush ? youngest_taken_q : be_bpu_redirect_i.taken);
  assign bpu_tage_restore_path_o = UseTage &&
      (live_tail_flush ? youngest_path_q : repair_push_value[2]);

  // RAS
  assign restore_o = flush && pushed_q;
  assign restore_checkpoint_o = repair_entry.ras;
  assign pop_o = flush ? repair_pop : (push && b2_return);
  assign push_o = flush ? repair_push : (push && b2_call);
  assign push_value_o = flush ? repair_push_value : b2_fall_through;

  // BTB WRITE SOURCE
  // A resteered hit is invalidated in its own way. It takes the queue input
  // ahead of a training write in the same cycle, which is dropped and counted.
  // A walk install takes the input when both are idle and waits on a full
  // queue rather than being dropped.
  logic invalidate;

  assign invalidate = resteer && repair_entry.btb_hit;
  assign btb_walk_install_ready_o = !invalidate && !btb_write_valid_i && btb_bpu_write_ready_i;

  always_comb begin
    bpu_btb_write_valid_o = invalidate || btb_write_valid_i ||
        (walk_btb_install_valid_i && btb_bpu_write_ready_i);
    bpu_btb_write_o = btb_write_i;
    if (!invalidate && !btb_write_valid_i) begin
      bpu_btb_write_o = walk_btb_install_i;
    end
    if (invalidate) begin
      bpu_btb_write_o           = '0;
      bpu_btb_write_o.start     = repair_entry.start;
      bpu_btb_write_o.way_valid = 1'b1;
      bpu_btb_write_o.way       = repair_entry.btb_way;
    end
  end

  // FTQ PUSH
  always_comb begin
    bpu_ftq_push_entry_o             = '0;
    bpu_ftq_push_entry_o.start       = b2_start_q;
    bpu_ftq_push_entry_o.length      = b2_length;
    bpu_ftq_push_entry_o.next_pc     = b2_next_pc;
    bpu_ftq_push_entry_o.taken       = b2_taken;
    bpu_ftq_push_entry_o.branch_type = b2_type;
    bpu_ftq_push_entry_o.btb_miss    = !b2_any_hit;
    bpu_ftq_push_entry_o.btb_hit     = b2_way_hit_q;
    bpu_ftq_push_entry_o.btb_way     = b2_way_q;
    bpu_ftq_push_entry_o.ghist       = b2_ghist_q;
    bpu_ftq_push_entry_o.ras         = top_i;
    bpu_ftq_push_entry_o.gshare_row  = b2_row_q;
  end

  assign bpu_ftq_push_valid_o = push;

  // The far table takes one write per cycle. The BTB writes it for a BTB
  // write in the cycle after the port and for a FIFO push at once, so a FIFO
  // push with a far target waits out the cycle after a far BTB write.
  logic far_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_write_q <= 1'b0;
    end else begin
      far_write_q <= bpu_btb_write_valid_o && bpu_btb_write_o.entry.valid &&
          bpu_btb_write_o.entry.far_target;
    end
  end

  assign btb_walk_fifo_ready_o = !far_write_q;
  assign bpu_btb_fifo_push_valid_o = walk_btb_fifo_valid_i && btb_walk_fifo_ready_o;

  // PROBE WALK
  assign bpu_walk_start_o = b2_miss && walk_bpu_idle_i && !flush;
  assign bpu_walk_start_pc_o = b2_start_q;
  assign bpu_walk_way_o = b2_way_q;
  assign bpu_walk_abort_o = flush;
  assign bpu_walk_result_accept_o = push && b2_miss;

  // EVENTS
  // Installs and dropped trainings are counted a cycle late, as the BTB's
  // events come late in the cycle. A training write lost to an invalidation
  // is held one more cycle, so it is counted with the queue's drops of the
  // same port cycle.
  logic install_event_q;
  logic train_drop_event_q;
  logic port_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_event_q    <= 1'b0;
      train_drop_event_q <= 1'b0;
      port_drop_q        <= 1'b0;
    end else begin
      install_event_q    <= btb_bpu_events_i.install;
      train_drop_event_q <= btb_bpu_events_i.train_drop || port_drop_q;
      port_drop_q        <= invalidate && btb_write_valid_i;
    end
  end

  always_comb begin
    bpu_csr_events_o            = '0;
    bpu_csr_events_o.btb_lookup = push;
    bpu_csr_events_o.walk       = bpu_walk_start_o;
    bpu_csr_events_o.btb_miss   = push && !b2_any_hit;
    bpu_csr_events_o.fifo_hit   = push && b2_fifo_hit_q;
    bpu_csr_events_o.install    = install_event_q;
    bpu_csr_events_o.train_drop = train_drop_event_q;
  end

endmodule
