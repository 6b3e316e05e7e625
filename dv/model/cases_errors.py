# ============================================================================
# cases_errors.py : error, reset, context and regression case families
# ============================================================================

import numpy as np

from dv.model import codes, noise, regress
from dv.model import lbp_model as lbp
from dv.model.lbp_model import CTRL_LOAD, CTRL_PUSH, CTRL_SWAP, Job, Model, job_beats, parse_image
from dv.model.regress import ERR_MASK, IRQ_MASK, HostState, check_host


def base():
    # The case module imports this one, so it is imported here, at run time
    from dv.model import cases
    return cases


# ============================================================================
# Shared steps
# ============================================================================


class Setup:
    """Code, window, compiled table, settings and noise of one case."""

    def __init__(self, case, definition, compile_suffix=""):
        cases = base()
        self.code = cases.make_code(definition)
        self.window = cases.make_window(definition, self.code)
        self.compiled = cases.compile_for(case, self.window, definition["seeds"]["compile"] + compile_suffix)
        self.settings = cases.make_settings(definition.get("settings"))
        self.rng = codes.rng_for(definition["seeds"]["noise"] + compile_suffix)
        self.p = definition.get("p", 0.003)
        self.definition = definition

    def sample(self, windows):
        return noise.sample_job(self.code.hz, self.code.lz, self.window, windows, self.p, self.p, self.rng)

    def beats(self, sample_job):
        return job_beats(sample_job.rounds, self.window.r_d)


def load(case, host, label, words, swap=True):
    context = case.load(label, words)
    host.irq |= lbp.IRQ_LOAD_DONE
    if swap:
        case.swap()
        host.irq |= lbp.IRQ_SWAP_DONE
    return context


def jobs_of(case, setup, context, count, windows, dump=False, prefix="job"):
    jobs, beat_lists = [], []
    for index in range(count):
        sample_job = setup.sample(windows)
        jobs.append(case.new_job(context, windows, setup.settings, dump,
                                 "%s/%s%d" % (setup.definition["seeds"]["job"], prefix, index)))
        beat_lists.append(setup.beats(sample_job))
    return jobs, beat_lists


def stage(case, job):
    case.write(lbp.REG_JOB_ID, job.job_id)
    case.write(lbp.REG_JOB_WINDOWS, job.windows)
    case.write(lbp.REG_JOB_SEED, job.seed)
    case.write(lbp.REG_JOB_FLAGS, int(job.dump))


def end_of_jobs(case, host, outcomes, status_extra=0):
    case.wait_records()
    for outcome in outcomes:
        host.job_end(outcome)
    case.poll(lbp.REG_STATUS, lbp.STATUS_ACTIVE_VALID, 0xFB)
    check_host(case, host, lbp.STATUS_ACTIVE_VALID | status_extra)


def clear_all(case, host):
    case.write(lbp.REG_ERR_STATUS, ERR_MASK)
    host.clear_errors(ERR_MASK)
    case.write(lbp.REG_IRQ_STATUS, IRQ_MASK)
    host.irq = 0


def irq_pin_for(case, host, cause):
    """The pin with only this cause enabled, with every other cause enabled, and after the clear."""
    case.comment("irq pin for cause %02x" % cause)
    case.write(lbp.REG_IRQ_STATUS, IRQ_MASK & ~cause)
    host.irq &= cause
    case.read(lbp.REG_IRQ_STATUS, cause, IRQ_MASK)
    regress.set_enable(case, host, cause)
    case.line("idle 3")
    case.line("irq 1")
    regress.set_enable(case, host, IRQ_MASK & ~cause)
    case.line("idle 3")
    case.line("irq 0")
    regress.set_enable(case, host, cause)
    case.write(lbp.REG_IRQ_STATUS, cause)
    host.irq = 0
    case.line("idle 3")
    case.line("irq 0")
    case.read(lbp.REG_IRQ_STATUS, 0, IRQ_MASK)
    regress.set_enable(case, host, 0)


def crc_broken(words):
    broken = list(words)
    broken[-1] ^= 1 << 5
    return broken


# ============================================================================
# Queue, descriptors, backlog and statistics
# ============================================================================


def family_queue(case, definition):
    """QUEUE_FULL, BAD_DESCRIPTOR, a push racing a job start, BACKLOG and statistics."""
    setup = Setup(case, definition)
    host = HostState()
    context = load(case, host, "main", setup.compiled.words)
    clear_all(case, host)
    case.settings(setup.settings)
    windows = definition["windows"]
    per_job = setup.window.w + (windows - 1) * setup.window.c
    jobs, beat_lists = jobs_of(case, setup, context, 6, windows)
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)

    case.comment("rounds of the first job wait in the ring before it is pushed")
    head = per_job - 1
    first_beat = case.beats_sent
    case.stream("head", beat_lists[0][:head])
    case.line("wait_stream")
    case.line("idle 20")
    case.read(lbp.REG_BACKLOG, head, 0x7F)
    case.read(lbp.REG_STATUS, lbp.STATUS_ACTIVE_VALID, 0xFF)

    case.comment("the first job runs short of rounds, four more fill the queue")
    case.line("hold_sink %d" % case.records_expected)
    for job in jobs[:5]:
        case.push(job)
    case.line("idle 20")
    case.read(lbp.REG_STATUS, lbp.STATUS_JOB_ACTIVE | lbp.STATUS_ACTIVE_VALID | 4 << 5, 0xFF)
    case.comment("a push to the full queue is rejected and leaves it unchanged")
    stage(case, jobs[5])
    case.write(lbp.REG_CTRL, CTRL_PUSH)
    host.error(lbp.ERR_QUEUE_FULL)
    case.read(lbp.REG_STATUS, lbp.STATUS_JOB_ACTIVE | lbp.STATUS_ACTIVE_VALID | 4 << 5, 0xFF)
    check_host(case, host)

    case.comment("the first job ends under a held sink; a push races the start of the next")
    case.expect("job0", outcomes[0].records, first_beat)
    case.stream("job0_tail", beat_lists[0][head:])
    case.line("wait_res_valid")
    case.line("idle %d" % definition.get("hold_idle", 20))
    case.line("timed_write %03x %08x 0 %d sink" % (lbp.REG_CTRL, CTRL_PUSH, definition.get("race_delay", 2)))
    case.line("wait_records %d" % case.records_expected)
    case.line("idle 50")
    case.comment("the same descriptor again, after the next job has started: one of the two pushes fits")
    case.write(lbp.REG_CTRL, CTRL_PUSH)
    host.job_end(outcomes[0])
    case.read(lbp.REG_STATUS, lbp.STATUS_JOB_ACTIVE | lbp.STATUS_ACTIVE_VALID | 4 << 5, 0xFF)
    check_host(case, host)

    case.comment("the rest of the queued jobs, the raced one included, and statistics after a normal end")
    for index in range(1, 6):
        case.expect("job%d" % index, outcomes[index].records, case.beats_sent)
        case.stream("job%d" % index, beat_lists[index])
    end_of_jobs(case, host, outcomes[1:])
    case.read(lbp.REG_BACKLOG, 0, 0x7F)
    irq_pin_for(case, host, lbp.IRQ_JOB_DONE)

    case.comment("JOB_WINDOWS of zero is a bad descriptor; ERR_FIRST keeps the first error")
    case.write(lbp.REG_JOB_WINDOWS, 0)
    case.write(lbp.REG_CTRL, CTRL_PUSH)
    host.error(lbp.ERR_BAD_DESCRIPTOR)
    check_host(case, host, lbp.STATUS_ACTIVE_VALID)
    case.write(lbp.REG_ERR_STATUS, 1 << lbp.ERR_QUEUE_FULL)
    host.clear_errors(1 << lbp.ERR_QUEUE_FULL)
    case.read(lbp.REG_ERR_STATUS, host.errors, ERR_MASK)
    case.read(lbp.REG_ERR_FIRST, host.first, 0xF)
    case.write(lbp.REG_ERR_STATUS, ERR_MASK)
    host.clear_errors(ERR_MASK)
    case.read(lbp.REG_ERR_FIRST, 0, 0xF)


def family_ring_full(case, definition):
    """Rounds for jobs not yet pushed fill the ring, TREADY drops, then the jobs run."""
    setup = Setup(case, definition)
    host = HostState()
    context = load(case, host, "main", setup.compiled.words)
    case.settings(setup.settings)
    jobs, beat_lists = jobs_of(case, setup, context, definition["jobs"], definition["windows"])
    beats = [beat for beat_list in beat_lists for beat in beat_list]
    require(len(beats) > 64, "the jobs need more beats than the ring holds")
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)
    first_beats = [case.beats_sent + sum(len(beat_list) for beat_list in beat_lists[:index])
                   for index in range(len(beat_lists))]
    case.stream("all", beats)
    case.line("wait_accepted 64")
    case.line("idle 100")
    case.line("pending %d" % (len(beats) - 64))
    case.read(lbp.REG_BACKLOG, 64, 0x7F)
    case.clear_job_irq()
    host.irq &= ~(lbp.IRQ_JOB_DONE | lbp.IRQ_JOB_ERROR)
    for index, (job, outcome) in enumerate(zip(jobs, outcomes)):
        case.push(job)
        case.expect("job%d" % index, outcome.records, first_beats[index])
    end_of_jobs(case, host, outcomes)
    case.read(lbp.REG_BACKLOG, 0, 0x7F)


def family_ring_wait(case, definition):
    """Windows whose last beats wait in the ring for longer than a 16- and a 17-bit count."""
    setup = Setup(case, definition)
    host = HostState()
    context = load(case, host, "main", setup.compiled.words)
    case.settings(setup.settings)
    jobs, beat_lists = jobs_of(case, setup, context, 2, definition["windows"])
    require(sum(len(beat_list) for beat_list in beat_lists) <= 64, "both jobs must fit in the ring")
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)
    first_beats = [case.beats_sent, case.beats_sent + len(beat_lists[0])]
    case.stream("job0", beat_lists[0])
    case.stream("job1", beat_lists[1])
    case.line("wait_stream")
    for index, (job, outcome) in enumerate(zip(jobs, outcomes)):
        case.comment("job %d: its rounds wait %d more cycles before the push" % (index, definition["wait"]))
        case.line("idle %d" % definition["wait"])
        case.read(lbp.REG_BACKLOG, sum(len(beat_list) for beat_list in beat_lists[index:]), 0x7F)
        case.clear_job_irq()
        host.irq &= ~(lbp.IRQ_JOB_DONE | lbp.IRQ_JOB_ERROR)
        case.push(job)
        case.expect("job%d" % index, outcome.records, first_beats[index])
        end_of_jobs(case, host, [outcome])


def family_in_stall(case, definition):
    """Syndrome stalls before a push, across a job end and between jobs, against STAT_IN_STALL."""
    setup = Setup(case, definition)
    host = HostState()
    context = load(case, host, "main", setup.compiled.words)
    case.settings(setup.settings)
    jobs, beat_lists = [], []
    for index, windows in enumerate(definition["windows"]):
        more, more_beats = jobs_of(case, setup, context, 1, windows, prefix="job%d_" % index)
        jobs += more
        beat_lists += more_beats
    beats = [beat for beat_list in beat_lists for beat in beat_list]
    require(sum(len(beat_list) for beat_list in beat_lists[1:]) > 64,
            "the later jobs must overfill the ring, so that the stall spans the first job's end")
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)
    first_beats = [case.beats_sent + sum(len(beat_list) for beat_list in beat_lists[:index])
                   for index in range(len(beat_lists))]
    wait = definition["wait"]

    case.comment("every job's rounds offered at once, none pushed: the ring fills and the source stalls")
    case.stream("all", beats)
    case.line("wait_accepted 64")
    case.line("idle %d" % wait)
    case.line("pending %d" % (len(beats) - 64))
    case.clear_job_irq()
    host.irq &= ~(lbp.IRQ_JOB_DONE | lbp.IRQ_JOB_ERROR)
    for index, (job, outcome) in enumerate(zip(jobs, outcomes)):
        case.comment("job %d pushed alone, and the stall goes on %d cycles after it ends" % (index, wait))
        case.push(job)
        case.expect("job%d" % index, outcome.records, first_beats[index])
        end_of_jobs(case, host, [outcome])
        case.line("idle %d" % wait)
    case.line("pending 0")


def family_stat_read(case, definition):
    """Statistics reads while a job ends return the old or the new value of each register."""
    setup = Setup(case, definition)
    host = HostState()
    context = load(case, host, "main", setup.compiled.words)
    case.settings(setup.settings)
    jobs, beat_lists = jobs_of(case, setup, context, 2, definition["windows"])
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)
    case.push(jobs[0])
    case.expect("job0", outcomes[0].records, case.beats_sent)
    case.stream("job0", beat_lists[0])
    end_of_jobs(case, host, outcomes[:1])
    old = dict(host.statistics)
    new = outcomes[1].statistics()
    case.line("hold_sink %d" % (case.records_expected + len(outcomes[1].records) - 1))
    case.push(jobs[1])
    case.expect("job1", outcomes[1].records, case.beats_sent)
    case.stream("job1", beat_lists[1])
    case.line("wait_records %d" % (case.records_expected - 1))
    case.line("wait_res_valid")
    case.comment("the last record leaves while the statistics are read")
    case.line("release_sink")
    for _ in range(definition.get("reads", 4)):
        for address in old:
            case.line("read_either %03x %08x %08x ffffffff" % (address, old[address], new[address]))
    end_of_jobs(case, host, outcomes[1:])


# ============================================================================
# CTRL requests that meet
# ============================================================================


def family_ctrl(case, definition):
    """LOAD, SWAP and PUSH in one write, rejections, ERR_FIRST, a swap that waits for the job end."""
    setup = Setup(case, definition)
    other = Setup(case, dict(definition, window=definition["other_window"]), "/other")
    host = HostState()
    words = setup.compiled.words
    image = case.image("main", words)
    image_other = case.image("other", other.compiled.words)
    image_crc = case.image("crc", crc_broken(words))
    context_other = parse_image(case.build, other.compiled.words).context
    require(context_other.w != parse_image(case.build, words).context.w, "the two tables share W")

    case.comment("LOAD, SWAP and PUSH in one write with no context: the load starts, swap and push are "
                 "rejected in one cycle")
    case.write(lbp.REG_LOAD_ADDR, image)
    case.write(lbp.REG_LOAD_WORDS, len(words))
    case.write(lbp.REG_JOB_WINDOWS, 1)
    case.write(lbp.REG_CTRL, CTRL_LOAD | CTRL_SWAP | CTRL_PUSH)
    host.error(lbp.ERR_BAD_DESCRIPTOR, lbp.ERR_SWAP_REJECTED)
    case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
    host.irq |= lbp.IRQ_LOAD_DONE
    check_host(case, host, lbp.STATUS_SHADOW_VALID)
    irq_pin_for(case, host, lbp.IRQ_LOAD_DONE)
    clear_all(case, host)

    case.comment("LOAD and SWAP in one write: the load goes first and invalidates the shadow, so the swap "
                 "is rejected")
    case.write(lbp.REG_CTRL, CTRL_LOAD | CTRL_SWAP)
    host.error(lbp.ERR_SWAP_REJECTED)
    case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
    host.irq |= lbp.IRQ_LOAD_DONE
    check_host(case, host, lbp.STATUS_SHADOW_VALID)
    clear_all(case, host)

    case.comment("swap with no job running")
    case.write(lbp.REG_CTRL, CTRL_SWAP)
    case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_SWAP_DONE, lbp.IRQ_SWAP_DONE)
    host.irq |= lbp.IRQ_SWAP_DONE
    check_host(case, host, lbp.STATUS_ACTIVE_VALID)
    irq_pin_for(case, host, lbp.IRQ_SWAP_DONE)
    context = parse_image(case.build, words).context

    case.comment("LOAD, SWAP and PUSH while a load is held in mid-image: three rejections in one cycle")
    case.write(lbp.REG_JOB_WINDOWS, 0)
    case.line("mem_hold %d" % definition.get("hold_beat", 200))
    case.start_load(image_other, len(other.compiled.words))
    case.line("wait_mem_beats %d" % definition.get("hold_beat", 200))
    case.line("idle 20")
    case.read(lbp.REG_STATUS, lbp.STATUS_ACTIVE_VALID | lbp.STATUS_LOAD_BUSY, 0xFF)
    case.write(lbp.REG_CTRL, CTRL_LOAD | CTRL_SWAP | CTRL_PUSH)
    host.error(lbp.ERR_BAD_DESCRIPTOR, lbp.ERR_SWAP_REJECTED, lbp.ERR_LOAD_REJECTED)
    check_host(case, host, lbp.STATUS_ACTIVE_VALID | lbp.STATUS_LOAD_BUSY)
    case.line("release_mem")
    case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
    host.irq |= lbp.IRQ_LOAD_DONE
    check_host(case, host, lbp.STATUS_ACTIVE_VALID | lbp.STATUS_SHADOW_VALID)
    clear_all(case, host)

    case.comment("a job runs short of rounds; a swap to a table of another W waits for its end")
    case.settings(setup.settings)
    jobs, beat_lists = jobs_of(case, setup, context, 1, definition["windows"])
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)
    head = len(beat_lists[0]) - 1
    case.push(jobs[0])
    case.expect("job0", outcomes[0].records, case.beats_sent)
    case.stream("head", beat_lists[0][:head])
    case.line("wait_stream")
    case.write(lbp.REG_CTRL, CTRL_SWAP)
    case.line("idle 50")
    pending = lbp.STATUS_JOB_ACTIVE | lbp.STATUS_ACTIVE_VALID | lbp.STATUS_SHADOW_VALID | lbp.STATUS_SWAP_PENDING
    case.read(lbp.REG_STATUS, pending, 0xFF)
    case.comment("LOAD and SWAP while the swap is pending are both rejected, in one cycle")
    case.write(lbp.REG_CTRL, CTRL_LOAD | CTRL_SWAP)
    host.error(lbp.ERR_SWAP_REJECTED, lbp.ERR_LOAD_REJECTED)
    check_host(case, host, pending)
    case.comment("a push while the swap is pending is queued, and starts after the swap")
    later, later_beats = jobs_of(case, other, context_other, 1, definition["windows"], dump=True, prefix="later")
    later_outcomes = Model(case.build).run(later, later_beats[0])
    base().mark_window_ends(later_outcomes)
    stage(case, later[0])
    case.write(lbp.REG_CTRL, CTRL_PUSH)
    case.read(lbp.REG_STATUS, pending | 1 << 5, 0xFF)
    case.stream("tail", beat_lists[0][head:])
    case.line("wait_records %d" % case.records_expected)
    host.job_end(outcomes[0])
    case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_SWAP_DONE, lbp.IRQ_SWAP_DONE)
    host.irq |= lbp.IRQ_SWAP_DONE
    case.comment("the queued job decodes on the new table")
    case.checks.append((base().gf2check.WindowAlgebra(other.window, other.compiled.column_ids), later_outcomes[0]))
    case.expect("later", later_outcomes[0].records, case.beats_sent)
    case.stream("later", later_beats[0])
    end_of_jobs(case, host, later_outcomes)
    on_old = Model(case.build).run([Job(later[0].job_id, later[0].windows, later[0].seed, True, later[0].settings,
                                        context)], later_beats[0])
    require(not on_old[0].complete or [r.beats() for r in on_old[0].records]
            != [r.beats() for r in later_outcomes[0].records], "the two tables decode the later job alike")

    case.comment("a load error and its interrupt")
    case.start_load(image_crc, len(words))
    host.error(lbp.ERR_CRC)
    case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_ERROR, lbp.IRQ_LOAD_ERROR)
    host.irq |= lbp.IRQ_LOAD_ERROR
    check_host(case, host, lbp.STATUS_ACTIVE_VALID)
    irq_pin_for(case, host, lbp.IRQ_LOAD_ERROR)

    case.comment("a job without TUSER on its first beat ends with a framing error record after a normal "
                 "job: statistics of an error end, JOB_DONE and JOB_ERROR")
    jobs, beat_lists = jobs_of(case, other, context_other, 2, definition["windows"], prefix="framed")
    broken = list(beat_lists[1])
    _, tlast, data = broken[0]
    broken[0] = (0, tlast, data)
    outcomes = case.run_jobs(jobs, [beat_lists[0], broken], other.window, other.compiled)
    require(outcomes[1].records[-1].error and not outcomes[0].records[-1].error,
            "the second job alone must end with an error")
    clear_all(case, host)
    case.settings(other.settings)
    for index, job in enumerate(jobs):
        case.push(job)
        case.expect("framed%d" % index, outcomes[index].records,
                    case.beats_sent + (len(beat_lists[0]) if index else 0))
    case.stream("framed0", beat_lists[0])
    case.stream("framed1", broken)
    end_of_jobs(case, host, outcomes)
    irq_pin_for(case, host, lbp.IRQ_JOB_ERROR)


# ============================================================================
# A bank conflict in the commit section
# ============================================================================


def commit_conflict_words(build, words, l_it, l_cm):
    """The image with one commit-section slot moved onto another lane's bank, and a new CRC."""
    words = list(words)
    for address in range(l_it, l_it + l_cm):
        base_word = lbp.HEADER_WORDS + address * build.segment_words + 1
        lanes = [words[base_word + 2 * lane] | words[base_word + 2 * lane + 1] << 64 for lane in range(build.lanes)]
        for plane in range(build.planes):
            valid = [lane for lane in range(build.lanes) if (lanes[lane] >> (12 * plane + 11)) & 1]
            if len(valid) < 2:
                continue
            source, target = valid[0], valid[1]
            bank = (lanes[source] >> (12 * plane + 4)) & 0x1F
            cleared = lanes[target] & ~(0x1F << (12 * plane + 4))
            moved = cleared | bank << (12 * plane + 4)
            words[base_word + 2 * target] = moved & ((1 << 64) - 1)
            words[base_word + 2 * target + 1] = moved >> 64
            words[-1] = lbp.crc32_words(words[:-1])
            return words
    raise base().CaseError("no commit-section address holds two lanes on one plane")


def family_commit_conflict(case, definition):
    setup = Setup(case, definition)
    host = HostState()
    compiled = setup.compiled
    words = commit_conflict_words(case.build, compiled.words, compiled.l_it, compiled.l_cm)
    context = load(case, host, "conflict", words)
    require(context.fold.conflict and not context.iteration.conflict,
            "the image must break the bank rule in the commit section only")
    clear_all(case, host)
    case.settings(setup.settings)
    jobs, beat_lists = jobs_of(case, setup, context, 1, definition["windows"], dump=True)
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, compiled, checked=False)
    records = outcomes[0].records
    require(len(records) == 1 and records[0].error and records[0].code == lbp.CODE_CONFLICT
            and records[0].window == 0, "the model does not end the job at window 0 with a conflict record")
    case.push(jobs[0])
    case.expect("aborted", records, case.beats_sent)
    case.stream("aborted", beat_lists[0])
    end_of_jobs(case, host, outcomes)

    case.comment("a one-window job on the same table has no fold and decodes normally")
    single, single_beats = jobs_of(case, setup, context, 1, 1, dump=True, prefix="single")
    single_outcomes = case.run_jobs(single, single_beats, setup.window, compiled)
    require(not single_outcomes[0].records[-1].error, "the one-window job ends with an error")
    clear_all(case, host)
    case.push(single[0])
    case.expect("single", single_outcomes[0].records, case.beats_sent)
    case.stream("single", single_beats[0])
    end_of_jobs(case, host, single_outcomes)


# ============================================================================
# W1C writes that meet a new event
# ============================================================================


def sweep_offsets(definition):
    base_delay = definition.get("base_delay", 16)
    return [(base_delay, base_delay + offset) for offset in range(definition.get("latest", 14),
                                                                 -definition.get("earliest", 14) - 1, -1)]


def family_w1c_irq(case, definition):
    """W1C of LOAD_DONE against a LOAD_DONE event, swept across the event, with the irq pin watched."""
    setup = Setup(case, definition)
    host = HostState()
    words = setup.compiled.words
    image = case.image("main", words)
    regress.set_enable(case, host, lbp.IRQ_LOAD_DONE)
    for write_delay, release_delay in sweep_offsets(definition):
        case.comment("release the last beat %d cycles after the command, write at %d"
                     % (release_delay, write_delay))
        case.start_load(image, len(words))
        case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
        case.read(lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_DONE, IRQ_MASK)
        case.line("mem_hold %d" % (len(words) - 1))
        case.write(lbp.REG_CTRL, CTRL_LOAD)
        case.line("wait_mem_beats %d" % (len(words) - 1))
        case.line("idle 30")
        case.line("irq 1")
        case.line("timed_write %03x %08x %d %d mem" % (lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_DONE, write_delay,
                                                       release_delay))
        case.line("idle 40")
        case.line("sweep_read %03x %08x" % (lbp.REG_IRQ_STATUS, 0x80000000 | lbp.IRQ_LOAD_DONE))
        case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
    case.comment("early: cleared, irq low, set again; meet: irq never low, bit set; late: cleared")
    case.line("sweep_check %08x %08x %08x" % (0x80000000 | lbp.IRQ_LOAD_DONE, lbp.IRQ_LOAD_DONE, 0x80000000))
    case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)


def family_w1c_error(case, definition):
    """W1C of ERR_STATUS.CRC against a CRC error, swept across the event and read through ERR_FIRST."""
    setup = Setup(case, definition)
    words = setup.compiled.words
    image = case.image("crc", crc_broken(words))
    crc_bit = 1 << lbp.ERR_CRC
    for write_delay, release_delay in sweep_offsets(definition):
        case.comment("ERR_STATUS holds CRC alone with ERR_FIRST naming HEADER")
        case.write(lbp.REG_ERR_STATUS, ERR_MASK)
        case.start_load(image, 4)
        case.poll(lbp.REG_ERR_STATUS, 1 << lbp.ERR_HEADER, ERR_MASK)
        case.poll(lbp.REG_STATUS, 0, lbp.STATUS_LOAD_BUSY)
        case.write(lbp.REG_LOAD_WORDS, len(words))
        case.write(lbp.REG_CTRL, CTRL_LOAD)
        case.poll(lbp.REG_ERR_STATUS, crc_bit | 1 << lbp.ERR_HEADER, ERR_MASK)
        case.poll(lbp.REG_STATUS, 0, lbp.STATUS_LOAD_BUSY)
        case.write(lbp.REG_ERR_STATUS, 1 << lbp.ERR_HEADER)
        case.read(lbp.REG_ERR_STATUS, crc_bit, ERR_MASK)
        case.read(lbp.REG_ERR_FIRST, lbp.ERR_HEADER + 1, 0xF)
        case.comment("release the trailer %d cycles after the command, W1C of CRC at %d"
                     % (release_delay, write_delay))
        case.line("mem_hold %d" % (len(words) - 1))
        case.write(lbp.REG_CTRL, CTRL_LOAD)
        case.line("wait_mem_beats %d" % (len(words) - 1))
        case.line("idle 30")
        case.line("timed_write %03x %08x %d %d mem" % (lbp.REG_ERR_STATUS, crc_bit, write_delay, release_delay))
        case.line("idle 40")
        case.line("sweep_read %03x 0000000f %03x %08x" % (lbp.REG_ERR_FIRST, lbp.REG_ERR_STATUS, crc_bit))
        case.poll(lbp.REG_STATUS, 0, lbp.STATUS_LOAD_BUSY)
    # A write that clears every set bit makes ERR_STATUS count as zero in its
    # own cycle, so at the meeting step CRC stays set and becomes the first
    # error, which reads the same as a step where the write came first
    case.comment("ERR_FIRST | ERR_STATUS << 16. early and meet: CRC set and first; late: cleared to zero")
    case.line("sweep_check %08x none %08x" % (crc_bit << 16 | (lbp.ERR_CRC + 1), 0))


# ============================================================================
# Resets in mid-traffic
# ============================================================================


def family_reset_point(case, definition):
    """One reset at a chosen point of the traffic, first-cycle accesses, then a clean job."""
    setup = Setup(case, definition)
    spare = Setup(case, definition, "/spare")
    host = HostState()
    context = load(case, host, "main", setup.compiled.words)
    case.settings(setup.settings)
    point = definition["point"]
    case.comment("reset %s" % point.replace("_", " "))
    case.line("hold_sink %d" % case.records_expected)
    jobs, beat_lists = jobs_of(case, setup, context, 1, definition["windows"], dump=True, prefix="cut")
    if point == "load_burst":
        address = case.image("spare", spare.compiled.words)
        case.start_load(address, len(spare.compiled.words))
        case.line("wait_mem_beats %d" % definition.get("beats", 300))
    elif point == "decode":
        case.push(jobs[0])
        case.stream("cut", beat_lists[0])
        case.line("wait_stream")
        case.line("idle %d" % definition.get("idle", 150))
        case.read(lbp.REG_STATUS, lbp.STATUS_JOB_ACTIVE, lbp.STATUS_JOB_ACTIVE)
    elif point == "result_stall":
        case.push(jobs[0])
        case.stream("cut", beat_lists[0])
        case.line("wait_res_valid")
        case.line("idle %d" % definition.get("idle", 30))
    elif point == "syndrome_beats":
        case.push(jobs[0])
        case.line("stall_src 40")
        case.stream("cut", beat_lists[0])
        case.line("wait_accepted %d" % definition.get("beats", 5))
    else:
        raise base().CaseError("unknown reset point %s" % point)
    case.line("reset %d" % definition.get("reset_cycles", 3))

    case.comment("a transfer on every port in the first cycle after reset")
    after, after_beats = jobs_of(case, setup, None, 1, definition["windows"], dump=True, prefix="after")
    case.line("stall_src 0")
    case.line("stall_sink 0")
    after_first = case.beats_sent
    case.stream("after", after_beats[0])
    case.line("write_read %03x %08x %03x %08x ffffffff" % (lbp.REG_JOB_SEED, after[0].seed, lbp.REG_ID,
                                                          lbp.ID_VALUE))
    case.comment("reset values")
    host = HostState()
    check_host(case, host, 0)
    case.read(lbp.REG_IRQ_ENABLE, 0, IRQ_MASK)
    case.read(lbp.REG_DEC_NORM, 12)
    case.read(lbp.REG_DEC_MODE, 1 | 1 << 16)
    case.read(lbp.REG_DEC_GAMMA, 0)
    case.read(lbp.REG_DEC_CAP0, 0x10101010)
    case.read(lbp.REG_JOB_ID, 0)
    case.read(lbp.REG_JOB_WINDOWS, 0)
    case.read(lbp.REG_JOB_SEED, after[0].seed)
    case.read(lbp.REG_LOAD_ADDR, 0)
    case.line("wait_stream")
    case.read(lbp.REG_BACKLOG, len(after_beats[0]), 0x7F)

    case.comment("the next job decodes against the model")
    context = load(case, host, "again", setup.compiled.words)
    job = Job(after[0].job_id, after[0].windows, after[0].seed, True, setup.settings, context)
    outcomes = case.run_jobs([job], after_beats, setup.window, setup.compiled)
    case.settings(setup.settings)
    case.push(job)
    case.expect("after", outcomes[0].records, after_first)
    end_of_jobs(case, host, outcomes)


# ============================================================================
# Read beats that no load requested
# ============================================================================


def family_stray_bursts(case, definition):
    """Read bursts that no AR requested, taken while no load runs, then a load and a job."""
    setup = Setup(case, definition)
    host = HostState()
    bursts = definition["bursts"]
    require(bursts and all(1 <= beats <= 256 for beats in bursts), "a stray burst has 1 to 256 beats")
    case.comment("stray read bursts from the memory after reset, while no load runs")
    case.line("idle %d" % definition.get("release_idle", 4))
    for beats in bursts:
        case.line("mem_stray %d" % beats)
    case.line("wait_mem_beats %d" % sum(bursts))
    case.line("idle %d" % definition.get("idle", 4))
    check_host(case, host, 0)

    case.comment("a load and a job against the model")
    context = load(case, host, "main", setup.compiled.words)
    jobs, beat_lists = jobs_of(case, setup, context, 1, definition["windows"], dump=True)
    outcomes = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)
    require(any(record.weight for record in outcomes[0].records), "the job carries no error")
    case.settings(setup.settings)
    case.push(jobs[0])
    case.expect("job", outcomes[0].records, case.beats_sent)
    case.stream("job", beat_lists[0])
    end_of_jobs(case, host, outcomes)


# ============================================================================
# Swaps at window boundaries, loads while decoding
# ============================================================================


def family_swap_boundary(case, definition):
    """Swaps requested as a held record leaves, with the other table reloaded while the job decodes."""
    cases = base()
    setup = Setup(case, definition)
    second = cases.compile_for(case, setup.window, definition["seeds"]["compile"] + "/second")
    require(not np.array_equal(setup.compiled.column_ids, second.column_ids), "both tables place columns alike")
    require(setup.settings.legs == 1, "the tables decode alike only with one leg")
    host = HostState()
    tables = [setup.compiled, second]
    addresses = [case.image("first", setup.compiled.words), case.image("second", second.words)]
    contexts = [parse_image(case.build, compiled.words).context for compiled in tables]
    load(case, host, "first", setup.compiled.words, swap=False)
    case.swap()
    windows = definition["windows"]
    jobs, beat_lists = jobs_of(case, setup, contexts[0], 1, windows)
    outcome = case.run_jobs(jobs, beat_lists, setup.window, setup.compiled)[0]
    twin = Model(case.build).run([Job(jobs[0].job_id, windows, jobs[0].seed, False, setup.settings, contexts[1])],
                                 beat_lists[0])[0]
    require([r.beats() for r in outcome.records] == [r.beats() for r in twin.records],
            "the two tables decode the running job differently")
    case.comment("load the second table while nothing runs")
    case.start_load(addresses[1], len(second.words))
    case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
    case.settings(setup.settings)
    first_record = case.records_expected
    case.line("hold_sink %d" % (first_record + 1))
    case.push(jobs[0])
    case.expect("running", outcome.records, case.beats_sent)
    case.stream("running", beat_lists[0])
    active = 0
    delays = definition["release_delays"]
    require(len(delays) + 2 <= windows, "the job needs a window for every swap")
    for step, delay in enumerate(delays):
        held = first_record + 1 + step
        case.comment("swap %d: SWAP written at once, the held record released %d cycles later" % (step, delay))
        case.line("wait_records %d" % held)
        case.line("wait_res_valid")
        case.write(lbp.REG_IRQ_STATUS, lbp.IRQ_SWAP_DONE)
        case.line("idle 10")
        case.line("timed_write %03x %08x 0 %d sink" % (lbp.REG_CTRL, CTRL_SWAP, delay))
        case.line("hold_sink %d" % (held + 1))
        case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_SWAP_DONE, lbp.IRQ_SWAP_DONE)
        active = 1 - active
        case.comment("reload the other table while the job decodes, with the memory's latency and gaps")
        case.start_load(addresses[1 - active], len(tables[1 - active].words))
        case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
    case.line("release_sink")
    case.wait_records()
    case.poll(lbp.REG_STATUS, lbp.STATUS_ACTIVE_VALID, 0xFB)
    for address, value in outcome.statistics().items():
        case.read(address, value)
    case.stat_timing(jobs[0].job_id)

    case.comment("the dump shows which table is active")
    after, after_beats = jobs_of(case, setup, contexts[active], 1, windows, dump=True, prefix="after")
    outcomes = case.run_jobs(after, after_beats, setup.window, tables[active])
    other = Model(case.build).run([Job(0, windows, after[0].seed, True, setup.settings, contexts[1 - active])],
                                  after_beats[0])[0]
    require([r.beats()[3:] for r in other.records] != [r.beats()[3:] for r in outcomes[0].records],
            "the dump does not tell the two tables apart")
    case.push(after[0])
    case.expect("after", outcomes[0].records, case.beats_sent)
    case.stream("after", after_beats[0])
    case.wait_records()
    case.poll(lbp.REG_STATUS, lbp.STATUS_ACTIVE_VALID, 0xFB)
    for address, value in outcomes[0].statistics().items():
        case.read(address, value)
    case.stat_timing(after[0].job_id)
    case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)


# ============================================================================
# Framing with one-beat rounds
# ============================================================================


def family_framing_one_beat(case, definition):
    """A framing fault in a job of one-beat rounds, then a clean job queued behind it."""
    setup = Setup(case, definition)
    require(setup.window.r_d <= 64, "the rounds must be one beat long")
    host = HostState()
    context = load(case, host, "main", setup.compiled.words)
    clear_all(case, host)
    case.settings(setup.settings)
    jobs, beat_lists = jobs_of(case, setup, context, 2, definition["windows"])
    broken = list(beat_lists[0])
    position = definition["fault_round"]
    tuser, tlast, data = broken[position]
    if definition["fault"] == "lost_tlast":
        broken[position] = (tuser, 0, data)
    elif definition["fault"] == "missing_tuser":
        broken[position] = (0, tlast, data)
    else:
        raise base().CaseError("unknown fault %s" % definition["fault"])
    outcomes = case.run_jobs(jobs, [broken, beat_lists[1]], setup.window, setup.compiled)
    require(outcomes[0].records[-1].error and not outcomes[1].records[-1].error,
            "the first job alone must end with an error")
    broken_end = case.records_expected + len(outcomes[0].records)
    case.line("hold_sink %d" % broken_end)
    for index, job in enumerate(jobs):
        case.push(job)
        case.expect("job%d" % index, outcomes[index].records, case.beats_sent + (len(broken) if index else 0))
    case.stream("broken", broken)
    case.stream("clean", beat_lists[1])
    case.held_job_end(broken_end, outcomes[0])
    end_of_jobs(case, host, outcomes)


def require(condition, text):
    if not condition:
        raise base().CaseError(text)


FAMILIES = {
    "queue": family_queue,
    "ring_full": family_ring_full,
    "ring_wait": family_ring_wait,
    "in_stall": family_in_stall,
    "stat_read": family_stat_read,
    "ctrl": family_ctrl,
    "commit_conflict": family_commit_conflict,
    "w1c_irq": family_w1c_irq,
    "w1c_error": family_w1c_error,
    "reset_point": family_reset_point,
    "stray_bursts": family_stray_bursts,
    "swap_boundary": family_swap_boundary,
    "framing_one_beat": family_framing_one_beat,
}
FAMILIES.update(regress.FAMILIES)

from dv.model import cases_loads  # noqa: E402  (interrupted loads, swaps and table sections)
FAMILIES.update(cases_loads.FAMILIES)
