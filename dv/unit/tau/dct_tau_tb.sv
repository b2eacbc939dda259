// dct_tau against a full-grid reference of the tau rules. The reference
// evaluates every core tower over its whole footprint and window, not the row
// store and column sums of the design. dct_egm runs beside it on the same rows,
// and the tau strobe must come in the cycle of the e/gamma strobe.
module dct_tau_tb;
  timeunit 1ns; timeprecision 100ps;
  import dct_pkg::*;

  parameter int CORE = 16;
  localparam int GRID = CORE + 2 * HALO;
  localparam int TPC = GRID * GRID / 8;
  localparam int RG = GRID / 8;
  localparam int SLOTS = CORE * CORE / 4;
  localparam int MAX_XINGS = 2600;
  localparam int RANDOM_XINGS = 2000;
  localparam int T_MAX = 2046;

  // Row group k of a crossing is calibrated at P0 + 6 + k and the candidates
  // are complete at P0 + 20 (P0 + 22 at CORE 8)
  localparam int STROBE_AFTER_GROUP0 = (CORE == 16) ? 14 : 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  dct_tower_t [TPC-1:0] row;
  logic row_valid;
  logic [ROW_GROUP_W-1:0] row_index;
  dct_xing_t xing;
  dct_params_t [1:0] params;
  dct_tau_cand_t [SLOTS-1:0] cands;
  logic cands_valid;
  dct_xing_t cands_xing;
  dct_eg_cand_t [SLOTS-1:0] eg_cands;
  logic eg_valid;
  dct_xing_t eg_xing;

  dct_tau #(
      .CORE(CORE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row(row),
      .cal_all_row_valid(row_valid),
      .cal_all_row_index(row_index),
      .cal_all_xing(xing),
      .cfg_all_params(params),
      .tau_srt_cands(cands),
      .tau_srt_valid(cands_valid),
      .tau_srt_xing(cands_xing)
  );

  dct_egm #(
      .CORE(CORE)
  ) egm (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row(row),
      .cal_all_row_valid(row_valid),
      .cal_all_row_index(row_index),
      .cal_all_xing(xing),
      .cfg_all_params(params),
      .egm_srt_cands(eg_cands),
      .egm_srt_valid(eg_valid),
      .egm_srt_xing(eg_xing)
  );

  always #1 clk = ~clk;

  // Crossings
  int unsigned xings;
  int unsigned total[MAX_XINGS][GRID][GRID];
  bit spike[MAX_XINGS][GRID][GRID];
  dct_xing_t sent[MAX_XINGS];
  bit present[MAX_XINGS];
  bit checked[MAX_XINGS];
  dct_tau_cand_t expected[MAX_XINGS][SLOTS];
  longint group0_cycle[MAX_XINGS];
  int strobes[MAX_XINGS];
  int reset_xing;
  int example[2];

  longint cycle = 0;
  int errors = 0;
  int compared = 0;
  int seen = 0;
  int want = 0;
  int iso_seen = 0;
  int side_north = 0;
  int saturated_seen = 0;

  function automatic int t(int x, int e, int p);
    return int'(total[x][p][e]);
  endfunction

  // Reference of one crossing, straight from the rules
  task automatic reference(int x);
    dct_params_t par;
    par = params[sent[x].bank];
    for (int slot = 0; slot < SLOTS; slot++) expected[x][slot] = '0;
    for (int p = HALO; p < HALO + CORE; p++) begin
      for (int e = HALO; e < HALO + CORE; e++) begin
        int seed, c3, n, s, c, w, i, slot;
        bit ok, side, iso;
        seed = t(x, e, p);
        ok   = seed > 0 && seed >= int'(par.tau_seed_thr) && !spike[x][p][e];
        for (int dp = -TAU_PHI_REACH; dp <= TAU_PHI_REACH; dp++) begin
          for (int de = -TAU_ETA_REACH; de <= TAU_ETA_REACH; de++) begin
            if (dp > 0 || (dp == 0 && de > 0)) ok &= seed > t(x, e + de, p + dp);
            else if (dp != 0 || de != 0) ok &= seed >= t(x, e + de, p + dp);
          end
        end
        if (!ok) continue;
        c3 = 0;
        n  = 0;
        s  = 0;
        w  = 0;
        for (int de = -1; de <= 1; de++) begin
          for (int dp = -1; dp <= 1; dp++) c3 += t(x, e + de, p + dp);
          n += t(x, e + de, p + 2);
          s += t(x, e + de, p - 2);
        end
        for (int dp = -3; dp <= 3; dp++) for (int de = -3; de <= 3; de++) w += t(x, e + de, p + dp);
        side = n >= s;
        c = c3 + (side ? n : s);
        i = w - c;
        iso = i <= int'(par.tau_iso_floor) || i * 128 <= c * int'(par.tau_iso_ratio);
        slot = ((p - HALO) / 2) * (CORE / 2) + (e - HALO) / 2;
        if (expected[x][slot].valid)
          $fatal(1, "reference: two seeds in slot %0d of crossing %0d", slot, x);
        expected[x][slot] = '{
            valid: 1'b1,
            side: side,
            iso: iso,
            phi: CORE_PHI_W'(p - HALO),
            eta: CORE_ETA_W'(e - HALO),
            et: TAU_ET_W'((c > 16383) ? 16383 : c)
        };
      end
    end
  endtask

  // Crossing building
  function automatic int new_crossing(bit bank);
    int x;
    x = int'(xings);
    xings++;
    for (int p = 0; p < GRID; p++) begin
      for (int e = 0; e < GRID; e++) begin
        total[x][p][e] = 0;
        spike[x][p][e] = 1'b0;
      end
    end
    sent[x] = '0;
    sent[x].valid = 1'b1;
    sent[x].bcn = BCN_W'(x);
    sent[x].bank = bank;
    sent[x].orbit = ORBIT_W'($urandom);
    sent[x].mem_ue = 1'($urandom_range(0, 1));
    sent[x].lane_bad = LANES_MAX'({$urandom, $urandom});
    present[x] = 1'b1;
    checked[x] = 1'b1;
    return x;
  endfunction

  // Core tower (e, p), offsets from the grid origin
  task automatic put(int x, int e, int p, int value);
    total[x][p+HALO][e+HALO] = value;
  endtask

  function automatic int random_value(int kind);
    case (kind)
      0: return $urandom_range(0, 3);
      1: return $urandom_range(0, 12);
      2: return ($urandom_range(0, 7) == 0) ? $urandom_range(0, T_MAX) : $urandom_range(0, 2);
      default: return ($urandom_range(0, 30) == 0) ? $urandom_range(500, T_MAX) : 0;
    endcase
  endfunction

  task automatic fill_random(int x, int kind, int first_row, int last_row);
    for (int p = first_row; p <= last_row; p++) begin
      for (int e = 0; e < GRID; e++) begin
        total[x][p][e] = random_value(kind);
        spike[x][p][e] = ($urandom_range(0, 15) == 0);
      end
    end
  endtask

  // Directed crossings
  task automatic directed();
    int x, e0, p0;

    // Worked example of the interface specification (Taus), and its variant with 40 at (5, 6)
    for (int variant = 0; variant < 2; variant++) begin
      p0 = (CORE == 16) ? 8 : 4;
      x  = new_crossing(1'b0);
      put(x, 5, p0, 60);
      put(x, 4, p0, 10);
      put(x, 6, p0, 12);
      put(x, 5, p0 + 1, 20);
      put(x, 5, p0 - 1, 8);
      put(x, 4, p0 + 2, 3);
      put(x, 5, p0 + 2, 15);
      put(x, 5, p0 - 2, variant ? 40 : 6);
      put(x, 8, p0, 5);
      put(x, 5, p0 + 3, 4);
      example[variant] = x;
    end

    // Two peaks two rows apart in phi, with and without a middle tower
    for (int middle = 0; middle < 2; middle++) begin
      x = new_crossing(1'b0);
      put(x, 5, 4, 60);
      put(x, 5, 2, 40);
      if (middle) put(x, 5, 3, 20);
    end

    // Equal pairs at every offset of the footprint, in the core middle and on its corners
    for (int dp = -TAU_PHI_REACH; dp <= TAU_PHI_REACH; dp++) begin
      for (int de = -TAU_ETA_REACH; de <= TAU_ETA_REACH; de++) begin
        if (dp == 0 && de == 0) continue;
        for (int place = 0; place < 2; place++) begin
          e0 = place ? 0 : CORE / 2;
          p0 = place ? CORE - 3 : CORE / 2 - 1;
          x  = new_crossing(1'($urandom_range(0, 1)));
          put(x, e0, p0, 50);
          put(x, e0 + de, p0 + dp, 50);
        end
      end
    end

    // N and S strips equal and nonzero
    x = new_crossing(1'b1);
    put(x, 3, 3, 90);
    put(x, 2, 5, 7);
    put(x, 4, 5, 5);
    put(x, 3, 1, 12);

    // Isolation at the floor and at the ratio, equal and one past, for both banks
    for (int past = 0; past < 2; past++) begin
      // Bank 0: C = 20, floor 8
      x = new_crossing(1'b0);
      put(x, 3, 3, 20);
      put(x, 6, 3, 8 + past);
      // Bank 0: C = 128 and I * 128 = C * 32
      x = new_crossing(1'b0);
      put(x, 3, 3, 100);
      put(x, 3, 5, 28);
      put(x, 0, 3, 32 + past);
      // Bank 1: C = 25, floor 30
      x = new_crossing(1'b1);
      put(x, 3, 3, 25);
      put(x, 6, 3, 30 + past);
      // Bank 1: C = 512 and I * 128 = C * 8
      x = new_crossing(1'b1);
      put(x, 3, 3, 500);
      put(x, 3, 1, 12);
      put(x, 6, 3, 32 + past);
    end

    // Saturated cluster, and saturated towers everywhere
    x = new_crossing(1'b0);
    for (int dp = -2; dp <= 2; dp++) begin
      for (int de = -1; de <= 1; de++) begin
        put(x, 4 + de, 4 + dp, (dp > 0 || (dp == 0 && de > 0)) ? T_MAX - 1 : T_MAX);
      end
    end
    x = new_crossing(1'b1);
    for (int p = 0; p < GRID; p++) for (int e = 0; e < GRID; e++) total[x][p][e] = T_MAX;

    // C of 16383 and 16384, the last value kept and the first saturated
    for (int above = 0; above < 2; above++) begin
      x = new_crossing(1'b0);
      for (int dp = -1; dp <= 1; dp++)
      for (int de = -1; de <= 1; de++) put(x, 4 + de, 4 + dp, 1700);
      put(x, 4, 4, 2000);
      put(x, 4, 6, 783 + above);
    end

    // Seeds on every core edge and corner, with the window reaching the grid edge
    for (int corner = 0; corner < 4; corner++) begin
      x = new_crossing(1'(corner));
      fill_random(x, 1, 0, GRID - 1);
      for (int k = 0; k < CORE; k += 3) begin
        put(x, k, (corner % 2) ? CORE - 1 : 0, 400 + k);
        put(x, (corner / 2) ? CORE - 1 : 0, k, 300 + k);
      end
    end

    // Towers only in core rows CORE-4 to CORE-1 and then only in rows 1 to 5, back to back
    for (int pair = 0; pair < 6; pair++) begin
      x = new_crossing(1'(pair));
      fill_random(x, 2, HALO + CORE - 4, HALO + CORE - 1);
      x = new_crossing(1'(pair + 1));
      fill_random(x, 2, HALO + 1, HALO + 5);
    end

    // A spike flag on the only peak
    x = new_crossing(1'b0);
    put(x, 2, 2, 300);
    spike[x][2+HALO][2+HALO] = 1'b1;
  endtask

  task automatic random_crossings();
    int x;
    for (int k = 0; k < RANDOM_XINGS; k++) begin
      x = new_crossing(1'($urandom_range(0, 1)));
      fill_random(x, $urandom_range(0, 3), 0, GRID - 1);
      // Calibrated rows still come while the crossing is not processed, and
      // nothing at all comes while the link is unlocked
      if ($urandom_range(0, 24) == 0) begin
        sent[x].valid = 1'b0;
        checked[x] = 1'b0;
      end else if ($urandom_range(0, 49) == 0) begin
        present[x] = 1'b0;
        checked[x] = 1'b0;
      end
    end
  endtask

  // Stimulus
  initial begin
    params[0] = PARAMS_RESET;
    params[1] = PARAMS_RESET;
    params[1].tau_seed_thr = TOWER_ET_W'(20);
    params[1].tau_iso_floor = TAU_FLOOR_W'(30);
    params[1].tau_iso_ratio = RATIO_W'('h08);
    params[1].eg_seed_thr = LAYER_ET_W'(20);
    xings = 0;
    directed();
    random_crossings();
    for (int x = 0; x < int'(xings); x++) reference(x);

    // The reference gives the record 0xE14080 of the worked example in slot 34
    if (CORE == 16 && expected[example[0]][34] != 25'h1_E14080)
      $fatal(1, "reference: worked example gives %h", expected[example[0]][34]);
    if (CORE == 16 && (expected[example[1]][34].et != 150 || expected[example[1]][34].side ||
                       !expected[example[1]][34].iso))
      $fatal(1, "reference: worked example variant gives %h", expected[example[1]][34]);
    reset_xing = int'(xings) - RANDOM_XINGS / 2;

    row_valid = 1'b0;
    row_index = '0;
    xing = '0;
    row = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int x = 0; x < int'(xings); x++) begin
      for (int group = 0; group < PHASES; group++) begin
        #0.1;
        // Reset in the middle of a crossing: it and the one before lose their steps
        if (x == reset_xing && group == 3) begin
          rst_n = 1'b0;
          checked[x] = 1'b0;
          checked[x-1] = 1'b0;
        end
        if (x == reset_xing && group == 5) rst_n = 1'b1;
        row_valid = present[x] && rst_n && group < ROW_GROUPS;
        row_index = ROW_GROUP_W'(group % ROW_GROUPS);
        xing = present[x] ? sent[x] : '0;
        if (group == 0) group0_cycle[x] = cycle;
        for (int i = 0; i < TPC; i++) begin
          int p, e;
          p = RG * (group % ROW_GROUPS) + i / GRID;
          e = i % GRID;
          row[i] = '0;
          if (group < ROW_GROUPS) begin
            row[i].total = TOWER_ET_W'(total[x][p][e]);
            row[i].ecal = LAYER_ET_W'((total[x][p][e] > 1023) ? 1023 : total[x][p][e]);
            row[i].hcal = LAYER_ET_W'(total[x][p][e] - int'(row[i].ecal));
            row[i].flags[FLAG_SPIKE] = spike[x][p][e];
            row[i].flags[FLAG_FG] = 1'($urandom_range(0, 1));
          end
        end
        @(posedge clk);
      end
    end
    repeat (40) @(posedge clk);

    for (int x = 0; x < int'(xings); x++) begin
      if (checked[x]) begin
        for (int s = 0; s < SLOTS; s++) want += int'(expected[x][s].valid);
        if (strobes[x] != 1) begin
          if (errors < 8) $display("crossing %0d: %0d strobes", x, strobes[x]);
          errors++;
        end
      end else if (strobes[x] > 1 || ((!present[x] || !sent[x].valid) && strobes[x] != 0)) begin
        if (errors < 8) $display("crossing %0d (not processed): %0d strobes", x, strobes[x]);
        errors++;
      end
    end
    $display(
        "tau CORE %0d: %0d crossings compared, %0d candidates seen, %0d expected, %0d isolated, %0d with N, %0d saturated, %0d errors",
        CORE, compared, seen, want, iso_seen, side_north, saturated_seen, errors);
    if (errors != 0 || compared == 0 || seen != want) $fatal(1, "tau: FAILED");
    $display("tau: PASSED");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Results, strobe timing and hold
  dct_tau_cand_t [SLOTS-1:0] held;
  bit holding = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      holding <= 1'b0;
    end else begin
      if (cands_valid !== eg_valid || (cands_valid && cands_xing !== eg_xing)) begin
        if (errors < 8)
          $display("cycle %0d: tau strobe %b, e/gamma strobe %b", cycle, cands_valid, eg_valid);
        errors++;
      end
      if (holding && !cands_valid && cands !== held) begin
        if (errors < 8) $display("cycle %0d: candidates changed between strobes", cycle);
        errors++;
      end
      if (cands_valid) begin
        int x;
        x = int'(cands_xing.bcn);
        held <= cands;
        holding <= 1'b1;
        strobes[x]++;
        if (checked[x]) begin
          if (cycle - group0_cycle[x] != STROBE_AFTER_GROUP0) begin
            if (errors < 8)
              $display(
                  "crossing %0d: strobe %0d cycles after row group 0", x, cycle - group0_cycle[x]
              );
            errors++;
          end
          if (cands_xing !== sent[x]) begin
            if (errors < 8) $display("crossing %0d: sideband %h, sent %h", x, cands_xing, sent[x]);
            errors++;
          end
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (cands[slot].valid) begin
              seen++;
              iso_seen += int'(cands[slot].iso);
              side_north += int'(cands[slot].side);
              saturated_seen += int'(cands[slot].et == TAU_ET_W'(16383));
            end
            if (cands[slot].valid !== expected[x][slot].valid ||
                (expected[x][slot].valid && cands[slot] !== expected[x][slot])) begin
              if (errors < 8)
                $display(
                    "crossing %0d slot %0d: expected %h seen %h",
                    x,
                    slot,
                    expected[x][slot],
                    cands[slot]
                );
              errors++;
            end
          end
          compared++;
        end
      end
    end
  end
endmodule
