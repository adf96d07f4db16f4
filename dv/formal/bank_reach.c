// Cell bank loop reachability

// Enumerates every state of the fv_ing_banks harness that its assumptions allow from reset,
// breadth first, and counts the states in which a bank space is negative. Build with
// -DBANK_CELLS=N, and size the tables with -DTABLE_BITS and -DQUEUE_MAX; -DNO_GUARD_CHECK
// advertises at every decision, and -DROTATE_FROM_LEAST starts the rotation at the least free
// bank. Both are deliberate faults for showing that the check can fail.
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifndef BANK_CELLS
#define BANK_CELLS 6
#endif
#define SLACK 16
#define GUARD_CELLS 4
#define MAX_CELLS 6
#define HOLD_CYCLES 3
#ifndef TABLE_BITS
#define TABLE_BITS 27
#endif
#ifndef QUEUE_MAX
#define QUEUE_MAX (1ull << 26)
#endif

enum { GUARD_SAMPLE, GUARD_SUM, GUARD_DECIDE, GUARD_HOLD };

typedef struct {
  int8_t space[4];
  uint8_t least, min, guard, hold;
  int16_t returns, snap, total;
} state_t;

static uint64_t *table;
static state_t *queue;
static size_t queued;

// Least margin 8 min S - outstanding units, where the registered least free bank is the only
// least free bank and where it is stale or tied
static int margin_fresh = 1 << 20;
static int margin_stale = 1 << 20;

// Pack a state into one word, offset so that every field is positive
static uint64_t key_of(const state_t *s) {
  uint64_t k = 0;
  for (int b = 0; b < 4; b++) k = k * 64 + (uint64_t)(s->space[b] + 32);
  k = k * 4 + s->least;
  k = k * 64 + s->min;
  k = k * 4 + s->guard;
  k = k * 4 + s->hold;
  k = k * 512 + (uint64_t)s->returns;
  k = k * 512 + (uint64_t)s->snap;
  k = k * 512 + (uint64_t)s->total;
  return k + 1;
}

// Add a state unless it was seen before
static void visit(const state_t *s) {
  uint64_t k = key_of(s);
  size_t h = (size_t)((k * 0x9E3779B97F4A7C15ull) >> (64 - TABLE_BITS));
  while (table[h]) {
    if (table[h] == k) return;
    h = (h + 1) & ((1ull << TABLE_BITS) - 1);
  }
  if (queued == QUEUE_MAX) {
    fprintf(stderr, "bank_reach: more than %llu states\n", QUEUE_MAX);
    exit(2);
  }
  table[h] = k;
  queue[queued++] = *s;
}

int main(void) {
  table = calloc(1ull << TABLE_BITS, sizeof *table);
  queue = malloc(sizeof *queue * QUEUE_MAX);
  if (!table || !queue) {
    fprintf(stderr, "bank_reach: out of memory\n");
    return 2;
  }

  // Reset
  state_t reset;
  memset(&reset, 0, sizeof reset);
  for (int b = 0; b < 4; b++) reset.space[b] = BANK_CELLS;
  reset.least = 3;
  reset.min = BANK_CELLS;
  visit(&reset);

  size_t done = 0;
  long negative = 0;
  long overdrawn = 0;
  int lowest = BANK_CELLS;
  while (done < queued) {
    state_t s = queue[done++];
    int sum = 0;
    for (int b = 0; b < 4; b++) {
      sum += s.space[b];
      if (s.space[b] < lowest) lowest = s.space[b];
    }
    for (int b = 0; b < 4; b++) {
      if (s.space[b] < 0) {
        negative++;
        break;
      }
    }

    // Registers that do not depend on the inputs
    int outstanding = 2 * (sum - SLACK) - s.returns;

    // Count the states where the harness's unsigned count of outstanding credits would wrap, in
    // which this program and the harness would differ
    if (outstanding < 0) overdrawn++;

    // Track the margin of the least space over the outstanding credits
    int least_space = s.space[0];
    for (int b = 1; b < 4; b++) {
      if (s.space[b] < least_space) least_space = s.space[b];
    }
    int at_least = 0;
    for (int b = 0; b < 4; b++) {
      if (s.space[b] == least_space) at_least++;
    }
    int margin = 8 * least_space - outstanding;
    if (at_least == 1 && s.space[s.least] == least_space) {
      if (margin < margin_fresh) margin_fresh = margin;
    } else if (margin < margin_stale) {
      margin_stale = margin;
    }
#ifdef NO_GUARD_CHECK
    int advertise = s.guard == GUARD_DECIDE;
#else
    int advertise = s.guard == GUARD_DECIDE && 8 * s.min >= s.total + 8 * GUARD_CELLS;
#endif
    state_t next = s;
    for (int b = 0; b < 4; b++) {
      int last = 1;
      for (int a = 0; a < 4; a++) {
        if (a != b && !(s.space[a] > s.space[b] || (s.space[a] == s.space[b] && a < b))) last = 0;
      }
      if (last) {
        next.least = (uint8_t)b;
        next.min = (uint8_t)(s.space[b] < 0 ? 0 : s.space[b]);
      }
    }
    switch (s.guard) {
      case GUARD_SAMPLE:
        next.snap = s.returns;
        next.total = (int16_t)(outstanding + s.returns);
        next.guard = GUARD_SUM;
        break;
      case GUARD_SUM:
        next.guard = GUARD_DECIDE;
        break;
      case GUARD_DECIDE:
        next.guard = GUARD_HOLD;
        next.hold = HOLD_CYCLES;
        break;
      default:
        next.hold = (uint8_t)(s.hold - 1);
        if (s.hold == 1) next.guard = GUARD_SAMPLE;
    }

    // Every beat within the credits, and every release of cells in use
    for (int cells = 0; cells <= 4 * MAX_CELLS && 2 * cells <= outstanding; cells++) {
      int reserve[4], most[4], possible = 1;
      for (int b = 0; b < 4; b++) {
#ifdef ROTATE_FROM_LEAST
        int offset = (b - s.least) & 3;
#else
        int offset = (b - s.least - 1) & 3;
#endif
        reserve[b] = cells / 4 + (offset < (cells & 3));
        most[b] = BANK_CELLS - s.space[b] + reserve[b];
        if (most[b] > 4) most[b] = 4;
        if (most[b] < 0) possible = 0;
      }
      if (!possible) continue;
      int free[4];
      for (free[0] = 0; free[0] <= most[0]; free[0]++)
        for (free[1] = 0; free[1] <= most[1]; free[1]++)
          for (free[2] = 0; free[2] <= most[2]; free[2]++)
            for (free[3] = 0; free[3] <= most[3]; free[3]++) {
              state_t t = next;
              int freed = 0;
              for (int b = 0; b < 4; b++) {
                t.space[b] = (int8_t)(s.space[b] - reserve[b] + free[b]);
                freed += free[b];
              }
              t.returns = (int16_t)(s.returns + 2 * freed - (advertise ? s.snap : 0));
              visit(&t);
            }
    }
    if ((done & 0xfffff) == 0) fprintf(stderr, "bank_reach: %zu states done, %zu found\n", done, queued);
  }
  printf("bank_reach: %d cells a bank, %zu states, least space %d, %ld states with a negative space\n",
         BANK_CELLS, queued, lowest, negative);
  printf("bank_reach: %ld states with negative outstanding credits\n", overdrawn);
  printf("bank_reach: least margin 8 min S - outstanding %d with the registered least free bank "
         "alone at the least space, %d otherwise\n",
         margin_fresh, margin_stale);
  return (negative || overdrawn) ? 1 : 0;
}
