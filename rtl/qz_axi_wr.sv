// AXI write path

module qz_axi_wr
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int AXI_DATA_W = 512,
    parameter int AXI_ID_W = 6,
    localparam int SUBCH_W = (NUM_SUBCH > 1) ? $clog2(NUM_SUBCH) : 1,
    localparam int LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W,
    localparam int STRB_W = AXI_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept,

    // AW
    input  logic                      i_axi_awvalid,
    output logic                      o_axi_awready,
    input  logic      [ AXI_ID_W-1:0] i_axi_awid,
    input  axi_addr_t                 i_axi_awaddr,
    input  logic      [AXI_LEN_W-1:0] i_axi_awlen,
    input  logic      [          2:0] i_axi_awsize,
    input  logic      [          1:0] i_axi_awburst,
    input  logic      [          0:0] i_axi_awuser,

    // W
    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    input  logic [AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [    STRB_W-1:0] i_axi_wstrb,
    input  logic                  i_axi_wlast,

    // B
    output logic                o_axi_bvalid,
    input  logic                i_axi_bready,
    output logic [AXI_ID_W-1:0] o_axi_bid,
    output logic [         1:0] o_axi_bresp,

    // Address map
    output logic       [LINE_ADDR_W-1:0] o_map_line_addr,
    input  logic       [    SUBCH_W-1:0] i_map_subch,
    input  dram_addr_t                   i_map_addr,
    input  logic                         i_map_decerr,
    input  logic                         i_map_persistent,

    // Line writes to the write queues
    output logic     [NUM_SUBCH-1:0] o_wr_valid,
    input  logic     [NUM_SUBCH-1:0] i_wr_ready,
    output wr_line_t [NUM_SUBCH-1:0] o_wr_line,

    output logic o_wr_idle,
    output logic o_persist_line
);

  localparam int BUS_SIZE = $clog2(STRB_W);
  localparam int SUBCH_SLOTS = 1 << SUBCH_W;
  localparam int PAGE_W = 12;
  localparam int SIZE_BYTES_W = LINE_OFFSET_W + 1;
  localparam logic [2:0] BUS_SIZE_ENC = 3'(BUS_SIZE);

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    axi_addr_t            addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 fence;
  } aw_req_t;

  typedef struct packed {
    logic                write;
    logic                last;
    logic [SUBCH_W-1:0]  subch;
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    wr_line_t            line;
  } wr_token_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_resp_t;

  logic                           accept;
  logic                           aw_push;
  logic                           aw_full;
  logic                           aw_valid;
  aw_req_t                        aw_in;
  aw_req_t                        aw_head;
  logic                           aw_pop;

  logic                           first_r;
  logic                           first_nxt;
  logic       [       PAGE_W-1:0] addr_r;
  logic       [       PAGE_W-1:0] addr_nxt;
  logic       [    AXI_LEN_W-1:0] count_r;
  logic       [    AXI_LEN_W-1:0] count_nxt;

  logic       [              2:0] size;
  logic       [ SIZE_BYTES_W-1:0] size_bytes;
  logic       [       PAGE_W-1:0] size_mask;
  logic       [       PAGE_W-1:0] beat_addr;
  logic       [    AXI_LEN_W-1:0] beat_index;
  logic                           last_beat;
  logic       [       PAGE_W-1:0] aligned;
  logic       [       PAGE_W-1:0] incr_addr;
  logic       [       PAGE_W-1:0] wrap_mask;
  logic       [       PAGE_W-1:0] next_addr;
  logic                           closes;
  logic                           w_fire;

  logic       [LINE_OFFSET_W-1:0] lane_low;
  logic       [LINE_OFFSET_W-1:0] lane_high;
  line_strb_t                     beat_strb;
  line_strb_t                     merged_strb;
  line_data_t                     merged_data;

  logic                           acc_valid_r;
  logic                           acc_valid_nxt;
  line_strb_t                     acc_strb_r;
  line_data_t                     acc_data_r;

  wr_token_t                      tok_in;
  logic                           tok_push;
  logic                           tok_full;
  logic                           tok_valid;
  wr_token_t                      tok_head;
  logic                           tok_pop;
  logic                           head_go;
  logic       [  SUBCH_SLOTS-1:0] wr_ready_pad;

  b_resp_t                        b_in;
  b_resp_t                        b_head;
  logic                           b_push;
  logic                           b_full;
  logic                           b_valid;

  // Gate readies with reset
  assign accept = i_accept && i_rst_n;

  // AW queue
  assign o_axi_awready = accept && !aw_full;
  assign aw_push = i_axi_awvalid && o_axi_awready;
  assign aw_in = '{
          id: i_axi_awid,
          addr: i_axi_awaddr,
          len: i_axi_awlen,
          size: i_axi_awsize,
          burst: i_axi_awburst,
          fence: i_axi_awuser[0]
      };

  qz_fe_fifo #(
      .WIDTH($bits(aw_req_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data (aw_in),
      .o_full (aw_full),
      .i_pop  (aw_pop),
      .o_valid(aw_valid),
      .o_data (aw_head)
  );

  // Beat address within the 4 KiB page
  assign size = (aw_head.size > BUS_SIZE_ENC) ? BUS_SIZE_ENC : aw_head.size;
  assign size_bytes = SIZE_BYTES_W'(1) << size;
  assign size_mask = PAGE_W'(size_bytes) - 1'b1;
  assign beat_addr = first_r ? aw_head.addr[PAGE_W-1:0] : addr_r;
  assign beat_index = first_r ? '0 : count_r;
  assign last_beat = (beat_index == aw_head.len);
  assign aligned = beat_addr & ~size_mask;
  assign incr_addr = aligned + PAGE_W'(size_bytes);
  assign wrap_mask = ((PAGE_W'(aw_head.len) + 1'b1) << size) - 1'b1;

  always_comb begin
    case (aw_head.burst)
      AXI_BURST_FIXED: next_addr = beat_addr;
      AXI_BURST_WRAP:  next_addr = (beat_addr & ~wrap_mask) | (incr_addr & wrap_mask);
      default:         next_addr = incr_addr;
    endcase
  end

  // Close the line on its last beat. Every beat of a FIXED burst lands in one
  // line, so the whole burst becomes one line write and a read never sees a
  // middle beat.
  assign closes = last_beat ||
      (next_addr[PAGE_W-1:LINE_OFFSET_W] != beat_addr[PAGE_W-1:LINE_OFFSET_W]);

  // Lanes selected by address and size
  assign lane_low = beat_addr[LINE_OFFSET_W-1:0];
  assign lane_high = aligned[LINE_OFFSET_W-1:0] | size_mask[LINE_OFFSET_W-1:0];

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      beat_strb[b] = i_axi_wstrb[b%STRB_W] && (LINE_OFFSET_W'(b) >= lane_low) &&
          (LINE_OFFSET_W'(b) <= lane_high);
    end
  end

  // Merge the beat into the open line
  always_comb begin
    merged_strb = (acc_valid_r ? acc_strb_r : '0) | beat_strb;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (beat_strb[b]) begin
        merged_data[b*8+:8] = i_axi_wdata[(b%STRB_W)*8+:8];
      end else begin
        merged_data[b*8+:8] = acc_valid_r ? acc_data_r[b*8+:8] : 8'h00;
      end
    end
  end

  assign o_map_line_addr = {aw_head.addr[AXI_ADDR_W-1:PAGE_W], beat_addr[PAGE_W-1:LINE_OFFSET_W]};

  // Keep taking W beats of accepted AWs while acceptance is off, so that every
  // accepted write completes and the write path can drain to idle.
  assign o_axi_wready = i_rst_n && aw_valid && !tok_full;
  assign w_fire = i_axi_wvalid && o_axi_wready;
  assign aw_pop = w_fire && last_beat;

  always_comb begin
    first_nxt = first_r;
    addr_nxt = addr_r;
    count_nxt = count_r;
    acc_valid_nxt = acc_valid_r;
    if (w_fire) begin
      first_nxt = last_beat;
      addr_nxt = next_addr;
      count_nxt = beat_index + 1'b1;
      acc_valid_nxt = !closes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      acc_valid_r <= 1'b0;
    end else begin
      first_r <= first_nxt;
      acc_valid_r <= acc_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r  <= addr_nxt;
    count_r <= count_nxt;
    if (w_fire && !closes) begin
      acc_strb_r <= merged_strb;
      acc_data_r <= merged_data;
    end
  end

  // Build the line token
  always_comb begin
    tok_in.write = !aw_head.fence && !i_map_decerr && (merged_strb != '0);
    tok_in.last = last_beat;
    tok_in.subch = i_map_subch;
    tok_in.id = aw_head.id;
    tok_in.resp = (i_map_decerr && !aw_head.fence) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    tok_in.line.addr = i_map_addr;
    tok_in.line.persistent = i_map_persistent;
    tok_in.line.strb = merged_strb;
    tok_in.line.data = merged_data;
  end

  // Push only lines that write, and the last token of every burst
  assign tok_push = w_fire && closes && (tok_in.write || last_beat);

  qz_fe_fifo #(
      .WIDTH($bits(wr_token_t)),
      .DEPTH(2),
      .HEAD_REG(1'b1)
  ) u_line_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (tok_push),
      .i_data (tok_in),
      .o_full (tok_full),
      .i_pop  (tok_pop),
      .o_valid(tok_valid),
      .o_data (tok_head)
  );

  // Offer the head line to its subchannel
  assign head_go = tok_valid && (!tok_head.last || !b_full);

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_wr_port
    assign o_wr_valid[s] = head_go && tok_head.write && (tok_head.subch == SUBCH_W'(s));
    assign o_wr_line[s]  = tok_head.line;
  end

  assign wr_ready_pad = SUBCH_SLOTS'(i_wr_ready);
  assign tok_pop = head_go && (!tok_head.write || wr_ready_pad[tok_head.subch]);
  assign o_wr_idle = !aw_valid && !tok_valid;
  assign o_persist_line = tok_pop && tok_head.write && tok_head.line.persistent;

  // B queue
  assign b_push = tok_pop && tok_head.last;
  assign b_in = '{id: tok_head.id, resp: tok_head.resp};

  qz_fe_fifo #(
      .WIDTH($bits(b_resp_t)),
      .DEPTH(2)
  ) u_b_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b_push),
      .i_data (b_in),
      .o_full (b_full),
      .i_pop  (o_axi_bvalid && i_axi_bready),
      .o_valid(b_valid),
      .o_data (b_head)
  );

  assign o_axi_bvalid = b_valid && i_rst_n;
  assign o_axi_bid = b_head.id;
  assign o_axi_bresp = b_head.resp;

`ifndef SYNTHESIS
  logic [31:0] aw_count_r;
  logic [31:0] b_count_r;
  logic [31:0] w_burst_count_r;
  logic [31:0] fence_tokens_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r      <= '0;
      b_count_r       <= '0;
      w_burst_count_r <= '0;
      fence_tokens_r  <= '0;
    end else begin
      aw_count_r      <= aw_count_r + 32'(aw_push);
      b_count_r       <= b_count_r + 32'(o_axi_bvalid && i_axi_bready);
      w_burst_count_r <= w_burst_count_r + 32'(w_fire && last_beat);
      if (w_fire && last_beat) begin
        fence_tokens_r <= '0;
      end else if (tok_push && aw_head.fence) begin
        fence_tokens_r <= fence_tokens_r + 1;
      end
    end
  end

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_bvalid && !i_axi_bready |=> o_axi_bvalid && $stable(
      o_axi_bid
  ) && $stable(
      o_axi_bresp
  ))
  else $error("B changed before it was taken");

  a_b_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_bvalid && i_axi_bready |-> b_count_r < aw_count_r)
  else $error("more B responses than AW requests");

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> i_axi_wlast == last_beat)
  else $error("WLAST does not match AWLEN");

  // Every W beat belongs to an accepted burst that has not ended
  a_w_of_accepted_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> w_burst_count_r < aw_count_r)
  else $error("W beat taken without an open AW");

  // The AW queue does not grow while acceptance is off
  a_no_accept_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_accept |=> u_aw_fifo.count_r <= $past(
      u_aw_fifo.count_r
  ))
  else $error("AW taken while acceptance is off");

  a_token_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_valid && tok_head.write |-> tok_head.line.strb != '0)
  else $error("line write without strobes");

  // A fence burst leaves exactly one token, with its last beat, and no line write
  a_fence_one_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire && last_beat && aw_head.fence |->
      fence_tokens_r == 0 && tok_push && !tok_in.write)
  else $error("fence burst produced a line write or more than one token");

  a_acc_same_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire && !closes |-> next_addr[PAGE_W-1:LINE_OFFSET_W] == beat_addr[PAGE_W-1:LINE_OFFSET_W])
  else $error("beats of two lines merged into one line write");

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_wr_assert
    a_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_valid[s] && !i_wr_ready[s] |=> o_wr_valid[s] && $stable(
        o_wr_line[s]
    ))
    else $error("line write changed before it was taken");
  end
`endif

endmodule
