// APB4 slave, register file and banked parameters
//
// Every transfer is decoded in its first access cycle. Register transfers
// answer one cycle later, table transfers go through the single table request
// port to dct_mem and answer when it is done. The port is shared with the
// checksum walk of a commit, and an APB table transfer that finds it busy waits.
// Shadow-side writes are refused here when the bank is active, draining or
// locked, so dct_mem never sees a write to a bank in use.

module dct_cfg
  import dct_pkg::*;
#(
    parameter  int CORE   = 16,
    parameter  bit EGM_EN = 1'b1,
    parameter  bit SPY_EN = 1'b0,
    parameter  bit TAU_EN = 1'b1,
    localparam int GRID   = grid_edge(CORE),
    localparam int LANES  = lane_count(CORE)
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_PROT_W-1:0] pprot,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,

    // Link
    input dct_timing_t lnk_all_timing,
    input logic lnk_cfg_issue_bc0,
    input logic [ORBIT_W-1:0] lnk_cfg_issue_orbit,
    input logic lnk_cfg_locked,
    input logic lnk_cfg_seeking,
    input logic lnk_cfg_exchange,
    input logic lnk_cfg_force_pending,
    input logic [LANES-1:0] lnk_cfg_aligned,
    output logic [LANES-1:0] cfg_lnk_lane_mask,
    output logic [BCN_W-1:0] cfg_lnk_orbit_len,
    output logic [ORBIT_W-1:0] cfg_lnk_orbit_preset,
    output logic cfg_lnk_resync,
    output logic cfg_lnk_force_lock,
    output logic [HX_DIRS-1:0] cfg_lnk_hx_tx_en,
    output logic [HX_DIRS-1:0] cfg_lnk_hx_rx_en,
    output logic [HX_HOP_W-1:0] cfg_lnk_hx_hop,

    // Datapath configuration
    output dct_params_t [BANKS-1:0] cfg_all_params,
    output logic cfg_cal_bank,
    output logic [BANKS-1:0] cfg_out_configured,

    // Tables
    output dct_tbl_req_t cfg_mem_req,
    input dct_tbl_rsp_t mem_cfg_rsp,
    input dct_walk_rsp_t mem_cfg_walk,
    input logic mem_cfg_scrub_ue,
    input logic mem_cfg_scrub_ue_bank,
    input logic mem_all_clear_done,

    // Register windows of the monitor and the spy
    output dct_reg_req_t cfg_mon_req,
    input  dct_reg_rsp_t mon_cfg_rsp,
    output dct_reg_req_t cfg_spy_req,
    input  dct_reg_rsp_t spy_cfg_rsp,

    // Events
    output dct_cfg_event_t cfg_all_event
);

  localparam int CAL_ROWS = GRID * GRID / 4;
  localparam int JET_ROWS = CORE * 8;
  localparam logic [BCN_W-1:0] ORBIT_LEN_FLOOR = ORBIT_LEN_MIN;
  localparam logic [APB_DATA_W-1:0] PHI_OFFSET_LIMIT = PHI_RING_ROWS;
  localparam logic [APB_ADDR_W-1:0] WIN_TABLE_END = WIN_JET_B + (WIN_JET_A - WIN_CAL_A);
  localparam int LANE_MASK_W = 2 * APB_DATA_W;
  localparam int BYTE_W = APB_DATA_W / APB_STRB_W;
  localparam int PARAM_VALUE_W = JET_ET_W > TAU_FLOOR_W ? JET_ET_W : TAU_FLOOR_W;
  localparam logic [LANE_MASK_W-1:0] LANE_BITS = {LANE_MASK_W{1'b1}} >> (LANE_MASK_W - LANES);

  // Register fields
  localparam int LINK_RESYNC_BIT = 0;
  localparam int LINK_FORCE_LOCK_BIT = 1;
  localparam int CFG_COMMAND_W = 3;
  localparam logic [CFG_COMMAND_W-1:0] COMMAND_NONE = 3'b000;
  localparam logic [CFG_COMMAND_W-1:0] COMMAND_COMMIT = 3'b001;
  localparam logic [CFG_COMMAND_W-1:0] COMMAND_CANCEL = 3'b010;
  localparam logic [CFG_COMMAND_W-1:0] COMMAND_ROLLBACK = 3'b100;
  localparam int CLEAR_ROW_W = 9;
  localparam int CLEAR_TABLE_BIT = 12;
  localparam int CLEAR_BANK_BIT = 13;
  localparam int CLEAR_ONE_ROW_BIT = 16;
  localparam int CLEAR_WHOLE_BANK_BIT = 17;

  // HX_CTRL, in register bit order from bit 0
  typedef struct packed {
    logic [HX_HOP_W-1:0] hop;
    logic [HX_DIRS-1:0]  rx_en;
    logic [HX_DIRS-1:0]  tx_en;
  } hx_ctrl_t;

  localparam hx_ctrl_t HX_CTRL_RESET = '{hop: '0, rx_en: '0, tx_en: '1};

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_TABLE,
    APB_UNIT,
    APB_RESPOND
  } apb_state_e;

  // Decoded target of a transfer
  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_RO,
    TARGET_LINK_CTRL,
    TARGET_HX_CTRL,
    TARGET_LANE_MASK_LO,
    TARGET_LANE_MASK_HI,
    TARGET_ORBIT_LEN,
    TARGET_ORBIT_PRESET,
    TARGET_CFG_CTRL,
    TARGET_COMMIT_CRC,
    TARGET_COMMIT_ORBIT,
    TARGET_TABLE_CLEAR,
    TARGET_PARAM,
    TARGET_TABLE,
    TARGET_MON,
    TARGET_SPY
  } target_e;

  apb_state_e apb_state_q;
  logic apb_error_q;
  logic [APB_DATA_W-1:0] apb_rdata_q;
  dct_tbl_req_t req_q;
  logic req_from_walk_q;

  logic [LANE_MASK_W-1:0] lane_mask_q;
  logic [BCN_W-1:0] orbit_len_q;
  logic [ORBIT_W-1:0] orbit_preset_q;
  logic [CHECKSUM_W-1:0] commit_crc_q;
  logic [ORBIT_W-1:0] commit_orbit_q;
  dct_params_t [BANKS-1:0] params_q;
  logic resync_q;
  logic force_lock_q;
  hx_ctrl_t hx_ctrl_q;

  // Swap state
  logic active_bank;
  logic shadow_in_use;
  logic commit_pending;
  logic armed;
  logic rollback_pending;
  logic swap_flip;
  logic dirty;
  logic swapped;
  dct_result_e result;
  logic result_valid;
  logic [CHECKSUM_W-1:0] walk_crc;
  logic [PARAM_INDEX_W-1:0] walk_param_index;
  logic [APB_DATA_W-1:0] walk_param_word;
  logic walk_request;
  logic walk_granted;
  logic [BANKS-1:0] configured;

  // Access decode
  logic access;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] write_bits;
  target_e target;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] current_value;
  logic [APB_DATA_W-1:0] merged_value;
  logic target_bank;
  logic bank_writable;
  logic shadow_busy;
  logic shadow_locked;
  logic table_jet;
  logic [WINDOW_ROW_W-1:0] table_row;
  logic [WINDOW_WORD_W-1:0] table_word;
  logic [PARAM_SLOT_W-1:0] param_slot;
  logic [PARAM_INDEX_W-1:0] param_index;
  logic write_error;
  logic commit_ok;
  logic cancel_ok;
  logic rollback_ok;
  logic clear_row;
  logic clear_bank;
  logic clear_ok;
  logic table_request;
  logic unit_request;
  logic unit_is_spy_q;
  dct_reg_req_t unit_req_q;
  dct_reg_rsp_t unit_rsp;
  logic table_write_ok;
  logic port_free;

  logic cmd_commit;
  logic cmd_cancel;
  logic cmd_rollback;
  logic table_written;
  logic param_written;
  logic shadow_written;

  assign access = psel && penable && (apb_state_q == APB_IDLE) && mem_all_clear_done;

  always_comb begin
    for (int byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin
      strobe_mask[BYTE_W*byte_index+:BYTE_W] = {BYTE_W{pstrb[byte_index]}};
    end
  end

  // Command bits of unstrobed bytes count as zero
  assign write_bits = pwdata & strobe_mask;
  assign shadow_locked = commit_pending || rollback_pending;

  // The swap crossing runs on the new bank from its phase 0, but the pointer
  // moves only at the end of that cycle, so in that phase 0 both banks count
  // as in use. Every shadow-side check below takes the bank in use from here.
  assign shadow_busy = shadow_in_use || swap_flip;

  // Address decode
  always_comb begin
    target = TARGET_NONE;
    target_bank = 1'b0;
    table_jet = 1'b0;
    table_row = paddr[WINDOW_ROW_LSB+:WINDOW_ROW_W];
    table_word = paddr[WINDOW_WORD_LSB+:WINDOW_WORD_W];
    param_slot = paddr[APB_BYTE_W+:PARAM_SLOT_W];
    param_index = PARAM_INDEX_W'(param_slot);
    if (paddr[APB_BYTE_W-1:0] == '0) begin
      if (paddr >= WIN_CAL_A) begin
        target_bank = (paddr >= WIN_CAL_B);
        table_jet   = paddr[WINDOW_TABLE_BIT];
        if ((paddr < WIN_TABLE_END) && (int'(table_word) < APB_WORDS_PER_ROW)) begin
          if (table_jet) begin
            if (int'(table_row) < JET_ROWS) begin
              target = TARGET_TABLE;
            end
          end else begin
            if (int'(table_row) < CAL_ROWS) begin
              target = TARGET_TABLE;
            end
          end
        end
      end else if ((paddr[APB_ADDR_W-1:PARAM_PAGE_LSB] == REG_PARAM_A[APB_ADDR_W-1:PARAM_PAGE_LSB]) &&
                   (int'(param_slot) < PARAM_WORDS)) begin
        target = TARGET_PARAM;
        target_bank = paddr[PARAM_BANK_BIT];
      end else if (paddr[APB_ADDR_W-1:UNIT_WINDOW_ADDR_W] ==
                   REG_MON_BASE[APB_ADDR_W-1:UNIT_WINDOW_ADDR_W]) begin
        target = TARGET_MON;
      end else if (paddr[APB_ADDR_W-1:UNIT_WINDOW_ADDR_W] ==
                   REG_SPY_BASE[APB_ADDR_W-1:UNIT_WINDOW_ADDR_W]) begin
        target = SPY_EN ? TARGET_SPY : TARGET_NONE;
      end else begin
        unique case (paddr)
          REG_ID, REG_CAPS, REG_LINK_STATUS, REG_LANE_ALIGNED_LO, REG_LANE_ALIGNED_HI,
          REG_BCN, REG_ORBIT, REG_CFG_STATUS, REG_WALK_CRC:
          target = TARGET_RO;
          REG_LINK_CTRL: target = TARGET_LINK_CTRL;
          REG_HX_CTRL: target = TARGET_HX_CTRL;
          REG_LANE_MASK_LO: target = TARGET_LANE_MASK_LO;
          REG_LANE_MASK_HI: target = TARGET_LANE_MASK_HI;
          REG_ORBIT_LEN: target = TARGET_ORBIT_LEN;
          REG_ORBIT_PRESET: target = TARGET_ORBIT_PRESET;
          REG_CFG_CTRL: target = TARGET_CFG_CTRL;
          REG_COMMIT_CRC: target = TARGET_COMMIT_CRC;
          REG_COMMIT_ORBIT: target = TARGET_COMMIT_ORBIT;
          REG_TABLE_CLEAR: target = TARGET_TABLE_CLEAR;
          default: target = TARGET_NONE;
        endcase
      end
    end
  end

  // Parameter word view
  function automatic logic [APB_DATA_W-1:0] param_read(input dct_params_t params,
                                                       input logic [PARAM_INDEX_W-1:0] index);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    unique case (int'(index))
      PAR_EPOCH: value[EPOCH_W-1:0] = params.epoch;
      PAR_EG_SEED_THR: value[LAYER_ET_W-1:0] = params.eg_seed_thr;
      PAR_EG_HE_RATIO: value[RATIO_W-1:0] = params.eg_he_ratio;
      PAR_EG_ISO_RATIO: value[RATIO_W-1:0] = params.eg_iso_ratio;
      PAR_JET_SEED_THR: value[TOWER_ET_W-1:0] = params.jet_seed_thr;
      PAR_PU_FACTOR: value[PU_FACTOR_W-1:0] = params.pu_factor;
      PAR_SUM_TOWER_THR: value[TOWER_ET_W-1:0] = params.sum_tower_thr;
      PAR_HT_THR: value[JET_ET_W-1:0] = params.ht_thr;
      PAR_PHI_OFFSET: value[PHI_OFFSET_W-1:0] = params.phi_offset;
      PAR_TAU_SEED_THR: value[TOWER_ET_W-1:0] = params.tau_seed_thr;
      PAR_TAU_ISO_FLOOR: value[TAU_FLOOR_W-1:0] = params.tau_iso_floor;
      PAR_TAU_ISO_RATIO: value[RATIO_W-1:0] = params.tau_iso_ratio;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic dct_params_t param_write(input dct_params_t params,
                                              input logic [PARAM_INDEX_W-1:0] index,
                                              input logic [PARAM_VALUE_W-1:0] value);
    dct_params_t updated;
    updated = params;
    unique case (int'(index))
      PAR_EPOCH: updated.epoch = value[EPOCH_W-1:0];
      PAR_EG_SEED_THR: updated.eg_seed_thr = value[LAYER_ET_W-1:0];
      PAR_EG_HE_RATIO: updated.eg_he_ratio = value[RATIO_W-1:0];
      PAR_EG_ISO_RATIO: updated.eg_iso_ratio = value[RATIO_W-1:0];
      PAR_JET_SEED_THR: updated.jet_seed_thr = value[TOWER_ET_W-1:0];
      PAR_PU_FACTOR: updated.pu_factor = value[PU_FACTOR_W-1:0];
      PAR_SUM_TOWER_THR: updated.sum_tower_thr = value[TOWER_ET_W-1:0];
      PAR_HT_THR: updated.ht_thr = value[JET_ET_W-1:0];
      PAR_PHI_OFFSET: updated.phi_offset = value[PHI_OFFSET_W-1:0];
      PAR_TAU_SEED_THR: updated.tau_seed_thr = value[TOWER_ET_W-1:0];
      PAR_TAU_ISO_FLOOR: updated.tau_iso_floor = value[TAU_FLOOR_W-1:0];
      PAR_TAU_ISO_RATIO: updated.tau_iso_ratio = value[RATIO_W-1:0];
      default: updated = params;
    endcase
    return updated;
  endfunction

  // Read view
  always_comb begin
    read_value = '0;
    unique case (paddr)
      REG_ID: read_value = ID_VALUE;
      REG_CAPS: begin
        read_value[CAPS_EGM] = EGM_EN;
        read_value[CAPS_SPY] = SPY_EN;
        read_value[CAPS_TAU] = TAU_EN;
        read_value[CAPS_LANES_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(LANES);
        read_value[CAPS_CORE_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(CORE);
      end
      REG_LINK_CTRL: read_value[LINK_FORCE_LOCK_BIT] = lnk_cfg_force_pending;
      REG_LINK_STATUS: begin
        read_value[LINK_STATUS_LOCKED]   = lnk_cfg_locked;
        read_value[LINK_STATUS_SEEKING]  = lnk_cfg_seeking;
        read_value[LINK_STATUS_EXCHANGE] = lnk_cfg_exchange;
      end
      REG_LANE_MASK_LO: read_value = lane_mask_q[APB_DATA_W-1:0];
      REG_LANE_MASK_HI: read_value = lane_mask_q[LANE_MASK_W-1:APB_DATA_W];
      REG_LANE_ALIGNED_LO: read_value = APB_DATA_W'(LANE_MASK_W'(lnk_cfg_aligned));
      REG_LANE_ALIGNED_HI: read_value = APB_DATA_W'(LANE_MASK_W'(lnk_cfg_aligned) >> APB_DATA_W);
      REG_ORBIT_LEN: read_value[BCN_W-1:0] = orbit_len_q;
      REG_ORBIT_PRESET: read_value[ORBIT_W-1:0] = orbit_preset_q;
      REG_HX_CTRL: read_value = APB_DATA_W'(hx_ctrl_q);
      REG_BCN: read_value[BCN_W-1:0] = lnk_all_timing.bcn;
      REG_ORBIT: read_value[ORBIT_W-1:0] = lnk_all_timing.orbit;
      REG_CFG_STATUS: begin
        read_value[CFG_STATUS_ACTIVE] = active_bank;
        read_value[CFG_STATUS_BUSY] = commit_pending;
        read_value[CFG_STATUS_ARMED] = armed;
        read_value[CFG_STATUS_ROLLBACK_PENDING] = rollback_pending;
        read_value[CFG_STATUS_SHADOW_IN_USE] = shadow_in_use;
        read_value[CFG_STATUS_CONFIGURED] = configured[active_bank];
        read_value[CFG_STATUS_DIRTY] = dirty;
        read_value[CFG_STATUS_RESULT_LSB+:$bits(dct_result_e)] = result;
        read_value[CFG_STATUS_EPOCH_LSB+:EPOCH_W] = params_q[active_bank].epoch;
      end
      REG_COMMIT_CRC: read_value = commit_crc_q;
      REG_COMMIT_ORBIT: read_value[ORBIT_W-1:0] = commit_orbit_q;
      REG_WALK_CRC: read_value = walk_crc;
      default: read_value = '0;
    endcase
    if (target == TARGET_PARAM) begin
      read_value = param_read(params_q[target_bank], param_index);
    end
  end

  // Value a partial write leaves behind
  always_comb begin
    unique case (target)
      TARGET_LANE_MASK_LO: current_value = lane_mask_q[APB_DATA_W-1:0];
      TARGET_LANE_MASK_HI: current_value = lane_mask_q[LANE_MASK_W-1:APB_DATA_W];
      TARGET_ORBIT_LEN: current_value = APB_DATA_W'(orbit_len_q);
      TARGET_ORBIT_PRESET: current_value = APB_DATA_W'(orbit_preset_q);
      TARGET_HX_CTRL: current_value = APB_DATA_W'(hx_ctrl_q);
      TARGET_COMMIT_CRC: current_value = commit_crc_q;
      TARGET_COMMIT_ORBIT: current_value = APB_DATA_W'(commit_orbit_q);
      TARGET_PARAM: current_value = param_read(params_q[target_bank], param_index);
      default: current_value = '0;
    endcase
  end

  assign merged_value = (current_value & ~strobe_mask) | write_bits;

  // Command checks
  assign bank_writable = (target_bank != active_bank) && !shadow_busy && !shadow_locked;
  assign commit_ok = !commit_pending && !rollback_pending && lnk_cfg_locked;
  // A CANCEL in the phase 0 of the swap crossing comes too late, because the
  // crossing already runs on the new bank, so it finds nothing to cancel.
  assign cancel_ok = (commit_pending || rollback_pending) && !swap_flip;
  // Refuse ROLLBACK while the walk of a failed commit holds the table port. The
  // swap would put the walked bank in use, and the walk would then never end.
  assign rollback_ok = swapped && !dirty && !shadow_locked && lnk_cfg_locked && port_free;
  assign clear_row = write_bits[CLEAR_ONE_ROW_BIT];
  assign clear_bank = write_bits[CLEAR_WHOLE_BANK_BIT];
  assign clear_ok = (clear_row != clear_bank) && (write_bits[CLEAR_BANK_BIT] != active_bank) &&
      !shadow_busy && !shadow_locked &&
      (clear_bank || (write_bits[CLEAR_TABLE_BIT]
                      ? (int'(write_bits[CLEAR_ROW_W-1:0]) < JET_ROWS)
                      : (int'(write_bits[CLEAR_ROW_W-1:0]) < CAL_ROWS)));

  always_comb begin
    write_error = 1'b0;
    unique case (target)
      TARGET_NONE, TARGET_RO: write_error = 1'b1;
      TARGET_ORBIT_LEN: write_error = (merged_value[BCN_W-1:0] < ORBIT_LEN_FLOOR);
      TARGET_COMMIT_CRC, TARGET_COMMIT_ORBIT: write_error = commit_pending;
      TARGET_PARAM: begin
        write_error = !bank_writable ||
            ((param_index == PARAM_INDEX_W'(PAR_PHI_OFFSET)) && (merged_value >= PHI_OFFSET_LIMIT));
      end
      TARGET_CFG_CTRL: begin
        unique case (write_bits[CFG_COMMAND_W-1:0])
          COMMAND_COMMIT:   write_error = !commit_ok;
          COMMAND_CANCEL:   write_error = !cancel_ok;
          COMMAND_ROLLBACK: write_error = !rollback_ok;
          COMMAND_NONE:     write_error = 1'b0;
          default:          write_error = 1'b1;
        endcase
      end
      TARGET_TABLE_CLEAR: write_error = !clear_ok;
      TARGET_TABLE: write_error = !bank_writable;
      default: write_error = 1'b0;
    endcase
  end

  assign table_write_ok = pwrite && !write_error;
  assign table_request = access &&
      (((target == TARGET_TABLE) && (!pwrite || table_write_ok)) ||
       ((target == TARGET_TABLE_CLEAR) && pwrite && !write_error));

  assign cmd_commit = access && pwrite && (target == TARGET_CFG_CTRL) && !write_error &&
      (write_bits[CFG_COMMAND_W-1:0] == COMMAND_COMMIT);
  assign cmd_cancel = access && pwrite && (target == TARGET_CFG_CTRL) && !write_error &&
      (write_bits[CFG_COMMAND_W-1:0] == COMMAND_CANCEL);
  assign cmd_rollback = access && pwrite && (target == TARGET_CFG_CTRL) && !write_error &&
      (write_bits[CFG_COMMAND_W-1:0] == COMMAND_ROLLBACK);

  // Port arbitration: APB first, the walk when the port is idle
  assign port_free = !req_q.valid;
  assign walk_granted = port_free && walk_request && (apb_state_q == APB_IDLE) && !access;

  // APB transfer
  logic apb_table_done;
  logic apb_step;

  assign apb_table_done = req_q.valid && !req_from_walk_q && mem_cfg_rsp.done;

  always_comb begin
    unique case (apb_state_q)
      APB_IDLE: apb_step = access;
      APB_TABLE: apb_step = apb_table_done;
      APB_UNIT: apb_step = unit_rsp.done;
      APB_RESPOND: apb_step = 1'b1;
      default: apb_step = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
    end else if (apb_step) begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (table_request) begin
            apb_state_q <= APB_TABLE;
          end else if (unit_request) begin
            apb_state_q <= APB_UNIT;
          end else begin
            apb_state_q <= APB_RESPOND;
            apb_error_q <= pwrite ? write_error : (target == TARGET_NONE);
            apb_rdata_q <= (pwrite || (target == TARGET_NONE)) ? '0 : read_value;
          end
        end
        APB_TABLE: begin
          apb_state_q <= APB_RESPOND;
          apb_error_q <= mem_cfg_rsp.error;
          apb_rdata_q <= (pwrite || mem_cfg_rsp.error) ? '0 : mem_cfg_rsp.rdata;
        end
        APB_UNIT: begin
          apb_state_q <= APB_RESPOND;
          apb_error_q <= unit_rsp.error;
          apb_rdata_q <= (pwrite || unit_rsp.error) ? '0 : unit_rsp.rdata;
        end
        APB_RESPOND: begin
          apb_state_q <= APB_IDLE;
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  assign pready = (apb_state_q == APB_RESPOND);
  assign pslverr = pready && apb_error_q;
  assign prdata = pready ? apb_rdata_q : '0;

  // Unit register windows. The request leaves a flop, and the unit that was
  // addressed answers with a done strobe one or more cycles later.
  assign unit_request = access && ((target == TARGET_MON) || (target == TARGET_SPY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_req_q <= '0;
      unit_is_spy_q <= 1'b0;
    end else if (unit_request || unit_req_q.valid) begin
      unit_req_q.valid <= unit_request;
      if (unit_request) begin
        unit_req_q.write <= pwrite;
        unit_req_q.addr <= paddr[UNIT_WINDOW_ADDR_W-1:0];
        unit_req_q.wdata <= pwdata;
        unit_req_q.strb <= pstrb;
        unit_is_spy_q <= (target == TARGET_SPY);
      end
    end
  end

  always_comb begin
    cfg_mon_req = unit_req_q;
    cfg_spy_req = unit_req_q;
    cfg_mon_req.valid = unit_req_q.valid && !unit_is_spy_q;
    cfg_spy_req.valid = unit_req_q.valid && unit_is_spy_q;
    unit_rsp = unit_is_spy_q ? spy_cfg_rsp : mon_cfg_rsp;
  end

  // Table request port
  logic apb_table_pending_q;
  dct_tbl_req_t apb_table_req_q;
  dct_tbl_req_t apb_table_req;

  always_comb begin
    apb_table_req = '0;
    apb_table_req.valid = 1'b1;
    apb_table_req.wdata = pwdata;
    apb_table_req.strb = pstrb;
    if (target == TARGET_TABLE_CLEAR) begin
      apb_table_req.op = clear_bank ? TBL_OP_BANK_CLEAR : TBL_OP_ROW_CLEAR;
      apb_table_req.table_jet = write_bits[CLEAR_TABLE_BIT];
      apb_table_req.bank = write_bits[CLEAR_BANK_BIT];
      apb_table_req.row = write_bits[WINDOW_ROW_W-1:0];
    end else begin
      apb_table_req.op = pwrite ? TBL_OP_WRITE : TBL_OP_READ;
      apb_table_req.table_jet = table_jet;
      apb_table_req.bank = target_bank;
      apb_table_req.row = table_row;
      apb_table_req.word = table_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_table_pending_q <= 1'b0;
      apb_table_req_q <= '0;
    end else if (table_request) begin
      apb_table_pending_q <= 1'b1;
      apb_table_req_q <= apb_table_req;
    end else if (apb_table_pending_q && port_free) begin
      apb_table_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      req_from_walk_q <= 1'b0;
    end else if (req_q.valid) begin
      if (mem_cfg_rsp.done) begin
        req_q.valid <= 1'b0;
      end
    end else if (apb_table_pending_q) begin
      req_q <= apb_table_req_q;
      req_from_walk_q <= 1'b0;
    end else if (walk_granted) begin
      req_q <= '0;
      req_q.valid <= 1'b1;
      req_q.op <= TBL_OP_WALK;
      req_q.bank <= ~active_bank;
      req_from_walk_q <= 1'b1;
    end
  end

  // A swap can put the bank of a waiting read in use, so in_use follows the
  // pointer live instead of being latched with the request
  always_comb begin
    cfg_mem_req = req_q;
    cfg_mem_req.in_use = (req_q.bank == active_bank) || shadow_busy;
  end

  // Plain registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_mask_q <= '0;
      orbit_len_q <= ORBIT_LEN_RESET;
      orbit_preset_q <= '0;
      commit_crc_q <= '0;
      commit_orbit_q <= '0;
      hx_ctrl_q <= HX_CTRL_RESET;
    end else if (access && pwrite && !write_error) begin
      unique case (target)
        TARGET_LANE_MASK_LO: begin
          lane_mask_q[APB_DATA_W-1:0] <= merged_value & LANE_BITS[APB_DATA_W-1:0];
        end
        TARGET_LANE_MASK_HI: begin
          lane_mask_q[LANE_MASK_W-1:APB_DATA_W] <= merged_value & LANE_BITS[LANE_MASK_W-1:APB_DATA_W];
        end
        TARGET_ORBIT_LEN: orbit_len_q <= merged_value[BCN_W-1:0];
        TARGET_ORBIT_PRESET: orbit_preset_q <= merged_value[ORBIT_W-1:0];
        TARGET_COMMIT_CRC: commit_crc_q <= merged_value;
        TARGET_COMMIT_ORBIT: commit_orbit_q <= merged_value[ORBIT_W-1:0];
        TARGET_HX_CTRL: hx_ctrl_q <= merged_value[$bits(hx_ctrl_t)-1:0];
        default: begin
        end
      endcase
    end
  end

  // Banked parameters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_q <= {PARAMS_RESET, PARAMS_RESET};
    end else if (param_written) begin
      params_q[target_bank] <=
          param_write(params_q[target_bank], param_index, merged_value[PARAM_VALUE_W-1:0]);
    end
  end

  // Link commands
  logic link_command;

  assign link_command = access && pwrite && (target == TARGET_LINK_CTRL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q <= 1'b0;
      force_lock_q <= 1'b0;
    end else if (link_command || resync_q || force_lock_q) begin
      resync_q <= link_command && write_bits[LINK_RESYNC_BIT];
      force_lock_q <= link_command && write_bits[LINK_FORCE_LOCK_BIT];
    end
  end

  // An APB read that found an uncorrectable row in the shadow
  logic shadow_read_ue;

  assign shadow_read_ue = apb_table_done && mem_cfg_rsp.error && (req_q.op == TBL_OP_READ) &&
      (req_q.bank != active_bank);

  // A shadow write, row clear, bank clear or parameter write that went through
  assign table_written = apb_table_done && !mem_cfg_rsp.error && (req_q.op != TBL_OP_READ);
  assign param_written = access && pwrite && !write_error && (target == TARGET_PARAM);
  assign shadow_written = table_written || param_written;

  // Walk view of the shadow parameter block
  assign walk_param_word = param_read(params_q[~active_bank], walk_param_index);

  dct_cfg_swap u_swap (
      .clk(clk),
      .rst_n(rst_n),
      .lnk_all_timing(lnk_all_timing),
      .lnk_cfg_issue_bc0(lnk_cfg_issue_bc0),
      .lnk_cfg_issue_orbit(lnk_cfg_issue_orbit),
      .lnk_cfg_locked(lnk_cfg_locked),
      .apb_swap_commit(cmd_commit),
      .apb_swap_cancel(cmd_cancel),
      .apb_swap_rollback(cmd_rollback),
      .apb_swap_shadow_written(shadow_written),
      .apb_swap_commit_crc(commit_crc_q),
      .apb_swap_commit_orbit(commit_orbit_q),
      .swap_apb_param_index(walk_param_index),
      .apb_swap_param_word(walk_param_word),
      .swap_apb_walk_request(walk_request),
      .apb_swap_walk_granted(walk_granted),
      .mem_cfg_walk(mem_cfg_walk),
      .mem_cfg_scrub_ue(mem_cfg_scrub_ue),
      .mem_cfg_scrub_ue_bank(mem_cfg_scrub_ue_bank),
      .apb_swap_shadow_read_ue(shadow_read_ue),
      .swap_all_active_bank(active_bank),
      .swap_cal_bank(cfg_cal_bank),
      .swap_out_configured(configured),
      .swap_apb_shadow_in_use(shadow_in_use),
      .swap_apb_commit_pending(commit_pending),
      .swap_apb_armed(armed),
      .swap_apb_rollback_pending(rollback_pending),
      .swap_apb_flip(swap_flip),
      .swap_apb_dirty(dirty),
      .swap_apb_swapped(swapped),
      .swap_apb_result(result),
      .swap_apb_result_valid(result_valid),
      .swap_apb_walk_crc(walk_crc)
  );

  assign cfg_all_params = params_q;
  assign cfg_out_configured = configured;
  assign cfg_lnk_lane_mask = lane_mask_q[LANES-1:0];
  assign cfg_lnk_orbit_len = orbit_len_q;
  assign cfg_lnk_orbit_preset = orbit_preset_q;
  assign cfg_lnk_resync = resync_q;
  assign cfg_lnk_force_lock = force_lock_q;
  assign cfg_lnk_hx_tx_en = hx_ctrl_q.tx_en;
  assign cfg_lnk_hx_rx_en = hx_ctrl_q.rx_en;
  assign cfg_lnk_hx_hop = hx_ctrl_q.hop;

  // Events
  always_comb begin
    cfg_all_event = '0;
    cfg_all_event.result_valid = result_valid;
    cfg_all_event.result = result;
    cfg_all_event.apb_done = pready;
    cfg_all_event.apb_slverr = pslverr;
  end

  logic unused_inputs;
  assign unused_inputs = ^pprot;

endmodule
