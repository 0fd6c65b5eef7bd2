// Formal environment of the sav_tage histories with one tracked checkpoint.
module sav_tage_hist_formal
  import sav_tage_pkg::*;
#(
    parameter bit          FullLengths = 1'b0,
    parameter int unsigned Slack       = 6,
    parameter int unsigned IndexWidth  = 8
) (
    input logic                      clk_i,
    input logic                      push_i,
    input logic                      push_taken_i,
    input logic                      push_path_i,
    input logic                      flip_i,
    input logic                      restore_i,
    input logic [PushCountWidth-1:0] restore_depth_i,
    input logic                      restore_push_i,
    input logic                      restore_taken_i,
    input logic                      restore_path_i,
    input logic                      checkpoint_i,
    input logic                      keep_i
);

  // Short lengths still wrap every fold at least twice.
  localparam int unsigned ShortTableLengths[TaggedTables] = '{3, 5, 8, 11, 13, 17, 20, 23};
  localparam int unsigned ShortGehlLengths[GehlTables] = '{6, 10, 19, 23};
  localparam int unsigned TableLengths[TaggedTables] =
      FullLengths ? HistoryLength : ShortTableLengths;
  localparam int unsigned GehlLengths[GehlTables] = FullLengths ? GehlLength : ShortGehlLengths;
  localparam int unsigned LongestHistory = FullLengths ? MaxHistory : 23;
  localparam int unsigned HistoryWidth = LongestHistory + Slack;
  localparam int unsigned PathWidth = PathLength + Slack;

  typedef logic [LongestHistory-1:0] history_t;
  typedef logic [PathLength-1:0] path_t;
  typedef logic [PushCountWidth-1:0] count_t;

  // RESET
  // Reset is held in the first cycle and released for the rest of the trace.
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // DUT
  folds_t folds;
  path_t  path;
  count_t count;
  count_t count_q;

  sav_tage_hist #(
      .IndexWidth    (IndexWidth),
      .Slack         (Slack),
      .TableLengths  (TableLengths),
      .GehlLengths   (GehlLengths),
      .LongestHistory(LongestHistory)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_i),
      .push_taken_i   (push_taken_i),
      .push_path_i    (push_path_i),
      .flip_i         (flip_i),
      .restore_i      (restore_i),
      .restore_depth_i(restore_depth_i),
      .restore_push_i (restore_push_i),
      .restore_taken_i(restore_taken_i),
      .restore_path_i (restore_path_i),
      .folds_o        (folds),
      .path_o         (path),
      .count_o        (count),
      .count_q_o      (count_q)
  );

  logic   [HistoryWidth-1:0] history_q;
  logic   [   PathWidth-1:0] path_q;
  folds_t                    folds_q;

  assign history_q = u_dut.history_q;
  assign path_q    = u_dut.path_q;
  assign folds_q   = u_dut.folds_q;

  // PROTOCOL
  // The top gates push and flip off in a restore cycle and accepts depths
  // up to Slack only.
  always_comb begin
    if (rst_ni && restore_i) begin
      assume (!push_i && !flip_i);
      assume (restore_depth_i <= count_t'(Slack));
    end
  end

  // FOLD REFERENCE
  // Chunks of W bits, where the design folds bit by bit.
  folds_t folds_expected;

  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_table
    localparam int unsigned Length = TableLengths[table_index];
    localparam int unsigned Widths[3] = '{
        IndexWidth,
        TagWidth[table_index],
        TagWidth[table_index] - 1
    };

    for (genvar kind = 0; kind < 3; kind++) begin : g_kind
      localparam int unsigned Width = Widths[kind];
      localparam int unsigned Chunks = (Length + Width - 1) / Width;

      logic [MaxTagWidth-1:0] folded;

      always_comb begin
        folded = '0;
        for (int chunk = 0; chunk < Chunks; chunk++) begin
          for (int offset = 0; offset < Width; offset++) begin
            if (chunk * Width + offset < Length) begin
              folded[offset] ^= history_q[chunk*Width+offset];
            end
          end
        end
      end

      if (kind == 0) begin : g_index
        assign folds_expected.index[table_index] = MaxIndexWidth'(folded);
      end else if (kind == 1) begin : g_tag_long
        assign folds_expected.tag_long[table_index] = folded;
      end else begin : g_tag_short
        assign folds_expected.tag_short[table_index] = folded;
      end
    end
  end

  for (genvar gehl_index = 0; gehl_index < GehlTables; gehl_index++) begin : g_gehl
    localparam int unsigned Length = GehlLengths[gehl_index];
    localparam int unsigned Chunks = (Length + ScIndexWidth - 1) / ScIndexWidth;

    always_comb begin
      folds_expected.gehl[gehl_index] = '0;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        for (int offset = 0; offset < ScIndexWidth; offset++) begin
          if (chunk * ScIndexWidth + offset < Length) begin
            folds_expected.gehl[gehl_index][offset] ^= history_q[chunk*ScIndexWidth+offset];
          end
        end
      end
    end
  end

  // CHECKPOINT
  // One prediction's P0 values, taken after the flip and push of its cycle.
  // A later flip with no push in between inverts its newest bit too. Its
  // restores come back to it, restores to younger points keep it, and a
  // restore to an older point drops it. Once it falls more than Slack pushes
  // behind, the user may no longer restore it, and it is dropped.
  history_t history_next;
  logic     armed_q;
  logic     armed;
  history_t checkpoint_history_q;
  path_t    checkpoint_path_q;
  count_t   checkpoint_count_q;
  count_t   checkpoint_depth;
  logic     restore_here;
  logic     restore_older;
  logic     check_q;
  history_t expected_history_q;
  path_t    expected_path_q;
  count_t   expected_count_q;

  always_comb begin
    history_next = history_q[LongestHistory-1:0];
    history_next[0] ^= flip_i;
    if (push_i) begin
      history_next = {history_next[LongestHistory-2:0], push_taken_i};
    end
  end

  assign checkpoint_depth = count_q - checkpoint_count_q;
  assign armed = armed_q && (checkpoint_depth <= count_t'(Slack));
  assign restore_here = restore_i && armed && (restore_depth_i == checkpoint_depth);
  assign restore_older = restore_i && (restore_depth_i > checkpoint_depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      check_q <= restore_here;
      if (!armed_q) begin
        armed_q <= checkpoint_i && !restore_i;
      end else begin
        armed_q <= armed && !restore_older && !(restore_here && !keep_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!armed_q && checkpoint_i && !restore_i) begin
      checkpoint_history_q <= history_next;
      checkpoint_path_q    <= path;
      checkpoint_count_q   <= count;
    end else if (flip_i && (checkpoint_depth == '0)) begin
      checkpoint_history_q[0] <= !checkpoint_history_q[0];
    end
    if (restore_here) begin
      expected_history_q <= restore_push_i ?
          {checkpoint_history_q[LongestHistory-2:0], restore_taken_i} : checkpoint_history_q;
      expected_path_q <= restore_push_i ?
          {checkpoint_path_q[PathLength-2:0], restore_path_i} : checkpoint_path_q;
      expected_count_q <= checkpoint_count_q + count_t'(restore_push_i);
    end
  end

  // Where the checkpoint's bits sit now
  history_t history_back;
  path_t    path_back;

  assign history_back = history_t'(history_q >> checkpoint_depth);
  assign path_back    = path_t'(path_q >> checkpoint_depth);

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
`ifndef FORMAL_SKIP_FOLD
      assert (folds_q == folds_expected);
`endif
`ifndef FORMAL_SKIP_RESTORE
      assert (!check_q || ((history_q[LongestHistory-1:0] == expected_history_q) &&
                           (path_q[PathLength-1:0] == expected_path_q) &&
                           (count_q == expected_count_q)));
      assert (!armed || ((history_back == checkpoint_history_q) &&
                         (path_back == checkpoint_path_q)));
`endif
    end
  end

  // REACHABILITY
  // The cover task shows restores at the depths of interest, after a flip
  // of the checkpoint's newest bit and after a restore to a younger point.
  logic flipped_q;
  logic younger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flipped_q <= 1'b0;
      younger_q <= 1'b0;
    end else if (armed) begin
      flipped_q <= flipped_q || (flip_i && (checkpoint_depth == '0));
      younger_q <= younger_q || (restore_i && !restore_here && !restore_older);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (restore_here && (checkpoint_depth == '0));
      cover (restore_here && (checkpoint_depth == count_t'(1)));
      cover (restore_here && (checkpoint_depth == count_t'(Slack)));
      cover (restore_here && flipped_q && (checkpoint_depth != '0));
      cover (restore_here && younger_q && (checkpoint_depth != '0));
    end
  end

endmodule
