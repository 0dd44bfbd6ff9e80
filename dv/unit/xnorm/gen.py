#!/usr/bin/env python3
# =============================================================================
# gen.py : correlator and normalizer cases with expected results
# =============================================================================

import math
import pathlib
import re
import sys

import numpy as np

SEED = 20240611

LAG_MIN = -32
LAG_MAX = 31
LAGS = list(range(LAG_MIN, LAG_MAX + 1))
GROUP_LAGS = 16
FULL = 2047
TMPL_AREA = 0x1_2340_0000

PULSE_WORDS = 16
EXP_WORDS = 16
BATCH_WORDS = 16
CTX_WORDS = 8

MAX_PULSES = 4096
MAX_BATCHES = 64
MAX_TMPL_ROWS = 32768

MODE_EXH = 0
MODE_CF = 1


# -----------------------------------------------------------------------------
# Build parameters
# -----------------------------------------------------------------------------
def read_build(file_list):
    values = {
        "SAW_NUM_PORTS": 4,
        "SAW_NUM_CTX": 16,
        "SAW_WIN_LEN": 64,
        "SAW_NUM_PHASES": 16,
    }
    for line in pathlib.Path(file_list).read_text().splitlines():
        found = re.match(r"\s*\+define\+(\w+)=(\d+)", line)
        if found and found.group(1) in values:
            values[found.group(1)] = int(found.group(2))
    return values


# -----------------------------------------------------------------------------
# Measurement definition
# -----------------------------------------------------------------------------
class Model:
    def __init__(self, win_len, phases):
        self.w = win_len
        self.p = phases

    def powers(self, x, r):
        """Exact P(l, p) as Python ints, indexed [lag index][phase]."""
        w = self.w
        xi = np.zeros(w + 128, dtype=np.int64)
        xq = np.zeros(w + 128, dtype=np.int64)
        xi[64 : 64 + w] = x[:, 0]
        xq[64 : 64 + w] = x[:, 1]
        rows = np.array([[64 + m + lag for m in range(w)] for lag in LAGS])
        shifted_i = xi[rows]
        shifted_q = xq[rows]
        ri = r[:, :, 0].astype(np.int64).T
        rq = r[:, :, 1].astype(np.int64).T
        corr_re = shifted_i @ ri + shifted_q @ rq
        corr_im = shifted_q @ ri - shifted_i @ rq
        power = [
            [int(corr_re[li, p]) ** 2 + int(corr_im[li, p]) ** 2 for p in range(self.p)]
            for li in range(len(LAGS))
        ]
        return power

    @staticmethod
    def best_lag(power, phase, lags):
        best = None
        for lag in lags:
            value = power[lag - LAG_MIN][phase]
            if best is None or value > power[best - LAG_MIN][phase]:
                best = lag
        return best

    @staticmethod
    def side(power, phase, lags, peak_lag, span):
        value = 0
        for lag in lags:
            if abs(lag - peak_lag) > span:
                value = max(value, power[lag - LAG_MIN][phase])
        return value

    def measure(self, x, r, mode, span):
        ex = int(np.sum(x.astype(np.int64) ** 2))
        er = [int(np.sum(r[p].astype(np.int64) ** 2)) for p in range(self.p)]
        power = self.powers(x, r)
        info = {"ex": ex, "er": er, "lc": 0, "lag_tie": False, "phase_tie": False}

        # Evaluated set
        if mode == MODE_EXH:
            lags = {p: LAGS for p in range(self.p)}
            fine = LAGS
        else:
            coarse = self.best_lag(power, 0, LAGS)
            group = min(max((coarse + 28) // 8, 0), 6)
            first = LAG_MIN + 8 * group
            fine = list(range(first, first + GROUP_LAGS))
            lags = {p: fine for p in range(self.p)}
            lags[0] = LAGS
            info["lc"] = coarse
            info["lf"] = first

        # Peak
        peak = None
        for p in range(self.p):
            if er[p] == 0:
                continue
            lag = self.best_lag(power, p, lags[p])
            if peak is None:
                peak = (lag, p)
                continue
            cand = power[lag - LAG_MIN][p] * er[peak[1]]
            held = power[peak[0] - LAG_MIN][peak[1]] * er[p]
            if cand > held:
                peak = (lag, p)

        result = {
            "valid": 0,
            "lag": 0,
            "phase": 0,
            "rho": 0,
            "rho_side": 0,
            "rho2": 0,
            "edge": 0,
        }
        if ex == 0 or peak is None:
            info["side_from"] = "none"
            return result, info

        lag, p = peak
        p_peak = power[lag - LAG_MIN][p]

        # Ties at the peak
        for q in range(self.p):
            if q != p and er[q] and any(
                power[k - LAG_MIN][q] * er[p] == p_peak * er[q] for k in lags[q]
            ):
                info["phase_tie"] = True
        info["lag_tie"] = any(
            k != lag and power[k - LAG_MIN][p] == p_peak for k in lags[p]
        )

        # Side lobe
        side = self.side(power, p, fine if mode == MODE_CF else lags[p], lag, span)
        er_side = er[p]
        info["side_from"] = "peak"
        if mode == MODE_CF:
            coarse_side = self.side(power, 0, LAGS, lag, span)
            if coarse_side * er[p] > side * er[0]:
                side = coarse_side
                er_side = er[0]
                info["side_from"] = "coarse"

        rho2 = (p_peak << 30) // (ex * er[p])
        rho2_side = (side << 30) // (ex * er_side)
        result.update(
            valid=1,
            lag=lag,
            phase=p,
            rho2=rho2,
            rho=math.isqrt(rho2),
            rho_side=math.isqrt(rho2_side),
            edge=int(lag in (LAG_MIN, LAG_MAX)),
        )
        return result, info


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Stimulus:
    def __init__(self, params, rng):
        self.rng = rng
        self.w = params["SAW_WIN_LEN"]
        self.p = params["SAW_NUM_PHASES"]
        self.model = Model(self.w, self.p)

    @staticmethod
    def quantize(values):
        out = np.stack([np.rint(values.real), np.rint(values.imag)], axis=-1)
        return np.clip(out, -FULL - 1, FULL).astype(np.int64)

    def shape(self, t, width, chirp, theta):
        return np.exp(-0.5 * (t / width) ** 2) * np.exp(1j * (theta + chirp * t))

    def random_samples(self, count):
        return self.rng.integers(-FULL - 1, FULL + 1, size=(count, 2), dtype=np.int64)

    # Templates
    def template(self, kind):
        w, p = self.w, self.p
        rng = self.rng
        r = np.zeros((p, w, 2), dtype=np.int64)
        meta = {"kind": kind}
        if kind in ("pulse", "dup", "zerophase"):
            width = rng.uniform(0.8, 4.0)
            chirp = rng.uniform(-0.6, 0.6)
            theta = rng.uniform(0, 2 * np.pi)
            centre = rng.uniform(w * 0.3, w * 0.7)
            amp = rng.uniform(300, 1000) if kind == "dup" else rng.uniform(300, FULL)
            m = np.arange(w)
            for ph in range(p):
                r[ph] = self.quantize(
                    amp * self.shape(m - centre - ph / p, width, chirp, theta)
                )
            meta.update(width=width, chirp=chirp, theta=theta, centre=centre)
            if kind == "dup":
                keep = int(rng.integers(0, p))
                copy = int(rng.integers(0, p - 1))
                copy = copy + 1 if copy >= keep else copy
                scale = [1, -1, 1j, -1j, 2, 1 + 1j][int(rng.integers(0, 6))]
                base = r[keep, :, 0] + 1j * r[keep, :, 1]
                r[copy] = self.quantize(base * scale)
                meta.update(keep=keep, copy=copy)
            if kind == "zerophase":
                count = int(rng.integers(1, p))
                zeroed = rng.choice(p, size=count, replace=False)
                if rng.random() < 0.4:
                    zeroed = np.union1d(zeroed, [0])
                r[zeroed] = 0
                meta["zeroed"] = [int(z) for z in zeroed]
        elif kind == "random":
            r = self.random_samples(p * w).reshape(p, w, 2)
        elif kind == "short":
            burst = 1 if w <= 32 else int(rng.integers(1, 5))
            offsets = []
            for ph in range(p):
                a = int(rng.integers(0, w - burst + 1))
                r[ph, a : a + burst] = self.random_samples(burst)
                offsets.append(a)

            # Bursts at the template ends make the edge lags reachable
            if rng.random() < 0.5:
                r[0] = 0
                r[0, :burst] = self.random_samples(burst)
                offsets[0] = 0
            if rng.random() < 0.5:
                r[p - 1] = 0
                r[p - 1, w - burst :] = self.random_samples(burst)
                offsets[p - 1] = w - burst
            meta.update(burst=burst, offsets=offsets)
        elif kind == "max":
            corner = [(-2048, -2048), (-2048, 2047), (2047, -2048), (2047, 2047)]
            r[:, :] = corner[int(rng.integers(0, 4))]
        elif kind == "allzero":
            pass
        else:
            raise ValueError(kind)
        return r, meta

    # Windows
    def window(self, r, meta, scenario, target_lag):
        w = self.w
        rng = self.rng
        x = np.zeros((w, 2), dtype=np.int64)
        if scenario == "zero":
            return x
        if scenario == "random":
            return self.random_samples(w)
        if scenario == "max":
            corner = [(-2048, -2048), (-2048, 2047), (2047, -2048), (2047, 2047)]
            x[:, :] = corner[int(rng.integers(0, 4))]
            return x
        if scenario == "sparse":
            count = int(rng.integers(1, 4))
            x[rng.choice(w, size=count, replace=False)] = self.random_samples(count)
            return x
        if scenario == "copy":
            phase = int(rng.integers(0, self.p))
            shift = int(rng.integers(-4, 5))
            for k in range(w):
                if 0 <= k - shift < w:
                    x[k] = r[phase, k - shift]
            return x
        if scenario == "pulse":
            k = np.arange(w)
            delay = target_lag + rng.uniform(0, 1)
            amp = rng.uniform(60, FULL)
            clean = amp * self.shape(
                k - meta["centre"] - delay, meta["width"], meta["chirp"], meta["theta"]
            )
            clean = clean * np.exp(1j * rng.uniform(0, 2 * np.pi))
            snr_db = rng.uniform(10, 40)
            power = np.mean(np.abs(clean) ** 2)
            sigma = math.sqrt(power / (10 ** (snr_db / 10)) / 2)
            noise = rng.normal(0, sigma, w) + 1j * rng.normal(0, sigma, w)
            return self.quantize(clean + noise)
        if scenario in ("edge", "lagtie"):
            burst = meta["burst"]
            if scenario == "edge":
                phases = [
                    ph
                    for ph in range(self.p)
                    if 0 <= meta["offsets"][ph] + target_lag <= w - burst
                ]
                if not phases:
                    return None
                ph = phases[int(rng.integers(0, len(phases)))]
                b = meta["offsets"][ph] + target_lag
                x[b : b + burst] = r[ph, meta["offsets"][ph] : meta["offsets"][ph] + burst]
                return x
            ph = int(rng.integers(0, self.p))
            a = meta["offsets"][ph]
            starts = [b for b in range(0, w - burst + 1) if LAG_MIN <= b - a <= LAG_MAX]
            if len(starts) < 2:
                return None
            first = starts[int(rng.integers(0, len(starts)))]
            others = [b for b in starts if abs(b - first) >= burst]
            if not others:
                return None
            second = others[int(rng.integers(0, len(others)))]
            seg = r[ph, a : a + burst]
            x[first : first + burst] = seg
            rotated = np.stack([-seg[:, 1], seg[:, 0]], axis=-1)
            rotated = np.clip(rotated, -FULL - 1, FULL)
            x[second : second + burst] = rotated if rng.random() < 0.5 else seg
            return x
        raise ValueError(scenario)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def pack_row(samples, rng=None):
    """Eight samples in 32-bit slots. With rng, bits 15:12 and 31:28 are random
    instead of sign bits, because the hardware must ignore them."""
    value = 0
    for slot, (si, sq) in enumerate(samples):
        word = (int(si) & 0xFFFF) | ((int(sq) & 0xFFFF) << 16)
        if rng is not None:
            word = (word & 0x0FFF0FFF) | (int(rng.integers(0, 16)) << 12) | (int(rng.integers(0, 16)) << 28)
        value |= word << (32 * slot)
    return f"{value:064x}"


def write_words(path, words):
    path.write_text("".join(f"{w & 0xFFFFFFFF:08x}\n" for w in words))


def main(build_dir, file_list="rtl/saw_default.f"):
    params = read_build(file_list)
    out = pathlib.Path(build_dir)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED + params["SAW_WIN_LEN"] + params["SAW_NUM_PHASES"])
    stim = Stimulus(params, rng)
    w, p = stim.w, stim.p
    rows_per_phase = w // 8
    ctx_used = min(params["SAW_NUM_CTX"], 8)
    cycles_exh = 4 * p * rows_per_phase

    # Batch plan: pulses, cache latency range, ready and real-time percentages,
    # reset, abandons per 1,000 cycles, measurement
    budget = 260_000 if w < 128 else 320_000
    per_batch = max(8, min(160, budget // (cycles_exh * 12)))
    plan = [(12, 3, 3, 100, 0, 0, 0, 1)]
    shapes = [
        (1, 4, 100, 0, 0, 0),
        (1, 12, 70, 0, 0, 0),
        (2, 40, 80, 25, 0, 0),
        (20, 90, 60, 0, 0, 0),
        (1, 6, 90, 30, 0, 0),
        (1, 8, 85, 0, 1, 0),
        (1, 6, 100, 20, 0, 2),
        (1, 30, 75, 30, 1, 0),
        (1, 5, 100, 0, 0, 0),
        (3, 16, 90, 15, 0, 1),
    ]
    for shape in shapes:
        plan.append((per_batch,) + shape + (0,))

    pulse_words, exp_words, batch_words, ctx_words = [], [], [], []
    win_rows, tmpl_rows = [], []
    stats = {}

    def count(key):
        stats[key] = stats.get(key, 0) + 1

    kinds = ["pulse", "random", "short", "dup", "zerophase", "allzero", "max", "short"]
    pulse_index = 0
    recent_segs = []
    templates = 0
    for batch, (npulses, lat_min, lat_max, ready, rt_pct, reset, abandon, measure) in enumerate(plan):
        # Context templates of this batch
        ctx_tmpl = []
        for c in range(params["SAW_NUM_CTX"]):
            if c >= ctx_used:
                ctx_words += ctx_words[-CTX_WORDS:]
                continue
            kind = "pulse" if measure else kinds[(c + batch) % len(kinds)]
            r, meta = stim.template(kind)
            junk = rng if batch % 2 else None
            for ph in range(p):
                for row in range(rows_per_phase):
                    tmpl_rows.append(pack_row(r[ph, 8 * row : 8 * row + 8], junk))
            gen = int(rng.integers(0, 256))
            ctx_words += [
                templates,
                gen,
                int(rng.integers(0, 2)),
                int(rng.integers(0, 32)),
                int(rng.integers(0, 1 << 16)),
                int(rng.integers(0, 1 << 16)),
                0,
                0,
            ]
            ctx_tmpl.append((r, meta, templates, gen))
            templates += 1

        # Real-time contexts: a context runs either real-time or background pulses
        rt_ctx = [int(rng.integers(0, 100) < rt_pct) for _ in range(ctx_used)]

        reset_at = 0
        if reset:
            reset_at = int(npulses * cycles_exh * 0.3) + 17
        batch_words += [
            pulse_index,
            npulses,
            lat_min,
            lat_max,
            ready,
            reset_at,
            abandon,
            measure,
        ] + [0] * (BATCH_WORDS - 8)

        for n in range(npulses):
            if measure:
                ctx = n % ctx_used
                mode = MODE_EXH if n < npulses // 2 else MODE_CF
            else:
                ctx = int(rng.integers(0, ctx_used))
                mode = int(rng.integers(0, 2))
            r, meta, tindex, gen = ctx_tmpl[ctx]
            kind = meta["kind"]

            # Window scenario
            choice = rng.random()
            target = int(rng.integers(LAG_MIN, LAG_MAX + 1))
            if measure:
                scenario = "pulse"
                target = int(rng.integers(-20, 20))
            elif choice < 0.04:
                scenario = "zero"
            elif choice < 0.08:
                scenario = "sparse"
            elif choice < 0.12:
                scenario = "random"
            elif kind == "short":
                scenario = ["edge", "edge", "lagtie", "sparse"][int(rng.integers(0, 4))]
                target = [LAG_MIN, LAG_MAX][int(rng.integers(0, 2))]
            elif kind == "max":
                scenario = "max" if rng.random() < 0.7 else "copy"
            elif kind in ("pulse", "dup", "zerophase"):
                scenario = "pulse" if rng.random() < 0.8 else "copy"
                if rng.random() < 0.15:
                    target = [LAG_MIN, LAG_MAX][int(rng.integers(0, 2))]
            else:
                scenario = "random" if kind == "allzero" or rng.random() < 0.6 else "copy"
            x = stim.window(r, meta, scenario, target)
            if x is None:
                scenario = "random"
                x = stim.window(r, meta, scenario, target)

            span = int(rng.choice([0, 1, 2, 3, 4, 6, 8, 12, 15, 16, 31]))
            res, info = stim.model.measure(x, r, mode, span)

            # Limits near the measured values so both verdicts occur
            def near(value):
                pick = rng.random()
                if pick < 0.3:
                    return value
                if pick < 0.6:
                    return max(0, min(0xFFFF, value + int(rng.choice([-1, 1]))))
                return int(rng.integers(0, 0x8001))

            main_min = near(res["rho"])
            side_max = near(res["rho_side"])
            passed = int(
                res["valid"]
                and not res["edge"]
                and res["rho"] >= main_min
                and res["rho_side"] <= side_max
            )

            # Segment, not reused within the last pulses in flight
            while True:
                seg = int(rng.integers(0, 256))
                if seg not in recent_segs:
                    break
            recent_segs = (recent_segs + [seg])[-24:]

            rt = rt_ctx[ctx]
            gap = 0
            if not measure:
                pick = rng.random()
                gap = 0 if pick < 0.7 else int(rng.integers(1, 6)) if pick < 0.95 else 300
            timestamp = int(rng.integers(0, 1 << 62)) * 4 + int(rng.integers(0, 4))
            seq = pulse_index | (int(rng.integers(0, 1 << 11)) << 20)
            ticket = int(rng.integers(0, 16))

            pulse_words += [
                ctx,
                mode,
                rt,
                span,
                main_min,
                side_max,
                ticket,
                seg,
                timestamp & 0xFFFFFFFF,
                timestamp >> 32,
                seq,
                gap,
                batch,
                tindex,
                0,
                0,
            ]
            exp_words += [
                res["valid"],
                res["lag"],
                res["phase"],
                res["rho"],
                res["rho_side"],
                res["rho2"],
                res["edge"],
                passed,
                gen,
                info["lc"],
                0,
                0,
                0,
                0,
                0,
                0,
            ]
            for row in range(rows_per_phase):
                win_rows.append(pack_row(x[8 * row : 8 * row + 8]))
            for row in range(rows_per_phase, 16):
                win_rows.append("0" * 64)

            # Coverage of the corner cases
            count("mode_cf" if mode else "mode_exh")
            if not res["valid"]:
                count("invalid_zero_window" if info["ex"] == 0 else "invalid_zero_template")
            else:
                if 0 in info["er"]:
                    count("zero_phase_skipped")
                if res["lag"] == LAG_MIN:
                    count("edge_lo")
                if res["lag"] == LAG_MAX:
                    count("edge_hi")
                if info["phase_tie"]:
                    count("phase_tie")
                if info["lag_tie"]:
                    count("lag_tie")
                if res["rho2"] == 1 << 30:
                    count("rho_one")
                if res["rho_side"] == 0:
                    count("side_zero")
                if info["side_from"] == "coarse":
                    count("side_coarse")
                count("pass" if passed else "fail_valid")
                if mode == MODE_CF and info["lf"] in (LAG_MIN, LAG_MIN + 48):
                    count("fine_clamped")
            if rt:
                count("rt")
            pulse_index += 1

    # Coverage goals
    goals = [
        "mode_cf",
        "mode_exh",
        "invalid_zero_window",
        "invalid_zero_template",
        "zero_phase_skipped",
        "edge_hi",
        "phase_tie",
        "lag_tie",
        "rho_one",
        "side_zero",
        "side_coarse",
        "pass",
        "fail_valid",
        "fine_clamped",
        "rt",
    ]
    if w > 32:
        goals.append("edge_lo")
    missing = [g for g in goals if stats.get(g, 0) == 0]
    print(
        "gen.py: W=%d P=%d, %d pulses, %d batches, %d templates"
        % (w, p, pulse_index, len(plan), templates)
    )
    print("gen.py: " + ", ".join(f"{k} {v}" for k, v in sorted(stats.items())))
    if missing:
        print("gen.py: coverage goals not reached: " + ", ".join(missing))
        sys.exit(1)
    assert pulse_index <= MAX_PULSES and len(plan) <= MAX_BATCHES
    assert len(pulse_words) == pulse_index * PULSE_WORDS
    assert len(exp_words) == pulse_index * EXP_WORDS
    assert len(tmpl_rows) <= MAX_TMPL_ROWS

    write_words(
        out / "cfg.hex",
        [pulse_index, len(plan), templates, w, p, ctx_used, TMPL_AREA & 0xFFFFFFFF, TMPL_AREA >> 32],
    )
    write_words(out / "pulse.hex", pulse_words)
    write_words(out / "expect.hex", exp_words)
    write_words(out / "batch.hex", batch_words)
    write_words(out / "ctxcfg.hex", ctx_words)
    (out / "win.hex").write_text("\n".join(win_rows) + "\n")
    (out / "tmpl.hex").write_text("\n".join(tmpl_rows) + "\n")


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: gen.py <build dir> [file list]")
    main(*sys.argv[1:3])
