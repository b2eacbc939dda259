// Spy ring memories: capture writes, playback reads, output capture and the window.
// Each data SRAM holds four lanes of three words of every entry, so capture writes
// one group of SRAMs a cycle and playback reads one. The valid bits sit in their own
// SRAM, one row per word. The window reads a row and, for a write, writes the merged
// row back two cycles later, which is safe because the window is only used while
// capture, playback and output capture are idle.
module dct_spy_ring
  import dct_pkg::*;
  import dct_spy_pkg::*;
#(
    parameter int LANES = 36
) (
    input logic clk,
    input logic rst_n,

    // Capture, from the alignment register
    input logic                                   ctrl_ring_capture_s1,
    input spy_slot_t                              ctrl_ring_capture_slot_s1,
    input logic      [LANES-1:0]                  lnk_spy_valid_s1,
    input logic      [LANES-1:0][LANE_WORD_W-1:0] lnk_spy_data_s1,

    // Playback
    input  logic                                   ctrl_ring_play_read,
    input  spy_slot_t                              ctrl_ring_play_slot,
    input  logic      [LANES-1:0]                  regs_ring_play_lanes,
    output logic      [LANES-1:0]                  spy_lnk_play_enable,
    output logic      [LANES-1:0]                  spy_lnk_play_valid,
    output logic      [LANES-1:0][LANE_WORD_W-1:0] spy_lnk_play_data,

    // Output capture
    input logic                                       ctrl_ring_out_sample,
    input spy_slot_t                                  ctrl_ring_out_slot,
    input logic      [OUT_LANES-1:0][LANE_WORD_W-1:0] out_data,

    // Window
    input  spy_window_op_t                   regs_ring_op,
    output logic                             ring_regs_read_done,
    output logic           [LANE_WORD_W-1:0] ring_regs_read_data,
    output logic                             ring_regs_read_valid
);

  localparam int COLUMNS = LANES / LANES_PER_SRAM;
  localparam int COLUMN_W = $clog2(COLUMNS);

  if (LANES % LANES_PER_SRAM != 0 || LANES > VALID_SRAM_W) begin : g_lanes_error
    $error("dct_spy_ring: LANES must be a multiple of 4 and at most 39");
  end

  // Group select by comparison, since three groups leave a fourth index unused
  function automatic logic [DATA_SRAM_W-1:0] pick_row(
      input logic [GROUPS-1:0][DATA_SRAM_W-1:0] rows, input logic [GROUP_W-1:0] group);
    if (group == GROUP_W'(0)) begin
      return rows[0];
    end else if (group == GROUP_W'(1)) begin
      return rows[1];
    end
    return rows[2];
  endfunction

  function automatic logic [OUT_SRAM_W-1:0] pick_out_row(
      input logic [GROUPS-1:0][OUT_SRAM_W-1:0] rows, input logic [GROUP_W-1:0] group);
    if (group == GROUP_W'(0)) begin
      return rows[0];
    end else if (group == GROUP_W'(1)) begin
      return rows[1];
    end
    return rows[2];
  endfunction

  // Capture stage
  logic                                   capture_s2;
  spy_slot_t                              capture_slot_s2;
  logic      [LANES-1:0]                  capture_valid_s2;
  logic      [LANES-1:0][LANE_WORD_W-1:0] capture_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_s2 <= 1'b0;
    end else if (ctrl_ring_capture_s1 || capture_s2) begin
      capture_s2 <= ctrl_ring_capture_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_ring_capture_s1) begin
      capture_slot_s2  <= ctrl_ring_capture_slot_s1;
      capture_valid_s2 <= lnk_spy_valid_s1;
      capture_data_s2  <= lnk_spy_data_s1;
    end
  end

  // Output capture stage
  logic                                       out_write;
  spy_slot_t                                  out_slot;
  logic      [OUT_LANES-1:0][LANE_WORD_W-1:0] out_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write <= 1'b0;
    end else if (ctrl_ring_out_sample || out_write) begin
      out_write <= ctrl_ring_out_sample;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_ring_out_sample) begin
      out_slot <= ctrl_ring_out_slot;
      out_word <= out_data;
    end
  end

  // Window stages: the row read in the first, the merge in the second, the write
  // of a merged row in the third
  spy_window_op_t op_s2;
  logic op_valid_s2;
  logic merge_write;
  logic [COLUMN_W-1:0] merge_column;
  spy_slot_t merge_slot;
  logic [DATA_SRAM_W-1:0] merge_row;
  logic [VALID_SRAM_W-1:0] merge_valid_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
    end else if (regs_ring_op.valid || op_valid_s2) begin
      op_valid_s2 <= regs_ring_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_ring_op.valid) begin
      op_s2 <= regs_ring_op;
    end
  end

  // The stage keeps its own valid, reset, instead of the copied one
  logic unused_op_valid;

  assign unused_op_valid = op_s2.valid;

  logic window_input;
  logic window_output;

  assign window_input  = regs_ring_op.valid && !regs_ring_op.ring;
  assign window_output = regs_ring_op.valid && regs_ring_op.ring;

  // Input data SRAMs
  logic [COLUMNS-1:0][GROUPS-1:0][DATA_SRAM_W-1:0] data_rdata;
  logic [GROUP_W-1:0] capture_group;
  logic [GROUP_W-1:0] play_group;
  logic [GROUP_W-1:0] window_group;
  logic [GROUP_W-1:0] merge_group;

  assign capture_group = word_group(capture_slot_s2.word);
  assign play_group = word_group(ctrl_ring_play_slot.word);
  assign window_group = word_group(regs_ring_op.slot.word);
  assign merge_group = word_group(merge_slot.word);

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic                   ram_en;
      logic                   ram_we;
      logic [ RING_ROW_W-1:0] ram_addr;
      logic [DATA_SRAM_W-1:0] ram_wdata;
      logic                   capture_here;
      logic                   play_here;
      logic                   window_here;
      logic                   merge_here;

      assign capture_here = capture_s2 && (capture_group == GROUP_W'(group));
      assign play_here = ctrl_ring_play_read && (play_group == GROUP_W'(group));
      assign window_here = window_input && (window_group == GROUP_W'(group));
      assign merge_here = merge_write && (merge_group == GROUP_W'(group)) &&
          (merge_column == COLUMN_W'(column));

      assign ram_en = capture_here || play_here || window_here || merge_here;
      assign ram_we = capture_here || merge_here;

      always_comb begin
        ram_addr  = ring_row(ctrl_ring_play_slot);
        ram_wdata = merge_row;
        if (capture_here) begin
          ram_addr  = ring_row(capture_slot_s2);
          ram_wdata = capture_data_s2[column*LANES_PER_SRAM+:LANES_PER_SRAM];
        end else if (merge_here) begin
          ram_addr = ring_row(merge_slot);
        end else if (window_here) begin
          ram_addr = ring_row(regs_ring_op.slot);
        end
      end

      dct_sram_sp #(
          .DEPTH  (RING_DEPTH),
          .WIDTH  (DATA_SRAM_W),
          .SRAM_ID(SRAM_ID_SPY + GROUPS * column + group)
      ) u_sram (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (ram_we),
          .ram_addr (ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(data_rdata[column][group])
      );
    end
  end

  // Valid SRAM
  logic                    valid_en;
  logic                    valid_we;
  logic [VALID_ADDR_W-1:0] valid_addr;
  logic [VALID_SRAM_W-1:0] valid_wdata;
  logic [VALID_SRAM_W-1:0] valid_rdata;

  assign valid_en = capture_s2 || ctrl_ring_play_read || window_input || merge_write;
  assign valid_we = capture_s2 || merge_write;

  always_comb begin
    valid_addr  = valid_row(ctrl_ring_play_slot);
    valid_wdata = merge_valid_row;
    if (capture_s2) begin
      valid_addr  = valid_row(capture_slot_s2);
      valid_wdata = VALID_SRAM_W'(capture_valid_s2);
    end else if (merge_write) begin
      valid_addr = valid_row(merge_slot);
    end else if (window_input) begin
      valid_addr = valid_row(regs_ring_op.slot);
    end
  end

  dct_sram_sp #(
      .DEPTH  (VALID_DEPTH),
      .WIDTH  (VALID_SRAM_W),
      .SRAM_ID(SRAM_ID_SPY_VALID)
  ) u_valid_sram (
      .clk      (clk),
      .ram_en   (valid_en),
      .ram_we   (valid_we),
      .ram_addr (valid_addr),
      .ram_wdata(valid_wdata),
      .ram_rdata(valid_rdata)
  );

  // Output SRAMs
  logic [GROUPS-1:0][OUT_SRAM_W-1:0] out_rdata;
  logic [GROUP_W-1:0] out_group;
  logic [GROUP_W-1:0] window_out_group;

  assign out_group = word_group(out_slot.word);
  assign window_out_group = word_group(regs_ring_op.slot.word);

  for (genvar group = 0; group < GROUPS; group++) begin : g_out
    logic                  ram_en;
    logic                  ram_we;
    logic [RING_ROW_W-1:0] ram_addr;
    logic                  write_here;
    logic                  window_here;

    assign write_here = out_write && (out_group == GROUP_W'(group));
    assign window_here = window_output && (window_out_group == GROUP_W'(group));
    assign ram_en = write_here || window_here;
    assign ram_we = write_here;
    assign ram_addr = write_here ? ring_row(out_slot) : ring_row(regs_ring_op.slot);

    dct_sram_sp #(
        .DEPTH  (RING_DEPTH),
        .WIDTH  (OUT_SRAM_W),
        .SRAM_ID(SRAM_ID_SPY_OUT + group)
    ) u_sram (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_we   (ram_we),
        .ram_addr (ram_addr),
        .ram_wdata(out_word),
        .ram_rdata(out_rdata[group])
    );
  end

  // Playback words, registered before they reach the link lanes
  logic               play_s2;
  logic [GROUP_W-1:0] play_group_s2;
  logic               play_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      play_s2 <= 1'b0;
      play_active <= 1'b0;
    end else if (ctrl_ring_play_read || play_s2 || play_active) begin
      play_s2 <= ctrl_ring_play_read;
      play_active <= play_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_ring_play_read) begin
      play_group_s2 <= play_group;
    end
  end

  logic [COLUMNS-1:0][DATA_SRAM_W-1:0] play_rows;

  for (genvar column = 0; column < COLUMNS; column++) begin : g_play_row
    assign play_rows[column] = pick_row(data_rdata[column], play_group_s2);
  end

  always_ff @(posedge clk) begin
    if (play_s2) begin
      spy_lnk_play_data  <= play_rows;
      spy_lnk_play_valid <= valid_rdata[LANES-1:0];
    end
  end

  assign spy_lnk_play_enable = play_active ? regs_ring_play_lanes : '0;

  // Window read and merge
  logic [COLUMN_W-1:0] op_column;
  logic [SRAM_LANE_W-1:0] op_position;
  logic [GROUP_W-1:0] op_group;
  logic [DATA_SRAM_W-1:0] op_row;
  logic [LANE_WORD_W-1:0] op_word;

  assign op_column = COLUMN_W'(op_s2.lane[LANE_FIELD_W-1:SRAM_LANE_W]);
  assign op_position = op_s2.lane[SRAM_LANE_W-1:0];
  assign op_group = word_group(op_s2.slot.word);
  localparam int COLUMN_SLOTS = 1 << COLUMN_W;
  localparam int LANE_SLOTS = 1 << LANE_FIELD_W;

  logic [COLUMN_SLOTS-1:0][DATA_SRAM_W-1:0] op_rows;
  logic [OUT_SRAM_W-1:0] op_out_row;

  for (genvar column = 0; column < COLUMN_SLOTS; column++) begin : g_op_row
    if (column < COLUMNS) begin : g_used
      assign op_rows[column] = pick_row(data_rdata[column], op_group);
    end else begin : g_unused
      assign op_rows[column] = '0;
    end
  end

  assign op_row = op_rows[op_column];
  assign op_out_row = pick_out_row(out_rdata, op_group);

  always_comb begin
    if (op_s2.ring) begin
      op_word = op_out_row[op_s2.lane[OUT_LANE_W-1:0]*LANE_WORD_W+:LANE_WORD_W];
    end else begin
      op_word = op_row[op_position*LANE_WORD_W+:LANE_WORD_W];
    end
  end

  logic [LANE_SLOTS-1:0] op_lane_valid;

  assign op_lane_valid = LANE_SLOTS'(valid_rdata[LANES-1:0]);
  assign ring_regs_read_done = op_valid_s2 && !op_s2.write;
  assign ring_regs_read_data = op_word;
  assign ring_regs_read_valid = !op_s2.ring && op_lane_valid[op_s2.lane];

  logic merge_load;

  assign merge_load = op_valid_s2 && op_s2.write && !op_s2.ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_write <= 1'b0;
    end else if (merge_load || merge_write) begin
      merge_write <= merge_load;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_load) begin
      merge_column <= op_column;
      merge_slot <= op_s2.slot;
      merge_row <= op_row;
      merge_row[op_position*LANE_WORD_W+:LANE_WORD_W] <= op_s2.data;
      merge_valid_row <= valid_rdata;
      merge_valid_row[op_s2.lane] <= op_s2.word_valid;
    end
  end

endmodule
