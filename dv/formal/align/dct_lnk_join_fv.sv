// Formal harness of the relock at BCN 0: aligner, timing and a few lanes
module dct_lnk_join_fv
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter int LANES = 2,
    parameter int ORBIT_CROSSINGS = int'(ORBIT_LEN_MIN)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           mem_all_clear_done,
    input logic [   LANES-1:0]            cfg_lnk_lane_mask,
    input logic                           cfg_lnk_resync,
    input logic                           cfg_lnk_force_lock,
    input logic [ HX_DIRS-1:0]            cfg_lnk_hx_rx_en,
    input logic [HX_HOP_W-1:0]            cfg_lnk_hx_hop,
    input logic [   LANES-1:0][TAP_W-1:0] fv_skew
);

  localparam int ORBIT_CYCLES = ORBIT_CROSSINGS * WORDS_PER_XING;
  localparam int PHASE_W = $clog2(ORBIT_CYCLES);
  localparam logic [LANE_WORD_W-1:0] HEADER_WORD = {SYNC_MARKER, 1'b1, 55'b0};

  // Start in reset, and lane words count from a cycle after the release at the
  // earliest, as in dct_lnk
  logic fv_started = 1'b0;
  logic fv_out_of_reset_q = 1'b0;

  always_ff @(posedge clk) begin
    fv_started <= 1'b1;
    fv_out_of_reset_q <= rst_n;
  end

  always_comb begin
    if (!fv_started) assume (!rst_n);
    if (!fv_out_of_reset_q) assume (!mem_all_clear_done);
  end

  // Lane sources: one BC0 header per orbit of ORBIT_CROSSINGS crossings on every lane,
  // at a fixed skew of 0 to 2S from the orbit start. Masks, resyncs and FORCE_LOCK
  // are free. RX_EN holds still, so its mode is the one of every lock.
  logic [PHASE_W-1:0] fv_phase_q;
  logic [LANES-1:0][TAP_W-1:0] fv_skew_q;
  logic [HX_DIRS-1:0] fv_rx_en_q;
  logic fv_exchange;
  logic [TAP_W-1:0] fv_span;

  always_ff @(posedge clk) begin
    fv_phase_q <= fv_phase_q == PHASE_W'(ORBIT_CYCLES - 1) ? '0 : fv_phase_q + 1'b1;
    fv_skew_q  <= fv_skew;
    fv_rx_en_q <= cfg_lnk_hx_rx_en;
  end

  assign fv_exchange = cfg_lnk_hx_rx_en != '0;
  assign fv_span = fv_exchange ? TAP_W'(DESKEW_SPAN_EXCHANGE) : TAP_W'(DESKEW_SPAN_DUPLICATED);

  always_comb begin
    assume (fv_phase_q < PHASE_W'(ORBIT_CYCLES));
    for (int lane = 0; lane < LANES; lane++) begin
      assume (fv_skew[lane] <= 2 * fv_span);
    end
    if (fv_started) begin
      assume (fv_skew == fv_skew_q);
      assume (cfg_lnk_hx_rx_en == fv_rx_en_q);
    end
  end

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][LANE_WORD_W-1:0] lane_data;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_source
    assign lane_valid[lane] = 1'b1;
    assign lane_data[lane]  = fv_phase_q == PHASE_W'(fv_skew[lane]) ? HEADER_WORD : '0;
  end

  // Block under proof: lanes, aligner and timing as connected in dct_lnk
  logic [1:0] clear_done_q;
  logic lanes_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_done_q <= '0;
    end else if (!lanes_ready) begin
      clear_done_q <= {clear_done_q[0], mem_all_clear_done};
    end
  end

  assign lanes_ready = clear_done_q[1];

  logic [LANES-1:0] lane_align_bc0_s0;
  logic [LANES-1:0] lane_lnk_aligned;
  logic align_all_locked;
  logic align_cfg_seeking;
  logic align_cfg_force_pending;
  logic align_lane_lock;
  logic [LANES-1:0][TAP_W-1:0] align_lane_lock_tap;
  logic [LANES-1:0] align_lane_lock_aligned;
  logic [WORD_INDEX_W-1:0] align_timing_lock_word;
  logic align_lnk_exchange;
  logic align_cfg_exchange;
  logic [HX_HOP_W-1:0] align_hx_hop;
  logic [WORD_INDEX_W-1:0] timing_lane_word_s1;
  logic [BCN_W-1:0] timing_lane_bcn_s1;
  logic [ORBIT_W-1:0] timing_lnk_orbit_s1;
  logic timing_lane_relock;
  logic timing_lane_check;
  logic [dct_pkg::PHASE_W-1:0] timing_lnk_phase;
  logic timing_lnk_slot_start;
  logic timing_lnk_issue;
  dct_timing_t lnk_all_timing;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic unused_outputs;
    logic lane_spy_valid_s1;
    logic [LANE_WORD_W-1:0] lane_spy_data_s1;
    logic [PAYLOAD_W-1:0] lane_store_payload;
    logic lane_store_bad_s1;
    dct_lnk_check_t lane_lnk_check_s1;
    logic lane_lnk_error;
    logic lane_lnk_lost;
    logic lane_lnk_relocked;

    dct_lnk_lane #(
        .CORE   (16),
        .LANE_ID(lane)
    ) u_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .lane_valid_s0          (lane_valid[lane]),
        .lane_data_s0           (lane_data[lane]),
        .lnk_lane_enable        (lanes_ready),
        .cfg_lane_mask          (cfg_lnk_lane_mask[lane]),
        .timing_lane_word_s1    (timing_lane_word_s1),
        .timing_lane_bcn_s1     (timing_lane_bcn_s1),
        .timing_lane_relock     (timing_lane_relock),
        .timing_lane_check      (timing_lane_check),
        .align_lane_lock        (align_lane_lock),
        .align_lane_lock_tap    (align_lane_lock_tap[lane]),
        .align_lane_lock_aligned(align_lane_lock_aligned[lane]),
        .align_lane_unlock      (cfg_lnk_resync),
        .align_lane_exchange    (align_lnk_exchange),
        .cfg_lane_rx_en         (1'b0),
        .spy_lane_play_enable   (1'b0),
        .spy_lane_play_valid    (1'b0),
        .spy_lane_play_data     ('0),
        .lane_spy_valid_s1      (lane_spy_valid_s1),
        .lane_spy_data_s1       (lane_spy_data_s1),
        .lane_align_bc0_s0      (lane_align_bc0_s0[lane]),
        .lane_store_payload     (lane_store_payload),
        .lane_store_bad_s1      (lane_store_bad_s1),
        .lane_lnk_check_s1      (lane_lnk_check_s1),
        .lane_lnk_aligned       (lane_lnk_aligned[lane]),
        .lane_lnk_error         (lane_lnk_error),
        .lane_lnk_lost          (lane_lnk_lost),
        .lane_lnk_relocked      (lane_lnk_relocked)
    );
  end

  dct_lnk_align #(
      .LANES(LANES)
  ) u_align (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lnk_align_ready        (lanes_ready),
      .lane_align_bc0_s0      (lane_align_bc0_s0),
      .cfg_lnk_lane_mask      (cfg_lnk_lane_mask),
      .cfg_lnk_resync         (cfg_lnk_resync),
      .cfg_lnk_force_lock     (cfg_lnk_force_lock),
      .timing_align_issue     (timing_lnk_issue),
      .cfg_lnk_hx_rx_en       (cfg_lnk_hx_rx_en),
      .cfg_lnk_hx_hop         (cfg_lnk_hx_hop),
      .align_all_locked       (align_all_locked),
      .align_cfg_seeking      (align_cfg_seeking),
      .align_cfg_force_pending(align_cfg_force_pending),
      .align_lane_lock        (align_lane_lock),
      .align_lane_lock_tap    (align_lane_lock_tap),
      .align_lane_lock_aligned(align_lane_lock_aligned),
      .align_timing_lock_word (align_timing_lock_word),
      .align_lnk_exchange     (align_lnk_exchange),
      .align_cfg_exchange     (align_cfg_exchange),
      .align_hx_hop           (align_hx_hop)
  );

  dct_lnk_timing u_timing (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mem_all_clear_done    (mem_all_clear_done),
      .align_all_locked      (align_all_locked),
      .align_timing_lock     (align_lane_lock),
      .align_timing_lock_word(align_timing_lock_word),
      .cfg_lnk_resync        (cfg_lnk_resync),
      .cfg_lnk_orbit_len     (BCN_W'(ORBIT_CROSSINGS)),
      .cfg_lnk_orbit_preset  ('0),
      .timing_lane_word_s1   (timing_lane_word_s1),
      .timing_lane_bcn_s1    (timing_lane_bcn_s1),
      .timing_lnk_orbit_s1   (timing_lnk_orbit_s1),
      .timing_lane_relock    (timing_lane_relock),
      .timing_lane_check     (timing_lane_check),
      .timing_lnk_phase      (timing_lnk_phase),
      .timing_lnk_slot_start (timing_lnk_slot_start),
      .timing_lnk_issue      (timing_lnk_issue),
      .lnk_all_timing        (lnk_all_timing)
  );

  // Read point of the lock, as an orbit phase: the lock word says how far the
  // alignment register is past word 0 of the lock crossing
  logic fv_locked_q;
  logic [PHASE_W-1:0] fv_read_q;
  logic [PHASE_W:0] fv_read_sum;

  assign fv_read_sum = {1'b0, fv_phase_q} + PHASE_W'(ORBIT_CYCLES) - PHASE_W'(align_timing_lock_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_locked_q <= 1'b0;
      fv_read_q   <= '0;
    end else if (cfg_lnk_resync) begin
      fv_locked_q <= 1'b0;
    end else if (align_lane_lock) begin
      fv_locked_q <= 1'b1;
      fv_read_q <= fv_read_sum >= ORBIT_CYCLES ? PHASE_W'(fv_read_sum - ORBIT_CYCLES)
          : PHASE_W'(fv_read_sum);
    end
  end

  // Lemmas that make the proof inductive, proved with it. While locked, the crossing
  // in the alignment register is as far into the orbit as the orbit phase is past
  // the read point. Each delay line holds the headers of the cycles since the lanes
  // started.
  localparam int READY_W = $clog2(DESKEW_TAPS + 1);

  logic [READY_W-1:0] fv_ready_age_q;
  logic [PHASE_W+4:0] fv_crossing_sum;
  logic [PHASE_W-1:0] fv_elapsed;
  logic [  PHASE_W:0] fv_elapsed_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_ready_age_q <= '0;
    end else if (lanes_ready && fv_ready_age_q != READY_W'(DESKEW_TAPS)) begin
      fv_ready_age_q <= fv_ready_age_q + 1'b1;
    end
  end

  assign fv_elapsed_sum = {1'b0, fv_phase_q} + PHASE_W'(ORBIT_CYCLES) - fv_read_q;
  assign fv_elapsed = fv_elapsed_sum >= ORBIT_CYCLES ? PHASE_W'(fv_elapsed_sum - ORBIT_CYCLES)
      : PHASE_W'(fv_elapsed_sum);
  assign fv_crossing_sum = (PHASE_W + 5)'(timing_lane_bcn_s1[PHASE_W-1:0]) * WORDS_PER_XING
      + (PHASE_W + 5)'(timing_lane_word_s1) + 1'b1;

  always_comb begin
    if (rst_n && fv_started) begin
      assert (u_timing.orbit_len_q == ORBIT_LEN_RESET
              || u_timing.orbit_len_q == BCN_W'(ORBIT_CROSSINGS));
      if (fv_out_of_reset_q) begin
        assert (align_lnk_exchange == fv_exchange);
      end
      assert (fv_ready_age_q <= READY_W'(DESKEW_TAPS));
      assert (fv_read_q < PHASE_W'(ORBIT_CYCLES));
      if (u_align.collecting_q) begin
        assert (fv_ready_age_q >= READY_W'(u_align.offset_q));
      end
      if (u_align.collect_done_q) begin
        assert (fv_ready_age_q >= READY_W'(WORDS_PER_XING));
      end
      if (u_align.event_valid_q || u_align.decide_valid_q) begin
        assert (fv_ready_age_q >= READY_W'(WORDS_PER_XING + 1));
      end
      if (u_align.decide_valid_q) begin
        assert (fv_ready_age_q == READY_W'(DESKEW_TAPS));
      end
      if (fv_ready_age_q != '0) begin
        assert (lanes_ready);
      end
      if (fv_locked_q && int'(timing_lane_bcn_s1) >= FIRST_BCN) begin
        assert (u_timing.orbit_len_q == BCN_W'(ORBIT_CROSSINGS));
      end
      if (fv_locked_q) begin
        assert (align_all_locked);
        assert (!u_align.collecting_q && !u_align.collect_done_q && !u_align.event_valid_q
                && !u_align.decide_valid_q);
        assert (int'(timing_lane_bcn_s1) < ORBIT_CROSSINGS);
        assert (int'(timing_lane_word_s1) < WORDS_PER_XING);
        assert ((fv_crossing_sum == (PHASE_W + 5)'(fv_elapsed))
                || (fv_crossing_sum == (PHASE_W + 5)'(fv_elapsed) + (PHASE_W + 5)'(ORBIT_CYCLES)));
        assert (fv_ready_age_q == READY_W'(DESKEW_TAPS));
      end else begin
        assert (!align_all_locked);
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_line
    for (genvar position = 1; position < DESKEW_TAPS; position++) begin : g_position
      logic [  PHASE_W:0] arrival_sum;
      logic [PHASE_W-1:0] arrival;

      assign arrival_sum = {1'b0, fv_phase_q} + PHASE_W'(ORBIT_CYCLES) - PHASE_W'(position);
      assign arrival = arrival_sum >= ORBIT_CYCLES ? PHASE_W'(arrival_sum - ORBIT_CYCLES)
          : PHASE_W'(arrival_sum);

      always_comb begin
        if (rst_n && fv_started && int'(fv_ready_age_q) >= position) begin
          assert (g_lane[lane].u_lane.delay_bc0_q[position-1]
                  == (arrival == PHASE_W'(fv_skew[lane])));
        end
        if (rst_n && fv_started && int'(fv_ready_age_q) < position) begin
          assert (!g_lane[lane].u_lane.delay_bc0_q[position-1]);
        end
      end
    end
  end

  // While locked, every relock is at the read point of a BCN 0 crossing
  always_comb begin
    if (rst_n && fv_started && fv_locked_q) begin
      assert (timing_lane_relock == (fv_phase_q == fv_read_q));
    end
    if (rst_n && fv_started && !fv_locked_q) begin
      assert (!timing_lane_relock);
    end
  end

  // At a relock every unmasked lane whose header arrived 0 to 2S cycles before the
  // read point takes that tap, aligned or not, and every other lane keeps its tap.
  // An aligned lane's tap is always within 0 to 2S.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    logic [PHASE_W:0] distance_sum;
    logic [PHASE_W-1:0] distance;
    logic in_range;
    logic expect_q;
    logic keep_q;
    logic [TAP_W-1:0] tap_before_q;
    logic [TAP_W-1:0] expect_tap_q;

    assign distance_sum = {1'b0, fv_read_q} + PHASE_W'(ORBIT_CYCLES) - PHASE_W'(fv_skew[lane]);
    assign distance = distance_sum >= ORBIT_CYCLES ? PHASE_W'(distance_sum - ORBIT_CYCLES)
        : PHASE_W'(distance_sum);
    assign in_range = distance <= PHASE_W'(2 * fv_span);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_q <= 1'b0;
        keep_q <= 1'b0;
        tap_before_q <= '0;
        expect_tap_q <= '0;
      end else begin
        expect_q <= timing_lane_relock && !cfg_lnk_resync && !cfg_lnk_lane_mask[lane] && in_range;
        keep_q <= timing_lane_relock && !cfg_lnk_resync && (cfg_lnk_lane_mask[lane] || !in_range);
        tap_before_q <= g_lane[lane].u_lane.tap_q;
        expect_tap_q <= TAP_W'(distance);
      end
    end

    always_comb begin
      if (rst_n && fv_started) begin
        if (expect_q) begin
          assert (lane_lnk_aligned[lane]);
          assert (g_lane[lane].u_lane.tap_q == expect_tap_q);
        end
        if (keep_q) begin
          assert (g_lane[lane].u_lane.tap_q == tap_before_q);
        end
        if (lane_lnk_aligned[lane]) begin
          assert (g_lane[lane].u_lane.tap_q <= 2 * fv_span);
        end
      end
    end

    // A lane unaligned before the relock joins at the earliest tap, in each mode
    always_comb begin
      if (rst_n && fv_started && timing_lane_relock && !cfg_lnk_resync
          && !cfg_lnk_lane_mask[lane] && !lane_lnk_aligned[lane]
          && distance == PHASE_W'(2 * fv_span)) begin
        cover (!fv_exchange);
        cover (fv_exchange);
      end
    end
  end

endmodule
