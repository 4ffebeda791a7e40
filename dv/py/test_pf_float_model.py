#!/usr/bin/env python3
import contextlib
import io
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pf_ber  # noqa: E402
import pf_channel as channel  # noqa: E402
import pf_float_model as model  # noqa: E402

failures = []
passes = []
known = []


def check(name, condition):
    (passes if condition else failures).append(name)
    print(f"{'ok  ' if condition else 'FAIL'} {name}")


def known_failure(name, condition):
    """A check that is expected to fail: it is reported but does not fail the script."""
    (passes if condition else known).append(name)
    print(f"{'ok  ' if condition else 'KNOWN'} {name}")


def link(argv):
    p = pf_ber.parser()
    args = channel.check_arguments(p, p.parse_args(argv))
    with contextlib.redirect_stdout(io.StringIO()):
        return pf_ber.run(args)


# LOCK ON SYNTHETIC LANES
period, first = 40, 5
rng = np.random.default_rng(2)
lanes = 60 * period
s = (rng.choice([-1, 1], (2, lanes)) + 1j * rng.choice([-1, 1], (2, lanes))).astype(complex)
position = np.arange(lanes) % period
s[:, position == first] = 1 + 1j
s[0, position == first + 1] = 1 + 1j
s[1, position == first + 1] = -1 - 1j
slip_lane = 40 * period + 17
received = np.stack([s[1] * 1j, s[0] * -1])           # outputs swapped and turned
received[0, slip_lane:] *= 1j

lock = model.PilotLock(period)
out = np.empty_like(received)
removed = np.zeros(lanes, bool)
for k in range(lanes):
    q = (int(model.quadrant(received[0, k])), int(model.quadrant(received[1, k])))
    out[0, k], out[1, k], removed[k] = lock.lane(received[0, k], received[1, k], q)
kinds = [kind for kind, _ in lock.events]
acquired = lock.events[0][1] if kinds[:1] == ["acquired"] else lanes
check("lock acquired within ten frames", acquired < 10 * period and kinds.count("acquired") == 1)
check("swap found", lock.swap)
settled = np.arange(lanes) > acquired
check("pilots removed after lock", np.array_equal(removed[settled], np.isin(position, [first, first + 1])[settled]))
check("slip corrected", kinds.count("slip") == 1 and lock.events[-1][1] < slip_lane + 3 * period)
clean = settled & ~removed & ((np.arange(lanes) < slip_lane) | (np.arange(lanes) > slip_lane + 3 * period))
check("streams restored", np.allclose(out[:, clean], s[:, clean]))

# DECISIONS, METRICS, SECTORS AND RINGS
level = 128
points = np.array([300 + 100j, -100 - 300j, 50 - 20j, -400 + 5j])
check("bpsk decisions", np.allclose(model.decide(points, "bpsk", level), [128, -128, 128, -128]))
check("8qam decisions", np.allclose(model.decide(points, "8qam", level), [384 + 128j, -128 - 128j, 128 - 128j, -384 + 128j]))
check("16qam decisions", np.allclose(model.decide(points, "16qam", level), [384 + 128j, -128 - 384j, 128 - 128j, -384 + 128j]))
check("8qam metrics", np.allclose(model.metrics(points[:1], "8qam", level), [[2 * (300 - 128), 256 - 300, 100]]))
check("half-turn sectors", list(model.sector(points, "8qam")) == [0, 2, 0, 2])
check("quarter-turn sectors", list(model.sector(points, "qpsk")) == [0, 2, 3, 1])
check("recommended CMA radii", [round(model.cma_radius(f, level)) for f in model.FORMATS] == [64, 128, 555, 845])
m = np.array([10.0, 128.0, 383.0, 384.0, 385.0, 1000.0])
check("16qam rings, smaller on a tie", np.allclose(model.ring_radius(m, "16qam", level), [128, 128, 128, 128, 640, 1152]))

# LABELS AGAINST THE GENERATOR
for fmt in model.FORMATS:
    k = channel.BITS_PER_SYMBOL[fmt]
    bits = rng.integers(0, 2, (500, k))
    sent = channel.map_bits(bits, fmt) / channel.LEVEL[fmt] * level
    noisy = sent + rng.normal(0, 20, sent.shape) + 1j * rng.normal(0, 20, sent.shape) * (fmt != "bpsk")
    hard = (model.metrics(noisy, fmt, level) < 0).astype(np.uint8)
    check(f"{fmt} metric signs match the labels", np.array_equal(hard, channel.decide_bits(noisy / level * channel.LEVEL[fmt], fmt))
          and np.mean(hard != bits) < 0.01)

# QPSK LINK
result = link(["--format", "qpsk", "--snr-db", "12", "--blocks", "2000", "--pilot-period", "64",
               "--pilot-offset", "9", "--pol-swap", "--slips", "40000", "--dgd-ps", "30"])
kinds = [kind for kind, _ in result["events"]]
check("qpsk lock and slips", kinds.count("acquired") == 1 and kinds.count("slip") == 2 and "lost" not in kinds)
# The slip leaves both streams turned for up to two frames, which adds about 1e-3.
check(f"qpsk BER {result['ber']:.1e}", result["ber"] < 2.5e-3)
check(f"qpsk SNR {result['snr_db']:.2f} dB", result["snr_db"] > 11.5)

# 16-QAM LINK
result = link(["--format", "16qam", "--snr-db", "22", "--blocks", "1500", "--pilot-period", "128",
               "--linewidth-hz", "1e5", "--freq-offset-hz", "3e7"])
check(f"16qam BER {result['ber']:.1e}", result["ber"] < 1e-4)
check(f"16qam SNR {result['snr_db']:.2f} dB", result["snr_db"] > 21)

# HALF-TURN LINKS
result = link(["--format", "8qam", "--snr-db", "16", "--blocks", "1500", "--pilot-period", "64", "--slips", "30000",
               "--linewidth-hz", "1e5", "--freq-offset-hz", "3e7", "--dgd-ps", "20"])
kinds = [kind for kind, _ in result["events"]]
check("8qam lock and half-turn slip", kinds.count("acquired") == 1 and kinds.count("slip") >= 1 and "lost" not in kinds)
check(f"8qam BER {result['ber']:.1e}", result["ber"] < 1e-3)

result = link(["--format", "bpsk", "--snr-db", "8", "--blocks", "1500", "--pilot-period", "40",
               "--freq-offset-hz", "2e7", "--dgd-ps", "20", "--linewidth-hz", "1e5", "--mu-cma", "5"])
check(f"bpsk BER {result['ber']:.1e}", result["ber"] < 1e-3 and "lost" not in [kind for kind, _ in result["events"]])

# Sent on an elliptical state, the streams stay mixed through CMA, since the mix has a
# constant modulus. The frequency estimate squares the sum of both outputs' products, which
# the mix leaves unchanged, so it holds until decision-directed mode separates them.
result = link(["--format", "bpsk", "--snr-db", "8", "--blocks", "1500", "--pilot-period", "40", "--elliptical", "--no-foe"])
check(f"bpsk elliptical state, FOE off, BER {result['ber']:.1e}", result["ber"] < 1e-3)
result = link(["--format", "bpsk", "--snr-db", "8", "--blocks", "1500", "--pilot-period", "40", "--elliptical"])
check(f"bpsk elliptical state, FOE on, BER {result['ber']:.1e}", result["ber"] < 1e-3)
result = link(["--format", "bpsk", "--snr-db", "8", "--blocks", "1500", "--pilot-period", "40", "--elliptical",
               "--freq-offset-hz", "2e7", "--linewidth-hz", "1e5", "--dgd-ps", "20"])
check(f"bpsk elliptical state, FOE on, 20 MHz offset, BER {result['ber']:.1e}",
      result["ber"] < 1e-3 and "lost" not in [kind for kind, _ in result["events"]])

# RADIUS-DIRECTED MODE
result = link(["--format", "16qam", "--snr-db", "22", "--blocks", "1500", "--pilot-period", "128", "--rde",
               "--linewidth-hz", "1e5", "--freq-offset-hz", "3e7"])
check(f"16qam radius-directed BER {result['ber']:.1e}", result["ber"] < 1e-4)

# RECOMMENDED LEVEL
result = link(["--format", "16qam", "--snr-db", "20", "--blocks", "1500", "--pilot-period", "64", "--adc",
               "--level-adc", "20", "--sym-level", "128", "--cma-radius", "845", "--mu-cma", "7", "--mu-dd", "4",
               "--dgd-ps", "50", "--linewidth-hz", "5e5"])
check(f"16qam at sym_level 128 BER {result['ber']:.1e}", result["ber"] < 1e-3)

print(f"float model: {len(passes)} passed, {len(failures)} failed"
      + (f", {len(known)} known failures" if known else ""))
sys.exit(1 if failures else 0)
