#!/usr/bin/env python3
"""Encoder unit test vectors."""

import argparse
import pathlib
import random
import sys

import galois
import reedsolo

PRIM = 0x11D
OP_ENCODE = 1
OP_RELEASE = 2
GF = galois.GF(2**8, irreducible_poly=PRIM, primitive_element=2)
ALPHA = GF(2)


def rs_codec(check, first_root):
    return reedsolo.RSCodec(nsym=check, nsize=255, fcr=first_root, prim=PRIM, c_exp=8)


def syndrome(word, power):
    return galois.Poly(GF(list(word)))(ALPHA**power)


def codeword(n, ext, check, first_root, data):
    """Return the full n-symbol codeword in position order."""
    if not ext:
        word = list(rs_codec(check, first_root).encode(bytes(data)))
        for j in range(check):
            if syndrome(word, first_root + j) != 0:
                sys.exit(f"FAIL: reedsolo word has a nonzero syndrome {j}")
        return word

    # Extend the cyclic word by its value at the last root
    cyclic = list(rs_codec(check - 1, first_root).encode(bytes(data)))
    last = first_root + check - 1
    extension = int(syndrome(cyclic, last))
    for j in range(check - 1):
        if syndrome(cyclic, first_root + j) != 0:
            sys.exit(f"FAIL: cyclic part has a nonzero syndrome {j}")
    if syndrome(cyclic, last) + GF(extension) != 0:
        sys.exit("FAIL: extended word has a nonzero last syndrome")
    return cyclic + [extension]


def expected_output(op, n, check, punct, mask, word):
    k = n - check
    if op == OP_ENCODE:
        return word[:k] + [word[k + i] for i in range(check) if not (punct >> i) & 1]
    return [word[k + i] for i in range(check) if (mask >> i) & 1]


def random_profile(rng):
    if rng.random() < 0.2:
        n, ext = 256, 1
    else:
        n, ext = rng.randint(16, 255), 0
    check = rng.randint(2, min(32, n - 1))
    return n, ext, check, rng.randint(0, 255)


def random_masks(rng, check):
    style = rng.random()
    if style < 0.25:
        punct = 0
    elif style < 0.35:
        punct = (1 << check) - 1
    else:
        punct = rng.getrandbits(check)
    held = punct if punct else rng.getrandbits(check)
    mask = 0
    while mask == 0:
        mask = held & rng.getrandbits(check) if held else rng.getrandbits(check)
    return punct, mask


class Writer:
    def __init__(self, rng, out):
        self.rng = rng
        self.out = out
        self.key = None
        self.count = 0
        self.previous_quiet = False
        self.recent_tags = []

    def job(self, profile, op=None, punct=None, mask=None, err_at=-1, abort_at=-1,
            reset_at=-1, stall=None, gaps=None):
        rng = self.rng
        n, ext, check, first_root = profile
        k = n - check
        if op is None:
            op = OP_RELEASE if rng.random() < 0.3 else OP_ENCODE
        masks = random_masks(rng, check)
        punct = masks[0] if punct is None else punct
        mask = masks[1] if mask is None else mask
        stall = rng.choice([0, 0, 1, 2, 3]) if stall is None else stall
        gaps = rng.choice([0, 0, 1]) if gaps is None else gaps
        tag = rng.choice([t for t in range(16) if t not in self.recent_tags])
        self.recent_tags = ([tag] + self.recent_tags)[:3]
        data = [rng.randrange(256) for _ in range(k)]
        word = codeword(n, ext, check, first_root, data)
        expect = expected_output(op, n, check, punct, mask, word)

        # Predict the generator cache, checked only on quiet jobs
        key = (first_root, check, ext)
        hit = int(self.key == key)
        quiet = stall == 0 and err_at < 0 and abort_at < 0 and reset_at < 0
        check_cache = int(quiet and self.previous_quiet)
        self.key = None if reset_at >= 0 else key
        self.previous_quiet = quiet or reset_at >= 0

        self.out.write(f"job {op} {n} {ext} {check} {first_root} {punct:08x} {mask:08x} "
                       f"{tag} {err_at} {abort_at} {reset_at} {stall} {gaps} "
                       f"{hit} {check_cache}\n")
        self.out.write(f"in {len(data)} " + " ".join(f"{x:02x}" for x in data) + "\n")
        self.out.write(f"out {len(expect)} " + " ".join(f"{x:02x}" for x in expect) + "\n")
        self.count += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=600, help="random jobs")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "enc_jobs.txt"

    with path.open("w") as out:
        writer = Writer(rng, out)

        # Write directed profiles with no stalls
        print("gen: directed profiles")
        directed = [
            (255, 0, 32, 0), (255, 0, 32, 0), (255, 0, 32, 1), (255, 0, 32, 1),
            (255, 0, 16, 120), (256, 1, 32, 0), (256, 1, 32, 0), (256, 1, 2, 7),
            (256, 1, 3, 254), (16, 0, 2, 0), (16, 0, 15, 255), (33, 0, 32, 200),
            (255, 0, 2, 255), (256, 1, 32, 255), (255, 0, 31, 0),
        ]
        for profile in directed:
            writer.job(profile, op=OP_ENCODE, punct=0, stall=0, gaps=0)
        writer.job((256, 1, 32, 3), op=OP_ENCODE, punct=1 << 31, stall=0, gaps=0)
        writer.job((256, 1, 32, 3), op=OP_RELEASE, mask=1 << 31, stall=0, gaps=0)
        writer.job((255, 0, 32, 3), op=OP_ENCODE, punct=0xFFFFFFFF, stall=0, gaps=0)
        writer.job((255, 0, 32, 3), op=OP_RELEASE, mask=0xFFFFFFFF, stall=0, gaps=0)

        # Reset while the generator builds, then reuse its profile
        print("gen: reset during generator build")
        writer.job((255, 0, 32, 9), op=OP_ENCODE, punct=0, stall=0, gaps=0, reset_at=0)
        writer.job((255, 0, 32, 9), op=OP_ENCODE, punct=0, stall=0, gaps=0)
        writer.job((256, 1, 20, 17), op=OP_ENCODE, punct=0, stall=0, gaps=0)
        writer.job((256, 1, 20, 17), op=OP_ENCODE, punct=0, stall=0, gaps=0, reset_at=100)
        writer.job((256, 1, 20, 17), op=OP_RELEASE, stall=0, gaps=0)

        # Keep the key while n and masks change, then alternate keys
        print("gen: generator cache runs")
        for _ in range(12):
            n, ext, check, first_root = random_profile(rng)
            for _ in range(rng.randint(2, 4)):
                n_same = 256 if ext else rng.randint(check + 1, 255)
                writer.job((n_same, ext, check, first_root), stall=0, gaps=0)
        for _ in range(8):
            a = random_profile(rng)
            b = (a[0], a[1], a[2], (a[3] + 1) % 256)
            writer.job(a, stall=0, gaps=0)
            writer.job(b, stall=0, gaps=0)

        # Mix random profiles, stalls, errors, aborts and resets
        print("gen: random jobs")
        profile = random_profile(rng)
        for i in range(args.jobs):
            if rng.random() < 0.6:
                profile = random_profile(rng)
            k = profile[0] - profile[2]
            err_at = abort_at = reset_at = -1
            event = rng.random()
            if event < 0.08:
                err_at = rng.randrange(k)
            elif event < 0.16:
                abort_at = rng.randrange(k + 1)
            elif event < 0.19:
                err_at = rng.randrange(k)
                abort_at = rng.randrange(k + 1)
            elif event < 0.24:
                reset_at = rng.randrange(k)
            writer.job(profile, err_at=err_at, abort_at=abort_at, reset_at=reset_at)
            if reset_at >= 0 and rng.random() < 0.5:
                writer.job(profile)
            if (i + 1) % 200 == 0:
                print(f"gen: {i + 1} random jobs")

    print(f"gen: wrote {writer.count} jobs to {path}")


if __name__ == "__main__":
    main()
