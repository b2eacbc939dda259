// dct_egm against a full-grid reference of the e/gamma rules. The reference
// evaluates every core tower with the whole window, not the row store and
// column sums of the design.
module dct_egm_tb;
  timeunit 1ns;
  timeprecision 100ps;
  import dct_pkg::*;

  localparam int CORE = 16;
  localparam int GRID = CORE + 2 * HALO;
  localparam int TPC = GRID * GRID / 8;
  localparam int RG = GRID / 8;
  localparam int EG_SLOTS = CORE * CORE / 4;
  localparam int CROSSINGS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  dct_tower_t [TPC-1:0] row;
  logic row_valid;
  logic [2:0] row_index;
  dct_xing_t xing;
  dct_params_t [1:0] params;
  dct_eg_cand_t [EG_SLOTS-1:0] cands;
  logic cands_valid;
  dct_xing_t cands_xing;

  dct_egm #(.CORE(CORE)) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row(row),
      .cal_all_row_valid(row_valid),
      .cal_all_row_index(row_index),
      .cal_all_xing(xing),
      .cfg_all_params(params),
      .egm_srt_cands(cands),
      .egm_srt_valid(cands_valid),
      .egm_srt_xing(cands_xing)
  );

  always #1 clk = ~clk;

  dct_tower_t grid[CROSSINGS][GRID][GRID];
  dct_eg_cand_t expected[CROSSINGS][EG_SLOTS];
  int errors = 0;
  int compared = 0;
  int found = 0;

  function automatic int ecal(int x, int e, int p);
    return int'(grid[x][p][e].ecal);
  endfunction

  task automatic reference(int x, dct_params_t par);
    for (int slot = 0; slot < EG_SLOTS; slot++) expected[x][slot] = '0;
    for (int p = HALO; p < GRID - HALO; p++) begin
      for (int e = HALO; e < GRID - HALO; e++) begin
        int seed;
        bit ok;
        int e3, h3, t5, t3;
        seed = ecal(x, e, p);
        ok = (seed > 0) && (seed >= int'(par.eg_seed_thr)) && !grid[x][p][e].flags[FLAG_SPIKE];
        e3 = 0;
        h3 = 0;
        t5 = 0;
        t3 = 0;
        for (int dp = -2; dp <= 2; dp++) begin
          for (int de = -2; de <= 2; de++) begin
            int t;
            t = int'(grid[x][p+dp][e+de].ecal) + int'(grid[x][p+dp][e+de].hcal);
            t5 += t;
            if (dp >= -1 && dp <= 1 && de >= -1 && de <= 1) begin
              t3 += t;
              e3 += int'(grid[x][p+dp][e+de].ecal);
              h3 += int'(grid[x][p+dp][e+de].hcal);
              if (!(dp == 0 && de == 0)) begin
                if (dp > 0 || (dp == 0 && de > 0)) ok &= seed > ecal(x, e + de, p + dp);
                else ok &= seed >= ecal(x, e + de, p + dp);
              end
            end
          end
        end
        if (ok && (h3 * 128 <= e3 * int'(par.eg_he_ratio))) begin
          int cp, ce, slot;
          cp = p - HALO;
          ce = e - HALO;
          slot = (cp / 2) * (CORE / 2) + ce / 2;
          expected[x][slot].valid = 1'b1;
          expected[x][slot].et = EG_ET_W'(e3);
          expected[x][slot].eta = 4'(ce);
          expected[x][slot].phi = 4'(cp);
          expected[x][slot].fg = grid[x][p][e].flags[FLAG_FG];
          expected[x][slot].iso = ((t5 - t3) * 128 <= e3 * int'(par.eg_iso_ratio));
        end
      end
    end
  endtask

  initial begin
    int out_index = 0;
    params[0] = PARAMS_RESET;
    params[1] = PARAMS_RESET;
    params[1].eg_seed_thr = 10'd20;
    params[1].eg_he_ratio = 8'h40;
    params[1].eg_iso_ratio = 8'h08;
    for (int x = 0; x < CROSSINGS; x++) begin
      for (int p = 0; p < GRID; p++) begin
        for (int e = 0; e < GRID; e++) begin
          dct_tower_t t;
          int kind;
          t = '0;
          kind = $urandom_range(0, 9);
          if (x % 7 == 3) begin
            t.ecal = 10'(8);
            t.hcal = 10'($urandom_range(0, 1));
          end else if (kind < 6) begin
            t.ecal = 10'($urandom_range(0, 3));
            t.hcal = 10'($urandom_range(0, 2));
          end else begin
            t.ecal = 10'($urandom_range(0, 1023));
            t.hcal = 10'($urandom_range(0, 60));
          end
          t.flags = 2'($urandom_range(0, 3));
          t.total = 11'(t.ecal) + 11'(t.hcal);
          grid[x][p][e] = t;
        end
      end
      reference(x, params[x % 2]);
    end
    row_valid = 1'b0;
    row_index = '0;
    xing = '0;
    row = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int x = 0; x < CROSSINGS; x++) begin
      for (int group = 0; group < 9; group++) begin
        #0.1;
        row_valid = group < 8;
        row_index = 3'(group % 8);
        xing = '0;
        xing.valid = 1'b1;
        xing.bcn = 12'(x);
        xing.bank = 1'(x % 2);
        for (int i = 0; i < TPC; i++) row[i] = (group < 8) ? grid[x][RG*group+i/GRID][i%GRID] : '0;
        @(posedge clk);
      end
    end
    repeat (40) @(posedge clk);
    begin
      int want = 0;
      for (int x = 0; x < CROSSINGS; x++) for (int s = 0; s < EG_SLOTS; s++) want += int'(expected[x][s].valid);
      $display("egm: %0d crossings compared, %0d candidates seen, %0d expected, %0d errors", compared, found, want, errors);
    end
    if (errors != 0 || compared != CROSSINGS) $fatal(1, "egm: FAILED");
    $display("egm: PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (cands_valid) begin
      int x;
      x = int'(cands_xing.bcn);
      for (int slot = 0; slot < EG_SLOTS; slot++) begin
        if (cands[slot].valid) found++;
        if (cands[slot].valid != expected[x][slot].valid ||
            (expected[x][slot].valid && cands[slot] != expected[x][slot])) begin
          if (errors < 4) begin
            $display("crossing %0d slot %0d: expected %h seen %h", x, slot, expected[x][slot], cands[slot]);
            for (int dp = 1; dp >= -1; dp--) begin
              $write("  ecal row %0d:", int'(cands[slot].phi) + HALO + dp);
              for (int de = -1; de <= 1; de++) begin
                $write(" %4d", grid[x][int'(cands[slot].phi)+HALO+dp][int'(cands[slot].eta)+HALO+de].ecal);
              end
              $write("\n");
            end
          end
          errors++;
        end
      end
      compared++;
    end
  end
endmodule
