// Two-port SRAM wrapper: one write port and one read port on one clock.
// Read data is valid only in the cycle after an enabled read. A read of the row
// being written in the same cycle is not allowed. With DCT_ASAP7_MACROS arrays
// over 4,096 bits map onto ASAP7 fakeregfile_64x64 macros side by side across
// the width, and anything smaller stays a flop array.
module dct_sram_tp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ram_we,
    input  logic [ADDR_WIDTH-1:0] ram_waddr,
    input  logic [     WIDTH-1:0] ram_wdata,
    input  logic                  ram_re,
    input  logic [ADDR_WIDTH-1:0] ram_raddr,
    output logic [     WIDTH-1:0] ram_rdata
);

  if (DEPTH < 2) begin : g_depth_error
    $error("dct_sram_tp: DEPTH must be at least 2");
  end

`ifdef DCT_ASAP7_MACROS

  // The flow refuses memories above SYNTH_MEMORY_MAX_BITS.
  localparam int FLOP_ARRAY_MAX_BITS = 4096;
  localparam int ARRAY_BITS = DEPTH * WIDTH;
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACROS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_WIDTH = MACROS * MACRO_WIDTH;

  if (ARRAY_BITS > FLOP_ARRAY_MAX_BITS && DEPTH <= MACRO_DEPTH) begin : g_fakeregfile_64x64
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] padded_rdata;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;

    assign padded_wdata = PADDED_WIDTH'(ram_wdata);
    assign macro_waddr  = MACRO_ADDR_W'(ram_waddr);
    assign macro_raddr  = MACRO_ADDR_W'(ram_raddr);

    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (ram_we),
          .ren_in   (ram_re),
          .waddr_in (macro_waddr),
          .raddr_in (macro_raddr),
          .wdata_in (padded_wdata[macro*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rdata_out(padded_rdata[macro*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    assign ram_rdata = padded_rdata[WIDTH-1:0];

    // Pad columns of the last macro
    logic unused_rdata;
    assign unused_rdata = ^padded_rdata;
  end else if (ARRAY_BITS > FLOP_ARRAY_MAX_BITS) begin : g_shape_error
    $error("dct_sram_tp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_data;

    always_ff @(posedge clk) begin
      if (ram_we) begin
        mem[ram_waddr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_re) begin
        read_data <= mem[ram_raddr];
      end
    end

    assign ram_rdata = read_data;
  end

`else

  // Behavioral array
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_data;

  // A plain always block, because the time-0 fill writes the array too.
  always @(posedge clk) begin
    if (ram_we) begin
      mem[ram_waddr] <= ram_wdata;
    end
  end

  // The macro drives X after a cycle without a read, and its read of the row
  // being written is undefined. We invert the word in both cases, so a user
  // that samples it then sees wrong data instead of a plausible row.
  logic read_now;
  logic read_collides;
  logic read_valid_q;

  assign read_now = ram_re;
  assign read_collides = ram_re && ram_we && (ram_raddr == ram_waddr);

  always_ff @(posedge clk) begin
    if (read_now || read_valid_q) begin
      read_valid_q <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      read_data <= read_collides ? ~mem[ram_raddr] : mem[ram_raddr];
    end else if (read_valid_q) begin
      read_data <= ~read_data;
    end
  end

  assign ram_rdata = read_data;

`ifndef SYNTHESIS

  // Random contents at time 0 unless +dct_sram_zero is given, so a read of a
  // row before its first write shows up
  initial begin : init_contents
    logic [31:0] chunk;
    bit zero_fill;

    zero_fill = $test$plusargs("dct_sram_zero") != 0;
    chunk = '0;
    for (int row = 0; row < DEPTH; row++) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (b % 32 == 0) begin
          chunk = zero_fill ? '0 : $urandom();
        end
        mem[row][b] = chunk[b%32];
      end
    end
  end

`endif

`endif

endmodule
