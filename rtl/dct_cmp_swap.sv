// Compare-exchange cell of the sorting networks, the larger key goes high
module dct_cmp_swap #(
    parameter int ENTRY_W = 32,
    parameter int KEY_W   = 16
) (
    input  logic [ENTRY_W-1:0] net_cmp_first,
    input  logic [ENTRY_W-1:0] net_cmp_second,
    output logic [ENTRY_W-1:0] cmp_net_high,
    output logic [ENTRY_W-1:0] cmp_net_low
);

  // Equal keys keep their order
  logic second_greater;
  assign second_greater = net_cmp_second[ENTRY_W-1-:KEY_W] > net_cmp_first[ENTRY_W-1-:KEY_W];

  assign cmp_net_high   = second_greater ? net_cmp_second : net_cmp_first;
  assign cmp_net_low    = second_greater ? net_cmp_first : net_cmp_second;

endmodule
