// Predecoder testbench: every line of the objdump-derived programs, from carries and starts.
module tb_predec;
  import sav_pkg::*;

  localparam int unsigned MaxLines = 2048;
  localparam int unsigned Records = ParcelsPerLine + 1;
  localparam int unsigned MetaWidth = 80;
  localparam int unsigned RecordWidth = 64;
  localparam int unsigned RandomStarts = 3;
  localparam int unsigned WatchdogCycles = 400_000;

  // DUT
  logic          clk;
  logic          rst_n;
  logic          predec_valid;
  predec_chunk_t predec_chunk;
  logic          result_valid;
  predec_line_t  result_line;

  sav_predec dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .bpu_predec_valid_i(predec_valid),
      .bpu_predec_chunk_i(predec_chunk),
      .predec_bpu_valid_o(result_valid),
      .predec_bpu_line_o (result_line)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST INPUTS
  logic         [  LineWidth-1:0] line_image         [        MaxLines];
  logic         [  MetaWidth-1:0] line_meta          [        MaxLines];
  logic         [RecordWidth-1:0] line_record        [MaxLines*Records];
  logic         [           31:0] line_count_mem     [               1];
  int unsigned                    line_count;

  predec_line_t                   expected_queue     [               $];
  vaddr_t                         line_va_queue      [               $];
  int unsigned                    checked;
  int unsigned                    errors;
  int unsigned                    cycle;
  int unsigned                    carry_lines;
  int unsigned                    straddle_out_lines;
  int unsigned                    far_targets;

  function automatic vaddr_t line_va(int unsigned line);
    return line_meta[line][MetaWidth-16-1:17];
  endfunction

  // Full target as the walk forms it: the page of the instruction plus the page delta.
  function automatic vaddr_t full_target(vaddr_t pc, br_type_e branch_type, target_offset_t offset,
                                         page_delta_t delta);
    vpn_t page;
    if (branch_type != BR_COND && branch_type != BR_JUMP && branch_type != BR_CALL) return '0;
    page = pc[VaddrWidth-1:PageOffsetWidth] + VpnWidth'(signed'(delta));
    return {page, offset, 1'b0};
  endfunction

  // EXPECTED RESULT
  // Records hold the full target from the listing and its page delta.
  function automatic predec_line_t expected_line(
      int unsigned line, logic carry_mode, int unsigned start, logic [WalkIdWidth-1:0] walk_id);
    predec_line_t                   result;
    logic         [RecordWidth-1:0] item;
    result         = '0;
    result.walk_id = walk_id;
    for (int unsigned parcel = 0; parcel < ParcelsPerLine; parcel++) begin
      item = line_record[line*Records+1+parcel];
      result.branch_type[parcel] = BR_NONE;
      if (parcel >= start && item[52]) begin
        result.inst_32[parcel] = item[51];
        // A 32-bit instruction at parcel 31 is reported by the next line.
        if (!(parcel == ParcelsPerLine - 1 && item[51])) begin
          result.branch_type[parcel]       = br_type_e'(item[50:48]);
          result.target_offset[parcel]     = item[PageOffsetWidth-1:1];
          result.target_page_delta[parcel] = item[63:54];
        end
      end
    end
    item = line_record[line*Records+ParcelsPerLine];
    result.carry_out_valid = item[52] && item[51];
    result.carry_out_parcel = line_image[line][LineWidth-1-:ParcelWidth];
    result.carry_in_branch_type = BR_NONE;
    if (carry_mode) begin
      item                          = line_record[line*Records];
      result.carry_in_used          = 1'b1;
      result.carry_in_branch_type   = br_type_e'(item[50:48]);
      result.carry_in_target_offset = item[PageOffsetWidth-1:1];
      result.carry_in_page_delta    = item[63:54];
    end
    return result;
  endfunction

  // Every direct target of a line record, rebuilt from the expected fields, must be the
  // listing's target, so the record's delta and offset are checked against it.
  function automatic void check_record(int unsigned line);
    logic   [RecordWidth-1:0] item;
    vaddr_t                   pc;
    for (int unsigned index = 0; index < Records; index++) begin
      item = line_record[line*Records+index];
      pc   = line_va(line) + vaddr_t'(2 * index) - vaddr_t'(2);
      if ((index > 0 && !item[52]) || (index == 0 && !line_meta[line][16])) continue;
      if (full_target(
              pc, br_type_e'(item[50:48]), item[PageOffsetWidth-1:1], item[63:54]
          ) !== item[47:0]) begin
        errors++;
        $display("ERROR record of pc %h: target %h, page delta %0d", pc, item[47:0],
                 $signed(item[63:54]));
      end
      if (item[63:54] != '0) far_targets++;
    end
  endfunction

  // STIMULUS
  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      predec_valid = 1'b0;
      predec_chunk = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
    end
  endtask

  task automatic send_chunk(int unsigned line, logic chunk_index, logic carry_mode,
                            int unsigned start, logic [WalkIdWidth-1:0] walk_id);
    @(negedge clk);
    predec_valid              = 1'b1;
    predec_chunk.data         = line_image[line][ChunkWidth*chunk_index+:ChunkWidth];
    predec_chunk.chunk        = chunk_index;
    predec_chunk.page_line    = line_meta[line][17+PageOffsetWidth-1:17+LineOffsetWidth];
    predec_chunk.start_parcel = LineParcelWidth'(start);
    predec_chunk.carry_valid  = carry_mode;
    predec_chunk.carry_parcel = carry_mode ? line_meta[line][15:0] : parcel_t'($urandom);
    predec_chunk.walk_id      = walk_id;
    // chunk 1 brings only its data, so its other fields are scrambled
    if (chunk_index) begin
      predec_chunk.page_line    = page_line_t'($urandom);
      predec_chunk.start_parcel = LineParcelWidth'($urandom);
      predec_chunk.carry_valid  = 1'($urandom);
      predec_chunk.carry_parcel = parcel_t'($urandom);
      predec_chunk.walk_id      = WalkIdWidth'($urandom);
    end
  endtask

  task automatic send_line(int unsigned line, logic carry_mode, int unsigned start);
    logic [WalkIdWidth-1:0] walk_id;
    walk_id = WalkIdWidth'($urandom);
    send_chunk(line, 1'b0, carry_mode, start, walk_id);
    if ($urandom_range(3) == 0) idle($urandom_range(3, 1));
    send_chunk(line, 1'b1, carry_mode, start, walk_id);
    expected_queue.push_back(expected_line(line, carry_mode, start, walk_id));
    line_va_queue.push_back(line_va(line));
    if ($urandom_range(1) == 0) idle($urandom_range(2, 1));
  endtask

  task automatic run_line(int unsigned line);
    logic        [RecordWidth-1:0] item;
    int unsigned                   starts     [$];
    logic                          carry_mode;
    carry_mode = line_meta[line][16];
    carry_lines += carry_mode;
    item = line_record[line*Records+ParcelsPerLine];
    straddle_out_lines += (item[52] && item[51]);

    // from the previous line, or from parcel 0
    send_line(line, carry_mode, 0);

    // from boundaries inside the line
    for (int unsigned parcel = 1; parcel < ParcelsPerLine; parcel++) begin
      item = line_record[line*Records+1+parcel];
      if (item[52]) starts.push_back(parcel);
    end
    for (int unsigned pick = 0; pick < RandomStarts && starts.size() > 0; pick++) begin
      send_line(line, 1'b0, starts[$urandom_range(starts.size()-1)]);
    end

    // an abandoned first chunk is replaced by the next one
    if ($urandom_range(15) == 0) begin
      send_chunk(line, 1'b0, 1'b0, 0, '0);
    end
  endtask

  // CHECKING
  function automatic void compare(predec_line_t actual, predec_line_t expected, vaddr_t va);
    vaddr_t pc;
    if (actual === expected) return;
    errors++;
    $display("ERROR line_va %h walk %0d", va, expected.walk_id);
    if (actual.walk_id !== expected.walk_id) $display("  walk_id got %0d", actual.walk_id);
    if (actual.inst_32 !== expected.inst_32)
      $display("  inst_32    got %b exp %b", actual.inst_32, expected.inst_32);
    for (int parcel = 0; parcel < ParcelsPerLine; parcel++) begin
      pc = va + vaddr_t'(2 * parcel);
      if (actual.branch_type[parcel] !== expected.branch_type[parcel] ||
          actual.target_offset[parcel] !== expected.target_offset[parcel] ||
          actual.target_page_delta[parcel] !== expected.target_page_delta[parcel])
        $display(
            "  parcel %0d type %s target %h exp %s %h",
            parcel,
            actual.branch_type[parcel].name(),
            full_target(
                pc,
                actual.branch_type[parcel],
                actual.target_offset[parcel],
                actual.target_page_delta[parcel]
            ),
            expected.branch_type[parcel].name(),
            full_target(
                pc,
                expected.branch_type[parcel],
                expected.target_offset[parcel],
                expected.target_page_delta[parcel]
            )
        );
    end
    pc = va - vaddr_t'(2);
    if (actual.carry_in_used !== expected.carry_in_used ||
        actual.carry_in_branch_type !== expected.carry_in_branch_type ||
        actual.carry_in_target_offset !== expected.carry_in_target_offset ||
        actual.carry_in_page_delta !== expected.carry_in_page_delta)
      $display(
          "  carry in %b %s %h exp %b %s %h",
          actual.carry_in_used,
          actual.carry_in_branch_type.name(),
          full_target(
              pc,
              actual.carry_in_branch_type,
              actual.carry_in_target_offset,
              actual.carry_in_page_delta
          ),
          expected.carry_in_used,
          expected.carry_in_branch_type.name(),
          full_target(
              pc,
              expected.carry_in_branch_type,
              expected.carry_in_target_offset,
              expected.carry_in_page_delta
          )
      );
    if (actual.carry_out_valid !== expected.carry_out_valid ||
        actual.carry_out_parcel !== expected.carry_out_parcel)
      $display(
          "  carry out %b %h exp %b %h",
          actual.carry_out_valid,
          actual.carry_out_parcel,
          expected.carry_out_valid,
          expected.carry_out_parcel
      );
  endfunction

  always @(negedge clk) begin
    if (rst_n && result_valid) begin
      if (expected_queue.size() == 0) begin
        errors++;
        $display("ERROR unexpected line result");
      end else begin
        compare(result_line, expected_queue.pop_front(), line_va_queue.pop_front());
        checked++;
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL test-predec: watchdog after %0d cycles", cycle);
    end
  end

  // SEQUENCE
  initial begin
    string folder;
    if (!$value$plusargs("data=%s", folder)) $fatal(1, "FAIL test-predec: no +data folder");
    $readmemh({folder, "/count.hex"}, line_count_mem);
    line_count = line_count_mem[0];
    if (line_count == 0 || line_count > MaxLines) begin
      $fatal(1, "FAIL test-predec: line count %0d outside 1..%0d", line_count, MaxLines);
    end
    $readmemh({folder, "/lines.hex"}, line_image, 0, line_count - 1);
    $readmemh({folder, "/meta.hex"}, line_meta, 0, line_count - 1);
    $readmemh({folder, "/expect.hex"}, line_record, 0, line_count * Records - 1);

    checked = 0;
    errors = 0;
    cycle = 0;
    carry_lines = 0;
    straddle_out_lines = 0;
    far_targets = 0;
    for (int unsigned line = 0; line < line_count; line++) check_record(line);
    if (far_targets == 0) begin
      $fatal(1, "FAIL test-predec: no direct target outside its branch's page");
    end
    predec_valid = 1'b0;
    predec_chunk = '0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;

    // every line in order, then in random order
    for (int unsigned line = 0; line < line_count; line++) run_line(line);
    for (int unsigned pass = 0; pass < line_count; pass++) run_line($urandom_range(line_count - 1));

    // reset in mid-traffic: a held first chunk is forgotten
    send_chunk(0, 1'b0, 1'b0, 0, '0);
    @(negedge clk);
    predec_valid = 1'b0;
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    send_line(line_count - 1, line_meta[line_count-1][16], 0);
    idle(4);

    if (expected_queue.size() != 0) begin
      errors++;
      $display("ERROR %0d line results missing", expected_queue.size());
    end
    if (errors != 0 || checked == 0) begin
      $fatal(1, "FAIL test-predec: %0d errors in %0d line results", errors, checked);
    end
    $display(
        "PASS test-predec: %0d lines, %0d line results, %0d with carry in, %0d with carry out, %0d targets in another page",
        line_count, checked, carry_lines, straddle_out_lines, far_targets);
    $finish;
  end

endmodule
