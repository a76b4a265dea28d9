#!/usr/bin/env python3
"""Expand the top-level test cases into scenario files."""

import argparse
import json
import pathlib
import sys
import zlib

import contexts
import engine_steps
import engines
import known_failing
import link
from link import algo
import records as rec
import rscode
from scenario import GenerationError, Scenario

CASES_DIR = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases"

# Longest wait for a status record that a doorbell waits on
CYCLES_WAIT_RECORD = 100000

# Soft engines of the build that the scenarios run on, which CONFIG gives
soft_engines = engines.package_engines()


def load_known_failing(path=known_failing.PATH):
    """Top-level test name to scope and reason, for the tests that fail for a reason outside the testbench."""
    try:
        listed = known_failing.read(path)
    except known_failing.ListError as error:
        raise GenerationError(str(error)) from error
    return {name.removeprefix("top/"): entry for name, entry in listed.items() if name.startswith("top/")}


def profile_from(spec):
    keys = {"n": "n", "check": "check", "first_root": "first_root", "punct": "punct", "policy": "policy",
            "thresh": "erase_thresh", "accept": "accept", "ext": "ext"}
    return rscode.Profile(**{keys[key]: value for key, value in spec.items() if key in keys})


def expand_jobs(scenario, queue, specs, shuffle):
    entries = []
    for spec in specs:
        entries += [spec] * spec.get("count", 1)
    if shuffle:
        scenario.rng.shuffle(entries)
    return [scenario.new_job(queue, spec) for spec in entries]


def find_job(scenario, queue_index, seq):
    queue = scenario.queues[queue_index]
    for job in queue.history + queue.pending:
        if job.seq == seq:
            return job
    raise GenerationError(f"queue {queue_index} has no job {seq}")


def register_checks(scenario):
    """Reset values, access rules and PSTATUS codes of the register map."""
    sc = scenario
    sc.note("registers: identification and reset values")
    sc.apbr(rec.REG_ID, rec.ID_VALUE)
    sc.apbr(rec.REG_VERSION, rec.VERSION_VALUE)
    for addr in (rec.REG_IRQ_STATUS, rec.REG_IRQ_ENABLE, rec.REG_CTX_TIMEOUT, rec.REG_CTX_RELEASE,
                 rec.REG_CTX_STATE, rec.REG_CTX_OWNER, rec.REG_ERR_ADDR, rec.REG_ERR_INFO):
        sc.apbr(addr, 0)
    sc.apbr(rec.REG_QCH_STATUS, rec.QCH_QACTIVE)
    sc.apbr(rec.REG_CONFIG, soft_engines)
    for queue in range(rec.NUM_QUEUES):
        sc.apbr(rec.reg_qctrl(queue), rec.QCTRL_RESET)
        sc.apbr(rec.reg_qstatus(queue), rec.QSTATUS_DRAINED)
        for addr in (rec.reg_desc_base(queue), rec.reg_stat_base(queue), rec.reg_prod(queue), rec.reg_cons(queue)):
            sc.apbr(addr, 0)
    for index in range(rec.NUM_PROFILES):
        sc.apbr(rec.reg_pcode(index), rscode.PROFILE_RESET.pcode())
        sc.apbr(rec.reg_ppunct(index), 0)
        sc.apbr(rec.reg_ppolicy(index), rscode.PROFILE_RESET.ppolicy())
        sc.apbr(rec.reg_pstatus(index), 1)

    sc.note("registers: read-only and unmapped addresses give PSLVERR and change nothing")
    read_only = [(rec.REG_ID, rec.ID_VALUE), (rec.REG_VERSION, rec.VERSION_VALUE), (rec.REG_CTX_STATE, 0),
                 (rec.REG_CTX_OWNER, 0), (rec.REG_ERR_ADDR, 0), (rec.REG_ERR_INFO, 0),
                 (rec.REG_CONFIG, soft_engines), (rec.reg_qstatus(1), rec.QSTATUS_DRAINED),
                 (rec.reg_pstatus(3), 1)]
    for addr, value in read_only:
        for strb in (0xF, 0x1, 0x0):
            sc.apbw(addr, 0xFFFFFFFF, strb=strb, error=1)
        sc.apbr(addr, value)
    for addr in (0x030, 0x0FC, 0x118, 0x11C, 0x178, 0x17C, 0x180, 0x1FC, 0x280, 0x2FC, 0x300, 0x800, 0xFFC):
        sc.apbw(addr, 0x12345678, error=1)
        sc.apbr(addr, 0, error=1)

    sc.note("registers: address bits [1:0] not zero give PSLVERR and change nothing")
    misaligned = [(rec.REG_ID + 1, rec.REG_ID, rec.ID_VALUE), (rec.REG_IRQ_ENABLE + 1, rec.REG_IRQ_ENABLE, 0),
                  (rec.REG_CTX_TIMEOUT + 2, rec.REG_CTX_TIMEOUT, 0), (rec.REG_CTX_TIMEOUT + 3, rec.REG_CTX_TIMEOUT, 0),
                  (rec.reg_prod(0) + 2, rec.reg_prod(0), 0), (rec.reg_desc_base(2) + 1, rec.reg_desc_base(2), 0),
                  (rec.reg_pcode(0) + 1, rec.reg_pcode(0), rscode.PROFILE_RESET.pcode()),
                  (rec.reg_ppolicy(7) + 3, rec.reg_ppolicy(7), rscode.PROFILE_RESET.ppolicy())]
    for addr, aligned, value in misaligned:
        sc.apbw(addr, 0xFFFFFFFF, error=1)
        sc.apbr(addr, 0, error=1)
        sc.apbr(aligned, value)
    sc.emit("apb_prot", "7")
    sc.apbr(rec.REG_ID, rec.ID_VALUE)
    sc.emit("apb_prot", "0")

    sc.note("registers: byte strobes and reserved bits")
    sc.apbw(rec.REG_CTX_TIMEOUT, 0xA1B2C3D4)
    sc.apbw(rec.REG_CTX_TIMEOUT, 0x55667788, strb=0x5)
    sc.apbr(rec.REG_CTX_TIMEOUT, 0xA166C388)
    sc.apbw(rec.REG_CTX_TIMEOUT, 0x00000000, strb=0x0)
    sc.apbr(rec.REG_CTX_TIMEOUT, 0xA166C388)
    sc.apbw(rec.REG_CTX_TIMEOUT, 0)
    sc.apbw(rec.REG_IRQ_ENABLE, 0xFFFFFFFF, strb=0x1)
    sc.apbr(rec.REG_IRQ_ENABLE, 0x000000FF)
    sc.apbw(rec.REG_IRQ_ENABLE, 0xFFFFFFFF, strb=0xE)
    sc.apbr(rec.REG_IRQ_ENABLE, 0x00001FFF)
    sc.apbw(rec.REG_IRQ_ENABLE, 0)
    sc.apbr(rec.REG_CTX_RELEASE, 0)
    sc.apbw(rec.REG_CTX_RELEASE, 0x5)
    sc.apbr(rec.REG_CTX_STATE, 0)
    for queue in range(rec.NUM_QUEUES):
        sc.apbw(rec.reg_desc_base(queue), 0xFFFFFFFF)
        sc.apbr(rec.reg_desc_base(queue), 0xFFFFFFE0)
        sc.apbw(rec.reg_stat_base(queue), 0x12345678, strb=0x3)
        sc.apbr(rec.reg_stat_base(queue), 0x00005670)
        sc.apbw(rec.reg_stat_base(queue), 0xFFFFFFFF)
        sc.apbr(rec.reg_stat_base(queue), 0xFFFFFFF0)
        sc.apbw(rec.reg_prod(queue), 0xFFFFFFFF)
        sc.apbr(rec.reg_prod(queue), 0x3)
        sc.apbw(rec.reg_cons(queue), 0xFFFFFFFE)
        sc.apbr(rec.reg_cons(queue), 0x2)
        sc.apbw(rec.reg_qctrl(queue), 0xFFFFFCFC)
        sc.apbr(rec.reg_qctrl(queue), 0xC << rec.QCTRL_SIZE_SHIFT)
        sc.apbr(rec.reg_prod(queue), 0x3)
        sc.apbr(rec.reg_cons(queue), 0x2)
        sc.apbw(rec.reg_prod(queue), 0xABC)
        sc.apbr(rec.reg_prod(queue), 0xABC)
        sc.apbw(rec.reg_qctrl(queue), 0xD << rec.QCTRL_SIZE_SHIFT, error=1)
        sc.apbw(rec.reg_qctrl(queue), 0x1 << rec.QCTRL_SIZE_SHIFT, error=1)
        sc.apbr(rec.reg_qctrl(queue), 0xC << rec.QCTRL_SIZE_SHIFT)
        sc.apbw(rec.reg_qctrl(queue), rec.QCTRL_RESET)
        for addr in (rec.reg_desc_base(queue), rec.reg_stat_base(queue), rec.reg_prod(queue), rec.reg_cons(queue)):
            sc.apbw(addr, 0)
    for index in range(rec.NUM_PROFILES):
        sc.apbw(rec.reg_pcode(index), 0xFFFFFFFF)
        sc.apbr(rec.reg_pcode(index), 0xFF3F03FF)
        sc.apbw(rec.reg_ppolicy(index), 0xFFFFFFFF)
        sc.apbr(rec.reg_ppolicy(index), 0x1FFF00F3)
        sc.apbw(rec.reg_ppunct(index), 0xFFFFFFFF)
        sc.apbr(rec.reg_ppunct(index), 0xFFFFFFFF)
        sc.apbw(rec.reg_ppunct(index), 0)

    sc.note("registers: PSTATUS names the first failing check")
    failing = [
        dict(n=15, check=4), dict(n=300, check=4, ext=1), dict(n=0, check=40, policy=3),
        dict(n=256, check=4, ext=0), dict(n=255, check=4, ext=1), dict(n=100, check=1),
        dict(n=100, check=33, policy=3), dict(n=20, check=32), dict(n=16, check=16), dict(n=100, check=4, punct=0x10),
        dict(n=100, check=32, punct=0x1), dict(n=100, check=8, policy=3), dict(n=256, check=32, ext=1),
        dict(n=16, check=15, punct=0x7FFF), dict(n=255, check=2, policy=2),
    ]
    for position, fields in enumerate(failing):
        index = position % rec.NUM_PROFILES
        sc.set_profile(index, rscode.Profile(**fields))
    for index in range(rec.NUM_PROFILES):
        sc.set_profile(index, rscode.PROFILE_RESET)

    sc.note("registers: ring registers are locked while a queue runs")
    queue = sc.setup_queue(3, 2)
    sc.poll(rec.reg_qstatus(3), rec.QSTATE_RUNNING, 0x3, 1000)
    sc.apbw(rec.reg_desc_base(3), 0x12340000, error=1)
    sc.apbw(rec.reg_stat_base(3), 0x12340000, error=1)
    sc.apbw(rec.reg_cons(3), 1, error=1)
    sc.apbw(rec.reg_qctrl(3), 0x3 << rec.QCTRL_SIZE_SHIFT | rec.QCTRL_ENABLE, error=1)
    sc.apbw(rec.reg_qctrl(3), 0x2 << rec.QCTRL_SIZE_SHIFT | rec.QCTRL_ENABLE)
    sc.apbr(rec.reg_desc_base(3), queue.desc_base)
    sc.apbr(rec.reg_stat_base(3), queue.stat_base)
    sc.apbr(rec.reg_cons(3), 0)
    sc.apbw(rec.reg_qctrl(3), 0, strb=0x1)
    sc.poll(rec.reg_qstatus(3), rec.QSTATE_DISABLED | rec.QSTATUS_DRAINED, 0x7, 1000)
    sc.apbr(rec.REG_IRQ_STATUS, 0)
    sc.apbw(rec.reg_qctrl(3), rec.QCTRL_ABORT, strb=0x1)
    sc.apbr(rec.reg_qstatus(3), rec.QSTATE_DISABLED | rec.QSTATUS_DRAINED, 0x7)
    sc.apbr(rec.reg_qctrl(3), 0x2 << rec.QCTRL_SIZE_SHIFT)
    sc.apbr(rec.REG_IRQ_STATUS, 1 << (rec.IRQ_ABORT_DONE + 3))
    sc.apbw(rec.REG_IRQ_STATUS, 1 << (rec.IRQ_ABORT_DONE + 3))
    sc.apbr(rec.REG_IRQ_STATUS, 0)
    sc.apbw(rec.reg_cons(3), 1)
    sc.apbr(rec.reg_cons(3), 1)
    sc.apbw(rec.reg_cons(3), 0)


def reset_values(scenario):
    sc = scenario
    sc.apbr(rec.REG_IRQ_STATUS, 0)
    sc.apbr(rec.REG_ERR_INFO, 0)
    sc.apbr(rec.REG_CTX_STATE, 0)
    for queue in range(rec.NUM_QUEUES):
        sc.apbr(rec.reg_qctrl(queue), rec.QCTRL_RESET)
        sc.apbr(rec.reg_qstatus(queue), rec.QSTATUS_DRAINED)
        sc.apbr(rec.reg_prod(queue), 0)
        sc.apbr(rec.reg_cons(queue), 0)
    for index in range(rec.NUM_PROFILES):
        sc.apbr(rec.reg_pcode(index), rscode.PROFILE_RESET.pcode())
        sc.apbr(rec.reg_pstatus(index), 1)


def resume_rounds(scenario, step):
    """Resume the named contexts batch by batch until each decodes or holds nothing back."""
    sc = scenario
    queue_index = step["queue"]
    spec = {key: value for key, value in step.items() if key in ("batch", "rel", "errors", "straddle")}
    spec.update(op="resume", mask=step.get("mask", "batch"))
    rounds = 0
    while True:
        waiting = [index for index in step["ctx"] if sc.contexts.contexts[index].state == contexts.PARKED
                   and sc.contexts.contexts[index].owner == queue_index]
        if not waiting:
            break
        rounds += 1
        if rounds > step.get("max_rounds", 32):
            raise GenerationError(f"contexts {waiting} are still parked after {rounds - 1} rounds")
        for index in waiting:
            sc.new_job(queue_index, dict(spec, ctx=index))
        sc.note(f"queue {queue_index}: round {rounds}, resuming contexts {waiting}")
        sc.doorbell(queue_index)
        sc.wait_queue(queue_index)
        sc.check_queue(queue_index)
        sc.check_contexts()
    if rounds < step.get("min_rounds", 0):
        raise GenerationError(f"contexts {step['ctx']} took only {rounds} rounds")
    sc.note(f"queue {queue_index}: contexts {step['ctx']} hold nothing back after {rounds} rounds")


def old_winner_word(scenario, step):
    """Search for a word whose RESUME is decided by an attempt of the parked pass with a head root.

    The acceptance limit is the first pass's distance of the word sent, so that pass parks, and the
    one symbol that arrives at reliability 10 brings the word under the limit without a new attempt.
    """
    rng = scenario.rng
    n, check, first_root, bit = step["n"], step["check"], step.get("first_root", 0), step.get("held", 3)
    position = n - check + bit
    arrival_rel = step.get("rel", 10)
    for _ in range(step.get("tries", 200)):
        code = algo.Code(n, check, first_root, 1 << bit)
        data = [rng.randrange(256) for _ in range(code.k)]
        profile = rscode.Profile(n=n, check=check, first_root=first_root, punct=1 << bit,
                                 policy=rscode.POLICY_SOFT_ALWAYS)
        codeword = scenario.checked_encode(profile, data)
        rel = [rng.randint(12, 15) for _ in range(n)]
        rel[position] = 0

        # Two unreliable errors in the tail and one reliable error in the head
        unreliable = rng.sample(range(code.k), 2)
        reliable = rng.choice([t for t in range(code.k) if t not in unreliable])
        errors = {t: rng.randint(1, 255) for t in unreliable + [reliable]}
        for t in unreliable:
            rel[t] = 3
        word = list(codeword)
        for t, value in errors.items():
            word[t] ^= value
        word[position] = 0

        # Put the limit at the distance of the word sent, so the first pass rejects it
        first = algo.soft_pass(code, word, rel)
        sent = [c for c in first.candidates if c.valid and c.word == codeword]
        if not sent:
            continue
        limit = min(c.gd for c in sent)
        if limit in (rscode.ACCEPT_FORNEY, rscode.ACCEPT_ALWAYS):
            continue
        code = algo.Code(n, check, first_root, 1 << bit, limit)
        result = algo.soft_pass(code, word, rel)
        if not algo.parks(code, result):
            continue

        # Resume with the symbol sent and check who decides
        parked = algo.park(code, word, rel, result)
        resumed = algo.resume(parked, [codeword[position]], [arrival_rel], 1 << bit)
        chosen = resumed.decision.candidate
        if chosen is None or chosen.word != codeword or resumed.tail.checkpoints:
            continue
        old = {c.m for c in parked.checkpoints}
        head_roots = [t for t in chosen.errors if t not in set(resumed.start.tail)]
        if chosen.m not in old or not head_roots:
            continue

        # The continuation must agree with a fresh pass of the combined word
        combined = list(word)
        combined[position] = codeword[position]
        combined_rel = list(rel)
        combined_rel[position] = arrival_rel
        fresh = algo.soft_pass_ordered(resumed.code, combined, combined_rel, [t for t in range(n)
                                       if t not in resumed.start.tail] + resumed.start.tail)
        picked = fresh.decision.candidate
        if picked is None or (picked.m, picked.gd, picked.word) != (chosen.m, chosen.gd, chosen.word):
            raise GenerationError(f"resume of {code.describe()} and a fresh pass decide differently")
        profile = rscode.Profile(n=n, check=check, first_root=first_root, punct=1 << bit,
                                 policy=rscode.POLICY_SOFT_ALWAYS, accept=limit)
        scenario.note(f"old attempt m={chosen.m} wins the RESUME at distance {chosen.gd} under limit {limit}, "
                      f"head roots at {head_roots}")
        return profile, (data, errors, rel)
    raise GenerationError(f"no RS({n},{n - check}) word found whose RESUME an old attempt with a head root decides")


def resume_old_winner(scenario, step):
    """Park the searched word, then resume it with the symbol held back."""
    sc = scenario
    queue_index = step["queue"]
    profile, received = old_winner_word(sc, step)
    sc.set_profile(step["profile"], profile)
    sc.new_job(queue_index, {"op": "decode", "profile": step["profile"], "park": 1, "ctx": step["ctx"],
                             "received": received, "expect": "parked"})
    sc.doorbell(queue_index)
    sc.wait_queue(queue_index)
    sc.check_queue(queue_index)
    sc.check_contexts()
    rel = step.get("rel", 10)
    sc.new_job(queue_index, {"op": "resume", "ctx": step["ctx"], "mask": 1 << step.get("held", 3), "rel": [rel, rel],
                             "expect": "corrected"})
    sc.doorbell(queue_index)
    sc.wait_queue(queue_index)
    sc.check_queue(queue_index)
    sc.check_contexts()


def run_step(scenario, step, state):
    sc = scenario
    kind = step["do"]
    if kind == "note":
        sc.note(step["text"])
    elif kind == "memory":
        sc.memory(latency=step.get("latency", 40), write_latency=step.get("write_latency"),
                  jitter=step.get("jitter", 0), stall=step.get("stall", [0, 0, 0]), gap=step.get("gap", [0, 0]),
                  seed=sc.rng.randrange(1, 1 << 31))
    elif kind == "profile":
        profile = profile_from(step)
        sc.note(f"profile {step['index']}: {profile.describe()} policy {profile.policy} "
                f"threshold {profile.erase_thresh}")
        sc.set_profile(step["index"], profile)
    elif kind == "queue":
        sc.setup_queue(step["index"], step.get("size_log2", 4), step.get("enable", True))
    elif kind == "enable":
        sc.enable_queue(step["queue"])
    elif kind == "disable":
        queue_index = step["queue"]
        sc.apbw(rec.reg_qctrl(queue_index), 0, strb=0x1)
        sc.poll(rec.reg_qstatus(queue_index), rec.QSTATE_DISABLED | rec.QSTATUS_DRAINED, 0x7, 100000)
    elif kind == "apb_idle":
        sc.emit("apb_idle", f"{step['cycles']:x}")
    elif kind == "err_clear":
        sc.emit("err_clear")
    elif kind == "irq_enable":
        sc.set_irq_enable(step.get("mask", 0x1FFF))
    elif kind == "post":
        queue_index = step["queue"]
        queue = sc.queues[queue_index]
        if step.get("each"):
            # Write PROD once for every descriptor, so the writes land while earlier ones are fetched
            specs = [spec for spec in step["jobs"] for _ in range(spec.get("count", 1))]
            sc.note(f"queue {queue_index}: posting {len(specs)} descriptors with a PROD write each")
            for spec in specs:
                sc.new_job(queue_index, spec)
                sc.doorbell(queue_index)
            return
        jobs = expand_jobs(sc, queue_index, step["jobs"], step.get("shuffle", False))
        sc.note(f"queue {queue_index}: posting {len(jobs)} descriptors")
        if step.get("latency"):
            sc.note(f"queue {queue_index}: timing {len(jobs)} words from input to decision")
            sc.emit("lat_arm")
            for job in jobs:
                desc = job.desc
                sc.emit("lat_add", job.label, *sc.hexs(desc.src, desc.src + job.src_len, desc.rel,
                                                       desc.rel + job.rel_len, desc.dst, desc.dst + job.dst_len,
                                                       job.stat_addr))
        if step.get("time_status"):
            sc.note(f"queue {queue_index}: timing {len(jobs)} words from the doorbell to the status record")
            for job in jobs:
                sc.emit("stat_lat_add", job.label, *sc.hexs(job.stat_addr))
        if step.get("perf"):
            sc.emit("perf_window", *sc.hexs(queue.desc_base, queue.desc_base + queue.size * rec.DESC_BYTES,
                                            queue.stat_base, queue.stat_base + queue.size * rec.STATUS_BYTES))
            state["perf_jobs"] = jobs
        if step.get("doorbell", True):
            sc.doorbell(queue_index)
            if step.get("latency") == "posted":
                sc.emit("lat_posted")
            if step.get("time_status"):
                sc.emit("stat_lat_posted")
    elif kind == "doorbell":
        if "after_record" in step:
            # Ring as soon as the named job's status record is in memory, not when CONS moves
            job = find_job(sc, *step["after_record"])
            sc.note(f"queue {step['queue']}: doorbell once the status record of {job.label} is in memory")
            sc.emit("wait_write", *sc.hexs(job.stat_addr, CYCLES_WAIT_RECORD))
        sc.doorbell(step["queue"])
        if step.get("latency") == "posted":
            sc.emit("lat_posted")
    elif kind == "wait_read":
        # Go on once the block has asked for the named job's input, so the job has been issued
        job = find_job(sc, *step["job"])
        sc.note(f"waiting for the block to read the input of {job.label}")
        sc.emit("wait_read", *sc.hexs(job.desc.src, job.desc.src + job.src_len, CYCLES_WAIT_RECORD))
    elif kind == "wait":
        for queue_index in step["queues"]:
            sc.wait_queue(queue_index)
    elif kind == "check":
        for queue_index in step["queues"]:
            sc.check_queue(queue_index, step.get("order", True))
    elif kind == "irq":
        sc.check_irq(step.get("done", []), step.get("qerr", []), step.get("abort_done", []), step.get("clear", True),
                     step.get("ctx_expired", False))
    elif kind == "abort":
        sc.abort(step["queue"], step.get("after_seq"), step.get("after_cycles"), step.get("must_abort", []))
    elif kind == "attempts":
        sc.check_attempts()
        if sc.attempt_counts["passes"] < step.get("min_passes", 1):
            raise GenerationError(f"only {sc.attempt_counts['passes']} soft passes were checked against reedsolo")
    elif kind == "resume_rounds":
        resume_rounds(sc, step)
    elif kind == "resume_old_winner":
        resume_old_winner(sc, step)
    elif kind == "attempt_counts":
        for key, (words, returned) in sorted(sc.attempt_tally.items()):
            sc.note(f"{key}: the decision returns the word sent for {returned} of {words} words that an attempt "
                    f"corrects")
        sc.note(f"the decision returns the word sent for {sc.attempt_corrected} of {sc.attempt_words} words that "
                f"an attempt corrects")
        if sc.attempt_words < step.get("min_words", 1):
            raise GenerationError(f"only {sc.attempt_words} words have an attempt that returns the word sent, "
                                  f"the case wants {step['min_words']}")
    elif kind == "resume_counts":
        counts = sc.resume_counts
        sc.note("RESUME outcomes so far: " + ", ".join(f"{key} {value}" for key, value in sorted(counts.items())))
        for key, least in step["min"].items():
            if counts.get(key, 0) < least:
                raise GenerationError(f"{counts.get(key, 0)} RESUMEs decided '{key}', the case wants at least {least}")
    elif kind == "restart":
        sc.restart(step["queue"], step.get("skip", False))
    elif kind == "queue_regs":
        sc.check_queue_registers(step["queue"], step.get("enable", True))
    elif kind == "not_fetched":
        for queue_index, seq in step["jobs"]:
            sc.check_not_fetched(find_job(sc, queue_index, seq))
    elif kind == "idle":
        sc.idle(step["cycles"])
    elif kind == "order":
        # Each side is the job's status record or the first beat of its DST buffer
        first = find_job(sc, *step["first"])
        second = find_job(sc, *step["second"])
        parts = step.get("parts", ["status", "status"])
        for job, part in zip((first, second), parts):
            if part == "dst" and not job.writes_data:
                raise GenerationError(f"{job.label} writes no DST, so its DST write has no place in the order")
        addresses = [job.desc.dst if part == "dst" else job.stat_addr for job, part in zip((first, second), parts)]
        sc.note(f"{parts[0]} write of {first.label} must come before the {parts[1]} write of {second.label}")
        sc.emit("order", *sc.hexs(*addresses))
    elif kind == "ctx_regs":
        sc.check_contexts()
    elif kind == "ctx_release":
        sc.release_context(step["ctx"], step.get("strb", 0xF))
    elif kind == "ctx_timeout":
        sc.set_context_timeout(step["cycles"])
    elif kind == "ctx_expire":
        sc.expire_contexts(step.get("wait"))
    elif kind == "ctx_expired":
        sc.expire_named(step["ctx"])
    elif kind == "ctx_release_busy":
        if "after_cycles" in step:
            sc.idle(step["after_cycles"])
        sc.release_busy(step["ctx"], step["queue"])
    elif kind == "ctx_busy":
        sc.note(f"context {step['ctx']} must still be busy for queue {step['queue']}")
        sc.check_busy(step["ctx"], step["queue"])
    elif kind == "ctx_timeout_busy":
        sc.timeout_busy(step["ctx"], step["queue"], step["cycles"])
    elif kind == "soft_guard":
        sc.soft_guard(step.get("armed", True))
    elif kind == "soft_check":
        sc.soft_check(step["active"])
    elif kind == "soft_wait":
        sc.soft_wait(step["active"], step.get("cycles", 20000))
    elif kind == "link_check":
        sc.link_check(step["open"])
    elif kind == "link_wait":
        sc.link_wait(step["open"], step.get("cycles", 20000))
    elif kind == "link_wait_offer":
        sc.link_wait_offer(step["queue"], step.get("ends", 1), step.get("cycles", 20000))
    elif kind == "drained":
        sc.check_drained(step["queues"])
    elif kind == "quiesce":
        sc.quiesce(step.get("accept", True))
    elif kind == "wake":
        sc.wake()
    elif kind == "qactive":
        sc.check_qactive(step["level"])
    elif kind == "doorbell_stopped":
        sc.doorbell_while_stopped(step["queue"])
    elif kind == "write_stopped":
        sc.write_while_stopped(step["reg"], step.get("queue", 0), step.get("ctx", 0))
    elif kind == "qreq":
        sc.emit("qreq", int(step["level"]))
    elif kind == "sweep_w1c":
        sc.sweep_w1c(step["queue"], step.get("profile", 0), step["offsets"])
    elif kind == "sweep_profile_copy":
        sc.sweep_profile_copy(step["queue"], step.get("profile", 0), step["first_root"], step["offsets"])
    elif kind == "sweep_completion":
        sc.sweep_completion(step["data_queue"], step["check_queue"], step["offsets"], step["data"], step["check"])
    elif kind == "regs":
        register_checks(sc)
    elif kind == "reset":
        if "after_seq" in step:
            job = find_job(sc, *step["after_seq"])
            sc.note(f"reset after the status record of {job.label}")
            sc.emit("wait_write", *sc.hexs(job.stat_addr, 200000))
        if "after_cycles" in step:
            sc.note(f"reset after {step['after_cycles']} cycles")
            sc.idle(step["after_cycles"])
        sc.emit("reset", f"{step.get('cycles', 8):x}")
        sc.apbr(rec.REG_ID, rec.ID_VALUE)
        values = step.get("values", True)
        sc.emit("mark")
        sc.emit("err_clear")
        state["old_regions"] = list(sc.regions)
        sc.regions = []
        sc.irq_enable = 0
        sc.irq_bits = 0
        sc.irq_unsure = 0
        sc.contexts = contexts.ContextTable()
        sc.context_timeout = 0
        sc.queues = {}
        sc.profiles = {index: rscode.PROFILE_RESET for index in range(rec.NUM_PROFILES)}
        if values:
            reset_values(sc)
    elif kind == "latency":
        # Check a pair against its limits of two engines, or against today's limits in a build of one
        if "other_engine_limit" in step:
            sc.emit("lat_check_spread", *sc.hexs(step.get("limit", 1200), step["other_engine_limit"]))
        elif step.get("from") == "posted":
            sc.emit("lat_check_posted", *sc.hexs(step.get("limit", 1200)))
        else:
            # A RESUME never passes through bth_syn, so only its outer figure is timed
            command = "lat_check" if step.get("inner", True) else "lat_check_io"
            sc.emit(command, *sc.hexs(step.get("limit", 1200)))
    elif kind == "status_latency":
        sc.emit("stat_lat_check", *sc.hexs(step["limit"]))
    elif kind == "perf":
        jobs = state["perf_jobs"]
        if step.get("rule") == "short":
            profiles = {job.desc.profile for job in jobs}
            if len(profiles) != 1:
                raise GenerationError(f"the short-code rule takes the words of one profile, not of {len(profiles)}")
            profile = sc.profiles[profiles.pop()]
            limit = max(profile.n, 2 * profile.check + 16, 32)
            symbols = limit * len(jobs)
            # Give the rule's cycles as symbols, and a rate of 1.000 meets it exactly
            sc.note(f"short-code rule: {len(jobs)} words of {profile.describe()} d-1={profile.check}, "
                    f"at most {limit} cycles per word, {symbols} cycles in the window")
        else:
            symbols = sum(job.symbols for job in jobs)
        target = int(round(step.get("min_rate", 0.95) * 1000))
        if "engines" in step:
            # Give the target of the named engine count, and the other target to every other build
            sc.emit("perf_engines", *sc.hexs(symbols, step["engines"], int(round(step["engines_min_rate"] * 1000)),
                                             target))
        else:
            sc.emit("perf", *sc.hexs(symbols, target))
    elif kind == "soft_gaps":
        # Expect one outcome from bth_sel for every soft word of the window
        jobs = [job for job in state["perf_jobs"] if job.link_pass is not None]
        if len(jobs) < 2:
            raise GenerationError(f"soft gaps need two soft words in the throughput window, not {len(jobs)}")
        sc.note(f"timing the gaps between the outcomes of {len(jobs)} soft words")
        sc.emit("soft_gaps", *sc.hexs(len(jobs)))
    elif kind == "workload":
        jobs = state["perf_jobs"]
        sc.note(f"workload: {len(jobs)} words, {sum(job.symbols for job in jobs)} symbols")
    elif kind.startswith("eng_"):
        engine_steps.run(sc, step, state)
    else:
        raise GenerationError(f"unknown step '{kind}'")


def build(case, seed, known=None):
    mixed = zlib.crc32(case["name"].encode()) ^ (case.get("seed", 1) * 7919) ^ (seed * 104729)
    scenario = Scenario(case["name"], mixed)
    known = load_known_failing() if known is None else known
    scenario.xfail = known.get(case["name"])
    if case.get("description"):
        scenario.note(case["description"])
    state = {}
    for step in case["steps"]:
        run_step(scenario, step, state)
    for lo, length in state.get("old_regions", []):
        scenario.emit("nowrite", *scenario.hexs(lo, lo + length))
    return scenario


def load_cases(cases_dir):
    cases = {}
    for path in sorted(cases_dir.glob("*.json")):
        case = json.loads(path.read_text())
        cases[case["name"]] = case
    return cases


def write_case(case, out_dir, seed, records=False):
    scenario = build(case, seed)
    text = scenario.finish()
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "scenario.txt").write_text(text)
    (out_dir / "gmd_link.txt").write_text(scenario.link_text())
    if records:
        (out_dir / "gmd_records.txt").write_text(link.records(scenario.link_passes))
    flag = f", known failing with scope {scenario.xfail.scope} ({scenario.xfail.reason})" if scenario.xfail else ""
    if scenario.attempt_words:
        print(f"gen_scenarios: {case['name']}: the decision returns the word sent for {scenario.attempt_corrected} "
              f"of {scenario.attempt_words} words that one attempt corrects")
    for key, (words, returned) in sorted(scenario.attempt_tally.items()):
        print(f"gen_scenarios: {case['name']}: {key}: the decision returns the word sent for {returned} of {words} "
              f"words that one attempt corrects")
    if scenario.attempt_counts["passes"]:
        counts = scenario.attempt_counts
        print(f"gen_scenarios: {case['name']}: {counts['attempts']} attempts of {counts['passes']} soft passes match "
              f"reedsolo, {counts['decoded']} of them with a codeword")
    if scenario.resume_counts:
        print(f"gen_scenarios: {case['name']}: RESUME outcomes "
              + ", ".join(f"{key} {value}" for key, value in sorted(scenario.resume_counts.items())))
    print(f"gen_scenarios: {case['name']} seed {seed}: {scenario.job_count} descriptors, "
          f"{scenario.soft_jobs} decided by the soft path "
          f"({sum(1 for p in scenario.link_passes if p.required)} passes required on the link), "
          f"{len(text.splitlines())} lines -> "
          f"{out_dir / 'scenario.txt'}{flag}")


def main():
    global soft_engines
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, help="scenario folder, or the parent folder with --all")
    parser.add_argument("--test", help="test name (default: the last part of --out)")
    parser.add_argument("--all", action="store_true", help="write every test into <out>/<test>")
    parser.add_argument("--seed", type=int, default=1, help="seed of the random stimulus")
    parser.add_argument("--cases", type=pathlib.Path, default=CASES_DIR)
    parser.add_argument("--list", action="store_true", help="print the test names")
    parser.add_argument("--records", action="store_true", help="also write the starting rows of the soft passes")
    parser.add_argument("--engines", type=int, help="soft engines of the build (default: SOFT_ENGINES of the package, "
                        "or 1 when the package takes it from a define)")
    args = parser.parse_args()
    if args.engines is not None:
        soft_engines = args.engines

    cases = load_cases(args.cases)
    if args.list:
        known = load_known_failing()
        for name in cases:
            print(name + (f" (known failing, scope {known[name].scope})" if name in known else ""))
        return 0
    if args.out is None:
        parser.error("--out is required")
    try:
        if args.all:
            for name, case in cases.items():
                write_case(case, args.out / name, args.seed)
        else:
            name = args.test or args.out.name
            if name not in cases:
                parser.error(f"no test '{name}' in {args.cases}")
            write_case(cases[name], args.out, args.seed, args.records)
    except GenerationError as error:
        print(f"gen_scenarios: FAIL {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
