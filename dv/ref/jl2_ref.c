// ============================================================================
// jl2_ref.c : transaction-level reference model and ownership check
// ============================================================================
//
// Ordering rules checked
//   Every byte keeps its writes, ordered by the known coherence order: a
//   write completed (responded) before another is accepted comes first,
//   writes of one cache come in acceptance order, an AMO comes right after
//   the write whose value it returned, and a read orders what it saw after
//   what its own cache saw or wrote before it. A cycle in that order fails.
//   A read returning write W fails when a write X after W must be visible:
//     - X is an earlier write of the same cache,
//     - for LR and AMO (performed with ownership) X responded before the
//       read was accepted,
//     - for LOAD X responded before the read was accepted, unless a stale
//       window of the reading cache covers X (below).
//   A read never returns a value older than its cache saw before. SC
//   success needs the reservation of the last LR and no write of another
//   cache that started and ended between the LR response and the SC.
//
// Stale windows
//   A window of cache C on line L opens in the cycle an invalidation of L
//   enters the queue of C and closes at the next line-loss notice of L by C.
//   It covers a write X of another cache that responded after the window
//   opened, for a LOAD of C accepted before the window closed. A FENCE of C
//   accepted while the window was open ends it for every LOAD accepted after
//   the FENCE response.

#include <inttypes.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Encodings
// ============================================================================
enum { OP_LOAD, OP_STORE, OP_AMO, OP_LR, OP_SC, OP_PREFETCH_W, OP_FENCE, OP_CLEAN, OP_INVAL };
enum { AMO_ADD, AMO_SWAP, AMO_XOR, AMO_OR, AMO_AND, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU };
enum { RSP_OKAY, RSP_SC_FAIL, RSP_ERROR };
enum { ST_I, ST_S, ST_E, ST_O, ST_M };

#define MAX_CACHES   8
#define MAX_IDS      64
#define MAX_WRITES   256
#define SET_WORDS    (MAX_WRITES / 64)
#define FENCE_HIST   64
#define LINE_HIST    16
#define MAX_REPORTS  40
#define WINDOW_HIST  8
#define NEVER        INT64_MAX
#define LONG_AGO     (INT64_MIN / 4)

static const char *op_name[] = {"LOAD", "STORE", "AMO", "LR", "SC", "PREFETCH_W", "FENCE", "CLEAN",
                                "INVAL", "OP9", "OP10", "OP11", "OP12", "OP13", "OP14", "OP15"};
static const char *st_name[] = {"I", "S", "E", "O", "M", "?5", "?6", "?7"};

// ============================================================================
// Small hash map keyed by a 64-bit address
// ============================================================================
typedef struct {
  uint64_t *keys;
  void    **vals;
  size_t    cap;
  size_t    count;
} map_t;

static uint64_t hash64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

static void map_free(map_t *m, void (*del)(void *)) {
  for (size_t i = 0; i < m->cap; i++)
    if (m->keys[i] && del) del(m->vals[i]);
  free(m->keys);
  free(m->vals);
  memset(m, 0, sizeof(*m));
}

static void **map_slot(map_t *m, uint64_t key, int create) {
  uint64_t k = key + 1;
  if (create && (m->count + 1) * 2 > m->cap) {
    map_t grown;
    memset(&grown, 0, sizeof(grown));
    grown.cap = m->cap ? m->cap * 2 : 1024;
    grown.keys = (uint64_t *)calloc(grown.cap, sizeof(uint64_t));
    grown.vals = (void **)calloc(grown.cap, sizeof(void *));
    for (size_t i = 0; i < m->cap; i++) {
      if (!m->keys[i]) continue;
      size_t j = hash64(m->keys[i]) & (grown.cap - 1);
      while (grown.keys[j]) j = (j + 1) & (grown.cap - 1);
      grown.keys[j] = m->keys[i];
      grown.vals[j] = m->vals[i];
    }
    grown.count = m->count;
    free(m->keys);
    free(m->vals);
    *m = grown;
  }
  if (!m->cap) return NULL;
  size_t j = hash64(k) & (m->cap - 1);
  while (m->keys[j]) {
    if (m->keys[j] == k) return &m->vals[j];
    j = (j + 1) & (m->cap - 1);
  }
  if (!create) return NULL;
  m->keys[j] = k;
  m->vals[j] = NULL;
  m->count++;
  return &m->vals[j];
}

// ============================================================================
// Model state
// ============================================================================
typedef struct {
  uint64_t gid;
  uint32_t val;      // one byte
  int      known;    // value known (AMO: after its response)
  int      cond;     // SC write whose outcome is not known yet
  int      cache;    // -1 for the seed value
  int64_t  seq;      // acceptance order in its cache
  int64_t  t_acc;
  int64_t  t_rsp;    // NEVER while pending
  uint64_t pred;     // AMO: gid of the write it follows
  int      found;    // state of the line in the writer's tags at acceptance
} wrec_t;

typedef struct {
  uint64_t addr;     // byte address
  int      n;
  int      cap;
  wrec_t  *w;
  uint64_t (*after)[SET_WORDS];   // after[i] holds every write known to follow i
  uint64_t obs_gid[MAX_CACHES];
  int64_t  obs_seq[MAX_CACHES];
  int      adds;
} hist_t;

typedef struct {
  int      cache;
  int      id;
  int      op;
  uint64_t addr;
  int64_t  seq;
  int64_t  t_acc;
  int64_t  t_end;
  uint32_t val;
  int      strict;
  uint64_t own_gid;  // AMO target byte: the AMO's own write
  hist_t  *hist;
} rd_t;

typedef struct {
  int      active;
  int      op;
  int      amo;
  int      size;
  int      bad;      // malformed, ERROR expected
  uint64_t addr;
  uint32_t wdata[8];
  uint32_t wstrb;
  int64_t  seq;
  int64_t  t_acc;
  int      beats;
  uint64_t wgid[32]; // writes created at acceptance, by byte of the beat
  int      sc_resv;  // reservation plausible when the SC was accepted
  int64_t  sc_lr_seq;
} req_t;

typedef struct {
  int64_t acc;
  int64_t rsp;
} fence_t;

typedef struct {
  req_t   req[MAX_IDS];
  int64_t seq;
  fence_t fence[FENCE_HIST];
  int     fences;
  int     lr_valid;
  uint64_t lr_line;
  int64_t lr_seq;
  int64_t lr_rsp;
} cache_t;

typedef struct {
  int     cache;
  int     op;
  int64_t acc;
  int64_t rsp;
} lineop_t;

typedef struct {
  lineop_t op[LINE_HIST];
  int      next;
} linehist_t;

static map_t    hists;
static map_t    seeded;
static map_t    lines;
static cache_t  caches[MAX_CACHES];
static rd_t    *deferred;
static int      deferred_n, deferred_cap;
static uint64_t next_gid = 1;
static map_t    windows;
static map_t    line_users;
static int64_t  retire_after = 1024;
static int      accept_state;
static int64_t  now_cycle;
static int      errors, reports;
static int      clean_state = 0;
static int64_t  stat_reads, stat_writes, stat_amos, stat_sc_ok, stat_sc_fail, stat_stale,
    stat_fences, stat_deferred, stat_pruned, stat_mem, stat_loads, stat_windows, stat_partial[8];

static void report(const char *fmt, ...) {
  errors++;
  if (reports++ >= MAX_REPORTS) return;
  va_list ap;
  va_start(ap, fmt);
  fprintf(stdout, "REF ERROR cycle %" PRId64 ": ", now_cycle);
  vfprintf(stdout, fmt, ap);
  fprintf(stdout, "\n");
  fflush(stdout);
  va_end(ap);
}

// ============================================================================
// Byte history
// ============================================================================
static void hist_del(void *p) {
  hist_t *w = (hist_t *)p;
  free(w->w);
  free(w->after);
  free(w);
}

static hist_t *hist_get(uint64_t waddr, int create) {
  void **slot = map_slot(&hists, waddr, create);
  if (!slot) return NULL;
  if (!*slot) {
    hist_t *w = (hist_t *)calloc(1, sizeof(hist_t));
    w->addr = waddr;
    *slot = w;
  }
  return (hist_t *)*slot;
}

static int bit_get(const uint64_t *set, int i) { return (set[i >> 6] >> (i & 63)) & 1; }
static void bit_set(uint64_t *set, int i) { set[i >> 6] |= 1ULL << (i & 63); }
static void bit_clr(uint64_t *set, int i) { set[i >> 6] &= ~(1ULL << (i & 63)); }

static int wval_has(const wrec_t *x, uint32_t v) { return x->val == v; }

static int slot_of(hist_t *w, uint64_t gid) {
  if (!gid) return -1;
  for (int i = 0; i < w->n; i++)
    if (w->w[i].gid == gid) return i;
  return -1;
}

static void slot_remove(hist_t *w, int k) {
  int last = w->n - 1;
  for (int i = 0; i < w->n; i++) bit_clr(w->after[i], k);
  if (k != last) {
    w->w[k] = w->w[last];
    memcpy(w->after[k], w->after[last], sizeof(w->after[0]));
    for (int i = 0; i < last; i++) {
      if (bit_get(w->after[i], last)) {
        bit_clr(w->after[i], last);
        bit_set(w->after[i], k);
      }
    }
  }
  w->n--;
}

// Oldest reader still able to return a value
static int64_t oldest_reader(void) {
  int64_t t = now_cycle;
  for (int c = 0; c < MAX_CACHES; c++)
    for (int i = 0; i < MAX_IDS; i++)
      if (caches[c].req[i].active && caches[c].req[i].t_acc < t) t = caches[c].req[i].t_acc;
  for (int i = 0; i < deferred_n; i++)
    if (deferred[i].t_acc < t) t = deferred[i].t_acc;
  return t;
}

// Drop writes that no reader can return any more. A write is kept until a
// later one has been complete for retire_after cycles before the oldest open
// read, so a stale window longer than that fails as a value no write made.
static void hist_prune(hist_t *w) {
  int64_t limit = oldest_reader() - retire_after;
  uint64_t old[SET_WORDS] = {0};
  int any = 0;
  for (int i = 0; i < w->n; i++) {
    wrec_t *x = &w->w[i];
    if (x->t_rsp != NEVER && !x->cond && x->known && x->t_rsp < limit) {
      bit_set(old, i);
      any = 1;
    }
  }
  if (!any) return;

  // Decide every slot first: removal renumbers the slots
  uint64_t dead[SET_WORDS] = {0};
  for (int i = 0; i < w->n; i++) {
    if (w->w[i].t_rsp == NEVER) continue;
    for (int k = 0; k < SET_WORDS; k++)
      if (w->after[i][k] & old[k]) bit_set(dead, i);
  }
  for (int i = w->n - 1; i >= 0; i--) {
    if (!bit_get(dead, i)) continue;
    for (int c = 0; c < MAX_CACHES; c++)
      if (w->obs_gid[c] == w->w[i].gid) w->obs_gid[c] = 0;
    slot_remove(w, i);
    stat_pruned++;
  }
}

// Add x with every write in preds known to come before it
// Retire old writes before slot numbers are taken for a new one
static void hist_make_room(hist_t *w) {
  if (w->n >= MAX_WRITES - 1 || (++w->adds & 15) == 0) hist_prune(w);
  if (w->n >= MAX_WRITES) {
    report("byte 0x%" PRIx64 " holds %d writes that cannot be retired", w->addr, w->n);
    int oldest = 0;
    for (int i = 1; i < w->n; i++)
      if (w->w[i].t_acc < w->w[oldest].t_acc) oldest = i;
    slot_remove(w, oldest);
  }
}

static int hist_add(hist_t *w, wrec_t *x, const uint64_t *preds) {
  if (w->n == w->cap) {
    w->cap = w->cap ? w->cap * 2 : 8;
    w->w = (wrec_t *)realloc(w->w, w->cap * sizeof(wrec_t));
    w->after = (uint64_t(*)[SET_WORDS])realloc(w->after, w->cap * sizeof(w->after[0]));
  }
  int k = w->n++;
  w->w[k] = *x;
  memset(w->after[k], 0, sizeof(w->after[0]));
  for (int i = 0; i < k; i++) {
    int before = bit_get(preds, i);
    for (int j = 0; j < SET_WORDS && !before; j++) before = (w->after[i][j] & preds[j]) != 0;
    if (before) bit_set(w->after[i], k);
  }
  return k;
}

// Record that write u comes before write v; a cycle is an error
static int hist_order(hist_t *w, int u, int v, const char *why) {
  if (u == v || bit_get(w->after[u], v)) return 0;
  if (bit_get(w->after[v], u)) {
    report("byte 0x%" PRIx64 ": %s puts 0x%02x (cache %d, acc %" PRId64 ") before 0x%02x (cache %d, acc %" PRId64
           ") against the known order",
           w->addr, why, w->w[u].val, w->w[u].cache, w->w[u].t_acc, w->w[v].val, w->w[v].cache,
           w->w[v].t_acc);
    return 1;
  }
  for (int i = 0; i < w->n; i++) {
    if (i != u && !bit_get(w->after[i], u)) continue;
    bit_set(w->after[i], v);
    for (int j = 0; j < SET_WORDS; j++) w->after[i][j] |= w->after[v][j];
  }
  return 0;
}

// New write of a cache; its predecessors are every completed write and
// every earlier write of the same cache
static uint64_t write_new(uint64_t baddr, int cache, int64_t seq, int64_t t_acc, uint32_t val, int known, int cond) {
  hist_t *w = hist_get(baddr, 1);
  hist_make_room(w);
  uint64_t preds[SET_WORDS] = {0};
  for (int i = 0; i < w->n; i++) {
    wrec_t *x = &w->w[i];
    if ((x->t_rsp != NEVER && x->t_rsp < t_acc && !x->cond) || (x->cache == cache && x->seq < seq))
      bit_set(preds, i);
  }
  wrec_t x;
  memset(&x, 0, sizeof(x));
  x.gid = next_gid++;
  x.val = val;
  x.known = known;
  x.cond = cond;
  x.found = accept_state;
  x.cache = cache;
  x.seq = seq;
  x.t_acc = t_acc;
  x.t_rsp = NEVER;
  int k = hist_add(w, &x, preds);

  // A read of this cache accepted earlier orders its value before this write
  if (cache >= 0 && w->obs_gid[cache] && w->obs_seq[cache] < seq) {
    int o = slot_of(w, w->obs_gid[cache]);
    if (o >= 0) hist_order(w, o, k, "own read before write");
  }
  stat_writes++;
  return x.gid;
}

// ============================================================================
// Read check
// ============================================================================
static const fence_t *fence_before(int cache, int64_t t) {
  cache_t *c = &caches[cache];
  for (int i = 0; i < c->fences && i < FENCE_HIST; i++) {
    const fence_t *f = &c->fence[(c->fences - 1 - i) % FENCE_HIST];
    if (f->rsp < t) return f;
  }
  return NULL;
}

// ============================================================================
// Stale windows
// ============================================================================
typedef struct {
  int64_t open[WINDOW_HIST];
  int64_t close[WINDOW_HIST];
  int     next;
} window_t;

static uint64_t window_key(int cache, uint64_t line) { return line * MAX_CACHES + (uint64_t)(cache & (MAX_CACHES - 1)); }

static window_t *window_get(int cache, uint64_t line, int create) {
  void **slot = map_slot(&windows, window_key(cache, line), create);
  if (!slot) return NULL;
  if (!*slot) *slot = calloc(1, sizeof(window_t));
  return (window_t *)*slot;
}

static void window_open(int cache, uint64_t line, int64_t cycle) {
  window_t *h = window_get(cache, line, 1);
  int last = (h->next + WINDOW_HIST - 1) % WINDOW_HIST;
  if (h->next && h->close[last] == NEVER) return;
  h->open[h->next % WINDOW_HIST] = cycle;
  h->close[h->next % WINDOW_HIST] = NEVER;
  h->next++;
  stat_windows++;
}

// A notice in the cycle the window opens belongs to an earlier loss
static void window_notice(int cache, uint64_t line, int64_t cycle) {
  window_t *h = window_get(cache, line, 0);
  if (!h || !h->next) return;
  int last = (h->next - 1) % WINDOW_HIST;
  if (h->close[last] == NEVER && h->open[last] < cycle) h->close[last] = cycle;
}

// A reset of the cache drops its queue with the lines
static void window_reset(int cache, int64_t cycle) {
  for (size_t i = 0; i < windows.cap; i++) {
    if (!windows.keys[i] || (int)((windows.keys[i] - 1) % MAX_CACHES) != (cache & (MAX_CACHES - 1))) continue;
    window_t *h = (window_t *)windows.vals[i];
    int last = (h->next + WINDOW_HIST - 1) % WINDOW_HIST;
    if (h->next && h->close[last] == NEVER) h->close[last] = cycle;
  }
}

// Whether a window of the reading cache lets LOAD r miss write x
static int window_covers(const rd_t *r, const wrec_t *x) {
  window_t *h = window_get(r->cache, r->hist->addr >> 6, 0);
  if (!h) return 0;
  const fence_t *f = fence_before(r->cache, r->t_acc);
  int n = h->next < WINDOW_HIST ? h->next : WINDOW_HIST;
  for (int i = 0; i < n; i++) {
    int64_t open = h->open[i], close = h->close[i];
    if (open > x->t_rsp || open >= r->t_end || close <= r->t_acc) continue;
    if (f && f->acc >= open && f->acc < close) continue;
    return 1;
  }
  return 0;
}

// Why read r must see write x, or NULL
static const char *must_see(const rd_t *r, const wrec_t *x) {
  if (x->gid == r->own_gid) return NULL;
  if (x->cache == r->cache) return x->seq < r->seq ? "an earlier write of the same cache" : NULL;
  if (x->cache < 0 || x->t_rsp == NEVER || x->cond) return NULL;
  if (x->t_rsp >= r->t_acc) return NULL;
  if (r->strict) return "a write completed before the owning access";
  if (!window_covers(r, x)) return "a write completed before the LOAD, with no stale window open";
  return NULL;
}

// Write i of word w is followed by a write of another cache that responded
// before read r was accepted
static int stale_after(const hist_t *w, int i, const rd_t *r) {
  for (int j = 0; j < w->n; j++)
    if (bit_get(w->after[i], j) && w->w[j].cache != r->cache && w->w[j].t_rsp != NEVER &&
        w->w[j].t_rsp < r->t_acc && !w->w[j].cond)
      return 1;
  return 0;
}

// 1 pass, 0 fail, -1 not decidable yet
static int read_check(rd_t *r, int final) {
  hist_t *w = r->hist;
  int cand[MAX_WRITES], nc = 0, open = 0;
  int good = -1, goods = 0, fresh = 0;
  const char *why = NULL;
  int bad_x = -1, bad_w = -1;

  for (int i = 0; i < w->n; i++) {
    wrec_t *x = &w->w[i];
    if (x->gid != r->own_gid && (!x->known || (x->cond && x->t_rsp == NEVER))) open = 1;
    if (!x->known || !wval_has(x, r->val) || x->gid == r->own_gid) continue;
    if (x->cache == r->cache && x->seq > r->seq) continue;
    if (x->t_acc >= r->t_end) continue;
    cand[nc++] = i;
  }

  for (int ci = 0; ci < nc; ci++) {
    int i = cand[ci];
    wrec_t *x = &w->w[i];
    const char *reason = NULL;
    int by = -1;
    if (x->cond) reason = "an SC whose outcome is not known";
    for (int j = 0; j < w->n && !reason; j++) {
      if (!bit_get(w->after[i], j)) continue;
      reason = must_see(r, &w->w[j]);
      by = j;
    }
    if (!reason && r->cache >= 0 && w->obs_gid[r->cache]) {
      int o = slot_of(w, w->obs_gid[r->cache]);
      if (o >= 0 && w->obs_seq[r->cache] < r->seq && bit_get(w->after[i], o)) {
        reason = "older than a value this cache read before";
        by = o;
      }
      if (o >= 0 && w->obs_seq[r->cache] > r->seq && bit_get(w->after[o], i)) {
        reason = "newer than a value a later read of this cache returned";
        by = o;
      }
    }
    if (!reason && r->own_gid) {
      for (int j = 0; j < w->n; j++)
        if (w->w[j].pred == x->gid && w->w[j].gid != r->own_gid) {
          reason = "already followed by another AMO";
          by = j;
        }
    }
    if (!reason) {
      good = i;
      goods++;
      if (!stale_after(w, i, r)) fresh++;
    } else if (!why) {
      why = reason;
      bad_x = by;
      bad_w = i;
    }
  }

  if (!goods) {
    if (open && !final) return -1;

    // One report per read beat, the first wrong byte
    static int64_t bad_acc = -1, bad_end = -1;
    static int bad_cache = -1, bad_id = -1;
    if (r->cache == bad_cache && r->id == bad_id && r->t_acc == bad_acc && r->t_end == bad_end) {
      errors++;
      return 0;
    }
    bad_cache = r->cache;
    bad_id = r->id;
    bad_acc = r->t_acc;
    bad_end = r->t_end;
    if (!nc) {
      report("cache %d id %d %s addr 0x%" PRIx64 ": byte 0x%" PRIx64 " returned 0x%02x, which no write produced"
             " (acc %" PRId64 ", data %" PRId64 ")",
             r->cache, r->id, op_name[r->op], r->addr, w->addr, r->val, r->t_acc, r->t_end);
    } else if (bad_x >= 0) {
      wrec_t *x = &w->w[bad_w], *y = &w->w[bad_x];
      report("cache %d id %d %s addr 0x%" PRIx64 ": byte 0x%" PRIx64 " returned 0x%02x (cache %d, acc %" PRId64
             ", rsp %" PRId64 ") but expected at least 0x%02x (cache %d, acc %" PRId64 ", rsp %" PRId64
             ", line in %s at acceptance), %s; read acc %" PRId64 ", data %" PRId64,
             r->cache, r->id, op_name[r->op], r->addr, w->addr, x->val, x->cache, x->t_acc, x->t_rsp, y->val,
             y->cache, y->t_acc, y->t_rsp, st_name[y->found & 7], why, r->t_acc, r->t_end);
    } else {
      report("cache %d id %d %s addr 0x%" PRIx64 ": byte 0x%" PRIx64 " returned 0x%02x, %s", r->cache, r->id,
             op_name[r->op], r->addr, w->addr, r->val, why);
    }
    return 0;
  }
  stat_reads++;

  // Visible reordering, allowed only by a queued invalidation. Two writes of
  // one value leave the read stale only when neither of them is current.
  if (!r->strict && !fresh) {
    static int64_t last_acc = -1, last_end = -1;
    static int last_cache = -1, last_id = -1;
    if (r->cache != last_cache || r->id != last_id || r->t_acc != last_acc || r->t_end != last_end) stat_stale++;
    last_cache = r->cache;
    last_id = r->id;
    last_acc = r->t_acc;
    last_end = r->t_end;
  }
  // Orders are inferred only from a value that exactly one write produced
  int same = 0;
  for (int j = 0; j < w->n; j++) same += w->w[j].known && wval_has(&w->w[j], r->val) && w->w[j].gid != r->own_gid;
  if (goods > 1 || same > 1 || open) return 1;

  // Orders implied by the matching write
  uint64_t gid = w->w[good].gid;
  if (r->own_gid) {
    int a = slot_of(w, r->own_gid);
    if (a >= 0) {
      w->w[a].pred = gid;
      hist_order(w, good, a, "AMO old value");
    }
  }
  for (int j = 0; j < w->n; j++) {
    wrec_t *x = &w->w[j];
    if (x->cache != r->cache || x->gid == r->own_gid || x->gid == gid || x->cond) continue;
    int g = slot_of(w, gid);
    if (x->seq < r->seq) hist_order(w, j, g, "read after own write");
    else hist_order(w, g, j, "read before own write");
  }
  if (r->cache >= 0) {
    int o = slot_of(w, w->obs_gid[r->cache]);
    int g = slot_of(w, gid);
    if (o < 0 || w->obs_seq[r->cache] < r->seq) {
      if (o >= 0) hist_order(w, o, g, "later read of one cache");
      w->obs_gid[r->cache] = gid;
      w->obs_seq[r->cache] = r->seq;
    } else {
      hist_order(w, g, o, "earlier read of one cache");
    }
  }
  return 1;
}

static void defer_push(const rd_t *r) {
  if (deferred_n == deferred_cap) {
    deferred_cap = deferred_cap ? deferred_cap * 2 : 64;
    deferred = (rd_t *)realloc(deferred, deferred_cap * sizeof(rd_t));
  }
  deferred[deferred_n++] = *r;
  stat_deferred++;
}

static void defer_retry(hist_t *w, int final) {
  for (int i = 0; i < deferred_n;) {
    if (w && deferred[i].hist != w) {
      i++;
      continue;
    }
    int res = read_check(&deferred[i], final);
    if (res < 0) {
      i++;
      continue;
    }
    deferred[i] = deferred[--deferred_n];
  }
}

static void read_byte(int cache, int id, int op, uint64_t addr, uint64_t baddr, int64_t seq, int64_t acc,
                      int64_t end, uint32_t val, int strict, uint64_t own_gid) {
  hist_t *w = hist_get(baddr, 0);
  if (!w || !w->n) {
    report("cache %d id %d %s addr 0x%" PRIx64 ": byte 0x%" PRIx64 " read before the model was seeded", cache, id,
           op_name[op], addr, baddr);
    return;
  }
  rd_t r = {cache, id, op, addr, seq, acc, end, val, strict, own_gid, w};
  if (read_check(&r, 0) < 0) defer_push(&r);
}

// ============================================================================
// Line history for LR/SC
// ============================================================================
static void line_del(void *p) { free(p); }

static void line_note(uint64_t line, int cache, int op, int64_t acc, int64_t rsp) {
  void **slot = map_slot(&lines, line, 1);
  if (!*slot) *slot = calloc(1, sizeof(linehist_t));
  linehist_t *h = (linehist_t *)*slot;
  lineop_t *o = &h->op[h->next++ % LINE_HIST];
  o->cache = cache;
  o->op = op;
  o->acc = acc;
  o->rsp = rsp;
}

static const lineop_t *line_between(uint64_t line, int cache, int64_t from, int64_t to) {
  void **slot = map_slot(&lines, line, 0);
  if (!slot || !*slot) return NULL;
  linehist_t *h = (linehist_t *)*slot;
  for (int i = 0; i < LINE_HIST; i++) {
    const lineop_t *o = &h->op[i];
    if (o->rsp && o->cache != cache && o->acc > from && o->rsp < to) return o;
  }
  return NULL;
}

// ============================================================================
// AMO arithmetic
// ============================================================================
static uint64_t amo_calc(int fn, int dbl, uint64_t old, uint64_t opd) {
  uint64_t mask = dbl ? ~0ULL : 0xffffffffULL;
  int64_t so = dbl ? (int64_t)old : (int64_t)(int32_t)old;
  int64_t sp = dbl ? (int64_t)opd : (int64_t)(int32_t)opd;
  uint64_t uo = old & mask, up = opd & mask, r;
  switch (fn) {
    case AMO_ADD: r = uo + up; break;
    case AMO_SWAP: r = up; break;
    case AMO_XOR: r = uo ^ up; break;
    case AMO_OR: r = uo | up; break;
    case AMO_AND: r = uo & up; break;
    case AMO_MIN: r = so < sp ? uo : up; break;
    case AMO_MAX: r = so > sp ? uo : up; break;
    case AMO_MINU: r = uo < up ? uo : up; break;
    default: r = uo > up ? uo : up; break;
  }
  return r & mask;
}

// ============================================================================
// Request decode
// ============================================================================
static int malformed(int op, uint64_t addr, int size, uint32_t wstrb, int amo) {
  switch (op) {
    case OP_LOAD: return !((size == 5 || size == 6) && (addr & 31) == 0);
    case OP_STORE: return (addr & 31) != 0 || wstrb == 0;
    case OP_AMO:
      if (amo > AMO_MAXU) return 1;
      // fall through
    case OP_LR:
    case OP_SC: return !((size == 2 || size == 3) && (addr & ((1u << size) - 1)) == 0);
    case OP_PREFETCH_W:
    case OP_FENCE:
    case OP_CLEAN:
    case OP_INVAL: return 0;
    default: return 1;
  }
}

static uint32_t bv_word(const svBitVecVal *v, int i) { return (uint32_t)v[i]; }
static uint32_t bv_byte(const svBitVecVal *v, int i) { return (uint32_t)(v[i >> 2] >> (8 * (i & 3))) & 0xffu; }

// Lines that more than one cache has accessed since reset
static int line_shared(uint64_t line, int cache) {
  void **slot = map_slot(&line_users, line, 1);
  uintptr_t users = (uintptr_t)*slot | (uintptr_t)1 << (cache & (MAX_CACHES - 1));
  *slot = (void *)users;
  return (users & (users - 1)) != 0;
}

int jl2_coh_line_state(int node, long long line_in);

// ============================================================================
// DPI: control
// ============================================================================
void jl2_ref_reset(void) {
  if (clean_state) return;
  map_free(&hists, hist_del);
  map_free(&seeded, NULL);
  map_free(&lines, line_del);
  map_free(&windows, free);
  map_free(&line_users, NULL);
  memset(caches, 0, sizeof(caches));
  deferred_n = 0;
  clean_state = 1;
}

int jl2_ref_need_seed(long long line) {
  void **slot = map_slot(&seeded, (uint64_t)line, 0);
  return slot == NULL;
}

void jl2_ref_seed_line(long long line, const svBitVecVal *data) {
  clean_state = 0;
  *map_slot(&seeded, (uint64_t)line, 1) = (void *)1;
  for (int i = 0; i < 64; i++) {
    hist_t *w = hist_get(((uint64_t)line << 6) + i, 1);
    if (w->n) continue;
    uint64_t none[SET_WORDS] = {0};
    wrec_t x;
    memset(&x, 0, sizeof(x));
    x.gid = next_gid++;
    x.val = bv_byte(data, i);
    x.known = 1;
    x.cache = -1;
    x.t_acc = LONG_AGO;
    x.t_rsp = LONG_AGO;
    hist_add(w, &x, none);
  }
}

// ============================================================================
// DPI: core requests and responses
// ============================================================================
void jl2_ref_accept(int cache, int id, int op, long long addr_in, int size, const svBitVecVal *wdata,
                    const svBitVecVal *wstrb, int amo, long long cycle) {
  uint64_t addr = (uint64_t)addr_in;
  cache_t *c = &caches[cache & (MAX_CACHES - 1)];
  req_t *q = &c->req[id & (MAX_IDS - 1)];
  now_cycle = cycle;
  clean_state = 0;
  if (q->active)
    report("cache %d id %d accepted again before its response", cache, id);
  memset(q, 0, sizeof(*q));
  q->active = 1;
  q->op = op;
  q->amo = amo;
  q->size = size;
  q->addr = addr;
  q->seq = ++c->seq;
  q->t_acc = cycle;
  q->wstrb = (uint32_t)wstrb[0];
  for (int i = 0; i < 8; i++) q->wdata[i] = bv_word(wdata, i);
  q->bad = malformed(op, addr, size, q->wstrb, amo);
  if (q->bad) return;

  uint64_t beat_b = addr & ~31ULL;
  uint64_t line = addr >> 6;
  int lane = addr & 31;
  int bytes = size == 3 ? 8 : 4;
  int shared = line_shared(line, cache);
  int found = jl2_coh_line_state(cache, (long long)line);
  accept_state = found >= 0 && (found & 8) ? found & 7 : ST_I;
  switch (op) {
    case OP_STORE:
      for (int i = 0; i < 32; i++)
        if (q->wstrb >> i & 1)
          q->wgid[i] = write_new(beat_b + i, cache, q->seq, cycle, bv_byte(wdata, i), 1, 0);

      // Partial stores to shared lines, by the state the store finds
      if (q->wstrb != 0xffffffffu && shared) stat_partial[accept_state]++;
      break;
    case OP_AMO:
      for (int i = 0; i < bytes; i++)
        q->wgid[lane + i] = write_new(beat_b + lane + i, cache, q->seq, cycle, 0, 0, 0);
      stat_amos++;
      break;
    case OP_SC:
      q->sc_resv = c->lr_valid && c->lr_line == line;
      q->sc_lr_seq = c->lr_seq;
      c->lr_valid = 0;
      for (int i = 0; i < bytes; i++)
        q->wgid[lane + i] = write_new(beat_b + lane + i, cache, q->seq, cycle, bv_byte(wdata, lane + i), 1, 1);
      break;
    case OP_LR:
      c->lr_valid = 1;
      c->lr_line = line;
      c->lr_seq = q->seq;
      c->lr_rsp = NEVER;
      break;
    case OP_INVAL:
      if (c->lr_valid && c->lr_line == line) c->lr_valid = 0;
      break;
    default: break;
  }
}

// Settle a write created at acceptance
static void write_done(uint64_t baddr, uint64_t gid, int64_t cycle, int keep, int known, uint32_t val) {
  hist_t *w = hist_get(baddr, 0);
  if (!w) return;
  int k = slot_of(w, gid);
  if (k < 0) return;
  if (!keep) {
    slot_remove(w, k);
  } else {
    w->w[k].t_rsp = cycle;
    w->w[k].cond = 0;
    if (known) {
      w->w[k].known = 1;
      w->w[k].val = val;
    }
  }
  defer_retry(w, 0);
}

int jl2_ref_respond(int cache, int id, int status, int beat, int last, const svBitVecVal *data, long long cycle) {
  cache_t *c = &caches[cache & (MAX_CACHES - 1)];
  req_t *q = &c->req[id & (MAX_IDS - 1)];
  int before = errors;
  now_cycle = cycle;
  if (!q->active) {
    report("cache %d id %d: response with no request outstanding", cache, id);
    return errors - before;
  }
  int op = q->op;
  uint64_t addr = q->addr, line = addr >> 6;
  int addr_beat = (addr >> 5) & 1;
  int lane = (addr & 31) >> 2;
  int beats = (op == OP_LOAD && q->size == 6) ? 2 : 1;
  int expect_last = q->beats + 1 == beats;

  // Status and framing
  if (q->bad) {
    if (status != RSP_ERROR)
      report("cache %d id %d %s addr 0x%" PRIx64 " size %d: malformed request answered status %d, expected ERROR",
             cache, id, op_name[op], addr, q->size, status);
    q->active = 0;
    return errors - before;
  }
  if (status == RSP_ERROR || (status == RSP_SC_FAIL && op != OP_SC) || status > RSP_ERROR) {
    report("cache %d id %d %s addr 0x%" PRIx64 ": status %d on a well-formed request", cache, id, op_name[op],
           addr, status);
    expect_last = last;
  }
  if (last != expect_last)
    report("cache %d id %d %s: beat %d has last=%d, expected %d", cache, id, op_name[op], q->beats, last,
           expect_last);
  int has_data = op == OP_LOAD || op == OP_LR || op == OP_AMO;
  if (has_data && beat != (q->beats ? !addr_beat : addr_beat))
    report("cache %d id %d %s addr 0x%" PRIx64 ": response beat index %d, expected %d", cache, id, op_name[op],
           addr, beat, q->beats ? !addr_beat : addr_beat);
  q->beats++;

  // Reads carried by the beat
  if (has_data && status == RSP_OKAY) {
    uint64_t beat_b = (line << 6) + 32 * (uint64_t)beat;
    int strict = op != OP_LOAD;
    for (int i = 0; i < 32; i++) {
      uint64_t own = (op == OP_AMO) ? q->wgid[i] : 0;
      read_byte(cache, id, op, addr, beat_b + i, q->seq, q->t_acc, cycle, bv_byte(data, i), strict, own);
    }
    if (op == OP_LOAD && last) stat_loads++;
  }

  // Writes settled by the response
  uint64_t beat_b = addr & ~31ULL;
  int lane_b = addr & 31;
  switch (op) {
    case OP_STORE:
      for (int i = 0; i < 32; i++)
        if (q->wgid[i]) write_done(beat_b + i, q->wgid[i], cycle, status == RSP_OKAY, 0, 0);
      line_note(line, cache, op, q->t_acc, cycle);
      break;
    case OP_AMO: {
      int dbl = q->size == 3;
      uint64_t old = bv_word(data, lane), opd = q->wdata[lane];
      if (dbl) {
        old |= (uint64_t)bv_word(data, lane + 1) << 32;
        opd |= (uint64_t)q->wdata[lane + 1] << 32;
      }
      uint64_t nv = amo_calc(q->amo, dbl, old, opd);
      for (int i = 0; i < (dbl ? 8 : 4); i++)
        write_done(beat_b + lane_b + i, q->wgid[lane_b + i], cycle, status == RSP_OKAY, 1,
                   (uint32_t)(nv >> (8 * i)) & 0xffu);
      line_note(line, cache, op, q->t_acc, cycle);
      break;
    }
    case OP_SC: {
      int ok = status == RSP_OKAY;
      if (ok) {
        stat_sc_ok++;
        const lineop_t *o;
        if (!q->sc_resv) {
          report("cache %d id %d SC addr 0x%" PRIx64 " succeeded without a reservation from an LR to the line",
                 cache, id, addr);
        } else if (c->lr_seq == q->sc_lr_seq && c->lr_rsp != NEVER &&
                   (o = line_between(line, cache, c->lr_rsp, q->t_acc)) != NULL) {
          report("cache %d id %d SC addr 0x%" PRIx64 " succeeded although cache %d %s (acc %" PRId64 ", rsp %" PRId64
                 ") fell between the LR response (%" PRId64 ") and the SC",
                 cache, id, addr, o->cache, op_name[o->op], o->acc, o->rsp, c->lr_rsp);
        }
        line_note(line, cache, op, q->t_acc, cycle);
      } else {
        stat_sc_fail++;
      }
      for (int i = 0; i < (q->size == 3 ? 8 : 4); i++)
        write_done(beat_b + lane_b + i, q->wgid[lane_b + i], cycle, ok, 0, 0);
      break;
    }
    case OP_LR:
      if (c->lr_seq == q->seq) c->lr_rsp = cycle;
      break;
    case OP_FENCE: {
      fence_t *f = &c->fence[c->fences++ % FENCE_HIST];
      f->acc = q->t_acc;
      f->rsp = cycle;
      stat_fences++;
      break;
    }
    case OP_CLEAN:
    case OP_INVAL: line_note(line, cache, op, q->t_acc, cycle); break;
    default: break;
  }
  if (last) q->active = 0;
  return errors - before;
}

// Memory after every cache wrote its lines back: each byte holds a write with
// no known successor, not older than any value read
static void mem_bytes(long long line, const svBitVecVal *data) {
  for (int i = 0; i < 64; i++) {
    uint64_t baddr = ((uint64_t)line << 6) + i;
    hist_t *w = hist_get(baddr, 0);
    if (!w || !w->n) continue;
    uint32_t val = bv_byte(data, i);
    int ok = 0;
    for (int k = 0; k < w->n && !ok; k++) {
      wrec_t *x = &w->w[k];
      if (!x->known || x->cond || !wval_has(x, val)) continue;
      int last = 1;
      for (int j = 0; j < w->n; j++)
        if (bit_get(w->after[k], j) && w->w[j].t_rsp != NEVER) last = 0;
      ok = last;
    }
    if (!ok) {
      uint32_t expect = 0;
      for (int k = 0; k < w->n; k++) {
        int last = 1;
        for (int j = 0; j < w->n; j++)
          if (bit_get(w->after[k], j)) last = 0;
        if (last) expect = w->w[k].val;
      }
      report("memory byte 0x%" PRIx64 " holds 0x%02x, expected the last write 0x%02x", baddr, val, expect);
    }
    stat_mem++;
  }
}

int jl2_ref_check_mem(long long line, const svBitVecVal *data, long long cycle) {
  int before = errors;
  now_cycle = cycle;
  defer_retry(NULL, 1);
  mem_bytes(line, data);
  return errors - before;
}

// The same check in the middle of a run, for a line with no request open in
// any cache. Only the reads of this line are settled.
int jl2_ref_check_mem_line(long long line, const svBitVecVal *data, long long cycle) {
  int before = errors;
  now_cycle = cycle;
  for (int i = 0; i < 64; i++) {
    hist_t *w = hist_get(((uint64_t)line << 6) + i, 0);
    if (w) defer_retry(w, 1);
  }
  mem_bytes(line, data);
  return errors - before;
}

// Settle reads still waiting; returns the error total
int jl2_ref_finish(long long cycle) {
  now_cycle = cycle;
  defer_retry(NULL, 1);
  return errors;
}

// Line-loss notice of a cache, which closes its stale window on the line
void jl2_ref_notice(int cache, long long line, long long cycle) { window_notice(cache, (uint64_t)line, cycle); }

int jl2_ref_errors(void) { return errors; }

long long jl2_ref_stat(int which) {
  switch (which) {
    case 0: return stat_reads;
    case 1: return stat_writes;
    case 2: return stat_amos;
    case 3: return stat_sc_ok;
    case 4: return stat_sc_fail;
    case 5: return stat_stale;
    case 6: return stat_fences;
    case 7: return stat_deferred;
    case 8: return stat_pruned;
    case 9: return stat_mem;
    case 10: return stat_loads;
    case 11: return stat_windows;
    default: return which >= 16 && which < 16 + ST_M + 1 ? stat_partial[which - 16] : 0;
  }
}

// ============================================================================
// Ownership check over every cache's tags, victims and queued invalidations
// ============================================================================
#define COH_MAX      8
#define COH_VICTIMS  8
#define COH_IQ       8

typedef struct {
  char     path[256];
  int      node;
  int      kinds;       // 1 tags, 2 victims, 4 queue registered
  int      set_w;
  int      ways;
  int      line_w;
  uint64_t *tag_line;   // sets * ways
  uint8_t  *tag_state;
  int      pend_n;
  int      pend_cap;
  int      *pend_set;
  uint64_t *pend_line;  // ways per pending write
  uint8_t  *pend_state;
  uint32_t vb_valid;
  uint64_t vb_line[COH_VICTIMS];
  uint8_t  vb_state[COH_VICTIMS];
  uint32_t iq_valid;
  uint64_t iq_line[COH_IQ];
  int      iq_count;
  int      iq_peak;     // kept across resets, cleared by the tests
  int      iq_fills;    // times the mirror reached the queue depth
} coh_t;

static coh_t    coh[COH_MAX];
static int      coh_n;
static int64_t  coh_cycle = -1;
static map_t    coh_dirty;
static int      coh_errors;
static int64_t  coh_checks;

static uint64_t bv_bits(const svBitVecVal *v, int lo, int n) {
  uint64_t r = 0;
  for (int i = 0; i < n; i++) r |= (uint64_t)((v[(lo + i) >> 5] >> ((lo + i) & 31)) & 1) << i;
  return r;
}

static void coh_mark(uint64_t line) { *map_slot(&coh_dirty, line, 1) = (void *)1; }

static int coh_state(coh_t *h, uint64_t line, int *where) {
  uint64_t set = line & ((1ULL << h->set_w) - 1);
  int st = ST_I, hits = 0;
  *where = 0;
  for (int w = 0; w < h->ways; w++) {
    size_t k = set * h->ways + w;
    if (h->tag_state[k] != ST_I && h->tag_line[k] == line) {
      st = h->tag_state[k];
      hits++;
      *where |= 1;
    }
  }
  if (hits > 1) *where |= 8;
  for (int v = 0; v < COH_VICTIMS; v++)
    if ((h->vb_valid >> v & 1) && h->vb_line[v] == line && h->vb_state[v] != ST_I) {
      if (*where & 1) *where |= 16;
      if (st == ST_I) st = h->vb_state[v];
      *where |= 2;
    }
  for (int q = 0; q < COH_IQ; q++)
    if ((h->iq_valid >> q & 1) && h->iq_line[q] == line) *where |= 4;
  return (*where & 4) ? ST_I : st;
}

static void coh_report(const char *fmt, ...) {
  coh_errors++;
  if (coh_errors > MAX_REPORTS) return;
  va_list ap;
  va_start(ap, fmt);
  fprintf(stdout, "COH ERROR cycle %" PRId64 ": ", coh_cycle);
  vfprintf(stdout, fmt, ap);
  fprintf(stdout, "\n");
  fflush(stdout);
  va_end(ap);
}

static void coh_check_line(uint64_t line) {
  coh_checks++;
  int st[COH_MAX], where[COH_MAX], owners = 0, exclusive = 0, shared = 0;
  for (int c = 0; c < coh_n; c++) {
    st[c] = coh_state(&coh[c], line, &where[c]);
    if (st[c] == ST_E || st[c] == ST_M || st[c] == ST_O) owners++;
    if (st[c] == ST_E || st[c] == ST_M) exclusive++;
    if (st[c] == ST_S) shared++;
    if (where[c] & 8) coh_report("%s holds line 0x%" PRIx64 " in two ways", coh[c].path, line);
    if (where[c] & 16) coh_report("%s holds line 0x%" PRIx64 " in its tags and its victim buffer", coh[c].path, line);
  }
  if (owners > 1 || (exclusive && shared)) {
    char buf[512];
    int len = 0;
    for (int c = 0; c < coh_n && len < 400; c++)
      len += snprintf(buf + len, sizeof(buf) - len, " %s=%s%s%s%s", coh[c].path, st_name[st[c] & 7],
                      (where[c] & 1) ? "(tags)" : "", (where[c] & 2) ? "(victim)" : "", (where[c] & 4) ? "(queued)" : "");
    coh_report("line 0x%" PRIx64 " (address 0x%" PRIx64 ") states:%s", line, line << 6, buf);
  }
}

// Check the finished cycle, then let its tag writes take effect
static void coh_advance(int64_t cycle) {
  if (cycle <= coh_cycle) return;
  for (size_t i = 0; i < coh_dirty.cap; i++)
    if (coh_dirty.keys[i]) coh_check_line(coh_dirty.keys[i] - 1);
  map_free(&coh_dirty, NULL);
  for (int c = 0; c < coh_n; c++) {
    coh_t *h = &coh[c];
    for (int p = 0; p < h->pend_n; p++) {
      size_t base = (size_t)h->pend_set[p] * h->ways;
      for (int w = 0; w < h->ways; w++) {
        if (h->tag_state[base + w] != ST_I) coh_mark(h->tag_line[base + w]);
        h->tag_line[base + w] = h->pend_line[p * h->ways + w];
        h->tag_state[base + w] = h->pend_state[p * h->ways + w];
        if (h->tag_state[base + w] != ST_I) coh_mark(h->tag_line[base + w]);
      }
    }
    h->pend_n = 0;
  }
  coh_cycle = cycle;
}

// One entry per cache, found by node number; every bound unit registers
int jl2_coh_register(const char *path, int node, int set_w, int ways, int line_w) {
  int k = 0;
  while (k < coh_n && coh[k].node != node) k++;
  if (k == coh_n) {
    if (coh_n >= COH_MAX) return -1;
    coh_n++;
    coh[k].node = node;
    snprintf(coh[k].path, sizeof(coh[k].path), "%s", path);
    for (int strip = 0; strip < 2; strip++) {
      char *dot = strrchr(coh[k].path, '.');
      if (dot) *dot = 0;
    }
  }
  coh_t *h = &coh[k];
  h->line_w = line_w;
  if (set_w > 0) {
    h->set_w = set_w;
    h->ways = ways;
    size_t n = ((size_t)1 << set_w) * ways;
    h->tag_line = (uint64_t *)calloc(n, sizeof(uint64_t));
    h->tag_state = (uint8_t *)calloc(n, 1);
    h->kinds |= 1;
  } else {
    h->kinds |= ways;
  }
  return k;
}

void jl2_coh_reset(int handle, long long cycle) {
  if (handle < 0) return;
  coh_advance(cycle);
  coh_t *h = &coh[handle];
  if (h->kinds & 4) window_reset(h->node, cycle - 1);
  size_t n = ((size_t)1 << h->set_w) * h->ways;
  if (h->tag_state) memset(h->tag_state, 0, n);
  h->pend_n = 0;
  h->vb_valid = 0;
  h->iq_valid = 0;
  h->iq_count = 0;
}

void jl2_coh_tag_write(int handle, long long cycle, int set, const svBitVecVal *row) {
  if (handle < 0) return;
  coh_advance(cycle);
  coh_t *h = &coh[handle];
  int tag_w = h->line_w - h->set_w, entry_w = tag_w + 3;
  if (h->pend_n == h->pend_cap) {
    h->pend_cap = h->pend_cap ? h->pend_cap * 2 : 4;
    h->pend_set = (int *)realloc(h->pend_set, h->pend_cap * sizeof(int));
    h->pend_line = (uint64_t *)realloc(h->pend_line, (size_t)h->pend_cap * h->ways * sizeof(uint64_t));
    h->pend_state = (uint8_t *)realloc(h->pend_state, (size_t)h->pend_cap * h->ways);
  }
  int p = h->pend_n++;
  h->pend_set[p] = set;
  for (int w = 0; w < h->ways; w++) {
    uint64_t tag = bv_bits(row, w * entry_w + 3, tag_w);
    int st = (int)bv_bits(row, w * entry_w, 3);
    if (st > ST_M) coh_report("%s set %d way %d written with state code %d", h->path, set, w, st);
    h->pend_line[p * h->ways + w] = (tag << h->set_w) | (uint64_t)set;
    h->pend_state[p * h->ways + w] = (uint8_t)st;
  }
}

void jl2_coh_victims(int handle, long long cycle, const svBitVecVal *valid, const svBitVecVal *line_flat,
                     const svBitVecVal *state_flat, int victims) {
  if (handle < 0) return;
  coh_advance(cycle);
  coh_t *h = &coh[handle];
  for (int v = 0; v < COH_VICTIMS; v++)
    if (h->vb_valid >> v & 1) coh_mark(h->vb_line[v]);
  h->vb_valid = 0;
  for (int v = 0; v < victims && v < COH_VICTIMS; v++) {
    h->vb_line[v] = bv_bits(line_flat, v * h->line_w, h->line_w);
    h->vb_state[v] = (uint8_t)bv_bits(state_flat, v * 3, 3);
    if (bv_bits(valid, v, 1)) {
      h->vb_valid |= 1u << v;
      coh_mark(h->vb_line[v]);
    }
  }
}

void jl2_coh_queue(int handle, long long cycle, const svBitVecVal *valid, const svBitVecVal *line_flat,
                   int depth) {
  if (handle < 0) return;
  coh_advance(cycle);
  coh_t *h = &coh[handle];
  uint32_t old_valid = h->iq_valid;
  uint64_t old_line[COH_IQ];
  memcpy(old_line, h->iq_line, sizeof(old_line));
  for (int q = 0; q < COH_IQ; q++)
    if (h->iq_valid >> q & 1) coh_mark(h->iq_line[q]);
  h->iq_valid = 0;
  int count = 0;
  for (int q = 0; q < depth && q < COH_IQ; q++) {
    h->iq_line[q] = bv_bits(line_flat, q * h->line_w, h->line_w);
    if (bv_bits(valid, q, 1)) {
      h->iq_valid |= 1u << q;
      coh_mark(h->iq_line[q]);
      count++;
    }
  }

  // A line new to the queue opens a stale window. The monitors count one
  // cycle ahead of the scoreboards, so the window opens at cycle - 1.
  for (int q = 0; q < COH_IQ; q++) {
    if (!(h->iq_valid >> q & 1)) continue;
    int was = 0;
    for (int p = 0; p < COH_IQ && !was; p++) was = (old_valid >> p & 1) && old_line[p] == h->iq_line[q];
    if (!was) window_open(h->node, h->iq_line[q], cycle - 1);
  }
  if (count == depth && h->iq_count < depth) h->iq_fills++;
  if (count > h->iq_peak) h->iq_peak = count;
  h->iq_count = count;
}

void jl2_coh_tick(long long cycle) { coh_advance(cycle); }

// State of one line in the cache of a node as the monitors saw it last, tag
// writes of the current cycle included. Bits [2:0] hold the state of the
// tags, or of the victim entry when the tags miss, and bits 3, 4 and 5 are
// set when the line is in the tags, the victim buffer and the invalidation
// queue. A queued line keeps its tag state here. -1 for an unknown node.
int jl2_coh_line_state(int node, long long line_in) {
  uint64_t line = (uint64_t)line_in;
  for (int c = 0; c < coh_n; c++) {
    coh_t *h = &coh[c];
    if (h->node != node || !(h->kinds & 1)) continue;
    uint64_t set = line & ((1ULL << h->set_w) - 1);
    int last = -1, st = ST_I, where = 0;
    for (int p = 0; p < h->pend_n; p++)
      if ((uint64_t)h->pend_set[p] == set) last = p;
    for (int w = 0; w < h->ways; w++) {
      uint64_t l;
      int s;
      if (last >= 0) {
        l = h->pend_line[(size_t)last * h->ways + w];
        s = h->pend_state[(size_t)last * h->ways + w];
      } else {
        l = h->tag_line[set * h->ways + w];
        s = h->tag_state[set * h->ways + w];
      }
      if (s != ST_I && l == line) {
        st = s;
        where |= 1;
      }
    }
    for (int v = 0; v < COH_VICTIMS; v++)
      if ((h->vb_valid >> v & 1) && h->vb_line[v] == line && h->vb_state[v] != ST_I) {
        if (!(where & 1)) st = h->vb_state[v];
        where |= 2;
      }
    for (int q = 0; q < COH_IQ; q++)
      if ((h->iq_valid >> q & 1) && h->iq_line[q] == line) where |= 4;
    return st | (where << 3);
  }
  return -1;
}

int jl2_coh_finish(long long cycle) {
  static int finished;
  coh_advance(cycle + 1);
  coh_advance(cycle + 2);
  if (finished++) return coh_errors;
  for (int c = 0; c < coh_n; c++)
    if (coh[c].kinds != 7)
      coh_report("%s (node %d) lacks a bound tag, victim or queue monitor (mask %d), ownership unchecked", coh[c].path,
                 coh[c].node, coh[c].kinds);
  return coh_errors;
}

int jl2_coh_errors(void) { return coh_errors; }

int jl2_coh_caches(void) { return coh_n; }

long long jl2_coh_checks(void) { return coh_checks; }

// ============================================================================
// Invalidation-queue mirror, read by the tests
// ============================================================================
// The queue mirror is what the cache of a node showed at the last clock edge.
// A node without a bound queue monitor answers -1.
static coh_t *coh_queue_of(int node) {
  for (int c = 0; c < coh_n; c++)
    if (coh[c].node == node && (coh[c].kinds & 4)) return &coh[c];
  return NULL;
}

int jl2_coh_iq_count(int node) {
  coh_t *h = coh_queue_of(node);
  return h ? h->iq_count : -1;
}

int jl2_coh_iq_peak(int node) {
  coh_t *h = coh_queue_of(node);
  return h ? h->iq_peak : -1;
}

int jl2_coh_iq_fills(int node) {
  coh_t *h = coh_queue_of(node);
  return h ? h->iq_fills : -1;
}

int jl2_coh_iq_holds(int node, long long line) {
  coh_t *h = coh_queue_of(node);
  if (!h) return -1;
  for (int q = 0; q < COH_IQ; q++)
    if ((h->iq_valid >> q & 1) && h->iq_line[q] == (uint64_t)line) return 1;
  return 0;
}

void jl2_coh_iq_clear(void) {
  for (int c = 0; c < coh_n; c++) {
    coh[c].iq_peak = coh[c].iq_count;
    coh[c].iq_fills = 0;
  }
}

#ifdef __cplusplus
}
#endif
