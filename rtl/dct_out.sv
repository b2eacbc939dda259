// Output framer. Every phase 0 of a processed crossing is delayed by exactly 70 cycles
// to the first word of its two frames, whatever the other units do. On the way we take
// the sorter results and then the sums at fixed offsets, since each unit holds its
// result for one crossing only, and 69 cycles after phase 0 we load the header, both
// payloads and the tau words. The CRC-16 runs over the words as they leave and is sent
// as word 8.
module dct_out
  import dct_pkg::*;
  import dct_crc_pkg::*;
#(
    parameter  int CORE   = 16,
    parameter  bit EGM_EN = 1'b1,
    parameter  bit TAU_EN = 1'b1,
    localparam int LANES  = lane_count(CORE)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  dct_timing_t                                     lnk_all_timing,
    input  dct_jet_t       [    TOP_N-1:0]                  srt_out_jets,
    input  dct_eg_cand_t   [    TOP_N-1:0]                  srt_out_cands,
    input  dct_tau_cand_t  [TAU_TOP_N-1:0]                  srt_out_taus,
    input  logic                                            srt_out_valid,
    input  dct_xing_t                                       srt_out_xing,
    input  dct_sums_t                                       sum_out_sums,
    input  logic                                            sum_out_valid,
    input  dct_xing_t                                       sum_out_xing,
    input  dct_params_t    [    BANKS-1:0]                  cfg_all_params,
    input  logic           [    BANKS-1:0]                  cfg_out_configured,
    output logic           [OUT_LANES-1:0]                  out_valid,
    output logic           [OUT_LANES-1:0][LANE_WORD_W-1:0] out_data,
    output dct_out_event_t                                  out_mon_event
);

  // Cycles after phase 0, which comes two cycles after word 8 at the alignment point.
  // The sorter and the sums hold each crossing for nine cycles from the cycle that the
  // crossing schedule gives them, and each take sits in the middle of its hold.
  localparam int PHASE0_AFTER_WORD8 = 2;
  localparam int SRT_TAKE = srt_done(CORE) + PHASES / 2;
  localparam int SUM_TAKE = sum_done(CORE) + PHASES / 2;
  localparam int FRAME_LOAD = LATENCY - PHASE0_AFTER_WORD8 - 1;
  localparam int MARKS = FRAME_LOAD;

  // The assembled results are copied once more so that they are held until the frame
  // load even when the sums come early, as they do at CORE 8
  localparam int COPY_EARLIEST = FRAME_LOAD - PHASES + 1;
  localparam int COPY_TAKE = (SUM_TAKE >= COPY_EARLIEST) ? SUM_TAKE + 1 : COPY_EARLIEST;

  // Each take reads the previous register before it is reloaded
  if (SUM_TAKE <= SRT_TAKE || SUM_TAKE > SRT_TAKE + PHASES || COPY_TAKE > SUM_TAKE + PHASES ||
      COPY_TAKE >= FRAME_LOAD) begin : g_take_error
    $error("dct_out: result take points do not chain within one crossing");
  end

  localparam int PAYLOAD_WORDS = 6;
  localparam int PAYLOAD_W = PAYLOAD_WORDS * LANE_WORD_W;
  localparam int ENTRY_W = 24;
  localparam int LANE_BAD_W = LANES_MAX;
  localparam int RECORDS = 8;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int WORD_W = $clog2(WORDS_PER_XING);
  localparam int TAUS_PER_LANE = TAU_TOP_N / OUT_LANES;
  localparam logic [WORD_W-1:0] TauWord = WORD_W'(WORDS_PER_XING - 2);
  localparam logic [WORD_W-1:0] CrcWord = WORD_W'(WORDS_PER_XING - 1);

  typedef struct packed {
    logic [BCN_W-1:0]   bcn;
    logic [ORBIT_W-1:0] orbit;
  } record_t;

  // Lane 0 payload, from bit 383 down. The sums sit in the frame in the field order of
  // dct_sums_t.
  typedef struct packed {
    dct_sums_t sums;
    logic [TOP_N-1:0][ENTRY_W-1:0] jets;
  } jet_payload_t;

  // Lane 1 payload, from bit 383 down
  typedef struct packed {
    logic [PAYLOAD_W-LANE_BAD_W-TOP_N*ENTRY_W-1:0] zero;
    logic [TOP_N-1:0][ENTRY_W-1:0] cands;
    logic [LANE_BAD_W-1:0] lane_bad;
  } eg_payload_t;

  // Word 7 of each lane, lower rank in the low bits
  typedef struct packed {
    logic [LANE_WORD_W-TAUS_PER_LANE*ENTRY_W-1:0] zero;
    logic [TAUS_PER_LANE-1:0][ENTRY_W-1:0] taus;
  } tau_word_t;

  // Phase 0 marks
  logic xing_start;
  logic [MARKS-1:0] out_out_mark;

  assign xing_start = lnk_all_timing.running && (lnk_all_timing.phase == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_out_mark <= '0;
    end else if (xing_start || (out_out_mark != '0)) begin
      out_out_mark <= {out_out_mark[MARKS-2:0], xing_start};
    end
  end

  logic srt_take;
  logic sum_take;
  logic copy_take;
  logic frame_load;

  assign srt_take   = out_out_mark[SRT_TAKE-1];
  assign sum_take   = out_out_mark[SUM_TAKE-1];
  assign copy_take  = out_out_mark[COPY_TAKE-1];
  assign frame_load = out_out_mark[FRAME_LOAD-1];

  // Crossing records in flight, at most eight at nine cycles apart
  record_t [ RECORDS-1:0] out_out_record;
  logic    [RECORD_W-1:0] out_out_record_write;
  logic    [RECORD_W-1:0] out_out_record_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_out_record_write <= '0;
    end else if (xing_start) begin
      out_out_record_write <= out_out_record_write + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_out_record_read <= '0;
    end else if (frame_load) begin
      out_out_record_read <= out_out_record_read + 1'b1;
    end
  end

  record_t xing_record;

  assign xing_record.bcn   = lnk_all_timing.bcn;
  assign xing_record.orbit = lnk_all_timing.orbit;

  always_ff @(posedge clk) begin
    if (xing_start) begin
      out_out_record[out_out_record_write] <= xing_record;
    end
  end

  // Sorter results, then both results together. The sorter is done a crossing ahead
  // of the frame load, so its lists wait in a second register until the sums are in.
  typedef struct packed {
    dct_jet_t [TOP_N-1:0] jets;
    dct_eg_cand_t [TOP_N-1:0] cands;
    dct_tau_cand_t [TAU_TOP_N-1:0] taus;
    dct_xing_t srt_xing;
    dct_sums_t sums;
    logic sum_mem_ue;
  } results_t;

  dct_jet_t      [    TOP_N-1:0] out_out_jets;
  dct_eg_cand_t  [    TOP_N-1:0] out_out_cands;
  dct_tau_cand_t [TAU_TOP_N-1:0] out_out_taus;
  dct_xing_t                     out_out_srt_xing;
  results_t                      out_out_taken;
  results_t                      out_out_results;
  results_t                      results;

  always_ff @(posedge clk) begin
    if (srt_take) begin
      out_out_jets     <= srt_out_jets;
      out_out_cands    <= srt_out_cands;
      out_out_srt_xing <= srt_out_xing;
    end
  end

  if (TAU_EN) begin : g_tau_take
    always_ff @(posedge clk) begin
      if (srt_take) begin
        out_out_taus <= srt_out_taus;
      end
    end
  end else begin : g_no_tau_take
    assign out_out_taus = '0;

    logic unused_taus;
    assign unused_taus = ^srt_out_taus;
  end

  always_comb begin
    results.jets = out_out_jets;
    results.cands = out_out_cands;
    results.taus = out_out_taus;
    results.srt_xing = out_out_srt_xing;
    results.sums = sum_out_sums;
    results.sum_mem_ue = sum_out_xing.mem_ue;
  end

  always_ff @(posedge clk) begin
    if (sum_take) begin
      out_out_taken <= results;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_take) begin
      out_out_results <= out_out_taken;
    end
  end

  // The results are taken at fixed offsets. Their valids and the rest of the
  // sums sideband are only checked.
  logic unused_results;
  assign unused_results = ^{srt_out_valid, sum_out_valid, sum_out_xing.valid, sum_out_xing.bcn,
                            sum_out_xing.bc0, sum_out_xing.orbit, sum_out_xing.bank,
                            sum_out_xing.lane_bad, sum_out_xing.playback,
                            out_out_results.srt_xing.valid, out_out_results.srt_xing.bcn,
                            out_out_results.srt_xing.bc0, out_out_results.srt_xing.orbit};

  // Header
  record_t                         record;
  logic            [LANES_MAX-1:0] lane_bad_map;
  dct_out_header_t                 header;

  assign record = out_out_record[out_out_record_read];

  always_comb begin
    lane_bad_map = '0;
    lane_bad_map[LANES-1:0] = out_out_results.srt_xing.lane_bad[LANES-1:0];

    header = '0;
    header.marker = SYNC_MARKER;
    header.bc0 = (record.bcn == '0);
    header.bcn = record.bcn;
    header.epoch = cfg_all_params[out_out_results.srt_xing.bank].epoch;
    header.orbit = record.orbit;
    header.flags[HDR_TAU] = TAU_EN;
    header.flags[HDR_EGM] = EGM_EN;
    header.flags[HDR_BANK] = out_out_results.srt_xing.bank;
    header.flags[HDR_LANE_BAD] = |lane_bad_map;
    header.flags[HDR_PLAYBACK] = out_out_results.srt_xing.playback;
    header.flags[HDR_MEM_UE] = out_out_results.srt_xing.mem_ue || out_out_results.sum_mem_ue;
    header.flags[HDR_CONFIGURED] = cfg_out_configured[out_out_results.srt_xing.bank];
  end

  // Payloads
  jet_payload_t jet_payload;
  eg_payload_t  eg_payload;

  always_comb begin
    jet_payload = '0;
    eg_payload  = '0;
    for (int rank = 0; rank < TOP_N; rank++) begin
      if (out_out_results.jets[rank].valid) begin
        jet_payload.jets[rank] = {
          out_out_results.jets[rank].phi,
          out_out_results.jets[rank].eta,
          out_out_results.jets[rank].et
        };
      end
      if (out_out_results.cands[rank].valid) begin
        eg_payload.cands[rank] = {
          out_out_results.cands[rank].fg,
          out_out_results.cands[rank].iso,
          out_out_results.cands[rank].phi,
          out_out_results.cands[rank].eta,
          out_out_results.cands[rank].et
        };
      end
    end
    jet_payload.sums = out_out_results.sums;
    eg_payload.lane_bad = lane_bad_map;
  end

  // Tau words, taus 0 and 1 on lane 0 and taus 2 and 3 on lane 1
  tau_word_t [OUT_LANES-1:0] tau_words;

  always_comb begin
    tau_words = '0;
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      for (int index = 0; index < TAUS_PER_LANE; index++) begin
        dct_tau_cand_t tau;
        tau = out_out_results.taus[lane*TAUS_PER_LANE+index];
        if (tau.valid) begin
          tau_words[lane].taus[index] = {tau.side, tau.iso, tau.phi, tau.eta, tau.et};
        end
      end
    end
  end

  // Frame sequencer
  logic                                                          out_out_busy;
  logic      [   WORD_W-1:0]                                     out_out_word;
  logic      [OUT_LANES-1:0][PAYLOAD_WORDS-1:0][LANE_WORD_W-1:0] out_out_payload;
  tau_word_t [OUT_LANES-1:0]                                     out_out_tau_words;
  logic      [OUT_LANES-1:0][      CRC16_W-1:0]                  out_out_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_out_busy <= 1'b0;
      out_out_word <= '0;
    end else if (frame_load || out_out_busy) begin
      out_out_busy <= frame_load || (out_out_word != CrcWord);
      out_out_word <= frame_load ? WORD_W'(1) : out_out_word + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_load) begin
      out_out_payload[0] <= jet_payload;
      out_out_payload[1] <= eg_payload;
    end
  end

  if (TAU_EN) begin : g_tau_word
    always_ff @(posedge clk) begin
      if (frame_load) begin
        out_out_tau_words <= tau_words;
      end
    end
  end else begin : g_no_tau_word
    assign out_out_tau_words = '0;

    logic unused_tau_words;
    assign unused_tau_words = ^tau_words;
  end

  // Next word on each lane and the CRC after it
  logic [OUT_LANES-1:0][LANE_WORD_W-1:0] word_next;
  logic [OUT_LANES-1:0][    CRC16_W-1:0] crc_next;

  always_comb begin
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      word_next[lane] = '0;
      for (int word = 0; word < PAYLOAD_WORDS; word++) begin
        if (out_out_busy && (out_out_word == WORD_W'(word + 1))) begin
          word_next[lane] = out_out_payload[lane][word];
        end
      end
      if (out_out_busy && (out_out_word == TauWord)) begin
        word_next[lane] = out_out_tau_words[lane];
      end
      if (out_out_busy && (out_out_word == CrcWord)) begin
        word_next[lane] = LANE_WORD_W'(out_out_crc[lane]);
      end
      if (frame_load) begin
        word_next[lane] = header;
      end
      crc_next[lane] = crc16_word(frame_load ? CRC16_INIT : out_out_crc[lane], word_next[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (frame_load || (out_out_busy && (out_out_word < CrcWord))) begin
      out_out_crc <= crc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_data  <= '0;
    end else if (frame_load || out_out_busy || (out_valid != '0)) begin
      out_valid <= {OUT_LANES{frame_load || out_out_busy}};
      out_data  <= word_next;
    end
  end

  // Header flags for the monitor, with the header word
  dct_out_event_t event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (frame_load || (event_q != '0)) begin
      event_q.mem_ue   <= frame_load && header.flags[HDR_MEM_UE];
      event_q.lane_bad <= frame_load && header.flags[HDR_LANE_BAD];
    end
  end

  assign out_mon_event = event_q;

endmodule
