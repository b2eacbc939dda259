// Saturating event counter of the monitor

module dct_mon_counter #(
    parameter int WIDTH = 32,
    parameter int INC_W = 6
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             mon_counter_clear,
    input  logic [INC_W-1:0] mon_counter_inc,
    output logic [WIDTH-1:0] counter_mon_count,
    output logic             counter_mon_full
);

  localparam int SumW = (WIDTH > INC_W ? WIDTH : INC_W) + 1;
  localparam logic [SumW-1:0] CountMax = SumW'({WIDTH{1'b1}});

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] base;
  logic [ SumW-1:0] sum;
  logic             reaches_max;
  logic             increment;

  // A clear in the cycle of an increment keeps the increment
  assign base = mon_counter_clear ? '0 : count_q;
  assign sum = SumW'(base) + SumW'(mon_counter_inc);
  assign reaches_max = sum >= CountMax;
  assign increment = mon_counter_inc != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (mon_counter_clear || increment) begin
      count_q <= reaches_max ? '1 : sum[WIDTH-1:0];
    end
  end

  assign counter_mon_count = count_q;
  assign counter_mon_full  = increment && reaches_max;

endmodule
