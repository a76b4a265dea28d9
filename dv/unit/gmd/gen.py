#!/usr/bin/env python3
"""Soft engine unit test vectors from the algorithm model."""

import argparse
import pathlib
import random
import sys

REPO = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "algo"))
import gmd_algo as algo  # noqa: E402
from words import codeword, corrupt, least_reliable  # noqa: E402


SEED = 20261104
LANES = algo.LANES
RANDOM_PASSES = 160


def say(text):
    print(f"gen-gmd: {text}", flush=True)


def random_code(rng):
    n = rng.choice([16, 17, 31, 32, 33, 64, 100, 200, 224, 225, 255, 256, rng.randint(16, 256)])
    check = rng.randint(2, min(32, n - 1))
    punct = 0
    if rng.random() < 0.35:
        punct = rng.getrandbits(check)
    if n == 256 and rng.random() < 0.5:
        punct &= ~(1 << (check - 1))
    return algo.Code(n, check, rng.randrange(256), punct)


def hexes(values):
    return " ".join(f"{int(v):02x}" for v in values)


class Pass:
    """One soft pass with its inputs and every expected output."""

    def __init__(self, name, code, word, rel, rng):
        for t in code.held():
            word[t] = 0
        self.name = name
        self.code = code
        self.word = word
        self.rel = rel
        self.result = algo.soft_pass(code, word, rel)
        self.tag = rng.randrange(16)
        self.queue = rng.randrange(4)
        self.slot = rng.randrange(24)
        self.policy = rng.choice([1, 2])
        self.thresh = rng.randrange(16)
        self.accept = rng.choice([0, 0x1FFF, rng.randrange(1, 0x1FFF)])
        self.park = rng.randrange(2)
        self.ctx = rng.randrange(16)
        self.check_candidates()

    def check_candidates(self):
        """A full root count must give a codeword, as the value formulas assume."""
        for candidate in self.result.candidates:
            if not candidate.valid and candidate.reason == "corrected word fails the syndrome check":
                sys.exit(f"gen-gmd: FAIL: {self.name}: model candidate m={candidate.m} fails its check")

    def write(self, out):
        code = self.code
        result = self.result
        start = result.start
        run = result.tail
        rows = (code.n + LANES - 1) // LANES
        tail = list(start.tail) + [0] * (LANES - len(start.tail))

        out.append(f"pass {self.name}")
        out.append(f"code {code.n} {code.ext} {code.check} {code.first_root} {code.punct:08x} "
                   f"{len(code.held())} {algo.last_attempt(code)} {len(run.script)} {len(run.checkpoints)} {rows}")
        out.append(f"job {self.tag} {self.queue} {self.slot} {self.policy} {self.thresh} {self.accept} "
                   f"{self.park} {self.ctx}")
        out.append("tail " + hexes(tail))
        out.append("tau " + hexes(start.locations))
        out.append("sigma " + hexes(start.sigma))
        out.append("deriv " + hexes(start.derivative))
        out.append("poly " + hexes(list(start.locator) + [0] * (LANES + 1 - len(start.locator))))
        out.append(f"script {len(run.script)} " + " ".join(f"{s.encode():08x}" for s in run.script))
        for checkpoint in run.checkpoints:
            out.append(f"cp {checkpoint.m} {checkpoint.steps} {checkpoint.low} {checkpoint.order}")
        for checkpoint in run.checkpoints:
            values = run.values[checkpoint.m]
            out.append(f"tv {checkpoint.m} " + " ".join(hexes(v) for v in values))
        for row, checkpoint, roots, values in algo.body_beats(code, start.tail, run.checkpoints, result.body):
            out.append(f"bv {row} {checkpoint.m} {roots:08x} " + " ".join(hexes(v) for v in values))
        for candidate in result.candidates:
            fields = [f"cand {candidate.m} {int(candidate.valid)}"]
            errors = sorted(candidate.errors.items()) if candidate.valid else []
            erased = sorted(candidate.erased_values.items()) if candidate.valid else []
            fields.append(str(len(errors)))
            fields += [f"{t} {v:02x}" for t, v in errors]
            fields.append(str(len(erased)))
            fields += [f"{t} {v:02x}" for t, v in erased]
            out.append(" ".join(fields))


def worst_case_passes(rng):
    """RS(255,223) words of the schedule test, the longest scripts."""
    passes = []
    for index in range(8):
        code = algo.Code(255, 32, rng.randrange(256))
        rel = [rng.randint(4, 15) for _ in range(code.n)]
        word = codeword(code, rng)
        kind = index % 4
        if kind == 0:
            wrong = least_reliable(code, rel, 32)
        elif kind == 1:
            wrong = rng.sample(range(code.n), 16)
        elif kind == 2:
            wrong = rng.sample(range(code.n), 20)
        else:
            wrong = rng.sample(least_reliable(code, rel, 32), 16)
        corrupt(word, wrong, rng)
        passes.append(Pass(f"worst_{index}", code, word, rel, rng))
    return passes


def special_passes(rng):
    passes = []

    # Error-free words take no step and close every attempt at once
    for n, check in [(255, 32), (255, 31), (40, 7), (256, 16)]:
        code = algo.Code(n, check, rng.randrange(256))
        rel = [rng.randrange(16) for _ in range(n)]
        passes.append(Pass(f"clean_{n}_{check}", code, codeword(code, rng), rel, rng))

    # One error deep in the tail leaves a long run of zero discrepancies
    for lane in [31, 20, 5]:
        code = algo.Code(255, 32, rng.randrange(256))
        rel = [rng.randrange(16) for _ in range(code.n)]
        word = codeword(code, rng)
        corrupt(word, [algo.tail_positions(code, rel)[lane]], rng)
        passes.append(Pass(f"zero_run_lane_{lane}", code, word, rel, rng))

    # Errors only in the head
    code = algo.Code(200, 20, rng.randrange(256))
    rel = [rng.randrange(16) for _ in range(code.n)]
    word = codeword(code, rng)
    head = algo.newton_order(code, rel)[:code.k]
    corrupt(word, rng.sample(head, 6), rng)
    passes.append(Pass("head_errors", code, word, rel, rng))

    # Every check symbol held back, d-1 erasures and no errors
    for n, check in [(255, 32), (64, 9), (256, 12)]:
        code = algo.Code(n, check, rng.randrange(256), (1 << check) - 1)
        rel = [rng.randrange(16) for _ in range(n)]
        passes.append(Pass(f"all_held_{n}_{check}", code, codeword(code, rng), rel, rng))

    # d-1 least reliable symbols right, the rest clean
    code = algo.Code(255, 32, rng.randrange(256), 0x0000FF00)
    rel = [rng.randint(8, 15) for _ in range(code.n)]
    passes.append(Pass("held_some_clean", code, codeword(code, rng), rel, rng))

    # Too many errors
    for count in [30, 60]:
        code = algo.Code(255, 32, rng.randrange(256))
        rel = [rng.randrange(16) for _ in range(code.n)]
        word = codeword(code, rng)
        corrupt(word, rng.sample(range(code.n), count), rng)
        passes.append(Pass(f"too_many_{count}", code, word, rel, rng))

    # RS(255,224) with 16 errors, one at the least reliable symbol
    code = algo.Code(255, 31, rng.randrange(256))
    rel = [rng.randint(6, 15) for _ in range(code.n)]
    weakest = rng.randrange(code.n)
    rel[weakest] = 0
    word = codeword(code, rng)
    others = rng.sample([t for t in range(code.n) if t != weakest], 15)
    corrupt(word, [weakest] + others, rng)
    passes.append(Pass("odd_check_16_errors", code, word, rel, rng))

    # The extension symbol in the tail, at location 0
    for wrong in [True, False]:
        code = algo.Code(256, rng.choice([8, 17, 32]), rng.randrange(256))
        rel = [rng.randint(3, 15) for _ in range(code.n)]
        rel[algo.EXT_POSITION] = 0
        word = codeword(code, rng)
        errors = rng.sample(range(255), code.check // 3)
        if wrong:
            errors.append(algo.EXT_POSITION)
        corrupt(word, errors, rng)
        passes.append(Pass(f"ext_in_tail_{int(wrong)}", code, word, rel, rng))

    # Equal reliabilities across the tail boundary
    code = algo.Code(120, 16, rng.randrange(256))
    rel = [7 if rng.random() < 0.6 else rng.randrange(16) for _ in range(code.n)]
    word = codeword(code, rng)
    corrupt(word, rng.sample(range(code.n), 9), rng)
    passes.append(Pass("rel_ties", code, word, rel, rng))

    # Shortest codes
    for check in [2, 3]:
        for punct in [0, 1]:
            code = algo.Code(16, check, rng.randrange(256), punct)
            rel = [rng.randrange(16) for _ in range(code.n)]
            word = codeword(code, rng)
            corrupt(word, rng.sample(range(code.n), 1), rng)
            passes.append(Pass(f"short_{check}_{punct}", code, word, rel, rng))

    # An attempt of odd order with a zero of Lambda in the head
    passes.append(odd_order_root_pass(rng))
    return passes


def odd_order_root_pass(rng):
    """A short word whose attempt of odd order has a zero of Lambda at a head position.

    Odd orders are rare, so short codes are drawn until one turns up. The roots of such an
    attempt must not be reported.
    """
    for _ in range(100000):
        code = algo.Code(rng.randint(16, 40), rng.randint(2, 8), rng.randrange(256))
        rel = [rng.randrange(16) for _ in range(code.n)]
        word = codeword(code, rng)
        corrupt(word, rng.sample(range(code.n), rng.randint(1, 10)), rng)
        tail = algo.tail_positions(code, rel)
        start = algo.erasure_decoder(code, algo.syndromes(code, word), tail)
        run = algo.tail_row(code, start)
        if not any(not c.has_locator for c in run.checkpoints):
            continue
        body = algo.body_rows(code, run.script, run.checkpoints)
        for checkpoint in run.checkpoints:
            locator = body[checkpoint.m][algo.BODY_LAMBDA]
            if not checkpoint.has_locator and any(
                    locator[t] == 0 for t in range(code.n) if t not in set(tail)):
                return Pass("odd_order_head_root", code, word, rel, rng)
    sys.exit("gen-gmd: FAIL: no word with a head root at an odd order found")


def random_passes(rng, count):
    passes = []
    for index in range(count):
        code = random_code(rng)
        rel = [rng.randrange(16) for _ in range(code.n)]
        word = codeword(code, rng)
        count_errors = rng.randint(0, code.check + 4)
        weak = least_reliable(code, rel, code.check + 8)
        wrong = set()
        for _ in range(count_errors):
            pool = weak if rng.random() < 0.6 else range(code.n)
            wrong.add(rng.choice(list(pool)))
        corrupt(word, sorted(wrong - set(code.held())), rng)
        passes.append(Pass(f"random_{index}", code, word, rel, rng))
    return passes


def write_set(folder, name, passes):
    lines = [f"passes {len(passes)}"]
    for one in passes:
        one.write(lines)
    (folder / f"{name}.vec").write_text("\n".join(lines) + "\n")
    steps = [len(p.result.tail.script) for p in passes]
    valid = sum(1 for p in passes for c in p.result.candidates if c.valid)
    say(f"{name}: {len(passes)} passes, steps {min(steps)} to {max(steps)}, {valid} valid candidates")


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
    write_set(args.out, "random", random_passes(rng, args.passes))
    say("done")


if __name__ == "__main__":
    main()
