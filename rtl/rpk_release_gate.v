`include "rpk_defs.vh"

module rpk_release_gate (
    input  wire [`RPK_GATE_W-1:0] gate,
    input  wire [`RPK_GATE_W-1:0] gate_n,
    input  wire                   kind,
    input  wire                   kind_n,
    input  wire                   keep,
    input  wire                   keep_n,
    input  wire                   kill,
    input  wire                   kill_n,
    input  wire                   zero,
    input  wire [`RPK_AXI_DW-1:0] data_in,
    input  wire [`RPK_AXI_SW-1:0] strb_in,
    output wire [`RPK_AXI_DW-1:0] data_out,
    output wire [`RPK_AXI_SW-1:0] strb_out,
    output wire                   illegal
);

  wire open_code;
  wire shut_code;
  wire record;
  wire field;
  wire pass;
  wire hold;
  wire stop;

  assign open_code = (gate == `RPK_GATE_OPEN) && (gate_n == `RPK_GATE_SHUT);
  assign shut_code = (gate == `RPK_GATE_SHUT) && (gate_n == `RPK_GATE_OPEN);

  // a kind pair that is not complementary is a field behind a closed gate
  assign record = kind && !kind_n;
  assign field = !kind && kind_n;
  assign illegal = !(record || field) || (field && !open_code && !shut_code) || (keep == keep_n) ||
      (kill == kill_n);

  // either rail that asks to keep memory or to stop the beat wins
  assign hold = keep || !keep_n;
  assign stop = kill || !kill_n;

  // completion records carry no secret, so they pass whatever the gate holds
  assign pass = record || (field && open_code);

  assign data_out = (pass && !stop && !zero) ? data_in : {`RPK_AXI_DW{1'b0}};
  assign strb_out = (stop || (!pass && hold)) ? {`RPK_AXI_SW{1'b0}} : strb_in;

endmodule
