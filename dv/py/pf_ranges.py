#!/usr/bin/env python3
import argparse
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
CHANNEL = "--pilot-period 64 --linewidth-hz 1e5 --freq-offset-hz 5e6 --blocks 4000 --seed 1"
FORMATS = {
    # format: (generator options, SNR with errors to compare, SNR with margin)
    "qpsk": ("--format qpsk --level-adc 32", 11, 14),
    "16qam": ("--format 16qam --level-adc 20", 20, 24),
}
# Receiver settings per format and share. On one group the update period is
# 4 blocks, with both steps two lower and four times the CMA periods, so that
# the taps follow 100 kHz SOP rotation. On eight groups DP-16-QAM takes both
# steps with the half bit (1.5 * 2^-8 and 1.5 * 2^-4), because with the
# 96-block delay 2^-7 makes the CMA loop ring and 2^-8 leaves it short of the
# decision-directed hand-over. Every run uses the frequency estimate. The
# engine runs of dv/tests.mk use the same settings.
RECEIVER = {
    ("qpsk", 1): "--upd-log2 2 --mu-cma 2 --mu-dd 1 --cma-periods 256",
    ("qpsk", 8): "--upd-log2 4 --mu-cma 4 --mu-dd 3 --cma-periods 64",
    ("16qam", 1): "--upd-log2 2 --mu-cma 5 --mu-dd 2 --cma-periods 256",
    ("16qam", 8): "--upd-log2 4 --mu-cma 8 --mu-cma-half --mu-dd 4 --mu-dd-half --cma-periods 64",
}


def cases():
    for fmt in FORMATS:
        for groups in (1, 8):
            for dgd in (10, 50):
                for sop in (10e3, 100e3):
                    yield fmt, groups, dgd, sop


def options(fmt, groups, dgd, sop, snr):
    generator = FORMATS[fmt][0]
    baud = CLOCK_HZ * 4 * groups
    channel = (f"{generator} {CHANNEL} --baud {baud:g} --dgd-ps {dgd:g} --sop-rate-hz {sop:g} --snr-db {snr:g}")
    return channel, f"--groups {groups} {RECEIVER[fmt, groups]}"


def lock_text(symbol):
    return "never" if symbol is None else str(symbol)


def ber_text(after):
    if not after or not after["bits"]:
        return "-"
    return f"{after['errors'] / after['bits']:.2e}"


def run(name, argv, folder):
    log = os.path.join(folder, name + ".log")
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
    return status, result, log


def main(argv=None):
    p = argparse.ArgumentParser(description="DGD, SOP rotation and context size ranges on both models")
    p.add_argument("--driver", required=True)
    p.add_argument("--out", required=True, help="folder for vectors, logs and the summary")
    args = p.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    begin = time.time()

    rows = []
    failed = []
    for fmt, groups, dgd, sop in cases():
        case = f"{fmt}-g{groups}-dgd{dgd}-sop{sop / 1e3:g}k"
        verdicts, locks, figures, lock_at, after = {}, {}, {}, {}, {}
        for kind, snr in (("compare", FORMATS[fmt][1]), ("margin", FORMATS[fmt][2])):
            name = f"{case}-{kind}"
            channel, receiver = options(fmt, groups, dgd, sop, snr)
            argv_run = shlex.split(f"{channel} {receiver} --driver {args.driver} --label {name} "
                                   f"--no-snr-bound --out {os.path.join(args.out, name)}")
            started = time.time()
            status, result, log = run(name, argv_run, args.out)
            seconds = time.time() - started
            if result is None:
                verdicts[kind] = locks[kind] = False
                lock_at[kind] = {"float": None, "fixed": None}
                figures[kind] = f"{snr:g} dB: no result, see {log}"
                print(f"{name}: fail {figures[kind]}")
                continue
            fl, fx = result["float"], result["fixed"]
            lock_at[kind] = {model: result[model].get("lock_symbol") for model in ("float", "fixed")}
            after[kind] = {model: result[model].get("after_lock") for model in ("float", "fixed")}
            in_time = all(at is not None and at <= LOCK_LIMIT for at in lock_at[kind].values())
            locks[kind] = in_time and not any("lock" in failure for failure in result["failures"])
            verdicts[kind] = status == 0
            figures[kind] = (f"{snr:g} dB: float {fl['errors']}/{fl['bits']} {fl['snr_db']:.2f} dB, "
                             f"fixed {fx['errors']}/{fx['bits']} {fx['snr_db']:.2f} dB, "
                             f"lock at {lock_text(lock_at[kind]['float'])}/{lock_text(lock_at[kind]['fixed'])}, "
                             f"{'locked' if locks[kind] else 'late or lost'}, {seconds:.0f} s")
            print(f"{name}: {'pass' if verdicts[kind] else 'fail'} {figures[kind]}")
            print(f"  channel options: {channel}")
            print(f"  receiver options: {receiver}")
        # Lock must come within the limit and hold in both runs, and the BER must agree in at least one.
        passed = all(locks.values()) and any(verdicts.values())
        rows.append({"case": case, "passed": passed, "verdicts": verdicts, "locked": locks, "lock_symbol": lock_at,
                     "after_lock": after, "figures": figures})
        if not passed:
            failed.append(case)

    with open(os.path.join(args.out, "summary.json"), "w") as f:
        json.dump(rows, f, indent=2)
        f.write("\n")
    print(f"lock symbol (float/fixed, limit {LOCK_LIMIT}) and BER after lock, floating-point / bit-exact model")
    for row in rows:
        cells = []
        for kind in ("compare", "margin"):
            at = row["lock_symbol"].get(kind, {})
            ber = row["after_lock"].get(kind, {})
            cells.append(f"{kind} {lock_text(at.get('float'))}/{lock_text(at.get('fixed'))} "
                         f"{ber_text(ber.get('float'))}/{ber_text(ber.get('fixed'))}")
        print(f"{row['case']:24s} {'PASS' if row['passed'] else 'FAIL'}  " + " | ".join(cells))
    print(f"{len(rows) - len(failed)} of {len(rows)} cases passed in {time.time() - begin:.0f} s")
    if failed:
        print("FAIL: " + " ".join(failed))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
