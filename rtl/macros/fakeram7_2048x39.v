module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  localparam WIDTH = 39;
  localparam DEPTH = 2048;

  // left uninitialized so that the simulator's random initial state shows
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // read-first: a write cycle returns the old contents
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end
  end

endmodule
