"""Soft engine algorithm model, bit-exact to the planned hardware."""

from dataclasses import dataclass, field

import numpy as np

PRIM = 0x11D
ORDER = 255
LANES = 32
ROW_SYMBOLS = 8
REL_MAX = 15
ACCEPT_FORNEY = 0
ACCEPT_ALWAYS = 0x1FFF
EXT_POSITION = 255

# Step kinds of the script
SHIFT = 0
FORCE = 1

# Register sets of the two polynomials
SET_A = 0
SET_B = 1


# ---------------------------------------------------------------- field

def _build_tables():
    exp = [0] * (2 * ORDER + 1)
    log = [0] * (ORDER + 1)
    value = 1
    for power in range(ORDER):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= PRIM
    for power in range(ORDER, 2 * ORDER + 1):
        exp[power] = exp[power - ORDER]
    return exp, log


EXP, LOG = _build_tables()
EXP_ARRAY = np.array(EXP, dtype=np.int64)
LOG_ARRAY = np.array(LOG, dtype=np.int64)


def mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def inv(a):
    if a == 0:
        raise ZeroDivisionError("inverse of zero")
    return EXP[(ORDER - LOG[a]) % ORDER]


def div(a, b):
    return mul(a, inv(b))


def alpha_pow(exponent):
    return EXP[exponent % ORDER]


def vmul(a, b):
    """Lane-wise product of two vectors, or of a vector and a scalar."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    product = EXP_ARRAY[LOG_ARRAY[a] + LOG_ARRAY[b]]
    return np.where((a == 0) | (b == 0), 0, product)


# Partial products P[j] of (1 + alpha^m) for m = 1..j, and their inverses
PARTIAL = [1] * ORDER
for _index in range(1, ORDER):
    PARTIAL[_index] = mul(PARTIAL[_index - 1], 1 ^ alpha_pow(_index))
PARTIAL_INV = [inv(value) for value in PARTIAL]


# ---------------------------------------------------------------- code

@dataclass(frozen=True)
class Code:
    n: int
    check: int
    first_root: int = 0
    punct: int = 0
    accept: int = ACCEPT_FORNEY

    @property
    def ext(self):
        return int(self.n == 256)

    @property
    def k(self):
        return self.n - self.check

    @property
    def cyclic_len(self):
        return min(self.n, ORDER)

    def held(self):
        return [self.k + i for i in range(self.check) if (self.punct >> i) & 1]

    def location(self, position):
        """Evaluation-form location z_t, zero for the extension symbol."""
        if self.ext and position == EXT_POSITION:
            return 0
        return alpha_pow(-(self.cyclic_len - 1 - position))

    def value_scale(self, position):
        """z_t^(b+d-2), the reciprocal of the dual column multiplier, 1 for the extension."""
        if self.ext and position == EXT_POSITION:
            return 1
        return alpha_pow(-(self.cyclic_len - 1 - position) * (self.first_root + self.check - 1))

    def accept_limit(self):
        if self.accept == ACCEPT_FORNEY:
            return REL_MAX * (self.check + 1)
        return self.accept

    def describe(self):
        text = f"RS({self.n},{self.k}) b={self.first_root}"
        if self.punct:
            text += f" punct={self.punct:#x}"
        return text


def column_multiplier(code, position):
    """Column multiplier v_t of the generalized RS form c_t = v_t C(z_t), deg C < k."""
    if code.ext:
        if position == EXT_POSITION:
            return 1
        return alpha_pow(-(ORDER - 1 - position) * (code.first_root + code.check - 1))
    n = code.n
    exponent = -((n - 1 - position) * (code.first_root + code.check) + (n + ORDER - 1) * (ORDER - n) // 2)
    return mul(alpha_pow(exponent), mul(PARTIAL[ORDER - n + position], PARTIAL_INV[position]))


def syndromes(code, word):
    """S_j = r(alpha^(b+j)), with the extension symbol added to the last one only."""
    values = []
    for j in range(code.check):
        point = alpha_pow(code.first_root + j)
        acc = 0
        for symbol in word[:code.cyclic_len]:
            acc = mul(acc, point) ^ symbol
        values.append(acc)
    if code.ext:
        values[-1] ^= word[EXT_POSITION]
    return values


# ---------------------------------------------------------------- order

def newton_order(code, rel):
    """Received positions most reliable first, ties by position, then the held-back ones."""
    held = set(code.held())
    received = [t for t in range(code.n) if t not in held]
    return sorted(received, key=lambda t: (-rel[t], t)) + sorted(held)


def tail_positions(code, rel):
    return newton_order(code, rel)[code.k:]


def last_attempt(code):
    """Largest m, the number of tail places used as key equations."""
    room = code.check - len(code.held())
    return room - (room % 2)


# ---------------------------------------------------------------- erasure decoder

@dataclass
class Start:
    """Starting values of the tail from bth_newt."""
    tail: list
    locations: np.ndarray
    locator: list
    sigma: np.ndarray
    derivative: np.ndarray


def erasure_decoder(code, synd, tail):
    """Time-domain syndromes sigma_j = sum_i S_(d-2-i) [x^i] T(x)/(x - tau_j) on 32 lanes."""
    check = code.check
    locations = np.zeros(LANES, dtype=np.int64)
    for lane, position in enumerate(tail):
        locations[lane] = code.location(position)

    # Build T(x) = prod (x - tau_l), one factor per cycle
    locator = [1] + [0] * check
    for lane in range(check):
        tau = int(locations[lane])
        shifted = [0] + locator[:-1]
        locator = [shifted[i] ^ mul(tau, locator[i]) for i in range(check + 1)]

    # Divide T by (x - tau_j) on every lane, top coefficient first
    quotient = np.zeros(LANES, dtype=np.int64)
    sigma = np.zeros(LANES, dtype=np.int64)
    derivative = np.zeros(LANES, dtype=np.int64)
    for i in range(check - 1, -1, -1):
        quotient = vmul(quotient, locations) ^ locator[i + 1]
        sigma ^= vmul(quotient, synd[check - 1 - i])
        derivative = vmul(derivative, locations) ^ quotient

    active = np.arange(LANES) < check
    return Start(list(tail), locations, locator, np.where(active, sigma, 0), np.where(active, derivative, 0))


def held_values(code, start):
    """Re-encoded values of the held-back tail positions, as a resume needs them."""
    held = set(code.held())
    values = {}
    for lane, position in enumerate(start.tail):
        if position in held:
            values[position] = div(mul(int(start.sigma[lane]), code.value_scale(position)),
                                   int(start.derivative[lane]))
    return values


# ---------------------------------------------------------------- step script

@dataclass(frozen=True)
class Step:
    kind: int
    target: int
    point: int
    location: int
    a: int = 0
    b: int = 0

    def encode(self):
        """31-bit script word: kind, target, point, location, a, b."""
        return (self.kind << 30 | self.target << 29 | self.point << 24 | self.location << 16
                | self.a << 8 | self.b)

    @staticmethod
    def decode(word):
        return Step((word >> 30) & 1, (word >> 29) & 1, (word >> 24) & 0x1F, (word >> 16) & 0xFF,
                    (word >> 8) & 0xFF, word & 0xFF)


@dataclass(frozen=True)
class Checkpoint:
    m: int
    steps: int
    low: int
    order: int

    @property
    def has_locator(self):
        return self.order % 2 == 0

    @property
    def degree(self):
        return self.order // 2


class Lanes:
    """Values of both polynomials at a set of points, one point per lane."""

    def __init__(self, points, first, second):
        self.points = np.asarray(points, dtype=np.int64)
        self.sets = [[np.array(v, dtype=np.int64) for v in first], [np.array(v, dtype=np.int64) for v in second]]

    def apply(self, step):
        target = self.sets[step.target]
        other = self.sets[1 - step.target]
        if step.kind == SHIFT:
            factor = self.points ^ step.location
            # Values and derivatives alternate, so (x - tau) f gives f + (x - tau) f' for each pair
            for index in range(0, len(target), 2):
                value = target[index]
                target[index] = vmul(factor, value)
                if index + 1 < len(target):
                    target[index + 1] = value ^ vmul(factor, target[index + 1])
        else:
            for index in range(len(target)):
                target[index] = vmul(target[index], step.a) ^ vmul(other[index], step.b)

    def snapshot(self, which):
        return [value.copy() for value in self.sets[which]]

    def copy(self):
        return Lanes(self.points, self.snapshot(SET_A), self.snapshot(SET_B))

    def permute(self, source):
        """Lane i takes the values and point of lane source[i]."""
        self.points = self.points[source]
        self.sets = [[value[source] for value in values] for values in self.sets]


# Tail lanes hold (locator, derivative, discrepancy, its derivative); body lanes (locator, derivative, K)
TAIL_LAMBDA = 0
TAIL_DLAMBDA = 1
TAIL_DELTA = 2
TAIL_DDELTA = 3
BODY_LAMBDA = 0
BODY_DLAMBDA = 1
BODY_K = 2


def tail_lanes(start):
    zeros = np.zeros(LANES, dtype=np.int64)
    ones = np.ones(LANES, dtype=np.int64)
    active = np.arange(LANES) < len(start.tail)
    first = [np.where(active, ones, 0), zeros, start.sigma.copy(), zeros]
    second = [zeros, zeros, np.where(active, ones, 0), zeros]
    return Lanes(start.locations, first, second)


@dataclass
class TailState:
    """Tail row registers and control that a context saves between passes."""
    lanes: Lanes
    low: int = SET_A
    order: list = field(default_factory=lambda: [0, 1])
    high_point: int = 0
    next_m: int = 0

    def copy(self):
        return TailState(self.lanes.copy(), self.low, list(self.order), self.high_point, self.next_m)


@dataclass
class TailRun:
    script: list
    checkpoints: list
    values: dict = field(default_factory=dict)
    cycles: int = 0
    state: TailState = None


def advance_tail(state, locations, limit, run):
    """Take steps from a saved tail row until every attempt up to limit is closed."""
    lanes = state.lanes
    order = state.order
    while True:
        low = state.low
        high = 1 - low

        # Search the low polynomial's first nonzero discrepancy
        delta = lanes.sets[low][TAIL_DELTA]
        nonzero = np.nonzero(delta[:limit])[0]
        point = int(nonzero[0]) if len(nonzero) else limit

        # Close every attempt whose key equations the low polynomial now meets
        while state.next_m <= limit and state.next_m <= point:
            run.checkpoints.append(Checkpoint(state.next_m, len(run.script), low, order[low]))
            run.values[state.next_m] = lanes.snapshot(low)
            state.next_m += 2
        if point >= limit:
            return run

        # Bring the high polynomial up to the same point
        if state.high_point < point:
            if lanes.sets[high][TAIL_DELTA][state.high_point] == 0:
                raise AssertionError("high polynomial has a zero discrepancy behind the low one")
            step = Step(SHIFT, high, state.high_point, int(locations[state.high_point]))
            lanes.apply(step)
            run.script.append(step)
            order[high] += 2
            state.high_point += 1
            continue

        # Force the high discrepancy to zero, then shift the low polynomial past the point
        low_delta = int(delta[point])
        high_delta = int(lanes.sets[high][TAIL_DELTA][point])
        if high_delta:
            step = Step(FORCE, high, point, int(locations[point]), low_delta, high_delta)
            lanes.apply(step)
            run.script.append(step)
        step = Step(SHIFT, low, point, int(locations[point]))
        lanes.apply(step)
        run.script.append(step)
        order[low] += 2
        state.high_point = point + 1
        if order[low] > order[high]:
            state.low = high


def tail_row(code, start):
    """Modified Berlekamp-Massey on the tail row, every decision taken here at one step per cycle."""
    state = TailState(tail_lanes(start))
    run = advance_tail(state, start.locations, last_attempt(code), TailRun([], []))
    run.state = state
    return run


def replay_tail(start, script, checkpoint):
    """Final replay from the saved starting row up to one checkpoint."""
    lanes = tail_lanes(start)
    for step in script[:checkpoint.steps]:
        lanes.apply(step)
    return lanes.snapshot(checkpoint.low)


# ---------------------------------------------------------------- body rows

def body_points(code):
    points = np.zeros(LANES * 8, dtype=np.int64)
    for position in range(code.n):
        points[position] = code.location(position)
    return points


def body_rows(code, script, checkpoints):
    """Replay the script on every body row and collect the low polynomial at each checkpoint."""
    rows = (code.n + LANES - 1) // LANES
    points = body_points(code)
    results = {c.m: [] for c in checkpoints}
    for row in range(rows):
        lanes_points = points[row * LANES:(row + 1) * LANES]
        zeros = np.zeros(LANES, dtype=np.int64)
        ones = np.ones(LANES, dtype=np.int64)
        lanes = Lanes(lanes_points, [ones, zeros, zeros], [zeros, zeros, ones])
        done = 0
        for checkpoint in checkpoints:
            for step in script[done:checkpoint.steps]:
                lanes.apply(step)
            done = checkpoint.steps
            results[checkpoint.m].append(lanes.snapshot(checkpoint.low))
    return {m: [np.concatenate([row[i] for row in parts]) for i in range(3)] for m, parts in results.items()}


def body_beats(code, tail, checkpoints, body):
    """Body beats as bth_gmd sends them: row by row, one per checkpoint, with the head roots.

    Yields (row, checkpoint, roots, values), roots a 32-bit lane mask of the head lanes whose
    locator value is zero when the attempt has a locator, values the locator, its derivative
    and K of the row's lanes.
    """
    tail_set = set(tail)
    rows = (code.n + LANES - 1) // LANES
    for row in range(rows):
        lanes = range(row * LANES, (row + 1) * LANES)
        for checkpoint in checkpoints:
            values = body[checkpoint.m]
            roots = 0
            for lane, t in enumerate(lanes):
                head = t < code.n and t not in tail_set
                if head and checkpoint.has_locator and values[BODY_LAMBDA][t] == 0:
                    roots |= 1 << lane
            yield row, checkpoint, roots, [[values[i][t] for t in lanes] for i in range(3)]


# ---------------------------------------------------------------- candidates

@dataclass
class Candidate:
    m: int
    erasures: int
    valid: bool
    reason: str = ""
    degree: int = 0
    errors: dict = field(default_factory=dict)
    erased_values: dict = field(default_factory=dict)
    word: list = None
    gd: int = 0


def tail_product(start, point):
    """T(z), the product over the tail of (z - tau_l), by Horner on the coefficients of T."""
    value = 0
    for coefficient in reversed(start.locator):
        value = mul(value, point) ^ coefficient
    return value


def generalized_distance(code, candidate_word, word, rel):
    held = set(code.held())
    total = 0
    for t in range(code.n):
        if t in held:
            total += REL_MAX
        elif candidate_word[t] == word[t]:
            total += REL_MAX - rel[t]
        else:
            total += REL_MAX + rel[t]
    return total


def make_candidate(code, word, rel, start, checkpoint, tail_values, body_values):
    check = code.check
    m = checkpoint.m
    erasures = check - m
    if not checkpoint.has_locator:
        return Candidate(m, erasures, False, "no locator of degree m/2 or less")
    degree = checkpoint.degree
    tail_set = set(start.tail)

    # Count the roots among the non-erased positions
    tail_roots = [lane for lane in range(m) if tail_values[TAIL_LAMBDA][lane] == 0]
    head_roots = [t for t in range(code.n) if t not in tail_set and body_values[BODY_LAMBDA][t] == 0]
    if len(tail_roots) + len(head_roots) != degree:
        return Candidate(m, erasures, False, f"{len(tail_roots) + len(head_roots)} roots for degree {degree}",
                         degree)

    errors = {}
    erased_values = {}

    # Head errors from K and the locator derivative
    for t in head_roots:
        point = code.location(t)
        derivative = int(body_values[BODY_DLAMBDA][t])
        if derivative == 0:
            raise AssertionError("repeated head root with a full root count")
        numerator = mul(int(body_values[BODY_K][t]), code.value_scale(t))
        errors[t] = div(numerator, mul(tail_product(start, point), derivative))

    # Tail errors from the discrepancy derivative
    for lane in tail_roots:
        t = start.tail[lane]
        derivative = int(tail_values[TAIL_DLAMBDA][lane])
        if derivative == 0:
            raise AssertionError("repeated tail root with a full root count")
        numerator = mul(int(tail_values[TAIL_DDELTA][lane]), code.value_scale(t))
        errors[t] = div(numerator, mul(int(start.derivative[lane]), derivative))

    # Erasure values from the discrepancy
    for lane in range(m, check):
        t = start.tail[lane]
        locator = int(tail_values[TAIL_LAMBDA][lane])
        if locator == 0:
            raise AssertionError("root at an erased position with a full root count")
        numerator = mul(int(tail_values[TAIL_DELTA][lane]), code.value_scale(t))
        erased_values[t] = div(numerator, mul(int(start.derivative[lane]), locator))

    corrected = list(word)
    for t, value in list(errors.items()) + list(erased_values.items()):
        corrected[t] ^= value
    if any(syndromes(code, corrected)):
        return Candidate(m, erasures, False, "corrected word fails the syndrome check", degree)
    candidate = Candidate(m, erasures, True, "", degree, errors, erased_values, corrected)
    candidate.gd = generalized_distance(code, corrected, word, rel)
    return candidate


# ---------------------------------------------------------------- decision

@dataclass
class Decision:
    accepted: bool
    candidate: Candidate = None


def decide(code, candidates):
    """Lowest distance among accepted candidates, ties to the larger m, the d-1 attempt only as a fallback."""
    limit = code.accept_limit()

    def accepted(candidate):
        return candidate.valid and (code.accept == ACCEPT_ALWAYS or candidate.gd < limit)

    checked = [c for c in candidates if c.erasures < code.check and accepted(c)]
    if checked:
        return Decision(True, min(checked, key=lambda c: (c.gd, -c.m)))
    fallback = [c for c in candidates if c.erasures == code.check and accepted(c)]
    if fallback:
        return Decision(True, fallback[0])
    return Decision(False)


# ---------------------------------------------------------------- pass

@dataclass
class Pass:
    code: Code
    start: Start
    tail: TailRun
    body: dict
    candidates: list
    decision: Decision
    cycles: dict


def soft_pass(code, word, rel):
    """One soft pass over a received word (held-back positions as 0)."""
    return soft_pass_ordered(code, word, rel, newton_order(code, rel))


def soft_pass_ordered(code, word, rel, order):
    """One soft pass with the Newton order given, as a resume defines it."""
    synd = syndromes(code, word)
    tail = list(order[code.k:])
    start = erasure_decoder(code, synd, tail)
    run = tail_row(code, start)
    body = body_rows(code, run.script, run.checkpoints)
    candidates = [make_candidate(code, word, rel, start, c, run.values[c.m], body[c.m]) for c in run.checkpoints]
    decision = decide(code, candidates)
    result = Pass(code, start, run, body, candidates, decision, {})
    result.cycles = schedule(result)
    return result


# ---------------------------------------------------------------- schedule

# Fixed latencies of the planned schedule, in cycles
SORT_OVERHEAD = 7
NEWT_OVERHEAD = 4
TAIL_OVERHEAD = 3
ROW_CHANGE = 1
BODY_OVERHEAD = 3
VALUE_OVERHEAD = 6
CHECK_OVERHEAD = 3


def schedule(result):
    """Cycles of each stage of the pass as the hardware plan runs it."""
    code = result.code
    check = code.check
    steps = len(result.tail.script)
    rows = (code.n + LANES - 1) // LANES
    cycles = {}
    cycles["sort"] = 2 * ((code.n + ROW_SYMBOLS - 1) // ROW_SYMBOLS) + SORT_OVERHEAD
    cycles["erasure decoder"] = 2 * check + NEWT_OVERHEAD
    cycles["tail row"] = steps + TAIL_OVERHEAD
    cycles["body rows"] = rows * ((steps + 1) // 2 + ROW_CHANGE) + BODY_OVERHEAD

    # Replay at two steps per cycle, tail products of the head roots on one lane each, one correction a cycle
    chosen = result.decision.candidate
    if chosen is None:
        cycles["replay and check"] = 0
    else:
        replay = (result.tail.checkpoints[chosen.m // 2].steps + 1) // 2
        head_roots = [t for t in chosen.errors if t not in set(result.start.tail)]
        values = (check if head_roots else 0) + VALUE_OVERHEAD
        corrections = len(chosen.errors) + len(chosen.erased_values)
        cycles["replay and check"] = replay + values + corrections + CHECK_OVERHEAD
    cycles["total"] = sum(cycles.values())
    return cycles


# ---------------------------------------------------------------- resume

# Extra latencies of a resume, in cycles
CONTEXT_VECTORS = 12
CONTEXT_OVERHEAD = 3
UPDATE_OVERHEAD = 2
STATE_ACCESSES = 12


def body_start():
    """Body lanes of a first pass, set A at (1, 0, 0) and set B at (0, 0, 1)."""
    zeros = np.zeros(LANES * 8, dtype=np.int64)
    ones = np.ones(LANES * 8, dtype=np.int64)
    return [[ones, zeros, zeros.copy()], [zeros.copy(), zeros.copy(), ones.copy()]]


def advance_body(code, sets, script, first, checkpoints):
    """Apply script[first:] to every body row from saved values, with the low set at each checkpoint."""
    rows = (code.n + LANES - 1) // LANES
    points = body_points(code)
    results = {c.m: [] for c in checkpoints}
    end = [[value.copy() for value in values] for values in sets]
    for row in range(rows):
        span = slice(row * LANES, (row + 1) * LANES)
        lanes = Lanes(points[span], [v[span] for v in sets[SET_A]], [v[span] for v in sets[SET_B]])
        done = first
        for checkpoint in checkpoints:
            for step in script[done:checkpoint.steps]:
                lanes.apply(step)
            done = checkpoint.steps
            results[checkpoint.m].append(lanes.snapshot(checkpoint.low))
        for step in script[done:]:
            lanes.apply(step)

        # Store the row back to the context
        for which in (SET_A, SET_B):
            for index in range(3):
                end[which][index][span] = lanes.sets[which][index]
    values = {m: [np.concatenate([row[i] for row in parts]) for i in range(3)] for m, parts in results.items()}
    return values, end


@dataclass
class Parked:
    """What a context holds while it waits for held-back check symbols."""
    code: Code
    word: list
    rel: list
    start: Start
    tail: TailState
    script: list
    checkpoints: list
    body: list
    scores: dict

    @property
    def held(self):
        return self.code.held()

    @property
    def last_gd(self):
        """Distance of the d-1 attempt."""
        return self.scores[0]


def parks(code, result):
    """A pass parks when no candidate is accepted and a check symbol is still held back."""
    return not result.decision.accepted and bool(code.held())


def park(code, word, rel, result):
    """Context contents after a pass. The test also parks passes that were accepted."""
    _, body = advance_body(code, body_start(), result.tail.script, 0, [])
    scores = {c.m: (c.gd if c.valid else None) for c in result.candidates}
    return Parked(code, list(word), list(rel), result.start, result.tail.state.copy(), list(result.tail.script),
                  list(result.tail.checkpoints), body, scores)


@dataclass
class Resumed:
    code: Code
    order: list
    start: Start
    tail: TailRun
    body: dict
    candidates: list
    decision: Decision
    cycles: dict
    parked: Parked
    old_body_replay: bool = False


def resume_order(parked, positions, rel):
    """Tail in the order of a resume: old received lanes, new symbols by reliability, then still held back."""
    code = parked.code
    received = code.check - len(parked.held)
    arrived = sorted(positions, key=lambda t: (-rel[t], t))
    still = [t for t in parked.held if t not in set(positions)]
    return parked.start.tail[:received] + arrived + still


def resume(parked, new_symbols, new_rel, mask):
    """Continue a parked pass with the check symbols named by mask, given in position order."""
    code = parked.code
    positions = [code.k + i for i in range(code.check) if (mask >> i) & 1]
    if not positions or mask >> code.check or any(t not in parked.held for t in positions):
        raise ValueError("mask names a position that the context does not still hold back")
    if len(new_symbols) != len(positions) or len(new_rel) != len(positions):
        raise ValueError("one symbol and one reliability per mask bit")
    new_code = Code(code.n, code.check, code.first_root, code.punct & ~mask, code.accept)
    word = list(parked.word)
    rel = list(parked.rel)
    for t, symbol, reliability in zip(positions, new_symbols, new_rel):
        word[t] = symbol
        rel[t] = reliability & REL_MAX
    old = parked.start
    tail = resume_order(parked, positions, rel)
    source = [old.tail.index(t) for t in tail] + list(range(code.check, LANES))

    # Add each new symbol to its lane's time-domain syndrome and discrepancies
    added = np.zeros(LANES, dtype=np.int64)
    for t in positions:
        lane = old.tail.index(t)
        added[lane] = mul(word[t], mul(int(old.derivative[lane]), inv(code.value_scale(t))))
    state = parked.tail.copy()
    for values in state.lanes.sets:
        values[TAIL_DELTA] = values[TAIL_DELTA] ^ vmul(values[TAIL_LAMBDA], added)
        values[TAIL_DDELTA] = values[TAIL_DDELTA] ^ vmul(values[TAIL_DLAMBDA], added)

    # Move the held-back lanes into the resume order
    state.lanes.permute(source)
    start = Start(tail, old.locations[source], list(old.locator), (old.sigma ^ added)[source], old.derivative[source])

    # Continue the tail row to the larger last attempt
    run = TailRun(list(parked.script), [], {})
    advance_tail(state, start.locations, last_attempt(new_code), run)
    first = len(parked.script)
    extra = TailRun(run.script[first:], run.checkpoints, run.values, 0, state)

    # Run only the extra steps on the body rows
    body, body_end = advance_body(new_code, parked.body, run.script, first, run.checkpoints)

    # Form the new attempts' candidates
    new = {c.m: make_candidate(new_code, word, rel, start, c, run.values[c.m], body[c.m]) for c in run.checkpoints}

    # Score the old attempts again at the new symbols, from a replay of the old script
    rescored = {}
    replayed_tail = {}
    replay = tail_lanes(start)
    done = 0
    for checkpoint in parked.checkpoints:
        for step in parked.script[done:checkpoint.steps]:
            replay.apply(step)
        done = checkpoint.steps
        m = checkpoint.m
        gd = parked.scores[m]
        if gd is None:
            rescored[m] = Candidate(m, code.check - m, False, "rejected before the resume")
            continue
        delta = replay.sets[checkpoint.low][TAIL_DELTA]
        for t in positions:
            agree = delta[tail.index(t)] == 0
            gd += -rel[t] if agree else rel[t]
        rescored[m] = Candidate(m, code.check - m, True, "", checkpoint.degree, gd=gd)
        replayed_tail[m] = replay.snapshot(checkpoint.low)

    candidates = [rescored[c.m] for c in parked.checkpoints] + [new[c.m] for c in run.checkpoints]
    decision = decide(new_code, candidates)

    # Correct with an old attempt's own body values when it wins
    old_body_replay = False
    chosen = decision.candidate
    if chosen is not None and chosen.m in rescored:
        checkpoint = parked.checkpoints[chosen.m // 2]
        if checkpoint.degree == 0:
            # A constant locator has no head root, so the body values are never read
            values = body_start()[SET_A]
        elif checkpoint.steps == first:
            values = parked.body[checkpoint.low]
        else:
            old_body_replay = True
            replayed, _ = advance_body(new_code, body_start(), parked.script, 0, [checkpoint])
            values = replayed[checkpoint.m]
        full = make_candidate(new_code, word, rel, start, checkpoint, replayed_tail[chosen.m], values)
        if not full.valid or full.gd != chosen.gd:
            raise AssertionError(f"old attempt m={chosen.m} scores {chosen.gd} but corrects to {full.gd}")
        decision = Decision(True, full)

    scores = {c.m: (c.gd if c.valid else None) for c in candidates}
    after = Parked(new_code, word, rel, start, state.copy(), run.script, parked.checkpoints + run.checkpoints,
                   body_end, scores)
    result = Resumed(new_code, tail, start, extra, body, candidates, decision, {}, after, old_body_replay)
    result.cycles = resume_schedule(parked, result, len(positions))
    return result


def resume_schedule(parked, result, arrived):
    """Cycles of each stage of a resume, with the first-pass conventions of schedule()."""
    code = result.code
    check = code.check
    rows = (code.n + LANES - 1) // LANES
    steps = len(result.tail.script)
    cycles = {}
    cycles["context load"] = CONTEXT_VECTORS + CONTEXT_OVERHEAD
    cycles["sort"] = 2 * ((arrived + ROW_SYMBOLS - 1) // ROW_SYMBOLS) + SORT_OVERHEAD
    cycles["tail row"] = UPDATE_OVERHEAD + steps + TAIL_OVERHEAD

    # Rows overlap their loads and stores with the steps, and the old script replays on the selector's row meanwhile
    body = rows * max(STATE_ACCESSES, (steps + 1) // 2 + ROW_CHANGE) + BODY_OVERHEAD
    rescore = (len(parked.script) + 1) // 2 + VALUE_OVERHEAD
    cycles["body rows"] = max(body, rescore)
    if result.old_body_replay:
        chosen = parked.checkpoints[result.decision.candidate.m // 2]
        cycles["old body replay"] = rows * ((chosen.steps + 1) // 2 + ROW_CHANGE) + BODY_OVERHEAD

    # Replay to the chosen checkpoint, then values and corrections as in a first pass
    chosen = result.decision.candidate
    if chosen is None:
        cycles["replay and check"] = 0
    else:
        checkpoints = result.parked.checkpoints
        replay = (checkpoints[chosen.m // 2].steps + 1) // 2
        head_roots = [t for t in chosen.errors if t not in set(result.start.tail)]
        values = (check if head_roots else 0) + VALUE_OVERHEAD
        corrections = len(chosen.errors) + len(chosen.erased_values)
        cycles["replay and check"] = replay + values + corrections + CHECK_OVERHEAD
    cycles["total"] = sum(cycles.values())
    return cycles
