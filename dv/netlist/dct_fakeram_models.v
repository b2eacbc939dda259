// Behavioral models of the ASAP7 fakeram macros for netlist simulation. The
// array starts at X, and an unknown enable, write enable or address makes the
// whole array unknown, so a read before the bank clear shows up as X.
module dct_fakeram_model #(
    parameter DEPTH = 64,
    parameter WIDTH = 256,
    parameter ADDR_WIDTH = 6
) (
    input                       clk,
    input                       ce_in,
    input                       we_in,
    input      [ADDR_WIDTH-1:0] addr_in,
    input      [     WIDTH-1:0] wd_in,
    output reg [     WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer row;

  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (^we_in === 1'bx || ^addr_in === 1'bx))) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem[row] <= {WIDTH{1'bx}};
      end
      rd_out <= {WIDTH{1'bx}};
    end else begin
      if (ce_in && we_in) begin
        mem[addr_in] <= wd_in;
      end

      // The macros drive X after an idle cycle. We drive X after a write too,
      // as the RTL model corrupts its word after any cycle without a read.
      if (ce_in && !we_in) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= {WIDTH{1'bx}};
      end
    end
  end

endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  dct_fakeram_model #(
      .DEPTH(64),
      .WIDTH(256),
      .ADDR_WIDTH(6)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  dct_fakeram_model #(
      .DEPTH(256),
      .WIDTH(256),
      .ADDR_WIDTH(8)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram_256x128 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [127:0] wd_in,
    output [127:0] rd_out
);
  dct_fakeram_model #(
      .DEPTH(256),
      .WIDTH(128),
      .ADDR_WIDTH(8)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);
  dct_fakeram_model #(
      .DEPTH(2048),
      .WIDTH(39),
      .ADDR_WIDTH(11)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

// One write and one read port on a common clock, with a bit mask on the write.
// A read of the row being written returns X, as its result is undefined.
module fakeregfile_64x64 (
    input             wclk,
    input             rclk,
    input             wen_in,
    input             ren_in,
    input      [ 5:0] waddr_in,
    input      [ 5:0] raddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem[0:63];
  integer row;

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (row = 0; row < 64; row = row + 1) begin
        mem[row] <= {64{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // The macro drives X after a cycle without a read
  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in && ^raddr_in === 1'bx)) begin
      rdata_out <= {64{1'bx}};
    end else if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
