`include "rpk_defs.vh"

module rpk_mm (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cmd_valid,
    input  logic [`RPK_CMDOP_W-1:0] cmd_op,
    input  logic [    `RPK_M_W-1:0] cmd_m,
    input  logic [ `RPK_OPM_AW-1:0] cmd_a,
    input  logic [ `RPK_OPM_AW-1:0] cmd_b,
    input  logic [ `RPK_OPM_AW-1:0] cmd_d,
    input  logic [  `RPK_SEL_W-1:0] cmd_sel,
    input  logic                    cmd_swap_t,
    input  logic                    cmd_swap_f,
    input  logic [             1:0] cmd_yone,
    output logic                    done,
    output logic                    busy,
    output logic                    mem_en,
    output logic                    mem_we,
    output logic [ `RPK_OPM_AW-1:0] mem_addr,
    output logic [ `RPK_WORD_W-1:0] mem_wdata,
    input  logic [ `RPK_WORD_W-1:0] mem_rdata,
    output logic                    res_valid,
    output logic                    res_ctx,
    output logic [             3:0] res_quad,
    output logic [ `RPK_WIDE_W-1:0] res_data,
    input  logic                    xin_valid,
    input  logic [  `RPK_SEL_W-1:0] xin_sel,
    input  logic [             3:0] xin_quad,
    input  logic [ `RPK_WIDE_W-1:0] xin_data,
    output logic                    fault_swap,
    output logic                    fault_cmd,
    input  logic                    zeroize,
    output logic                    zeroize_busy
);

  localparam int VW = `RPK_MAX_M * `RPK_WORD_W;

  logic [VW-1:0] n_store, xa, ya, xb, yb, buffer, res_a, res_b;
  logic [63:0] w_store;
  logic [15:0] k, total;
  logic [3:0] op;
  logic [6:0] m;
  logic [10:0] a, b, d;
  logic [4:0] sel;
  logic swap;

  // word-serial montgomery product with one final subtraction
  function automatic logic [VW-1:0] mont(input logic [VW-1:0] x, input logic [VW-1:0] y,
                                         input logic [VW-1:0] n, input logic [63:0] w,
                                         input int mw);
    logic [VW+127:0] t, yy, nn;
    logic [63:0] q;
    t  = '0;
    yy = {128'd0, y};
    nn = {128'd0, n};
    for (int i = 0; i < mw; i++) begin
      t = t + {{(VW + 64) {1'b0}}, x[i*64+:64]} * yy;
      q = t[63:0] * w;
      t = (t + {{(VW + 64) {1'b0}}, q} * nn) >> 64;
    end
    if (t >= nn) t = t - nn;
    return t[VW-1:0];
  endfunction

  function automatic int latency(input logic [3:0] o, input int mw);
    case (o)
      `RPK_MM_LOAD: return `RPK_T_MM_LOAD(mw);
      `RPK_MM_LOADW: return `RPK_T_MM_LOADW;
      `RPK_MM_MUL_OUT: return `RPK_T_MM_OUT(mw);
      default: return `RPK_T_MM_MUL(mw);
    endcase
  endfunction

  logic [VW-1:0] one;
  assign one = {{(VW - 1) {1'b0}}, 1'b1};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      k <= '0;
      fault_cmd <= 1'b0;
      fault_swap <= 1'b0;
      n_store <= '0;
      w_store <= '0;
      xa <= '0;
      ya <= '0;
      xb <= '0;
      yb <= '0;
    end else begin
      fault_cmd  <= cmd_valid && busy;
      fault_swap <= cmd_valid && (cmd_swap_t == cmd_swap_f);
      if (cmd_valid) begin
        busy <= 1'b1;
        k <= 16'd1;
        op <= cmd_op;
        m <= cmd_m;
        a <= cmd_a;
        b <= cmd_b;
        d <= cmd_d;
        sel <= cmd_sel;
        swap <= cmd_swap_t;
        total <= 16'(latency(cmd_op, int'(cmd_m)));
        buffer <= '0;
        res_a <= mont(xa, cmd_yone[0] ? one : ya, n_store, w_store, int'(cmd_m));
        res_b <= mont(xb, cmd_yone[1] ? one : yb, n_store, w_store, int'(cmd_m));
      end else if (busy) begin
        k <= k + 1'b1;
        if ((op == `RPK_MM_LOAD || op == `RPK_MM_LOADW) && k >= 3 && k <= 16'(m) + 2)
          buffer[(k-3)*64+:64] <= mem_rdata;
        if (k == total) begin
          busy <= 1'b0;
          case (op)
            `RPK_MM_LOAD: begin
              if (sel[`RPK_SEL_N]) n_store <= buffer;
              if (sel[`RPK_SEL_XA]) xa <= buffer;
              if (sel[`RPK_SEL_YA]) ya <= buffer;
              if (sel[`RPK_SEL_XB]) xb <= buffer;
              if (sel[`RPK_SEL_YB]) yb <= buffer;
            end
            `RPK_MM_LOADW: w_store <= buffer[63:0];
            `RPK_MM_MUL: begin
              xa <= res_a;
              ya <= res_a;
              xb <= res_b;
              yb <= res_b;
            end
            `RPK_MM_LADDER: begin
              xa <= swap ? res_a : res_b;
              xb <= swap ? res_a : res_b;
              yb <= swap ? res_a : res_b;
              ya <= swap ? res_b : res_a;
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_comb begin
    mem_en = 1'b0;
    mem_we = 1'b0;
    mem_addr = '0;
    mem_wdata = '0;
    if (busy && !cmd_valid) begin
      if (op == `RPK_MM_LOAD && k >= 1 && k <= 16'(m)) begin
        mem_en   = 1'b1;
        mem_addr = a + 11'(k - 1);
      end else if (op == `RPK_MM_LOADW && k == 1) begin
        mem_en = 1'b1;
        mem_addr = a;
        mem_wdata = '0;
      end else if (op == `RPK_MM_MUL_OUT && k >= 1 && k <= 16'(m)) begin
        mem_en = 1'b1;
        mem_we = 1'b1;
        mem_addr = d + 11'(k - 1);
        mem_wdata = res_a[(k-1)*64+:64];
      end else if (op == `RPK_MM_MUL_OUT && k > 16'(m) && k <= 16'(2 * m)) begin
        mem_en = 1'b1;
        mem_we = 1'b1;
        mem_addr = b + 11'(k - 1 - m);
        mem_wdata = res_b[(k-1-m)*64+:64];
      end
    end
  end

  assign done = busy && (k == total);
  assign res_valid = 1'b0;
  assign res_ctx = 1'b0;
  assign res_quad = '0;
  assign res_data = '0;
  assign zeroize_busy = 1'b0;

endmodule
