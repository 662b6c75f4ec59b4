`include "rpk_defs.vh"

module rpk_job_fill (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     engine_abort,
    input  wire                     head,
    input  wire [              1:0] restart,
    input  wire [              1:0] open,
    input  wire [              1:0] valid,
    input  wire [2*`RPK_STEP_W-1:0] count,
    input  wire [2*`RPK_RING_W-1:0] ring,
    input  wire [              1:0] bank,
    output wire                     rdc_valid,
    input  wire                     rdc_ready,
    output wire [  `RPK_RING_W-1:0] rdc_ring,
    output wire                     rdc_bank,
    output wire [  `RPK_SLOT_W-1:0] rdc_tag,
    input  wire                     rdr_valid,
    input  wire [              1:0] rdr_err,
    input  wire [  `RPK_SLOT_W-1:0] rdr_tag,
    output wire                     slot,
    output wire [  `RPK_STEP_W-1:0] step,
    output wire                     take,
    output wire [              1:0] issued,
    output wire [              1:0] done,
    output wire [              1:0] held,
    output wire [              1:0] quiet,
    output wire [              1:0] read_err,
    output wire                     fault_counter,
    output wire                     fault_state
);

  localparam SLOTS = 2;
  localparam STEP_W = `RPK_STEP_W;
  localparam [STEP_W-1:0] STEP_ONE = 1;

  reg     [STEP_W-1:0] cmd_reg           [0:SLOTS-1];
  reg     [STEP_W-1:0] rsp_reg           [0:SLOTS-1];
  reg     [STEP_W-1:0] cmd_n_reg         [0:SLOTS-1];
  reg     [STEP_W-1:0] rsp_n_reg         [0:SLOTS-1];
  reg     [STEP_W-1:0] cmd_t_reg         [0:SLOTS-1];
  reg     [STEP_W-1:0] rsp_t_reg         [0:SLOTS-1];
  wire    [STEP_W-1:0] cmd_count         [0:SLOTS-1];
  wire    [STEP_W-1:0] rsp_count         [0:SLOTS-1];
  reg                  fault_counter_reg;
  reg                  err_reg           [0:SLOTS-1];
  reg                  hold_reg;
  reg                  hold_slot_reg;
  reg                  err_n_reg         [0:SLOTS-1];
  reg                  hold_n_reg;
  reg                  hold_slot_n_reg;
  reg                  fault_state_reg;

  wire    [ SLOTS-1:0] can;
  wire                 pick;
  wire                 go;
  wire                 rsp;
  wire    [ SLOTS-1:0] count_bad;
  wire                 mark_bad;
  wire                 hold;

  integer              s;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      assign can[g] = open[g] && !engine_abort && !issued[g];
      assign issued[g] = cmd_count[g] == count[g*STEP_W+:STEP_W];
      assign done[g] = rsp_count[g] == count[g*STEP_W+:STEP_W];
      assign read_err[g] = err_reg[g];
      assign held[g] = hold && (hold_slot_reg == g);
      assign quiet[g] = rsp_count[g] == cmd_count[g];
      // each count is held true, complemented and true again, and read through a vote
      assign cmd_count[g] = (cmd_reg[g] & ~cmd_n_reg[g]) | (cmd_reg[g] & cmd_t_reg[g]) |
          (~cmd_n_reg[g] & cmd_t_reg[g]);
      assign rsp_count[g] = (rsp_reg[g] & ~rsp_n_reg[g]) | (rsp_reg[g] & rsp_t_reg[g]) |
          (~rsp_n_reg[g] & rsp_t_reg[g]);
      assign count_bad[g] = (cmd_reg[g] != ~cmd_n_reg[g]) || (cmd_reg[g] != cmd_t_reg[g]) ||
          (rsp_reg[g] != ~rsp_n_reg[g]) || (rsp_reg[g] != rsp_t_reg[g]);
    end
  endgenerate

  // oldest filling slot first
  // A presented command keeps its slot and stays valid until accepted. Its hazard cannot come
  // back, because the older job's destination never turns live again.
  assign pick = can[head] ? head : !head;
  // A command is held only while both copies of the mark say so, so an upset never presents a
  // command that the slot did not offer.
  assign hold = hold_reg && !hold_n_reg;
  assign slot = hold ? hold_slot_reg : pick;
  // an engine abort flushes the dma engine, so a presented command may be withdrawn
  assign go = hold ? !engine_abort : can[slot];
  assign take = go && rdc_ready;
  assign step = cmd_count[slot];

  assign rdc_valid = go;
  assign rdc_ring = slot ? ring[`RPK_RING_W+:`RPK_RING_W] : ring[0+:`RPK_RING_W];
  assign rdc_bank = bank[slot];
  assign rdc_tag = {1'b1, slot, 1'b0};

  assign rsp = rdr_valid && rdr_tag[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        cmd_reg[s]   <= {STEP_W{1'b0}};
        cmd_n_reg[s] <= ~({STEP_W{1'b0}});
        cmd_t_reg[s] <= {STEP_W{1'b0}};
        rsp_reg[s]   <= {STEP_W{1'b0}};
        rsp_n_reg[s] <= ~({STEP_W{1'b0}});
        rsp_t_reg[s] <= {STEP_W{1'b0}};
        err_reg[s]   <= 1'b0;
        err_n_reg[s] <= 1'b1;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (restart[s]) begin
          cmd_reg[s]   <= {STEP_W{1'b0}};
          cmd_n_reg[s] <= ~({STEP_W{1'b0}});
          cmd_t_reg[s] <= {STEP_W{1'b0}};
          rsp_reg[s]   <= {STEP_W{1'b0}};
          rsp_n_reg[s] <= ~({STEP_W{1'b0}});
          rsp_t_reg[s] <= {STEP_W{1'b0}};
          err_reg[s]   <= 1'b0;
          err_n_reg[s] <= 1'b1;
        end
        if (take && (slot == s[0])) begin
          cmd_reg[s]   <= cmd_count[s] + STEP_ONE;
          cmd_n_reg[s] <= ~(cmd_count[s] + STEP_ONE);
          cmd_t_reg[s] <= cmd_count[s] + STEP_ONE;
        end
        if (rsp && (rdr_tag[1] == s[0]) && valid[s]) begin
          rsp_reg[s]   <= rsp_count[s] + STEP_ONE;
          rsp_n_reg[s] <= ~(rsp_count[s] + STEP_ONE);
          rsp_t_reg[s] <= rsp_count[s] + STEP_ONE;
          if (rdr_err != `RPK_DERR_OK) begin
            err_reg[s]   <= 1'b1;
            err_n_reg[s] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg        <= 1'b0;
      hold_n_reg      <= 1'b1;
      hold_slot_reg   <= 1'b0;
      hold_slot_n_reg <= 1'b1;
    end else begin
      hold_reg        <= go && !rdc_ready;
      hold_n_reg      <= !(go && !rdc_ready);
      hold_slot_reg   <= slot;
      hold_slot_n_reg <= !slot;
    end
  end

  // the error marks and the held command agree with their complements
  assign mark_bad = (err_reg[0] == err_n_reg[0]) || (err_reg[1] == err_n_reg[1]) ||
      (hold_reg == hold_n_reg) || (hold_slot_reg == hold_slot_n_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_state_reg <= 1'b0;
    end else begin
      fault_state_reg <= mark_bad;
    end
  end

  assign fault_state = fault_state_reg;

  // the copies of every count agree
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_counter_reg <= 1'b0;
    end else begin
      fault_counter_reg <= |count_bad;
    end
  end

  assign fault_counter = fault_counter_reg;

  wire unused_tag = rdr_tag[0];

endmodule
