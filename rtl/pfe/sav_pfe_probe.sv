// Prefetch job queue: turns translated page jobs into one line probe per cycle.
module sav_pfe_probe
  import sav_pkg::*;
#(
    parameter int unsigned JobDepth = 4,
    parameter int unsigned FtqDepth = DefaultFtqDepth,
    localparam int unsigned JobIndexWidth = $clog2(JobDepth),
    localparam int unsigned LineIndexWidth = PageOffsetWidth - LineOffsetWidth
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  logic                                   restart_i,          // queue only, probe kept
    input  logic                                   enable_i,
    input  logic              [ ThrottleWidth-1:0] depth_i,
    input  logic                                   walk_active_i,
    input  block_id_t                              read_id_i,
    // job push
    input  logic                                   job_push_i,
    input  logic                                   job_translated_i,
    input  ppn_t                                   job_ppn_i,
    input  logic              [LineIndexWidth-1:0] job_first_i,
    input  logic              [LineIndexWidth-1:0] job_last_i,
    input  logic                                   job_throttled_i,
    input  logic              [ ThrottleWidth-1:0] job_step_i,
    input  block_id_t                              job_block_i,
    output logic                                   job_space_o,
    output logic              [ JobIndexWidth-1:0] job_tail_o,
    // translation answers
    input  logic                                   resolve_valid_i,
    input  logic              [ JobIndexWidth-1:0] resolve_index_i,
    input  logic                                   resolve_hit_i,
    input  ppn_t                                   resolve_ppn_i,
    // probe port
    input  logic                                   pb_full_i,
    output logic                                   probe_valid_o,
    output icache_probe_req_t                      probe_o,
    input  logic                                   probe_ready_i,
    output logic                                   probe_throttled_o,
    output logic                                   taken_valid_o,
    output block_id_t                              taken_block_o,
    output logic                                   abandoned_o,
    output logic                                   issued_o
);

  localparam int unsigned JobCountWidth = $clog2(JobDepth + 1);

  typedef logic [LineIndexWidth-1:0] line_index_t;

  typedef enum logic [1:0] {
    JOB_WAIT,
    JOB_READY,
    JOB_DROP
  } job_state_e;

  typedef struct packed {
    ppn_t                     ppn;
    line_index_t              first;
    line_index_t              last;
    logic [ThrottleWidth-1:0] step;   // line number after the walk start
    block_id_t                block;
  } job_t;

  // JOB QUEUE
  job_t        [     JobDepth-1:0] job_q;
  job_state_e  [     JobDepth-1:0] state_q;
  logic        [     JobDepth-1:0] throttled_q;  // job of the throttled sequence
  logic        [     JobDepth-1:0] expired_q;  // throttled job whose walk has ended
  logic        [     JobDepth-1:0] fresh_q;  // fetch has not left the job's block
  logic        [JobIndexWidth-1:0] head_q;
  logic        [JobIndexWidth-1:0] tail_q;
  logic        [JobCountWidth-1:0] count_q;
  job_t                            head;
  logic                            head_throttled;
  logic                            present;
  logic                            head_ready;
  logic                            head_fresh;
  logic                            pop;

  // LINE CURSOR
  logic                            cursor_started_q;
  line_index_t                     cursor_q;
  line_index_t                     cursor;
  logic                            cursor_end;
  line_addr_t                      cursor_line;

  // PROBE REGISTER
  logic                            probe_valid_q;
  line_addr_t                      probe_line_q;
  logic                            probe_throttled_q;
  block_id_t                       probe_block_q;
  logic                            probe_fresh_q;
  logic                            probe_current_q;  // loaded since the last restart
  logic                            offered_q;
  logic                            last_valid_q;
  line_addr_t                      last_line_q;
  logic                            slot_free;
  logic                            repeat_line;
  logic                            step_allowed;
  logic                            line_loads;
  logic                            line_go;
  logic                            load;
  logic                            accept;
  logic                            issued_q;

  // HEAD JOB
  assign head = job_q[head_q];
  assign head_throttled = throttled_q[head_q];
  assign present = (count_q != '0);
  assign head_ready = present && (state_q[head_q] == JOB_READY) && enable_i;
  assign head_fresh = fresh_q[head_q] && !fetch_left_block(head.block, read_id_i, FtqDepth);

  assign cursor = cursor_started_q ? cursor_q : head.first;
  assign cursor_line = {head.ppn, cursor};
  // The page end also closes a job, so a malformed range cannot run past its page.
  assign cursor_end = (cursor == head.last) || (&cursor);

  // LINE SELECTION
  // A block line equal to the last block line listed is passed over, and a throttled line
  // beyond the current depth is dropped. Neither needs the probe register. Throttled lines
  // are left out of the repeat compare, so a walk between two blocks that share a line does
  // not change which of their lines are probed.
  // A throttled line still queued when its walk ends is dropped as well. Held behind a full
  // PB it would otherwise be probed during a later walk, on top of that walk's own lines.
  assign accept = probe_valid_o && probe_ready_i;
  assign slot_free = !probe_valid_q || probe_ready_i;
  assign repeat_line = !head_throttled && last_valid_q && (cursor_line == last_line_q);
  assign step_allowed = !head_throttled ||
      (walk_active_i && !expired_q[head_q] && (head.step <= depth_i));
  assign line_loads = step_allowed && !repeat_line;
  assign line_go = head_ready && !restart_i && (!line_loads || (slot_free && !pb_full_i));
  assign load = line_go && line_loads;
  assign pop = present && (((state_q[head_q] == JOB_DROP) && enable_i) || (line_go && cursor_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_started_q <= 1'b0;
    end else if (flush_i || restart_i || line_go) begin
      cursor_started_q <= !flush_i && !restart_i && !cursor_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_go) begin
      cursor_q <= cursor + 1'b1;
    end
  end

  // QUEUE POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i || restart_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (job_push_i) begin
        tail_q <= (tail_q == JobIndexWidth'(JobDepth - 1)) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == JobIndexWidth'(JobDepth - 1)) ? '0 : head_q + 1'b1;
      end
      if (job_push_i != pop) begin
        count_q <= job_push_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign job_space_o = (count_q != JobCountWidth'(JobDepth));
  assign job_tail_o  = tail_q;

  // JOB STATE
  // An answer can only reach a waiting job, because the job stays queued until it is answered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {JobDepth{JOB_WAIT}};
    end else begin
      if (resolve_valid_i) begin
        state_q[resolve_index_i] <= resolve_hit_i ? JOB_READY : JOB_DROP;
      end
      if (job_push_i) begin
        state_q[tail_q] <= job_translated_i ? JOB_READY : JOB_WAIT;
      end
    end
  end

  // Every throttled job is marked in a cycle with no walk. A new walk is seen only after such
  // a cycle, so no job of an ended walk reaches the next one unmarked. The kind bit is reset
  // apart from the job payload, so a slot never written is never marked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      throttled_q <= '0;
      expired_q   <= '0;
    end else begin
      for (int unsigned index = 0; index < JobDepth; index++) begin
        if (job_push_i && (tail_q == JobIndexWidth'(index))) begin
          throttled_q[index] <= job_throttled_i;
          expired_q[index]   <= 1'b0;
        end else if (!walk_active_i && throttled_q[index]) begin
          expired_q[index] <= 1'b1;
        end
      end
    end
  end

  // BLOCK MARKS
  // A job's lines are read by fetch only while fetch has not left the block that it names.
  // The mark is checked in every cycle, so it ends before the block ID can come round again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      for (int unsigned index = 0; index < JobDepth; index++) begin
        if (job_push_i && (tail_q == JobIndexWidth'(index))) begin
          fresh_q[index] <= !fetch_left_block(job_block_i, read_id_i, FtqDepth);
        end else if (fetch_left_block(job_q[index].block, read_id_i, FtqDepth)) begin
          fresh_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resolve_valid_i) begin
      job_q[resolve_index_i].ppn <= resolve_ppn_i;
    end
    if (job_push_i) begin
      job_q[tail_q] <= '{
          ppn: job_ppn_i,
          first: job_first_i,
          last: job_last_i,
          step: job_step_i,
          block: job_block_i
      };
    end
  end

  // PROBE REGISTER
  // A restart keeps the offered probe, which stays until taken, but it no longer counts as
  // a probe of the scan.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_valid_q     <= 1'b0;
      probe_throttled_q <= 1'b0;
      probe_fresh_q     <= 1'b0;
      last_valid_q      <= 1'b0;
      probe_current_q   <= 1'b0;
    end else if (flush_i) begin
      probe_valid_q     <= 1'b0;
      probe_throttled_q <= 1'b0;
      probe_fresh_q     <= 1'b0;
      last_valid_q      <= 1'b0;
      probe_current_q   <= 1'b0;
    end else begin
      if (load || accept) begin
        probe_valid_q     <= load;
        probe_throttled_q <= load && head_throttled;
      end
      if (load) begin
        probe_fresh_q <= head_fresh;
      end else if (fetch_left_block(probe_block_q, read_id_i, FtqDepth)) begin
        probe_fresh_q <= 1'b0;
      end
      if (restart_i) begin
        last_valid_q    <= 1'b0;
        probe_current_q <= 1'b0;
      end else if (load) begin
        last_valid_q    <= last_valid_q || !head_throttled;
        probe_current_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      probe_line_q  <= cursor_line;
      probe_block_q <= head.block;
    end
    if (load && !head_throttled) begin
      last_line_q <= cursor_line;
    end
  end

  // Clearing the enable withdraws an offered probe in the same cycle.
  assign probe_valid_o     = probe_valid_q && enable_i;
  assign probe_o           = '{line: probe_line_q, block_id: probe_block_q, fresh: probe_fresh_q};
  assign probe_throttled_o = probe_throttled_q;

  assign taken_valid_o     = accept && probe_current_q && !probe_throttled_q;
  assign taken_block_o     = probe_block_q;

  // EVENTS
  // A withdrawn probe is offered in the cycle of the flush, or was offered and not taken in
  // the cycle before the enable went low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      issued_q  <= accept;
      offered_q <= probe_valid_o && !probe_ready_i;
    end
  end

  assign abandoned_o = probe_valid_q && !accept && (enable_i ? flush_i : offered_q);
  assign issued_o    = issued_q;

endmodule
