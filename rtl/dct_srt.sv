// Top-12 sorter. Jets go through a pipelined sorting network keyed by valid, ET and the
// inverted slot number, so the order is total and equal ET goes to the lower slot. The
// e/gamma slots are taken in eight chunks of ascending slot number while dct_egm holds
// them, each chunk is sorted by a small network and merged into a running top-12 list.
// The finished list waits a fixed number of crossings and joins the jet list of the
// same crossing on the way out, because both finders run on the same fixed schedule.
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
  localparam int JET_LOG_N = $clog2(JET_N);
  localparam int JET_STAGES = (JET_LOG_N * (JET_LOG_N + 1) / 2 + 1) / 2;

  // e/gamma chunks, eight per crossing
  localparam int EG_CHUNKS = 8;
  localparam int EG_CHUNK_W = $clog2(EG_CHUNKS);
  localparam int EG_CHUNK = EG_SLOTS / EG_CHUNKS;
  localparam int EG_LOG_N = $clog2(EG_CHUNK);
  localparam int EG_RANK_W = (EG_CHUNK > 1) ? EG_LOG_N : 1;
  localparam int EG_LAYERS_PER_STAGE = 3;
  localparam int EG_STAGES =
      (EG_LOG_N * (EG_LOG_N + 1) / 2 + EG_LAYERS_PER_STAGE - 1) / EG_LAYERS_PER_STAGE;

  // egm_srt_valid to jet_all_valid of the same crossing, set by the schedules of dct_egm
  // and dct_jet. The checker asserts it, so a schedule change shows up there.
  localparam int EG_JET_SKEW = (CORE == 16) ? 21 : 13;

  // The list is complete EG_DONE cycles after egm_srt_valid and is read with the jet
  // list, so it waits in EG_HOLDS registers that each keep it for one crossing.
  localparam int EG_DONE = EG_CHUNKS + EG_STAGES;
  localparam int EG_HOLDS = (EG_JET_SKEW + JET_STAGES - EG_DONE - 1) / PHASES + 1;

  typedef struct packed {
    logic valid;
    logic [JET_ET_W-1:0] et;
    logic [JET_SLOT_W-1:0] slot_rank;
    logic [CORE_PHI_W-1:0] phi;
    logic [CORE_ETA_W-1:0] eta;
  } jet_entry_t;

  typedef struct packed {
    logic valid;
    logic [EG_ET_W-1:0] et;
    logic [EG_RANK_W-1:0] slot_rank;
    logic fg;
    logic iso;
    logic [CORE_PHI_W-1:0] phi;
    logic [CORE_ETA_W-1:0] eta;
  } eg_entry_t;

  typedef struct packed {
    logic first;
    logic last;
  } eg_tag_t;

  localparam int JET_KEY_W = 1 + JET_ET_W + JET_SLOT_W;
  localparam int EG_KEY_W = 1 + EG_ET_W + EG_RANK_W;

  if (EG_JET_SKEW + JET_STAGES <= EG_DONE) begin : g_schedule_error
    $error("dct_srt: the e/gamma list must be complete before the jet list");
  end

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
    // Chunk sequence, started by the hand-off of dct_egm
    logic                  srt_srt_chunk_active;
    logic [EG_CHUNK_W-1:0] srt_srt_chunk_index;
    logic                  chunk_read;
    logic [EG_CHUNK_W-1:0] chunk_index;

    assign chunk_read  = egm_srt_valid || srt_srt_chunk_active;
    assign chunk_index = egm_srt_valid ? '0 : srt_srt_chunk_index;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        srt_srt_chunk_active <= 1'b0;
        srt_srt_chunk_index  <= '0;
      end else if (chunk_read) begin
        srt_srt_chunk_active <= chunk_index != EG_CHUNK_W'(EG_CHUNKS - 1);
        srt_srt_chunk_index  <= chunk_index + 1'b1;
      end
    end

    // Chunk entries, invalid slots as zero
    eg_entry_t [EG_CHUNK-1:0] chunk_entries;

    always_comb begin
      for (int entry = 0; entry < EG_CHUNK; entry++) begin
        dct_eg_cand_t cand;
        cand = '0;
        for (int chunk = 0; chunk < EG_CHUNKS; chunk++) begin
          if (chunk_index == EG_CHUNK_W'(chunk)) begin
            cand = egm_srt_cands[chunk*EG_CHUNK+entry];
          end
        end
        chunk_entries[entry] = '0;
        chunk_entries[entry].slot_rank = ~EG_RANK_W'(entry);
        if (cand.valid) begin
          chunk_entries[entry].valid = 1'b1;
          chunk_entries[entry].et = cand.et;
          chunk_entries[entry].fg = cand.fg;
          chunk_entries[entry].iso = cand.iso;
          chunk_entries[entry].phi = cand.phi;
          chunk_entries[entry].eta = cand.eta;
        end
      end
    end

    logic                     srt_net_chunk_valid_s0;
    eg_entry_t [EG_CHUNK-1:0] srt_net_chunk_s0;
    eg_tag_t                  srt_net_chunk_tag_s0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        srt_net_chunk_valid_s0 <= 1'b0;
      end else if (chunk_read || srt_net_chunk_valid_s0) begin
        srt_net_chunk_valid_s0 <= chunk_read;
      end
    end

    always_ff @(posedge clk) begin
      if (chunk_read) begin
        srt_net_chunk_s0 <= chunk_entries;
        srt_net_chunk_tag_s0.first <= chunk_index == '0;
        srt_net_chunk_tag_s0.last <= chunk_index == EG_CHUNK_W'(EG_CHUNKS - 1);
      end
    end

    // Chunk sort
    logic                     net_srt_eg_valid;
    eg_entry_t [EG_CHUNK-1:0] net_srt_eg_entries;
    eg_tag_t                  net_srt_eg_tag;

    dct_srt_net #(
        .N               (EG_CHUNK),
        .ENTRY_W         ($bits(eg_entry_t)),
        .KEY_W           (EG_KEY_W),
        .OUTPUTS         (EG_CHUNK),
        .TAG_W           ($bits(eg_tag_t)),
        .LAYERS_PER_STAGE(EG_LAYERS_PER_STAGE)
    ) u_net_eg (
        .clk               (clk),
        .rst_n             (rst_n),
        .srt_net_valid_s0  (srt_net_chunk_valid_s0),
        .srt_net_entries_s0(srt_net_chunk_s0),
        .srt_net_tag_s0    (srt_net_chunk_tag_s0),
        .net_srt_valid     (net_srt_eg_valid),
        .net_srt_entries   (net_srt_eg_entries),
        .net_srt_tag       (net_srt_eg_tag)
    );

    // Merge into the running list. Every list entry comes from a lower slot than every
    // chunk entry, so ties go to the list and the keys compare valid and ET only. Both
    // sides are sorted, so an entry moves down by the number of entries of the other
    // side ahead of it, and that number is where a thermometer code steps.
    dct_eg_cand_t [   TOP_N-1:0]               srt_srt_run_list;
    dct_eg_cand_t [   TOP_N-1:0]               run_list;
    dct_eg_cand_t [EG_CHUNK-1:0]               chunk_list;
    logic         [   TOP_N-1:0][EG_CHUNK-1:0] chunk_ahead;
    dct_eg_cand_t [   TOP_N-1:0]               merged_list;

    assign run_list = net_srt_eg_tag.first ? '0 : srt_srt_run_list;

    always_comb begin
      for (int entry = 0; entry < EG_CHUNK; entry++) begin
        chunk_list[entry].valid = net_srt_eg_entries[entry].valid;
        chunk_list[entry].fg = net_srt_eg_entries[entry].fg;
        chunk_list[entry].iso = net_srt_eg_entries[entry].iso;
        chunk_list[entry].phi = net_srt_eg_entries[entry].phi;
        chunk_list[entry].eta = net_srt_eg_entries[entry].eta;
        chunk_list[entry].et = net_srt_eg_entries[entry].et;
      end
      for (int rank = 0; rank < TOP_N; rank++) begin
        for (int entry = 0; entry < EG_CHUNK; entry++) begin
          chunk_ahead[rank][entry] = {chunk_list[entry].valid, chunk_list[entry].et} >
              {run_list[rank].valid, run_list[rank].et};
        end
      end
    end

    always_comb begin
      merged_list = '0;
      for (int rank = 0; rank < TOP_N; rank++) begin
        for (int index = 0; index <= rank; index++) begin
          int ahead;
          ahead = rank - index;
          if (ahead <= EG_CHUNK && (ahead == 0 || chunk_ahead[index][ahead-1]) &&
              (ahead == EG_CHUNK || !chunk_ahead[index][ahead])) begin
            merged_list[rank] = merged_list[rank] | run_list[index];
          end
          if (index < EG_CHUNK && (ahead == 0 || !chunk_ahead[ahead-1][index]) &&
              chunk_ahead[ahead][index]) begin
            merged_list[rank] = merged_list[rank] | chunk_list[index];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (net_srt_eg_valid) begin
        srt_srt_run_list <= merged_list;
      end
    end

    // Fixed delay to the jet list
    logic                                   list_done;
    dct_eg_cand_t [EG_HOLDS-1:0][TOP_N-1:0] srt_srt_held_list;

    assign list_done = net_srt_eg_valid && net_srt_eg_tag.last;

    always_ff @(posedge clk) begin
      if (list_done) begin
        srt_srt_held_list[0] <= merged_list;
      end
    end

    if (EG_HOLDS > 1) begin : g_hold
      localparam int DONE_PIPE = PHASES * (EG_HOLDS - 1);

      logic [DONE_PIPE-1:0] srt_srt_done_pipe;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          srt_srt_done_pipe <= '0;
        end else if (list_done || (srt_srt_done_pipe != '0)) begin
          srt_srt_done_pipe <= {srt_srt_done_pipe[DONE_PIPE-2:0], list_done};
        end
      end

      for (genvar hold = 1; hold < EG_HOLDS; hold++) begin : g_stage
        always_ff @(posedge clk) begin
          if (srt_srt_done_pipe[PHASES*hold-1]) begin
            srt_srt_held_list[hold] <= srt_srt_held_list[hold-1];
          end
        end
      end
    end

    assign eg_list = srt_srt_held_list[EG_HOLDS-1];

    logic unused_eg_inputs;
    assign unused_eg_inputs = ^{egm_srt_xing, net_srt_eg_entries[0].slot_rank};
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
