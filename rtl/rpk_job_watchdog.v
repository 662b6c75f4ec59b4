`include "rpk_defs.vh"

module rpk_job_watchdog (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    alarm,
    input  wire                    start,
    input  wire [   `RPK_OP_W-1:0] start_opcode,
    input  wire [`RPK_CLASS_W-1:0] start_class,
    input  wire                    start_ecc,
    input  wire                    val_done,
    input  wire                    exp_done,
    input  wire                    ecc_done,
    output wire                    fault_span,
    output wire                    fault_state
);

  localparam W = `RPK_SPAN_W;
  localparam PW = 2;

  localparam [PW-1:0] P_IDLE = 2'd0;
  localparam [PW-1:0] P_VAL = 2'd1;
  localparam [PW-1:0] P_SEQ = 2'd2;
  localparam [W-1:0] ONE = 1;

  reg  [PW-1:0] phase_reg;
  reg  [PW-1:0] phase_n_reg;
  reg           ecc_reg;
  reg  [ W-1:0] elapsed_reg;
  reg  [ W-1:0] target_reg;
  reg  [ W-1:0] seq_reg;
  reg           fault_span_reg;

  reg  [PW-1:0] phase_next;
  reg           early;
  reg           late;

  wire [ W-1:0] t_val;
  wire [ W-1:0] t_seq;
  wire          due;
  wire          own_done;
  wire          other_done;
  wire          ending;
  wire          misplaced;

  rpk_job_spans u_spans (
      .opcode    (start_opcode),
      .class_code(start_class),
      .t_val     (t_val),
      .t_seq     (t_seq)
  );

  assign due = elapsed_reg == target_reg;
  assign own_done = ecc_reg ? ecc_done : exp_done;
  assign other_done = ecc_reg ? exp_done : ecc_done;
  assign ending = (phase_reg == P_SEQ) && own_done && due;

  // done against the phase's due cycle
  always @(*) begin
    early = 1'b0;
    late  = 1'b0;
    case (phase_reg)
      P_VAL: begin
        early = (val_done && !due) || exp_done || ecc_done;
        late  = due && !val_done;
      end
      P_SEQ: begin
        early = (own_done && !due) || other_done || val_done;
        late  = due && !own_done;
      end
      default: begin
        early = val_done || exp_done || ecc_done;
      end
    endcase
  end

  // a start over a running job, or of a job the table does not hold
  assign misplaced = start && (((phase_reg != P_IDLE) && !ending) || (t_val == {W{1'b0}}));

  always @(*) begin
    phase_next = phase_reg;
    if (alarm) begin
      phase_next = P_IDLE;
    end else if (start) begin
      phase_next = P_VAL;
    end else if (phase_reg == P_VAL) begin
      if (val_done) begin
        phase_next = P_SEQ;
      end else if (due) begin
        phase_next = P_IDLE;
      end
    end else if (phase_reg == P_SEQ) begin
      if (own_done || due) begin
        phase_next = P_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg   <= P_IDLE;
      phase_n_reg <= ~P_IDLE;
    end else begin
      phase_reg   <= phase_next;
      phase_n_reg <= ~phase_next;
    end
  end

  // elapsed cycles of the present phase, 1 in the cycle after its start
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_reg     <= 1'b0;
      elapsed_reg <= {W{1'b0}};
      target_reg  <= {W{1'b0}};
      seq_reg     <= {W{1'b0}};
    end else if (start) begin
      ecc_reg     <= start_ecc;
      elapsed_reg <= ONE;
      target_reg  <= t_val;
      seq_reg     <= t_seq;
    end else if ((phase_reg == P_VAL) && val_done) begin
      elapsed_reg <= ONE;
      target_reg  <= seq_reg;
    end else if (phase_reg != P_IDLE) begin
      elapsed_reg <= elapsed_reg + ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_span_reg <= 1'b0;
    end else begin
      fault_span_reg <= !alarm && (early || late || misplaced);
    end
  end

  assign fault_span  = fault_span_reg;
  assign fault_state = phase_reg != ~phase_n_reg;

endmodule
