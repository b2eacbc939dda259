// One link lane: deskew taps, frame checks and the capture of the tower payload.
// The lane word goes through a ten-word delay line, and the tap picks the word that
// reaches the alignment register. At the BC0 crossing of every orbit the tap moves to
// a BC0 header among the 2S + 1 newest positions, which is how a lane relocks or
// joins after the lock. The CRC runs on the aligned words, so the verdict of word 8
// is ready one cycle after that word reaches the alignment register.
module dct_lnk_lane
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter int CORE    = 16,
    parameter int LANE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Link lane
    input logic                   lane_valid_s0,
    input logic [LANE_WORD_W-1:0] lane_data_s0,

    // Control
    input logic                    lnk_lane_enable,
    input logic                    cfg_lane_mask,
    input logic [WORD_INDEX_W-1:0] timing_lane_word_s1,
    input logic [       BCN_W-1:0] timing_lane_bcn_s1,
    input logic                    timing_lane_relock,
    input logic                    timing_lane_check,
    input logic                    align_lane_lock,
    input logic [       TAP_W-1:0] align_lane_lock_tap,
    input logic                    align_lane_lock_aligned,
    input logic                    align_lane_unlock,
    input logic                    align_lane_exchange,
    input logic                    cfg_lane_rx_en,

    // Spy tap and playback word
    input  logic                   spy_lane_play_enable,
    input  logic                   spy_lane_play_valid,
    input  logic [LANE_WORD_W-1:0] spy_lane_play_data,
    output logic                   lane_spy_valid_s1,
    output logic [LANE_WORD_W-1:0] lane_spy_data_s1,

    // Results
    output logic                           lane_align_bc0_s0,
    output logic           [PAYLOAD_W-1:0] lane_store_payload,
    output logic                           lane_store_bad_s1,
    output dct_lnk_check_t                 lane_lnk_check_s1,
    output logic                           lane_lnk_aligned,
    output logic                           lane_lnk_error,
    output logic                           lane_lnk_lost,
    output logic                           lane_lnk_relocked
);

  localparam int POSITIONS = DESKEW_TAPS;
  localparam int DELAY = DESKEW_TAPS - 1;
  localparam int CRC_W = dct_crc_pkg::CRC16_W;
  localparam int CRC_IN_W = CRC_W + LANE_WORD_W;
  localparam int PAYLOAD_WORDS = (PAYLOAD_W + LANE_WORD_W - 1) / LANE_WORD_W;
  localparam logic [LANE_ID_W-1:0] LANE_ID_VALUE = LANE_ID_W'(LANE_ID);
  localparam bit HALO_LANE = hx_lane_dir(CORE, LANE_ID) != HX_DIR_NONE;
  localparam logic [LANE_ID_W-1:0] SOURCE_ID_VALUE = LANE_ID_W'(hx_source_id(CORE, LANE_ID));
  localparam logic [SYNC_MARKER_W:0] BC0_HEADER = {SYNC_MARKER, 1'b1};

  // Word 0 fields
  localparam int MARKER_LSB = 56;
  localparam int BC0_BIT = 55;
  localparam int BCN_LSB = 40;
  localparam int LANE_ID_LSB = 32;

  // The CRC step is linear in the state and the word, so each state bit is the XOR
  // of a fixed set of inputs. The flat form keeps the tree log-deep where the
  // bit-serial loop would leave a 64-deep chain.
  function automatic logic [CRC_W-1:0][CRC_IN_W-1:0] crc_matrix();
    logic [CRC_W-1:0][CRC_IN_W-1:0] matrix;
    logic [CRC_W-1:0] column;
    matrix = '0;
    for (int input_bit = 0; input_bit < CRC_IN_W; input_bit++) begin
      if (input_bit < LANE_WORD_W) begin
        column = dct_crc_pkg::crc16_word('0, LANE_WORD_W'(1) << input_bit);
      end else begin
        column = dct_crc_pkg::crc16_word(CRC_W'(1) << (input_bit - LANE_WORD_W), '0);
      end
      for (int state_bit = 0; state_bit < CRC_W; state_bit++) begin
        matrix[state_bit][input_bit] = column[state_bit];
      end
    end
    return matrix;
  endfunction

  localparam logic [CRC_W-1:0][CRC_IN_W-1:0] CRC_MATRIX = crc_matrix();

  // Delay line
  logic [DELAY-1:0]                  delay_valid_q;
  logic [DELAY-1:0]                  delay_bc0_q;
  logic [DELAY-1:0][LANE_WORD_W-1:0] delay_data_q;
  logic                              port_bc0_s0;

  assign port_bc0_s0 = lane_valid_s0 && (lane_data_s0[LANE_WORD_W-1:BC0_BIT] == BC0_HEADER);
  assign lane_align_bc0_s0 = port_bc0_s0 && !cfg_lane_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
      delay_bc0_q   <= '0;
    end else if (lnk_lane_enable) begin
      delay_valid_q <= {delay_valid_q[DELAY-2:0], lane_valid_s0};
      delay_bc0_q   <= {delay_bc0_q[DELAY-2:0], port_bc0_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (lnk_lane_enable) begin
      delay_data_q <= {delay_data_q[DELAY-2:0], lane_data_s0};
    end
  end

  // Tap positions, 0 at the port
  logic [  POSITIONS-1:0]                  position_valid;
  logic [  POSITIONS-1:0]                  position_bc0;
  logic [  POSITIONS-1:0][LANE_WORD_W-1:0] position_data;
  logic                                    tap_valid;
  logic [LANE_WORD_W-1:0]                  tap_data;

  assign position_valid = {delay_valid_q, lane_valid_s0};
  assign position_bc0   = {delay_bc0_q, port_bc0_s0};
  assign position_data  = {delay_data_q, lane_data_s0};

  // Relock over taps 0 to 2S of the held mode. Payload words can carry the header
  // pattern too, so an aligned lane whose own tap still holds a header keeps it, and
  // otherwise the newest header wins.
  logic [POSITIONS-1:0] relock_range;
  logic [POSITIONS-1:0] range_bc0;
  logic [    TAP_W-1:0] tap_q;
  logic                 aligned_q;
  logic [    RUN_W-1:0] bad_run_q;
  logic [    TAP_W-1:0] newest_tap;
  logic                 header_at_tap;
  logic [    TAP_W-1:0] relock_tap;
  logic                 relock_take;
  logic [    TAP_W-1:0] tap_select;

  always_comb begin
    for (int position = 0; position < POSITIONS; position++) begin
      relock_range[position] = position <= 2 * DESKEW_SPAN_DUPLICATED || align_lane_exchange;
    end
  end

  assign range_bc0 = position_bc0 & relock_range;

  always_comb begin
    newest_tap = '0;
    header_at_tap = 1'b0;
    for (int position = POSITIONS - 1; position >= 0; position--) begin
      if (range_bc0[position]) begin
        newest_tap = TAP_W'(position);
      end
      if (int'(tap_q) == position) begin
        header_at_tap = range_bc0[position];
      end
    end
  end

  assign relock_tap  = aligned_q && header_at_tap ? tap_q : newest_tap;
  assign relock_take = timing_lane_relock && !cfg_lane_mask && |range_bc0;
  assign tap_select  = relock_take ? relock_tap : tap_q;

  always_comb begin
    tap_valid = position_valid[0];
    tap_data  = position_data[0];
    for (int position = 1; position < POSITIONS; position++) begin
      if (int'(tap_select) == position) begin
        tap_valid = position_valid[position];
        tap_data  = position_data[position];
      end
    end
  end

  // Alignment register. A played word replaces the deskewed one here, so it goes
  // through the same checks.
  logic                   aligned_valid_s1;
  logic [LANE_WORD_W-1:0] aligned_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_valid_s1 <= 1'b0;
    end else if (lnk_lane_enable) begin
      aligned_valid_s1 <= spy_lane_play_enable ? spy_lane_play_valid : tap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lnk_lane_enable) begin
      aligned_data_s1 <= spy_lane_play_enable ? spy_lane_play_data : tap_data;
    end
  end

  assign lane_spy_valid_s1 = aligned_valid_s1;
  assign lane_spy_data_s1  = aligned_data_s1;

  // Running CRC over words 0 to 7
  logic                first_word_s1;
  logic                crc_word_s1;
  logic [   CRC_W-1:0] crc_state_s1;
  logic [   CRC_W-1:0] crc_next_s1;
  logic [CRC_IN_W-1:0] crc_input_s1;
  logic [   CRC_W-1:0] crc_q;

  assign first_word_s1 = timing_lane_word_s1 == '0;
  assign crc_word_s1   = int'(timing_lane_word_s1) < WORDS_PER_XING - 1;
  assign crc_state_s1  = first_word_s1 ? dct_crc_pkg::CRC16_INIT : crc_q;
  assign crc_input_s1  = {crc_state_s1, aligned_data_s1};

  for (genvar state_bit = 0; state_bit < CRC_W; state_bit++) begin : g_crc_bit
    assign crc_next_s1[state_bit] = ^(crc_input_s1 & CRC_MATRIX[state_bit]);
  end

  always_ff @(posedge clk) begin
    if (crc_word_s1) begin
      crc_q <= crc_next_s1;
    end
  end

  // Header and valid checks, collected until word 8. A halo lane compares its ID
  // with both expectations here, and RX_EN picks one at the verdict with LANE_MASK.
  logic marker_bad_q;
  logic lane_id_bad_q;
  logic lane_id_select;
  logic bcn_bad_q;
  logic bc0_bad_q;
  logic invalid_seen_q;

  always_ff @(posedge clk) begin
    if (first_word_s1) begin
      marker_bad_q  <= aligned_data_s1[LANE_WORD_W-1:MARKER_LSB] != SYNC_MARKER;
      lane_id_bad_q <= aligned_data_s1[LANE_ID_LSB+:LANE_ID_W] != LANE_ID_VALUE;
      bcn_bad_q     <= aligned_data_s1[BCN_LSB+:BCN_W] != timing_lane_bcn_s1;
      bc0_bad_q     <= aligned_data_s1[BC0_BIT] != (timing_lane_bcn_s1 == '0);
    end
  end

  if (HALO_LANE) begin : g_source_id
    logic source_id_bad_q;

    always_ff @(posedge clk) begin
      if (first_word_s1) begin
        source_id_bad_q <= aligned_data_s1[LANE_ID_LSB+:LANE_ID_W] != SOURCE_ID_VALUE;
      end
    end

    assign lane_id_select = cfg_lane_rx_en ? source_id_bad_q : lane_id_bad_q;
  end else begin : g_own_id
    logic unused_rx_en;

    assign unused_rx_en   = cfg_lane_rx_en;
    assign lane_id_select = lane_id_bad_q;
  end

  always_ff @(posedge clk) begin
    if (crc_word_s1) begin
      invalid_seen_q <= !aligned_valid_s1 || (!first_word_s1 && invalid_seen_q);
    end
  end

  // Verdict in the cycle of word 8
  dct_lnk_check_t check_s1;
  logic           frame_bad_s1;

  assign check_s1.word_invalid = invalid_seen_q || !aligned_valid_s1;
  assign check_s1.marker = marker_bad_q;
  assign check_s1.lane_id = lane_id_select;
  assign check_s1.bcn = bcn_bad_q;
  assign check_s1.bc0 = bc0_bad_q;
  assign check_s1.crc = aligned_data_s1[CRC_W-1:0] != crc_q;

  assign frame_bad_s1 = |check_s1;
  assign lane_lnk_check_s1 = check_s1;
  assign lane_store_bad_s1 = !aligned_q || cfg_lane_mask || frame_bad_s1;

  // Alignment state
  logic checked_bad;
  logic run_ends;

  assign checked_bad = timing_lane_check && aligned_q && frame_bad_s1;
  assign run_ends = checked_bad && (int'(bad_run_q) == BAD_RUN_UNLOCK - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_q <= '0;
      aligned_q <= 1'b0;
      bad_run_q <= '0;
    end else if (align_lane_unlock || align_lane_lock || relock_take || timing_lane_check) begin
      if (align_lane_unlock) begin
        aligned_q <= 1'b0;
        bad_run_q <= '0;
      end else if (align_lane_lock) begin
        tap_q <= align_lane_lock_tap;
        aligned_q <= align_lane_lock_aligned;
        bad_run_q <= '0;
      end else if (relock_take) begin
        // The run of bad frames goes on across a relock, and only a good frame ends it
        tap_q <= relock_tap;
        aligned_q <= 1'b1;
        if (run_ends) begin
          bad_run_q <= '0;
        end else if (checked_bad) begin
          bad_run_q <= bad_run_q + 1'b1;
        end else if (timing_lane_check) begin
          bad_run_q <= '0;
        end
      end else if (run_ends) begin
        aligned_q <= 1'b0;
        bad_run_q <= '0;
      end else if (checked_bad) begin
        bad_run_q <= bad_run_q + 1'b1;
      end else begin
        bad_run_q <= '0;
      end
    end
  end

  assign lane_lnk_aligned = aligned_q;
  assign lane_lnk_error = checked_bad;
  assign lane_lnk_lost = run_ends && !relock_take && !align_lane_unlock;
  assign lane_lnk_relocked = relock_take && !align_lane_unlock
      && (!aligned_q || run_ends || (relock_tap != tap_q));

  // Payload capture, words 1 to 6
  logic [PAYLOAD_W-1:0] payload_q;

  for (genvar chunk = 0; chunk < PAYLOAD_WORDS; chunk++) begin : g_payload_word
    localparam int ChunkW = (chunk + 1) * LANE_WORD_W <= PAYLOAD_W ? LANE_WORD_W
        : PAYLOAD_W - chunk * LANE_WORD_W;

    always_ff @(posedge clk) begin
      if (int'(timing_lane_word_s1) == chunk + 1) begin
        payload_q[chunk*LANE_WORD_W+:ChunkW] <= aligned_data_s1[ChunkW-1:0];
      end
    end
  end

  assign lane_store_payload = payload_q;

endmodule
