# ============================================================================
# accuracy.py : fixed-point against float64 logical failure counts
# ============================================================================

import argparse
import multiprocessing
import os
import sys
import time
from dataclasses import replace

import numpy as np

from dv.model import codes, compiler, noise
from dv.model import lbp_model as lbp
from dv.model.lbp_float import FloatArithmetic
from dv.model.lbp_model import FixedArithmetic, Settings, decode_window, memory_strengths, parse_image

RATIO = 1.15
ALLOWANCE = 3
REQUIRED_INSTANCES = 20000
DEFAULT_RATES = (0.01, 0.015, 0.02)
ORDERS = {"flooding": lbp.ORDER_FLOODING, "layered": lbp.ORDER_LAYERED}
ORDER_NAMES = {value: name for name, value in ORDERS.items()}

_SETUP = {}


# ============================================================================
# Setup shared with the workers
# ============================================================================


def setup(code_name, w, c, windows, settings, seed_name, orders):
    build = lbp.SMALL
    code = codes.named_code(code_name, seed_name + "/code")
    reference = noise.build_window(code.hz, code.lz, w, c, 0.004, 0.004)

    # One layer a row group
    compiled = compiler.compile_window(build, reference, seed_name + "/table", layers="groups")
    _SETUP.update(build=build, code=code, compiled=compiled, w=w, c=c, windows=windows, settings=settings,
                  seed_name=seed_name, orders=orders)


def tables_for(rate):
    """Context and float priors of the window at one error rate."""
    key = ("table", rate)
    if key not in _SETUP:
        build, code, compiled = _SETUP["build"], _SETUP["code"], _SETUP["compiled"]
        window = noise.build_window(code.hz, code.lz, _SETUP["w"], _SETUP["c"], rate, rate)
        context = parse_image(build, compiled.words).context
        context.priors[compiled.column_ids] = window.prior
        llr = np.zeros(build.vars)
        llr[compiled.column_ids] = window.llr
        obs_bits = ((context.obs_masks[:, None] >> np.arange(64, dtype=np.uint64)) & np.uint64(1)).astype(np.int64)
        _SETUP[key] = (window, context, llr, obs_bits)
    return _SETUP[key]


# ============================================================================
# One chunk of instances
# ============================================================================


def run_chunk(task):
    rate, chunk, count = task
    build = _SETUP["build"]
    code = _SETUP["code"]
    windows = _SETUP["windows"]
    settings = _SETUP["settings"].latched()
    window, context, llr, obs_bits = tables_for(rate)
    rng = codes.rng_for("%s/rate%g/chunk%d" % (_SETUP["seed_name"], rate, chunk))
    samples = [noise.sample_job(code.hz, code.lz, window, windows, rate, rate, rng) for _ in range(count)]
    rounds = np.stack([sample.rounds for sample in samples])
    truth = np.array([[(sample.observable >> bit) & 1 for bit in range(64)] for sample in samples])
    seeds = [int(rng.integers(0, 1 << 32)) for _ in range(count)]
    rows = context.iteration

    failures = {}
    for order in _SETUP["orders"]:
        for osd in (False, True):
            chosen = replace(settings, order=order, osd_enable=osd)
            for name, arithmetic, prior in (("fixed", FixedArithmetic(chosen), context.priors),
                                            ("float", FloatArithmetic(chosen), llr)):
                failures[order, osd, name] = decode_jobs(context, rows, prior, chosen, arithmetic, rounds, truth,
                                                         seeds, window, windows, obs_bits, build)
    return rate, count, failures


def osd_codes(results):
    """Windows of every OSD code over the decoded batches."""
    return np.bincount(np.concatenate([result.osd for result in results]), minlength=lbp.OSD_NOT_BETTER + 1)


def decode_jobs(context, rows, prior, settings, arithmetic, rounds, truth, seeds, window, windows, obs_bits,
                build):
    """(logical failures, windows of every OSD code) of a batch of jobs decoded window by window with folds."""
    count = rounds.shape[0]
    results = []
    fold = np.zeros((count, 1024), dtype=np.uint8)
    flips = np.zeros((count, 64), dtype=np.int64)
    for w in range(windows):
        raw = rounds[:, w * window.c:w * window.c + window.w].reshape(count, -1)
        syndrome = fold.copy()
        syndrome[:, :raw.shape[1]] ^= raw
        strengths = np.stack([memory_strengths(build, settings, seed, w) for seed in seeds])
        result = decode_window(rows, syndrome[:, rows.check], prior, settings, strengths, arithmetic)
        results.append(result)
        decision = result.decision
        last = w == windows - 1
        selected = decision if last else decision & context.commit[None, :]
        flips ^= (selected.astype(np.int64) @ obs_bits) & 1
        fold = np.zeros((count, 1024), dtype=np.uint8)
        if not last and context.fold.count:
            bits = decision[:, context.fold.edges] & context.fold.mask
            parity = (bits.sum(axis=2) & 1).astype(np.uint8)
            for index, check in enumerate(context.fold.check):
                fold[:, check] ^= parity[:, index]
    return int(np.sum(np.any(flips != truth, axis=1))), osd_codes(results)


# ============================================================================
# Command line
# ============================================================================


def main(argv=None):
    parser = argparse.ArgumentParser(description="Logical failures of the fixed-point model against float64")
    parser.add_argument("--instances", type=int, default=REQUIRED_INSTANCES, help="jobs per error rate")
    parser.add_argument("--small", action="store_true", help="300 jobs per rate, for CI")
    parser.add_argument("--rates", type=float, nargs="+", default=list(DEFAULT_RATES))
    parser.add_argument("--code", default="bb72")
    parser.add_argument("--w", type=int, default=6)
    parser.add_argument("--c", type=int, default=3)
    parser.add_argument("--windows", type=int, default=3, help="windows per job")
    parser.add_argument("--legs", type=int, default=1)
    parser.add_argument("--cap", type=int, default=16)
    parser.add_argument("--chunk", type=int, default=250)
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--seed", default="accuracy")
    parser.add_argument("--orders", nargs="+", choices=sorted(ORDERS), default=["flooding", "layered"])
    parser.add_argument("--radius", type=int, choices=(1, 2), default=2, help="post-processor radius")
    parser.add_argument("--cs-order", type=int, default=lbp.OSD_ORDER_MAX, help="OSD_CS_ORDER")
    parser.add_argument("--max-unsat", type=int, default=lbp.OSD_UNSAT_MAX, help="OSD_MAX_UNSAT")
    args = parser.parse_args(argv)

    instances = 300 if args.small else args.instances
    orders = [ORDERS[name] for name in args.orders]
    settings = Settings(legs=args.legs, caps=[args.cap] * lbp.MAX_LEGS, g_min=0, g_max=96 if args.legs > 1 else 0,
                        osd_radius=args.radius, osd_cs_order=args.cs_order, osd_max_unsat=args.max_unsat)
    start = time.time()
    setup(args.code, args.w, args.c, args.windows, settings, args.seed, orders)
    layers = len(_SETUP["compiled"].group_segments)
    print("code %s, window W=%d C=%d, %d windows a job, %d jobs a rate, LEGS=%d CAP=%d, A=%d B=%d"
          % (args.code, args.w, args.c, args.windows, instances, args.legs, args.cap, settings.norm_a,
             settings.norm_b))
    print("table L_IT=%d, %d row groups, layered order with one layer a row group"
          % (_SETUP["compiled"].l_it, layers))
    latched = settings.latched()
    print("post-processor radius %d, OSD_CS_ORDER %d, OSD_MAX_UNSAT %d"
          % (latched.osd_radius, latched.osd_cs_order, latched.osd_max_unsat))

    tasks = []
    for rate in args.rates:
        for chunk, first in enumerate(range(0, instances, args.chunk)):
            tasks.append((rate, chunk, min(args.chunk, instances - first)))
    jobs = {rate: 0 for rate in args.rates}
    totals = {(rate, order, osd, name): 0 for rate in args.rates for order in orders for osd in (False, True)
              for name in ("fixed", "float")}
    outcomes = {key: 0 for key in totals}
    with multiprocessing.get_context("fork").Pool(args.workers) as pool:
        for rate, count, failures in pool.imap_unordered(run_chunk, tasks):
            jobs[rate] += count
            for (order, osd, name), (value, codes_seen) in failures.items():
                totals[rate, order, osd, name] += value
                outcomes[rate, order, osd, name] += codes_seen

    # The rule is applied to BP alone and to BP with the post-processor
    verdict = True
    print("%-9s %-14s %-8s %9s %9s %9s %9s  %s" % ("order", "decoder", "p=q", "jobs", "fixed", "float", "limit",
                                                   "result"))
    for order in orders:
        for osd in (False, True):
            for rate in args.rates:
                fixed, real = totals[rate, order, osd, "fixed"], totals[rate, order, osd, "float"]
                limit = RATIO * real + ALLOWANCE
                ok = fixed <= limit
                verdict &= ok
                print("%-9s %-14s %-8g %9d %9d %9d %9.2f  %s" % (ORDER_NAMES[order], "BP+OSD" if osd else "BP",
                                                                 rate, jobs[rate], fixed, real, limit,
                                                                 "pass" if ok else "FAIL"))

    print("windows by OSD code (0 not run, 1 skipped, 2 inconsistent, 3 solved, 4 not better)")
    print("%-9s %-6s %-8s %9s %9s %9s %9s %9s" % ("order", "model", "p=q", "0", "1", "2", "3", "4"))
    for order in orders:
        for name in ("fixed", "float"):
            for rate in args.rates:
                print("%-9s %-6s %-8g %9d %9d %9d %9d %9d" % ((ORDER_NAMES[order], name, rate)
                                                              + tuple(outcomes[rate, order, True, name])))
    if instances < REQUIRED_INSTANCES:
        print("note: %d jobs a rate is below the %d of the accuracy target, so this run is not the target's "
              "measurement" % (instances, REQUIRED_INSTANCES))
    print("accuracy %s in %.0f s" % ("PASSED" if verdict else "FAILED", time.time() - start))
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
