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
class TailRun:
    script: list
    checkpoints: list
    values: dict = field(default_factory=dict)
    cycles: int = 0


def tail_row(code, start):
    """Modified Berlekamp-Massey on the tail row, every decision taken here at one step per cycle."""
    limit = last_attempt(code)
    lanes = tail_lanes(start)
    low, high = SET_A, SET_B
    order = [0, 1]
    high_point = 0
    script = []
    checkpoints = []
    values = {}
    next_m = 0

    while True:
        # Search the low polynomial's first nonzero discrepancy
        delta = lanes.sets[low][TAIL_DELTA]
        nonzero = np.nonzero(delta[:limit])[0]
        point = int(nonzero[0]) if len(nonzero) else limit

        # Close every attempt whose key equations the low polynomial now meets
        while next_m <= limit and next_m <= point:
            checkpoints.append(Checkpoint(next_m, len(script), low, order[low]))
            values[next_m] = lanes.snapshot(low)
            next_m += 2
        if point >= limit:
            break

        # Bring the high polynomial up to the same point
        if high_point < point:
            if lanes.sets[high][TAIL_DELTA][high_point] == 0:
                raise AssertionError("high polynomial has a zero discrepancy behind the low one")
            step = Step(SHIFT, high, high_point, int(start.locations[high_point]))
            lanes.apply(step)
            script.append(step)
            order[high] += 2
            high_point += 1
            continue

        # Force the high discrepancy to zero, then shift the low polynomial past the point
        low_delta = int(delta[point])
        high_delta = int(lanes.sets[high][TAIL_DELTA][point])
        if high_delta:
            step = Step(FORCE, high, point, int(start.locations[point]), low_delta, high_delta)
            lanes.apply(step)
            script.append(step)
        step = Step(SHIFT, low, point, int(start.locations[point]))
        lanes.apply(step)
        script.append(step)
        order[low] += 2
        high_point = point + 1
        if order[low] > order[high]:
            low, high = high, low

    return TailRun(script, checkpoints, values)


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
    synd = syndromes(code, word)
    tail = tail_positions(code, rel)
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
