// Cover points of the tau tests
//
// Bound into dct_tau, so they exist only in the builds with the tau finder.
// Each point names the test plan case that must reach it.

module dct_tau_cover
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_tau_pkg::*;
#(
    parameter  int CORE          = 16,
    localparam int ROWS_PER_STEP = rows_per_step(CORE),
    localparam int WINDOW_ROWS   = ROWS_PER_STEP + 2 * TAU_ISO_REACH,
    localparam int WINDOW_COLS   = CORE + 2 * TAU_ISO_REACH,
    localparam int BLOCKS        = CORE / 2
) (
    input logic clk,
    input logic rst_n,

    input dct_params_t [BANKS-1:0] cfg_all_params,

    // Stage 1 inputs
    input logic step_active_s0,
    input logic step_tag_s0,
    input logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][TOWER_ET_W-1:0] total_s0,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] spike_s0,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_pass_s0,

    // Strips
    input logic step_valid_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] north_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] south_s1,

    // Cluster, window sum and isolation parameters
    input logic step_valid_s2,
    input dct_tau_sums_t [BLOCKS-1:0] sums_s2,
    input logic [TAU_SCALE_W-1:0] iso_scale_s2,
    input logic [TAU_FLOOR_W-1:0] iso_floor_s2
);

  localparam int CENTRE = TAU_ISO_REACH;

  // A tower that passes every test of the footprint except that it only equals
  // a tower two rows above it
  function automatic logic refused_by_tie(
      input logic [TAU_PHI_SPAN-1:0][TAU_ETA_SPAN-1:0][TOWER_ET_W-1:0] footprint, input logic spike,
      input logic [TOWER_ET_W-1:0] threshold);
    logic [TOWER_ET_W-1:0] value;
    logic pass;
    logic tie;
    value = footprint[TAU_PHI_REACH][TAU_ETA_REACH];
    pass  = (value != '0) && (value >= threshold) && !spike;
    tie   = 1'b0;
    for (int dp = 0; dp < TAU_PHI_SPAN; dp++) begin
      for (int de = 0; de < TAU_ETA_SPAN; de++) begin
        if (dp == TAU_PHI_SPAN - 1) begin
          pass = pass && (value >= footprint[dp][de]);
          tie  = tie || (value == footprint[dp][de]);
        end else if (dp > TAU_PHI_REACH || (dp == TAU_PHI_REACH && de > TAU_ETA_REACH)) begin
          pass = pass && (value > footprint[dp][de]);
        end else begin
          pass = pass && (value >= footprint[dp][de]);
        end
      end
    end
    return pass && tie;
  endfunction

  // Footprint conditions of the step's towers
  logic split_seed_s0;
  logic split_refused_s0;

  always_comb begin
    split_seed_s0 = 1'b0;
    split_refused_s0 = 1'b0;
    for (int row = 0; row < ROWS_PER_STEP; row++) begin
      for (int core_eta = 0; core_eta < CORE; core_eta++) begin
        logic [TAU_PHI_SPAN-1:0][TAU_ETA_SPAN-1:0][TOWER_ET_W-1:0] footprint;
        for (int dp = 0; dp < TAU_PHI_SPAN; dp++) begin
          for (int de = 0; de < TAU_ETA_SPAN; de++) begin
            footprint[dp][de] = total_s0[CENTRE+row-TAU_PHI_REACH+dp][CENTRE+core_eta-TAU_ETA_REACH+de];
          end
        end
        for (int de = 0; de < TAU_ETA_SPAN; de++) begin
          if (seed_pass_s0[row][core_eta] &&
              footprint[0][de] == footprint[TAU_PHI_REACH][TAU_ETA_REACH]) begin
            split_seed_s0 = 1'b1;
          end
        end
        if (refused_by_tie(
                footprint, spike_s0[row][core_eta], cfg_all_params[step_tag_s0].tau_seed_thr
            )) begin
          split_refused_s0 = 1'b1;
        end
      end
    end
  end

  // Strip, isolation and saturation conditions at seeds
  logic strip_tie_s1;
  logic floor_hit_s2;
  logic ratio_hit_s2;
  logic saturated_s2;

  always_comb begin
    strip_tie_s1 = 1'b0;
    for (int row = 0; row < ROWS_PER_STEP; row++) begin
      for (int core_eta = 0; core_eta < CORE; core_eta++) begin
        if (seed_s1[row][core_eta] && north_s1[row][core_eta] == south_s1[row][core_eta] &&
            north_s1[row][core_eta] != '0) begin
          strip_tie_s1 = 1'b1;
        end
      end
    end
  end

  always_comb begin
    floor_hit_s2 = 1'b0;
    ratio_hit_s2 = 1'b0;
    saturated_s2 = 1'b0;
    for (int block = 0; block < BLOCKS; block++) begin
      if (sums_s2[block].seed) begin
        if (32'(sums_s2[block].window) - 32'(sums_s2[block].cluster) == 32'(iso_floor_s2)) begin
          floor_hit_s2 = 1'b1;
        end
        if (32'(sums_s2[block].window) * (1 << RATIO_FRAC) ==
            32'(sums_s2[block].cluster) * 32'(iso_scale_s2)) begin
          ratio_hit_s2 = 1'b1;
        end
        if (32'(sums_s2[block].cluster) > 32'(TAU_ET_MAX)) begin
          saturated_s2 = 1'b1;
        end
      end
    end
  end

  // Split deposit, equal towers two rows apart (top_tau_split)
  c_tau_split_seed :
  cover property (@(posedge clk) disable iff (!rst_n) step_active_s0 && split_seed_s0);

  c_tau_split_refused :
  cover property (@(posedge clk) disable iff (!rst_n) step_active_s0 && split_refused_s0);

  // Equal nonzero strips, N taken (top_tau_strip_tie)
  c_tau_strip_tie :
  cover property (@(posedge clk) disable iff (!rst_n) step_valid_s1 && strip_tie_s1);

  // I at TAU_ISO_FLOOR and I * 128 at C * TAU_ISO_RATIO (top_tau_iso_boundary)
  c_tau_iso_floor :
  cover property (@(posedge clk) disable iff (!rst_n) step_valid_s2 && floor_hit_s2);

  c_tau_iso_ratio :
  cover property (@(posedge clk) disable iff (!rst_n) step_valid_s2 && ratio_hit_s2);

  // C above 16383 (top_tau_saturated)
  c_tau_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) step_valid_s2 && saturated_s2);

endmodule

bind dct_tau dct_tau_cover #(
    .CORE(CORE)
) u_dct_tau_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_all_params(cfg_all_params),
    .step_active_s0(step_active_s0),
    .step_tag_s0   (step_tag_s0),
    .total_s0      (store_column_total_s0),
    .spike_s0      (store_column_spike_s0),
    .seed_pass_s0  (u_column.seed_pass_s0),
    .step_valid_s1 (column_cand_valid_s1),
    .seed_s1       (column_cand_seed_s1),
    .north_s1      (column_cand_north_s1),
    .south_s1      (column_cand_south_s1),
    .step_valid_s2 (u_cand.step_valid_s2),
    .sums_s2       (u_cand.block_sums_s2),
    .iso_scale_s2  (u_cand.iso_scale_s2),
    .iso_floor_s2  (u_cand.iso_floor_s2)
);
