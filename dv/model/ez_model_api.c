#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ez_model_int.h"

/* MODEL STATE */

typedef struct {
    uint8_t *data;
    int len;
    int cap;
} byte_buf;

typedef struct {
    uint8_t *states; /* (count + 1) x 1024, row 0 after initialization */
    int *bins;
    int count;
    int cap;
} snapshots;

static struct {
    int ready;
    ez_slice s;
    ez_gen_knobs k;
    int res[16];
    ez_beats rec;
    ez_beats dec;
    byte_buf hdr;
    byte_buf nal;
    byte_buf ps;
    snapshots snap[2];
} m;

static void ensure_init(void)
{
    if (!m.ready)
        ez_model_init();
}

static void byte_push(byte_buf *b, int value)
{
    if (b->len >= b->cap) {
        b->cap = b->cap ? 2 * b->cap : 1024;
        b->data = (uint8_t*)realloc(b->data, (size_t)b->cap);
    }
    b->data[b->len++] = (uint8_t)value;
}

static void byte_set(byte_buf *b, const uint8_t *data, size_t len)
{
    b->len = 0;
    for (size_t i = 0; i < len; i++)
        byte_push(b, data[i]);
}

static byte_buf *byte_buffer(int buf)
{
    switch (buf) {
    case EZ_BUF_HDR:
        return &m.hdr;
    case EZ_BUF_NAL:
        return &m.nal;
    case EZ_BUF_PS:
        return &m.ps;
    default:
        return NULL;
    }
}

static ez_beats *beat_buffer(int buf)
{
    if (buf == EZ_BUF_REC)
        return &m.rec;
    if (buf == EZ_BUF_DEC)
        return &m.dec;
    return NULL;
}

/* SETUP */

void ez_model_init(void)
{
    ez_beats_free(&m.rec);
    ez_beats_free(&m.dec);
    m.hdr.len = 0;
    m.nal.len = 0;
    m.ps.len = 0;
    memset(&m.s, 0, sizeof m.s);
    memset(&m.k, 0, sizeof m.k);
    memset(m.res, 0, sizeof m.res);
    for (int p = 0; p < 2; p++)
        m.snap[p].count = 0;

    m.s.slice_type = EZ_SLICE_I;
    m.s.slice_qp = 26;
    m.s.chroma = 1;
    m.s.direct8x8 = 1;
    m.s.nal_ref_idc = 3;
    m.s.idr = 1;
    m.s.width = 4;
    m.s.pic_size = 12;
    m.s.out_cap = 0xffffffffu;
    m.s.direct_spatial = 1;
    m.s.deblock_idc = 1;

    m.k.pcm_pct = 5;
    m.k.i16_pct = 30;
    m.k.t8x8_pct = 50;
    m.k.cbp_pct = 60;
    m.k.cbf_pct = 70;
    m.k.density = 30;
    m.k.level_max = 40;
    m.k.level_limit_pct = 2;
    m.k.qpd_pct = 30;
    m.k.skip_pct = 20;
    m.k.intra_pct = 15;
    m.k.mvd_max = 64;
    m.k.mvd_limit_pct = 2;
    m.k.field_pct = 50;
    m.ready = 1;
}

static int *param_slot(int id)
{
    switch (id) {
    case EZ_P_ENTROPY: return &m.s.entropy;
    case EZ_P_SLICE_TYPE: return &m.s.slice_type;
    case EZ_P_INIT_IDC: return &m.s.init_idc;
    case EZ_P_SLICE_QP: return &m.s.slice_qp;
    case EZ_P_CHROMA: return &m.s.chroma;
    case EZ_P_T8X8: return &m.s.t8x8;
    case EZ_P_DIRECT8X8: return &m.s.direct8x8;
    case EZ_P_NREF0: return &m.s.nref[0];
    case EZ_P_NREF1: return &m.s.nref[1];
    case EZ_P_NAL_REF_IDC: return &m.s.nal_ref_idc;
    case EZ_P_IDR: return &m.s.idr;
    case EZ_P_ZERO_BYTE: return &m.s.zero_byte;
    case EZ_P_WIDTH: return &m.s.width;
    case EZ_P_PIC_SIZE: return &m.s.pic_size;
    case EZ_P_FIRST_MB: return &m.s.first_mb;
    case EZ_P_HDR_BITS: return &m.s.hdr_bits;
    case EZ_P_OUT_CAP: return (int *)&m.s.out_cap;
    case EZ_P_STREAM: return &m.s.stream;
    case EZ_P_QUEUE: return &m.s.queue;
    case EZ_P_INDEX: return &m.s.index;
    case EZ_P_FRAME_NUM: return &m.s.frame_num;
    case EZ_P_IDR_PIC_ID: return &m.s.idr_pic_id;
    case EZ_P_POC_LSB: return &m.s.poc_lsb;
    case EZ_P_DIRECT_SPATIAL: return &m.s.direct_spatial;
    case EZ_P_DEBLOCK_IDC: return &m.s.deblock_idc;
    case EZ_P_FIELD_PIC: return &m.s.field_pic;
    case EZ_P_MBAFF: return &m.s.mbaff;
    case EZ_P_BOTTOM_FIELD: return &m.s.bottom_field;
    case EZ_P_DEPTH_LUMA: return &m.s.depth_luma;
    case EZ_P_DEPTH_CHROMA: return &m.s.depth_chroma;
    case EZ_G_MB_COUNT: return &m.k.mb_count;
    case EZ_G_PCM_PCT: return &m.k.pcm_pct;
    case EZ_G_I16_PCT: return &m.k.i16_pct;
    case EZ_G_T8X8_PCT: return &m.k.t8x8_pct;
    case EZ_G_CBP_PCT: return &m.k.cbp_pct;
    case EZ_G_CBF_PCT: return &m.k.cbf_pct;
    case EZ_G_DENSITY: return &m.k.density;
    case EZ_G_LEVEL_MAX: return &m.k.level_max;
    case EZ_G_LEVEL_LIMIT_PCT: return &m.k.level_limit_pct;
    case EZ_G_QPD_PCT: return &m.k.qpd_pct;
    case EZ_G_SKIP_PCT: return &m.k.skip_pct;
    case EZ_G_INTRA_PCT: return &m.k.intra_pct;
    case EZ_G_MVD_MAX: return &m.k.mvd_max;
    case EZ_G_MVD_LIMIT_PCT: return &m.k.mvd_limit_pct;
    case EZ_G_ANY_MODES: return &m.k.any_modes;
    case EZ_G_PCM_ALIGN_RANDOM: return &m.k.pcm_align_random;
    case EZ_G_HEAVY: return &m.k.heavy;
    case EZ_G_PCM_EP_PCT: return &m.k.pcm_ep_pct;
    case EZ_G_STEER: return &m.k.steer;
    case EZ_G_FIELD_PCT: return &m.k.field_pct;
    case EZ_G_PAIR_ALT: return &m.k.pair_alt;
    case EZ_G_SWEEP: return &m.k.sweep;
    case EZ_G_SWEEP_START: return &m.k.sweep_start;
    default:
        if (id >= EZ_RES_STATUS && id <= EZ_RES_EST_BITS_HI)
            return &m.res[id - EZ_RES_STATUS];
        return NULL;
    }
}

int ez_model_set(int id, int value)
{
    int *slot;
    ensure_init();
    slot = param_slot(id);
    if (!slot || id >= EZ_RES_STATUS)
        return -1;
    *slot = value;
    return 0;
}

int ez_model_get(int id)
{
    int *slot;
    ensure_init();
    slot = param_slot(id);
    return slot ? *slot : 0;
}

/* DESCRIPTOR */

static uint32_t desc_field(const uint32_t *d, int lo, int width)
{
    uint64_t v = 0;
    for (int i = 0; i < width; i++)
        v |= (uint64_t)((d[(lo + i) >> 5] >> ((lo + i) & 31)) & 1) << i;
    return (uint32_t)v;
}

static void desc_put(uint32_t *d, int lo, int width, uint32_t value)
{
    for (int i = 0; i < width; i++)
        if ((value >> i) & 1)
            d[(lo + i) >> 5] |= 1u << ((lo + i) & 31);
}

int ez_model_set_desc(const uint32_t *desc)
{
    ensure_init();
    m.s.entropy = (int)desc_field(desc, 0, 1);
    m.s.slice_type = (int)desc_field(desc, 2, 2);
    m.s.init_idc = (int)desc_field(desc, 4, 2);
    m.s.slice_qp = (int)(desc_field(desc, 6, 6) | desc_field(desc, 48, 1) << 6);
    if (m.s.slice_qp >= 64)
        m.s.slice_qp -= 128;
    m.s.chroma = (int)desc_field(desc, 12, 2);
    m.s.t8x8 = (int)desc_field(desc, 14, 1);
    m.s.direct8x8 = (int)desc_field(desc, 15, 1);
    m.s.nref[0] = (int)desc_field(desc, 16, 5);
    m.s.nref[1] = (int)desc_field(desc, 21, 5);
    m.s.nal_ref_idc = (int)desc_field(desc, 26, 2);
    m.s.idr = (int)desc_field(desc, 28, 1);
    m.s.zero_byte = (int)desc_field(desc, 29, 1);
    m.s.field_pic = (int)desc_field(desc, 30, 1);
    m.s.mbaff = (int)desc_field(desc, 31, 1);
    m.s.width = (int)desc_field(desc, 32, 10);
    m.s.depth_luma = (int)desc_field(desc, 42, 3);
    m.s.depth_chroma = (int)desc_field(desc, 45, 3);
    m.s.pic_size = (int)desc_field(desc, 64, 18);
    m.s.first_mb = (int)desc_field(desc, 96, 18);
    m.s.hdr_bits = (int)desc_field(desc, 128, 13);
    m.s.out_cap = desc_field(desc, 384, 32);
    return ez_model_desc_check(1, 1, 0);
}

void ez_model_get_desc(uint32_t *desc)
{
    ensure_init();
    memset(desc, 0, EZ_MODEL_DESC_WORDS * sizeof *desc);
    desc_put(desc, 0, 1, (uint32_t)m.s.entropy);
    desc_put(desc, 2, 2, (uint32_t)m.s.slice_type);
    desc_put(desc, 4, 2, (uint32_t)m.s.init_idc);
    desc_put(desc, 6, 6, (uint32_t)m.s.slice_qp & 63);
    desc_put(desc, 48, 1, ((uint32_t)m.s.slice_qp >> 6) & 1);
    desc_put(desc, 12, 2, (uint32_t)m.s.chroma);
    desc_put(desc, 14, 1, (uint32_t)m.s.t8x8);
    desc_put(desc, 15, 1, (uint32_t)m.s.direct8x8);
    desc_put(desc, 16, 5, (uint32_t)m.s.nref[0]);
    desc_put(desc, 21, 5, (uint32_t)m.s.nref[1]);
    desc_put(desc, 26, 2, (uint32_t)m.s.nal_ref_idc);
    desc_put(desc, 28, 1, (uint32_t)m.s.idr);
    desc_put(desc, 29, 1, (uint32_t)m.s.zero_byte);
    desc_put(desc, 30, 1, (uint32_t)m.s.field_pic);
    desc_put(desc, 31, 1, (uint32_t)m.s.mbaff);
    desc_put(desc, 32, 10, (uint32_t)m.s.width);
    desc_put(desc, 42, 3, (uint32_t)m.s.depth_luma);
    desc_put(desc, 45, 3, (uint32_t)m.s.depth_chroma);
    desc_put(desc, 64, 18, (uint32_t)m.s.pic_size);
    desc_put(desc, 96, 18, (uint32_t)m.s.first_mb);
    desc_put(desc, 128, 13, (uint32_t)m.s.hdr_bits);
    desc_put(desc, 384, 32, m.s.out_cap);
}

int ez_model_desc_check(int decode, int in_len, int stream)
{
    const ez_slice *s = &m.s;
    ensure_init();
    if (s->slice_type > 2 || s->chroma < 0 || s->chroma > 3 || s->width == 0 || s->width > 512 ||
        ez_first_addr(s) >= s->pic_size)
        return EZ_ST_DESC_ERR;

    /* cabac_init_idc counts only in CABAC P and B slices */
    if (!s->entropy && s->slice_type != EZ_SLICE_I && (s->init_idc < 0 || s->init_idc > 2))
        return EZ_ST_DESC_ERR;

    /* depths and SliceQPY */
    if (s->depth_luma < 0 || s->depth_luma > 6 || s->depth_chroma < 0 || s->depth_chroma > 6)
        return EZ_ST_DESC_ERR;
    if (s->slice_qp < -ez_qp_bd_offset(s) || s->slice_qp > 51)
        return EZ_ST_DESC_ERR;

    if ((s->field_pic && s->mbaff) || (s->mbaff && s->pic_size % (2 * s->width)) ||
        (!s->direct8x8 && (s->field_pic || s->mbaff)))
        return EZ_ST_DESC_ERR;
    if (!s->field_pic && (s->nref[0] > 15 || s->nref[1] > 15))
        return EZ_ST_DESC_ERR;
    if (!decode && s->hdr_bits == 0)
        return EZ_ST_DESC_ERR;
    if (in_len == 0 && (decode || !stream))
        return EZ_ST_DESC_ERR;
    return EZ_ST_OK;
}

/* PARAMETER FILES */

static const struct {
    const char *name;
    int id;
} names[] = {
    {"entropy", EZ_P_ENTROPY},
    {"slice_type", EZ_P_SLICE_TYPE},
    {"cabac_init_idc", EZ_P_INIT_IDC},
    {"slice_qp", EZ_P_SLICE_QP},
    {"chroma_format_idc", EZ_P_CHROMA},
    {"transform_8x8_mode_flag", EZ_P_T8X8},
    {"direct_8x8_inference_flag", EZ_P_DIRECT8X8},
    {"num_ref_idx_l0_active_minus1", EZ_P_NREF0},
    {"num_ref_idx_l1_active_minus1", EZ_P_NREF1},
    {"nal_ref_idc", EZ_P_NAL_REF_IDC},
    {"idr", EZ_P_IDR},
    {"zero_byte", EZ_P_ZERO_BYTE},
    {"pic_width_in_mbs", EZ_P_WIDTH},
    {"pic_size_in_mbs", EZ_P_PIC_SIZE},
    {"first_mb_in_slice", EZ_P_FIRST_MB},
    {"header_bits", EZ_P_HDR_BITS},
    {"out_cap", EZ_P_OUT_CAP},
    {"stream", EZ_P_STREAM},
    {"queue", EZ_P_QUEUE},
    {"index", EZ_P_INDEX},
    {"frame_num", EZ_P_FRAME_NUM},
    {"idr_pic_id", EZ_P_IDR_PIC_ID},
    {"pic_order_cnt_lsb", EZ_P_POC_LSB},
    {"direct_spatial_mv_pred_flag", EZ_P_DIRECT_SPATIAL},
    {"disable_deblocking_filter_idc", EZ_P_DEBLOCK_IDC},
    {"field_pic_flag", EZ_P_FIELD_PIC},
    {"mbaff_frame_flag", EZ_P_MBAFF},
    {"bottom_field_flag", EZ_P_BOTTOM_FIELD},
    {"bit_depth_luma_minus8", EZ_P_DEPTH_LUMA},
    {"bit_depth_chroma_minus8", EZ_P_DEPTH_CHROMA},
    {"gen_mb_count", EZ_G_MB_COUNT},
    {"gen_pcm_pct", EZ_G_PCM_PCT},
    {"gen_i16_pct", EZ_G_I16_PCT},
    {"gen_t8x8_pct", EZ_G_T8X8_PCT},
    {"gen_cbp_pct", EZ_G_CBP_PCT},
    {"gen_cbf_pct", EZ_G_CBF_PCT},
    {"gen_density", EZ_G_DENSITY},
    {"gen_level_max", EZ_G_LEVEL_MAX},
    {"gen_level_limit_pct", EZ_G_LEVEL_LIMIT_PCT},
    {"gen_qpd_pct", EZ_G_QPD_PCT},
    {"gen_skip_pct", EZ_G_SKIP_PCT},
    {"gen_intra_pct", EZ_G_INTRA_PCT},
    {"gen_mvd_max", EZ_G_MVD_MAX},
    {"gen_mvd_limit_pct", EZ_G_MVD_LIMIT_PCT},
    {"gen_any_modes", EZ_G_ANY_MODES},
    {"gen_pcm_align_random", EZ_G_PCM_ALIGN_RANDOM},
    {"gen_heavy", EZ_G_HEAVY},
    {"gen_pcm_ep_pct", EZ_G_PCM_EP_PCT},
    {"gen_steer", EZ_G_STEER},
    {"gen_field_pct", EZ_G_FIELD_PCT},
    {"gen_pair_alt", EZ_G_PAIR_ALT},
    {"gen_sweep", EZ_G_SWEEP},
    {"gen_sweep_start", EZ_G_SWEEP_START},
};

int ez_model_param_id(const char *name)
{
    for (size_t i = 0; i < sizeof names / sizeof names[0]; i++)
        if (!strcmp(names[i].name, name))
            return names[i].id;
    return -1;
}

int ez_model_save_params(const char *path)
{
    FILE *f = fopen(path, "w");
    if (!f)
        return -1;
    for (size_t i = 0; i < sizeof names / sizeof names[0]; i++) {
        if (names[i].id == EZ_P_OUT_CAP)
            fprintf(f, "%s %u\n", names[i].name, (unsigned)ez_model_get(names[i].id));
        else
            fprintf(f, "%s %d\n", names[i].name, ez_model_get(names[i].id));
    }
    fclose(f);
    return 0;
}

int ez_model_load_params(const char *path)
{
    char name[64];
    long long value;
    FILE *f = fopen(path, "r");
    if (!f)
        return -1;
    ensure_init();
    while (fscanf(f, "%63s %lld", name, &value) == 2) {
        int id = ez_model_param_id(name);
        if (id < 0) {
            fclose(f);
            return -1;
        }
        ez_model_set(id, (int)(uint32_t)value);
    }
    fclose(f);
    return 0;
}

/* BUFFERS */

int ez_model_buf_len(int buf)
{
    byte_buf *b = byte_buffer(buf);
    ez_beats *r = beat_buffer(buf);
    ensure_init();
    return b ? b->len : r ? r->count : 0;
}

void ez_model_buf_beat(int buf, int i, uint32_t *beat)
{
    byte_buf *b = byte_buffer(buf);
    ez_beats *r = beat_buffer(buf);
    ensure_init();
    memset(beat, 0, 16);
    if (r && i >= 0 && i < r->count) {
        memcpy(beat, r->beat[i], 16);
    } else if (b) {
        for (int j = 0; j < 16; j++)
            if (16 * i + j < b->len)
                beat[j / 4] |= (uint32_t)b->data[16 * i + j] << (8 * (j % 4));
    }
}

int ez_model_buf_byte(int buf, int i)
{
    byte_buf *b = byte_buffer(buf);
    ensure_init();
    if (b)
        return i >= 0 && i < b->len ? b->data[i] : 0;
    {
        uint32_t beat[4];
        ez_model_buf_beat(buf, i / 16, beat);
        return (beat[(i % 16) / 4] >> (8 * (i % 4))) & 255;
    }
}

void ez_model_buf_clear(int buf)
{
    byte_buf *b = byte_buffer(buf);
    ez_beats *r = beat_buffer(buf);
    ensure_init();
    if (b)
        b->len = 0;
    if (r)
        r->count = 0;
}

void ez_model_buf_push_beat(int buf, const uint32_t *beat)
{
    byte_buf *b = byte_buffer(buf);
    ez_beats *r = beat_buffer(buf);
    ensure_init();
    if (r)
        ez_beats_push(r, beat);
    else if (b)
        for (int j = 0; j < 16; j++)
            byte_push(b, (beat[j / 4] >> (8 * (j % 4))) & 255);
}

void ez_model_buf_push_byte(int buf, int value)
{
    byte_buf *b = byte_buffer(buf);
    ensure_init();
    if (b)
        byte_push(b, value);
}

void ez_model_buf_set_beat(int buf, int i, const uint32_t *beat)
{
    ez_beats *r = beat_buffer(buf);
    ensure_init();
    if (r && i >= 0 && i < r->count)
        memcpy(r->beat[i], beat, 16);
}

void ez_model_buf_set_byte(int buf, int i, int value)
{
    byte_buf *b = byte_buffer(buf);
    ensure_init();
    if (b && i >= 0 && i < b->len)
        b->data[i] = (uint8_t)value;
}

void ez_model_buf_truncate(int buf, int n)
{
    byte_buf *b = byte_buffer(buf);
    ez_beats *r = beat_buffer(buf);
    ensure_init();
    if (b && n >= 0 && n < b->len)
        b->len = n;
    if (r && n >= 0 && n < r->count)
        r->count = n;
}

int ez_model_rec_start(int buf, int k)
{
    ez_beats *r = beat_buffer(buf);
    ez_mb *mbs;
    int count, err_mb, status, start = -1;
    int *starts;

    ensure_init();
    if (!r || k < 0)
        return -1;
    starts = (int *)calloc((size_t)r->count + 1, sizeof *starts);
    status = ez_rec_parse(&m.s, r, &mbs, &count, &err_mb, starts);

    /* a failing record still starts where the parse reached it */
    if (k < count || (k == count && status != EZ_ST_OK && r->count > 0))
        start = starts[k];
    free(starts);
    free(mbs);
    return start;
}

int ez_model_rec_coeffs(int buf)
{
    ez_beats *r = beat_buffer(buf);
    ez_mb *mbs;
    int count, err_mb, coeffs = 0;

    ensure_init();
    if (!r)
        return -1;
    ez_rec_parse(&m.s, r, &mbs, &count, &err_mb, NULL);
    for (int k = 0; k < count; k++)
        for (int b = 0; b < mbs[k].nblocks; b++)
            coeffs += mbs[k].blk[b].count;
    free(mbs);
    return coeffs;
}

static int syntax_counts[EZ_SYN_COUNT];

int ez_model_syntax_scan(void)
{
    ez_mb *mbs;
    int count, err_mb;

    ensure_init();
    memset(syntax_counts, 0, sizeof syntax_counts);
    ez_rec_parse(&m.s, &m.rec, &mbs, &count, &err_mb, NULL);
    for (int k = 0; k < count; k++) {
        const ez_mb *mb = &mbs[k];
        int p = m.s.slice_type == EZ_SLICE_P, b = m.s.slice_type == EZ_SLICE_B;
        int inter = !mb->skip && ((p && mb->mb_type <= 4) || (b && mb->mb_type <= 22));
        int p8x8 = (p && mb->mb_type >= 3) || (b && mb->mb_type == 22);

        if (!inter)
            continue;
        syntax_counts[(p ? EZ_SYN_P_TYPE : EZ_SYN_B_TYPE) + mb->mb_type]++;
        for (int i = 0; i < 4 && p8x8; i++)
            syntax_counts[(p ? EZ_SYN_P_SUB : EZ_SYN_B_SUB) + (mb->sub_type[i] & 15)]++;
        for (int list = 0; list < 1 + b; list++) {
            int refs = m.s.nref[list] + 1;
            if (refs == 1 && list == 0 && (p || mb->mb_type != 0))
                syntax_counts[EZ_SYN_REF_ONE]++;
            for (int i = 0; i < 4; i++) {
                int ref = mb->ref[list][i];
                syntax_counts[EZ_SYN_REF_TWO] += refs == 2 && ref == 1;
                syntax_counts[EZ_SYN_REF_SIXTEEN] += refs == 16 && ref > 0;
                syntax_counts[EZ_SYN_REF_FIFTEEN] += refs == 16 && ref == 15;
            }
        }
        for (int i = 0; i < mb->mvd_count; i++)
            for (int c = 0; c < 2; c++)
                syntax_counts[EZ_SYN_MVD_LONG] += abs(mb->mvd[i][c]) >= 1033;
    }
    free(mbs);
    return count;
}

int ez_model_syntax_count(int id)
{
    if (id < 0 || id >= EZ_SYN_COUNT)
        return -1;
    if (id < EZ_SYN_CAVLC_COUNT)
        return ez_cavlc_counts[id];
    return syntax_counts[id];
}

int ez_model_case_count(int kind, int a, int b, int c)
{
    if (kind < 0 || kind >= 5 || a < 0 || a >= 16 || b < 0 || b >= 16 || c < 0 || c >= 32)
        return -1;
    return ez_case_counts[kind][a][b][c];
}

int ez_model_level_prefix_max(int bit_depth, int suffix_length)
{
    if (bit_depth < 8 || bit_depth > 14 || suffix_length < 0 || suffix_length > 6)
        return -1;
    /* the largest levelCode is that of -2^(7+BitDepth) */
    return ez_cavlc_level_prefix((1 << (8 + bit_depth)) - 1, suffix_length);
}

int ez_model_buf_save(int buf, const char *path)
{
    FILE *f = fopen(path, "wb");
    int n = ez_model_buf_len(buf);
    byte_buf *b = byte_buffer(buf);
    if (!f)
        return -1;
    if (b) {
        fwrite(b->data, 1, (size_t)b->len, f);
    } else {
        for (int i = 0; i < n; i++) {
            uint32_t beat[4];
            uint8_t bytes[16];
            ez_model_buf_beat(buf, i, beat);
            for (int j = 0; j < 16; j++)
                bytes[j] = (uint8_t)(beat[j / 4] >> (8 * (j % 4)));
            fwrite(bytes, 1, 16, f);
        }
    }
    fclose(f);
    return n;
}

int ez_model_buf_load(int buf, const char *path)
{
    FILE *f = fopen(path, "rb");
    byte_buf *b = byte_buffer(buf);
    ez_beats *r = beat_buffer(buf);
    uint8_t bytes[16];
    int c;
    if (!f)
        return -1;
    ez_model_buf_clear(buf);
    if (b) {
        while ((c = fgetc(f)) != EOF)
            byte_push(b, c);
    } else if (r) {
        while (fread(bytes, 1, 16, f) == 16) {
            uint32_t beat[4] = {0, 0, 0, 0};
            for (int j = 0; j < 16; j++)
                beat[j / 4] |= (uint32_t)bytes[j] << (8 * (j % 4));
            ez_beats_push(r, beat);
        }
    }
    fclose(f);
    return ez_model_buf_len(buf);
}

/* CONTEXT SNAPSHOTS */

typedef struct {
    snapshots *snap;
    ez_beats *out;
    int decode;
    int records;     /* records output */
    int last_start;  /* first beat of the last record */
    uint32_t out_bytes;
    int pcm_count;
    int *pcm_align_bits;
    size_t *mb_end_bits;
    ez_bitw *bits;
} run_ctx;

static int snap_hook(void *user, int k, const ez_cabac *c, const ez_mb *mb)
{
    run_ctx *r = (run_ctx*)user;
    snapshots *sn = r->snap;

    if (k + 2 > sn->cap) {
        sn->cap = sn->cap ? 2 * sn->cap : 256;
        while (sn->cap < k + 2)
            sn->cap *= 2;
        sn->states = (uint8_t*)realloc(sn->states, (size_t)sn->cap * EZ_MODEL_CTX_COUNT);
        sn->bins = (int*)realloc(sn->bins, (size_t)sn->cap * sizeof *sn->bins);
    }
    if (c) {
        memcpy(sn->states + (size_t)(k + 1) * EZ_MODEL_CTX_COUNT, c->state, EZ_MODEL_CTX_COUNT);
        sn->bins[k + 1] = k < 0 ? 0 : (int)c->mb_bins;
        sn->count = k + 1;
    }

    if (k >= 0 && r->bits && r->mb_end_bits)
        r->mb_end_bits[k] = r->bits->bits;
    if (k >= 0 && r->decode) {
        ez_beats tmp = {0, 0, 0};
        uint32_t bytes;
        ez_rec_pack(&m.s, mb, &tmp);
        bytes = (uint32_t)tmp.count * 16;
        if (!m.s.stream && (uint64_t)r->out_bytes + bytes + 16 > m.s.out_cap) {
            ez_beats_free(&tmp);
            return EZ_ST_DEC_OUT_OVERFLOW;
        }
        r->last_start = r->out->count;
        for (int i = 0; i < tmp.count; i++)
            ez_beats_push(r->out, tmp.beat[i]);
        r->records++;
        r->out_bytes += bytes;
        ez_beats_free(&tmp);
    }
    return 0;
}

int ez_model_ctx_snapshots(int path)
{
    ensure_init();
    return path == 0 || path == 1 ? m.snap[path].count : 0;
}

int ez_model_ctx_state(int path, int k, int ctx_idx)
{
    snapshots *sn;
    ensure_init();
    if (path < 0 || path > 1 || ctx_idx < 0 || ctx_idx >= EZ_MODEL_CTX_COUNT)
        return 0;
    sn = &m.snap[path];
    if (k < -1 || k >= sn->count)
        return 0;
    return sn->states[(size_t)(k + 1) * EZ_MODEL_CTX_COUNT + ctx_idx];
}

void ez_model_ctx_bank(int path, int k, uint32_t *bank)
{
    memset(bank, 0, EZ_MODEL_BANK_WORDS * sizeof *bank);
    for (int c = 0; c < EZ_MODEL_CTX_COUNT; c++) {
        int v = ez_model_ctx_state(path, k, c);
        for (int b = 0; b < 7; b++)
            if ((v >> b) & 1)
                bank[(7 * c + b) >> 5] |= 1u << ((7 * c + b) & 31);
    }
}

int ez_model_mb_bins(int path, int k)
{
    ensure_init();
    if (path < 0 || path > 1 || k < 0 || k >= m.snap[path].count)
        return 0;
    return m.snap[path].bins[k + 1];
}

int ez_model_ctx_init_value(int slice_type, int init_idc, int slice_qp, int ctx_idx)
{
    if (ctx_idx < 0 || ctx_idx >= EZ_MODEL_CTX_COUNT || init_idc < 0 || init_idc > 2)
        return 0;
    return ez_cabac_init_value(slice_type, init_idc, slice_qp, ctx_idx);
}

int ez_model_rate_cost(int state, int bin)
{
    return ez_rate_cost_of(state & 127, bin & 1);
}

int ez_model_rate_query(int path, int k, int ctx_idx, int bin)
{
    /* end_of_slice_flag lanes cost nothing */
    if (ctx_idx < 0 || ctx_idx >= EZ_MODEL_CTX_COUNT || ctx_idx == EZ_CTX_TERMINATE)
        return 0;
    return ez_rate_cost_of(ez_model_ctx_state(path, k, ctx_idx), bin & 1);
}

/* RESULTS */

static void set_results(int status, int mb_count, int err_mb, int out_bytes, const ez_slice_result *r)
{
    memset(m.res, 0, sizeof m.res);
    m.res[EZ_RES_STATUS - EZ_RES_STATUS] = status;
    m.res[EZ_RES_MB_COUNT - EZ_RES_STATUS] = mb_count;
    m.res[EZ_RES_ERR_MB - EZ_RES_STATUS] = status == EZ_ST_OK ? 0 : err_mb;
    m.res[EZ_RES_OUT_BYTES - EZ_RES_STATUS] = out_bytes;
    if (r) {
        uint64_t est = r->est;
        m.res[EZ_RES_BINS - EZ_RES_STATUS] = (int)(r->reg_bins + r->byp_bins + r->term_bins);
        m.res[EZ_RES_REG_BINS - EZ_RES_STATUS] = (int)r->reg_bins;
        m.res[EZ_RES_BYP_BINS - EZ_RES_STATUS] = (int)r->byp_bins;
        m.res[EZ_RES_TERM_BINS - EZ_RES_STATUS] = (int)r->term_bins;
        m.res[EZ_RES_EST_BITS - EZ_RES_STATUS] = (int)(uint32_t)est;
        m.res[EZ_RES_EST_BITS_HI - EZ_RES_STATUS] = (int)(uint32_t)(est >> 32);
        m.res[EZ_RES_DATA_BITS - EZ_RES_STATUS] = (int)r->data_bits;
        m.res[EZ_RES_MAX_OUTSTANDING - EZ_RES_STATUS] = (int)r->max_outstanding;
    }
}

/* GENERATION */

static int steer_hook(void *user, int k, const ez_cabac *c, const ez_mb *mb)
{
    ez_mb *mbs = (ez_mb *)user;
    (void)c;
    if (k >= 0)
        mbs[k] = *mb;
    return 0;
}

static int align_hook(void *user, int k, const ez_cabac *c, const ez_mb *mb)
{
    ez_mb *mbs = (ez_mb*)user;
    (void)c;
    if (k >= 0)
        mbs[k].pcm_align = mb->pcm_align;
    return 0;
}

int ez_model_gen_slice(int seed)
{
    ez_mb *mbs;
    int count;

    ensure_init();
    count = ez_gen_slice_mbs(&m.s, &m.k, (uint32_t)seed, &mbs);

    /* Steered levels come back from the encoder, with the pcm alignment bits it writes. */
    if (m.k.steer && !m.s.entropy && count > 0) {
        ez_bitw w;
        ez_slice_result res;
        ez_bw_init(&w);
        ez_encode_slice_steered(&m.s, mbs, count, &w, &res, steer_hook, mbs);
        ez_bw_free(&w);
    }

    /* Only the pcm alignment bits that the encoder writes may be set, so code the slice once to find them. */
    if (m.k.pcm_align_random && count > 0) {
        ez_bitw w;
        ez_slice_result res;
        ez_bw_init(&w);

        /* CAVLC slice data is not aligned, so the count depends on the length of the model's own header */
        ez_write_slice_header(&m.s, &w);
        if (m.s.entropy)
            ez_cavlc_encode_slice_data(&m.s, mbs, count, 1, &w, &res, align_hook, mbs);
        else
            ez_encode_slice_data(&m.s, mbs, count, 1, &w, &res, align_hook, mbs);
        ez_bw_free(&w);
    }

    m.rec.count = 0;
    for (int i = 0; i < count; i++)
        ez_rec_pack(&m.s, &mbs[i], &m.rec);
    free(mbs);
    set_results(EZ_ST_OK, count, 0, 0, NULL);
    return count;
}

int ez_model_write_header(void)
{
    ez_bitw w;
    ensure_init();
    ez_bw_init(&w);
    ez_write_slice_header(&m.s, &w);
    m.s.hdr_bits = (int)w.bits;
    byte_set(&m.hdr, w.data, (w.bits + 7) / 8);
    ez_bw_free(&w);
    return m.s.hdr_bits;
}

int ez_model_write_ps(void)
{
    ez_bitw w;
    uint8_t *nal;
    size_t n;

    ensure_init();
    m.ps.len = 0;
    ez_bw_init(&w);
    ez_write_sps(&m.s, &w);
    n = ez_nal_wrap(3, 7, 1, w.data, w.bits / 8, &nal);
    for (size_t i = 0; i < n; i++)
        byte_push(&m.ps, nal[i]);
    free(nal);
    ez_bw_free(&w);
    ez_bw_init(&w);
    ez_write_pps(&m.s, &w);
    n = ez_nal_wrap(3, 8, 1, w.data, w.bits / 8, &nal);
    for (size_t i = 0; i < n; i++)
        byte_push(&m.ps, nal[i]);
    free(nal);
    ez_bw_free(&w);
    return m.ps.len;
}

/* ENCODE */

int ez_model_check_records(void)
{
    ez_mb *mbs;
    int count, err_mb, status;

    ensure_init();
    status = ez_rec_parse(&m.s, &m.rec, &mbs, &count, &err_mb, NULL);
    free(mbs);
    set_results(status, count, err_mb, 0, NULL);
    return status;
}

int ez_model_encode(void)
{
    ez_mb *mbs;
    int count, err_mb, status;
    ez_bitw w;
    ez_slice_result res;
    run_ctx r;
    uint8_t *nal;
    size_t n, *ends;

    ensure_init();
    m.snap[EZ_PATH_ENC].count = 0;
    status = ez_model_desc_check(0, 1, 1);
    if (status) {
        set_results(status, 0, 0, 0, NULL);
        m.nal.len = 0;
        return status;
    }
    status = ez_rec_parse(&m.s, &m.rec, &mbs, &count, &err_mb, NULL);

    ez_bw_init(&w);
    for (int i = 0; i < m.s.hdr_bits; i++)
        ez_bw_put(&w, i / 8 < m.hdr.len ? (m.hdr.data[i / 8] >> (7 - i % 8)) & 1 : 0, 1);
    ends = (size_t*)calloc((size_t)count + 1, sizeof *ends);
    memset(&r, 0, sizeof r);
    r.snap = &m.snap[EZ_PATH_ENC];
    r.mb_end_bits = ends;
    r.bits = &w;
    if (m.s.entropy)
        ez_cavlc_encode_slice_data(&m.s, mbs, count, status == EZ_ST_OK, &w, &res, snap_hook, &r);
    else
        ez_encode_slice_data(&m.s, mbs, count, status == EZ_ST_OK, &w, &res, snap_hook, &r);

    n = ez_nal_wrap(m.s.nal_ref_idc, m.s.idr ? 5 : 1, m.s.zero_byte, w.data, w.bits / 8, &nal);
    byte_set(&m.nal, nal, n);
    free(nal);

    if (status == EZ_ST_OK && n > m.s.out_cap) {
        /* the whole slice is coded and the bytes past out_cap are dropped */
        status = EZ_ST_ENC_OVERFLOW;
        err_mb = ez_first_addr(&m.s) + (count > 0 ? count - 1 : 0);
    }
    set_results(status, count, err_mb, (int)n, &res);
    m.res[EZ_RES_EP_BYTES - EZ_RES_STATUS] = (int)(n - (m.s.zero_byte ? 5 : 4) - w.bits / 8);
    free(ends);
    free(mbs);
    ez_bw_free(&w);
    return status;
}

/* DECODE */

static int decode_front(const uint8_t *in, int len, uint8_t **rbsp, size_t *rbsp_len)
{
    int i = 0, zeros = 0;

    while (i < len && in[i] == 0) {
        zeros++;
        i++;
    }
    if (i >= len || in[i] != 1 || zeros < 2)
        return EZ_ST_DEC_START_CODE;
    i++;
    if (i >= len)
        return EZ_ST_DEC_TRUNC;
    if ((in[i] & 0x80) || ((in[i] & 31) != 1 && (in[i] & 31) != 5))
        return EZ_ST_DEC_NAL_HDR;
    i++;
    *rbsp = (uint8_t*)malloc((size_t)(len - i) + 1);
    *rbsp_len = ez_nal_unescape(in + i, (size_t)(len - i), *rbsp);
    return EZ_ST_OK;
}

int ez_model_decode(void)
{
    uint8_t *rbsp = NULL;
    size_t rbsp_len = 0, pos;
    int status;
    ez_slice_result res;
    run_ctx r;
    uint32_t trailer[4] = {0, 0, 0, 0};
    int mb_count = 0, err_mb = 0;

    ensure_init();
    m.dec.count = 0;
    m.snap[EZ_PATH_DEC].count = 0;
    memset(&res, 0, sizeof res);
    memset(&r, 0, sizeof r);
    status = ez_model_desc_check(1, m.nal.len, 0);
    if (status == EZ_ST_OK) {
        err_mb = ez_first_addr(&m.s);
        status = decode_front(m.nal.data, m.nal.len, &rbsp, &rbsp_len);
    }
    if (status == EZ_ST_OK) {
        pos = (size_t)m.s.hdr_bits;
        if (pos > rbsp_len * 8) {
            status = EZ_ST_DEC_TRUNC;
        } else if (!m.s.entropy) {
            while (pos & 7) {
                if (!ez_bit_at(rbsp, pos))
                    status = EZ_ST_DEC_SYNTAX;
                pos++;
            }
        }
        if (status == EZ_ST_OK) {
            r.snap = &m.snap[EZ_PATH_DEC];
            r.out = &m.dec;
            r.decode = 1;
            if (m.s.entropy)
                status = ez_cavlc_decode_slice_data(&m.s, rbsp, rbsp_len * 8, pos, &res, snap_hook, &r);
            else
                status = ez_decode_slice_data(&m.s, rbsp, rbsp_len * 8, pos, &res, snap_hook, &r);
            mb_count = res.mb_count;
            err_mb = res.err_mb;

            /* a held top MB written ahead of its failing bottom MB is dropped */
            if (r.records > mb_count)
                m.dec.count = r.last_start;
        }
    }
    free(rbsp);

    if (status == EZ_ST_OK)
        err_mb = 0;
    trailer[0] = (uint32_t)status | ((uint32_t)mb_count << 8) | ((uint32_t)err_mb << 26);
    trailer[1] = ((uint32_t)err_mb >> 6) | ((uint32_t)(m.s.queue & 15) << 12) | ((uint32_t)(m.s.index & 0xffff) << 16);
    trailer[3] = 0xfu << 28;
    ez_beats_push(&m.dec, trailer);
    set_results(status, mb_count, err_mb, m.dec.count * 16, status == EZ_ST_DESC_ERR ? NULL : &res);
    m.res[EZ_RES_EST_BITS - EZ_RES_STATUS] = 0;
    m.res[EZ_RES_EST_BITS_HI - EZ_RES_STATUS] = 0;
    return status;
}

/* ENCODER BIT MARKS */

int ez_syntax_mark(int kind, int k);

int ez_model_bin_bit(int kind, int k)
{
    ensure_init();
    return m.s.entropy ? -1 : ez_syntax_mark(kind, k);
}
