"""GMD soft decision, parking and the decode policy."""

import dataclasses
from dataclasses import dataclass, field as dataclass_field

import records
import rscode
from decoder import Outcome, errata_decode, hard_decode
from rscode import syndromes

REL_MAX = 15


@dataclass
class Parked:
    """What a parked context holds for a later RESUME."""
    profile: rscode.Profile
    word: list
    rel: list
    received_order: list
    held: list = dataclass_field(default_factory=list)

    def held_mask(self):
        return sum(1 << (position - self.profile.k) for position in self.held)


def sort_received(positions, rel):
    """Most reliable first, ties in increasing position."""
    return sorted(positions, key=lambda position: (-rel[position], position))


def reliability_order(profile, rel):
    """Newton order of a first decode: received positions, then the held-back ones."""
    held = profile.held_positions()
    held_set = set(held)
    received = [position for position in range(profile.n) if position not in held_set]
    return sort_received(received, rel) + sorted(held)


def generalized_distance(profile, candidate, word, rel, held=None):
    held = set(profile.held_positions() if held is None else held)
    total = 0
    for position in range(profile.n):
        if position in held:
            total += REL_MAX
        elif candidate[position] == word[position]:
            total += REL_MAX - rel[position]
        else:
            total += REL_MAX + rel[position]
    return total


def accepted(profile, distance):
    if profile.accept == rscode.ACCEPT_ALWAYS:
        return True
    return distance < profile.accept_limit()


def gmd_attempts(profile, word, rel, order=None, held=None):
    """Every GMD attempt that finds a codeword, as (distance, -equations, errata, erasures)."""
    check = profile.check
    held = profile.held_positions() if held is None else sorted(held)
    order = reliability_order(profile, rel) if order is None else order
    synd = syndromes(profile, word)

    # Try m = 0, 2, 4 ... key equations, that is s = d-1-m erasures
    found = []
    for equations in range(0, check + 1, 2):
        erasure_count = check - equations
        if erasure_count < len(held):
            break
        erased = set(order[profile.n - erasure_count:]) if erasure_count else set()
        errata = errata_decode(profile, word, erased, synd)
        if not errata.ok:
            continue
        distance = generalized_distance(profile, errata.word, word, rel, held)
        found.append((distance, -equations, errata, erasure_count))
    return found


def gmd_choose(profile, found):
    """The decision among the attempts' codewords under the acceptance limit."""
    candidates = []
    last_resort = None
    for entry in found:
        if not accepted(profile, entry[0]):
            continue
        if entry[3] == profile.check:
            last_resort = entry
        else:
            candidates.append(entry)

    # Consider the d-1 attempt only when nothing else is accepted
    if not candidates and last_resort is not None:
        candidates.append(last_resort)
    if not candidates:
        return Outcome(records.RES_FAILED, soft=1, reason="no GMD candidate accepted")
    distance, _, errata, erasure_count = min(candidates, key=lambda entry: (entry[0], entry[1]))
    return Outcome(records.RES_CORRECTED_SOFT, errors=errata.errors, erasures=erasure_count, word=errata.word,
                   soft=1, gd=distance, reason=f"GMD attempt with {erasure_count} erasures")


def gmd_decode(profile, word, rel, order=None, held=None):
    """Every GMD attempt scored by generalized distance, under the acceptance limit."""
    return gmd_choose(profile, gmd_attempts(profile, word, rel, order, held))


def needs_soft(profile, hard, park=0):
    if profile.policy == rscode.POLICY_SOFT_ALWAYS:
        return True
    return hard.result == records.RES_FAILED and (profile.policy == rscode.POLICY_SOFT_ON_FAIL or park)


def park_if_failed(outcome, park, held):
    """A failed soft decision parks only while positions are still held back."""
    if park and outcome.result == records.RES_FAILED and held:
        outcome.result = records.RES_FAILED_PARKED
        outcome.reason += ", parked"
    return outcome


def decode(profile, word, rel, park=0):
    """Result that the specification asks for, with the soft engine present."""
    hard = hard_decode(profile, word, rel)
    if not needs_soft(profile, hard, park):
        return hard
    return park_if_failed(gmd_decode(profile, word, rel), park, profile.held_positions())


def parked_state(profile, word, rel):
    held = profile.held_positions()
    held_set = set(held)
    received = [position for position in range(profile.n) if position not in held_set]
    return Parked(profile, list(word), list(rel), sort_received(received, rel), held)


def resume_mask_ok(parked, mask):
    return mask != 0 and mask & ~parked.held_mask() == 0


@dataclass
class Combined:
    """The word that a RESUME decides, in its Newton order."""
    word: list
    rel: list
    received_order: list
    held: list

    @property
    def order(self):
        return self.received_order + self.held


def combine(parked, mask, symbols, reliabilities):
    """Put the carried check symbols into the parked word and extend the old order by them."""
    profile = parked.profile
    carried = [profile.k + i for i in range(profile.check) if (mask >> i) & 1]
    if not resume_mask_ok(parked, mask) or len(carried) != len(symbols) or len(carried) != len(reliabilities):
        raise ValueError("RESUME mask or buffers do not fit the parked context")
    word = list(parked.word)
    rel = list(parked.rel)
    for position, symbol, value in zip(carried, symbols, reliabilities):
        word[position] = symbol
        rel[position] = value & 0xF
    held = [position for position in parked.held if position not in carried]
    return Combined(word, rel, parked.received_order + sort_received(carried, rel), held)


def resume_profile(parked, combined):
    """The profile copy with only the positions still held back punctured."""
    profile = parked.profile
    still = sum(1 << (position - profile.k) for position in combined.held)
    return dataclasses.replace(profile, punct=still)


@dataclass
class Resumed:
    """Decision of a RESUME, with the soft pass that runs for it whatever decides."""
    outcome: Outcome
    follow: Parked
    soft: Outcome
    hard: Outcome
    combined: Combined


def resume_decision(parked, mask, symbols, reliabilities):
    """Decide a RESUME as a fresh DECODE with PARK of the combined word, soft part in the RESUME order."""
    profile = parked.profile
    combined = combine(parked, mask, symbols, reliabilities)
    word, rel, received_order, held = combined.word, combined.rel, combined.received_order, combined.held

    # Run the soft pass in the RESUME order, which the engine does for every RESUME
    soft_outcome = gmd_decode(profile, word, rel, combined.order, held)

    # Take the hard decision first under policy 0 or 1, with the threshold and the positions still held
    hard = None
    if profile.policy != rscode.POLICY_SOFT_ALWAYS:
        hard = hard_decode(resume_profile(parked, combined), word, rel)
        if hard.result in (records.RES_OK, records.RES_CORRECTED):
            return Resumed(hard, None, soft_outcome, hard, combined)

    outcome = park_if_failed(dataclasses.replace(soft_outcome), 1, held)
    follow = Parked(profile, word, rel, received_order, held) if outcome.result == records.RES_FAILED_PARKED else None
    return Resumed(outcome, follow, soft_outcome, hard, combined)


def resume(parked, mask, symbols, reliabilities):
    """Result of a RESUME, and the parked state that follows another failure."""
    decided = resume_decision(parked, mask, symbols, reliabilities)
    return decided.outcome, decided.follow
