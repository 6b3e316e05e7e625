# ============================================================================
# cases_layered.py : top-level cases of the layered order
# ============================================================================

import numpy as np

from dv.model import cases, codes, compiler, noise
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


# ============================================================================
# Short iteration section
# ============================================================================


def short_section_layout(definition, lanes):
    """Rows at address 0, then one group of four segments that forms the second layer.

    In the group of four segments the variables SHARED_A and SHARED_B are each read by four
    lanes, which puts one reader in every segment whatever the packing. Address 1 therefore waits
    for the write of the group's last segment in the iteration before. The rows of address 0
    share no variable unless linked is set, when the row of lane 0 also reads SHARED_A, so that
    address 1 waits for address 0 in the first iteration as well.
    """
    rng = codes.rng_for(definition["seeds"]["code"])
    first_rows = definition.get("first_rows", 4)
    require(first_rows <= lanes and lanes == 8, "the layout needs the small build's 8 lanes and banks")
    plane_of, bank_of, rows = [], [], []

    def column(plane, bank):
        plane_of.append(plane)
        bank_of.append(bank)
        return len(plane_of) - 1

    shared_a, shared_b = column(0, 0), column(0, 1)

    # Address 0: one row a lane, planes 0 to 2, bank of the lane
    for lane in range(first_rows):
        rows.append([shared_a if lane == 0 and definition.get("linked", False) else column(0, lane)]
                    + [column(plane, lane) for plane in (1, 2)])

    # Addresses 1 to 4: plane 0 holds four edges a row, planes 1 to 4 one edge a row
    group = [[] for _ in range(lanes)]
    for lane in range(lanes):
        group[lane].append(shared_a if lane < lanes // 2 else shared_b)
    while True:
        ends = [lane for lane in range(lanes) for _ in range(3)]
        order = rng.permutation(len(ends))
        pairs = [(ends[order[2 * k]], ends[order[2 * k + 1]]) for k in range(len(ends) // 2)]
        if all(a != b for a, b in pairs) and len(set(map(frozenset, pairs))) == len(pairs):
            break
    for index, (a, b) in enumerate(pairs):
        variable = column(0, 2 + index // 2)
        group[a].append(variable)
        group[b].append(variable)
    for plane in range(1, 5):
        order = rng.permutation(lanes)
        for bank in range(lanes // 2):
            variable = column(plane, bank)
            group[order[2 * bank]].append(variable)
            group[order[2 * bank + 1]].append(variable)
    first_group = list(range(len(rows)))
    rows += group
    h = np.zeros((len(rows), len(plane_of)), dtype=np.uint8)
    for index, support in enumerate(rows):
        h[index, support] = 1
    groups = [first_group, list(range(len(first_group), len(rows)))]
    layout = {"groups": groups, "layers": [1, 1], "plane_hint": np.array(plane_of), "bank_hint": np.array(bank_of)}
    return h, layout, (shared_a, shared_b)


def split_section_layout(definition, lanes):
    """Four one-group layers over five addresses: rows at 0, at 1, at 2 and 3, and at 4.

    The row of lane 0 at address 0 shares LINK with a row at address 1, so address 1 waits for
    address 0 in every iteration. Two rows of addresses 2 and 3 share LAST, which puts one
    reader at address 3 whatever the packing, and a row at address 4 reads it too, so address 4
    waits for the write of address 3. The end of an iteration then reaches the checker late,
    while address 0 of the next, which shares nothing with addresses 2 to 4, does not hold.
    """
    rng = codes.rng_for(definition["seeds"]["code"])
    first_rows = definition.get("first_rows", 4)
    require(first_rows <= lanes and lanes == 8, "the layout needs the small build's 8 lanes and banks")
    plane_of, bank_of = [], []

    def column(plane, bank):
        plane_of.append(plane)
        bank_of.append(bank)
        return len(plane_of) - 1

    link, last = column(0, 0), column(5, 0)

    # Address 0: one row a lane, planes 0 to 2, bank of the lane
    first = [[link if lane == 0 else column(0, lane)] + [column(plane, lane) for plane in (1, 2)]
             for lane in range(first_rows)]

    # Addresses 1 to 4: plane 3 joins 1 to 2 and 3, plane 6 joins 1 to 4, plane 7 joins 2 and 3 to 4
    second = [[link] if lane == 0 else [] for lane in range(lanes)]
    third = [[last] if lane < 2 else [] for lane in range(lanes)]
    fourth = [[last] if lane == 0 else [] for lane in range(lanes)]
    for plane, readers in ((3, (second, third)), (6, (second, fourth)), (7, (third, fourth))):
        orders = [rng.permutation(lanes) for _ in readers]
        for bank in range(lanes):
            variable = column(plane, bank)
            for rows, order in zip(readers, orders):
                rows[order[bank]].append(variable)

    # Plane 4 of addresses 2 and 3: a ring over the lanes, two edges a row
    order = rng.permutation(lanes)
    for bank in range(lanes):
        variable = column(4, bank)
        third[order[bank]].append(variable)
        third[order[(bank + 1) % lanes]].append(variable)

    rows, groups = [], []
    for members in (first, second, third, fourth):
        groups.append(list(range(len(rows), len(rows) + len(members))))
        rows += members
    h = np.zeros((len(rows), len(plane_of)), dtype=np.uint8)
    for index, support in enumerate(rows):
        h[index, support] = 1
    layout = {"groups": groups, "layers": [1, 1, 1, 1], "plane_hint": np.array(plane_of),
              "bank_hint": np.array(bank_of)}
    return h, layout, (link, last)


def boundary_section_layout(definition, lanes):
    """One layer over six addresses: three one-segment groups that share variables, then three segments.

    The rows at addresses 0, 1 and 2 form one small loopy code, each pair of groups joined on two
    planes, so their decisions can still change after a few iterations. The last group reads
    LAST in three lanes, which puts a reader in each of its segments whatever the packing, so
    address 3 waits for the write of address 5 of the iteration before. Addresses 0 to 2 share
    nothing with addresses 3 to 5.
    """
    rng = codes.rng_for(definition["seeds"]["code"])
    first_rows, last_rows = definition.get("first_rows", 4), definition.get("last_rows", 4)
    require(max(first_rows, last_rows) <= lanes and lanes == 8, "the layout needs the small build's 8 lanes")
    plane_of, bank_of = [], []

    def column(plane, bank):
        plane_of.append(plane)
        bank_of.append(bank)
        return len(plane_of) - 1

    # Addresses 0 to 2: every pair of groups joined on two planes, bank of the lane in the first
    small = [[[] for _ in range(first_rows)] for _ in range(3)]
    for first, second, planes in ((0, 1, (0, 1)), (1, 2, (2, 3)), (0, 2, (4, 5))):
        for plane in planes:
            order = rng.permutation(first_rows)
            for lane in range(first_rows):
                variable = column(plane, lane)
                small[first][lane].append(variable)
                small[second][order[lane]].append(variable)

    # Addresses 3 to 5: LAST in lanes 0 to 2, a ring and one own variable a lane on plane 7
    last = column(6, 0)
    tail = [[last] if lane < 3 else [] for lane in range(last_rows)]
    for bank in range(last_rows):
        variable = column(7, bank)
        tail[bank].append(variable)
        tail[(bank + 1) % last_rows].append(variable)
    for lane in range(last_rows):
        tail[lane].append(column(7, last_rows + lane))

    rows, groups = [], []
    for members in small + [tail]:
        groups.append(list(range(len(rows), len(rows) + len(members))))
        rows += members
    h = np.zeros((len(rows), len(plane_of)), dtype=np.uint8)
    for index, support in enumerate(rows):
        h[index, support] = 1
    layout = {"groups": groups, "layers": [4], "plane_hint": np.array(plane_of), "bank_hint": np.array(bank_of)}
    return h, layout, (last,)


SHORT_LAYOUTS = {
    "group": (short_section_layout, [1, 4], [(0, 0), (1, 4)]),
    "split": (split_section_layout, [1, 1, 2, 1], [(0, 0), (1, 1), (2, 3), (4, 4)]),
    "boundary": (boundary_section_layout, [1, 1, 1, 3], [(0, 5)]),
}


def short_section_window(definition, lanes):
    """Code, one-round window and compile options of the layout."""
    h, layout, shared = SHORT_LAYOUTS[definition.get("layout", "group")][0](definition, lanes)
    code = codes.explicit_code(h, "short_section")
    window = noise.build_window(h, code.lz, 1, 1, definition["p"], definition["p"], measurement=False)
    return code, window, layout, shared


def short_section_samples(definition, code, first_rows, shows=None):
    """Jobs of one-round windows, each with random errors off address 0 and at most one error on it.

    With shows, the share of windows that the definition names as targeted is drawn again from
    a named seed until shows(syndrome) holds.
    """
    rng = codes.rng_for(definition["seeds"]["noise"])
    windows = definition["windows"]
    first_columns = [column for row in range(first_rows) for column in np.nonzero(code.hz[row])[0]]
    no_measurement = np.zeros((1, code.hz.shape[0]), dtype=np.uint8)

    def draw(source):
        data = (source.random((1, code.n)) < definition["p"]).astype(np.uint8)
        data[:, first_columns] = 0
        if first_columns and source.random() < definition.get("first_error_share", 0.5):
            data[0, first_columns[int(source.integers(len(first_columns)))]] = 1
        return data

    def targeted(source):
        data = draw(source)
        syndrome = noise.detectors_of(code.hz, code.lz, data, no_measurement).rounds[0]
        return data if shows(syndrome) else None

    samples = []
    for job in range(definition.get("jobs", 2)):
        rows = []
        for index in range(windows):
            if shows is not None and rng.random() < definition.get("targeted_share", 0):
                name = "%s/job%d/window%d" % (definition["seeds"]["noise"], job, index)
                rows.append(search(name, targeted, limit=definition.get("search_limit", 2000)))
            else:
                rows.append(draw(rng))
        samples.append(noise.detectors_of(code.hz, code.lz, np.vstack(rows),
                                          np.repeat(no_measurement, windows, axis=0)))
    return samples


def row_groups(context):
    """Iteration group of every row of the model, in the model's row order."""
    build = context.build
    groups = []
    for index, (start, _) in enumerate(group_spans(context)):
        base = lbp.HEADER_WORDS + start * build.segment_words + 1
        for lane in range(build.lanes):
            if (context.words[base + 2 * lane + 1] >> 47) & 1:
                groups.append(index)
    return np.array(groups, dtype=np.int64)


def group_failures(context, settings, syndrome, cap):
    """For every iteration of the first leg, whether a row of each group fails its check.

    syndrome holds the window's bit of every check; the run stops at the first iteration that
    satisfies every row, or at the cap.
    """
    rows = context.iteration
    bits = np.asarray(syndrome)[rows.check][None, :]
    arithmetic = lbp.FixedArithmetic(settings)
    posterior = arithmetic.start(context.priors)[None, :].copy()
    message = np.zeros((1,) + rows.edges.shape, dtype=arithmetic.dtype)
    groups = row_groups(context)
    require(groups.size == rows.count, "the model holds %d rows, the table %d" % (rows.count, groups.size))
    fails = []
    for _ in range(cap):
        parity = lbp.row_parity(rows, bits, posterior < 0)[0].astype(bool)
        fails.append([bool(parity[groups == g].any()) for g in range(groups.max() + 1)])
        if not parity.any():
            break
        _, _, posterior, message = lbp.layered_iteration(rows, bits, posterior, message, arithmetic)
    return fails


def early_go_events(compiled, fails, cap):
    """Early starts of the control model, each with the next end's TF cycles against the checker."""
    report = iteration_control(compiled, fails, cap)
    events = []
    for iteration, entry in enumerate(report[:-1]):
        if entry["early"]:
            following = report[iteration + 1]
            events.append(dict(iteration=iteration, next_enter=following["enter"], next_leave=following["leave"],
                               checker=entry["checker"], next_early=following["early"],
                               next_fails=any(fails[iteration + 1]), next_below_cap=iteration + 2 < cap))
    return report, events


def family_layered_short_section(case, definition):
    """An iteration section of five addresses in which a row of address 0 fails while address 1 holds.

    The hold at address 1 keeps the end of the iteration at TF until the failed row has reached
    the syndrome checker, so the next iteration starts early and its end reaches TF before the
    end of the iteration before has passed the checker. Every record is checked against the
    model, so a converged flag or an iteration count taken from the wrong end fails the case.
    """
    kind = definition.get("layout", "group")
    _, segments, layer_spans_expected = SHORT_LAYOUTS[kind]
    code, window, layout, shared = short_section_window(definition, case.build.lanes)
    compiled = compile_for(case, window, definition["seeds"]["compile"], **layout)
    require(compiled.group_segments == segments, "the iteration section is %d addresses in groups of %s"
            % (compiled.l_it, compiled.group_segments))
    context = standard_start(case, "main", compiled.words)
    spans = check_model_layers(context)
    require(spans == layer_spans_expected, "the layers are %s" % spans)
    ids = compiled.column_ids

    def readers(column):
        return [address for address in range(compiled.l_it) if ids[column] in address_variables(context, address)]

    first_rows = len(layout["groups"][0])
    if kind == "group":
        for column in shared:
            require(readers(column)[-4:] == [1, 2, 3, 4], "variable %d is read at %s" % (column, readers(column)))
        linked = definition.get("linked", False)
        later = set().union(*[address_variables(context, address) for address in range(1, 5)])
        require(bool(address_variables(context, 0) & later) == linked,
                "address 0 %s a variable with the second layer" % ("shares no" if linked else "shares"))
        case.comment("iteration section of 5 addresses: %d rows at address 0%s, one group of 4 segments at 1 to 4"
                     % (first_rows, ", one linked to addresses 1 to 4" if linked else " that share no variable"))
    elif kind == "boundary":
        require(readers(shared[0]) == [3, 4, 5], "LAST is read at %s" % readers(shared[0]))
        head = set().union(*[address_variables(context, address) for address in range(3)])
        tail = set().union(*[address_variables(context, address) for address in range(3, 6)])
        require(not head & tail, "addresses 0 to 2 share a variable with addresses 3 to 5")
        case.comment("iteration section of 6 addresses in one layer: three groups of %d rows at 0, 1 and 2 "
                     "that share variables, then one group of 3 segments that reads LAST in each segment"
                     % first_rows)
    else:
        link, last = shared
        require(readers(link) == [0, 1] and readers(last) == [2, 3, 4],
                "LINK is read at %s and LAST at %s" % (readers(link), readers(last)))
        later = set().union(*[address_variables(context, address) for address in range(2, 5)])
        require(not address_variables(context, 0) & later, "address 0 shares a variable with addresses 2 to 4")
        case.comment("iteration section of 5 addresses in four layers: %d rows at 0, one linked to address 1, "
                     "then addresses 2 and 3, then address 4 reading a variable of address 3" % first_rows)

    settings = layered_settings(definition)
    latched = settings.latched()
    require(latched.legs == 1, "the control model follows the first leg only")
    cap = latched.caps[0]

    def events_of(syndrome):
        return early_go_events(compiled, group_failures(context, latched, syndrome, cap), cap)

    def tight(event):
        if kind == "boundary":
            return event["next_leave"] == event["checker"]
        return kind == "group" or event["next_enter"] <= event["checker"]

    def shows(syndrome):
        return any(not event["next_early"] and event["next_fails"] and event["next_below_cap"] and tight(event)
                   for event in events_of(syndrome)[1])

    samples = short_section_samples(definition, code, 0 if kind == "boundary" else first_rows, shows)
    outcomes = one_run(case, definition, code, window, compiled, context, samples, settings,
                       definition.get("dump", True))

    # Early starts and the end markers in flight, window by window
    early = entered = left = same = stale = below_cap = tight_waits = converging = 0
    for outcome in outcomes:
        for record in outcome.records:
            report, events = events_of(record.syndrome)
            require(len(report) == record.iterations, "the control model runs %d iterations, the model %d"
                    % (len(report), record.iterations))
            early += len(events)
            entered += sum(event["next_enter"] <= event["checker"] for event in events)
            left += sum(event["next_leave"] < event["checker"] for event in events)
            same += sum(event["next_leave"] == event["checker"] for event in events)
            waits = [event for event in events if not event["next_early"] and event["next_fails"]]
            stale += len(waits)
            below_cap += sum(event["next_below_cap"] for event in waits)
            tight_waits += sum(event["next_below_cap"] and tight(event) for event in waits)
            converging += sum(not event["next_fails"] and event["next_enter"] <= event["checker"] for event in events)
    records = [record for outcome in outcomes for record in outcome.records]
    case.comment("%d early starts; the next end reaches TF by the cycle in which the end before reaches the "
                 "checker in %d, leaves TF before that cycle in %d and in it in %d; %d are followed by a wait "
                 "on an iteration that fails, %d of them below the cap; %d reach TF early in an iteration "
                 "that converges" % (early, entered, left, same, stale, below_cap, converging))
    require(definition.get("linked", False) or entered > 0,
            "no end reaches TF before the end of the iteration before has passed the checker")
    require(stale > 0, "no early start is followed by a wait on an iteration that fails")
    require(not definition.get("targeted_share") or below_cap > 0,
            "no early start is followed by a wait below the cap on an iteration that fails")
    require(kind != "split" or converging > 0,
            "no end reaches TF early in an iteration that converges after an early start")
    require(kind != "boundary" or tight_waits > 0,
            "no end leaves TF as the end before reaches the checker, followed by a wait below the cap on an "
            "iteration that fails")
    require(any(not record.converged and record.iterations == latched.caps[0] for record in records),
            "no window runs to its cap")
    require(any(record.converged for record in records), "no window converges")


def padded_address_layout():
    """Six addresses in one layer whose address 2 holds no valid slot in any lane.

    Address 0 holds two rows and address 1 one row. The group at addresses 2 to 5 has three rows
    that all start one address late, so every lane of address 2 is padding. Its variables share
    nothing with addresses 0 and 1. Returns the matrix, the rows and slots of every group, and the
    bank and entry of every column.
    """
    names = ["v0", "v7", "v11", "v6", "v10", "v12", "v13", "v8", "v14"]
    place = {"v0": (0, 0), "v7": (1, 0), "v11": (2, 0), "v6": (0, 1), "v10": (1, 1), "v12": (0, 2),
             "v13": (1, 2), "v8": (0, 3), "v14": (1, 3)}
    column = {name: index for index, name in enumerate(names)}

    # Rows of every group as (address within the group, variable)
    groups = [
        [[(0, "v6"), (0, "v10")], [(0, "v12"), (0, "v13")]],
        [[(0, "v8"), (0, "v14")]],
        [[(1, "v0"), (2, "v7")], [(2, "v11"), (3, "v0")], [(3, "v7")]],
    ]
    rows, packed, members = [], [], []
    for group in groups:
        slots = np.full((max(t for row in group for t, _ in row) + 1, 8, 8), -1, dtype=np.int64)
        members.append(list(range(len(rows), len(rows) + len(group))))
        for lane, row in enumerate(group):
            for t, name in row:
                slots[t, lane, place[name][0]] = column[name]
            rows.append([column[name] for _, name in row])
        packed.append(slots)
    h = np.zeros((len(rows), len(names)), dtype=np.uint8)
    for index, support in enumerate(rows):
        h[index, support] = 1
    bank = np.array([place[name][1] for name in names])
    return h, members, packed, bank, np.zeros(len(names), dtype=np.int64), column


def family_layered_padded_address(case, definition):
    """A legal table with an address whose every lane is padding, decoded for several iterations.

    No posterior entry is read at that address, so the interlock never holds it, and its message
    store read of iteration i + 1 can pass HZ before its write of iteration i lands. An error on
    v6 in every second window keeps the rows of address 0 failing past the first iteration.
    """
    require(case.build.lanes == 8, "the layout needs the small build's 8 lanes")
    h, members, packed, bank, entry, column = padded_address_layout()
    code = codes.explicit_code(h, "padded_address")
    window = noise.build_window(h, code.lz, 1, 1, definition["p"], definition["p"], measurement=False)
    compiled = compiler.placed_table(case.build, window, members, packed, bank, entry, {len(members) - 1})
    require(compiled.group_segments == [1, 1, 4], "the groups are %s addresses long" % compiled.group_segments)
    context = standard_start(case, "main", compiled.words)
    require(check_model_layers(context) == [(0, 5)], "the table is not one layer over six addresses")
    require(not address_slots(context, 2), "address 2 holds a valid slot")
    require(all(address_slots(context, address) for address in (0, 1, 3, 4, 5)),
            "an address other than 2 holds no valid slot")
    timing = compiled.expected_holds(2)
    read, write = timing["hz_cycles"][compiled.l_it + 2], timing["wb_cycles"][2]
    require(read < write, "the read of address 2 in the second iteration does not pass the write of the first")
    case.comment("iteration section of 6 addresses in one layer: rows at 0 and 1, then one group of 3 rows "
                 "at 2 to 5 whose lanes are all padding at address 2; in the cycle model its read of the "
                 "second iteration passes HZ %d cycles before the write of the first lands" % (write - read))

    settings = layered_settings(definition)
    rng = codes.rng_for(definition["seeds"]["noise"])
    no_measurement = np.zeros((definition["windows"], code.hz.shape[0]), dtype=np.uint8)
    samples = []
    for _ in range(definition.get("jobs", 2)):
        data = (rng.random((definition["windows"], code.n)) < definition["p"]).astype(np.uint8)
        data[::2, column["v6"]] = 1
        samples.append(noise.detectors_of(code.hz, code.lz, data, no_measurement))
    outcomes = one_run(case, definition, code, window, compiled, context, samples, settings,
                       definition.get("dump", True))
    records = [record for outcome in outcomes for record in outcome.records]
    case.comment("iterations of the windows: %s" % [record.iterations for record in records])
    require(any(record.iterations >= 2 for record in records), "no window runs a second iteration")
    require(any(record.converged for record in records), "no window converges")


# ============================================================================
# Iteration control of a layered run
# ============================================================================

CHECKER_AFTER_HZ = 3


def iteration_control(compiled, group_fails, cap):
    """Cycle model of one layered run with the scheduler's end-of-iteration decision.

    Holds follow the interlock rule of the compiler's cycle model. A group's rows reach the
    syndrome checker two cycles after RX, and a result can steer the address at TF in that same
    cycle. When the end address of iteration i leaves TF, address 0 of i + 1 follows in the next
    cycle if a failed row of i reaches the checker by that cycle and i is below the cap.
    Otherwise issue waits, and address 0 of i + 1 is at TF in the cycle in which the end of i
    reaches the checker. This timing matches the iteration periods that the testbench prints. group_fails[i][g] tells whether a row of group g fails in iteration i (from
    0). Returns one dictionary for every iteration run: the cycles of its HZ read of address 0, of
    its end entering and leaving TF and reaching the checker, and whether the next iteration
    started early.
    """
    reads, group_last, layer_last = compiled.reads, compiled.group_last, compiled.layer_last
    length = len(reads)
    layer_of = np.zeros(length, dtype=np.int64)
    for address in range(1, length):
        layer_of[address] = layer_of[address - 1] + int(layer_last[address - 1])
    layers_per_iteration = int(layer_of[-1]) + 1
    group_of = np.cumsum([0] + [int(last) for last in group_last[:-1]])

    last_reader, open_layer, wb_cycle = {}, {}, {}
    group_open, last_out, results = [], -1, []
    report = [dict(start=None, enter=None, leave=None, checker=None, early=False) for _ in range(cap)]
    stages = [0] + [None] * compiler.TF_TO_HZ
    if length == 1:
        report[0]["enter"] = 0
    waiting, pending, cycle = None, False, 0

    def seen_fail(iteration, latest):
        return any(when <= latest and it == iteration and fail for when, it, fail in results)

    while any(stage is not None for stage in stages) or pending or waiting is not None:
        # HZ: the interlock
        segment = stages[-1]
        stall = False
        if segment is not None:
            address = segment % length
            layer = (segment // length) * layers_per_iteration + layer_of[address]
            for column in map(int, reads[address]):
                reader = last_reader.get(column)
                if open_layer.get(column) != layer and reader is not None and wb_cycle.get(reader, cycle) >= cycle:
                    stall = True
                    break
            if not stall:
                if address == 0:
                    report[segment // length]["start"] = cycle
                for column in map(int, reads[address]):
                    open_layer[column] = layer
                    last_reader[column] = segment
                group_open.append(segment)
                if group_last[address]:
                    for member in group_open:
                        last_out = max(cycle + compiler.HZ_TO_FN + 1, last_out + 1)
                        wb_cycle[member] = last_out + compiler.OUT_TO_WB
                    group_open = []
                    iteration = segment // length
                    results.append((cycle + CHECKER_AFTER_HZ, iteration,
                                    bool(group_fails[iteration][group_of[address]])))
                    if address == length - 1:
                        report[iteration]["checker"] = cycle + CHECKER_AFTER_HZ

        # A waiting run decides once the end of its iteration has been seen
        if waiting is not None and report[waiting]["checker"] is not None and report[waiting]["checker"] <= cycle + 1:
            pending = seen_fail(waiting, cycle + 1) and waiting + 1 < cap
            resumed = waiting + 1
            waiting = None

        # TF: the end address decides as it leaves
        if not stall:
            current = stages[0]
            following = None
            if current is not None and current % length == length - 1:
                iteration = current // length
                report[iteration]["leave"] = cycle
                if seen_fail(iteration, cycle + 1) and iteration + 1 < cap:
                    report[iteration]["early"] = True
                    following = current + 1
                else:
                    waiting = iteration
            elif current is not None:
                following = current + 1
            elif pending:
                following = resumed * length
                pending = False
            if following is not None and following % length == length - 1:
                report[following // length]["enter"] = cycle + 1
            stages = [following] + stages[:-1]
        cycle += 1
        if cycle > 1000 * length * cap:
            raise RuntimeError("iteration control model does not progress")
    return [entry for entry in report if entry["leave"] is not None]


FAMILIES = {
    "layered_shared": family_layered_shared,
    "layered_boundary": family_layered_boundary,
    "layered_one_group": family_layered_one_group,
    "layered_single": family_layered_single,
    "layered_flip": family_layered_flip,
    "layered_short_section": family_layered_short_section,
    "layered_padded_address": family_layered_padded_address,
}


# ============================================================================
# Tables of the cases, for the compile-length report
# ============================================================================


def case_tables(name, definition):
    """(label, window, seed name, compile options) of every table a layered case compiles."""
    family = definition["family"]
    lanes = lbp.BUILDS[definition.get("build", "small")].lanes
    if family == "layered_padded_address":
        return []
    if family == "layered_short_section":
        _, window, options, _ = short_section_window(definition, lanes)
        return [(name, window, definition["seeds"]["compile"], options)]
    code = make_code(definition)
    window = make_window(definition, code)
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
