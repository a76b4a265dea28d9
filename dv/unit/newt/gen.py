#!/usr/bin/env python3
"""Starting value unit test vectors."""

import argparse
import pathlib
import random
import sys

import reedsolo

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "algo"))
import gmd_algo as algo  # noqa: E402
from build_size import SIZES, build_size, size_line, sized  # noqa: E402
from words import encode  # noqa: E402

SEED = 20260313
NUM_CTX = 16
OP_DECODE = 3
OP_RESUME = 4
RESUME_BUDGET = 16

# Build size being generated, with its sizes from the package. bth_newt has one lane per check
# symbol. The model always works on its own 32 lanes and clears the lanes past d-1, so a smaller
# build takes the first CHK_MAX of them.
SIZE = "full"
CHK_MAX = 0
STREAM_SLOTS = 0
LANES = 0
SLOTS = 0


def set_size(size):
    global SIZE, CHK_MAX, STREAM_SLOTS, LANES, SLOTS
    values = build_size(size)
    SIZE = size
    CHK_MAX = values["CHK_MAX"]
    STREAM_SLOTS = values["STREAM_SLOTS"]
    LANES = CHK_MAX
    SLOTS = STREAM_SLOTS + NUM_CTX
    if CHK_MAX > algo.LANES:
        raise SystemExit(f"FAIL: the {size} build has {CHK_MAX} check symbols, the model only {algo.LANES} lanes")


def top_bits(count):
    """Mask of the last count check symbols of a d-1 = CHK_MAX code."""
    return ((1 << count) - 1) << (CHK_MAX - count)


def reference_syndromes(code, word):
    values = [reedsolo.gf_poly_eval(bytearray(word[:code.cyclic_len]), reedsolo.gf_pow(2, (code.first_root + j) % 255))
              for j in range(code.check)]
    if code.ext:
        values[-1] ^= word[algo.EXT_POSITION]
    return values


class Job:
    """One erasure decoder request and the tail record the model expects for it."""

    def __init__(self, name, code, word, rel, rng, park=None, ctx=None):
        self.name = name
        self.code = code
        self.tag = rng.randrange(16)
        self.slot = rng.randrange(SLOTS)
        self.op = OP_DECODE
        self.park = rng.randrange(2) if park is None else park
        self.ctx = rng.randrange(NUM_CTX) if ctx is None else ctx
        self.mask = rng.getrandbits(LANES)
        self.source = list(range(LANES))
        self.arrived = 0
        self.value = [0] * LANES

        # Syndromes past d-2 carry noise, because the decoder must ignore them
        synd = algo.syndromes(code, word)
        if synd != reference_syndromes(code, word):
            raise AssertionError(f"{name}: model syndromes differ from reedsolo")
        self.synd = synd + [rng.randrange(256) for _ in range(LANES - code.check)]

        self.tail = algo.tail_positions(code, rel)
        self.start = algo.erasure_decoder(code, synd, self.tail)
        self.held = len(code.held())
        self.budget = 2 * code.check + algo.NEWT_OVERHEAD
        self.check_start()

    def check_start(self):
        """Cross-check the model's starting values by direct products."""
        start = self.start
        check = self.code.check
        taus = [int(value) for value in start.locations[:check]]
        if len(set(taus)) != check:
            raise AssertionError(f"{self.name}: repeated tail location")
        for lane, tau in enumerate(taus):
            product = 1
            for other, value in enumerate(taus):
                if other != lane:
                    product = algo.mul(product, tau ^ value)
            if product != int(start.derivative[lane]) or algo.tail_product(start, tau) != 0:
                raise AssertionError(f"{self.name}: lane {lane} derivative or root differs")
        if start.locator[check] != 1 or len(start.locator) != check + 1:
            raise AssertionError(f"{self.name}: tail polynomial is not monic of degree d-1")

    def lines(self):
        start = self.start
        code = self.code
        poly = list(start.locator) + [0] * (LANES + 1 - len(start.locator))
        yield (f"job {self.name} {self.tag} {self.slot} {code.n} {code.check} {code.first_root} "
               f"{code.punct:08x} {self.budget}")
        yield f"hdr {self.op} {self.park} {self.ctx} {self.mask:08x}"
        yield "source " + " ".join(str(lane) for lane in self.source)
        yield f"arrived {self.arrived:08x}"
        yield "value " + " ".join(f"{value:02x}" for value in self.value)
        yield "synd " + " ".join(f"{value:02x}" for value in self.synd)
        yield f"tail {len(self.tail)} " + " ".join(str(t) for t in self.tail)
        yield f"held {self.held}"
        yield "tau " + " ".join(f"{int(value):02x}" for value in start.locations[:LANES])
        yield "sigma " + " ".join(f"{int(value):02x}" for value in start.sigma[:LANES])
        yield "deriv " + " ".join(f"{int(value):02x}" for value in start.derivative[:LANES])
        yield "poly " + " ".join(f"{value:02x}" for value in poly)


def make_word(rng, code, errors, rel_of=None, full=None):
    """Received word and reliabilities, with held-back positions inserted as 0.

    The word before the held-back positions are cleared goes to full, when given.
    """
    word = encode(code, [rng.randrange(256) for _ in range(code.k)])
    rel = [rel_of(t) if rel_of else rng.randrange(16) for t in range(code.n)]
    for t in rng.sample(range(code.n), errors):
        word[t] ^= rng.randint(1, 255)
        rel[t] = rng.randint(0, 6)
    if full is not None:
        full.extend(word)
    for t in code.held():
        word[t] = 0
        rel[t] = 0
    return word, rel


class ResumeJob(Job):
    """A RESUME of a parked context, with the lanes and starting values the model gives."""

    def __init__(self, name, parked, positions, symbols, new_rel, ctx, rng):
        code = parked.code
        self.name = name
        self.tag = rng.randrange(16)
        self.slot = STREAM_SLOTS + ctx
        self.op = OP_RESUME
        self.park = rng.randrange(2)
        self.ctx = ctx
        self.mask = sum(1 << (t - code.k) for t in positions)

        # Continue the parked pass in the model
        ordered = sorted(positions)
        by_position = dict(zip(positions, zip(symbols, new_rel)))
        result = algo.resume(parked, [by_position[t][0] for t in ordered], [by_position[t][1] for t in ordered],
                             self.mask)
        self.result = result
        self.code = result.code
        self.tail = list(result.order)
        if self.tail != algo.resume_order(parked, ordered, result.parked.rel):
            raise AssertionError(f"{name}: resume order differs")
        self.start = result.start
        self.held = len(self.code.held())
        self.budget = RESUME_BUDGET

        # The syndromes of the combined word
        synd = algo.syndromes(self.code, result.parked.word)
        if synd != reference_syndromes(self.code, result.parked.word):
            raise AssertionError(f"{name}: model syndromes differ from reedsolo")
        self.synd = synd + [rng.randrange(256) for _ in range(LANES - self.code.check)]

        # Cross-check the resumed start against a fresh erasure decoder in the same order
        fresh = algo.erasure_decoder(self.code, synd, self.tail)
        if (list(fresh.locations) != list(self.start.locations) or list(fresh.sigma) != list(self.start.sigma)
                or list(fresh.derivative) != list(self.start.derivative) or fresh.locator != self.start.locator):
            raise AssertionError(f"{name}: resumed start differs from a fresh pass")
        self.check_start()

        # Lane i of the RESUME takes lane source[i] of the parked pass
        old_tail = parked.start.tail
        self.source = [old_tail.index(t) for t in self.tail] + list(range(code.check, LANES))
        self.arrived = 0
        self.value = [0] * LANES
        for lane, t in enumerate(self.tail):
            if t in by_position:
                self.arrived |= 1 << lane
                self.value[lane] = result.parked.word[t]
        self.arrivals = len(positions)


class Flow:
    """A word parked on a context by a DECODE, then resumed in batches."""

    def __init__(self, name, rng, code, ctx, errors, rel_of=None):
        self.name = name
        self.rng = rng
        self.ctx = ctx
        self.full = []
        word, rel = make_word(rng, code, errors, rel_of, self.full)
        self.decode = Job(name + "_decode", code, word, rel, rng, park=1, ctx=ctx)
        result = algo.soft_pass(code, word, rel)
        if list(result.start.tail) != self.decode.tail:
            raise AssertionError(f"{name}: model tails differ")
        self.parked = algo.park(code, word, rel, result)
        self.resumes = 0

    @property
    def held(self):
        return self.parked.held

    def resume(self, positions=None, count=None, rel_of=None):
        if positions is None:
            held = self.held
            positions = self.rng.sample(held, count if count is not None else self.rng.randint(1, len(held)))
        symbols = [self.full[t] for t in positions]
        new_rel = [rel_of(t) if rel_of else self.rng.randrange(16) for t in positions]
        self.resumes += 1
        job = ResumeJob(f"{self.name}_resume{self.resumes}", self.parked, positions, symbols, new_rel,
                        self.ctx, self.rng)
        self.parked = job.result.parked
        return job


def other_pass(rng, busy):
    """A pass between the steps of a flow: no context, or a context no flow is using."""
    n = rng.choice([255, 256, rng.randint(16, 255)])
    check = rng.randint(2, min(LANES, n - 1))
    punct = random_punct(rng, check) if rng.random() < 0.4 else 0
    code = algo.Code(n, check, rng.randrange(256), punct)
    word, rel = make_word(rng, code, rng.randint(0, check))
    free = [ctx for ctx in range(NUM_CTX) if ctx not in busy]
    if rng.random() < 0.5:
        return Job("other_free", code, word, rel, rng, park=0)
    return Job("other_ctx", code, word, rel, rng, park=1, ctx=rng.choice(free))


def random_punct(rng, check, dense=False):
    punct = rng.getrandbits(check)
    if not dense:
        punct &= rng.getrandbits(check)
    return punct


def directed(rng):
    jobs = []

    def add(name, code, errors, rel_of=None):
        word, rel = make_word(rng, code, errors, rel_of)
        jobs.append(Job(name, code, word, rel, rng))

    rs = f"255_{255 - CHK_MAX}"
    every = (1 << CHK_MAX) - 1
    add(f"clean_{rs}", algo.Code(255, CHK_MAX, 0), 0)
    add(f"clean_{rs}_b120", algo.Code(255, CHK_MAX, 120), 0)
    add(f"errors_{rs}", algo.Code(255, CHK_MAX, 0), CHK_MAX // 2)
    add(f"errors_{rs}_b255", algo.Code(255, CHK_MAX, 255), 20)
    add("check_2_n255", algo.Code(255, 2, 7), 1)
    add("check_2_n16", algo.Code(16, 2, 3), 1)
    add("check_3_n16", algo.Code(16, 3, 200), 2)
    add("check_15_n16", algo.Code(16, 15, 11), 4)
    add(f"k1_n{CHK_MAX + 1}", algo.Code(CHK_MAX + 1, CHK_MAX, 5), 10)
    add(f"odd_{CHK_MAX - 1}_n250", algo.Code(250, CHK_MAX - 1, 77), 12)
    add("ext_least", algo.Code(256, CHK_MAX, 0), 8, lambda t: 0 if t == 255 else 15)
    add("ext_middle", algo.Code(256, 16, 9), 3, lambda t: 4 if t == 255 else (4 if t % 17 == 0 else 12))
    add("ext_most", algo.Code(256, CHK_MAX, 31), 5, lambda t: 15 if t == 255 else 7)
    add("ext_check2", algo.Code(256, 2, 254), 0, lambda t: 0 if t in (255, 3) else 9)
    add("ext_held", algo.Code(256, CHK_MAX, 1, top_bits(1)), 6)
    add("all_held", algo.Code(200, CHK_MAX, 2, every), 0)
    add("all_held_n40", algo.Code(40, CHK_MAX, 60, every), 3)
    add("held_one", algo.Code(255, CHK_MAX, 0, 0x1), 0, lambda t: 15 if t < 255 - CHK_MAX else 0)
    add("held_every_other", algo.Code(100, sized(SIZE, 20, 16), 1, sized(SIZE, 0x55555, 0x5555)), 4)
    add("punct_example", algo.Code(20, 4, 1, 0x8), 1)
    add("ties_all_equal", algo.Code(255, CHK_MAX, 0), 0, lambda t: 7)
    add("ties_two_levels", algo.Code(255, CHK_MAX, 4), 10, lambda t: 3 if t % 5 else 9)
    add("ties_rel_down", algo.Code(255, CHK_MAX, 0), 0, lambda t: 15 - t % 16)
    add("ties_zero", algo.Code(129, sized(SIZE, 17, 15), 33), 6, lambda t: 0)
    return jobs


def random_jobs(rng, count):
    jobs = []
    for index in range(count):
        n = rng.choice([256, 255, rng.randint(16, 255), rng.randint(16, 64)])
        check = rng.choice([2, 3, CHK_MAX - 1, CHK_MAX, rng.randint(2, min(CHK_MAX, n - 1))])
        check = min(check, n - 1)
        punct = 0
        if rng.random() < 0.35:
            punct = random_punct(rng, check, dense=rng.random() < 0.3)
        code = algo.Code(n, check, rng.randrange(256), punct)
        shape = rng.choice(["clean", "errors", "ties", "ext"])
        levels = rng.choice([2, 4, 16])
        rel_of = None
        errors = 0 if shape == "clean" else rng.randint(0, check + 2)
        if shape == "ties":
            rel_of = lambda t, levels=levels: rng.randrange(levels) * (15 // (levels - 1))
        elif shape == "ext" and code.ext:
            low = rng.randint(0, 3)
            rel_of = lambda t, low=low: low if t == algo.EXT_POSITION else rng.randint(low, 15)
        word, rel = make_word(rng, code, min(errors, n), rel_of)
        jobs.append(Job(f"random_{index}_{shape}", code, word, rel, rng))
    return jobs


def timing_jobs(rng):
    jobs = []
    for n, check in [(255, CHK_MAX), (256, CHK_MAX), (255, 2), (16, 2), (64, 16), (128, 7)]:
        code = algo.Code(n, check, rng.randrange(256))
        word, rel = make_word(rng, code, check // 2)
        jobs.append(Job(f"timing_{n}_{check}", code, word, rel, rng))
    return jobs


def resume_jobs(rng):
    jobs = []

    # Budget case: d-1 = CHK_MAX, 8 check symbols held, all arriving, passes in between
    puncts = [top_bits(8), 0xFF, sized(SIZE, 0x0F0F0F0F, 0x0F0F), sized(SIZE, 0x81818181, 0xC3C3)]
    for index, punct in enumerate(puncts):
        code = algo.Code(255, CHK_MAX, rng.randrange(256), punct)
        flow = Flow(f"budget{index}", rng, code, index, CHK_MAX // 2 - 2)
        jobs.append(flow.decode)
        for _ in range(index):
            jobs.append(other_pass(rng, {flow.ctx}))
        jobs.append(flow.resume(count=8))

    # Several resumes of one word, each parking again, on d-1 = CHK_MAX with every check symbol held
    every = (1 << CHK_MAX) - 1
    flow = Flow("all_held", rng, algo.Code(255, CHK_MAX, 0, every), 5, 10)
    jobs.append(flow.decode)
    jobs.append(flow.resume(count=1))
    jobs.append(other_pass(rng, {flow.ctx}))
    jobs.append(flow.resume(count=sized(SIZE, 6, 3)))
    jobs.append(flow.resume(count=sized(SIZE, 13, 6)))
    jobs.append(other_pass(rng, {flow.ctx}))
    jobs.append(flow.resume())

    # Every held symbol in one resume
    flow = Flow("all_at_once", rng, algo.Code(200, CHK_MAX, 77, every), 6, 5)
    jobs.append(flow.decode)
    jobs.append(flow.resume(count=CHK_MAX))

    # n = 256 with the extension symbol held back, arriving first alone, then with others
    flow = Flow("ext_alone", rng, algo.Code(256, CHK_MAX, 1, top_bits(1) | 1), 7, 8,
                lambda t: 2 if t == 255 else 11)
    jobs.append(flow.decode)
    jobs.append(flow.resume([255]))
    jobs.append(flow.resume())
    flow = Flow("ext_with", rng, algo.Code(256, 16, 9, 0xF00F), 8, 4)
    jobs.append(flow.decode)
    jobs.append(flow.resume([255, 256 - 16 + 2]))
    jobs.append(flow.resume())

    # Odd d-1, and d-1 = 2
    odd = sized(SIZE, 17, 15)
    flow = Flow(f"odd_{odd}", rng, algo.Code(129, odd, 200, sized(SIZE, 0x1A5A5, 0x25A5)), 9, 6)
    jobs.append(flow.decode)
    jobs.append(flow.resume(count=3))
    jobs.append(flow.resume())
    upper = ((1 << (CHK_MAX // 2 - 1)) - 1) << (CHK_MAX // 2)
    flow = Flow(f"odd_{CHK_MAX - 1}", rng, algo.Code(250, CHK_MAX - 1, 254, upper), 10, 9)
    jobs.append(flow.decode)
    jobs.append(flow.resume(count=sized(SIZE, 8, 4)))
    jobs.append(flow.resume(count=sized(SIZE, 7, 3)))
    flow = Flow("check_2", rng, algo.Code(16, 2, 3, 0x3), 11, 0)
    jobs.append(flow.decode)
    jobs.append(flow.resume(count=1))
    jobs.append(flow.resume())
    flow = Flow("check_2_n256", rng, algo.Code(256, 2, 254, 0x2), 12, 0)
    jobs.append(flow.decode)
    jobs.append(flow.resume([255]))

    # Ties between the new reliabilities, so the order falls back to the positions
    flow = Flow("ties", rng, algo.Code(100, sized(SIZE, 20, 16), 1, sized(SIZE, 0x55555, 0x5555)), 13, 4)
    jobs.append(flow.decode)
    jobs.append(flow.resume(count=6, rel_of=lambda t: 9))
    jobs.append(flow.resume(rel_of=lambda t: 0))

    # Two contexts interleaved, then one reused by a new DECODE after its last RESUME
    first = Flow("pair_a", rng, algo.Code(255, CHK_MAX, 112, top_bits(CHK_MAX // 2)), 14, 9)
    second = Flow("pair_b", rng, algo.Code(64, 16, 5, 0xFF00), 15, 3)
    jobs += [first.decode, second.decode, first.resume(count=sized(SIZE, 4, 2)), second.resume(count=2),
             other_pass(rng, {14, 15}), first.resume(count=sized(SIZE, 8, 4)), second.resume()]
    reused = Flow("reuse_b", rng, algo.Code(40, 8, 60, 0xF0), 15, 2)
    jobs += [reused.decode, first.resume(), reused.resume(count=2), reused.resume()]

    # Random flows
    for index in range(12):
        n = rng.choice([256, 255, rng.randint(16, 255)])
        check = rng.choice([2, 3, CHK_MAX - 1, CHK_MAX, rng.randint(2, min(CHK_MAX, n - 1))])
        check = min(check, n - 1)
        punct = random_punct(rng, check, dense=rng.random() < 0.5) | (1 << rng.randrange(check))
        ctx = rng.randrange(NUM_CTX)
        flow = Flow(f"random{index}", rng, algo.Code(n, check, rng.randrange(256), punct), ctx,
                    rng.randint(0, check // 2 + 2))
        jobs.append(flow.decode)
        while flow.held:
            if rng.random() < 0.4:
                jobs.append(other_pass(rng, {ctx}))
            jobs.append(flow.resume())
    return jobs


def write_set(path, jobs):
    with open(path, "w") as handle:
        handle.write(size_line(SIZE) + "\n")
        for job in jobs:
            for line in job.lines():
                handle.write(line + "\n")
    ext = sum(1 for job in jobs if algo.EXT_POSITION in job.tail and job.code.ext)
    held = sum(1 for job in jobs if job.held)
    clean = sum(1 for job in jobs if not any(job.start.sigma))
    resumes = sum(1 for job in jobs if job.op == OP_RESUME)
    print(f"gen: {len(jobs)} jobs written to {path} ({ext} with the extension in the tail, "
          f"{held} punctured, {clean} with every sigma zero, {resumes} resumes)", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--size", choices=SIZES, default="full",
                        help="build size, which sets the check symbols, lanes and stream slots")
    args = parser.parse_args()
    set_size(args.size)
    print(f"gen: {args.size} size, {CHK_MAX} check symbols on {LANES} lanes, {STREAM_SLOTS} stream slots",
          flush=True)
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    write_set(args.out / "directed.vec", directed(rng))
    write_set(args.out / "random.vec", random_jobs(rng, 600))
    write_set(args.out / "timing.vec", timing_jobs(rng))
    write_set(args.out / "resume.vec", resume_jobs(rng))


if __name__ == "__main__":
    main()
