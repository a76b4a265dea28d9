#!/usr/bin/env python3
"""Hard-path unit test vectors for bth_syn and bth_hdd."""

import argparse
import pathlib
import random
import sys

import galois
import numpy as np
import reedsolo

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "algo"))
from build_size import SIZES, build_size, size_line, sized  # noqa: E402

PRIM = 0x11D
GF = galois.GF(2**8, irreducible_poly=PRIM, primitive_element=2)
ALPHA = GF(2)
reedsolo.init_tables(prim=PRIM, generator=2, c_exp=8)

RES_OK = 0x00
RES_CORRECTED = 0x01
RES_FAILED = 0x03
RES_DATA_READ_ERR = 0x12
RES_ABORTED = 0x14

ABORT_NONE = 0
ABORT_AT_HEADER = 1
ABORT_AT_DATA = 2

POLICY_HARD_ONLY = 0
POLICY_SOFT_ON_FAIL = 1
POLICY_SOFT_ALWAYS = 2

SEED = 20261220

# Build size being generated, with its sizes from the package
SIZE = "full"
CHK_MAX = 0
STREAM_SLOTS = 0


def set_size(size):
    global SIZE, CHK_MAX, STREAM_SLOTS
    values = build_size(size)
    SIZE = size
    CHK_MAX = values["CHK_MAX"]
    STREAM_SLOTS = values["STREAM_SLOTS"]


class Code:
    """One code profile as the hard path sees it."""

    def __init__(self, n, check, first_root, punct=0, thresh=0):
        self.n = n
        self.ext = 1 if n == 256 else 0
        self.check = check
        self.first_root = first_root
        self.punct = punct
        self.thresh = thresh
        self.k = n - check
        self.cyclic = 255 if self.ext else n
        self.held = {self.k + i for i in range(check) if (punct >> i) & 1}


def encode(code, data):
    """Systematic codeword in position order, extended for n = 256."""
    if not code.ext:
        word = list(reedsolo.rs_encode_msg(bytearray(data), code.check, fcr=code.first_root))
    else:
        cyclic = list(reedsolo.rs_encode_msg(bytearray(data), code.check - 1, fcr=code.first_root))
        word = cyclic + [evaluate(cyclic, code.first_root + code.check - 1)]
    if any(syndromes(code, word)):
        sys.exit("FAIL: encoder gave a word with a nonzero syndrome")
    return word


def evaluate(symbols, power):
    """Value of the word polynomial (first symbol highest) at alpha^power."""
    return reedsolo.gf_poly_eval(bytearray(symbols), reedsolo.gf_pow(2, power % 255))


def syndromes(code, word):
    values = [evaluate(word[: code.cyclic], code.first_root + j) for j in range(code.check)]
    if code.ext:
        values[code.check - 1] ^= word[255]
    return values


def distance(codeword, word, erased):
    return sum(1 for t in range(len(word)) if codeword[t] != word[t] and t not in erased)


def cyclic_decode(word, check, first_root, erased):
    """reedsolo errors-and-erasures decoder, None on failure."""
    try:
        data, parity, _ = reedsolo.rs_correct_msg(
            bytearray(word), check, fcr=first_root, erase_pos=sorted(erased)
        )
    except reedsolo.ReedSolomonError:
        return None
    return list(data) + list(parity)


def last_root_word(code):
    """Word of the d-2 root code whose value at the last root is one."""
    poly = galois.Poly([1], field=GF)
    for j in range(code.check - 1):
        poly *= galois.Poly([1, ALPHA ** ((code.first_root + j) % 255)], field=GF)
    poly = galois.Poly(poly.coeffs / poly(ALPHA ** ((code.first_root + code.check - 1) % 255)), field=GF)
    word = [0] * 255
    coeffs = [int(c) for c in poly.coeffs]
    word[255 - len(coeffs) :] = coeffs
    return word


LAST_ROOT_CACHE = {}


def extended_decode(code, word, erased):
    """Bounded-distance decoder for n = 256 built on two cyclic decodes.

    A codeword within the bound either has its extension erased or wrong, and then its
    cyclic part is within d-2 of the cyclic code of d-2 roots, or it agrees with the
    received extension, and then its cyclic part plus r_ext times a fixed word is
    within d-1 of the cyclic code of d-1 roots.
    """
    candidates = []
    cyclic_erased = {t for t in erased if t < 255}
    if len(cyclic_erased) <= code.check - 1:
        part = cyclic_decode(word[:255], code.check - 1, code.first_root, cyclic_erased)
        if part is not None:
            candidates.append(part + [evaluate(part, code.first_root + code.check - 1)])
    if 255 not in erased:
        key = (code.check, code.first_root)
        if key not in LAST_ROOT_CACHE:
            LAST_ROOT_CACHE[key] = last_root_word(code)
        shift = [reedsolo.gf_mul(word[255], w) for w in LAST_ROOT_CACHE[key]]
        moved = [word[t] ^ shift[t] for t in range(255)]
        part = cyclic_decode(moved, code.check, code.first_root, cyclic_erased)
        if part is not None:
            candidates.append([part[t] ^ shift[t] for t in range(255)] + [word[255]])
    return candidates


def bounded_decode(code, word, erased):
    """The codeword with 2e+s <= d-1, or None when there is none."""
    if code.ext:
        candidates = extended_decode(code, word, erased)
    else:
        part = cyclic_decode(word, code.check, code.first_root, erased)
        candidates = [] if part is None else [part]
    found = []
    for candidate in candidates:
        if any(syndromes(code, candidate)):
            sys.exit("FAIL: reference decoder returned a non-codeword")
        if 2 * distance(candidate, word, erased) + len(erased) <= code.check and candidate not in found:
            found.append(candidate)
    if len(found) > 1:
        sys.exit("FAIL: two codewords within the bound")
    return found[0] if found else None


def check_columns(code, positions):
    """Parity-check columns of the given positions, one row per syndrome."""
    rows = []
    for t in positions:
        if t < code.cyclic:
            x = (code.cyclic - 1 - t) % 255
            rows.append([int(ALPHA ** ((x * (code.first_root + j)) % 255)) for j in range(code.check)])
        else:
            rows.append([1 if j == code.check - 1 else 0 for j in range(code.check)])
    return GF(np.array(rows, dtype=int)).T


def confirm_no_codeword(code, word, erased):
    """Brute force over one error besides the erasures: no codeword may be that close."""
    budget = (code.check - len(erased)) // 2
    if budget > 1:
        return False
    synd = GF(np.array(syndromes(code, word), dtype=int))
    erased_list = sorted(erased)
    if erased_list:
        left = check_columns(code, erased_list).T.null_space()
    else:
        left = GF.Identity(code.check)
    if left.shape[0] == 0:
        sys.exit("FAIL: erasure columns are dependent")
    target = left @ synd
    if not np.any(target):
        sys.exit("FAIL: erasures alone reach a codeword the reference missed")
    if budget == 1:
        others = [t for t in range(code.n) if t not in erased]
        columns = left @ check_columns(code, others)
        pivot = int(np.nonzero(target)[0][0])
        scale = columns[pivot, :] / target[pivot]
        match = np.all(columns == target[:, np.newaxis] * scale[np.newaxis, :], axis=0) & (scale != 0)
        if np.any(match):
            sys.exit("FAIL: one error away from a codeword the reference missed")
    return True


class Word:
    """One DECODE job: what is sent and what must come back."""

    def __init__(self, name, code, received, rel, erased, err_at=-1, abort=ABORT_NONE,
                 policy=POLICY_HARD_ONLY, park=0):
        self.name = name
        self.code = code
        self.received = received
        self.rel = rel
        self.erased = erased
        self.err_at = err_at
        self.abort = abort
        self.policy = policy
        self.park = park
        self.result, self.errors, self.erasures, self.data = expect(code, received, erased, err_at >= 0)

        # Words the hard path hands to the soft path, with the syndromes they carry
        in_err = err_at >= 0
        self.soft = not in_err and (
            policy == POLICY_SOFT_ALWAYS
            or (self.result == RES_FAILED and (policy == POLICY_SOFT_ON_FAIL or park))
        )
        self.synd = syndromes(code, received) if self.soft else []
        if self.soft and abort == ABORT_AT_DATA:
            self.abort = ABORT_NONE

    def with_route(self, abort, policy, park):
        return Word(self.name, self.code, self.received, self.rel, self.erased, self.err_at, abort,
                    policy, park)


CONFIRMED = {"checked": 0}


def expect(code, received, erased, in_err):
    """Result, errors, erasures and data as the decode rules give them."""
    erasures = min(len(erased), 255)
    if in_err:
        return RES_DATA_READ_ERR, 0, 0, []
    if len(code.held) == code.check:
        return RES_FAILED, 0, 0, []
    if not any(syndromes(code, received)):
        return RES_OK, 0, erasures, received[: code.k]
    if len(erased) >= code.check:
        return RES_FAILED, 0, 0, []
    found = bounded_decode(code, received, erased)
    if found is None:
        if confirm_no_codeword(code, received, erased):
            CONFIRMED["checked"] += 1
        return RES_FAILED, 0, 0, []
    return RES_CORRECTED, distance(found, received, erased), erasures, found[: code.k]


def make_word(rng, name, code, errors, erasures, data=None, keep_erased=None, error_at=None,
              erase_at=None, in_err=False, abort=ABORT_NONE):
    """Corrupt a random codeword with errors at reliable positions and threshold erasures."""
    if data is None:
        data = [rng.randrange(256) for _ in range(code.k)]
    word = encode(code, data)
    received = list(word)
    free = [t for t in range(code.n) if t not in code.held]
    rng.shuffle(free)
    erase_set = set(erase_at) if erase_at is not None else set(free[:erasures])
    if erase_set and code.thresh == 0:
        sys.exit(f"FAIL: {name} erases with a zero threshold")
    rest = [t for t in free if t not in erase_set]
    error_set = list(error_at) if error_at is not None else rest[:errors]
    for t in error_set:
        received[t] ^= rng.randrange(1, 256)
    for t in erase_set:
        if not (keep_erased if keep_erased is not None else rng.random() < 0.5):
            received[t] = rng.randrange(256)
    for t in code.held:
        received[t] = 0
    rel = [rng.randint(code.thresh, 15) for _ in range(code.n)]
    for t in erase_set:
        rel[t] = rng.randrange(code.thresh)
    for t in code.held:
        rel[t] = 0
    sent = [t for t in range(code.n) if t not in code.held]
    err_at = rng.randrange(len(sent)) if in_err else -1
    return Word(name, code, received, rel, erase_set | code.held, err_at, abort)


def random_code(rng, ext_share=0.25):
    if rng.random() < ext_share:
        n = 256
        check = rng.randint(2, CHK_MAX)
    else:
        n = rng.randint(16, 255)
        check = rng.randint(2, min(CHK_MAX, n - 1))
    punct = 0
    if rng.random() < 0.35:
        punct = sum(1 << i for i in range(check) if rng.random() < 0.3)
        if punct == (1 << check) - 1 and rng.random() < 0.8:
            punct &= ~1
    thresh = rng.choice([0, 0, 1, 4, 8, 12, 15])
    return Code(n, check, rng.randrange(256), punct, thresh)


def random_word(rng, index):
    code = random_code(rng)
    room = max(0, code.check - len(code.held))
    style = rng.random()
    erasures = rng.randint(0, room) if code.thresh else 0
    if style < 0.55:
        errors = rng.randint(0, (room - erasures) // 2) if room >= erasures else 0
    elif style < 0.65:
        errors, erasures = 0, 0
    else:
        errors = rng.randint((room - erasures) // 2 + 1, max((room - erasures) // 2 + 1, code.check))
    in_err = rng.random() < 0.03
    word = make_word(rng, f"random_{index}", code, errors, erasures, in_err=in_err)
    policy = rng.choices([POLICY_HARD_ONLY, POLICY_SOFT_ON_FAIL, POLICY_SOFT_ALWAYS], [60, 25, 15])[0]
    park = 1 if rng.random() < 0.1 else 0
    pick = rng.random()
    abort = ABORT_NONE
    if pick < 0.03:
        abort = ABORT_AT_HEADER
    elif pick < 0.06 and word.data:
        abort = ABORT_AT_DATA
    return word.with_route(abort, policy, park)


def single_syndrome_word(rng, code):
    """Codeword plus a pattern whose syndromes are (x, 0, ..., 0)."""
    poly = galois.Poly([1], field=GF)
    for j in range(1, code.check):
        poly *= galois.Poly([1, ALPHA ** ((code.first_root + j) % 255)], field=GF)
    poly = poly * GF(rng.randrange(1, 256))
    coeffs = [int(c) for c in poly.coeffs]
    pattern = [0] * (code.cyclic - len(coeffs)) + coeffs
    word = encode(code, [rng.randrange(256) for _ in range(code.k)])
    received = [word[t] ^ pattern[t] for t in range(code.cyclic)] + word[code.cyclic :]
    synd = syndromes(code, received)
    if synd[0] == 0 or any(synd[1:]):
        sys.exit("FAIL: single-syndrome pattern is wrong")
    rel = [15] * code.n
    return Word("single_syndrome", code, received, rel, set())


def directed_words(rng):
    words = []
    rs = Code(255, CHK_MAX, 0)

    # Error-free words take the early exit
    for code in (rs, Code(16, 2, 255), Code(256, CHK_MAX, 120), Code(256, 2, 0), Code(100, 7, 9, 0b1010, 6)):
        words.append(make_word(rng, "clean", code, 0, 0))

    # d-1 threshold erasures, all right, and one reliable symbol wrong
    words.append(make_word(rng, "erasures_plus_error", Code(255, CHK_MAX, 0, 0, 8), 1, CHK_MAX, keep_erased=True))

    # Syndromes (x, 0, ..., 0) and no erasures
    for code in (rs, Code(60, 9, 77), Code(256, 16, 3)):
        words.append(single_syndrome_word(rng, code))

    # One symbol under the threshold in an error-free word
    words.append(make_word(rng, "one_below_threshold", Code(255, CHK_MAX, 0, 0, 5), 0, 1, keep_erased=True))

    # d-1 erasures: right values decode, wrong ones fail by rule
    for keep in (True, False):
        words.append(make_word(rng, "full_erasures", Code(255, CHK_MAX, 0, 0, 9), 0, CHK_MAX, keep_erased=keep))
        words.append(make_word(rng, "full_erasures", Code(40, 5, 200, 0b00011, 4), 0, 3, keep_erased=keep))
    words.append(make_word(rng, "full_erasures_ext", Code(256, 6, 1, 0b100000, 3), 0, 5, keep_erased=True))

    # Maximum corrections and too many errors
    radius = CHK_MAX // 2
    for errors in (radius, radius + 1, radius + 2, 3 * radius // 2, CHK_MAX):
        words.append(make_word(rng, "errors", rs, errors, 0))
    for errors in (1, 2):
        words.append(make_word(rng, "errors_short", Code(16, 2, 255), errors, 0))
    words.append(make_word(rng, "errors_short", Code(16, 3, 1), 2, 0))

    # Errors at the edges of the word
    words.append(make_word(rng, "edges", rs, 3, 0, error_at=[0, rs.k - 1, 254]))
    words.append(make_word(rng, "edges", Code(37, 6, 30, 0, 7), 0, 2, erase_at=[0, 36]))
    words.append(make_word(rng, "edges", Code(256, 8, 50), 3, 0, error_at=[0, 247, 254]))

    # Extension symbol in error, alone and with others
    ext = Code(256, CHK_MAX, 0)
    words.append(make_word(rng, "ext_error", ext, 0, 0, error_at=[255]))
    words.append(make_word(rng, "ext_error", ext, 0, 0, error_at=[255] + list(range(3, radius + 1))))
    words.append(make_word(rng, "ext_error", Code(256, 11, 100, 0, 10), 0, 4, error_at=[255, 7, 100]))
    words.append(make_word(rng, "ext_error_over", ext, 0, 0, error_at=[255] + list(range(3, radius + 3))))
    words.append(make_word(rng, "ext_error_over", Code(256, 3, 0), 0, 0, error_at=[255, 40]))

    # Extension right while the cyclic part uses every syndrome
    words.append(make_word(rng, "ext_full", ext, radius, 0, error_at=list(range(20, 20 + radius))))
    words.append(make_word(rng, "ext_full", Code(256, 9, 250, 0, 6), 3, 3))
    words.append(make_word(rng, "ext_full", Code(256, 9, 250, 0, 6), 4, 1))

    # Extension erased by the threshold and held back
    words.append(make_word(rng, "ext_erased", Code(256, 12, 7, 0, 9), 0, 0, erase_at=[255], error_at=[5, 9, 140, 200, 250]))
    words.append(make_word(rng, "ext_erased", Code(256, 12, 7, 0, 9), 0, 0, erase_at=[255, 3], error_at=[5, 9, 140, 200]))
    words.append(make_word(rng, "ext_held", Code(256, 12, 7, 1 << 11, 0), 5, 0))
    words.append(make_word(rng, "ext_held", Code(256, 12, 7, (1 << 11) | 1, 4), 4, 1))
    words.append(make_word(rng, "ext_held_over", Code(256, 12, 7, 1 << 11, 0), 6, 0))

    # Every check symbol held back, also with a zero syndrome
    words.append(make_word(rng, "all_held", Code(64, 4, 9, 0b1111), 0, 0))
    words.append(make_word(rng, "all_held", Code(64, 4, 9, 0b1111), 0, 0, data=[0] * 60))
    words.append(make_word(rng, "all_held", Code(256, 3, 9, 0b111), 0, 0))

    # Erased symbols that were right, next to real errors
    check = sized(SIZE, 20, 16)
    words.append(make_word(rng, "right_erasures", Code(200, check, 33, 0, 12), sized(SIZE, 5, 4), 8, keep_erased=True))
    words.append(make_word(rng, "right_erasures", Code(256, check, 33, 0b11, 12), sized(SIZE, 4, 3), 6, keep_erased=True))

    # Everything erased and a zero syndrome
    for n in (255, 256):
        code = Code(n, 4, 0, 0, 15)
        words.append(make_word(rng, "all_erased", code, 0, 0, erase_at=range(n), keep_erased=True))

    # Read error, and aborts at the header and in the data
    words.append(make_word(rng, "read_error", rs, 3, 0, in_err=True))
    words.append(make_word(rng, "read_error", Code(30, 4, 5), 0, 0, in_err=True))
    words.append(make_word(rng, "abort", rs, 2, 0, abort=ABORT_AT_HEADER))
    words.append(make_word(rng, "abort", rs, 20, 0, abort=ABORT_AT_HEADER))
    words.append(make_word(rng, "abort", rs, 2, 0, abort=ABORT_AT_DATA))
    words.append(make_word(rng, "abort", Code(256, 6, 8), 1, 0, abort=ABORT_AT_DATA))
    words.append(make_word(rng, "abort", rs, 0, 0, in_err=True, abort=ABORT_AT_HEADER))

    # Soft hand-off: failures under policy 1 or park, every word under policy 2
    over = Code(255, CHK_MAX, 0)
    for policy, park in ((POLICY_SOFT_ON_FAIL, 0), (POLICY_HARD_ONLY, 1), (POLICY_SOFT_ALWAYS, 0)):
        words.append(make_word(rng, "soft_fail", over, 20, 0).with_route(ABORT_NONE, policy, park))
        words.append(make_word(rng, "soft_fixable", over, 3, 0).with_route(ABORT_NONE, policy, park))
        words.append(make_word(rng, "soft_clean", Code(256, 8, 3), 0, 0).with_route(ABORT_NONE, policy, park))
    words.append(make_word(rng, "soft_all_held", Code(64, 4, 9, 0b1111), 1, 0).with_route(
        ABORT_NONE, POLICY_SOFT_ON_FAIL, 0))
    words.append(make_word(rng, "soft_too_many", Code(100, 6, 1, 0, 8), 0, 7).with_route(
        ABORT_NONE, POLICY_SOFT_ON_FAIL, 0))
    words.append(make_word(rng, "park_all_held", Code(64, 4, 9, 0b1111), 1, 0).with_route(
        ABORT_NONE, POLICY_HARD_ONLY, 1))
    words.append(make_word(rng, "park_too_many", Code(100, 6, 1, 0, 8), 0, 7).with_route(
        ABORT_NONE, POLICY_HARD_ONLY, 1))
    words.append(make_word(rng, "park_full_erasures", Code(40, 5, 200, 0b00011, 4), 0, 3, keep_erased=False).with_route(
        ABORT_NONE, POLICY_HARD_ONLY, 1))
    words.append(make_word(rng, "soft_read_error", over, 20, 0, in_err=True).with_route(
        ABORT_NONE, POLICY_SOFT_ALWAYS, 0))
    words.append(make_word(rng, "soft_abort", over, 20, 0).with_route(ABORT_AT_HEADER, POLICY_SOFT_ON_FAIL, 0))
    words.append(make_word(rng, "soft_abort", Code(40, 8, 0), 0, 0).with_route(ABORT_AT_HEADER, POLICY_SOFT_ALWAYS, 1))
    return words


def stream_words(rng, count):
    code = Code(255, CHK_MAX, 0)
    return [make_word(rng, "stream", code, rng.randint(0, CHK_MAX // 2), 0) for _ in range(count)]


def sweep_words(rng, count):
    words = []
    # Lengths around n = 2(d-1) + 1, below which a word takes longer than its input
    knee = 2 * CHK_MAX + 1
    groups = [(n, CHK_MAX) for n in range(knee - 3, knee + 4)] + [(n, 2) for n in (16, 17, 24)] + [(40, 8),
                                                                                                  (255, CHK_MAX)]
    for n, check in groups:
        code = Code(n, check, 0)
        for _ in range(count):
            words.append(make_word(rng, f"sweep_{check}_{n}", code, rng.randint(1, check // 2), 0))
    return words


def hex_bytes(values):
    return " ".join(f"{value:02x}" for value in values)


def job_line(kind, word, tag, abort, policy, park, ctx):
    """Header line with the job fields that DECODE words and RESUME records share."""
    code = word.code
    return (f"{kind} {word.name} {tag} {code.n} {code.ext} {code.check} {code.first_root} "
            f"{code.punct:08x} {code.thresh} {abort} {policy} {park} {ctx}")


def expect_lines(word):
    """Outcome of a word and its data, 32 symbols a line."""
    lines = [f"expect {word.result:02x} {word.errors} {word.erasures} {len(word.data)}"]
    for start in range(0, len(word.data), 32):
        lines.append(hex_bytes(word.data[start : start + 32]))
    return lines


def write_words(path, words, tag_base=0, tags=16, contexts=16):
    lines = [size_line(SIZE)]
    parked = 0
    for index, word in enumerate(words):
        code = word.code
        sent = [t for t in range(code.n) if t not in code.held]
        tag = (tag_base + index) % tags

        # Contexts in turn, so that no two words in flight share one
        ctx = 0
        if word.park:
            ctx = parked % contexts
            parked += 1
        lines.append(job_line("word", word, tag, word.abort, word.policy, word.park, ctx) + f" {len(sent)}")
        for position, t in enumerate(sent):
            err = 1 if position == word.err_at else 0
            lines.append(f"{word.received[t]:02x} {word.rel[t]:x} {err}")
        if word.soft:
            lines.append("soft " + hex_bytes(word.synd))
        else:
            lines += expect_lines(word)
    path.write_text("\n".join(lines) + "\n")


# RESUME words use the upper tags and contexts, DECODE words beside them the lower ones
RESUME_TAGS = range(12, 16)
PAIRED_TAGS = 12


class Resume:
    """Hard decision of a RESUME's combined word, as a fresh DECODE with PARK would take it."""

    def __init__(self, rng, word, abort=ABORT_NONE, policy=None):
        self.word = word
        self.code = word.code
        self.abort = abort
        self.policy = policy if policy is not None else rng.choice([POLICY_HARD_ONLY, POLICY_SOFT_ON_FAIL])
        self.park = rng.randrange(2)

        # Held-back positions keep whatever the slot held, which must not matter
        self.slot_sym = list(word.received)
        self.slot_rel = list(word.rel)
        for t in self.code.held:
            self.slot_sym[t] = rng.randrange(256)
            self.slot_rel[t] = rng.randrange(16)
        self.synd = syndromes(self.code, word.received)
        self.done = word.result in (RES_OK, RES_CORRECTED)

        # Record fields as bth_syn forms them for the combined word
        code = self.code
        self.count = len(word.erased)
        self.ext_erased = 1 if code.ext and 255 in word.erased else 0
        locator = galois.Poly([1], field=GF)
        for t in sorted(t for t in word.erased if t < code.cyclic)[: code.check]:
            locator *= galois.Poly([ALPHA ** ((code.cyclic - 1 - t) % 255), 1], field=GF)
        self.locator = [int(c) for c in locator.coeffs[::-1]] + [0] * (CHK_MAX + 1 - len(locator.coeffs))


def resume_word(rng, name, code, errors, erasures, **kwargs):
    return Resume(rng, make_word(rng, name, code, errors, erasures, **kwargs))


def directed_resumes(rng):
    resumes = []
    rs = Code(255, CHK_MAX, 0)
    radius = CHK_MAX // 2

    # Every check symbol back, up to the radius in errors: the hard decision corrects it
    resumes.append(resume_word(rng, "resume_all_back", rs, radius - 3, 0))
    resumes.append(resume_word(rng, "resume_all_back", rs, radius, 0))
    resumes.append(resume_word(rng, "resume_all_back_over", rs, radius + 1, 0))

    # The last four check symbols still held back count as erasures
    top = 0xF << (CHK_MAX - 4)
    held = Code(255, CHK_MAX, 0, top)
    resumes.append(resume_word(rng, "resume_held", held, radius - 2, 0))
    resumes.append(resume_word(rng, "resume_held_over", held, radius - 1, 0))
    resumes.append(resume_word(rng, "resume_held_thresh", Code(255, CHK_MAX, 0, top, 6), radius - 6, 8))
    resumes.append(resume_word(rng, "resume_held_thresh", Code(255, CHK_MAX, 0, 0xF, 6), 0, CHK_MAX - 4,
                               keep_erased=True))

    # Every check symbol still held back fails by rule 1
    resumes.append(resume_word(rng, "resume_all_held", Code(64, 4, 9, 0b1111), 0, 0))
    resumes.append(resume_word(rng, "resume_all_held", Code(256, 3, 9, 0b111), 0, 0))

    # Zero syndromes with erasures, and too many erasures
    resumes.append(resume_word(rng, "resume_clean", Code(100, 6, 1, 0, 8), 0, 7, keep_erased=True))
    resumes.append(resume_word(rng, "resume_too_many", Code(100, 6, 1, 0, 8), 0, 7, keep_erased=False))
    resumes.append(resume_word(rng, "resume_full", Code(40, 5, 200, 0b00011, 4), 0, 3, keep_erased=True))
    resumes.append(resume_word(rng, "resume_full", Code(40, 5, 200, 0b00011, 4), 0, 3, keep_erased=False))
    for n in (255, 256):
        code = Code(n, 4, 0, 0, 15)
        resumes.append(resume_word(rng, "resume_all_erased", code, 0, 0, erase_at=range(n), keep_erased=True))

    # Extension symbol held back, erased or wrong
    resumes.append(resume_word(rng, "resume_ext_held", Code(256, 12, 7, 1 << 11, 0), 5, 0))
    resumes.append(resume_word(rng, "resume_ext_erased", Code(256, 12, 7, 0, 9), 0, 0, erase_at=[255, 3],
                               error_at=[5, 9, 140, 200]))
    resumes.append(resume_word(rng, "resume_ext_error", Code(256, CHK_MAX, 0), 0, 0,
                               error_at=[255] + list(range(3, radius + 1))))
    resumes.append(resume_word(rng, "resume_ext_full", Code(256, 9, 250, 0b110, 6), 2, 1))

    # Aborted before the decision
    resumes.append(Resume(rng, make_word(rng, "resume_abort", rs, 5, 0), ABORT_AT_HEADER))
    resumes.append(Resume(rng, make_word(rng, "resume_abort", rs, 20, 0), ABORT_AT_HEADER))
    return resumes


def random_resume(rng, index):
    code = random_code(rng, ext_share=0.2)
    room = max(0, code.check - len(code.held))
    erasures = rng.randint(0, room) if code.thresh else 0
    if rng.random() < 0.6:
        errors = rng.randint(0, (room - erasures) // 2) if room >= erasures else 0
    else:
        errors = rng.randint((room - erasures) // 2 + 1, max((room - erasures) // 2 + 1, code.check))
    abort = ABORT_AT_HEADER if rng.random() < 0.05 else ABORT_NONE
    return Resume(rng, make_word(rng, f"resume_random_{index}", code, errors, erasures), abort)


def write_resumes(path, resumes):
    lines = [size_line(SIZE)]
    for index, resume in enumerate(resumes):
        code = resume.code
        word = resume.word
        tag = RESUME_TAGS[index % len(RESUME_TAGS)]
        lines.append(job_line("resume", word, tag, resume.abort, resume.policy, resume.park, tag))
        for t in range(code.n):
            lines.append(f"{resume.slot_sym[t]:02x} {resume.slot_rel[t]:x}")
        lines.append("synd " + hex_bytes(resume.synd))
        lines.append(f"record {resume.count} {resume.ext_erased} " + hex_bytes(resume.locator))
        lines += expect_lines(word)
    path.write_text("\n".join(lines) + "\n")


def resume_summary(name, resumes):
    done = sum(1 for resume in resumes if resume.done)
    aborted = sum(1 for resume in resumes if resume.abort != ABORT_NONE)
    print(f"gen: {name}: {len(resumes)} RESUME words ({done} decided hard, "
          f"{len(resumes) - done} failed, {aborted} aborted)")


def summary(name, words):
    results = {}
    handed = 0
    for word in words:
        if word.soft and word.abort == ABORT_NONE:
            handed += 1
            continue
        result = RES_ABORTED if word.abort != ABORT_NONE else word.result
        results[result] = results.get(result, 0) + 1
    text = ", ".join(f"{key:02x}:{value}" for key, value in sorted(results.items()))
    parks = sum(1 for word in words if word.park)
    print(f"gen: {name}: {len(words)} words (results {text}, {handed} to the soft path, {parks} with PARK)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--random", type=int, default=800)
    parser.add_argument("--stream", type=int, default=200)
    parser.add_argument("--resumes", type=int, default=300)
    parser.add_argument("--size", choices=SIZES, default="full",
                        help="build size, which sets the largest check symbol count")
    args = parser.parse_args()

    set_size(args.size)
    print(f"gen: {SIZE} size, up to {CHK_MAX} check symbols, {STREAM_SLOTS} stream slots")
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)

    sets = [
        ("directed", directed_words(rng)),
        ("random", [random_word(rng, i) for i in range(args.random)]),
        ("stream", stream_words(rng, args.stream)),
        ("sweep", sweep_words(rng, 48)),
    ]
    for name, words in sets:
        write_words(args.out / f"{name}.vec", words)
        summary(name, words)

    # RESUME records beside a DECODE stream on the lower tags and contexts
    resume_sets = [
        ("resume_directed", directed_resumes(rng), [random_word(rng, i) for i in range(40)]),
        ("resume_random", [random_resume(rng, i) for i in range(args.resumes)],
         [random_word(rng, i) for i in range(args.resumes // 2)]),
    ]
    for name, resumes, words in resume_sets:
        write_resumes(args.out / f"{name}.vec", resumes)
        resume_summary(name, resumes)
        write_words(args.out / f"{name}_paired.vec", words, tags=PAIRED_TAGS, contexts=PAIRED_TAGS)
        summary(f"{name}_paired", words)
    print(f"gen: {CONFIRMED['checked']} failures confirmed by brute force")


if __name__ == "__main__":
    main()
