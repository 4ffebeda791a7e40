#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pf_channel as channel  # noqa: E402
import pf_float_model as model  # noqa: E402


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2))


def awgn_ber(fmt, snr_db):
    snr = 10 ** (snr_db / 10)
    if fmt == "bpsk":
        return q_function(math.sqrt(2 * snr))
    if fmt == "qpsk":
        return q_function(math.sqrt(snr))
    if fmt == "8qam":
        a = math.sqrt(snr / 3)
        return (5 * q_function(a) + 2 * q_function(3 * a) - q_function(5 * a)) / 6
    a = math.sqrt(snr / 5)
    return (3 * q_function(a) + 2 * q_function(3 * a) - q_function(5 * a)) / 4


def turns(fmt):
    """Quarter turns that map the constellation onto itself."""
    return (0, 2) if fmt in model.HALF_TURN else (0, 1, 2, 3)


def parser():
    p = argparse.ArgumentParser(description="Channel generator and floating-point receiver model")
    channel.add_arguments(p)
    p.set_defaults(blocks=6000, snr_db=14.0)
    group = p.add_argument_group("receiver")
    group.add_argument("--taps", type=int, default=11)
    group.add_argument("--phases", type=int, default=16)
    group.add_argument("--groups", type=int, default=4, help="update delay D is UPDATE_PERIODS blocks per group")
    group.add_argument("--update-periods", type=int, default=6, choices=(6, 7),
                       help="UPDATE_PERIODS, 7 for the fallback")
    group.add_argument("--upd-log2", type=int, default=4)
    group.add_argument("--mu-cma", type=float, default=model.Settings.mu_cma)
    group.add_argument("--mu-dd", type=float, default=model.Settings.mu_dd)
    group.add_argument("--mu-cma-half", action="store_true", help="CMA and radius-directed step 1.5 * 2^-mu_cma")
    group.add_argument("--mu-dd-half", action="store_true", help="decision-directed step 1.5 * 2^-mu_dd")
    group.add_argument("--cma-periods", type=int, default=model.Settings.cma_periods)
    group.add_argument("--foe-alpha", type=int, default=model.Settings.foe_alpha)
    group.add_argument("--no-foe", action="store_true")
    group.add_argument("--no-adapt", action="store_true")
    group.add_argument("--sym-level", type=float, help="default: FFE gain times the generator's level")
    group.add_argument("--cma-radius", type=float, help="default: E|a|^4 / E|a|^2 / 256 at sym_level")
    group.add_argument("--rde", action="store_true", help="radius-directed instead of decision-directed after CMA")
    group.add_argument("--warmup", type=int, help="blocks left out of the count (default: CMA time + 768)")
    group.add_argument("--adc", action="store_true", help="feed the rounded 8-bit samples")
    return p


def align_without_pilots(out, tx, fmt, level):
    """Picks the swap and per-stream quarter turns that best match the sent symbols."""
    sent = model.decide(tx, fmt, level)
    best = None
    for swap in (False, True):
        streams = out[::-1] if swap else out
        chosen = [min(turns(fmt), key=lambda r: np.sum(model.decide(streams[o] * 1j ** r, fmt, level) != sent[o]))
                  for o in range(2)]
        fixed = np.stack([streams[o] * 1j ** chosen[o] for o in range(2)])
        errors = np.sum(model.decide(fixed, fmt, level) != sent)
        if best is None or errors < best[0]:
            best = (errors, fixed, swap, chosen)
    return best[1:]


def slipped(out, tx, fmt, span=64):
    """Marks stretches of span symbols whose most common best turn is not zero."""
    candidates = np.array(turns(fmt))
    best = candidates[np.argmin(np.abs(out[:, None] * (1j ** candidates)[:, None] - tx[:, None]), axis=1)]
    mask = np.zeros(out.shape, bool)
    for o in range(2):
        for start in range(0, out.shape[1], span):
            stretch = best[o, start:start + span]
            mask[o, start:start + span] = np.argmax(np.bincount(stretch, minlength=4)) != 0
    return mask


def run(args):
    begin = time.time()
    capture = channel.generate(args)
    level = args.sym_level or model.FFE_GAIN * capture.meta["level_adc"]
    settings = model.Settings(
        format=args.format, syms=args.syms_per_block, taps=args.taps, phases=args.phases,
        groups=args.groups, update_periods=args.update_periods, upd_log2=args.upd_log2, mu_cma=args.mu_cma,
        mu_dd=args.mu_dd, mu_cma_half=args.mu_cma_half, mu_dd_half=args.mu_dd_half,
        adapt_en=not args.no_adapt, cma_periods=args.cma_periods,
        cma_radius=args.cma_radius or model.cma_radius(args.format, level), sym_level=level,
        foe_alpha=args.foe_alpha, foe_en=not args.no_foe, pilot_period=args.pilot_period, rde=args.rde)
    generated = time.time()

    # RECEIVER
    samples = capture.adc_i + 1j * capture.adc_q.astype(float) if args.adc else capture.rx
    receiver = model.Receiver(settings)
    width = 2 * settings.syms
    blocks = [receiver.block(samples[:, b * width:(b + 1) * width]) for b in range(args.blocks)]
    output = np.concatenate([b["output"] for b in blocks], axis=1)
    removed = np.concatenate([b["removed"] for b in blocks])
    locked = np.concatenate([b["locked"] for b in blocks])
    modelled = time.time()

    # ALIGNMENT
    warmup = args.warmup if args.warmup is not None else settings.cma_periods * settings.period + 768
    lane = np.arange(output.shape[1])
    sent = lane - settings.lag
    keep = (sent >= 0) & (lane >= warmup * settings.syms) & ~removed
    keep[keep] &= ~capture.pilot[sent[keep]]
    lost = np.sum(removed & (lane >= warmup * settings.syms) & ~capture.pilot[np.maximum(sent, 0)])
    out = output[:, keep]
    tx = capture.symbols[:, sent[keep]] / channel.LEVEL[args.format] * level
    bits = capture.bits[:, sent[keep]]
    note = ""
    if not args.pilot_period:
        out, swap, rotations = align_without_pilots(out, tx, args.format, level)
        note = f" (aligned by the sent data: swap {swap}, quarter turns {rotations})"

    # RESULTS
    decided = (model.metrics(out, args.format, level) < 0).astype(np.uint8)
    errors = int(np.sum(decided != bits))
    total = bits.size
    ber = errors / max(total, 1)
    slip = slipped(out, tx, args.format)
    gain = np.real(np.vdot(tx[~slip], out[~slip])) / np.vdot(tx[~slip], tx[~slip]).real
    snr = 10 * np.log10(np.mean(np.abs(gain * tx[~slip]) ** 2) / np.mean(np.abs(out - gain * tx)[~slip] ** 2))
    events = receiver.lock.events if receiver.lock else []
    print(f"input SNR {capture.meta['snr_db_measured']:.2f} dB, {args.format}, {args.blocks} blocks, "
          f"{warmup} left out, D {settings.delay}, U {settings.period}{note}")
    if receiver.lock:
        counts = {kind: sum(1 for event, _ in events if event == kind) for kind in ("acquired", "lost", "slip")}
        print(f"lock: {counts}, locked at end {bool(locked[-1])}, data lanes removed {int(lost)}")
    print(f"pre-FEC BER {ber:.4e} ({errors} of {total} bits)")
    print(f"output SNR {snr:.2f} dB (AWGN BER at that SNR {awgn_ber(args.format, snr):.4e}), "
          f"gain {gain:.3f} of sym_level {level:.1f}, {100 * np.mean(slip):.2f} % of symbols left out as slipped")
    print(f"time: generator {generated - begin:.1f} s, model {modelled - generated:.1f} s")
    return {"ber": ber, "errors": errors, "bits": total, "snr_db": snr, "events": events, "slipped": np.mean(slip),
            "capture": capture, "blocks": blocks, "settings": settings}


def main(argv=None):
    p = parser()
    args = channel.check_arguments(p, p.parse_args(argv))
    run(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
