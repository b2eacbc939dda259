// Tower frame store and row group readout.
// Each lane captures the payload of its crossing from the alignment register, and this unit
// reads it out as grid row groups in phases 0 to 7 of the next slot. Group 0 is loaded
// with the frame verdict in the same cycle as word 8 is checked. The next crossing
// starts to overwrite the payload two cycles later, so the groups whose words come
// back before their read are copied at the verdict and read from the copy.
module dct_lnk_store
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter  int CORE  = 16,
    localparam int GRID  = grid_edge(CORE),
    localparam int LANES = lane_count(CORE),
    localparam int TPC   = towers_per_cycle(CORE)
) (
    input logic clk,

    input logic [  LANES-1:0][PAYLOAD_W-1:0] lane_store_payload,
    input logic [  LANES-1:0]                lane_store_bad_s1,
    input logic [PHASE_W-1:0]                timing_store_phase,

    output dct_raw_tower_t [TPC-1:0] store_cal_towers,
    output logic           [TPC-1:0] store_cal_bad
);

  localparam int GROUPS = DATA_PHASES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int GROUP_ROWS = GRID / GROUPS;
  localparam int PATCHES_PER_ROW = GRID / LANE_PATCH;

  function automatic int tower_row(input int group, input int index);
    return GROUP_ROWS * group + index / GRID;
  endfunction

  function automatic int tower_lane(input int group, input int index);
    return (tower_row(group, index) / LANE_PATCH) * PATCHES_PER_ROW + (index % GRID) / LANE_PATCH;
  endfunction

  function automatic int tower_slot(input int group, input int index);
    return (tower_row(group, index) % LANE_PATCH) * LANE_PATCH + (index % GRID) % LANE_PATCH;
  endfunction

  // Word j of the next crossing is written at the end of phase j, and group g is
  // read at the end of phase g-1, so a group touched by a word below g-1 needs a copy
  function automatic bit group_held(input int group);
    bit held;
    held = 1'b0;
    for (int index = 0; index < TPC; index++) begin
      if (1 + RAW_TOWER_W * tower_slot(group, index) / LANE_WORD_W < group - 1) begin
        held = 1'b1;
      end
    end
    return held;
  endfunction

  logic verdict_cycle;
  logic load;
  logic [GROUP_W-1:0] next_group;

  assign verdict_cycle = timing_store_phase == MAINT_PHASE;
  assign load = timing_store_phase != PHASE_W'(DATA_PHASES - 1);
  assign next_group = verdict_cycle ? '0 : GROUP_W'(timing_store_phase) + 1'b1;

  // Lane verdicts for groups 1 to 7
  logic [LANES-1:0] lane_bad_q;

  always_ff @(posedge clk) begin
    if (verdict_cycle) begin
      lane_bad_q <= lane_store_bad_s1;
    end
  end

  // Group sources
  dct_raw_tower_t [GROUPS-1:0][TPC-1:0] group_towers;
  logic [GROUPS-1:0][TPC-1:0] group_bad;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    for (genvar index = 0; index < TPC; index++) begin : g_tower
      localparam int Lane = tower_lane(group, index);
      localparam int Slot = tower_slot(group, index);

      dct_raw_tower_t payload_tower;

      assign payload_tower = lane_store_payload[Lane][Slot*RAW_TOWER_W+:RAW_TOWER_W];

      if (group_held(group)) begin : g_held
        dct_raw_tower_t held_q;

        always_ff @(posedge clk) begin
          if (verdict_cycle) begin
            held_q <= payload_tower;
          end
        end

        assign group_towers[group][index] = held_q;
      end else begin : g_direct
        assign group_towers[group][index] = payload_tower;
      end

      if (group == 0) begin : g_verdict
        assign group_bad[group][index] = lane_store_bad_s1[Lane];
      end else begin : g_registered
        assign group_bad[group][index] = lane_bad_q[Lane];
      end
    end
  end

  // Output row group
  dct_raw_tower_t [TPC-1:0] towers_q;
  logic [TPC-1:0] bad_q;

  always_ff @(posedge clk) begin
    if (load) begin
      for (int index = 0; index < TPC; index++) begin
        bad_q[index] <= group_bad[next_group][index];
        towers_q[index] <= group_bad[next_group][index] ? '0 : group_towers[next_group][index];
      end
    end
  end

  assign store_cal_towers = towers_q;
  assign store_cal_bad = bad_q;

endmodule
