"""Code profiles and the systematic encoder."""

import functools
from dataclasses import dataclass, field as dataclass_field

import field as gf

N_MIN = 16
N_MAX = 256
CHECK_MIN = 2
CHECK_MAX = 32

POLICY_HARD_ONLY = 0
POLICY_SOFT_ON_FAIL = 1
POLICY_SOFT_ALWAYS = 2

ACCEPT_FORNEY = 0
ACCEPT_ALWAYS = 0x1FFF

# PSTATUS first failing check
PCHECK_N = 1
PCHECK_EXT = 2
PCHECK_CHECK = 3
PCHECK_K = 4
PCHECK_MASK = 5
PCHECK_POLICY = 6

EXT_POSITION = 255


@dataclass(frozen=True)
class Profile:
    n: int = 255
    check: int = 32
    first_root: int = 0
    punct: int = 0
    policy: int = POLICY_SOFT_ON_FAIL
    erase_thresh: int = 0
    accept: int = ACCEPT_FORNEY
    ext: int = dataclass_field(default=-1)

    def __post_init__(self):
        if self.ext < 0:
            object.__setattr__(self, "ext", int(self.n == N_MAX))

    @property
    def k(self):
        return self.n - self.check

    @property
    def cyclic_len(self):
        return min(self.n, gf.ORDER)

    @property
    def d(self):
        return self.check + 1

    def held_positions(self):
        return [self.k + i for i in range(self.check) if (self.punct >> i) & 1]

    def sent_positions(self):
        held = set(self.held_positions())
        return [t for t in range(self.n) if t not in held]

    def accept_limit(self):
        if self.accept == ACCEPT_FORNEY:
            return 15 * self.d
        return self.accept

    def check_code(self):
        """First failing PSTATUS check, 0 when the profile is valid."""
        if not N_MIN <= self.n <= N_MAX:
            return PCHECK_N
        if bool(self.ext) != (self.n == N_MAX):
            return PCHECK_EXT
        if not CHECK_MIN <= self.check <= CHECK_MAX:
            return PCHECK_CHECK
        if self.k < 1:
            return PCHECK_K
        if self.punct >> self.check:
            return PCHECK_MASK
        if self.policy == 3:
            return PCHECK_POLICY
        return 0

    @property
    def valid(self):
        return self.check_code() == 0

    # Register images
    def pcode(self):
        return (self.n & 0x1FF) | (self.ext & 1) << 9 | (self.check & 0x3F) << 16 | (self.first_root & 0xFF) << 24

    def ppunct(self):
        return self.punct & 0xFFFFFFFF

    def ppolicy(self):
        return (self.policy & 3) | (self.erase_thresh & 0xF) << 4 | (self.accept & 0x1FFF) << 16

    def pstatus(self):
        code = self.check_code()
        return (1 if code == 0 else 0) | code << 4

    def describe(self):
        text = f"RS({self.n},{self.k}) b={self.first_root}"
        if self.punct:
            text += f" punct={self.punct:#x}"
        return text


PROFILE_RESET = Profile()


def location(profile, position):
    """Evaluation-form location of a position; the extension symbol sits at zero."""
    if profile.ext and position == EXT_POSITION:
        return 0
    return gf.alpha_pow(profile.cyclic_len - 1 - position)


@functools.lru_cache(maxsize=None)
def generator_poly(nsym, first_root):
    """Monic generator with roots alpha^b .. alpha^(b+nsym-1), highest degree first."""
    poly = [1]
    for j in range(nsym):
        poly = gf.poly_mul(poly, [gf.alpha_pow(first_root + j), 1])
    return tuple(reversed(poly))


def _systematic(data, nsym, first_root):
    generator = generator_poly(nsym, first_root)
    work = list(data) + [0] * nsym
    for i in range(len(data)):
        coef = work[i]
        if coef:
            for j in range(1, nsym + 1):
                work[i + j] ^= gf.mul(generator[j], coef)
    return list(data) + work[len(data):]


def encode(profile, data):
    """Full codeword of n symbols in position order, data first."""
    if len(data) != profile.k:
        raise ValueError(f"{profile.describe()} needs {profile.k} data symbols, got {len(data)}")
    if not profile.ext:
        return _systematic(data, profile.check, profile.first_root)

    # Extension symbol is the cyclic part evaluated at the last root
    cyclic = _systematic(data, profile.check - 1, profile.first_root)
    last_root = gf.alpha_pow(profile.first_root + profile.check - 1)
    extension = gf.word_eval_many(cyclic, [last_root])[0]
    return cyclic + [extension]


def first_transmission(profile, codeword):
    held = set(profile.held_positions())
    return [symbol for position, symbol in enumerate(codeword) if position not in held]


def release(profile, codeword, mask):
    return [codeword[profile.k + i] for i in range(profile.check) if (mask >> i) & 1]


def expand_received(profile, symbols, fill=0):
    """Place first-transmission symbols at their positions, held-back ones as fill."""
    sent = profile.sent_positions()
    if len(symbols) != len(sent):
        raise ValueError(f"expected {len(sent)} received symbols, got {len(symbols)}")
    word = [fill] * profile.n
    for position, symbol in zip(sent, symbols):
        word[position] = symbol
    return word


def syndromes(profile, word):
    """S_j for j < d-1, with the extension symbol added to the last one only."""
    points = [gf.alpha_pow(profile.first_root + j) for j in range(profile.check)]
    cyclic = word[:profile.cyclic_len]
    values = gf.word_eval_many(cyclic, points)
    if profile.ext:
        values[-1] ^= word[EXT_POSITION]
    return values
