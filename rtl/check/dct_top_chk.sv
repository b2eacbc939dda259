// Top-level checks across units
module dct_top_chk
  import dct_pkg::*;
#(
    parameter bit EGM_EN = 1'b1,
    parameter bit TAU_EN = 1'b1
) (
    input logic      clk,
    input logic      rst_n,
    input logic      egm_srt_valid,
    input dct_xing_t egm_srt_xing,
    input logic      tau_srt_valid,
    input dct_xing_t tau_srt_xing
);

  // The sorter reads both finders on one schedule, so their strobes must coincide
  if (EGM_EN && TAU_EN) begin : g_finders
    a_tau_with_egm :
    assert property (@(posedge clk) disable iff (!rst_n) tau_srt_valid == egm_srt_valid);

    a_tau_egm_xing :
    assert property (@(posedge clk) disable iff (!rst_n)
        tau_srt_valid |-> tau_srt_xing.valid == egm_srt_xing.valid &&
        tau_srt_xing.bcn == egm_srt_xing.bcn && tau_srt_xing.bank == egm_srt_xing.bank);
  end

endmodule

bind dct_top dct_top_chk #(
    .EGM_EN(EGM_EN),
    .TAU_EN(TAU_EN)
) u_dct_top_chk (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .egm_srt_valid(egm_srt_valid),
    .egm_srt_xing (egm_srt_xing),
    .tau_srt_valid(tau_srt_valid),
    .tau_srt_xing (tau_srt_xing)
);
