// Row-hammer trigger queue, neighbor refresh and sweep

module qz_rh_mitig
  import qz_pkg::*;
#(
    parameter  int NUM_RANKS  = 2,
    localparam int RANK_SEL_W = RANK_W,
    localparam int BANK_SEL_W = BG_W + BANK_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  rh_remap_t   [RH_REMAP_ENTRIES-1:0] i_remap,
    // Trigger and eviction of a verdict
    input  logic                               i_trigger_valid,
    input  logic        [      RANK_SEL_W-1:0] i_trigger_rank,
    input  logic        [      BANK_SEL_W-1:0] i_trigger_bank,
    input  logic        [           ROW_W-1:0] i_trigger_row,
    input  logic                               i_evict_valid,
    input  logic        [      BANK_SEL_W-1:0] i_evict_bank,
    input  logic        [           ROW_W-1:0] i_evict_row,
    // ACTs waiting for their verdict
    input  logic        [    NUM_BANK_IDX-1:0] i_pending,
    input  logic        [                 2:0] i_pending_count,
    input  logic                               i_bcast_act,
    // Row requests
    input  bank_state_t [    NUM_BANK_IDX-1:0] i_bank_state,
    output aux_row_t                           o_rh_row,
    input  logic                               i_rh_row_take,
    output logic                               o_sweep_act,
    // Counter and table clears of a finished sweep
    output logic                               o_count_clear_valid,
    output logic        [      RANK_SEL_W-1:0] o_count_clear_rank,
    output logic        [      BANK_SEL_W-1:0] o_count_clear_bank,
    input  logic                               i_count_clear_done,
    input  logic                               i_lookup_valid,
    input  logic        [      RANK_SEL_W-1:0] i_lookup_rank,
    output logic                               o_table_clear_valid,
    output logic        [      RANK_SEL_W-1:0] o_table_clear_rank,
    output logic        [      BANK_SEL_W-1:0] o_table_clear_bank,
    // Status
    output logic        [    NUM_BANK_IDX-1:0] o_sweep_banks,
    output logic        [    NUM_BANK_IDX-1:0] o_act_block,
    output logic                               o_mitig_only,
    output logic                               o_idle,
    output logic                               o_sweep_active,
    output logic                               o_log_valid,
    output log_rec_t                           o_log_rec,
    output logic                               o_mitigation,
    output logic                               o_sweep
);

  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int TRIGGER_CNT_W = QUEUE_IDX_W + 1;
  localparam int MIN_FREE = 5;
  localparam int NEIGHBORS = 4;
  localparam int SWEEP_DEPTH = NUM_RANKS * BANKS_PER_RANK;
  localparam int SWEEP_IDX_W = $clog2(SWEEP_DEPTH);
  localparam int SWEEP_CNT_W = SWEEP_IDX_W + 1;

  typedef struct packed {
    logic [RANK_SEL_W-1:0] rank;
    logic [BANK_SEL_W-1:0] bank;
    logic [ROW_W-1:0]      row;
  } target_t;

  function automatic logic [NUM_BANK_IDX-1:0] bank_bit(input logic [RANK_SEL_W-1:0] rank,
                                                       input logic [BANK_SEL_W-1:0] bank);
    logic [NUM_BANK_IDX-1:0] bits;
    bits = '0;
    bits[{rank, bank}] = 1'b1;
    return bits;
  endfunction

  // Owner of the registered request
  logic sweep_owns_r;

  // Owner and command of the request shown in the cycle before. A take
  // refers to that request, while the registered one may already have
  // passed from the sweep to a neighbor refresh or back.
  logic picked_sweep_r;
  logic picked_act_r;

  // Trigger queue
  target_t [QUEUE_DEPTH-1:0] queue_r;
  logic [QUEUE_DEPTH-1:0] queue_valid_r;
  logic [QUEUE_DEPTH-1:0] queue_valid_nxt;
  logic [QUEUE_IDX_W-1:0] head_r;
  logic [QUEUE_IDX_W-1:0] head_nxt;
  logic [QUEUE_IDX_W-1:0] tail_r;
  logic [QUEUE_IDX_W-1:0] tail_nxt;
  logic [TRIGGER_CNT_W-1:0] count_r;
  logic [TRIGGER_CNT_W-1:0] count_nxt;
  logic queue_full;
  logic push;
  logic pop;
  target_t head;

  assign queue_full = (count_r == TRIGGER_CNT_W'(QUEUE_DEPTH));
  assign push = i_trigger_valid && !queue_full;
  assign head = queue_r[head_r];

  always_comb begin
    queue_valid_nxt = queue_valid_r;
    head_nxt = head_r;
    tail_nxt = tail_r;
    count_nxt = count_r;
    if (pop) begin
      queue_valid_nxt[head_r] = 1'b0;
      head_nxt = head_r + 1'b1;
    end
    if (push) begin
      queue_valid_nxt[tail_r] = 1'b1;
      tail_nxt = tail_r + 1'b1;
    end
    count_nxt = count_r + TRIGGER_CNT_W'(push) - TRIGGER_CNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
    end else begin
      queue_valid_r <= queue_valid_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[tail_r] <= '{rank: i_trigger_rank, bank: i_trigger_bank, row: i_trigger_row};
    end
  end

  // Remap lookups
  function automatic logic [ROW_W-1:0] to_physical(input logic [ROW_W-1:0] row);
    logic [ROW_W-1:0] physical;
    physical = row;
    for (int i = RH_REMAP_ENTRIES - 1; i >= 0; i--) begin
      if (i_remap[i].valid && i_remap[i].logical == row) begin
        physical = i_remap[i].physical;
      end
    end
    return physical;
  endfunction

  // Neighbor refresh of the oldest trigger
  typedef enum logic [2:0] {
    MIT_IDLE,
    MIT_MAP,
    MIT_NEAR,
    MIT_LIST,
    MIT_RUN
  } mit_state_e;

  mit_state_e mit_state_r;
  mit_state_e mit_state_nxt;
  logic [ROW_W-1:0] mit_phys_r;
  logic [ROW_W-1:0] mit_phys_nxt;
  logic [1:0] mit_step_r;
  logic [1:0] mit_step_nxt;
  logic [NEIGHBORS-1:0][ROW_W-1:0] mit_row_r;
  logic [NEIGHBORS-1:0][ROW_W-1:0] mit_row_nxt;
  logic [NEIGHBORS-1:0] mit_left_r;
  logic [NEIGHBORS-1:0] mit_left_nxt;
  logic mit_act_done_r;
  logic mit_act_done_nxt;
  logic [1:0] mit_current;
  logic mit_bank_open;
  logic mit_take;
  logic mit_neighbor_valid;
  logic [ROW_W-1:0] mit_neighbor_row;
  aux_row_t mit_req;

  // Physical rows P - 2, P - 1, P + 1 and P + 2, and whether they exist
  logic [NEIGHBORS-1:0][ROW_W-1:0] near_phys_r;
  logic [NEIGHBORS-1:0] near_in_range_r;
  logic [ROW_W-1:0] neighbor_phys;
  logic named_physical;
  logic named_logical;
  logic [ROW_W-1:0] named_row;

  always_ff @(posedge i_clk) begin
    if (mit_state_r == MIT_NEAR) begin
      near_phys_r[0] <= mit_phys_r - ROW_W'(2);
      near_phys_r[1] <= mit_phys_r - ROW_W'(1);
      near_phys_r[2] <= mit_phys_r + ROW_W'(1);
      near_phys_r[3] <= mit_phys_r + ROW_W'(2);
      near_in_range_r[0] <= (mit_phys_r >= ROW_W'(2));
      near_in_range_r[1] <= (mit_phys_r >= ROW_W'(1));
      near_in_range_r[2] <= (mit_phys_r <= ROW_W'(65534));
      near_in_range_r[3] <= (mit_phys_r <= ROW_W'(65533));
    end
  end

  assign neighbor_phys = near_phys_r[mit_step_r];

  always_comb begin
    named_physical = 1'b0;
    named_logical = 1'b0;
    named_row = neighbor_phys;
    for (int i = RH_REMAP_ENTRIES - 1; i >= 0; i--) begin
      if (i_remap[i].valid && i_remap[i].logical == neighbor_phys) begin
        named_logical = 1'b1;
      end
    end
    for (int i = RH_REMAP_ENTRIES - 1; i >= 0; i--) begin
      if (i_remap[i].valid && i_remap[i].physical == neighbor_phys) begin
        named_physical = 1'b1;
        named_row = i_remap[i].logical;
      end
    end
    mit_neighbor_valid = near_in_range_r[mit_step_r] && (named_physical || !named_logical);
    mit_neighbor_row   = named_row;
  end

  always_comb begin
    mit_current = 2'd3;
    for (int k = NEIGHBORS - 1; k >= 0; k--) begin
      if (mit_left_r[k]) mit_current = 2'(k);
    end
  end

  assign mit_bank_open = i_bank_state[{head.rank, head.bank}].open;
  assign mit_take = i_rh_row_take && !picked_sweep_r;

  always_comb begin
    mit_state_nxt = mit_state_r;
    mit_phys_nxt = mit_phys_r;
    mit_step_nxt = mit_step_r;
    mit_row_nxt = mit_row_r;
    mit_left_nxt = mit_left_r;
    mit_act_done_nxt = mit_act_done_r;
    pop = 1'b0;
    case (mit_state_r)
      MIT_IDLE: begin
        if (queue_valid_r[head_r]) begin
          mit_state_nxt = MIT_MAP;
        end
      end
      MIT_MAP: begin
        mit_phys_nxt  = to_physical(head.row);
        mit_step_nxt  = '0;
        mit_left_nxt  = '0;
        mit_state_nxt = MIT_NEAR;
      end
      MIT_NEAR: begin
        mit_state_nxt = MIT_LIST;
      end
      MIT_LIST: begin
        mit_row_nxt[mit_step_r] = mit_neighbor_row;
        mit_left_nxt[mit_step_r] = mit_neighbor_valid;
        mit_step_nxt = mit_step_r + 1'b1;
        mit_act_done_nxt = 1'b0;
        if (mit_step_r == 2'd3) begin
          mit_state_nxt = MIT_RUN;
        end
      end
      default: begin
        // A PRE after the neighbor's ACT, or a bank that a higher requester
        // closed after it, ends the step
        if ((mit_act_done_r && (mit_take || !mit_bank_open)) || (mit_left_r == '0)) begin
          mit_left_nxt[mit_current] = 1'b0;
          mit_act_done_nxt = 1'b0;
          if ((mit_left_r & ~(NEIGHBORS'(1) << mit_current)) == '0) begin
            pop = 1'b1;
            mit_state_nxt = MIT_IDLE;
          end
        end else if (mit_take && picked_act_r) begin
          mit_act_done_nxt = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mit_state_r <= MIT_IDLE;
      mit_left_r <= '0;
      mit_act_done_r <= 1'b0;
    end else begin
      mit_state_r <= mit_state_nxt;
      mit_left_r <= mit_left_nxt;
      mit_act_done_r <= mit_act_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    mit_phys_r <= mit_phys_nxt;
    mit_step_r <= mit_step_nxt;
    mit_row_r  <= mit_row_nxt;
  end

  // Form the neighbor request from the bank table
  always_comb begin
    mit_req = '0;
    mit_req.addr.rank = head.rank;
    mit_req.addr.bg = head.bank[BANK_SEL_W-1:BANK_W];
    mit_req.addr.bank = head.bank[BANK_W-1:0];
    mit_req.addr.row = mit_row_r[mit_current];
    if (mit_state_r == MIT_RUN && mit_left_r != '0) begin
      if (mit_bank_open) begin
        mit_req.valid = 1'b1;
        mit_req.cmd   = ROW_PRE;
      end else if (!mit_act_done_r && !i_pending[{head.rank, head.bank}]) begin
        mit_req.valid = 1'b1;
        mit_req.cmd   = ROW_ACT;
      end
    end
  end

  // Pending sweeps, oldest first
  typedef struct packed {
    logic [RANK_SEL_W-1:0] rank;
    logic [BANK_SEL_W-1:0] bank;
    logic [ROW_W-1:0]      row;
  } sweep_req_t;

  sweep_req_t [SWEEP_DEPTH-1:0] sweep_fifo_r;
  logic [SWEEP_IDX_W-1:0] sweep_head_r;
  logic [SWEEP_IDX_W-1:0] sweep_tail_r;
  logic [SWEEP_CNT_W-1:0] sweep_count_r;
  logic [NUM_BANK_IDX-1:0] sweep_pending_r;
  logic [NUM_BANK_IDX-1:0] sweep_pending_nxt;
  logic sweep_pop;
  logic evict_push;
  logic convert_push;
  logic [NUM_BANK_IDX-1:0] evict_bit;
  logic [NUM_BANK_IDX-1:0] convert_bit;
  logic [NUM_BANK_IDX-1:0] running_bit;
  logic sweep_running;
  sweep_req_t sweep_head;

  typedef enum logic [2:0] {
    SW_IDLE,
    SW_RUN,
    SW_COUNT_CLEAR,
    SW_COUNT_WAIT,
    SW_TABLE_CLEAR
  } sweep_state_e;

  sweep_state_e sweep_state_r;
  sweep_state_e sweep_state_nxt;
  logic [RANK_SEL_W-1:0] sweep_rank_r;
  logic [BANK_SEL_W-1:0] sweep_bank_r;
  logic [ROW_W-1:0] sweep_row_r;
  logic [ROW_W-1:0] sweep_row_nxt;
  logic sweep_act_done_r;
  logic sweep_act_done_nxt;
  logic sweep_start;
  logic sweep_take;
  logic sweep_bank_open;
  aux_row_t sweep_req;

  // Register the sweep requests of a verdict, to keep the table's eviction
  // choice and the sweep list in separate cycles
  logic evict_valid_r;
  logic convert_valid_r;
  logic [RANK_SEL_W-1:0] request_rank_r;
  logic [BANK_SEL_W-1:0] evict_bank_r;
  logic [ROW_W-1:0] evict_row_r;
  logic [BANK_SEL_W-1:0] convert_bank_r;
  logic [ROW_W-1:0] convert_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_valid_r   <= 1'b0;
      convert_valid_r <= 1'b0;
    end else begin
      evict_valid_r   <= i_evict_valid;
      convert_valid_r <= i_trigger_valid && queue_full;
    end
  end

  always_ff @(posedge i_clk) begin
    request_rank_r <= i_trigger_rank;
    evict_bank_r   <= i_evict_bank;
    evict_row_r    <= i_evict_row;
    convert_bank_r <= i_trigger_bank;
    convert_row_r  <= i_trigger_row;
  end

  assign sweep_head = sweep_fifo_r[sweep_head_r];
  assign evict_bit = bank_bit(request_rank_r, evict_bank_r);
  assign convert_bit = bank_bit(request_rank_r, convert_bank_r);
  assign sweep_running = (sweep_state_r != SW_IDLE);
  assign running_bit = sweep_running ? bank_bit(sweep_rank_r, sweep_bank_r) : '0;

  // A bank already pending, or being swept, needs no second sweep
  logic evict_known;
  logic convert_known;

  assign evict_known = sweep_pending_r[{request_rank_r, evict_bank_r}] ||
      (sweep_running && sweep_rank_r == request_rank_r && sweep_bank_r == evict_bank_r);
  assign convert_known = sweep_pending_r[{request_rank_r, convert_bank_r}] ||
      (sweep_running && sweep_rank_r == request_rank_r && sweep_bank_r == convert_bank_r) ||
      (evict_valid_r && evict_bank_r == convert_bank_r);
  assign evict_push = evict_valid_r && !evict_known;
  assign convert_push = convert_valid_r && !convert_known;

  always_comb begin
    sweep_pending_nxt = sweep_pending_r;
    if (sweep_pop)
      sweep_pending_nxt = sweep_pending_nxt & ~bank_bit(sweep_head.rank, sweep_head.bank);
    if (evict_push) sweep_pending_nxt = sweep_pending_nxt | evict_bit;
    if (convert_push) sweep_pending_nxt = sweep_pending_nxt | convert_bit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_head_r <= '0;
      sweep_tail_r <= '0;
      sweep_count_r <= '0;
      sweep_pending_r <= '0;
    end else begin
      sweep_head_r <= sweep_head_r + SWEEP_IDX_W'(sweep_pop);
      sweep_tail_r <= sweep_tail_r + SWEEP_IDX_W'(evict_push) + SWEEP_IDX_W'(convert_push);
      sweep_count_r <= sweep_count_r + SWEEP_CNT_W'(evict_push) + SWEEP_CNT_W'(convert_push) -
          SWEEP_CNT_W'(sweep_pop);
      sweep_pending_r <= sweep_pending_nxt;
    end
  end

  // Write the list at the tail and the place after it, so the write
  // enables do not wait for the tail sum
  logic [SWEEP_IDX_W-1:0] sweep_next;

  assign sweep_next = sweep_tail_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (evict_push) begin
      sweep_fifo_r[sweep_tail_r] <= '{
          rank: request_rank_r,
          bank: evict_bank_r,
          row: evict_row_r
      };
    end else if (convert_push) begin
      sweep_fifo_r[sweep_tail_r] <= '{
          rank: request_rank_r,
          bank: convert_bank_r,
          row: convert_row_r
      };
    end
    if (evict_push && convert_push) begin
      sweep_fifo_r[sweep_next] <= '{
          rank: request_rank_r,
          bank: convert_bank_r,
          row: convert_row_r
      };
    end
  end

  // Start the oldest sweep once no trigger or verdict of its bank is left
  logic [NUM_BANK_IDX-1:0] queue_banks;

  always_comb begin
    queue_banks = '0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (queue_valid_r[q]) queue_banks = queue_banks | bank_bit(queue_r[q].rank, queue_r[q].bank);
    end
  end

  assign sweep_start = (sweep_state_r == SW_IDLE) && (sweep_count_r != '0) &&
      !queue_banks[{sweep_head.rank, sweep_head.bank}] && !i_pending[{sweep_head.rank, sweep_head.bank}];
  assign sweep_pop = sweep_start;
  assign sweep_bank_open = i_bank_state[{sweep_rank_r, sweep_bank_r}].open;
  assign sweep_take = i_rh_row_take && picked_sweep_r;

  always_comb begin
    sweep_state_nxt = sweep_state_r;
    sweep_row_nxt = sweep_row_r;
    sweep_act_done_nxt = sweep_act_done_r;
    o_count_clear_valid = 1'b0;
    o_table_clear_valid = 1'b0;
    case (sweep_state_r)
      SW_IDLE: begin
        if (sweep_start) begin
          sweep_state_nxt = SW_RUN;
          sweep_row_nxt = '0;
          sweep_act_done_nxt = 1'b0;
        end
      end
      SW_RUN: begin
        if (sweep_act_done_r && (sweep_take || !sweep_bank_open)) begin
          sweep_act_done_nxt = 1'b0;
          sweep_row_nxt = sweep_row_r + 1'b1;
          if (sweep_row_r == '1) begin
            sweep_state_nxt = SW_COUNT_CLEAR;
          end
        end else if (sweep_take && picked_act_r) begin
          sweep_act_done_nxt = 1'b1;
        end
      end
      SW_COUNT_CLEAR: begin
        o_count_clear_valid = 1'b1;
        sweep_state_nxt = SW_COUNT_WAIT;
      end
      SW_COUNT_WAIT: begin
        if (i_count_clear_done) begin
          sweep_state_nxt = SW_TABLE_CLEAR;
        end
      end
      default: begin
        // Wait for a cycle without a lookup of the rank, so no verdict
        // decides on entries from before the clear
        if (!(i_lookup_valid && i_lookup_rank == sweep_rank_r)) begin
          o_table_clear_valid = 1'b1;
          sweep_state_nxt = SW_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_state_r <= SW_IDLE;
      sweep_act_done_r <= 1'b0;
    end else begin
      sweep_state_r <= sweep_state_nxt;
      sweep_act_done_r <= sweep_act_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_row_r <= sweep_row_nxt;
    if (sweep_start) begin
      sweep_rank_r <= sweep_head.rank;
      sweep_bank_r <= sweep_head.bank;
    end
  end

  assign o_count_clear_rank = sweep_rank_r;
  assign o_count_clear_bank = sweep_bank_r;
  assign o_table_clear_rank = sweep_rank_r;
  assign o_table_clear_bank = sweep_bank_r;

  always_comb begin
    sweep_req = '0;
    sweep_req.addr.rank = sweep_rank_r;
    sweep_req.addr.bg = sweep_bank_r[BANK_SEL_W-1:BANK_W];
    sweep_req.addr.bank = sweep_bank_r[BANK_W-1:0];
    sweep_req.addr.row = sweep_row_r;
    if (sweep_state_r == SW_RUN) begin
      if (sweep_bank_open) begin
        sweep_req.valid = 1'b1;
        sweep_req.cmd   = ROW_PRE;
      end else if (!sweep_act_done_r) begin
        sweep_req.valid = 1'b1;
        sweep_req.cmd   = ROW_ACT;
      end
    end
  end

  // Register the request, neighbor refreshes first
  // The request drops for one cycle after a take, so the next one is formed
  // from a bank table that already shows the command.
  aux_row_t rh_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rh_row_r.valid <= 1'b0;
      sweep_owns_r   <= 1'b0;
    end else if (i_rh_row_take) begin
      rh_row_r.valid <= 1'b0;
      sweep_owns_r   <= 1'b0;
    end else begin
      rh_row_r.valid <= mit_req.valid || sweep_req.valid;
      sweep_owns_r   <= !mit_req.valid && sweep_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mit_req.valid) begin
      rh_row_r.cmd  <= mit_req.cmd;
      rh_row_r.addr <= mit_req.addr;
    end else begin
      rh_row_r.cmd  <= sweep_req.cmd;
      rh_row_r.addr <= sweep_req.addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_sweep_r <= 1'b0;
    end else begin
      picked_sweep_r <= sweep_owns_r;
    end
  end

  always_ff @(posedge i_clk) begin
    picked_act_r <= (rh_row_r.cmd == ROW_ACT);
  end

  assign o_rh_row = rh_row_r;
  assign o_sweep_act = sweep_take && picked_act_r;

  // Held banks and queue pressure
  // The counted ACT in the broadcast reaches the pipeline only in the next
  // cycle, while the scheduler may already pick an ACT of another rank. It
  // takes a place here, so the queue keeps room for a neighbor refresh.
  localparam int PLACES_W = TRIGGER_CNT_W + 1;
  localparam logic [PLACES_W-1:0] PLACES_LIMIT = PLACES_W'(QUEUE_DEPTH - MIN_FREE);

  logic [PLACES_W-1:0] used_places;

  assign used_places = {1'b0, count_r} + PLACES_W'(i_pending_count);
  assign o_sweep_banks = sweep_pending_r | running_bit;
  assign o_act_block = i_pending | queue_banks | o_sweep_banks;
  assign o_mitig_only = (used_places > PLACES_LIMIT) || (i_bcast_act && used_places == PLACES_LIMIT);
  assign o_idle = (count_r == '0) && (i_pending_count == '0) && (sweep_state_r == SW_IDLE) &&
      (sweep_count_r == '0) && !evict_valid_r && !convert_valid_r;
  assign o_sweep_active = (sweep_state_r != SW_IDLE) || (sweep_count_r != '0) || evict_valid_r ||
      convert_valid_r;

  // Sweep record and event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_log_valid  <= 1'b0;
      o_mitigation <= 1'b0;
      o_sweep      <= 1'b0;
    end else begin
      o_log_valid  <= sweep_start;
      o_mitigation <= pop;
      o_sweep      <= sweep_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_start) begin
      o_log_rec      <= '0;
      o_log_rec.kind <= LOG_RH_SWEEP;
      o_log_rec.rank <= sweep_head.rank;
      o_log_rec.row  <= sweep_head.row;
      o_log_rec.bg   <= sweep_head.bank[BANK_SEL_W-1:BANK_W];
      o_log_rec.bank <= sweep_head.bank[BANK_W-1:0];
    end
  end

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= TRIGGER_CNT_W'(QUEUE_DEPTH))
  else $error("trigger queue overflow, %0d entries", count_r);

  a_trigger_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      convert_valid_r |-> ((convert_bit & (sweep_pending_nxt | running_bit)) != '0))
  else
    $error(
        "trigger of rank %0d bank %0d row %0d lost", request_rank_r, convert_bank_r, convert_row_r
    );

  a_sweep_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(sweep_count_r) + 32'(evict_push) + 32'(convert_push) <= SWEEP_DEPTH)
  else $error("sweep list overflow");

  a_act_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bcast_act && !i_rh_row_take |-> used_places <= PLACES_LIMIT)
  else
    $error(
        "ACT of another requester counted with %0d places of the trigger queue used", used_places
    );

  a_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rh_row_take |-> rh_row_r.valid)
  else $error("take without a tracker request");

  a_sweep_row_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && sweep_state_r == SW_RUN && $past(
      sweep_state_r
  ) == SW_RUN && sweep_row_r != $past(
      sweep_row_r
  ) |-> sweep_row_r == $past(
      sweep_row_r
  ) + 1'b1 && $past(
      sweep_act_done_r
  ))
  else $error("sweep row counter jumped from %0d to %0d", $past(sweep_row_r), sweep_row_r);

  a_sweep_row_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && sweep_state_r == SW_RUN && $past(
      sweep_state_r
  ) == SW_IDLE |-> sweep_row_r == '0)
  else $error("sweep started at row %0d", sweep_row_r);

  a_sweep_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_state_r != SW_IDLE |-> !queue_banks[{
    sweep_rank_r, sweep_bank_r
  }])
  else $error("trigger queued for the bank under sweep");

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mit_state_r == MIT_RUN && sweep_state_r == SW_RUN |->
      {head.rank, head.bank} != {sweep_rank_r, sweep_bank_r})
  else $error("neighbor refresh and sweep in one bank");
`endif

endmodule
