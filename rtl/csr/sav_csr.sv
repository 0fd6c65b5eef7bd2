// APB registers, event counters and the reset synchronizer of every unit.
module sav_csr
  import sav_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,                   // from the pin
    output logic                           csr_top_rst_no,
    input  logic                           apb_csr_psel_i,
    input  logic                           apb_csr_penable_i,
    input  apb_req_t                       apb_csr_req_i,
    output logic        [ApbDataWidth-1:0] csr_apb_prdata_o,
    output logic                           csr_apb_pready_o,
    output logic                           csr_apb_pslverr_o,
    input  logic                           be_csr_redirect_valid_i,
    input  sav_events_t                    ftq_csr_events_i,
    input  sav_events_t                    fetch_csr_events_i,
    input  sav_events_t                    bpu_csr_events_i,
    input  sav_events_t                    pfe_csr_events_i,
    input  sav_events_t                    icache_csr_events_i,
    input  sav_status_t                    icache_csr_status_i,
    output sav_config_t                    csr_top_config_o
);

  // REGISTER MAP
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrControl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrThrottle = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] AddrCounterBase = 12'h100;
  localparam int unsigned CounterCount = 17;
  localparam int unsigned CounterIndexWidth = 5;
  localparam int unsigned CounterPageWidth = 8;  // the base is aligned to the 256-byte page
  localparam logic [ApbAddrWidth-1:0] AddrCounterEnd = AddrCounterBase +
      ApbAddrWidth'(8 * CounterCount);

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h5341_0100;  // "SA", version 1.0
  localparam int unsigned ControlPrefetchBit = 0;
  localparam int unsigned ControlClearBit = 1;
  localparam int unsigned StatusPassDirtyBit = 0;
  localparam logic [ThrottleWidth-1:0] ThrottleReset = ThrottleWidth'(4);
  localparam int unsigned BytesWidth = 6;

  typedef enum logic [CounterIndexWidth-1:0] {
    COUNT_CYCLES             = 5'd0,
    COUNT_BYTES              = 5'd1,
    COUNT_DEMAND_MISS        = 5'd2,
    COUNT_PB_HIT             = 5'd3,
    COUNT_MSHR_MERGE         = 5'd4,
    COUNT_PREFETCH_ISSUED    = 5'd5,
    COUNT_PREFETCH_DROPPED   = 5'd6,
    COUNT_BTB_LOOKUP         = 5'd7,
    COUNT_BTB_MISS           = 5'd8,
    COUNT_WALK               = 5'd9,
    COUNT_INSTALL            = 5'd10,
    COUNT_FIFO_HIT           = 5'd11,
    COUNT_SNOOP              = 5'd12,
    COUNT_SNOOP_INVALIDATE   = 5'd13,
    COUNT_REDIRECT           = 5'd14,
    COUNT_TRAIN_DROP         = 5'd15,
    COUNT_COMMITTED_BTB_MISS = 5'd16
  } counter_e;

  typedef enum logic [2:0] {
    SELECT_NONE,
    SELECT_ID,
    SELECT_CONTROL,
    SELECT_THROTTLE,
    SELECT_STATUS,
    SELECT_COUNTER_LOW,
    SELECT_COUNTER_HIGH
  } select_e;

  // Address decode of the setup phase, held for the access phase.
  typedef struct packed {
    select_e                      select;
    logic [CounterIndexWidth-1:0] counter;
    logic                         error;
  } decode_t;

  logic                                            ready_q;
  logic                                            access_done;
  logic                                            access_pending;
  decode_t                                         decode_setup;
  select_e                                         select_q;
  logic                                            error_q;
  logic        [ ApbDataWidth-1:0]                 read_setup;
  logic        [ ApbDataWidth-1:0]                 read_q;
  logic        [ ApbDataWidth-1:0]                 snapshot_high_q;
  logic        [ ApbDataWidth-1:0]                 shadow_high_q;
  logic                                            write_control;
  logic                                            write_throttle;
  logic                                            write_status;
  logic                                            read_counter_low;
  logic                                            counter_clear;
  logic                                            prefetch_enable_q;
  logic        [ThrottleWidth-1:0]                 throttle_depth_q;
  logic        [ThrottleWidth-1:0]                 throttle_write;
  logic                                            pass_dirty_q;
  sav_events_t                                     events_q;
  logic        [ CounterCount-1:0][          63:0] counter_value;
  logic        [ CounterCount-1:0][BytesWidth-1:0] counter_increment;
  logic                                            rst_sync_n;
  sav_events_t                                     merged_events;

  // RESET
  // Every unit takes the reset released here, so it leaves a flop of this block.
  sav_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  assign csr_top_rst_no = rst_sync_n;

  // READY
  // PREADY is a flop that rises on the first edge after the synchronized reset is released,
  // so no access completes while the registers are in reset.
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access_done = apb_csr_psel_i && apb_csr_penable_i && ready_q;
  assign access_pending = apb_csr_psel_i && !access_done;

  // ADDRESS DECODE
  always_comb begin
    decode_setup = '{select: SELECT_NONE, counter: '0, error: 1'b0};
    if (apb_csr_req_i.addr >= AddrCounterBase && apb_csr_req_i.addr < AddrCounterEnd &&
        apb_csr_req_i.addr[1:0] == 2'b00) begin
      decode_setup.select  = apb_csr_req_i.addr[2] ? SELECT_COUNTER_HIGH : SELECT_COUNTER_LOW;
      decode_setup.counter = apb_csr_req_i.addr[CounterPageWidth-1:3];
    end else begin
      unique case (apb_csr_req_i.addr)
        AddrId:       decode_setup.select = SELECT_ID;
        AddrControl:  decode_setup.select = SELECT_CONTROL;
        AddrThrottle: decode_setup.select = SELECT_THROTTLE;
        AddrStatus:   decode_setup.select = SELECT_STATUS;
        default:      decode_setup.select = SELECT_NONE;
      endcase
    end
    decode_setup.error = (decode_setup.select == SELECT_NONE) ||
        (apb_csr_req_i.write && (decode_setup.select inside {SELECT_ID, SELECT_COUNTER_LOW,
                                                             SELECT_COUNTER_HIGH}));
  end

  // READ DATA
  // Read data and the high half of the addressed counter are captured together in every
  // cycle before the access completes, so a low read and its shadow are one snapshot.
  always_comb begin
    read_setup = '0;
    unique case (decode_setup.select)
      SELECT_ID:           read_setup = IdValue;
      SELECT_CONTROL:      read_setup[ControlPrefetchBit] = prefetch_enable_q;
      SELECT_THROTTLE:     read_setup[ThrottleWidth-1:0] = throttle_depth_q;
      SELECT_STATUS:       read_setup[StatusPassDirtyBit] = pass_dirty_q;
      SELECT_COUNTER_LOW:  read_setup = counter_value[decode_setup.counter][31:0];
      SELECT_COUNTER_HIGH: read_setup = shadow_high_q;
      default:             read_setup = '0;
    endcase
    if (decode_setup.error) begin
      read_setup = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      select_q        <= SELECT_NONE;
      error_q         <= 1'b0;
      read_q          <= '0;
      snapshot_high_q <= '0;
    end else if (access_pending) begin
      select_q        <= decode_setup.select;
      error_q         <= decode_setup.error;
      read_q          <= read_setup;
      snapshot_high_q <= counter_value[decode_setup.counter][63:32];
    end
  end

  assign csr_apb_pready_o = ready_q;
  assign csr_apb_prdata_o = read_q;
  assign csr_apb_pslverr_o = access_done && error_q;

  // WRITES AND READ SIDE EFFECTS
  assign write_control = access_done && apb_csr_req_i.write && !error_q &&
                         (select_q == SELECT_CONTROL);
  assign write_throttle = access_done && apb_csr_req_i.write && !error_q &&
                          (select_q == SELECT_THROTTLE);
  assign write_status = access_done && apb_csr_req_i.write && !error_q &&
                        (select_q == SELECT_STATUS);
  assign read_counter_low = access_done && !apb_csr_req_i.write && (select_q == SELECT_COUNTER_LOW);
  assign counter_clear = write_control && apb_csr_req_i.wdata[ControlClearBit];

  // Depths above the maximum saturate, judged on the whole written word.
  assign throttle_write = (apb_csr_req_i.wdata > ApbDataWidth'(ThrottleMax)) ?
      ThrottleWidth'(ThrottleMax) : apb_csr_req_i.wdata[ThrottleWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      prefetch_enable_q <= 1'b1;
    end else if (write_control) begin
      prefetch_enable_q <= apb_csr_req_i.wdata[ControlPrefetchBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      throttle_depth_q <= ThrottleReset;
    end else if (write_throttle) begin
      throttle_depth_q <= throttle_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      shadow_high_q <= '0;
    end else if (read_counter_low) begin
      shadow_high_q <= snapshot_high_q;
    end
  end

  // STATUS
  // A new protocol error in the cycle of a clearing write keeps the bit set.
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      pass_dirty_q <= 1'b0;
    end else if (icache_csr_status_i.pass_dirty || write_status) begin
      pass_dirty_q <= icache_csr_status_i.pass_dirty ||
                      (pass_dirty_q && !apb_csr_req_i.wdata[StatusPassDirtyBit]);
    end
  end

  // EVENT COUNTERS
  // The units' events are merged and registered once before counting, so counts trail
  // the events by one cycle. Dropped probes are summed, because the L1-I and the prefetch
  // engine may drop in one cycle.
  always_comb begin
    merged_events = ftq_csr_events_i | fetch_csr_events_i | bpu_csr_events_i | pfe_csr_events_i |
        icache_csr_events_i;
    merged_events.redirect = merged_events.redirect || be_csr_redirect_valid_i;
    merged_events.prefetch_dropped = pfe_csr_events_i.prefetch_dropped +
        icache_csr_events_i.prefetch_dropped;
  end

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      events_q <= '0;
    end else begin
      events_q <= merged_events;
    end
  end

  always_comb begin
    counter_increment                           = '0;
    counter_increment[COUNT_CYCLES]             = BytesWidth'(1);
    counter_increment[COUNT_BYTES]              = events_q.bytes_delivered;
    counter_increment[COUNT_DEMAND_MISS]        = BytesWidth'(events_q.demand_miss);
    counter_increment[COUNT_PB_HIT]             = BytesWidth'(events_q.pb_hit);
    counter_increment[COUNT_MSHR_MERGE]         = BytesWidth'(events_q.mshr_merge);
    counter_increment[COUNT_PREFETCH_ISSUED]    = BytesWidth'(events_q.prefetch_issued);
    counter_increment[COUNT_PREFETCH_DROPPED]   = BytesWidth'(events_q.prefetch_dropped);
    counter_increment[COUNT_BTB_LOOKUP]         = BytesWidth'(events_q.btb_lookup);
    counter_increment[COUNT_BTB_MISS]           = BytesWidth'(events_q.btb_miss);
    counter_increment[COUNT_WALK]               = BytesWidth'(events_q.walk);
    counter_increment[COUNT_INSTALL]            = BytesWidth'(events_q.install);
    counter_increment[COUNT_FIFO_HIT]           = BytesWidth'(events_q.fifo_hit);
    counter_increment[COUNT_SNOOP]              = BytesWidth'(events_q.snoop);
    counter_increment[COUNT_SNOOP_INVALIDATE]   = BytesWidth'(events_q.snoop_invalidate);
    counter_increment[COUNT_REDIRECT]           = BytesWidth'(events_q.redirect);
    counter_increment[COUNT_TRAIN_DROP]         = BytesWidth'(events_q.train_drop);
    counter_increment[COUNT_COMMITTED_BTB_MISS] = BytesWidth'(events_q.committed_btb_miss);
  end

  for (genvar counter = 0; counter < CounterCount; counter++) begin : gen_counter
    sav_csr_counter #(
        .IncrementWidth(BytesWidth)
    ) u_counter (
        .clk_i              (clk_i),
        .rst_ni             (rst_sync_n),
        .counter_clear_i    (counter_clear),
        .counter_increment_i(counter_increment[counter]),
        .counter_value_o    (counter_value[counter])
    );
  end

  // CONFIGURATION
  assign csr_top_config_o = '{
          prefetch_enable: prefetch_enable_q,
          throttle_depth: throttle_depth_q
      };

endmodule
