// Reset check of the control outputs

`timescale 1ns / 1ps

module tb_gate_reset;
  import qz_pkg::*;

  // GATE is 1 for the netlist, whose top has no parameters
  parameter bit GATE = 1;
  parameter int RESET_CYCLES = 8;
  // The idle phase outlasts the start-up wait that follows reset (about 2,100
  // cycles), so that an unknown enable can reach the outputs before CTRL is written.
  parameter int IDLE_CYCLES = 2500;
  parameter int START_CYCLES = 4000;
  parameter int RUN_CYCLES = 600;
  parameter int MAX_REPORTS = 20;

  localparam int NUM_SUBCH = 1;
  localparam int NUM_RANKS = 1;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_ID_W = 6;
  localparam int STRB_W = AXI_DATA_W / 8;
  localparam logic [APB_ADDR_W-1:0] CTRL_ADDR = 12'h008;
  localparam logic [APB_ADDR_W-1:0] STATUS_ADDR = 12'h00c;
  localparam logic [APB_DATA_W-1:0] CTRL_ENABLE = 32'h1;
  localparam logic [APB_DATA_W-1:0] STATUS_RUNNING = 32'h1;

  logic                                  i_clk;
  logic                                  i_rst_n;
  logic                                  i_axi_awvalid;
  logic                                  o_axi_awready;
  logic [  AXI_ID_W-1:0]                 i_axi_awid;
  logic [AXI_ADDR_W-1:0]                 i_axi_awaddr;
  logic [ AXI_LEN_W-1:0]                 i_axi_awlen;
  logic [           2:0]                 i_axi_awsize;
  logic [           1:0]                 i_axi_awburst;
  logic                                  i_axi_awlock;
  logic [           3:0]                 i_axi_awcache;
  logic [           2:0]                 i_axi_awprot;
  logic [           3:0]                 i_axi_awqos;
  logic [           0:0]                 i_axi_awuser;
  logic                                  i_axi_wvalid;
  logic                                  o_axi_wready;
  logic [AXI_DATA_W-1:0]                 i_axi_wdata;
  logic [    STRB_W-1:0]                 i_axi_wstrb;
  logic                                  i_axi_wlast;
  logic                                  o_axi_bvalid;
  logic                                  i_axi_bready;
  logic [  AXI_ID_W-1:0]                 o_axi_bid;
  logic [           1:0]                 o_axi_bresp;
  logic                                  i_axi_arvalid;
  logic                                  o_axi_arready;
  logic [  AXI_ID_W-1:0]                 i_axi_arid;
  logic [AXI_ADDR_W-1:0]                 i_axi_araddr;
  logic [ AXI_LEN_W-1:0]                 i_axi_arlen;
  logic [           2:0]                 i_axi_arsize;
  logic [           1:0]                 i_axi_arburst;
  logic                                  i_axi_arlock;
  logic [           3:0]                 i_axi_arcache;
  logic [           2:0]                 i_axi_arprot;
  logic [           3:0]                 i_axi_arqos;
  logic                                  o_axi_rvalid;
  logic                                  i_axi_rready;
  logic [  AXI_ID_W-1:0]                 o_axi_rid;
  logic [AXI_DATA_W-1:0]                 o_axi_rdata;
  logic [           1:0]                 o_axi_rresp;
  logic                                  o_axi_rlast;
  logic [           0:0]                 o_axi_ruser;
  logic                                  i_apb_psel;
  logic                                  i_apb_penable;
  logic                                  i_apb_pwrite;
  logic [APB_ADDR_W-1:0]                 i_apb_paddr;
  logic [APB_DATA_W-1:0]                 i_apb_pwdata;
  logic                                  o_apb_pready;
  logic [APB_DATA_W-1:0]                 o_apb_prdata;
  logic                                  o_apb_pslverr;
  logic                                  o_irq;
  logic                                  i_adr_req;
  logic                                  o_adr_done;
  logic                                  i_phy_init_done;
  logic [ NUM_SUBCH-1:0]                 o_phy_row_valid;
  logic [ NUM_SUBCH-1:0][           3:0] o_phy_row_cmd;
  logic [ NUM_SUBCH-1:0][    RANK_W-1:0] o_phy_row_rank;
  logic [ NUM_SUBCH-1:0][      BG_W-1:0] o_phy_row_bg;
  logic [ NUM_SUBCH-1:0][    BANK_W-1:0] o_phy_row_bank;
  logic [ NUM_SUBCH-1:0][     ROW_W-1:0] o_phy_row_row;
  logic [ NUM_SUBCH-1:0]                 o_phy_col_valid;
  logic [ NUM_SUBCH-1:0]                 o_phy_col_wr;
  logic [ NUM_SUBCH-1:0]                 o_phy_col_ap;
  logic [ NUM_SUBCH-1:0][    RANK_W-1:0] o_phy_col_rank;
  logic [ NUM_SUBCH-1:0][      BG_W-1:0] o_phy_col_bg;
  logic [ NUM_SUBCH-1:0][    BANK_W-1:0] o_phy_col_bank;
  logic [ NUM_SUBCH-1:0][     COL_W-1:0] o_phy_col_col;
  logic [ NUM_SUBCH-1:0]                 o_phy_wrdata_valid;
  logic [ NUM_SUBCH-1:0][PHY_DATA_W-1:0] o_phy_wrdata;
  logic [ NUM_SUBCH-1:0]                 i_phy_rddata_valid;
  logic [ NUM_SUBCH-1:0][PHY_DATA_W-1:0] i_phy_rddata;

  // Controller, netlist or RTL
  if (GATE) begin : g_gate
    qz_dmc u_dmc (.*);
  end else begin : g_rtl
    qz_dmc #(
        .NUM_SUBCH (NUM_SUBCH),
        .NUM_RANKS (NUM_RANKS),
        .AXI_DATA_W(AXI_DATA_W),
        .AXI_ID_W  (AXI_ID_W)
    ) u_dmc (.*);
  end

  // Control outputs, one bit each
  localparam int NUM_CONTROLS = 9 + 3 * NUM_SUBCH;

  logic [NUM_CONTROLS-1:0] controls;
  string control_names[NUM_CONTROLS];

  assign controls = {
    o_axi_awready,
    o_axi_wready,
    o_axi_bvalid,
    o_axi_arready,
    o_axi_rvalid,
    o_apb_pready,
    o_irq,
    o_adr_done,
    o_apb_pslverr,
    o_phy_row_valid,
    o_phy_col_valid,
    o_phy_wrdata_valid
  };

  initial begin
    control_names[NUM_CONTROLS-1] = "o_axi_awready";
    control_names[NUM_CONTROLS-2] = "o_axi_wready";
    control_names[NUM_CONTROLS-3] = "o_axi_bvalid";
    control_names[NUM_CONTROLS-4] = "o_axi_arready";
    control_names[NUM_CONTROLS-5] = "o_axi_rvalid";
    control_names[NUM_CONTROLS-6] = "o_apb_pready";
    control_names[NUM_CONTROLS-7] = "o_irq";
    control_names[NUM_CONTROLS-8] = "o_adr_done";
    control_names[NUM_CONTROLS-9] = "o_apb_pslverr";
    for (int s = 0; s < NUM_SUBCH; s++) begin
      control_names[3*NUM_SUBCH-1-s] = $sformatf("o_phy_row_valid[%0d]", s);
      control_names[2*NUM_SUBCH-1-s] = $sformatf("o_phy_col_valid[%0d]", s);
      control_names[NUM_SUBCH-1-s]   = $sformatf("o_phy_wrdata_valid[%0d]", s);
    end
  end

  // Clock
  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  int cycle = 0;
  int checked = 0;
  int unknown_cycles = 0;
  int reports = 0;
  int high_cycles[NUM_CONTROLS];
  bit checking = 1'b0;

  always @(posedge i_clk) cycle <= cycle + 1;

  // Inputs change on the falling edge only, and the outputs are read there
  // before the change. The cell models have no delays, so a value read at the
  // rising edge could be the old or the new one.
  task automatic check_controls();
    if (!checking) return;
    checked++;
    for (int bit_index = 0; bit_index < NUM_CONTROLS; bit_index++) begin
      if (controls[bit_index] === 1'b1) high_cycles[bit_index]++;
    end
    if ($isunknown(controls)) begin
      unknown_cycles++;
      for (int bit_index = 0; bit_index < NUM_CONTROLS; bit_index++) begin
        if ($isunknown(controls[bit_index]) && reports < MAX_REPORTS) begin
          reports++;
          $display("gate-reset: cycle %0d %s is %b", cycle, control_names[bit_index],
                   controls[bit_index]);
        end
      end
    end
  endtask

  task automatic next_cycle();
    @(negedge i_clk);
    check_controls();
  endtask

  task automatic idle_inputs();
    i_axi_awvalid = 1'b0;
    i_axi_awid = '0;
    i_axi_awaddr = '0;
    i_axi_awlen = '0;
    i_axi_awsize = '0;
    i_axi_awburst = '0;
    i_axi_awlock = 1'b0;
    i_axi_awcache = '0;
    i_axi_awprot = '0;
    i_axi_awqos = '0;
    i_axi_awuser = '0;
    i_axi_wvalid = 1'b0;
    i_axi_wdata = '0;
    i_axi_wstrb = '0;
    i_axi_wlast = 1'b0;
    i_axi_bready = 1'b1;
    i_axi_arvalid = 1'b0;
    i_axi_arid = '0;
    i_axi_araddr = '0;
    i_axi_arlen = '0;
    i_axi_arsize = '0;
    i_axi_arburst = '0;
    i_axi_arlock = 1'b0;
    i_axi_arcache = '0;
    i_axi_arprot = '0;
    i_axi_arqos = '0;
    i_axi_rready = 1'b1;
    i_apb_psel = 1'b0;
    i_apb_penable = 1'b0;
    i_apb_pwrite = 1'b0;
    i_apb_paddr = '0;
    i_apb_pwdata = '0;
    i_adr_req = 1'b0;
    i_phy_init_done = 1'b1;
    i_phy_rddata_valid = '0;
    i_phy_rddata = '0;
  endtask

  // One APB transfer, setup then access until PREADY
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data,
                            output logic [APB_DATA_W-1:0] read_data);
    i_apb_psel = 1'b1;
    i_apb_penable = 1'b0;
    i_apb_pwrite = write;
    i_apb_paddr = addr;
    i_apb_pwdata = data;
    next_cycle();
    i_apb_penable = 1'b1;
    read_data   = 'x;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      next_cycle();
      if (o_apb_pready === 1'b1) begin
        read_data = o_apb_prdata;
        break;
      end
    end
    i_apb_psel = 1'b0;
    i_apb_penable = 1'b0;
  endtask

  // Reset from an unknown state, idle, enable, run
  logic [APB_DATA_W-1:0] status;
  int started;
  bit running;

  initial begin
    // Hold the design's assertions off until reset ends, because the first
    // edges of a reset from X see unknown RAM enables and addresses.
    $assertoff(0, tb_gate_reset);
    i_rst_n = 1'b0;
    idle_inputs();
    $display("gate-reset: %s, reset held for %0d cycles", GATE ? "netlist" : "RTL", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge i_clk);

    checking = 1'b1;
    check_controls();
    i_rst_n = 1'b1;
    $asserton(0, tb_gate_reset);
    $display("gate-reset: reset released at cycle %0d", cycle);
    repeat (IDLE_CYCLES) next_cycle();

    $display("gate-reset: %0d idle cycles checked, enabling", checked);
    apb_access(1'b1, CTRL_ADDR, CTRL_ENABLE, status);

    // Poll STATUS until the controller runs
    started = cycle;
    do begin
      repeat (64) next_cycle();
      apb_access(1'b0, STATUS_ADDR, '0, status);
    end while (status[0] !== STATUS_RUNNING[0] && cycle - started < START_CYCLES);
    running = status[0] === STATUS_RUNNING[0];
    if (running) $display("gate-reset: controller running at cycle %0d", cycle);
    else
      $display(
          "gate-reset: STATUS reads 0x%08h, not running %0d cycles after enable",
          status,
          START_CYCLES
      );
    repeat (RUN_CYCLES) next_cycle();

    $display("gate-reset: %0d cycles checked after reset, %0d with an unknown control output",
             checked, unknown_cycles);
    for (int bit_index = NUM_CONTROLS - 1; bit_index >= 0; bit_index--) begin
      $display("gate-reset: %s high in %0d cycles", control_names[bit_index],
               high_cycles[bit_index]);
    end
    if (running && unknown_cycles == 0 && checked >= IDLE_CYCLES + RUN_CYCLES) begin
      $display("PASS gate-reset %s", GATE ? "netlist" : "RTL");
    end else begin
      $error("FAIL gate-reset %s", GATE ? "netlist" : "RTL");
    end
    $finish;
  end

endmodule
