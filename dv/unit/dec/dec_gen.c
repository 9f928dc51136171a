/* Directed I-slice generator for the decoder testbench: random MB syntax,
 * its CABAC bitstream (ITU-T H.264 clause 9.3.4) and the expected records. */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define MAX_MBS 64
#define MAX_BLOCKS 52
#define MAX_BYTES (1 << 20)
#define MAX_BEATS (MAX_MBS * 100 + 8)
#define CTX_COUNT 1024
#define CTX_COUNT_420 460 /* contexts below the 4:4:4 sets */

/* ARITHMETIC CODER TABLES */
static const uint8_t range_lps[64][4] = {
    {128, 176, 208, 240}, {128, 167, 197, 227}, {128, 158, 187, 216}, {123, 150, 178, 205},
    {116, 142, 169, 195}, {111, 135, 160, 185}, {105, 128, 152, 175}, {100, 122, 144, 166},
    {95, 116, 137, 158},  {90, 110, 130, 150},  {85, 104, 123, 142},  {81, 99, 117, 135},
    {77, 94, 111, 128},   {73, 89, 105, 122},   {69, 85, 100, 116},   {66, 80, 95, 110},
    {62, 76, 90, 104},    {59, 72, 86, 99},     {56, 69, 81, 94},     {53, 65, 77, 89},
    {51, 62, 73, 85},     {48, 59, 69, 80},     {46, 56, 66, 76},     {43, 53, 63, 72},
    {41, 50, 59, 69},     {39, 48, 56, 65},     {37, 45, 54, 62},     {35, 43, 51, 59},
    {33, 41, 48, 56},     {32, 39, 46, 53},     {30, 37, 43, 50},     {29, 35, 41, 48},
    {27, 33, 39, 45},     {26, 31, 37, 43},     {24, 30, 35, 41},     {23, 28, 33, 39},
    {22, 27, 32, 37},     {21, 26, 30, 35},     {20, 24, 29, 33},     {19, 23, 27, 31},
    {18, 22, 26, 30},     {17, 21, 25, 28},     {16, 20, 23, 27},     {15, 19, 22, 25},
    {14, 18, 21, 24},     {14, 17, 20, 23},     {13, 16, 19, 22},     {12, 15, 18, 21},
    {12, 14, 17, 20},     {11, 14, 16, 19},     {11, 13, 15, 18},     {10, 12, 15, 17},
    {10, 12, 14, 16},     {9, 11, 13, 15},      {9, 11, 12, 14},      {8, 10, 12, 14},
    {8, 9, 11, 13},       {7, 9, 11, 12},       {7, 9, 10, 12},       {7, 8, 10, 11},
    {6, 8, 9, 11},        {6, 7, 9, 10},        {6, 7, 8, 9},         {2, 2, 2, 2}};
static const uint8_t next_lps[64] = {
    0,  0,  1,  2,  2,  4,  4,  5,  6,  7,  8,  9,  9,  11, 11, 12, 13, 13, 15, 15, 16, 16,
    18, 18, 19, 19, 21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30,
    31, 32, 32, 33, 33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63};
static const uint8_t sig_8x8[63] = {
    0, 1,  2,  3,  4,  5,  5,  4,  4,  3,  3,  4,  4,  4,  5, 5, 4,  4,  4,  4,  3,
    3, 6,  7,  7,  7,  8,  9,  10, 9,  8,  7,  7,  6,  11, 12, 13, 11, 6, 7,  8,  9,
    14, 10, 9, 8, 6, 11, 12, 13, 11, 6, 9, 14, 10, 9, 11, 12, 13, 11, 14, 10, 12};
static const uint8_t last_8x8[63] = {
    0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2,
    2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 3, 3, 3, 3, 3, 3, 3, 3, 4, 4, 4, 4,
    4, 4, 4, 4, 5, 5, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8};
/* categories 0 to 13, frame coding (ITU-T Rec. H.264 Table 9-34 and ctxBlockCatOffset) */
static const int max_coeff[14] = {16, 15, 16, 4, 15, 64, 16, 15, 16, 64, 16, 15, 16, 64};
static const int sig_base[14] = {105, 120, 134, 149, 152, 402, 484, 499, 513, 660, 528, 543, 557, 718};
static const int last_base[14] = {166, 181, 195, 210, 213, 417, 572, 587, 601, 690, 616, 631, 645, 748};
static const int abs_base[14] = {227, 237, 247, 257, 266, 426, 952, 962, 972, 708, 982, 992, 1002, 766};
static const int cbf_base[14] = {85, 89, 93, 97, 101, 1012, 460, 464, 468, 1016, 472, 476, 480, 1020};

/* SYNTAX OF ONE MB */
typedef struct {
  int cat, idx, coded;
  int coeff[64];
} block_t;

typedef struct {
  int addr, type, t8x8, cbp_luma, cbp_chroma, qpd, cpm;
  int pred_flag[16], pred_rem[16];
  int pcm_align, pcm_nbits;
  uint16_t pcm[768];
  int nblocks;
  block_t blk[MAX_BLOCKS];
  /* flags kept for the neighbors */
  int cbf_dc[3], cbf_luma[3][16], cbf_8x8[3][4], cbf_cdc[2], cbf_cac[16];
} mb_t;

/* GENERATOR STATE */
static uint32_t rng;
static int g_width, g_pic_size, g_first, g_chroma, g_t8x8, g_nmb, g_queue, g_index;
static int g_inject_kind, g_inject_mb;
static int g_bad_mvd, g_bad_mb;
static int g_depth_luma, g_depth_chroma; /* bit_depth_minus8 */
static int g_pcm_pct = 5, g_i16_pct = 30, g_level_max = 40, g_limit_pct = 2, g_heavy = 0;
static mb_t mbs[MAX_MBS];
static uint8_t ctx_init[CTX_COUNT];
static uint8_t ctx[CTX_COUNT];
static uint8_t out[MAX_BYTES];
static int out_bits;
static uint32_t beats[MAX_BEATS][4];
static int nbeats;
static long nbins;

static uint32_t rnd(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}
static int pct(int p) { return (int)(rnd() % 100) < p; }

/* BIT WRITER */
static void put_raw(int b) {
  if (b) out[out_bits >> 3] |= (uint8_t)(0x80 >> (out_bits & 7));
  out_bits++;
}

/* ARITHMETIC ENCODER */
static int e_low, e_range, e_outstanding, e_first;
static void enc_init(void) {
  e_low = 0;
  e_range = 510;
  e_outstanding = 0;
  e_first = 1;
}
static void put_bit(int b) {
  if (e_first) e_first = 0;
  else put_raw(b);
  while (e_outstanding > 0) {
    put_raw(1 - b);
    e_outstanding--;
  }
}
static void renorm(void) {
  while (e_range < 256) {
    if (e_low < 256) put_bit(0);
    else if (e_low >= 512) {
      e_low -= 512;
      put_bit(1);
    } else {
      e_low -= 256;
      e_outstanding++;
    }
    e_range <<= 1;
    e_low <<= 1;
  }
}
static void enc_bin(int c, int bin) {
  int p = ctx[c] >> 1, mps = ctx[c] & 1;
  int lps = range_lps[p][(e_range >> 6) & 3];
  nbins++;
  e_range -= lps;
  if (bin != mps) {
    e_low += e_range;
    e_range = lps;
    if (p == 0) mps = 1 - mps;
    p = next_lps[p];
  } else if (p < 62) p++;
  ctx[c] = (uint8_t)(p << 1 | mps);
  renorm();
}
static void enc_bypass(int bin) {
  nbins++;
  e_low <<= 1;
  if (bin) e_low += e_range;
  if (e_low >= 1024) {
    put_bit(1);
    e_low -= 1024;
  } else if (e_low < 512) put_bit(0);
  else {
    e_low -= 512;
    e_outstanding++;
  }
}
static void enc_terminate(int bin) {
  nbins++;
  e_range -= 2;
  if (bin) {
    e_low += e_range;
    e_range = 2;
    renorm();
    put_bit((e_low >> 9) & 1);
    put_raw((e_low >> 8) & 1);
    put_raw(1);
  } else renorm();
}

/* NEIGHBORS */
static mb_t *mb_at(int addr) { return &mbs[addr - g_first]; }
static mb_t *left_of(int addr) {
  if (addr % g_width == 0 || addr - 1 < g_first) return 0;
  return mb_at(addr - 1);
}
static mb_t *top_of(int addr) {
  if (addr - g_width < g_first) return 0;
  return mb_at(addr - g_width);
}
static int is_i16(const mb_t *m) { return m->type >= 1 && m->type <= 24; }
/* CHROMA FORMAT: g_chroma is ChromaArrayType */
static int chroma_syntax(void) { return g_chroma == 1 || g_chroma == 2; }
static int ac_per_comp(void) { return g_chroma == 2 ? 8 : 4; }
static int nmax(int cat) { return cat == 3 && g_chroma == 2 ? 8 : max_coeff[cat]; }
static int pcm_samples(void) { return 256 * (g_chroma == 3 ? 3 : 1) + (g_chroma == 1 ? 128 : g_chroma == 2 ? 256 : 0); }
static int is_8x8(int cat) { return cat == 5 || cat == 9 || cat == 13; }
/* Wide records: 32-bit levels, 4 a beat */
static int wide(void) { return g_depth_luma > 0 || (g_chroma > 0 && g_depth_chroma > 0); }
static int cat_depth(int cat) { return cat <= 2 || cat == 5 ? g_depth_luma : g_depth_chroma; }
/* bits of PCM sample i: luma samples first */
static int pcm_bits(int i) { return 8 + (i < 256 ? g_depth_luma : g_depth_chroma); }
/* colour plane of a luma-style category: 0 luma, 1 Cb, 2 Cr */
static int plane_of(int cat) { return cat < 6 ? 0 : cat < 10 ? 1 : 2; }
static int is_pcm(const mb_t *m) { return m->type == 25; }

/* coded_block_flag of 4x4 block at raster (x, y) of plane p of MB m, as a neighbor */
static int luma_cbf(const mb_t *m, int p, int x, int y) {
  if (!m) return 1;
  if (is_pcm(m)) return 1;
  if (!((m->cbp_luma >> ((y / 2) * 2 + x / 2)) & 1)) return 0;
  if (m->t8x8) return g_chroma == 3 ? m->cbf_8x8[p][(y / 2) * 2 + x / 2] : 1;
  return m->cbf_luma[p][y * 4 + x];
}
/* coded_block_flag of 8x8 block b8 of plane p, as a 4:4:4 neighbor: only an
 * 8x8-transform MB with the CBP bit set has one */
static int cbf_8x8_of(const mb_t *m, int p, int b8) {
  if (!m) return 1;
  if (is_pcm(m)) return 1;
  if (!m->t8x8 || !((m->cbp_luma >> b8) & 1)) return 0;
  return m->cbf_8x8[p][b8];
}
static int chroma_ac_cbf(const mb_t *m, int comp, int x, int y) {
  if (!m) return 1;
  if (is_pcm(m)) return 1;
  if (m->cbp_chroma != 2) return 0;
  return m->cbf_cac[comp * ac_per_comp() + y * 2 + x];
}

/* coded_block_flag context of block b of the current MB */
static int cbf_ctx(mb_t *m, block_t *b) {
  int a, t;
  mb_t *l = left_of(m->addr), *u = top_of(m->addr);
  switch (b->cat) {
  case 0:
  case 6:
  case 10: {
    int p = plane_of(b->cat);
    a = !l ? 1 : is_pcm(l) ? 1 : is_i16(l) ? l->cbf_dc[p] : 0;
    t = !u ? 1 : is_pcm(u) ? 1 : is_i16(u) ? u->cbf_dc[p] : 0;
    break;
  }
  case 5:
  case 9:
  case 13: {
    int p = plane_of(b->cat), x = b->idx & 1, y = b->idx >> 1;
    a = x > 0 ? cbf_8x8_of(m, p, b->idx - 1) : cbf_8x8_of(l, p, b->idx + 1);
    t = y > 0 ? cbf_8x8_of(m, p, b->idx - 2) : cbf_8x8_of(u, p, b->idx + 2);
    break;
  }
  case 1:
  case 2:
  case 7:
  case 8:
  case 11:
  case 12: {
    int p = plane_of(b->cat);
    int x = ((b->idx >> 2) & 1) * 2 + (b->idx & 1), y = (b->idx >> 3) * 2 + ((b->idx >> 1) & 1);
    a = x > 0 ? luma_cbf(m, p, x - 1, y) : luma_cbf(l, p, 3, y);
    t = y > 0 ? luma_cbf(m, p, x, y - 1) : luma_cbf(u, p, x, 3);
    break;
  }
  case 3:
    a = !l ? 1 : is_pcm(l) ? 1 : l->cbp_chroma ? l->cbf_cdc[b->idx] : 0;
    t = !u ? 1 : is_pcm(u) ? 1 : u->cbp_chroma ? u->cbf_cdc[b->idx] : 0;
    break;
  default: {
    int nac = ac_per_comp(), comp = b->idx / nac, x = b->idx & 1, y = (b->idx % nac) >> 1;
    a = x > 0 ? chroma_ac_cbf(m, comp, 0, y) : chroma_ac_cbf(l, comp, 1, y);
    t = y > 0 ? chroma_ac_cbf(m, comp, x, y - 1) : chroma_ac_cbf(u, comp, x, nac / 2 - 1);
    break;
  }
  }
  return cbf_base[b->cat] + a + 2 * t;
}

/* RESIDUAL BLOCK */
static void enc_block(mb_t *m, block_t *b) {
  int n = nmax(b->cat), last = -1, i, k, count = 0;
  for (i = 0; i < n; i++)
    if (b->coeff[i]) {
      last = i;
      count++;
    }
  if (!is_8x8(b->cat) || g_chroma == 3) enc_bin(cbf_ctx(m, b), count > 0);
  else if (count == 0) abort();
  b->coded = count > 0;
  if (!count) return;
  for (i = 0; i < n - 1; i++) {
    int dc = g_chroma == 2 ? i / 2 : i;
    int si = is_8x8(b->cat) ? sig_8x8[i] : b->cat == 3 ? (dc < 2 ? dc : 2) : i;
    int li = is_8x8(b->cat) ? last_8x8[i] : si;
    enc_bin(sig_base[b->cat] + si, b->coeff[i] != 0);
    if (b->coeff[i]) {
      enc_bin(last_base[b->cat] + li, i == last);
      if (i == last) break;
    }
  }
  {
    int eq1 = 0, gt1 = 0;
    for (k = last; k >= 0; k--) {
      int v = b->coeff[k], a, prefix, j;
      if (!v) continue;
      a = (v < 0 ? -v : v) - 1;
      prefix = a < 14 ? a : 14;
      for (j = 0; j < prefix || (j == prefix && prefix < 14); j++) {
        int inc = j == 0 ? (gt1 ? 0 : (1 + eq1 < 4 ? 1 + eq1 : 4))
                         : 5 + (gt1 < 4 - (b->cat == 3) ? gt1 : 4 - (b->cat == 3));
        enc_bin(abs_base[b->cat] + inc, j < prefix);
      }
      if (a >= 14) {
        int s = a - 14, e = 0;
        while (s >= (1 << e)) {
          enc_bypass(1);
          s -= 1 << e;
          e++;
        }
        enc_bypass(0);
        while (e--) enc_bypass((s >> e) & 1);
      }
      enc_bypass(v < 0);
      if (a == 0) eq1++;
      else gt1++;
    }
  }
}

/* ONE MB */
static int prev_qpd_nz;
static void enc_mb(mb_t *m, int last) {
  mb_t *l = left_of(m->addr), *u = top_of(m->addr);
  int i;
  int a = l && l->type != 0, t = u && u->type != 0;
  enc_bin(3 + a + t, m->type != 0);
  if (m->type == 25) {
    enc_terminate(1);
    m->pcm_nbits = 0;
    while (out_bits & 7) {
      put_raw((m->pcm_align >> (6 - m->pcm_nbits)) & 1);
      m->pcm_nbits++;
    }
    /* The record keeps only the bits that were coded. */
    m->pcm_align &= (0x7f << (7 - m->pcm_nbits)) & 0x7f;
    for (i = 0; i < pcm_samples(); i++) {
      int j;
      for (j = pcm_bits(i) - 1; j >= 0; j--) put_raw((m->pcm[i] >> j) & 1);
    }
    enc_init();
  } else if (m->type != 0) {
    enc_terminate(0);
    enc_bin(6, m->cbp_luma != 0);
    enc_bin(7, m->cbp_chroma != 0);
    if (m->cbp_chroma) enc_bin(8, m->cbp_chroma == 2);
    enc_bin(9, ((m->type - 1) & 3) >> 1);
    enc_bin(10, (m->type - 1) & 1);
  } else {
    if (g_t8x8) enc_bin(399 + (l && l->t8x8) + (u && u->t8x8), m->t8x8);
    for (i = 0; i < (m->t8x8 ? 4 : 16); i++) {
      enc_bin(68, m->pred_flag[i]);
      if (!m->pred_flag[i]) {
        enc_bin(69, m->pred_rem[i] & 1);
        enc_bin(69, (m->pred_rem[i] >> 1) & 1);
        enc_bin(69, (m->pred_rem[i] >> 2) & 1);
      }
    }
  }
  if (m->type != 25) {
    if (chroma_syntax()) {
      int ca = l && !is_pcm(l) && l->cpm != 0, ct = u && !is_pcm(u) && u->cpm != 0;
      enc_bin(64 + ca + ct, m->cpm > 0);
      if (m->cpm > 0) enc_bin(67, m->cpm > 1);
      if (m->cpm > 1) enc_bin(67, m->cpm > 2);
    }
    if (m->type == 0) {
      for (i = 0; i < 4; i++) {
        int x = i & 1, y = i >> 1, ca, ct;
        if (x) ca = !((m->cbp_luma >> (i - 1)) & 1);
        else ca = l && !is_pcm(l) && !((l->cbp_luma >> (i + 1)) & 1);
        if (y) ct = !((m->cbp_luma >> (i - 2)) & 1);
        else ct = u && !is_pcm(u) && !((u->cbp_luma >> (i + 2)) & 1);
        enc_bin(73 + ca + 2 * ct, (m->cbp_luma >> i) & 1);
      }
      if (chroma_syntax()) {
        int ca = l && (is_pcm(l) || l->cbp_chroma != 0), ct = u && (is_pcm(u) || u->cbp_chroma != 0);
        enc_bin(77 + ca + 2 * ct, m->cbp_chroma != 0);
        if (m->cbp_chroma) {
          ca = l && (is_pcm(l) || l->cbp_chroma == 2);
          ct = u && (is_pcm(u) || u->cbp_chroma == 2);
          enc_bin(81 + ca + 2 * ct, m->cbp_chroma == 2);
        }
      }
    }
    if (is_i16(m) || m->cbp_luma || m->cbp_chroma) {
      int v = m->qpd, k = v > 0 ? 2 * v - 1 : -2 * v, j;
      for (j = 0; j <= k; j++) enc_bin(j == 0 ? 60 + prev_qpd_nz : j == 1 ? 62 : 63, j < k);
      for (j = 0; j < m->nblocks; j++) {
        block_t *b = &m->blk[j];
        enc_block(m, b);
        switch (b->cat) {
        case 0:
        case 6:
        case 10: m->cbf_dc[plane_of(b->cat)] = b->coded; break;
        case 5:
        case 9:
        case 13: m->cbf_8x8[plane_of(b->cat)][b->idx] = b->coded; break;
        case 3: m->cbf_cdc[b->idx] = b->coded; break;
        case 4: m->cbf_cac[b->idx] = b->coded; break;
        default: {
          int x = ((b->idx >> 2) & 1) * 2 + (b->idx & 1), y = (b->idx >> 3) * 2 + ((b->idx >> 1) & 1);
          m->cbf_luma[plane_of(b->cat)][y * 4 + x] = b->coded;
          break;
        }
        }
      }
    }
  }
  prev_qpd_nz = m->qpd != 0;
  enc_terminate(last);
}

/* RANDOM SYNTAX */
static int rand_level(int depth) {
  int v;
  if (depth > 0 && pct(g_limit_pct)) {
    /* the range ends of the block's depth and long suffixes */
    int limit = 1 << (15 + depth), r = rnd() % 4;
    v = r == 0 ? limit - 1 : r == 1 ? limit : r == 2 ? 15 + (int)(rnd() % 200) : 1 + (int)(rnd() % (unsigned)(limit - 1));
    if (v == limit) return -limit;
  } else if (pct(g_limit_pct)) {
    int r = rnd() % 4;
    v = r == 0 ? 32767 : r == 1 ? 32768 : r == 2 ? 15 + (int)(rnd() % 200) : 1000 + (int)(rnd() % 20000);
    if (v == 32768) return -32768;
  } else {
    v = 1 + (int)(rnd() % (pct(70) ? 2 : g_level_max));
  }
  return pct(50) ? -v : v;
}
static void add_block(mb_t *m, int cat, int idx) {
  block_t *b = &m->blk[m->nblocks++];
  memset(b, 0, sizeof(*b));
  b->cat = cat;
  b->idx = idx;
}

/* Every block that the syntax codes for the MB, in syntax order. */
static void list_blocks(mb_t *m) {
  int i, p;
  m->nblocks = 0;
  if (m->type == 25 || (!is_i16(m) && !m->cbp_luma && !m->cbp_chroma)) return;
  for (p = 0; p < (g_chroma == 3 ? 3 : 1); p++) {
    /* categories of the plane: luma 0, 1, 2, 5, Cb 6 to 9, Cr 10 to 13 */
    int dc = p == 0 ? 0 : 2 + 4 * p, ac = dc + 1, c4x4 = dc + 2, c8x8 = p == 0 ? 5 : dc + 3;
    if (is_i16(m)) {
      add_block(m, dc, 0);
      if (m->cbp_luma)
        for (i = 0; i < 16; i++) add_block(m, ac, i);
    } else if (m->t8x8) {
      for (i = 0; i < 4; i++)
        if ((m->cbp_luma >> i) & 1) add_block(m, c8x8, i);
    } else {
      for (i = 0; i < 16; i++)
        if ((m->cbp_luma >> (i >> 2)) & 1) add_block(m, c4x4, i);
    }
  }
  if (m->cbp_chroma) {
    add_block(m, 3, 0);
    add_block(m, 3, 1);
  }
  if (m->cbp_chroma == 2)
    for (i = 0; i < 2 * ac_per_comp(); i++) add_block(m, 4, i);
}

static void rand_coeffs(block_t *b) {
  int n = nmax(b->cat), i, any = 0;
  int density = g_heavy ? 90 : (int)(rnd() % 60) + 5;
  if (!(is_8x8(b->cat) && g_chroma != 3) && !pct(g_heavy ? 100 : 70)) return;
  for (i = 0; i < n; i++)
    if (pct(density)) {
      b->coeff[i] = rand_level(cat_depth(b->cat));
      any = 1;
    }
  if (!any) b->coeff[rnd() % n] = rand_level(cat_depth(b->cat));
}

static void rand_mb(mb_t *m, int addr) {
  int i;
  memset(m, 0, sizeof(*m));
  m->addr = addr;
  if (pct(g_pcm_pct)) {
    m->type = 25;
    m->pcm_align = (int)(rnd() & 0x7f);
    /* 4:2:0 and 4:0:0 draw 384 samples, so their seeds keep their slices. */
    for (i = 0; i < (g_chroma <= 1 ? 384 : pcm_samples()); i++) m->pcm[i] = (uint16_t)(rnd() & ((1u << pcm_bits(i)) - 1));
    return;
  }
  if (pct(g_i16_pct)) {
    int luma = g_heavy || pct(50), chroma = chroma_syntax() ? (int)(rnd() % 3) : 0;
    m->type = 1 + (int)(rnd() % 4) + 4 * chroma + 12 * luma;
    m->cbp_luma = luma ? 15 : 0;
    m->cbp_chroma = chroma;
  } else {
    m->type = 0;
    m->t8x8 = g_t8x8 && pct(50);
    for (i = 0; i < (m->t8x8 ? 4 : 16); i++) {
      m->pred_flag[i] = pct(50);
      m->pred_rem[i] = m->pred_flag[i] ? 0 : (int)(rnd() % 8);
    }
    m->cbp_luma = g_heavy ? 15 : (int)(rnd() % 16);
    m->cbp_chroma = chroma_syntax() ? (g_heavy ? 2 : (int)(rnd() % 3)) : 0;
  }
  if (chroma_syntax()) m->cpm = rnd() % 4;
  if (is_i16(m) || m->cbp_luma || m->cbp_chroma)
    m->qpd = pct(30) ? (int)(rnd() % (unsigned)(52 + 6 * g_depth_luma)) - 26 - 3 * g_depth_luma : 0;
  list_blocks(m);
  for (i = 0; i < m->nblocks; i++) rand_coeffs(&m->blk[i]);
}

/* EXPECTED RECORDS */
static uint32_t *new_beat(void) {
  uint32_t *b = beats[nbeats++];
  memset(b, 0, 16);
  return b;
}
static void set_bits(uint32_t *b, int lsb, int width, uint32_t v) {
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((v >> i) & 1) b[bit >> 5] |= 1u << (bit & 31);
  }
}
static void record_mb(mb_t *m) {
  uint32_t *h = new_beat();
  int i, nblk = 0;
  set_bits(h, 0, 18, (uint32_t)m->addr);
  set_bits(h, 18, 6, (uint32_t)m->type);
  set_bits(h, 25, 1, (uint32_t)m->t8x8);
  if (m->type == 0) set_bits(h, 26, 6, (uint32_t)(m->cbp_luma | m->cbp_chroma << 4));
  set_bits(h, 32, 7, (uint32_t)m->qpd & 0x7f);
  if (m->type != 25) set_bits(h, 39, 2, (uint32_t)m->cpm);
  if (m->type == 25) set_bits(h, 41, 7, (uint32_t)m->pcm_align);
  set_bits(h, 124, 4, 1);
  if (m->type == 0) {
    uint32_t *p = new_beat();
    for (i = 0; i < (m->t8x8 ? 4 : 16); i++)
      set_bits(p, 4 * i, 4, (uint32_t)(m->pred_flag[i] << 3 | m->pred_rem[i]));
    set_bits(p, 124, 4, 2);
  }
  if (m->type == 25) {
    int s;
    int per_beat = wide() ? 8 : 16, bits = wide() ? 16 : 8;
    for (s = 0; s < pcm_samples(); s += per_beat) {
      uint32_t *p = new_beat();
      for (i = 0; i < per_beat; i++) set_bits(p, bits * i, bits, m->pcm[s + i]);
    }
  }
  for (i = 0; i < m->nblocks; i++) {
    block_t *b = &m->blk[i];
    int n = nmax(b->cat), j, c = 0;
    uint32_t *bb, *lv = 0;
    if (!b->coded) continue;
    nblk++;
    bb = new_beat();
    for (j = 0; j < n; j++)
      if (b->coeff[j]) set_bits(bb, j, 1, 1);
    set_bits(bb, 64, 4, (uint32_t)b->cat);
    set_bits(bb, 68, 4, (uint32_t)b->idx);
    set_bits(bb, 124, 4, 4);
    for (j = 0; j < n; j++)
      if (b->coeff[j]) {
        if (wide()) {
          if (c % 4 == 0) lv = new_beat();
          set_bits(lv, 32 * (c % 4), 32, (uint32_t)b->coeff[j]);
        } else {
          if (c % 8 == 0) lv = new_beat();
          set_bits(lv, 16 * (c % 8), 16, (uint32_t)b->coeff[j] & 0xffff);
        }
        c++;
      }
  }
  set_bits(h, 48, 6, (uint32_t)nblk);
}

/* DPI ENTRY POINTS */
#ifdef __cplusplus
extern "C" {
#endif
int dec_gen(int seed, int width, int pic_size, int first_mb, int nmb, int chroma, int t8x8,
            int queue, int index) {
  int i;
  rng = (uint32_t)seed * 2654435761u + 12345u;
  if (!rng) rng = 1;
  g_width = width;
  g_pic_size = pic_size;
  g_first = first_mb;
  g_nmb = nmb > MAX_MBS ? MAX_MBS : nmb;
  g_chroma = chroma;
  g_t8x8 = t8x8;
  g_queue = queue;
  g_index = index;
  /* The 4:4:4 contexts take states of their own index, so the draws of the
   * other contexts stay those of each seed. */
  for (i = 0; i < CTX_COUNT_420; i++) ctx_init[i] = (uint8_t)(rnd() % 126);
  for (; i < CTX_COUNT; i++) ctx_init[i] = (uint8_t)((i * 37u + (uint32_t)seed) % 126u);
  for (i = 0; i < g_nmb; i++) rand_mb(&mbs[i], first_mb + i);
  if (g_inject_kind && g_inject_mb < g_nmb) {
    /* An I_16x16 MB whose mb_qp_delta (kind 1) or DC level (kind 2) is out of range. */
    mb_t *m = &mbs[g_inject_mb];
    memset(m, 0, sizeof(*m));
    m->addr = first_mb + g_inject_mb;
    m->type = 13;
    m->cbp_luma = 15;
    m->qpd = g_inject_kind == 1 ? 27 + 3 * g_depth_luma : 0;
    list_blocks(m);
    if (g_inject_kind == 2) m->blk[0].coeff[0] = g_depth_luma ? 1 << (15 + g_depth_luma) : 40000;
  }
  /* A P slice of skipped MBs up to one whose mvd is out of range: +32768
   * (kind 3) or a suffix with twelve prefix ones (kind 4). Kind 5 is an
   * MBAFF P slice whose first pair has a skipped top MB and a bottom MB with
   * an mvd of +32768. */
  g_bad_mvd = g_inject_kind >= 3 && g_inject_kind <= 5 && g_inject_mb < g_nmb ? g_inject_kind : 0;
  g_bad_mb = g_inject_mb;
  g_inject_kind = 0;
  return g_nmb;
}

void dec_knobs(int pcm_pct, int i16_pct, int level_max, int limit_pct, int heavy) {
  g_pcm_pct = pcm_pct;
  g_i16_pct = i16_pct;
  g_level_max = level_max;
  g_limit_pct = limit_pct;
  g_heavy = heavy;
}

int dec_ctx_init(int idx) { return ctx_init[idx]; }

/* Bit depths minus 8 of the slices that follow. */
void dec_depths(int luma, int chroma) {
  g_depth_luma = luma;
  g_depth_chroma = chroma;
}

/* The next generated slice gets an invalid element in MB mb_index. */
void dec_inject(int kind, int mb_index) {
  g_inject_kind = kind;
  g_inject_mb = mb_index;
}

/* P slice with an out-of-range mvd: mb_skip_flag and P_L0_16x16 bins, the
 * mvd_l0 x prefix and its UEG3 suffix, then filler bins and the flush. */
static void enc_bad_mvd(void) {
  int i, k, ones = g_bad_mvd == 4 ? 12 : 11, bits = g_bad_mvd == 4 ? 15 : 14;
  /* The held top MB is dropped with its bottom MB, so no record is due. The
   * bottom MB's skip flag and the pair's field flag see no neighbor. */
  if (g_bad_mvd == 5) {
    enc_bin(11, 1);
    enc_bin(11, 0);
    enc_bin(70, 0);
  }
  for (i = 0; i < g_bad_mb && g_bad_mvd != 5; i++) {
    uint32_t *h = new_beat();
    enc_bin(11, 1);
    enc_terminate(0);
    set_bits(h, 0, 18, (uint32_t)(g_first + i));
    set_bits(h, 24, 1, 1);
    set_bits(h, 124, 4, 1);
  }
  if (g_bad_mvd != 5) enc_bin(11, 0);
  enc_bin(14, 0);
  enc_bin(15, 0);
  enc_bin(16, 0);
  for (k = 0; k < 9; k++) enc_bin(k == 0 ? 40 : 40 + (k + 2 < 6 ? k + 2 : 6), 1);
  for (k = 0; k < ones; k++) enc_bypass(1);
  enc_bypass(0);
  for (k = 0; k < bits; k++) enc_bypass(1);
  enc_bypass(0);
  enc_bin(47, 0);
  for (k = 0; k < 4; k++) enc_bin(73, 0);
  enc_terminate(1);
}

/* Encodes the slice and builds the expected records; returns the RBSP bits. */
int dec_encode(void) {
  int i;
  memset(out, 0, sizeof(out));
  out_bits = 0;
  nbeats = 0;
  nbins = 0;
  prev_qpd_nz = 0;
  memcpy(ctx, ctx_init, sizeof(ctx));
  enc_init();
  if (g_bad_mvd) {
    enc_bad_mvd();
    while (out_bits & 7) put_raw(0);
    return out_bits;
  }
  for (i = 0; i < g_nmb; i++) {
    enc_mb(&mbs[i], i == g_nmb - 1);
    record_mb(&mbs[i]);
  }
  while (out_bits & 7) put_raw(0);
  return out_bits;
}

int dec_byte(int i) { return out[i]; }

/* RE-ENCODING OF DECODED RECORDS */
static uint32_t got_beats[MAX_BEATS][4];
static int got_count;
static uint8_t ref_bytes[MAX_BYTES];
static int ref_count;

void dec_setup(int width, int pic_size, int first_mb, int chroma, int t8x8) {
  g_width = width;
  g_pic_size = pic_size;
  g_first = first_mb;
  g_chroma = chroma;
  g_t8x8 = t8x8;
  got_count = 0;
  ref_count = 0;
}
void dec_set_init(int idx, int state) { ctx_init[idx] = (uint8_t)state; }
void dec_put_beat(int w0, int w1, int w2, int w3) {
  uint32_t *b = got_beats[got_count++];
  b[0] = (uint32_t)w0;
  b[1] = (uint32_t)w1;
  b[2] = (uint32_t)w2;
  b[3] = (uint32_t)w3;
}
void dec_put_byte(int v) { ref_bytes[ref_count++] = (uint8_t)v; }

static uint32_t get_bits(const uint32_t *b, int lsb, int width) {
  uint32_t v = 0;
  int i;
  for (i = 0; i < width; i++) v |= ((b[(lsb + i) >> 5] >> ((lsb + i) & 31)) & 1u) << i;
  return v;
}

/* Rebuilds the MBs from the decoded records, encodes them again and returns
 * the first bit that differs from the reference slice data, or -1. */
int dec_reencode(void) {
  int n = 0, i = 0, k;
  while (i < got_count && n < MAX_MBS) {
    mb_t *m = &mbs[n++];
    const uint32_t *h = got_beats[i++];
    int nblk, cbp;
    memset(m, 0, sizeof(*m));
    m->addr = (int)get_bits(h, 0, 18);
    m->type = (int)get_bits(h, 18, 6);
    m->t8x8 = (int)get_bits(h, 25, 1);
    cbp = (int)get_bits(h, 26, 6);
    m->qpd = (int)get_bits(h, 32, 7);
    if (m->qpd >= 64) m->qpd -= 128;
    m->cpm = (int)get_bits(h, 39, 2);
    m->pcm_align = (int)get_bits(h, 41, 7);
    nblk = (int)get_bits(h, 48, 6);
    if (m->type == 0) {
      m->cbp_luma = cbp & 15;
      m->cbp_chroma = cbp >> 4;
    } else if (is_i16(m)) {
      m->cbp_luma = m->type >= 13 ? 15 : 0;
      m->cbp_chroma = ((m->type - 1) / 4) % 3;
    }
    if (m->type == 0) {
      const uint32_t *p = got_beats[i++];
      for (k = 0; k < (m->t8x8 ? 4 : 16); k++) {
        m->pred_flag[k] = (int)get_bits(p, 4 * k + 3, 1);
        m->pred_rem[k] = (int)get_bits(p, 4 * k, 3);
      }
    }
    if (m->type == 25) {
      int per_beat = wide() ? 8 : 16, bits = wide() ? 16 : 8;
      for (k = 0; k < pcm_samples(); k++)
        m->pcm[k] = (uint16_t)get_bits(got_beats[i + k / per_beat], bits * (k % per_beat), bits);
      i += pcm_samples() / per_beat;
    }
    list_blocks(m);
    for (k = 0; k < nblk; k++) {
      const uint32_t *bb = got_beats[i++];
      int cat = (int)get_bits(bb, 64, 4), idx = (int)get_bits(bb, 68, 4), j, c = 0, t;
      block_t *b = 0;
      for (t = 0; t < m->nblocks; t++)
        if (m->blk[t].cat == cat && m->blk[t].idx == idx) b = &m->blk[t];
      if (!b) return 0;
      for (j = 0; j < 64; j++)
        if (get_bits(bb, j, 1)) {
          if (wide()) b->coeff[j] = (int32_t)get_bits(got_beats[i + c / 4], 32 * (c % 4), 32);
          else b->coeff[j] = (int16_t)get_bits(got_beats[i + c / 8], 16 * (c % 8), 16);
          c++;
        }
      i += wide() ? (c + 3) / 4 : (c + 7) / 8;
    }
  }
  g_nmb = n;
  memset(out, 0, sizeof(out));
  out_bits = 0;
  nbins = 0;
  prev_qpd_nz = 0;
  memcpy(ctx, ctx_init, sizeof(ctx));
  enc_init();
  for (k = 0; k < n; k++) enc_mb(&mbs[k], k == n - 1);
  for (k = 0; k < out_bits; k++) {
    int a = (out[k >> 3] >> (7 - (k & 7))) & 1;
    int r = k / 8 < ref_count ? (ref_bytes[k >> 3] >> (7 - (k & 7))) & 1 : -1;
    if (a != r) return k;
  }
  return -1;
}
int dec_beat_count(void) { return nbeats; }
int dec_beat_word(int i, int w) { return (int)beats[i][w]; }
int dec_bins(void) { return (int)nbins; }

#ifdef __cplusplus
}
#endif
