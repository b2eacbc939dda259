// Test-only board of CORE 8 chips on one clock. Each chip keeps its own reset,
// lanes and APB port, and the harness wires the exchange links between them
// with their hop delays.
module dct_board_top
  import dct_pkg::*;
#(
    parameter  int CHIPS = 6,
    localparam int CORE  = 8,
    localparam int LANES = lane_count(CORE),
    localparam int HX_LANES = hx_lanes(CORE)
) (
    input logic clk,
    input logic [CHIPS-1:0] rst_n,

    // Link lanes
    input logic [CHIPS-1:0][LANES-1:0] lane_valid,
    input logic [CHIPS-1:0][LANES-1:0][LANE_WORD_W-1:0] lane_data,

    // Global trigger lanes
    output logic [CHIPS-1:0][OUT_LANES-1:0] out_valid,
    output logic [CHIPS-1:0][OUT_LANES-1:0][LANE_WORD_W-1:0] out_data,

    // Exchange outputs, wired to the neighbours by the harness
    output logic [CHIPS-1:0][HX_LANES-1:0] hx_valid,
    output logic [CHIPS-1:0][HX_LANES-1:0][LANE_WORD_W-1:0] hx_data,

    // APB4
    input logic [CHIPS-1:0][APB_ADDR_W-1:0] paddr,
    input logic [CHIPS-1:0] psel,
    input logic [CHIPS-1:0] penable,
    input logic [CHIPS-1:0] pwrite,
    input logic [CHIPS-1:0][APB_DATA_W-1:0] pwdata,
    input logic [CHIPS-1:0][APB_STRB_W-1:0] pstrb,
    input logic [CHIPS-1:0][APB_PROT_W-1:0] pprot,
    output logic [CHIPS-1:0] pready,
    output logic [CHIPS-1:0][APB_DATA_W-1:0] prdata,
    output logic [CHIPS-1:0] pslverr,

    output logic [CHIPS-1:0] irq
);

  for (genvar chip = 0; chip < CHIPS; chip++) begin : g_chip
    dct_top #(
        .CORE(CORE)
    ) u_chip (
        .clk(clk),
        .rst_n(rst_n[chip]),
        .lane_valid(lane_valid[chip]),
        .lane_data(lane_data[chip]),
        .out_valid(out_valid[chip]),
        .out_data(out_data[chip]),
        .hx_valid(hx_valid[chip]),
        .hx_data(hx_data[chip]),
        .paddr(paddr[chip]),
        .psel(psel[chip]),
        .penable(penable[chip]),
        .pwrite(pwrite[chip]),
        .pwdata(pwdata[chip]),
        .pstrb(pstrb[chip]),
        .pprot(pprot[chip]),
        .pready(pready[chip]),
        .prdata(prdata[chip]),
        .pslverr(pslverr[chip]),
        .irq(irq[chip])
    );
  end

endmodule
