// Prefetch buffer: fully associative lines filled by prefetch and walk misses.
module sav_icache_pb
  import sav_pkg::*;
#(
    parameter  int unsigned PbLines      = DefaultPbLines,
    parameter  int unsigned ComparePorts = 2,
    parameter  int unsigned FtqDepth     = DefaultFtqDepth,
    localparam int unsigned SlotWidth    = (PbLines > 1) ? $clog2(PbLines) : 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  block_id_t                                     lookup_pb_read_id_i,
    // compares of the lookup slots, port 0 is the second stage of the main slot
    input  line_addr_t  [ComparePorts-1:0]                lookup_pb_compare_line_i,
    output logic        [ComparePorts-1:0]                pb_lookup_hit_o,
    output logic        [ComparePorts-1:0][SlotWidth-1:0] pb_lookup_hit_slot_o,
    // slots that the lookup's first stage compares equal, for the room decision
    input  logic        [     PbLines-1:0]                lookup_pb_match_next_i,
    // fetch hit on port 0 asks for a promotion
    input  logic                                          lookup_pb_promote_i,
    input  logic                                          lookup_pb_join_i,
    // snoop invalidation on port 0 and fence.i
    input  logic                                          lookup_pb_invalidate_i,
    input  logic                                          lookup_pb_clear_i,
    // unread marks cleared by a redirect or resteer, set again by a probe hit on port 1
    input  logic                                          lookup_pb_unmark_i,
    input  logic                                          lookup_pb_renew_i,
    input  block_id_t                                     lookup_pb_probe_block_i,
    // line entering from a retiring MSHR
    input  logic                                          fill_pb_insert_i,
    input  logic                                          fill_pb_insert_keep_i,
    input  logic                                          fill_pb_insert_prefetch_i,
    input  logic                                          fill_pb_insert_unread_i,
    input  block_id_t                                     fill_pb_insert_block_i,
    input  line_addr_t                                    fill_pb_insert_line_i,
    input  chunk_data_t [             1:0]                fill_pb_insert_data_i,
    // line leaving on promotion
    input  logic                                          fill_pb_remove_i,
    input  logic        [   SlotWidth-1:0]                fill_pb_remove_slot_i,
    // data reads of a lookup hit and of a promotion
    input  logic        [   SlotWidth-1:0]                lookup_pb_read_slot_i,
    output chunk_data_t [             1:0]                pb_lookup_read_data_o,
    input  logic        [   SlotWidth-1:0]                fill_pb_read_slot_i,
    output chunk_data_t [             1:0]                pb_fill_read_data_o,
    // state
    output logic        [     PbLines-1:0]                pb_valid_o,
    output line_addr_t  [     PbLines-1:0]                pb_line_o,
    output logic        [     PbLines-1:0]                pb_promote_o,
    output logic        [     PbLines-1:0]                pb_prefetched_o,
    output logic        [     PbLines-1:0]                pb_unread_o,
    output block_id_t   [     PbLines-1:0]                pb_block_o,
    output logic                                          pb_no_room_o,
    output logic                                          icache_pfe_pb_full_o
);

  // SLOT STATE
  logic       [     PbLines-1:0]              valid_q;
  line_addr_t [     PbLines-1:0]              line_q;
  logic       [     PbLines-1:0]              unread_q;  // prefetched, not yet read by fetch
  block_id_t  [     PbLines-1:0]              block_q;  // block that listed the unread line
  logic       [     PbLines-1:0]              prefetched_q;  // filled by a prefetch MSHR
  logic       [     PbLines-1:0]              promote_q;
  logic       [     PbLines-1:0][PbLines-1:0] older_q;  // row slot older than column slot

  // LINE COMPARE
  logic       [ComparePorts-1:0][PbLines-1:0] compare_hit;

  always_comb begin
    pb_lookup_hit_slot_o = '0;
    for (int unsigned port = 0; port < ComparePorts; port++) begin
      for (int unsigned slot = 0; slot < PbLines; slot++) begin
        compare_hit[port][slot] = valid_q[slot] && (line_q[slot] == lookup_pb_compare_line_i[port]);
        if (compare_hit[port][slot]) begin
          pb_lookup_hit_slot_o[port] = pb_lookup_hit_slot_o[port] | SlotWidth'(slot);
        end
      end
      pb_lookup_hit_o[port] = |compare_hit[port];
    end
  end

  // INSERT SLOT
  // A free slot is taken first, otherwise the oldest line that fetch has read,
  // that a walk brought or whose block fetch has left. A line that fetch has
  // read keeps its slot until its promotion moves it, including in the cycle
  // of the hit, because the line is in no other holder until then. A line
  // never comes in while no slot can take it, because it is then installed in
  // the array.
  // The slot of any lookup in its compare stage is kept, not only that of a
  // fetch hit that will promote it, because the room decision steers the line
  // move that every lookup compares against and cannot wait for the lookup's
  // own decision. Those slots are registered from the lookup's first stage,
  // so the decision starts from flops, and a slot that took a line in the last
  // cycle counts as compared as well, because the first stage saw it before.
  logic [  PbLines-1:0] promoting_q;
  logic [  PbLines-1:0] inserted_q;
  logic                 free_found;
  logic [SlotWidth-1:0] free_slot;
  logic [  PbLines-1:0] read_line;
  logic [SlotWidth-1:0] read_slot;
  logic [SlotWidth-1:0] insert_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promoting_q <= '0;
      inserted_q  <= '0;
    end else begin
      promoting_q <= lookup_pb_match_next_i;
      inserted_q  <= fill_pb_insert_i ? (PbLines'(1) << insert_slot) : '0;
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    read_slot  = '0;
    read_line  = valid_q & ~unread_q & ~promote_q & ~promoting_q & ~inserted_q;
    for (int unsigned slot = 0; slot < PbLines; slot++) begin
      if (!valid_q[slot] && !free_found) begin
        free_found = 1'b1;
        free_slot  = SlotWidth'(slot);
      end
      if (read_line[slot] && (&(older_q[slot] | ~read_line | (PbLines'(1) << slot)))) begin
        read_slot = SlotWidth'(slot);
      end
    end
    insert_slot = free_found ? free_slot : read_slot;
  end

  // CONTROL UPDATE
  // A fetch that joins the MSHR of the line coming in promotes it like a hit. A probe keeps
  // the mark of a later block, which fetch reads after the probe's own.
  logic      insert_joined;
  logic      insert_left;
  block_id_t probe_distance;

  assign insert_left = fetch_left_block(fill_pb_insert_block_i, lookup_pb_read_id_i, FtqDepth);
  assign probe_distance = block_distance(lookup_pb_probe_block_i, lookup_pb_read_id_i, FtqDepth);

  assign insert_joined = lookup_pb_join_i && (fill_pb_insert_line_i == lookup_pb_compare_line_i[0]);

  for (genvar slot = 0; slot < PbLines; slot++) begin : g_slot
    logic      insert_here;
    logic      remove_here;
    block_id_t mark_distance;
    logic      mark_left;
    logic      mark_later;

    assign insert_here = fill_pb_insert_i && (insert_slot == SlotWidth'(slot));
    assign remove_here = fill_pb_remove_i && (fill_pb_remove_slot_i == SlotWidth'(slot));
    assign mark_distance = block_distance(block_q[slot], lookup_pb_read_id_i, FtqDepth);
    assign mark_left = fetch_left_block(block_q[slot], lookup_pb_read_id_i, FtqDepth);
    assign mark_later = unread_q[slot] && !mark_left && (mark_distance > probe_distance);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[slot]   <= 1'b0;
        line_q[slot]    <= '0;
        unread_q[slot]  <= 1'b0;
        block_q[slot]   <= '0;
        prefetched_q[slot] <= 1'b0;
        promote_q[slot] <= 1'b0;
        older_q[slot]   <= '0;
      end else begin
        if (lookup_pb_clear_i) begin
          valid_q[slot]   <= 1'b0;
          promote_q[slot] <= 1'b0;
        end else if (insert_here) begin
          valid_q[slot]      <= fill_pb_insert_keep_i;
          line_q[slot]       <= fill_pb_insert_line_i;
          unread_q[slot]     <= fill_pb_insert_unread_i && !insert_joined && !insert_left;
          block_q[slot]      <= fill_pb_insert_block_i;
          prefetched_q[slot] <= fill_pb_insert_prefetch_i;
          promote_q[slot]    <= insert_joined;
        end else if (remove_here || (lookup_pb_invalidate_i && compare_hit[0][slot])) begin
          valid_q[slot]   <= 1'b0;
          promote_q[slot] <= 1'b0;
        end else if (lookup_pb_promote_i && compare_hit[0][slot]) begin
          unread_q[slot]  <= 1'b0;
          promote_q[slot] <= 1'b1;
        end else if (lookup_pb_renew_i && compare_hit[1][slot] && prefetched_q[slot] &&
                     !promote_q[slot]) begin
          unread_q[slot] <= 1'b1;
          if (!mark_later) begin
            block_q[slot] <= lookup_pb_probe_block_i;
          end
        end else if (mark_left) begin
          unread_q[slot] <= 1'b0;
        end
        // Wrong-path lines must not hold prefetch back after a redirect or resteer.
        if (lookup_pb_unmark_i) begin
          unread_q[slot] <= 1'b0;
        end
        if (insert_here) begin
          older_q[slot] <= '0;
        end else if (fill_pb_insert_i) begin
          older_q[slot][insert_slot] <= 1'b1;
        end
      end
    end
  end

  // LINE DATA
  sav_ram_2r1w #(
      .Depth    (PbLines),
      .Parts    (2),
      .PartWidth(ChunkWidth)
  ) u_data (
      .clk_i        (clk_i),
      .write_i      (fill_pb_insert_i),
      .write_addr_i (insert_slot),
      .write_parts_i(2'b11),
      .wdata_i      (fill_pb_insert_data_i),
      .read_a_addr_i(lookup_pb_read_slot_i),
      .rdata_a_o    (pb_lookup_read_data_o),
      .read_b_addr_i(fill_pb_read_slot_i),
      .rdata_b_o    (pb_fill_read_data_o)
  );

  // CAPACITY
  logic all_unread;
  logic full_q;

  assign all_unread = &(valid_q & unread_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= all_unread;
    end
  end

  assign pb_valid_o           = valid_q;
  assign pb_line_o            = line_q;
  assign pb_promote_o         = promote_q;
  assign pb_prefetched_o      = prefetched_q;
  assign pb_unread_o          = unread_q;
  assign pb_block_o           = block_q;
  assign pb_no_room_o         = &valid_q && (read_line == '0);
  assign icache_pfe_pb_full_o = full_q;

endmodule
