`include "rpk_defs.vh"

module rpk_keystore_field (
    input  wire                       load,
    input  wire [   `RPK_CMDOP_W-1:0] op,
    input  wire                       ecc,
    input  wire [                3:0] index,
    input  wire [   `RPK_CLASS_W-1:0] cls,
    input  wire                       bank,
    input  wire [    `RPK_OPM_AW-1:0] d,
    output wire                       present,
    output reg  [                6:0] words,
    output reg  [`RPK_KS_SLOT_AW-1:0] offset,
    output reg  [    `RPK_OPM_AW-1:0] vector
);

  // key fields
  localparam [3:0] F_P = 4'd0;
  localparam [3:0] F_Q = 4'd1;
  localparam [3:0] F_DP = 4'd2;
  localparam [3:0] F_DQ = 4'd3;
  localparam [3:0] F_QINV = 4'd4;
  localparam [3:0] F_N = 4'd5;
  localparam [3:0] F_E = 4'd6;
  localparam [3:0] F_AM = 4'd7;
  localparam [3:0] F_BM = 4'd8;
  localparam [3:0] F_D = 4'd9;
  localparam [3:0] F_NONE = 4'd15;

  reg [3:0] field;

  // load order, or the order of a copy as the job sees the key
  always @(*) begin
    field = F_NONE;
    if (ecc) begin
      if ((index == 4'd0) && (load || (op == `RPK_KEY_SEC))) begin
        field = F_D;
      end
    end else if (load) begin
      if (index <= F_BM) begin
        field = index;
      end
    end else begin
      case (op)
        `RPK_KEY_PUB: begin
          if (index == 4'd0) begin
            field = F_N;
          end else if (index == 4'd1) begin
            field = F_E;
          end
        end
        `RPK_KEY_SEC: begin
          if (index <= 4'd4) begin
            field = index;
          end else if (index == 4'd5) begin
            field = F_AM;
          end else if (index == 4'd6) begin
            field = F_BM;
          end
        end
        `RPK_KEY_PAIR: begin
          if (index == 4'd0) begin
            field = F_AM;
          end else if (index == 4'd1) begin
            field = F_BM;
          end
        end
        default: field = F_NONE;
      endcase
    end
  end

  // lengths hold only for a class that fits the type
  always @(*) begin
    case (field)
      F_P, F_Q, F_DP, F_DQ, F_QINV: words = {cls[4:0], 2'b00};
      F_N, F_AM, F_BM: words = {cls[3:0], 3'b000};
      F_E: words = 7'd1;
      F_D: words = `RPK_KEY_ECC_WORDS(cls);
      default: words = 7'd0;
    endcase
  end

  always @(*) begin
    case (field)
      F_P: offset = `RPK_KS_OFF_P;
      F_Q: offset = `RPK_KS_OFF_Q;
      F_DP: offset = `RPK_KS_OFF_DP;
      F_DQ: offset = `RPK_KS_OFF_DQ;
      F_QINV: offset = `RPK_KS_OFF_QINV;
      F_N: offset = `RPK_KS_OFF_N;
      F_E: offset = `RPK_KS_OFF_E;
      F_AM: offset = `RPK_KS_OFF_AM + (bank ? `RPK_KS_PAIR_STRIDE : 9'd0);
      F_BM: offset = `RPK_KS_OFF_BM + (bank ? `RPK_KS_PAIR_STRIDE : 9'd0);
      default: offset = `RPK_KS_OFF_D;
    endcase
  end

  always @(*) begin
    case (field)
      F_P: vector = `RPK_LAY_PRV_P;
      F_Q: vector = `RPK_LAY_PRV_Q;
      F_DP: vector = `RPK_LAY_PRV_DP;
      F_DQ: vector = `RPK_LAY_PRV_DQ;
      F_QINV: vector = `RPK_LAY_PRV_QINV;
      F_N: vector = `RPK_LAY_PRV_N;
      F_E: vector = `RPK_LAY_PRV_E;
      F_AM: vector = (op == `RPK_KEY_PAIR) ? `RPK_LAY_PRV_AM_NEW : `RPK_LAY_PRV_AM;
      F_BM: vector = (op == `RPK_KEY_PAIR) ? `RPK_LAY_PRV_BM_NEW : `RPK_LAY_PRV_BM;
      default: vector = d;
    endcase
  end

  assign present = (field != F_NONE);

endmodule
