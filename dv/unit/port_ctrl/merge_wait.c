// Exhaustive search of one port's merge under the rate contract of a build.
// Transmit ops come at least 2 cycles apart, burst marks included, in every
// build. Receive ops of the 10G builds come at least 3 cycles apart and,
// through a bucket of 4.41 cycles, at most one every 3.41 cycles. Those of
// the 25G build come at least 2 cycles apart, and a bucket holds the line
// bytes to (375 n + 2048) / 64 in any n cycles, 16 bytes an op. A command may
// follow the previous one after 10 cycles, a key load after 17. A repair may
// enter any free merge cycle. A transmit head that has waited more than the
// given number of cycles goes ahead of receive, and -1 keeps receive first.
// Usage: merge_wait [10|25] [repairs 0/1] [commands 0/1] [transmit bound]
//        [largest transmit wait] [largest receive wait] [op queue depth]
//        [trace file]
// With the limits given, the exit status is 1 when a wait or an occupancy
// passes its limit or a queue overflows. A trace file receives the shortest
// input sequence that reaches the largest transmit wait, one cycle a line in
// hex (command 0 none, 1 other, 2 key load in bits 4:3, then transmit push,
// receive push and repair offered), closed by ff.
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <stdint.h>

typedef unsigned __int128 u128;

enum { TXQ = 7, RXQ = 7, AGE_MAX = 15, GAP_OTHER = 10, GAP_LOAD = 17, CMD_WAIT = 8 };

typedef struct {
  int tx_gap, rx_gap, cap, cost, rate;
} contract_t;

// Bucket units: hundredths of a cycle at 10G, 1/64 byte at 25G
static const contract_t CONTRACT_10G = {2, 3, 441, 341, 100};
static const contract_t CONTRACT_25G = {2, 2, 2423, 1024, 375};

typedef struct {
  int bubble, cmd, age, load, since, txgap, rxgap, bucket;
  int ntx, tx[TXQ], nrx, rx[RXQ];
} st_t;

static contract_t con;
static int repairs_on = 1, cmds_on = 1, tx_bound = -1;

static u128 pack(const st_t *s) {
  u128 k = 0;
  k = k * 4 + s->bubble;
  k = k * 2 + s->cmd;
  k = k * 16 + s->age;
  k = k * 2 + s->load;
  k = k * 32 + s->since;
  k = k * 4 + s->txgap;
  k = k * 4 + s->rxgap;
  k = k * 4096 + s->bucket;
  k = k * 8 + s->ntx;
  for (int i = 0; i < TXQ; i++) k = k * 16 + (i < s->ntx ? s->tx[i] : 0);
  k = k * 8 + s->nrx;
  for (int i = 0; i < RXQ; i++) k = k * 16 + (i < s->nrx ? s->rx[i] : 0);
  return k;
}

static void unpack(u128 k, st_t *s) {
  for (int i = RXQ - 1; i >= 0; i--) { s->rx[i] = k % 16; k /= 16; }
  s->nrx = k % 8; k /= 8;
  for (int i = TXQ - 1; i >= 0; i--) { s->tx[i] = k % 16; k /= 16; }
  s->ntx = k % 8; k /= 8;
  s->bucket = k % 4096; k /= 4096;
  s->rxgap = k % 4; k /= 4;
  s->txgap = k % 4; k /= 4;
  s->since = k % 32; k /= 32;
  s->load = k % 2; k /= 2;
  s->age = k % 16; k /= 16;
  s->cmd = k % 2; k /= 2;
  s->bubble = k % 4;
}

// open addressing set
static u128 *tab; static char *used; static size_t tsize, tcount;
static u128 *queue; static size_t qhead, qtail, qsize;
static uint32_t *parent; static uint8_t *choice;

static int insert(u128 k, uint32_t from, uint8_t step) {
  size_t h = (size_t)((k * (u128)0x9E3779B97F4A7C15ULL) >> 64) & (tsize - 1);
  while (used[h]) { if (tab[h] == k) return 0; h = (h + 1) & (tsize - 1); }
  used[h] = 1; tab[h] = k; tcount++;
  if (tcount * 2 > tsize) { fprintf(stderr, "table full\n"); exit(1); }
  if (qtail >= qsize) { fprintf(stderr, "queue full\n"); exit(1); }
  parent[qtail] = from; choice[qtail] = step;
  queue[qtail++] = k;
  return 1;
}

static int max_wait_tx, max_wait_rx, max_occ_tx, max_occ_rx, overflow, aged_pops;

int main(int argc, char **argv) {
  con = CONTRACT_10G;
  if (argc > 1 && atoi(argv[1]) == 25) con = CONTRACT_25G;
  if (argc > 2) repairs_on = atoi(argv[2]);
  if (argc > 3) cmds_on = atoi(argv[3]);
  if (argc > 4) tx_bound = atoi(argv[4]);
  int tx_limit = argc > 5 ? atoi(argv[5]) : -1;
  int rx_limit = argc > 6 ? atoi(argv[6]) : -1;
  int depth = argc > 7 ? atoi(argv[7]) : -1;
  tsize = (size_t)1 << 25; qsize = tsize / 2;
  tab = malloc(tsize * sizeof(u128)); used = calloc(tsize, 1); queue = malloc(qsize * sizeof(u128));
  const char *trace = argc > 8 ? argv[8] : NULL;
  parent = malloc(qsize * sizeof(uint32_t)); choice = malloc(qsize);
  if (!tab || !used || !queue || !parent || !choice) { fprintf(stderr, "out of memory\n"); return 1; }
  uint32_t witness = UINT32_MAX; uint8_t witness_step = 0;
  st_t s0; memset(&s0, 0, sizeof s0);
  s0.since = GAP_LOAD; s0.txgap = con.tx_gap; s0.rxgap = con.rx_gap; s0.bucket = con.cap;
  insert(pack(&s0), UINT32_MAX, 0);
  while (qhead < qtail) {
    uint32_t current = (uint32_t)qhead;
    st_t s; unpack(queue[qhead++], &s);
    // choices: new command (0 none, 1 other, 2 load), tx push, rx push, repair
    for (int c = 0; c < 3; c++) {
      if (c && (!cmds_on || s.cmd)) continue;
      if (c == 1 && s.since < GAP_OTHER) continue;
      if (c == 2 && s.since < GAP_LOAD) continue;
      for (int tp = 0; tp < 2; tp++) {
        if (tp && s.txgap < con.tx_gap) continue;
        for (int rp = 0; rp < 2; rp++) {
          if (rp && (s.rxgap < con.rx_gap || s.bucket < con.cost)) continue;
          for (int rep = 0; rep < 2; rep++) {
            if (rep && !repairs_on) continue;
            st_t n = s;
            int cmd_valid = s.cmd || c;
            int load = s.cmd ? s.load : (c == 2);
            int age = s.cmd ? s.age : 0;
            int urgent = (age == CMD_WAIT);
            int open = (s.bubble == 0);
            int rx_empty = (s.nrx == 0), tx_empty = (s.ntx == 0);
            int tx_aged = tx_bound >= 0 && s.tx[0] > tx_bound;
            int cmd_ready = open && cmd_valid && (urgent || (rx_empty && tx_empty));
            int tx_pop = open && !tx_empty && !cmd_ready && (rx_empty || tx_aged);
            int rx_pop = open && !rx_empty && !cmd_ready && !tx_pop;
            int idle = s.bubble == 0 && rx_empty && tx_empty && !cmd_valid;
            if (rep && !idle) continue;
            // pops
            if (rx_pop) {
              if (s.rx[0] > max_wait_rx) max_wait_rx = s.rx[0];
              for (int i = 1; i < n.nrx; i++) n.rx[i - 1] = n.rx[i];
              n.nrx--;
            }
            uint8_t step = (uint8_t)(c << 3 | tp << 2 | rp << 1 | rep);
            if (tx_pop) {
              if (s.tx[0] > max_wait_tx) { max_wait_tx = s.tx[0]; witness = current; witness_step = step; }
              if (!rx_empty) aged_pops++;
              for (int i = 1; i < n.ntx; i++) n.tx[i - 1] = n.tx[i];
              n.ntx--;
            }
            for (int i = 0; i < n.nrx; i++) { if (n.rx[i] < AGE_MAX) n.rx[i]++; else overflow = 1; }
            for (int i = 0; i < n.ntx; i++) { if (n.tx[i] < AGE_MAX) n.tx[i]++; else overflow = 1; }
            // pushes become poppable next cycle with age 0
            if (tp) { if (n.ntx == TXQ) { overflow = 1; continue; } n.tx[n.ntx++] = -1; }
            if (rp) { if (n.nrx == RXQ) { overflow = 1; continue; } n.rx[n.nrx++] = -1; }
            for (int i = 0; i < n.ntx; i++) if (n.tx[i] < 0) n.tx[i] = 0;
            for (int i = 0; i < n.nrx; i++) if (n.rx[i] < 0) n.rx[i] = 0;
            if (n.ntx > max_occ_tx) max_occ_tx = n.ntx;
            if (n.nrx > max_occ_rx) max_occ_rx = n.nrx;
            // line and lane gaps
            n.txgap = tp ? 1 : (s.txgap < con.tx_gap ? s.txgap + 1 : s.txgap);
            n.rxgap = rp ? 1 : (s.rxgap < con.rx_gap ? s.rxgap + 1 : s.rxgap);
            n.bucket = s.bucket - (rp ? con.cost : 0) + con.rate;
            if (n.bucket > con.cap) n.bucket = con.cap;
            // command and bubbles
            if (cmd_ready && load) n.bubble = 1;
            else if (rep) n.bubble = 2;
            else if (s.bubble) n.bubble = s.bubble - 1;
            if (cmd_ready) { n.cmd = 0; n.age = 0; n.load = 0; n.since = 1; }
            else if (cmd_valid) { n.cmd = 1; n.load = load; n.age = urgent ? age : age + 1; n.since = s.since; }
            else { n.cmd = 0; n.age = 0; n.load = 0; n.since = s.since < GAP_LOAD ? s.since + 1 : s.since; }
            insert(pack(&n), current, step);
          }
        }
      }
    }
  }
  printf("%s contract, repairs %d, commands %d, transmit bound %d: %zu states\n",
         con.cost == CONTRACT_25G.cost ? "25G" : "10G", repairs_on, cmds_on, tx_bound, tcount);
  printf("merge wait: transmit %d, receive %d cycles\n", max_wait_tx, max_wait_rx);
  printf("queue occupancy after push: transmit %d, receive %d\n", max_occ_tx, max_occ_rx);
  printf("transmit ahead of receive: %s\n", aged_pops ? "reached" : "never");
  printf("overflow %d\n", overflow);
  int failed = overflow;
  if (trace) {
    FILE *out = fopen(trace, "w");
    size_t steps = 0;
    uint8_t *path = malloc(qsize);
    if (!out || !path || witness == UINT32_MAX) { fprintf(stderr, "no trace written\n"); return 1; }
    path[steps++] = witness_step;
    for (uint32_t at = witness; parent[at] != UINT32_MAX; at = parent[at]) path[steps++] = choice[at];
    while (steps) fprintf(out, "%02x\n", path[--steps]);
    fprintf(out, "ff\n");
    fclose(out);
  }
  if (tx_limit >= 0 && max_wait_tx > tx_limit) {
    printf("transmit wait %d is over the limit of %d\n", max_wait_tx, tx_limit);
    failed = 1;
  }
  if (rx_limit >= 0 && max_wait_rx > rx_limit) {
    printf("receive wait %d is over the limit of %d\n", max_wait_rx, rx_limit);
    failed = 1;
  }
  if (depth >= 0 && (max_occ_tx > depth || max_occ_rx > depth)) {
    printf("occupancy %d and %d is over the op queue depth of %d\n", max_occ_tx, max_occ_rx, depth);
    failed = 1;
  }
  return failed;
}
