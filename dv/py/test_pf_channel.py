#!/usr/bin/env python3
import contextlib
import io
import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pf_channel as channel  # noqa: E402

failures = []
passes = []


def check(name, condition):
    (passes if condition else failures).append(name)
    print(f"{'ok  ' if condition else 'FAIL'} {name}")


def centres(capture):
    adc = capture.adc_i.astype(float) + 1j * capture.adc_q
    return adc[:, ::channel.SPS] / capture.scale


# CLEAN CHANNEL DECISIONS
for fmt in channel.BITS_PER_SYMBOL:
    args = channel.parse(["--format", fmt, "--blocks", "64", "--snr-db", "40", "--seed", "7"])
    capture = channel.generate(args)
    decided = channel.decide_bits(centres(capture), fmt)
    check(f"{fmt} decisions at symbol centres", np.array_equal(decided, capture.bits))
    check(f"{fmt} measured SNR", abs(capture.meta["snr_db_measured"] - 40) < 0.3)

# PILOTS
period, offset = 64, 5
args = channel.parse(["--format", "16qam", "--blocks", "40", "--pilot-period", str(period),
                      "--pilot-offset", str(offset), "--seed", "3"])
capture = channel.generate(args)
expected = [m for m in range(capture.pilot.size) if m >= offset and (m - offset) % period in (0, 1)]
check("pilot positions", np.array_equal(np.flatnonzero(capture.pilot), expected))
corner = channel.LEVEL["16qam"] * (3 + 3j)
first, second = np.array(expected[0::2]), np.array(expected[1::2])
received = centres(capture)
check("pilot X sends C, C", np.allclose(capture.symbols[0, expected], corner))
check("pilot Y sends C, -C", np.allclose(capture.symbols[1, first], corner)
      and np.allclose(capture.symbols[1, second], -corner))
check("received pilots decide to the corner", np.array_equal(
    channel.decide_bits(received[:, expected], "16qam"),
    channel.decide_bits(capture.symbols[:, expected], "16qam")))
check("pilots carry no bits", not capture.bits[:, capture.pilot].any())

# CORNER POINTS AND 8-QAM LABELS
for fmt, corner in (("bpsk", 1), ("qpsk", 1 + 1j), ("8qam", 3 + 1j), ("16qam", 3 + 3j)):
    args = channel.parse(["--format", fmt, "--blocks", "8", "--pilot-period", "40", "--seed", "6"])
    capture = channel.generate(args)
    first = np.flatnonzero(capture.pilot)[0]
    sent = capture.symbols[:, first:first + 2] / channel.LEVEL[fmt]
    check(f"{fmt} pilots (C, C) and (C, -C)", np.allclose(sent, [[corner, corner], [corner, -corner]]))

labels = {(-3, 1): "110", (-1, 1): "100", (1, 1): "000", (3, 1): "010",
          (-3, -1): "111", (-1, -1): "101", (1, -1): "001", (3, -1): "011"}
grid = channel.map_bits(np.array([[int(c) for c in label] for label in labels.values()]), "8qam")
check("8qam grid and labels", np.allclose(grid / channel.LEVEL["8qam"], [x + 1j * y for x, y in labels]))
check("8qam unit energy", abs(np.mean(np.abs(grid) ** 2) - 1) < 1e-12)

# LEVEL IN ADC UNITS
args = channel.parse(["--format", "16qam", "--blocks", "16", "--level-adc", "20", "--seed", "2"])
capture = channel.generate(args)
check("level in ADC units", abs(capture.meta["level_adc"] - 20) < 1e-9)

# ELLIPTICAL POLARIZATION
args = channel.parse(["--format", "bpsk", "--blocks", "16", "--elliptical", "--seed", "8"])
capture = channel.generate(args)
x, y = centres(capture)
a, b = capture.symbols
check("elliptical state", np.allclose(x, (a + 1j * b) / np.sqrt(2), atol=0.05)
      and np.allclose(y, (1j * a + b) / np.sqrt(2), atol=0.05))

# POLARIZATION SWAP AND SLIP
args = channel.parse(["--blocks", "32", "--pol-swap", "--slips", "300", "--seed", "4"])
capture = channel.generate(args)
rotation = np.where(np.arange(capture.pilot.size) >= 300, 1j, 1)
undone = np.stack([-capture.rx[1], capture.rx[0]])[:, ::2] / capture.scale / rotation
check("pol swap and slip", np.array_equal(channel.decide_bits(undone, "qpsk"), capture.bits))

# TDATA LAYOUT
args = channel.parse(["--blocks", "4", "--syms-per-block", "8", "--seed", "5"])
capture = channel.generate(args)
lines = channel.pack_blocks(capture.adc_i, capture.adc_q, 8)
check("TDATA width", all(len(line) == 64 * 8 // 4 for line in lines))
samples = 2 * 8
word = int(lines[2], 16)
fields_match = True
for p in range(2):
    for s in range(samples):
        bits = (word >> (16 * (p * samples + s))) & 0xFFFF
        i = np.int8(np.uint8(bits & 0xFF))
        q = np.int8(np.uint8(bits >> 8))
        fields_match &= i == capture.adc_i[p, 2 * samples + s] and q == capture.adc_q[p, 2 * samples + s]
check("TDATA sample placement", fields_match)
adc_i, adc_q = channel.unpack_blocks(lines, 8)
check("TDATA round trip", np.array_equal(adc_i, capture.adc_i) and np.array_equal(adc_q, capture.adc_q))

# INNER-POINT RUNS
base = ["--format", "8qam", "--blocks", "64", "--syms-per-block", "8", "--pilot-period", "40", "--seed", "9"]
plain = channel.generate(channel.parse(base))
capture = channel.generate(channel.parse(base + ["--inner-runs", "100", "3", "20"]))
starts = [m for m in range(capture.pilot.size) if capture.position[m] == 0 and m >= 100][::3]
forced = np.zeros(capture.pilot.size, bool)
for start in starts:
    forced[start + 2:start + 22] = True
levels = np.abs(capture.symbols.real) / channel.LEVEL["8qam"]
check("inner runs take the inner levels", np.allclose(levels[:, forced], 1) and not capture.bits[:, forced, 1].any())
check("inner runs start after the pilots", starts[0] == 120 and not capture.pilot[forced].any()
      and capture.pilot[np.array(starts) + 1].all())
check("inner runs leave the other bits", np.array_equal(capture.bits[:, ~forced], plain.bits[:, ~forced])
      and np.array_equal(capture.bits[..., [0, 2]], plain.bits[..., [0, 2]]))
data = ~capture.pilot
check("inner runs decide at symbol centres",
      np.array_equal(channel.decide_bits(centres(capture), "8qam")[:, data], capture.bits[:, data]))
check("outer points outside the runs", (levels[:, ~forced & ~capture.pilot] > 2).any())
capture = channel.generate(channel.parse(["--format", "16qam", "--blocks", "16", "--pilot-period", "64",
                                          "--inner-runs", "0", "1", "62", "--seed", "9"]))
data = ~capture.pilot & (capture.position >= 0)
check("16qam inner runs on both axes", np.allclose(np.abs(capture.symbols[:, data].real), channel.LEVEL["16qam"])
      and np.allclose(np.abs(capture.symbols[:, data].imag), channel.LEVEL["16qam"]))
for wrong in (["--inner-runs", "0", "5", "32"], ["--pilot-period", "40", "--inner-runs", "0", "5", "39"],
              ["--pilot-period", "40", "--inner-runs", "0", "0", "8"]):
    try:
        with contextlib.redirect_stderr(io.StringIO()):
            channel.parse(wrong)
        refused = False
    except SystemExit:
        refused = True
    check(f"refuses {' '.join(wrong)}", refused)

# OUTER-PAIR RUNS
base = ["--format", "8qam", "--blocks", "64", "--syms-per-block", "8", "--pilot-period", "40", "--seed", "11"]
plain = channel.generate(channel.parse(base))
capture = channel.generate(channel.parse(base + ["--pair-runs", "100", "2", "20", "4"]))
starts = [m for m in range(capture.pilot.size) if capture.position[m] == 0 and m >= 100][::2]
place = np.full(capture.pilot.size, -1)
for start in starts:
    place[start + 2:start + 22] = np.arange(20)
run = place >= 0
inner = run & (place % 4 == 0)
outer = run & (place % 4 != 0)
sent = capture.symbols / channel.LEVEL["8qam"]
check("pair runs put an inner point every fourth symbol", np.allclose(np.abs(sent[:, inner].real), 1)
      and not capture.bits[:, inner, 1].any())
check("pair runs send (3L, L) and (-3L, -L) on X",
      np.all(np.isclose(sent[0, outer], 3 + 1j) | np.isclose(sent[0, outer], -3 - 1j)))
check("pair runs send (3L, -L) and (-3L, L) on Y",
      np.all(np.isclose(sent[1, outer], 3 - 1j) | np.isclose(sent[1, outer], -3 + 1j)))
check("pair runs use both points of each pair",
      all(np.unique(np.sign(sent[p, outer].real)).size == 2 for p in range(2)))
changed = np.flatnonzero((capture.symbols != plain.symbols).any(axis=0))
check("pair runs start after the pilots", changed[0] >= 122 and run[changed].all() and capture.pilot[[120, 121]].all()
      and np.array_equal(capture.symbols[:, capture.pilot], plain.symbols[:, capture.pilot]))
check("pair runs leave the other bits", np.array_equal(capture.bits[:, ~run], plain.bits[:, ~run])
      and np.array_equal(capture.bits[:, run, 0], plain.bits[:, run, 0])
      and np.array_equal(capture.bits[:, inner, 2], plain.bits[:, inner, 2]))
data = ~capture.pilot
check("pair runs decide at symbol centres",
      np.array_equal(channel.decide_bits(centres(capture), "8qam")[:, data], capture.bits[:, data]))
short = channel.generate(channel.parse(["--format", "8qam", "--blocks", "9", "--syms-per-block", "8",
                                        "--pilot-period", "40", "--pair-runs", "40", "1", "38", "3", "--seed", "11"]))
tail = np.abs(short.symbols[:, 42:].real) / channel.LEVEL["8qam"]
check("pair runs stop at the end of the file", tail.shape[1] == 30
      and np.allclose(tail, np.where(np.arange(30) % 3 == 0, 1, 3)))
for wrong in (["--pilot-period", "40", "--pair-runs", "0", "2", "16", "4"],
              ["--format", "8qam", "--pair-runs", "0", "2", "16", "4"],
              ["--format", "8qam", "--pilot-period", "40", "--pair-runs", "0", "2", "39", "4"],
              ["--format", "8qam", "--pilot-period", "40", "--pair-runs", "0", "2", "16", "0"],
              ["--format", "8qam", "--pilot-period", "40", "--format-change", "200", "16qam",
               "--pair-runs", "0", "2", "16", "4"]):
    try:
        with contextlib.redirect_stderr(io.StringIO()):
            channel.parse(wrong)
        refused = False
    except SystemExit:
        refused = True
    check(f"refuses {' '.join(wrong)}", refused)

# CARRIER PHASE
base = ["--format", "8qam", "--blocks", "16", "--snr-db", "300", "--seed", "10"]
plain = channel.generate(channel.parse(base))
turned = channel.generate(channel.parse(base + ["--carrier-phase", "0.7"]))
check("carrier phase turns the capture", np.allclose(turned.rx / turned.scale, np.exp(0.7j) * plain.rx / plain.scale))
check("options absent by default", "inner_runs" not in plain.meta["parameters"]
      and "pair_runs" not in plain.meta["parameters"] and "carrier_phase" not in plain.meta["parameters"])

# FILES
with tempfile.TemporaryDirectory() as folder:
    args = channel.parse(["--format", "16qam", "--blocks", "8", "--pilot-period", "40",
                          "--out", os.path.join(folder, "run")])
    capture = channel.generate(args)
    channel.write_files(capture, args)
    bits, pilot = channel.read_bits(args.out + ".bits.hex", 4)
    check("bits file round trip", np.array_equal(bits, capture.bits) and np.array_equal(pilot, capture.pilot))
    with open(args.out + ".blocks.hex") as f:
        adc_i, adc_q = channel.unpack_blocks(f.readlines(), args.syms_per_block)
    check("blocks file round trip", np.array_equal(adc_i, capture.adc_i) and np.array_equal(adc_q, capture.adc_q))

print(f"channel: {len(passes)} passed, {len(failures)} failed")
sys.exit(1 if failures else 0)
