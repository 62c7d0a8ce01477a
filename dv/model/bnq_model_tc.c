#include <limits.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bnq_model.h"

/* ADDRESS MAP AND REGISTERS */
#define TC_WORDS 2048
#define TC_WORD_BYTES 32
#define TC_MEM_BYTES (TC_WORDS * TC_WORD_BYTES)
#define TC_LATENCY 128

enum { MEM_PLAY, MEM_CAPT, REGION_REGS, REGION_NONE };
enum { R_CTRL, R_LEN, R_SKIP, R_STATUS, R_ERR_X, R_ERR_Y, R_COUNT, R_CAPT, R_SLICE, R_N };
enum { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3, RESP_OKAY_OR_SLVERR = 4 };

#define CTRL_MASK 0xFF06u /* CAPTURE, COMPARE and LOOPS; RUN reads RUNNING */

/* A register write reaches the registers in the cycle after its W handshake
   while the B channel has room, so a start happens in that cycle, a write
   with RUN clear aborts a run in the next one, and a read sees the new value
   from the next one. The model is sure of the
   room when no other write burst awaits its response and the address came no
   later than the data. Otherwise it allows a later arrival by the margins
   below. The specification fixes the beat schedule relative to the first
   played beat, and leaves the start to first beat delay open. */
#define START_MAX 32  /* start write, or last beat of an earlier burst, to the first played beat */
#define ABORT_TOL 4   /* W handshake to the cause of an abort when the B channel may be full */
#define WRITE_TOL 4   /* extra cycles before a read sees a write when the B channel may be full */
#define EDGE_TOL 4    /* run start or end to a burst whose answer is then open */
#define COUNT_LAG 8   /* output beat to the counters and the lock */
#define RUN_TAIL 8    /* run end or abort to the fall of RUNNING */
#define READ_AHEAD 6  /* read beats past their memory access: two-cycle read and four-entry R queue */
#define READ_ISSUE 2  /* AR handshake to the first read beat of an idle read channel */

#define MAX_BURSTS 64
#define MAX_REG_WRITES 16
#define MAX_REG_BEATS 64
#define MAX_WBEATS 1024
#define MAX_MSGS 64
#define HIST_N 8192

typedef struct {
  uint32_t ctrl, len, skip, slice;
  int running, done, aborted, refused, full, rate_change, rot[2], swap;
  uint64_t err[2], count, capt;
} tc_regs;

typedef struct {
  long long cycle;
  tc_regs r;
  long alt; /* earliest entry whose compare and capture fields also stand */
  int soft;  /* made by a register write, which a read may not see yet */
  int start; /* the first cycle of a run whose start cycle is exact */
} tc_hist;

typedef struct {
  long long cycle;
  uint32_t data[2];
  int strb, last;
} tc_wbeat;

/* a write beat that reaches the registers in cycle reach, or up to WRITE_TOL later when not exact */
typedef struct {
  long long reach;
  int exact;
} tc_reg_beat;

/* one half of a register beat on its way to the registers */
typedef struct {
  long long reach;
  int n, exact;
  uint32_t data, bytes;
} tc_reg_write;

typedef struct {
  int used, write, id, addr, len, size, burst, region, resp, amb;
  int outside; /* some beat lies outside region and gets DECERR on its own */
  int beats, worst_seen, busy;
  int timed; /* accepted on an idle read channel, so its beats sample known cycles */
  long long accept, presented;
  long long sample; /* cycle sampled by the last beat of a timed read */
  int before_start; /* accepted before the run start, to the playback memory */
  int early;        /* the same, its last memory access not yet bounded */
  int nbuf;
  tc_wbeat *buf;
} tc_burst;

typedef struct {
  uint32_t tdata[5];
  int tuser, tlast;
  long long release;
} tc_out;

typedef struct {
  tc_out *v;
  long head, count, cap;
} tc_outq;

typedef struct {
  long long cycle;
  uint32_t tdata[8];
  int sof, last;
} tc_probe;

typedef struct {
  int active;
  int start_exact; /* the start cycle is known, not only its earliest cycle */
  long long start, t0, end, abort_at;
  long long abort_lo, abort_hi; /* range of the abort cycle, one cycle once it is known */
  int rate, gap, len, loops, capture, compare, win, shift, fmt;
  long total, played, taken, dropped;
  long long play_until; /* no played beat is due from this cycle on once the run is aborted */
  long long mem_free, early_free;
  int wait_bursts, early_bursts;
  long long fall, fall_open; /* RUNNING falls in a cycle from fall to fall_open, -1 before */

  /* comparator */
  int win_left;
  long e[2][2][4];
} tc_run;

typedef struct {
  void *eng;
  uint8_t mem[2][TC_MEM_BYTES];
  uint8_t known[2][TC_MEM_BYTES];
  uint8_t alt[TC_MEM_BYTES]; /* capture bytes before a beat taken or not at an abort */
  uint8_t alt_valid[TC_MEM_BYTES];

  tc_regs r;
  tc_reg_write reg_q[MAX_REG_WRITES]; /* writes that have not reached the registers */
  int reg_q_count;
  tc_reg_beat reg_beats[MAX_REG_BEATS]; /* the latest register write beats, for the reads they delay */
  long reg_beat_count;
  tc_regs next;     /* registers from cycle next_from, after writes that reached them */
  long long next_from; /* -1 when no write waits to show */
  int next_start, next_exact;
  tc_hist *hist;
  long hist_base, hist_count; /* entry i at hist[i % HIST_N] */
  long abort_alt;             /* first entry of the open range after an abort, -1 for none */
  tc_run run;
  uint32_t eng_ctrl;

  /* MODE.RATE in force, as mode_rate shows it from cycle rate_since */
  int rate, rate_prev, pending_rate;
  long long rate_since;
  long long dp_set, ready_from; /* datapath reset written, first cycle s_axis_tready can be high */
  int write_soft, write_start;

  long long rready_low; /* last cycle with rready low */
  long long rate_fail;  /* last cycle with a wrong mode_rate */
  long long tready_fail;
  long long sampled;    /* cycle sampled by the last register beat checked, -1 for a range */
  long timed_beats;

  tc_burst bursts[MAX_BURSTS];
  tc_wbeat wq[MAX_WBEATS];
  int wq_head, wq_count;

  tc_outq tb_q;  /* expected m_axis beats for the testbench */
  tc_outq cap_q; /* the same beats waiting for their release cycle */

  long long now;
  char msgs[MAX_MSGS][256];
  int msg_head, msg_count;
  long errors;
} tc_model;

static tc_probe *probe_q;
static long probe_head, probe_count, probe_cap;

/* MESSAGES */
static void tc_fail(tc_model *m, const char *fmt, ...) {
  va_list ap;
  m->errors++;
  if (m->msg_count == MAX_MSGS) return;
  char *dst = m->msgs[(m->msg_head + m->msg_count) % MAX_MSGS];
  va_start(ap, fmt);
  vsnprintf(dst, 256, fmt, ap);
  va_end(ap);
  m->msg_count++;
}

const char *bnq_tc_message(void *h) {
  tc_model *m = h;
  if (m->msg_count == 0) return "";
  const char *s = m->msgs[m->msg_head];
  m->msg_head = (m->msg_head + 1) % MAX_MSGS;
  m->msg_count--;
  return s;
}

/* OUTPUT QUEUES */
static void outq_push(tc_outq *q, const tc_out *o) {
  if (q->head + q->count == q->cap) {
    if (q->head > 0) {
      memmove(q->v, q->v + q->head, sizeof(tc_out) * (size_t)q->count);
      q->head = 0;
    }
    if (q->count == q->cap) {
      q->cap = q->cap ? 2 * q->cap : 256;
      q->v = realloc(q->v, sizeof(tc_out) * (size_t)q->cap);
    }
  }
  q->v[q->head + q->count++] = *o;
}

static void outq_drop_from(tc_outq *q, long long cycle) {
  while (q->count > 0 && q->v[q->head + q->count - 1].release >= cycle) q->count--;
}

/* REGISTER HISTORY */
static tc_hist *hist_at(tc_model *m, long i) { return &m->hist[i % HIST_N]; }

static void hist_push(tc_model *m, long long cycle) {
  long i = m->hist_base + m->hist_count;
  if (m->hist_count > 0 && hist_at(m, i - 1)->cycle == cycle && m->abort_alt < 0) {
    hist_at(m, i - 1)->r = m->r;
    hist_at(m, i - 1)->soft |= m->write_soft;
    hist_at(m, i - 1)->start |= m->write_start;
    return;
  }
  if (m->hist_count == HIST_N) {
    m->hist_base++;
    m->hist_count--;
  }
  tc_hist *e = hist_at(m, i);
  e->cycle = cycle;
  e->r = m->r;
  e->soft = m->write_soft;
  e->start = m->write_start;
  e->alt = m->abort_alt >= 0 ? m->abort_alt : i;
  if (e->alt < m->hist_base) e->alt = m->hist_base;
  m->hist_count++;
}

static uint32_t cnt32(uint64_t v) { return v > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)v; }

/* Value of register n; run fields from a, compare and capture fields from c. */
static uint32_t reg_value(const tc_regs *a, const tc_regs *c, int n) {
  switch (n) {
    case R_CTRL: return (a->ctrl & ~1u) | (uint32_t)a->running;
    case R_LEN: return a->len;
    case R_SKIP: return a->skip;
    case R_STATUS:
      return (uint32_t)a->running | ((uint32_t)a->done << 1) | ((uint32_t)a->aborted << 2) |
             ((uint32_t)a->refused << 3) | ((uint32_t)c->full << 4) | ((uint32_t)a->rate_change << 5) |
             ((uint32_t)c->rot[0] << 8) |
             ((uint32_t)c->rot[1] << 10) | ((uint32_t)c->swap << 12);
    case R_ERR_X: return cnt32(c->err[0]);
    case R_ERR_Y: return cnt32(c->err[1]);
    case R_COUNT: return cnt32(c->count);
    case R_CAPT: return cnt32(c->capt);
    case R_SLICE: return a->slice;
    default: return 0;
  }
}

/* Fields that follow the output beats may lag them by COUNT_LAG cycles. */
static uint32_t lag_mask(int n) {
  if (n == R_STATUS) return 0x1F10u;
  if (n >= R_ERR_X && n <= R_CAPT) return 0xFFFFFFFFu;
  return 0;
}

/* A read shows the register as it was in some cycle from lo to hi, one cycle
   for a read on an idle channel. Counters and the lock may lag by COUNT_LAG
   cycles, and a register write may not be seen for WRITE_TOL cycles. The lag
   stops at a start of exact cycle, which clears those fields, because every
   beat of the run before was counted by the time RUNNING fell. */
static int reg_check(tc_model *m, int n, long long lo, long long hi, uint32_t got, uint32_t *want) {
  const tc_run *r = &m->run;
  uint32_t lag = lag_mask(n);
  int found_exact = 0, found_lag = 0, have_want = 0;
  long last = m->hist_base + m->hist_count - 1;
  *want = 0;
  for (long i = last; i >= m->hist_base; i--) {
    tc_hist *e = hist_at(m, i);
    long long until = i < last ? hist_at(m, i + 1)->cycle - 1 : hi;
    if (until < lo - COUNT_LAG - WRITE_TOL) break;
    if (e->cycle > hi) continue;
    int in_range = until >= lo;
    if (!in_range && i < last) {
      const tc_hist *next = hist_at(m, i + 1);
      in_range = next->soft && next->cycle > lo - WRITE_TOL && next->cycle <= hi;
    }
    int lagged = until >= lo - COUNT_LAG;
    if (!in_range && !lagged) continue;
    for (long j = e->alt; j <= i; j++) {
      uint32_t v = reg_value(&e->r, &hist_at(m, j)->r, n);
      if (!in_range) {
        if (((v ^ got) & lag) == 0) found_lag = 1;
        continue;
      }
      if (!have_want && j == i) {
        *want = v;
        have_want = 1;
      }
      if (((v ^ got) & ~lag) == 0) found_exact = 1;
      if (((v ^ got) & lag) == 0) found_lag = 1;

      /* an abort whose cycle is not known yet may end the run up to fall_open */
      if (r->fall >= 0 && r->fall_open > r->fall && e->cycle < r->fall_open && until >= r->fall &&
          lo < r->fall_open && hi >= r->fall && !e->r.running) {
        tc_regs before = e->r;
        before.running = 1;
        before.aborted = 0;
        before.rate_change = 0;
        uint32_t w = reg_value(&before, &hist_at(m, j)->r, n);
        if (((w ^ got) & ~lag) == 0) found_exact = 1;
      }
    }
    if (e->start && !e->soft && e->cycle <= lo) break;
  }
  return found_exact && found_lag;
}

/* ENGINE PASS-THROUGH */
#define ENG_COMMIT 0x008
#define ENG_STATUS 0x00C
#define ENG_MODE 0x020
#define ENG_PENDING 2
#define ENG_EPOCH 4

/* s_axis_tready in a cycle: ENABLE set, DP_RESET clear and its drain over */
static int tready(tc_model *m, long long cycle) { return (m->eng_ctrl & 3u) == 1u && cycle >= m->ready_from; }

static int eng_status(tc_model *m, long long cycle) {
  int v = 0;
  bnq_model_apb_read(m->eng, cycle, ENG_STATUS, &v);
  return v;
}

/* mode_rate as the port shows it in a cycle */
static int rate_at(const tc_model *m, long long cycle) { return cycle >= m->rate_since ? m->rate : m->rate_prev; }

static void run_abort(tc_model *m, long long lo, long long hi);

int bnq_tc_apb_write(void *h, long long cycle, int addr, int data) {
  tc_model *m = h;
  int commit = (addr & 0xFFFC) == ENG_COMMIT && (data & 1);
  int pending_before = commit ? eng_status(m, cycle) & ENG_PENDING : 0;
  int err = bnq_model_apb_write(m->eng, cycle, addr, data);
  if (commit && !pending_before && (eng_status(m, cycle) & ENG_PENDING)) {
    int mode = 0;
    bnq_model_apb_read(m->eng, cycle, ENG_MODE, &mode);
    m->pending_rate = mode & 3;
  }
  if ((addr & 0xFFFC) == 0x004) {
    uint32_t old = m->eng_ctrl;
    m->eng_ctrl = (uint32_t)data & 3u;
    if ((m->eng_ctrl & 2u) && !(old & 2u)) {
      outq_drop_from(&m->tb_q, cycle + 1);
      outq_drop_from(&m->cap_q, cycle + 1);
      m->dp_set = cycle;
      m->ready_from = LLONG_MAX;
    }
    if (!(m->eng_ctrl & 2u) && (old & 2u)) m->ready_from = m->dp_set + 259 > cycle + 2 ? m->dp_set + 259 : cycle + 2;

    /* The first cycle with s_axis_tready low is the cause. The beat due then is presented and not taken.
       A cause in the cycle in which RUNNING falls, or later, finds no run and changes nothing. */
    long long cause = cycle + 1;
    if (!tready(m, cause) && m->run.active && (m->run.fall < 0 || cause < m->run.fall)) {
      run_abort(m, cause + 1, cause + 1);
      m->run.play_until = cause;
    }
  }
  return err;
}

int bnq_tc_apb_read(void *h, long long cycle, int addr, int *data) {
  tc_model *m = h;
  return bnq_model_apb_read(m->eng, cycle, addr, data);
}

/* RESET */
static void regs_reset(tc_model *m) { memset(&m->r, 0, sizeof(m->r)); }

void bnq_tc_rst(void *h, long long cycle) {
  tc_model *m = h;
  if (cycle > m->now) m->now = cycle;
  bnq_model_rst(m->eng, cycle);
  m->eng_ctrl = 0;
  m->ready_from = 0;
  m->rate = m->rate_prev = 0;
  m->rate_since = cycle;
  regs_reset(m);
  memset(&m->run, 0, sizeof(m->run));
  m->reg_q_count = 0;
  m->reg_beat_count = 0;
  m->next_from = -1;
  m->next_start = 0;
  m->abort_alt = -1;
  hist_push(m, cycle);
  for (int i = 0; i < MAX_BURSTS; i++) {
    free(m->bursts[i].buf);
    memset(&m->bursts[i], 0, sizeof(tc_burst));
  }
  m->wq_head = m->wq_count = 0;
  outq_drop_from(&m->tb_q, cycle);
  m->cap_q.head = m->cap_q.count = 0;
  probe_head = probe_count = 0;
}

void *bnq_tc_new(void) {
  tc_model *m = calloc(1, sizeof(*m));
  m->eng = bnq_model_new();
  m->hist = calloc(HIST_N, sizeof(tc_hist));
  m->now = -1;
  m->abort_alt = -1;
  m->rready_low = -1;
  m->rate_fail = -2;
  m->tready_fail = -2;
  m->sampled = -1;
  m->next_from = -1;
  regs_reset(m);
  hist_push(m, 0);
  return m;
}

void bnq_tc_free(void *h) {
  tc_model *m = h;
  if (!m) return;
  bnq_model_free(m->eng);
  for (int i = 0; i < MAX_BURSTS; i++) free(m->bursts[i].buf);
  free(m->tb_q.v);
  free(m->cap_q.v);
  free(m->hist);
  free(m);
}

/* RUNS */
static int rate_gap(int rate) { return rate == 2 ? 4 : rate == 1 ? 2 : 1; }

/* The run state from the cycle of the start. The registers show the start from
   the next cycle, in regs_show. */
static void run_start(tc_model *m, long long cycle, uint32_t ctrl, const tc_regs *v, int exact) {
  tc_run *r = &m->run;
  memset(r, 0, sizeof(*r));
  r->active = 1;
  r->start_exact = exact;
  r->start = cycle;
  r->t0 = -1;
  r->end = -1;
  r->abort_at = r->abort_lo = r->abort_hi = -1;
  r->capture = (ctrl >> 1) & 1;
  r->compare = (ctrl >> 2) & 1;
  r->rate = rate_at(m, cycle);
  r->gap = rate_gap(r->rate);
  r->loops = (ctrl >> 8) & 0xFF;
  r->len = (int)v->len;
  r->total = (long)r->len * r->loops;
  r->win = (int)(v->skip >> 2);
  r->shift = v->slice & 0xF;
  r->fmt = (v->slice >> 4) & 3;
  r->mem_free = cycle;
  r->early_free = cycle;
  r->fall = r->fall_open = -1;
  for (int i = 0; i < MAX_BURSTS; i++) {
    tc_burst *b = &m->bursts[i];
    if (b->used && b->region == MEM_PLAY && b->resp == RESP_OKAY && !b->amb && b->beats <= b->len) {
      b->before_start = 1;
      r->wait_bursts++;

      /* A read's last memory access may come up to READ_AHEAD beats ahead of its R handshake. */
      if (b->write || b->beats + READ_AHEAD <= b->len) {
        b->early = 1;
        r->early_bursts++;
      }
    }
  }
  m->abort_alt = -1;
}

/* The abort takes effect in a cycle from lo to hi. Played beats narrow an
   open range down as they are seen or missed. */
static void run_abort(tc_model *m, long long lo, long long hi) {
  tc_run *r = &m->run;
  r->active = 0;
  r->abort_at = lo;
  r->abort_lo = lo;
  r->abort_hi = hi;
  r->play_until = lo;
  r->fall = lo + RUN_TAIL;
  r->fall_open = hi + RUN_TAIL;
  if (lo == hi) {
    hist_push(m, m->now);
    return;
  }
  m->abort_alt = m->hist_base + m->hist_count;
  hist_push(m, m->now);
  m->abort_alt = m->hist_base + m->hist_count - 1;
}

static void abort_narrow(tc_model *m, long long lo, long long hi) {
  tc_run *r = &m->run;
  if (lo > r->abort_lo) r->abort_lo = lo;
  if (hi < r->abort_hi) r->abort_hi = hi;
  if (r->abort_hi < r->abort_lo) r->abort_hi = r->abort_lo;
  r->abort_at = r->abort_lo;
  r->play_until = r->abort_lo;
  r->fall = r->abort_lo + RUN_TAIL;
  r->fall_open = r->abort_hi + RUN_TAIL;
}

/* A write half that reaches the registers in cycle t. Starts, refusals and
   aborts are decided in t from the registers as they are then and the values
   of the same beat. The values go to next and show from t + 1. */
static void reg_reach(tc_model *m, long long t, const tc_reg_write *w) {
  tc_regs *v = &m->next;
  uint32_t keep = 0;
  for (int j = 0; j < 4; j++)
    if (!((w->bytes >> j) & 1)) keep |= 0xFFu << (8 * j);
  if (w->n == R_CTRL) {
    uint32_t value = ((v->ctrl & keep) | (w->data & ~keep)) & CTRL_MASK;
    int run_written = w->bytes & 1;
    int run_bit = w->data & 1;
    if (m->r.running || m->next_start) {
      if (run_written && !run_bit && m->run.active) run_abort(m, t + 1, w->exact ? t + 1 : t + ABORT_TOL);
      return;
    }
    if (run_written && run_bit) {
      int len = (int)v->len, loops = (value >> 8) & 0xFF;
      int capture = (value >> 1) & 1, compare = (value >> 2) & 1;
      int shift = v->slice & 0xF, fmt = (v->slice >> 4) & 3;
      int slice_bad = compare && (shift < 1 || shift > 8 || fmt == 3);
      v->ctrl = value;
      if (len < 16 || len > 2048 || loops == 0 || (capture && compare) || slice_bad || !tready(m, t)) {
        v->refused = 1;
        return;
      }
      run_start(m, t, value, v, w->exact);
      m->next_start = 1;
      return;
    }
    v->ctrl = value;
    return;
  }
  if (m->r.running || m->next_start) return;
  uint32_t *reg = w->n == R_LEN ? &v->len : w->n == R_SKIP ? &v->skip : w->n == R_SLICE ? &v->slice : 0;
  uint32_t mask = w->n == R_LEN ? 0xFFFu : w->n == R_SKIP ? 0xFFFFu : 0x3Fu;
  if (!reg) return;
  *reg = ((*reg & keep) | (w->data & ~keep)) & mask;
}

/* Shows the writes that reached the registers before cycle. */
static void regs_show(tc_model *m, long long cycle) {
  if (m->next_from < 0 || m->next_from > cycle) return;
  m->r.ctrl = m->next.ctrl;
  m->r.len = m->next.len;
  m->r.skip = m->next.skip;
  m->r.slice = m->next.slice;
  m->r.refused = m->next.refused;
  if (m->next_start) {
    m->r.running = 1;
    m->r.done = m->r.aborted = m->r.refused = m->r.full = m->r.rate_change = 0;
    m->r.rot[0] = m->r.rot[1] = m->r.swap = 0;
    m->r.err[0] = m->r.err[1] = m->r.count = m->r.capt = 0;
  }
  m->write_soft = !m->next_exact;
  m->write_start = m->next_start && m->next_exact;
  hist_push(m, m->next_from);
  m->write_soft = 0;
  m->write_start = 0;
  m->next_from = -1;
  m->next_start = 0;
}

/* Decides the writes that reach the registers by cycle. */
static void regs_reach(tc_model *m, long long cycle) {
  int done = 0;
  while (done < m->reg_q_count && m->reg_q[done].reach <= cycle) {
    const tc_reg_write *w = &m->reg_q[done];
    if (m->next_from < 0) {
      m->next = m->r;
      m->next_exact = 1;
    }
    reg_reach(m, w->reach, w);
    m->next_from = w->reach + 1;
    if (!w->exact) m->next_exact = 0;
    done++;
  }
  m->reg_q_count -= done;
  memmove(m->reg_q, m->reg_q + done, sizeof(tc_reg_write) * (size_t)m->reg_q_count);
}

static void reg_queue(tc_model *m, long long cycle, int n, uint32_t data, uint32_t bytes, int exact) {
  if (m->reg_q_count == MAX_REG_WRITES) {
    tc_fail(m, "more than %d register writes on their way in the model", MAX_REG_WRITES);
    return;
  }
  tc_reg_write *w = &m->reg_q[m->reg_q_count++];
  w->reach = cycle + 1;
  w->n = n;
  w->data = data;
  w->bytes = bytes;
  w->exact = exact;
}

/* COMPARATOR */
static int field10(const uint32_t *t, int bit) {
  uint64_t w = t[bit >> 5];
  if (bit >> 5 < 4) w |= (uint64_t)t[(bit >> 5) + 1] << 32;
  int v = (int)((w >> (bit & 31)) & 0x3FF);
  return v >= 512 ? v - 1024 : v;
}

static int levels(int fmt) { return fmt == 2 ? 8 : fmt == 1 ? 4 : 2; }

static int tc_slice(int o, int shift, int fmt) {
  int mm = levels(fmt) - 1;
  int l = 2 * (o >> (shift + 1)) + 1;
  return l < -mm ? -mm : l > mm ? mm : l;
}

/* decisions [sym][pol][I, Q] and reference levels [sym][pol][I, Q] */
static void beat_decisions(const tc_run *r, const uint32_t *tdata, int d[4][2][2]) {
  for (int i = 0; i < 4; i++)
    for (int p = 0; p < 2; p++)
      for (int c = 0; c < 2; c++) d[i][p][c] = tc_slice(field10(tdata, 40 * i + 10 * (2 * p + c)), r->shift, r->fmt);
}

static void beat_reference(tc_model *m, const tc_run *r, long b, int ref[4][2][2]) {
  int mm = levels(r->fmt) - 1;
  for (int p = 0; p < 2; p++)
    for (int i = 0; i < 4; i++) {
      int byte = m->mem[MEM_CAPT][TC_WORD_BYTES * b + 4 * p + i];
      ref[i][p][0] = 2 * (byte & 7) - mm;
      ref[i][p][1] = 2 * ((byte >> 3) & 7) - mm;
    }
}

static int mismatch(const int d[2], const int ref[2], int rot) {
  int i = d[0], q = d[1];
  for (int k = 0; k < rot; k++) {
    int t = -q;
    q = i;
    i = t;
  }
  return i != ref[0] || q != ref[1];
}

static void lock_choose(tc_model *m) {
  tc_run *r = &m->run;
  long best[2][2];
  int arg[2][2];
  for (int q = 0; q < 2; q++)
    for (int p = 0; p < 2; p++) {
      best[q][p] = r->e[q][p][0];
      arg[q][p] = 0;
      for (int k = 1; k < 4; k++)
        if (r->e[q][p][k] < best[q][p]) {
          best[q][p] = r->e[q][p][k];
          arg[q][p] = k;
        }
    }
  int swap = best[0][1] + best[1][0] < best[0][0] + best[1][1];
  m->r.swap = swap;
  m->r.rot[0] = arg[0][swap];
  m->r.rot[1] = arg[1][!swap];
}

static void window_open(tc_run *r) {
  r->win_left = r->win;
  memset(r->e, 0, sizeof(r->e));
}

static void compare_beat(tc_model *m, long k, const tc_out *o) {
  tc_run *r = &m->run;
  long b = k % r->len;
  int d[4][2][2], ref[4][2][2];
  beat_decisions(r, o->tdata, d);
  beat_reference(m, r, b, ref);
  if (b == 0) {
    if (r->win > 0) {
      window_open(r);
    } else {
      r->win_left = 0;
      m->r.swap = 0;
      m->r.rot[0] = m->r.rot[1] = 0;
    }
  } else if (r->win_left == 0 && r->win > 0 && (o->tuser & 4)) {
    window_open(r);
  }
  if (r->win_left > 0) {
    for (int i = 0; i < 4; i++)
      for (int q = 0; q < 2; q++)
        for (int p = 0; p < 2; p++)
          for (int rot = 0; rot < 4; rot++) r->e[q][p][rot] += mismatch(d[i][q], ref[i][p], rot);
    r->win_left--;
    if (r->win_left == 0) lock_choose(m);
    else if (b == r->len - 1) r->win_left = 0;
    return;
  }
  m->r.count += 4;
  for (int i = 0; i < 4; i++)
    for (int q = 0; q < 2; q++) m->r.err[q] += mismatch(d[i][q], ref[i][q ^ m->r.swap], m->r.rot[q]);
}

static void capture_beat(tc_model *m, long k, const tc_out *o, int maybe) {
  if (k >= TC_WORDS) {
    m->r.full = 1;
    return;
  }
  uint8_t word[TC_WORD_BYTES];
  memset(word, 0, sizeof(word));
  for (int j = 0; j < 20; j++) word[j] = (uint8_t)(o->tdata[j / 4] >> (8 * (j % 4)));
  word[20] = (uint8_t)((o->tuser & 0xF) | ((o->tlast & 1) << 4));
  for (int j = 0; j < TC_WORD_BYTES; j++) {
    long a = TC_WORD_BYTES * k + j;
    if (maybe) {
      m->alt[a] = m->mem[MEM_CAPT][a];
      m->alt_valid[a] = m->known[MEM_CAPT][a] ? 1 : 2;
    } else {
      m->alt_valid[a] = 0;
    }
    m->mem[MEM_CAPT][a] = word[j];
    m->known[MEM_CAPT][a] = 1;
  }
  m->r.capt++;
}

/* Output beat of a run, or of the stream ports: its played index or -1. */
static long run_index(const tc_run *r, long long release) {
  if (r->t0 < 0) return -1;
  long long t = release - TC_LATENCY - r->t0;
  if (t < 0 || t % r->gap) return -1;
  long k = (long)(t / r->gap);
  return k < r->played ? k : -1;
}

static void take_output(tc_model *m, const tc_out *o) {
  tc_run *r = &m->run;
  int open = r->active || (r->abort_lo >= 0 && o->release < r->abort_hi);
  if (!open || r->end >= 0) return;
  long k = run_index(r, o->release);
  if (k < 0) return;
  /* a beat that the engine dropped leaves no output and no capture word */
  if (k < r->taken) {
    tc_fail(m, "output of played beat %ld came after that of beat %ld", k, r->taken - 1);
    return;
  }
  r->dropped += k - r->taken;
  r->taken = k;
  int maybe = !r->active && o->release >= r->abort_lo;
  r->taken++;
  if (r->capture) capture_beat(m, k, o, maybe);
  if (r->compare) compare_beat(m, k, o);
  hist_push(m, o->release);
}

/* PLAYBACK CHECKS */
static void expected_beat(tc_model *m, long i, uint32_t *tdata, int *sof, int *last) {
  const tc_run *r = &m->run;
  long b = i % r->len;
  for (int j = 0; j < 8; j++) {
    const uint8_t *p = &m->mem[MEM_PLAY][TC_WORD_BYTES * b + 4 * j];
    tdata[j] = p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
  }
  *sof = b == 0;
  *last = i == r->total - 1;
}

static void played_beat(tc_model *m, const tc_probe *p) {
  tc_run *r = &m->run;
  int in_run = r->active || (r->abort_lo >= 0 && p->cycle < r->abort_hi && r->played > 0 && r->played < r->total);

  /* a stream-port beat in the cycle of the start enters the engine, and no played beat comes then */
  if (r->active && p->cycle <= r->start) in_run = 0;
  if (in_run && r->t0 < 0 && r->played == 0) {
    if (r->early_bursts > 0 || p->cycle <= r->early_free)
      tc_fail(m, "first played beat in cycle %lld, before the last memory access of a burst in flight (cycle %lld)",
              p->cycle, r->early_free);
    if (r->wait_bursts == 0 && p->cycle - r->start > START_MAX && p->cycle - r->mem_free > START_MAX)
      tc_fail(m, "first played beat in cycle %lld, run started in cycle %lld", p->cycle, r->start);
    r->t0 = p->cycle;
  }
  if (in_run && r->t0 >= 0) {
    long i = r->played;
    uint32_t want[8];
    int sof, last;
    if (i >= r->total) {
      tc_fail(m, "beat in cycle %lld after the last played beat", p->cycle);
    } else {
      expected_beat(m, i, want, &sof, &last);
      long long due = r->t0 + (long long)i * r->gap;
      if (p->cycle != due) tc_fail(m, "played beat %ld in cycle %lld, due in cycle %lld", i, p->cycle, due);
      if (memcmp(want, p->tdata, sizeof(want)))
        tc_fail(m, "played beat %ld carries other data than playback word %ld", i, i % r->len);
      if (sof != p->sof || last != p->last)
        tc_fail(m, "played beat %ld: tuser %d tlast %d, expected %d %d", i, p->sof, p->last, sof, last);
    }
    r->played++;
    if (!r->active) abort_narrow(m, p->cycle + 1, r->abort_hi);
  } else if (r->abort_lo >= 0 && p->cycle >= r->abort_hi && p->cycle < r->abort_hi + 64 && !r->active &&
             r->played < r->total && r->t0 >= 0 && p->cycle == r->t0 + (long long)r->played * r->gap) {
    tc_fail(m, "played beat %ld in cycle %lld, after the abort in cycle %lld", r->played, p->cycle, r->abort_hi);
  }

  /* A landing shows on mode_rate from the next cycle. A rate other than the one at the start is the cause of
     an abort in the cycle after. */
  int epoch = eng_status(m, p->cycle) & ENG_EPOCH;
  bnq_model_beat(m->eng, p->cycle, p->tdata, p->sof, p->last);
  if ((eng_status(m, p->cycle) & ENG_EPOCH) != epoch) {
    m->rate_prev = m->rate;
    m->rate = m->pending_rate;
    m->rate_since = p->cycle + 1;
    if (m->rate != r->rate && r->active) run_abort(m, p->cycle + 2, p->cycle + 2);
  }
}

/* Probe on the engine input, called by the bound monitor. */
void bnq_tc_probe_in(long long cycle, const svBitVecVal *tdata, int sof, int last) {
  if (probe_head + probe_count == probe_cap) {
    if (probe_head > 0) {
      memmove(probe_q, probe_q + probe_head, sizeof(tc_probe) * (size_t)probe_count);
      probe_head = 0;
    }
    if (probe_count == probe_cap) {
      probe_cap = probe_cap ? 2 * probe_cap : 256;
      probe_q = realloc(probe_q, sizeof(tc_probe) * (size_t)probe_cap);
    }
  }
  tc_probe *p = &probe_q[probe_head + probe_count++];
  p->cycle = cycle;
  memcpy(p->tdata, tdata, sizeof(p->tdata));
  p->sof = sof != 0;
  p->last = last != 0;
}

/* TIME STEP */
static void run_end(tc_model *m, long long cycle) {
  tc_run *r = &m->run;
  if (!m->r.running || r->fall < 0 || cycle < r->fall) return;
  if (r->active) r->dropped += r->total - r->taken;
  m->r.running = 0;
  if (r->active) {
    r->active = 0;
    r->end = r->fall;
    m->r.done = 1;
  } else {
    m->r.aborted = 1;
    m->r.rate_change = rate_at(m, r->abort_at) != r->rate;
  }
  hist_push(m, r->fall);
}

/* Takes the probed beats, moves the engine model to the cycle, and applies
   every output beat released by then. */
void bnq_tc_step(void *h, long long cycle) {
  tc_model *m = h;
  tc_run *r = &m->run;
  if (cycle > m->now) m->now = cycle;
  regs_show(m, cycle);
  run_end(m, cycle);
  regs_reach(m, cycle);
  while (probe_count > 0 && probe_q[probe_head].cycle <= cycle) {
    played_beat(m, &probe_q[probe_head]);
    probe_head++;
    probe_count--;
  }
  /* a due beat that did not come bounds an open abort */
  if (!r->active && r->abort_lo >= 0 && r->abort_lo < r->abort_hi && r->t0 >= 0 && r->played < r->total) {
    long long due = r->t0 + (long long)r->played * r->gap;
    if (due <= cycle && due < r->abort_hi) {
      if (due < r->abort_lo)
        tc_fail(m, "played beat %ld due in cycle %lld never came, the abort takes effect from cycle %lld", r->played,
                due, r->abort_lo);
      abort_narrow(m, r->abort_lo, due);
    }
  }
  if (!r->active && r->abort_lo >= 0 && r->abort_lo == r->abort_hi && r->t0 >= 0 && r->played < r->total) {
    long long due = r->t0 + (long long)r->played * r->gap;
    if (due < r->play_until && due < cycle && due >= cycle - 1)
      tc_fail(m, "played beat %ld due in cycle %lld never came, the abort takes effect in cycle %lld", r->played, due,
              r->abort_lo);
  }

  bnq_model_busy(m->eng, cycle);
  tc_out o;
  while (bnq_model_out(m->eng, o.tdata, &o.tuser, &o.tlast, &o.release)) {
    outq_push(&m->tb_q, &o);
    outq_push(&m->cap_q, &o);
  }
  while (m->cap_q.count > 0 && m->cap_q.v[m->cap_q.head].release <= cycle) {
    take_output(m, &m->cap_q.v[m->cap_q.head]);
    m->cap_q.head++;
    m->cap_q.count--;
  }

  /* missing beats */
  if (r->active && r->t0 < 0 && r->wait_bursts == 0 && cycle - r->start > START_MAX &&
      cycle - r->mem_free > START_MAX) {
    tc_fail(m, "no beat played by cycle %lld, run started in cycle %lld", cycle, r->start);
    r->t0 = cycle;
    r->active = 0;
  }
  if (r->active && r->t0 >= 0 && r->played < r->total && cycle > r->t0 + (long long)r->played * r->gap + 1) {
    tc_fail(m, "played beat %ld due in cycle %lld never came", r->played, r->t0 + (long long)r->played * r->gap);
    r->played++;
  }
  if (r->active && r->t0 >= 0 && r->played == r->total && r->fall < 0) {
    long long due = r->t0 + (long long)(r->total - 1) * r->gap + TC_LATENCY;
    r->fall = r->fall_open = due + RUN_TAIL;
  }

  run_end(m, cycle);
}

int bnq_tc_out(void *h, svBitVecVal *tdata, int *tuser, int *tlast, long long *release_cycle) {
  tc_model *m = h;
  if (m->tb_q.count == 0) return 0;
  tc_out *o = &m->tb_q.v[m->tb_q.head];
  memcpy(tdata, o->tdata, sizeof(o->tdata));
  *tuser = o->tuser;
  *tlast = o->tlast;
  *release_cycle = o->release;
  m->tb_q.head++;
  m->tb_q.count--;
  return 1;
}

/* Run state for the testbench: 0 idle, 1 running, and the DONE cycle once it is known. */
int bnq_tc_running(void *h, long long *done_cycle) {
  tc_model *m = h;
  const tc_run *r = &m->run;
  *done_cycle = r->end;
  if (r->active && r->t0 >= 0) *done_cycle = r->t0 + (long long)(r->total - 1) * r->gap + TC_LATENCY + RUN_TAIL;
  return r->active;
}

/* Cycles from which RUNNING can be low, the second one once it is sure; -1 before they are known. */
void bnq_tc_fall(void *h, long long *first, long long *last) {
  tc_model *m = h;
  const tc_run *r = &m->run;
  *first = *last = -1;
  if (r->fall >= 0) {
    *first = r->fall;
    *last = r->fall_open;
  } else if (r->active && r->t0 >= 0) {
    bnq_tc_running(h, first);
    *last = *first;
  }
}

/* Ports seen in a cycle: rready, mode_rate against the epoch in force, and
   s_axis_tready, which is low while a run is running. */
void bnq_tc_ports(void *h, long long cycle, int rready, int mode_rate, int tready_port) {
  tc_model *m = h;
  const tc_run *r = &m->run;
  if (!rready) m->rready_low = cycle;
  long long ignored_from = r->start + (r->start_exact ? 1 : WRITE_TOL + 1);
  if (tready_port && m->r.running && cycle > ignored_from && (r->fall < 0 || cycle < r->fall) &&
      m->tready_fail != cycle - 1)
    tc_fail(m, "s_axis_tready high in cycle %lld during the run started in cycle %lld", cycle, r->start);
  m->tready_fail = tready_port && m->r.running ? cycle : -2;
  int want = rate_at(m, cycle);
  if (mode_rate != want && m->rate_fail != cycle - 1)
    tc_fail(m, "mode_rate %d in cycle %lld, expected %d", mode_rate, cycle, want);
  m->rate_fail = mode_rate != want ? cycle : -2;
}

/* Cycle sampled by the last register read beat, -1 when only a range of cycles was known. */
long long bnq_tc_sampled(void *h) { return ((tc_model *)h)->sampled; }

long long bnq_tc_timed_beats(void *h) { return ((tc_model *)h)->timed_beats; }

int bnq_tc_run_rate(void *h) { return ((tc_model *)h)->run.rate; }

long long bnq_tc_dropped(void *h) { return ((tc_model *)h)->run.dropped; }

long long bnq_tc_played(void *h) { return ((tc_model *)h)->run.played; }

long long bnq_tc_first_beat(void *h) { return ((tc_model *)h)->run.t0; }

/* AXI */
static int region_of(int addr) {
  int r = (addr >> 16) & 0xF;
  if (r == MEM_PLAY || r == MEM_CAPT) return r;
  if (r == REGION_REGS && (addr & 0xFFFF) < 0x24) return REGION_REGS;
  return REGION_NONE;
}

int bnq_tc_beat_addr(int addr, int len, int size, int burst, int beat) {
  int bytes = 1 << size;
  if (burst == 0) return addr;
  if (burst == 2) {
    /* every beat after the first is aligned to the size */
    int total = bytes * (len + 1);
    int lower = addr / total * total;
    if (beat == 0) return addr;
    return lower + (addr / bytes * bytes - lower + beat * bytes) % total;
  }
  return beat == 0 ? addr : (addr / bytes * bytes) + beat * bytes;
}

static int mem_in_use(tc_model *m, int region, long long cycle, int *amb) {
  tc_run *r = &m->run;
  int use = region == MEM_PLAY || (region == MEM_CAPT && (r->capture || r->compare));
  *amb = 0;
  if (!use || r->start == 0) return 0;
  long long end = r->fall;
  if (cycle >= r->start - EDGE_TOL && cycle <= r->start + EDGE_TOL) *amb = 1;
  if (end >= 0 && cycle >= end - EDGE_TOL && cycle <= end + EDGE_TOL) *amb = 1;
  return cycle >= r->start && (end < 0 || cycle < end);
}

static tc_burst *burst_new(tc_model *m) {
  for (int i = 0; i < MAX_BURSTS; i++)
    if (!m->bursts[i].used) {
      tc_burst *b = &m->bursts[i];
      free(b->buf);
      memset(b, 0, sizeof(*b));
      b->used = 1;
      return b;
    }
  tc_fail(m, "more than %d bursts outstanding in the model", MAX_BURSTS);
  return 0;
}

/* Response of a burst, the worst of its beats */
static int burst_resp(const tc_burst *b) { return b->outside ? RESP_DECERR : b->resp; }

/* Checks a burst at its acceptance and returns the response of the burst, the worst of its beats. */
static int burst_accept(tc_model *m, long long cycle, int write, int id, int addr, int len, int size, int burst) {
  tc_burst *b = burst_new(m);
  if (!b) return RESP_SLVERR;
  b->write = write;
  b->id = id;
  b->addr = addr;
  b->len = len;
  b->size = size;
  b->burst = burst;
  b->accept = cycle;
  b->worst_seen = 0;
  int region = region_of(addr);
  int unmapped = region == REGION_NONE;
  int wrap_bad = burst == 2 && len != 1 && len != 3 && len != 7 && len != 15;
  int cross = 0;
  if (burst == 1 && size <= 3) {
    int first = addr >> 12;
    int lastb = bnq_tc_beat_addr(addr, len, size, burst, len);
    cross = (lastb >> 12) != first;
  }
  int illegal = size > 3 || wrap_bad || cross || burst == 3;

  /* A legal WRAP from past TC_SLICE is decoded by beat and takes the region it wraps into. */
  int outside = 0;
  if (!illegal) {
    for (int k = 1; k <= len && region == REGION_NONE; k++)
      region = region_of(bnq_tc_beat_addr(addr, len, size, burst, k));
    for (int k = 0; k <= len && !outside; k++)
      if (region_of(bnq_tc_beat_addr(addr, len, size, burst, k)) != region) outside = 1;
  }
  b->region = region;
  if (illegal)
    b->resp = unmapped ? RESP_DECERR : RESP_SLVERR;
  else if (region == REGION_NONE)
    b->resp = RESP_DECERR;
  else {
    int amb = 0;
    int busy = region != REGION_REGS && mem_in_use(m, region, cycle, &amb);
    b->resp = busy ? RESP_SLVERR : RESP_OKAY;
    b->busy = busy || amb;
    b->amb = region != REGION_REGS && amb;
    b->outside = outside;
  }
  return b->amb ? RESP_OKAY_OR_SLVERR : burst_resp(b);
}

/* Response of the beat at address a */
static int beat_resp(const tc_burst *b, int a) {
  return b->outside && region_of(a) != b->region ? RESP_DECERR : b->resp;
}

static tc_burst *burst_find(tc_model *m, int write, int id, int need_beats) {
  tc_burst *best = 0;
  for (int i = 0; i < MAX_BURSTS; i++) {
    tc_burst *b = &m->bursts[i];
    if (!b->used || b->write != write) continue;
    if (id >= 0 && b->id != id) continue;
    if (need_beats && b->beats > b->len) continue;
    if (!best || b->accept < best->accept || (b->accept == best->accept && b < best)) best = b;
  }
  return best;
}

/* The run may read the playback memory after the last data beat of every earlier burst. */
static void burst_early_free(tc_model *m, tc_burst *b, long long cycle) {
  if (b->early && m->run.early_bursts > 0) {
    m->run.early_bursts--;
    if (cycle > m->run.early_free) m->run.early_free = cycle;
  }
  b->early = 0;
}

static void burst_last_beat(tc_model *m, tc_burst *b, long long cycle) {
  burst_early_free(m, b, cycle);
  if (b->before_start && m->run.wait_bursts > 0) {
    m->run.wait_bursts--;
    if (cycle > m->run.mem_free) m->run.mem_free = cycle;
  }
  b->before_start = 0;
}

static void burst_retire(tc_model *m, tc_burst *b, long long cycle) {
  burst_last_beat(m, b, cycle);
  free(b->buf);
  b->buf = 0;
  b->used = 0;
}

/* A strobe outside the lanes of a narrow or unaligned beat writes nothing. */
static void mem_write(tc_model *m, int region, long long cycle, int addr, int size, const uint32_t *data, int strb,
                      int exact) {
  int lane = addr & ~7;
  int lo = addr & 7, hi = (addr & ~((1 << size) - 1) & 7) + (1 << size);
  strb &= (0xFF << lo) & ~(0xFF << hi);
  for (int j = 0; j < 8; j++) {
    if (!((strb >> j) & 1)) continue;
    uint8_t v = (uint8_t)(data[j / 4] >> (8 * (j % 4)));
    if (region == REGION_REGS) continue;
    long a = (lane & 0xFFFF) + j;
    m->mem[region][a] = v;
    m->known[region][a] = 1;
    if (region == MEM_CAPT) m->alt_valid[a] = 0;
  }
  if (region == REGION_REGS) {
    int off = lane & 0xFFF8;

    /* A beat without a strobe in its lanes may or may not count as reaching the registers. */
    if ((off >> 2) < R_N) {
      tc_reg_beat *rb = &m->reg_beats[m->reg_beat_count++ % MAX_REG_BEATS];
      rb->reach = cycle + 1;
      rb->exact = exact && strb != 0;
    }
    /* The upper half first, so that a start sees a TC_LEN written in the same beat. */
    for (int half = 1; half >= 0; half--) {
      int bytes = (strb >> (4 * half)) & 0xF;
      int n = (off >> 2) + half;
      if (bytes && n < R_N) reg_queue(m, cycle, n, data[half], (uint32_t)bytes, exact);
    }
  }
}

/* The B channel surely has room when no other write burst waits for its response. */
static int write_timed(tc_model *m, const tc_burst *b, const tc_wbeat *w) {
  if (b->accept > w->cycle) return 0;
  for (int i = 0; i < MAX_BURSTS; i++) {
    const tc_burst *o = &m->bursts[i];
    if (o != b && o->used && o->write) return 0;
  }
  return 1;
}

static void wbeat_apply(tc_model *m, tc_burst *b, const tc_wbeat *w) {
  int a = bnq_tc_beat_addr(b->addr, b->len, b->size, b->burst, b->beats);
  int last = b->beats == b->len;
  if (w->last != last) tc_fail(m, "testbench: wlast %d on beat %d of a %d-beat burst", w->last, b->beats, b->len + 1);
  if (beat_resp(b, a) == RESP_OKAY && !b->amb) {
    mem_write(m, b->region, w->cycle, a, b->size, w->data, w->strb, write_timed(m, b, w));
  } else if (b->amb) {
    b->buf = realloc(b->buf, sizeof(tc_wbeat) * (size_t)(b->nbuf + 1));
    b->buf[b->nbuf] = *w;
    b->buf[b->nbuf].strb = w->strb | (a << 8);
    b->nbuf++;
  }
  if (last) burst_last_beat(m, b, w->cycle);
  b->beats++;
}

static void wq_drain(tc_model *m) {
  while (m->wq_count > 0) {
    tc_burst *b = burst_find(m, 1, -1, 1);
    if (!b) return;
    wbeat_apply(m, b, &m->wq[m->wq_head]);
    m->wq_head = (m->wq_head + 1) % MAX_WBEATS;
    m->wq_count--;
  }
}

int bnq_tc_aw(void *h, long long cycle, int id, int addr, int len, int size, int burst) {
  tc_model *m = h;
  int resp = burst_accept(m, cycle, 1, id, addr, len, size, burst);
  wq_drain(m);
  return resp;
}

void bnq_tc_w(void *h, long long cycle, const svBitVecVal *data, int strb, int last) {
  tc_model *m = h;
  if (m->wq_count == MAX_WBEATS) {
    tc_fail(m, "more than %d write beats ahead of their address", MAX_WBEATS);
    return;
  }
  tc_wbeat *w = &m->wq[(m->wq_head + m->wq_count) % MAX_WBEATS];
  w->cycle = cycle;
  w->data[0] = data[0];
  w->data[1] = data[1];
  w->strb = strb & 0xFF;
  w->last = last;
  m->wq_count++;
  wq_drain(m);
}

/* Checks a write response. Returns the expected response. */
int bnq_tc_b(void *h, long long cycle, int id, int resp) {
  tc_model *m = h;
  tc_burst *b = burst_find(m, 1, id, 0);
  if (!b) {
    tc_fail(m, "bresp with id %d and no burst outstanding", id);
    return -1;
  }
  if (b->beats <= b->len) tc_fail(m, "bresp for id %d before the last write beat", id);
  int want = burst_resp(b);
  if (b->amb) {
    if (resp != RESP_OKAY && resp != RESP_SLVERR)
      tc_fail(m, "bresp %d for a burst at 0x%05x near a run edge, expected OKAY or SLVERR", resp, b->addr);
    else if (resp == RESP_OKAY)
      for (int i = 0; i < b->nbuf; i++) {
        const tc_wbeat *w = &b->buf[i];
        mem_write(m, b->region, w->cycle, w->strb >> 8, b->size, w->data, w->strb & 0xFF, 0);
      }
    want = resp;
  } else if (resp != want) {
    tc_fail(m, "bresp %d for the burst at 0x%05x (len %d size %d burst %d, accepted in cycle %lld), expected %d", resp,
            b->addr, b->len + 1, b->size, b->burst, b->accept, want);
  }
  burst_retire(m, b, cycle);
  return want;
}

/* A register read may show its value from the cycle the address was first presented. */
int bnq_tc_ar(void *h, long long cycle, long long presented, int id, int addr, int len, int size, int burst) {
  tc_model *m = h;
  int resp = burst_accept(m, cycle, 0, id, addr, len, size, burst);
  tc_burst *b = 0;
  int others = 0;
  for (int i = 0; i < MAX_BURSTS; i++) {
    tc_burst *o = &m->bursts[i];
    if (o->used && !o->write && o->accept == cycle && !b) {
      b = o;
      continue;
    }
    if (o->used && (!o->write || o->region == REGION_REGS)) others++;
  }
  if (b) {
    b->presented = presented < cycle ? presented : cycle;
    b->timed = others == 0;
  }
  return resp;
}

/* Whether a register write beat reaches the registers in a cycle: 1 surely, -1 perhaps, 0 not. */
static int reg_beat_at(const tc_model *m, long long cycle) {
  int hit = 0;
  long first = m->reg_beat_count > MAX_REG_BEATS ? m->reg_beat_count - MAX_REG_BEATS : 0;
  for (long i = first; i < m->reg_beat_count; i++) {
    const tc_reg_beat *rb = &m->reg_beats[i % MAX_REG_BEATS];
    if (rb->exact && rb->reach == cycle) return 1;
    if (!rb->exact && cycle >= rb->reach && cycle <= rb->reach + WRITE_TOL) hit = -1;
  }
  return hit;
}

/* An idle read channel with rready high since the AR handshake reads beat 0 in cycle accept + 2 and
   each later beat in the next cycle, but a beat waits a cycle for a write beat that reaches the
   registers then. A write beat whose reach is not exact leaves the rest of the burst untimed. */
static void read_sample(tc_model *m, tc_burst *b) {
  if (!b->timed || m->rready_low >= b->accept) return;
  long long s = b->beats == 0 ? b->accept + READ_ISSUE : b->sample + 1;
  int hit;
  while ((hit = reg_beat_at(m, s)) > 0) s++;
  if (hit < 0) b->timed = 0;
  b->sample = s;
}

/* Checks a read beat against the memories or the register history. Returns
   -1 for a beat of no outstanding burst, 1 for a beat that failed a check. */
int bnq_tc_r(void *h, long long cycle, int id, const svBitVecVal *data, int resp, int last) {
  tc_model *m = h;
  tc_burst *b = burst_find(m, 0, id, 1);
  if (!b) {
    tc_fail(m, "read beat with id %d and no burst outstanding", id);
    return -1;
  }
  long before = m->errors;
  int a = bnq_tc_beat_addr(b->addr, b->len, b->size, b->burst, b->beats);
  int is_last = b->beats == b->len;
  if (last != is_last)
    tc_fail(m, "rlast %d on beat %d of a %d-beat read at 0x%05x", last, b->beats, b->len + 1, b->addr);
  int want = beat_resp(b, a);
  if (b->amb) {
    if (b->beats == 0) b->worst_seen = resp;
    if ((resp != RESP_OKAY && resp != RESP_SLVERR) || resp != b->worst_seen)
      tc_fail(m, "rresp %d on beat %d of a read at 0x%05x near a run edge", resp, b->beats, b->addr);
    want = resp;
  } else if (resp != want) {
    tc_fail(m, "rresp %d on beat %d of the read at 0x%05x (len %d size %d burst %d), expected %d", resp, b->beats,
            b->addr, b->len + 1, b->size, b->burst, want);
  }

  /* a beat past the registers keeps its cycle in the schedule of the burst */
  if (want == RESP_DECERR && b->outside) read_sample(m, b);
  if (want == RESP_OKAY && b->region < REGION_REGS) {
    int lane = (a & 0xFFF8);
    for (int j = 0; j < 8; j++) {
      long x = lane + j;
      uint8_t got = (uint8_t)(data[j / 4] >> (8 * (j % 4)));
      if (!m->known[b->region][x]) continue;
      uint8_t exp = m->mem[b->region][x];
      int ok = got == exp;
      if (!ok && b->region == MEM_CAPT && m->alt_valid[x]) ok = m->alt_valid[x] == 2 || got == m->alt[x];
      if (!ok) {
        tc_fail(m, "read of %s byte 0x%04lx: 0x%02x, expected 0x%02x", b->region == MEM_PLAY ? "playback" : "capture",
                x, got, exp);
        break;
      }
    }
  } else if (want == RESP_OKAY) {
    int off = a & 0xFFF8;
    long long lo = b->accept, hi = cycle;
    read_sample(m, b);
    if (b->timed && m->rready_low < b->accept) {
      lo = hi = b->sample;
      if (hi > cycle)
        tc_fail(m, "read beat %d of the burst accepted in cycle %lld answered in cycle %lld, before its issue cycle",
                b->beats, b->accept, cycle);
    }
    m->sampled = lo == hi ? lo : -1;
    if (lo == hi) m->timed_beats++;
    for (int half = 0; half < 2; half++) {
      int n = (off >> 2) + half;
      uint32_t w, got = data[half];
      if (n >= R_N) {
        if (got != 0) tc_fail(m, "read of test-chip offset 0x%02x: 0x%08x, expected 0", 4 * n, got);
        continue;
      }
      if (!reg_check(m, n, lo, hi, got, &w))
        tc_fail(m,
                "read of test-chip register 0x%02x sampling cycles %lld to %lld: 0x%08x, expected 0x%08x "
                "(run from %lld, first beat %lld, end %lld, abort %lld)",
                4 * n, lo, hi, got, w, m->run.start, m->run.t0, m->run.end, m->run.abort_at);
    }
  } else if (resp == RESP_DECERR || b->busy) {
    if (data[0] != 0 || data[1] != 0)
      tc_fail(m, "read beat with response %d at 0x%05x returned data 0x%08x%08x", resp, a, data[1], data[0]);
  }
  b->beats++;
  if (b->beats + READ_AHEAD > b->len) burst_early_free(m, b, cycle);
  if (b->beats > b->len) burst_retire(m, b, cycle);
  return m->errors != before;
}

/* An rst_n that cuts a write leaves each word old or new, which the model does not predict, so
   the testbench checks the memory itself and the model stops checking its reads. */
void bnq_tc_forget(void *h, int region) {
  tc_model *m = h;
  memset(m->known[region], 0, TC_MEM_BYTES);
  if (region == MEM_CAPT) memset(m->alt_valid, 0, TC_MEM_BYTES);
}

/* Every burst answered. */
int bnq_tc_outstanding(void *h) {
  tc_model *m = h;
  int n = 0;
  for (int i = 0; i < MAX_BURSTS; i++) n += m->bursts[i].used;
  return n + m->wq_count;
}

/* Register state as the model holds it now, for test intent checks. */
int bnq_tc_reg(void *h, int offset) {
  tc_model *m = h;
  if (m->next_from < 0) return (int)reg_value(&m->r, &m->r, offset >> 2);

  /* a write that reached the registers, as it will show in the next cycle */
  tc_regs v = m->r;
  v.ctrl = m->next.ctrl;
  v.len = m->next.len;
  v.skip = m->next.skip;
  v.slice = m->next.slice;
  v.refused = m->next.refused;
  if (m->next_start) {
    v.running = 1;
    v.done = v.aborted = v.refused = v.full = v.rate_change = 0;
    v.rot[0] = v.rot[1] = v.swap = 0;
    v.err[0] = v.err[1] = v.count = v.capt = 0;
  }
  return (int)reg_value(&v, &v, offset >> 2);
}
