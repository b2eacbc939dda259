// Interface and schedule checks of dct_tau

module dct_tau_chk
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_tau_pkg::*;
#(
    parameter int CORE = 16,
    localparam int GRID = grid_edge(CORE),
    localparam int TPC = towers_per_cycle(CORE),
    localparam int ROWS_PER_STEP = rows_per_step(CORE),
    localparam int WINDOW_ROWS = ROWS_PER_STEP + 2 * TAU_ISO_REACH,
    localparam int WINDOW_COLS = CORE + 2 * TAU_ISO_REACH,
    localparam int CLUSTER_COLS = CORE + 2 * TAU_ETA_REACH,
    localparam int TAU_SLOTS = CORE * CORE / 4
) (
    input logic clk,
    input logic rst_n,

    input dct_params_t [BANKS-1:0] cfg_all_params,
    input dct_tower_t [TPC-1:0] cal_all_row,
    input logic cal_all_row_valid,
    input logic [ROW_GROUP_W-1:0] cal_all_row_index,
    input logic step_active_s0,
    input logic [STEP_W-1:0] step_index_s0,
    input logic step_tag_s0,
    input dct_xing_t step_xing,
    input logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][TOWER_ET_W-1:0] store_total_s0,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] store_spike_s0,

    input logic step_valid_s1,
    input logic step_tag_s1,
    input logic [ROWS_PER_STEP-1:0][CLUSTER_COLS-1:0][TAU_COLUMN3_W-1:0] column3_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] north_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] south_s1,
    input logic step_valid_s2,
    input logic step_valid_s3,
    input logic [STEP_W-1:0] step_index_s3,
    input dct_tau_result_t [ROWS_PER_STEP-1:0][CORE-1:0] cands_s3,

    input logic tau_srt_valid,
    input dct_tau_cand_t [TAU_SLOTS-1:0] tau_srt_cands
);

  localparam logic [ROW_GROUP_W-1:0] FIRST_STEP_GROUP = ROW_GROUP_W'(first_step_group(CORE));

  logic first_step_group_seen;
  logic last_step_s0;

  assign first_step_group_seen = cal_all_row_valid && (cal_all_row_index == FIRST_STEP_GROUP);
  assign last_step_s0 = step_active_s0 && (step_index_s0 == LAST_STEP);

  // Steps start in the cycle after the first step group, as in dct_egm
  a_step_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_step_group_seen |=> step_active_s0 && (step_index_s0 == '0));

  a_step_start_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step_active_s0 && (step_index_s0 == '0)) |-> $past(
      first_step_group_seen
  ));

  // Eight consecutive steps
  a_step_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step_active_s0 && (step_index_s0 != LAST_STEP)) |=>
      step_active_s0 && (step_index_s0 == $past(
      step_index_s0
  ) + STEP_W'(1)));

  a_step_end :
  assert property (@(posedge clk) disable iff (!rst_n) last_step_s0 |=> !step_active_s0);

  // The strobe comes a fixed count after the last step, once per crossing
  a_strobe_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_step_s0 && step_xing.valid) |-> ##RESULT_STAGES tau_srt_valid);

  a_strobe_cause :
  assert property (@(posedge clk) disable iff (!rst_n) tau_srt_valid |-> $past(
      last_step_s0, RESULT_STAGES
  ));

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tau_srt_valid |=> !tau_srt_valid [* (PHASES - 1)]);

  // Bank tag and tau words of the crossing, the same in every step. The old
  // bank must not change while the last crossing before a swap still runs its
  // steps, which reach into the next crossing.
  logic first_step_s0;
  logic step_tag_q;
  logic [TOWER_ET_W-1:0] seed_threshold_q;
  logic [TAU_FLOOR_W-1:0] iso_floor_q;
  logic [RATIO_W-1:0] iso_ratio_q;

  assign first_step_s0 = step_active_s0 && (step_index_s0 == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_tag_q <= 1'b0;
      seed_threshold_q <= '0;
      iso_floor_q <= '0;
      iso_ratio_q <= '0;
    end else if (first_step_s0) begin
      step_tag_q <= step_tag_s0;
      seed_threshold_q <= cfg_all_params[step_tag_s0].tau_seed_thr;
      iso_floor_q <= cfg_all_params[step_tag_s0].tau_iso_floor;
      iso_ratio_q <= cfg_all_params[step_tag_s0].tau_iso_ratio;
    end
  end

  a_step_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step_active_s0 && !first_step_s0) |->
      (step_tag_s0 == step_tag_q) &&
      (cfg_all_params[step_tag_s0].tau_seed_thr == seed_threshold_q));

  a_isolation_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_s1 |-> (step_tag_s1 == step_tag_q) &&
      (cfg_all_params[step_tag_s1].tau_iso_floor == iso_floor_q) &&
      (cfg_all_params[step_tag_s1].tau_iso_ratio == iso_ratio_q));

  // Rows of the last two crossings, as received
  localparam int ROWS_PER_GROUP = rows_per_group(CORE);
  localparam int HELD_CROSSINGS = 2;

  logic receive_parity_q;
  logic receive_parity;
  logic step_parity_q;
  logic [HELD_CROSSINGS-1:0][GRID-1:0] grid_written_q;
  logic [HELD_CROSSINGS-1:0][GRID-1:0][GRID-1:0][TOWER_ET_W-1:0] grid_total_q;
  logic [HELD_CROSSINGS-1:0][GRID-1:0][GRID-1:0] grid_spike_q;

  assign receive_parity = (cal_all_row_valid && (cal_all_row_index == '0)) ?
      !receive_parity_q : receive_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_parity_q <= 1'b0;
      step_parity_q <= 1'b0;
      grid_written_q <= '0;
    end else begin
      receive_parity_q <= receive_parity;
      if (first_step_group_seen) begin
        step_parity_q <= receive_parity;
      end
      if (cal_all_row_valid) begin
        if (cal_all_row_index == '0) begin
          grid_written_q[receive_parity] <= '0;
        end
        for (int row = 0; row < ROWS_PER_GROUP; row++) begin
          grid_written_q[receive_parity][ROWS_PER_GROUP*int'(cal_all_row_index)+row] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cal_all_row_valid) begin
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = 0; col < GRID; col++) begin
          grid_total_q[receive_parity][ROWS_PER_GROUP*int'(cal_all_row_index)+row][col] <=
              cal_all_row[row*GRID+col].total;
          grid_spike_q[receive_parity][ROWS_PER_GROUP*int'(cal_all_row_index)+row][col] <=
              cal_all_row[row*GRID+col].flags[FLAG_SPIKE];
        end
      end
    end
  end

  // Every step sees the 7x7 windows of its core rows in its own crossing. This
  // checks the depth of the row store against the step schedule, including the
  // rows that the next crossing overwrites while the last steps run at CORE 8.
  always_comb begin
    int grid_row;
    grid_row = 0;
    if (rst_n && step_active_s0) begin
      for (int row = 0; row < WINDOW_ROWS; row++) begin
        grid_row = HALO + ROWS_PER_STEP * int'(step_index_s0) - TAU_ISO_REACH + row;
        a_window_row_received : assert (grid_written_q[step_parity_q][grid_row]);
        for (int col = 0; col < WINDOW_COLS; col++) begin
          a_window_total :
          assert (store_total_s0[row][col] ==
                  grid_total_q[step_parity_q][grid_row][HALO-TAU_ISO_REACH+col]);
        end
      end
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          a_window_spike :
          assert (store_spike_s0[row][core_eta] == grid_spike_q[step_parity_q]
                  [HALO+ROWS_PER_STEP*int'(step_index_s0)+row][HALO+core_eta]);
        end
      end
    end
  end

  // The sorter reads the slots in the strobe cycle and after it, so they hold
  // until the next strobe
  a_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n) tau_srt_valid |=> $stable(
      tau_srt_cands
  ) [* (PHASES - 1)]);

  // ET is C saturated at 16383, with C formed here for every tower from the
  // stage 1 sums, so a seed select that takes another tower's inputs fails
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_CLUSTER_W-1:0] cluster_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_CLUSTER_W-1:0] cluster_s2;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_CLUSTER_W-1:0] cluster_s3;

  always_comb begin
    for (int row = 0; row < ROWS_PER_STEP; row++) begin
      for (int core_eta = 0; core_eta < CORE; core_eta++) begin
        cluster_s1[row][core_eta] = TAU_CLUSTER_W'(column3_s1[row][core_eta]) +
            TAU_CLUSTER_W'(column3_s1[row][core_eta+1]) +
            TAU_CLUSTER_W'(column3_s1[row][core_eta+2]) +
            ((north_s1[row][core_eta] >= south_s1[row][core_eta]) ?
                 TAU_CLUSTER_W'(north_s1[row][core_eta]) : TAU_CLUSTER_W'(south_s1[row][core_eta]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s1) begin
      cluster_s2 <= cluster_s1;
    end
    if (step_valid_s2) begin
      cluster_s3 <= cluster_s2;
    end
  end

  always_comb begin
    if (rst_n && step_valid_s3) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          if (cands_s3[row][core_eta].valid) begin
            a_et_saturated :
            assert (32'(cands_s3[row][core_eta].et) ==
                    ((32'(cluster_s3[row][core_eta]) > 32'(TAU_ET_MAX)) ?
                         32'(TAU_ET_MAX) : 32'(cluster_s3[row][core_eta])));
          end
        end
      end
    end
  end

  // Seeds of the crossing, complete in the cycle after the last step
  logic [CORE-1:0][CORE-1:0] seed_map_q;
  logic seed_map_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_map_q <= '0;
    end else if (step_valid_s3) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          seed_map_q[ROWS_PER_STEP*int'(step_index_s3)+row][core_eta] <=
              cands_s3[row][core_eta].valid;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_map_done_q <= 1'b0;
    end else if (step_valid_s3 || seed_map_done_q) begin
      seed_map_done_q <= step_valid_s3 && (step_index_s3 == LAST_STEP);
    end
  end

  // At most one seed per 2x2 block, and no seed inside another's footprint
  always_comb begin
    if (rst_n && seed_map_done_q) begin
      for (int phi = 0; phi < CORE; phi += 2) begin
        for (int eta = 0; eta < CORE; eta += 2) begin
          a_one_seed_per_block :
          assert (32'(seed_map_q[phi][eta]) + 32'(seed_map_q[phi][eta+1]) +
                  32'(seed_map_q[phi+1][eta]) + 32'(seed_map_q[phi+1][eta+1]) <= 1);
        end
      end
      for (int phi = 0; phi < CORE; phi++) begin
        for (int eta = 0; eta < CORE; eta++) begin
          for (int dp = 0; dp <= TAU_PHI_REACH; dp++) begin
            for (int de = -TAU_ETA_REACH; de <= TAU_ETA_REACH; de++) begin
              if ((dp > 0 || de > 0) && phi + dp < CORE && eta + de >= 0 && eta + de < CORE) begin
                a_seeds_apart : assert (!(seed_map_q[phi][eta] && seed_map_q[phi+dp][eta+de]));
              end
            end
          end
        end
      end
    end
  end

  // Records in range and in the slot of their 2x2 block
  always_comb begin
    if (rst_n && tau_srt_valid) begin
      for (int slot = 0; slot < TAU_SLOTS; slot++) begin
        if (tau_srt_cands[slot].valid) begin
          a_record_position :
          assert (32'(tau_srt_cands[slot].eta) < CORE && 32'(tau_srt_cands[slot].phi) < CORE);
          a_record_slot :
          assert ((32'(tau_srt_cands[slot].phi) / 2) * (CORE / 2) +
                  32'(tau_srt_cands[slot].eta) / 2 == slot);
          a_record_seed :
          assert (seed_map_q[int'(tau_srt_cands[slot].phi)][int'(tau_srt_cands[slot].eta)]);
        end
      end
    end
  end

endmodule

bind dct_tau dct_tau_chk #(
    .CORE(CORE)
) u_dct_tau_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_all_params(cfg_all_params),
    .cal_all_row(cal_all_row),
    .cal_all_row_valid(cal_all_row_valid),
    .cal_all_row_index(cal_all_row_index),
    .step_active_s0(step_active_s0),
    .step_index_s0(step_index_s0),
    .step_tag_s0(step_tag_s0),
    .step_xing(xing_hold_q),
    .store_total_s0(store_column_total_s0),
    .store_spike_s0(store_column_spike_s0),
    .step_valid_s1(column_cand_valid_s1),
    .step_tag_s1(column_cand_tag_s1),
    .column3_s1(column_cand_column3_s1),
    .north_s1(column_cand_north_s1),
    .south_s1(column_cand_south_s1),
    .step_valid_s2(u_cand.step_valid_s2),
    .step_valid_s3(step_valid_s3),
    .step_index_s3(step_index_s3),
    .cands_s3(cand_s3),
    .tau_srt_valid(tau_srt_valid),
    .tau_srt_cands(tau_srt_cands)
);
