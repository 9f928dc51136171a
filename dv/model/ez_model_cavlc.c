#include <stdlib.h>
#include <string.h>

#include "ez_model_int.h"

/* SLICE CODER STATE */

typedef struct {
    const ez_slice *s;
    int decode;
    ez_bitw *out;
    const uint8_t *rbsp;
    size_t stop;
    size_t pos;
    jmp_buf fail;
    int fail_status;
    ez_nbr *nbr;
    int cur;
    ez_nbr_map map;
    ez_mb *mb;
    ez_mbinfo info;
    int mvd_next;
    int nc_from; /* neighbor kinds of the last block_nc */
    int nc_edges; /* edges of the last block_nc, a bit for each EZ_CASE_NC edge */
    int case_plane; /* plane and EZ_CASE_NC block kind of the block being coded, kind -1 for others */
    int case_kind;
    int case_chroma; /* 1 while a block of chroma depth is coded */
} cav;

#define NC_FROM_UNAVAILABLE 1
#define NC_FROM_SKIPPED 2
#define NC_FROM_PCM 4

/* Syntax counts of the last slice coded, read with ez_model_syntax_count */
int ez_cavlc_counts[EZ_SYN_CAVLC_COUNT];
int ez_case_counts[5][16][16][32];

static void fail(cav *x, int status)
{
    x->fail_status = status;
    longjmp(x->fail, 1);
}

/* BIT LEVEL */

static int read_bit(cav *x)
{
    if (x->pos >= x->stop)
        fail(x, EZ_ST_DEC_TRUNC);
    return ez_bit_at(x->rbsp, x->pos++);
}

static uint32_t code_u(cav *x, int n, uint32_t v)
{
    if (!x->decode) {
        ez_bw_put(x->out, v, n);
        return v;
    }
    v = 0;
    for (int i = 0; i < n; i++)
        v = (v << 1) | (uint32_t)read_bit(x);
    return v;
}

/* A decoded value of 2^31 and above turns negative where it is kept as an int, so the range checks
   of those elements reject negative values too. */
static uint32_t code_ue(cav *x, uint32_t v)
{
    int zeros = 0;
    if (!x->decode) {
        ez_bw_ue(x->out, v);
        return v;
    }
    while (!read_bit(x))
        if (++zeros > 31)
            fail(x, EZ_ST_DEC_SYNTAX);
    return (uint32_t)((1ull << zeros) - 1 + code_u(x, zeros, 0));
}

static int code_se(cav *x, int v)
{
    uint32_t k = code_ue(x, v > 0 ? (uint32_t)(2 * v - 1) : (uint32_t)(-2 * (int64_t)v));
    return (k & 1) ? (int)((k + 1) / 2) : -(int)(k / 2);
}

static int code_te(cav *x, int v, int range)
{
    if (range > 1)
        return (int)code_ue(x, (uint32_t)v);
    return !code_u(x, 1, !v);
}

/* one code of a prefix-free table of strings, NULL for unused entries. Bits that no code starts with
   are refused as soon as they are read. */
static int code_vlc(cav *x, const char *const *codes, int n, int v)
{
    char got[20];
    int len = 0;

    if (!x->decode) {
        for (const char *c = codes[v]; *c; c++)
            ez_bw_put(x->out, (uint32_t)(*c - '0'), 1);
        return v;
    }
    while (len < 19) {
        int open = 0;
        got[len++] = (char)('0' + read_bit(x));
        got[len] = 0;
        for (int i = 0; i < n; i++) {
            if (codes[i] && !strcmp(codes[i], got))
                return i;
            if (codes[i] && !strncmp(codes[i], got, (size_t)len))
                open = 1;
        }
        /* A code is refused at its first bit that no code continues, so a stop bit after that bit leaves
           the error DEC_SYNTAX. */
        if (!open)
            break;
    }
    fail(x, EZ_ST_DEC_SYNTAX);
    return 0;
}

/* NEIGHBORS */

static int luma_count(ez_nbr *n, int plane, int idx)
{
    if (n->pcm)
        return 16;
    return n->tc_luma[plane][idx];
}

/* Where a neighbor's count came from, for the syntax counts. */
static void note_neighbor(cav *x, const ez_nbr *nb)
{
    if (!nb)
        x->nc_edges |= 2;
    else if (nb != &x->nbr[x->cur] && x->s->mbaff && nb->field != x->map.cur_field)
        x->nc_edges |= x->map.cur_field ? 8 : 4;
    else if (nb != &x->nbr[x->cur])
        x->nc_edges |= 1;

    if (!nb)
        x->nc_from |= NC_FROM_UNAVAILABLE;
    else if (nb != &x->nbr[x->cur] && nb->skip)
        x->nc_from |= NC_FROM_SKIPPED;
    else if (nb != &x->nbr[x->cur] && nb->pcm)
        x->nc_from |= NC_FROM_PCM;
}

/* nC of a 4x4 block of plane 0 (luma) or, in 4:4:4, 1 (Cb) or 2 (Cr), or with plane -1 of a chroma AC
   block, NumC4x4 * iCbCr + chroma4x4BlkIdx */
static int block_nc(cav *x, int idx, int plane)
{
    int n[2], avail[2];

    x->nc_from = 0;
    x->nc_edges = 0;

    for (int top = 0; top < 2; top++) {
        ez_nbr *nb;
        int xw = 0, yw = 0;
        if (plane < 0) {
            int numc = ez_chroma_ac_blocks(x->s), c = idx / numc, b = idx % numc;
            nb = ez_nbr_locate(&x->map, (b & 1) * 4 - !top, (b >> 1) * 4 - top, 8, 2 * numc, &xw, &yw);
            avail[top] = nb != NULL;
            note_neighbor(x, nb);
            n[top] = nb ? (nb->pcm ? 16 : nb->tc_chroma[c][(yw / 4) * 2 + xw / 4]) : 0;
        } else {
            int bx = 2 * ((idx / 4) & 1) + (idx & 1), by = 2 * (idx / 8) + ((idx / 2) & 1);
            nb = ez_nbr_locate(&x->map, 4 * bx - !top, 4 * by - top, 16, 16, &xw, &yw);
            bx = xw / 4;
            by = yw / 4;
            avail[top] = nb != NULL;
            note_neighbor(x, nb);
            n[top] = nb ? luma_count(nb, plane, 8 * (by / 2) + 4 * (bx / 2) + 2 * (by & 1) + (bx & 1)) : 0;
        }
    }
    if (avail[0] && avail[1])
        return (n[0] + n[1] + 1) >> 1;
    if (avail[0])
        return n[0];
    if (avail[1])
        return n[1];
    return 0;
}

/* RESIDUAL BLOCK */

/* level_prefix of a levelCode (after the trailing-ones adjustment) at a suffixLength */
int ez_cavlc_level_prefix(int code, int suffix_length)
{
    int base, prefix = 15;
    if (suffix_length == 0 && code < 14)
        return code;
    if (suffix_length == 0 && code < 30)
        return 14;
    if (suffix_length > 0 && code < (15 << suffix_length))
        return code >> suffix_length;
    base = suffix_length == 0 ? 30 : 15 << suffix_length;
    while (code - base >= (1 << (prefix - 2)) - 4096)
        prefix++;
    return prefix;
}

/* smallest levelCode with the given level_prefix at a suffixLength */
int ez_cavlc_prefix_code(int prefix, int suffix_length)
{
    int low = 0, high = 1 << 30;
    while (low < high) {
        int middle = low + (high - low) / 2;
        if (ez_cavlc_level_prefix(middle, suffix_length) >= prefix)
            high = middle;
        else
            low = middle + 1;
    }
    return low;
}

static int code_level(cav *x, int level, int *suffix_length, int bump, int32_t limit)
{
    int sl = *suffix_length;
    int prefix, suffix = 0, suffix_size, code, value;

    if (!x->decode) {
        code = level > 0 ? 2 * level - 2 : -2 * level - 1;
        if (bump)
            code -= 2;
        if (sl == 0 && code < 14) {
            prefix = code;
            suffix_size = 0;
        } else if (sl == 0 && code < 30) {
            prefix = 14;
            suffix = code - 14;
            suffix_size = 4;
        } else if (sl > 0 && code < (15 << sl)) {
            prefix = code >> sl;
            suffix = code & ((1 << sl) - 1);
            suffix_size = sl;
        } else {
            int base = sl == 0 ? 30 : 15 << sl;
            prefix = 15;
            while (code - base >= (1 << (prefix - 2)) - 4096)
                prefix++;
            suffix = code - base - (prefix >= 16 ? (1 << (prefix - 3)) - 4096 : 0);
            suffix_size = prefix - 3;
        }
        code_u(x, prefix + 1, 1);
        if (suffix_size)
            code_u(x, suffix_size, (uint32_t)suffix);
        value = level;
    } else {
        /* A level_prefix above 19 + bit_depth_minus8 leaves the range whatever its suffix, so it is
           refused at its last zero bit. */
        int depth_minus8 = 0;
        while ((1 << (15 + depth_minus8)) < limit)
            depth_minus8++;
        prefix = 0;
        while (!read_bit(x))
            if (++prefix > 19 + depth_minus8)
                fail(x, EZ_ST_DEC_SYNTAX);
        code = (prefix < 15 ? prefix : 15) << sl;
        if (sl > 0 || prefix >= 14) {
            suffix_size = (prefix == 14 && sl == 0) ? 4 : prefix >= 15 ? prefix - 3 : sl;
            code += (int)code_u(x, suffix_size, 0);
        }
        if (prefix >= 15 && sl == 0)
            code += 15;
        if (prefix >= 16)
            code += (1 << (prefix - 3)) - 4096;
        if (bump)
            code += 2;
        value = (code & 1) ? (-code - 1) >> 1 : (code + 2) >> 1;
        if (value < -limit || value > limit - 1)
            fail(x, EZ_ST_DEC_SYNTAX);
    }
    if (prefix >= 14 && prefix < 32) {
        int depth = 0;
        while ((1 << (15 + depth)) < limit)
            depth++;
        ez_case_counts[EZ_CASE_LEVEL][2 * depth + x->case_chroma][sl][prefix]++;
    }
    if (prefix == 15)
        ez_cavlc_counts[EZ_SYN_LEVEL_PREFIX_15]++;
    else if (prefix >= 16)
        ez_cavlc_counts[EZ_SYN_LEVEL_PREFIX_16]++;
    if (sl == 0)
        sl = 1;
    if (abs(value) > (3 << (sl - 1)) && sl < 6)
        sl++;
    *suffix_length = sl;
    return value;
}

/* coefficients of one block in scan order, returns TotalCoeff. nC -1 and -2 are the chroma DC blocks of
   4:2:0 and 4:2:2. */
static int code_block(cav *x, int nc, int max_coeff, int32_t *coef, int depth)
{
    int cls = nc == -2 ? 5 : nc < 0 ? 4 : nc < 2 ? 0 : nc < 4 ? 1 : nc < 8 ? 2 : 3;
    int total = 0, ones = 0, total_zeros = 0, token, suffix_length;
    int32_t level[16], limit = (int32_t)1 << (7 + depth);
    int run[16];
    const char *codes[68];

    if (!x->decode) {
        int last = -1, zeros = 0;
        for (int i = 0; i < max_coeff; i++)
            if (coef[i])
                last = i;
        for (int i = last; i >= 0; i--) {
            if (coef[i]) {
                level[total] = coef[i];
                run[total] = 0;
                if (total > 0)
                    run[total - 1] = zeros;
                total++;
                zeros = 0;
            } else {
                zeros++;
            }
        }
        if (total > 0)
            run[total - 1] = zeros;
        for (int i = 0; i < total && i < 3 && abs(level[i]) == 1; i++)
            ones = i + 1;
        for (int i = 0; i < total; i++)
            total_zeros += run[i];
    }

    for (int i = 0; i < 68; i++)
        codes[i] = cls == 5 ? (i < 36 ? ez_coeff_token_dc422_code[i / 4][i % 4] : NULL)
                            : ez_coeff_token_code[cls][i / 4][i % 4];
    token = code_vlc(x, codes, cls == 4 ? 20 : cls == 5 ? 36 : 68, 4 * total + ones);
    total = token / 4;
    ones = token % 4;
    ez_cavlc_counts[EZ_SYN_NC_CLASS + (cls == 5 ? 4 : cls)]++;
    for (int bit = 0; bit < 3; bit++)
        if (cls < 4 && (x->nc_from & (1 << bit)))
            ez_cavlc_counts[EZ_SYN_NC_UNAVAILABLE_COUNT + bit]++;
    for (int edge = 0; edge < 4; edge++)
        if (cls < 4 && x->case_kind >= 0 && (x->nc_edges & (1 << edge)))
            ez_case_counts[EZ_CASE_NC][x->case_plane][x->case_kind][4 * cls + edge]++;
    if (total > max_coeff)
        fail(x, EZ_ST_DEC_SYNTAX);
    if (total == 0) {
        if (cls == 5)
            ez_case_counts[EZ_CASE_DC422][0][0][0]++;
        return 0;
    }

    suffix_length = (total > 10 && ones < 3) ? 1 : 0;
    for (int i = 0; i < total; i++) {
        if (i < ones) {
            int sign = (int)code_u(x, 1, level[i] < 0);
            level[i] = sign ? -1 : 1;
            ez_cavlc_counts[sign ? EZ_SYN_ONE_NEGATIVE : EZ_SYN_ONE_POSITIVE]++;
        } else {
            level[i] = code_level(x, x->decode ? 0 : level[i], &suffix_length, i == ones && ones < 3, limit);
        }
    }

    if (total < max_coeff) {
        if (max_coeff == 4) {
            total_zeros = code_vlc(x, ez_total_zeros_dc_code[total - 1], 4, total_zeros);
            if (total_zeros >= 0 && total_zeros < 4)
                ez_cavlc_counts[EZ_SYN_DC_TOTAL_ZEROS + total_zeros]++;
        } else if (max_coeff == 8) {
            total_zeros = code_vlc(x, ez_total_zeros_dc422_code[total - 1], 8, total_zeros);
        } else {
            total_zeros = code_vlc(x, ez_total_zeros_code[total - 1], 16, total_zeros);
        }
        if (total_zeros > max_coeff - total)
            fail(x, EZ_ST_DEC_SYNTAX);
    } else {
        total_zeros = 0;
    }
    if (cls == 5)
        ez_case_counts[EZ_CASE_DC422][total][total_zeros][ones]++;

    {
        int zeros_left = total_zeros;
        for (int i = 0; i < total - 1; i++) {
            if (zeros_left > 0) {
                int table = zeros_left < 7 ? zeros_left - 1 : 6;
                run[i] = code_vlc(x, ez_run_before_code[table], 15, run[i]);
                if (run[i] > zeros_left)
                    fail(x, EZ_ST_DEC_SYNTAX);
            } else {
                run[i] = 0;
            }
            zeros_left -= run[i];
        }
        run[total - 1] = zeros_left;
    }

    if (x->decode) {
        int pos = -1;
        memset(coef, 0, (size_t)max_coeff * sizeof *coef);
        for (int i = total - 1; i >= 0; i--) {
            pos += run[i] + 1;
            coef[pos] = level[i];
        }
    }
    return total;
}

static void block_to_coef(const ez_block *blk, int32_t *coef, int size)
{
    int j = 0;
    memset(coef, 0, (size_t)size * sizeof *coef);
    if (!blk)
        return;
    for (int i = 0; i < size; i++)
        if ((blk->sig >> i) & 1)
            coef[i] = blk->level[j++];
}

static void coef_to_block(ez_mb *mb, int cat, int idx, const int32_t *coef, int size)
{
    ez_block *blk = &mb->blk[mb->nblocks];
    memset(blk, 0, sizeof *blk);
    blk->cat = cat;
    blk->idx = idx;
    for (int i = 0; i < size; i++) {
        if (coef[i]) {
            blk->sig |= 1ull << i;
            blk->level[blk->count++] = coef[i];
        }
    }
    if (blk->count)
        mb->nblocks++;
}

static void code_residual(cav *x)
{
    int cats[EZ_MAX_BLOCKS], idxs[EZ_MAX_BLOCKS];
    int n = ez_blocks_expected(x->s, x->mb, cats, idxs);
    int next = 0;
    ez_mb *mb = x->mb;
    ez_nbr *cur = &x->nbr[x->cur];
    ez_mb copy = *mb;

    if (x->decode)
        mb->nblocks = 0;
    for (int i = 0; i < n; i++) {
        int cat = cats[i], idx = idxs[i], size = ez_cat_size(x->s, cat);
        int kind = ez_cat_luma_kind(cat), plane = ez_cat_plane(cat), depth = ez_cat_depth(x->s, cat);
        const ez_block *blk = NULL;
        int32_t coef[64];

        if (!x->decode && next < copy.nblocks && copy.blk[next].cat == cat && copy.blk[next].idx == idx)
            blk = &copy.blk[next++];
        block_to_coef(blk, coef, size);
        x->case_plane = plane;
        x->case_kind = kind == EZ_CAT_LUMA_4X4 ? 0 : kind == EZ_CAT_LUMA_AC ? 1 : kind == EZ_CAT_LUMA_8X8 ? 2 : -1;
        x->case_chroma = !(cat <= EZ_CAT_LUMA_4X4 || cat == EZ_CAT_LUMA_8X8);

        /* an 8x8 block is coded as four interleaved 4x4 blocks */
        if (cat == EZ_CAT_CHROMA_DC) {
            code_block(x, x->s->chroma == 2 ? -2 : -1, size, coef, depth);
        } else if (cat == EZ_CAT_CHROMA_AC) {
            int numc = ez_chroma_ac_blocks(x->s);
            cur->tc_chroma[idx / numc][idx % numc] = (uint8_t)code_block(x, block_nc(x, idx, -1), 15, coef, depth);
        } else if (kind == EZ_CAT_LUMA_8X8) {
            for (int k = 0; k < 4; k++) {
                int32_t sub[16];
                for (int j = 0; j < 16; j++)
                    sub[j] = coef[4 * j + k];
                cur->tc_luma[plane][4 * idx + k] =
                    (uint8_t)code_block(x, block_nc(x, 4 * idx + k, plane), 16, sub, depth);
                for (int j = 0; j < 16; j++)
                    coef[4 * j + k] = sub[j];
            }
        } else if (kind == EZ_CAT_LUMA_DC) {
            x->case_kind = -1;
            code_block(x, block_nc(x, 0, plane), 16, coef, depth);
        } else {
            cur->tc_luma[plane][idx] = (uint8_t)code_block(x, block_nc(x, idx, plane), size, coef, depth);
        }
        if (x->decode)
            coef_to_block(mb, cat, idx, coef, size);
    }
}

/* MACROBLOCK LAYER */

static int next_mvd(cav *x, int comp)
{
    return x->decode ? 0 : x->mb->mvd[x->mvd_next][comp];
}

static void code_part_mvd(cav *x)
{
    int mx = code_se(x, next_mvd(x, 0));
    int my = code_se(x, next_mvd(x, 1));
    if (mx < -32768 || mx > 32767 || my < -32768 || my > 32767)
        fail(x, EZ_ST_DEC_SYNTAX);
    if (x->decode && x->mvd_next < EZ_MAX_MVD_PAIRS) {
        x->mb->mvd[x->mvd_next][0] = (int16_t)mx;
        x->mb->mvd[x->mvd_next][1] = (int16_t)my;
        x->mb->mvd_count = x->mvd_next + 1;
    }
    x->mvd_next++;
}

static int code_ref(cav *x, int list, int v)
{
    int range = ez_ref_range(x->s, x->map.cur_field, list);
    int r = code_te(x, v, range);
    if (r < 0 || r > range)
        fail(x, EZ_ST_DEC_SYNTAX);
    return r;
}

static void code_inter(cav *x)
{
    const ez_slice *s = x->s;
    ez_mb *mb = x->mb;
    ez_mbinfo *info = &x->info;
    int b_slice = s->slice_type == EZ_SLICE_B;

    if (info->p8x8) {
        for (int i = 0; i < 4; i++) {
            mb->sub_type[i] = (int)code_ue(x, (uint32_t)mb->sub_type[i]);
            if (mb->sub_type[i] < 0 || mb->sub_type[i] > (b_slice ? 12 : 3))
                fail(x, EZ_ST_DEC_SYNTAX);
        }
    }
    for (int list = 0; list < 2; list++) {
        int flag = list ? EZ_PRED_L1 : EZ_PRED_L0;
        int parts = info->p8x8 ? 4 : info->nparts;
        for (int p = 0; p < parts; p++) {
            int pred = info->p8x8 ? ez_sub_pred(s->slice_type, mb->sub_type[p]) : info->pred[p];
            int direct = info->p8x8 && b_slice && mb->sub_type[p] == 0;
            if ((pred & flag) && !direct && !info->ref0 && ez_ref_range(s, x->map.cur_field, list) > 0)
                mb->ref[list][p] = code_ref(x, list, mb->ref[list][p]);
            else
                mb->ref[list][p] = 0;
        }
    }
    for (int list = 0; list < 2; list++) {
        int flag = list ? EZ_PRED_L1 : EZ_PRED_L0;
        int parts = info->p8x8 ? 4 : info->nparts;
        for (int p = 0; p < parts; p++) {
            int pred = info->p8x8 ? ez_sub_pred(s->slice_type, mb->sub_type[p]) : info->pred[p];
            int direct = info->p8x8 && b_slice && mb->sub_type[p] == 0;
            if (!(pred & flag) || direct)
                continue;
            for (int sp = 0; sp < (info->p8x8 ? ez_sub_parts(s->slice_type, mb->sub_type[p]) : 1); sp++)
                code_part_mvd(x);
        }
    }
}

/* PCM samples at either end of their component's range */
static void note_pcm(const ez_slice *s, const ez_mb *mb, int samples)
{
    for (int i = 0; i < samples; i++) {
        int chroma = i >= 256;
        uint32_t top = (1u << (8 + (chroma ? s->depth_chroma : s->depth_luma))) - 1;
        if (mb->pcm[i] == 0)
            ez_case_counts[EZ_CASE_PCM][chroma][0][0]++;
        else if (mb->pcm[i] == top)
            ez_case_counts[EZ_CASE_PCM][chroma][1][0]++;
    }
}

static void code_mb(cav *x)
{
    const ez_slice *s = x->s;
    ez_mb *mb = x->mb;
    ez_nbr *cur = &x->nbr[x->cur];
    ez_mbinfo *info = &x->info;

    mb->mb_type = (int)code_ue(x, (uint32_t)mb->mb_type);
    if (mb->mb_type < 0 || mb->mb_type > ez_mb_type_max(s->slice_type))
        fail(x, EZ_ST_DEC_SYNTAX);
    ez_mb_info(s, mb, info);
    cur->intra = (uint8_t)info->intra;
    cur->pcm = (uint8_t)info->pcm;

    /* every sample takes the bit depth of its component */
    if (info->pcm) {
        int samples = ez_pcm_samples(s);
        if (x->decode) {
            int n = (int)((8 - (x->pos & 7)) & 7);
            mb->pcm_align = (int)code_u(x, n, 0) << (7 - n);
            for (int i = 0; i < samples; i++)
                mb->pcm[i] = (uint16_t)code_u(x, i < 256 ? 8 + s->depth_luma : 8 + s->depth_chroma, 0);
            note_pcm(s, mb, samples);
        } else {
            int n = (int)((8 - (x->out->bits & 7)) & 7);
            mb->pcm_align &= (0x7f << (7 - n)) & 0x7f;
            code_u(x, n, (uint32_t)mb->pcm_align >> (7 - n));
            for (int i = 0; i < samples; i++)
                code_u(x, i < 256 ? 8 + s->depth_luma : 8 + s->depth_chroma, mb->pcm[i]);
            note_pcm(s, mb, samples);
        }
        return;
    }

    if (info->intra) {
        if (s->t8x8 && info->i_nxn)
            mb->t8x8 = (int)code_u(x, 1, (uint32_t)mb->t8x8);
        if (info->i_nxn) {
            for (int i = 0; i < (mb->t8x8 ? 4 : 16); i++) {
                mb->prev_flag[i] = (int)code_u(x, 1, (uint32_t)mb->prev_flag[i]);
                mb->rem_mode[i] = mb->prev_flag[i] ? 0 : (int)code_u(x, 3, (uint32_t)mb->rem_mode[i]);
            }
        }
        if (s->chroma == 1 || s->chroma == 2) {
            mb->chroma_pred = (int)code_ue(x, (uint32_t)mb->chroma_pred);
            if (mb->chroma_pred < 0 || mb->chroma_pred > 3)
                fail(x, EZ_ST_DEC_SYNTAX);
        }
    } else if (!info->b_direct16) {
        code_inter(x);
    }

    /* ChromaArrayType 0 and 3 take the 16-entry mapping of Table 9-4 */
    if (!info->i16) {
        int has_chroma = s->chroma == 1 || s->chroma == 2;
        const uint8_t *map = has_chroma ? (info->intra ? ez_cbp_intra : ez_cbp_inter)
                                        : (info->intra ? ez_cbp_intra_mono : ez_cbp_inter_mono);
        int entries = has_chroma ? 48 : 16, code = 0;
        if (!x->decode)
            while (code < entries && map[code] != (mb->cbp & (has_chroma ? 63 : 15)))
                code++;
        code = (int)code_ue(x, (uint32_t)code);
        if (code < 0 || code >= entries)
            fail(x, EZ_ST_DEC_SYNTAX);
        mb->cbp = map[code];
        ez_mb_info(s, mb, info);
        if (!info->i_nxn && ez_t8x8_allowed(s, mb, info))
            mb->t8x8 = (int)code_u(x, 1, (uint32_t)mb->t8x8);
        else if (!info->i_nxn)
            mb->t8x8 = 0;
    }

    if (info->cbp_luma || info->cbp_chroma || info->i16) {
        mb->qp_delta = code_se(x, mb->qp_delta);
        if (mb->qp_delta < -ez_qp_delta_max(s) - 1 || mb->qp_delta > ez_qp_delta_max(s))
            fail(x, EZ_ST_DEC_SYNTAX);
        if (mb->qp_delta == -ez_qp_delta_max(s) - 1)
            ez_case_counts[EZ_CASE_QP_DELTA][0][0][0]++;
        if (mb->qp_delta == ez_qp_delta_max(s))
            ez_case_counts[EZ_CASE_QP_DELTA][1][0][0]++;
        code_residual(x);
    } else {
        mb->qp_delta = 0;
    }
}

/* SLICE DATA */

/* MBAFF pair state. A skipped top MB's record is held by the decoder until the pair is decoded. */
typedef struct {
    int inferred;
    int flag;
    int known;
    int top_skipped;
    int held;
    ez_mb held_mb;
} pair_state;

static void start_mb(cav *x, pair_state *ps, int addr)
{
    x->cur = addr;
    x->map.cur = addr;
    memset(&x->nbr[addr], 0, sizeof x->nbr[addr]);
    x->nbr[addr].avail = 1;
    x->mvd_next = 0;
    if (x->s->mbaff) {
        if (!(addr & 1)) {
            ps->inferred = ez_nbr_inferred_field(&x->map);
            ps->known = 0;
            ps->top_skipped = 0;
        }
        x->map.cur_field = ps->known ? ps->flag : ps->inferred;
    } else {
        x->map.cur_field = x->s->field_pic;
    }
    x->nbr[addr].field = (uint8_t)x->map.cur_field;
}

static void set_pair_flag(cav *x, pair_state *ps, int flag)
{
    ps->flag = flag;
    ps->known = 1;
    x->map.cur_field = flag;
    x->nbr[x->cur].field = (uint8_t)flag;
    if (x->cur & 1)
        x->nbr[x->cur - 1].field = (uint8_t)flag;
}

int ez_cavlc_encode_slice_data(const ez_slice *s, const ez_mb *mbs, int count, int complete, ez_bitw *out,
                               ez_slice_result *res, ez_mb_hook hook, void *user)
{
    cav *x = (cav *)calloc(1, sizeof *x);
    ez_mb *mb = (ez_mb *)malloc(sizeof *mb);
    pair_state *ps = (pair_state *)calloc(1, sizeof *ps);
    int run = 0, first = ez_first_addr(s);
    size_t start = out->bits;

    memset(ez_cavlc_counts, 0, sizeof ez_cavlc_counts);
    memset(ez_case_counts, 0, sizeof ez_case_counts);
    x->s = s;
    x->out = out;
    x->nbr = (ez_nbr *)calloc((size_t)s->pic_size + 1, sizeof *x->nbr);
    x->map.s = s;
    x->map.nbr = x->nbr;
    memset(res, 0, sizeof *res);
    if (hook)
        hook(user, -1, NULL, NULL);
    for (int k = 0; k < count; k++) {
        int bottom = s->mbaff && ((first + k) & 1);
        *mb = mbs[k];
        start_mb(x, ps, first + k);
        x->mb = mb;
        if (s->mbaff) {
            set_pair_flag(x, ps, mb->field);
            if (!bottom)
                ps->top_skipped = mb->skip && s->slice_type != EZ_SLICE_I;
        }
        if (mb->skip && s->slice_type != EZ_SLICE_I) {
            x->nbr[x->cur].skip = 1;
            run++;
        } else {
            if (s->slice_type != EZ_SLICE_I)
                code_ue(x, (uint32_t)run);
            run = 0;
            if (s->mbaff && (!bottom || ps->top_skipped))
                code_u(x, 1, (uint32_t)mb->field);
            code_mb(x);
        }
        res->mb_count = k + 1;
        if (hook)
            hook(user, k, NULL, mb);
    }
    if (complete) {
        if (run > 0)
            code_ue(x, (uint32_t)run);
        res->data_bits = out->bits - start + 1;
        ez_bw_trailing(out);
    } else {
        res->data_bits = out->bits - start;
    }
    res->est = 256 * (uint64_t)res->data_bits;
    free(x->nbr);
    free(mb);
    free(ps);
    free(x);
    return EZ_ST_OK;
}

/* Hand a record to the hook, the held top MB of the pair first. Returns the hook's status, and a
   failing bottom MB leaves k and err_mb at the held top MB. */
static int emit(cav *x, pair_state *ps, ez_mb *mb, ez_mb_hook hook, void *user, volatile int *k, int *err_mb)
{
    int st, released = ps->held;

    if (ps->held) {
        ps->held = 0;
        ps->held_mb.field = mb->field;
        if (hook && (st = hook(user, *k, NULL, &ps->held_mb)) != 0) {
            *err_mb = ps->held_mb.addr;
            return st;
        }
        (*k)++;
    }
    if (x->s->mbaff && !(mb->addr & 1) && mb->skip) {
        ps->held = 1;
        ps->held_mb = *mb;
        return 0;
    }
    if (hook && (st = hook(user, *k, NULL, mb)) != 0) {
        /* a bottom MB that fails takes the released top MB with it */
        *k -= released;
        *err_mb = mb->addr - released;
        return st;
    }
    (*k)++;
    return 0;
}

int ez_cavlc_decode_slice_data(const ez_slice *s, const uint8_t *rbsp, size_t rbsp_bits, size_t pos,
                               ez_slice_result *res, ez_mb_hook hook, void *user)
{
    cav *x = (cav *)calloc(1, sizeof *x);
    ez_mb *mb = (ez_mb *)malloc(sizeof *mb);
    pair_state *ps = (pair_state *)calloc(1, sizeof *ps);
    volatile int addr = ez_first_addr(s);
    volatile int k = 0;
    size_t stop = rbsp_bits;
    int err_mb = 0;

    while (stop > 0 && !ez_bit_at(rbsp, stop - 1))
        stop--;
    memset(ez_cavlc_counts, 0, sizeof ez_cavlc_counts);
    memset(ez_case_counts, 0, sizeof ez_case_counts);
    x->s = s;
    x->decode = 1;
    x->rbsp = rbsp;
    x->stop = stop > 0 ? stop - 1 : 0;
    x->pos = pos;
    x->nbr = (ez_nbr *)calloc((size_t)s->pic_size + 1, sizeof *x->nbr);
    x->map.s = s;
    x->map.nbr = x->nbr;
    memset(res, 0, sizeof *res);
    if (hook)
        hook(user, -1, NULL, NULL);

    if (setjmp(x->fail)) {
        res->status = x->fail_status;
        res->err_mb = ez_first_addr(s) + k;
        res->mb_count = k;
    } else {
        for (;;) {
            int bottom;
            if (s->slice_type != EZ_SLICE_I) {
                uint32_t run;
                x->cur = addr;
                run = code_ue(x, 0);
                for (uint32_t i = 0; i < run; i++) {
                    if (addr >= s->pic_size) {
                        res->status = EZ_ST_DEC_OVERRUN;
                        err_mb = addr;
                        break;
                    }
                    start_mb(x, ps, addr);
                    x->nbr[addr].skip = 1;
                    memset(mb, 0, sizeof *mb);
                    mb->addr = addr;
                    mb->skip = 1;
                    if (s->mbaff && (addr & 1)) {
                        if (ps->top_skipped)
                            set_pair_flag(x, ps, ps->inferred);
                        mb->field = ps->flag;
                    } else if (s->mbaff) {
                        ps->top_skipped = 1;
                    }
                    if ((res->status = emit(x, ps, mb, hook, user, &k, &err_mb)) != 0)
                        break;
                    addr++;
                }
                if (res->status)
                    break;
                if (run > 0 && x->pos >= x->stop) {
                    /* the slice cannot end inside a pair */
                    if (ps->held)
                        fail(x, EZ_ST_DEC_SYNTAX);
                    break;
                }
            }
            if (addr >= s->pic_size) {
                res->status = EZ_ST_DEC_OVERRUN;
                err_mb = addr;
                break;
            }
            bottom = s->mbaff && (addr & 1);
            start_mb(x, ps, addr);
            memset(mb, 0, sizeof *mb);
            mb->addr = addr;
            x->mb = mb;
            if (s->mbaff && (!bottom || ps->top_skipped))
                set_pair_flag(x, ps, (int)code_u(x, 1, 0));
            if (s->mbaff && !bottom)
                ps->top_skipped = 0;
            code_mb(x);
            mb->field = s->mbaff ? ps->flag : 0;
            if (bottom)
                x->nbr[addr - 1].field = (uint8_t)ps->flag;
            if ((res->status = emit(x, ps, mb, hook, user, &k, &err_mb)) != 0)
                break;
            addr++;
            if (x->pos >= x->stop) {
                if (s->mbaff && (addr & 1))
                    fail(x, EZ_ST_DEC_SYNTAX);
                break;
            }
        }
        res->err_mb = err_mb;
        res->mb_count = k;
    }
    res->data_bits = x->pos - pos + 1;
    free(x->nbr);
    free(mb);
    free(ps);
    free(x);
    return res->status;
}
