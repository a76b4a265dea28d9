#!/usr/bin/env python3
"""Reliability sort unit test vectors."""

import argparse
import pathlib
import random

SEED = 20260312
STORE_ROW = 256
SLOTS = 24


class Word:
    """One soft request: code fields, the stored reliabilities and the expected tail."""

    def __init__(self, name, n, check, punct, rel, rng):
        self.name = name
        self.n = n
        self.check = check
        self.punct = punct
        self.k = n - check
        self.held = [self.k + i for i in range(check) if (punct >> i) & 1]
        self.tag = rng.randrange(16)
        self.slot = rng.randrange(SLOTS)

        # Held-back places and places past n hold noise, so the sort must use the mask and n
        self.store = [rng.randrange(16) for _ in range(STORE_ROW)]
        for t in range(n):
            if t not in self.held:
                self.store[t] = rel[t]
        self.tail = expected_tail(n, check, self.held, self.store)

        # Reliabilities of the tail lanes and of the whole word, held-back positions excluded
        held_set = set(self.held)
        self.tail_rel = [0 if t in held_set else self.store[t] for t in self.tail]
        self.tail_rel += [0] * (32 - len(self.tail_rel))
        self.rel_sum = sum(self.store[t] for t in range(n) if t not in held_set)


def expected_tail(n, check, held, rel):
    """Last d-1 places of the order: most reliable first, ties by position, held-back last."""
    held_set = set(held)
    received = sorted((t for t in range(n) if t not in held_set), key=lambda t: (-rel[t], t))
    order = received + sorted(held)
    return order[n - check:]


def random_punct(rng, check, dense=False):
    punct = rng.getrandbits(check)
    if not dense:
        punct &= rng.getrandbits(check)
    return punct


def directed(rng):
    words = []

    def add(name, n, check, punct, rel):
        words.append(Word(name, n, check, punct, rel, rng))

    add("all_equal", 255, 32, 0, [7] * 255)
    add("all_zero", 255, 32, 0, [0] * 255)
    add("two_levels", 255, 32, 0, [rng.choice([3, 9]) for _ in range(255)])
    add("rel_down", 255, 32, 0, [15 - t % 16 for t in range(255)])
    add("ext_least", 256, 32, 0, [15] * 255 + [0])
    add("ext_most", 256, 32, 0, [0] * 255 + [15])
    add("ext_check2", 256, 2, 0, [rng.randrange(16) for _ in range(256)])
    add("ext_held", 256, 32, 1 << 31, [rng.randrange(16) for _ in range(256)])
    add("short_check2", 16, 2, 0, [rng.randrange(16) for _ in range(16)])
    add("short_k1", 33, 32, 0, [rng.randrange(16) for _ in range(33)])
    add("all_held", 200, 32, 0xFFFFFFFF, [rng.randrange(16) for _ in range(200)])
    add("all_held_short", 40, 32, 0xFFFFFFFF, [rng.randrange(16) for _ in range(40)])
    add("one_received_check", 255, 32, 0xFFFFFFFE, [rng.randrange(16) for _ in range(255)])
    add("held_then_zero", 255, 32, 0x1, [15] * 223 + [0] * 32)
    add("held_every_other", 100, 20, 0x55555, [rng.choice([0, 1]) for _ in range(100)])
    add("odd_length", 17, 3, 0x2, [rng.randrange(3) for _ in range(17)])
    add("length_250", 250, 31, random_punct(rng, 31), [rng.randrange(16) for _ in range(250)])

    # Split one reliability bin across the tail boundary
    rel = [12] * 255
    for t in rng.sample(range(255), 20):
        rel[t] = 2
    for t in rng.sample([t for t in range(255) if rel[t] == 12], 40):
        rel[t] = 5
    add("boundary_tie", 255, 32, 0, rel)
    return words


def random_words(rng, count):
    words = []
    for index in range(count):
        n = rng.choice([256, 255, rng.randint(16, 255), rng.randint(16, 64)])
        check = rng.choice([2, 32, rng.randint(2, min(32, n - 1))])
        check = min(check, n - 1)
        punct = 0
        if rng.random() < 0.4:
            punct = random_punct(rng, check, dense=rng.random() < 0.3)
        levels = rng.choice([2, 4, 16])
        rel = [rng.randrange(levels) * (15 // (levels - 1)) for _ in range(n)]
        words.append(Word(f"random_{index}", n, check, punct, rel, rng))
    return words


def timing_words(rng):
    words = []
    for n, check in [(255, 32), (256, 32), (255, 16), (128, 16), (64, 8), (16, 2)]:
        words.append(Word(f"timing_{n}_{check}", n, check, 0, [rng.randrange(16) for _ in range(n)], rng))
    return words


def write_set(path, words):
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"word {word.name} {word.tag} {word.slot} {word.n} {word.check} {word.punct:08x}\n")
            handle.write(" ".join(f"{value:x}" for value in word.store) + "\n")
            handle.write(f"expect {len(word.tail)} " + " ".join(str(t) for t in word.tail) + "\n")
            handle.write(f"rel {word.rel_sum} " + " ".join(f"{value:x}" for value in word.tail_rel) + "\n")
    print(f"gen: {len(words)} words written to {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    write_set(args.out / "directed.vec", directed(rng))
    write_set(args.out / "random.vec", random_words(rng, 400))
    write_set(args.out / "timing.vec", timing_words(rng))


if __name__ == "__main__":
    main()
