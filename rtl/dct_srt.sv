// Sorter of the output lists. Jets go through a pipelined sorting network keyed by
// valid, ET and the inverted slot number, so the order is total and equal ET goes to the
// lower slot. The e/gamma and tau slots are read in chunks while their finders hold
// them, and each list is merged from the chunks by its own dct_srt_list. Both finders
// run on the same fixed schedule as the jets, so each list waits a fixed number of
// crossings and joins the jet list of the same crossing on the way out.
module dct_srt
  import dct_pkg::*;
#(
    parameter  int CORE      = 16,
    parameter  bit EGM_EN    = 1'b1,
    parameter  bit TAU_EN    = 1'b1,
    localparam int EG_SLOTS  = CORE * CORE / 4,
    localparam int TAU_SLOTS = CORE * CORE / 4,
    localparam int JET_SLOTS = CORE * CORE / 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  dct_eg_cand_t  [ EG_SLOTS-1:0] egm_srt_cands,
    input  logic                          egm_srt_valid,
    input  dct_xing_t                     egm_srt_xing,
    input  dct_tau_cand_t [TAU_SLOTS-1:0] tau_srt_cands,
    input  logic                          tau_srt_valid,
    input  dct_xing_t                     tau_srt_xing,
    input  dct_jet_t      [JET_SLOTS-1:0] jet_all_jets,
    input  logic                          jet_all_valid,
    input  dct_xing_t                     jet_all_xing,
    output dct_jet_t      [    TOP_N-1:0] srt_out_jets,
    output dct_eg_cand_t  [    TOP_N-1:0] srt_out_cands,
    output dct_tau_cand_t [TAU_TOP_N-1:0] srt_out_taus,
    output logic                          srt_out_valid,
    output dct_xing_t                     srt_out_xing
);

  localparam int JET_N = srt_jet_wires(CORE);
  localparam int JET_SLOT_W = $clog2(JET_N);
  localparam int JET_OUTPUTS = (JET_N < TOP_N) ? JET_N : TOP_N;
  localparam int JET_STAGES = sort_stages(JET_N, SRT_JET_LAYERS_PER_STAGE);

  // Cycles from the finder strobe to jet_all_valid of the same crossing, and to the
  // load of the output registers. The checker asserts the first.
  localparam int WINDOW_JET_SKEW = jet_done(CORE) - window_done(CORE);
  localparam int LIST_READ = WINDOW_JET_SKEW + JET_STAGES;

  typedef struct packed {
    logic valid;
    logic [JET_ET_W-1:0] et;
    logic [JET_SLOT_W-1:0] slot_rank;
    logic [CORE_PHI_W-1:0] phi;
    logic [CORE_ETA_W-1:0] eta;
  } jet_entry_t;

  localparam int JET_KEY_W = 1 + JET_ET_W + JET_SLOT_W;

  // Jet network
  jet_entry_t [JET_N-1:0] jet_entries;

  always_comb begin
    for (int slot = 0; slot < JET_N; slot++) begin
      jet_entries[slot] = '0;
      jet_entries[slot].slot_rank = ~JET_SLOT_W'(slot);
      if (slot < JET_SLOTS) begin
        jet_entries[slot].valid = jet_all_jets[slot].valid;
        jet_entries[slot].et = jet_all_jets[slot].et;
        jet_entries[slot].phi = jet_all_jets[slot].phi;
        jet_entries[slot].eta = jet_all_jets[slot].eta;
      end
    end
  end

  logic                         net_srt_jet_valid;
  jet_entry_t [JET_OUTPUTS-1:0] net_srt_jet_entries;
  dct_xing_t                    net_srt_jet_xing;

  dct_srt_net #(
      .N               (JET_N),
      .ENTRY_W         ($bits(jet_entry_t)),
      .KEY_W           (JET_KEY_W),
      .OUTPUTS         (JET_OUTPUTS),
      .TAG_W           ($bits(dct_xing_t)),
      .LAYERS_PER_STAGE(SRT_JET_LAYERS_PER_STAGE)
  ) u_net_jet (
      .clk               (clk),
      .rst_n             (rst_n),
      .srt_net_valid_s0  (jet_all_valid),
      .srt_net_entries_s0(jet_entries),
      .srt_net_tag_s0    (jet_all_xing),
      .net_srt_valid     (net_srt_jet_valid),
      .net_srt_entries   (net_srt_jet_entries),
      .net_srt_tag       (net_srt_jet_xing)
  );

  // Jet list, invalid entries as zero
  dct_jet_t [TOP_N-1:0] jet_list;

  always_comb begin
    jet_list = '0;
    for (int rank = 0; rank < JET_OUTPUTS; rank++) begin
      if (net_srt_jet_entries[rank].valid) begin
        jet_list[rank].valid = 1'b1;
        jet_list[rank].et = net_srt_jet_entries[rank].et;
        jet_list[rank].phi = net_srt_jet_entries[rank].phi;
        jet_list[rank].eta = net_srt_jet_entries[rank].eta;
      end
    end
  end

  // e/gamma list of the jets' crossing
  dct_eg_cand_t [TOP_N-1:0] eg_list;

  if (EGM_EN) begin : g_egm
    typedef struct packed {
      logic valid;
      logic [EG_ET_W-1:0] et;
      logic fg;
      logic iso;
      logic [CORE_PHI_W-1:0] phi;
      logic [CORE_ETA_W-1:0] eta;
    } eg_entry_t;

    eg_entry_t [EG_SLOTS-1:0] eg_entries;
    eg_entry_t [   TOP_N-1:0] list_srt_eg_entries;

    always_comb begin
      for (int slot = 0; slot < EG_SLOTS; slot++) begin
        eg_entries[slot].valid = egm_srt_cands[slot].valid;
        eg_entries[slot].et = egm_srt_cands[slot].et;
        eg_entries[slot].fg = egm_srt_cands[slot].fg;
        eg_entries[slot].iso = egm_srt_cands[slot].iso;
        eg_entries[slot].phi = egm_srt_cands[slot].phi;
        eg_entries[slot].eta = egm_srt_cands[slot].eta;
      end
    end

    dct_srt_list #(
        .FINDER_SLOTS(EG_SLOTS),
        .LENGTH      (TOP_N),
        .ENTRY_W     ($bits(eg_entry_t)),
        .KEY_W       (1 + EG_ET_W),
        .READ_DELAY  (LIST_READ)
    ) u_list_eg (
        .clk             (clk),
        .rst_n           (rst_n),
        .srt_list_entries(eg_entries),
        .srt_list_valid  (egm_srt_valid),
        .list_srt_entries(list_srt_eg_entries)
    );

    always_comb begin
      for (int rank = 0; rank < TOP_N; rank++) begin
        eg_list[rank].valid = list_srt_eg_entries[rank].valid;
        eg_list[rank].fg = list_srt_eg_entries[rank].fg;
        eg_list[rank].iso = list_srt_eg_entries[rank].iso;
        eg_list[rank].phi = list_srt_eg_entries[rank].phi;
        eg_list[rank].eta = list_srt_eg_entries[rank].eta;
        eg_list[rank].et = list_srt_eg_entries[rank].et;
      end
    end

    logic unused_eg_inputs;
    assign unused_eg_inputs = ^egm_srt_xing;
  end else begin : g_no_egm
    assign eg_list = '0;

    logic unused_eg_inputs;
    assign unused_eg_inputs = ^{egm_srt_cands, egm_srt_valid, egm_srt_xing};
  end

  // Tau list of the jets' crossing, with its own strobe, so it runs in the lite build
  if (TAU_EN) begin : g_tau
    typedef struct packed {
      logic valid;
      logic [TAU_ET_W-1:0] et;
      logic side;
      logic iso;
      logic [CORE_PHI_W-1:0] phi;
      logic [CORE_ETA_W-1:0] eta;
    } tau_entry_t;

    tau_entry_t    [TAU_SLOTS-1:0] tau_entries;
    tau_entry_t    [TAU_TOP_N-1:0] list_srt_tau_entries;
    dct_tau_cand_t [TAU_TOP_N-1:0] tau_list;

    always_comb begin
      for (int slot = 0; slot < TAU_SLOTS; slot++) begin
        tau_entries[slot].valid = tau_srt_cands[slot].valid;
        tau_entries[slot].et = tau_srt_cands[slot].et;
        tau_entries[slot].side = tau_srt_cands[slot].side;
        tau_entries[slot].iso = tau_srt_cands[slot].iso;
        tau_entries[slot].phi = tau_srt_cands[slot].phi;
        tau_entries[slot].eta = tau_srt_cands[slot].eta;
      end
    end

    dct_srt_list #(
        .FINDER_SLOTS(TAU_SLOTS),
        .LENGTH      (TAU_TOP_N),
        .ENTRY_W     ($bits(tau_entry_t)),
        .KEY_W       (1 + TAU_ET_W),
        .READ_DELAY  (LIST_READ)
    ) u_list_tau (
        .clk             (clk),
        .rst_n           (rst_n),
        .srt_list_entries(tau_entries),
        .srt_list_valid  (tau_srt_valid),
        .list_srt_entries(list_srt_tau_entries)
    );

    always_comb begin
      for (int rank = 0; rank < TAU_TOP_N; rank++) begin
        tau_list[rank].valid = list_srt_tau_entries[rank].valid;
        tau_list[rank].side = list_srt_tau_entries[rank].side;
        tau_list[rank].iso = list_srt_tau_entries[rank].iso;
        tau_list[rank].phi = list_srt_tau_entries[rank].phi;
        tau_list[rank].eta = list_srt_tau_entries[rank].eta;
        tau_list[rank].et = list_srt_tau_entries[rank].et;
      end
    end

    // Output register, loaded with the others
    always_ff @(posedge clk) begin
      if (net_srt_jet_valid) begin
        srt_out_taus <= tau_list;
      end
    end

    logic unused_tau_inputs;
    assign unused_tau_inputs = ^tau_srt_xing;
  end else begin : g_no_tau
    assign srt_out_taus = '0;

    logic unused_tau_inputs;
    assign unused_tau_inputs = ^{tau_srt_cands, tau_srt_valid, tau_srt_xing};
  end

  // Output registers, held until the next crossing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srt_out_valid <= 1'b0;
    end else if (net_srt_jet_valid || srt_out_valid) begin
      srt_out_valid <= net_srt_jet_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (net_srt_jet_valid) begin
      srt_out_jets  <= jet_list;
      srt_out_cands <= eg_list;
      srt_out_xing  <= net_srt_jet_xing;
    end
  end

endmodule
