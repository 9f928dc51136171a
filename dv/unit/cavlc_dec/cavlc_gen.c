#include <stdlib.h>
#include <string.h>

#include "ez_model_int.h"

/* SLICE UNDER TEST */

static uint8_t *rbsp;
static size_t rbsp_len;
static int hdr_bits;
static int nal_ref_idc;
static int nal_type;
static ez_slice slice;

static void read_nal(void)
{
    int len = ez_model_buf_len(EZ_BUF_NAL), i = 0;
    uint8_t *nal = (uint8_t *)malloc((size_t)len + 1);

    for (int k = 0; k < len; k++)
        nal[k] = (uint8_t)ez_model_buf_byte(EZ_BUF_NAL, k);
    while (i < len && nal[i] == 0)
        i++;
    i++; /* start code */
    nal_ref_idc = (nal[i] >> 5) & 3;
    nal_type = nal[i] & 31;
    i++;
    free(rbsp);
    rbsp = (uint8_t *)malloc((size_t)(len - i) + 1);
    rbsp_len = ez_nal_unescape(nal + i, (size_t)(len - i), rbsp);
    free(nal);
}

static void write_nal(void)
{
    uint8_t *nal = NULL;
    size_t n = ez_nal_wrap(nal_ref_idc, nal_type, 0, rbsp, rbsp_len, &nal);

    ez_model_buf_clear(EZ_BUF_NAL);
    for (size_t k = 0; k < n; k++)
        ez_model_buf_push_byte(EZ_BUF_NAL, nal[k]);
    free(nal);
}

#ifdef __cplusplus
extern "C" {
#endif

static int gen_depth_luma, gen_depth_chroma;

/* Bit depths of the next generated slice, bit_depth_minus8. */
void cv_depth(int depth_luma, int depth_chroma)
{
    gen_depth_luma = depth_luma;
    gen_depth_chroma = depth_chroma;
}

/* Generates and encodes a CAVLC slice; returns the encoder's status. first_mb is in MB pairs in MBAFF. */
int cv_gen(int seed, int slice_type, int width, int pic_size, int first_mb, int mb_count, int chroma,
           int t8x8, int direct8x8, int nref0, int nref1, int field_pic, int mbaff)
{
    int status;

    ez_model_set(EZ_P_ENTROPY, 1);
    ez_model_set(EZ_P_SLICE_TYPE, slice_type);
    ez_model_set(EZ_P_WIDTH, width);
    ez_model_set(EZ_P_PIC_SIZE, pic_size);
    ez_model_set(EZ_P_FIRST_MB, first_mb);
    ez_model_set(EZ_P_CHROMA, chroma);
    ez_model_set(EZ_P_DEPTH_LUMA, gen_depth_luma);
    ez_model_set(EZ_P_DEPTH_CHROMA, gen_depth_chroma);
    ez_model_set(EZ_P_T8X8, t8x8);
    ez_model_set(EZ_P_DIRECT8X8, direct8x8);
    ez_model_set(EZ_P_NREF0, nref0);
    ez_model_set(EZ_P_NREF1, nref1);
    ez_model_set(EZ_P_FIELD_PIC, field_pic);
    ez_model_set(EZ_P_MBAFF, mbaff);
    ez_model_set(EZ_P_IDR, slice_type == EZ_SLICE_I);
    ez_model_set(EZ_G_MB_COUNT, mb_count);
    ez_model_gen_slice(seed);
    ez_model_write_header();
    status = ez_model_encode();
    hdr_bits = ez_model_get(EZ_P_HDR_BITS);
    memset(&slice, 0, sizeof slice);
    slice.entropy = 1;
    slice.slice_type = slice_type;
    slice.chroma = chroma;
    slice.depth_luma = gen_depth_luma;
    slice.depth_chroma = gen_depth_chroma;
    slice.t8x8 = t8x8;
    slice.direct8x8 = direct8x8;
    slice.nref[0] = nref0;
    slice.nref[1] = nref1;
    slice.width = width;
    slice.pic_size = pic_size;
    slice.first_mb = first_mb;
    slice.field_pic = field_pic;
    slice.mbaff = mbaff;
    if (status == EZ_ST_OK)
        read_nal();
    return status;
}

/* Takes a slice NAL unit and its parameters as the model's command-line tool writes them. */
int cv_load(const char *params, const char *nal)
{
    if (ez_model_load_params(params) || ez_model_buf_load(EZ_BUF_NAL, nal) < 0)
        return -1;
    hdr_bits = ez_model_get(EZ_P_HDR_BITS);
    memset(&slice, 0, sizeof slice);
    slice.entropy = 1;
    slice.slice_type = ez_model_get(EZ_P_SLICE_TYPE);
    slice.chroma = ez_model_get(EZ_P_CHROMA);
    slice.depth_luma = ez_model_get(EZ_P_DEPTH_LUMA);
    slice.depth_chroma = ez_model_get(EZ_P_DEPTH_CHROMA);
    slice.t8x8 = ez_model_get(EZ_P_T8X8);
    slice.direct8x8 = ez_model_get(EZ_P_DIRECT8X8);
    slice.nref[0] = ez_model_get(EZ_P_NREF0);
    slice.nref[1] = ez_model_get(EZ_P_NREF1);
    slice.width = ez_model_get(EZ_P_WIDTH);
    slice.pic_size = ez_model_get(EZ_P_PIC_SIZE);
    slice.first_mb = ez_model_get(EZ_P_FIRST_MB);
    slice.field_pic = ez_model_get(EZ_P_FIELD_PIC);
    slice.mbaff = ez_model_get(EZ_P_MBAFF);
    read_nal();
    return ez_model_get(EZ_P_ENTROPY) == 1 ? 0 : -1;
}

int cv_param(int id) { return ez_model_get(id); }

/* Nonzero coefficients of the records in a beat buffer. */
int cv_coeffs(int buf)
{
    ez_beats in;
    ez_mb *mbs = NULL;
    int count = 0, err = 0, total = 0;
    uint32_t beat[4];

    memset(&in, 0, sizeof in);
    for (int i = 0; i < ez_model_buf_len(buf); i++) {
        ez_model_buf_beat(buf, i, beat);
        ez_beats_push(&in, beat);
    }
    ez_rec_parse(&slice, &in, &mbs, &count, &err, NULL);
    for (int k = 0; k < count; k++)
        for (int b = 0; b < mbs[k].nblocks; b++)
            total += mbs[k].blk[b].count;
    free(mbs);
    ez_beats_free(&in);
    return total;
}

int cv_knob(int id, int value) { return ez_model_set(id, value); }

int cv_phase(void) { return hdr_bits & 7; }

/* Slice data bits from the first bit of slice_data() to the end of the RBSP. */
int cv_bits(void) { return (int)(8 * rbsp_len) - hdr_bits; }

/* Word i of the slice data, first bit in bit 31, zero past the end. */
int cv_word(int i)
{
    uint32_t w = 0;
    for (int b = 0; b < 32; b++) {
        size_t p = (size_t)hdr_bits + 32u * (size_t)i + (size_t)b;
        w = (w << 1) | (uint32_t)(p < 8 * rbsp_len ? ez_bit_at(rbsp, p) : 0);
    }
    return (int)w;
}

void cv_flip(int bit)
{
    size_t p = (size_t)hdr_bits + (size_t)bit;
    if (p < 8 * rbsp_len)
        rbsp[p >> 3] ^= (uint8_t)(0x80 >> (p & 7));
}

/* Keeps the RBSP bytes that hold the first bits of slice data. */
void cv_cut(int bits)
{
    size_t n = ((size_t)hdr_bits + (size_t)bits + 7) / 8;
    if (n < rbsp_len)
        rbsp_len = n;
}

/*
 * Shortens the slice's last mb_skip_run by one MB, so that an MBAFF slice's data ends after a top MB.
 * Returns -1 when the records do not end in a skip run.
 */
int cv_end_after_top(void)
{
    ez_beats in;
    ez_mb *mbs = NULL;
    int count = 0, err = 0, run = 0, len = 1;
    uint32_t beat[4];
    size_t end = 8 * rbsp_len, at, q;
    uint8_t *out;

    memset(&in, 0, sizeof in);
    for (int i = 0; i < ez_model_buf_len(EZ_BUF_REC); i++) {
        ez_model_buf_beat(EZ_BUF_REC, i, beat);
        ez_beats_push(&in, beat);
    }
    ez_rec_parse(&slice, &in, &mbs, &count, &err, NULL);
    for (int k = count - 1; k >= 0 && mbs[k].skip; k--)
        run++;
    free(mbs);
    ez_beats_free(&in);
    while (end > (size_t)hdr_bits && !ez_bit_at(rbsp, end - 1))
        end--;
    while ((run + 1) >> ((len + 1) / 2))
        len += 2;
    if (run == 0 || end < (size_t)hdr_bits + (size_t)len + 1)
        return -1;

    /* the run's ue(v) ends at the stop bit */
    at = end - 1 - (size_t)len;
    out = (uint8_t *)calloc(rbsp_len + 1, 1);
    for (q = 0; q < at; q++)
        if (ez_bit_at(rbsp, q))
            out[q >> 3] |= (uint8_t)(0x80 >> (q & 7));
    if (run > 1) {
        int n = 0;
        while (run >> (n + 1))
            n++;
        q += (size_t)n;
        for (int b = n; b >= 0; b--, q++)
            if ((run >> b) & 1)
                out[q >> 3] |= (uint8_t)(0x80 >> (q & 7));
    }
    out[q >> 3] |= (uint8_t)(0x80 >> (q & 7));
    free(rbsp);
    rbsp = out;
    rbsp_len = q / 8 + 1;
    return 0;
}

/* Inserts count zero bits before slice data bit bit, keeping the RBSP whole bytes. */
void cv_insert_zeros(int bit, int count)
{
    size_t total = 8 * rbsp_len, at = (size_t)hdr_bits + (size_t)bit, n = (total + (size_t)count + 7) / 8;
    uint8_t *out = (uint8_t *)calloc(n + 1, 1);
    size_t q = 0;

    for (size_t p = 0; p < total; p++) {
        if (p == at)
            q += (size_t)count;
        if (ez_bit_at(rbsp, p))
            out[q >> 3] |= (uint8_t)(0x80 >> (q & 7));
        q++;
    }
    free(rbsp);
    rbsp = out;
    rbsp_len = n;
}

/* Appends zero bytes to the RBSP, then a byte 0x80 if one_after is set. */
void cv_pad(int bytes, int one_after)
{
    size_t n = rbsp_len + (size_t)bytes + 1;
    rbsp = (uint8_t *)realloc(rbsp, n);
    memset(rbsp + rbsp_len, 0, (size_t)bytes);
    rbsp_len += (size_t)bytes;
    if (one_after)
        rbsp[rbsp_len++] = 0x80;
}

/* Puts the slice data bits given as a string of 0 and 1 (underscores skipped) in place of the coded
   ones, then the stop bit and zero bits up to the byte boundary. */
void cv_data(const char *bits)
{
    size_t n = strlen(bits), total = (size_t)hdr_bits + n + 1, q;
    uint8_t *out = (uint8_t *)calloc((total + 7) / 8 + 1, 1);

    for (q = 0; q < (size_t)hdr_bits; q++)
        if (ez_bit_at(rbsp, q))
            out[q >> 3] |= (uint8_t)(0x80 >> (q & 7));
    for (size_t i = 0; i <= n; i++) {
        if (i < n && bits[i] == '_')
            continue;
        if (i == n || bits[i] == '1')
            out[q >> 3] |= (uint8_t)(0x80 >> (q & 7));
        q++;
    }
    total = q;
    free(rbsp);
    rbsp = out;
    rbsp_len = (total + 7) / 8;
}

/* Decodes the slice as it now stands; returns the status. */
int cv_decode(int pic_size)
{
    ez_model_set(EZ_P_PIC_SIZE, pic_size);
    write_nal();
    return ez_model_decode();
}

int cv_err_mb(void) { return ez_model_get(EZ_RES_ERR_MB); }
int cv_mb_count(void) { return ez_model_get(EZ_RES_MB_COUNT); }

/* Record beats of the decode, the trailer left out. */
int cv_beats(void) { return ez_model_buf_len(EZ_BUF_DEC) - 1; }

int cv_beat_word(int i, int w)
{
    uint32_t beat[4];
    ez_model_buf_beat(EZ_BUF_DEC, i, beat);
    return (int)beat[w];
}

#ifdef __cplusplus
}
#endif
