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

# TAP STEP
def first_updates(**halves):
    """Updates formed by block 0, in CMA, and block 1, decision-directed, on one period per block."""
    settings = model.Settings(format="qpsk", syms=8, groups=1, upd_log2=0, cma_periods=1, mu_cma=4, mu_dd=3,
                              **halves)
    receiver = model.Receiver(settings)
    noise = np.random.default_rng(5).normal(0, 30, (2, 2, 16, 2))
    for samples in noise[..., 0] + 1j * noise[..., 1]:
        receiver.block(samples)
    return [receiver.pending[settings.delay + n][0] for n in range(2)]


whole = first_updates()
cma_half = first_updates(mu_cma_half=True)
dd_half = first_updates(mu_dd_half=True)
check("updates formed in both modes", all(np.any(update != 0) for update in whole))
check("mu_cma_half takes 1.5 times the CMA step", np.allclose(cma_half[0], 1.5 * whole[0])
      and np.array_equal(cma_half[1], whole[1]))
check("mu_dd_half takes 1.5 times the DD step", np.allclose(dd_half[1], 1.5 * whole[1])
      and np.array_equal(dd_half[0], whole[0]))
check("half step at mu 0 and 7", model.step(model.Settings(mu_dd=0, mu_dd_half=True), False) == 1.5
      and model.step(model.Settings(mu_cma=7, mu_cma_half=True), True) == 1.5 / 128)
check("radius-directed takes the CMA step", model.step(model.Settings(mu_cma=5, mu_dd=2), True) == 2.0 ** -5)

# MODE PER UPDATE PERIOD
def period_modes(changes, blocks=24, **settings):
    """Mode of each block on U = 4, with the settings changed at the blocks given."""
    receiver = model.Receiver(model.Settings(format="16qam", syms=8, groups=1, upd_log2=2, **settings))
    noise = np.random.default_rng(6).normal(0, 30, (blocks, 2, 16, 2))
    modes, updates = [], []
    for n in range(blocks):
        for name, value in changes.get(n, {}).items():
            setattr(receiver.cfg, name, value)
        receiver.block(noise[n, ..., 0] + 1j * noise[n, ..., 1])
        modes.append(receiver.mode)
        updates.append(receiver.updates)
    return modes, updates


modes, _ = period_modes({6: {"rde": False}}, blocks=12, cma_periods=0, rde=True)
check("rde cleared mid-period waits for the next period", modes == ["rde"] * 8 + ["dd"] * 4)
modes, _ = period_modes({5: {"cma_periods": 1}}, blocks=12, cma_periods=3)
check("cma_periods lowered mid-period waits for the next period", modes == ["cma"] * 8 + ["dd"] * 4)
modes, updates = period_modes({12: {"adapt_en": True}}, cma_periods=2, adapt_en=False)
check("count frozen while adapt_en is clear", updates[:12] == [0] * 12 and updates[15] == 1 and updates[19] == 2)
check("CMA first once adapt_en is set", modes == ["cma"] * 20 + ["dd"] * 4)

# UPDATE DELAY AND RECORDS
check("D is six blocks per group", [model.Settings(groups=g).delay for g in (1, 4, 8)] == [6, 24, 48])
check("D is seven blocks per group on the fallback",
      [model.Settings(groups=g, update_periods=7).delay for g in (1, 8)] == [7, 56])


def record_run(blocks=40, **settings):
    """Two groups (D = 12) on U = 4, offset 0.05 rad per symbol, with the taps and results of every block."""
    settings = model.Settings(format="qpsk", syms=8, groups=2, upd_log2=2, foe_alpha=2, **settings)
    receiver = model.Receiver(settings)
    generator = np.random.default_rng(7)
    symbols = generator.choice([-32, 32], (blocks, 2, 8)) + 1j * generator.choice([-32, 32], (blocks, 2, 8))
    taps, results, records = [], [], {}
    for b in range(blocks):
        samples = np.zeros((2, 16), complex)
        samples[:, ::2] = symbols[b] * np.exp(0.05j * (b * 8 + np.arange(8)))
        samples += generator.normal(0, 4, samples.shape) + 1j * generator.normal(0, 4, samples.shape)
        results.append(receiver.block(samples))
        taps.append(receiver.taps.copy())
        records.update({target: record for target, record in receiver.pending.items() if target not in records})
    return settings, taps, results, records


settings, taps, results, records = record_run()
ends = [b for b in range(40) if (b + 1) % settings.period == 0]
check("a record for every period end, due at n + D", sorted(records) == [b + settings.delay for b in ends])
check("each record carries the estimate after its block",
      all(records[b + settings.delay][1] == results[b]["frequency"] for b in ends))
first = ends[0] + settings.delay
spike = model.Receiver(settings).taps
check("taps held until the first record's block", all(np.array_equal(t, spike) for t in taps[:first]))
check("taps of block n + D take the record of block n",
      np.allclose(taps[first], spike + records[first][0]) and not np.array_equal(taps[first], spike))
check("derotation zero before the first record", all(r["derotation"] == 0 for r in results[:first]))
check("derotation of block n + D is the estimate after block n",
      all(results[b + settings.delay]["derotation"] == results[b]["frequency"]
          for b in ends if b + settings.delay < 40) and results[first]["derotation"] != 0)
check("derotation holds between records",
      all(results[b]["derotation"] == results[b - 1]["derotation"] for b in range(first + 1, 40)
          if (b - first) % settings.period))

_, frozen_taps, frozen, frozen_records = record_run(adapt_en=False)
check("records with zero taps while adapt_en is clear",
      sorted(frozen_records) == sorted(records) and all(not np.any(r[0]) for r in frozen_records.values())
      and all(np.array_equal(t, spike) for t in frozen_taps))
check("frequency applied while adapt_en is clear",
      frozen[first]["derotation"] == frozen[ends[0]]["frequency"] != 0)
_, _, off, off_records = record_run(foe_en=False)
check("foe_en clear derotates by zero, records still carry the estimate",
      all(r["derotation"] == 0 for r in off) and off_records[first][1] == results[ends[0]]["frequency"])


def ramp(frequency, carrier):
    """Phases of one block of ones turned by the applied frequency, and the carrier after it."""
    receiver = model.Receiver(model.Settings(syms=8))
    receiver.applied_frequency, receiver.carrier = frequency, carrier
    _, phase = receiver.foe(np.ones((2, 8), complex))
    return phase, receiver.carrier


phase, carrier = ramp(0.1, 0.25)
check("phase ramp Phi + (k+1) g", np.allclose(phase, 0.25 + 0.1 * np.arange(1, 9)))
check("Phi advances by P g", np.isclose(carrier, 0.25 + 0.8))
check("a fresh receiver starts from F = 0 and Phi = 0", ramp(0.0, 0.0)[1] == 0
      and model.Receiver(model.Settings()).applied_frequency == 0 and not model.Receiver(model.Settings()).frame[0])


# DP-8-QAM ESTIMATE HELD OVER THE FIRST BLOCKS
def inner_run(fmt, blocks=80):
    """Inner points turning by 0.02 rad per symbol with the taps held, U = 4 and D = 12."""
    settings = model.Settings(format=fmt, syms=8, groups=2, upd_log2=2, foe_alpha=2, adapt_en=False)
    receiver = model.Receiver(settings)
    generator = np.random.default_rng(3)
    results, records = [], {}
    for b in range(blocks):
        symbols = generator.choice([-32, 32], (2, 8)) + 1j * generator.choice([-32, 32], (2, 8))
        samples = np.zeros((2, 16), complex)
        samples[:, ::2] = symbols * np.exp(0.02j * (b * 8 + np.arange(8)))
        results.append(receiver.block(samples))
        records.update({target: record for target, record in receiver.pending.items() if target not in records})
    return settings, results, records


settings, held, held_records = inner_run("8qam")
_, free, _ = inner_run("qpsk")
check("8-QAM estimate zero for blocks 0 to 63", all(r["frequency"] == 0 for r in held[:64]))
check("8-QAM estimate from the angle from block 64",
      all(h["frequency"] == f["frequency"] for h, f in zip(held[64:], free[64:]))
      and all(abs(h["frequency"] - 0.02) < 0.005 for h in held[64:]))
check("8-QAM average runs during the hold",
      all(np.isclose(h["average"], f["average"]) for h, f in zip(held, free))
      and all(abs(np.angle(f["average"]) / 4 - 0.02) < 0.005 for f in free[8:64]))
check("QPSK estimate not held", all(f["frequency"] != 0 for f in free[:64]))
delay = settings.delay
check("8-QAM records carry zero up to block 63 and the estimate after it",
      all(held_records[b + delay][1] == 0 for b in range(3, 64, 4))
      and held_records[67 + delay][1] == held[67]["frequency"] != 0)
check("8-QAM derotation zero until the record of block 67 applies",
      all(r["derotation"] == 0 for r in held[:67 + delay]) and held[67 + delay]["derotation"] != 0)

# PILOT LANES OF THE FREQUENCY STATISTIC
def pilot_lanes(period, n, qp, locked=True):
    receiver = model.Receiver(model.Settings(syms=32, pilot_period=period))
    receiver.block_index, receiver.frame = n, (locked, qp)
    return list(np.flatnonzero(receiver.pilot_pairs()))


check("pilot lanes at qp, qp + 1 and qp + 2", pilot_lanes(40, 0, 5) == [5, 6, 7])
check("pilot lanes of qp N - 1 across the frame boundary", pilot_lanes(40, 1, 39) == [7, 8, 9])
check("pilot lanes of qp N - 2", pilot_lanes(40, 1, 38) == [6, 7, 8])
check("pilot pair split over blocks 0 and 1", pilot_lanes(40, 0, 30) == [30, 31] and pilot_lanes(40, 1, 30) == [0])
check("qp 63 of N 64 wraps into the next block", pilot_lanes(64, 1, 63) == [31] and pilot_lanes(64, 2, 63) == [0, 1])
check("no pilot lanes while not locked", pilot_lanes(40, 0, 5, locked=False) == [])
check("no pilot lanes without pilots", pilot_lanes(0, 0, 5) == [])


def unit_statistic(fmt, locked):
    """Statistic of a block of ones on both outputs after a silent one, qp 5 when locked."""
    receiver = model.Receiver(model.Settings(format=fmt, syms=32, pilot_period=40))
    receiver.frame = (locked, 5)
    receiver.foe(np.ones((2, 32), complex))
    return receiver.statistic


# Lane 0 pairs with the silent block, so 31 lanes add 4 (DP-BPSK, the pair sum squared) or 2 (two
# outputs), and lanes 5 to 7 are left out when locked
check("bpsk pair sum left out on pilot lanes", [unit_statistic("bpsk", on) for on in (True, False)] == [112, 124])
check("qpsk both outputs left out on pilot lanes", [unit_statistic("qpsk", on) for on in (True, False)] == [56, 62])


def silent_averages(fmt, locks):
    """Average after silent blocks with the given lock states, from -10 + 6j at foe_alpha 2."""
    receiver = model.Receiver(model.Settings(format=fmt, syms=32, pilot_period=40, foe_alpha=2))
    receiver.foe_average = -10 + 6j
    averages = []
    for locked in locks:
        receiver.frame = (locked, 5)
        receiver.foe(np.zeros((2, 32), complex))
        averages.append(receiver.foe_average)
    return averages


# A silent block keeps three quarters of the average in every format, masked or not
for fmt in model.FORMATS:
    check(f"{fmt} average runs on at the first masked block",
          np.allclose(silent_averages(fmt, [False, True, True]), [-7.5 + 4.5j, -5.625 + 3.375j, -4.21875 + 2.53125j]))


def frame_run(fmt, blocks, adapt_off=None):
    """Noiseless symbols with pilots at frame positions 0 and 1, through the whole receiver."""
    settings = model.Settings(format=fmt, syms=32, groups=1, pilot_period=40, cma_radius=model.cma_radius(fmt, 128),
                              mu_cma=18, mu_dd=18, cma_periods=64)
    receiver = model.Receiver(settings)
    generator = np.random.default_rng(4)
    grid = {"bpsk": [[1, 0]], "qpsk": [[1, 1]], "8qam": [[1, 1], [3, 1]],
            "16qam": [[1, 1], [3, 1], [1, 3], [3, 3]]}[fmt]
    corner = complex(*grid[-1])
    carried, frame, results, lock_after = {}, (False, 0), [], []
    for b in range(blocks):
        samples = np.zeros((2, 64), complex)
        for k in range(32):
            pos = (b * 32 + k) % 40
            for p in range(2):
                if pos < 2:
                    point = corner if p == 0 or pos == 0 else -corner
                else:
                    re, im = grid[generator.integers(len(grid))]
                    point = complex(re * generator.choice([-1, 1]), im * generator.choice([-1, 1]))
                samples[p, 2 * k] = 32 * point
        receiver.cfg.adapt_en = adapt_off is None or b < adapt_off
        result = receiver.block(samples)
        frame = carried.pop(b, frame)
        result["expected_masked"] = frame[0]
        results.append(result)
        lock_after.append(receiver.lock.state == model.LOCKED)
        if (b + 1) % settings.period == 0:
            carried[b + settings.delay] = (lock_after[-1], receiver.lock.pilot)
    return results, lock_after


settings_delay = model.Settings(groups=1).delay
for fmt in model.FORMATS:
    results, lock_after = frame_run(fmt, 60)
    masked = [r["pilot_masked"] for r in results]
    onset = masked.index(True) if True in masked else None
    first_locked_end = next(b for b in range(15, 60, 16) if lock_after[b])
    check(f"{fmt} masked from block {onset}, {first_locked_end} + D", onset == first_locked_end + settings_delay
          and masked == [r["expected_masked"] for r in results])
    before = results[onset - 1]["average"]
    expected = before + (results[onset]["statistic"] - before) / 2 ** model.Settings.foe_alpha
    check(f"{fmt} average runs on at block {onset}",
          np.isclose(results[onset]["average"], expected) and not np.isclose(results[onset - 1]["average"], 0))
    # The frame copy comes with every record, so the mask does not wait for adapt_en
    frozen, _ = frame_run(fmt, 60, adapt_off=0)
    check(f"{fmt} masked with adapt_en clear as with it set",
          [r["pilot_masked"] for r in frozen] == [r["expected_masked"] for r in frozen]
          and True in [r["pilot_masked"] for r in frozen])

# PHASE SEARCH TIES
def unwraps(window, u=4):
    return [int(model.unwrap_step(u, np.array(window, float), fmt, 8)) for fmt in model.FORMATS]


tie = [90, 40, 70, 95, 100, 40, 75, 120]
check("exact tie at b 1 and 5: 8qam steps to the partner, others to b 1", unwraps(tie) == [1, 1, 5, 1])
check("exact tie at b 1 and 5 from u 31", unwraps(tie, 31) == [1, 1, 29, 1])
check("partner at the margin", unwraps([90, 40, 70, 95, 100, 60, 75, 120]) == [1, 1, 5, 1])
check("partner just beyond the margin", unwraps([90, 40, 70, 95, 100, 60.001, 75, 120]) == [1, 1, 1, 1])
check("tie at b 6 and 2", unwraps([90, 80, 51, 95, 100, 70, 34, 120]) == [6, 6, 2, 6])
check("zero window", unwraps([0] * 8) == [0, 0, 4, 0])


def search(blocks, fmt="8qam"):
    """Unwrap of both outputs after each block of 16 symbols, PHASES 8."""
    receiver = model.Receiver(model.Settings(format=fmt, syms=16, phases=8))
    results = []
    for z in blocks:
        s, _ = receiver.bps(np.array([z, z]))
        results.append((list(receiver.unwrap), s))
    return results


generator = np.random.default_rng(5)
inner = 128 * (generator.choice([-1, 1], 16) + 1j * generator.choice([-1, 1], 16))
inner += generator.uniform(-20, 20, 16) + 1j * generator.uniform(-20, 20, 16)
turned = inner * np.exp(1j * np.pi / 8)
(u, s), = search([turned])
check("inner points one step off: 8qam steps to the partner", u == [5, 5] and np.allclose(s[0], inner))
grid = (np.arange(16) % 4 * 256 - 384) + 128j * generator.choice([-1, 1], 16)
(u_inner, _), (u_grid, s) = search([inner, grid])
check("inner points then the grid: no half-turn slip", u_inner == [4, 4] and u_grid == [4, 4] and np.allclose(s[1], grid))

# OUTER-PAIR TWIN
A, B = model.PAIR_A, model.PAIR_B
grid_points = np.array([384 + 128j, -384 - 128j, 384 - 128j, -384 + 128j, 128 + 128j, -128 - 128j])
check("8qam pair flags", list(model.pair_flags(grid_points, "8qam", 128)) == [A, A, B, B, 0, 0])
check("8qam pair flags follow the level", list(model.pair_flags(grid_points / 2, "8qam", 64)) == [A, A, B, B, 0, 0])
check("no pair flags outside 8qam",
      not any(np.any(model.pair_flags(grid_points, fmt, 128)) for fmt in ("bpsk", "qpsk", "16qam")))
check("TWIN_NEAR and TWIN_STEP at PHASES 8, 16 and 32",
      [(model.twin_near(p), model.twin_step(p)) for p in (8, 16, 32)] == [(1, 1), (3, 2), (6, 4)])


def twin_window(phases, best, pair, at_t1=120, at_t2=130):
    """Best value at bh, the partner far off, and the given values at t1 and t2 of the pair."""
    side = 1 if pair == B else -1
    near = model.twin_near(phases)
    window = np.full(phases, 400.0)
    window[best] = 100
    window[(best - side * near) % phases] = at_t1
    window[(best - side * (near + 1)) % phases] = at_t2
    return window


def flags_at(phases, b, flags):
    pairs = np.zeros(phases, int)
    pairs[b] = flags
    return pairs


def inner_at(phases, best, count):
    """Inner decisions of a window, the given count at bh and all sixteen symbols elsewhere."""
    inner = np.full(phases, 16)
    inner[best] = count
    return inner


def twin_unwrap(phases, best, pair, far, u, fmt="8qam", inner=0):
    window = twin_window(phases, best, pair, *((130, 120) if far else (120, 130)))
    return int(model.unwrap_step(u, window, fmt, phases, flags_at(phases, best, pair), inner_at(phases, best, inner)))


# (PHASES, bh, pair, bt is t2, u, expected). Pair B at bh 2 and 5 has t1 1 and 2, pair A at bh 6
# and 14 has t1 7 and 1.
twin_cases = [
    (8, 2, B, False, 2, 2), (8, 2, B, False, 3, 2), (8, 2, B, False, 1, 1), (8, 2, B, True, 1, 1),
    (8, 2, B, False, 0, 1), (8, 2, B, True, 0, 0), (8, 2, B, False, 31, 1), (8, 2, B, True, 31, 0),
    (8, 2, B, False, 30, 26), (8, 6, A, False, 6, 6), (8, 6, A, False, 5, 6), (8, 6, A, False, 7, 7),
    (8, 6, A, True, 7, 7), (8, 6, A, False, 8, 7), (8, 6, A, True, 8, 8),
    (16, 5, B, False, 6, 5), (16, 5, B, False, 4, 5), (16, 5, B, False, 3, 3), (16, 5, B, True, 3, 3),
    (16, 5, B, False, 2, 2), (16, 5, B, True, 2, 2), (16, 5, B, False, 1, 2), (16, 5, B, True, 1, 1),
    (16, 5, B, False, 62, 2), (16, 5, B, True, 62, 1), (16, 5, B, False, 61, 53),
    (16, 14, A, False, 15, 14), (16, 14, A, False, 16, 16), (16, 14, A, False, 18, 17),
    (16, 14, A, True, 18, 18), (16, 14, A, False, 21, 17), (16, 14, A, True, 21, 18),
]
# The inner count at bh runs from 0 to TWIN_INNER over the cases
for n, (phases, best, pair, far, u, expected) in enumerate(twin_cases):
    inner = n % (model.TWIN_INNER + 1)
    seen = twin_unwrap(phases, best, pair, far, u, inner=inner)
    check(f"PHASES {phases}, pair {'A' if pair == A else 'B'} at bh {best}, bt {'t2' if far else 't1'}, "
          f"I {inner}, from u {u}: {expected}", seen == expected)


def twin_sweep(phases, inner):
    """Every step from every bh and lap of u. With at most TWIN_INNER inner decisions at bh a step
    goes to bh below TWIN_STEP, to bt from K and holds u between, and with more it takes the first
    rule."""
    for best in range(phases):
        for pair in (A, B):
            for far in (False, True):
                side = 1 if pair == B else -1
                twin = model.twin_near(phases) + (1 if far else 0)
                for delta in range(-phases // 2, phases // 2):
                    for lap in range(4):
                        u = (best - delta + lap * phases) % (4 * phases)
                        seen = twin_unwrap(phases, best, pair, far, u, inner=inner)
                        moved = (seen - u + 2 * phases) % (4 * phases) - 2 * phases
                        if inner > model.TWIN_INNER or side * delta < model.twin_step(phases):
                            target = best
                        elif side * delta >= twin:
                            target = (best - side * twin) % phases
                        else:
                            target = None
                        if inner > model.TWIN_INNER and moved != delta:
                            return False
                        if not -phases // 2 <= moved < phases // 2:
                            return False
                        if (seen != u) if target is None else (seen % phases != target):
                            return False
    return True


check("twin rule over every step at PHASES 8, 16 and 32", all(twin_sweep(p, model.TWIN_INNER) for p in (8, 16, 32)))
check("first rule over every step past TWIN_INNER", all(twin_sweep(p, model.TWIN_INNER + 1) for p in (8, 16, 32)))

window = twin_window(16, 5, B)
few = inner_at(16, 5, 0)
level_twins = twin_window(16, 5, B, 120, 120)
check("t1 on equal values", int(model.unwrap_step(1, level_twins, "8qam", 16, flags_at(16, 5, B), few)) == 2)
check("rule off with both pairs at bh", int(model.unwrap_step(1, window, "8qam", 16, flags_at(16, 5, A | B), few)) == 5)
check("rule off with no pair at bh", int(model.unwrap_step(1, window, "8qam", 16, flags_at(16, 5, 0), few)) == 5
      and int(model.unwrap_step(1, window, "8qam", 16)) == 5)
check("rule off with a pair at t1 only", int(model.unwrap_step(1, window, "8qam", 16, flags_at(16, 2, B), few)) == 5)
tied = window.copy()
tied[13] = 150
check("ambiguous window with one pair steps to the partner",
      int(model.unwrap_step(1, tied, "8qam", 16, flags_at(16, 5, B), few)) == 61)
tied[13] = 150.001
check("partner just beyond the margin takes the twin",
      int(model.unwrap_step(1, tied, "8qam", 16, flags_at(16, 5, B), few)) == 2)
check("one pair ignored outside 8qam", [twin_unwrap(16, 5, B, False, 1, fmt) for fmt in model.FORMATS] == [5, 5, 2, 5])

PAIR_SENT = np.array([[384 - 128j, -384 + 128j], [384 + 128j, -384 - 128j]])  # pair B on X, pair A on Y


def pairs_and_zeros(phases, zeros):
    """One outer pair turned by 0.4 test phases, the other way on Y, with zeros in place of the
    first symbols of each sub-block. A zero is decided as (L, L) at every test phase with the same
    distance, so it adds to I and lifts every window value alike."""
    sent = np.tile(PAIR_SENT, 4 * len(zeros))
    z = sent * np.exp(0.4j * np.pi / phases * np.array([[1], [-1]]))
    zero = np.concatenate([np.arange(8) < n for n in zeros])
    z[:, zero] = 0
    sent[:, zero] = 128 + 128j
    return z, sent


# Sixteen symbols of one outer pair turned by 0.4 test phases from u = PHASES/2, with no inner
# decisions or three in each sub-block. The image lies nearer a test phase, so bh is the image,
# and the twin rule must hold u where the first rule alone steps to the image.
for phases, image in ((8, 3), (16, 5)):
    for zeros in (0, 3):
        receiver = model.Receiver(model.Settings(format="8qam", syms=16, phases=phases))
        z, sent = pairs_and_zeros(phases, [zeros, zeros])
        trial = z[0, :8, None] * receiver.test_phasors
        decisions = model.decide(trial, "8qam", 128)
        window = np.sum(np.abs(trial - decisions) ** 2, axis=0)
        pairs = np.bitwise_or.reduce(model.pair_flags(decisions, "8qam", 128), axis=0)
        inner = np.sum(np.abs(decisions.real) == 128, axis=0)
        name = f"PHASES {phases}, {zeros} zeros a sub-block"
        check(f"{name}: pair A at the image, bh {image}",
              np.argmin(window) == image and pairs[image] == A and inner[image] == zeros)
        check(f"{name}: first rule alone steps to the image",
              model.unwrap_step(phases // 2, window, "8qam", phases) == image)
        s, _ = receiver.bps(z)
        check(f"{name}: one outer pair held off its image", list(receiver.unwrap) == [phases // 2] * 2
              and np.array_equal(model.decide(s, "8qam", 128), sent))

# A sub-block of zeros, then six zeros and two points (L, -3L), leave u at 8 on ambiguous windows.
# The second sub-block flags pair B at b 5 with six inner decisions, so a following block of pair B
# turned by 0.4 test phases has both pairs at bh 5 and takes the first rule. A fresh receiver holds
# u on the same block.
first_block = np.zeros((2, 16), complex)
first_block[:, 14:] = 128 - 384j
pair_block = np.tile([384 - 128j, -384 + 128j], (2, 8)) * np.exp(0.4j * np.pi / 16)
receiver = model.Receiver(model.Settings(format="8qam", syms=16, phases=16))
receiver.bps(first_block)
held = list(receiver.unwrap)
receiver.bps(pair_block)
fresh = model.Receiver(model.Settings(format="8qam", syms=16, phases=16))
fresh.bps(pair_block)
check("pair flags carried to the next block", held == [8, 8] and list(receiver.unwrap) == [5, 5]
      and list(fresh.unwrap) == [8, 8])

# INNER-POINT GATE
# One pair B at bh 5 of PHASES 16, from u 1. The rule steps to t1 2 and the first rule to 5. Every
# other test phase has sixteen inner decisions, so only I at bh can count.
check("I 0 to 6 at bh keeps the rule, I 7 to 16 takes the first rule",
      [twin_unwrap(16, 5, B, False, 1, inner=n) for n in range(17)] == [2] * 7 + [5] * 10)
# (PHASES, bh, pair, bt is t2, u, with the rule, with the first rule)
gate_rows = [(8, 2, B, True, 0, 0, 2), (8, 6, A, False, 8, 7, 6), (32, 20, B, True, 5, 13, 20),
             (32, 28, A, False, 100, 98, 92)]
for phases, best, pair, far, u, on, off in gate_rows:
    check(f"PHASES {phases}, pair {'A' if pair == A else 'B'} at bh {best}, from u {u}: I 6 to {on}, I 7 to {off}",
          [twin_unwrap(phases, best, pair, far, u, inner=n) for n in (6, 7)] == [on, off])
tied = window.copy()
tied[13] = 150
check("ambiguous window with I 7",
      int(model.unwrap_step(1, tied, "8qam", 16, flags_at(16, 5, B), inner_at(16, 5, 7))) == 61)

# Whole blocks of one pair at PHASES 16 with zeros as inner decisions. A held window leaves u at
# 8, and a window past TWIN_INNER steps to the image, b 5 on X and b 11 on Y. Each case lists the
# zeros in each sub-block of each block, whether the receiver restarts before the last block, and
# whether u is held.
gate_cases = [
    ("I 3 and 3 over the two sub-blocks", [[3, 3]], False, True),
    ("I 3 and 4 over the two sub-blocks", [[3, 4]], False, False),
    ("I 4 and 3 over the two sub-blocks", [[4, 3]], False, False),
    ("I 6 and 0 over the two sub-blocks", [[6, 0]], False, True),
    ("I 0 and 6 over the two sub-blocks", [[0, 6]], False, True),
    ("I 0 and 7 over the two sub-blocks", [[0, 7]], False, False),
    ("I 3 carried to the next block's 3", [[3], [3]], False, True),
    ("I 4 carried to the next block's 3", [[4], [3]], False, False),
    ("I 4 cleared by a restart before the next block's 3", [[4], [3]], True, True),
    ("I of the last sub-block only carried", [[5, 1], [5, 1]], False, True),
]
for name, blocks, restart, held in gate_cases:
    settings = model.Settings(format="8qam", syms=8 * len(blocks[0]), phases=16)
    receiver = model.Receiver(settings)
    for n, zeros in enumerate(blocks):
        if restart and n == len(blocks) - 1:
            receiver = model.Receiver(settings)
        receiver.bps(pairs_and_zeros(16, zeros)[0])
    check(f"{name}, {'held' if held else 'to the image'}", list(receiver.unwrap) == ([8, 8] if held else [5, 11]))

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
