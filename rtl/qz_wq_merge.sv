// Write-data RAM and its read-merge-write pipeline

module qz_wq_merge
  import qz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Merge operations, in order
    input  logic                      i_op_valid,
    output logic                      o_op_ready,
    input  logic       [WQ_IDX_W-1:0] i_op_slot,
    input  logic                      i_op_read,
    input  line_strb_t                i_op_mask,
    input  line_data_t                i_op_data,
    output logic       [WQ_DEPTH-1:0] o_busy,
    input  logic       [WQ_IDX_W-1:0] i_query_slot,
    output logic                      o_query_busy,

    // WR data read-out
    input  logic                    i_rdout_valid,
    input  logic     [WQ_IDX_W-1:0] i_rdout_slot,
    input  logic                    i_rdout_poison,
    output logic                    o_wr_data_valid,
    output wr_data_t                o_wr_data,

    // Forward reads
    input  logic                      i_fwd_valid,
    output logic                      o_fwd_ready,
    input  logic       [WQ_IDX_W-1:0] i_fwd_slot,
    input  logic       [   TAG_W-1:0] i_fwd_tag,
    input  logic                      i_fwd_poison,
    output logic                      o_fwd_ret_valid,
    output logic       [   TAG_W-1:0] o_fwd_ret_tag,
    output logic                      o_fwd_ret_poison,
    output line_data_t                o_fwd_ret_data
);

  typedef logic [WQ_IDX_W-1:0] slot_t;

  typedef enum logic [1:0] {
    READ_NONE,
    READ_WR,
    READ_MERGE,
    READ_FWD
  } read_src_e;

  // Stage 0: RAM read
  logic                   s0_valid_r;
  slot_t                  s0_slot_r;
  logic                   s0_read_r;
  line_strb_t             s0_mask_r;
  line_data_t             s0_data_r;

  // Stage 1: merge
  logic                   s1_valid_r;
  slot_t                  s1_slot_r;
  logic                   s1_read_r;
  line_strb_t             s1_mask_r;
  line_data_t             s1_data_r;
  line_data_t             s1_base;
  line_data_t             s1_word;

  // Stage 2: RAM write
  logic                   s2_valid_r;
  slot_t                  s2_slot_r;
  line_data_t             s2_word_r;

  // Stage 3: word written last cycle, not yet visible to a read issued then
  logic                   s3_valid_r;
  slot_t                  s3_slot_r;
  line_data_t             s3_word_r;

  logic                   s0_stall;
  logic                   s0_advance;
  logic                   merge_read;
  logic                   fwd_take;

  logic                   ram_rd_en;
  slot_t                  ram_rd_addr;
  line_data_t             ram_rd_data;
  read_src_e              read_src;
  read_src_e              read_src_r;
  logic       [TAG_W-1:0] fwd_tag_r;
  logic                   fwd_poison_r;
  logic                   rdout_poison_r;

  // Give the read port to WR read-out, then the pipeline, then forwards
  assign s0_stall = s0_valid_r && s0_read_r && i_rdout_valid;
  assign s0_advance = s0_valid_r && !s0_stall;
  assign merge_read = s0_advance && s0_read_r;
  assign o_op_ready = !s0_stall;
  assign o_fwd_ready = !i_rdout_valid && !(s0_valid_r && s0_read_r);
  assign fwd_take = i_fwd_valid && o_fwd_ready;

  always_comb begin
    ram_rd_en   = 1'b1;
    ram_rd_addr = i_fwd_slot;
    read_src    = READ_FWD;
    if (i_rdout_valid) begin
      ram_rd_addr = i_rdout_slot;
      read_src    = READ_WR;
    end else if (merge_read) begin
      ram_rd_addr = s0_slot_r;
      read_src    = READ_MERGE;
    end else if (!fwd_take) begin
      ram_rd_en = 1'b0;
      read_src  = READ_NONE;
    end
  end

  // Load stage 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else if (o_op_ready) begin
      s0_valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_op_ready && i_op_valid) begin
      s0_slot_r <= i_op_slot;
      s0_read_r <= i_op_read;
      s0_mask_r <= i_op_mask;
      s0_data_r <= i_op_data;
    end
  end

  // Advance to the merge stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_advance) begin
      s1_slot_r <= s0_slot_r;
      s1_read_r <= s0_read_r;
      s1_mask_r <= s0_mask_r;
      s1_data_r <= s0_data_r;
    end
  end

  // Take the newest copy of the word: stage 2, stage 3, then the RAM
  always_comb begin
    if (!s1_read_r) begin
      s1_base = '0;
    end else if (s2_valid_r && s2_slot_r == s1_slot_r) begin
      s1_base = s2_word_r;
    end else if (s3_valid_r && s3_slot_r == s1_slot_r) begin
      s1_base = s3_word_r;
    end else begin
      s1_base = ram_rd_data;
    end
  end

  // Merge the operation's bytes over the base word
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      s1_word[b*8+:8] = s1_mask_r[b] ? s1_data_r[b*8+:8] : s1_base[b*8+:8];
    end
  end

  // Write stage and the stage that covers the RAM's read-old-data cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_slot_r <= s1_slot_r;
      s2_word_r <= s1_word;
    end
    if (s2_valid_r) begin
      s3_slot_r <= s2_slot_r;
      s3_word_r <= s2_word_r;
    end
  end

  // Mark slots with an operation not yet written
  // The marks are registered from the stages' next contents, because the
  // candidate checks of both queues read them early in the cycle.
  logic [WQ_DEPTH-1:0] busy_r;
  logic [WQ_DEPTH-1:0] busy_nxt;

  always_comb begin
    busy_nxt = '0;
    if (o_op_ready) begin
      if (i_op_valid) busy_nxt[i_op_slot] = 1'b1;
    end else if (s0_valid_r) begin
      busy_nxt[s0_slot_r] = 1'b1;
    end
    if (s0_advance) busy_nxt[s0_slot_r] = 1'b1;
    if (s1_valid_r) busy_nxt[s1_slot_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  assign o_busy = busy_r;

  // Compare the queried slot with stage 0 only
  // The slot queried is the WR candidate's, which was not busy when it was
  // picked or kept in the last cycle, so it cannot sit in a later stage.
  assign o_query_busy = s0_valid_r && (s0_slot_r == i_query_slot);

  qz_ram_1r1w #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(LINE_BITS)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s2_valid_r),
      .i_wr_addr(s2_slot_r),
      .i_wr_data(s2_word_r),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // Route the read data by its requester
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_src_r <= READ_NONE;
    end else begin
      read_src_r <= read_src;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_take) begin
      fwd_tag_r    <= i_fwd_tag;
      fwd_poison_r <= i_fwd_poison;
    end
    if (i_rdout_valid) begin
      rdout_poison_r <= i_rdout_poison;
    end
  end

  assign o_wr_data_valid  = read_src_r == READ_WR;
  assign o_wr_data.poison = rdout_poison_r;
  assign o_wr_data.data   = ram_rd_data;

  assign o_fwd_ret_valid  = read_src_r == READ_FWD;
  assign o_fwd_ret_tag    = fwd_tag_r;
  assign o_fwd_ret_poison = fwd_poison_r;
  assign o_fwd_ret_data   = ram_rd_data;

`ifndef SYNTHESIS
  a_op_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> o_op_ready)
  else $error("merge operation offered while stage 0 stalls");

  a_busy_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy == ((s0_valid_r ? (WQ_DEPTH'(1) << s0_slot_r) : '0) |
                 (s1_valid_r ? (WQ_DEPTH'(1) << s1_slot_r) : '0) |
                 (s2_valid_r ? (WQ_DEPTH'(1) << s2_slot_r) : '0)))
  else $error("busy marks differ from the pipeline stages");

  a_rdout_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdout_valid |-> !o_busy[i_rdout_slot])
  else $error("WR read-out of a slot with a merge in flight");

  a_fwd_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_take |-> !o_busy[i_fwd_slot])
  else $error("forward read of a slot with a merge in flight");

  a_new_slot_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && !s1_read_r |-> !(s2_valid_r && s2_slot_r == s1_slot_r)
          && !(s3_valid_r && s3_slot_r == s1_slot_r))
  else $error("new slot met a merge of its previous line");

  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_rdout_valid, merge_read, fwd_take}
  ))
  else $error("two requesters on the RAM read port");
`endif

endmodule
