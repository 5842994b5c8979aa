"""Double-precision model of one Itabuna-G2D job, read from a testbench job dump."""

import os

import numpy as np

FILL, BLEND, ROP = 0, 1, 2
ARGB8888, RGB888, RGB565, ARGB1555, ARGB4444, A8, A1 = 0, 1, 2, 3, 4, 5, 6
MONO1, MONO2, MONO4, MONO8, CLUT8 = 7, 8, 9, 10, 11
YUV444, YUV422, YUV420_2P = 12, 13, 14
YUV_FORMATS = (YUV444, YUV422, YUV420_2P)
STEP_ONE = 1 << 24
BYTES_PER_PIXEL = {ARGB8888: 4, RGB888: 3, RGB565: 2, ARGB1555: 2, ARGB4444: 2, A8: 1, MONO8: 1,
                   CLUT8: 1, YUV444: 4, YUV422: 2, YUV420_2P: 1}
SUB_BYTE_BITS = {A1: 1, MONO1: 1, MONO2: 2, MONO4: 4}
ROTATED_MODES = (1, 3, 6, 7)


class NotModelled(Exception):
    """The job uses something this model does not cover."""


class Surface:
    def __init__(self, fields, name):
        def get(key):
            return int(fields[f"{name}.{key}"], 0)

        self.name = name
        self.base = get("base")
        self.fmt = get("format")
        self.premult = get("premult")
        self.solid = get("solid")
        self.swizzle = get("swizzle")
        self.stride = get("stride")
        self.width = get("width")
        self.height = get("height")
        self.x = get("x")
        self.y = get("y")
        self.w = get("w")
        self.h = get("h")
        self.file = fields.get(f"{name}.file")
        self.span_lo = int(fields.get(f"{name}.span_lo", "0"))
        self.row_bytes = int(fields.get(f"{name}.row_bytes", "0"))
        self.rows = int(fields.get(f"{name}.rows", "0"))
        self.base1 = int(fields.get(f"{name}.base1", "0"), 0)
        self.stride1 = int(fields.get(f"{name}.stride1", "0"), 0)
        self.chroma_file = fields.get(f"{name}_p1.file")
        self.chroma_span_lo = int(fields.get(f"{name}_p1.span_lo", "0"))
        self.chroma_row_bytes = int(fields.get(f"{name}_p1.row_bytes", "0"))
        self.chroma_rows = int(fields.get(f"{name}_p1.rows", "0"))

    @property
    def bpp(self):
        return BYTES_PER_PIXEL.get(self.fmt, 0)


class Job:
    def __init__(self, path):
        self.path = path
        self.name = os.path.basename(path.rstrip("/"))
        self.fields = {}
        with open(os.path.join(path, "job.txt")) as handle:
            for line in handle:
                if "=" in line:
                    key, value = line.rstrip("\n").split("=", 1)
                    self.fields[key] = value
        f = self.fields

        def num(key):
            return int(f[key], 0)

        self.op = num("op")
        self.rule = num("rule")
        self.rop3 = num("rop3")
        self.mode = num("mode")
        self.src1_en = num("src1_en")
        self.src2_en = num("src2_en")
        self.src2_is_dst = num("src2_is_dst")
        self.mask_en = num("mask_en")
        self.repeat = num("repeat")
        self.dither = num("dither")
        self.fill = num("fill")
        self.galpha = num("galpha")
        self.csc = (num("csc1"), num("csc2"), num("cscd"))
        self.filter = num("filter")
        self.brush = num("brush")
        self.brush_fg = num("brush_fg")
        self.brush_bg = num("brush_bg")
        self.brush_ox = num("brush_ox")
        self.brush_oy = num("brush_oy")
        self.steps = {1: (num("s1_hstep"), num("s1_vstep")), 2: (num("s2_hstep"), num("s2_vstep"))}
        self.clip_en = num("clip_en")
        self.clips = [tuple(int(v) for v in f[f"clip{k}"].split(",")) for k in range(4)]
        self.src1 = Surface(f, "src1")
        self.src2 = Surface(f, "src2")
        self.mask = Surface(f, "mask")
        self.dst = Surface(f, "dst")
        self.region_lo = num("region.lo")
        self.region_bytes = num("region.bytes")
        self.load_clut = int(f.get("load_clut", "0"), 0)
        self.load_coef = int(f.get("load_coef", "0"), 0)
        self.tables = Tables(self.read_bin(f["tables.file"])) if "tables.file" in f else None
        self.before = self.read_bin("dst_before.bin")
        self.after = self.read_bin("dst_after.bin")
        flags = self.read_bin("flags.bin")
        self.own = (flags & 2) != 0
        self.other = ((flags & 1) != 0) & ~self.own

    def read_bin(self, name):
        with open(os.path.join(self.path, name), "rb") as handle:
            return np.frombuffer(handle.read(), dtype=np.uint8)

    # Surfaces the job reads
    def reads_src1(self):
        return self.op != FILL and self.src1_en and not self.src1.solid

    def reads_src2(self):
        return self.op != FILL and self.src2_en and not self.src2_is_dst and not self.src2.solid

    def reads_back(self):
        return self.op != FILL and self.src2_en and self.src2_is_dst

    def formats_used(self):
        used = [self.dst.fmt]
        if self.reads_src1():
            used.append(self.src1.fmt)
        if self.reads_src2():
            used.append(self.src2.fmt)
        return used

    def uses_yuv(self):
        return any(fmt in YUV_FORMATS for fmt in self.formats_used())

    def polyphase(self, source):
        """Some axis of the source is filtered by the polyphase filter."""
        hstep, vstep = self.steps[source]
        hpoly = (self.filter >> (2 * (source - 1))) & 1
        vpoly = (self.filter >> (2 * (source - 1) + 1)) & 1
        return bool((hstep != STEP_ONE and hpoly) or (vstep != STEP_ONE and vpoly))

    def scaled(self, source):
        return self.steps[source] != (STEP_ONE, STEP_ONE)

    def image_size(self):
        if self.mode in ROTATED_MODES:
            return self.dst.h, self.dst.w
        return self.dst.w, self.dst.h

    def window(self):
        d = self.dst
        return d.x, d.y, min(d.x + d.w, d.width), min(d.y + d.h, d.height)

    def copy_rule(self):
        """BLEND SRC of one premultiplied source onto a premultiplied destination."""
        return (self.op == BLEND and self.rule == 1 and self.galpha == 255 and not self.mask_en
                and self.src1_en and self.src1.premult and self.dst.premult)

    def pure_copy(self):
        return self.copy_rule() and not self.scaled(1)


# Tables

class Tables:
    """CLUT, filter taps and custom CSC of a table block, as real numbers."""

    def __init__(self, block):
        block = block.astype(np.int64)
        words = block[0:0x400].reshape(256, 4)
        self.clut = np.stack([words[:, 3], words[:, 2], words[:, 1], words[:, 0]], axis=-1).astype(np.float64)

        def halves(lo, count):
            raw = block[lo:lo + 2 * count:2] | (block[lo + 1:lo + 2 * count:2] << 8)
            return raw

        def taps(raw):
            value = raw & 0x3FF
            return np.where(value >= 512, value - 1024, value) / 256.0

        self.hcoef = taps(halves(0x400, 512)).reshape(64, 8)
        self.vcoef = taps(halves(0x800, 256)).reshape(64, 4)

        def signed(raw):
            return np.where(raw >= 32768, raw - 65536, raw).astype(np.float64)

        self.matrix = signed(halves(0xA00, 9)).reshape(3, 3) / 8192.0
        self.offset_in = signed(halves(0xA12, 3))
        self.offset_out = signed(halves(0xA18, 3))


# Colour conversion from the standard Kr and Kb constants

KR_KB = {1: (0.299, 0.114), 3: (0.2126, 0.0722), 5: (0.2627, 0.0593)}


def yuv_to_rgb(yuv, code, job):
    """(..., 3) Y, U, V to (..., 3) R, G, B in 0..255, unrounded."""
    y, u, v = yuv[..., 0], yuv[..., 1], yuv[..., 2]
    if code == 0:
        return np.stack([v, y, u], axis=-1)
    if code == 7:
        if job.tables is None:
            raise NotModelled("custom CSC without a loaded table")
        t = job.tables
        rgb = np.einsum("ij,...j->...i", t.matrix, yuv - t.offset_in) + t.offset_out
        return np.clip(rgb, 0.0, 255.0)
    if code not in (1, 2, 3, 4, 5, 6):
        raise NotModelled(f"CSC code {code}")
    kr, kb = KR_KB[code - 1 + (code % 2)]
    kg = 1.0 - kr - kb
    if code % 2 == 0:
        luma = (y - 16.0) * 255.0 / 219.0
        cb = (u - 128.0) * 255.0 / 224.0
        cr = (v - 128.0) * 255.0 / 224.0
    else:
        luma, cb, cr = y, u - 128.0, v - 128.0
    r = luma + 2.0 * (1.0 - kr) * cr
    b = luma + 2.0 * (1.0 - kb) * cb
    g = (luma - kr * r - kb * b) / kg
    return np.clip(np.stack([r, g, b], axis=-1), 0.0, 255.0)


def chroma_rows(surface, job, region=None):
    """Chroma plane bytes of a two-plane 4:2:0 rect as (rows, pairs, 2) U, V. Bytes inside the
    destination region are taken from region, which holds memory as earlier tiles left it."""
    if surface.chroma_file is None:
        raise NotModelled(f"{surface.name} chroma was not dumped")
    data = np.fromfile(os.path.join(job.path, surface.chroma_file), dtype=np.uint8)
    data = data.reshape(surface.chroma_rows, surface.chroma_row_bytes)
    if region is not None:
        line = surface.base1 + ((surface.y >> 1) + np.arange(surface.chroma_rows, dtype=np.int64)) * surface.stride1
        address = line[:, None] + surface.chroma_span_lo + np.arange(surface.chroma_row_bytes, dtype=np.int64)
        offset = address - job.region_lo
        inside = (offset >= 0) & (offset < len(region))
        data = data.copy()
        data[inside] = region[offset[inside]]
    return pair_order(data.reshape(surface.chroma_rows, -1, 2).astype(np.float64), surface)


def pair_order(data, surface):
    """U, V of chroma byte pairs, whose order the swizzle bit 0 sets."""
    return data[..., ::-1] if surface.swizzle & 1 else data


def upsample_columns(chroma, x0, w):
    """Pairs (..., k, 2) serving pixels x0 .. x0 + w - 1 to one value per pixel (..., w, 2).
    Upsampled chroma is exact, as specified."""
    x = x0 + np.arange(w)
    k = (x >> 1) - (x0 >> 1)
    last = chroma.shape[-2] - 1
    near = chroma[..., k, :]
    right = chroma[..., np.minimum(k + 1, last), :]
    return np.where((x % 2 == 0)[:, None], near, (near + right) / 2.0)


def decode_yuv(surface, rows, job, code, chroma=None):
    fmt, h, w = surface.fmt, rows.shape[0], surface.w
    alpha = np.full((h, w), 255.0)
    if fmt == YUV444:
        pixels = rows[:, : w * 4].reshape(h, w, 4).astype(np.int64)
        ayuv = argb_from_swizzle(pixels, surface.swizzle).astype(np.float64)
        alpha, yuv = ayuv[..., 0], ayuv[..., 1:]
    elif fmt == YUV422:
        pairs = rows.reshape(h, -1, 4).astype(np.int64)
        words = argb_from_swizzle(pairs, surface.swizzle).astype(np.float64)
        x = surface.x + np.arange(w)
        k = (x >> 1) - (surface.x >> 1)
        luma = np.where(x % 2 == 0, words[:, k, 0], words[:, k, 2])
        chroma = upsample_columns(words[..., [1, 3]], surface.x, w)
        yuv = np.concatenate([luma[..., None], chroma], axis=-1)
    else:
        luma = rows[:, :w].astype(np.float64)
        y = surface.y + np.arange(h)
        j = (y >> 1) - (surface.y >> 1)
        far = np.clip(np.where(y % 2 == 1, j + 1, j - 1), 0, chroma.shape[0] - 1)
        vertical = (3.0 * chroma[j] + chroma[far]) / 4.0
        yuv = np.concatenate([luma[..., None], upsample_columns(vertical, surface.x, w)], axis=-1)
    out = np.zeros((h, w, 4))
    out[..., 0] = alpha
    out[..., 1:] = yuv_to_rgb(yuv, code, job)
    return out


# Decoding

def widen(value, bits):
    """Bit replication to 8 bits, which for 1, 2 and 4 bits is exactly v * 255 / (2**n - 1)."""
    value = value.astype(np.int64)
    if bits in (5, 6):
        return ((value << (8 - bits)) | (value >> (2 * bits - 8))).astype(np.float64)
    return np.floor(value.astype(np.float64) * 255.0 / ((1 << bits) - 1) + 0.5)


def argb_from_swizzle(raw, swizzle):
    """raw is (h, w, 4) bytes in memory order; returns (h, w, 4) as A, R, G, B."""
    positions = [(swizzle >> shift) & 3 for shift in (6, 4, 2, 0)]
    if sorted(positions) != [0, 1, 2, 3]:
        raise NotModelled(f"swizzle 0x{swizzle:02x} is not a permutation")
    return raw[:, :, positions]


def swizzle_from_argb(argb, swizzle):
    positions = [(swizzle >> shift) & 3 for shift in (6, 4, 2, 0)]
    raw = np.zeros_like(argb)
    for component, position in enumerate(positions):
        raw[..., position] = argb[..., component]
    return raw


def decode_rows(surface, rows, job, code=0, chroma=None):
    """Decode rows (h, row_bytes) of a rect to ARGB values 0..255 as float (h, w, 4). The chroma
    of a two-plane 4:2:0 rect comes as (rows, pairs, 2) U, V."""
    fmt, h, w = surface.fmt, rows.shape[0], surface.w
    out = np.zeros((h, w, 4))
    if fmt in YUV_FORMATS:
        return decode_yuv(surface, rows, job, code, chroma)
    if fmt == CLUT8:
        if job.tables is None:
            raise NotModelled("CLUT8 source without a loaded CLUT")
        return job.tables.clut[rows[:, :w].astype(np.int64)]
    if fmt in SUB_BYTE_BITS:
        bits = SUB_BYTE_BITS[fmt]
        unpacked = np.unpackbits(rows, axis=1)
        first = (surface.x * bits) - 8 * surface.span_lo
        columns = first + bits * np.arange(w)
        value = np.zeros((h, w), dtype=np.int64)
        for bit in range(bits):
            value = (value << 1) | unpacked[:, columns + bit]
        weight = widen(value, bits)
        if fmt == A1:
            out[..., 0] = weight
            return out
        return expand(weight, job)
    bpp = surface.bpp
    pixels = rows[:, : w * bpp].reshape(h, w, bpp).astype(np.int64)
    if fmt == ARGB8888:
        return argb_from_swizzle(pixels, surface.swizzle).astype(np.float64)
    if fmt == RGB888:
        out[..., 0] = 255
        out[..., 1], out[..., 2], out[..., 3] = pixels[..., 2], pixels[..., 1], pixels[..., 0]
        return out
    if fmt == A8:
        out[..., 0] = pixels[..., 0]
        return out
    if fmt == MONO8:
        return expand(pixels[..., 0].astype(np.float64), job)
    word = pixels[..., 0] | (pixels[..., 1] << 8)
    if fmt == RGB565:
        out[..., 0] = 255
        out[..., 1] = widen(word >> 11, 5)
        out[..., 2] = widen((word >> 5) & 63, 6)
        out[..., 3] = widen(word & 31, 5)
    elif fmt == ARGB1555:
        out[..., 0] = 255.0 * (word >> 15)
        out[..., 1] = widen((word >> 10) & 31, 5)
        out[..., 2] = widen((word >> 5) & 31, 5)
        out[..., 3] = widen(word & 31, 5)
    elif fmt == ARGB4444:
        for component, shift in enumerate((12, 8, 4, 0)):
            out[..., component] = widen((word >> shift) & 15, 4)
    else:
        raise NotModelled(f"source format {fmt}")
    return out


def expand(weight, job):
    """Colour expansion between the brush colours, as a real-valued mix."""
    fg = np.array([(job.brush_fg >> s) & 255 for s in (24, 16, 8, 0)], dtype=np.float64)
    bg = np.array([(job.brush_bg >> s) & 255 for s in (24, 16, 8, 0)], dtype=np.float64)
    w = weight[..., None] / 255.0
    return fg * w + bg * (1.0 - w)


def solid_color(value):
    return np.array([(value >> s) & 255 for s in (24, 16, 8, 0)], dtype=np.float64)


def source_rows(job, surface, region):
    """Rect bytes of a source, with bytes inside the destination region taken from region."""
    if surface.file is None:
        raise NotModelled(f"{surface.name} was not dumped")
    rows = np.fromfile(os.path.join(job.path, surface.file), dtype=np.uint8)
    rows = rows.reshape(surface.rows, surface.row_bytes).copy()
    line = surface.base + (surface.y + np.arange(surface.rows, dtype=np.int64)) * surface.stride
    address = line[:, None] + surface.span_lo + np.arange(surface.row_bytes, dtype=np.int64)[None, :]
    offset = address - job.region_lo
    inside = (offset >= 0) & (offset < len(region))
    rows[inside] = region[offset[inside]]
    return rows


def decode_source(job, surface, region, code=0):
    if surface.solid:
        return np.broadcast_to(solid_color(surface.base & 0xFFFFFFFF), (1, 1, 4)).copy()
    chroma = chroma_rows(surface, job, region) if surface.fmt == YUV420_2P else None
    return decode_rows(surface, source_rows(job, surface, region), job, code, chroma)


# Scaling

def sample_index(k, n, wrap):
    return np.mod(k, n) if wrap else np.clip(k, 0, n - 1)


def area_weights(step, n_out, n_in, wrap):
    """Row u holds the share of every input sample in the interval [u*s, (u+1)*s)."""
    if step == STEP_ONE:
        weights = np.zeros((n_out, n_in))
        weights[np.arange(n_out), sample_index(np.arange(n_out), n_in, wrap)] = 1.0
        return weights
    s = step / float(STEP_ONE)
    weights = np.zeros((n_out, n_in))
    for u in range(n_out):
        a, b = u * s, (u + 1) * s
        first, last = int(np.floor(a)), int(np.ceil(b))
        k = np.arange(first, last)
        frag = np.minimum(b, k + 1.0) - np.maximum(a, k.astype(np.float64))
        np.add.at(weights[u], sample_index(k, n_in, wrap), frag / s)
    return weights


def poly_weights(step, n_out, n_in, wrap, coef, centre):
    """Row u holds the polyphase taps at the centre of output pixel u."""
    weights = np.zeros((n_out, n_in))
    for u in range(n_out):
        pos = u * step + (step >> 1) - (1 << 23)
        i, phase = pos >> 24, (pos >> 18) & 63
        k = np.arange(coef.shape[1])
        np.add.at(weights[u], sample_index(i - centre + k, n_in, wrap), coef[phase])
    return weights


def intermediate(job, surface, source, region):
    """Source image scaled to the W' x H' intermediate image, unrounded. A polyphase pass
    clamps to 0..255 as specified, the horizontal one ahead of the vertical pass."""
    wp, hp = job.image_size()
    pixels = decode_source(job, surface, region, job.csc[source - 1])
    if surface.solid:
        return np.broadcast_to(pixels[0, 0], (hp, wp, 4)).copy()
    hstep, vstep = job.steps[source]
    hpoly = (job.filter >> (2 * (source - 1))) & 1 and hstep != STEP_ONE
    vpoly = (job.filter >> (2 * (source - 1) + 1)) & 1 and vstep != STEP_ONE
    if (hpoly or vpoly) and job.tables is None:
        raise NotModelled("polyphase filtering without loaded coefficients")
    if hpoly:
        horizontal = poly_weights(hstep, wp, surface.w, job.repeat, job.tables.hcoef, 3)
    else:
        horizontal = area_weights(hstep, wp, surface.w, job.repeat)
    if vpoly:
        vertical = poly_weights(vstep, hp, surface.h, job.repeat, job.tables.vcoef, 1)
    else:
        vertical = area_weights(vstep, hp, surface.h, job.repeat)
    rows = np.einsum("jic,ui->juc", pixels, horizontal)
    if hpoly:
        rows = np.clip(rows, 0.0, 255.0)
    image = np.einsum("vj,juc->vuc", vertical, rows)
    return np.clip(image, 0.0, 255.0) if vpoly else image


def map_mode(mode, width, height):
    """Index arrays (v, u) of the intermediate pixel for every image pixel (y, x)."""
    wp, hp = (height, width) if mode in ROTATED_MODES else (width, height)
    y, x = np.meshgrid(np.arange(height), np.arange(width), indexing="ij")
    table = {
        0: (y, x),
        1: (hp - 1 - x, y),
        2: (hp - 1 - y, wp - 1 - x),
        3: (x, wp - 1 - y),
        4: (hp - 1 - y, x),
        5: (y, wp - 1 - x),
        6: (hp - 1 - x, wp - 1 - y),
        7: (x, y),
    }
    return table[mode]


# Composition in real numbers, components in 0..1

def pd_factors(rule, alpha_s, alpha_d):
    one = np.ones_like(alpha_s)
    zero = np.zeros_like(alpha_s)
    table = {
        0: (zero, zero), 1: (one, zero), 2: (zero, one),
        3: (one, 1 - alpha_s), 4: (1 - alpha_d, one),
        5: (alpha_d, zero), 6: (zero, alpha_s),
        7: (1 - alpha_d, zero), 8: (zero, 1 - alpha_s),
        9: (alpha_d, 1 - alpha_s), 10: (1 - alpha_d, alpha_s),
        11: (1 - alpha_d, 1 - alpha_s), 12: (one, one),
    }
    if rule not in table:
        raise NotModelled(f"Porter-Duff rule {rule}")
    return table[rule]


def premultiply(pixels):
    out = pixels.copy()
    out[..., 1:] *= pixels[..., :1]
    return out


def compose(job, source, dest, mask):
    """Premultiplied result of BLEND for every image pixel, all in 0..1."""
    s = source / 255.0
    d = dest / 255.0
    if not job.src1.premult:
        s = premultiply(s)
    dest_premult = job.dst.premult if job.src2_is_dst else job.src2.premult
    if not dest_premult:
        d = premultiply(d)
    s = s * (job.galpha / 255.0)
    if job.mask_en:
        s = s * (mask[..., None] / 255.0)
    fs, fd = pd_factors(job.rule, s[..., 0], d[..., 0])
    return np.minimum(1.0, s * fs[..., None] + d * fd[..., None])


def rop_range(job, expected):
    """Lowest and highest ROP result per component over operands within 2 LSB of the model's
    real values. The read back is exact unless the destination is a YUV format."""
    brush, source, dest = expected.rop_inputs
    base_s = np.rint(source).astype(np.int64)
    base_d = np.rint(dest).astype(np.int64)
    inexact_d = (job.src2_en and not job.src2_is_dst) or (job.src2_is_dst and job.dst.fmt in YUV_FORMATS)
    lo = hi = None
    for ds in range(-2, 3):
        for dd in range(-2, 3) if inexact_d else (0,):
            out = rop3(job.rop3, brush, np.clip(base_s + ds, 0, 255), np.clip(base_d + dd, 0, 255))
            lo = out if lo is None else np.minimum(lo, out)
            hi = out if hi is None else np.maximum(hi, out)
    return lo.astype(np.float64), hi.astype(np.float64)


def rop3(code, brush, source, dest):
    """Bitwise ROP3 over ARGB words held as (…, 4) byte arrays."""
    out = np.zeros(np.broadcast(brush, source, dest).shape, dtype=np.int64)
    for index in range(8):
        if (code >> index) & 1:
            p = brush if index & 4 else ~brush
            s = source if index & 2 else ~source
            d = dest if index & 1 else ~dest
            out |= p & s & d
    return out & 255


# Whole job

class Expected:
    """Expected ARGB per image pixel, with what the comparison must allow."""

    def __init__(self, argb, tolerance, premult=None, rop_inputs=None):
        self.argb = argb
        self.tolerance = tolerance
        self.premult = premult
        self.rop_inputs = rop_inputs

        # Tile side of a serialized job, whose tiles are subsampled on their own
        self.side = None


def dest_pixels(job, region):
    """Destination rect pixels of the region, decoded with the CSC2 selection, for the read back.
    The window is decoded as a source rect, so a subsampled destination upsamples its chroma
    over the window only. Pixels outside the surface take the nearest window pixel."""
    d = job.dst
    wx0, wy0, wx1, wy1 = job.window()
    if wx1 <= wx0 or wy1 <= wy0:
        return np.zeros((d.h, d.w, 4))
    if d.bpp == 0:
        raise NotModelled(f"destination format {d.fmt}")
    if d.fmt == YUV422:
        first, count = 4 * (wx0 >> 1), 4 * (((wx1 - 1) >> 1) - (wx0 >> 1) + 1)
    else:
        first, count = wx0 * d.bpp, (wx1 - wx0) * d.bpp
    line = d.base + np.arange(wy0, wy1, dtype=np.int64) * d.stride + first
    rows = take_region(job, region, line[:, None] + np.arange(count, dtype=np.int64))
    chroma = None
    if d.fmt == YUV420_2P:
        first1 = 2 * (wx0 >> 1)
        count1 = 2 * (((wx1 - 1) >> 1) - (wx0 >> 1) + 1)
        line1 = d.base1 + np.arange(wy0 >> 1, ((wy1 - 1) >> 1) + 1, dtype=np.int64) * d.stride1 + first1
        raw1 = take_region(job, region, line1[:, None] + np.arange(count1, dtype=np.int64))
        chroma = pair_order(raw1.reshape(raw1.shape[0], -1, 2).astype(np.float64), d)
    fake = Surface(job.fields, "dst")
    fake.x, fake.y, fake.w, fake.h = wx0, wy0, wx1 - wx0, wy1 - wy0
    pixels = decode_rows(fake, rows, job, job.csc[1], chroma)
    y = np.clip(d.y + np.arange(d.h), wy0, wy1 - 1) - wy0
    x = np.clip(d.x + np.arange(d.w), wx0, wx1 - 1) - wx0
    return pixels[np.ix_(y, x)]


def take_region(job, region, address):
    offset = address - job.region_lo
    if offset.size and (offset.min() < 0 or offset.max() >= len(region)):
        raise NotModelled("read back outside the dumped destination region")
    return region[offset]


def mask_values(job, region):
    width, height = job.dst.w, job.dst.h
    m = job.mask
    if m.solid:
        return np.full((height, width), float((m.base >> 24) & 255))
    if m.fmt not in (A8, A1):
        raise NotModelled(f"mask format {m.fmt}")
    alpha = decode_source(job, m, region)[..., 0]
    y = np.minimum(np.arange(height), m.h - 1)
    x = np.minimum(np.arange(width), m.w - 1)
    return alpha[np.ix_(y, x)]


def compute_image(job, region):
    width, height = job.dst.w, job.dst.h
    if job.op == FILL:
        return Expected(np.broadcast_to(solid_color(job.fill), (height, width, 4)).copy(), 0)
    v, u = map_mode(job.mode, width, height)
    zero = np.zeros((height, width, 4))
    source = intermediate(job, job.src1, 1, region)[v, u] if job.src1_en else zero
    if job.src2_is_dst and job.src2_en:
        dest = dest_pixels(job, region)
    elif job.src2_en:
        dest = intermediate(job, job.src2, 2, region)[v, u]
    else:
        dest = zero
    scaled = (job.src1_en and job.scaled(1) and not job.src1.solid) or \
             (job.src2_en and not job.src2_is_dst and job.scaled(2) and not job.src2.solid)

    # Colour conversion is held to 2 LSB like scaling. Bit replication and colour
    # expansion round differently from the real-valued widening, by up to 1 LSB.
    scaled = scaled or job.uses_yuv()
    widened = any(fmt not in (ARGB8888, A8, RGB888, CLUT8) for fmt in job.formats_used()[1:])

    if job.op == ROP:
        ys, xs = np.meshgrid(job.dst.y + np.arange(height), job.dst.x + np.arange(width), indexing="ij")
        bit = ((ys + job.brush_oy) & 7) * 8 + ((xs + job.brush_ox) & 7)
        brush_bits = np.array([(job.brush >> index) & 1 for index in range(64)])
        chosen = brush_bits[bit]
        brush = np.where(chosen[..., None] == 1, solid_color(job.brush_fg), solid_color(job.brush_bg))
        inputs = (brush.astype(np.int64), source, dest)
        if scaled:
            return Expected(None, 2, rop_inputs=inputs)
        out = rop3(job.rop3, inputs[0], np.rint(source).astype(np.int64), np.rint(dest).astype(np.int64))
        return Expected(out.astype(np.float64), 0)

    if job.op != BLEND:
        raise NotModelled(f"operation {job.op}")
    mask = mask_values(job, region) if job.mask_en else None
    premult = compose(job, source, dest, mask)
    tolerance = 2 if scaled else 1
    if job.pure_copy() and not scaled and not widened:
        tolerance = 0
    if job.dst.premult:
        return Expected(premult * 255.0, tolerance)
    alpha = premult[..., :1]
    with np.errstate(divide="ignore", invalid="ignore"):
        straight = np.where(alpha > 0, np.minimum(1.0, premult / alpha), 0.0)
    straight[..., 0] = premult[..., 0]
    return Expected(straight * 255.0, tolerance, premult=premult * 255.0)


def window_mask(job):
    """Written pixels of the destination rect, by the window and the clip rects."""
    d = job.dst
    ys, xs = np.meshgrid(d.y + np.arange(d.h), d.x + np.arange(d.w), indexing="ij")
    written = (xs < d.width) & (ys < d.height)
    if job.clip_en:
        inside = np.zeros_like(written)
        for k, (x0, y0, x1, y1) in enumerate(job.clips):
            if (job.clip_en >> k) & 1:
                inside |= (xs >= x0) & (xs < x1) & (ys >= y0) & (ys < y1)
        written &= inside
    return written


def plane_span(surface, plane, x0, y0, x1, y1):
    """Bytes [lo, hi) of plane 0 or the chroma plane over a rect, from the word of the first pixel
    of the first row to the end of the word of the last pixel of the last row. A YUV422 word is
    the pair word and a sub-byte word is the byte."""
    if plane == 1:
        lo = surface.base1 + (y0 >> 1) * surface.stride1 + 2 * (x0 >> 1)
        hi = surface.base1 + ((y1 - 1) >> 1) * surface.stride1 + 2 * ((x1 - 1) >> 1) + 2
        return lo, hi
    if surface.fmt == YUV422:
        first, after = 4 * (x0 >> 1), 4 * ((x1 - 1) >> 1) + 4
    elif surface.fmt in SUB_BYTE_BITS:
        bits = SUB_BYTE_BITS[surface.fmt]
        first, after = x0 * bits // 8, (x1 * bits - 1) // 8 + 1
    else:
        first, after = x0 * surface.bpp, x1 * surface.bpp
    return surface.base + y0 * surface.stride + first, surface.base + (y1 - 1) * surface.stride + after


def plane_count(surface):
    return 2 if surface.fmt == YUV420_2P else 1


def plane_address(surface, plane):
    return (surface.base, surface.stride) if plane == 0 else (surface.base1, surface.stride1)


def overlaps(job):
    """Every plane of a read source against every destination plane over the window, as a list
    of (source, surface, plane, destination plane) that meet."""
    d = job.dst
    wx0, wy0, wx1, wy1 = job.window()
    if job.op == FILL or wx1 <= wx0 or wy1 <= wy0:
        return []
    met = []
    for source, surface, read in ((1, job.src1, job.reads_src1()), (2, job.src2, job.reads_src2())):
        if not read or surface.w == 0 or surface.h == 0:
            continue
        for plane in range(plane_count(surface)):
            lo, hi = plane_span(surface, plane, surface.x, surface.y, surface.x + surface.w, surface.y + surface.h)
            for dst_plane in range(plane_count(d)):
                dlo, dhi = plane_span(d, dst_plane, wx0, wy0, wx1, wy1)
                if lo < dhi and dlo < hi:
                    met.append((source, surface, plane, dst_plane))
    return met


def flagged_planes(job):
    """Read source planes that meet a destination plane, as (source, surface, plane)."""
    flagged = []
    for source, surface, plane, _ in overlaps(job):
        if (source, plane) not in [(f[0], f[2]) for f in flagged]:
            flagged.append((source, surface, plane))
    return flagged


def yuv_read_back(job):
    return job.reads_back() and job.dst.fmt in (YUV422, YUV420_2P)


def tile_order(job):
    """None for a job that runs as a whole (no overlap, or a translation), else the serialized
    tiles (x, y, side) in order. A job that reads back a YUV422 or YUV420_2P destination is
    serialized even when no source overlaps."""
    d = job.dst
    wx0, wy0, wx1, wy1 = job.window()
    met = overlaps(job)
    flagged = flagged_planes(job)
    back = yuv_read_back(job) and wx1 > wx0 and wy1 > wy0
    if not flagged and not back:
        return None
    if len(flagged) == 1 and not back:
        source, plane_surface, plane = flagged[0]
        chroma = plane == 1 or any(m[3] == 1 for m in met)
        if (not chroma and job.mode == 0 and not job.scaled(source) and not job.repeat
                and plane_surface.base == d.base and plane_surface.stride == d.stride
                and plane_surface.bpp == d.bpp):
            return None
    largest = 0
    for source, read in ((1, job.reads_src1()), (2, job.reads_src2())):
        if read:
            largest = max(largest, *job.steps[source])
    side = 2
    for limit, size in ((STEP_ONE, 32), (2 * STEP_ONE, 16), (4 * STEP_ONE, 8), (8 * STEP_ONE, 4)):
        if largest <= limit:
            side = size
            break
    if job.repeat:
        side //= 2
    if d.fmt in (YUV422, YUV420_2P):
        side = max(side, 2)

    # Source 2 decides the directions when planes of both sources overlap
    decider = 2 if any(m[0] == 2 for m in met) else 1
    plane_surface = job.src2 if decider == 2 else job.src1
    same = any(m[0] == decider and plane_address(m[1], m[2]) == plane_address(d, m[3]) for m in met)
    xs = list(range(wx0 // side * side, wx1, side))
    ys = list(range(wy0 // side * side, wy1, side))
    if same and d.x > plane_surface.x:
        xs.reverse()
    if same and d.y > plane_surface.y:
        ys.reverse()
    return [(x, y, side) for y in ys for x in xs]


def compute(job):
    """Expected image of the whole destination rect. A serialized job renders every tile from
    memory as the earlier tiles left it, and packs each tile into the region on its own."""
    region = job.before.copy()
    tiles = tile_order(job)
    if tiles is None:
        return compute_image(job, region)
    d = job.dst
    wx0, wy0, wx1, wy1 = job.window()
    written = window_mask(job)
    result = None
    for tx, ty, side in tiles:
        part = compute_image(job, region)
        if result is None:
            result = Expected(None if part.argb is None else np.zeros_like(part.argb), part.tolerance,
                              None if part.premult is None else np.zeros_like(part.premult),
                              None if part.rop_inputs is None else tuple(np.zeros_like(value)
                                                                         for value in part.rop_inputs))
            result.side = side
        ys = slice(max(ty, wy0) - d.y, min(ty + side, wy1) - d.y)
        xs = slice(max(tx, wx0) - d.x, min(tx + side, wx1) - d.x)
        if part.argb is None:
            # A ROP of inexact operands keeps its operands, and the tile is stored from the
            # operands rounded
            brush, source, dest = part.rop_inputs
            for kept, value in zip(result.rop_inputs, part.rop_inputs):
                kept[ys, xs] = value[ys, xs]
            argb = rop3(job.rop3, brush, np.rint(source).astype(np.int64), np.rint(dest).astype(np.int64))
            argb = argb.astype(np.float64)
        else:
            argb = part.argb
            result.argb[ys, xs] = argb[ys, xs]
        if part.premult is not None:
            result.premult[ys, xs] = part.premult[ys, xs]
        pack_into(job, argb[ys, xs], ys.start + d.y, xs.start + d.x, written[ys, xs], region)
    return result


# Destination formats

DITHER = np.array([[0, 8, 2, 10], [12, 4, 14, 6], [3, 11, 1, 9], [15, 7, 13, 5]])

# Bits kept of A, R, G, B in the reduced formats
KEPT_BITS = {RGB565: (0, 5, 6, 5), ARGB1555: (1, 5, 5, 5), ARGB4444: (4, 4, 4, 4)}


def rgb_to_yuv(rgb, code, job):
    """(..., 3) R, G, B to (..., 3) Y, U, V in 0..255, unrounded."""
    r, g, b = rgb[..., 0], rgb[..., 1], rgb[..., 2]
    if code == 0:
        return np.stack([g, b, r], axis=-1)
    if code == 7:
        if job.tables is None:
            raise NotModelled("custom destination CSC without a loaded table")
        t = job.tables
        yuv = np.einsum("ij,...j->...i", t.matrix, rgb - t.offset_in) + t.offset_out
        return np.clip(yuv, 0.0, 255.0)
    if code not in (1, 2, 3, 4, 5, 6):
        raise NotModelled(f"destination CSC code {code}")
    kr, kb = KR_KB[code - 1 + (code % 2)]
    luma = kr * r + (1.0 - kr - kb) * g + kb * b
    cb = (b - luma) / (2.0 * (1.0 - kb))
    cr = (r - luma) / (2.0 * (1.0 - kr))
    if code % 2 == 0:
        luma, cb, cr = luma * 219.0 / 255.0 + 16.0, cb * 224.0 / 255.0, cr * 224.0 / 255.0
    return np.clip(np.stack([luma, cb + 128.0, cr + 128.0], axis=-1), 0.0, 255.0)


def subsample(chroma, vertical, x0=0, side=None):
    """Chroma (h, w, 2) of the window to one value per pair (h, w/2, 2), or per quad with vertical.
    Column 0 is the left edge of the window at surface column x0, where the left neighbour
    repeats. With side set the job was serialized and every tile of that side repeats its own
    first column too."""
    before = np.concatenate([chroma[:, :1], chroma[:, 1:-1:2]], axis=1)
    if side is not None:
        edge = (x0 + np.arange(0, chroma.shape[1], 2)) % side == 0
        before = np.where(edge[None, :, None], chroma[:, 0::2], before)
    pairs = (before + 2.0 * chroma[:, 0::2] + chroma[:, 1::2]) / 4.0
    if vertical:
        pairs = (pairs[0::2] + pairs[1::2]) / 2.0
    return pairs


def byte_values(values):
    return np.clip(np.floor(values + 0.5), 0, 255).astype(np.uint8)


def pack_into(job, argb, y0, x0, written, region):
    """Store one serialized tile (h, w, 4) at surface pixel (x0, y0) into the region, as the
    engine packs it, so that later tiles read it."""
    d = job.dst
    height, width = written.shape
    if height == 0 or width == 0:
        return
    ys, xs = np.meshgrid(y0 + np.arange(height), x0 + np.arange(width), indexing="ij")
    stores = []
    if d.fmt in (ARGB8888, YUV444):
        values = argb.copy()
        if d.fmt == YUV444:
            values[..., 1:] = rgb_to_yuv(argb[..., 1:], job.csc[2], job)
        data = swizzle_from_argb(byte_values(values), d.swizzle)
        stores.append((d.base + ys * d.stride + xs * 4, data, written))
    elif d.fmt == RGB888:
        data = byte_values(argb[..., [3, 2, 1]])
        stores.append((d.base + ys * d.stride + xs * 3, data, written))
    elif d.fmt in (A8, MONO8):
        value = argb[..., 0] if d.fmt == A8 else 0.299 * argb[..., 1] + 0.587 * argb[..., 2] + 0.114 * argb[..., 3]
        stores.append((d.base + ys * d.stride + xs, byte_values(value)[..., None], written))
    elif d.fmt in KEPT_BITS:
        c = byte_values(argb).astype(np.int64)
        word = np.zeros((height, width), dtype=np.int64)
        shift = 16
        for component, bits in enumerate(KEPT_BITS[d.fmt]):
            if bits == 0:
                continue
            shift -= bits
            value = c[..., component]
            if job.dither and component > 0:
                value = np.minimum(255, value + (DITHER[ys & 3, xs & 3] >> (4 - (8 - bits))))
            word |= (value >> (8 - bits)) << shift
        data = np.stack([word & 255, word >> 8], axis=-1).astype(np.uint8)
        stores.append((d.base + ys * d.stride + xs * 2, data, written))
    elif d.fmt in (YUV422, YUV420_2P):
        yuv = rgb_to_yuv(argb[..., 1:], job.csc[2], job)
        pairs = byte_values(subsample(yuv[..., 1:], d.fmt == YUV420_2P))
        luma = byte_values(yuv[..., 0])
        if d.fmt == YUV422:
            words = np.stack([luma[:, 0::2], pairs[..., 0], luma[:, 1::2], pairs[..., 1]], axis=-1)
            data = swizzle_from_argb(words, d.swizzle)
            stores.append((d.base + ys[:, 0::2] * d.stride + xs[:, 0::2] * 2, data, written[:, 0::2]))
        else:
            stores.append((d.base + ys * d.stride + xs, luma[..., None], written))
            chroma = pair_order(pairs, d)
            at = d.base1 + (ys[0::2, 0::2] >> 1) * d.stride1 + xs[0::2, 0::2]
            stores.append((at, chroma, written[0::2, 0::2]))
    else:
        raise NotModelled(f"serialized job onto destination format {d.fmt}")
    for address, data, mask in stores:
        address = address[mask][:, None] + np.arange(data.shape[-1], dtype=np.int64)
        offset = address - job.region_lo
        if offset.size and (offset.min() < 0 or offset.max() >= len(region)):
            raise NotModelled("serialized tile outside the dumped destination region")
        region[offset] = data[mask]
