"""The team's quasi-cyclic test codes and their decoding schedules."""

from dataclasses import dataclass, field
from itertools import permutations
from math import gcd

import numpy as np

CIRC = 360
N_NORMAL = 64800
N_SHORT = 16200
LDPC_P = 12
HAZARD_LIMIT = 1.087
MAX_LAYER_DEGREE = 32
MAX_CIRCULANTS = 1024
MAX_LAYERS = 135
ISSUE_WINDOW = 4

# information-group profiles: (groups, touch weights); a weight above 1 is a
# group that repeats in one layer (a weight-2 or weight-3 block)
NORMAL_CODES = {
    "1/4": (16200, [(15, (1,) * 12), (30, (1,) * 3)]),
    "1/3": (21600, [(20, (1,) * 12), (40, (1,) * 3)]),
    "2/5": (25920, [(24, (1,) * 12), (48, (1,) * 3)]),
    "1/2": (32400, [(36, (1,) * 8), (54, (1,) * 3)]),
    "3/5": (38880, [(36, (1,) * 12), (72, (1,) * 3)]),
    "2/3": (43200, [(12, (1,) * 13), (108, (1,) * 3)]),
    "3/4": (48600, [(15, (1,) * 12), (120, (1,) * 3)]),
    "4/5": (51840, [(18, (1,) * 11), (126, (1,) * 3)]),
    "5/6": (54000, [(15, (1,) * 13), (135, (1,) * 3)]),
    "8/9": (57600, [(20, (1,) * 4), (140, (1,) * 3)]),
    "9/10": (58320, [(18, (1,) * 4), (144, (1,) * 3)]),
}

# K = 14760 stands in for the short 9/10 code, because 14580 is not a whole
# number of 360-bit groups
SHORT_CODES = {
    "1/4": (3240, [(3, (2,) * 6), (6, (1,) * 3)]),
    "1/3": (5400, [(5, (2,) * 6), (10, (1,) * 3)]),
    "2/5": (6480, [(6, (2,) * 6), (12, (1,) * 3)]),
    "1/2": (7200, [(5, (3, 3, 2)), (15, (1,) * 3)]),
    "3/5": (9720, [(9, (2,) * 6), (18, (1,) * 3)]),
    "2/3": (10800, [(3, (3, 3, 3, 2, 2)), (27, (1,) * 3)]),
    "3/4": (11880, [(3, (3, 3, 3, 3)), (30, (1,) * 3)]),
    "4/5": (12600, [(5, (3, 3, 3, 2)), (30, (1,) * 3)]),
    "5/6": (13320, [(3, (3, 3, 3, 3)), (34, (1,) * 3)]),
    "8/9": (14400, [(40, (2, 1))]),
    "9/10": (14760, [(38, (2, 1)), (3, (1, 1))]),
}

# information-column degree profiles of the DVB-S2 normal codes, (groups, degree)
DVB_NORMAL_PROFILES = {
    "1/4": [(15, 12), (30, 3)],
    "1/3": [(20, 12), (40, 3)],
    "2/5": [(24, 12), (48, 3)],
    "1/2": [(36, 8), (54, 3)],
    "3/5": [(36, 12), (72, 3)],
    "2/3": [(12, 13), (108, 3)],
    "3/4": [(15, 12), (120, 3)],
    "4/5": [(18, 11), (126, 3)],
    "5/6": [(15, 13), (135, 3)],
    "8/9": [(20, 4), (140, 3)],
    "9/10": [(18, 4), (144, 3)],
}

# BCH error capability per rate
BCH_T_NORMAL = {
    "1/4": 12, "1/3": 12, "2/5": 12, "1/2": 12, "3/5": 12, "2/3": 12,
    "3/4": 10, "4/5": 10, "5/6": 10, "8/9": 8, "9/10": 8,
}
BCH_T_SHORT = 12
BCH_M_NORMAL = 16
BCH_M_SHORT = 14

MS_NORMALIZED = 0
MS_OFFSET = 1


@dataclass
class Code:
    name: str
    rate: str
    n: int
    k: int
    is_short: bool
    group: np.ndarray
    shift: np.ndarray
    last: np.ndarray
    staircase: np.ndarray
    repeat: np.ndarray
    t: int
    m: int
    ms_mode: int = MS_NORMALIZED
    ms_param: int = 6
    profile: list = field(default_factory=list)
    row_of_layer: np.ndarray = None
    # the descriptor rule a loaded list breaks (a table error), and the code
    # whose codewords are sent for it
    fault: str = ""
    source: object = None

    @property
    def q(self):
        return (self.n - self.k) // CIRC

    @property
    def k_groups(self):
        return self.k // CIRC

    @property
    def groups(self):
        return self.n // CIRC

    @property
    def n_bch(self):
        return self.k

    @property
    def k_bch(self):
        return self.k - self.m * self.t

    @property
    def circulants(self):
        return len(self.group)

    @property
    def layers(self):
        return int(self.last.sum())

    def layer_slices(self):
        ends = np.flatnonzero(self.last) + 1
        starts = np.concatenate(([0], ends[:-1]))
        return [slice(int(a), int(b)) for a, b in zip(starts, ends)]

    def layer_degrees(self):
        return np.array([s.stop - s.start for s in self.layer_slices()])

    def descriptor_words(self):
        return (
            (self.group.astype(np.int64) & 0xFF)
            | (self.shift.astype(np.int64) << 8)
            | (self.last.astype(np.int64) << 17)
            | (self.staircase.astype(np.int64) << 18)
            | (self.repeat.astype(np.int64) << 19)
        )

    def with_min_sum(self, mode, param):
        other = Code(**{**self.__dict__})
        other.ms_mode = mode
        other.ms_param = param
        return other

    def with_groups(self, groups):
        """The same list with the groups of some entries replaced, loaded as
        it stands, so that it may break a descriptor rule. Frames of it are
        sent as codewords of this code."""
        other = Code(**{**self.__dict__})
        other.group = self.group.copy()
        for entry, group in groups.items():
            other.group[int(entry)] = group
        other.fault = descriptor_fault(other)
        other.source = self
        return other


def _far_coprime(q):
    if q < 3:
        return 1
    best = 1
    for u in range(1, q):
        if gcd(u, q) == 1 and min(u, q - u) > min(best, q - best):
            best = u
    return best


def _spread_positions(q, touches, offset):
    count = len(touches)
    return [(offset + (j * q) // count) % q for j in range(count)]


def _pick_layers(rng, q, touches, load):
    best = None
    if q <= 8:
        # few layers: every placement is a candidate, because spacing cannot help
        candidates = [list(p) for p in permutations(range(q), len(touches))]
        candidates = [candidates[i] for i in rng.permutation(len(candidates))]
    else:
        candidates = [_spread_positions(q, touches, int(offset)) for offset in rng.permutation(q)]
    for positions in candidates:
        if len(set(positions)) < len(positions):
            continue
        trial = load.copy()
        for position, weight in zip(positions, touches):
            trial[position] += weight
        ordered = sorted(positions)
        gaps = [b - a for a, b in zip(ordered, ordered[1:])] + [ordered[0] + q - ordered[-1]]
        score = (trial.max(), -min(gaps), float(np.var(trial)))
        if best is None or score < best[0]:
            best = (score, positions)
    if best is None:
        raise ValueError("no layer choice for a group of %d touches in %d layers" % (len(touches), q))
    return best[1]


def _pick_shifts(rng, layer_edges, weight, layers):
    """Draw the shifts of one new group, avoiding length-4 cycles."""
    chosen = {}
    for layer in layers:
        taken = []
        for _ in range(weight[layer]):
            for attempt in range(2000):
                shift = int(rng.integers(CIRC))
                bad = shift in taken or any((shift - s) % CIRC == 180 for s in taken)
                # give up on cycle avoidance late, so that a crowded pair of
                # layers still gets a shift
                if not bad and attempt < 1500:
                    for other_layer, other_shifts in chosen.items():
                        forbidden = _forbidden_differences(layer_edges, layer, other_layer)
                        for other in other_shifts:
                            if (shift - other) % CIRC in forbidden:
                                bad = True
                                break
                        if bad:
                            break
                if not bad:
                    break
            taken.append(shift)
        chosen[layer] = taken
    return chosen


def _forbidden_differences(layer_edges, layer_a, layer_b):
    key = (layer_a, layer_b)
    cache = layer_edges.setdefault("_cache", {})
    if key in cache:
        return cache[key]
    by_group_a = layer_edges.get(layer_a, {})
    by_group_b = layer_edges.get(layer_b, {})
    diffs = set()
    for group, shifts_a in by_group_a.items():
        shifts_b = by_group_b.get(group)
        if not shifts_b:
            continue
        for sa in shifts_a:
            for sb in shifts_b:
                diffs.add((sa - sb) % CIRC)
    cache[key] = diffs
    return diffs


def _record(layer_edges, group, chosen):
    layer_edges.pop("_cache", None)
    for layer, shifts in chosen.items():
        layer_edges.setdefault(layer, {}).setdefault(group, []).extend(shifts)


def _descriptor_arrays(layers):
    """Descriptor fields of layers of (group, shift, staircase) entries, in
    decoding order, with the last-in-layer and repeat flags."""
    group, shift, last, stair, repeat = [], [], [], [], []
    for layer in layers:
        previous = None
        for index, (entry_group, entry_shift, entry_stair) in enumerate(layer):
            group.append(entry_group)
            shift.append(entry_shift)
            last.append(index == len(layer) - 1)
            stair.append(entry_stair)
            repeat.append(entry_group == previous)
            previous = entry_group
    return dict(
        group=np.array(group, dtype=np.int32),
        shift=np.array(shift, dtype=np.int32),
        last=np.array(last, dtype=bool),
        staircase=np.array(stair, dtype=bool),
        repeat=np.array(repeat, dtype=bool),
    )


def build_code(rate, is_short, seed=None):
    """Build one code in canonical form and order it for the decoder."""
    n = N_SHORT if is_short else N_NORMAL
    table = SHORT_CODES if is_short else NORMAL_CODES
    k, profile = table[rate]
    q = (n - k) // CIRC
    k_groups = k // CIRC
    if seed is None:
        seed = 1000 * (1 if is_short else 0) + sum(ord(c) for c in rate) * 7 + k
    rng = np.random.default_rng(seed)

    # decoding position of each canonical row group, so that the two layers
    # that share a parity group sit far apart in the schedule
    step = _far_coprime(q)
    position_of_row = np.array([(j * step) % q for j in range(q)])
    row_of_position = np.argsort(position_of_row)

    # parity groups (staircase) in positions
    layer_edges = {}
    entries = {p: [] for p in range(q)}
    for j in range(q):
        group = k_groups + j
        here = int(position_of_row[j])
        entries[here].append((group, 0, False))
        layer_edges.setdefault(here, {}).setdefault(group, []).append(0)
        if j + 1 < q:
            there = int(position_of_row[j + 1])
            entries[there].append((group, 0, False))
            layer_edges.setdefault(there, {}).setdefault(group, []).append(0)
        else:
            there = int(position_of_row[0])
            entries[there].append((group, CIRC - 1, True))
            layer_edges.setdefault(there, {}).setdefault(group, []).append(CIRC - 1)

    # information groups, heaviest first
    load = np.zeros(q, dtype=int)
    kinds = []
    for count, touches in profile:
        kinds.extend([tuple(touches)] * count)
    if len(kinds) != k_groups:
        raise ValueError("profile of %s %s covers %d of %d groups" % ("short" if is_short else "normal", rate, len(kinds), k_groups))
    order = sorted(range(k_groups), key=lambda g: (-sum(kinds[g]), g))
    for group in order:
        touches = kinds[group]
        positions = _pick_layers(rng, q, touches, load)
        weight = {}
        for position, w in zip(positions, touches):
            load[position] += w
            weight[position] = w
        chosen = _pick_shifts(rng, layer_edges, weight, positions)
        _record(layer_edges, group, chosen)
        for position in positions:
            for shift in chosen[position]:
                entries[position].append((group, shift, False))

    layers = [entries[p] for p in range(q)]
    ordered = schedule_layers(layers)

    # offset min-sum did better on the low-rate short codes, normalized on the rest
    offset = is_short and rate not in ("8/9", "9/10")

    code = Code(
        name="%s_%s" % ("short" if is_short else "normal", rate.replace("/", "_")),
        rate=rate,
        n=n,
        k=k,
        is_short=is_short,
        **_descriptor_arrays(ordered),
        t=BCH_T_SHORT if is_short else BCH_T_NORMAL[rate],
        m=BCH_M_SHORT if is_short else BCH_M_NORMAL,
        ms_mode=MS_OFFSET if offset else MS_NORMALIZED,
        ms_param=1 if offset else 7,
        profile=profile,
        row_of_layer=row_of_position,
    )
    check_code(code)
    return code


def listed_code(spec):
    """A code of a case's own, from its descriptor list.

    spec gives name, length (short or normal), k_groups, t (BCH errors),
    optional ms_mode and ms_param, and layers: one list a layer in decoding
    order, each entry [group, shift] or [group, shift, 1] for the staircase
    entry. rows gives the check row group of each layer (natural order when
    absent). The parity groups must form the staircase that the encoder
    accumulates, so that every frame sent is a codeword.
    """
    is_short = spec.get("length", "normal") == "short"
    n = N_SHORT if is_short else N_NORMAL
    k_groups = spec["k_groups"]
    layers = spec["layers"]
    q = n // CIRC - k_groups
    rows = np.array(spec.get("rows", range(len(layers))), dtype=int)
    if len(layers) != q or sorted(rows.tolist()) != list(range(q)):
        raise ValueError("%s: %d layers for %d check row groups" % (spec["name"], len(layers), q))

    descriptors = [[(int(e[0]), int(e[1]), len(e) > 2 and bool(e[2])) for e in layer] for layer in layers]
    for layer, row in zip(descriptors, rows):
        # row j holds parity groups K + j - 1 and K + j at shift 0, and row 0
        # closes the staircase with the last parity group at shift 359
        parity = sorted(entry for entry in layer if entry[0] >= k_groups)
        if row == 0:
            expected = sorted([(k_groups, 0, False), (k_groups + q - 1, CIRC - 1, True)])
        else:
            expected = [(k_groups + row - 1, 0, False), (k_groups + row, 0, False)]
        if parity != expected:
            raise ValueError("%s: row %d is not on the staircase" % (spec["name"], row))

    code = Code(
        name=spec["name"],
        rate="listed",
        n=n,
        k=CIRC * k_groups,
        is_short=is_short,
        **_descriptor_arrays(descriptors),
        t=spec.get("t", BCH_T_SHORT),
        m=BCH_M_SHORT if is_short else BCH_M_NORMAL,
        ms_mode=spec.get("ms_mode", MS_NORMALIZED),
        ms_param=spec.get("ms_param", 7),
        row_of_layer=rows,
    )
    check_code(code)
    return code


def layer_writes(issued, t_last, last_write, quarters=1):
    """Write-back of one layer under the run rule.

    issued lists the layer's groups in issue order. The layer's writes are
    one run of d circulants (4d quarter-circulant cycles in the small build)
    that starts in cycle max(t_last + P + 1, last_write + 1). Returns the
    cycle of each circulant's last write, in issue order, and the run's last
    cycle.
    """
    start = max(t_last + LDPC_P + 1, last_write + 1)
    done = [start + quarters * position + quarters - 1 for position in range(len(issued))]
    return done, start + quarters * len(issued) - 1


def _runs(layer):
    """Group a layer's entries into runs of one group (repeats stay together)."""
    runs = {}
    for group, shift, stair in layer:
        runs.setdefault(group, []).append((group, shift, stair))
    return list(runs.values())


def schedule_layers(layers, rounds=3):
    """Order the circulants of each layer with a list scheduler.

    The scheduler issues, in each cycle, the ready run whose group is needed
    again soonest, and stalls when nothing is ready. The order of the last
    round is kept, because the first rounds start from an empty pipeline.
    """
    q = len(layers)
    runs = [_runs(layer) for layer in layers]
    touches = {}
    for position, layer_runs in enumerate(runs):
        for run in layer_runs:
            touches.setdefault(run[0][0], []).append(position)

    def next_use(group, position):
        later = [p for p in touches[group] if p > position]
        return (later[0] - position) if later else (touches[group][0] + q - position)

    ready_at = {}
    cycle = 0
    last_write = -1
    chosen = None
    for _ in range(rounds):
        chosen = []
        for position in range(q):
            pending = list(runs[position])
            issued = []
            while pending:
                ready = [r for r in pending if ready_at.get(r[0][0], -1) <= cycle]
                if not ready:
                    cycle += 1
                    continue
                run = min(ready, key=lambda r: (next_use(r[0][0], position), -len(r)))
                pending.remove(run)
                for _ in run:
                    issued.append((run[0][0], cycle))
                    cycle += 1
            done, last_write = layer_writes([g for g, _ in issued], issued[-1][1], last_write)
            for (group, _), write in zip(issued, done):
                ready_at[group] = write + 1
            order = []
            seen = set()
            for group, _ in issued:
                if group not in seen:
                    seen.add(group)
                    order.extend([r for r in runs[position] if r[0][0] == group][0])
            chosen.append(order)
    return chosen


def descriptor_fault(code):
    """The first table error of a descriptor list (doc/interface.rst, Errors),
    or an empty string."""
    if not 1 <= code.circulants <= MAX_CIRCULANTS:
        return "DESC_COUNT outside 1 to %d" % MAX_CIRCULANTS
    if code.layers > MAX_LAYERS:
        return "more than %d layers" % MAX_LAYERS
    if not code.last[-1]:
        return "final entry without LAST_IN_LAYER"
    if np.any(code.group >= code.groups):
        return "group at or above N / 360"
    if np.any(code.shift >= CIRC):
        return "shift above 359"
    if code.layer_degrees().max() > MAX_LAYER_DEGREE:
        return "layer degree above %d" % MAX_LAYER_DEGREE
    for s in code.layer_slices():
        groups = code.group[s]
        seen = set()
        for i, g in enumerate(groups):
            if code.repeat[s.start + i]:
                if i == 0 or groups[i - 1] != g:
                    return "repeat flag on a different group"
            elif g in seen:
                return "non-adjacent repeat of group %d" % g
            seen.add(int(g))
        if max(np.unique(groups, return_counts=True)[1]) > 4:
            return "a group more than four times in a layer"
    return ""


def check_code(code):
    """Check the descriptor rules of the specification."""
    fault = descriptor_fault(code)
    if fault:
        raise ValueError("%s: %s" % (code.name, fault))


def group_touches(code):
    """Per group, the list of (layer, occurrences) in decoding order."""
    touches = {}
    for layer, s in enumerate(code.layer_slices()):
        for g in code.group[s]:
            runs = touches.setdefault(int(g), [])
            if runs and runs[-1][0] == layer:
                runs[-1][1] += 1
            else:
                runs.append([layer, 1])
    return touches


def hazard_bound(code):
    """Worst group's issue-slot demand against the iteration's circulant count.

    Each touch of a group costs its occurrences plus P + max(d_prev, d) cycles
    before the group can be read again. The ratio must stay within 1.087 for
    the 8% hazard share to be reachable.
    """
    degrees = code.layer_degrees()
    worst = 0.0
    worst_group = -1
    for g, runs in group_touches(code).items():
        demand = 0
        for layer, count in runs:
            d_prev = degrees[layer - 1]
            demand += count + LDPC_P + max(d_prev, degrees[layer])
        ratio = demand / code.circulants
        if ratio > worst:
            worst, worst_group = ratio, g
    return worst, worst_group


def simple_bound(profile_degrees, circulants, degree):
    """The dv * (P + d + 1) form for a profile of uniform layer degree."""
    return max(dv for _, dv in profile_degrees) * (LDPC_P + degree + 1) / circulants


def simulate_schedule(code, iterations=4, window=ISSUE_WINDOW, quarters=1):
    """Cycle estimate of the issue schedule.

    A circulant issues from a window of the oldest runs of its layer when no
    write to its group is outstanding, taking one cycle in the large build
    and four quarter-circulant cycles in the small build (quarters=4). Write
    back follows the run rule of layer_writes. Returns (cycles, stall
    cycles) of the last iteration.
    """
    slices = code.layer_slices()
    written_at = {}
    cycle = 0
    last_write = -1
    start = stalls = 0
    for _ in range(iterations):
        start = cycle
        stalls = 0
        for s in slices:
            runs = []
            for i in range(s.start, s.stop):
                if code.repeat[i]:
                    runs[-1].append(i)
                else:
                    runs.append([i])
            issued = []
            pending = runs
            while pending:
                pick = None
                for run in pending[:window]:
                    if written_at.get(int(code.group[run[0]]), -1) < cycle:
                        pick = run
                        break
                if pick is None:
                    cycle += 1
                    stalls += 1
                    continue
                pending = [r for r in pending if r is not pick]
                for i in pick:
                    issued.append((int(code.group[i]), cycle))
                    cycle += quarters
            done, last_write = layer_writes([g for g, _ in issued], issued[-1][1], last_write, quarters)
            for (group, _), write in zip(issued, done):
                written_at[group] = max(written_at.get(group, -1), write)
    return cycle - start, stalls


def hazard_share(code, quarters=1):
    """Predicted share of issue cycles lost to hazard stalls."""
    cycles, stalls = simulate_schedule(code, quarters=quarters)
    return stalls / cycles


def profile_text(profile):
    parts = []
    for count, touches in profile:
        degree = sum(touches)
        blocks = "".join(str(w) for w in touches) if max(touches) > 1 else ""
        parts.append("%d x %d%s" % (count, degree, (" (" + "+".join(str(w) for w in touches) + ")") if blocks else ""))
    return ", ".join(parts)


_CACHE = {}


def get_code(name):
    """Codes by name, such as normal_1_2 or short_9_10, built once."""
    if name not in _CACHE:
        kind, rate = name.split("_", 1)
        _CACHE[name] = build_code(rate.replace("_", "/"), kind == "short")
    return _CACHE[name]


def all_code_names():
    names = ["normal_" + r.replace("/", "_") for r in NORMAL_CODES]
    names += ["short_" + r.replace("/", "_") for r in SHORT_CODES]
    return names
