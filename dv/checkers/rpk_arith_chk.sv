`include "rpk_defs.vh"

module rpk_arith_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    zeroize,
    input logic                    cmd_valid,
    input logic [ `RPK_UNIT_W-1:0] cmd_unit,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [    `RPK_M_W-1:0] cmd_m,
    input logic                    port_mm0,
    input logic                    port_mm1,
    input logic                    const_mm0,
    input logic                    const_mm1,
    input logic                    mm0_valid,
    input logic [`RPK_CMDOP_W-1:0] mm0_op,
    input logic [    `RPK_M_W-1:0] mm0_m,
    input logic                    mm1_valid,
    input logic [`RPK_CMDOP_W-1:0] mm1_op,
    input logic [    `RPK_M_W-1:0] mm1_m,
    input logic                    mm0_done,
    input logic                    mm1_done,
    input logic                    done_lane0,
    input logic                    done_lane1,
    input logic                    done_const,
    input logic [             4:0] client_en,
    input logic                    move01_valid,
    input logic                    move10_valid,
    input logic                    load0,
    input logic                    load1,
    input logic                    fr0_valid,
    input logic                    fr1_valid
);

  localparam int UNITS = 5;

  function automatic int mm_latency(input logic [`RPK_CMDOP_W-1:0] op, input int m);
    case (op)
      `RPK_MM_LOAD: return `RPK_T_MM_LOAD(m);
      `RPK_MM_LOADW: return `RPK_T_MM_LOADW;
      `RPK_MM_MUL_OUT: return `RPK_T_MM_OUT(m);
      default: return `RPK_T_MM_MUL(m);
    endcase
  endfunction

  function automatic int lane_latency(input logic [`RPK_CMDOP_W-1:0] op, input int m);
    case (op)
      `RPK_LANE_MODADD, `RPK_LANE_MODSUB: return `RPK_T_LANE_3(m);
      `RPK_LANE_ADD, `RPK_LANE_SUB, `RPK_LANE_SEL, `RPK_LANE_DBL: return `RPK_T_LANE_2(m);
      `RPK_LANE_CMP, `RPK_LANE_COPY: return `RPK_T_LANE_1(m);
      default: return `RPK_T_LANE_0(m);
    endcase
  endfunction

  function automatic int const_latency(input logic [`RPK_CMDOP_W-1:0] op, input int m);
    case (op)
      `RPK_CONST_W: return `RPK_T_CONST_W;
      `RPK_CONST_RMODN: return `RPK_T_RMODN(m);
      `RPK_CONST_R2PREP: return `RPK_T_R2PREP(m);
      `RPK_CONST_WMAC: return `RPK_T_CONST_WMAC(m);
      default: return `RPK_T_R2(m);
    endcase
  endfunction

  localparam int SLOTS = 4;

  logic [UNITS-1:0] issue;
  logic [UNITS-1:0] done;
  int latency[UNITS];
  logic [SLOTS-1:0] slot_on[UNITS];
  int remaining[UNITS][SLOTS];
  logic [UNITS-1:0] pending;
  logic [UNITS-1:0] due;
  logic [UNITS-1:0] tracked;
  int free_slot[UNITS];

  assign issue = {
    cmd_valid && (cmd_unit == `RPK_UNIT_CONST),
    cmd_valid && (cmd_unit == `RPK_UNIT_LANE1),
    cmd_valid && (cmd_unit == `RPK_UNIT_LANE0),
    mm1_valid,
    mm0_valid
  };
  assign done = {done_const, done_lane1, done_lane0, mm1_done, mm0_done};

  always_comb begin
    latency[0] = mm_latency(mm0_op, int'(mm0_m));
    latency[1] = mm_latency(mm1_op, int'(mm1_m));
    latency[2] = lane_latency(cmd_op, int'(cmd_m));
    latency[3] = lane_latency(cmd_op, int'(cmd_m));
    latency[4] = const_latency(cmd_op, int'(cmd_m));
    for (int u = 0; u < UNITS; u++) begin
      pending[u] = slot_on[u] != '0;
      due[u] = 1'b0;
      free_slot[u] = -1;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_on[u][s] && remaining[u][s] == 0) due[u] = 1'b1;
        if ((!slot_on[u][s] || remaining[u][s] == 0) && free_slot[u] < 0) free_slot[u] = s;
      end
    end
  end

  // each command is timed from its issue in a slot of its own, since a
  // multiplier overlaps products and loads; a command to a busy unit may be
  // a reported fault that never returns a done, so the unit's dones are
  // checked again only from an issue to an idle unit
  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (!rst_n || zeroize) begin
        slot_on[u] <= '0;
        tracked[u] <= 1'b1;
        for (int s = 0; s < SLOTS; s++) remaining[u][s] <= 0;
      end else begin
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_on[u][s]) begin
            remaining[u][s] <= remaining[u][s] - 1;
            if (remaining[u][s] == 0) slot_on[u][s] <= 1'b0;
          end
        end
        if (issue[u]) begin
          tracked[u] <= !pending[u];
          if (free_slot[u] >= 0) begin
            slot_on[u][free_slot[u]]   <= 1'b1;
            remaining[u][free_slot[u]] <= latency[u] - 1;
          end
        end
      end
    end
  end

  generate
    for (genvar u = 0; u < UNITS; u++) begin : gen_unit
      a_done_on_time :
      assert property (@(posedge clk) disable iff (!rst_n || zeroize)
        tracked[u] |-> (done[u] == due[u]))
      else $error("unit %0d done out of its latency", u);
    end
  endgenerate

  a_one_memory_client :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_en))
  else $error("two clients on the operand memory port");

  a_mm0_one_master :
  assert property (@(posedge clk) disable iff (!rst_n) !(port_mm0 && const_mm0))
  else $error("port and constant unit command multiplier 0 together");

  a_mm1_one_master :
  assert property (@(posedge clk) disable iff (!rst_n) !(port_mm1 && const_mm1))
  else $error("port and constant unit command multiplier 1 together");

  a_one_store_input_mm0 :
  assert property (@(posedge clk) disable iff (!rst_n) !(move10_valid && load0))
  else $error("move and field load into multiplier 0 together");

  a_one_store_input_mm1 :
  assert property (@(posedge clk) disable iff (!rst_n) !(move01_valid && load1))
  else $error("move and field load into multiplier 1 together");

  a_one_field_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(fr0_valid && fr1_valid))
  else $error("both multipliers on the field register port");

endmodule

bind rpk_arith rpk_arith_chk u_arith_chk (.*);

module rpk_arith_route_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       zeroize,
    input logic       moving,
    input logic       refuse_move,
    input logic       load,
    input logic [1:0] window,
    input logic [1:0] load_clash,
    input logic [1:0] split,
    input logic       fault_cmd
);

  // the streams of one multiplier never overlap
  a_route_one_window :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) $onehot0(window))
  else $error("two move queue entries in their windows");

  a_route_refused :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) moving && refuse_move |=> fault_cmd)
  else $error("refused move not flagged");

  a_route_load_clash :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) load && (load_clash != 2'b00) |=> fault_cmd)
  else $error("load done beside a move done not flagged");

  a_route_split :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) (split != 2'b00) |=> fault_cmd)
  else $error("split move queue entry not flagged");

endmodule

bind rpk_arith_route rpk_arith_route_chk u_route_chk (.*);
