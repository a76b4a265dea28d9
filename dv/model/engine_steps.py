"""Scenario steps that check the soft engines through the testbench's engine monitor."""

import contexts
import records as rec
from scenario import GenerationError

ALL_ONES32 = 0xFFFFFFFF

# Longest wait of an engine step unless the case gives one
CYCLES_ENGINE_WAIT = 20000


def all_jobs(scenario):
    """Every job of the queues in posting order, once, though an aborted queue keeps its jobs in both lists."""
    seen = {}
    for queue in scenario.queues.values():
        for job in queue.history + queue.pending:
            seen.setdefault(id(job), job)
    return list(seen.values())


def jobs_since_mark(scenario, state):
    marked = state.get("eng_marked", set())
    return [job for job in all_jobs(scenario) if id(job) not in marked]


def pinned(job):
    return job.desc.op == rec.OP_RESUME or (job.desc.op == rec.OP_DECODE and job.desc.park)


def find_job(scenario, queue_index, seq):
    for job in all_jobs(scenario):
        if job.queue == queue_index and job.seq == seq:
            return job
    raise GenerationError(f"queue {queue_index} has no job {seq}")


def dropped_pass(job):
    """A RESUME that the hard path completes, whose soft pass then ends without an outcome."""
    return (job.desc.op == rec.OP_RESUME and job.needs_soft
            and job.status.result in (rec.RES_OK, rec.RES_CORRECTED))


def context_passes(scenario, state, ctx):
    """Soft passes that the model expects for the context's words since the mark."""
    return sum(1 for job in jobs_since_mark(scenario, state)
               if pinned(job) and job.desc.ctx == ctx and job.needs_soft)


def wait_cycles(scenario, step):
    cycles = step.get("cycles", CYCLES_ENGINE_WAIT)
    scenario.budget += cycles
    return cycles


def context_registers_except(scenario, busy):
    """CTX_STATE and CTX_OWNER with the contexts of jobs still in flight left out."""
    mask = ALL_ONES32
    for ctx in busy:
        mask &= ~(3 << (2 * ctx))
    scenario.apbr(rec.REG_CTX_STATE, scenario.contexts.state_register(), mask)
    scenario.apbr(rec.REG_CTX_OWNER, scenario.contexts.owner_register(), mask)


def lapse_contexts(scenario, step):
    """Release some parked contexts and expire the rest while other jobs still run."""
    sc = scenario
    busy = step.get("busy", [])
    for ctx in busy:
        if sc.contexts.contexts[ctx].state == contexts.PARKED:
            raise GenerationError(f"context {ctx} parks at the end of its job, so the expiry would take it")
    context_registers_except(sc, busy)
    for ctx in step.get("release", []):
        if sc.contexts.contexts[ctx].state != contexts.PARKED:
            raise GenerationError(f"context {ctx} is not parked, so its release tests nothing")
        sc.release_context(ctx)
    context_registers_except(sc, busy)
    expiring = sc.contexts.parked_indices()
    if step.get("expire", True):
        if not expiring:
            raise GenerationError("no parked context is left to expire")
        sc.note(f"contexts {expiring} expire at once when CTX_TIMEOUT drops below their count")
        sc.apbw(rec.REG_CTX_TIMEOUT, ALL_ONES32)
        sc.apbw(rec.REG_CTX_TIMEOUT, 1)
        sc.idle(20)
        sc.contexts.expire_all()
        context_registers_except(sc, busy)
        bit = 1 << rec.IRQ_CTX_EXPIRED
        sc.apbr(rec.REG_IRQ_STATUS, bit, bit)
        sc.apbw(rec.REG_IRQ_STATUS, bit)
        sc.apbr(rec.REG_IRQ_STATUS, 0, bit)
        sc.set_context_timeout(0)


def run(scenario, step, state):
    sc = scenario
    kind = step["do"]
    if kind == "eng_need":
        sc.emit("eng_need", f"{step['engines']:x}")
    elif kind == "eng_mark":
        state["eng_marked"] = {id(job) for job in all_jobs(sc)}
        sc.emit("eng_mark")
    elif kind == "eng_takes":
        sc.emit("eng_takes", *sc.hexs(step["engine"], step.get("min", 0), step.get("max", 0xFFFF)))
    elif kind == "eng_ctx":
        for ctx in step["ctx"]:
            count = context_passes(sc, state, ctx)
            if count == 0:
                raise GenerationError(f"context {ctx} has no soft pass since the mark")
            sc.note(f"context {ctx} must have had {count} passes, each on its own engine")
            sc.emit("eng_ctx", *sc.hexs(ctx, count))
    elif kind == "eng_both":
        sc.emit("eng_both", f"{step['min']:x}")
    elif kind == "eng_wait_both":
        sc.emit("eng_wait_both", f"{wait_cycles(sc, step):x}")
    elif kind == "eng_wait_queue":
        sc.emit("eng_wait_queue", *sc.hexs(step["queue"], wait_cycles(sc, step)))
    elif kind == "eng_wait_take":
        sc.emit("eng_wait_take", *sc.hexs(step["ctx"], wait_cycles(sc, step)))
    elif kind == "eng_drain":
        sc.emit("eng_drain", f"{wait_cycles(sc, step):x}")
    elif kind == "eng_zero":
        sc.emit("eng_zero")
    elif kind == "eng_ctx_busy":
        for ctx in step["ctx"]:
            sc.emit("eng_ctx_busy", f"{ctx:x}")
    elif kind == "eng_any_busy":
        sc.emit("eng_any_busy")
    elif kind == "eng_overtake":
        queue, ctx = step["high"]
        if step["low"] <= queue:
            raise GenerationError("the waiting word must come from the higher-priority queue")
        sc.emit("eng_overtake", *sc.hexs(queue, ctx, step["low"]))
    elif kind == "eng_out_of_order":
        sc.emit("eng_out_of_order", *sc.hexs(step["queue"], step.get("min", 1)))
    elif kind == "eng_held":
        sc.emit("eng_held", f"{step.get('min', 1):x}")
    elif kind == "eng_match":
        dropped = sum(1 for job in jobs_since_mark(sc, state) if dropped_pass(job))
        sc.note(f"every soft pass since the mark writes one outcome, except {dropped} RESUME passes that the hard "
                f"path completed")
        sc.emit("eng_match", f"{dropped:x}")
    elif kind == "eng_watch":
        for queue_index, seq in step["jobs"]:
            job = find_job(sc, queue_index, seq)
            if not dropped_pass(job) or not job.writes_data:
                raise GenerationError(f"{job.label} is not a RESUME whose hard path writes its data")
            sc.emit("eng_watch", *sc.hexs(job.desc.ctx, job.desc.dst, job.desc.dst + job.dst_len))
    elif kind == "eng_watch_check":
        sc.emit("eng_watch_check", *sc.hexs(step.get("cycles", 1), step.get("per_engine", 1)))
    elif kind == "eng_stat_once":
        counts = {}
        for job in jobs_since_mark(sc, state):
            counts[job.stat_addr] = counts.get(job.stat_addr, 0) + 1
        sc.note(f"{sum(counts.values())} status records since the mark, each written once")
        for addr, count in sorted(counts.items()):
            sc.emit("eng_stat", *sc.hexs(addr, count))
        sc.emit("eng_stat_check")
    elif kind == "eng_lapse":
        lapse_contexts(sc, step)
    else:
        raise GenerationError(f"unknown step '{kind}'")
