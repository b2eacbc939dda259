// Top list of a finder's slots. The finder holds its slots for a crossing from its
// strobe on, and we read them in eight chunks of ascending slot number, one a cycle.
// Each chunk is sorted by a small network and merged into a running list, and the
// finished list waits in hold registers that each keep it for one crossing, until it is
// read READ_DELAY cycles after the strobe. An entry has its valid bit and ET on top.
module dct_srt_list
  import dct_pkg::*;
#(
    parameter int FINDER_SLOTS = 64,
    parameter int LENGTH       = TOP_N,
    parameter int ENTRY_W      = 25,
    parameter int KEY_W        = 15,
    parameter int READ_DELAY   = 26
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [FINDER_SLOTS-1:0][ENTRY_W-1:0] srt_list_entries,
    input  logic                                 srt_list_valid,
    output logic [      LENGTH-1:0][ENTRY_W-1:0] list_srt_entries
);

  localparam int CHUNKS = 8;
  localparam int CHUNK_W = $clog2(CHUNKS);
  localparam int CHUNK = FINDER_SLOTS / CHUNKS;
  localparam int RANK_W = (CHUNK > 1) ? $clog2(CHUNK) : 1;
  localparam int SORTED = (CHUNK < LENGTH) ? CHUNK : LENGTH;
  localparam int LAYERS_PER_STAGE = 3;
  localparam int STAGES = sort_stages(CHUNK, LAYERS_PER_STAGE);
  localparam int DATA_W = ENTRY_W - KEY_W;

  // The list is complete DONE cycles after the strobe
  localparam int DONE = CHUNKS + STAGES;
  localparam int HOLDS = (READ_DELAY - DONE - 1) / PHASES + 1;

  if (READ_DELAY <= DONE) begin : g_schedule_error
    $error("dct_srt_list: the list must be complete before it is read");
  end

  typedef struct packed {
    logic [KEY_W-1:0]  key;
    logic [RANK_W-1:0] slot_rank;
    logic [DATA_W-1:0] data;
  } net_entry_t;

  typedef struct packed {
    logic first;
    logic last;
  } chunk_tag_t;

  // Chunk sequence, started by the strobe
  logic               list_list_chunk_active;
  logic [CHUNK_W-1:0] list_list_chunk_index;
  logic               chunk_read;
  logic [CHUNK_W-1:0] chunk_index;

  assign chunk_read  = srt_list_valid || list_list_chunk_active;
  assign chunk_index = srt_list_valid ? '0 : list_list_chunk_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_list_chunk_active <= 1'b0;
      list_list_chunk_index  <= '0;
    end else if (chunk_read) begin
      list_list_chunk_active <= chunk_index != CHUNK_W'(CHUNKS - 1);
      list_list_chunk_index  <= chunk_index + 1'b1;
    end
  end

  // Chunk entries, invalid slots as zero, equal keys in slot order
  net_entry_t [CHUNK-1:0] chunk_entries;

  always_comb begin
    for (int entry = 0; entry < CHUNK; entry++) begin
      logic [ENTRY_W-1:0] slot_entry;
      slot_entry = '0;
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        if (chunk_index == CHUNK_W'(chunk)) begin
          slot_entry = srt_list_entries[chunk*CHUNK+entry];
        end
      end
      chunk_entries[entry] = '0;
      chunk_entries[entry].slot_rank = ~RANK_W'(entry);
      if (slot_entry[ENTRY_W-1]) begin
        chunk_entries[entry].key  = slot_entry[ENTRY_W-1-:KEY_W];
        chunk_entries[entry].data = slot_entry[DATA_W-1:0];
      end
    end
  end

  logic                   list_net_chunk_valid_s0;
  net_entry_t [CHUNK-1:0] list_net_chunk_s0;
  chunk_tag_t             list_net_chunk_tag_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_net_chunk_valid_s0 <= 1'b0;
    end else if (chunk_read || list_net_chunk_valid_s0) begin
      list_net_chunk_valid_s0 <= chunk_read;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_read) begin
      list_net_chunk_s0 <= chunk_entries;
      list_net_chunk_tag_s0.first <= chunk_index == '0;
      list_net_chunk_tag_s0.last <= chunk_index == CHUNK_W'(CHUNKS - 1);
    end
  end

  // Chunk sort
  logic                    net_list_valid;
  net_entry_t [SORTED-1:0] net_list_entries;
  chunk_tag_t              net_list_tag;

  dct_srt_net #(
      .N               (CHUNK),
      .ENTRY_W         ($bits(net_entry_t)),
      .KEY_W           (KEY_W + RANK_W),
      .OUTPUTS         (SORTED),
      .TAG_W           ($bits(chunk_tag_t)),
      .LAYERS_PER_STAGE(LAYERS_PER_STAGE)
  ) u_net (
      .clk               (clk),
      .rst_n             (rst_n),
      .srt_net_valid_s0  (list_net_chunk_valid_s0),
      .srt_net_entries_s0(list_net_chunk_s0),
      .srt_net_tag_s0    (list_net_chunk_tag_s0),
      .net_srt_valid     (net_list_valid),
      .net_srt_entries   (net_list_entries),
      .net_srt_tag       (net_list_tag)
  );

  // Merge into the running list. Every list entry comes from a lower slot than every
  // chunk entry, so ties go to the list and the keys compare valid and ET only. Both
  // sides are sorted, so an entry moves down by the number of entries of the other
  // side ahead of it, and that number is where a thermometer code steps.
  logic [LENGTH-1:0][ENTRY_W-1:0] list_list_run;
  logic [LENGTH-1:0][ENTRY_W-1:0] run_list;
  logic [SORTED-1:0][ENTRY_W-1:0] chunk_list;
  logic [LENGTH-1:0][ SORTED-1:0] chunk_ahead;
  logic [LENGTH-1:0][ENTRY_W-1:0] merged_list;

  assign run_list = net_list_tag.first ? '0 : list_list_run;

  always_comb begin
    for (int entry = 0; entry < SORTED; entry++) begin
      chunk_list[entry] = {net_list_entries[entry].key, net_list_entries[entry].data};
    end
    for (int rank = 0; rank < LENGTH; rank++) begin
      for (int entry = 0; entry < SORTED; entry++) begin
        chunk_ahead[rank][entry] =
            chunk_list[entry][ENTRY_W-1-:KEY_W] > run_list[rank][ENTRY_W-1-:KEY_W];
      end
    end
  end

  always_comb begin
    merged_list = '0;
    for (int rank = 0; rank < LENGTH; rank++) begin
      for (int index = 0; index <= rank; index++) begin
        int ahead;
        ahead = rank - index;
        if (ahead <= SORTED && (ahead == 0 || chunk_ahead[index][ahead-1]) &&
            (ahead == SORTED || !chunk_ahead[index][ahead])) begin
          merged_list[rank] = merged_list[rank] | run_list[index];
        end
        if (index < SORTED && (ahead == 0 || !chunk_ahead[ahead-1][index]) &&
            chunk_ahead[ahead][index]) begin
          merged_list[rank] = merged_list[rank] | chunk_list[index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (net_list_valid) begin
      list_list_run <= merged_list;
    end
  end

  // Own done strobe and hold registers
  logic                                      list_done;
  logic [HOLDS-1:0][LENGTH-1:0][ENTRY_W-1:0] list_list_held;

  assign list_done = net_list_valid && net_list_tag.last;

  always_ff @(posedge clk) begin
    if (list_done) begin
      list_list_held[0] <= merged_list;
    end
  end

  if (HOLDS > 1) begin : g_hold
    localparam int DONE_PIPE = PHASES * (HOLDS - 1);

    logic [DONE_PIPE-1:0] list_list_done_pipe;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_list_done_pipe <= '0;
      end else if (list_done || (list_list_done_pipe != '0)) begin
        list_list_done_pipe <= {list_list_done_pipe[DONE_PIPE-2:0], list_done};
      end
    end

    for (genvar hold = 1; hold < HOLDS; hold++) begin : g_stage
      always_ff @(posedge clk) begin
        if (list_list_done_pipe[PHASES*hold-1]) begin
          list_list_held[hold] <= list_list_held[hold-1];
        end
      end
    end
  end

  assign list_srt_entries = list_list_held[HOLDS-1];

  logic unused_slot_rank;
  assign unused_slot_rank = ^net_list_entries[0].slot_rank;

endmodule
