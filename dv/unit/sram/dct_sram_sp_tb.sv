// Two SRAM shapes side by side for the wrapper test
module dct_sram_sp_tb (
    input  logic         clk,
    input  logic         wide_ram_en,
    input  logic         wide_ram_we,
    input  logic [  5:0] wide_ram_addr,
    input  logic [255:0] wide_ram_wdata,
    output logic [255:0] wide_ram_rdata,
    input  logic         narrow_ram_en,
    input  logic         narrow_ram_we,
    input  logic [  3:0] narrow_ram_addr,
    input  logic [ 23:0] narrow_ram_wdata,
    output logic [ 23:0] narrow_ram_rdata
);

  dct_sram_sp #(
      .DEPTH  (64),
      .WIDTH  (256),
      .SRAM_ID(3)
  ) u_wide (
      .clk      (clk),
      .ram_en   (wide_ram_en),
      .ram_we   (wide_ram_we),
      .ram_addr (wide_ram_addr),
      .ram_wdata(wide_ram_wdata),
      .ram_rdata(wide_ram_rdata)
  );

  dct_sram_sp #(
      .DEPTH  (16),
      .WIDTH  (24),
      .SRAM_ID(130)
  ) u_narrow (
      .clk      (clk),
      .ram_en   (narrow_ram_en),
      .ram_we   (narrow_ram_we),
      .ram_addr (narrow_ram_addr),
      .ram_wdata(narrow_ram_wdata),
      .ram_rdata(narrow_ram_rdata)
  );

endmodule
