// Front-end FIFO

module qz_fe_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter bit HEAD_REG = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [CNT_W-1:0] DEPTH_CNT = CNT_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;

  // Count entries
  always_comb begin
    count_nxt = count_r;
    if (i_push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!i_push && i_pop) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_full  = (count_r == DEPTH_CNT);
  assign o_valid = (count_r != '0);

  if (!HEAD_REG) begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] wr_ptr_nxt;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [PTR_W-1:0] rd_ptr_nxt;

    // Advance pointers
    always_comb begin
      wr_ptr_nxt = wr_ptr_r;
      rd_ptr_nxt = rd_ptr_r;
      if (i_push) begin
        wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        wr_ptr_r <= wr_ptr_nxt;
        rd_ptr_r <= rd_ptr_nxt;
      end
    end

    // Store entries
    always_ff @(posedge i_clk) begin
      if (i_push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    assign o_data = mem_r[rd_ptr_r];

  end else begin : g_head_reg
    localparam int BACK = (DEPTH > 1) ? DEPTH - 1 : 1;
    localparam int BACK_PTR_W = (BACK > 1) ? $clog2(BACK) : 1;
    localparam logic [BACK_PTR_W-1:0] BACK_LAST_PTR = BACK_PTR_W'(BACK - 1);

    logic [     WIDTH-1:0] head_r;
    logic [     WIDTH-1:0] back_r         [BACK];
    logic [BACK_PTR_W-1:0] back_wr_ptr_r;
    logic [BACK_PTR_W-1:0] back_rd_ptr_r;
    logic                  head_from_push;
    logic                  head_from_back;
    logic                  back_push;

    // Keep the oldest entry in its own register, so that the reader starts
    // from a flop and not from a read mux. A push into an empty queue, or into
    // a queue whose only entry leaves, goes straight to the head.
    assign head_from_push = i_push && ((count_r == '0) || ((count_r == CNT_W'(1)) && i_pop));
    assign head_from_back = i_pop && (count_r > CNT_W'(1));
    assign back_push = i_push && !head_from_push;

    always_ff @(posedge i_clk) begin
      if (head_from_push) begin
        head_r <= i_data;
      end else if (head_from_back) begin
        head_r <= back_r[back_rd_ptr_r];
      end
    end

    // Store the entries behind the head
    always_ff @(posedge i_clk) begin
      if (back_push) begin
        back_r[back_wr_ptr_r] <= i_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        back_wr_ptr_r <= '0;
        back_rd_ptr_r <= '0;
      end else begin
        if (back_push) begin
          back_wr_ptr_r <= (back_wr_ptr_r == BACK_LAST_PTR) ? '0 : back_wr_ptr_r + 1'b1;
        end
        if (head_from_back) begin
          back_rd_ptr_r <= (back_rd_ptr_r == BACK_LAST_PTR) ? '0 : back_rd_ptr_r + 1'b1;
        end
      end
    end

    assign o_data = head_r;

    if (DEPTH < 2) begin : g_depth_check
      $error("a FIFO with a head register needs a depth of 2 or more");
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pop from an empty FIFO");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, count_r} <= {1'b0, DEPTH_CNT})
  else $error("FIFO count out of range");
`endif

endmodule
