// Access checks for dct_sram_sp
module dct_sram_sp_chk #(
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  ram_en,
    input logic                  ram_we,
    input logic [ADDR_WIDTH-1:0] ram_addr
);

  sram_enable_known :
  assert property (@(posedge clk) !$isunknown(ram_en));

  sram_access_known :
  assert property (@(posedge clk) ram_en |-> !$isunknown({ram_we, ram_addr}));

  sram_address_in_range :
  assert property (@(posedge clk) ram_en |-> int'(ram_addr) < DEPTH);

endmodule

bind dct_sram_sp dct_sram_sp_chk #(
    .DEPTH(DEPTH)
) u_dct_sram_sp_chk (
    .clk     (clk),
    .ram_en  (ram_en),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);
