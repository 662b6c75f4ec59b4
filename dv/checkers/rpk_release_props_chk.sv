`include "rpk_defs.vh"

module rpk_release_props_chk (
    input logic                   clk,
    input logic                   rst_n,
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
    input logic [ `RPK_ERR_W-1:0] seq_err,
    input logic [ `RPK_ERR_W-1:0] code,
    input logic [`RPK_GATE_W-1:0] gate,
    input logic [`RPK_GATE_W-1:0] gate_n
);

  localparam logic [`RPK_GATE_W-1:0] OPEN = `RPK_GATE_OPEN;

  logic gate_open;
  logic seq_open;
  logic any_failure;

  assign gate_open = (gate == OPEN) && (gate_n == ~OPEN);
  assign seq_open = (seq_gate == OPEN) && (seq_gate_n == ~OPEN);
  assign any_failure = fault || aborted || read_err || (val_err != `RPK_ERR_OK) || key_err ||
      ent_stall || ent_fail || poison || (seq_err != `RPK_ERR_OK) || !seq_open;

  a_gate_opens_on_pass :
  assert property (@(posedge clk) disable iff (!rst_n) gate_open |-> (code == `RPK_ERR_OK) && !any_failure)
  else $error("release gate open without a passed check");

endmodule

bind rpk_job_table rpk_release_props_chk u_release_props_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fault     (u_release.fault),
    .aborted   (u_release.aborted),
    .read_err  (u_release.read_err),
    .val_err   (u_release.val_err),
    .key_err   (u_release.key_err),
    .ent_stall (u_release.ent_stall),
    .ent_fail  (u_release.ent_fail),
    .poison    (u_release.poison),
    .seq_gate  (u_release.seq_gate),
    .seq_gate_n(u_release.seq_gate_n),
    .seq_err   (u_release.seq_err),
    .code      (u_release.code),
    .gate      (u_release.gate),
    .gate_n    (u_release.gate_n)
);
