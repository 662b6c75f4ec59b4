`include "rpk_defs.vh"

module rpk_job_release (
    input  wire                   fault,
    input  wire                   aborted,
    input  wire                   read_err,
    input  wire [ `RPK_ERR_W-1:0] val_err,
    input  wire                   key_err,
    input  wire                   ent_stall,
    input  wire                   ent_fail,
    input  wire                   poison,
    input  wire [`RPK_GATE_W-1:0] seq_gate,
    input  wire [`RPK_GATE_W-1:0] seq_gate_n,
    input  wire [ `RPK_ERR_W-1:0] seq_err,
    output wire [ `RPK_ERR_W-1:0] code,
    output wire [`RPK_GATE_W-1:0] gate,
    output wire [`RPK_GATE_W-1:0] gate_n,
    output wire                   protocol
);

  localparam GW = `RPK_GATE_W;
  localparam [GW-1:0] OPEN = `RPK_GATE_OPEN;
  localparam [GW-1:0] SHUT = `RPK_GATE_SHUT;

  wire                  seq_open;
  wire                  seq_bad_input;
  wire                  seq_failed;
  wire [`RPK_ERR_W-1:0] seq_check;
  wire                  seq_shut;
  wire                  pass_t;
  wire                  fail_f;
  wire [        GW-1:0] own_gate;
  wire [        GW-1:0] own_gate_n;

  // sequencer code pair
  assign seq_open = (seq_gate == OPEN) && (seq_gate_n == ~OPEN);
  assign seq_shut = (seq_gate == SHUT) && (seq_gate_n == ~SHUT);
  assign protocol = !(seq_open || seq_shut);

  // The ecc sequencer's input checks rank with the validator's, a bad nonce after the entropy
  // codes, and its result checks with CHECK_FAILED. A code it should not send counts as a
  // failed check.
  assign seq_bad_input = (seq_err == `RPK_ERR_BAD_POINT) || (seq_err == `RPK_ERR_BAD_SCALAR);
  assign seq_failed = seq_err != `RPK_ERR_OK;
  assign seq_check = (seq_err == `RPK_ERR_BAD_SIGNATURE) ? `RPK_ERR_BAD_SIGNATURE : `RPK_ERR_CHECK;

  // error precedence
  assign code = (fault || protocol) ? `RPK_ERR_FAULT :
                aborted ? `RPK_ERR_ABORTED :
                read_err ? `RPK_ERR_READ_BUS :
                key_err ? `RPK_ERR_KEY_SLOT :
                (val_err != `RPK_ERR_OK) ? val_err :
                seq_bad_input ? seq_err :
                ent_stall ? `RPK_ERR_ENTROPY_STALL :
                ent_fail ? `RPK_ERR_ENTROPY_FAIL :
                (seq_err == `RPK_ERR_BAD_NONCE) ? `RPK_ERR_BAD_NONCE :
                seq_failed ? seq_check :
                (poison || !seq_open) ? `RPK_ERR_CHECK : `RPK_ERR_OK;

  // The open rail comes from the code and the shut rail from the causes, so the two are
  // separate logic. One upset in either leaves a pair that is not a code, which the dma
  // treats as closed.
  assign pass_t = code == `RPK_ERR_OK;
  assign fail_f = fault || aborted || read_err || (|val_err) || key_err || ent_stall ||
      ent_fail || poison || !seq_open || seq_failed;
  assign own_gate = pass_t ? OPEN : SHUT;
  assign own_gate_n = fail_f ? ~SHUT : ~OPEN;

  // The pair opens only where both codes open. Bits set in OPEN are anded and the others
  // ored, and the complement rail the other way round, which keeps every result a code
  // pair or a protocol error.
  assign gate = (own_gate & seq_gate & OPEN) | ((own_gate | seq_gate) & ~OPEN);
  assign gate_n = (own_gate_n & seq_gate_n & ~OPEN) | ((own_gate_n | seq_gate_n) & OPEN);

endmodule
