// Access checks for dct_sram_tp
module dct_sram_tp_chk #(
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  ram_we,
    input logic [ADDR_WIDTH-1:0] ram_waddr,
    input logic                  ram_re,
    input logic [ADDR_WIDTH-1:0] ram_raddr
);

  sram_enables_known :
  assert property (@(posedge clk) !$isunknown({ram_we, ram_re}));

  sram_write_known :
  assert property (@(posedge clk) ram_we |-> !$isunknown(ram_waddr));

  sram_read_known :
  assert property (@(posedge clk) ram_re |-> !$isunknown(ram_raddr));

  sram_write_in_range :
  assert property (@(posedge clk) ram_we |-> int'(ram_waddr) < DEPTH);

  sram_read_in_range :
  assert property (@(posedge clk) ram_re |-> int'(ram_raddr) < DEPTH);

  // The macro leaves a read of the row being written undefined
  sram_no_read_of_written_row :
  assert property (@(posedge clk) (ram_we && ram_re) |-> (ram_raddr != ram_waddr));

endmodule

bind dct_sram_tp dct_sram_tp_chk #(
    .DEPTH(DEPTH)
) u_dct_sram_tp_chk (
    .clk      (clk),
    .ram_we   (ram_we),
    .ram_waddr(ram_waddr),
    .ram_re   (ram_re),
    .ram_raddr(ram_raddr)
);
