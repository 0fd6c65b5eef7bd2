// Formal environment of the fetch target queue under the back-end protocol.
module sav_ftq_formal
  import sav_pkg::*;
#(
    parameter int unsigned FtqDepth = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             redirect_valid_i,
    input redirect_t        redirect_i,
    input logic             commit_valid_i,
    input commit_t          commit_i,
    input logic             resteer_valid_i,
    input resteer_t         resteer_i,
    input logic             push_valid_i,
    input ftq_entry_t       push_entry_i,
    input logic             fetch_advance_i,
    input logic             pfe_advance_i,
    input logic             pfe_rewind_i,
    input logic             xlate_valid_i,
    input ftq_xlate_write_t xlate_i
);

  localparam int unsigned PointerWidth = $clog2(FtqDepth) + 1;

  localparam block_id_t UnusedIdBits = ~block_id_t'((1 << PointerWidth) - 1);

  typedef logic [PointerWidth-1:0] pointer_t;

  // DUT
  logic             bpu_ready;
  block_id_t        tail_id;
  ftq_entry_t       commit_entry;
  ftq_entry_t       redirect_entry;
  ftq_entry_t       resteer_entry;
  logic             fetch_valid;
  block_id_t        fetch_id;
  ftq_entry_t       fetch_entry;
  ftq_xlate_t [1:0] fetch_xlate;
  logic             fetch_next_valid;
  ftq_entry_t       fetch_next_entry;
  logic             pfe_valid;
  block_id_t        pfe_id;
  ftq_entry_t       pfe_entry;

  sav_ftq #(
      .FtqDepth(FtqDepth)
  ) u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .be_ftq_redirect_valid_i  (redirect_valid_i),
      .be_ftq_redirect_i        (redirect_i),
      .be_ftq_commit_valid_i    (commit_valid_i),
      .be_ftq_commit_i          (commit_i),
      .fetch_ftq_resteer_valid_i(resteer_valid_i),
      .fetch_ftq_resteer_i      (resteer_i),
      .bpu_ftq_push_valid_i     (push_valid_i),
      .bpu_ftq_push_entry_i     (push_entry_i),
      .ftq_bpu_ready_o          (bpu_ready),
      .ftq_bpu_tail_id_o        (tail_id),
      .ftq_bpu_commit_entry_o   (commit_entry),
      .ftq_bpu_redirect_entry_o (redirect_entry),
      .ftq_bpu_resteer_entry_o  (resteer_entry),
      .ftq_fetch_valid_o        (fetch_valid),
      .ftq_fetch_id_o           (fetch_id),
      .ftq_fetch_entry_o        (fetch_entry),
      .ftq_fetch_xlate_o        (fetch_xlate),
      .ftq_fetch_next_valid_o   (fetch_next_valid),
      .ftq_fetch_next_entry_o   (fetch_next_entry),
      .fetch_ftq_advance_i      (fetch_advance_i),
      .ftq_pfe_valid_o          (pfe_valid),
      .ftq_pfe_id_o             (pfe_id),
      .ftq_pfe_entry_o          (pfe_entry),
      .pfe_ftq_advance_i        (pfe_advance_i),
      .pfe_ftq_rewind_i         (pfe_rewind_i),
      .pfe_ftq_xlate_valid_i    (xlate_valid_i),
      .pfe_ftq_xlate_i          (xlate_i)
  );

  // RESET
  // Reset is held in the first cycle and released for the rest of the trace.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // BACK-END VIEW OF THE POINTERS
  // The back end counts last updates for its commit pointer. Fetch and tail
  // are read from the FTQ outputs.
  pointer_t commit_q;
  pointer_t tail;
  pointer_t fetch;
  pointer_t fetch_distance;
  pointer_t tail_distance;
  pointer_t redirect_distance;
  pointer_t resteer_distance;
  pointer_t commit_distance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else if (commit_valid_i && commit_i.last) begin
      commit_q <= commit_q + 1'b1;
    end
  end

  assign tail              = pointer_t'(tail_id);
  assign fetch             = pointer_t'(fetch_id);
  assign fetch_distance    = fetch - commit_q;
  assign tail_distance     = tail - commit_q;
  assign redirect_distance = pointer_t'(redirect_i.block_id) - commit_q;
  assign resteer_distance  = pointer_t'(resteer_i.block_id) - commit_q;
  assign commit_distance   = pointer_t'(commit_i.block_id) - commit_q;

  // PROTOCOL
  // A redirect names R in [commit, fetch], and a kept R has been pushed. A
  // redirect that drops R comes with no last update of R, because the
  // commit is the older event.
  always_comb begin
    if (rst_ni && redirect_valid_i) begin
      assume ((redirect_i.block_id & UnusedIdBits) == '0);
      assume (redirect_distance <= fetch_distance);
      assume (!redirect_i.keep || (redirect_distance < tail_distance));
      assume (redirect_i.keep || !commit_valid_i || !commit_i.last || (redirect_distance != '0));
    end
  end

  // Commit updates come in order for blocks in [commit, tail). A last
  // update also needs the block delivered whole, and fetch passes a block
  // before its last chunk is delivered, so the block lies below fetch.
  // FORMAL_COMMIT_TO_TAIL leaves that out to show what it is needed for.
  always_comb begin
    if (rst_ni && commit_valid_i) begin
      assume ((commit_i.block_id & UnusedIdBits) == '0);
      assume (commit_distance < tail_distance);
      assume (!commit_i.last || (commit_distance == '0));
`ifndef FORMAL_COMMIT_TO_TAIL
      assume (!commit_i.last || (commit_distance < fetch_distance));
`endif
    end
  end

  // A resteer names a block that fetch holds, so it lies in [commit, fetch]
  // and exists in the queue. A dropped R has delivered nothing, so none of
  // it commits.
  always_comb begin
    if (rst_ni && resteer_valid_i && !redirect_valid_i) begin
      assume ((resteer_i.block_id & UnusedIdBits) == '0);
      assume (resteer_distance <= fetch_distance);
      assume (resteer_distance < tail_distance);
      assume (resteer_i.keep || !commit_valid_i || !commit_i.last || (resteer_distance != '0));
    end
  end

  // Fetch and the PFE advance only over a block they hold.
  always_comb begin
    if (rst_ni && !redirect_valid_i && !resteer_valid_i) begin
      assume (!fetch_advance_i || fetch_valid);
      assume (!pfe_advance_i || pfe_valid);
    end
  end

  // REACHABILITY
  // The cover task shows that the assumptions leave the interesting cases open.
  pointer_t prefetch;

  assign prefetch = pointer_t'(pfe_id);

  always_comb begin
    if (rst_ni) begin
      cover (!bpu_ready && commit_valid_i && commit_i.last && push_valid_i);
      cover (!bpu_ready && commit_q[PointerWidth-1]);
      cover (redirect_valid_i && redirect_i.keep && (redirect_distance != '0) && !bpu_ready);
      cover (redirect_valid_i && !redirect_i.keep && (fetch != commit_q) && commit_q[PointerWidth-1]);
      cover (resteer_valid_i && !redirect_valid_i && resteer_i.keep && (fetch != tail));
      cover (resteer_valid_i && !redirect_valid_i && !resteer_i.keep && (prefetch != fetch));
      cover (fetch_advance_i && !pfe_advance_i && (fetch == prefetch) && (fetch_distance != '0));
    end
  end

endmodule
