/* Row-hammer tracker reference model */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_RANKS 2
#define BANKS 32
#define HASHES 2
#define COUNTERS 512
#define ROWS 65536
#define TABLE_ENTRIES 16
#define QUEUE_DEPTH 8
#define MIN_FREE 5
#define REMAP_ENTRIES 16
#define COUNT_MAX 65535u
#define PENDING_SLOTS 4
#define LOG_SLOTS 256

typedef struct {
  uint16_t current;
  uint16_t previous;
  uint8_t tag;
  long long window;
} counter_t;

typedef struct {
  int valid;
  int bank;
  int row;
  uint32_t count;
} entry_t;

typedef struct {
  int rank;
  int bank;
  int row;
  int targets[4];
  int target_count;
  int step;
  int act_done;
} trigger_t;

typedef struct {
  int valid;
  int judged;
  int rank;
  int bank;
  int row;
  long long cycle;
} act_t;

typedef struct {
  int rank;
  int bank;
  int row;
} log_t;

typedef struct {
  int valid;
  int logical;
  int physical;
} remap_t;

/* Settings */
static int num_ranks;
static uint32_t threshold;
static uint32_t trigger_point;
static uint32_t window;
static long long start_cycle;
static remap_t remap[REMAP_ENTRIES];

/* Count-min tables and recent-aggressor tables */
static counter_t counters[MAX_RANKS][HASHES][BANKS][COUNTERS];
static entry_t table[MAX_RANKS][TABLE_ENTRIES];

/* Counted ACTs waiting for their verdict, by cycle modulo the slots */
static act_t pending[PENDING_SLOTS];

/* Trigger queue, the head runs */
static trigger_t queue[QUEUE_DEPTH];
static int queue_count;

/* Sweeps, requested in order */
static uint32_t sweep_pending[MAX_RANKS];
static log_t sweep_list[MAX_RANKS * BANKS];
static int sweep_list_count;

/* Sweep requests of a verdict take effect in the next cycle */
static log_t staged[2];
static int staged_count;
static int sweep_running;
static int sweep_rank;
static int sweep_bank;
static int sweep_row;
static int sweep_act_done;
static int sweep_clearing;
static long long sweep_last_cycle;

/* Expected log records */
static log_t logs[LOG_SLOTS];
static int log_head;
static int log_tail;

/* Statistics */
static long long stat_triggers;
static long long stat_mitigations;
static long long stat_sweeps_started;
static long long stat_sweeps_done;
static long long stat_evictions;
static long long stat_converted;
static long long stat_estimate_triggers;
static long long stat_exact_triggers;
static long long stat_skipped;
static long long stat_age[3];
static long long stat_saturated;

/* Victim counts of the device, by physical row */
typedef struct {
  uint32_t current[4];
  uint32_t previous[4];
  int epoch;
} victim_t;

static victim_t victims[MAX_RANKS][BANKS][ROWS];
static uint32_t victim_max;

static char message[256];

/* Hashes of the specification */
static int hash0(int row) { return (row & 0x1FF) ^ ((row >> 9) & 0x7F); }

static int hash1(int row) { return (row >> 7) & 0x1FF; }

int rhm_hash(int which, int row) { return which ? hash1(row) : hash0(row); }

/* Window number of a cycle; the count of an ACT at t is taken at t + 2 */
static long long window_number(long long cycle) {
  if (window == 0) {
    return 0;
  }
  return (cycle - start_cycle) / (long long)window;
}

int rhm_epoch(long long cycle) { return (int)(window_number(cycle) & 3); }

/* Remap lookups */
static int to_physical(int row) {
  for (int i = 0; i < REMAP_ENTRIES; i++) {
    if (remap[i].valid && remap[i].logical == row) {
      return remap[i].physical;
    }
  }
  return row;
}

/* Logical address of a physical row, or -1 when no address reaches it */
static int to_logical(int physical) {
  for (int i = 0; i < REMAP_ENTRIES; i++) {
    if (remap[i].valid && remap[i].physical == physical) {
      return remap[i].logical;
    }
  }
  for (int i = 0; i < REMAP_ENTRIES; i++) {
    if (remap[i].valid && remap[i].logical == physical) {
      return -1;
    }
  }
  return physical;
}

int rhm_to_physical(int row) { return to_physical(row); }

int rhm_to_logical(int physical) { return to_logical(physical); }

void rhm_init(int ranks, int threshold_value, int window_value, long long first_cycle) {
  num_ranks = ranks;
  threshold = (uint32_t)threshold_value & 0xFFFFu;
  if (threshold != 0 && threshold < 24) {
    threshold = 24;
  }
  /* Triggers come eight ACTs early, the margin of the specification */
  trigger_point = threshold != 0 ? threshold - 8 : 0;
  window = (uint32_t)window_value;
  start_cycle = first_cycle;
  memset(remap, 0, sizeof remap);
  memset(counters, 0, sizeof counters);
  memset(table, 0, sizeof table);
  memset(pending, 0, sizeof pending);
  memset(queue, 0, sizeof queue);
  memset(sweep_pending, 0, sizeof sweep_pending);
  memset(victims, 0, sizeof victims);
  queue_count = 0;
  sweep_list_count = 0;
  staged_count = 0;
  sweep_running = 0;
  sweep_clearing = 0;
  log_head = 0;
  log_tail = 0;
  victim_max = 0;
  stat_triggers = stat_mitigations = stat_sweeps_started = stat_sweeps_done = 0;
  stat_evictions = stat_converted = stat_estimate_triggers = stat_exact_triggers = 0;
  stat_skipped = 0;
  memset(stat_age, 0, sizeof stat_age);
  stat_saturated = 0;
}

void rhm_set_remap(int index, int valid, int logical, int physical) {
  remap[index].valid = valid;
  remap[index].logical = logical & 0xFFFF;
  remap[index].physical = physical & 0xFFFF;
}

/* Read one counter as the epoch of the count sees it */
static void read_counter(counter_t *c, int epoch, uint32_t *current, uint32_t *previous) {
  int age = (epoch - c->tag) & 3;
  if (age == 0) {
    *current = c->current;
    *previous = c->previous;
  } else if (age == 1) {
    *current = 0;
    *previous = c->current;
  } else {
    *current = 0;
    *previous = 0;
  }
}

static void push_log(int rank, int bank, int row) {
  logs[log_tail % LOG_SLOTS].rank = rank;
  logs[log_tail % LOG_SLOTS].bank = bank;
  logs[log_tail % LOG_SLOTS].row = row;
  log_tail++;
}

static void stage_sweep(int rank, int bank, int row) {
  staged[staged_count].rank = rank;
  staged[staged_count].bank = bank;
  staged[staged_count].row = row;
  staged_count++;
}

static void request_sweep(int rank, int bank, int row) {
  if (sweep_running && sweep_rank == rank && sweep_bank == bank) {
    return;
  }
  if (!((sweep_pending[rank] >> bank) & 1u)) {
    sweep_pending[rank] |= 1u << bank;
    sweep_list[sweep_list_count].rank = rank;
    sweep_list[sweep_list_count].bank = bank;
    sweep_list[sweep_list_count].row = row;
    sweep_list_count++;
  }
}

static void enqueue(int rank, int bank, int row) {
  trigger_t *t;
  int physical;
  stat_triggers++;
  if (queue_count == QUEUE_DEPTH) {
    stat_converted++;
    stage_sweep(rank, bank, row);
    return;
  }
  t = &queue[queue_count++];
  memset(t, 0, sizeof *t);
  t->rank = rank;
  t->bank = bank;
  t->row = row;
  physical = to_physical(row);
  for (int d = -2; d <= 2; d++) {
    int neighbor = physical + d;
    int logical;
    if (d == 0 || neighbor < 0 || neighbor >= ROWS) {
      continue;
    }
    logical = to_logical(neighbor);
    if (logical < 0) {
      stat_skipped++;
      continue;
    }
    t->targets[t->target_count++] = logical;
  }
}

/* A counted ACT broadcast at cycle t, a cycle after its pick */
void rhm_act(int rank, int bank, int row, long long cycle) {
  act_t *a = &pending[cycle % PENDING_SLOTS];
  a->valid = 1;
  a->judged = 0;
  a->rank = rank;
  a->bank = bank;
  a->row = row;
  a->cycle = cycle;
}

/* Verdict of the ACT broadcast four cycles before; returns its estimate or -1 */
static int judge(long long cycle, int *trigger) {
  act_t *a = &pending[(cycle - 4) % PENDING_SLOTS];
  int epoch;
  uint32_t sums[HASHES];
  uint32_t estimate;
  int hit = -1;
  int free_slot = -1;
  int covered;
  *trigger = 0;
  if (!a->valid || a->judged || a->cycle != cycle - 4) {
    return -1;
  }
  a->judged = 1;
  epoch = rhm_epoch(a->cycle + 2);

  /* Count in both hashes */
  for (int h = 0; h < HASHES; h++) {
    counter_t *c = &counters[a->rank][h][a->bank][rhm_hash(h, a->row)];
    uint32_t current;
    uint32_t previous;
    read_counter(c, epoch, &current, &previous);
    if (window != 0 && (c->current != 0 || c->previous != 0)) {
      long long gap = window_number(a->cycle + 2) - c->window;
      stat_age[gap == 1 ? 0 : (gap >= 4 && ((epoch - c->tag) & 3) == 0) ? 2 : 1] += gap >= 1;
    }
    c->window = window_number(a->cycle + 2);
    if (current < COUNT_MAX) {
      current++;
    } else {
      stat_saturated++;
    }
    c->current = (uint16_t)current;
    c->previous = (uint16_t)previous;
    c->tag = (uint8_t)epoch;
    sums[h] = current + previous;
  }
  estimate = sums[0] < sums[1] ? sums[0] : sums[1];

  /* Recent-aggressor table; a bank that waits for its sweep or is under it
     takes no trigger and no new entry */
  covered = ((sweep_pending[a->rank] >> a->bank) & 1u) ||
            (sweep_running && sweep_rank == a->rank && sweep_bank == a->bank);
  for (int i = 0; i < TABLE_ENTRIES; i++) {
    entry_t *e = &table[a->rank][i];
    if (e->valid && e->bank == a->bank && e->row == a->row) {
      hit = i;
    }
    if (!e->valid && free_slot < 0) {
      free_slot = i;
    }
  }
  if (hit >= 0) {
    entry_t *e = &table[a->rank][hit];
    if (e->count < COUNT_MAX) {
      e->count++;
    }
    if (trigger_point != 0 && e->count >= trigger_point) {
      e->count = 0;
      if (!covered) {
        *trigger = 1;
        stat_exact_triggers++;
        enqueue(a->rank, a->bank, a->row);
      }
    }
  } else if (trigger_point != 0 && estimate >= trigger_point && !covered) {
    int slot = free_slot;
    if (slot < 0) {
      uint32_t lowest = 0x10000u;
      for (int i = 0; i < TABLE_ENTRIES; i++) {
        if (table[a->rank][i].count < lowest) {
          lowest = table[a->rank][i].count;
          slot = i;
        }
      }
      stat_evictions++;
      stage_sweep(a->rank, table[a->rank][slot].bank, table[a->rank][slot].row);
    }
    table[a->rank][slot].valid = 1;
    table[a->rank][slot].bank = a->bank;
    table[a->rank][slot].row = a->row;
    table[a->rank][slot].count = 0;
    *trigger = 1;
    stat_estimate_triggers++;
    enqueue(a->rank, a->bank, a->row);
  }
  return (int)estimate;
}

/* One cycle: the verdict, then the sweep requests of the last cycle's verdict */
int rhm_verdict(long long cycle, int *trigger) {
  log_t earlier[2];
  int earlier_count = staged_count;
  int estimate;
  memcpy(earlier, staged, sizeof earlier);
  staged_count = 0;
  estimate = judge(cycle, trigger);
  for (int k = 0; k < earlier_count; k++) {
    request_sweep(earlier[k].rank, earlier[k].bank, earlier[k].row);
  }
  return estimate;
}

int rhm_queue_count(void) { return queue_count; }

int rhm_pending_count(long long cycle);

/* Only mitigation ACTs may be picked in cycle c: fewer than MIN_FREE places
   are free once the ACTs of cycles c - 4 to c - 1 are counted, or exactly
   MIN_FREE and a counted ACT is broadcast in c, which the pipeline takes in
   only in c + 1 */
int rhm_mitig_only(long long cycle, int bcast_counted) {
  int used = queue_count + rhm_pending_count(cycle);
  return used > QUEUE_DEPTH - MIN_FREE || (bcast_counted && used == QUEUE_DEPTH - MIN_FREE);
}

/* A tracker ACT is counted when it is a step of the oldest trigger's neighbor
   refresh, and not when it belongs to the sweep */
int rhm_tracker_counted(int rank, int bank) {
  return queue_count != 0 && queue[0].rank == rank && queue[0].bank == bank;
}

/* Banks that must be held in cycle c, as {rank, bank} bits */
static void add_bank(uint32_t *mask, int rank, int bank) { mask[rank] |= 1u << bank; }

void rhm_block(long long cycle, int *rank0, int *rank1) {
  uint32_t mask[MAX_RANKS] = {0, 0};
  for (int s = 0; s < PENDING_SLOTS; s++) {
    if (pending[s].valid && pending[s].cycle >= cycle - 4 && pending[s].cycle < cycle) {
      add_bank(mask, pending[s].rank, pending[s].bank);
    }
  }
  for (int q = 0; q < queue_count; q++) {
    add_bank(mask, queue[q].rank, queue[q].bank);
  }
  for (int r = 0; r < num_ranks; r++) {
    mask[r] |= sweep_pending[r];
  }
  if (sweep_running) {
    add_bank(mask, sweep_rank, sweep_bank);
  }
  *rank0 = (int)mask[0];
  *rank1 = (int)mask[1];
}

/* Nothing queued, running or waiting for a verdict */
int rhm_idle(long long cycle) {
  for (int s = 0; s < PENDING_SLOTS; s++) {
    if (pending[s].valid && pending[s].cycle >= cycle - 4) {
      return 0;
    }
  }
  if (queue_count != 0 || sweep_running || staged_count != 0) {
    return 0;
  }
  for (int r = 0; r < num_ranks; r++) {
    if (sweep_pending[r] != 0) {
      return 0;
    }
  }
  return 1;
}

int rhm_sweep_busy(void) {
  int busy = sweep_running || staged_count != 0;
  for (int r = 0; r < num_ranks; r++) {
    busy |= sweep_pending[r] != 0;
  }
  return busy;
}

int rhm_sweep_clearing(void) { return sweep_running && sweep_clearing; }

int rhm_sweep_bank(void) { return sweep_running ? sweep_rank * BANKS + sweep_bank : -1; }

const char *rhm_message(void) { return message; }

/* A command of the tracker was taken; open tells whether the bank was open.
   Returns 0 for a step of a neighbor refresh, 1 when it completes one, 4 for
   a step of the sweep, and -1 with a message otherwise. */
int rhm_tracker_cmd(long long cycle, int is_act, int rank, int bank, int row, int open) {
  trigger_t *head = queue_count ? &queue[0] : NULL;
  int result = 4;

  /* Neighbor refresh of the oldest trigger */
  if (head && head->rank == rank && head->bank == bank) {
    if (head->step >= head->target_count) {
      snprintf(message, sizeof message, "command after the last neighbor of row %d", head->row);
      return -1;
    }
    if (is_act) {
      if (head->act_done || row != head->targets[head->step]) {
        snprintf(message, sizeof message, "neighbor ACT of row %d, expected %d (aggressor %d, step %d)",
                 row, head->targets[head->step], head->row, head->step);
        return -1;
      }
      head->act_done = 1;
      return 0;
    }
    if (!open) {
      snprintf(message, sizeof message, "PRE of a closed bank");
      return -1;
    }
    if (head->act_done) {
      head->act_done = 0;
      head->step++;
      if (head->step == head->target_count) {
        memmove(&queue[0], &queue[1], sizeof(trigger_t) * (QUEUE_DEPTH - 1));
        queue_count--;
        stat_mitigations++;
        return 1;
      }
    }
    return 0;
  }

  if (!sweep_running) {
    snprintf(message, sizeof message, "command to rank %d bank %d, which has no trigger or sweep", rank, bank);
    return -1;
  }
  if (sweep_rank != rank || sweep_bank != bank || sweep_clearing) {
    snprintf(message, sizeof message, "command to rank %d bank %d during the sweep of rank %d bank %d", rank, bank,
             sweep_rank, sweep_bank);
    return -1;
  }
  if (is_act) {
    if (sweep_act_done || row != sweep_row) {
      snprintf(message, sizeof message, "sweep ACT of row %d, expected %d", row, sweep_row);
      return -1;
    }
    sweep_act_done = 1;
    return result;
  }
  if (!open) {
    snprintf(message, sizeof message, "sweep PRE of a closed bank");
    return -1;
  }
  if (sweep_act_done) {
    sweep_act_done = 0;
    sweep_row++;
    if (sweep_row == ROWS) {
      sweep_clearing = 1;
      sweep_last_cycle = cycle;
    }
  }
  return result;
}

/* The tracker started a sweep in cycle c: the oldest request, once no
   trigger or verdict of its bank is left. Returns -1 with a message when it
   may not start. */
int rhm_sweep_start(long long cycle) {
  log_t next;
  if (sweep_running) {
    snprintf(message, sizeof message, "sweep started while another runs");
    return -1;
  }
  if (sweep_list_count == 0) {
    snprintf(message, sizeof message, "sweep started with none requested");
    return -1;
  }
  next = sweep_list[0];
  for (int q = 0; q < queue_count; q++) {
    if (queue[q].rank == next.rank && queue[q].bank == next.bank) {
      snprintf(message, sizeof message, "sweep of rank %d bank %d before its queued trigger", next.rank, next.bank);
      return -1;
    }
  }
  for (int s = 0; s < PENDING_SLOTS; s++) {
    if (pending[s].valid && pending[s].cycle >= cycle - 4 && pending[s].cycle < cycle &&
        pending[s].rank == next.rank && pending[s].bank == next.bank) {
      snprintf(message, sizeof message, "sweep of rank %d bank %d before the verdict of its ACT", next.rank,
               next.bank);
      return -1;
    }
  }
  memmove(&sweep_list[0], &sweep_list[1], sizeof(log_t) * (size_t)(sweep_list_count - 1));
  sweep_list_count--;
  sweep_pending[next.rank] &= ~(1u << next.bank);
  sweep_running = 1;
  sweep_rank = next.rank;
  sweep_bank = next.bank;
  sweep_row = 0;
  sweep_act_done = 0;
  sweep_clearing = 0;
  stat_sweeps_started++;
  push_log(next.rank, next.bank, next.row);
  return 0;
}

/* ACTs of cycles c - 4 to c - 1 */
int rhm_pending_count(long long cycle) {
  int n = 0;
  for (int s = 0; s < PENDING_SLOTS; s++) {
    if (pending[s].valid && pending[s].cycle >= cycle - 4 && pending[s].cycle < cycle) {
      n++;
    }
  }
  return n;
}

/* The tracker has released the swept bank: its counters read one and its
   table entries are gone */
void rhm_sweep_release(void) {
  int epoch = rhm_epoch(sweep_last_cycle + 1);
  for (int h = 0; h < HASHES; h++) {
    for (int i = 0; i < COUNTERS; i++) {
      counter_t *c = &counters[sweep_rank][h][sweep_bank][i];
      c->current = 1;
      c->previous = 0;
      c->tag = (uint8_t)epoch;
    }
  }
  for (int i = 0; i < TABLE_ENTRIES; i++) {
    if (table[sweep_rank][i].bank == sweep_bank) {
      table[sweep_rank][i].valid = 0;
      table[sweep_rank][i].count = 0;
    }
  }
  sweep_running = 0;
  sweep_clearing = 0;
  stat_sweeps_done++;
}

/* Expected log records, oldest first */
int rhm_log_pop(int *rank, int *bank, int *row) {
  if (log_head == log_tail) {
    return 0;
  }
  *rank = logs[log_head % LOG_SLOTS].rank;
  *bank = logs[log_head % LOG_SLOTS].bank;
  *row = logs[log_head % LOG_SLOTS].row;
  log_head++;
  return 1;
}

int rhm_log_waiting(void) { return log_tail - log_head; }

/* Device side: every ACT restores its own row and disturbs the rows at
   distance one and two. Refresh of the rows is not modeled; in its place only
   the ACTs of the current and the previous window are counted, which is what
   a refresh interval of at most one window guarantees. Returns the highest
   count it made, and names the pair in the message when it passes the
   threshold. */
int rhm_device_act(int rank, int bank, int row, long long cycle) {
  int aggressor = to_physical(row);
  int epoch = (int)window_number(cycle + 2);
  uint32_t worst = 0;
  victim_t *own = &victims[rank][bank][aggressor];
  memset(own, 0, sizeof *own);
  own->epoch = epoch;

  for (int d = -2; d <= 2; d++) {
    int victim = aggressor + d;
    int slot = d < 0 ? d + 2 : d + 1;
    victim_t *v;
    uint32_t total;
    if (d == 0 || victim < 0 || victim >= ROWS) {
      continue;
    }
    v = &victims[rank][bank][victim];
    if (v->epoch != epoch) {
      for (int k = 0; k < 4; k++) {
        v->previous[k] = (epoch - v->epoch == 1) ? v->current[k] : 0;
        v->current[k] = 0;
      }
      v->epoch = epoch;
    }
    v->current[slot]++;
    total = v->current[slot] + v->previous[slot];
    if (total > victim_max) {
      victim_max = total;
    }
    /* A row that no address reaches holds no data */
    if (to_logical(victim) < 0) {
      continue;
    }
    if (threshold != 0 && total > threshold && total > worst) {
      worst = total;
      snprintf(message, sizeof message,
               "rank %d bank %d: physical row %d has seen %u ACTs of row %d since its last refresh", rank, bank,
               victim, total, aggressor);
    }
  }
  return (int)worst;
}

void rhm_stats(void) {
  if (window != 0) {
    printf("  model: counters read one window old %lld times, older %lld times, four or more windows old "
           "and read as current %lld times\n",
           stat_age[0], stat_age[1], stat_age[2]);
  }
  printf("  model: %lld triggers (%lld estimate, %lld exact), %lld neighbor refreshes, %lld skipped neighbors\n",
         stat_triggers, stat_estimate_triggers, stat_exact_triggers, stat_mitigations, stat_skipped);
  if (stat_saturated != 0) {
    printf("  model: %lld counts at 65,535 stayed there\n", stat_saturated);
  }
  printf("  model: %lld evictions, %lld triggers turned into sweeps, %lld sweeps started, %lld done, "
         "highest victim count %u\n",
         stat_evictions, stat_converted, stat_sweeps_started, stat_sweeps_done, victim_max);
}

long long rhm_stat(int which) {
  switch (which) {
    case 0: return stat_triggers;
    case 1: return stat_mitigations;
    case 2: return stat_sweeps_started;
    case 3: return stat_sweeps_done;
    case 4: return stat_evictions;
    case 5: return stat_converted;
    case 6: return stat_estimate_triggers;
    case 7: return stat_exact_triggers;
    default: return (long long)victim_max;
  }
}

#ifdef __cplusplus
}
#endif
