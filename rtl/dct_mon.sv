// Monitor: error counters, sticky status and the interrupt
//
// Events from the link, the table memory, the configuration unit, the output
// framer and the spy pass a two-stage pipeline into saturating counters and
// W1C status bits, and irq is the registered OR of the enabled status. The
// register window answers two cycles after each request through a two-level
// read mux, so a read returns the counters as they stand in the request cycle.

module dct_mon
  import dct_pkg::*;
  import dct_lnk_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter  int CORE         = 16,
    parameter  int COUNT_W      = MON_COUNT_W,
    parameter  int LANE_COUNT_W = MON_LANE_COUNT_W,
    localparam int LANES        = lane_count(CORE)
) (
    input logic clk,
    input logic rst_n,

    // Event sources
    input logic           [LANES-1:0] lnk_mon_lane_error,
    input dct_lnk_check_t [LANES-1:0] lnk_mon_lane_check,
    input logic           [LANES-1:0] lnk_mon_lane_lost,
    input dct_mem_mon_t               mem_mon_counts,
    input dct_cfg_event_t             cfg_all_event,
    input dct_out_event_t             out_mon_event,
    input dct_spy_event_t             spy_mon_event,

    // Register window
    input  dct_reg_req_t cfg_mon_req,
    output dct_reg_rsp_t mon_cfg_rsp,

    output logic irq
);

  localparam int IncW = MON_EVENT_W;
  localparam int WordW = UNIT_WINDOW_ADDR_W - APB_BYTE_W;
  localparam int Words = 1 << WordW;
  localparam int GroupWords = 16;
  localparam int GroupWordW = $clog2(GroupWords);
  localparam int ReadGroups = Words / GroupWords;
  localparam int GroupW = $clog2(ReadGroups);
  localparam int ByteW = APB_DATA_W / APB_STRB_W;
  localparam int LaneFieldW = APB_DATA_W / 2;

  // Register fields
  localparam int ClearCountersBit = 0;
  localparam int InfoFieldW = 8;
  localparam int InfoCountLsb = 0;
  localparam int InfoLaneCountLsb = 8;
  localparam int InfoLanesLsb = 16;

  // Word indices in the window
  localparam int WordStatus = int'(REG_MON_STATUS[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W]);
  localparam int WordEnable = int'(REG_MON_ENABLE[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W]);
  localparam int WordPending = int'(REG_MON_PENDING[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W]);
  localparam int WordClear = int'(REG_MON_CLEAR[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W]);
  localparam int WordInfo = int'(REG_MON_INFO[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W]);
  localparam int WordCounters = int'(REG_MON_LANE_KIND[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W]);
  localparam int WordLanes = int'(REG_MON_LANE[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W]);

  if (COUNT_W < 1 || COUNT_W > APB_DATA_W || LANE_COUNT_W < 1 || LANE_COUNT_W > LaneFieldW)
  begin : g_width_error
    $error("dct_mon: counter widths must fit their register fields");
  end

  if (WordCounters + MON_WIDE_COUNTERS > WordLanes || WordLanes + LANES > Words) begin : g_map_error
    $error("dct_mon: counters do not fit the register window");
  end

  // Event pipeline
  logic [MON_WIDE_COUNTERS-1:0][IncW-1:0] events_mon_inc_s2;
  logic [            LANES-1:0]           events_mon_lane_bad_s2;
  logic [            LANES-1:0]           events_mon_lane_lost_s2;
  logic [     MON_STATUS_W-1:0]           events_mon_status_s2;

  dct_mon_events #(
      .LANES(LANES)
  ) u_events (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lnk_mon_lane_error     (lnk_mon_lane_error),
      .lnk_mon_lane_check     (lnk_mon_lane_check),
      .lnk_mon_lane_lost      (lnk_mon_lane_lost),
      .mem_mon_counts         (mem_mon_counts),
      .cfg_all_event          (cfg_all_event),
      .out_mon_event          (out_mon_event),
      .spy_mon_event          (spy_mon_event),
      .events_mon_inc_s2      (events_mon_inc_s2),
      .events_mon_lane_bad_s2 (events_mon_lane_bad_s2),
      .events_mon_lane_lost_s2(events_mon_lane_lost_s2),
      .events_mon_status_s2   (events_mon_status_s2)
  );

  // Request decode
  logic [       WordW-1:0] request_word;
  logic                    request_read;
  logic                    request_write;
  logic [  APB_DATA_W-1:0] write_mask;
  logic [MON_STATUS_W-1:0] write_bits;
  logic                    word_readable;
  logic                    word_writable;
  logic                    request_error;
  logic                    write_ok;
  logic                    counters_clear;
  logic [MON_STATUS_W-1:0] status_w1c;
  logic                    enable_write;

  assign request_word  = cfg_mon_req.addr[UNIT_WINDOW_ADDR_W-1:APB_BYTE_W];
  assign request_read  = cfg_mon_req.valid && !cfg_mon_req.write;
  assign request_write = cfg_mon_req.valid && cfg_mon_req.write;

  always_comb begin
    for (int byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin
      write_mask[ByteW*byte_index+:ByteW] = {ByteW{cfg_mon_req.strb[byte_index]}};
    end
  end

  assign write_bits = MON_STATUS_W'(cfg_mon_req.wdata & write_mask);

  always_comb begin
    word_writable = (int'(request_word) == WordStatus) || (int'(request_word) == WordEnable)
        || (int'(request_word) == WordClear);
    word_readable = (int'(request_word) <= WordInfo)
        || ((int'(request_word) >= WordCounters)
            && (int'(request_word) < WordCounters + MON_WIDE_COUNTERS))
        || ((int'(request_word) >= WordLanes) && (int'(request_word) < WordLanes + LANES));
  end

  assign request_error = cfg_mon_req.write ? !word_writable : !word_readable;
  assign write_ok = request_write && word_writable;
  assign counters_clear = write_ok && (int'(request_word) == WordClear) &&
      write_bits[ClearCountersBit];
  assign status_w1c = write_ok && (int'(request_word) == WordStatus) ? write_bits : '0;
  assign enable_write = write_ok && (int'(request_word) == WordEnable);

  // Counters
  logic [MON_WIDE_COUNTERS-1:0][     COUNT_W-1:0] wide_count;
  logic [MON_WIDE_COUNTERS-1:0]                   wide_full;
  logic [            LANES-1:0][LANE_COUNT_W-1:0] lane_bad_count;
  logic [            LANES-1:0][LANE_COUNT_W-1:0] lane_lost_count;
  logic [            LANES-1:0]                   lane_bad_full;
  logic [            LANES-1:0]                   lane_lost_full;

  for (genvar index = 0; index < MON_WIDE_COUNTERS; index++) begin : g_wide
    dct_mon_counter #(
        .WIDTH(COUNT_W),
        .INC_W(IncW)
    ) u_counter (
        .clk              (clk),
        .rst_n            (rst_n),
        .mon_counter_clear(counters_clear),
        .mon_counter_inc  (events_mon_inc_s2[index]),
        .counter_mon_count(wide_count[index]),
        .counter_mon_full (wide_full[index])
    );
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    dct_mon_counter #(
        .WIDTH(LANE_COUNT_W),
        .INC_W(1)
    ) u_bad (
        .clk              (clk),
        .rst_n            (rst_n),
        .mon_counter_clear(counters_clear),
        .mon_counter_inc  (events_mon_lane_bad_s2[lane]),
        .counter_mon_count(lane_bad_count[lane]),
        .counter_mon_full (lane_bad_full[lane])
    );

    dct_mon_counter #(
        .WIDTH(LANE_COUNT_W),
        .INC_W(1)
    ) u_lost (
        .clk              (clk),
        .rst_n            (rst_n),
        .mon_counter_clear(counters_clear),
        .mon_counter_inc  (events_mon_lane_lost_s2[lane]),
        .counter_mon_count(lane_lost_count[lane]),
        .counter_mon_full (lane_lost_full[lane])
    );
  end

  // A counter left at its maximum sets SATURATED a cycle later
  logic saturated_q;
  logic saturated_next;

  assign saturated_next = (wide_full != '0) || (lane_bad_full != '0) || (lane_lost_full != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= 1'b0;
    end else if (saturated_next || saturated_q) begin
      saturated_q <= saturated_next;
    end
  end

  // Status, enable and interrupt. A new event wins over its own W1C.
  logic [MON_STATUS_W-1:0] status_q;
  logic [MON_STATUS_W-1:0] status_set;
  logic [MON_STATUS_W-1:0] enable_q;
  logic [MON_STATUS_W-1:0] pending;
  logic                    irq_q;

  always_comb begin
    status_set = events_mon_status_s2;
    status_set[MON_ST_SATURATED] = saturated_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if ((status_set != '0) || (status_w1c != '0)) begin
      status_q <= (status_q & ~status_w1c) | status_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (enable_write) begin
      enable_q <= (enable_q & ~write_mask[MON_STATUS_W-1:0]) | write_bits;
    end
  end

  assign pending = status_q & enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else if (irq_q != (pending != '0)) begin
      irq_q <= pending != '0;
    end
  end

  assign irq = irq_q;

  // Read view of the window
  logic [Words-1:0][APB_DATA_W-1:0] word_value;

  always_comb begin
    word_value = '0;
    word_value[WordStatus] = APB_DATA_W'(status_q);
    word_value[WordEnable] = APB_DATA_W'(enable_q);
    word_value[WordPending] = APB_DATA_W'(pending);
    word_value[WordInfo][InfoCountLsb+:InfoFieldW] = InfoFieldW'(COUNT_W);
    word_value[WordInfo][InfoLaneCountLsb+:InfoFieldW] = InfoFieldW'(LANE_COUNT_W);
    word_value[WordInfo][InfoLanesLsb+:InfoFieldW] = InfoFieldW'(LANES);
    for (int index = 0; index < MON_WIDE_COUNTERS; index++) begin
      word_value[WordCounters+index][COUNT_W-1:0] = wide_count[index];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      word_value[WordLanes+lane][LANE_COUNT_W-1:0] = lane_bad_count[lane];
      word_value[WordLanes+lane][LaneFieldW+:LANE_COUNT_W] = lane_lost_count[lane];
    end
  end

  // Read mux, first level: one word of every group of sixteen
  logic [ReadGroups-1:0][APB_DATA_W-1:0] group_value_q;
  logic                                  read_valid_q;
  logic                                  read_error_q;
  logic                                  read_write_q;
  logic [    GroupW-1:0]                 read_group_q;

  always_ff @(posedge clk) begin
    if (request_read) begin
      for (int group = 0; group < ReadGroups; group++) begin
        group_value_q[group] <= word_value[group*GroupWords+int'(request_word[GroupWordW-1:0])];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_error_q <= 1'b0;
      read_write_q <= 1'b0;
      read_group_q <= '0;
    end else if (cfg_mon_req.valid || read_valid_q) begin
      read_valid_q <= cfg_mon_req.valid;
      read_error_q <= request_error;
      read_write_q <= cfg_mon_req.write;
      read_group_q <= request_word[WordW-1:WordW-GroupW];
    end
  end

  // Second level and the response
  dct_reg_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else if (read_valid_q || rsp_q.done) begin
      rsp_q.done <= read_valid_q;
      rsp_q.error <= read_valid_q && read_error_q;
      rsp_q.rdata <= read_valid_q && !read_error_q && !read_write_q
          ? group_value_q[read_group_q] : '0;
    end
  end

  assign mon_cfg_rsp = rsp_q;

  // Offsets inside a word are always zero here, the register file refuses others
  logic unused_request;
  assign unused_request = ^cfg_mon_req.addr[APB_BYTE_W-1:0];

endmodule
