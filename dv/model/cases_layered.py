# ============================================================================
# cases_layered.py : top-level cases of the layered order
# ============================================================================

import numpy as np

from dv.model import cases, codes
from dv.model import lbp_model as lbp
from dv.model.cases import (compile_for, make_code, make_settings, make_window, one_run, require, sample, search,
                            standard_start)
from dv.model.lbp_model import Job, Model, job_beats

# ============================================================================
# Layers read from the image
# ============================================================================


def layer_spans(context):
    """(first, last) address of every layer, from LAYER_LAST and the end of the iteration section."""
    spans, first = [], 0
    for address in range(context.l_it):
        if context.descriptors[address] & lbp.DESC_LAYER or address == context.l_it - 1:
            spans.append((first, address))
            first = address + 1
    return spans


def group_spans(context):
    spans, start = [], 0
    for address in range(context.l_it):
        if context.descriptors[address] & lbp.DESC_FIRST:
            start = address
        if context.descriptors[address] & lbp.DESC_LAST:
            spans.append((start, address))
    return spans


def address_slots(context, address):
    """(lane, physical ID) of every valid slot of one segment address."""
    build = context.build
    base = lbp.HEADER_WORDS + address * build.segment_words + 1
    slots = []
    for lane in range(build.lanes):
        word = context.words[base + 2 * lane] | context.words[base + 2 * lane + 1] << 64
        for plane in range(build.planes):
            slot = (word >> (12 * plane)) & 0xFFF
            if slot >> 11:
                slots.append((lane, lbp.physical_id(build, plane, (slot >> 4) & (build.banks - 1), slot & 0xF)))
    return slots


def address_variables(context, address):
    return {physical for _, physical in address_slots(context, address)}


def layer_readers(context, span):
    """Physical ID to the (group, lane) rows that read it inside one layer."""
    readers = {}
    for group, (start, end) in enumerate(group_spans(context)):
        if start < span[0] or end > span[1]:
            continue
        for address in range(start, end + 1):
            for lane, physical in address_slots(context, address):
                readers.setdefault(physical, set()).add((group, lane))
    return readers


def check_model_layers(context):
    spans = layer_spans(context)
    require(len(context.iteration.layers) == len(spans), "the model sees %d layers, the image holds %d"
            % (len(context.iteration.layers), len(spans)))
    return spans


def round_chunks(window, lanes, rotate=False):
    """Groups of up to LANES detectors of one round, the rounds of a chunk in turn.

    Consecutive groups hold detector j of rounds r and r + 1, which share the measurement column of j.
    Rotated, the group of round 0 of the first chunk moves to the end, so the last group and the
    first group of the iteration share those columns across the wrap.
    """
    require(window.measurement, "the window has no measurement columns")
    groups = []
    for start in range(0, window.r_d, lanes):
        for r in range(window.w):
            groups.append([r * window.r_d + j for j in range(start, min(start + lanes, window.r_d))])
    return groups[1:] + groups[:1] if rotate else groups


def layer_option(definition, groups):
    """Compile option for the layering named in a definition."""
    layers = definition["layers"]
    if isinstance(layers, int):
        require(groups % layers == 0, "%d groups do not split into layers of %d" % (groups, layers))
        return [layers] * (groups // layers)
    return layers


def random_samples(definition, code, window):
    rng = codes.rng_for(definition["seeds"]["noise"])
    return [sample(code, window, definition["windows"], definition["p"], definition["p"], rng)
            for _ in range(definition.get("jobs", 2))]


def layered_settings(definition, values=None):
    settings = make_settings(values if values is not None else definition.get("settings"))
    require(settings.order == lbp.ORDER_LAYERED, "the case must run in layered order")
    return settings


# ============================================================================
# Families
# ============================================================================


def family_layered_shared(case, definition):
    """Rows of one layer share variables, inside a group and across the groups of the layer."""
    code = make_code(definition)
    window = make_window(definition, code)
    groups = cases.paired_groups(window, case.build.lanes)
    compiled = compile_for(case, window, definition["seeds"]["compile"], groups=groups,
                           layers=layer_option(definition, len(groups)))
    context = standard_start(case, "main", compiled.words)
    spans = check_model_layers(context)
    inside = across = 0
    for span in spans:
        for places in layer_readers(context, span).values():
            if len(places) < 2:
                continue
            group_count = len({group for group, _ in places})
            inside += group_count < len(places)
            across += group_count > 1
    require(len(spans) > 1 and inside and across, "no layer has rows that share a variable both inside a "
            "group and across its groups")
    case.comment("%d layers, %d variables shared inside a group, %d across groups of a layer"
                 % (len(spans), inside, across))
    settings = layered_settings(definition)
    outcomes = one_run(case, definition, code, window, compiled, context, random_samples(definition, code, window),
                       settings, definition.get("dump", True))
    records = [record for outcome in outcomes for record in outcome.records]
    require(any(record.weight for record in records), "no window carries an error")
    require(any(record.iterations > record.legs for record in records), "no leg runs a second iteration")


def group_variables(context, span):
    return set().union(*[address_variables(context, address) for address in range(span[0], span[1] + 1)])


def family_layered_boundary(case, definition):
    """A variable written by the last address of a layer and read by the first address of the next.

    With wrap set, a variable written by the last group of the iteration and read by the group at address 0.
    """
    code = make_code(definition)
    window = make_window(definition, code)
    wrap = definition.get("wrap", False)
    groups = round_chunks(window, case.build.lanes, rotate=wrap)
    compiled = compile_for(case, window, definition["seeds"]["compile"], groups=groups,
                           layers=layer_option(definition, len(groups)))
    context = standard_start(case, "main", compiled.words)
    spans = check_model_layers(context)
    require(len(spans) > 1, "the iteration has one layer")
    if wrap:
        groups_in_table = group_spans(context)
        shared = sorted(group_variables(context, groups_in_table[-1]) & group_variables(context, groups_in_table[0]))
        require(shared and spans[0][0] == 0 and spans[-1][1] == context.l_it - 1,
                "the last group of the iteration shares no variable with the group at address 0")
        case.comment("%d variables written by the group at %d to %d and read by the group at 0 to %d"
                     % (len(shared), groups_in_table[-1][0], groups_in_table[-1][1], groups_in_table[0][1]))
    else:
        pairs = [(spans[k][1], spans[k + 1][0]) for k in range(len(spans) - 1)]
        dependent = [(writer, reader,
                      sorted(address_variables(context, writer) & address_variables(context, reader)))
                     for writer, reader in pairs]
        dependent = [item for item in dependent if item[2]]
        require(dependent, "no variable is written at the end of a layer and read at the start of the next")
        case.comment("%d layer boundaries with a dependent read, first at addresses %d and %d on ID %d"
                     % (len(dependent), dependent[0][0], dependent[0][1], dependent[0][2][0]))
    settings = layered_settings(definition)
    outcomes = one_run(case, definition, code, window, compiled, context, random_samples(definition, code, window),
                       settings, definition.get("dump", True))
    records = [record for outcome in outcomes for record in outcome.records]
    require(any(record.weight for record in records), "no window carries an error")
    require(any(record.iterations > record.legs for record in records), "no leg runs a second iteration")


def family_layered_one_group(case, definition):
    """Every row group is a layer of its own."""
    code = make_code(definition)
    window = make_window(definition, code)
    compiled = compile_for(case, window, definition["seeds"]["compile"], layers="groups")
    context = standard_start(case, "main", compiled.words)
    spans = check_model_layers(context)
    require(spans == group_spans(context) and len(spans) > 1, "a layer holds more than one group")
    case.comment("%d one-group layers" % len(spans))
    settings = layered_settings(definition)
    outcomes = one_run(case, definition, code, window, compiled, context, random_samples(definition, code, window),
                       settings, definition.get("dump", True))
    records = [record for outcome in outcomes for record in outcome.records]
    require(any(record.iterations > record.legs for record in records), "no leg runs a second iteration")
    require(any(record.legs > 1 for record in records), "no window runs a second leg")


def same_records(context, settings, beats, windows, seed, orders):
    """Records of one job decoded in each order, as beats."""
    found = []
    for order in orders:
        job = Job(0, windows, seed, True, lbp.Settings(**dict(vars(settings), order=order)), context)
        found.append([record.beats() for record in Model(context.build).run([job], beats)[0].records])
    return found


def family_layered_single(case, definition):
    """One layer for the whole iteration: flooding posteriors, except M after a converged leg."""
    code = make_code(definition)
    window = make_window(definition, code)
    compiled = compile_for(case, window, definition["seeds"]["compile"], layers="single")
    context = standard_start(case, "main", compiled.words)
    spans = check_model_layers(context)
    marked = [address for address in range(context.l_it) if context.descriptors[address] & lbp.DESC_LAYER]
    require(len(spans) == 1 and marked == [context.l_it - 1] and len(group_spans(context)) > 1,
            "the iteration is not one layer of several groups")
    windows = definition["windows"]
    orders = (lbp.ORDER_LAYERED, lbp.ORDER_FLOODING)
    for index, values in enumerate(definition["settings_list"]):
        settings = layered_settings(definition, values)
        latched = settings.latched()
        label = "set%d_" % index
        job_name = "%s/%s" % (definition["seeds"]["job"], label)
        seed = codes.seed_value(job_name + "/job0") & 0xFFFFFFFF
        differ = values.get("_orders_differ", False)

        def draw(rng):
            sample_job = sample(code, window, windows, definition["p"], definition["p"], rng)
            beats = job_beats(sample_job.rounds, window.r_d)
            layered, flooding = same_records(context, latched, beats, windows, seed, orders)
            return sample_job if (layered != flooding) == differ else None

        sample_job = search("%s/set%d" % (definition["seeds"]["noise"], index), draw)
        case.comment("settings %d, records %s the flooding order's" % (index, "differ from" if differ else "equal"))
        run_definition = dict(definition, seeds=dict(definition["seeds"], job=job_name))
        outcomes = one_run(case, run_definition, code, window, compiled, context, [sample_job], settings, True,
                           label=label)
        require(outcomes[0].job.seed == seed, "the job seed differs from the searched one")
        if not differ:
            require(latched.legs == 1, "equal records are only promised for one leg")
        else:
            require(any(record.legs > 1 and record.solutions >= 1 for record in outcomes[0].records),
                    "no converged leg is followed by another")


def leg_memory(context, settings, record, seed):
    """Candidate and M of every leg run on a record's window."""
    rows = context.iteration
    syndrome = record.syndrome[rows.check][None, :]
    strengths = lbp.memory_strengths(context.build, settings, seed, record.window)
    arithmetic = lbp.FixedArithmetic(settings)
    schedule = lbp.SCHEDULES[settings.order]
    prior = arithmetic.start(context.priors)
    memory = prior[None, :].copy()
    legs, solutions = [], 0
    for leg in range(settings.legs):
        posterior = memory.copy() if leg == 0 else arithmetic.mix(prior[None, :], memory, strengths[leg - 1][None, :])
        decision, unsat, iterations, converged = lbp.run_leg(rows, syndrome, posterior, settings.caps[leg],
                                                             arithmetic, schedule)
        legs.append((decision[0].copy(), int(iterations[0]), bool(converged[0]), posterior[0].copy()))
        solutions += int(unsat[0] == 0)
        memory = posterior
        if solutions >= settings.sol_target:
            break
    return legs


def flip_shown(context, settings, record, seed):
    """The reported solution comes from a converged leg whose decision flips in the iteration that converged."""
    if not record.converged:
        return False
    for decision, iterations, converged, memory in leg_memory(context, settings, record, seed):
        if (converged and iterations >= 2 and np.array_equal(decision, record.solution.astype(bool))
                and not np.array_equal(decision, memory < 0)):
            return True
    return False


def family_layered_flip(case, definition):
    """Snapshots that satisfy at iteration i are reported although the update of i flips a decision."""
    code = make_code(definition)
    window = make_window(definition, code)
    compiled = compile_for(case, window, definition["seeds"]["compile"])
    context = standard_start(case, "main", compiled.words)
    check_model_layers(context)
    settings = layered_settings(definition)
    latched = settings.latched()
    windows = definition["windows"]
    seed = codes.seed_value("%s/job0" % definition["seeds"]["job"]) & 0xFFFFFFFF

    def draw(rng):
        sample_job = sample(code, window, windows, definition["p"], definition["p"], rng)
        job = Job(0, windows, seed, True, settings, context)
        outcome = Model(case.build).run([job], job_beats(sample_job.rounds, window.r_d))[0]
        return sample_job if any(flip_shown(context, latched, record, seed) for record in outcome.records) else None

    sample_job = search(definition["seeds"]["noise"], draw, limit=definition.get("search_limit", 400))
    outcomes = one_run(case, definition, code, window, compiled, context, [sample_job], settings, True)
    shown = [record.window for record in outcomes[0].records if flip_shown(context, latched, record, seed)]
    require(shown, "no record shows a decision that flips after satisfying")
    case.comment("windows %s report snapshots that the last update flips" % shown)


FAMILIES = {
    "layered_shared": family_layered_shared,
    "layered_boundary": family_layered_boundary,
    "layered_one_group": family_layered_one_group,
    "layered_single": family_layered_single,
    "layered_flip": family_layered_flip,
}


# ============================================================================
# Tables of the cases, for the compile-length report
# ============================================================================


def case_tables(name, definition):
    """(label, window, seed name, compile options) of every table a layered case compiles."""
    family = definition["family"]
    code = make_code(definition)
    window = make_window(definition, code)
    lanes = lbp.BUILDS[definition.get("build", "small")].lanes
    options = {}
    if family == "layered_shared":
        options["groups"] = cases.paired_groups(window, lanes)
    elif family == "layered_boundary":
        options["groups"] = round_chunks(window, lanes, rotate=definition.get("wrap", False))
    if "groups" in options:
        options["layers"] = layer_option(definition, len(options["groups"]))
    elif family == "layered_single":
        options["layers"] = "single"
    return [(name, window, definition["seeds"]["compile"], options)]
