`include "rpk_defs.vh"

module rpk_eccseq_chain (
    input  wire [           3:0] i_unit,
    input  wire [           1:0] i_skip,
    input  wire [           1:0] i_xskip,
    input  wire [`RPK_ECH_W-1:0] chain_data,
    output wire                  active,
    output wire                  skip,
    output wire [           4:0] load_reg,
    output wire [`RPK_SEL_W-1:0] load_sel,
    output wire                  capture,
    output wire [           4:0] capture_reg
);

  localparam OP_W = `RPK_ECH_OP_W;

  localparam [`RPK_SEL_W-1:0] STORES_X = (5'd1 << `RPK_SEL_XA) | (5'd1 << `RPK_SEL_XB);
  localparam [`RPK_SEL_W-1:0] STORES_Y = (5'd1 << `RPK_SEL_YA) | (5'd1 << `RPK_SEL_YB);

  // p chain on the skip field, n chain on the extra skip field
  wire            on_p = (i_skip == `RPK_ESKIP_PCHAIN);
  wire            on_n = (i_xskip == `RPK_EXSKIP_NCHAIN);
  wire [OP_W-1:0] op = on_n ? chain_data[2*OP_W-1:OP_W] : chain_data[OP_W-1:0];

  wire [     1:0] mode = op[`RPK_ECH_MODE];
  wire            loads = (mode == `RPK_ECH_MUL) || (mode == `RPK_ECH_START);
  wire            is_load = (i_unit == `RPK_EU_FLD);

  // a load runs only before a product by a table entry, a product in every round but idle
  assign active = on_p || on_n;
  assign skip = active && (is_load ? !loads : (mode == `RPK_ECH_IDLE));
  assign load_reg = op[`RPK_ECH_SRC];
  assign load_sel = (mode == `RPK_ECH_START) ? (STORES_X | STORES_Y) : STORES_Y;
  assign capture = op[`RPK_ECH_CAP];
  assign capture_reg = op[`RPK_ECH_DST];

endmodule
