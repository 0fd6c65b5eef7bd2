// Speculative global and path histories with their folded registers.
module sav_tage_hist
  import sav_tage_pkg::*;
#(
    parameter int unsigned IndexWidth = MaxIndexWidth,
    parameter int unsigned Slack = DefaultIdCount + SlackBeyondIds,
    parameter int unsigned TableLengths[TaggedTables] = HistoryLength,
    parameter int unsigned GehlLengths[GehlTables] = GehlLength,
    parameter int unsigned LongestHistory = MaxHistory
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // push and flip, already gated off by a restore
    input  logic                        push_i,
    input  logic                        push_taken_i,
    input  logic                        push_path_i,
    input  logic                        flip_i,
    // accepted restore
    input  logic                        restore_i,
    input  logic   [PushCountWidth-1:0] restore_depth_i,
    input  logic                        restore_push_i,
    input  logic                        restore_taken_i,
    input  logic                        restore_path_i,
    // for a predict of this cycle
    output folds_t                      folds_o,
    output logic   [    PathLength-1:0] path_o,
    output logic   [PushCountWidth-1:0] count_o,
    output logic   [PushCountWidth-1:0] count_q_o
);

  localparam int unsigned HistoryWidth = LongestHistory + Slack;
  localparam int unsigned PathWidth = PathLength + Slack;
  localparam int unsigned DepthWidth = $clog2(Slack + 1);

  typedef logic [HistoryWidth-1:0] history_t;
  typedef logic [PathWidth-1:0] path_t;
  typedef logic [PushCountWidth-1:0] count_t;

  history_t history_q;
  path_t    path_q;
  count_t   count_q;
  folds_t   folds_q;

  // PUSH AND FLIP
  // The flip inverts the newest bit before the push moves it to H[1].
  history_t history_flipped_p0;
  history_t history_pushed_p0;
  path_t    path_pushed_p0;
  count_t   count_pushed_p0;

  assign history_flipped_p0 = {history_q[HistoryWidth-1:1], history_q[0] ^ flip_i};
  assign history_pushed_p0 = push_i ? {history_flipped_p0[HistoryWidth-2:0], push_taken_i} :
      history_flipped_p0;
  assign path_pushed_p0 = push_i ? {path_q[PathWidth-2:0], push_path_i} : path_q;
  assign count_pushed_p0 = count_q + count_t'(push_i);

  // RESTORE
  // The top accepts only depths up to Slack, so the shift amount is cut to
  // the bits that cover that range.
  logic     [DepthWidth-1:0] restore_shift_p0;
  history_t                  history_restored_p0;
  path_t                     path_restored_p0;
  history_t                  history_restore_p0;
  path_t                     path_restore_p0;
  count_t                    count_restore_p0;

  assign restore_shift_p0 = restore_depth_i[DepthWidth-1:0];
  assign history_restored_p0 = history_q >> restore_shift_p0;
  assign path_restored_p0 = path_q >> restore_shift_p0;

  assign history_restore_p0 = restore_push_i ?
      {history_restored_p0[HistoryWidth-2:0], restore_taken_i} : history_restored_p0;
  assign path_restore_p0 = restore_push_i ?
      {path_restored_p0[PathWidth-2:0], restore_path_i} : path_restored_p0;
  assign count_restore_p0 = count_q - restore_depth_i + count_t'(restore_push_i);

  // FOLDS
  folds_t folds_pushed_p0;
  folds_t folds_restore_p0;

  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_table
    localparam int unsigned Length = TableLengths[table_index];
    localparam int unsigned Widths[3] = '{
        IndexWidth,
        TagWidth[table_index],
        TagWidth[table_index] - 1
    };

    for (genvar kind = 0; kind < 3; kind++) begin : g_kind
      localparam int unsigned Width = Widths[kind];
      localparam int unsigned Field = (kind == 0) ? MaxIndexWidth : MaxTagWidth;
      localparam int unsigned OutPosition = Length % Width;

      logic [Width-1:0] fold;
      logic [Width-1:0] flipped_p0;
      logic [Width-1:0] pushed_p0;
      logic [Width-1:0] incremental_p0;
      logic [Width-1:0] refold_p0;
      logic [Width-1:0] refold_pushed_p0;

      if (kind == 0) begin : g_index
        assign fold = folds_q.index[table_index][Width-1:0];
        assign folds_pushed_p0.index[table_index] = Field'(incremental_p0);
        assign folds_restore_p0.index[table_index] = Field'(refold_pushed_p0);
      end else if (kind == 1) begin : g_tag_long
        assign fold = folds_q.tag_long[table_index][Width-1:0];
        assign folds_pushed_p0.tag_long[table_index] = Field'(incremental_p0);
        assign folds_restore_p0.tag_long[table_index] = Field'(refold_pushed_p0);
      end else begin : g_tag_short
        assign fold = folds_q.tag_short[table_index][Width-1:0];
        assign folds_pushed_p0.tag_short[table_index] = Field'(incremental_p0);
        assign folds_restore_p0.tag_short[table_index] = Field'(refold_pushed_p0);
      end

      // Incremental
      assign flipped_p0 = {fold[Width-1:1], fold[0] ^ flip_i};
      assign pushed_p0 = {flipped_p0[Width-2:0], flipped_p0[Width-1] ^ push_taken_i} ^
          (Width'(history_flipped_p0[Length-1]) << OutPosition);
      assign incremental_p0 = push_i ? pushed_p0 : flipped_p0;

      // XOR tree of the restored history
      always_comb begin
        refold_p0 = '0;
        for (int bit_index = 0; bit_index < Length; bit_index++) begin
          refold_p0[bit_index%Width] ^= history_restored_p0[bit_index];
        end
      end

      assign refold_pushed_p0 = restore_push_i ?
          {refold_p0[Width-2:0], refold_p0[Width-1] ^ restore_taken_i} ^
          (Width'(history_restored_p0[Length-1]) << OutPosition) : refold_p0;
    end
  end

  for (genvar gehl_index = 0; gehl_index < GehlTables; gehl_index++) begin : g_gehl
    localparam int unsigned Length = GehlLengths[gehl_index];
    localparam int unsigned Width = ScIndexWidth;
    localparam int unsigned OutPosition = Length % Width;

    logic [Width-1:0] fold;
    logic [Width-1:0] flipped_p0;
    logic [Width-1:0] pushed_p0;
    logic [Width-1:0] refold_p0;

    assign fold = folds_q.gehl[gehl_index];
    assign flipped_p0 = {fold[Width-1:1], fold[0] ^ flip_i};
    assign pushed_p0 = {flipped_p0[Width-2:0], flipped_p0[Width-1] ^ push_taken_i} ^
        (Width'(history_flipped_p0[Length-1]) << OutPosition);
    assign folds_pushed_p0.gehl[gehl_index] = push_i ? pushed_p0 : flipped_p0;

    always_comb begin
      refold_p0 = '0;
      for (int bit_index = 0; bit_index < Length; bit_index++) begin
        refold_p0[bit_index%Width] ^= history_restored_p0[bit_index];
      end
    end

    assign folds_restore_p0.gehl[gehl_index] = restore_push_i ?
        {refold_p0[Width-2:0], refold_p0[Width-1] ^ restore_taken_i} ^
        (Width'(history_restored_p0[Length-1]) << OutPosition) : refold_p0;
  end

  // REGISTERS
  logic history_enable;

  assign history_enable = push_i || flip_i || restore_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      path_q    <= '0;
      count_q   <= '0;
      folds_q   <= '0;
    end else if (history_enable) begin
      history_q <= restore_i ? history_restore_p0 : history_pushed_p0;
      path_q    <= restore_i ? path_restore_p0 : path_pushed_p0;
      count_q   <= restore_i ? count_restore_p0 : count_pushed_p0;
      folds_q   <= restore_i ? folds_restore_p0 : folds_pushed_p0;
    end
  end

  // OUTPUTS
  assign folds_o   = folds_pushed_p0;
  assign path_o    = path_pushed_p0[PathLength-1:0];
  assign count_o   = count_pushed_p0;
  assign count_q_o = count_q;

endmodule
