"""Expected soft passes on the link from bth_gmd to bth_sel."""

import pathlib
import sys

import records as rec

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "algo"))
import gmd_algo as algo  # noqa: E402

LANES = algo.LANES

# Kinds of an expected pass
KIND_FIRST = 0
KIND_RESUME = 1


class LinkError(Exception):
    pass


def lane_hex(values, width=2):
    """A lane vector as one hex number, lane 0 in the low bits."""
    padded = [int(value) for value in values] + [0] * (LANES - len(values))
    return "".join(f"{value:0{width}x}" for value in reversed(padded[:LANES]))


def algo_code(profile):
    return algo.Code(profile.n, profile.check, profile.first_root, profile.punct, profile.accept)


def resumed_checkpoints(profile, mask):
    """Checkpoints of the context's last pass, which a RESUME's body rows do not report again.

    The profile of a RESUME holds back only what is still held, so the positions held before it
    are those and the ones its mask brings.
    """
    held = bin(profile.punct | mask).count("1")
    last = profile.check - held
    return (last - last % 2) // 2 + 1


class Expected:
    """One soft pass as the model predicts it, keyed by its syndromes and tail."""

    def __init__(self, label, queue, desc, profile, word=None, rel=None, combined=None):
        self.label = label
        self.queue = queue
        self.desc = desc
        self.profile = profile
        self.required = False
        # A RESUME is a full pass over the combined word in its own order, so its beats are checked
        # like those of a first pass once the combined word is known
        order = None
        if desc.op == rec.OP_RESUME and combined is not None:
            word, rel, order = combined.word, combined.rel, combined.order
        self.kind = KIND_RESUME if desc.op == rec.OP_RESUME and combined is None else KIND_FIRST
        self.result = None
        self.order = order
        self.base_cps = 0
        if self.kind == KIND_FIRST:
            if order is None:
                self.code = algo_code(profile)
            else:
                # Puncture only the positions that the RESUME leaves held back
                still = sum(1 << (position - profile.k) for position in combined.held)
                self.code = algo.Code(profile.n, profile.check, profile.first_root, still, profile.accept)
            self.word = list(word)
            self.rel = list(rel)

            # Held-back positions are never received, so the block sees them as zero
            for position in self.code.held():
                self.word[position] = 0
                self.rel[position] = 0
            if order is None:
                self.order = algo.newton_order(self.code, self.rel)
                self.result = algo.soft_pass(self.code, self.word, self.rel)
            else:
                self.result = algo.soft_pass_ordered(self.code, self.word, self.rel, order)
                self.base_cps = resumed_checkpoints(profile, desc.mask)
                if self.base_cps > len(self.result.tail.checkpoints):
                    raise LinkError(f"{label}: the RESUME has fewer checkpoints than its context's last pass")

    def check_decision(self, outcome):
        """Hold the bit-exact model's decision against the reference model's."""
        if self.result is None:
            return
        decision = self.result.decision
        if outcome.result in (rec.RES_CORRECTED_SOFT,):
            chosen = decision.candidate
            if (not decision.accepted or chosen.word != outcome.word or chosen.gd != outcome.gd
                    or chosen.erasures != outcome.erasures or len(chosen.errors) != outcome.errors):
                raise LinkError(f"{self.label}: the soft engine model and the reference model decide differently")
        elif outcome.result in (rec.RES_FAILED, rec.RES_FAILED_PARKED) and decision.accepted:
            raise LinkError(f"{self.label}: the soft engine model accepts a word the reference model fails")

    def lines(self):
        profile = self.profile
        desc = self.desc
        out = [f"pass {self.label} {self.kind} {int(self.required)}",
               f"prof {profile.n} {profile.ext} {profile.check} {profile.first_root} {profile.punct:x} "
               f"{profile.policy} {profile.erase_thresh} {profile.accept}",
               f"job {self.queue} {desc.op} {desc.park} {desc.ctx}"]
        if self.kind != KIND_FIRST:
            return out
        code = self.code
        result = self.result
        start = result.start
        run = result.tail
        held = set(code.held())
        synd = algo.syndromes(code, self.word)
        tail_rel = [0 if t in held else self.rel[t] for t in start.tail]
        rel_sum = sum(self.rel[t] for t in range(code.n) if t not in held)
        rows = (code.n + LANES - 1) // LANES
        out.append(f"hdr {len(code.held())} {algo.last_attempt(code)} {rel_sum} {self.base_cps} {lane_hex(synd)} "
                   f"{lane_hex(tail_rel, 1)} {lane_hex(start.tail)}")
        out.append(f"shape {len(run.checkpoints)} {len(run.script)} {rows}")
        for checkpoint in run.checkpoints:
            values = run.values[checkpoint.m]
            out.append(f"tv {checkpoint.m} {checkpoint.steps} {checkpoint.low} {checkpoint.order} "
                       + " ".join(lane_hex(v) for v in values))

        # Body rows of a RESUME report only the checkpoints its context's last pass did not have
        fresh = run.checkpoints[self.base_cps:]
        for row, checkpoint, roots, values in algo.body_beats(code, start.tail, fresh, result.body):
            out.append(f"bv {row} {checkpoint.m} {roots:08x} " + " ".join(lane_hex(v) for v in values))
        return out


def render(passes):
    lines = [f"passes {len(passes)}"]
    for expected in passes:
        lines += expected.lines()
    return "\n".join(lines) + "\n"


def records(passes):
    """Starting rows of the first passes, for driving bth_gmd alone in the monitor's self-test."""
    lines = []
    first = [expected for expected in passes if expected.kind == KIND_FIRST]
    lines.append(str(len(first)))
    for expected in first:
        code = expected.code
        profile = expected.profile
        start = expected.result.start
        held = set(code.held())
        synd = algo.syndromes(code, expected.word)
        tail_rel = [0 if t in held else expected.rel[t] for t in start.tail]
        rel_sum = sum(expected.rel[t] for t in range(code.n) if t not in held)
        poly = list(start.locator) + [0] * (LANES + 1 - len(start.locator))
        fields = [profile.n, profile.ext, profile.check, profile.first_root, f"{profile.punct:x}", profile.policy,
                  profile.erase_thresh, profile.accept, expected.queue, expected.desc.op, expected.desc.park,
                  expected.desc.ctx,
                  len(held), rel_sum, lane_hex(synd), lane_hex(tail_rel, 1), lane_hex(start.tail),
                  lane_hex(start.locations), lane_hex(start.sigma), lane_hex(start.derivative),
                  "".join(f"{value:02x}" for value in reversed(poly))]
        lines.append(" ".join(str(field) for field in fields))
    return "\n".join(lines) + "\n"
