// Spy and playback: register window, BCN tags and the two units below.
// dct_spy_ctrl follows the crossings in the link alignment register and runs
// capture, trigger and playback, and dct_spy_ring holds the rings. Every register
// access is decoded in the cycle the request arrives and answered three cycles
// later, which leaves time for a ring read or a read-modify-write of a ring row.
module dct_spy
  import dct_pkg::*;
  import dct_spy_pkg::*;
  import dct_lnk_pkg::dct_lnk_err_t;
  import dct_mem_pkg::dct_mem_counts_t;
#(
    parameter  int CORE  = 16,
    localparam int LANES = lane_count(CORE)
) (
    input logic clk,
    input logic rst_n,

    // Link alignment register and playback
    input  logic                               lnk_spy_locked,
    input  logic [WORD_W-1:0]                  lnk_spy_word_s1,
    input  logic [ BCN_W-1:0]                  lnk_spy_bcn_s1,
    input  logic [ LANES-1:0]                  lnk_spy_valid_s1,
    input  logic [ LANES-1:0][LANE_WORD_W-1:0] lnk_spy_data_s1,
    output logic [ LANES-1:0]                  spy_lnk_play_enable,
    output logic [ LANES-1:0]                  spy_lnk_play_valid,
    output logic [ LANES-1:0][LANE_WORD_W-1:0] spy_lnk_play_data,
    output logic                               spy_lnk_playback_s1,

    // Output lanes
    input logic [OUT_LANES-1:0][LANE_WORD_W-1:0] out_data,

    // Trigger sources
    input logic            [LANES-1:0] lnk_mon_lane_error,
    input dct_lnk_err_t                lnk_mon_errors,
    input dct_mem_counts_t             mem_mon_event,
    input dct_cfg_event_t              cfg_all_event,
    input logic            [BCN_W-1:0] cfg_lnk_orbit_len,

    // Register window
    input  dct_reg_req_t   cfg_spy_req,
    output dct_reg_rsp_t   spy_cfg_rsp,
    output dct_spy_event_t spy_mon_event
);

  localparam int OFFSET_W = UNIT_WINDOW_ADDR_W;
  localparam int BYTE_W = APB_DATA_W / APB_STRB_W;
  localparam logic [LANE_FIELD_W-1:0] LAST_LANE = LANE_FIELD_W'(LANES - 1);
  localparam logic [LANE_FIELD_W-1:0] LAST_OUT_LANE = LANE_FIELD_W'(OUT_LANES - 1);

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_CTRL,
    TARGET_CONFIG,
    TARGET_STATUS,
    TARGET_POSITION,
    TARGET_PLAY,
    TARGET_LANES_LO,
    TARGET_LANES_HI,
    TARGET_ADDR,
    TARGET_DATA_LO,
    TARGET_DATA_HI,
    TARGET_DATA_VALID,
    TARGET_TAG
  } target_e;

  // Window address
  typedef struct packed {
    logic ring;
    logic [SPY_ENTRY_W-1:0] entry;
    logic [WORD_W-1:0] word;
    logic [LANE_FIELD_W-1:0] lane;
  } window_addr_t;

  // Lanes of one word, then words, then entries
  function automatic window_addr_t advance(input window_addr_t address);
    window_addr_t next;
    next = address;
    if (address.lane != (address.ring ? LAST_OUT_LANE : LAST_LANE)) begin
      next.lane = address.lane + 1'b1;
    end else begin
      next.lane = '0;
      if (address.word == LAST_WORD) begin
        next.word  = '0;
        next.entry = address.entry + 1'b1;
      end else begin
        next.word = address.word + 1'b1;
      end
    end
    return next;
  endfunction

  // Registers
  logic          [        SPY_ENTRY_W-1:0]            post_count_q;
  logic          [SPY_TRIGGER_SOURCES-1:0]            trigger_enable_q;
  logic          [        SPY_ENTRY_W-1:0]            play_first_q;
  logic          [        SPY_ENTRY_W-1:0]            play_length_q;
  logic                                               play_loop_q;
  logic                                               capture_out_q;
  logic          [              LANES-1:0]            play_lanes_q;
  window_addr_t                                       address_q;
  logic                                               hold_valid_q;
  logic          [        LANE_WORD_W-1:0]            hold_q;
  logic          [        SPY_ENTRIES-1:0][BCN_W-1:0] tag_q;

  spy_status_t                                        status;
  spy_position_t                                      position;
  logic                                               ctrl_regs_tag_write;
  logic          [        SPY_ENTRY_W-1:0]            ctrl_regs_tag_entry;
  logic          [              BCN_W-1:0]            ctrl_regs_tag_bcn;

  // Request decode
  logic                                               request;
  logic          [           OFFSET_W-1:0]            offset;
  target_e                                            target;
  logic          [         APB_DATA_W-1:0]            strobe_mask;
  logic          [         APB_DATA_W-1:0]            write_bits;
  logic          [         APB_DATA_W-1:0]            current_value;
  logic          [         APB_DATA_W-1:0]            merged_value;
  logic          [         APB_DATA_W-1:0]            read_value;
  logic                                               error;
  logic                                               write_ok;
  logic          [        SPY_ENTRY_W-1:0]            tag_entry;
  logic          [              BCN_W-1:0]            first_tag;
  window_addr_t                                       merged_address;

  assign request   = cfg_spy_req.valid;
  assign offset    = cfg_spy_req.addr;
  assign tag_entry = address_q.entry;
  assign first_tag = tag_q[play_first_q];

  always_comb begin
    unique case (offset)
      REG_SPY_CTRL[OFFSET_W-1:0]: target = TARGET_CTRL;
      REG_SPY_CONFIG[OFFSET_W-1:0]: target = TARGET_CONFIG;
      REG_SPY_STATUS[OFFSET_W-1:0]: target = TARGET_STATUS;
      REG_SPY_POSITION[OFFSET_W-1:0]: target = TARGET_POSITION;
      REG_SPY_PLAY[OFFSET_W-1:0]: target = TARGET_PLAY;
      REG_PLAY_LANES_LO[OFFSET_W-1:0]: target = TARGET_LANES_LO;
      REG_PLAY_LANES_HI[OFFSET_W-1:0]: target = TARGET_LANES_HI;
      REG_SPY_ADDR[OFFSET_W-1:0]: target = TARGET_ADDR;
      REG_SPY_DATA_LO[OFFSET_W-1:0]: target = TARGET_DATA_LO;
      REG_SPY_DATA_HI[OFFSET_W-1:0]: target = TARGET_DATA_HI;
      REG_SPY_DATA_VALID[OFFSET_W-1:0]: target = TARGET_DATA_VALID;
      REG_SPY_TAG[OFFSET_W-1:0]: target = TARGET_TAG;
      default: target = TARGET_NONE;
    endcase
  end

  always_comb begin
    for (int byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin
      strobe_mask[BYTE_W*byte_index+:BYTE_W] = {BYTE_W{cfg_spy_req.strb[byte_index]}};
    end
  end

  assign write_bits = cfg_spy_req.wdata & strobe_mask;

  // Played lanes as two register words
  logic [APB_DATA_W-1:0] play_lanes_low;
  logic [APB_DATA_W-1:0] play_lanes_high;

  assign {play_lanes_high, play_lanes_low} = SPY_PLAY_LANES_W'(play_lanes_q);

  // Read view, also the base of a partial write
  always_comb begin
    read_value = '0;
    unique case (target)
      TARGET_CONFIG: begin
        read_value[SPY_ENTRY_W-1:0] = post_count_q;
        read_value[SPY_CONFIG_TRIG_LANE_ERROR+:SPY_TRIGGER_SOURCES] = trigger_enable_q;
      end
      TARGET_STATUS: begin
        read_value[SPY_STATUS_ARMED] = status.armed;
        read_value[SPY_STATUS_TRIGGERED] = status.triggered;
        read_value[SPY_STATUS_FROZEN] = status.frozen;
        read_value[SPY_STATUS_WAITING] = status.waiting;
        read_value[SPY_STATUS_PLAYING] = status.playing;
        read_value[SPY_STATUS_BUSY] = status.busy;
        read_value[SPY_STATUS_RESULT_LSB+:$bits(dct_play_result_e)] = status.result;
      end
      TARGET_POSITION: begin
        read_value[SPY_POSITION_NEXT_LSB+:SPY_ENTRY_W] = position.next;
        read_value[SPY_POSITION_OLDEST_LSB+:SPY_ENTRY_W] = position.oldest;
        read_value[SPY_POSITION_TRIGGER_LSB+:SPY_ENTRY_W] = position.trigger;
        read_value[SPY_POSITION_FILLED_LSB+:SPY_COUNT_W] = position.filled;
      end
      TARGET_PLAY: begin
        read_value[SPY_ENTRY_W-1:0] = play_first_q;
        read_value[SPY_PLAY_LENGTH_LSB+:SPY_ENTRY_W] = play_length_q;
        read_value[SPY_PLAY_LOOP] = play_loop_q;
        read_value[SPY_PLAY_CAPTURE_OUT] = capture_out_q;
      end
      TARGET_LANES_LO: read_value = play_lanes_low;
      TARGET_LANES_HI: read_value = play_lanes_high;
      TARGET_ADDR: begin
        read_value[LANE_FIELD_W-1:0] = address_q.lane;
        read_value[SPY_ADDR_WORD_LSB+:WORD_W] = address_q.word;
        read_value[SPY_ADDR_ENTRY_LSB+:SPY_ENTRY_W] = address_q.entry;
        read_value[SPY_ADDR_RING] = address_q.ring;
      end
      TARGET_DATA_LO: read_value = hold_q[APB_DATA_W-1:0];
      TARGET_DATA_HI: read_value = hold_q[LANE_WORD_W-1:APB_DATA_W];
      TARGET_DATA_VALID: read_value[SPY_DATA_VALID_BIT] = hold_valid_q;
      TARGET_TAG: read_value[BCN_W-1:0] = tag_q[tag_entry];
      default: read_value = '0;
    endcase
  end

  assign current_value = read_value;
  assign merged_value = (current_value & ~strobe_mask) | write_bits;

  assign merged_address.lane = merged_value[LANE_FIELD_W-1:0];
  assign merged_address.word = merged_value[SPY_ADDR_WORD_LSB+:WORD_W];
  assign merged_address.entry = merged_value[SPY_ADDR_ENTRY_LSB+:SPY_ENTRY_W];
  assign merged_address.ring = merged_value[SPY_ADDR_RING];

  // Command checks
  logic [SPY_CTRL_W-1:0] command;
  logic                  one_command;
  logic                  arm_ok;
  logic                  trigger_ok;
  logic                  play_ok;
  logic                  stop_ok;

  assign command = write_bits[SPY_CTRL_STOP:SPY_CTRL_ARM];
  assign one_command = (command & (command - 1'b1)) == '0;
  assign arm_ok = !status.busy;
  assign trigger_ok = status.armed && !status.triggered;
  assign play_ok = !status.busy && lnk_spy_locked && (first_tag < cfg_lnk_orbit_len);
  assign stop_ok = status.armed || status.waiting || status.playing;

  always_comb begin
    error = 1'b0;
    if (!cfg_spy_req.write) begin
      unique case (target)
        TARGET_NONE: error = 1'b1;
        TARGET_DATA_LO, TARGET_DATA_HI, TARGET_DATA_VALID, TARGET_TAG: error = status.busy;
        default: error = 1'b0;
      endcase
    end else begin
      unique case (target)
        TARGET_NONE, TARGET_STATUS, TARGET_POSITION: error = 1'b1;
        TARGET_CTRL: begin
          error = !one_command ||
              (command[SPY_CTRL_ARM] && !arm_ok) ||
              (command[SPY_CTRL_TRIGGER] && !trigger_ok) ||
              (command[SPY_CTRL_PLAY] && !play_ok) ||
              (command[SPY_CTRL_STOP] && !stop_ok);
        end
        TARGET_CONFIG, TARGET_PLAY, TARGET_LANES_LO, TARGET_LANES_HI, TARGET_DATA_LO,
        TARGET_DATA_VALID, TARGET_TAG:
        error = status.busy;
        TARGET_DATA_HI: error = status.busy || address_q.ring;
        TARGET_ADDR: begin
          error = (merged_address.word > LAST_WORD) ||
              (merged_address.lane > (merged_address.ring ? LAST_OUT_LANE : LAST_LANE));
        end
        default: error = 1'b0;
      endcase
    end
  end

  assign write_ok = request && cfg_spy_req.write && !error;

  // Commands
  logic command_arm;
  logic command_trigger;
  logic command_play;
  logic command_stop;

  assign command_arm = write_ok && (target == TARGET_CTRL) && command[SPY_CTRL_ARM];
  assign command_trigger = write_ok && (target == TARGET_CTRL) && command[SPY_CTRL_TRIGGER];
  assign command_play = write_ok && (target == TARGET_CTRL) && command[SPY_CTRL_PLAY];
  assign command_stop = write_ok && (target == TARGET_CTRL) && command[SPY_CTRL_STOP];

  // Settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_count_q <= '0;
      trigger_enable_q <= '0;
      play_first_q <= '0;
      play_length_q <= '0;
      play_loop_q <= 1'b0;
      capture_out_q <= 1'b0;
      play_lanes_q <= '0;
    end else if (write_ok) begin
      unique case (target)
        TARGET_CONFIG: begin
          post_count_q <= merged_value[SPY_ENTRY_W-1:0];
          trigger_enable_q <= merged_value[SPY_CONFIG_TRIG_LANE_ERROR+:SPY_TRIGGER_SOURCES];
        end
        TARGET_PLAY: begin
          play_first_q  <= merged_value[SPY_ENTRY_W-1:0];
          play_length_q <= merged_value[SPY_PLAY_LENGTH_LSB+:SPY_ENTRY_W];
          play_loop_q   <= merged_value[SPY_PLAY_LOOP];
          capture_out_q <= merged_value[SPY_PLAY_CAPTURE_OUT];
        end
        TARGET_LANES_LO: play_lanes_q <= LANES'({play_lanes_high, merged_value});
        TARGET_LANES_HI: play_lanes_q <= LANES'({merged_value, play_lanes_low});
        default: begin
        end
      endcase
    end
  end

  // Window address and holding word
  logic ring_read;
  logic ring_write;
  logic step;
  logic read_done_s2;

  assign ring_read = request && !cfg_spy_req.write && !error && (target == TARGET_DATA_LO);
  assign ring_write = write_ok && (target == TARGET_DATA_HI);
  assign step = request && !error && (target == TARGET_DATA_HI);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_q <= '0;
    end else if ((write_ok && (target == TARGET_ADDR)) || step) begin
      address_q <= step ? advance(address_q) : merged_address;
    end
  end

  logic [LANE_WORD_W-1:0] ring_read_data;
  logic                   ring_read_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      hold_valid_q <= 1'b0;
    end else if (read_done_s2) begin
      hold_q <= ring_read_data;
      hold_valid_q <= ring_read_valid;
    end else if (write_ok) begin
      unique case (target)
        TARGET_DATA_LO: hold_q[APB_DATA_W-1:0] <= merged_value;
        TARGET_DATA_HI: hold_q[LANE_WORD_W-1:APB_DATA_W] <= merged_value;
        TARGET_DATA_VALID: hold_valid_q <= merged_value[SPY_DATA_VALID_BIT];
        default: begin
        end
      endcase
    end
  end

  // Ring access, issued in the cycle after the request
  spy_window_op_t ring_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_op_q <= '0;
    end else if (ring_read || ring_write || ring_op_q.valid) begin
      ring_op_q.valid <= ring_read || ring_write;
      if (ring_read || ring_write) begin
        ring_op_q.write <= ring_write;
        ring_op_q.ring <= address_q.ring;
        ring_op_q.slot.entry <= address_q.entry;
        ring_op_q.slot.word <= address_q.word;
        ring_op_q.lane <= address_q.lane;
        ring_op_q.word_valid <= hold_valid_q;
        ring_op_q.data <= {merged_value, hold_q[APB_DATA_W-1:0]};
      end
    end
  end

  // BCN tags, written by capture or through the window
  for (genvar entry = 0; entry < SPY_ENTRIES; entry++) begin : g_tag
    logic capture_here;
    logic window_here;

    assign capture_here = ctrl_regs_tag_write && (ctrl_regs_tag_entry == SPY_ENTRY_W'(entry));
    assign window_here  = write_ok && (target == TARGET_TAG) && (tag_entry == SPY_ENTRY_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_q[entry] <= '0;
      end else if (capture_here || window_here) begin
        tag_q[entry] <= capture_here ? ctrl_regs_tag_bcn : merged_value[BCN_W-1:0];
      end
    end
  end

  // Response pipeline, three stages
  typedef struct packed {
    logic valid;
    logic error;
    logic ring_read;
    logic [APB_DATA_W-1:0] rdata;
  } response_t;

  response_t response_s1;
  response_t response_s2;
  response_t response_in;

  always_comb begin
    response_in.valid = request;
    response_in.error = error;
    response_in.ring_read = ring_read;
    response_in.rdata = (cfg_spy_req.write || error) ? '0 : read_value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_s1 <= '0;
      response_s2 <= '0;
      spy_cfg_rsp <= '0;
    end else if (request || response_s1.valid || response_s2.valid || spy_cfg_rsp.done) begin
      response_s1 <= response_in;
      response_s2 <= response_s1;
      spy_cfg_rsp.done <= response_s2.valid;
      spy_cfg_rsp.error <= response_s2.error;
      spy_cfg_rsp.rdata <= response_s2.ring_read ? ring_read_data[APB_DATA_W-1:0] :
          response_s2.rdata;
    end
  end

  assign read_done_s2 = response_s2.ring_read;

  // Trigger events
  logic commit_failed;
  logic memory_ue;
  logic event_trigger;

  assign commit_failed = cfg_all_event.result_valid &&
      ((cfg_all_event.result == RESULT_MISMATCH) || (cfg_all_event.result == RESULT_UE) ||
       (cfg_all_event.result == RESULT_PAST) || (cfg_all_event.result == RESULT_RESYNC));
  assign memory_ue = (mem_mon_event.cal_ue != '0) || (mem_mon_event.jet_ue != '0);
  assign event_trigger = (trigger_enable_q[SPY_TRIGGER_LANE_ERROR] && (lnk_mon_lane_error != '0))
      || (trigger_enable_q[SPY_TRIGGER_LANE_LOST] && lnk_mon_errors.lane_lost)
      || (trigger_enable_q[SPY_TRIGGER_MEM_UE] && memory_ue)
      || (trigger_enable_q[SPY_TRIGGER_COMMIT_FAIL] && commit_failed);

  logic      ctrl_ring_capture_s1;
  spy_slot_t ctrl_ring_capture_slot_s1;
  logic      ctrl_ring_play_read;
  spy_slot_t ctrl_ring_play_slot;
  logic      ctrl_ring_out_sample;
  spy_slot_t ctrl_ring_out_slot;
  logic      ring_regs_read_done;

  dct_spy_ctrl u_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lnk_spy_locked           (lnk_spy_locked),
      .lnk_spy_word_s1          (lnk_spy_word_s1),
      .lnk_spy_bcn_s1           (lnk_spy_bcn_s1),
      .cfg_spy_orbit_len        (cfg_lnk_orbit_len),
      .regs_ctrl_arm            (command_arm),
      .regs_ctrl_trigger        (command_trigger),
      .regs_ctrl_play           (command_play),
      .regs_ctrl_stop           (command_stop),
      .event_ctrl_trigger       (event_trigger),
      .regs_ctrl_post_count     (post_count_q),
      .regs_ctrl_play_first     (play_first_q),
      .regs_ctrl_play_length    (play_length_q),
      .regs_ctrl_play_loop      (play_loop_q),
      .regs_ctrl_capture_out    (capture_out_q),
      .regs_ctrl_first_tag      (first_tag),
      .ctrl_regs_status         (status),
      .ctrl_regs_position       (position),
      .ctrl_regs_tag_write      (ctrl_regs_tag_write),
      .ctrl_regs_tag_entry      (ctrl_regs_tag_entry),
      .ctrl_regs_tag_bcn        (ctrl_regs_tag_bcn),
      .ctrl_ring_capture_s1     (ctrl_ring_capture_s1),
      .ctrl_ring_capture_slot_s1(ctrl_ring_capture_slot_s1),
      .ctrl_ring_play_read      (ctrl_ring_play_read),
      .ctrl_ring_play_slot      (ctrl_ring_play_slot),
      .ctrl_ring_out_sample     (ctrl_ring_out_sample),
      .ctrl_ring_out_slot       (ctrl_ring_out_slot),
      .spy_lnk_playback_s1      (spy_lnk_playback_s1),
      .spy_mon_event            (spy_mon_event)
  );

  dct_spy_ring #(
      .LANES(LANES)
  ) u_ring (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_ring_capture_s1     (ctrl_ring_capture_s1),
      .ctrl_ring_capture_slot_s1(ctrl_ring_capture_slot_s1),
      .lnk_spy_valid_s1         (lnk_spy_valid_s1),
      .lnk_spy_data_s1          (lnk_spy_data_s1),
      .ctrl_ring_play_read      (ctrl_ring_play_read),
      .ctrl_ring_play_slot      (ctrl_ring_play_slot),
      .regs_ring_play_lanes     (play_lanes_q),
      .spy_lnk_play_enable      (spy_lnk_play_enable),
      .spy_lnk_play_valid       (spy_lnk_play_valid),
      .spy_lnk_play_data        (spy_lnk_play_data),
      .ctrl_ring_out_sample     (ctrl_ring_out_sample),
      .ctrl_ring_out_slot       (ctrl_ring_out_slot),
      .out_data                 (out_data),
      .regs_ring_op             (ring_op_q),
      .ring_regs_read_done      (ring_regs_read_done),
      .ring_regs_read_data      (ring_read_data),
      .ring_regs_read_valid     (ring_read_valid)
  );

  // Only the events above trigger, the rest of these ports feed the monitor
  logic unused_events;

  assign unused_events = ^{lnk_mon_errors.valid, lnk_mon_errors.kinds,
                           lnk_mon_errors.lane_relocked, mem_mon_event.cal_corrected,
                           mem_mon_event.jet_corrected, mem_mon_event.scrub_ue,
                           mem_mon_event.wb_done, mem_mon_event.wb_dropped,
                           cfg_all_event.apb_done, cfg_all_event.apb_slverr,
                           ring_regs_read_done};

endmodule
