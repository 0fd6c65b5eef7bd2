// Back-end model: checks decode packets against the reference stream, redirects and commits.
module sav_tb_backend
  import sav_pkg::*;
  import sav_tb_top_pkg::*;
#(
    parameter int unsigned FtqDepth = DefaultFtqDepth
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       init_done_i,
    output logic                       redirect_valid_o,
    output redirect_t                  redirect_o,
    output logic                       commit_valid_o,
    output commit_t                    commit_o,
    input  logic                       dec_valid_i,
    input  dec_packet_t                dec_packet_i,
    output logic                       dec_ready_o,
    // BTB-miss flag of the latest push into each FTQ slot, from the FTQ push port
    input  logic        [FtqDepth-1:0] ftq_btb_miss_i
);

  typedef enum int {
    MODE_IDLE,       // waiting for init-done
    MODE_RUN,        // comparing delivered instructions
    MODE_WRONG,      // wrong instruction seen, waiting to redirect
    MODE_FENCE,      // fence.i committed, waiting to redirect
    MODE_EXCEPTION,  // fault or injected exception, waiting to redirect
    MODE_DONE        // last instruction committed
  } mode_e;

  // KNOBS
  int unsigned ready_permille = 1000;
  int unsigned redirect_delay = 12;
  int unsigned exception_interval = 0;  // inject an exception every so many commits
  int unsigned stall_limit = 20000;  // cycles without a committed instruction
  bit apply_stores = 1;
  vaddr_t loop_pc = '0;  // branch whose delivery rate is measured
  int unsigned loop_warmup = 200;
  bit trace = 0;  // print packets, redirects and commits
  bit drain_commits = 0;  // hold a redirect until every queued commit update is sent
  bit hold_release = 0;  // hold commit updates and redirects for a cycle the testbench names
  int unsigned hold_limit = 300;  // cycles a hold lasts before updates are sent as usual
  int unsigned hold_blocks = 0;  // with hold_release: redirects held only from this many blocks on
  int unsigned lag_commit_delay = 40;  // cycles from that redirect to the oldest held update
  bit release_burst = 0;  // after a release, send the older held updates, each with a redirect
  int unsigned commit_permille = 1000;  // cycles per thousand in which an update may be sent
  // Exceptions that drop the FTQ tail, each after at least so many commits: right after a
  // redirect, or once held updates have filled the FTQ.
  int unsigned restart_exception_interval = 0;
  int unsigned full_exception_interval = 0;
  int unsigned tail_idle_limit = 30;  // cycles without a packet before a held FTQ gives a block

  // REFERENCE DATA
  stream_entry_t stream[$];
  objdump_branch_t objdump[vaddr_t];
  vpn_t fault_vpn = '0;  // page the MMU model faults until its fault is taken
  bit fault_armed = 1'b0;
  vaddr_t written_lines[vaddr_t];  // lines the program stored to
  bit errored_lines[vaddr_t];  // lines the LLC model answered with an error

  // STATE
  mode_e mode;
  int unsigned stream_index;
  int unsigned countdown;
  bit last_pending;
  delivered_t last_inst;
  int unsigned last_index;
  bit anchor_valid;
  block_id_t anchor_block;
  redirect_t planned;
  vpn_t planned_unfault;
  bit planned_unfault_valid;
  int unsigned exception_index;
  bit exception_index_valid;
  int unsigned commits_since_exception;
  bit boot_pending;
  bit boot_armed_q;  // boot_pending in MODE_IDLE, as the DUT samples it
  bit redirect_valid_q;
  redirect_t redirect_q;
  commit_t commit_queue[$];
  int store_queue[$];
  int unsigned stores_in_flight;
  vaddr_t block_start[block_id_t];  // first committed PC of each block

  // Exception on the FTQ tail
  bit tail_armed;  // commit updates are held until the FTQ is full
  bit tail_redirect_pending;  // the exception is planned and not yet sent
  bit tail_redirect_sent;  // the redirect driven in the current cycle is that exception
  int unsigned restart_delay;  // cycles from a redirect to the exception that follows it
  int unsigned tail_step;  // held updates to send, up to the end of the oldest held block
  int unsigned commits_since_tail;
  bit block_end_delivered;  // the last packet taken ended a block predicted taken
  longint unsigned last_packet_cycle;

  // Held release
  bit release_armed;  // flips when the testbench arms a release
  bit release_taken;  // takes the value of release_armed once that release was driven
  redirect_t release_redirect;
  commit_t release_commit;  // head of the commit queue
  int unsigned hold_age;
  int unsigned flush_commits;  // held updates sent as usual once a hold has run out
  bit flush_redirect;  // the held redirect is sent as usual
  bit lag_pending;  // a redirect after a full FTQ of correct blocks is planned
  bit lag_sent;  // that redirect went out, and a release repeats it
  longint unsigned lag_commit_cycle;  // the oldest held update goes out in this cycle
  bit burst_now;  // the release driven in the current cycle belongs to a burst
  bit burst_tail;  // the kept block's updates that end a burst are being sent
  bit commit_in_burst;  // the update driven in the current cycle ends a burst
  logic release_now;  // the release is driven in the current cycle

  // The testbench arms a release at the falling edge and the model ends it at the rising
  // edge, so each edge drives its own flag.
  assign release_now = (release_armed != release_taken) || burst_now;

  // Packet sequence
  bit seq_valid;
  pc_t seq_pc;
  block_id_t seq_block;
  bit seq_exact;
  bit fault_delivered;

  // STATISTICS
  longint unsigned cycle;
  longint unsigned run_start;
  longint unsigned run_end;
  longint unsigned last_progress;
  int unsigned errors;
  int unsigned packets;
  longint unsigned bytes_delivered;
  longint unsigned bytes_correct;
  longint unsigned bytes_since_reset;
  int unsigned instructions;
  int unsigned redirects;
  int unsigned mispredicts;
  int unsigned mispredict_redirects;
  int unsigned exceptions_kept;
  int unsigned exceptions_dropped;
  int unsigned faults;
  int unsigned faults_upper_half;
  int unsigned access_faults;
  int unsigned fences;
  int unsigned commits_sent;
  int unsigned releases;
  int unsigned hold_timeouts;
  int unsigned lag_redirects;
  int unsigned burst_releases;
  int unsigned tail_exceptions;
  int unsigned tail_steps;
  int unsigned committed_blocks;  // last updates sent since the latest reset
  int unsigned committed_btb_misses;  // of those, blocks pushed with the BTB-miss flag
  int unsigned loop_hits;
  longint unsigned loop_first;
  longint unsigned loop_last;
  bit done;
  bit hung;

  function automatic void fail(string message);
    errors++;
    $display("%0d sav_tb_backend ERROR: %s", cycle, message);
  endfunction

  // Mispredict redirects per 1,000 committed instructions
  function automatic real mpki();
    if (instructions == 0) return 0.0;
    return 1000.0 * real'(mispredict_redirects) / real'(instructions);
  endfunction

  // LOADING
  function automatic void load_stream(string file);
    int fd;
    int count;
    stream_entry_t entry;
    logic [63:0] pc, bits, length, address, size, data;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", file));
      return;
    end
    while (1) begin
      count = $fscanf(fd, "%h %h %h %h %h %h\n", pc, bits, length, address, size, data);
      if (count != 6) break;
      entry.pc = vaddr_t'(pc);
      entry.bits = bits[31:0];
      entry.length = int'(length);
      entry.store_addr = vaddr_t'(address);
      entry.store_size = int'(size);
      entry.store_data = data;
      stream.push_back(entry);
    end
    $fclose(fd);
    if (stream.size() == 0) fail($sformatf("%s holds no instruction", file));
  endfunction

  function automatic void load_objdump(string file);
    int fd;
    objdump_branch_t entry;
    logic [63:0] line, pc, branch_type, compressed, target, bits;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", file));
      return;
    end
    while ($fscanf(
        fd, "%h %h %h %h %h %h\n", line, pc, branch_type, compressed, target, bits
    ) == 6) begin
      entry.branch_type = br_type_e'(branch_type[2:0]);
      entry.compressed = compressed[0];
      entry.target = vaddr_t'(target);
      entry.bits = bits[31:0];
      objdump[vaddr_t'(pc)] = entry;
    end
    $fclose(fd);
  endfunction

  // COMMIT UPDATES
  // Queues the updates of a committed instruction; final marks the end of its block.
  function automatic void emit_updates(delivered_t inst, int unsigned index, bit final_update);
    commit_t  update;
    br_type_e branch_type = classify(inst.bits);
    vaddr_t   next_pc = (index + 1 < stream.size()) ? stream[index+1].pc : '0;
    update = '0;
    update.block_id = inst.block_id;
    update.last = final_update;
    if (branch_type != BR_NONE) begin
      update.branch_valid = 1'b1;
      update.branch_pc = inst.pc;
      update.branch_type = branch_type;
      update.branch_compressed = (inst.length == 2);
      update.taken = (branch_type != BR_COND) || (next_pc != inst.pc + inst.length);
      update.target = update.taken ? next_pc : direct_target(inst.pc, inst.bits);
    end else if (!final_update) begin
      return;
    end
    commit_queue.push_back(update);
  endfunction

  // CHECKS AGAINST OBJDUMP
  function automatic void check_against_objdump(delivered_t inst, br_type_e packet_class);
    br_type_e               expected = classify(inst.bits);
    logic            [31:0] bits = (inst.length == 2) ? {16'd0, inst.bits[15:0]} : inst.bits;
    bit                     listed = objdump.exists(inst.pc);
    objdump_branch_t        entry;

    if (packet_class != expected)
      fail($sformatf(
           "pc %h bits %h: branch_class %s, expected %s",
           inst.pc,
           bits,
           packet_class.name(),
           expected.name()
           ));
    if (listed) entry = objdump[inst.pc];
    if (listed && entry.bits == bits) begin
      if (entry.branch_type != expected)
        fail($sformatf(
             "pc %h: objdump lists %s, the testbench decodes %s",
             inst.pc,
             entry.branch_type.name(),
             expected.name()
             ));
      if (entry.compressed != (inst.length == 2))
        fail($sformatf("pc %h: objdump and the testbench disagree on the length", inst.pc));
      if (!is_indirect(expected) && entry.target != direct_target(inst.pc, bits))
        fail($sformatf(
             "pc %h: objdump target %h, decoded %h",
             inst.pc,
             entry.target,
             direct_target(
                 inst.pc, bits
             )
             ));
    end else if (expected != BR_NONE && !listed && !written_code(inst.pc)) begin
      fail($sformatf("pc %h: control transfer that objdump does not list", inst.pc));
    end
  endfunction

  // Code written by the program itself is not in the objdump listing.
  function automatic bit written_code(vaddr_t pc);
    return written_lines.exists({pc[VaddrWidth-1:LineOffsetWidth], 6'd0});
  endfunction

  // REDIRECT PLANNING
  function automatic void plan_redirect(redirect_cause_e cause, block_id_t block, bit keep,
                                        vaddr_t target);
    planned = '0;
    planned.cause = cause;
    planned.block_id = block;
    planned.keep = keep;
    planned.target = target;
    if (cause == CAUSE_MISPREDICT && last_pending) begin
      br_type_e branch_type = classify(last_inst.bits);
      planned.branch_pc = last_inst.pc;
      planned.branch_type = branch_type;
      planned.branch_compressed = (last_inst.length == 2);
      planned.taken = (branch_type != BR_NONE) && (target != last_inst.pc + last_inst.length);
    end
    countdown = redirect_delay;
  endfunction

  // The first wrong instruction: redirect to the correct next PC, keeping the block of
  // the last correct one.
  function automatic void start_wrong_path(string reason);
    mode = MODE_WRONG;
    if (last_pending) begin
      plan_redirect(CAUSE_MISPREDICT, last_inst.block_id, 1'b1, stream[stream_index].pc);
    end else begin
      // Nothing correct was delivered since the last redirect, so its block may already
      // be committed. The next block is dropped and refetched.
      fail($sformatf("wrong instruction right after a redirect (%s)", reason));
      plan_redirect(CAUSE_EXCEPTION, anchor_block, 1'b0, stream[stream_index].pc);
    end
  endfunction

  // An exception on the instruction at stream_index in block: keep the block when an
  // instruction of it before the faulting one committed.
  function automatic void start_exception(block_id_t block);
    bit same_block = last_pending && last_inst.block_id == block;
    if (last_pending && !same_block) begin
      emit_updates(last_inst, last_index, 1'b1);
      last_pending = 1'b0;
    end
    mode = MODE_EXCEPTION;
    plan_redirect(CAUSE_EXCEPTION, block, same_block, stream[stream_index].pc);
    if (same_block) exceptions_kept++;
    else exceptions_dropped++;
  endfunction

  // An interrupt between the last delivered block and its successor. With the FTQ full of
  // delivered blocks and the last one ended, the successor is the FTQ tail, which the BPU may
  // hold in B2. The redirect drops it, because none of its instructions committed.
  function automatic void start_tail_exception();
    block_id_t tail = block_next(last_inst.block_id, FtqDepth);
    emit_updates(last_inst, last_index, 1'b1);
    last_pending = 1'b0;
    mode = MODE_EXCEPTION;
    plan_redirect(CAUSE_EXCEPTION, tail, 1'b0, stream[stream_index].pc);
    tail_armed = 1'b0;
    tail_redirect_pending = 1'b1;
    tail_exceptions++;
    if (trace) $display("%0d exception drops block %0d, the FTQ tail", cycle, tail);
  endfunction

  // The last delivered block ended predicted taken, to the next PC of the correct path
  function automatic bit tail_prediction_correct();
    return sign_extend(stream[stream_index].pc) == seq_pc;
  endfunction

  // A second exception at the same instruction, a few cycles after a redirect, drops the
  // block that the redirect left at the FTQ tail while the BPU is predicting it again. The
  // delay steps through 1 to 6 cycles so that the BPU is caught in each of its stages.
  function automatic void start_restart_exception();
    mode = MODE_EXCEPTION;
    plan_redirect(CAUSE_EXCEPTION, anchor_block, 1'b0, stream[stream_index].pc);
    restart_delay = restart_delay % 6 + 1;
    countdown = restart_delay;
    tail_redirect_pending = 1'b1;
    tail_exceptions++;
    if (trace)
      $display("%0d exception drops block %0d again in %0d cycles", cycle, anchor_block, countdown);
  endfunction

  // Held updates up to and including the oldest block's last one
  function automatic int unsigned oldest_block_updates();
    foreach (commit_queue[i]) if (commit_queue[i].last) return i + 1;
    return 0;
  endfunction

  function automatic bit page_armed(vaddr_t va);
    return fault_armed && va[VaddrWidth-1:PageOffsetWidth] == fault_vpn;
  endfunction

  // STREAM WALK
  function automatic void commit_correct(delivered_t inst);
    bit same_block = last_pending && last_inst.block_id == inst.block_id;

    // injected exception
    if (exception_interval != 0 && commits_since_exception >= exception_interval &&
        !(exception_index_valid && exception_index == stream_index) &&
        stream_index + 1 < stream.size()) begin
      commits_since_exception = 0;
      exception_index = stream_index;
      exception_index_valid = 1'b1;
      start_exception(inst.block_id);
      return;
    end

    if (last_pending) emit_updates(last_inst, last_index, !same_block);
    if (!last_pending && anchor_valid && inst.block_id != anchor_block)
      fail($sformatf(
           "pc %h: first block after the redirect is %0d, expected %0d",
           inst.pc,
           inst.block_id,
           anchor_block
           ));
    if (last_pending && !same_block && inst.block_id != block_next(last_inst.block_id, FtqDepth))
      fail($sformatf(
           "pc %h: block %0d follows block %0d", inst.pc, inst.block_id, last_inst.block_id));
    anchor_valid = 1'b0;
    lag_sent = 1'b0;
    if (!same_block) block_start[inst.block_id] = inst.pc;
    last_inst = inst;
    last_index = stream_index;
    last_pending = 1'b1;
    if (stream[stream_index].store_size != 0) begin
      vaddr_t store_line = {stream[stream_index].store_addr[VaddrWidth-1:LineOffsetWidth], 6'd0};
      written_lines[store_line] = store_line;
      if (apply_stores) store_queue.push_back(stream_index);
    end
    stream_index++;
    instructions++;
    commits_since_exception++;
    commits_since_tail++;
    last_progress = cycle;
    bytes_correct += inst.length;

    if (loop_pc != '0 && inst.pc == loop_pc) begin
      loop_hits++;
      if (loop_hits == loop_warmup) loop_first = cycle;
      loop_last = cycle;
    end

    if (stream_index == stream.size()) begin
      emit_updates(last_inst, last_index, 1'b1);
      last_pending = 1'b0;
      mode = MODE_DONE;
      run_end = cycle;
    end else if (is_fence_i(inst.bits)) begin
      mode = MODE_FENCE;
      fences++;
      plan_redirect(CAUSE_FENCE_I, inst.block_id, 1'b1, inst.pc + 4);
    end
  endfunction

  function automatic void walk_packet(dec_packet_t packet);
    int unsigned parcel = 0;
    while (parcel < ParcelsPerChunk && packet.parcel_valid[parcel] && mode == MODE_RUN) begin
      delivered_t inst;
      inst.pc = vaddr_t'(packet.pc + 2 * parcel);
      inst.length = inst_length(packet.parcels[parcel]);
      inst.bits = {16'd0, packet.parcels[parcel]};
      if (inst.length == 4) inst.bits[31:16] = packet.parcels[parcel+1];
      inst.block_id = (packet.split_valid && parcel >= packet.split_index) ?
          block_next(packet.block_id, FtqDepth) : packet.block_id;
      if (stream_index >= stream.size()) begin
        fail($sformatf("pc %h delivered after the last instruction", inst.pc));
        return;
      end
      if (inst.pc == stream[stream_index].pc && inst.bits == stream[stream_index].bits) begin
        check_against_objdump(inst, packet.branch_class[parcel]);
        commit_correct(inst);
      end else begin
        if (inst.pc == stream[stream_index].pc)
          fail($sformatf(
               "pc %h delivered bits %h, expected %h", inst.pc, inst.bits, stream[stream_index].bits
               ));
        else mispredicts++;
        start_wrong_path($sformatf("pc %h, expected %h", inst.pc, stream[stream_index].pc));
      end
      parcel += inst.length / 2;
    end
  endfunction

  function automatic void take_fault(dec_packet_t packet);
    stream_entry_t expected = stream[stream_index];
    bit            upper_page;
    vaddr_t        pc = vaddr_t'(packet.pc);
    if (pc != expected.pc) begin
      mispredicts++;
      start_wrong_path($sformatf("fault packet at %h, expected %h", pc, expected.pc));
      return;
    end
    if (packet.access_fault) begin
      take_access_fault(packet, expected);
      return;
    end
    upper_page = expected.length == 4 && !page_armed(expected.pc) && page_armed(expected.pc + 2);
    faults++;
    if (upper_page && packet.upper_half) faults_upper_half++;
    if (!page_armed(expected.pc) && !upper_page)
      fail($sformatf("fault packet at %h, whose pages translate", pc));
    if (!packet.page_fault || packet.access_fault)
      fail($sformatf(
           "fault packet at %h: page_fault %b access_fault %b, expected a page fault",
           pc,
           packet.page_fault,
           packet.access_fault
           ));
    if (packet.upper_half != upper_page)
      fail($sformatf(
           "fault packet at %h: upper_half %b, expected %b", pc, packet.upper_half, upper_page));
    planned_unfault = upper_page ? vpn_t'((expected.pc + 2) >> PageOffsetWidth) :
        vpn_t'(expected.pc >> PageOffsetWidth);
    planned_unfault_valid = 1'b1;
    start_exception(packet.block_id);
  endfunction

  // A bus error on the line of either half. The instruction is fetched again after the
  // exception, and the LLC model may answer the next read without an error. Errors are
  // known per line, so for an instruction across a chunk boundary inside one errored line
  // the packet may mark either half (the specification does not say which).
  function automatic void take_access_fault(dec_packet_t packet, stream_entry_t expected);
    vaddr_t upper_pc = expected.pc + 2;
    bit lower = line_errored(expected.pc);
    bit     upper = expected.length == 4 &&
        upper_pc[VaddrWidth-1:ChunkOffsetWidth] != expected.pc[VaddrWidth-1:ChunkOffsetWidth] &&
        line_errored(
        upper_pc
    );
    access_faults++;
    if (packet.page_fault)
      fail($sformatf("fault packet at %h has both page_fault and access_fault", expected.pc));
    if (!lower && !upper)
      fail($sformatf("access fault at %h, whose lines were never read with an error", expected.pc));
    else if (packet.upper_half ? !upper : !lower)
      fail($sformatf(
           "access fault at %h with upper_half %b, errors on lower %b upper %b",
           expected.pc,
           packet.upper_half,
           lower,
           upper
           ));
    start_exception(packet.block_id);
  endfunction

  function automatic bit line_errored(vaddr_t va);
    return errored_lines.exists({va[VaddrWidth-1:LineOffsetWidth], 6'd0});
  endfunction

  // PACKET FORMAT AND SEQUENCE
  function automatic void check_packet(dec_packet_t packet);
    int unsigned valid_parcels = 0;
    int unsigned parcel = 0;
    block_id_t   last_block;
    block_id_t   id_mask = block_id_t'(2 * FtqDepth - 1);
    bit          fault = packet.page_fault || packet.access_fault;

    if ($isunknown(packet.parcel_valid) || $isunknown(packet.pc) || $isunknown(packet.block_id))
      fail("unknown packet control field");
    for (int i = 0; i < ParcelsPerChunk; i++) begin
      if (packet.parcel_valid[i]) begin
        if (valid_parcels != i) fail($sformatf("pc %h: valid parcels are not a prefix", packet.pc));
        valid_parcels = i + 1;
      end
    end
    if (packet.pc[PcWidth-1:VaddrWidth] != {(PcWidth - VaddrWidth) {packet.pc[VaddrWidth-1]}})
      fail($sformatf("pc %h is not sign-extended", packet.pc));
    if (packet.pc[0]) fail($sformatf("pc %h is odd", packet.pc));
    if ((packet.block_id & ~id_mask) != 0)
      fail($sformatf("block ID %h has bits above the FTQ depth", packet.block_id));
    if (fault_delivered) fail($sformatf("packet at %h after a fault packet", packet.pc));

    // fault packets
    if (fault) begin
      if (valid_parcels != 0) fail($sformatf("fault packet at %h has valid parcels", packet.pc));
      if (packet.pred_taken || packet.split_valid)
        fail($sformatf("fault packet at %h predicts or splits", packet.pc));
      fault_delivered = 1'b1;
    end else begin
      if (valid_parcels == 0) fail($sformatf("packet at %h has no valid parcel", packet.pc));
      if (packet.upper_half) fail($sformatf("upper_half without a fault at %h", packet.pc));
    end

    // whole instructions
    while (parcel < valid_parcels) begin
      logic [15:0] low = packet.parcels[parcel];
      int unsigned length = inst_length(low);
      logic [31:0] bits = {16'd0, low};
      if (!packet.inst_start[parcel])
        fail($sformatf("pc %h parcel %0d: instruction without inst_start", packet.pc, parcel));
      if (packet.inst_32[parcel] != (length == 4))
        fail($sformatf(
             "pc %h parcel %0d: inst_32 %b for bits %h",
             packet.pc,
             parcel,
             packet.inst_32[parcel],
             low
             ));
      if (length == 4) begin
        if (parcel + 1 >= valid_parcels) begin
          fail($sformatf("pc %h: 32-bit instruction cut at the packet end", packet.pc));
          break;
        end
        bits[31:16] = packet.parcels[parcel+1];
        if (packet.inst_start[parcel+1])
          fail($sformatf("pc %h parcel %0d: inst_start on an upper half", packet.pc, parcel + 1));
        if (packet.branch_class[parcel+1] != BR_NONE)
          fail($sformatf("pc %h parcel %0d: branch_class on an upper half", packet.pc, parcel + 1));
      end
      if (!class_allowed(packet.branch_class[parcel], bits))
        fail($sformatf(
             "pc %h parcel %0d: branch_class %s for bits %h, expected %s",
             packet.pc,
             parcel,
             packet.branch_class[parcel].name(),
             bits,
             classify(
                 bits
             ).name()
             ));
      parcel += length / 2;
    end

    // split
    if (packet.split_valid) begin
      if (packet.split_index == 0 || packet.split_index >= valid_parcels ||
          !packet.inst_start[packet.split_index])
        fail($sformatf("pc %h: split at parcel %0d", packet.pc, packet.split_index));
    end

    // prediction at a block end only, nothing after it
    if (packet.pred_taken) begin
      if (packet.pred_target[PcWidth-1:VaddrWidth] !=
          {(PcWidth - VaddrWidth) {packet.pred_target[VaddrWidth-1]}})
        fail($sformatf("pred_target %h is not sign-extended", packet.pred_target));
    end

    // sequence with the packet before
    if (seq_valid) begin
      if (packet.pc != seq_pc)
        fail($sformatf("packet pc %h, expected %h from the packet before", packet.pc, seq_pc));
      if (packet.block_id != seq_block && (seq_exact || packet.block_id != block_next(
              seq_block, FtqDepth
          )))
        fail($sformatf(
             "pc %h: block %0d, expected %0d%s",
             packet.pc,
             packet.block_id,
             seq_block,
             seq_exact ? "" : " or the next"
             ));
    end
    last_block = packet.split_valid ? block_next(packet.block_id, FtqDepth) : packet.block_id;
    seq_valid  = 1'b1;
    if (packet.pred_taken) begin
      seq_pc = packet.pred_target;
      seq_block = block_next(last_block, FtqDepth);
      seq_exact = 1'b1;
    end else begin
      seq_pc = packet.pc + 2 * valid_parcels;
      seq_block = last_block;
      seq_exact = 1'b0;
    end
  endfunction

  // RESET STATE
  function automatic void reset_state();
    mode = MODE_IDLE;
    stream_index = 0;
    countdown = 0;
    last_pending = 1'b0;
    anchor_valid = 1'b0;
    anchor_block = '0;
    planned = '0;
    planned_unfault_valid = 1'b0;
    exception_index_valid = 1'b0;
    commits_since_exception = 0;
    boot_pending = 1'b1;
    redirect_valid_q = 1'b0;
    redirect_q = '0;
    commit_queue.delete();
    store_queue.delete();
    seq_valid = 1'b0;
    fault_delivered = 1'b0;
    done = 1'b0;
    bytes_since_reset = 0;
    hold_age = 0;
    flush_commits = 0;
    flush_redirect = 1'b0;
    lag_pending = 1'b0;
    lag_sent = 1'b0;
    burst_tail = 1'b0;
    tail_armed = 1'b0;
    tail_redirect_pending = 1'b0;
    tail_redirect_sent = 1'b0;
    restart_delay = 0;
    tail_step = 0;
    commits_since_tail = 0;
    block_end_delivered = 1'b0;
    last_packet_cycle = 0;
    committed_blocks = 0;
    committed_btb_misses = 0;
  endfunction

  // HELD RELEASE
  // The oldest queued commit update and a redirect to the correct next PC, sent together.
  // The redirect keeps the block of the last committed instruction, whose final update is
  // still unsent, so the commit is older than the redirect and never moves the commit pointer
  // past the block it names. Without a wrong path the redirect is a mispredict-style one
  // that changes nothing architecturally.
  // After a redirect that ended a full FTQ of correct blocks, the release repeats that
  // redirect: the same kept block and target, sent again.
  function automatic bit release_ready();
    return hold_release && !flush_redirect && flush_commits == 0 && commit_queue.size() > 0 &&
        !release_now &&
        !redirect_valid_q && !commit_valid_q && !boot_pending && stream_index < stream.size() &&
        ((lag_sent && !last_pending && mode == MODE_RUN) ||
         (last_pending && (mode == MODE_RUN || mode == MODE_WRONG)));
  endfunction

  // Blocks the FTQ holds for the correct path: every block whose final update is unsent.
  function automatic int unsigned open_blocks();
    int unsigned count = last_pending ? 1 : 0;
    if (commit_valid_q && commit_q.last) count++;
    foreach (commit_queue[i]) if (commit_queue[i].last) count++;
    return count;
  endfunction

  function automatic vaddr_t release_commit_start();
    block_id_t block = commit_queue[0].block_id;
    return block_start.exists(block) ? block_start[block] : '0;
  endfunction

  function automatic bit arm_release();
    if (!release_ready()) return 1'b0;
    if (mode == MODE_RUN && !lag_sent)
      plan_redirect(CAUSE_MISPREDICT, last_inst.block_id, 1'b1, stream[stream_index].pc);
    release_redirect = planned;
    release_armed <= !release_armed;
    return 1'b1;
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    packets = 0;
    bytes_delivered = 0;
    bytes_correct = 0;
    instructions = 0;
    redirects = 0;
    mispredicts = 0;
    mispredict_redirects = 0;
    exceptions_kept = 0;
    exceptions_dropped = 0;
    faults = 0;
    faults_upper_half = 0;
    access_faults = 0;
    fences = 0;
    commits_sent = 0;
    releases = 0;
    hold_timeouts = 0;
    lag_redirects = 0;
    burst_releases = 0;
    tail_exceptions = 0;
    tail_steps = 0;
    loop_hits = 0;
    loop_first = 0;
    loop_last = 0;
    run_start = 0;
    run_end = 0;
    last_progress = 0;
    stores_in_flight = 0;
    hung = 1'b0;
    reset_state();
  end

  // Boot redirect in the first cycle that shows init-done
  // Every drive seen by the DUT changes with nonblocking assignments. The model clears its
  // boot and release state at the same clock edge at which the DUT samples them.
  redirect_t boot_redirect;
  always_comb begin
    boot_redirect = '0;
    boot_redirect.cause = CAUSE_EXCEPTION;
    boot_redirect.keep = 1'b0;
    boot_redirect.block_id = '0;
    boot_redirect.target = (stream.size() > 0) ? stream[0].pc : '0;
  end

  logic boot_now;
  assign boot_now = boot_armed_q && init_done_i === 1'b1 && rst_ni;
  assign redirect_valid_o = boot_now || redirect_valid_q || release_now;
  assign redirect_o = boot_now ? boot_redirect : release_now ? release_redirect : redirect_q;

  logic commit_valid_q;
  commit_t commit_q;
  logic ready_q;
  assign commit_valid_o = commit_valid_q || release_now;
  assign commit_o = release_now ? release_commit : commit_q;
  assign dec_ready_o = ready_q;

  // CLOCKED MODEL
  // Handshakes of the cycle that ended are taken first, then the drives for the next cycle.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      commit_valid_q <= 1'b0;
      commit_q <= '0;
      release_commit <= '0;
      release_taken <= release_armed;
      burst_now <= 1'b0;
      commit_in_burst <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      automatic bit        redirect_now = 1'b0;
      automatic bit        final_after_redirect = 1'b0;
      automatic bit        redirect_seen = redirect_valid_o;
      automatic bit        boot_seen = boot_now;
      automatic redirect_t sent = redirect_o;
      automatic bit        released = release_now;
      automatic bit        commit_seen = commit_valid_o;
      automatic commit_t   commit_driven = commit_o;
      automatic bit        holding;
      automatic bit        tail_holding;
      automatic bit        commit_slot;
      cycle++;

      if (init_done_i !== 1'b1 && (redirect_seen || commit_valid_o))
        fail("redirect or commit before init-done");

      // committed blocks, counted on the commit port
      if (commit_seen && commit_driven.last) begin
        committed_blocks++;
        if (ftq_btb_miss_i[int'(commit_driven.block_id)%FtqDepth]) committed_btb_misses++;
      end

      // packet taken in the cycle that ended
      if (dec_valid_i === 1'b1 && ready_q) begin
        automatic dec_packet_t packet = dec_packet_i;
        automatic int unsigned valid_parcels = $countones(packet.parcel_valid);
        packets++;
        bytes_delivered += 2 * valid_parcels;
        bytes_since_reset += 2 * valid_parcels;
        if (trace)
          $display(
              "%0d packet pc %h block %0d parcels %0d split %b/%0d pred %b %h fault %b%b%b",
              cycle,
              packet.pc,
              packet.block_id,
              valid_parcels,
              packet.split_valid,
              packet.split_index,
              packet.pred_taken,
              packet.pred_target,
              packet.page_fault,
              packet.access_fault,
              packet.upper_half
          );
        check_packet(packet);
        last_packet_cycle   = cycle;
        block_end_delivered = 1'b0;
        // A packet taken in the redirect cycle belongs to the flushed path.
        if (!redirect_seen && mode == MODE_RUN) begin
          if (packet.page_fault || packet.access_fault) take_fault(packet);
          else walk_packet(packet);
          block_end_delivered = packet.pred_taken && mode == MODE_RUN && last_pending;
        end
      end else if (mode == MODE_IDLE && dec_valid_i === 1'b1) begin
        fail("decode valid before the boot redirect");
      end

      // redirect driven in the cycle that ended
      if (redirect_seen) begin
        redirects++;
        if (trace)
          $display(
              "%0d redirect %s block %0d keep %b target %h branch %h %s taken %b",
              cycle,
              sent.cause.name(),
              sent.block_id,
              sent.keep,
              sent.target,
              sent.branch_pc,
              sent.branch_type.name(),
              sent.taken
          );
        if (sent.cause == CAUSE_MISPREDICT) mispredict_redirects++;
        if (boot_seen) begin
          boot_pending = 1'b0;
          run_start = cycle;
          last_progress = cycle;
        end
        mode = MODE_RUN;
        block_end_delivered = 1'b0;
        seq_valid = 1'b1;
        seq_pc = sign_extend(sent.target);
        seq_block = sent.keep ? block_next(sent.block_id, FtqDepth) : sent.block_id;
        seq_exact = 1'b1;
        anchor_valid = 1'b1;
        anchor_block = seq_block;
        fault_delivered = 1'b0;
        if (restart_exception_interval != 0 && !boot_seen && !tail_redirect_sent &&
            commits_since_tail >= restart_exception_interval && stream_index < stream.size())
          start_restart_exception();
      end
      tail_redirect_sent = 1'b0;
      redirect_valid_q <= 1'b0;

      // held release driven in the cycle that ended
      if (released) begin
        void'(commit_queue.pop_front());
        commits_sent++;
        if (burst_now) burst_releases++;
        else releases++;
        if (trace)
          $display(
              "%0d release commit block %0d with redirect block %0d",
              cycle,
              release_commit.block_id,
              release_redirect.block_id
          );
        final_after_redirect = release_redirect.keep && last_pending;
        mode = MODE_RUN;
        release_taken <= release_armed;
        burst_now <= 1'b0;
        hold_age = 0;

        // The burst sends the updates older than the kept block in back-to-back cycles, each
        // with the same redirect, and then the kept block's own updates as usual.
        if (release_burst && commit_queue.size() > 0) begin
          if (commit_queue[0].block_id != release_redirect.block_id) begin
            burst_now <= 1'b1;
          end else begin
            flush_commits = commit_queue.size();
            burst_tail = 1'b1;
          end
        end
      end
      if (hold_blocks != 0 && last_progress == cycle) hold_age = 0;
      // A hold that runs out sends the updates and the redirect it held, and holds again
      // whatever follows.
      if (hold_release && !released && (commit_queue.size() > 0 || mode == MODE_WRONG)) begin
        hold_age++;
        if (hold_age >= hold_limit) begin
          flush_commits  = commit_queue.size();
          flush_redirect = mode == MODE_WRONG;
          hold_timeouts++;
          hold_age = 0;
        end
      end
      holding = hold_release && flush_commits == 0 && mode != MODE_DONE && mode != MODE_FENCE;

      // A full FTQ of correct blocks whose last one ends in a taken branch gets the redirect to
      // the next PC, because no wrong-path block can enter to show the mispredict.
      if (hold_blocks >= FtqDepth && hold_release && mode == MODE_RUN && last_pending && !lag_sent &&
          open_blocks() == FtqDepth && stream_index < stream.size() &&
          stream[stream_index].pc != last_inst.pc + vaddr_t'(last_inst.length)) begin
        mode = MODE_WRONG;
        plan_redirect(CAUSE_MISPREDICT, last_inst.block_id, 1'b1, stream[stream_index].pc);
        lag_pending = 1'b1;
        lag_redirects++;
      end

      // exception on the FTQ tail
      if (full_exception_interval != 0 && !tail_armed && !tail_redirect_pending &&
          commits_since_tail >= full_exception_interval)
        tail_armed = 1'b1;
      if (tail_armed && mode == MODE_RUN && tail_step == 0 && open_blocks() >= FtqDepth) begin
        // The interrupt is taken only after a correct prediction. A real back end redirects a
        // mispredicted branch before a later instruction can take an interrupt, and an
        // exception redirect carries no branch outcome to repair the history with.
        if (block_end_delivered && !commit_valid_q && stream_index < stream.size() &&
            tail_prediction_correct()) begin
          start_tail_exception();
        end else if (cycle - last_packet_cycle > tail_idle_limit) begin
          // The last block may not have ended, so one block is committed and the FTQ fills
          // again.
          tail_step = oldest_block_updates();
          if (tail_step > 0) tail_steps++;
          if (trace) $display("%0d %0d held updates sent to refill the FTQ", cycle, tail_step);
        end
      end
      tail_holding = (tail_armed || tail_redirect_pending) && tail_step == 0 &&
          mode != MODE_FENCE && mode != MODE_DONE;

      // planned redirect
      if (mode inside {MODE_WRONG, MODE_FENCE, MODE_EXCEPTION}) begin
        if (countdown > 0) countdown--;
        // A fence.i waits for every older commit update and store.
        if (countdown == 0 && !redirect_seen &&
            !(hold_release && !flush_redirect && mode == MODE_WRONG && !lag_pending &&
              (hold_blocks == 0 || open_blocks() >= hold_blocks)) &&
            (commit_queue.size() == 0 || (!drain_commits && mode != MODE_FENCE)) &&
            (mode != MODE_FENCE || (store_queue.size() == 0 && stores_in_flight == 0))) begin
          redirect_now = 1'b1;
          redirect_valid_q <= 1'b1;
          redirect_q <= planned;
          final_after_redirect = planned.keep && last_pending;
          if (planned_unfault_valid) begin
            if (fault_vpn == planned_unfault) fault_armed = 1'b0;
            planned_unfault_valid = 1'b0;
          end
          if (flush_redirect) flush_redirect = 1'b0;
          if (tail_redirect_pending) begin
            tail_redirect_pending = 1'b0;
            tail_redirect_sent = 1'b1;
            commits_since_tail = 0;
          end
          if (lag_pending) lag_commit_cycle = cycle + lag_commit_delay;
          lag_sent = lag_pending;
          lag_pending = 1'b0;
          // the redirect takes effect once it has been driven
          mode = MODE_RUN;
          anchor_valid = 1'b1;
          anchor_block = planned.keep ? block_next(planned.block_id, FtqDepth) : planned.block_id;
          seq_valid = 1'b0;
        end
      end

      // The oldest held update goes out once the walk of the next block has had time to end,
      // so that block enters the FTQ and fills it again.
      if (lag_sent && cycle == lag_commit_cycle && flush_commits == 0 && !release_now) begin
        flush_commits = 1;
        holding = 1'b0;
      end

      // commit updates, one per cycle; one sent with a redirect is older than it
      // The draw sits behind its own if, because Verilator evaluates both sides of || and
      // runs at the full rate must keep their $urandom sequence.
      commit_slot = 1'b1;
      if (commit_permille < 1000) commit_slot = ($urandom % 1000) < commit_permille;
      if (commit_queue.size() > 0 && !holding && !tail_holding && commit_slot) begin
        automatic commit_t update = commit_queue.pop_front();
        if (tail_step > 0) tail_step--;
        commit_valid_q <= 1'b1;
        commit_q <= update;
        commit_in_burst <= burst_tail;
        if (flush_commits > 0) flush_commits--;
        if (flush_commits == 0) burst_tail = 1'b0;
        if (trace)
          $display(
              "%0d commit block %0d last %b branch %b %h %s taken %b target %h",
              cycle,
              update.block_id,
              update.last,
              update.branch_valid,
              update.branch_pc,
              update.branch_type.name(),
              update.taken,
              update.target
          );
        commits_sent++;
      end else begin
        commit_valid_q <= 1'b0;
        commit_q <= '0;
        commit_in_burst <= 1'b0;
      end

      // the final update of a kept block follows its redirect
      if (final_after_redirect) begin
        emit_updates(last_inst, last_index, 1'b1);
        last_pending = 1'b0;
      end

      release_commit <= (commit_queue.size() > 0) ? commit_queue[0] : '0;
      ready_q <= ($urandom % 1000) < ready_permille;

      // end and watchdogs
      if (mode == MODE_DONE && commit_queue.size() == 0 && !done) done = 1'b1;
      if (mode != MODE_IDLE && mode != MODE_DONE && cycle - last_progress > stall_limit) begin
        fail($sformatf(
             "no instruction committed for %0d cycles (stream index %0d)", stall_limit, stream_index
             ));
        last_progress = cycle;
        hung = 1'b1;
      end
    end
    boot_armed_q <= boot_pending && (mode == MODE_IDLE);
  end

endmodule
