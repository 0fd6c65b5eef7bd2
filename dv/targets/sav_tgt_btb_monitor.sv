// Passive record of every BTB write, FIFO push and FIFO promotion at the BTB ports.
module sav_tgt_btb_monitor
  import sav_pkg::*;
  import sav_bpu_pkg::*;
  import sav_tgt_btb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      lookup_valid_i,
    input logic                      lookup_ready_i,
    input vaddr_t                    lookup_start_i,
    input logic                      fifo_hit_i,
    input logic                      accept_i,
    input logic                      write_valid_i,
    input btb_write_t                write_i,
    input logic                      write_ready_i,
    input logic                      fifo_push_valid_i,
    input vaddr_t                    fifo_push_start_i,
    input btb_entry_t                fifo_push_entry_i,
    input logic       [VpnWidth-1:0] fifo_push_target_page_i
);

  localparam int unsigned FifoPointerWidth = $clog2(BtbFifoEntries);

  longint unsigned                        cycle = 0;
  bit                                     b1_valid = 1'b0;
  vaddr_t                                 b1_start;

  // FIFO MODEL
  // The slots follow the push rule of the BTB: a start already held is refreshed in place,
  // otherwise the oldest slot is replaced.
  bit                                     slot_valid      [BtbFifoEntries];
  vaddr_t                                 slot_start      [BtbFifoEntries];
  entry_life_t                            slot_life       [BtbFifoEntries];
  logic            [FifoPointerWidth-1:0] pointer = '0;

  function automatic int find_slot(vaddr_t start);
    for (int i = 0; i < BtbFifoEntries; i++) begin
      if (slot_valid[i] && slot_start[i] == start) return i;
    end
    return -1;
  endfunction

  function automatic void push_fifo(vaddr_t start, entry_life_t life);
    int slot = find_slot(start);
    fifo_pushes++;
    if (slot < 0) begin
      slot = int'(pointer);
      pointer = pointer + FifoPointerWidth'(1);
      if (slot_valid[slot]) begin
        fifo_overwrites++;
        close_life(fifo_lives, slot_start[slot], cycle);
      end
    end
    slot_valid[slot] = 1'b1;
    slot_start[slot] = start;
    slot_life[slot]  = life;
    open_life(fifo_lives, start, life);
  endfunction

  // A hit on a FIFO slot writes it into the BTB when the write port is free.
  function automatic void promote(vaddr_t start);
    int slot = find_slot(start);
    entry_life_t life;
    if (slot < 0) return;
    life = slot_life[slot];
    life.from_cycle = cycle;
    life.until_cycle = Open;
    life.source = SOURCE_PROMOTE;
    promotions++;
    open_life(btb_lives, start, life);
    close_life(fifo_lives, start, cycle);
    slot_valid[slot] = 1'b0;
  endfunction

  initial begin
    foreach (slot_valid[i]) slot_valid[i] = 1'b0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // BTB WRITE PORT
      // A write that meets a full queue is dropped, and an install waits for it.
      if (write_valid_i && write_ready_i) begin
        if (write_i.entry.valid) begin
          btb_writes++;
          open_life(btb_lives, write_i.start, decode_entry(
                    write_i.start,
                    write_i.entry,
                    write_i.target_page,
                    cycle,
                    write_i.install ? SOURCE_WALK : SOURCE_TRAIN
                    ));
        end else begin
          btb_invalidations++;
          close_life(btb_lives, write_i.start, cycle);
        end
      end

      // FIFO PUSH AND PROMOTION
      if (b1_valid && fifo_hit_i && accept_i && !write_valid_i && write_ready_i) promote(b1_start);
      if (fifo_push_valid_i)
        push_fifo(fifo_push_start_i, decode_entry(
                  fifo_push_start_i, fifo_push_entry_i, fifo_push_target_page_i, cycle, SOURCE_FIFO
                  ));
      b1_valid = lookup_valid_i && lookup_ready_i;
      b1_start = lookup_start_i;
    end else begin
      b1_valid = 1'b0;
    end
    cycle++;
  end

endmodule
