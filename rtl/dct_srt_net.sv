// Pipelined sorting network. Batcher's odd-even merge sort puts the N entries in
// descending order of the key held in their top KEY_W bits, with a register stage
// after every LAYERS_PER_STAGE layers of compare-exchange cells, and the first
// OUTPUTS wires leave the last stage. A new set of entries can enter every cycle.
module dct_srt_net #(
    parameter  int N                = 16,
    parameter  int ENTRY_W          = 32,
    parameter  int KEY_W            = 16,
    parameter  int OUTPUTS          = 12,
    parameter  int TAG_W            = 8,
    parameter  int LAYERS_PER_STAGE = 2,
    localparam int LOG_N            = $clog2(N),
    localparam int LAYERS           = LOG_N * (LOG_N + 1) / 2,
    localparam int STAGES           = dct_pkg::sort_stages(N, LAYERS_PER_STAGE)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            srt_net_valid_s0,
    input  logic [      N-1:0][ENTRY_W-1:0] srt_net_entries_s0,
    input  logic [  TAG_W-1:0]              srt_net_tag_s0,
    output logic                            net_srt_valid,
    output logic [OUTPUTS-1:0][ENTRY_W-1:0] net_srt_entries,
    output logic [  TAG_W-1:0]              net_srt_tag
);

  // Merge size p and distance k of a layer: p = 1, 2, 4 .. N/2, and k = p .. 1 for each
  function automatic int layer_merge(input int layer);
    int count;
    count = 0;
    for (int merge = 1; merge < N; merge *= 2) begin
      for (int distance = merge; distance >= 1; distance /= 2) begin
        if (count == layer) begin
          return merge;
        end
        count++;
      end
    end
    return 1;
  endfunction

  function automatic int layer_distance(input int layer);
    int count;
    count = 0;
    for (int merge = 1; merge < N; merge *= 2) begin
      for (int distance = merge; distance >= 1; distance /= 2) begin
        if (count == layer) begin
          return distance;
        end
        count++;
      end
    end
    return 1;
  endfunction

  // Wire w is the upper end of a cell that reaches down to w + k
  function automatic bit cell_top(input int wire_index, input int merge, input int distance);
    int start;
    start = distance % merge;
    return (wire_index >= start) && (((wire_index - start) % (2 * distance)) < distance) &&
        (wire_index + distance < N) &&
        ((wire_index / (2 * merge)) == ((wire_index + distance) / (2 * merge)));
  endfunction

  logic [STAGES:0] net_net_valid;
  logic [STAGES:0][N-1:0][ENTRY_W-1:0] net_net_entries;
  logic [STAGES:0][TAG_W-1:0] net_net_tag;

  assign net_net_valid[0]   = srt_net_valid_s0;
  assign net_net_entries[0] = srt_net_entries_s0;
  assign net_net_tag[0]     = srt_net_tag_s0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int FirstLayer = stage * LAYERS_PER_STAGE;
    localparam int StageLayers =
        (LAYERS - FirstLayer < LAYERS_PER_STAGE) ? LAYERS - FirstLayer : LAYERS_PER_STAGE;

    logic [StageLayers:0][N-1:0][ENTRY_W-1:0] layer_wires;
    assign layer_wires[0] = net_net_entries[stage];

    for (genvar step = 0; step < StageLayers; step++) begin : g_layer
      localparam int Merge = layer_merge(FirstLayer + step);
      localparam int Distance = layer_distance(FirstLayer + step);

      for (genvar wire_index = 0; wire_index < N; wire_index++) begin : g_wire
        if (cell_top(wire_index, Merge, Distance)) begin : g_cell
          dct_cmp_swap #(
              .ENTRY_W(ENTRY_W),
              .KEY_W  (KEY_W)
          ) u_cmp_swap (
              .net_cmp_first (layer_wires[step][wire_index]),
              .net_cmp_second(layer_wires[step][wire_index+Distance]),
              .cmp_net_high  (layer_wires[step+1][wire_index]),
              .cmp_net_low   (layer_wires[step+1][wire_index+Distance])
          );
        end else if (!(wire_index >= Distance && cell_top(
                wire_index - Distance, Merge, Distance
            ))) begin : g_pass
          assign layer_wires[step+1][wire_index] = layer_wires[step][wire_index];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        net_net_valid[stage+1] <= 1'b0;
      end else if (net_net_valid[stage] || net_net_valid[stage+1]) begin
        net_net_valid[stage+1] <= net_net_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (net_net_valid[stage]) begin
        net_net_entries[stage+1] <= layer_wires[StageLayers];
        net_net_tag[stage+1] <= net_net_tag[stage];
      end
    end
  end

  assign net_srt_valid   = net_net_valid[STAGES];
  assign net_srt_entries = net_net_entries[STAGES][OUTPUTS-1:0];
  assign net_srt_tag     = net_net_tag[STAGES];

endmodule
