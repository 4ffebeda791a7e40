#!/usr/bin/env python3
import argparse
import concurrent.futures
import contextlib
import json
import os
import shlex
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pf_accuracy  # noqa: E402

CLOCK_HZ = 425e6
LOCK_LIMIT = 1 << 16  # symbols of the context from its restart
CHANNEL = "--pilot-period 64 --linewidth-hz 1e5 --freq-offset-hz 5e6 --blocks 4000"
FORMATS = {
    # format: (generator options, SNR with errors to compare, SNR with margin)
    "qpsk": ("--format qpsk --level-adc 32", 11, 14),
    "16qam": ("--format 16qam --level-adc 20", 20, 24),
}
# Receiver settings per format and share. On one group the update period is
# 4 blocks, with both steps two lower than on eight groups, so that the taps
# follow 100 kHz SOP rotation, and 64 CMA periods, because 256 lost lock and
# slipped in the first DD periods of DP-QPSK. On eight groups DP-16-QAM takes
# mu_cma 8 with the half bit (1.5 * 2^-8), which locks the 50 ps, 100 kHz
# channel with the 48-block delay, and mu_dd 3, which gives that channel two
# to three times less BER after the warm-up than 1.5 * 2^-4. Every run uses the frequency estimate. The
# engine runs of dv/tests.mk use the same settings.
RECEIVER = {
    ("qpsk", 1): "--upd-log2 2 --mu-cma 2 --mu-dd 1 --cma-periods 64",
    ("qpsk", 8): "--upd-log2 4 --mu-cma 4 --mu-dd 3 --cma-periods 64",
    ("16qam", 1): "--upd-log2 2 --mu-cma 5 --mu-dd 2 --cma-periods 64",
    ("16qam", 8): "--upd-log2 4 --mu-cma 8 --mu-cma-half --mu-dd 3 --cma-periods 64",
}


def cases():
    for fmt in FORMATS:
        for groups in (1, 8):
            for dgd in (10, 50):
                for sop in (10e3, 100e3):
                    yield fmt, groups, dgd, sop


def options(fmt, groups, dgd, sop, snr, seed=1):
    generator = FORMATS[fmt][0]
    baud = CLOCK_HZ * 4 * groups
    channel = (f"{generator} {CHANNEL} --seed {seed} --baud {baud:g} --dgd-ps {dgd:g} --sop-rate-hz {sop:g} "
               f"--snr-db {snr:g}")
    return channel, f"--groups {groups} {RECEIVER[fmt, groups]}"


def lock_text(symbol):
    return "never" if symbol is None else str(symbol)


def ber_text(after):
    if not after or not after["bits"]:
        return "-"
    return f"{after['errors'] / after['bits']:.2e}"


def count_text(result, models):
    if result is None:
        return "-"
    return f"{'/'.join(str(result[model]['errors']) for model in models)} in {result.get('blocks', '-')}"


def run(name, argv, folder):
    log = os.path.join(folder, name + ".log")
    begin = time.time()
    with open(log, "w") as f, contextlib.redirect_stdout(f):
        try:
            status = pf_accuracy.main(argv)
        except Exception as error:  # a crash is a failed run, logged with the rest
            print(f"FAIL: {type(error).__name__}: {error}")
            status = 1
    try:
        with open(os.path.join(folder, name + ".accuracy.json")) as f:
            result = json.load(f)
    except (OSError, ValueError):
        result = None
    return status, result, log, time.time() - begin


def main(argv=None):
    p = argparse.ArgumentParser(description="DGD, SOP rotation and context size ranges on both models")
    p.add_argument("--driver", help="bit-exact model, the floating-point model alone without it")
    p.add_argument("--out", required=True, help="folder for vectors, logs and the summary")
    p.add_argument("--update-periods", type=int, default=6, choices=(6, 7))
    p.add_argument("--seeds", type=int, nargs="+", default=[1])
    p.add_argument("--cases", nargs="+", default=[], help="run only the cases whose name holds one of these")
    p.add_argument("--jobs", type=int, default=1)
    args = p.parse_args(argv)
    if args.driver and args.update_periods != 6:
        p.error("the bit-exact model takes UPDATE_PERIODS 6, so --update-periods 7 runs without --driver")
    models = ("float", "fixed") if args.driver else ("float",)
    os.makedirs(args.out, exist_ok=True)
    begin = time.time()

    # RUNS
    runs = []
    for fmt, groups, dgd, sop in cases():
        for seed in args.seeds:
            case = f"{fmt}-g{groups}-dgd{dgd}-sop{sop / 1e3:g}k" + (f"-seed{seed}" if args.seeds != [1] else "")
            if args.cases and not any(part in case for part in args.cases):
                continue
            # Only the run with errors to compare is held to the BER bound and may be
            # lengthened to reach the count. The run with margin is judged on lock.
            for kind, snr in (("compare", FORMATS[fmt][1]), ("margin", FORMATS[fmt][2])):
                name = f"{case}-{kind}"
                channel, receiver = options(fmt, groups, dgd, sop, snr, seed)
                driver = f"--driver {args.driver} " if args.driver else ""
                bound = "--no-ber-bound " if kind == "margin" else ""
                argv_run = shlex.split(f"{channel} {receiver} {driver}--update-periods {args.update_periods} "
                                       f"--label {name} --no-snr-bound {bound}--out {os.path.join(args.out, name)}")
                runs.append((case, kind, snr, name, channel, receiver, argv_run))
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        done = list(pool.map(run, [r[3] for r in runs], [r[6] for r in runs], [args.out] * len(runs)))

    # VERDICTS
    rows = []
    failed = []
    for case in dict.fromkeys(r[0] for r in runs):
        verdicts, locks, figures, lock_at, after, counts = {}, {}, {}, {}, {}, {}
        for (run_case, kind, snr, name, channel, receiver, _), (status, result, log, seconds) in zip(runs, done):
            if run_case != case:
                continue
            if result is None:
                verdicts[kind] = locks[kind] = False
                lock_at[kind] = {model: None for model in models}
                figures[kind] = f"{snr:g} dB: no result, see {log}"
                print(f"{name}: fail {figures[kind]}")
                continue
            lock_at[kind] = {model: result[model].get("lock_symbol") for model in models}
            after[kind] = {model: result[model].get("after_lock") for model in models}
            counts[kind] = {"blocks": result.get("blocks"), "ber_compared": result.get("ber_compared", False),
                            **{model: {"errors": result[model]["errors"], "bits": result[model]["bits"]}
                               for model in models}}
            in_time = all(at is not None and at <= LOCK_LIMIT for at in lock_at[kind].values())
            locks[kind] = in_time and not any("lock" in failure for failure in result["failures"])
            verdicts[kind] = status == 0
            figures[kind] = (f"{snr:g} dB: "
                             + ", ".join(f"{model} {result[model]['errors']}/{result[model]['bits']} "
                                         f"{result[model]['snr_db']:.2f} dB" for model in models)
                             + f" in {result.get('blocks')} blocks"
                             + f", lock at {'/'.join(lock_text(lock_at[kind][model]) for model in models)}, "
                             f"{'locked' if locks[kind] else 'late or lost'}, {seconds:.0f} s")
            print(f"{name}: {'pass' if verdicts[kind] else 'fail'} {figures[kind]}")
            if result["failures"]:
                print(f"  failures: {', '.join(result['failures'])}")
            print(f"  channel options: {channel}")
            print(f"  receiver options: {receiver}")
        # Lock must come within the limit and hold in both runs, and the compared BERs must agree.
        passed = all(locks.values()) and all(verdicts.values())
        rows.append({"case": case, "passed": passed, "verdicts": verdicts, "locked": locks, "lock_symbol": lock_at,
                     "after_lock": after, "counts": counts, "figures": figures})
        if not passed:
            failed.append(case)

    with open(os.path.join(args.out, "summary.json"), "w") as f:
        json.dump(rows, f, indent=2)
        f.write("\n")
    print(f"lock symbol ({'/'.join(models)}, limit {LOCK_LIMIT}), BER after lock, and errors after the warm-up "
          f"in the blocks run, D = {args.update_periods} x groups")
    for row in rows:
        cells = []
        for kind in ("compare", "margin"):
            at = row["lock_symbol"].get(kind, {})
            ber = row["after_lock"].get(kind, {})
            cells.append(f"{kind} {'/'.join(lock_text(at.get(model)) for model in models)} "
                         f"{'/'.join(ber_text(ber.get(model)) for model in models)} "
                         f"{count_text(row['counts'].get(kind), models)}")
        print(f"{row['case']:32s} {'PASS' if row['passed'] else 'FAIL'}  " + " | ".join(cells))
    print(f"{len(rows) - len(failed)} of {len(rows)} cases passed in {time.time() - begin:.0f} s")
    if failed:
        print("FAIL: " + " ".join(failed))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
