"""GMD soft decision and the decode policy."""

import records
import rscode
from decoder import Outcome, errata_decode, hard_decode
from rscode import syndromes

REL_MAX = 15


def reliability_order(profile, rel):
    """Positions from most to least reliable, ties by position, held-back ones last."""
    held = profile.held_positions()
    held_set = set(held)
    received = [position for position in range(profile.n) if position not in held_set]
    return sorted(received, key=lambda position: (-rel[position], position)) + sorted(held)


def generalized_distance(profile, candidate, word, rel):
    held = set(profile.held_positions())
    total = 0
    for position in range(profile.n):
        if position in held:
            total += REL_MAX
        elif candidate[position] == word[position]:
            total += REL_MAX - rel[position]
        else:
            total += REL_MAX + rel[position]
    return total


def gmd_decode(profile, word, rel):
    """Every GMD attempt, scored by generalized distance; returns the soft outcome."""
    check = profile.check
    order = reliability_order(profile, rel)
    held_count = len(profile.held_positions())
    synd = syndromes(profile, word)

    # Try m = 0, 2, 4 ... key equations, that is s = d-1-m erasures
    candidates = []
    last_resort = None
    for equations in range(0, check + 1, 2):
        erasure_count = check - equations
        if erasure_count < held_count:
            break
        erased = set(order[profile.n - erasure_count:]) if erasure_count else set()
        errata = errata_decode(profile, word, erased, synd)
        if not errata.ok:
            continue
        distance = generalized_distance(profile, errata.word, word, rel)
        entry = (distance, -equations, errata, erasure_count)
        if erasure_count == check:
            last_resort = entry
        else:
            candidates.append(entry)

    if not candidates and last_resort is not None and last_resort[0] < profile.accept_limit():
        candidates.append(last_resort)
    if not candidates:
        return Outcome(records.RES_FAILED, soft=1, reason="no GMD candidate accepted")
    distance, _, errata, erasure_count = min(candidates, key=lambda entry: (entry[0], entry[1]))
    return Outcome(records.RES_CORRECTED_SOFT, errors=errata.errors, erasures=erasure_count, word=errata.word,
                   soft=1, gd=distance, reason=f"GMD attempt with {erasure_count} erasures")


def needs_soft(profile, hard, park=0):
    if profile.policy == rscode.POLICY_SOFT_ALWAYS:
        return True
    return hard.result == records.RES_FAILED and (profile.policy == rscode.POLICY_SOFT_ON_FAIL or park)


def decode(profile, word, rel, park=0):
    """Result that the specification asks for, with the soft engine present."""
    hard = hard_decode(profile, word, rel)
    if needs_soft(profile, hard, park):
        return gmd_decode(profile, word, rel)
    return hard
