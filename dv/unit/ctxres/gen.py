#!/usr/bin/env python3
"""Context resume unit test vectors."""

import argparse
import pathlib
import random
import sys
from types import SimpleNamespace

import galois

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "algo"))
import gmd_algo as algo  # noqa: E402

SEED = 20260611
GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
ALPHA = GF(2)
STREAM_SLOTS = 8
NUM_CTX = 16
CHK_MAX = 32
OP_ENCODE = 1
OP_RELEASE = 2
OP_DECODE = 3
OP_RESUME = 4
RES_DATA_READ_ERR = 0x12
RES_ABORTED = 0x14

# Abort modes of a resume
ABORT_NONE = 0
ABORT_AT_HEADER = 1
ABORT_AFTER_DATA = 2
ABORT_AFTER_REQUEST = 3
ABORT_AT_TAKE = 4
ABORT_AT_COMMIT = 5


def syndromes(word, n, check, first_root):
    """S_j = r(alpha^(b+j)) of the cyclic part, with the extension added to S_(d-2)."""
    cyclic = min(n, 255)
    poly = galois.Poly(GF(word[:cyclic]))
    synd = [int(poly(ALPHA ** (first_root + j))) for j in range(check)]
    if n == 256:
        synd[check - 1] ^= word[255]
    return synd + [0] * (CHK_MAX - check)


def by_reliability(positions, rel):
    return sorted(positions, key=lambda t: (-rel[t], t))


def pack(values, width):
    result = 0
    for index, value in enumerate(values):
        result |= value << (index * width)
    return result


class Header:
    """Job header fields in the order the testbench reads them."""

    def __init__(self, rng, op, n, check, first_root, punct, park, ctx, mask):
        self.tag = rng.randrange(16)
        self.queue = rng.randrange(4)
        self.op = op
        self.n = n
        self.ext = int(n == 256)
        self.check = check
        self.first_root = first_root
        self.punct = punct
        self.policy = rng.randrange(3)
        self.thresh = rng.randrange(16)
        self.accept = rng.randrange(1 << 13)
        self.park = park
        self.ctx = ctx
        self.mask = mask

    def text(self):
        return (f"{self.tag:x} {self.queue:x} {self.op:x} {self.n:x} {self.ext:x} {self.check:x} "
                f"{self.first_root:x} {self.punct:08x} {self.policy:x} {self.thresh:x} "
                f"{self.accept:x} {self.park:x} {self.ctx:x} {self.mask:08x}")


def lanes_text(source, arrived, value):
    return f"{pack(source, 5):040x} {arrived:08x} {pack(value, 8):064x}"


def request_text(slot, synd, tail, tail_rel, count, rel_sum):
    tail = tail + [0] * (CHK_MAX - len(tail))
    tail_rel = tail_rel + [0] * (CHK_MAX - len(tail_rel))
    return (f"{slot:x} {pack(synd, 8):064x} {pack(tail, 8):064x} {pack(tail_rel, 4):032x} "
            f"{count:x} {rel_sum:x}")


class Flow:
    """One context: a DECODE that parks, then resumes that add check symbols."""

    def __init__(self, rng, ctx, n, check, first_root, punct, levels):
        self.rng = rng
        self.ctx = ctx
        self.n = n
        self.check = check
        self.k = n - check
        self.first_root = first_root
        self.levels = levels
        self.word = [rng.randrange(256) for _ in range(n)]
        self.rel = [self.new_rel() for _ in range(n)]
        self.held = sorted(self.k + i for i in range(check) if (punct >> i) & 1)
        self.received = by_reliability([t for t in range(n) if t not in self.held], self.rel)

    def new_rel(self):
        return self.rng.choice(self.levels)

    def punct(self, held):
        return sum(1 << (t - self.k) for t in held)

    def expected_lanes(self, new, rel):
        """Lanes of a RESUME as the model's resume order gives them, with the new symbols."""
        old_tail = (self.received + self.held)[self.k:]
        code = algo.Code(self.n, self.check, self.first_root, self.punct(self.held))
        parked = SimpleNamespace(code=code, held=code.held(), start=SimpleNamespace(tail=old_tail))
        tail = algo.resume_order(parked, new, rel)
        source = [old_tail.index(t) for t in tail] + list(range(self.check, CHK_MAX))
        arrived = sum(1 << lane for lane, t in enumerate(tail) if t in new)
        value = [self.word[t] if t in new else 0 for t in tail] + [0] * (CHK_MAX - self.check)
        return tail, lanes_text(source, arrived, value)

    def expected(self, received, held):
        """Request fields of a soft pass over the received order, with held positions zeroed."""
        word = [0 if t in held else self.word[t] for t in range(self.n)]
        order = received + sorted(held)
        tail = order[self.n - self.check:]
        tail_rel = [0 if t in held else self.rel[t] for t in tail]
        rel_sum = sum(self.rel[t] for t in received) % 4096
        synd = syndromes(word, self.n, self.check, self.first_root)
        return synd, tail, tail_rel, rel_sum

    def decode_item(self):
        header = Header(self.rng, OP_DECODE, self.n, self.check, self.first_root,
                        self.punct(self.held), 1, self.ctx, 0)
        synd, tail, tail_rel, rel_sum = self.expected(self.received, self.held)
        slot = STREAM_SLOTS + self.ctx
        return f"sort {header.text()} {request_text(slot, synd, tail, tail_rel, self.check, rel_sum)}\n"

    def resume_item(self, mask_positions, abort=ABORT_NONE, error_at=None, reset_after=None,
                    measure=False):
        """A resume of the given positions; the context changes only if a request leaves."""
        new = sorted(mask_positions)
        held_after = [t for t in self.held if t not in new]
        saved_rel = {t: self.rel[t] for t in new}
        for t in new:
            self.rel[t] = self.new_rel()
        header = Header(self.rng, OP_RESUME, self.n, self.check, self.first_root,
                        self.punct(held_after), self.rng.randrange(2), self.ctx,
                        self.punct(new))
        lines = [f"resume {abort} {reset_after if reset_after is not None else 0:x} "
                 f"{int(reset_after is not None)} {int(measure)} {header.text()} {len(new):x}\n"]
        for index, t in enumerate(new):
            err = int(error_at is not None and index >= error_at)
            lines.append(f"beat {self.word[t]:x} {self.rel[t]:x} {err} {int(index == len(new) - 1)}\n")
        if reset_after is not None:
            lines.append("expect_none\n")
            keep = False
        elif abort in (ABORT_AT_HEADER, ABORT_AFTER_DATA, ABORT_AT_TAKE):
            lines.append(f"expect_out {RES_ABORTED:x}\n")
            keep = False
        elif error_at is not None:
            lines.append(f"expect_out {RES_DATA_READ_ERR:x}\n")
            keep = False
        else:
            received = self.received + by_reliability(new, self.rel)
            synd, tail, tail_rel, rel_sum = self.expected(received, held_after)
            model_tail, lanes = self.expected_lanes(new, self.rel)
            if model_tail != tail:
                raise AssertionError(f"resume order {tail} differs from the model's {model_tail}")
            slot = STREAM_SLOTS + self.ctx
            lines.append(f"expect_req {request_text(slot, synd, tail, tail_rel, self.check, rel_sum)} "
                         f"{lanes}\n")
            keep = True
        if keep:
            self.received = received
            self.held = held_after
        else:
            for t in new:
                self.rel[t] = saved_rel[t]
        return "".join(lines)

    def pick_mask(self, count=None):
        if count is None:
            count = self.rng.randint(1, len(self.held))
        return self.rng.sample(self.held, count)


def noise_item(rng):
    """A sort record of a job without a context, passed on unchanged and never captured."""
    n = rng.randint(16, 256)
    check = rng.randint(2, min(32, n - 1))
    op, park = rng.choice([(OP_DECODE, 0), (OP_ENCODE, 1), (OP_RELEASE, 1), (OP_DECODE, 0)])
    header = Header(rng, op, n, check, rng.randrange(256), rng.getrandbits(32), park,
                    rng.randrange(NUM_CTX), rng.getrandbits(32))
    synd = [rng.randrange(256) for _ in range(CHK_MAX)]
    tail = [rng.randrange(256) for _ in range(CHK_MAX)]
    tail_rel = [rng.randrange(16) for _ in range(CHK_MAX)]
    return (f"sort {header.text()} "
            f"{request_text(rng.randrange(24), synd, tail, tail_rel, check, rng.randrange(4096))}\n")


def levels_for(rng):
    return rng.choice([list(range(16)), [4, 9], [7], [0, 15], [1, 2, 3]])


def make_flow(rng, ctx, n, check, first_root=None, punct=None):
    if first_root is None:
        first_root = rng.choice([0, 1, 112, 255, rng.randrange(256)])
    if punct is None:
        punct = rng.getrandbits(check) | (1 << rng.randrange(check))
    return Flow(rng, ctx, n, check, first_root, punct, levels_for(rng))


def main_items(rng):
    """Flows on several codes, interleaved with sort records of other jobs."""
    items = []
    codes = [(255, 32), (40, 8), (256, 16), (16, 6), (255, 32), (256, 2), (33, 32), (200, 17)]
    for round_index in range(6):
        flows = []
        ctxs = rng.sample(range(NUM_CTX), len(codes) if round_index < 2 else 5)
        for index, ctx in enumerate(ctxs):
            n, check = codes[index] if round_index < 2 else codes[rng.randrange(len(codes))]
            if round_index >= 4:
                n = rng.randint(16, 256)
                check = rng.randint(2, min(32, n - 1))
            punct = None
            if n == 256:
                punct = rng.getrandbits(check) | (1 << (check - 1))
            flows.append(make_flow(rng, ctx, n, check, punct=punct))
        for flow in flows:
            items.append(flow.decode_item())
            for _ in range(rng.randrange(3)):
                items.append(noise_item(rng))
        active = list(flows)
        while active:
            flow = rng.choice(active)
            choice = rng.random()
            if choice < 0.08:
                mask = flow.pick_mask()
                items.append(flow.resume_item(mask, error_at=rng.randrange(len(mask))))
            elif choice < 0.14:
                items.append(flow.resume_item(flow.pick_mask(), abort=ABORT_AT_HEADER))
            elif choice < 0.20:
                items.append(flow.resume_item(flow.pick_mask(), abort=ABORT_AFTER_DATA,
                                              error_at=rng.choice([None, 0])))
            elif choice < 0.25:
                items.append(flow.resume_item(flow.pick_mask(), abort=ABORT_AFTER_REQUEST))
            else:
                mask = flow.pick_mask()
                if flow.n == 256 and flow.check - 1 + flow.k in flow.held and rng.random() < 0.7:
                    mask = list(set(mask) | {255})
                items.append(flow.resume_item(mask))
            for _ in range(rng.randrange(3)):
                items.append(noise_item(rng))
            if not flow.held:
                active.remove(flow)
    return items


def directed_items(rng):
    """Two resumes in a row, ties, the whole tail held, and the extension alone."""
    items = []
    flow = Flow(rng, 3, 255, 32, 0, 0xFFFFFFFF, [5])
    items.append(flow.decode_item())
    items.append(flow.resume_item([flow.k + i for i in range(0, 32, 2)]))
    items.append(flow.resume_item([flow.k + i for i in range(1, 32, 2)]))
    flow = Flow(rng, 9, 256, 16, 7, 0x8000, [4, 9])
    items.append(flow.decode_item())
    items.append(flow.resume_item([255]))
    flow = Flow(rng, 0, 16, 6, 255, 0x3F, [2, 3])
    items.append(flow.decode_item())
    items.append(flow.resume_item([flow.k + 5, flow.k + 0]))
    items.append(flow.resume_item(flow.pick_mask(2), error_at=1))
    items.append(flow.resume_item(flow.pick_mask(2)))
    items.append(flow.resume_item(flow.held))
    flow = Flow(rng, 15, 40, 8, 200, 0xF0, list(range(16)))
    items.append(flow.decode_item())
    items.append(noise_item(rng))
    items.append(flow.resume_item(flow.pick_mask(3)))
    return items


def reset_items(rng):
    """Resumes cut by a reset after some of their beats, each followed by a fresh flow."""
    items = []
    for index in range(4):
        flow = make_flow(rng, rng.randrange(NUM_CTX), 255, 32, punct=0xFFFF0000)
        items.append(flow.decode_item())
        mask = flow.pick_mask(8)
        items.append(flow.resume_item(mask, reset_after=[0, 3, 7, 8][index]))
        flow = make_flow(rng, flow.ctx, 40, 8)
        items.append(flow.decode_item())
        items.append(flow.resume_item(flow.pick_mask()))
    return items


def measure_items(rng):
    """Resumes of 8 symbols with d-1 = 32, for the latency figure."""
    items = []
    for index in range(8):
        punct = [0xFF, 0xFF000000, 0xFFFFFFFF, 0x0F0F0F0F][index % 4]
        flow = make_flow(rng, index, 255, 32, punct=punct)
        items.append(flow.decode_item())
        items.append(flow.resume_item(flow.pick_mask(8), measure=True))
    return items


def abort_items(rng):
    """Aborts in the cycle a request is taken and in the cycle its pass commits to leaving."""
    items = []
    for index in range(16):
        n, check = [(255, 32), (40, 8), (256, 16), (33, 32)][index % 4]
        flow = make_flow(rng, rng.randrange(NUM_CTX), n, check)
        items.append(flow.decode_item())
        abort = ABORT_AT_TAKE if index % 2 == 0 else ABORT_AT_COMMIT
        items.append(flow.resume_item(flow.pick_mask(), abort=abort))
        items.append(flow.resume_item(flow.pick_mask()) if flow.held else noise_item(rng))
    return items


def write_set(path, items):
    with open(path, "w") as handle:
        handle.write("".join(items))
        handle.write("end\n")
    print(f"gen: {len(items)} items written to {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    write_set(args.out / "directed.vec", directed_items(rng))
    write_set(args.out / "main.vec", main_items(rng))
    write_set(args.out / "reset.vec", reset_items(rng))
    write_set(args.out / "measure.vec", measure_items(rng))
    write_set(args.out / "abort.vec", abort_items(random.Random(args.seed + 1)))


if __name__ == "__main__":
    main()
