// Vectoring CORDIC for the missing energy vectors. The vector is scaled to 1/256 of an
// ET LSB and folded into the right half plane, then 16 shift-and-add iterations
// rotate it onto the x axis, two per stage, while z collects the angle in units of
// 1/36864 turn. The last two stages scale x by the inverse CORDIC gain with rounding
// and turn z into one of 144 phi bins. A new vector can enter every cycle.
module dct_cordic
  import dct_pkg::*;
#(
    parameter  int IN_W          = 36,
    parameter  int TAG_W         = 8,
    localparam int SCALE_SHIFT   = TRIG_FRAC - CORDIC_GUARD,
    localparam int WORK_W        = IN_W - SCALE_SHIFT + 2,
    localparam int ANGLE_W       = $clog2(ANGLE_TURN) + 1,
    localparam int PRODUCT_W     = WORK_W + 16,
    localparam int ROUND_SHIFT   = 16 + CORDIC_GUARD,
    localparam int ITER_PER_STEP = 2,
    localparam int STEPS         = CORDIC_ITER / ITER_PER_STEP
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        sum_cordic_valid_s0,
    input  logic signed [     IN_W-1:0] sum_cordic_x_s0,
    input  logic signed [     IN_W-1:0] sum_cordic_y_s0,
    input  logic        [    TAG_W-1:0] sum_cordic_tag_s0,
    output logic                        cordic_sum_valid_s11,
    output logic        [    SUM_W-1:0] cordic_sum_magnitude_s11,
    output logic        [PHI_BIN_W-1:0] cordic_sum_bin_s11,
    output logic        [    TAG_W-1:0] cordic_sum_tag_s11
);

  localparam logic [ANGLE_W-1:0] HalfTurn = ANGLE_W'(ANGLE_TURN / 2);
  localparam logic [ANGLE_W-1:0] FullTurn = ANGLE_W'(ANGLE_TURN);
  localparam logic [PRODUCT_W-1:0] RoundHalf = PRODUCT_W'(1) << (ROUND_SHIFT - 1);
  localparam logic [PRODUCT_W-ROUND_SHIFT-1:0] MagnitudeMax = (PRODUCT_W - ROUND_SHIFT)'((1 << SUM_W) - 1);
  localparam int AngleBinShift = $clog2(ANGLE_TURN / PHI_BINS);

  // Rounded atan(2^-i) in 1/36864 turn
  function automatic logic [ANGLE_W-1:0] atan_step(input int iteration);
    logic [ANGLE_W-1:0] angle;
    case (iteration)
      0: angle = ANGLE_W'(4608);
      1: angle = ANGLE_W'(2720);
      2: angle = ANGLE_W'(1437);
      3: angle = ANGLE_W'(730);
      4: angle = ANGLE_W'(366);
      5: angle = ANGLE_W'(183);
      6: angle = ANGLE_W'(92);
      7: angle = ANGLE_W'(46);
      8: angle = ANGLE_W'(23);
      9: angle = ANGLE_W'(11);
      10: angle = ANGLE_W'(6);
      11: angle = ANGLE_W'(3);
      12: angle = ANGLE_W'(1);
      13: angle = ANGLE_W'(1);
      default: angle = ANGLE_W'(0);
    endcase
    return angle;
  endfunction

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic zero;
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    logic signed [ANGLE_W-1:0] z;
  } rotation_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic zero;
    logic [PRODUCT_W-1:0] product;
    logic [PHI_BIN_W-1:0] bin;
  } scale_t;

  // One iteration, both updates from the x and y before it
  function automatic rotation_t rotate(input rotation_t current, input int iteration);
    rotation_t rotated;
    logic signed [WORK_W-1:0] x_shifted;
    logic signed [WORK_W-1:0] y_shifted;
    logic clockwise;
    x_shifted = current.x >>> iteration;
    y_shifted = current.y >>> iteration;
    clockwise = !current.y[WORK_W-1];
    rotated.tag = current.tag;
    rotated.zero = current.zero;
    rotated.x = clockwise ? current.x + y_shifted : current.x - y_shifted;
    rotated.y = clockwise ? current.y - x_shifted : current.y + x_shifted;
    rotated.z = clockwise ? current.z + atan_step(iteration) : current.z - atan_step(iteration);
    return rotated;
  endfunction

  logic        [   STEPS:0] cordic_cordic_valid;
  rotation_t   [   STEPS:0] cordic_cordic_rotation;
  logic                     cordic_cordic_valid_s10;
  scale_t                   cordic_cordic_scale_s10;

  // Scale and fold into the right half plane
  logic signed [WORK_W-1:0] x_start;
  logic signed [WORK_W-1:0] y_start;
  rotation_t                fold;

  assign x_start = WORK_W'(sum_cordic_x_s0 >>> SCALE_SHIFT);
  assign y_start = WORK_W'(sum_cordic_y_s0 >>> SCALE_SHIFT);

  always_comb begin
    fold.tag  = sum_cordic_tag_s0;
    fold.zero = (x_start == '0) && (y_start == '0);
    if (x_start[WORK_W-1]) begin
      fold.x = -x_start;
      fold.y = -y_start;
      fold.z = HalfTurn;
    end else begin
      fold.x = x_start;
      fold.y = y_start;
      fold.z = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_cordic_valid[0] <= 1'b0;
    end else if (sum_cordic_valid_s0 || cordic_cordic_valid[0]) begin
      cordic_cordic_valid[0] <= sum_cordic_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_cordic_valid_s0) begin
      cordic_cordic_rotation[0] <= fold;
    end
  end

  // Iterations, two per stage
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    rotation_t stepped;

    always_comb begin
      stepped = cordic_cordic_rotation[step];
      for (int offset = 0; offset < ITER_PER_STEP; offset++) begin
        stepped = rotate(stepped, step * ITER_PER_STEP + offset);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cordic_cordic_valid[step+1] <= 1'b0;
      end else if (cordic_cordic_valid[step] || cordic_cordic_valid[step+1]) begin
        cordic_cordic_valid[step+1] <= cordic_cordic_valid[step];
      end
    end

    always_ff @(posedge clk) begin
      if (cordic_cordic_valid[step]) begin
        cordic_cordic_rotation[step+1] <= stepped;
      end
    end
  end

  // Gain correction product and phi bin
  logic   [ANGLE_W-1:0] angle_wrapped;
  scale_t               scaled;

  always_comb begin
    if (cordic_cordic_rotation[STEPS].z[ANGLE_W-1]) begin
      angle_wrapped = cordic_cordic_rotation[STEPS].z + FullTurn;
    end else begin
      angle_wrapped = cordic_cordic_rotation[STEPS].z;
    end
    scaled.tag = cordic_cordic_rotation[STEPS].tag;
    scaled.zero = cordic_cordic_rotation[STEPS].zero;
    scaled.product = PRODUCT_W'(unsigned'(cordic_cordic_rotation[STEPS].x)) *
        PRODUCT_W'(CORDIC_GAIN_Q16);
    scaled.bin = PHI_BIN_W'(angle_wrapped >> AngleBinShift);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_cordic_valid_s10 <= 1'b0;
    end else if (cordic_cordic_valid[STEPS] || cordic_cordic_valid_s10) begin
      cordic_cordic_valid_s10 <= cordic_cordic_valid[STEPS];
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_cordic_valid[STEPS]) begin
      cordic_cordic_scale_s10 <= scaled;
    end
  end

  // Rounding, saturation and the zero vector
  logic [PRODUCT_W-ROUND_SHIFT-1:0] magnitude_wide;
  logic [SUM_W-1:0] magnitude;
  logic [PHI_BIN_W-1:0] bin;

  always_comb begin
    magnitude_wide = (PRODUCT_W - ROUND_SHIFT)'((cordic_cordic_scale_s10.product + RoundHalf) >>
                                                ROUND_SHIFT);
    if (cordic_cordic_scale_s10.zero) begin
      magnitude = '0;
      bin = '0;
    end else begin
      magnitude = (magnitude_wide > MagnitudeMax) ? '1 : SUM_W'(magnitude_wide);
      bin = cordic_cordic_scale_s10.bin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_sum_valid_s11 <= 1'b0;
    end else if (cordic_cordic_valid_s10 || cordic_sum_valid_s11) begin
      cordic_sum_valid_s11 <= cordic_cordic_valid_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_cordic_valid_s10) begin
      cordic_sum_magnitude_s11 <= magnitude;
      cordic_sum_bin_s11 <= bin;
      cordic_sum_tag_s11 <= cordic_cordic_scale_s10.tag;
    end
  end

endmodule
