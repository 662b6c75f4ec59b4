`include "rpk_defs.vh"

module rpk_modarith_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    zeroize,
    input wire                    lane0_accept,
    input wire                    lane1_accept,
    input wire                    const_accept,
    input wire [`RPK_CMDOP_W-1:0] cmd_op,
    input wire [    `RPK_M_W-1:0] cmd_m,
    input wire                    done_lane0,
    input wire                    done_lane1,
    input wire                    done_const,
    input wire                    lane0_mem_en,
    input wire                    lane1_mem_en,
    input wire                    const_mem_en,
    input wire                    mem_en,
    input wire                    mem_we,
    input wire                    mmc_valid
);

  localparam CNT_W = 16;

  function [CNT_W-1:0] lane_latency;
    input [`RPK_CMDOP_W-1:0] op;
    input [`RPK_M_W-1:0] m;
    begin
      case (op)
        `RPK_LANE_MODADD, `RPK_LANE_MODSUB: lane_latency = `RPK_T_LANE_3(m);
        `RPK_LANE_ADD, `RPK_LANE_SUB, `RPK_LANE_DBL, `RPK_LANE_SEL: lane_latency = `RPK_T_LANE_2(m);
        `RPK_LANE_CMP, `RPK_LANE_COPY: lane_latency = `RPK_T_LANE_1(m);
        default: lane_latency = `RPK_T_LANE_0(m);
      endcase
    end
  endfunction

  function [CNT_W-1:0] const_latency;
    input [`RPK_CMDOP_W-1:0] op;
    input [`RPK_M_W-1:0] m;
    begin
      case (op)
        `RPK_CONST_W: const_latency = `RPK_T_CONST_W;
        `RPK_CONST_RMODN: const_latency = `RPK_T_RMODN(m);
        `RPK_CONST_R2: const_latency = `RPK_T_R2(m);
        `RPK_CONST_R2PREP: const_latency = `RPK_T_R2PREP(m);
        default: const_latency = `RPK_T_CONST_WMAC(m);
      endcase
    end
  endfunction

  // issue-to-done counters
  reg              lane0_live_reg;
  reg              lane1_live_reg;
  reg              const_live_reg;
  reg  [CNT_W-1:0] lane0_count_reg;
  reg  [CNT_W-1:0] lane1_count_reg;
  reg  [CNT_W-1:0] const_count_reg;
  reg  [CNT_W-1:0] lane0_expect_reg;
  reg  [CNT_W-1:0] lane1_expect_reg;
  reg  [CNT_W-1:0] const_expect_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      lane0_live_reg   <= 1'b0;
      lane1_live_reg   <= 1'b0;
      const_live_reg   <= 1'b0;
      lane0_count_reg  <= {CNT_W{1'b0}};
      lane1_count_reg  <= {CNT_W{1'b0}};
      const_count_reg  <= {CNT_W{1'b0}};
      lane0_expect_reg <= {CNT_W{1'b0}};
      lane1_expect_reg <= {CNT_W{1'b0}};
      const_expect_reg <= {CNT_W{1'b0}};
    end else begin
      if (lane0_accept) begin
        lane0_live_reg   <= 1'b1;
        lane0_count_reg  <= 1;
        lane0_expect_reg <= lane_latency(cmd_op, cmd_m);
      end else if (lane0_live_reg) begin
        lane0_count_reg <= lane0_count_reg + 1'b1;
        if (done_lane0) lane0_live_reg <= 1'b0;
      end
      if (lane1_accept) begin
        lane1_live_reg   <= 1'b1;
        lane1_count_reg  <= 1;
        lane1_expect_reg <= lane_latency(cmd_op, cmd_m);
      end else if (lane1_live_reg) begin
        lane1_count_reg <= lane1_count_reg + 1'b1;
        if (done_lane1) lane1_live_reg <= 1'b0;
      end
      if (const_accept) begin
        const_live_reg   <= 1'b1;
        const_count_reg  <= 1;
        const_expect_reg <= const_latency(cmd_op, cmd_m);
      end else if (const_live_reg) begin
        const_count_reg <= const_count_reg + 1'b1;
        if (done_const) const_live_reg <= 1'b0;
      end
    end
  end

  a_port_one_client :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((lane0_mem_en && lane1_mem_en) || (lane0_mem_en && const_mem_en) ||
        (lane1_mem_en && const_mem_en)))
  else $error("modarith_chk: two clients on the memory port");

  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) mem_we |-> mem_en)
  else $error("modarith_chk: write without enable");

  a_lane0_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_lane0 |-> lane0_live_reg && (lane0_count_reg == lane0_expect_reg))
  else $error("modarith_chk: lane 0 done off its latency");

  a_lane1_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_lane1 |-> lane1_live_reg && (lane1_count_reg == lane1_expect_reg))
  else $error("modarith_chk: lane 1 done off its latency");

  a_const_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_const |-> const_live_reg && (const_count_reg == const_expect_reg))
  else $error("modarith_chk: constant unit done off its latency");

  a_lane0_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane0_live_reg |-> (lane0_count_reg <= lane0_expect_reg))
  else $error("modarith_chk: lane 0 missed its done");

  a_lane1_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane1_live_reg |-> (lane1_count_reg <= lane1_expect_reg))
  else $error("modarith_chk: lane 1 missed its done");

  a_const_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      const_live_reg |-> (const_count_reg <= const_expect_reg))
  else $error("modarith_chk: constant unit missed its done");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_lane0 || done_lane1 || done_const) |=> !(done_lane0 || done_lane1 || done_const))
  else $error("modarith_chk: done longer than one cycle");

  a_zeroize_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      zeroize |=> !mem_en && !done_lane0 && !done_lane1 && !done_const && !mmc_valid)
  else $error("modarith_chk: activity after zeroize");

endmodule

bind rpk_modarith rpk_modarith_chk u_modarith_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .zeroize            (zeroize),
    .lane0_accept       (u_lane0.accept),
    .lane1_accept       (u_lane1.accept),
    .const_accept       (u_const.accept),
    .cmd_op             (cmd_op),
    .cmd_m              (cmd_m),
    .done_lane0         (done_lane0),
    .done_lane1         (done_lane1),
    .done_const         (done_const),
    .lane0_mem_en       (lane0_mem_en),
    .lane1_mem_en       (lane1_mem_en),
    .const_mem_en       (const_mem_en),
    .mem_en             (mem_en),
    .mem_we             (mem_we),
    .mmc_valid          (mmc_valid)
);
