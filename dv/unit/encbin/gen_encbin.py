#!/usr/bin/env python3
"""Encode records and the expected bin sequence of I, P and B slices for tb_encbin.

The bins follow ITU-T H.264 clauses 9.3.2 and 9.3.3.1. Neighbors are found
from the MB geometry (clause 6.4, with Table 6-4 in MBAFF frames),
independently of the neighbor store's edge fields.
"""
import argparse
import random

CAT_DC, CAT_AC, CAT_4X4, CAT_CDC, CAT_CAC, CAT_8X8 = range(6)
NUM_COEFF = {CAT_DC: 16, CAT_AC: 15, CAT_4X4: 16, CAT_CDC: 4, CAT_CAC: 15, CAT_8X8: 64,
             6: 16, 7: 15, 8: 16, 9: 64, 10: 16, 11: 15, 12: 16, 13: 64}
# DC, AC, 4x4 and 8x8 categories of the luma, Cb and Cr planes (Cb and Cr in 4:4:4 only)
PLANE_CATS = [(0, 1, 2, 5), (6, 7, 8, 9), (10, 11, 12, 13)]
CATS_8X8 = (5, 9, 13)
# Tables 9-34 and 9-40: ctxIdxOffset plus ctxBlockCatOffset of categories 0 to 13
CBF_BASE = [85, 89, 93, 97, 101, 1012, 460, 464, 468, 1016, 472, 476, 480, 1020]
SIG_FRAME = [105, 120, 134, 149, 152, 402, 484, 499, 513, 660, 528, 543, 557, 718]
SIG_FIELD = [277, 292, 306, 321, 324, 436, 776, 791, 805, 675, 820, 835, 849, 733]
LAST_FRAME = [166, 181, 195, 210, 213, 417, 572, 587, 601, 690, 616, 631, 645, 748]
LAST_FIELD = [338, 353, 367, 382, 385, 451, 864, 879, 893, 699, 908, 923, 937, 757]
LEVEL_BASE = [227, 237, 247, 257, 266, 426, 952, 962, 972, 708, 982, 992, 1002, 766]
CBF_OFFSET = {CAT_DC: 0, CAT_AC: 4, CAT_4X4: 8, CAT_CDC: 12, CAT_CAC: 16}
MAP_OFFSET = {CAT_DC: 0, CAT_AC: 15, CAT_4X4: 29, CAT_CDC: 44, CAT_CAC: 47}
LEVEL_OFFSET = {CAT_DC: 0, CAT_AC: 10, CAT_4X4: 20, CAT_CDC: 30, CAT_CAC: 39}

# Table 9-43, frame coded, written as runs of equal values
SIG_8X8 = [0, 1, 2, 3, 4, 5, 5, 4, 4, 3, 3, 4, 4, 4, 5, 5,
           4, 4, 4, 4, 3, 3, 6, 7, 7, 7, 8, 9, 10, 9, 8, 7,
           7, 6, 11, 12, 13, 11, 6, 7, 8, 9, 14, 10, 9, 8, 6, 11,
           12, 13, 11, 6, 9, 14, 10, 9, 11, 12, 13, 11, 14, 10, 12]
# Table 9-43, field coded
SIG_8X8_FIELD = [0, 1, 1, 2, 2, 3, 3, 4, 5, 6, 7, 7, 7, 8, 4, 5,
                 6, 9, 10, 10, 8, 11, 12, 11, 9, 9, 10, 10, 8, 11, 12, 11,
                 9, 9, 10, 10, 8, 11, 12, 11, 9, 9, 10, 10, 8, 13, 13, 9,
                 9, 10, 10, 8, 13, 13, 9, 9, 10, 10, 14, 14, 14, 14, 14]
LAST_8X8 = [0] + [1] * 15 + [2] * 16 + [3] * 8 + [4] * 8 + [5] * 4 + [6] * 4 + [7] * 4 + [8] * 3

ST_OK, ST_ABORTED, ST_RECORD, ST_SHORT = 0x00, 0x01, 0x10, 0x11

# Table 9-37, B slice inter types, and Table 9-38, B sub-macroblock types
B_TYPE_BINS = {0: [0], 1: [1, 0, 0], 2: [1, 0, 1], 11: [1, 1, 1, 1, 1, 0], 22: [1, 1, 1, 1, 1, 1]}
for _t in range(3, 11):
    B_TYPE_BINS[_t] = [1, 1, 0] + [((_t - 3) >> k) & 1 for k in (2, 1, 0)]
for _t in range(12, 22):
    B_TYPE_BINS[_t] = [1, 1, 1] + [((_t - 12) >> k) & 1 for k in (3, 2, 1, 0)]
B_SUB_BINS = {0: [0], 1: [1, 0, 0], 2: [1, 0, 1], 11: [1, 1, 1, 1, 0], 12: [1, 1, 1, 1, 1]}
for _t in range(3, 7):
    B_SUB_BINS[_t] = [1, 1, 0] + [((_t - 3) >> k) & 1 for k in (1, 0)]
for _t in range(7, 11):
    B_SUB_BINS[_t] = [1, 1, 1, 0] + [((_t - 7) >> k) & 1 for k in (1, 0)]

# Table 7-14: prediction of the two partitions of B types 4 to 21
B_PAIRS = [('L0', 'L0'), ('L1', 'L1'), ('L0', 'L1'), ('L1', 'L0'), ('L0', 'Bi'), ('L1', 'Bi'),
           ('Bi', 'L0'), ('Bi', 'L1'), ('Bi', 'Bi')]
# Table 7-18: B sub-macroblock prediction and shape (width, height in 4x4 blocks)
B_SUBS = {0: ('Direct', 2, 2), 1: ('L0', 2, 2), 2: ('L1', 2, 2), 3: ('Bi', 2, 2),
          4: ('L0', 2, 1), 5: ('L0', 1, 2), 6: ('L1', 2, 1), 7: ('L1', 1, 2),
          8: ('Bi', 2, 1), 9: ('Bi', 1, 2), 10: ('L0', 1, 1), 11: ('L1', 1, 1), 12: ('Bi', 1, 1)}
P_SUBS = {0: (2, 2), 1: (2, 1), 2: (1, 2), 3: (1, 1)}


def blk_xy(blk):
    return (blk & 1) | ((blk >> 1) & 2), ((blk >> 1) & 1) | ((blk >> 2) & 2)


def blk_at(x, y):
    return (x & 1) | ((y & 1) << 1) | ((x & 2) << 1) | ((y & 2) << 2)


class Mb:
    def __init__(self, addr, kind):
        self.addr = addr
        self.kind = kind  # 'nxn', 'i16' or 'pcm'
        self.t8x8 = False
        self.pred = []
        self.chroma_pred = 0
        self.cbp_luma = 0
        self.cbp_chroma = 0
        self.i16_pred = 0
        self.qpd = 0
        self.pcm_align = 0
        self.pcm = []
        self.blocks = {}  # (cat, idx) -> coefficients in scan order
        self.itype = 0  # inter mb_type
        self.direct16 = False
        self.subs = [0, 0, 0, 0]
        self.refs = [[0] * 4, [0] * 4]
        self.mvds = []
        self.parts = []
        self.ref_gt0 = [{}, {}]
        self.ref_gt1 = [{}, {}]
        self.field = False  # mb_field_decoding_flag of the pair
        self.absmvd = [[{}, {}], [{}, {}]]

    def b_skip_direct(self):
        return self.kind == 'skip' or self.direct16

    def is_8x8(self, slice_type):
        return self.itype in ((3, 4) if slice_type == 'P' else (22,))

    def setup_motion(self, slice_type):
        """Partitions with their lists, reference indices and sub-partitions."""
        uses = {'L0': (1, 0), 'L1': (0, 1), 'Bi': (1, 1), 'Direct': (0, 0)}
        t = self.itype
        if self.direct16:
            shapes = []
        elif self.is_8x8(slice_type):
            shapes = []
            for i in range(4):
                x0, y0 = 2 * (i & 1), 2 * (i >> 1)
                if slice_type == 'P':
                    pred, w, h = 'L0', *P_SUBS[self.subs[i]]
                else:
                    pred, w, h = B_SUBS[self.subs[i]]
                subs = [(x0 + dx, y0 + dy, w, h) for dy in range(0, 2, h) for dx in range(0, 2, w)]
                shapes.append(((x0, y0, 2, 2), pred, subs, i))
        else:
            if slice_type == 'P':
                preds = ['L0', 'L0']
            elif t <= 3:
                preds = [{1: 'L0', 2: 'L1', 3: 'Bi'}[t]]
            else:
                preds = list(B_PAIRS[(t - 4) // 2])
            if (slice_type == 'P' and t == 0) or (slice_type == 'B' and t <= 3):
                rects = [(0, 0, 4, 4)]
            elif (slice_type == 'P' and t == 1) or (slice_type == 'B' and t % 2 == 0):
                rects = [(0, 0, 4, 2), (0, 2, 4, 2)]
            else:
                rects = [(0, 0, 2, 4), (2, 0, 2, 4)]
            shapes = [(r, preds[i], [r], i) for i, r in enumerate(rects)]
        self.parts = []
        for rect, pred, subs, i in shapes:
            u = uses[pred]
            part = dict(rect=rect, uses=u, subs=subs, ref=(self.refs[0][i], self.refs[1][i]))
            self.parts.append(part)
            x0, y0, w, h = rect
            for lst in range(2):
                for x in range(x0, x0 + w):
                    for y in range(y0, y0 + h):
                        self.ref_gt0[lst][(x, y)] = bool(u[lst] and part['ref'][lst] > 0)
                        self.ref_gt1[lst][(x, y)] = bool(u[lst] and part['ref'][lst] > 1)

    def mb_type(self):
        if self.kind == 'nxn':
            return 0
        if self.kind == 'pcm':
            return 25
        return 1 + self.i16_pred + 4 * self.cbp_chroma + (12 if self.cbp_luma else 0)

    def cbf(self, cat, idx):
        return any(self.blocks.get((cat, idx), []))

    def luma_cbf(self, blk, plane=0, fmt=1):
        """coded_block_flag of a 4x4 block of a luma-style plane seen as a neighbor."""
        if self.kind == 'pcm':
            return 1
        if not (self.cbp_luma >> (blk >> 2)) & 1:
            return 0
        _, ac, b4, b8 = PLANE_CATS[plane]
        if self.t8x8:
            # the coded 8x8 flag in 4:4:4, inferred 1 elsewhere
            return int(self.cbf(b8, blk >> 2)) if fmt == 3 else 1
        return int(self.cbf(ac if self.kind == 'i16' else b4, blk))

    def cbf_8x8(self, cat, b8):
        """coded_block_flag of an 8x8 block of a neighbor MB, clause 9.3.3.1.1.9."""
        if self.kind == 'pcm':
            return 1
        if self.kind == 'skip' or not self.t8x8 or not (self.cbp_luma >> b8) & 1:
            return 0
        return int(self.cbf(cat, b8))


class Slice:
    def __init__(self, width, first, chroma, t8x8_mode, slice_type='I', nref=(0, 0),
                 direct8=True, field_pic=False, mbaff=False, fmt=None):
        self.width = width
        self.fmt = fmt if fmt is not None else int(bool(chroma))  # ChromaArrayType
        self.num_c4x4 = 8 if self.fmt == 2 else 4
        self.depths = None  # (luma, chroma) bit_depth_minus8 of the binarizer-level slices
        self.wide = False
        self.first = first  # address of the first MB
        self.field_pic = field_pic
        self.mbaff = mbaff
        self.cur_field = False  # interpretation of the current MB for its neighbors
        self.chroma = chroma
        self.t8x8_mode = t8x8_mode
        self.slice_type = slice_type
        self.nref = nref  # num_ref_idx_lX_active_minus1
        self.direct8 = direct8
        self.mbs = {}
        self.bins = []

    def in_slice(self, addr):
        return addr >= self.first and addr in self.mbs

    def loc(self, mb, xn, yn, maxw=16, maxh=16):
        """MB and location holding (xn, yn) of mb, clause 6.4.12."""
        if xn >= 0 and yn >= 0:
            return mb, xn, yn
        if not self.mbaff:
            if xn < 0:
                n = mb.addr - 1 if mb.addr % self.width else -1
                return (self.mbs[n] if self.in_slice(n) else None), xn + maxw, yn
            n = mb.addr - self.width
            return (self.mbs[n] if self.in_slice(n) else None), xn, yn + maxh
        pair = mb.addr // 2
        top = mb.addr % 2 == 0
        cur_frame = not self.cur_field
        if xn < 0:
            # Table 6-4, xN below 0 and yN inside the MB
            a = 2 * (pair - 1)
            if pair % self.width == 0 or not self.in_slice(a):
                return None, 0, 0
            x_frame = not self.mbs[a].field
            if cur_frame and x_frame:
                n, ym = (a if top else a + 1), yn
            elif cur_frame:
                n = a + (yn % 2)
                ym = yn >> 1 if top else (yn + maxh) >> 1
            elif x_frame:
                base = 0 if top else 1
                if yn < maxh // 2:
                    n, ym = a, (yn << 1) + base
                else:
                    n, ym = a + 1, (yn << 1) + base - maxh
            else:
                n, ym = (a if top else a + 1), yn
            return self.mbs[n], xn + maxw, ym
        # Table 6-4, xN inside the MB and yN below 0
        if cur_frame and not top:
            return self.mbs[mb.addr - 1], xn, yn + maxh
        b = 2 * (pair - self.width)
        if pair < self.width or not self.in_slice(b):
            return None, 0, 0
        if not cur_frame and top and self.mbs[b].field:
            return self.mbs[b], xn, yn + maxh
        if not cur_frame and top:
            return self.mbs[b + 1], xn, 2 * yn + maxh
        return self.mbs[b + 1], xn, yn + maxh

    def neighbor(self, addr, side):
        mb = self.mbs[addr]
        return self.loc(mb, -1, 0)[0] if side == 'A' else self.loc(mb, 0, -1)[0]

    def field_mb(self, mb):
        return self.field_pic or (self.mbaff and mb.field)

    def inferred_field(self, addr):
        """mb_field_decoding_flag of a pair that codes none, clause 7.4.4."""
        pair = addr // 2
        a = 2 * (pair - 1)
        b = 2 * (pair - self.width)
        if pair % self.width and self.in_slice(a):
            return self.mbs[a].field
        if pair >= self.width and self.in_slice(b):
            return self.mbs[b].field
        return False

    def reg(self, ctx, val):
        self.bins.append(('R', ctx, int(val)))

    def term(self, val):
        self.bins.append(('T', 276, int(val)))

    def byp(self, val):
        self.bins.append(('B', 0, int(val)))

    # MB-LEVEL ELEMENTS
    def code_mb(self, mb, last, prev):
        self.mbs[mb.addr] = mb
        top = mb.addr % 2 == 0
        pending = self.mbaff and (top or self.mbs[mb.addr - 1].kind == 'skip')
        self.cur_field = self.inferred_field(mb.addr) if pending else mb.field
        a = self.neighbor(mb.addr, 'A')
        b = self.neighbor(mb.addr, 'B')
        if self.slice_type != 'I':
            inc = sum(1 for n in (a, b) if n is not None and n.kind != 'skip')
            self.reg((11 if self.slice_type == 'P' else 24) + inc, mb.kind == 'skip')
            if mb.kind == 'skip':
                mb.qp_coded = False
                self.end_mb(mb, last)
                return
        if pending:
            pair = mb.addr // 2
            inc = 0
            if pair % self.width and self.in_slice(2 * (pair - 1)):
                inc += int(self.mbs[2 * (pair - 1)].field)
            if pair >= self.width and self.in_slice(2 * (pair - self.width)):
                inc += int(self.mbs[2 * (pair - self.width)].field)
            self.reg(70 + inc, mb.field)
            self.cur_field = mb.field
            a = self.neighbor(mb.addr, 'A')
            b = self.neighbor(mb.addr, 'B')
        if mb.kind == 'inter':
            self.code_inter(mb, a, b, last, prev)
            return
        if self.slice_type == 'I':
            inc = sum(1 for n in (a, b) if n is not None and n.kind != 'nxn')
            c = mb.cbp_chroma != 0
            ctxs = [3 + inc, 276, 6, 7, 8 if c else 9, 9 if c else 10, 10]
        else:
            if self.slice_type == 'P':
                self.reg(14, 1)
                base = 17
            else:
                self.b_type_prefix([1, 1, 1, 1, 0, 1], a, b)
                base = 32
            c = mb.cbp_chroma != 0
            ctxs = [base, 276, base + 1, base + 2, base + 2 if c else base + 3, base + 3, base + 3]
        t = mb.mb_type()
        if t == 0:
            bins = [0]
        elif t == 25:
            bins = [1, 1]
        else:
            bins = [1, 0, 1 if mb.cbp_luma else 0, 1 if mb.cbp_chroma else 0]
            if mb.cbp_chroma:
                bins.append(1 if mb.cbp_chroma == 2 else 0)
            bins += [mb.i16_pred >> 1, mb.i16_pred & 1]
        for i, v in enumerate(bins):
            if i == 1:
                self.term(v)
            else:
                self.reg(ctxs[i], v)
        if mb.kind == 'pcm' and self.depths is not None:
            self.bins.append(('A', 0, mb.pcm_align))
            self.bins += pcm_items(mb.pcm, self.depths, self.wide)
            self.end_mb(mb, last)
            return
        if mb.kind == 'pcm':
            self.bins.append(('A', 0, mb.pcm_align))
            for beat in range(len(mb.pcm) // 16):
                word = mb.pcm[beat * 16:beat * 16 + 4]
                self.bins.append(('W', 0, word[0] | word[1] << 8 | word[2] << 16 | word[3] << 24))
            self.end_mb(mb, last)
            return
        if mb.kind == 'nxn' and self.t8x8_mode:
            inc = sum(1 for n in (a, b) if n is not None and n.t8x8)
            self.reg(399 + inc, mb.t8x8)
        if mb.kind == 'nxn':
            for flag, rem in mb.pred:
                self.reg(68, flag)
                if not flag:
                    for k in range(3):
                        self.reg(69, (rem >> k) & 1)
        if self.chroma:
            inc = sum(1 for n in (a, b)
                      if n is not None and n.kind != 'pcm' and n.chroma_pred != 0)
            v = mb.chroma_pred
            self.reg(64 + inc, v > 0)
            if v > 0:
                self.reg(67, v > 1)
                if v > 1:
                    self.reg(67, v > 2)
        self.code_rest(mb, a, b, last, prev)

    def code_rest(self, mb, a, b, last, prev):
        if mb.kind != 'i16':
            for b8 in range(4):
                x, y = b8 & 1, b8 >> 1
                conds = []
                for side, inside, other in (('A', x > 0, b8 - 1 if x else b8 + 1),
                                            ('B', y > 0, b8 - 2 if y else b8 + 2)):
                    if inside:
                        conds.append(0 if (mb.cbp_luma >> other) & 1 else 1)
                    else:
                        if side == 'A':
                            n, xw, yw = self.loc(mb, -1, 8 * y)
                        else:
                            n, xw, yw = self.loc(mb, 8 * x, -1)
                        other = (xw >> 3) + 2 * (yw >> 3)
                        if n is None or n.kind == 'pcm':
                            conds.append(0)
                        elif n.kind == 'skip':
                            conds.append(1)
                        else:
                            conds.append(0 if (n.cbp_luma >> other) & 1 else 1)
                self.reg(73 + conds[0] + 2 * conds[1], (mb.cbp_luma >> b8) & 1)
            if self.chroma:
                def cc(n, need):
                    if n is None:
                        return 0
                    if n.kind == 'pcm':
                        return 1
                    return 1 if n.cbp_chroma >= need else 0
                self.reg(77 + cc(a, 1) + 2 * cc(b, 1), mb.cbp_chroma != 0)
                if mb.cbp_chroma:
                    self.reg(77 + 4 + cc(a, 2) + 2 * cc(b, 2), mb.cbp_chroma == 2)
        if mb.kind == 'inter' and mb.cbp_luma and self.t8x8_mode and self.no_small(mb):
            inc = sum(1 for n in (a, b) if n is not None and n.t8x8)
            self.reg(399 + inc, mb.t8x8)
        coded = mb.kind == 'i16' or mb.cbp_luma or mb.cbp_chroma
        if coded:
            prev_nz = prev is not None and prev.kind != 'pcm' and prev.qp_coded and prev.qpd != 0
            mapped = 2 * mb.qpd - 1 if mb.qpd > 0 else -2 * mb.qpd
            for k in range(mapped + 1):
                ctx = 60 + int(prev_nz) if k == 0 else (62 if k == 1 else 63)
                self.reg(ctx, k < mapped)
            self.residual(mb)
        mb.qp_coded = bool(coded)
        self.end_mb(mb, last)

    def end_mb(self, mb, last):
        if not hasattr(mb, 'qp_coded'):
            mb.qp_coded = False
        if self.mbaff and mb.addr % 2 == 0:
            self.bins.append(('M', 0, mb.addr))
            return
        self.term(last)
        self.bins.append(('M', 0, mb.addr))
        if last:
            self.bins.append(('S', 0, 0))

    # INTER PREDICTION
    def b_type_prefix(self, bins, a, b):
        inc = sum(1 for n in (a, b) if n is not None and not n.b_skip_direct())
        for i, v in enumerate(bins):
            if i == 0:
                ctx = 27 + inc
            elif i == 1:
                ctx = 30
            elif i == 2:
                ctx = 31 if bins[1] else 32
            else:
                ctx = 32
            self.reg(ctx, v)

    def no_small(self, mb):
        if mb.direct16:
            return self.direct8
        if not mb.is_8x8(self.slice_type):
            return True
        for sub in mb.subs:
            if self.slice_type == 'P' and sub != 0:
                return False
            if self.slice_type == 'B' and (sub > 3 or (sub == 0 and not self.direct8)):
                return False
        return True

    def code_inter(self, mb, a, b, last, prev):
        t = mb.itype
        if self.slice_type == 'P':
            bins = {0: [0, 0, 0], 1: [0, 1, 1], 2: [0, 1, 0], 3: [0, 0, 1]}[t]
            for i, v in enumerate(bins):
                self.reg(14 + (i if i < 2 else (3 if bins[1] else 2)), v)
        else:
            self.b_type_prefix(B_TYPE_BINS[t], a, b)
        mb.setup_motion(self.slice_type)
        if not mb.direct16:
            if mb.is_8x8(self.slice_type):
                for sub in mb.subs:
                    if self.slice_type == 'P':
                        bins = {0: [1], 1: [0, 0], 2: [0, 1, 1], 3: [0, 1, 0]}[sub]
                        for i, v in enumerate(bins):
                            self.reg(21 + i, v)
                    else:
                        bins = B_SUB_BINS[sub]
                        for i, v in enumerate(bins):
                            ctx = 36 + i if i < 2 else (38 if i == 2 and bins[1] else 39)
                            self.reg(ctx, v)
            for lst in range(2):
                if self.nref[lst] == 0 and not (self.mbaff and mb.field):
                    continue
                for part in mb.parts:
                    if not part['uses'][lst]:
                        continue
                    x, y = part['rect'][0], part['rect'][1]
                    cond = [self.ref_cond(mb, lst, x - 1, y), self.ref_cond(mb, lst, x, y - 1)]
                    ref = part['ref'][lst]
                    for k in range(ref + 1):
                        ctx = 54 + cond[0] + 2 * cond[1] if k == 0 else (58 if k == 1 else 59)
                        self.reg(ctx, k < ref)
            pair = 0
            for lst in range(2):
                for part in mb.parts:
                    if not part['uses'][lst]:
                        continue
                    for rect in part['subs']:
                        mvd = mb.mvds[pair]
                        pair += 1
                        for comp in range(2):
                            self.code_mvd(mb, lst, comp, rect, mvd[comp])
        self.code_rest(mb, a, b, last, prev)

    def at(self, mb, x, y):
        n, xw, yw = self.loc(mb, 4 * x if x >= 0 else -1, 4 * y if y >= 0 else -1)
        return n, xw >> 2, yw >> 2

    def ref_cond(self, mb, lst, x, y):
        n, x, y = self.at(mb, x, y)
        if n is None or n.kind != 'inter':
            return 0
        if self.mbaff and not self.cur_field and n.field:
            return int(n.ref_gt1[lst].get((x, y), False))
        return int(n.ref_gt0[lst].get((x, y), False))

    def code_mvd(self, mb, lst, comp, rect, value):
        x, y, w, h = rect
        total = 0
        for nx, ny in ((x - 1, y), (x, y - 1)):
            n, nx, ny = self.at(mb, nx, ny)
            if n is not None and n.kind == 'inter':
                part_abs = n.absmvd[lst][comp].get((nx, ny), 0)
                if comp and n is not mb and self.mbaff and n.field != self.cur_field:
                    part_abs = part_abs // 2 if self.cur_field else part_abs * 2
                total += part_abs
        base = 47 if comp else 40
        inc = 0 if total < 3 else (2 if total > 32 else 1)
        mag = abs(value)
        for k in range(min(mag, 9) + (1 if mag < 9 else 0)):
            ctx = base + inc if k == 0 else base + [3, 4, 5, 6][min(k, 4) - 1]
            self.reg(ctx, k < mag)
        if mag >= 9:
            rest = mag - 9
            k = 3
            while rest >= (1 << k):
                self.byp(1)
                rest -= 1 << k
                k += 1
            self.byp(0)
            for bit in reversed(range(k)):
                self.byp((rest >> bit) & 1)
        if mag:
            self.byp(value < 0)
        for xx in range(x, x + w):
            for yy in range(y, y + h):
                mb.absmvd[lst][comp][(xx, yy)] = mag

    # RESIDUAL
    def num_coeff(self, cat):
        return 8 if cat == CAT_CDC and self.fmt == 2 else NUM_COEFF[cat]

    def residual(self, mb):
        for plane in range(3 if self.fmt == 3 else 1):
            dc, ac, b4, b8 = PLANE_CATS[plane]
            if mb.kind == 'i16':
                self.block(mb, dc, 0)
            for blk8 in range(4):
                if not (mb.cbp_luma >> blk8) & 1:
                    continue
                if mb.t8x8:
                    self.block(mb, b8, blk8)
                else:
                    for k in range(4):
                        self.block(mb, ac if mb.kind == 'i16' else b4, 4 * blk8 + k)
        if self.chroma and mb.cbp_chroma:
            for c in range(2):
                self.block(mb, CAT_CDC, c)
            if mb.cbp_chroma == 2:
                for c in range(2):
                    for k in range(self.num_c4x4):
                        self.block(mb, CAT_CAC, self.num_c4x4 * c + k)

    def cbf_cond(self, mb, cat, idx, side):
        plane = next(p for p in range(3) if cat in PLANE_CATS[p]) if cat not in (3, 4) else 0
        if cat in (CAT_DC, 6, 10, CAT_CDC):
            n = self.neighbor(mb.addr, side)
            if n is None:
                return int(mb.kind != 'inter')
            if n.kind == 'pcm':
                return 1
            if cat == CAT_CDC:
                return int(n.cbp_chroma != 0 and n.cbf(CAT_CDC, idx))
            return int(n.kind == 'i16' and n.cbf(cat, 0))
        if cat in CATS_8X8:
            x, y = idx & 1, idx >> 1
            if side == 'A':
                x -= 1
            else:
                y -= 1
            if x >= 0 and y >= 0:
                return int(bool((mb.cbp_luma >> (2 * y + x)) & 1) and mb.cbf(cat, 2 * y + x))
            n, xw, yw = self.loc(mb, 8 * x if x >= 0 else -1, 8 * y if y >= 0 else -1)
            if n is None:
                return int(mb.kind != 'inter')
            return n.cbf_8x8(cat, (xw >> 3) + 2 * (yw >> 3))
        if cat != CAT_CAC:
            x, y = blk_xy(idx)
            if side == 'A':
                x -= 1
            else:
                y -= 1
            if x >= 0 and y >= 0:
                return mb.luma_cbf(blk_at(x, y), plane, self.fmt)
            n, x, y = self.at(mb, x, y)
            if n is None:
                return int(mb.kind != 'inter')
            return n.luma_cbf(blk_at(x, y), plane, self.fmt)
        num = self.num_c4x4
        c, k = idx // num, idx % num
        x, y = k & 1, k >> 1
        if side == 'A':
            x -= 1
        else:
            y -= 1
        if x >= 0 and y >= 0:
            return int(mb.cbf(CAT_CAC, num * c + 2 * y + x))
        height = 16 if self.fmt == 2 else 8
        n, xw, yw = self.loc(mb, 4 * x if x >= 0 else -1, 4 * y if y >= 0 else -1, 8, height)
        if n is None:
            return int(mb.kind != 'inter')
        if n.kind == 'pcm':
            return 1
        return int(n.cbp_chroma == 2 and n.cbf(CAT_CAC, num * c + 2 * (yw >> 2) + (xw >> 2)))

    def block(self, mb, cat, idx):
        num = self.num_coeff(cat)
        coeffs = mb.blocks.get((cat, idx), [0] * num)
        coded = any(coeffs)
        is_8x8 = cat in CATS_8X8
        if not is_8x8 or self.fmt == 3:
            inc = self.cbf_cond(mb, cat, idx, 'A') + 2 * self.cbf_cond(mb, cat, idx, 'B')
            self.reg(CBF_BASE[cat] + inc, coded)
        if not coded:
            return
        last = max(i for i, v in enumerate(coeffs) if v)
        field = self.field_mb(mb)
        sig_base = (SIG_FIELD if field else SIG_FRAME)[cat]
        last_base = (LAST_FIELD if field else LAST_FRAME)[cat]
        for i in range(num - 1):
            if is_8x8:
                sig_ctx = sig_base + (SIG_8X8_FIELD if field else SIG_8X8)[i]
                last_ctx = last_base + LAST_8X8[i]
            else:
                # numDecodAbsLevel / NumC8x8 for chroma DC, NumC8x8 2 in 4:2:2
                inc = min(i // (2 if self.fmt == 2 else 1), 2) if cat == CAT_CDC else i
                sig_ctx = sig_base + inc
                last_ctx = last_base + inc
            self.reg(sig_ctx, coeffs[i] != 0)
            if coeffs[i]:
                self.reg(last_ctx, i == last)
                if i == last:
                    break
        base = LEVEL_BASE[cat]
        eq1 = gt1 = 0
        for v in reversed([c for c in coeffs if c]):
            absm1 = abs(v) - 1
            for k in range(min(absm1, 14) + (1 if absm1 < 14 else 0)):
                if k == 0:
                    ctx = base + (0 if gt1 else min(4, 1 + eq1))
                else:
                    ctx = base + 5 + min(4 - (1 if cat == CAT_CDC else 0), gt1)
                self.reg(ctx, k < absm1)
            if absm1 >= 14:
                s = absm1 - 14
                k = 0
                while s >= (1 << k):
                    self.byp(1)
                    s -= 1 << k
                    k += 1
                self.byp(0)
                for bit in reversed(range(k)):
                    self.byp((s >> bit) & 1)
            self.byp(v < 0)
            if abs(v) == 1:
                eq1 += 1
            else:
                gt1 += 1


# RECORD BEATS
def tagged(tag, fields):
    return fields | (tag << 124)


def mb_beats(mb, chroma, slice_type='I', wide=False):
    if mb.kind == 'skip':
        return [tagged(1, mb.addr | 1 << 24 | int(mb.field) << 54)]
    blocks = [(c, i) for (c, i), v in sorted(mb.blocks.items(), key=lambda kv: order(kv[0])) if any(v)]
    cbp = 0 if mb.kind not in ('nxn', 'inter') else mb.cbp_luma | (mb.cbp_chroma << 4)
    if mb.kind == 'inter':
        mb_type = mb.itype
    else:
        mb_type = mb.mb_type() + {'I': 0, 'P': 5, 'B': 23}[slice_type]
    hdr = mb.addr | mb_type << 18 | int(mb.t8x8) << 25 | cbp << 26
    hdr |= (mb.qpd & 0x7f) << 32
    if mb.kind not in ('pcm', 'inter') and chroma:
        hdr |= mb.chroma_pred << 39
    if mb.kind == 'pcm':
        hdr |= mb.pcm_align << 41
    hdr |= len(blocks) << 48
    hdr |= int(mb.field) << 54
    beats = [tagged(1, hdr)]
    if mb.kind == 'nxn':
        word = 0
        for i, (flag, rem) in enumerate(mb.pred):
            word |= (flag << 3 | (0 if flag else rem)) << (4 * i)
        beats.append(tagged(2, word))
    if mb.kind == 'inter' and not mb.direct16:
        word = 0
        for i in range(4):
            word |= mb.subs[i] << (4 * i) | mb.refs[0][i] << (16 + 5 * i) | mb.refs[1][i] << (36 + 5 * i)
        beats.append(tagged(3, word))
        for b in range((len(mb.mvds) + 3) // 4):
            word = 0
            for k, (x, y) in enumerate(mb.mvds[4 * b:4 * b + 4]):
                word |= (x & 0xffff) << (32 * k) | (y & 0xffff) << (32 * k + 16)
            beats.append(word)
    if mb.kind == 'pcm' and wide:
        for b in range(len(mb.pcm) // 8):
            beats.append(sum(mb.pcm[8 * b + k] << (16 * k) for k in range(8)))
    elif mb.kind == 'pcm':
        for b in range(len(mb.pcm) // 16):
            beats.append(sum(mb.pcm[16 * b + k] << (8 * k) for k in range(16)))
    per_beat, lane, mask = (4, 32, 0xffffffff) if wide else (8, 16, 0xffff)
    for cat, idx in blocks:
        coeffs = mb.blocks[(cat, idx)]
        sig = sum(1 << i for i, v in enumerate(coeffs) if v)
        beats.append(tagged(4, sig | cat << 64 | idx << 68))
        levels = [v for v in coeffs if v]
        for b in range((len(levels) + per_beat - 1) // per_beat):
            beats.append(sum((levels[per_beat * b + k] & mask) << (lane * k)
                             for k in range(min(per_beat, len(levels) - per_beat * b))))
    return beats


def order(key):
    cat, idx = key
    if cat == CAT_CDC:
        return 17 + idx
    if cat == CAT_CAC:
        return 19 + idx
    plane = next(p for p in range(3) if cat in PLANE_CATS[p])
    dc, _, _, b8 = PLANE_CATS[plane]
    if cat == dc:
        return 17 * plane
    return 17 * plane + 1 + (4 * idx if cat == b8 else idx)


# RANDOM AND HAND-MADE MBS
def random_coeffs(rng, cat, density, big):
    num = NUM_COEFF[cat]
    out = [0] * num
    for i in range(num):
        if rng.random() < density:
            mag = rng.choice([1, 1, 1, 2, 3, rng.randint(1, 20)])
            if rng.random() < big:
                mag = rng.choice([15, 16, 17, 30, 100, 1000, 32767, 32768])
            out[i] = -mag if rng.random() < 0.5 else mag
    return [max(-32768, min(32767, v)) for v in out]


def random_mb(rng, addr, chroma, t8x8_mode, density, big):
    r = rng.random()
    kind = 'pcm' if r < 0.08 else ('i16' if r < 0.35 else 'nxn')
    mb = Mb(addr, kind)
    if kind == 'pcm':
        mb.pcm = [rng.randint(0, 255) for _ in range(384 if chroma else 256)]
        mb.pcm_align = rng.randint(0, 127)
        return mb
    mb.chroma_pred = rng.randint(0, 3) if chroma else 0
    mb.qpd = rng.choice([0, 0, 0, 1, -1, 2, -3, 25, -26, rng.randint(-26, 25)])
    if kind == 'i16':
        mb.i16_pred = rng.randint(0, 3)
        mb.blocks[(CAT_DC, 0)] = random_coeffs(rng, CAT_DC, density, big) if rng.random() < 0.8 else [0] * 16
        mb.cbp_luma = 15 if rng.random() < 0.5 else 0
        if mb.cbp_luma:
            for blk in range(16):
                mb.blocks[(CAT_AC, blk)] = random_coeffs(rng, CAT_AC, density, big)
            if not any(any(mb.blocks[(CAT_AC, b)]) for b in range(16)):
                mb.blocks[(CAT_AC, 0)][0] = 1
    else:
        mb.t8x8 = t8x8_mode and rng.random() < 0.5
        mb.pred = [(rng.randint(0, 1), rng.randint(0, 7)) for _ in range(4 if mb.t8x8 else 16)]
        mb.cbp_luma = rng.randint(0, 15)
        for b8 in range(4):
            if not (mb.cbp_luma >> b8) & 1:
                continue
            if mb.t8x8:
                co = random_coeffs(rng, CAT_8X8, density, big)
                if not any(co):
                    co[rng.randint(0, 63)] = 1
                mb.blocks[(CAT_8X8, b8)] = co
            else:
                for k in range(4):
                    mb.blocks[(CAT_4X4, 4 * b8 + k)] = random_coeffs(rng, CAT_4X4, density, big)
        if not mb.cbp_luma and not chroma:
            mb.qpd = 0
    if chroma:
        mb.cbp_chroma = rng.randint(0, 2)
        if mb.cbp_chroma:
            for c in range(2):
                mb.blocks[(CAT_CDC, c)] = random_coeffs(rng, CAT_CDC, 0.5, big)
            if mb.cbp_chroma == 2:
                for k in range(8):
                    mb.blocks[(CAT_CAC, k)] = random_coeffs(rng, CAT_CAC, density / 2, big)
                if not any(any(mb.blocks[(CAT_CAC, k)]) for k in range(8)):
                    mb.blocks[(CAT_CAC, 5)][3] = -1
    if kind == 'nxn' and not mb.cbp_luma and not mb.cbp_chroma:
        mb.qpd = 0
    return mb


def random_mvd(rng):
    r = rng.random()
    if r < 0.6:
        return rng.randint(-3, 3)
    if r < 0.9:
        return rng.randint(-70, 70)
    return rng.choice([-8192, -2049, 2047, 8191, rng.randint(-5000, 5000)])


def random_inter_mb(rng, addr, sl, density, field=False):
    mb = Mb(addr, 'inter')
    mb.field = field
    # a field MB of an MBAFF frame has twice the references of the slice
    nref = [2 * n + 1 if sl.mbaff and field else n for n in sl.nref]
    if sl.slice_type == 'P':
        mb.itype = rng.randint(0, 3)
        mb.subs = [rng.randint(0, 3) for _ in range(4)]
    else:
        mb.itype = 22 if rng.random() < 0.25 else rng.randint(0, 22)
        mb.subs = [rng.randint(0, 12) for _ in range(4)]
        if rng.random() < 0.1:
            mb.subs = [0, 0, 0, 0]
        mb.direct16 = mb.itype == 0
    if not mb.is_8x8(sl.slice_type):
        mb.subs = [0, 0, 0, 0]
    mb.setup_motion(sl.slice_type)
    parts = len(mb.parts)
    for i in range(parts):
        for lst in range(2):
            if mb.parts[i]['uses'][lst]:
                mb.refs[lst][i] = rng.randint(0, nref[lst])
    mb.setup_motion(sl.slice_type)
    mb.absmvd = [[{}, {}], [{}, {}]]
    for lst in range(2):
        for part in mb.parts:
            if part['uses'][lst]:
                for _ in part['subs']:
                    mb.mvds.append((random_mvd(rng), random_mvd(rng)))
    mb.cbp_luma = rng.randint(0, 15)
    mb.cbp_chroma = rng.randint(0, 2) if sl.chroma else 0
    mb.t8x8 = bool(mb.cbp_luma and sl.t8x8_mode and sl.no_small(mb) and rng.random() < 0.5)
    for b8 in range(4):
        if not (mb.cbp_luma >> b8) & 1:
            continue
        if mb.t8x8:
            co = random_coeffs(rng, CAT_8X8, density, 0.02)
            if not any(co):
                co[rng.randint(0, 63)] = -1
            mb.blocks[(CAT_8X8, b8)] = co
        else:
            for k in range(4):
                mb.blocks[(CAT_4X4, 4 * b8 + k)] = random_coeffs(rng, CAT_4X4, density, 0.02)
    if mb.cbp_chroma:
        for c in range(2):
            mb.blocks[(CAT_CDC, c)] = random_coeffs(rng, CAT_CDC, 0.5, 0.0)
        if mb.cbp_chroma == 2:
            for k in range(8):
                mb.blocks[(CAT_CAC, k)] = random_coeffs(rng, CAT_CAC, density / 2, 0.0)
            if not any(any(mb.blocks[(CAT_CAC, k)]) for k in range(8)):
                mb.blocks[(CAT_CAC, 2)][0] = 1
    if mb.cbp_luma or mb.cbp_chroma:
        mb.qpd = rng.choice([0, 0, 1, -1, rng.randint(-26, 25)])
    return mb


def inter_job(rng, slice_type, chroma, t8x8, width, first, count, nref, direct8, stream):
    sl = Slice(width, first, chroma, t8x8, slice_type, nref, direct8)
    mbs = []
    for i in range(count):
        r = rng.random()
        if r < 0.2:
            mb = Mb(first + i, 'skip')
        elif r < 0.4:
            mb = random_mb(rng, first + i, chroma, t8x8, 0.3, 0.02)
        else:
            mb = random_inter_mb(rng, first + i, sl, 0.3)
        mbs.append(mb)
    prev = None
    beats = []
    for i, mb in enumerate(mbs):
        beats.extend(mb_beats(mb, chroma, slice_type))
        sl.code_mb(mb, i == count - 1, prev)
        prev = mb
    return dict(stream=stream, chroma=int(chroma), t8x8=int(t8x8), width=width,
                size=first + count + 3, first=first, beats=beats, bins=sl.bins, status=ST_OK,
                count=count, err=0, slice_type={'P': 0, 'B': 1}[slice_type], nref=nref,
                direct8=int(direct8))


def interlaced_job(rng, slice_type, chroma, t8x8, width, first, count, nref, direct8, stream,
                   mbaff, cut_top=False):
    """A field slice, or an MBAFF slice of count pairs from pair first.

    With cut_top the MBAFF records end after the top MB of one more pair, which
    fails the job at that MB.
    """
    first_mb = 2 * first if mbaff else first
    sl = Slice(width, first_mb, chroma, t8x8, slice_type, nref, direct8, not mbaff, mbaff)
    total = 2 * count + (2 if cut_top else 0) if mbaff else count
    mbs = []
    for i in range(total):
        addr = first_mb + i
        if mbaff and i % 2:
            field = mbs[-1].field
        else:
            field = mbaff and rng.random() < 0.5
        r = rng.random()
        if slice_type == 'I' or 0.25 <= r < 0.45:
            mb = random_mb(rng, addr, chroma, t8x8, 0.3, 0.02)
        elif r < 0.25:
            mb = Mb(addr, 'skip')
        else:
            mb = random_inter_mb(rng, addr, sl, 0.3, field)
        mb.field = field
        mbs.append(mb)
    prev = None
    beats = []
    if cut_top:
        mbs.pop()
    for i, mb in enumerate(mbs):
        if mbaff and i % 2 == 0 and i + 1 < len(mbs) and mb.kind == 'skip' and \
                mbs[i + 1].kind == 'skip':
            mb.field = mbs[i + 1].field = sl.inferred_field(mb.addr)
        if not (cut_top and i == len(mbs) - 1):
            sl.code_mb(mb, i == total - 1, prev)
        beats.extend(mb_beats(mb, chroma, slice_type))
        prev = mb
    rows = (first + count + width) // width + 1
    size = (2 if mbaff else 1) * width * rows
    job = dict(stream=stream, chroma=int(chroma), t8x8=int(t8x8), width=width, size=size,
               first=first, beats=beats, bins=sl.bins, status=ST_OK, count=total,
               err=0, slice_type={'P': 0, 'B': 1, 'I': 2}[slice_type], nref=nref,
               direct8=int(direct8), field_pic=int(not mbaff), mbaff=int(mbaff))
    if cut_top:
        job.update(bins=sl.bins + [('E', 0, 0)], status=ST_RECORD, count=2 * count,
                   err=first_mb + 2 * count, prefix=True)
    return job


def hand_mbs(first):
    """A short slice of hand-made MBs, width 3."""
    mbs = []
    # I_16x16 with DC only, prediction 2, chroma DC
    mb = Mb(first, 'i16')
    mb.i16_pred = 2
    mb.cbp_chroma = 1
    mb.chroma_pred = 1
    mb.qpd = -3
    mb.blocks[(CAT_DC, 0)] = [5, 0, -1, 1] + [0] * 12
    mb.blocks[(CAT_CDC, 0)] = [0, 0, 0, 2]
    mbs.append(mb)
    # I_NxN, 4x4, blocks in 8x8 1 and 2, chroma AC
    mb = Mb(first + 1, 'nxn')
    mb.pred = [(1, 0), (0, 5)] * 8
    mb.chroma_pred = 3
    mb.cbp_luma = 0b0110
    mb.cbp_chroma = 2
    mb.qpd = 25
    mb.blocks[(CAT_4X4, 4)] = [1] + [0] * 15
    mb.blocks[(CAT_4X4, 7)] = [0] * 15 + [-2]
    mb.blocks[(CAT_4X4, 9)] = [3, -1, 0, 0, 1] + [0] * 11
    mb.blocks[(CAT_CAC, 1)] = [0, 1] + [0] * 13
    mb.blocks[(CAT_CAC, 6)] = [0] * 14 + [1]
    mbs.append(mb)
    # I_NxN with the 8x8 transform and a deep level
    mb = Mb(first + 2, 'nxn')
    mb.t8x8 = True
    mb.pred = [(0, 7), (1, 0), (0, 0), (1, 0)]
    mb.cbp_luma = 0b1001
    mb.qpd = -26
    co = [0] * 64
    co[0], co[5], co[62] = 40, -1, 1
    mb.blocks[(CAT_8X8, 0)] = co
    co = [0] * 64
    co[63] = -32768
    mb.blocks[(CAT_8X8, 3)] = co
    mbs.append(mb)
    # I_PCM below the first MB, with alignment bits
    mb = Mb(first + 3, 'pcm')
    mb.pcm = [(7 * i + 3) & 0xff for i in range(384)]
    mb.pcm_align = 0b1010000
    mbs.append(mb)
    # I_16x16 with AC after the PCM MB
    mb = Mb(first + 4, 'i16')
    mb.i16_pred = 1
    mb.cbp_luma = 15
    mb.cbp_chroma = 0
    mb.blocks[(CAT_DC, 0)] = [0] * 16
    mb.blocks[(CAT_AC, 0)] = [1] + [0] * 14
    mb.blocks[(CAT_AC, 15)] = [0] * 14 + [14]
    mbs.append(mb)
    return mbs


def build_job(chroma, t8x8_mode, width, first, mbs):
    sl = Slice(width, first, chroma, t8x8_mode)
    prev = None
    beats = []
    for i, mb in enumerate(mbs):
        sl.code_mb(mb, i == len(mbs) - 1, prev)
        prev = mb
        beats.extend(mb_beats(mb, chroma))
    return sl.bins, beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    parser.add_argument('--no-mbaff', action='store_true',
                        help='leave out the MBAFF slices')
    parser.add_argument('--heavy', action='store_true',
                        help='one coefficient-heavy slice for the bin rate')
    parser.add_argument('--hi', action='store_true',
                        help='4:2:2 and 4:4:4 slices for tb_bin_hi instead')
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.hi:
        hi_main(args, rng)
        return
    jobs = []
    if args.heavy:
        mbs = [random_mb(rng, i, True, True, 0.6, 0.01) for i in range(40)]
        bins, beats = build_job(True, True, 8, 0, mbs)
        jobs.append(dict(stream=1, chroma=1, t8x8=1, width=8, size=40, first=0, beats=beats,
                         bins=bins, status=ST_OK, count=40, err=0))
        write_jobs(args.out, jobs)
        return

    # hand-made slice, 4:2:0 with the 8x8 transform
    bins, beats = build_job(True, True, 3, 0, hand_mbs(0))
    jobs.append(dict(stream=1, chroma=1, t8x8=1, width=3, size=9, first=0, beats=beats,
                     bins=bins, status=ST_OK, count=5, err=0))

    # random slices
    for j in range(6):
        chroma = j % 3 != 2
        t8 = j % 2 == 0
        width = rng.choice([1, 2, 3, 5, 11])
        first = rng.randint(0, 2 * width)
        n = rng.randint(3, 14)
        density = rng.choice([0.1, 0.3, 0.7])
        mbs = [random_mb(rng, first + i, chroma, t8, density, 0.05) for i in range(n)]
        bins, beats = build_job(chroma, t8, width, first, mbs)
        jobs.append(dict(stream=j % 2, chroma=int(chroma), t8x8=int(t8), width=width,
                         size=first + n + 5, first=first, beats=beats, bins=bins,
                         status=ST_OK, count=n, err=0))

    # P and B slices
    for j in range(8):
        slice_type = 'P' if j % 2 == 0 else 'B'
        width = rng.choice([1, 2, 3, 4, 7])
        jobs.append(inter_job(rng, slice_type, j % 4 != 3, j % 3 != 0, width,
                              rng.randint(0, width), rng.randint(4, 16),
                              (rng.choice([0, 1, 3, 7]), rng.choice([0, 2, 6])), j % 4 != 1, j % 2))

    # a bad MB address in the third MB ends the job with one END bundle
    first = 4
    mbs = [random_mb(rng, first + i, True, False, 0.3, 0.0) for i in range(4)]
    mbs[2].addr += 1
    sl = Slice(4, first, True, False)
    for i in range(2):
        sl.code_mb(mbs[i], False, mbs[i - 1] if i else None)
    beats = sum((mb_beats(mb, True) for mb in mbs), [])
    jobs.append(dict(stream=1, chroma=1, t8x8=0, width=4, size=40, first=first, beats=beats,
                     bins=sl.bins + [('E', 0, 0)], status=ST_RECORD, count=2, err=first + 2))

    # records that stop inside the second MB; the bins of the cut MB that
    # were already sent are not checked
    mbs = [random_mb(rng, 0, True, False, 0.5, 0.0), Mb(1, 'i16')]
    mbs[1].blocks = {(CAT_DC, 0): [1] * 16}
    sl = Slice(8, 0, True, False)
    sl.code_mb(mbs[0], False, None)
    beats = mb_beats(mbs[0], True) + mb_beats(mbs[1], True)[:2]
    jobs.append(dict(stream=0, chroma=1, t8x8=0, width=8, size=16, first=0, beats=beats,
                     bins=sl.bins + [('E', 0, 0)], status=ST_SHORT, count=1, err=1,
                     prefix=True))

    # invalid records: each breaks MB 2 of a valid slice
    def broken(name, kind, breaker, at_header):
        first = rng.randint(0, 6)
        mbs = [random_mb(rng, first + i, True, True, 0.3, 0.0) for i in range(2)]
        mbs.append(kind(first + 2))
        mbs.append(random_mb(rng, first + 3, True, True, 0.3, 0.0))
        sl = Slice(5, first, True, True)
        for i in range(2):
            sl.code_mb(mbs[i], False, mbs[i - 1] if i else None)
        beats = []
        for i, mb in enumerate(mbs):
            mb_b = mb_beats(mb, True)
            beats.extend(breaker(mb_b) if i == 2 else mb_b)
        jobs.append(dict(stream=rng.randint(0, 1), chroma=1, t8x8=1, width=5, size=first + 10,
                         first=first, beats=beats, bins=sl.bins + [('E', 0, 0)],
                         status=ST_RECORD, count=2, err=first + 2, prefix=not at_header,
                         name=name))

    def i16_ac(addr):
        mb = Mb(addr, 'i16')
        mb.cbp_luma = 15
        mb.qpd = 3
        mb.blocks[(CAT_DC, 0)] = [0] * 16
        mb.blocks[(CAT_AC, 2)] = [1, 0, 2] + [0] * 12
        mb.blocks[(CAT_AC, 3)] = [0, -1] + [0] * 13
        return mb

    def nxn_two(addr):
        mb = Mb(addr, 'nxn')
        mb.pred = [(1, 0)] * 16
        mb.cbp_luma = 1
        mb.blocks[(CAT_4X4, 0)] = [1] + [0] * 15
        mb.blocks[(CAT_4X4, 1)] = [0, 0, -4] + [0] * 13
        return mb

    def nxn_8x8(addr):
        mb = Mb(addr, 'nxn')
        mb.t8x8 = True
        mb.pred = [(1, 0)] * 4
        mb.cbp_luma = 3
        mb.blocks[(CAT_8X8, 0)] = [2] + [0] * 63
        mb.blocks[(CAT_8X8, 1)] = [0, 1] + [0] * 62
        return mb

    def pcm(addr):
        mb = Mb(addr, 'pcm')
        mb.pcm = [5] * 384
        return mb

    def field(beat, pos, width, value):
        mask = ((1 << width) - 1) << pos
        return (beat & ~mask) | (value << pos)

    def change(index, pos, width, value):
        def fn(b):
            b = list(b)
            b[index] = field(b[index], pos, width, value)
            return b
        return fn

    broken('header tag', i16_ac, change(0, 124, 4, 5), True)
    broken('qp delta 26', i16_ac, change(0, 32, 7, 26), True)
    broken('qp delta -27', i16_ac, change(0, 32, 7, 0x65), True)
    broken('8x8 flag on I_16x16', i16_ac, change(0, 25, 1, 1), True)
    broken('mb_type 26', i16_ac, change(0, 18, 6, 26), True)
    broken('skip in an I slice', i16_ac, change(0, 24, 1, 1), True)
    broken('blocks in I_PCM', pcm, change(0, 48, 6, 1), True)
    broken('intra tag', nxn_two, change(1, 124, 4, 4), False)
    broken('category 2 in I_16x16', i16_ac, change(1, 64, 4, 2), False)
    broken('AC bit 15', i16_ac, change(1, 15, 1, 1), False)
    broken('zero level', nxn_two, change(3, 0, 16, 0), False)
    broken('repeated block', nxn_two, lambda b: b[:2] + b[2:4] + b[2:4], False)

    def drop_second_8x8(b):
        b = list(b)
        b[0] = field(b[0], 48, 6, 1)
        return b[:4]
    broken('missing 8x8 block', nxn_8x8, drop_second_8x8, False)

    # P and B records that the syntax cannot code
    def broken_inter(name, slice_type, mutate, direct8=True):
        sl = Slice(4, 0, True, True, slice_type, (1, 1), direct8)
        mbs = [random_mb(rng, 0, True, True, 0.3, 0.0), Mb(1, 'skip')]
        bad = random_inter_mb(rng, 2, sl, 0.3)
        mutate(bad)
        for i in range(2):
            sl.code_mb(mbs[i], False, mbs[i - 1] if i else None)
        beats = mb_beats(mbs[0], True, slice_type) + mb_beats(mbs[1], True, slice_type)
        beats += mb_beats(bad, True, slice_type)
        jobs.append(dict(stream=1, chroma=1, t8x8=1, width=4, size=20, first=0, beats=beats,
                         bins=sl.bins + [('E', 0, 0)], status=ST_RECORD, count=2, err=2,
                         prefix=True, slice_type={'P': 0, 'B': 1}[slice_type], nref=(1, 1),
                         direct8=int(direct8), name=name))

    def p_8x8ref0(mb):
        mb.itype = 4
        mb.subs = [0, 1, 2, 3]

    def bad_sub(mb):
        mb.itype = 22
        mb.subs = [1, 13, 2, 3]

    def small_sub_t8x8(mb):
        mb.itype = 3
        mb.subs = [0, 1, 0, 0]
        mb.cbp_luma = 15
        mb.t8x8 = True
        mb.blocks = {(CAT_8X8, b): [1] + [0] * 63 for b in range(4)}

    def direct_t8x8(mb):
        mb.itype = 0
        mb.direct16 = True
        mb.cbp_luma = 1
        mb.t8x8 = True
        mb.blocks = {(CAT_8X8, 0): [1] + [0] * 63}

    broken_inter('P_8x8ref0 in CABAC', 'P', p_8x8ref0)
    broken_inter('sub_mb_type 13', 'B', bad_sub)
    broken_inter('8x8 transform over 8x4', 'P', small_sub_t8x8)
    broken_inter('8x8 transform on B_Direct_16x16', 'B', direct_t8x8, direct8=False)

    # input events: an abort, a cut packet, a bus error and a short last beat
    def event_job(event, stream, status, cut_mb=None):
        first = rng.randint(0, 3)
        mbs = [random_mb(rng, first + i, True, False, 0.3, 0.0) for i in range(5)]
        sl = Slice(3, first, True, False)
        per_mb = [mb_beats(mb, True) for mb in mbs]
        beats = sum(per_mb, [])
        job = dict(stream=stream, chroma=1, t8x8=0, width=3, size=first + 9, first=first,
                   beats=beats, status=status, event=event, prefix=True)
        if event == 1:
            job.update(at=len(per_mb[0]) + 1, count=-1, err=0, bins=[('E', 0, 0)])
        else:
            done = cut_mb if event == 2 else 4
            # a cut after the header of a one-beat record would fall between records
            while event == 2 and done < 4 and len(per_mb[done]) == 1:
                done += 1
            for i in range(done):
                sl.code_mb(mbs[i], False, mbs[i - 1] if i else None)
            job.update(at=sum(len(b) for b in per_mb[:done]) + (1 if event == 2 else 0),
                       count=done, err=first + done, bins=sl.bins + [('E', 0, 0)])
        jobs.append(job)

    event_job(1, 1, ST_ABORTED)
    event_job(1, 0, ST_ABORTED)
    event_job(2, 1, ST_SHORT, cut_mb=2)
    event_job(3, 0, 0x02)
    event_job(4, 0, ST_SHORT)

    # the packer reports an overflow
    bins, beats = build_job(True, False, 2, 0, [random_mb(rng, i, True, False, 0.3, 0.0)
                                                for i in range(3)])
    jobs.append(dict(stream=0, chroma=1, t8x8=0, width=2, size=4, first=0, beats=beats,
                     bins=bins, status=0x12, count=3, err=2, overflow=1))

    # a job aborted before it started drains its records
    mbs = [random_mb(rng, i, True, False, 0.3, 0.0) for i in range(3)]
    jobs.append(dict(stream=1, chroma=1, t8x8=0, width=4, size=40, first=0,
                     beats=sum((mb_beats(mb, True) for mb in mbs), []),
                     bins=[('E', 0, 0)], status=ST_ABORTED, count=0, err=0, abort=1))

    # an abort in the cycle the last record beat passes, or later: the whole slice is coded and
    # the job ends ABORTED at its last MB, on either input, and the job after it runs as usual
    for stream in (1, 0):
        for event in (6, 5, 5):
            mbs = [random_mb(rng, i, True, False, 0.3, 0.0) for i in range(4)]
            bins, beats = build_job(True, False, 2, 0, mbs)
            jobs.append(dict(stream=stream, chroma=1, t8x8=0, width=2, size=8, first=0,
                             beats=beats, bins=bins, status=ST_ABORTED, count=4, err=3,
                             event=event, at=rng.randint(0, 60)))
        mbs = [random_mb(rng, i, True, False, 0.3, 0.0) for i in range(3)]
        bins, beats = build_job(True, False, 3, 0, mbs)
        jobs.append(dict(stream=stream, chroma=1, t8x8=0, width=3, size=6, first=0, beats=beats,
                         bins=bins, status=ST_OK, count=3, err=0))

    # field pictures, with one reference or up to 32
    for j in range(6):
        slice_type = 'IPB'[j % 3]
        width = rng.choice([1, 2, 3, 5])
        nref = (rng.choice([0, 0, 2, 31]), rng.choice([0, 5]))
        jobs.append(interlaced_job(rng, slice_type, j % 4 != 3, j % 2 == 0, width,
                                   rng.randint(0, 2 * width), rng.randint(4, 14), nref,
                                   True, j % 2, False))

    # MBAFF frames: mixed pair flags, skipped pairs and inferred flags
    if not args.no_mbaff:
        for j in range(9):
            slice_type = 'IPB'[j % 3]
            width = rng.choice([1, 2, 3, 4])
            nref = (rng.choice([0, 0, 1, 15]), rng.choice([0, 3]))
            jobs.append(interlaced_job(rng, slice_type, j % 4 != 3, j % 2 == 0, width,
                                       rng.randint(0, width + 1), rng.randint(3, 3 * width + 2),
                                       nref, True, j % 2, True))
        for slice_type in 'IP':
            jobs.append(interlaced_job(rng, slice_type, True, True, 3, rng.randint(0, 2), 2,
                                       (1, 0), True, 1, True, cut_top=True))

    # 8x8 blocks that the CBP codes and the record leaves out, with later blocks behind them:
    # the job fails at that MB, and the job after it runs
    def chroma_blocks(mb):
        mb.cbp_chroma = 2
        mb.blocks[(CAT_CDC, 0)] = [0, 3, 0, 0]
        for k in (0, 1, 2, 3, 6):
            mb.blocks[(CAT_CAC, k)] = [0] * k + [-1] + [0] * (14 - k)

    def b_l1_no_luma(addr):
        mb = Mb(addr, 'inter')
        mb.itype = 2
        mb.setup_motion('B')
        mb.mvds = [(3, -2)]
        mb.t8x8 = True
        mb.cbp_luma = 8
        mb.qpd = 2
        chroma_blocks(mb)
        return mb

    jobs.append(dict(stream=1, chroma=1, t8x8=1, width=1, size=2, first=0,
                     beats=mb_beats(b_l1_no_luma(0), True, 'B') + mb_beats(Mb(1, 'skip'), True, 'B'),
                     bins=[('E', 0, 0)], status=ST_RECORD, count=0, err=0, prefix=True,
                     slice_type=1, direct8=0))
    mbs = [random_mb(rng, i, True, True, 0.3, 0.0) for i in range(2)]
    bins, beats = build_job(True, True, 2, 0, mbs)
    jobs.append(dict(stream=0, chroma=1, t8x8=1, width=2, size=4, first=0, beats=beats,
                     bins=bins, status=ST_OK, count=2, err=0))

    def nxn_gap_8x8(present, coded, chroma):
        def make(addr):
            mb = Mb(addr, 'nxn')
            mb.t8x8 = True
            mb.pred = [(1, 0)] * 4
            mb.cbp_luma = coded
            for b8 in present:
                mb.blocks[(CAT_8X8, b8)] = [0] * b8 + [1 + b8] + [0] * (63 - b8)
            if chroma:
                chroma_blocks(mb)
            return mb
        return make

    broken('8x8 block 1 missing before chroma', nxn_gap_8x8((0,), 0b0011, True),
           lambda b: b, False)
    broken('8x8 block 0 missing before block 2', nxn_gap_8x8((2,), 0b0101, False),
           lambda b: b, False)
    broken('8x8 blocks 1 and 3 missing before chroma', nxn_gap_8x8((0, 2), 0b1111, True),
           lambda b: b, False)

    write_jobs(args.out, jobs)


# 4:2:2 AND 4:4:4 SLICES, FED TO THE BINARIZER WITHOUT THE RECORD READER
RB_HDR, RB_INTRA, RB_INTER, RB_MVD, RB_PCM, RB_BLOCK, RB_LEVEL = range(7)
PCM_SAMPLES = {0: 256, 1: 384, 2: 512, 3: 768}


def mb_kinds(mb, wide=False):
    """Record beat kinds of mb_beats, as the record reader labels them."""
    if mb.kind == 'skip':
        return [RB_HDR]
    kinds = [RB_HDR]
    if mb.kind == 'nxn':
        kinds.append(RB_INTRA)
    if mb.kind == 'inter' and not mb.direct16:
        kinds += [RB_INTER] + [RB_MVD] * ((len(mb.mvds) + 3) // 4)
    if mb.kind == 'pcm':
        kinds += [RB_PCM] * (len(mb.pcm) // (8 if wide else 16))
    per_beat = 4 if wide else 8
    for (cat, idx), v in sorted(mb.blocks.items(), key=lambda kv: order(kv[0])):
        n = sum(1 for c in v if c)
        if n:
            kinds += [RB_BLOCK] + [RB_LEVEL] * ((n + per_beat - 1) // per_beat)
    return kinds


def pcm_items(samples, depths, wide):
    """RAW bundles of PCM samples: BitDepth bits each, most significant first, in bytes."""
    items = []
    per_beat = 8 if wide else 16
    for b in range(len(samples) // per_beat):
        group = samples[per_beat * b:per_beat * (b + 1)]
        depth = 8 + (depths[0] if per_beat * b < 256 else depths[1])
        if not wide:
            depth = 8
        bits = ''.join(format(v, '0%db' % depth) for v in group)
        data = [int(bits[8 * k:8 * k + 8], 2) for k in range(len(bits) // 8)]
        data += [0] * (16 - len(data))
        words = [data[4 * k] | data[4 * k + 1] << 8 | data[4 * k + 2] << 16 | data[4 * k + 3] << 24
                 for k in range(4)]
        items.append(('W', len(bits) // 8, words[0]))
        for k in range(1, 4):
            items.append(('w', k, words[k]))
    return items


def level_limit(cat, depths):
    depth = 8 + (depths[0] if cat in (0, 1, 2, 5) else depths[1])
    return 1 << (7 + depth)


def widen_levels(rng, mb, depths):
    """Make some levels of an MB as large as its component's depth allows."""
    for (cat, idx), coeffs in mb.blocks.items():
        limit = level_limit(cat, depths)
        for i, v in enumerate(coeffs):
            if v and rng.random() < 0.08:
                mag = rng.choice([limit - 1, limit, rng.randint(1, limit), 65548, 65549, 65550,
                                  rng.randint(32768, 70000)])
                mag = min(mag, limit)
                coeffs[i] = -mag if rng.random() < 0.5 else min(mag, limit - 1)


def add_hi_residual(rng, mb, fmt, density, big):
    """Replace the chroma of an MB made for 4:0:0 or 4:2:0 with that of fmt."""
    for key in [k for k in mb.blocks if k[0] in (CAT_CDC, CAT_CAC)]:
        del mb.blocks[key]
    mb.cbp_chroma = 0
    if mb.kind == 'pcm':
        mb.pcm = [rng.randint(0, 255) for _ in range(PCM_SAMPLES[fmt])]
        return
    if mb.kind == 'skip':
        return
    if fmt == 0:
        return
    if fmt in (1, 2):
        blocks = 8 * fmt
        if mb.kind in ('nxn', 'i16'):
            mb.chroma_pred = rng.randint(0, 3)
        mb.cbp_chroma = rng.randint(0, 2)
        if mb.cbp_chroma:
            for c in range(2):
                mb.blocks[(CAT_CDC, c)] = sum((random_coeffs(rng, CAT_CDC, 0.5, big)
                                               for _ in range(fmt)), [])
            if mb.cbp_chroma == 2:
                for k in range(blocks):
                    mb.blocks[(CAT_CAC, k)] = random_coeffs(rng, CAT_CAC, density / 2, big)
                if not any(any(mb.blocks[(CAT_CAC, k)]) for k in range(blocks)):
                    mb.blocks[(CAT_CAC, rng.randint(0, blocks - 1))][0] = 1
        return
    # 4:4:4: Cb and Cr as luma, and an 8x8 block may hold no coefficient
    for plane in (1, 2):
        dc, ac, b4, b8 = PLANE_CATS[plane]
        if mb.kind == 'i16':
            mb.blocks[(dc, 0)] = random_coeffs(rng, dc, density, big) if rng.random() < 0.7 else [0] * 16
        for blk8 in range(4):
            if not (mb.cbp_luma >> blk8) & 1:
                continue
            if mb.t8x8:
                mb.blocks[(b8, blk8)] = random_coeffs(rng, b8, density, big) if rng.random() < 0.7 \
                    else [0] * 64
            else:
                for k in range(4):
                    cat = ac if mb.kind == 'i16' else b4
                    mb.blocks[(cat, 4 * blk8 + k)] = random_coeffs(rng, cat, density, big)
    if mb.t8x8 and rng.random() < 0.3:
        for blk8 in range(4):
            if (CAT_8X8, blk8) in mb.blocks and rng.random() < 0.5:
                mb.blocks[(CAT_8X8, blk8)] = [0] * 64


def hi_job(rng, fmt, slice_type, t8x8, width, first, count, field_pic=False, depths=(0, 0)):
    sl = Slice(width, first, fmt in (1, 2), t8x8, slice_type, (rng.choice([0, 2]), 0), True,
               field_pic=field_pic, fmt=fmt)
    wide = depths[0] > 0 or (fmt > 0 and depths[1] > 0)
    sl.depths = depths
    sl.wide = wide
    density = rng.choice([0.1, 0.3, 0.6])
    qp_max = 25 + 3 * depths[0]
    mbs = []
    for i in range(count):
        r = rng.random()
        if slice_type == 'P' and r < 0.15:
            mb = Mb(first + i, 'skip')
        elif slice_type == 'P' and r < 0.55:
            mb = random_inter_mb(rng, first + i, sl, density)
        else:
            mb = random_mb(rng, first + i, False, t8x8, density, 0.03)
        add_hi_residual(rng, mb, fmt, density, 0.03)
        if mb.kind == 'pcm':
            n_luma = 256
            mb.pcm = [rng.randint(0, (1 << (8 + depths[0 if k < n_luma else 1])) - 1)
                      for k in range(PCM_SAMPLES[fmt])]
        if wide:
            widen_levels(rng, mb, depths)
        if mb.kind not in ('pcm', 'skip') and rng.random() < 0.3:
            mb.qpd = rng.choice([qp_max, -qp_max - 1, rng.randint(-qp_max - 1, qp_max)])
        mbs.append(mb)
    beats = []
    prev = None
    for i, mb in enumerate(mbs):
        sl.code_mb(mb, i == count - 1, prev)
        prev = mb
        data = mb_beats(mb, fmt in (1, 2), slice_type, wide)
        kinds = mb_kinds(mb, wide)
        assert len(data) == len(kinds)
        for k, (kind, word) in enumerate(zip(kinds, data)):
            beats.append((kind, int(k == len(data) - 1), int(i == count - 1 and k == len(data) - 1),
                          word))
    return dict(fmt=fmt, t8x8=int(t8x8), width=width, first=first,
                slice_type={'P': 0, 'B': 1, 'I': 2}[slice_type], nref=sl.nref, field_pic=int(field_pic),
                depths=depths, beats=beats, bins=sl.bins)


def write_hi_jobs(path, jobs):
    with open(path, 'w') as f:
        for job in jobs:
            f.write('JOB %d %d %d %d %d %d %d %d %d %d %d %d\n' % (
                job['fmt'], job['t8x8'], job['width'], job['first'], job['slice_type'],
                job['nref'][0], job['nref'][1], job['field_pic'], job['depths'][0], job['depths'][1],
                len(job['beats']), len(job['bins'])))
            for kind, mb_last, slice_last, word in job['beats']:
                f.write('RB %d %d %d %032x\n' % (kind, mb_last, slice_last, word))
            for kind, a, b in job['bins']:
                f.write('BIN %d %d %d\n' % (ord(kind), a, b))


def hi_main(args, rng):
    jobs = []
    for fmt in (2, 3):
        for j in range(6):
            slice_type = 'I' if j % 2 == 0 else 'P'
            width = rng.choice([1, 2, 3, 5])
            jobs.append(hi_job(rng, fmt, slice_type, j % 3 != 1, width, rng.randint(0, width),
                               rng.randint(3, 12), field_pic=(j == 4)))
    # depths above 8 in every format, with a chroma depth that only 4:0:0 ignores
    for fmt, depths in ((0, (2, 5)), (0, (0, 6)), (1, (6, 6)), (1, (0, 1)), (2, (1, 4)), (3, (6, 0)),
                        (3, (3, 6))):
        width = rng.choice([1, 2, 3])
        jobs.append(hi_job(rng, fmt, rng.choice('IP'), rng.random() < 0.5, width,
                           rng.randint(0, width), rng.randint(3, 8), depths=depths))
    write_hi_jobs(args.out, jobs)


def write_jobs(path, jobs):
    with open(path, 'w') as f:
        for job in jobs:
            nref = job.get('nref', (0, 0))
            f.write('JOB %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n' % (
                job['stream'], job['chroma'], job['t8x8'], job['width'], job['size'],
                job['first'], len(job['beats']), len(job['bins']), job['status'], job['count'],
                job['err'], int(job.get('prefix', False)), job.get('abort', 0),
                job.get('slice_type', 2), nref[0], nref[1], job.get('direct8', 1),
                job.get('event', 0), job.get('at', 0), job.get('overflow', 0),
                job.get('field_pic', 0), job.get('mbaff', 0)))
            for i, beat in enumerate(job['beats']):
                f.write('BEAT %d %032x\n' % (int(i == len(job['beats']) - 1), beat))
            for kind, a, b in job['bins']:
                f.write('BIN %d %d %d\n' % (ord(kind), a, b))


if __name__ == '__main__':
    main()
