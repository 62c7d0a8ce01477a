#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "bnq_model_int.h"

/* Margins of the windows in which a read can see either value. The results change within 8 cycles of
   the block's last beat, and a read returns the value of its last cycle or the one before. */
#define RESULT_DELAY 8
#define READ_SLACK 1
#define SURELY_ARMED 3 /* cycles from the snapshot beat's arrival to its first slot at the equalizer, less one */

/* LOG AND EXP TABLES */
static int tlog[64], texp[64], tables_ready;

static void tables_init(void) {
  if (tables_ready) return;
  for (int i = 0; i < 64; i++) {
    tlog[i] = (int)round(256.0 * log2(1.0 + i / 64.0));
    texp[i] = (int)round(32768.0 * pow(2.0, i / 64.0));
  }
  tables_ready = 1;
}

int bnq_mon_tlog(int i) {
  tables_init();
  return tlog[i & 63];
}

int bnq_mon_texp(int j) {
  tables_init();
  return texp[j & 63];
}

/* ESTIMATE */
static const int mon_c[3] = {256, 850, 1380};

uint32_t bnq_mon_estimate(uint64_t energy, int blk, int u, int fmt) {
  tables_init();
  if (energy == 0) return 32767u;
  int n = 63;
  while (!((energy >> n) & 1)) n--;
  int i = (int)(((energy << 6) >> n) & 63);
  int64_t le = 256 * (int64_t)n + tlog[i];
  int64_t r = 256 * (int64_t)(10 + blk + 2 * u) + mon_c[fmt] - le;

  int64_t snr = (771 * r + 128) >> 8;
  if (snr > 32767) snr = 32767;
  if (snr < -32768) snr = -32768;

  int64_t z = -r, k = z >> 9, j = (z >> 3) & 63, evm;
  if (k + 1 >= 0)
    evm = k + 1 > 20 ? INT64_MAX : (int64_t)texp[j] << (k + 1);
  else
    evm = (int64_t)texp[j] >> (-(k + 1) > 40 ? 40 : -(k + 1));
  if (evm > 65535) evm = 65535;
  if (evm < 0) evm = 0;
  return ((uint32_t)snr & 0xFFFFu) | ((uint32_t)evm << 16);
}

/* LIFETIME */
void bnq_mon_init(bnq_mon *mon) {
  memset(mon, 0, sizeof(*mon));
  tables_init();
}

void bnq_mon_free(bnq_mon *mon) {
  free(mon->q);
  mon->q = 0;
}

static void snap_fields_clear(bnq_mon *mon) {
  memset(mon->snap_taps, 0, sizeof(mon->snap_taps));
  mon->snap_u = mon->snap_theta = mon->snap_freq = 0;
}

void bnq_mon_reset(bnq_mon *mon, long next_slot) {
  mon->ctrl = 0;
  mon->open = 0;
  mon->q_head = mon->q_count = 0;
  mon->res_count = 0;
  mon->x = mon->y = 0;
  mon->seq = 0;
  mon->valid = 0;
  mon->armed = mon->selected = mon->done = mon->unknown = 0;
  mon->pick = 0;
  snap_fields_clear(mon);
  mon->first_slot = next_slot;
}

/* BLOCK ACCUMULATION */
static int field10(const uint32_t *tdata, int bit) {
  uint64_t pair = tdata[bit >> 5];
  if ((bit >> 5) + 1 < 5) pair |= (uint64_t)tdata[(bit >> 5) + 1] << 32;
  int v = (int)((pair >> (bit & 31)) & 0x3FF);
  return v >= 512 ? v - 1024 : v;
}

static void block_start(bnq_mon *mon) {
  mon->open = 1;
  mon->count = 0;
  mon->sum[0] = mon->sum[1] = 0;
}

static void beat_take(bnq_mon *mon, const bnq_mon_out *b) {
  if (b->start || !mon->open) block_start(mon);
  int levels = bnq_fmt_levels(b->fmt), u = b->u;
  for (int i = 0; i < 4; i++)
    for (int p = 0; p < 2; p++)
      for (int k = 0; k < 2; k++) {
        int64_t o = field10(b->tdata, 40 * i + 10 * (2 * p + k));
        int64_t level = 2 * (o >> (u + 1)) + 1;
        if (level > levels - 1) level = levels - 1;
        if (level < -(levels - 1)) level = -(levels - 1);
        int64_t e = o - level * ((int64_t)1 << u);
        mon->sum[p] += (uint64_t)(e * e);
      }
  mon->count += 4;
  mon->fmt = b->fmt;
  mon->u = b->u;
  int blk = (int)(mon->ctrl & 7);
  if (mon->count >= (1L << (10 + blk))) {
    if (mon->res_count < BNQ_MON_RESULTS) {
      bnq_mon_result *r = &mon->res[mon->res_count++];
      r->at = b->release;
      r->x = bnq_mon_estimate(mon->sum[0] & 0xFFFFFFFFFFull, blk, mon->u, mon->fmt);
      r->y = bnq_mon_estimate(mon->sum[1] & 0xFFFFFFFFFFull, blk, mon->u, mon->fmt);
    }
    block_start(mon);
  }
}

/* An output beat queued by the model before it leaves. start marks the first beat of an epoch or of the
   stream after either reset. */
void bnq_mon_beat(bnq_mon *mon, long long release, const uint32_t *tdata, const bnq_cfg *c, int start) {
  if (mon->q_head + mon->q_count == mon->q_cap) {
    if (mon->q_head > 0) {
      memmove(mon->q, mon->q + mon->q_head, sizeof(bnq_mon_out) * (size_t)mon->q_count);
      mon->q_head = 0;
    }
    if (mon->q_count == mon->q_cap) {
      mon->q_cap = mon->q_cap ? 2 * mon->q_cap : 256;
      mon->q = realloc(mon->q, sizeof(bnq_mon_out) * (size_t)mon->q_cap);
    }
  }
  bnq_mon_out *b = &mon->q[mon->q_head + mon->q_count++];
  b->release = release;
  memcpy(b->tdata, tdata, sizeof(b->tdata));
  b->fmt = c->fmt;
  b->u = c->dec_shift - c->out_shift;
  b->start = start;
}

/* Results that must have been latched by the given cycle. */
static void publish(bnq_mon *mon, long long cycle) {
  int keep = 0;
  for (int i = 0; i < mon->res_count; i++) {
    bnq_mon_result *r = &mon->res[i];
    if (r->at + RESULT_DELAY + READ_SLACK < cycle) {
      mon->x = r->x;
      mon->y = r->y;
      mon->seq = (mon->seq + 1) & 0xFFFF;
      mon->valid = 1;
    } else {
      mon->res[keep++] = *r;
    }
  }
  mon->res_count = keep;
}

/* Takes every beat that has left by the given cycle and publishes what is due by then. */
static void mon_time(bnq_mon *mon, long long cycle) {
  while (mon->q_count > 0 && mon->q[mon->q_head].release <= cycle) {
    publish(mon, mon->q[mon->q_head].release);
    beat_take(mon, &mon->q[mon->q_head]);
    mon->q_head++;
    mon->q_count--;
  }
  publish(mon, cycle);

  if (mon->selected && mon->captured == 3 && mon->arrival + LATENCY + READ_SLACK < cycle) {
    memcpy(mon->snap_taps, mon->new_taps, sizeof(mon->snap_taps));
    mon->snap_u = mon->new_u;
    mon->snap_theta = mon->new_theta;
    mon->snap_freq = mon->new_freq;
    mon->armed = mon->selected = 0;
    mon->done = 1;
    mon->unknown = 0;
  }
}

/* Beats due to leave after the write never leave. */
void bnq_mon_dp_reset(bnq_mon *mon, long long cycle, long next_slot) {
  mon_time(mon, cycle);
  while (mon->q_count > 0 && mon->q[mon->q_head + mon->q_count - 1].release > cycle) mon->q_count--;
  mon->open = 0;

  /* a snapshot beat already in flight may have stored part of its fields */
  int stored = mon->selected && mon->captured == 3 && mon->arrival + LATENCY <= cycle;
  if (mon->armed && !stored) {
    if (mon->selected) mon->unknown = 1;
    mon->armed = mon->selected = 0;
  }
  mon->first_slot = next_slot;
}

/* SNAPSHOT */
void bnq_mon_snap_write(bnq_mon *mon, long long cycle) {
  mon_time(mon, cycle);
  if (mon->armed) {
    /* Until the first slot reaches the equalizer the snapshot cannot be complete. After that a write can
       meet a snapshot that is already stored and go either way. */
    if (mon->selected && cycle > mon->arrival + SURELY_ARMED && mon->arrival + LATENCY + READ_SLACK >= cycle)
      mon->unknown = 1;
    return;
  }
  mon->armed = 1;
  mon->selected = 0;
  mon->done = 0;
  mon->arm_cycle = cycle;
}

/* An input beat that is not dropped, or a frame start that replaced the waiting beat. */
void bnq_mon_arrive(bnq_mon *mon, long long cycle, long long replaced) {
  if (!mon->armed) return;
  if (mon->selected && replaced >= 0 && mon->arrival == replaced && mon->pick < 0) {
    mon->arrival = cycle;
    return;
  }
  if (!mon->selected && cycle > mon->arm_cycle) {
    mon->selected = 1;
    mon->arrival = cycle;
    mon->pick = -1;
    mon->captured = 0;
  }
}

/* A beat enters the cutter, where its first slot is given its index. */
void bnq_mon_enter(bnq_mon *mon, long long arrival, long first_slot) {
  if (mon->armed && mon->selected && mon->pick < 0 && arrival == mon->arrival) mon->pick = first_slot;
}

static uint32_t tap_word(const bnq_eng *e, const bnq_cfg *c, int f, int k) {
  int d = k - 7;
  if ((d < 0 ? -d : d) > (c->ntaps - 1) / 2) return 0;
  uint32_t re = (uint32_t)(e->acc_use[f][k][0] >> 16) & 0xFFF, im = (uint32_t)(e->acc_use[f][k][1] >> 16) & 0xFFF;
  return re | (im << 16);
}

/* Runs the engine's stages like bnq_eng_pump, holding the MIMO stage right after the snapshot slot and the
   unwrapping right before it until their state is copied. */
void bnq_mon_pump(bnq_mon *mon, bnq_eng *e) {
  if (!(mon->armed && mon->selected && mon->pick >= 0 && mon->captured != 3)) {
    bnq_eng_pump(e);
    return;
  }
  long g = mon->pick;
  int moved;
  do {
    moved = 0;
    if (mon->captured & 1) {
      while (bnq_mimo_step(e)) moved = 1;
    } else {
      while (e->p_mimo <= g && bnq_mimo_step(e)) moved = 1;
      if (e->p_mimo > g) {
        const bnq_slot *s = bnq_eng_slot(e, g);
        for (int f = 0; f < 4; f++)
          for (int k = 0; k < 15; k++) mon->new_taps[f][k] = tap_word(e, s->cfg, f, k);
        mon->captured |= 1;
        moved = 1;
      }
    }
    while (bnq_cpr1_step(e)) moved = 1;
    if (mon->captured & 2) {
      while (bnq_cpr2_step(e)) moved = 1;
    } else {
      while (e->p_cpr2 < g && bnq_cpr2_step(e)) moved = 1;
      if (e->p_cpr2 == g && e->p_cpr1 > g) {
        const bnq_slot *s = bnq_eng_slot(e, g);
        if (g == mon->first_slot)
          mon->new_u = 0;
        else
          mon->new_u = ((uint32_t)e->unwrap[0] & 0xFFFF) | (((uint32_t)e->unwrap[1] & 0xFFFF) << 16);
        mon->new_theta = s->theta & 0xFFFFFF;
        mon->new_freq = (uint32_t)s->freq & 0xFFFFFF;
        mon->captured |= 2;
        moved = 1;
      }
    }
    if (e->use_mlp)
      while (bnq_mlp_step(e)) moved = 1;
  } while (moved);
  bnq_eng_pump(e);
}

/* REGISTERS */
/* Returns -1 for an address outside the monitor, else the PSLVERR of the access. */
int bnq_mon_write(bnq_mon *mon, long long cycle, int addr, uint32_t data) {
  if (addr == 0x180) {
    mon_time(mon, cycle);
    mon->ctrl = data & 7;
    mon->open = 0;
    return 0;
  }
  if (addr >= 0x184 && addr <= 0x198) return 0;
  if (addr >= 0x600 && addr < 0x700) return ((addr - 0x600) >> 2 & 15) == 15 ? 1 : 0;
  return -1;
}

/* due is the release cycle of the first beat the model has not yet queued. The mask has the bits whose
   value at this cycle is certain: a result is uncertain from its block's last beat until it must have
   changed, and the snapshot from its beat's arrival until the fields must be stored. */
int bnq_mon_read(bnq_mon *mon, long long cycle, int addr, long long due, uint32_t *data, uint32_t *mask) {
  mon_time(mon, cycle);
  int est_sure = due > cycle;
  for (int i = 0; i < mon->res_count; i++)
    if (mon->res[i].at <= cycle) est_sure = 0;
  int snap_sure = !mon->unknown && !(mon->selected && mon->arrival <= cycle);
  uint32_t v = 0, sure = 0xFFFFFFFFu;

  if (addr == 0x180) {
    v = mon->ctrl;
  } else if (addr == 0x184) {
    v = mon->seq | ((uint32_t)mon->valid << 16) | ((uint32_t)mon->done << 17) | ((uint32_t)mon->armed << 18);
    if (!est_sure) sure &= ~0x1FFFFu;
    if (!snap_sure) sure &= ~0x60000u;
  } else if (addr == 0x188 || addr == 0x18C) {
    v = addr == 0x188 ? mon->x : mon->y;
    if (!est_sure) sure = 0;
  } else if (addr == 0x190 || addr == 0x194 || addr == 0x198) {
    v = addr == 0x190 ? mon->snap_u : addr == 0x194 ? mon->snap_theta : mon->snap_freq;
    if (!snap_sure) sure = 0;
  } else if (addr >= 0x600 && addr < 0x700) {
    int i = (addr - 0x600) >> 2;
    if ((i & 15) == 15) return 1;
    v = mon->snap_taps[i >> 4][i & 15];
    if (!snap_sure) sure = 0;
  } else {
    return -1;
  }
  *data = v;
  *mask = sure;
  return 0;
}
