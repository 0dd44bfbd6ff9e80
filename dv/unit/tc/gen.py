#!/usr/bin/env python3
# =============================================================================
# gen.py : cache policy traces and expected outcomes
# =============================================================================
"""Write the policy traces of the template cache testbench.

Usage: gen.py <build dir>

Expected outcomes come from the Selfish-LRU and plain LRU sets written here
from the specification, with lines private to their context and the set
index skewed by the context. The testbench never lets two accesses to one set
overlap. It issues the next access to a set only after the previous one has
been answered, and a touch sequence runs alone with nothing else in flight.
Accesses to different sets overlap freely and use any stream, so the outcome
of each set depends only on the order of its own accesses, and that order is
the order of this trace.

Files written to the build directory:
  tc_trace.hex   commands, one 128-bit word per line
  tc_events.hex  expected hit, miss and fill events, per section and set
  tc_bound.hex   preemption bound inputs, per section and set
  tc_lines.hex   per-line misses after a preemption, with the set's limit
"""

import os
import sys

import numpy as np

WAYS = 8
SETS = 128
SET_BITS = 7
NUM_CTX = 16
CTX_BITS = 4
TMPL_LINES = 64

CMD_SECTION = 0x01
CMD_READ = 0x02
CMD_TOUCH = 0x03
CMD_DRAIN = 0x04
CMD_RESUME = 0x05
CMD_CHECK = 0x06
CMD_PREEMPT = 0x07
CMD_END = 0xFF

EV_HIT = 1
EV_MISS = 2
EV_FILL = 3

SENTINEL = 0xFFFFFFFF


def bitrev(ctx):
    return int(format(ctx, f"0{CTX_BITS}b")[::-1], 2)


def line_set(ctx, line):
    """set(A, c) = A[6:0] XOR (bitrev(c) << (7 - CTX_W))"""
    return (line % SETS) ^ (bitrev(ctx) << (SET_BITS - CTX_BITS))


def line_in_set(tag, set_index, ctx):
    """Line address with the given tag that context ctx keeps in set_index."""
    return (tag << SET_BITS) | line_set(ctx, set_index)


# -----------------------------------------------------------------------------
# Replacement models
# -----------------------------------------------------------------------------
class PlainLruSet:
    """One set under textbook LRU: fill the lowest invalid way, else evict
    the way used longest ago."""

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


class SelfishLruSet:
    """One set under Selfish-LRU. A line is (owner, line address), a hit
    needs the same owner, and the victim is the lowest invalid way, else the
    oldest line of another context, else the oldest line of the requester."""

    def __init__(self):
        self.lines = [None] * WAYS
        self.recency = []

    def access(self, ctx, line):
        key = (ctx, line)
        hit = key in self.lines
        if hit:
            way = self.lines.index(key)
        elif None in self.lines:
            way = self.lines.index(None)
        else:
            foreign = [w for w in self.recency if self.lines[w][0] != ctx]
            way = (foreign or self.recency)[-1]
        self.lines[way] = key
        if way in self.recency:
            self.recency.remove(way)
        self.recency.insert(0, way)
        return hit, way

    def invalidate(self, predicate):
        for way, key in enumerate(self.lines):
            if key is not None and predicate(*key):
                self.lines[way] = None
                self.recency.remove(way)


class Cache:
    """Event recorder over Selfish-LRU sets or plain LRU sets."""

    def __init__(self, plain=False):
        self.plain = plain
        self.sets = [PlainLruSet() if plain else SelfishLruSet() for _ in range(SETS)]
        self.events = [[] for _ in range(SETS)]

    def access(self, ctx, line):
        set_index = line_set(ctx, line)
        if self.plain:
            hit, way = self.sets[set_index].access((ctx, line))
        else:
            hit, way = self.sets[set_index].access(ctx, line)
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


def single_context(trace, section):
    """One context only: the expected outcome is plain LRU, and Selfish-LRU
    must agree with it access for access."""
    rng = trace.rng
    ctx = 5
    sets = [int(x) for x in rng.choice(SETS, size=6, replace=False)]
    tags = {s: [0x2100 + int(t) for t in rng.choice(64, size=12, replace=False)] for s in sets}
    lru = Cache(plain=True)
    selfish = Cache()
    trace.command(CMD_SECTION, arg=section)
    for _ in range(600):
        set_index = int(rng.choice(sets))
        hot = tags[set_index][: 9 if rng.random() < 0.8 else 12]
        line = line_in_set(int(rng.choice(hot)), set_index, ctx)
        lru.access(ctx, line)
        selfish.access(ctx, line)
        trace.read(ctx, line)
    assert lru.events == selfish.events, "Selfish-LRU differs from LRU with one context"
    trace.close(section, lru)


def preemption(trace, section, victim_ctx, intruder_ctx, shared):
    """Context A warms its sets, B runs in between, A resumes. The extra
    misses of A in each set after resumption must not exceed the distinct
    lines B accessed there, hits included. With shared, B also reads some of
    A's line addresses, which B keeps as its own copies in other sets."""
    rng = trace.rng
    sets = [int(x) for x in rng.choice(SETS, size=5, replace=False)]
    a_lines = {s: [line_in_set(0x3000 + k, s, victim_ctx) for k in range(8 if s % 2 else 7)]
               for s in sets}
    b_lines = []
    for s in sets:
        b_lines += [line_in_set(0x3400 + k, s, intruder_ctx) for k in range(int(rng.integers(1, 5)))]
        if shared:
            b_lines += [int(x) for x in rng.choice(a_lines[s], size=shared, replace=False)]

    def a_phase(count):
        out = []
        for _ in range(count):
            s = int(rng.choice(sets))
            out.append(int(rng.choice(a_lines[s])))
        return out

    warm = [line for s in sets for line in a_lines[s]] + a_phase(150)
    middle = [int(rng.choice(b_lines)) for _ in range(60)]
    resume = a_phase(150)

    full = Cache()
    alone = Cache()
    trace.command(CMD_SECTION, arg=section)
    for line in warm:
        full.access(victim_ctx, line)
        alone.access(victim_ctx, line)
        trace.read(victim_ctx, line)
    touched = {s: set() for s in range(SETS)}
    trace.command(CMD_PREEMPT, ctx=intruder_ctx)
    for line in middle:
        full.access(intruder_ctx, line)
        touched[line_set(intruder_ctx, line)].add(line)
        trace.read(intruder_ctx, line)
    trace.command(CMD_DRAIN)
    trace.command(CMD_RESUME, ctx=victim_ctx)
    full_miss = {s: 0 for s in sets}
    alone_miss = {s: 0 for s in sets}
    for line in resume:
        s = line_set(victim_ctx, line)
        if full.access(victim_ctx, line):
            full_miss[s] += 1
        if alone.access(victim_ctx, line):
            alone_miss[s] += 1
        trace.read(victim_ctx, line)
    extra_total = 0
    for s in sets:
        extra = full_miss[s] - alone_miss[s]
        assert extra <= len(touched[s]), "preemption bound broken in the model"
        extra_total += max(extra, 0)
        trace.bounds.append((section << 24) | (s << 16) | (alone_miss[s] << 8) | len(touched[s]))
    assert extra_total > 0, "trace does not provoke any extra miss"
    trace.close(section, full)


def preemption_rehit(trace, section, set_index):
    """A full set in which the preempting context already owns the oldest
    line and hits it during the preemption, then brings in one new line. Both
    count towards the bound. Misses of the preempted context are checked
    line by line against the model."""
    victim_ctx, intruder_ctx = 0, 1
    old = line_in_set(0x3503, set_index, intruder_ctx)
    own = [line_in_set(0x3500 + k, set_index, victim_ctx) for k in (11, 4, 5, 6, 7, 8, 9)]
    new_line = line_in_set(0x350A, set_index, intruder_ctx)

    full = Cache()
    alone = Cache()
    trace.command(CMD_SECTION, arg=section)
    full.access(intruder_ctx, old)
    alone.access(intruder_ctx, old)
    trace.read(intruder_ctx, old)
    for line in own:
        full.access(victim_ctx, line)
        alone.access(victim_ctx, line)
        trace.read(victim_ctx, line)

    middle = [old, new_line, old]
    trace.command(CMD_PREEMPT, ctx=intruder_ctx)
    for line in middle:
        full.access(intruder_ctx, line)
        trace.read(intruder_ctx, line)
    limit = len(set(middle))
    trace.command(CMD_DRAIN)
    trace.command(CMD_RESUME, ctx=victim_ctx)
    resume = own + own[:3]
    full_miss = {}
    alone_miss = {}
    for line in resume:
        full_miss[line] = full_miss.get(line, 0) + int(full.access(victim_ctx, line))
        alone_miss[line] = alone_miss.get(line, 0) + int(alone.access(victim_ctx, line))
        trace.read(victim_ctx, line)

    own_extra = 0
    for line in full_miss:
        own_extra += full_miss[line] - alone_miss[line]
        trace.lines.append((section << 56) | (set_index << 48) | (LINE_OWN << 40)
                           | (alone_miss[line] << 32) | (full_miss[line] << 24) | line)
    assert 0 < own_extra <= limit, "extra misses outside the bound or not provoked"
    trace.lines.append((section << 56) | (set_index << 48) | (LINE_LIMIT << 40) | (limit << 32))
    trace.close(section, full)


def shared_template(trace, section):
    """Twelve contexts of three sites read one template, then a second one,
    in random order. Each keeps its own copy in the sets the skewed index
    gives, and the second template forces victims in every set."""
    rng = trace.rng
    contexts = [0, 1, 2, 3, 4, 5, 6, 7, 9, 10, 13, 14]
    first = 0x5000 * TMPL_LINES
    second = 0x5010 * TMPL_LINES
    cache = Cache()
    trace.command(CMD_SECTION, arg=section)
    for base in (first, second, first):
        reads = [(ctx, base + k) for ctx in contexts for k in range(TMPL_LINES)]
        reads += [(int(rng.choice(contexts)), base + int(rng.integers(0, TMPL_LINES)))
                  for _ in range(200)]
        for count, index in enumerate(rng.permutation(len(reads))):
            ctx, line = reads[int(index)]
            cache.access(ctx, line)
            trace.read(ctx, line)
            if count % 256 == 255:
                trace.command(CMD_DRAIN)
    fills = sum(kind == EV_FILL for events in cache.events for kind, _, _ in events)
    assert fills > 2 * TMPL_LINES * len(contexts), "no line of the first template was evicted"
    trace.close(section, cache)


def mixed(trace, section):
    """Several contexts of three sites with a touch sequence in the middle."""
    rng = trace.rng
    contexts = [0, 1, 4, 9]
    sets = [int(x) for x in rng.choice(SETS, size=10, replace=False)]
    tags = [0x4000 + k for k in range(14)]
    cache = Cache()
    trace.command(CMD_SECTION, arg=section)

    def burst(count):
        for _ in range(count):
            ctx = int(rng.choice(contexts))
            line = line_in_set(int(rng.choice(tags)), int(rng.choice(sets)), ctx)
            cache.access(ctx, line)
            trace.read(ctx, line)

    burst(400)
    base = tags[3] << SET_BITS
    trace.command(CMD_TOUCH, ctx=1, addr=base)
    for k in range(TMPL_LINES):
        cache.access(1, base + k)
    burst(400)
    trace.close(section, cache)


LINE_OWN = 0
LINE_LIMIT = 2


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(out_dir, exist_ok=True)
    trace = Trace(np.random.default_rng(20240611))
    single_context(trace, 1)
    preemption(trace, 2, victim_ctx=1, intruder_ctx=2, shared=1)
    preemption(trace, 3, victim_ctx=1, intruder_ctx=2, shared=2)
    preemption(trace, 4, victim_ctx=0, intruder_ctx=6, shared=0)
    mixed(trace, 5)
    preemption_rehit(trace, 6, set_index=45)
    shared_template(trace, 7)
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
