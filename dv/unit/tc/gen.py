#!/usr/bin/env python3
# =============================================================================
# gen.py : cache policy traces and expected outcomes
# =============================================================================
"""Write the policy traces of the template cache testbench.

Usage: gen.py <build dir>

Expected outcomes come from the project's Selfish-LRU model, and the
one-context trace from a plain LRU written here. The testbench never lets two accesses to one set overlap. It issues the next
access to a set only after the previous one has been answered, and a touch
sequence runs alone with nothing else in flight. Accesses to different sets
overlap freely and use any stream, so the outcome of each set depends only on
the order of its own accesses, and that order is the order of this trace.

Files written to the build directory:
  tc_trace.hex   commands, one 128-bit word per line
  tc_events.hex  expected hit, miss and fill events, per section and set
  tc_bound.hex   preemption bound inputs, per section and set
  tc_lines.hex   per-line misses after a preemption, with the line's class
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from saw_model import SelfishLru  # noqa: E402

WAYS = 8
SETS = 128
SET_BITS = 7
CTX_PER_SITE = 4
TMPL_LINES = 64

CMD_SECTION = 0x01
CMD_READ = 0x02
CMD_TOUCH = 0x03
CMD_DRAIN = 0x04
CMD_RESUME = 0x05
CMD_CHECK = 0x06
CMD_END = 0xFF

EV_HIT = 1
EV_MISS = 2
EV_FILL = 3

SENTINEL = 0xFFFFFFFF


def site_of(ctx):
    return ctx // CTX_PER_SITE


def line_set(line):
    return line & (SETS - 1)


# -----------------------------------------------------------------------------
# Replacement models
# -----------------------------------------------------------------------------
class PlainLruSet:
    """One set under textbook LRU: fill the lowest invalid way, else evict
    the way used longest ago. Written apart from the project model on
    purpose, so that the one-context trace is checked against plain LRU."""

    def __init__(self):
        self.lines = {}
        self.recency = []

    def access(self, key):
        for way, held in self.lines.items():
            if held == key:
                self.recency.remove(way)
                self.recency.insert(0, way)
                return True, way
        free = [way for way in range(WAYS) if way not in self.lines]
        way = free[0] if free else self.recency.pop()
        if way in self.recency:
            self.recency.remove(way)
        self.lines[way] = key
        self.recency.insert(0, way)
        return False, way


class Cache:
    """Event recorder over either the project's Selfish-LRU model or the
    plain LRU sets above."""

    def __init__(self, plain=False):
        self.plain = [PlainLruSet() for _ in range(SETS)] if plain else None
        self.selfish = None if plain else SelfishLru(ways=WAYS, sets=SETS)
        self.events = [[] for _ in range(SETS)]

    def access(self, ctx, line):
        set_index = line_set(line)
        if self.plain is not None:
            hit, way = self.plain[set_index].access((site_of(ctx), line))
        else:
            hit, way, _ = self.selfish.access(site_of(ctx), ctx, line)
            self.selfish.check()
        if hit:
            self.events[set_index].append((EV_HIT, 0, ctx))
        else:
            self.events[set_index].extend([(EV_MISS, 0, ctx), (EV_FILL, way, ctx)])
        return not hit


# -----------------------------------------------------------------------------
# Trace writer
# -----------------------------------------------------------------------------
class Trace:
    def __init__(self, rng):
        self.rng = rng
        self.words = []
        self.events = []
        self.bounds = []
        self.lines = []

    def command(self, cmd, ctx=0, stream=0, aux=0, arg=0, addr=0):
        word = (cmd << 120) | (ctx << 112) | (stream << 104) | (aux << 96)
        word |= (arg << 64) | addr
        self.words.append(word)

    def read(self, ctx, line):
        half = int(self.rng.integers(0, 2))
        stream = int(self.rng.integers(0, 3))
        self.command(CMD_READ, ctx=ctx, stream=stream, addr=(line << 1) | half)

    def close(self, section, cache):
        self.command(CMD_CHECK, arg=section)
        for set_index in range(SETS):
            for kind, way, ctx in cache.events[set_index]:
                self.events.append((section << 24) | (set_index << 16) | (kind << 12) | (way << 8) | ctx)


def line_of(tag, set_index):
    return (tag << SET_BITS) | set_index


def single_context(trace, section):
    """One context only: the expected outcome is plain LRU, and the Selfish
    model must agree with it access for access."""
    rng = trace.rng
    ctx = 5
    sets = rng.choice(SETS, size=6, replace=False)
    tags = {int(s): [0x2100 + int(t) for t in rng.choice(64, size=12, replace=False)] for s in sets}
    lru = Cache(plain=True)
    selfish = Cache()
    trace.command(CMD_SECTION, arg=section)
    for _ in range(600):
        set_index = int(rng.choice(sets))
        hot = tags[set_index][: 9 if rng.random() < 0.8 else 12]
        line = line_of(int(rng.choice(hot)), set_index)
        lru.access(ctx, line)
        selfish.access(ctx, line)
        trace.read(ctx, line)
    assert lru.events == selfish.events, "Selfish-LRU differs from LRU with one context"
    trace.close(section, lru)


def preemption(trace, section, victim_ctx, intruder_ctx, shared):
    """Context A warms its sets, B runs in between, A resumes. The extra
    misses of A in each set after resumption must not exceed the distinct
    lines B touched there, hits included."""
    rng = trace.rng
    sets = [int(s) for s in rng.choice(SETS, size=5, replace=False)]
    a_lines = {s: [line_of(0x3000 + k, s) for k in range(8 if s % 2 else 7)] for s in sets}
    b_lines = {}
    for s in sets:
        own = [line_of(0x3400 + k, s) for k in range(int(rng.integers(1, 5)))]
        common = list(rng.choice(a_lines[s], size=shared, replace=False)) if shared else []
        b_lines[s] = own + [int(x) for x in common]

    def a_phase(count):
        out = []
        for _ in range(count):
            s = int(rng.choice(sets))
            out.append(int(rng.choice(a_lines[s])))
        return out

    warm = [line for s in sets for line in a_lines[s]] + a_phase(150)
    middle = []
    for _ in range(60):
        s = int(rng.choice(sets))
        middle.append(int(rng.choice(b_lines[s])))
    resume = a_phase(150)

    full = Cache()
    alone = Cache()
    trace.command(CMD_SECTION, arg=section)
    for line in warm:
        full.access(victim_ctx, line)
        alone.access(victim_ctx, line)
        trace.read(victim_ctx, line)
    touched = {s: set() for s in sets}
    for line in middle:
        full.access(intruder_ctx, line)
        touched[line_set(line)].add(line)
        trace.read(intruder_ctx, line)
    trace.command(CMD_DRAIN)
    trace.command(CMD_RESUME, ctx=victim_ctx)
    full_miss = {s: 0 for s in sets}
    alone_miss = {s: 0 for s in sets}
    for line in resume:
        if full.access(victim_ctx, line):
            full_miss[line_set(line)] += 1
        if alone.access(victim_ctx, line):
            alone_miss[line_set(line)] += 1
        trace.read(victim_ctx, line)
    extra_total = 0
    for s in sets:
        extra = full_miss[s] - alone_miss[s]
        assert extra <= len(touched[s]), "preemption bound broken in the model"
        extra_total += max(extra, 0)
        trace.bounds.append((section << 24) | (s << 16) | (alone_miss[s] << 8) | len(touched[s]))
    assert extra_total > 0, "trace does not provoke any extra miss"
    trace.close(section, full)


LINE_OWN = 0
LINE_FOREIGN = 1
LINE_LIMIT = 2


def preemption_foreign(trace, section, set_index):
    """A full set in which the preempting context already owns the oldest
    line. Its one new line evicts the preempted context's oldest line, whose
    reload then evicts the preempting context's old line, and the preempted
    context uses that line next. The bound of the specification covers the
    first extra miss. The second falls on a line another context owned when
    the preemption began, which the bound leaves out, and costs exactly one
    more miss than the run without the preemption."""
    victim_ctx, intruder_ctx = 0, 1
    foreign = line_of(0x3503, set_index)
    own = [line_of(0x3500 + k, set_index) for k in (11, 4, 5, 6, 7, 8, 9)]
    new_line = line_of(0x350A, set_index)

    full = Cache()
    alone = Cache()
    trace.command(CMD_SECTION, arg=section)
    full.access(intruder_ctx, foreign)
    alone.access(intruder_ctx, foreign)
    trace.read(intruder_ctx, foreign)
    for line in own:
        full.access(victim_ctx, line)
        alone.access(victim_ctx, line)
        trace.read(victim_ctx, line)

    model = full.selfish
    held = {model.tag[set_index][w][1]: model.owner[set_index][w]
            for w in range(WAYS) if model.tag[set_index][w] is not None}
    assert len(held) == WAYS and held[foreign] == intruder_ctx

    middle = [new_line]
    for line in middle:
        full.access(intruder_ctx, line)
        trace.read(intruder_ctx, line)
    limit = len(set(middle))
    trace.command(CMD_DRAIN)
    trace.command(CMD_RESUME, ctx=victim_ctx)
    resume = [own[0], foreign] + own[1:] + [own[0], foreign]
    full_miss = {}
    alone_miss = {}
    for line in resume:
        full_miss[line] = full_miss.get(line, 0) + int(full.access(victim_ctx, line))
        alone_miss[line] = alone_miss.get(line, 0) + int(alone.access(victim_ctx, line))
        trace.read(victim_ctx, line)

    own_extra = 0
    for line in full_miss:
        kind = LINE_FOREIGN if held.get(line, victim_ctx) != victim_ctx else LINE_OWN
        extra = full_miss[line] - alone_miss[line]
        if kind == LINE_FOREIGN:
            assert extra == 1, "foreign line does not miss once more"
        else:
            own_extra += extra
        trace.lines.append((section << 56) | (set_index << 48) | (kind << 40)
                           | (alone_miss[line] << 32) | (full_miss[line] << 24) | line)
    assert 0 < own_extra <= limit, "owned lines outside the bound or not provoked"
    trace.lines.append((section << 56) | (set_index << 48) | (LINE_LIMIT << 40) | (limit << 32))
    trace.close(section, full)


def mixed(trace, section):
    """Several contexts of three sites with a touch sequence in the middle."""
    rng = trace.rng
    contexts = [0, 1, 4, 9]
    sets = [int(s) for s in rng.choice(SETS, size=10, replace=False)]
    tags = [0x4000 + k for k in range(14)]
    cache = Cache()
    trace.command(CMD_SECTION, arg=section)

    def burst(count):
        for _ in range(count):
            ctx = int(rng.choice(contexts))
            set_index = int(rng.choice(sets))
            line = line_of(int(rng.choice(tags)), set_index)
            cache.access(ctx, line)
            trace.read(ctx, line)

    burst(400)
    base = line_of(tags[3], 0)
    trace.command(CMD_TOUCH, ctx=1, addr=base)
    for k in range(TMPL_LINES):
        cache.access(1, base + k)
    burst(400)
    trace.close(section, cache)


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out_dir, exist_ok=True)
    trace = Trace(np.random.default_rng(20240611))
    single_context(trace, 1)
    preemption(trace, 2, victim_ctx=1, intruder_ctx=2, shared=1)
    preemption(trace, 3, victim_ctx=1, intruder_ctx=2, shared=2)
    preemption(trace, 4, victim_ctx=0, intruder_ctx=6, shared=0)
    mixed(trace, 5)
    preemption_foreign(trace, 6, set_index=45)
    trace.command(CMD_END)

    with open(os.path.join(out_dir, "tc_trace.hex"), "w") as handle:
        handle.writelines(f"{word:032x}\n" for word in trace.words)
    with open(os.path.join(out_dir, "tc_events.hex"), "w") as handle:
        handle.writelines(f"{word:08x}\n" for word in trace.events + [SENTINEL])
    with open(os.path.join(out_dir, "tc_bound.hex"), "w") as handle:
        handle.writelines(f"{word:08x}\n" for word in trace.bounds + [SENTINEL])
    with open(os.path.join(out_dir, "tc_lines.hex"), "w") as handle:
        handle.writelines(f"{word:016x}\n" for word in trace.lines + [(1 << 64) - 1])


if __name__ == "__main__":
    main()
