// Event pipeline of the monitor. Every event source is registered twice before
// it reaches the counters, so all counters see an event three cycles after its
// strobe. The lane checks are added up on the way, first per group of six
// lanes and then over the groups, to keep each stage within two adds.

module dct_mon_events
  import dct_pkg::*;
  import dct_lnk_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter  int LANES = 36,
    localparam int INC_W = MON_EVENT_W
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

    // Increments and status events, two cycles after the strobes
    output logic [MON_WIDE_COUNTERS-1:0][INC_W-1:0] events_mon_inc_s2,
    output logic [            LANES-1:0]            events_mon_lane_bad_s2,
    output logic [            LANES-1:0]            events_mon_lane_lost_s2,
    output logic [     MON_STATUS_W-1:0]            events_mon_status_s2
);

  localparam int GroupLanes = 6;
  localparam int Groups = (LANES + GroupLanes - 1) / GroupLanes;
  localparam int GroupW = $clog2(GroupLanes + 1);
  localparam int MemCounters = MON_MEM_COUNTERS;

  // Table and bank indices of the memory counts
  localparam int TableCal = 0;
  localparam int TableJet = 1;
  localparam int BankA = 0;
  localparam int BankB = 1;

  if ($clog2(LANES + 1) > INC_W) begin : g_lanes_error
    $error("dct_mon_events: the lane sums do not fit the increment width");
  end

  // Lane check bits by counter kind
  logic [LANES-1:0][MON_LANE_KINDS-1:0] lane_kinds_s0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_kinds_s0[lane][MON_KIND_CRC] = lnk_mon_lane_check[lane].crc;
      lane_kinds_s0[lane][MON_KIND_MARKER] = lnk_mon_lane_check[lane].marker;
      lane_kinds_s0[lane][MON_KIND_LANE_ID] = lnk_mon_lane_check[lane].lane_id;
      lane_kinds_s0[lane][MON_KIND_BCN] = lnk_mon_lane_check[lane].bcn;
      lane_kinds_s0[lane][MON_KIND_BC0] = lnk_mon_lane_check[lane].bc0;
      lane_kinds_s0[lane][MON_KIND_VALID] = lnk_mon_lane_check[lane].word_invalid;
      lane_kinds_s0[lane][MON_KIND_LOST] = lnk_mon_lane_lost[lane];
      lane_kinds_s0[lane][MON_KIND_BAD] = lnk_mon_lane_error[lane];
    end
  end

  // Group sums
  logic [Groups-1:0][MON_LANE_KINDS-1:0][GroupW-1:0] group_count_s0;

  always_comb begin
    group_count_s0 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int kind = 0; kind < MON_LANE_KINDS; kind++) begin
        group_count_s0[lane/GroupLanes][kind] += GroupW'(lane_kinds_s0[lane][kind]);
      end
    end
  end

  // Configuration results as one strobe per code
  logic [MON_RESULTS-1:0] result_s0;

  always_comb begin
    for (int code = 1; code <= MON_RESULTS; code++) begin
      result_s0[code-1] = cfg_all_event.result_valid &&
          (cfg_all_event.result == dct_result_e'(code));
    end
  end

  // Every APB response is seen through its SLVERR strobe only
  logic unused_event;
  assign unused_event = cfg_all_event.apb_done;

  // Stage 1
  typedef struct packed {
    logic [Groups-1:0][MON_LANE_KINDS-1:0][GroupW-1:0] group_count;
    logic [LANES-1:0] lane_bad;
    logic [LANES-1:0] lane_lost;
    dct_mem_mon_t mem;
    logic [MON_RESULTS-1:0] result;
    logic slverr;
    dct_out_event_t out;
    dct_spy_event_t spy;
  } stage1_t;

  stage1_t stage_s0;
  stage1_t stage_s1;

  always_comb begin
    stage_s0.group_count = group_count_s0;
    stage_s0.lane_bad = lnk_mon_lane_error;
    stage_s0.lane_lost = lnk_mon_lane_lost;
    stage_s0.mem = mem_mon_counts;
    stage_s0.result = result_s0;
    stage_s0.slverr = cfg_all_event.apb_slverr;
    stage_s0.out = out_mon_event;
    stage_s0.spy = spy_mon_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_s1 <= '0;
    end else if ((stage_s0 != '0) || (stage_s1 != '0)) begin
      stage_s1 <= stage_s0;
    end
  end

  // Lane sums over the groups
  logic [MON_LANE_KINDS-1:0][INC_W-1:0] kind_count_s1;

  always_comb begin
    kind_count_s1 = '0;
    for (int group = 0; group < Groups; group++) begin
      for (int kind = 0; kind < MON_LANE_KINDS; kind++) begin
        kind_count_s1[kind] += INC_W'(stage_s1.group_count[group][kind]);
      end
    end
  end

  // Increments in register order
  logic [MON_WIDE_COUNTERS-1:0][INC_W-1:0] inc_s1;
  logic [      MemCounters-1:0][INC_W-1:0] mem_corrected_s1;
  logic [      MemCounters-1:0][INC_W-1:0] mem_ue_s1;

  assign mem_corrected_s1 = stage_s1.mem.corrected;
  assign mem_ue_s1 = stage_s1.mem.ue;

  always_comb begin
    inc_s1 = '0;
    for (int kind = 0; kind < MON_LANE_KINDS; kind++) begin
      inc_s1[MON_CNT_LANE_KIND+kind] = kind_count_s1[kind];
    end
    for (int index = 0; index < MemCounters; index++) begin
      inc_s1[MON_CNT_MEM_CORR+index] = mem_corrected_s1[index];
      inc_s1[MON_CNT_MEM_UE+index]   = mem_ue_s1[index];
    end
    inc_s1[MON_CNT_WB_DONE] = stage_s1.mem.wb_done;
    inc_s1[MON_CNT_WB_DROPPED] = stage_s1.mem.wb_dropped;
    for (int bank = 0; bank < BANKS; bank++) begin
      inc_s1[MON_CNT_SCRUB_PASS+bank] = INC_W'(stage_s1.mem.scrub_pass[bank]);
    end
    for (int code = 1; code <= MON_RESULTS; code++) begin
      inc_s1[MON_CNT_RESULT+code] = INC_W'(stage_s1.result[code-1]);
    end
    inc_s1[MON_CNT_SLVERR] = INC_W'(stage_s1.slverr);
    inc_s1[MON_CNT_OUT_MEM_UE] = INC_W'(stage_s1.out.mem_ue);
    inc_s1[MON_CNT_OUT_LANE_BAD] = INC_W'(stage_s1.out.lane_bad);
  end

  // Status events
  logic [MON_STATUS_W-1:0] status_s1;

  always_comb begin
    status_s1 = '0;
    status_s1[MON_ST_LANE_ERROR] = stage_s1.lane_bad != '0;
    status_s1[MON_ST_ALIGN_LOST] = stage_s1.lane_lost != '0;
    status_s1[MON_ST_CAL_UE_A] = stage_s1.mem.ue[TableCal][BankA] != '0;
    status_s1[MON_ST_CAL_UE_B] = stage_s1.mem.ue[TableCal][BankB] != '0;
    status_s1[MON_ST_JET_UE_A] = stage_s1.mem.ue[TableJet][BankA] != '0;
    status_s1[MON_ST_JET_UE_B] = stage_s1.mem.ue[TableJet][BankB] != '0;
    status_s1[MON_ST_CORRECTED] = stage_s1.mem.corrected != '0;
    status_s1[MON_ST_WB_DROPPED] = stage_s1.mem.wb_dropped != '0;
    status_s1[MON_ST_COMMIT_DONE] = stage_s1.result[RESULT_OK-1];
    status_s1[MON_ST_COMMIT_FAILED] = |stage_s1.result[RESULT_RESYNC-1:RESULT_MISMATCH-1];
    status_s1[MON_ST_ROLLBACK_DONE] = stage_s1.result[RESULT_ROLLBACK-1];
    status_s1[MON_ST_SLVERR] = stage_s1.slverr;
    status_s1[MON_ST_SPY_TRIGGERED] = stage_s1.spy.triggered;
    status_s1[MON_ST_SPY_FROZEN] = stage_s1.spy.frozen;
    status_s1[MON_ST_PLAYBACK_DONE] = stage_s1.spy.playback_done;
    status_s1[MON_ST_PLAYBACK_ERROR] = stage_s1.spy.playback_error;
  end

  // Stage 2
  logic [MON_WIDE_COUNTERS-1:0][INC_W-1:0] inc_q;
  logic [            LANES-1:0]            lane_bad_q;
  logic [            LANES-1:0]            lane_lost_q;
  logic [     MON_STATUS_W-1:0]            status_q;
  logic                                    stage2_busy;

  assign stage2_busy = (inc_q != '0) || (status_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
      lane_bad_q <= '0;
      lane_lost_q <= '0;
      status_q <= '0;
    end else if ((stage_s1 != '0) || stage2_busy) begin
      inc_q <= inc_s1;
      lane_bad_q <= stage_s1.lane_bad;
      lane_lost_q <= stage_s1.lane_lost;
      status_q <= status_s1;
    end
  end

  assign events_mon_inc_s2 = inc_q;
  assign events_mon_lane_bad_s2 = lane_bad_q;
  assign events_mon_lane_lost_s2 = lane_lost_q;
  assign events_mon_status_s2 = status_q;

endmodule
