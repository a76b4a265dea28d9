"""Soft decision on channel words"""

import argparse
import dataclasses
import random
import time
from concurrent.futures import ProcessPoolExecutor

import channel
import decoder
import records
import rscode
import soft

BATCH = 100
POINTS = (4.2, 4.5, 4.8, 5.1, 5.4)
PROFILE = rscode.Profile(n=255, check=32, policy=rscode.POLICY_SOFT_ALWAYS)
LIMITS = (("reset", rscode.ACCEPT_FORNEY), ("0x1FFF", rscode.ACCEPT_ALWAYS))
CAUSES = ("above the limit", "only the d-1 attempt", "lower distance", "tie")


def say(text):
    print(text, flush=True)


def channel_word(rng, noisy):
    codeword = rscode.encode(PROFILE, [rng.randrange(256) for _ in range(PROFILE.k)])
    word, rel = noisy.transmit(codeword)
    return codeword, word, rel


def run_batch(esn0_db, seed, count):
    """Tally one batch of words at one Es/N0."""
    rng = random.Random(seed)
    noisy = channel.BpskChannel(esn0_db, rng.randrange(1 << 30))
    profiles = {name: dataclasses.replace(PROFILE, accept=accept) for name, accept in LIMITS}
    totals = {"words": 0, "hard_wrong": 0, "attempt_sent": 0, "distances": []}
    for name, _ in LIMITS:
        for key in ("returned", "wrong", "policy1 wrong") + CAUSES:
            totals[f"{key} {name}"] = 0
    for _ in range(count):
        codeword, word, rel = channel_word(rng, noisy)
        totals["words"] += 1
        totals["distances"].append(soft.generalized_distance(PROFILE, codeword, word, rel))
        hard = decoder.hard_decode(PROFILE, word, rel)
        hard_right = hard.writes_data and hard.word == codeword
        totals["hard_wrong"] += int(not hard_right)

        # Score every attempt once, then decide under each limit
        found = soft.gmd_attempts(PROFILE, word, rel)
        some_attempt = any(entry[2].word == codeword for entry in found)
        totals["attempt_sent"] += int(some_attempt)
        for name, profile in profiles.items():
            right = soft.gmd_choose(profile, found).word == codeword
            totals[f"wrong {name}"] += int(not right)
            policy1_right = hard_right or (hard.result == records.RES_FAILED and right)
            totals[f"policy1 wrong {name}"] += int(not policy1_right)
            if some_attempt:
                totals[f"returned {name}"] += int(right)
                if not right:
                    totals[f"{miss_cause(profile, found, codeword)} {name}"] += 1
    return esn0_db, totals


def miss_cause(profile, found, codeword):
    """Why the decision passes over a word sent that an attempt returns."""
    sent = min(entry for entry in found if entry[2].word == codeword)
    if not soft.accepted(profile, sent[0]):
        return "above the limit"
    decision = soft.gmd_choose(profile, found)
    if sent[3] == profile.check and decision.erasures != profile.check:
        return "only the d-1 attempt"
    if decision.gd < sent[0]:
        return "lower distance"
    return "tie"


def batches(words, seed):
    jobs = []
    for point, esn0_db in enumerate(POINTS):
        for index in range((words + BATCH - 1) // BATCH):
            jobs.append((esn0_db, seed + 1000 * point + index, min(BATCH, words - index * BATCH)))
    return jobs


def report(esn0_db, totals):
    words = totals["words"]

    def rate(key):
        return f"{totals[key] / words:.4f}"

    say(f"soft-channel: Es/N0 {esn0_db:.1f} dB, {words} words, hard path FER {rate('hard_wrong')}, "
        f"some attempt returns the word sent for {totals['attempt_sent']} words and the decision returns it for "
        f"{totals['returned reset']} with ACCEPT at reset and {totals['returned 0x1FFF']} with ACCEPT 0x1FFF, "
        f"soft decision FER {rate('wrong reset')} and {rate('wrong 0x1FFF')}, "
        f"policy 1 FER {rate('policy1 wrong reset')} and {rate('policy1 wrong 0x1FFF')}")
    distances = sorted(totals["distances"])
    say(f"soft-channel: Es/N0 {esn0_db:.1f} dB, generalized distance of the word sent {distances[0]} to "
        f"{distances[-1]}, median {distances[len(distances) // 2]}, against {PROFILE.accept_limit()} for ACCEPT "
        f"at reset")
    for name, _ in LIMITS:
        causes = ", ".join(f"{totals[f'{cause} {name}']} {cause}" for cause in CAUSES)
        say(f"soft-channel: Es/N0 {esn0_db:.1f} dB, ACCEPT {name}, words sent that the decision passes over: {causes}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--words", type=int, default=2000, help="words at each Es/N0")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=20261221)
    args = parser.parse_args()
    if args.words < 1:
        parser.error("--words must be positive")

    say(f"soft-channel: {PROFILE.describe()} on BPSK, reliability the smallest bit LLR of a symbol in 4 bits, "
        f"policy 2 for the soft decision, {args.words} words at each of {len(POINTS)} points")
    start = time.monotonic()
    jobs = batches(args.words, args.seed)
    sums = {esn0_db: {} for esn0_db in POINTS}
    done = 0
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for esn0_db, totals in pool.map(run_batch, *zip(*jobs)):
            point = sums[esn0_db]
            for key, value in totals.items():
                point[key] = point.get(key, [] if isinstance(value, list) else 0) + value
            done += totals["words"]
            if done % 1000 < BATCH:
                say(f"soft-channel: {done} of {args.words * len(POINTS)} words ({time.monotonic() - start:.0f} s)")
            if point["words"] == args.words:
                report(esn0_db, point)


if __name__ == "__main__":
    main()
