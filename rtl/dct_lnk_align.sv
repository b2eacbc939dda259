// Lane aligner: lock at a BC0 event, in the mode of the exchange setting.
// While the block is unlocked and the datapath is empty, the first BC0 header opens a
// collection of nine cycles that records every lane's first header by arrival offset. Three
// cycles later the window of S + 1 offsets with the most lanes is chosen (S = 4 on
// duplicated links, 5 in exchange mode), and the block locks if every unmasked lane
// sits in it or FORCE_LOCK is pending. A failed event frees the collection for the
// next header at once. The exchange setting (mode and hop) follows HX_CTRL one cycle
// late and holds still from the first header of a collection to its decision, and
// from a lock to the resync.
module dct_lnk_align
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter int LANES = 36
) (
    input logic clk,
    input logic rst_n,

    input logic                lnk_align_ready,
    input logic [   LANES-1:0] lane_align_bc0_s0,
    input logic [   LANES-1:0] cfg_lnk_lane_mask,
    input logic                cfg_lnk_resync,
    input logic                cfg_lnk_force_lock,
    input logic                timing_align_issue,
    input logic [ HX_DIRS-1:0] cfg_lnk_hx_rx_en,
    input logic [HX_HOP_W-1:0] cfg_lnk_hx_hop,

    output logic                               align_all_locked,
    output logic                               align_cfg_seeking,
    output logic                               align_cfg_force_pending,
    output logic                               align_lane_lock,
    output logic [       LANES-1:0][TAP_W-1:0] align_lane_lock_tap,
    output logic [       LANES-1:0]            align_lane_lock_aligned,
    output logic [WORD_INDEX_W-1:0]            align_timing_lock_word,
    output logic                               align_lnk_exchange,
    output logic                               align_cfg_exchange,
    output logic [    HX_HOP_W-1:0]            align_hx_hop
);

  localparam int OFFSETS = WORDS_PER_XING;
  localparam int SPAN_SHORT = DESKEW_SPAN_DUPLICATED;
  localparam int SPAN_LONG = DESKEW_SPAN_EXCHANGE;
  localparam int WINDOW_SHORT = SPAN_SHORT + 1;
  localparam int WINDOW_LONG = SPAN_LONG + 1;
  localparam int WINDOWS = OFFSETS - WINDOW_SHORT + 1;
  localparam int WINDOWS_LONG = OFFSETS - WINDOW_LONG + 1;
  localparam int OFFSET_W = $clog2(OFFSETS);
  localparam int WINDOW_INDEX_W = $clog2(WINDOWS);
  localparam int COUNT_W = $clog2(LANES + 1);

  // A new lock waits until the last processed crossing has left dct_out
  localparam int DRAIN_CYCLES = LATENCY - 2 + WORDS_PER_XING;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // The lock registers load at the end of cycle 11 after the first header, and
  // the read point is that header's cycle plus window plus S. The alignment register
  // then holds word (11 - S - window) of the BC0 crossing.
  localparam int LOCK_CYCLE = 11;

  function automatic logic [COUNT_W-1:0] count_ones(input logic [LANES-1:0] bits);
    logic [COUNT_W-1:0] level[2*LANES];
    int width;
    for (int index = 0; index < LANES; index++) begin
      level[index] = COUNT_W'(bits[index]);
    end
    width = LANES;
    while (width > 1) begin
      for (int index = 0; index < width / 2; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
      if (width % 2 == 1) begin
        level[width/2] = level[width-1];
      end
      width = (width + 1) / 2;
    end
    return level[0];
  endfunction

  logic locked_q;
  logic lock_now;
  logic [DRAIN_W-1:0] drain_q;
  logic seeking;

  assign seeking = lnk_align_ready && !locked_q && (drain_q == '0);

  // Exchange setting
  logic collect_open;
  logic collecting_q;
  logic collect_done_q;
  logic event_valid_q;
  logic setting_follow;
  logic exchange_q;
  logic [HX_HOP_W-1:0] hop_q;

  assign setting_follow = cfg_lnk_resync || !(locked_q || lock_now || collect_open
      || collecting_q || collect_done_q || event_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exchange_q <= 1'b0;
      hop_q <= '0;
    end else if (setting_follow) begin
      exchange_q <= cfg_lnk_hx_rx_en != '0;
      hop_q <= cfg_lnk_hx_hop;
    end
  end

  // Collection
  logic [OFFSET_W-1:0] offset_q;
  logic [LANES-1:0][OFFSETS-1:0] hits_q;
  logic collect_last;
  logic collect_stop;

  assign collect_open = seeking && !collecting_q && |lane_align_bc0_s0;
  assign collect_last = collecting_q && (int'(offset_q) == OFFSETS - 1);
  assign collect_stop = cfg_lnk_resync || lock_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collecting_q <= 1'b0;
      offset_q <= '0;
    end else if (collect_open || collecting_q) begin
      if (collect_stop || collect_last) begin
        collecting_q <= 1'b0;
        offset_q <= '0;
      end else if (collect_open) begin
        collecting_q <= 1'b1;
        offset_q <= OFFSET_W'(1);
      end else begin
        offset_q <= offset_q + 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_hits
    always_ff @(posedge clk) begin
      if (collect_open) begin
        hits_q[lane] <= OFFSETS'(lane_align_bc0_s0[lane]);
      end else if (collecting_q) begin
        hits_q[lane][offset_q] <= lane_align_bc0_s0[lane] && !(|hits_q[lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_done_q <= 1'b0;
    end else if (collect_last || collect_done_q) begin
      collect_done_q <= collect_last && !collect_stop;
    end
  end

  // Event stage: lanes per window. The last short window has no long one, so it
  // takes part on duplicated links only.
  logic [LANES-1:0][OFFSETS-1:0] event_hits_q;
  logic [WINDOWS-1:0][COUNT_W-1:0] event_count_q;
  logic [WINDOWS-1:0] event_all_in_q;
  logic [WINDOWS-1:0][LANES-1:0] window_inside;
  logic [WINDOWS-1:0][COUNT_W-1:0] window_count;
  logic [WINDOWS-1:0] window_all_in;

  for (genvar window = 0; window < WINDOWS; window++) begin : g_window
    if (window < WINDOWS_LONG) begin : g_both
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        assign window_inside[window][lane] = |hits_q[lane][window+:WINDOW_SHORT]
            || (exchange_q && hits_q[lane][window+WINDOW_SHORT]);
      end
    end else begin : g_short
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        assign window_inside[window][lane] = !exchange_q && |hits_q[lane][window+:WINDOW_SHORT];
      end
    end
    assign window_count[window] = count_ones(window_inside[window]);
    assign window_all_in[window] = &(window_inside[window] | cfg_lnk_lane_mask)
        && (window < WINDOWS_LONG || !exchange_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else if (collect_done_q || event_valid_q) begin
      event_valid_q <= collect_done_q && !collect_stop;
    end
  end

  // A new collection may open in this cycle, and it overwrites the hits only at
  // the end of it
  always_ff @(posedge clk) begin
    if (collect_done_q) begin
      event_hits_q   <= hits_q;
      event_count_q  <= window_count;
      event_all_in_q <= window_all_in;
    end
  end

  // Decision stage: the fullest window, the lowest on a tie
  logic [WINDOW_INDEX_W-1:0] best_window;
  logic [COUNT_W-1:0] best_count;
  logic best_all_in;
  logic force_pending_q;
  logic decide_valid_q;
  logic decide_lock_q;
  logic [WINDOW_INDEX_W-1:0] decide_window_q;

  always_comb begin
    best_window = '0;
    best_count  = event_count_q[0];
    best_all_in = event_all_in_q[0];
    for (int window = 1; window < WINDOWS; window++) begin
      if (event_count_q[window] > best_count) begin
        best_window = WINDOW_INDEX_W'(window);
        best_count  = event_count_q[window];
        best_all_in = event_all_in_q[window];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q  <= 1'b0;
      decide_lock_q   <= 1'b0;
      decide_window_q <= '0;
    end else if (event_valid_q || decide_valid_q) begin
      decide_valid_q  <= event_valid_q && !collect_stop;
      decide_lock_q   <= best_all_in || force_pending_q;
      decide_window_q <= best_window;
    end
  end

  // FORCE_LOCK is used up by the next event that reaches the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_pending_q <= 1'b0;
    end else if (cfg_lnk_force_lock || (event_valid_q && !collect_stop)) begin
      force_pending_q <= cfg_lnk_force_lock;
    end
  end

  assign lock_now = decide_valid_q && decide_lock_q && !cfg_lnk_resync;

  // Lock stage: a lane holds at most one hit, its first header, and takes tap
  // S - slot. The shift leaves zeros past offset 8, where the long window of the
  // last short one would end.
  logic [TAP_W-1:0] span;
  logic [WORD_INDEX_W-1:0] lock_word_base;

  assign span = exchange_q ? TAP_W'(SPAN_LONG) : TAP_W'(SPAN_SHORT);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lock_tap
    logic [OFFSETS-1:0] window_start_hits;
    logic [WINDOW_LONG-1:0] window_hits;
    logic [TAP_W-1:0] header_tap;

    assign window_start_hits = event_hits_q[lane] >> decide_window_q;
    assign window_hits[WINDOW_SHORT-1:0] = window_start_hits[WINDOW_SHORT-1:0];
    assign window_hits[WINDOW_SHORT] = exchange_q && window_start_hits[WINDOW_SHORT];

    always_comb begin
      header_tap = '0;
      for (int slot = 0; slot < WINDOW_LONG; slot++) begin
        if (window_hits[slot]) begin
          header_tap = span - TAP_W'(slot);
        end
      end
    end

    assign align_lane_lock_tap[lane] = header_tap;
    assign align_lane_lock_aligned[lane] = |window_hits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else if (lock_now || cfg_lnk_resync) begin
      locked_q <= !cfg_lnk_resync;
    end
  end

  // Datapath drain after a resync
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (timing_align_issue || drain_q != '0) begin
      drain_q <= timing_align_issue ? DRAIN_W'(DRAIN_CYCLES) : drain_q - 1'b1;
    end
  end

  assign align_all_locked = locked_q;
  assign align_cfg_seeking = seeking;
  assign align_cfg_force_pending = force_pending_q;
  assign align_lane_lock = lock_now;
  assign lock_word_base = exchange_q ? WORD_INDEX_W'(LOCK_CYCLE - SPAN_LONG)
      : WORD_INDEX_W'(LOCK_CYCLE - SPAN_SHORT);
  assign align_timing_lock_word = lock_word_base - WORD_INDEX_W'(decide_window_q);
  assign align_lnk_exchange = exchange_q;
  assign align_cfg_exchange = locked_q && exchange_q;
  assign align_hx_hop = hop_q;

endmodule
