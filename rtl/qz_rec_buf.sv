// Record buffer with several inputs

module qz_rec_buf #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 4,
    parameter  int INPUTS = 3,
    localparam int CNT_W  = $clog2(DEPTH) + 1,
    localparam int DROP_W = $clog2(INPUTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Records of one cycle, stored in input order while there is room
    input  logic [INPUTS-1:0]            i_valid,
    input  logic [INPUTS-1:0][WIDTH-1:0] i_entry,
    output logic [DROP_W-1:0]            o_dropped,

    // Oldest record
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_head,
    output logic [CNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [CNT_W-1:0] DEPTH_CNT = CNT_W'(DEPTH);

  logic [ WIDTH-1:0]            mem_r     [DEPTH];
  logic [ PTR_W-1:0]            wr_ptr_r;
  logic [ PTR_W-1:0]            rd_ptr_r;
  logic [ CNT_W-1:0]            count_r;
  logic                         pop;
  logic [ CNT_W-1:0]            space;
  logic [ CNT_W-1:0]            accepted;
  logic [DROP_W-1:0]            dropped;
  logic [INPUTS-1:0]            push;
  logic [INPUTS-1:0][PTR_W-1:0] push_slot;

  // A pop frees its place for a record of the same cycle
  assign pop = i_pop && (count_r != '0);

  always_comb begin
    space    = DEPTH_CNT - count_r + CNT_W'(pop);
    accepted = '0;
    dropped  = '0;
    for (int i = 0; i < INPUTS; i++) begin
      push[i]      = 1'b0;
      push_slot[i] = wr_ptr_r + PTR_W'(accepted);
      if (i_valid[i]) begin
        if (accepted < space) begin
          push[i]  = 1'b1;
          accepted = accepted + 1'b1;
        end else begin
          dropped = dropped + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(accepted);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      count_r  <= count_r + accepted - CNT_W'(pop);
    end
  end

  // Store records
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      if (push[i]) begin
        mem_r[push_slot[i]] <= i_entry[i];
      end
    end
  end

  assign o_dropped = dropped;
  assign o_valid   = count_r != '0;
  assign o_head    = mem_r[rd_ptr_r];
  assign o_count   = count_r;

`ifndef SYNTHESIS
  initial begin
    a_depth_power_of_two :
    assert (DEPTH == (1 << PTR_W))
    else $error("record buffer depth must be a power of two");
  end

  // Compare with a model of the buffer: records in arrival order, the lowest
  // input first, each stored while the buffer holds fewer than DEPTH after
  // the pop of the cycle
  logic [WIDTH-1:0] model_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      int lost;
      a_count_matches :
      assert (32'(o_count) == model_q.size())
      else $error("record buffer holds %0d records, model %0d", o_count, model_q.size());
      if (model_q.size() != 0) begin
        a_head_oldest :
        assert (o_valid && o_head == model_q[0])
        else $error("record buffer head is not the oldest record");
      end
      if (i_pop && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      lost = 0;
      for (int i = 0; i < INPUTS; i++) begin
        if (i_valid[i]) begin
          if (model_q.size() < DEPTH) begin
            model_q.push_back(i_entry[i]);
          end else begin
            lost++;
          end
        end
      end
      a_lost_only_when_full :
      assert (32'(o_dropped) == lost)
      else $error("record buffer lost %0d records, model %0d", o_dropped, lost);
    end
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_pop}))
  else $error("record valid or pop unknown");
`endif

endmodule
