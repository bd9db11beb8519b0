// AXI read path

module qz_axi_rd
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int AXI_DATA_W = 512,
    parameter int AXI_ID_W = 6,
    localparam int SUBCH_W = (NUM_SUBCH > 1) ? $clog2(NUM_SUBCH) : 1,
    parameter int META_W = 3 * LINE_OFFSET_W + 4,
    localparam int LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept,

    // AR
    input  logic                      i_axi_arvalid,
    output logic                      o_axi_arready,
    input  logic      [ AXI_ID_W-1:0] i_axi_arid,
    input  axi_addr_t                 i_axi_araddr,
    input  logic      [AXI_LEN_W-1:0] i_axi_arlen,
    input  logic      [          2:0] i_axi_arsize,
    input  logic      [          1:0] i_axi_arburst,

    // R
    output logic                  o_axi_rvalid,
    input  logic                  i_axi_rready,
    output logic [  AXI_ID_W-1:0] o_axi_rid,
    output logic [AXI_DATA_W-1:0] o_axi_rdata,
    output logic [           1:0] o_axi_rresp,
    output logic                  o_axi_rlast,
    output logic [           0:0] o_axi_ruser,

    // Address map
    output logic       [LINE_ADDR_W-1:0] o_map_line_addr,
    input  logic       [    SUBCH_W-1:0] i_map_subch,
    input  dram_addr_t                   i_map_addr,
    input  logic                         i_map_decerr,

    // Line reads to the read queues
    output logic     [NUM_SUBCH-1:0] o_rd_valid,
    input  logic     [NUM_SUBCH-1:0] i_rd_ready,
    output rd_line_t [NUM_SUBCH-1:0] o_rd_line,

    // Reorder buffer
    input  logic       [NUM_SUBCH-1:0]            i_free_valid,
    input  logic       [NUM_SUBCH-1:0][TAG_W-1:0] i_free_tag,
    output logic                                  o_alloc_valid,
    output logic       [  SUBCH_W-1:0]            o_alloc_subch,
    output logic       [ AXI_ID_W-1:0]            o_alloc_id,
    output logic       [   META_W-1:0]            o_alloc_meta,
    output logic                                  o_err_valid,
    output logic       [ AXI_ID_W-1:0]            o_err_id,
    output logic       [   META_W-1:0]            o_err_meta,
    input  logic                                  i_err_ready,
    input  logic                                  i_line_valid,
    input  logic       [ AXI_ID_W-1:0]            i_line_id,
    input  logic       [   META_W-1:0]            i_line_meta,
    input  logic                                  i_line_poison,
    input  logic                                  i_line_decerr,
    input  line_data_t                            i_line_data,
    output logic                                  o_line_pop,

    output logic o_idle
);

  localparam int STRB_W = AXI_DATA_W / 8;
  localparam int SUBCH_SLOTS = 1 << SUBCH_W;
  localparam int BUS_SIZE = $clog2(STRB_W);
  localparam int PAGE_W = 12;
  localparam int COUNT_W = AXI_LEN_W + 1;
  localparam int SIZE_BYTES_W = LINE_OFFSET_W + 1;
  localparam int BUS_BEATS = LINE_BITS / AXI_DATA_W;
  localparam logic [2:0] BUS_SIZE_ENC = 3'(BUS_SIZE);
  localparam logic [LINE_OFFSET_W-1:0] LINE_MASK = '1;

  // AR entry with the size and wrap terms of its burst
  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    axi_addr_t                addr;
    logic [AXI_LEN_W-1:0]     len;
    logic [2:0]               size;
    logic                     fixed;
    logic                     wrap_in_line;
    logic [PAGE_W-1:0]        step_mask;
    logic [LINE_OFFSET_W-1:0] line_wrap_mask;
  } ar_req_t;

  // Beats of one line segment of a burst
  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] offset;
    logic [2:0]               size;
    logic [LINE_OFFSET_W-1:0] wrap_mask;
    logic [LINE_OFFSET_W-1:0] beats_m1;
    logic                     last;
  } seg_meta_t;

  if (META_W != $bits(seg_meta_t)) begin : g_meta_width_check
    $error("META_W must equal the width of seg_meta_t");
  end

  logic                          accept;
  logic                          ar_push;
  logic                          ar_full;
  logic                          ar_valid;
  ar_req_t                       ar_in;
  ar_req_t                       ar_head;
  logic                          ar_pop;

  logic      [              2:0] in_size;
  logic      [       PAGE_W-1:0] in_container;
  logic      [       PAGE_W-1:0] in_wrap_mask;
  logic                          in_wrap_in_line;
  logic      [       PAGE_W-1:0] in_step_mask;

  logic                          first_r;
  logic                          first_nxt;
  logic      [       PAGE_W-1:0] addr_r;
  logic      [       PAGE_W-1:0] addr_nxt;
  logic      [    AXI_LEN_W-1:0] left_r;
  logic      [    AXI_LEN_W-1:0] left_nxt;

  logic      [       PAGE_W-1:0] seg_addr;
  logic      [    AXI_LEN_W-1:0] left;
  logic      [LINE_OFFSET_W-1:0] line_left;
  logic                          seg_last;
  logic      [LINE_OFFSET_W-1:0] seg_beats_m1;
  logic      [       PAGE_W-1:0] next_line;
  logic      [       PAGE_W-1:0] next_addr;
  seg_meta_t                     seg_meta;
  logic                          split_go;

  logic                          s1_valid_r;
  logic      [     AXI_ID_W-1:0] s1_id_r;
  logic      [  LINE_ADDR_W-1:0] s1_line_r;
  seg_meta_t                     s1_meta_r;
  logic                          s1_fire;
  logic                          s1_can_alloc;
  logic      [  SUBCH_SLOTS-1:0] free_valid_pad;
  logic      [    NUM_SUBCH-1:0] rd_held;
  logic      [  SUBCH_SLOTS-1:0] rd_held_pad;

  logic      [    NUM_SUBCH-1:0] rd_valid_r;
  logic      [    NUM_SUBCH-1:0] rd_valid_nxt;
  rd_line_t  [    NUM_SUBCH-1:0] rd_line_r;

  seg_meta_t                     line_meta;
  logic                          beat_first_r;
  logic      [LINE_OFFSET_W-1:0] beat_offset_r;
  logic      [LINE_OFFSET_W-1:0] beat_count_r;
  logic      [LINE_OFFSET_W-1:0] beat_offset;
  logic      [LINE_OFFSET_W-1:0] beat_count;
  logic      [LINE_OFFSET_W-1:0] beat_size_mask;
  logic      [LINE_OFFSET_W-1:0] beat_next;
  logic                          line_done;
  logic                          r_fire;

  // Gate readies with reset
  assign accept = i_accept && i_rst_n;

  // Form the size and wrap terms of a burst as it enters the AR queue
  assign in_size = (i_axi_arsize > BUS_SIZE_ENC) ? BUS_SIZE_ENC : i_axi_arsize;
  assign in_container = PAGE_W'(COUNT_W'(i_axi_arlen) + 1'b1) << in_size;
  assign in_wrap_mask = in_container - 1'b1;
  assign in_wrap_in_line = (i_axi_arburst == AXI_BURST_WRAP) && (in_container <= PAGE_W'(LINE_BYTES));

  // Bits of the address that step to the next line
  always_comb begin
    case (i_axi_arburst)
      AXI_BURST_FIXED: in_step_mask = '0;
      AXI_BURST_WRAP:  in_step_mask = in_wrap_mask;
      default:         in_step_mask = '1;
    endcase
  end

  // AR queue
  assign o_axi_arready = accept && !ar_full;
  assign ar_push = i_axi_arvalid && o_axi_arready;
  assign ar_in = '{
          id: i_axi_arid,
          addr: i_axi_araddr,
          len: i_axi_arlen,
          size: in_size,
          fixed: (i_axi_arburst == AXI_BURST_FIXED),
          wrap_in_line: in_wrap_in_line,
          step_mask: in_step_mask,
          line_wrap_mask: in_wrap_in_line ? in_wrap_mask[LINE_OFFSET_W-1:0] : LINE_MASK
      };

  qz_fe_fifo #(
      .WIDTH($bits(ar_req_t)),
      .DEPTH(2),
      .HEAD_REG(1'b1)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_push),
      .i_data (ar_in),
      .o_full (ar_full),
      .i_pop  (ar_pop),
      .o_valid(ar_valid),
      .o_data (ar_head)
  );

  // Segment of the head burst within its line
  assign seg_addr = first_r ? ar_head.addr[PAGE_W-1:0] : addr_r;
  assign left = first_r ? ar_head.len : left_r;
  assign line_left = ~seg_addr[LINE_OFFSET_W-1:0] >> ar_head.size;

  always_comb begin
    if (ar_head.fixed) begin
      seg_last = (left == '0);
      seg_beats_m1 = '0;
    end else if (ar_head.wrap_in_line || (AXI_LEN_W'(line_left) >= left)) begin
      seg_last = 1'b1;
      seg_beats_m1 = LINE_OFFSET_W'(left);
    end else begin
      seg_last = 1'b0;
      seg_beats_m1 = line_left;
    end
  end

  // Step to the next line. A segment that is not the last ends at a line
  // boundary, so the next address does not wait for the segment length.
  assign next_line = {seg_addr[PAGE_W-1:LINE_OFFSET_W] + 1'b1, LINE_OFFSET_W'(0)};
  assign next_addr = (seg_addr & ~ar_head.step_mask) | (next_line & ar_head.step_mask);

  assign seg_meta = '{
          offset: seg_addr[LINE_OFFSET_W-1:0],
          size: ar_head.size,
          wrap_mask: ar_head.line_wrap_mask,
          beats_m1: seg_beats_m1,
          last: seg_last
      };

  // Advance the splitter
  assign split_go = ar_valid && (!s1_valid_r || s1_fire);
  assign ar_pop = split_go && seg_last;

  always_comb begin
    first_nxt = first_r;
    addr_nxt  = addr_r;
    left_nxt  = left_r;
    if (split_go) begin
      first_nxt = seg_last;
      addr_nxt  = next_addr;
      left_nxt  = left - AXI_LEN_W'(ar_head.fixed ? '0 : line_left) - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
    end else begin
      first_r <= first_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r <= addr_nxt;
    left_r <= left_nxt;
  end

  // Line request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (split_go) begin
      s1_valid_r <= 1'b1;
    end else if (s1_fire) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (split_go) begin
      s1_id_r   <= ar_head.id;
      s1_line_r <= {ar_head.addr[AXI_ADDR_W-1:PAGE_W], seg_addr[PAGE_W-1:LINE_OFFSET_W]};
      s1_meta_r <= seg_meta;
    end
  end

  assign o_map_line_addr = s1_line_r;

  // Take a tag, or send a DECERR line to the reorder buffer
  assign free_valid_pad = SUBCH_SLOTS'(i_free_valid);
  assign rd_held = rd_valid_r & ~i_rd_ready;
  assign rd_held_pad = SUBCH_SLOTS'(rd_held);
  assign s1_can_alloc = free_valid_pad[i_map_subch] && !rd_held_pad[i_map_subch];
  assign o_alloc_valid = s1_valid_r && !i_map_decerr && s1_can_alloc;
  assign o_alloc_subch = i_map_subch;
  assign o_alloc_id = s1_id_r;
  assign o_alloc_meta = s1_meta_r;
  assign o_err_valid = s1_valid_r && i_map_decerr;
  assign o_err_id = s1_id_r;
  assign o_err_meta = s1_meta_r;
  assign s1_fire = o_alloc_valid || (o_err_valid && i_err_ready);

  // Line reads, one register per subchannel
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      rd_valid_nxt[s] = rd_valid_r[s] && !i_rd_ready[s];
      if (o_alloc_valid && (i_map_subch == SUBCH_W'(s))) begin
        rd_valid_nxt[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= rd_valid_nxt;
    end
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_rd_port
    always_ff @(posedge i_clk) begin
      if (o_alloc_valid && (i_map_subch == SUBCH_W'(s))) begin
        rd_line_r[s].addr <= i_map_addr;
        rd_line_r[s].tag  <= i_free_tag[s];
      end
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_idle = !ar_valid && !s1_valid_r && (rd_valid_r == '0);
  assign o_rd_line = rd_line_r;

  // R beats of the head line
  assign line_meta = i_line_meta;
  assign beat_offset = beat_first_r ? line_meta.offset : beat_offset_r;
  assign beat_count = beat_first_r ? '0 : beat_count_r;
  assign line_done = (beat_count == line_meta.beats_m1);
  assign beat_size_mask = LINE_OFFSET_W'((SIZE_BYTES_W'(1) << line_meta.size) - 1'b1);
  assign beat_next = (beat_offset & ~line_meta.wrap_mask) |
      (((beat_offset & ~beat_size_mask) + beat_size_mask + 1'b1) & line_meta.wrap_mask);

  // Pop without the reset gate of RVALID. The reorder buffer is reset in the
  // same cycle, and the reset net stays off its credit path.
  assign r_fire = o_axi_rvalid && i_axi_rready;
  assign o_line_pop = i_line_valid && i_axi_rready && line_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_first_r <= 1'b1;
    end else if (r_fire) begin
      beat_first_r <= line_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      beat_offset_r <= beat_next;
      beat_count_r  <= beat_count + 1'b1;
    end
  end

  assign o_axi_rvalid = i_line_valid && i_rst_n;
  assign o_axi_rid = i_line_id;
  assign o_axi_rlast = line_meta.last && line_done;
  assign o_axi_ruser = i_line_poison;

  always_comb begin
    if (i_line_decerr) begin
      o_axi_rresp = AXI_RESP_DECERR;
    end else if (i_line_poison) begin
      o_axi_rresp = AXI_RESP_SLVERR;
    end else begin
      o_axi_rresp = AXI_RESP_OKAY;
    end
  end

  // Put the line bytes on their natural lanes
  if (BUS_BEATS > 1) begin : g_narrow_bus
    localparam int PART_W = $clog2(BUS_BEATS);
    assign o_axi_rdata = i_line_data[beat_offset[LINE_OFFSET_W-1-:PART_W]*AXI_DATA_W+:AXI_DATA_W];
  end else begin : g_full_bus
    assign o_axi_rdata = i_line_data;
  end

`ifndef SYNTHESIS
  logic [31:0] ar_count_r;
  logic [31:0] rlast_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_count_r <= '0;
      rlast_count_r <= '0;
    end else begin
      ar_count_r <= ar_count_r + 32'(ar_push);
      rlast_count_r <= rlast_count_r + 32'(r_fire && o_axi_rlast);
    end
  end

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_rvalid && !i_axi_rready |=> o_axi_rvalid && $stable(
      o_axi_rid
  ) && $stable(
      o_axi_rdata
  ) && $stable(
      o_axi_rresp
  ) && $stable(
      o_axi_rlast
  ) && $stable(
      o_axi_ruser
  ))
  else $error("R changed before it was taken");

  a_rlast_after_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_fire && o_axi_rlast |-> rlast_count_r < ar_count_r)
  else $error("more R bursts than AR requests");

  // The AR queue does not grow while acceptance is off
  a_no_accept_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_accept |=> u_ar_fifo.count_r <= $past(
      u_ar_fifo.count_r
  ))
  else $error("AR taken while acceptance is off");

  a_segment_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      split_go |-> AXI_LEN_W'(seg_beats_m1) <= left && (!seg_last || AXI_LEN_W'(seg_beats_m1) == left))
  else $error("line segment longer than the rest of its burst");

  a_segment_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      split_go && !ar_head.wrap_in_line |->
      (int'(seg_addr[LINE_OFFSET_W-1:0]) >> ar_head.size) + int'(seg_beats_m1) < (LINE_BYTES >> ar_head.size))
  else $error("line segment crosses its line");

  a_wrap_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      split_go && ar_head.wrap_in_line |-> (int'(left) + 1) << ar_head.size <= LINE_BYTES)
  else $error("wrapping burst longer than a line");

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_rd_assert
    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_valid[s] && !i_rd_ready[s] |=> o_rd_valid[s] && $stable(
        o_rd_line[s]
    ))
    else $error("line read changed before it was taken");
  end
`endif

endmodule
