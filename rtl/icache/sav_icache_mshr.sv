// Miss status holding registers with a full line buffer per entry.
module sav_icache_mshr
  import sav_pkg::*;
#(
    parameter  int unsigned MshrCount    = DefaultMshrCount,
    parameter  int unsigned ComparePorts = 2,
    parameter  int unsigned FtqDepth     = DefaultFtqDepth,
    localparam int unsigned IndexWidth   = (MshrCount > 1) ? $clog2(MshrCount) : 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  block_id_t                                      lookup_mshr_read_id_i,
    // allocation from the lookup pipeline
    input  logic                                           lookup_mshr_alloc_valid_i,
    input  line_addr_t                                     lookup_mshr_alloc_line_i,
    input  logic                                           lookup_mshr_alloc_chunk_i,
    input  logic                                           lookup_mshr_alloc_demand_i,
    input  logic                                           lookup_mshr_alloc_walk_i,
    input  logic                                           lookup_mshr_alloc_prefetch_i,
    input  logic                                           lookup_mshr_alloc_fresh_i,
    output logic                                           mshr_lookup_alloc_ready_o,
    output logic        [  IndexWidth-1:0]                 mshr_lookup_alloc_index_o,
    // requester joining an entry
    input  logic                                           lookup_mshr_join_valid_i,
    input  logic        [  IndexWidth-1:0]                 lookup_mshr_join_index_i,
    input  logic                                           lookup_mshr_join_demand_i,
    input  logic                                           lookup_mshr_join_walk_i,
    // compares of the lookup slots, port 0 is the second stage of the main slot
    input  line_addr_t  [ComparePorts-1:0]                 lookup_mshr_compare_line_i,
    output logic        [ComparePorts-1:0]                 mshr_lookup_hit_o,
    output logic        [ComparePorts-1:0][IndexWidth-1:0] mshr_lookup_hit_index_o,
    // poison
    input  logic                                           lookup_mshr_poison_hit_i,
    input  logic                                           lookup_mshr_poison_all_i,
    // path marks of prefetch entries, renewed by a probe hit on port 1
    input  logic                                           lookup_mshr_flush_i,
    input  logic                                           lookup_mshr_renew_i,
    input  block_id_t                                      lookup_mshr_probe_block_i,
    // beats from the fill path
    input  logic                                           fill_mshr_beat_valid_i,
    input  logic        [  IndexWidth-1:0]                 fill_mshr_beat_index_i,
    input  logic                                           fill_mshr_beat_chunk_i,
    input  chunk_data_t                                    fill_mshr_beat_data_i,
    input  logic                                           fill_mshr_beat_error_i,
    // retirement
    input  logic                                           fill_mshr_free_valid_i,
    input  logic        [  IndexWidth-1:0]                 fill_mshr_free_index_i,
    // line buffer reads of a lookup join and of a retirement
    input  logic        [  IndexWidth-1:0]                 lookup_mshr_read_index_i,
    output chunk_data_t [             1:0]                 mshr_lookup_read_data_o,
    input  logic        [  IndexWidth-1:0]                 fill_mshr_read_index_i,
    output chunk_data_t [             1:0]                 mshr_fill_read_data_o,
    // entry state
    output logic        [   MshrCount-1:0]                 mshr_valid_o,
    output line_addr_t  [   MshrCount-1:0]                 mshr_line_o,
    output logic        [   MshrCount-1:0]                 mshr_chunk_o,
    output logic        [   MshrCount-1:0]                 mshr_demand_o,
    output logic        [   MshrCount-1:0]                 mshr_walk_o,
    output logic        [   MshrCount-1:0]                 mshr_array_o,
    output logic        [   MshrCount-1:0]                 mshr_prefetch_o,
    output logic        [   MshrCount-1:0]                 mshr_fresh_o,
    output block_id_t   [   MshrCount-1:0]                 mshr_block_o,
    output logic        [   MshrCount-1:0]                 mshr_poison_o,
    output logic        [   MshrCount-1:0]                 mshr_error_o,
    output logic        [   MshrCount-1:0][           1:0] mshr_received_o
);

  // ENTRY STATE
  logic       [ MshrCount-1:0]      valid_q;
  line_addr_t [ MshrCount-1:0]      line_q;
  logic       [ MshrCount-1:0]      chunk_q;  // requested chunk, first beat of the wrap
  logic       [ MshrCount-1:0]      demand_q;
  logic       [ MshrCount-1:0]      walk_q;
  logic       [ MshrCount-1:0]      prefetch_q;
  logic       [ MshrCount-1:0]      fresh_q;  // prefetch of the present path
  block_id_t  [ MshrCount-1:0]      block_q;  // block of the probe that set fresh_q
  logic       [ MshrCount-1:0]      poison_q;
  logic       [ MshrCount-1:0]      error_q;
  logic       [ MshrCount-1:0][1:0] received_q;

  // FREE ENTRY SELECT
  logic                             free_found;
  logic       [IndexWidth-1:0]      free_index;

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      if (!valid_q[entry] && !free_found) begin
        free_found = 1'b1;
        free_index = IndexWidth'(entry);
      end
    end
  end

  assign mshr_lookup_alloc_ready_o = free_found;
  assign mshr_lookup_alloc_index_o = free_index;

  // LINE COMPARE
  logic [ComparePorts-1:0][MshrCount-1:0] compare_hit;

  always_comb begin
    mshr_lookup_hit_index_o = '0;
    for (int unsigned port = 0; port < ComparePorts; port++) begin
      for (int unsigned entry = 0; entry < MshrCount; entry++) begin
        compare_hit[port][entry] = valid_q[entry] &&
            (line_q[entry] == lookup_mshr_compare_line_i[port]);
        if (compare_hit[port][entry]) begin
          mshr_lookup_hit_index_o[port] = mshr_lookup_hit_index_o[port] | IndexWidth'(entry);
        end
      end
      mshr_lookup_hit_o[port] = |compare_hit[port];
    end
  end

  // CONTROL UPDATE
  // A probe keeps the mark of a later block, which fetch reads after the probe's own.
  block_id_t probe_distance;

  assign probe_distance = block_distance(
      lookup_mshr_probe_block_i, lookup_mshr_read_id_i, FtqDepth
  );

  for (genvar entry = 0; entry < MshrCount; entry++) begin : g_entry
    logic      alloc_here;
    logic      join_here;
    logic      beat_here;
    logic      free_here;
    block_id_t mark_distance;
    logic      mark_left;
    logic      mark_later;

    assign alloc_here = lookup_mshr_alloc_valid_i && (free_index == IndexWidth'(entry));
    assign join_here = lookup_mshr_join_valid_i && (lookup_mshr_join_index_i == IndexWidth'(entry));
    assign beat_here = fill_mshr_beat_valid_i && (fill_mshr_beat_index_i == IndexWidth'(entry));
    assign free_here = fill_mshr_free_valid_i && (fill_mshr_free_index_i == IndexWidth'(entry));
    assign mark_distance = block_distance(block_q[entry], lookup_mshr_read_id_i, FtqDepth);
    assign mark_left = fetch_left_block(block_q[entry], lookup_mshr_read_id_i, FtqDepth);
    assign mark_later = fresh_q[entry] && !mark_left && (mark_distance > probe_distance);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]    <= 1'b0;
        line_q[entry]     <= '0;
        chunk_q[entry]    <= 1'b0;
        demand_q[entry]   <= 1'b0;
        walk_q[entry]     <= 1'b0;
        prefetch_q[entry] <= 1'b0;
        fresh_q[entry]    <= 1'b0;
        block_q[entry]    <= '0;
        poison_q[entry]   <= 1'b0;
        error_q[entry]    <= 1'b0;
        received_q[entry] <= '0;
      end else if (alloc_here) begin
        valid_q[entry]    <= 1'b1;
        line_q[entry]     <= lookup_mshr_alloc_line_i;
        chunk_q[entry]    <= lookup_mshr_alloc_chunk_i;
        demand_q[entry]   <= lookup_mshr_alloc_demand_i;
        walk_q[entry]     <= lookup_mshr_alloc_walk_i;
        prefetch_q[entry] <= lookup_mshr_alloc_prefetch_i;
        fresh_q[entry]    <= lookup_mshr_alloc_fresh_i;
        block_q[entry]    <= lookup_mshr_probe_block_i;
        poison_q[entry]   <= lookup_mshr_poison_all_i;
        error_q[entry]    <= 1'b0;
        received_q[entry] <= '0;
      end else if (free_here) begin
        valid_q[entry] <= 1'b0;
      end else begin
        if (join_here) begin
          demand_q[entry] <= demand_q[entry] | lookup_mshr_join_demand_i;
          walk_q[entry]   <= walk_q[entry] | lookup_mshr_join_walk_i;
        end
        if (lookup_mshr_poison_all_i || (lookup_mshr_poison_hit_i && compare_hit[0][entry])) begin
          poison_q[entry] <= valid_q[entry];
        end
        // A line whose block fetch has left while it was in flight enters the PB unmarked.
        if (lookup_mshr_flush_i) begin
          fresh_q[entry] <= 1'b0;
        end else if (lookup_mshr_renew_i && compare_hit[1][entry]) begin
          fresh_q[entry] <= prefetch_q[entry];
          if (!mark_later) begin
            block_q[entry] <= lookup_mshr_probe_block_i;
          end
        end else if (mark_left) begin
          fresh_q[entry] <= 1'b0;
        end
        if (beat_here) begin
          received_q[entry][fill_mshr_beat_chunk_i] <= 1'b1;
          error_q[entry] <= error_q[entry] | fill_mshr_beat_error_i;
        end
      end
    end
  end

  // LINE BUFFERS
  sav_ram_2r1w #(
      .Depth    (MshrCount),
      .Parts    (2),
      .PartWidth(ChunkWidth)
  ) u_buffer (
      .clk_i        (clk_i),
      .write_i      (fill_mshr_beat_valid_i),
      .write_addr_i (fill_mshr_beat_index_i),
      .write_parts_i({fill_mshr_beat_chunk_i, !fill_mshr_beat_chunk_i}),
      .wdata_i      ({2{fill_mshr_beat_data_i}}),
      .read_a_addr_i(lookup_mshr_read_index_i),
      .rdata_a_o    (mshr_lookup_read_data_o),
      .read_b_addr_i(fill_mshr_read_index_i),
      .rdata_b_o    (mshr_fill_read_data_o)
  );

  assign mshr_valid_o    = valid_q;
  assign mshr_line_o     = line_q;
  assign mshr_chunk_o    = chunk_q;
  assign mshr_demand_o   = demand_q;
  assign mshr_walk_o     = walk_q;
  // A demand or a walk read the line next, so it goes to the array.
  assign mshr_array_o    = demand_q | walk_q;
  assign mshr_prefetch_o = prefetch_q;
  assign mshr_fresh_o    = fresh_q;
  assign mshr_block_o    = block_q;
  assign mshr_poison_o   = poison_q;
  assign mshr_error_o    = error_q;
  assign mshr_received_o = received_q;

endmodule
