// Port and write-back rules of one table memory slice
module dct_mem_slice_chk
  import dct_pkg::*;
  import dct_mem_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    mem_slice_maint_start_s0,
    input dct_tbl_rd_t             mem_slice_rd_s0,
    input logic        [BANKS-1:0] maint_slice_en_s0,
    input logic        [BANKS-1:0] datapath_hit_s0,
    input logic        [BANKS-1:0] phase8_hit_s0,
    input logic        [BANKS-1:0] ram_en,
    input logic        [BANKS-1:0] ram_we,
    input logic                    maint_slice_apb_valid,
    input logic                    slice_maint_apb_taken_s0
);

  // Phase 8 history seen at the SRAM pins
  logic previous_write_back;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_write_back <= 1'b0;
    end else if (mem_slice_maint_start_s0) begin
      previous_write_back <= |ram_we;
    end
  end

  // The scrubber always has a read waiting, so a write-back never takes two
  // phase 8 slots in a row.
  write_back_not_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_slice_maint_start_s0 && previous_write_back |-> !(|ram_we));

  no_datapath_read_in_phase8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_slice_maint_start_s0 |-> !mem_slice_rd_s0.en);

  no_shadow_access_in_phase8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_slice_maint_start_s0 |-> maint_slice_en_s0 == '0);

  phase8_uses_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) mem_slice_maint_start_s0 |-> $onehot(
      ram_en
  ));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    port_not_double_booked :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {datapath_hit_s0[bank], maint_slice_en_s0[bank], phase8_hit_s0[bank]}
    ));
  end

  apb_taken_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_maint_apb_taken_s0 |-> maint_slice_apb_valid && mem_slice_maint_start_s0);

endmodule

bind dct_mem_slice dct_mem_slice_chk u_dct_mem_slice_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .mem_slice_maint_start_s0(mem_slice_maint_start_s0),
    .mem_slice_rd_s0         (mem_slice_rd_s0),
    .maint_slice_en_s0       (maint_slice_en_s0),
    .datapath_hit_s0         (datapath_hit_s0),
    .phase8_hit_s0           (phase8_hit_s0),
    .ram_en                  (ram_en),
    .ram_we                  (ram_we),
    .maint_slice_apb_valid   (maint_slice_apb_valid),
    .slice_maint_apb_taken_s0(slice_maint_apb_taken_s0)
);
