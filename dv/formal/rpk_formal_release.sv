`include "rpk_defs.vh"

module rpk_formal_release (
    input logic                   clk,
    input logic                   fault,
    input logic                   aborted,
    input logic                   read_err,
    input logic [ `RPK_ERR_W-1:0] val_err,
    input logic                   key_err,
    input logic                   ent_stall,
    input logic                   ent_fail,
    input logic                   poison,
    input logic [`RPK_GATE_W-1:0] seq_gate,
    input logic [`RPK_GATE_W-1:0] seq_gate_n,
    input logic [ `RPK_ERR_W-1:0] seq_err
);

  localparam logic [`RPK_GATE_W-1:0] OPEN = `RPK_GATE_OPEN;

  logic [ `RPK_ERR_W-1:0] code;
  logic [`RPK_GATE_W-1:0] gate;
  logic [`RPK_GATE_W-1:0] gate_n;
  logic                   gate_open;
  logic                   any_failure;

  // release decision
  rpk_job_release u_release (
      .fault     (fault),
      .aborted   (aborted),
      .read_err  (read_err),
      .val_err   (val_err),
      .key_err   (key_err),
      .ent_stall (ent_stall),
      .ent_fail  (ent_fail),
      .poison    (poison),
      .seq_gate  (seq_gate),
      .seq_gate_n(seq_gate_n),
      .seq_err   (seq_err),
      .code      (code),
      .gate      (gate),
      .gate_n    (gate_n)
  );

  assign gate_open = (gate == OPEN) && (gate_n == ~OPEN);
  assign any_failure = fault || aborted || read_err || (val_err != `RPK_ERR_OK) || key_err ||
      ent_stall || ent_fail || poison || (seq_err != `RPK_ERR_OK) ||
      !((seq_gate == OPEN) && (seq_gate_n == ~OPEN));

  always @(posedge clk) begin
    assert (!gate_open || ((code == `RPK_ERR_OK) && !any_failure));
  end

endmodule
