#!/usr/bin/env python3
"""Soft decision unit test vectors from the algorithm model."""

import argparse
import pathlib
import random
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "algo"))
import gmd_algo as algo  # noqa: E402
from reference import reference_decode  # noqa: E402
from words import codeword, corrupt, least_reliable  # noqa: E402


SEED = 20261221
LANES = algo.LANES
RANDOM_PASSES = 200

RES_CORRECTED_SOFT = 0x02
RES_FAILED = 0x03
RES_FAILED_PARKED = 0x04

OP_DECODE = 3
OP_RESUME = 4


def say(text):
    print(f"gen-sel: {text}", flush=True)


def fail(text):
    sys.exit(f"gen-sel: FAIL: {text}")


# ---------------------------------------------------------------- codes and words

def channel_rel(code, rng, wrong, uniform=False, noise=0.15):
    """Reliabilities of a word: mostly 15 with low values at the errors, or uniform."""
    if uniform:
        return [rng.randrange(16) for _ in range(code.n)]
    rel = [15 if rng.random() >= noise else rng.randint(5, 14) for _ in range(code.n)]
    for t in wrong:
        rel[t] = rng.randint(0, 4)
    return rel


def with_accept(code, accept):
    return algo.Code(code.n, code.check, code.first_root, code.punct, accept)


def random_accept(rng):
    return rng.choice([algo.ACCEPT_FORNEY, algo.ACCEPT_ALWAYS, rng.randint(1, 900)])


def random_code(rng):
    n = rng.choice([16, 17, 31, 32, 33, 64, 100, 200, 224, 225, 255, 256, rng.randint(16, 256)])
    check = rng.randint(2, min(32, n - 1))
    punct = 0
    if rng.random() < 0.35:
        punct = rng.getrandbits(check)
        if rng.random() < 0.6:
            punct &= rng.getrandbits(check)
    return algo.Code(n, check, rng.randrange(256), punct, random_accept(rng))


def hexes(values, width=2):
    return " ".join(f"{int(v):0{width}x}" for v in values)


def padded(values, length):
    return list(values) + [0] * (length - len(values))


# ---------------------------------------------------------------- one pass

class Stats:

    def __init__(self):
        self.passes = 0
        self.attempts = 0
        self.reference_valid = 0
        self.decisions = 0
        self.corrected = 0
        self.failed = 0
        self.sent_found = 0
        self.ambiguous = 0
        self.mismatches = []


STATS = Stats()


class Pass:
    """One soft pass with its inputs and the expected output of bth_sel.

    A RESUME pass comes with the Newton order of the combined word, which is not re-sorted.
    base_cps is the checkpoint count of the context's last pass when that pass is in the
    same set, and the pass then carries body beats only for the checkpoints from there up.
    """

    def __init__(self, name, code, word, rel, rng, sent=None, order=None, op=OP_DECODE, mask=0, park=None,
                 base_cps=0):
        word = list(word)
        rel = list(rel)
        for t in code.held():
            word[t] = 0
            rel[t] = 0
        self.name = name
        self.code = code
        self.word = word
        self.rel = rel
        self.sent = sent
        self.order = order if order is not None else algo.newton_order(code, rel)
        self.result = algo.soft_pass_ordered(code, word, rel, self.order)
        self.tag = rng.randrange(16)
        self.queue = rng.randrange(4)
        self.policy = rng.choice([1, 2])
        self.thresh = rng.randrange(16)
        self.op = op
        self.mask = mask
        self.park = (rng.randrange(2) if park is None else park) if op == OP_DECODE else 0
        self.ctx = rng.randrange(16)
        self.base_cps = base_cps
        self.expected = self.chosen

    def failed_result(self):
        """FAILED_PARKED for a job that may park while a position is still held back, else FAILED."""
        may_park = self.op == OP_RESUME or (self.op == OP_DECODE and self.park)
        return RES_FAILED_PARKED if may_park and self.code.held() else RES_FAILED

    @property
    def chosen(self):
        return self.result.decision.candidate

    def choice_order(self):
        """Accepted candidates in the order the unit tries them."""
        accepted = [c for c in self.result.candidates if self.accepted(c)]
        order = sorted((c for c in accepted if c.m > 0), key=lambda c: (c.gd, -c.m))
        return order + [c for c in accepted if c.m == 0]

    def tamper(self, candidate, rng):
        """Spoil one value of a candidate so that its corrected word fails the syndrome check.

        The changed positions stay the same, so the distance and the choice order do not move.
        Returns False when the candidate changes nothing.
        """
        code = self.code
        start = self.result.start
        tail_set = set(start.tail)
        head = [t for t in candidate.errors if t not in tail_set]
        tail_lanes = [j for j in range(candidate.m) if start.tail[j] in candidate.errors]
        erased = [j for j in range(candidate.m, code.check) if candidate.erased_values.get(start.tail[j], 0)]
        if head:
            t = rng.choice(head)
            self.result.body[candidate.m][algo.BODY_K][t] ^= rng.randrange(1, 256)
        elif tail_lanes:
            j = rng.choice(tail_lanes)
            self.result.tail.values[candidate.m][algo.TAIL_DDELTA][j] ^= rng.randrange(1, 256)
        elif erased:
            # The unit takes the d-1 attempt's values from the starting row, which its
            # checkpoint equals by construction, so that attempt is spoiled there
            j = rng.choice(erased)
            if candidate.m == 0:
                values = self.result.start.sigma
            else:
                values = self.result.tail.values[candidate.m][algo.TAIL_DELTA]
            values[j] = rng.choice([v for v in range(1, 256) if v != values[j]])
        else:
            return False
        return True

    def accepted(self, candidate):
        code = self.code
        return candidate.valid and (code.accept == algo.ACCEPT_ALWAYS or candidate.gd < code.accept_limit())

    def check_reference(self):
        """Every attempt against reedsolo, and the decision rebuilt from reedsolo's attempts."""
        code = self.code
        word = self.word
        order = self.order
        STATS.passes += 1
        entries = []
        for candidate in self.result.candidates:
            erased = set(order[code.n - candidate.erasures:]) if candidate.erasures else set()
            expected = reference_decode(code, word, erased)
            STATS.attempts += 1
            where = f"{self.name} {code.describe()} m={candidate.m}"
            if expected is None:
                if candidate.valid:
                    STATS.mismatches.append(f"{where}: model has a candidate, reedsolo none")
                continue
            STATS.reference_valid += 1
            if not candidate.valid:
                STATS.mismatches.append(f"{where}: reedsolo decodes, model says {candidate.reason}")
                continue
            if candidate.word != expected:
                STATS.mismatches.append(f"{where}: model and reedsolo codewords differ")
            changed = sum(1 for t in range(code.n) if expected[t] != word[t] and t not in erased)
            if candidate.degree != changed:
                STATS.mismatches.append(f"{where}: {candidate.degree} errors, reedsolo {changed}")
            gd = algo.generalized_distance(code, expected, word, self.rel)
            if gd != self.distance(candidate):
                STATS.mismatches.append(f"{where}: distance {gd}, unit formula {self.distance(candidate)}")
            entries.append((gd, candidate.m, candidate.erasures, expected))

        # Decision rules applied to the reedsolo attempts
        limit = code.accept_limit()
        accepted = [e for e in entries if code.accept == algo.ACCEPT_ALWAYS or e[0] < limit]
        checked = [e for e in accepted if e[2] < code.check]
        fallback = [e for e in accepted if e[2] == code.check]
        if checked:
            best = min(checked, key=lambda e: (e[0], -e[1]))
        else:
            best = fallback[0] if fallback else None
        STATS.decisions += 1
        got = None if self.chosen is None else (self.chosen.m, self.chosen.gd)
        want = None if best is None else (best[1], best[0])
        if got != want:
            STATS.mismatches.append(f"{self.name} {code.describe()}: decision {got}, reedsolo rules {want}")
        if self.chosen is None:
            STATS.failed += 1
        else:
            STATS.corrected += 1
            if self.sent is not None and self.chosen.word == self.sent:
                STATS.sent_found += 1
        distinct = len({tuple(e[3]) for e in accepted})
        if distinct > 1:
            STATS.ambiguous += 1
            say(f"{self.name}: {len(accepted)} accepted attempts give {distinct} different codewords")

    def distance(self, candidate):
        """GD as the unit forms it, from the reliability sum and the changed positions."""
        code = self.code
        rel_sum = sum(self.rel)
        changed = set(candidate.errors) | {t for t, v in candidate.erased_values.items() if v}
        return algo.REL_MAX * code.n - rel_sum + 2 * sum(self.rel[t] for t in changed)

    def write(self, out):
        code = self.code
        result = self.result
        start = result.start
        run = result.tail
        rows = (code.n + LANES - 1) // LANES
        synd = algo.syndromes(code, self.word)
        tail_rel = [self.rel[t] for t in start.tail]

        out.append(f"pass {self.name}")
        out.append(f"code {code.n} {code.ext} {code.check} {code.first_root} {code.punct:08x} "
                   f"{len(code.held())} {algo.last_attempt(code)} {len(run.script)} {len(run.checkpoints)} "
                   f"{rows} {code.accept} {self.base_cps}")
        out.append(f"job {self.tag} {self.queue} {self.policy} {self.thresh} {self.park} {self.ctx} "
                   f"{self.op} {self.mask:08x}")
        out.append("synd " + hexes(padded(synd, LANES)))
        out.append(f"relsum {sum(self.rel)}")
        out.append("tailrel " + hexes(padded(tail_rel, LANES), 1))
        out.append("tail " + hexes(padded(start.tail, LANES)))
        out.append("tau " + hexes(start.locations))
        out.append("sigma " + hexes(start.sigma))
        out.append("deriv " + hexes(start.derivative))
        out.append("poly " + hexes(padded(start.locator, LANES + 1)))
        for checkpoint in run.checkpoints:
            values = run.values[checkpoint.m]
            out.append(f"tv {checkpoint.m} {checkpoint.steps} {checkpoint.low} {checkpoint.order} "
                       + " ".join(hexes(v) for v in values))
        new_checkpoints = run.checkpoints[self.base_cps:]
        for row, checkpoint, roots, values in algo.body_beats(code, start.tail, new_checkpoints, result.body):
            out.append(f"bv {row} {checkpoint.m} {roots:08x} " + " ".join(hexes(v) for v in values))
        out.append("word " + hexes(self.word))
        out.append("rel " + hexes(self.rel, 1))
        chosen = self.expected
        if chosen is None:
            out.append(f"expect {self.failed_result()} 0 0 0 -1")
        else:
            out.append(f"expect {RES_CORRECTED_SOFT} {chosen.degree} {chosen.erasures} {chosen.gd} {chosen.m}")
            out.append("data " + hexes(chosen.word[:code.k]))


# ---------------------------------------------------------------- pass sets

def worst_case_passes(rng):
    """RS(255,223) words with the longest scripts, every acceptance limit."""
    passes = []
    for index in range(12):
        kind = index % 3
        code = algo.Code(255, 32, rng.randrange(256), 0, [algo.ACCEPT_ALWAYS, algo.ACCEPT_FORNEY,
                                                          rng.randint(300, 700)][index // 3 % 3])
        sent = codeword(code, rng)
        word = list(sent)
        if kind == 0:
            rel = channel_rel(code, rng, [])
            wrong = least_reliable(code, rel, 32)
        else:
            wrong = rng.sample(range(code.n), 16 if kind == 1 else 20)
            rel = channel_rel(code, rng, wrong)
        corrupt(word, wrong, rng)
        passes.append(Pass(f"worst_{index}", code, word, rel, rng, sent))
    return passes


def d1_only_pass(rng, name, accept):
    """A word that only the d-1 attempt decodes: the tail all wrong, the head all reliable."""
    for _ in range(2000):
        n = rng.choice([255, 120, 40])
        check = rng.choice([8, 9, 16, 32]) if n > 40 else rng.choice([4, 5, 8])
        code = algo.Code(n, check, rng.randrange(256), 0, accept)
        rel = [15] * n
        sent = codeword(code, rng)
        word = list(sent)
        weak = rng.sample(range(n), check)
        for t in weak:
            rel[t] = rng.randint(0, 1)
        corrupt(word, weak, rng)
        one = Pass(name, code, word, rel, rng, sent)
        if one.chosen is not None and one.chosen.m == 0 and all(
                not c.valid for c in one.result.candidates if c.m > 0):
            return one
    fail(f"{name}: no word found that only the d-1 attempt decodes")


def special_passes(rng):
    passes = []

    # Error-free words
    for n, check in [(255, 32), (255, 31), (40, 7), (256, 16)]:
        code = algo.Code(n, check, rng.randrange(256))
        rel = channel_rel(code, rng, [], n == 40)
        sent = codeword(code, rng)
        passes.append(Pass(f"clean_{n}_{check}", code, sent, rel, rng, sent))

    # Every check symbol held back, d-1 erasures and no errors
    for n, check in [(255, 32), (64, 9), (256, 12), (16, 2)]:
        accept = algo.ACCEPT_ALWAYS if n in (256, 16) else algo.ACCEPT_FORNEY
        code = algo.Code(n, check, rng.randrange(256), (1 << check) - 1, accept)
        rel = channel_rel(code, rng, [], n == 16, 0.0)
        sent = codeword(code, rng)
        passes.append(Pass(f"all_held_{n}_{check}", code, sent, rel, rng, sent))

    # Too many errors under Forney's limit, then under no limit
    for count in [30, 60]:
        for accept in [algo.ACCEPT_FORNEY, algo.ACCEPT_ALWAYS]:
            code = algo.Code(255, 32, rng.randrange(256), 0, accept)
            rel = [rng.randrange(16) for _ in range(code.n)]
            sent = codeword(code, rng)
            word = list(sent)
            corrupt(word, rng.sample(range(code.n), count), rng)
            passes.append(Pass(f"too_many_{count}_{accept:x}", code, word, rel, rng, sent))

    # The same word under the three kinds of limit, the middle one between two distances
    for index in range(4):
        code = algo.Code(rng.choice([255, 200, 96]), rng.choice([16, 17, 32]), rng.randrange(256))
        sent = codeword(code, rng)
        word = list(sent)
        wrong = rng.sample(range(code.n), code.check // 2 + index - 1)
        rel = channel_rel(code, rng, wrong)
        corrupt(word, wrong, rng)
        open_pass = Pass(f"limit_{index}_always", with_accept(code, algo.ACCEPT_ALWAYS), word, rel, rng, sent)
        best = open_pass.chosen.gd if open_pass.chosen else rng.randint(100, 900)
        passes.append(open_pass)
        passes.append(Pass(f"limit_{index}_forney", with_accept(code, algo.ACCEPT_FORNEY), word, rel, rng, sent))
        for limit in [best, best + 1]:
            passes.append(Pass(f"limit_{index}_{limit}", with_accept(code, limit), word, rel, rng, sent))

    # Only the d-1 attempt decodes
    passes.append(d1_only_pass(rng, "d1_only_forney", algo.ACCEPT_FORNEY))
    passes.append(d1_only_pass(rng, "d1_only_always", algo.ACCEPT_ALWAYS))

    # The extension symbol wrong, erased (least reliable) and held back
    for case in ["wrong", "erased", "held", "right"]:
        check = rng.choice([8, 17, 32])
        punct = (1 << (check - 1)) if case == "held" else 0
        code = algo.Code(256, check, rng.randrange(256), punct)
        sent = codeword(code, rng)
        word = list(sent)
        errors = rng.sample(range(255), check // 4)
        rel = channel_rel(code, rng, errors, noise=0.03)
        if case == "erased":
            rel[algo.EXT_POSITION] = 0
        if case == "wrong":
            rel[algo.EXT_POSITION] = 9
            errors.append(algo.EXT_POSITION)
        elif case == "erased":
            errors.append(algo.EXT_POSITION)
        corrupt(word, errors, rng)
        passes.append(Pass(f"ext_{case}", code, word, rel, rng, sent))

    # Equal reliabilities across the tail boundary
    for index in range(3):
        code = algo.Code(120, 16 + index, rng.randrange(256), 0, random_accept(rng))
        rel = [7 if rng.random() < 0.7 else rng.randrange(16) for _ in range(code.n)]
        sent = codeword(code, rng)
        word = list(sent)
        corrupt(word, rng.sample(range(code.n), 7), rng)
        passes.append(Pass(f"rel_ties_{index}", code, word, rel, rng, sent))

    # Shortest codes, odd and even d-1
    for check in [2, 3]:
        for punct in [0, 1]:
            code = algo.Code(16, check, rng.randrange(256), punct, random_accept(rng))
            sent = codeword(code, rng)
            word = list(sent)
            wrong = rng.sample(range(code.k), 1)
            rel = channel_rel(code, rng, wrong)
            corrupt(word, wrong, rng)
            passes.append(Pass(f"short_{check}_{punct}", code, word, rel, rng, sent))

    # Punctured words with errors
    for index in range(4):
        check = rng.choice([9, 16, 23, 32])
        accept = algo.ACCEPT_ALWAYS if index % 2 else algo.ACCEPT_FORNEY
        code = algo.Code(rng.choice([64, 255, 256]), check, rng.randrange(256), rng.getrandbits(check) & 0x0F0F0F0F,
                         accept)
        sent = codeword(code, rng)
        word = list(sent)
        room = check - len(code.held())
        wrong = rng.sample([t for t in range(code.n) if t not in code.held()], max(1, room // 2))
        rel = channel_rel(code, rng, wrong, noise=0.02)
        corrupt(word, wrong, rng)
        passes.append(Pass(f"punct_{index}", code, word, rel, rng, sent))
    return passes


def tampered_passes(rng):
    """Words whose first choices fail the syndrome check, so the unit must fall back."""
    passes = []
    plans = [1] * 8 + [2] * 3 + ["all"] * 3
    for index, spoil in enumerate(plans):
        for _ in range(500):
            code = algo.Code(rng.choice([255, 200, 64, 256]), rng.choice([8, 12, 16, 17, 32]), rng.randrange(256),
                             0, algo.ACCEPT_ALWAYS)
            sent = codeword(code, rng)
            word = list(sent)
            wrong = rng.sample(range(code.n), rng.randint(1, code.check // 2 + 2))
            rel = channel_rel(code, rng, wrong)
            corrupt(word, wrong, rng)
            one = Pass(f"tamper_{index}_{spoil}", code, word, rel, rng, sent)
            order = one.choice_order()
            count = len(order) if spoil == "all" else spoil
            if len(order) < count + (0 if spoil == "all" else 1) or len(order) > 6:
                continue
            if all(one.tamper(c, rng) for c in order[:count]):
                one.expected = order[count] if count < len(order) else None
                passes.append(one)
                break
        else:
            fail(f"no word found for tampered pass {index}")
    return passes


def random_passes(rng, count):
    passes = []
    for index in range(count):
        code = random_code(rng)
        sent = codeword(code, rng)
        word = list(sent)
        count_errors = rng.randint(0, min(code.check + 4, code.n))
        wrong = set(rng.sample(range(code.n), count_errors)) - set(code.held())
        rel = channel_rel(code, rng, wrong, rng.random() < 0.25)
        corrupt(word, sorted(wrong), rng)
        passes.append(Pass(f"random_{index}", code, word, rel, rng, sent))
        if index % 50 == 49:
            say(f"random: {index + 1} of {count} passes")
    return passes


def failing_code(rng, punct_bits):
    """A Forney-limited code with the given number of held-back check symbols."""
    check = rng.choice([6, 8, 12, 16, 32])
    n = rng.choice([64, 120, 255, 256])
    punct = 0
    for i in rng.sample(range(check), punct_bits):
        punct |= 1 << i
    return algo.Code(n, check, rng.randrange(256), punct, algo.ACCEPT_FORNEY)


def decode_park_pass(rng, name, punct_bits, park, fail_wanted):
    """A DECODE with or without PARK that fails, or is corrected, with some positions held back."""
    for _ in range(500):
        code = failing_code(rng, punct_bits)
        sent = codeword(code, rng)
        word = list(sent)
        if fail_wanted:
            wrong = rng.sample(range(code.n), min(code.check + 2, code.k))
            rel = [rng.randrange(16) for _ in range(code.n)]
        else:
            wrong = rng.sample([t for t in range(code.k)], 1)
            rel = channel_rel(code, rng, wrong, noise=0.0)
        corrupt(word, wrong, rng)
        one = Pass(name, code, word, rel, rng, sent, park=park)
        if (one.chosen is None) == fail_wanted:
            return one
    fail(f"{name}: no word found")


def resume_pass(rng, name, release_all, fail_wanted):
    """A RESUME of a parked DECODE, the combined word in the resume order.

    The decision of the fresh pass in that order is checked against the model's resume from
    the parked state.
    """
    for _ in range(4000):
        code = failing_code(rng, rng.randint(2, 4))
        sent = codeword(code, rng)
        word = list(sent)
        if fail_wanted:
            wrong = rng.sample(range(code.k), min(code.check + 2, code.k))
            rel = [rng.randrange(16) for _ in range(code.n)]
        else:
            wrong = rng.sample(range(code.k), rng.randint(1, code.check // 2))
            rel = channel_rel(code, rng, wrong, noise=0.05)
        corrupt(word, wrong, rng)
        held = code.held()
        for t in held:
            word[t] = 0
            rel[t] = 0
        first = algo.soft_pass(code, word, rel)
        if not algo.parks(code, first):
            continue

        # Release every held-back symbol or only some of them
        bits = [i for i in range(code.check) if (code.punct >> i) & 1]
        chosen_bits = bits if release_all else rng.sample(bits, rng.randint(1, len(bits) - 1))
        mask = sum(1 << i for i in chosen_bits)
        positions = [code.k + i for i in sorted(chosen_bits)]
        new_symbols = [sent[t] for t in positions]
        new_rel = [rng.randrange(16) if fail_wanted else rng.randint(12, 15) for _ in positions]
        resumed = algo.resume(algo.park(code, word, rel, first), new_symbols, new_rel, mask)

        # Combined word and its resume order
        new_code = resumed.code
        combined = list(word)
        combined_rel = list(rel)
        for t, symbol, reliability in zip(positions, new_symbols, new_rel):
            combined[t] = symbol
            combined_rel[t] = reliability
        received = [t for t in algo.newton_order(code, rel) if t not in held]
        arrived = sorted(positions, key=lambda t: (-combined_rel[t], t))
        still = [t for t in held if t not in positions]
        order = received + arrived + still
        if order[new_code.k:] != list(resumed.order):
            fail(f"{name}: resume order differs from the model's")
        one = Pass(name, new_code, combined, combined_rel, rng, sent, order=order, op=OP_RESUME,
                   mask=mask)
        fresh = None if one.chosen is None else (one.chosen.m, one.chosen.gd)
        kept = None if resumed.decision.candidate is None else (resumed.decision.candidate.m,
                                                                resumed.decision.candidate.gd)
        if fresh != kept:
            fail(f"{name}: fresh pass decides {fresh}, the model's resume {kept}")
        if (one.chosen is None) == fail_wanted:
            return one
    fail(f"{name}: no word found")


def park_passes(rng):
    """DECODE with PARK and RESUME, with and without positions still held back."""
    passes = []
    for index in range(4):
        passes.append(decode_park_pass(rng, f"park_held_{index}", rng.randint(1, 3), 1, True))
    for index in range(2):
        passes.append(decode_park_pass(rng, f"park_none_held_{index}", 0, 1, True))
        passes.append(decode_park_pass(rng, f"no_park_held_{index}", rng.randint(1, 3), 0, True))
        passes.append(decode_park_pass(rng, f"park_corrected_{index}", rng.randint(1, 3), 1, False))
    for index in range(3):
        passes.append(resume_pass(rng, f"resume_held_{index}", False, True))
    for index in range(2):
        passes.append(resume_pass(rng, f"resume_last_{index}", True, True))
    for index in range(2):
        passes.append(resume_pass(rng, f"resume_corrected_{index}", index == 1, False))
    return passes


# ---------------------------------------------------------------- context chains

def is_old(one, candidate):
    return candidate.m // 2 < one.base_cps


def old_head_winner(one):
    """The decision of a RESUME is an old attempt with an error in the head."""
    chosen = one.chosen
    if chosen is None or not is_old(one, chosen):
        return False
    tail = set(one.result.start.tail)
    return any(t not in tail for t in chosen.errors)


def resume_step(rng, name, previous, parked, batch, head):
    """RESUME of a parked context as a fresh pass of the combined word in the resume order.

    The model's resume from the parked state must decide as the fresh pass does. The fresh
    pass must also repeat the last pass's checkpoints and body values, because the unit takes
    the old candidates' head parts from the context instead of body beats.
    """
    positions, symbols, rels = batch
    code = parked.code
    mask = sum(1 << (t - code.k) for t in positions)
    resumed = algo.resume(parked, symbols, rels, mask)
    combined = list(parked.word)
    combined_rel = list(parked.rel)
    for t, symbol, reliability in zip(positions, symbols, rels):
        combined[t] = symbol
        combined_rel[t] = reliability
    base = len(previous.result.tail.checkpoints)
    one = Pass(name, resumed.code, combined, combined_rel, rng, previous.sent, order=head + list(resumed.order),
               op=OP_RESUME, mask=mask, base_cps=base)
    if one.result.tail.checkpoints[:base] != previous.result.tail.checkpoints:
        fail(f"{name}: the fresh pass does not repeat the checkpoints of the last pass")
    for checkpoint in previous.result.tail.checkpoints:
        for index in range(3):
            if not np.array_equal(one.result.body[checkpoint.m][index], previous.result.body[checkpoint.m][index]):
                fail(f"{name}: body values of attempt {checkpoint.m} differ from the last pass")
    fresh = None if one.chosen is None else (one.chosen.m, one.chosen.gd)
    kept = None if resumed.decision.candidate is None else (resumed.decision.candidate.m,
                                                            resumed.decision.candidate.gd)
    if fresh != kept:
        fail(f"{name}: fresh pass decides {fresh}, the model's resume {kept}")
    return one, resumed.parked


def chain(rng, name, code, sent, word, rel, batches):
    """A DECODE with PARK, then one RESUME a batch while the last pass parks.

    A batch is (positions in increasing order, symbols, reliabilities).
    """
    first = Pass(f"{name}_decode", code, word, rel, rng, sent, park=1)
    passes = [first]
    parked = algo.park(code, first.word, first.rel, first.result)
    head = first.order[:code.k]
    for index, batch in enumerate(batches):
        if passes[-1].failed_result() != RES_FAILED_PARKED or passes[-1].chosen is not None:
            break
        one, parked = resume_step(rng, f"{name}_resume_{index}", passes[-1], parked, batch, head)
        passes.append(one)
    return passes


def batches_of(rng, code, sent, count, quiet):
    """Held-back positions in count batches. The quiet batches before the last keep the word
    parked with symbols at reliability 0 or wrong symbols."""
    held = list(code.held())
    rng.shuffle(held)
    cuts = sorted(rng.sample(range(1, len(held)), count - 1)) if count > 1 else []
    groups = [sorted(held[a:b]) for a, b in zip([0] + cuts, cuts + [len(held)])]
    batches = []
    for index, group in enumerate(groups):
        last = index == len(groups) - 1
        symbols = []
        rels = []
        for t in group:
            wrong = rng.random() < (0.5 if quiet and not last else 0.15)
            symbols.append(sent[t] ^ rng.randrange(1, 256) if wrong else sent[t])
            rels.append(0 if quiet and not last and not wrong else rng.randrange(16))
        batches.append((group, symbols, rels))
    return batches


def chain_word(rng, code, errors, head_errors):
    """A codeword with errors, the head ones reliable and the others weak, held-back places zero."""
    sent = codeword(code, rng)
    word = list(sent)
    held = set(code.held())
    received = [t for t in range(code.n) if t not in held]
    wrong = rng.sample(received, min(errors, len(received)))
    rel = channel_rel(code, rng, wrong)
    for t in wrong[:head_errors]:
        rel[t] = rng.randint(12, 15)
    corrupt(word, wrong, rng)
    for t in held:
        word[t] = 0
        rel[t] = 0
    return sent, word, rel


def random_chain(rng, name, n=None, check=None, resumes=None, quiet=False):
    """A chain whose first pass parks, with the limit mostly at the sent codeword's distance."""
    for _ in range(400):
        size = n or rng.choice([32, 40, 64, 120, 200, 255, 256, rng.randint(20, 256)])
        checks = check or rng.randint(4, min(32, size - 1))
        held_count = rng.randint(1, min(checks - 1, 6))
        punct = sum(1 << i for i in rng.sample(range(checks), held_count))
        code = algo.Code(size, checks, rng.randrange(256), punct)
        errors = rng.randint(1, checks // 2 + 2)
        sent, word, rel = chain_word(rng, code, errors, rng.randint(0, errors))
        kind = rng.random()
        if kind < 0.7:
            accept = algo.generalized_distance(code, sent, word, rel)
        elif kind < 0.9:
            accept = algo.ACCEPT_FORNEY
        else:
            accept = rng.randint(100, 900)
        code = with_accept(code, accept)
        count = min(resumes or rng.randint(1, 3), held_count)
        passes = chain(rng, name, code, sent, word, rel, batches_of(rng, code, sent, count, quiet))
        if len(passes) > 1 and (resumes is None or len(passes) == count + 1):
            return passes
    fail(f"{name}: no chain found")


def old_head_chain(rng, name):
    """RS(40,33) with check symbol 3 held back and three head errors, the limit at the sent
    codeword's distance, so only the resumed symbol brings the old attempt 6 under it."""
    for _ in range(500):
        code = algo.Code(40, 7, rng.randrange(256), 1 << 3)
        sent = codeword(code, rng)
        word = list(sent)
        rel = [rng.randint(13, 15) for _ in range(code.n)]
        weak = rng.sample([t for t in range(code.n) if t != 36], 6)
        for t in weak:
            rel[t] = rng.randint(4, 10)
        wrong = rng.sample([t for t in range(code.n) if t != 36 and t not in weak], 3)
        corrupt(word, wrong, rng)
        word[36], rel[36] = 0, 0
        code = with_accept(code, algo.generalized_distance(code, sent, word, rel))
        passes = chain(rng, name, code, sent, word, rel, [([36], [sent[36]], [10])])
        if len(passes) == 2 and old_head_winner(passes[1]) and passes[1].chosen.word == sent:
            return passes
    fail(f"{name}: no word found")


def filler_pass(rng, name, park):
    code = random_code(rng)
    sent = codeword(code, rng)
    word = list(sent)
    wrong = set(rng.sample(range(code.n), rng.randint(0, code.check // 2 + 2))) - set(code.held())
    rel = channel_rel(code, rng, wrong)
    corrupt(word, sorted(wrong), rng)
    return Pass(name, code, word, rel, rng, sent, park=park)


def clobber_pass(rng, name, code, index, park):
    """A pass of another word of the code whose candidate at the index has head roots, to
    overwrite that candidate's roots if the unit took the wrong queue region."""
    code = with_accept(algo.Code(code.n, code.check, code.first_root, 0), algo.ACCEPT_ALWAYS)
    for _ in range(500):
        sent, word, rel = chain_word(rng, code, rng.randint(1, code.check // 2), code.check // 2)
        one = Pass(name, code, word, rel, rng, sent, park=park)
        candidate = one.result.candidates[index] if index < len(one.result.candidates) else None
        tail = set(one.result.start.tail)
        if candidate is not None and candidate.valid and any(t not in tail for t in candidate.errors):
            return one
    fail(f"{name}: no word with head roots at candidate {index}")


def chain_passes(rng):
    """Chains of several contexts interleaved with each other and with passes of other contexts
    or of none. A context freed by its last pass is preferably taken by the next new pass."""
    chains = [old_head_chain(rng, "old_head")]
    chains.append(random_chain(rng, "ext_odd", n=256, check=17, resumes=2, quiet=True))
    chains.append(random_chain(rng, "ext_even", n=256, check=12))
    chains.append(random_chain(rng, "odd", check=rng.choice([5, 9, 23]), resumes=2, quiet=True))
    for index in range(2):
        chains.append(random_chain(rng, f"several_{index}", check=rng.choice([16, 20, 32]), resumes=3, quiet=True))
    for index in range(14):
        chains.append(random_chain(rng, f"chain_{index}"))
    say(f"chain: {len(chains)} chains of {sum(len(c) for c in chains)} passes")

    sequence = []
    free = list(range(16))
    rng.shuffle(free)
    recent = []
    active = {}
    pending = list(chains)
    fillers = 0
    reused = 0
    last_owner = {}

    def claim():
        nonlocal reused
        ctx = recent.pop() if recent and rng.random() < 0.7 else free.pop() if free else recent.pop(0)
        if last_owner.get(ctx) == OP_RESUME:
            reused += 1
        return ctx

    def emit(one, ctx, holds=True):
        one.ctx = ctx
        if holds:
            last_owner[ctx] = one.op
        sequence.append(one)

    while pending or active:
        action = rng.random()
        if pending and (not active or (action < 0.35 and len(active) < 4)):
            passes = pending.pop(0)
            ctx = claim()
            emit(passes[0], ctx)
            active[ctx] = (passes, 1)
        elif action < 0.55:
            fillers += 1
            park = rng.randrange(2)
            one = filler_pass(rng, f"filler_{fillers}", park)
            if park:
                ctx = claim()
                emit(one, ctx)
                recent.append(ctx)
            else:
                emit(one, rng.randrange(16), False)
        else:
            ctx = rng.choice(sorted(active))
            passes, index = active[ctx]

            # Put passes with roots at the same candidate in front of an old winner with head
            # roots, one of them naming the same context without holding it
            if old_head_winner(passes[index]):
                fillers += 1
                cand = passes[index].chosen.m // 2
                emit(clobber_pass(rng, f"filler_{fillers}", passes[index].code, cand, 0), ctx, False)
                other = claim()
                fillers += 1
                emit(clobber_pass(rng, f"filler_{fillers}", passes[index].code, cand, 1), other)
                recent.append(other)
            emit(passes[index], ctx)
            if index + 1 == len(passes):
                del active[ctx]
                recent.append(ctx)
            else:
                active[ctx] = (passes, index + 1)

    # Confirm the cases the set must hold
    resumes = [p for p in sequence if p.op == OP_RESUME]
    wanted = {
        "old attempt with head roots chosen": sum(old_head_winner(p) for p in resumes),
        "RESUME with no new attempt": sum(p.base_cps == len(p.result.tail.checkpoints) for p in resumes),
        "context taken by a new pass after its RESUME": reused,
        "n = 256 RESUME": sum(p.code.n == 256 for p in resumes),
        "odd d-1 RESUME": sum(p.code.check % 2 for p in resumes),
        "chain with several RESUMEs": sum(sum(p.op == OP_RESUME for p in c) > 1 for c in chains),
        "old attempt chosen": sum(p.chosen is not None and is_old(p, p.chosen) for p in resumes),
        "new attempt chosen": sum(p.chosen is not None and not is_old(p, p.chosen) for p in resumes),
    }
    for what, count in wanted.items():
        say(f"chain: {what}: {count}")
        if count == 0:
            fail(f"chain set has no {what}")
    say(f"chain: {len(sequence)} passes with {fillers} passes of other contexts or none")
    return sequence


def write_set(folder, name, passes):
    lines = [f"passes {len(passes)}"]
    for one in passes:
        one.check_reference()
        one.write(lines)
    (folder / f"{name}.vec").write_text("\n".join(lines) + "\n")
    corrected = sum(1 for p in passes if p.expected is not None)
    parked = sum(1 for p in passes if p.expected is None and p.failed_result() == RES_FAILED_PARKED)
    by_m = sorted({p.expected.m for p in passes if p.expected is not None})
    say(f"{name}: {len(passes)} passes, {corrected} corrected, {len(passes) - corrected - parked} failed, "
        f"{parked} parked, chosen m in {by_m}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--passes", type=int, default=RANDOM_PASSES)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)

    write_set(args.out, "worst", worst_case_passes(rng))
    write_set(args.out, "special", special_passes(rng))
    write_set(args.out, "tamper", tampered_passes(rng))
    write_set(args.out, "random", random_passes(rng, args.passes))
    write_set(args.out, "park", park_passes(rng))
    write_set(args.out, "chain", chain_passes(rng))

    # Report the reference check
    say(f"reedsolo: {STATS.passes} passes, {STATS.attempts} attempts, {STATS.reference_valid} decodable, "
        f"{STATS.decisions} decisions compared")
    say(f"decisions: {STATS.corrected} corrected ({STATS.sent_found} to the sent codeword), {STATS.failed} failed, "
        f"{STATS.ambiguous} with different accepted codewords at different attempts")
    for text in STATS.mismatches[:20]:
        say(f"mismatch: {text}")
    if STATS.mismatches:
        fail(f"{len(STATS.mismatches)} mismatches against reedsolo")
    say("done")


if __name__ == "__main__":
    main()
