// Pedestal, gain and threshold of one tower layer, one register stage
module dct_cal_layer
  import dct_pkg::*;
(
    input logic clk,

    input logic                  cal_layer_valid_s0,
    input logic [LAYER_ET_W-1:0] cal_layer_raw_s0,
    input logic [     PED_W-1:0] cal_layer_pedestal_s0,
    input logic [    GAIN_W-1:0] cal_layer_gain_s0,
    input logic [     THR_W-1:0] cal_layer_threshold_s0,

    output logic [LAYER_ET_W-1:0] layer_cal_et_s1
);

  localparam int PRODUCT_W = LAYER_ET_W + GAIN_W;
  localparam int SCALED_W = PRODUCT_W - GAIN_FRAC;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << (GAIN_FRAC - 1);

  // Pedestal and gain, rounded half up
  function automatic logic [SCALED_W-1:0] apply_gain(input logic [LAYER_ET_W-1:0] excess,
                                                     input logic [GAIN_W-1:0] gain);
    logic [PRODUCT_W-1:0] product;
    product = PRODUCT_W'(excess) * PRODUCT_W'(gain) + ROUND_HALF;
    return SCALED_W'(product >> GAIN_FRAC);
  endfunction

  logic [LAYER_ET_W-1:0] excess_s0;
  logic                  saturated_s0;

  assign saturated_s0 = cal_layer_raw_s0 == LAYER_ET_SAT;
  assign excess_s0 = cal_layer_raw_s0 > LAYER_ET_W'(cal_layer_pedestal_s0)
      ? cal_layer_raw_s0 - LAYER_ET_W'(cal_layer_pedestal_s0) : '0;

  logic [SCALED_W-1:0] scaled_s1;
  logic                saturated_s1;
  logic [   THR_W-1:0] threshold_s1;

  always_ff @(posedge clk) begin
    if (cal_layer_valid_s0) begin
      scaled_s1 <= apply_gain(excess_s0, cal_layer_gain_s0);
      saturated_s1 <= saturated_s0;
      threshold_s1 <= cal_layer_threshold_s0;
    end
  end

  // Clamp and threshold. A saturated input stays saturated whatever the threshold.
  logic [LAYER_ET_W-1:0] clamped_s1;

  assign clamped_s1 = scaled_s1 > SCALED_W'(LAYER_ET_SAT) ? LAYER_ET_SAT
      : scaled_s1[LAYER_ET_W-1:0];
  assign layer_cal_et_s1 = saturated_s1 ? LAYER_ET_SAT
      : clamped_s1 < threshold_s1 ? '0 : clamped_s1;

endmodule
