"""Scenario files for the top-level testbench."""

import dataclasses
import random
from dataclasses import dataclass, field as dataclass_field

import channel
import contexts
import decoder
import field as gf
import link
import records as rec
import rscode
import soft
import xcheck
from records import Descriptor, Status

PAGE = 4096
ALL_ONES32 = 0xFFFFFFFF
ALL_ONES64 = (1 << 64) - 1

# Alternative classes of a case, counted per queue by the testbench
CLASS_DONE = 0
CLASS_ABORTED = 1
CLASS_UNTOUCHED = 2
CLASS_EXPIRED = 3
CLASS_REWRITTEN = 4

# Conditions of an alternative on the consumer index saved at an abort
COND_ALWAYS = 0
COND_CONSUMED = 1
COND_LEFT = 2

# Status writes of one queue that may be outstanding at once
STATUS_WRITES_PER_QUEUE = 4

# Rough cycle costs used for poll timeouts
CYCLES_PER_JOB = 2000
CYCLES_MIN_WAIT = 50000


class GenerationError(Exception):
    pass


def fill_bytes(addr, length):
    """Address-derived pattern that marks memory the design has not written."""
    return [((address * 2654435761) >> 13) & 0xFF for address in range(addr, addr + length)]


def pick(rng, value):
    """An int, or a random int from an inclusive [lo, hi] pair."""
    if isinstance(value, (list, tuple)):
        return rng.randint(value[0], value[1])
    return int(value)


class Heap:
    """Bump allocator that places buffers at random byte offsets, some across 4 KB pages."""

    def __init__(self, base, rng):
        self.next = base
        self.rng = rng

    def alloc(self, length, align=1, straddle=False):
        start = (self.next + align - 1) // align * align
        if align == 1:
            start += self.rng.randrange(0, 64)
        if straddle and length > 1:
            page = (start // PAGE + 1) * PAGE
            start = max(start, page - self.rng.randrange(1, length))
        self.next = start + max(length, 1) + self.rng.randrange(16, 48)
        return start


@dataclass
class Alternative:
    cls: int
    cond: int
    word0: int
    word1: int
    mask0: int = ALL_ONES64
    mask1: int = ALL_ONES64
    dst: list = None


@dataclass
class Job:
    queue: int
    seq: int
    ring_index: int
    label: str
    desc: Descriptor
    desc_addr: int
    stat_addr: int
    dst_len: int
    status: Status
    dst_data: list = None
    writes_data: bool = False
    needs_soft: bool = False
    src_len: int = 0
    rel_len: int = 0
    symbols: int = 0
    link_pass: object = None
    expiry_race: bool = False
    must_abort: bool = False
    src_data: list = None
    rewritten_dst: list = None

    @property
    def dst_fill(self):
        return fill_bytes(self.desc.dst, self.dst_len)

    @property
    def stat_fill(self):
        return fill_bytes(self.stat_addr, rec.STATUS_BYTES)

    def expected_dst(self):
        return self.dst_data if self.writes_data else self.dst_fill


@dataclass
class Queue:
    index: int
    size_log2: int
    desc_base: int
    stat_base: int
    prod: int = 0
    posted: int = 0
    pending: list = dataclass_field(default_factory=list)
    history: list = dataclass_field(default_factory=list)
    mode: str = "normal"
    error_seq: int = -1

    @property
    def size(self):
        return 1 << self.size_log2

    def outstanding(self):
        return len(self.pending)


class Scenario:
    """Writes the command stream that tb_top executes."""

    def __init__(self, name, seed, base=0x0100_0000):
        self.name = name
        self.rng = random.Random(seed)
        self.lines = []
        self.heap = Heap(base, self.rng)
        self.queues = {}
        self.profiles = {index: rscode.PROFILE_RESET for index in range(rec.NUM_PROFILES)}
        self.xfail = None
        self.soft_jobs = 0
        self.job_count = 0
        self.budget = 100000
        self.regions = []
        self.irq_enable = 0
        self.irq_bits = 0
        self.irq_unsure = 0
        self.contexts = contexts.ContextTable()
        self.context_timeout = 0
        self.last_codeword = None
        self.link_passes = []
        self.attempt_words = 0
        self.attempt_corrected = 0
        self.attempt_tally = {}
        self.resume_counts = {}
        self.attempts_checked = set()
        self.attempt_counts = {"passes": 0, "attempts": 0, "decoded": 0}
        self.emit("name", name)

    # Raw commands
    def emit(self, *tokens):
        self.lines.append(" ".join(str(token) for token in tokens))

    def hexs(self, *values):
        return [f"{value:x}" for value in values]

    def note(self, text):
        self.emit("note", text)

    def load(self, addr, data):
        for offset in range(0, len(data), 64):
            chunk = data[offset:offset + 64]
            self.emit("load", f"{addr + offset:x}", f"{len(chunk):x}", *[f"{value:02x}" for value in chunk])

    def apbw(self, addr, data, strb=0xF, error=0):
        self.emit("apbw", *self.hexs(addr, data & ALL_ONES32, strb, error))

    def apbr(self, addr, expected, mask=ALL_ONES32, error=0):
        self.emit("apbr", *self.hexs(addr, expected & ALL_ONES32, mask & ALL_ONES32, error))

    def poll(self, addr, expected, mask, timeout):
        self.budget += timeout
        self.emit("poll", *self.hexs(addr, expected, mask, timeout))

    def idle(self, cycles):
        self.budget += cycles
        self.emit("idle", f"{cycles:x}")

    def write_window(self, lo, length):
        self.emit("win_add", *self.hexs(lo, lo + length))

    def read_window(self, lo, length):
        self.emit("rwin_add", *self.hexs(lo, lo + length))

    def memory(self, latency=40, write_latency=None, jitter=0, stall=(0, 0, 0), gap=(0, 0), seed=1):
        write_latency = latency if write_latency is None else write_latency
        self.emit("mem_latency", *self.hexs(latency, write_latency, jitter))
        self.emit("mem_stall", *self.hexs(*stall))
        self.emit("mem_gap", *self.hexs(*gap))
        self.emit("mem_seed", f"{seed:x}")

    # Profiles
    def set_irq_enable(self, mask):
        self.irq_enable = mask & 0x1FFF
        self.apbw(rec.REG_IRQ_ENABLE, mask)

    def set_profile(self, index, profile, check_status=True):
        self.profiles[index] = profile
        self.apbw(rec.reg_pcode(index), profile.pcode())
        self.apbw(rec.reg_ppunct(index), profile.ppunct())
        self.apbw(rec.reg_ppolicy(index), profile.ppolicy())
        if check_status:
            self.apbr(rec.reg_pstatus(index), profile.pstatus())

    # Queues
    def setup_queue(self, index, size_log2, enable=True):
        size = 1 << size_log2
        desc_base = self.heap.alloc(size * rec.DESC_BYTES, align=32)
        stat_base = self.heap.alloc(size * rec.STATUS_BYTES, align=16)
        queue = Queue(index, size_log2, desc_base, stat_base)
        self.queues[index] = queue
        self.regions.append((desc_base, size * rec.DESC_BYTES))
        self.regions.append((stat_base, size * rec.STATUS_BYTES))
        self.emit("ring_add", *self.hexs(0, desc_base, desc_base + size * rec.DESC_BYTES))
        self.emit("ring_add", *self.hexs(1, stat_base, stat_base + size * rec.STATUS_BYTES))
        self.load(stat_base, fill_bytes(stat_base, size * rec.STATUS_BYTES))
        self.note(f"queue {index}: ring of {size} at {desc_base:#x}, status at {stat_base:#x}")
        self.apbw(rec.reg_qctrl(index), size_log2 << rec.QCTRL_SIZE_SHIFT)
        self.apbw(rec.reg_desc_base(index), desc_base)
        self.apbw(rec.reg_stat_base(index), stat_base)
        self.apbw(rec.reg_cons(index), 0)
        self.apbw(rec.reg_prod(index), 0)
        self.apbr(rec.reg_qctrl(index), size_log2 << rec.QCTRL_SIZE_SHIFT)
        if enable:
            self.enable_queue(index)
        return queue

    def enable_queue(self, index):
        self.apbw(rec.reg_qctrl(index), rec.QCTRL_ENABLE, strb=0x1)

    # Jobs
    def status_for(self, desc, ring_index, result, detail=0, outcome=None):
        status = Status(result=result, detail=detail, user_tag=desc.user_tag, ctx=rec.status_context(desc),
                        desc_index=ring_index)
        if result == rec.RES_DESC_READ_ERR:
            status.user_tag = 0
            status.ctx = 0
        if outcome is not None:
            if result in (rec.RES_OK, rec.RES_CORRECTED, rec.RES_CORRECTED_SOFT):
                status.errors = min(outcome.errors, 255)
                status.erasures = min(outcome.erasures, 255)
                status.gd = outcome.gd
                status.soft = outcome.soft
            elif result in (rec.RES_FAILED, rec.RES_FAILED_PARKED):
                status.soft = outcome.soft
        status.parked = int(result == rec.RES_FAILED_PARKED)
        return status

    def new_job(self, queue_index, spec):
        queue = self.queues[queue_index]
        if queue.outstanding() >= queue.size - 1:
            raise GenerationError(f"queue {queue_index} ring of {queue.size} is full")
        ring_index = queue.prod
        seq = queue.posted
        queue.prod = (queue.prod + 1) % queue.size
        queue.posted += 1
        self.job_count += 1

        op_name = spec.get("op", "decode")
        profile_index = spec.get("profile", 0)
        profile = self.profiles[profile_index]
        desc = Descriptor(op=0, profile=profile_index, user_tag=self.rng.randrange(1 << 16))
        desc_addr = queue.desc_base + ring_index * rec.DESC_BYTES
        stat_addr = queue.stat_base + ring_index * rec.STATUS_BYTES
        label = f"q{queue_index}.{seq}"
        straddle = self.rng.random() < spec.get("straddle", 0.3)
        job = Job(queue_index, seq, ring_index, label, desc, desc_addr, stat_addr, 0, None)
        outcome = None
        parked = None
        codeword = None
        src_data = []
        rel_data = []
        soft_input = None
        link_outcome = None

        if op_name in ("encode", "release"):
            data = [self.rng.randrange(256) for _ in range(profile.k)] if profile.valid else [0] * 16
            src_data = data
            if op_name == "encode":
                desc.op = rec.OP_ENCODE
                if profile.valid:
                    codeword = self.checked_encode(profile, data)
                    job.dst_data = rscode.first_transmission(profile, codeword)
            else:
                desc.op = rec.OP_RELEASE
                desc.mask = self.release_mask(profile, spec)
                if profile.valid:
                    codeword = self.checked_encode(profile, data)
                    job.dst_data = rscode.release(profile, codeword, desc.mask & profile.punct)
            job.dst_len = len(job.dst_data) if job.dst_data is not None else 16
            job.symbols = profile.k
        elif op_name == "decode":
            desc.op = rec.OP_DECODE
            desc.park = spec.get("park", 0)
            desc.ctx = spec.get("ctx", 0)
            word, rel = self.make_word(profile, spec)
            sent = profile.sent_positions()
            src_data = [word[position] for position in sent]
            rel_data = [rel[position] | self.rng.randrange(16) << 4 for position in sent]
            hard = decoder.hard_decode(profile, word, rel)
            self.cross_check(profile, word, rel, hard)
            outcome = soft.decode(profile, word, rel, desc.park)
            job.needs_soft = soft.needs_soft(profile, hard, desc.park)
            self.check_expectation(label, profile, spec, outcome, word, rel)
            self.check_hard(label, spec, hard)
            soft_input = (profile, word, rel)
            job.dst_len = profile.k
            job.dst_data = outcome.data(profile)
            job.symbols = profile.n
            if outcome.result == rec.RES_FAILED_PARKED:
                parked = soft.parked_state(profile, word, rel)
                codeword = self.last_codeword
        elif op_name == "resume":
            desc.op = rec.OP_RESUME
            desc.ctx = spec["ctx"]
            src_data, rel_data, parked_profile = self.resume_buffers(desc, spec)
            job.dst_len = parked_profile.k if parked_profile else 16
            job.symbols = len(src_data)
        else:
            raise GenerationError(f"unknown op '{op_name}'")

        # Allocate and fill the buffers
        desc.src = self.heap.alloc(len(src_data), straddle=straddle)
        if rel_data:
            desc.rel = self.heap.alloc(len(rel_data), straddle=straddle)
        desc.dst = self.heap.alloc(job.dst_len, straddle=straddle)
        job.src_len = len(src_data)
        job.rel_len = len(rel_data)
        job.src_data = src_data
        self.load(desc.src, src_data)
        if rel_data:
            self.load(desc.rel, rel_data)
        self.load(desc.dst, job.dst_fill)

        # Apply raw descriptor overrides
        for key, value in spec.get("override", {}).items():
            if key.endswith("_hi"):
                name = key[:-3]
                setattr(desc, name, getattr(desc, name) | value << 32)
            else:
                setattr(desc, key, value)
        self.load(desc_addr, list(desc.pack()))

        # Expected result, in the precedence of the result codes
        fault = spec.get("fault")
        detail = rec.malformed_detail(desc, profile) if fault != "desc_read" else rec.MAL_NONE
        if fault == "desc_read":
            job.status = self.status_for(desc, ring_index, rec.RES_DESC_READ_ERR)
        elif detail != rec.MAL_NONE:
            job.status = self.status_for(desc, ring_index, rec.RES_MALFORMED, detail)
        elif (claim := self.claim_context(desc, queue_index)) is not None:
            job.status = self.status_for(desc, ring_index, claim[0], claim[1])
            job.needs_soft = False
        elif desc.op == rec.OP_RESUME and fault in ("src_read", "rel_read"):
            # A RESUME that cannot read its symbols runs no pass and frees its context
            job.status = self.status_for(desc, ring_index, rec.RES_DATA_READ_ERR)
            self.contexts.drop(desc.ctx)
        elif desc.op == rec.OP_RESUME:
            if fault and fault not in ("dst_write", "dst_write_last"):
                raise GenerationError(f"{label}: fault '{fault}' is not generated on RESUME")
            if queue.error_seq >= 0:
                raise GenerationError(f"{label}: a RESUME behind a failed status write may drain before its claim")
            before = self.contexts.contexts[desc.ctx].parked

            # The soft pass of a RESUME sees the positions still held back as the profile's puncture mask
            decided = soft.resume_decision(before, desc.mask, src_data, rel_data)
            outcome, parked = decided.outcome, decided.follow
            still = soft.resume_profile(before, decided.combined)
            if decided.hard is not None:
                self.cross_check(still, decided.combined.word, decided.combined.rel, decided.hard)
            codeword = self.contexts.contexts[desc.ctx].codeword
            self.check_resume(label, spec, decided, codeword)
            self.check_hard(label, spec, decided.hard)
            self.count_resume(decided)
            job.status = self.status_for(desc, ring_index, outcome.result, outcome=outcome)
            job.writes_data = outcome.writes_data
            job.dst_data = outcome.data(parked_profile)
            job.needs_soft = True
            soft_input = (still, None, None, decided.combined)
            link_outcome = decided.soft
            if spec.get("race_expiry"):
                # Both outcomes must leave the context free, so later steps need not know which one came
                if parked is not None:
                    raise GenerationError(f"{label}: a RESUME that meets its expiry must not park again")
                job.expiry_race = True
                self.irq_unsure |= 1 << rec.IRQ_CTX_EXPIRED
            if fault:
                if not job.writes_data:
                    raise GenerationError(f"{label}: a write fault needs a RESUME that writes data")
                job.status = self.status_for(desc, ring_index, rec.RES_DATA_WRITE_ERR)
                job.writes_data = False
            self.contexts.finish(desc.ctx, parked, codeword)
        elif fault in ("src_read", "rel_read"):
            job.status = self.status_for(desc, ring_index, rec.RES_DATA_READ_ERR)
            if desc.op == rec.OP_DECODE and desc.park:
                self.contexts.drop(desc.ctx)
        else:
            if outcome is not None:
                job.status = self.status_for(desc, ring_index, outcome.result, outcome=outcome)
                job.writes_data = outcome.writes_data
            else:
                job.status = self.status_for(desc, ring_index, rec.RES_OK)
                job.writes_data = True
            if fault in ("dst_write", "dst_write_last"):
                if not job.writes_data:
                    raise GenerationError(f"{label}: a write fault needs a job that writes data")
                job.status = self.status_for(desc, ring_index, rec.RES_DATA_WRITE_ERR)
                job.writes_data = False
                parked = None
            if desc.op == rec.OP_DECODE and desc.park:
                if fault == "status_write" or queue.error_seq >= 0:
                    # Its status write fails, or it drains behind one that did, so the context is freed
                    self.contexts.drop(desc.ctx)
                else:
                    self.contexts.finish(desc.ctx, parked, codeword)
        # A write fault comes after the decision, so the job's soft pass still runs
        if job.needs_soft and (job.status.result in (rec.RES_OK, rec.RES_CORRECTED, rec.RES_CORRECTED_SOFT,
                                                     rec.RES_FAILED, rec.RES_FAILED_PARKED)
                               or fault in ("dst_write", "dst_write_last")):
            self.soft_jobs += 1
            self.expect_pass(job, outcome if link_outcome is None else link_outcome, soft_input)
            if "expect_gd_min" in spec:
                self.check_gd_floor(job, spec["expect_gd_min"])
        elif "expect_gd_min" in spec:
            raise GenerationError(f"{label}: the case names a GD floor, but the job has no soft pass")
        else:
            job.needs_soft = False

        # Set the error ranges of the fault
        resp = {"slverr": 2, "decerr": 3, "exokay": 1}[spec.get("resp", "slverr")]
        if fault == "desc_read":
            self.emit("err_add", *self.hexs(0, desc_addr, desc_addr + rec.DESC_BYTES, resp))
        elif fault == "src_read":
            self.emit("err_add", *self.hexs(0, desc.src, desc.src + job.src_len, resp))
        elif fault == "rel_read":
            self.emit("err_add", *self.hexs(0, desc.rel, desc.rel + job.rel_len, resp))
        elif fault in ("dst_write", "dst_write_last"):
            low = desc.dst if fault == "dst_write" else (desc.dst + job.dst_len - 1) & ~7
            self.emit("err_add", *self.hexs(1, low, desc.dst + job.dst_len, resp))
        elif fault == "status_write":
            self.emit("err_add", *self.hexs(1, stat_addr, stat_addr + rec.STATUS_BYTES, resp))
            queue.error_seq = seq

        # Hold back the response of the job's status write
        if "status_response" in spec:
            self.emit("wlat_add", *self.hexs(stat_addr, stat_addr + rec.STATUS_BYTES, spec["status_response"]))

        # Allow reads of what the job may read and writes of what it may write
        self.read_window(desc_addr, rec.DESC_BYTES)
        if job.src_len:
            self.read_window(desc.src, job.src_len)
        if job.rel_len:
            self.read_window(desc.rel, job.rel_len)
        self.write_window(desc.dst, job.dst_len)
        self.write_window(stat_addr, rec.STATUS_BYTES)
        self.regions.append((desc.dst, job.dst_len))
        queue.pending.append(job)
        return job

    def check_expectation(self, label, profile, spec, outcome, word, rel):
        """Hold the model to the result a case was built for."""
        if "expect_attempt" in spec:
            # The attempt with these erasures must return the word sent, whatever the decision takes
            erasures = spec["expect_attempt"]
            order = soft.reliability_order(profile, rel)
            erased = set(order[profile.n - erasures:]) if erasures else set()
            errata = decoder.errata_decode(profile, word, erased)
            if not errata.ok or errata.word != self.last_codeword:
                raise GenerationError(f"{label}: {profile.describe()} attempt with {erasures} erasures does not "
                                      f"return the word sent ({errata.reason}), spec {spec}")
            self.attempt_words += 1
            self.attempt_corrected += int(outcome.word == self.last_codeword)
        if spec.get("count_attempt"):
            # Count the word when any attempt returns the word sent, whatever the decision takes
            found = soft.gmd_attempts(profile, word, rel)
            if any(entry[2].word == self.last_codeword for entry in found):
                returned = int(outcome.word == self.last_codeword)
                tally = self.attempt_tally.setdefault(f"{profile.describe()} ACCEPT 0x{profile.accept:04X}", [0, 0])
                tally[0] += 1
                tally[1] += returned
                self.attempt_words += 1
                self.attempt_corrected += returned
        wanted = spec.get("expect")
        if wanted is None:
            return
        names = {"corrected": rec.RES_CORRECTED_SOFT, "hard": rec.RES_CORRECTED, "failed": rec.RES_FAILED,
                 "parked": rec.RES_FAILED_PARKED}
        if outcome.result != names[wanted]:
            raise GenerationError(f"{label}: model gives {rec.RESULT_NAMES.get(outcome.result, outcome.result)} "
                                  f"({outcome.reason}), the case wants {wanted}")
        if wanted in ("corrected", "hard") and outcome.word != self.last_codeword:
            raise GenerationError(f"{label}: {profile.describe()} model corrects to a word other than the one sent "
                                  f"({outcome.reason}, GD {outcome.gd}, spec {spec})")
        if "expect_erasures" in spec and outcome.erasures != spec["expect_erasures"]:
            raise GenerationError(f"{label}: model takes the attempt with {outcome.erasures} erasures, "
                                  f"the case wants {spec['expect_erasures']}")

    def check_resume(self, label, spec, decided, codeword):
        """Hold a RESUME to the result its case was built for."""
        outcome = decided.outcome
        wanted = spec.get("expect")
        if wanted is not None:
            names = {"corrected": rec.RES_CORRECTED_SOFT, "hard": rec.RES_CORRECTED, "ok": rec.RES_OK,
                     "failed": rec.RES_FAILED, "parked": rec.RES_FAILED_PARKED}
            if outcome.result != names[wanted]:
                raise GenerationError(f"{label}: model gives {rec.RESULT_NAMES.get(outcome.result, outcome.result)} "
                                      f"({outcome.reason}), the case wants {wanted}")
            if wanted in ("corrected", "hard", "ok") and outcome.word != codeword:
                raise GenerationError(f"{label}: RESUME corrects to a word other than the one sent ({outcome.reason})")
        wanted_soft = spec.get("expect_soft")
        if wanted_soft is not None:
            # The soft pass that runs beside a hard success must still come out as the case was built
            names = {"corrected": rec.RES_CORRECTED_SOFT, "failed": rec.RES_FAILED}
            if decided.soft.result != names[wanted_soft]:
                raise GenerationError(f"{label}: the soft pass gives "
                                      f"{rec.RESULT_NAMES.get(decided.soft.result, decided.soft.result)} "
                                      f"({decided.soft.reason}), the case wants {wanted_soft}")

    def check_hard(self, label, spec, hard):
        """Hold the hard decision of a job to the one its case was built on."""
        wanted = spec.get("expect_hard")
        if wanted is None:
            return
        names = {"ok": rec.RES_OK, "corrected": rec.RES_CORRECTED, "failed": rec.RES_FAILED}
        if hard is None:
            raise GenerationError(f"{label}: the case wants a hard decision '{wanted}', but the job has none")
        if hard.result != names[wanted]:
            raise GenerationError(f"{label}: the hard decision gives "
                                  f"{rec.RESULT_NAMES.get(hard.result, hard.result)} ({hard.reason}), "
                                  f"the case wants {wanted}")
        self.note(f"{label}: hard decision {rec.RESULT_NAMES.get(hard.result, hard.result)} ({hard.reason})")

    def check_gd_floor(self, job, floor):
        """Every valid candidate of the job's soft pass must lie at the floor or above."""
        candidates = [c for c in job.link_pass.result.candidates if c.valid]
        low = min((c.gd for c in candidates), default=None)
        if low is not None and low < floor:
            raise GenerationError(f"{job.label}: a candidate of the soft pass has GD {low}, the case wants "
                                  f"{floor} or more")
        self.note(f"{job.label}: {len(candidates)} valid soft candidates, lowest GD {low}, floor {floor}")

    def check_attempts(self):
        """Hold every attempt of every soft pass so far against reedsolo with the same positions erased."""
        for expected in self.link_passes:
            if expected.result is None or expected.label in self.attempts_checked:
                continue
            if expected.profile.ext:
                raise GenerationError(f"{expected.label}: reedsolo has no extended codes, so n = 256 cannot be "
                                      f"checked attempt by attempt")
            code = expected.code
            word = expected.word
            for candidate in expected.result.candidates:
                erased = set(expected.order[code.n - candidate.erasures:]) if candidate.erasures else set()
                reference = xcheck.reedsolo_decode(expected.profile, word, erased)
                where = f"{expected.label}: {code.describe()} attempt m={candidate.m} ({candidate.erasures} erasures)"
                self.attempt_counts["attempts"] += 1
                if reference is None:
                    if candidate.valid:
                        raise GenerationError(f"{where}: the model has a candidate, reedsolo none")
                    continue
                self.attempt_counts["decoded"] += 1
                if not candidate.valid:
                    raise GenerationError(f"{where}: reedsolo decodes, the model says {candidate.reason}")
                errors = {t: word[t] ^ reference[t] for t in range(code.n) if t not in erased and word[t] != reference[t]}
                erased_values = {t: word[t] ^ reference[t] for t in erased}
                if candidate.word != reference or candidate.errors != errors or candidate.erased_values != erased_values:
                    raise GenerationError(f"{where}: error positions or values differ from reedsolo")
            self.attempts_checked.add(expected.label)
        self.attempt_counts["passes"] = len(self.attempts_checked)
        self.note(f"{self.attempt_counts['attempts']} attempts of {len(self.attempts_checked)} soft passes match "
                  f"reedsolo, {self.attempt_counts['decoded']} of them with a codeword")

    def count_resume(self, decided):
        """Count the RESUME outcomes by the path that decided them."""
        outcome = decided.outcome
        if outcome.result in (rec.RES_OK, rec.RES_CORRECTED):
            key = "hard"
        elif outcome.result == rec.RES_CORRECTED_SOFT:
            key = "soft"
        elif outcome.result == rec.RES_FAILED_PARKED:
            key = "parked"
        else:
            key = "failed"
        self.resume_counts[key] = self.resume_counts.get(key, 0) + 1
        if decided.hard is not None and decided.hard.result not in (rec.RES_OK, rec.RES_CORRECTED):
            self.resume_counts["hard_failed"] = self.resume_counts.get("hard_failed", 0) + 1

    def expect_pass(self, job, outcome, soft_input):
        """Add the soft pass of a job to the list the link monitor matches against."""
        profile, word, rel = soft_input[:3]
        combined = soft_input[3] if len(soft_input) > 3 else None
        try:
            expected = link.Expected(job.label, job.queue, job.desc, profile, word, rel, combined)
            expected.check_decision(outcome)
        except link.LinkError as error:
            raise GenerationError(str(error)) from error
        job.link_pass = expected
        self.link_passes.append(expected)

    def claim_context(self, desc, queue_index):
        """Context claim at acceptance: None, or the result and detail of a failed claim."""
        if desc.op == rec.OP_DECODE and desc.park:
            result = self.contexts.claim_park(desc.ctx, queue_index)
            return None if result is None else (result, 0)
        if desc.op == rec.OP_RESUME:
            return self.contexts.claim_resume(desc.ctx, queue_index, desc.mask)
        return None

    def resume_buffers(self, desc, spec):
        """Check symbols carried by a RESUME, from the codeword behind the parked word."""
        context = self.contexts.contexts[desc.ctx]
        mask = spec.get("mask", "all")
        if context.state != contexts.PARKED:
            desc.mask = mask if isinstance(mask, int) else 1
            count = bin(desc.mask).count("1")
            return ([self.rng.randrange(256) for _ in range(count)], [self.rng.randrange(256) for _ in range(count)],
                    None)
        profile = context.parked.profile
        held = context.parked.held_mask()
        if isinstance(mask, int):
            desc.mask = mask
        elif mask == "all":
            desc.mask = held
        else:
            bits = [i for i in range(profile.check) if (held >> i) & 1]
            count = min(pick(self.rng, spec["batch"]), len(bits)) if "batch" in spec else self.rng.randint(1, len(bits))
            chosen = self.rng.sample(bits, count)
            desc.mask = sum(1 << bit for bit in chosen)
        positions = [profile.k + i for i in range(32) if (desc.mask >> i) & 1]
        symbols = [context.codeword[position] if position < profile.n else 0 for position in positions]
        for index in self.rng.sample(range(len(symbols)), min(pick(self.rng, spec.get("errors", 0)), len(symbols))):
            symbols[index] ^= self.rng.randrange(1, 256)
        reliabilities = [pick(self.rng, spec.get("rel", [8, 15])) | self.rng.randrange(16) << 4 for _ in symbols]
        return symbols, reliabilities, profile

    def release_mask(self, profile, spec):
        mask = spec.get("mask", "random")
        held = profile.punct
        if isinstance(mask, int):
            return mask
        if mask == "all":
            return held
        bits = [i for i in range(profile.check) if (held >> i) & 1]
        if not bits:
            raise GenerationError("RELEASE needs a profile with held-back symbols")
        chosen = self.rng.sample(bits, self.rng.randint(1, len(bits)))
        return sum(1 << bit for bit in chosen)

    def checked_encode(self, profile, data):
        codeword = rscode.encode(profile, data)
        reference = xcheck.reedsolo_encode(profile, data)
        if profile.ext:
            last_root = gf.alpha_pow(profile.first_root + profile.check - 1)
            reference = reference + gf.word_eval_many(reference, [last_root])
        if codeword != reference:
            raise GenerationError(f"{profile.describe()}: encoder disagrees with reedsolo")
        return codeword

    # Received words
    def make_word(self, profile, spec):
        rng = self.rng
        if "received" in spec:
            return self.given_word(profile, spec["received"])
        data = [rng.randrange(256) for _ in range(profile.k)]
        codeword = self.checked_encode(profile, data)
        self.last_codeword = codeword
        held = set(profile.held_positions())
        sent = [position for position in range(profile.n) if position not in held]
        thresh = profile.erase_thresh
        low_range = spec.get("low_rel", [0, thresh - 1] if thresh else [0, 3])
        high_range = spec.get("high_rel", [thresh, 15] if thresh else [4, 15])
        word = list(codeword)
        for position in held:
            word[position] = 0

        if "channel" in spec:
            # Send the first transmission through the BPSK channel
            noisy = channel.BpskChannel(spec["channel"], rng.randrange(1 << 30))
            hard, reliability = noisy.transmit([codeword[position] for position in sent])
            rel = [0] * profile.n
            for position, symbol, value in zip(sent, hard, reliability):
                word[position] = symbol
                rel[position] = value
            return word, rel

        rel = [0] * profile.n
        for position in sent:
            rel[position] = pick(rng, high_range)

        # Place the extension symbol's fault first
        candidates = [position for position in sent if not (profile.ext and position == rscode.EXT_POSITION)]
        ext_mode = spec.get("ext")
        if ext_mode and not profile.ext:
            raise GenerationError("ext faults need n = 256")
        if ext_mode == "error":
            word[rscode.EXT_POSITION] ^= rng.randrange(1, 256)
        elif ext_mode == "erase":
            rel[rscode.EXT_POSITION] = pick(rng, low_range)
            word[rscode.EXT_POSITION] ^= rng.randrange(1, 256)
        elif ext_mode == "erase_right":
            rel[rscode.EXT_POSITION] = pick(rng, low_range)

        if spec.get("pattern") == "bm_length":
            return self.bm_length_word(profile, word), rel

        # Groups of chosen reliability, some of them wrong
        for group in spec.get("groups", []):
            count = min(pick(rng, group["count"]), len(candidates))
            members = rng.sample(candidates, count)
            taken = set(members)
            candidates = [position for position in candidates if position not in taken]
            wrong = min(pick(rng, group.get("wrong", 0)), count)
            for index, position in enumerate(members):
                rel[position] = pick(rng, group["rel"])
                if index < wrong:
                    word[position] ^= rng.randrange(1, 256)

        # Unreliable symbols, some of them wrong, then reliable errors
        low = min(pick(rng, spec.get("low", 0)), len(candidates))
        low_wrong = min(pick(rng, spec.get("low_wrong", [0, low])), low)
        errors = min(pick(rng, spec.get("errors", 0)), len(candidates) - low)
        chosen = rng.sample(candidates, low + errors)
        wrong_range = spec.get("low_wrong_rel", low_range)
        for index, position in enumerate(chosen[:low]):
            rel[position] = pick(rng, low_range)
            if index < low_wrong:
                rel[position] = pick(rng, wrong_range)
                word[position] ^= rng.randrange(1, 256)
        for position in chosen[low:]:
            word[position] ^= rng.randrange(1, 256)
        return word, rel

    def given_word(self, profile, received):
        """A word built by the caller: data, the errors added by position, and every reliability."""
        data, errors, rel = received
        codeword = self.checked_encode(profile, data)
        self.last_codeword = codeword
        word = list(codeword)
        for position, value in errors.items():
            word[position] ^= value
        for position in profile.held_positions():
            word[position] = 0
            if rel[position]:
                raise GenerationError("a held-back position must have reliability 0")
        return word, list(rel)

    def bm_length_word(self, profile, word):
        """Add a word whose syndromes are (x, 0, ..., 0) to the received word."""
        if profile.ext or profile.punct:
            raise GenerationError("the syndrome pattern needs a cyclic profile without puncturing")
        factor = [1]
        for j in range(1, profile.check):
            factor = gf.poly_mul(factor, [gf.alpha_pow(profile.first_root + j), 1])
        scale = self.rng.randrange(1, 256)
        pattern = [gf.mul(value, scale) for value in reversed(factor)]
        start = profile.n - len(pattern)
        for offset, value in enumerate(pattern):
            word[start + offset] ^= value
        synd = rscode.syndromes(profile, word)
        if synd[0] == 0 or any(synd[1:]):
            raise GenerationError("syndrome pattern came out wrong")
        return word

    def cross_check(self, profile, word, rel, hard):
        """Hold a cyclic hard decision against reedsolo wherever the rules make it bounded-distance."""
        erased = decoder.threshold_erasures(profile, rel)
        synd = rscode.syndromes(profile, word)
        if profile.ext or len(profile.held_positions()) == profile.check or not any(synd):
            return
        if len(erased) >= profile.check:
            return
        mine = hard.word if hard.writes_data else None
        if xcheck.reedsolo_decode(profile, word, erased) != mine:
            raise GenerationError(f"{profile.describe()}: hard decision differs from reedsolo")

    # Contexts
    def check_contexts(self):
        self.apbr(rec.REG_CTX_STATE, self.contexts.state_register())
        self.apbr(rec.REG_CTX_OWNER, self.contexts.owner_register())

    def release_context(self, index, strb=0xF):
        self.note(f"release context {index} with strobes {strb:x}")
        self.apbw(rec.REG_CTX_RELEASE, index, strb=strb)
        if strb & 1:
            self.contexts.release(index)

    def set_context_timeout(self, cycles):
        self.context_timeout = cycles
        self.apbw(rec.REG_CTX_TIMEOUT, cycles)

    def expire_contexts(self, wait=None):
        """Expire every parked context, by lowering CTX_TIMEOUT or by waiting for it."""
        parked = self.contexts.parked_indices()
        self.check_contexts()
        if wait is None:
            self.note(f"contexts {parked} expire at once when CTX_TIMEOUT drops below their count")
            self.apbw(rec.REG_CTX_TIMEOUT, 0xFFFFFFFF)
            self.check_contexts()
            self.apbw(rec.REG_CTX_TIMEOUT, 1)
            self.idle(20)
        else:
            self.note(f"contexts {parked} must still be parked {wait // 2} cycles on and expire by {wait + 500}")
            self.idle(wait // 2)
            self.check_contexts()
            self.idle(wait // 2 + 500)
        self.contexts.expire_all()
        self.check_contexts()
        bit = 1 << rec.IRQ_CTX_EXPIRED
        self.irq_bits |= bit
        self.read_irq()
        self.apbw(rec.REG_IRQ_STATUS, bit)
        self.irq_bits &= ~bit
        self.read_irq()
        self.set_context_timeout(0)

    def expire_named(self, indices):
        """The named contexts have reached CTX_TIMEOUT by now, and the others still wait."""
        for index in indices:
            if self.contexts.contexts[index].state != contexts.PARKED:
                raise GenerationError(f"context {index} is not parked, so it cannot expire")
            self.contexts.expire(index)
        self.note(f"contexts {list(indices)} must have expired by now")
        self.check_contexts()
        self.irq_bits |= 1 << rec.IRQ_CTX_EXPIRED
        self.read_irq()

    def busy_registers(self, index, queue_index):
        """CTX_STATE and CTX_OWNER with the context held busy by a job of the queue."""
        shift = 2 * index
        state = self.contexts.state_register() & ~(3 << shift) | contexts.BUSY << shift
        owner = self.contexts.owner_register() & ~(3 << shift) | (queue_index & 3) << shift
        return state, owner

    def release_busy(self, index, queue_index):
        """CTX_RELEASE of a context that a job of the queue holds busy is ignored."""
        state, owner = self.busy_registers(index, queue_index)
        self.note(f"release context {index} while queue {queue_index} holds it busy")
        self.apbr(rec.REG_CTX_STATE, state)
        self.apbw(rec.REG_CTX_RELEASE, index)
        self.apbr(rec.REG_CTX_STATE, state)
        self.apbr(rec.REG_CTX_OWNER, owner)

    def timeout_busy(self, index, queue_index, cycles):
        """CTX_TIMEOUT lowered below the count of a busy context expires nothing, because its timer is stopped."""
        if any(self.contexts.contexts[other].state == contexts.PARKED
               for other in range(contexts.NUM_CONTEXTS) if other != index):
            raise GenerationError("another parked context would expire at the new CTX_TIMEOUT")
        self.note(f"CTX_TIMEOUT lowered to {cycles} while queue {queue_index} holds context {index} busy")
        self.apbr(rec.REG_CTX_STATE, self.busy_registers(index, queue_index)[0])
        self.set_context_timeout(cycles)
        self.idle(20)
        self.check_busy(index, queue_index)

    def check_busy(self, index, queue_index):
        """The context is busy for the queue and no context has expired."""
        state, owner = self.busy_registers(index, queue_index)
        self.apbr(rec.REG_CTX_STATE, state)
        self.apbr(rec.REG_CTX_OWNER, owner)
        self.apbr(rec.REG_IRQ_STATUS, 0, 1 << rec.IRQ_CTX_EXPIRED)

    # Soft path activity and the passes open on the bth_gmd link
    def soft_guard(self, armed):
        self.emit("soft_guard", int(armed))

    def soft_check(self, active):
        self.emit("soft_check", int(active))

    def soft_wait(self, active, timeout):
        self.budget += timeout
        self.emit("soft_wait", int(active), f"{timeout:x}")

    def link_check(self, passes):
        self.emit("link_open", f"{passes:x}")

    def link_wait(self, passes, timeout):
        self.budget += timeout
        self.emit("link_wait", *self.hexs(passes, timeout))

    def link_wait_offer(self, queue_index, ends, timeout):
        """Wait until the soft engines have offered this many more end beats of the queue's passes."""
        self.budget += timeout
        self.emit("link_wait_offer", *self.hexs(queue_index, ends, timeout))

    def check_drained(self, queue_indices):
        """Every named queue runs with nothing fetched, in flight or waiting for a status write."""
        for queue_index in queue_indices:
            self.apbr(rec.reg_qstatus(queue_index), rec.QSTATE_RUNNING | rec.QSTATUS_DRAINED, 0x7)

    # Q-Channel
    def check_qactive(self, expected):
        """Check o_qactive once the last APB access, which raises it, has gone."""
        self.idle(8)
        self.emit("qactive", int(expected))

    def quiesce(self, accept):
        """Lower QREQn and expect the block to stop, or to deny when it has work."""
        self.note("Q-Channel request, expecting " + ("accept" if accept else "deny"))
        self.emit("qreq", 0)
        if accept:
            self.emit("qwait", 0, 0, 8)
            self.check_qactive(False)
            self.apbr(rec.REG_QCH_STATUS, rec.QCH_STOPPED | rec.QCH_QACTIVE)
            self.apbr(rec.REG_ID, rec.ID_VALUE)
            self.apbw(rec.REG_CTX_TIMEOUT, 0x1234)
            self.apbr(rec.REG_CTX_TIMEOUT, 0x1234)
            self.apbw(rec.REG_CTX_TIMEOUT, self.context_timeout)
        else:
            self.emit("qwait", 1, 1, 8)
            self.emit("qactive", 1)
            self.apbr(rec.REG_QCH_STATUS, rec.QCH_QACTIVE)

    def wake(self):
        self.note("Q-Channel request withdrawn")
        self.emit("qreq", 1)
        self.emit("qwait", 1, 0, 8)
        self.apbr(rec.REG_QCH_STATUS, rec.QCH_QACTIVE)

    def doorbell_while_stopped(self, queue_index):
        """A PROD write while stopped waits with QACTIVE high until the core clock runs."""
        queue = self.queues[queue_index]
        self.note(f"queue {queue_index}: PROD written while the core clock is stopped")
        self.apbr(rec.REG_QCH_STATUS, rec.QCH_STOPPED | rec.QCH_QACTIVE)
        self.emit("apbw_held", *self.hexs(rec.reg_prod(queue_index), queue.prod, 300))

    def write_while_stopped(self, register, queue_index=0, ctx=0):
        """A QCTRL, CONS or CTX_RELEASE write while stopped waits with QACTIVE high as PROD does."""
        if register == "qctrl":
            queue = self.queues[queue_index]
            addr, data = rec.reg_qctrl(queue_index), queue.size_log2 << rec.QCTRL_SIZE_SHIFT | rec.QCTRL_ENABLE
        elif register == "cons":
            queue = self.queues[queue_index]
            if queue.pending:
                raise GenerationError(f"queue {queue_index} has jobs, so its CONS cannot be written")
            addr, data = rec.reg_cons(queue_index), queue.prod
        elif register == "ctx_release":
            addr, data = rec.REG_CTX_RELEASE, ctx
            self.contexts.release(ctx)
        else:
            raise GenerationError(f"no held write for register '{register}'")
        self.note(f"{register} written while the core clock is stopped")
        self.apbr(rec.REG_QCH_STATUS, rec.QCH_STOPPED | rec.QCH_QACTIVE)
        self.emit("apbw_held", *self.hexs(addr, data, 300))

    # Queue operations
    def doorbell(self, queue_index):
        queue = self.queues[queue_index]
        self.apbw(rec.reg_prod(queue_index), queue.prod)

    def wait_queue(self, queue_index):
        queue = self.queues[queue_index]
        timeout = max(CYCLES_MIN_WAIT, CYCLES_PER_JOB * len(queue.pending))
        if queue.error_seq >= 0:
            self.wait_error(queue_index, timeout)
            return
        self.poll(rec.reg_cons(queue_index), queue.prod, 0xFFF, timeout)
        if queue.pending:
            self.irq_bits |= 1 << (rec.IRQ_DONE + queue_index)

    def wait_error(self, queue_index, timeout):
        """Wait for the queue to reach ERROR and drain, then check the error registers."""
        queue = self.queues[queue_index]
        failed = next(job for job in queue.pending if job.seq == queue.error_seq)
        self.note(f"queue {queue_index}: waiting for ERROR after the status write of {failed.label}")
        self.poll(rec.reg_qstatus(queue_index), rec.QSTATE_ERROR | rec.QSTATUS_DRAINED, 0x7, timeout)
        self.check_error_registers(queue_index, failed)
        queue.mode = "error"

    def check_error_registers(self, queue_index, failed):
        """CONS, ERR_ADDR, ERR_INFO, QERR and DRAIN_COUNT once a queue has drained after a status write error."""
        queue = self.queues[queue_index]
        self.apbr(rec.reg_cons(queue_index), failed.ring_index, 0xFFF)
        self.apbr(rec.REG_ERR_ADDR, failed.stat_addr)
        self.apbr(rec.REG_ERR_INFO, 1 << 31 | queue_index)
        self.apbr(rec.REG_IRQ_STATUS, 1 << (rec.IRQ_QERR + queue_index), 1 << (rec.IRQ_QERR + queue_index))
        remaining = sum(1 for job in queue.pending if job.seq > queue.error_seq)
        if remaining < 16:
            # DRAIN_COUNT can only count jobs posted after the failed one
            limit_mask = ~((1 << (16 + remaining.bit_length())) - 1) & ALL_ONES32
            self.apbr(rec.reg_qstatus(queue_index), 0, limit_mask)
        if any(job.seq < queue.error_seq for job in queue.pending):
            self.irq_bits |= 1 << (rec.IRQ_DONE + queue_index)
        self.irq_bits |= 1 << (rec.IRQ_QERR + queue_index)

    def abort(self, queue_index, after_seq=None, after_cycles=None, must_abort=()):
        queue = self.queues[queue_index]
        for job in queue.pending:
            if job.seq in must_abort:
                # The abort lands well inside this job, which then frees its context
                job.must_abort = True
                if rec.status_context(job.desc) and job.status.result not in (rec.RES_MALFORMED,
                                                                               rec.RES_CTX_NOT_FREE):
                    self.contexts.drop(job.desc.ctx)
                self.note(f"queue {queue_index}: {job.label} must complete ABORTED")
        if after_seq is not None:
            job = next(job for job in queue.pending if job.seq == after_seq)
            self.note(f"queue {queue_index}: abort after the status record of {job.label}")
            self.emit("wait_write", *self.hexs(job.stat_addr, CYCLES_MIN_WAIT + CYCLES_PER_JOB * after_seq))
        if after_cycles is not None:
            self.note(f"queue {queue_index}: abort after {after_cycles} cycles")
            self.idle(after_cycles)
        self.apbw(rec.reg_qctrl(queue_index), rec.QCTRL_ENABLE | rec.QCTRL_ABORT, strb=0x1)
        timeout = max(CYCLES_MIN_WAIT, CYCLES_PER_JOB * len(queue.pending))
        self.poll(rec.reg_qstatus(queue_index), rec.QSTATE_DISABLED, 0x3, timeout)
        self.apbr(rec.reg_qctrl(queue_index), queue.size_log2 << rec.QCTRL_SIZE_SHIFT)
        bit = 1 << (rec.IRQ_ABORT_DONE + queue_index)
        self.apbr(rec.REG_IRQ_STATUS, bit, bit)
        if queue.error_seq >= 0:
            # The error response of a record sent before the abort turns the abort into a drain
            failed = next(job for job in queue.pending if job.seq == queue.error_seq)
            self.note(f"queue {queue_index}: the status write of {failed.label} fails while the queue aborts")
            self.check_error_registers(queue_index, failed)
            self.irq_bits |= bit
            queue.mode = "abort_error"
            return
        self.emit("save_cons", *self.hexs(queue_index, queue.pending[0].ring_index if queue.pending else queue.prod,
                                          queue.size))
        self.irq_bits |= bit
        if queue.pending:
            self.irq_unsure |= 1 << (rec.IRQ_DONE + queue_index)
        queue.mode = "aborted"

    def restart(self, queue_index, skip_failed=False):
        queue = self.queues[queue_index]
        if skip_failed and queue.mode != "error":
            raise GenerationError(f"queue {queue_index} is not in ERROR, so there is no failed record to skip")
        if queue.mode in ("error", "abort_error"):
            self.note(f"queue {queue_index}: restart after the status write error")
            self.apbw(rec.reg_qctrl(queue_index), 0, strb=0x1)
            self.poll(rec.reg_qstatus(queue_index), rec.QSTATE_DISABLED, 0x3, CYCLES_MIN_WAIT)
            self.emit("err_clear")
            bit = 1 << (rec.IRQ_QERR + queue_index)
            self.apbw(rec.REG_IRQ_STATUS, bit)
            self.irq_bits &= ~bit
            self.apbr(rec.REG_ERR_INFO, 0, 1 << 31)
            if skip_failed:
                self.skip_failed(queue_index)
                return
            self.enable_queue(queue_index)
            queue.error_seq = -1
            queue.mode = "restarted_error"
            self.irq_bits |= 1 << (rec.IRQ_DONE + queue_index)
        elif queue.mode == "aborted":
            self.note(f"queue {queue_index}: enable again after the abort")
            self.enable_queue(queue_index)
            queue.mode = "restarted_abort"
            if queue.pending:
                self.irq_unsure |= 1 << (rec.IRQ_DONE + queue_index)
        else:
            raise GenerationError(f"queue {queue_index} has nothing to restart from")
        timeout = max(CYCLES_MIN_WAIT, CYCLES_PER_JOB * len(queue.pending))
        self.poll(rec.reg_cons(queue_index), queue.prod, 0xFFF, timeout)

    def skip_failed(self, queue_index):
        """Give up the failed record and every descriptor after it, and run the queue empty."""
        queue = self.queues[queue_index]
        self.note(f"queue {queue_index}: CONS moved to PROD {queue.prod}, past the failed record")
        self.apbw(rec.reg_cons(queue_index), queue.prod)
        self.apbr(rec.reg_cons(queue_index), queue.prod, 0xFFF)
        self.enable_queue(queue_index)

        # Wait for RUNNING with nothing to drain. DRAIN_COUNT keeps the count of the last ERROR.
        self.poll(rec.reg_qstatus(queue_index), rec.QSTATE_RUNNING | rec.QSTATUS_DRAINED, 0x00000007, 1000)
        queue.pending = []
        queue.error_seq = -1
        queue.mode = "normal"

    def check_queue_registers(self, queue_index, enable):
        """QCTRL and PROD hold what software last wrote."""
        queue = self.queues[queue_index]
        qctrl = queue.size_log2 << rec.QCTRL_SIZE_SHIFT | (rec.QCTRL_ENABLE if enable else 0)
        self.apbr(rec.reg_qctrl(queue_index), qctrl)
        self.apbr(rec.reg_prod(queue_index), queue.prod, 0xFFF)

    def check_not_fetched(self, job):
        """The block has never read the job's descriptor."""
        self.note(f"the descriptor of {job.label} must not have been fetched")
        self.emit("noread", *self.hexs(job.desc_addr, job.desc_addr + rec.DESC_BYTES))

    # Same-cycle sweeps
    def sweep_w1c(self, queue_index, profile_index, offsets):
        """W1C of DONE[q] moved one cycle per job across the cycle that the job's record sets it."""
        queue = self.queues[queue_index]
        bit = 1 << (rec.IRQ_DONE + queue_index)
        enable = self.irq_enable
        self.set_irq_enable(bit)
        self.emit("apb_idle", "0")
        for offset in range(offsets[0], offsets[1] + 1):
            job = self.new_job(queue_index, {"op": "encode", "profile": profile_index, "straddle": 0})
            self.note(f"queue {queue_index}: W1C of DONE {offset} cycles after the status write of {job.label}")
            self.doorbell(queue_index)
            self.emit("wait_write", *self.hexs(job.stat_addr, CYCLES_MIN_WAIT))
            self.idle(offset)
            self.emit("w1c_race", *self.hexs(rec.REG_IRQ_STATUS, bit))
            self.poll(rec.reg_cons(queue_index), queue.prod, 0xFFF, CYCLES_MIN_WAIT)
            self.emit("w1c_check", *self.hexs(rec.REG_IRQ_STATUS, bit))
            self.apbw(rec.REG_IRQ_STATUS, bit)
        self.emit("w1c_span")

        # Return to the testbench's default of up to 3 idle cycles between accesses
        self.emit("apb_idle", "3")
        self.set_irq_enable(enable)

    def sweep_profile_copy(self, queue_index, profile_index, first_root, offsets):
        """PCODE rewritten one cycle later per ENCODE job across the cycle the job copies its profile."""
        old = self.profiles[profile_index]
        new = dataclasses.replace(old, first_root=first_root)
        self.note(f"profile {profile_index}: FIRST_ROOT {old.first_root} rewritten to {first_root} as each job "
                  f"is accepted")
        self.emit("apb_idle", "0")
        for offset in range(offsets[0], offsets[1] + 1):
            self.profiles[profile_index] = old
            self.apbw(rec.reg_pcode(profile_index), old.pcode())
            job = self.new_job(queue_index, {"op": "encode", "profile": profile_index, "straddle": 0})
            job.rewritten_dst = rscode.first_transmission(new, self.checked_encode(new, job.src_data))
            if job.rewritten_dst == job.dst_data:
                raise GenerationError(f"{job.label}: both first roots give the same output")
            self.note(f"queue {queue_index}: PCODE written {offset} cycles after the doorbell of {job.label}")
            self.emit("race_clear")
            self.doorbell(queue_index)
            self.idle(offset)
            self.apbw(rec.reg_pcode(profile_index), new.pcode())
            self.profiles[profile_index] = new
            self.wait_queue(queue_index)
            self.check_queue(queue_index)
            self.emit("copy_check")
        self.emit("copy_span")
        self.emit("apb_idle", "3")
        self.profiles[profile_index] = old
        self.apbw(rec.reg_pcode(profile_index), old.pcode())

    def sweep_completion(self, data_queue, check_queue, offsets, data_spec, check_spec):
        """A job that ends at the check stage posted one cycle later per pair behind a datapath job."""
        self.emit("apb_idle", "0")
        for offset in range(offsets[0], offsets[1] + 1):
            first = self.new_job(data_queue, data_spec)
            self.doorbell(data_queue)
            self.idle(offset)
            second = self.new_job(check_queue, check_spec)
            self.note(f"{second.label} posted {offset} cycles after {first.label}")
            self.doorbell(check_queue)
            self.wait_queue(check_queue)
            self.wait_queue(data_queue)
        self.emit("complete_span", "1")
        self.emit("apb_idle", "3")

    # Checks
    def alternatives(self, queue, job):
        done = Alternative(CLASS_DONE, COND_ALWAYS, *job.status.words(), dst=job.expected_dst())
        if job.status.result == rec.RES_DATA_WRITE_ERR:
            done.dst = None
        aborted_status = self.status_for(job.desc, job.ring_index, rec.RES_ABORTED)
        aborted = Alternative(CLASS_ABORTED, COND_CONSUMED, *aborted_status.words())
        fill = job.stat_fill
        fill0 = int.from_bytes(bytes(fill[:8]), "little")
        fill1 = int.from_bytes(bytes(fill[8:]), "little")
        untouched = Alternative(CLASS_UNTOUCHED, COND_LEFT, fill0, fill1, dst=job.dst_fill)

        if queue.mode == "normal":
            if job.rewritten_dst is not None:
                return [done, Alternative(CLASS_REWRITTEN, COND_ALWAYS, *job.status.words(), dst=job.rewritten_dst)]
            if job.expiry_race:
                expired_status = self.status_for(job.desc, job.ring_index, rec.RES_CTX_EXPIRED)
                return [done, Alternative(CLASS_EXPIRED, COND_ALWAYS, *expired_status.words(), dst=job.dst_fill)]
            return [done]
        if job.must_abort and queue.mode in ("aborted", "restarted_abort"):
            return [aborted]
        if queue.mode == "aborted":
            done.cond = COND_CONSUMED
            return [done, aborted, untouched]
        if queue.mode == "restarted_abort":
            done_after = Alternative(CLASS_DONE, COND_LEFT, done.word0, done.word1, dst=done.dst)
            done.cond = COND_CONSUMED
            return [done, aborted, done_after]
        if queue.mode in ("error", "abort_error"):
            if job.seq < queue.error_seq:
                return [done]
            untouched.cond = COND_ALWAYS
            if job.seq == queue.error_seq:
                untouched.dst = job.expected_dst()
                return [untouched]
            untouched.dst = None
            # A record sent before the error response returned is written but never consumed
            if job.seq < queue.error_seq + STATUS_WRITES_PER_QUEUE:
                done.dst = None
                if queue.mode == "abort_error":
                    aborted.cond = COND_ALWAYS
                    return [untouched, done, aborted]
                return [untouched, done]
            return [untouched]
        if queue.mode == "restarted_error":
            return [done]
        raise GenerationError(f"queue mode {queue.mode}")

    def check_queue(self, queue_index, order=True):
        queue = self.queues[queue_index]
        jobs = queue.pending
        self.note(f"queue {queue_index}: checking {len(jobs)} status records and buffers")
        self.emit("tally_clear")
        base = jobs[0].seq if jobs else 0
        for job in jobs:
            self.emit("case", job.label, *self.hexs(queue_index, job.seq - base, job.stat_addr, job.desc.dst,
                                                   job.dst_len))
            for alt in self.alternatives(queue, job):
                tokens = self.hexs(alt.cls, alt.cond, alt.word0, alt.word1, alt.mask0, alt.mask1)
                if alt.dst is None:
                    self.emit("alt", *tokens, 0)
                else:
                    self.emit("alt", *tokens, 1, *[f"{value:02x}" for value in alt.dst])
            self.emit("endcase")
            if queue.mode in ("normal", "restarted_error") and job.writes_data:
                self.emit("before", *self.hexs(job.desc.dst, job.desc.dst + job.dst_len, job.stat_addr))
            if queue.mode == "normal" and job.status.result == rec.RES_MALFORMED:
                self.emit("noread", *self.hexs(job.desc.src, job.desc.src + max(job.src_len, 1)))
        if queue.mode in ("normal", "restarted_error"):
            for job in jobs:
                if job.link_pass is not None and not job.expiry_race:
                    job.link_pass.required = True
        if order and queue.mode in ("normal", "restarted_error"):
            for first, second in zip(jobs, jobs[1:]):
                self.emit("order", *self.hexs(first.stat_addr, second.stat_addr))
        if queue.mode == "aborted":
            self.emit("tally", *self.hexs(queue_index, CLASS_ABORTED, 0, 15))
        queue.history.extend(jobs)
        if queue.mode not in ("aborted", "error", "abort_error"):
            queue.pending = []
            queue.mode = "normal"

    def check_irq(self, done=(), qerr=(), abort_done=(), clear=True, ctx_expired=False):
        """Check IRQ_STATUS and o_irq, with the bits a test names matching the ones tracked."""
        named = int(ctx_expired) << rec.IRQ_CTX_EXPIRED
        for queue_index in done:
            named |= 1 << (rec.IRQ_DONE + queue_index)
        for queue_index in qerr:
            named |= 1 << (rec.IRQ_QERR + queue_index)
        for queue_index in abort_done:
            named |= 1 << (rec.IRQ_ABORT_DONE + queue_index)
        if (named ^ self.irq_bits) & ~self.irq_unsure:
            raise GenerationError(f"irq step names {named:#x}, the queues set {self.irq_bits:#x}")
        self.read_irq()
        if clear:
            self.apbw(rec.REG_IRQ_STATUS, self.irq_bits | self.irq_unsure)
            self.irq_bits = 0
            self.irq_unsure = 0
            self.read_irq()

    def read_irq(self):
        self.apbr(rec.REG_IRQ_STATUS, self.irq_bits, 0x1FFF & ~self.irq_unsure)
        if self.irq_bits & self.irq_enable:
            self.emit("irq", 1)
        elif not self.irq_unsure & self.irq_enable:
            self.emit("irq", 0)

    def finish(self):
        self.note("interrupt status at the end of the test")
        self.read_irq()
        required = sum(1 for expected in self.link_passes if expected.required)
        self.emit("link", *self.hexs(required, len(self.link_passes)))
        header = [self.lines[0], f"timeout {self.budget * 2 + 200000:x}"]
        if self.xfail:
            header.append(f"xfail {self.xfail.scope} {self.xfail.reason}")
        return "\n".join(header + self.lines[1:] + ["end"]) + "\n"

    def link_text(self):
        return link.render(self.link_passes)
