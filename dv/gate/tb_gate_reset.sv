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

  logic                                  clk;
  logic                                  rst_n;
  logic                                  axi_awvalid;
  logic                                  axi_awready;
  logic [  AXI_ID_W-1:0]                 axi_awid;
  logic [AXI_ADDR_W-1:0]                 axi_awaddr;
  logic [ AXI_LEN_W-1:0]                 axi_awlen;
  logic [           2:0]                 axi_awsize;
  logic [           1:0]                 axi_awburst;
  logic                                  axi_awlock;
  logic [           3:0]                 axi_awcache;
  logic [           2:0]                 axi_awprot;
  logic [           3:0]                 axi_awqos;
  logic [           0:0]                 axi_awuser;
  logic                                  axi_wvalid;
  logic                                  axi_wready;
  logic [AXI_DATA_W-1:0]                 axi_wdata;
  logic [    STRB_W-1:0]                 axi_wstrb;
  logic                                  axi_wlast;
  logic                                  axi_bvalid;
  logic                                  axi_bready;
  logic [  AXI_ID_W-1:0]                 axi_bid;
  logic [           1:0]                 axi_bresp;
  logic                                  axi_arvalid;
  logic                                  axi_arready;
  logic [  AXI_ID_W-1:0]                 axi_arid;
  logic [AXI_ADDR_W-1:0]                 axi_araddr;
  logic [ AXI_LEN_W-1:0]                 axi_arlen;
  logic [           2:0]                 axi_arsize;
  logic [           1:0]                 axi_arburst;
  logic                                  axi_arlock;
  logic [           3:0]                 axi_arcache;
  logic [           2:0]                 axi_arprot;
  logic [           3:0]                 axi_arqos;
  logic                                  axi_rvalid;
  logic                                  axi_rready;
  logic [  AXI_ID_W-1:0]                 axi_rid;
  logic [AXI_DATA_W-1:0]                 axi_rdata;
  logic [           1:0]                 axi_rresp;
  logic                                  axi_rlast;
  logic [           0:0]                 axi_ruser;
  logic                                  apb_psel;
  logic                                  apb_penable;
  logic                                  apb_pwrite;
  logic [APB_ADDR_W-1:0]                 apb_paddr;
  logic [APB_DATA_W-1:0]                 apb_pwdata;
  logic                                  apb_pready;
  logic [APB_DATA_W-1:0]                 apb_prdata;
  logic                                  apb_pslverr;
  logic                                  irq;
  logic                                  adr_req;
  logic                                  adr_done;
  logic                                  phy_init_done;
  logic [ NUM_SUBCH-1:0]                 phy_row_valid;
  logic [ NUM_SUBCH-1:0][           3:0] phy_row_cmd;
  logic [ NUM_SUBCH-1:0][    RANK_W-1:0] phy_row_rank;
  logic [ NUM_SUBCH-1:0][      BG_W-1:0] phy_row_bg;
  logic [ NUM_SUBCH-1:0][    BANK_W-1:0] phy_row_bank;
  logic [ NUM_SUBCH-1:0][     ROW_W-1:0] phy_row_row;
  logic [ NUM_SUBCH-1:0]                 phy_col_valid;
  logic [ NUM_SUBCH-1:0]                 phy_col_wr;
  logic [ NUM_SUBCH-1:0]                 phy_col_ap;
  logic [ NUM_SUBCH-1:0][    RANK_W-1:0] phy_col_rank;
  logic [ NUM_SUBCH-1:0][      BG_W-1:0] phy_col_bg;
  logic [ NUM_SUBCH-1:0][    BANK_W-1:0] phy_col_bank;
  logic [ NUM_SUBCH-1:0][     COL_W-1:0] phy_col_col;
  logic [ NUM_SUBCH-1:0]                 phy_wrdata_valid;
  logic [ NUM_SUBCH-1:0][PHY_DATA_W-1:0] phy_wrdata;
  logic [ NUM_SUBCH-1:0]                 phy_rddata_valid;
  logic [ NUM_SUBCH-1:0][PHY_DATA_W-1:0] phy_rddata;

  // Controller, netlist or RTL
  if (GATE) begin : g_gate
    qz_dmc u_dmc (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_axi_awvalid     (axi_awvalid),
        .o_axi_awready     (axi_awready),
        .i_axi_awid        (axi_awid),
        .i_axi_awaddr      (axi_awaddr),
        .i_axi_awlen       (axi_awlen),
        .i_axi_awsize      (axi_awsize),
        .i_axi_awburst     (axi_awburst),
        .i_axi_awlock      (axi_awlock),
        .i_axi_awcache     (axi_awcache),
        .i_axi_awprot      (axi_awprot),
        .i_axi_awqos       (axi_awqos),
        .i_axi_awuser      (axi_awuser),
        .i_axi_wvalid      (axi_wvalid),
        .o_axi_wready      (axi_wready),
        .i_axi_wdata       (axi_wdata),
        .i_axi_wstrb       (axi_wstrb),
        .i_axi_wlast       (axi_wlast),
        .o_axi_bvalid      (axi_bvalid),
        .i_axi_bready      (axi_bready),
        .o_axi_bid         (axi_bid),
        .o_axi_bresp       (axi_bresp),
        .i_axi_arvalid     (axi_arvalid),
        .o_axi_arready     (axi_arready),
        .i_axi_arid        (axi_arid),
        .i_axi_araddr      (axi_araddr),
        .i_axi_arlen       (axi_arlen),
        .i_axi_arsize      (axi_arsize),
        .i_axi_arburst     (axi_arburst),
        .i_axi_arlock      (axi_arlock),
        .i_axi_arcache     (axi_arcache),
        .i_axi_arprot      (axi_arprot),
        .i_axi_arqos       (axi_arqos),
        .o_axi_rvalid      (axi_rvalid),
        .i_axi_rready      (axi_rready),
        .o_axi_rid         (axi_rid),
        .o_axi_rdata       (axi_rdata),
        .o_axi_rresp       (axi_rresp),
        .o_axi_rlast       (axi_rlast),
        .o_axi_ruser       (axi_ruser),
        .i_apb_psel        (apb_psel),
        .i_apb_penable     (apb_penable),
        .i_apb_pwrite      (apb_pwrite),
        .i_apb_paddr       (apb_paddr),
        .i_apb_pwdata      (apb_pwdata),
        .o_apb_pready      (apb_pready),
        .o_apb_prdata      (apb_prdata),
        .o_apb_pslverr     (apb_pslverr),
        .o_irq             (irq),
        .i_adr_req         (adr_req),
        .o_adr_done        (adr_done),
        .i_phy_init_done   (phy_init_done),
        .o_phy_row_valid   (phy_row_valid),
        .o_phy_row_cmd     (phy_row_cmd),
        .o_phy_row_rank    (phy_row_rank),
        .o_phy_row_bg      (phy_row_bg),
        .o_phy_row_bank    (phy_row_bank),
        .o_phy_row_row     (phy_row_row),
        .o_phy_col_valid   (phy_col_valid),
        .o_phy_col_wr      (phy_col_wr),
        .o_phy_col_ap      (phy_col_ap),
        .o_phy_col_rank    (phy_col_rank),
        .o_phy_col_bg      (phy_col_bg),
        .o_phy_col_bank    (phy_col_bank),
        .o_phy_col_col     (phy_col_col),
        .o_phy_wrdata_valid(phy_wrdata_valid),
        .o_phy_wrdata      (phy_wrdata),
        .i_phy_rddata_valid(phy_rddata_valid),
        .i_phy_rddata      (phy_rddata)
    );
  end else begin : g_rtl
    qz_dmc #(
        .NUM_SUBCH (NUM_SUBCH),
        .NUM_RANKS (NUM_RANKS),
        .AXI_DATA_W(AXI_DATA_W),
        .AXI_ID_W  (AXI_ID_W)
    ) u_dmc (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_axi_awvalid     (axi_awvalid),
        .o_axi_awready     (axi_awready),
        .i_axi_awid        (axi_awid),
        .i_axi_awaddr      (axi_awaddr),
        .i_axi_awlen       (axi_awlen),
        .i_axi_awsize      (axi_awsize),
        .i_axi_awburst     (axi_awburst),
        .i_axi_awlock      (axi_awlock),
        .i_axi_awcache     (axi_awcache),
        .i_axi_awprot      (axi_awprot),
        .i_axi_awqos       (axi_awqos),
        .i_axi_awuser      (axi_awuser),
        .i_axi_wvalid      (axi_wvalid),
        .o_axi_wready      (axi_wready),
        .i_axi_wdata       (axi_wdata),
        .i_axi_wstrb       (axi_wstrb),
        .i_axi_wlast       (axi_wlast),
        .o_axi_bvalid      (axi_bvalid),
        .i_axi_bready      (axi_bready),
        .o_axi_bid         (axi_bid),
        .o_axi_bresp       (axi_bresp),
        .i_axi_arvalid     (axi_arvalid),
        .o_axi_arready     (axi_arready),
        .i_axi_arid        (axi_arid),
        .i_axi_araddr      (axi_araddr),
        .i_axi_arlen       (axi_arlen),
        .i_axi_arsize      (axi_arsize),
        .i_axi_arburst     (axi_arburst),
        .i_axi_arlock      (axi_arlock),
        .i_axi_arcache     (axi_arcache),
        .i_axi_arprot      (axi_arprot),
        .i_axi_arqos       (axi_arqos),
        .o_axi_rvalid      (axi_rvalid),
        .i_axi_rready      (axi_rready),
        .o_axi_rid         (axi_rid),
        .o_axi_rdata       (axi_rdata),
        .o_axi_rresp       (axi_rresp),
        .o_axi_rlast       (axi_rlast),
        .o_axi_ruser       (axi_ruser),
        .i_apb_psel        (apb_psel),
        .i_apb_penable     (apb_penable),
        .i_apb_pwrite      (apb_pwrite),
        .i_apb_paddr       (apb_paddr),
        .i_apb_pwdata      (apb_pwdata),
        .o_apb_pready      (apb_pready),
        .o_apb_prdata      (apb_prdata),
        .o_apb_pslverr     (apb_pslverr),
        .o_irq             (irq),
        .i_adr_req         (adr_req),
        .o_adr_done        (adr_done),
        .i_phy_init_done   (phy_init_done),
        .o_phy_row_valid   (phy_row_valid),
        .o_phy_row_cmd     (phy_row_cmd),
        .o_phy_row_rank    (phy_row_rank),
        .o_phy_row_bg      (phy_row_bg),
        .o_phy_row_bank    (phy_row_bank),
        .o_phy_row_row     (phy_row_row),
        .o_phy_col_valid   (phy_col_valid),
        .o_phy_col_wr      (phy_col_wr),
        .o_phy_col_ap      (phy_col_ap),
        .o_phy_col_rank    (phy_col_rank),
        .o_phy_col_bg      (phy_col_bg),
        .o_phy_col_bank    (phy_col_bank),
        .o_phy_col_col     (phy_col_col),
        .o_phy_wrdata_valid(phy_wrdata_valid),
        .o_phy_wrdata      (phy_wrdata),
        .i_phy_rddata_valid(phy_rddata_valid),
        .i_phy_rddata      (phy_rddata)
    );
  end

  // Control outputs, one bit each
  localparam int NUM_CONTROLS = 9 + 3 * NUM_SUBCH;

  logic [NUM_CONTROLS-1:0] controls;
  string control_names[NUM_CONTROLS];

  assign controls = {
    axi_awready,
    axi_wready,
    axi_bvalid,
    axi_arready,
    axi_rvalid,
    apb_pready,
    irq,
    adr_done,
    apb_pslverr,
    phy_row_valid,
    phy_col_valid,
    phy_wrdata_valid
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
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle = 0;
  int checked = 0;
  int unknown_cycles = 0;
  int reports = 0;
  int high_cycles[NUM_CONTROLS];
  bit checking = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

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
    @(negedge clk);
    check_controls();
  endtask

  task automatic idle_inputs();
    axi_awvalid = 1'b0;
    axi_awid = '0;
    axi_awaddr = '0;
    axi_awlen = '0;
    axi_awsize = '0;
    axi_awburst = '0;
    axi_awlock = 1'b0;
    axi_awcache = '0;
    axi_awprot = '0;
    axi_awqos = '0;
    axi_awuser = '0;
    axi_wvalid = 1'b0;
    axi_wdata = '0;
    axi_wstrb = '0;
    axi_wlast = 1'b0;
    axi_bready = 1'b1;
    axi_arvalid = 1'b0;
    axi_arid = '0;
    axi_araddr = '0;
    axi_arlen = '0;
    axi_arsize = '0;
    axi_arburst = '0;
    axi_arlock = 1'b0;
    axi_arcache = '0;
    axi_arprot = '0;
    axi_arqos = '0;
    axi_rready = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    adr_req = 1'b0;
    phy_init_done = 1'b1;
    phy_rddata_valid = '0;
    phy_rddata = '0;
  endtask

  // One APB transfer, setup then access until PREADY
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data,
                            output logic [APB_DATA_W-1:0] read_data);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    next_cycle();
    apb_penable = 1'b1;
    read_data   = 'x;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      next_cycle();
      if (apb_pready === 1'b1) begin
        read_data = apb_prdata;
        break;
      end
    end
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // Reset from an unknown state, idle, enable, run
  logic [APB_DATA_W-1:0] status;
  int started;
  bit running;

  initial begin
    // Hold the design's assertions off until reset ends, because the first
    // edges of a reset from X see unknown RAM enables and addresses.
    $assertoff(0, tb_gate_reset);
    rst_n = 1'b0;
    idle_inputs();
    $display("gate-reset: %s, reset held for %0d cycles", GATE ? "netlist" : "RTL", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);

    checking = 1'b1;
    check_controls();
    rst_n = 1'b1;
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
