// Single-port SRAM wrapper.
// Read data is valid only in the cycle after an enabled read. With
// DCT_ASAP7_MACROS the shapes over 4,096 bits map onto the ASAP7 fakeram
// macros, and anything smaller stays a flop array. Without it we use a
// behavioral array that the C++ testbench can reach through DPI by SRAM_ID.
module dct_sram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256,
    parameter int SRAM_ID = 0,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ram_en,
    input  logic                  ram_we,
    input  logic [ADDR_WIDTH-1:0] ram_addr,
    input  logic [     WIDTH-1:0] ram_wdata,
    output logic [     WIDTH-1:0] ram_rdata
);

  if (DEPTH < 2) begin : g_depth_error
    $error("dct_sram_sp: DEPTH must be at least 2");
  end

`ifdef DCT_ASAP7_MACROS

  // The flow refuses memories above SYNTH_MEMORY_MAX_BITS.
  localparam int FLOP_ARRAY_MAX_BITS = 4096;
  localparam int ARRAY_BITS = DEPTH * WIDTH;

  // Macro mapping
  if (DEPTH == 64 && WIDTH == 256) begin : g_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ram_en),
        .we_in  (ram_we),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ram_en),
        .we_in  (ram_we),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 128) begin : g_fakeram_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ram_en),
        .we_in  (ram_we),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (DEPTH == 2048 && WIDTH == 39) begin : g_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ram_en),
        .we_in  (ram_we),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (ARRAY_BITS > FLOP_ARRAY_MAX_BITS) begin : g_shape_error
    $error("dct_sram_sp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_data;

    always_ff @(posedge clk) begin
      if (ram_en && ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        read_data <= mem[ram_addr];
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
    if (ram_en && ram_we) begin
      mem[ram_addr] <= ram_wdata;
    end
  end

  // The macros drive X after an idle cycle and the old row after a write, so
  // we invert the word once after its valid cycle. A user that keeps sampling
  // it then sees wrong data instead of a held row.
  logic read_now;
  logic read_valid_q;

  assign read_now = ram_en && !ram_we;

  always_ff @(posedge clk) begin
    if (read_now || read_valid_q) begin
      read_valid_q <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      read_data <= mem[ram_addr];
    end else if (read_valid_q) begin
      read_data <= ~read_data;
    end
  end

  assign ram_rdata = read_data;

`ifndef SYNTHESIS

  // Backdoor for the testbench
  import "DPI-C" context function void dct_sram_register(
    input int sram_id,
    input int depth,
    input int width
  );

  export "DPI-C" function dct_sram_flip;
  export "DPI-C" function dct_sram_peek;
  export "DPI-C" function dct_sram_poke;

  function automatic void dct_sram_flip(input int row, input int bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endfunction

  function automatic int dct_sram_peek(input int row, input int bit_index);
    return int'(mem[row][bit_index]);
  endfunction

  function automatic void dct_sram_poke(input int row, input int bit_index, input int value);
    mem[row][bit_index] = value[0];
  endfunction

  // Random contents at time 0 unless +dct_sram_zero is given. The design must
  // clear a bank before it reads it, so a random start shows any row read
  // before its first write.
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
    dct_sram_register(SRAM_ID, DEPTH, WIDTH);
  end

`endif

`endif

endmodule
