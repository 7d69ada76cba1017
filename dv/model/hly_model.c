/* ============================================================================
 * hly_model.c : reference model of windows, memory image and responses
 * ============================================================================ */

#include "hly_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ============================================================================
 * Sizes and encodings
 * ============================================================================ */

#define WINDOWS       16
#define LINE_BYTES    64
#define HOST_BYTES    32
#define MB_MASK       0xFFFFFu
#define CTRL_MASK     0x1FFFu
#define PA_MASK       0xFFFFFFFFFFull
#define T_OPEN        INT64_MAX
#define LINE_BUCKETS  (1u << 16)
#define TXN_BUCKETS   (1u << 12)
#define MAX_BEATS     512
#define PRUNE_RECORDS 12
#define MAX_RANGES    16
#define MAX_UNSEEDED  4096

#define BURST_FIXED 0
#define BURST_INCR  1
#define BURST_WRAP  2

#define MODE_NORMAL 0
#define MODE_RING   1
#define MODE_BYPASS 2

#define RESP_BIT(r) (1u << (r))

/* Bandwidth regulation registers */
#define PARTS          8
#define BW_CTRL_BASE   0x0C0u
#define BW_CTRL_MASK   0x03FF3FFFu
#define BW_MODE_OFF    0
#define BW_MODE_HARD   2
#define BW_MODE_RSVD   3
#define MEM_LINES_BASE 0xC00u
#define MEM_LINES_END  0xE00u

enum { ERR_NONE = 0, ERR_DECODE = 1, ERR_BURST = 2 };

enum {
  STAT_READS,
  STAT_WRITES,
  STAT_BEATS,
  STAT_BYTES_CHECKED,
  STAT_RESP_OKAY,
  STAT_RESP_SLVERR,
  STAT_RESP_DECERR,
  STAT_CONSUMES,
  STAT_UNCACHED,
  STAT_BYPASS,
  STAT_FULL_LINE,
  STAT_BYTES_UNDEFINED,
  STAT_COUNT
};

/* ============================================================================
 * State
 * ============================================================================ */

typedef struct {
  int en;
  int cacheable;
  int mode;
  int iso;
  int part;
  int ring;
  int nt;
  int discard;
  uint32_t base;
  uint32_t limit;
  uint32_t remap;
} win_t;

typedef struct {
  uint32_t ctrl;
  uint32_t base;
  uint32_t limit;
  uint32_t remap;
} win_regs_t;

typedef struct {
  int err;
  int hit;
  int win_idx;
  win_t win;
  int64_t offset;
} dec_t;

typedef struct txn {
  int64_t handle;
  int write;
  int port;
  int id;
  uint64_t addr;
  int len;
  int size;
  int burst;
  int user;
  int64_t t_start;
  int64_t t_end;
  int refs;
  int done;

  /* decode */
  int err;
  int hit;
  int win_idx;
  win_t win;
  int64_t offset; /* translated minus host address */
  int consume;

  /* decodes the transaction may have taken, and those still consistent */
  dec_t dec[2];
  int ndec;
  unsigned alive;
  int weak;

  /* write beats as sent */
  int beats;
  int wlast_beat;
  uint8_t (*wdata)[HOST_BYTES];
  uint32_t *wstrb;
  unsigned bresp_ok;

  struct txn *hash_next;
  struct txn *rd_prev;
  struct txn *rd_next;
} txn_t;

typedef struct rec {
  txn_t *txn;
  int seq;
  uint64_t cover;
  uint64_t live;
  uint64_t wild;
  int consume;
  int weak;
  uint8_t val[LINE_BYTES];
  struct rec *next;
} rec_t;

typedef struct line {
  uint64_t la;
  uint8_t seed[LINE_BYTES];
  uint64_t seed_live;
  int full_seen;
  int poison_possible;
  int records;
  rec_t *recs;
  struct line *next;
} line_t;

typedef struct {
  uint64_t lo;
  uint64_t hi;
  int resp;
} range_t;

static int stash_apb_write(uint32_t a, uint32_t d, int strb, int64_t cycle);
static int stash_apb_read(uint32_t a, uint32_t *d);
static void stash_forget(void);
static int stash_overwrite(int ring);
static void race_commit_written(int64_t cycle);

static struct {
  int sb;
  int xb;
  win_regs_t shadow[WINDOWS];
  win_regs_t active[WINDOWS];
  int commit_pending;
  int64_t commit_cycle;
  unsigned changed;
  int ring_overwrite[8];
  uint32_t bw_ctrl[PARTS];
  range_t rd_err[MAX_RANGES];
  range_t wr_err[MAX_RANGES];
  int rd_err_count;
  int wr_err_count;
  line_t *lines[LINE_BUCKETS];
  txn_t *txns[TXN_BUCKETS];
  txn_t *rd_head;
  txn_t *rd_tail;
  uint64_t unseeded[MAX_UNSEEDED];
  int unseeded_count;
  int64_t next_handle;
  int64_t now;
  unsigned slices_seen;
  int64_t stat[STAT_COUNT];
  char msg[2048];
} m;

/* ============================================================================
 * Helpers
 * ============================================================================ */

static void *xcalloc(size_t count, size_t size) {
  void *p = calloc(count, size);
  if (!p) {
    fprintf(stderr, "hly_model: out of memory\n");
    exit(2);
  }
  return p;
}

static uint8_t fill_byte(uint64_t addr) {
  /* same rule as the memory image for bytes never written */
  uint64_t product = (addr & PA_MASK) * 0x9E3779B97F4A7C15ull;
  return (uint8_t)(product >> 56);
}

static win_t win_unpack(const win_regs_t *r) {
  win_t w;
  w.en = r->ctrl & 1;
  w.cacheable = (r->ctrl >> 1) & 1;
  w.mode = (r->ctrl >> 2) & 3;
  w.iso = (r->ctrl >> 4) & 1;
  w.part = (r->ctrl >> 5) & 7;
  w.ring = (r->ctrl >> 8) & 7;
  w.nt = (r->ctrl >> 11) & 1;
  w.discard = (r->ctrl >> 12) & 1;
  w.base = r->base & MB_MASK;
  w.limit = r->limit & MB_MASK;
  w.remap = r->remap & MB_MASK;
  return w;
}

static int win_hits(const win_regs_t *r, uint64_t addr) {
  uint32_t mb = (uint32_t)((addr >> 20) & MB_MASK);
  return (r->ctrl & 1) && (r->base & MB_MASK) <= mb && mb <= (r->limit & MB_MASK);
}

static int win_differs(int w) {
  return m.shadow[w].ctrl != m.active[w].ctrl || m.shadow[w].base != m.active[w].base ||
         m.shadow[w].limit != m.active[w].limit || m.shadow[w].remap != m.active[w].remap;
}

/* While a commit is pending, a transaction that hits a changed window under
 * either table is held until the swap, so it decodes under the shadow table.
 * Every other transaction decodes the same under both. A transaction taken
 * on the edge of the COMMIT access itself is still under the old table. */
static const win_regs_t *decode_table(uint64_t addr, int64_t cycle) {
  if (m.commit_pending && cycle > m.commit_cycle) {
    for (int w = 0; w < WINDOWS; w++) {
      if (((m.changed >> w) & 1) && (win_hits(&m.active[w], addr) || win_hits(&m.shadow[w], addr))) {
        return m.shadow;
      }
    }
  }
  return m.active;
}

static int decode_in(const win_regs_t *table, uint64_t addr, int *idx, win_t *win,
                     int64_t *offset) {
  for (int w = 0; w < WINDOWS; w++) {
    if (win_hits(&table[w], addr)) {
      uint64_t mb = (addr >> 20) & MB_MASK;
      uint64_t tmb;
      *idx = w;
      *win = win_unpack(&table[w]);
      tmb = (mb - win->base + win->remap) & MB_MASK;
      *offset = (int64_t)((tmb << 20) | (addr & 0xFFFFFull)) - (int64_t)addr;
      return 1;
    }
  }
  return 0;
}

static int decode(uint64_t addr, int64_t cycle, int *idx, win_t *win, int64_t *offset) {
  return decode_in(decode_table(addr, cycle), addr, idx, win, offset);
}

static int slice_of(uint64_t la) {
  unsigned low = 0;
  unsigned fold = 0;
  if (m.sb == 0) return 0;
  low = (unsigned)(la & ((1u << m.sb) - 1));
  for (int bit = m.sb + m.xb; bit < 34; bit++) {
    int tag_bit = bit - m.sb - m.xb;
    fold ^= (unsigned)((la >> bit) & 1) << (tag_bit % m.sb);
  }
  return (int)(low ^ fold);
}

static uint64_t beat_addr(uint64_t addr, int len, int size, int burst, int beat) {
  uint64_t nbytes = 1ull << size;
  uint64_t aligned = addr & ~(nbytes - 1);
  if (burst == BURST_FIXED) return addr;
  if (burst == BURST_WRAP) {
    uint64_t total = nbytes * (uint64_t)(len + 1);
    uint64_t wrap_base = addr & ~(total - 1);
    return wrap_base + ((aligned + nbytes * (uint64_t)beat - wrap_base) & (total - 1));
  }
  return beat == 0 ? addr : aligned + nbytes * (uint64_t)beat;
}

/* Bytes of one beat: first byte address and count */
static void beat_bytes(const txn_t *t, int beat, uint64_t *first, int *count) {
  uint64_t nbytes = 1ull << t->size;
  uint64_t a = beat_addr(t->addr, t->len, t->size, t->burst, beat);
  uint64_t aligned = a & ~(nbytes - 1);
  *first = a;
  *count = (int)(aligned + nbytes - a);
}

static int burst_illegal(uint64_t addr, int len, int size, int burst) {
  if (size > 5 || burst == 3) return 1;
  if (burst == BURST_WRAP) {
    if (len != 1 && len != 3 && len != 7 && len != 15) return 1;
    if (addr & ((1ull << size) - 1)) return 1;
  }
  if (burst == BURST_INCR) {
    uint64_t nbytes = 1ull << size;
    uint64_t last = (addr & ~(nbytes - 1)) + nbytes * (uint64_t)(len + 1) - 1;
    if ((addr >> 12) != (last >> 12)) return 1;
  }
  return 0;
}

static const range_t *range_of(const range_t *ranges, int count, uint64_t lo, uint64_t hi) {
  for (int i = 0; i < count; i++) {
    if (lo <= ranges[i].hi && hi >= ranges[i].lo) return &ranges[i];
  }
  return NULL;
}

static const range_t *rd_err_line(uint64_t la) {
  return range_of(m.rd_err, m.rd_err_count, la << 6, (la << 6) + 63);
}

/* Write-backs of one aligned 256-byte block may share one memory burst, so an
 * error on any line of the block can lose the others. */
static const range_t *wr_err_block(uint64_t la) {
  uint64_t lo = (la << 6) & ~0xFFull;
  return range_of(m.wr_err, m.wr_err_count, lo, lo + 255);
}

static const char *resp_name(int r) {
  static const char *names[4] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[r & 3];
}

static void resp_set_str(unsigned set, char *buf, size_t size) {
  buf[0] = 0;
  for (int r = 0; r < 4; r++) {
    if ((set >> r) & 1) {
      if (buf[0]) strncat(buf, "|", size - strlen(buf) - 1);
      strncat(buf, resp_name(r), size - strlen(buf) - 1);
    }
  }
}

/* ============================================================================
 * Lines and records
 * ============================================================================ */

static line_t *line_get(uint64_t la) {
  unsigned bucket = (unsigned)((la ^ (la >> 16)) & (LINE_BUCKETS - 1));
  line_t *l;
  for (l = m.lines[bucket]; l; l = l->next) {
    if (l->la == la) return l;
  }
  l = (line_t *)xcalloc(1, sizeof(line_t));
  l->la = la;
  for (int k = 0; k < LINE_BYTES; k++) l->seed[k] = fill_byte((la << 6) + (uint64_t)k);
  l->seed_live = ~0ull;
  l->next = m.lines[bucket];
  m.lines[bucket] = l;
  if (m.unseeded_count < MAX_UNSEEDED) m.unseeded[m.unseeded_count++] = la;
  return l;
}

static void txn_release(txn_t *t);
static void hist_note(const txn_t *t, uint64_t la, int k, uint8_t v);

static rec_t *rec_add(line_t *l, txn_t *t, int seq) {
  rec_t *r = (rec_t *)xcalloc(1, sizeof(rec_t));
  r->txn = t;
  r->seq = seq;
  r->weak = t->weak;
  t->refs++;
  r->next = l->recs;
  l->recs = r;
  l->records++;
  return r;
}

/* A weak record holds a value the line may or may not have taken, so it is
 * a candidate but never hides an older one. */
static int dominates(const rec_t *d, const rec_t *w) {
  if (d == w || d->weak) return 0;
  if (d->txn == w->txn) return w->seq < d->seq;
  return w->txn->t_end < d->txn->t_start;
}

/* Every read that is yet to be checked has its AR at or after t_min. A record
 * covered by a later one that completed before t_min can never be returned. */
static void line_prune(line_t *l, int64_t t_min) {
  rec_t **link;
  for (rec_t *d = l->recs; d; d = d->next) {
    if (d->weak || d->txn->t_end >= t_min) continue;
    l->seed_live &= ~d->cover;
    for (rec_t *w = l->recs; w; w = w->next) {
      if (dominates(d, w)) w->live &= ~d->cover;
    }
  }
  link = &l->recs;
  while (*link) {
    rec_t *r = *link;
    if (r->live == 0) {
      *link = r->next;
      l->records--;
      txn_release(r->txn);
      free(r);
    } else {
      link = &r->next;
    }
  }
}

static int64_t oldest_read_start(void) {
  int64_t t = m.now;
  if (m.rd_head && m.rd_head->t_start < t) t = m.rd_head->t_start;
  return t;
}

/* One byte as read by a transaction that started at t_ar, seen at t_beat */
static int byte_allowed(const line_t *l, int k, uint8_t v, const txn_t *reader, int64_t t_beat,
                        char *cands, size_t cands_size) {
  uint64_t bit = 1ull << k;
  int any_dom = 0;
  int ok = 0;
  int exact = 0;
  size_t used = 0;
  int64_t t_ar = reader->t_start;
  cands[0] = 0;
  for (const rec_t *d = l->recs; d; d = d->next) {
    if ((d->live & bit) && !d->weak && d->txn->t_end < t_ar && !(d->consume && d->txn == reader)) {
      any_dom = 1;
    }
  }
  if (!any_dom && (l->seed_live & bit)) {
    if (l->seed[k] == v) exact = 1;
    used += (size_t)snprintf(cands + used, cands_size - used, " mem:%02x", l->seed[k]);
  }
  for (const rec_t *w = l->recs; w; w = w->next) {
    int dominated = 0;
    if (!(w->live & bit) || w->txn->t_start > t_beat) continue;
    if (w->consume && w->txn == reader) continue;
    for (const rec_t *d = l->recs; d && !dominated; d = d->next) {
      if ((d->live & bit) && d->txn->t_end < t_ar && !(d->consume && d->txn == reader) &&
          dominates(d, w)) {
        dominated = 1;
      }
    }
    if (dominated) continue;
    if (w->wild & bit) {
      ok = 1;
      if (used < cands_size) used += (size_t)snprintf(cands + used, cands_size - used, " any");
    } else {
      if (w->val[k] == v) exact = 1;
      if (used < cands_size) {
        used += (size_t)snprintf(cands + used, cands_size - used, " h%d:%02x",
                                 (int)w->txn->handle, w->val[k]);
      }
    }
  }
  if (ok && !exact) m.stat[STAT_BYTES_UNDEFINED]++;
  return ok || exact;
}

/* ============================================================================
 * Transactions
 * ============================================================================ */

static txn_t *txn_find(int64_t handle) {
  for (txn_t *t = m.txns[handle & (TXN_BUCKETS - 1)]; t; t = t->hash_next) {
    if (t->handle == handle) return t;
  }
  return NULL;
}

static void txn_unlink(txn_t *t) {
  txn_t **link = &m.txns[t->handle & (TXN_BUCKETS - 1)];
  while (*link && *link != t) link = &(*link)->hash_next;
  if (*link) *link = t->hash_next;
}

static void txn_release(txn_t *t) {
  t->refs--;
  if (t->refs == 0 && t->done) {
    free(t->wdata);
    free(t->wstrb);
    free(t);
  }
}

static void txn_finish(txn_t *t) {
  txn_unlink(t);
  t->done = 1;
  t->refs++;
  txn_release(t);
}

static void use_dec(txn_t *t, int d) {
  t->err = t->dec[d].err;
  t->hit = t->dec[d].hit;
  t->win_idx = t->dec[d].win_idx;
  t->win = t->dec[d].win;
  t->offset = t->dec[d].offset;
}

static int first_alive(const txn_t *t) {
  for (int d = 0; d < t->ndec; d++) {
    if ((t->alive >> d) & 1) return d;
  }
  return 0;
}

static txn_t *txn_new(int write, int port, int id, int64_t addr, int len, int size, int burst,
                      int user, int64_t cycle) {
  txn_t *t = (txn_t *)xcalloc(1, sizeof(txn_t));
  t->handle = ++m.next_handle;
  t->write = write;
  t->port = port;
  t->id = id;
  t->addr = (uint64_t)addr & PA_MASK;
  t->len = len & 0xFF;
  t->size = size & 7;
  t->burst = burst & 3;
  t->user = user;
  t->t_start = cycle;
  t->t_end = T_OPEN;
  t->wlast_beat = -1;
  if (cycle > m.now) m.now = cycle;

  {
    dec_t *d = &t->dec[0];
    int illegal = burst_illegal(t->addr, t->len, t->size, t->burst);
    d->hit = decode(t->addr, cycle, &d->win_idx, &d->win, &d->offset);
    d->err = (d->hit ? 0 : ERR_DECODE) | (illegal ? ERR_BURST : 0);
    t->ndec = 1;

    /* In the cycle after the COMMIT write a transaction held for a changed
     * window may still have been taken under the active table. */
    if (m.commit_pending && cycle == m.commit_cycle + 1 && decode_table(t->addr, cycle) == m.shadow) {
      dec_t *alt = &t->dec[1];
      alt->hit = decode_in(m.active, t->addr, &alt->win_idx, &alt->win, &alt->offset);
      alt->err = (alt->hit ? 0 : ERR_DECODE) | (illegal ? ERR_BURST : 0);
      if (alt->hit != d->hit || alt->offset != d->offset || alt->win_idx != d->win_idx ||
          memcmp(&alt->win, &d->win, sizeof(win_t)) != 0) {
        t->ndec = 2;
      }
    }
    t->alive = (1u << t->ndec) - 1;
    use_dec(t, 0);
  }

  t->hash_next = m.txns[t->handle & (TXN_BUCKETS - 1)];
  m.txns[t->handle & (TXN_BUCKETS - 1)] = t;
  return t;
}

static unsigned error_resps(int err) {
  unsigned set = 0;
  if (err & ERR_DECODE) return RESP_BIT(HLY_RESP_DECERR);
  if (err & ERR_BURST) set |= RESP_BIT(HLY_RESP_SLVERR);
  return set;
}

static uint64_t translate(const txn_t *t, uint64_t a) {
  return (uint64_t)((int64_t)a + t->offset) & PA_MASK;
}

static void note_slice(const txn_t *t, uint64_t la) {
  if (t->win.cacheable) m.slices_seen |= 1u << slice_of(la);
}

/* ============================================================================
 * Set-up and registers
 * ============================================================================ */

void hly_model_reset(void) {
  for (unsigned b = 0; b < LINE_BUCKETS; b++) {
    line_t *l = m.lines[b];
    while (l) {
      line_t *next = l->next;
      rec_t *r = l->recs;
      while (r) {
        rec_t *rn = r->next;
        free(r);
        r = rn;
      }
      free(l);
      l = next;
    }
    m.lines[b] = NULL;
  }
  memset(&m, 0, sizeof(m));
  m.sb = 3;
  m.xb = 6;
  stash_forget();
}

/* A reset of the block: windows return to their reset values and every line
 * and transaction is dropped. The memory image holds the only surviving
 * data, so lines are seeded from it again as they are touched. */
void hly_model_forget(void) {
  for (unsigned b = 0; b < LINE_BUCKETS; b++) {
    line_t *l = m.lines[b];
    while (l) {
      line_t *next = l->next;
      rec_t *r = l->recs;
      while (r) {
        rec_t *rn = r->next;
        free(r);
        r = rn;
      }
      free(l);
      l = next;
    }
    m.lines[b] = NULL;
  }
  for (unsigned b = 0; b < TXN_BUCKETS; b++) m.txns[b] = NULL;
  m.rd_head = NULL;
  m.rd_tail = NULL;
  m.unseeded_count = 0;
  memset(m.shadow, 0, sizeof(m.shadow));
  memset(m.active, 0, sizeof(m.active));
  memset(m.ring_overwrite, 0, sizeof(m.ring_overwrite));
  memset(m.bw_ctrl, 0, sizeof(m.bw_ctrl));
  m.commit_pending = 0;
  m.changed = 0;
  stash_forget();
}

int64_t hly_model_next_unseeded(void) {
  if (m.unseeded_count == 0) return -1;
  return (int64_t)m.unseeded[--m.unseeded_count];
}

void hly_model_config(int slices, int sets) {
  int sb = 0;
  int xb = 0;
  while ((1 << sb) < slices) sb++;
  while ((1 << xb) < sets) xb++;
  m.sb = sb;
  m.xb = xb;
}

void hly_model_line_seed(int64_t la, const uint32_t *data) {
  line_t *l = line_get((uint64_t)la);
  for (int k = 0; k < LINE_BYTES; k++) l->seed[k] = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
}

static uint32_t merge_strb(uint32_t old, uint32_t data, int strb) {
  uint32_t keep = 0;
  for (int b = 0; b < 4; b++) {
    if ((strb >> b) & 1) keep |= 0xFFu << (8 * b);
  }
  return (old & ~keep) | (data & keep);
}

/* A setting under which the partition could never read again is refused */
static int bw_refused(uint32_t value) {
  uint32_t mode = value & 3u;
  uint32_t rate = (value >> 2) & 0xFFFu;
  uint32_t burst = (value >> 16) & 0x3FFu;
  if (mode == BW_MODE_RSVD) return 1;
  if (mode == BW_MODE_HARD && rate == 0) return 1;
  return mode != BW_MODE_OFF && burst == 0;
}

int hly_model_bw_ctrl(int part) { return (int)m.bw_ctrl[part & (PARTS - 1)]; }

int hly_model_apb_write(int addr, int data, int strb, int64_t cycle) {
  uint32_t a = (uint32_t)addr & 0xFFFCu;
  uint32_t d = (uint32_t)data;

  /* the whole merged word is checked, whatever the strobes */
  if (a >= BW_CTRL_BASE && a < BW_CTRL_BASE + 4u * PARTS) {
    uint32_t *ctrl = &m.bw_ctrl[(a - BW_CTRL_BASE) >> 2];
    uint32_t next = merge_strb(*ctrl, d, strb) & BW_CTRL_MASK;
    if (bw_refused(next)) return 1;
    *ctrl = next;
    return 0;
  }
  if (a >= MEM_LINES_BASE && a < MEM_LINES_END) return 1;

  if (a == 0x00C) {
    if (m.commit_pending) return 1;
    if ((strb & 1) && (d & 1)) {
      m.changed = 0;
      for (int w = 0; w < WINDOWS; w++) {
        if (win_differs(w)) m.changed |= 1u << w;
      }
      m.commit_pending = 1;
      m.commit_cycle = cycle;
      race_commit_written(cycle);
    }
    return 0;
  }

  if (a >= 0x100 && a < 0x200) {
    int w = (int)((a - 0x100) >> 4);
    int reg = (int)((a >> 2) & 3);
    uint32_t *field = reg == 0   ? &m.shadow[w].ctrl
                      : reg == 1 ? &m.shadow[w].base
                      : reg == 2 ? &m.shadow[w].limit
                                 : &m.shadow[w].remap;
    uint32_t next = merge_strb(*field, d, strb) & (reg == 0 ? CTRL_MASK : MB_MASK);
    if (m.commit_pending) return 1;
    if (reg == 0 && ((next >> 2) & 3) == 3) return 1;
    *field = next;
    return 0;
  }

  if (a >= 0x200 && a < 0x300) return 1;

  /* ring policy feeds the consume rule */
  if (a >= 0x400 && a < 0x500 && (a & 0x1F) == 0 && (strb & 1)) {
    m.ring_overwrite[(a - 0x400) >> 5] = ((d >> 1) & 3) == 1 || ((d >> 1) & 3) == 3;
  }
  {
    int predicted = stash_apb_write(a, d, strb, cycle);
    if (a >= 0x400 && a < 0x500 && (a & 0x1F) == 0) {
      m.ring_overwrite[(a - 0x400) >> 5] = stash_overwrite((int)((a - 0x400) >> 5));
    }
    return predicted;
  }
}

int hly_model_apb_read(int addr, int *data) {
  uint32_t a = (uint32_t)addr & 0xFFFCu;
  const win_regs_t *table;
  int w;
  int reg;
  if (a >= BW_CTRL_BASE && a < BW_CTRL_BASE + 4u * PARTS) {
    *data = (int)m.bw_ctrl[(a - BW_CTRL_BASE) >> 2];
    return 1;
  }

  /* The line counters depend on timing, so a test that can count its own
   * fills and write-backs compares them itself. */
  if (a >= MEM_LINES_BASE && a < MEM_LINES_END) return 0;
  {
    uint32_t value;
    if (stash_apb_read(a, &value)) {
      *data = (int)value;
      return 1;
    }
  }
  if (a >= 0x100 && a < 0x200) {
    table = m.shadow;
  } else if (a >= 0x200 && a < 0x300 && !m.commit_pending) {
    table = m.active;
  } else {
    return 0;
  }
  w = (int)((a & 0xF0) >> 4);
  reg = (int)((a >> 2) & 3);
  *data = (int)(reg == 0   ? table[w].ctrl
                : reg == 1 ? table[w].base
                : reg == 2 ? table[w].limit
                           : table[w].remap);
  return 1;
}

void hly_model_commit_done(void) {
  memcpy(m.active, m.shadow, sizeof(m.active));
  m.commit_pending = 0;
  m.changed = 0;
}

int hly_model_commit_pending(void) { return m.commit_pending; }

void hly_model_mem_rd_err(int64_t lo, int64_t hi, int resp) {
  if (m.rd_err_count < MAX_RANGES) {
    range_t r = {(uint64_t)lo, (uint64_t)hi, resp & 3};
    m.rd_err[m.rd_err_count++] = r;
  }
}

void hly_model_mem_wr_err(int64_t lo, int64_t hi, int resp) {
  if (m.wr_err_count < MAX_RANGES) {
    range_t r = {(uint64_t)lo, (uint64_t)hi, resp & 3};
    m.wr_err[m.wr_err_count++] = r;
  }
}

void hly_model_mem_err_clear(void) {
  m.rd_err_count = 0;
  m.wr_err_count = 0;
}

/* ============================================================================
 * Writes
 * ============================================================================ */

int64_t hly_model_aw(int port, int id, int64_t addr, int len, int size, int burst, int lock,
                     int user, int64_t cycle) {
  txn_t *t = txn_new(1, port, id, addr, len, size, burst, user, cycle);
  (void)lock;
  t->wdata = (uint8_t(*)[HOST_BYTES])xcalloc(MAX_BEATS, HOST_BYTES);
  t->wstrb = (uint32_t *)xcalloc(MAX_BEATS, sizeof(uint32_t));
  m.stat[STAT_WRITES]++;
  return t->handle;
}

void hly_model_w_beat(int64_t handle, const uint32_t *data, unsigned strb, int last) {
  txn_t *t = txn_find(handle);
  if (!t || t->beats >= MAX_BEATS) return;
  for (int k = 0; k < HOST_BYTES; k++) t->wdata[t->beats][k] = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
  t->wstrb[t->beats] = strb;
  if (last && t->wlast_beat < 0) t->wlast_beat = t->beats;
  t->beats++;
}

/* Records and responses of a write under its current decode */
static unsigned w_apply(txn_t *t) {
  int performed;
  int wlast_err;
  unsigned worst = HLY_RESP_OKAY;
  unsigned ok;
  uint64_t touched[MAX_BEATS];
  int lines = 0;

  /* the write ends at AWLEN or at an early WLAST */
  performed = t->len + 1;
  if (t->wlast_beat >= 0 && t->wlast_beat < t->len) performed = t->wlast_beat + 1;
  if (performed > t->beats) performed = t->beats;
  wlast_err = t->wlast_beat != t->len;

  if (t->err) {
    ok = error_resps(t->err);
    if (wlast_err && !(t->err & ERR_DECODE)) ok |= RESP_BIT(HLY_RESP_SLVERR);
    return ok;
  }
  if (!t->win.cacheable) m.stat[STAT_UNCACHED]++;
  if (t->win.mode == MODE_BYPASS && t->win.cacheable) m.stat[STAT_BYPASS]++;

  /* One record per line, except that FIXED beats are line writes of their
   * own and get one record each, in beat order. */
  for (int beat = 0; beat < performed; beat++) {
    uint64_t first;
    int count;
    rec_t *r = NULL;
    beat_bytes(t, beat, &first, &count);
    for (int i = 0; i < count; i++) {
      uint64_t a = first + (uint64_t)i;
      uint64_t ta = translate(t, a);
      uint64_t la = ta >> 6;
      int k = (int)(ta & 63);
      int lane = (int)(a & (HOST_BYTES - 1));
      line_t *l;
      if (!((t->wstrb[beat] >> lane) & 1)) continue;
      if (!r) {
        int s = 0;
        l = line_get(la);
        while (s < lines && touched[s] != la) s++;
        if (s == lines) {
          touched[lines++] = la;
          note_slice(t, la);
        }
        if (t->burst != BURST_FIXED) {
          for (r = l->recs; r && !(r->txn == t && !r->consume); r = r->next) {
          }
        }
        if (!r) r = rec_add(l, t, beat);
      }
      r->cover |= 1ull << k;
      r->live |= 1ull << k;
      r->val[k] = t->wdata[beat][lane];
      hist_note(t, la, k, r->val[k]);
    }
  }

  /* Responses and undefined bytes, line by line */
  for (int s = 0; s < lines; s++) {
    line_t *l = line_get(touched[s]);
    uint64_t line_mask = 0;
    for (rec_t *r = l->recs; r; r = r->next) {
      if (r->txn == t) line_mask |= r->cover;
    }
    if (!t->win.cacheable) {
      const range_t *e = range_of(m.wr_err, m.wr_err_count, touched[s] << 6, (touched[s] << 6) + 63);
      if (e) {
        if (e->resp == HLY_RESP_DECERR || worst != HLY_RESP_DECERR) worst = (unsigned)e->resp;
        for (rec_t *r = l->recs; r; r = r->next) {
          if (r->txn == t) r->wild = r->cover;
        }
      }
    } else {
      /* a line that the performed beats cover in full is a full-line write,
       * also in a write with an early or late WLAST */
      int full = line_mask == ~0ull && t->burst != BURST_FIXED;
      if (full) {
        l->full_seen = 1;
        m.stat[STAT_FULL_LINE]++;
      } else if (rd_err_line(touched[s])) {
        l->poison_possible = 1;
      }
      if (wr_err_block(touched[s])) {
        for (rec_t *r = l->recs; r; r = r->next) {
          if (r->txn == t) r->wild = r->cover;
        }
      }
    }
  }

  ok = RESP_BIT(worst);
  if (wlast_err) ok = RESP_BIT(HLY_RESP_SLVERR) | (worst != HLY_RESP_OKAY ? RESP_BIT(worst) : 0);
  return ok;
}

void hly_model_w_end(int64_t handle) {
  txn_t *t = txn_find(handle);
  if (!t) return;
  t->bresp_ok = 0;
  t->weak = t->ndec > 1;
  for (int d = 0; d < t->ndec; d++) {
    use_dec(t, d);
    t->bresp_ok |= w_apply(t);
  }
  t->weak = 0;
  use_dec(t, 0);
}

static void prune_txn_lines(txn_t *t) {
  int64_t t_min = oldest_read_start();
  for (int d = 0; d < t->ndec; d++) {
    use_dec(t, d);
    for (int beat = 0; beat <= t->len && beat < MAX_BEATS; beat++) {
      uint64_t first;
      int count;
      line_t *l;
      if (t->err) break;
      beat_bytes(t, beat, &first, &count);
      l = line_get(translate(t, first) >> 6);
      if (l->records > 1) line_prune(l, t_min);
    }
  }
  use_dec(t, 0);
}

int hly_model_b(int64_t handle, int resp, int64_t cycle) {
  txn_t *t = txn_find(handle);
  char exp[32];
  if (!t) {
    snprintf(m.msg, sizeof(m.msg), "B for unknown model handle %lld", (long long)handle);
    return 1;
  }
  if (cycle > m.now) m.now = cycle;
  t->t_end = cycle;
  m.stat[resp == HLY_RESP_OKAY ? STAT_RESP_OKAY : resp == HLY_RESP_DECERR ? STAT_RESP_DECERR : STAT_RESP_SLVERR]++;
  if (!((t->bresp_ok >> (resp & 3)) & 1)) {
    resp_set_str(t->bresp_ok, exp, sizeof(exp));
    snprintf(m.msg, sizeof(m.msg),
             "host %d write id %d addr 0x%010llx len %d size %d burst %d: BRESP %s, expected %s "
             "(window %d%s, translated 0x%010llx)",
             t->port, t->id, (unsigned long long)t->addr, t->len, t->size, t->burst,
             resp_name(resp), exp, t->hit ? t->win_idx : -1, t->hit ? "" : " none",
             (unsigned long long)translate(t, t->addr));
    prune_txn_lines(t);
    txn_finish(t);
    return 1;
  }
  prune_txn_lines(t);
  txn_finish(t);
  return 0;
}

/* ============================================================================
 * Reads
 * ============================================================================ */

static void ar_apply(txn_t *t);

int64_t hly_model_ar(int port, int id, int64_t addr, int len, int size, int burst, int lock,
                     int user, int64_t cycle) {
  txn_t *t = txn_new(0, port, id, addr, len, size, burst, user, cycle);
  (void)lock;
  m.stat[STAT_READS]++;

  /* outstanding reads, oldest first, bound the pruning */
  t->rd_prev = m.rd_tail;
  if (m.rd_tail) m.rd_tail->rd_next = t;
  else m.rd_head = t;
  m.rd_tail = t;

  for (int d = t->ndec - 1; d >= 0; d--) {
    use_dec(t, d);
    ar_apply(t);
  }
  return t->handle;
}

/* Poison and consume bookkeeping of a read under its current decode */
static void ar_apply(txn_t *t) {
  if (t->err) return;
  if (!t->win.cacheable) m.stat[STAT_UNCACHED]++;
  if (t->win.mode == MODE_BYPASS && t->win.cacheable) m.stat[STAT_BYPASS]++;

  {
    uint64_t covered_la[MAX_BEATS];
    uint64_t covered_mask[MAX_BEATS];
    int lines = 0;
    for (int beat = 0; beat <= t->len; beat++) {
      uint64_t first;
      int count;
      beat_bytes(t, beat, &first, &count);
      for (int i = 0; i < count; i++) {
        uint64_t ta = translate(t, first + (uint64_t)i);
        uint64_t la = ta >> 6;
        int s = 0;
        while (s < lines && covered_la[s] != la) s++;
        if (s == lines && lines < MAX_BEATS) {
          covered_la[lines] = la;
          covered_mask[lines] = 0;
          lines++;
          note_slice(t, la);
        }
        if (s < lines && t->burst != BURST_FIXED) covered_mask[s] |= 1ull << (ta & 63);
      }
    }
    for (int s = 0; s < lines; s++) {
      line_t *l = line_get(covered_la[s]);
      if (t->win.cacheable && rd_err_line(covered_la[s])) l->poison_possible = 1;
    }

    /* a whole-line read in a discard window consumes the line */
    if (t->win.cacheable && t->win.discard &&
        (t->win.mode == MODE_NORMAL || t->win.mode == MODE_RING) &&
        !(t->win.mode == MODE_RING && m.ring_overwrite[t->win.ring])) {
      for (int s = 0; s < lines; s++) {
        if (covered_mask[s] == ~0ull) {
          line_t *l = line_get(covered_la[s]);
          rec_t *r = rec_add(l, t, 0);
          r->consume = 1;
          r->cover = ~0ull;
          r->live = ~0ull;
          r->wild = ~0ull;
          t->consume++;
          m.stat[STAT_CONSUMES]++;
        }
      }
    }
  }
}

/* One beat under the current decode: 0 when it is allowed */
static int beat_check(txn_t *t, int beat, const uint32_t *data, int resp, int64_t cycle) {
  unsigned ok_set;
  uint64_t first;
  int count;
  char exp[32];

  beat_bytes(t, beat, &first, &count);

  if (t->err) {
    ok_set = error_resps(t->err);
  } else if (!t->win.cacheable) {
    uint64_t la = translate(t, first) >> 6;
    const range_t *e = range_of(m.rd_err, m.rd_err_count, la << 6, (la << 6) + 63);
    ok_set = RESP_BIT(e ? e->resp : HLY_RESP_OKAY);
  } else {
    uint64_t la = translate(t, first) >> 6;
    line_t *l = line_get(la);
    int in_range = rd_err_line(la) != NULL;
    ok_set = 0;
    if (in_range || l->poison_possible) ok_set |= RESP_BIT(HLY_RESP_SLVERR);
    if (!in_range || l->full_seen) ok_set |= RESP_BIT(HLY_RESP_OKAY);
  }

  if (!((ok_set >> (resp & 3)) & 1)) {
    resp_set_str(ok_set, exp, sizeof(exp));
    snprintf(m.msg, sizeof(m.msg),
             "host %d read id %d addr 0x%010llx len %d size %d burst %d beat %d: RRESP %s, "
             "expected %s (window %d, translated 0x%010llx)",
             t->port, t->id, (unsigned long long)t->addr, t->len, t->size, t->burst, beat,
             resp_name(resp), exp, t->hit ? t->win_idx : -1,
             (unsigned long long)translate(t, first));
    return 1;
  }
  if (resp != HLY_RESP_OKAY) return 0;

  for (int i = 0; i < count; i++) {
    uint64_t a = first + (uint64_t)i;
    uint64_t ta = translate(t, a);
    int lane = (int)(a & (HOST_BYTES - 1));
    uint8_t v = (uint8_t)(data[lane / 4] >> (8 * (lane % 4)));
    line_t *l = line_get(ta >> 6);
    char cands[512];
    m.stat[STAT_BYTES_CHECKED]++;
    if (l->records > PRUNE_RECORDS) line_prune(l, oldest_read_start());
    if (!byte_allowed(l, (int)(ta & 63), v, t, cycle, cands, sizeof(cands))) {
      snprintf(m.msg, sizeof(m.msg),
               "host %d read id %d addr 0x%010llx len %d size %d burst %d beat %d: byte 0x%010llx "
               "(translated 0x%010llx) read %02x, allowed:%s",
               t->port, t->id, (unsigned long long)t->addr, t->len, t->size, t->burst, beat,
               (unsigned long long)a, (unsigned long long)ta, v, cands);
      return 1;
    }
  }
  return 0;
}

int hly_model_r_beat(int64_t handle, int beat, const uint32_t *data, int resp, int64_t cycle) {
  txn_t *t = txn_find(handle);
  unsigned passed = 0;
  char first_msg[sizeof(m.msg)];

  if (!t) {
    snprintf(m.msg, sizeof(m.msg), "R beat for unknown model handle %lld", (long long)handle);
    return 1;
  }
  if (cycle > m.now) m.now = cycle;
  m.stat[STAT_BEATS]++;
  if (beat > t->len) {
    snprintf(m.msg, sizeof(m.msg), "host %d read id %d addr 0x%010llx: beat %d beyond ARLEN %d",
             t->port, t->id, (unsigned long long)t->addr, beat, t->len);
    return 1;
  }

  /* A read with two possible decodes keeps those its beats agree with */
  first_msg[0] = 0;
  for (int d = 0; d < t->ndec; d++) {
    if (!((t->alive >> d) & 1)) continue;
    use_dec(t, d);
    if (beat_check(t, beat, data, resp, cycle) == 0) {
      passed |= 1u << d;
    } else if (!first_msg[0]) {
      memcpy(first_msg, m.msg, sizeof(first_msg));
    }
  }
  if (passed) t->alive = passed;
  use_dec(t, first_alive(t));
  if (passed) return 0;
  memcpy(m.msg, first_msg, sizeof(m.msg));
  return 1;
}

void hly_model_r_end(int64_t handle, int64_t cycle) {
  txn_t *t = txn_find(handle);
  if (!t) return;
  if (cycle > m.now) m.now = cycle;
  t->t_end = cycle;
  if (t->rd_prev) t->rd_prev->rd_next = t->rd_next;
  else m.rd_head = t->rd_next;
  if (t->rd_next) t->rd_next->rd_prev = t->rd_prev;
  else m.rd_tail = t->rd_prev;
  txn_finish(t);
}

/* ============================================================================
 * Results
 * ============================================================================ */

const char *hly_model_msg(void) { return m.msg; }

int hly_model_slices_seen(void) { return (int)m.slices_seen; }

int64_t hly_model_stat(int which) {
  if (which < 0 || which >= STAT_COUNT) return 0;
  return m.stat[which];
}

int hly_model_slice_of(int64_t la) { return slice_of((uint64_t)la); }

int64_t hly_model_translate(int64_t addr) {
  int idx;
  win_t win;
  int64_t offset;
  if (!decode((uint64_t)addr & PA_MASK, INT64_MAX, &idx, &win, &offset)) return -1;
  return (addr + offset) & (int64_t)PA_MASK;
}

/* ============================================================================
 * Stash: registers, tracker, ring decision and records
 * ============================================================================ */

#define RINGS            8
#define STASH_PORTS      2
#define PORT_CHANNELS    8
#define CHANNELS         (STASH_PORTS * PORT_CHANNELS)
#define MB_LINES         16384u
#define CRC_BEATS        64
#define MAX_STASH_BEATS  65535
#define PTR_WRAP         0x80000000u
#define PTR_OFF_MASK     0xFFFFFFu
#define ERR_STASH_NOWIN  9
#define ERR_CONS_REFUSED 10
#define ERR_STASH_PROTO  11
#define LOG_SRC_STASH    4
#define LOG_SRC_REGS     5
#define LOG_SRC_STASH1   7
#define LOG_SOURCES      16
#define RING_CTRL_MASK   0xFF0Fu
#define RING_CTRL_PORT   0x8u
#define REC_REGS         0x500u
#define REC_STRIDE       0x20u
#define CH_CLASS_LO      0xA00u
#define CH_CLASS_HI      0xE00u
#define PRED_UNKNOWN     (-2)

enum { CLASS_GOOD, CLASS_GAP, CLASS_LATE, CLASS_DUP, CLASS_CORRUPT, CLASSES };

enum {
  DROP_NONE,
  DROP_HEADER,
  DROP_PARTIAL,
  DROP_TRUNC,
  DROP_OVERLONG,
  DROP_CRC,
  DROP_LATE,
  DROP_DUP,
  DROP_NO_RING,
  DROP_NO_WIN,
  DROP_FULL
};

enum {
  FIELD_CLASS,
  FIELD_REASON,
  FIELD_RING,
  FIELD_OFFSET,
  FIELD_LINES,
  FIELD_LOST,
  FIELD_STORED,
  FIELD_CHANNEL,
  FIELD_SEQ
};

/* Pointers are kept as line (or record) counts since the ring was enabled */
typedef struct {
  uint32_t ctrl;
  uint32_t base;
  uint32_t size;
  uint32_t wmark;
  uint64_t resv;
  uint64_t vis;
  uint64_t cons;
  uint64_t loss;
  int gen;

  /* size of the enabled period, in which the pointers keep counting */
  uint32_t held;
} ring_t;

typedef struct {
  uint32_t ctrl;
  uint32_t start;
  uint32_t e;
  uint64_t map;
  uint64_t hist;
  uint64_t count[CLASSES];
} chan_t;

typedef struct {
  uint32_t hdr[5];
  uint32_t rec[16];
  int cls;
  int reason;
  int ring;
  int has_ring;
  int channel;
  uint32_t lost;
  uint32_t offset;
  int lines;
  int stored;
  int gen;
  int moved;
  uint32_t first_mb;
  uint64_t rec_la;
  int rec_gen;
  txn_t *txn;
  int64_t t_last;

  /* capture ring: queued, settled, known retired, trigger and end burst */
  int cap;
  int cap_settled;
  int cap_retired;
  int cap_trig;
  int cap_end;
} burst_t;

/* One stash port: its record ring, its bursts in burst order and the burst
 * being received */
typedef struct {
  uint32_t rec_ctrl;
  uint32_t rec_base;
  uint32_t rec_size;
  uint32_t rec_wmark;
  uint64_t rec_resv;
  uint64_t rec_vis;
  uint64_t rec_cons;
  int rec_first;
  int rec_gen;

  burst_t *bursts;
  int count;
  int cap;
  int retired;

  uint8_t data[CRC_BEATS][LINE_BYTES];
  int beats;
  int partial;
} port_t;

typedef struct {
  int on;
  ring_t ring[RINGS];
  chan_t ch[CHANNELS];
  port_t port[STASH_PORTS];

  /* snapshot of the counters, and whether it was taken while quiet */
  uint64_t loss_snap[RINGS];
  uint64_t class_snap[CHANNELS][CLASSES];
  int snap_exact;

  /* error log as the stash and its registers fill it */
  int log_valid;
  uint32_t log_info;
  uint64_t log_addr;
  uint32_t log_count;
  int log_over;
  uint32_t log_causes;
  uint32_t log_causes_of[LOG_SOURCES];
  int64_t log_first_cycle;
  int log_first_refused;

  /* window table of the ring decision while a race is replayed */
  int table_set;
  win_regs_t table[WINDOWS];
} stash_state_t;

static stash_state_t st;

/* ----------------------------------------------------------------------------
 * Register races
 * ----------------------------------------------------------------------------
 * Inside a race episode, bursts and register writes are only logged. Each
 * write reaches the receiver (RX), the tracker (TRK) or the ring decision
 * (DEC) at some burst boundary (its cut) that the ports do not show. The
 * cut lies between the bursts known retired when the write completed and
 * the first burst whose beats came `slack` cycles or more after it. The
 * episode is resolved by searching the cuts for one assignment under which
 * every record matches the record the block wrote, then replaying it.
 * Episodes follow stash port 0, and port 1 must stay idle through them. */

typedef struct {
  uint32_t hdr[5];
  uint8_t data[CRC_BEATS][LINE_BYTES];
  int beats;
  int partial;
  int64_t t_last;
  int64_t t_first;
  int crc_valid;
  uint32_t crc;
} pend_t;

enum { STAGE_RX, STAGE_TRK, STAGE_DEC, STAGES };

typedef struct {
  int stage;
  uint32_t addr;
  uint32_t value;
  int rising;
  int outcome;
  int64_t cycle;
  int retired_before;
  int lo;
  int hi;
  int cut;
  int prefer;
  int commit;
  win_regs_t table[WINDOWS];
} race_ev_t;

#define RACE_NODE_BUDGET 4000000

static struct {
  int on;
  int slack;
  int base;
  int64_t t_begin;
  stash_state_t s0;
  const char *bad;

  pend_t *pend;
  int npend;
  int pend_cap;
  int64_t *retire_cycle;
  uint32_t (*seen)[16];
  int *evidence;
  uint32_t *final_mb;
  int known_retired;

  /* record ring enabled inside the episode: new slots from 0 at its own base,
   * starting with burst rec_cut, which its slot 0 tells */
  int rec_enabled;
  int rec_cut;
  uint32_t rec_new_base;
  uint32_t rec_new_size;

  race_ev_t *ev;
  int nev;
  int ev_cap;

  /* counters and pointers read once the episode was quiet */
  int have_final;
  uint64_t final_loss[RINGS];
  uint32_t final_cons[RINGS];
  uint32_t final_expect[PORT_CHANNELS];

  /* results of the last resolve */
  int64_t nodes;
  int refusals_racing;
  int ambiguous;
  int events_done;
  int bursts_done;
} race;

static pend_t stash_rx[STASH_PORTS];

static pend_t *race_pend_slot(void) {
  if (race.npend == race.pend_cap) {
    race.pend_cap = race.pend_cap ? 2 * race.pend_cap : 256;
    race.pend = (pend_t *)realloc(race.pend, (size_t)race.pend_cap * sizeof(pend_t));
    race.retire_cycle = (int64_t *)realloc(race.retire_cycle, (size_t)race.pend_cap * sizeof(int64_t));
    race.seen = (uint32_t (*)[16])realloc(race.seen, (size_t)race.pend_cap * sizeof(*race.seen));
    race.evidence = (int *)realloc(race.evidence, (size_t)race.pend_cap * sizeof(int));
    race.final_mb = (uint32_t *)realloc(race.final_mb, (size_t)race.pend_cap * sizeof(uint32_t));
    if (!race.pend || !race.retire_cycle || !race.seen || !race.evidence || !race.final_mb) {
      fprintf(stderr, "hly_model: out of memory\n");
      exit(2);
    }
  }
  race.retire_cycle[race.npend] = -1;
  race.evidence[race.npend] = 0;
  memset(race.seen[race.npend], 0, sizeof(race.seen[0]));
  return &race.pend[race.npend];
}

static race_ev_t *race_event(int stage, uint32_t addr, uint32_t value, int64_t cycle) {
  race_ev_t *e;
  if (race.nev == race.ev_cap) {
    race.ev_cap = race.ev_cap ? 2 * race.ev_cap : 64;
    race.ev = (race_ev_t *)realloc(race.ev, (size_t)race.ev_cap * sizeof(race_ev_t));
    if (!race.ev) {
      fprintf(stderr, "hly_model: out of memory\n");
      exit(2);
    }
  }
  e = &race.ev[race.nev++];
  memset(e, 0, sizeof(*e));
  e->stage = stage;
  e->addr = addr;
  e->value = value;
  e->cycle = cycle;
  e->retired_before = race.known_retired;
  return e;
}

static void state_restore(const stash_state_t *saved) {
  burst_t *bursts[STASH_PORTS];
  int cap[STASH_PORTS];
  for (int q = 0; q < STASH_PORTS; q++) {
    bursts[q] = st.port[q].bursts;
    cap[q] = st.port[q].cap;
  }
  st = *saved;
  for (int q = 0; q < STASH_PORTS; q++) {
    st.port[q].bursts = bursts[q];
    st.port[q].cap = cap[q];
  }
}

static void cap_forget(void);

static void stash_forget(void) {
  cap_forget();
  for (int q = 0; q < STASH_PORTS; q++) free(st.port[q].bursts);
  memset(&st, 0, sizeof(st));
  for (int r = 0; r < RINGS; r++) {
    st.ring[r].size = 1;
    st.ring[r].held = 1;
  }
  for (int q = 0; q < STASH_PORTS; q++) st.port[q].rec_size = 1;
  st.snap_exact = 1;
  race.on = 0;
  race.npend = 0;
  race.nev = 0;
}

static int stash_overwrite(int ring) {
  uint32_t policy = (st.ring[ring].ctrl >> 1) & 3;
  return policy == 1 || policy == 3;
}

static int stash_quiet(void) {
  if (race.on) return 0;
  for (int q = 0; q < STASH_PORTS; q++) {
    if (st.port[q].retired != st.port[q].count) return 0;
  }
  return 1;
}

static int log_source(int port) { return port ? LOG_SRC_STASH1 : LOG_SRC_STASH; }

static uint64_t ring_entries(uint32_t size) { return (uint64_t)(size & 0xFF) * MB_LINES; }

static uint32_t ptr_value(uint64_t count, uint64_t entries) {
  uint64_t pos = count % (2 * entries);
  return (uint32_t)(pos % entries) | (pos >= entries ? PTR_WRAP : 0);
}

/* Count in [cons, cons + 2E) that a pointer value stands for, or -1 */
static int64_t ptr_count(uint32_t value, uint64_t cons, uint64_t entries) {
  uint64_t off = value & PTR_OFF_MASK;
  uint64_t pos = off + ((value & PTR_WRAP) ? entries : 0);
  if (off >= entries) return -1;
  return (int64_t)(cons + (pos + 2 * entries - cons % (2 * entries)) % (2 * entries));
}

/* An entry whose cycle is known goes ahead of a first entry that reached the
 * log later. In one cycle a refused consumer write goes behind the other
 * error. An entry of unknown cycle (-1) is taken in call order. */
static void stash_log_at(int cause, int source, uint64_t addr, int64_t cycle) {
  int first = !st.log_valid;
  if (st.log_valid && cycle >= 0 && st.log_first_cycle >= 0) {
    first = cycle < st.log_first_cycle ||
            (cycle == st.log_first_cycle && st.log_first_refused && cause != ERR_CONS_REFUSED);
  }
  if (st.log_valid) st.log_over = 1;
  if (first) {
    st.log_valid = 1;
    st.log_info = (uint32_t)cause | ((uint32_t)source << 8) | 0x80000000u;
    st.log_addr = addr;
    st.log_first_cycle = cycle;
    st.log_first_refused = cause == ERR_CONS_REFUSED;
  }
  if (st.log_count < 0x7FFFFFFFu) st.log_count++;
  st.log_causes |= 1u << cause;
  st.log_causes_of[source & (LOG_SOURCES - 1)] |= 1u << cause;
}

static void stash_log(int cause, int source, uint64_t addr) { stash_log_at(cause, source, addr, -1); }

/* Access cycle of the APB write being applied, -1 when not known */
static int64_t apb_write_cycle = -1;

/* An error of another source, in the cycle in which it set its INT_CAUSE bit */
void hly_model_errlog_add(int cause, int source, int64_t addr, int64_t cycle) {
  stash_log_at(cause, source, (uint64_t)addr & 0xFFFFFFFFFFull, cycle);
}

/* Causes logged since the log was cleared, of every source or of one */
int hly_model_stash_log_causes(void) { return (int)st.log_causes; }

int hly_model_stash_log_causes_of(int source) { return (int)st.log_causes_of[source & (LOG_SOURCES - 1)]; }

/* IEEE 802.3 CRC-32, reflected */
static uint32_t crc32_update(uint32_t crc, const uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
  }
  return crc;
}

/* ----------------------------------------------------------------------------
 * Sequence tracker
 * ---------------------------------------------------------------------------- */

/* History and map as one 128-bit vector, history in the low half */
static void track_shift(chan_t *c, uint64_t k) {
  if (k == 0) return;
  if (k >= 128) {
    c->hist = 0;
    c->map = 0;
  } else if (k >= 64) {
    c->hist = c->map >> (k - 64);
    c->map = 0;
  } else {
    c->hist = (c->hist >> k) | (c->map << (64 - k));
    c->map >>= k;
  }
  c->e += (uint32_t)k;
}

static void track_advance(chan_t *c) {
  while (c->map & 1) track_shift(c, 1);
}

static int popcount64(uint64_t v) {
  int n = 0;
  for (; v; v &= v - 1) n++;
  return n;
}

static int track(chan_t *c, uint32_t seq, uint32_t *lost) {
  uint32_t d = seq - c->e;
  *lost = 0;
  if (d < 64) {
    if ((c->map >> d) & 1) return CLASS_DUP;
    c->map |= 1ull << d;
    track_advance(c);
    return CLASS_GOOD;
  }
  if (d >= 0xFFFFFFC0u) {
    int bit = 64 + (int)(int32_t)d;
    return ((c->hist >> bit) & 1) ? CLASS_DUP : CLASS_LATE;
  }
  if (d < 0x80000000u) {
    uint64_t k = (uint64_t)d - 63;
    uint64_t passed = k >= 64 ? c->map : c->map & ((1ull << k) - 1);
    *lost = (uint32_t)(k - (uint64_t)popcount64(passed));
    track_shift(c, k);
    c->map |= 1ull << 63;
    track_advance(c);
    return CLASS_GAP;
  }
  return CLASS_LATE;
}

static void chan_load(chan_t *c) {
  c->e = c->start;
  c->map = 0;
  c->hist = 0;
}

/* ----------------------------------------------------------------------------
 * Ring decision
 * ---------------------------------------------------------------------------- */

static int lowest_hit(const win_regs_t *table, uint32_t mb) {
  for (int w = 0; w < WINDOWS; w++) {
    if (win_hits(&table[w], (uint64_t)mb << 20)) return w;
  }
  return -1;
}

/* The window that holds the whole ring, or -1. While a commit is pending and
 * the ring meets a changed window, the decision waits for the swap, so it is
 * taken under the shadow table. */
static int ring_window(int r, win_t *win) {
  const win_regs_t *table = st.table_set ? st.table : m.active;
  uint32_t first = st.ring[r].base & MB_MASK;
  uint32_t last = (first + (st.ring[r].size & 0xFF) - 1) & MB_MASK;
  int w;
  if (m.commit_pending && !st.table_set) {
    for (int c = 0; c < WINDOWS; c++) {
      if (((m.changed >> c) & 1) &&
          (win_hits(&m.active[c], (uint64_t)first << 20) || win_hits(&m.active[c], (uint64_t)last << 20) ||
           win_hits(&m.shadow[c], (uint64_t)first << 20) || win_hits(&m.shadow[c], (uint64_t)last << 20))) {
        table = m.shadow;
      }
    }
  }
  w = lowest_hit(table, first);
  if (w < 0 || lowest_hit(table, last) != w) return -1;
  *win = win_unpack(&table[w]);
  if (!win->cacheable || win->mode != MODE_RING || win->ring != r) return -1;
  return w;
}

static txn_t *stash_txn(int port, int64_t cycle) {
  txn_t *t = (txn_t *)xcalloc(1, sizeof(txn_t));
  t->handle = ++m.next_handle;
  t->write = 1;
  t->port = LOG_SRC_STASH + port;
  t->t_start = cycle;
  t->t_end = T_OPEN;
  t->refs = 1;
  return t;
}

static void stash_line(txn_t *t, uint64_t la, int seq, const uint8_t *bytes) {
  line_t *l = line_get(la);
  rec_t *r = rec_add(l, t, seq);
  r->cover = ~0ull;
  r->live = ~0ull;
  memcpy(r->val, bytes, LINE_BYTES);

  /* a failed write-back of the line loses these bytes */
  if (wr_err_block(la)) r->wild = ~0ull;
}

/* Lowest enabled ring of the port that maps the channel, or RINGS */
static int ring_of(int port, int channel) {
  int r = 0;
  while (r < RINGS && !((st.ring[r].ctrl & 1) && (int)((st.ring[r].ctrl >> 3) & 1) == port &&
                        ((st.ring[r].ctrl >> (8 + channel)) & 1))) {
    r++;
  }
  return r;
}

/* Whether a burst decided for the ring may not have retired yet, so that
 * its INFLIGHT bit may read 1 */
static int ring_busy(int ring) {
  for (int q = 0; q < STASH_PORTS; q++) {
    const port_t *sp = &st.port[q];
    for (int i = sp->retired; i < sp->count; i++) {
      if (sp->bursts[i].has_ring && sp->bursts[i].ring == ring) return 1;
    }
  }
  return race.on;
}

/* ----------------------------------------------------------------------------
 * Trigger capture
 * ----------------------------------------------------------------------------
 * A capture ring's stored bursts wait in its queue until their place is
 * settled. A burst is settled once no trigger can still make it, or a burst
 * before it, a trigger or end burst: when it is known retired, or when it
 * lies before, on or after the open trigger's burst. Settling places its lines
 * and gives words 7 and 10 of its record. While no trigger is open a burst's
 * lines are also placed at once where it would go without a segment change,
 * so that reads during capture see them, and moved when it settles elsewhere.
 * The trigger burst of a trigger written during traffic is the first stored
 * burst granted after the write, which the ports do not show. It is taken
 * from the records as they are checked (hly_model_cap_seen). */

#define CAP_REGS        0x300u
#define CAP_STRIDE      0x20u
#define CAP_SEGS_MAX    16
#define CAP_MISS        (1u << 21)
#define CAP_LOCK        (1u << 22)
#define REC_WORD_SEG    10

enum { CAP_IDLE, CAP_ARMED, CAP_POST, CAP_CLOSING };

enum { CAPF_STATUS, CAPF_MISSED, CAPF_LINES, CAPF_UNSETTLED, CAPF_UNRESOLVED, CAPF_TRIGGER, CAPF_END, CAPF_LOCKS,
       CAPF_CURSOR };

typedef struct {
  int port;
  int index;
  int lines;
  int gen;
  uint32_t ring_mb;
  uint32_t win_base;
  uint32_t win_remap;
  uint64_t seg_lines;
  uint8_t (*data)[LINE_BYTES];
  txn_t *txn;
  int placed;
  uint32_t where;
} cap_entry_t;

typedef struct {
  /* registers */
  uint32_t ctrl;
  uint32_t post;
  uint32_t missed;
  int size_zero;

  /* enabled as a capture ring, and the segment size of that period */
  int on;
  int gen;
  uint64_t seg_lines;
  uint64_t entries;

  /* settled state, in burst order */
  uint32_t locked;
  int active;
  int reserved;
  int closing;
  int state;
  uint64_t pos;
  uint64_t counted;
  uint32_t prod;
  int end_index;
  int early_lock;
  uint32_t unsure;

  /* open trigger */
  int64_t trig_cycle;
  int trig_port;
  int lo;
  int hi;
  int chosen;
  int next;

  /* results */
  int last_trigger;
  int last_end;
  int locks;

  cap_entry_t *queue;
  int head;
  int count;
  int cap;

  /* latest settled data of every ring line */
  uint8_t (*image)[LINE_BYTES];
  int *owner;
} cap_ring_t;

static cap_ring_t cap[RINGS];
static uint32_t cap_causes;
static char cap_fault[512];

static line_t *line_find(uint64_t la);

static void cap_fail(const char *text) {
  if (!cap_fault[0]) snprintf(cap_fault, sizeof(cap_fault), "%s", text);
}

static void cap_free_queue(cap_ring_t *c, int release) {
  for (int i = c->head; i < c->count; i++) {
    free(c->queue[i].data);
    if (release && c->queue[i].txn) txn_release(c->queue[i].txn);
  }
  c->head = 0;
  c->count = 0;
}

/* Registers and state after reset; lines and transactions are already gone */
static void cap_forget(void) {
  for (int r = 0; r < RINGS; r++) {
    cap_ring_t *c = &cap[r];
    cap_free_queue(c, 0);
    free(c->queue);
    free(c->image);
    free(c->owner);
    memset(c, 0, sizeof(*c));
    c->ctrl = 1;
    c->closing = -1;
    c->end_index = -1;
    c->early_lock = -1;
    c->chosen = -1;
    c->hi = -1;
    c->last_trigger = -1;
    c->last_end = -1;
  }
  cap_causes = 0;
  cap_fault[0] = 0;
}

static uint64_t cap_lines_of(uint32_t size, uint32_t log2) {
  return (ring_entries(size) >> (log2 & 7));
}

static int cap_post_ok(int r, uint32_t post, uint32_t log2) {
  uint64_t lines = cap[r].size_zero ? 0 : cap_lines_of(st.ring[r].size, log2);
  return lines >= 64 && (uint64_t)post <= lines - 64;
}

static int cap_segments(const cap_ring_t *c) { return 1 << (c->ctrl & 7); }

static uint64_t cap_line_la(const cap_entry_t *e, uint64_t offset) {
  uint64_t pa = ((uint64_t)e->ring_mb << 20) + 64 * offset;
  uint64_t tmb = (((pa >> 20) & MB_MASK) - e->win_base + e->win_remap) & MB_MASK;
  return ((tmb << 20) | (pa & 0xFFFFFull)) >> 6;
}

/* Ring offset of line k of a burst whose first line is at `first` */
static uint64_t cap_line_offset(const cap_entry_t *e, uint32_t first, int k) {
  uint64_t seg = first / e->seg_lines;
  return seg * e->seg_lines + (first - seg * e->seg_lines + (uint64_t)k) % e->seg_lines;
}

static void cap_place(cap_entry_t *e, uint32_t first) {
  for (int k = 0; k < e->lines; k++) stash_line(e->txn, cap_line_la(e, cap_line_offset(e, first, k)), k, e->data[k]);
  e->placed = 1;
  e->where = first;
}

static void cap_unplace(cap_entry_t *e) {
  for (int k = 0; k < e->lines; k++) {
    line_t *l = line_find(cap_line_la(e, cap_line_offset(e, e->where, k)));
    rec_t **link;
    if (!l) continue;
    link = &l->recs;
    while (*link && !((*link)->txn == e->txn && (*link)->seq == k && !(*link)->consume)) link = &(*link)->next;
    if (*link) {
      rec_t *gone = *link;
      *link = gone->next;
      l->records--;
      txn_release(gone->txn);
      free(gone);
    }
  }
  e->placed = 0;
}

/* Words 7 and 10 of a capture record, in the model and in its record line */
static void cap_record_words(burst_t *b, txn_t *t, int settled) {
  line_t *l = line_find(b->rec_la);
  rec_t *r;
  if (!l || !t) return;
  for (r = l->recs; r && !(r->txn == t && r->seq == 64); r = r->next) {
  }
  if (!r) return;
  for (int k = 0; k < LINE_BYTES; k++) r->val[k] = (uint8_t)(b->rec[k / 4] >> (8 * (k % 4)));
  if (wr_err_block(b->rec_la)) return;
  if (settled) r->wild &= ~0x00000F00F0000000ull;
  else r->wild |= 0x00000F00F0000000ull;
}

/* RING_PROD and the lock at the retirement of a settled burst */
static void cap_retire(int r, burst_t *b, int index) {
  cap_ring_t *c = &cap[r];
  uint64_t seg_lines = c->seg_lines;
  uint64_t seg = b->offset / seg_lines;
  uint64_t prod_seg = (c->prod & PTR_OFF_MASK) / seg_lines;
  uint64_t next = b->offset - seg * seg_lines + (uint64_t)b->lines;
  if (b->gen != st.ring[r].gen || !c->on) return;
  if (seg != prod_seg) {
    c->prod = (uint32_t)(seg * seg_lines + (uint64_t)b->lines) | (c->prod & PTR_WRAP);
  } else {
    uint32_t wrap = (c->prod & PTR_WRAP) ^ (next >= seg_lines ? PTR_WRAP : 0);
    c->prod = (uint32_t)(seg * seg_lines + next % seg_lines) | wrap;
  }
  if (b->cap_end && index != c->early_lock) {
    c->locked |= 1u << seg;
    if (c->state == CAP_CLOSING) c->state = CAP_IDLE;
    c->closing = -1;
    c->end_index = -1;
    c->locks++;
    cap_causes |= CAP_LOCK;
  }
}

/* Next segment after the active one that is free, or -1 */
static int cap_free_segment(const cap_ring_t *c) {
  int segs = cap_segments(c);
  for (int k = 1; k < segs; k++) {
    int s = (c->active + k) % segs;
    if (!((c->locked >> s) & 1) && s != c->closing) return s;
  }
  return -1;
}

/* Whether burst i of the trigger's port is a stored burst of ring r that
 * could take the open trigger */
static int cap_candidate(int r, int i) {
  const port_t *sp = &st.port[cap[r].trig_port];
  const burst_t *b;
  if (i < 0 || i >= sp->count) return 0;
  b = &sp->bursts[i];
  return b->cap && b->ring == r && b->gen == cap[r].gen;
}

/* The open trigger is tied to a burst when only one candidate is left */
static void cap_resolve(int r) {
  cap_ring_t *c = &cap[r];
  const port_t *sp = &st.port[c->trig_port];
  int first = -1;
  if (c->state != CAP_ARMED || c->chosen >= 0 || c->next) return;
  for (int i = c->lo; i < sp->count && first < 0; i++) {
    if (cap_candidate(r, i)) first = i;
  }
  if (first < 0) c->next = 1;
  else if (first == c->hi) c->chosen = first;
}

static void cap_settle(int r, int force);

/* A capture burst decided: queued, then settled or placed where it would go */
static void cap_decided(int port, int index, const pend_t *p, const win_t *win) {
  burst_t *b = &st.port[port].bursts[index];
  int r = b->ring;
  cap_ring_t *c = &cap[r];
  cap_entry_t *e;
  if (c->count == c->cap) {
    c->cap = c->cap ? 2 * c->cap : 256;
    c->queue = (cap_entry_t *)realloc(c->queue, (size_t)c->cap * sizeof(cap_entry_t));
    if (!c->queue) {
      fprintf(stderr, "hly_model: out of memory\n");
      exit(2);
    }
  }
  e = &c->queue[c->count++];
  memset(e, 0, sizeof(*e));
  e->port = port;
  e->index = index;
  e->lines = b->lines;
  e->gen = b->gen;
  e->ring_mb = st.ring[r].base & MB_MASK;
  e->win_base = win->base;
  e->win_remap = win->remap;
  e->seg_lines = c->seg_lines;
  e->data = (uint8_t (*)[LINE_BYTES])xcalloc((size_t)b->lines, LINE_BYTES);
  memcpy(e->data, p->data, (size_t)b->lines * LINE_BYTES);
  e->txn = b->txn;
  e->txn->refs++;
  cap_record_words(b, e->txn, 0);

  if (c->state == CAP_ARMED && c->chosen < 0 && !c->next && c->hi < 0 && p->t_last > c->trig_cycle) {
    c->hi = index;
  }
  cap_resolve(r);
  cap_settle(r, 0);

  if (c->head < c->count && c->state != CAP_ARMED && c->state != CAP_POST) {
    uint64_t pos = c->pos;
    for (int i = c->head; i < c->count - 1; i++) pos = (pos + (uint64_t)c->queue[i].lines) % c->seg_lines;
    b->offset = (uint32_t)((uint64_t)c->active * c->seg_lines + pos);
    b->rec[7] = b->offset;
    b->rec[REC_WORD_SEG] = (uint32_t)c->active;
    cap_record_words(b, e->txn, 0);
    cap_place(e, b->offset);
  }
}

static void cap_settle(int r, int force) {
  cap_ring_t *c = &cap[r];
  while (c->head < c->count) {
    cap_entry_t *e = &c->queue[c->head];
    burst_t *b = &st.port[e->port].bursts[e->index];
    int trig = 0;
    int end = 0;
    uint32_t first;
    if (c->state == CAP_ARMED) {
      if (c->chosen >= 0) trig = e->index == c->chosen;
      else if (e->index < c->lo) trig = 0;
      else if (c->next) trig = 1;
      else if (!force) break;
    } else if (c->state != CAP_POST && !b->cap_retired && !force) {
      break;
    }

    first = (uint32_t)((uint64_t)c->active * c->seg_lines + c->pos);
    b->offset = first;
    b->rec[7] = first;
    b->rec[REC_WORD_SEG] = (uint32_t)c->active;
    if (trig) {
      b->cap_trig = 1;
      b->rec[REC_WORD_SEG] |= 0x100;
      c->state = CAP_POST;
      c->counted = 0;
      c->chosen = e->index;
      c->last_trigger = e->index;
    }
    if (c->state == CAP_POST) {
      c->counted += (uint64_t)b->lines;
      end = c->counted >= c->post;
    }
    if (end) {
      b->cap_end = 1;
      b->rec[REC_WORD_SEG] |= 0x200;
      c->closing = c->active;
      c->active = c->reserved;
      c->reserved = 0;
      c->state = CAP_CLOSING;
      c->pos = 0;
      c->end_index = e->index;
      c->last_end = e->index;
      c->chosen = -1;
      c->next = 0;
    } else {
      c->pos = (c->pos + (uint64_t)b->lines) % c->seg_lines;
    }

    if (e->placed && e->where != first) cap_unplace(e);
    if (!e->placed) cap_place(e, first);
    if (c->image && e->gen == c->gen) {
      for (int k = 0; k < e->lines; k++) {
        uint64_t off = cap_line_offset(e, first, k);
        memcpy(c->image[off], e->data[k], LINE_BYTES);
        c->owner[off] = e->index;
      }
    }
    b->cap_settled = 1;
    cap_record_words(b, e->txn, 1);
    if (b->cap_retired) cap_retire(r, b, e->index);
    txn_release(e->txn);
    free(e->data);
    c->head++;
  }
  if (c->head == c->count) {
    c->head = 0;
    c->count = 0;
  }
}

/* The RING_CTRL write that sets EN: bursts of the old period settle in it,
 * then the capture state starts again */
static void cap_enable(int r) {
  cap_ring_t *c = &cap[r];
  if (c->state == CAP_ARMED && c->chosen < 0 && !c->next) {
    for (int i = c->head; i < c->count; i++) {
      if (c->queue[i].index >= c->lo) {
        cap_fail("ring enabled while bursts that could hold its trigger have unchecked records");
        break;
      }
    }
  }
  if (c->seg_lines) cap_settle(r, 1);
  c->on = ((st.ring[r].ctrl >> 1) & 3) == 3;
  c->gen = st.ring[r].gen;
  c->entries = ring_entries(st.ring[r].held);
  c->seg_lines = cap_lines_of(st.ring[r].held, c->ctrl);
  c->locked = 0;
  c->active = 0;
  c->reserved = 0;
  c->closing = -1;
  c->state = CAP_IDLE;
  c->pos = 0;
  c->counted = 0;
  c->prod = 0;
  c->end_index = -1;
  c->early_lock = -1;
  c->unsure = 0;
  c->chosen = -1;
  c->next = 0;
  c->hi = -1;
  free(c->image);
  free(c->owner);
  c->image = NULL;
  c->owner = NULL;
  if (c->on) {
    c->image = (uint8_t (*)[LINE_BYTES])xcalloc((size_t)c->entries, LINE_BYTES);
    c->owner = (int *)xcalloc((size_t)c->entries, sizeof(int));
    for (uint64_t k = 0; k < c->entries; k++) c->owner[k] = -1;
  }
}

/* Where the next stored burst goes while no segment change is due */
static uint64_t cap_cursor(int r) {
  const cap_ring_t *c = &cap[r];
  uint64_t pos = c->pos;
  if (!c->seg_lines) return 0;
  for (int i = c->head; i < c->count; i++) pos = (pos + (uint64_t)c->queue[i].lines) % c->seg_lines;
  return (uint64_t)c->active * c->seg_lines + pos;
}

/* RING_CONS of a capture ring is checked against RING_PROD as for the other
 * policies and moves nothing */
static int cap_quiet(int r);

static int cap_cons_write(int r, uint32_t value, uint32_t addr, int outcome) {
  const cap_ring_t *c = &cap[r];
  uint64_t span = 2 * c->entries;
  uint64_t off = value & PTR_OFF_MASK;
  uint64_t pos = off + ((value & PTR_WRAP) ? c->entries : 0);
  uint64_t cons = st.ring[r].cons % span;
  uint64_t prod = (c->prod & PTR_OFF_MASK) + ((c->prod & PTR_WRAP) ? c->entries : 0);
  int taken;
  if (outcome < 0) {
    if (!cap_quiet(r)) return PRED_UNKNOWN;
    taken = off < c->entries && (pos + span - cons) % span <= (prod + span - cons) % span;
  } else {
    taken = outcome == 1 && off < c->entries;
  }
  if (taken) {
    st.ring[r].cons = pos;
    return 0;
  }
  stash_log_at(ERR_CONS_REFUSED, LOG_SRC_REGS, addr, apb_write_cycle < 0 ? -1 : apb_write_cycle + 2);
  return 1;
}

static int cap_quiet(int r) {
  const cap_ring_t *c = &cap[r];
  return stash_quiet() && c->head == c->count && !(c->state == CAP_ARMED && c->chosen < 0 && !c->next);
}

static uint32_t cap_status(int r) {
  const cap_ring_t *c = &cap[r];
  uint32_t v = c->locked & 0xFFFFu;
  v |= (uint32_t)(c->active & 15) << 16;
  if (c->state == CAP_ARMED || c->state == CAP_POST) v |= (uint32_t)(c->reserved & 15) << 20;
  if (c->state == CAP_CLOSING && c->closing >= 0) v |= (uint32_t)(c->closing & 15) << 24;
  v |= (uint32_t)c->state << 28;
  return v;
}

/* A CAP_TRIGGER write; `outcome` as for cons_write */
static int cap_trigger(int r, int outcome) {
  cap_ring_t *c = &cap[r];
  const ring_t *ring = &st.ring[r];
  int accept;
  if (c->state == CAP_CLOSING) {
    /* The end burst may have retired before the write, or not */
    cap_ring_t after = *c;
    after.locked |= 1u << after.closing;
    after.closing = -1;
    if (cap_free_segment(&after) >= 0) {
      if (outcome < 0) return PRED_UNKNOWN;
      if (outcome == 1) {
        c->locked = after.locked;
        c->closing = -1;
        c->state = CAP_IDLE;
        c->early_lock = c->end_index;
        c->end_index = -1;
        c->locks++;
        cap_causes |= CAP_LOCK;
      }
    }
  } else if (c->state == CAP_ARMED && c->chosen < 0 && !c->next) {
    /* An unresolved trigger may have run to its lock */
    if (outcome < 0) return PRED_UNKNOWN;
    if (outcome == 1) cap_fail("trigger accepted while the ring's previous trigger burst is unresolved");
  }
  accept = (ring->ctrl & 1) && ((ring->ctrl >> 1) & 3) == 3 && c->on && c->state == CAP_IDLE &&
           cap_free_segment(c) >= 0;
  if (outcome == 1 && !accept) cap_fail("trigger accepted where the model refuses it");
  if (!accept) {
    if (c->missed != 0xFFFFFFFFu) c->missed++;
    cap_causes |= CAP_MISS;
    return 1;
  }
  {
    const port_t *sp = &st.port[(ring->ctrl >> 3) & 1];
    c->reserved = cap_free_segment(c);
    c->state = CAP_ARMED;
    c->trig_cycle = apb_write_cycle;
    c->trig_port = (int)((ring->ctrl >> 3) & 1);
    c->lo = sp->rec_first + (int)sp->rec_vis;
    if (c->early_lock >= c->lo) c->lo = c->early_lock + 1;
    c->hi = -1;
    c->chosen = -1;
    c->next = 0;
    for (int i = c->lo; i < sp->count && c->hi < 0; i++) {
      if (cap_candidate(r, i) && sp->bursts[i].t_last > c->trig_cycle) c->hi = i;
    }
    cap_resolve(r);
    cap_settle(r, 0);
  }
  return 0;
}

/* Capture registers of ring r; -1 where the outcome is not predicted */
static int cap_reg_write(uint32_t a, uint32_t d, int strb, int outcome) {
  int r = (int)((a - CAP_REGS) / CAP_STRIDE);
  cap_ring_t *c = &cap[r];
  int enabled = st.ring[r].ctrl & 1;
  switch ((a - CAP_REGS) % CAP_STRIDE) {
    case 0x00: {
      uint32_t next = merge_strb(c->ctrl, d, strb) & 7u;
      if (enabled || next < 1 || next > 4) return 1;
      c->ctrl = next;
      return 0;
    }
    case 0x04: {
      uint32_t next = merge_strb(c->post, d, strb) & PTR_OFF_MASK;
      if (enabled || !cap_post_ok(r, next, c->ctrl)) return 1;
      c->post = next;
      return 0;
    }
    case 0x08:
      if (!(strb & 1) || !(d & 1)) return 0;
      return cap_trigger(r, outcome);
    case 0x0C: {
      uint32_t mask = merge_strb(0, d, strb) & 0xFFFFu & (uint32_t)((1u << cap_segments(c)) - 1);
      if (c->state == CAP_CLOSING && c->closing >= 0 && ((mask >> c->closing) & 1)) c->unsure |= 1u << c->closing;
      c->locked &= ~mask;
      return 0;
    }
    default: return 1;
  }
}

static int cap_reg_read(uint32_t a, uint32_t *d) {
  int r = (int)((a - CAP_REGS) / CAP_STRIDE);
  const cap_ring_t *c = &cap[r];
  switch ((a - CAP_REGS) % CAP_STRIDE) {
    case 0x00: *d = c->ctrl; return 1;
    case 0x04: *d = c->post; return 1;
    case 0x08:
    case 0x0C: *d = 0; return 1;
    case 0x10: *d = cap_status(r); return cap_quiet(r) && !c->unsure;
    case 0x14: *d = c->missed; return 1;
    default: return 0;
  }
}

/* Every ring with a queue tries to settle after retirements */
static void cap_settle_all(void) {
  for (int r = 0; r < RINGS; r++) {
    if (cap[r].count > cap[r].head) cap_settle(r, 0);
  }
}

/* The record of burst `index` as read back. A trigger flag ties the open
 * trigger to the burst when it may take it, and a missing flag rules the
 * burst out. 0 when the record is settled, 2 while it is not, 1 on a fault. */
int hly_model_cap_seen(int port, int index, const uint32_t *rec) {
  port_t *sp = &st.port[port & 1];
  burst_t *b;
  int flagged = (rec[REC_WORD_SEG] >> 8) & 1;
  if (cap_fault[0]) {
    snprintf(m.msg, sizeof(m.msg), "capture: %s", cap_fault);
    return 1;
  }
  if (index < 0 || index >= sp->count) return 0;
  b = &sp->bursts[index];
  if (b->cap && !b->cap_settled) {
    int r = b->ring;
    cap_ring_t *c = &cap[r];
    int open = c->state == CAP_ARMED && c->chosen < 0 && !c->next && c->trig_port == (port & 1) &&
               cap_candidate(r, index) && index >= c->lo;
    if (flagged) {
      if (!open || (c->hi >= 0 && index > c->hi)) {
        snprintf(m.msg, sizeof(m.msg),
                 "port %d burst %d: trigger flag on a burst that cannot take a trigger of ring %d "
                 "(candidates from %d to %d)", port & 1, index, r, c->lo, c->hi);
        return 1;
      }
      c->chosen = index;
    } else if (open) {
      int earlier = 0;
      if (index == c->hi) {
        snprintf(m.msg, sizeof(m.msg),
                 "port %d burst %d: no trigger flag, but it is ring %d's first stored burst whose last "
                 "beat came after the trigger write of cycle %lld", port & 1, index, r, (long long)c->trig_cycle);
        return 1;
      }
      for (int i = c->lo; i < index && !earlier; i++) earlier = cap_candidate(r, i);
      if (!earlier) c->lo = index + 1;
      cap_resolve(r);
    }
    cap_settle(r, 0);
    if (!b->cap_settled) return 2;
  }
  if (flagged && !(b->cap && b->cap_trig)) {
    snprintf(m.msg, sizeof(m.msg), "port %d burst %d: trigger flag on a burst that is not a trigger burst",
             port & 1, index);
    return 1;
  }
  if (rec[REC_WORD_SEG] != b->rec[REC_WORD_SEG]) {
    snprintf(m.msg, sizeof(m.msg), "port %d burst %d: record word 10 0x%08x, expected 0x%08x", port & 1, index,
             rec[REC_WORD_SEG], b->rec[REC_WORD_SEG]);
    return 1;
  }
  return 0;
}

int hly_model_cap_causes(void) { return (int)cap_causes; }

int64_t hly_model_cap_ring(int ring, int which) {
  const cap_ring_t *c = &cap[ring & 7];
  switch (which) {
    case CAPF_STATUS: return cap_status(ring & 7);
    case CAPF_MISSED: return c->missed;
    case CAPF_LINES: return (int64_t)c->seg_lines;
    case CAPF_UNSETTLED: return c->count - c->head;
    case CAPF_UNRESOLVED: return c->state == CAP_ARMED && c->chosen < 0 && !c->next;
    case CAPF_TRIGGER: return c->last_trigger;
    case CAPF_END: return c->last_end;
    case CAPF_LOCKS: return c->locks;
    case CAPF_CURSOR: return (int64_t)((uint64_t)c->active * c->seg_lines + c->pos);
    default: return -1;
  }
}

/* Settled content of a capture ring's line: the burst that wrote it last, or
 * -1 when no burst of the enabled period has */
int hly_model_cap_line(int ring, int offset, uint32_t *data) {
  const cap_ring_t *c = &cap[ring & 7];
  memset(data, 0, LINE_BYTES);
  if (!c->image || offset < 0 || (uint64_t)offset >= c->entries) return -1;
  for (int k = 0; k < LINE_BYTES; k++) data[k / 4] |= (uint32_t)c->image[offset][k] << (8 * (k % 4));
  return c->owner[offset];
}

/* CAP_STATUS as read: a LOCKED bit freed while its segment was closing is
 * taken from the read, the rest is compared. 0 when it matches. */
int hly_model_cap_status_seen(int ring, int value) {
  cap_ring_t *c = &cap[ring & 7];
  uint32_t expected;
  if (cap_fault[0]) {
    snprintf(m.msg, sizeof(m.msg), "capture: %s", cap_fault);
    return 1;
  }
  if (!cap_quiet(ring & 7)) return 0;
  if (c->unsure && c->state == CAP_IDLE) {
    c->locked = (c->locked & ~c->unsure) | ((uint32_t)value & c->unsure);
    c->unsure = 0;
  }
  expected = cap_status(ring & 7);
  if ((uint32_t)value != expected) {
    snprintf(m.msg, sizeof(m.msg), "ring %d CAP_STATUS 0x%08x, expected 0x%08x", ring & 7, (uint32_t)value,
             expected);
    return 1;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Bursts
 * ---------------------------------------------------------------------------- */

void hly_model_stash_on(int on) { st.on = on; }

void hly_model_stash_port_beat(int port, const uint32_t *data, int64_t keep) {
  port_t *sp = &st.port[port & 1];
  if (sp->beats < CRC_BEATS) {
    for (int k = 0; k < LINE_BYTES; k++) sp->data[sp->beats][k] = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
  }
  if (keep != -1) sp->partial = 1;
  if (sp->beats < MAX_STASH_BEATS) sp->beats++;
}

void hly_model_stash_beat(const uint32_t *data, int64_t keep) { hly_model_stash_port_beat(0, data, keep); }

/* Classification, ring decision and record of one received burst. Without
 * `commit` no line reaches the line model, for trial replays of a race. */
static int stash_decide(int port, const pend_t *p, int commit) {
  port_t *sp = &st.port[port];
  burst_t *b;
  chan_t *c;
  uint32_t length;
  int len_ok;
  int declared;
  int crc_beats;
  int index;
  win_t capture_win = {0};
  uint32_t crc = 0xFFFFFFFFu;

  if (sp->count == sp->cap) {
    sp->cap = sp->cap ? 2 * sp->cap : 4096;
    sp->bursts = (burst_t *)realloc(sp->bursts, (size_t)sp->cap * sizeof(burst_t));
    if (!sp->bursts) {
      fprintf(stderr, "hly_model: out of memory\n");
      exit(2);
    }
  }
  b = &sp->bursts[sp->count];
  memset(b, 0, sizeof(*b));
  memcpy(b->hdr, p->hdr, sizeof(b->hdr));
  b->t_last = p->t_last;
  if (p->t_last > m.now) m.now = p->t_last;

  /* Header, beats and CRC */
  length = b->hdr[4] & 0x1FFF;
  b->channel = (int)((b->hdr[4] >> 13) & 7);
  c = &st.ch[PORT_CHANNELS * port + b->channel];
  len_ok = length % 64 == 0 && length >= 64 && length <= 4096;
  declared = len_ok ? (int)(length / 64) : CRC_BEATS;
  crc_beats = p->beats < declared ? p->beats : declared;
  if (p->crc_valid) {
    crc = p->crc;
  } else {
    for (int beat = 0; beat < crc_beats; beat++) crc = crc32_update(crc, p->data[beat], LINE_BYTES);
    crc = ~crc;
    ((pend_t *)p)->crc = crc;
    ((pend_t *)p)->crc_valid = 1;
  }

  /* Class: the first fault, else the tracker */
  if ((b->hdr[4] >> 16) != 0 || !len_ok || !(c->ctrl & 1)) b->reason = DROP_HEADER;
  else if (p->partial) b->reason = DROP_PARTIAL;
  else if (p->beats < declared) b->reason = DROP_TRUNC;
  else if (p->beats > declared) b->reason = DROP_OVERLONG;
  else if (crc != b->hdr[3]) b->reason = DROP_CRC;
  if (p->partial || (len_ok && p->beats != declared)) stash_log(ERR_STASH_PROTO, log_source(port), 0);
  if (b->reason != DROP_NONE) {
    b->cls = CLASS_CORRUPT;
  } else {
    b->cls = track(c, b->hdr[0], &b->lost);
    if (b->cls == CLASS_LATE) b->reason = DROP_LATE;
    if (b->cls == CLASS_DUP) b->reason = DROP_DUP;
  }
  c->count[b->cls]++;

  /* Ring decision of good and gap bursts */
  b->txn = commit ? stash_txn(port, p->t_last) : NULL;
  if (b->cls == CLASS_GOOD || b->cls == CLASS_GAP) {
    int r = ring_of(port, b->channel);
    if (r == RINGS) {
      b->reason = DROP_NO_RING;
    } else {
      ring_t *ring = &st.ring[r];
      uint64_t entries = ring_entries(ring->size);
      uint64_t free_lines = entries - (ring->resv - ring->cons);
      win_t win;
      b->ring = r;
      b->has_ring = 1;
      b->lines = (int)(length / 64);
      if (ring_window(r, &win) < 0) {
        b->reason = DROP_NO_WIN;
        stash_log(ERR_STASH_NOWIN, log_source(port),
                  ((uint64_t)(ring->base & MB_MASK) << 20) +
                      64 * (cap[r].on ? cap_cursor(r) : ring->resv % entries));
      } else if (cap[r].on) {
        b->stored = 1;
        b->gen = ring->gen;
        b->offset = (uint32_t)cap_cursor(r);
        b->cap = commit && !race.on;
        if (!b->cap) race.bad = "a burst into a capture ring inside the episode";
        capture_win = win;
      } else if ((uint64_t)b->lines > free_lines && ((ring->ctrl >> 1) & 3) >= 2) {
        b->reason = DROP_FULL;
        ring->loss += (uint64_t)b->lines;
      } else {
        if ((uint64_t)b->lines > free_lines && ((ring->ctrl >> 1) & 3) == 1) {
          b->moved = 1;
          ring->cons += (uint64_t)b->lines - free_lines;
          ring->loss += (uint64_t)b->lines - free_lines;
        }
        b->stored = 1;
        b->gen = ring->gen;
        b->offset = (uint32_t)(ring->resv % entries);
        for (int k = 0; k < b->lines; k++) {
          uint64_t pa = ((uint64_t)(ring->base & MB_MASK) << 20) + 64 * ((ring->resv + (uint64_t)k) % entries);
          uint64_t tmb = (((pa >> 20) & MB_MASK) - win.base + win.remap) & MB_MASK;
          if (k == 0) b->first_mb = (uint32_t)tmb;
          if (commit) stash_line(b->txn, ((tmb << 20) | (pa & 0xFFFFFull)) >> 6, k, p->data[k]);
        }
        ring->resv += (uint64_t)b->lines;
      }
    }
  }

  /* Record, with the channel number of the block */
  b->rec[0] = b->hdr[0];
  b->rec[1] = (uint32_t)(PORT_CHANNELS * port + b->channel) | ((uint32_t)b->cls << 4) |
              ((uint32_t)b->reason << 8) | ((uint32_t)b->ring << 16);
  b->rec[2] = b->hdr[1];
  b->rec[3] = b->hdr[2];
  b->rec[4] = length;
  b->rec[5] = 64u * (uint32_t)p->beats;
  b->rec[6] = b->lost;
  b->rec[7] = b->offset;
  b->rec[8] = b->hdr[3];
  b->rec[9] = crc;
  b->rec_la = (((uint64_t)(sp->rec_base & MB_MASK) << 20) >> 6) + sp->rec_resv % ring_entries(sp->rec_size);
  b->rec_gen = sp->rec_gen;
  sp->rec_resv++;
  if (commit) {
    uint8_t bytes[LINE_BYTES];
    for (int k = 0; k < LINE_BYTES; k++) bytes[k] = (uint8_t)(b->rec[k / 4] >> (8 * (k % 4)));
    stash_line(b->txn, b->rec_la, 64, bytes);
  }

  index = sp->count++;
  if (b->cap) cap_decided(port, index, p, &capture_win);
  return index;
}

int hly_model_stash_port_end(int port, const uint32_t *user, int64_t cycle) {
  port_t *sp = &st.port[port & 1];
  pend_t *p;

  /* Race episodes follow port 0 alone */
  if (race.on && port != 0) race.bad = "a burst of stash port 1 inside the episode";
  p = race.on && port == 0 ? race_pend_slot() : &stash_rx[port & 1];
  memcpy(p->hdr, user, sizeof(p->hdr));
  memcpy(p->data, sp->data, sizeof(p->data));
  p->beats = sp->beats;
  p->partial = sp->partial;
  p->t_last = cycle;
  p->t_first = -1;
  p->crc_valid = 0;
  sp->beats = 0;
  sp->partial = 0;
  if (race.on && port == 0) return race.base + race.npend++;
  return stash_decide(port & 1, p, 1);
}

int hly_model_stash_end(const uint32_t *user, int64_t cycle) { return hly_model_stash_port_end(0, user, cycle); }

void hly_model_stash_port_record(int port, int index, uint32_t *rec) {
  const port_t *sp = &st.port[port & 1];
  memset(rec, 0, 64);
  if (race.on && port == 0) return;
  if (index >= 0 && index < sp->count) memcpy(rec, sp->bursts[index].rec, 64);
}

void hly_model_stash_record(int index, uint32_t *rec) { hly_model_stash_port_record(0, index, rec); }

/* Record slot of burst k of the episode, once the record ring's cut is known */
static int64_t race_record_la(int k) {
  if (race.rec_enabled && race.rec_cut >= 0 && k >= race.rec_cut) {
    return (int64_t)((((uint64_t)(race.rec_new_base & MB_MASK) << 20) >> 6) +
                     (uint64_t)(k - race.rec_cut) % ring_entries(race.rec_new_size));
  }
  return (int64_t)((((uint64_t)(race.s0.port[0].rec_base & MB_MASK) << 20) >> 6) +
                   (race.s0.port[0].rec_resv + (uint64_t)k) % ring_entries(race.s0.port[0].rec_size));
}

int64_t hly_model_stash_port_record_la(int port, int index) {
  const port_t *sp = &st.port[port & 1];
  if (race.on && port == 0 && index >= race.base && index < race.base + race.npend) {
    return race_record_la(index - race.base);
  }
  if (index < 0 || index >= sp->count) return -1;
  return (int64_t)sp->bursts[index].rec_la;
}

int64_t hly_model_stash_record_la(int index) { return hly_model_stash_port_record_la(0, index); }

int hly_model_stash_port_field(int port, int index, int which) {
  const port_t *sp = &st.port[port & 1];
  const burst_t *b;
  if ((race.on && port == 0) || index < 0 || index >= sp->count) return -1;
  b = &sp->bursts[index];
  switch (which) {
    case FIELD_CLASS: return b->cls;
    case FIELD_REASON: return b->reason;
    case FIELD_RING: return b->ring;
    case FIELD_OFFSET: return (int)b->offset;
    case FIELD_LINES: return b->lines;
    case FIELD_LOST: return (int)b->lost;
    case FIELD_STORED: return b->stored;
    case FIELD_CHANNEL: return PORT_CHANNELS * (port & 1) + b->channel;
    case FIELD_SEQ: return (int)b->hdr[0];
    default: return -1;
  }
}

int hly_model_stash_field(int index, int which) { return hly_model_stash_port_field(0, index, which); }

int hly_model_stash_port_count(int port) {
  if (race.on && port == 0) return race.base + race.npend;
  return st.port[port & 1].count;
}

int hly_model_stash_count(void) { return hly_model_stash_port_count(0); }

int hly_model_stash_port_retired_count(int port) {
  if (race.on && port == 0) return race.base + race.known_retired;
  return st.port[port & 1].retired;
}

int hly_model_stash_retired_count(void) { return hly_model_stash_port_retired_count(0); }

/* REC_PROD inside a race episode only dates the retirements */
static int race_retired(int rec_prod, int64_t cycle) {
  uint64_t entries = ring_entries(race.s0.port[0].rec_size);
  uint64_t target = race.s0.port[0].rec_vis + (uint64_t)race.known_retired;
  uint64_t last = race.s0.port[0].rec_resv + (uint64_t)race.npend;

  /* After an enable REC_PROD counts the bursts from the cut on. Those before
   * it retire unseen, but all of them before the first one after it. */
  if (race.rec_enabled) {
    uint64_t fresh = 0;
    uint64_t sent;
    if (race.rec_cut < 0) return 0;
    entries = ring_entries(race.rec_new_size);
    sent = (uint64_t)(race.npend - race.rec_cut);
    while (ptr_value(fresh, entries) != (uint32_t)rec_prod && fresh < sent) fresh++;
    if (ptr_value(fresh, entries) != (uint32_t)rec_prod) {
      snprintf(m.msg, sizeof(m.msg), "REC_PROD 0x%08x after the record ring's enable is past the %d records sent",
               (uint32_t)rec_prod, (int)sent);
      return 1;
    }
    if (fresh > 0) {
      while (race.known_retired < race.rec_cut + (int)fresh) race.retire_cycle[race.known_retired++] = cycle;
    }
    return 0;
  }

  while (ptr_value(target, entries) != (uint32_t)rec_prod && target < last) target++;
  if (ptr_value(target, entries) != (uint32_t)rec_prod) {
    snprintf(m.msg, sizeof(m.msg), "REC_PROD 0x%08x is outside the records sent (0x%08x to 0x%08x)",
             (uint32_t)rec_prod, ptr_value(race.s0.port[0].rec_vis + (uint64_t)race.known_retired, entries),
             ptr_value(last, entries));
    return 1;
  }
  while (race.s0.port[0].rec_vis + (uint64_t)race.known_retired < target) {
    race.retire_cycle[race.known_retired++] = cycle;
  }
  return 0;
}

/* REC_PROD of a port as read at `cycle`: every burst it passes has retired */
int hly_model_stash_port_retired(int port, int rec_prod, int64_t cycle) {
  port_t *sp = &st.port[port & 1];
  uint64_t entries = ring_entries(sp->rec_size);
  uint64_t target = sp->rec_vis;
  if (race.on && port == 0) return race_retired(rec_prod, cycle);
  if (cycle > m.now) m.now = cycle;
  while (ptr_value(target, entries) != (uint32_t)rec_prod && target < sp->rec_resv) target++;
  if (ptr_value(target, entries) != (uint32_t)rec_prod) {
    snprintf(m.msg, sizeof(m.msg),
             "port %d REC_PROD 0x%08x is outside the records sent (0x%08x to 0x%08x)", port & 1,
             (uint32_t)rec_prod, ptr_value(sp->rec_vis, entries), ptr_value(sp->rec_resv, entries));
    return 1;
  }
  while (sp->rec_vis < target) {
    int index = sp->rec_first + (int)sp->rec_vis;
    burst_t *b = &sp->bursts[index];
    if (b->cap) {
      b->cap_retired = 1;
      if (b->cap_settled) cap_retire(b->ring, b, index);
    } else if (b->stored && b->gen == st.ring[b->ring].gen) {
      st.ring[b->ring].vis += (uint64_t)b->lines;
    }
    if (b->txn) {
      b->txn->t_end = cycle;
      b->txn->done = 1;
      txn_release(b->txn);
      b->txn = NULL;
    }
    sp->rec_vis++;
    sp->retired++;
  }
  cap_settle_all();
  return 0;
}

int hly_model_stash_retired(int rec_prod, int64_t cycle) { return hly_model_stash_port_retired(0, rec_prod, cycle); }

int hly_model_stash_errlog(int which) {
  switch (which) {
    case 0: return (int)(st.log_valid ? st.log_info : 0);
    case 1: return (int)(uint32_t)st.log_addr;
    case 2: return (int)((st.log_addr >> 32) & 0xFF);
    default: return (int)(st.log_count | (st.log_over ? 0x80000000u : 0));
  }
}

int64_t hly_model_stash_ring(int ring, int which) {
  const ring_t *r = &st.ring[ring & 7];
  uint64_t entries = ring_entries(r->held);
  if (cap[ring & 7].on && which <= 1) return which == 0 ? (int64_t)cap_cursor(ring & 7) : cap[ring & 7].prod;
  switch (which) {
    case 0: return ptr_value(r->resv, entries);
    case 1: return ptr_value(r->vis, entries);
    case 2: return ptr_value(r->cons, entries);
    case 3: return (int64_t)r->loss;
    case 4: return (int64_t)(r->resv - r->cons);
    default: return (int64_t)entries;
  }
}

int64_t hly_model_stash_class(int channel, int cls) {
  return (int64_t)st.ch[channel & (CHANNELS - 1)].count[cls < 0 || cls >= CLASSES ? 0 : cls];
}

int hly_model_stash_expect(int channel) { return (int)st.ch[channel & (CHANNELS - 1)].e; }

/* ----------------------------------------------------------------------------
 * Registers
 * ---------------------------------------------------------------------------- */

/* A write to a control register of an enabled ring is taken only when it
 * clears EN and nothing else. Rewriting the same value is left open. */
static int ctrl_write(uint32_t *ctrl, uint32_t next, int *enabled) {
  *enabled = 0;
  if (*ctrl & 1) {
    if (next == (*ctrl & ~1u)) {
      *ctrl = next;
      return 0;
    }
    return next == *ctrl ? -1 : 1;
  }
  *ctrl = next;
  *enabled = next & 1;
  return 0;
}

/* A consumer pointer write: taken, refused, or PRED_UNKNOWN while a producer
 * pointer that bounds it may still move. `outcome` is -1 to predict, 1 when
 * the write was seen taken and 2 when it was seen refused. */
static int cons_write(uint64_t *cons, uint64_t vis, uint64_t resv, uint64_t entries, uint32_t value,
                      uint32_t addr, int outcome) {
  int64_t target = ptr_count(value, *cons, entries);
  int taken;
  if (outcome < 0) {
    if (target >= 0 && (uint64_t)target <= vis) taken = 1;
    else if (target < 0 || (uint64_t)target > resv) taken = 0;
    else return PRED_UNKNOWN;
  } else {
    taken = outcome == 1 && target >= 0;
  }
  if (taken) {
    *cons = (uint64_t)target;
    return 0;
  }
  stash_log_at(ERR_CONS_REFUSED, LOG_SRC_REGS, addr, apb_write_cycle < 0 ? -1 : apb_write_cycle + 2);
  return 1;
}

static int stash_reg_write(uint32_t a, uint32_t d, int strb, int outcome) {
  int enabled;
  if (a >= CAP_REGS && a < 0x400) return cap_reg_write(a, d, strb, outcome);
  if (a == 0x020) {
    cap_causes &= ~merge_strb(0, d, strb);
    return -1;
  }
  if (a == 0x03C) {
    st.log_valid = 0;
    st.log_addr = 0;
    st.log_count = 0;
    st.log_over = 0;
    st.log_causes = 0;
    memset(st.log_causes_of, 0, sizeof(st.log_causes_of));
    return 0;
  }
  if (a == 0x800) {
    if ((strb & 1) && (d & 1)) {
      for (int r = 0; r < RINGS; r++) st.loss_snap[r] = st.ring[r].loss;
      for (int c = 0; c < CHANNELS; c++) memcpy(st.class_snap[c], st.ch[c].count, sizeof(st.class_snap[c]));
      st.snap_exact = stash_quiet();
    }
    return 0;
  }
  if (a >= 0x400 && a < 0x500) {
    ring_t *r = &st.ring[(a - 0x400) >> 5];
    uint32_t reg = a & 0x1F;
    uint64_t entries = ring_entries(r->held);
    switch (reg) {
      case 0x00: {
        uint32_t next = merge_strb(r->ctrl, d, strb) & RING_CTRL_MASK;
        int ring = (int)((a - 0x400) >> 5);
        int verdict;

        /* A capture ring is not enabled with a CAP_POST beyond its segment */
        if (!(r->ctrl & 1) && (next & 1) && ((next >> 1) & 3) == 3 && !cap_post_ok(ring, cap[ring].post, cap[ring].ctrl)) {
          return 1;
        }

        /* A new owner is refused while bursts of the old one are in flight */
        if (!(r->ctrl & 1) && ((next ^ r->ctrl) & RING_CTRL_PORT)) {
          if (outcome == 2) return 1;
          if (outcome < 0 && ring_busy((int)((a - 0x400) >> 5))) return PRED_UNKNOWN;
        }
        verdict = ctrl_write(&r->ctrl, next, &enabled);
        if (enabled) {
          r->resv = 0;
          r->vis = 0;
          r->cons = 0;
          r->gen++;
          r->held = r->size;
          cap_enable(ring);
        }
        return verdict;
      }
      case 0x04:
        if (r->ctrl & 1) return 1;
        r->base = merge_strb(r->base, d, strb) & MB_MASK;
        return 0;
      case 0x08: {
        uint32_t next = merge_strb(r->size, d, strb) & 0xFF;
        if (r->ctrl & 1) return 1;
        cap[(a - 0x400) >> 5].size_zero = next == 0;
        if (next == 0) return -1;
        r->size = next;
        return 0;
      }
      case 0x10:
        if (cap[(a - 0x400) >> 5].on) {
          return cap_cons_write((int)((a - 0x400) >> 5), merge_strb(ptr_value(r->cons, entries), d, strb), a,
                                outcome);
        }
        return cons_write(&r->cons, r->vis, r->resv, entries, merge_strb(ptr_value(r->cons, entries), d, strb),
                          a, outcome);
      case 0x14: r->wmark = merge_strb(r->wmark, d, strb) & PTR_OFF_MASK; return 0;
      default: return 1;
    }
  }
  if (a >= REC_REGS && a < 0x600) {
    int port = (int)((a - REC_REGS) / REC_STRIDE);
    uint32_t reg = (a - REC_REGS) % REC_STRIDE;
    port_t *sp = &st.port[port & 1];
    uint64_t entries = ring_entries(sp->rec_size);
    if (port >= STASH_PORTS) return 1;
    switch (reg) {
      case 0x00: {
        int verdict = ctrl_write(&sp->rec_ctrl, merge_strb(sp->rec_ctrl, d, strb) & 0xE1u, &enabled);
        if (enabled) {
          sp->rec_resv = 0;
          sp->rec_vis = 0;
          sp->rec_cons = 0;
          sp->rec_first = sp->count;
          sp->rec_gen++;
        }
        return verdict;
      }
      case 0x04:
        if (sp->rec_ctrl & 1) return 1;
        sp->rec_base = merge_strb(sp->rec_base, d, strb) & MB_MASK;
        return 0;
      case 0x08: {
        uint32_t next = merge_strb(sp->rec_size, d, strb) & 0xFF;
        if (sp->rec_ctrl & 1) return 1;
        if (next == 0) return -1;
        sp->rec_size = next;
        return 0;
      }
      case 0x10:
        return cons_write(&sp->rec_cons, sp->rec_vis, sp->rec_resv, entries,
                          merge_strb(ptr_value(sp->rec_cons, entries), d, strb), a, outcome);
      case 0x14: sp->rec_wmark = merge_strb(sp->rec_wmark, d, strb) & PTR_OFF_MASK; return 0;
      default: return 1;
    }
  }
  if (a >= 0x600 && a < 0x700) {
    chan_t *c = &st.ch[(a - 0x600) >> 4];
    switch (a & 0xF) {
      case 0x0: {
        uint32_t next = merge_strb(c->ctrl, d, strb);
        int rising = (next & 1) && !(c->ctrl & 1);
        if ((next & 2) || rising) chan_load(c);
        c->ctrl = next & 1;
        return 0;
      }
      case 0x4: c->start = merge_strb(c->start, d, strb); return 0;
      default: return 1;
    }
  }
  if ((a >= CH_CLASS_LO && a < CH_CLASS_LO + 0x200) || (a >= CH_CLASS_HI && a < CH_CLASS_HI + 0x200)) return 1;
  return -1;
}

static int64_t race_write_cycle;
static int race_snapshot;

/* A commit inside an episode: the ring decision takes the shadow table at its cut */
static void race_commit_written(int64_t cycle) {
  race_ev_t *e;
  if (!race.on) return;
  e = race_event(STAGE_DEC, 0x00C, 0, cycle);
  e->commit = 1;
  memcpy(e->table, m.shadow, sizeof(e->table));
}

/* Inside a race episode the registers change at once, for the responses and
 * reads, and each write that steers bursts is logged for the replay */
static int race_reg_write(uint32_t a, uint32_t d, int strb, int64_t cycle) {
  int verdict;
  race_write_cycle = cycle;
  if (a == 0x800) race_snapshot = 1;
  if (a == 0x500 || a == 0x504 || a == 0x508) {
    port_t *sp = &st.port[0];
    uint32_t old_ctrl = sp->rec_ctrl;
    race_ev_t *e;
    if (strb != 0xF) race.bad = "record ring written with partial strobes inside the episode";
    verdict = stash_reg_write(a, d, strb, -1);
    if (verdict != 0) return verdict;
    if (a == 0x500) {
      e = race_event(STAGE_DEC, a, sp->rec_ctrl, cycle);
      e->rising = !(old_ctrl & 1) && (sp->rec_ctrl & 1);
      if (e->rising) {
        if (race.rec_enabled) race.bad = "record ring enabled twice inside the episode";
        race.rec_enabled = 1;
        race.rec_new_base = sp->rec_base;
        race.rec_new_size = sp->rec_size;
      }
    } else {
      race_event(STAGE_DEC, a, a == 0x504 ? sp->rec_base : sp->rec_size, cycle);
    }
    return 0;
  }
  if (a >= 0x500 && a < 0x600) race.bad = "record ring pointer or watermark written inside the episode";
  if (a >= 0x680 && a < 0x700) race.bad = "channel of stash port 1 written inside the episode";
  if (a == 0x03C) {
    race_event(STAGE_DEC, a, d, cycle);
    return stash_reg_write(a, d, strb, -1);
  }
  if ((a >= 0x400 && a < 0x500) || (a >= 0x600 && a < 0x680)) {
    if (strb != 0xF) race.bad = "stash register written with partial strobes inside the episode";
  }
  if (a >= 0x400 && a < 0x500) {
    ring_t *r = &st.ring[(a - 0x400) >> 5];
    uint32_t old_ctrl = r->ctrl;
    race_ev_t *e;
    if ((a & 0x1F) == 0x10) return PRED_UNKNOWN;
    verdict = stash_reg_write(a, d, strb, -1);
    if (verdict != 0 || (a & 0x1F) > 0x14) return verdict;
    switch (a & 0x1F) {
      case 0x00: e = race_event(STAGE_DEC, a, r->ctrl, cycle); e->rising = !(old_ctrl & 1) && (r->ctrl & 1); break;
      case 0x04: race_event(STAGE_DEC, a, r->base, cycle); break;
      case 0x08: race_event(STAGE_DEC, a, r->size, cycle); break;
      default: race_event(STAGE_DEC, a, r->wmark, cycle); break;
    }
    return verdict;
  }
  if (a >= 0x600 && a < 0x680 && (a & 0xF) == 0) {
    chan_t *c = &st.ch[(a - 0x600) >> 4];
    uint32_t old_ctrl = c->ctrl;
    int load = (d & 2) || ((d & 1) && !(old_ctrl & 1));
    verdict = stash_reg_write(a, d, strb, -1);
    if ((d & 1) != (old_ctrl & 1)) race_event(STAGE_RX, a, d & 1, cycle);
    if (load) race_event(STAGE_TRK, a, c->start, cycle);
    return verdict;
  }
  return stash_reg_write(a, d, strb, -1);
}

static int stash_apb_write(uint32_t a, uint32_t d, int strb, int64_t cycle) {
  int verdict;
  apb_write_cycle = cycle;
  if (race.on && st.on) return race_reg_write(a, d, strb, cycle);
  verdict = stash_reg_write(a, d, strb, -1);
  if (!st.on) return -1;
  return verdict;
}

/* The response of a write the model could not predict */
void hly_model_apb_result(int addr, int data, int strb, int err) {
  uint32_t a = (uint32_t)addr & 0xFFFCu;
  if (race.on && a >= 0x400 && a < 0x500 && (a & 0x1F) == 0x10) {
    race_ev_t *e = race_event(STAGE_DEC, a, (uint32_t)data, race_write_cycle);
    e->outcome = err ? 2 : 1;
    return;
  }
  if (a >= CAP_REGS && a < 0x400 && (a & 0x1F) == 0x08) {
    cap_reg_write(a, (uint32_t)data, strb, err ? 2 : 1);
    return;
  }
  if ((a >= 0x400 && a < 0x500 && ((a & 0x1F) == 0x10 || (a & 0x1F) == 0x00)) ||
      (a >= REC_REGS && a < REC_REGS + STASH_PORTS * REC_STRIDE && (a - REC_REGS) % REC_STRIDE == 0x10)) {
    stash_reg_write(a, (uint32_t)data, strb, err ? 2 : 1);
  }
}

static int stash_apb_read(uint32_t a, uint32_t *d) {
  int quiet = stash_quiet();
  if (!st.on) return 0;
  if (a == 0x030 || a == 0x034 || a == 0x038 || a == 0x03C) return 0;
  if (a >= CAP_REGS && a < 0x400) return cap_reg_read(a, d);
  if (a >= 0x400 && a < 0x500) {
    const ring_t *r = &st.ring[(a - 0x400) >> 5];
    uint64_t entries = ring_entries(r->held);
    if (cap[(a - 0x400) >> 5].on && (a & 0x1F) == 0x0C) {
      *d = cap[(a - 0x400) >> 5].prod;
      return cap_quiet((int)((a - 0x400) >> 5));
    }
    switch (a & 0x1F) {
      case 0x00: *d = r->ctrl; return !ring_busy((int)((a - 0x400) >> 5));
      case 0x04: *d = r->base; return 1;
      case 0x08: *d = r->size; return 1;
      case 0x0C: *d = ptr_value(r->vis, entries); return quiet;
      case 0x10: *d = ptr_value(r->cons, entries); return quiet;
      case 0x14: *d = r->wmark; return 1;
      case 0x18: *d = (uint32_t)st.loss_snap[(a - 0x400) >> 5]; return st.snap_exact;
      default: *d = (uint32_t)(st.loss_snap[(a - 0x400) >> 5] >> 32); return st.snap_exact;
    }
  }
  if (a >= REC_REGS && a < REC_REGS + STASH_PORTS * REC_STRIDE && (a - REC_REGS) % REC_STRIDE < 0x18) {
    const port_t *sp = &st.port[(a - REC_REGS) / REC_STRIDE];
    uint64_t entries = ring_entries(sp->rec_size);
    switch ((a - REC_REGS) % REC_STRIDE) {
      case 0x00: *d = sp->rec_ctrl; return 1;
      case 0x04: *d = sp->rec_base; return 1;
      case 0x08: *d = sp->rec_size; return 1;
      case 0x0C: *d = ptr_value(sp->rec_vis, entries); return quiet;
      case 0x10: *d = ptr_value(sp->rec_cons, entries); return 1;
      default: *d = sp->rec_wmark; return 1;
    }
  }
  if (a >= 0x600 && a < 0x700) {
    const chan_t *c = &st.ch[(a - 0x600) >> 4];
    switch (a & 0xF) {
      case 0x0: *d = c->ctrl; return 1;
      case 0x4: *d = c->start; return 1;
      case 0x8: *d = c->e; return quiet;
      default: return 0;
    }
  }
  if ((a >= CH_CLASS_LO && a < CH_CLASS_LO + 0x200) || (a >= CH_CLASS_HI && a < CH_CLASS_HI + 0x200)) {
    int c = a >= CH_CLASS_HI ? PORT_CHANNELS + (int)((a - CH_CLASS_HI) >> 6) : (int)((a - CH_CLASS_LO) >> 6);
    int k = (int)((a >> 3) & 7);
    uint64_t v = k < CLASSES ? st.class_snap[c][k] : 0;
    *d = (a & 4) ? (uint32_t)(v >> 32) : (uint32_t)v;
    return st.snap_exact && k < CLASSES;
  }
  return 0;
}

/* Record ring fill level, watermark and enable of a port */
int64_t hly_model_stash_port_rec(int port, int which) {
  const port_t *sp = &st.port[port & 1];
  switch (which) {
    case 0: return (int64_t)(sp->rec_vis - sp->rec_cons);
    case 1: return sp->rec_wmark;
    default: return sp->rec_ctrl & 1;
  }
}

int64_t hly_model_stash_rec(int which) { return hly_model_stash_port_rec(0, which); }

/* Ring watermark cause as the quiet pointers give it */
int hly_model_stash_ring_wmark(void) {
  for (int r = 0; r < RINGS; r++) {
    if (cap[r].on) continue;
    if ((st.ring[r].ctrl & 1) && st.ring[r].vis - st.ring[r].cons >= st.ring[r].wmark) return 1;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Race episodes: resolution
 * ---------------------------------------------------------------------------- */

/* Bursts of the episode retired up to `upto`, as retirement moves pointers */
static int replay_retired;

static void replay_retire(int upto, int commit) {
  while (replay_retired < upto) {
    burst_t *b = &st.port[0].bursts[race.base + replay_retired];
    if (b->stored && b->gen == st.ring[b->ring].gen) st.ring[b->ring].vis += (uint64_t)b->lines;
    if (commit && b->txn) {
      b->txn->t_end = race.retire_cycle[replay_retired];
      b->txn->done = 1;
      txn_release(b->txn);
      b->txn = NULL;
    }
    if (b->rec_gen == st.port[0].rec_gen) st.port[0].rec_vis++;
    st.port[0].retired++;
    replay_retired++;
  }
}

/* One write at its cut. Returns 0 when it cannot have happened there, and
 * sets *need_move to the ring whose overwrite move must meet a refused
 * consumer write that nothing else explains. */
static int race_apply(const race_ev_t *e, int commit, int *need_move, int *racing) {
  replay_retire(e->retired_before, commit);
  if (e->commit) {
    memcpy(st.table, e->table, sizeof(st.table));
    return 1;
  }
  if (e->addr == 0x03C) {
    st.log_valid = 0;
    st.log_addr = 0;
    st.log_count = 0;
    st.log_over = 0;
    st.log_causes = 0;
    memset(st.log_causes_of, 0, sizeof(st.log_causes_of));
    return 1;
  }
  if (e->addr == 0x500) {
    st.port[0].rec_ctrl = e->value;
    if (e->rising) {
      st.port[0].rec_resv = 0;
      st.port[0].rec_vis = 0;
      st.port[0].rec_cons = 0;
      st.port[0].rec_first = st.port[0].count;
      st.port[0].rec_gen++;
    }
    return 1;
  }
  if (e->addr == 0x504 || e->addr == 0x508) {
    if (e->addr == 0x504) st.port[0].rec_base = e->value;
    else st.port[0].rec_size = e->value;
    return 1;
  }
  if (e->addr >= 0x600 && e->addr < 0x680) {
    chan_t *c = &st.ch[(e->addr - 0x600) >> 4];
    if (e->stage == STAGE_RX) {
      c->ctrl = e->value & 1;
    } else {
      c->start = e->value;
      chan_load(c);
    }
    return 1;
  }
  {
    ring_t *r = &st.ring[(e->addr - 0x400) >> 5];
    uint64_t entries = ring_entries(r->held);
    switch (e->addr & 0x1F) {
      case 0x00:
        r->ctrl = e->value;
        if (e->rising) {
          r->resv = 0;
          r->vis = 0;
          r->cons = 0;
          r->gen++;
          r->held = r->size;
        }
        return 1;
      case 0x04: r->base = e->value; return 1;
      case 0x08: r->size = e->value; return 1;
      case 0x14: r->wmark = e->value; return 1;
      default: {
        int64_t target = ptr_count(e->value, r->cons, entries);
        if (e->outcome == 1) {
          if (target < 0 || (uint64_t)target > r->resv) return 0;
          r->cons = (uint64_t)target;
          return 1;
        }
        if (target >= 0 && (uint64_t)target <= r->vis) {
          *need_move = (int)((e->addr - 0x400) >> 5);
          if (racing) (*racing)++;
        }
        stash_log(ERR_CONS_REFUSED, LOG_SRC_REGS, e->addr);
        return 1;
      }
    }
  }
}

static int race_order[STAGES][1024];
static int race_count[STAGES];

/* Loss counters, consumer pointers and E as read at the end */
static int race_final_ok(void) {
  if (!race.have_final) return 1;
  for (int r = 0; r < RINGS; r++) {
    if (st.ring[r].loss != race.final_loss[r]) return 0;
    if (ptr_value(st.ring[r].cons, ring_entries(st.ring[r].held)) != race.final_cons[r]) return 0;
  }
  for (int c = 0; c < PORT_CHANNELS; c++) {
    if (st.ch[c].e != race.final_expect[c]) return 0;
  }
  return 1;
}

void hly_model_race_final(int ring, int64_t loss, int cons, int expect) {
  race.have_final = 1;
  race.final_loss[ring & 7] = (uint64_t)loss;
  race.final_cons[ring & 7] = (uint32_t)cons;
  race.final_expect[ring & (PORT_CHANNELS - 1)] = (uint32_t)expect;
}

/* Depth-first search over the cuts, one burst boundary at a time. The
 * likeliest choice, with the writes whose time has come applied, goes first. */
#define RACE_CHOICES 256

static int race_dfs(int i, const int next[STAGES]) {
  int must[STAGES];
  int may[STAGES];
  int pick[STAGES];
  int (*choices)[STAGES];
  int count = 0;
  stash_state_t *saved;
  int saved_retired;
  int result = 0;

  if (++race.nodes > RACE_NODE_BUDGET) return -1;
  for (int s = 0; s < STAGES; s++) {
    must[s] = next[s];
    may[s] = next[s];
    while (may[s] < race_count[s] && race.ev[race_order[s][may[s]]].lo <= i) may[s]++;
    while (must[s] < race_count[s] && race.ev[race_order[s][must[s]]].hi <= i) must[s]++;
    if (i == race.npend) must[s] = may[s] = race_count[s];
  }

  /* choices: the likeliest, then the others */
  choices = (int (*)[STAGES])malloc(sizeof(int[STAGES]) * RACE_CHOICES);
  saved = (stash_state_t *)malloc(sizeof(stash_state_t));
  if (!choices || !saved) exit(2);
  for (int s = 0; s < STAGES; s++) {
    pick[s] = must[s];
    while (pick[s] < may[s] && race.ev[race_order[s][pick[s]]].prefer <= i) pick[s]++;
    choices[0][s] = pick[s];
  }
  count = 1;
  for (int s = 0; s < STAGES; s++) pick[s] = must[s];
  for (;;) {
    int s = 0;
    if (memcmp(pick, choices[0], sizeof(pick)) != 0 && count < RACE_CHOICES) {
      memcpy(choices[count++], pick, sizeof(pick));
    }
    while (s < STAGES && pick[s] == may[s]) {
      pick[s] = must[s];
      s++;
    }
    if (s == STAGES) break;
    pick[s]++;
  }

  *saved = st;
  saved_retired = replay_retired;
  for (int choice = 0; choice < count && result == 0; choice++) {
    int ok = 1;
    int need_move = -1;
    memcpy(pick, choices[choice], sizeof(pick));
    if (choice > 0) {
      state_restore(saved);
      replay_retired = saved_retired;
    }

    /* the chosen writes of each stage, in write order */
    for (int s = 0; s < STAGES && ok; s++) {
      for (int k = next[s]; k < pick[s] && ok; k++) {
        ok = race_apply(&race.ev[race_order[s][k]], 0, &need_move, NULL);
      }
    }
    if (ok && need_move >= 0 && i > 0 && st.port[0].bursts[race.base + i - 1].moved &&
        st.port[0].bursts[race.base + i - 1].ring == need_move) {
      need_move = -1;
    }
    if (ok && i == race.npend) {
      result = need_move < 0 && race_final_ok();
    } else if (ok && !(st.port[0].rec_ctrl & 1)) {
      ok = 0;
    } else if (ok) {
      burst_t *b;
      stash_decide(0, &race.pend[i], 0);
      b = &st.port[0].bursts[race.base + i];
      if (memcmp(b->rec, race.seen[i], sizeof(b->rec)) != 0) ok = 0;
      if ((int64_t)b->rec_la != race_record_la(i)) ok = 0;
      if (need_move >= 0 && !(b->moved && b->ring == need_move)) ok = 0;
      if (ok && b->stored && race.evidence[i] != 0) {
        int same = b->first_mb == race.final_mb[i];
        if (same != (race.evidence[i] == 1)) ok = 0;
      }
      for (int r = 0; r < RINGS && ok && race.have_final; r++) {
        if (st.ring[r].loss > race.final_loss[r]) ok = 0;
      }
      if (ok) result = race_dfs(i + 1, pick);
    }
    if (result == 1) {
      for (int s = 0; s < STAGES; s++) {
        for (int k = next[s]; k < pick[s]; k++) race.ev[race_order[s][k]].cut = i;
      }
    }
  }
  free(saved);
  free(choices);
  return result;
}

void hly_model_race_begin(int slack, int64_t cycle) {
  if (!stash_quiet() || m.commit_pending) {
    race.bad = "race episode begun with bursts in flight or a commit pending";
  } else {
    race.bad = NULL;
  }
  race.on = 1;
  race.slack = slack;
  race.base = st.port[0].count;
  race.t_begin = cycle;
  race.npend = 0;
  race.nev = 0;
  race.known_retired = 0;
  race.have_final = 0;
  race.rec_enabled = 0;
  race.rec_cut = -1;
  race.s0 = st;
  race.s0.table_set = 1;
  memcpy(race.s0.table, m.active, sizeof(race.s0.table));
}

/* Whether a later stored burst of the episode wrote over the first ring line
 * of burst k, as after a ring enable that sets the pointers back to 0 */
static int race_line_rewritten(int k, uint64_t entries) {
  uint32_t ring = (race.seen[k][1] >> 16) & 7;
  uint64_t line = race.seen[k][7];
  for (int j = k + 1; j < race.npend; j++) {
    uint32_t word1 = race.seen[j][1];
    uint64_t first = race.seen[j][7];
    uint64_t lines = race.seen[j][4] / LINE_BYTES;
    if (((word1 >> 8) & 0xFF) != DROP_NONE || ((word1 >> 4) & 7) > CLASS_GAP) continue;
    if (((word1 >> 16) & 7) != ring) continue;
    if (line >= first && line < first + lines) return 1;
    if (entries != 0 && first + lines > entries && line < first + lines - entries) return 1;
  }
  return 0;
}

/* Host address of the first ring line of a burst that its record gives as
 * stored, or -1. Reading it through the final windows tells which table the
 * burst was decided under, unless a later burst wrote the same line. */
int64_t hly_model_race_probe(int index) {
  int k = index - race.base;
  uint32_t word1;
  const ring_t *r;
  int w;
  uint32_t mb;
  if (!race.on || k < 0 || k >= race.npend) return -1;
  word1 = race.seen[k][1];
  if (((word1 >> 8) & 0xFF) != DROP_NONE || ((word1 >> 4) & 7) > CLASS_GAP) return -1;
  r = &st.ring[(word1 >> 16) & 7];
  if (race_line_rewritten(k, ring_entries(r->held))) return -1;

  /* The probe reads the line's own MiB, which a host decodes through the
   * lowest window that holds it, not always the ring's window */
  mb = ((r->base & MB_MASK) + (uint32_t)(race.seen[k][7] / MB_LINES)) & MB_MASK;
  w = lowest_hit(m.active, mb);
  if (w < 0 || m.commit_pending) return -1;
  race.final_mb[k] = (mb - (m.active[w].base & MB_MASK) + (m.active[w].remap & MB_MASK)) & MB_MASK;
  return (int64_t)(((uint64_t)(r->base & MB_MASK) << 20) + 64 * (uint64_t)race.seen[k][7]);
}

void hly_model_race_line(int index, int matches) {
  int k = index - race.base;
  if (race.on && k >= 0 && k < race.npend) race.evidence[k] = matches ? 1 : 2;
}

int hly_model_race_commits(void) {
  int count = 0;
  for (int j = 0; j < race.nev; j++) count += race.ev[j].commit;
  return count;
}

void hly_model_race_first(int index, int64_t cycle) {
  int k = index - race.base;
  if (race.on && k >= 0 && k < race.npend) race.pend[k].t_first = cycle;
}

/* Line address of slot `slot` of the record ring enabled inside the episode,
 * or -1 when there was no such enable */
int64_t hly_model_race_rec_slot(int slot) {
  if (!race.on || !race.rec_enabled) return -1;
  return (int64_t)((((uint64_t)(race.rec_new_base & MB_MASK) << 20) >> 6) +
                   (uint64_t)slot % ring_entries(race.rec_new_size));
}

/* The record found at slot 0 after the enable names the first burst decided
 * after it. Returns its index in the episode, or -1. */
int hly_model_race_rec_first(const uint32_t *rec) {
  if (!race.on || !race.rec_enabled) return -1;
  for (int k = 0; k < race.npend; k++) {
    const pend_t *p = &race.pend[k];
    if (p->hdr[0] == rec[0] && p->hdr[1] == rec[2] && p->hdr[2] == rec[3]) {
      race.rec_cut = k;
      return k;
    }
  }
  return -1;
}

void hly_model_race_seen(int index, const uint32_t *rec) {
  int k = index - race.base;
  if (race.on && k >= 0 && k < race.npend) memcpy(race.seen[k], rec, sizeof(race.seen[0]));
}

/* Cut range of each write, then the search, then the replay that counts */
int hly_model_race_resolve(int64_t cycle) {
  int next[STAGES] = {0, 0, 0};
  stash_state_t regfile;
  int result;
  (void)cycle;

  if (!race.on) {
    snprintf(m.msg, sizeof(m.msg), "race resolve outside an episode");
    return 1;
  }
  if (race.bad) {
    snprintf(m.msg, sizeof(m.msg), "race episode: %s", race.bad);
    race.on = 0;
    return 1;
  }
  if (race.known_retired != race.npend || m.commit_pending) {
    snprintf(m.msg, sizeof(m.msg), "race episode: %d of %d bursts retired%s", race.known_retired, race.npend,
             m.commit_pending ? ", commit pending" : "");
    return 1;
  }

  race_count[0] = race_count[1] = race_count[2] = 0;
  race.ambiguous = 0;
  for (int j = 0; j < race.nev; j++) {
    race_ev_t *e = &race.ev[j];
    int hi = 0;
    while (hi < race.npend) {
      const pend_t *p = &race.pend[hi];
      int64_t seen_at = p->t_last;
      if (e->stage == STAGE_RX) seen_at = p->t_first >= 0 ? p->t_first : p->t_last - p->beats + 1;
      if (seen_at >= e->cycle + race.slack) break;
      hi++;
    }
    e->lo = e->retired_before;
    e->hi = hi < e->lo ? e->lo : hi;

    /* the receiver reads CH_CTRL.EN with the first beat, which the port shows */
    if (e->stage == STAGE_RX && hi >= e->lo && (hi == race.npend || race.pend[hi].t_first >= 0)) {
      int known = 1;
      for (int k = e->lo; k < hi && known; k++) known = race.pend[k].t_first >= 0;
      if (known) e->lo = hi;
    }
    e->prefer = e->lo;
    while (e->prefer < e->hi && race.pend[e->prefer].t_last + race.slack < e->cycle) e->prefer++;
    if (e->hi > e->lo) race.ambiguous++;
    if (race_count[e->stage] == 1024) {
      snprintf(m.msg, sizeof(m.msg), "race episode: more than 1024 writes to one stage");
      return 1;
    }
    race_order[e->stage][race_count[e->stage]++] = j;
  }

  /* search from the episode's start */
  regfile = st;
  state_restore(&race.s0);
  st.port[0].count = race.base;
  replay_retired = 0;
  race.nodes = 0;
  result = race_dfs(0, next);
  if (result != 1) {
    state_restore(&regfile);
    snprintf(m.msg, sizeof(m.msg),
             result < 0 ? "race episode: no decision after %lld search steps (%d bursts, %d writes)"
                        : "race episode: no cut of the %3$d register writes gives the %2$d records read back "
                          "(%1$lld search steps)",
             (long long)race.nodes, race.npend, race.nev);
    race.on = 0;
    return 1;
  }

  /* the replay that reaches the line model */
  state_restore(&race.s0);
  st.port[0].count = race.base;
  replay_retired = 0;
  race.refusals_racing = 0;
  {
    int j[STAGES] = {0, 0, 0};
    for (int i = 0; i <= race.npend; i++) {
      int need_move = -1;
      for (int s = 0; s < STAGES; s++) {
        while (j[s] < race_count[s] && race.ev[race_order[s][j[s]]].cut <= i) {
          race_apply(&race.ev[race_order[s][j[s]]], 1, &need_move, &race.refusals_racing);
          j[s]++;
        }
      }
      if (i < race.npend) stash_decide(0, &race.pend[i], 1);
    }
  }
  replay_retire(race.npend, 1);

  /* register fields as written */
  st.table_set = 0;
  for (int r = 0; r < RINGS; r++) {
    st.ring[r].ctrl = regfile.ring[r].ctrl;
    st.ring[r].base = regfile.ring[r].base;
    st.ring[r].size = regfile.ring[r].size;
    st.ring[r].wmark = regfile.ring[r].wmark;
  }
  for (int c = 0; c < CHANNELS; c++) {
    st.ch[c].ctrl = regfile.ch[c].ctrl;
    st.ch[c].start = regfile.ch[c].start;
  }
  if (race_snapshot) st.snap_exact = 0;
  race_snapshot = 0;
  race.events_done = race.nev;
  race.bursts_done = race.npend;
  race.on = 0;
  return 0;
}

int64_t hly_model_race_stat(int which) {
  switch (which) {
    case 0: return race.nodes;
    case 1: return race.events_done;
    case 2: return race.ambiguous;
    case 3: return race.refusals_racing;
    default: return race.bursts_done;
  }
}

int64_t hly_model_race_cut(int index) {
  if (index < 0 || index >= race.nev) return -1;
  return ((int64_t)race.ev[index].lo << 40) | ((int64_t)race.ev[index].hi << 20) | race.ev[index].cut;
}

/* ============================================================================
 * Write history and memory image checks
 * ============================================================================ */

/* Every value a write has given each byte, kept for good. Writes are grouped
 * by transaction, one entry per transaction and line. */
typedef struct hist_entry {
  int64_t handle;
  uint64_t mask;
  uint8_t val[LINE_BYTES];
  struct hist_entry *next;
} hist_entry_t;

typedef struct hist_line {
  uint64_t la;
  int64_t first_write;
  hist_entry_t *entries;
  struct hist_line *next;
} hist_line_t;

static struct {
  hist_line_t *lines[LINE_BUCKETS];
  uint64_t *order;
  int64_t *first;
  int count;
  int cap;
} hist;

static hist_line_t *hist_find(uint64_t la) {
  unsigned bucket = (unsigned)((la ^ (la >> 16)) & (LINE_BUCKETS - 1));
  for (hist_line_t *h = hist.lines[bucket]; h; h = h->next) {
    if (h->la == la) return h;
  }
  return NULL;
}

static void hist_note(const txn_t *t, uint64_t la, int k, uint8_t v) {
  hist_line_t *h = hist_find(la);
  hist_entry_t *e;
  if (!h) {
    unsigned bucket = (unsigned)((la ^ (la >> 16)) & (LINE_BUCKETS - 1));
    h = (hist_line_t *)xcalloc(1, sizeof(hist_line_t));
    h->la = la;
    h->first_write = t->t_start;
    h->next = hist.lines[bucket];
    hist.lines[bucket] = h;
    if (hist.count == hist.cap) {
      hist.cap = hist.cap ? 2 * hist.cap : 4096;
      hist.order = (uint64_t *)realloc(hist.order, (size_t)hist.cap * sizeof(uint64_t));
      hist.first = (int64_t *)realloc(hist.first, (size_t)hist.cap * sizeof(int64_t));
      if (!hist.order || !hist.first) {
        fprintf(stderr, "hly_model: out of memory\n");
        exit(2);
      }
    }
    hist.order[hist.count] = la;
    hist.first[hist.count] = t->t_start;
    hist.count++;
  }

  /* A FIXED burst may write one byte twice, so a taken byte opens an entry */
  e = h->entries;
  if (!e || e->handle != t->handle || ((e->mask >> k) & 1)) {
    e = (hist_entry_t *)xcalloc(1, sizeof(hist_entry_t));
    e->handle = t->handle;
    e->next = h->entries;
    h->entries = e;
  }
  e->mask |= 1ull << k;
  e->val[k] = v;
}

static line_t *line_find(uint64_t la) {
  unsigned bucket = (unsigned)((la ^ (la >> 16)) & (LINE_BUCKETS - 1));
  for (line_t *l = m.lines[bucket]; l; l = l->next) {
    if (l->la == la) return l;
  }
  return NULL;
}

int hly_model_written_count(void) { return hist.count; }

int64_t hly_model_written_line(int index) {
  if (index < 0 || index >= hist.count) return -1;
  return (int64_t)hist.order[index];
}

int64_t hly_model_written_first(int index) {
  if (index < 0 || index >= hist.count) return -1;
  return hist.first[index];
}

/* A memory write of one beat: every strobed byte must hold the value memory
 * had when the model first saw the line, or a value some write gave it. */
int hly_model_mem_write_check(int64_t addr, const uint32_t *data, const uint32_t *strb) {
  uint64_t word = (uint64_t)addr & PA_MASK & ~63ull;
  uint64_t la = word >> 6;
  hist_line_t *h = hist_find(la);
  line_t *l = line_find(la);
  for (int k = 0; k < LINE_BYTES; k++) {
    uint8_t v = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
    int ok = 0;
    if (!((strb[k / 32] >> (k % 32)) & 1)) continue;
    if (l ? l->seed[k] == v : fill_byte(word + (uint64_t)k) == v) ok = 1;
    for (hist_entry_t *e = h ? h->entries : NULL; e && !ok; e = e->next) {
      if (((e->mask >> k) & 1) && e->val[k] == v) ok = 1;
    }
    if (!ok) {
      snprintf(m.msg, sizeof(m.msg),
               "memory write of byte 0x%010llx carries %02x, which no write gave it (%s line, "
               "memory value %02x)",
               (unsigned long long)(word + (uint64_t)k), v, h ? "written" : "unwritten",
               l ? l->seed[k] : fill_byte(word + (uint64_t)k));
      return 1;
    }
  }
  return 0;
}

/* A read that holds pruning back, so that a later check can ask what a read
 * taken at this cycle may return */
int64_t hly_model_hold(int64_t cycle) {
  txn_t *t = (txn_t *)xcalloc(1, sizeof(txn_t));
  t->handle = ++m.next_handle;
  t->t_start = cycle;
  t->t_end = T_OPEN;
  t->wlast_beat = -1;
  if (cycle > m.now) m.now = cycle;
  t->rd_prev = m.rd_tail;
  if (m.rd_tail) m.rd_tail->rd_next = t;
  else m.rd_head = t;
  m.rd_tail = t;
  t->hash_next = m.txns[t->handle & (TXN_BUCKETS - 1)];
  m.txns[t->handle & (TXN_BUCKETS - 1)] = t;
  return t->handle;
}

void hly_model_release(int64_t handle, int64_t cycle) { hly_model_r_end(handle, cycle); }

/* Memory's line against the values a read taken at the hold's cycle, or now
 * without a hold, may return. 0 when it matches, -1 when the model holds no
 * line, 1 with a message otherwise. */
int hly_model_line_check(int64_t la, const uint32_t *data, int64_t hold, int64_t cycle) {
  line_t *l = line_find((uint64_t)la);
  txn_t now_reader;
  txn_t *reader = hold ? txn_find(hold) : NULL;
  char cands[512];
  if (!l) return -1;
  if (cycle > m.now) m.now = cycle;
  if (!reader) {
    memset(&now_reader, 0, sizeof(now_reader));
    now_reader.t_start = cycle;
    reader = &now_reader;
  }
  for (int k = 0; k < LINE_BYTES; k++) {
    uint8_t v = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
    if (!byte_allowed(l, k, v, reader, cycle, cands, sizeof(cands))) {
      snprintf(m.msg, sizeof(m.msg),
               "memory byte 0x%010llx holds %02x, expected from a read at cycle %lld:%s",
               (unsigned long long)(((uint64_t)la << 6) + (uint64_t)k), v,
               (long long)reader->t_start, cands);
      return 1;
    }
  }
  return 0;
}
