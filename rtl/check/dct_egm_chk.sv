// Interface checks of dct_egm

module dct_egm_chk
  import dct_pkg::*;
#(
    parameter int CORE = 16,
    localparam int EG_SLOTS = CORE * CORE / 4
) (
    input logic clk,
    input logic rst_n,
    input logic cal_all_row_valid,
    input logic [ROW_GROUP_W-1:0] cal_all_row_index,
    input logic egm_srt_valid,
    input dct_eg_cand_t [EG_SLOTS-1:0] egm_srt_cands
);

  // Rows come as eight in a row, in order
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cal_all_row_valid && (cal_all_row_index != LAST_ROW_GROUP)) |=>
      (cal_all_row_valid && (cal_all_row_index == $past(
      cal_all_row_index
  ) + ROW_GROUP_W'(1))));

  // One result per crossing at most
  a_valid_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) egm_srt_valid |=> !egm_srt_valid [* 8]);

  // A candidate sits in the 2x2 block of its slot
  always_comb begin
    if (rst_n && egm_srt_valid) begin
      for (int slot = 0; slot < EG_SLOTS; slot++) begin
        if (egm_srt_cands[slot].valid) begin
          a_slot_position :
          assert ((32'(egm_srt_cands[slot].phi) / 2) * (CORE / 2) +
                  32'(egm_srt_cands[slot].eta) / 2 == slot);
        end
      end
    end
  end

endmodule

bind dct_egm dct_egm_chk #(
    .CORE(CORE)
) u_dct_egm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cal_all_row_valid(cal_all_row_valid),
    .cal_all_row_index(cal_all_row_index),
    .egm_srt_valid(egm_srt_valid),
    .egm_srt_cands(egm_srt_cands)
);
