#!/usr/bin/env python3
# =============================================================================
# gen.py : capture test streams and expected windows
# =============================================================================
"""Write the capture unit test cases into a build folder.

The expected triggers and windows follow the rules of the interface
specification (Pulse Detection and Windows) and are computed here from the
sample stream alone.
"""

import os
import sys

import numpy as np

LANES = 8
SEED = 20240611

# Write-port patterns understood by the testbench
READY_ALWAYS = 0
READY_RANDOM = 1
READY_SLOW = 2
READY_SHARED = 3
READY_RULE = 4

CFG_WORDS = 24

# Seven samples of a burst stay below the threshold and eight reach it
BURST_LOW = 950
BURST_HIGH = 1000
BURST_THRESHOLD = 14_200_000


def to_u12(x):
    return np.asarray(x, dtype=np.int64) & 0xFFF


def beat_words(i, q):
    """192-bit beats, lane 0 in the low bits, I below Q."""
    words = []
    for b in range(len(i) // LANES):
        value = 0
        for lane in range(LANES):
            n = b * LANES + lane
            sample = (int(to_u12(q[n])) << 12) | int(to_u12(i[n]))
            value |= sample << (24 * lane)
        words.append(value)
    return words


def energy8(i, q):
    power = i.astype(np.int64) ** 2 + q.astype(np.int64) ** 2
    return np.convolve(power, np.ones(LANES, dtype=np.int64))[: len(power)]


def triggers(i, q, threshold, holdoff, win):
    hold = max(holdoff, win)
    e8 = energy8(i, q)
    found = []
    blocked_until = 0
    for n in np.nonzero(e8 >= threshold)[0]:
        if n >= blocked_until:
            found.append(int(n))
            blocked_until = n + hold
    return found


def window_rows(i, q, n, pre, win):
    start = n - min(pre, win - 1)
    rows = []
    for r in range(win // LANES):
        value = 0
        for lane in range(LANES):
            k = start + r * LANES + lane
            si = int(i[k]) if k >= 0 else 0
            sq = int(q[k]) if k >= 0 else 0
            slot = ((sq & 0xFFFF) << 16) | (si & 0xFFFF)
            value |= slot << (32 * lane)
        rows.append(value)
    return rows


class Stream:
    def __init__(self, rng, beats, noise=12):
        self.rng = rng
        n = beats * LANES
        self.i = rng.integers(-noise, noise + 1, n)
        self.q = rng.integers(-noise, noise + 1, n)

    def pulse(self, at, length, amplitude):
        n = np.arange(length)
        shape = np.sin(np.pi * (n + 0.5) / length)
        phase = self.rng.uniform(0, 2 * np.pi) + 0.3 * n
        pi = np.round(amplitude * shape * np.cos(phase))
        pq = np.round(amplitude * shape * np.sin(phase))
        end = min(at + length, len(self.i))
        self.i[at:end] = np.clip(pi[: end - at], -2048, 2047)
        self.q[at:end] = np.clip(pq[: end - at], -2048, 2047)

    def burst(self, at, length):
        """Random samples of large magnitude, whose E8 crosses BURST_THRESHOLD
        at the eighth sample of the burst and stays above it."""
        for part in (self.i, self.q):
            magnitude = self.rng.integers(BURST_LOW, BURST_HIGH + 1, length)
            part[at:at + length] = magnitude * self.rng.choice([-1, 1], length)

    def constant(self, at, length, value_i, value_q):
        self.i[at:at + length] = value_i
        self.q[at:at + length] = value_q


def random_pulses(rng, stream, count, start, spacing, win, length=(8, 24),
                  amplitude=(300, 2047)):
    at = start
    tail = 3 * win
    for _ in range(count):
        if at + length[1] + tail >= len(stream.i):
            break
        stream.pulse(at, int(rng.integers(*length)), int(rng.integers(*amplitude)))
        at += int(rng.integers(*spacing))


def build_episodes(win):
    rng = np.random.default_rng(SEED)
    rows = win // LANES
    threshold = 200_000
    episodes = []

    def add(name, stream, pre, holdoff, thr, ready, refuse=0, gap=0,
            site_reset=0, disable=0, tail_reset=0, drops=0, site_keep=0, rule=None):
        episodes.append(dict(name=name, stream=stream, pre=pre, holdoff=holdoff,
                             threshold=thr, ready=ready, refuse=refuse, gap=gap,
                             site_reset=site_reset, disable=disable,
                             tail_reset=tail_reset, drops=drops, site_keep=site_keep,
                             rule=rule or (0, 0, 0, 0, 0, 0)))

    # Half-window pretrigger, blanking, gaps, write backpressure, a pause
    s = Stream(rng, 2400)
    random_pulses(rng, s, 40, 5, (2 * win + 8, 500), win)
    add("pre_half", s, win // 2, win, threshold, READY_RANDOM, gap=20, disable=1200)

    # No pretrigger, and a global reset in the middle of traffic after it
    s = Stream(rng, 2000)
    random_pulses(rng, s, 30, 40, (win, 600), win)
    add("pre_zero", s, 0, win, threshold, READY_ALWAYS, tail_reset=1)

    # Longest pretrigger, a pulse on the first samples
    s = Stream(rng, 2000)
    random_pulses(rng, s, 30, 0, (80, 500), win)
    add("pre_max", s, win - 1, 3 * win // 2, threshold, READY_ALWAYS, gap=10)

    # Pretrigger above W - 1 is clamped, long holdoff blanks dense pulses
    s = Stream(rng, 2000)
    random_pulses(rng, s, 60, 16, (30, 250), win)
    add("pre_clamp", s, min(win, 127), 300, threshold, READY_RANDOM, gap=5)

    # Every third allocation refused
    s = Stream(rng, 2000)
    random_pulses(rng, s, 30, 16, (win + 16, 500), win)
    add("refused", s, win // 2, win, threshold, READY_ALWAYS, refuse=1, gap=10)

    # Long bursts trigger every W samples, drained through a slow port
    s = Stream(rng, 2000)
    for at in (100, 5000, 10000):
        s.constant(at, 20 * win, 900, -700)
    add("slow_drain", s, win // 2, 0, threshold, READY_SLOW, drops=1)

    # Bursts of four windows exactly W samples apart through a free port.
    # A window takes W/8 + 1 writes, so longer runs outgrow any staging.
    s = Stream(rng, 2000)
    for k in range(12):
        s.constant(64 + 1200 * k + int(rng.integers(0, 8)), 3 * win, -1100, 300)
    add("back_to_back", s, win // 2, 5, threshold, READY_ALWAYS)

    # Target rate on a port that gets one write slot in eight, loader busy
    spacing = 2400 * LANES
    count = 8
    s = Stream(rng, count * 2400 + 64)
    for k in range(count):
        s.pulse(300 + k * spacing + int(rng.integers(0, 64)), 24, 1500)
    add("shared", s, win // 2, win, threshold, READY_SHARED)

    # Site reset in the middle of traffic
    s = Stream(rng, 2400)
    random_pulses(rng, s, 40, 16, (win, 400), win)
    add("site_reset", s, win // 2, win, threshold, READY_ALWAYS, site_reset=500)

    # Full-scale samples: E8 reaches 2^26 exactly, one step below does not
    s = Stream(rng, 600)
    s.constant(800, 16, -2048, -2048)
    s.constant(1601, 9, -2048, -2048)
    s.constant(2400, 16, -2048, 2047)
    s.constant(3200, 12, 2047, -2048)
    s.constant(4000, 16, -2048, -2048)
    add("full_scale", s, win // 2, win, 1 << 26, READY_ALWAYS)

    # Site-error abort in the middle of traffic, counters and sequence kept
    s = Stream(rng, 2400)
    random_pulses(rng, s, 40, 16, (win, 400), win)
    add("site_keep", s, win // 2, win, threshold, READY_ALWAYS, site_reset=500, site_keep=1)

    # Windows of P ports at the drain rule, longest pretrigger, trigger in lane 0
    for ports in (1, 2, 4):
        spacing, loader, history, stage, table, phase = drain_rule(win, ports)
        s = Stream(rng, 60 * spacing + 4 * rows + 64, noise=0)
        s.burst(8 * 40 + 1, 8 * 48 * spacing)
        add(f"drain_rule_{ports}", s, win - 1, LANES * spacing, BURST_THRESHOLD,
            READY_RULE, rule=(ports, loader, history, stage, table, phase))

    # Compute expectations
    for ep in episodes:
        st = ep["stream"]
        ep["beats"] = beat_words(st.i, st.q)
        ep["trig"] = triggers(st.i, st.q, ep["threshold"], ep["holdoff"], win)
        ep["rows"] = [window_rows(st.i, st.q, n, ep["pre"], win) for n in ep["trig"]]
        last_needed = max([n + win for n in ep["trig"]], default=0)
        assert last_needed + 8 * LANES < len(st.i), ep["name"]
        assert len(ep["trig"]) > 2, ep["name"]
    return episodes, rows


def drain_rule(win, ports):
    """Port model and buffer bounds of the drain rule for P ports in use
    (interface specification, section 4.2, microarchitecture document,
    section 3.1.1).

    Windows start at the closest spacing that the rule allows. The loader
    takes the fifth of the write cycles that the rule leaves to it in one run,
    placed from the cycle in which the window's first row could first be
    written, and after it the other ports go first.
    """
    rows = win // LANES
    writes = ports * (rows + 1)
    spacing = -(-5 * writes // 4)
    loader = spacing - writes
    loader_phase = ports + 2
    history = rows + 2
    turns = max(0, rows - ports - 2 - loader) // ports
    stage = rows - 1 - turns
    table = 2
    return spacing, loader, history, stage, table, loader_phase


def write(build, win):
    episodes, rows = build_episodes(win)
    os.makedirs(build, exist_ok=True)
    cfg, beats, trig, win_rows = [], [], [], []
    for ep in episodes:
        words = [len(ep["beats"]), len(beats), len(ep["trig"]), len(trig), ep["pre"],
                 ep["holdoff"], ep["threshold"], ep["ready"], ep["refuse"], ep["gap"],
                 ep["site_reset"], ep["disable"], ep["tail_reset"], ep["drops"],
                 ep["site_keep"]] + list(ep["rule"])
        cfg += words + [0] * (CFG_WORDS - len(words))
        beats += ep["beats"]
        trig += ep["trig"]
        for r in ep["rows"]:
            win_rows += r
    with open(os.path.join(build, "cap_cfg.hex"), "w") as f:
        f.write("".join(f"{w:016x}\n" for w in [len(episodes)] + cfg))
    with open(os.path.join(build, "cap_beats.hex"), "w") as f:
        f.write("".join(f"{w:048x}\n" for w in beats))
    with open(os.path.join(build, "cap_trig.hex"), "w") as f:
        f.write("".join(f"{w:016x}\n" for w in trig))
    with open(os.path.join(build, "cap_rows.hex"), "w") as f:
        f.write("".join(f"{w:064x}\n" for w in win_rows))
    for ep in episodes:
        print(f"gen: {ep['name']:13s} {len(ep['beats']):6d} beats {len(ep['trig']):4d} triggers")


if __name__ == "__main__":
    WIN = int(sys.argv[2]) if len(sys.argv) > 2 else 64
    write(sys.argv[1], WIN)
