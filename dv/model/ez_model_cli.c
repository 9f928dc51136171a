#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ez_model_int.h"

int ez_model_param_id(const char *name);

static void usage(void)
{
    fprintf(stderr,
            "usage: ez_model_cli COMMAND [options]\n"
            "  gen --seed N [--params F] [--random] [--interlaced K] [--high K] [--set NAME=VALUE]... [--rec F]\n"
            "      [--nal F] [--stream F] [--save-params F]\n"
            "      random records of one slice, its slice NAL unit, and the slice wrapped for a decoder\n"
            "  roundtrip --seeds N [--first S] [--interlaced K] [--high K] [--set NAME=VALUE]...\n"
            "      encode and decode random slices of random shapes and compare records and contexts. K 1 makes\n"
            "      field slices, 2 MBAFF slices and 3 either. --high 1 gives random 4:2:2 and 4:4:4 formats and\n"
            "      depths, --high 2 the same with I_PCM only at depths a decoder takes\n"
            "  decode FILE.264 [--out DIR] [--quiet]\n"
            "      decode every CABAC slice of a stream into records, parsing SPS, PPS and slice headers\n"
            "  wrap --params F --slice F --out F\n"
            "      wrap one slice NAL unit with parameter sets, reference pictures and filler slices\n"
            "  fuzz --seeds N [--interlaced K] [--high K]\n"
            "      decode cut and corrupted slices and check the records that come out\n"
            "  errcheck\n"
            "      directed decode and encode error cases\n"
            "  corner --seed N --mode M [--set NAME=VALUE]... --save-params F --nal F\n"
            "      a CAVLC I slice whose blocks hold every coefficient with three trailing ones (mode 1)\n"
            "      or levels at the level_prefix boundaries (mode 2), checked by a model decode\n"
);
    exit(2);
}

static int set_option(const char *arg)
{
    char name[64];
    const char *eq = strchr(arg, '=');
    int id;
    if (!eq || eq - arg >= (int)sizeof name)
        return -1;
    memcpy(name, arg, (size_t)(eq - arg));
    name[eq - arg] = 0;
    id = ez_model_param_id(name);
    if (id < 0) {
        fprintf(stderr, "unknown parameter %s\n", name);
        return -1;
    }
    ez_model_set(id, (int)strtol(eq + 1, NULL, 0));
    return 0;
}

static uint32_t mix(uint32_t x)
{
    x ^= x >> 16;
    x *= 0x7feb352dU;
    x ^= x >> 15;
    x *= 0x846ca68bU;
    x ^= x >> 16;
    return x;
}

/* RANDOM SLICE SHAPES */

static void random_slice(uint32_t seed, int allow_inter)
{
    uint32_t r = mix(seed * 2654435761U + 12345);
    int width, height, pic_size, first;

#define PICK(n) ((int)((r = mix(r + 0x9e3779b9U)) % (uint32_t)(n)))
    width = 1 + PICK(6);
    if (PICK(8) == 0)
        width = 1 + PICK(40);
    height = 1 + PICK(5);
    pic_size = width * height;
    first = PICK(4) == 0 ? PICK(pic_size) : 0;
    ez_model_set(EZ_P_WIDTH, width);
    ez_model_set(EZ_P_PIC_SIZE, pic_size);
    ez_model_set(EZ_P_FIRST_MB, first);
    ez_model_set(EZ_P_SLICE_TYPE, allow_inter ? PICK(3) : EZ_SLICE_I);
    ez_model_set(EZ_P_INIT_IDC, PICK(3));
    ez_model_set(EZ_P_SLICE_QP, PICK(52));
    ez_model_set(EZ_P_CHROMA, PICK(4) ? 1 : 0);
    ez_model_set(EZ_P_T8X8, PICK(2));
    ez_model_set(EZ_P_DIRECT8X8, PICK(4) ? 1 : 0);
    ez_model_set(EZ_P_NREF0, PICK(3) ? PICK(4) : PICK(16));
    ez_model_set(EZ_P_NREF1, PICK(3) ? PICK(4) : PICK(16));
    ez_model_set(EZ_P_ZERO_BYTE, PICK(2));
    ez_model_set(EZ_G_MB_COUNT, PICK(3) ? 0 : 1 + PICK(pic_size));
    ez_model_set(EZ_G_PCM_PCT, PICK(3) ? 5 : 40);
    ez_model_set(EZ_G_HEAVY, PICK(6) == 0);
    ez_model_set(EZ_G_LEVEL_LIMIT_PCT, PICK(4) ? 2 : 30);
    ez_model_set(EZ_G_MVD_LIMIT_PCT, PICK(4) ? 2 : 30);
    ez_model_set(EZ_G_DENSITY, 5 + PICK(90));
    ez_model_set(EZ_G_ANY_MODES, PICK(4) == 0);
    ez_model_set(EZ_G_PCM_ALIGN_RANDOM, PICK(2));
    ez_model_set(EZ_G_SKIP_PCT, PICK(60));
    ez_model_set(EZ_G_INTRA_PCT, PICK(40));
#undef PICK
}

/* Give the slice a high format: mostly 4:2:2 or 4:4:4, depths from 8 to 14, equal or not, and SliceQPY
   down to -QpBdOffsetY. For a decoder (kind 2) I_PCM is left out unless both depths are one that ffmpeg
   decodes. */
static void high_slice(uint32_t seed, int kind)
{
    uint32_t r = mix(seed * 40503U + 4099);
    int chroma, luma_depth, chroma_depth;

#define PICK(n) ((int)((r = mix(r + 0x9e3779b9U)) % (uint32_t)(n)))
    chroma = PICK(6) ? 2 + PICK(2) : PICK(2);
    luma_depth = PICK(4) ? PICK(7) : 0;
    chroma_depth = PICK(3) ? luma_depth : PICK(7);
    ez_model_set(EZ_P_CHROMA, chroma);
    ez_model_set(EZ_P_DEPTH_LUMA, luma_depth);
    ez_model_set(EZ_P_DEPTH_CHROMA, chroma_depth);
    ez_model_set(EZ_P_SLICE_QP, PICK(52 + 6 * luma_depth) - 6 * luma_depth);
    if (kind == 2 && ((chroma && chroma_depth != luma_depth) || luma_depth == 3 || luma_depth == 5))
        ez_model_set(EZ_G_PCM_PCT, 0);
#undef PICK
}

/* Turn the slice into a field slice (kind 1), an MBAFF slice (kind 2) or either (kind 3) */
static void interlace_slice(uint32_t seed, int kind)
{
    uint32_t r = mix(seed * 2246822519U + 977);
    int width = ez_model_get(EZ_P_WIDTH), rows, pic_size, mbaff;

#define PICK(n) ((int)((r = mix(r + 0x9e3779b9U)) % (uint32_t)(n)))
    mbaff = kind == 3 ? PICK(2) : kind == 2;
    rows = 1 + PICK(4);
    if (PICK(6) == 0)
        width = 1 + PICK(3);
    pic_size = width * rows * (mbaff ? 2 : 1);
    ez_model_set(EZ_P_WIDTH, width);
    ez_model_set(EZ_P_PIC_SIZE, pic_size);
    ez_model_set(EZ_P_FIELD_PIC, !mbaff);
    ez_model_set(EZ_P_MBAFF, mbaff);
    ez_model_set(EZ_P_BOTTOM_FIELD, mbaff ? 0 : PICK(2));
    ez_model_set(EZ_P_DIRECT8X8, 1);
    if (mbaff) {
        int pairs = pic_size / 2;
        ez_model_set(EZ_P_FIRST_MB, PICK(3) == 0 ? PICK(pairs) : 0);
        ez_model_set(EZ_G_MB_COUNT, PICK(3) ? 0 : 2 * (1 + PICK(pairs)));
    } else {
        ez_model_set(EZ_P_FIRST_MB, PICK(3) == 0 ? PICK(pic_size) : 0);
        ez_model_set(EZ_G_MB_COUNT, PICK(3) ? 0 : 1 + PICK(pic_size));
        if (PICK(4) == 0)
            ez_model_set(EZ_P_NREF0, PICK(31));
        if (PICK(4) == 0)
            ez_model_set(EZ_P_NREF1, PICK(31));
        if (PICK(4) == 0)
            ez_model_set(EZ_P_NREF0, 0);
    }
    ez_model_set(EZ_G_FIELD_PCT, PICK(5) * 25);
    ez_model_set(EZ_G_PAIR_ALT, PICK(5) == 0);
    ez_model_set(EZ_G_SKIP_PCT, PICK(3) ? PICK(60) : 70);
#undef PICK
}

/* FILES */

static int write_file(const char *path, const uint8_t *data, size_t len)
{
    FILE *f = fopen(path, "wb");
    if (!f) {
        fprintf(stderr, "cannot write %s\n", path);
        return -1;
    }
    fwrite(data, 1, len, f);
    fclose(f);
    return 0;
}

static uint8_t *read_file(const char *path, size_t *len)
{
    FILE *f = fopen(path, "rb");
    uint8_t *data;
    long n;
    if (!f) {
        fprintf(stderr, "cannot read %s\n", path);
        return NULL;
    }
    fseek(f, 0, SEEK_END);
    n = ftell(f);
    fseek(f, 0, SEEK_SET);
    data = (uint8_t*)malloc((size_t)n + 1);
    *len = fread(data, 1, (size_t)n, f);
    fclose(f);
    return data;
}

typedef struct {
    uint8_t *data;
    size_t len;
    size_t cap;
} out_buf;

static void out_append(out_buf *o, const uint8_t *data, size_t len)
{
    if (o->len + len > o->cap) {
        o->cap = (o->len + len) * 2 + 4096;
        o->data = (uint8_t*)realloc(o->data, o->cap);
    }
    memcpy(o->data + o->len, data, len);
    o->len += len;
}

static void out_model_buf(out_buf *o, int buf)
{
    int n = ez_model_buf_len(buf);
    for (int i = 0; i < n; i++) {
        uint8_t b = (uint8_t)ez_model_buf_byte(buf, i);
        out_append(o, &b, 1);
    }
}

/* WRAPPING */

static int ids_saved[64];
static int vals_saved[64];
static int n_saved;

static void save_state(void)
{
    static const int ids[] = {EZ_P_ENTROPY, EZ_P_SLICE_TYPE, EZ_P_INIT_IDC, EZ_P_SLICE_QP, EZ_P_CHROMA,
                              EZ_P_T8X8, EZ_P_DIRECT8X8, EZ_P_NREF0, EZ_P_NREF1, EZ_P_NAL_REF_IDC, EZ_P_IDR,
                              EZ_P_ZERO_BYTE, EZ_P_WIDTH, EZ_P_PIC_SIZE, EZ_P_FIRST_MB, EZ_P_HDR_BITS,
                              EZ_P_OUT_CAP, EZ_P_STREAM, EZ_P_FRAME_NUM, EZ_P_IDR_PIC_ID, EZ_P_POC_LSB,
                              EZ_P_DIRECT_SPATIAL, EZ_P_DEBLOCK_IDC, EZ_G_MB_COUNT, EZ_G_PCM_ALIGN_RANDOM,
                              EZ_G_ANY_MODES, EZ_G_SKIP_PCT, EZ_G_INTRA_PCT, EZ_P_FIELD_PIC, EZ_P_MBAFF,
                              EZ_P_BOTTOM_FIELD, EZ_P_DEPTH_LUMA, EZ_P_DEPTH_CHROMA};
    n_saved = (int)(sizeof ids / sizeof ids[0]);
    for (int i = 0; i < n_saved; i++) {
        ids_saved[i] = ids[i];
        vals_saved[i] = ez_model_get(ids[i]);
    }
}

static void restore_state(void)
{
    for (int i = 0; i < n_saved; i++)
        ez_model_set(ids_saved[i], vals_saved[i]);
}

/* one model-made I slice, coded with the current picture parameters */
static int filler_slice(out_buf *o, int first, int count, uint32_t seed)
{
    ez_model_set(EZ_P_SLICE_TYPE, EZ_SLICE_I);
    ez_model_set(EZ_P_NREF0, 0);
    ez_model_set(EZ_P_NREF1, 0);
    ez_model_set(EZ_P_FIRST_MB, first);
    ez_model_set(EZ_G_MB_COUNT, count);
    ez_model_set(EZ_P_ZERO_BYTE, 1);
    ez_model_set(EZ_G_ANY_MODES, 0);
    ez_model_set(EZ_P_OUT_CAP, -1);
    ez_model_gen_slice((int)seed);
    ez_model_write_header();
    if (ez_model_encode() != EZ_ST_OK) {
        fprintf(stderr, "wrap: filler slice at MB %d fails with status 0x%02x at MB %d\n", first,
                ez_model_get(EZ_RES_STATUS), ez_model_get(EZ_RES_ERR_MB));
        return -1;
    }
    out_model_buf(o, EZ_BUF_NAL);
    return 0;
}

/* The filler slices of a field's own picture: before (part 0) or after (part 1) the MBs first to end - 1 */
static int filler_part(out_buf *o, int part, int first, int end, int pic_size, uint32_t *seed)
{
    int pair = ez_model_get(EZ_P_MBAFF) ? 2 : 1;

    if (part == 0)
        return first > 0 ? filler_slice(o, 0, first, (*seed)++) : 0;
    return end < pic_size ? filler_slice(o, end / pair, pic_size - end, (*seed)++) : 0;
}

/* I_PCM MBs among the records of the last decode */
static int decoded_pcm_mbs(void)
{
    int type = ez_model_get(EZ_P_SLICE_TYPE), pcm_type = type == EZ_SLICE_I ? 25 : type == EZ_SLICE_P ? 30 : 48;
    int n = 0, start;
    uint32_t beat[4];

    for (int k = 0; (start = ez_model_rec_start(EZ_BUF_DEC, k)) >= 0; k++) {
        ez_model_buf_beat(EZ_BUF_DEC, start, beat);
        if ((beat[3] >> 28) == 1 && !((beat[0] >> 24) & 1) && (int)((beat[0] >> 18) & 63) == pcm_type)
            n++;
    }
    return n;
}

/* ffmpeg decodes 8, 9, 10, 12 and 14 bits with equal luma and chroma depths. Slice data without
   I_PCM does not depend on the depth, so such a slice is wrapped at the least of these that holds
   both of its own. Returns bit_depth_minus8 of the stream. */
static int decoder_depth(void)
{
    static const int depths[5] = {0, 1, 2, 4, 6};
    int need = ez_model_get(EZ_P_DEPTH_LUMA);

    if (ez_model_get(EZ_P_CHROMA) && ez_model_get(EZ_P_DEPTH_CHROMA) > need)
        need = ez_model_get(EZ_P_DEPTH_CHROMA);
    for (int i = 0; i < 5; i++)
        if (depths[i] >= need)
            return depths[i];
    return need;
}

/* Build a stream around one slice NAL unit: parameter sets, the reference pictures its frame_num
   implies, and I slices for the rest of its picture. The parameters must be the slice's own. A field
   slice gets the other field of its frame, and its reference pictures are MBAFF frames. */
static int wrap_slice(const uint8_t *nal, size_t nal_len, out_buf *o)
{
    int first, count, pic_size, frame_num, idr, status, field_pic, bottom, poc;
    uint32_t seed = 7;

    save_state();
    field_pic = ez_model_get(EZ_P_FIELD_PIC);
    bottom = ez_model_get(EZ_P_BOTTOM_FIELD);
    poc = ez_model_get(EZ_P_POC_LSB);
    first = ez_model_get(EZ_P_FIRST_MB) * (ez_model_get(EZ_P_MBAFF) ? 2 : 1);
    pic_size = ez_model_get(EZ_P_PIC_SIZE);
    frame_num = ez_model_get(EZ_P_FRAME_NUM);
    idr = ez_model_get(EZ_P_IDR);

    ez_model_buf_clear(EZ_BUF_NAL);
    for (size_t i = 0; i < nal_len; i++)
        ez_model_buf_push_byte(EZ_BUF_NAL, nal[i]);
    ez_model_set(EZ_P_STREAM, 1);
    status = ez_model_decode();
    count = ez_model_get(EZ_RES_MB_COUNT);
    restore_state();
    if (status != EZ_ST_OK) {
        fprintf(stderr, "wrap: the model cannot decode the slice, status 0x%02x at MB %d\n", status,
                ez_model_get(EZ_RES_ERR_MB));
        return -1;
    }

    /* the stream's depth, which the saved state then keeps for the filler slices */
    {
        int depth = decoder_depth();
        int own = ez_model_get(EZ_P_DEPTH_LUMA) != depth ||
                  (ez_model_get(EZ_P_CHROMA) && ez_model_get(EZ_P_DEPTH_CHROMA) != depth);
        if (own && decoded_pcm_mbs()) {
            fprintf(stderr, "wrap: I_PCM samples of depths %d and %d have no decoder depth\n",
                    8 + ez_model_get(EZ_P_DEPTH_LUMA), 8 + ez_model_get(EZ_P_DEPTH_CHROMA));
            return -1;
        }
        ez_model_set(EZ_P_DEPTH_LUMA, depth);
        ez_model_set(EZ_P_DEPTH_CHROMA, depth);
        save_state();
    }

    ez_model_write_ps();
    out_model_buf(o, EZ_BUF_PS);

    if (!idr) {
        for (int f = 0; f < frame_num; f++) {
            ez_model_set(EZ_P_IDR, f == 0);
            ez_model_set(EZ_P_IDR_PIC_ID, 0);
            ez_model_set(EZ_P_NAL_REF_IDC, 3);
            ez_model_set(EZ_P_FRAME_NUM, f);
            ez_model_set(EZ_P_POC_LSB, 2 * f);
            if (field_pic) {
                ez_model_set(EZ_P_FIELD_PIC, 0);
                ez_model_set(EZ_P_MBAFF, 1);
                ez_model_set(EZ_P_PIC_SIZE, 2 * pic_size);
            }
            if (filler_slice(o, 0, field_pic ? 2 * pic_size : pic_size, seed++))
                return -1;
        }
        restore_state();
    }

    /* the top field ahead of a bottom field slice */
    if (field_pic && bottom) {
        ez_model_set(EZ_P_BOTTOM_FIELD, 0);
        ez_model_set(EZ_P_POC_LSB, poc - 1);
        if (filler_slice(o, 0, pic_size, seed++))
            return -1;
        restore_state();
    }
    if (filler_part(o, 0, first, first + count, pic_size, &seed))
        return -1;
    restore_state();
    out_append(o, nal, nal_len);
    if (filler_part(o, 1, first, first + count, pic_size, &seed))
        return -1;
    restore_state();
    if (field_pic && !bottom) {
        /* the second field of an IDR picture is not an IDR picture itself */
        ez_model_set(EZ_P_IDR, 0);
        ez_model_set(EZ_P_BOTTOM_FIELD, 1);
        ez_model_set(EZ_P_POC_LSB, poc + 1);
        if (filler_slice(o, 0, pic_size, seed++))
            return -1;
        restore_state();
    }
    return 0;
}

static int cmd_wrap(int argc, char **argv)
{
    const char *params = NULL, *slice = NULL, *out = NULL;
    uint8_t *nal;
    size_t len;
    out_buf o = {0, 0, 0};

    for (int i = 0; i < argc; i++) {
        if (!strcmp(argv[i], "--params") && i + 1 < argc)
            params = argv[++i];
        else if (!strcmp(argv[i], "--slice") && i + 1 < argc)
            slice = argv[++i];
        else if (!strcmp(argv[i], "--out") && i + 1 < argc)
            out = argv[++i];
        else
            usage();
    }
    if (!params || !slice || !out)
        usage();
    ez_model_init();
    if (ez_model_load_params(params)) {
        fprintf(stderr, "cannot load %s\n", params);
        return 2;
    }
    nal = read_file(slice, &len);
    if (!nal)
        return 2;
    if (wrap_slice(nal, len, &o))
        return 1;
    return write_file(out, o.data, o.len) ? 2 : 0;
}

/* GENERATION */

static void decoder_shape(void)
{
    int type = ez_model_get(EZ_P_SLICE_TYPE);
    int refs = 1 + ez_model_get(EZ_P_NREF0);

    if (type == EZ_SLICE_B && 1 + ez_model_get(EZ_P_NREF1) > refs)
        refs = 1 + ez_model_get(EZ_P_NREF1);

    /* a field slice refers to fields, two to a reference frame, and the second field of a frame can
       also refer to the first */
    if (ez_model_get(EZ_P_FIELD_PIC)) {
        int frames = (refs + 1) / 2 > 16 ? 16 : (refs + 1) / 2;
        int bottom = ez_model_get(EZ_P_BOTTOM_FIELD);
        ez_model_set(EZ_P_IDR, 0);
        ez_model_set(EZ_P_FRAME_NUM, frames);
        ez_model_set(EZ_P_POC_LSB, 2 * frames + bottom);
    } else if (type == EZ_SLICE_I && (ez_model_get(EZ_P_FIRST_MB) & 1)) {
        ez_model_set(EZ_P_IDR, 1);
        ez_model_set(EZ_P_FRAME_NUM, 0);
        ez_model_set(EZ_P_POC_LSB, 0);
    } else {
        ez_model_set(EZ_P_IDR, 0);
        ez_model_set(EZ_P_FRAME_NUM, refs);
        ez_model_set(EZ_P_POC_LSB, 2 * refs);
    }
    ez_model_set(EZ_P_NAL_REF_IDC, 2);
    ez_model_set(EZ_G_ANY_MODES, 0);
    if (ez_model_get(EZ_G_MVD_MAX) > 256)
        ez_model_set(EZ_G_MVD_MAX, 256);
}

static int gen_one(uint32_t seed, const char *rec, const char *nal, const char *stream, const char *params)
{
    int status;

    ez_model_gen_slice((int)seed);
    ez_model_write_header();
    status = ez_model_encode();
    if (status != EZ_ST_OK) {
        fprintf(stderr, "seed %u: encode status 0x%02x\n", seed, status);
        return 1;
    }
    if (rec && ez_model_buf_save(EZ_BUF_REC, rec) < 0)
        return 2;
    if (nal && ez_model_buf_save(EZ_BUF_NAL, nal) < 0)
        return 2;
    if (params && ez_model_save_params(params))
        return 2;
    if (stream) {
        out_buf o = {0, 0, 0};
        size_t len = (size_t)ez_model_buf_len(EZ_BUF_NAL);
        uint8_t *copy = (uint8_t*)malloc(len + 1);
        for (size_t i = 0; i < len; i++)
            copy[i] = (uint8_t)ez_model_buf_byte(EZ_BUF_NAL, (int)i);
        if (wrap_slice(copy, len, &o))
            return 1;
        free(copy);
        if (write_file(stream, o.data, o.len))
            return 2;
        free(o.data);
    }
    return 0;
}

static int cmd_gen(int argc, char **argv)
{
    const char *rec = NULL, *nal = NULL, *stream = NULL, *params_out = NULL;
    int seed = 1;

    ez_model_init();
    for (int i = 0; i < argc; i++) {
        if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
            seed = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "--params") && i + 1 < argc) {
            if (ez_model_load_params(argv[++i])) {
                fprintf(stderr, "cannot load %s\n", argv[i]);
                return 2;
            }
        } else if (!strcmp(argv[i], "--random")) {
            random_slice((uint32_t)seed, 1);
            decoder_shape();
        } else if (!strcmp(argv[i], "--interlaced") && i + 1 < argc) {
            interlace_slice((uint32_t)seed, atoi(argv[++i]));
            decoder_shape();
        } else if (!strcmp(argv[i], "--high") && i + 1 < argc) {
            high_slice((uint32_t)seed, atoi(argv[++i]));
        } else if (!strcmp(argv[i], "--set") && i + 1 < argc) {
            if (set_option(argv[++i]))
                return 2;
        } else if (!strcmp(argv[i], "--rec") && i + 1 < argc) {
            rec = argv[++i];
        } else if (!strcmp(argv[i], "--nal") && i + 1 < argc) {
            nal = argv[++i];
        } else if (!strcmp(argv[i], "--stream") && i + 1 < argc) {
            stream = argv[++i];
        } else if (!strcmp(argv[i], "--save-params") && i + 1 < argc) {
            params_out = argv[++i];
        } else {
            usage();
        }
    }
    return gen_one((uint32_t)seed, rec, nal, stream, params_out);
}

/* STREAM PARSING */

typedef struct {
    const uint8_t *d;
    size_t bits;
    size_t pos;
    int err;
} reader;

static uint32_t rd_u(reader *r, int n)
{
    uint32_t v = 0;
    for (int i = 0; i < n; i++) {
        if (r->pos >= r->bits) {
            r->err = 1;
            return v;
        }
        v = (v << 1) | (uint32_t)ez_bit_at(r->d, r->pos++);
    }
    return v;
}

static uint32_t rd_ue(reader *r)
{
    int zeros = 0;
    while (!r->err && rd_u(r, 1) == 0 && zeros < 32)
        zeros++;
    return (uint32_t)((1ull << zeros) - 1 + rd_u(r, zeros));
}

static int32_t rd_se(reader *r)
{
    uint32_t v = rd_ue(r);
    return (v & 1) ? (int32_t)((v + 1) / 2) : -(int32_t)(v / 2);
}

static int more_rbsp_data(reader *r)
{
    size_t last = r->bits;
    while (last > 0 && !ez_bit_at(r->d, last - 1))
        last--;
    return r->pos + 1 < last;
}

static void skip_scaling_list(reader *r, int size)
{
    int last = 8, next = 8;
    for (int j = 0; j < size; j++) {
        if (next != 0)
            next = (last + rd_se(r) + 256) % 256;
        last = next == 0 ? last : next;
    }
}

typedef struct {
    int valid;
    int chroma;
    int depth_luma;
    int depth_chroma;
    int log2_frame_num;
    int poc_type;
    int log2_poc_lsb;
    int delta_always_zero;
    int width;
    int height;
    int frame_mbs_only;
    int mbaff;
    int direct8x8;
} sps_t;

typedef struct {
    int valid;
    int sps;
    int cabac;
    int bottom_present;
    int nref[2];
    int weighted_pred;
    int weighted_bipred;
    int init_qp;
    int deblock_present;
    int redundant_present;
    int t8x8;
} pps_t;

static sps_t sps_tab[32];
static pps_t pps_tab[256];

static void parse_sps(reader *r)
{
    int profile = (int)rd_u(r, 8), id;
    sps_t sp;
    memset(&sp, 0, sizeof sp);
    rd_u(r, 16);
    id = (int)rd_ue(r) & 31;
    sp.chroma = 1;
    if (profile == 100 || profile == 110 || profile == 122 || profile == 244 || profile == 44 || profile == 83 ||
        profile == 86 || profile == 118 || profile == 128 || profile == 138 || profile == 139 || profile == 134 ||
        profile == 135) {
        sp.chroma = (int)rd_ue(r);
        if (sp.chroma == 3 && rd_u(r, 1))
            sp.chroma = 0;
        sp.depth_luma = (int)rd_ue(r);
        sp.depth_chroma = (int)rd_ue(r);
        rd_u(r, 1);
        if (rd_u(r, 1))
            for (int i = 0; i < (sp.chroma != 3 ? 8 : 12); i++)
                if (rd_u(r, 1))
                    skip_scaling_list(r, i < 6 ? 16 : 64);
    }
    sp.log2_frame_num = (int)rd_ue(r) + 4;
    sp.poc_type = (int)rd_ue(r);
    if (sp.poc_type == 0) {
        sp.log2_poc_lsb = (int)rd_ue(r) + 4;
    } else if (sp.poc_type == 1) {
        int n;
        sp.delta_always_zero = (int)rd_u(r, 1);
        rd_se(r);
        rd_se(r);
        n = (int)rd_ue(r);
        for (int i = 0; i < n; i++)
            rd_se(r);
    }
    rd_ue(r);
    rd_u(r, 1);
    sp.width = (int)rd_ue(r) + 1;
    sp.height = (int)rd_ue(r) + 1;
    sp.frame_mbs_only = (int)rd_u(r, 1);
    if (!sp.frame_mbs_only)
        sp.mbaff = (int)rd_u(r, 1);
    sp.direct8x8 = (int)rd_u(r, 1);
    sp.valid = !r->err;
    sps_tab[id] = sp;
}

static void parse_pps(reader *r)
{
    pps_t pp;
    int id;
    memset(&pp, 0, sizeof pp);
    id = (int)rd_ue(r) & 255;
    pp.sps = (int)rd_ue(r) & 31;
    pp.cabac = (int)rd_u(r, 1);
    pp.bottom_present = (int)rd_u(r, 1);
    if (rd_ue(r) != 0) {
        fprintf(stderr, "slice groups are not supported\n");
        return;
    }
    pp.nref[0] = (int)rd_ue(r);
    pp.nref[1] = (int)rd_ue(r);
    pp.weighted_pred = (int)rd_u(r, 1);
    pp.weighted_bipred = (int)rd_u(r, 2);
    pp.init_qp = 26 + rd_se(r);
    rd_se(r);
    rd_se(r);
    pp.deblock_present = (int)rd_u(r, 1);
    rd_u(r, 1);
    pp.redundant_present = (int)rd_u(r, 1);
    if (more_rbsp_data(r)) {
        pp.t8x8 = (int)rd_u(r, 1);
        if (rd_u(r, 1))
            for (int i = 0; i < 6 + 2 * pp.t8x8; i++)
                if (rd_u(r, 1))
                    skip_scaling_list(r, i < 6 ? 16 : 64);
        rd_se(r);
    }
    pp.valid = !r->err;
    pps_tab[id] = pp;
}

/* Parse a slice header and set the model parameters for its slice data. Returns 0, or -1 when unsupported. */
static int parse_slice_header(reader *r, int nal_type, int nal_ref_idc)
{
    int first, type, pps_id, nref[2], idc = 0, qp, field_pic = 0, bottom = 0;
    pps_t *pp;
    sps_t *sp;

    first = (int)rd_ue(r);
    type = (int)rd_ue(r) % 5;
    pps_id = (int)rd_ue(r) & 255;
    pp = &pps_tab[pps_id];
    sp = &sps_tab[pp->sps];
    if (!pp->valid || !sp->valid || type > 2)
        return -1;
    rd_u(r, sp->log2_frame_num);
    if (!sp->frame_mbs_only) {
        field_pic = (int)rd_u(r, 1);
        if (field_pic)
            bottom = (int)rd_u(r, 1);
    }
    if (nal_type == 5)
        rd_ue(r);
    if (sp->poc_type == 0) {
        rd_u(r, sp->log2_poc_lsb);
        if (pp->bottom_present && !field_pic)
            rd_se(r);
    } else if (sp->poc_type == 1 && !sp->delta_always_zero) {
        rd_se(r);
        if (pp->bottom_present && !field_pic)
            rd_se(r);
    }
    if (pp->redundant_present)
        rd_ue(r);
    if (type == EZ_SLICE_B)
        rd_u(r, 1);
    nref[0] = field_pic ? 2 * pp->nref[0] + 1 : pp->nref[0];
    nref[1] = field_pic ? 2 * pp->nref[1] + 1 : pp->nref[1];
    if (type != EZ_SLICE_I && rd_u(r, 1)) {
        nref[0] = (int)rd_ue(r);
        if (type == EZ_SLICE_B)
            nref[1] = (int)rd_ue(r);
    }
    for (int list = 0; list < (type == EZ_SLICE_B ? 2 : type == EZ_SLICE_P ? 1 : 0); list++) {
        if (rd_u(r, 1)) {
            uint32_t op;
            do {
                op = rd_ue(r);
                if (op != 3)
                    rd_ue(r);
            } while (op != 3 && !r->err);
        }
    }
    if ((pp->weighted_pred && type == EZ_SLICE_P) || (pp->weighted_bipred == 1 && type == EZ_SLICE_B)) {
        rd_ue(r);
        if (sp->chroma)
            rd_ue(r);
        for (int list = 0; list < (type == EZ_SLICE_B ? 2 : 1); list++) {
            for (int i = 0; i <= nref[list]; i++) {
                if (rd_u(r, 1)) {
                    rd_se(r);
                    rd_se(r);
                }
                if (sp->chroma && rd_u(r, 1))
                    for (int j = 0; j < 4; j++)
                        rd_se(r);
            }
        }
    }
    if (nal_ref_idc) {
        if (nal_type == 5) {
            rd_u(r, 2);
        } else if (rd_u(r, 1)) {
            uint32_t op;
            do {
                op = rd_ue(r);
                if (op == 1 || op == 3)
                    rd_ue(r);
                if (op == 2)
                    rd_ue(r);
                if (op == 3 || op == 6)
                    rd_ue(r);
                if (op == 4)
                    rd_ue(r);
            } while (op != 0 && !r->err);
        }
    }
    if (pp->cabac && type != EZ_SLICE_I)
        idc = (int)rd_ue(r);
    qp = pp->init_qp + rd_se(r);
    if (pp->deblock_present && rd_ue(r) != 1) {
        rd_se(r);
        rd_se(r);
    }
    if (r->err)
        return -1;

    ez_model_set(EZ_P_ENTROPY, !pp->cabac);
    ez_model_set(EZ_P_SLICE_TYPE, type);
    ez_model_set(EZ_P_INIT_IDC, idc);
    ez_model_set(EZ_P_SLICE_QP, qp);
    ez_model_set(EZ_P_CHROMA, sp->chroma);
    ez_model_set(EZ_P_DEPTH_LUMA, sp->depth_luma);
    ez_model_set(EZ_P_DEPTH_CHROMA, sp->depth_chroma);
    ez_model_set(EZ_P_T8X8, pp->t8x8);
    ez_model_set(EZ_P_DIRECT8X8, sp->direct8x8);
    ez_model_set(EZ_P_NREF0, nref[0]);
    ez_model_set(EZ_P_NREF1, nref[1]);
    ez_model_set(EZ_P_NAL_REF_IDC, nal_ref_idc);
    ez_model_set(EZ_P_IDR, nal_type == 5);
    ez_model_set(EZ_P_WIDTH, sp->width);
    ez_model_set(EZ_P_PIC_SIZE, sp->width * sp->height * (sp->frame_mbs_only ? 1 : 2) / (field_pic ? 2 : 1));
    ez_model_set(EZ_P_FIELD_PIC, field_pic);
    ez_model_set(EZ_P_MBAFF, sp->mbaff && !field_pic);
    ez_model_set(EZ_P_BOTTOM_FIELD, bottom);
    ez_model_set(EZ_P_FIRST_MB, first);
    ez_model_set(EZ_P_HDR_BITS, (int)r->pos);
    ez_model_set(EZ_P_STREAM, 1);
    return 0;
}

/* Re-encode the records of the last decode and compare the RBSP up to the stop bit. */
static int reencode_matches(const uint8_t *nal, size_t nal_len)
{
    int n = ez_model_buf_len(EZ_BUF_DEC) - 1, hdr_bits = ez_model_get(EZ_P_HDR_BITS), ok = 1;
    uint32_t beat[4];
    uint8_t *a = (uint8_t*)malloc(nal_len + 16), *b;
    size_t alen, blen, i = 0, total;

    while (i < nal_len && nal[i] == 0)
        i++;
    alen = ez_nal_unescape(nal + i + 2, nal_len - i - 2, a);

    ez_model_buf_clear(EZ_BUF_REC);
    for (int k = 0; k < n; k++) {
        ez_model_buf_beat(EZ_BUF_DEC, k, beat);
        ez_model_buf_push_beat(EZ_BUF_REC, beat);
    }
    ez_model_buf_clear(EZ_BUF_HDR);
    for (int k = 0; k < (hdr_bits + 7) / 8; k++)
        ez_model_buf_push_byte(EZ_BUF_HDR, a[k]);
    if (ez_model_encode() != EZ_ST_OK) {
        free(a);
        return 0;
    }
    b = (uint8_t*)malloc((size_t)ez_model_buf_len(EZ_BUF_NAL) + 16);
    {
        uint8_t *tmp = (uint8_t*)malloc((size_t)ez_model_buf_len(EZ_BUF_NAL) + 16);
        int m = ez_model_buf_len(EZ_BUF_NAL), j = 0;
        for (int k = 0; k < m; k++)
            tmp[k] = (uint8_t)ez_model_buf_byte(EZ_BUF_NAL, k);
        while (j < m && tmp[j] == 0)
            j++;
        blen = ez_nal_unescape(tmp + j + 2, (size_t)(m - j - 2), b);
        free(tmp);
    }
    total = ez_model_get(EZ_P_ENTROPY) ? (size_t)hdr_bits : (size_t)((hdr_bits + 7) / 8 * 8);
    total += (size_t)ez_model_get(EZ_RES_DATA_BITS);
    if (total > alen * 8 || total > blen * 8)
        ok = 0;
    for (size_t bit = 0; ok && bit < total; bit++)
        if (ez_bit_at(a, bit) != ez_bit_at(b, bit))
            ok = 0;
    free(a);
    free(b);
    return ok;
}

static int cmd_decode(int argc, char **argv)
{
    const char *path = NULL, *dir = NULL;
    int quiet = 0, slices = 0, failed = 0, skipped = 0, pictures = 0, pic_mbs = 0, pic_size = 0, bad_pics = 0;
    long mbs = 0, bins = 0;
    uint8_t *data;
    size_t len, i = 0;

    for (int a = 0; a < argc; a++) {
        if (!strcmp(argv[a], "--out") && a + 1 < argc)
            dir = argv[++a];
        else if (!strcmp(argv[a], "--quiet"))
            quiet = 1;
        else if (argv[a][0] != '-' && !path)
            path = argv[a];
        else
            usage();
    }
    if (!path)
        usage();
    data = read_file(path, &len);
    if (!data)
        return 2;
    ez_model_init();

    while (i + 3 <= len) {
        size_t start, end, zeros_before = 0;
        int nal_type, ref_idc;
        uint8_t *rbsp;
        size_t rbsp_len;
        reader r;

        if (!(data[i] == 0 && data[i + 1] == 0 && data[i + 2] == 1)) {
            i++;
            continue;
        }
        start = i;
        while (start > 0 && data[start - 1] == 0 && zeros_before < 1) {
            start--;
            zeros_before++;
        }
        end = i + 3;
        while (end + 3 <= len && !(data[end] == 0 && data[end + 1] == 0 && (data[end + 2] == 1 ||
                                                                             (data[end + 2] == 0 && end + 3 < len && data[end + 3] == 1))))
            end++;
        if (end + 3 > len)
            end = len;
        nal_type = data[i + 3] & 31;
        ref_idc = (data[i + 3] >> 5) & 3;
        rbsp = (uint8_t*)malloc(end - i);
        rbsp_len = ez_nal_unescape(data + i + 4, end - i - 4, rbsp);
        r.d = rbsp;
        r.bits = rbsp_len * 8;
        r.pos = 0;
        r.err = 0;
        if (nal_type == 7) {
            parse_sps(&r);
        } else if (nal_type == 8) {
            parse_pps(&r);
        } else if (nal_type == 1 || nal_type == 5) {
            if (parse_slice_header(&r, nal_type, ref_idc)) {
                skipped++;
            } else {
                int status, first = ez_model_get(EZ_P_FIRST_MB);
                ez_model_buf_clear(EZ_BUF_NAL);
                for (size_t b = start; b < end; b++)
                    ez_model_buf_push_byte(EZ_BUF_NAL, data[b]);
                status = ez_model_decode();
                if (first == 0) {
                    if (pictures && pic_mbs != pic_size)
                        bad_pics++;
                    pictures++;
                    pic_mbs = 0;
                }
                pic_size = ez_model_get(EZ_P_PIC_SIZE);
                pic_mbs += ez_model_get(EZ_RES_MB_COUNT);
                mbs += ez_model_get(EZ_RES_MB_COUNT);
                bins += ez_model_get(EZ_RES_BINS);
                if (status == EZ_ST_OK && dir) {
                    char name[600];
                    snprintf(name, sizeof name, "%s/slice_%04d.nal", dir, slices);
                    ez_model_buf_save(EZ_BUF_NAL, name);
                    snprintf(name, sizeof name, "%s/slice_%04d.rec", dir, slices);
                    ez_model_buf_save(EZ_BUF_DEC, name);
                    snprintf(name, sizeof name, "%s/slice_%04d.params", dir, slices);
                    ez_model_save_params(name);
                }
                if (status == EZ_ST_OK && !reencode_matches(data + start, end - start)) {
                    failed++;
                    printf("%s: slice %d: re-encoded slice data differs\n", path, slices);
                } else if (status != EZ_ST_OK) {
                    failed++;
                    printf("%s: slice %d (type %d, first MB %d): status 0x%02x at MB %d\n", path, slices,
                           ez_model_get(EZ_P_SLICE_TYPE), first, status, ez_model_get(EZ_RES_ERR_MB));
                } else if (!quiet) {
                    printf("%s: slice %d type %d MBs %d..%d qp %d bins %d\n", path, slices,
                           ez_model_get(EZ_P_SLICE_TYPE), first, first + ez_model_get(EZ_RES_MB_COUNT) - 1,
                           ez_model_get(EZ_P_SLICE_QP), ez_model_get(EZ_RES_BINS));
                }
                slices++;
            }
        }
        free(rbsp);
        i = end;
    }
    if (pictures && pic_mbs != pic_size)
        bad_pics++;
    printf("%s: %d slices, %d pictures, %ld MBs, %ld bins, %d failed, %d incomplete pictures, %d slices "
           "not supported\n",
           path, slices, pictures, mbs, bins, failed, bad_pics, skipped);
    free(data);
    return failed || bad_pics ? 1 : 0;
}

/* ERROR CASES */

static int expect(const char *what, int got, int want, int *failed)
{
    if (got != want) {
        printf("errcheck: %s: status 0x%02x, 0x%02x expected\n", what, got, want);
        (*failed)++;
        return 0;
    }
    return 1;
}

static void base_slice(int type, uint32_t seed)
{
    ez_model_init();
    ez_model_set(EZ_P_ENTROPY, (int)(seed / 3) & 1);
    ez_model_set(EZ_P_SLICE_TYPE, type);
    ez_model_set(EZ_P_WIDTH, 5);
    ez_model_set(EZ_P_PIC_SIZE, 20);
    ez_model_set(EZ_P_FIRST_MB, 3);
    ez_model_set(EZ_P_NREF0, 2);
    ez_model_set(EZ_P_NREF1, 1);
    ez_model_set(EZ_G_CBP_PCT, 90);
    ez_model_set(EZ_G_PCM_PCT, 0);
    ez_model_set(EZ_G_SKIP_PCT, 0);
    ez_model_gen_slice((int)seed);
    ez_model_write_header();
    ez_model_encode();
}

static void nal_bytes(uint8_t **data, int *len)
{
    *len = ez_model_buf_len(EZ_BUF_NAL);
    *data = (uint8_t *)malloc((size_t)*len + 1);
    for (int i = 0; i < *len; i++)
        (*data)[i] = (uint8_t)ez_model_buf_byte(EZ_BUF_NAL, i);
}

static void load_nal(const uint8_t *data, int len)
{
    ez_model_buf_clear(EZ_BUF_NAL);
    for (int i = 0; i < len; i++)
        ez_model_buf_push_byte(EZ_BUF_NAL, data[i]);
}

/* header beat of record k with a field replaced */
static void patch_header(int k, int lo, int width, uint32_t value)
{
    uint32_t beat[4];
    int i = ez_model_rec_start(EZ_BUF_REC, k);
    ez_model_buf_beat(EZ_BUF_REC, i, beat);
    for (int b = 0; b < width; b++) {
        int bit = lo + b;
        beat[bit >> 5] &= ~(1u << (bit & 31));
        beat[bit >> 5] |= ((value >> b) & 1u) << (bit & 31);
    }
    ez_model_buf_set_beat(EZ_BUF_REC, i, beat);
}

/* INTERLACED ERROR CASES */

static void check_result(const char *what, int got, int want, int err_mb, int mb_count, int *cases, int *failed)
{
    (*cases)++;
    if (got != want || (want != EZ_ST_OK && want != EZ_ST_DESC_ERR && (ez_model_get(EZ_RES_ERR_MB) != err_mb ||
                                                                       ez_model_get(EZ_RES_MB_COUNT) != mb_count))) {
        printf("errcheck: %s: status 0x%02x err_mb %d mb_count %d, 0x%02x %d %d expected\n", what, got,
               ez_model_get(EZ_RES_ERR_MB), ez_model_get(EZ_RES_MB_COUNT), want, err_mb, mb_count);
        (*failed)++;
    }
}

/* an MBAFF P slice of 3 x 4 MBs from pair 1, every MB inter */
static void mbaff_slice(int entropy, uint32_t seed, int field_pct, int skip_pct)
{
    ez_model_init();
    ez_model_set(EZ_P_ENTROPY, entropy);
    ez_model_set(EZ_P_SLICE_TYPE, EZ_SLICE_P);
    ez_model_set(EZ_P_MBAFF, 1);
    ez_model_set(EZ_P_WIDTH, 3);
    ez_model_set(EZ_P_PIC_SIZE, 12);
    ez_model_set(EZ_P_FIRST_MB, 1);
    ez_model_set(EZ_P_NREF0, 1);
    ez_model_set(EZ_G_FIELD_PCT, field_pct);
    ez_model_set(EZ_G_SKIP_PCT, skip_pct);
    ez_model_set(EZ_G_INTRA_PCT, 0);
    ez_model_gen_slice((int)seed);
    ez_model_write_header();
}

static void patch_field(int k, int lo, int width, uint32_t value)
{
    uint32_t beat[4];
    int i = ez_model_rec_start(EZ_BUF_REC, k) + (lo >= 128 ? 1 : 0);
    ez_model_buf_beat(EZ_BUF_REC, i, beat);
    lo &= 127;
    for (int b = 0; b < width; b++) {
        int bit = lo + b;
        beat[bit >> 5] &= ~(1u << (bit & 31));
        beat[bit >> 5] |= ((value >> b) & 1u) << (bit & 31);
    }
    ez_model_buf_set_beat(EZ_BUF_REC, i, beat);
}

/* Decode the slice cut to every length. A failure in the bottom MB of a pair whose top is skipped must
   report the top MB and drop its record. Returns the number of cuts that failed in such a pair. */
static int cut_pairs(int *cases, int *failed)
{
    uint8_t *nal;
    int len, hits = 0, count = ez_model_get(EZ_RES_MB_COUNT), first = 2 * ez_model_get(EZ_P_FIRST_MB);
    int skipped[64];
    uint32_t beat[4];

    for (int k = 0; k < count && k < 64; k++) {
        ez_model_buf_beat(EZ_BUF_REC, ez_model_rec_start(EZ_BUF_REC, k), beat);
        skipped[k] = (beat[0] >> 24) & 1;
    }
    nal_bytes(&nal, &len);
    for (int cut = 6; cut < len; cut++) {
        int st, err, k;
        load_nal(nal, cut);
        st = ez_model_decode();
        err = ez_model_get(EZ_RES_ERR_MB) - first;
        if (st == EZ_ST_OK || err < 0 || err >= count || err >= 64)
            continue;
        k = err & ~1;
        if (!skipped[k] || skipped[k + 1])
            continue;
        (*cases)++;
        if (err != k || ez_model_get(EZ_RES_MB_COUNT) != k) {
            printf("errcheck: cut pair: err_mb %d after %d records, top MB %d\n", err + first,
                   ez_model_get(EZ_RES_MB_COUNT), k + first);
            (*failed)++;
        }
        hits++;
    }
    free(nal);
    return hits;
}

/* Decode the slice to memory with every out_cap up to its records and trailer. An overflow in the bottom MB
   of a pair whose top is skipped must report the top MB and drop its record, also where the record fits.
   Returns the number of such overflows with room for the top record. */
static int cap_pairs(int *cases, int *failed)
{
    int count = ez_model_get(EZ_RES_MB_COUNT), first = 2 * ez_model_get(EZ_P_FIRST_MB);
    int beats = ez_model_buf_len(EZ_BUF_REC), hits = 0;
    int skipped[64];
    uint32_t beat[4], want[4];

    for (int k = 0; k < count && k < 64; k++) {
        ez_model_buf_beat(EZ_BUF_REC, ez_model_rec_start(EZ_BUF_REC, k), beat);
        skipped[k] = (beat[0] >> 24) & 1;
    }
    ez_model_set(EZ_P_STREAM, 0);
    for (int cap = 16; cap <= 16 * (beats + 1); cap += 16) {
        int st, err, k, keep, bad;
        ez_model_set(EZ_P_OUT_CAP, cap);
        st = ez_model_decode();
        err = ez_model_get(EZ_RES_ERR_MB) - first;
        if (st != EZ_ST_DEC_OUT_OVERFLOW || err < 0 || err + 1 >= count || err >= 64)
            continue;
        k = err & ~1;
        if (!skipped[k])
            continue;
        (*cases)++;
        keep = ez_model_rec_start(EZ_BUF_REC, k);
        bad = err != k || ez_model_get(EZ_RES_MB_COUNT) != k || ez_model_get(EZ_RES_OUT_BYTES) != 16 * (keep + 1) ||
              ez_model_buf_len(EZ_BUF_DEC) != keep + 1;
        for (int i = 0; i < keep && !bad; i++) {
            ez_model_buf_beat(EZ_BUF_DEC, i, beat);
            ez_model_buf_beat(EZ_BUF_REC, i, want);
            bad = memcmp(beat, want, sizeof beat) != 0;
        }
        if (bad) {
            printf("errcheck: out_cap %d: err_mb %d after %d records, %d bytes, top MB %d below %d bytes\n", cap,
                   err + first, ez_model_get(EZ_RES_MB_COUNT), ez_model_get(EZ_RES_OUT_BYTES), k + first,
                   16 * (keep + 1));
            (*failed)++;
        }
        if (cap >= 16 * (ez_model_rec_start(EZ_BUF_REC, k + 1) + 1))
            hits++;
    }
    ez_model_set(EZ_P_OUT_CAP, -1);
    return hits;
}

/* beat index of the first block beat of category cat in the records of an I slice without I_PCM, or -1 */
static int find_block(int cat, int wide)
{
    uint32_t beat[4];
    int start;

    for (int k = 0; (start = ez_model_rec_start(EZ_BUF_REC, k)) >= 0; k++) {
        int pos = start + 1, blocks;
        ez_model_buf_beat(EZ_BUF_REC, start, beat);
        blocks = (int)((beat[1] >> 16) & 63);
        ez_model_buf_beat(EZ_BUF_REC, pos, beat);
        if (blocks && beat[3] >> 28 == 2)
            pos++;
        for (int b = 0; b < blocks; b++) {
            int count = 0;
            ez_model_buf_beat(EZ_BUF_REC, pos, beat);
            if ((int)(beat[2] & 15) == cat)
                return pos;
            for (int w = 0; w < 2; w++)
                for (uint32_t v = beat[w]; v; v &= v - 1)
                    count++;
            pos += 1 + (count + (wide ? 3 : 7)) / (wide ? 4 : 8);
        }
    }
    return -1;
}

/* level 0 of the block beat at pos: read it, or write it when set is nonzero */
static int32_t block_level(int pos, int wide, int set, int32_t value)
{
    uint32_t beat[4];
    ez_model_buf_beat(EZ_BUF_REC, pos + 1, beat);
    if (set) {
        beat[0] = wide ? (uint32_t)value : (beat[0] & 0xffff0000u) | ((uint32_t)value & 0xffffu);
        ez_model_buf_set_beat(EZ_BUF_REC, pos + 1, beat);
    }
    return wide ? (int32_t)beat[0] : (int16_t)(beat[0] & 0xffff);
}

/* an I slice of 4:2:0 (chroma 1), 4:2:2 or 4:4:4 at the given depths, every MB with blocks */
static void high_records(int chroma, int luma_depth, int chroma_depth, int pcm_pct, uint32_t seed)
{
    ez_model_init();
    ez_model_set(EZ_P_CHROMA, chroma);
    ez_model_set(EZ_P_DEPTH_LUMA, luma_depth);
    ez_model_set(EZ_P_DEPTH_CHROMA, chroma_depth);
    ez_model_set(EZ_G_HEAVY, 1);
    ez_model_set(EZ_G_I16_PCT, 0);
    ez_model_set(EZ_G_T8X8_PCT, 0);
    ez_model_set(EZ_G_PCM_PCT, pcm_pct);
    ez_model_gen_slice((int)seed);
    ez_model_write_header();
}

/* record and decode errors of 4:2:2 and 4:4:4 at depths above 8 */
static void errcheck_high(int *cases, int *failed)
{
    uint32_t beat[4];
    int pos, wide = 1;

    /* levels against the depth of their component: luma 9 bits, chroma 8 bits, wide records */
    high_records(2, 1, 0, 0, 11);
    pos = find_block(EZ_CAT_LUMA_4X4, wide);
    block_level(pos, wide, 1, 65535);
    check_result("luma level 2^16 - 1 at 9 bits", ez_model_check_records(), EZ_ST_OK, 0, 0, cases, failed);
    block_level(pos, wide, 1, -65536);
    check_result("luma level -2^16 at 9 bits", ez_model_check_records(), EZ_ST_OK, 0, 0, cases, failed);
    block_level(pos, wide, 1, 65536);
    check_result("luma level 2^16 at 9 bits", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases, failed);
    block_level(pos, wide, 1, 65535);
    pos = find_block(EZ_CAT_CHROMA_DC, wide);
    block_level(pos, wide, 1, -32769);
    check_result("chroma level -2^15 - 1 at 8 bits", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases,
                 failed);
    block_level(pos, wide, 1, -32768);
    check_result("chroma level -2^15 at 8 bits", ez_model_check_records(), EZ_ST_OK, 0, 0, cases, failed);

    /* the decoder holds levels to the depth: the same slice coded with a luma level of 2^16 - 1 */
    (*cases)++;
    if (expect("encode of levels at 9 bits", ez_model_encode(), EZ_ST_OK, failed)) {
        ez_model_set(EZ_P_DEPTH_LUMA, 0);
        ez_model_set(EZ_P_DEPTH_CHROMA, 0);
        (*cases)++;
        expect("decode of a luma level of 2^16 - 1 at 8 bits", ez_model_decode(), EZ_ST_DEC_SYNTAX, failed);
        ez_model_set(EZ_P_DEPTH_LUMA, 1);
        (*cases)++;
        expect("decode of it at 9 bits", ez_model_decode(), EZ_ST_OK, failed);
    }

    /* mb_qp_delta from -(26 + QpBdOffsetY / 2) to 25 + QpBdOffsetY / 2 */
    high_records(3, 2, 2, 0, 12);
    patch_header(0, 32, 7, 31);
    check_result("mb_qp_delta 31 at 10 bits", ez_model_check_records(), EZ_ST_OK, 0, 0, cases, failed);
    patch_header(0, 32, 7, (uint32_t)-32);
    check_result("mb_qp_delta -32 at 10 bits", ez_model_check_records(), EZ_ST_OK, 0, 0, cases, failed);
    patch_header(0, 32, 7, (uint32_t)-33);
    check_result("mb_qp_delta -33 at 10 bits", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases, failed);
    patch_header(0, 32, 7, 32);
    check_result("mb_qp_delta 32 at 10 bits", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases, failed);
    patch_header(0, 32, 7, 31);
    (*cases)++;
    if (expect("encode of mb_qp_delta 31 at 10 bits", ez_model_encode(), EZ_ST_OK, failed)) {
        ez_model_set(EZ_P_DEPTH_LUMA, 1);
        (*cases)++;
        expect("decode of mb_qp_delta 31 at 9 bits", ez_model_decode(), EZ_ST_DEC_SYNTAX, failed);
    }

    /* categories and indices the format does not code */
    high_records(1, 0, 0, 0, 13);
    pos = find_block(EZ_CAT_LUMA_4X4, 0);
    ez_model_buf_beat(EZ_BUF_REC, pos, beat);
    beat[2] = (beat[2] & ~15u) | EZ_CAT_CB_4X4;
    ez_model_buf_set_beat(EZ_BUF_REC, pos, beat);
    check_result("category 8 in 4:2:0", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases, failed);
    high_records(1, 0, 0, 0, 13);
    pos = find_block(EZ_CAT_CHROMA_AC, 0);
    ez_model_buf_beat(EZ_BUF_REC, pos, beat);
    beat[2] = (beat[2] & ~0xf0u) | (8u << 4);
    ez_model_buf_set_beat(EZ_BUF_REC, pos, beat);
    check_result("chroma AC index 8 in 4:2:0", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases, failed);
    for (int chroma = 1; chroma <= 2; chroma++) {
        /* a chroma DC coefficient moved to the top bit of an 8-coefficient block */
        high_records(chroma, 0, 0, 0, 14);
        pos = find_block(EZ_CAT_CHROMA_DC, 0);
        ez_model_buf_beat(EZ_BUF_REC, pos, beat);
        if (!(beat[0] & 0x80u) && (beat[0] & 0x7fu)) {
            beat[0] = (beat[0] & (beat[0] - 1)) | 0x80u;
            ez_model_buf_set_beat(EZ_BUF_REC, pos, beat);
        }
        check_result(chroma == 1 ? "chroma DC coefficient 7 in 4:2:0" : "chroma DC coefficient 7 in 4:2:2",
                     ez_model_check_records(), chroma == 1 ? EZ_ST_ENC_RECORD : EZ_ST_OK, 0, 0, cases, failed);
    }
    high_records(3, 0, 0, 0, 15);
    pos = find_block(EZ_CAT_CB_4X4, 0);
    ez_model_buf_beat(EZ_BUF_REC, pos, beat);
    beat[2] = (beat[2] & ~15u) | EZ_CAT_CHROMA_AC;
    ez_model_buf_set_beat(EZ_BUF_REC, pos, beat);
    check_result("category 4 in 4:4:4", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases, failed);

    /* PCM samples below 2^BitDepth: the first Cb sample of a 4:4:4 MB, chroma 10 bits, in wide beat 32 */
    high_records(3, 0, 2, 100, 16);
    pos = ez_model_rec_start(EZ_BUF_REC, 0) + 1 + 32;
    ez_model_buf_beat(EZ_BUF_REC, pos, beat);
    beat[0] = (beat[0] & 0xffff0000u) | 1023u;
    ez_model_buf_set_beat(EZ_BUF_REC, pos, beat);
    check_result("Cb sample 1023 at 10 bits", ez_model_check_records(), EZ_ST_OK, 0, 0, cases, failed);
    beat[0] = (beat[0] & 0xffff0000u) | 1024u;
    ez_model_buf_set_beat(EZ_BUF_REC, pos, beat);
    check_result("Cb sample 1024 at 10 bits", ez_model_check_records(), EZ_ST_ENC_RECORD, 0, 0, cases, failed);
    ez_model_buf_truncate(EZ_BUF_REC, pos);
    check_result("a wide 4:4:4 PCM MB cut at 32 beats", ez_model_check_records(), EZ_ST_ENC_SHORT, 0, 0, cases,
                 failed);
}

/* descriptor fields of 4:2:2, 4:4:4 and the bit depths */
static void errcheck_formats(int *cases, int *failed)
{
    uint32_t desc[EZ_MODEL_DESC_WORDS];

    for (int d = 0; d < 2; d++) {
        ez_model_init();
        ez_model_set(EZ_P_HDR_BITS, 8);
        for (int chroma = 0; chroma < 4; chroma++) {
            ez_model_set(EZ_P_CHROMA, chroma);
            check_result("chroma format", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        }

        ez_model_set(EZ_P_CHROMA, 1);
        ez_model_set(EZ_P_DEPTH_CHROMA, 2);
        check_result("chroma depth 10", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        ez_model_set(EZ_P_CHROMA, 0);
        check_result("chroma depth 10 in 4:0:0", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        ez_model_set(EZ_P_DEPTH_CHROMA, 7);
        check_result("chroma depth 15 in 4:0:0", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases,
                     failed);
        ez_model_set(EZ_P_DEPTH_CHROMA, 0);
        ez_model_set(EZ_P_CHROMA, 3);
        ez_model_set(EZ_P_DEPTH_LUMA, 6);
        check_result("luma depth 14", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        ez_model_set(EZ_P_DEPTH_LUMA, 7);
        check_result("luma depth 15", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_DEPTH_LUMA, 6);
        ez_model_set(EZ_P_DEPTH_CHROMA, 7);
        check_result("chroma depth 15", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_DEPTH_CHROMA, 6);

        /* SliceQPY from -QpBdOffsetY to 51 */
        ez_model_set(EZ_P_SLICE_QP, -36);
        check_result("SliceQPY -36 at 14 bits", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        ez_model_set(EZ_P_SLICE_QP, -37);
        check_result("SliceQPY -37 at 14 bits", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases,
                     failed);
        ez_model_set(EZ_P_SLICE_QP, 52);
        check_result("SliceQPY 52", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_DEPTH_LUMA, 1);
        ez_model_set(EZ_P_SLICE_QP, -7);
        check_result("SliceQPY -7 at 9 bits", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases,
                     failed);
        ez_model_set(EZ_P_DEPTH_LUMA, 0);
        ez_model_set(EZ_P_DEPTH_CHROMA, 0);
        ez_model_set(EZ_P_CHROMA, 1);
        ez_model_set(EZ_P_SLICE_QP, -1);
        check_result("SliceQPY -1 at 8 bits", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases,
                     failed);
        ez_model_set(EZ_P_SLICE_QP, 51);
        check_result("SliceQPY 51", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
    }

    /* rate query lanes of the 8x8 coded_block_flag contexts and of end_of_slice_flag */
    ez_model_init();
    ez_model_set(EZ_P_CHROMA, 3);
    ez_model_gen_slice(3);
    ez_model_write_header();
    (*cases)++;
    if (ez_model_encode() != EZ_ST_OK || ez_model_rate_query(EZ_PATH_ENC, 0, 276, 1) != 0) {
        printf("errcheck: rate query of ctxIdx 276 after a 4:4:4 MB is not 0\n");
        (*failed)++;
    }
    for (int c = 1012; c < 1024; c++) {
        int state = ez_model_ctx_state(EZ_PATH_ENC, -1, c);
        (*cases)++;
        if (state != ez_model_ctx_init_value(EZ_SLICE_I, 0, 26, c) ||
            ez_model_rate_query(EZ_PATH_ENC, -1, c, 1) != ez_model_rate_cost(state, 1)) {
            printf("errcheck: rate query of ctxIdx %d after initialization is wrong\n", c);
            (*failed)++;
        }
    }

    /* descriptor fields in and out */
    ez_model_init();
    ez_model_set(EZ_P_CHROMA, 2);
    ez_model_set(EZ_P_DEPTH_LUMA, 5);
    ez_model_set(EZ_P_DEPTH_CHROMA, 3);
    ez_model_set(EZ_P_SLICE_QP, -30);
    ez_model_get_desc(desc);
    (*cases)++;
    if ((desc[0] >> 6 & 63) != (uint32_t)(-30 & 63) || (desc[1] >> 16 & 1) != 1 || (desc[1] >> 10 & 7) != 5 ||
        (desc[1] >> 13 & 7) != 3 || (desc[0] >> 12 & 3) != 2) {
        printf("errcheck: descriptor fields of 4:2:2 at depths 13 and 11 misplaced\n");
        (*failed)++;
    }
    ez_model_init();
    (*cases)++;
    if (ez_model_set_desc(desc) != EZ_ST_OK || ez_model_get(EZ_P_SLICE_QP) != -30 ||
        ez_model_get(EZ_P_CHROMA) != 2 || ez_model_get(EZ_P_DEPTH_LUMA) != 5 || ez_model_get(EZ_P_DEPTH_CHROMA) != 3) {
        printf("errcheck: descriptor fields of 4:2:2 at depths 13 and 11 read back wrong\n");
        (*failed)++;
    }
}

static void errcheck_interlaced(int *cases, int *failed)
{
    int count, hits = 0, cap_hits = 0, start;

    /* descriptors */
    for (int d = 0; d < 2; d++) {
        ez_model_init();
        ez_model_set(EZ_P_HDR_BITS, 8);
        ez_model_set(EZ_P_WIDTH, 3);
        ez_model_set(EZ_P_PIC_SIZE, 12);
        ez_model_set(EZ_P_FIELD_PIC, 1);
        ez_model_set(EZ_P_MBAFF, 1);
        check_result("field and MBAFF", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_FIELD_PIC, 0);
        ez_model_set(EZ_P_PIC_SIZE, 9);
        check_result("MBAFF, odd rows", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_PIC_SIZE, 12);
        ez_model_set(EZ_P_FIRST_MB, 6);
        check_result("MBAFF, first pair", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_FIRST_MB, 5);
        check_result("MBAFF, last pair", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        ez_model_set(EZ_P_DIRECT8X8, 0);
        check_result("MBAFF, direct_8x8_inference_flag 0", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0,
                     cases, failed);
        ez_model_set(EZ_P_MBAFF, 0);
        ez_model_set(EZ_P_FIELD_PIC, 1);
        check_result("field, direct_8x8_inference_flag 0", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0,
                     cases, failed);
        ez_model_set(EZ_P_DIRECT8X8, 1);
        ez_model_set(EZ_P_NREF1, 31);
        check_result("field, 32 references", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        ez_model_set(EZ_P_FIELD_PIC, 0);
        check_result("frame, 32 references", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_NREF1, 0);
        ez_model_set(EZ_P_NREF0, 16);
        check_result("frame, 17 references", ez_model_desc_check(d, 1, 0), EZ_ST_DESC_ERR, 0, 0, cases, failed);
        ez_model_set(EZ_P_NREF0, 0);

        /* cabac_init_idc 3 */
        ez_model_set(EZ_P_INIT_IDC, 3);
        for (int type = 0; type < 3; type++) {
            ez_model_set(EZ_P_SLICE_TYPE, type);
            ez_model_set(EZ_P_ENTROPY, 0);
            check_result("CABAC, cabac_init_idc 3", ez_model_desc_check(d, 1, 0),
                         type == EZ_SLICE_I ? EZ_ST_OK : EZ_ST_DESC_ERR, 0, 0, cases, failed);
            ez_model_set(EZ_P_ENTROPY, 1);
            check_result("CAVLC, cabac_init_idc 3", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
        }
        ez_model_set(EZ_P_ENTROPY, 0);
        ez_model_set(EZ_P_SLICE_TYPE, EZ_SLICE_P);
        ez_model_set(EZ_P_INIT_IDC, 2);
        check_result("CABAC P, cabac_init_idc 2", ez_model_desc_check(d, 1, 0), EZ_ST_OK, 0, 0, cases, failed);
    }

    for (int entropy = 0; entropy < 2; entropy++) {
        for (uint32_t seed = 1; seed <= 8; seed++) {
            /* the flag outside MBAFF */
            base_slice(EZ_SLICE_P, seed);
            patch_field(1, 54, 1, 1);
            check_result("flag outside MBAFF", ez_model_check_records(), EZ_ST_ENC_RECORD, 4, 1, cases, failed);
            ez_model_set(EZ_P_FIELD_PIC, 1);
            check_result("flag in a field", ez_model_encode(), EZ_ST_ENC_RECORD, 4, 1, cases, failed);

            /* the flags of a pair differ, and a cut pair */
            mbaff_slice(entropy, seed, 50, 0);
            count = ez_model_get(EZ_RES_MB_COUNT);
            check_result("MBAFF slice", ez_model_encode(), EZ_ST_OK, 0, 0, cases, failed);
            {
                uint32_t beat[4];
                ez_model_buf_beat(EZ_BUF_REC, ez_model_rec_start(EZ_BUF_REC, 2), beat);
                patch_field(3, 54, 1, ((beat[1] >> 22) & 1) ^ 1);
            }
            check_result("pair flags differ", ez_model_encode(), EZ_ST_ENC_RECORD, 5, 3, cases, failed);
            mbaff_slice(entropy, seed, 50, 0);
            ez_model_buf_truncate(EZ_BUF_REC, ez_model_rec_start(EZ_BUF_REC, count - 1));
            check_result("records end after a top MB", ez_model_encode(), EZ_ST_ENC_RECORD, 2 + count - 2, count - 2,
                         cases, failed);

            /* ref_idx against the MB's range: 1 for a frame MB, 3 for a field MB */
            for (int field = 0; field < 2; field++) {
                uint32_t beat[4];
                mbaff_slice(entropy, seed, 100 * field, 0);

                /* P_8x8ref0 codes no ref_idx */
                ez_model_buf_beat(EZ_BUF_REC, 0, beat);
                if (((beat[0] >> 18) & 63) == 4)
                    continue;
                patch_field(0, 128 + 16, 5, 1 + 2 * field);
                check_result("ref_idx at the range", ez_model_encode(), EZ_ST_OK, 0, 0, cases, failed);
                patch_field(0, 128 + 16, 5, 2 + 2 * field);
                check_result("ref_idx above the range", ez_model_encode(), EZ_ST_ENC_RECORD, 2, 0, cases, failed);

                /* the decoder: a slice coded with more references */
                mbaff_slice(entropy, seed, 100 * field, 0);
                ez_model_set(EZ_P_NREF0, 3);
                ez_model_write_header();
                patch_field(0, 128 + 16, 5, 3 + 4 * field);
                if (ez_model_encode() == EZ_ST_OK) {
                    ez_model_set(EZ_P_NREF0, entropy && !field ? 2 : 1);
                    check_result("decoded ref_idx above the range", ez_model_decode(), EZ_ST_DEC_SYNTAX, 2, 0,
                                 cases, failed);
                }
            }

            /* a pair of skipped MBs with a flag other than the inferred one */
            mbaff_slice(entropy, seed, 0, 100);
            check_result("skipped pairs", ez_model_encode(), EZ_ST_OK, 0, 0, cases, failed);
            patch_field(0, 54, 1, 1);
            patch_field(1, 54, 1, 1);
            check_result("skipped pair not inferred", ez_model_encode(), EZ_ST_ENC_RECORD, 3, 1, cases, failed);

            /* the decoder drops a held top MB when the bottom fails */
            mbaff_slice(entropy, seed, 50, 50);
            if (ez_model_encode() == EZ_ST_OK)
                cap_hits += cap_pairs(cases, failed);
            if (ez_model_encode() == EZ_ST_OK)
                hits += cut_pairs(cases, failed);
        }
    }
    if (hits == 0) {
        printf("errcheck: no cut fell in a pair with a skipped top MB\n");
        (*failed)++;
    }
    if (cap_hits == 0) {
        printf("errcheck: no out_cap left room for a held top MB but not its bottom MB\n");
        (*failed)++;
    }

    /* CAVLC data that ends after a top MB, coded and skipped */
    for (int skip = 0; skip < 2; skip++) {
        ez_slice s;
        ez_mb *mbs = NULL;
        ez_bitw w;
        ez_slice_result res;
        ez_beats rec = {0, 0, 0};
        int n, err;
        uint8_t *nal;
        size_t nal_len;

        mbaff_slice(1, 11, 50, 0);
        memset(&s, 0, sizeof s);
        s.entropy = 1;
        s.slice_type = EZ_SLICE_P;
        s.slice_qp = 26;
        s.chroma = 1;
        s.direct8x8 = 1;
        s.nref[0] = 1;
        s.mbaff = 1;
        s.width = 3;
        s.pic_size = 12;
        s.first_mb = 1;
        for (int i = 0; i < ez_model_buf_len(EZ_BUF_REC); i++) {
            uint32_t beat[4];
            ez_model_buf_beat(EZ_BUF_REC, i, beat);
            ez_beats_push(&rec, beat);
        }
        ez_rec_parse(&s, &rec, &mbs, &n, &err, NULL);
        mbs[2].skip = skip;
        ez_bw_init(&w);
        ez_write_slice_header(&s, &w);
        start = (int)w.bits;
        ez_cavlc_encode_slice_data(&s, mbs, 3, 1, &w, &res, NULL, NULL);
        nal_len = ez_nal_wrap(2, 1, 0, w.data, w.bits / 8, &nal);
        load_nal(nal, (int)nal_len);
        ez_model_set(EZ_P_HDR_BITS, start);
        check_result(skip ? "CAVLC data ends after a skipped top MB" : "CAVLC data ends after a top MB",
                     ez_model_decode(), EZ_ST_DEC_SYNTAX, skip ? 4 : 5, skip ? 2 : 3, cases, failed);
        free(nal);
        free(mbs);
        ez_bw_free(&w);
        ez_beats_free(&rec);
    }
}

/* ENCODED BYTES */

static int same_nal(const uint8_t *nal, int len)
{
    if (ez_model_buf_len(EZ_BUF_NAL) != len)
        return 0;
    for (int i = 0; i < len; i++)
        if (ez_model_buf_byte(EZ_BUF_NAL, i) != nal[i])
            return 0;
    return 1;
}

/* An uncoded field set in range must leave the NAL unit as it was */
static void check_ignored(const char *what, const uint8_t *nal, int len, int *cases, int *failed)
{
    check_result(what, ez_model_encode(), EZ_ST_OK, 0, 0, cases, failed);
    if (ez_model_get(EZ_RES_STATUS) == EZ_ST_OK && !same_nal(nal, len)) {
        printf("errcheck: %s: the NAL unit changes\n", what);
        (*failed)++;
    }
}

/* mb_type of a skipped MB and mb_qp_delta of an MB that codes none, in and out of range. The slice
   starts at MB 3. */
static void uncoded_ranges(int type, uint32_t seed, int *cases, int *failed)
{
    int max = type == EZ_SLICE_P ? 30 : 48;
    int cabac_p = type == EZ_SLICE_P && !ez_model_get(EZ_P_ENTROPY);
    uint8_t *nal;
    int len;

    /* every MB skipped */
    ez_model_set(EZ_G_SKIP_PCT, 100);
    ez_model_gen_slice((int)seed);
    ez_model_encode();
    nal_bytes(&nal, &len);
    patch_header(0, 18, 6, (uint32_t)max);
    check_ignored("skipped mb_type at the range", nal, len, cases, failed);
    patch_header(0, 18, 6, (uint32_t)max + 1);
    check_result("skipped mb_type above the range", ez_model_encode(), EZ_ST_ENC_RECORD, 3, 0, cases, failed);
    patch_header(0, 18, 6, 4);
    if (cabac_p)
        check_result("skipped mb_type 4 in CABAC P", ez_model_encode(), EZ_ST_ENC_RECORD, 3, 0, cases, failed);
    else
        check_ignored("skipped mb_type 4", nal, len, cases, failed);
    patch_header(0, 18, 6, 0);
    patch_header(0, 32, 7, 25);
    check_ignored("skipped mb_qp_delta 25", nal, len, cases, failed);
    patch_header(0, 32, 7, 0x66);
    check_ignored("skipped mb_qp_delta -26", nal, len, cases, failed);
    patch_header(0, 32, 7, 26);
    check_result("skipped mb_qp_delta 26", ez_model_encode(), EZ_ST_ENC_RECORD, 3, 0, cases, failed);
    patch_header(0, 32, 7, 0x65);
    check_result("skipped mb_qp_delta -27", ez_model_encode(), EZ_ST_ENC_RECORD, 3, 0, cases, failed);
    free(nal);

    /* inter MBs of 4:0:0 with no coded_block_pattern bit set */
    ez_model_set(EZ_P_CHROMA, 0);
    ez_model_set(EZ_G_SKIP_PCT, 0);
    ez_model_set(EZ_G_INTRA_PCT, 0);
    ez_model_set(EZ_G_CBP_PCT, 0);
    ez_model_gen_slice((int)seed);
    ez_model_write_header();
    ez_model_encode();
    nal_bytes(&nal, &len);
    patch_header(0, 32, 7, 25);
    check_ignored("uncoded mb_qp_delta 25", nal, len, cases, failed);
    patch_header(0, 32, 7, 0x40);
    check_result("uncoded mb_qp_delta -64", ez_model_encode(), EZ_ST_ENC_RECORD, 3, 0, cases, failed);
    patch_header(0, 32, 7, 0x3f);
    check_result("uncoded mb_qp_delta 63", ez_model_encode(), EZ_ST_ENC_RECORD, 3, 0, cases, failed);
    free(nal);
}

static int cmd_errcheck(void)
{
    int failed = 0, cases = 0, len, st;
    uint8_t *nal;

    for (uint32_t seed = 1; seed <= 20; seed++) {
        int type = (int)(seed % 3), count;

        base_slice(type, seed);
        count = ez_model_get(EZ_RES_MB_COUNT);
        nal_bytes(&nal, &len);

        /* truncation keeps the records of the MBs decoded whole */
        load_nal(nal, len / 2);
        st = ez_model_decode();
        cases++;

        /* CAVLC takes the last one bit left for the stop bit, so a cut can also end in a syntax error */
        if (ez_model_get(EZ_P_ENTROPY) && st == EZ_ST_DEC_SYNTAX)
            st = EZ_ST_DEC_TRUNC;
        if (expect("truncated slice", st, EZ_ST_DEC_TRUNC, &failed)) {
            int k = ez_model_get(EZ_RES_MB_COUNT);
            if (ez_model_get(EZ_RES_ERR_MB) != 3 + k || k >= count) {
                printf("errcheck: truncated slice: err_mb %d after %d MBs\n", ez_model_get(EZ_RES_ERR_MB), k);
                failed++;
            }
        }

        load_nal(nal, len);
        ez_model_buf_set_byte(EZ_BUF_NAL, 2, 2);
        cases++;
        expect("bad start code", ez_model_decode(), EZ_ST_DEC_START_CODE, &failed);
        load_nal(nal + 1, len - 1);
        cases++;
        expect("one zero before 01", ez_model_decode(), EZ_ST_DEC_START_CODE, &failed);
        load_nal(nal, len);
        ez_model_buf_set_byte(EZ_BUF_NAL, 3, nal[3] | 0x80);
        cases++;
        expect("forbidden_zero_bit", ez_model_decode(), EZ_ST_DEC_NAL_HDR, &failed);
        ez_model_buf_set_byte(EZ_BUF_NAL, 3, (nal[3] & 0xe0) | 7);
        cases++;
        expect("nal_unit_type 7", ez_model_decode(), EZ_ST_DEC_NAL_HDR, &failed);

        /* a zero cabac_alignment_one_bit */
        if ((ez_model_get(EZ_P_HDR_BITS) & 7) && !ez_model_get(EZ_P_ENTROPY)) {
            int hb = ez_model_get(EZ_P_HDR_BITS);
            uint8_t *rbsp = (uint8_t *)malloc((size_t)len), *w;
            size_t rl = ez_nal_unescape(nal + 4, (size_t)len - 4, rbsp);
            size_t wl;
            rbsp[hb / 8] &= (uint8_t)~(0x80 >> (hb & 7));
            wl = ez_nal_wrap(nal[3] >> 5, nal[3] & 31, 0, rbsp, rl, &w);
            load_nal(w, (int)wl);
            cases++;
            st = ez_model_decode();
            if (expect("zero alignment bit", st, EZ_ST_DEC_SYNTAX, &failed) && ez_model_get(EZ_RES_ERR_MB) != 3) {
                printf("errcheck: zero alignment bit: err_mb %d\n", ez_model_get(EZ_RES_ERR_MB));
                failed++;
            }
            free(w);
            free(rbsp);
        }

        /* the slice runs past the last MB of a smaller picture */
        load_nal(nal, len);
        ez_model_set(EZ_P_PIC_SIZE, 3 + count - 1);
        cases++;
        st = ez_model_decode();
        if (count > 1 && expect("overrun", st, EZ_ST_DEC_OVERRUN, &failed) &&
            (ez_model_get(EZ_RES_ERR_MB) != 3 + count - 1 || ez_model_get(EZ_RES_MB_COUNT) != count - 1)) {
            printf("errcheck: overrun: err_mb %d, %d MBs\n", ez_model_get(EZ_RES_ERR_MB), ez_model_get(EZ_RES_MB_COUNT));
            failed++;
        }
        ez_model_set(EZ_P_PIC_SIZE, 20);

        /* records that do not fit in out_cap */
        ez_model_set(EZ_P_STREAM, 0);
        ez_model_set(EZ_P_OUT_CAP, 16 * (ez_model_buf_len(EZ_BUF_REC) / 2));
        cases++;
        expect("out_cap", ez_model_decode(), EZ_ST_DEC_OUT_OVERFLOW, &failed);
        ez_model_set(EZ_P_OUT_CAP, -1);
        cases++;
        expect("decode of the whole slice", ez_model_decode(), EZ_ST_OK, &failed);

        ez_model_set(EZ_P_WIDTH, 0);
        cases++;
        expect("descriptor", ez_model_decode(), EZ_ST_DESC_ERR, &failed);
        ez_model_set(EZ_P_WIDTH, 5);

        /* encode side */
        cases++;
        expect("encode", ez_model_encode(), EZ_ST_OK, &failed);
        ez_model_set(EZ_P_OUT_CAP, len / 2);
        cases++;
        expect("encode out_cap", ez_model_encode(), EZ_ST_ENC_OVERFLOW, &failed);
        ez_model_set(EZ_P_OUT_CAP, -1);

        base_slice(type, seed);
        ez_model_buf_truncate(EZ_BUF_REC, ez_model_buf_len(EZ_BUF_REC) - 1);
        cases++;

        /* a last record of one beat leaves whole records behind */
        expect("records cut", ez_model_check_records(),
               ez_model_rec_start(EZ_BUF_REC, count - 1) < 0 ? EZ_ST_OK : EZ_ST_ENC_SHORT,
               &failed);
        ez_model_buf_clear(EZ_BUF_REC);
        cases++;
        expect("no records", ez_model_encode(), EZ_ST_ENC_SHORT, &failed);

        base_slice(type, seed);
        patch_header(1, 0, 18, 0);
        cases++;
        st = ez_model_encode();
        if (expect("MB address", st, EZ_ST_ENC_RECORD, &failed) && ez_model_get(EZ_RES_ERR_MB) != 4) {
            printf("errcheck: MB address: err_mb %d\n", ez_model_get(EZ_RES_ERR_MB));
            failed++;
        }
        base_slice(type, seed);
        patch_header(0, 18, 6, 49);
        cases++;
        expect("mb_type", ez_model_encode(), EZ_ST_ENC_RECORD, &failed);
        if (type == EZ_SLICE_I) {
            base_slice(type, seed);
            patch_header(0, 24, 1, 1);
            cases++;
            expect("skip in I", ez_model_encode(), EZ_ST_ENC_RECORD, &failed);
        } else {
            uncoded_ranges(type, seed, &cases, &failed);
        }
        free(nal);
    }
    errcheck_interlaced(&cases, &failed);
    errcheck_formats(&cases, &failed);
    errcheck_high(&cases, &failed);
    printf("errcheck: %d cases, %d failed\n", cases, failed);
    return failed ? 1 : 0;
}

/* CORRUPTED STREAMS */

/* Decode cut and corrupted slices: the decoder must end, and its records must be valid records. */
static int cmd_fuzz(int argc, char **argv)
{
    int seeds = 500, failed = 0, interlaced = 0, high = 0;
    int by_status[256];

    memset(by_status, 0, sizeof by_status);
    for (int i = 0; i < argc; i++) {
        if (!strcmp(argv[i], "--seeds") && i + 1 < argc)
            seeds = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--interlaced") && i + 1 < argc)
            interlaced = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--high") && i + 1 < argc)
            high = atoi(argv[++i]);
        else
            usage();
    }
    for (int seed = 1; seed <= seeds; seed++) {
        uint32_t r = mix((uint32_t)seed * 7919u);
        uint8_t *nal;
        int len, st, n, records;
        uint32_t beat[4];

        ez_model_init();
        random_slice((uint32_t)seed, 1);
        if (interlaced)
            interlace_slice((uint32_t)seed, interlaced);
        if (high)
            high_slice((uint32_t)seed, high);
        ez_model_set(EZ_P_ENTROPY, seed & 1);
        ez_model_gen_slice(seed);
        ez_model_write_header();
        if (ez_model_encode() != EZ_ST_OK) {
            printf("fuzz: seed %d does not encode\n", seed);
            failed++;
            continue;
        }
        nal_bytes(&nal, &len);
        for (int f = 0; f < 1 + (int)(r % 4); f++) {
            r = mix(r);
            if (r & 1)
                nal[5 + r % (uint32_t)(len - 5)] ^= (uint8_t)(1u << ((r >> 8) & 7));
            else
                nal[5 + r % (uint32_t)(len - 5)] = (uint8_t)(r >> 16);
        }
        r = mix(r);
        load_nal(nal, (r & 3) ? len : 5 + (int)(r % (uint32_t)(len - 4)));
        st = ez_model_decode();
        by_status[st & 255]++;

        /* the records before the trailer must pass the encoder's checks */
        n = ez_model_buf_len(EZ_BUF_DEC) - 1;
        records = ez_model_get(EZ_RES_MB_COUNT);
        ez_model_buf_beat(EZ_BUF_DEC, n, beat);
        if ((beat[0] & 255) != (uint32_t)st || ((beat[0] >> 8) & 0x3ffff) != (uint32_t)records) {
            printf("fuzz: seed %d: trailer does not match status 0x%02x and %d records\n", seed, st, records);
            failed++;
        }
        ez_model_buf_clear(EZ_BUF_REC);
        for (int k = 0; k < n; k++) {
            ez_model_buf_beat(EZ_BUF_DEC, k, beat);
            ez_model_buf_push_beat(EZ_BUF_REC, beat);
        }
        /* a failed MBAFF decode can stop after a top MB, which the encoder refuses as a cut pair */
        if (records > 0 && ez_model_get(EZ_P_MBAFF) && (records & 1) && st != EZ_ST_OK) {
            int first = 2 * ez_model_get(EZ_P_FIRST_MB);
            if (ez_model_check_records() != EZ_ST_ENC_RECORD || ez_model_get(EZ_RES_ERR_MB) != first + records - 1 ||
                ez_model_get(EZ_RES_MB_COUNT) != records - 1) {
                printf("fuzz: seed %d: decoded records do not end in a cut pair\n", seed);
                failed++;
            }
        } else if (records > 0 && ez_model_check_records() != EZ_ST_OK) {
            printf("fuzz: seed %d: decoded records fail the check, status 0x%02x at MB %d\n", seed,
                   ez_model_get(EZ_RES_STATUS), ez_model_get(EZ_RES_ERR_MB));
            failed++;
        } else if (records > 0 && ez_model_get(EZ_RES_MB_COUNT) != records) {
            printf("fuzz: seed %d: %d records decoded, %d parsed\n", seed, records, ez_model_get(EZ_RES_MB_COUNT));
            failed++;
        }
        free(nal);
    }
    printf("fuzz: %d corrupted slices, %d failed; statuses", seeds, failed);
    for (int i = 0; i < 256; i++)
        if (by_status[i])
            printf(" 0x%02x:%d", i, by_status[i]);
    printf("\n");
    return failed ? 1 : 0;
}

/* ROUND TRIP */

static int roundtrip_one(uint32_t seed, int verbose)
{
    int gen, status, n_rec, errors = 0;
    uint32_t a[4], b[4];

    ez_model_gen_slice((int)seed);
    gen = ez_model_get(EZ_RES_MB_COUNT);
    ez_model_write_header();
    status = ez_model_check_records();
    if (status != EZ_ST_OK) {
        printf("seed %u: generated records fail the check, status 0x%02x at MB %d\n", seed, status,
               ez_model_get(EZ_RES_ERR_MB));
        return 1;
    }
    status = ez_model_encode();
    if (status != EZ_ST_OK) {
        printf("seed %u: encode status 0x%02x\n", seed, status);
        return 1;
    }
    status = ez_model_decode();
    if (status != EZ_ST_OK || ez_model_get(EZ_RES_MB_COUNT) != gen) {
        printf("seed %u: decode status 0x%02x, %d of %d MBs, err_mb %d\n", seed, status,
               ez_model_get(EZ_RES_MB_COUNT), gen, ez_model_get(EZ_RES_ERR_MB));
        return 1;
    }
    n_rec = ez_model_buf_len(EZ_BUF_REC);
    if (ez_model_buf_len(EZ_BUF_DEC) != n_rec + 1) {
        printf("seed %u: %d record beats decoded, %d encoded\n", seed, ez_model_buf_len(EZ_BUF_DEC) - 1, n_rec);
        errors++;
    }
    for (int i = 0; i < n_rec && !errors; i++) {
        ez_model_buf_beat(EZ_BUF_REC, i, a);
        ez_model_buf_beat(EZ_BUF_DEC, i, b);
        if (memcmp(a, b, sizeof a)) {
            printf("seed %u: beat %d differs: %08x%08x%08x%08x / %08x%08x%08x%08x\n", seed, i, a[3], a[2], a[1],
                   a[0], b[3], b[2], b[1], b[0]);
            errors++;
        }
    }
    for (int k = -1; k < gen && !errors && !ez_model_get(EZ_P_ENTROPY); k++) {
        for (int c = 0; c < EZ_MODEL_CTX_COUNT; c++) {
            if (ez_model_ctx_state(EZ_PATH_ENC, k, c) != ez_model_ctx_state(EZ_PATH_DEC, k, c)) {
                printf("seed %u: context %d differs after MB %d\n", seed, c, k);
                errors++;
                break;
            }
        }
        if (k >= 0 && ez_model_mb_bins(EZ_PATH_ENC, k) != ez_model_mb_bins(EZ_PATH_DEC, k)) {
            printf("seed %u: bins of MB %d differ\n", seed, k);
            errors++;
        }
    }
    if (errors) {
        char name[64];
        snprintf(name, sizeof name, "build/model/roundtrip_%u.params", seed);
        ez_model_save_params(name);
        snprintf(name, sizeof name, "build/model/roundtrip_%u.rec", seed);
        ez_model_buf_save(EZ_BUF_REC, name);
        snprintf(name, sizeof name, "build/model/roundtrip_%u.dec", seed);
        ez_model_buf_save(EZ_BUF_DEC, name);
    }
    if (verbose)
        printf("seed %u: %d MBs, %d bytes, %d bins\n", seed, gen, ez_model_get(EZ_RES_OUT_BYTES),
               ez_model_get(EZ_RES_BINS));
    return errors != 0;
}

static int cmd_roundtrip(int argc, char **argv)
{
    int seeds = 100, first = 1, failed = 0, inter = 1, verbose = 0, interlaced = 0, high = 0;
    char *sets[32];
    int nsets = 0;
    long mbs = 0, bins = 0;

    for (int i = 0; i < argc; i++) {
        if (!strcmp(argv[i], "--seeds") && i + 1 < argc)
            seeds = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--first") && i + 1 < argc)
            first = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--intra"))
            inter = 0;
        else if (!strcmp(argv[i], "--verbose"))
            verbose = 1;
        else if (!strcmp(argv[i], "--interlaced") && i + 1 < argc)
            interlaced = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--high") && i + 1 < argc)
            high = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--set") && i + 1 < argc && nsets < 32)
            sets[nsets++] = argv[++i];
        else
            usage();
    }
    for (int s = first; s < first + seeds; s++) {
        ez_model_init();
        random_slice((uint32_t)s, inter);
        if (interlaced)
            interlace_slice((uint32_t)s, interlaced);
        if (high)
            high_slice((uint32_t)s, high);
        for (int j = 0; j < nsets; j++)
            if (set_option(sets[j]))
                return 2;
        failed += roundtrip_one((uint32_t)s, verbose);
        mbs += ez_model_get(EZ_RES_MB_COUNT);
        bins += ez_model_get(EZ_RES_BINS);
    }
    printf("roundtrip: %d slices, %ld MBs, %ld bins, %d failed\n", seeds, mbs, bins, failed);
    return failed ? 1 : 0;
}

/* CAVLC CORNERS */

/* levels around the level_prefix 14, 15 and 16 boundaries of each suffixLength */
static const int boundary_levels[] = {2,    3,    7,    8,    9,    15,   16,   17,    22,    23,
                                      24,   30,   31,   47,   48,   49,   95,   96,    97,    191,
                                      192,  193,  383,  384,  2063, 2064, 2065, 2079,  2080,  4095,
                                      4096, 4111, 4112, 6159, 6160, 8207, 8208, 16383, 16400, 32767};

static int corner_level(uint32_t *r)
{
    int n = (int)(sizeof boundary_levels / sizeof boundary_levels[0]);
    int level;
    *r = mix(*r + 0x9e3779b9U);
    if (*r % 16 == 0)
        return -32768;
    level = boundary_levels[(*r >> 4) % (uint32_t)n];
    return (*r >> 12) & 1 ? level : -level;
}

/* The trailing ones of a 4x4 block are its last three coefficients in scan order, and an 8x8 block
   is coded as four interleaved 4x4 blocks. */
static int corner_trailing(int size, int position)
{
    return size == 64 ? position >= 52 : position >= size - 3;
}

/* Rewrite the blocks of an I slice without I_PCM in the record buffer. */
static void corner_blocks(int mode, uint32_t seed)
{
    int n = ez_model_buf_len(EZ_BUF_REC), i = 0;
    uint32_t (*beats)[4] = (uint32_t(*)[4])malloc((size_t)(n + 1) * sizeof *beats);
    uint32_t r = mix(seed * 40503u + 7);

    for (int k = 0; k < n; k++)
        ez_model_buf_beat(EZ_BUF_REC, k, beats[k]);
    ez_model_buf_clear(EZ_BUF_REC);
    while (i < n) {
        uint32_t *header = beats[i++];
        int blocks = (int)((header[1] >> 16) & 63);

        ez_model_buf_push_beat(EZ_BUF_REC, header);
        if (((header[0] >> 18) & 63) == 0 && i < n)
            ez_model_buf_push_beat(EZ_BUF_REC, beats[i++]);
        for (int b = 0; b < blocks && i < n; b++) {
            uint32_t block[4], lanes[4] = {0, 0, 0, 0};
            uint64_t sig;
            int cat, size, count = 0;

            memcpy(block, beats[i++], sizeof block);
            sig = block[0] | (uint64_t)block[1] << 32;
            cat = (int)(block[2] & 15);
            size = cat == 1 || cat == 4 ? 15 : cat == 3 ? 4 : cat == 5 ? 64 : 16;
            i += (__builtin_popcountll(sig) + 7) / 8;
            if (mode == 1)
                sig = size == 64 ? ~0ull : (1ull << size) - 1;
            block[0] = (uint32_t)sig;
            block[1] = (uint32_t)(sig >> 32);
            ez_model_buf_push_beat(EZ_BUF_REC, block);
            for (int position = 0; position < size; position++) {
                int level;
                if (!((sig >> position) & 1))
                    continue;
                if (mode == 1 && corner_trailing(size, position)) {
                    r = mix(r + 1);
                    level = r & 1 ? 1 : -1;
                } else {
                    level = corner_level(&r);
                }
                lanes[(count % 8) / 2] |= ((uint32_t)level & 0xffffu) << (16 * (count % 2));
                count++;
                if (count % 8 == 0) {
                    ez_model_buf_push_beat(EZ_BUF_REC, lanes);
                    memset(lanes, 0, sizeof lanes);
                }
            }
            if (count % 8 != 0)
                ez_model_buf_push_beat(EZ_BUF_REC, lanes);
        }
    }
    free(beats);
}

static int cmd_corner(int argc, char **argv)
{
    const char *params = NULL, *nal = NULL;
    int seed = 1, mode = 1, status, beats;
    uint32_t a[4], b[4];

    ez_model_init();
    for (int i = 0; i < argc; i++) {
        if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
            seed = atoi(argv[++i]);
            random_slice((uint32_t)seed, 0);
            decoder_shape();
            ez_model_set(EZ_P_ENTROPY, 1);
            ez_model_set(EZ_G_PCM_PCT, 0);
        } else if (!strcmp(argv[i], "--mode") && i + 1 < argc) {
            mode = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "--set") && i + 1 < argc) {
            if (set_option(argv[++i]))
                return 2;
        } else if (!strcmp(argv[i], "--save-params") && i + 1 < argc) {
            params = argv[++i];
        } else if (!strcmp(argv[i], "--nal") && i + 1 < argc) {
            nal = argv[++i];
        } else {
            usage();
        }
    }
    ez_model_gen_slice(seed);
    corner_blocks(mode, (uint32_t)seed);
    ez_model_write_header();
    status = ez_model_check_records();
    if (status == EZ_ST_OK)
        status = ez_model_encode();
    if (status != EZ_ST_OK) {
        printf("corner: seed %d mode %d: the records fail with status 0x%02x at MB %d\n", seed, mode, status,
               ez_model_get(EZ_RES_ERR_MB));
        return 1;
    }
    status = ez_model_decode();
    beats = ez_model_buf_len(EZ_BUF_REC);
    if (status != EZ_ST_OK || ez_model_buf_len(EZ_BUF_DEC) != beats + 1) {
        printf("corner: seed %d mode %d: decode status 0x%02x, %d beats for %d\n", seed, mode, status,
               ez_model_buf_len(EZ_BUF_DEC) - 1, beats);
        return 1;
    }
    for (int k = 0; k < beats; k++) {
        ez_model_buf_beat(EZ_BUF_REC, k, a);
        ez_model_buf_beat(EZ_BUF_DEC, k, b);
        if (memcmp(a, b, sizeof a)) {
            printf("corner: seed %d mode %d: decoded beat %d differs\n", seed, mode, k);
            return 1;
        }
    }
    if (params && ez_model_save_params(params))
        return 2;
    if (nal && ez_model_buf_save(EZ_BUF_NAL, nal) < 0)
        return 2;
    return 0;
}

int main(int argc, char **argv)
{
    if (argc < 2)
        usage();
    if (!strcmp(argv[1], "roundtrip"))
        return cmd_roundtrip(argc - 2, argv + 2);
    if (!strcmp(argv[1], "fuzz"))
        return cmd_fuzz(argc - 2, argv + 2);
    if (!strcmp(argv[1], "errcheck"))
        return cmd_errcheck();
    if (!strcmp(argv[1], "decode"))
        return cmd_decode(argc - 2, argv + 2);
    if (!strcmp(argv[1], "gen"))
        return cmd_gen(argc - 2, argv + 2);
    if (!strcmp(argv[1], "wrap"))
        return cmd_wrap(argc - 2, argv + 2);
    if (!strcmp(argv[1], "corner"))
        return cmd_corner(argc - 2, argv + 2);
    usage();
    return 2;
}
