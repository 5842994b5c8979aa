#!/usr/bin/env python3
"""Checks testbench job dumps against the NumPy model and ffmpeg."""

import argparse
import os
import shutil
import subprocess
import sys

import numpy as np

import itb_numpy_model as model

# ffmpeg filter for each mode, on rawvideo bgra
FFMPEG_FILTERS = {
    1: "transpose=clock",
    2: "hflip,vflip",
    3: "transpose=cclock",
    4: "vflip",
    5: "hflip",
    6: "transpose=clock_flip",
    7: "transpose=cclock_flip",
}
BGRA = [3, 2, 1, 0]


class Results:
    """PASS and FAIL lines. A check of one dumped job is named after its kind and the job
    (model_polyphase:src_poly_s1_j39), so that a single job can be listed as a known failure.
    Every kind also gets one line of its own, which fails only on a failure that belongs to no
    job (a missing tool, an unreadable folder, a kind with no job)."""

    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.kinds = {}
        self.judged = {}
        self.failed_jobs = {}
        self.passed_jobs = set()

    def report(self, ok, name, detail="", kind=None, job=None):
        kind = kind or name.split()[0]
        if job is not None:
            name = f"model_{kind}:{job}"
            self.judged[kind] = self.judged.get(kind, 0) + 1
            if not ok:
                self.failed_jobs.setdefault(kind, []).append((name, detail))
            else:
                self.passed_jobs.add(name)
            self.kinds.setdefault(kind, True)
        else:
            self.kinds[kind] = self.kinds.get(kind, True) and ok
        print(f"{'PASS' if ok else 'FAIL'} {name}{' ' + detail if detail else ''}", flush=True)
        if ok:
            self.passed += 1
        else:
            self.failed += 1

    def kind_lines(self, listed=()):
        """One line per kind and per failing job, and a PASS line for every listed job that
        passed, so that a known failure that no longer fails shows."""
        lines = []
        for kind, ok in sorted(self.kinds.items()):
            judged = self.judged.get(kind, 0)
            failing = self.failed_jobs.get(kind, [])
            text = f"{judged} jobs judged" if judged else ""
            if failing:
                text += f", {len(failing)} failing on their own lines"
            lines.append(f"{'PASS' if ok else 'FAIL'} model_{kind}{' ' + text if text else ''}")
            for name, detail in failing:
                lines.append(f"FAIL {name} {detail}")
        failing = {name for jobs in self.failed_jobs.values() for name, _ in jobs}
        lines += [f"PASS {name}" for name in sorted(self.passed_jobs & set(listed)) if name not in failing]
        return lines


def listed_failures():
    """First column of the known-failure list of the repository."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "known_failures.list")
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]


def job_id(job):
    """Result name of a dumped job: test, seed and job number."""
    return f"{job.fields.get('test', 'unknown')}_s{job.fields.get('seed', '0')}_j{job.fields.get('job', '0')}"


def ffmpeg_apply(image, mode):
    """Run one bgra image (h, w, 4) through ffmpeg's filter for the mode."""
    height, width = image.shape[:2]
    out_w, out_h = (height, width) if mode in model.ROTATED_MODES else (width, height)
    command = ["ffmpeg", "-v", "error", "-nostdin", "-f", "rawvideo", "-pix_fmt", "bgra",
               "-s", f"{width}x{height}", "-i", "-", "-vf", FFMPEG_FILTERS[mode],
               "-f", "rawvideo", "-pix_fmt", "bgra", "-"]
    run = subprocess.run(command, input=image.astype(np.uint8).tobytes(), capture_output=True,
                         check=False)
    if run.returncode != 0:
        raise RuntimeError(run.stderr.decode(errors="replace").strip())
    data = np.frombuffer(run.stdout, dtype=np.uint8)
    if data.size != out_w * out_h * 4:
        raise RuntimeError(f"ffmpeg returned {data.size} bytes for {out_w}x{out_h}")
    return data.reshape(out_h, out_w, 4)


def check_ffmpeg_filters(results):
    """The filter table against the mode table, on a 3x2 image of distinct pixels."""
    width, height = 3, 2
    image = np.arange(width * height * 4, dtype=np.uint8).reshape(height, width, 4)
    bad = []
    for mode in FFMPEG_FILTERS:
        out_w, out_h = (height, width) if mode in model.ROTATED_MODES else (width, height)
        v, u = model.map_mode(mode, out_w, out_h)
        try:
            if not np.array_equal(ffmpeg_apply(image, mode), image[v, u]):
                bad.append(str(mode))
        except (OSError, RuntimeError) as error:
            bad.append(f"{mode} ({error})")
    results.report(not bad, "ffmpeg-filters", "modes 1-7 match the mode table" if not bad
                   else "modes " + ", ".join(bad) + " differ from the mode table")


def region_pixels(job):
    """For every region byte: its pixel (y, x) inside the destination rect, or -1. A chroma byte
    of YUV420_2P maps to the top left pixel of its 2x2 quad, whose pixels the even edges make
    agree."""
    d = job.dst
    address = job.region_lo + np.arange(job.region_bytes, dtype=np.int64)
    offset = address - d.base
    y = np.where(offset >= 0, offset // max(d.stride, 1), -1)
    column = np.where(offset >= 0, offset % max(d.stride, 1), -1)
    x = column // d.bpp
    inside = (offset >= 0) & (y < d.height) & (column < d.width * d.bpp)
    if d.fmt == model.YUV420_2P and d.stride1 > 0:
        offset1 = address - d.base1
        row1 = np.where(offset1 >= 0, offset1 // d.stride1, -1)
        column1 = np.where(offset1 >= 0, offset1 % d.stride1, -1)
        chroma = ~inside & (offset1 >= 0) & (2 * row1 < d.height) & (column1 < d.width)
        y = np.where(chroma, 2 * row1, y)
        x = np.where(chroma, column1 // 2 * 2, x)
        inside |= chroma
    inside &= (x >= d.x) & (x < d.x + d.w) & (y >= d.y) & (y < d.y + d.h)
    return np.where(inside, y - d.y, -1), np.where(inside, x - d.x, -1)


def actual_pixels(job):
    """Destination rect after the job as ARGB, and which pixels another job touched."""
    d = job.dst
    ys, xs = np.meshgrid(d.y + np.arange(d.h), d.x + np.arange(d.w), indexing="ij")
    ys = np.minimum(ys, d.height - 1)
    xs = np.minimum(xs, d.width - 1)
    address = d.base + ys * d.stride + xs * 4 - job.region_lo
    raw = job.after[address[..., None] + np.arange(4)]
    other = job.other[address[..., None] + np.arange(4)].any(axis=-1)
    return model.argb_from_swizzle(raw.astype(np.int64), d.swizzle), raw, other


def check_window(job, written):
    """Every window byte written by the job, and bytes outside keep their value from before it."""
    py, px = region_pixels(job)
    in_rect = py >= 0
    covered = np.zeros(job.region_bytes, dtype=bool)
    covered[in_rect] = written[py[in_rect], px[in_rect]]
    changed = (job.after != job.before) & ~covered & ~job.other
    if changed.any():
        first = int(np.argmax(changed))
        return False, f"{int(changed.sum())} bytes outside the window or clip changed, first at 0x{job.region_lo + first:x}"
    missed = covered & ~job.own & ~job.other
    if missed.any():
        first = int(np.argmax(missed))
        return False, f"{int(missed.sum())} window bytes not written, first at 0x{job.region_lo + first:x}"
    return True, f"{int(covered.sum())} bytes in the window written, none changed outside"


def expanded_blend(job):
    """BLEND of a colour-expanded source. The expansion truncates in div255, up to 1 LSB below the
    real-valued mix of the model, and that error reaches the result through the blend."""
    return job.op == model.BLEND and any(fmt in (model.MONO1, model.MONO2, model.MONO4, model.MONO8)
                                         for fmt in job.formats_used()[1:])


def compare(job, expected, actual, written):
    """Per component check of the written pixels; returns (ok, detail)."""
    hw = actual.astype(np.int64)
    if expected.rop_inputs is not None:
        brush, source, dest = expected.rop_inputs
        base_s = np.rint(source).astype(np.int64)
        base_d = np.rint(dest).astype(np.int64)
        spread_d = range(-2, 3) if (job.src2_en and not job.src2_is_dst) else (0,)
        good = np.zeros(hw.shape, dtype=bool)
        for ds in range(-2, 3):
            for dd in spread_d:
                out = model.rop3(job.rop3, brush, np.clip(base_s + ds, 0, 255), np.clip(base_d + dd, 0, 255))
                good |= out == hw
        bad = ~good & written[..., None]
        detail = "ROP of scaled operands, each within 2 LSB"
    else:
        want = np.clip(np.floor(expected.argb + 0.5), 0, 255)
        error = np.abs(hw - want).astype(np.float64)
        if expected.premult is not None:
            # A straight value is the premultiplied one divided by alpha, so a small alpha
            # magnifies rounding. Such components are judged after multiplying back by alpha,
            # with half a step for the rounding of the stored value.
            repremult = hw * hw[..., :1] / 255.0
            pre_want = np.clip(np.floor(expected.premult + 0.5), 0, 255)
            pre_error = np.maximum(np.abs(repremult - pre_want) - 0.5, 0.0)
            pre_error[..., 0] = np.inf
            error = np.minimum(error, pre_error)

            # A real alpha within the tolerance of 0 leaves the straight colour undetermined, since
            # a stored alpha of 1 or 2 divides whatever premultiplied value is left. A stored alpha
            # of 0 must still give R, G and B of 0 by the un-premultiply rule.
            near = expected.argb[..., 0] <= expected.tolerance + 0.5
            zero = near & (hw[..., 0] == 0)
            error[..., 1:] = np.where(near[..., None], np.where(zero[..., None], hw[..., 1:], 0), error[..., 1:])
        if expanded_blend(job):
            error = np.minimum(error, np.maximum(np.abs(hw - expected.argb) - 1.5, 0.0))
        bad = (error > expected.tolerance) & written[..., None]
        worst = float(np.max(np.where(written[..., None], error, 0.0), initial=0.0))
        detail = f"max error {worst:.2f} LSB, allowed {expected.tolerance}"
        if expected.premult is not None:
            detail += " (straight output, small alpha judged premultiplied)"
    if bad.any():
        y, x, c = np.argwhere(bad)[0]
        got = hw[y, x]
        want_text = "" if expected.argb is None else \
            " expected " + ",".join(f"{v:.2f}" for v in expected.argb[y, x])
        return False, (f"{int(bad.any(axis=-1).sum())} pixels off, first at ({job.dst.x + x},{job.dst.y + y}) "
                       f"component {'ARGB'[c]} actual {','.join(str(int(v)) for v in got)}{want_text}; "
                       f"{detail}")
    return True, detail


def ffmpeg_eligible(job):
    return (job.pure_copy() and job.mode in FFMPEG_FILTERS and not job.src1.solid and not job.repeat
            and job.src1.fmt == model.ARGB8888 and job.dst.fmt == model.ARGB8888
            and model.tile_order(job) is None)


def check_ffmpeg(job, raw, written):
    """Rotate or flip the source with ffmpeg and require the destination bytes exactly."""
    wp, hp = job.image_size()
    rows = model.source_rows(job, job.src1, job.before)
    pixels = rows.reshape(job.src1.h, job.src1.w, 4)
    source = model.argb_from_swizzle(pixels.astype(np.int64), job.src1.swizzle)[..., BGRA]
    j = model.sample_index(np.arange(hp), job.src1.h, False)
    i = model.sample_index(np.arange(wp), job.src1.w, False)
    rotated = ffmpeg_apply(source[np.ix_(j, i)], job.mode).astype(np.int64)
    got = model.argb_from_swizzle(raw.astype(np.int64), job.dst.swizzle)[..., BGRA]
    bad = (rotated != got).any(axis=-1) & written
    if bad.any():
        y, x = np.argwhere(bad)[0]
        return False, f"{int(bad.sum())} pixels differ, first at ({job.dst.x + x},{job.dst.y + y})"
    return True, f"mode {job.mode} ({FFMPEG_FILTERS[job.mode]}), {int(written.sum())} pixels exact"


YUV_MATRICES = {1: "bt601", 2: "bt601", 3: "bt709", 4: "bt709", 5: "bt2020", 6: "bt2020"}

# Scale filter options of ffmpeg (swscale). Chroma positions are in 1/256 of a luma pixel from
# the top left luma pixel. Upsampling stages write 16-bit planes, because the specification
# carries upsampled chroma unrounded into the CSC. Subsampling stages write 8-bit planes,
# so rounding falls after the CSC and after each subsampling step, as specified.
EXACT_FLAGS = "accurate_rnd+bitexact+full_chroma_int+full_chroma_inp"
CO_SITED = "in_h_chr_pos=0:in_v_chr_pos=0:out_h_chr_pos=0:out_v_chr_pos=0"
UPSAMPLE = {
    model.YUV422: [f"scale={CO_SITED}:flags=bilinear+{EXACT_FLAGS},format=yuv444p16le"],
    model.YUV420_2P: ["scale=in_h_chr_pos=0:in_v_chr_pos=128:out_h_chr_pos=0:out_v_chr_pos=0"
                      f":flags=bilinear+{EXACT_FLAGS},format=yuv422p16le",
                      f"scale={CO_SITED}:flags=bilinear+{EXACT_FLAGS},format=yuv444p16le"],
}
DOWNSAMPLE = {
    model.YUV422: [f"scale={CO_SITED}:flags=area+{EXACT_FLAGS},format=yuv422p"],
    model.YUV420_2P: [f"scale={CO_SITED}:flags=area+{EXACT_FLAGS},format=yuv422p16le",
                      "scale=in_h_chr_pos=0:in_v_chr_pos=0:out_h_chr_pos=0:out_v_chr_pos=128"
                      f":flags=area+{EXACT_FLAGS},format=yuv420p"],
}
PLANAR = {model.YUV444: "yuv444p", model.YUV422: "yuv422p", model.YUV420_2P: "yuv420p"}

# swscale drops the taps that fall outside the image and renormalizes the rest, and it
# misplaces chroma on images only a few pixels wide or high. Images are therefore padded by
# edge replication, which is the specified edge rule, with PAD pixels on the left and top
# and to at least MIN_SIDE pixels, and cropped after the conversion.
PAD = 2
MIN_SIDE = 16


def range_name(code):
    return "full" if code % 2 else "limited"


def run_ffmpeg(planes, pix_fmt, width, height, chain, out_fmt, out_bytes):
    command = ["ffmpeg", "-v", "error", "-nostdin", "-f", "rawvideo", "-pix_fmt", pix_fmt,
               "-s", f"{width}x{height}", "-i", "-", "-vf", ",".join(chain),
               "-f", "rawvideo", "-pix_fmt", out_fmt, "-"]
    data = b"".join(np.ascontiguousarray(plane, dtype=np.uint8).tobytes() for plane in planes)
    run = subprocess.run(command, input=data, capture_output=True, check=False)
    if run.returncode != 0:
        raise RuntimeError(run.stderr.decode(errors="replace").strip())
    out = np.frombuffer(run.stdout, dtype=np.uint8)
    if out.size != out_bytes:
        raise RuntimeError(f"ffmpeg returned {out.size} bytes for {width}x{height} {out_fmt}, not {out_bytes}")
    return out


def padding(size, step):
    """Pixels added after an image side of size, which gets PAD before it too, so that the
    padded side is even and at least MIN_SIDE, with at least step pixels added."""
    extra = max(MIN_SIDE - size - PAD, step)
    return extra + (size + PAD + extra) % 2


def unclipped_rgb(yuv, code):
    kr, kb = model.KR_KB[code - 1 + (code % 2)]
    y, u, v = yuv[..., 0], yuv[..., 1] - 128.0, yuv[..., 2] - 128.0
    if code % 2 == 0:
        y, u, v = (y - 16.0) * 255.0 / 219.0, u * 255.0 / 224.0, v * 255.0 / 224.0
    r = y + 2.0 * (1.0 - kr) * v
    b = y + 2.0 * (1.0 - kb) * u
    g = (y - kr * r - kb * b) / (1.0 - kr - kb)
    return np.stack([r, g, b], axis=-1)


def yuv_eligible(job):
    """Unscaled copies of a YUV source in any mode through a preset that ffmpeg also has, run
    as a whole."""
    return (job.pure_copy() and job.mode in (0, *FFMPEG_FILTERS) and not job.src1.solid
            and not job.repeat and job.src1.fmt in model.YUV_FORMATS and job.csc[0] in YUV_MATRICES
            and job.dst.fmt == model.ARGB8888 and model.tile_order(job) is None)


def source_planes(job):
    """Y, U, V planes of the source rect as ffmpeg takes them, with the chroma samples that
    serve the rect, padded, and the offset of the rect inside the planes."""
    s = job.src1
    rows = model.source_rows(job, s, job.before)
    if s.fmt == model.YUV444:
        ayuv = model.argb_from_swizzle(rows[:, : s.w * 4].reshape(s.h, s.w, 4).astype(np.int64), s.swizzle)
        luma, chroma, left, top = ayuv[..., 1], ayuv[..., 2:], 0, 0
    elif s.fmt == model.YUV422:
        words = model.argb_from_swizzle(rows.reshape(s.h, -1, 4).astype(np.int64), s.swizzle)
        luma = np.stack([words[..., 0], words[..., 2]], axis=-1).reshape(s.h, -1)
        chroma, left, top = words[..., [1, 3]], s.x & 1, 0
    else:
        chroma = model.chroma_rows(s, job).astype(np.int64)
        left, top = s.x & 1, s.y & 1
        luma = np.zeros((2 * chroma.shape[0], 2 * chroma.shape[1]), dtype=np.int64)
        luma[top:top + s.h, left:left + s.w] = rows[:, : s.w]

        # Luma of the pixels beside the rect that share its chroma is never shown
        luma[:, :left] = luma[:, left:left + 1]
        luma[:top] = luma[top:top + 1]
        luma[top + s.h:] = luma[top + s.h - 1:top + s.h]
        luma[:, left + s.w:] = luma[:, left + s.w - 1:left + s.w]
    sub_x = 2 if s.fmt != model.YUV444 else 1
    sub_y = 2 if s.fmt == model.YUV420_2P else 1
    height, width = luma.shape
    right, bottom = padding(width, sub_x), padding(height, sub_y)
    luma = np.pad(luma, ((PAD, bottom), (PAD, right)), mode="edge")
    chroma = np.pad(chroma, ((PAD // sub_y, bottom // sub_y), (PAD // sub_x, right // sub_x), (0, 0)), mode="edge")
    return [luma, chroma[..., 0], chroma[..., 1]], PAD + left, PAD + top


def check_ffmpeg_yuv(job, raw, written):
    """Upsample the source chroma with ffmpeg at the specified siting, convert it with ffmpeg's
    matrix and range, and require R, G, B within 2 codes."""
    s = job.src1
    code = job.csc[0]
    planes, left, top = source_planes(job)
    height, width = planes[0].shape
    chain = list(UPSAMPLE.get(s.fmt, []))
    chain.append(f"scale=in_color_matrix={YUV_MATRICES[code]}:in_range={range_name(code)}"
                 f":flags={EXACT_FLAGS},format=bgra")
    chain.append(f"crop={s.w}:{s.h}:{left}:{top}")
    if job.mode:
        chain.append(FFMPEG_FILTERS[job.mode])
    out_w, out_h = job.dst.w, job.dst.h
    data = run_ffmpeg(planes, PLANAR[s.fmt], width, height, chain, "bgra", out_w * out_h * 4)
    want = data.reshape(out_h, out_w, 4)[..., [2, 1, 0]].astype(np.int64)
    got = model.argb_from_swizzle(raw.astype(np.int64), job.dst.swizzle)[..., 1:]
    error = np.abs(got - want).max(axis=-1)

    # swscale wraps some colours far outside the gamut instead of clipping them, so only
    # colours whose exact conversion stays within 0..255 are judged. The upsampled Y, U, V for
    # that choice come from the specified filter (the NONE selection maps V, Y, U to R, G, B).
    upsampled = model.decode_source(job, s, job.before, 0)[..., [2, 3, 1]]
    exact = unclipped_rgb(upsampled, code)
    v, u = model.map_mode(job.mode, out_w, out_h)
    in_gamut = ((exact >= 0.0) & (exact <= 255.0)).all(axis=-1)[v, u]
    written = written & in_gamut
    bad = (error > 2) & written
    worst = int(np.max(np.where(written, error, 0), initial=0))
    name = f"{YUV_MATRICES[code]} {range_name(code)} from format {s.fmt} mode {job.mode}"
    if bad.any():
        y, x = np.argwhere(bad)[0]
        return False, (f"{int(bad.sum())} pixels more than 2 codes from ffmpeg ({name}), first at "
                       f"({job.dst.x + x},{job.dst.y + y}) actual {','.join(str(int(c)) for c in got[y, x])} "
                       f"ffmpeg {','.join(str(int(c)) for c in want[y, x])}, worst {worst}")
    return True, f"{name} within {worst} codes of ffmpeg over {int(written.sum())} in-gamut pixels"


class Packed:
    """Stored components of a destination other than ARGB8888, decoded from the region."""

    def __init__(self, job):
        d = job.dst
        self.job = job
        self.ys, self.xs = np.meshgrid(np.minimum(d.y + np.arange(d.h), d.height - 1),
                                       np.minimum(d.x + np.arange(d.w), d.width - 1), indexing="ij")
        wx0, wy0, wx1, wy1 = job.window()
        self.window = (slice(0, max(wy1 - wy0, 0)), slice(0, max(wx1 - wx0, 0)))

    def bytes_at(self, address, count):
        return self.job.after[(address - self.job.region_lo)[..., None] + np.arange(count)].astype(np.int64)

    def plane0(self, count):
        d = self.job.dst
        return self.bytes_at(d.base + self.ys * d.stride + self.xs * d.bpp, count)


def interval_error(stored, bits, want_lo, want_hi, threshold):
    """Distance of the wanted range from the 8-bit values a component kept to bits can stand for."""
    k = 8 - bits
    lo = np.maximum((stored << k) - threshold, 0)
    hi = np.where(stored == (1 << bits) - 1, 255, lo + (1 << k) - 1)
    return np.maximum(np.maximum(lo - want_hi, want_lo - hi), 0.0)


def outside(value, lo, hi):
    """Distance of a stored value from the wanted range [lo, hi]."""
    return np.maximum(np.maximum(lo - value, value - hi), 0.0)


def corner_range(function, lo, hi):
    """Range of an affine function of R, G, B (..., 3) over the box [lo, hi], from its corners."""
    values = []
    for corner in range(8):
        pick = np.array([(corner >> bit) & 1 for bit in range(3)], dtype=bool)
        values.append(function(np.where(pick, hi, lo)))
    return np.minimum.reduce(values), np.maximum.reduce(values)


def check_packed(job, expected, written):
    """Every stored component of the written pixels against the model. A reduced component must
    lie within the tolerance of the interval its stored value stands for, after the dither
    threshold. YUV values are judged within 2 codes, and a straight destination widens each
    limit by the rounding of the premultiplied value magnified by 255 / alpha. A ROP of inexact
    operands is judged against the range of its results over operands within 2 LSB."""
    d = job.dst
    packed = Packed(job)
    if expected.argb is None:
        want_lo, want_hi = model.rop_range(job, expected)
        want = want_lo
    else:
        want = want_lo = want_hi = expected.argb
    straight = job.op == model.BLEND and not d.premult
    slack = expected.tolerance + 0.5 + (127.5 / np.maximum(want[..., 0], 1.0) if straight else 0.0)

    if expanded_blend(job):
        slack = slack + 1.0
    errors = []

    def gray(rgb):
        return 0.299 * rgb[..., 0] + 0.587 * rgb[..., 1] + 0.114 * rgb[..., 2]

    if d.fmt in (model.RGB888, model.A8, model.MONO8):
        raw = packed.plane0(d.bpp)
        if d.fmt == model.RGB888:
            for c, at in ((1, 2), (2, 1), (3, 0)):
                errors.append(("RGB"[c - 1], outside(raw[..., at], want_lo[..., c], want_hi[..., c]) - slack, written))
        elif d.fmt == model.A8:
            errors.append(("A", outside(raw[..., 0], want_lo[..., 0], want_hi[..., 0]) - slack, written))
        else:
            gray_lo, gray_hi = corner_range(gray, want_lo[..., 1:], want_hi[..., 1:])
            errors.append(("gray", outside(raw[..., 0], gray_lo, gray_hi) - (slack + 1.0), written))
    elif d.fmt in model.KEPT_BITS:
        raw = packed.plane0(2)
        word = raw[..., 0] | (raw[..., 1] << 8)
        shift = 16
        for c, bits in enumerate(model.KEPT_BITS[d.fmt]):
            if bits == 0:
                continue
            shift -= bits
            stored = (word >> shift) & ((1 << bits) - 1)
            threshold = 0
            if job.dither and c > 0:
                threshold = model.DITHER[packed.ys & 3, packed.xs & 3] >> (4 - (8 - bits))
            errors.append(("ARGB"[c], interval_error(stored, bits, want_lo[..., c], want_hi[..., c], threshold) - slack,
                           written))
    elif d.fmt in model.YUV_FORMATS:
        yuv_lo, yuv_hi = corner_range(lambda rgb: model.rgb_to_yuv(rgb, job.csc[2], job),
                                      want_lo[..., 1:], want_hi[..., 1:])
        limit = slack + 1.5
        if d.fmt == model.YUV444:
            ayuv = model.argb_from_swizzle(packed.plane0(4), d.swizzle)
            errors.append(("A", outside(ayuv[..., 0], want_lo[..., 0], want_hi[..., 0]) - slack, written))
            for c in range(3):
                errors.append(("YUV"[c], outside(ayuv[..., c + 1], yuv_lo[..., c], yuv_hi[..., c]) - limit, written,
                               ayuv[..., c + 1], yuv_lo[..., c], yuv_hi[..., c]))
        else:
            rows, cols = packed.window
            yuv_lo, yuv_hi = yuv_lo[rows, cols], yuv_hi[rows, cols]
            limit, written = np.broadcast_to(limit, want.shape[:2])[rows, cols], written[rows, cols]
            ys, xs = packed.ys[rows, cols], packed.xs[rows, cols]
            vertical = d.fmt == model.YUV420_2P
            chroma_lo, chroma_hi = (model.subsample(values[..., 1:], vertical, job.window()[0], expected.side)
                                    for values in (yuv_lo, yuv_hi))
            if d.fmt == model.YUV422:
                words = model.argb_from_swizzle(packed.bytes_at(d.base + ys * d.stride + (xs >> 1) * 4, 4), d.swizzle)
                luma = np.where(xs % 2 == 0, words[..., 0], words[..., 2])
                chroma = words[:, 0::2][..., [1, 3]]
                pair_written = written[:, 0::2]
            else:
                luma = packed.bytes_at(d.base + ys * d.stride + xs, 1)[..., 0]
                data = model.chroma_rows(d, job)
                chroma = data[:chroma_lo.shape[0], :chroma_lo.shape[1]]
                pair_written = written[0::2, 0::2]
            errors.append(("Y", outside(luma, yuv_lo[..., 0], yuv_hi[..., 0]) - limit, written, luma, yuv_lo[..., 0],
                           yuv_hi[..., 0]))
            chroma_limit = limit[:pair_written.shape[0] * (2 if vertical else 1):(2 if vertical else 1),
                                 0::2][:pair_written.shape[0]]
            for c in range(2):
                errors.append(("UV"[c], outside(chroma[..., c], chroma_lo[..., c], chroma_hi[..., c]) - chroma_limit,
                               pair_written, chroma[..., c], chroma_lo[..., c], chroma_hi[..., c]))
    else:
        raise model.NotModelled(f"destination format {d.fmt}")

    worst = -np.inf
    for name, excess, mask, *values in errors:
        bad = (excess > 0) & mask
        if bad.any():
            y, x = np.argwhere(bad)[0]
            shown = ""
            if values:
                stored, lo, hi = (value[y, x] for value in values)
                shown = f" (stored {int(stored)}, model {lo:.2f}" + (f" to {hi:.2f})" if hi != lo else ")")
            return False, (f"{int(bad.sum())} {name} values off, first at row {y} column {x} of the "
                           f"{'window pairs' if name in ('U', 'V') and d.fmt != model.YUV444 else 'rect'}, "
                           f"{float(excess[y, x]):.2f} past its limit{shown}")
        if mask.any():
            worst = max(worst, float(np.max(np.where(mask, excess, -np.inf))))
    return True, (f"format {d.fmt}{' dithered' if job.dither else ''}, every component within its limit "
                  f"(closest {-worst:.2f} inside)")


def yuv_dst_eligible(job, expected):
    """YUV destinations through a preset that ffmpeg also has, from RGB the model knows exactly,
    run as a whole."""
    exact = job.op == model.FILL or (job.pure_copy() and job.src1.fmt == model.ARGB8888 and not job.src1.solid)
    return (job.dst.fmt in model.YUV_FORMATS and job.csc[2] in YUV_MATRICES and expected.argb is not None
            and exact and expected.side is None)


def ffmpeg_rgb_to_yuv(job, rgb):
    """(h, w, 3) R, G, B bytes of the window to Y (h, w) and chroma (h, w, 2), (h, w/2, 2) or
    (h/2, w/2, 2), converted and subsampled by ffmpeg at the specified siting."""
    d = job.dst
    code = job.csc[2]
    height, width = rgb.shape[:2]
    bottom, right = padding(height, 2), padding(width, 2)
    padded = np.pad(rgb, ((PAD, bottom), (PAD, right), (0, 0)), mode="edge")
    full_h, full_w = padded.shape[:2]
    chain = [f"scale=out_color_matrix={YUV_MATRICES[code]}:out_range={range_name(code)}"
             f":flags={EXACT_FLAGS},format=yuv444p"]
    chain += DOWNSAMPLE.get(d.fmt, [])
    sub_x = 2 if d.fmt != model.YUV444 else 1
    sub_y = 2 if d.fmt == model.YUV420_2P else 1
    chroma_h, chroma_w = full_h // sub_y, full_w // sub_x
    data = run_ffmpeg([padded], "rgb24", full_w, full_h, chain, PLANAR[d.fmt],
                      full_h * full_w + 2 * chroma_h * chroma_w)
    luma = data[:full_h * full_w].reshape(full_h, full_w)[PAD:PAD + height, PAD:PAD + width]
    chroma = np.stack([data[full_h * full_w + k * chroma_h * chroma_w:
                            full_h * full_w + (k + 1) * chroma_h * chroma_w].reshape(chroma_h, chroma_w)
                       for k in range(2)], axis=-1)
    chroma = chroma[PAD // sub_y:(PAD + height) // sub_y, PAD // sub_x:(PAD + width) // sub_x]
    return luma.astype(np.int64), chroma.astype(np.int64)


def check_ffmpeg_yuv_dst(job, expected, written):
    """The model's exact RGB converted and subsampled by ffmpeg against the stored Y, U and V,
    within 2 codes."""
    d = job.dst
    packed = Packed(job)
    rows, cols = packed.window
    rgb = np.clip(np.floor(expected.argb[rows, cols, 1:] + 0.5), 0, 255)
    luma_want, chroma_want = ffmpeg_rgb_to_yuv(job, rgb)
    written = written[rows, cols]
    ys, xs = packed.ys[rows, cols], packed.xs[rows, cols]
    if d.fmt == model.YUV444:
        got = model.argb_from_swizzle(packed.bytes_at(d.base + ys * d.stride + xs * 4, 4), d.swizzle)[..., 1:]
        luma, chroma, pair_written = got[..., 0], got[..., 1:], written
    elif d.fmt == model.YUV422:
        words = model.argb_from_swizzle(packed.bytes_at(d.base + ys * d.stride + (xs >> 1) * 4, 4), d.swizzle)
        luma = np.where(xs % 2 == 0, words[..., 0], words[..., 2])
        chroma = words[:, 0::2][..., [1, 3]]
        pair_written = written[:, 0::2]
    else:
        luma = packed.bytes_at(d.base + ys * d.stride + xs, 1)[..., 0]
        chroma = model.chroma_rows(d, job)[:chroma_want.shape[0], :chroma_want.shape[1]].astype(np.int64)
        pair_written = written[0::2, 0::2]
    label = f"{YUV_MATRICES[job.csc[2]]} {range_name(job.csc[2])} to format {d.fmt}"
    chroma_error = np.abs(chroma - chroma_want).max(axis=-1)
    bad = (chroma_error > 2) & pair_written
    if bad.any():
        y, x = np.argwhere(bad)[0]
        return False, (f"{int(bad.sum())} chroma samples more than 2 codes from ffmpeg ({label}), first pair "
                       f"{x} of row {y} actual {','.join(str(int(c)) for c in chroma[y, x])} ffmpeg "
                       f"{','.join(str(int(c)) for c in chroma_want[y, x])}")
    error = np.abs(luma - luma_want)
    bad = (error > 2) & written
    if bad.any():
        y, x = np.argwhere(bad)[0]
        return False, (f"{int(bad.sum())} Y values more than 2 codes from ffmpeg ({label}), first at "
                       f"({d.x + x},{d.y + y}) actual {int(luma[y, x])} ffmpeg {int(luma_want[y, x])}")
    worst = max(int(np.max(np.where(written, error, 0), initial=0)),
                int(np.max(np.where(pair_written, chroma_error, 0), initial=0)))
    return True, f"{label} within {worst} codes of ffmpeg over {int(written.sum())} pixels"


def describe(job):
    kinds = {model.FILL: "fill", model.BLEND: f"blend rule {job.rule}", model.ROP: f"rop 0x{job.rop3:02x}"}
    text = f"{kinds.get(job.op, job.op)} mode {job.mode} {job.dst.w}x{job.dst.h}"
    if job.op != model.FILL and ((job.src1_en and job.scaled(1)) or
                                 (job.src2_en and not job.src2_is_dst and job.scaled(2))):
        text += " scaled"
    if job.clip_en:
        text += " clipped"
    return text


def job_kind(job):
    """Kind of check of a job. Jobs of the model-only test judge the reference model
    itself and get kinds of their own."""
    kind = engine_kind(job)
    if job.fields.get("test") == "src_model_cross":
        return kind + "_reference"
    return kind


def engine_kind(job):
    if job.op == model.FILL:
        return "fill"
    if job.repeat:
        return "repeat"
    if model.flagged_planes(job) or model.tile_order(job) is not None:
        return "overlap"
    if job.op == model.ROP:
        return "rop"
    if job.polyphase(1) or (job.reads_src2() and job.polyphase(2)):
        return "polyphase"
    if not job.copy_rule():
        return "composition"
    if job.uses_yuv():
        return "csc"
    if job.src1.fmt != model.ARGB8888 and not job.src1.solid:
        return "formats"
    return "scaling" if job.scaled(1) and not job.src1.solid else "copy"


def packed_kind(job):
    """Jobs onto other destination formats, the serialized ones (overlaps that are no
    translation, and every read back of a YUV422 or YUV420_2P destination) apart."""
    return "dst_serialized" if job.op != model.FILL and model.tile_order(job) is not None else "dst_formats"


def run_check(results, kind, job, check, *args):
    try:
        ok, detail = check(*args)
    except model.NotModelled as error:
        ok, detail = False, f"not modelled: {error}"
    except (OSError, RuntimeError) as error:
        ok, detail = False, f"ffmpeg failed: {error}"
    results.report(ok, kind, detail, kind, job_id(job))


def check_packed_job(job, results, yuv_checked):
    """Jobs onto any destination format other than ARGB8888."""
    written = model.window_mask(job)
    label = describe(job)
    expected = None
    try:
        expected = model.compute(job)
        ok, detail = check_packed(job, expected, written)
    except model.NotModelled as error:
        ok, detail = False, f"not modelled: {error}"
    results.report(ok, "numpy", f"({label}) {detail}", packed_kind(job), job_id(job))
    run_check(results, "window", job, check_window, job, written)

    if expected is not None and yuv_dst_eligible(job, expected) and written.any():
        run_check(results, "yuv_destination", job, check_ffmpeg_yuv_dst, job, expected, written)
        yuv_checked.add(("destination", job.dst.fmt))


def check_job(path, results, yuv_checked):
    try:
        job = model.Job(path)
    except (OSError, KeyError, ValueError) as error:
        results.report(False, "dumps", f"unreadable dump {os.path.basename(path.rstrip('/'))}: {error}")
        return
    if job.dst.fmt != model.ARGB8888:
        check_packed_job(job, results, yuv_checked)
        return
    actual, raw, other = actual_pixels(job)
    written = model.window_mask(job) & ~other
    label = describe(job)

    try:
        expected = model.compute(job)
        ok, detail = compare(job, expected, actual, written)
    except model.NotModelled as error:
        ok, detail = False, f"not modelled: {error}"
    results.report(ok, "numpy", f"({label}) {detail}", job_kind(job), job_id(job))
    run_check(results, "window", job, check_window, job, model.window_mask(job))

    if ffmpeg_eligible(job) and written.any():
        run_check(results, "ffmpeg", job, check_ffmpeg, job, raw, written)

    if yuv_eligible(job) and written.any():
        kind = "yuv_reference" if job.fields.get("test") == "src_model_cross" else "yuv_source"
        run_check(results, kind, job, check_ffmpeg_yuv, job, raw, written)
        yuv_checked.add(("source" if kind == "yuv_source" else "reference", job.src1.fmt))


# Kinds that every run of check.sh must judge at least one job of
REQUIRED_KINDS = ("fill", "copy", "scaling", "polyphase", "composition", "csc", "formats", "rop", "repeat",
                  "overlap", "dst_formats", "dst_serialized", "window", "ffmpeg", "yuv_source",
                  "yuv_destination")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump_dir", help="folder holding one sub-folder per dumped job")
    parser.add_argument("--no-summary", action="store_true", help="leave out the closing count")
    parser.add_argument("--kinds", help="file to receive the result lines of every kind of check")
    args = parser.parse_args()

    results = Results()
    if shutil.which("ffmpeg") is None:
        results.report(False, "ffmpeg", "not installed")
    else:
        check_ffmpeg_filters(results)

    jobs = sorted(entry.path for entry in os.scandir(args.dump_dir) if entry.is_dir()) \
        if os.path.isdir(args.dump_dir) else []
    if not jobs:
        results.report(False, "dumps", f"no job dumps in {args.dump_dir}")
    yuv_checked = set()
    for path in jobs:
        check_job(path, results, yuv_checked)

    # ffmpeg must judge every YUV format in both directions
    for direction in ("source", "destination"):
        missing = [str(fmt) for fmt in model.YUV_FORMATS if (direction, fmt) not in yuv_checked]
        if missing:
            results.report(False, f"yuv_{direction}", f"no dumped job of format {', '.join(missing)} is "
                           f"eligible for the ffmpeg YUV {direction} check")
    for kind in REQUIRED_KINDS:
        if kind not in results.judged:
            results.report(False, kind, "no dumped job judged")

    lines = results.kind_lines(listed_failures())
    if not args.kinds:
        print("\n".join("  " + line for line in lines))
    else:
        with open(args.kinds, "w") as handle:
            handle.write("".join(line + "\n" for line in lines))
    if not args.no_summary:
        print(f"{results.passed} passed, {results.failed} failed")
    return 0 if results.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
