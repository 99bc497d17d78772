// Cycle model of the 25G build's keystream path from intake to pipeline
// entry, for the transmit admission bounds. Every transmit port offers a beat
// in every cycle it may, each beat a block, in fragments of random length.
// Every receive port sends as many blocks as its window contract allows
// (bucket of 2,423 in 1/64 byte, 375 a cycle, 16 line bytes a block and 8 a
// header, a packet start at most every two cycles). Every fragment's
// decision comes at the worst merge wait of its lane. The scheduler is the
// RTL's: queues of 3, earliest deadline, receive first on ties, rotating port
// order, one grant a port-direction, late receive heads discarded.
// Usage: admission global_backlog [cycles] [seeds] [receive 0/1]
//        [transmit ports offering] [longest fragment] [receive pause percent, or
//        -1 for bursts timed to transmit fragment starts] [merge waits, transmit
//        and receive] [port cap, 0 for none] [ports] [pipelines] [unencrypted
//        transmit fragments, percent] [transmit fragments taken as received,
//        percent] [their decision waits for the next record, 0/1]
// An unencrypted fragment's ticks are cancelled. A fragment taken as
// received (a header or descriptor error) is unencrypted too and has no end
// by length. Every decision leaves with its fragment's last tick, or, for a
// fragment taken as received and the last argument 1, in a cycle of its own
// once the next fragment's tick is at the head.
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum { MAX_PORTS = 4, MAX_NPD = 8, DEPTH = 3, OFFSET = 23, TICKQ = 4096 };
static int PORTS = 4, NPD = 8, PIPES = 5;
enum { CAP = 2423, RATE = 375, BLOCK_COST = 1024, HEADER_COST = 512 };
// A decision reaches the CB generator 10 + merge wait cycles after the first
// beat, and its blocks are offered from the next cycle.
static int WAIT_TX = 7, WAIT_RX = 3;

typedef struct { int stamp, frag, queued, last; } tick_t;

typedef struct {
  tick_t ticks[TICKQ]; int thead, ttail;   // CB generator tick queue
  int dec_at[1 << 16];                     // decision cycle per fragment
  int queue[DEPTH + 1], nq;                // scheduler queue, deadlines
  int inflight;
  int frag, left, planned, since_start, hold;  // input state
  int bucket;
  unsigned char clear[1 << 16];            // unencrypted fragment
  unsigned char received[1 << 16];         // taken as received
  int stale, cancel;                       // decision pop pending, cancel out
} pd_t;

static pd_t pd[MAX_NPD];
static unsigned long rng_state;

static unsigned rnd(void) {
  rng_state = rng_state * 6364136223846793005UL + 1442695040888963407UL;
  return (unsigned)(rng_state >> 33);
}

static int rx_pd(int p) { return 2 * p + 1; }
static int tx_pd(int p) { return 2 * p; }

int main(int argc, char **argv) {
  int global = argc > 1 ? atoi(argv[1]) : 48;
  int cycles = argc > 2 ? atoi(argv[2]) : 200000;
  int seeds = argc > 3 ? atoi(argv[3]) : 4;
  int rx_on = argc > 4 ? atoi(argv[4]) : 1;
  int tx_ports = argc > 5 ? atoi(argv[5]) : PORTS;
  int longest = argc > 6 ? atoi(argv[6]) : 1024;
  int pause = argc > 7 ? atoi(argv[7]) : 0;
  if (argc > 8) WAIT_TX = atoi(argv[8]);
  if (argc > 9) WAIT_RX = atoi(argv[9]);
  int cap = argc > 10 ? atoi(argv[10]) : 0;
  if (argc > 11) PORTS = atoi(argv[11]);
  if (argc > 12) PIPES = atoi(argv[12]);
  int clear_percent = argc > 13 ? atoi(argv[13]) : 0;
  int received_percent = argc > 14 ? atoi(argv[14]) : 0;
  int received_stale = argc > 15 ? atoi(argv[15]) : 0;
  NPD = 2 * PORTS;
  if (tx_ports > PORTS) tx_ports = PORTS;
  long misses = 0, discards = 0, tx_blocks = 0, rx_blocks = 0;
  int min_slack = 1 << 30, min_rx_slack = 1 << 30, peak_backlog = 0, peak_held = 0;
  double worst_share = 1e9;

  for (int seed = 1; seed <= seeds; seed++) {
    rng_state = (unsigned long)seed * 0x9E3779B97F4A7C15UL;
    memset(pd, 0, sizeof pd);
    int backlog = 0, ok = 1, rotation = 0, burst_at = -100;
    int ticks_now[MAX_NPD] = {0}, tick_stamp[MAX_NPD], tick_frag[MAX_NPD], tick_last[MAX_NPD];
    int grant_q[MAX_NPD] = {0};
    int held[MAX_PORTS] = {0}, port_ok[MAX_PORTS];
    long admitted[MAX_PORTS] = {0};
    for (int p = 0; p < MAX_PORTS; p++) port_ok[p] = 1;
    for (int p = 0; p < PORTS; p++) pd[rx_pd(p)].bucket = CAP;
    for (int i = 0; i < NPD; i++) pd[i].since_start = 2;

    for (int c = 0; c < cycles; c++) {
      // ticks of the beats admitted last cycle enter the CB generators
      int tx_ticks[MAX_PORTS] = {0};
      for (int i = 0; i < NPD; i++) {
        if (!ticks_now[i]) continue;
        pd[i].ticks[pd[i].ttail++ % TICKQ] = (tick_t){tick_stamp[i], tick_frag[i], c, tick_last[i]};
        if (i % 2 == 0) tx_ticks[i / 2] = 1;
        ticks_now[i] = 0;
      }

      // intake: transmit beats while the backlog has room, receive by contract
      for (int p = 0; p < PORTS; p++) {
        pd_t *t = &pd[tx_pd(p)];
        if (p < tx_ports && ok && port_ok[p] && (t->left > 0 || t->since_start >= 2)) {
          if (t->left == 0) {
            t->frag = (t->frag + 1) & 0xffff;
            t->left = (rnd() % 4 == 0) ? 1 + rnd() % 4 : 1 + rnd() % longest;
            t->since_start = 0;
            t->dec_at[t->frag] = c + 11 + WAIT_TX;
            int pick = (int)(rnd() % 100);
            t->received[t->frag] = pick < received_percent;
            t->clear[t->frag] = pick < received_percent + clear_percent;
            if (c > burst_at + 20) burst_at = c + (int)(rnd() % 12);
          }
          t->left--;
          ticks_now[tx_pd(p)] = 1; tick_stamp[tx_pd(p)] = c; tick_frag[tx_pd(p)] = t->frag;
          tick_last[tx_pd(p)] = t->left == 0;
          admitted[p]++;
        }
        t->since_start++;

        // A fragment of n beats ending in an 8-byte beat takes 16 n line
        // bytes with its header, so receive blocks cost 16 bytes each.
        pd_t *r = &pd[rx_pd(p)];
        if (rx_on) {
          if (r->left == 0 && r->planned == 0) r->planned = (rnd() % 2) ? 1 : 2 + rnd() % 5;
          int start = r->left == 0;
          int beats = start ? r->planned : r->left;
          int cost = start ? HEADER_COST + (beats == 1 ? HEADER_COST : BLOCK_COST)
                           : (beats == 1 ? HEADER_COST : BLOCK_COST);
          // A pause lets the bucket fill, so that a burst follows. A negative
          // pause sends receive only in bursts timed to the starts of
          // transmit fragments, every port at once.
          int quiet;
          if (pause < 0) {
            quiet = c < burst_at || c > burst_at + 12;
          } else {
            if (r->hold > 0) r->hold--;
            else if (start && (int)(rnd() % 100) < pause) r->hold = rnd() % 24;
            quiet = r->hold > 0;
          }
          if (!quiet && r->bucket >= cost && (!start || r->since_start >= 2)) {
            if (start) {
              r->frag = (r->frag + 1) & 0xffff;
              r->left = r->planned;
              r->planned = 0;
              r->since_start = 0;
              r->dec_at[r->frag] = c + 11 + WAIT_RX;
            }
            r->bucket -= cost;
            r->left--;
            ticks_now[rx_pd(p)] = 1; tick_stamp[rx_pd(p)] = c; tick_frag[rx_pd(p)] = r->frag;
            tick_last[rx_pd(p)] = r->left == 0;
          }
          r->bucket += RATE;
          if (r->bucket > CAP) r->bucket = CAP;
          r->since_start++;
        }
      }

      // scheduler: rank the heads pushed before this cycle
      int grant[MAX_NPD] = {0}, drop[MAX_NPD] = {0};
      int compete[MAX_NPD], slack[MAX_NPD];
      for (int i = 0; i < NPD; i++) {
        compete[i] = 0;
        if (pd[i].nq == 0) continue;
        slack[i] = pd[i].queue[0] - (c + 1);
        if (i % 2 == 1 && slack[i] < 0) drop[i] = 1;
        else compete[i] = 1;
      }
      for (int i = 0; i < NPD; i++) {
        if (!compete[i]) continue;
        int rank = 0;
        for (int j = 0; j < NPD; j++) {
          if (j == i || !compete[j]) continue;
          int ahead;
          if (slack[j] != slack[i]) ahead = slack[j] < slack[i];
          else if (j % 2 != i % 2) ahead = j % 2 == 1;
          else ahead = ((j / 2 - rotation + PORTS) % PORTS) < ((i / 2 - rotation + PORTS) % PORTS);
          rank += ahead;
        }
        grant[i] = rank < PIPES;
      }
      for (int i = 0; i < NPD; i++) {
        if (grant[i]) {
          int s = pd[i].queue[0] - (c + 1);
          if (i % 2 == 0) {
            tx_blocks++;
            if (s < 0) misses++;
            if (s < min_slack) min_slack = s;
          } else {
            rx_blocks++;
            if (s < min_rx_slack) min_rx_slack = s;
          }
        }
        if (drop[i]) discards++;
      }

      // CB generators offer the block whose tick and decision are both in,
      // a tick from the cycle after it was queued
      int push[MAX_NPD] = {0}, push_deadline[MAX_NPD], cancels[MAX_PORTS] = {0};
      for (int i = 0; i < NPD; i++) {
        pd_t *q = &pd[i];
        if (i % 2 == 0) cancels[i / 2] = q->cancel;
        q->cancel = 0;
        int ready = q->nq + q->inflight < DEPTH;
        if (q->thead == q->ttail) continue;
        tick_t h = q->ticks[q->thead % TICKQ];
        if (h.queued >= c) continue;
        if (q->stale) { q->stale = 0; continue; }
        if (q->dec_at[h.frag] > c) continue;
        if (q->clear[h.frag]) {
          q->thead++;
          q->cancel = 1;
          q->stale = received_stale && q->received[h.frag] && h.last;
          continue;
        }
        if (!ready) continue;
        push[i] = 1; push_deadline[i] = h.stamp + OFFSET;
        q->thead++;
      }

      // backlog: ticks in, grants of last cycle and no cancels out
      int tx_grants = 0;
      for (int p = 0; p < PORTS; p++) tx_grants += grant_q[tx_pd(p)];
      int backlog_next = backlog;
      for (int p = 0; p < PORTS; p++) backlog_next += tx_ticks[p];
      backlog_next -= tx_grants;
      for (int p = 0; p < PORTS; p++) backlog_next -= cancels[p];
      backlog = backlog_next;
      if (backlog > peak_backlog) peak_backlog = backlog;
      ok = backlog_next + 2 * PORTS <= global;
      for (int p = 0; p < PORTS; p++) {
        held[p] += tx_ticks[p] - grant_q[tx_pd(p)] - cancels[p];
        if (held[p] > peak_held) peak_held = held[p];
        port_ok[p] = cap == 0 || held[p] + 2 <= cap;
      }

      // queue updates
      for (int i = 0; i < NPD; i++) {
        pd_t *q = &pd[i];
        if (grant[i] || drop[i]) {
          for (int k = 1; k < q->nq; k++) q->queue[k - 1] = q->queue[k];
          q->nq--;
        }
        q->inflight = grant[i] || drop[i];
        if (push[i]) q->queue[q->nq++] = push_deadline[i];
        grant_q[i] = grant[i];
      }
      rotation = (rotation + 1) % PORTS;
    }
    for (int p = 0; p < tx_ports; p++) {
      double share = (double)admitted[p] / cycles;
      if (share < worst_share) worst_share = share;
    }
  }
  printf("ports %d, pipelines %d, port cap %d, peak port count %d\n", PORTS, PIPES, cap, peak_held);
  if (clear_percent || received_percent)
    printf("unencrypted transmit fragments %d %%, taken as received %d %%%s\n", clear_percent,
           received_percent, received_stale ? ", waiting for the next record" : "");
  printf("backlog %d, receive %d, transmit ports %d, longest %d, waits %d %d: "
         "%ld transmit blocks, %ld misses, least slack %d; %ld receive blocks, %ld discards, "
         "least slack %d; peak backlog %d; least transmit share %.3f beats a cycle\n",
         global, rx_on, tx_ports, longest, WAIT_TX, WAIT_RX, tx_blocks, misses, min_slack,
         rx_blocks, discards, min_rx_slack, peak_backlog, worst_share);
  return misses != 0;
}
