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


def check(name, condition):
    (passes if condition else failures).append(name)
    print(f"{'ok  ' if condition else 'FAIL'} {name}")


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

print(f"float model: {len(passes)} passed, {len(failures)} failed")
sys.exit(1 if failures else 0)
