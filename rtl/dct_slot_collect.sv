// Slot collection of a window finder. Each step's candidate records go
// straight into the slot of their 2x2 core block, which gets its phi and eta
// here, and the slot array is cleared by the crossing's first step. After the
// last step the array goes to the sorter with a one-cycle strobe and is held
// until the next one.

module dct_slot_collect
  import dct_pkg::*;
  import dct_window_pkg::*;
#(
    parameter int CORE = 16,
    parameter type CAND_T = dct_eg_cand_t,
    localparam int ROWS_PER_STEP = rows_per_step(CORE),
    localparam int CAND_SLOTS = CORE * CORE / 4
) (
    input logic clk,
    input logic rst_n,

    input CAND_T [ROWS_PER_STEP-1:0][CORE-1:0] finder_slot_cands_s3,
    input logic finder_slot_valid_s3,
    input logic [STEP_W-1:0] finder_slot_step_s3,
    input dct_xing_t finder_slot_xing,

    output CAND_T [CAND_SLOTS-1:0] slot_srt_cands,
    output logic slot_srt_valid,
    output dct_xing_t slot_srt_xing
);

  localparam int BLOCK_COLS = CORE / 2;

  function automatic CAND_T placed(input CAND_T record, input logic [CORE_PHI_W-1:0] phi,
                                   input logic [CORE_ETA_W-1:0] eta);
    CAND_T result;
    result = record;
    result.phi = phi;
    result.eta = eta;
    return result;
  endfunction

  // Slot collection
  CAND_T [CAND_SLOTS-1:0] slots_q;
  logic first_step_s3;
  logic last_step_s3;

  assign first_step_s3 = finder_slot_valid_s3 && (finder_slot_step_s3 == '0);
  assign last_step_s3  = finder_slot_valid_s3 && (finder_slot_step_s3 == LAST_STEP);

  always_ff @(posedge clk) begin
    if (finder_slot_valid_s3) begin
      for (int slot = 0; slot < CAND_SLOTS; slot++) begin
        if (first_step_s3) begin
          slots_q[slot] <= '0;
        end
      end
      for (int step = 0; step < STEPS; step++) begin
        if (finder_slot_step_s3 == STEP_W'(step)) begin
          for (int row = 0; row < ROWS_PER_STEP; row++) begin
            for (int core_eta = 0; core_eta < CORE; core_eta++) begin
              if (finder_slot_cands_s3[row][core_eta].valid) begin
                slots_q[((ROWS_PER_STEP*step+row)/2)*BLOCK_COLS+core_eta/2] <= placed(
                    finder_slot_cands_s3[row][core_eta],
                    CORE_PHI_W'(ROWS_PER_STEP * step + row),
                    CORE_ETA_W'(core_eta)
                );
              end
            end
          end
        end
      end
    end
  end

  // Hand-off to the sorter
  logic output_valid_q;
  CAND_T [CAND_SLOTS-1:0] output_cands_q;
  dct_xing_t output_xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else if (last_step_s3 || output_valid_q) begin
      output_valid_q <= last_step_s3 && finder_slot_xing.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_xing_q <= '0;
    end else if (last_step_s3) begin
      output_xing_q <= finder_slot_xing;
    end
  end

  always_ff @(posedge clk) begin
    if (output_valid_q) begin
      output_cands_q <= slots_q;
    end
  end

  // The sorter reads its first chunk in the strobe cycle, so the slots bypass
  // the hold register while the strobe is high.
  assign slot_srt_valid = output_valid_q;
  assign slot_srt_cands = output_valid_q ? slots_q : output_cands_q;
  assign slot_srt_xing  = output_xing_q;

endmodule
