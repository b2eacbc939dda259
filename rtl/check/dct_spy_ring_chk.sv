// Port sharing checks of dct_spy_ring

module dct_spy_ring_chk (
    input logic clk,
    input logic rst_n,
    input logic capture_s2,
    input logic ctrl_ring_play_read,
    input logic window_input,
    input logic window_output,
    input logic merge_write,
    input logic out_write
);

  // The SRAM address muxes pick one source by priority, so two sources in one
  // cycle would drop an access without a trace
  a_input_ring_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {capture_s2, ctrl_ring_play_read, window_input, merge_write}
  ));

  a_output_ring_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_write && window_output));

  a_sources_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {capture_s2, ctrl_ring_play_read, window_input, window_output, merge_write, out_write}
  ));

endmodule

bind dct_spy_ring dct_spy_ring_chk u_dct_spy_ring_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .capture_s2         (capture_s2),
    .ctrl_ring_play_read(ctrl_ring_play_read),
    .window_input       (window_input),
    .window_output      (window_output),
    .merge_write        (merge_write),
    .out_write          (out_write)
);
