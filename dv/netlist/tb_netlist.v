// Replays a port trace of the RTL testbench on the synthesized dct_top netlist
// and compares the outputs cycle by cycle. Every flop and SRAM starts at X.
`timescale 1ns / 1ps
module tb_netlist;

  parameter LANES = 16;
  parameter OUT_LANES = 2;
  localparam LANE_W = 64;

  reg                          clk;
  reg                          rst_n;
  reg  [            LANES-1:0] lane_valid;
  reg  [     LANES*LANE_W-1:0] lane_data;
  reg                          psel;
  reg                          penable;
  reg                          pwrite;
  reg  [                 15:0] paddr;
  reg  [                 31:0] pwdata;
  reg  [                  3:0] pstrb;
  reg  [                  2:0] pprot;
  wire [        OUT_LANES-1:0] out_valid;
  wire [ OUT_LANES*LANE_W-1:0] out_data;
  wire                         pready;
  wire [                 31:0] prdata;
  wire                         pslverr;
  wire                         irq;

  // Values from the RTL run
  reg                          rst_n_rtl;
  reg  [            LANES-1:0] lane_valid_rtl;
  reg  [     LANES*LANE_W-1:0] lane_data_rtl;
  reg                          psel_rtl;
  reg                          penable_rtl;
  reg                          pwrite_rtl;
  reg  [                 15:0] paddr_rtl;
  reg  [                 31:0] pwdata_rtl;
  reg  [                  3:0] pstrb_rtl;
  reg  [                  2:0] pprot_rtl;
  reg  [        OUT_LANES-1:0] out_valid_rtl;
  reg  [ OUT_LANES*LANE_W-1:0] out_data_rtl;
  reg                          pready_rtl;
  reg  [                 31:0] prdata_rtl;
  reg                          pslverr_rtl;
  reg                          irq_rtl;

  dct_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .lane_valid(lane_valid),
      .lane_data(lane_data),
      .out_valid(out_valid),
      .out_data(out_data),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq)
  );

  integer trace;
  integer fields;
  integer cycle;
  integer errors;
  integer x_errors;
  integer frames;
  integer frames_nonzero;
  integer apb_done;
  integer released;
  integer word;
  reg [8*256-1:0] trace_name;
  reg frame_data;

  task automatic error(input [8*48-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("ERROR cycle %0d: %0s", cycle, what);
        $display("  netlist out_valid %b out_data %h pready %b prdata %h pslverr %b irq %b", out_valid,
                 out_data, pready, prdata, pslverr, irq);
        $display("  rtl     out_valid %b out_data %h pready %b prdata %h pslverr %b irq %b",
                 out_valid_rtl, out_data_rtl, pready_rtl, prdata_rtl, pslverr_rtl, irq_rtl);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) begin
      $display("ERROR: no +trace=FILE given");
      $finish;
    end
    trace = $fopen(trace_name, "r");
    if (trace == 0) begin
      $display("ERROR: cannot open the trace %0s", trace_name);
      $finish;
    end

    // Power-up: every input but the clock unknown for one cycle
    clk = 1'b0;
    cycle = 0;
    errors = 0;
    x_errors = 0;
    frames = 0;
    frames_nonzero = 0;
    apb_done = 0;
    released = 0;
    frame_data = 1'b0;
    word = 0;
    #10;

    while (!$feof(trace)) begin
      fields = $fscanf(trace, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", rst_n_rtl,
                       lane_valid_rtl, lane_data_rtl, psel_rtl, penable_rtl, pwrite_rtl, paddr_rtl,
                       pwdata_rtl, pstrb_rtl, pprot_rtl, out_valid_rtl, out_data_rtl, pready_rtl,
                       prdata_rtl, pslverr_rtl, irq_rtl);
      if (fields != 16) begin
        if (fields > 0 || !$feof(trace)) begin
          $display("ERROR cycle %0d: trace line with %0d fields", cycle, fields);
          errors = errors + 1;
        end
      end else begin
        // inputs in the low half of the cycle
        rst_n = rst_n_rtl;
        lane_valid = lane_valid_rtl;
        lane_data = lane_data_rtl;
        psel = psel_rtl;
        penable = penable_rtl;
        pwrite = pwrite_rtl;
        paddr = paddr_rtl;
        pwdata = pwdata_rtl;
        pstrb = pstrb_rtl;
        pprot = pprot_rtl;
        #4;

        // outputs just before the rising edge
        if (rst_n === 1'b1 && released == 0) released = 1;
        if (released) begin
          if (^{out_valid, out_data, pready, pslverr, irq} === 1'bx) begin
            x_errors = x_errors + 1;
            error("control output unknown after reset");
          end
          if (out_valid !== out_valid_rtl) error("out_valid differs");
          if (out_data !== out_data_rtl) error("out_data differs");
          if (pready !== pready_rtl) error("pready differs");
          if (irq !== irq_rtl) error("irq differs");
          if (psel && penable && pready_rtl) begin
            apb_done = apb_done + 1;
            if (pslverr !== pslverr_rtl) error("pslverr differs");
            if (!pwrite && prdata !== prdata_rtl) error("prdata differs");
          end
          // Frames are nine words and follow each other without a gap. A
          // frame carries data when a lane 0 word between the header and the
          // CRC is not zero.
          if (out_valid_rtl[0]) begin
            if (word == 0) frame_data = 1'b0;
            if (word > 0 && word < 8 && out_data_rtl[LANE_W-1:0] != 0) frame_data = 1'b1;
            if (word == 8) begin
              frames = frames + 1;
              if (frame_data) frames_nonzero = frames_nonzero + 1;
            end
            word = word == 8 ? 0 : word + 1;
          end else begin
            word = 0;
          end
        end
        #1 clk = 1'b1;
        #5 clk = 1'b0;
        cycle = cycle + 1;
        if (cycle % 500 == 0) $display("cycle %0d", cycle);
      end
    end

    $display("netlist: %0d cycles, %0d APB transfers, %0d output frames (%0d with data) compared",
             cycle, apb_done, frames, frames_nonzero);
    if (frames_nonzero == 0) begin
      $display("ERROR: no output frame with data in the trace");
      errors = errors + 1;
    end
    if (errors == 0) $display("PASS netlist test");
    else $display("FAIL netlist test: %0d errors, %0d with unknown outputs", errors, x_errors);
    $finish;
  end

endmodule
