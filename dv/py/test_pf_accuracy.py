#!/usr/bin/env python3
import contextlib
import io
import json
import os
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pf_accuracy  # noqa: E402

failures = []
passes = []


def check(name, condition):
    (passes if condition else failures).append(name)
    print(f"{'ok  ' if condition else 'FAIL'} {name}")


def counted(errors, bits=1_000_000):
    return {"errors": errors, "bits": bits, "ber": errors / bits}


# BER VERDICT
ok, text = pf_accuracy.ber_check(counted(27), counted(31))
check("27 against 31 errors is not compared", not ok and "27 errors" in text)
ok, _ = pf_accuracy.ber_check(counted(399), counted(399))
check("equal counts below 400 fail", not ok)
ok, _ = pf_accuracy.ber_check(counted(0), counted(0))
check("an error-free run fails", not ok)
ok, _ = pf_accuracy.ber_check(counted(400), counted(436))
check("400 against 436 errors passes", ok)
ok, _ = pf_accuracy.ber_check(counted(400), counted(448))
check("400 against 448 errors fails the bound", not ok)
ok, _ = pf_accuracy.ber_check(counted(5000), counted(4400))
check("5000 against 4400 errors fails the bound", not ok)

# RUN LENGTHS
longer = pf_accuracy.longer_blocks
check("124 errors over 2976 blocks runs 4 times as long", longer(4000, 4000, 1024, 124) == 16000)
check("252 errors over 2208 blocks runs twice as long", longer(4000, 4000, 1792, 252) == 8000)
check("no error goes to the cap", longer(4000, 4000, 1792, 0) == 32 * 4000)
check("a short projection goes to the cap", longer(4000, 4000, 1792, 2) == 32 * 4000)
check("a second step is longer than the first", longer(16000, 4000, 1024, 300) == 32000)
check("nothing beyond the cap", longer(32 * 4000, 4000, 1024, 100) is None)


# WHOLE RUNS
# The bit-exact model is replaced by the floating-point model's own output, so
# both counts are equal and only the count rule can fail the BER comparison.
def run(snr_db, blocks):
    cached = {}
    run_float, run_fixed = pf_accuracy.run_float, pf_accuracy.run_fixed

    def float_model(capture, settings, count):
        cached["output"] = run_float(capture, settings, count)
        return cached["output"]

    def fixed_model(args, prefix, settings):
        output, removed, locked, hard, _ = cached["output"]
        return output, removed, locked, hard, {"blocks": args.blocks, "lock": 1, "loss": 0, "slip": 0}

    pf_accuracy.run_float, pf_accuracy.run_fixed = float_model, fixed_model
    try:
        with tempfile.TemporaryDirectory() as folder:
            out = os.path.join(folder, "run")
            argv = ["--format", "qpsk", "--level-adc", "32", "--pilot-period", "64", "--blocks", str(blocks),
                    "--warmup", "64", "--groups", "1", "--upd-log2", "2", "--mu-cma", "2", "--mu-dd", "1",
                    "--cma-periods", "8", "--snr-db", str(snr_db), "--seed", "3", "--driver", "stub", "--out", out]
            with contextlib.redirect_stdout(io.StringIO()):
                status = pf_accuracy.main(argv)
            with open(out + ".accuracy.json") as f:
                return status, json.load(f)
    finally:
        pf_accuracy.run_float, pf_accuracy.run_fixed = run_float, run_fixed


status, result = run(8, 1024)
check(f"a run with {result['float']['errors']} errors compares as asked",
      status == 0 and result["ber_compared"] and result["blocks"] == 1024)

status, result = run(8, 256)
counts = [entry["errors"]["float"] for entry in result["attempts"]]
check(f"a short run is lengthened to {result['blocks']} blocks and compares ({counts} errors)",
      status == 0 and result["ber_compared"] and result["blocks"] > 256 and counts[0] < 400 <= counts[-1])

status, result = run(30, 128)
check(f"an error-free run fails at the cap of {result['blocks']} blocks",
      status == 1 and not result["ber_compared"] and result["blocks"] == 32 * 128
      and result["float"]["errors"] < 400 and any("below 400" in failure for failure in result["failures"]))

print(f"accuracy: {len(passes)} passed, {len(failures)} failed")
sys.exit(1 if failures else 0)
