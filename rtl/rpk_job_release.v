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
    input  wire [`RPK_GATE_W-1:0] exp_gate,
    input  wire [`RPK_GATE_W-1:0] exp_gate_n,
    output wire [ `RPK_ERR_W-1:0] code,
    output wire [`RPK_GATE_W-1:0] gate,
    output wire [`RPK_GATE_W-1:0] gate_n
);

  localparam GW = `RPK_GATE_W;
  localparam [GW-1:0] OPEN = `RPK_GATE_OPEN;
  localparam [GW-1:0] SHUT = `RPK_GATE_SHUT;

  wire          exp_open;
  wire          exp_shut;
  wire          protocol;
  wire          pass_t;
  wire          fail_f;
  wire [GW-1:0] own_gate;
  wire [GW-1:0] own_gate_n;

  // sequencer code pair
  assign exp_open = (exp_gate == OPEN) && (exp_gate_n == ~OPEN);
  assign exp_shut = (exp_gate == SHUT) && (exp_gate_n == ~SHUT);
  assign protocol = !(exp_open || exp_shut);

  // error precedence
  assign code = (fault || protocol) ? `RPK_ERR_FAULT :
                aborted ? `RPK_ERR_ABORTED :
                read_err ? `RPK_ERR_READ_BUS :
                key_err ? `RPK_ERR_KEY_SLOT :
                (val_err != `RPK_ERR_OK) ? val_err :
                ent_stall ? `RPK_ERR_ENTROPY_STALL :
                ent_fail ? `RPK_ERR_ENTROPY_FAIL :
                (poison || !exp_open) ? `RPK_ERR_CHECK : `RPK_ERR_OK;

  // The open rail comes from the code and the shut rail from the causes, so the two are
  // separate logic. One upset in either leaves a pair that is not a code, which the dma
  // treats as closed.
  assign pass_t = code == `RPK_ERR_OK;
  assign fail_f = fault || aborted || read_err || (|val_err) || key_err || ent_stall ||
      ent_fail || poison || !exp_open;
  assign own_gate = pass_t ? OPEN : SHUT;
  assign own_gate_n = fail_f ? ~SHUT : ~OPEN;

  // The pair opens only where both codes open. Bits set in OPEN are anded and the others
  // ored, and the complement rail the other way round, which keeps every result a code
  // pair or a protocol error.
  assign gate = (own_gate & exp_gate & OPEN) | ((own_gate | exp_gate) & ~OPEN);
  assign gate_n = (own_gate_n & exp_gate_n & ~OPEN) | ((own_gate_n | exp_gate_n) & OPEN);

endmodule
