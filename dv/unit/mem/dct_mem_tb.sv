// Flat ports around dct_mem for the C++ testbench
module dct_mem_tb
  import dct_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter int CORE = 16,
    localparam int GRID = CORE + 2 * HALO,
    localparam int POS = GRID * GRID / 32,
    localparam int Slices = POS + JET_POSITIONS
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    output logic [                        7:0]                       tb_core,
    input  logic [                PHASE_W-1:0]                       tb_phase,
    input  logic                                                     cal_rd_en,
    input  logic                                                     cal_rd_bank,
    input  logic [          JET_POSITIONS-1:0]                       jet_rd_en,
    input  logic [          JET_POSITIONS-1:0]                       jet_rd_bank,
    input  logic [          JET_POSITIONS-1:0][TABLE_ROW_ADDR_W-1:0] jet_rd_row,
    input  logic                                                     req_valid,
    input  logic [                        2:0]                       req_op,
    input  logic                                                     req_table_jet,
    input  logic                                                     req_bank,
    input  logic                                                     req_in_use,
    input  logic [                        7:0]                       req_row,
    input  logic [                        2:0]                       req_word,
    input  logic [                       31:0]                       req_wdata,
    input  logic [                        3:0]                       req_strb,
    output logic                                                     rsp_done,
    output logic                                                     rsp_error,
    output logic [                       31:0]                       rsp_rdata,
    output logic                                                     walk_done,
    output logic                                                     walk_ue,
    output logic [                       31:0]                       walk_crc,
    output logic                                                     scrub_ue,
    output logic                                                     scrub_ue_bank,
    output logic                                                     clear_done,
    output logic [                    POS-1:0]                       cal_valid,
    output logic [                    POS-1:0]                       cal_ue,
    output logic [                    POS-1:0]                       cal_corrected,
    output logic [                    POS-1:0][      ROW_DATA_W-1:0] cal_data,
    output logic [          JET_POSITIONS-1:0]                       jet_valid,
    output logic [          JET_POSITIONS-1:0]                       jet_ue,
    output logic [          JET_POSITIONS-1:0]                       jet_corrected,
    output logic [          JET_POSITIONS-1:0][      ROW_DATA_W-1:0] jet_data,
    output logic [$bits(dct_mem_counts_t)-1:0]                       mon_counts,
    output logic [                 Slices-1:0]                       probe_valid,
    output logic [                 Slices-1:0]                       probe_bank,
    output logic [                 Slices-1:0][TABLE_ROW_ADDR_W-1:0] probe_row,
    output logic [                 Slices-1:0]                       probe_ue,
    output logic [                 Slices-1:0]                       probe_corrected,
    output logic [                 Slices-1:0][      ROW_DATA_W-1:0] probe_data
);

  dct_timing_t                         timing;
  dct_tbl_rd_t                         cal_mem_rd;
  dct_tbl_rd_t     [JET_POSITIONS-1:0] jet_mem_rd;
  dct_tbl_rdata_t  [          POS-1:0] mem_cal_rdata;
  dct_tbl_rdata_t  [JET_POSITIONS-1:0] mem_jet_rdata;
  dct_tbl_req_t                        cfg_mem_req;
  dct_tbl_rsp_t                        mem_cfg_rsp;
  dct_walk_rsp_t                       mem_cfg_walk;
  dct_mem_counts_t                     mem_mon_event;
  dct_mem_mon_t                        mem_mon_counts;

  assign tb_core = 8'(CORE);

  always_comb begin
    timing = '0;
    timing.phase = tb_phase;
    cal_mem_rd.en = cal_rd_en;
    cal_mem_rd.bank = cal_rd_bank;
    cal_mem_rd.row = TABLE_ROW_ADDR_W'(tb_phase);
    for (int position = 0; position < JET_POSITIONS; position++) begin
      jet_mem_rd[position].en   = jet_rd_en[position];
      jet_mem_rd[position].bank = jet_rd_bank[position];
      jet_mem_rd[position].row  = jet_rd_row[position];
    end
    cfg_mem_req.valid = req_valid;
    cfg_mem_req.op = dct_tbl_op_e'(req_op);
    cfg_mem_req.table_jet = req_table_jet;
    cfg_mem_req.bank = req_bank;
    cfg_mem_req.in_use = req_in_use;
    cfg_mem_req.row = req_row;
    cfg_mem_req.word = req_word;
    cfg_mem_req.wdata = req_wdata;
    cfg_mem_req.strb = req_strb;
  end

  dct_mem #(
      .CORE(CORE)
  ) u_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lnk_all_timing       (timing),
      .cal_mem_rd           (cal_mem_rd),
      .mem_cal_rdata        (mem_cal_rdata),
      .jet_mem_rd           (jet_mem_rd),
      .mem_jet_rdata        (mem_jet_rdata),
      .cfg_mem_req          (cfg_mem_req),
      .mem_cfg_rsp          (mem_cfg_rsp),
      .mem_cfg_walk         (mem_cfg_walk),
      .mem_cfg_scrub_ue     (scrub_ue),
      .mem_cfg_scrub_ue_bank(scrub_ue_bank),
      .mem_all_clear_done   (clear_done),
      .mem_mon_event        (mem_mon_event),
      .mem_mon_counts       (mem_mon_counts)
  );

  always_comb begin
    rsp_done = mem_cfg_rsp.done;
    rsp_error = mem_cfg_rsp.error;
    rsp_rdata = mem_cfg_rsp.rdata;
    walk_done = mem_cfg_walk.done;
    walk_ue = mem_cfg_walk.ue;
    walk_crc = mem_cfg_walk.crc;
    mon_counts = mem_mon_event;
    for (int slice = 0; slice < POS; slice++) begin
      cal_valid[slice] = mem_cal_rdata[slice].valid;
      cal_ue[slice] = mem_cal_rdata[slice].ue;
      cal_corrected[slice] = mem_cal_rdata[slice].corrected;
      cal_data[slice] = mem_cal_rdata[slice].data;
    end
    for (int position = 0; position < JET_POSITIONS; position++) begin
      jet_valid[position] = mem_jet_rdata[position].valid;
      jet_ue[position] = mem_jet_rdata[position].ue;
      jet_corrected[position] = mem_jet_rdata[position].corrected;
      jet_data[position] = mem_jet_rdata[position].data;
    end
  end

  // Scrub results of every slice decoder. The scrubber has no data port of its
  // own, so the upset campaign watches the decoder output by hierarchical
  // reference to learn which row each phase 8 read and what it decoded.
  for (genvar slice = 0; slice < POS; slice++) begin : g_cal_probe
    assign probe_valid[slice] = u_mem.g_cal[slice].u_slice.dec_valid_s4
        && u_mem.g_cal[slice].u_slice.dec_tag_s4.kind == READ_SCRUB;
    assign probe_bank[slice] = u_mem.g_cal[slice].u_slice.dec_tag_s4.bank;
    assign probe_row[slice] = u_mem.g_cal[slice].u_slice.dec_tag_s4.row;
    assign probe_ue[slice] = u_mem.g_cal[slice].u_slice.dec_ue_s4;
    assign probe_corrected[slice] = u_mem.g_cal[slice].u_slice.dec_corrected_s4;
    assign probe_data[slice] = u_mem.g_cal[slice].u_slice.dec_data_s4;
  end

  for (genvar position = 0; position < JET_POSITIONS; position++) begin : g_jet_probe
    assign probe_valid[POS+position] = u_mem.g_jet[position].u_slice.dec_valid_s4
        && u_mem.g_jet[position].u_slice.dec_tag_s4.kind == READ_SCRUB;
    assign probe_bank[POS+position] = u_mem.g_jet[position].u_slice.dec_tag_s4.bank;
    assign probe_row[POS+position] = u_mem.g_jet[position].u_slice.dec_tag_s4.row;
    assign probe_ue[POS+position] = u_mem.g_jet[position].u_slice.dec_ue_s4;
    assign probe_corrected[POS+position] = u_mem.g_jet[position].u_slice.dec_corrected_s4;
    assign probe_data[POS+position] = u_mem.g_jet[position].u_slice.dec_data_s4;
  end

endmodule
