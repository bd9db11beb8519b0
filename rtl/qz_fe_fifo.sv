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
    logic [     WIDTH-1:0] back_r        [BACK];
    logic [BACK_PTR_W-1:0] back_wr_ptr_r;
    logic [BACK_PTR_W-1:0] back_rd_ptr_r;
    logic                  back_push;
    logic                  back_pop;

    // Keep the oldest entry in a register of its own, so the reader starts
    // from a flop. The head loads on every pop and while the queue is empty,
    // so the pop reaches only the load enable. A load that leaves the queue
    // empty is never read.
    assign back_push = i_push && (count_r != '0) && !((count_r == CNT_W'(1)) && i_pop);
    assign back_pop  = i_pop && (count_r > CNT_W'(1));

    always_ff @(posedge i_clk) begin
      if (i_pop || (count_r == '0)) begin
        head_r <= (count_r > CNT_W'(1)) ? back_r[back_rd_ptr_r] : i_data;
      end
    end

    // Store every push behind the head, and move the pointer only when the
    // entry stays there
    always_ff @(posedge i_clk) begin
      if (i_push) begin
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
        if (back_pop) begin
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

  // Check the head register against a plain queue of the same pushes and pops
  if (HEAD_REG) begin : g_head_check
    logic [WIDTH-1:0] model_r        [DEPTH];
    logic [PTR_W-1:0] model_wr_ptr_r;
    logic [PTR_W-1:0] model_rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (i_push) begin
        model_r[model_wr_ptr_r] <= i_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        model_wr_ptr_r <= '0;
        model_rd_ptr_r <= '0;
      end else begin
        if (i_push) begin
          model_wr_ptr_r <= (model_wr_ptr_r == LAST_PTR) ? '0 : model_wr_ptr_r + 1'b1;
        end
        if (i_pop) begin
          model_rd_ptr_r <= (model_rd_ptr_r == LAST_PTR) ? '0 : model_rd_ptr_r + 1'b1;
        end
      end
    end

    a_head_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == model_r[model_rd_ptr_r])
    else $error("FIFO head differs from the oldest entry");
  end
`endif

endmodule
