// Front-end FIFO testbench

`timescale 1ns / 1ps

module tb_qz_fe_fifo;

  parameter int WIDTH = 16;
  parameter int RANDOM_CYCLES = 200000;

  localparam int NUM_DEPTHS = 3;
  localparam int DEPTHS[NUM_DEPTHS] = '{2, 3, 4};

  logic                               clk;
  logic                               rst_n;
  logic                               push;
  logic                               pop;
  logic [          WIDTH-1:0]         data;
  logic [     NUM_DEPTHS-1:0]         full;
  logic [     NUM_DEPTHS-1:0]         valid;
  logic [     NUM_DEPTHS-1:0][WIDTH-1:0] head;

  int                                 cycle = 0;
  int                                 passed = 0;
  int                                 failed = 0;
  int                                 mismatches = 0;
  logic [          WIDTH-1:0]         expected[NUM_DEPTHS][$];

  // One head-register FIFO of each depth, all driven alike
  for (genvar d = 0; d < NUM_DEPTHS; d++) begin : g_dut
    qz_fe_fifo #(
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTHS[d]),
        .HEAD_REG(1'b1)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_push (push && !full[d]),
        .i_data (data),
        .o_full (full[d]),
        .i_pop  (pop && valid[d]),
        .o_valid(valid[d]),
        .o_data (head[d])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare every FIFO with its queue, then apply the cycle's pushes and pops
  task automatic check_and_step();
    @(negedge clk);
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      if (valid[d] !== (expected[d].size() != 0) || full[d] !== (expected[d].size() == DEPTHS[d]) ||
          (valid[d] && head[d] !== expected[d][0])) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display("MISMATCH cycle %0d depth %0d: valid %b full %b head %h, expected %0d entries, head %h",
                   cycle, DEPTHS[d], valid[d], full[d], head[d], expected[d].size(),
                   (expected[d].size() != 0) ? expected[d][0] : '0);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      if (!rst_n) begin
        expected[d].delete();
      end else begin
        if (pop && valid[d]) void'(expected[d].pop_front());
        if (push && !full[d]) expected[d].push_back(data);
      end
    end
  end

  task automatic drive(input bit do_push, input bit do_pop);
    push = do_push;
    pop  = do_pop;
    data = WIDTH'($urandom);
    check_and_step();
  endtask

  task automatic reset_for(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) drive(1'b0, 1'b0);
    rst_n = 1'b1;
  endtask

  task automatic finish_test(input string name, input int start_mismatches);
    if (mismatches == start_mismatches) begin
      passed++;
      $display("[%0d] %s passed", cycle, name);
    end else begin
      failed++;
      $display("[%0d] %s failed with %0d mismatches", cycle, name, mismatches - start_mismatches);
    end
  endtask

  initial begin
    int start;

    $display("front-end FIFO unit test, depths 2, 3 and 4 with a head register");
    push = 1'b0;
    pop  = 1'b0;
    data = '0;

    // Push in the first cycle after reset, then push and pop at one entry
    start = mismatches;
    reset_for(3);
    drive(1'b1, 1'b0);
    repeat (8) drive(1'b1, 1'b1);
    drive(1'b0, 1'b1);
    drive(1'b0, 1'b0);
    finish_test("push after reset, push and pop at one entry", start);

    // Fill, then push and pop at a full queue's last free place
    start = mismatches;
    repeat (4) drive(1'b1, 1'b0);
    repeat (6) drive(1'b1, 1'b1);
    repeat (5) drive(1'b0, 1'b1);
    finish_test("fill and drain", start);

    // Reset with entries queued, then push and pop at once
    start = mismatches;
    repeat (3) drive(1'b1, 1'b0);
    reset_for(1);
    drive(1'b1, 1'b1);
    drive(1'b1, 1'b1);
    drive(1'b1, 1'b0);
    drive(1'b0, 1'b1);
    repeat (3) drive(1'b0, 1'b1);
    finish_test("reset with entries queued", start);

    // Random pushes, pops and rare resets
    start = mismatches;
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if ($urandom_range(9999) == 0) reset_for(1 + $urandom_range(2));
      drive($urandom_range(2) != 0, $urandom_range(2) != 0);
      if (n % 50000 == 49999) $display("[%0d]   %0d random cycles", cycle, n + 1);
    end
    finish_test("random pushes and pops", start);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("front-end FIFO unit test failed");
    $finish;
  end

endmodule
