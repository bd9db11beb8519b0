// Single-port RAM

module qz_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int FLOP_MAX_BITS = 4096;

  // Single-port macros of the platform
  localparam int NUM_MACROS = 9;
  localparam int MACRO_WORDS[NUM_MACROS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int MACRO_BITS[NUM_MACROS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};

  // Pick the deep enough macro with the least area after tiling the width
  function automatic int pick_macro();
    int best;
    int best_bits;
    int bits;
    best = -1;
    best_bits = 0;
    if (DEPTH * WIDTH > FLOP_MAX_BITS) begin
      for (int m = 0; m < NUM_MACROS; m++) begin
        bits = MACRO_WORDS[m] * MACRO_BITS[m] * ((WIDTH + MACRO_BITS[m] - 1) / MACRO_BITS[m]);
        if (MACRO_WORDS[m] >= DEPTH && (best < 0 || bits < best_bits)) begin
          best = m;
          best_bits = bits;
        end
      end
    end
    return best;
  endfunction

  localparam int MACRO = pick_macro();

  if (MACRO >= 0) begin : g_macro
    localparam int WORDS = MACRO_WORDS[MACRO];
    localparam int BITS = MACRO_BITS[MACRO];
    localparam int WORD_W = $clog2(WORDS);
    localparam int COLS = (WIDTH + BITS - 1) / BITS;
    localparam int PAD_W = COLS * BITS;

    logic [ PAD_W-1:0] wr_data_pad;
    // The pad bits of the last column are written as 0 and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ PAD_W-1:0] rd_data_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WORD_W-1:0] word;

    // Widen address and data to the macro
    always_comb begin
      wr_data_pad = '0;
      wr_data_pad[WIDTH-1:0] = i_wr_data;
      word = WORD_W'(i_addr);
    end

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [BITS-1:0] wd;
      logic [BITS-1:0] rd;

      assign wd = wr_data_pad[c*BITS+:BITS];
      assign rd_data_pad[c*BITS+:BITS] = rd;

      case (MACRO)
        0: begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        1: begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        2: begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        3: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        5: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        6: begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        7: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        default:
        begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en),
              .we_in  (i_wr),
              .addr_in(word),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      endcase
    end

    assign o_rd_data = rd_data_pad[WIDTH-1:0];

  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write or read one word
    always_ff @(posedge i_clk) begin
      if (i_en && i_wr) begin
        mem_r[i_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) begin
        rd_data_r <= mem_r[i_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_wr) && !$isunknown(i_addr))
  else $error("access with unknown direction or address");

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("address past the last word");
`endif

endmodule
