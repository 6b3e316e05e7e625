# ============================================================================
# cases_loads.py : interrupted loads, swaps and table section cases
# ============================================================================

import dataclasses

import numpy as np

from dv.model import codes
from dv.model import lbp_model as lbp
from dv.model.lbp_model import CTRL_SWAP, HEADER_WORDS, job_beats, parse_image, sweep_position_ids

WORD_MASK = (1 << 64) - 1
ERR_MASK = 0x7FF
IRQ_MASK = 0x1F
STATUS_IDLE = lbp.STATUS_ACTIVE_VALID
STATUS_ALL = 0xFF
SWEEP_IRQ_LOW = 0x80000000


def base():
    # The case module imports this one, so it is imported here, at run time
    from dv.model import cases
    return cases


def errors_module():
    from dv.model import cases_errors
    return cases_errors


def require(condition, text):
    if not condition:
        raise base().CaseError(text)


# ============================================================================
# Table images
# ============================================================================


def section_offsets(build, l_it, l_cm):
    """First word of the priors, the observables and the trailer."""
    priors = HEADER_WORDS + (l_it + l_cm) * build.segment_words
    observables = priors + 8 * build.steps
    return priors, observables, observables + 65 * build.steps


class Content:
    """Priors, observable masks and commit flags of every physical ID."""

    def __init__(self, priors, masks, commit):
        self.priors = np.asarray(priors, dtype=np.int64)
        self.masks = [int(mask) for mask in masks]
        self.commit = np.asarray(commit, dtype=bool)

    def section_words(self, build):
        positions = sweep_position_ids(build)
        words = []
        for step in range(build.steps):
            for j in range(8):
                word = 0
                for i in range(8):
                    word |= (int(self.priors[positions[step, 8 * j + i]]) & 0xFF) << (8 * i)
                words.append(word)
        for step in range(build.steps):
            flags = 0
            for k in range(64):
                words.append(self.masks[positions[step, k]])
                flags |= int(self.commit[positions[step, k]]) << k
            words.append(flags)
        return words


def with_sections(build, words, l_it, l_cm, content):
    """The image with its priors and observables replaced and a new CRC."""
    priors, _, trailer = section_offsets(build, l_it, l_cm)
    new = list(words[:priors]) + content.section_words(build)
    require(len(new) == trailer, "section length")
    return new + [lbp.crc32_words(new)]


def plain_image(build, content):
    """One address of weight-1 rows: lane k checks the variable of plane 0, bank k, entry 0.

    The syndrome then decides those lanes' variables, and every other
    variable keeps the sign of its prior, so the priors choose which masks
    enter the flips.
    """
    words = [lbp.TABLE_MAGIC | lbp.TABLE_VERSION << 32 | build.lanes << 40,
             build.lanes | 1 << 16 | 1 << 24,
             1,
             lbp.image_length(build, 1, 0), 0, 0, 0, 0]
    words.append(lbp.DESC_FIRST | lbp.DESC_LAST | lbp.DESC_LAYER)
    for lane in range(build.lanes):
        value = 1 << 111 | lane << 96 | 1 << 11 | lane << 4
        words += [value & WORD_MASK, value >> 64]
    return with_sections(build, words, 1, 0, content)


def plain_ids(build):
    return np.array([lbp.physical_id(build, 0, lane, 0) for lane in range(build.lanes)], dtype=np.int64)


def sweep_index(build):
    """Sweep index s x 64 + k of every physical ID."""
    index = np.zeros(build.vars, dtype=np.int64)
    index[sweep_position_ids(build).reshape(-1)] = np.arange(build.vars)
    return index


def draw_content(build, rng, negative, kept=None, original=None, jitter=True):
    """Priors negative exactly where asked, a distinct nonzero mask for every ID and random flags.

    kept marks IDs of a compiled window, whose priors move by at most 3
    without changing sign and whose commit flags stay, so that the window
    still decodes as its code.
    """
    priors = np.where(negative, rng.integers(-127, 0, build.vars), rng.integers(0, 128, build.vars))
    commit = rng.integers(0, 2, build.vars).astype(bool)
    if kept is not None:
        moved = original.priors
        if jitter:
            step = rng.integers(1, 4, build.vars) * rng.choice([-1, 1], build.vars)
            moved = np.where(moved > 0, np.clip(moved + step, 1, 127), np.clip(moved + step, -127, 0))
        priors = np.where(kept, moved, priors)
        commit = np.where(kept, original.commit, commit)
    masks = [int(rng.integers(1, 1 << 63)) << 1 | int(rng.integers(0, 2)) for _ in range(build.vars)]
    require(len(set(masks)) == build.vars, "two masks of one image are equal")
    return Content(priors, masks, commit)


def content_of(build, words):
    context = parse_image(build, words).context
    require(context is not None, "the compiled table does not load")
    return Content(context.priors, [int(mask) for mask in context.obs_masks], context.commit)


def require_distinct(build, images, l_it, l_cm, label, kept=None):
    """Every observable word differs between every two images, and every prior word with a free ID.

    Words that hold window columns only (kept) carry the window's own priors
    or commit flags, so they may repeat.
    """
    priors, observables, trailer = section_offsets(build, l_it, l_cm)
    positions = sweep_position_ids(build)
    fixed = set()
    if kept is not None:
        fixed |= {observables + 65 * step + 64 for step in np.nonzero(kept[positions].all(axis=1))[0]}
        words = kept[positions].reshape(build.steps, 8, 8).all(axis=2).reshape(-1)
        fixed |= {priors + index for index in np.nonzero(words)[0]}
    for first in range(len(images)):
        for second in range(first + 1, len(images)):
            a, b = images[first], images[second]
            same = [index for index in range(priors, trailer) if a[index] == b[index] and index not in fixed]
            require(not same, "%s: images %d and %d share words %s" % (label, first, second, same[:3]))


# ============================================================================
# Shared steps
# ============================================================================


class Placer:
    """Images placed in the testbench memory; a file may be placed at several addresses."""

    def __init__(self, case):
        self.case = case

    def place(self, label, words):
        cases = base()
        filename = "image_%s.hex" % label
        if filename not in self.case.files:
            self.case.files[filename] = "".join("%016x\n" % word for word in words)
        address = cases.IMAGE_BASE + cases.IMAGE_STRIDE * self.case.images
        self.case.images += 1
        self.case.line("mem %s %08x" % (filename, address))
        return address


def load_at(case, address, words):
    case.start_load(address, len(words))
    case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)


def swap_now(case):
    case.write(lbp.REG_CTRL, CTRL_SWAP)
    case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_SWAP_DONE, lbp.IRQ_SWAP_DONE)
    case.read(lbp.REG_STATUS, STATUS_IDLE, STATUS_ALL)
    case.write(lbp.REG_IRQ_STATUS, IRQ_MASK)


def clear_status(case):
    case.write(lbp.REG_ERR_STATUS, ERR_MASK)
    case.write(lbp.REG_IRQ_STATUS, IRQ_MASK)


def plain_beats(build, rng, windows):
    rounds = rng.integers(0, 2, (windows, build.lanes)).astype(np.uint8)
    return job_beats(rounds, build.lanes)


def decode_job(case, label, context, windows, settings, beats, dump=True):
    """One job on the active context, its records and statistics against the model."""
    job = case.new_job(context, windows, settings, dump, "%s/%s" % (case.definition["seeds"]["job"], label))
    outcome = case.run_jobs([job], [beats])[0]
    require(not outcome.records[-1].error, "job %s ends with an error" % label)
    case.clear_job_irq()
    case.push(job)
    case.expect(label, outcome.records, case.beats_sent)
    case.stream(label, beats)
    case.wait_records()
    case.job_end(outcome)
    return outcome


def records_on(build, job, context, beats):
    return lbp.Model(build).run([lbp.Job(job.job_id, job.windows, job.seed, job.dump, job.settings, context)],
                                beats)[0]


def plain_content(build, rng, negative):
    """Content of the weight-1 table.

    Its checked variables get priors below the message of a weight-1 row,
    so their decisions follow the syndrome.
    """
    content = draw_content(build, rng, negative)
    used = plain_ids(build)
    content.priors[used] = rng.integers(-60, 61, used.size)
    return content


def plain_tables(build, rng, count):
    """Images of the weight-1 table with random prior signs, each with its own masks and flags."""
    images = []
    for _ in range(count):
        negative = rng.integers(0, 2, build.vars).astype(bool)
        images.append(plain_image(build, plain_content(build, rng, negative)))
    require_distinct(build, images, 1, 0, "plain tables")
    return images


# ============================================================================
# Loads stopped in the prior and observable sections
# ============================================================================


def stop_points(build, definition, l_it, l_cm):
    """(kind, word, detail, text) of every interrupted load, in the order the case runs them."""
    priors, observables, trailer = section_offsets(build, l_it, l_cm)
    points = []
    for step in definition.get("rresp_prior_steps", []):
        for j in range(8):
            points.append(("rresp", priors + 8 * step + j, 0, "prior word %d of step %d" % (j, step)))
    for step in definition.get("rresp_observable_steps", []):
        for k in range(65):
            points.append(("rresp", observables + 65 * step + k, 0,
                           "%s of step %d" % ("flags" if k == 64 else "mask %d" % k, step)))
    tail = definition.get("end_words", 4)
    for step in definition.get("rresp_step_ends", []):
        for k in range(65 - tail, 65):
            points.append(("rresp", observables + 65 * step + k, 0,
                           "%s of step %d" % ("flags" if k == 64 else "mask %d" % k, step)))
    for step in definition.get("rresp_step_starts", []):
        for k in range(definition.get("start_words", 2)):
            points.append(("rresp", observables + 65 * step + k, 0, "mask %d of step %d" % (k, step)))
    if definition.get("rresp_edges", True):
        points.append(("rresp", priors - 1, 0, "last segment word"))
        points.append(("rresp", trailer, 0, "trailer"))
    for step, j, i in definition.get("prior_errors", []):
        points.append(("prior", priors + 8 * step + j, i, "prior byte %d of word %d of step %d" % (i, j, step)))
    for step, bit in definition.get("crc_flags", []):
        points.append(("crc", observables + 65 * step + 64, bit, "bit %d of the flags of step %d" % (bit, step)))
    if definition.get("header_error", False):
        points.append(("header", trailer, 0, "LOAD_WORDS one short of the image"))
    return points


def stopped_image(kind, word, detail, words, point_index):
    """(label, words, LOAD_WORDS, words answered with SLVERR, error bit) of one interrupted load."""
    if kind == "rresp":
        return "stopped", words, len(words), (word,), lbp.ERR_RRESP
    if kind == "prior":
        broken = list(words)
        broken[word] = (broken[word] & ~(0xFF << (8 * detail))) | 0x80 << (8 * detail)
        broken[-1] = lbp.crc32_words(broken[:-1])
        return "prior%d" % point_index, broken, len(words), (), lbp.ERR_PRIOR
    if kind == "crc":
        broken = list(words)
        broken[word] ^= 1 << detail
        return "crc%d" % point_index, broken, len(words), (), lbp.ERR_CRC
    if kind == "header":
        return "stopped", words, len(words) - 1, (), lbp.ERR_HEADER
    raise base().CaseError("unknown stop %s" % kind)


def family_load_stop(case, definition):
    """Loads stopped at a sweep of words through the priors and observables, each followed by a good load."""
    build = case.build
    rng = codes.rng_for(definition["seeds"]["tables"])
    settings = base().make_settings(definition.get("settings"))
    images = plain_tables(build, rng, 4)
    good, stopped = images[:3], images[3]
    contexts = [parse_image(build, words).context for words in good]
    windows = definition.get("windows", 2)
    jobs_rng = codes.rng_for(definition["seeds"]["syndrome"])
    placer = Placer(case)
    addresses = [placer.place("good%d" % index, words) for index, words in enumerate(good)]
    points = stop_points(build, definition, 1, 0)
    require(points, "no stop point")

    case.comment("table 0 active")
    load_at(case, addresses[0], good[0])
    swap_now(case)
    case.settings(settings)
    active = 0
    for index, (kind, word, detail, text) in enumerate(points):
        label, words, load_words, slverr, bit = stopped_image(kind, word, detail, stopped, index)
        result = parse_image(build, words, load_words, slverr)
        require(result.errors == [bit], "model gives %s for stop %d" % (result.errors, index))
        case.comment("stop %d: %s error at word %d, %s" % (index, kind, word, text))
        address = placer.place(label, words)
        for bad in slverr:
            case.line("memerr %08x" % (address + 8 * bad))
        case.start_load(address, load_words)
        case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_ERROR, lbp.IRQ_LOAD_ERROR)
        case.poll(lbp.REG_STATUS, STATUS_IDLE, STATUS_ALL)
        case.read(lbp.REG_ERR_STATUS, 1 << bit, ERR_MASK)
        case.read(lbp.REG_ERR_FIRST, bit + 1, 0xF)
        clear_status(case)

        case.comment("the active table %d is untouched" % active)
        decode_job(case, "stop%d_active" % index, contexts[active], windows, settings,
                   plain_beats(build, jobs_rng, windows))

        # Consecutive loads into one context always carry different tables
        active = (active + 1) % 3
        case.comment("good load of table %d and swap" % active)
        load_at(case, addresses[active], good[active])
        swap_now(case)
    case.comment("the last table loaded")
    decode_job(case, "final", contexts[active], windows, settings, plain_beats(build, jobs_rng, windows))
    case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)


# ============================================================================
# Swap against the end of a job's last window
# ============================================================================


def spread_entries(build, words, l_it, l_cm, rng):
    """The image with the entries of every plane and bank permuted, and the new ID of every old ID.

    The compiler fills low entries first, so the window's columns sit in the
    first sweep steps. A permutation of entries keeps the bank rule and the
    rows, and spreads the columns over every step.
    """
    new_id = np.zeros(build.vars, dtype=np.int64)
    permutations = {}
    for plane in range(build.planes):
        for bank in range(build.banks):
            order = rng.permutation(build.entries)
            permutations[plane, bank] = order
            for entry in range(build.entries):
                new_id[lbp.physical_id(build, plane, bank, entry)] = lbp.physical_id(build, plane, bank,
                                                                                      int(order[entry]))
    new = list(words)
    for address in range(l_it + l_cm):
        first = HEADER_WORDS + address * build.segment_words + 1
        for lane in range(build.lanes):
            value = new[first + 2 * lane] | new[first + 2 * lane + 1] << 64
            for plane in range(build.planes):
                slot = (value >> (12 * plane)) & 0xFFF
                if slot >> 11:
                    bank = (slot >> 4) & 0x1F
                    entry = int(permutations[plane, bank][slot & 0xF])
                    value = value & ~(0xF << (12 * plane)) | entry << (12 * plane)
            new[first + 2 * lane] = value & WORD_MASK
            new[first + 2 * lane + 1] = value >> 64
    return new, new_id


def decorated_tables(case, setup, rng, count, jitter=True, negative_share=0.5):
    """The compiled table with its entries spread, its free IDs filled and every mask and flags word redrawn.

    Without jitter the window's own priors stay, so every image decodes the
    window in the same number of cycles.
    """
    build = case.build
    compiled = setup.compiled
    original = content_of(build, compiled.words)
    words, new_id = spread_entries(build, compiled.words, compiled.l_it, compiled.l_cm, rng)
    moved = Content(np.zeros(build.vars), [0] * build.vars, np.zeros(build.vars, dtype=bool))
    moved.priors[new_id] = original.priors
    moved.commit[new_id] = original.commit
    kept = np.zeros(build.vars, dtype=bool)
    kept[new_id[compiled.column_ids]] = True
    free = (~kept[sweep_position_ids(build)]).sum(axis=1)
    require(free.min() >= 8, "a sweep step holds %d free positions" % free.min())
    images = []
    for _ in range(count):
        negative = rng.random(build.vars) < negative_share
        content = draw_content(build, rng, negative, kept, moved, jitter)
        images.append(with_sections(build, words, compiled.l_it, compiled.l_cm, content))
    require_distinct(build, images, compiled.l_it, compiled.l_cm, "decorated tables", kept)
    return images


def sweep_offsets(definition):
    """Coarse offsets, then the fine ones that the sweep check classifies."""
    coarse = definition.get("coarse")
    fine = definition["fine"]
    return (list(range(coarse["first"], coarse["last"] + 1, coarse["step"])) if coarse else [],
            list(range(fine["first"], fine["last"] + 1, fine.get("step", 1))))


def family_swap_job_end(case, definition):
    """SWAP written at a sweep of cycles through the last window of a job, old and new tables unlike."""
    errors = errors_module()
    build = case.build
    setup = errors.Setup(case, definition)
    rng = codes.rng_for(definition["seeds"]["tables"])
    images = decorated_tables(case, setup, rng, 2, jitter=False)
    contexts = [parse_image(build, words).context for words in images]
    windows = definition["windows"]
    require(windows >= 2, "the job needs a window before the last")

    # Every step runs the same syndrome on tables that share the window's
    # priors, so the last window ends at the same cycle in every step
    beats = setup.beats(setup.sample(windows))
    placer = Placer(case)
    addresses = [placer.place("table%d" % index, words) for index, words in enumerate(images)]
    release = definition.get("release", 2)

    case.comment("table 0 active, table 1 in the shadow")
    load_at(case, addresses[0], images[0])
    swap_now(case)
    load_at(case, addresses[1], images[1])
    case.settings(setup.settings)

    # With only JOB_DONE enabled, irq is low from the push to the job end, so
    # a sweep step that saw irq low after the SWAP write began had the write
    # start before the job ended
    case.write(lbp.REG_IRQ_ENABLE, lbp.IRQ_JOB_DONE)
    active = 0
    coarse, fine = sweep_offsets(definition)
    steps = [(offset, False) for offset in coarse] + [(offset, True) for offset in fine]
    for index, (offset, classified) in enumerate(steps):
        job = case.new_job(contexts[active], windows, setup.settings, False,
                           "%s/step%d" % (definition["seeds"]["job"], index))
        outcome = case.run_jobs([job], [beats])[0]
        require(not outcome.records[-1].error, "step %d ends with an error" % index)
        wrong = records_on(build, job, contexts[1 - active], beats)
        require(wrong.records[-1].beats()[1] != outcome.records[-1].beats()[1],
                "the last window's flips do not tell the tables apart")
        case.comment("step %d: SWAP %d cycles after the record of window %d is released, table %d active"
                     % (index, offset, windows - 2, active))
        case.clear_job_irq()
        case.line("hold_sink %d" % (case.records_expected + windows - 2))
        case.push(job)
        case.expect("step%d" % index, outcome.records, case.beats_sent)
        case.stream("step%d" % index, beats)
        case.line("wait_res_valid")
        case.line("idle 8")
        case.line("timed_write %03x %08x %d %d sink" % (lbp.REG_CTRL, CTRL_SWAP, release + offset, release))
        if classified:
            case.line("sweep_read %03x %08x" % (lbp.REG_STATUS, SWEEP_IRQ_LOW))
        case.wait_records()
        case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_SWAP_DONE, lbp.IRQ_SWAP_DONE)
        case.job_end(outcome, lbp.IRQ_JOB_DONE | lbp.IRQ_SWAP_DONE)
        case.read(lbp.REG_STATUS, STATUS_IDLE, STATUS_ALL)
        case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)
        case.write(lbp.REG_IRQ_STATUS, IRQ_MASK)
        case.comment("reload table %d into the shadow" % active)
        load_at(case, addresses[active], images[active])
        active = 1 - active
    case.comment("SWAP written before the job ended, then after it")
    case.line("sweep_check %08x none %08x" % (SWEEP_IRQ_LOW, 0))

    case.comment("the last swap took effect")
    sample_job = setup.sample(windows)
    decode_job(case, "final", contexts[active], windows, setup.settings, setup.beats(sample_job))


def family_load_end_job_end(case, definition):
    """The last beats of a shadow load released at a sweep of cycles through the last window of a job."""
    errors = errors_module()
    build = case.build
    setup = errors.Setup(case, definition)
    rng = codes.rng_for(definition["seeds"]["tables"])
    images = decorated_tables(case, setup, rng, 2, jitter=False)
    contexts = [parse_image(build, words).context for words in images]
    windows = definition["windows"]
    require(windows >= 2, "the job needs a window before the last")
    beats = setup.beats(setup.sample(windows))
    placer = Placer(case)
    addresses = [placer.place("table%d" % index, words) for index, words in enumerate(images)]
    held = len(images[0]) - definition.get("held_from_end", 2)

    case.comment("table 0 active")
    load_at(case, addresses[0], images[0])
    swap_now(case)
    case.settings(setup.settings)

    # The held record lets the last window run its legs up to the capture,
    # so the rest of the window follows its release. With only JOB_DONE
    # enabled, a step that saw irq low after the beats were released had
    # them released before the job ended. The timed write rewrites
    # IRQ_ENABLE with its own value to start that watch.
    case.write(lbp.REG_IRQ_ENABLE, lbp.IRQ_JOB_DONE)
    active = 0
    coarse, fine = sweep_offsets(definition)
    for index, offset in enumerate(coarse + fine):
        job = case.new_job(contexts[active], windows, setup.settings, False,
                           "%s/step%d" % (definition["seeds"]["job"], index))
        outcome = case.run_jobs([job], [beats])[0]
        require(not outcome.records[-1].error, "step %d ends with an error" % index)
        case.comment("step %d: table %d decodes, table %d loads up to word %d, the rest %d cycles after the "
                     "held record is released" % (index, active, 1 - active, held, offset))
        case.clear_job_irq()
        case.line("hold_sink %d" % (case.records_expected + windows - 2))
        case.push(job)
        case.expect("step%d" % index, outcome.records, case.beats_sent)
        case.stream("step%d" % index, beats)
        case.line("mem_hold %d" % held)
        case.start_load(addresses[1 - active], len(images[1 - active]))
        case.line("wait_mem_beats %d" % held)
        case.line("wait_res_valid")
        case.line("idle 8")
        case.line("release_sink")
        case.line("timed_write %03x %08x %d %d mem" % (lbp.REG_IRQ_ENABLE, lbp.IRQ_JOB_DONE, offset, offset))
        case.line("sweep_read %03x %08x" % (lbp.REG_STATUS, SWEEP_IRQ_LOW))
        case.wait_records()
        case.poll(lbp.REG_STATUS, lbp.STATUS_SHADOW_VALID, lbp.STATUS_SHADOW_VALID | lbp.STATUS_LOAD_BUSY)
        case.job_end(outcome, lbp.IRQ_JOB_DONE | lbp.IRQ_LOAD_DONE)
        case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)
        swap_now(case)
        active = 1 - active
    case.comment("beats released before the job ended, then after it")
    case.line("sweep_check %08x none %08x" % (SWEEP_IRQ_LOW, 0))
    case.comment("the last table loaded")
    decode_job(case, "final", contexts[active], windows, setup.settings, setup.beats(setup.sample(windows)))


# ============================================================================
# Back-to-back loads while the active context decodes
# ============================================================================


def family_loads_while_decoding(case, definition):
    """Good and stopped loads of the shadow, back to back, under one long job, then a swap."""
    errors = errors_module()
    build = case.build
    setup = errors.Setup(case, definition)
    rng = codes.rng_for(definition["seeds"]["tables"])
    images = decorated_tables(case, setup, rng, 4, negative_share=definition.get("negative_share", 0.5))
    good, stopped = images[:3], images[3]
    contexts = [parse_image(build, words).context for words in good]
    compiled = setup.compiled
    _, observables, _ = section_offsets(build, compiled.l_it, compiled.l_cm)
    placer = Placer(case)
    addresses = [placer.place("table%d" % index, words) for index, words in enumerate(good)]
    windows = definition["windows"]
    stops = definition["stop_words"]

    case.comment("table 0 active")
    load_at(case, addresses[0], good[0])
    swap_now(case)
    case.settings(setup.settings)
    active = 0
    for round_index in range(definition["rounds"]):
        first, last = (active + 1) % 3, (active + 2) % 3
        sample_job = setup.sample(windows)
        beats = setup.beats(sample_job)
        job = case.new_job(contexts[active], windows, setup.settings, True,
                           "%s/round%d" % (definition["seeds"]["job"], round_index))
        outcome = case.run_jobs([job], [beats])[0]
        require(not outcome.records[-1].error, "round %d ends with an error" % round_index)
        case.comment("round %d: job on table %d, loads of %d, a stopped image and %d"
                     % (round_index, active, first, last))
        case.clear_job_irq()
        case.push(job)
        case.expect("round%d" % round_index, outcome.records, case.beats_sent)
        case.stream("round%d" % round_index, beats)
        load_at(case, addresses[first], good[first])
        case.write(lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_DONE)
        stop = observables + stops[round_index % len(stops)]
        address = placer.place("stopped", stopped)
        case.line("memerr %08x" % (address + 8 * stop))
        case.start_load(address, len(stopped))
        case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_ERROR, lbp.IRQ_LOAD_ERROR)
        case.poll(lbp.REG_STATUS, 0, lbp.STATUS_LOAD_BUSY | lbp.STATUS_SHADOW_VALID)
        case.read(lbp.REG_ERR_STATUS, 1 << lbp.ERR_RRESP, ERR_MASK)
        clear_status(case)
        load_at(case, addresses[last], good[last])
        case.comment("the job was still decoding when the last load ended")
        case.read(lbp.REG_STATUS, lbp.STATUS_JOB_ACTIVE | lbp.STATUS_ACTIVE_VALID | lbp.STATUS_SHADOW_VALID,
                  lbp.STATUS_JOB_ACTIVE | lbp.STATUS_ACTIVE_VALID | lbp.STATUS_SHADOW_VALID)
        case.wait_records()
        case.job_end(outcome)
        swap_now(case)
        active = last
    case.comment("the last table loaded")
    sample_job = setup.sample(2)
    decode_job(case, "final", contexts[active], 2, setup.settings, setup.beats(sample_job))
    case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)


# ============================================================================
# Every observable position
# ============================================================================


def family_observable_positions(case, definition):
    """One table per bit of the sweep index, negative priors where the bit is set, then all negative."""
    build = case.build
    rng = codes.rng_for(definition["seeds"]["tables"])
    settings = base().make_settings(definition.get("settings"))
    index = sweep_index(build)
    bits = int(np.log2(build.vars))
    patterns = [(index >> bit) & 1 == 1 for bit in range(bits)] + [np.ones(build.vars, dtype=bool)]
    images = [plain_image(build, plain_content(build, rng, negative)) for negative in patterns]
    require_distinct(build, images, 1, 0, "position tables")
    contexts = [parse_image(build, words).context for words in images]
    used = plain_ids(build)
    for pattern, context in zip(patterns, contexts):
        free = np.ones(build.vars, dtype=bool)
        free[used] = False
        require(np.array_equal(context.priors[free] < 0, pattern[free]), "priors do not follow the pattern")
    placer = Placer(case)
    windows = definition.get("windows", 3)
    jobs_rng = codes.rng_for(definition["seeds"]["syndrome"])
    case.settings(settings)
    for number, (words, context) in enumerate(zip(images, contexts)):
        text = "bit %d of the sweep index" % number if number < bits else "every position"
        case.comment("table %d: negative priors at %s" % (number, text))
        load_at(case, placer.place("position%d" % number, words), words)
        swap_now(case)
        decode_job(case, "position%d" % number, context, windows, settings, plain_beats(build, jobs_rng, windows))
    case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)


# ============================================================================
# Failed loads of a large table, then a smaller one
# ============================================================================


def failed_images(build, words, definition, l_it, l_cm):
    """(kind, text, words, LOAD_WORDS, error bit) of every failed load of one image, in image order."""
    priors, observables, trailer = section_offsets(build, l_it, l_cm)
    sections = {"header": 0, "segments": HEADER_WORDS, "priors": priors, "observables": observables,
                "trailer": trailer}
    ends = {"header": HEADER_WORDS, "segments": priors, "priors": observables, "observables": trailer,
            "trailer": trailer + 1}
    failed = []

    # A changed header field gets a new CRC, so the header is its only fault
    def header(text, index, mask, value, load_words=len(words)):
        broken = list(words)
        broken[index] = (broken[index] & ~mask) | value
        broken[-1] = lbp.crc32_words(broken[:-1])
        failed.append(("header", text, broken, load_words, lbp.ERR_HEADER))

    for name in definition.get("header_errors", []):
        if name == "magic":
            header("MAGIC changed", 0, 0xFFFFFFFF, (lbp.TABLE_MAGIC ^ 0x100) & 0xFFFFFFFF)
        elif name == "commit_rounds":
            w = (words[1] >> 16) & 0xFF
            header("C above W", 1, 0xFF << 24, (w + 1) << 24)
        elif name == "iteration_length":
            header("L_IT of zero", 2, 0x1FF, 0)
        elif name == "words_field":
            header("WORDS one above the image", 3, 0xFFFFFFFF, len(words) + 1)
        elif name == "load_words_short":
            failed.append(("header", "LOAD_WORDS one short of the image", list(words), len(words) - 1,
                           lbp.ERR_HEADER))
        else:
            raise base().CaseError("unknown header error %s" % name)
    for step, j, i in definition.get("prior_errors", []):
        step = step % build.steps
        broken = list(words)
        index = priors + 8 * step + j
        broken[index] = (broken[index] & ~(0xFF << (8 * i))) | 0x80 << (8 * i)
        broken[-1] = lbp.crc32_words(broken[:-1])
        failed.append(("prior", "prior -128 in byte %d of word %d of step %d (word %d)" % (i, j, step, index),
                       broken, len(words), lbp.ERR_PRIOR))
    for section, offset, bit in definition.get("crc_errors", []):
        index = (sections[section] + offset) if offset >= 0 else ends[section] + offset
        require(sections[section] <= index < ends[section], "CRC error outside the %s" % section)
        broken = list(words)
        broken[index] ^= 1 << bit
        failed.append(("crc", "bit %d of %s word %d (word %d)" % (bit, section, offset, index), broken,
                       len(words), lbp.ERR_CRC))
    return failed


def family_failed_load(case, definition):
    """Loads of a large table that fail, a refused swap, then a good load of a smaller table and its job."""
    errors = errors_module()
    build = case.build
    setup = errors.Setup(case, definition)
    rng = codes.rng_for(definition["seeds"]["tables"])
    compiled = setup.compiled
    large = decorated_tables(case, setup, rng, 1)[0]
    small = plain_tables(build, rng, 3)
    large_context = parse_image(build, large).context
    small_contexts = [parse_image(build, words).context for words in small]
    require(large_context.l_it + large_context.l_cm > small_contexts[0].l_it + small_contexts[0].l_cm
            and large_context.w * large_context.r_d > small_contexts[0].w * small_contexts[0].r_d,
            "the failed table is not the larger one")
    for context in small_contexts:
        require(not np.any(context.obs_masks == large_context.obs_masks), "a mask of the small table repeats")
        require(np.any(np.sign(context.priors) != np.sign(large_context.priors)), "the priors agree in sign")
    settings = base().make_settings(definition.get("settings"))
    windows = definition.get("windows", 2)
    jobs_rng = codes.rng_for(definition["seeds"]["syndrome"])
    placer = Placer(case)
    addresses = [placer.place("small%d" % index, words) for index, words in enumerate(small)]
    failed = failed_images(build, large, definition, compiled.l_it, compiled.l_cm)
    require(failed, "no failed load")
    preload_every = definition.get("preload_every", 2)

    pair = lbp.ContextPair()
    case.comment("small table 0 active")
    pair.load(parse_image(build, small[0]))
    load_at(case, addresses[0], small[0])
    require(pair.swap(), "the model refuses the first swap")
    swap_now(case)
    case.settings(settings)
    active, previous = 0, None
    for index, (kind, text, words, load_words, bit) in enumerate(failed):
        following = next(table for table in (1, 2, 0) if table not in (active, previous))
        clear_status(case)

        # A shadow that was valid before the failed load must not survive it
        if preload_every and index % preload_every == 0:
            case.comment("point %d: small table %d in the shadow first" % (index, active))
            pair.load(parse_image(build, small[active]))
            load_at(case, addresses[active], small[active])
            case.read(lbp.REG_STATUS, pair.status, STATUS_ALL)
            case.write(lbp.REG_IRQ_STATUS, IRQ_MASK)

        case.comment("point %d: %s error, %s" % (index, kind, text))
        raised = pair.load(parse_image(build, words, load_words))
        require(raised == [bit], "model gives %s for point %d" % (raised, index))
        case.start_load(placer.place("failed%d" % index, words), load_words)
        case.poll(lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_ERROR, lbp.IRQ_LOAD_ERROR)
        case.poll(lbp.REG_STATUS, pair.status, STATUS_ALL)
        case.read(lbp.REG_ERR_STATUS, 1 << bit, ERR_MASK)
        case.read(lbp.REG_ERR_FIRST, bit + 1, 0xF)

        case.comment("swap refused with the shadow invalid")
        require(not pair.swap(), "the model honors a swap after a failed load")
        case.write(lbp.REG_CTRL, CTRL_SWAP)
        case.line("idle 20")
        case.read(lbp.REG_STATUS, pair.status, STATUS_ALL)
        case.read(lbp.REG_IRQ_STATUS, lbp.IRQ_LOAD_ERROR, IRQ_MASK)
        case.read(lbp.REG_ERR_STATUS, 1 << bit | 1 << lbp.ERR_SWAP_REJECTED, ERR_MASK)
        case.read(lbp.REG_ERR_FIRST, bit + 1, 0xF)
        clear_status(case)
        decode_job(case, "point%d_active" % index, pair.active, windows, settings,
                   plain_beats(build, jobs_rng, windows))

        case.comment("good load of small table %d over the failed words, swap and job" % following)
        pair.load(parse_image(build, small[following]))
        load_at(case, addresses[following], small[following])
        require(pair.swap(), "the model refuses a swap after a good load")
        swap_now(case)
        require(pair.active.words == small_contexts[following].words, "the model swapped in another table")
        beats = plain_beats(build, jobs_rng, windows)
        outcome = decode_job(case, "point%d_loaded" % index, pair.active, windows, settings, beats)

        # The failed table's priors, masks and flags under the small table's rows would change the records
        stale = dataclasses.replace(pair.active, priors=large_context.priors, obs_masks=large_context.obs_masks,
                                    commit=large_context.commit)
        require([record.beats() for record in records_on(build, outcome.job, stale, beats).records]
                != [record.beats() for record in outcome.records], "point %d: stale words would not show" % index)
        active, previous = following, active
    case.read(lbp.REG_ERR_STATUS, 0, ERR_MASK)


FAMILIES = {
    "load_stop": family_load_stop,
    "swap_job_end": family_swap_job_end,
    "load_end_job_end": family_load_end_job_end,
    "loads_while_decoding": family_loads_while_decoding,
    "observable_positions": family_observable_positions,
    "failed_load": family_failed_load,
}
