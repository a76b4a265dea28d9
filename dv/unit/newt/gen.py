#!/usr/bin/env python3
"""Erasure decoder unit test vectors."""

import argparse
import pathlib
import random
import sys

import reedsolo

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "algo"))
import gmd_algo as algo  # noqa: E402
from words import encode  # noqa: E402

SEED = 20260313
LANES = algo.LANES
SLOTS = 24



def reference_syndromes(code, word):
    values = [reedsolo.gf_poly_eval(bytearray(word[:code.cyclic_len]), reedsolo.gf_pow(2, (code.first_root + j) % 255))
              for j in range(code.check)]
    if code.ext:
        values[-1] ^= word[algo.EXT_POSITION]
    return values


class Job:
    """One erasure decoder request and the tail record the model expects for it."""

    def __init__(self, name, code, word, rel, rng):
        self.name = name
        self.code = code
        self.tag = rng.randrange(16)
        self.slot = rng.randrange(SLOTS)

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
        yield "synd " + " ".join(f"{value:02x}" for value in self.synd)
        yield f"tail {len(self.tail)} " + " ".join(str(t) for t in self.tail)
        yield f"held {self.held}"
        yield "tau " + " ".join(f"{int(value):02x}" for value in start.locations)
        yield "sigma " + " ".join(f"{int(value):02x}" for value in start.sigma)
        yield "deriv " + " ".join(f"{int(value):02x}" for value in start.derivative)
        yield "poly " + " ".join(f"{value:02x}" for value in poly)


def make_word(rng, code, errors, rel_of=None):
    """Received word and reliabilities, with held-back positions inserted as 0."""
    word = encode(code, [rng.randrange(256) for _ in range(code.k)])
    rel = [rel_of(t) if rel_of else rng.randrange(16) for t in range(code.n)]
    for t in rng.sample(range(code.n), errors):
        word[t] ^= rng.randint(1, 255)
        rel[t] = rng.randint(0, 6)
    for t in code.held():
        word[t] = 0
        rel[t] = 0
    return word, rel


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

    add("clean_255_223", algo.Code(255, 32, 0), 0)
    add("clean_255_223_b120", algo.Code(255, 32, 120), 0)
    add("errors_255_223", algo.Code(255, 32, 0), 16)
    add("errors_255_223_b255", algo.Code(255, 32, 255), 20)
    add("check_2_n255", algo.Code(255, 2, 7), 1)
    add("check_2_n16", algo.Code(16, 2, 3), 1)
    add("check_3_n16", algo.Code(16, 3, 200), 2)
    add("check_15_n16", algo.Code(16, 15, 11), 4)
    add("k1_n33", algo.Code(33, 32, 5), 10)
    add("odd_31_n250", algo.Code(250, 31, 77), 12)
    add("ext_least", algo.Code(256, 32, 0), 8, lambda t: 0 if t == 255 else 15)
    add("ext_middle", algo.Code(256, 16, 9), 3, lambda t: 4 if t == 255 else (4 if t % 17 == 0 else 12))
    add("ext_most", algo.Code(256, 32, 31), 5, lambda t: 15 if t == 255 else 7)
    add("ext_check2", algo.Code(256, 2, 254), 0, lambda t: 0 if t in (255, 3) else 9)
    add("ext_held", algo.Code(256, 32, 1, 1 << 31), 6)
    add("all_held", algo.Code(200, 32, 2, 0xFFFFFFFF), 0)
    add("all_held_n40", algo.Code(40, 32, 60, 0xFFFFFFFF), 3)
    add("held_one", algo.Code(255, 32, 0, 0x1), 0, lambda t: 15 if t < 223 else 0)
    add("held_every_other", algo.Code(100, 20, 1, 0x55555), 4)
    add("punct_example", algo.Code(20, 4, 1, 0x8), 1)
    add("ties_all_equal", algo.Code(255, 32, 0), 0, lambda t: 7)
    add("ties_two_levels", algo.Code(255, 32, 4), 10, lambda t: 3 if t % 5 else 9)
    add("ties_rel_down", algo.Code(255, 32, 0), 0, lambda t: 15 - t % 16)
    add("ties_zero", algo.Code(129, 17, 33), 6, lambda t: 0)
    return jobs


def random_jobs(rng, count):
    jobs = []
    for index in range(count):
        n = rng.choice([256, 255, rng.randint(16, 255), rng.randint(16, 64)])
        check = rng.choice([2, 3, 31, 32, rng.randint(2, min(32, n - 1))])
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
    for n, check in [(255, 32), (256, 32), (255, 2), (16, 2), (64, 16), (128, 7)]:
        code = algo.Code(n, check, rng.randrange(256))
        word, rel = make_word(rng, code, check // 2)
        jobs.append(Job(f"timing_{n}_{check}", code, word, rel, rng))
    return jobs


def write_set(path, jobs):
    with open(path, "w") as handle:
        for job in jobs:
            for line in job.lines():
                handle.write(line + "\n")
    ext = sum(1 for job in jobs if algo.EXT_POSITION in job.tail and job.code.ext)
    held = sum(1 for job in jobs if job.held)
    clean = sum(1 for job in jobs if not any(job.start.sigma))
    print(f"gen: {len(jobs)} jobs written to {path} ({ext} with the extension in the tail, "
          f"{held} punctured, {clean} with every sigma zero)", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    write_set(args.out / "directed.vec", directed(rng))
    write_set(args.out / "random.vec", random_jobs(rng, 600))
    write_set(args.out / "timing.vec", timing_jobs(rng))


if __name__ == "__main__":
    main()
