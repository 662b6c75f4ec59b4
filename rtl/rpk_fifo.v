module rpk_fifo #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 32,
    parameter ZERO_W = WIDTH,
    parameter VOTE   = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       zeroize,
    output wire                       zeroize_busy,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire                       fault
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH) <= FLOP_MAX_BITS;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];

  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;
  wire [CNT_W-1:0] count_now;
  wire             count_bad;
  wire             order_bad;
  wire             push;
  wire             pop;
  wire [WIDTH-1:0] keep_mask;
  wire             empty_all;

  // zeroize clears the low ZERO_W bits of an entry and keeps the rest
  genvar k;
  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : gen_keep
      assign keep_mask[k] = k >= ZERO_W;
    end
  endgenerate

  assign push  = s_valid && s_ready;
  assign pop   = m_valid && m_ready;
  assign count = count_now;
  assign fault = count_bad || order_bad;

  always @(*) begin
    if (!rst_n || flush || empty_all) begin
      count_next = {CNT_W{1'b0}};
    end else if (push && !pop) begin
      count_next = count_now + 1'b1;
    end else if (pop && !push) begin
      count_next = count_now - 1'b1;
    end else begin
      count_next = count_now;
    end
  end

  always @(posedge clk) begin
    count_reg <= count_next;
  end

  // A voted queue holds its count and pointers three times, true,
  // complemented and true again, reads them through a majority and reports
  // any copy that differs.
  generate
    if (VOTE != 0) begin : gen_count_vote
      reg [CNT_W-1:0] count_n_reg;
      reg [CNT_W-1:0] count_t_reg;

      always @(posedge clk) begin
        count_n_reg <= ~count_next;
        count_t_reg <= count_next;
      end

      assign count_now = (count_reg & ~count_n_reg) | (count_reg & count_t_reg) | (~count_n_reg & count_t_reg);
      assign count_bad = (count_reg != ~count_n_reg) || (count_reg != count_t_reg);
    end else begin : gen_count_single
      assign count_now = count_reg;
      assign count_bad = 1'b0;
    end
  endgenerate

  generate
    if (USE_FLOPS) begin : gen_flops
      localparam SUM_W = CNT_W + 1;
      localparam [SUM_W-1:0] SUM_DEPTH = DEPTH;

      reg  [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg  [PTR_W-1:0] wr_ptr_reg;
      reg  [PTR_W-1:0] rd_ptr_reg;
      reg  [PTR_W-1:0] wr_ptr_next;
      reg  [PTR_W-1:0] rd_ptr_next;
      wire [PTR_W-1:0] wr_ptr;
      wire [PTR_W-1:0] rd_ptr;
      integer e;

      always @(*) begin
        wr_ptr_next = wr_ptr;
        rd_ptr_next = rd_ptr;
        if (!rst_n || flush) begin
          wr_ptr_next = {PTR_W{1'b0}};
          rd_ptr_next = {PTR_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_next = (wr_ptr == LAST) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
          end
          if (pop) begin
            rd_ptr_next = (rd_ptr == LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        wr_ptr_reg <= wr_ptr_next;
        rd_ptr_reg <= rd_ptr_next;
      end

      if (VOTE != 0) begin : gen_ptr_vote
        reg  [PTR_W-1:0] wr_ptr_n_reg;
        reg  [PTR_W-1:0] wr_ptr_t_reg;
        reg  [PTR_W-1:0] rd_ptr_n_reg;
        reg  [PTR_W-1:0] rd_ptr_t_reg;
        wire [SUM_W-1:0] ahead;
        wire [SUM_W-1:0] ahead_wrapped;

        always @(posedge clk) begin
          wr_ptr_n_reg <= ~wr_ptr_next;
          wr_ptr_t_reg <= wr_ptr_next;
          rd_ptr_n_reg <= ~rd_ptr_next;
          rd_ptr_t_reg <= rd_ptr_next;
        end

        assign wr_ptr = (wr_ptr_reg & ~wr_ptr_n_reg) | (wr_ptr_reg & wr_ptr_t_reg) | (~wr_ptr_n_reg & wr_ptr_t_reg);
        assign rd_ptr = (rd_ptr_reg & ~rd_ptr_n_reg) | (rd_ptr_reg & rd_ptr_t_reg) | (~rd_ptr_n_reg & rd_ptr_t_reg);

        // the write pointer must lead the read pointer by the count
        assign ahead = {{(SUM_W - PTR_W) {1'b0}}, rd_ptr} + {1'b0, count_now};
        assign ahead_wrapped = (ahead >= SUM_DEPTH) ? ahead - SUM_DEPTH : ahead;
        assign order_bad = (wr_ptr_reg != ~wr_ptr_n_reg) || (wr_ptr_reg != wr_ptr_t_reg) ||
            (rd_ptr_reg != ~rd_ptr_n_reg) || (rd_ptr_reg != rd_ptr_t_reg) ||
            (ahead_wrapped != {{(SUM_W - PTR_W) {1'b0}}, wr_ptr});
      end else begin : gen_ptr_single
        assign wr_ptr = wr_ptr_reg;
        assign rd_ptr = rd_ptr_reg;
        assign order_bad = 1'b0;
      end

      // a zeroize takes one cycle and also covers a word pushed with it
      always @(posedge clk) begin
        for (e = 0; e < DEPTH; e = e + 1) begin
          if (push && (wr_ptr == e[PTR_W-1:0])) begin
            mem_reg[e] <= zeroize ? (s_data & keep_mask) : s_data;
          end else if (zeroize) begin
            mem_reg[e] <= mem_reg[e] & keep_mask;
          end
        end
      end

      assign zeroize_busy = 1'b0;
      assign empty_all = 1'b0;
      assign s_ready = count_now != FULL;
      assign m_valid = count_now != {CNT_W{1'b0}};
      assign m_data = mem_reg[rd_ptr];
    end else begin : gen_ram
      // The single-port RAM takes one access a cycle, so a read and a write
      // alternate. Words pass the RAM while it is empty and the two-entry
      // output buffer has room.
      localparam [1:0] OUT_DEPTH = 2'd2;

      // A RAM row cannot be cleared in part, so zeroize empties the FIFO as well.
      if (ZERO_W != WIDTH) begin : gen_partial_zero
        rpk_fifo_ram_needs_whole_zeroize u_unsupported ();
      end

      if (VOTE != 0) begin : gen_vote_unsupported
        rpk_fifo_ram_has_no_vote u_unsupported ();
      end

      assign order_bad = 1'b0;

      reg  [PTR_W-1:0] wr_ptr_reg;
      reg  [PTR_W-1:0] rd_ptr_reg;
      reg  [CNT_W-1:0] ram_count_reg;
      reg              pending_reg;
      reg  [      1:0] out_count_reg;
      reg  [WIDTH-1:0] out_head_reg;
      reg  [WIDTH-1:0] out_next_reg;
      reg              zeroize_seen_reg;
      reg              wipe_busy_reg;
      reg              wipe_read_reg;
      reg  [PTR_W-1:0] wipe_addr_reg;

      wire             wiping;
      wire             drop_all;
      wire             ram_empty;
      wire             read_issue;
      wire             bypass;
      wire             ram_write;
      wire             insert;
      wire [WIDTH-1:0] insert_data;
      wire [WIDTH-1:0] ram_rdata;
      wire             ram_valid;
      wire             unused_ram_valid;

      assign wiping = zeroize || wipe_busy_reg;
      assign drop_all = flush || wiping;
      assign empty_all = wiping;
      assign zeroize_busy = wipe_busy_reg;

      assign ram_empty = ram_count_reg == {CNT_W{1'b0}};
      assign read_issue = !ram_empty && ((out_count_reg + {1'b0, pending_reg}) < OUT_DEPTH);
      assign bypass = ram_empty && !pending_reg && (out_count_reg != OUT_DEPTH);
      assign ram_write = push && !bypass;
      assign insert = pending_reg || (push && bypass);
      assign insert_data = pending_reg ? ram_rdata : s_data;
      assign unused_ram_valid = ram_valid;

      rpk_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .rst_n  (rst_n),
          .zeroize(wiping),
          .en   (wipe_busy_reg || read_issue || ram_write),
          .we   (wipe_busy_reg ? !wipe_read_reg : ram_write),
          .addr (wipe_busy_reg ? wipe_addr_reg : ram_write ? wr_ptr_reg : rd_ptr_reg),
          .wdata(wipe_busy_reg ? {WIDTH{1'b0}} : s_data),
          .rdata(ram_rdata),
          .valid(ram_valid)
      );

      // zeros over every word, then one read so that the macro's output holds zeros
      always @(posedge clk) begin
        if (!rst_n) begin
          zeroize_seen_reg <= 1'b0;
          wipe_busy_reg    <= 1'b0;
          wipe_read_reg    <= 1'b0;
          wipe_addr_reg    <= {PTR_W{1'b0}};
        end else begin
          zeroize_seen_reg <= zeroize;
          if (zeroize && !zeroize_seen_reg) begin
            wipe_busy_reg <= 1'b1;
            wipe_read_reg <= 1'b0;
            wipe_addr_reg <= {PTR_W{1'b0}};
          end else if (wipe_busy_reg) begin
            if (wipe_read_reg) begin
              wipe_busy_reg <= 1'b0;
              wipe_read_reg <= 1'b0;
            end else if (wipe_addr_reg == LAST) begin
              wipe_read_reg <= 1'b1;
              wipe_addr_reg <= {PTR_W{1'b0}};
            end else begin
              wipe_addr_reg <= wipe_addr_reg + 1'b1;
            end
          end
        end
      end

      // ram pointers
      always @(posedge clk) begin
        if (!rst_n || drop_all) begin
          wr_ptr_reg    <= {PTR_W{1'b0}};
          rd_ptr_reg    <= {PTR_W{1'b0}};
          ram_count_reg <= {CNT_W{1'b0}};
          pending_reg   <= 1'b0;
        end else begin
          if (ram_write) begin
            wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (read_issue) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
          if (ram_write) begin
            ram_count_reg <= ram_count_reg + 1'b1;
          end else if (read_issue) begin
            ram_count_reg <= ram_count_reg - 1'b1;
          end
          pending_reg <= read_issue;
        end
      end

      // output buffer
      always @(posedge clk) begin
        if (!rst_n || drop_all) begin
          out_count_reg <= 2'd0;
        end else if (insert && !pop) begin
          out_count_reg <= out_count_reg + 2'd1;
        end else if (pop && !insert) begin
          out_count_reg <= out_count_reg - 2'd1;
        end
      end

      always @(posedge clk) begin
        if (wiping) begin
          out_head_reg <= {WIDTH{1'b0}};
          out_next_reg <= {WIDTH{1'b0}};
        end else if (pop) begin
          out_head_reg <= (insert && out_count_reg == 2'd1) ? insert_data : out_next_reg;
          if (insert && out_count_reg == 2'd2) begin
            out_next_reg <= insert_data;
          end
        end else if (insert) begin
          if (out_count_reg == 2'd0) begin
            out_head_reg <= insert_data;
          end else begin
            out_next_reg <= insert_data;
          end
        end
      end

      assign s_ready = (count_now != FULL) && !read_issue && !wiping;
      assign m_valid = out_count_reg != 2'd0;
      assign m_data  = out_head_reg;
    end
  endgenerate

endmodule
