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
OP_DECODE = 0
OP_RESUME = 1
RESUME_BUDGET = 60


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

    def __init__(self, name, code, word, rel, rng, order=None):
        for t in code.held():
            word[t] = 0
        self.name = name
        self.code = code
        self.word = word
        self.rel = rel
        if order is None:
            self.result = algo.soft_pass(code, word, rel)
        else:
            self.result = algo.soft_pass_ordered(code, word, rel, order)
        self.start = self.result.start
        self.op = OP_DECODE
        self.base_cps = 0
        self.base_steps = 0
        self.budget = 0
        self.abort_after = -1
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
        start = self.start
        run = result.tail
        rows = (code.n + LANES - 1) // LANES
        tail = list(start.tail) + [0] * (LANES - len(start.tail))

        out.append(f"pass {self.name}")
        out.append(f"code {code.n} {code.ext} {code.check} {code.first_root} {code.punct:08x} "
                   f"{len(code.held())} {algo.last_attempt(code)} {len(run.script)} {len(run.checkpoints)} {rows}")
        out.append(f"job {self.tag} {self.queue} {self.slot} {self.policy} {self.thresh} {self.accept} "
                   f"{self.park} {self.ctx} {self.op} {self.base_cps} {self.budget} {self.abort_after}")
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
        for row, checkpoint, roots, values in algo.body_beats(code, start.tail, run.checkpoints[self.base_cps:],
                                                              result.body):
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


class Chain:
    """A word parked on a context and resumed in batches, with the true symbols it still holds back."""

    def __init__(self, name, code, truth, word, rel, ctx, rng):
        self.name = name
        self.truth = truth
        self.ctx = ctx
        self.resumes = 0
        self.first = Pass(f"{name}_park", code, word, rel, rng)
        self.first.park = 1
        self.first.ctx = ctx
        self.parked = algo.park(code, self.first.word, self.first.rel, self.first.result)

    @property
    def held(self):
        return self.parked.held

    def resume(self, positions, rng, wrong=(), rels=None, budget=0):
        """RESUME pass of the given positions, the wrong ones received with a flipped symbol."""
        code = self.parked.code
        positions = sorted(positions)
        symbols = [self.truth[t] ^ (rng.randrange(1, 256) if t in wrong else 0) for t in positions]
        if rels is None:
            rels = [rng.randrange(16) for _ in positions]
        mask = sum(1 << (t - code.k) for t in positions)
        resumed = algo.resume(self.parked, symbols, rels, mask)
        after = resumed.parked
        tail = resumed.order
        order = [t for t in range(code.n) if t not in set(tail)] + tail
        self.resumes += 1
        one = Pass(f"{self.name}_resume_{self.resumes}", resumed.code, list(after.word), list(after.rel), rng, order)
        one.op = OP_RESUME
        one.ctx = self.ctx
        one.base_cps = len(self.parked.checkpoints)
        one.base_steps = len(self.parked.script)
        one.budget = budget
        one.start = resumed.start
        self.check_resume(one, resumed)
        self.parked = after
        return one

    def check_resume(self, one, resumed):
        """The model's resume must equal its fresh pass in the resume order, as the test assumes."""
        fresh = one.result
        same_start = (fresh.start.tail == resumed.start.tail
                      and list(fresh.start.locator) == list(resumed.start.locator)
                      and all((getattr(fresh.start, name) == getattr(resumed.start, name)).all()
                              for name in ("locations", "sigma", "derivative")))
        script = [s.encode() for s in fresh.tail.script]
        same_run = (script[:one.base_steps] == [s.encode() for s in self.parked.script]
                    and script[one.base_steps:] == [s.encode() for s in resumed.tail.script]
                    and fresh.tail.checkpoints[:one.base_cps] == self.parked.checkpoints
                    and fresh.tail.checkpoints[one.base_cps:] == resumed.tail.checkpoints)
        same_body = all((fresh.body[c.m][i] == resumed.body[c.m][i]).all()
                        for c in resumed.tail.checkpoints for i in range(3))
        if not (same_start and same_run and same_body):
            sys.exit(f"gen-gmd: FAIL: {one.name}: model resume differs from its fresh pass")


def noise_passes(rng, count, busy, prefix):
    """First passes between the parks and resumes, parked on other contexts or holding none."""
    passes = []
    for index in range(count):
        code = random_code(rng)
        rel = [rng.randrange(16) for _ in range(code.n)]
        word = codeword(code, rng)
        corrupt(word, rng.sample(range(code.n), rng.randint(0, code.check // 2 + 1)), rng)
        one = Pass(f"{prefix}_other_{index}", code, word, rel, rng)
        if one.park and one.ctx in busy:
            # Only a parked job may name a busy context, so this pass holds none
            one.park = 0
        passes.append(one)
    return passes


def held_word(code, rng, errors, weak=False):
    """A codeword, the received word with errors at received positions, and its reliabilities."""
    truth = codeword(code, rng)
    word = list(truth)
    rel = [rng.randint(8, 15) if weak else rng.randrange(16) for _ in range(code.n)]
    received = [t for t in range(code.n) if t not in set(code.held())]
    wrong = rng.sample(received, errors)
    corrupt(word, wrong, rng)
    if weak:
        for t in wrong:
            rel[t] = rng.randint(0, 6)
    return truth, word, rel


def budget_chain(rng, ctx, errors, extra):
    """RS(255,223) with the last 8 check symbols held back, resumed with all 8 at a given extra step count.

    The new symbols are right, except on a clean word, where all 8 are wrong.
    """
    code = algo.Code(255, 32, rng.randrange(256), 0xFF << 24)
    for _ in range(50):
        truth, word, rel = held_word(code, rng, errors, weak=True)
        for t in code.held():
            word[t] = 0
        probe = algo.park(code, word, rel, algo.soft_pass(code, word, rel))
        wrong = set(code.held()) if errors == 0 else set()
        symbols = [truth[t] ^ (0x5A if t in wrong else 0) for t in code.held()]
        rels = [rng.randint(8, 15) for _ in code.held()]
        resumed = algo.resume(probe, symbols, rels, 0xFF << 24)
        if len(resumed.tail.script) == extra:
            chain = Chain(f"budget_{extra}_ctx_{ctx}", code, truth, word, rel, ctx, rng)
            chain.truth = [v ^ (0x5A if t in wrong else 0) for t, v in enumerate(truth)]
            return chain, chain.resume(code.held(), rng, rels=rels, budget=RESUME_BUDGET if extra <= 8 else 0)
    sys.exit(f"gen-gmd: FAIL: no RS(255,223) word resumes with {extra} extra steps")


def resume_passes(rng):
    """Parks and resumes in one order that the testbench keeps, other passes in between."""
    passes = []
    busy = set()

    def other(count, prefix):
        passes.extend(noise_passes(rng, count, busy, prefix))

    # The target case of 8 extra steps on 8 rows, new attempts without a step, and a long continuation
    for ctx, errors, extra in [(3, 14, 8), (9, 14, 8), (4, 12, 0), (11, 0, 40)]:
        chain, last = budget_chain(rng, ctx, errors, extra)
        passes.append(chain.first)
        busy.add(ctx)
        other(2, chain.name)
        passes.append(last)
        busy.discard(ctx)

    # Several resumes of one word, the first leaving the last attempt as it was
    code = algo.Code(255, 32, rng.randrange(256), 0xFF << 24)
    truth, word, rel = held_word(code, rng, 10, weak=True)
    chain = Chain("batches", code, truth, word, rel, 5, rng)
    passes.append(chain.first)
    busy.add(5)
    other(2, "batches")
    passes.append(chain.resume([rng.choice(chain.held)], rng))
    if passes[-1].base_cps != len(passes[-1].result.tail.checkpoints):
        sys.exit("gen-gmd: FAIL: one arrived symbol of eight made a new attempt")
    other(1, "batches")
    passes.append(chain.resume(rng.sample(chain.held, 3), rng))
    passes.append(chain.resume(rng.sample(chain.held, 2), rng))
    other(1, "batches")
    passes.append(chain.resume(chain.held, rng))

    # Reuse of the context by a new word, which parks and resumes again
    code = algo.Code(200, 20, rng.randrange(256), 0b1111 << 16)
    truth, word, rel = held_word(code, rng, 7)
    chain = Chain("reuse", code, truth, word, rel, 5, rng)
    passes.append(chain.first)
    other(1, "reuse")
    passes.append(chain.resume(chain.held, rng))
    busy.discard(5)

    # A resume aborted in its body rows frees the context, and a new word parks there
    code = algo.Code(255, 32, rng.randrange(256), 0xFF << 24)
    truth, word, rel = held_word(code, rng, 14, weak=True)
    chain = Chain("aborted", code, truth, word, rel, 6, rng)
    passes.append(chain.first)
    busy.add(6)
    other(1, "aborted")
    stopped = chain.resume(chain.held, rng)
    stopped.abort_after = len(stopped.result.tail.script) + 30
    passes.append(stopped)
    code = algo.Code(255, 32, rng.randrange(256), 0x0F << 28)
    truth, word, rel = held_word(code, rng, 13, weak=True)
    chain = Chain("after_abort", code, truth, word, rel, 6, rng)
    passes.append(chain.first)
    other(1, "after_abort")
    passes.append(chain.resume(chain.held, rng))
    busy.discard(6)

    # Two contexts interleaved, n = 256 and odd d-1 with every check symbol held back
    ext_code = algo.Code(256, 17, rng.randrange(256), ((1 << 17) - 1) & ~(1 << 16))
    truth, word, rel = held_word(ext_code, rng, 4)
    ext_chain = Chain("ext", ext_code, truth, word, rel, 0, rng)
    all_code = algo.Code(120, 15, rng.randrange(256), (1 << 15) - 1)
    truth, word, rel = held_word(all_code, rng, 3)
    all_chain = Chain("all_held", all_code, truth, word, rel, 15, rng)
    passes += [ext_chain.first, all_chain.first]
    busy |= {0, 15}
    other(2, "pair")
    passes.append(all_chain.resume(rng.sample(all_chain.held, 6), rng))
    passes.append(ext_chain.resume(rng.sample(ext_chain.held, 7), rng, wrong={ext_chain.held[2]}))
    other(1, "pair")
    passes.append(ext_chain.resume(ext_chain.held[:5], rng))
    passes.append(all_chain.resume(all_chain.held, rng))
    passes.append(ext_chain.resume(ext_chain.held, rng))
    busy -= {0, 15}

    # The extension symbol held back with one other, n = 256 and d-1 even
    ext_code = algo.Code(256, 12, rng.randrange(256), 1 << 11 | 1 << 3)
    truth, word, rel = held_word(ext_code, rng, 2)
    chain = Chain("ext_last", ext_code, truth, word, rel, 7, rng)
    passes.append(chain.first)
    busy.add(7)
    passes.append(chain.resume([ext_code.k + 11], rng))
    passes.append(chain.resume(chain.held, rng))
    busy.discard(7)

    # Random chains on random contexts, resumed in random batches
    free = [c for c in range(16) if c not in busy]
    rng.shuffle(free)
    pending = []
    for index in range(6):
        code = random_code(rng)
        while not code.held():
            code = random_code(rng)
        truth, word, rel = held_word(code, rng, rng.randint(0, code.check // 2))
        pending.append(Chain(f"chain_{index}", code, truth, word, rel, free[index], rng))
    waiting = []
    while pending or waiting:
        if pending and (not waiting or rng.random() < 0.4):
            chain = pending.pop()
            passes.append(chain.first)
            busy.add(chain.ctx)
            waiting.append(chain)
        elif rng.random() < 0.3:
            other(1, "chains")
        else:
            chain = rng.choice(waiting)
            batch = rng.sample(chain.held, rng.randint(1, len(chain.held)))
            passes.append(chain.resume(batch, rng, wrong=set(rng.sample(batch, rng.randint(0, len(batch))))))
            if not chain.held:
                waiting.remove(chain)
                busy.discard(chain.ctx)
    return passes


def write_set(folder, name, passes):
    lines = [f"passes {len(passes)}"]
    for one in passes:
        one.write(lines)
    (folder / f"{name}.vec").write_text("\n".join(lines) + "\n")
    steps = [len(p.result.tail.script) for p in passes]
    valid = sum(1 for p in passes for c in p.result.candidates if c.valid)
    resumes = sum(1 for p in passes if p.op == OP_RESUME)
    say(f"{name}: {len(passes)} passes ({resumes} resumes), steps {min(steps)} to {max(steps)}, "
        f"{valid} valid candidates")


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
    write_set(args.out, "resume", resume_passes(rng))
    say("done")


if __name__ == "__main__":
    main()
