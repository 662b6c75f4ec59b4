`include "rpk_defs.vh"

module rpk_modarith (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cmd_valid,
    input  logic [ `RPK_UNIT_W-1:0] cmd_unit,
    input  logic [`RPK_CMDOP_W-1:0] cmd_op,
    input  logic [    `RPK_M_W-1:0] cmd_m,
    input  logic [ `RPK_OPM_AW-1:0] cmd_a,
    input  logic [ `RPK_OPM_AW-1:0] cmd_b,
    input  logic [ `RPK_OPM_AW-1:0] cmd_n,
    input  logic [ `RPK_OPM_AW-1:0] cmd_d,
    input  logic [  `RPK_SEL_W-1:0] cmd_sel,
    input  logic                    cmd_swap_t,
    input  logic                    cmd_swap_f,
    input  logic                    cmd_imm,
    output logic                    done_lane0,
    output logic                    done_lane1,
    output logic                    done_const,
    output logic [`RPK_LFLAG_W-1:0] rsp0_flags,
    output logic [ `RPK_WORD_W-1:0] rsp0_w0,
    output logic [ `RPK_WORD_W-1:0] rsp0_wtop,
    output logic [`RPK_LFLAG_W-1:0] rsp1_flags,
    output logic [ `RPK_WORD_W-1:0] rsp1_w0,
    output logic [ `RPK_WORD_W-1:0] rsp1_wtop,
    output logic                    mem_en,
    output logic                    mem_we,
    output logic [ `RPK_OPM_AW-1:0] mem_addr,
    output logic [ `RPK_WORD_W-1:0] mem_wdata,
    input  logic [ `RPK_WORD_W-1:0] mem_rdata,
    output logic                    mmc_valid,
    output logic                    mmc_mm,
    output logic [`RPK_CMDOP_W-1:0] mmc_op,
    output logic [    `RPK_M_W-1:0] mmc_m,
    output logic [ `RPK_OPM_AW-1:0] mmc_a,
    output logic [  `RPK_SEL_W-1:0] mmc_sel,
    output logic [             1:0] mmc_yone,
    input  logic                    mmc_done,
    output logic                    fault_swap,
    output logic                    fault_cmd,
    input  logic                    zeroize,
    output logic                    zeroize_busy
);

  localparam int VW = `RPK_MAX_M * `RPK_WORD_W;

  // lane 0 only, which is all the public schedule uses
  logic lane_busy;
  logic [15:0] lane_k, lane_total;
  logic [3:0] lane_op;
  logic [6:0] lane_m;
  logic [10:0] lane_a, lane_b;
  logic [VW-1:0] va, vb;

  logic c_busy;
  logic [31:0] c_k, c_total;
  logic [3:0] c_op;
  logic [6:0] c_m;
  logic [10:0] c_a, c_d;
  logic c_mm;
  logic [VW-1:0] c_vec, c_scr;
  logic [63:0] c_w;
  logic [3:0] c_muls;
  logic c_wait;
  int load_at;

  function automatic logic [63:0] neg_inv(input logic [63:0] n0);
    logic [63:0] x;
    x = n0;
    for (int i = 0; i < 6; i++) x = x * (64'd2 - n0 * x);
    return -x;
  endfunction

  function automatic logic [VW-1:0] scr_value(input logic [VW-1:0] n, input int mw);
    logic [VW+64:0] r, nn;
    nn = {65'd0, n};
    r  = {{VW{1'b0}}, 65'd1};
    for (int i = 0; i < 65 * mw; i++) begin
      r = r << 1;
      if (r >= nn) r = r - nn;
    end
    return r[VW-1:0];
  endfunction

  wire lane_cmd = cmd_valid && (cmd_unit == `RPK_UNIT_LANE0);
  wire const_cmd = cmd_valid && (cmd_unit == `RPK_UNIT_CONST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_busy <= 1'b0;
      lane_k <= '0;
      c_busy <= 1'b0;
      c_k <= '0;
      c_wait <= 1'b0;
      fault_cmd <= 1'b0;
    end else begin
      fault_cmd <= (lane_cmd && lane_busy) || (const_cmd && c_busy) ||
                   (cmd_valid && cmd_unit == `RPK_UNIT_LANE1);
      if (lane_cmd) begin
        lane_busy <= 1'b1;
        lane_k <= 16'd1;
        lane_op <= cmd_op;
        lane_m <= cmd_m;
        lane_a <= cmd_a;
        lane_b <= cmd_b;
        va <= '0;
        vb <= '0;
        case (cmd_op)
          `RPK_LANE_PROBE: lane_total <= 16'(`RPK_T_LANE_0(int'(cmd_m)));
          `RPK_LANE_CMP:   lane_total <= 16'(`RPK_T_LANE_1(int'(cmd_m)));
          default: begin
            lane_total <= 16'(`RPK_T_LANE_1(int'(cmd_m)));
            $error("stand-in lane: operation %0d not modelled", cmd_op);
          end
        endcase
      end else if (lane_busy) begin
        lane_k <= lane_k + 1'b1;
        if (lane_k >= 3 && lane_k <= 16'(lane_m) + 2) va[(lane_k-3)*64+:64] <= mem_rdata;
        if (lane_k >= 16'(lane_m) + 3 && lane_k <= 16'(2 * lane_m) + 2)
          vb[(lane_k-3-16'(lane_m))*64+:64] <= mem_rdata;
        if (lane_k == lane_total) lane_busy <= 1'b0;
      end

      if (const_cmd) begin
        c_busy <= 1'b1;
        c_k <= 32'd1;
        c_op <= cmd_op;
        c_m <= cmd_m;
        c_a <= cmd_a;
        c_d <= cmd_d;
        c_mm <= cmd_sel[0];
        c_vec <= '0;
        c_muls <= '0;
        c_wait <= 1'b0;
        case (cmd_op)
          `RPK_CONST_W:  c_total <= `RPK_T_CONST_W;
          `RPK_CONST_R2: c_total <= `RPK_T_R2(int'(cmd_m));
          default: begin
            c_total <= `RPK_T_RMODN(int'(cmd_m));
            $error("stand-in constant unit: operation %0d not modelled", cmd_op);
          end
        endcase
      end else if (c_busy) begin
        c_k <= c_k + 1'b1;
        if (c_k >= 3 && c_k <= 32'(c_m) + 2) c_vec[(c_k-3)*64+:64] <= mem_rdata;
        if (c_op == `RPK_CONST_W && c_k == 4) c_w <= neg_inv(c_vec[63:0]);
        if (c_op == `RPK_CONST_R2 && c_k == 32'(c_m) + 3) c_scr <= scr_value(c_vec, int'(c_m));
        if (mmc_valid) c_wait <= 1'b1;
        if (mmc_done) begin
          c_wait <= 1'b0;
          c_muls <= c_muls + 1'b1;
        end
        if (c_k == c_total) c_busy <= 1'b0;
      end
    end
  end

  assign load_at = `RPK_T_RMODN(int'(c_m)) + 1 + int'(c_m) * (`RPK_T_LANE_2(int'(c_m)) + 1);

  // lane and constant reads and writes
  always_comb begin
    mem_en = 1'b0;
    mem_we = 1'b0;
    mem_addr = '0;
    mem_wdata = '0;
    if (lane_busy && lane_k >= 1 && lane_k <= 16'(lane_m)) begin
      mem_en   = 1'b1;
      mem_addr = lane_a + 11'(lane_k - 1);
    end else if (lane_busy && lane_op == `RPK_LANE_CMP && lane_k > 16'(lane_m) &&
                 lane_k <= 16'(2 * lane_m)) begin
      mem_en   = 1'b1;
      mem_addr = lane_b + 11'(lane_k - 1 - 16'(lane_m));
    end else if (c_busy && c_op == `RPK_CONST_W && c_k == 1) begin
      mem_en   = 1'b1;
      mem_addr = c_a;
    end else if (c_busy && c_op == `RPK_CONST_W && c_k == 10) begin
      mem_en = 1'b1;
      mem_we = 1'b1;
      mem_addr = c_d;
      mem_wdata = c_w;
    end else if (c_busy && c_op == `RPK_CONST_R2 && c_k >= 1 && c_k <= 32'(c_m)) begin
      mem_en   = 1'b1;
      mem_addr = c_a + 11'(c_k - 1);
    end else if (c_busy && c_op == `RPK_CONST_R2 && c_k >= 32'(c_m) + 5 &&
                 c_k <= 32'(2 * c_m) + 4) begin
      mem_en = 1'b1;
      mem_we = 1'b1;
      mem_addr = c_d + 11'(c_k - 5 - 32'(c_m));
      mem_wdata = c_scr[(c_k-5-32'(c_m))*64+:64];
    end
  end

  // squarings are issued in the cycle after the previous done
  always_comb begin
    mmc_valid = 1'b0;
    mmc_op = `RPK_MM_MUL;
    mmc_sel = '0;
    if (c_busy && c_op == `RPK_CONST_R2) begin
      if (c_k == 32'(load_at)) begin
        mmc_valid = 1'b1;
        mmc_op = `RPK_MM_LOAD;
        mmc_sel = (5'd1 << `RPK_SEL_XA) | (5'd1 << `RPK_SEL_YA) | (5'd1 << `RPK_SEL_XB) |
                  (5'd1 << `RPK_SEL_YB);
      end else if (c_k > 32'(load_at) && !c_wait && c_muls >= 1 && c_muls <= 6 &&
                   c_k < c_total) begin
        mmc_valid = 1'b1;
      end
    end
  end

  assign mmc_mm = c_mm;
  assign mmc_m = c_m;
  assign mmc_a = c_d;
  assign mmc_yone = 2'b00;

  assign done_lane0 = lane_busy && (lane_k == lane_total);
  assign done_lane1 = 1'b0;
  assign done_const = c_busy && (c_k == c_total);

  always_comb begin
    rsp0_flags = '0;
    rsp0_w0 = va[63:0];
    rsp0_wtop = va[(lane_m-1)*64+:64];
    if (lane_op == `RPK_LANE_PROBE) begin
      rsp0_flags[`RPK_LFLAG_REST_NZ] = (va >> 64) != '0;
    end else begin
      rsp0_flags[`RPK_LFLAG_LT] = va < vb;
      rsp0_flags[`RPK_LFLAG_EQ] = va == vb;
    end
  end

  assign rsp1_flags = '0;
  assign rsp1_w0 = '0;
  assign rsp1_wtop = '0;
  assign fault_swap = 1'b0;
  assign zeroize_busy = 1'b0;

endmodule
