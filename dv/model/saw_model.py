#!/usr/bin/env python3
# =============================================================================
# saw_model.py : Sawyer-UWB transaction-level reference model
# =============================================================================

import argparse
import bisect
import math
import re
import sys
from collections import OrderedDict

import numpy as np

# =============================================================================
# Constants of the specification
# =============================================================================

LAG_MIN = -32
LAG_MAX = 31
NUM_LAGS = 64
GROUP_LAGS = 16
GROUP_STARTS = (-32, -16, 0, 16)
LANES = 8
SAMPLE_BITS = 12

QUANTUM = 2048
CREDIT_UNIT = 8
T_CF = 16
DRAIN_MAX = 64
SWITCH_MAX = 16
RT_OVERHEAD = 32
WDOG_UNIT = 1024
CLAIM_DEPTH = 16
NUM_SEGMENTS = 256

RHO2_FRAC = 30
RHO_ONE = 0x8000

MODE_EXHAUSTIVE = 0
MODE_COARSE_FINE = 1

REC_PULSE = 0x01
REC_JOB = 0x02

JOB_OK = 0
JOB_BAD_DESCRIPTOR = 1
JOB_TIMEOUT = 2
JOB_POISONED = 3

BUILD_DEFINES = ("SAW_NUM_PORTS", "SAW_NUM_CTX", "SAW_WIN_LEN",
                 "SAW_NUM_PHASES")


# =============================================================================
# Build parameters
# =============================================================================

class Build:
    """Parameters of one build and the values derived from them."""

    NAMED = {
        "default": (4, 16, 64, 16),
        "small": (1, 4, 32, 4),
        "large": (8, 32, 128, 16),
    }

    def __init__(self, ports=4, contexts=16, win=64, phases=16):
        assert 1 <= ports <= 8
        assert 4 <= contexts <= 32 and contexts % ports == 0
        per_site = contexts // ports
        assert per_site & (per_site - 1) == 0
        assert 32 <= win <= 128 and win % 16 == 0
        assert phases in (4, 8, 16)
        self.ports = ports
        self.sites = ports
        self.contexts = contexts
        self.win = win
        self.phases = phases
        self.ctx_per_site = per_site
        self.group_cycles = win // LANES
        self.w_exh = len(GROUP_STARTS) * phases * self.group_cycles
        self.w_cf = len(GROUP_STARTS) * self.group_cycles + T_CF + \
            phases * self.group_cycles
        self.tmpl_bytes = 4 * phases * win

    @classmethod
    def named(cls, name):
        return cls(*cls.NAMED[name])

    @classmethod
    def from_filelist(cls, path):
        values = {}
        with open(path) as handle:
            for line in handle:
                match = re.match(r"\+define\+(\w+)=(\d+)", line.strip())
                if match:
                    values[match.group(1)] = int(match.group(2))
        return cls(*(values[name] for name in BUILD_DEFINES))

    def w_pulse(self, mode):
        return self.w_cf if mode == MODE_COARSE_FINE else self.w_exh

    def site_of(self, ctx):
        return ctx // self.ctx_per_site

    def build_register(self):
        return (self.ports | (self.contexts << 4) | (self.win << 10) |
                (self.phases << 18))

    def __repr__(self):
        return "Build(ports=%d, contexts=%d, win=%d, phases=%d)" % (
            self.ports, self.contexts, self.win, self.phases)


# =============================================================================
# Sample formats
# =============================================================================

def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def quantize(values, bits=SAMPLE_BITS):
    """Round a complex float array to signed integers, clipped to the range."""
    top = (1 << (bits - 1)) - 1
    re_part = np.clip(np.rint(np.real(values)), -top - 1, top).astype(np.int64)
    im_part = np.clip(np.rint(np.imag(values)), -top - 1, top).astype(np.int64)
    return re_part, im_part


def pack_beat(re_part, im_part):
    """Eight samples into one 192-bit stream beat, lane 0 earliest."""
    beat = 0
    for lane in range(LANES):
        sample = (int(re_part[lane]) & 0xFFF) | \
            ((int(im_part[lane]) & 0xFFF) << 12)
        beat |= sample << (24 * lane)
    return beat


def unpack_beat(beat):
    re_part = np.zeros(LANES, dtype=np.int64)
    im_part = np.zeros(LANES, dtype=np.int64)
    for lane in range(LANES):
        sample = (beat >> (24 * lane)) & 0xFFFFFF
        re_part[lane] = to_signed(sample, 12)
        im_part[lane] = to_signed(sample >> 12, 12)
    return re_part, im_part


def template_words(r_re, r_im):
    """Phase-major 32-bit words of a template, I in bits 15:0."""
    words = []
    for phase in range(r_re.shape[0]):
        for m in range(r_re.shape[1]):
            words.append((int(r_re[phase, m]) & 0xFFFF) |
                         ((int(r_im[phase, m]) & 0xFFFF) << 16))
    return words


def template_from_words(words, build):
    """Decode template words as the hardware does, from bits 11:0 and 27:16."""
    r_re = np.zeros((build.phases, build.win), dtype=np.int64)
    r_im = np.zeros((build.phases, build.win), dtype=np.int64)
    for index, word in enumerate(words):
        phase, m = divmod(index, build.win)
        r_re[phase, m] = to_signed(word, 12)
        r_im[phase, m] = to_signed(word >> 16, 12)
    return r_re, r_im


# =============================================================================
# Correlation and measurement
# =============================================================================

def lags():
    return np.arange(LAG_MIN, LAG_MAX + 1)


def shifted_window(x):
    """Rows x[m + l] for every lag l, zero outside the window."""
    width = len(x)
    index = np.arange(width)[None, :] + lags()[:, None]
    inside = (index >= 0) & (index < width)
    return np.where(inside, x[np.clip(index, 0, width - 1)], 0)


def correlate(x_re, x_im, r_re, r_im):
    """Exact C(l, p) as int64 arrays indexed [p, l + 32]."""
    xs_re = shifted_window(np.asarray(x_re, dtype=np.int64))
    xs_im = shifted_window(np.asarray(x_im, dtype=np.int64))
    r_re = np.asarray(r_re, dtype=np.int64)
    r_im = np.asarray(r_im, dtype=np.int64)
    c_re = r_re @ xs_re.T + r_im @ xs_im.T
    c_im = r_re @ xs_im.T - r_im @ xs_re.T
    return c_re, c_im


def fine_group_start(coarse_lag):
    return -32 + 8 * min(max((coarse_lag + 28) // 8, 0), 6)


def evaluation_order(build, mode, coarse_lag=None):
    """Lag groups in correlator order as (pass, phase, first lag) tuples."""
    if mode == MODE_EXHAUSTIVE:
        return [("main", p, g) for p in range(build.phases)
                for g in GROUP_STARTS]
    order = [("main", 0, g) for g in GROUP_STARTS]
    if coarse_lag is not None:
        start = fine_group_start(coarse_lag)
        order += [("fine", p, start) for p in range(build.phases)]
    return order


def evaluated_mask(phases, mode, coarse_lag):
    """Boolean [p, l + 32] of the lags and phases a pulse evaluates."""
    mask = np.zeros((phases, NUM_LAGS), dtype=bool)
    if mode == MODE_EXHAUSTIVE:
        mask[:, :] = True
    else:
        start = fine_group_start(coarse_lag) - LAG_MIN
        mask[0, :] = True
        mask[:, start:start + GROUP_LAGS] = True
    return mask


def side_power(power_row, lag_mask, center, span):
    """Largest power of one phase at evaluated lags farther than span."""
    far = np.abs(lags() - center) > span
    chosen = power_row[far & lag_mask]
    return int(chosen.max()) if chosen.size else 0


class Result:
    """One pulse result with the fields of the pulse record."""

    FIELDS = ("valid", "edge", "passed", "lag", "phase", "rho", "rho_side",
              "rho2", "mode")

    def __init__(self, **values):
        self.valid = False
        self.edge = False
        self.passed = False
        self.lag = 0
        self.phase = 0
        self.rho = 0
        self.rho_side = 0
        self.rho2 = 0
        self.mode = MODE_EXHAUSTIVE
        self.coarse_lag = None
        self.energy_x = 0
        self.power_peak = 0
        self.energy_peak = 0
        self.power_side = 0
        self.energy_side = 0
        self.__dict__.update(values)

    def fields(self):
        return {name: getattr(self, name) for name in self.FIELDS}

    def __repr__(self):
        return "Result(%s)" % ", ".join(
            "%s=%s" % (k, v) for k, v in self.fields().items())


def ratio_floor(power, energy_x, energy_r):
    return (int(power) << RHO2_FRAC) // (int(energy_x) * int(energy_r))


def measure(x_re, x_im, r_re, r_im, mode=MODE_EXHAUSTIVE, span=0,
            main_min=0, side_max=RHO_ONE):
    """Exact pulse result of a window against a template."""
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    r_re = np.asarray(r_re, dtype=np.int64)
    r_im = np.asarray(r_im, dtype=np.int64)
    phases = r_re.shape[0]
    c_re, c_im = correlate(x_re, x_im, r_re, r_im)
    power = c_re * c_re + c_im * c_im
    energy_x = int(np.sum(x_re * x_re + x_im * x_im))
    energy_r = [int(v) for v in np.sum(r_re * r_re + r_im * r_im, axis=1)]

    coarse_lag = None
    if mode == MODE_COARSE_FINE:
        coarse_lag = int(np.argmax(power[0])) + LAG_MIN
    mask = evaluated_mask(phases, mode, coarse_lag)

    if energy_x == 0 or not any(energy_r):
        return Result(mode=mode, coarse_lag=coarse_lag, energy_x=energy_x)

    # Phase winners, then exact cross-phase compare
    best = None
    for p in range(phases):
        if energy_r[p] == 0:
            continue
        row = np.where(mask[p], power[p], -1)
        index = int(np.argmax(row))
        candidate = (int(power[p, index]), energy_r[p], p, index + LAG_MIN)
        if best is None or candidate[0] * best[1] > best[0] * candidate[1]:
            best = candidate
    power_peak, energy_peak, phase, lag = best

    # Side lobe at the peak phase
    power_side = side_power(power[phase], mask[phase], lag, span)
    energy_side = energy_peak
    if mode == MODE_COARSE_FINE and phase != 0 and energy_r[0] != 0:
        coarse_side = side_power(power[0], mask[0], lag, span)
        if coarse_side * energy_peak > power_side * energy_r[0]:
            power_side = coarse_side
            energy_side = energy_r[0]

    rho2 = ratio_floor(power_peak, energy_x, energy_peak)
    rho = math.isqrt(rho2)
    rho_side = 0
    if power_side:
        rho_side = math.isqrt(ratio_floor(power_side, energy_x, energy_side))
    edge = lag in (LAG_MIN, LAG_MAX)
    passed = not edge and rho >= main_min and rho_side <= side_max
    return Result(valid=True, edge=edge, passed=passed, lag=lag, phase=phase,
                  rho=rho, rho_side=rho_side, rho2=rho2, mode=mode,
                  coarse_lag=coarse_lag, energy_x=energy_x,
                  power_peak=power_peak, energy_peak=energy_peak,
                  power_side=power_side, energy_side=energy_side)


def measure_float(x_re, x_im, r_re, r_im, mode=MODE_EXHAUSTIVE):
    """Float64 rho, lag and phase at the float64 argmax of P / Er."""
    x = np.asarray(x_re, dtype=np.float64) + 1j * np.asarray(x_im, np.float64)
    r = np.asarray(r_re, dtype=np.float64) + 1j * np.asarray(r_im, np.float64)
    c = np.conj(r) @ shifted_window(x).T
    power = np.abs(c) ** 2
    energy_x = float(np.sum(np.abs(x) ** 2))
    energy_r = np.sum(np.abs(r) ** 2, axis=1)
    coarse_lag = None
    if mode == MODE_COARSE_FINE:
        coarse_lag = int(np.argmax(power[0])) + LAG_MIN
    mask = evaluated_mask(r.shape[0], mode, coarse_lag)
    mask &= (energy_r > 0)[:, None]
    if energy_x == 0 or not mask.any():
        return None
    score = np.full(power.shape, -np.inf)
    score[mask] = (power / np.where(energy_r > 0, energy_r, 1)[:, None])[mask]
    phase, index = np.unravel_index(int(np.argmax(score)), score.shape)
    rho = math.sqrt(power[phase, index] / (energy_x * energy_r[phase]))
    return rho, int(index) + LAG_MIN, int(phase)


# =============================================================================
# Capture detector
# =============================================================================

class SampleStream:
    """A port's sample stream, zero except in the stored segments."""

    def __init__(self, length):
        self.length = length
        self.segments = []
        self.starts = []
        self.ends = []
        self.ordered = True

    def add(self, start, re_part, im_part):
        assert start >= 0 and start + len(re_part) <= self.length
        self.segments.append((start, np.asarray(re_part, dtype=np.int64),
                              np.asarray(im_part, dtype=np.int64)))
        self.ordered = False

    def _order(self):
        if self.ordered:
            return
        self.segments.sort(key=lambda item: item[0])
        for (a, ra, _), (b, _, _) in zip(self.segments, self.segments[1:]):
            assert a + len(ra) <= b, "stream segments overlap"
        self.starts = [item[0] for item in self.segments]
        self.ends = [item[0] + len(item[1]) for item in self.segments]
        self.ordered = True

    def dense(self, low, high):
        self._order()
        re_part = np.zeros(high - low, dtype=np.int64)
        im_part = np.zeros(high - low, dtype=np.int64)
        first = bisect.bisect_right(self.ends, low)
        last = bisect.bisect_left(self.starts, high)
        for start, seg_re, seg_im in self.segments[first:last]:
            a = max(low, start)
            b = min(high, start + len(seg_re))
            if a < b:
                re_part[a - low:b - low] = seg_re[a - start:b - start]
                im_part[a - low:b - low] = seg_im[a - start:b - start]
        return re_part, im_part

    def islands(self):
        """Sample ranges outside which E8 is zero."""
        self._order()
        spans = []
        for start, seg_re, _ in self.segments:
            end = min(start + len(seg_re) + 7, self.length)
            if spans and start <= spans[-1][1]:
                spans[-1][1] = max(spans[-1][1], end)
            else:
                spans.append([start, end])
        return spans

    def beats(self):
        """Nonzero beats as a dict of beat index to 192-bit value."""
        self._order()
        result = {}
        for start, seg_re, seg_im in self.segments:
            first = start // LANES
            last = (start + len(seg_re) - 1) // LANES
            re_part = np.zeros((last - first + 1) * LANES, dtype=np.int64)
            im_part = np.zeros_like(re_part)
            offset = start - first * LANES
            re_part[offset:offset + len(seg_re)] = seg_re
            im_part[offset:offset + len(seg_re)] = seg_im
            for beat in range(first, last + 1):
                lane = (beat - first) * LANES
                value = pack_beat(re_part[lane:lane + LANES],
                                  im_part[lane:lane + LANES])
                if value:
                    result[beat] = result.get(beat, 0) | value
        return result


def energy8(re_part, im_part):
    """E8 over the given samples, each sum over the sample and seven before."""
    energy = re_part * re_part + im_part * im_part
    total = np.concatenate(([0], np.cumsum(energy)))
    index = np.arange(len(energy))
    return total[index + 1] - total[np.maximum(index - 7, 0)]


class Capture:
    """One trigger with its window and the sequence number of its commit."""

    def __init__(self, sample, window_start, complete, seq, x_re, x_im):
        self.timestamp = sample
        self.window_start = window_start
        self.complete = complete
        self.seq = seq
        self.x_re = x_re
        self.x_im = x_im


def detect(stream, threshold, holdoff, pre, win):
    """Triggers, windows and sequence numbers for a sample stream."""
    gap = max(holdoff, win)
    pre = min(pre, win - 1)
    triggers = []
    if threshold <= 0:
        triggers = list(range(0, stream.length, gap))
    else:
        last = None
        for low, high in stream.islands():
            re_part, im_part = stream.dense(max(low - 7, 0), high)
            e8 = energy8(re_part, im_part)[low - max(low - 7, 0):]
            candidates = np.flatnonzero(e8 >= threshold) + low
            position = 0
            while position < len(candidates):
                if last is not None:
                    position = int(np.searchsorted(candidates, last + gap))
                    if position >= len(candidates):
                        break
                last = int(candidates[position])
                triggers.append(last)
                position += 1

    captures = []
    seq = 0
    for sample in triggers:
        start = sample - pre
        complete = start + win <= stream.length
        x_re, x_im = (None, None)
        if complete:
            x_re, x_im = stream.dense(start, start + win)
        captures.append(Capture(sample, start, complete,
                                seq if complete else None, x_re, x_im))
        seq += 1 if complete else 0
    return captures


# =============================================================================
# Descriptors and completion records
# =============================================================================

def encode_descriptor(ctx, pulses, rt=False, pulse_records=True, watchdog=0,
                      tag=0, reserved=0):
    """Eight words of a descriptor. reserved is ORed into word 0 as given."""
    words = [0] * 8
    words[0] = (ctx & 0x1F) | (int(rt) << 8) | (int(pulse_records) << 9) | \
        reserved
    words[1] = pulses & 0xFFFF
    words[2] = watchdog & 0xFFFF
    words[3] = tag & 0xFFFFFFFF
    return words


def descriptor_is_bad(build, words):
    reserved = [~0x31F, ~0xFFFF, ~0xFFFF, 0, ~0, ~0, ~0, ~0]
    bad_bits = any(w & r & 0xFFFFFFFF for w, r in zip(words, reserved))
    return bad_bits or (words[0] & 0x1F) >= build.ctx_per_site or \
        (words[1] & 0xFFFF) == 0


def encode_pulse_record(ctx, gen, result, tag, timestamp, index, seq):
    """Pulse record words with the ring phase bit clear."""
    words = [0] * 8
    words[0] = REC_PULSE | (ctx << 8) | ((gen & 0xFF) << 16) | \
        (int(result.valid) << 24) | (int(result.edge) << 25) | \
        (int(result.passed) << 26) | (int(result.mode) << 27)
    words[1] = tag & 0xFFFFFFFF
    words[2] = timestamp & 0xFFFFFFFF
    words[3] = (timestamp >> 32) & 0xFFFFFFFF
    words[4] = result.rho | (result.rho_side << 16)
    words[5] = result.rho2
    words[6] = (result.lag & 0xFF) | (result.phase << 8) | (index << 16)
    words[7] = seq & 0x7FFFFFFF
    return words


def encode_job_record(ctx, tag, status=JOB_OK, rt_overrun=False,
                      skipped=False, rt=False, done=0, passed=0, failed=0,
                      invalid=0, ready_cycle=0, done_cycle=0, overruns=0):
    words = [0] * 8
    words[0] = REC_JOB | ((ctx & 0x1F) << 8) | (status << 16) | \
        (int(rt_overrun) << 24) | (int(skipped) << 25) | (int(rt) << 26)
    words[1] = tag & 0xFFFFFFFF
    words[2] = done | (passed << 16)
    words[3] = failed | (invalid << 16)
    words[4] = ready_cycle & 0xFFFFFFFF
    words[5] = done_cycle & 0xFFFFFFFF
    words[6] = overruns & 0xFFFF
    return words


PULSE_FIELDS = (
    ("TYPE", 0, 0, 8), ("CTX", 0, 8, 5), ("GEN", 0, 16, 8),
    ("VALID", 0, 24, 1), ("EDGE", 0, 25, 1), ("PASS", 0, 26, 1),
    ("MODE", 0, 27, 1), ("TAG", 1, 0, 32), ("TS_LO", 2, 0, 32),
    ("TS_HI", 3, 0, 32), ("RHO", 4, 0, 16), ("RHO_SIDE", 4, 16, 16),
    ("RHO2", 5, 0, 31), ("LAG", 6, 0, 8), ("PHASE", 6, 8, 4),
    ("INDEX", 6, 16, 16), ("SEQ", 7, 0, 31), ("PHASE_BIT", 7, 31, 1))

JOB_FIELDS = (
    ("TYPE", 0, 0, 8), ("CTX", 0, 8, 5), ("STATUS", 0, 16, 8),
    ("RT_OVERRUN", 0, 24, 1), ("WINDOW_SKIPPED", 0, 25, 1), ("RT", 0, 26, 1),
    ("TAG", 1, 0, 32), ("DONE", 2, 0, 16), ("PASSED", 2, 16, 16),
    ("FAILED", 3, 0, 16), ("INVALID", 3, 16, 16),
    ("READY_CYCLE", 4, 0, 32), ("DONE_CYCLE", 5, 0, 32),
    ("OVERRUNS", 6, 0, 16), ("PHASE_BIT", 7, 31, 1))


def record_fields(words):
    """Field dict of a record, by its TYPE."""
    table = JOB_FIELDS if (words[0] & 0xFF) == REC_JOB else PULSE_FIELDS
    return {name: (words[word] >> lsb) & ((1 << width) - 1)
            for name, word, lsb, width in table}


def record_reserved_mask(words):
    """Mask of the bits of each word that no field covers."""
    table = JOB_FIELDS if (words[0] & 0xFF) == REC_JOB else PULSE_FIELDS
    used = [0] * 8
    for _, word, lsb, width in table:
        used[word] |= ((1 << width) - 1) << lsb
    return [~u & 0xFFFFFFFF for u in used]


# =============================================================================
# Register map
# =============================================================================

ID_VALUE = 0x53570100

GLOBAL_REGS = {
    "ID": 0x000, "BUILD": 0x004, "CTRL": 0x008, "FAULT": 0x00C,
    "CYCLE_LO": 0x010, "CYCLE_HI": 0x014, "SEG_FREE": 0x018,
    "WEIGHT": 0x100, "RESERVE": 0x140, "QUOTA": 0x180, "SEG_USED": 0x1C0,
}

SITE_REGS = {
    "SITE_CTRL": 0x000, "SITE_STATUS": 0x004, "IRQ_STATUS": 0x008,
    "IRQ_ENABLE": 0x00C, "ERR_CAUSE": 0x010,
    "DQ_BASE_LO": 0x020, "DQ_BASE_HI": 0x024, "DQ_SIZE": 0x028,
    "DQ_PROD": 0x02C, "DQ_CONS": 0x030,
    "CQ_BASE_LO": 0x040, "CQ_BASE_HI": 0x044, "CQ_SIZE": 0x048,
    "CQ_PROD": 0x04C, "CQ_CONS": 0x050,
    "CAP_CTRL": 0x080, "CAP_THRESHOLD": 0x084, "CAP_HOLDOFF": 0x088,
    "CAP_PRE": 0x08C, "CAP_TRIGGERS": 0x090, "CAP_DROP_NOSEG": 0x094,
    "CAP_DROP_DRAIN": 0x098, "CAP_COMMITTED": 0x09C,
}

CTX_REGS = {
    "TMPL_BASE_LO": 0x100, "TMPL_BASE_HI": 0x104, "CTX_CFG": 0x108,
    "MAIN_MIN": 0x10C, "SIDE_MAX": 0x110, "CTX_STATUS": 0x114,
    "CTX_OVERRUN": 0x118,
}
CTX_STRIDE = 0x20

STAT_REGS = {
    "STAT_PULSES": 0x800, "STAT_PASSED": 0x804, "STAT_FAILED": 0x808,
    "STAT_INVALID": 0x80C, "STAT_EDGE": 0x810, "STAT_RHO_SUM": 0x814,
    "STAT_RHO_MIN": 0x818, "STAT_RHO_MAX": 0x81C, "STAT_HIST": 0x820,
}
STAT_STRIDE = 0x40

ERR_DESC_FETCH = 1 << 0
ERR_CPL_WRITE = 1 << 1
ERR_TIMEOUT = 1 << 2
ERR_POISON = 1 << 3
ERR_BAD_DESC = 1 << 4


def reg_global(name, site=0):
    offset = GLOBAL_REGS[name]
    return offset + 4 * site if offset >= 0x100 else offset


def reg_site(site, name):
    return 0x1000 * (site + 1) + SITE_REGS[name]


def reg_ctx(site, ctx, name):
    return 0x1000 * (site + 1) + CTX_REGS[name] + CTX_STRIDE * ctx


def reg_stat(site, ctx, name, bin_index=0):
    return 0x1000 * (site + 1) + STAT_REGS[name] + STAT_STRIDE * ctx + \
        4 * bin_index


# =============================================================================
# Statistics
# =============================================================================

class ContextStats:
    """Register values of one context's statistics block."""

    def __init__(self):
        self.pulses = 0
        self.passed = 0
        self.failed = 0
        self.invalid = 0
        self.edge = 0
        self.rho_sum = 0
        self.rho_min = 0xFFFF
        self.rho_max = 0
        self.hist = [0] * 8

    def update(self, result):
        self.pulses += 1
        if not result.valid:
            self.invalid += 1
            return
        self.passed += int(result.passed)
        self.failed += int(not result.passed)
        self.edge += int(result.edge)
        self.rho_sum = (self.rho_sum + result.rho) & 0xFFFFFFFF
        self.rho_min = min(self.rho_min, result.rho)
        self.rho_max = max(self.rho_max, result.rho)
        self.hist[(result.lag - LAG_MIN) // 8] += 1

    def registers(self):
        values = {
            "STAT_PULSES": self.pulses, "STAT_PASSED": self.passed,
            "STAT_FAILED": self.failed, "STAT_INVALID": self.invalid,
            "STAT_EDGE": self.edge, "STAT_RHO_SUM": self.rho_sum,
            "STAT_RHO_MIN": self.rho_min, "STAT_RHO_MAX": self.rho_max,
        }
        return values, list(self.hist)


# =============================================================================
# Template cache
# =============================================================================

LINE_BYTES = 64
CACHE_WAYS = 8
CACHE_SETS = 128


def bit_reverse(value, width):
    result = 0
    for _ in range(width):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def ctx_width(contexts):
    return max(1, (contexts - 1).bit_length())


def cache_set(line_addr, ctx, contexts, sets=CACHE_SETS):
    """set(A, c) = A[6:0] XOR (bitrev(c) << (7 - CTX_W)) for 128 sets."""
    set_bits = sets.bit_length() - 1
    width = ctx_width(contexts)
    assert sets == 1 << set_bits and width <= set_bits
    skew = bit_reverse(ctx, width) << (set_bits - width)
    return (line_addr & (sets - 1)) ^ skew


def template_trace(ctx, base, size):
    """Line accesses of one pass over a template, in phase order."""
    return [(ctx, line) for line in range(base // LINE_BYTES,
                                          (base + size) // LINE_BYTES)]


class SelfishLru:
    """Trace model of the template cache.

    A line is tagged with its owning context and its line address (byte
    address divided by 64), and a read hits only a line of its own context.
    access() returns (hit, way, evicted), where way is the hit or victim way
    and evicted is the (ctx, line address) it held, or None. A miss installs
    the line at once, so a later access of the same context to that line is
    a hit, which is the merge of a miss into a live fill. With selfish=False
    the ownership bit is ignored, which gives plain LRU.
    """

    def __init__(self, ways=CACHE_WAYS, sets=CACHE_SETS, contexts=16,
                 selfish=True):
        self.ways = ways
        self.sets = sets
        self.contexts = contexts
        self.selfish = selfish
        self.tag = [[None] * ways for _ in range(sets)]
        self.recency = [[] for _ in range(sets)]

    def set_of(self, ctx, line_addr):
        return cache_set(line_addr, ctx, self.contexts, self.sets)

    def ages(self, set_index):
        """Age of each way, None for an invalid way."""
        order = self.recency[set_index]
        return [order.index(w) if w in order else None
                for w in range(self.ways)]

    def lookup(self, ctx, line_addr):
        set_index = self.set_of(ctx, line_addr)
        for way, tag in enumerate(self.tag[set_index]):
            if tag == (ctx, line_addr):
                return way
        return None

    def victim(self, set_index, ctx):
        tags = self.tag[set_index]
        for way in range(self.ways):
            if tags[way] is None:
                return way
        ages = self.ages(set_index)
        best_way, best_key = None, -1
        for way in range(self.ways):
            foreign = self.selfish and tags[way][0] != ctx
            key = (int(foreign) << 3) | ages[way]
            if key > best_key:
                best_way, best_key = way, key
        return best_way

    def touch(self, set_index, way):
        order = self.recency[set_index]
        if way in order:
            order.remove(way)
        order.insert(0, way)

    def access(self, ctx, line_addr):
        set_index = self.set_of(ctx, line_addr)
        way = self.lookup(ctx, line_addr)
        if way is not None:
            self.touch(set_index, way)
            return True, way, None
        way = self.victim(set_index, ctx)
        evicted = self.tag[set_index][way]
        self.tag[set_index][way] = (ctx, line_addr)
        self.touch(set_index, way)
        return False, way, evicted

    def run(self, trace):
        """Results of a trace of (ctx, line address) accesses."""
        return [self.access(*item) for item in trace]

    def fills(self, trace):
        """Misses of a trace in order, each as (ctx, line address)."""
        return [item for item in trace if not self.access(*item)[0]]

    def copy(self):
        other = SelfishLru(self.ways, self.sets, self.contexts, self.selfish)
        other.tag = [list(row) for row in self.tag]
        other.recency = [list(row) for row in self.recency]
        return other

    def invalidate(self, predicate):
        """Drop every valid line for which predicate(ctx, line)."""
        for set_index in range(self.sets):
            for way in range(self.ways):
                tag = self.tag[set_index][way]
                if tag is not None and predicate(*tag):
                    self.tag[set_index][way] = None
                    self.recency[set_index].remove(way)

    def invalidate_ctx(self, ctx):
        self.invalidate(lambda owner, line: owner == ctx)

    def invalidate_site(self, site, ctx_per_site):
        self.invalidate(lambda owner, line: owner // ctx_per_site == site)

    def purge(self, ctx, first_line, count):
        """Swap of one context: its lines of the old template only."""
        self.invalidate(lambda owner, line: owner == ctx and
                        first_line <= line < first_line + count)

    def valid_ways(self, set_index):
        return sum(tag is not None for tag in self.tag[set_index])

    def check(self):
        """Ages order exactly the valid ways, each line in its own set once."""
        for set_index in range(self.sets):
            tags = [t for t in self.tag[set_index] if t is not None]
            assert len(tags) == len(set(tags))
            for ctx, line in tags:
                assert self.set_of(ctx, line) == set_index
            valid = {w for w in range(self.ways)
                     if self.tag[set_index][w] is not None}
            assert set(self.recency[set_index]) == valid


class WarmCache:
    """Warm and cold contexts over the cache model.

    Every access of a context, the lines of a touch included, goes through
    one SelfishLru and is logged as (ctx, line address, hit), so the miss
    order of the log is the expected fill order. A context is warm on the
    (base, generation) its last complete touch latched, and None when cold.
    """

    def __init__(self, build, cache=None):
        self.build = build
        self.cache = cache or SelfishLru(contexts=build.contexts)
        self.base = {}
        self.gen = {}
        self.warm = {}
        self.users = {}
        self.log = []

    def lines(self, base):
        first = base // LINE_BYTES
        return list(range(first, first + self.build.tmpl_bytes // LINE_BYTES))

    def access(self, ctx, line):
        hit = self.cache.access(ctx, line)[0]
        self.log.append((ctx, line, hit))
        return hit

    def is_warm(self, ctx):
        return self.warm.get(ctx) is not None

    # -------------------------------------------------------------------------
    # Context events
    # -------------------------------------------------------------------------
    def write_base(self, ctx, base):
        """TMPL_BASE write: new generation, cold until a touch of base.

        The old base's lines are purged once it has no user, which is at
        once unless a dispatched pulse still holds it (see release).
        """
        old = self.base.get(ctx)
        self.base[ctx] = base
        self.gen[ctx] = self.gen.get(ctx, 0) + 1
        self.warm[ctx] = None
        if old is not None and old != base and                 not self.users.get((ctx, old)):
            self.cache.purge(ctx, old // LINE_BYTES,
                             self.build.tmpl_bytes // LINE_BYTES)
        return self.gen[ctx]

    def touch(self, ctx, stop=None, error=None):
        """Touch of the current base, line by line in address order.

        stop ends the walk after that many lines (a cancel by a TMPL_BASE
        write or a site reset). error is the index of a line answered with
        an error, which poisons the job. Returns (misses, outcome), misses
        as byte addresses and outcome "warm", "cancelled" or "poisoned".
        """
        base = self.base[ctx]
        gen = self.gen[ctx]
        misses = []
        for index, line in enumerate(self.lines(base)):
            if stop is not None and index >= stop:
                return misses, "cancelled"
            if index == error:
                misses.append(line * LINE_BYTES)
                self.poison(ctx)
                return misses, "poisoned"
            if not self.access(ctx, line):
                misses.append(line * LINE_BYTES)
        if self.gen[ctx] == gen:
            self.warm[ctx] = (base, gen)
        return misses, "warm"

    def activate(self, ctx, rt=False, error=None):
        """A job becomes active: a touch when cold, and at every real-time
        acceptance. Returns the touch's (misses, outcome) or None."""
        if rt or not self.is_warm(ctx):
            return self.touch(ctx, error=error)
        return None

    def dispatch(self, ctx):
        """Base and generation a pulse latches, only on a warm context."""
        assert self.is_warm(ctx), "pulse of a cold context dispatched"
        latched = self.warm[ctx]
        key = (ctx, latched[0])
        self.users[key] = self.users.get(key, 0) + 1
        return latched

    def run(self, ctx, latched):
        """One pass of a dispatched pulse over its latched template, then its
        release. Returns the missed byte addresses."""
        misses = [line * LINE_BYTES for line in self.lines(latched[0])
                  if not self.access(ctx, line)]
        self.release(ctx, latched)
        return misses

    def release(self, ctx, latched):
        key = (ctx, latched[0])
        self.users[key] -= 1
        if not self.users[key] and self.base.get(ctx) != latched[0]:
            self.cache.purge(ctx, latched[0] // LINE_BYTES,
                             self.build.tmpl_bytes // LINE_BYTES)

    def timeout(self, ctx):
        """A watchdog expiry keeps the lines, so the context stays warm."""

    def poison(self, ctx):
        self.cache.invalidate_ctx(ctx)
        self.warm[ctx] = None

    def site_reset(self, site):
        per_site = self.build.ctx_per_site
        self.cache.invalidate_site(site, per_site)
        for ctx in range(site * per_site, (site + 1) * per_site):
            self.warm[ctx] = None
            self.base.pop(ctx, None)
            self.gen.pop(ctx, None)

    def misses(self, low, high, since=0):
        """Missed byte addresses in low to high, in access order."""
        return [line * LINE_BYTES for _, line, hit in self.log[since:]
                if not hit and low <= line * LINE_BYTES < high]


def ready_cycle(accepted, first_commit, warm_at):
    """READY_CYCLE: accepted, first window committed and context warm. A
    None argument means the job never became ready, which reports its
    acceptance cycle."""
    if first_commit is None or warm_at is None:
        return accepted
    return max(accepted, first_commit, warm_at)


def watchdog_expiry(start, limit, cold):
    """Cycle the watchdog of a job active from start expires, counting
    limit x 1,024 cycles in which its context is warm. cold lists the
    (first, end) cycle spans in which the context is cold."""
    remaining = limit * WDOG_UNIT
    now = start
    for first, end in sorted(cold):
        if end <= now:
            continue
        first = max(first, now)
        if first - now >= remaining:
            break
        remaining -= first - now
        now = end
    return now + remaining


# =============================================================================
# Scheduling formulas
# =============================================================================

def credit(weight):
    return CREDIT_UNIT * max(1, weight)


def rt_admitted(build, pulses, mode):
    return RT_OVERHEAD + pulses * build.w_pulse(mode) <= QUANTUM


def rt_limit(build, mode):
    return (QUANTUM - RT_OVERHEAD) // build.w_pulse(mode)


def latency_bound(build, pulses, mode, others=0):
    """L_RT with k other sites holding real-time work."""
    return max(1, others) * QUANTUM + pulses * build.w_pulse(mode) + DRAIN_MAX


def resume_work(build, mode, done):
    """Correlator cycles left to a pulse suspended after done MAC cycles.

    An exhaustive pulse resumes at the first lag group of the phase it was
    in and a coarse-then-fine pulse at the start of its coarse pass.
    """
    if mode == MODE_COARSE_FINE:
        return build.w_cf
    order = evaluation_order(build, mode)
    group = min(max(done, 0) // build.group_cycles, len(order) - 1)
    phase = order[group][1]
    first = next(n for n, entry in enumerate(order) if entry[1] == phase)
    return (len(order) - first) * build.group_cycles


def wait_bound(build, weights, site, borrowers=0):
    """T_wait of a backlogged site, for any weights.

    The site needs up to V visits to clear a debt just under one pulse. A
    site that the turn can reach past another site with a credit below one
    pulse may run one more pulse.
    """
    visits = -(-build.w_exh // credit(weights[site]))
    light = [credit(w) < build.w_exh for w in weights]
    others = 0
    for s, w in enumerate(weights):
        if s != site:
            passed = any(light[t] for t in range(len(weights)) if t != s)
            others += visits * credit(w) + (2 if passed else 1) * build.w_exh
    return others + borrowers * (2 * QUANTUM + build.w_exh)


def longest_gap(order, site, work):
    """Longest run of other sites' pulses between two pulses of a site."""
    served = [k for k, s in enumerate(order) if s == site]
    return max(b - a - 1 for a, b in zip(served, served[1:])) * work


def share_order(weights, backlogged, work, pulses):
    """Sites of back-to-back pulses of equal work under deficit round robin.

    The next pulse is chosen while the one before it runs, so the running
    pulse is work dispatched and not yet charged. The turn passes to the next
    backlogged site. A visit that the turn brings from another site whose
    credit is below one pulse tests the deficit less that work for the
    one-credit cap, and every other visit tests the deficit alone.
    """
    sites = len(weights)
    deficit = [0] * sites
    turn = 0
    running = None
    order = []
    for _ in range(pulses):
        pending = [0] * sites
        if running is not None:
            pending[running] = work
        while not (backlogged[turn] and deficit[turn] - pending[turn] > 0):
            step = next(k for k in range(1, sites + 1)
                        if backlogged[(turn + k) % sites])
            passed = backlogged[turn] and step < sites and \
                credit(weights[turn]) < work
            turn = (turn + step) % sites
            if passed:
                capped = deficit[turn] - pending[turn] > 0
            else:
                capped = deficit[turn] > 0
            if capped:
                deficit[turn] = credit(weights[turn])
            else:
                deficit[turn] += credit(weights[turn])
        if running is not None:
            deficit[running] -= work
        running = turn
        order.append(turn)
    return order


def share(weights, site):
    effective = [max(1, w) for w in weights]
    return effective[site] / sum(effective)


def fairness_applies(weights):
    effective = [max(1, w) for w in weights]
    return sum(effective) <= 256 and \
        all(w / sum(effective) >= 8 / 256 for w in effective)


# =============================================================================
# Pulse shapes
# =============================================================================

def gaussian_pulse(t, sigma=1.6, chirp=0.08, tilt=0.25):
    """Gaussian-windowed complex pulse, t in samples from its centre."""
    t = np.asarray(t, dtype=np.float64)
    return np.exp(-0.5 * (t / sigma) ** 2) * \
        np.exp(1j * (chirp * t * t + tilt * t))


def make_template(build, centre, amplitude=1500.0, **shape):
    """Phases of a reference pulse, phase p delayed by p / P samples."""
    m = np.arange(build.win)
    rows = [amplitude * gaussian_pulse(m - centre - p / build.phases, **shape)
            for p in range(build.phases)]
    return quantize(np.array(rows))


# =============================================================================
# Self-tests
# =============================================================================

def _direct_correlation(x, r, lag):
    total = 0
    for m in range(len(r)):
        k = m + lag
        if 0 <= k < len(x):
            total += x[k] * r[m].conjugate()
    return total


def _selftest_measurement(rng):
    build = Build.named("default")
    r_re, r_im = make_template(build, 30.0)

    # Template equal to the window
    for phase in range(build.phases):
        r_all_re = np.repeat(r_re[phase:phase + 1], build.phases, axis=0)
        r_all_im = np.repeat(r_im[phase:phase + 1], build.phases, axis=0)
        result = measure(r_re[phase], r_im[phase], r_all_re, r_all_im)
        assert result.valid and result.rho == RHO_ONE and \
            result.rho2 == 1 << 30, result
        assert result.lag == 0 and result.phase == 0, result
    result = measure(r_re[5], r_im[5], r_re, r_im, span=4)
    assert (result.lag, result.phase, result.rho) == (0, 5, RHO_ONE), result

    # Correlation against a direct sum
    for _ in range(3):
        x_re = rng.integers(-2048, 2048, build.win)
        x_im = rng.integers(-2048, 2048, build.win)
        t_re = rng.integers(-2048, 2048, (2, build.win))
        t_im = rng.integers(-2048, 2048, (2, build.win))
        c_re, c_im = correlate(x_re, x_im, t_re, t_im)
        x = [complex(a, b) for a, b in zip(x_re, x_im)]
        for p in range(2):
            r = [complex(a, b) for a, b in zip(t_re[p], t_im[p])]
            for lag in (-32, -1, 0, 17, 31):
                value = _direct_correlation(x, r, lag)
                assert c_re[p, lag + 32] == value.real
                assert c_im[p, lag + 32] == value.imag

    # Worst-case magnitudes fit the stated widths
    full = np.full(128, -2048)
    c_re, c_im = correlate(full, full, full[None, :], full[None, :])
    assert np.abs(c_re).max() < 2**31 and np.abs(c_im).max() < 2**31
    assert int(np.sum(full * full * 2)) < 2**31

    # Delay of the window appears as the lag, edges flagged and failed
    for delay in (-32, -7, 0, 9, 31):
        d_re, d_im = make_template(build, 32 - delay // 2)
        x_re = np.zeros(build.win, dtype=np.int64)
        x_im = np.zeros(build.win, dtype=np.int64)
        low, high = max(0, delay), min(build.win, build.win + delay)
        x_re[low:high] = d_re[0, low - delay:high - delay]
        x_im[low:high] = d_im[0, low - delay:high - delay]
        result = measure(x_re, x_im, d_re, d_im, main_min=0)
        assert result.rho == RHO_ONE, (delay, result)
        assert result.lag == delay and result.phase == 0, (delay, result)
        assert result.edge == (delay in (-32, 31))
        assert result.passed == (not result.edge)

    # Invalid results
    zero = np.zeros(build.win, dtype=np.int64)
    result = measure(zero, zero, r_re, r_im)
    assert not result.valid and result.fields() == Result().fields()
    zero_t = np.zeros_like(r_re)
    result = measure(r_re[0], r_im[0], zero_t, zero_t, MODE_COARSE_FINE)
    assert not result.valid

    # Zero phases are skipped
    half_re, half_im = r_re.copy(), r_im.copy()
    half_re[::2] = 0
    half_im[::2] = 0
    result = measure(r_re[4], r_im[4], half_re, half_im)
    assert result.valid and result.phase % 2 == 1

    # Ties go to the lower phase, then the lower lag
    x_re = np.zeros(build.win, dtype=np.int64)
    x_im = np.zeros(build.win, dtype=np.int64)
    x_re[[20, 40]] = 100
    t_re = np.zeros((build.phases, build.win), dtype=np.int64)
    t_im = np.zeros_like(t_re)
    t_re[3:, 30] = 50
    result = measure(x_re, x_im, t_re, t_im, span=4)
    assert (result.lag, result.phase) == (-10, 3), result
    assert result.rho2 == 1 << 29 and result.power_side == result.power_peak

    # Side lobe outside the span, zero when nothing lies outside it
    x_re = np.zeros(build.win, dtype=np.int64)
    x_re[32] = 1000
    x_re[40] = 500
    t_re = np.zeros((build.phases, build.win), dtype=np.int64)
    t_re[:, 32] = 100
    for span, side in ((3, 500 * 100), (7, 500 * 100), (8, 0)):
        result = measure(x_re, x_im * 0, t_re, t_re * 0, span=span)
        assert result.lag == 0 and result.power_side == side * side, result
    assert result.rho_side == 0
    result = measure(x_re, x_im * 0, t_re, t_re * 0, span=31)
    assert result.power_side == 0 and result.rho_side == 0

    # Coarse-then-fine groups always hold the coarse peak
    for coarse in range(LAG_MIN, LAG_MAX + 1):
        start = fine_group_start(coarse)
        assert start <= coarse < start + GROUP_LAGS and start % 8 == 0
        assert -32 <= start <= 16
    assert len(evaluation_order(build, MODE_EXHAUSTIVE)) * \
        build.group_cycles == build.w_exh == 512
    assert build.w_cf == 176

    # Random pulses: float and exact agree, coarse-fine never beats exhaustive
    worst = 0.0
    for _ in range(200):
        frac = rng.uniform(0, 1)
        shift = rng.integers(-20, 20)
        amp = 10 ** rng.uniform(1.5, 3.2)
        m = np.arange(build.win)
        pulse = amp * gaussian_pulse(m - 30 - shift - frac) * \
            np.exp(1j * rng.uniform(0, 2 * np.pi))
        noise = rng.normal(0, 3, build.win) + 1j * rng.normal(0, 3, build.win)
        x_re, x_im = quantize(pulse + noise)
        for mode in (MODE_EXHAUSTIVE, MODE_COARSE_FINE):
            exact = measure(x_re, x_im, r_re, r_im, mode, span=3)
            rho, lag, phase = measure_float(x_re, x_im, r_re, r_im, mode)
            assert (lag, phase) == (exact.lag, exact.phase)
            assert exact.rho2 <= 1 << 30
            worst = max(worst, abs(exact.rho / RHO_ONE - rho))
        full_result = measure(x_re, x_im, r_re, r_im)
        fine_result = measure(x_re, x_im, r_re, r_im, MODE_COARSE_FINE)
        assert fine_result.rho2 <= full_result.rho2
    assert worst < 2 ** -15 + 1e-9, worst


def _selftest_capture():
    build = Build.named("default")
    stream = SampleStream(4096)
    burst = np.array([0, 10, 40, 40, 40, 10, 0, 0], dtype=np.int64)
    stream.add(1000, burst, np.zeros(8, dtype=np.int64))
    stream.add(1030, burst, np.zeros(8, dtype=np.int64))
    stream.add(3000, burst, np.zeros(8, dtype=np.int64))
    captures = detect(stream, threshold=1800, holdoff=0, pre=32, win=64)
    # E8 is 1700 at 1002 and 3300 at 1003
    assert [c.timestamp for c in captures] == [1003, 3003], \
        [c.timestamp for c in captures]
    assert captures[0].window_start == 971 and captures[0].seq == 0
    assert captures[0].x_re[1002 - 971] == 40
    captures = detect(stream, threshold=1800, holdoff=20, pre=32, win=64)
    assert [c.timestamp for c in captures] == [1003, 3003]
    captures = detect(stream, threshold=1800, holdoff=0, pre=32, win=16)
    assert [c.timestamp for c in captures] == [1003, 1033, 3003]
    captures = detect(stream, threshold=0, holdoff=512, pre=40, win=64)
    assert [c.timestamp for c in captures] == list(range(0, 4096, 512))
    assert captures[0].window_start == -40 and captures[0].x_re.shape == (64,)
    assert all(c.complete for c in captures)
    short = SampleStream(3600)
    captures = detect(short, threshold=0, holdoff=512, pre=40, win=64)
    assert [c.complete for c in captures] == [True] * 7 + [False]
    assert captures[-1].seq is None and captures[-2].seq == 6
    captures = detect(stream, threshold=1800, holdoff=0, pre=100, win=64)
    assert captures[0].window_start == 1003 - 63
    # Beats carry I low and Q high, lane 0 earliest
    beats = stream.beats()
    re_part, _ = unpack_beat(beats[1000 // 8])
    assert list(re_part) == list(burst)
    assert build.build_register() == 4 | 16 << 4 | 64 << 10 | 16 << 18


def _selftest_records():
    build = Build.named("default")
    words = encode_descriptor(3, 7, rt=True, tag=0xDEADBEEF, watchdog=5)
    assert words[0] == 0x303 and not descriptor_is_bad(build, words)
    assert descriptor_is_bad(build, encode_descriptor(4, 7))
    assert descriptor_is_bad(build, encode_descriptor(1, 0))
    assert descriptor_is_bad(build, encode_descriptor(1, 1, reserved=1 << 12))
    result = Result(valid=True, edge=True, lag=-32, phase=15, rho=0x7FFF,
                    rho_side=0x1234, rho2=(1 << 30) - 1, mode=1)
    words = encode_pulse_record(2, 9, result, 0xCAFE, 0x123456789A, 513, 77)
    fields = record_fields(words)
    assert fields["LAG"] == 0xE0 and fields["PHASE"] == 15
    assert fields["INDEX"] == 513 and fields["SEQ"] == 77
    assert fields["TS_HI"] == 0x12 and fields["MODE"] == 1
    assert fields["PASS"] == 0 and fields["EDGE"] == 1
    reserved = record_reserved_mask(words)
    assert all((w & m) == 0 for w, m in zip(words, reserved))
    words = encode_job_record(1, 0x55, rt=True, done=3, passed=2, failed=1)
    fields = record_fields(words)
    assert fields["TYPE"] == REC_JOB and fields["DONE"] == 3
    assert fields["RT"] == 1 and fields["FAILED"] == 1
    assert reg_ctx(2, 3, "CTX_STATUS") == 0x3000 + 0x114 + 0x60
    assert reg_stat(0, 1, "STAT_HIST", 7) == 0x1000 + 0x820 + 0x40 + 28


def _lru_reference(ways, set_of, trace):
    """Independent plain LRU with an ordered dict per set."""
    state = {}
    results = []
    for ctx, line in trace:
        entries = state.setdefault(set_of(ctx, line), OrderedDict())
        key = (ctx, line)
        if key in entries:
            entries.move_to_end(key)
            results.append((True, None))
            continue
        evicted = None
        if len(entries) == ways:
            evicted = entries.popitem(last=False)[0]
        entries[key] = True
        results.append((False, evicted))
    return results


def _line_in_set(cache, ctx, set_index, tag):
    """Line address of the given tag that context ctx keeps in set_index."""
    low = cache.set_of(ctx, 0) ^ set_index
    return tag * cache.sets + low


def _random_cache(rng, contexts, lines):
    """A small cache warmed by random accesses of several contexts."""
    cache = SelfishLru(ways=4, sets=8, contexts=contexts)
    for ctx, line in zip(rng.integers(0, contexts, lines),
                         rng.integers(0, 48, lines)):
        cache.access(int(ctx), int(line))
    return cache


def _extra_misses(cache, ctx, after, alone, trace):
    """Misses of the preempted context per set beyond its run alone."""
    extra = {}
    for (hit, _, _), (hit0, _, _), (_, line) in zip(after, alone, trace):
        set_index = cache.set_of(ctx, line)
        extra[set_index] = extra.get(set_index, 0) + int(hit0) - int(hit)
    return extra


def _selftest_cache(rng):
    # Skewed sets: a bijection for every context of every build
    for contexts in (4, 8, 16, 32):
        cache = SelfishLru(contexts=contexts)
        for ctx in range(contexts):
            assert sorted(cache.set_of(ctx, line) for line in range(128)) == \
                list(range(128))
    default = SelfishLru()
    assert [default.set_of(ctx, 0) for ctx in range(4)] == [0, 64, 32, 96]
    assert default.set_of(5, 0x1234) == 0x34 ^ 0x50

    # Two contexts of a site on one template miss once, then hit their copy
    base = 0x40_0000
    cache = SelfishLru()
    first = cache.run(template_trace(4, base, 4096) +
                      template_trace(5, base, 4096))
    assert not any(hit for hit, _, _ in first)
    assert all(evicted is None for _, _, evicted in first)
    again = cache.run(template_trace(5, base, 4096) +
                      template_trace(4, base, 4096))
    assert all(hit for hit, _, _ in again)
    assert cache.lookup(6, base // LINE_BYTES) is None
    cache.check()

    # Four copies of a site take two ways of every set, sixteen take all
    cache = SelfishLru()
    for ctx in range(4, 8):
        cache.run(template_trace(ctx, base, 4096))
    assert all(cache.valid_ways(s) == 2 for s in range(128))
    for ctx in list(range(4)) + list(range(8, 16)):
        assert not any(hit for hit, _, _ in
                       cache.run(template_trace(ctx, base, 4096)))
    assert all(cache.valid_ways(s) == 8 for s in range(128))
    for ctx in range(16):
        assert all(hit for hit, _, _ in
                   cache.run(template_trace(ctx, base, 4096)))
    cache.check()

    # Victim order with private lines, worked by hand in set 9
    cache = SelfishLru()

    def line(ctx, tag):
        return _line_in_set(cache, ctx, 9, tag)

    for tag in range(4):
        assert cache.access(0, line(0, tag)) == (False, tag, None)
    for tag in range(4):
        assert cache.access(5, line(5, tag)) == (False, 4 + tag, None)
    # Ages by way 0 to 7: 7 6 5 4 3 2 1 0
    assert cache.access(0, line(0, 1)) == (True, 1, None)
    # Context 0 evicts the oldest line of context 5 (way 4)
    assert cache.access(0, line(0, 4)) == (False, 4, (5, line(5, 0)))
    # Context 5 evicts the oldest line of context 0 (way 0), not its own
    assert cache.access(5, line(5, 6)) == (False, 0, (0, line(0, 0)))
    # Context 5 again: ways 2, 3 and 1 of context 0 go next, oldest first
    assert cache.access(5, line(5, 7))[1:] == (2, (0, line(0, 2)))
    assert cache.access(5, line(5, 8))[1:] == (3, (0, line(0, 3)))
    assert cache.access(5, line(5, 9))[1:] == (1, (0, line(0, 1)))
    # Context 0's last line is way 4, then context 5 evicts its own oldest
    assert cache.access(5, line(5, 10))[1:] == (4, (0, line(0, 4)))
    assert cache.access(5, line(5, 11))[1:] == (5, (5, line(5, 1)))
    # Context 0 alone in a full set of another context takes its oldest
    assert cache.access(0, line(0, 12))[1:] == (6, (5, line(5, 2)))
    # An invalid way ranks above every valid one
    cache.invalidate_ctx(5)
    assert cache.valid_ways(9) == 1
    assert cache.access(5, line(5, 13)) == (False, 0, None)
    cache.check()

    # A swap purges the swapping context's copy and keeps its sibling's
    cache = SelfishLru()
    cache.run(template_trace(8, base, 4096) + template_trace(9, base, 4096))
    cache.purge(8, base // LINE_BYTES, 64)
    assert all(hit for hit, _, _ in cache.run(template_trace(9, base, 4096)))
    assert cache.fills(template_trace(8, base, 4096)) == \
        template_trace(8, base, 4096)
    cache.invalidate_site(2, 4)
    assert cache.lookup(8, base // LINE_BYTES) is None
    assert cache.lookup(9, base // LINE_BYTES) is None
    cache.check()

    # A context never preempted sees plain LRU, whatever others left behind
    for _ in range(40):
        cache = _random_cache(rng, 4, 60)
        cache.invalidate_ctx(1)
        trace = [(1, int(line)) for line in rng.integers(0, 48, 300)]
        reference = _lru_reference(4, cache.set_of, trace)
        selfish = cache.copy().run(trace)
        assert [hit for hit, _, _ in selfish] == [hit for hit, _ in reference]
        fresh = SelfishLru(ways=4, sets=8, contexts=4).run(trace)
        plain = SelfishLru(ways=4, sets=8, contexts=4, selfish=False).run(
            trace)
        assert fresh == plain
        assert [(hit, evicted) for hit, _, evicted in fresh] == reference

    # Extra misses after a preemption stay within the preempting context's
    # distinct lines per set, on shared templates too
    for trial in range(400):
        cache = _random_cache(rng, 4, int(rng.integers(0, 40)))
        shared = trial % 2 == 1
        trace_a = [(0, int(v)) for v in rng.integers(0, 24, 60)]
        base_b = 0 if shared else 24
        trace_b = [(1, base_b + int(v)) for v in rng.integers(0, 20, 14)]
        cut = int(rng.integers(1, len(trace_a)))
        alone = cache.copy().run(trace_a)
        preempted = cache.copy().run(trace_a[:cut] + trace_b +
                                     trace_a[cut:])
        after = preempted[cut + len(trace_b):]
        extra = _extra_misses(cache, 0, after, alone[cut:], trace_a[cut:])
        for set_index, count in extra.items():
            touched = {line for ctx, line in trace_b
                       if cache.set_of(ctx, line) == set_index}
            assert count <= len(touched), (trial, set_index, count, touched)


def _selftest_warm():
    build = Build.named("default")
    lines = build.tmpl_bytes // LINE_BYTES
    base, other = 0x40_0000, 0x40_8000

    # A touch is an ordinary access sequence, and a warm pulse then hits
    model = WarmCache(build)
    assert model.write_base(5, base) == 1 and not model.is_warm(5)
    misses, outcome = model.activate(5)
    assert outcome == "warm" and len(misses) == lines
    assert model.activate(5) is None
    latched = model.dispatch(5)
    assert latched == (base, 1) and model.run(5, latched) == []
    assert [hit for _, _, hit in model.log] == [False] * lines + \
        [True] * lines
    assert model.misses(base, base + 4096) == \
        [line * LINE_BYTES for _, line in template_trace(5, base, 4096)]

    # Every real-time acceptance touches, here a warm context: all hits
    assert model.activate(5, rt=True) == ([], "warm")

    # A timeout keeps the lines warm, a poisoned fill leaves them cold
    model.timeout(5)
    assert model.is_warm(5)
    assert all(model.cache.lookup(5, line) is not None
               for line in model.lines(base))
    model.poison(5)
    assert not model.is_warm(5) and model.cache.lookup(5, base // 64) is None
    misses, outcome = model.activate(5)
    assert outcome == "warm" and len(misses) == lines

    # A poisoned touch line ends the touch cold, with no line kept
    model.write_base(6, other)
    misses, outcome = model.activate(6, error=10)
    assert outcome == "poisoned" and len(misses) == 11
    assert not model.is_warm(6) and \
        all(model.cache.lookup(6, line) is None
            for line in model.lines(other))

    # A site reset makes every context of the site cold, none of another
    model.write_base(9, base)
    model.activate(9)
    model.site_reset(1)
    assert not model.is_warm(5) and model.is_warm(9)
    assert model.cache.lookup(5, base // 64) is None
    assert model.cache.lookup(9, base // 64) is not None

    # A base write makes the context cold until a touch of the new base, and
    # a pulse dispatched before it keeps and reports the old generation
    model.write_base(9, other)
    assert model.gen[9] == 2 and not model.is_warm(9)
    model = WarmCache(build)
    model.write_base(9, base)
    model.activate(9)
    early = model.dispatch(9)
    model.write_base(9, other)
    assert model.cache.lookup(9, base // 64) is not None
    assert model.run(9, early) == [] and early == (base, 1)
    assert model.cache.lookup(9, base // 64) is None
    misses, outcome = model.activate(9)
    assert outcome == "warm" and model.dispatch(9) == (other, 2)

    # A touch cancelled by a base write warms nothing, and the purge that
    # follows removes what it filled, so a swap back to the reused buffer
    # misses on every line
    model = WarmCache(build)
    model.write_base(3, base)
    misses, outcome = model.touch(3, stop=8)
    assert outcome == "cancelled" and len(misses) == 8
    model.write_base(3, other)
    assert not model.is_warm(3)
    assert all(model.cache.lookup(3, line) is None
               for line in model.lines(base))
    model.activate(3)
    model.write_base(3, base)
    mark = len(model.log)
    misses, outcome = model.activate(3)
    assert outcome == "warm" and len(misses) == lines
    assert model.misses(base, base + 4096, mark) == misses
    assert model.dispatch(3) == (base, 3)
    model.cache.check()

    # Ready cycle and a watchdog that does not count cold cycles
    assert ready_cycle(100, 300, 250) == 300
    assert ready_cycle(100, 120, 900) == 900
    assert ready_cycle(100, None, 900) == 100
    assert watchdog_expiry(0, 2, []) == 2048
    assert watchdog_expiry(0, 2, [(0, 5000)]) == 7048
    assert watchdog_expiry(1000, 1, [(1500, 1600), (3000, 4000)]) == 2124
    assert watchdog_expiry(1000, 1, [(200, 300)]) == 2024


def _selftest_scheduling():
    build = Build.named("default")
    assert rt_limit(build, MODE_EXHAUSTIVE) == 3
    assert rt_limit(build, MODE_COARSE_FINE) == 11
    assert rt_admitted(build, 3, MODE_EXHAUSTIVE)
    assert not rt_admitted(build, 4, MODE_EXHAUSTIVE)
    for pulses in range(1, 4):
        assert latency_bound(build, pulses, MODE_EXHAUSTIVE, 1) <= \
            pulses * 512 + 2048 + 64
    assert latency_bound(build, 1, MODE_EXHAUSTIVE, 3) == 3 * 2048 + 512 + 64
    weights = [64, 64, 64, 64]
    assert sum(credit(w) for w in weights) == QUANTUM
    assert wait_bound(build, weights, 0) == 3 * (512 + 512)
    assert wait_bound(build, weights, 0, 1) == 3 * 1024 + 4096 + 512
    assert fairness_applies(weights) and share(weights, 2) == 0.25
    assert not fairness_applies([16, 16, 16, 1])
    assert credit(0) == 8
    # A credit below W_EXH needs several visits for one pulse
    assert wait_bound(build, [64, 8, 8, 8], 0) == 3 * (64 + 2 * 512)
    assert wait_bound(build, [64, 8, 8, 8], 1) == 8 * (512 + 64 + 64) + 3 * 1024
    assert wait_bound(build, [1, 255], 0) == 64 * 2040 + 2 * 512
    assert wait_bound(build, [1, 255], 1) == 8 + 512
    for weights in ([232, 8, 8, 8], [128, 80, 40, 8], [248, 8], [112, 48, 48, 48],
                    [1, 255], [0, 64, 64, 64]):
        order = share_order(weights, [True] * len(weights), build.w_exh, 4096)
        for site in range(len(weights)):
            assert longest_gap(order[64:], site, build.w_exh) <= \
                wait_bound(build, weights, site)
    # A weight of 8 beside 248 runs one 384-cycle pulse in 32
    order = share_order([248, 8], [True, True], 384, 3200)
    flooded = [k for k, site in enumerate(order) if site == 1]
    assert {b - a for a, b in zip(flooded, flooded[1:])} == {32}
    order = share_order([128, 80, 40, 8], [True] * 4, 512, 2048)
    assert [order[256:].count(s) for s in range(4)] == [896, 560, 280, 56]
    # Sites 1 to 3 get less than a pulse of credit, and site 0 keeps what its
    # running pulse has not yet been charged for when the turn passes them
    order = share_order([112, 48, 48, 48], [True] * 4, 512, 1024)
    assert [order[256:].count(s) for s in range(4)] == [336, 144, 144, 144]
    assert resume_work(build, MODE_EXHAUSTIVE, 0) == 512
    assert resume_work(build, MODE_EXHAUSTIVE, 31) == 512
    assert resume_work(build, MODE_EXHAUSTIVE, 32) == 480
    assert resume_work(build, MODE_EXHAUSTIVE, 290) == 224
    assert resume_work(build, MODE_EXHAUSTIVE, 511) == 32
    assert resume_work(build, MODE_COARSE_FINE, 100) == 176
    large = Build.named("large")
    assert resume_work(large, MODE_EXHAUSTIVE, 290) == 768
    assert resume_work(large, MODE_COARSE_FINE, 300) == 336


def selftest():
    rng = np.random.default_rng(1)
    _selftest_measurement(rng)
    _selftest_capture()
    _selftest_records()
    _selftest_cache(rng)
    _selftest_warm()
    _selftest_scheduling()
    print("saw_model: selftest passed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--selftest", action="store_true")
    args = parser.parse_args()
    if args.selftest:
        selftest()
        return 0
    parser.print_help()
    return 1


if __name__ == "__main__":
    sys.exit(main())
