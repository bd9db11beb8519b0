// One-read one-write RAM

module qz_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 512,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_WORDS = 64;
  localparam int MACRO_BITS = 64;
  localparam int MACRO_ADDR_W = 6;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  if (USE_MACRO) begin : g_macro
    localparam int COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_BITS;
    localparam int SEL_ROWS = 1 << ROW_W;

    // Mark the bits of a column that hold data
    function automatic logic [MACRO_BITS-1:0] column_mask(int col);
      for (int b = 0; b < MACRO_BITS; b++) begin
        column_mask[b] = (col * MACRO_BITS + b) < WIDTH;
      end
    endfunction

    logic [       PAD_W-1:0] wr_data_pad;
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] rd_row_r;
    logic [       PAD_W-1:0] rd_data_row [SEL_ROWS];

    // Split addresses into macro row and word
    always_comb begin
      wr_data_pad = '0;
      wr_data_pad[WIDTH-1:0] = i_wr_data;
      wr_word = MACRO_ADDR_W'(i_wr_addr);
      rd_word = MACRO_ADDR_W'(i_rd_addr);
      if (ROWS > 1) begin
        wr_row = ROW_W'(i_wr_addr >> MACRO_ADDR_W);
        rd_row = ROW_W'(i_rd_addr >> MACRO_ADDR_W);
      end else begin
        wr_row = '0;
        rd_row = '0;
      end
    end

    // Remember which macro row was read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wr_en_row;
      logic rd_en_row;

      assign wr_en_row = i_wr_en && (wr_row == ROW_W'(r));
      assign rd_en_row = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (rd_en_row),
            .raddr_in (rd_word),
            .rdata_out(rd_data_row[r][c*MACRO_BITS+:MACRO_BITS]),
            .wclk     (i_clk),
            .wen_in   (wr_en_row),
            .waddr_in (wr_word),
            .wdata_in (wr_data_pad[c*MACRO_BITS+:MACRO_BITS]),
            .wmask_in (column_mask(c))
        );
      end
    end

    // Fill the select range past the last macro row
    for (genvar r = ROWS; r < SEL_ROWS; r++) begin : g_unused_row
      assign rd_data_row[r] = '0;
    end

    // Select the row read last; the macro holds its output between reads
    assign o_rd_data = rd_data_row[rd_row_r][WIDTH-1:0];

  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // Read port
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr))
  else $error("write address unknown");

  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr))
  else $error("read address unknown");

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH))
  else $error("write address past the last word");

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH))
  else $error("read address past the last word");
`endif

endmodule
