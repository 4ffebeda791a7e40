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
SNR_BOUND_DB = 0.2
LANE_COLUMNS = 16     # block, lane, pilot, locked, X re, X im, Y re, Y im, 8 codes


def parser():
    p = argparse.ArgumentParser(description="Floating-point model against the bit-exact model on one channel")
    channel.add_arguments(p)
    p.set_defaults(blocks=5500, snr_db=14.0)
    group = p.add_argument_group("receiver")
    group.add_argument("--taps", type=int, default=11)
    group.add_argument("--phases", type=int, default=16)
    group.add_argument("--groups", type=int, default=4, help="update delay D is 12 blocks per group")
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
    check.add_argument("--driver", required=True, help="standalone bit-exact model")
    check.add_argument("--no-snr-bound", action="store_true", help="check lock and BER only")
    check.add_argument("--label", default="", help="name printed with the verdict")
    return p


def settings_of(args):
    return model.Settings(
        format=args.format, syms=args.syms_per_block, taps=args.taps, phases=args.phases, groups=args.groups,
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


def main(argv=None):
    p = parser()
    args = channel.check_arguments(p, p.parse_args(argv))
    if args.cma_radius is None:
        args.cma_radius = round(model.cma_radius(args.format, args.sym_level))
    settings = settings_of(args)
    warmup = args.warmup if args.warmup is not None else settings.cma_periods * settings.period + 768
    prefix = args.out
    os.makedirs(os.path.dirname(os.path.abspath(prefix)), exist_ok=True)
    label = f"{args.label}: " if args.label else ""

    # VECTORS
    begin = time.time()
    capture = channel.generate(args)
    channel.write_files(capture, args)
    generated = time.time()

    # MODELS
    failures = []
    float_out = run_float(capture, settings, args.blocks)
    floated = time.time()
    try:
        fixed_out = run_fixed(args, prefix, settings)
    except (OSError, RuntimeError) as error:
        print(f"{label}FAIL: {error}")
        return 1
    fixed_time = time.time()

    float_result = measure(*float_out[:4], capture, settings, warmup)
    fixed_result = measure(*fixed_out[:4], capture, settings, warmup)
    float_losses = sum(1 for kind, lane in float_out[4] if kind == "lost" and lane >= warmup * settings.syms)
    for out, result in ((float_out, float_result), (fixed_out, fixed_result)):
        result["lock_symbol"] = lock_symbol(out[2], settings.syms)
        if result["lock_symbol"] is not None:
            after = measure(*out[:4], capture, settings, result["lock_symbol"] // settings.syms)
            result["after_lock"] = {"errors": after["errors"], "bits": after["bits"]}

    # REPORT
    print(f"{label}{args.format}, {4 * args.groups} slots of {args.syms_per_block} "
          f"symbols, {args.blocks} blocks, {warmup} left out, input SNR {capture.meta['snr_db_measured']:.2f} dB "
          f"(Es/N0 {args.snr_db:g} dB, after ADC {capture.meta['snr_db_quantized']:.2f} dB, "
          f"clipped {100 * capture.meta['clip_fraction']:.3f} %)")
    print(f"{label}CFG0..3 " + " ".join(f"0x{word:08X}" for word in config_words(args)))
    for name, result in (("float", float_result), ("fixed", fixed_result)):
        print(f"{label}{name}: BER {result['ber']:.4e} ({result['errors']} of {result['bits']} bits), "
              f"output SNR {result['snr_db']:.2f} dB, gain {result['gain']:.3f}, "
              f"slipped {100 * result['slipped']:.2f} %, unlocked lanes {result['unlocked_lanes']}, "
              f"data lanes removed {result['lost_lanes']}")
    print(f"{label}lock at symbol: float {float_result['lock_symbol']}, fixed {fixed_result['lock_symbol']}")
    kinds = [kind for kind, _ in float_out[4]]
    counts = fixed_out[4]
    print(f"{label}events float: acquired {kinds.count('acquired')} lost {kinds.count('lost')} slips "
          f"{kinds.count('slip')}; fixed: acquired {counts.get('lock')} lost {counts.get('loss')} slips "
          f"{counts.get('slip')}")

    # VERDICT
    if args.pilot_period:
        for name, result in (("float", float_result), ("fixed", fixed_result)):
            if result["unlocked_lanes"] or result["lost_lanes"]:
                failures.append(f"{name} model out of lock after acquisition")
        if float_losses:
            failures.append("float model lost lock after acquisition")
    if float_result["bits"] < 1 or fixed_result["bits"] != float_result["bits"]:
        failures.append("the two models count different bits")
    if float_result["errors"] == 0:
        ber_ok = fixed_result["errors"] == 0
        ber_text = f"float no errors, fixed {fixed_result['errors']} errors"
    else:
        ratio = fixed_result["ber"] / float_result["ber"] - 1
        ber_ok = abs(ratio) <= BER_BOUND
        ber_text = f"fixed BER {100 * ratio:+.1f} % of float (bound {100 * BER_BOUND:.0f} %)"
    if not ber_ok:
        failures.append("BER")
    snr_diff = fixed_result["snr_db"] - float_result["snr_db"]
    snr_ok = abs(snr_diff) <= SNR_BOUND_DB
    snr_text = f"output SNR {snr_diff:+.2f} dB (bound {SNR_BOUND_DB} dB{', not checked' if args.no_snr_bound else ''})"
    if not snr_ok and not args.no_snr_bound:
        failures.append("output SNR")
    print(f"{label}{ber_text}; {snr_text}")
    print(f"{label}time: generator {generated - begin:.1f} s, float model {floated - generated:.1f} s, "
          f"bit-exact model {fixed_time - floated:.1f} s")

    with open(prefix + ".accuracy.json", "w") as f:
        json.dump({"float": float_result, "fixed": fixed_result, "warmup": warmup,
                   "cfg": config_words(args), "failures": failures}, f, indent=2)
        f.write("\n")
    print(f"{label}{'PASS' if not failures else 'FAIL: ' + ', '.join(failures)}")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
