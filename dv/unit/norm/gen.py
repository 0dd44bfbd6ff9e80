#!/usr/bin/env python3
# =============================================================================
# gen.py : saw_norm token streams and expected results
# =============================================================================

import math
import os
import sys
from fractions import Fraction

import numpy as np

NUM_LAGS = 64
LAG_MIN = -32
GROUP_LAGS = 16
LAG_GROUPS = 4
LANES = 8
SAMPLE_MAX = 2047
SPAN_MAX = 31


# -----------------------------------------------------------------------------
# Build parameters and packing
# -----------------------------------------------------------------------------
class Build:
    def __init__(self, win_len, num_phases, num_ctx, token_delay, seed, pulses):
        self.win_len = win_len
        self.num_phases = num_phases
        self.num_ctx = num_ctx
        self.group_cycles = win_len // LANES
        self.ctx_w = max(1, (num_ctx - 1).bit_length())
        self.phase_w = max(1, (num_phases - 1).bit_length())
        self.token_delay = token_delay
        self.seed = seed
        self.pulses = pulses


def pack(fields):
    value = 0
    for field, width in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def beat_bits(samples):
    fields = []
    for sample in reversed(list(samples)):
        fields.append((int(sample.imag), 12))
        fields.append((int(sample.real), 12))
    return pack(fields)


# -----------------------------------------------------------------------------
# Reference measurement, written from the measurement definition
# -----------------------------------------------------------------------------
def correlate(x, r):
    """C[l][p] for l = -32..31, exact in Python integers."""
    win_len = len(x)
    table = []
    for lag in range(LAG_MIN, LAG_MIN + NUM_LAGS):
        row = []
        for phase in range(len(r)):
            acc_re = 0
            acc_im = 0
            for m in range(win_len):
                k = m + lag
                if 0 <= k < win_len:
                    xr, xi = int(x[k].real), int(x[k].imag)
                    rr, ri = int(r[phase][m].real), int(r[phase][m].imag)
                    acc_re += xr * rr + xi * ri
                    acc_im += xi * rr - xr * ri
            row.append((acc_re, acc_im))
        table.append(row)
    return table


def correlate_fast(x, r):
    """Same table through one integer matrix product per part."""
    win_len = len(x)
    lags = np.arange(LAG_MIN, LAG_MIN + NUM_LAGS)[:, None]
    k = lags + np.arange(win_len)[None, :]
    inside = (k >= 0) & (k < win_len)
    xr = np.array([int(s.real) for s in x] + [0], dtype=np.int64)
    xi = np.array([int(s.imag) for s in x] + [0], dtype=np.int64)
    index = np.where(inside, k, win_len)
    shifted_re = xr[index]
    shifted_im = xi[index]
    rr = np.array([[int(s.real) for s in rp] for rp in r], dtype=np.int64).T
    ri = np.array([[int(s.imag) for s in rp] for rp in r], dtype=np.int64).T
    corr_re = shifted_re @ rr + shifted_im @ ri
    corr_im = shifted_im @ rr - shifted_re @ ri
    return [[(int(corr_re[lag, phase]), int(corr_im[lag, phase])) for phase in range(len(r))]
            for lag in range(NUM_LAGS)]


def energy(samples):
    return sum(int(s.real) ** 2 + int(s.imag) ** 2 for s in samples)


def coarse_peak(power):
    best = 0
    for index in range(NUM_LAGS):
        if power[index][0] > power[best][0]:
            best = index
    return best


def fine_start(coarse_index):
    lag_c = coarse_index + LAG_MIN
    step = max(0, min(6, (lag_c + 28) // 8))
    return LAG_MIN + 8 * step


def measure(pulse, build):
    x, r = pulse["x"], pulse["r"]
    corr = correlate_fast(x, r)
    power = [[re * re + im * im for (re, im) in row] for row in corr]
    ex = energy(x)
    er = [energy(rp) for rp in r]
    span = pulse["span"]
    num_phases = build.num_phases
    result = {"corr": corr}

    if pulse["mode"] == 0:
        evaluated = [(index, phase) for phase in range(num_phases) for index in range(NUM_LAGS)]
    else:
        lc = coarse_peak(power)
        lf = fine_start(lc)
        result["lc"] = lc
        result["lf"] = lf
        fine = range(lf - LAG_MIN, lf - LAG_MIN + GROUP_LAGS)
        evaluated = [(index, 0) for index in range(NUM_LAGS)]
        evaluated += [(index, phase) for phase in range(num_phases) for index in fine]

    # Peak: largest P/Er, ties to the lower phase, then the lower lag
    best = None
    for index, phase in sorted(set(evaluated), key=lambda item: (item[1], item[0])):
        if er[phase] == 0:
            continue
        if best is None:
            best = (index, phase)
            continue
        b_index, b_phase = best
        if power[index][phase] * er[b_phase] > power[b_index][b_phase] * er[phase]:
            best = (index, phase)

    zero = {"valid": 0, "edge": 0, "pass": 0, "lag": 0, "phase": 0, "rho": 0, "rho_side": 0,
            "rho2": 0}
    if ex == 0 or best is None:
        result.update(zero)
        return result

    peak_index, peak_phase = best
    if pulse["mode"] == 0:
        lags = range(NUM_LAGS)
    else:
        lags = fine
    side_fine = max([power[index][peak_phase] for index in lags
                     if abs(index - peak_index) > span] + [0])
    side_power, side_er = side_fine, er[peak_phase]
    if pulse["mode"] == 1 and er[0] != 0:
        side_coarse = max([power[index][0] for index in range(NUM_LAGS)
                           if abs(index - peak_index) > span] + [0])
        if side_coarse * er[peak_phase] > side_fine * er[0]:
            side_power, side_er = side_coarse, er[0]

    peak_power = power[peak_index][peak_phase]
    rho2 = (peak_power << 30) // (ex * er[peak_phase])
    rho2_side = (side_power << 30) // (ex * side_er) if side_power else 0
    rho = math.isqrt(rho2)
    rho_side = math.isqrt(rho2_side)
    lag = peak_index + LAG_MIN
    edge = int(lag in (LAG_MIN, LAG_MIN + NUM_LAGS - 1))

    # Cross-check against a float64 computation of the same peak
    rho_float = math.sqrt(peak_power / (ex * er[peak_phase]))
    assert abs(rho / 32768.0 - rho_float) <= 2.0 ** -12, "rho outside 2^-12 of float64"
    assert rho2 <= 1 << 30

    evaluated_lags = {phase: sorted({i for i, p in evaluated if p == phase})
                      for phase in range(num_phases)}
    result.update({"valid": 1, "edge": edge, "lag": lag, "phase": peak_phase,
                   "rho": rho, "rho_side": rho_side, "rho2": rho2, "peak_power": peak_power,
                   "all_power": power, "er": er, "evaluated_lags": evaluated_lags})
    return result


# -----------------------------------------------------------------------------
# Pulse construction
# -----------------------------------------------------------------------------
def quantize(values):
    re = np.clip(np.rint(np.real(values)), -SAMPLE_MAX, SAMPLE_MAX).astype(int)
    im = np.clip(np.rint(np.imag(values)), -SAMPLE_MAX, SAMPLE_MAX).astype(int)
    return [complex(int(a), int(b)) for a, b in zip(re, im)]


def shape(t, width=1.3, freq=0.18):
    return np.exp(-(t ** 2) / (2 * width ** 2)) * np.exp(2j * np.pi * freq * t)


def template(build, amplitude=1800.0, center=None):
    win_len = build.win_len
    center = win_len // 2 if center is None else center
    m = np.arange(win_len)
    return [quantize(amplitude * shape(m - center - p / build.num_phases))
            for p in range(build.num_phases)]


def random_window(build, rng, snr_db, lag, phase, center):
    win_len = build.win_len
    k = np.arange(win_len)
    amplitude = rng.uniform(600.0, 1500.0)
    rotation = np.exp(1j * rng.uniform(0, 2 * np.pi))
    clean = amplitude * rotation * shape(k - center - lag - phase / build.num_phases)
    sigma = amplitude / math.sqrt(2.0 * 10 ** (snr_db / 10.0))
    noise = rng.normal(0, sigma, win_len) + 1j * rng.normal(0, sigma, win_len)
    return quantize(clean + noise)


class Headers:
    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.ticket = 0

    def fill(self, pulse):
        rng = self.rng
        pulse["ticket"] = self.ticket & 0xF
        self.ticket += 1
        pulse["ctx"] = int(rng.integers(0, self.build.num_ctx))
        pulse["seg"] = int(rng.integers(0, 256))
        pulse["timestamp"] = int(rng.integers(0, 2 ** 62)) * 3 + 1
        pulse["seq"] = int(rng.integers(0, 2 ** 32))
        pulse["gen"] = int(rng.integers(0, 256))
        pulse.setdefault("main_min", int(rng.integers(0, 0x8001)))
        pulse.setdefault("side_max", int(rng.integers(0, 0x8001)))


def set_limits(pulse, result, rng):
    """Place the limits around the measured values to exercise both outcomes."""
    pulse["main_min"] = int(np.clip(result["rho"] + rng.integers(-2, 3), 0, 0xFFFF))
    pulse["side_max"] = int(np.clip(result["rho_side"] + rng.integers(-2, 3), 0, 0xFFFF))


# -----------------------------------------------------------------------------
# Token sender, a cycle model of the correlator side of the interface
# -----------------------------------------------------------------------------
class Stream:
    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.begin = {}
        self.win = {}
        self.ref = {}
        self.group = {}
        self.abandon = {}
        self.resets = []
        self.expect = []
        self.lc = []
        self.t = 20
        self.load_free = 0
        self.stalls = False
        self.ref_order = "first"
        self.ref_free = 0
        self.mac_cycles = []

    @staticmethod
    def put(channel, cycle, value):
        assert cycle not in channel, "two tokens on one channel in one cycle"
        channel[cycle] = value

    def load(self, pulse, slot, at):
        build = self.build
        cycle = max(at, self.load_free)
        self.put(self.begin, cycle, pack([
            (slot, 2), (pulse["ticket"], 4), (pulse["ctx"], build.ctx_w), (pulse["seg"], 8),
            (pulse["mode"], 1), (pulse["span"], 5), (pulse["main_min"], 16),
            (pulse["side_max"], 16), (pulse["timestamp"], 64), (pulse["seq"], 32),
            (pulse["gen"], 8)]))
        for row in range(build.group_cycles):
            samples = pulse["x"][LANES * row:LANES * (row + 1)]
            self.put(self.win, cycle + 1 + row, pack([
                (slot, 2), (row == build.group_cycles - 1, 1), (beat_bits(samples), 192)]))
        self.load_free = cycle + build.group_cycles + 2
        return cycle + build.group_cycles + 1

    def group_token(self, pulse, slot, pass_fine, phase, lag_start, first, last_phase,
                    last_pulse, send_ref):
        build = self.build
        corr = pulse["model"]["corr"]
        cycles = []
        cycle = self.t
        for _ in range(build.group_cycles):
            if self.stalls and self.rng.random() < 0.08:
                cycle += int(self.rng.integers(1, 4))
            cycles.append(cycle)
            cycle += 1
        if send_ref:
            self.send_ref(pulse, slot, phase, cycles)
        self.mac_cycles = cycles
        fields = []
        for j in reversed(range(GROUP_LAGS)):
            re, im = corr[lag_start - LAG_MIN + j][phase]
            fields += [(im, 32), (re, 32)]
        token_cycle = cycles[-1] + build.token_delay
        self.put(self.group, token_cycle, pack([
            (slot, 2), (pass_fine, 1), (phase, build.phase_w), (lag_start, 7), (first, 1),
            (last_phase, 1), (last_pulse, 1), (pack(fields), 32 * 2 * GROUP_LAGS)]))
        self.t = cycle
        return token_cycle

    def send_ref(self, pulse, slot, phase, cycles):
        build = self.build
        assert len(cycles) == build.group_cycles and cycles == sorted(cycles)
        assert cycles[0] >= self.ref_free, "reference beats of two phases interleaved"
        for beat, ref_cycle in enumerate(cycles):
            samples = pulse["r"][phase][LANES * beat:LANES * (beat + 1)]
            self.put(self.ref, ref_cycle, pack([
                (slot, 2), (phase, build.phase_w), (beat == 0, 1),
                (beat == build.group_cycles - 1, 1), (beat_bits(samples), 192)]))
        self.ref_free = cycles[-1] + 1

    # Reference beats of a whole phase, placed once its last group token is
    # known. "late" sends them in the last cycles allowed, the last one a
    # cycle after that token, and "spread" scatters them over the phase with
    # its group tokens in between.
    def send_ref_phase(self, pulse, slot, phase, mac_cycles, last_token):
        count = self.build.group_cycles
        first = max(self.ref_free, mac_cycles[0])
        if self.ref_order == "late":
            cycles = list(range(last_token + 2 - count, last_token + 2))
        else:
            choices = self.rng.choice(np.arange(first, last_token + 1), count - 1, replace=False)
            cycles = sorted(int(c) for c in choices) + [last_token + 1]
        assert cycles[0] >= first
        self.send_ref(pulse, slot, phase, cycles)

    def expect_result(self, pulse, token_cycle):
        build = self.build
        model = pulse["model"]
        self.expect.append((token_cycle, pack([
            (pulse["ticket"], 4), (pulse["ctx"], build.ctx_w), (pulse["seg"], 8),
            (pulse["timestamp"], 64), (pulse["seq"], 32), (pulse["gen"], 8),
            (model["lag"], 7), (model["phase"], build.phase_w), (model["rho"], 16),
            (model["rho_side"], 16), (model["rho2"], 31), (model["valid"], 1),
            (model["edge"], 1), (model["pass"], 1), (pulse["mode"], 1)])))

    # A pulse from a given phase (exhaustive) or from its coarse pass, which
    # stops after `stop_groups` groups when given. Returns the position reached.
    def run(self, pulse, slot, start_phase=0, stop_groups=None, abandon_at_stop=False,
            trailing_token=False):
        build = self.build
        done = 0
        if pulse["mode"] == 0:
            plan = []
            for phase in range(start_phase, build.num_phases):
                for group in range(LAG_GROUPS):
                    plan.append((0, phase, LAG_MIN + GROUP_LAGS * group, group == 0,
                                 group == LAG_GROUPS - 1))
        else:
            plan = [(0, 0, LAG_MIN + GROUP_LAGS * group, group == 0, group == LAG_GROUPS - 1)
                    for group in range(LAG_GROUPS)]
            plan += [(1, phase, pulse["model"]["lf"], True, True)
                     for phase in range(build.num_phases)]
        held = self.ref_order != "first"
        phase_cycles = []
        for step, (pass_fine, phase, lag_start, first, last_phase) in enumerate(plan):
            if stop_groups is not None and done == stop_groups:
                # A phase cut by a suspension sends its beats in full, and
                # again when it restarts
                if held and phase_cycles:
                    start = max(self.ref_free, phase_cycles[0])
                    self.send_ref(pulse, slot, phase,
                                  list(range(start, start + build.group_cycles)))
                if abandon_at_stop:
                    # The abandon lands after the last MAC of the group but
                    # before its token, which then must be ignored.
                    if trailing_token:
                        self.group_token(pulse, slot, pass_fine, phase, lag_start, first,
                                         last_phase, step == len(plan) - 1, first)
                        self.put(self.abandon, self.t + 1, slot)
                    else:
                        self.put(self.abandon, self.t + 2, slot)
                        self.t += 4
                return phase
            if pass_fine and first and phase == 0:
                self.t += 16 - build.token_delay
            last_pulse = step == len(plan) - 1
            cycle = self.group_token(pulse, slot, pass_fine, phase, lag_start, first, last_phase,
                                     last_pulse, first and not held)
            phase_cycles = ([] if first else phase_cycles) + self.mac_cycles
            if held and last_phase:
                self.send_ref_phase(pulse, slot, phase, phase_cycles, cycle)
                phase_cycles = []
            done += 1
            if pulse["mode"] == 1 and not pass_fine and last_phase:
                self.lc.append((cycle, pack([(slot, 2), (pulse["model"]["lc"] + LAG_MIN, 7)])))
            if last_pulse:
                self.expect_result(pulse, cycle)
                return None
        return None


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def make_pulse(build, rng, headers, mode, x, r, span=None):
    pulse = {"mode": mode, "x": x, "r": r,
             "span": int(rng.choice([0, 5, 31, rng.integers(0, 32)])) if span is None else span}
    model = measure(pulse, build)
    pulse["model"] = model
    if model["valid"]:
        set_limits(pulse, model, rng)
    headers.fill(pulse)
    model["pass"] = int(model["valid"] and not model["edge"] and model["rho"] >= pulse["main_min"]
                        and model["rho_side"] <= pulse["side_max"])
    return pulse


def random_pulse(build, rng, headers, mode):
    center = build.win_len // 2
    low = max(LAG_MIN, 2 - center)
    high = min(LAG_MIN + NUM_LAGS - 1, build.win_len - 3 - center)
    lag = int(rng.integers(low, high + 1))
    phase = int(rng.integers(0, build.num_phases))
    snr = float(rng.uniform(10.0, 40.0))
    r = template(build, amplitude=float(rng.uniform(900.0, 1900.0)))
    x = random_window(build, rng, snr, lag, phase, center)
    return make_pulse(build, rng, headers, mode, x, r)


def delta(build, positions, value=complex(1200, -700)):
    samples = [0j] * build.win_len
    for position, scale in positions:
        samples[position] = value * scale
    return quantize(np.array(samples))


def special_pulses(build, rng, headers):
    """Directed cases: invalid, zero phases, edges, ties and spans."""
    win_len = build.win_len
    phases = build.num_phases
    cases = []
    base = template(build)

    # All-zero window and all-zero template
    cases.append(("zero window", make_pulse(build, rng, headers, 0, [0j] * win_len, base)))
    cases.append(("zero window cf", make_pulse(build, rng, headers, 1, [0j] * win_len, base)))
    x = random_window(build, rng, 30.0, 3, 1, win_len // 2)
    zero_r = [[0j] * win_len for _ in range(phases)]
    cases.append(("zero template", make_pulse(build, rng, headers, 0, x, zero_r)))
    cases.append(("zero template cf", make_pulse(build, rng, headers, 1, x, zero_r)))

    # Zero-energy phases, including phase 0 in both modes
    for mode in (0, 1):
        r = [list(rp) for rp in base]
        for phase in (0, 2, phases - 1):
            r[phase] = [0j] * win_len
        x = random_window(build, rng, 35.0, -5, 2, win_len // 2)
        cases.append((f"zero phases mode {mode}", make_pulse(build, rng, headers, mode, x, r)))

    # Peak at the lowest and highest lag. With a 32-sample window nothing
    # overlaps at lag -32, so that lag cannot be the peak of a valid pulse.
    if win_len > 32:
        r = [delta(build, [(40 + (p % 3), 1.0)]) for p in range(phases)]
        x = delta(build, [(8, 1.0)])
        pulse = make_pulse(build, rng, headers, 0, x, r)
        assert pulse["model"]["lag"] == -32 and pulse["model"]["edge"]
        cases.append(("edge low", pulse))
    r = [delta(build, [(p % 2, 1.0)]) for p in range(phases)]
    x = delta(build, [(31, 1.0)])
    pulse = make_pulse(build, rng, headers, 0, x, r)
    assert pulse["model"]["lag"] == 31 and pulse["model"]["edge"]
    cases.append(("edge high", pulse))
    pulse = make_pulse(build, rng, headers, 1, x, r)
    assert pulse["model"]["lag"] == 31 and pulse["model"]["edge"]
    cases.append(("edge high cf", pulse))

    # Equal ratios across phases: identical and scaled phases
    tie = [list(rp) for rp in base]
    tie[1] = list(tie[0])
    tie[3] = quantize(np.array(tie[0]) * 0.5)
    tie[2] = quantize(np.array(tie[3]) * 2.0)
    for mode in (0, 1):
        x = quantize(np.array(tie[2]) * 0.7)
        shifted = [0j] * win_len
        for k in range(win_len):
            if 0 <= k - 4 < win_len:
                shifted[k] = x[k - 4]
        pulse = make_pulse(build, rng, headers, mode, shifted, tie)
        assert best_count(pulse["model"], build) >= 2, "no phase tie"
        cases.append((f"phase tie mode {mode}", pulse))

    # Equal powers at two lags, inside one quarter, across blocks and groups
    for first_lag, second_lag in ((-3, -1), (-6, 5), (-14, 9)):
        center = win_len // 2
        r = [delta(build, [(center, 1.0), (center + 1, 0.5)]) for _ in range(phases)]
        positions = [(center + first_lag, 1.0), (center + first_lag + 1, 0.5),
                     (center + second_lag, 1.0), (center + second_lag + 1, 0.5)]
        positions = [(k, s) for k, s in positions if 0 <= k < win_len]
        x = delta(build, positions)
        for mode in (0, 1):
            pulse = make_pulse(build, rng, headers, mode, x, r, span=int(rng.choice([0, 5])))
            assert best_count(pulse["model"], build) >= 2, "no lag tie"
            assert pulse["model"]["lag"] == first_lag
            cases.append((f"lag tie {first_lag} {second_lag} mode {mode}", pulse))

    # Spans at the limits around a central peak
    for span in (0, 5, 31):
        x = random_window(build, rng, 25.0, 0, 3 % phases, win_len // 2)
        for mode in (0, 1):
            cases.append((f"span {span} mode {mode}",
                          make_pulse(build, rng, headers, mode, x, base, span=span)))
    # The exact correlation of the directed cases is checked once more by a
    # plain loop, independent of the vectorized one used for every pulse
    for _, pulse in cases[4:7]:
        assert correlate(pulse["x"], pulse["r"]) == pulse["model"]["corr"]
    return cases


def best_count(model, build):
    """Number of evaluated (lag, phase) pairs that reach the peak ratio."""
    power = model["all_power"]
    peak = Fraction(model["peak_power"], 1)
    r_energy = model["er"]
    target = peak / r_energy[model["phase"]]
    count = 0
    for phase in range(build.num_phases):
        if r_energy[phase] == 0:
            continue
        for index in model["evaluated_lags"][phase]:
            if Fraction(power[index][phase], r_energy[phase]) == target:
                count += 1
    return count


def schedule(build):
    rng = np.random.default_rng(build.seed)
    headers = Headers(build, rng)
    stream = Stream(build, rng)
    slots = [0, 1, 2]
    slot_index = 0

    def next_slot():
        nonlocal slot_index
        slot = slots[slot_index % len(slots)]
        slot_index += 1
        return slot

    # Suspend a pulse, run another to its end, resume the first
    def preempt(mode_a, mode_b, stop):
        pulse_a = random_pulse(build, rng, headers, mode_a)
        pulse_b = random_pulse(build, rng, headers, mode_b)
        slot_a, slot_b = next_slot(), next_slot()
        stream.t = max(stream.t, stream.load(pulse_a, slot_a, stream.t))
        stream.load(pulse_b, slot_b, stream.t + 3)
        phase = stream.run(pulse_a, slot_a, stop_groups=stop)
        stream.t = max(stream.t, stream.load_free)
        stream.run(pulse_b, slot_b)
        stream.run(pulse_a, slot_a, start_phase=phase if mode_a == 0 else 0)
        stream.t += 20

    def run_sequence(pulses, same_slot=False):
        """Back-to-back pulses, each loaded while the previous one runs."""
        if not pulses:
            return
        slot = next_slot()
        ready = stream.load(pulses[0], slot, stream.t)
        stream.t = max(stream.t, ready)
        for index, pulse in enumerate(pulses):
            following = pulses[index + 1] if index + 1 < len(pulses) else None
            if following is not None and not same_slot:
                next_slot_id = next_slot()
                # Load the next pulse a little after this one starts
                stream.load(following, next_slot_id, stream.t + 3)
            stream.run(pulse, slot)
            if following is not None:
                if same_slot:
                    # The slot frees at the last MAC, so the next header can
                    # arrive before the last token of this pulse
                    ready = stream.load(following, slot, stream.t)
                    stream.t = max(stream.t, ready)
                else:
                    slot = next_slot_id
                    stream.t = max(stream.t, stream.load_free)

    # Directed cases, back to back
    cases = special_pulses(build, rng, headers)
    run_sequence([pulse for _, pulse in cases])
    stream.t += 60

    # Random pulses at SNR 10 to 40 dB, both modes, with stalls
    stream.stalls = True
    randoms = [random_pulse(build, rng, headers, int(rng.random() < 0.35))
               for _ in range(build.pulses)]
    run_sequence(randoms[: build.pulses // 2])
    stream.stalls = False
    run_sequence(randoms[build.pulses // 2:])
    stream.t += 60

    # Same slot reused immediately after the previous pulse
    run_sequence([random_pulse(build, rng, headers, mode) for mode in (0, 1, 1, 0)],
                 same_slot=True)
    stream.t += 60

    # Preemption: a pulse is suspended at a group boundary, another pulse in a
    # different slot runs to completion, and the first resumes at the start of
    # its phase (exhaustive) or of its coarse pass (coarse-fine).
    for mode_a, mode_b, stop in ((0, 0, 6), (0, 1, 9), (1, 0, 5), (1, 1, 2), (0, 0, 4)):
        preempt(mode_a, mode_b, stop)

    # Abandon of the running pulse, with and without a trailing token
    for mode, stop, trailing in ((0, 5, True), (1, 2, False), (1, 6, True), (0, 17, False)):
        pulse = random_pulse(build, rng, headers, mode)
        slot = next_slot()
        stream.t = max(stream.t, stream.load(pulse, slot, stream.t))
        stream.run(pulse, slot, stop_groups=stop, abandon_at_stop=True, trailing_token=trailing)
        stream.t += 10
        # The slot is reused by a fresh pulse
        pulse = random_pulse(build, rng, headers, mode)
        stream.t = max(stream.t, stream.load(pulse, slot, stream.t))
        stream.run(pulse, slot)
        stream.t += 10

    # Abandon just after the last coarse token suppresses the coarse peak
    pulse = random_pulse(build, rng, headers, 1)
    slot = next_slot()
    stream.t = max(stream.t, stream.load(pulse, slot, stream.t))
    stream.run(pulse, slot, stop_groups=LAG_GROUPS)
    coarse_token, _ = stream.lc.pop()
    stream.put(stream.abandon, coarse_token + 2, slot)
    stream.t = max(stream.t, coarse_token + 4)

    # Abandon of a staged pulse, then its slot takes another pulse
    pulse = random_pulse(build, rng, headers, 0)
    slot = next_slot()
    stream.load(pulse, slot, stream.t)
    stream.put(stream.abandon, stream.load_free + 1, slot)
    stream.t = stream.load_free + 3
    stream.load_free = stream.t
    pulse = random_pulse(build, rng, headers, 1)
    stream.t = max(stream.t, stream.load(pulse, slot, stream.t))
    stream.run(pulse, slot)
    stream.t += 20

    # Abandon of a suspended pulse while another runs
    pulse_a = random_pulse(build, rng, headers, 0)
    pulse_b = random_pulse(build, rng, headers, 1)
    slot_a, slot_b = next_slot(), next_slot()
    stream.t = max(stream.t, stream.load(pulse_a, slot_a, stream.t))
    stream.load(pulse_b, slot_b, stream.t + 3)
    stream.run(pulse_a, slot_a, stop_groups=7)
    stream.t = max(stream.t, stream.load_free)
    stream.put(stream.abandon, stream.t + 9, slot_a)
    stream.run(pulse_b, slot_b)
    stream.t += 20

    # Abandon after the last token leaves the result in place
    pulse = random_pulse(build, rng, headers, 0)
    slot = next_slot()
    stream.t = max(stream.t, stream.load(pulse, slot, stream.t))
    stream.run(pulse, slot)
    last_token = stream.expect[-1][0]
    stream.put(stream.abandon, last_token + 3, slot)
    stream.t += 60

    # Reset in the middle of a pulse, then a header in the first cycle after it
    pulse = random_pulse(build, rng, headers, 0)
    slot = next_slot()
    stream.t = max(stream.t, stream.load(pulse, slot, stream.t))
    expected_before = len(stream.expect)
    lc_before = len(stream.lc)
    stream.run(pulse, slot, stop_groups=9)
    reset_start = stream.t - 3
    reset_len = 6
    stream.resets.append((reset_start, reset_len))
    assert len(stream.expect) == expected_before and len(stream.lc) == lc_before
    stream.t = reset_start + reset_len
    stream.load_free = stream.t
    run_sequence([random_pulse(build, rng, headers, mode) for mode in (1, 0, 1)])
    stream.t += 80

    # Reset while a result is in the divider, which loses that result
    pulse = random_pulse(build, rng, headers, 1)
    slot = next_slot()
    stream.t = max(stream.t, stream.load(pulse, slot, stream.t))
    stream.run(pulse, slot)
    last_token, _ = stream.expect.pop()
    reset_start = last_token + 20
    stream.resets.append((reset_start, 4))
    stream.t = reset_start + 4
    stream.load_free = stream.t
    run_sequence([random_pulse(build, rng, headers, mode) for mode in (0, 1)])
    stream.t += 80

    # Reference beats in every order the interface allows
    reference_orders(build, rng, headers, stream, next_slot, run_sequence, preempt)
    return stream


def reference_orders(build, rng, headers, stream, next_slot, run_sequence, preempt):
    """Reference beats late, scattered, and ahead of another pulse's tokens."""
    # Last beat of every phase one cycle after the phase's last group token,
    # and beats scattered over the phase with stalls, both modes
    for order, stalls in (("late", False), ("spread", True)):
        stream.ref_order = order
        stream.stalls = stalls
        run_sequence([random_pulse(build, rng, headers, mode) for mode in (0, 1, 1, 0)])
        stream.t += 60
    stream.stalls = False

    # Suspension and resume with held beats
    for order, mode, stop in (("late", 0, 6), ("spread", 0, 9), ("late", 1, 2)):
        stream.ref_order = order
        preempt(mode, 1, stop)

    # A pulse staged in the slot of the running one starts its MAC cycles
    # right after the last MAC of that pulse, so its first beats come before
    # the last group token and the last phase record of the pulse before it
    stream.ref_order = "first"
    pulses = [random_pulse(build, rng, headers, mode) for mode in (0, 1, 0, 1, 1)]
    slot = next_slot()
    stream.t = max(stream.t, stream.load(pulses[0], slot, stream.t))
    for index, pulse in enumerate(pulses):
        stream.run(pulse, slot)
        if index + 1 < len(pulses):
            last_token = stream.t - 1 + build.token_delay
            stream.load(pulses[index + 1], slot, stream.t - 1)
            assert stream.t < last_token
    stream.t += 80


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write_channel(path, channel, payload_w):
    digits = (32 + payload_w + 3) // 4
    with open(path, "w") as handle:
        for cycle in sorted(channel):
            handle.write(f"{(cycle << payload_w) | channel[cycle]:0{digits}x}\n")


def write_list(path, entries, payload_w):
    digits = (32 + payload_w + 3) // 4
    with open(path, "w") as handle:
        for cycle, payload in entries:
            handle.write(f"{(cycle << payload_w) | payload:0{digits}x}\n")


def main(build, out_dir):
    stream = schedule(build)
    os.makedirs(out_dir, exist_ok=True)
    begin_w = 2 + 4 + build.ctx_w + 8 + 1 + 5 + 16 + 16 + 64 + 32 + 8
    win_w = 2 + 1 + 192
    ref_w = 2 + build.phase_w + 2 + 192
    group_w = 2 + 1 + build.phase_w + 7 + 3 + 32 * 2 * GROUP_LAGS
    result_w = 4 + build.ctx_w + 8 + 64 + 32 + 8 + 7 + build.phase_w + 16 + 16 + 31 + 4
    write_channel(os.path.join(out_dir, "begin.hex"), stream.begin, begin_w)
    write_channel(os.path.join(out_dir, "win.hex"), stream.win, win_w)
    write_channel(os.path.join(out_dir, "ref.hex"), stream.ref, ref_w)
    write_channel(os.path.join(out_dir, "group.hex"), stream.group, group_w)
    write_channel(os.path.join(out_dir, "abandon.hex"), stream.abandon, 2)
    write_list(os.path.join(out_dir, "reset.hex"), stream.resets, 32)
    write_list(os.path.join(out_dir, "expect.hex"), sorted(stream.expect), result_w)
    write_list(os.path.join(out_dir, "lc.hex"), sorted(stream.lc), 9)
    counts = [len(stream.begin), len(stream.win), len(stream.ref), len(stream.group),
              len(stream.abandon), len(stream.resets), len(stream.expect), len(stream.lc),
              stream.t]
    with open(os.path.join(out_dir, "counts.hex"), "w") as handle:
        for count in counts:
            handle.write(f"{count:08x}\n")
    print(f"gen: {len(stream.expect)} results, {len(stream.lc)} coarse peaks, "
          f"{stream.t} cycles")


DEFAULT = Build(win_len=64, num_phases=16, num_ctx=16, token_delay=5, seed=1, pulses=90)

if __name__ == "__main__":
    main(DEFAULT, sys.argv[1])
