#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pf_ber  # noqa: E402
import pf_channel as channel  # noqa: E402
import pf_float_model as model  # noqa: E402

BER_BOUND = 0.10      # relative to the floating-point BER
MIN_ERRORS = 400      # floating-point errors that resolve BER_BOUND at two sigma
MAX_LENGTHENING = 32  # longest run, in asked lengths
PROJECTION_MARGIN = 1.25
SNR_BOUND_DB = 0.2
LANE_COLUMNS = 16     # block, lane, pilot, locked, X re, X im, Y re, Y im, 8 codes


def parser():
    p = argparse.ArgumentParser(description="Floating-point model against the bit-exact model on one channel")
    channel.add_arguments(p)
    p.set_defaults(blocks=5500, snr_db=14.0)
    group = p.add_argument_group("receiver")
    group.add_argument("--taps", type=int, default=11)
    group.add_argument("--phases", type=int, default=16)
    group.add_argument("--groups", type=int, default=4, help="update delay D is UPDATE_PERIODS blocks per group")
    group.add_argument("--update-periods", type=int, default=6, choices=(6, 7),
                       help="UPDATE_PERIODS of the floating-point model, 7 for the fallback build")
    group.add_argument("--upd-log2", type=int, default=4)
    group.add_argument("--mu-cma", type=int, default=7)
    group.add_argument("--mu-dd", type=int, default=4)
    group.add_argument("--mu-cma-half", action="store_true", help="CMA and radius-directed step 1.5 * 2^-mu_cma")
    group.add_argument("--mu-dd-half", action="store_true", help="decision-directed step 1.5 * 2^-mu_dd")
    group.add_argument("--cma-periods", type=int, default=16)
    group.add_argument("--foe-alpha", type=int, default=10)
    group.add_argument("--no-foe", action="store_true")
    group.add_argument("--rde", action="store_true")
    group.add_argument("--sym-level", type=int, default=128)
    group.add_argument("--cma-radius", type=int, help="default: the recommended radius of the format")
    group.add_argument("--llr-scale", type=int, default=16)
    group.add_argument("--llr-width4", action="store_true")
    group.add_argument("--warmup", type=int, help="blocks left out of the count (default: CMA time + 768)")
    check = p.add_argument_group("comparison")
    check.add_argument("--driver", help="standalone bit-exact model, the floating-point model alone without it")
    check.add_argument("--no-snr-bound", action="store_true", help="check lock and BER only")
    check.add_argument("--no-ber-bound", action="store_true",
                       help="report the BER without comparing it, and keep the asked length")
    check.add_argument("--label", default="", help="name printed with the verdict")
    return p


def settings_of(args):
    return model.Settings(
        format=args.format, syms=args.syms_per_block, taps=args.taps, phases=args.phases, groups=args.groups,
        update_periods=args.update_periods,
        upd_log2=args.upd_log2, mu_cma=args.mu_cma, mu_dd=args.mu_dd, mu_cma_half=args.mu_cma_half,
        mu_dd_half=args.mu_dd_half, cma_periods=args.cma_periods, cma_radius=float(args.cma_radius),
        sym_level=float(args.sym_level), foe_alpha=args.foe_alpha, foe_en=not args.no_foe,
        pilot_period=args.pilot_period, rde=args.rde)


def config_words(args):
    cfg0 = (model.FORMAT_CODE[args.format] | args.groups << 4 | args.pilot_period << 8
            | int(args.llr_width4) << 20 | args.llr_scale << 24)
    cfg1 = (args.upd_log2 | int(args.mu_cma_half) << 3 | args.mu_cma << 4 | int(args.mu_dd_half) << 9
            | args.mu_dd << 10 | 1 << 15 | args.cma_periods << 16 | int(args.rde) << 28)
    cfg2 = args.cma_radius | args.sym_level << 16
    cfg3 = args.foe_alpha | int(not args.no_foe) << 4
    return [cfg0, cfg1, cfg2, cfg3]


# MEASUREMENT
def measure(symbols, removed, locked, hard, capture, settings, warmup):
    """BER and output SNR of one model's demapper input after warmup.

    symbols (2, lanes) complex, removed and locked (lanes,) bool, hard (2, lanes, k) bits.
    """
    fmt, level, syms = settings.format, settings.sym_level, settings.syms
    lane = np.arange(symbols.shape[1])
    sent = lane - settings.lag
    after = lane >= warmup * syms
    valid = (sent >= 0) & (sent < capture.pilot.size)
    keep = valid & after & ~removed
    keep[keep] &= ~capture.pilot[sent[keep]]
    lost = int(np.sum(removed & after & valid & ~capture.pilot[np.clip(sent, 0, capture.pilot.size - 1)]))

    out = symbols[:, keep]
    tx = capture.symbols[:, sent[keep]] / channel.LEVEL[fmt] * level
    bits = capture.bits[:, sent[keep]]
    errors = int(np.sum(hard[:, keep] != bits))
    total = int(bits.size)

    slip = pf_ber.slipped(out, tx, fmt)
    gain = np.real(np.vdot(tx[~slip], out[~slip])) / np.vdot(tx[~slip], tx[~slip]).real
    noise = np.mean(np.abs(out - gain * tx)[~slip] ** 2)
    snr = 10 * np.log10(np.mean(np.abs(gain * tx[~slip]) ** 2) / noise)
    unlocked = int(np.sum(after & ~locked)) if settings.pilot_period else 0
    return {"errors": errors, "bits": total, "ber": errors / max(total, 1), "snr_db": float(snr),
            "gain": float(gain), "slipped": float(np.mean(slip)), "lost_lanes": lost,
            "unlocked_lanes": unlocked}


def lock_symbol(locked, syms):
    """Symbols up to the end of the first block that ends in lock, as the testbench counts them."""
    ends = locked.reshape(-1, syms)[:, -1]
    if not ends.any():
        return None
    return int(np.argmax(ends) + 1) * syms


def run_float(capture, settings, blocks):
    receiver = model.Receiver(settings)
    samples = capture.adc_i + 1j * capture.adc_q.astype(float)
    width = 2 * settings.syms
    results = [receiver.block(samples[:, b * width:(b + 1) * width]) for b in range(blocks)]
    output = np.concatenate([r["output"] for r in results], axis=1)
    removed = np.concatenate([r["removed"] for r in results])
    locked = np.concatenate([r["locked"] for r in results])
    hard = (model.metrics(output, settings.format, settings.sym_level) < 0).astype(np.uint8)
    events = receiver.lock.events if receiver.lock else []
    return output, removed, locked, hard, events


def run_fixed(args, prefix, settings):
    lanes_path = prefix + ".lanes.bin"
    command = [args.driver, "--vectors", prefix + ".blocks.hex", "--out", lanes_path,
               "--syms", str(settings.syms), "--taps", str(settings.taps), "--phases", str(settings.phases),
               "--cfg"] + [f"0x{word:08X}" for word in config_words(args)]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        raise RuntimeError(f"bit-exact model failed ({done.returncode}): {done.stderr.strip()}")
    summary = done.stdout.split()
    counts = dict(zip(summary[0::2], (int(value) for value in summary[1::2])))
    rows = np.fromfile(lanes_path, dtype=np.int32)
    if rows.size != args.blocks * settings.syms * LANE_COLUMNS or counts.get("blocks") != args.blocks:
        raise RuntimeError(f"bit-exact model wrote {rows.size // LANE_COLUMNS} lanes for {args.blocks} blocks")
    rows = rows.reshape(-1, LANE_COLUMNS)
    k = channel.BITS_PER_SYMBOL[args.format]
    output = np.stack([rows[:, 4] + 1j * rows[:, 5], rows[:, 6] + 1j * rows[:, 7]])
    removed = rows[:, 2].astype(bool)
    # The lock bit is the state after the block's last lane, so it is spread over the block.
    locked = rows[:, 3].astype(bool)
    hard = (rows[:, 8:8 + 2 * k].reshape(-1, 2, k) < 0).astype(np.uint8).transpose(1, 0, 2)
    return output, removed, locked, hard, counts


# COUNT RULE
def longer_blocks(blocks, asked, warmup, errors):
    """Length of the next run for a floating-point count below MIN_ERRORS, None at the cap.

    Lengths are the asked one times a power of two. The shortest whose projected
    count reaches the target with PROJECTION_MARGIN is taken, or the cap.
    """
    cap = MAX_LENGTHENING * asked
    if blocks >= cap:
        return None
    candidate = asked
    while candidate < cap:
        candidate *= 2
        if candidate <= blocks:
            continue
        if errors and blocks > warmup:
            projected = errors * (candidate - warmup) / (blocks - warmup)
            if projected >= PROJECTION_MARGIN * MIN_ERRORS:
                return candidate
    return cap


def ber_check(float_result, fixed_result):
    """Verdict and text of the BER comparison of one run."""
    errors = float_result["errors"]
    if errors < MIN_ERRORS:
        return False, (f"BER not compared, float {errors} errors after warm-up, below the {MIN_ERRORS} "
                       f"that resolve the {100 * BER_BOUND:.0f} % bound")
    ratio = fixed_result["ber"] / float_result["ber"] - 1
    return abs(ratio) <= BER_BOUND, (f"fixed BER {100 * ratio:+.1f} % of float over {errors} float errors "
                                     f"(bound {100 * BER_BOUND:.0f} %)")


def lock_failures(results, float_events, warmup, settings):
    failures = []
    for name, result in results.items():
        if result["unlocked_lanes"] or result["lost_lanes"]:
            failures.append(f"{name} model out of lock after acquisition")
    if any(kind == "lost" and lane >= warmup * settings.syms for kind, lane in float_events):
        failures.append("float model lost lock after acquisition")
    return failures


# ONE RUN
def attempt(args, settings, warmup):
    """Vectors of args.blocks blocks through both models, measured after the warm-up."""
    begin = time.time()
    capture = channel.generate(args)
    channel.write_files(capture, args)
    generated = time.time()
    outputs = {"float": run_float(capture, settings, args.blocks)}
    floated = time.time()
    if args.driver:
        outputs["fixed"] = run_fixed(args, args.out, settings)
    times = [generated - begin, floated - generated, time.time() - floated]

    results = {name: measure(*out[:4], capture, settings, warmup) for name, out in outputs.items()}
    for name, out in outputs.items():
        result = results[name]
        result["lock_symbol"] = lock_symbol(out[2], settings.syms)
        if result["lock_symbol"] is not None:
            after = measure(*out[:4], capture, settings, result["lock_symbol"] // settings.syms)
            result["after_lock"] = {"errors": after["errors"], "bits": after["bits"]}
    return capture, outputs, results, times


def main(argv=None):
    p = parser()
    args = channel.check_arguments(p, p.parse_args(argv))
    if args.driver and args.update_periods != 6:
        p.error("the bit-exact model takes UPDATE_PERIODS 6, so --update-periods 7 runs without --driver")
    if args.cma_radius is None:
        args.cma_radius = round(model.cma_radius(args.format, args.sym_level))
    settings = settings_of(args)
    warmup = args.warmup if args.warmup is not None else settings.cma_periods * settings.period + 768
    prefix = args.out
    os.makedirs(os.path.dirname(os.path.abspath(prefix)), exist_ok=True)
    label = f"{args.label}: " if args.label else ""
    comparing = bool(args.driver) and not args.no_ber_bound
    asked = args.blocks

    # RUNS
    # A floating-point count below MIN_ERRORS cannot resolve the bound, so the
    # same channel is run again with more blocks. The longer run draws its own
    # realization from the same seed, and every check applies to the last run.
    attempts = []
    times = [0.0, 0.0, 0.0]
    while True:
        try:
            capture, outputs, results, spent = attempt(args, settings, warmup)
        except (OSError, RuntimeError) as error:
            print(f"{label}FAIL: {error}")
            return 1
        times = [total + part for total, part in zip(times, spent)]
        errors = {name: result["errors"] for name, result in results.items()}
        attempts.append({"blocks": args.blocks, "errors": errors})
        print(f"{label}{args.blocks} blocks, errors after warm-up: "
              + ", ".join(f"{name} {count}" for name, count in errors.items()))
        if not comparing or errors["float"] >= MIN_ERRORS:
            break
        if args.pilot_period and lock_failures(results, outputs["float"][4], warmup, settings):
            break
        blocks = longer_blocks(args.blocks, asked, warmup, errors["float"])
        if blocks is None:
            break
        print(f"{label}float count below {MIN_ERRORS}, running again with {blocks} blocks")
        args.blocks = blocks
    float_out = outputs["float"]
    float_result, fixed_result = results["float"], results.get("fixed")

    # REPORT
    print(f"{label}{args.format}, {4 * args.groups} slots of {args.syms_per_block} "
          f"symbols, D {settings.delay}, U {settings.period}, {args.blocks} blocks ({asked} asked), "
          f"{warmup} left out, input SNR {capture.meta['snr_db_measured']:.2f} dB "
          f"(Es/N0 {args.snr_db:g} dB, after ADC {capture.meta['snr_db_quantized']:.2f} dB, "
          f"clipped {100 * capture.meta['clip_fraction']:.3f} %)")
    print(f"{label}CFG0..3 " + " ".join(f"0x{word:08X}" for word in config_words(args)))
    for name, result in results.items():
        print(f"{label}{name}: BER {result['ber']:.4e} ({result['errors']} of {result['bits']} bits), "
              f"output SNR {result['snr_db']:.2f} dB, gain {result['gain']:.3f}, "
              f"slipped {100 * result['slipped']:.2f} %, unlocked lanes {result['unlocked_lanes']}, "
              f"data lanes removed {result['lost_lanes']}")
    print(f"{label}lock at symbol: " + ", ".join(f"{name} {result['lock_symbol']}" for name, result in results.items()))
    kinds = [kind for kind, _ in float_out[4]]
    events = (f"{label}events float: acquired {kinds.count('acquired')} lost {kinds.count('lost')} slips "
              f"{kinds.count('slip')}")
    if fixed_result is not None:
        counts = outputs["fixed"][4]
        events += (f"; fixed: acquired {counts.get('lock')} lost {counts.get('loss')} slips "
                   f"{counts.get('slip')}")
    print(events)

    # VERDICT
    failures = lock_failures(results, float_out[4], warmup, settings) if args.pilot_period else []
    ber_compared = False
    if fixed_result is None:
        if float_result["bits"] < 1:
            failures.append("no bits counted")
        print(f"{label}floating-point model alone")
    else:
        if float_result["bits"] < 1 or fixed_result["bits"] != float_result["bits"]:
            failures.append("the two models count different bits")
        if args.no_ber_bound:
            ber_text = f"BER not checked (float {float_result['errors']}, fixed {fixed_result['errors']} errors)"
        else:
            ber_ok, ber_text = ber_check(float_result, fixed_result)
            ber_compared = float_result["errors"] >= MIN_ERRORS
            if not ber_compared:
                failures.append(f"BER count {float_result['errors']} below {MIN_ERRORS} at {args.blocks} blocks")
            elif not ber_ok:
                failures.append("BER")
        snr_diff = fixed_result["snr_db"] - float_result["snr_db"]
        snr_ok = abs(snr_diff) <= SNR_BOUND_DB
        snr_text = (f"output SNR {snr_diff:+.2f} dB (bound {SNR_BOUND_DB} dB"
                    f"{', not checked' if args.no_snr_bound else ''})")
        if not snr_ok and not args.no_snr_bound:
            failures.append("output SNR")
        print(f"{label}{ber_text}; {snr_text}")
    print(f"{label}time: generator {times[0]:.1f} s, float model {times[1]:.1f} s, "
          f"bit-exact model {times[2]:.1f} s")

    with open(prefix + ".accuracy.json", "w") as f:
        json.dump({"float": float_result, "fixed": fixed_result, "warmup": warmup, "blocks": args.blocks,
                   "asked_blocks": asked, "attempts": attempts, "min_errors": MIN_ERRORS,
                   "ber_compared": ber_compared, "cfg": config_words(args), "failures": failures}, f, indent=2)
        f.write("\n")
    print(f"{label}{'PASS' if not failures else 'FAIL: ' + ', '.join(failures)}")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
