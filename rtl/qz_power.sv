// Rank power control

module qz_power
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_active,
    input  logic                         i_started,
    input  logic         [NUM_RANKS-1:0] i_sr_load,
    input  logic                         i_drain,
    input  logic                         i_drain_idle,
    input  logic         [PD_IDLE_W-1:0] i_pd_idle,
    input  logic         [NUM_RANKS-1:0] i_rank_idle,
    input  logic         [NUM_RANKS-1:0] i_rank_cmd,
    input  logic         [NUM_RANKS-1:0] i_wake,
    input  logic         [NUM_RANKS-1:0] i_rank_open,
    input  logic         [NUM_RANKS-1:0] i_can_preab,
    input  logic         [NUM_RANKS-1:0] i_can_sre,
    input  logic         [NUM_RANKS-1:0] i_can_srx,
    input  logic         [NUM_RANKS-1:0] i_can_pde,
    input  logic         [NUM_RANKS-1:0] i_can_pdx,
    input  logic         [NUM_RANKS-1:0] i_rank_ready,
    output logic         [NUM_RANKS-1:0] o_asleep,
    output logic         [NUM_RANKS-1:0] o_self_refresh,
    output logic                         o_req_valid,
    output logic                         o_req_urgent,
    output row_cmd_e                     o_req_cmd,
    output logic         [   RANK_W-1:0] o_req_rank,
    input  logic                         i_take,
    output power_state_t                 o_power_state,
    output logic                         o_sr_done,
    output logic                         o_awake
);

  typedef enum logic [1:0] {
    PWR_AWAKE,
    PWR_DOWN,
    PWR_SR_ENTRY,
    PWR_SR
  } pwr_state_e;

  pwr_state_e [NUM_RANKS-1:0] state_r;
  pwr_state_e [NUM_RANKS-1:0] state_nxt;
  logic [NUM_RANKS-1:0][PD_IDLE_W-1:0] idle_count_r;
  logic [NUM_RANKS-1:0][PD_IDLE_W-1:0] idle_count_nxt;

  // Register the wake of each rank for its SRX in a drain, so that the
  // candidate paths stay off o_sr_done
  logic [NUM_RANKS-1:0] wake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_r <= '0;
    end else begin
      wake_r <= i_wake;
    end
  end

  // Form the request of each rank
  logic [NUM_RANKS-1:0] want_urgent;
  logic [NUM_RANKS-1:0] want_pde;
  row_cmd_e [NUM_RANKS-1:0] urgent_cmd;
  logic pd_enabled;

  assign pd_enabled = (i_pd_idle != '0);

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      want_urgent[r] = 1'b0;
      urgent_cmd[r] = ROW_SRX;
      want_pde[r] = 1'b0;
      case (state_r[r])
        PWR_AWAKE: begin
          want_pde[r] = pd_enabled && !i_drain && i_rank_idle[r] &&
              (idle_count_r[r] >= i_pd_idle) && i_can_pde[r];
        end
        PWR_DOWN: begin
          want_urgent[r] = (i_wake[r] || i_drain) && i_can_pdx[r];
          urgent_cmd[r]  = ROW_PDX;
        end
        PWR_SR_ENTRY: begin
          if (i_rank_open[r]) begin
            want_urgent[r] = i_can_preab[r];
            urgent_cmd[r]  = ROW_PREAB;
          end else begin
            want_urgent[r] = i_can_sre[r];
            urgent_cmd[r]  = ROW_SRE;
          end
        end
        default: begin
          want_urgent[r] = i_active && (!i_drain || wake_r[r]) && i_can_srx[r];
          urgent_cmd[r]  = ROW_SRX;
        end
      endcase
    end
  end

  // Pick one rank, waking and ADR work first
  logic req_valid;
  logic req_urgent;
  row_cmd_e req_cmd;
  logic [RANK_W-1:0] req_rank;

  always_comb begin
    req_valid  = 1'b0;
    req_urgent = 1'b0;
    req_cmd    = ROW_PDE;
    req_rank   = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (want_pde[r] && !(|want_urgent)) begin
        req_valid = 1'b1;
        req_cmd   = ROW_PDE;
        req_rank  = RANK_W'(r);
      end
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (want_urgent[r]) begin
        req_valid  = 1'b1;
        req_urgent = 1'b1;
        req_cmd    = urgent_cmd[r];
        req_rank   = RANK_W'(r);
      end
    end
  end

  // Register the request, and follow a take from row_issue_r
  // The request is dropped in the cycle of its take and in the next one, in
  // which the state and the bank table do not yet show the command, and when
  // its rank changes state without a take. An SRX formed before a drain is
  // withdrawn in the drain unless work of its rank needs it.
  logic req_valid_r;
  logic req_stale;
  logic req_srx_held;
  logic take_r;
  row_cmd_e take_cmd_r;
  logic [RANK_W-1:0] take_rank_r;

  always_comb begin
    req_stale = 1'b0;
    req_srx_held = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (req_rank == RANK_W'(r)) begin
        req_stale = (state_nxt[r] != state_r[r]);
      end
      if (o_req_rank == RANK_W'(r)) begin
        req_srx_held = i_drain && (o_req_cmd == ROW_SRX) && !wake_r[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      take_r      <= 1'b0;
    end else begin
      req_valid_r <= req_valid && !i_take && !take_r && !req_stale;
      take_r      <= i_take;
    end
  end

  assign o_req_valid = req_valid_r && !req_srx_held;

  always_ff @(posedge i_clk) begin
    o_req_urgent <= req_urgent;
    o_req_cmd    <= req_cmd;
    o_req_rank   <= req_rank;
    take_cmd_r   <= o_req_cmd;
    take_rank_r  <= o_req_rank;
  end

  // Step the rank states
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic taken;
      taken = take_r && (take_rank_r == RANK_W'(r));
      state_nxt[r] = state_r[r];
      case (state_r[r])
        PWR_AWAKE: begin
          if (taken && (take_cmd_r == ROW_PDE)) begin
            state_nxt[r] = PWR_DOWN;
          end else if (i_drain && i_drain_idle && i_started && i_active) begin
            state_nxt[r] = PWR_SR_ENTRY;
          end
        end
        PWR_DOWN: begin
          if (taken) begin
            state_nxt[r] = PWR_AWAKE;
          end
        end
        PWR_SR_ENTRY: begin
          if (taken && (take_cmd_r == ROW_SRE)) begin
            state_nxt[r] = PWR_SR;
          end else if (!i_drain) begin
            state_nxt[r] = PWR_AWAKE;
          end
        end
        default: begin
          if (taken) begin
            state_nxt[r] = PWR_AWAKE;
          end
        end
      endcase
      if (i_sr_load[r]) begin
        state_nxt[r] = PWR_SR;
      end

      // Count idle cycles of an awake rank
      idle_count_nxt[r] = idle_count_r[r];
      if ((state_r[r] != PWR_AWAKE) || !i_rank_idle[r] || i_rank_cmd[r]) begin
        idle_count_nxt[r] = '0;
      end else if (idle_count_r[r] != '1) begin
        idle_count_nxt[r] = idle_count_r[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= {NUM_RANKS{PWR_AWAKE}};
      idle_count_r <= '0;
    end else begin
      state_r      <= state_nxt;
      idle_count_r <= idle_count_nxt;
    end
  end

  // Mark each rank from its SRX until T_XS has passed
  logic [NUM_RANKS-1:0] exiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exiting_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        exiting_r[r] <= (state_r[r] == PWR_SR) || (exiting_r[r] && !i_rank_ready[r]);
      end
    end
  end

  // Report the rank states
  // A rank counts as settled in self-refresh only while no SRX to it is
  // wanted, registered, or taken and not yet stepped.
  logic [NUM_RANKS-1:0] srx_pending;
  logic [NUM_RANKS-1:0] sr_settled;
  logic [NUM_RANKS-1:0] rank_awake;

  always_comb begin
    o_power_state = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      o_asleep[r] = (state_r[r] != PWR_AWAKE);
      o_self_refresh[r] = (state_r[r] == PWR_SR);
      o_power_state.power_down[r] = (state_r[r] == PWR_DOWN);
      o_power_state.self_refresh[r] = (state_r[r] == PWR_SR);
      srx_pending[r] = ((state_r[r] == PWR_SR) && want_urgent[r]) ||
          (o_req_valid && (o_req_cmd == ROW_SRX) && (o_req_rank == RANK_W'(r))) ||
          (take_r && (take_cmd_r == ROW_SRX) && (take_rank_r == RANK_W'(r)));
      sr_settled[r] = (state_r[r] == PWR_SR) && i_can_srx[r] && !srx_pending[r];
      rank_awake[r] = ((state_r[r] == PWR_AWAKE) && !exiting_r[r]) || (state_r[r] == PWR_DOWN);
    end
  end

  // A controller that has sent no command since reset has nothing to put to sleep
  assign o_sr_done = !i_started || (&sr_settled);
  assign o_awake   = &rank_awake;

`ifndef SYNTHESIS
`ifndef FORMAL
  // A power command that can go waits only for forced refreshes and the
  // power commands of other ranks, a few row slots each
  localparam int URGENT_WAIT = 16 * NUM_RANKS + 8;
  localparam int URGENT_WAIT_W = $clog2(URGENT_WAIT + 2);

  logic [NUM_RANKS-1:0][URGENT_WAIT_W-1:0] urgent_wait_r;
  logic [NUM_RANKS-1:0][PD_IDLE_W-1:0] quiet_run_r;

  // Count the idle run of each rank apart from the state machine
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic taken;
      taken = i_take && (o_req_rank == RANK_W'(r));
      if (!i_rst_n || !want_urgent[r] || taken) begin
        urgent_wait_r[r] <= '0;
      end else if (urgent_wait_r[r] != '1) begin
        urgent_wait_r[r] <= urgent_wait_r[r] + 1'b1;
      end
      if (!i_rst_n || (state_r[r] != PWR_AWAKE) || !i_rank_idle[r] || i_rank_cmd[r]) begin
        quiet_run_r[r] <= '0;
      end else if (quiet_run_r[r] != '1) begin
        quiet_run_r[r] <= quiet_run_r[r] + 1'b1;
      end
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_checks
    logic taken;
    assign taken = i_take && (o_req_rank == RANK_W'(r));

    a_urgent_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        urgent_wait_r[r] <= URGENT_WAIT_W'(URGENT_WAIT))
    else
      $error(
          "power command %s of rank %0d waited %0d cycles",
          urgent_cmd[r].name(),
          r,
          urgent_wait_r[r]
      );

    a_pde_after_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        taken && (o_req_cmd == ROW_PDE) |-> pd_enabled && (quiet_run_r[r] >= i_pd_idle))
    else $error("PDE to rank %0d after %0d idle cycles", r, quiet_run_r[r]);

    a_sleep_started :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[r] == PWR_SR_ENTRY) |-> i_started)
    else $error("self-refresh entry of rank %0d before any command", r);
  end

  // Every command taken but PREab leaves its rank in the state it names
  pwr_state_e take_state;

  always_comb begin
    case (take_cmd_r)
      ROW_PDE: take_state = PWR_DOWN;
      ROW_SRE: take_state = PWR_SR;
      default: take_state = PWR_AWAKE;
    endcase
  end

  a_take_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_r && (take_cmd_r != ROW_PREAB) |=> (state_r[$past(
      take_rank_r
  )] == $past(
      take_state
  )))
  else $error("power command taken in the cycle before did not step its rank");

  a_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_req_valid)
  else $error("power command taken without a request");
`endif
`endif

endmodule
