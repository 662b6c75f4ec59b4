`include "rpk_defs.vh"

module rpk_ring_sched (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [  `RPK_RINGS-1:0] eligible,
    input  wire [`RPK_RINGS*5-1:0] weight,
    input  wire                    take,
    output wire                    grant_valid,
    output wire [ `RPK_RING_W-1:0] grant_ring
);

  reg  [`RPK_RING_W-1:0] current_reg;
  reg  [            4:0] count_reg;

  wire [`RPK_RING_W-1:0] next_ring;
  wire                   next_valid;
  wire                   stay;
  wire [            4:0] current_weight;

  // first eligible ring after the current one, wrapping, the current ring last
  function [`RPK_RING_W:0] pick_next;
    input [`RPK_RINGS-1:0] mask;
    input [`RPK_RING_W-1:0] from;
    integer k;
    reg [`RPK_RING_W-1:0] candidate;
    begin
      pick_next = {1'b0, from};
      for (k = `RPK_RINGS; k >= 1; k = k - 1) begin
        candidate = from + k[`RPK_RING_W-1:0];
        if (mask[candidate]) begin
          pick_next = {1'b1, candidate};
        end
      end
    end
  endfunction

  assign current_weight = weight[current_reg*5+:5];
  assign stay = eligible[current_reg] && (count_reg < current_weight);
  assign {next_valid, next_ring} = pick_next(eligible, current_reg);
  assign grant_valid = stay || next_valid;
  assign grant_ring = stay ? current_reg : next_ring;

  always @(posedge clk) begin
    if (!rst_n) begin
      current_reg <= {`RPK_RING_W{1'b0}};
      count_reg   <= 5'd0;
    end else if (take && grant_valid) begin
      if (stay) begin
        count_reg <= count_reg + 5'd1;
      end else begin
        current_reg <= next_ring;
        count_reg   <= 5'd1;
      end
    end
  end

endmodule
