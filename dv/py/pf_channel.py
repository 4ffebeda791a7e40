#!/usr/bin/env python3
import argparse
import json
import sys
import time
from dataclasses import dataclass

import numpy as np

# CONSTELLATIONS
BITS_PER_SYMBOL = {"bpsk": 1, "qpsk": 2, "8qam": 3, "16qam": 4}
LEVEL = {"bpsk": 1.0, "qpsk": 1 / np.sqrt(2), "8qam": 1 / np.sqrt(6), "16qam": 1 / np.sqrt(10)}
CORNER = {"bpsk": 1 + 0j, "qpsk": 1 + 1j, "8qam": 3 + 1j, "16qam": 3 + 3j}
PAIR_LEVEL = np.array([1, 3, -1, -3])  # indexed by 2*b0 + b1
MAGNITUDE_BITS = {"bpsk": (), "qpsk": (), "8qam": (1,), "16qam": (1, 3)}  # set on the outer levels

SPS = 2
SATURATE_AMPLITUDE = 80.0


def map_bits(bits, fmt):
    b = bits.astype(np.int64)
    if fmt == "bpsk":
        i, q = 1 - 2 * b[..., 0], 0 * b[..., 0]
    elif fmt == "qpsk":
        i, q = 1 - 2 * b[..., 0], 1 - 2 * b[..., 1]
    elif fmt == "8qam":
        i, q = PAIR_LEVEL[2 * b[..., 0] + b[..., 1]], 1 - 2 * b[..., 2]
    else:
        i, q = PAIR_LEVEL[2 * b[..., 0] + b[..., 1]], PAIR_LEVEL[2 * b[..., 2] + b[..., 3]]
    return LEVEL[fmt] * (i + 1j * q)


def decide_bits(symbols, fmt):
    """Hard decisions on symbols in units of the normalized constellation."""
    i = np.real(symbols) / LEVEL[fmt]
    q = np.imag(symbols) / LEVEL[fmt]
    if fmt == "bpsk":
        cols = [i < 0]
    elif fmt == "qpsk":
        cols = [i < 0, q < 0]
    elif fmt == "8qam":
        cols = [i < 0, np.abs(i) > 2, q < 0]
    else:
        cols = [i < 0, np.abs(i) > 2, q < 0, np.abs(q) > 2]
    return np.stack(cols, axis=-1).astype(np.uint8)


def pilot_positions(count, period, offset):
    """Frame position of every symbol (0 and 1 are pilots), or -1 where no frame has started."""
    index = np.arange(count)
    if period == 0:
        return np.full(count, -1)
    return np.where(index >= offset, (index - offset) % period, -1)


def inner_run_symbols(position, runs):
    """Data symbols forced to the inner levels: LENGTH symbols after the pilots of every
    PERIOD-th frame that starts at or after START."""
    inner = np.zeros(position.size, bool)
    if runs is None:
        return inner
    start, period, length = runs
    first = np.flatnonzero((position == 0) & (np.arange(position.size) >= start))
    for frame_start in first[::period]:
        inner[frame_start + 2:frame_start + 2 + length] = True
    return inner


def pair_run_symbols(position, runs):
    """Run position of the data symbols in DP-8-QAM pair runs (-1 outside them): LENGTH symbols
    after the pilots of every PERIOD-th frame that starts at or after START."""
    place = np.full(position.size, -1)
    if runs is None:
        return place
    start, period, length = runs[:3]
    first = np.flatnonzero((position == 0) & (np.arange(position.size) >= start))
    for frame_start in first[::period]:
        run = np.arange(frame_start + 2, min(frame_start + 2 + length, position.size))
        place[run] = run - frame_start - 2
    return place


def rrc_taps(rolloff, span):
    t = np.arange(-span * SPS // 2, span * SPS // 2 + 1) / SPS
    beta = rolloff
    taps = np.empty(t.size)
    for k, x in enumerate(t):
        if np.isclose(x, 0.0):
            taps[k] = 1 - beta + 4 * beta / np.pi
        elif beta > 0 and np.isclose(abs(x), 1 / (4 * beta)):
            taps[k] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                           + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            taps[k] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) \
                / (np.pi * x * (1 - (4 * beta * x) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def random_unitary(rng):
    a, b = rng.standard_normal(2) + 1j * rng.standard_normal(2)
    norm = np.sqrt(abs(a) ** 2 + abs(b) ** 2)
    a, b = a / norm, b / norm
    return np.array([[a, -np.conj(b)], [b, np.conj(a)]])


def filter_pair(field, taps):
    return np.stack([np.convolve(field[p], taps) for p in range(2)])


@dataclass
class Capture:
    rx: np.ndarray          # (2, 2M) complex, ADC units before rounding
    adc_i: np.ndarray       # (2, 2M) int8
    adc_q: np.ndarray       # (2, 2M) int8
    symbols: np.ndarray     # (2, M) complex, transmitted, unit mean energy for data
    bits: np.ndarray        # (2, M, k) uint8, zero on pilots
    position: np.ndarray    # (M,) frame position, -1 before the first pilot
    pilot: np.ndarray       # (M,) bool
    scale: float            # ADC units per unit of the normalized constellation
    meta: dict


def generate(args):
    fmt = args.format
    change = getattr(args, "format_change", None)
    formats = [fmt] if change is None else [fmt, change[1]]
    k = max(BITS_PER_SYMBOL[f] for f in formats)
    count = args.blocks * args.syms_per_block
    fs = SPS * args.baud
    streams = [np.random.default_rng(s) for s in np.random.SeedSequence(args.seed).spawn(6)]
    rng_bits, rng_guard, rng_pmd, rng_sop, rng_phase, rng_noise = streams

    # DATA AND PILOTS
    bits = rng_bits.integers(0, 2, size=(2, count, k), dtype=np.uint8)
    position = pilot_positions(count, args.pilot_period, args.pilot_offset)
    pilot = (position == 0) | (position == 1)
    bits[:, pilot] = 0
    inner = inner_run_symbols(position, getattr(args, "inner_runs", None))
    place = pair_run_symbols(position, getattr(args, "pair_runs", None))
    after = np.arange(count) >= (count if change is None else change[0])
    symbols = np.empty((2, count), complex)
    corner = np.empty(count, complex)
    # A format with fewer bits than k keeps its label in the last columns, so
    # bits_value reads the format's own symbol value.
    for part_format, part in zip(formats, [~after, after]):
        unused = k - BITS_PER_SYMBOL[part_format]
        bits[:, part, :unused] = 0
        for column in MAGNITUDE_BITS[part_format]:
            bits[:, part & inner, unused + column] = 0
        if part_format == "8qam" and hasattr(args, "pair_runs"):
            # Every SPACING-th symbol of a pair run is an inner point and the others are outer points
            # of one pair: x and y of equal sign on polarization X, of opposite sign on Y.
            run = part & (place >= 0)
            outer = run & (place % args.pair_runs[3] != 0)
            bits[:, run & ~outer, unused + 1] = 0
            bits[:, outer, unused + 1] = 1
            bits[0, outer, unused + 2] = bits[0, outer, unused]
            bits[1, outer, unused + 2] = 1 - bits[1, outer, unused]
        symbols[:, part] = map_bits(bits[:, part, unused:], part_format)
        corner[part] = LEVEL[part_format] * CORNER[part_format]
    symbols[0, pilot] = corner[pilot]
    symbols[1, pilot] = np.where(position[pilot] == 0, corner[pilot], -corner[pilot])

    # PULSE SHAPING
    taps = rrc_taps(args.rolloff, args.rrc_span)
    guard = args.rrc_span + 8
    guard_bits = rng_guard.integers(0, 2, size=(2, 2 * guard, k))
    lead = map_bits(guard_bits[:, :guard], formats[0])
    trail = map_bits(guard_bits[:, guard:], formats[-1])
    padded = np.concatenate([lead, symbols, trail], axis=1)
    if args.elliptical:
        padded = np.stack([padded[0] + 1j * padded[1], 1j * padded[0] + padded[1]]) / np.sqrt(2)
    upsampled = np.zeros((2, SPS * padded.shape[1]), complex)
    upsampled[:, ::SPS] = padded
    field = filter_pair(upsampled, taps)
    delay = taps.size - 1
    origin = SPS * guard + delay // 2  # tx sample of output sample 0
    n = np.arange(field.shape[1]) - origin

    # PMD
    if args.dgd_ps > 0:
        sop = random_unitary(rng_pmd)
        freq = np.fft.fftfreq(field.shape[1], d=1 / fs)
        half = np.exp(-1j * np.pi * freq * args.dgd_ps * 1e-12)
        spectrum = sop @ np.fft.fft(field, axis=1)
        spectrum = spectrum * np.stack([half, np.conj(half)])
        field = np.fft.ifft(sop.conj().T @ spectrum, axis=1)

    # SOP ROTATION
    if args.sop_rate_hz > 0:
        axis = rng_sop.standard_normal(3)
        axis /= np.linalg.norm(axis)
        theta = 2 * np.pi * args.sop_rate_hz * n / fs
        c, s = np.cos(theta / 2), np.sin(theta / 2)
        a1, a2, a3 = axis
        j00, j01 = c - 1j * s * a1, -1j * s * (a2 - 1j * a3)
        j10, j11 = -1j * s * (a2 + 1j * a3), c + 1j * s * a1
        field = np.stack([j00 * field[0] + j01 * field[1], j10 * field[0] + j11 * field[1]])

    # CARRIER
    phase = 2 * np.pi * args.freq_offset_hz * n / fs + getattr(args, "carrier_phase", 0.0)
    if args.linewidth_hz > 0:
        walk = np.cumsum(rng_phase.standard_normal(n.size)) * np.sqrt(2 * np.pi * args.linewidth_hz / fs)
        phase = phase + walk - walk[origin]
    field = field * np.exp(1j * phase)

    # NOISE
    signal_power = np.mean(np.abs(field[:, origin:origin + SPS * count]) ** 2)
    sigma2 = SPS * signal_power / 10 ** (args.snr_db / 10)
    noise = np.sqrt(sigma2 / 2) * (rng_noise.standard_normal(field.shape) + 1j * rng_noise.standard_normal(field.shape))

    # MATCHED FILTER
    start = SPS * guard + delay
    window = slice(start, start + SPS * count)
    rx = filter_pair(field + noise, taps)[:, window]
    noise_rx = filter_pair(noise, taps)[:, window]
    # A 90-degree step in every format. The half-turn formats see it as a step to
    # the edge of their search range, which leaves them right or a half turn off.
    step = 1j
    for slip in args.slips:
        rx[:, SPS * slip:] *= step
        noise_rx[:, SPS * slip:] *= step
    if args.pol_swap:
        rx = np.stack([rx[1], -rx[0]])
        noise_rx = np.stack([noise_rx[1], -noise_rx[0]])

    # ADC
    amplitude = SATURATE_AMPLITUDE if args.saturate else args.amplitude
    if args.level_adc and not args.saturate:
        amplitude = args.level_adc / LEVEL[fmt] * np.sqrt(np.mean(np.abs(rx) ** 2) / 2)
    scale = amplitude / np.sqrt(np.mean(np.abs(rx) ** 2) / 2)
    gain = np.full(rx.shape[1], scale)
    if getattr(args, "level_adc_after", None):
        gain[SPS * change[0]:] = args.level_adc_after / LEVEL[change[1]]
    rx = rx * gain
    adc_i = np.clip(np.round(rx.real), -128, 127).astype(np.int8)
    adc_q = np.clip(np.round(rx.imag), -128, 127).astype(np.int8)

    # MEASUREMENTS
    centre = slice(0, None, SPS)
    clean = rx[:, centre] - gain[centre] * noise_rx[:, centre]
    quantized = adc_i[:, centre] + 1j * adc_q[:, centre].astype(float)
    clipped = np.mean((np.abs(rx.real) > 127.5) | (np.abs(rx.imag) > 127.5))
    meta = {
        "parameters": {key: value for key, value in vars(args).items() if key != "out"},
        "seed": args.seed,
        "symbols": count,
        "blocks": args.blocks,
        "samples_per_symbol": SPS,
        "bits_per_symbol": k,
        "pilot_symbols": int(pilot.sum()),
        "amplitude": amplitude,
        "scale": scale,
        "level_adc": LEVEL[fmt] * scale,
        "snr_db_measured": 10 * np.log10(np.mean(np.abs(clean) ** 2) / np.mean(np.abs(gain[centre] * noise_rx[:, centre]) ** 2)),
        "snr_db_quantized": 10 * np.log10(np.mean(np.abs(clean) ** 2) / np.mean(np.abs(quantized - clean) ** 2)),
        "clip_fraction": float(clipped),
    }
    return Capture(rx, adc_i, adc_q, symbols, bits, position, pilot, scale, meta)


# FILE FORMATS
def pack_blocks(adc_i, adc_q, syms_per_block):
    samples = SPS * syms_per_block
    raw = np.stack([adc_i, adc_q], axis=-1)                   # (pol, sample, I/Q)
    blocks = raw.shape[1] // samples
    raw = raw.reshape(2, blocks, samples, 2).transpose(1, 0, 2, 3)
    raw = raw.reshape(blocks, -1).view(np.uint8)             # byte j holds bits 8j..8j+7
    return [row[::-1].tobytes().hex() for row in raw]


def unpack_blocks(lines, syms_per_block):
    samples = SPS * syms_per_block
    raw = np.array([np.frombuffer(bytes.fromhex(line.strip())[::-1], np.int8) for line in lines])
    raw = raw.reshape(-1, 2, samples, 2).transpose(1, 0, 2, 3).reshape(2, -1, 2)
    return raw[..., 0], raw[..., 1]


def bits_value(bits):
    weights = 1 << np.arange(bits.shape[-1] - 1, -1, -1)
    return bits.astype(np.int64) @ weights


def bits_lines(capture):
    values = bits_value(capture.bits)
    lines = []
    for m in range(values.shape[1]):
        if capture.pilot[m]:
            lines.append(f"{m} P P")
        else:
            lines.append(f"{m} {values[0, m]} {values[1, m]}")
    return lines


def read_bits(path, bits_per_symbol):
    """Returns (bits (2, M, k) uint8, pilot (M,) bool) from a bits file."""
    rows = [line.split() for line in open(path) if line.strip()]
    pilot = np.array([row[1] == "P" for row in rows])
    values = np.array([[0 if row[1] == "P" else int(row[1]), 0 if row[2] == "P" else int(row[2])] for row in rows]).T
    shifts = np.arange(bits_per_symbol - 1, -1, -1)
    return ((values[..., None] >> shifts) & 1).astype(np.uint8), pilot


def write_files(capture, args):
    with open(args.out + ".blocks.hex", "w") as f:
        f.write("\n".join(pack_blocks(capture.adc_i, capture.adc_q, args.syms_per_block)) + "\n")
    with open(args.out + ".bits.hex", "w") as f:
        f.write("\n".join(bits_lines(capture)) + "\n")
    with open(args.out + ".meta.json", "w") as f:
        json.dump(capture.meta, f, indent=2, default=float)
        f.write("\n")


def add_arguments(p):
    p.add_argument("--syms-per-block", type=int, default=32)
    p.add_argument("--blocks", type=int, default=256)
    p.add_argument("--format", choices=list(BITS_PER_SYMBOL), default="qpsk")
    p.add_argument("--baud", type=float, default=6.8e9)
    p.add_argument("--snr-db", type=float, default=40.0, help="Es/N0 per polarization at the receiver input")
    p.add_argument("--linewidth-hz", type=float, default=0.0, help="combined laser linewidth")
    p.add_argument("--freq-offset-hz", type=float, default=0.0)
    p.add_argument("--dgd-ps", type=float, default=0.0)
    p.add_argument("--sop-rate-hz", type=float, default=0.0,
                   help="turns per second of the Stokes vector about a random axis")
    p.add_argument("--pilot-period", type=int, default=0, help="0 (off) or 40..256 symbols")
    p.add_argument("--pilot-offset", type=int, default=0)
    p.add_argument("--slips", type=int, nargs="*", default=[], help="symbols where a +90 degree step starts")
    p.add_argument("--pol-swap", action="store_true")
    p.add_argument("--elliptical", action="store_true",
                   help="send x = (a + jb)/sqrt(2), y = (ja + b)/sqrt(2) from the two streams a, b")
    p.add_argument("--amplitude", type=float, default=32.0, help="RMS per real component in ADC units")
    p.add_argument("--level-adc", type=float,
                   help="constellation level L in ADC units, in place of --amplitude")
    p.add_argument("--saturate", action="store_true", help=f"drive the ADC into clipping (RMS {SATURATE_AMPLITUDE:g})")
    p.add_argument("--rolloff", type=float, default=0.1)
    p.add_argument("--rrc-span", type=int, default=32, help="filter span in symbols")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--out", default="pf_channel")


def check_arguments(p, args):
    if args.pilot_period and not 40 <= args.pilot_period <= 256:
        p.error("--pilot-period must be 0 or within 40..256")
    if args.rrc_span % 2:
        p.error("--rrc-span must be even")
    if any(slip < 0 for slip in args.slips):
        p.error("--slips takes symbol indices")
    return args


def parse(argv=None):
    p = argparse.ArgumentParser(description="Pontefract-DSP single-subcarrier channel generator")
    add_arguments(p)
    # Only for vector files. The BER and accuracy tools decide every symbol in --format.
    p.add_argument("--format-change", nargs=2, metavar=("SYMBOL", "FORMAT"),
                   help="symbols from SYMBOL on carry FORMAT at the same transmitted power; --level-adc "
                   "refers to --format")
    p.add_argument("--level-adc-after", type=float,
                   help="with --format-change, the receiver gain steps at SYMBOL to this level L of FORMAT")
    # Left out of the namespace unless given, so that older vector files and their meta.json stay the same.
    p.add_argument("--inner-runs", type=int, nargs=3, metavar=("START", "PERIOD", "LENGTH"), default=argparse.SUPPRESS,
                   help="in every PERIOD-th frame from the first that starts at or after symbol START, the LENGTH "
                   "data symbols after the pilots take the inner levels (x and y of -L or +L) on both polarizations")
    p.add_argument("--pair-runs", type=int, nargs=4, metavar=("START", "PERIOD", "LENGTH", "SPACING"),
                   default=argparse.SUPPRESS,
                   help="DP-8-QAM only: in every PERIOD-th frame from the first that starts at or after symbol START, "
                   "the LENGTH data symbols after the pilots repeat one inner point and SPACING-1 outer points of "
                   "one pair, (3L, L) and (-3L, -L) on polarization X, (3L, -L) and (-3L, L) on Y")
    p.add_argument("--carrier-phase", type=float, default=argparse.SUPPRESS,
                   help="fixed carrier phase in radians at symbol 0, added to the frequency offset and phase noise")
    args = check_arguments(p, p.parse_args(argv))
    if args.format_change is not None:
        symbol, fmt = args.format_change
        if not symbol.isdigit() or int(symbol) >= args.blocks * args.syms_per_block:
            p.error("--format-change takes a symbol index within the capture")
        if fmt not in BITS_PER_SYMBOL:
            p.error(f"--format-change takes a format of {', '.join(BITS_PER_SYMBOL)}")
        args.format_change = (int(symbol), fmt)
    elif args.level_adc_after is not None:
        p.error("--level-adc-after needs --format-change")
    if hasattr(args, "inner_runs"):
        start, period, length = args.inner_runs
        if not args.pilot_period:
            p.error("--inner-runs needs --pilot-period")
        if start < 0 or period < 1 or not 1 <= length <= args.pilot_period - 2:
            p.error("--inner-runs takes START >= 0, PERIOD >= 1 and LENGTH within 1..pilot_period-2")
    if hasattr(args, "pair_runs"):
        start, period, length, spacing = args.pair_runs
        if spacing < 1:
            p.error("--pair-runs takes SPACING >= 1")
        if args.format != "8qam" or args.format_change is not None:
            p.error("--pair-runs needs --format 8qam without --format-change")
        if not args.pilot_period:
            p.error("--pair-runs needs --pilot-period")
        if start < 0 or period < 1 or not 1 <= length <= args.pilot_period - 2:
            p.error("--pair-runs takes START >= 0, PERIOD >= 1 and LENGTH within 1..pilot_period-2")
    return args


def main(argv=None):
    args = parse(argv)
    begin = time.time()
    capture = generate(args)
    write_files(capture, args)
    meta = capture.meta
    formats = args.format if args.format_change is None else \
        f"{args.format} to {args.format_change[1]} at symbol {args.format_change[0]}"
    print(f"{meta['symbols']} symbols x 2 pol, {formats}, SNR {meta['snr_db_measured']:.2f} dB "
          f"(after ADC {meta['snr_db_quantized']:.2f} dB), clipped {100 * meta['clip_fraction']:.3f} %, "
          f"{time.time() - begin:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
