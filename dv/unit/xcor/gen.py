#!/usr/bin/env python3
# =============================================================================
# gen.py : windows, templates and expected correlations for tb_xcor
# =============================================================================
import argparse
import os

import numpy as np

NUM_PULSES = 64
NUM_TEMPLATES = 4
NUM_LAGS = 64
LAG_MIN = -32
SEED = 20240611

EXH, CF = 0, 1
SWAP_FIRST = 60


def pulse_modes(rng):
    modes = np.zeros(NUM_PULSES, dtype=int)
    rt = np.zeros(NUM_PULSES, dtype=int)
    modes[8:16] = [CF, CF, CF, EXH, CF, CF, EXH, CF]
    modes[16:28] = rng.integers(0, 2, 12)
    modes[28:34] = [EXH, CF, EXH, EXH, CF, EXH]
    modes[34:40] = [EXH, CF, EXH, CF, EXH, EXH]
    rt[34:40] = 1
    modes[40:48] = [EXH, EXH, EXH, EXH, EXH, CF, EXH, EXH]
    rt[44] = 1
    modes[48:52] = [EXH, EXH, CF, EXH]
    modes[52:60] = rng.integers(0, 2, 8)
    modes[60:64] = [EXH, CF, EXH, CF]
    return modes, rt


def random_samples(rng, count, scale):
    re = np.clip(np.round(rng.normal(0, scale, count)), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(rng.normal(0, scale, count)), -2048, 2047).astype(np.int64)
    return re, im


def word(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def beat_hex(words):
    value = 0
    for lane, w in enumerate(words):
        value |= w << (32 * lane)
    return f"{value:064x}"


def correlate(x_re, x_im, r_re, r_im, win):
    """C(l, p) for l = -32..31 as int64 arrays of shape (64, P)."""
    pad = np.zeros(win + NUM_LAGS, dtype=np.int64)
    xr = pad.copy()
    xi = pad.copy()
    xr[-LAG_MIN:-LAG_MIN + win] = x_re
    xi[-LAG_MIN:-LAG_MIN + win] = x_im
    rows_r = np.stack([xr[-LAG_MIN + l:-LAG_MIN + l + win] for l in range(LAG_MIN, LAG_MIN + NUM_LAGS)])
    rows_i = np.stack([xi[-LAG_MIN + l:-LAG_MIN + l + win] for l in range(LAG_MIN, LAG_MIN + NUM_LAGS)])
    c_re = rows_r @ r_re.T + rows_i @ r_im.T
    c_im = rows_i @ r_re.T - rows_r @ r_im.T
    return c_re, c_im


def main(build_dir, win, phases):
    rng = np.random.default_rng(SEED + 7 * win + phases)
    rows = win // 8
    os.makedirs(build_dir, exist_ok=True)

    # Templates: copy 0 of every test context, then copy 1 with other data
    templates = []
    for copy in range(2):
        for t in range(NUM_TEMPLATES):
            if copy == 0 and t == 3:
                choice = rng.integers(0, 2, (2, phases, win))
                r_re = np.where(choice[0] == 1, 2047, -2048).astype(np.int64)
                r_im = np.where(choice[1] == 1, 2047, -2048).astype(np.int64)
            else:
                r_re, r_im = random_samples(rng, phases * win, 600.0)
                r_re = r_re.reshape(phases, win)
                r_im = r_im.reshape(phases, win)
            templates.append((r_re, r_im))

    with open(os.path.join(build_dir, "tmem.hex"), "w") as f:
        for r_re, r_im in templates:
            for p in range(phases):
                for b in range(rows):
                    words = [word(r_re[p, 8 * b + i], r_im[p, 8 * b + i]) for i in range(8)]
                    f.write(beat_hex(words) + "\n")

    modes, rt = pulse_modes(rng)
    template_of = np.arange(NUM_PULSES) % NUM_TEMPLATES
    template_of[60:64] = 2

    seg_lines = []
    exp_lines = []
    exp_swap_lines = []
    pulse_lines = []
    for n in range(NUM_PULSES):
        if n == 2:
            x_re, x_im = random_samples(rng, win, 900.0)
            x_re[8:] = 0
            x_im[8:] = 0
        elif n == 3:
            x_re, x_im = random_samples(rng, win, 900.0)
            x_re[:-8] = 0
            x_im[:-8] = 0
        elif n == 7:
            x_re = np.full(win, -2048, dtype=np.int64)
            x_im = np.full(win, -2048, dtype=np.int64)
        elif n == 5:
            x_re = np.zeros(win, dtype=np.int64)
            x_im = np.zeros(win, dtype=np.int64)
        else:
            x_re, x_im = random_samples(rng, win, float(rng.uniform(50, 1200)))

        timestamp = int(rng.integers(0, 2**63))
        seq = int(rng.integers(0, 2**32))
        header = timestamp | (seq << 64)
        seg_lines.append(f"{header:064x}")
        for b in range(rows):
            words = [word(x_re[8 * b + i], x_im[8 * b + i]) for i in range(8)]
            seg_lines.append(beat_hex(words))

        t = int(template_of[n])
        r_re, r_im = templates[t]
        c_re, c_im = correlate(x_re, x_im, r_re, r_im, win)
        for lag in range(NUM_LAGS):
            for p in range(phases):
                exp_lines.append(f"{(int(c_im[lag, p]) & 0xFFFFFFFF):08x}{(int(c_re[lag, p]) & 0xFFFFFFFF):08x}")

        power = c_re[:, 0] * c_re[:, 0] + c_im[:, 0] * c_im[:, 0]
        lc = int(np.argmax(power)) + LAG_MIN
        lf = LAG_MIN + 8 * min(max((lc + 28) // 8, 0), 6)
        assert lf <= lc <= lf + 15

        if n >= SWAP_FIRST:
            s_re, s_im = templates[NUM_TEMPLATES + t]
            d_re, d_im = correlate(x_re, x_im, s_re, s_im, win)
            for lag in range(NUM_LAGS):
                for p in range(phases):
                    exp_swap_lines.append(
                        f"{(int(d_im[lag, p]) & 0xFFFFFFFF):08x}{(int(d_re[lag, p]) & 0xFFFFFFFF):08x}")
            power_swap = d_re[:, 0] * d_re[:, 0] + d_im[:, 0] * d_im[:, 0]
            lc_swap = int(np.argmax(power_swap)) + LAG_MIN
        else:
            lc_swap = lc
        lf_swap = LAG_MIN + 8 * min(max((lc_swap + 28) // 8, 0), 6)

        fields = (t & 0xFF) | (int(modes[n]) << 8) | (int(rt[n]) << 9)
        fields |= (lc & 0xFF) << 16
        fields |= (lf & 0xFF) << 24
        fields |= ((lc_swap & 0xFF) << 32) | ((lf_swap & 0xFF) << 40)
        pulse_lines.append(f"{fields:012x}")

    with open(os.path.join(build_dir, "seg.hex"), "w") as f:
        f.write("\n".join(seg_lines) + "\n")
    with open(os.path.join(build_dir, "exp.hex"), "w") as f:
        f.write("\n".join(exp_lines + exp_swap_lines) + "\n")
    with open(os.path.join(build_dir, "pulse.hex"), "w") as f:
        f.write("\n".join(pulse_lines) + "\n")


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("build_dir")
    parser.add_argument("--win", type=int, default=64)
    parser.add_argument("--phases", type=int, default=16)
    args = parser.parse_args()
    main(args.build_dir, args.win, args.phases)
