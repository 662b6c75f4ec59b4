`include "rpk_defs.vh"

module rpk_ecc_frf_cap (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  zeroize,
    input  wire                                  arm,
    input  wire [               `RPK_FRF_RW-1:0] arm_a,
    input  wire [               `RPK_FRF_RW-1:0] arm_b,
    input  wire [                           1:0] arm_en,
    input  wire                                  res_valid,
    input  wire                                  res_ctx,
    input  wire [                           3:0] res_quad,
    input  wire [               `RPK_WIDE_W-1:0] res_data,
    output wire                                  wr_en,
    output wire [               `RPK_FRF_RW-1:0] wr_reg,
    output wire [            `RPK_FRF_QUADS-1:0] wr_quads,
    output wire [`RPK_FRF_QUADS*`RPK_WIDE_W-1:0] wr_data,
    output wire                                  fault
);

  localparam QW = `RPK_WIDE_W;
  localparam QUADS = `RPK_FRF_QUADS;

  localparam ENTRIES = 2;

  // two arms in issue order, each held with its complement, and the head
  // pointer likewise. A stream takes the head arm, which is spent in the
  // first idle cycle after the stream, and a new arm may arrive in that cycle
  reg                    head_reg;
  reg                    head_n_reg;
  reg                    seen_reg;

  wire [    ENTRIES-1:0] live;
  wire [    ENTRIES-1:0] split;
  wire [`RPK_FRF_RW-1:0] entry_a    [0:ENTRIES-1];
  wire [`RPK_FRF_RW-1:0] entry_b    [0:ENTRIES-1];
  wire [            1:0] entry_en   [0:ENTRIES-1];

  wire                   pending;
  wire                   ending;
  wire                   arm_ok;
  wire                   slot;
  wire                   quad_ok;
  wire                   beat;
  wire [`RPK_FRF_RW-1:0] a_head;
  wire [`RPK_FRF_RW-1:0] b_head;
  wire [            1:0] en_head;

  assign pending = live[head_reg];
  assign ending = pending && seen_reg && !res_valid;
  assign arm_ok = arm && (!(&live) || ending);
  // the head's slot when it is free or being spent with the other one
  // taken, else the other slot
  assign slot = (pending && !live[!head_reg]) ? !head_reg : head_reg;
  assign quad_ok = (res_quad < QUADS);
  assign beat = res_valid && pending && quad_ok;
  assign a_head = entry_a[head_reg];
  assign b_head = entry_b[head_reg];
  assign en_head = entry_en[head_reg];

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      head_reg   <= 1'b0;
      head_n_reg <= 1'b1;
      seen_reg   <= 1'b0;
    end else begin
      seen_reg <= res_valid && pending;
      if (ending) begin
        head_reg   <= !head_reg;
        head_n_reg <= !head_n_reg;
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      reg                   live_reg;
      reg                   live_n_reg;
      reg [`RPK_FRF_RW-1:0] a_reg;
      reg [`RPK_FRF_RW-1:0] a_n_reg;
      reg [`RPK_FRF_RW-1:0] b_reg;
      reg [`RPK_FRF_RW-1:0] b_n_reg;
      reg [            1:0] en_reg;
      reg [            1:0] en_n_reg;

      wire                  take = arm_ok && (slot == e);
      wire                  spend = ending && (head_reg == e);

      always @(posedge clk) begin
        if (!rst_n || zeroize) begin
          live_reg   <= 1'b0;
          live_n_reg <= 1'b1;
          a_reg      <= {`RPK_FRF_RW{1'b0}};
          a_n_reg    <= {`RPK_FRF_RW{1'b1}};
          b_reg      <= {`RPK_FRF_RW{1'b0}};
          b_n_reg    <= {`RPK_FRF_RW{1'b1}};
          en_reg     <= 2'd0;
          en_n_reg   <= 2'b11;
        end else if (take) begin
          live_reg   <= 1'b1;
          live_n_reg <= 1'b0;
          a_reg      <= arm_a;
          a_n_reg    <= ~arm_a;
          b_reg      <= arm_b;
          b_n_reg    <= ~arm_b;
          en_reg     <= arm_en;
          en_n_reg   <= ~arm_en;
        end else if (spend) begin
          live_reg   <= 1'b0;
          live_n_reg <= 1'b1;
        end
      end

      assign live[e] = live_reg;
      assign entry_a[e] = a_reg;
      assign entry_b[e] = b_reg;
      assign entry_en[e] = en_reg;
      assign split[e] = (live_reg != ~live_n_reg) || (a_reg != ~a_n_reg) || (b_reg != ~b_n_reg) ||
                        (en_reg != ~en_n_reg);
    end
  endgenerate

  // a quad clears the quads above it, so a stream leaves exactly its value
  genvar k;
  generate
    for (k = 0; k < QUADS; k = k + 1) begin : g_quad
      assign wr_quads[k] = (k >= res_quad);
      assign wr_data[k*QW+:QW] = {QW{beat && (res_quad == k)}} & res_data;
    end
  endgenerate

  assign wr_en  = beat && (res_ctx ? en_head[1] : en_head[0]);
  assign wr_reg = res_ctx ? b_head : a_head;
  assign fault  = (arm && !arm_ok) || (res_valid && (!pending || !quad_ok)) || (split != {ENTRIES{1'b0}}) ||
                  (head_reg != !head_n_reg);

endmodule
