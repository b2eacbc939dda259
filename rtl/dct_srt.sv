// Top-12 sorter. Jets and e/gamma candidates go through separate pipelined sorting
// networks keyed by valid, ET and the inverted slot number, so the order is total and
// equal ET goes to the lower slot. The e/gamma list is ready a few crossings before
// the jets, so it waits in a small buffer keyed by BCN and joins the jet list of the
// same crossing on the way out.
module dct_srt
  import dct_pkg::*;
#(
    parameter  int CORE      = 16,
    parameter  bit EGM_EN    = 1'b1,
    localparam int EG_SLOTS  = CORE * CORE / 4,
    localparam int JET_SLOTS = CORE * CORE / 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  dct_eg_cand_t [ EG_SLOTS-1:0] egm_srt_cands,
    input  logic                         egm_srt_valid,
    input  dct_xing_t                    egm_srt_xing,
    input  dct_jet_t     [JET_SLOTS-1:0] jet_all_jets,
    input  logic                         jet_all_valid,
    input  dct_xing_t                    jet_all_xing,
    output dct_jet_t     [    TOP_N-1:0] srt_out_jets,
    output dct_eg_cand_t [    TOP_N-1:0] srt_out_cands,
    output logic                         srt_out_valid,
    output dct_xing_t                    srt_out_xing
);

  // The jet network has at least 16 wires, so its latency is the same for CORE 8
  localparam int JET_N = (JET_SLOTS > 16) ? 1 << $clog2(JET_SLOTS) : 16;
  localparam int JET_SLOT_W = $clog2(JET_N);
  localparam int JET_OUTPUTS = (JET_N < TOP_N) ? JET_N : TOP_N;
  localparam int EG_N = 1 << $clog2(EG_SLOTS);
  localparam int EG_SLOT_W = $clog2(EG_N);
  localparam int EG_OUTPUTS = (EG_N < TOP_N) ? EG_N : TOP_N;
  localparam int LIST_SLOTS = 4;
  localparam int LIST_W = $clog2(LIST_SLOTS);

  typedef struct packed {
    logic valid;
    logic [JET_ET_W-1:0] et;
    logic [JET_SLOT_W-1:0] slot_rank;
    logic [3:0] phi;
    logic [3:0] eta;
  } jet_entry_t;

  typedef struct packed {
    logic valid;
    logic [EG_ET_W-1:0] et;
    logic [EG_SLOT_W-1:0] slot_rank;
    logic fg;
    logic iso;
    logic [3:0] phi;
    logic [3:0] eta;
  } eg_entry_t;

  localparam int JET_KEY_W = 1 + JET_ET_W + JET_SLOT_W;
  localparam int EG_KEY_W = 1 + EG_ET_W + EG_SLOT_W;

  typedef struct packed {
    logic valid;
    logic [BCN_W-1:0] bcn;
  } eg_tag_t;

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
      .N      (JET_N),
      .ENTRY_W($bits(jet_entry_t)),
      .KEY_W  (JET_KEY_W),
      .OUTPUTS(JET_OUTPUTS),
      .TAG_W  ($bits(dct_xing_t))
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
    eg_entry_t [EG_N-1:0] eg_entries;

    always_comb begin
      for (int slot = 0; slot < EG_N; slot++) begin
        eg_entries[slot] = '0;
        eg_entries[slot].slot_rank = ~EG_SLOT_W'(slot);
        if (slot < EG_SLOTS) begin
          eg_entries[slot].valid = egm_srt_cands[slot].valid;
          eg_entries[slot].et = egm_srt_cands[slot].et;
          eg_entries[slot].fg = egm_srt_cands[slot].fg;
          eg_entries[slot].iso = egm_srt_cands[slot].iso;
          eg_entries[slot].phi = egm_srt_cands[slot].phi;
          eg_entries[slot].eta = egm_srt_cands[slot].eta;
        end
      end
    end

    eg_tag_t                    eg_tag;
    logic                       net_srt_eg_valid;
    eg_entry_t [EG_OUTPUTS-1:0] net_srt_eg_entries;
    eg_tag_t                    net_srt_eg_tag;

    assign eg_tag.valid = egm_srt_xing.valid;
    assign eg_tag.bcn   = egm_srt_xing.bcn;

    dct_srt_net #(
        .N      (EG_N),
        .ENTRY_W($bits(eg_entry_t)),
        .KEY_W  (EG_KEY_W),
        .OUTPUTS(EG_OUTPUTS),
        .TAG_W  ($bits(eg_tag_t))
    ) u_net_eg (
        .clk               (clk),
        .rst_n             (rst_n),
        .srt_net_valid_s0  (egm_srt_valid),
        .srt_net_entries_s0(eg_entries),
        .srt_net_tag_s0    (eg_tag),
        .net_srt_valid     (net_srt_eg_valid),
        .net_srt_entries   (net_srt_eg_entries),
        .net_srt_tag       (net_srt_eg_tag)
    );

    // Sorted lists by BCN. Four slots cover a skew of three crossings between the
    // e/gamma and jet results, and the newest match wins so that a list left over
    // from before a resync can't shadow a fresh one with the same BCN.
    logic         [LIST_SLOTS-1:0]            srt_srt_list_used;
    logic         [LIST_SLOTS-1:0][BCN_W-1:0] srt_srt_list_bcn;
    dct_eg_cand_t [LIST_SLOTS-1:0][TOP_N-1:0] srt_srt_list_cands;
    logic         [    LIST_W-1:0]            srt_srt_list_write;

    logic                                     list_store;
    dct_eg_cand_t [     TOP_N-1:0]            list_cands;

    assign list_store = net_srt_eg_valid && net_srt_eg_tag.valid;

    always_comb begin
      list_cands = '0;
      for (int rank = 0; rank < EG_OUTPUTS; rank++) begin
        if (net_srt_eg_entries[rank].valid) begin
          list_cands[rank].valid = 1'b1;
          list_cands[rank].fg = net_srt_eg_entries[rank].fg;
          list_cands[rank].iso = net_srt_eg_entries[rank].iso;
          list_cands[rank].phi = net_srt_eg_entries[rank].phi;
          list_cands[rank].eta = net_srt_eg_entries[rank].eta;
          list_cands[rank].et = net_srt_eg_entries[rank].et;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        srt_srt_list_used  <= '0;
        srt_srt_list_write <= '0;
      end else if (list_store) begin
        srt_srt_list_used[srt_srt_list_write] <= 1'b1;
        srt_srt_list_write <= srt_srt_list_write + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (list_store) begin
        srt_srt_list_bcn[srt_srt_list_write]   <= net_srt_eg_tag.bcn;
        srt_srt_list_cands[srt_srt_list_write] <= list_cands;
      end
    end

    always_comb begin
      eg_list = '0;
      for (int age = LIST_SLOTS; age >= 1; age--) begin
        logic [LIST_W-1:0] slot;
        slot = srt_srt_list_write - LIST_W'(age);
        if (srt_srt_list_used[slot] && (srt_srt_list_bcn[slot] == net_srt_jet_xing.bcn)) begin
          eg_list = srt_srt_list_cands[slot];
        end
      end
    end

    logic unused_eg_xing;
    assign unused_eg_xing = ^{egm_srt_xing.bc0, egm_srt_xing.orbit, egm_srt_xing.bank,
                              egm_srt_xing.lane_bad, egm_srt_xing.mem_ue, egm_srt_xing.playback};
  end else begin : g_no_egm
    assign eg_list = '0;

    logic unused_eg_inputs;
    assign unused_eg_inputs = ^{egm_srt_cands, egm_srt_valid, egm_srt_xing};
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
