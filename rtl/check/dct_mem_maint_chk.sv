// Request handshake, walk order and shadow-side slots of the table memory engine
module dct_mem_maint_chk
  import dct_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter  int CORE   = 16,
    localparam int GRID   = grid_edge(CORE),
    localparam int POS    = GRID * GRID / 32,
    localparam int Slices = POS + JET_POSITIONS,
    localparam int SliceW = $clog2(Slices)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            mem_maint_data_phase_s0,
    input logic                                            clearing,
    input dct_tbl_req_t                                    cfg_mem_req,
    input dct_tbl_rsp_t                                    mem_cfg_rsp,
    input dct_walk_rsp_t                                   mem_cfg_walk,
    input logic          [          Slices-1:0][BANKS-1:0] maint_slice_en_s0,
    input logic                                            walk_go_s0,
    input logic          [          SliceW-1:0]            walk_slice,
    input logic          [TABLE_ROW_ADDR_W-1:0]            walk_row,
    input logic                                            dec_valid_s4,
    input logic                                            walk_last_s4
);

  localparam int CalRows = GRID * GRID / 4;
  localparam int JetRows = CORE * 8;
  localparam int JetSramRows = CORE * 4;

  // Walk order: APB row n of the walk, recomputed here with divides
  int walk_index;
  int walk_decoded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index   <= 0;
      walk_decoded <= 0;
    end else begin
      if (walk_last_s4) begin
        walk_index   <= 0;
        walk_decoded <= 0;
      end else begin
        if (walk_go_s0) begin
          walk_index <= walk_index + 1;
        end
        if (walk_go_s0 || walk_index != 0) begin
          walk_decoded <= walk_decoded + int'(dec_valid_s4);
        end
      end
    end
  end

  function automatic int expected_slice(input int index);
    return index < CalRows ? index % POS : POS + (index - CalRows) / JetSramRows;
  endfunction

  function automatic int expected_row(input int index);
    return index < CalRows ? index / POS : (index - CalRows) % JetSramRows;
  endfunction

  walk_in_apb_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_go_s0 |-> int'(walk_slice) == expected_slice(
      walk_index
  ) && int'(walk_row) == expected_row(
      walk_index
  ));

  walk_never_past_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_go_s0 |-> walk_index < CalRows + JetRows);

  walk_ends_after_every_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_last_s4 |-> walk_decoded == CalRows + JetRows - 1);

  // Request handshake
  request_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_mem_req.valid && !mem_cfg_rsp.done |=> cfg_mem_req.valid
          && $stable(
      {cfg_mem_req.op, cfg_mem_req.table_jet, cfg_mem_req.bank, cfg_mem_req.row,
                      cfg_mem_req.word, cfg_mem_req.wdata, cfg_mem_req.strb}
  ));

  done_only_for_a_request :
  assert property (@(posedge clk) disable iff (!rst_n) mem_cfg_rsp.done |-> cfg_mem_req.valid);

  walk_done_with_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_cfg_walk.done |-> mem_cfg_rsp.done && cfg_mem_req.op == TBL_OP_WALK);

  request_row_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_mem_req.valid && cfg_mem_req.op != TBL_OP_BANK_CLEAR && cfg_mem_req.op != TBL_OP_WALK
          |-> int'(cfg_mem_req.row) < (cfg_mem_req.table_jet ? JetRows : CalRows)
              && int'(cfg_mem_req.word) < APB_WORDS_PER_ROW);

  // Shadow-side slots
  shadow_access_in_data_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_slice_en_s0 != '0 && !clearing |-> mem_maint_data_phase_s0);

  no_request_done_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !mem_cfg_rsp.done);

endmodule

bind dct_mem_maint dct_mem_maint_chk #(
    .CORE(CORE)
) u_dct_mem_maint_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mem_maint_data_phase_s0(mem_maint_data_phase_s0),
    .clearing               (clearing),
    .cfg_mem_req            (cfg_mem_req),
    .mem_cfg_rsp            (mem_cfg_rsp),
    .mem_cfg_walk           (mem_cfg_walk),
    .maint_slice_en_s0      (maint_slice_en_s0),
    .walk_go_s0             (walk_go_s0),
    .walk_slice             (walk_slice),
    .walk_row               (walk_row),
    .dec_valid_s4           (dec_valid_s4),
    .walk_last_s4           (walk_last_s4)
);
