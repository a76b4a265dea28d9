"""Soft queue, head registers and output arbiter of the soft engines."""

import pathlib
import re
from dataclasses import dataclass, field

NUM_QUEUES = 4
NUM_CONTEXTS = 16
STREAM_SLOTS = 8
PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "bth_pkg.sv"


def package_engines(text=None):
    """SOFT_ENGINES of the shared package, or 1 while the package has no such constant.

    The package takes the count from the define BTH_SOFT_ENGINES, so its default is read when the
    constant is not a number.
    """
    if text is None:
        text = PACKAGE.read_text()
    values = {int(value) for value in re.findall(r"\bSOFT_ENGINES\s*=\s*(\d+)\s*;", text)}
    if re.search(r"\bSOFT_ENGINES\s*=\s*`BTH_SOFT_ENGINES\s*;", text):
        values |= {int(value) for value in re.findall(r"`define\s+BTH_SOFT_ENGINES\s+(\d+)", text)}
    if len(values) > 1:
        raise ValueError(f"SOFT_ENGINES differs between builds ({sorted(values)}), give the engine count")
    return values.pop() if values else 1


@dataclass
class Word:
    """A word pushed into the soft queue.

    A word with a context is a DECODE with PARK or a RESUME and sits in slot 8 + context. Words
    pushed in one cycle are older in list order, so put a word of bth_hdd ahead of a RESUME.
    """
    label: str
    queue: int
    arrival: int
    length: int
    data_beats: int = 0
    context: int = None
    slot: int = None
    resume: bool = False

    def __post_init__(self):
        if not 0 <= self.queue < NUM_QUEUES:
            raise ValueError(f"{self.label}: queue {self.queue} out of range")
        if self.length < 1 or self.data_beats < 0 or self.arrival < 0:
            raise ValueError(f"{self.label}: length, beats or arrival out of range")
        if self.resume and self.context is None:
            raise ValueError(f"{self.label}: a RESUME needs its context")
        if self.context is not None:
            if not 0 <= self.context < NUM_CONTEXTS:
                raise ValueError(f"{self.label}: context {self.context} out of range")
            self.slot = STREAM_SLOTS + self.context
        elif self.slot is not None and not 0 <= self.slot < STREAM_SLOTS:
            raise ValueError(f"{self.label}: stream slot {self.slot} out of range")

    @property
    def pinned(self):
        return self.context is not None

    @property
    def port(self):
        """Consumer that takes the word from its head register."""
        return "resume" if self.resume else "sort"


@dataclass
class Pass:
    """What happened to one word, in cycles."""
    word: Word
    age: int
    engine: int = None
    loads: list = field(default_factory=list)
    returns: list = field(default_factory=list)
    taken: int = None
    ready: int = None
    sent: int = 0
    end: int = None

    def urgency(self):
        return self.word.queue, self.age


@dataclass
class Event:
    """One step of the queue: a load into a head register, a take, or a return into the array."""
    cycle: int
    kind: str
    engine: int
    label: str
    held: tuple = ()


class Engines:
    """Soft queue choice, one head register per engine and the output arbiter.

    The engine count defaults to SOFT_ENGINES of rtl/pkg/bth_pkg.sv, or 1 when the package does
    not define it. An engine holds up to depth passes, computes one at a time and takes its head
    word the cycle after it has room. A pass offers its first beat length cycles after its
    computation starts and ends when its outcome beat leaves the arbiter. A word chosen in a cycle
    sits in the head register from the next cycle. An engine holds its passes plus its head
    register. A word returned into the array in a cycle is a candidate again from the next cycle.
    With give_way off, a head word of one engine waits until it is taken, as the single-engine
    soft queue does today. With strand off, an unpinned head word stays with its engine however
    many passes it holds.
    """

    def __init__(self, engines=None, depth=1, give_way=True, strand=True):
        self.engines = package_engines() if engines is None else engines
        if self.engines < 1 or depth < 1:
            raise ValueError("engines and depth must be at least 1")
        self.depth = depth
        self.give_way = give_way
        self.strand = strand
        self.events = []

    def targets(self, word):
        if not word.pinned:
            return range(self.engines)
        return [word.context % self.engines]

    def held(self, passes, heads):
        return tuple(len(passes[engine]) + (heads[engine] is not None) for engine in range(self.engines))

    def stranded(self, engine, head, counts):
        """Whether an untaken unpinned head word leaves for an engine that holds two passes fewer."""
        if not self.strand or head is None or head.word.pinned:
            return False
        return any(counts[engine] >= counts[other] + 2 for other in range(self.engines) if other != engine)

    def run(self, words, limit=1_000_000):
        """Run the words to their last beat and return the passes by label and the beats in order."""
        passes = {}
        for age, word in enumerate(sorted(words, key=lambda word: word.arrival)):
            if word.label in passes:
                raise ValueError(f"label {word.label} used twice")
            passes[word.label] = Pass(word, age)
        arrivals = sorted(passes.values(), key=lambda entry: entry.age)
        waiting = []
        heads = [None] * self.engines
        held = [[] for _ in range(self.engines)]
        beats = []
        owner = None
        last_grant = self.engines - 1
        self.events = []
        cycle = 0

        while any(entry.end is None for entry in passes.values()):
            if cycle >= limit:
                raise RuntimeError(f"passes still open after {limit} cycles")

            # Push this cycle's words
            while arrivals and arrivals[0].word.arrival == cycle:
                entry = arrivals.pop(0)
                queued = waiting + [head for head in heads if head is not None]
                if entry.word.slot is not None and any(other.word.slot == entry.word.slot for other in queued):
                    raise ValueError(f"{entry.word.label}: slot {entry.word.slot} already holds a waiting word")
                waiting.append(entry)

            # Take head words into engines with room, ahead of any give-way or return
            for engine, head in enumerate(heads):
                if head is not None and len(held[engine]) < self.depth:
                    start = max([cycle] + [entry.ready for entry in held[engine]])
                    head.taken = cycle
                    head.ready = start + head.word.length
                    held[engine].append(head)
                    heads[engine] = None
                    self.events.append(Event(cycle, "take_" + head.word.port, engine, head.word.label))

            # Grant the arbiter to the next engine after the last grant whose oldest pass is ready
            if owner is None:
                for step in range(1, self.engines + 1):
                    engine = (last_grant + step) % self.engines
                    if held[engine] and held[engine][0].ready <= cycle:
                        owner = last_grant = engine
                        break

            # Send one beat of the granted job, and end its pass on the outcome beat
            if owner is not None:
                entry = held[owner][0]
                beats.append((cycle, owner, entry.word.label, entry.sent))
                entry.sent += 1
                if entry.sent > entry.word.data_beats:
                    entry.end = cycle
                    held[owner].pop(0)
                    owner = None

            # Return stranded head words, judged on the passes held before any return
            counts = self.held(held, heads)
            returned = []
            for engine, head in enumerate(heads):
                if self.stranded(engine, head, counts):
                    head.engine = None
                    head.returns.append((cycle, engine, "strand"))
                    heads[engine] = None
                    returned.append(head)
                    self.events.append(Event(cycle, "strand", engine, head.word.label, counts))

            # Choose one entry for a free head register, or for a head whose word gives way
            counts = self.held(held, heads)
            for entry in sorted(waiting, key=Pass.urgency):
                room = [engine for engine in self.targets(entry.word)
                        if heads[engine] is None
                        or (self.give_way and heads[engine].word.queue > entry.word.queue)]
                if not room:
                    continue
                engine = min(room, key=lambda engine: (counts[engine], engine))
                if heads[engine] is not None:
                    other = heads[engine]
                    other.engine = None
                    other.returns.append((cycle, engine, "give_way"))
                    waiting.append(other)
                    self.events.append(Event(cycle, "give_way", engine, other.word.label, counts))
                waiting.remove(entry)
                heads[engine] = entry
                entry.engine = engine
                entry.loads.append((cycle, engine))
                self.events.append(Event(cycle, "load", engine, entry.word.label, counts))
                break
            waiting += returned

            cycle += 1
        return passes, beats


def take_order(passes, engine=None):
    """Labels in the order their passes were taken, on one engine or on all."""
    chosen = [entry for entry in passes.values() if engine is None or entry.engine == engine]
    return [entry.word.label for entry in sorted(chosen, key=lambda entry: (entry.taken, entry.engine))]


def job_order(beats):
    """Labels in the order their first beats left the arbiter."""
    order = []
    for _, _, label, index in beats:
        if index == 0:
            order.append(label)
    return order
