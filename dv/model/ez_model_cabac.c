#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ez_model_int.h"

/* BIT WRITER */

void ez_bw_init(ez_bitw *w)
{
    w->cap = 4096;
    w->data = (uint8_t*)calloc(w->cap, 1);
    w->bits = 0;
}

void ez_bw_free(ez_bitw *w)
{
    free(w->data);
    w->data = NULL;
    w->cap = 0;
    w->bits = 0;
}

static void bw_bit(ez_bitw *w, int bit)
{
    size_t byte = w->bits >> 3;
    if (byte >= w->cap) {
        size_t cap = w->cap * 2;
        w->data = (uint8_t*)realloc(w->data, cap);
        memset(w->data + w->cap, 0, cap - w->cap);
        w->cap = cap;
    }
    if (bit)
        w->data[byte] |= (uint8_t)(0x80 >> (w->bits & 7));
    else
        w->data[byte] &= (uint8_t)~(0x80 >> (w->bits & 7));
    w->bits++;
}

void ez_bw_put(ez_bitw *w, uint32_t value, int count)
{
    for (int i = count - 1; i >= 0; i--)
        bw_bit(w, (value >> i) & 1);
}

void ez_bw_ue(ez_bitw *w, uint32_t value)
{
    uint64_t v = (uint64_t)value + 1;
    int len = 0;
    while ((v >> len) > 1)
        len++;
    ez_bw_put(w, 0, len);
    for (int i = len; i >= 0; i--)
        bw_bit(w, (int)((v >> i) & 1));
}

void ez_bw_se(ez_bitw *w, int32_t value)
{
    ez_bw_ue(w, value > 0 ? (uint32_t)(2 * value - 1) : (uint32_t)(-2 * value));
}

void ez_bw_trailing(ez_bitw *w)
{
    bw_bit(w, 1);
    while (w->bits & 7)
        bw_bit(w, 0);
}

int ez_bit_at(const uint8_t *data, size_t pos)
{
    return (data[pos >> 3] >> (7 - (pos & 7))) & 1;
}

/* CONTEXT INITIALIZATION */

int ez_cabac_init_value(int slice_type, int init_idc, int qp, int ctx_idx)
{
    int column = slice_type == EZ_SLICE_I ? 0 : 1 + init_idc;
    int m, n, pre;

    /* The terminate context is fixed at pStateIdx 63 and not taken from the table. */
    if (ctx_idx == EZ_CTX_TERMINATE)
        return 63 << 1;
    if (qp < 0)
        qp = 0;
    if (qp > 51)
        qp = 51;
    m = ez_cabac_mn[ctx_idx][column][0];
    n = ez_cabac_mn[ctx_idx][column][1];
    pre = ((m * qp) >> 4) + n;
    if (pre < 1)
        pre = 1;
    if (pre > 126)
        pre = 126;
    if (pre <= 63)
        return (63 - pre) << 1;
    return ((pre - 64) << 1) | 1;
}

void ez_cabac_init_states(ez_cabac *c, int slice_type, int init_idc, int qp)
{
    for (int i = 0; i < EZ_MODEL_CTX_COUNT; i++)
        c->state[i] = (uint8_t)ez_cabac_init_value(slice_type, init_idc, qp, i);
}

/* RATE */

int ez_rate_cost_of(int state, int bin)
{
    static int cost[128][2];
    static int ready;

    /* p(LPS) = 0.5 * alpha^pStateIdx with alpha = (0.01875 / 0.5)^(1/63), the probability model of CABAC */
    if (!ready) {
        double alpha = pow(0.01875 / 0.5, 1.0 / 63.0);
        for (int st = 0; st < 128; st++) {
            double p_lps = 0.5 * pow(alpha, st >> 1);
            for (int b = 0; b < 2; b++) {
                double p = b == (st & 1) ? 1.0 - p_lps : p_lps;
                int c = (int)floor(-256.0 * log2(p) + 0.5);
                cost[st][b] = c > 4095 ? 4095 : c;
            }
        }
        ready = 1;
    }
    return cost[state & 127][bin & 1];
}

/* ENCODER */

static void put_bit(ez_cabac *c, int bit)
{
    if (c->first_bit)
        c->first_bit = 0;
    else
        ez_bw_put(c->out, (uint32_t)bit, 1);
    while (c->outstanding > 0) {
        ez_bw_put(c->out, (uint32_t)(1 - bit), 1);
        c->outstanding--;
    }
}

static void renorm_enc(ez_cabac *c)
{
    while (c->range < 256) {
        if (c->low < 256) {
            put_bit(c, 0);
        } else if (c->low >= 512) {
            c->low -= 512;
            put_bit(c, 1);
        } else {
            c->low -= 256;
            if (++c->outstanding > c->max_outstanding)
                c->max_outstanding = c->outstanding;
        }
        c->range <<= 1;
        c->low <<= 1;
    }
}

void ez_cabac_start_enc(ez_cabac *c, ez_bitw *out)
{
    c->decode = 0;
    c->out = out;
    c->low = 0;
    c->range = 510;
    c->first_bit = 1;
    c->outstanding = 0;
}

/* DECODER */

int ez_cabac_read_bit(ez_cabac *c)
{
    if (c->pos >= c->rbsp_bits)
        ez_cabac_fail(c, EZ_ST_DEC_TRUNC);
    return ez_bit_at(c->rbsp, c->pos++);
}

void ez_cabac_fail(ez_cabac *c, int status)
{
    c->fail_status = status;
    longjmp(c->fail, 1);
}

void ez_cabac_start_dec(ez_cabac *c, const uint8_t *rbsp, size_t rbsp_bits, size_t pos)
{
    c->decode = 1;
    c->rbsp = rbsp;
    c->rbsp_bits = rbsp_bits;
    c->pos = pos;
    c->range = 510;
    c->offset = 0;
    for (int i = 0; i < 9; i++)
        c->offset = (c->offset << 1) | (uint32_t)ez_cabac_read_bit(c);

    /* codIOffset 510 and 511 cannot start a conforming stream. */
    if (c->offset >= 510)
        ez_cabac_fail(c, EZ_ST_DEC_SYNTAX);
}

/* BINS */

int ez_cabac_bin(ez_cabac *c, int ctx_idx, int bin)
{
    uint8_t *st = &c->state[ctx_idx];
    int read_state = *st;
    int p_state = *st >> 1;
    int mps = *st & 1;
    uint32_t lps = ez_range_lps[p_state][(c->range >> 6) & 3];

    c->reg_bins++;
    c->mb_bins++;
    c->range -= lps;
    if (c->decode) {
        if (c->offset >= c->range) {
            bin = !mps;
            c->offset -= c->range;
            c->range = lps;
        } else {
            bin = mps;
        }
    } else if (bin != mps) {
        c->low += c->range;
        c->range = lps;
    }

    c->est += (uint64_t)ez_rate_cost_of(read_state, bin);
    if (bin != mps) {
        if (p_state == 0)
            mps = 1 - mps;
        p_state = ez_trans_lps[p_state];
    } else if (p_state < 62) {
        p_state++;
    }
    *st = (uint8_t)((p_state << 1) | mps);

    if (c->decode) {
        while (c->range < 256) {
            c->range <<= 1;
            c->offset = (c->offset << 1) | (uint32_t)ez_cabac_read_bit(c);
        }
    } else {
        renorm_enc(c);
    }
    return bin;
}

int ez_cabac_bypass(ez_cabac *c, int bin)
{
    c->byp_bins++;
    c->mb_bins++;
    c->est += 256;
    if (c->decode) {
        c->offset = (c->offset << 1) | (uint32_t)ez_cabac_read_bit(c);
        if (c->offset >= c->range) {
            c->offset -= c->range;
            return 1;
        }
        return 0;
    }
    c->low <<= 1;
    if (bin)
        c->low += c->range;
    if (c->low >= 1024) {
        put_bit(c, 1);
        c->low -= 1024;
    } else if (c->low < 512) {
        put_bit(c, 0);
    } else {
        c->low -= 512;
        if (++c->outstanding > c->max_outstanding)
            c->max_outstanding = c->outstanding;
    }
    return bin;
}

int ez_cabac_terminate(ez_cabac *c, int bin)
{
    c->term_bins++;
    c->mb_bins++;
    c->range -= 2;
    if (c->decode) {
        if (c->offset >= c->range) {
            bin = 1;
        } else {
            bin = 0;
            while (c->range < 256) {
                c->range <<= 1;
                c->offset = (c->offset << 1) | (uint32_t)ez_cabac_read_bit(c);
            }
        }
    } else if (bin) {
        c->low += c->range;
        c->range = 2;
        renorm_enc(c);
        put_bit(c, (c->low >> 9) & 1);
        ez_bw_put(c->out, ((c->low >> 7) & 3) | 1, 2);
    } else {
        renorm_enc(c);
    }
    c->est += bin ? 10 * 256 : 2;
    return bin;
}
