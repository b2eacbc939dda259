// Sorter interface checks
module dct_srt_chk
  import dct_pkg::*;
#(
    parameter  int CORE            = 16,
    parameter  bit EGM_EN          = 1'b1,
    parameter  bit TAU_EN          = 1'b1,
    parameter  int WINDOW_JET_SKEW = 21,
    localparam int EG_SLOTS        = CORE * CORE / 4,
    localparam int TAU_SLOTS       = CORE * CORE / 4,
    localparam int JET_SLOTS       = CORE * CORE / 16,
    localparam int SRT_LATENCY     = srt_done(CORE) - jet_done(CORE)
) (
    input logic                          clk,
    input logic                          rst_n,
    input dct_eg_cand_t  [ EG_SLOTS-1:0] egm_srt_cands,
    input logic                          egm_srt_valid,
    input dct_xing_t                     egm_srt_xing,
    input dct_tau_cand_t [TAU_SLOTS-1:0] tau_srt_cands,
    input logic                          tau_srt_valid,
    input dct_xing_t                     tau_srt_xing,
    input dct_jet_t      [JET_SLOTS-1:0] jet_all_jets,
    input logic                          jet_all_valid,
    input dct_xing_t                     jet_all_xing,
    input dct_jet_t      [    TOP_N-1:0] srt_out_jets,
    input dct_eg_cand_t  [    TOP_N-1:0] srt_out_cands,
    input dct_tau_cand_t [TAU_TOP_N-1:0] srt_out_taus,
    input logic                          srt_out_valid,
    input dct_xing_t                     srt_out_xing
);

  localparam int SLOT_KEY_W = 8;
  localparam int JET_KEY_W = 1 + JET_ET_W + SLOT_KEY_W;
  localparam int EG_KEY_W = 1 + EG_ET_W + SLOT_KEY_W;
  localparam int TAU_KEY_W = 1 + TAU_ET_W + SLOT_KEY_W;

  // Rank keys: valid, ET, then the lower slot first
  function automatic logic [JET_KEY_W-1:0] jet_key(input dct_jet_t jet);
    int slot;
    slot = (int'(jet.phi) / 4) * (CORE / 4) + int'(jet.eta) / 4;
    return {jet.valid, jet.et, SLOT_KEY_W'(2 ** SLOT_KEY_W - 1 - slot)};
  endfunction

  function automatic logic [EG_KEY_W-1:0] eg_key(input logic valid, input logic [EG_ET_W-1:0] et,
                                                 input logic [CORE_PHI_W-1:0] phi,
                                                 input logic [CORE_ETA_W-1:0] eta);
    int slot;
    slot = (int'(phi) / 2) * (CORE / 2) + int'(eta) / 2;
    return {valid, et, SLOT_KEY_W'(2 ** SLOT_KEY_W - 1 - slot)};
  endfunction

  function automatic logic [TAU_KEY_W-1:0] tau_key(input dct_tau_cand_t tau);
    int slot;
    slot = (int'(tau.phi) / 2) * (CORE / 2) + int'(tau.eta) / 2;
    return {tau.valid, tau.et, SLOT_KEY_W'(2 ** SLOT_KEY_W - 1 - slot)};
  endfunction

  // Jet sideband SRT_LATENCY cycles back
  logic [SRT_LATENCY-1:0] chk_jet_valid;
  dct_xing_t [SRT_LATENCY-1:0] chk_jet_xing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_jet_valid <= '0;
    end else begin
      chk_jet_valid <= {chk_jet_valid[SRT_LATENCY-2:0], jet_all_valid};
    end
  end

  always_ff @(posedge clk) begin
    chk_jet_xing <= {chk_jet_xing[SRT_LATENCY-2:0], jet_all_xing};
  end

  // Result timing
  a_result_follows_jets :
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_all_valid |-> ##SRT_LATENCY srt_out_valid);

  a_result_has_jets :
  assert property (@(posedge clk) disable iff (!rst_n)
      srt_out_valid |-> chk_jet_valid[SRT_LATENCY-1]);

  a_result_bcn :
  assert property (@(posedge clk) disable iff (!rst_n)
      srt_out_valid |-> srt_out_xing == chk_jet_xing[SRT_LATENCY-1]);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) !srt_out_valid |-> $stable(
      srt_out_jets
  ) && $stable(
      srt_out_cands
  ) && $stable(
      srt_out_taus
  ) && $stable(
      srt_out_xing
  ));

  a_egm_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      egm_srt_valid |=> !egm_srt_valid ##1 !egm_srt_valid ##1 !egm_srt_valid ##1 !egm_srt_valid
      ##1 !egm_srt_valid ##1 !egm_srt_valid ##1 !egm_srt_valid ##1 !egm_srt_valid);

  a_tau_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tau_srt_valid |=> !tau_srt_valid ##1 !tau_srt_valid ##1 !tau_srt_valid ##1 !tau_srt_valid
      ##1 !tau_srt_valid ##1 !tau_srt_valid ##1 !tau_srt_valid ##1 !tau_srt_valid);

  // Sorted lists, invalid entries as zero
  logic jets_sorted;
  logic cands_sorted;
  logic taus_sorted;

  always_comb begin
    jets_sorted  = 1'b1;
    cands_sorted = 1'b1;
    taus_sorted  = 1'b1;
    for (int rank = 0; rank < TAU_TOP_N; rank++) begin
      if (!srt_out_taus[rank].valid && srt_out_taus[rank] != '0) taus_sorted = 1'b0;
      if (rank > 0 && srt_out_taus[rank].valid && tau_key(
              srt_out_taus[rank-1]
          ) <= tau_key(
              srt_out_taus[rank]
          )) begin
        taus_sorted = 1'b0;
      end
    end
    for (int rank = 0; rank < TOP_N; rank++) begin
      if (!srt_out_jets[rank].valid && srt_out_jets[rank] != '0) jets_sorted = 1'b0;
      if (!srt_out_cands[rank].valid && srt_out_cands[rank] != '0) cands_sorted = 1'b0;
      if (rank > 0) begin
        if (srt_out_jets[rank].valid && jet_key(
                srt_out_jets[rank-1]
            ) <= jet_key(
                srt_out_jets[rank]
            )) begin
          jets_sorted = 1'b0;
        end
        if (srt_out_cands[rank].valid && eg_key(
                srt_out_cands[rank-1].valid,
                srt_out_cands[rank-1].et,
                srt_out_cands[rank-1].phi,
                srt_out_cands[rank-1].eta
            ) <= eg_key(
                srt_out_cands[rank].valid,
                srt_out_cands[rank].et,
                srt_out_cands[rank].phi,
                srt_out_cands[rank].eta
            )) begin
          cands_sorted = 1'b0;
        end
      end
    end
  end

  a_jets_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) srt_out_valid |-> jets_sorted);

  a_cands_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) srt_out_valid |-> cands_sorted);

  a_taus_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) srt_out_valid |-> taus_sorted);

  if (!EGM_EN) begin : g_no_egm
    a_cands_zero :
    assert property (@(posedge clk) disable iff (!rst_n) srt_out_valid |-> srt_out_cands == '0);
  end

  if (!TAU_EN) begin : g_no_tau
    a_taus_zero :
    assert property (@(posedge clk) disable iff (!rst_n) srt_out_valid |-> srt_out_taus == '0);
  end

  // The jet list is the top 12 of its input: every sent jet was in it, and every
  // valid input jet is sent or ranks below the last one sent.
  dct_jet_t [JET_SLOTS-1:0] chk_jets_in;
  logic                     jets_complete;

  always_ff @(posedge clk) begin
    if (jet_all_valid) begin
      chk_jets_in <= jet_all_jets;
    end
  end

  always_comb begin
    jets_complete = 1'b1;
    for (int rank = 0; rank < TOP_N; rank++) begin
      logic present;
      present = !srt_out_jets[rank].valid;
      for (int slot = 0; slot < JET_SLOTS; slot++) begin
        if (chk_jets_in[slot].valid && jet_key(chk_jets_in[slot]) == jet_key(srt_out_jets[rank]))
          present = 1'b1;
      end
      if (!present) jets_complete = 1'b0;
    end
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      logic sent;
      sent = 1'b0;
      for (int rank = 0; rank < TOP_N; rank++) begin
        if (srt_out_jets[rank].valid && jet_key(chk_jets_in[slot]) == jet_key(srt_out_jets[rank]))
          sent = 1'b1;
      end
      if (chk_jets_in[slot].valid && !sent && !(srt_out_jets[TOP_N-1].valid && jet_key(
              chk_jets_in[slot]
          ) < jet_key(
              srt_out_jets[TOP_N-1]
          ))) begin
        jets_complete = 1'b0;
      end
    end
  end

  a_jets_top :
  assert property (@(posedge clk) disable iff (!rst_n) srt_out_valid |-> jets_complete);

  // Spacing of one crossing
  a_result_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      srt_out_valid |=> !srt_out_valid ##1 !srt_out_valid ##1 !srt_out_valid ##1 !srt_out_valid
      ##1 !srt_out_valid ##1 !srt_out_valid ##1 !srt_out_valid ##1 !srt_out_valid);

  // The e/gamma and tau slots of a crossing are handed over exactly WINDOW_JET_SKEW
  // cycles before its jets, which is what the fixed delays in the sorter rely on.
  localparam int LIST_DELAY = WINDOW_JET_SKEW + SRT_LATENCY;

  logic [WINDOW_JET_SKEW-1:0]            chk_eg_valid;
  logic [WINDOW_JET_SKEW-1:0][BCN_W-1:0] chk_eg_bcn;
  logic [WINDOW_JET_SKEW-1:0]            chk_tau_valid;
  logic [WINDOW_JET_SKEW-1:0][BCN_W-1:0] chk_tau_bcn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_eg_valid  <= '0;
      chk_tau_valid <= '0;
    end else begin
      chk_eg_valid  <= {chk_eg_valid[WINDOW_JET_SKEW-2:0], egm_srt_valid && egm_srt_xing.valid};
      chk_tau_valid <= {chk_tau_valid[WINDOW_JET_SKEW-2:0], tau_srt_valid && tau_srt_xing.valid};
    end
  end

  always_ff @(posedge clk) begin
    chk_eg_bcn  <= {chk_eg_bcn[WINDOW_JET_SKEW-2:0], egm_srt_xing.bcn};
    chk_tau_bcn <= {chk_tau_bcn[WINDOW_JET_SKEW-2:0], tau_srt_xing.bcn};
  end

  // Expected lists, each slot ranked against every other slot
  dct_eg_cand_t [TOP_N-1:0] eg_expected;
  dct_eg_cand_t [LIST_DELAY-1:0][TOP_N-1:0] chk_eg_expected;
  logic [LIST_DELAY-1:0] chk_eg_expected_valid;
  dct_tau_cand_t [TAU_TOP_N-1:0] tau_expected;
  dct_tau_cand_t [LIST_DELAY-1:0][TAU_TOP_N-1:0] chk_tau_expected;
  logic [LIST_DELAY-1:0] chk_tau_expected_valid;

  always_comb begin
    eg_expected = '0;
    for (int slot = 0; slot < EG_SLOTS; slot++) begin
      int rank;
      rank = 0;
      for (int other = 0; other < EG_SLOTS; other++) begin
        if (egm_srt_cands[other].valid && (eg_key(
                1'b1, egm_srt_cands[other].et, egm_srt_cands[other].phi, egm_srt_cands[other].eta
            ) > eg_key(
                1'b1, egm_srt_cands[slot].et, egm_srt_cands[slot].phi, egm_srt_cands[slot].eta
            ))) begin
          rank++;
        end
      end
      if (egm_srt_cands[slot].valid && rank < TOP_N) begin
        eg_expected[rank] = egm_srt_cands[slot];
      end
    end
  end

  always_comb begin
    tau_expected = '0;
    for (int slot = 0; slot < TAU_SLOTS; slot++) begin
      int rank;
      rank = 0;
      for (int other = 0; other < TAU_SLOTS; other++) begin
        if (tau_srt_cands[other].valid && tau_srt_cands[slot].valid && tau_key(
                tau_srt_cands[other]
            ) > tau_key(
                tau_srt_cands[slot]
            )) begin
          rank++;
        end
      end
      if (tau_srt_cands[slot].valid && rank < TAU_TOP_N) begin
        tau_expected[rank] = tau_srt_cands[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_eg_expected_valid  <= '0;
      chk_tau_expected_valid <= '0;
    end else begin
      chk_eg_expected_valid  <= {chk_eg_expected_valid[LIST_DELAY-2:0], egm_srt_valid};
      chk_tau_expected_valid <= {chk_tau_expected_valid[LIST_DELAY-2:0], tau_srt_valid};
    end
  end

  always_ff @(posedge clk) begin
    chk_eg_expected  <= {chk_eg_expected[LIST_DELAY-2:0], eg_expected};
    chk_tau_expected <= {chk_tau_expected[LIST_DELAY-2:0], tau_expected};
  end

  if (EGM_EN) begin : g_egm
    a_eg_skew :
    assert property (@(posedge clk) disable iff (!rst_n)
        jet_all_valid && jet_all_xing.valid |->
        chk_eg_valid[WINDOW_JET_SKEW-1] && chk_eg_bcn[WINDOW_JET_SKEW-1] == jet_all_xing.bcn);

    a_eg_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_eg_valid[WINDOW_JET_SKEW-1] |-> jet_all_valid && jet_all_xing.valid);

    // The e/gamma list is the top 12 of its crossing's slots, in order
    a_cands_top :
    assert property (@(posedge clk) disable iff (!rst_n)
        srt_out_valid && srt_out_xing.valid |->
        chk_eg_expected_valid[LIST_DELAY-1] && srt_out_cands == chk_eg_expected[LIST_DELAY-1]);
  end

  if (TAU_EN) begin : g_tau
    a_tau_skew :
    assert property (@(posedge clk) disable iff (!rst_n)
        jet_all_valid && jet_all_xing.valid |->
        chk_tau_valid[WINDOW_JET_SKEW-1] && chk_tau_bcn[WINDOW_JET_SKEW-1] == jet_all_xing.bcn);

    a_tau_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_tau_valid[WINDOW_JET_SKEW-1] |-> jet_all_valid && jet_all_xing.valid);

    // The tau list is the top 4 of its crossing's slots, in order
    a_taus_top :
    assert property (@(posedge clk) disable iff (!rst_n)
        srt_out_valid && srt_out_xing.valid |->
        chk_tau_expected_valid[LIST_DELAY-1] && srt_out_taus == chk_tau_expected[LIST_DELAY-1]);
  end

endmodule

bind dct_srt dct_srt_chk #(
    .CORE           (CORE),
    .EGM_EN         (EGM_EN),
    .TAU_EN         (TAU_EN),
    .WINDOW_JET_SKEW(WINDOW_JET_SKEW)
) u_dct_srt_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .egm_srt_cands(egm_srt_cands),
    .egm_srt_valid(egm_srt_valid),
    .egm_srt_xing (egm_srt_xing),
    .tau_srt_cands(tau_srt_cands),
    .tau_srt_valid(tau_srt_valid),
    .tau_srt_xing (tau_srt_xing),
    .jet_all_jets (jet_all_jets),
    .jet_all_valid(jet_all_valid),
    .jet_all_xing (jet_all_xing),
    .srt_out_jets (srt_out_jets),
    .srt_out_cands(srt_out_cands),
    .srt_out_taus (srt_out_taus),
    .srt_out_valid(srt_out_valid),
    .srt_out_xing (srt_out_xing)
);
