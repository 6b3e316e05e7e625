# ============================================================================
# compiler.py : code table compiler and image writer
# ============================================================================

import argparse
import math
import time
from dataclasses import dataclass

import numpy as np
import scipy.sparse as sparse

from dv.model import codes, noise
from dv.model.lbp_model import (BUILDS, DESC_FIRST, DESC_LAST, DESC_LAYER, TABLE_MAGIC,
                                TABLE_VERSION, crc32_words, image_length, physical_id, sweep_position_ids)

PLANES = 8
SLOTS = 8


@dataclass
class Compiled:
    build: object
    words: list
    column_ids: np.ndarray
    l_it: int
    l_cm: int
    group_segments: list
    commit_segments: list
    padding_groups: int = 0
    row_segments: object = None

    def inverse(self):
        """Column of every physical ID, -1 where the ID is unused."""
        table = np.full(self.build.vars, -1, dtype=np.int64)
        table[self.column_ids] = np.arange(self.column_ids.size)
        return table


# ============================================================================
# Plane assignment
# ============================================================================


def assign_planes(row_columns, columns, capacity, rng, budget=20000, hint=None):
    """Plane of every column, keeping each row near ceil(weight / 8) per plane."""
    rows = len(row_columns)
    row_index = np.repeat(np.arange(rows), [len(members) for members in row_columns])
    column_index = np.concatenate([np.asarray(members, dtype=np.int64) for members in row_columns])
    incidence = sparse.csr_matrix((np.ones(row_index.size, dtype=np.int64), (row_index, column_index)),
                                  shape=(rows, columns))
    transpose = incidence.T.tocsr()
    column_rows = [transpose.indices[transpose.indptr[c]:transpose.indptr[c + 1]] for c in range(columns)]
    target = np.array([max(1, math.ceil(len(members) / PLANES)) for members in row_columns])
    count = np.zeros((rows, PLANES), dtype=np.int64)
    plane = np.full(columns, -1, dtype=np.int64)
    load = np.zeros(PLANES, dtype=np.int64)

    # Greedy, most connected columns first
    degree = np.diff(transpose.indptr)
    if hint is not None:
        plane[:] = hint
        load[:] = np.bincount(plane, minlength=PLANES)
        for column in range(columns):
            count[column_rows[column], plane[column]] += 1
        if np.any(load > capacity):
            raise ValueError("plane hint exceeds a plane")
        budget = 0
    for column in np.lexsort((rng.random(columns), -degree)) if hint is None else []:
        members = column_rows[column]
        block = count[members]
        cost = (block >= target[members, None]).sum(axis=0)
        crowd = block.sum(axis=0)
        key = np.lexsort((rng.random(PLANES), load, crowd, cost))
        choices = [p for p in key if load[p] < capacity]
        if not choices:
            raise ValueError("the window has more columns than the build has variables")
        chosen = choices[0]
        plane[column] = chosen
        load[chosen] += 1
        count[members, chosen] += 1

    # Annealing on the sum of squared plane counts, by moves and swaps
    row_columns = [np.asarray(members, dtype=np.int64) for members in row_columns]
    spread = np.asarray(transpose @ count)

    def relocate(column, source, destination):
        for row in column_rows[column]:
            count[row, source] -= 1
            count[row, destination] += 1
            spread[row_columns[row], source] -= 1
            spread[row_columns[row], destination] += 1
        plane[column] = destination
        load[source] -= 1
        load[destination] += 1

    def exact(moves):
        touched = np.unique(np.concatenate([column_rows[column] for column, _, _ in moves]))
        position = {row: index for index, row in enumerate(touched)}
        trial = count[touched].copy()
        before = (trial ** 2).sum()
        for column, source, destination in moves:
            for row in column_rows[column]:
                trial[position[row], source] -= 1
                trial[position[row], destination] += 1
        return (trial ** 2).sum() - before

    for iteration in range(budget):
        temperature = 0.5 * (1 - iteration / budget) + 0.05
        column = int(rng.integers(columns))
        source = int(plane[column])
        destination = int(rng.integers(PLANES - 1))
        destination += destination >= source
        delta = 2 * (spread[column, destination] - spread[column, source]) + 2 * degree[column]
        if load[destination] < capacity:
            if delta < 0 or rng.random() < math.exp(-delta / temperature):
                relocate(column, source, destination)
            continue
        pool = np.nonzero(plane == destination)[0]
        partner_delta = 2 * (spread[pool, source] - spread[pool, destination]) + 2 * degree[pool]
        partner = int(pool[np.argmin(partner_delta)])
        delta = exact([(column, source, destination), (partner, destination, source)])
        if delta < 0 or rng.random() < math.exp(-delta / temperature):
            relocate(column, source, destination)
            relocate(partner, destination, source)
    return plane, count


# ============================================================================
# Row groups
# ============================================================================


def make_groups(rows, row_columns, segments, lanes, rng):
    """Variable-disjoint groups of up to one row per lane, longest rows first."""
    order = sorted(rows, key=lambda row: (-segments[row], rng.random()))
    groups = []
    remaining = list(order)
    while remaining:
        group = [remaining[0]]
        used = set(row_columns[remaining[0]])
        rest = []
        for row in remaining[1:]:
            if len(group) < lanes and used.isdisjoint(row_columns[row]):
                group.append(row)
                used.update(row_columns[row])
            else:
                rest.append(row)
        groups.append(group)
        remaining = rest
    return groups


def repair_groups(groups, row_columns, segments, lanes):
    """Dissolve the smallest groups into the others by insertion or by one displacement."""
    groups = [list(group) for group in groups]
    needed = math.ceil(sum(len(group) for group in groups) / lanes)
    progress = True
    while progress and len(groups) > needed:
        progress = False
        for victim in sorted(range(len(groups)), key=lambda g: len(groups[g])):
            trial = [list(group) for group in groups]
            owner = [{column: row for row in group for column in row_columns[row]} for group in trial]
            limit = [max(segments[row] for row in group) for group in trial]

            def insert(row, banned):
                for g, group in enumerate(trial):
                    if g in banned or len(group) >= lanes or segments[row] > limit[g]:
                        continue
                    if all(column not in owner[g] for column in row_columns[row]):
                        group.append(row)
                        owner[g].update({column: row for column in row_columns[row]})
                        return True
                return False

            def displace(row):
                for g, group in enumerate(trial):
                    if g == victim or segments[row] > limit[g]:
                        continue
                    hit = {owner[g][column] for column in row_columns[row] if column in owner[g]}
                    if len(hit) != 1:
                        continue
                    other = hit.pop()
                    group.remove(other)
                    for column in row_columns[other]:
                        del owner[g][column]
                    if insert(other, {g, victim}):
                        group.append(row)
                        owner[g].update({column: row for column in row_columns[row]})
                        return True
                    group.append(other)
                    owner[g].update({column: other for column in row_columns[other]})
                return False

            if all(insert(row, {victim}) or displace(row) for row in list(trial[victim])):
                del trial[victim]
                groups = trial
                progress = True
                break
    return groups


def spread_groups(groups, row_columns, rng, lookback=8):
    """Order groups so that groups sharing a variable sit far apart."""
    variables = [set().union(*[set(row_columns[row]) for row in group]) for group in groups]
    remaining = list(range(len(groups)))
    rng.shuffle(remaining)
    order = [remaining.pop(0)]
    while remaining:
        best = None
        for candidate in remaining:
            penalty = 0
            for distance, placed in enumerate(reversed(order[-lookback:])):
                shared = len(variables[candidate] & variables[placed])
                penalty += shared * (lookback - distance)
            if best is None or penalty < best[0]:
                best = (penalty, candidate)
        order.append(best[1])
        remaining.remove(best[1])
    return [groups[index] for index in order]


# ============================================================================
# Bank assignment
# ============================================================================


def assign_banks(plane_columns, column_groups, group_limit, banks, entries, rng, budget=60000, patience=4000):
    """Banks for the columns of one plane so that no group loads a bank past its segments."""
    local_groups = sorted({g for column in plane_columns for g in column_groups[column]})
    slot = {g: index for index, g in enumerate(local_groups)}
    limit = np.array([group_limit[g] for g in local_groups], dtype=np.int64)
    load = np.zeros((len(local_groups), banks), dtype=np.int64)
    fill = np.zeros(banks, dtype=np.int64)
    bank = {}
    members = {column: [slot[g] for g in column_groups[column]] for column in plane_columns}

    order = sorted(plane_columns, key=lambda column: (-len(members[column]), rng.random()))
    for column in order:
        best = None
        for candidate in rng.permutation(banks):
            if fill[candidate] >= entries:
                continue
            over = sum(max(0, load[g, candidate] + 1 - limit[g]) for g in members[column])
            crowd = sum(load[g, candidate] for g in members[column])
            key = (over, crowd, fill[candidate])
            if best is None or key < best[0]:
                best = (key, candidate)
        chosen = best[1]
        bank[column] = chosen
        fill[chosen] += 1
        for g in members[column]:
            load[g, chosen] += 1

    by_bank = [[] for _ in range(banks)]
    for column, value in bank.items():
        by_bank[value].append(column)

    def change(column, source, destination):
        delta = 0
        for g in members[column]:
            delta += max(0, load[g, source] - 1 - limit[g]) - max(0, load[g, source] - limit[g])
            delta += max(0, load[g, destination] + 1 - limit[g]) - max(0, load[g, destination] - limit[g])
        return delta

    def apply(column, source, destination):
        for g in members[column]:
            load[g, source] -= 1
            load[g, destination] += 1
        bank[column] = destination
        by_bank[source].remove(column)
        by_bank[destination].append(column)
        fill[source] -= 1
        fill[destination] += 1

    total = int(np.maximum(load - limit[:, None], 0).sum())
    best, stale = total, 0
    for _ in range(budget):
        if total == 0 or stale > patience:
            break
        violated = np.argwhere(load > limit[:, None])
        g, source = violated[rng.integers(len(violated))]
        group = local_groups[g]
        candidates = [column for column in by_bank[source] if group in column_groups[column]]
        column = candidates[rng.integers(len(candidates))]
        destination = int(rng.integers(banks - 1))
        destination += destination >= source
        stale += 1
        if fill[destination] < entries and rng.random() < 0.5:
            delta = change(column, source, destination)
            if delta < 0 or (delta == 0 and rng.random() < 0.3):
                apply(column, source, destination)
                total += delta
        elif by_bank[destination]:
            partner = by_bank[destination][rng.integers(len(by_bank[destination]))]
            delta = change(column, source, destination)
            apply(column, source, destination)
            delta += change(partner, destination, source)
            apply(partner, destination, source)
            if delta > 0 or (delta == 0 and rng.random() >= 0.3):
                apply(partner, source, destination)
                apply(column, destination, source)
            else:
                total += delta
        if total < best:
            best, stale = total, 0
    excess = {local_groups[g]: int(load[g].max()) for g in range(len(local_groups))
              if load[g].max() > limit[g]}
    return bank, excess


# ============================================================================
# Segment packing
# ============================================================================


def color_edges(edges, colors):
    """König colouring of a bipartite multigraph (lane, bank) with max degree <= colors."""
    at = {}
    assigned = [None] * len(edges)

    def ends(index):
        lane, bank = edges[index]
        return ("lane", lane), ("bank", bank)

    for index, (lane, bank) in enumerate(edges):
        left, right = ("lane", lane), ("bank", bank)
        at.setdefault(left, {})
        at.setdefault(right, {})
        free_left = next(c for c in range(colors) if c not in at[left])
        free_right = next(c for c in range(colors) if c not in at[right])
        if free_left in at[right]:
            path, node, color = [], right, free_left
            while color in at[node]:
                edge = at[node][color]
                path.append(edge)
                first, second = ends(edge)
                node = second if node == first else first
                color = free_right if color == free_left else free_left
            for edge in path:
                for end in ends(edge):
                    del at[end][assigned[edge]]
            for edge in path:
                assigned[edge] = free_right if assigned[edge] == free_left else free_left
                for end in ends(edge):
                    at[end][assigned[edge]] = edge
        assigned[index] = free_left
        at[left][free_left] = index
        at[right][free_left] = index
    return assigned


def pack_group(group, row_columns, plane, bank, segments, lanes):
    """slots[t][lane][plane] = column or -1 for the t-th address of the group."""
    slots = np.full((segments, lanes, PLANES), -1, dtype=np.int64)
    for p in range(PLANES):
        edges, columns = [], []
        for lane, row in enumerate(group):
            for column in row_columns[row]:
                if plane[column] == p:
                    edges.append((lane, bank[column]))
                    columns.append(column)
        if not edges:
            continue
        colors = color_edges(edges, segments)
        for (lane, _), column, color in zip(edges, columns, colors):
            assert slots[color, lane, p] < 0
            slots[color, lane, p] = column
    return slots


# ============================================================================
# Compiler
# ============================================================================


def compile_window(build, window, seed_name="table", groups=None, commit_groups=None, order_groups=True,
                   inject_conflict=False, attempts=2, plane_hint=None, plane_budget=20000, enforce_limits=True):
    """Compile a window into a table image for a build.

    groups, when given, fixes the iteration row groups and their order (lists of row indices).
    """
    rng = codes.rng_for("compile:" + seed_name)
    matrix = sparse.csr_matrix(window.h)
    columns = matrix.shape[1]
    iteration_rows = [sorted(matrix.indices[matrix.indptr[r]:matrix.indptr[r + 1]].tolist())
                      for r in range(matrix.shape[0])]
    if any(not row for row in iteration_rows):
        raise ValueError("every check needs at least one variable")
    if columns > build.vars or matrix.shape[0] > build.checks:
        raise ValueError("window exceeds the build")
    fold_rows = [list(cols) for cols, _ in window.fold_rows]
    fold_targets = [target for _, target in window.fold_rows]
    row_columns = iteration_rows + fold_rows
    row_check = list(range(len(iteration_rows))) + fold_targets
    first_fold = len(iteration_rows)

    best = None
    for attempt in range(attempts):
        result = _compile_once(build, window, rng, row_columns, row_check, first_fold, groups,
                               commit_groups, order_groups, plane_hint, plane_budget, enforce_limits)
        score = (result["padding"], result["l_it"] + result["l_cm"])
        if best is None or score < best[0]:
            best = (score, result)
        if result["padding"] == 0:
            break
    result = best[1]

    if inject_conflict:
        _inject_conflict(result, build)
    fits = result["l_it"] <= build.iter_addresses and result["l_it"] + result["l_cm"] <= build.total_addresses
    words = _image(build, window, result) if fits else []
    compiled = Compiled(build, words, result["ids"], result["l_it"], result["l_cm"], result["iteration_segments"],
                        result["commit_segments"], result["padding"])
    compiled.row_segments = result["row_segments"]
    return compiled


def _compile_once(build, window, rng, row_columns, row_check, first_fold, groups, commit_groups, order_groups,
                  plane_hint, plane_budget, enforce_limits):
    columns = window.columns
    plane, count = assign_planes(row_columns, columns, build.plane_size, rng, plane_budget, plane_hint)
    segments = np.maximum(count.max(axis=1), 1)

    iteration = list(range(first_fold))
    folds = list(range(first_fold, len(row_columns)))
    if groups is None:
        iteration_groups = make_groups(iteration, row_columns, segments, build.lanes, rng)
        iteration_groups = repair_groups(iteration_groups, row_columns, segments, build.lanes)
        if order_groups:
            iteration_groups = spread_groups(iteration_groups, row_columns, rng)
    else:
        iteration_groups = [list(group) for group in groups]
    if commit_groups is None:
        fold_groups = make_groups(folds, row_columns, segments, build.lanes, rng)
    else:
        fold_groups = [[first_fold + row for row in group] for group in commit_groups]
    all_groups = iteration_groups + fold_groups
    for group in all_groups:
        assert len(group) <= build.lanes
        used = [column for row in group for column in row_columns[row]]
        if len(used) != len(set(used)):
            raise ValueError("rows of one group share a variable")
    limit = [int(max(segments[row] for row in group)) for group in all_groups]

    # Banks, with padding segments where the balance cannot be met
    column_groups = [[] for _ in range(columns)]
    for g, group in enumerate(all_groups):
        for row in group:
            for column in row_columns[row]:
                column_groups[column].append(g)
    bank = np.zeros(columns, dtype=np.int64)
    padded = set()
    for p in range(PLANES):
        plane_columns = np.nonzero(plane == p)[0].tolist()
        if not plane_columns:
            continue
        chosen, excess = assign_banks(plane_columns, column_groups, limit, build.banks, build.entries, rng)
        for column, value in chosen.items():
            bank[column] = value
        for g, needed in excess.items():
            if needed > limit[g]:
                padded.add(g)
                limit[g] = needed
    padding = len(padded)

    # Entries in column order inside each bank
    entry = np.zeros(columns, dtype=np.int64)
    used = {}
    for column in range(columns):
        key = (plane[column], bank[column])
        entry[column] = used.get(key, 0)
        used[key] = entry[column] + 1
    ids = physical_id(build, plane, bank, entry)

    packed = [pack_group(group, row_columns, plane, bank, limit[g], build.lanes)
              for g, group in enumerate(all_groups)]
    iteration_segments = limit[:len(iteration_groups)]
    commit_segments = limit[len(iteration_groups):]
    l_it = sum(iteration_segments)
    l_cm = sum(commit_segments)
    if enforce_limits and (l_it > build.iter_addresses or l_it + l_cm > build.total_addresses):
        raise ValueError("table needs %d + %d addresses" % (l_it, l_cm))
    return {"ids": ids, "plane": plane, "bank": bank, "entry": entry, "groups": all_groups,
            "iteration_groups": len(iteration_groups), "packed": packed, "limit": limit,
            "row_check": row_check, "l_it": l_it, "l_cm": l_cm, "padding": padding,
            "iteration_segments": iteration_segments, "commit_segments": commit_segments,
            "row_segments": segments[:first_fold]}


def _inject_conflict(result, build):
    """Point one slot at the bank of another lane's slot of the same plane."""
    for g in range(result["iteration_groups"]):
        slots = result["packed"][g]
        for t in range(slots.shape[0]):
            for p in range(PLANES):
                lanes = np.nonzero(slots[t, :, p] >= 0)[0]
                if lanes.size >= 2:
                    result["conflict"] = (g, t, p, int(lanes[0]), int(lanes[1]))
                    return
    raise ValueError("no address with two lanes on one plane")


def _image(build, window, result):
    words = [TABLE_MAGIC | TABLE_VERSION << 32 | build.lanes << 40,
             window.r_d | window.w << 16 | window.c << 24,
             result["l_it"] | result["l_cm"] << 16,
             image_length(build, result["l_it"], result["l_cm"]), 0, 0, 0, 0]
    words = [int(word) for word in words]
    ids = result["ids"]
    conflict = result.get("conflict")

    # Segments
    for g, group in enumerate(result["groups"]):
        slots = result["packed"][g]
        iteration = g < result["iteration_groups"]
        for t in range(slots.shape[0]):
            descriptor = (DESC_FIRST if t == 0 else 0) | (DESC_LAST if t == slots.shape[0] - 1 else 0)
            if iteration and t == slots.shape[0] - 1:
                descriptor |= DESC_LAYER
            words.append(descriptor)
            for lane in range(build.lanes):
                value = 0
                if lane < len(group):
                    value = 1 << 111 | (int(result["row_check"][group[lane]]) & 0x3FF) << 96
                    for p in range(PLANES):
                        column = slots[t, lane, p]
                        if column < 0:
                            continue
                        bank = int(result["bank"][column])
                        if conflict and conflict[:3] == (g, t, p) and lane == conflict[4]:
                            bank = int(result["bank"][slots[t, conflict[3], p]])
                        value |= (1 << 11 | bank << 4 | int(result["entry"][column])) << (12 * p)
                words.append(value & ((1 << 64) - 1))
                words.append(value >> 64)

    # Priors, observable masks and commit flags in sweep order
    prior = np.zeros(build.vars, dtype=np.int64)
    masks = np.zeros(build.vars, dtype=np.uint64)
    commit = np.zeros(build.vars, dtype=bool)
    prior[ids] = window.prior
    masks[ids] = window.obs_masks()
    commit[ids] = window.commit
    positions = sweep_position_ids(build)
    for step in range(build.steps):
        for j in range(8):
            word = 0
            for i in range(8):
                word |= (int(prior[positions[step, 8 * j + i]]) & 0xFF) << (8 * i)
            words.append(word)
    for step in range(build.steps):
        flags = 0
        for k in range(64):
            words.append(int(masks[positions[step, k]]))
            flags |= int(commit[positions[step, k]]) << k
        words.append(flags)

    words.append(crc32_words(words))
    assert len(words) == words[3]
    return words


# ============================================================================
# Compile reports
# ============================================================================


def compiled_lengths(build_name, code_name, seeds, seed_prefix="weight_limit"):
    """Addresses per iteration of random codes at the row and column weight limits."""
    build = BUILDS[build_name]
    rows = []
    for index in range(seeds):
        seed_name = "%s_%d" % (seed_prefix, index)
        code = codes.named_code(code_name, seed_name)
        window = noise.build_window(code.hz, code.lz, 1, 1, 0.01, 0.01, measurement=False)
        start = time.time()
        compiled = compile_window(build, window, seed_name, enforce_limits=False, attempts=1)
        weights = np.asarray(code.hz.sum(axis=1)).reshape(-1)
        ideal = np.ceil(weights / SLOTS).astype(int)
        groups = len(compiled.group_segments)
        rows.append({"seed": seed_name, "rows": window.rows, "columns": window.columns,
                     "wired": int(np.sum(compiled.row_segments > ideal)),
                     "groups": groups, "group_bound": math.ceil(window.rows / build.lanes),
                     "l_it": compiled.l_it, "bound": math.ceil(window.rows / build.lanes) * int(ideal.max()),
                     "fits": compiled.l_it <= build.iter_addresses, "padded_groups": compiled.padding_groups,
                     "seconds": time.time() - start})
    return rows


def main():
    parser = argparse.ArgumentParser(description="Compile-length report")
    parser.add_argument("--build", default="small", choices=sorted(BUILDS))
    parser.add_argument("--code", default=None)
    parser.add_argument("--seeds", type=int, default=3)
    args = parser.parse_args()
    code = args.code or ("sparse_192x512_w32" if args.build == "small" else "sparse_768x2048_w32")
    print("build %s, code %s, iteration section limit %d" % (args.build, code, BUILDS[args.build].iter_addresses))
    print("%-16s %5s %5s %12s %7s %6s %5s %6s %6s %5s" % ("seed", "rows", "cols", "rows>ceil/8", "groups", "bound",
                                                         "L_IT", "bound", "padded", "fits"))
    for row in compiled_lengths(args.build, code, args.seeds):
        print("%-16s %5d %5d %12d %7d %6d %5d %6d %6d %5s" % (
            row["seed"], row["rows"], row["columns"], row["wired"], row["groups"], row["group_bound"], row["l_it"],
            row["bound"], row["padded_groups"], "yes" if row["fits"] else "no"))


if __name__ == "__main__":
    main()
