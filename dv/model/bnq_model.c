#include <limits.h>
#include <stdlib.h>
#include <string.h>

#include "bnq_model_int.h"

/* REGISTER MAP */
enum {
  REG_ID = 0x000,
  REG_CTRL = 0x004,
  REG_COMMIT = 0x008,
  REG_STATUS = 0x00C,
  REG_ERR = 0x010,
  REG_IRQ_EN = 0x014,
  REG_LATENCY = 0x018,
  REG_VERSION = 0x01C,
  REG_SHADOW = 0x020,
  REG_SHAPE = 0x080,
  REG_CNT = 0x100,
  REG_TAPS = 0x400,
  REG_TAP_SNAP = 0x600,
  REG_BANK = 0x1000
};

enum { ERR_OVERRUN, ERR_LATE, ERR_CMT_RANGE, ERR_CMT_BUDGET, ERR_CMT_BUSY, ERR_SAT, ERR_SLIP, ERR_SING, ERR_SHORT, ERR_APB };

enum { SH_MODE, SH_AGC, SH_AGC_TARGET, SH_EQ, SH_CMA_R, SH_DD, SH_SING, SH_CPR, SH_SLIP, SH_NCO_F0, SH_OUTP, SH_N };

static const uint32_t shadow_mask[SH_N] = {0x33,       0xFFFF00F1, 0xFFFF, 0x1F1FF71F, 0xFFFFFF, 0xFFFF00F1,
                                           0xF1,       0x3FF71F73, 0xFFFF, 0xFFFFFF,   0x303};
static const uint32_t shadow_reset[SH_N] = {0x0,        0x01000081, 0x8000, 0x1414000F, 0x8000, 0x0,
                                            0xE0,       0x3F000731, 0x1C00, 0x0,        0x2};

#define SHAPE0_MASK 0x3F3F3F3Fu
#define SHAPE1_MASK 0x0F7FFFFFu
#define TAP_MASK 0x0FFF0FFFu

/* STATUS.DP_RESET falls no earlier than this many cycles after the write that set it */
#define DP_REOPEN 259

/* BEATS AND OUTPUTS */
typedef struct {
  long long arrival;
  uint32_t tdata[8];
  int sof, honoured;
  const bnq_cfg *cfg;
  int landing, new_seg, sstart, rstart, short_tlast;
  long change;
  long first_slot;
  int nslots;
  int lost;
  long seq; /* its place among the beats that entered the cutter */
} beat_t;

typedef struct {
  uint32_t tdata[5];
  int tuser, tlast;
  long seq;
  const bnq_cfg *cfg;
  int start, shown; /* shown: handed to the monitor */
} out_t;

/* READINESS */
#define UNITS 3
#define PAD_CYCLES 40

static const int unit_delay[UNITS] = {6, 18, 43};

/* one data slot or pad as it is cut */
typedef struct {
  long long cut;
  int pad, first;
  long seg;
  int look[UNITS];
  long long enter[UNITS + 1]; /* enter[0]: into bnq_mimo, enter[U]: out of unit U */
  long long pass[UNITS];
} tslot_t;

/* timing of one beat that entered the cutter */
typedef struct {
  long long arrival, leave;
  long last;
  int known, late, lost;
} tbeat_t;

typedef struct {
  int stream_open;
  long seg_beats;
  int next_rstart;
  int force_seg;
} stream_t;

typedef struct {
  bnq_eng eng;

  /* registers */
  uint32_t ctrl, irq_en, err;
  uint32_t shadow[SH_N];
  uint32_t taps[4][15];
  bnq_mon mon;
  uint32_t read_mask;
  uint32_t shape[2][2];
  uint32_t bank[2][512];

  /* counters, as a running total less the value at the last clear */
  uint64_t cnt_overrun, cnt_late, cnt_short, cnt_in, cnt_out;
  long long *rel; /* leaving cycles of output beats not yet left, negative when late */
  long rel_head, rel_count, rel_cap;
  uint64_t base_sat[SP_N], base_slip[2], base_sing;
  long long clear_at; /* cycle of the last CNT_CLEAR */

  /* settings sets and epoch changes */
  bnq_cfg *cfgs;
  bnq_cfg *cur, *pending;
  long long accept_cycle;
  int epoch;
  long change_next, inflight, dp_change;
  long long busy_end;
  int inflight_old_bank;

  /* rate shown on mode_rate: the old one until rate_from, then that of cur */
  int rate_before;
  long long rate_from;

  /* datapath reset and its drain */
  long long dp_set, dp_fall;

  /* input buffer */
  int has_cut, has_wait;
  long long cut_end;
  beat_t wait;
  stream_t wait_snap;
  stream_t st;
  long lstart;

  /* beats in the datapath and expected outputs */
  beat_t *beats;
  long beat_head, beat_count, beat_cap;
  out_t *outs;
  long out_head, out_count, out_cap;

  long long now;

  /* slot stream and beat timing */
  tslot_t *ts;
  long ts_base, ts_count, ts_cap;
  long ts_done[UNITS]; /* slots each unit has passed */
  long ts_seg;
  int ts_first;
  int pad_on;
  long long pad_next, pad_end;
  long long last_cut;
  tbeat_t *tb;
  long tb_base, tb_count, tb_cap, tb_resolved;
  long busy_seq;
  long busy_change;
  int out_late;
} model_t;

/* SETTINGS */
static bnq_cfg *cfg_new(model_t *m) {
  bnq_cfg *c = calloc(1, sizeof(*c));
  c->next = m->cfgs;
  m->cfgs = c;
  return c;
}

static void cfg_from_regs(model_t *m, bnq_cfg *c, int restart) {
  const uint32_t *r = m->shadow;
  c->rate = (int)(r[SH_MODE] & 3);
  c->S = c->rate == 0 ? 4 : c->rate == 1 ? 2 : 1;
  c->fmt = (int)((r[SH_MODE] >> 4) & 3);
  c->agc_en = (int)(r[SH_AGC] & 1);
  c->agc_shift = (int)((r[SH_AGC] >> 4) & 0xF);
  c->agc_init = (int)(r[SH_AGC] >> 16);
  c->agc_target = (int)(r[SH_AGC_TARGET] & 0xFFFF);
  c->ntaps = (int)(r[SH_EQ] & 0xF);
  c->adapt_en = (int)((r[SH_EQ] >> 4) & 1);
  c->adapt_blk = (int)((r[SH_EQ] >> 8) & 7);
  c->cma_blocks = (int)((r[SH_EQ] >> 12) & 0xF);
  c->mu_cma = (int)((r[SH_EQ] >> 16) & 0x1F);
  c->mu_dd = (int)((r[SH_EQ] >> 24) & 0x1F);
  c->cma_r = (int)(r[SH_CMA_R] & 0xFFFFFF);
  c->dd_en = (int)(r[SH_DD] & 1);
  c->dd_hold = (int)((r[SH_DD] >> 4) & 0xF);
  c->dd_thr = (int)(r[SH_DD] >> 16);
  c->sing_en = (int)(r[SH_SING] & 1);
  c->sing_thr = (int)((r[SH_SING] >> 4) & 0xF);
  c->bps_p = (int)(r[SH_CPR] & 3);
  c->bps_n = (int)((r[SH_CPR] >> 4) & 7);
  c->dec_shift = (int)((r[SH_CPR] >> 8) & 0xF);
  c->fd_en = (int)((r[SH_CPR] >> 12) & 1);
  c->fd_blk = (int)((r[SH_CPR] >> 16) & 7);
  c->fd_ki = (int)((r[SH_CPR] >> 20) & 0x1F);
  c->fd_kp = (int)((r[SH_CPR] >> 25) & 0x1F);
  c->slip_thr = (int)(r[SH_SLIP] & 0xFFFF);
  c->nco_f0 = (int)((int32_t)(r[SH_NCO_F0] << 8) >> 8);
  c->out_shift = (int)(r[SH_OUTP] & 3);
  c->mlp_en = (int)((r[SH_OUTP] >> 8) & 1);
  c->mlp_bank = (int)((r[SH_OUTP] >> 9) & 1);
  c->restart = restart;
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++) {
      c->taps[f][k][0] = (int)((int32_t)(m->taps[f][k] << 20) >> 20);
      c->taps[f][k][1] = (int)((int32_t)(m->taps[f][k] << 4) >> 20);
    }
}

/* ERRORS AND COUNTERS */
static void collect_events(model_t *m) {
  bnq_eng *e = &m->eng;
  if (e->ev_sat) m->err |= 1u << ERR_SAT;
  if (e->ev_slip) m->err |= 1u << ERR_SLIP;
  if (e->ev_sing) m->err |= 1u << ERR_SING;
  e->ev_sat = e->ev_slip = e->ev_sing = 0;
}

static uint32_t cnt_read(uint64_t v) { return v > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)v; }

static void counters_clear(model_t *m) {
  m->cnt_overrun = m->cnt_late = m->cnt_short = m->cnt_in = m->cnt_out = 0;
  memcpy(m->base_sat, m->eng.sat, sizeof(m->base_sat));
  memcpy(m->base_slip, m->eng.slip_cnt, sizeof(m->base_slip));
  m->base_sing = m->eng.sing_cnt;
}

/* BUSY AND LOCKS */
static int busy_at(model_t *m, long long cycle) {
  if (m->pending) return 1;
  if (!m->inflight) return 0;
  return m->busy_end < 0 || cycle < m->busy_end;
}

static int bank_locked(model_t *m, int b, long long cycle) {
  if (m->cur->mlp_en && m->cur->mlp_bank == b) return 1;
  if (m->pending && m->pending->mlp_en && m->pending->mlp_bank == b) return 1;
  if (busy_at(m, cycle) && m->inflight_old_bank == b) return 1;
  return 0;
}

/* OUTPUT BEATS */
static long ts_end(const model_t *m) { return m->ts_base + m->ts_count; }

static tslot_t *ts_at(model_t *m, long k) { return &m->ts[k - m->ts_base]; }

static void ts_clear(model_t *m) {
  m->ts_base += m->ts_count;
  m->ts_count = 0;
  for (int u = 0; u < UNITS; u++) m->ts_done[u] = m->ts_base;
  m->ts_first = 1;
  m->pad_on = 0;
}

static void ts_push(model_t *m, long long cycle, int pad, const bnq_cfg *c) {
  long keep = m->ts_done[UNITS - 1] - 1;
  if (m->ts_count == m->ts_cap && keep > m->ts_base) {
    memmove(m->ts, m->ts + (keep - m->ts_base), sizeof(tslot_t) * (size_t)(ts_end(m) - keep));
    m->ts_count -= keep - m->ts_base;
    m->ts_base = keep;
  }
  if (m->ts_count == m->ts_cap) {
    m->ts_cap = m->ts_cap ? 2 * m->ts_cap : 1024;
    m->ts = realloc(m->ts, sizeof(tslot_t) * (size_t)m->ts_cap);
  }
  tslot_t *t = &m->ts[m->ts_count++];
  memset(t, 0, sizeof(*t));
  t->cut = cycle;
  t->pad = pad;
  t->first = m->ts_first;
  t->seg = m->ts_seg;
  t->enter[0] = cycle + 3;
  if (!pad) {
    int steps = 4 / c->S;
    t->look[0] = steps == 4 ? 3 : steps;
    t->look[1] = 8 * (c->bps_n + 1) / (2 * c->S);
    t->look[2] = steps;
  }
  m->ts_first = 0;
  m->last_cut = cycle;
}

/* Pads follow the last slot of a stream until a beat is cut, for at most PAD_CYCLES cycles. */
static void pads_until(model_t *m, long long cycle) {
  while (m->pad_on && m->pad_next <= cycle) {
    ts_push(m, m->pad_next, 1, 0);
    if (m->pad_next++ == m->pad_end) m->pad_on = 0;
  }
}

/* The slot that closes slot k in unit u, or -1 while it is not yet cut. */
static long ts_close(model_t *m, int u, long k) {
  tslot_t *t = ts_at(m, k);
  if (t->pad) return k;
  for (long j = k + 1; j <= k + t->look[u]; j++) {
    if (j >= ts_end(m)) return -1;
    tslot_t *n = ts_at(m, j);
    if (n->pad || n->seg != t->seg) return j;
  }
  return k + t->look[u];
}

static void ts_run(model_t *m) {
  for (int u = 0; u < UNITS; u++) {
    long limit = u == 0 ? ts_end(m) : m->ts_done[u - 1];
    while (m->ts_done[u] < ts_end(m)) {
      long k = m->ts_done[u];
      long n = ts_close(m, u, k);
      if (n < 0 || n >= limit) break;
      tslot_t *t = ts_at(m, k);
      long long g = ts_at(m, n)->enter[u];
      if (!t->first && g < ts_at(m, k - 1)->pass[u] + 1) g = ts_at(m, k - 1)->pass[u] + 1;
      t->pass[u] = g;
      t->enter[u + 1] = g + unit_delay[u];
      m->ts_done[u]++;
    }
  }
}

static void rel_push(model_t *m, long long v) {
  if (m->rel_head + m->rel_count == m->rel_cap) {
    memmove(m->rel, m->rel + m->rel_head, sizeof(long long) * (size_t)m->rel_count);
    m->rel_head = 0;
    if (m->rel_count == m->rel_cap) {
      m->rel_cap = m->rel_cap ? 2 * m->rel_cap : 256;
      m->rel = realloc(m->rel, sizeof(long long) * (size_t)m->rel_cap);
    }
  }
  m->rel[m->rel_head + m->rel_count++] = v;
}

static tbeat_t *tb_at(model_t *m, long seq) { return &m->tb[seq - m->tb_base]; }

/* A beat whose last slot has left bnq_mlp knows its leaving cycle. */
static void tb_resolve(model_t *m) {
  ts_run(m);
  while (m->tb_resolved < m->tb_base + m->tb_count) {
    tbeat_t *b = tb_at(m, m->tb_resolved);
    if (!b->lost) {
      if (b->last >= m->ts_done[UNITS - 1]) break;
      long long ready = ts_at(m, b->last)->enter[UNITS];
      b->late = ready > b->arrival + LATENCY - 4;
      b->leave = b->late ? ready + 4 : b->arrival + LATENCY;
      b->known = 1;
      rel_push(m, b->late ? -b->leave - 1 : b->leave);
      if (m->tb_resolved == m->busy_seq && m->inflight == m->busy_change) m->busy_end = b->leave + 1;
    }
    m->tb_resolved++;
  }
}

static void tb_add(model_t *m, beat_t *b) {
  long keep = m->tb_resolved;
  if (m->out_count > 0 && m->outs[m->out_head].seq < keep) keep = m->outs[m->out_head].seq;
  for (long i = m->beat_head; i < m->beat_count; i++)
    if (m->beats[i].seq < keep) keep = m->beats[i].seq;
  if (m->tb_count == m->tb_cap && keep > m->tb_base) {
    memmove(m->tb, m->tb + (keep - m->tb_base), sizeof(tbeat_t) * (size_t)(m->tb_base + m->tb_count - keep));
    m->tb_count -= keep - m->tb_base;
    m->tb_base = keep;
  }
  if (m->tb_count == m->tb_cap) {
    m->tb_cap = m->tb_cap ? 2 * m->tb_cap : 1024;
    m->tb = realloc(m->tb, sizeof(tbeat_t) * (size_t)m->tb_cap);
  }
  b->seq = m->tb_base + m->tb_count;
  tbeat_t *t = &m->tb[m->tb_count++];
  memset(t, 0, sizeof(*t));
  t->arrival = b->arrival;
  t->last = ts_end(m) - 1;
}

/* Output beats go to the monitor in order once their leaving cycle is known. */
static void mon_feed(model_t *m) {
  for (long i = m->out_head; i < m->out_head + m->out_count; i++) {
    out_t *o = &m->outs[i];
    if (o->shown) continue;
    tbeat_t *t = tb_at(m, o->seq);
    if (!t->known) break;
    bnq_mon_beat(&m->mon, t->leave, o->tdata, o->cfg, o->start);
    o->shown = 1;
  }
}

static void out_push(model_t *m, const out_t *o) {
  if (m->out_head + m->out_count == m->out_cap) {
    if (m->out_head > 0) {
      memmove(m->outs, m->outs + m->out_head, sizeof(out_t) * (size_t)m->out_count);
      m->out_head = 0;
    }
    if (m->out_count == m->out_cap) {
      m->out_cap = m->out_cap ? 2 * m->out_cap : 256;
      m->outs = realloc(m->outs, sizeof(out_t) * (size_t)m->out_cap);
    }
  }
  m->outs[m->out_head + m->out_count++] = *o;
}

static void emit_beat(model_t *m, beat_t *b) {
  bnq_eng *e = &m->eng;
  const bnq_cfg *c = b->cfg;
  out_t o;
  memset(&o, 0, sizeof(o));
  int sat = 0, slip = 0, nocorr = 0;
  for (int q = 0; q < b->nslots; q++) {
    bnq_slot *s = bnq_eng_slot(e, b->first_slot + q);
    int slot_sat = 0;
    slip |= s->slip[0] | s->slip[1];
    for (int l = 0; l < c->S; l++) {
      int sym = q * c->S + l;
      if (!s->corr[l]) nocorr = 1;
      for (int p = 0; p < 2; p++)
        for (int k = 0; k < 2; k++) {
          int64_t val = bnq_sat(bnq_rnd(s->v[l][p][k] + s->c[l][p][k], c->out_shift), 10, &slot_sat);
          int bit = 40 * sym + 10 * (2 * p + k);
          uint64_t field = (uint64_t)val & 0x3FF;
          o.tdata[bit >> 5] |= (uint32_t)(field << (bit & 31));
          if ((bit & 31) > 22) o.tdata[(bit >> 5) + 1] |= (uint32_t)(field >> (32 - (bit & 31)));
        }
    }
    if (s->done_mark && s->done_change && s->done_change == m->inflight && !b->lost) {
      m->busy_seq = b->seq;
      m->busy_change = s->done_change;
      if (tb_at(m, b->seq)->known) m->busy_end = tb_at(m, b->seq)->leave + 1;
    }
    bnq_eng_add_sat(e, s, SP_OUT, slot_sat);
    sat |= slot_sat > 0;
  }
  o.tuser = (b->sof ? 1 : 0) | (sat ? 2 : 0) | (slip ? 4 : 0) | (nocorr ? 8 : 0);
  o.tlast = b->honoured;
  o.seq = b->seq;
  o.cfg = c;
  o.start = b->landing || b->rstart;
  if (!b->lost) {
    out_push(m, &o);
    mon_feed(m);
  }
}

/* Runs the datapath as far as the input allows and queues every finished beat. */
static void advance(model_t *m) {
  bnq_eng *e = &m->eng;
  tb_resolve(m);
  mon_feed(m);
  bnq_mon_pump(&m->mon, e);
  while (m->beat_head < m->beat_count) {
    beat_t *b = &m->beats[m->beat_head];
    if (e->p_mlp < b->first_slot + b->nslots) break;
    emit_beat(m, b);
    m->beat_head++;
  }
  if (m->beat_head > 1024) {
    memmove(m->beats, m->beats + m->beat_head, sizeof(beat_t) * (size_t)(m->beat_count - m->beat_head));
    m->beat_count -= m->beat_head;
    m->beat_head = 0;
  }
  long keep = e->p_mlp;
  if (m->beat_head < m->beat_count && m->beats[m->beat_head].first_slot < keep) keep = m->beats[m->beat_head].first_slot;
  bnq_eng_trim(e, keep - 64);
  collect_events(m);
}

/* INPUT BUFFER */
/* A beat entering the cutter can no longer be dropped, so its slots are made here. */
static void beat_enter(model_t *m, beat_t *b, long long entry) {
  bnq_eng *e = &m->eng;
  const bnq_cfg *c = b->cfg;
  int nslots = 4 / c->S;
  m->has_cut = 1;
  m->cut_end = entry + nslots - 1;
  bnq_mon_enter(&m->mon, b->arrival, e->base + e->count);

  pads_until(m, entry - 1);
  m->pad_on = 0;
  if (b->new_seg || m->st.force_seg) {
    m->ts_seg++;
    bnq_eng_new_seg(e);
    m->st.force_seg = 0;
  }
  for (int q = 0; q < nslots; q++) ts_push(m, entry + q, 0, c);
  tb_add(m, b);
  if (b->honoured) {
    m->pad_on = 1;
    m->pad_next = entry + nslots;
    m->pad_end = entry + nslots - 1 + PAD_CYCLES;
  }
  b->first_slot = e->base + e->count;
  b->nslots = nslots;
  for (int q = 0; q < nslots; q++) {
    long g = e->base + e->count;
    bnq_slot *s = bnq_eng_push(e);
    s->cfg = c;
    s->seg = e->seg_base + e->seg_count - 1;
    s->pos = bnq_eng_seg(e, s->seg)->count++;
    s->beat = 1;
    if (q == 0) {
      s->estart = b->landing || b->rstart;
      s->restart = b->landing && c->restart;
      s->rstart = b->rstart;
      s->sstart = b->sstart;
      s->change = b->change;
      if (s->estart) m->lstart = g;
    }
    s->lstart = m->lstart;
    int raw[8][2][2];
    for (int k = 0; k < 2 * c->S; k++) {
      uint32_t word = b->tdata[2 * c->S * q + k];
      for (int p = 0; p < 2; p++)
        for (int r = 0; r < 2; r++) raw[k][p][r] = (int8_t)((word >> (8 * (2 * p + r))) & 0xFF);
    }
    bnq_agc_slot(e, s, raw);
  }
  if (b->honoured) bnq_eng_close_seg(e);
  if (b->rstart) m->dp_change = 0;
  if (b->short_tlast) {
    m->cnt_short++;
    m->err |= 1u << ERR_SHORT;
  }

  if (m->beat_count == m->beat_cap) {
    m->beat_cap = m->beat_cap ? 2 * m->beat_cap : 256;
    m->beats = realloc(m->beats, sizeof(beat_t) * (size_t)m->beat_cap);
  }
  m->beats[m->beat_count++] = *b;
  advance(m);
}

static long long wait_entry(model_t *m) {
  long long entry = m->wait.arrival + 1;
  if (m->has_cut && m->cut_end + 1 > entry) entry = m->cut_end + 1;
  return entry;
}

static void set_time(model_t *m, long long cycle) {
  if (cycle > m->now) m->now = cycle;
  if (m->has_wait && wait_entry(m) <= m->now) {
    long long entry = wait_entry(m);
    m->has_wait = 0;
    beat_enter(m, &m->wait, entry);
  }
  pads_until(m, m->now);
  tb_resolve(m);
  if (m->inflight && m->busy_end >= 0 && m->now >= m->busy_end) m->inflight = 0;

  /* CNT_BEATS_OUT, CNT_LATE and ERR.LATE count a beat in the cycle it leaves */
  while (m->rel_count > 0) {
    long long v = m->rel[m->rel_head];
    int late = v < 0;
    if ((late ? -v - 1 : v) > m->now) break;
    m->rel_head++;
    m->rel_count--;
    m->cnt_out++;
    if (late) {
      m->cnt_late++;
      m->err |= 1u << ERR_LATE;
    }
  }
}

/* Stream, segment and landing decisions are made when a beat arrives. */
static void beat_decide(model_t *m, beat_t *b, long long cycle, int last) {
  stream_t *st = &m->st;
  int start = !st->stream_open;
  b->sstart = start;
  if (!b->landing && b->sof && m->pending && !m->inflight && m->accept_cycle < cycle && (start || st->seg_beats >= MIN_SEG_BEATS)) {
    m->inflight_old_bank = m->cur->mlp_en ? m->cur->mlp_bank : -1;
    m->rate_before = m->cur->rate;
    m->rate_from = cycle + 1;
    m->cur = m->pending;
    m->pending = 0;
    m->epoch ^= 1;
    m->inflight = ++m->change_next;
    m->busy_end = -1;
    b->landing = 1;
    b->change = m->inflight;
  }
  b->new_seg = start || b->landing;
  if (b->new_seg) st->seg_beats = 0;
  st->seg_beats++;
  b->cfg = m->cur;
  b->rstart = st->next_rstart;
  if (b->rstart && !b->landing && m->dp_change) b->change = m->dp_change;
  st->next_rstart = 0;
  b->honoured = last && st->seg_beats >= MIN_SEG_BEATS;
  b->short_tlast = last && !b->honoured;
  st->stream_open = !b->honoured;
}

/* API: LIFETIME AND RESET */
static void model_reset(model_t *m) {
  m->ctrl = m->irq_en = m->err = 0;
  memcpy(m->shadow, shadow_reset, sizeof(m->shadow));
  memset(m->taps, 0, sizeof(m->taps));
  m->taps[0][7] = 1024;
  m->taps[3][7] = 1024;
  memset(m->shape, 0, sizeof(m->shape));
  m->cur = cfg_new(m);
  cfg_from_regs(m, m->cur, 0);
  m->pending = 0;
  m->rel_head = m->rel_count = 0;
  m->epoch = 0;
  m->inflight = 0;
  m->dp_change = 0;
  m->busy_end = -1;
  m->inflight_old_bank = -1;
  m->rate_before = m->cur->rate;
  m->rate_from = 0;
  m->dp_set = m->dp_fall = LLONG_MIN;
  m->has_cut = m->has_wait = 0;
  memset(&m->st, 0, sizeof(m->st));
  m->st.next_rstart = 1;
  m->beat_head = m->beat_count = 0;
  m->out_head = m->out_count = 0;
  ts_clear(m);
  m->tb_base += m->tb_count;
  m->tb_count = 0;
  m->tb_resolved = m->tb_base;
  m->busy_seq = -1;
  bnq_eng_reset(&m->eng);
  bnq_mon_reset(&m->mon, m->eng.base + m->eng.count);
  m->eng.bank_mem = (const uint32_t(*)[512])m->bank;
  m->eng.shape_reg = (const uint32_t(*)[2])m->shape;
  counters_clear(m);
  m->clear_at = LLONG_MIN;
}

void *bnq_model_new(void) {
  model_t *m = calloc(1, sizeof(*m));
  bnq_eng_init(&m->eng, 1, 1);
  bnq_mon_init(&m->mon);
  m->now = -1;
  model_reset(m);
  return m;
}

void bnq_model_free(void *h) {
  model_t *m = h;
  if (!m) return;
  while (m->cfgs) {
    bnq_cfg *n = m->cfgs->next;
    free(m->cfgs);
    m->cfgs = n;
  }
  bnq_eng_free(&m->eng);
  bnq_mon_free(&m->mon);
  free(m->beats);
  free(m->outs);
  free(m->rel);
  free(m->ts);
  free(m->tb);
  free(m);
}

void bnq_model_rst(void *h, long long cycle) {
  model_t *m = h;
  if (cycle > m->now) m->now = cycle;
  model_reset(m);
}

/* DATAPATH RESET */
static void dp_reset_begin(model_t *m, long long cycle) {
  bnq_eng *e = &m->eng;
  int held = m->busy_end == m->dp_fall && cycle < m->dp_fall;
  m->dp_set = cycle;
  m->dp_fall = LLONG_MAX;
  m->has_wait = 0;

  /* A beat that would leave after the write is lost. The pads of the reset come after the write, so
     a beat still waiting for its closing slot is lost too. */
  pads_until(m, cycle);
  tb_resolve(m);
  for (long s = m->tb_base; s < m->tb_base + m->tb_count; s++) {
    tbeat_t *t = tb_at(m, s);
    if (!t->known || t->leave >= cycle + 1) {
      t->lost = 1;
      t->known = 0;
    }
  }
  m->tb_resolved = m->tb_base + m->tb_count;
  for (long i = m->beat_head; i < m->beat_count; i++)
    if (tb_at(m, m->beats[i].seq)->lost) m->beats[i].lost = 1;
  while (m->out_count > 0 && tb_at(m, m->outs[m->out_head + m->out_count - 1].seq)->lost) m->out_count--;
  /* An epoch change left to end with the previous count now waits for the fall of this one. */
  if (m->inflight && (m->busy_end > cycle + 1 || held)) m->busy_end = -1;
  ts_clear(m);

  bnq_eng_close_seg(e);
  advance(m);
  while (m->rel_count > 0) {
    long long v = m->rel[m->rel_head + m->rel_count - 1];
    if ((v < 0 ? -v - 1 : v) < cycle + 1) break;
    m->rel_count--;
  }
  m->beat_head = m->beat_count = 0;
  bnq_eng_reset(e);
  bnq_mon_dp_reset(&m->mon, cycle, e->base + e->count);
  m->has_cut = 0;
  memset(&m->st, 0, sizeof(m->st));
  m->st.next_rstart = 1;
}

static void dp_reset_end(model_t *m, long long cycle) {
  m->dp_fall = m->dp_set + DP_REOPEN > cycle + 2 ? m->dp_set + DP_REOPEN : cycle + 2;
  m->inflight_old_bank = -1;
  if (m->cur->mlp_en) {
    m->inflight = ++m->change_next;
    m->dp_change = m->inflight;
    m->busy_end = -1;
  } else if (m->inflight && m->busy_end < 0) {
    /* BUSY holds until STATUS.DP_RESET falls, so no commit can replace the set of the drained slots. */
    m->busy_end = m->dp_fall;
  }
}

/* COMMIT */
static void commit(model_t *m, long long cycle, uint32_t data) {
  bnq_cfg c;
  memset(&c, 0, sizeof(c));
  cfg_from_regs(m, &c, (data >> 1) & 1);
  uint32_t fail = 0;

  int range = c.rate > 2 || c.fmt > 2 || c.ntaps < 3 || c.ntaps > 15 || !(c.ntaps & 1) || c.adapt_blk > 3 ||
              (c.dd_en && c.adapt_blk < 2) || c.bps_p > 2;
  int dec_max = c.fmt == 0 ? 9 : c.fmt == 1 ? 8 : 7;
  if (c.dec_shift < 5 || c.dec_shift > dec_max) range = 1;
  if (c.fmt != 0 && c.fd_en && c.fd_blk < 2) range = 1;
  if (c.mlp_en) {
    bnq_shape s;
    bnq_shape_parse(&s, m->shape[c.mlp_bank][0], m->shape[c.mlp_bank][1]);
    if (!bnq_shape_legal(&s))
      range = 1;
    else if (c.rate <= 2 && bnq_shape_cost(&s) > (384 << c.rate))
      fail |= 1u << ERR_CMT_BUDGET;
  }
  if (range) fail |= 1u << ERR_CMT_RANGE;
  if (busy_at(m, cycle)) fail |= 1u << ERR_CMT_BUSY;
  if (fail) {
    m->err |= fail;
    return;
  }
  m->pending = cfg_new(m);
  c.next = m->pending->next;
  *m->pending = c;
  m->accept_cycle = cycle;
}

/* API: APB */
static int tap_index(int addr, int base, int *f, int *k) {
  if (addr < base || addr >= base + 0x100) return 0;
  int i = (addr - base) >> 2;
  *f = i >> 4;
  *k = i & 15;
  return *k < 15;
}

int bnq_model_apb_write(void *h, long long cycle, int addr_in, int data_in) {
  model_t *m = h;
  int addr = addr_in & 0xFFFC, f, k;
  uint32_t data = (uint32_t)data_in;
  set_time(m, cycle);
  advance(m);

  if (addr == REG_ID || addr == REG_STATUS || addr == REG_LATENCY || addr == REG_VERSION) return 0;
  if (addr == REG_CTRL) {
    uint32_t old = m->ctrl;
    if (data & 4) {
      counters_clear(m);
      m->clear_at = cycle;
    }
    m->ctrl = data & 0xB;
    if ((data & 2) && !(old & 2)) dp_reset_begin(m, cycle);
    if (data & 8) bnq_mon_snap_write(&m->mon, cycle);
    if (!(data & 2) && (old & 2)) dp_reset_end(m, cycle);
    return 0;
  }
  if (addr == REG_COMMIT) {
    if (data & 1) commit(m, cycle, data);
    return 0;
  }
  int mon_err = bnq_mon_write(&m->mon, cycle, addr, data);
  if (mon_err >= 0) {
    if (mon_err) m->err |= 1u << ERR_APB;
    return mon_err;
  }
  if (addr == REG_ERR) {
    m->err &= ~(data & 0x3FF);
    return 0;
  }
  if (addr == REG_IRQ_EN) {
    m->irq_en = data & 0x3FF;
    return 0;
  }
  if (addr >= REG_SHADOW && addr < REG_SHADOW + 4 * SH_N) {
    int i = (addr - REG_SHADOW) >> 2;
    m->shadow[i] = data & shadow_mask[i];
    return 0;
  }
  if (addr == 0x080 || addr == 0x084 || addr == 0x090 || addr == 0x094) {
    int b = (addr >> 4) & 1, r = (addr >> 2) & 1;
    if (bank_locked(m, b, cycle)) {
      m->err |= 1u << ERR_APB;
      return 1;
    }
    m->shape[b][r] = data & (r ? SHAPE1_MASK : SHAPE0_MASK);
    return 0;
  }
  if (addr >= REG_CNT && addr < REG_CNT + 4 * 18) return 0;
  if (tap_index(addr, REG_TAPS, &f, &k)) {
    if (busy_at(m, cycle)) {
      m->err |= 1u << ERR_APB;
      return 1;
    }
    m->taps[f][k] = data & TAP_MASK;
    return 0;
  }
  if (addr >= REG_BANK && addr < REG_BANK + 0x1000) {
    int b = (addr >> 11) & 1;
    if (bank_locked(m, b, cycle)) {
      m->err |= 1u << ERR_APB;
      return 1;
    }
    m->bank[b][(addr & 0x7FF) >> 2] = data;
    return 0;
  }
  m->err |= 1u << ERR_APB;
  return 1;
}

int bnq_model_apb_read(void *h, long long cycle, int addr_in, int *data) {
  model_t *m = h;
  bnq_eng *e = &m->eng;
  int addr = addr_in & 0xFFFC, f, k;
  uint32_t v = 0;
  set_time(m, cycle);
  advance(m);
  m->read_mask = 0xFFFFFFFFu;

  long long due = LLONG_MAX;
  if (m->beat_head < m->beat_count) due = m->beats[m->beat_head].arrival + LATENCY;
  if (m->has_wait && m->wait.arrival + LATENCY < due) due = m->wait.arrival + LATENCY;
  int mon_err = bnq_mon_read(&m->mon, cycle, addr, due, &v, &m->read_mask);
  if (mon_err > 0) {
    m->err |= 1u << ERR_APB;
    *data = 0;
    return 1;
  }
  if (mon_err == 0) {
    *data = (int)v;
    return 0;
  }

  if (addr == REG_ID) {
    v = 0x424E5101u;
  } else if (addr == REG_CTRL) {
    v = m->ctrl;
  } else if (addr == REG_COMMIT) {
    v = 0;
  } else if (addr == REG_STATUS) {
    v = (uint32_t)busy_at(m, cycle) | (m->pending ? 2u : 0) | ((uint32_t)m->epoch << 2) |
        (e->mlp_loaded ? 8u : 0) | (e->mlp_loaded && e->mlp_bank ? 16u : 0) | (e->dd_mode ? 32u : 0) |
        (cycle < m->dp_fall ? 64u : 0);
  } else if (addr == REG_ERR) {
    v = m->err;
  } else if (addr == REG_IRQ_EN) {
    v = m->irq_en;
  } else if (addr == REG_LATENCY) {
    v = LATENCY;
  } else if (addr == REG_VERSION) {
    v = 0x100u;
  } else if (addr >= REG_SHADOW && addr < REG_SHADOW + 4 * SH_N) {
    v = m->shadow[(addr - REG_SHADOW) >> 2];
  } else if (addr == 0x080 || addr == 0x084 || addr == 0x090 || addr == 0x094) {
    v = m->shape[(addr >> 4) & 1][(addr >> 2) & 1];
  } else if (addr >= REG_CNT && addr < REG_CNT + 4 * 18) {
    int i = (addr - REG_CNT) >> 2;
    uint64_t c = 0;
    switch (i) {
      case 0: c = m->cnt_overrun; break;
      case 1: c = m->cnt_late; break;
      case 2: c = e->slip_cnt[0] - m->base_slip[0]; break;
      case 3: c = e->slip_cnt[1] - m->base_slip[1]; break;
      case 4: c = e->sing_cnt - m->base_sing; break;
      case 5: c = m->cnt_short; break;
      case 6: c = m->cnt_in; break;
      case 7: c = m->cnt_out; break;
      default: c = e->sat[i - 8] - m->base_sat[i - 8]; break;
    }
    /* The model's datapath runs ahead of the clock and counts a beat leaving in this cycle at once,
       so every counter is answered as 0 in the cycle after a clear. */
    v = cycle == m->clear_at + 1 ? 0 : cnt_read(c);
  } else if (tap_index(addr, REG_TAPS, &f, &k)) {
    v = m->taps[f][k];
  } else if (addr >= REG_BANK && addr < REG_BANK + 0x1000) {
    v = m->bank[(addr >> 11) & 1][(addr & 0x7FF) >> 2];
  } else {
    m->err |= 1u << ERR_APB;
    *data = 0;
    return 1;
  }
  *data = (int)v;
  return 0;
}

/* API: STREAM */
void bnq_model_beat(void *h, long long cycle, const svBitVecVal *tdata, int sof, int last) {
  model_t *m = h;
  set_time(m, cycle);
  m->cnt_in++;

  beat_t b;
  memset(&b, 0, sizeof(b));
  b.arrival = cycle;
  b.sof = sof != 0;
  memcpy(b.tdata, tdata, sizeof(b.tdata));

  int occupied = (m->has_cut && m->cut_end >= cycle) + m->has_wait;
  if (occupied == 2) {
    m->cnt_overrun++;
    m->err |= 1u << ERR_OVERRUN;
    if (!b.sof) return;

    /* the frame start replaces the waiting beat and takes over its landing */
    bnq_mon_arrive(&m->mon, cycle, m->wait.arrival);
    m->st = m->wait_snap;
    if (m->wait.landing) {
      b.landing = 1;
      b.change = m->wait.change;
    }
  } else {
    m->wait_snap = m->st;
    bnq_mon_arrive(&m->mon, cycle, -1);
  }
  beat_decide(m, &b, cycle, last != 0);
  m->wait = b;
  m->has_wait = 1;
  set_time(m, cycle);
}

int bnq_model_out(void *h, svBitVecVal *tdata, int *tuser, int *tlast, long long *release_cycle) {
  model_t *m = h;
  advance(m);
  if (m->out_count == 0 || !tb_at(m, m->outs[m->out_head].seq)->known) return 0;
  out_t *o = &m->outs[m->out_head];
  tbeat_t *t = tb_at(m, o->seq);
  memcpy(tdata, o->tdata, sizeof(o->tdata));
  *tuser = o->tuser;
  *tlast = o->tlast;
  *release_cycle = t->leave;
  m->out_late = t->late;
  m->out_head++;
  m->out_count--;
  return 1;
}

/* Ends the input as if the last beat had carried tlast and time ran on. */
void bnq_model_flush(void *h) {
  model_t *m = h;
  if (m->has_wait) {
    long long entry = wait_entry(m);
    m->has_wait = 0;
    beat_enter(m, &m->wait, entry);
  }
  if (!m->pad_on && m->ts_count > 0 && !ts_at(m, ts_end(m) - 1)->pad) {
    m->pad_on = 1;
    m->pad_next = m->last_cut + 1;
    m->pad_end = m->last_cut + PAD_CYCLES;
  }
  pads_until(m, m->pad_end);
  bnq_eng_close_seg(&m->eng);
  m->st.force_seg = 1;
  advance(m);
}

/* Whether the beat last given out by bnq_model_out is late. */
int bnq_model_out_late(void *h) {
  model_t *m = h;
  return m->out_late;
}

int bnq_model_busy(void *h, long long cycle) {
  model_t *m = h;
  set_time(m, cycle);
  advance(m);
  set_time(m, cycle);
  return busy_at(m, cycle);
}

/* MODE.RATE of the epoch in force, as mode_rate shows it in the given cycle. */
int bnq_model_mode_rate(void *h, long long cycle) {
  model_t *m = h;
  return cycle >= m->rate_from ? m->cur->rate : m->rate_before;
}

/* Bits of the last read whose value is certain at its cycle. */
int bnq_model_read_mask(void *h) {
  model_t *m = h;
  return (int)m->read_mask;
}
