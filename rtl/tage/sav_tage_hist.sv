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
    input  logic   [PushCountWidth-1:0] restore_count_i,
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
  history_t history_flipped;
  history_t history_next;
  path_t    path_next;
  count_t   count_next;

  assign history_flipped = {history_q[HistoryWidth-1:1], history_q[0] ^ flip_i};
  assign history_next = push_i ? {history_flipped[HistoryWidth-2:0], push_taken_i} : history_flipped;
  assign path_next = push_i ? {path_q[PathWidth-2:0], push_path_i} : path_q;
  assign count_next = count_q + count_t'(push_i);

  // RESTORE
  // The top accepts only depths up to Slack, so the shift amount is cut to
  // the bits that cover that range.
  logic     [DepthWidth-1:0] restore_depth;
  history_t                  history_restored;
  path_t                     path_restored;
  history_t                  history_restore_next;
  path_t                     path_restore_next;
  count_t                    count_restore_next;

  assign restore_depth = DepthWidth'(count_q - restore_count_i);
  assign history_restored = history_q >> restore_depth;
  assign path_restored = path_q >> restore_depth;

  assign history_restore_next = restore_push_i ?
      {history_restored[HistoryWidth-2:0], restore_taken_i} : history_restored;
  assign path_restore_next = restore_push_i ?
      {path_restored[PathWidth-2:0], restore_path_i} : path_restored;
  assign count_restore_next = restore_count_i + count_t'(restore_push_i);

  // FOLDS
  folds_t folds_next;
  folds_t folds_restore_next;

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
      logic [Width-1:0] flipped;
      logic [Width-1:0] pushed;
      logic [Width-1:0] incremental;
      logic [Width-1:0] refold;
      logic [Width-1:0] refold_pushed;

      if (kind == 0) begin : g_index
        assign fold = folds_q.index[table_index][Width-1:0];
        assign folds_next.index[table_index] = Field'(incremental);
        assign folds_restore_next.index[table_index] = Field'(refold_pushed);
      end else if (kind == 1) begin : g_tag_long
        assign fold = folds_q.tag_long[table_index][Width-1:0];
        assign folds_next.tag_long[table_index] = Field'(incremental);
        assign folds_restore_next.tag_long[table_index] = Field'(refold_pushed);
      end else begin : g_tag_short
        assign fold = folds_q.tag_short[table_index][Width-1:0];
        assign folds_next.tag_short[table_index] = Field'(incremental);
        assign folds_restore_next.tag_short[table_index] = Field'(refold_pushed);
      end

      // Incremental
      assign flipped = {fold[Width-1:1], fold[0] ^ flip_i};
      assign pushed = {flipped[Width-2:0], flipped[Width-1] ^ push_taken_i} ^
          (Width'(history_flipped[Length-1]) << OutPosition);
      assign incremental = push_i ? pushed : flipped;

      // XOR tree of the restored history
      always_comb begin
        refold = '0;
        for (int bit_index = 0; bit_index < Length; bit_index++) begin
          refold[bit_index%Width] ^= history_restored[bit_index];
        end
      end

      assign refold_pushed = restore_push_i ?
          {refold[Width-2:0], refold[Width-1] ^ restore_taken_i} ^
          (Width'(history_restored[Length-1]) << OutPosition) : refold;
    end
  end

  for (genvar gehl_index = 0; gehl_index < GehlTables; gehl_index++) begin : g_gehl
    localparam int unsigned Length = GehlLengths[gehl_index];
    localparam int unsigned Width = ScIndexWidth;
    localparam int unsigned OutPosition = Length % Width;

    logic [Width-1:0] fold;
    logic [Width-1:0] flipped;
    logic [Width-1:0] pushed;
    logic [Width-1:0] refold;

    assign fold = folds_q.gehl[gehl_index];
    assign flipped = {fold[Width-1:1], fold[0] ^ flip_i};
    assign pushed = {flipped[Width-2:0], flipped[Width-1] ^ push_taken_i} ^
        (Width'(history_flipped[Length-1]) << OutPosition);
    assign folds_next.gehl[gehl_index] = push_i ? pushed : flipped;

    always_comb begin
      refold = '0;
      for (int bit_index = 0; bit_index < Length; bit_index++) begin
        refold[bit_index%Width] ^= history_restored[bit_index];
      end
    end

    assign folds_restore_next.gehl[gehl_index] = restore_push_i ?
        {refold[Width-2:0], refold[Width-1] ^ restore_taken_i} ^
        (Width'(history_restored[Length-1]) << OutPosition) : refold;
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
      history_q <= restore_i ? history_restore_next : history_next;
      path_q    <= restore_i ? path_restore_next : path_next;
      count_q   <= restore_i ? count_restore_next : count_next;
      folds_q   <= restore_i ? folds_restore_next : folds_next;
    end
  end

  // OUTPUTS
  assign folds_o   = folds_next;
  assign path_o    = path_next[PathLength-1:0];
  assign count_o   = count_next;
  assign count_q_o = count_q;

endmodule
